// Loimaa-MC testbench classes

package lmc_tb_pkg;
  import lmc_pkg::*;

  // Register offsets
  localparam logic [11:0] REG_PARAMS         = 12'h000;
  localparam logic [11:0] REG_QUEUES         = 12'h004;
  localparam logic [11:0] REG_STATUS         = 12'h008;
  localparam logic [11:0] REG_CTRL           = 12'h00C;
  localparam logic [11:0] REG_INIT           = 12'h010;
  localparam logic [11:0] REG_COMMIT         = 12'h014;
  localparam logic [11:0] REG_CLEAR          = 12'h018;
  localparam logic [11:0] REG_BOOT           = 12'h020;
  localparam logic [11:0] REG_REF_DEBT0      = 12'h030;
  localparam logic [11:0] REG_REF_DEBT1      = 12'h034;
  localparam logic [11:0] REG_MAP_CAPACITY   = 12'h040;
  localparam logic [11:0] REG_MAP_LAYER      = 12'h044;
  localparam logic [11:0] REG_MAP_BANK       = 12'h048;
  localparam logic [11:0] REG_MAP_COL0       = 12'h04C;
  localparam logic [11:0] REG_MAP_COL1       = 12'h050;
  localparam logic [11:0] REG_MAP_ROW0       = 12'h054;
  localparam logic [11:0] REG_SCHED          = 12'h080;
  localparam logic [11:0] REG_AGE_CAP        = 12'h084;
  localparam logic [11:0] REG_PAGE           = 12'h088;
  localparam logic [11:0] REG_HIT_LIMIT      = 12'h08C;
  localparam logic [11:0] REG_REFRESH        = 12'h0A0;
  localparam logic [11:0] REG_POWER          = 12'h0A4;
  localparam logic [11:0] REG_SR_IDLE        = 12'h0A8;
  localparam logic [11:0] REG_SCRUB          = 12'h0B0;
  localparam logic [11:0] REG_SCRUB_INTERVAL = 12'h0B4;
  localparam logic [11:0] REG_TIMING_SEL     = 12'h0C0;
  localparam logic [11:0] REG_TS_BASE        = 12'h100;
  localparam logic [11:0] REG_MR_BASE        = 12'h200;
  localparam logic [11:0] REG_CYCLES         = 12'h400;
  localparam logic [11:0] REG_SLOTS          = 12'h404;
  localparam logic [11:0] REG_RD_OCC         = 12'h408;
  localparam logic [11:0] REG_WR_OCC         = 12'h40C;
  localparam logic [11:0] REG_SLOT_DATA      = 12'h440;
  localparam logic [11:0] REG_ERR_CE         = 12'h480;
  localparam logic [11:0] REG_ERR_UE         = 12'h484;
  localparam logic [11:0] REG_ERR_PHY        = 12'h488;
  localparam logic [11:0] REG_ERR_POISON     = 12'h48C;
  localparam logic [11:0] REG_ERR_SCRUB_CE   = 12'h490;
  localparam logic [11:0] REG_ERR_SCRUB_UE   = 12'h494;
  localparam logic [11:0] REG_ERR_DECERR     = 12'h498;
  localparam logic [11:0] REG_INT_STATUS     = 12'h500;
  localparam logic [11:0] REG_INT_ENABLE     = 12'h504;
  localparam logic [11:0] REG_INT_CLEAR      = 12'h508;
  localparam logic [11:0] REG_ERR_LOG_STATUS = 12'h600;
  localparam logic [11:0] REG_ERR_LOG_INFO   = 12'h604;
  localparam logic [11:0] REG_ERR_LOG_ADDR   = 12'h608;
  localparam logic [11:0] REG_ERR_LOG_ROW    = 12'h60C;

  // Register fields
  localparam logic [31:0] STATUS_INIT_BUSY      = 32'h001;
  localparam logic [31:0] STATUS_INIT_DONE      = 32'h002;
  localparam logic [31:0] STATUS_COMMIT_PENDING = 32'h004;
  localparam logic [31:0] STATUS_TIMING_SEL     = 32'h010;
  localparam logic [31:0] STATUS_HALF_RATE      = 32'h020;
  localparam logic [31:0] STATUS_POWER_DOWN     = 32'h040;
  localparam logic [31:0] STATUS_TRAINING       = 32'h100;
  localparam logic [31:0] CLEAR_COUNTERS        = 32'h1;
  localparam logic [31:0] CLEAR_LOG_POP         = 32'h2;
  localparam logic [31:0] CLEAR_LOG_RESET       = 32'h4;
  localparam logic [31:0] INT_INIT_DONE         = 32'h01;
  localparam logic [31:0] INT_COMMIT_DONE       = 32'h02;
  localparam logic [31:0] INT_CE                = 32'h08;
  localparam logic [31:0] INT_UE                = 32'h10;
  localparam logic [31:0] INT_PHY_ERR           = 32'h20;
  localparam logic [31:0] INT_LOG_OVERFLOW      = 32'h40;
  localparam logic [31:0] INT_RETRAIN_DONE      = 32'h80;
  localparam logic [31:0] SCHED_RESET           = 32'h8410_3000;
  localparam logic [5:0]  MAP_ZERO              = 6'd63;

  // Error log kinds
  localparam int unsigned KIND_CE       = 1;
  localparam int unsigned KIND_UE       = 2;
  localparam int unsigned KIND_PHY      = 3;
  localparam int unsigned KIND_POISON   = 4;
  localparam int unsigned KIND_SCRUB_CE = 5;
  localparam int unsigned KIND_SCRUB_UE = 6;

  // AXI response codes
  localparam logic [1:0] RESP_OKAY   = 2'd0;
  localparam logic [1:0] RESP_SLVERR = 2'd2;
  localparam logic [1:0] RESP_DECERR = 2'd3;

  // SECDED data masks of check bits 0 to 7
  localparam logic [63:0] ECC_MASK [8] = '{
    64'hDF04225844B12CB7, 64'hEF0844A88952555B, 64'hF710893112649A6D, 64'h7B2111C22388E38E,
    64'hBD421E043C0F03F0, 64'h3E83E007C00FFC00, 64'hC0FC0007FFF00000, 64'h00FFFFF800000000
  };
  localparam logic [7:0] ECC_POISON = 8'h03;

  typedef enum int unsigned {
    WORD_CLEAN,
    WORD_CORRECTED,
    WORD_UNCORRECTABLE,
    WORD_POISONED
  } lmc_word_state_e;

  // Simulation-wide state kept by the testbench top
  longint unsigned core_cycle;
  int unsigned     error_count;
  string           first_error;
  bit              catching;
  int unsigned     caught_count;

  // Take the queue depth of a netlist synthesized at other entry counts from the command line
  function automatic logic [7:0] queue_entries(input string name);
    int unsigned entries;
    if (!$value$plusargs({name, "=%d"}, entries)) begin
      entries = 64;
    end
    return entries[7:0];
  endfunction

  // While a test plants faults on purpose, errors are counted as caught instead
  function automatic void report_error(input string message);
    if (catching) begin
      caught_count++;
      $display("[%0d] scoreboard caught: %s", core_cycle, message);
      return;
    end
    if (error_count == 0) begin
      first_error = message;
    end
    error_count++;
    if (error_count <= 40) begin
      $display("SCOREBOARD ERROR at cycle %0d: %s", core_cycle, message);
    end
  endfunction

  function automatic void note(input string message);
    $display("[%0d] %s", core_cycle, message);
  endfunction

  function automatic string choose(input bit condition, input string when_true, input string when_false);
    return condition ? when_true : when_false;
  endfunction

  function automatic bit chance(input int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  function automatic logic [LMC_LINE_BITS-1:0] random_line();
    logic [LMC_LINE_BITS-1:0] value;
    for (int index = 0; index < LMC_LINE_BITS / 32; index++) begin
      value[index*32 +: 32] = $urandom;
    end
    return value;
  endfunction

  // Encode one word with the SECDED check masks
  function automatic logic [7:0] ecc_encode(input logic [63:0] data);
    logic [7:0] check;
    for (int bit_index = 0; bit_index < 8; bit_index++) begin
      check[bit_index] = ^(data & ECC_MASK[bit_index]);
    end
    return check;
  endfunction

  // Decode one stored word into its state and corrected data
  function automatic lmc_word_state_e ecc_decode(input logic [63:0] data, input logic [7:0] check,
                                                 output logic [63:0] corrected);
    logic [7:0] syndrome;
    corrected = data;
    syndrome  = check ^ ecc_encode(data);
    if (syndrome == '0) begin
      return WORD_CLEAN;
    end

    // The poison pattern reads as a poisoned word, never as a plain double error
    if (syndrome == ECC_POISON) begin
      return WORD_POISONED;
    end
    if ($countones(syndrome) == 1) begin
      return WORD_CORRECTED;
    end
    for (int data_bit = 0; data_bit < 64; data_bit++) begin
      logic [7:0] column;
      for (int check_bit = 0; check_bit < 8; check_bit++) begin
        column[check_bit] = ECC_MASK[check_bit][data_bit];
      end
      if (column == syndrome) begin
        corrected[data_bit] = ~data[data_bit];
        return WORD_CORRECTED;
      end
    end
    return WORD_UNCORRECTABLE;
  endfunction

  // Stack model access, implemented by the testbench top
  virtual class lmc_stack_handle;
    pure virtual function void configure(input int unsigned layers, input bit merged);
    pure virtual function void load_timing(input int unsigned set, input lmc_timing_t timing);
    pure virtual function void select_set(input int unsigned set);
    pure virtual function void expect_switch(input int unsigned set);
    pure virtual function int unsigned active_set();
    pure virtual function void set_refresh(input bit enable, input bit all_bank);
    pure virtual function void set_refresh_check(input bit enable);
    pure virtual function void set_temp_rate(input logic [1:0] rate);
    pure virtual function void flip_bits(input int unsigned layer, input int unsigned bank, input int unsigned row,
                                         input int unsigned col, input int unsigned beat,
                                         input logic [143:0] mask);
    pure virtual function logic [143:0] peek(input int unsigned layer, input int unsigned bank,
                                             input int unsigned row, input int unsigned col,
                                             input int unsigned beat);
    pure virtual function void inject_spurious_valid(input int unsigned cycle_offset, input int unsigned lane);
    pure virtual function void drop_beat(input int unsigned beat);
    pure virtual function int unsigned violations();
    pure virtual function void line_writes(input int unsigned layer, input int unsigned bank, input int unsigned row,
                                           input int unsigned col, input longint since, output logic [7:0] words [$],
                                           output longint cycles [$]);
    pure virtual function void mark_stats();
    pure virtual function real slot_use(input int layer);
    pure virtual function longint data_slots(input int unsigned layer);
    pure virtual function longint command_count(input lmc_row_op_e op);
    pure virtual function int refresh_debt(input int unsigned layer);
    pure virtual function int unsigned refresh_timer(input int unsigned layer);
    pure virtual function int unsigned refresh_interval(input int unsigned layer);
    pure virtual function int unsigned refresh_pointer(input int unsigned layer);
    pure virtual function void change_refresh(input bit enable, input bit all_bank);
    pure virtual function void request_retrain();
    pure virtual function longint retrain_count_granted();
    pure virtual function bit retrain_acknowledged();
    pure virtual function void summary();
  endclass

  // Clock, reset and pin access, implemented by the testbench top
  virtual class lmc_board;
    pure virtual task core_reset(input bit level);
    pure virtual task apb_reset(input bit level);
    pure virtual task core_cycles(input int unsigned count);
    pure virtual task core_negedge();
    pure virtual task pclk_cycles(input int unsigned count);
    pure virtual function bit irq();
    pure virtual function void init_started(input bit started);
  endclass

  // Operating point of one boot
  class lmc_config;
    int unsigned layers_log2    = 2;
    bit          merged         = 1'b0;
    bit          half_rate      = 1'b0;
    bit          refresh        = 1'b1;
    bit          all_bank       = 1'b0;
    bit          pd_enable      = 1'b0;
    int unsigned pd_idle        = 32;
    int unsigned page_idle      = 16;
    int unsigned age_cap        = 256;
    int unsigned hit_limit      = 2;
    bit          in_order       = 1'b0;
    int unsigned wr_high_mark   = 48;
    int unsigned wr_low_mark    = 16;
    int unsigned switch_after   = 4;
    int unsigned qos_threshold  = 8;
    int          capacity_log2  = -1;
    logic [31:0] int_enable     = 32'hFF;
    lmc_timing_t timing [2];
    lmc_mrw_t    mode_regs [2][LMC_MR_ENTRIES];

    function new();
      timing[0] = default_timing(0);
      timing[1] = default_timing(1);
      for (int set = 0; set < 2; set++) begin
        for (int index = 0; index < LMC_MR_ENTRIES; index++) begin
          mode_regs[set][index] = '0;
        end
        mode_regs[set][0] = '{enable: 1'b1, addr: 8'(1 + set), data: 8'h5A};
        mode_regs[set][3] = '{enable: 1'b1, addr: 8'h10, data: 8'(8'hC0 + set)};
      end
    endfunction

    // Reset values of the two timing sets
    static function lmc_timing_t default_timing(input int unsigned set);
      lmc_timing_t t;
      t = '0;
      t.half_rate = set == 1;
      t.t_rcd   = set ? 6 : 5;
      t.t_rp    = set ? 6 : 5;
      t.t_ras   = set ? 12 : 11;
      t.t_rc    = set ? 18 : 16;
      t.t_rrd_s = 2;
      t.t_rrd_l = set ? 3 : 2;
      t.t_faw   = set ? 12 : 10;
      t.t_ccd_s = set ? 2 : 1;
      t.t_ccd_l = 2;
      t.t_rtp   = 3;
      t.t_wr    = set ? 6 : 5;
      t.t_wtr_s = 1;
      t.t_wtr_l = 3;
      t.gap_rw  = 2;
      t.gap_wr  = 2;
      t.rl      = set ? 14 : 12;
      t.wl      = set ? 7 : 6;
      t.t_refi  = 1300;
      t.t_rfcpb = 44;
      t.t_rfcab = 87;
      t.t_xp    = 3;
      t.t_cke   = 3;
      t.t_mrd   = 3;
      t.t_xs    = 90;
      t.t_ckesr = 5;
      return t;
    endfunction

    function int unsigned layers();
      return 1 << layers_log2;
    endfunction

    function int unsigned active_set();
      return half_rate ? 1 : 0;
    endfunction

    function lmc_timing_t active_timing();
      return timing[active_set()];
    endfunction

    function int unsigned beats_per_cycle();
      return half_rate ? 2 : 4;
    endfunction

    function string describe();
      return $sformatf("%0d layers %s %s rate", layers(), choose(merged, "merged", "independent"),
                       choose(half_rate, "half", "full"));
    endfunction
  endclass

  // Per-bit select address map
  class lmc_map_model;
    int unsigned layers_log2;
    bit          merged;
    int unsigned capacity_log2;
    int unsigned layer_sel [3];
    int unsigned bank_sel [4];
    int unsigned col_sel [6];
    int unsigned row_sel [16];

    // Use layer bits lowest, then bank group, bank, column and row
    function void standard(input lmc_config cfg);
      int unsigned next_bit;
      layers_log2 = cfg.layers_log2;
      merged      = cfg.merged;
      next_bit    = 0;
      for (int index = 0; index < 3; index++) begin
        layer_sel[index] = MAP_ZERO;
        if (!merged && index < int'(layers_log2)) begin
          layer_sel[index] = next_bit++;
        end
      end
      for (int index = 0; index < 4; index++) begin
        bank_sel[index] = next_bit++;
      end
      for (int index = 0; index < 6; index++) begin
        col_sel[index] = next_bit++;
      end
      for (int index = 0; index < 16; index++) begin
        row_sel[index] = next_bit++;
      end
      capacity_log2 = (cfg.capacity_log2 >= 0) ? cfg.capacity_log2 : next_bit;
    endfunction

    function logic [31:0] pack4(input int unsigned sel [], input int first);
      logic [31:0] word;
      word = '0;
      for (int index = 0; index < 4; index++) begin
        word[index*8 +: 8] = (first + index < sel.size()) ? 8'(sel[first + index]) : 8'(MAP_ZERO);
      end
      return word;
    endfunction

    // Pack the register words in offset order from MAP_CAPACITY
    function void register_words(output logic [31:0] words [9]);
      int unsigned layer_list [];
      int unsigned bank_list [];
      int unsigned col_list [];
      int unsigned row_list [];
      layer_list = new[3];
      foreach (layer_sel[index]) layer_list[index] = layer_sel[index];
      bank_list = new[4];
      foreach (bank_sel[index]) bank_list[index] = bank_sel[index];
      col_list = new[6];
      foreach (col_sel[index]) col_list[index] = col_sel[index];
      row_list = new[16];
      foreach (row_sel[index]) row_list[index] = row_sel[index];
      words[0] = 32'(capacity_log2);
      words[1] = pack4(layer_list, 0);
      words[1][31:24] = 8'd0;
      words[2] = pack4(bank_list, 0);
      words[3] = pack4(col_list, 0);
      words[4] = pack4(col_list, 4);
      words[4][31:16] = 16'd0;
      for (int index = 0; index < 4; index++) begin
        words[5 + index] = pack4(row_list, 4 * index);
      end
    endfunction

    function int unsigned pick(input longint block, input int unsigned sel);
      return (sel < 34) ? int'((block >> sel) & 1) : 0;
    endfunction

    function void decode(input longint block, output int unsigned layer, output int unsigned bank,
                         output int unsigned row, output int unsigned col);
      layer = 0;
      bank  = 0;
      row   = 0;
      col   = 0;
      if (!merged) begin
        for (int index = 0; index < int'(layers_log2); index++) begin
          layer |= pick(block, layer_sel[index]) << index;
        end
      end
      bank = (pick(block, bank_sel[0]) << 2) | (pick(block, bank_sel[1]) << 3) |
             pick(block, bank_sel[2]) | (pick(block, bank_sel[3]) << 1);
      for (int index = 0; index < 6; index++) begin
        col |= pick(block, col_sel[index]) << index;
      end
      for (int index = 0; index < 16; index++) begin
        row |= pick(block, row_sel[index]) << index;
      end
    endfunction

    // Find the block of a DRAM address under a map that uses every select once
    function longint encode(input int unsigned layer, input int unsigned bank, input int unsigned row,
                            input int unsigned col);
      longint block;
      block = 0;
      if (!merged) begin
        for (int index = 0; index < int'(layers_log2); index++) begin
          if (layer_sel[index] < 34) block |= longint'((layer >> index) & 1) << layer_sel[index];
        end
      end
      block |= longint'((bank >> 2) & 1) << bank_sel[0];
      block |= longint'((bank >> 3) & 1) << bank_sel[1];
      block |= longint'(bank & 1) << bank_sel[2];
      block |= longint'((bank >> 1) & 1) << bank_sel[3];
      for (int index = 0; index < 6; index++) begin
        block |= longint'((col >> index) & 1) << col_sel[index];
      end
      for (int index = 0; index < 16; index++) begin
        block |= longint'((row >> index) & 1) << row_sel[index];
      end
      return block;
    endfunction

    // Find the layer that stores one beat of a line
    function int unsigned beat_layer(input int unsigned line_layer, input int unsigned col,
                                     input int unsigned beat, input int unsigned layers);
      if (!merged) begin
        return line_layer;
      end
      if (layers == 2) begin
        return beat % 2;
      end
      if (layers == 8) begin
        return 4 * (col % 2) + beat;
      end
      return beat;
    endfunction
  endclass

  // APB master on its own clock
  class lmc_apb_master;
    virtual lmc_apb_if vif;
    int unsigned       timeout_cycles = 4000;
    longint unsigned   transfers;

    function new(virtual lmc_apb_if vif);
      this.vif = vif;
    endfunction

    task idle();
      vif.psel    <= 1'b0;
      vif.penable <= 1'b0;
      vif.pwrite  <= 1'b0;
      vif.paddr   <= '0;
      vif.pwdata  <= '0;
    endtask

    // Run one transfer, with aborted set when the APB reset cuts it off
    virtual task transfer(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                  output logic [31:0] rdata, output bit error, output bit aborted,
                  input bit start_now = 1'b0);
      int unsigned waited;
      rdata   = '0;
      error   = 1'b0;
      aborted = 1'b0;
      if (!start_now) begin
        @(posedge vif.pclk);
      end
      vif.psel    <= 1'b1;
      vif.penable <= 1'b0;
      vif.pwrite  <= write;
      vif.paddr   <= addr;
      vif.pwdata  <= wdata;
      @(posedge vif.pclk);
      if (!vif.preset_n) begin
        aborted = 1'b1;
        idle();
        return;
      end
      vif.penable <= 1'b1;
      waited = 0;
      forever begin
        @(posedge vif.pclk);
        if (!vif.preset_n) begin
          aborted = 1'b1;
          break;
        end
        if (vif.pready) begin
          break;
        end
        waited++;
        if (waited >= timeout_cycles) begin
          report_error($sformatf("APB transfer to 0x%03h never completed", addr));
          break;
        end
      end
      rdata = vif.prdata;
      error = vif.pslverr;
      if (!aborted && vif.pready && write && rdata != '0) begin
        report_error($sformatf("APB write 0x%03h returned PRDATA 0x%08h", addr, rdata));
      end
      if (!aborted && vif.pready && error && rdata != '0) begin
        report_error($sformatf("APB error on 0x%03h returned PRDATA 0x%08h", addr, rdata));
      end
      transfers++;
      idle();
    endtask

    task write(input logic [11:0] addr, input logic [31:0] data, input bit expect_error = 1'b0);
      logic [31:0] unused;
      bit          error;
      bit          aborted;
      transfer(1'b1, addr, data, unused, error, aborted);
      if (!aborted && error != expect_error) begin
        report_error($sformatf("APB write 0x%03h data 0x%08h: PSLVERR %0d, expected %0d", addr, data, error,
                               expect_error));
      end
    endtask

    task read(input logic [11:0] addr, output logic [31:0] data, input bit expect_error = 1'b0);
      bit error;
      bit aborted;
      transfer(1'b0, addr, '0, data, error, aborted);
      if (!aborted && error != expect_error) begin
        report_error($sformatf("APB read 0x%03h: PSLVERR %0d, expected %0d", addr, error, expect_error));
      end
    endtask

    task expect_read(input logic [11:0] addr, input logic [31:0] expected, input logic [31:0] mask = '1);
      logic [31:0] data;
      read(addr, data);
      if ((data & mask) != (expected & mask)) begin
        report_error($sformatf("APB read 0x%03h: 0x%08h, expected 0x%08h (mask 0x%08h)", addr, data, expected,
                               mask));
      end
    endtask
  endclass

  // One AXI burst with its bookkeeping
  class lmc_line_event;
    bit                        flip;
    logic [LMC_LINE_BITS-1:0]  data;
    logic [LMC_LINE_BYTES-1:0] strb;
    logic [71:0]               flip_mask [LMC_WORDS];
    longint                    data_cycle = -1;
    longint                    b_cycle    = -1;
    bit                        has_data;
  endclass

  class lmc_axi_txn;
    bit          write;
    int unsigned id;
    longint      addr;
    int unsigned len;
    int unsigned size;
    int unsigned burst;
    int unsigned qos;
    bit          lock;
    bit          expect_error;
    int unsigned aw_delay;
    int unsigned w_delay;
    logic [LMC_AXI_DATA_WIDTH-1:0] data [$];
    logic [LMC_AXI_STRB_WIDTH-1:0] strb [$];

    // Filled in as the burst runs
    longint        beat_addr [$];
    longint        w_cycle [$];
    lmc_line_event beat_event [$];
    int            beat_low [$];
    longint        order;
    longint        request_cycle = -1;
    longint        first_valid_cycle = -1;
    longint        done_cycle = -1;
    int unsigned   map_epoch;
    int unsigned   beats_seen;
    bit            decerr;
    bit            done;
    logic [1:0]    resp [$];
    logic [LMC_AXI_DATA_WIDTH-1:0] rdata [$];

    // Compute the beat addresses of the burst
    function void compute_beats();
      longint bytes;
      longint aligned;
      longint wrap_size;
      longint wrap_base;
      bytes     = longint'(1) << size;
      aligned   = (addr / bytes) * bytes;
      wrap_size = bytes * (len + 1);
      wrap_base = (addr / wrap_size) * wrap_size;
      beat_addr.delete();
      for (int unsigned beat = 0; beat <= len; beat++) begin
        case (burst)
          0: beat_addr.push_back(addr);
          1: beat_addr.push_back(beat == 0 ? addr : aligned + beat * bytes);
          default: beat_addr.push_back(wrap_base + ((aligned - wrap_base + beat * bytes) % wrap_size));
        endcase
      end
    endfunction

    function longint line_of(input int unsigned beat);
      return beat_addr[beat] >> 6;
    endfunction

    // Mark the byte lanes that a beat may use
    function logic [LMC_AXI_STRB_WIDTH-1:0] lane_mask(input int unsigned beat);
      logic [LMC_AXI_STRB_WIDTH-1:0] mask;
      longint bytes;
      longint aligned;
      int unsigned low;
      int unsigned high;
      bytes   = longint'(1) << size;
      aligned = (beat_addr[beat] / bytes) * bytes;
      low     = beat_addr[beat] % 64;
      high    = (aligned % 64) + bytes - 1;
      mask    = '0;
      for (int unsigned lane = low; lane <= high; lane++) begin
        mask[lane] = 1'b1;
      end
      return mask;
    endfunction

    // Tell whether a beat starts a new access. Consecutive beats in one line share an access, so a FIXED
    // burst is one access and a WRAP burst that comes back into its first line gives it a second one
    function bit starts_access(input int unsigned beat);
      return beat == 0 || line_of(beat) != line_of(beat - 1);
    endfunction

    function string describe();
      return $sformatf("%s id %0d addr 0x%0h len %0d size %0d burst %0d", choose(write, "write", "read"),
                       id, addr, len, size, burst);
    endfunction
  endclass

  // One state of a line: data, known bytes and word states
  class lmc_line_state;
    logic [LMC_LINE_BITS-1:0]  data;
    logic [LMC_LINE_BYTES-1:0] known;
    logic [LMC_WORDS-1:0]      poisoned;
    logic [71:0]               flip_mask [LMC_WORDS];

    function new();
      data     = '0;
      known    = '0;
      poisoned = '0;
      foreach (flip_mask[word]) flip_mask[word] = '0;
    endfunction

    function lmc_line_state copy();
      lmc_line_state other;
      other          = new();
      other.data     = data;
      other.known    = known;
      other.poisoned = poisoned;
      foreach (flip_mask[word]) other.flip_mask[word] = flip_mask[word];
      return other;
    endfunction

    // Decode a word as a read sees it, with the data it returns
    function lmc_word_state_e word_state(input int word, output logic [63:0] value);
      logic [63:0] stored;
      logic [7:0]  check;
      value = data[word*64 +: 64];
      if (poisoned[word]) begin
        return WORD_POISONED;
      end
      if (flip_mask[word] == '0) begin
        return WORD_CLEAN;
      end
      stored = value ^ flip_mask[word][63:0];
      check  = ecc_encode(value) ^ flip_mask[word][71:64];
      return ecc_decode(stored, check, value);
    endfunction

    function logic [LMC_WORDS-1:0] words_in(input lmc_word_state_e wanted);
      logic [LMC_WORDS-1:0] mask;
      logic [63:0]          unused;
      for (int word = 0; word < LMC_WORDS; word++) begin
        mask[word] = word_state(word, unused) == wanted;
      end
      return mask;
    endfunction

    function bit bad();
      return words_in(WORD_UNCORRECTABLE) != '0 || words_in(WORD_POISONED) != '0;
    endfunction

    // Apply one write or flip
    function void apply(input lmc_line_event line_event);
      if (line_event.flip) begin
        foreach (flip_mask[word]) flip_mask[word] ^= line_event.flip_mask[word];
        return;
      end
      for (int word = 0; word < LMC_WORDS; word++) begin
        logic [7:0]      strobes;
        logic [63:0]     value;
        lmc_word_state_e state;
        strobes = line_event.strb[word*8 +: 8];
        if (strobes == '0) begin
          continue;
        end
        state = word_state(word, value);
        if (strobes != 8'hFF && (state == WORD_UNCORRECTABLE || state == WORD_POISONED)) begin
          poisoned[word] = 1'b1;
        end else begin
          poisoned[word] = 1'b0;
        end
        for (int byte_index = 0; byte_index < 8; byte_index++) begin
          if (strobes[byte_index]) begin
            value[byte_index*8 +: 8] = line_event.data[word*64 + byte_index*8 +: 8];
            known[word*8 + byte_index] = 1'b1;
          end
        end
        data[word*64 +: 64] = value;
        flip_mask[word]     = '0;
      end
    endfunction
  endclass

  // Expected error event
  typedef struct {
    int unsigned          kind;
    logic [LMC_WORDS-1:0] words_required;
    logic [LMC_WORDS-1:0] words_allowed;
    int unsigned          layer;
    int unsigned          bank;
    int unsigned          row;
    int unsigned          col;
    bit                   address_zero;
    bit                   optional;
    string                origin;
  } lmc_error_expect_t;

  // Read of a line already checked, for the AR-order rule
  typedef struct {
    longint order;
    int     low;
    int     high;
  } lmc_read_record_t;

  // Write history of one line
  class lmc_line;
    longint           index;
    lmc_line_event    events [$];
    lmc_line_state    states [$];
    lmc_read_record_t reads [$];

    function new(input longint index);
      lmc_line_state first;
      this.index = index;
      first = new();
      states.push_back(first);
    endfunction

    function lmc_line_state latest();
      return states[states.size() - 1];
    endfunction
  endclass

  // Transaction-level reference model
  class lmc_ref_model;
    lmc_line           lines [longint];
    lmc_map_model      map;
    int unsigned       layers;
    longint            capacity_lines;
    longint            read_order;
    longint unsigned   read_beats_checked;
    longint unsigned   reads_checked;
    longint unsigned   writes_checked;
    longint unsigned   decerr_min;
    longint unsigned   decerr_max;
    longint unsigned   bytes_compared;
    lmc_error_expect_t expected_errors [$];
    lmc_map_model      epoch_maps [$];

    // Lines whose single-bit errors a scrub write-back may remove at any time
    bit                scrub_may_clean [longint];

    function new(input lmc_map_model map, input int unsigned layers);
      this.map            = map;
      this.layers         = layers;
      this.capacity_lines = longint'(1) << map.capacity_log2;
      epoch_maps.push_back(map);
    endfunction

    // Start a new address map for every handshake from now on. Lines stay keyed by their DRAM location
    // under the boot map, so data written under one map is found where that map put it.
    function void commit_map(lmc_map_model next);
      epoch_maps.push_back(next);
    endfunction

    function int unsigned map_epoch();
      return epoch_maps.size() - 1;
    endfunction

    function longint line_key(lmc_axi_txn txn, input int unsigned beat);
      int unsigned layer;
      int unsigned bank;
      int unsigned row;
      int unsigned col;
      if (txn.map_epoch == 0) begin
        return txn.line_of(beat);
      end
      epoch_maps[txn.map_epoch].decode(txn.line_of(beat), layer, bank, row, col);
      return map.encode(layer, bank, row, col);
    endfunction

    function lmc_line line(input longint index);
      if (!lines.exists(index)) begin
        lines[index] = new(index);
      end
      return lines[index];
    endfunction

    function bit beyond(input longint line_index);
      return line_index >= capacity_lines;
    endfunction

    // Count the accesses of a burst that lie beyond the capacity
    function void count_decerr(lmc_axi_txn txn);
      for (int unsigned beat = 0; beat <= txn.len; beat++) begin
        if (beyond(txn.line_of(beat)) && txn.starts_access(beat)) begin
          decerr_min++;
          decerr_max++;
        end
      end
    endfunction

    // Extend the state list over every event whose data has arrived
    function void settle(lmc_line history);
      while (history.states.size() <= history.events.size() &&
             history.events[history.states.size() - 1].has_data) begin
        lmc_line_event line_event;
        lmc_line_state next;
        line_event = history.events[history.states.size() - 1];
        predict_fill(history, history.latest(), line_event);
        next = history.latest().copy();
        next.apply(line_event);
        history.states.push_back(next);
      end
    endfunction

    // A partial write that meets a flipped word reads it through its fill
    function void predict_fill(lmc_line history, lmc_line_state state, lmc_line_event line_event);
      logic [LMC_WORDS-1:0] partial;
      logic [LMC_WORDS-1:0] bad_words;
      logic [LMC_WORDS-1:0] fixed_words;
      if (line_event.flip) begin
        return;
      end
      partial = '0;
      for (int word = 0; word < LMC_WORDS; word++) begin
        partial[word] = line_event.strb[word*8 +: 8] != '0 && line_event.strb[word*8 +: 8] != 8'hFF;
      end
      if (partial == '0) begin
        return;
      end
      bad_words   = state.words_in(WORD_UNCORRECTABLE);
      fixed_words = state.words_in(WORD_CORRECTED);
      if (bad_words != '0) begin
        expect_error(KIND_UE, bad_words & partial, bad_words, history.index, "fill read");
      end else if (fixed_words != '0) begin
        expect_error(KIND_CE, fixed_words & partial, fixed_words, history.index, "fill read",
                     scrub_may_clean.exists(history.index));
      end
    endfunction

    function void expect_error(input int unsigned kind, input logic [LMC_WORDS-1:0] required,
                               input logic [LMC_WORDS-1:0] allowed, input longint line_index,
                               input string origin, input bit optional = 1'b0);
      lmc_error_expect_t expected;
      expected.kind           = kind;
      expected.words_required = required;
      expected.words_allowed  = allowed;
      expected.address_zero   = 1'b0;
      expected.optional       = optional;
      expected.origin         = origin;
      map.decode(line_index, expected.layer, expected.bank, expected.row, expected.col);
      if (map.merged) begin
        expected.layer = 0;
      end
      expected_errors.push_back(expected);
    endfunction

    // Unowned PHY beat: only the layer is logged
    function void expect_phy_orphan(input int unsigned layer);
      lmc_error_expect_t expected;
      expected.kind           = KIND_PHY;
      expected.words_required = '0;
      expected.words_allowed  = '0;
      expected.layer          = layer;
      expected.bank           = 0;
      expected.row            = 0;
      expected.col            = 0;
      expected.address_zero   = 1'b1;
      expected.optional       = 1'b0;
      expected.origin         = "beat with no owner";
      expected_errors.push_back(expected);
    endfunction

    // Bit flips in stored data take their place now
    function void flip(input longint line_index, input int unsigned word, input logic [71:0] mask);
      lmc_line       history;
      lmc_line_event line_event;
      history = line(line_index);
      line_event = new();
      line_event.flip = 1'b1;
      foreach (line_event.flip_mask[index]) line_event.flip_mask[index] = '0;
      line_event.flip_mask[word] = mask;
      line_event.has_data   = 1'b1;
      line_event.data_cycle = core_cycle;
      line_event.b_cycle    = core_cycle;
      history.events.push_back(line_event);
      settle(history);
    endfunction

    // Number every beat of a write burst at its AW handshake
    function void on_aw(lmc_axi_txn txn, input longint cycle);
      txn.decerr    = 1'b0;
      txn.map_epoch = map_epoch();
      txn.beat_event.delete();
      count_decerr(txn);
      for (int unsigned beat = 0; beat <= txn.len; beat++) begin
        if (beyond(txn.line_of(beat))) begin
          txn.decerr = 1'b1;
          txn.beat_event.push_back(null);
        end else begin
          lmc_line_event line_event;
          line_event = new();
          line(line_key(txn, beat)).events.push_back(line_event);
          txn.beat_event.push_back(line_event);
        end
      end
      for (int unsigned beat = 0; beat < txn.w_cycle.size(); beat++) begin
        take_data(txn, beat);
      end
    endfunction

    // A W beat, before or after its AW
    function void on_w(lmc_axi_txn txn, input int unsigned beat, input longint cycle);
      txn.w_cycle.push_back(cycle);
      if (txn.beat_event.size() > beat) begin
        take_data(txn, beat);
      end
    endfunction

    function void take_data(lmc_axi_txn txn, input int unsigned beat);
      lmc_line_event line_event;
      line_event = txn.beat_event[beat];
      if (line_event == null) begin
        return;
      end
      line_event.data       = txn.data[beat];
      line_event.strb       = txn.strb[beat] & txn.lane_mask(beat);
      line_event.data_cycle = txn.w_cycle[beat];
      line_event.has_data   = 1'b1;
      settle(line(line_key(txn, beat)));
    endfunction

    function void on_b(lmc_axi_txn txn, input logic [1:0] resp, input longint cycle);
      logic [1:0] expected;
      expected = txn.decerr ? RESP_DECERR : RESP_OKAY;
      writes_checked++;
      if (resp != expected) begin
        report_error($sformatf("%s: BRESP %0d, expected %0d", txn.describe(), resp, expected));
      end
      foreach (txn.beat_event[beat]) begin
        if (txn.beat_event[beat] != null) begin
          txn.beat_event[beat].b_cycle = cycle;
        end
      end
    endfunction

    // Fix the lowest allowed state of each beat's line at the AR handshake
    function void on_ar(lmc_axi_txn txn, input longint cycle);
      txn.order     = read_order++;
      txn.map_epoch = map_epoch();
      txn.beat_low.delete();
      count_decerr(txn);
      for (int unsigned beat = 0; beat <= txn.len; beat++) begin
        int low;
        low = -1;
        if (!beyond(txn.line_of(beat))) begin
          lmc_line history;
          history = line(line_key(txn, beat));
          low = 0;
          foreach (history.events[index]) begin
            if (history.events[index].b_cycle >= 0 && history.events[index].b_cycle < cycle) begin
              low = index + 1;
            end
          end
        end
        txn.beat_low.push_back(low);
      end
    endfunction

    // Compare one beat with the response and data of a state
    function bit state_matches(lmc_line_state state, lmc_axi_txn txn, input int unsigned beat,
                               input logic [LMC_AXI_DATA_WIDTH-1:0] rdata, input logic [1:0] resp);
      logic [LMC_AXI_STRB_WIDTH-1:0] lanes;
      logic [63:0] value;
      if (state.bad()) begin
        return resp == RESP_SLVERR;
      end
      if (resp != RESP_OKAY) begin
        return 1'b0;
      end
      lanes = txn.lane_mask(beat);
      for (int word = 0; word < LMC_WORDS; word++) begin
        void'(state.word_state(word, value));
        for (int byte_index = 0; byte_index < 8; byte_index++) begin
          int lane;
          lane = word * 8 + byte_index;
          if (lanes[lane] && state.known[lane] && rdata[lane*8 +: 8] != value[byte_index*8 +: 8]) begin
            return 1'b0;
          end
        end
      end
      return 1'b1;
    endfunction

    // Check one R beat against every state between its bounds
    function void on_r(lmc_axi_txn txn, input int unsigned beat, input logic [LMC_AXI_DATA_WIDTH-1:0] rdata,
                       input logic [1:0] resp, input longint cycle);
      lmc_line history;
      int      high;
      int      oldest_match;
      int      newest_match;
      longint  order;
      read_beats_checked++;
      if (beyond(txn.line_of(beat))) begin
        if (resp != RESP_DECERR) begin
          report_error($sformatf("%s beat %0d: RRESP %0d beyond capacity, expected DECERR", txn.describe(), beat,
                                 resp));
        end else if (rdata != '0) begin
          report_error($sformatf("%s beat %0d: DECERR beat with non-zero data", txn.describe(), beat));
        end
        return;
      end
      history = line(line_key(txn, beat));
      settle(history);
      if (txn.expect_error) begin
        if (resp != RESP_SLVERR) begin
          report_error($sformatf("%s beat %0d: RRESP %0d, expected SLVERR", txn.describe(), beat, resp));
        end
        return;
      end
      high = 0;
      foreach (history.events[index]) begin
        if (history.events[index].has_data && history.events[index].data_cycle < cycle) begin
          high = index + 1;
        end
      end
      if (high > history.states.size() - 1) begin
        high = history.states.size() - 1;
      end
      if (high < txn.beat_low[beat]) begin
        high = txn.beat_low[beat];
      end
      oldest_match = -1;
      newest_match  = -1;
      for (int k = txn.beat_low[beat]; k <= high; k++) begin
        if (state_matches(history.states[k], txn, beat, rdata, resp)) begin
          if (oldest_match < 0) begin
            oldest_match = k;
          end
          newest_match = k;
        end
      end
      if (oldest_match >= 0 && resp == RESP_OKAY) begin
        logic [LMC_AXI_STRB_WIDTH-1:0] compared;
        compared = txn.lane_mask(beat) & history.states[oldest_match].known;
        bytes_compared += $countones(compared);
      end
      if (oldest_match < 0) begin
        lmc_line_state newest;
        newest = history.states[high];
        report_error($sformatf("%s beat %0d (line 0x%0h): RRESP %0d, data matches no allowed state %0d to %0d; low bytes got %h, newest %h (known %h)",
                               txn.describe(), beat, history.index, resp, txn.beat_low[beat], high,
                               rdata[127:0], newest.data[127:0], newest.known[15:0]));
        return;
      end

      // Check that later reads of a line never see an older state
      order = txn.order * 512 + beat;
      foreach (history.reads[index]) begin
        if (history.reads[index].order < order && history.reads[index].low > newest_match) begin
          report_error($sformatf("%s beat %0d (line 0x%0h): sees state %0d, older than an earlier read (%0d)",
                                 txn.describe(), beat, history.index, newest_match, history.reads[index].low));
        end
        if (history.reads[index].order > order && oldest_match > history.reads[index].high) begin
          report_error($sformatf("%s beat %0d (line 0x%0h): sees state %0d, newer than a later read (%0d)",
                                 txn.describe(), beat, history.index, oldest_match, history.reads[index].high));
        end
      end
      history.reads.push_back('{order: order, low: oldest_match, high: newest_match});
      if (history.reads.size() > 16) begin
        void'(history.reads.pop_front());
      end

      // Expect one ECC event per line access. Narrow beats of one line may share an access or not
      begin
        lmc_line_state state;
        bit            optional;
        state    = history.states[oldest_match];
        optional = !txn.starts_access(beat);
        reads_checked += !optional;
        if (state.words_in(WORD_UNCORRECTABLE) != '0) begin
          expect_error(KIND_UE, state.words_in(WORD_UNCORRECTABLE), state.words_in(WORD_UNCORRECTABLE),
                       history.index, "host read", optional);
        end else if (state.words_in(WORD_POISONED) != '0) begin
          expect_error(KIND_POISON, state.words_in(WORD_POISONED), state.words_in(WORD_POISONED), history.index,
                       "host read", optional);
        end else if (state.words_in(WORD_CORRECTED) != '0) begin
          // Where the scrubber may have cleaned a flipped word, each such word may be reported or not
          logic [LMC_WORDS-1:0] required;
          required = scrub_may_clean.exists(history.index) ? '0 : state.words_in(WORD_CORRECTED);
          expect_error(KIND_CE, required, state.words_in(WORD_CORRECTED), history.index,
                       "host read", optional || scrub_may_clean.exists(history.index));
        end
      end
    endfunction

    function int unsigned expected_count(input int unsigned kind, input bit with_optional = 1'b0);
      int unsigned count;
      count = 0;
      foreach (expected_errors[index]) begin
        count += expected_errors[index].kind == kind && (with_optional || !expected_errors[index].optional);
      end
      return count;
    endfunction
  endclass

  // AXI4 master with drivers, monitors and per-ID order
  class lmc_axi_master;
    virtual lmc_axi_if vif;
    lmc_ref_model      model;
    lmc_axi_txn        aw_queue [$];
    lmc_axi_txn        w_queue [$];
    lmc_axi_txn        ar_queue [$];
    lmc_axi_txn        b_wait [int unsigned][$];
    lmc_axi_txn        r_wait [int unsigned][$];
    lmc_axi_txn        aw_current;
    lmc_axi_txn        w_current;
    lmc_axi_txn        ar_current;
    int unsigned       w_beat;
    bit                w_presenting;
    int unsigned       bready_percent = 80;
    int unsigned       rready_percent = 80;
    int unsigned       gap_percent    = 10;
    int unsigned       w_first_percent = 30;
    int unsigned       max_delay      = 6;
    int unsigned       writes_open;
    int unsigned       reads_open;
    longint unsigned   reads_done;
    longint unsigned   writes_done;
    longint unsigned   read_beats;
    bit                started;
    bit                r_hold;
    bit                b_hold;
    logic [LMC_AXI_ID_WIDTH-1:0]   hold_rid;
    logic [LMC_AXI_DATA_WIDTH-1:0] hold_rdata;
    logic [1:0]                    hold_rresp;
    logic                          hold_rlast;
    logic [LMC_AXI_ID_WIDTH-1:0]   hold_bid;
    logic [1:0]                    hold_bresp;

    function new(virtual lmc_axi_if vif);
      this.vif = vif;
    endfunction

    function void set_model(lmc_ref_model model);
      this.model = model;
    endfunction

    function void no_backpressure();
      bready_percent  = 100;
      rready_percent  = 100;
      gap_percent     = 0;
      w_first_percent = 0;
      max_delay       = 0;
    endfunction

    task reset_bus();
      vif.awvalid <= 1'b0;
      vif.wvalid  <= 1'b0;
      vif.arvalid <= 1'b0;
      vif.bready  <= 1'b0;
      vif.rready  <= 1'b0;
      vif.awid    <= '0;
      vif.awaddr  <= '0;
      vif.awlen   <= '0;
      vif.awsize  <= '0;
      vif.awburst <= '0;
      vif.awlock  <= 1'b0;
      vif.awcache <= '0;
      vif.awprot  <= '0;
      vif.awqos   <= '0;
      vif.wdata   <= '0;
      vif.wstrb   <= '0;
      vif.wlast   <= 1'b0;
      vif.arid    <= '0;
      vif.araddr  <= '0;
      vif.arlen   <= '0;
      vif.arsize  <= '0;
      vif.arburst <= '0;
      vif.arlock  <= 1'b0;
      vif.arcache <= '0;
      vif.arprot  <= '0;
      vif.arqos   <= '0;
    endtask

    // Drop every burst, as a core reset abandons them
    function void abandon();
      aw_queue.delete();
      w_queue.delete();
      ar_queue.delete();
      b_wait.delete();
      r_wait.delete();
      aw_current   = null;
      w_current    = null;
      ar_current   = null;
      w_presenting = 1'b0;
      r_hold       = 1'b0;
      b_hold       = 1'b0;
      writes_open  = 0;
      reads_open   = 0;
      vif.awvalid <= 1'b0;
      vif.wvalid  <= 1'b0;
      vif.arvalid <= 1'b0;
    endfunction

    function void send(lmc_axi_txn txn);
      txn.compute_beats();
      txn.w_cycle.delete();
      txn.beat_event.delete();
      txn.beats_seen = 0;
      txn.done       = 1'b0;
      if (txn.write) begin
        if (chance(w_first_percent)) begin
          txn.aw_delay = $urandom_range(max_delay);
          txn.w_delay  = 0;
        end else begin
          txn.aw_delay = 0;
          txn.w_delay  = $urandom_range(max_delay);
        end
        aw_queue.push_back(txn);
        w_queue.push_back(txn);
        writes_open++;
      end else begin
        txn.aw_delay = $urandom_range(max_delay);
        ar_queue.push_back(txn);
        reads_open++;
      end
    endfunction

    task start();
      if (started) begin
        return;
      end
      started = 1'b1;
      fork
        aw_driver();
        w_driver();
        ar_driver();
        b_monitor();
        r_monitor();
      join_none
    endtask

    task aw_driver();
      int unsigned waited;
      forever begin
        @(posedge vif.clk);
        if (aw_current != null && vif.awvalid && vif.awready) begin
          aw_current.request_cycle = core_cycle;
          model.on_aw(aw_current, core_cycle);
          b_wait[aw_current.id].push_back(aw_current);
          aw_current = null;
        end
        if (aw_current != null) begin
          continue;
        end
        if (aw_queue.size() == 0 || waited < aw_queue[0].aw_delay || chance(gap_percent)) begin
          vif.awvalid <= 1'b0;
          waited += aw_queue.size() != 0;
          continue;
        end
        waited = 0;
        aw_current = aw_queue.pop_front();
        vif.awvalid <= 1'b1;
        vif.awid    <= aw_current.id[LMC_AXI_ID_WIDTH-1:0];
        vif.awaddr  <= aw_current.addr[LMC_AXI_ADDR_WIDTH-1:0];
        vif.awlen   <= aw_current.len[7:0];
        vif.awsize  <= aw_current.size[2:0];
        vif.awburst <= aw_current.burst[1:0];
        vif.awqos   <= aw_current.qos[3:0];
        vif.awlock  <= aw_current.lock;
        vif.awcache <= 4'($urandom);
        vif.awprot  <= 3'($urandom);
      end
    endtask

    task w_driver();
      int unsigned waited;
      forever begin
        @(posedge vif.clk);
        if (w_current != null && w_presenting && vif.wvalid && vif.wready) begin
          model.on_w(w_current, w_beat, core_cycle);
          w_presenting = 1'b0;
          w_beat++;
          if (w_beat > w_current.len) begin
            w_current = null;
          end
        end
        if (w_presenting) begin
          continue;
        end
        if (w_current == null) begin
          if (w_queue.size() == 0 || waited < w_queue[0].w_delay) begin
            vif.wvalid <= 1'b0;
            waited += w_queue.size() != 0;
            continue;
          end
          waited    = 0;
          w_current = w_queue.pop_front();
          w_beat    = 0;
        end
        if (chance(gap_percent)) begin
          vif.wvalid <= 1'b0;
          continue;
        end
        vif.wvalid   <= 1'b1;
        vif.wdata    <= w_current.data[w_beat];
        vif.wstrb    <= w_current.strb[w_beat];
        vif.wlast    <= w_beat == w_current.len;
        w_presenting = 1'b1;
      end
    endtask

    task ar_driver();
      int unsigned waited;
      forever begin
        @(posedge vif.clk);
        if (ar_current != null && vif.arvalid && vif.arready) begin
          ar_current.request_cycle = core_cycle;
          model.on_ar(ar_current, core_cycle);
          r_wait[ar_current.id].push_back(ar_current);
          ar_current = null;
        end
        if (ar_current != null) begin
          continue;
        end
        if (ar_queue.size() == 0 || waited < ar_queue[0].aw_delay || chance(gap_percent)) begin
          vif.arvalid <= 1'b0;
          waited += ar_queue.size() != 0;
          continue;
        end
        waited = 0;
        ar_current = ar_queue.pop_front();
        vif.arvalid <= 1'b1;
        vif.arid    <= ar_current.id[LMC_AXI_ID_WIDTH-1:0];
        vif.araddr  <= ar_current.addr[LMC_AXI_ADDR_WIDTH-1:0];
        vif.arlen   <= ar_current.len[7:0];
        vif.arsize  <= ar_current.size[2:0];
        vif.arburst <= ar_current.burst[1:0];
        vif.arqos   <= ar_current.qos[3:0];
        vif.arlock  <= ar_current.lock;
        vif.arcache <= 4'($urandom);
        vif.arprot  <= 3'($urandom);
      end
    endtask

    task b_monitor();
      forever begin
        @(posedge vif.clk);
        if (vif.rst_n && b_hold && (!vif.bvalid || vif.bid != hold_bid || vif.bresp != hold_bresp)) begin
          report_error("B changed or dropped before its handshake");
        end
        b_hold = 1'b0;
        if (vif.bvalid && vif.bready) begin
          lmc_axi_txn  txn;
          int unsigned id;
          id = vif.bid;
          if (!b_wait.exists(id) || b_wait[id].size() == 0) begin
            report_error($sformatf("B for id %0d with no write outstanding", id));
          end else begin
            txn = b_wait[id].pop_front();
            if (txn.w_cycle.size() != txn.len + 1) begin
              report_error($sformatf("%s: B before every W beat", txn.describe()));
            end
            model.on_b(txn, vif.bresp, core_cycle);
            txn.resp.push_back(vif.bresp);
            txn.done       = 1'b1;
            txn.done_cycle = core_cycle;
            writes_open--;
            writes_done++;
          end
        end else if (vif.bvalid) begin
          b_hold     = 1'b1;
          hold_bid   = vif.bid;
          hold_bresp = vif.bresp;
        end
        vif.bready <= chance(bready_percent);
      end
    endtask

    task r_monitor();
      forever begin
        @(posedge vif.clk);
        if (vif.rst_n && r_hold && (!vif.rvalid || vif.rid != hold_rid || vif.rdata != hold_rdata ||
                                    vif.rresp != hold_rresp || vif.rlast != hold_rlast)) begin
          report_error("R changed or dropped before its handshake");
        end
        r_hold = 1'b0;
        if (vif.rvalid && r_wait.exists(int'(vif.rid)) && r_wait[int'(vif.rid)].size() != 0) begin
          lmc_axi_txn head;
          head = r_wait[int'(vif.rid)][0];
          if (head.first_valid_cycle < 0) begin
            head.first_valid_cycle = core_cycle;
          end
        end
        if (vif.rvalid && vif.rready) begin
          lmc_axi_txn  txn;
          int unsigned id;
          id = vif.rid;
          if (!r_wait.exists(id) || r_wait[id].size() == 0) begin
            report_error($sformatf("R for id %0d with no read outstanding", id));
          end else begin
            txn = r_wait[id][0];
            model.on_r(txn, txn.beats_seen, vif.rdata, vif.rresp, core_cycle);
            txn.resp.push_back(vif.rresp);
            txn.rdata.push_back(vif.rdata);
            if (vif.rlast != (txn.beats_seen == txn.len)) begin
              report_error($sformatf("%s: RLAST %0d on beat %0d", txn.describe(), vif.rlast, txn.beats_seen));
            end
            read_beats++;
            txn.beats_seen++;
            if (txn.beats_seen > txn.len) begin
              void'(r_wait[id].pop_front());
              txn.done       = 1'b1;
              txn.done_cycle = core_cycle;
              reads_open--;
              reads_done++;
            end
          end
        end else if (vif.rvalid) begin
          r_hold     = 1'b1;
          hold_rid   = vif.rid;
          hold_rdata = vif.rdata;
          hold_rresp = vif.rresp;
          hold_rlast = vif.rlast;
        end
        vif.rready <= chance(rready_percent);
      end
    endtask

    function bit idle();
      return writes_open == 0 && reads_open == 0;
    endfunction
  endclass

  // Column command seen at the PHY, with the row its bank had open
  typedef struct {
    longint      cycle;
    bit          write;
    bit          auto_pre;
    int unsigned layer;
    int unsigned bank;
    int unsigned row;
    int unsigned col;
  } lmc_col_record_t;

  // Refresh seen at the PHY
  typedef struct {
    longint      cycle;
    int unsigned op;
    int unsigned layer;
    int unsigned bank;
  } lmc_refresh_record_t;

  // Row command seen at the PHY
  typedef struct {
    longint      cycle;
    int unsigned op;
    bit          all_layers;
    int unsigned layer;
    int unsigned bank;
  } lmc_row_record_t;

  // Wait of one request, closed by its column command
  class lmc_watch;
    bit          write;
    int unsigned layer;
    int unsigned bank;
    int unsigned row;
    int unsigned col;
    longint      start_cycle;
    longint      col_cycle = -1;
    longint      act_before;
  endclass

  // PHY command monitor
  class lmc_phy_monitor;
    longint          row_ops [16];
    longint          reads;
    longint          writes;
    longint          bank_acts [8][16];
    bit              row_open [8][16];
    int unsigned     open_row [8][16];
    longint          refpb [8];
    longint          init_refab_cycle = -1;
    longint          frame_start_cycle = -1;
    bit              in_powerdown;
    lmc_watch        watches [$];
    lmc_refresh_record_t refreshes [$];
    lmc_col_record_t col_log [$];
    lmc_row_record_t row_log [$];
    lmc_col_record_t last_col;
    bit              merged;

    function void reset();
      foreach (row_ops[op]) row_ops[op] = 0;
      foreach (refpb[layer]) refpb[layer] = 0;
      for (int layer = 0; layer < 8; layer++) begin
        for (int bank = 0; bank < 16; bank++) begin
          row_open[layer][bank]  = 1'b0;
          open_row[layer][bank]  = 0;
          bank_acts[layer][bank] = 0;
        end
      end
      reads             = 0;
      writes            = 0;
      init_refab_cycle  = -1;
      frame_start_cycle = -1;
      in_powerdown      = 1'b0;
      watches.delete();
      refreshes.delete();
      col_log.delete();
      row_log.delete();
    endfunction

    function void row_command(input int unsigned op, input bit all_layers, input int unsigned layer,
                              input int unsigned bank, input int unsigned row);
      row_ops[op]++;
      if (merged || all_layers) begin
        layer = 0;
      end
      row_log.push_back('{cycle: core_cycle, op: op, all_layers: all_layers, layer: layer, bank: bank});
      if (row_log.size() > 16384) begin
        void'(row_log.pop_front());
      end
      case (op)
        LMC_ROW_ACT: begin
          row_open[layer][bank]  = 1'b1;
          open_row[layer][bank]  = row;
          bank_acts[layer][bank]++;
        end
        LMC_ROW_PRE: row_open[layer][bank] = 1'b0;
        LMC_ROW_PREA: begin
          for (int index = 0; index < 8; index++) begin
            if (all_layers || merged || index == int'(layer)) begin
              for (int other = 0; other < 16; other++) begin
                row_open[index][other] = 1'b0;
              end
            end
          end
        end
        LMC_ROW_REFPB: begin
          refpb[layer]++;
          refreshes.push_back('{cycle: core_cycle, op: op, layer: layer, bank: bank});
        end
        LMC_ROW_REFAB: begin
          if (all_layers && init_refab_cycle < 0) begin
            init_refab_cycle = core_cycle;
          end
        end
        LMC_ROW_PDE: in_powerdown = 1'b1;
        LMC_ROW_PDX: in_powerdown = 1'b0;
        default: begin
        end
      endcase
    endfunction

    function void col_command(input bit write, input bit auto_pre, input int unsigned layer,
                              input int unsigned bank, input int unsigned col);
      lmc_col_record_t record;
      record.cycle    = core_cycle;
      record.write    = write;
      record.auto_pre = auto_pre;
      record.layer    = merged ? 0 : layer;
      record.bank     = bank;
      record.row      = open_row[record.layer][bank];
      record.col      = col;
      last_col        = record;
      col_log.push_back(record);
      if (col_log.size() > 32768) begin
        void'(col_log.pop_front());
      end
      if (write) begin
        writes++;
      end else begin
        reads++;
      end
      foreach (watches[index]) begin
        lmc_watch watch;
        watch = watches[index];
        if (watch.col_cycle < 0 && watch.write == write && watch.layer == record.layer &&
            watch.bank == bank && watch.row == record.row && watch.col == col) begin
          watch.col_cycle = core_cycle;
          watches.delete(index);
          break;
        end
      end
      if (auto_pre) begin
        row_open[record.layer][bank] = 1'b0;
      end
    endfunction

    // Count column commands of one direction to one DRAM address in a window
    function int unsigned commands_to(input bit write, input int unsigned layer, input int unsigned bank,
                                      input int unsigned row, input int unsigned col, input longint first,
                                      input longint last);
      int unsigned count;
      count = 0;
      foreach (col_log[index]) begin
        if (col_log[index].write == write && col_log[index].layer == (merged ? 0 : layer) &&
            col_log[index].bank == bank && col_log[index].row == row && col_log[index].col == col &&
            col_log[index].cycle >= first && col_log[index].cycle <= last) begin
          count++;
        end
      end
      return count;
    endfunction

    function lmc_watch watch(input bit write, input int unsigned layer, input int unsigned bank,
                             input int unsigned row, input int unsigned col, input longint start_cycle);
      lmc_watch entry;
      entry             = new();
      entry.write       = write;
      entry.layer       = merged ? 0 : layer;
      entry.bank        = bank;
      entry.row         = row;
      entry.col         = col;
      entry.start_cycle = start_cycle;
      entry.act_before  = bank_acts[entry.layer][bank];
      watches.push_back(entry);
      return entry;
    endfunction
  endclass

  // Random burst generator over a window of lines
  class lmc_traffic;
    longint      base_line      = 0;
    longint      window_lines   = 2048;
    int unsigned id_count       = 16;
    int unsigned narrow_percent = 15;
    int unsigned fixed_percent  = 4;
    int unsigned wrap_percent   = 8;
    int unsigned long_percent   = 10;
    int unsigned partial_percent = 20;
    int unsigned empty_percent  = 3;
    int unsigned beyond_percent = 0;
    int unsigned lock_percent   = 5;
    int unsigned hot_percent    = 0;
    longint      hot_lines      = 16;
    longint      capacity_lines;

    function lmc_axi_txn make(input bit write);
      lmc_axi_txn  txn;
      longint      line_index;
      bit          beyond;
      txn       = new();
      txn.write = write;
      txn.id    = $urandom % id_count;
      txn.qos   = $urandom % 16;
      txn.lock  = chance(lock_percent);
      beyond     = chance(beyond_percent);
      line_index = base_line + ($urandom % window_lines);
      if (chance(hot_percent)) begin
        line_index = base_line + ($urandom % hot_lines);
      end
      if (beyond) begin
        line_index = capacity_lines + ($urandom % 256);
      end
      if (chance(narrow_percent)) begin
        // Make a narrow burst of any type
        txn.size = $urandom % 6;
        if (chance(fixed_percent * 4)) begin
          txn.burst = 0;
          txn.len   = $urandom % 4;
        end else if (chance(wrap_percent * 4)) begin
          txn.burst = 2;
          txn.len   = (2 << ($urandom % 3)) - 1;
        end else begin
          txn.burst = 1;
          txn.len   = $urandom % 12;
        end
        txn.addr = (line_index << 6) + (($urandom % 64) & ~((1 << txn.size) - 1));
        if (txn.burst != 2 && chance(50)) begin
          txn.addr = (line_index << 6) + ($urandom % 64);
        end
      end else begin
        txn.size  = 6;
        txn.burst = 1;
        txn.len   = chance(long_percent) ? ($urandom % 16) : 0;
        txn.addr  = line_index << 6;
        if (chance(wrap_percent)) begin
          txn.burst = 2;
          txn.len   = (2 << ($urandom % 2)) - 1;
          txn.addr  = line_index << 6;
        end else if (chance(fixed_percent)) begin
          txn.burst = 0;
          txn.len   = $urandom % 3;
        end
      end

      // FIXED bursts beyond the capacity are left to their own test
      if (beyond && txn.burst == 0) begin
        txn.burst = 1;
      end

      // Keep INCR bursts inside one 4 KB page
      if (txn.burst == 1) begin
        longint bytes;
        longint aligned;
        bytes   = longint'(1) << txn.size;
        aligned = (txn.addr / bytes) * bytes;
        while (txn.len > 0 && ((aligned + (txn.len + 1) * bytes - 1) >> 12) != (txn.addr >> 12)) begin
          txn.len--;
        end
      end

      if (write) begin
        fill(txn);
      end
      return txn;
    endfunction

    // Fill random data and strobes inside each beat's lanes
    function void fill(lmc_axi_txn txn);
      txn.compute_beats();
      txn.data.delete();
      txn.strb.delete();
      for (int unsigned beat = 0; beat <= txn.len; beat++) begin
        logic [LMC_AXI_STRB_WIDTH-1:0] strb;
        logic [LMC_AXI_STRB_WIDTH-1:0] lanes;
        lanes = txn.lane_mask(beat);
        strb  = lanes;
        if (chance(partial_percent)) begin
          strb = lanes & {$urandom, $urandom};
          if (chance(50)) begin
            for (int word = 0; word < LMC_WORDS; word++) begin
              if (chance(50)) strb[word*8 +: 8] = '0;
            end
          end
        end
        if (chance(empty_percent)) begin
          strb = '0;
        end
        txn.data.push_back(random_line());
        txn.strb.push_back(strb);
      end
    endfunction
  endclass

  // Register layer, boot sequence and scoreboard
  class lmc_env;
    lmc_config         cfg;
    lmc_map_model      map;
    lmc_ref_model      model;
    lmc_axi_master     axi;
    lmc_apb_master     apb;
    lmc_traffic        traffic;
    lmc_stack_handle   stack;
    lmc_board          board;
    lmc_phy_monitor    monitor;
    bit                error_matched [$];
    int unsigned       int_cleared [8];
    bit                check_port_open;
    longint            boot_cycle;

    function new(virtual lmc_axi_if axi_vif, virtual lmc_apb_if apb_vif, lmc_stack_handle stack_access,
                 lmc_board board, lmc_phy_monitor monitor);
      this.stack   = stack_access;
      this.board   = board;
      this.monitor = monitor;
      axi     = new(axi_vif);
      apb     = new(apb_vif);
      cfg     = new();
      traffic = new();
    endfunction

    // Build a fresh map and model for the next boot
    function void build_model();
      map = new();
      map.standard(cfg);
      model = new(map, cfg.layers());
      axi.set_model(model);
      traffic.capacity_lines = model.capacity_lines;
      error_matched.delete();
      foreach (int_cleared[index]) int_cleared[index] = 0;
      monitor.merged = cfg.merged;
    endfunction

    // Write every programmed register and read it back
    task program_registers();
      logic [31:0] map_words [9];
      logic [31:0] words [$];
      logic [11:0] offsets [$];
      lmc_timing_t t;
      int          hit_limit;

      // Collect the values in offset order
      offsets.push_back(REG_BOOT);
      words.push_back({27'd0, cfg.merged, 2'd0, 2'(cfg.layers_log2)});
      map.register_words(map_words);
      for (int index = 0; index < 9; index++) begin
        offsets.push_back(REG_MAP_CAPACITY + 12'(4 * index));
        words.push_back(map_words[index]);
      end
      offsets.push_back(REG_SCHED);
      words.push_back({4'(cfg.qos_threshold), 4'(cfg.switch_after), 1'b0, 7'(cfg.wr_low_mark), 1'b0,
                       7'(cfg.wr_high_mark), 7'd0, cfg.in_order});
      offsets.push_back(REG_AGE_CAP);
      words.push_back(32'(cfg.age_cap));
      offsets.push_back(REG_PAGE);
      words.push_back(32'(cfg.page_idle));

      // Override HIT_LIMIT from the command line to measure away from its reset value
      if ($value$plusargs("hit_limit=%d", hit_limit)) begin
        cfg.hit_limit = hit_limit;
      end
      offsets.push_back(REG_HIT_LIMIT);
      words.push_back({26'd0, 6'(cfg.hit_limit)});

      offsets.push_back(REG_REFRESH);
      words.push_back({30'd0, cfg.all_bank, cfg.refresh});
      offsets.push_back(REG_POWER);
      words.push_back({6'd0, 10'(cfg.pd_idle), 14'd0, 1'b0, cfg.pd_enable});
      offsets.push_back(REG_SCRUB);
      words.push_back(32'd0);
      offsets.push_back(REG_TIMING_SEL);
      words.push_back(32'(cfg.active_set()));
      for (int set = 0; set < 2; set++) begin
        logic [11:0] base;
        t    = cfg.timing[set];
        base = REG_TS_BASE + 12'(set * 'h40);
        offsets.push_back(base + 12'h00);
        words.push_back({t.t_rc, t.t_ras, t.t_rp, t.t_rcd});
        offsets.push_back(base + 12'h04);
        words.push_back({8'd0, t.t_faw, t.t_rrd_l, t.t_rrd_s});
        offsets.push_back(base + 12'h08);
        words.push_back({t.t_wr, t.t_rtp, t.t_ccd_l, t.t_ccd_s});
        offsets.push_back(base + 12'h0C);
        words.push_back({4'd0, t.gap_wr, 4'd0, t.gap_rw, t.t_wtr_l, t.t_wtr_s});
        offsets.push_back(base + 12'h10);
        words.push_back({15'd0, t.half_rate, 2'd0, t.wl, 2'd0, t.rl});
        offsets.push_back(base + 12'h14);
        words.push_back({16'd0, t.t_refi});
        offsets.push_back(base + 12'h18);
        words.push_back({6'd0, t.t_rfcab, 6'd0, t.t_rfcpb});
        offsets.push_back(base + 12'h1C);
        words.push_back({8'd0, t.t_mrd, t.t_cke, t.t_xp});
        offsets.push_back(base + 12'h20);
        words.push_back({6'd0, t.t_ckesr, 6'd0, t.t_xs});
        for (int index = 0; index < LMC_MR_ENTRIES; index++) begin
          offsets.push_back(REG_MR_BASE + 12'(set * 'h20 + 4 * index));
          words.push_back({15'd0, cfg.mode_regs[set][index]});
        end
      end
      offsets.push_back(REG_INT_ENABLE);
      words.push_back(cfg.int_enable);

      // Write, then read back
      foreach (offsets[index]) begin
        apb.write(offsets[index], words[index]);
      end
      foreach (offsets[index]) begin
        apb.expect_read(offsets[index], words[index]);
      end
    endtask

    // Reset both domains, program the controller and the stack model, and initialize
    task boot();
      logic [31:0] status;
      int unsigned polls;
      board.init_started(1'b0);
      board.core_reset(1'b0);
      board.apb_reset(1'b0);
      axi.abandon();
      axi.reset_bus();
      apb.idle();
      board.core_cycles(8);
      monitor.reset();
      build_model();
      board.core_reset(1'b1);
      board.apb_reset(1'b1);
      board.core_cycles(4);
      board.pclk_cycles(3);
      note($sformatf("boot: %s", cfg.describe()));

      configure_stack();
      apb.expect_read(REG_PARAMS, 32'h0020_1008, 32'h00FF_FFFF);
      apb.expect_read(REG_QUEUES, {16'h0, queue_entries("wr_entries"), queue_entries("rd_entries")},
                      32'h0000_FFFF);
      apb.expect_read(REG_STATUS, 32'h0, 32'h3FF);
      program_registers();
      boot_start();
    endtask

    // Configure the stack model with the values the controller gets
    function void configure_stack();
      stack.configure(cfg.layers(), cfg.merged);
      stack.load_timing(0, cfg.timing[0]);
      stack.load_timing(1, cfg.timing[1]);
      stack.select_set(cfg.active_set());
      stack.set_refresh(cfg.refresh, cfg.all_bank);
      stack.set_refresh_check(1'b1);
      stack.set_temp_rate(2'd0);
    endfunction

    // Start initialization and wait for the AXI port to open
    task boot_start();
      logic [31:0] status;
      int unsigned polls;
      board.init_started(1'b1);
      apb.write(REG_INIT, 32'h1);
      polls = 0;
      do begin
        apb.read(REG_STATUS, status);
        polls++;
      end while (!(status & STATUS_INIT_DONE) && polls < 2000);
      if (!(status & STATUS_INIT_DONE)) begin
        report_error("initialization never completed");
        return;
      end
      if ((status & STATUS_INIT_BUSY) || ((status & STATUS_TIMING_SEL) != 0) != cfg.half_rate ||
          ((status & STATUS_HALF_RATE) != 0) != cfg.half_rate) begin
        report_error($sformatf("STATUS 0x%03h after initialization of %s", status, cfg.describe()));
      end
      apb.expect_read(REG_INT_STATUS, INT_INIT_DONE, INT_INIT_DONE);
      if (monitor.row_ops[LMC_ROW_MRW] != 2) begin
        report_error($sformatf("%0d MRW during initialization, expected the 2 enabled entries",
                               monitor.row_ops[LMC_ROW_MRW]));
      end

      // Check the locked registers
      apb.write(REG_BOOT, {27'd0, cfg.merged, 2'd0, 2'(cfg.layers_log2)}, 1'b1);
      apb.write(REG_INIT, 32'h1, 1'b1);
      apb.write(REG_INT_CLEAR, INT_INIT_DONE);
      boot_cycle = core_cycle;
      note($sformatf("boot: initialization done after %0d status polls", polls));
      axi.start();
    endtask

    // Send single-line bursts
    function lmc_axi_txn line_write(input longint line_index, input logic [LMC_LINE_BITS-1:0] data,
                                    input logic [LMC_AXI_STRB_WIDTH-1:0] strb, input int unsigned id = 1);
      lmc_axi_txn txn;
      txn       = new();
      txn.write = 1'b1;
      txn.id    = id;
      txn.addr  = line_index << 6;
      txn.len   = 0;
      txn.size  = 6;
      txn.burst = 1;
      txn.qos   = 0;
      txn.data.push_back(data);
      txn.strb.push_back(strb);
      axi.send(txn);
      return txn;
    endfunction

    function lmc_axi_txn line_read(input longint line_index, input int unsigned id = 2);
      lmc_axi_txn txn;
      txn       = new();
      txn.write = 1'b0;
      txn.id    = id;
      txn.addr  = line_index << 6;
      txn.len   = 0;
      txn.size  = 6;
      txn.burst = 1;
      txn.qos   = 0;
      axi.send(txn);
      return txn;
    endfunction

    task wait_done(lmc_axi_txn txn, input int unsigned limit = 20000);
      int unsigned waited;
      waited = 0;
      while (!txn.done && waited < limit) begin
        board.core_cycles(1);
        waited++;
      end
      if (!txn.done) begin
        report_error($sformatf("%s did not complete in %0d cycles", txn.describe(), limit));
      end
    endtask

    task wait_idle(input int unsigned limit = 200000);
      int unsigned waited;
      waited = 0;
      while (!axi.idle() && waited < limit) begin
        board.core_cycles(8);
        waited += 8;
      end
      if (!axi.idle()) begin
        report_error($sformatf("%0d reads and %0d writes still open after %0d cycles", axi.reads_open,
                               axi.writes_open, limit));
      end
    endtask

    // Wait until both queues are empty, so every posted write is in the stack
    task wait_queues_empty(input int unsigned limit = 20000);
      logic [31:0] read_occ;
      logic [31:0] write_occ;
      longint      start;
      wait_idle(limit);
      start = core_cycle;
      do begin
        apb.read(REG_RD_OCC, read_occ);
        apb.read(REG_WR_OCC, write_occ);
      end while ((read_occ[6:0] != 0 || write_occ[6:0] != 0) && core_cycle - start < limit);
      if (read_occ[6:0] != 0 || write_occ[6:0] != 0) begin
        report_error($sformatf("queues not empty after %0d cycles: %0d reads, %0d writes", limit, read_occ[6:0],
                               write_occ[6:0]));
      end
      board.core_cycles(64);
    endtask

    // Tell whether a read got its data too early for a RD command to its line to have supplied it
    function bit forwarded(lmc_axi_txn txn);
      int unsigned layer;
      int unsigned bank;
      int unsigned row;
      int unsigned col;
      map.decode(txn.line_of(0), layer, bank, row, col);
      return txn.done && monitor.commands_to(1'b0, layer, bank, row, col, txn.request_cycle,
                                             txn.first_valid_cycle - cfg.active_timing().rl) == 0;
    endfunction

    // Locate one word of a line in the stack
    function void word_location(input longint line_index, input int unsigned word, output int unsigned layer,
                                output int unsigned bank, output int unsigned row, output int unsigned col,
                                output int unsigned beat);
      int unsigned line_layer;
      map.decode(line_index, line_layer, bank, row, col);
      beat  = word / 2;
      layer = map.beat_layer(line_layer, col, beat, cfg.layers());
    endfunction

    // Flip bits of one stored word (data 63:0, check 71:64)
    function void flip_word(input longint line_index, input int unsigned word, input logic [71:0] mask);
      corrupt_word(line_index, word, mask);
      model.flip(line_index, word, mask);
    endfunction

    // Change a stored word without telling the model
    function void corrupt_word(input longint line_index, input int unsigned word, input logic [71:0] mask);
      int unsigned  layer;
      int unsigned  bank;
      int unsigned  row;
      int unsigned  col;
      int unsigned  beat;
      logic [143:0] beat_mask;
      word_location(line_index, word, layer, bank, row, col, beat);
      beat_mask = '0;
      beat_mask[(word % 2) * 64 +: 64]      = mask[63:0];
      beat_mask[128 + (word % 2) * 8 +: 8] = mask[71:64];
      stack.flip_bits(layer, bank, row, col, beat, beat_mask);
    endfunction

    // Read a stored word from the stack as {check, data}
    function logic [71:0] stored_word(input longint line_index, input int unsigned word);
      int unsigned  layer;
      int unsigned  bank;
      int unsigned  row;
      int unsigned  col;
      int unsigned  beat;
      logic [143:0] value;
      word_location(line_index, word, layer, bank, row, col, beat);
      value = stack.peek(layer, bank, row, col, beat);
      return {value[128 + (word % 2) * 8 +: 8], value[(word % 2) * 64 +: 64]};
    endfunction

    // Compare the error counters, log and interrupt bits with the model
    task check_errors();
      logic [31:0] value;
      logic [31:0] status;
      int unsigned expected_total;
      int unsigned optional_total;
      int unsigned log_count;
      int unsigned kinds [6];
      logic [11:0] counters [6];
      kinds    = '{KIND_CE, KIND_UE, KIND_PHY, KIND_POISON, KIND_SCRUB_CE, KIND_SCRUB_UE};
      counters = '{REG_ERR_CE, REG_ERR_UE, REG_ERR_PHY, REG_ERR_POISON, REG_ERR_SCRUB_CE, REG_ERR_SCRUB_UE};
      foreach (kinds[index]) begin
        apb.read(counters[index], value);
        if (value < model.expected_count(kinds[index]) || value > model.expected_count(kinds[index], 1'b1)) begin
          report_error($sformatf("error counter 0x%03h is %0d, expected %0d to %0d", counters[index], value,
                                 model.expected_count(kinds[index]), model.expected_count(kinds[index], 1'b1)));
        end
      end
      apb.read(REG_ERR_DECERR, value);
      if (value < model.decerr_min || value > model.decerr_max) begin
        report_error($sformatf("ERR_DECERR is %0d, expected %0d to %0d", value, model.decerr_min,
                               model.decerr_max));
      end

      // Match log entries against the expected events not yet seen
      while (error_matched.size() < model.expected_errors.size()) begin
        error_matched.push_back(1'b0);
      end
      expected_total = 0;
      optional_total = 0;
      foreach (error_matched[index]) begin
        if (!error_matched[index]) begin
          expected_total += !model.expected_errors[index].optional;
          optional_total += model.expected_errors[index].optional;
        end
      end
      apb.read(REG_ERR_LOG_STATUS, status);
      log_count = status[3:0];
      if (log_count < ((expected_total > 8) ? 8 : expected_total) ||
          log_count > ((expected_total + optional_total > 8) ? 8 : expected_total + optional_total)) begin
        report_error($sformatf("error log holds %0d entries, expected %0d to %0d", log_count, expected_total,
                               expected_total + optional_total));
      end
      if ((expected_total > 8 && !status[8]) || (expected_total + optional_total <= 8 && status[8])) begin
        report_error($sformatf("error log OVERFLOW %0d with %0d to %0d events", status[8], expected_total,
                               expected_total + optional_total));
      end
      for (int entry = 0; entry < int'(log_count); entry++) begin
        logic [31:0] info;
        logic [31:0] address;
        logic [31:0] row;
        bit          found;
        apb.read(REG_ERR_LOG_INFO, info);
        apb.read(REG_ERR_LOG_ADDR, address);
        apb.read(REG_ERR_LOG_ROW, row);
        found = 1'b0;
        foreach (model.expected_errors[index]) begin
          lmc_error_expect_t expected;
          logic [7:0]        words;
          expected = model.expected_errors[index];
          words    = info[15:8];
          if (error_matched[index] || info[2:0] != expected.kind) continue;
          if ((words & expected.words_required) != expected.words_required) continue;
          if ((words & ~expected.words_allowed) != '0) continue;
          if (address[2:0] != expected.layer || address[7:4] != expected.bank || address[13:8] != expected.col ||
              row[15:0] != expected.row) continue;
          error_matched[index] = 1'b1;
          found = 1'b1;
          note($sformatf("error log: kind %0d words 0x%02h layer %0d bank %0d row %0d col %0d (%s)", info[2:0],
                         words, address[2:0], address[7:4], row[15:0], address[13:8], expected.origin));
          break;
        end
        if (!found) begin
          report_error($sformatf("unexpected error log entry: kind %0d words 0x%02h layer %0d bank %0d row %0d col %0d",
                                 info[2:0], info[15:8], address[2:0], address[7:4], row[15:0], address[13:8]));
        end
        apb.write(REG_CLEAR, CLEAR_LOG_POP);
      end
      if (status[8]) begin
        foreach (error_matched[index]) error_matched[index] = 1'b1;
        apb.write(REG_CLEAR, CLEAR_LOG_RESET);
      end
      foreach (error_matched[index]) begin
        if (!error_matched[index] && model.expected_errors[index].optional) begin
          error_matched[index] = 1'b1;
        end else if (!error_matched[index]) begin
          report_error($sformatf("expected error event kind %0d (%s) not in the log", model.expected_errors[index].kind,
                                 model.expected_errors[index].origin));
          error_matched[index] = 1'b1;
        end
      end
      apb.expect_read(REG_ERR_LOG_STATUS, 0, 32'h10F);

      // Check the interrupt bits of the events since the last clear
      apb.read(REG_INT_STATUS, value);
      check_int_bit(value, INT_CE, 0, model.expected_count(KIND_CE) + model.expected_count(KIND_SCRUB_CE),
                    model.expected_count(KIND_CE, 1'b1) + model.expected_count(KIND_SCRUB_CE, 1'b1), "CE");
      check_int_bit(value, INT_UE, 1,
                    model.expected_count(KIND_UE) + model.expected_count(KIND_POISON) +
                    model.expected_count(KIND_SCRUB_UE),
                    model.expected_count(KIND_UE, 1'b1) + model.expected_count(KIND_POISON, 1'b1) +
                    model.expected_count(KIND_SCRUB_UE, 1'b1), "UE");
      check_int_bit(value, INT_PHY_ERR, 2, model.expected_count(KIND_PHY), model.expected_count(KIND_PHY, 1'b1),
                    "PHY_ERR");
      if (board.irq() != ((value & cfg.int_enable) != 0)) begin
        report_error($sformatf("irq %0d with INT_STATUS 0x%02h and INT_ENABLE 0x%02h", board.irq(), value,
                               cfg.int_enable));
      end
      apb.write(REG_INT_CLEAR, INT_CE | INT_UE | INT_PHY_ERR | INT_LOG_OVERFLOW);
      int_cleared[0] = model.expected_count(KIND_CE, 1'b1) + model.expected_count(KIND_SCRUB_CE, 1'b1);
      int_cleared[1] = model.expected_count(KIND_UE, 1'b1) + model.expected_count(KIND_POISON, 1'b1) +
                       model.expected_count(KIND_SCRUB_UE, 1'b1);
      int_cleared[2] = model.expected_count(KIND_PHY, 1'b1);
    endtask

    function void check_int_bit(input logic [31:0] status, input logic [31:0] mask, input int index,
                                input int unsigned total, input int unsigned total_optional, input string name);
      bit expected;
      expected = total > int_cleared[index];
      if (!expected && total_optional > int_cleared[index]) begin
        return;
      end
      if (((status & mask) != 0) != expected) begin
        report_error($sformatf("INT_STATUS.%s is %0d, expected %0d", name, (status & mask) != 0, expected));
      end
    endfunction

    // Compare the refresh debt registers with the stack model
    task check_debt();
      logic [31:0] words [2];
      int          low [8];
      int          high [8];
      bit          reading;
      foreach (low[layer]) begin
        low[layer]  = stack.refresh_debt(layer);
        high[layer] = low[layer];
      end

      // The register is sampled somewhere inside its APB read, so keep the model's range over the reads
      reading = 1'b1;
      fork
        begin
          apb.read(REG_REF_DEBT0, words[0]);
          apb.read(REG_REF_DEBT1, words[1]);
          reading = 1'b0;
        end
        while (reading) begin
          board.core_negedge();
          foreach (low[layer]) begin
            if (stack.refresh_debt(layer) < low[layer]) low[layer] = stack.refresh_debt(layer);
            if (stack.refresh_debt(layer) > high[layer]) high[layer] = stack.refresh_debt(layer);
          end
        end
      join
      for (int layer = 0; layer < (cfg.merged ? 1 : int'(cfg.layers())); layer++) begin
        int debt;
        debt = int'($signed(words[layer / 4][(layer % 4) * 8 +: 5]));
        if (debt < -8 || debt > 8 || debt > high[layer] + 1 || debt < low[layer] - 1) begin
          report_error($sformatf("REF_DEBT of layer %0d is %0d, stack model has %0d to %0d during the read", layer,
                                 debt, low[layer], high[layer]));
        end
      end
    endtask

    // Run the scoreboard checks at the end of a run
    task finish();
      wait_idle();
      board.core_cycles(200);
      check_errors();
      check_debt();
      if (stack.violations() != 0) begin
        report_error($sformatf("stack model reports %0d violations", stack.violations()));
      end
      note($sformatf("scoreboard: %0d read beats (%0d data bytes compared), %0d line reads and %0d write bursts checked, %0d error events expected",
                     model.read_beats_checked, model.bytes_compared, model.reads_checked, model.writes_checked,
                     model.expected_errors.size()));
      stack.summary();
    endtask
  endclass

endpackage
