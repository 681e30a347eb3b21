// Loimaa-MC wait-bound tests

package lmc_wait_bound_tests_pkg;
  import lmc_pkg::*;
  import lmc_tb_pkg::*;
  import lmc_test_base_pkg::*;
  import lmc_reconfig_tests_pkg::*;

  // Row command seen at the PHY, with the row that an ACT opened
  typedef struct {
    longint      cycle;
    lmc_row_op_e op;
    bit          all_layers;
    int unsigned layer;
    int unsigned bank;
    int unsigned row;
  } lmc_row_event_t;

  // Stretch of cycles in which the stack model holds a layer's refresh debt at 5 or more
  typedef struct {
    int unsigned layer;
    longint      first;
    longint      last;
  } lmc_forced_span_t;

  // One line of the story of a wait
  typedef struct {
    longint cycle;
    string  text;
  } lmc_story_line_t;

  // Uniform random single-line traffic at every reset value, 20 % of it at high QoS
  //
  // The traffic either holds 64 reads and 64 writes open or, balanced, sends half of each with at most 64
  // of each open, or, mixed, draws a direction in every cycle and sends a line in it while it has room.
  // With a copy, 1 % of the requests go to one row, which is copied to a spare row of its bank and swapped
  // while the traffic runs. Every request must reach its column command (or, when forwarded, its first R
  // beat) within AGE_CAP + 64 cycles of the cycle its age starts.
  class test_wait_bound_random extends lmc_reconfig_test;
    localparam int unsigned OUTSTANDING  = 64;
    localparam int unsigned HIGH_PERCENT = 20;
    localparam int unsigned ROW_PERCENT  = 1;
    localparam int unsigned CYCLES       = 30000;

    bit               with_copy;
    bit               balanced;
    bit               mixed;
    int unsigned      copy_index = 0;
    int unsigned      copy_layer = 2;
    int unsigned      copy_bank  = 15;
    int unsigned      copy_row   = 20000;
    int unsigned      copy_spare = 61000;
    bit               row_on     = 1'b1;
    string            label;
    int unsigned      cycles;
    bit               traffic_on;
    longint           traffic_start;
    longint           copy_start = -1;
    longint           copy_done = -1;
    bit               copy_ended;
    int unsigned      row_requests;
    int unsigned      high_requests;
    int unsigned      sent [2];
    lmc_row_event_t   row_events [$];
    lmc_col_record_t  col_events [$];
    lmc_forced_span_t forced_spans [$];
    lmc_story_line_t  story [$];
    longint           row_event_seen = -1;
    bit               row_unused [4][16];
    int unsigned      act_count;
    int unsigned      unused_acts;
    longint           col_event_seen = -1;

    function new(input bit with_copy, input bit balanced);
      this.with_copy = with_copy;
      this.balanced  = balanced;
      label          = {choose(with_copy, "wait_bound_copy_indep4", "wait_bound_random_indep4"),
                        choose(balanced, "_balanced", "")};
    endfunction

    // Layer of the copied row as the PHY sees it, 0 in the merged rank
    function int unsigned row_layer();
      return env.cfg.merged ? 0 : copy_layer;
    endfunction

    // Pick a line uniformly over the capacity, away from the copied row and its spare row
    function longint other_line();
      longint      line_index;
      int unsigned layer;
      int unsigned bank;
      int unsigned row;
      int unsigned col;
      do begin
        line_index = {$urandom, $urandom} % env.traffic.capacity_lines;
        env.map.decode(line_index, layer, bank, row, col);
      end while (with_copy && layer == row_layer() && bank == copy_bank && (row == copy_row || row == copy_spare));
      return line_index;
    endfunction

    // Send one single-line request of one direction, unless its line already has one open
    function bit send_one(input bit write);
      longint     line_index;
      bit         to_row;
      lmc_axi_txn txn;
      to_row     = with_copy && row_on && chance(ROW_PERCENT);
      line_index = to_row ? line_at(copy_layer, copy_bank, copy_row, $urandom % 64) : other_line();
      if (line_busy(write, line_index)) return 1'b0;
      txn     = line_burst(write, line_index, $urandom % 256);
      txn.qos = chance(HIGH_PERCENT) ? 8 + $urandom % 8 : $urandom % 8;
      void'(watch_request(txn));
      env.axi.send(txn);
      sent[write]++;
      row_requests  += to_row;
      high_requests += txn.qos >= 8;
      return 1'b1;
    endfunction

    // Keep 64 reads and 64 writes open, or with a balanced mix draw each direction by a fair coin
    //
    // A write gets its B once it has entered its queue, long before its column command, so holding both
    // directions at 64 sends about two writes for every read. The balanced mix sends half of each, and a
    // drawn request waits for room in its direction, so fewer than 64 writes are open most of the time.
    // The mixed traffic draws a direction by a fair coin in every cycle and sends a line in it only while
    // fewer than 64 of that direction are open, so a full direction loses its draw.
    task keep_traffic();
      bit write;
      bit drawn;
      drawn = 1'b0;
      while (traffic_on) begin
        if (mixed) begin
          write = chance(50);
          if ((write ? env.axi.writes_open : env.axi.reads_open) < OUTSTANDING) void'(send_one(write));
        end else if (balanced) begin
          if (!drawn) write = chance(50);
          drawn = 1'b1;
          if ((write ? env.axi.writes_open : env.axi.reads_open) < OUTSTANDING && send_one(write)) begin
            drawn = 1'b0;
          end
        end else begin
          if (env.axi.reads_open < OUTSTANDING) void'(send_one(1'b0));
          if (env.axi.writes_open < OUTSTANDING) void'(send_one(1'b1));
        end
        env.board.core_cycles(1);
        if ((core_cycle - traffic_start) % 5000 == 0) begin
          note($sformatf("%s: %0d cycles of traffic, %0d reads and %0d writes done", label, core_cycle - traffic_start,
                         env.axi.reads_done, env.axi.writes_done));
        end
      end
    endtask

    // Count the activates whose row is closed again before any column command
    function void count_unused(input lmc_row_event_t entry);
      case (entry.op)
        LMC_ROW_ACT: begin
          act_count++;
          row_unused[entry.layer][entry.bank] = 1'b1;
        end
        LMC_ROW_PRE: begin
          unused_acts += row_unused[entry.layer][entry.bank];
          row_unused[entry.layer][entry.bank] = 1'b0;
        end
        LMC_ROW_PREA: begin
          foreach (row_unused[layer, bank]) begin
            if (entry.all_layers || layer == int'(entry.layer)) begin
              unused_acts += row_unused[layer][bank];
              row_unused[layer][bank] = 1'b0;
            end
          end
        end
        default: begin
        end
      endcase
    endfunction

    // Keep every PHY command and the stretches of forced refresh, since the monitor's logs are bounded
    task record_phy();
      bit forced [4];
      foreach (forced[layer]) forced[layer] = 1'b0;
      forever begin
        lmc_row_record_t fresh_rows [$];
        lmc_col_record_t fresh_cols [$];
        env.board.core_negedge();
        for (int index = env.monitor.col_log.size() - 1; index >= 0; index--) begin
          if (env.monitor.col_log[index].cycle <= col_event_seen) break;
          fresh_cols.push_front(env.monitor.col_log[index]);
        end
        foreach (fresh_cols[index]) begin
          col_events.push_back(fresh_cols[index]);
          col_event_seen = fresh_cols[index].cycle;
          row_unused[fresh_cols[index].layer][fresh_cols[index].bank] = 1'b0;
        end

        for (int index = env.monitor.row_log.size() - 1; index >= 0; index--) begin
          if (env.monitor.row_log[index].cycle <= row_event_seen) break;
          fresh_rows.push_front(env.monitor.row_log[index]);
        end
        foreach (fresh_rows[index]) begin
          lmc_row_event_t entry;
          entry.cycle      = fresh_rows[index].cycle;
          entry.op         = lmc_row_op_e'(fresh_rows[index].op);
          entry.all_layers = fresh_rows[index].all_layers;
          entry.layer      = fresh_rows[index].layer;
          entry.bank       = fresh_rows[index].bank;
          entry.row        = env.monitor.open_row[entry.layer][entry.bank];
          count_unused(entry);
          row_events.push_back(entry);
          row_event_seen = entry.cycle;
        end

        // Note where each layer's debt reaches and leaves 5
        foreach (forced[layer]) begin
          bit now;
          now = env.stack.refresh_debt(layer) >= 5;
          if (now && !forced[layer]) begin
            forced_spans.push_back('{layer: layer, first: core_cycle, last: -1});
          end else if (!now && forced[layer]) begin
            foreach (forced_spans[index]) begin
              if (forced_spans[index].layer == layer && forced_spans[index].last < 0) begin
                forced_spans[index].last = core_cycle;
              end
            end
          end
          forced[layer] = now;
        end
      end
    endtask

    // Find the first REFPB to a layer at or after a cycle, which gives the bank a forced refresh went to
    function int refresh_bank_after(input int unsigned layer, input longint first, output longint cycle);
      foreach (row_events[index]) begin
        if (row_events[index].cycle >= first && row_events[index].op == LMC_ROW_REFPB &&
            row_events[index].layer == layer) begin
          cycle = row_events[index].cycle;
          return int'(row_events[index].bank);
        end
      end
      cycle = -1;
      return -1;
    endfunction

    // Tell whether a forced refresh of a request's bank overlaps its wait, and describe the forced refreshes
    function bit forced_inside(lmc_wait_watch watch, output string text);
      longint      first;
      longint      last;
      int unsigned others;
      bit          own;
      first  = watch.start_cycle();
      last   = watch.end_cycle;
      others = 0;
      own    = 1'b0;
      text   = "";
      foreach (forced_spans[index]) begin
        lmc_forced_span_t span;
        longint           refresh_cycle;
        int               bank;
        span = forced_spans[index];
        if (span.layer != watch.layer || span.first > last || (span.last >= 0 && span.last < first)) continue;
        bank = refresh_bank_after(watch.layer, span.first, refresh_cycle);
        if (bank == int'(watch.bank) && !own) begin
          own  = 1'b1;
          text = $sformatf("forced refresh of its bank from cycle %0d, REFPB in cycle %0d", span.first, refresh_cycle);
        end else begin
          others++;
        end
      end
      text = {choose(own, text, "no forced refresh of its bank"),
              $sformatf(" and %0d of other banks of its layer inside the wait", others)};
      return own;
    endfunction

    // Add a line to the story, keeping the lines in cycle order
    function void story_add(input longint cycle, input string text);
      int index;
      index = story.size();
      while (index > 0 && story[index - 1].cycle > cycle) index--;
      story.insert(index, '{cycle: cycle, text: text});
    endfunction

    // Print what the PHY did to the worst request's bank during its wait, in cycle order
    function void tell_story(lmc_wait_watch watch);
      longint      start;
      longint      cap;
      longint      last;
      int unsigned others;
      bit          direction;
      bit          direction_known;
      int          run_row;
      bit          run_write;
      longint      run_first;
      longint      run_last;
      int          run_count;
      longint      acts [$];
      bit          opened;
      start = watch.start_cycle();
      cap   = start + longint'(env.cfg.age_cap);
      last  = watch.end_cycle;
      story.delete();
      story_add(start, $sformatf("%s handshake of a %s (QoS %0d) to layer %0d bank %0d row %0d col %0d",
                                 choose(watch.txn.write, "W", "AR"), choose(watch.txn.write, "write", "read"),
                                 watch.txn.qos, watch.layer, watch.bank, watch.row, watch.col));
      story_add(cap, $sformatf("passes the age cap (%0d)", env.cfg.age_cap));
      story_add(last, $sformatf("its %s, %0d cycles after the handshake", choose(watch.txn.write, "WR", "RD"),
                                last - start));

      // Add the forced refreshes of its bank, and count those of the other banks of its layer
      others = 0;
      foreach (forced_spans[index]) begin
        lmc_forced_span_t span;
        longint           refresh_cycle;
        int               bank;
        span = forced_spans[index];
        if (span.layer != watch.layer || span.first > last || (span.last >= 0 && span.last < start)) continue;
        bank = refresh_bank_after(watch.layer, span.first, refresh_cycle);
        if (bank != int'(watch.bank)) begin
          others++;
          continue;
        end
        story_add(span.first, $sformatf("debt of layer %0d reaches 5, refresh of bank %0d forced, %s %0d",
                                        watch.layer, bank, "serve window (tRFCpb) to cycle",
                                        span.first + longint'(env.cfg.active_timing().t_rfcpb)));
      end

      // Add the row commands to its bank and the refreshes and power commands of its layer
      foreach (row_events[index]) begin
        lmc_row_event_t entry;
        entry = row_events[index];
        if (entry.cycle < start || entry.cycle > last || !(entry.all_layers || entry.layer == watch.layer)) continue;
        if (entry.op == LMC_ROW_ACT && entry.bank == watch.bank) begin
          acts.push_back(entry.cycle);
          story_add(entry.cycle, $sformatf("ACT of row %0d%s", entry.row,
                                           choose(entry.row == watch.row, " (its row)", "")));
        end else if ((entry.op == LMC_ROW_PRE || entry.op == LMC_ROW_REFPB) && entry.bank == watch.bank) begin
          story_add(entry.cycle, choose(entry.op == LMC_ROW_PRE, "PRE", "REFPB"));
        end else if (entry.op == LMC_ROW_PREA || entry.op == LMC_ROW_REFAB || entry.op == LMC_ROW_PDE ||
                     entry.op == LMC_ROW_SRE) begin
          story_add(entry.cycle, $sformatf("%s to layer %0d", entry.op.name(), entry.layer));
        end
      end

      // Add the column commands to its bank, one line for each run to one row in one direction
      run_count = 0;
      foreach (col_events[index]) begin
        lmc_col_record_t entry;
        entry = col_events[index];
        if (entry.cycle < start || entry.cycle >= last || entry.layer != watch.layer || entry.bank != watch.bank) begin
          continue;
        end
        opened = 1'b0;
        foreach (acts[act]) opened |= acts[act] > run_last && acts[act] < entry.cycle;
        if (run_count != 0 && (int'(entry.row) != run_row || entry.write != run_write || opened)) begin
          story_add(run_first, $sformatf("%0d %s to row %0d, the last in cycle %0d", run_count,
                                         choose(run_write, "WR", "RD"), run_row, run_last));
          run_count = 0;
        end
        if (run_count == 0) begin
          run_row   = int'(entry.row);
          run_write = entry.write;
          run_first = entry.cycle;
        end
        run_last = entry.cycle;
        run_count++;
      end
      if (run_count != 0) begin
        story_add(run_first, $sformatf("%0d %s to row %0d, the last in cycle %0d", run_count,
                                       choose(run_write, "WR", "RD"), run_row, run_last));
      end

      // Add the turns of the channel's column direction from 64 cycles before the cap
      direction_known = 1'b0;
      foreach (col_events[index]) begin
        lmc_col_record_t entry;
        entry = col_events[index];
        if (entry.cycle > last) break;
        if (direction_known && entry.write != direction && entry.cycle >= cap - 64) begin
          story_add(entry.cycle, $sformatf("channel turns to %s", choose(entry.write, "writes", "reads")));
        end
        direction       = entry.write;
        direction_known = 1'b1;
      end

      foreach (story[index]) begin
        note($sformatf("story: cycle %0d: %s", story[index].cycle, story[index].text));
      end
      note($sformatf("story: %0d forced refreshes of other banks of layer %0d overlap the wait", others, watch.layer));
    endfunction

    // Write full lines to every column of one row of the copied bank
    task fill_row(input int unsigned row);
      for (int col = 0; col < 64; col++) begin
        void'(env.line_write(line_at(copy_layer, copy_bank, row, col), random_line(), '1, 1));
      end
      env.wait_idle();
    endtask

    // Give the copied row and its spare row different known data, and follow the row through the swap
    task prepare_rows();
      fill_row(copy_row);
      fill_row(copy_spare);
      tracking    = 1'b1;
      track_layer = row_layer();
      track_bank  = copy_bank;
      track_row   = copy_row;
      track_spare = copy_spare;
    endtask

    // Boot with every register at its reset value and check the scheduler registers by APB read
    task boot_at_reset_values();
      default_wait_limits();
      env.cfg.hit_limit     = 2;
      env.cfg.wr_high_mark  = 48;
      env.cfg.wr_low_mark   = 16;
      env.cfg.switch_after  = 4;
      env.cfg.qos_threshold = 8;
      env.cfg.page_idle     = 16;
      env.boot();
      check_wait_limits();
      env.apb.expect_read(REG_SCHED, 32'h8410_3000);
      env.apb.expect_read(REG_PAGE, 32'h10);
      env.apb.expect_read(REG_REFRESH, 32'h1);
    endtask

    // Copy and swap the row once the traffic has run a while
    task run_copy();
      env.board.core_cycles(cycles / 8);
      copy_start = core_cycle;
      start_copy(copy_index, copy_layer, copy_bank, copy_row, copy_spare);
      wait_copy(copy_index, copy_layer, copy_bank, copy_row, copy_spare, 2 * cycles, copy_done);
      copy_ended = 1'b1;
    endtask

    virtual task run();
      longint        worst;
      longint        worst_by_direction [2];
      lmc_wait_watch longest;
      lmc_wait_watch longest_by_direction [2];
      real           total;
      int unsigned   count;
      int unsigned   over;
      string         refresh_text;
      bit            refresh_inside;
      bit            copy_finished;
      logic [31:0]   read_occupancy;
      logic [31:0]   write_occupancy;

      // Boot with every register at its reset value and check the wait limits
      if (!$value$plusargs("cycles=%d", cycles)) cycles = CYCLES;
      configure(4, 1'b0);
      boot_at_reset_values();
      note($sformatf("%s: %s, AGE_CAP %0d, HIT_LIMIT %0d, bound %0d cycles, %0d cycles of traffic%s", label,
                     env.cfg.describe(), env.cfg.age_cap, env.cfg.hit_limit, env.cfg.age_cap + 64, cycles,
                     with_copy ? $sformatf(", %0d%% of it to layer %0d bank %0d row %0d, copied to row %0d",
                                           ROW_PERCENT, copy_layer, copy_bank, copy_row, copy_spare) : ""));

      // Give the copied row and its spare row different known data
      if (with_copy) prepare_rows();

      // Run the traffic, with the copy in the middle of it
      env.axi.no_backpressure();
      env.apb.write(REG_CLEAR, CLEAR_COUNTERS);
      fork
        track_waits();
        record_phy();
      join_none
      traffic_on    = 1'b1;
      traffic_start = core_cycle;
      fork
        keep_traffic();
      join_none
      if (with_copy) begin
        fork
          run_copy();
        join_none
      end
      env.board.core_cycles(cycles);
      traffic_on = 1'b0;
      note($sformatf("%s: traffic stopped, %0d reads and %0d writes sent, %0d at high QoS, %0d to the copied row",
                     label, sent[0], sent[1], high_requests, row_requests));
      if (with_copy) begin
        wait (copy_ended);
        copy_finished = copy_done >= 0;
        note($sformatf("%s: copy started in cycle %0d and done by cycle %0d", label, copy_start, copy_done));
        if (!copy_finished || copy_done > traffic_start + longint'(cycles)) begin
          report_error("stimulus: the copy did not finish while the traffic ran");
        end
      end
      env.apb.read(REG_RD_OCC, read_occupancy);
      env.apb.read(REG_WR_OCC, write_occupancy);
      env.wait_queues_empty();

      // Read every column of the copied row after the swap
      if (with_copy) begin
        for (int col = 0; col < 64; col++) begin
          void'(env.line_read(line_at(copy_layer, copy_bank, copy_row, col), 3));
        end
        env.wait_idle();
      end

      // Report the waits
      worst = worst_watch(count);
      total = 0.0;
      over  = 0;
      foreach (worst_by_direction[write]) worst_by_direction[write] = -1;
      foreach (closed_watches[index]) begin
        lmc_wait_watch watch;
        longint        wait_cycles;
        watch       = closed_watches[index];
        wait_cycles = watch.end_cycle - watch.start_cycle();
        total      += real'(wait_cycles);
        over       += wait_cycles > longint'(env.cfg.age_cap) + 64;
        if (wait_cycles > worst_by_direction[watch.txn.write]) begin
          worst_by_direction[watch.txn.write]   = wait_cycles;
          longest_by_direction[watch.txn.write] = watch;
        end
      end
      longest = (worst_by_direction[1] > worst_by_direction[0]) ? longest_by_direction[1] : longest_by_direction[0];
      if (count == 0 || longest == null) begin
        report_error("no request was timed");
        env.finish();
        return;
      end
      refresh_inside = forced_inside(longest, refresh_text);
      tell_story(longest);
      measure({label, "_worst_wait"}, real'(worst), real'(env.cfg.age_cap + 64), 1'b1,
              $sformatf("%s to layer %0d bank %0d row %0d, %s, handshake in cycle %0d",
                        choose(longest.txn.write, "write", "read"), longest.layer, longest.bank, longest.row,
                        refresh_text, longest.start_cycle()));
      report_figure({label, "_mean_wait"}, total / count, $sformatf("%0d requests timed", count));
      report_figure({label, "_worst_read_wait"}, real'(worst_by_direction[0]));
      report_figure({label, "_worst_write_wait"}, real'(worst_by_direction[1]));
      report_figure({label, "_requests_over_bound"}, real'(over),
                    $sformatf("forced refresh of its bank inside the worst wait: %s",
                              choose(refresh_inside, "yes", "no")));
      report_figure({label, "_queue_peaks"}, real'(write_occupancy[22:16]),
                    $sformatf("write queue peak, read queue peak %0d, %0d reads and %0d writes sent",
                              read_occupancy[22:16], sent[0], sent[1]));
      report_figure({label, "_unused_acts"}, real'(unused_acts),
                    $sformatf("of %0d ACT, closed again with no column command", act_count));
      report_figure({label, "_high_qos_share"}, 100.0 * high_requests / (sent[0] + sent[1]), "percent of requests");
      if (with_copy) begin
        report_figure({label, "_copied_row_share"}, 100.0 * row_requests / (sent[0] + sent[1]), "percent of requests");
      end
      env.finish();
    endtask
  endclass

  // The row-sparing wait target under mixed random traffic at every reset value
  //
  // In every cycle a direction is drawn by a fair coin and one full line is sent in it while fewer than 64
  // of that direction are open. After a warm-up, 1 % of the requests go to one row drawn from the seed, and
  // that row is copied live to a spare row of its bank drawn likewise. The traffic runs until the swap and
  // 1,000 cycles beyond it. Every request whose wait overlaps that span must reach its column command (or,
  // when forwarded, its first R beat) within AGE_CAP + 64 cycles of the cycle its age starts.
  class test_sparing_mixed extends test_wait_bound_random;
    localparam int unsigned WARMUP      = 3000;
    localparam int unsigned AFTER_SWAP  = 1000;
    localparam int unsigned COPY_LIMIT  = 60000;
    localparam int unsigned SPARE_INDEX = 5;

    bit     merged_layers;
    longint sent_before_row;

    function new(input bit merged_layers);
      super.new(1'b1, 1'b0);
      this.merged_layers = merged_layers;
      mixed              = 1'b1;
      copy_index         = SPARE_INDEX;
      label              = merged_layers ? "sparing_mixed_merged4" : "sparing_mixed_indep4";
    endfunction

    // Draw the copied row and a distinct spare row of its bank; the merged rank ignores the layer
    function void draw_rows();
      copy_layer = $urandom % env.cfg.layers();
      copy_bank  = $urandom % 16;
      copy_row   = $urandom % 65536;
      do copy_spare = $urandom % 65536; while (copy_spare == copy_row);
    endfunction

    virtual task run();
      int unsigned   warmup;
      longint        traffic_end;
      longint        worst;
      longint        worst_before;
      longint        worst_by_direction [2];
      lmc_wait_watch longest;
      int unsigned   count;
      int unsigned   judged;
      int unsigned   over;
      int unsigned   over_all;
      real           total;
      string         refresh_text;
      bit            refresh_inside;
      logic [31:0]   read_occupancy;
      logic [31:0]   write_occupancy;

      // Boot with every register at its reset value and check them
      if (!$value$plusargs("warmup=%d", warmup)) warmup = WARMUP;
      configure(4, merged_layers);
      boot_at_reset_values();
      draw_rows();
      note($sformatf("%s: %s, AGE_CAP %0d, HIT_LIMIT %0d, bound %0d cycles, mixed traffic, after %0d cycles %0d%% of it to layer %0d bank %0d row %0d, copied to row %0d as entry %0d",
                     label, env.cfg.describe(), env.cfg.age_cap, env.cfg.hit_limit, env.cfg.age_cap + 64, warmup,
                     ROW_PERCENT, copy_layer, copy_bank, copy_row, copy_spare, copy_index));

      // Give the copied row and its spare row different known data
      prepare_rows();

      // Warm up without the row, then send its share and copy it
      env.axi.no_backpressure();
      env.apb.write(REG_CLEAR, CLEAR_COUNTERS);
      fork
        track_waits();
        record_phy();
      join_none
      row_on        = 1'b0;
      traffic_on    = 1'b1;
      traffic_start = core_cycle;
      fork
        keep_traffic();
      join_none
      env.board.core_cycles(warmup);
      sent_before_row = sent[0] + sent[1];
      row_on          = 1'b1;
      copy_start      = core_cycle;
      start_copy(copy_index, copy_layer, copy_bank, copy_row, copy_spare);
      wait_copy(copy_index, copy_layer, copy_bank, copy_row, copy_spare, COPY_LIMIT, copy_done);
      if (copy_done < 0) report_error("stimulus: the copy did not finish while the traffic ran");
      env.board.core_cycles(AFTER_SWAP);
      traffic_on  = 1'b0;
      traffic_end = core_cycle;
      note($sformatf("%s: traffic stopped in cycle %0d, %0d reads and %0d writes sent, %0d at high QoS, %0d to the copied row; copy from cycle %0d to %0d",
                     label, traffic_end, sent[0], sent[1], high_requests, row_requests, copy_start, copy_done));
      env.apb.read(REG_RD_OCC, read_occupancy);
      env.apb.read(REG_WR_OCC, write_occupancy);
      env.wait_queues_empty();

      // Read every column of the copied row after the swap
      for (int col = 0; col < 64; col++) begin
        void'(env.line_read(line_at(copy_layer, copy_bank, copy_row, col), 3));
      end
      env.wait_idle();

      // Judge the requests whose wait overlaps the copy or the traffic after the swap
      void'(worst_watch(count));
      worst        = -1;
      worst_before = -1;
      judged       = 0;
      over         = 0;
      over_all     = 0;
      total        = 0.0;
      foreach (worst_by_direction[write]) worst_by_direction[write] = -1;
      foreach (closed_watches[index]) begin
        lmc_wait_watch watch;
        longint        wait_cycles;
        watch       = closed_watches[index];
        wait_cycles = watch.end_cycle - watch.start_cycle();
        total      += real'(wait_cycles);
        over_all   += wait_cycles > longint'(env.cfg.age_cap) + 64;
        if (watch.end_cycle < copy_start) begin
          if (wait_cycles > worst_before) worst_before = wait_cycles;
          continue;
        end
        if (watch.start_cycle() > traffic_end) continue;
        judged++;
        over += wait_cycles > longint'(env.cfg.age_cap) + 64;
        if (wait_cycles > worst_by_direction[watch.txn.write]) worst_by_direction[watch.txn.write] = wait_cycles;
        if (wait_cycles > worst) begin
          worst   = wait_cycles;
          longest = watch;
        end
      end
      if (judged == 0 || longest == null) begin
        report_error("no request was timed during the copy");
        env.finish();
        return;
      end
      refresh_inside = forced_inside(longest, refresh_text);
      tell_story(longest);
      measure({label, "_worst_wait"}, real'(worst), real'(env.cfg.age_cap + 64), 1'b1,
              $sformatf("%s to layer %0d bank %0d row %0d, %s, handshake in cycle %0d, copy from cycle %0d to %0d",
                        choose(longest.txn.write, "write", "read"), longest.layer, longest.bank, longest.row,
                        refresh_text, longest.start_cycle(), copy_start, copy_done));
      report_figure({label, "_worst_wait_before_copy"}, real'(worst_before),
                    "waits that ended before the copy started");
      report_figure({label, "_mean_wait"}, total / count, $sformatf("%0d requests timed", count));
      report_figure({label, "_worst_read_wait"}, real'(worst_by_direction[0]), "during the copy and after it");
      report_figure({label, "_worst_write_wait"}, real'(worst_by_direction[1]), "during the copy and after it");
      report_figure({label, "_requests_over_bound"}, real'(over),
                    $sformatf("of %0d requests whose wait overlaps the copy and the traffic after it, %0d in the whole run; forced refresh of its bank inside the worst wait: %s",
                              judged, over_all, choose(refresh_inside, "yes", "no")));
      report_figure({label, "_unused_acts"}, real'(unused_acts),
                    $sformatf("of %0d ACT, closed again with no column command", act_count));
      report_figure({label, "_copy_cycles"}, real'(copy_done - copy_start),
                    "from the first sparing register write to the STATUS read that found SPARE_BUSY clear");
      report_figure({label, "_queue_peaks"}, real'(write_occupancy[22:16]),
                    $sformatf("write queue peak, read queue peak %0d, %0d reads and %0d writes sent",
                              read_occupancy[22:16], sent[0], sent[1]));
      report_figure({label, "_high_qos_share"}, 100.0 * high_requests / (sent[0] + sent[1]), "percent of requests");
      report_figure({label, "_copied_row_share"}, 100.0 * row_requests / (sent[0] + sent[1] - sent_before_row),
                    "percent of the requests sent from the copy start");
      env.finish();
    endtask
  endclass

  function automatic lmc_test lmc_wait_bound_test_factory(input string name);
    case (name)
      "wait_bound_random_indep4": begin
        test_wait_bound_random test = new(1'b0, 1'b0);
        return test;
      end
      "wait_bound_copy_indep4": begin
        test_wait_bound_random test = new(1'b1, 1'b0);
        return test;
      end
      "wait_bound_random_indep4_balanced": begin
        test_wait_bound_random test = new(1'b0, 1'b1);
        return test;
      end
      "wait_bound_copy_indep4_balanced": begin
        test_wait_bound_random test = new(1'b1, 1'b1);
        return test;
      end
      "sparing_mixed_indep4": begin
        test_sparing_mixed test = new(1'b0);
        return test;
      end
      "sparing_mixed_merged4": begin
        test_sparing_mixed test = new(1'b1);
        return test;
      end
      default: return null;
    endcase
  endfunction

endpackage
