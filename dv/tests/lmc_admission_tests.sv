// Loimaa-MC queue admission, watermark and DECERR count tests

package lmc_admission_tests_pkg;
  import lmc_pkg::*;
  import lmc_tb_pkg::*;
  import lmc_test_base_pkg::*;
  import lmc_conformance_tests_pkg::header;
  import lmc_conformance_tests_pkg::lmc_header_test;
  import lmc_policy_tests_pkg::ENQUEUE_CYCLES;
  import lmc_policy_tests_pkg::lmc_policy_request;
  import lmc_policy_tests_pkg::lmc_policy_test;

  // Requests of the other direction sent behind a held request
  localparam int unsigned PASSING = 8;

  // Cycles from handing the passing requests to the master until they must be queued
  localparam int unsigned PASS_LIMIT = 200;

  // Cycles after the last request of a fill until the queue must be full
  localparam int unsigned FILL_LIMIT = 3000;

  // Cycles with requests open and no response that count as a hang
  localparam int unsigned HANG_CYCLES = 5000;

  // Largest value of the 7-bit watermark fields of SCHED
  localparam int unsigned MARK_MAX = 127;

  // Four independent layers at reset values, with queue fills in self-refresh
  class lmc_admission_test extends lmc_header_test;
    int unsigned read_depth;
    int unsigned write_depth;
    bit          used_lines [longint];

    task boot_reset_values();
      logic [31:0] queues;
      configure(4, 1'b0);
      env.cfg.age_cap   = header("AGE_CAP_RESET");
      env.cfg.hit_limit = header("HIT_LIMIT_RESET");
      env.boot();
      env.axi.no_backpressure();
      env.apb.read(REG_QUEUES, queues);
      read_depth  = queues[7:0];
      write_depth = queues[15:8];
      note($sformatf("admission: %s, %0d read and %0d write entries, AGE_CAP %0d, HIT_LIMIT %0d, marks %0d and %0d",
                     env.cfg.describe(), read_depth, write_depth, env.cfg.age_cap, env.cfg.hit_limit,
                     env.cfg.wr_high_mark, env.cfg.wr_low_mark));
    endtask

    // Pick a random line below the capacity that no earlier request of the test touched
    function longint fresh_line();
      longint line_index;
      do begin
        line_index = longint'({$urandom, $urandom} & 64'h0FFF_FFFF_FFFF) % env.model.capacity_lines;
      end while (used_lines.exists(line_index));
      used_lines[line_index] = 1'b1;
      return line_index;
    endfunction

    function lmc_axi_txn send_line(input bit write, input longint line_index, input int unsigned id);
      if (write) return env.line_write(line_index, random_line(), '1, id);
      return env.line_read(line_index, id);
    endfunction

    function string queue_name(input bit write);
      return write ? "WR_OCC" : "RD_OCC";
    endfunction

    function int unsigned handshakes(ref lmc_axi_txn txns [$]);
      int unsigned count;
      count = 0;
      foreach (txns[index]) count += txns[index].request_cycle >= 0;
      return count;
    endfunction

    // Poll NOW of RD_OCC or WR_OCC until it reaches a value or the limit has passed since a cycle
    task wait_occupancy(input bit write, input int unsigned target, input longint since, input int unsigned limit,
                        output int unsigned now);
      int unsigned peak;
      do begin
        occupancy(queue_name(write), now, peak);
      end while (now < target && core_cycle - since < limit);
    endtask

    // Poll NOW of RD_OCC or WR_OCC for a number of cycles and fail every sample that differs from a value
    task hold_occupancy(input bit write, input int unsigned expected, input int unsigned cycles, input string when);
      int unsigned now;
      int unsigned peak;
      int unsigned wrong;
      int unsigned samples;
      longint      start;
      start   = core_cycle;
      wrong   = 0;
      samples = 0;
      do begin
        occupancy(queue_name(write), now, peak);
        samples++;
        if (now != expected) begin
          if (wrong == 0) begin
            report_error($sformatf("%s: %s.NOW %0d in cycle %0d, expected it to stay %0d", when, queue_name(write),
                                   now, core_cycle, expected));
          end
          wrong++;
        end
      end while (core_cycle - start < cycles);
      note($sformatf("admission: %s: %s.NOW was %0d in %0d of %0d samples over %0d cycles", when, queue_name(write),
                     expected, samples - wrong, samples, cycles));
    endtask

    // Fill one queue in self-refresh with its depth of requests, then send one more of the same direction,
    // which the full queue must hold
    task fill_and_hold(input bit write, ref lmc_axi_txn txns [$], output lmc_axi_txn held,
                       input longint held_line = -1);
      int unsigned depth;
      int unsigned now;
      int unsigned peak;
      longint      start;
      depth = write ? write_depth : read_depth;
      for (int unsigned index = 0; index < depth; index++) begin
        txns.push_back(send_line(write, fresh_line(), index % 8));
      end
      if (held_line < 0) begin
        held_line = fresh_line();
      end
      held = send_line(write, held_line, 7);
      txns.push_back(held);
      start = core_cycle;
      wait_occupancy(write, depth, start, FILL_LIMIT, now);
      env.board.core_cycles(100);
      occupancy(queue_name(write), now, peak);
      note($sformatf("admission: %0d %s sent in self-refresh, %s.NOW %0d of %0d after %0d cycles; the last one %s",
                     depth + 1, choose(write, "writes", "reads"), queue_name(write), now, depth, core_cycle - start,
                     choose(held.request_cycle < 0, "waits at the AXI port",
                            $sformatf("was handshaken in cycle %0d and is held", held.request_cycle))));
      if (now != depth) begin
        report_error($sformatf("stimulus not produced: %s.NOW %0d after %0d %s in self-refresh, expected the depth %0d",
                               queue_name(write), now, depth + 1, choose(write, "writes", "reads"), depth));
      end
      if (held.done) begin
        report_error($sformatf("%s answered although the full %s queue has no entry for it", held.describe(),
                               choose(write, "write", "read")));
      end
    endtask

    // Send requests of the other direction behind the held one and expect them queued within PASS_LIMIT cycles
    task expect_passing(input bit write, input int unsigned count, ref lmc_axi_txn passing [$], input string name);
      lmc_axi_txn sent [$];
      int unsigned now;
      longint      start;
      start = core_cycle;
      for (int unsigned index = 0; index < count; index++) begin
        sent.push_back(send_line(write, fresh_line(), index % 8));
      end
      wait_occupancy(write, count, start, PASS_LIMIT, now);
      measure(name, real'(now), real'(count), 1'b0,
              $sformatf("%s.NOW %0d cycles after %0d %s to other lines were sent behind the held %s, %0d of them handshaken",
                        queue_name(write), core_cycle - start, count, choose(write, "writes", "reads"),
                        choose(write, "read", "write"), handshakes(sent)));
      foreach (sent[index]) passing.push_back(sent[index]);
    endtask

    // Read every line the writes wrote, so that the scoreboard compares their data
    task read_back(ref lmc_axi_txn txns [$]);
      int unsigned count;
      count = 0;
      foreach (txns[index]) begin
        if (txns[index].write) begin
          void'(env.line_read(txns[index].line_of(0), index % 8));
          count++;
        end
      end
      env.wait_idle(20000);
      note($sformatf("admission: %0d written lines read back", count));
    endtask

    // Check that a read behind a held write to its line returned that write's data
    function void expect_held_data(lmc_axi_txn read, lmc_axi_txn held);
      if (!read.done || !held.done) begin
        report_error($sformatf("held write (%0s) or the read of its line (%0s) not answered after the drain",
                               choose(held.done, "answered", "open"), choose(read.done, "answered", "open")));
      end else if (read.resp[0] != RESP_OKAY || read.rdata[0] != held.data[0]) begin
        report_error($sformatf("read of the held write's line: RRESP %0d, low bytes %h, expected OKAY and the held write's %h",
                               read.resp[0], read.rdata[0][127:0], held.data[0][127:0]));
      end else begin
        note("admission: the read of the held write's line returned the held write's data");
      end
    endfunction
  endclass

  // Reads pass a write held on the full write queue
  class test_held_write_reads_pass extends lmc_admission_test;
    virtual task run();
      lmc_axi_txn writes [$];
      lmc_axi_txn reads [$];
      lmc_axi_txn held;
      boot_reset_values();
      enter_self_refresh();
      fill_and_hold(1'b1, writes, held);
      expect_passing(1'b0, PASSING, reads, "queue_reads_past_held_write");
      hold_occupancy(1'b1, write_depth, 40, "reads sent behind the held write");
      if (held.done) report_error("the held write was answered in self-refresh");
      leave_self_refresh();
      env.wait_queues_empty();
      read_back(writes);
      env.finish();
    endtask
  endclass

  // Writes pass a read held on the full read queue
  class test_held_read_writes_pass extends lmc_admission_test;
    virtual task run();
      lmc_axi_txn reads [$];
      lmc_axi_txn writes [$];
      lmc_axi_txn held;
      boot_reset_values();
      enter_self_refresh();
      fill_and_hold(1'b0, reads, held);
      expect_passing(1'b1, PASSING, writes, "queue_writes_past_held_read");
      hold_occupancy(1'b0, read_depth, 40, "writes sent behind the held read");
      if (held.done) report_error("the held read was answered in self-refresh");
      leave_self_refresh();
      env.wait_queues_empty();
      read_back(writes);
      env.finish();
    endtask
  endclass

  // A read to the line of a held write stays behind it, and the reads behind that read too
  class test_held_write_same_line extends lmc_admission_test;
    virtual task run();
      lmc_axi_txn writes [$];
      lmc_axi_txn reads [$];
      lmc_axi_txn held;
      lmc_axi_txn same_line;
      longint     target [2];
      boot_reset_values();

      // Write both target lines first, so that old data differs from the held write's
      foreach (target[index]) begin
        target[index] = fresh_line();
        void'(env.line_write(target[index], random_line(), '1, 0));
      end
      env.wait_queues_empty();

      // Round 1: the read right behind the held write touches its line
      note("admission: round 1, a read of the held write's line and 7 reads of other lines behind it");
      enter_self_refresh();
      fill_and_hold(1'b1, writes, held, target[0]);
      same_line = env.line_read(target[0], 6);
      for (int index = 0; index < PASSING - 1; index++) reads.push_back(env.line_read(fresh_line(), index % 6));
      hold_occupancy(1'b0, 0, PASS_LIMIT, "read of the held write's line, then reads of other lines");
      leave_self_refresh();
      env.wait_queues_empty();
      expect_held_data(same_line, held);

      // Round 2: reads of other lines pass first, then a read of the held line stops those behind it
      note("admission: round 2, 4 reads of other lines, then a read of the held write's line and 3 more reads");
      enter_self_refresh();
      fill_and_hold(1'b1, writes, held, target[1]);
      expect_passing(1'b0, PASSING / 2, reads, "queue_reads_past_held_write_same_line");
      same_line = env.line_read(target[1], 6);
      for (int index = 0; index < PASSING / 2 - 1; index++) reads.push_back(env.line_read(fresh_line(), index % 6));
      hold_occupancy(1'b0, PASSING / 2, PASS_LIMIT, "read of the held write's line behind 4 passing reads");
      leave_self_refresh();
      env.wait_queues_empty();
      expect_held_data(same_line, held);
      read_back(writes);
      env.finish();
    endtask
  endclass

  // Random traffic with writes held on the full write queue and a high mark the queue never reaches
  //
  // The reduced build resets WR_HIGH_MARK above its queue depth and WR_LOW_MARK to it. This test
  // programs the high mark above the depth in any build, with the low mark at its reset value or at
  // the depth, and checks the wait bound of the reset AGE_CAP while reads pass the held writes.
  class test_held_write_wait extends lmc_policy_test;
    localparam longint TRAFFIC_CYCLES = 20000;

    bit                low_at_depth;
    int unsigned       write_depth;
    lmc_policy_request reads_waiting [$];
    longint            passes;
    longint            held_cycles;

    function new(input bit low_at_depth);
      this.low_at_depth = low_at_depth;
    endfunction

    // Send one full-line request to a random line that no open request touches
    function void send_random(input bit write);
      longint            line_index;
      int unsigned       layer;
      int unsigned       bank;
      int unsigned       row;
      int unsigned       col;
      lmc_policy_request request;
      do begin
        line_index = longint'({$urandom, $urandom} & 64'h0FFF_FFFF_FFFF) % env.model.capacity_lines;
      end while (pool.read_busy.exists(line_index) || pool.write_busy.exists(line_index));
      env.map.decode(line_index, layer, bank, row, col);
      request = pool.send(write, layer, bank, row, col, chance(20) ? 15 : $urandom % 8,
                          choose(write, "write", "read"));
      if (request != null && !write) reads_waiting.push_back(request);
    endfunction

    // Writes handshaken long enough ago to be queued, without a WR at or before a cycle, among those
    // handshaken up to a cycle
    function int unsigned unissued_writes(input longint at_cycle, input longint handshake_by);
      int unsigned count;
      count = 0;
      foreach (pool.open[index]) begin
        lmc_policy_request write;
        write = pool.open[index];
        if (!write.txn.write || write.start_cycle() < 0) continue;
        if (write.watch.col_cycle >= 0 && write.watch.col_cycle <= at_cycle) continue;
        if (write.start_cycle() + ENQUEUE_CYCLES <= handshake_by) count++;
      end
      return count;
    endfunction

    // Count the reads whose RD issued while more writes older than the read than the queue holds had no WR,
    // so that one of them was outside the queue when the read was queued
    function void find_passes();
      for (int index = reads_waiting.size() - 1; index >= 0; index--) begin
        lmc_policy_request read;
        read = reads_waiting[index];
        if (read.watch.col_cycle < 0) begin
          if (read.txn.done) reads_waiting.delete(index);
          continue;
        end
        if (unissued_writes(read.watch.col_cycle, read.start_cycle()) > write_depth) passes++;
        reads_waiting.delete(index);
      end
    endfunction

    virtual task run();
      write_depth          = queue_entries("wr_entries");
      env.cfg.wr_high_mark = (3 * write_depth > MARK_MAX) ? MARK_MAX : 3 * write_depth;
      if (low_at_depth) env.cfg.wr_low_mark = write_depth;
      boot_defaults(4, 1'b0);
      note($sformatf("held write: %0d write entries, WR_HIGH_MARK %0d, WR_LOW_MARK %0d, up to %0d writes and 64 reads open",
                     write_depth, env.cfg.wr_high_mark, env.cfg.wr_low_mark, write_depth + 32));
      passes      = 0;
      held_cycles = 0;
      for (longint cycle = 0; cycle < TRAFFIC_CYCLES; cycle++) begin
        for (int tries = 0; tries < 2; tries++) begin
          bit write;
          write = chance(50);
          if (write && pool.outstanding("write") < write_depth + 32) send_random(1'b1);
          if (!write && pool.outstanding("read") < 64) send_random(1'b0);
        end
        env.board.core_cycles(1);
        find_passes();
        pool.update();
        held_cycles += unissued_writes(core_cycle, core_cycle) > write_depth;
        if ((cycle % 4000) == 3999) begin
          note($sformatf("held write: %0d cycles, %0d reads and %0d writes done, %0d cycles with a write held, %0d reads queued past a held write",
                         cycle + 1, env.axi.reads_done, env.axi.writes_done, held_cycles, passes));
        end
      end
      pool.drain();
      find_passes();
      report_figure("sched_held_write_cycles", real'(held_cycles),
                    $sformatf("cycles of %0d with more than %0d handshaken writes without a WR", TRAFFIC_CYCLES,
                              write_depth));
      measure("sched_held_write_reads_passed", real'(passes), 1.0, 1'b0,
              "reads whose RD came while a write older than them was outside the full write queue");
      check_waits("sched_held_write_worst_wait",
                  $sformatf("AXI handshake to column command, AGE_CAP %0d, HIT_LIMIT %0d, WR_HIGH_MARK %0d above %0d entries",
                            env.cfg.age_cap, env.cfg.hit_limit, env.cfg.wr_high_mark, write_depth));
      env.finish();
    endtask
  endclass

  // Mixed traffic to a few hot lines with WR_LOW_MARK at or above WR_HIGH_MARK
  class test_mark_order extends lmc_admission_test;
    localparam int unsigned BURSTS   = 4000;
    localparam int unsigned ROUND    = 200;
    localparam int unsigned OPEN_MAX = 32;

    int unsigned high_mark;
    int unsigned low_mark;
    longint      last_done;
    longint      last_progress;
    lmc_axi_txn  open_txns [$];

    function new(input int unsigned high_mark, input int unsigned low_mark);
      this.high_mark = high_mark;
      this.low_mark  = low_mark;
    endfunction

    // Fail the case when a request stays open for HANG_CYCLES cycles after its handshake, or when
    // requests are open and no response came for that long
    task check_progress(output bit hung);
      longint      done;
      int unsigned read_now;
      int unsigned write_now;
      int unsigned peak;
      int unsigned reads;
      int unsigned writes;
      bit          stuck;
      hung = 1'b0;
      while (open_txns.size() != 0 && open_txns[0].done) void'(open_txns.pop_front());
      done = env.axi.reads_done + env.axi.writes_done;
      if (done != last_done || env.axi.idle()) begin
        last_done     = done;
        last_progress = core_cycle;
      end
      stuck = open_txns.size() != 0 && open_txns[0].request_cycle >= 0 &&
              core_cycle - open_txns[0].request_cycle >= HANG_CYCLES;
      if (!stuck && core_cycle - last_progress < HANG_CYCLES) return;
      hung   = 1'b1;
      reads  = 0;
      writes = 0;
      foreach (env.monitor.col_log[index]) begin
        if (core_cycle - env.monitor.col_log[index].cycle > HANG_CYCLES) continue;
        reads  += !env.monitor.col_log[index].write;
        writes += env.monitor.col_log[index].write;
      end
      occupancy("RD_OCC", read_now, peak);
      occupancy("WR_OCC", write_now, peak);
      report_error($sformatf("hang: %s, with %0d reads and %0d writes open, RD_OCC.NOW %0d, WR_OCC.NOW %0d, %0d RD and %0d WR in the last %0d cycles",
                             stuck ? $sformatf("%s handshaken in cycle %0d still open in cycle %0d", open_txns[0].describe(),
                                               open_txns[0].request_cycle, core_cycle)
                                   : $sformatf("no response from cycle %0d to %0d", last_progress, core_cycle),
                             env.axi.reads_open, env.axi.writes_open, read_now, write_now, reads, writes, HANG_CYCLES));
    endtask

    function void send_burst(input bit write);
      lmc_axi_txn txn;
      txn = env.traffic.make(write);
      env.axi.send(txn);
      open_txns.push_back(txn);
    endfunction

    virtual task run();
      int unsigned sent;
      int unsigned bursts;
      bit          hung;
      env.cfg.wr_high_mark = high_mark;
      env.cfg.wr_low_mark  = low_mark;
      boot_reset_values();
      if (!$value$plusargs("bursts=%d", bursts)) bursts = BURSTS;

      // Single full-size beats, full or partly strobed, to a few hot lines inside a window of lines
      env.traffic.base_line       = 4096 * longint'($urandom % 4096);
      env.traffic.window_lines    = 64;
      env.traffic.hot_lines       = 8;
      env.traffic.hot_percent     = 60;
      env.traffic.partial_percent = 30;
      void'($value$plusargs("window_lines=%d", env.traffic.window_lines));
      void'($value$plusargs("hot_lines=%d", env.traffic.hot_lines));
      void'($value$plusargs("hot_percent=%d", env.traffic.hot_percent));
      void'($value$plusargs("partial_percent=%d", env.traffic.partial_percent));
      env.traffic.narrow_percent  = 0;
      env.traffic.long_percent    = 0;
      env.traffic.wrap_percent    = 0;
      env.traffic.fixed_percent   = 0;
      env.traffic.empty_percent   = 0;
      env.traffic.lock_percent    = 0;
      env.traffic.beyond_percent  = 0;
      note($sformatf("marks: %0d bursts in rounds of %0d, %0d hot lines in a window of %0d, %0d%% of bursts hot, %0d%% of beats partly strobed, %0d reads and %0d writes open at most",
                     bursts, ROUND, env.traffic.hot_lines, env.traffic.window_lines, env.traffic.hot_percent,
                     env.traffic.partial_percent, OPEN_MAX, OPEN_MAX));
      fill_lines(env.traffic.base_line, env.traffic.window_lines);

      // Send the bursts in rounds and let the channel go idle after each one, so that every round
      // ends in a drain with reads and writes still queued
      sent          = 0;
      last_done     = env.axi.reads_done + env.axi.writes_done;
      last_progress = core_cycle;
      for (int unsigned round = 0; sent < bursts; round++) begin
        int unsigned round_end;
        round_end = sent + ROUND;
        while (sent < round_end && sent < bursts) begin
          if (env.axi.reads_open < OPEN_MAX && chance(50)) begin
            send_burst(1'b0);
            sent++;
          end
          if (env.axi.writes_open < OPEN_MAX && chance(50)) begin
            send_burst(1'b1);
            sent++;
          end
          env.board.core_cycles(1);
          check_progress(hung);
          if (hung) return;
        end
        while (!env.axi.idle()) begin
          env.board.core_cycles(1);
          check_progress(hung);
          if (hung) return;
        end
        if ((round % 5) == 4) begin
          note($sformatf("marks: %0d rounds, %0d bursts sent, %0d reads and %0d writes done", round + 1, sent,
                         env.axi.reads_done, env.axi.writes_done));
        end
      end
      note($sformatf("marks: WR_HIGH_MARK %0d and WR_LOW_MARK %0d, every one of %0d bursts answered", high_mark,
                     low_mark, sent));
      env.finish();
    endtask
  endclass

  // ERR_DECERR counts every access beyond the capacity, with both directions offered together
  class test_decerr_count extends lmc_test;
    localparam int unsigned BURSTS = 100;

    bit send_writes;
    bit send_reads;

    function new(input bit send_writes, input bit send_reads);
      this.send_writes = send_writes;
      this.send_reads  = send_reads;
    endfunction

    // One INCR burst of 1 to 4 full lines above the capacity, inside one 4 KB page
    function lmc_axi_txn beyond_burst(input bit write);
      lmc_axi_txn txn;
      longint     line_index;
      txn       = new();
      txn.write = write;
      txn.id    = $urandom % 16;
      txn.qos   = $urandom % 16;
      txn.size  = 6;
      txn.burst = 1;
      txn.len   = $urandom % 4;
      line_index = env.model.capacity_lines + ($urandom % 65536);
      line_index = (line_index & ~longint'(63)) + ($urandom % (64 - txn.len));
      txn.addr = line_index << 6;
      if (write) begin
        for (int unsigned beat = 0; beat <= txn.len; beat++) begin
          txn.data.push_back(random_line());
          txn.strb.push_back('1);
        end
      end
      return txn;
    endfunction

    virtual task run();
      lmc_axi_txn  txns [$];
      logic [31:0] count_before;
      logic [31:0] count_after;
      longint      expected;
      longint      first_request;
      longint      last_request;
      longint      last_response;
      int unsigned wrong;
      string       mode;
      mode = send_writes && send_reads ? "mixed" : send_writes ? "writes" : "reads";
      configure(4, 1'b0);
      env.cfg.capacity_log2 = 10 + $urandom % 10;
      env.boot();
      env.axi.no_backpressure();
      env.apb.read(REG_ERR_DECERR, count_before);

      // Offer every burst at once, so that AW and AR run back to back beside each other
      expected = 0;
      for (int index = 0; index < BURSTS; index++) begin
        if (send_writes) txns.push_back(beyond_burst(1'b1));
        if (send_reads) txns.push_back(beyond_burst(1'b0));
      end
      foreach (txns[index]) begin
        txns[index].compute_beats();
        for (int unsigned beat = 0; beat <= txns[index].len; beat++) begin
          expected += txns[index].line_of(beat) >= env.model.capacity_lines && txns[index].starts_access(beat);
        end
        env.axi.send(txns[index]);
      end
      note($sformatf("decerr: capacity 2^%0d blocks, %0d bursts (%s) with %0d accesses beyond it offered at once",
                     env.cfg.capacity_log2, txns.size(), mode, expected));
      env.wait_idle(20000);

      // Read the counter right after the last response
      env.apb.read(REG_ERR_DECERR, count_after);
      first_request = -1;
      last_request  = -1;
      last_response = -1;
      wrong         = 0;
      foreach (txns[index]) begin
        lmc_axi_txn txn;
        txn = txns[index];
        if (first_request < 0 || txn.request_cycle < first_request) first_request = txn.request_cycle;
        if (txn.request_cycle > last_request) last_request = txn.request_cycle;
        if (txn.done_cycle > last_response) last_response = txn.done_cycle;
        foreach (txn.resp[beat]) wrong += txn.resp[beat] != RESP_DECERR || (!txn.write && txn.rdata[beat] != '0);
      end
      note($sformatf("decerr: requests handshaken in cycles %0d to %0d, last response in cycle %0d, ERR_DECERR read by cycle %0d",
                     first_request, last_request, last_response, core_cycle));
      if (wrong != 0) begin
        report_error($sformatf("%0d responses beyond the capacity were not DECERR with zero data", wrong));
      end
      report_figure({"decerr_count_", mode}, real'(count_after - count_before),
                    $sformatf("ERR_DECERR rise for %0d accesses beyond the capacity", expected));
      if (longint'(count_after - count_before) != expected) begin
        report_error($sformatf("ERR_DECERR rose by %0d for %0d accesses beyond the capacity (%s)", count_after - count_before,
                               expected, mode));
      end
      env.finish();
    endtask
  endclass

  function automatic lmc_test lmc_admission_test_factory(input string name);
    case (name)
      "queue_held_write_reads_pass": begin
        test_held_write_reads_pass test = new();
        return test;
      end
      "queue_held_read_writes_pass": begin
        test_held_read_writes_pass test = new();
        return test;
      end
      "queue_held_write_same_line": begin
        test_held_write_same_line test = new();
        return test;
      end
      "sched_held_write_wait": begin
        test_held_write_wait test = new(1'b0);
        return test;
      end
      "sched_held_write_wait_low_at_depth": begin
        test_held_write_wait test = new(1'b1);
        return test;
      end
      "sched_marks_equal_1": begin
        test_mark_order test = new(1, 1);
        return test;
      end
      "sched_marks_equal_9": begin
        test_mark_order test = new(9, 9);
        return test;
      end
      "sched_marks_equal_40": begin
        test_mark_order test = new(40, 40);
        return test;
      end
      "sched_marks_low_above_high": begin
        test_mark_order test = new(12, 30);
        return test;
      end
      "decerr_count_mixed": begin
        test_decerr_count test = new(1'b1, 1'b1);
        return test;
      end
      "decerr_count_writes": begin
        test_decerr_count test = new(1'b1, 1'b0);
        return test;
      end
      "decerr_count_reads": begin
        test_decerr_count test = new(1'b0, 1'b1);
        return test;
      end
      default: return null;
    endcase
  endfunction

endpackage
