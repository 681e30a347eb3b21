// Stack model self-test

module tb_stack_model;
  import lmc_pkg::*;

  logic                                     clk;
  logic                                     rst_n;
  logic [1:0]                               phy_row_valid;
  logic [1:0][3:0]                          phy_row_op;
  logic [1:0]                               phy_row_all_layers;
  logic [1:0][LMC_LAYER_W-1:0]              phy_row_layer;
  logic [1:0][LMC_BANK_W-1:0]               phy_row_bank;
  logic [1:0][LMC_ROW_W-1:0]                phy_row_addr;
  logic [1:0][7:0]                          phy_row_mr_addr;
  logic [1:0][7:0]                          phy_row_mr_data;
  logic                                     phy_col_valid;
  logic                                     phy_col_write;
  logic                                     phy_col_auto_pre;
  logic [LMC_LAYER_W-1:0]                   phy_col_layer;
  logic                                     phy_col_layer_group;
  logic [LMC_BANK_W-1:0]                    phy_col_bank;
  logic [LMC_COL_W-1:0]                     phy_col_addr;
  logic [LMC_LANES-1:0][LMC_BEAT_BITS-1:0]  phy_wr_data;
  logic [LMC_LANES-1:0][LMC_BEAT_CHECK-1:0] phy_wr_check;
  logic [LMC_LANES-1:0][LMC_BEAT_WORDS-1:0] phy_wr_mask;
  logic [LMC_LANES-1:0]                     phy_wr_valid;
  logic [LMC_LANES-1:0][LMC_BEAT_BITS-1:0]  phy_rd_data;
  logic [LMC_LANES-1:0][LMC_BEAT_CHECK-1:0] phy_rd_check;
  logic [LMC_LANES-1:0]                     phy_rd_valid;
  logic                                     phy_frame_start;
  logic                                     phy_init_done;
  logic                                     phy_train_req;
  logic                                     phy_train_ack;
  logic                                     phy_train_done;
  logic                                     phy_retrain_req;
  logic                                     phy_retrain_ack;
  logic                                     phy_retrain_done;
  logic                                     phy_rate_req;
  logic                                     phy_rate_half;
  logic                                     phy_rate_ack;
  logic [1:0]                               phy_temp_rate;

  lmc_stack_model u_stack (.*);

  lmc_timing_t timing;
  int unsigned frame_period;
  int unsigned frame_count;
  longint      now;
  int          failures;

  // Clock
  initial begin
    clk = 1'b0;
    forever #1.5 clk = ~clk;
  end

  // Cycle count and frame marker
  always @(posedge clk) begin
    now <= now + 1;
  end

  always @(negedge clk) begin
    if (frame_period != 0) begin
      phy_frame_start = (frame_count == 0);
      frame_count     = (frame_count + 1) % frame_period;
    end else begin
      phy_frame_start = 1'b0;
    end
  end

  // Clear every command input for the next cycle
  task automatic idle_inputs();
    phy_row_valid       = '0;
    phy_row_op          = '0;
    phy_row_all_layers  = '0;
    phy_row_layer       = '0;
    phy_row_bank        = '0;
    phy_row_addr        = '0;
    phy_row_mr_addr     = '0;
    phy_row_mr_data     = '0;
    phy_col_valid       = 1'b0;
    phy_col_write       = 1'b0;
    phy_col_auto_pre    = 1'b0;
    phy_col_layer       = '0;
    phy_col_layer_group = 1'b0;
    phy_col_bank        = '0;
    phy_col_addr        = '0;
  endtask

  task automatic step(input int unsigned cycles = 1);
    repeat (cycles) begin
      @(negedge clk);
      idle_inputs();
    end
  endtask

  // Present one row command in the next cycle
  task automatic row(input int unsigned port, input lmc_row_op_e op, input int unsigned layer,
                     input int unsigned bank, input int unsigned row_addr, input bit all_layers);
    @(negedge clk);
    idle_inputs();
    phy_row_valid[port]      = 1'b1;
    phy_row_op[port]         = op;
    phy_row_layer[port]      = all_layers ? '0 : layer[2:0];
    phy_row_bank[port]       = bank[3:0];
    phy_row_addr[port]       = row_addr[15:0];
    phy_row_all_layers[port] = all_layers;
  endtask

  // Present one column command in the next cycle
  task automatic col(input bit write, input int unsigned layer, input int unsigned bank,
                     input int unsigned column, input bit auto_pre = 1'b0);
    @(negedge clk);
    idle_inputs();
    phy_col_valid    = 1'b1;
    phy_col_write    = write;
    phy_col_auto_pre = auto_pre;
    phy_col_layer    = layer[2:0];
    phy_col_bank     = bank[3:0];
    phy_col_addr     = column[5:0];
  endtask

  // Check bits of both words of a beat, with some check bits flipped
  function automatic logic [15:0] beat_check(input logic [127:0] data, input logic [7:0] flip = '0);
    return {u_stack.ecc_check_bits(data[127:64]) ^ flip, u_stack.ecc_check_bits(data[63:0]) ^ flip};
  endfunction

  // Restart the model and bring it to the state after initialization
  task automatic start(input int unsigned layers, input bit merged, input bit half_rate = 1'b0);
    rst_n = 1'b0;
    idle_inputs();
    phy_wr_valid = '0;
    frame_period = 0;
    step(3);
    u_stack.configure(layers, merged);
    timing.half_rate = half_rate;
    u_stack.load_timing(0, timing);
    u_stack.select_set(0);
    frame_period = (layers > 4 ? layers : 4) / (half_rate ? 2 : 4);
    frame_count  = 0;
    rst_n = 1'b1;
    wait (phy_init_done);
    step(2);
    row(0, LMC_ROW_REFAB, 0, 0, 0, 1'b1);
    step(timing.t_rfcab);
  endtask

  // Expect the violation count to rise over a case
  task automatic expect_violation(input string name, input int unsigned baseline,
                                  input string text);
    step(4);
    if (u_stack.violation_seen(baseline, text)) begin
      $display("  flagged: %s", name);
    end else begin
      $display("  NOT flagged: %s", name);
      failures++;
    end
  endtask

  // Expect no new violation over a case
  task automatic expect_clean(input string name, input int unsigned baseline);
    step(4);
    if (u_stack.violations() == baseline) begin
      $display("  clean: %s", name);
    end else begin
      $display("  FLAGGED: %s", name);
      failures++;
    end
  endtask

  // Drive the four beats of a write burst to layer 0, four layers at full rate
  task automatic drive_write_burst(input logic [127:0] seed, input logic [7:0] flip = '0);
    for (int beat = 0; beat < 4; beat++) begin
      @(negedge clk);
      phy_wr_valid       = 4'b0001;
      phy_wr_data[0]     = seed + beat;
      phy_wr_check[0]    = beat_check(seed + beat, flip);
      phy_wr_mask[0]     = 2'b00;
    end
    @(negedge clk);
    phy_wr_valid = '0;
  endtask

  int unsigned legal_layers [3] = '{2, 4, 8};

  // Write a line to the top layer's bank and read it back, checking every beat
  task automatic legal_round_trip(input int unsigned layers, input bit merged, input bit half);
    int unsigned layer;
    int unsigned b_per_cycle;
    int unsigned written;
    int unsigned returned;
    logic [127:0] seen [4];
    $display("legal round trip: %0d layers, %s, %s rate", layers, merged ? "merged" : "independent",
             half ? "half" : "full");
    start(layers, merged, half);
    layer       = merged ? 0 : layers - 1;
    b_per_cycle = half ? 2 : 4;
    row(layer % 2, LMC_ROW_ACT, layer, 2, 9, merged);
    step(timing.t_rcd);

    // Wait for a cycle whose write slot belongs to the layer
    written = 0;
    for (int attempt = 0; attempt < 16 && written == 0; attempt++) begin
      if (u_stack.place_probe(u_stack.cyc + 1 + timing.wl, layer, 0)) begin
        col(1'b1, layer, 2, 6);
        written = 1;
      end else begin
        step(1);
      end
    end
    // Drive write beats where the model expects them
    for (int cycle = 0; cycle < 40; cycle++) begin
      @(negedge clk);
      idle_inputs();
      phy_wr_valid = '0;
      for (int lane = 0; lane < int'(b_per_cycle); lane++) begin
        int beat;
        beat = u_stack.expected_write_beat(u_stack.cyc, lane);
        if (beat >= 0) begin
          phy_wr_valid[lane] = 1'b1;
          phy_wr_data[lane]  = 128'hA000 + beat;
          phy_wr_check[lane] = beat_check(128'hA000 + beat);
          phy_wr_mask[lane]  = 2'b00;
        end
      end
    end
    @(negedge clk);
    phy_wr_valid = '0;

    // Read back
    for (int attempt = 0; attempt < 16; attempt++) begin
      if (u_stack.place_probe(u_stack.cyc + 1 + timing.rl, layer, 0)) begin
        col(1'b0, layer, 2, 6);
        break;
      end
      step(1);
    end
    step(1);
    returned = 0;
    for (int cycle = 0; cycle < 60; cycle++) begin
      @(posedge clk);
      for (int lane = 0; lane < LMC_LANES; lane++) begin
        if (phy_rd_valid[lane]) begin
          if (returned < 4) begin
            seen[returned] = phy_rd_data[lane];
          end
          returned++;
        end
      end
    end
    if (returned != 4) begin
      $display("  %0d read beats returned", returned);
      failures++;
    end else begin
      for (int beat = 0; beat < 4; beat++) begin
        if (seen[beat] != 128'hA000 + beat) begin
          $display("  beat %0d returned %h", beat, seen[beat]);
          failures++;
        end
      end
    end
    if (u_stack.violations() != 0) begin
      $display("  legal round trip gave %0d violations", u_stack.violations());
      failures++;
    end
  endtask

  initial begin
    int unsigned baseline;
    int unsigned returned;
    failures      = 0;
    now           = 0;
    phy_train_req = 1'b0;
    phy_retrain_ack = 1'b0;
    phy_rate_req  = 1'b0;
    phy_rate_half = 1'b0;
    phy_wr_data   = '0;
    phy_wr_check  = '0;
    phy_wr_mask   = '0;
    phy_wr_valid  = '0;
    idle_inputs();

    // Default timing set 0
    timing = '0;
    timing.t_rcd   = 5;  timing.t_rp    = 5;  timing.t_ras   = 11; timing.t_rc    = 16;
    timing.t_rrd_s = 2;  timing.t_rrd_l = 2;  timing.t_faw   = 10; timing.t_ccd_s = 1;
    timing.t_ccd_l = 2;  timing.t_rtp   = 3;  timing.t_wr    = 5;  timing.t_wtr_s = 1;
    timing.t_wtr_l = 3;  timing.t_refi  = 1300; timing.t_rfcpb = 44; timing.t_rfcab = 87;
    timing.t_xp    = 3;  timing.t_cke   = 3;  timing.t_xs    = 90; timing.t_ckesr = 5;
    timing.t_mrd   = 3;  timing.rl      = 12; timing.wl      = 6;
    timing.gap_rw  = 2;  timing.gap_wr  = 2;

    // Legal write and read back, four independent layers
    $display("legal sequence, four layers");
    start(4, 1'b0);
    row(0, LMC_ROW_ACT, 0, 0, 5, 1'b0);
    step(timing.t_rcd - 1);
    col(1'b1, 0, 0, 3);
    step(timing.wl - 1);
    drive_write_burst(128'h1234);
    step(8);
    col(1'b0, 0, 0, 3);
    step(1);
    returned = 0;
    for (int wait_cycle = 0; wait_cycle < 40; wait_cycle++) begin
      @(posedge clk);
      if (phy_rd_valid[0]) begin
        if (phy_rd_data[0] != 128'h1234 + returned || phy_rd_check[0] != beat_check(128'h1234 + returned)) begin
          $display("  read beat %0d wrong: %h", returned, phy_rd_data[0]);
          failures++;
        end
        returned++;
      end
    end
    if (returned != 4) begin
      $display("  read returned %0d beats", returned);
      failures++;
    end
    if (u_stack.violations() != 0) begin
      $display("  legal sequence gave %0d violations", u_stack.violations());
      failures++;
    end

    // Legal bursts in every organization and rate, read back beat by beat
    foreach (legal_layers[index]) begin
      for (int merged = 0; merged < 2; merged++) begin
        for (int half = 0; half < 2; half++) begin
          legal_round_trip(legal_layers[index], merged, half);
        end
      end
    end

    // Illegal commands, one per case
    $display("illegal commands");
    start(4, 1'b0);
    baseline = u_stack.violations();
    row(0, LMC_ROW_ACT, 0, 1, 7, 1'b0);
    step(timing.t_rc);
    row(0, LMC_ROW_ACT, 0, 1, 8, 1'b0);
    expect_violation("ACT to an open bank", baseline, "ACT to open bank");

    start(4, 1'b0);
    baseline = u_stack.violations();
    row(0, LMC_ROW_ACT, 0, 1, 7, 1'b0);
    col(1'b0, 0, 1, 0);
    expect_violation("RD early after ACT (tRCD)", baseline, "(tRCD)");

    start(4, 1'b0);
    baseline = u_stack.violations();
    row(0, LMC_ROW_ACT, 0, 1, 7, 1'b0);
    step(2);
    row(0, LMC_ROW_PRE, 0, 1, 0, 1'b0);
    expect_violation("PRE early after ACT (tRAS)", baseline, "(tRAS)");

    start(4, 1'b0);
    baseline = u_stack.violations();
    row(0, LMC_ROW_ACT, 0, 1, 7, 1'b0);
    row(0, LMC_ROW_ACT, 0, 2, 7, 1'b0);
    expect_violation("ACT within tRRD", baseline, "(tRRD_L)");

    start(4, 1'b0);
    baseline = u_stack.violations();
    for (int bank = 0; bank < 5; bank++) begin
      row(0, LMC_ROW_ACT, 0, bank * 3, 7, 1'b0);
      step(1);
    end
    expect_violation("fifth ACT within tFAW", baseline, "(tFAW)");

    start(4, 1'b0);
    baseline = u_stack.violations();
    row(0, LMC_ROW_REFAB, 0, 0, 0, 1'b1);
    step(10);
    row(0, LMC_ROW_ACT, 0, 1, 7, 1'b0);
    expect_violation("ACT within tRFCab", baseline, "(tRFCab)");

    start(4, 1'b0);
    baseline = u_stack.violations();
    col(1'b0, 2, 3, 0);
    expect_violation("RD to a closed bank", baseline, "RD to closed bank");

    start(4, 1'b0);
    baseline = u_stack.violations();
    row(0, LMC_ROW_REFPB, 0, 5, 0, 1'b0);
    expect_violation("REFPB off the bank pointer", baseline, "pointer at");

    start(4, 1'b0);
    baseline = u_stack.violations();
    row(1, LMC_ROW_ACT, 2, 1, 7, 1'b0);
    expect_violation("row port 1 with an even layer", baseline, "row port 1 carries");

    start(4, 1'b0);
    baseline = u_stack.violations();
    @(negedge clk);
    phy_wr_valid = 4'b0100;
    @(negedge clk);
    phy_wr_valid = '0;
    expect_violation("write beat with no owner", baseline, "with no owner");

    start(4, 1'b0);
    baseline = u_stack.violations();
    row(0, LMC_ROW_ACT, 0, 0, 5, 1'b0);
    step(timing.t_rcd - 1);
    col(1'b1, 0, 0, 3);
    step(timing.wl + 6);
    expect_violation("write beats missing", baseline, "write beat missing");

    start(8, 1'b0);
    baseline = u_stack.violations();
    row(0, LMC_ROW_ACT, 4, 0, 5, 1'b0);
    step(timing.t_rcd);
    wait (phy_frame_start == 1'b1);
    @(negedge clk);
    col(1'b0, 4, 0, 1);
    col(1'b0, 4, 0, 2);
    expect_violation("column command with no slot of its layer (eight layers)", baseline, "has no slot");

    start(4, 1'b0);
    baseline = u_stack.violations();
    row(1, LMC_ROW_ACT, 1, 0, 5, 1'b0);
    row(0, LMC_ROW_ACT, 2, 0, 5, 1'b0);
    step(timing.t_rcd);
    col(1'b0, 1, 0, 0);
    step(timing.rl - timing.wl - 1);
    col(1'b1, 2, 0, 0);
    step(timing.wl + 4);
    expect_violation("write beat inside the read gap", baseline, "direction gap");

    start(4, 1'b0);
    baseline = u_stack.violations();
    frame_period = 2;
    step(4);
    expect_violation("frame start missing", baseline, "frame start missing");

    start(4, 1'b0);
    baseline = u_stack.violations();
    row(0, LMC_ROW_PDE, 0, 0, 0, 1'b1);
    step(timing.t_cke);
    row(0, LMC_ROW_ACT, 0, 1, 7, 1'b0);
    expect_violation("ACT in power-down", baseline, "in power-down");

    start(4, 1'b0);
    baseline = u_stack.violations();
    row(0, LMC_ROW_PDE, 0, 0, 0, 1'b1);
    row(0, LMC_ROW_PDX, 0, 0, 0, 1'b1);
    expect_violation("PDX early after PDE (tCKE)", baseline, "(tCKE)");

    start(4, 1'b0);
    baseline = u_stack.violations();
    row(0, LMC_ROW_SRE, 0, 0, 0, 1'b1);
    row(0, LMC_ROW_SRX, 0, 0, 0, 1'b1);
    expect_violation("SRX early after SRE (tCKESR)", baseline, "(tCKESR)");

    start(4, 1'b0);
    baseline = u_stack.violations();
    row(0, LMC_ROW_ACT, 0, 1, 7, 1'b0);
    step(timing.t_ras);
    row(0, LMC_ROW_MRW, 0, 0, 0, 1'b1);
    expect_violation("MRW with a bank open", baseline, "MRW with layer");

    start(4, 1'b0);
    baseline = u_stack.violations();
    row(0, LMC_ROW_ACT, 0, 0, 5, 1'b0);
    step(timing.t_rcd - 1);
    col(1'b1, 0, 0, 3);
    step(timing.wl - 1);
    fork
      drive_write_burst(128'h55);
      begin
        step(2);
        col(1'b0, 0, 0, 3);
      end
    join
    expect_violation("RD within tWTR of a WR", baseline, "(WL+D+tWTR)");

    start(4, 1'b0);
    baseline = u_stack.violations();
    row(0, LMC_ROW_ACT, 0, 0, 5, 1'b0);
    step(timing.t_ras);
    col(1'b1, 0, 0, 3);
    step(timing.wl - 1);
    fork
      drive_write_burst(128'h66);
      begin
        step(3);
        row(0, LMC_ROW_PRE, 0, 0, 0, 1'b0);
      end
    join
    expect_violation("PRE within write recovery", baseline, "(WL+D+tWR)");

    start(4, 1'b0);
    baseline = u_stack.violations();
    step(10 * (timing.t_refi / 16));
    expect_violation("refresh debt past its bound", baseline, "refresh debt");

    // A commit of REFRESH.ENABLE alone holds the debt and gives no slack once the timers run again
    start(4, 1'b0);
    baseline = u_stack.violations();
    while (u_stack.refresh_debt(0) < 8) step(1);
    step(5);
    u_stack.change_refresh(1'b0, 1'b0);
    step(3 * (timing.t_refi / 16));
    expect_clean("refresh debt of 8 held while ENABLE is clear", baseline);
    u_stack.change_refresh(1'b1, 1'b0);
    step(timing.t_refi / 16);
    expect_violation("refresh debt past its bound after ENABLE is set again", baseline, "refresh debt");

    // A rise just before the test sees ENABLE cleared may be one the controller never counted
    start(4, 1'b0);
    baseline = u_stack.violations();
    while (u_stack.refresh_debt(0) < 9) step(1);
    u_stack.change_refresh(1'b0, 1'b0);
    row(0, LMC_ROW_REFPB, 0, 0, 0, 1'b1);
    step(1);
    u_stack.change_refresh(1'b1, 1'b0);
    expect_clean("refresh debt past its bound from a rise as ENABLE is cleared, paid before it is set", baseline);

    start(4, 1'b0);
    baseline = u_stack.violations();
    @(negedge clk);
    idle_inputs();
    phy_row_valid      = 2'b11;
    phy_row_op[0]      = LMC_ROW_ACT;
    phy_row_op[1]      = LMC_ROW_ACT;
    phy_row_layer[0]   = 3'd1;
    phy_row_layer[1]   = 3'd1;
    phy_row_addr       = '0;
    step(1);
    expect_violation("two row commands to one layer", baseline, "two row commands");

    // A bank closed by auto-precharge counts as open for PREA until tp
    $display("auto-precharge and PREA");
    start(4, 1'b0);
    baseline = u_stack.violations();
    row(0, LMC_ROW_ACT, 0, 0, 5, 1'b0);
    step(timing.t_ras);
    col(1'b1, 0, 0, 3, 1'b1);
    step(timing.wl - 1);
    fork
      drive_write_burst(128'h77);
      begin
        step(3);
        row(0, LMC_ROW_PREA, 0, 0, 0, 1'b0);
      end
    join
    expect_violation("PREA inside the write recovery of an auto-precharge", baseline, "inside the auto-precharge");

    start(4, 1'b0);
    baseline = u_stack.violations();
    row(0, LMC_ROW_ACT, 0, 0, 5, 1'b0);
    step(timing.t_rcd - 1);
    col(1'b0, 0, 0, 3, 1'b1);
    row(0, LMC_ROW_PREA, 0, 0, 0, 1'b0);
    expect_violation("PREA before tRAS of a bank closed by a read with auto-precharge", baseline,
                     "inside the auto-precharge");

    // PREA exactly at tp is legal: the write closes at WL + D + tWR
    start(4, 1'b0);
    baseline = u_stack.violations();
    row(0, LMC_ROW_ACT, 0, 0, 5, 1'b0);
    step(timing.t_ras);
    col(1'b1, 0, 0, 3, 1'b1);
    step(timing.wl - 1);
    fork
      drive_write_burst(128'h88);
      step(timing.t_wr + 3);
    join
    row(0, LMC_ROW_PREA, 0, 0, 0, 1'b0);
    expect_clean("PREA at tp of a write with auto-precharge", baseline);

    // PREA leaves a precharged bank alone, so it starts no tRP there
    start(4, 1'b0);
    baseline = u_stack.violations();
    row(0, LMC_ROW_ACT, 0, 1, 5, 1'b0);
    step(timing.t_ras);
    row(0, LMC_ROW_PRE, 0, 1, 0, 1'b0);
    step(timing.t_rp);
    row(0, LMC_ROW_PREA, 0, 0, 0, 1'b0);
    row(0, LMC_ROW_ACT, 0, 1, 6, 1'b0);
    expect_clean("ACT right after PREA to a precharged bank", baseline);

    start(4, 1'b0);
    baseline = u_stack.violations();
    row(0, LMC_ROW_PREA, 0, 0, 0, 1'b0);
    row(0, LMC_ROW_REFAB, 0, 0, 0, 1'b0);
    expect_clean("REFAB right after PREA to a precharged layer", baseline);

    start(4, 1'b0);
    baseline = u_stack.violations();
    row(0, LMC_ROW_ACT, 0, 1, 5, 1'b0);
    step(timing.t_ras);
    row(0, LMC_ROW_PREA, 0, 0, 0, 1'b0);
    row(0, LMC_ROW_ACT, 0, 1, 6, 1'b0);
    expect_violation("ACT right after PREA closed its bank (tRP)", baseline, "(tRP)");

    // Unused row-command fields
    $display("unused fields");
    start(4, 1'b0);
    baseline = u_stack.violations();
    row(0, LMC_ROW_REFAB, 0, 6, 0, 1'b0);
    expect_violation("REFAB with a bank", baseline, "REFAB on row port 0 carries 6 in phy_row_bank");

    start(4, 1'b0);
    baseline = u_stack.violations();
    row(0, LMC_ROW_PREA, 2, 3, 0, 1'b0);
    expect_violation("PREA with a bank", baseline, "PREA on row port 0 carries 3 in phy_row_bank");

    start(4, 1'b0);
    baseline = u_stack.violations();
    row(0, LMC_ROW_ACT, 0, 1, 5, 1'b0);
    step(timing.t_ras);
    row(0, LMC_ROW_PRE, 0, 1, 9, 1'b0);
    expect_violation("PRE with a row", baseline, "in phy_row_addr");

    start(4, 1'b0);
    baseline = u_stack.violations();
    row(0, LMC_ROW_PDE, 0, 0, 0, 1'b1);
    phy_row_layer[0] = 3'd2;
    expect_violation("PDE with a layer", baseline, "in phy_row_layer");

    start(4, 1'b0);
    baseline = u_stack.violations();
    row(0, LMC_ROW_SRE, 0, 0, 0, 1'b0);
    expect_violation("SRE without every layer", baseline, "without phy_row_all_layers");

    start(4, 1'b0);
    baseline = u_stack.violations();
    row(1, LMC_ROW_ACT, 1, 2, 5, 1'b0);
    phy_row_mr_data[1] = 8'h5A;
    expect_violation("ACT with mode-register data", baseline, "in phy_row_mr_data");

    // Check bits of written words
    $display("written check bits");
    start(4, 1'b0);
    baseline = u_stack.violations();
    row(0, LMC_ROW_ACT, 0, 0, 5, 1'b0);
    step(timing.t_rcd - 1);
    col(1'b1, 0, 0, 3);
    step(timing.wl - 1);
    drive_write_burst(128'h99, 8'h10);
    expect_violation("written word whose check bits do not match", baseline, "carries check bits");

    start(4, 1'b0);
    baseline = u_stack.violations();
    row(0, LMC_ROW_ACT, 0, 0, 5, 1'b0);
    step(timing.t_rcd - 1);
    col(1'b1, 0, 0, 3);
    step(timing.wl - 1);
    drive_write_burst(128'hAA, 8'h03);
    expect_clean("poisoned word written", baseline);

    u_stack.summary();
    if (failures == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d stack model checks misbehaved", failures);
      $fatal(1);
    end
    $finish;
  end

  // Cycle watchdog
  initial begin
    #3000000;
    $display("TEST FAILED: watchdog");
    $fatal(1);
  end

endmodule
