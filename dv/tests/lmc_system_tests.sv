// Loimaa-MC error, scheduling, reset and performance tests

package lmc_system_tests_pkg;
  import lmc_pkg::*;
  import lmc_tb_pkg::*;
  import lmc_test_base_pkg::*;

  // Double-bit error inside a partial-write read-modify-write
  class test_ecc_dbe_in_rmw extends lmc_test;
    virtual task run();
      longint                        line_index;
      logic [LMC_LINE_BITS-1:0]      first;
      logic [LMC_AXI_STRB_WIDTH-1:0] strb;
      logic [71:0]                   stored;
      lmc_axi_txn                    txn;
      env.boot();
      env.axi.no_backpressure();
      line_index = line_at(2, 9, 321, 17);
      first      = random_line();
      void'(env.line_write(line_index, first, '1, 0));
      env.wait_queues_empty();
      for (int word = 0; word < LMC_WORDS; word++) begin
        stored = env.stored_word(line_index, word);
        if (stored != {ecc_encode(first[word*64 +: 64]), first[word*64 +: 64]}) begin
          report_error($sformatf("stored word %0d is %h, expected the encoded write", word, stored));
        end
      end

      // Two data bits of word 2, then a write that strobes part of it
      note("ecc: double-bit error in word 2, then a partial write to it");
      env.flip_word(line_index, 2, 72'h00_0000_0100_0000_0020);
      strb = '0;
      strb[2*8 +: 8] = 8'h0F;
      strb[5*8 +: 8] = 8'hFF;
      txn = env.line_write(line_index, random_line(), strb, 1);
      env.wait_done(txn);
      txn = env.line_read(line_index, 2);
      env.wait_done(txn);
      env.wait_queues_empty();
      env.check_errors();

      // The poisoned codeword is in the stack
      stored = env.stored_word(line_index, 2);
      if (stored[71:64] != (ecc_encode(stored[63:0]) ^ ECC_POISON)) begin
        report_error($sformatf("word 2 stored as %h, not a poisoned codeword", stored));
      end

      // Reads of any part of the line get SLVERR, a partial write keeps the poison
      note("ecc: reads of the poisoned line, partial and full overwrites");
      txn = env.line_read(line_index, 3);
      env.wait_done(txn);
      env.check_errors();
      txn       = new();
      txn.write = 1'b0;
      txn.id    = 4;
      txn.addr  = (line_index << 6) + 48;
      txn.len   = 0;
      txn.size  = 3;
      txn.burst = 1;
      env.axi.send(txn);
      env.wait_done(txn);
      env.check_errors();
      note("ecc: partial write to the poisoned word");
      strb = '0;
      strb[2*8 +: 8] = 8'hF0;
      txn = env.line_write(line_index, random_line(), strb, 1);
      env.wait_done(txn);
      env.wait_queues_empty();
      env.check_errors();
      txn = env.line_read(line_index, 3);
      env.wait_done(txn);
      env.check_errors();

      // A write that strobes the whole word clears it
      strb = '0;
      strb[2*8 +: 8] = 8'hFF;
      txn = env.line_write(line_index, random_line(), strb, 1);
      env.wait_done(txn);
      txn = env.line_read(line_index, 5);
      env.wait_done(txn);
      env.wait_queues_empty();
      txn = env.line_read(line_index, 5);
      env.wait_done(txn);
      if (txn.resp.size() != 1 || txn.resp[0] != RESP_OKAY) begin
        report_error("read after the full overwrite of the poisoned word is not OKAY");
      end
      env.finish();
    endtask
  endclass

  // Corrected and uncorrectable reads, their log entries and log overflow
  class test_ecc_read_reports extends lmc_test;
    virtual task run();
      lmc_axi_txn txn;
      configure(4, 1'b0);
      env.boot();
      env.axi.no_backpressure();
      fill_lines(0, 16);
      env.wait_queues_empty();

      // One event of each kind, checked one at a time
      note("ecc: single data bit, single check bit, double data bit");
      env.flip_word(3, 4, 72'h00_0000_0000_0000_0400);
      env.flip_word(5, 7, 72'h10_0000_0000_0000_0000);
      env.flip_word(6, 0, 72'h00_8000_0000_0000_0001);
      for (int line_index = 3; line_index <= 6; line_index++) begin
        txn = env.line_read(line_index, 1);
        env.wait_done(txn);
        env.check_errors();
      end

      // Nine corrected reads overflow the log
      note("ecc: error log overflow");
      for (int index = 0; index < 9; index++) begin
        txn = env.line_read(3, 1);
        env.wait_done(txn);
      end
      env.check_errors();

      // Overwrites clear both lines
      void'(env.line_write(3, random_line(), '1, 0));
      void'(env.line_write(6, random_line(), '1, 0));
      env.wait_queues_empty();
      void'(env.line_read(3, 1));
      void'(env.line_read(6, 1));
      env.finish();
    endtask
  endclass

  // Faults planted behind the model's back must be reported
  class test_scoreboard_self_check extends lmc_test;
    virtual task run();
      lmc_axi_txn  txn;
      logic [71:0] silent;
      int unsigned caught [3];
      env.boot();
      env.axi.no_backpressure();
      fill_lines(0, 16);
      env.wait_queues_empty();
      catching = 1'b1;

      // A data bit flipped with its check bits: a valid codeword with the wrong data
      silent = 72'(1) << 9;
      for (int check_bit = 0; check_bit < 8; check_bit++) begin
        silent[64 + check_bit] = ECC_MASK[check_bit][9];
      end
      caught_count = 0;
      env.corrupt_word(3, 1, silent);
      txn = env.line_read(3, 1);
      env.wait_done(txn);
      caught[0] = caught_count;

      // A single-bit error: corrected data, but an error event the model does not expect
      caught_count = 0;
      env.corrupt_word(5, 6, 72'(1) << 20);
      txn = env.line_read(5, 1);
      env.wait_done(txn);
      env.check_errors();
      caught[1] = caught_count;

      // A double-bit error: SLVERR where the model expects OKAY
      caught_count = 0;
      env.corrupt_word(7, 0, (72'(1) << 3) | (72'(1) << 50));
      txn = env.line_read(7, 1);
      env.wait_done(txn);
      caught[2] = caught_count;

      // Forget the planted faults and clear what the controller recorded
      env.check_errors();
      catching = 1'b0;
      env.model.expected_errors.delete();
      env.error_matched.delete();
      foreach (env.int_cleared[index]) env.int_cleared[index] = 0;
      void'(env.line_write(3, random_line(), '1, 0));
      void'(env.line_write(5, random_line(), '1, 0));
      void'(env.line_write(7, random_line(), '1, 0));
      env.wait_queues_empty();
      env.apb.write(REG_CLEAR, CLEAR_COUNTERS | CLEAR_LOG_RESET);
      env.apb.write(REG_INT_CLEAR, 32'hFF);
      note($sformatf("self-check: %0d, %0d and %0d reports for silent corruption, an unexpected CE and an unexpected UE",
                     caught[0], caught[1], caught[2]));
      foreach (caught[index]) begin
        if (caught[index] == 0) begin
          report_error($sformatf("planted fault %0d was not reported", index));
        end
      end
      void'(env.line_read(3, 1));
      void'(env.line_read(5, 1));
      void'(env.line_read(7, 1));
      env.finish();
    endtask
  endclass

  // Layer owning a lane in a cycle, from the last frame start
  function automatic int unsigned lane_layer(lmc_env env, input longint cycle, input int unsigned lane);
    longint      frame_cycles;
    int unsigned slot;
    frame_cycles = ((env.cfg.layers() > 4) ? env.cfg.layers() : 4) / env.cfg.beats_per_cycle();
    slot = int'(((cycle - env.monitor.frame_start_cycle) % frame_cycles) * env.cfg.beats_per_cycle()) + lane;
    return slot % env.cfg.layers();
  endfunction

  // Wait for the next read command at the PHY, leaving the caller at the negedge after it
  task automatic wait_read_command(lmc_env env, output longint cycle);
    longint reads;
    reads = env.monitor.reads;
    do begin
      env.board.core_negedge();
    end while (env.monitor.reads == reads);
    cycle = env.monitor.last_col.cycle;
  endtask

  // One extra read-valid before a burst
  class test_phy_spurious_valid extends lmc_test;
    virtual task run();
      lmc_axi_txn  txn;
      longint      cycle;
      int unsigned rl;
      env.boot();
      env.axi.no_backpressure();
      fill_lines(0, 64);
      env.wait_queues_empty();
      rl = env.cfg.active_timing().rl;
      for (int round = 0; round < 6; round++) begin
        int unsigned lane;
        int unsigned offset;
        longint      target;
        txn = env.line_read(8 * round + 1, 1);
        wait_read_command(env, cycle);

        // Cycle before the burst in the layer's own lane, or the burst's cycle in another lane
        if (round % 2) begin
          offset = rl - 1;
          lane   = (env.monitor.last_col.layer + 2) % 4;
        end else begin
          offset = rl - 2;
          lane   = env.monitor.last_col.layer % 4;
        end
        target = cycle + 1 + offset;
        env.stack.inject_spurious_valid(offset, lane);
        env.model.expect_phy_orphan(lane_layer(env, target, lane));
        note($sformatf("phy: spurious valid in cycle %0d lane %0d, read command in cycle %0d", target, lane, cycle));
        env.wait_done(txn);
        if (txn.resp[0] != RESP_OKAY) begin
          report_error("read next to a spurious valid did not return OKAY");
        end
        for (int index = 0; index < 8; index++) begin
          void'(env.line_read($urandom % 64, 2 + index % 3));
        end
        env.wait_idle();
        env.check_errors();
      end
      env.finish();
    endtask
  endclass

  // A read burst with one beat missing
  class test_phy_missing_beat extends lmc_test;
    virtual task run();
      lmc_axi_txn txn;
      env.boot();
      env.axi.no_backpressure();
      fill_lines(0, 64);
      env.wait_queues_empty();
      for (int round = 0; round < 4; round++) begin
        longint line_index;
        line_index = 9 * round + 2;
        env.stack.drop_beat(round);
        txn = env.line_read(line_index, 1);
        txn.expect_error = 1'b1;
        env.model.expect_error(KIND_PHY, 8'b11 << (2 * round), 8'b11 << (2 * round), line_index, "missing beat");
        env.wait_done(txn);
        for (int index = 0; index < 8; index++) begin
          void'(env.line_read($urandom % 64, 2));
        end
        env.wait_idle();
        env.check_errors();
      end
      env.finish();
    endtask
  endclass

  // Write-to-read turnaround at a layer's last slot, every layer count and rate
  class test_turnaround_last_slot extends lmc_test;
    virtual task run();
      int unsigned layer_counts [3];
      layer_counts = '{2, 4, 8};
      for (int rate = 0; rate < 2; rate++) begin
        foreach (layer_counts[index]) begin
          int unsigned last;
          configure(layer_counts[index], 1'b0, rate == 1);
          env.boot();
          env.axi.no_backpressure();
          last = layer_counts[index] - 1;
          for (int round = 0; round < 60; round++) begin
            lmc_axi_txn txn;
            int unsigned bank;
            bank = $urandom % 16;
            void'(env.line_write(line_at(last, bank, 7, round % 64), random_line(), '1, 0));
            env.board.core_cycles(round % 4);
            txn = env.line_read(line_at(0, (bank + 1) % 16, 7, round % 64), 1);
            void'(env.line_read(line_at(last, bank, 7, round % 64), 2));
            void'(env.line_write(line_at(0, bank, 7, round % 64), random_line(), '1, 0));
            void'(env.line_read(line_at(last, (bank + 2) % 16, 7, round % 64), 3));
            if (round % 3) begin
              env.wait_done(txn, 2000);
            end
          end
          env.wait_idle(20000);
          note($sformatf("turnaround: %s done, %0d stack violations so far", env.cfg.describe(),
                         env.stack.violations()));
          env.finish();
        end
      end
    endtask
  endclass

  // Read wait under a saturating write stream
  class test_write_stream_age_cap extends lmc_test;
    virtual task run();
      lmc_axi_txn reads [$];
      lmc_watch   watches [$];
      longint     worst;
      int unsigned peak;
      env.cfg.age_cap = 128;
      env.boot();
      env.axi.no_backpressure();
      for (int cycle = 0; cycle < 9000; cycle++) begin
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
          watches.push_back(env.monitor.watch(1'b0, layer, bank, row, col, -1));
          reads.push_back(env.line_read(line_index, 8 + ($urandom % 4)));
        end
        env.board.core_cycles(1);
      end
      env.wait_idle();
      worst = 0;
      foreach (reads[index]) begin
        longint wait_cycles;
        if (watches[index].col_cycle < 0) begin
          report_error($sformatf("read %0d never reached the PHY", index));
          continue;
        end
        wait_cycles = watches[index].col_cycle - reads[index].request_cycle;
        if (wait_cycles > worst) worst = wait_cycles;
      end
      write_queue_peak(peak);
      note($sformatf("age cap: %0d reads, worst wait %0d cycles, write queue peak %0d", reads.size(), worst, peak));
      measure("sched_write_stream_age_cap", real'(worst), real'(env.cfg.age_cap + 64), 1'b1, "worst read wait");
      if (peak < env.cfg.wr_high_mark) begin
        report_error($sformatf("write stream never reached the high watermark: peak %0d", peak));
      end
      env.finish();
    endtask
  endclass

  // Requests to the bank whose refresh is forced
  //
  // Row hits keep the bank at the refresh pointer of layer 0 busy, so its refresh never finds the
  // bank idle and must be forced. AGE_CAP keeps its reset value, because the bound holds at the defaults.
  class test_refresh_age_cap extends lmc_test;
    lmc_axi_txn reads [$];
    lmc_watch   watches [$];
    bit         polling;
    int         register_peak;

    // Highest debt of layer 0 in the controller's own register
    task poll_debt();
      logic [31:0] value;
      while (polling) begin
        env.apb.read(REG_REF_DEBT0, value);
        if (int'($signed(value[4:0])) > register_peak) register_peak = int'($signed(value[4:0]));
      end
    endtask

    virtual task run();
      int          pointer_open;
      int          debt_peak;
      int          debt_before;
      longint      refreshes_seen;
      int unsigned polite_with_queued;
      int unsigned refreshes_with_queued;
      longint      worst;
      longint      worst_other;
      lmc_axi_txn  open_reads [longint];
      default_wait_limits();
      env.boot();
      check_wait_limits();
      env.axi.no_backpressure();
      debt_peak             = 0;
      debt_before           = 0;
      register_peak         = -8;
      refreshes_seen        = env.monitor.refpb[0];
      polite_with_queued    = 0;
      refreshes_with_queued = 0;
      polling               = 1'b1;
      fork
        poll_debt();
      join_none
      for (int cycle = 0; cycle < 8000; cycle++) begin
        int unsigned pointer;

        // Classify each refresh of layer 0 by what its bank still had queued
        if (env.monitor.refpb[0] != refreshes_seen) begin
          int unsigned waiting;
          int unsigned bank;
          bank    = refreshes_seen % 16;
          waiting = 0;
          foreach (reads[index]) begin
            if (watches[index].layer == 0 && watches[index].bank == bank && watches[index].col_cycle < 0 &&
                reads[index].request_cycle >= 0 && reads[index].request_cycle + 4 <= core_cycle) begin
              waiting++;
            end
          end
          if (waiting != 0) begin
            refreshes_with_queued++;
            if (debt_before < 5) begin
              polite_with_queued++;
              if (polite_with_queued <= 3) begin
                note($sformatf("refresh of layer 0 bank %0d at debt %0d with %0d requests to the bank queued",
                               bank, debt_before, waiting));
              end
            end
          end
          refreshes_seen = env.monitor.refpb[0];
        end
        debt_before = env.stack.refresh_debt(0);
        if (debt_before > debt_peak) debt_peak = debt_before;

        // Six row hits open to the pointer bank, and light traffic to the other layers
        pointer      = env.monitor.refpb[0] % 16;
        pointer_open = 0;
        foreach (reads[index]) begin
          if (!reads[index].done && watches[index].layer == 0 && watches[index].bank == pointer) pointer_open++;
        end
        while (pointer_open < 6 || env.axi.reads_open < 14) begin
          longint      line_index;
          int unsigned layer;
          int unsigned bank;
          int unsigned row;
          int unsigned col;
          if (pointer_open < 6) begin
            layer = 0;
            bank  = pointer;
            row   = 40 + pointer;
            pointer_open++;
          end else begin
            layer = 1 + $urandom % 3;
            bank  = $urandom % 16;
            row   = 1000 + $urandom % 4096;
          end
          col        = $urandom % 64;
          line_index = line_at(layer, bank, row, col);
          if (open_reads.exists(line_index) && !open_reads[line_index].done) continue;
          watches.push_back(env.monitor.watch(1'b0, layer, bank, row, col, -1));
          reads.push_back(env.line_read(line_index, $urandom % 16));
          open_reads[line_index] = reads[reads.size() - 1];
        end
        env.board.core_cycles(1);
      end
      polling = 1'b0;
      env.wait_idle();
      env.board.core_cycles(100);

      // Waits, against the bound for the forced bank's requests
      worst       = 0;
      worst_other = 0;
      foreach (reads[index]) begin
        longint wait_cycles;
        if (watches[index].col_cycle < 0) begin
          report_error($sformatf("read %0d never reached the PHY", index));
          continue;
        end
        wait_cycles = watches[index].col_cycle - reads[index].request_cycle;
        if (watches[index].layer != 0) begin
          if (wait_cycles > worst_other) worst_other = wait_cycles;
          continue;
        end
        if (wait_cycles > worst) worst = wait_cycles;
        if (wait_cycles > env.cfg.age_cap + 64) begin
          string refresh_cycles;
          refresh_cycles = "";
          foreach (env.monitor.refreshes[entry]) begin
            if (env.monitor.refreshes[entry].layer == 0 && env.monitor.refreshes[entry].bank == watches[index].bank &&
                env.monitor.refreshes[entry].cycle >= reads[index].request_cycle &&
                env.monitor.refreshes[entry].cycle <= watches[index].col_cycle) begin
              refresh_cycles = {refresh_cycles, $sformatf(" %0d", env.monitor.refreshes[entry].cycle)};
            end
          end
          note($sformatf("read to layer 0 bank %0d row %0d: AR in cycle %0d, RD in cycle %0d, REFPB to the bank in cycles%s",
                         watches[index].bank, watches[index].row, reads[index].request_cycle, watches[index].col_cycle,
                         choose(refresh_cycles == "", " (none)", refresh_cycles)));
        end
      end
      note($sformatf("refresh age cap: %0d reads, worst wait %0d on layer 0 and %0d elsewhere, %0d refreshes of layer 0 with requests queued, peak debt %0d in the stack model and %0d in REF_DEBT0",
                     reads.size(), worst, worst_other, refreshes_with_queued, debt_peak, register_peak));
      measure("sched_refresh_age_cap", real'(worst), real'(env.cfg.age_cap + 64), 1'b1,
              "worst wait of a request to the bank being refreshed");
      if (refreshes_with_queued < 5) begin
        report_error($sformatf("only %0d refreshes went to a bank with queued requests, the forced case was not reached",
                               refreshes_with_queued));
      end
      if (polite_with_queued != 0) begin
        report_error($sformatf("%0d polite refreshes of layer 0 (debt below 5) went to a bank with queued requests",
                               polite_with_queued));
      end
      env.finish();
    endtask
  endclass

  // Core reset in mid-traffic, then accesses in the first cycle after it
  class test_reset_core extends lmc_test;
    virtual task run();
      int unsigned lengths [3];
      lengths = '{1, 2, 40};
      env.check_port_open = 1'b1;
      env.boot();
      foreach (lengths[round]) begin
        lmc_axi_txn  write_txn;
        lmc_axi_txn  read_txn;
        lmc_axi_txn  probe;
        logic [31:0] value;
        logic [31:0] sched_value;
        bit          error;
        bit          aborted;
        bit          apb_error;
        env.traffic.window_lines = 256;
        for (int index = 0; index < 400; index++) begin
          env.axi.send(env.traffic.make(chance(50)));
        end
        env.board.core_cycles(100 + $urandom % 200);

        // Reset with an APB write to a shadow register in flight
        note($sformatf("reset: core reset of %0d cycles with %0d reads and %0d writes open", lengths[round],
                       env.axi.reads_open, env.axi.writes_open));
        sched_value = SCHED_RESET ^ 32'h0000_0101;
        fork
          env.apb.transfer(1'b1, REG_SCHED, sched_value, value, apb_error, aborted);
          begin
            env.board.core_cycles($urandom % 3);
            env.board.core_negedge();
            env.board.init_started(1'b0);
            env.board.core_reset(1'b0);
            env.axi.abandon();
            env.board.core_cycles(lengths[round]);
            env.board.core_negedge();
          end
        join
        if (lengths[round] > 10) begin
          env.apb.read(REG_STATUS, value, 1'b1);
        end
        env.board.core_reset(1'b1);
        env.monitor.reset();
        env.build_model();

        // Requests waiting in the first cycle after the reset
        env.board.core_cycles(1);
        env.axi.no_backpressure();
        write_txn = env.line_write(77, random_line(), '1, 5);
        read_txn  = env.line_read(1234, 6);
        env.apb.transfer(1'b0, REG_SCHED, '0, value, error, aborted);
        env.board.pclk_cycles(8);

        // Either the reset cleared the write or the write came after it
        env.apb.read(REG_SCHED, value);
        if (value != SCHED_RESET) begin
          report_error($sformatf("SCHED is 0x%08h after the core reset, expected the reset value", value));
        end
        env.board.core_cycles(4);
        if (write_txn.request_cycle >= 0 || read_txn.request_cycle >= 0) begin
          report_error("AXI request accepted before initialization");
        end
        env.configure_stack();
        env.program_registers();
        env.boot_start();
        env.wait_done(write_txn);
        env.wait_done(read_txn);
        probe = env.line_read(77, 5);
        env.wait_done(probe);
        env.axi.bready_percent = 80;
        env.axi.rready_percent = 80;
        env.axi.gap_percent    = 10;
        env.axi.max_delay      = 6;
        random_traffic(300, 64);
        env.finish();
      end
    endtask
  endclass

  // APB reset in mid-traffic, then an APB access in its first cycle after
  class test_reset_apb extends lmc_test;
    virtual task run();
      env.boot();
      env.traffic.window_lines = 256;
      for (int round = 0; round < 4; round++) begin
        logic [31:0] old_value;
        logic [31:0] new_value;
        logic [31:0] value;
        bit          error;
        bit          aborted;
        longint      start;
        lmc_axi_txn  probe;
        for (int index = 0; index < 120; index++) begin
          env.axi.send(env.traffic.make(chance(50)));
        end
        env.board.core_cycles(100);
        old_value = env.cfg.page_idle + round;
        new_value = old_value + 100;
        note($sformatf("reset: APB reset during a write of PAGE with %0d reads and %0d writes open",
                       env.axi.reads_open, env.axi.writes_open));
        fork
          env.apb.transfer(1'b1, REG_PAGE, new_value, value, error, aborted);
          begin
            env.board.pclk_cycles(1 + $urandom % 5);
            env.board.apb_reset(1'b0);
            for (int cycle = 0; cycle < 3; cycle++) begin
              env.board.pclk_cycles(1);
              if (env.apb.vif.pready || env.apb.vif.pslverr || env.apb.vif.prdata != '0) begin
                report_error("APB outputs not low during the APB reset");
              end
            end
            env.apb.idle();
            env.board.apb_reset(1'b1);
          end
        join

        // First cycle after the APB reset ends, with an AXI read beside it
        env.board.pclk_cycles(2);
        start = core_cycle;
        probe = env.line_read(env.traffic.base_line + $urandom % 256, 13);
        env.apb.transfer(1'b0, REG_PAGE, '0, value, error, aborted, 1'b1);
        if (error || aborted) begin
          report_error("first APB read after the APB reset failed");
        end
        if (value != old_value && value != new_value) begin
          report_error($sformatf("PAGE reads 0x%08h after an interrupted write of 0x%08h over 0x%08h", value,
                                 new_value, old_value));
        end
        note($sformatf("reset: first APB read took %0d core cycles, PAGE 0x%0h", core_cycle - start, value));
        env.apb.write(REG_PAGE, old_value + 1);
        env.apb.expect_read(REG_PAGE, old_value + 1);
        env.apb.expect_read(REG_SCHED, SCHED_RESET);
        env.apb.expect_read(REG_AGE_CAP, env.cfg.age_cap);
        env.wait_done(probe);
        env.wait_idle();
      end
      env.finish();
    endtask
  endclass

  // Slot use under uniformly random 64-byte reads
  class test_slot_use extends lmc_test;
    virtual task run();
      real         use_fraction;
      real         drained_fraction;
      real         counter_fraction;
      longint      window;
      logic [31:0] slots;
      logic [31:0] data_slots;
      longint      total;
      configure(4, 1'b0);
      env.boot();
      env.axi.no_backpressure();
      env.traffic.window_lines   = env.model.capacity_lines;
      env.traffic.narrow_percent = 0;
      env.traffic.long_percent   = 0;
      env.traffic.wrap_percent   = 0;
      env.traffic.fixed_percent  = 0;
      env.traffic.beyond_percent = 0;

      // Warm up, then measure over a fixed number of reads
      for (int unsigned count = 0; count < 20000; count++) begin
        while (env.axi.reads_open >= 64) begin
          env.board.core_cycles(1);
        end
        env.axi.send(env.traffic.make(1'b0));
        if (count == 2000) begin
          env.apb.write(REG_CLEAR, CLEAR_COUNTERS);
          env.stack.mark_stats();
          window = core_cycle;
        end
        if ((count % 5000) == 4999) begin
          note($sformatf("slot use: %0d reads sent, %0.1f%% so far", count + 1, 100.0 * env.stack.slot_use(-1)));
        end
      end
      use_fraction = env.stack.slot_use(-1);
      window       = core_cycle - window;
      env.wait_idle();
      drained_fraction = env.stack.slot_use(-1);

      // The controller's own counters over the same window
      env.apb.read(REG_SLOTS, slots);
      total = 0;
      for (int layer = 0; layer < 4; layer++) begin
        env.apb.read(REG_SLOT_DATA + 12'(4 * layer), data_slots);
        total += data_slots;
      end
      counter_fraction = (slots == 0) ? 0.0 : real'(total) / real'(slots);
      note($sformatf("slot use: stack model %0.2f%%, counters %0.2f%% after the drain", 100.0 * drained_fraction,
                     100.0 * counter_fraction));
      if (counter_fraction - drained_fraction > 0.02 || drained_fraction - counter_fraction > 0.02) begin
        report_error($sformatf("SLOT_DATA counters give %0.2f%%, the stack model %0.2f%%", 100.0 * counter_fraction,
                               100.0 * drained_fraction));
      end
      measure("perf_slot_use", 100.0 * use_fraction, 85.0, 1'b0,
              $sformatf("%0d cycles, four independent layers, random 64-byte reads, 64 outstanding, refresh on",
                        window));
      env.finish();
    endtask
  endclass

  // Idle row-hit read latency
  class test_read_latency extends lmc_test;
    virtual task run();
      int unsigned layer_counts [2];
      layer_counts = '{4, 8};
      for (int rate = 0; rate < 2; rate++) begin
        for (int merged = 0; merged < 2; merged++) begin
          foreach (layer_counts[index]) begin
            measure_one(layer_counts[index], merged, rate);
          end
        end
      end
    endtask

    task measure_one(input int unsigned layers, input bit merged, input bit half_rate);
      longint      line_index;
      int unsigned layer;
      int unsigned bank;
      int unsigned row;
      int unsigned col;
      int unsigned rl;
      int unsigned valid_rounds;
      int unsigned powered_down;
      int unsigned wait_limit;
      int          refreshes;
      longint      worst;
      string       name;
      configure(layers, merged, half_rate);
      env.cfg.pd_enable = 1'b1;
      env.cfg.pd_idle   = 32;
      env.cfg.page_idle = 255;
      env.boot();
      env.axi.no_backpressure();
      rl = env.cfg.active_timing().rl;
      line_index = line_at(0, 5, 321, 12);
      env.map.decode(line_index, layer, bank, row, col);
      valid_rounds = 0;
      powered_down = 0;
      wait_limit   = 1000;
      worst        = 0;
      for (int round = 0; round < 24 && valid_rounds < 8; round++) begin
        lmc_axi_txn txn;
        longint     acts;
        longint     latency;
        int unsigned waited;

        // Open the row, then let the channel go idle into power-down
        txn = env.line_read(line_index, 3);
        env.wait_done(txn);
        refreshes = env.monitor.refreshes.size();
        waited = 0;
        while (!env.monitor.in_powerdown && waited < wait_limit) begin
          env.board.core_cycles(1);
          waited++;
        end
        if (!env.monitor.in_powerdown && powered_down == 0 && round == 0) begin
          note($sformatf("latency: no PDE in %0d idle cycles, %0d REFPB meanwhile, %0d PDE since boot", waited,
                         env.monitor.refreshes.size() - refreshes, env.monitor.row_ops[LMC_ROW_PDE]));
          wait_limit = 64;
        end
        env.board.core_cycles($urandom % 8);
        if (!env.monitor.row_open[layer][bank] || env.monitor.open_row[layer][bank] != row) begin
          continue;
        end
        powered_down += env.monitor.in_powerdown;
        acts = env.monitor.bank_acts[layer][bank];
        txn = env.line_read(line_index, 3);
        env.wait_done(txn);
        if (env.monitor.bank_acts[layer][bank] != acts) begin
          continue;
        end
        latency = txn.first_valid_cycle - txn.request_cycle - rl;
        valid_rounds++;
        if (latency > worst) worst = latency;
      end
      name = $sformatf("perf_read_latency_%s%0d_%s", choose(merged, "merged", "indep"), layers,
                       choose(half_rate, "half", "full"));
      if (powered_down == 0) begin
        report_error($sformatf("%s: the channel never entered power-down", env.cfg.describe()));
      end
      if (valid_rounds == 0) begin
        report_error($sformatf("%s: no idle row-hit read could be measured", env.cfg.describe()));
      end else if (half_rate) begin
        report_figure(name, real'(worst),
                      $sformatf("half rate has no latency target, worst of %0d idle row-hit reads, %0d of them from power-down",
                                valid_rounds, powered_down));
      end else begin
        measure(name, real'(worst), 12.0, 1'b1,
                $sformatf("worst of %0d idle row-hit reads, %0d of them from power-down", valid_rounds,
                          powered_down));
      end
      env.finish();
    endtask
  endclass

endpackage
