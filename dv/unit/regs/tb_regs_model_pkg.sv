// Register model of the specification

package tb_regs_model_pkg;
  import lmc_pkg::*;

  typedef enum int {
    CLS_STATUS,
    CLS_LIVE,
    CLS_STATIC,
    CLS_SHADOW,
    CLS_COMMAND
  } reg_class_e;

  // Shadow groups
  typedef enum int {
    GRP_NONE,
    GRP_MAP,
    GRP_POLICY,
    GRP_SELECT,
    GRP_SET0,
    GRP_SET1
  } reg_group_e;

  typedef struct {
    int          offset;
    string       name;
    reg_class_e  cls;
    reg_group_e  group;
    logic [31:0] mask;
    logic [31:0] reset;
  } reg_info_t;

  // Build sizes of the default configuration
  localparam int LAYERS_MAX      = 8;
  localparam int BANKS_PER_LAYER = 16;
  localparam int SPARE_ENTRIES   = 32;
  localparam int RD_ENTRIES      = 64;
  localparam int WR_ENTRIES      = 64;
  localparam int LOG_DEPTH       = 8;

  // Latency register and the shortest latencies it accepts
  localparam int TS_LAT_INDEX      = 4;
  localparam int LATENCY_READ_MIN  = 2;
  localparam int LATENCY_WRITE_MIN = 4;

  // Offsets used by name
  localparam int PARAMS            = 'h000;
  localparam int QUEUES            = 'h004;
  localparam int STATUS            = 'h008;
  localparam int CTRL              = 'h00C;
  localparam int INIT              = 'h010;
  localparam int COMMIT            = 'h014;
  localparam int CLEAR             = 'h018;
  localparam int BOOT              = 'h020;
  localparam int REF_DEBT0         = 'h030;
  localparam int REF_DEBT1         = 'h034;
  localparam int MAP_CAPACITY      = 'h040;
  localparam int MAP_ROW3          = 'h060;
  localparam int SCHED             = 'h080;
  localparam int AGE_CAP           = 'h084;
  localparam int PAGE              = 'h088;
  localparam int HIT_LIMIT         = 'h08C;
  localparam int REFRESH           = 'h0A0;
  localparam int POWER             = 'h0A4;
  localparam int SR_IDLE           = 'h0A8;
  localparam int SCRUB             = 'h0B0;
  localparam int SCRUB_INTERVAL    = 'h0B4;
  localparam int TIMING_SEL        = 'h0C0;
  localparam int SPARE_INDEX       = 'h300;
  localparam int SPARE_TARGET      = 'h304;
  localparam int SPARE_ROWS        = 'h308;
  localparam int SPARE_CMD         = 'h30C;
  localparam int SPARE_READ_TARGET = 'h310;
  localparam int SPARE_READ_ROWS   = 'h314;
  localparam int CYCLES            = 'h400;
  localparam int SLOTS             = 'h404;
  localparam int RD_OCC            = 'h408;
  localparam int WR_OCC            = 'h40C;
  localparam int RD_OCC_SUM        = 'h410;
  localparam int WR_OCC_SUM        = 'h414;
  localparam int SLOT_DATA0        = 'h440;
  localparam int ERR_CE            = 'h480;
  localparam int ERR_DECERR        = 'h498;
  localparam int INT_STATUS        = 'h500;
  localparam int INT_ENABLE        = 'h504;
  localparam int INT_CLEAR         = 'h508;
  localparam int ERR_LOG_STATUS    = 'h600;
  localparam int ERR_LOG_INFO      = 'h604;
  localparam int ERR_LOG_ADDR      = 'h608;
  localparam int ERR_LOG_ROW       = 'h60C;

  function automatic int ts_reg(int set, int index);
    return 'h100 + 'h40 * set + 4 * index;
  endfunction

  function automatic int mr_reg(int set, int index);
    return 'h200 + 'h20 * set + 4 * index;
  endfunction

  // Timing-set words of the default sets, in register order
  localparam logic [31:0] TS_MASK[9] = '{
    32'hFFFF_FFFF, 32'h00FF_FFFF, 32'hFFFF_FFFF, 32'h0F0F_FFFF, 32'h0001_3F3F,
    32'h0000_FFFF, 32'h03FF_03FF, 32'h00FF_FFFF, 32'h03FF_03FF
  };
  localparam logic [31:0] TS0_RESET[9] = '{
    32'h100B_0505, 32'h000A_0202, 32'h0503_0201, 32'h0202_0301, 32'h0000_060C,
    32'h0000_0514, 32'h0057_002C, 32'h0003_0303, 32'h0005_005A
  };
  localparam logic [31:0] TS1_RESET[9] = '{
    32'h120C_0606, 32'h000C_0302, 32'h0603_0202, 32'h0202_0301, 32'h0001_070E,
    32'h0000_0514, 32'h0057_002C, 32'h0003_0303, 32'h0005_005A
  };

  // Error log entry
  typedef struct {
    int          kind;
    logic [7:0]  words;
    logic [2:0]  layer;
    logic [3:0]  bank;
    logic [5:0]  col;
    logic [15:0] row;
  } log_entry_t;

  class regs_model;
    reg_info_t          table_q[$];
    logic [31:0]        value[int];
    logic [31:0]        active[int];
    bit                 changed[reg_group_e];
    bit                 init_started;
    bit                 pending;
    bit                 pend_map;
    bit                 pend_switch;
    bit                 pend_new_set;
    bit                 switch_busy;
    bit                 spare_busy;
    logic [7:0]         int_status;
    longint unsigned    counter[int];
    int                 rd_max;
    int                 wr_max;
    log_entry_t         log_q[$];
    bit                 log_overflow;

    // Inputs driven by the testbench
    logic [3:0]         init_state;
    bit                 init_all_done;
    logic [1:0]         pwr_state;
    logic [7:0][4:0]    pwr_debt;
    int                 rd_count;
    int                 wr_count;
    lmc_spare_ent_t     spare_table[32];

    function new();
      build_table();
      reset();
      foreach (spare_table[i]) spare_table[i] = '0;
      init_state    = '0;
      init_all_done = 0;
      pwr_state     = '0;
      pwr_debt      = '0;
      rd_count      = 0;
      wr_count      = 0;
    endfunction

    function void add(int offset, string name, reg_class_e cls, reg_group_e group, logic [31:0] mask,
                      logic [31:0] reset_value);
      reg_info_t info;
      info = '{offset, name, cls, group, mask, reset_value};
      table_q.push_back(info);
    endfunction

    // Register map of the specification
    function void build_table();
      string names[9];
      names = '{"ROW", "ACT", "COL", "TURN", "LAT", "REFI", "RFC", "PWR", "SREF"};
      add(PARAMS, "PARAMS", CLS_STATUS, GRP_NONE, '0, 32'h0020_1008);
      add(QUEUES, "QUEUES", CLS_STATUS, GRP_NONE, '0, 32'h0000_4040);
      add(STATUS, "STATUS", CLS_STATUS, GRP_NONE, '0, '0);
      add(CTRL, "CTRL", CLS_LIVE, GRP_NONE, 32'h1, '0);
      add(INIT, "INIT", CLS_COMMAND, GRP_NONE, '0, '0);
      add(COMMIT, "COMMIT", CLS_COMMAND, GRP_NONE, '0, '0);
      add(CLEAR, "CLEAR", CLS_COMMAND, GRP_NONE, '0, '0);
      add(BOOT, "BOOT", CLS_STATIC, GRP_NONE, 32'h13, 32'h3);
      add(REF_DEBT0, "REF_DEBT0", CLS_STATUS, GRP_NONE, '0, '0);
      add(REF_DEBT1, "REF_DEBT1", CLS_STATUS, GRP_NONE, '0, '0);
      add('h040, "MAP_CAPACITY", CLS_SHADOW, GRP_MAP, 32'h3F, 32'd29);
      add('h044, "MAP_LAYER", CLS_SHADOW, GRP_MAP, 32'h003F_3F3F, 32'h0002_0100);
      add('h048, "MAP_BANK", CLS_SHADOW, GRP_MAP, 32'h3F3F_3F3F, 32'h0605_0403);
      add('h04C, "MAP_COL0", CLS_SHADOW, GRP_MAP, 32'h3F3F_3F3F, 32'h0A09_0807);
      add('h050, "MAP_COL1", CLS_SHADOW, GRP_MAP, 32'h0000_3F3F, 32'h0000_0C0B);
      add('h054, "MAP_ROW0", CLS_SHADOW, GRP_MAP, 32'h3F3F_3F3F, 32'h100F_0E0D);
      add('h058, "MAP_ROW1", CLS_SHADOW, GRP_MAP, 32'h3F3F_3F3F, 32'h1413_1211);
      add('h05C, "MAP_ROW2", CLS_SHADOW, GRP_MAP, 32'h3F3F_3F3F, 32'h1817_1615);
      add('h060, "MAP_ROW3", CLS_SHADOW, GRP_MAP, 32'h3F3F_3F3F, 32'h1C1B_1A19);
      add(SCHED, "SCHED", CLS_SHADOW, GRP_POLICY, 32'hFF7F_7F01, 32'h8410_3000);
      add(AGE_CAP, "AGE_CAP", CLS_SHADOW, GRP_POLICY, 32'h0FFF, 32'd328);
      add(PAGE, "PAGE", CLS_SHADOW, GRP_POLICY, 32'h00FF, 32'd16);
      add(HIT_LIMIT, "HIT_LIMIT", CLS_SHADOW, GRP_POLICY, 32'h003F, 32'd2);
      add(REFRESH, "REFRESH", CLS_SHADOW, GRP_POLICY, 32'h3, 32'h1);
      add(POWER, "POWER", CLS_SHADOW, GRP_POLICY, 32'h03FF_0003, 32'd32 << 16);
      add(SR_IDLE, "SR_IDLE", CLS_SHADOW, GRP_POLICY, 32'hFFFF, 32'd4096);
      add(SCRUB, "SCRUB", CLS_SHADOW, GRP_POLICY, 32'h1, '0);
      add(SCRUB_INTERVAL, "SCRUB_INTERVAL", CLS_SHADOW, GRP_POLICY, 32'hF_FFFF, 32'd16384);
      add(TIMING_SEL, "TIMING_SEL", CLS_SHADOW, GRP_SELECT, 32'h1, '0);
      for (int set = 0; set < 2; set++) begin
        for (int i = 0; i < 9; i++) begin
          add(ts_reg(set, i), $sformatf("TS%0d_%s", set, names[i]), CLS_SHADOW,
              set == 0 ? GRP_SET0 : GRP_SET1, TS_MASK[i], set == 0 ? TS0_RESET[i] : TS1_RESET[i]);
        end
      end
      for (int set = 0; set < 2; set++) begin
        for (int i = 0; i < 8; i++) begin
          add(mr_reg(set, i), $sformatf("MR%0d_%0d", set, i), CLS_SHADOW, set == 0 ? GRP_SET0 : GRP_SET1,
              32'h1_FFFF, '0);
        end
      end
      add(SPARE_INDEX, "SPARE_INDEX", CLS_LIVE, GRP_NONE, 32'h1F, '0);
      add(SPARE_TARGET, "SPARE_TARGET", CLS_LIVE, GRP_NONE, 32'h8000_00F7, '0);
      add(SPARE_ROWS, "SPARE_ROWS", CLS_LIVE, GRP_NONE, 32'hFFFF_FFFF, '0);
      add(SPARE_CMD, "SPARE_CMD", CLS_COMMAND, GRP_NONE, '0, '0);
      add(SPARE_READ_TARGET, "SPARE_READ_TARGET", CLS_STATUS, GRP_NONE, '0, '0);
      add(SPARE_READ_ROWS, "SPARE_READ_ROWS", CLS_STATUS, GRP_NONE, '0, '0);
      add(CYCLES, "CYCLES", CLS_STATUS, GRP_NONE, '0, '0);
      add(SLOTS, "SLOTS", CLS_STATUS, GRP_NONE, '0, '0);
      add(RD_OCC, "RD_OCC", CLS_STATUS, GRP_NONE, '0, '0);
      add(WR_OCC, "WR_OCC", CLS_STATUS, GRP_NONE, '0, '0);
      add(RD_OCC_SUM, "RD_OCC_SUM", CLS_STATUS, GRP_NONE, '0, '0);
      add(WR_OCC_SUM, "WR_OCC_SUM", CLS_STATUS, GRP_NONE, '0, '0);
      for (int l = 0; l < 8; l++) begin
        add(SLOT_DATA0 + 4 * l, $sformatf("SLOT_DATA_%0d", l), CLS_STATUS, GRP_NONE, '0, '0);
      end
      for (int k = 0; k < 7; k++) begin
        add(ERR_CE + 4 * k, $sformatf("ERR_%0d", k), CLS_STATUS, GRP_NONE, '0, '0);
      end
      add(INT_STATUS, "INT_STATUS", CLS_STATUS, GRP_NONE, '0, '0);
      add(INT_ENABLE, "INT_ENABLE", CLS_LIVE, GRP_NONE, 32'hFF, '0);
      add(INT_CLEAR, "INT_CLEAR", CLS_COMMAND, GRP_NONE, '0, '0);
      add(ERR_LOG_STATUS, "ERR_LOG_STATUS", CLS_STATUS, GRP_NONE, '0, '0);
      add(ERR_LOG_INFO, "ERR_LOG_INFO", CLS_STATUS, GRP_NONE, '0, '0);
      add(ERR_LOG_ADDR, "ERR_LOG_ADDR", CLS_STATUS, GRP_NONE, '0, '0);
      add(ERR_LOG_ROW, "ERR_LOG_ROW", CLS_STATUS, GRP_NONE, '0, '0);
    endfunction

    // Core reset
    function void reset();
      foreach (table_q[i]) begin
        if (table_q[i].cls inside {CLS_LIVE, CLS_STATIC, CLS_SHADOW}) begin
          value[table_q[i].offset]  = table_q[i].reset;
          active[table_q[i].offset] = table_q[i].reset;
        end
      end
      changed.delete();
      init_started = 0;
      pending      = 0;
      pend_map     = 0;
      pend_switch  = 0;
      pend_new_set = 0;
      switch_busy  = 0;
      spare_busy   = 0;
      int_status   = '0;
      counter.delete();
      rd_max       = 0;
      wr_max       = 0;
      log_q.delete();
      log_overflow = 0;
    endfunction

    function bit find(int offset, output reg_info_t info);
      foreach (table_q[i]) begin
        if (table_q[i].offset == offset) begin
          info = table_q[i];
          return 1;
        end
      end
      return 0;
    endfunction

    function int active_set();
      return int'(active[TIMING_SEL][0]);
    endfunction

    function bit set_locked(int set);
      return init_started && (set == active_set() || switch_busy);
    endfunction

    // Decide whether a write is refused
    function bit write_refused(int offset, logic [31:0] data);
      reg_info_t info;
      if (offset[1:0] != 0 || !find(offset, info)) return 1;
      if (info.cls == CLS_STATUS) return 1;
      if (offset == BOOT && (init_started || data[1:0] == 0 || (1 << data[1:0]) > LAYERS_MAX)) return 1;
      if ((offset == ts_reg(0, TS_LAT_INDEX) || offset == ts_reg(1, TS_LAT_INDEX)) &&
          (data[5:0] < LATENCY_READ_MIN || data[13:8] < LATENCY_WRITE_MIN)) return 1;
      if (info.group == GRP_SET0 && set_locked(0)) return 1;
      if (info.group == GRP_SET1 && set_locked(1)) return 1;
      if ((info.cls == CLS_SHADOW || offset == COMMIT) && pending) return 1;
      if (offset == COMMIT && data[0] && !init_started) return 1;
      if (offset == INIT && data[0] && init_started) return 1;
      if (offset == SPARE_CMD && (spare_busy || data[1:0] == 2'b11 || (data[1] && !init_all_done))) return 1;
      return 0;
    endfunction

    function bit read_refused(int offset);
      reg_info_t info;
      return offset[1:0] != 0 || !find(offset, info);
    endfunction

    // Effect of an accepted write
    function void write(int offset, logic [31:0] data);
      reg_info_t info;
      void'(find(offset, info));
      if (info.cls inside {CLS_LIVE, CLS_STATIC, CLS_SHADOW}) begin
        value[offset] = data & info.mask;
        if (info.cls != CLS_SHADOW) active[offset] = value[offset];
        if (info.group != GRP_NONE) changed[info.group] = 1;
      end
      if (offset == INT_CLEAR) int_status &= ~data[7:0];
      if (offset == INIT && data[0]) begin
        init_started = 1;
        foreach (table_q[i]) begin
          if (table_q[i].cls == CLS_SHADOW) active[table_q[i].offset] = value[table_q[i].offset];
        end
        changed.delete();
      end
      if (offset == COMMIT && data[0]) begin
        pending      = 1;
        pend_map     = changed.exists(GRP_MAP);
        pend_switch  = changed.exists(GRP_SELECT) && value[TIMING_SEL][0] != active[TIMING_SEL][0];
        pend_new_set = value[TIMING_SEL][0];
        switch_busy  = pend_switch;
        if (changed.exists(GRP_SET0)) copy_group(GRP_SET0);
        if (changed.exists(GRP_SET1)) copy_group(GRP_SET1);
        changed.delete(GRP_SET0);
        changed.delete(GRP_SET1);
      end
      if (offset == CLEAR && data[0]) clear_counters();
      if (offset == CLEAR && data[1] && log_q.size() != 0) void'(log_q.pop_front());
      if (offset == CLEAR && data[2]) begin
        log_q.delete();
        log_overflow = 0;
      end
      if (offset == SPARE_CMD && data[1]) spare_busy = 1;
    endfunction

    function void copy_group(reg_group_e group);
      foreach (table_q[i]) begin
        if (table_q[i].group == group) active[table_q[i].offset] = value[table_q[i].offset];
      end
    endfunction

    // The sequencer applies the pending commit
    function void apply();
      if (changed.exists(GRP_MAP)) copy_group(GRP_MAP);
      if (changed.exists(GRP_POLICY)) copy_group(GRP_POLICY);
      if (changed.exists(GRP_SELECT)) copy_group(GRP_SELECT);
      changed.delete();
      pending = 0;
      if (!pend_switch) int_status[1] = 1;
    endfunction

    // The sequencer is idle again after a switch
    function void switch_end();
      switch_busy   = 0;
      int_status[1] = 1;
    endfunction

    // Error events of one cycle, in source order
    function void error_events(logic [2:0] valid, int kind[3], log_entry_t entry[3]);
      for (int src = 0; src < 3; src++) begin
        if (valid[src]) begin
          count(ERR_CE + 4 * (kind[src] - 1), 1);
          if (log_q.size() < LOG_DEPTH) begin
            log_q.push_back(entry[src]);
          end else begin
            log_overflow  = 1;
            int_status[6] = 1;
          end
          if (kind[src] inside {1, 5}) int_status[3] = 1;
          if (kind[src] inside {2, 4, 6}) int_status[4] = 1;
          if (kind[src] == 3) int_status[5] = 1;
        end
      end
    endfunction

    function void count(int offset, longint unsigned step);
      longint unsigned next;
      next = (counter.exists(offset) ? counter[offset] : 0) + step;
      counter[offset] = next > 64'hFFFF_FFFF ? 64'hFFFF_FFFF : next;
    endfunction

    function void clear_counters();
      counter.delete();
      rd_max = rd_count;
      wr_max = wr_count;
    endfunction

    // Expected read value; counters and CYCLES are checked by the caller
    function logic [31:0] read(int offset);
      reg_info_t info;
      logic [31:0] word;
      int active_ts;
      void'(find(offset, info));
      if (info.cls inside {CLS_LIVE, CLS_STATIC, CLS_SHADOW}) return value[offset];
      if (info.cls == CLS_COMMAND) return '0;
      active_ts = active_set();
      word = '0;
      case (offset)
        PARAMS, QUEUES: word = info.reset;
        STATUS: begin
          word[0] = init_state inside {4'd1, 4'd2, 4'd3, 4'd4};
          word[1] = init_state inside {4'd5, 4'd6, 4'd7};
          word[2] = pending;
          word[3] = switch_busy;
          word[4] = active_ts[0];
          word[5] = active[ts_reg(active_ts, 4)][16];
          word[6] = pwr_state == 2'd1;
          word[7] = pwr_state == 2'd2;
          word[8] = init_state inside {4'd3, 4'd7};
          word[9] = spare_busy;
        end
        REF_DEBT0: for (int i = 0; i < 4; i++) word[8*i+:5] = pwr_debt[i];
        REF_DEBT1: for (int i = 0; i < 4; i++) word[8*i+:5] = pwr_debt[4+i];
        SPARE_READ_TARGET: begin
          lmc_spare_ent_t entry;
          entry = spare_table[value[SPARE_INDEX][4:0]];
          word  = {entry.valid, 23'd0, entry.bank, 1'b0, entry.layer};
        end
        SPARE_READ_ROWS: begin
          lmc_spare_ent_t entry;
          entry = spare_table[value[SPARE_INDEX][4:0]];
          word  = {entry.spare_row, entry.row};
        end
        RD_OCC: word = {9'd0, 7'(rd_max), 9'd0, 7'(rd_count)};
        WR_OCC: word = {9'd0, 7'(wr_max), 9'd0, 7'(wr_count)};
        INT_STATUS: word[7:0] = int_status;
        ERR_LOG_STATUS: word = {23'd0, log_overflow, 4'd0, 4'(log_q.size())};
        ERR_LOG_INFO: if (log_q.size() != 0) word = {16'd0, log_q[0].words, 5'd0, 3'(log_q[0].kind)};
        ERR_LOG_ADDR: if (log_q.size() != 0) word = {18'd0, log_q[0].col, log_q[0].bank, 1'b0, log_q[0].layer};
        ERR_LOG_ROW: if (log_q.size() != 0) word = {16'd0, log_q[0].row};
        default: word = counter.exists(offset) ? 32'(counter[offset]) : '0;
      endcase
      return word;
    endfunction

    // Active record expected at the ports
    function lmc_cfg_t cfg();
      lmc_cfg_t c;
      logic [31:0] w;
      c = '0;
      w = active[BOOT];
      c.boot.layers_log2 = w[1:0];
      c.boot.merged = w[4];
      c.map.capacity_log2 = active['h040][5:0];
      for (int i = 0; i < 3; i++) c.map.layer_sel[i] = active['h044][8*i+:6];
      for (int i = 0; i < 2; i++) c.map.bank_group_sel[i] = active['h048][8*i+:6];
      for (int i = 0; i < 2; i++) c.map.bank_sel[i] = active['h048][16+8*i+:6];
      for (int i = 0; i < 6; i++) c.map.col_sel[i] = active['h04C + 4 * (i / 4)][8*(i%4)+:6];
      for (int i = 0; i < 16; i++) c.map.row_sel[i] = active['h054 + 4 * (i / 4)][8*(i%4)+:6];
      w = active[SCHED];
      c.sched.in_order      = w[0];
      c.sched.wr_high_mark  = w[14:8];
      c.sched.wr_low_mark   = w[22:16];
      c.sched.switch_after  = w[27:24];
      c.sched.qos_threshold = w[31:28];
      c.sched.age_cap       = active[AGE_CAP][11:0];
      c.sched.page_idle     = active[PAGE][7:0];
      c.sched.hit_limit     = active[HIT_LIMIT][5:0];
      c.power.refresh_enable = active[REFRESH][0];
      c.power.all_bank       = active[REFRESH][1];
      c.power.pd_enable      = active[POWER][0];
      c.power.sr_enable      = active[POWER][1];
      c.power.pd_idle        = active[POWER][25:16];
      c.power.sr_idle        = active[SR_IDLE][15:0];
      c.power.sr_request     = active[CTRL][0];
      c.scrub.enable         = active[SCRUB][0];
      c.scrub.interval       = active[SCRUB_INTERVAL][19:0];
      c.timing_sel           = active[TIMING_SEL][0];
      for (int set = 0; set < 2; set++) begin
        w = active[ts_reg(set, 0)];
        c.timing[set].t_rcd = w[7:0];
        c.timing[set].t_rp  = w[15:8];
        c.timing[set].t_ras = w[23:16];
        c.timing[set].t_rc  = w[31:24];
        w = active[ts_reg(set, 1)];
        c.timing[set].t_rrd_s = w[7:0];
        c.timing[set].t_rrd_l = w[15:8];
        c.timing[set].t_faw   = w[23:16];
        w = active[ts_reg(set, 2)];
        c.timing[set].t_ccd_s = w[7:0];
        c.timing[set].t_ccd_l = w[15:8];
        c.timing[set].t_rtp   = w[23:16];
        c.timing[set].t_wr    = w[31:24];
        w = active[ts_reg(set, 3)];
        c.timing[set].t_wtr_s = w[7:0];
        c.timing[set].t_wtr_l = w[15:8];
        c.timing[set].gap_rw  = w[19:16];
        c.timing[set].gap_wr  = w[27:24];
        w = active[ts_reg(set, 4)];
        c.timing[set].rl        = w[5:0];
        c.timing[set].wl        = w[13:8];
        c.timing[set].half_rate = w[16];
        c.timing[set].t_refi    = active[ts_reg(set, 5)][15:0];
        w = active[ts_reg(set, 6)];
        c.timing[set].t_rfcpb = w[9:0];
        c.timing[set].t_rfcab = w[25:16];
        w = active[ts_reg(set, 7)];
        c.timing[set].t_xp  = w[7:0];
        c.timing[set].t_cke = w[15:8];
        c.timing[set].t_mrd = w[23:16];
        w = active[ts_reg(set, 8)];
        c.timing[set].t_xs    = w[9:0];
        c.timing[set].t_ckesr = w[25:16];
        for (int i = 0; i < 8; i++) begin
          w = active[mr_reg(set, i)];
          c.mrw[set][i].data   = w[7:0];
          c.mrw[set][i].addr   = w[15:8];
          c.mrw[set][i].enable = w[16];
        end
      end
      return c;
    endfunction
  endclass

endpackage
