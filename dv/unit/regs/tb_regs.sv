// Register block unit testbench

module tb_regs;
  import lmc_pkg::*;
  import tb_regs_model_pkg::*;

  import "DPI-C" function int lmc_header_check();

  localparam longint WATCHDOG_CYCLES = 4_000_000;
  localparam int     APB_TIMEOUT     = 400;
  localparam int     CLOCK_CONFIGS   = 3;
  localparam int     FALL_WINDOW     = 3;
  localparam int     RISE_WINDOW     = 6;
  localparam int     APB_RESET_EXTRA = 8;

  typedef struct {
    bit          done;
    bit          error;
    logic [31:0] rdata;
    longint      access_edge;
    longint      end_edge;
    longint      start_clk;
    longint      end_clk;
    int          falls_before;
    int          falls_after;
    bit          core_low_at_end;
    int          wait_cycles;
  } apb_result_t;

  // Clocks with a random period and phase per configuration
  int unsigned clk_half  = 1500;
  int unsigned pclk_half = 2500;
  logic        clk       = 1'b0;
  logic        pclk      = 1'b0;

  initial begin
    #(2 * $urandom_range(450, 0));
    forever #(clk_half) clk = ~clk;
  end

  initial begin
    #(2 * $urandom_range(2000, 0));
    forever #(pclk_half) pclk = ~pclk;
  end

  longint clk_count  = 0;
  longint pclk_count = 0;

  always @(posedge clk) clk_count <= clk_count + 1;
  always @(posedge pclk) pclk_count <= pclk_count + 1;

  // Resets, synchronized as in the top level
  logic rst_n_in    = 1'b1;
  logic preset_n_in = 1'b1;
  logic core_rst_n;
  logic apb_rst_n;

  lmc_sync #(
    .WIDTH (1)
  ) u_core_rst_sync (
    .clk   (clk),
    .rst_n (rst_n_in),
    .d     (1'b1),
    .q     (core_rst_n)
  );

  lmc_sync #(
    .WIDTH (1)
  ) u_apb_rst_sync (
    .clk   (pclk),
    .rst_n (preset_n_in),
    .d     (1'b1),
    .q     (apb_rst_n)
  );

  // Device ports
  logic                           apb_psel    = 1'b0;
  logic                           apb_penable = 1'b0;
  logic                           apb_pwrite  = 1'b0;
  logic [11:0]                    apb_paddr   = '0;
  logic [31:0]                    apb_pwdata  = '0;
  logic [31:0]                    apb_prdata;
  logic                           apb_pready;
  logic                           apb_pslverr;
  logic                           cdc_regs_req;
  logic                           cdc_regs_write;
  logic [11:0]                    cdc_regs_addr;
  logic [31:0]                    cdc_regs_wdata;
  logic                           regs_cdc_ack;
  logic [31:0]                    regs_cdc_rdata;
  logic                           regs_cdc_error;
  lmc_cfg_t                       regs_all_cfg;
  lmc_commit_req_t                regs_seq_commit;
  logic                           seq_regs_commit_apply = 1'b0;
  logic                           seq_regs_busy         = 1'b0;
  logic                           seq_regs_spare_done   = 1'b0;
  lmc_spare_wr_t                  regs_seq_spare_start;
  lmc_spare_wr_t                  regs_map_spare_wr;
  logic [LMC_SPARE_IDX_W-1:0]     regs_map_spare_raddr;
  lmc_spare_ent_t                 map_regs_spare_rdata;
  logic                           regs_init_start;
  logic [3:0]                     init_regs_state       = LMC_INIT_WAIT_START;
  logic                           init_all_done         = 1'b0;
  logic [6:0]                     queue_regs_rd_count   = '0;
  logic [6:0]                     queue_regs_wr_count   = '0;
  logic [LMC_LAYERS_MAX-1:0][2:0] slot_regs_data_slots  = '0;
  logic [2:0]                     slot_regs_total_slots = '0;
  logic [LMC_LAYERS_MAX-1:0][4:0] pwr_regs_debt         = '0;
  logic [1:0]                     pwr_regs_state        = '0;
  logic [1:0]                     host_regs_decerr      = '0;
  lmc_err_event_t                 slot_regs_err         = '0;
  lmc_err_event_t                 queue_regs_err        = '0;
  lmc_err_event_t                 scrub_regs_err        = '0;
  logic                           irq;

  lmc_apb_cdc u_cdc (
    .pclk           (pclk),
    .preset_n       (apb_rst_n),
    .clk            (clk),
    .rst_n          (core_rst_n),
    .apb_psel       (apb_psel),
    .apb_penable    (apb_penable),
    .apb_pwrite     (apb_pwrite),
    .apb_paddr      (apb_paddr),
    .apb_pwdata     (apb_pwdata),
    .apb_prdata     (apb_prdata),
    .apb_pready     (apb_pready),
    .apb_pslverr    (apb_pslverr),
    .cdc_regs_req   (cdc_regs_req),
    .cdc_regs_write (cdc_regs_write),
    .cdc_regs_addr  (cdc_regs_addr),
    .cdc_regs_wdata (cdc_regs_wdata),
    .regs_cdc_ack   (regs_cdc_ack),
    .regs_cdc_rdata (regs_cdc_rdata),
    .regs_cdc_error (regs_cdc_error)
  );

  lmc_regs u_regs (
    .clk                   (clk),
    .rst_n                 (core_rst_n),
    .cdc_regs_req          (cdc_regs_req),
    .cdc_regs_write        (cdc_regs_write),
    .cdc_regs_addr         (cdc_regs_addr),
    .cdc_regs_wdata        (cdc_regs_wdata),
    .regs_cdc_ack          (regs_cdc_ack),
    .regs_cdc_rdata        (regs_cdc_rdata),
    .regs_cdc_error        (regs_cdc_error),
    .regs_all_cfg          (regs_all_cfg),
    .regs_seq_commit       (regs_seq_commit),
    .seq_regs_commit_apply (seq_regs_commit_apply),
    .seq_regs_busy         (seq_regs_busy),
    .seq_regs_spare_done   (seq_regs_spare_done),
    .regs_seq_spare_start  (regs_seq_spare_start),
    .regs_map_spare_wr     (regs_map_spare_wr),
    .regs_map_spare_raddr  (regs_map_spare_raddr),
    .map_regs_spare_rdata  (map_regs_spare_rdata),
    .regs_init_start       (regs_init_start),
    .init_regs_state       (init_regs_state),
    .init_all_done         (init_all_done),
    .queue_regs_rd_count   (queue_regs_rd_count),
    .queue_regs_wr_count   (queue_regs_wr_count),
    .slot_regs_data_slots  (slot_regs_data_slots),
    .slot_regs_total_slots (slot_regs_total_slots),
    .pwr_regs_debt         (pwr_regs_debt),
    .pwr_regs_state        (pwr_regs_state),
    .host_regs_decerr      (host_regs_decerr),
    .slot_regs_err         (slot_regs_err),
    .queue_regs_err        (queue_regs_err),
    .scrub_regs_err        (scrub_regs_err),
    .irq                   (irq)
  );

  regs_model      m;
  lmc_spare_ent_t spare_table[32];

  // Testbench state shared by the processes below
  int     writes_in_flight = 0;
  int     core_falls       = 0;
  longint last_fall_edge   = -1000;
  longint last_rise_edge   = -1000;
  longint core_release_clk = 0;
  longint clear_clk_lo     = 0;
  longint clear_clk_hi     = 0;
  int     init_pulses      = 0;
  bit     seq_hold         = 0;
  bit     seq_busy_hold    = 0;
  bit     spare_hold       = 0;
  int     normal_wait_max  = 0;
  bit     cfg_check_on     = 1;
  string  phase            = "start";

  // Figures reported at the end of each reset test
  int     abandoned_writes = 0;
  int     landed_writes    = 0;
  int     kept_writes      = 0;
  longint extra_max        = -100;
  int     core_resets      = 0;
  int     short_resets     = 0;
  int     refused_traffic  = 0;
  int     normal_traffic   = 0;

  function automatic void fail(string reason);
    $display("TEST FAILED: %s (phase %s, time %0t)", reason, phase, $time);
    $fatal(1, reason);
  endfunction

  function automatic void step(string name);
    phase = name;
    $display("[%0t] %s", $time, name);
  endfunction

  // Watchdog
  initial begin
    wait (clk_count > WATCHDOG_CYCLES);
    fail("watchdog expired");
  end

  // Sparing table behind the address map
  always_comb map_regs_spare_rdata = spare_table[regs_map_spare_raddr];

  always @(posedge clk) begin
    if (core_rst_n && regs_map_spare_wr.valid) begin
      lmc_spare_ent_t staged;
      staged = '{
        valid: m.value[SPARE_TARGET][31],
        layer: m.value[SPARE_TARGET][2:0],
        bank: m.value[SPARE_TARGET][7:4],
        row: m.value[SPARE_ROWS][15:0],
        spare_row: m.value[SPARE_ROWS][31:16]
      };
      if (regs_map_spare_wr.index != m.value[SPARE_INDEX][4:0] || regs_map_spare_wr.entry != staged) begin
        fail("sparing table write does not carry the staged entry");
      end
      spare_table[regs_map_spare_wr.index]   <= regs_map_spare_wr.entry;
      m.spare_table[regs_map_spare_wr.index] = regs_map_spare_wr.entry;
    end
  end

  // Live sparing copy engine stand-in
  initial begin
    forever begin
      @(posedge clk);
      if (core_rst_n && regs_seq_spare_start.valid) begin
        if (regs_seq_spare_start.index != m.value[SPARE_INDEX][4:0]
            || regs_seq_spare_start.entry != '{1'b1, m.value[SPARE_TARGET][2:0], m.value[SPARE_TARGET][7:4],
                                               m.value[SPARE_ROWS][15:0], m.value[SPARE_ROWS][31:16]}) begin
          fail("sparing copy start does not carry the staged entry");
        end
        repeat ($urandom_range(40, 10)) @(posedge clk);
        while (spare_hold && core_rst_n) @(posedge clk);
        if (core_rst_n) begin
          seq_regs_spare_done <= 1'b1;
          @(posedge clk);
          seq_regs_spare_done <= 1'b0;
          m.spare_busy    = 0;
          m.int_status[2] = 1;
        end
      end
    end
  end

  // Sequencer stand-in: apply the pending commit after a random delay
  initial begin
    forever begin
      @(posedge clk);
      if (!core_rst_n) begin
        seq_regs_busy         <= 1'b0;
        seq_regs_commit_apply <= 1'b0;
      end else if (regs_seq_commit.valid) begin
        seq_regs_busy <= 1'b1;
        if (m.pending && !seq_hold) begin
          bit switching;
          int delay;
          if (regs_seq_commit.map_change != m.pend_map || regs_seq_commit.switch_set != m.pend_switch
              || regs_seq_commit.new_set != m.pend_new_set) begin
            fail($sformatf("commit request %p, expected map %0d switch %0d set %0d", regs_seq_commit,
                           m.pend_map, m.pend_switch, m.pend_new_set));
          end
          switching = m.pend_switch;
          delay     = $urandom_range(6, 0);
          repeat (delay) @(posedge clk);
          if (core_rst_n && regs_seq_commit.valid) begin
            seq_regs_commit_apply <= 1'b1;
            @(posedge clk);
            seq_regs_commit_apply <= 1'b0;
            if (core_rst_n) begin
              m.apply();
              repeat (switching ? $urandom_range(30, 3) : 1) @(posedge clk);
              while (seq_busy_hold && core_rst_n) @(posedge clk);
              seq_regs_busy <= 1'b0;
              if (switching) begin
                @(posedge clk);
                if (core_rst_n) m.switch_end();
              end
            end
          end
        end
      end
    end
  end

  // Count init-start pulses
  always @(posedge clk) begin
    if (core_rst_n && regs_init_start) init_pulses <= init_pulses + 1;
  end

  // Compare the active record with the model whenever no write is in flight
  always @(negedge clk) begin
    if (core_rst_n && cfg_check_on && writes_in_flight == 0) begin
      lmc_cfg_t expected;
      expected = m.cfg();
      if (regs_all_cfg !== expected) begin
        $display("active %p", regs_all_cfg);
        $display("model  %p", expected);
        fail("active configuration differs from the model");
      end
    end
  end

  // Wait an odd number of ps past the current time. Clock edges fall on even
  // times, so a reset edge placed this way is never in a clock time step.
  task automatic odd_delay(input int unsigned length);
    int unsigned delay;
    delay = length;
    if ((($time + delay) % 2) == 0) delay++;
    #(delay);
  endtask

  // Core reset edges with their bookkeeping in pclk edges
  task automatic core_reset_assert();
    rst_n_in = 1'b0;
    core_falls++;
    last_fall_edge = pclk_count;
    m.reset();
  endtask

  task automatic core_reset_release();
    rst_n_in       = 1'b1;
    last_rise_edge = pclk_count;
  endtask

  task automatic core_reset_pulse(input int unsigned length);
    odd_delay(1);
    core_reset_assert();
    odd_delay(length);
    core_reset_release();
  endtask

  always @(posedge core_rst_n) core_release_clk = clk_count;

  // One APB transfer. The master drives on the falling edge of pclk, so the
  // slave samples settled values, and the setup phase starts at the next edge.
  task automatic apb_xfer(input int addr, input bit write, input logic [31:0] wdata, output apb_result_t r);
    r = '{default: 0};
    r.falls_before = core_falls;
    r.start_clk    = clk_count;
    if (write) writes_in_flight++;
    @(negedge pclk);
    apb_psel    = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite  = write;
    apb_paddr   = 12'(addr);
    apb_pwdata  = write ? wdata : $urandom;
    @(negedge pclk);
    r.access_edge = pclk_count;
    apb_penable   = 1'b1;
    forever begin
      if (!preset_n_in || !apb_rst_n) break;
      if (apb_pready) begin
        r.done  = 1;
        r.error = apb_pslverr;
        r.rdata = apb_prdata;
        break;
      end
      @(negedge pclk);
      r.wait_cycles++;
      if (r.wait_cycles > APB_TIMEOUT) fail($sformatf("APB transfer to 0x%03h hung", addr));
    end
    if (r.done) @(negedge pclk);
    r.end_edge        = pclk_count;
    r.end_clk         = clk_count;
    r.falls_after     = core_falls;
    r.core_low_at_end = !rst_n_in;
    apb_psel    = 1'b0;
    apb_penable = 1'b0;
    if (write) writes_in_flight--;
  endtask

  // Transfer with the expected outcome from the model, outside any reset
  task automatic apb_write(input int addr, input logic [31:0] data);
    apb_result_t r;
    bit          refused;
    refused = m.write_refused(addr, data);
    apb_xfer(addr, 1'b1, data, r);
    if (!r.done) fail("write abandoned outside a reset");
    if (r.error != refused) begin
      fail($sformatf("write 0x%08h to 0x%03h: PSLVERR %0d, expected %0d", data, addr, r.error, refused));
    end
    if (r.rdata != '0) fail("read data not zero on a write");
    if (!refused) m.write(addr, data);
    if (r.wait_cycles > normal_wait_max) normal_wait_max = r.wait_cycles;
  endtask

  task automatic apb_read(input int addr, output logic [31:0] data, output bit error);
    apb_result_t r;
    apb_xfer(addr, 1'b0, '0, r);
    if (!r.done) fail("read abandoned outside a reset");
    data  = r.rdata;
    error = r.error;
    if (r.error && r.rdata != '0) fail("read data not zero on an error");
    if (r.wait_cycles > normal_wait_max) normal_wait_max = r.wait_cycles;
  endtask

  task automatic apb_read_check(input int addr);
    logic [31:0] data;
    bit          error;
    apb_read(addr, data, error);
    if (error != m.read_refused(addr)) fail($sformatf("read of 0x%03h: PSLVERR %0d", addr, error));
    if (!error && data !== m.read(addr)) begin
      fail($sformatf("read of 0x%03h: 0x%08h, expected 0x%08h", addr, data, m.read(addr)));
    end
  endtask

  // Read every register of the map except the free-running cycle counter
  task automatic check_all_registers();
    foreach (m.table_q[i]) begin
      if (m.table_q[i].offset != CYCLES) apb_read_check(m.table_q[i].offset);
    end
  endtask

  // CYCLES counts from a start that lies between two clk stamps
  task automatic check_cycles(input longint start_lo, input longint start_hi);
    apb_result_t r;
    longint      low;
    longint      high;
    apb_xfer(CYCLES, 1'b0, '0, r);
    low  = r.start_clk - start_hi - 2;
    high = r.end_clk - start_lo + 2;
    if (!r.done || r.error || longint'(r.rdata) < low || longint'(r.rdata) > high) begin
      fail($sformatf("CYCLES is %0d, expected %0d to %0d", r.rdata, low, high));
    end
  endtask

  task automatic pclk_cycles(input int count);
    repeat (count) @(posedge pclk);
  endtask

  task automatic clk_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  // Wait until the sequencer stand-in has finished the pending commit
  task automatic wait_commit();
    int guard;
    guard = 0;
    while (m.pending || m.switch_busy || regs_seq_commit.valid || seq_regs_busy) begin
      @(posedge clk);
      guard++;
      if (guard > 2000) fail("commit never completed");
    end
    @(posedge pclk);
  endtask

  // Random value for a writable register that is legal to write
  function automatic logic [31:0] legal_value(int offset);
    logic [31:0] data;
    data = $urandom;
    if (offset == BOOT) data[1:0] = 2'($urandom_range(3, 1));
    if (offset == ts_reg(0, TS_LAT_INDEX) || offset == ts_reg(1, TS_LAT_INDEX)) begin
      data[5:0]  = 6'($urandom_range(63, LATENCY_READ_MIN));
      data[13:8] = 6'($urandom_range(63, LATENCY_WRITE_MIN));
    end
    return data;
  endfunction

  // Full reset of both domains with random release order
  task automatic reset_all();
    core_reset_assert();
    preset_n_in = 1'b0;
    init_regs_state  <= LMC_INIT_WAIT_START;
    init_all_done    <= 1'b0;
    seq_hold      = 0;
    seq_busy_hold = 0;
    spare_hold    = 0;
    foreach (spare_table[i]) spare_table[i] = '0;
    foreach (m.spare_table[i]) m.spare_table[i] = '0;
    drive_quiet();
    #($urandom_range(20000, 5000));
    repeat (3) @(posedge pclk);
    repeat (3) @(posedge clk);
    $asserton;
    if ($urandom_range(1, 0) != 0) begin
      core_reset_release();
      odd_delay($urandom_range(8000, 0));
      preset_n_in = 1'b1;
    end else begin
      preset_n_in = 1'b1;
      odd_delay($urandom_range(8000, 0));
      core_reset_release();
    end
    wait (core_rst_n && apb_rst_n);
    m.init_state    = LMC_INIT_WAIT_START;
    m.init_all_done = 0;
    pclk_cycles(12);
  endtask

  task automatic drive_quiet();
    queue_regs_rd_count   <= '0;
    queue_regs_wr_count   <= '0;
    slot_regs_data_slots  <= '0;
    slot_regs_total_slots <= '0;
    host_regs_decerr      <= '0;
    slot_regs_err         <= '0;
    queue_regs_err        <= '0;
    scrub_regs_err        <= '0;
    m.rd_count = 0;
    m.wr_count = 0;
  endtask

  // Status inputs with random values
  task automatic drive_status_inputs();
    @(posedge clk);
    for (int l = 0; l < 8; l++) pwr_regs_debt[l] <= 5'($urandom);
    pwr_regs_state <= 2'($urandom_range(2, 0));
    @(posedge clk);
    m.pwr_debt  = pwr_regs_debt;
    m.pwr_state = pwr_regs_state;
  endtask

  // Initialization steps as the PHY interface reports them
  task automatic set_init_state(input logic [3:0] state);
    logic [3:0] previous;
    previous = m.init_state;
    @(posedge clk);
    init_regs_state <= state;
    @(posedge clk);
    m.init_state = state;
    if (state == LMC_INIT_DONE && !(previous inside {LMC_INIT_DONE, LMC_INIT_RETRAIN_PREP, LMC_INIT_RETRAINING})) begin
      m.int_status[0] = 1;
    end
    if (previous == LMC_INIT_RETRAINING && state != LMC_INIT_RETRAINING) m.int_status[7] = 1;
    @(posedge pclk);
  endtask

  task automatic expect_interrupts();
    logic [31:0] data;
    bit          error;
    clk_cycles(4);
    @(posedge pclk);
    apb_read(INT_STATUS, data, error);
    if (error || data[7:0] != m.int_status) begin
      fail($sformatf("INT_STATUS 0x%02h, expected 0x%02h", data[7:0], m.int_status));
    end
    if (irq != ((m.int_status & m.value[INT_ENABLE][7:0]) != 0)) fail("irq does not match INT_STATUS and INT_ENABLE");
  endtask

  // Reset values and the address map
  task automatic test_reset_values();
    logic [31:0] data;
    bit          error;
    step("reset values of every register");
    check_all_registers();
    check_cycles(core_release_clk, core_release_clk);
    if (irq !== 1'b0) fail("irq high after reset");

    step("unmapped and misaligned addresses");
    for (int offset = 0; offset < 4096; offset += 4) begin
      reg_info_t info;
      if (!m.find(offset, info)) begin
        apb_read(offset, data, error);
        if (!error) fail($sformatf("read of unmapped 0x%03h completed without PSLVERR", offset));
        if ($urandom_range(7, 0) == 0) apb_write(offset, $urandom);
      end
    end
    for (int i = 0; i < 16; i++) begin
      int offset;
      offset = 4 * $urandom_range(400, 0) + $urandom_range(3, 1);
      apb_read(offset, data, error);
      if (!error) fail("misaligned read completed without PSLVERR");
      apb_write(offset, $urandom);
    end
  endtask

  // Every writable field before initialization
  task automatic test_write_read();
    step("write and read every writable field");
    for (int pass = 0; pass < 3; pass++) begin
      foreach (m.table_q[i]) begin
        reg_info_t info;
        logic [31:0] data;
        info = m.table_q[i];
        if (info.cls inside {CLS_LIVE, CLS_STATIC, CLS_SHADOW}) begin
          data = pass == 0 ? 32'hFFFF_FFFF : pass == 1 ? 32'h0 : legal_value(info.offset);
          apb_write(info.offset, data);
          apb_read_check(info.offset);
        end
      end
    end
    check_all_registers();

    step("status writes and other refused accesses before INIT.START");
    foreach (m.table_q[i]) begin
      if (m.table_q[i].cls == CLS_STATUS) apb_write(m.table_q[i].offset, $urandom);
    end
    apb_write(BOOT, 32'h0000_0010);
    for (int set = 0; set < 2; set++) begin
      apb_write(ts_reg(set, TS_LAT_INDEX), 32'h0000_3F01);
      apb_write(ts_reg(set, TS_LAT_INDEX), 32'h0001_033F);
      apb_write(ts_reg(set, TS_LAT_INDEX), 32'h0000_0402);
    end
    apb_write(COMMIT, 32'h1);
    apb_write(COMMIT, 32'h0);
    apb_write(INIT, 32'h0);
    apb_write(SPARE_CMD, 32'h2);
    apb_write(SPARE_CMD, 32'h3);
    check_all_registers();
    if (init_pulses != 0) fail("INIT.START pulse without a start");
  endtask

  // Program a configuration and start initialization
  task automatic test_init();
    step("program the configuration and INIT.START");
    foreach (m.table_q[i]) begin
      reg_info_t info;
      info = m.table_q[i];
      if (info.cls inside {CLS_STATIC, CLS_SHADOW} && $urandom_range(2, 0) != 0) begin
        apb_write(info.offset, legal_value(info.offset));
      end
    end
    apb_write(INIT, 32'h1);
    clk_cycles(3);
    if (init_pulses != 1) fail($sformatf("%0d INIT.START pulses", init_pulses));
    apb_read_check(STATUS);

    step("initialization steps, status and interrupts");
    drive_status_inputs();
    apb_write(INT_ENABLE, 32'h81);
    set_init_state(LMC_INIT_WAIT_PHY);
    apb_read_check(STATUS);
    set_init_state(LMC_INIT_MODE_REGS);
    set_init_state(LMC_INIT_TRAINING);
    apb_read_check(STATUS);
    set_init_state(LMC_INIT_REFRESH);
    apb_read_check(REF_DEBT0);
    apb_read_check(REF_DEBT1);
    @(posedge clk);
    init_all_done   <= 1'b1;
    m.init_all_done = 1;
    set_init_state(LMC_INIT_DONE);
    apb_read_check(STATUS);
    expect_interrupts();
    apb_write(INT_CLEAR, 32'h1);
    expect_interrupts();
    set_init_state(LMC_INIT_RETRAIN_PREP);
    set_init_state(LMC_INIT_RETRAINING);
    apb_read_check(STATUS);
    set_init_state(LMC_INIT_DONE);
    expect_interrupts();
    apb_write(INT_CLEAR, 32'h80);
    expect_interrupts();

    step("refused accesses after INIT.START");
    apb_write(INIT, 32'h1);
    apb_write(BOOT, 32'h1);
    for (int set = 0; set < 2; set++) begin
      apb_write(ts_reg(set, $urandom_range(8, 0)), $urandom);
      apb_write(mr_reg(set, $urandom_range(7, 0)), $urandom);
    end
    clk_cycles(3);
    if (init_pulses != 1) fail("second INIT.START pulse");
    check_all_registers();
  endtask

  // Random commits of random groups
  task automatic test_commits();
    int inactive;
    step("commits of random shadow groups");
    for (int n = 0; n < 24; n++) begin
      inactive = 1 - m.active_set();
      if ($urandom_range(1, 0) != 0) apb_write('h040 + 4 * $urandom_range(8, 0), $urandom);
      if ($urandom_range(1, 0) != 0) apb_write(SCHED + 4 * $urandom_range(2, 0), $urandom);
      if ($urandom_range(1, 0) != 0) apb_write(REFRESH + 4 * $urandom_range(2, 0), $urandom);
      if ($urandom_range(1, 0) != 0) apb_write(SCRUB + 4 * $urandom_range(1, 0), $urandom);
      if ($urandom_range(1, 0) != 0) apb_write(ts_reg(inactive, $urandom_range(8, 0)), $urandom);
      if ($urandom_range(1, 0) != 0) apb_write(mr_reg(inactive, $urandom_range(7, 0)), $urandom);
      if ($urandom_range(3, 0) == 0) apb_write(TIMING_SEL, $urandom_range(1, 0));
      seq_hold = $urandom_range(2, 0) == 0;
      apb_write(COMMIT, 32'h1);
      if (seq_hold) begin
        apb_read_check(STATUS);
        apb_write('h040 + 4 * $urandom_range(8, 0), $urandom);
        apb_write(ts_reg(inactive, 0), $urandom);
        apb_write(COMMIT, 32'h1);
        apb_write(COMMIT, 32'h0);
        apb_write(CTRL, $urandom);
        apb_read_check(STATUS);
        pclk_cycles($urandom_range(20, 1));
        seq_hold = 0;
      end
      wait_commit();
      apb_read_check(STATUS);
      expect_interrupts();
      apb_write(INT_CLEAR, 32'h2);
    end

    step("both timing sets locked while a switch runs");
    apb_write(TIMING_SEL, 32'(1 - m.active_set()));
    seq_busy_hold = 1;
    apb_write(COMMIT, 32'h1);
    while (m.pending) @(posedge clk);
    @(posedge pclk);
    apb_read_check(STATUS);
    apb_write(ts_reg(0, 2), $urandom);
    apb_write(ts_reg(1, 2), $urandom);
    apb_write(mr_reg(0, 1), $urandom);
    apb_write(SCHED, $urandom);
    seq_busy_hold = 0;
    wait_commit();
    apb_read_check(STATUS);
    apb_write(ts_reg(1 - m.active_set(), 2), $urandom);
    apb_write(ts_reg(m.active_set(), 2), $urandom);
    apb_write(COMMIT, 32'h1);
    wait_commit();
    expect_interrupts();
    apb_write(INT_CLEAR, 32'h2);
    check_all_registers();
  endtask

  // Direct table writes and live copies
  task automatic test_sparing();
    step("sparing table writes and read-back");
    for (int n = 0; n < 6; n++) begin
      apb_write(SPARE_INDEX, $urandom);
      apb_write(SPARE_TARGET, $urandom);
      apb_write(SPARE_ROWS, $urandom);
      apb_write(SPARE_CMD, 32'h1);
      clk_cycles(4);
      @(posedge pclk);
      apb_read_check(SPARE_READ_TARGET);
      apb_read_check(SPARE_READ_ROWS);
    end

    step("live sparing copy");
    spare_hold = 1;
    apb_write(SPARE_INDEX, $urandom);
    apb_write(SPARE_TARGET, $urandom);
    apb_write(SPARE_ROWS, $urandom);
    apb_write(SPARE_CMD, 32'h2);
    apb_read_check(STATUS);
    apb_write(SPARE_CMD, 32'h1);
    apb_write(SPARE_CMD, 32'h2);
    spare_hold = 0;
    while (m.spare_busy) @(posedge clk);
    clk_cycles(2);
    @(posedge pclk);
    apb_read_check(STATUS);
    expect_interrupts();
    apb_write(INT_CLEAR, 32'h4);
    apb_write(SPARE_CMD, 32'h3);
    check_all_registers();
  endtask

  // Performance counters from driven inputs
  task automatic drive_counters(input int cycles);
    for (int n = 0; n < cycles; n++) begin
      logic [7:0][2:0] data;
      logic [2:0]      total;
      int              rd;
      int              wr;
      @(posedge clk);
      for (int l = 0; l < 8; l++) data[l] = 3'($urandom_range(4, 0));
      total = 3'($urandom_range(4, 0));
      rd    = $urandom_range(64, 0);
      wr    = $urandom_range(64, 0);
      slot_regs_data_slots  <= data;
      slot_regs_total_slots <= total;
      queue_regs_rd_count   <= 7'(rd);
      queue_regs_wr_count   <= 7'(wr);
      m.count(SLOTS, total);
      for (int l = 0; l < 8; l++) m.count(SLOT_DATA0 + 4 * l, data[l]);
      m.count(RD_OCC_SUM, rd);
      m.count(WR_OCC_SUM, wr);
      if (rd > m.rd_max) m.rd_max = rd;
      if (wr > m.wr_max) m.wr_max = wr;
    end
    @(posedge clk);
    drive_quiet();
    clk_cycles(4);
    @(posedge pclk);
  endtask

  task automatic check_counters();
    for (int offset = 'h400; offset <= 'h414; offset += 4) begin
      if (offset != CYCLES) apb_read_check(offset);
    end
    for (int l = 0; l < 8; l++) apb_read_check(SLOT_DATA0 + 4 * l);
    for (int k = 0; k < 7; k++) apb_read_check(ERR_CE + 4 * k);
  endtask

  task automatic test_counters();
    apb_result_t r;
    step("performance counters");
    drive_counters($urandom_range(3000, 500));
    check_counters();
    drive_counters($urandom_range(500, 50));
    check_counters();

    step("counter clear");
    apb_xfer(CLEAR, 1'b1, 32'h1, r);
    if (!r.done || r.error) fail("CLEAR.COUNTERS refused");
    m.clear_counters();
    clear_clk_lo = r.start_clk;
    clear_clk_hi = r.end_clk;
    check_counters();
    check_cycles(clear_clk_lo, clear_clk_hi);
    drive_counters(200);
    check_counters();
  endtask

  // Error events, including several in one cycle
  task automatic drive_errors(input int cycles, input int density);
    for (int n = 0; n < cycles; n++) begin
      lmc_err_event_t ev[3];
      logic [2:0]     valid;
      int             kind[3];
      log_entry_t     entry[3];
      int unsigned    decerr;
      @(posedge clk);
      for (int src = 0; src < 3; src++) begin
        ev[src]            = '0;
        valid[src]         = $urandom_range(99, 0) < density;
        kind[src]          = $urandom_range(6, 1);
        ev[src].valid      = valid[src];
        ev[src].kind       = lmc_err_kind_e'(kind[src]);
        ev[src].addr       = lmc_dram_addr_t'($urandom);
        ev[src].addr.row   = 16'($urandom);
        ev[src].words      = 8'($urandom);
        entry[src].kind    = kind[src];
        entry[src].words   = ev[src].words;
        entry[src].layer   = ev[src].addr.layer;
        entry[src].bank    = {ev[src].addr.bank_group, ev[src].addr.bank};
        entry[src].col     = ev[src].addr.col;
        entry[src].row     = ev[src].addr.row;
      end
      // A read and a write may each end out of range in one cycle
      decerr = ($urandom_range(99, 0) < density) + ($urandom_range(99, 0) < density);
      slot_regs_err    <= ev[0];
      queue_regs_err   <= ev[1];
      scrub_regs_err   <= ev[2];
      host_regs_decerr <= 2'(decerr);
      m.error_events(valid, kind, entry);
      m.count(ERR_DECERR, decerr);
    end
    @(posedge clk);
    drive_quiet();
    clk_cycles(4);
    @(posedge pclk);
  endtask

  task automatic drain_log();
    int guard;
    guard = 0;
    while (m.log_q.size() != 0) begin
      apb_read_check(ERR_LOG_STATUS);
      apb_read_check(ERR_LOG_INFO);
      apb_read_check(ERR_LOG_ADDR);
      apb_read_check(ERR_LOG_ROW);
      apb_write(CLEAR, 32'h2);
      guard++;
      if (guard > 20) fail("error log never drained");
    end
    apb_read_check(ERR_LOG_STATUS);
    apb_read_check(ERR_LOG_INFO);
  endtask

  task automatic test_error_log();
    step("error events one per cycle");
    apb_write(INT_ENABLE, 32'h78);
    drive_errors(12, 15);
    check_counters();
    expect_interrupts();
    drain_log();

    step("simultaneous error events and log overflow");
    drive_errors(1, 100);
    drive_errors(3, 100);
    check_counters();
    expect_interrupts();
    drain_log();
    apb_write(CLEAR, 32'h4);
    apb_read_check(ERR_LOG_STATUS);
    drive_errors(40, 60);
    check_counters();
    expect_interrupts();
    apb_read_check(ERR_LOG_STATUS);
    apb_write(CLEAR, 32'h6);
    apb_read_check(ERR_LOG_STATUS);
    drive_errors(6, 30);
    drain_log();
    check_counters();

    step("interrupt enable and clear");
    for (int n = 0; n < 8; n++) begin
      apb_write(INT_ENABLE, $urandom);
      expect_interrupts();
      apb_write(INT_CLEAR, $urandom);
      expect_interrupts();
    end
    apb_write(INT_CLEAR, 32'hFF);
    expect_interrupts();

    step("counter clear after error events");
    apb_write(CLEAR, 32'h1);
    check_counters();
  endtask

  // APB reset in the middle of a write
  task automatic test_apb_reset();
    int targets[6];
    targets = '{SPARE_ROWS, SPARE_TARGET, INT_ENABLE, 'h058, SCHED, ts_reg(1 - m.active_set(), 0)};
    step("APB reset in the middle of a write");
    for (int n = 0; n < 24; n++) begin
      int          target;
      logic [31:0] old_value;
      logic [31:0] new_value;
      reg_info_t   info;
      apb_result_t w;
      apb_result_t r;
      longint      extra;
      target = targets[$urandom_range(5, 0)];
      void'(m.find(target, info));
      old_value = m.value[target];
      new_value = ~old_value & info.mask;
      fork
        apb_xfer(target, 1'b1, new_value, w);
        begin
          odd_delay($urandom_range(12 * 2 * pclk_half, 0));
          preset_n_in = 1'b0;
          odd_delay($urandom_range(3 * 2 * pclk_half, 100));
          preset_n_in = 1'b1;
        end
      join
      wait (apb_rst_n);
      if (w.done && w.error) fail("write refused around an APB reset");
      if (w.done) begin
        m.write(target, new_value);
      end else begin
        // Start a transfer in the first cycle out of reset
        abandoned_writes++;
        apb_xfer(target, 1'b0, '0, r);
        if (!r.done || r.error) fail("first read after an APB reset failed");
        extra = r.wait_cycles - normal_wait_max;
        if (extra > APB_RESET_EXTRA) fail($sformatf("access after APB reset extended by %0d cycles", extra));
        if (extra > extra_max) extra_max = extra;
        if (r.rdata == new_value) begin
          m.write(target, new_value);
          landed_writes++;
        end else if (r.rdata == old_value) begin
          kept_writes++;
        end else begin
          fail($sformatf("interrupted write left 0x%08h (old 0x%08h, new 0x%08h)", r.rdata, old_value, new_value));
        end
      end
      pclk_cycles($urandom_range(3, 0));
    end
    check_all_registers();
    $display("  %0d writes abandoned: %0d landed, %0d kept the old value, largest extra wait %0d cycles",
             abandoned_writes, landed_writes, kept_writes, extra_max);
  endtask

  // Core resets of random length under APB traffic
  task automatic traffic_transfer(input int target, input bit write);
    apb_result_t r;
    logic [31:0] data;
    data = legal_value(target);
    apb_xfer(target, write, data, r);
    if (!r.done) fail("transfer abandoned without an APB reset");
    if (r.error) refused_traffic++;
    else normal_traffic++;

    // Windows around the latest core reset
    if (r.core_low_at_end && r.end_edge > last_fall_edge + FALL_WINDOW && !r.error) begin
      fail($sformatf("transfer completed normally while the core was in reset (access edge %0d, end edge %0d, fall %0d)",
                     r.access_edge, r.end_edge, last_fall_edge));
    end
    if (!r.core_low_at_end && r.falls_before == r.falls_after && r.access_edge > last_rise_edge + RISE_WINDOW
        && r.error) begin
      fail($sformatf("PSLVERR outside the reset window (access edge %0d, rise %0d)", r.access_edge,
                     last_rise_edge));
    end

    // Effects of a normal completion with no reset during the transfer
    if (!r.error && r.falls_before == r.falls_after) begin
      if (write) begin
        m.write(target, data);
      end else if (r.rdata != m.read(target)) begin
        fail($sformatf("read of 0x%03h under resets: 0x%08h, expected 0x%08h", target, r.rdata, m.read(target)));
      end
    end
  endtask

  task automatic test_core_reset();
    int targets[8];
    bit traffic_done;
    targets = '{INT_ENABLE, SPARE_INDEX, SPARE_TARGET, SPARE_ROWS, CTRL, SCHED, 'h04C, ts_reg(0, 3)};
    step("core resets of random length under APB traffic");
    m.init_all_done = 0;
    traffic_done    = 0;
    @(posedge clk);
    init_regs_state <= LMC_INIT_WAIT_START;
    init_all_done   <= 1'b0;
    pwr_regs_state  <= '0;
    pwr_regs_debt   <= '0;
    m.init_state    = LMC_INIT_WAIT_START;
    m.pwr_state     = '0;
    m.pwr_debt      = '0;
    core_reset_pulse(4 * clk_half);
    wait (core_rst_n);
    pclk_cycles(12);
    fork
      begin
        for (int n = 0; n < 400; n++) begin
          traffic_transfer(targets[$urandom_range(7, 0)], $urandom_range(2, 0) != 0);
          if ($urandom_range(3, 0) == 0) pclk_cycles($urandom_range(3, 1));
        end
        traffic_done = 1;
      end
      begin
        while (!traffic_done) begin
          int length;
          #($urandom_range(60 * 2 * pclk_half, 30 * 2 * pclk_half));
          if (traffic_done) break;
          case ($urandom_range(2, 0))
            0: length = $urandom_range(2 * pclk_half - 1, 100);
            1: length = $urandom_range(4 * 2 * pclk_half, 2 * pclk_half);
            default: length = $urandom_range(20 * 2 * pclk_half, 4 * 2 * pclk_half);
          endcase
          core_resets++;
          if (length < 2 * pclk_half) short_resets++;
          core_reset_pulse(length);
        end
      end
    join
    pclk_cycles(20);
    check_all_registers();
    $display("  %0d core resets (%0d shorter than a pclk period), %0d transfers normal, %0d with PSLVERR",
             core_resets, short_resets, normal_traffic, refused_traffic);

    step("access in the first cycle after a core reset");
    for (int n = 0; n < 8; n++) begin
      apb_result_t r;
      logic [31:0] data;
      core_reset_pulse($urandom_range(3 * 2 * pclk_half, 100));

      fork
        // Core side: events in the first core cycle out of reset
        begin
          log_entry_t entry[3];
          int         kind[3];
          wait (core_rst_n);
          slot_regs_err    <= '{valid: 1'b1, kind: LMC_ERR_PHY, addr: lmc_dram_addr_t'($urandom), words: 8'hA5};
          host_regs_decerr <= 2'd2;
          @(posedge clk);
          kind           = '{3, 0, 0};
          entry[0].kind  = 3;
          entry[0].words = 8'hA5;
          entry[0].layer = slot_regs_err.addr.layer;
          entry[0].bank  = {slot_regs_err.addr.bank_group, slot_regs_err.addr.bank};
          entry[0].col   = slot_regs_err.addr.col;
          entry[0].row   = slot_regs_err.addr.row;
          drive_quiet();
          m.error_events(3'b001, kind, entry);
          m.count(ERR_DECERR, 2);
        end

        // APB side: a transfer in the first pclk cycle after the core left reset
        begin
          wait (core_rst_n);
          data = $urandom;
          apb_xfer(INT_ENABLE, 1'b1, data, r);
          if (!r.done) fail("first transfer after a core reset abandoned");
          if (!r.error) m.write(INT_ENABLE, data);
        end
      join
      pclk_cycles(4);
      apb_read_check(INT_ENABLE);
      apb_read_check(ERR_DECERR);
      apb_read_check('h488);
      apb_read_check(ERR_LOG_STATUS);
      apb_read_check(ERR_LOG_INFO);
      apb_read_check(ERR_LOG_ADDR);
      apb_read_check(ERR_LOG_ROW);
      expect_interrupts();
    end
    check_all_registers();
  endtask

  // One clock configuration from reset to the reset tests
  task automatic run_configuration(input int index);
    clk_half  = 2 * $urandom_range(825, 675);
    pclk_half = index == 0 ? 2500 : 2 * $urandom_range(10000, 1250);
    $display("[%0t] clock configuration %0d: clk %0d ps, pclk %0d ps", $time, index, 2 * clk_half, 2 * pclk_half);
    step("reset both domains");
    reset_all();
    normal_wait_max  = 0;
    init_pulses      = 0;
    abandoned_writes = 0;
    landed_writes    = 0;
    kept_writes      = 0;
    extra_max        = -100;
    core_resets      = 0;
    short_resets     = 0;
    refused_traffic  = 0;
    normal_traffic   = 0;
    test_reset_values();
    test_write_read();
    test_init();
    test_commits();
    test_sparing();
    test_counters();
    test_error_log();
    test_apb_reset();
    test_core_reset();
  endtask

  initial begin
    int header_failures;

    // Flops start from random values with no reset edge, so assertions wait for the first reset
    $assertoff;
    m = new();
    #1;
    step("register header check");
    header_failures = lmc_header_check();
    if (header_failures != 0) fail($sformatf("%0d register header checks failed", header_failures));
    for (int index = 0; index < CLOCK_CONFIGS; index++) begin
      run_configuration(index);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
