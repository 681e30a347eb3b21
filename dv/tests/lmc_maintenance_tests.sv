// Loimaa-MC scrub, refresh, power and error log tests

package lmc_maintenance_tests_pkg;
  import lmc_pkg::*;
  import lmc_tb_pkg::*;
  import lmc_test_base_pkg::*;

  localparam logic [31:0] STATUS_SELF_REFRESH = 32'h080;
  localparam logic [31:0] CTRL_SR_REQ         = 32'h1;
  localparam logic [31:0] POWER_PD_ENABLE     = 32'h1;
  localparam logic [31:0] POWER_SR_ENABLE     = 32'h2;

  // Write shadow registers, then commit them and wait until the commit has taken effect
  task automatic commit_registers(lmc_env env, input logic [11:0] offsets [$], input logic [31:0] values [$]);
    logic [31:0] status;
    int unsigned polls;
    foreach (offsets[index]) begin
      env.apb.write(offsets[index], values[index]);
    end
    env.apb.write(REG_COMMIT, 32'h1);
    polls = 0;
    do begin
      env.apb.read(REG_STATUS, status);
      polls++;
    end while ((status & STATUS_COMMIT_PENDING) != 0 && polls < 200);
    if ((status & STATUS_COMMIT_PENDING) != 0) begin
      report_error("commit still pending after 200 status reads");
    end
  endtask

  // Compare one error log entry with one expected event, unused register bits included
  function automatic bit log_entry_matches(input lmc_error_expect_t expected, input logic [31:0] info,
                                           input logic [31:0] address, input logic [31:0] row);
    logic [7:0] words;
    words = info[15:8];
    if ((info & ~32'h0000_FF07) != 0 || (address & ~32'h0000_3FF7) != 0 || (row & ~32'h0000_FFFF) != 0) begin
      return 1'b0;
    end
    if (info[2:0] != expected.kind) return 1'b0;
    if (expected.kind != KIND_PHY && words == 0) return 1'b0;
    if ((words & expected.words_required) != expected.words_required) return 1'b0;
    if ((words & ~expected.words_allowed) != 0) return 1'b0;
    return address[2:0] == expected.layer && address[7:4] == expected.bank && address[13:8] == expected.col &&
           row[15:0] == expected.row;
  endfunction

  function automatic string describe_entry(input logic [31:0] info, input logic [31:0] address,
                                           input logic [31:0] row);
    return $sformatf("kind %0d words 0x%02h layer %0d bank %0d row %0d col %0d", info[2:0], info[15:8],
                     address[2:0], address[7:4], row[15:0], address[13:8]);
  endfunction

  function automatic string describe_expected(input lmc_error_expect_t expected);
    return $sformatf("kind %0d words 0x%02h layer %0d bank %0d row %0d col %0d (%s)", expected.kind,
                     expected.words_required, expected.layer, expected.bank, expected.row, expected.col,
                     expected.origin);
  endfunction

  // Pop every error log entry and match it with an expected event not seen yet
  task automatic drain_error_log(lmc_env env);
    logic [31:0] status;
    env.apb.read(REG_ERR_LOG_STATUS, status);
    if (status[8]) begin
      report_error("error log overflowed while it was being drained");
    end
    for (int entry = 0; entry < int'(status[3:0]); entry++) begin
      logic [31:0] info;
      logic [31:0] address;
      logic [31:0] row;
      bit          found;
      env.apb.read(REG_ERR_LOG_INFO, info);
      env.apb.read(REG_ERR_LOG_ADDR, address);
      env.apb.read(REG_ERR_LOG_ROW, row);
      while (env.error_matched.size() < env.model.expected_errors.size()) begin
        env.error_matched.push_back(1'b0);
      end
      found = 1'b0;
      foreach (env.error_matched[index]) begin
        if (!env.error_matched[index] && log_entry_matches(env.model.expected_errors[index], info, address, row)) begin
          env.error_matched[index] = 1'b1;
          found = 1'b1;
          note($sformatf("error log: %s", describe_expected(env.model.expected_errors[index])));
          break;
        end
      end
      if (!found) begin
        report_error($sformatf("unexpected error log entry: %s", describe_entry(info, address, row)));
      end
      env.apb.write(REG_CLEAR, CLEAR_LOG_POP);
    end
  endtask

  // Check that every word of a line is stored as the model's state, or as a clean copy of it when allowed
  function automatic void check_stored_line(lmc_env env, input longint line_index, input bit clean_allowed,
                                            input string name);
    lmc_line_state state;
    state = env.model.line(line_index).latest();
    for (int word = 0; word < LMC_WORDS; word++) begin
      logic [63:0] data;
      logic [71:0] clean;
      logic [71:0] stored;
      data   = state.data[word*64 +: 64];
      clean  = {ecc_encode(data), data};
      stored = env.stored_word(line_index, word);
      if (state.poisoned[word]) begin
        continue;
      end
      if (stored != (clean ^ state.flip_mask[word]) && !(clean_allowed && stored == clean)) begin
        report_error($sformatf("%s line %0d word %0d stored as %h, expected %h%s", name, line_index, word, stored,
                               clean ^ state.flip_mask[word], choose(clean_allowed, " or its clean codeword", "")));
      end
    end
  endfunction

  // Patrol scrub under random traffic
  //
  // Special lines sit above the random traffic window. Nobody writes the "still" lines after their first write,
  // so every column command to them belongs to the scrubber. The "drop" line is written by the test as soon as
  // its scrub read reaches the PHY, which enqueues the write after the scrub read and before its write-back.
  // The "busy" lines take random whole-word writes and new single-bit errors while the scrubber runs.
  class test_scrub_under_traffic extends lmc_test;
    localparam int unsigned INTERVAL      = 16;
    localparam int unsigned PASSES        = 3;
    localparam int unsigned CAPACITY_LOG2 = 8;
    localparam longint      WINDOW        = 128;
    localparam longint      DROP_LINE     = 244;
    localparam longint      SENTINEL_LINE = 236;

    longint          still_lines [$];
    longint          busy_lines [$];
    lmc_axi_txn      busy_write [longint];
    int unsigned     scrub_reads [longint];
    bit              stop;
    bit              quiet;
    bit              drop_armed;
    lmc_axi_txn      drop_write;
    longint          drop_read_cycle;
    int unsigned     drop_strict;
    int unsigned     drop_loose;
    int unsigned     writebacks_seen;
    int unsigned     writebacks_owed;
    int unsigned     upper_reads;
    bit              stopping;
    bit              with_poison;

    // With the poison pattern planted in one still line, which the scrubber must not log
    function new(input bit with_poison = 1'b0);
      this.with_poison = with_poison;
    endfunction

    // Write-back checks waiting for their deadline
    longint          pending_line [$];
    logic [7:0]      pending_words [$];
    longint          pending_cycle [$];
    bit              pending_drop [$];

    function bit is_still(input longint line_index);
      foreach (still_lines[index]) begin
        if (still_lines[index] == line_index) return 1'b1;
      end
      return 1'b0;
    endfunction

    function bit is_busy(input longint line_index);
      foreach (busy_lines[index]) begin
        if (busy_lines[index] == line_index) return 1'b1;
      end
      return 1'b0;
    endfunction

    // Flip bits in the stack and tell the model
    function void flip(input longint line_index, input int unsigned word, input logic [71:0] mask);
      env.flip_word(line_index, word, mask);
    endfunction

    // Expect the event of a scrub read of a line whose state is known exactly
    function void expect_still_scrub(input longint line_index, input longint cycle);
      lmc_line_state state;
      logic [7:0]    bad;
      logic [7:0]    fixed;
      state = env.model.line(line_index).latest();
      bad   = state.words_in(WORD_UNCORRECTABLE);
      fixed = state.words_in(WORD_CORRECTED);
      if (bad != 0) begin
        env.model.expect_error(KIND_SCRUB_UE, bad, bad, line_index,
                               $sformatf("scrub read of line %0d in cycle %0d", line_index, cycle), stopping);
      end else if (fixed != 0) begin
        env.model.expect_error(KIND_SCRUB_CE, fixed, fixed, line_index,
                               $sformatf("scrub read of line %0d in cycle %0d", line_index, cycle), stopping);
      end

      // A scrub read that reaches the PHY after the scrubber is switched off may or may not finish
      if (fixed != 0 && !stopping) begin
        pending_line.push_back(line_index);
        pending_words.push_back(fixed);
        pending_cycle.push_back(cycle);
        pending_drop.push_back(1'b0);
        writebacks_owed++;
      end
    endfunction

    // Handle one read command at the PHY
    function void scrub_read_seen(input longint line_index, input longint cycle);
      if (!scrub_reads.exists(line_index)) begin
        scrub_reads[line_index] = 0;
      end
      scrub_reads[line_index]++;
      upper_reads += line_index >= WINDOW;
      if (line_index == SENTINEL_LINE && drop_armed) begin
        quiet = 1'b1;
      end
      if (line_index == DROP_LINE && drop_armed && quiet &&
          env.model.line(line_index).latest().words_in(WORD_CORRECTED) != 0) begin
        logic [7:0]  fixed;
        int unsigned delay;
        fixed = env.model.line(line_index).latest().words_in(WORD_CORRECTED);
        env.model.expect_error(KIND_SCRUB_CE, fixed, fixed, line_index,
                               $sformatf("scrub read of line %0d in cycle %0d, before a host write", line_index, cycle));

        // Send AW and W at once, so the write lands between the scrub read and its write-back
        delay             = env.axi.max_delay;
        env.axi.max_delay = 0;
        drop_write        = env.line_write(line_index, random_line(), '1, 9);
        env.axi.max_delay = delay;
        drop_read_cycle = cycle;
        drop_armed      = 1'b0;
        pending_line.push_back(line_index);
        pending_words.push_back(fixed);
        pending_cycle.push_back(cycle);
        pending_drop.push_back(1'b1);
        return;
      end
      if (is_still(line_index) || line_index == DROP_LINE) begin
        expect_still_scrub(line_index, cycle);
      end else if (is_busy(line_index)) begin

        // A busy line may have any word corrected or none, depending on where the scrub read falls
        env.model.expect_error(KIND_SCRUB_CE, '0, '1, line_index,
                               $sformatf("scrub read of busy line %0d in cycle %0d", line_index, cycle), 1'b1);
      end
    endfunction

    // Check the write-back of one scrub read once it has had time to issue
    function void settle_pending(input bit final_check);
      while (pending_line.size() != 0 && (final_check || core_cycle > pending_cycle[0] + 3000)) begin
        longint        line_index;
        logic [7:0]    words;
        longint        cycle;
        bit            drop;
        logic [7:0]    written [$];
        longint        cycles [$];
        int unsigned   layer;
        int unsigned   bank;
        int unsigned   row;
        int unsigned   col;
        line_index = pending_line.pop_front();
        words      = pending_words.pop_front();
        cycle      = pending_cycle.pop_front();
        drop       = pending_drop.pop_front();
        env.map.decode(line_index, layer, bank, row, col);
        env.stack.line_writes(layer, bank, row, col, cycle, written, cycles);
        if (drop) begin
          check_drop(line_index, written, cycles);
          continue;
        end
        if (written.size() != 1) begin
          report_error($sformatf("scrub read of line %0d in cycle %0d with corrected words 0x%02h: %0d write-backs",
                                 line_index, cycle, words, written.size()));
        end else if (written[0] != words) begin
          report_error($sformatf("scrub write-back of line %0d wrote words 0x%02h, corrected words 0x%02h",
                                 line_index, written[0], words));
        end else begin
          lmc_line_state state;
          writebacks_seen++;
          state = env.model.line(line_index).latest();

          // The write-back takes its place in memory order, so the model loses the corrected flips
          for (int word = 0; word < LMC_WORDS; word++) begin
            if (words[word]) begin
              env.model.flip(line_index, word, state.flip_mask[word]);
            end
          end
          check_stored_line(env, line_index, 1'b0, "after its write-back,");
        end
      end
    endfunction

    // The host write was enqueued after the scrub read, so no partial write may reach the line
    function void check_drop(input longint line_index, input logic [7:0] written [$], input longint cycles [$]);
      longint last_w;
      bit     strict;
      last_w = drop_write.w_cycle.size() != 0 ? drop_write.w_cycle[drop_write.w_cycle.size() - 1] : -1;
      strict = drop_write.request_cycle >= 0 && last_w >= 0 && last_w <= drop_read_cycle + 6 &&
               drop_write.request_cycle <= drop_read_cycle + 6;
      drop_strict += strict;
      drop_loose  += !strict;
      note($sformatf("scrub: drop line scrub read in cycle %0d, host AW in %0d, last W in %0d, %0d writes to the line since",
                     drop_read_cycle, drop_write.request_cycle, last_w, written.size()));
      foreach (written[index]) begin
        if (written[index] != 8'hFF && strict) begin
          report_error($sformatf("scrub write-back of line %0d (words 0x%02h, cycle %0d) not dropped after a host write enqueued behind the scrub read",
                                 line_index, written[index], cycles[index]));
        end
      end
    endfunction

    // Follow every column command at the PHY
    task watch_columns();
      longint seen;
      seen = env.monitor.reads + env.monitor.writes;
      while (!stop) begin
        env.board.core_negedge();
        if (env.monitor.reads + env.monitor.writes != seen) begin
          lmc_col_record_t record;
          longint          line_index;
          seen       = env.monitor.reads + env.monitor.writes;
          record     = env.monitor.last_col;
          line_index = env.map.encode(record.layer, record.bank, record.row, record.col);
          if (!record.write) begin
            scrub_read_seen(line_index, record.cycle);
          end
        end
        settle_pending(1'b0);
      end
    endtask

    // Step the busy lines: a new single-bit error or a whole-word write when nothing is in flight
    function void step_busy_line(input longint line_index);
      lmc_axi_txn txn;
      if (busy_write.exists(line_index)) begin
        logic [7:0]  written [$];
        longint      cycles [$];
        int unsigned layer;
        int unsigned bank;
        int unsigned row;
        int unsigned col;
        txn = busy_write[line_index];
        if (!txn.done) return;
        env.map.decode(line_index, layer, bank, row, col);
        env.stack.line_writes(layer, bank, row, col, txn.w_cycle[0], written, cycles);
        foreach (written[index]) begin
          if (written[index] == (written[index] | line_words(txn.strb[0]))) begin
            busy_write.delete(line_index);
            break;
          end
        end
        return;
      end
      if (chance(50)) begin
        lmc_line_state state;
        logic [7:0]    clean;
        int unsigned   word;
        state = env.model.line(line_index).latest();
        clean = state.words_in(WORD_CLEAN);
        if (clean == 0) return;
        do begin
          word = $urandom % LMC_WORDS;
        end while (!clean[word]);
        flip(line_index, word, 72'(1) << ($urandom % 72));
      end else begin
        logic [LMC_AXI_STRB_WIDTH-1:0] strb;
        strb = '0;
        while (strb == '0) begin
          for (int word = 0; word < LMC_WORDS; word++) begin
            if (chance(40)) strb[word*8 +: 8] = 8'hFF;
          end
        end
        busy_write[line_index] = env.line_write(line_index, random_line(), strb, 10 + $urandom % 4);
      end
    endfunction

    function logic [7:0] line_words(input logic [LMC_AXI_STRB_WIDTH-1:0] strb);
      logic [7:0] words;
      for (int word = 0; word < LMC_WORDS; word++) begin
        words[word] = strb[word*8 +: 8] != 0;
      end
      return words;
    endfunction

    virtual task run();
      logic [11:0] offsets [$];
      logic [31:0] values [$];
      longint      last_drain;
      longint      started;
      configure(4, 1'b0);
      env.cfg.capacity_log2 = CAPACITY_LOG2;
      env.boot();
      env.traffic.base_line      = 0;
      env.traffic.window_lines   = WINDOW;
      env.traffic.beyond_percent = 0;

      // Write the special lines once
      still_lines = '{150, 160, 170, 180, 190, 200};
      if (with_poison) still_lines.push_back(210);
      busy_lines  = '{135, 140, 145};
      foreach (still_lines[index]) void'(env.line_write(still_lines[index], random_line(), '1, 3));
      foreach (busy_lines[index]) void'(env.line_write(busy_lines[index], random_line(), '1, 3));
      void'(env.line_write(DROP_LINE, random_line(), '1, 3));
      env.wait_queues_empty();

      // Plant single-bit, double-bit and poison errors
      note("scrub: planting errors in the still lines");
      flip(150, 0, 72'(1) << 5);
      flip(160, 7, 72'(1) << 67);
      flip(170, 3, 72'(1) << 60);
      flip(180, 2, 72'(1) << 17);
      flip(180, 6, 72'(1) << 33);
      flip(190, 4, (72'(1) << 1) | (72'(1) << 40));
      flip(200, 1, 72'(1) << 9);
      flip(200, 6, (72'(1) << 2) | (72'(1) << 40));
      if (with_poison) flip(210, 5, {8'h03, 64'h0});
      flip(DROP_LINE, 2, 72'(1) << 44);
      drop_armed = 1'b1;
      foreach (busy_lines[index]) begin
        flip(busy_lines[index], 1, 72'(1) << 11);
        env.model.scrub_may_clean[busy_lines[index]] = 1'b1;
      end

      // Start the scrubber and the traffic
      fork
        watch_columns();
      join_none
      offsets = '{REG_SCRUB_INTERVAL, REG_SCRUB};
      values  = '{32'(INTERVAL), 32'h1};
      commit_registers(env, offsets, values);
      note($sformatf("scrub: enabled at an interval of %0d cycles over %0d lines", INTERVAL, 1 << CAPACITY_LOG2));
      last_drain = core_cycle;
      started    = core_cycle;
      while (!scrub_reads.exists(still_lines[0]) || scrub_reads[still_lines[0]] < PASSES) begin
        if (core_cycle - started > 80000) begin
          report_error($sformatf("scrubber read line %0d only %0d times in %0d cycles, %0d reads above the traffic window",
                                 still_lines[0], scrub_reads.exists(still_lines[0]) ? scrub_reads[still_lines[0]] : 0,
                                 core_cycle - started, upper_reads));
          break;
        end

        // Hold new traffic back while the drop line's scrub read is near
        if (quiet && drop_write != null && drop_write.done) begin
          quiet = 1'b0;
        end
        while (!quiet && env.axi.reads_open + env.axi.writes_open < 48) begin
          env.axi.send(env.traffic.make(chance(50)));
        end
        if (!quiet && chance(2)) begin
          step_busy_line(busy_lines[$urandom % busy_lines.size()]);
        end

        // Re-plant the drop line's error once its host write has reached the stack
        if (!drop_armed && !quiet && drop_write != null && drop_write.done &&
            core_cycle > drop_read_cycle + 3000) begin
          flip(DROP_LINE, $urandom % LMC_WORDS, 72'(1) << ($urandom % 64));
          drop_write = null;
          drop_armed = 1'b1;
        end
        if (core_cycle - last_drain > 1000) begin
          drain_error_log(env);
          last_drain = core_cycle;
          note($sformatf("scrub: %0d passes over line %0d, %0d scrub reads above the window, %0d reads and %0d writes done, %0d write-backs checked",
                         scrub_reads.exists(still_lines[0]) ? scrub_reads[still_lines[0]] : 0, still_lines[0],
                         upper_reads, env.axi.reads_done, env.axi.writes_done, writebacks_seen));
        end
        env.board.core_cycles(1);
      end

      // Stop the traffic and the scrubber, then settle every check
      env.wait_idle();
      offsets  = '{REG_SCRUB};
      values   = '{32'h0};
      stopping = 1'b1;
      commit_registers(env, offsets, values);
      note("scrub: switched off");
      env.board.core_cycles(3000);
      stop = 1'b1;
      env.board.core_cycles(2);
      env.wait_queues_empty();
      settle_pending(1'b1);
      drain_error_log(env);
      env.check_errors();

      // Stored words: still lines exactly, busy lines clean or as the model has them
      foreach (still_lines[index]) check_stored_line(env, still_lines[index], 1'b0, "still");
      foreach (busy_lines[index]) check_stored_line(env, busy_lines[index], 1'b1, "busy");
      check_stored_line(env, DROP_LINE, 1'b0, "drop");
      note($sformatf("scrub: %0d of %0d write-backs seen, drop case %0d times in time and %0d times late",
                     writebacks_seen, writebacks_owed, drop_strict, drop_loose));
      if (writebacks_seen == 0 || writebacks_seen != writebacks_owed) begin
        report_error($sformatf("%0d scrub write-backs owed, %0d seen with the right words", writebacks_owed,
                               writebacks_seen));
      end
      if (drop_strict == 0) begin
        report_error("the host write never reached the queue between a scrub read and its write-back");
      end
      foreach (still_lines[index]) begin
        if (!scrub_reads.exists(still_lines[index]) || scrub_reads[still_lines[index]] < PASSES - 1) begin
          report_error($sformatf("line %0d read by the scrubber %0d times, expected at least %0d", still_lines[index],
                                 scrub_reads.exists(still_lines[index]) ? scrub_reads[still_lines[index]] : 0,
                                 PASSES - 1));
        end
      end

      // Read every special line back through the host port
      foreach (still_lines[index]) void'(env.line_read(still_lines[index], 4));
      foreach (busy_lines[index]) void'(env.line_read(busy_lines[index], 5));
      void'(env.line_read(DROP_LINE, 6));
      env.finish();
    endtask
  endclass

  // More error events than the log holds
  class test_error_log_overflow extends lmc_test;
    int unsigned    events [$];
    longint         lines [10];

    // Run one read and collect the events the model predicts for it
    task read_event(input longint line_index, input int unsigned kind, input int unsigned count = 1,
                    input int unsigned length = 1);
      lmc_axi_txn  txn;
      int unsigned event_base;
      event_base    = env.model.expected_errors.size();
      txn       = new();
      txn.write = 1'b0;
      txn.id    = 1;
      txn.addr  = line_index << 6;
      txn.len   = length - 1;
      txn.size  = 6;
      txn.burst = 1;
      env.axi.send(txn);
      env.wait_done(txn);
      expect_new(event_base, kind, count);
    endtask

    // Read a line with one beat left out by the stack
    task missing_beat_event(input longint line_index, input int unsigned beat);
      lmc_axi_txn  txn;
      int unsigned event_base;
      event_base = env.model.expected_errors.size();
      env.stack.drop_beat(beat);
      txn = env.line_read(line_index, 1);
      txn.expect_error = 1'b1;
      env.model.expect_error(KIND_PHY, 8'b11 << (2 * beat), 8'b11 << (2 * beat), line_index, "missing beat");
      env.wait_done(txn);
      expect_new(event_base, KIND_PHY, 1);
    endtask

    // A read-valid in a lane and cycle that no burst owns, with four layers at full rate lane l is layer l
    task orphan_event(input int unsigned lane);
      int unsigned event_base;
      event_base = env.model.expected_errors.size();
      env.board.core_negedge();
      env.stack.inject_spurious_valid(4, lane);
      env.model.expect_phy_orphan(lane);
      env.board.core_cycles(40);
      expect_new(event_base, KIND_PHY, 1);
    endtask

    function void expect_new(input int unsigned event_base, input int unsigned kind, input int unsigned count);
      if (env.model.expected_errors.size() != event_base + count) begin
        report_error($sformatf("model predicted %0d events of a step, expected %0d of kind %0d",
                               env.model.expected_errors.size() - event_base, count, kind));
      end
      for (int unsigned index = event_base; index < env.model.expected_errors.size(); index++) begin
        if (env.model.expected_errors[index].kind != kind) begin
          report_error($sformatf("model predicted %s, the step aims at kind %0d",
                                 describe_expected(env.model.expected_errors[index]), kind));
        end
        events.push_back(index);
      end
    endfunction

    // Read the head entry and compare it with the next expected event, then pop it
    task check_head(input int unsigned position, input bit pop = 1'b1);
      logic [31:0] info;
      logic [31:0] address;
      logic [31:0] row;
      lmc_error_expect_t expected;
      expected = env.model.expected_errors[events[position]];
      env.apb.read(REG_ERR_LOG_INFO, info);
      env.apb.read(REG_ERR_LOG_ADDR, address);
      env.apb.read(REG_ERR_LOG_ROW, row);
      if (!log_entry_matches(expected, info, address, row) || info[15:8] != expected.words_required) begin
        report_error($sformatf("log head is %s, expected event %0d: %s", describe_entry(info, address, row),
                               position + 1, describe_expected(expected)));
      end else begin
        note($sformatf("error log: head is event %0d, %s", position + 1, describe_expected(expected)));
      end
      if (pop) begin
        env.apb.write(REG_CLEAR, CLEAR_LOG_POP);
      end
    endtask

    task expect_log(input int unsigned count, input bit overflow, input string when);
      logic [31:0] status;
      env.apb.read(REG_ERR_LOG_STATUS, status);
      if (status != {23'd0, overflow, 4'd0, 4'(count)}) begin
        report_error($sformatf("%s: ERR_LOG_STATUS 0x%03h, expected COUNT %0d and OVERFLOW %0d", when, status, count,
                               overflow));
      end
    endtask

    // Compare every error counter with the events the model predicted since the counters were cleared
    task expect_counters(input string when);
      int unsigned kinds [6];
      logic [11:0] counters [6];
      logic [31:0] value;
      kinds    = '{KIND_CE, KIND_UE, KIND_PHY, KIND_POISON, KIND_SCRUB_CE, KIND_SCRUB_UE};
      counters = '{REG_ERR_CE, REG_ERR_UE, REG_ERR_PHY, REG_ERR_POISON, REG_ERR_SCRUB_CE, REG_ERR_SCRUB_UE};
      foreach (kinds[index]) begin
        env.apb.read(counters[index], value);
        if (value != env.model.expected_count(kinds[index], 1'b1)) begin
          report_error($sformatf("%s: counter 0x%03h is %0d, expected %0d", when, counters[index], value,
                                 env.model.expected_count(kinds[index], 1'b1)));
        end
      end
    endtask

    task expect_overflow_interrupt(input bit expected, input string when);
      logic [31:0] value;
      env.apb.read(REG_INT_STATUS, value);
      if (((value & INT_LOG_OVERFLOW) != 0) != expected || env.board.irq() != expected) begin
        report_error($sformatf("%s: INT_STATUS 0x%02h and irq %0d, expected LOG_OVERFLOW and irq %0d", when, value,
                               env.board.irq(), expected));
      end
    endtask

    virtual task run();
      logic [31:0] value;
      configure(4, 1'b0);
      env.cfg.int_enable = INT_LOG_OVERFLOW;
      env.boot();
      env.axi.no_backpressure();
      lines = '{line_at(1, 3, 100, 5), line_at(2, 14, 7, 63), line_at(3, 0, 65535, 0), line_at(0, 9, 4242, 31),
                line_at(1, 6, 1, 2), line_at(2, 11, 300, 40), line_at(3, 15, 12, 9), line_at(0, 4, 999, 17),
                line_at(2, 8, 50, 20), line_at(0, 0, 0, 0)};
      foreach (lines[index]) void'(env.line_write(lines[index], random_line(), '1, 0));
      for (int index = 0; index < 4; index++) void'(env.line_write(lines[8] + index, random_line(), '1, 0));
      env.wait_queues_empty();
      expect_log(0, 1'b0, "after boot");
      expect_overflow_interrupt(1'b0, "after boot");

      // Plant one error of each kind, and mixed words in one line
      note("log: planting errors");
      env.flip_word(lines[0], 0, 72'(1) << 5);
      env.flip_word(lines[1], 7, 72'(1) << 66);
      env.flip_word(lines[2], 2, (72'(1) << 7) | (72'(1) << 61));
      env.flip_word(lines[4], 5, {8'h03, 64'h0});
      env.flip_word(lines[5], 1, 72'(1) << 30);
      env.flip_word(lines[5], 4, (72'(1) << 12) | (72'(1) << 13));
      env.flip_word(lines[6], 3, {8'h03, 64'h0});
      env.flip_word(lines[6], 6, 72'(1) << 50);
      env.flip_word(lines[7], 2, 72'(1) << 1);
      env.flip_word(lines[7], 5, 72'(1) << 70);
      env.flip_word(lines[8], 0, 72'(1) << 40);
      env.flip_word(lines[8] + 2, 7, 72'(1) << 63);

      // Fill the log with eight events
      read_event(lines[0], KIND_CE);
      read_event(lines[1], KIND_CE);
      read_event(lines[2], KIND_UE);
      missing_beat_event(lines[3], 1);
      read_event(lines[4], KIND_POISON);
      read_event(lines[5], KIND_UE);
      read_event(lines[6], KIND_POISON);
      read_event(lines[7], KIND_CE);
      expect_log(8, 1'b0, "after eight events");
      expect_overflow_interrupt(1'b0, "after eight events");
      expect_counters("after eight events");

      // Events that find the log full are counted but not logged
      note("log: events beyond the log size");
      read_event(lines[8], KIND_CE, 2, 4);
      expect_log(8, 1'b1, "after the first dropped event");
      expect_overflow_interrupt(1'b1, "after the first dropped event");
      orphan_event(2);
      read_event(lines[2], KIND_UE);
      expect_log(8, 1'b1, "after four dropped events");
      expect_counters("after four dropped events");

      // The oldest entries stay, in order
      for (int position = 0; position < 3; position++) begin
        check_head(position);
      end
      expect_log(5, 1'b1, "after three pops");

      // Freed entries take new events at the tail, and only a full log raises the interrupt again
      env.apb.write(REG_INT_CLEAR, INT_LOG_OVERFLOW);
      expect_overflow_interrupt(1'b0, "after clearing LOG_OVERFLOW");
      note("log: new events after three pops");
      read_event(lines[0], KIND_CE);
      missing_beat_event(lines[9], 3);
      read_event(lines[1], KIND_CE);
      expect_log(8, 1'b1, "after three new events");
      expect_overflow_interrupt(1'b0, "after filling the freed entries");
      read_event(lines[2], KIND_UE);
      expect_overflow_interrupt(1'b1, "after one more event");
      expect_counters("after one more event");

      // Entries 4 to 8 and the three new ones, in order
      for (int position = 3; position < 8; position++) begin
        check_head(position);
      end
      for (int position = 12; position < 15; position++) begin
        check_head(position);
      end
      expect_log(0, 1'b1, "after popping every entry");
      env.apb.expect_read(REG_ERR_LOG_INFO, 0);
      env.apb.expect_read(REG_ERR_LOG_ADDR, 0);
      env.apb.expect_read(REG_ERR_LOG_ROW, 0);

      // LOG_RESET clears the flag and empties the log
      env.apb.write(REG_CLEAR, CLEAR_LOG_RESET);
      expect_log(0, 1'b0, "after LOG_RESET");
      read_event(lines[7], KIND_CE);
      expect_log(1, 1'b0, "after one event past LOG_RESET");
      check_head(events.size() - 1, 1'b0);
      env.apb.write(REG_CLEAR, CLEAR_LOG_RESET);
      expect_log(0, 1'b0, "after a LOG_RESET with one entry");
      expect_counters("at the end");

      // Interrupt bits of every kind seen, then the counter clear
      env.apb.read(REG_INT_STATUS, value);
      if ((value & (INT_CE | INT_UE | INT_PHY_ERR)) != (INT_CE | INT_UE | INT_PHY_ERR)) begin
        report_error($sformatf("INT_STATUS 0x%02h lacks CE, UE or PHY_ERR", value));
      end
      env.apb.write(REG_CLEAR, CLEAR_COUNTERS);
      env.model.expected_errors.delete();
      env.error_matched.delete();
      expect_counters("after CLEAR.COUNTERS");
      env.apb.write(REG_INT_CLEAR, 32'hFF);
      foreach (env.int_cleared[index]) env.int_cleared[index] = 0;
      expect_overflow_interrupt(1'b0, "after clearing every interrupt");
      note($sformatf("log: %0d events checked", events.size()));

      // Clear the bad lines and read everything back
      foreach (lines[index]) void'(env.line_write(lines[index], random_line(), '1, 0));
      env.wait_queues_empty();
      foreach (lines[index]) void'(env.line_read(lines[index], 2));
      env.finish();
    endtask
  endclass

  // One request whose wait is measured to its column command
  class lmc_timed_request;
    lmc_axi_txn txn;
    lmc_watch   watch;
    longint     line_index;
    bit         finished;
    longint     wait_cycles;
  endclass

  // Random single-line traffic with one open read and one unissued write per line, so that every column
  // command at the PHY can be matched with its request
  class lmc_timed_traffic;
    lmc_env           env;
    lmc_timed_request open [$];
    bit               read_busy [longint];
    bit               write_busy [longint];
    longint           window_lines = longint'(1) << 16;
    int unsigned      outstanding  = 48;
    int unsigned      write_percent = 50;
    longint           worst [2];
    longint           worst_line [2];
    longint           worst_start [2];
    longint           measured [2];
    longint           worst_end [2];
    int unsigned      bound;
    int unsigned      over_bound [2];
    longint           refab_cycles [$];
    longint           refab_seen;

    function new(lmc_env env);
      this.env = env;
    endfunction

    function void send_one();
      lmc_timed_request request;
      int unsigned      layer;
      int unsigned      bank;
      int unsigned      row;
      int unsigned      col;
      bit               write;
      longint           line_index;
      write      = chance(write_percent);
      line_index = $urandom % window_lines;
      if (write ? write_busy.exists(line_index) : read_busy.exists(line_index)) return;
      request            = new();
      request.line_index = line_index;
      env.map.decode(line_index, layer, bank, row, col);
      request.watch = env.monitor.watch(write, layer, bank, row, col, -1);
      if (write) begin
        request.txn = env.line_write(line_index, random_line(), '1, $urandom % 16);
        write_busy[line_index] = 1'b1;
      end else begin
        request.txn = env.line_read(line_index, $urandom % 16);
        read_busy[line_index] = 1'b1;
      end
      request.txn.qos = $urandom % 16;
      open.push_back(request);
    endfunction

    // Close requests whose column command or forwarded data has arrived
    function void update();
      for (int index = open.size() - 1; index >= 0; index--) begin
        lmc_timed_request request;
        bit               write;
        request = open[index];
        write   = request.txn.write;
        if (write && request.watch.col_cycle >= 0 && request.txn.w_cycle.size() == request.txn.len + 1) begin
          request.wait_cycles = request.watch.col_cycle - request.txn.w_cycle[request.txn.len];
          write_busy.delete(request.line_index);
        end else if (!write && request.txn.done) begin
          if (request.watch.col_cycle >= 0) begin
            request.wait_cycles = request.watch.col_cycle - request.txn.request_cycle;
          end else begin
            request.wait_cycles = request.txn.first_valid_cycle - request.txn.request_cycle;
            foreach (env.monitor.watches[entry]) begin
              if (env.monitor.watches[entry] == request.watch) begin
                env.monitor.watches.delete(entry);
                break;
              end
            end
          end
          read_busy.delete(request.line_index);
        end else begin
          continue;
        end
        measured[write]++;
        over_bound[write] += bound != 0 && request.wait_cycles > bound;
        if (request.wait_cycles > worst[write]) begin
          worst[write]       = request.wait_cycles;
          worst_line[write]  = request.line_index;
          worst_start[write] = write ? request.txn.w_cycle[request.txn.len] : request.txn.request_cycle;
          worst_end[write]   = worst_start[write] + request.wait_cycles;
        end
        open.delete(index);
      end
    endfunction

    task run(input longint cycles);
      for (longint cycle = 0; cycle < cycles; cycle++) begin
        int unsigned tries;
        tries = 0;
        while (env.axi.reads_open + env.axi.writes_open < outstanding && tries < 8) begin
          send_one();
          tries++;
        end
        update();
        env.board.core_cycles(1);
        if (env.monitor.row_ops[LMC_ROW_REFAB] != refab_seen) begin
          refab_seen = env.monitor.row_ops[LMC_ROW_REFAB];
          refab_cycles.push_back(core_cycle - 1);
        end
      end
    endtask

    // List the REFAB cycles inside a window
    function string refabs_between(input longint first, input longint last);
      string text;
      text = "";
      foreach (refab_cycles[index]) begin
        if (refab_cycles[index] >= first - 100 && refab_cycles[index] <= last) begin
          text = {text, $sformatf(" %0d", refab_cycles[index])};
        end
      end
      return (text == "") ? " none" : text;
    endfunction

    // Wait for every request to reach its column command
    task drain(input int unsigned limit = 20000);
      int unsigned waited;
      waited = 0;
      while (open.size() != 0 && waited < limit) begin
        update();
        env.board.core_cycles(1);
        waited++;
      end
      if (open.size() != 0) begin
        report_error($sformatf("%0d requests never reached a column command, first: %s", open.size(),
                               open[0].txn.describe()));
      end
    endtask
  endclass

  // All-bank refresh under random traffic in both organizations
  class test_refresh_all_bank extends lmc_test;
    virtual task run();
      int unsigned age_cap;
      int unsigned outstanding;
      if (!$value$plusargs("outstanding=%d", outstanding)) outstanding = 16;
      for (int merged = 0; merged < 2; merged++) begin
        lmc_timed_traffic traffic;
        longint           refab_before;
        longint           refpb_before;
        configure(4, merged == 1);
        env.cfg.all_bank = 1'b1;
        default_wait_limits();
        age_cap = env.cfg.age_cap;
        env.boot();
        check_wait_limits();
        env.axi.no_backpressure();
        refab_before = env.stack.command_count(LMC_ROW_REFAB);
        refpb_before = env.stack.command_count(LMC_ROW_REFPB);
        traffic = new(env);
        traffic.outstanding = outstanding;
        traffic.bound       = age_cap + 64;
        traffic.refab_seen  = env.monitor.row_ops[LMC_ROW_REFAB];

        // Normal rate, then four times the refresh rate
        note($sformatf("all-bank refresh: %s, age cap %0d, %0d requests outstanding", env.cfg.describe(), age_cap,
                       outstanding));
        traffic.run(4000);
        env.stack.set_temp_rate(2'd2);
        note($sformatf("all-bank refresh: temperature rate 2 after %0d reads and %0d writes", traffic.measured[0],
                       traffic.measured[1]));
        traffic.run(4000);
        traffic.drain();
        env.stack.set_temp_rate(2'd0);
        env.check_debt();

        note($sformatf("all-bank refresh: %0d REFAB and %0d REFPB, worst read wait %0d (line %0d from cycle %0d), worst write wait %0d (line %0d from cycle %0d), %0d reads and %0d writes",
                       env.stack.command_count(LMC_ROW_REFAB) - refab_before,
                       env.stack.command_count(LMC_ROW_REFPB) - refpb_before, traffic.worst[0], traffic.worst_line[0],
                       traffic.worst_start[0], traffic.worst[1], traffic.worst_line[1], traffic.worst_start[1],
                       traffic.measured[0], traffic.measured[1]));
        for (int write = 0; write < 2; write++) begin
          note($sformatf("all-bank refresh: %0d %ss over %0d cycles, REFAB around the worst one in cycles%s",
                         traffic.over_bound[write], choose(write == 1, "write", "read"), age_cap + 64,
                         traffic.refabs_between(traffic.worst_start[write], traffic.worst_end[write])));
        end
        measure($sformatf("refresh_all_bank_%s_read_wait", choose(merged == 1, "merged4", "indep4")),
                real'(traffic.worst[0]), real'(age_cap + 64), 1'b1, "worst read wait");
        measure($sformatf("refresh_all_bank_%s_write_wait", choose(merged == 1, "merged4", "indep4")),
                real'(traffic.worst[1]), real'(age_cap + 64), 1'b1, "worst write wait");
        for (int write = 0; write < 2; write++) begin
          if (traffic.measured[write] < 500) begin
            report_error($sformatf("%s: only %0d %ss measured", env.cfg.describe(), traffic.measured[write],
                                   choose(write == 1, "write", "read")));
          end
        end
        if (env.stack.command_count(LMC_ROW_REFAB) - refab_before < 4) begin
          report_error($sformatf("%s: only %0d REFAB in all-bank mode", env.cfg.describe(),
                                 env.stack.command_count(LMC_ROW_REFAB) - refab_before));
        end
        env.finish();
      end
    endtask
  endclass

  // Power-down and self-refresh by idle timers and by software, with traffic at random moments
  class test_power_down_self_refresh extends lmc_test;
    localparam int unsigned PD_IDLE = 16;
    localparam int unsigned SR_IDLE = 256;
    localparam int unsigned RING    = 1024;

    // Software request: 0 clear, 1 being set, 2 set, 3 being cleared
    int          sr_request;
    bit          stop;
    bit          active_ring [RING];
    bit          valid_ring [RING];
    longint      sr_set_cycle;
    longint      last_active = 0;
    longint      pde_cycle = -1;
    longint      sre_cycle = -1;
    longint      last_pde = -1;
    longint      last_sre = -1;
    longint      first_valid_pd = -1;
    longint      first_valid_sr = -1;
    bit          sr_by_software;
    bit          late_reported;
    longint      ops_seen [16];
    int unsigned pdx_timed;
    int unsigned srx_timed;
    int unsigned idle_entries;
    int unsigned software_entries;
    int unsigned forced_at_entry;
    int unsigned debt_holds;

    function bit in_self_refresh();
      return sre_cycle >= 0;
    endfunction

    // Check one new power command presented in cycle `at`
    function void power_command(input int unsigned op, input longint at);
      lmc_timing_t t;
      t = env.cfg.active_timing();
      case (op)
        LMC_ROW_PDE: begin
          note($sformatf("power: PDE, last request activity in cycle %0d", last_active));
          for (longint cycle = at - PD_IDLE; cycle < at && cycle >= 0; cycle++) begin
            if (active_ring[cycle % RING]) begin
              report_error($sformatf("PDE in cycle %0d with a request at the port or in the controller in cycle %0d",
                                     at, cycle));
              break;
            end
          end
          pde_cycle      = at;
          last_pde       = at;
          first_valid_pd = valid_ring[at % RING] ? at : -1;
          late_reported  = 1'b0;
        end
        LMC_ROW_PDX: begin
          note($sformatf("power: PDX, request from cycle %0d", first_valid_pd));
          if (first_valid_pd >= 0) begin
            pdx_timed++;
            if (at > max_of(first_valid_pd + 1, pde_cycle + t.t_cke)) begin
              report_error($sformatf("PDX in cycle %0d, PDE in %0d and ARVALID or AWVALID from %0d", at, pde_cycle,
                                     first_valid_pd));
            end
          end
          pde_cycle = -1;
        end
        LMC_ROW_SRE: begin
          sr_by_software = sr_request != 0;
          note($sformatf("power: SRE, CTRL.SR_REQ state %0d, debts %0d %0d %0d %0d", sr_request,
                         env.stack.refresh_debt(0), env.stack.refresh_debt(1), env.stack.refresh_debt(2),
                         env.stack.refresh_debt(3)));
          if (!sr_by_software) begin
            idle_entries++;
            for (longint cycle = at - SR_IDLE; cycle < at - 100 && cycle >= 0; cycle++) begin
              if (active_ring[cycle % RING]) begin
                report_error($sformatf("idle SRE in cycle %0d with activity in cycle %0d", at, cycle));
                break;
              end
            end
          end else begin
            software_entries++;
          end
          for (int layer = 0; layer < int'(env.cfg.layers()); layer++) begin
            if (env.stack.refresh_debt(layer) >= 5) begin
              forced_at_entry++;
              break;
            end
          end
          sre_cycle      = at;
          last_sre       = at;
          first_valid_sr = valid_ring[at % RING] ? at : -1;
          late_reported  = 1'b0;
        end
        LMC_ROW_SRX: begin
          note($sformatf("power: SRX, CTRL.SR_REQ state %0d", sr_request));
          if (sr_request == 2 && at > sr_set_cycle + 4) begin
            report_error($sformatf("SRX in cycle %0d while CTRL.SR_REQ is set", at));
          end
          if (!sr_by_software && sr_request == 0 && first_valid_sr >= 0) begin
            srx_timed++;
            if (at > max_of(first_valid_sr + 2, sre_cycle + t.t_ckesr)) begin
              report_error($sformatf("SRX in cycle %0d, SRE in %0d and ARVALID or AWVALID from %0d", at, sre_cycle,
                                     first_valid_sr));
            end
          end
          sre_cycle = -1;
        end
        default: begin
        end
      endcase
    endfunction

    function longint max_of(input longint a, input longint b);
      return (a > b) ? a : b;
    endfunction

    // Follow power commands and the port every cycle
    task watch_power();
      lmc_timing_t t;
      while (!stop) begin
        bit     valid;
        bit     active;
        longint label;
        int     reads_inside;
        env.board.core_negedge();
        t     = env.cfg.active_timing();
        label = core_cycle - 1;
        foreach (ops_seen[op]) begin
          if (env.monitor.row_ops[op] != ops_seen[op]) begin
            ops_seen[op] = env.monitor.row_ops[op];
            power_command(op, label);
          end
        end

        // Exits overdue while still in the state
        if (!late_reported && pde_cycle >= 0 && first_valid_pd >= 0 &&
            label > max_of(first_valid_pd + 1, pde_cycle + t.t_cke)) begin
          report_error($sformatf("no PDX by cycle %0d, PDE in %0d and ARVALID or AWVALID from %0d", label, pde_cycle,
                                 first_valid_pd));
          late_reported = 1'b1;
        end
        if (!late_reported && sre_cycle >= 0 && !sr_by_software && sr_request == 0 && first_valid_sr >= 0 &&
            label > max_of(first_valid_sr + 2, sre_cycle + t.t_ckesr)) begin
          report_error($sformatf("no SRX by cycle %0d, SRE in %0d and ARVALID or AWVALID from %0d", label, sre_cycle,
                                 first_valid_sr));
          late_reported = 1'b1;
        end

        // Record the port as the controller samples it at the next edge
        valid = env.axi.vif.arvalid || env.axi.vif.awvalid;
        reads_inside = 0;
        foreach (env.axi.r_wait[id]) reads_inside += env.axi.r_wait[id].size();
        active = valid || reads_inside != 0;
        active_ring[core_cycle % RING] = active;
        valid_ring[core_cycle % RING]  = valid;
        if (active) last_active = core_cycle;
        if (valid && pde_cycle >= 0 && first_valid_pd < 0) first_valid_pd = core_cycle;
        if (valid && sre_cycle >= 0 && first_valid_sr < 0) first_valid_sr = core_cycle;
      end
    endtask

    // Send requests at random moments over a stretch of cycles
    task traffic_burst(input int unsigned requests, input int unsigned spread);
      for (int unsigned index = 0; index < requests; index++) begin
        env.board.core_cycles($urandom % (spread + 1));
        env.axi.send(env.traffic.make(chance(50)));
      end
    endtask

    // Let the channel idle and check that the timers took it down
    task idle_gap(input int unsigned cycles);
      env.board.core_cycles(cycles);
      if (cycles >= 40) begin
        note($sformatf("power: gap of %0d cycles, idle for the last %0d, PDE %0d cycles ago", cycles,
                       core_cycle - last_active, core_cycle - last_pde));
      end
      if (core_cycle - last_active > PD_IDLE + 200 && last_pde < last_active && last_sre < last_active) begin
        report_error($sformatf("no PDE or SRE in %0d idle cycles since cycle %0d", core_cycle - last_active,
                               last_active));
      end
      if (core_cycle - last_active > SR_IDLE + 1000 && last_sre < last_active) begin
        report_error($sformatf("no SRE in %0d idle cycles since cycle %0d", core_cycle - last_active, last_active));
      end
    endtask

    // Hold the channel in self-refresh by software, with requests arriving meanwhile
    task software_self_refresh(input int unsigned hold, input int unsigned requests);
      logic [31:0] status;
      logic [31:0] debt_first;
      logic [31:0] debt_second;
      int unsigned waited;
      sr_request = 1;
      env.apb.write(REG_CTRL, CTRL_SR_REQ);
      sr_request   = 2;
      sr_set_cycle = core_cycle;
      waited = 0;
      while (!in_self_refresh() && waited < 2000) begin
        env.board.core_cycles(1);
        waited++;
      end
      if (!in_self_refresh()) begin
        report_error("no SRE within 2000 cycles of setting CTRL.SR_REQ");
      end
      env.apb.read(REG_STATUS, status);
      if ((status & STATUS_SELF_REFRESH) == 0) begin
        report_error($sformatf("STATUS 0x%03h in self-refresh", status));
      end
      env.apb.read(REG_REF_DEBT0, debt_first);
      traffic_burst(requests, hold / (requests + 1));
      env.board.core_cycles(hold);
      env.apb.read(REG_REF_DEBT0, debt_second);

      // The debt is held from entry to exit, in the controller and in the stack model
      if (in_self_refresh()) begin
        debt_holds++;
        if (debt_second != debt_first) begin
          report_error($sformatf("REF_DEBT0 moved from 0x%08h to 0x%08h in self-refresh", debt_first, debt_second));
        end
        env.check_debt();
      end
      note($sformatf("power: software self-refresh from cycle %0d held %0d cycles, REF_DEBT0 0x%08h, %0d reads and %0d writes open",
                     sre_cycle, hold, debt_second, env.axi.reads_open, env.axi.writes_open));
      sr_request = 3;
      env.apb.write(REG_CTRL, 32'h0);
      sr_request = 0;
      waited = 0;
      while (in_self_refresh() && waited < 200) begin
        env.board.core_cycles(1);
        waited++;
      end

      // An idle channel may stay in self-refresh as if the idle timer had put it there, and must then leave on a request
      if (in_self_refresh() && core_cycle - last_active > SR_IDLE) begin
        note($sformatf("power: still in self-refresh %0d cycles after CTRL.SR_REQ cleared, idle for %0d", waited,
                       core_cycle - last_active));
        sr_by_software = 1'b0;
        first_valid_sr = -1;
      end else if (in_self_refresh()) begin
        report_error($sformatf("no SRX within 200 cycles of clearing CTRL.SR_REQ, idle for the last %0d",
                               core_cycle - last_active));
      end
    endtask

    // Keep row hits queued to the bank at layer 0's refresh pointer, so that its refresh is postponed
    task keep_pointer_bank_busy(ref lmc_axi_txn reads [$]);
      int unsigned pointer;
      int unsigned open;
      pointer = env.monitor.refpb[0] % 16;
      open    = 0;
      foreach (reads[index]) open += !reads[index].done;
      while (open < 6) begin
        reads.push_back(env.line_read(line_at(0, pointer, 40 + pointer, $urandom % 64), 7));
        open++;
      end
    endtask

    // Ask for self-refresh just before the postponed refresh of layer 0 becomes forced, then enter again
    // straight after the exit, as back-to-back timing-set switches would
    task entry_with_refresh_owed(input int unsigned lead);
      lmc_axi_txn  reads [$];
      int unsigned waited;
      longint      reached;
      waited  = 0;
      reached = -1;
      while (reached < 0 && waited < 4000) begin
        int debt;
        keep_pointer_bank_busy(reads);
        debt = env.stack.refresh_debt(0);
        env.board.core_cycles(1);
        waited++;
        if (debt == 3 && env.stack.refresh_debt(0) == 4) reached = core_cycle;
      end
      if (reached < 0) begin
        note("power: debt 4 on layer 0 not reached");
        return;
      end
      while (core_cycle < reached + env.cfg.active_timing().t_refi / 16 - lead) begin
        keep_pointer_bank_busy(reads);
        env.board.core_cycles(1);
      end
      software_self_refresh(200 + $urandom % 400, 0);
      software_self_refresh(200, 0);
    endtask

    virtual task run();
      logic [11:0] offsets [$];
      logic [31:0] values [$];
      int unsigned kinds [$];
      configure(4, 1'b0);
      env.cfg.pd_enable = 1'b1;
      env.cfg.pd_idle   = PD_IDLE;
      env.boot();
      env.traffic.window_lines = 4096;
      env.traffic.hot_percent  = 20;
      foreach (ops_seen[op]) ops_seen[op] = env.monitor.row_ops[op];
      offsets = '{REG_POWER, REG_SR_IDLE};
      values  = '{{6'd0, 10'(PD_IDLE), 14'd0, 2'b11}, 32'(SR_IDLE)};
      commit_registers(env, offsets, values);
      fork
        watch_power();
      join_none

      // Round kinds in a shuffled fixed mix: 0 to 2 traffic then a short, medium or long gap, 3 software
      // self-refresh, 4 self-refresh with a refresh owed, 5 a long idle stretch
      kinds = '{0, 0, 0, 0, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 2, 2, 2, 2, 3, 3, 3, 3, 3, 4, 4, 4, 5, 5, 5, 5};
      kinds.shuffle();
      foreach (kinds[round]) begin
        case (kinds[round])
          0, 1, 2: begin
            traffic_burst(5 + $urandom % 40, 1 + $urandom % 12);
            case (kinds[round])
              0: idle_gap(3 + $urandom % 12);
              1: idle_gap(150 + $urandom % 100);
              default: idle_gap(500 + $urandom % 900);
            endcase
          end
          3: begin
            traffic_burst(5 + $urandom % 20, 1 + $urandom % 4);
            env.board.core_cycles($urandom % 30);
            software_self_refresh(300 + $urandom % 1200, $urandom % 12);
          end
          4: begin
            env.wait_idle();
            entry_with_refresh_owed($urandom % 30);
          end
          default: begin
            env.wait_idle();
            idle_gap(SR_IDLE + 1100 + $urandom % 600);
            traffic_burst(1 + $urandom % 8, $urandom % 3);
          end
        endcase
        if ((round % 8) == 7) begin
          note($sformatf("power: round %0d, %0d PDE, %0d SRE (%0d by the idle timer), %0d reads and %0d writes done",
                         round + 1, env.monitor.row_ops[LMC_ROW_PDE], env.monitor.row_ops[LMC_ROW_SRE], idle_entries,
                         env.axi.reads_done, env.axi.writes_done));
        end
      end
      env.wait_idle();
      stop = 1'b1;
      env.board.core_cycles(2);

      note($sformatf("power: %0d PDE, %0d PDX timed from a request, %0d idle and %0d software SRE, %0d SRX timed from a request, %0d entries with a refresh owed, %0d held debts checked",
                     env.monitor.row_ops[LMC_ROW_PDE], pdx_timed, idle_entries, software_entries, srx_timed,
                     forced_at_entry, debt_holds));
      if (pdx_timed < 4 || srx_timed < 2 || idle_entries < 2 || software_entries < 3 || debt_holds < 3) begin
        report_error("power: too few timed exits, idle entries or software entries to judge");
      end
      env.finish();
    endtask
  endclass

endpackage
