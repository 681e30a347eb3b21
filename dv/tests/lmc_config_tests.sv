// Loimaa-MC configuration and maintenance tests

package lmc_config_tests_pkg;
  import lmc_pkg::*;
  import lmc_tb_pkg::*;
  import lmc_test_base_pkg::*;

  // A command picked just before a commit can still reach the PHY a few cycles after it, so checks
  // of the new behaviour start this many cycles after the commit cycle.
  localparam int unsigned COMMIT_SLACK = 4;

  // PDE is presented once the idle count is reached and issued from the issue register a cycle later
  localparam int unsigned PDE_SLACK = 2;

  // Background traffic, commit and PHY log helpers
  class lmc_config_test extends lmc_test;
    bit     traffic_stop;
    bit     traffic_pause;
    bit     traffic_done;
    longint go_start_cycle;
    longint go_done_cycle;

    virtual function lmc_axi_txn make_burst(input bit write);
      return env.traffic.make(write);
    endfunction

    // Called at every negedge while a commit is awaited
    virtual function void commit_watch();
    endfunction

    // Called at the negedge in which the commit is first seen
    virtual function void commit_seen();
    endfunction

    task background_traffic(input int unsigned outstanding, input int unsigned write_percent);
      longint unsigned sent;
      sent = 0;
      while (!traffic_stop) begin
        if (traffic_pause || env.axi.reads_open + env.axi.writes_open >= outstanding) begin
          env.board.core_cycles(1);
          continue;
        end
        env.axi.send(make_burst(chance(write_percent)));
        sent++;
        if ((sent % 2000) == 0) begin
          note($sformatf("traffic: %0d bursts sent, %0d reads and %0d writes done", sent, env.axi.reads_done,
                         env.axi.writes_done));
        end
      end
      traffic_done = 1'b1;
    endtask

    task start_traffic(input int unsigned outstanding = 64, input int unsigned write_percent = 50);
      traffic_stop  = 1'b0;
      traffic_pause = 1'b0;
      traffic_done  = 1'b0;
      fork
        background_traffic(outstanding, write_percent);
      join_none
    endtask

    task stop_traffic();
      traffic_stop = 1'b1;
      wait (traffic_done);
      env.wait_idle();
    endtask

    // Wait until every burst handed to the master has finished its address and data handshakes
    task wait_requests_sent(input int unsigned limit = 5000);
      int unsigned waited;
      waited = 0;
      while ((env.axi.aw_queue.size() != 0 || env.axi.w_queue.size() != 0 || env.axi.ar_queue.size() != 0 ||
              env.axi.aw_current != null || env.axi.w_current != null || env.axi.ar_current != null) &&
             waited < limit) begin
        env.board.core_cycles(1);
        waited++;
      end
      if (waited >= limit) begin
        report_error($sformatf("AXI requests still not accepted after %0d cycles", limit));
      end
    endtask

    // Write COMMIT.GO and find the commit cycle from irq, which is enabled for COMMIT_DONE alone
    task commit(output longint commit_cycle, input int unsigned limit = 20000);
      commit_cycle = -1;
      if (env.board.irq()) begin
        report_error("irq high before COMMIT.GO");
      end
      env.apb.expect_read(REG_STATUS, 32'h0, STATUS_COMMIT_PENDING);
      go_start_cycle = core_cycle;
      go_done_cycle  = -1;
      fork
        begin
          env.apb.write(REG_COMMIT, 32'h1);
          go_done_cycle = core_cycle;
        end
        begin
          while (commit_cycle < 0 && core_cycle - go_start_cycle < limit) begin
            env.board.core_negedge();
            commit_watch();
            if (env.board.irq()) begin
              commit_cycle = core_cycle;
              commit_seen();
            end
          end
        end
      join
      if (commit_cycle < 0) begin
        report_error($sformatf("COMMIT_DONE not raised within %0d cycles of COMMIT.GO", limit));
        return;
      end
      note($sformatf("commit: GO written in cycles %0d to %0d, irq from cycle %0d", go_start_cycle, go_done_cycle,
                     commit_cycle));
      env.apb.expect_read(REG_INT_STATUS, INT_COMMIT_DONE, INT_COMMIT_DONE);
      env.apb.expect_read(REG_STATUS, 32'h0, STATUS_COMMIT_PENDING);
      env.apb.write(REG_INT_CLEAR, INT_COMMIT_DONE);
      env.board.core_cycles(4);
      if (env.board.irq()) begin
        report_error("irq still high after COMMIT_DONE was cleared");
      end
    endtask

    // Count the column commands in a window and those that left the row open
    function void column_counts(input longint first, input longint last, output int unsigned total,
                                output int unsigned kept_open);
      total     = 0;
      kept_open = 0;
      foreach (env.monitor.col_log[index]) begin
        if (env.monitor.col_log[index].cycle >= first && env.monitor.col_log[index].cycle <= last) begin
          total++;
          kept_open += !env.monitor.col_log[index].auto_pre;
        end
      end
    endfunction

    // Count row commands of one kind in a window, for one layer or (layer -1) for any
    function int unsigned row_count(input lmc_row_op_e op, input longint first, input longint last,
                                    input int layer = -1);
      int unsigned count;
      count = 0;
      foreach (env.monitor.row_log[index]) begin
        lmc_row_record_t record;
        record = env.monitor.row_log[index];
        if (record.op == op && record.cycle >= first && record.cycle <= last &&
            (layer < 0 || record.all_layers || int'(record.layer) == layer)) begin
          count++;
        end
      end
      return count;
    endfunction

    // Write one shadow register and check that it reads back as written
    task write_shadow(input logic [11:0] offset, input logic [31:0] value);
      env.apb.write(offset, value);
      env.apb.expect_read(offset, value);
    endtask

    // Last WR to a bank at or before a cycle, or -1
    function longint last_write(input int unsigned layer, input int unsigned bank, input longint last);
      for (int index = env.monitor.col_log.size() - 1; index >= 0; index--) begin
        lmc_col_record_t record;
        record = env.monitor.col_log[index];
        if (record.cycle > last) continue;
        if (record.write && record.layer == layer && record.bank == bank) return record.cycle;
        if (record.cycle < last - 2000) break;
      end
      return -1;
    endfunction

    function logic [31:0] sched_word(input lmc_config cfg);
      return {4'(cfg.qos_threshold), 4'(cfg.switch_after), 1'b0, 7'(cfg.wr_low_mark), 1'b0, 7'(cfg.wr_high_mark),
              7'd0, cfg.in_order};
    endfunction
  endclass

  // Scheduler, page, refresh and power fields changed by commits under traffic
  class test_commit_sched_fields extends lmc_config_test;
    bit          refresh_change;
    bit          refresh_enable;
    bit          refresh_all_bank;
    int unsigned open_lines [longint];
    lmc_axi_txn  ordered_reads [$];
    bit          ordered_phase;
    bit          stream_on;
    lmc_axi_txn  stream_reads [$];
    lmc_watch    stream_watches [$];

    longint      gap_first [$];
    longint      gap_last [$];
    string       forced_at [longint];

    // Run traffic in bursts with idle gaps, and note the gap cycles in which a refresh is forced
    task traffic_with_gaps(input int unsigned cycles, input int unsigned busy, input int unsigned gap);
      longint start;
      start = core_cycle;
      while (core_cycle - start < cycles) begin
        env.board.core_cycles(busy);
        traffic_pause = 1'b1;
        gap_first.push_back(core_cycle);
        repeat (gap) begin
          for (int layer = 0; layer < 4; layer++) begin
            if (env.stack.refresh_debt(layer) >= 5) begin
              forced_at[core_cycle] = $sformatf("%0d %0d %0d %0d", env.stack.refresh_debt(0),
                                                env.stack.refresh_debt(1), env.stack.refresh_debt(2),
                                                env.stack.refresh_debt(3));
            end
          end
          env.board.core_cycles(1);
        end
        gap_last.push_back(core_cycle);
        traffic_pause = 1'b0;
      end
    endtask

    // Find the cycle by which each gap must hold a PDE, and check that one came by then
    function int unsigned check_gaps(input longint first, input bit required);
      lmc_timing_t timing;
      int unsigned span;
      int unsigned entered;
      timing  = env.cfg.timing[0];
      span    = (3 * 4) / 4;
      entered = 0;
      foreach (gap_first[index]) begin
        longint      last_col;
        longint      lanes_free;
        longint      pde_cycle;
        longint      due;
        longint      busy_until;
        longint      refresh_cycle [$];
        longint      refresh_end [$];
        int unsigned run;
        int unsigned next_refresh;
        string       refresh_text;
        if (gap_first[index] < first) continue;

        // Find when the last burst left the data lanes
        last_col   = -1;
        lanes_free = gap_first[index];
        foreach (env.monitor.col_log[entry]) begin
          lmc_col_record_t record;
          record = env.monitor.col_log[entry];
          if (record.cycle >= first && record.cycle <= gap_last[index]) begin
            last_col   = record.cycle;
            lanes_free = record.cycle + (record.write ? timing.wl : timing.rl) + span + 1;
          end
        end

        // Collect the refreshes ahead of the PDE
        pde_cycle    = -1;
        refresh_text = "";
        foreach (env.monitor.row_log[entry]) begin
          lmc_row_record_t record;
          record = env.monitor.row_log[entry];
          if (record.cycle < gap_first[index] || record.cycle > gap_last[index] || pde_cycle >= 0) continue;
          if (record.op == LMC_ROW_PDE) begin
            pde_cycle = record.cycle;
          end else if (record.op == LMC_ROW_REFAB || record.op == LMC_ROW_REFPB) begin
            refresh_cycle.push_back(record.cycle);
            refresh_end.push_back(record.cycle + (record.op == LMC_ROW_REFAB ? timing.t_rfcab : timing.t_rfcpb));
            refresh_text = {refresh_text, $sformatf(" %0d/L%0d", record.cycle, record.layer)};
          end
        end

        // Walk the gap for the first cycle with PD_IDLE idle cycles behind it and PDE legal
        due          = -1;
        busy_until   = 0;
        run          = 0;
        next_refresh = 0;
        for (longint cycle = gap_first[index]; cycle <= gap_last[index]; cycle++) begin
          while (next_refresh < refresh_cycle.size() && refresh_cycle[next_refresh] <= cycle) begin
            if (refresh_end[next_refresh] > busy_until) begin
              busy_until = refresh_end[next_refresh];
            end
            next_refresh++;
          end
          // Judge each cycle by the forced state of the cycle before, in which its PDE was presented
          run = (cycle >= lanes_free && !forced_at.exists(cycle - 1)) ? run + 1 : 0;
          if (due < 0 && run >= env.cfg.pd_idle + 2 && cycle >= busy_until) begin
            due = cycle;
          end

          // Start again if a refresh is forced or issued before the PDE could be issued
          if (due >= 0 && cycle > due && (pde_cycle < 0 || pde_cycle > cycle) &&
              (forced_at.exists(cycle - 1) || cycle < busy_until)) begin
            due = -1;
          end
          if (due >= 0 && cycle >= due + PDE_SLACK) break;
        end
        note($sformatf("gap %0d: cycles %0d to %0d, last column command %0d, lanes free from %0d, refresh forced in %0d cycles (last %0d), refreshes%s, PDE due by %0d, PDE at %0d",
                       index, gap_first[index], gap_last[index], last_col, lanes_free,
                       forced_count(gap_first[index], gap_last[index]), last_forced(gap_first[index], pde_cycle < 0 ? gap_last[index] : pde_cycle),
                       refresh_text, due < 0 ? longint'(-1) : due + PDE_SLACK, pde_cycle));
        entered += pde_cycle >= 0;
        if (!required) continue;

        // Check the PDE against its due cycle
        if (pde_cycle >= 0 && forced_at.exists(pde_cycle - 1)) begin
          report_error($sformatf("PDE in gap %0d at cycle %0d while the model has a refresh forced (debts %s)", index,
                                 pde_cycle, forced_at[pde_cycle - 1]));
        end else if (due < 0 || due + PDE_SLACK > gap_last[index]) begin
          report_error($sformatf("gap %0d ends in cycle %0d before a PDE is due", index, gap_last[index]));
        end else if (pde_cycle < 0) begin
          report_error($sformatf("no PDE in gap %0d, due by cycle %0d", index, due + PDE_SLACK));
        end else if (pde_cycle > due + PDE_SLACK) begin
          report_error($sformatf("PDE in gap %0d at cycle %0d, due by cycle %0d", index, pde_cycle,
                                 due + PDE_SLACK));
        end
      end
      return entered;
    endfunction

    function longint last_forced(input longint first, input longint last);
      last_forced = -1;
      for (longint cycle = first; cycle <= last; cycle++) begin
        if (forced_at.exists(cycle)) last_forced = cycle;
      end
    endfunction

    function int unsigned forced_count(input longint first, input longint last);
      int unsigned count;
      count = 0;
      for (longint cycle = first; cycle <= last; cycle++) begin
        count += forced_at.exists(cycle);
      end
      return count;
    endfunction

    virtual function void commit_seen();
      if (refresh_change) begin
        env.stack.change_refresh(refresh_enable, refresh_all_bank);
        refresh_change = 1'b0;
      end
    endfunction

    // Keep 96 full-line writes open, with one read to a distant line every 200 cycles
    task write_stream();
      longint cycle;
      cycle = 0;
      while (stream_on) begin
        while (env.axi.writes_open < 96) begin
          void'(env.line_write($urandom % 4096, random_line(), '1, $urandom % 4));
        end
        if ((cycle % 200) == 100) begin
          longint      line_index;
          int unsigned layer;
          int unsigned bank;
          int unsigned row;
          int unsigned col;
          line_index = (longint'(1) << 20) + ($urandom % 65536);
          env.map.decode(line_index, layer, bank, row, col);
          stream_watches.push_back(env.monitor.watch(1'b0, layer, bank, row, col, -1));
          stream_reads.push_back(env.line_read(line_index, 8 + ($urandom % 4)));
        end
        env.board.core_cycles(1);
        cycle++;
      end
    endtask

    // Longest wait from AR to RD of the stream reads whose AR falls in a window
    function longint worst_wait(input longint first, input longint last, output int unsigned count);
      longint worst;
      worst = 0;
      count = 0;
      foreach (stream_reads[index]) begin
        if (stream_reads[index].request_cycle < first || stream_reads[index].request_cycle >= last) continue;
        count++;
        if (stream_watches[index].col_cycle < 0) begin
          report_error($sformatf("%s never reached the PHY", stream_reads[index].describe()));
        end else if (stream_watches[index].col_cycle - stream_reads[index].request_cycle > worst) begin
          worst = stream_watches[index].col_cycle - stream_reads[index].request_cycle;
        end
      end
      return worst;
    endfunction

    // Single-line reads to distinct lines over few rows, so that first-ready picks differ from age order
    virtual function lmc_axi_txn make_burst(input bit write);
      lmc_axi_txn txn;
      longint     line_index;
      if (!ordered_phase) begin
        return env.traffic.make(write);
      end
      do begin
        line_index = line_at($urandom % 4, $urandom % 4, 100 + $urandom % 2, $urandom % 64);
      end while (open_lines.exists(line_index) && !ordered_reads[open_lines[line_index]].done);
      txn       = new();
      txn.write = 1'b0;
      txn.id    = $urandom % 16;
      txn.addr  = line_index << 6;
      txn.len   = 0;
      txn.size  = 6;
      txn.burst = 1;
      txn.qos   = 0;
      open_lines[line_index] = ordered_reads.size();
      ordered_reads.push_back(txn);
      return txn;
    endfunction

    virtual task run();
      longint      commit_cycle;
      longint      phase_start;
      longint      phase_end;
      int unsigned total;
      int unsigned kept_open;
      int unsigned short_cap;

      // Short refresh interval, so the all-bank mode must refresh well within the run
      configure(4, 1'b0);
      env.cfg.int_enable       = INT_COMMIT_DONE;
      env.cfg.pd_idle          = 32;
      env.cfg.timing[0].t_refi = 520;
      short_cap                = 96;
      env.boot();
      env.traffic.window_lines = 512;
      env.traffic.hot_percent  = 25;
      start_traffic(64, 50);
      env.board.core_cycles(1500);

      // Closed page, all-bank refresh and power-down, written but not yet committed
      note("sched: shadow PAGE, REFRESH and POWER written under traffic");
      write_shadow(REG_PAGE, 32'd0);
      write_shadow(REG_REFRESH, 32'h3);
      write_shadow(REG_POWER, {6'd0, 10'(env.cfg.pd_idle), 14'd0, 2'b01});
      phase_start = core_cycle;
      traffic_with_gaps(3000, 1200, 400);
      phase_end = core_cycle;
      column_counts(phase_start, phase_end, total, kept_open);
      note($sformatf("sched: before the commit %0d column commands, %0d left the row open, %0d REFPB, %0d REFAB, %0d PDE",
                     total, kept_open, row_count(LMC_ROW_REFPB, phase_start, phase_end),
                     row_count(LMC_ROW_REFAB, phase_start, phase_end), env.monitor.row_ops[LMC_ROW_PDE]));
      if (total == 0 || kept_open == 0) begin
        report_error($sformatf("closed page in force before the commit: %0d of %0d column commands left the row open",
                               kept_open, total));
      end
      if (row_count(LMC_ROW_REFPB, phase_start, phase_end) == 0 ||
          row_count(LMC_ROW_REFAB, phase_start, phase_end) != 0) begin
        report_error("refresh mode changed before the commit");
      end
      if (env.monitor.row_ops[LMC_ROW_PDE] != 0) begin
        report_error("power-down entered before PD_ENABLE was committed");
      end

      // Commit, then closed page, REFAB only and power-down in the idle gaps
      refresh_change   = 1'b1;
      refresh_enable   = 1'b1;
      refresh_all_bank = 1'b1;
      commit(commit_cycle);
      phase_start = core_cycle;
      traffic_with_gaps(8000, 1200, 1600);
      phase_end = core_cycle;
      void'(check_gaps(commit_cycle, 1'b1));
      column_counts(commit_cycle + COMMIT_SLACK, phase_end, total, kept_open);
      note($sformatf("sched: after the commit %0d column commands, %0d left the row open, %0d REFPB, %0d REFAB, %0d PDE",
                     total, kept_open, row_count(LMC_ROW_REFPB, commit_cycle + COMMIT_SLACK, phase_end),
                     row_count(LMC_ROW_REFAB, commit_cycle, phase_end),
                     row_count(LMC_ROW_PDE, commit_cycle, phase_end)));
      if (total == 0 || kept_open != 0) begin
        report_error($sformatf("%0d of %0d column commands after the commit of PAGE_IDLE 0 left the row open",
                               kept_open, total));
      end
      if (row_count(LMC_ROW_REFPB, commit_cycle + COMMIT_SLACK, phase_end) != 0) begin
        report_error("REFPB after the commit of all-bank refresh");
      end
      for (int layer = 0; layer < 4; layer++) begin
        if (row_count(LMC_ROW_REFAB, commit_cycle, phase_end, layer) == 0) begin
          report_error($sformatf("no REFAB to layer %0d in %0d cycles of all-bank refresh", layer,
                                 phase_end - commit_cycle));
        end
      end
      if (row_count(LMC_ROW_PDE, commit_cycle, phase_end) == 0) begin
        report_error("no power-down in the idle gaps after PD_ENABLE was committed");
      end
      stop_traffic();
      env.wait_queues_empty();
      env.check_debt();

      // In-order issue and open page again, written but not yet committed
      note("sched: shadow SCHED.IN_ORDER and PAGE written under read traffic");
      ordered_phase = 1'b1;
      env.cfg.in_order = 1'b1;
      start_traffic(48, 0);
      env.board.core_cycles(300);
      write_shadow(REG_SCHED, sched_word(env.cfg));
      write_shadow(REG_PAGE, 32'(env.cfg.page_idle));
      phase_start = core_cycle;
      env.board.core_cycles(2500);
      phase_end = core_cycle;
      column_counts(phase_start, phase_end, total, kept_open);
      if (total == 0 || kept_open != 0) begin
        report_error($sformatf("open page in force before the commit: %0d of %0d column commands left the row open",
                               kept_open, total));
      end
      commit(commit_cycle);
      env.board.core_cycles(2500);
      phase_end = core_cycle;
      column_counts(commit_cycle + COMMIT_SLACK, phase_end, total, kept_open);
      note($sformatf("sched: after the second commit %0d column commands, %0d left the row open", total, kept_open));
      if (kept_open == 0) begin
        report_error("no column command left its row open after the commit of PAGE_IDLE 16");
      end
      stop_traffic();
      check_read_order(phase_start, go_start_cycle, commit_cycle + COMMIT_SLACK);

      // First-ready again, with refresh stopped so that no forced refresh delays a read
      note("sched: SCHED back to first-ready, REFRESH.ENABLE clear");
      ordered_phase    = 1'b0;
      env.cfg.in_order = 1'b0;
      write_shadow(REG_SCHED, sched_word(env.cfg));
      write_shadow(REG_REFRESH, 32'h2);
      refresh_change   = 1'b1;
      refresh_enable   = 1'b0;
      refresh_all_bank = 1'b1;
      commit(commit_cycle);

      // Shorter age cap, written and then committed under a saturating write stream
      env.axi.no_backpressure();
      stream_on = 1'b1;
      fork
        write_stream();
      join_none
      env.board.core_cycles(300);
      write_shadow(REG_AGE_CAP, 32'(short_cap));
      phase_start = core_cycle;
      env.board.core_cycles(5000);
      commit(commit_cycle);
      env.board.core_cycles(5000);
      stream_on = 1'b0;
      env.wait_idle();
      begin
        longint      worst_before;
        longint      worst_after;
        int unsigned count_before;
        int unsigned count_after;
        worst_before = worst_wait(phase_start, go_start_cycle, count_before);
        worst_after  = worst_wait(commit_cycle, core_cycle, count_after);
        note($sformatf("sched: worst read wait %0d cycles over %0d reads with AGE_CAP %0d, %0d over %0d reads after the commit of %0d",
                       worst_before, count_before, env.cfg.age_cap, worst_after, count_after, short_cap));
        if (worst_before <= short_cap + 64) begin
          report_error($sformatf("no read waited past %0d cycles before the commit of AGE_CAP %0d", short_cap + 64,
                                 short_cap));
        end
        if (count_after == 0 || worst_after > short_cap + 64) begin
          report_error($sformatf("a read waited %0d cycles after the commit of AGE_CAP %0d, bound %0d", worst_after,
                                 short_cap, short_cap + 64));
        end
      end
      env.finish();
    endtask

    // Compare the RD commands of the ordered reads with their AR order
    function void check_read_order(input longint shadow_cycle, input longint go_cycle, input longint in_order_cycle);
      longint      rd_cycle [];
      int          pending [longint][$];
      int unsigned inversions_before;
      int unsigned inversions_after;
      int unsigned unmatched;
      rd_cycle = new[ordered_reads.size()];
      foreach (rd_cycle[index]) begin
        rd_cycle[index] = -1;
        pending[ordered_reads[index].line_of(0)].push_back(index);
      end

      // Match every RD to the read of its line that was waiting
      unmatched = 0;
      foreach (env.monitor.col_log[entry]) begin
        lmc_col_record_t record;
        longint          line_index;
        bit              found;
        record = env.monitor.col_log[entry];
        if (record.write || record.cycle < ordered_reads[0].request_cycle) continue;
        line_index = line_at(record.layer, record.bank, record.row, record.col);
        found      = 1'b0;
        if (pending.exists(line_index)) begin
          foreach (pending[line_index][position]) begin
            int index;
            index = pending[line_index][position];
            if (ordered_reads[index].request_cycle >= 0 && ordered_reads[index].request_cycle < record.cycle) begin
              rd_cycle[index] = record.cycle;
              pending[line_index].delete(position);
              found = 1'b1;
              break;
            end
          end
        end
        unmatched += !found;
      end
      if (unmatched != 0) begin
        report_error($sformatf("%0d RD commands match no waiting read", unmatched));
      end

      // A younger read that issues before an older one is an inversion
      inversions_before = 0;
      inversions_after  = 0;
      foreach (ordered_reads[young]) begin
        if (rd_cycle[young] < 0) begin
          report_error($sformatf("%s never reached the PHY", ordered_reads[young].describe()));
          continue;
        end
        for (int old = 0; old < young; old++) begin
          if (ordered_reads[old].order < ordered_reads[young].order && rd_cycle[old] > rd_cycle[young]) begin
            if (rd_cycle[young] >= shadow_cycle && rd_cycle[young] < go_cycle) begin
              inversions_before++;
            end
            if (rd_cycle[young] >= in_order_cycle) begin
              inversions_after++;
              if (inversions_after <= 5) begin
                report_error($sformatf("in-order mode: read AR %0d issued in cycle %0d before older read AR %0d in cycle %0d",
                                       ordered_reads[young].order, rd_cycle[young], ordered_reads[old].order,
                                       rd_cycle[old]));
              end
            end
          end
        end
      end
      note($sformatf("sched: %0d ordered reads, %0d issued ahead of an older read before the commit, %0d after it",
                     ordered_reads.size(), inversions_before, inversions_after));
      if (inversions_before == 0) begin
        report_error("no read issued ahead of an older one before IN_ORDER was committed");
      end
    endfunction
  endclass

  // Address map committed under traffic
  //
  // The new map swaps three pairs of selects, so block X lands where the old map put block P(X). The
  // model keys every line by its place under the boot map, which makes data written under either map
  // readable at the right place. Only lines with P(X) = X are sent while the commit request crosses,
  // because either map may apply to them.
  class test_commit_addr_map extends lmc_config_test;
    lmc_map_model next_map;
    longint       pages [8];
    bit           watching;
    longint       hold_first;
    longint       address_ready_cycle;
    longint       data_ready_cycle;
    longint       switch_cycle;
    int unsigned  address_handshakes;
    int unsigned  data_handshakes;

    // Keep bursts inside a few 4 KB pages whose upper bits are drawn once
    virtual function lmc_axi_txn make_burst(input bit write);
      lmc_axi_txn txn;
      longint     page;
      txn       = env.traffic.make(write);
      page      = pages[$urandom % 8];
      txn.addr  = (page << 12) | (txn.addr & 64'hFFF);
      return txn;
    endfunction

    function longint fixed_line();
      longint line_index;
      line_index = (pages[$urandom % 8] << 6) | longint'($urandom % 64);
      line_index[2]  = line_index[0];
      line_index[11] = line_index[5];
      line_index[12] = line_index[6];
      return line_index;
    endfunction

    // Watch the port after the GO write. The new map applies from the first address ready or irq
    virtual function void commit_watch();
      bit address_ready;
      if (!watching) return;
      address_ready = env.axi.vif.awready || env.axi.vif.arready;
      if (go_done_cycle >= 0 && !env.board.irq()) begin
        if (hold_first < 0) hold_first = core_cycle;
        if (address_ready && address_ready_cycle < 0) address_ready_cycle = core_cycle;
        if (env.axi.vif.wready && data_ready_cycle < 0) data_ready_cycle = core_cycle;
        address_handshakes += (env.axi.vif.awvalid && env.axi.vif.awready) + (env.axi.vif.arvalid && env.axi.vif.arready);
        data_handshakes    += env.axi.vif.wvalid && env.axi.vif.wready;
      end
      if (switch_cycle < 0 && (env.board.irq() || (go_done_cycle >= 0 && address_ready))) begin
        switch_cycle = core_cycle;
        env.model.commit_map(next_map);
      end
    endfunction

    // Every line written before the commit must have its last write at the PHY by the commit
    function void check_drained(input longint commit_cycle);
      longint      last_wr [longint];
      int unsigned lines;
      int unsigned missing;
      foreach (env.monitor.col_log[index]) begin
        lmc_col_record_t record;
        record = env.monitor.col_log[index];
        if (record.write && record.cycle <= commit_cycle + COMMIT_SLACK) begin
          last_wr[env.map.encode(record.layer, record.bank, record.row, record.col)] = record.cycle;
        end
      end
      lines   = 0;
      missing = 0;
      foreach (env.model.lines[key]) begin
        lmc_line       history;
        lmc_line_event last;
        history = env.model.lines[key];
        last    = null;
        foreach (history.events[index]) begin
          if (!history.events[index].flip && history.events[index].has_data &&
              history.events[index].data_cycle < go_start_cycle) begin
            last = history.events[index];
          end
        end
        if (last == null || last.strb == '0) continue;
        lines++;
        if (!last_wr.exists(key) || last_wr[key] <= last.data_cycle) begin
          missing++;
          if (missing <= 5) begin
            report_error($sformatf("line 0x%0h written in cycle %0d had no WR at the PHY by the map commit in cycle %0d",
                                   key, last.data_cycle, commit_cycle));
          end
        end
      end
      note($sformatf("map: %0d lines written before the commit, %0d of them not written to the stack by then", lines,
                     missing));
    endfunction

    virtual task run();
      longint       commit_cycle;
      logic [31:0]  words [9];
      logic [31:0]  old_words [9];
      int unsigned  swap;
      lmc_axi_txn   txn;
      configure(4, 1'b0);
      env.cfg.int_enable = INT_COMMIT_DONE;
      env.boot();
      foreach (pages[index]) begin
        pages[index] = $urandom % 128;
      end
      env.traffic.window_lines   = 64;
      env.traffic.beyond_percent = 0;
      start_traffic(96, 50);
      env.board.core_cycles(2000);

      // Swap layer bit 0 with bank-group bit 0, bank bit 1 with column bit 5, column bit 0 with row bit 0
      next_map = new();
      next_map.standard(env.cfg);
      swap = next_map.layer_sel[0];
      next_map.layer_sel[0] = next_map.bank_sel[0];
      next_map.bank_sel[0]  = swap;
      swap = next_map.bank_sel[3];
      next_map.bank_sel[3]  = next_map.col_sel[5];
      next_map.col_sel[5]   = swap;
      swap = next_map.col_sel[0];
      next_map.col_sel[0]   = next_map.row_sel[0];
      next_map.row_sel[0]   = swap;
      if (next_map.encode(1, 0, 0, 0) != 4 || next_map.encode(0, 4, 0, 0) != 1 ||
          next_map.encode(0, 2, 0, 0) != 64'h800 || next_map.encode(0, 0, 0, 32) != 32 ||
          next_map.encode(0, 0, 1, 0) != 64 || next_map.encode(0, 0, 0, 1) != 64'h1000) begin
        report_error("the swapped map does not move the block bits the test expects");
      end
      env.map.register_words(old_words);
      next_map.register_words(words);
      note("map: new map written to the shadow registers under traffic");
      for (int index = 0; index < 9; index++) begin
        if (words[index] != old_words[index]) begin
          write_shadow(REG_MAP_CAPACITY + 12'(4 * index), words[index]);
        end
      end
      env.board.core_cycles(1500);

      // Let every handed-over request finish its handshakes, keeping many in the queues
      traffic_pause = 1'b1;
      wait_requests_sent();
      note($sformatf("map: commit with %0d reads and %0d writes open", env.axi.reads_open, env.axi.writes_open));
      if (env.axi.reads_open == 0) begin
        report_error("no read outstanding at the map commit");
      end
      env.axi.rready_percent = 0;
      hold_first          = -1;
      address_ready_cycle = -1;
      data_ready_cycle    = -1;
      switch_cycle        = -1;
      address_handshakes  = 0;
      data_handshakes     = 0;
      watching            = 1'b1;
      fork
        commit(commit_cycle);
        begin
          // Lines that both maps place alike, while the request crosses
          for (int index = 0; index < 6; index++) begin
            if (index % 2) begin
              void'(env.line_write(fixed_line(), random_line(), {$urandom, $urandom}, 1 + index));
            end else begin
              void'(env.line_read(fixed_line(), 1 + index));
            end
          end
          wait (go_done_cycle >= 0);
          env.axi.rready_percent = 80;

          // Anything from here on must wait for the new map
          for (int index = 0; index < 40; index++) begin
            env.axi.send(make_burst(chance(50)));
          end
        end
      join
      watching = 1'b0;
      if (commit_cycle < 0) begin
        report_error("the map commit never completed");
      end else begin
        note($sformatf("map: GO done in cycle %0d, irq in cycle %0d, first AWREADY or ARREADY in %0d, first WREADY in %0d",
                       go_done_cycle, commit_cycle, address_ready_cycle, data_ready_cycle));

        // Allow irq two cycles behind the commit cycle
        if (address_ready_cycle >= 0 && address_ready_cycle + 2 < commit_cycle) begin
          report_error($sformatf("AWREADY or ARREADY high in cycle %0d, before the map commit shown by irq in cycle %0d, %0d address handshakes meanwhile",
                                 address_ready_cycle, commit_cycle, address_handshakes));
        end

        // WREADY stays open under the hold, and early beats wait in the W buffer for their AW
        note($sformatf("map: %0d W beats accepted during the hold", data_handshakes));
        if (hold_first < 0 || commit_cycle <= hold_first) begin
          report_error("the commit took effect before the GO write completed, so the hold was not exercised");
        end
        check_drained(commit_cycle);
      end
      for (int index = 0; index < 9; index++) begin
        env.apb.expect_read(REG_MAP_CAPACITY + 12'(4 * index), words[index]);
      end

      // Traffic under the new map, then read every line of the pages back
      traffic_pause = 1'b0;
      env.board.core_cycles(4000);
      stop_traffic();
      foreach (pages[page]) begin
        for (int line_offset = 0; line_offset < 64; line_offset++) begin
          while (env.axi.reads_open >= 48) begin
            env.board.core_cycles(1);
          end
          txn = env.line_read((pages[page] << 6) | line_offset, $urandom % 16);
        end
      end
      env.finish();
    endtask
  endclass

  // Training requested by the PHY in the middle of traffic
  class test_phy_retrain extends lmc_config_test;
    virtual task run();
      longint request_cycle;
      longint grant_cycle;
      longint end_cycle;
      longint acts_before;
      longint worst_grant;
      int     rounds;
      logic [31:0] value;
      configure(4, 1'b0);
      env.cfg.pd_enable = 1'b1;
      env.cfg.pd_idle   = 32;
      env.boot();
      env.traffic.window_lines = 1024;
      env.traffic.hot_percent  = 20;
      start_traffic(96, 50);
      worst_grant = 0;
      rounds      = 5;
      for (int round = 0; round < rounds; round++) begin
        bit     training_seen;
        int     debt_peak;
        int     waited;
        longint acts_at_end;
        longint commands_at_end;

        // Last round starts from power-down
        if (round == rounds - 1) begin
          traffic_pause = 1'b1;
          waited = 0;
          while (!env.monitor.in_powerdown && waited < 3000) begin
            env.board.core_cycles(1);
            waited++;
          end
          if (!env.monitor.in_powerdown) begin
            report_error("channel did not power down before the last training request");
          end
        end else begin
          env.board.core_cycles(800 + $urandom % 1200);
        end

        // Request, and count activates from a few cycles later until the hand-back
        note($sformatf("retrain: request %0d with %0d reads and %0d writes open%s", round, env.axi.reads_open,
                       env.axi.writes_open, choose(env.monitor.in_powerdown, ", in power-down", "")));
        env.stack.request_retrain();
        request_cycle = core_cycle;
        env.board.core_cycles(COMMIT_SLACK + 1);
        acts_before = env.monitor.row_ops[LMC_ROW_ACT];
        waited = 0;
        while (!env.stack.retrain_acknowledged() && waited < 5000) begin
          env.board.core_negedge();
          waited++;
        end
        grant_cycle = core_cycle;
        if (!env.stack.retrain_acknowledged()) begin
          report_error($sformatf("training request %0d not granted in 5000 cycles", round));
          continue;
        end
        if (round == rounds - 1) begin
          traffic_pause = 1'b0;
        end

        // The status shows training while the stack is handed over
        training_seen = 1'b0;
        debt_peak     = -8;
        fork
          while (env.stack.retrain_acknowledged()) begin
            env.apb.read(REG_STATUS, value);
            training_seen |= (value & STATUS_TRAINING) != 0;
            if (env.stack.retrain_acknowledged()) begin
              env.apb.read(REG_REF_DEBT0, value);
              for (int layer = 0; layer < 4; layer++) begin
                if (int'($signed(value[layer*8 +: 5])) > debt_peak) debt_peak = int'($signed(value[layer*8 +: 5]));
              end
            end
          end
          begin
            while (env.stack.retrain_acknowledged()) begin
              env.board.core_negedge();
            end
            end_cycle       = core_cycle;
            acts_at_end     = env.monitor.row_ops[LMC_ROW_ACT];
            commands_at_end = env.monitor.reads + env.monitor.writes;
          end
        join
        if (acts_at_end != acts_before) begin
          report_error($sformatf("%0d ACT between the training request and the end of training",
                                 acts_at_end - acts_before));
        end
        if (!training_seen) begin
          report_error("STATUS.TRAINING never seen while training");
        end

        // Training is granted at debt 0 or below and is shorter than one refresh interval
        if (debt_peak > 1) begin
          report_error($sformatf("REF_DEBT0 shows a debt of %0d while training request %0d is granted", debt_peak,
                                 round));
        end
        env.apb.expect_read(REG_STATUS, 32'h0, STATUS_TRAINING);
        env.apb.expect_read(REG_INT_STATUS, INT_RETRAIN_DONE, INT_RETRAIN_DONE);
        env.apb.write(REG_INT_CLEAR, INT_RETRAIN_DONE);
        env.board.core_cycles(500);
        if (env.monitor.reads + env.monitor.writes == commands_at_end) begin
          report_error($sformatf("no column command in 500 cycles after training request %0d ended", round));
        end
        if (grant_cycle - request_cycle > worst_grant) worst_grant = grant_cycle - request_cycle;
        note($sformatf("retrain: request %0d granted after %0d cycles, handed back in cycle %0d", round,
                       grant_cycle - request_cycle, end_cycle));
      end
      if (env.stack.retrain_count_granted() != longint'(rounds)) begin
        report_error($sformatf("%0d training grants for %0d requests", env.stack.retrain_count_granted(), rounds));
      end
      env.board.core_cycles(1000);
      stop_traffic();
      note($sformatf("retrain: worst time from request to grant %0d cycles", worst_grant));
      env.finish();
    endtask
  endclass

  // Temperature refresh rate changed under traffic
  class test_refresh_temperature extends lmc_config_test;
    virtual task run();
      logic [1:0]  rates [8];
      int unsigned phase_cycles;
      rates        = '{2'd0, 2'd1, 2'd2, 2'd3, 2'd1, 2'd0, 2'd2, 2'd0};
      phase_cycles = 3000;
      configure(4, 1'b0);
      env.boot();
      env.traffic.window_lines = 1024;
      env.traffic.hot_percent  = 20;
      start_traffic(64, 50);
      env.board.core_cycles(1000);
      foreach (rates[phase]) begin
        int unsigned multiplier;
        int unsigned interval;
        int unsigned refreshes [4];
        longint      start;
        longint      stop;
        multiplier = (rates[phase] == 0) ? 1 : (rates[phase] == 1) ? 2 : 4;
        interval   = (env.cfg.timing[0].t_refi / 16) / multiplier;

        // Change the rate away from an interval boundary, where either rate may be sampled
        while (env.stack.refresh_timer(0) < 3 || env.stack.refresh_timer(0) + 4 > env.stack.refresh_interval(0)) begin
          env.board.core_negedge();
        end
        env.stack.set_temp_rate(rates[phase]);
        start = core_cycle;
        env.board.core_cycles(phase_cycles);
        stop = core_cycle;

        // Refreshes follow the rate within the debt range of 16, one interval begun at the old rate (up to
        // 4 at the fast rate) and one interval cut by each end of the phase
        for (int layer = 0; layer < 4; layer++) begin
          int expected;
          refreshes[layer] = row_count(LMC_ROW_REFPB, start, stop, layer);
          expected         = int'((stop - start) / interval);
          if (int'(refreshes[layer]) < expected - 22 || int'(refreshes[layer]) > expected + 22) begin
            report_error($sformatf("layer %0d got %0d REFPB in %0d cycles at rate %0d, expected %0d within the debt range",
                                   layer, refreshes[layer], stop - start, rates[phase], expected));
          end
        end
        note($sformatf("refresh: phy_temp_rate %0d, interval %0d, REFPB per layer %0d %0d %0d %0d in %0d cycles (%0d expected)",
                       rates[phase], interval, refreshes[0], refreshes[1], refreshes[2], refreshes[3], stop - start,
                       (stop - start) / interval));
        env.check_debt();
      end
      stop_traffic();
      env.finish();
    endtask
  endclass

  // REFRESH.ENABLE cleared while a layer owes a forced refresh, and set again after 2,000 cycles
  //
  // At the quarter refresh interval (20 cycles) and under single-line traffic, each round waits until one
  // layer's debt in the stack model reaches 5, 6 or 7, commits REFRESH.ENABLE 0, keeps the traffic running
  // and commits ENABLE 1 again. While ENABLE is clear the timers stand still and no layer at a debt of 4 or
  // less gets a refresh, and a layer at 5 or more gets REFPBs in pointer order until it is at 4. Reads to
  // many rows of the bank at the layer's refresh pointer and the two banks after it are kept queued, so that
  // a forced refresh finds requests near the age cap, and some rounds keep writes to the pointer bank coming
  // up to the second commit. After the timers have run again for a while, every round stops them once more
  // to compare REF_DEBT with the stack model while the debts stand still. The debt must never pass 8.
  class test_refresh_reenable extends lmc_config_test;
    localparam int unsigned ROUNDS       = 16;
    localparam int unsigned ATTEMPTS     = 24;
    localparam int unsigned OFF_CYCLES   = 2000;
    localparam int unsigned SETTLE       = 400;
    localparam int unsigned REACH_LIMIT  = 4000;
    localparam int unsigned WATCH_CYCLES = 300;
    localparam int unsigned LATE_LEFT    = 3;
    localparam int unsigned WRITE_LEAD   = 120;
    localparam int unsigned WRITE_GAP    = 6;
    localparam int unsigned WRITE_NEAR   = 24;
    localparam int unsigned OUTSTANDING  = 128;
    localparam int unsigned AGED_BANKS   = 3;
    localparam int unsigned AGED_READS   = 14;
    localparam int          FORCED_DEBT  = 5;

    // Refresh seen at the PHY while ENABLE is clear, judged once ENABLE 1 can no longer explain it
    typedef struct {
      longint      cycle;
      int unsigned op;
      int unsigned layer;
      int unsigned bank;
      int          debt;
      int unsigned pointer;
    } off_refresh_t;

    bit           refresh_change;
    bit           refresh_enable;
    bit           aging_on;
    int unsigned  focus;
    int           seen_debt;
    int unsigned  seen_left;
    string        seen_debts;
    int           peak [4];
    longint       peak_cycle [4];
    int unsigned  commit_latency;
    lmc_axi_txn   aged [16][$];
    longint       off_seen;
    longint       scanned;
    int           stop_debt [4];
    bit           doubtful [4];
    int unsigned  off_refreshes [4];
    off_refresh_t pending [$];
    int unsigned  refreshes_off;
    int unsigned  refresh_errors;
    int unsigned  compares;
    int unsigned  compares_doubtful;
    int unsigned  compare_errors;

    // Note where the timers stood when the stack model took the commit, and restart the peaks after it
    //
    // The model takes the commit a few cycles after the controller. When it stops the timers and a layer's
    // interval ended in those cycles, the controller may not have counted that rise, so the register of
    // that layer may read one below the model until the timers run again.
    virtual function void commit_seen();
      if (!refresh_change) return;
      env.stack.change_refresh(refresh_enable, 1'b0);
      refresh_change = 1'b0;
      seen_debt      = env.stack.refresh_debt(focus);
      seen_left      = env.stack.refresh_interval(focus) - env.stack.refresh_timer(focus);
      seen_debts     = "";
      foreach (peak[layer]) seen_debts = {seen_debts, $sformatf(" %0d", env.stack.refresh_debt(layer))};
      foreach (peak[layer]) begin
        peak[layer]       = env.stack.refresh_debt(layer);
        peak_cycle[layer] = core_cycle;
      end
      if (refresh_enable) begin
        off_seen = -1;
        pending.delete();
        return;
      end
      off_seen = core_cycle;
      foreach (stop_debt[layer]) begin
        stop_debt[layer]     = env.stack.refresh_debt(layer);
        doubtful[layer]      = env.stack.refresh_timer(layer) < COMMIT_SLACK;
        off_refreshes[layer] = 0;
      end
    endfunction

    // Keep the highest debt of every layer in the stack model
    task sample_debt();
      forever begin
        env.board.core_negedge();
        foreach (peak[layer]) begin
          if (env.stack.refresh_debt(layer) > peak[layer]) begin
            peak[layer]       = env.stack.refresh_debt(layer);
            peak_cycle[layer] = core_cycle;
          end
        end
      end
    endtask

    // Judge one refresh issued while ENABLE was clear
    function void judge_refresh(input off_refresh_t record);
      string problem;
      problem = "";
      if (record.op == int'(LMC_ROW_REFAB)) begin
        problem = "REFAB";
      end else if (record.debt < FORCED_DEBT) begin
        problem = $sformatf("REFPB at a debt of %0d", record.debt);
      end else if (record.bank != record.pointer) begin
        problem = $sformatf("REFPB to bank %0d with the pointer at bank %0d", record.bank, record.pointer);
      end
      if (problem == "") begin
        off_refreshes[record.layer]++;
        refreshes_off++;
        return;
      end
      refresh_errors++;
      report_error($sformatf("%s to layer %0d in cycle %0d while REFRESH.ENABLE is clear (ENABLE 0 seen in cycle %0d)",
                             problem, record.layer, record.cycle, off_seen));
    endfunction

    // Take every refresh from the PHY log with the model's debt and pointer before it
    //
    // A command picked before the ENABLE 0 commit can still reach the PHY after it, and the ENABLE 1
    // commit reaches the test after the controller, so refreshes in the first cycles after the first and
    // the last cycles before the second are not judged.
    task watch_refreshes();
      scanned = core_cycle;
      forever begin
        env.board.core_negedge();
        for (int index = env.monitor.row_log.size() - 1; index >= 0; index--) begin
          lmc_row_record_t row;
          off_refresh_t    record;
          row = env.monitor.row_log[index];
          if (row.cycle <= scanned) break;
          if (row.op != int'(LMC_ROW_REFPB) && row.op != int'(LMC_ROW_REFAB)) continue;
          if (off_seen < 0 || row.cycle <= off_seen + longint'(COMMIT_SLACK)) continue;
          for (int layer = 0; layer < 4; layer++) begin
            if (!row.all_layers && int'(row.layer) != layer) continue;
            record.cycle   = row.cycle;
            record.op      = row.op;
            record.layer   = layer;
            record.bank    = row.bank;
            record.debt    = env.stack.refresh_debt(layer) + int'(row.op == int'(LMC_ROW_REFPB));
            record.pointer = (env.stack.refresh_pointer(layer) + 15) % 16;
            pending.push_back(record);
          end
        end
        scanned = core_cycle - 1;
        while (pending.size() != 0 && pending[0].cycle + longint'(COMMIT_SLACK) < core_cycle) begin
          judge_refresh(pending.pop_front());
        end
      end
    endtask

    // Keep reads to fresh rows queued at the focus layer's pointer bank and the banks after it
    //
    // One bank serves one row per tRC, so each read waits for those ahead of it and the oldest ones come
    // near the age cap.
    task age_pointer_banks();
      forever begin
        int unsigned pointer;
        bit          sent;
        env.board.core_cycles(1);
        if (!aging_on) continue;
        pointer = env.monitor.refpb[focus] % 16;
        sent    = 1'b0;
        for (int unsigned offset = 0; offset < AGED_BANKS && !sent; offset++) begin
          int unsigned bank;
          bank = (pointer + offset) % 16;
          for (int index = aged[bank].size() - 1; index >= 0; index--) begin
            if (aged[bank][index].done) aged[bank].delete(index);
          end
          if (aged[bank].size() < AGED_READS) begin
            aged[bank].push_back(env.line_read(line_at(focus, bank, $urandom % 65536, $urandom % 64),
                                               $urandom % 256));
            sent = 1'b1;
          end
        end
      end
    endtask

    // Commit REFRESH with ENABLE as given, optionally so that the timers stop late in an interval
    task commit_refresh(input bit enable, input bit late, output longint commit_cycle);
      longint call;
      if (late) begin
        int unsigned interval;
        interval = env.stack.refresh_interval(focus);
        while ((env.stack.refresh_timer(focus) + commit_latency + LATE_LEFT) % interval != 0) begin
          env.board.core_cycles(1);
        end
      end
      refresh_change = 1'b1;
      refresh_enable = enable;
      call           = core_cycle;
      commit(commit_cycle);
      if (commit_cycle >= 0) commit_latency = int'(commit_cycle - call);
    endtask

    // Check that no layer still owes a forced refresh, since a debt of 5 or more is paid down to 4
    function void check_paid_down(input string when);
      string text;
      text = "";
      foreach (stop_debt[layer]) begin
        int debt;
        debt = env.stack.refresh_debt(layer);
        text = {text, $sformatf(" %0d->%0d (%0d REFPB)", stop_debt[layer], debt, off_refreshes[layer])};
        if (debt - int'(doubtful[layer]) >= FORCED_DEBT) begin
          refresh_errors++;
          report_error($sformatf("%s: layer %0d is still at a debt of %0d with ENABLE clear (%0d when the timers stopped), its forced refreshes are missing",
                                 when, layer, debt, stop_debt[layer]));
        end
      end
      note($sformatf("%s: debt per layer from the stop to now%s", when, text));
    endfunction

    // Read REF_DEBT0 and REF_DEBT1 while the debts stand still and compare them with the stack model
    task compare_held_debts(input string when);
      logic [31:0] words [2];
      int          start_debts [4];
      string       text;
      foreach (start_debts[layer]) start_debts[layer] = env.stack.refresh_debt(layer);
      env.apb.read(REG_REF_DEBT0, words[0]);
      env.apb.read(REG_REF_DEBT1, words[1]);
      text = "";
      for (int layer = 0; layer < 4; layer++) begin
        int register_debt;
        int model_debt;
        register_debt = int'($signed(words[0][layer * 8 +: 5]));
        model_debt    = env.stack.refresh_debt(layer);
        text          = {text, $sformatf(" %0d/%0d%s", register_debt, model_debt, choose(doubtful[layer], "?", ""))};
        compares++;
        compares_doubtful += doubtful[layer];
        if (model_debt != start_debts[layer]) begin
          compare_errors++;
          report_error($sformatf("%s: the stack model's debt of layer %0d moved from %0d to %0d during the REF_DEBT read with ENABLE clear",
                                 when, layer, start_debts[layer], model_debt));
        end else if (register_debt != model_debt && !(doubtful[layer] && register_debt == model_debt - 1)) begin
          compare_errors++;
          report_error($sformatf("%s: REF_DEBT of layer %0d is %0d, stack model has %0d%s", when, layer,
                                 register_debt, model_debt,
                                 choose(doubtful[layer], " (or one less, as an interval ended as ENABLE 0 landed)", "")));
        end
      end
      if (words[1] != 32'h0) begin
        compare_errors++;
        report_error($sformatf("%s: REF_DEBT1 is 0x%08h with four layers", when, words[1]));
      end
      note($sformatf("%s: REF_DEBT and the stack model's debt per layer%s%s", when, text,
                     choose(doubtful[0] || doubtful[1] || doubtful[2] || doubtful[3],
                            " (? where the model may be one ahead)", "")));
    endtask

    // Wait for a debt of at least the target on the focus layer
    task reach_target(input int target, output bit reached);
      reached = 1'b0;
      for (int unsigned waited = 0; waited < REACH_LIMIT && !reached; waited++) begin
        reached = env.stack.refresh_debt(focus) >= target;
        if (!reached) env.board.core_cycles(1);
      end
    endtask

    // Send a full-line write to the bank at the refresh pointer of the focus layer, to its open row if any
    function void pointer_write();
      int unsigned bank;
      int unsigned row;
      bank = env.monitor.refpb[focus] % 16;
      row  = env.monitor.row_open[focus][bank] ? env.monitor.open_row[focus][bank] : $urandom % 65536;
      void'(env.line_write(line_at(focus, bank, row, $urandom % 64), random_line(), '1, $urandom % 256));
    endfunction

    // First REFPB to a layer after a cycle, or -1
    function longint refresh_after(input int unsigned layer, input longint first);
      foreach (env.monitor.refreshes[index]) begin
        lmc_refresh_record_t record;
        record = env.monitor.refreshes[index];
        if (record.cycle > first && record.layer == layer && record.op == int'(LMC_ROW_REFPB)) return record.cycle;
      end
      return -1;
    endfunction

    virtual task run();
      int unsigned rounds;
      int unsigned attempts;
      int unsigned reached;
      int unsigned late_landed;
      int unsigned write_landed;
      int unsigned high_landed;
      int          highest;
      int          highest_round;
      longint      commit_cycle;
      configure(4, 1'b0);
      default_wait_limits();
      env.cfg.int_enable = INT_COMMIT_DONE;
      env.boot();
      check_wait_limits();
      env.apb.expect_read(REG_SCHED, SCHED_RESET);
      env.apb.expect_read(REG_REFRESH, 32'h1);
      if (!$value$plusargs("rounds=%d", rounds)) rounds = ROUNDS;
      off_seen = -1;

      // Quarter the refresh interval and keep the queues busy with full single lines over the capacity
      env.stack.set_temp_rate(2'd2);
      env.axi.no_backpressure();
      env.traffic.window_lines    = env.traffic.capacity_lines;
      env.traffic.id_count        = 256;
      env.traffic.narrow_percent  = 0;
      env.traffic.long_percent    = 0;
      env.traffic.wrap_percent    = 0;
      env.traffic.fixed_percent   = 0;
      env.traffic.partial_percent = 0;
      env.traffic.empty_percent   = 0;
      env.traffic.lock_percent    = 0;
      start_traffic(OUTSTANDING, 50);
      fork
        sample_debt();
        age_pointer_banks();
        watch_refreshes();
      join_none
      env.board.core_cycles(1000);

      // Time a commit that changes nothing, to aim the later ones
      write_shadow(REG_REFRESH, 32'h1);
      commit_refresh(1'b1, 1'b0, commit_cycle);
      note($sformatf("refresh enable: %s, phy_temp_rate 2, interval %0d cycles, %0d rounds, a commit lands %0d cycles after it is started",
                     env.cfg.describe(), env.stack.refresh_interval(0), rounds, commit_latency));

      // Run rounds until enough of them have reached their target
      reached       = 0;
      attempts      = 0;
      late_landed   = 0;
      write_landed  = 0;
      high_landed   = 0;
      highest       = -100;
      highest_round = -1;
      for (int round = 0; reached < rounds && round < int'(ATTEMPTS); round++) begin
        int          target;
        bit          late;
        bit          writes;
        bit          hit;
        longint      off_cycle;
        longint      on_cycle;
        longint      written;
        longint      refreshed;
        int unsigned bank;
        int          on_debt;
        int unsigned on_left;
        int          after;
        int          reached_debt;
        int          top;
        string       label;
        attempts++;
        target = 5 + round % 3;
        late   = (round % 2) == 1;
        writes = ((round / 2) % 2) == 1;
        focus  = round % 4;
        label  = $sformatf("refresh enable round %0d", round);

        // Age the pointer banks of the focus layer, then stop the timers once it owes the target
        write_shadow(REG_REFRESH, 32'h0);
        aging_on = 1'b1;
        env.board.core_cycles(AGED_READS * 24);
        reach_target(target, hit);
        if (!hit) begin
          note($sformatf("%s: layer %0d did not reach a debt of %0d in %0d cycles", label, focus, target,
                         REACH_LIMIT));
          aging_on = 1'b0;
          continue;
        end
        reached++;
        reached_debt = env.stack.refresh_debt(focus);
        commit_refresh(1'b0, late, off_cycle);
        if (off_cycle < 0) return;
        note($sformatf("%s: layer %0d owed %0d (target %0d), ENABLE 0 seen in cycle %0d with %0d cycles left in the interval, debts%s",
                       label, focus, reached_debt, target, off_cycle, seen_left, seen_debts));

        // Keep the traffic running with the timers stopped, and compare once the forced refreshes are done
        write_shadow(REG_REFRESH, 32'h1);
        env.board.core_cycles(OFF_CYCLES / 2);
        check_paid_down({label, ", timers stopped"});
        compare_held_debts({label, ", timers stopped"});
        while (core_cycle < off_cycle + longint'(OFF_CYCLES) - longint'(writes ? WRITE_LEAD : 0)) begin
          env.board.core_cycles(1);
        end
        if (writes) begin
          for (int unsigned step = 0; step < WRITE_LEAD / WRITE_GAP; step++) begin
            pointer_write();
            env.board.core_cycles(WRITE_GAP);
          end
        end
        check_paid_down({label, ", before ENABLE 1"});

        // Start the timers again, with writes to the pointer bank still coming in the rounds that have them
        bank = int'(env.monitor.refpb[focus] % 16);
        if (writes) begin
          fork
            commit_refresh(1'b1, 1'b0, on_cycle);
            while (refresh_change || !refresh_enable) begin
              pointer_write();
              env.board.core_cycles(WRITE_GAP);
            end
          join
        end else begin
          commit_refresh(1'b1, 1'b0, on_cycle);
        end
        if (on_cycle < 0) return;
        on_debt = seen_debt;
        on_left = seen_left;
        written = last_write(focus, bank, on_cycle);
        late_landed  += on_left <= LATE_LEFT + 2;
        high_landed  += stop_debt[focus] >= 6;
        write_landed += writes && written >= 0 && on_cycle - written <= longint'(WRITE_NEAR);

        // Watch every layer's debt after the timers start again
        env.board.core_cycles(WATCH_CYCLES);
        aging_on  = 1'b0;
        refreshed = refresh_after(focus, on_cycle);
        after     = -100;
        top       = 0;
        foreach (peak[index]) begin
          if (peak[index] > after) begin
            after = peak[index];
            top   = index;
          end
        end
        note($sformatf("%s: ENABLE 1 seen in cycle %0d with %0d cycles left, debts%s; pointer bank %0d of layer %0d with %0d aged reads queued, last written %s",
                       label, on_cycle, on_left, seen_debts, bank, focus, aged[bank].size(),
                       written < 0 ? "never" : $sformatf("in cycle %0d, %0d cycles before", written, on_cycle - written)));
        note($sformatf("%s: first REFPB to layer %0d in cycle %0d, %0d cycles after ENABLE 1; highest debt %0d, on layer %0d in cycle %0d",
                       label, focus, refreshed, refreshed - on_cycle, after, top, peak_cycle[top]));
        report_figure($sformatf("refresh_reenable_debt_round%0d", round), real'(after),
                      $sformatf("highest debt of any layer after ENABLE 1, on layer %0d; layer %0d stopped at %0d and restarted at %0d, %0d cycles left in the interval%s",
                                top, focus, stop_debt[focus], on_debt, on_left,
                                (writes && written >= 0) ?
                                $sformatf(", pointer bank written %0d cycles before", on_cycle - written) : ""));
        if (after > highest) begin
          highest       = after;
          highest_round = round;
        end

        // Stop the timers once more to compare REF_DEBT with the model after the round
        write_shadow(REG_REFRESH, 32'h0);
        commit_refresh(1'b0, 1'b0, off_cycle);
        if (off_cycle < 0) return;
        env.board.core_cycles(SETTLE);
        check_paid_down({label, ", after the round"});
        compare_held_debts({label, ", after the round"});
        write_shadow(REG_REFRESH, 32'h1);
        commit_refresh(1'b1, 1'b0, on_cycle);
        if (on_cycle < 0) return;
      end
      stop_traffic();

      // Judge the stimulus, the refreshes with ENABLE clear, the register and the highest debt
      note($sformatf("refresh enable: %0d of %0d rounds reached their target, %0d stopped the timers at a debt of 6 or more, %0d started them within %0d cycles of an interval end, %0d had a WR to the pointer bank within %0d cycles before ENABLE 1",
                     reached, attempts, high_landed, late_landed, LATE_LEFT + 2, write_landed, WRITE_NEAR));
      note($sformatf("refresh enable: %0d REFPB with ENABLE clear as expected, %0d refresh errors (a wrong refresh or a layer left at 5 or more); %0d REF_DEBT compares, %0d of them with the model possibly one ahead, %0d wrong",
                     refreshes_off, refresh_errors, compares, compares_doubtful, compare_errors));
      if (reached < 12) report_error($sformatf("stimulus: only %0d rounds reached their target debt", reached));
      if (late_landed < 2) report_error($sformatf("stimulus: only %0d rounds started the timers late in an interval",
                                                  late_landed));
      if (refreshes_off == 0) report_error("stimulus: no forced refresh was issued with ENABLE clear");
      report_figure("refresh_reenable_debt_refreshes_off", real'(refreshes_off),
                    $sformatf("REFPB with ENABLE clear as expected, %0d refresh errors", refresh_errors));
      report_figure("refresh_reenable_debt_register_mismatches", real'(compare_errors),
                    $sformatf("of %0d REF_DEBT compares with the timers stopped", compares));
      measure("refresh_reenable_debt_highest", real'(highest), 8.0, 1'b1,
              $sformatf("highest debt of any layer within %0d cycles of ENABLE 1, in round %0d", WATCH_CYCLES,
                        highest_round));
      env.stack.set_temp_rate(2'd0);
      env.finish();
    endtask
  endclass

  // Forced refreshes in a chain under write-heavy traffic
  //
  // Eight independent layers at timing set 1 and the quarter refresh interval (20 cycles) take random
  // full-line traffic with about 70 % writes and both queues kept full. Polite refreshes cannot keep up, so
  // every layer climbs to a forced debt again and again, and a forced refresh that follows another goes to
  // a bank that took writes shortly before. The stack model's debt must never pass 8. From a debt of 6 in
  // per-bank mode, while the pointer bank is closed for its refresh, the bank after the pointer must get no
  // ACT and no column command.
  class test_refresh_forced_chain extends lmc_config_test;
    localparam int unsigned CYCLES        = 40000;
    localparam int unsigned OUTSTANDING   = 128;
    localparam int unsigned WRITE_PERCENT = 70;
    localparam int unsigned WRITE_NEAR    = 40;
    localparam int          HOLD_DEBT     = 6;
    localparam int          SERVE_LIMIT   = 7;

    // The held bank is judged this many cycles after the hold starts, because the scheduler picks a
    // command two cycles before it issues and takes the hold from registered refresh flags
    localparam int unsigned HOLD_SLACK = 4;

    int          layers;
    int          peak [8];
    longint      peak_cycle [8];
    int unsigned rises [8][9];
    int          last_debt [8];
    longint      serve_end [8];
    bit          held [8];
    longint      held_since [8];
    int unsigned held_pointer [8];
    int unsigned held_spans;
    longint      held_cycles;
    int unsigned held_commands;
    int unsigned chained;
    int unsigned chained_written;
    longint      scanned;

    // Follow the debt, the serve window and the held bank of one layer after a cycle
    //
    // A refresh forced by the rise from 4 to 5 may serve requests for tRFCpb cycles while the debt is
    // below 7, and the hold of the next bank applies only once the pointer bank is being closed.
    function void follow_layer(input int unsigned layer, input longint cycle);
      int          debt;
      int unsigned pointer;
      bit          holding;
      debt    = env.stack.refresh_debt(layer);
      pointer = env.stack.refresh_pointer(layer);
      if (debt > last_debt[layer] && debt >= 5 && debt <= 8) rises[layer][debt]++;
      if (last_debt[layer] < 5 && debt >= 5) serve_end[layer] = cycle + longint'(env.cfg.active_timing().t_rfcpb);
      if (debt >= SERVE_LIMIT && serve_end[layer] > cycle) serve_end[layer] = cycle;
      if (debt > peak[layer]) begin
        peak[layer]       = debt;
        peak_cycle[layer] = cycle;
      end
      holding = debt >= HOLD_DEBT && cycle >= serve_end[layer];
      if (holding && (!held[layer] || pointer != held_pointer[layer])) begin
        held_since[layer]   = cycle;
        held_pointer[layer] = pointer;
        held_spans++;
      end
      held_cycles      += holding;
      held[layer]      = holding;
      last_debt[layer] = debt;
    endfunction

    // Judge one ACT or column command against the held bank of its layer
    function void judge_command(input string kind, input int unsigned layer, input int unsigned bank,
                                input longint cycle);
      if (!held[layer] || bank != (held_pointer[layer] + 1) % 16) return;
      if (cycle < held_since[layer] + longint'(HOLD_SLACK)) return;
      held_commands++;
      report_error($sformatf("%s to bank %0d of layer %0d in cycle %0d, the bank after the pointer, while bank %0d is closed for a forced refresh at a debt of %0d (held from cycle %0d)",
                             kind, bank, layer, cycle, held_pointer[layer], last_debt[layer], held_since[layer]));
    endfunction

    // Count a forced REFPB that follows another and went to a bank written shortly before
    function void note_refresh(input int unsigned layer, input int unsigned bank, input longint cycle);
      longint written;
      if (env.stack.refresh_debt(layer) + 1 < HOLD_DEBT) return;
      chained++;
      written = last_write(layer, bank, cycle - 1);
      if (written >= 0 && cycle - written <= longint'(WRITE_NEAR)) chained_written++;
    endfunction

    // Take the model's state and the PHY log every cycle
    task watch_layers();
      scanned = core_cycle;
      forever begin
        longint cycle;
        env.board.core_negedge();
        cycle = core_cycle - 1;
        for (int layer = 0; layer < layers; layer++) follow_layer(layer, cycle);
        for (int index = env.monitor.row_log.size() - 1; index >= 0; index--) begin
          lmc_row_record_t row;
          row = env.monitor.row_log[index];
          if (row.cycle <= scanned) break;
          if (row.op == int'(LMC_ROW_ACT)) judge_command("ACT", row.layer, row.bank, row.cycle);
          if (row.op == int'(LMC_ROW_REFPB)) note_refresh(row.layer, row.bank, row.cycle);
        end
        for (int index = env.monitor.col_log.size() - 1; index >= 0; index--) begin
          lmc_col_record_t column;
          column = env.monitor.col_log[index];
          if (column.cycle <= scanned) break;
          judge_command(choose(column.write, "WR", "RD"), column.layer, column.bank, column.cycle);
        end
        scanned = cycle;
      end
    endtask

    virtual task run();
      int unsigned cycles;
      longint      start;
      int          highest;
      int unsigned top;
      configure(8, 1'b0, 1'b1);
      default_wait_limits();
      env.cfg.int_enable = INT_COMMIT_DONE;
      env.boot();
      if (!$value$plusargs("cycles=%d", cycles)) cycles = CYCLES;
      layers = int'(env.cfg.layers());
      for (int layer = 0; layer < 8; layer++) begin
        peak[layer]       = env.stack.refresh_debt(layer);
        peak_cycle[layer] = core_cycle;
        last_debt[layer]  = peak[layer];
        serve_end[layer]  = -1;
        held[layer]       = 1'b0;
        for (int debt = 0; debt < 9; debt++) rises[layer][debt] = 0;
      end
      note($sformatf("forced chain: %s, set %0d, phy_temp_rate 2, %0d %% writes, %0d open, %0d cycles of traffic",
                     env.cfg.describe(), env.cfg.active_set(), WRITE_PERCENT, OUTSTANDING, cycles));

      // Quarter the refresh interval and keep both queues full with full lines over the capacity
      env.stack.set_temp_rate(2'd2);
      env.axi.no_backpressure();
      env.traffic.window_lines    = env.traffic.capacity_lines;
      env.traffic.id_count        = 256;
      env.traffic.narrow_percent  = 0;
      env.traffic.long_percent    = 0;
      env.traffic.wrap_percent    = 0;
      env.traffic.fixed_percent   = 0;
      env.traffic.partial_percent = 0;
      env.traffic.empty_percent   = 0;
      env.traffic.lock_percent    = 0;
      fork
        watch_layers();
      join_none
      start = core_cycle;
      start_traffic(OUTSTANDING, WRITE_PERCENT);

      // Report the debts as the traffic runs
      while (core_cycle < start + longint'(cycles)) begin
        string text;
        env.board.core_cycles(5000);
        text = "";
        for (int layer = 0; layer < layers; layer++) text = {text, $sformatf(" %0d", peak[layer])};
        note($sformatf("forced chain: cycle %0d, interval %0d cycles, highest debt per layer so far%s, %0d held spans, %0d forced REFPB in a chain",
                       core_cycle, env.stack.refresh_interval(0), text, held_spans, chained));
      end
      stop_traffic();

      // Report each layer and judge the stimulus, the held bank and the highest debt
      highest = -100;
      top     = 0;
      for (int layer = 0; layer < layers; layer++) begin
        report_figure($sformatf("refresh_debt_forced_chain_layer%0d", layer), real'(peak[layer]),
                      $sformatf("highest debt, first in cycle %0d; rises to 5, 6, 7 and 8: %0d %0d %0d %0d",
                                peak_cycle[layer], rises[layer][5], rises[layer][6], rises[layer][7],
                                rises[layer][8]));
        if (peak[layer] > highest) begin
          highest = peak[layer];
          top     = layer;
        end
      end
      note($sformatf("forced chain: %0d forced REFPB at a debt of 6 or more before it, %0d of them to a bank written within %0d cycles before",
                     chained, chained_written, WRITE_NEAR));
      note($sformatf("forced chain: %0d spans with the bank after the pointer held, %0d cycles in all, %0d ACT or column commands to a held bank",
                     held_spans, held_cycles, held_commands));
      if (chained == 0) report_error("stimulus: no forced REFPB followed another at a debt of 6 or more");
      report_figure("refresh_debt_forced_chain_chained", real'(chained),
                    $sformatf("forced REFPB at a debt of 6 or more, %0d to a bank written within %0d cycles",
                              chained_written, WRITE_NEAR));
      report_figure("refresh_debt_forced_chain_held_commands", real'(held_commands),
                    $sformatf("ACT or column commands to the bank after the pointer in %0d held spans",
                              held_spans));
      measure("refresh_debt_forced_chain_highest", real'(highest), 8.0, 1'b1,
              $sformatf("on layer %0d in cycle %0d", top, peak_cycle[top]));
      env.stack.set_temp_rate(2'd0);
      env.finish();
    endtask
  endclass

endpackage
