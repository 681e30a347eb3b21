// Register block types and constants

package lmc_regs_pkg;
  import lmc_pkg::*;

  // Register groups inside the select vector
  localparam int unsigned MAP_REGS    = 9;
  localparam int unsigned POLICY_REGS = 9;
  localparam int unsigned TS_REGS     = 9;
  localparam int unsigned PERF_REGS   = 6;
  localparam int unsigned ERR_COUNTS  = 7;
  localparam int unsigned LOG_REGS    = 4;

  localparam int unsigned MAP_CAPACITY = 0;
  localparam int unsigned MAP_LAYER    = 1;
  localparam int unsigned MAP_BANK     = 2;
  localparam int unsigned MAP_COL0     = 3;
  localparam int unsigned MAP_COL1     = 4;
  localparam int unsigned MAP_ROW0     = 5;

  localparam int unsigned POL_SCHED          = 0;
  localparam int unsigned POL_AGE_CAP        = 1;
  localparam int unsigned POL_PAGE           = 2;
  localparam int unsigned POL_REFRESH        = 3;
  localparam int unsigned POL_POWER          = 4;
  localparam int unsigned POL_SR_IDLE        = 5;
  localparam int unsigned POL_SCRUB          = 6;
  localparam int unsigned POL_SCRUB_INTERVAL = 7;
  localparam int unsigned POL_HIT_LIMIT      = 8;

  localparam int unsigned TS_ROW  = 0;
  localparam int unsigned TS_ACT  = 1;
  localparam int unsigned TS_COL  = 2;
  localparam int unsigned TS_TURN = 3;
  localparam int unsigned TS_LAT  = 4;
  localparam int unsigned TS_REFI = 5;
  localparam int unsigned TS_RFC  = 6;
  localparam int unsigned TS_PWR  = 7;
  localparam int unsigned TS_SREF = 8;

  // Shortest latencies that the read and write data paths serve
  localparam int unsigned RL_MIN = 2;
  localparam int unsigned WL_MIN = 4;

  localparam int unsigned PERF_CYCLES     = 0;
  localparam int unsigned PERF_SLOTS      = 1;
  localparam int unsigned PERF_RD_OCC     = 2;
  localparam int unsigned PERF_WR_OCC     = 3;
  localparam int unsigned PERF_RD_OCC_SUM = 4;
  localparam int unsigned PERF_WR_OCC_SUM = 5;

  // Error counters follow the error kinds, then DECERR
  localparam int unsigned ERR_DECERR = 6;

  localparam int unsigned LOG_STATUS = 0;
  localparam int unsigned LOG_INFO   = 1;
  localparam int unsigned LOG_ADDR   = 2;
  localparam int unsigned LOG_ROW    = 3;

  // Interrupt bits
  localparam int unsigned INT_BITS         = 8;
  localparam int unsigned INT_INIT_DONE    = 0;
  localparam int unsigned INT_COMMIT_DONE  = 1;
  localparam int unsigned INT_SPARE_DONE   = 2;
  localparam int unsigned INT_CE           = 3;
  localparam int unsigned INT_UE           = 4;
  localparam int unsigned INT_PHY_ERR      = 5;
  localparam int unsigned INT_LOG_OVERFLOW = 6;
  localparam int unsigned INT_RETRAIN_DONE = 7;

  // Error event sources, in the order they enter the log within a cycle
  localparam int unsigned ERR_SOURCES   = 3;
  localparam int unsigned ERR_SRC_SLOT  = 0;
  localparam int unsigned ERR_SRC_QUEUE = 1;
  localparam int unsigned ERR_SRC_SCRUB = 2;

  // Selects of the configuration registers
  typedef struct packed {
    logic                           ctrl;
    logic                           boot;
    logic [MAP_REGS-1:0]            map;
    logic [POLICY_REGS-1:0]         policy;
    logic                           timing_sel;
    logic [1:0][TS_REGS-1:0]        ts;
    logic [1:0][LMC_MR_ENTRIES-1:0] mr;
  } lmc_regs_cfg_sel_t;

  // Selects of the counters
  typedef struct packed {
    logic [PERF_REGS-1:0]      perf;
    logic [LMC_LAYERS_MAX-1:0] slot_data;
    logic [ERR_COUNTS-1:0]     err;
  } lmc_regs_count_sel_t;

  // One-hot register select, registered after the address decode
  typedef struct packed {
    logic                params;
    logic                queues;
    logic                status;
    logic                init;
    logic                commit;
    logic                clear;
    logic [1:0]          ref_debt;
    lmc_regs_cfg_sel_t   cfg;
    logic                spare_index;
    logic                spare_target;
    logic                spare_rows;
    logic                spare_cmd;
    logic                spare_read_target;
    logic                spare_read_rows;
    lmc_regs_count_sel_t count;
    logic                int_status;
    logic                int_enable;
    logic                int_clear;
    logic [LOG_REGS-1:0] err_log;
  } lmc_regs_sel_t;

  // Scheduler, page, refresh, power and scrub shadow group
  typedef struct packed {
    lmc_sched_cfg_t sched;
    logic           refresh_enable;
    logic           all_bank;
    logic           pd_enable;
    logic           sr_enable;
    logic [9:0]     pd_idle;
    logic [15:0]    sr_idle;
    lmc_scrub_cfg_t scrub;
  } lmc_regs_policy_t;

  // Decode a byte address into a register select
  function automatic lmc_regs_sel_t lmc_regs_decode(input logic [11:0] addr);
    lmc_regs_sel_t sel;
    sel = '0;

    sel.params   = addr == 12'h000;
    sel.queues   = addr == 12'h004;
    sel.status   = addr == 12'h008;
    sel.cfg.ctrl = addr == 12'h00C;
    sel.init     = addr == 12'h010;
    sel.commit   = addr == 12'h014;
    sel.clear    = addr == 12'h018;
    sel.cfg.boot = addr == 12'h020;
    sel.ref_debt = {addr == 12'h034, addr == 12'h030};

    for (int i = 0; i < MAP_REGS; i++) begin
      sel.cfg.map[i] = addr == 12'(32'h040 + 4 * i);
    end

    sel.cfg.policy[POL_SCHED]          = addr == 12'h080;
    sel.cfg.policy[POL_AGE_CAP]        = addr == 12'h084;
    sel.cfg.policy[POL_PAGE]           = addr == 12'h088;
    sel.cfg.policy[POL_HIT_LIMIT]      = addr == 12'h08C;
    sel.cfg.policy[POL_REFRESH]        = addr == 12'h0A0;
    sel.cfg.policy[POL_POWER]          = addr == 12'h0A4;
    sel.cfg.policy[POL_SR_IDLE]        = addr == 12'h0A8;
    sel.cfg.policy[POL_SCRUB]          = addr == 12'h0B0;
    sel.cfg.policy[POL_SCRUB_INTERVAL] = addr == 12'h0B4;
    sel.cfg.timing_sel                 = addr == 12'h0C0;

    for (int set = 0; set < 2; set++) begin
      for (int i = 0; i < TS_REGS; i++) begin
        sel.cfg.ts[set][i] = addr == 12'(32'h100 + 32'h040 * set + 4 * i);
      end
      for (int i = 0; i < LMC_MR_ENTRIES; i++) begin
        sel.cfg.mr[set][i] = addr == 12'(32'h200 + 32'h020 * set + 4 * i);
      end
    end

    sel.spare_index       = addr == 12'h300;
    sel.spare_target      = addr == 12'h304;
    sel.spare_rows        = addr == 12'h308;
    sel.spare_cmd         = addr == 12'h30C;
    sel.spare_read_target = addr == 12'h310;
    sel.spare_read_rows   = addr == 12'h314;

    for (int i = 0; i < PERF_REGS; i++) begin
      sel.count.perf[i] = addr == 12'(32'h400 + 4 * i);
    end
    for (int i = 0; i < LMC_LAYERS_MAX; i++) begin
      sel.count.slot_data[i] = addr == 12'(32'h440 + 4 * i);
    end
    for (int i = 0; i < ERR_COUNTS; i++) begin
      sel.count.err[i] = addr == 12'(32'h480 + 4 * i);
    end

    sel.int_status = addr == 12'h500;
    sel.int_enable = addr == 12'h504;
    sel.int_clear  = addr == 12'h508;

    for (int i = 0; i < LOG_REGS; i++) begin
      sel.err_log[i] = addr == 12'(32'h600 + 4 * i);
    end
    return sel;
  endfunction

  // Reset map: eight independent layers, 16 banks, 65,536 rows, 64 columns
  function automatic lmc_map_cfg_t lmc_regs_map_reset();
    lmc_map_cfg_t map;
    map.capacity_log2 = LMC_BLOCK_SEL_W'(29);
    for (int i = 0; i < LMC_LAYER_W; i++) map.layer_sel[i] = LMC_BLOCK_SEL_W'(i);
    for (int i = 0; i < LMC_BG_W; i++) map.bank_group_sel[i] = LMC_BLOCK_SEL_W'(3 + i);
    for (int i = 0; i < LMC_BA_W; i++) map.bank_sel[i] = LMC_BLOCK_SEL_W'(5 + i);
    for (int i = 0; i < LMC_COL_W; i++) map.col_sel[i] = LMC_BLOCK_SEL_W'(7 + i);
    for (int i = 0; i < LMC_ROW_W; i++) map.row_sel[i] = LMC_BLOCK_SEL_W'(13 + i);
    return map;
  endfunction

  localparam lmc_map_cfg_t LMC_REGS_MAP_RESET = lmc_regs_map_reset();

  localparam lmc_regs_policy_t LMC_REGS_POLICY_RESET = '{
    sched: '{
      in_order: 1'b0,
      wr_high_mark: 7'd48,
      wr_low_mark: 7'd16,
      age_cap: 12'd328,
      hit_limit: 6'd2,
      switch_after: 4'd4,
      qos_threshold: 4'd8,
      page_idle: 8'd16
    },
    refresh_enable: 1'b1,
    all_bank: 1'b0,
    pd_enable: 1'b0,
    sr_enable: 1'b0,
    pd_idle: 10'd32,
    sr_idle: 16'd4096,
    scrub: '{enable: 1'b0, interval: 20'd16384}
  };

  // Full-rate point
  localparam lmc_timing_t LMC_REGS_TS0_RESET = '{
    half_rate: 1'b0,
    t_rcd: 8'd5,
    t_rp: 8'd5,
    t_ras: 8'd11,
    t_rc: 8'd16,
    t_rrd_s: 8'd2,
    t_rrd_l: 8'd2,
    t_ccd_s: 8'd1,
    t_ccd_l: 8'd2,
    t_faw: 8'd10,
    t_rtp: 8'd3,
    t_wr: 8'd5,
    t_wtr_s: 8'd1,
    t_wtr_l: 8'd3,
    t_refi: 16'd1300,
    t_rfcpb: 10'd44,
    t_rfcab: 10'd87,
    t_xp: 8'd3,
    t_cke: 8'd3,
    t_xs: 10'd90,
    t_ckesr: 10'd5,
    t_mrd: 8'd3,
    rl: 6'd12,
    wl: 6'd6,
    gap_rw: 4'd2,
    gap_wr: 4'd2
  };

  // Half-rate point
  localparam lmc_timing_t LMC_REGS_TS1_RESET = '{
    half_rate: 1'b1,
    t_rcd: 8'd6,
    t_rp: 8'd6,
    t_ras: 8'd12,
    t_rc: 8'd18,
    t_rrd_s: 8'd2,
    t_rrd_l: 8'd3,
    t_ccd_s: 8'd2,
    t_ccd_l: 8'd2,
    t_faw: 8'd12,
    t_rtp: 8'd3,
    t_wr: 8'd6,
    t_wtr_s: 8'd1,
    t_wtr_l: 8'd3,
    t_refi: 16'd1300,
    t_rfcpb: 10'd44,
    t_rfcab: 10'd87,
    t_xp: 8'd3,
    t_cke: 8'd3,
    t_xs: 10'd90,
    t_ckesr: 10'd5,
    t_mrd: 8'd3,
    rl: 6'd14,
    wl: 6'd7,
    gap_rw: 4'd2,
    gap_wr: 4'd2
  };

  // Saturating counter step
  function automatic logic [31:0] lmc_regs_sat_add(input logic [31:0] value, input logic [31:0] step);
    logic [32:0] sum;
    sum = {1'b0, value} + {1'b0, step};
    return sum[32] ? '1 : sum[31:0];
  endfunction

endpackage
