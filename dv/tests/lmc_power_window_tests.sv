// Loimaa-MC power-state and training windows

package lmc_power_window_tests_pkg;
  import lmc_pkg::*;
  import lmc_tb_pkg::*;
  import lmc_test_base_pkg::*;
  import lmc_config_tests_pkg::*;
  import lmc_maintenance_tests_pkg::*;
  import lmc_reconfig_tests_pkg::*;
  import lmc_power_switch_tests_pkg::*;

  // The specification gives POWER.PD_IDLE no lower limit, so the entry windows use 1
  localparam int unsigned PD_IDLE_SHORT = 1;

  // Idle time before power-down in the training tests, short enough to keep every round quick
  localparam int unsigned PD_IDLE_TRAIN = 16;

  // Idle time before an idle self-refresh in the training tests
  localparam int unsigned SR_IDLE_TRAIN = 64;

  // Attempts at one offset before the window counts as not produced
  localparam int unsigned WINDOW_ATTEMPTS = 8;

  // Cycles a probe may wait for its column command before it counts as lost
  localparam int unsigned PROBE_LIMIT = 2000;

  // Cycles from sending a late write to its first W beat, and the chance of a gap before each later beat
  localparam int unsigned W_LATE        = 6;
  localparam int unsigned W_GAP_PERCENT = 50;

  // The core acts on COMMIT.GO about this many cycles before the APB write completes
  localparam int unsigned GO_LEAD = 3;

  // A training request starts from a common refresh state, tRFCpb after the last refresh and at least this
  // many cycles before every layer's next refresh tick. A refresh in progress holds the grant back, and this
  // keeps the grant latency the same from one attempt to the next.
  localparam int unsigned TICK_MARGIN = 40;
  localparam int unsigned QUIET_LIMIT = 2000;

  // Cycles from planning a training request to raising it, so that a GO write can start before the request
  localparam int unsigned PLAN_AHEAD = 16;

  // Idle self-refresh with refresh owed: idle time, refresh interval at phy_temp_rate 2, entries wanted at a debt
  // of 4 or 5 at the entry's PDX or at SRE, the attempts allowed for them, and the cycles watched after tXS
  localparam int unsigned SR_IDLE_DEBT   = 64;
  localparam int unsigned DEBT_INTERVAL  = 20;
  localparam int unsigned DEBT_ENTRIES   = 3;
  localparam int unsigned DEBT_ATTEMPTS  = 10;
  localparam int unsigned DEBT_WATCH     = 120;
  localparam int unsigned DEBT_HISTORY   = 2048;

  // The quarter interval forces a refresh every interval once the debt is 5, and a forced refresh restarts the
  // idle count, so the entry must start from a debt pulled in at the normal interval. ENTRY_LEAD is the first
  // guess of the cycles from the last read to the entry beyond SR_IDLE.
  localparam int          PULLED_DEBT    = -3;
  localparam int          ENTRY_LEAD     = 26;

  // Exit time after PDX in the training tests that outlast every flag of the power unit
  localparam int unsigned TXP_LONG = 24;

  // Cycles allowed from a training request to its acknowledge, and from the acknowledge to its handback
  localparam int unsigned GRANT_LIMIT   = 5000;
  localparam int unsigned RELEASE_LIMIT = 500;

  // Shared checks of the power and training windows
  class lmc_power_window_test extends lmc_power_switch_test;
    function new(input string test_name, input bit test_merged);
      super.new(test_name, test_merged, 1'b0, 0);
    endfunction

    // Latest channel power command (PDE, PDX, SRE, SRX) in or before a cycle, or NOP
    function int unsigned power_state_at(input longint cycle, output longint at);
      at = -1;
      for (int index = env.monitor.row_log.size() - 1; index >= 0; index--) begin
        lmc_row_record_t entry;
        entry = env.monitor.row_log[index];
        if (entry.cycle > cycle) continue;
        if (entry.op inside {LMC_ROW_PDE, LMC_ROW_PDX, LMC_ROW_SRE, LMC_ROW_SRX}) begin
          at = entry.cycle;
          return entry.op;
        end
      end
      return LMC_ROW_NOP;
    endfunction

    // Every row command of one kind in a window of cycles
    function void rows_between(input int unsigned op, input longint first, input longint last, output longint cycles [$]);
      cycles.delete();
      foreach (env.monitor.row_log[index]) begin
        if (env.monitor.row_log[index].op == op && env.monitor.row_log[index].cycle >= first &&
            env.monitor.row_log[index].cycle <= last) begin
          cycles.push_back(env.monitor.row_log[index].cycle);
        end
      end
    endfunction

    // Wait at negedges until the retrain acknowledge has a given level
    task wait_ack(input bit level, input int unsigned limit, output longint cycle);
      int unsigned waited;
      waited = 0;
      cycle  = -1;
      while (env.stack.retrain_acknowledged() != level && waited < limit) begin
        env.board.core_negedge();
        waited++;
      end
      if (env.stack.retrain_acknowledged() == level) cycle = core_cycle;
    endtask

    // Wait for a row command of one kind after a cycle
    task wait_row(input int unsigned op, input longint after, input int unsigned limit, output longint cycle);
      int unsigned waited;
      waited = 0;
      cycle  = row_after(op, after);
      while (cycle < 0 && waited < limit) begin
        env.board.core_cycles(1);
        waited++;
        cycle = row_after(op, after);
      end
    endtask

    // Send one read and one write and check that both are served
    task serve_probe(input longint line_index, input string when);
      lmc_axi_txn write_txn;
      lmc_axi_txn read_txn;
      write_txn = env.line_write(line_index, random_line(), '1, 5);
      env.wait_done(write_txn, PROBE_LIMIT);
      read_txn = env.line_read(line_index, 6);
      env.wait_done(read_txn, PROBE_LIMIT);
      if (!write_txn.done || !read_txn.done) begin
        string snapshot;
        phy_snapshot(snapshot);
        report_error($sformatf("%s: probe write or read not served, %s, last row commands%s", when, snapshot,
                               recent_rows(12)));
      end
    endtask
  endclass

  // Power-down entry with a read or a late write arriving around the idle-timer expiry
  class test_pd_entry_window extends lmc_power_window_test;
    bit     write_probe;
    int     offset_first;
    int     offset_last;
    int     probe_count;
    string  kind;

    function new(input string test_name, input bit test_merged, input bit test_write);
      super.new(test_name, test_merged);
      write_probe = test_write;
      kind        = test_write ? "write" : "read";
    endfunction

    function longint probe_line(input int unsigned col);
      return line_at(1, 6, 90, col % 64);
    endfunction

    // Boot with the shortest idle time and refresh off, so that nothing but the probe moves PDE
    task boot_window();
      configure(4, merged);
      env.cfg.pd_enable = 1'b1;
      env.cfg.pd_idle   = PD_IDLE_SHORT;
      env.cfg.refresh   = 1'b0;
      env.boot();
      env.axi.no_backpressure();
      trigger_line = line_at(0, 3, 77, 5);
      fork
        trace_power();
      join_none

      // Give every probe line and the trigger line a known value
      for (int unsigned col = 0; col < 64; col++) begin
        void'(env.line_write(probe_line(col), random_line(), '1, 3));
      end
      void'(env.line_write(trigger_line, random_line(), '1, 3));
      env.wait_idle();
      note($sformatf("pd window: %s booted with PD_IDLE %0d and refresh off", env.cfg.describe(), PD_IDLE_SHORT));
    endtask

    // Send the probe: a read, or a write whose W beats start late and have gaps
    function lmc_axi_txn send_probe(input longint line_index);
      lmc_axi_txn txn;
      if (!write_probe) begin
        return env.line_read(line_index, 7);
      end
      txn       = new();
      txn.write = 1'b1;
      txn.id    = 8;
      txn.addr  = line_index << 6;
      txn.len   = 3;
      txn.size  = 4;
      txn.burst = 1;
      txn.qos   = 0;
      txn.compute_beats();
      for (int unsigned beat = 0; beat <= txn.len; beat++) begin
        txn.data.push_back(random_line());
        txn.strb.push_back(txn.lane_mask(beat));
      end
      env.axi.send(txn);
      txn.aw_delay = 0;
      txn.w_delay  = W_LATE;
      return txn;
    endfunction

    // Open W gaps once the AW has gone, and close them after the last beat
    task gap_late_beats(lmc_axi_txn txn);
      while (txn.request_cycle < 0) env.board.core_cycles(1);
      env.axi.gap_percent = W_GAP_PERCENT;
      while (txn.w_cycle.size() != txn.len + 1) env.board.core_cycles(1);
      env.axi.gap_percent = 0;
    endtask

    // One probe timed from the predicted PDE
    task attempt(input int offset, input int lead, output int reached, output bit landed);
      lmc_axi_txn  txn;
      lmc_watch    watch;
      longint      rd_cycle;
      longint      predicted;
      longint      send_cycle;
      longint      give_up;
      longint      valid_cycle;
      longint      pde_before;
      longint      pde_after;
      longint      pdes [$];
      longint      pdx;
      longint      line_index;
      int unsigned layer;
      int unsigned bank;
      int unsigned row;
      int unsigned col;
      int unsigned waited;
      string       detail;
      landed  = 1'b0;
      reached = 9999;

      // Wake the channel with the trigger read and time the probe from the PDE it leads to
      env.wait_idle(20000);
      trigger_read(rd_cycle);
      if (rd_cycle < 0) return;
      predicted  = rd_cycle + lead;
      line_index = probe_line(probe_count++);
      env.map.decode(line_index, layer, bank, row, col);

      // Keep the arithmetic signed, because core_cycle would zero-extend a negative offset.
      // The driver presents the address valid two cycles after the probe is sent.
      send_cycle = predicted + offset - 2;
      give_up    = predicted + offset + 20;
      while (longint'(core_cycle) < send_cycle) env.board.core_cycles(1);
      txn   = send_probe(line_index);
      watch = env.monitor.watch(write_probe, layer, bank, row, col, core_cycle);
      if (write_probe) begin
        fork
          gap_late_beats(txn);
        join_none
      end

      // Take the first cycle in which the controller sees the address valid
      valid_cycle = -1;
      while (valid_cycle < 0 && longint'(core_cycle) < give_up) begin
        env.board.core_negedge();
        if (write_probe ? env.axi.vif.awvalid : env.axi.vif.arvalid) valid_cycle = core_cycle;
      end

      // Wait for the probe's column command and its response
      waited = 0;
      while ((watch.col_cycle < 0 || !txn.done) && waited < PROBE_LIMIT) begin
        env.board.core_cycles(1);
        waited++;
      end
      env.axi.gap_percent = 0;
      env.board.core_cycles(40);
      if (valid_cycle < 0) begin
        report_error($sformatf("%s probe for offset %0d: address valid never seen", kind, offset));
        return;
      end
      if (watch.col_cycle < 0 || !txn.done) begin
        string snapshot;
        hung = 1'b1;
        phy_snapshot(snapshot);
        report_error($sformatf("%s probe with valid from cycle %0d (offset %0d): column command %0d, response %s after %0d cycles, %s, last row commands%s",
                               kind, valid_cycle, offset, watch.col_cycle, choose(txn.done, "seen", "missing"),
                               PROBE_LIMIT, snapshot, recent_rows(12)));
        return;
      end

      // Place the probe against the PDE it met
      rows_between(LMC_ROW_PDE, rd_cycle + 1, watch.col_cycle + 200, pdes);
      pde_before = -1;
      pde_after  = -1;
      foreach (pdes[index]) begin
        if (pdes[index] <= valid_cycle) pde_before = pdes[index];
        if (pdes[index] > valid_cycle && pde_after < 0) pde_after = pdes[index];
      end
      reached = (pde_before >= 0) ? int'(valid_cycle - pde_before) : int'(valid_cycle - predicted);
      landed  = reached == offset;
      if (pde_before >= 0 && pde_before != predicted) begin
        note($sformatf("pd window: PDE in cycle %0d, predicted %0d", pde_before, predicted));
      end

      // No PDE while the probe is on its way, nor within PD_IDLE cycles of its address valid
      foreach (pdes[index]) begin
        longint pde;
        pde = pdes[index];
        if (pde > valid_cycle && pde <= txn.request_cycle + longint'(PD_IDLE_SHORT)) begin
          report_error($sformatf("%s offset %0d: PDE in cycle %0d with the address valid from %0d to the handshake in %0d, PD_IDLE %0d",
                                 kind, offset, pde, valid_cycle, txn.request_cycle, PD_IDLE_SHORT));
        end else if (pde > txn.request_cycle && pde <= watch.col_cycle) begin
          report_error($sformatf("%s offset %0d: PDE in cycle %0d while the request accepted in cycle %0d waits for its %s in cycle %0d",
                                 kind, offset, pde, txn.request_cycle, write_probe ? "WR" : "RD", watch.col_cycle));
        end
      end

      // From power-down, PDX comes at most a cycle after the address valid, or tCKE after PDE
      if (pde_before >= 0) begin
        longint limit;
        pdx   = row_after(LMC_ROW_PDX, pde_before);
        limit = valid_cycle + 1;
        if (pde_before + longint'(env.cfg.active_timing().t_cke) > limit) begin
          limit = pde_before + longint'(env.cfg.active_timing().t_cke);
        end
        if (pdx < 0 || pdx > limit) begin
          report_error($sformatf("%s offset %0d: PDE in cycle %0d, address valid from %0d, PDX in %0d, latest allowed %0d",
                                 kind, offset, pde_before, valid_cycle, pdx, limit));
        end
      end

      detail = $sformatf("valid %0d, handshake %0d, %s %0d, predicted PDE %0d, PDE before %0d, PDE after %0d",
                         valid_cycle, txn.request_cycle, write_probe ? "WR" : "RD", watch.col_cycle, predicted,
                         pde_before, pde_after);
      note($sformatf("case %s: offset %0d wanted, %0d reached, %s", name, offset, reached, detail));
      if (landed) begin
        string label;
        label = $sformatf("%s_offset_%s%0d", name, choose(offset < 0, "m", ""), offset < 0 ? -offset : offset);
        report_figure({label, "_reached"}, reached, detail);
        if (pde_before < 0) begin
          report_figure({label, "_pde_held"}, pde_after < 0 ? -1 : pde_after - predicted,
                        "cycles from the predicted PDE to the first PDE after the address valid, -1 when none came");
        end
      end
    endtask

    virtual task run();
      int    lead;
      string missed;
      if (!$value$plusargs("offset_first=%d", offset_first)) offset_first = -6;
      if (!$value$plusargs("offset_last=%d", offset_last)) offset_last = 2;
      boot_window();

      // Measure the trigger read's lead to PDE twice and keep the second, which starts from power-down
      pde_lead(lead);
      if (lead >= 0) pde_lead(lead);
      if (lead < 0) begin
        report_error("no PDE after the trigger read, so the window cannot be produced");
        env.finish();
        return;
      end
      note($sformatf("pd window: PDE follows the trigger RD by %0d cycles", lead));

      // Sweep the probe across the idle-timer expiry
      missed = "";
      for (int offset = offset_first; offset <= offset_last; offset++) begin
        bit    hit;
        string seen;
        hit  = 1'b0;
        seen = "";
        for (int unsigned count = 0; count < WINDOW_ATTEMPTS && !hit && !hung; count++) begin
          int reached;
          bit landed;
          attempt(offset, lead, reached, landed);
          seen = {seen, $sformatf(" %0d", reached)};
          hit  = landed;
        end
        if (hung) break;
        if (!hit) missed = {missed, $sformatf(" %0d (reached%s)", offset, seen)};
      end
      if (missed != "") begin
        report_error($sformatf("%s window: offsets not produced:%s", kind, missed));
      end

      // Read back every probe line
      for (int unsigned col = 0; col < 64; col++) begin
        void'(env.line_read(probe_line(col), 9));
      end
      env.finish();
    endtask
  endclass

  // Training requested by the PHY while the stack is in power-down or self-refresh
  class test_train_power_state extends lmc_power_window_test;
    int unsigned mode;
    bit          long_exit;

    // Request delays after the power-state entry, one round each
    int unsigned delays [4] = '{1, 4, 12, 40};

    function new(input string test_name, input bit test_merged, input int unsigned test_mode);
      super.new(test_name, test_merged);
      mode = test_mode;
    endfunction

    function string state_name();
      return (mode == 0) ? "power-down" : (mode == 1) ? "software self-refresh" : "idle self-refresh";
    endfunction

    // Bring the idle channel into its power state and return the entry cycle
    task enter_state(output longint entry);
      longint      from;
      longint      state_cycle;
      int unsigned op;
      from = core_cycle;
      op   = (mode == 0) ? LMC_ROW_PDE : LMC_ROW_SRE;

      // Take a state that the channel entered on its own while the test was busy
      if (mode != 1 && power_state_at(from, state_cycle) == op) begin
        entry = state_cycle;
        return;
      end
      if (mode == 1) env.apb.write(REG_CTRL, CTRL_SR_REQ);
      wait_row(op, from, 4 * SR_IDLE_TRAIN + 2000, entry);
    endtask

    // Request training in the cycles around a predicted PDE, which the quiesce and the idle timer both see
    task race_power_down();
      int lead;
      pde_lead(lead);
      if (lead < 0) begin
        report_error("train power-down race: no PDE after the trigger read, so the stimulus was not produced");
        return;
      end
      for (int race = -3; race <= 1 && !hung; race++) begin
        longint      rd_cycle;
        longint      target;
        longint      request;
        longint      grant;
        longint      handback;
        longint      state_cycle;
        longint      pde;
        int unsigned state;
        env.wait_idle(20000);
        trigger_read(rd_cycle);
        if (rd_cycle < 0) break;

        // The PHY model raises its request pin at the edge after the call
        target = rd_cycle + lead + race - 1;
        while (longint'(core_cycle) < target) env.board.core_cycles(1);
        request = longint'(core_cycle);
        env.stack.request_retrain();
        wait_ack(1'b1, GRANT_LIMIT, grant);
        if (grant < 0) begin
          report_error($sformatf("train power-down race %0d: request in cycle %0d not granted in %0d cycles, last row commands%s",
                                 race, request, GRANT_LIMIT, recent_rows(12)));
          hung = 1'b1;
          break;
        end
        pde   = row_after(LMC_ROW_PDE, rd_cycle);
        state = power_state_at(grant, state_cycle);
        note($sformatf("train power-down race %0d: RD %0d, predicted PDE %0d, PDE %0d, request %0d, grant %0d, last power command in %0d",
                       race, rd_cycle, rd_cycle + lead, pde, request, grant, state_cycle));
        if (state == LMC_ROW_PDE) begin
          report_error($sformatf("train power-down race %0d: retrain acknowledge in cycle %0d in power-down since %0d, request in %0d",
                                 race, grant, state_cycle, request));
        end
        if (state == LMC_ROW_PDX && state_cycle + longint'(env.cfg.active_timing().t_xp) > grant) begin
          report_error($sformatf("train power-down race %0d: retrain acknowledge in cycle %0d, PDX in %0d, tXP %0d", race,
                                 grant, state_cycle, env.cfg.active_timing().t_xp));
        end
        report_figure($sformatf("%s_race_%s%0d_grant", name, choose(race < 0, "m", ""), race < 0 ? -race : race),
                      grant - request, $sformatf("request %0d cycles from the predicted PDE, PDE %0d cycles after the request",
                                                 race, pde < 0 ? -1 : pde - request));
        wait_ack(1'b0, RELEASE_LIMIT, handback);
        if (handback < 0) begin
          report_error($sformatf("train power-down race %0d: acknowledge from cycle %0d still high after %0d cycles", race,
                                 grant, RELEASE_LIMIT));
          hung = 1'b1;
          break;
        end
        env.apb.expect_read(REG_INT_STATUS, INT_RETRAIN_DONE, INT_RETRAIN_DONE);
        env.apb.write(REG_INT_CLEAR, INT_RETRAIN_DONE);
        serve_probe(line_at(1, 5, 80 + race, 3), $sformatf("after training race %0d", race));
      end
    endtask

    virtual task run();
      longint commit_cycle;
      configure(4, merged);
      env.cfg.pd_enable = 1'b1;
      env.cfg.pd_idle   = PD_IDLE_TRAIN;
      env.cfg.page_idle = PD_IDLE_TRAIN / 4;

      // Power-down runs with refresh off, so that only the training can wake the stack
      env.cfg.refresh = mode != 0;

      // Make tXP the longest wait between PDX and the acknowledge
      if (long_exit) begin
        env.cfg.timing[0].t_xp = TXP_LONG;
        env.cfg.timing[1].t_xp = TXP_LONG;
      end
      env.boot();
      env.axi.no_backpressure();
      trigger_line = line_at(0, 3, 77, 5);
      fork
        trace_power();
      join_none
      if (mode == 2) begin
        write_shadow(REG_POWER, {6'd0, 10'(PD_IDLE_TRAIN), 14'd0, 2'b11});
        write_shadow(REG_SR_IDLE, 32'(SR_IDLE_TRAIN));
        commit(commit_cycle);
        if (commit_cycle < 0) return;
      end
      note($sformatf("train %s: %s booted, refresh %s, tXP %0d", state_name(), env.cfg.describe(),
                     choose(env.cfg.refresh, "on", "off"), env.cfg.active_timing().t_xp));
      random_traffic(100, 16);
      env.wait_idle();

      // Run the rounds with every row closed before the entry, then with rows left open
      for (int pass = 0; pass < 2 && !hung; pass++) begin
        if (pass == 1) begin
          write_shadow(REG_PAGE, 32'(4 * PD_IDLE_TRAIN));
          commit(commit_cycle);
          if (commit_cycle < 0) break;
          note($sformatf("train %s: PAGE_IDLE %0d, so rows stay open into the power state", state_name(),
                         4 * PD_IDLE_TRAIN));
        end
        foreach (delays[round]) begin
          longint      entry;
          longint      request;
          longint      grant;
          longint      handback;
          longint      exit_cycle;
          longint      state_cycle;
          int unsigned state;
          int unsigned exit_op;
          string       label;

          // Enter the power state and let it settle for the round's delay
          env.wait_idle();
          enter_state(entry);
          if (entry < 0) begin
            report_error($sformatf("train %s round %0d: the channel never entered %s, so the stimulus was not produced",
                                   state_name(), 4 * pass + round, state_name()));
            break;
          end
          while (core_cycle < entry + delays[round]) env.board.core_cycles(1);
          state = power_state_at(core_cycle, state_cycle);
          if (state != ((mode == 0) ? LMC_ROW_PDE : LMC_ROW_SRE)) begin
            report_error($sformatf("train %s round %0d: the stack left %s before the request, last row commands%s",
                                   state_name(), 4 * pass + round, state_name(), recent_rows(8)));
            continue;
          end

          // Ask for training and wait for the grant
          request = core_cycle;
          env.stack.request_retrain();
          wait_ack(1'b1, GRANT_LIMIT, grant);
          if (grant < 0) begin
            string snapshot;
            phy_snapshot(snapshot);
            report_error($sformatf("train %s round %0d: request in cycle %0d not granted in %0d cycles, %s, last row commands%s",
                                   state_name(), 4 * pass + round, request, GRANT_LIMIT, snapshot, recent_rows(12)));
            hung = 1'b1;
            break;
          end

          // The stack is awake when it is handed over: its exit came between the request and the grant
          exit_op    = (mode == 0) ? LMC_ROW_PDX : LMC_ROW_SRX;
          exit_cycle = row_after(exit_op, request - 1);
          state      = power_state_at(grant, state_cycle);
          if (exit_cycle < 0 || exit_cycle >= grant || state == LMC_ROW_PDE || state == LMC_ROW_SRE) begin
            lmc_row_op_e last_op;
            last_op = lmc_row_op_e'(state);
            report_error($sformatf("train %s round %0d: retrain acknowledge in cycle %0d, request in %0d, last power command %s in %0d, %s in %0d",
                                   state_name(), 4 * pass + round, grant, request, last_op.name(), state_cycle,
                                   mode == 0 ? "PDX" : "SRX", exit_cycle));
          end
          if (mode == 0 && exit_cycle >= 0 && exit_cycle + longint'(env.cfg.active_timing().t_xp) > grant) begin
            report_error($sformatf("train %s round %0d: retrain acknowledge in cycle %0d, PDX in %0d, tXP %0d",
                                   state_name(), 4 * pass + round, grant, exit_cycle, env.cfg.active_timing().t_xp));
          end
          label = $sformatf("%s_%s_delay%0d", name, choose(pass == 0, "closed", "open"), delays[round]);
          report_figure({label, "_grant"}, grant - request,
                        $sformatf("cycles from the request to the acknowledge, %s %0d cycles after the request",
                                  mode == 0 ? "PDX" : "SRX", exit_cycle < 0 ? -1 : exit_cycle - request));

          // Training ends and the channel serves traffic again
          wait_ack(1'b0, RELEASE_LIMIT, handback);
          if (handback < 0) begin
            report_error($sformatf("train %s round %0d: acknowledge from cycle %0d still high after %0d cycles",
                                   state_name(), 4 * pass + round, grant, RELEASE_LIMIT));
            hung = 1'b1;
            break;
          end
          env.apb.expect_read(REG_INT_STATUS, INT_RETRAIN_DONE, INT_RETRAIN_DONE);
          env.apb.write(REG_INT_CLEAR, INT_RETRAIN_DONE);
          if (mode == 1) env.apb.write(REG_CTRL, 32'h0);
          note($sformatf("train %s round %0d: entry %0d, request %0d, %s %0d, grant %0d, handback %0d", state_name(),
                         4 * pass + round, entry, request, mode == 0 ? "PDX" : "SRX", exit_cycle, grant, handback));
          serve_probe(line_at(1, 5, 60 + 4 * pass + round, 3), $sformatf("after training round %0d", 4 * pass + round));
        end
      end
      if (mode == 1) env.apb.write(REG_CTRL, 32'h0);
      if (mode == 0 && !hung) race_power_down();
      env.finish();
    endtask
  endclass

  // Training requested in the cycles from a PDE to past its tCKE
  class test_train_pd_entry extends lmc_power_window_test;
    // Cycles from the PDE to the rise of the request at the controller, one round each. A request before the
    // PDE may keep it from being issued, so those offsets are left to the race rounds of train_pd.
    int offsets [8] = '{0, 1, 2, 3, 4, 5, 6, 8};

    function new(input string test_name, input bit test_merged);
      super.new(test_name, test_merged);
    endfunction

    // One training request at an offset from the predicted PDE, which moves the lead to the PDE it saw
    task attempt(input int offset, inout int lead, output int reached, output bit landed);
      longint      rd_cycle;
      longint      target;
      longint      request;
      longint      grant;
      longint      handback;
      longint      pde;
      longint      pdx;
      longint      state_cycle;
      int unsigned state;
      lmc_timing_t timing;
      timing  = env.cfg.active_timing();
      reached = 9999;
      landed  = 1'b0;
      env.wait_idle(20000);
      trigger_read(rd_cycle);
      if (rd_cycle < 0) return;

      // Call one cycle early, because the PHY model raises its request pin at the next edge
      target = rd_cycle + lead + offset - 1;
      while (core_cycle < target) env.board.core_cycles(1);
      request = core_cycle + 1;
      env.stack.request_retrain();
      wait_ack(1'b1, GRANT_LIMIT, grant);
      if (grant < 0) begin
        string snapshot;
        phy_snapshot(snapshot);
        report_error($sformatf("train power-down entry %0d: request in cycle %0d not granted in %0d cycles, %s, last row commands%s",
                               offset, request, GRANT_LIMIT, snapshot, recent_rows(12)));
        hung = 1'b1;
        return;
      end
      pde     = row_after(LMC_ROW_PDE, rd_cycle);
      landed  = pde >= 0 && pde <= grant;
      reached = landed ? int'(request - pde) : 9999;
      if (landed && pde < request) lead = int'(pde - rd_cycle);

      // Once a PDE has been issued, its exit comes after it and at least tXP before the acknowledge
      pdx   = landed ? row_after(LMC_ROW_PDX, pde) : -1;
      state = power_state_at(grant, state_cycle);
      note($sformatf("train power-down entry %0d: RD %0d, predicted PDE %0d, PDE %0d, request %0d (PDE %0d), PDX %0d, grant %0d",
                     offset, rd_cycle, rd_cycle + lead, pde, request, reached, pdx, grant));
      if (landed && (pdx < 0 || pdx + longint'(timing.t_xp) > grant || state == LMC_ROW_PDE)) begin
        report_error($sformatf("train power-down entry %0d: PDE in cycle %0d, request in %0d, PDX in %0d, retrain acknowledge in %0d, tXP %0d",
                               reached, pde, request, pdx, grant, timing.t_xp));
      end
      if (landed && reached == offset) begin
        report_figure($sformatf("%s_at_%s%0d_grant", name, choose(offset < 0, "m", ""), offset < 0 ? -offset : offset),
                      grant - request, $sformatf("cycles from the request to the acknowledge, PDX %0d cycles after the request",
                                                 pdx - request));
      end

      // Training ends and the channel serves traffic again
      wait_ack(1'b0, RELEASE_LIMIT, handback);
      if (handback < 0) begin
        report_error($sformatf("train power-down entry %0d: acknowledge from cycle %0d still high after %0d cycles", offset,
                               grant, RELEASE_LIMIT));
        hung = 1'b1;
        return;
      end
      env.apb.expect_read(REG_INT_STATUS, INT_RETRAIN_DONE, INT_RETRAIN_DONE);
      env.apb.write(REG_INT_CLEAR, INT_RETRAIN_DONE);
      serve_probe(line_at(1, 5, 100 + offset, 3), $sformatf("after training at PDE %0d", offset));
    endtask

    virtual task run();
      int lead;
      configure(4, merged);
      env.cfg.pd_enable = 1'b1;
      env.cfg.pd_idle   = PD_IDLE_TRAIN;
      env.cfg.page_idle = PD_IDLE_TRAIN / 4;

      // Refresh is off, so that the PDE comes exactly where the trigger read predicts it
      env.cfg.refresh = 1'b0;
      env.boot();
      env.axi.no_backpressure();
      trigger_line = line_at(0, 3, 77, 5);
      fork
        trace_power();
      join_none
      note($sformatf("train power-down entry: %s booted, refresh off", env.cfg.describe()));
      random_traffic(100, 16);
      env.wait_idle();

      // Measure the lead twice, keeping the second, which starts from power-down like the rounds
      pde_lead(lead);
      if (lead >= 0) pde_lead(lead);
      if (lead < 0) begin
        report_error("train power-down entry: no PDE after the trigger read, so the stimulus was not produced");
        env.finish();
        return;
      end
      note($sformatf("train power-down entry: PDE %0d cycles after the trigger read's RD", lead));

      // Retry each offset until the request meets the PDE exactly there
      foreach (offsets[round]) begin
        string seen;
        bit    hit;
        seen = "";
        hit  = 1'b0;
        for (int unsigned count = 0; count < WINDOW_ATTEMPTS && !hit && !hung; count++) begin
          int reached;
          bit landed;
          attempt(offsets[round], lead, reached, landed);
          seen = {seen, landed ? $sformatf(" %0d", reached) : " none"};
          hit  = landed && reached == offsets[round];
        end
        if (hung) break;
        note($sformatf("train power-down entry %0d: offsets reached%s", offsets[round], seen));
        if (!hit) begin
          report_error($sformatf("training request %0d cycles from PDE not produced in %0d attempts (reached%s)",
                                 offsets[round], WINDOW_ATTEMPTS, seen));
        end
      end
      env.finish();
    endtask
  endclass

  // Idle self-refresh entered at the quarter refresh interval with refresh owed, then left
  class test_sr_idle_debt extends lmc_power_window_test;
    int debt_history [DEBT_HISTORY][8];
    int entries_reached;
    int entry_lead;
    int debt_correction;

    function new(input string test_name, input bit test_merged);
      super.new(test_name, test_merged);
    endfunction

    function int unsigned debt_layers();
      return merged ? 1 : env.cfg.layers();
    endfunction

    // Keep the stack model's debt of every layer over the last cycles
    task sample_debt();
      forever begin
        env.board.core_negedge();
        for (int layer = 0; layer < int'(debt_layers()); layer++) begin
          debt_history[int'(core_cycle % DEBT_HISTORY)][layer] = env.stack.refresh_debt(layer);
        end
      end
    endtask

    // Highest debt of any layer in a window of cycles
    function int debt_peak(input longint first, input longint last);
      int peak;
      peak = -100;
      for (longint cycle = first; cycle <= last; cycle++) begin
        for (int layer = 0; layer < int'(debt_layers()); layer++) begin
          if (debt_history[int'(cycle % DEBT_HISTORY)][layer] > peak) begin
            peak = debt_history[int'(cycle % DEBT_HISTORY)][layer];
          end
        end
      end
      return peak;
    endfunction

    function int debt_now();
      int peak;
      peak = -100;
      for (int layer = 0; layer < int'(debt_layers()); layer++) begin
        if (env.stack.refresh_debt(layer) > peak) peak = env.stack.refresh_debt(layer);
      end
      return peak;
    endfunction

    // Change phy_temp_rate away from an interval boundary
    task set_rate(input logic [1:0] rate);
      while (env.stack.refresh_timer(0) < 3 || env.stack.refresh_timer(0) + 4 > env.stack.refresh_interval(0)) begin
        env.board.core_negedge();
      end
      env.stack.set_temp_rate(rate);
    endtask

    // Debt that the stack model will reach in a later cycle if no refresh is issued, and the cycles from the
    // last tick before that cycle
    function void debt_ahead(input longint cycle, output int debt, output int since_tick);
      longint tick;
      debt       = debt_now();
      tick       = longint'(core_cycle) + longint'(env.stack.refresh_interval(0) - env.stack.refresh_timer(0));
      since_tick = int'(cycle - core_cycle);
      while (tick <= cycle) begin
        debt++;
        since_tick = int'(cycle - tick);
        tick += DEBT_INTERVAL;
      end
    endfunction

    // Keep the channel awake until the last read leaves the idle timer to expire at a debt of 3 or 4, which
    // rises while the entry waits for the last tRFCpb
    task aim_last_read(output longint sent);
      longint last_read;
      int     debt;
      int     since_tick;
      sent      = -1;
      last_read = core_cycle;
      for (int unsigned waited = 0; waited < QUIET_LIMIT; waited++) begin
        debt_ahead(longint'(core_cycle) + SR_IDLE_DEBT + entry_lead, debt, since_tick);
        if (env.axi.idle() && core_cycle - last_read >= KEEP_AWAKE / 2 && debt + debt_correction inside {3, 4} &&
            since_tick >= 2 && since_tick + 2 <= int'(DEBT_INTERVAL)) begin
          sent = core_cycle;
          void'(env.line_read(trigger_line, 5));
          note($sformatf("refresh debt: last read in cycle %0d at a debt of %0d, aimed at a debt of %0d at the entry",
                         sent, debt_now(), debt + debt_correction));
          return;
        end
        if (core_cycle - last_read >= KEEP_AWAKE) begin
          void'(env.line_read(trigger_line, 5));
          last_read = core_cycle;
        end
        env.board.core_cycles(1);
      end
    endtask

    // Pull the debt in at the normal rate, then switch to the quarter interval and aim the last read
    task attempt(input int index);
      lmc_axi_txn  txn;
      lmc_timing_t timing;
      longint      sent;
      longint      last_read;
      longint      sre;
      longint      srx;
      longint      entry;
      longint      state_cycle;
      int unsigned state;
      int unsigned stay;
      int unsigned violations_before;
      int          entry_debt;
      int          sre_debt;
      int          exit_peak;
      string       label;
      timing = env.cfg.active_timing();
      env.wait_idle(20000);
      set_rate(2'd0);
      last_read = core_cycle;
      for (int unsigned waited = 0; waited < QUIET_LIMIT && debt_now() > PULLED_DEBT; waited++) begin
        if (core_cycle - last_read >= KEEP_AWAKE) begin
          void'(env.line_read(trigger_line, 5));
          last_read = core_cycle;
        end
        env.board.core_cycles(1);
      end
      note($sformatf("refresh debt entry %0d: debt %0d at the normal interval", index, debt_now()));
      set_rate(2'd2);
      aim_last_read(sent);
      if (sent < 0) begin
        report_error($sformatf("refresh debt entry %0d: no cycle found for the last read", index));
        return;
      end
      wait_row(LMC_ROW_SRE, sent, 4 * SR_IDLE_DEBT + 2000, sre);
      if (sre < 0) begin
        report_error($sformatf("refresh debt entry %0d: no SRE within %0d cycles of the read in cycle %0d, last row commands%s",
                               index, 4 * SR_IDLE_DEBT + 2000, sent, recent_rows(12)));
        return;
      end

      // Take the debt where the entry began, at the PDX that left power-down for it
      state = power_state_at(sre - 1, state_cycle);
      entry = (state == LMC_ROW_PDX && state_cycle > sent) ? state_cycle : sre;
      env.board.core_cycles(2);
      entry_debt = debt_peak(entry, entry);
      sre_debt   = debt_peak(sre + 1, sre + 1);
      label      = $sformatf("%s_entry%0d", name, index);
      note($sformatf("refresh debt entry %0d: last read %0d, entry from %s in %0d, SRE %0d, highest debt %0d at the entry and %0d at SRE",
                     index, sent, entry == sre ? "an awake channel" : "PDX", entry, sre, entry_debt, sre_debt));
      report_figure({label, "_debt_at_sre"}, sre_debt, "highest refresh debt of any layer held through self-refresh");
      if (entry_debt inside {4, 5} || sre_debt inside {4, 5}) entries_reached++;

      // Move the next aim by what this one missed
      entry_lead = int'(entry - sent) - int'(SR_IDLE_DEBT);
      if (!(sre_debt inside {4, 5})) debt_correction = debt_correction + sre_debt - 4;
      if (debt_correction > 5) debt_correction = 5;
      if (debt_correction < -5) debt_correction = -5;

      // Stay in self-refresh past several intervals, then wake the channel
      stay = 2 * timing.t_xs + ($urandom % (4 * DEBT_INTERVAL));
      while (core_cycle < sre + stay) env.board.core_cycles(1);
      if (power_state_at(core_cycle, state_cycle) != LMC_ROW_SRE) begin
        report_error($sformatf("refresh debt entry %0d: the stack left self-refresh before the wake read, last row commands%s",
                               index, recent_rows(8)));
        return;
      end
      violations_before = env.stack.violations();
      txn = env.line_read(line_at(1, 5, 40 + index, 7), 6);
      wait_row(LMC_ROW_SRX, sre, 2000, srx);
      if (srx < 0) begin
        report_error($sformatf("refresh debt entry %0d: no SRX within 2000 cycles of the wake read", index));
        hung = 1'b1;
        return;
      end

      // Watch the debt through tXS and the refreshes that follow it
      env.board.core_cycles(timing.t_xs + DEBT_WATCH);
      env.wait_done(txn, PROBE_LIMIT);
      exit_peak = debt_peak(srx, srx + timing.t_xs + DEBT_WATCH);
      note($sformatf("refresh debt entry %0d: SRX %0d, highest debt %0d in the %0d cycles after it, %0d stack model violations",
                     index, srx, exit_peak, timing.t_xs + DEBT_WATCH, env.stack.violations() - violations_before));
      measure({label, "_debt_after_srx"}, exit_peak, 8, 1'b1, $sformatf("SRE at a debt of %0d, tXS %0d", sre_debt,
                                                                       timing.t_xs));
    endtask

    virtual task run();
      longint commit_cycle;
      configure(4, merged);
      env.cfg.pd_enable  = 1'b1;
      env.cfg.pd_idle    = PD_IDLE_TRAIN;
      env.cfg.page_idle  = PD_IDLE_TRAIN / 4;
      env.cfg.int_enable = INT_COMMIT_DONE;
      env.boot();
      env.axi.no_backpressure();
      trigger_line    = line_at(0, 3, 77, 5);
      entry_lead      = ENTRY_LEAD;
      debt_correction = 0;
      fork
        trace_power();
        sample_debt();
      join_none

      // Turn on idle self-refresh
      write_shadow(REG_POWER, {6'd0, 10'(PD_IDLE_TRAIN), 14'd0, 2'b11});
      write_shadow(REG_SR_IDLE, 32'(SR_IDLE_DEBT));
      commit(commit_cycle);
      if (commit_cycle < 0) return;
      note($sformatf("refresh debt: %s booted, SR_IDLE %0d, PD_IDLE %0d", env.cfg.describe(), SR_IDLE_DEBT,
                     PD_IDLE_TRAIN));
      random_traffic(100, 16);
      env.wait_idle();

      // Enter and leave self-refresh until enough entries began at a debt of 4 or 5
      entries_reached = 0;
      for (int index = 0; index < int'(DEBT_ATTEMPTS) && entries_reached < int'(DEBT_ENTRIES) && !hung; index++) begin
        attempt(index);
      end
      note($sformatf("refresh debt: %0d idle self-refresh entries began at a debt of 4 or 5, %0d wanted", entries_reached,
                     DEBT_ENTRIES));
      if (entries_reached < int'(DEBT_ENTRIES)) begin
        report_error($sformatf("stimulus not produced: %0d of %0d idle self-refresh entries began at a debt of 4 or 5",
                               entries_reached, DEBT_ENTRIES));
      end
      env.finish();
    endtask
  endclass

  // COMMIT.GO of a timing-set switch written while a training runs
  class test_train_switch extends lmc_power_window_test;
    int offset;
    int observed_latency;

    function new(input string test_name, input bit test_merged, input int test_offset);
      super.new(test_name, test_merged);
      offset = test_offset;
    endfunction

    // Latest refresh command, or -1
    function longint last_refresh();
      for (int index = env.monitor.row_log.size() - 1; index >= 0; index--) begin
        if (env.monitor.row_log[index].op inside {LMC_ROW_REFPB, LMC_ROW_REFAB}) return env.monitor.row_log[index].cycle;
      end
      return -1;
    endfunction

    // Wait for the common refresh state, then for a random part of the APB clock period, so that the grant
    // meets every clock phase
    task quiet_point();
      int unsigned waited;
      bit          quiet;
      lmc_timing_t timing;
      timing = env.cfg.active_timing();
      quiet  = 1'b0;
      waited = 0;
      while (!quiet && waited < QUIET_LIMIT) begin
        longint latest;
        latest = last_refresh();
        quiet  = latest < 0 || longint'(core_cycle) > latest + longint'(timing.t_rfcpb) + 2;
        for (int unsigned layer = 0; layer < (merged ? 1 : env.cfg.layers()); layer++) begin
          if (env.stack.refresh_interval(layer) < env.stack.refresh_timer(layer) + TICK_MARGIN) begin
            quiet = 1'b0;
          end
        end
        if (!quiet) begin
          env.board.core_cycles(1);
          waited++;
        end
      end
      if (!quiet) note($sformatf("train switch: no quiet refresh state within %0d cycles, requesting anyway",
                                 QUIET_LIMIT));
      env.board.core_cycles($urandom % CLOCK_PHASES);
    endtask

    // Refresh commands in a window of cycles, for the attempt notes
    function string refreshes_between(input longint first, input longint last);
      string text;
      text = "";
      foreach (env.monitor.row_log[index]) begin
        if (env.monitor.row_log[index].cycle >= first && env.monitor.row_log[index].cycle <= last &&
            env.monitor.row_log[index].op inside {LMC_ROW_REFPB, LMC_ROW_REFAB}) begin
          text = {text, $sformatf(" %0d", env.monitor.row_log[index].cycle)};
        end
      end
      return (text == "") ? " none" : text;
    endfunction

    // Cycles from a training request to its acknowledge on the idle channel
    task grant_latency(output int latency);
      longint request;
      longint grant;
      longint handback;
      latency = -1;
      env.wait_idle(20000);
      quiet_point();
      request = core_cycle;
      env.stack.request_retrain();
      wait_ack(1'b1, GRANT_LIMIT, grant);
      if (grant < 0) return;
      wait_ack(1'b0, RELEASE_LIMIT, handback);
      if (handback < 0) return;
      latency = int'(grant - request);
      env.apb.write(REG_INT_CLEAR, INT_RETRAIN_DONE);
    endtask

    // One training with the GO write aimed at an offset from the acknowledge
    task attempt(input int unsigned to_set, input int latency, output int reached, output bit landed);
      lmc_switch_record_t record;
      lmc_timing_t        timing;
      longint             request;
      longint             grant;
      longint             handback;
      longint             start;
      longint             irq_cycle;
      longint             sres [$];
      int unsigned        bound;
      bit                 in_training;
      int unsigned        longest;
      string              snapshot;
      timing  = env.cfg.timing[to_set];
      bound   = max_ckesr() + timing.t_xs + SWITCH_BUDGET;
      landed  = 1'b0;
      reached = 9999;

      // Stage the switch on the idle channel
      env.wait_idle(20000);
      write_shadow(REG_TIMING_SEL, 32'(to_set));
      env.apb.expect_read(REG_STATUS, 32'h0, STATUS_COMMIT_PENDING);
      env.stack.expect_switch(to_set);

      // Request training and time the GO write from the grant, or from the predicted grant when the write is longer
      // than the offset, in which case the write may start before the request
      longest = 0;
      foreach (apb_latency[phase]) begin
        if (apb_latency[phase] > longest) longest = apb_latency[phase];
      end
      quiet_point();
      request  = core_cycle + PLAN_AHEAD;
      handback = -1;
      grant    = -1;
      fork
        begin
          while (core_cycle < request) env.board.core_cycles(1);
          env.stack.request_retrain();
        end
        begin
          if (offset > int'(longest) + 1) begin
            while (grant < 0 && longint'(core_cycle) - request < longint'(GRANT_LIMIT)) env.board.core_negedge();
            start = start_for(grant + offset, core_cycle + 1);
          end else begin
            start = start_for(request + latency + offset, core_cycle + 1);
          end
          go_start_cycle = start;
          timed_write(REG_COMMIT, 32'h1, start, go_done_cycle);
        end
        begin
          wait_ack(1'b1, GRANT_LIMIT, grant);
          if (grant >= 0) wait_ack(1'b0, RELEASE_LIMIT, handback);
        end
      join
      if (grant < 0 || handback < 0) begin
        phy_snapshot(snapshot);
        hung = 1'b1;
        report_error($sformatf("training requested in cycle %0d: acknowledge in %0d, handback in %0d, %s, last row commands%s",
                               request, grant, handback, snapshot, recent_rows(12)));
        return;
      end
      fork
        traffic_after(10, 12, 8);
      join_none
      observed_latency = int'(grant - request);
      reached     = int'(go_done_cycle - grant);
      in_training = go_done_cycle >= grant + GO_LEAD && go_done_cycle < handback + GO_LEAD;
      landed      = in_training && reached == offset;

      // A GO seen during training starts the switch only after it: no SRE from the request to the handback
      wait_switch(go_done_cycle, bound + HANG_MARGIN + int'(handback > go_done_cycle ? handback - go_done_cycle : 0),
                  irq_cycle);
      rows_between(LMC_ROW_SRE, request, handback, sres);
      if (in_training && sres.size() != 0) begin
        report_error($sformatf("GO done in cycle %0d during training from %0d to %0d: SRE in cycle %0d before training ended",
                               go_done_cycle, grant, handback, sres[0]));
      end
      note($sformatf("case %s: request %0d, grant %0d, GO written %0d to %0d (offset %0d), handback %0d, COMMIT_DONE %0d, refreshes from 48 cycles before the request%s",
                     name, request, grant, start, go_done_cycle, reached, handback, irq_cycle,
                     refreshes_between(request - 48, grant)));
      if (irq_cycle < 0) begin
        hung = 1'b1;
        phy_snapshot(snapshot);
        describe_stall();
        report_error($sformatf("switch to set %0d committed during training hung: no COMMIT_DONE %0d cycles after training ended, %s, last row commands%s",
                               to_set, bound + HANG_MARGIN, snapshot, recent_rows(12)));
        return;
      end
      env.apb.write(REG_INT_CLEAR, INT_RETRAIN_DONE);

      // Check the switch itself, timed from the end of training
      close_switch(to_set, request, handback + 1, record);
      if (in_training && record.sre >= 0 && record.sre <= handback) begin
        report_error($sformatf("switch SRE in cycle %0d, training released in %0d", record.sre, handback));
      end
      if (landed && record.sre >= 0) begin
        string label;
        label = $sformatf("%s_to_set%0d", name, to_set);
        report_figure({label, "_go_offset"}, reached,
                      $sformatf("GO done cycles after the acknowledge, released %0d cycles after it", handback - grant));
        report_figure({label, "_release_to_sre"}, record.sre - handback, "cycles from the end of training to SRE");
        report_figure({label, "_overhead"}, record.overhead,
                      "cycles beyond tCKESR and tXS from the end of training to the first access");
      end
      env.wait_idle(20000);
      env.check_debt();
    endtask

    virtual task run();
      int    latency;
      bit    hit;
      string seen;
      configure(4, merged);
      env.cfg.int_enable = INT_COMMIT_DONE;
      env.boot();
      env.axi.no_backpressure();
      trigger_line = line_at(0, 3, 77, 5);
      fork
        trace_power();
      join_none
      random_traffic(200, 32);
      learn_apb_latency();
      env.wait_idle();
      grant_latency(latency);
      if (latency < 0) begin
        report_error("training on the idle channel was not granted and released, so the window cannot be produced");
        env.finish();
        return;
      end
      note($sformatf("train switch: training granted %0d cycles after the request on the idle channel", latency));

      // Retry until the GO write lands on the wanted offset into training
      hit  = 1'b0;
      seen = "";
      for (int unsigned count = 0; count < ATTEMPTS && !hit && !hung; count++) begin
        int reached;
        bit landed;
        observed_latency = -1;
        attempt(env.cfg.active_set() ? 0 : 1, latency, reached, landed);
        seen = {seen, $sformatf(" %0d", reached)};
        hit  = landed;

        // Aim the next request from the grant latency just seen
        note($sformatf("case %s: attempt %0d reached %0d, grant %0d cycles after the request against %0d aimed", name,
                       count, reached, observed_latency, latency));
        if (observed_latency >= 0) latency = observed_latency;
      end
      note($sformatf("case %s: offsets reached%s, wanted %0d", name, seen, offset));
      if (!hit && !hung) begin
        report_error($sformatf("GO offset %0d into training not produced in %0d attempts (reached%s)", offset, ATTEMPTS,
                               seen));
      end
      env.finish();
    endtask
  endclass

  // pd_entry_{read,write}_{indep,merged}, train_{pd,pd_entry,sr_soft,sr_idle}_{indep,merged} and
  // train_switch_{indep,merged}_<offset>
  function automatic lmc_test lmc_power_window_test_factory(input string name);
    string rest;
    bit    merged;
    int    cut;
    cut = -1;
    for (int index = name.len() - 1; index > 0; index--) begin
      if (name[index] == "_") begin
        cut = index;
        break;
      end
    end
    case (name)
      "pd_entry_read_indep", "pd_entry_read_merged", "pd_entry_write_indep", "pd_entry_write_merged": begin
        test_pd_entry_window test;
        test = new(name, name.substr(name.len() - 6, name.len() - 1) == "merged",
                   name.substr(9, 13) == "write");
        return test;
      end
      "train_pd_entry_indep", "train_pd_entry_merged": begin
        test_train_pd_entry test;
        test = new(name, name.substr(name.len() - 6, name.len() - 1) == "merged");
        return test;
      end
      "refresh_debt_sr_idle_indep", "refresh_debt_sr_idle_merged": begin
        test_sr_idle_debt test;
        test = new(name, name.substr(name.len() - 6, name.len() - 1) == "merged");
        return test;
      end
      "train_pd_long_txp_indep", "train_pd_long_txp_merged": begin
        test_train_power_state test;
        test           = new(name, name.substr(name.len() - 6, name.len() - 1) == "merged", 0);
        test.long_exit = 1'b1;
        return test;
      end
      "train_pd_indep", "train_pd_merged", "train_sr_soft_indep", "train_sr_soft_merged", "train_sr_idle_indep",
      "train_sr_idle_merged": begin
        test_train_power_state test;
        int unsigned           mode;
        mode = (name.substr(6, 7) == "pd") ? 0 : (name.substr(9, 12) == "soft") ? 1 : 2;
        test = new(name, name.substr(name.len() - 6, name.len() - 1) == "merged", mode);
        return test;
      end
      default: begin
        test_train_switch test;
        if (cut < 0 || name.len() <= 13 || name.substr(0, 12) != "train_switch_") return null;
        rest = name.substr(13, cut - 1);
        if (rest != "indep" && rest != "merged") return null;
        merged = rest == "merged";
        test   = new(name, merged, name.substr(cut + 1, name.len() - 1).atoi());
        return test;
      end
    endcase
  endfunction

endpackage
