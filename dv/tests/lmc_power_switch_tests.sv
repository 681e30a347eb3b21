// Loimaa-MC timing switch from power-down and self-refresh

package lmc_power_switch_tests_pkg;
  import lmc_pkg::*;
  import lmc_tb_pkg::*;
  import lmc_test_base_pkg::*;
  import lmc_config_tests_pkg::*;
  import lmc_maintenance_tests_pkg::*;
  import lmc_reconfig_tests_pkg::*;

  // Longer than the page idle time, so that rows are closed before every PDE, and than three APB transfers
  localparam int unsigned PD_IDLE = 64;

  // A switch still busy this far past its bound is reported as hung. It is short because a stalled
  // refresh reaches the debt limit about 400 cycles after the bound, where the refresh checker stops the run.
  localparam int unsigned HANG_MARGIN = 200;

  // Attempts at one offset. The aim is off by a cycle or two after a rate change, so an
  // offset is often reached only on a later attempt, and each attempt moves the aim by
  // what the one before missed, within AIM_LIMIT cycles.
  localparam int unsigned ATTEMPTS = 12;
  localparam int          AIM_LIMIT = 4;

  // Lead measurements that a refresh may disturb before the shortest one is taken
  localparam int unsigned LEAD_TRIES = 4;

  // Cycles between PDE and COMMIT.GO when the host wakes the channel in the commit cycle
  localparam int unsigned WAKE_DEPTH = 20;

  // Core cycles and APB clock repeat their phase every five core cycles
  localparam int unsigned CLOCK_PHASES = 5;

  // Refresh-quiet trigger: reads that keep the channel awake while it pays its refresh debt, and the cycles
  // allowed to find a paid-up interval. The trigger read is sent QUIET_PHASE cycles before a refresh tick by
  // default, so that the one refresh the tick brings ends before the idle timer of PD_IDLE expires.
  localparam int unsigned KEEP_AWAKE  = 32;
  localparam int unsigned QUIET_PHASE = 15;
  localparam int unsigned QUIET_LIMIT = 5000;

  class lmc_power_switch_test extends lmc_reconfig_test;
    string       name;
    bit          merged;
    bit          wake;
    bit          shadow_only;
    bit          read_only;
    int          offset;
    int unsigned apb_latency [CLOCK_PHASES];
    bit          latency_known [CLOCK_PHASES];
    bit          hung;
    longint      trigger_line;
    string       reached_text;
    int          aim_shift;
    bit          aim_clean;
    longint      predicted_pde;
    bit          quiet_start;
    int          quiet_phase;
    int          quiet_debt;

    function new(input string test_name, input bit test_merged, input bit test_wake, input int test_offset);
      name   = test_name;
      merged = test_merged;
      wake   = test_wake;
      offset = test_offset;
    endfunction

    // Print every channel-wide row command as it reaches the PHY
    task trace_power();
      longint seen;
      seen = 0;
      forever begin
        int first;
        env.board.core_negedge();
        first = env.monitor.row_log.size();
        while (first > 0 && env.monitor.row_log[first - 1].cycle > seen) first--;
        for (int index = first; index < env.monitor.row_log.size(); index++) begin
          lmc_row_record_t entry;
          lmc_row_op_e     kind;
          entry = env.monitor.row_log[index];
          kind  = lmc_row_op_e'(entry.op);
          if (entry.op >= LMC_ROW_PDE || entry.op == LMC_ROW_REFAB || entry.op == LMC_ROW_PREA) begin
            note($sformatf("phy: %s in cycle %0d", kind.name(), entry.cycle));
          end
          seen = entry.cycle;
        end
      end
    endtask

    // Print every APB transfer phase and the interrupt line, for +trace_apb runs
    task trace_apb();
      bit last_irq;
      last_irq = 1'b0;
      forever begin
        @(posedge env.apb.vif.pclk);
        if (env.apb.vif.psel) begin
          note($sformatf("apb: %s 0x%03h penable %b pready %b pslverr %b", env.apb.vif.pwrite ? "write" : "read",
                         env.apb.vif.paddr, env.apb.vif.penable, env.apb.vif.pready, env.apb.vif.pslverr));
        end
        if (env.board.irq() != last_irq) note($sformatf("irq: %b", env.board.irq()));
        last_irq = env.board.irq();
      end
    endtask

    // Row commands of the last cycles, oldest first
    function string recent_rows(input int unsigned count);
      string text;
      int    first;
      text  = "";
      first = env.monitor.row_log.size() - int'(count);
      if (first < 0) first = 0;
      for (int index = first; index < env.monitor.row_log.size(); index++) begin
        lmc_row_op_e kind;
        kind = lmc_row_op_e'(env.monitor.row_log[index].op);
        text = {text, $sformatf(" %s@%0d", kind.name(), env.monitor.row_log[index].cycle)};
      end
      return text;
    endfunction

    // Boot with power-down after PD_IDLE idle cycles and warm the channel up
    task boot_power_down();
      configure(4, merged);
      env.cfg.pd_enable  = 1'b1;
      env.cfg.pd_idle    = PD_IDLE;
      env.cfg.int_enable = INT_COMMIT_DONE;
      env.boot();
      env.axi.no_backpressure();
      env.traffic.window_lines = 4096;
      trigger_line = line_at(0, 3, 77, 5);
      fork
        trace_power();
      join_none
      if ($test$plusargs("trace_apb")) begin
        fork
          trace_apb();
        join_none
      end
      fork
        random_traffic(200, 32);
        learn_apb_latency();
      join
      env.wait_idle();
      note($sformatf("power switch: %s booted, %0d PDE so far", env.cfg.describe(), env.monitor.row_ops[LMC_ROW_PDE]));
    endtask

    // Start one APB write in a given core cycle and learn its length for that clock phase
    task timed_write(input logic [11:0] offset_reg, input logic [31:0] value, input longint start,
                     output longint done);
      longint finished;
      while (core_cycle < start) begin
        env.board.core_cycles(1);
      end
      start    = core_cycle;
      finished = -1;
      fork
        begin
          env.apb.write(offset_reg, value);
          finished = core_cycle;
        end
        begin
          env.board.core_cycles(300);
          if (finished < 0) begin
            report_error($sformatf("APB write to 0x%03h from cycle %0d not complete after 300 core cycles, last column command in cycle %0d, layer 0 debt %0d, last row commands%s",
                                   offset_reg, start, env.monitor.last_col.cycle, env.stack.refresh_debt(0),
                                   recent_rows(12)));
          end
        end
      join_any
      wait (finished >= 0);
      done = finished;
      apb_latency[int'(start % CLOCK_PHASES)]   = int'(done - start);
      latency_known[int'(start % CLOCK_PHASES)] = 1'b1;
    endtask

    // Measure the APB write length in every clock phase with writes that change nothing
    task learn_apb_latency();
      string text;
      text = "";
      for (int phase = 0; phase < int'(CLOCK_PHASES); phase++) begin
        longint done;
        while ((core_cycle % CLOCK_PHASES) != phase) begin
          env.board.core_cycles(1);
        end
        timed_write(REG_INT_CLEAR, 32'h0, core_cycle, done);
        text = {text, $sformatf(" %0d", apb_latency[phase])};
      end
      note($sformatf("power switch: APB write takes%s core cycles by clock phase", text));
    endtask

    // Latest start cycle whose write completes exactly in the target cycle
    function longint start_for(input longint target, input longint earliest);
      longint best;
      best = -1;
      for (longint start = earliest; start <= target; start++) begin
        if (latency_known[int'(start % CLOCK_PHASES)] && start + apb_latency[int'(start % CLOCK_PHASES)] == target) begin
          best = start;
        end
      end
      if (best < 0) begin
        best = target - apb_latency[int'(target % CLOCK_PHASES)];
        if (best < earliest) best = earliest;
      end
      return best;
    endfunction

    // First row command of one kind after a cycle, or -1
    function longint row_after(input int unsigned op, input longint after);
      foreach (env.monitor.row_log[index]) begin
        if (env.monitor.row_log[index].cycle > after && env.monitor.row_log[index].op == op) begin
          return env.monitor.row_log[index].cycle;
        end
      end
      return -1;
    endfunction

    // Wake the channel with one read and return the cycle of its RD at the PHY
    task trigger_read(output longint rd_cycle);
      lmc_axi_txn  txn;
      longint      reads_before;
      int unsigned waited;
      reads_before = env.monitor.reads;
      txn          = env.line_read(trigger_line, 5);
      waited       = 0;
      while (env.monitor.reads == reads_before && waited < 300) begin
        env.board.core_cycles(1);
        waited++;
      end
      rd_cycle = (env.monitor.reads == reads_before) ? -1 : env.monitor.last_col.cycle;
      if (rd_cycle >= 0) note($sformatf("power switch: trigger read RD in cycle %0d", rd_cycle));
      if (rd_cycle < 0) begin
        string snapshot;
        hung = 1'b1;
        phy_snapshot(snapshot);
        report_error($sformatf("read sent in cycle %0d got no RD in 300 cycles, %s, last row commands%s",
                               core_cycle - 300, snapshot, recent_rows(12)));
      end
    endtask

    // Hold the trigger read until every layer has paid its refresh debt and the next tick is quiet_phase
    // cycles away. Reads keep the channel out of power-down meanwhile, because it pays no debt there.
    task refresh_quiet_point();
      longint      last_read;
      int unsigned waited;
      bit          paid;
      if (!quiet_start) return;
      last_read = core_cycle;
      for (waited = 0; waited < QUIET_LIMIT; waited++) begin
        paid = 1'b1;
        for (int layer = 0; layer < (env.cfg.merged ? 1 : int'(env.cfg.layers())); layer++) begin
          if (env.stack.refresh_debt(layer) > quiet_debt) paid = 1'b0;
        end
        if (paid && env.axi.idle() && core_cycle - last_read >= KEEP_AWAKE / 2 &&
            int'(env.stack.refresh_interval(0) - env.stack.refresh_timer(0)) == quiet_phase) begin
          note($sformatf("power switch: refresh-quiet point in cycle %0d, debt %0d, tick in %0d cycles", core_cycle,
                         env.stack.refresh_debt(0), quiet_phase));
          return;
        end
        if (core_cycle - last_read >= KEEP_AWAKE) begin
          void'(env.line_read(trigger_line, 5));
          last_read = core_cycle;
        end
        env.board.core_cycles(1);
      end
      report_error($sformatf("no refresh-quiet point within %0d cycles, layer 0 debt %0d", QUIET_LIMIT,
                             env.stack.refresh_debt(0)));
    endtask

    // Tell whether a refresh was issued in a window of cycles, which holds a PDE back by its tRFC
    function bit refresh_between(input longint first, input longint last);
      foreach (env.monitor.row_log[index]) begin
        if (env.monitor.row_log[index].cycle >= first && env.monitor.row_log[index].cycle <= last &&
            env.monitor.row_log[index].op inside {LMC_ROW_REFPB, LMC_ROW_REFAB}) begin
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    // Cycles from the trigger read's RD to the PDE that follows it, from a window that no refresh held back
    task pde_lead(output int lead);
      longint      rd_cycle;
      longint      pdes;
      longint      pde;
      int unsigned waited;
      int          shortest;
      lead     = -1;
      shortest = -1;
      for (int unsigned tries = 0; tries < LEAD_TRIES && lead < 0; tries++) begin
        env.wait_idle(20000);
        refresh_quiet_point();
        trigger_read(rd_cycle);
        if (rd_cycle < 0) return;
        pdes   = env.monitor.row_ops[LMC_ROW_PDE];
        waited = 0;
        while (env.monitor.row_ops[LMC_ROW_PDE] == pdes && waited < 1000) begin
          env.board.core_cycles(1);
          waited++;
        end
        if (env.monitor.row_ops[LMC_ROW_PDE] == pdes) begin
          report_error($sformatf("no PDE within 1000 cycles of the RD in cycle %0d", rd_cycle));
          return;
        end
        pde = row_after(LMC_ROW_PDE, rd_cycle);
        if (shortest < 0 || int'(pde - rd_cycle) < shortest) shortest = int'(pde - rd_cycle);
        if (!refresh_between(rd_cycle, pde)) lead = int'(pde - rd_cycle);

        // From a refresh-quiet point every window sees the same refreshes, so any lead holds
        if (quiet_start) begin
          note($sformatf("power switch: lead %0d from a refresh-quiet point, refresh in the window %0d", pde - rd_cycle,
                         refresh_between(rd_cycle, pde)));
          lead = int'(pde - rd_cycle);
        end
      end
      if (lead < 0) begin
        note($sformatf("power switch: a refresh came before every PDE in %0d tries, taking the shortest lead %0d",
                       LEAD_TRIES, shortest));
        lead = shortest;
      end
    endtask

    // Name the last row and column commands and the status for a stall report
    task phy_snapshot(output string text);
      logic [31:0]     status;
      lmc_row_record_t row;
      lmc_row_op_e     kind;
      env.apb.read(REG_STATUS, status);
      if (env.monitor.row_log.size() == 0) begin
        text = $sformatf("no row command, STATUS 0x%03h", status);
        return;
      end
      row  = env.monitor.row_log[env.monitor.row_log.size() - 1];
      kind = lmc_row_op_e'(row.op);
      text = $sformatf("last row command %s in cycle %0d, last column command in cycle %0d, STATUS 0x%03h, stack in set %0d",
                       kind.name(), row.cycle, env.monitor.last_col.cycle, status, env.stack.active_set());
    endtask

    // Wait for COMMIT_DONE and tell whether it came before the hang limit
    task wait_switch(input longint from, input int unsigned limit, output longint irq_cycle);
      irq_cycle = -1;
      while (irq_cycle < 0 && core_cycle - from < limit) begin
        env.board.core_negedge();
        if (env.board.irq()) irq_cycle = core_cycle;
      end
    endtask

    // Check the state after COMMIT_DONE and record SRE, SRX and the first access after SRX
    task close_switch(input int unsigned to_set, input longint from, input longint bound_start,
                      output lmc_switch_record_t record);
      lmc_timing_t timing;
      logic [31:0] status;
      timing = env.cfg.timing[to_set];
      record = '{to_set: to_set, go_done: bound_start - 1, sre: -1, srx: -1, resume: -1, mrw: 0, overhead: -1};
      env.apb.expect_read(REG_INT_STATUS, INT_COMMIT_DONE, INT_COMMIT_DONE);
      env.apb.write(REG_INT_CLEAR, INT_COMMIT_DONE);
      env.cfg.half_rate = timing.half_rate;
      env.apb.read(REG_STATUS, status);
      if ((status & STATUS_SWITCH_BUSY) != 0 || ((status & STATUS_TIMING_SEL) != 0) != (to_set == 1) ||
          ((status & STATUS_HALF_RATE) != 0) != timing.half_rate) begin
        report_error($sformatf("STATUS 0x%03h after the switch to set %0d", status, to_set));
      end
      if (env.stack.active_set() != to_set) begin
        report_error($sformatf("stack model checks against set %0d after the switch to set %0d", env.stack.active_set(),
                               to_set));
      end

      // Let the requests held by the switch reach the PHY
      env.board.core_cycles(100);
      foreach (env.monitor.row_log[index]) begin
        lmc_row_record_t entry;
        entry = env.monitor.row_log[index];
        if (entry.cycle <= from) continue;
        if (entry.op == LMC_ROW_SRE && record.resume < 0) record.sre = entry.cycle;
        if (entry.op == LMC_ROW_SRX && record.resume < 0) record.srx = entry.cycle;
        if (entry.op == LMC_ROW_MRW && record.srx >= 0 && record.resume < 0) record.mrw++;
        if (entry.op == LMC_ROW_ACT && record.srx >= 0 && record.resume < 0) record.resume = entry.cycle;
      end
      foreach (env.monitor.col_log[index]) begin
        if (record.srx >= 0 && env.monitor.col_log[index].cycle > record.srx &&
            (record.resume < 0 || env.monitor.col_log[index].cycle < record.resume)) begin
          record.resume = env.monitor.col_log[index].cycle;
          break;
        end
      end
      if (record.sre < 0 || record.srx < 0 || record.resume < 0) begin
        report_error($sformatf("switch to set %0d: SRE at %0d, SRX at %0d, first access at %0d", to_set, record.sre,
                               record.srx, record.resume));
        return;
      end
      if (record.mrw != 2) begin
        report_error($sformatf("switch to set %0d wrote %0d mode registers after SRX, expected the 2 enabled entries",
                               to_set, record.mrw));
      end
      record.overhead = int'(record.resume - bound_start) - int'(timing.t_ckesr) - int'(timing.t_xs);
    endtask

    // Send traffic that the switch must hold and then serve
    task traffic_after(input int unsigned delay, input int unsigned bursts, input int unsigned spread);
      env.board.core_cycles(delay);
      for (int unsigned index = 0; index < bursts; index++) begin
        env.axi.send(env.traffic.make(chance(50)));
        env.board.core_cycles($urandom % (spread + 1));
      end
    endtask

    // One switch committed at an offset from a PDE, or in power-down with a host read beside it
    task power_down_attempt(input int unsigned to_set, output int reached, output bit landed);
      lmc_timing_t        timing;
      lmc_switch_record_t record;
      longint             rd_cycle;
      longint             target;
      longint             start;
      longint             pde;
      longint             irq_cycle;
      longint             pde_limit;
      longint             ar_cycle;
      lmc_axi_txn         wake_txn;
      int                 lead;
      int unsigned        bound;
      string              snapshot;
      timing  = env.cfg.timing[to_set];
      bound   = max_ckesr() + timing.t_xs + SWITCH_BUDGET;
      landed    = 1'b0;
      reached   = 0;
      aim_clean = 1'b0;

      // Stage the switch while a read keeps the channel awake, far from any PDE
      env.wait_idle(20000);
      trigger_read(rd_cycle);
      if (rd_cycle < 0) return;
      if (!shadow_only && !read_only) begin
        write_shadow(REG_TIMING_SEL, 32'(to_set));
        env.apb.expect_read(REG_STATUS, 32'h0, STATUS_COMMIT_PENDING);
        env.stack.expect_switch(to_set);
      end

      // Measure the RD to PDE lead twice, keeping the second, which starts from power-down like the attempt
      pde_lead(lead);
      if (lead >= 0) pde_lead(lead);
      if (lead < 0) return;
      env.wait_idle(20000);

      // Delay the trigger read by a random part of the clock period, so that the PDE meets every APB clock phase
      if (!read_only && !wake) env.board.core_cycles($urandom % CLOCK_PHASES);

      // Time the GO write from the predicted PDE
      refresh_quiet_point();
      trigger_read(rd_cycle);
      if (rd_cycle < 0) return;
      if (read_only) begin
        aim_clean = 1'b1;
        read_attempt(rd_cycle, rd_cycle + lead + aim_shift, reached, landed);
        return;
      end
      target = rd_cycle + lead + (wake ? int'(WAKE_DEPTH) : offset + aim_shift);
      start  = start_for(target, core_cycle + 1);
      go_start_cycle = start;
      predicted_pde  = rd_cycle + lead;

      // Only an exactly reachable aim at an undisturbed PDE tells how far the pipeline is off
      aim_clean = wake || start + apb_latency[int'(start % CLOCK_PHASES)] == target;
      ar_cycle       = -1;
      note($sformatf("case %s: predicted PDE %0d, %s write aimed to complete in %0d, started in %0d", name,
                     rd_cycle + lead, shadow_only ? "TIMING_SEL" : "COMMIT.GO", target, start));
      fork
        timed_write(shadow_only ? REG_TIMING_SEL : REG_COMMIT, shadow_only ? 32'(to_set) : 32'h1, start, go_done_cycle);
        if (wake) begin
          while (longint'(core_cycle) < target + offset + aim_shift - 2) begin
            env.board.core_cycles(1);
          end
          wake_txn = env.line_read(line_at(0, 6, 90, 9), 6);

          // Take the first cycle in which the controller sees ARVALID high
          while (!env.axi.vif.arvalid && longint'(core_cycle) < target + offset + 20) begin
            env.board.core_negedge();
          end
          if (env.axi.vif.arvalid) ar_cycle = core_cycle;
        end
      join
      fork
        traffic_after(50, 12, 8);
      join_none
      if (shadow_only) begin
        shadow_attempt(to_set, rd_cycle, reached, landed);
        return;
      end

      // Judge the switch against its bound, and stop the test on a hang
      wait_switch(go_done_cycle, bound, irq_cycle);
      if (irq_cycle < 0) begin
        phy_snapshot(snapshot);
        report_error($sformatf("switch to set %0d not finished %0d cycles after COMMIT.GO done in cycle %0d, %s, last row commands%s",
                               to_set, bound, go_done_cycle, snapshot, recent_rows(12)));
        wait_switch(go_done_cycle, bound + HANG_MARGIN, irq_cycle);
      end
      pde_limit = row_after(LMC_ROW_SRE, go_done_cycle - 40);
      if (pde_limit < 0) pde_limit = go_done_cycle + 40;
      pde = row_after(LMC_ROW_PDE, rd_cycle);
      landed = pde >= 0 && pde < pde_limit;
      if (!wake) aim_clean = aim_clean && pde == predicted_pde;
      if (wake) begin
        reached = (ar_cycle < 0) ? 9999 : int'(ar_cycle - go_done_cycle);
        landed  = landed && ar_cycle >= 0;
      end else begin
        reached = landed ? int'(go_done_cycle - pde) : 9999;
      end
      reached_text = {reached_text, landed ? $sformatf(" %0d", reached) : " none"};
      note($sformatf("case %s: to set %0d, RD %0d, predicted PDE %0d, PDE %0d, GO written %0d to %0d, %s %0d",
                     name, to_set, rd_cycle, rd_cycle + lead, landed ? pde : -1, start, go_done_cycle,
                     wake ? "ARVALID at GO" : "GO done at PDE", reached));
      if (irq_cycle < 0) begin
        hung = 1'b1;
        phy_snapshot(snapshot);
        describe_stall();
        report_error($sformatf("switch to set %0d hung: no COMMIT_DONE %0d cycles after COMMIT.GO (bound %0d), %s, last row commands%s",
                               to_set, bound + HANG_MARGIN, bound, snapshot, recent_rows(12)));
        return;
      end
      close_switch(to_set, go_done_cycle - 40, go_done_cycle + 1, record);
      note($sformatf("case %s: SRE %0d, SRX %0d, first ACT/RD/WR %0d, COMMIT_DONE %0d, overhead %0d of %0d",
                     name, record.sre, record.srx, record.resume, irq_cycle, record.overhead, SWITCH_BUDGET));
      if (record.resume >= 0) switches.push_back(record);
      env.wait_idle(20000);
      env.check_debt();
    endtask

    // A shadow write beside a PDE must change nothing: the channel keeps refreshing and serves the next read
    task shadow_attempt(input int unsigned to_set, input longint rd_cycle, output int reached, output bit landed);
      longint pde;
      env.board.core_cycles(600);
      pde     = row_after(LMC_ROW_PDE, rd_cycle);
      landed  = pde >= 0 && pde < go_done_cycle + 40;
      reached = landed ? int'(go_done_cycle - pde) : 9999;
      aim_clean = aim_clean && pde == predicted_pde;
      reached_text = {reached_text, landed ? $sformatf(" %0d", reached) : " none"};
      note($sformatf("case %s: TIMING_SEL written %0d to %0d, PDE %0d, write done at PDE %0d, last row commands%s", name,
                     go_start_cycle, go_done_cycle, pde, reached, recent_rows(8)));
      env.wait_idle(2000);
      trigger_read(rd_cycle);
      if (rd_cycle < 0) return;
      env.apb.expect_read(REG_TIMING_SEL, 32'(to_set));
      env.apb.expect_read(REG_STATUS, env.cfg.half_rate ? STATUS_TIMING_SEL : 32'h0, STATUS_TIMING_SEL | STATUS_COMMIT_PENDING);
      env.check_debt();
    endtask

    // A host read whose ARVALID rises at an offset from a PDE must get its RD, and refresh must go on
    task read_attempt(input longint rd_cycle, input longint predicted, output int reached, output bit landed);
      lmc_axi_txn  txn;
      longint      ar_cycle;
      longint      pde;
      longint      reads_before;
      int unsigned waited;
      while (longint'(core_cycle) < predicted + offset - 1) begin
        env.board.core_cycles(1);
      end
      reads_before = env.monitor.reads;
      txn          = env.line_read(line_at(0, 6, 90, 9), 6);
      ar_cycle     = -1;
      while (!env.axi.vif.arvalid && longint'(core_cycle) < predicted + offset + 20) begin
        env.board.core_negedge();
      end
      if (env.axi.vif.arvalid) ar_cycle = core_cycle;
      waited = 0;
      while (env.monitor.reads == reads_before && waited < 300) begin
        env.board.core_cycles(1);
        waited++;
      end
      pde     = row_after(LMC_ROW_PDE, rd_cycle);
      landed  = pde >= 0 && ar_cycle >= 0;
      reached = landed ? int'(ar_cycle - pde) : 9999;
      reached_text = {reached_text, landed ? $sformatf(" %0d", reached) : " none"};
      note($sformatf("case %s: PDE %0d, predicted %0d, ARVALID from %0d (PDE %0d), RD %0d, last row commands%s", name, pde,
                     predicted, ar_cycle, reached, env.monitor.reads == reads_before ? -1 : env.monitor.last_col.cycle,
                     recent_rows(6)));
      if (env.monitor.reads == reads_before) begin
        string snapshot;
        hung = 1'b1;
        phy_snapshot(snapshot);
        report_error($sformatf("read with ARVALID from cycle %0d, PDE in %0d, got no RD in 300 cycles, %s", ar_cycle, pde,
                               snapshot));
        return;
      end
      env.board.core_cycles(600);
      env.wait_idle(2000);
      env.check_debt();
    endtask

    function int unsigned max_ckesr();
      return (env.cfg.timing[0].t_ckesr > env.cfg.timing[1].t_ckesr) ? env.cfg.timing[0].t_ckesr :
                                                                      env.cfg.timing[1].t_ckesr;
    endfunction

    // Commit sweeps: retry until the GO write lands on the wanted offset
    task run_power_down();
      bit hit;
      quiet_start = $test$plusargs("refresh_quiet");
      if (!$value$plusargs("quiet_phase=%d", quiet_phase)) quiet_phase = QUIET_PHASE;
      if (!$value$plusargs("quiet_debt=%d", quiet_debt)) quiet_debt = 0;
      boot_power_down();
      reached_text = "";
      hit          = 1'b0;
      aim_shift    = 0;
      for (int attempt = 0; attempt < int'(ATTEMPTS) && !hit; attempt++) begin
        int reached;
        bit landed;
        power_down_attempt(env.cfg.active_set() ? 0 : 1, reached, landed);
        if (hung) return;
        if (shadow_only && !landed) begin
          env.apb.write(REG_TIMING_SEL, 32'(env.cfg.active_set()));
        end
        hit = landed && reached == offset;

        note($sformatf("case %s: attempt %0d reached %0d with aim shift %0d, %s", name, attempt,
                       landed ? reached : 9999, aim_shift, aim_clean ? "aim exact" : "aim not exact or PDE moved"));

        // Move the next aim by the miss, since the pipeline from the aim to the event is fixed
        if (landed && !hit && aim_clean && reached > offset - AIM_LIMIT && reached < offset + AIM_LIMIT) begin
          aim_shift += offset - reached;
          if (aim_shift > AIM_LIMIT) aim_shift = AIM_LIMIT;
          if (aim_shift < -AIM_LIMIT) aim_shift = -AIM_LIMIT;
        end
      end
      note($sformatf("case %s: offsets reached%s, wanted %0d", name, reached_text, offset));
      if (!hit) begin
        report_error($sformatf("%s offset %0d not reached in %0d attempts (reached%s)",
                               wake ? "ARVALID" : "commit", offset, ATTEMPTS, reached_text));
      end
      if (!shadow_only && !read_only) report_switches(name);
      env.finish();
    endtask

    // Commit while software holds self-refresh, then release it
    task run_self_refresh();
      lmc_switch_record_t record;
      lmc_timing_t        old_timing;
      lmc_timing_t        timing;
      logic [31:0]        status;
      longint             sre_cycle;
      longint             clear_done;
      longint             irq_cycle;
      longint             sres;
      longint             srxs;
      longint             sr_start;
      int unsigned        waited;
      int unsigned        bound;
      int unsigned        lead;
      string              snapshot;
      boot_power_down();
      old_timing = env.cfg.active_timing();
      timing     = env.cfg.timing[1];
      bound      = old_timing.t_xs + max_ckesr() + timing.t_xs + SWITCH_BUDGET;
      if (!$value$plusargs("sr_lead=%d", lead)) lead = 8;

      // Enter self-refresh by software
      sres      = env.monitor.row_ops[LMC_ROW_SRE];
      sr_start  = core_cycle;
      env.apb.write(REG_CTRL, CTRL_SR_REQ);
      waited = 0;
      while (env.monitor.row_ops[LMC_ROW_SRE] == sres && waited < 2000) begin
        env.board.core_cycles(1);
        waited++;
      end
      sre_cycle = row_after(LMC_ROW_SRE, sr_start);
      if (sre_cycle < 0) begin
        report_error("no SRE within 2000 cycles of setting CTRL.SR_REQ");
        return;
      end
      env.board.core_cycles(lead);

      // Commit in self-refresh with requests arriving meanwhile
      // The stack model learns of the switch at the first SRX, because the software exit comes first
      write_shadow(REG_TIMING_SEL, 32'h1);
      env.apb.expect_read(REG_STATUS, 32'h0, STATUS_COMMIT_PENDING);
      srxs = env.monitor.row_ops[LMC_ROW_SRX];
      fork
        begin
          while (env.monitor.row_ops[LMC_ROW_SRX] == srxs) env.board.core_negedge();
          env.stack.expect_switch(1);
        end
      join_none
      go_start_cycle = core_cycle;
      env.apb.write(REG_COMMIT, 32'h1);
      go_done_cycle = core_cycle;
      note($sformatf("case %s: SRE %0d, GO written %0d to %0d", name, sre_cycle, go_start_cycle, go_done_cycle));
      fork
        traffic_after(20, 12, 10);
      join_none
      env.board.core_cycles(300);

      // The switch waits for CTRL.SR_REQ to clear
      env.apb.read(REG_STATUS, status);
      if ((status & STATUS_SELF_REFRESH) == 0 || (status & STATUS_COMMIT_PENDING) == 0 ||
          (status & STATUS_TIMING_SEL) != 0) begin
        report_error($sformatf("STATUS 0x%03h with CTRL.SR_REQ set and the switch waiting", status));
      end
      if (row_after(LMC_ROW_SRX, sre_cycle) >= 0 || row_after(LMC_ROW_MRW, sre_cycle) >= 0) begin
        report_error($sformatf("SRX or MRW while CTRL.SR_REQ is set, SRE in cycle %0d, last row commands%s", sre_cycle,
                               recent_rows(12)));
      end
      env.apb.write(REG_CTRL, 32'h0);
      clear_done = core_cycle;
      note($sformatf("case %s: CTRL.SR_REQ cleared in cycle %0d, bound %0d cycles", name, clear_done, bound));

      wait_switch(clear_done, bound + HANG_MARGIN, irq_cycle);
      if (irq_cycle < 0) begin
        hung = 1'b1;
        phy_snapshot(snapshot);
        describe_stall();
        report_error($sformatf("switch to set 1 hung: no COMMIT_DONE %0d cycles after CTRL.SR_REQ cleared (bound %0d), %s, last row commands%s",
                               bound + HANG_MARGIN, bound, snapshot, recent_rows(12)));
        return;
      end

      // The software exit and its tXS come before the switch, so they join the bound
      close_switch(1, clear_done, clear_done + 1, record);
      if (record.resume >= 0 && record.sre >= 0 && record.sre < record.srx) begin
        record.overhead = int'(record.resume - (clear_done + 1)) - int'(old_timing.t_xs + max_ckesr() + timing.t_xs);
        note($sformatf("case %s: SRX %0d, SRE %0d, SRX %0d, first ACT/RD/WR %0d, COMMIT_DONE %0d, overhead %0d",
                       name, row_after(LMC_ROW_SRX, clear_done), record.sre, record.srx, record.resume, irq_cycle,
                       record.overhead));
        measure({name, "_overhead"}, record.overhead, SWITCH_BUDGET, 1'b1,
                "cycles beyond tXS of the old set, tCKESR and tXS of the new set");
      end else if (record.resume >= 0) begin
        report_error($sformatf("switch after the software exit: SRE %0d not before SRX %0d", record.sre, record.srx));
      end
      env.wait_idle(20000);
      env.check_debt();
      env.finish();
    endtask

    virtual task run();
      if (offset == -1000) begin
        run_self_refresh();
      end else begin
        run_power_down();
      end
    endtask
  endclass

  // Offset written as digits, with a leading m for a negative one
  function automatic int parse_offset(input string text);
    string digits;
    if (text.len() > 1 && text.substr(0, 0) == "m") begin
      digits = text.substr(1, text.len() - 1);
      return -digits.atoi();
    end
    return text.atoi();
  endfunction

  // switch_pde_<org>_<offset>, switch_pde_{wake,shadow,read}_<org>_<offset> and switch_sr_<org>
  // A commit sweep starts at offset 3. The core acts on COMMIT.GO about three cycles before the
  // APB write completes, and a commit already in progress withholds PDE, so a GO write that
  // completes less than three cycles after PDE cannot occur.
  function automatic lmc_test lmc_power_switch_test_factory(input string name);
    lmc_power_switch_test test;
    string                rest;
    bit                   wake;
    bit                   shadow;
    bit                   read;
    bit                   merged;
    if (name.len() > 10 && name.substr(0, 9) == "switch_sr_") begin
      rest = name.substr(10, name.len() - 1);
      if (rest != "indep" && rest != "merged") return null;
      test = new(name, rest == "merged", 1'b0, -1000);
      return test;
    end
    if (name.len() <= 11 || name.substr(0, 10) != "switch_pde_") return null;
    rest = name.substr(11, name.len() - 1);
    wake = rest.len() > 5 && rest.substr(0, 4) == "wake_";
    if (wake) rest = rest.substr(5, rest.len() - 1);
    shadow = rest.len() > 7 && rest.substr(0, 6) == "shadow_";
    if (shadow) rest = rest.substr(7, rest.len() - 1);
    read = rest.len() > 5 && rest.substr(0, 4) == "read_";
    if (read) rest = rest.substr(5, rest.len() - 1);
    if (rest.len() > 6 && rest.substr(0, 5) == "indep_") begin
      merged = 1'b0;
      rest   = rest.substr(6, rest.len() - 1);
    end else if (rest.len() > 7 && rest.substr(0, 6) == "merged_") begin
      merged = 1'b1;
      rest   = rest.substr(7, rest.len() - 1);
    end else begin
      return null;
    end
    test             = new(name, merged, wake, parse_offset(rest));
    test.shadow_only = shadow;
    test.read_only   = read;
    return test;
  endfunction

endpackage
