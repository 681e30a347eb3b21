// Loimaa-MC DRAM state and field rule tests

package lmc_dram_rule_tests_pkg;
  import lmc_pkg::*;
  import lmc_tb_pkg::*;
  import lmc_test_base_pkg::*;
  import lmc_config_tests_pkg::*;
  import lmc_maintenance_tests_pkg::*;
  import lmc_reconfig_tests_pkg::*;

  // Lowest latencies that the timing-set registers accept
  localparam int unsigned RL_MIN = 2;
  localparam int unsigned WL_MIN = 4;

  // A PREA that comes no later than this many cycles after the precharge of a bank closed by
  // auto-precharge counts as meeting that bank's recovery
  localparam int unsigned PREA_NEAR = 32;

  // Column commands older than this cannot hold a bank past a later PREA
  localparam int unsigned RECOVERY_HORIZON = 256;

  // Quiesce rounds per test, share of writes in the traffic, and cycles of traffic before each round
  localparam int unsigned QUIESCE_ROUNDS = 24;
  localparam int unsigned WRITE_PERCENT  = 80;
  localparam int unsigned ROUND_GAP      = 400;

  // Most requests go to a few banks of every layer, over a few rows each, so that rows meet queued misses
  // and column commands carry auto-precharge
  localparam int unsigned FOCUS_PERCENT = 75;
  localparam int unsigned FOCUS_BANKS   = 4;
  localparam int unsigned FOCUS_ROWS    = 16;

  // Cycles waited for each step of a quiesce
  localparam int unsigned QUIESCE_LIMIT = 5000;

  // Cycles of traffic after the commit to all-bank refresh, and the REFAB each layer must get in them at
  // one per tREFI
  localparam int unsigned REFAB_CYCLES   = 6000;
  localparam int unsigned REFAB_AT_LEAST = 3;

  localparam logic [11:0] REG_TS_LAT_OFFSET = 12'h010;

  typedef enum int unsigned {
    QUIESCE_RETRAIN,
    QUIESCE_SWITCH,
    QUIESCE_SELF_REFRESH,
    QUIESCE_RESET
  } lmc_quiesce_e;

  function automatic string quiesce_name(input lmc_quiesce_e kind);
    case (kind)
      QUIESCE_RETRAIN:      return "training";
      QUIESCE_SWITCH:       return "timing-set switch";
      QUIESCE_SELF_REFRESH: return "software self-refresh";
      default:              return "core reset in a switch";
    endcase
  endfunction

  function automatic logic [31:0] latency_word(input bit half_rate, input int unsigned wl, input int unsigned rl);
    return {15'd0, half_rate, 2'd0, 6'(wl), 2'd0, 6'(rl)};
  endfunction

  // Quiesces of the channel under write-heavy traffic, each precharging every layer with PREA
  class test_prea_quiesce extends lmc_reconfig_test;
    string        name;
    lmc_quiesce_e kinds [$];
    bit           long_recovery;
    int unsigned  prea_seen;
    int unsigned  prea_near;
    int unsigned  prea_early;

    function new(input string test_name, input lmc_quiesce_e test_kinds [$], input bit test_long_recovery = 1'b0);
      name          = test_name;
      kinds         = test_kinds;
      long_recovery = test_long_recovery;
    endfunction

    // Single-line requests to the focus banks, other bursts from the common generator
    virtual function lmc_axi_txn make_burst(input bit write);
      lmc_axi_txn txn;
      if (!chance(FOCUS_PERCENT)) return env.traffic.make(write);
      txn       = new();
      txn.write = write;
      txn.id    = $urandom % env.traffic.id_count;
      txn.addr  = env.map.encode($urandom % env.cfg.layers(), $urandom % FOCUS_BANKS, $urandom % FOCUS_ROWS,
                                 $urandom % 64) << 6;
      txn.len   = 0;
      txn.size  = 6;
      txn.burst = 1;
      txn.qos   = $urandom % 16;
      if (write) env.traffic.fill(txn);
      return txn;
    endfunction

    // Cycles from the first beat of a burst to its last
    function int unsigned burst_span();
      if (env.cfg.merged) return 4 / env.cfg.beats_per_cycle() - 1;
      return 3 * env.cfg.layers() / env.cfg.beats_per_cycle();
    endfunction

    // Give set 1 a write recovery of 10 cycles or more and other core timings drawn around it
    function void draw_long_recovery();
      lmc_timing_t timing;
      timing         = env.cfg.timing[1];
      timing.t_wr    = 8'(10 + $urandom % 11);
      timing.t_ras   = 8'(12 + $urandom % 7);
      timing.t_rcd   = 8'(6 + $urandom % 3);
      timing.t_rp    = 8'(6 + $urandom % 3);
      timing.t_rc    = 8'(timing.t_ras + timing.t_rp + $urandom % 3);
      timing.t_rtp   = 8'(3 + $urandom % 3);
      timing.t_wtr_s = 8'(1 + $urandom % 2);
      timing.t_wtr_l = 8'(3 + $urandom % 3);
      timing.wl      = 6'(7 + $urandom % 3);
      timing.rl      = 6'(timing.wl + 7 + $urandom % 3);
      env.cfg.timing[1] = timing;
      note($sformatf("%s: set 1 drawn with tWR %0d, tRAS %0d, tRCD %0d, tRP %0d, tRC %0d, tRTP %0d, WL %0d, RL %0d", name,
                     timing.t_wr, timing.t_ras, timing.t_rcd, timing.t_rp, timing.t_rc, timing.t_rtp, timing.wl,
                     timing.rl));
    endfunction

    // First row command of a kind in or after a cycle, or -1
    function longint row_op_from(input lmc_row_op_e op, input longint first);
      longint found;
      found = -1;
      for (int index = env.monitor.row_log.size() - 1; index >= 0; index--) begin
        if (env.monitor.row_log[index].cycle < first) break;
        if (env.monitor.row_log[index].op == op) found = env.monitor.row_log[index].cycle;
      end
      return found;
    endfunction

    task wait_row_op(input lmc_row_op_e op, input longint first, input int unsigned limit, output longint at);
      int unsigned waited;
      waited = 0;
      at     = row_op_from(op, first);
      while (at < 0 && waited < limit) begin
        env.board.core_cycles(1);
        waited++;
        at = row_op_from(op, first);
      end
    endtask

    // Last ACT to a bank before a cycle, or -1
    function longint last_act(input int unsigned layer, input int unsigned bank, input longint earlier_than);
      for (int index = env.monitor.row_log.size() - 1; index >= 0; index--) begin
        lmc_row_record_t entry;
        entry = env.monitor.row_log[index];
        if (entry.cycle >= earlier_than) continue;
        if (entry.op == LMC_ROW_ACT && entry.bank == bank && (entry.all_layers || entry.layer == layer)) begin
          return entry.cycle;
        end
      end
      return -1;
    endfunction

    // Compare every PREA in a window with the precharge times of the banks that auto-precharge closed
    function void judge_preas(input longint first, input longint last, input lmc_timing_t timing,
                              input int unsigned span);
      foreach (env.monitor.row_log[index]) begin
        lmc_row_record_t prea;
        prea = env.monitor.row_log[index];
        if (prea.op != LMC_ROW_PREA || prea.cycle < first || prea.cycle > last) continue;
        for (int unsigned layer = 0; layer < env.cfg.layers(); layer++) begin
          longint      latest;
          int unsigned latest_bank;
          longint      latest_col;
          if (!(prea.all_layers || env.cfg.merged || prea.layer == layer)) continue;
          if (env.cfg.merged && layer != 0) continue;
          latest = -1;
          foreach (env.monitor.col_log[col_index]) begin
            lmc_col_record_t command;
            longint          act;
            longint          tp;
            command = env.monitor.col_log[col_index];
            if (!command.auto_pre || command.layer != layer || command.cycle >= prea.cycle ||
                command.cycle + RECOVERY_HORIZON < prea.cycle) continue;
            act = last_act(layer, command.bank, command.cycle);
            tp  = command.write ? command.cycle + timing.wl + span + timing.t_wr : command.cycle + timing.t_rtp;
            if (act >= 0 && act + timing.t_ras > tp) tp = act + timing.t_ras;
            if (tp > latest) begin
              latest      = tp;
              latest_bank = command.bank;
              latest_col  = command.cycle;
            end
          end
          prea_seen++;
          if (latest >= 0 && latest + PREA_NEAR >= prea.cycle) prea_near++;
          if (latest > prea.cycle) begin
            prea_early++;
            note($sformatf("%s: PREA to layer %0d in cycle %0d, %0d cycles before tp %0d of bank %0d (%s with auto-precharge in cycle %0d)",
                           name, layer, prea.cycle, latest - prea.cycle, latest, latest_bank,
                           choose(timing.wl + span + timing.t_wr + latest_col == latest, "WR", "column command"),
                           latest_col));
          end
        end
      end
    endfunction

    // Training requested by the PHY model
    task retrain_round(output longint first, output longint quiet);
      longint ack;
      int unsigned waited;
      first = core_cycle;
      env.stack.request_retrain();
      waited = 0;
      while (!env.stack.retrain_acknowledged() && waited < QUIESCE_LIMIT) begin
        env.board.core_negedge();
        waited++;
      end
      quiet = core_cycle;
      if (!env.stack.retrain_acknowledged()) begin
        report_error($sformatf("training not granted in %0d cycles", QUIESCE_LIMIT));
        return;
      end
      waited = 0;
      while (env.stack.retrain_acknowledged() && waited < QUIESCE_LIMIT) begin
        env.board.core_negedge();
        waited++;
      end
      env.apb.write(REG_INT_CLEAR, INT_RETRAIN_DONE);
      note($sformatf("%s: training granted in cycle %0d, %0d cycles after the request", name, quiet, quiet - first));
    endtask

    // Software self-refresh entry, held a while
    task self_refresh_round(output longint first, output longint quiet);
      longint srx;
      first = core_cycle;
      env.apb.write(REG_CTRL, CTRL_SR_REQ);
      wait_row_op(LMC_ROW_SRE, first, QUIESCE_LIMIT, quiet);
      if (quiet < 0) begin
        report_error($sformatf("no SRE within %0d cycles of setting CTRL.SR_REQ", QUIESCE_LIMIT));
        quiet = core_cycle;
      end
      env.apb.expect_read(REG_STATUS, STATUS_SELF_REFRESH, STATUS_SELF_REFRESH);
      env.board.core_cycles(100 + $urandom % 200);
      env.apb.write(REG_CTRL, 32'h0);
      wait_row_op(LMC_ROW_SRX, quiet, 500, srx);
      if (srx < 0) begin
        report_error("no SRX within 500 cycles of clearing CTRL.SR_REQ");
      end
      note($sformatf("%s: SRE in cycle %0d, %0d cycles after CTRL.SR_REQ, SRX in cycle %0d", name, quiet, quiet - first,
                     srx));
    endtask

    // Timing-set switch to the other set
    task switch_round(output longint first, output longint quiet);
      lmc_switch_record_t record;
      first = core_cycle;
      switch_set(env.cfg.active_set() ? 0 : 1, record);
      quiet = (record.sre >= 0) ? record.sre : core_cycle;
    endtask

    // Core reset during the quiesce of a switch, then a fresh boot at the same set
    task reset_round(output longint first, output longint quiet, input lmc_timing_t timing, input int unsigned span);
      longint      prea;
      int unsigned length;
      first = core_cycle;
      write_shadow(REG_TIMING_SEL, 32'(env.cfg.active_set() ? 0 : 1));
      env.stack.expect_switch(env.cfg.active_set() ? 0 : 1);
      env.apb.write(REG_COMMIT, 32'h1);
      wait_row_op(LMC_ROW_PREA, first, QUIESCE_LIMIT, prea);
      if (prea < 0) begin
        report_error($sformatf("no PREA within %0d cycles of COMMIT.GO", QUIESCE_LIMIT));
      end
      env.board.core_cycles($urandom % 12);
      traffic_stop = 1'b1;
      wait (traffic_done);
      quiet = core_cycle;

      // The PHY log is cleared with the reset, so judge the quiesce now
      judge_preas(first, quiet, timing, span);
      length = 1 + $urandom % 20;
      note($sformatf("%s: core reset of %0d cycles in cycle %0d, first PREA of the switch in cycle %0d, %0d reads and %0d writes open",
                     name, length, quiet, prea, env.axi.reads_open, env.axi.writes_open));
      env.board.core_negedge();
      env.board.init_started(1'b0);
      env.board.core_reset(1'b0);
      env.axi.abandon();
      env.board.core_cycles(length);
      env.board.core_negedge();
      env.board.core_reset(1'b1);
      env.monitor.reset();
      env.build_model();
      env.board.core_cycles(4);
      env.board.pclk_cycles(8);
      env.configure_stack();
      env.program_registers();
      env.boot_start();
      start_traffic(64, WRITE_PERCENT);
    endtask

    virtual task run();
      configure(4, 1'b0, 1'b1);
      env.cfg.int_enable = INT_COMMIT_DONE;
      if (long_recovery) draw_long_recovery();
      env.boot();
      env.traffic.id_count     = 32;
      env.traffic.window_lines = 1 << 14;
      env.traffic.hot_percent  = 0;
      note($sformatf("%s: %s, set %0d, WL %0d, tWR %0d, tRAS %0d, D %0d, %0d %% writes", name, env.cfg.describe(),
                     env.cfg.active_set(), env.cfg.active_timing().wl, env.cfg.active_timing().t_wr,
                     env.cfg.active_timing().t_ras, burst_span(), WRITE_PERCENT));
      start_traffic(64, WRITE_PERCENT);
      for (int unsigned round = 0; round < QUIESCE_ROUNDS; round++) begin
        lmc_quiesce_e kind;
        lmc_timing_t  timing;
        int unsigned  span;
        int unsigned  violations;
        longint       first;
        longint       quiet;
        kind       = kinds[round % kinds.size()];
        env.board.core_cycles(ROUND_GAP + $urandom % ROUND_GAP);
        timing     = env.cfg.active_timing();
        span       = burst_span();
        violations = env.stack.violations();
        note($sformatf("%s: round %0d, %s at set %0d with %0d reads and %0d writes open", name, round,
                       quiesce_name(kind), env.cfg.active_set(), env.axi.reads_open, env.axi.writes_open));
        case (kind)
          QUIESCE_RETRAIN: begin
            retrain_round(first, quiet);
            judge_preas(first, quiet, timing, span);
          end
          QUIESCE_SWITCH: begin
            switch_round(first, quiet);
            judge_preas(first, quiet, timing, span);
          end
          QUIESCE_SELF_REFRESH: begin
            self_refresh_round(first, quiet);
            judge_preas(first, quiet, timing, span);
          end
          default: begin
            reset_round(first, quiet, timing, span);
          end
        endcase
        note($sformatf("%s: round %0d done, %0d PREA to a layer so far, %0d within %0d cycles of an auto-precharge, %0d before it, %0d new stack model violations",
                       name, round, prea_seen, prea_near, PREA_NEAR, prea_early, env.stack.violations() - violations));
      end
      env.board.core_cycles(ROUND_GAP);
      stop_traffic();

      // The quiesces must have met a bank in its recovery at least once
      report_figure($sformatf("%s_prea_near_recovery", name), real'(prea_near),
                    $sformatf("of %0d PREA to a layer, %0d before tp", prea_seen, prea_early));
      if (prea_near == 0) begin
        report_error($sformatf("stimulus not produced: none of %0d PREA came within %0d cycles of an auto-precharge",
                               prea_seen, PREA_NEAR));
      end
      env.finish();
    endtask
  endclass

  // REFAB after a commit from per-bank to all-bank refresh, with the bank pointers away from 0
  class test_refab_bank extends lmc_config_test;
    string name;
    bit    merged;
    bit    refresh_change;

    function new(input string test_name, input bit test_merged);
      name   = test_name;
      merged = test_merged;
    endfunction

    virtual function void commit_seen();
      if (refresh_change) begin
        env.stack.change_refresh(1'b1, 1'b1);
        refresh_change = 1'b0;
      end
    endfunction

    virtual task run();
      longint      commit_cycle;
      longint      refab_before;
      int unsigned refab_count;
      int unsigned refab_banked;
      int unsigned moved;
      int unsigned scopes;
      string       pointers;
      configure(4, merged);
      env.cfg.int_enable = INT_COMMIT_DONE;
      env.boot();
      env.traffic.window_lines = 1 << 14;
      start_traffic(64, 50);
      env.board.core_cycles(2000 + $urandom % 1001);

      // The pointers must have left bank 0
      scopes   = merged ? 1 : env.cfg.layers();
      moved    = 0;
      pointers = "";
      for (int unsigned layer = 0; layer < scopes; layer++) begin
        moved   += (env.monitor.refpb[layer] % 16) != 0;
        pointers = {pointers, $sformatf(" %0d", env.monitor.refpb[layer] % 16)};
      end
      note($sformatf("%s: refresh pointers before the commit%s", name, pointers));
      if (moved == 0) begin
        report_error($sformatf("stimulus not produced: every refresh pointer is at bank 0 (%s)", pointers));
      end

      // Commit all-bank mode under traffic
      write_shadow(REG_REFRESH, 32'h3);
      refresh_change = 1'b1;
      refab_before   = env.stack.command_count(LMC_ROW_REFAB);
      commit(commit_cycle);
      env.board.core_cycles(REFAB_CYCLES);
      stop_traffic();

      // Count the REFAB after the commit, and those that carried a bank
      refab_count  = int'(env.stack.command_count(LMC_ROW_REFAB) - refab_before);
      refab_banked = 0;
      foreach (env.monitor.row_log[index]) begin
        if (env.monitor.row_log[index].op == LMC_ROW_REFAB && env.monitor.row_log[index].cycle >= commit_cycle &&
            env.monitor.row_log[index].bank != 0) begin
          refab_banked++;
        end
      end
      report_figure($sformatf("%s_refab", name), real'(refab_count),
                    $sformatf("%0d of them with a non-zero phy_row_bank", refab_banked));
      if (refab_count < REFAB_AT_LEAST * scopes) begin
        report_error($sformatf("stimulus not produced: %0d REFAB in %0d cycles after the commit, expected at least %0d",
                               refab_count, REFAB_CYCLES, REFAB_AT_LEAST * scopes));
      end
      env.finish();
    endtask
  endclass

  // Latency values below the supported range are refused before INIT.START
  class test_latency_refused extends lmc_test;
    // Reset both domains and program the registers, leaving INIT.START to the caller
    task reset_and_program();
      env.board.init_started(1'b0);
      env.board.core_reset(1'b0);
      env.board.apb_reset(1'b0);
      env.axi.abandon();
      env.axi.reset_bus();
      env.apb.idle();
      env.board.core_cycles(8);
      env.monitor.reset();
      env.build_model();
      env.board.core_reset(1'b1);
      env.board.apb_reset(1'b1);
      env.board.core_cycles(4);
      env.board.pclk_cycles(3);
      note($sformatf("latency: boot of %s", env.cfg.describe()));
      env.configure_stack();
      env.program_registers();
    endtask

    // Write one latency word that must be refused, and check that the register kept its value
    task refuse(input logic [11:0] offset, input logic [31:0] value, input logic [31:0] kept, input string what);
      logic [31:0] seen;
      env.apb.write(offset, value, 1'b1);
      env.apb.read(offset, seen);
      if (seen != kept) begin
        report_error($sformatf("TS_LAT at 0x%03h reads 0x%08h after the refused %s, expected its previous 0x%08h", offset,
                               seen, what, kept));
      end
    endtask

    virtual task run();
      for (int unsigned boot_set = 0; boot_set < 2; boot_set++) begin
        configure(4, 1'b0, boot_set == 1);
        reset_and_program();
        for (int unsigned set = 0; set < 2; set++) begin
          logic [11:0] offset;
          logic [31:0] kept;
          lmc_timing_t timing;
          timing = env.cfg.timing[set];
          offset = REG_TS_BASE + 12'(set * 'h40) + REG_TS_LAT_OFFSET;
          kept   = latency_word(timing.half_rate, timing.wl, timing.rl);
          env.apb.expect_read(offset, kept);
          for (int unsigned wl = 1; wl < WL_MIN; wl++) begin
            refuse(offset, latency_word(timing.half_rate, wl, wl + 8), kept, $sformatf("WL %0d with RL %0d", wl, wl + 8));
          end
          for (int unsigned rl = 0; rl < RL_MIN; rl++) begin
            refuse(offset, latency_word(timing.half_rate, timing.wl, rl), kept,
                   $sformatf("RL %0d with WL %0d", rl, timing.wl));
          end

          // The lowest values are taken, and the old ones again after them
          env.apb.write(offset, latency_word(timing.half_rate, WL_MIN, RL_MIN));
          env.apb.expect_read(offset, latency_word(timing.half_rate, WL_MIN, RL_MIN));
          env.apb.write(offset, kept);
          env.apb.expect_read(offset, kept);
          note($sformatf("latency: set %0d refused WL 1 to %0d and RL 0 to %0d, took WL %0d with RL %0d", set, WL_MIN - 1,
                         RL_MIN - 1, WL_MIN, RL_MIN));
        end

        // Traffic runs at the values kept, which the stack model checks
        env.boot_start();
        random_traffic(600, 64);
        env.finish();
      end
    endtask
  endclass

  // Random traffic at one pair of latencies in the supported range, in both timing sets
  class test_latency_served extends lmc_test;
    int unsigned wl;
    int unsigned rl;

    function new(input int unsigned test_wl, input int unsigned test_rl);
      wl = test_wl;
      rl = test_rl;
    endfunction

    virtual task run();
      for (int unsigned set = 0; set < 2; set++) begin
        longint reads_before;
        longint writes_before;
        configure(4, 1'b0, set == 1);
        env.cfg.timing[set].wl = 6'(wl);
        env.cfg.timing[set].rl = 6'(rl);
        env.boot();
        note($sformatf("latency: %s at set %0d with WL %0d and RL %0d", env.cfg.describe(), set, wl, rl));
        env.traffic.window_lines = 4096;
        env.traffic.hot_percent  = 20;
        reads_before  = env.monitor.reads;
        writes_before = env.monitor.writes;
        random_traffic(1500, 64);
        env.finish();
        if (env.model.reads_checked == 0 || env.model.writes_checked == 0 ||
            env.monitor.reads == reads_before || env.monitor.writes == writes_before) begin
          report_error($sformatf("stimulus not produced: %0d line reads and %0d write bursts checked, %0d RD and %0d WR",
                                 env.model.reads_checked, env.model.writes_checked, env.monitor.reads - reads_before,
                                 env.monitor.writes - writes_before));
        end
      end
    endtask
  endclass

  function automatic lmc_test lmc_dram_rule_test_factory(input string name);
    case (name)
      "dram_prea_retrain_indep4": begin
        test_prea_quiesce test = new(name, '{QUIESCE_RETRAIN});
        return test;
      end
      "dram_prea_switch_indep4": begin
        test_prea_quiesce test = new(name, '{QUIESCE_SWITCH});
        return test;
      end
      "dram_prea_self_refresh_indep4": begin
        test_prea_quiesce test = new(name, '{QUIESCE_SELF_REFRESH});
        return test;
      end
      "dram_prea_reset_indep4": begin
        test_prea_quiesce test = new(name, '{QUIESCE_RESET});
        return test;
      end
      "dram_prea_long_twr_indep4": begin
        test_prea_quiesce test = new(name, '{QUIESCE_RETRAIN, QUIESCE_SELF_REFRESH}, 1'b1);
        return test;
      end
      "dram_refab_bank_indep4": begin
        test_refab_bank test = new(name, 1'b0);
        return test;
      end
      "dram_refab_bank_merged4": begin
        test_refab_bank test = new(name, 1'b1);
        return test;
      end
      "dram_latency_refused": begin
        test_latency_refused test = new();
        return test;
      end
      "dram_latency_wl4_rl3": begin
        test_latency_served test = new(4, 3);
        return test;
      end
      "dram_latency_wl4_rl2": begin
        test_latency_served test = new(4, 2);
        return test;
      end
      "dram_latency_wl6_rl6": begin
        test_latency_served test = new(6, 6);
        return test;
      end
      "dram_latency_wl8_rl4": begin
        test_latency_served test = new(8, 4);
        return test;
      end
      default: return null;
    endcase
  endfunction

endpackage
