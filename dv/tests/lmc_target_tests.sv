// Loimaa-MC turnaround and switch target tests

package lmc_target_tests_pkg;
  import lmc_pkg::*;
  import lmc_tb_pkg::*;
  import lmc_test_base_pkg::*;
  import lmc_reconfig_tests_pkg::*;

  // Continuous bus slot of the first beat that a layer owns in a cycle, or -1 when it owns none there
  function automatic longint first_slot(input longint cycle, input int unsigned layer, input int unsigned layers,
                                        input int unsigned beats, input longint frame_anchor);
    longint frame_cycles;
    longint position;
    frame_cycles = longint'(((layers > 4) ? layers : 4) / beats);
    position     = (cycle - frame_anchor) % frame_cycles;
    if (position < 0) position += frame_cycles;
    for (int lane = 0; lane < int'(beats); lane++) begin
      if ((position * beats + lane) % layers == layer) return cycle * beats + lane;
    end
    return -1;
  endfunction

  // Last column command of one direction to a bank and column at or after a cycle
  function automatic longint command_cycle(lmc_env env, input bit write, input int unsigned layer,
                                           input int unsigned bank, input int unsigned col, input longint after);
    for (int index = env.monitor.col_log.size() - 1; index >= 0; index--) begin
      lmc_col_record_t record;
      record = env.monitor.col_log[index];
      if (record.cycle < after) break;
      if (record.write == write && record.layer == layer && record.bank == bank && record.col == col) begin
        return record.cycle;
      end
    end
    return -1;
  endfunction

  // Read burst placed exactly G_wr slots after a write burst, in 2, 4 and 8 independent layers
  //
  // WL is set one cycle short of RL, because with the default six-cycle difference a read presented
  // after a write always lands at least twelve slots behind it and the gap never binds.
  class test_turnaround_write_read_tight extends lmc_test;
    // Each layer pair and G_wr put the earliest legal read two or more cycles after the write and exactly
    // G_wr slots behind it, so that the gap and not the command order decides its cycle.
    virtual task run();
      run_layers(2, 1, 0, 4);
      run_layers(4, 1, 0, 2);
      run_layers(8, 0, 3, 2);
    endtask

    task run_layers(input int unsigned layers, input int unsigned write_layer, input int unsigned read_layer,
                    input longint gap);
      lmc_timing_t t;
      int unsigned beats;
      int unsigned write_first;
      int unsigned tight;
      longint      closest;
      configure(layers, 1'b0);
      env.cfg.refresh          = 1'b0;
      env.cfg.page_idle        = 255;
      env.cfg.timing[0].wl     = env.cfg.timing[0].rl - 1;
      env.cfg.timing[0].gap_wr = 4'(gap);
      env.boot();
      env.axi.no_backpressure();
      t     = env.cfg.active_timing();
      beats = env.cfg.beats_per_cycle();
      note($sformatf("tight turnaround: %s, RL %0d, WL %0d, G_wr %0d slots, writes to layer %0d, reads from layer %0d",
                     env.cfg.describe(), t.rl, t.wl, t.gap_wr, write_layer, read_layer));

      write_first = 0;
      tight       = 0;
      closest     = -1;
      for (int round = 0; round < 48; round++) begin
        lmc_axi_txn  write_txn;
        lmc_axi_txn  read_txn;
        longint      sent;
        longint      write_cycle;
        longint      read_cycle;
        longint      write_last;
        longint      read_slot;
        longint      earliest;
        longint      distance;
        int unsigned col;

        // Send the write, then the read a few cycles later
        col       = round % 64;
        sent      = core_cycle;
        write_txn = env.line_write(line_at(write_layer, 3, 21, col), random_line(), '1, 1);
        env.board.core_cycles(round % 12);
        read_txn = env.line_read(line_at(read_layer, 6, 33, col), 2);
        env.wait_done(write_txn);
        env.wait_done(read_txn);
        env.board.core_cycles(8);

        // Find both commands and skip rounds in which the read went first
        write_cycle = command_cycle(env, 1'b1, write_layer, 3, col, sent);
        read_cycle  = command_cycle(env, 1'b0, read_layer, 6, col, sent);
        if (write_cycle < 0 || read_cycle < 0) begin
          report_error($sformatf("round %0d: write command in cycle %0d, read command in cycle %0d", round,
                                 write_cycle, read_cycle));
          continue;
        end
        if (read_cycle < write_cycle) continue;
        write_first++;

        // Place both bursts by the slot model, and find the earliest read that the gap allows
        write_last = first_slot(write_cycle + t.wl, write_layer, layers, beats, env.monitor.frame_start_cycle);
        read_slot  = first_slot(read_cycle + t.rl, read_layer, layers, beats, env.monitor.frame_start_cycle);
        if (write_last < 0 || read_slot < 0) begin
          report_error($sformatf("round %0d: WR in cycle %0d or RD in cycle %0d has no slot of its layer", round,
                                 write_cycle, read_cycle));
          continue;
        end
        write_last += 3 * layers;
        distance    = read_slot - write_last - 1;
        earliest    = -1;
        for (longint cycle = write_cycle + 1; cycle <= read_cycle && earliest < 0; cycle++) begin
          longint slot;
          slot = first_slot(cycle + t.rl, read_layer, layers, beats, env.monitor.frame_start_cycle);
          if (slot >= 0 && slot - write_last - 1 >= gap) begin
            earliest = cycle;
            if (slot - write_last - 1 != gap) begin
              report_error($sformatf("stimulus: the earliest read after the write in cycle %0d leaves %0d slots, not G_wr",
                                     write_cycle, slot - write_last - 1));
            end
          end
        end
        if (distance < gap) begin
          report_error($sformatf("round %0d: read beat %0d slots after the last write beat, G_wr is %0d", round,
                                 distance, gap));
        end
        if (closest < 0 || distance < closest) closest = distance;
        tight += distance == gap;
      end

      note($sformatf("tight turnaround: %s, %0d of 48 rounds put the write first, %0d of them with the read exactly G_wr slots behind, closest %0d slots",
                     env.cfg.describe(), write_first, tight, closest));
      if (write_first == 0) begin
        report_error($sformatf("%s: the read went first in every round", env.cfg.describe()));
      end else if (tight == 0) begin
        report_error($sformatf("%s: no read burst started exactly G_wr = %0d slots after a write burst, closest %0d",
                               env.cfg.describe(), gap, closest));
      end
      env.finish();
    endtask
  endclass

  // Timing-set switch that keeps the rate, to set 1 at full rate and back
  class test_switch_same_rate extends lmc_reconfig_test;
    virtual task run();
      lmc_switch_record_t record;
      lmc_timing_t        slow;
      configure(4, 1'b0);

      // Give set 1 the full rate of set 0 and longer core timings
      slow           = env.cfg.timing[0];
      slow.t_rcd     = 7;
      slow.t_rp      = 7;
      slow.t_ras     = 14;
      slow.t_rc      = 21;
      slow.t_rrd_s   = 3;
      slow.t_rrd_l   = 4;
      slow.t_faw     = 14;
      slow.t_ccd_l   = 3;
      slow.t_rtp     = 4;
      slow.t_wr      = 7;
      slow.t_wtr_s   = 2;
      slow.t_wtr_l   = 4;
      slow.gap_rw    = 3;
      slow.gap_wr    = 3;
      slow.rl        = 14;
      slow.wl        = 8;
      slow.t_xs      = 100;
      slow.t_ckesr   = 6;
      env.cfg.timing[1]  = slow;
      env.cfg.int_enable = INT_COMMIT_DONE;
      env.boot();
      env.traffic.id_count     = 64;
      env.traffic.window_lines = 4096;
      start_traffic(64, 50);
      env.board.core_cycles(2000);

      // Switch to set 1 and back, each under 64 outstanding bursts
      switch_set(1, record);
      env.board.core_cycles(2500);
      switch_set(0, record);
      env.board.core_cycles(1500);
      stop_traffic();
      if (switches.size() != 2) begin
        report_error($sformatf("%0d of 2 switches completed", switches.size()));
      end else begin
        report_switches("switch_same_rate");
      end
      note($sformatf("traffic: %0d reads and %0d writes completed across both switches", env.axi.reads_done,
                     env.axi.writes_done));
      env.finish();
    endtask
  endclass

  // Switches at the quarter refresh interval, each committed while refresh is owed and the write
  // queue holds more than WR_HIGH_MARK entries
  class test_switch_owed_drain extends lmc_reconfig_test;
    localparam int unsigned ROUNDS = 4;

    // Mostly writes to two banks of each layer, so that row misses drain the write queue slowly
    virtual function lmc_axi_txn make_burst(input bit write);
      return line_burst(write, line_at($urandom % env.cfg.layers(), $urandom % 2, $urandom % 4096, $urandom % 64),
                        $urandom % 32);
    endfunction

    // Highest refresh debt of any layer in the stack model
    function int highest_debt();
      int debt;
      debt = -8;
      for (int layer = 0; layer < int'(env.cfg.layers()); layer++) begin
        if (env.stack.refresh_debt(layer) > debt) debt = env.stack.refresh_debt(layer);
      end
      return debt;
    endfunction

    virtual task run();
      lmc_switch_record_t record;
      int unsigned        met;
      configure(4, 1'b0);
      env.cfg.int_enable = INT_COMMIT_DONE;
      env.boot();
      env.stack.set_temp_rate(2'd2);
      start_traffic(96, 85);
      env.board.core_cycles(1500);

      met = 0;
      for (int round = 0; round < int'(ROUNDS); round++) begin
        logic [31:0] occupancy;
        longint      start;
        int          debt;

        // Wait for owed refresh and a write queue above the high watermark at once
        start = core_cycle;
        do begin
          env.apb.read(REG_WR_OCC, occupancy);
          debt = highest_debt();
        end while ((occupancy[6:0] <= env.cfg.wr_high_mark || debt < 1) && core_cycle - start < 4000);
        note($sformatf("round %0d: write queue holds %0d (high mark %0d), highest debt %0d before COMMIT.GO", round,
                       occupancy[6:0], env.cfg.wr_high_mark, debt));
        if (occupancy[6:0] <= env.cfg.wr_high_mark || debt < 1) begin
          report_error($sformatf("round %0d: no moment with refresh owed and the write queue above %0d in 4000 cycles",
                                 round, env.cfg.wr_high_mark));
          break;
        end
        met++;
        switch_set((round % 2) == 0 ? 1 : 0, record);
        if (switches.size() != met) break;
        env.check_debt();
        env.board.core_cycles(500 + $urandom % 300);
      end
      note($sformatf("%0d of %0d commits made with refresh owed and the write queue above the high watermark, %0d completed",
                     met, ROUNDS, switches.size()));

      // Stop here after a hung switch, because waiting for the queues to drain would only time out
      if (switches.size() != ROUNDS) begin
        traffic_stop = 1'b1;
        wait (traffic_done);
        return;
      end
      stop_traffic();
      report_switches("switch_owed_drain");
      env.stack.set_temp_rate(2'd0);
      env.finish();
    endtask
  endclass

  function automatic lmc_test lmc_target_test_factory(input string name);
    case (name)
      "slot_turnaround_write_read_tight": begin
        test_turnaround_write_read_tight test = new();
        return test;
      end
      "switch_same_rate": begin
        test_switch_same_rate test = new();
        return test;
      end
      "switch_refresh_owed_drain": begin
        test_switch_owed_drain test = new();
        return test;
      end
      default: return lmc_reconfig_test_factory(name);
    endcase
  endfunction

endpackage
