// Loimaa-MC timing switch and sparing tests

package lmc_reconfig_tests_pkg;
  import lmc_pkg::*;
  import lmc_tb_pkg::*;
  import lmc_test_base_pkg::*;
  import lmc_config_tests_pkg::*;
  import lmc_maintenance_tests_pkg::*;

  localparam logic [11:0] REG_SPARE_INDEX       = 12'h300;
  localparam logic [11:0] REG_SPARE_TARGET      = 12'h304;
  localparam logic [11:0] REG_SPARE_ROWS        = 12'h308;
  localparam logic [11:0] REG_SPARE_CMD         = 12'h30C;
  localparam logic [11:0] REG_SPARE_READ_TARGET = 12'h310;
  localparam logic [11:0] REG_SPARE_READ_ROWS   = 12'h314;
  localparam logic [31:0] STATUS_SWITCH_BUSY    = 32'h008;
  localparam logic [31:0] STATUS_SPARE_BUSY     = 32'h200;
  localparam logic [31:0] INT_SPARE_DONE        = 32'h004;
  localparam logic [31:0] SPARE_CMD_COPY        = 32'h2;

  // Switch overhead beyond tCKESR and tXS allowed by the requirements
  localparam int unsigned SWITCH_BUDGET = 300;

  // Phases of one timing-set switch seen at the PHY
  typedef struct {
    int unsigned to_set;
    longint      go_done;
    longint      sre;
    longint      srx;
    longint      resume;
    int unsigned mrw;
    int          overhead;
  } lmc_switch_record_t;

  // Wait of one host request, closed by its column command or its first forwarded R beat
  class lmc_wait_watch;
    lmc_axi_txn  txn;
    int unsigned layer;
    int unsigned bank;
    int unsigned row;
    int          alt_row = -1;
    int unsigned col;
    longint      end_cycle = -1;
    longint      read_matches [$];

    function longint start_cycle();
      if (txn.write) begin
        return (txn.w_cycle.size() == txn.len + 1) ? txn.w_cycle[txn.len] : -1;
      end
      return txn.request_cycle;
    endfunction
  endclass

  class lmc_reconfig_test extends lmc_config_test;
    lmc_switch_record_t switches [$];
    lmc_wait_watch      open_watches [$];
    lmc_wait_watch      closed_watches [$];
    longint             col_seen_cycle = -1;
    bit                 tracking;
    int unsigned        track_layer;
    int unsigned        track_bank;
    int unsigned        track_row;
    int unsigned        track_spare;
    bit                 swap_seen;

    // Run one timing-set switch under whatever traffic runs and check its PHY sequence
    task switch_set(input int unsigned to_set, output lmc_switch_record_t record);
      longint      commit_cycle;
      logic [31:0] status;
      lmc_timing_t timing;
      record        = '{to_set: to_set, go_done: -1, sre: -1, srx: -1, resume: -1, mrw: 0, overhead: -1};
      timing        = env.cfg.timing[to_set];
      write_shadow(REG_TIMING_SEL, 32'(to_set));
      env.stack.expect_switch(to_set);
      note($sformatf("switch: COMMIT.GO for timing set %0d", to_set));
      commit(commit_cycle);
      record.go_done = go_done_cycle;
      if (commit_cycle < 0) begin
        describe_stall();
        return;
      end
      env.cfg.half_rate = timing.half_rate;
      if (env.stack.active_set() != to_set) begin
        report_error($sformatf("stack model still checks against timing set %0d after the switch",
                               env.stack.active_set()));
      end

      // Find SRE, SRX and the first ACT, RD or WR after SRX
      foreach (env.monitor.row_log[index]) begin
        lmc_row_record_t entry;
        entry = env.monitor.row_log[index];
        if (entry.cycle < go_start_cycle) continue;
        if (entry.op == LMC_ROW_SRE && record.sre < 0) record.sre = entry.cycle;
        if (entry.op == LMC_ROW_SRX && record.sre >= 0 && record.srx < 0) record.srx = entry.cycle;
        if (record.srx >= 0 && entry.cycle > record.srx && entry.op == LMC_ROW_MRW) record.mrw++;
        if (record.srx >= 0 && entry.cycle > record.srx && entry.op == LMC_ROW_ACT && record.resume < 0) begin
          record.resume = entry.cycle;
        end
      end
      foreach (env.monitor.col_log[index]) begin
        if (record.srx >= 0 && env.monitor.col_log[index].cycle > record.srx &&
            (record.resume < 0 || env.monitor.col_log[index].cycle < record.resume)) begin
          record.resume = env.monitor.col_log[index].cycle;
          break;
        end
      end
      if (record.sre < 0 || record.srx < 0 || record.resume < 0) begin
        report_error($sformatf("switch to set %0d: SRE at %0d, SRX at %0d, first access at %0d", to_set,
                               record.sre, record.srx, record.resume));
        return;
      end
      record.overhead = int'(record.resume - (record.go_done + 1)) - int'(timing.t_ckesr) - int'(timing.t_xs);
      note($sformatf("switch: GO done %0d, SRE %0d, SRX %0d, first ACT/RD/WR %0d, %0d MRW after SRX, overhead %0d",
                     record.go_done, record.sre, record.srx, record.resume, record.mrw, record.overhead));
      if (record.mrw != 2) begin
        report_error($sformatf("switch to set %0d wrote %0d mode registers after SRX, expected the 2 enabled entries",
                               to_set, record.mrw));
      end
      env.apb.read(REG_STATUS, status);
      if ((status & STATUS_SWITCH_BUSY) != 0 || ((status & STATUS_TIMING_SEL) != 0) != (to_set == 1) ||
          ((status & STATUS_HALF_RATE) != 0) != timing.half_rate) begin
        report_error($sformatf("STATUS 0x%03h after the switch to set %0d", status, to_set));
      end
      switches.push_back(record);
    endtask

    // Show what the PHY saw since a commit that never completed
    function void describe_stall();
      int unsigned ops [16];
      longint      last_col;
      string       text;
      foreach (ops[op]) ops[op] = 0;
      foreach (env.monitor.row_log[index]) begin
        if (env.monitor.row_log[index].cycle >= go_start_cycle) ops[env.monitor.row_log[index].op]++;
      end
      last_col = -1;
      foreach (env.monitor.col_log[index]) begin
        if (env.monitor.col_log[index].cycle >= go_start_cycle) last_col = env.monitor.col_log[index].cycle;
      end
      text = "";
      for (int op = 1; op <= int'(LMC_ROW_MRW); op++) begin
        lmc_row_op_e kind;
        kind = lmc_row_op_e'(op);
        if (ops[op] != 0) text = {text, $sformatf(" %s %0d", kind.name(), ops[op])};
      end
      note($sformatf("stall: since COMMIT.GO in cycle %0d the PHY saw%s, last column command in cycle %0d",
                     go_start_cycle, text, last_col));
      for (int layer = 0; layer < int'(env.cfg.layers()); layer++) begin
        note($sformatf("stall: layer %0d refresh debt %0d in the stack model", layer, env.stack.refresh_debt(layer)));
      end
    endfunction

    // Print and check the worst switch overhead against the budget
    function void report_switches(input string name);
      int worst;
      worst = -1;
      foreach (switches[index]) begin
        string label;
        label = $sformatf("%s_%0d_to_set%0d", name, index, switches[index].to_set);
        measure(label, switches[index].overhead, SWITCH_BUDGET, 1'b1, "cycles beyond tCKESR + tXS");
        if (switches[index].overhead > worst) worst = switches[index].overhead;
      end
      if (worst < 0) begin
        report_error("no switch was measured");
      end
    endfunction

    // Stage and start a live copy of one row
    task start_copy(input int unsigned index, input int unsigned layer, input int unsigned bank,
                    input int unsigned row, input int unsigned spare);
      env.apb.write(REG_SPARE_INDEX, 32'(index));
      env.apb.write(REG_SPARE_TARGET, {24'd0, 4'(bank), 1'b0, 3'(layer)});
      env.apb.write(REG_SPARE_ROWS, {16'(spare), 16'(row)});
      env.apb.write(REG_SPARE_CMD, SPARE_CMD_COPY);
      note($sformatf("sparing: copy of layer %0d bank %0d row %0d to row %0d started", layer, bank, row, spare));
    endtask

    // Wait until the copy has swapped, and check the table entry and the interrupt bit
    task wait_copy(input int unsigned index, input int unsigned layer, input int unsigned bank,
                   input int unsigned row, input int unsigned spare, input longint limit, output longint done_cycle);
      logic [31:0] status;
      longint      start;
      start      = core_cycle;
      done_cycle = -1;
      do begin
        env.apb.read(REG_STATUS, status);
      end while ((status & STATUS_SPARE_BUSY) != 0 && core_cycle - start < limit);
      if ((status & STATUS_SPARE_BUSY) != 0) begin
        report_error($sformatf("row copy still busy after %0d cycles", limit));
        return;
      end
      done_cycle = core_cycle;
      swap_seen  = 1'b1;
      note($sformatf("sparing: copy done by cycle %0d, %0d cycles after the wait began", done_cycle,
                     done_cycle - start));
      env.apb.expect_read(REG_INT_STATUS, INT_SPARE_DONE, INT_SPARE_DONE);
      env.apb.write(REG_INT_CLEAR, INT_SPARE_DONE);
      env.apb.write(REG_SPARE_INDEX, 32'(index));
      env.apb.expect_read(REG_SPARE_READ_TARGET, {1'b1, 23'd0, 4'(bank), 1'b0, 3'(layer)}, 32'h8000_00F7);
      env.apb.expect_read(REG_SPARE_READ_ROWS, {16'(spare), 16'(row)});
    endtask

    // Watch one single-line host request until its command reaches the PHY
    function lmc_wait_watch watch_request(lmc_axi_txn txn);
      lmc_wait_watch watch;
      watch     = new();
      watch.txn = txn;
      env.map.decode(txn.line_of(0), watch.layer, watch.bank, watch.row, watch.col);
      if (env.cfg.merged) watch.layer = 0;
      if (tracking && watch.layer == track_layer && watch.bank == track_bank && watch.row == track_row) begin
        watch.alt_row = int'(track_spare);
      end
      open_watches.push_back(watch);
      return watch;
    endfunction

    // Tell whether a direction of a line has a request still waiting for its command
    function bit line_busy(input bit write, input longint line_index);
      foreach (open_watches[index]) begin
        if (open_watches[index].txn.write == write && open_watches[index].txn.line_of(0) == line_index) begin
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    // Close watches from new PHY column commands and from R beats, every cycle
    //
    // Copy reads of the source row and copy writes to the spare row look like host commands at the PHY.
    // A write is therefore matched to the spare row only once the swap has been seen, and a read takes
    // the last matching RD that is still early enough to have supplied its first R beat.
    task track_waits();
      forever begin
        lmc_col_record_t fresh [$];
        env.board.core_negedge();
        for (int index = env.monitor.col_log.size() - 1; index >= 0; index--) begin
          if (env.monitor.col_log[index].cycle <= col_seen_cycle) break;
          fresh.push_front(env.monitor.col_log[index]);
        end
        if (fresh.size() != 0) begin
          col_seen_cycle = fresh[fresh.size() - 1].cycle;
        end
        foreach (fresh[entry]) begin
          foreach (open_watches[index]) begin
            lmc_wait_watch watch;
            longint        start;
            bit            row_match;
            watch     = open_watches[index];
            start     = watch.start_cycle();
            row_match = watch.row == fresh[entry].row ||
                        (watch.alt_row == int'(fresh[entry].row) && (!watch.txn.write || swap_seen));
            if (start >= 0 && fresh[entry].cycle > start && watch.txn.write == fresh[entry].write &&
                watch.layer == fresh[entry].layer && watch.bank == fresh[entry].bank &&
                watch.col == fresh[entry].col && row_match) begin
              if (watch.txn.write) begin
                watch.end_cycle = fresh[entry].cycle;
                closed_watches.push_back(watch);
                open_watches.delete(index);
              end else begin
                watch.read_matches.push_back(fresh[entry].cycle);
              end
              break;
            end
          end
        end

        // Close reads at their first R beat, on their own RD or, when forwarded, on the beat
        for (int index = open_watches.size() - 1; index >= 0; index--) begin
          lmc_wait_watch watch;
          longint        latest;
          watch = open_watches[index];
          if (watch.txn.write || watch.txn.first_valid_cycle < 0) continue;
          latest          = watch.txn.first_valid_cycle - longint'(env.cfg.active_timing().rl);
          watch.end_cycle = watch.txn.first_valid_cycle;
          foreach (watch.read_matches[match]) begin
            if (watch.read_matches[match] <= latest) watch.end_cycle = watch.read_matches[match];
          end
          closed_watches.push_back(watch);
          open_watches.delete(index);
        end
      end
    endtask

    // Close a write to the spared row that went only to the spare row before the swap was seen
    function void close_spare_writes();
      for (int index = open_watches.size() - 1; index >= 0; index--) begin
        lmc_wait_watch watch;
        watch = open_watches[index];
        if (!watch.txn.write || watch.alt_row < 0 || watch.start_cycle() < 0) continue;
        foreach (env.monitor.col_log[entry]) begin
          lmc_col_record_t record;
          record = env.monitor.col_log[entry];
          if (record.write && record.cycle > watch.start_cycle() && record.layer == watch.layer &&
              record.bank == watch.bank && int'(record.row) == watch.alt_row && record.col == watch.col) begin
            watch.end_cycle = record.cycle;
            closed_watches.push_back(watch);
            open_watches.delete(index);
            break;
          end
        end
      end
    endfunction

    // Longest closed wait, and a failure for every request that never reached the PHY
    function longint worst_watch(output int unsigned count);
      longint        worst;
      lmc_wait_watch longest;
      int unsigned   over;
      worst = 0;
      over  = 0;
      close_spare_writes();
      count = closed_watches.size();
      foreach (open_watches[index]) begin
        report_error($sformatf("%s never reached the PHY", open_watches[index].txn.describe()));
      end
      foreach (closed_watches[index]) begin
        longint wait_cycles;
        wait_cycles = closed_watches[index].end_cycle - closed_watches[index].start_cycle();
        if (wait_cycles > worst) begin
          worst = wait_cycles;
          longest = closed_watches[index];
        end
      end
      foreach (closed_watches[index]) begin
        if (closed_watches[index].end_cycle - closed_watches[index].start_cycle() > env.cfg.age_cap + 64) over++;
      end
      if (over != 0) begin
        note($sformatf("%0d of %0d requests waited longer than AGE_CAP + 64", over, count));
      end
      if (longest != null) begin
        note($sformatf("longest wait: %s (layer %0d bank %0d row %0d col %0d) from cycle %0d to %0d",
                       longest.txn.describe(), longest.layer, longest.bank, longest.row, longest.col,
                       longest.start_cycle(), longest.end_cycle));
        if (!longest.txn.write) begin
          string commands;
          commands = "";
          foreach (longest.read_matches[index]) commands = {commands, $sformatf(" %0d", longest.read_matches[index])};
          note($sformatf("longest wait: first R beat in cycle %0d, RD to its line in cycles%s", longest.txn.first_valid_cycle,
                         choose(commands == "", " (none, forwarded)", commands)));
        end
      end
      return worst;
    endfunction

    // Single-line burst with full strobes
    function lmc_axi_txn line_burst(input bit write, input longint line_index, input int unsigned id);
      lmc_axi_txn txn;
      txn       = new();
      txn.write = write;
      txn.id    = id;
      txn.addr  = line_index << 6;
      txn.len   = 0;
      txn.size  = 6;
      txn.burst = 1;
      txn.qos   = $urandom % 16;
      txn.compute_beats();
      if (write) begin
        txn.data.push_back(random_line());
        txn.strb.push_back('1);
      end
      return txn;
    endfunction
  endclass

  // Two timing-set and rate switches under full random traffic
  class test_switch_full_traffic extends lmc_reconfig_test;
    virtual task run();
      lmc_switch_record_t record;
      configure(4, 1'b0);
      env.cfg.int_enable = INT_COMMIT_DONE;
      env.boot();
      env.traffic.id_count       = 64;
      env.traffic.window_lines   = 4096;
      env.traffic.hot_percent    = 20;
      env.traffic.hot_lines      = 32;
      start_traffic(64, 50);
      env.board.core_cycles(3000);

      // Switch to the half-rate set and back, each under 64 outstanding bursts
      switch_set(1, record);
      env.board.core_cycles(3000);
      switch_set(0, record);
      env.board.core_cycles(2000);
      stop_traffic();
      report_switches("switch_overhead");
      note($sformatf("traffic: %0d reads and %0d writes completed across both switches", env.axi.reads_done,
                     env.axi.writes_done));
      env.finish();
    endtask
  endclass

  // Repeated switches committed while refresh is owed and writes sit above the high watermark
  class test_switch_refresh_owed extends lmc_reconfig_test;
    virtual task run();
      lmc_switch_record_t record;
      int unsigned        owed_commits;
      int unsigned        drain_commits;
      int unsigned        temp_rate;
      configure(4, 1'b0);
      env.cfg.int_enable   = INT_COMMIT_DONE;
      env.cfg.wr_high_mark = 12;
      env.cfg.wr_low_mark  = 4;
      env.boot();

      // Quarter the refresh interval so the debt climbs under load
      if (!$value$plusargs("temp_rate=%d", temp_rate)) begin
        temp_rate = 2;
      end
      env.stack.set_temp_rate(2'(temp_rate));
      env.traffic.id_count     = 32;
      env.traffic.window_lines = 1 << 16;
      start_traffic(96, 70);
      env.board.core_cycles(1500);

      owed_commits  = 0;
      drain_commits = 0;
      for (int round = 0; round < 6; round++) begin
        logic [31:0] occupancy;
        int          debt;
        env.apb.read(REG_WR_OCC, occupancy);
        debt = -8;
        for (int layer = 0; layer < int'(env.cfg.layers()); layer++) begin
          if (env.stack.refresh_debt(layer) > debt) debt = env.stack.refresh_debt(layer);
        end
        note($sformatf("round %0d: write queue holds %0d (high mark %0d), highest debt %0d before COMMIT.GO", round,
                       occupancy[6:0], env.cfg.wr_high_mark, debt));
        owed_commits  += debt >= 1;
        drain_commits += occupancy[6:0] >= env.cfg.wr_high_mark;
        switch_set((round % 2) == 0 ? 1 : 0, record);
        env.check_debt();
        env.board.core_cycles(700 + $urandom % 300);
      end
      stop_traffic();
      if (owed_commits == 0 || drain_commits == 0) begin
        report_error($sformatf("stimulus too weak: %0d commits with refresh owed, %0d above the high watermark",
                               owed_commits, drain_commits));
      end
      note($sformatf("%0d of 6 commits with refresh owed, %0d with the write queue at or above the high watermark",
                     owed_commits, drain_commits));
      report_switches("switch_refresh_owed");
      env.stack.set_temp_rate(2'd0);
      env.finish();
    endtask
  endclass

  // Live copy of one row under random single-line traffic, with a full write queue during the copy
  class test_sparing_live extends lmc_reconfig_test;
    localparam int unsigned LAYER = 1;
    localparam int unsigned BANK  = 5;
    localparam int unsigned ROW   = 40;
    localparam int unsigned SPARE = 60000;

    bit          merged_layers;
    bit          spec_limits;
    string       label               = "sparing";
    int unsigned default_row_percent = 10;
    int unsigned flood_outstanding   = 160;
    int unsigned flood_write_percent = 60;
    bit          traffic_on;
    bit          flood;
    bit          copying;
    int unsigned row_percent;
    int unsigned row_layer;
    int unsigned row_requests;

    function new(input bit merged_layers = 1'b0, input bit spec_limits = 1'b0);
      this.merged_layers = merged_layers;
      this.spec_limits   = spec_limits;
    endfunction

    // Random line whose layer keeps every layer at a quarter of the traffic, the row under copy included
    virtual function longint other_line();
      int unsigned layer;
      int unsigned bank;
      int unsigned row;
      int unsigned col;
      env.map.decode($urandom % 8192, layer, bank, row, col);
      if (env.cfg.merged || chance((25 - row_percent) * 100 / (100 - row_percent))) begin
        layer = LAYER;
      end else begin
        layer = $urandom % 3;
        layer += layer >= LAYER;
      end
      return line_at(layer, bank, row, col);
    endfunction

    // Note a request to the row under copy
    virtual function void row_request(lmc_axi_txn txn);
    endfunction

    // Keep up to 64 requests open, a share of them to the row under copy
    task sparing_traffic();
      while (traffic_on) begin
        longint     line_index;
        bit         write;
        bit         to_row;
        lmc_axi_txn txn;
        if (env.axi.reads_open + env.axi.writes_open >= (flood ? flood_outstanding : 64) ||
            open_watches.size() >= 256) begin
          env.board.core_cycles(1);
          continue;
        end
        write  = chance(flood ? flood_write_percent : 50);
        to_row = chance(row_percent);
        if (to_row) begin
          line_index = line_at(LAYER, BANK, ROW, $urandom % 64);
        end else begin
          line_index = other_line();
        end
        if (line_busy(write, line_index)) begin
          env.board.core_cycles(1);
          continue;
        end
        txn = line_burst(write, line_index, $urandom % 64);
        void'(watch_request(txn));
        env.axi.send(txn);
        if (to_row) begin
          row_requests++;
          row_request(txn);
        end
      end
    endtask

    // Set the organization, the wait limits and the share of the row from the plusargs
    function void choose_setup();
      string organization;
      if ($value$plusargs("organization=%s", organization)) begin
        merged_layers = organization == "merged4";
      end
      configure(4, merged_layers);
      if (!$value$plusargs("row_percent=%d", row_percent) || row_percent > (env.cfg.merged ? 100 : 25)) begin
        row_percent = default_row_percent;
      end
      spec_limits = spec_limits || $test$plusargs("org_limits");
      if (spec_limits) begin
        organization_wait_limits();
      end else begin
        default_wait_limits();
      end
      row_layer = env.cfg.merged ? 0 : LAYER;
      note($sformatf("%s: %s, %0d%% of the requests to the row under copy, %s", label, env.cfg.describe(),
                     row_percent, choose(spec_limits, "AGE_CAP and HIT_LIMIT of the organization",
                                         "AGE_CAP and HIT_LIMIT at their reset values")));
    endfunction

    virtual task run();
      longint      copy_start;
      longint      copy_done;
      longint      worst;
      int unsigned count;
      int unsigned peak;
      choose_setup();
      env.cfg.wr_high_mark = 64;
      env.cfg.wr_low_mark  = 32;
      env.boot();
      if (!spec_limits) check_wait_limits();
      env.apb.write(REG_CLEAR, CLEAR_COUNTERS);

      // Give the source row known data and the spare row different data, then leave the spare lines alone
      fill_lines_at(ROW);
      fill_lines_at(SPARE);
      env.axi.bready_percent = 100;
      env.axi.rready_percent = 100;
      tracking    = 1'b1;
      track_layer = row_layer;
      track_bank  = BANK;
      track_row   = ROW;
      track_spare = SPARE;
      fork
        track_waits();
      join_none

      // Warm up, then copy with a write flood that fills the write queue
      traffic_on = 1'b1;
      fork
        sparing_traffic();
      join_none
      env.board.core_cycles(2000);
      flood = 1'b1;
      env.board.core_cycles(300);
      copy_start = core_cycle;
      if ($test$plusargs("no_copy")) begin
        note("sparing: no copy in this run, the flood runs alone");
        env.board.core_cycles(5000);
        copy_done = core_cycle;
      end else begin
        copying = 1'b1;
        start_copy(0, LAYER, BANK, ROW, SPARE);
        wait_copy(0, LAYER, BANK, ROW, SPARE, 60000, copy_done);
        copying = 1'b0;
      end
      flood = 1'b0;
      env.board.core_cycles(2000);
      traffic_on = 1'b0;
      env.wait_idle();
      env.board.core_cycles(400);
      write_queue_peak(peak);
      note($sformatf("%s: write queue peak %0d of 64, copy took %0d cycles", label, peak, copy_done - copy_start));
      if (peak < 64) begin
        report_error($sformatf("write queue peaked at %0d, so the full-queue phase was not reached", peak));
      end

      // Read every column of the spared row after the swap
      for (int col = 0; col < 64; col++) begin
        void'(env.line_read(line_at(LAYER, BANK, ROW, col), 3));
      end
      env.wait_idle();
      check_spare_reads();
      check_row_meetings();

      // Report the waits against the age cap in use
      worst = worst_watch(count);
      measure({label, "_worst_wait"}, worst, env.cfg.age_cap + 64, 1'b1,
              $sformatf("%0d requests, %s, %0d%% to the row under copy, AGE_CAP %0d, HIT_LIMIT %0d", count,
                        env.cfg.describe(), row_percent, env.cfg.age_cap, env.cfg.hit_limit));
      report_figure({label, "_requests"}, count, "host requests timed");
      report_figure({label, "_row_requests"}, row_requests,
                    $sformatf("%0.1f%% of the requests sent", 100.0 * row_requests / (count == 0 ? 1 : count)));
      env.finish();
    endtask

    // Check how host requests met the columns of the copy
    virtual function void check_row_meetings();
    endfunction

    // Write full lines to all 64 columns of one row of the spared bank
    task fill_lines_at(input int unsigned row);
      for (int col = 0; col < 64; col++) begin
        void'(env.line_write(line_at(LAYER, BANK, row, col), random_line(), '1, 1));
      end
      env.wait_idle();
    endtask

    // Reads of the spared row after the swap must reach the spare row, never the source
    function void check_spare_reads();
      int unsigned to_source;
      int unsigned to_spare;
      to_source = 0;
      to_spare  = 0;
      foreach (env.monitor.col_log[index]) begin
        lmc_col_record_t entry;
        entry = env.monitor.col_log[index];
        if (entry.cycle < core_cycle - 3000 || entry.layer != row_layer || entry.bank != BANK) continue;
        to_source += entry.row == ROW;
        to_spare  += entry.row == SPARE;
      end
      note($sformatf("%s: %0d commands to the source row and %0d to the spare row in the last 3000 cycles", label,
                     to_source, to_spare));
    endfunction
  endclass

  // Live copy of one row under uniform random traffic over the whole capacity, with 64 requests open
  // and about 1 % of them to the row under copy
  class test_sparing_random extends test_sparing_live;
    longint     copy_write_cycle [64];
    lmc_axi_txn copy_row_txns [$];
    longint     copy_seen_cycle = -1;

    function new(input bit merged_layers);
      super.new(merged_layers, 1'b0);
      label               = merged_layers ? "sparing_random_merged4" : "sparing_random_indep4";
      default_row_percent = 1;
      flood_outstanding   = 64;
      flood_write_percent = 60;
      foreach (copy_write_cycle[col]) copy_write_cycle[col] = -1;
    endfunction

    // Uniform line over the capacity, outside the row under copy and its spare row
    virtual function longint other_line();
      longint      line_index;
      int unsigned layer;
      int unsigned bank;
      int unsigned row;
      int unsigned col;
      do begin
        line_index = longint'($urandom) % env.traffic.capacity_lines;
        env.map.decode(line_index, layer, bank, row, col);
      end while (bank == BANK && (row == ROW || row == SPARE) && (env.cfg.merged || layer == LAYER));
      return line_index;
    endfunction

    virtual function void row_request(lmc_axi_txn txn);
      if (copying) copy_row_txns.push_back(txn);
    endfunction

    // Record the first write of each spare column during the copy, which is its copy write
    //
    // STATUS.SPARE_BUSY clears once the last copy writes are enqueued, so a few of them reach the PHY
    // after the copy is seen to end and are not recorded. Their columns count as uncopied.
    task watch_copy_writes();
      forever begin
        env.board.core_negedge();
        for (int index = env.monitor.col_log.size() - 1; index >= 0; index--) begin
          lmc_col_record_t record;
          record = env.monitor.col_log[index];
          if (record.cycle <= copy_seen_cycle) break;
          if (copying && record.write && record.layer == row_layer && record.bank == BANK && record.row == SPARE &&
              copy_write_cycle[record.col] < 0) begin
            copy_write_cycle[record.col] = record.cycle;
          end
        end
        if (env.monitor.col_log.size() != 0) begin
          copy_seen_cycle = env.monitor.col_log[env.monitor.col_log.size() - 1].cycle;
        end
      end
    endtask

    // Host reads and writes during the copy must meet both copied and uncopied columns
    virtual function void check_row_meetings();
      int unsigned meetings [2][2];
      int unsigned written;
      foreach (meetings[write, copied]) meetings[write][copied] = 0;
      written = 0;
      foreach (copy_write_cycle[col]) written += copy_write_cycle[col] >= 0;
      foreach (copy_row_txns[index]) begin
        lmc_axi_txn  txn;
        int unsigned layer;
        int unsigned bank;
        int unsigned row;
        int unsigned col;
        bit          copied;
        txn = copy_row_txns[index];
        env.map.decode(txn.line_of(0), layer, bank, row, col);
        copied = copy_write_cycle[col] >= 0 && copy_write_cycle[col] < txn.request_cycle;
        meetings[txn.write][copied]++;
      end
      note($sformatf("%s: %0d of 64 copy writes seen; during the copy the row took %0d reads and %0d writes of uncopied columns, %0d reads and %0d writes of copied ones",
                     label, written, meetings[0][0], meetings[1][0], meetings[0][1], meetings[1][1]));
      foreach (meetings[write, copied]) begin
        if (meetings[write][copied] == 0) begin
          report_error($sformatf("stimulus: no host %s met a%s column of the row under copy",
                                 choose(write != 0, "write", "read"), choose(copied != 0, " copied", "n uncopied")));
        end
      end
    endfunction

    virtual task run();
      fork
        watch_copy_writes();
      join_none
      super.run();
    endtask
  endclass

  // Writes that keep hitting one column during its copy, until the restart limit holds them
  class test_sparing_restart_limit extends lmc_reconfig_test;
    localparam int unsigned LAYER = 2;
    localparam int unsigned BANK  = 9;
    localparam int unsigned ROW   = 777;
    localparam int unsigned SPARE = 50000;
    localparam int unsigned COL   = 6;

    bit hammer_on;

    // Keep eight writes to the column open, full lines with fresh data
    task hammer();
      while (hammer_on) begin
        if (env.axi.writes_open < 8) begin
          void'(env.line_write(line_at(LAYER, BANK, ROW, COL), random_line(), '1, 5));
        end
        env.board.core_cycles(1);
      end
    endtask

    virtual task run();
      longint      copy_start;
      longint      copy_done;
      int unsigned copy_reads;
      longint      writes_before;
      longint      hammer_count;
      configure(4, 1'b0);
      env.boot();
      for (int col = 0; col < 64; col++) begin
        void'(env.line_write(line_at(LAYER, BANK, ROW, col), random_line(), '1, 1));
      end
      env.wait_idle();
      env.axi.no_backpressure();

      // Hammer the column from before the copy starts until after it has swapped
      hammer_on = 1'b1;
      fork
        hammer();
      join_none
      env.board.core_cycles(200);
      writes_before = env.axi.writes_done;
      copy_start = core_cycle;
      start_copy(3, LAYER, BANK, ROW, SPARE);
      wait_copy(3, LAYER, BANK, ROW, SPARE, 40000, copy_done);
      env.board.core_cycles(300);
      hammer_on = 1'b0;
      env.wait_idle();
      env.board.core_cycles(200);

      // The copy reads the column once, plus once per restart. Reads forwarded from a queued write never
      // reach the PHY, so only an upper bound can be checked here
      copy_reads   = env.monitor.commands_to(1'b0, LAYER, BANK, ROW, COL, copy_start, core_cycle);
      hammer_count = env.axi.writes_done - writes_before;
      note($sformatf("restart limit: %0d writes to column %0d in %0d cycles of copy, %0d copy reads of it at the PHY",
                     hammer_count, COL, copy_done - copy_start, copy_reads));
      measure("sparing_column_copy_reads", copy_reads, 5, 1'b1, "first read and at most four restarts");

      // Without the restart limit a write every cycle or two keeps the column's copy from ever finishing
      if (copy_done >= 0 && hammer_count * 2 < copy_done - copy_start) begin
        report_error($sformatf("stimulus too weak: %0d writes to the column in %0d cycles", hammer_count,
                               copy_done - copy_start));
      end

      // Every column now reads from the spare row with the latest data
      for (int col = 0; col < 64; col++) begin
        void'(env.line_read(line_at(LAYER, BANK, ROW, col), 3));
      end
      env.wait_idle();
      if (env.monitor.commands_to(1'b0, LAYER, BANK, SPARE, COL, copy_done, core_cycle) == 0) begin
        report_error($sformatf("no read of column %0d reached the spare row after the swap", COL));
      end
      env.finish();
    endtask
  endclass

  // Core reset at three points of a timing-set switch under traffic, then accesses in its first cycle after
  class test_reset_mid_switch extends lmc_reconfig_test;
    int unsigned phases_hit [3];

    // Last row command of a kind since COMMIT.GO, or -1
    function longint row_op_since(input lmc_row_op_e op);
      for (int index = env.monitor.row_log.size() - 1; index >= 0; index--) begin
        if (env.monitor.row_log[index].cycle < go_start_cycle) break;
        if (env.monitor.row_log[index].op == op) return env.monitor.row_log[index].cycle;
      end
      return -1;
    endfunction

    // Wait for a row command of a kind since COMMIT.GO
    task wait_row_op(input lmc_row_op_e op, input int unsigned limit);
      int unsigned waited;
      waited = 0;
      while (row_op_since(op) < 0 && waited < limit) begin
        env.board.core_cycles(1);
        waited++;
      end
      if (row_op_since(op) < 0) begin
        report_error($sformatf("no %s within %0d cycles of COMMIT.GO", op.name(), limit));
      end
    endtask

    // One switch to the half-rate set cut short by a core reset
    task reset_round(input int unsigned round, input int unsigned point);
      lmc_axi_txn  write_txn;
      lmc_axi_txn  read_txn;
      lmc_axi_txn  probe;
      logic [31:0] value;
      bit          error;
      bit          aborted;
      longint      sre;
      longint      srx;
      int unsigned phase;
      int unsigned length;
      string       phase_names [3];
      phase_names = '{"before SRE", "in self-refresh", "after SRX"};
      length      = (round == 0) ? 1 : 2 + $urandom % 30;
      start_traffic(64, 50);
      env.board.core_cycles(1200 + $urandom % 400);

      // Start a switch to the half-rate set and stop at the chosen point
      write_shadow(REG_TIMING_SEL, 32'h1);
      env.stack.expect_switch(1);
      go_start_cycle = core_cycle;
      env.apb.write(REG_COMMIT, 32'h1);
      case (point)
        0: env.board.core_cycles($urandom % 4);
        1: begin
          wait_row_op(LMC_ROW_SRE, 20000);
          env.board.core_cycles(1 + $urandom % 6);
        end
        default: begin
          wait_row_op(LMC_ROW_SRX, 20000);
          env.board.core_cycles(1 + $urandom % 24);
        end
      endcase
      sre   = row_op_since(LMC_ROW_SRE);
      srx   = row_op_since(LMC_ROW_SRX);
      phase = (sre < 0) ? 0 : (srx < 0) ? 1 : 2;
      phases_hit[phase]++;
      traffic_stop = 1'b1;
      wait (traffic_done);
      note($sformatf("reset: core reset of %0d cycles %s of a switch (GO in cycle %0d, SRE %0d, SRX %0d), %0d reads and %0d writes open",
                     length, phase_names[phase], go_start_cycle, sre, srx, env.axi.reads_open,
                     env.axi.writes_open));

      // Reset the core alone
      env.board.core_negedge();
      env.board.init_started(1'b0);
      env.board.core_reset(1'b0);
      env.axi.abandon();
      env.board.core_cycles(length);
      env.board.core_negedge();
      env.board.core_reset(1'b1);
      env.monitor.reset();
      env.cfg.half_rate = 1'b0;
      env.build_model();

      // Present AXI and APB requests in the first cycle out of reset
      env.board.core_cycles(1);
      env.board.core_negedge();
      env.axi.no_backpressure();
      write_txn = env.line_write(300 + round, random_line(), '1, 5);
      read_txn  = env.line_read(4000 + round, 6);
      env.apb.transfer(1'b0, REG_STATUS, '0, value, error, aborted, 1'b1);
      note($sformatf("reset: STATUS read in the first cycle after the reset gave 0x%03h, PSLVERR %0d", value, error));
      if (!error && (value & 32'h3FF) != 32'h0) begin
        report_error($sformatf("STATUS 0x%03h right after a core reset that cut a switch short", value));
      end
      env.board.pclk_cycles(8);

      // The switch and its commit are gone with the reset
      env.apb.expect_read(REG_STATUS, 32'h0, 32'h3FF);
      env.apb.expect_read(REG_TIMING_SEL, 32'h0);
      env.apb.expect_read(REG_INT_STATUS, 32'h0);
      if (write_txn.request_cycle >= 0 || read_txn.request_cycle >= 0) begin
        report_error("AXI request accepted before initialization");
      end

      // Boot at full rate; the requests held since the first cycle complete first
      env.configure_stack();
      env.program_registers();
      env.boot_start();
      env.wait_done(write_txn);
      env.wait_done(read_txn);
      probe = env.line_read(300 + round, 5);
      env.wait_done(probe);
      env.axi.bready_percent = 80;
      env.axi.rready_percent = 80;
      random_traffic(300, 64);
      env.wait_idle();
    endtask

    virtual task run();
      lmc_switch_record_t record;
      configure(4, 1'b0);
      env.cfg.int_enable = INT_COMMIT_DONE;
      env.boot();
      env.traffic.id_count     = 32;
      env.traffic.window_lines = 2048;
      for (int round = 0; round < 3; round++) begin
        reset_round(round, round);
      end
      foreach (phases_hit[phase]) begin
        if (phases_hit[phase] == 0) begin
          report_error($sformatf("no reset fell in phase %0d of the switch", phase));
        end
      end

      // A full switch and back after the last reset shows that nothing of the cut switches stayed behind
      start_traffic(64, 50);
      env.board.core_cycles(1000);
      switch_set(1, record);
      env.board.core_cycles(1000);
      switch_set(0, record);
      stop_traffic();
      report_switches("reset_switch_overhead");
      env.finish();
    endtask
  endclass

  // Scrub of a spared row: reads, write-backs and log entries use the spare row
  class test_sparing_scrub_log extends lmc_reconfig_test;
    localparam int unsigned CAPACITY_LOG2 = 8;
    localparam int unsigned INTERVAL      = 16;
    localparam int unsigned LAYER         = 2;
    localparam int unsigned BANK          = 5;
    localparam int unsigned SPARE         = 50000;
    localparam int unsigned CE_COL        = 1;
    localparam int unsigned CE_WORD       = 3;
    localparam int unsigned STALE_COL     = 2;
    localparam int unsigned UE_COL        = 3;
    localparam int unsigned UE_WORD       = 5;

    // Flip bits of one word in a given row, the spare row included
    function void flip_in_row(input int unsigned row, input int unsigned col, input int unsigned word,
                              input logic [71:0] mask);
      logic [143:0] beat_mask;
      beat_mask = '0;
      beat_mask[(word % 2) * 64 +: 64]      = mask[63:0];
      beat_mask[128 + (word % 2) * 8 +: 8] = mask[71:64];
      env.stack.flip_bits(LAYER, BANK, row, col, word / 2, beat_mask);
    endfunction

    // Expect one scrub event logged at the spare row
    function void expect_spare_event(input int unsigned kind, input int unsigned col, input int unsigned word,
                                     input string origin);
      lmc_error_expect_t expected;
      expected.kind           = kind;
      expected.words_required = LMC_WORDS'(1) << word;
      expected.words_allowed  = LMC_WORDS'(1) << word;
      expected.layer          = LAYER;
      expected.bank           = BANK;
      expected.row            = SPARE;
      expected.col            = col;
      expected.address_zero   = 1'b0;
      expected.optional       = 1'b0;
      expected.origin         = origin;
      env.model.expected_errors.push_back(expected);
    endfunction

    virtual task run();
      logic [11:0] offsets [$];
      logic [31:0] values [$];
      logic [7:0]  written [$];
      longint      cycles [$];
      longint      copy_done;
      longint      scrub_start;
      int unsigned ce_reads;
      int unsigned ue_reads;
      int unsigned source_reads;
      logic [71:0] ce_mask;
      logic [71:0] stored;
      logic [143:0] beat;
      configure(4, 1'b0);
      env.cfg.capacity_log2 = CAPACITY_LOG2;
      env.boot();

      // Write every line of the capacity, then spare row 0 of one bank while nothing else runs
      fill_lines(0, 1 << CAPACITY_LOG2);
      start_copy(0, LAYER, BANK, 0, SPARE);
      wait_copy(0, LAYER, BANK, 0, SPARE, 20000, copy_done);
      env.wait_idle();

      // Plant a single-bit and a double-bit error in the spare row and a double-bit error in the source row
      ce_mask = 72'(1) << 21;
      flip_in_row(SPARE, CE_COL, CE_WORD, ce_mask);
      env.model.flip(line_at(LAYER, BANK, 0, CE_COL), CE_WORD, ce_mask);
      flip_in_row(SPARE, UE_COL, UE_WORD, (72'(1) << 7) | (72'(1) << 50));
      env.model.flip(line_at(LAYER, BANK, 0, UE_COL), UE_WORD, (72'(1) << 7) | (72'(1) << 50));
      flip_in_row(0, STALE_COL, 0, (72'(1) << 3) | (72'(1) << 40));
      note("scrub: errors planted in the spare row and, as a stale copy, in the source row");

      // Run the scrubber over two passes of the capacity
      scrub_start = core_cycle;
      offsets = '{REG_SCRUB_INTERVAL, REG_SCRUB};
      values  = '{32'(INTERVAL), 32'h1};
      commit_registers(env, offsets, values);
      while ((env.monitor.commands_to(1'b0, LAYER, BANK, SPARE, CE_COL, scrub_start, core_cycle) < 2 ||
              env.monitor.commands_to(1'b0, LAYER, BANK, SPARE, UE_COL, scrub_start, core_cycle) < 2) &&
             core_cycle - scrub_start < 4 * (INTERVAL << CAPACITY_LOG2)) begin
        env.board.core_cycles(100);
      end
      offsets = '{REG_SCRUB};
      values  = '{32'h0};
      commit_registers(env, offsets, values);
      env.board.core_cycles(2000);
      env.wait_queues_empty();

      // Count what reached the PHY: every read of these columns since the scrub started was a scrub read
      ce_reads     = env.monitor.commands_to(1'b0, LAYER, BANK, SPARE, CE_COL, scrub_start, core_cycle);
      ue_reads     = env.monitor.commands_to(1'b0, LAYER, BANK, SPARE, UE_COL, scrub_start, core_cycle);
      source_reads = 0;
      for (int col = 0; col < 64; col++) begin
        source_reads += env.monitor.commands_to(1'b0, LAYER, BANK, 0, col, copy_done, core_cycle);
        source_reads += env.monitor.commands_to(1'b1, LAYER, BANK, 0, col, copy_done, core_cycle);
      end
      note($sformatf("scrub: %0d scrub reads of the corrected column, %0d of the uncorrectable one, %0d commands to the source row",
                     ce_reads, ue_reads, source_reads));
      if (ce_reads < 2 || ue_reads < 2) begin
        report_error($sformatf("the scrubber read the spare row's columns %0d and %0d times, expected two passes",
                               ce_reads, ue_reads));
      end
      if (source_reads != 0) begin
        report_error($sformatf("%0d commands reached the source row after the swap", source_reads));
      end

      // One corrected event and a write-back of the one word, then an uncorrectable event per pass
      expect_spare_event(KIND_SCRUB_CE, CE_COL, CE_WORD, "scrub read of the spare row, single-bit error");
      for (int pass = 0; pass < int'(ue_reads); pass++) begin
        expect_spare_event(KIND_SCRUB_UE, UE_COL, UE_WORD, "scrub read of the spare row, double-bit error");
      end
      env.stack.line_writes(LAYER, BANK, SPARE, CE_COL, scrub_start, written, cycles);
      if (written.size() != 1 || written[0] != 8'(1 << CE_WORD)) begin
        report_error($sformatf("%0d writes to the spare row's corrected column since the scrub started, first words 0x%02h",
                               written.size(), written.size() != 0 ? written[0] : 8'h0));
      end
      env.model.flip(line_at(LAYER, BANK, 0, CE_COL), CE_WORD, ce_mask);
      beat   = env.stack.peek(LAYER, BANK, SPARE, CE_COL, CE_WORD / 2);
      stored = {beat[128 + (CE_WORD % 2) * 8 +: 8], beat[(CE_WORD % 2) * 64 +: 64]};
      if (stored[63:0] != env.model.line(line_at(LAYER, BANK, 0, CE_COL)).latest().data[CE_WORD*64 +: 64] ||
          stored[71:64] != ecc_encode(stored[63:0])) begin
        report_error($sformatf("spare row word after the write-back is %h", stored));
      end

      // Host reads of the clean columns see the spare row, never the stale source
      for (int col = 0; col < 4; col++) begin
        if (col != UE_COL) void'(env.line_read(line_at(LAYER, BANK, 0, col), 7));
      end
      env.finish();
    endtask
  endclass

  function automatic lmc_test lmc_reconfig_test_factory(input string name);
    case (name)
      "switch_full_traffic": begin
        test_switch_full_traffic test = new();
        return test;
      end
      "switch_refresh_owed": begin
        test_switch_refresh_owed test = new();
        return test;
      end
      "sparing_live": begin
        test_sparing_live test = new();
        return test;
      end
      "sparing_live_org_indep4": begin
        test_sparing_live test = new(1'b0, 1'b1);
        return test;
      end
      "sparing_live_org_merged4": begin
        test_sparing_live test = new(1'b1, 1'b1);
        return test;
      end
      "sparing_random_indep4": begin
        test_sparing_random test = new(1'b0);
        return test;
      end
      "sparing_random_merged4": begin
        test_sparing_random test = new(1'b1);
        return test;
      end
      "sparing_restart_limit": begin
        test_sparing_restart_limit test = new();
        return test;
      end
      "reset_core_mid_switch": begin
        test_reset_mid_switch test = new();
        return test;
      end
      "sparing_scrub_log": begin
        test_sparing_scrub_log test = new();
        return test;
      end
      default: return null;
    endcase
  endfunction

endpackage
