// Loimaa-MC counter, interrupt, reset and queue-rule tests

package lmc_conformance_tests_pkg;
  import lmc_pkg::*;
  import lmc_tb_pkg::*;
  import lmc_test_base_pkg::*;
  import lmc_ordering_tests_pkg::*;
  import lmc_config_tests_pkg::*;
  import lmc_maintenance_tests_pkg::*;

  import "DPI-C" function int lmc_header_value(input string name);

  // Value of a name in the software register header
  function automatic logic [31:0] header(input string name);
    int value;
    value = lmc_header_value(name);
    if (value < 0) begin
      report_error($sformatf("register header has no value for %s", name));
      return '0;
    end
    return 32'(value);
  endfunction

  function automatic logic [11:0] offset_of(input string name);
    return 12'(header(name));
  endfunction

  // Self-refresh holds queued requests, and register helpers at the header's offsets
  class lmc_header_test extends lmc_config_test;
    task enter_self_refresh();
      longint      earlier_count;
      int unsigned waited;
      earlier_count = env.monitor.row_ops[LMC_ROW_SRE];
      env.apb.write(offset_of("CTRL"), header("CTRL_SR_REQ"));
      waited = 0;
      while (env.monitor.row_ops[LMC_ROW_SRE] == earlier_count && waited < 3000) begin
        env.board.core_cycles(1);
        waited++;
      end
      if (env.monitor.row_ops[LMC_ROW_SRE] == earlier_count) report_error("no SRE after CTRL.SR_REQ was set");
      env.apb.expect_read(offset_of("STATUS"), header("STATUS_SELF_REFRESH"), header("STATUS_SELF_REFRESH"));
    endtask

    task leave_self_refresh();
      longint      earlier_count;
      int unsigned waited;
      earlier_count = env.monitor.row_ops[LMC_ROW_SRX];
      env.apb.write(offset_of("CTRL"), 32'h0);
      waited = 0;
      while (env.monitor.row_ops[LMC_ROW_SRX] == earlier_count && waited < 3000) begin
        env.board.core_cycles(1);
        waited++;
      end
      if (env.monitor.row_ops[LMC_ROW_SRX] == earlier_count) report_error("no SRX after CTRL.SR_REQ was cleared");
    endtask

    // Occupancy fields of RD_OCC or WR_OCC
    task occupancy(input string name, output int unsigned now, output int unsigned peak);
      logic [31:0] value;
      env.apb.read(offset_of(name), value);
      now  = (value >> header("OCC_NOW_SHIFT")) & ((1 << header("OCC_NOW_WIDTH")) - 1);
      peak = (value >> header("OCC_MAX_SHIFT")) & ((1 << header("OCC_MAX_WIDTH")) - 1);
    endtask

    task expect_occupancy(input string name, input int unsigned now, input int unsigned peak, input string when);
      int unsigned seen_now;
      int unsigned seen_peak;
      occupancy(name, seen_now, seen_peak);
      if (seen_now != now || seen_peak != peak) begin
        report_error($sformatf("%s: %s NOW %0d MAX %0d, expected NOW %0d MAX %0d", when, name, seen_now, seen_peak,
                               now, peak));
      end else begin
        note($sformatf("counters: %s: %s NOW %0d MAX %0d", when, name, seen_now, seen_peak));
      end
    endtask

    // Queue reads and full-line writes to lines no other request touches, and wait for their handshakes
    task queue_requests(input int unsigned reads, input int unsigned writes, input longint base,
                        ref lmc_axi_txn txns [$], input int unsigned limit = 4000);
      int unsigned waited;
      int unsigned accepted_reads;
      int unsigned accepted_writes;
      for (int unsigned index = 0; index < reads || index < writes; index++) begin
        if (index < reads) txns.push_back(env.line_read(base + 2 * index, index % 8));
        if (index < writes) txns.push_back(env.line_write(base + 2 * index + 1, random_line(), '1, 8 + index % 8));
      end
      waited = 0;
      do begin
        env.board.core_cycles(1);
        waited++;
        accepted_reads  = 0;
        accepted_writes = 0;
        foreach (txns[index]) begin
          if (!txns[index].write && txns[index].request_cycle >= 0) accepted_reads++;
          if (txns[index].write && txns[index].done) accepted_writes++;
        end
      end while ((accepted_reads < reads || accepted_writes < writes) && waited < limit);
      note($sformatf("queue: %0d of %0d reads accepted and %0d of %0d writes answered on B after %0d cycles",
                     accepted_reads, reads, accepted_writes, writes, waited));
      if (accepted_reads < reads || accepted_writes < writes) begin
        report_error($sformatf("in self-refresh only %0d reads and %0d writes were taken, expected %0d and %0d",
                               accepted_reads, accepted_writes, reads, writes));
      end
    endtask
  endclass

  // 64 reads and 64 writes outstanding at the same time
  class test_queue_full_both extends lmc_header_test;
    virtual task run();
      lmc_axi_txn  txns [$];
      int unsigned read_now;
      int unsigned read_peak;
      int unsigned write_now;
      int unsigned write_peak;
      env.boot();
      env.axi.no_backpressure();
      enter_self_refresh();
      queue_requests(LMC_RD_ENTRIES, LMC_WR_ENTRIES, 50000, txns);
      env.board.core_cycles(20);
      occupancy("RD_OCC", read_now, read_peak);
      occupancy("WR_OCC", write_now, write_peak);
      measure("queue_outstanding_reads", real'(read_now), real'(LMC_RD_ENTRIES), 1'b0,
              $sformatf("RD_OCC.NOW with %0d writes queued beside", write_now));
      measure("queue_outstanding_writes", real'(write_now), real'(LMC_WR_ENTRIES), 1'b0,
              $sformatf("WR_OCC.NOW with %0d reads queued beside", read_now));
      if (read_now != LMC_RD_ENTRIES || write_now != LMC_WR_ENTRIES) begin
        report_error($sformatf("RD_OCC.NOW %0d and WR_OCC.NOW %0d, expected both queues full at %0d and %0d",
                               read_now, write_now, LMC_RD_ENTRIES, LMC_WR_ENTRIES));
      end
      leave_self_refresh();
      env.wait_queues_empty();
      occupancy("RD_OCC", read_now, read_peak);
      occupancy("WR_OCC", write_now, write_peak);
      note($sformatf("queue: after the drain RD_OCC NOW %0d MAX %0d, WR_OCC NOW %0d MAX %0d", read_now, read_peak,
                     write_now, write_peak));
      if (read_now != 0 || write_now != 0 || read_peak > LMC_RD_ENTRIES || write_peak > LMC_WR_ENTRIES) begin
        report_error("occupancy not back to zero, or a peak above the queue size, after the drain");
      end
      env.finish();
    endtask
  endclass

  // A write held by a full write queue lets reads to other lines pass and holds reads to its own line
  class test_queue_held_direction extends lmc_header_test;
    localparam longint HELD_LINE = 70001;

    task expect_read_occupancy(input int unsigned now, input string when);
      int unsigned seen_now;
      int unsigned seen_peak;
      occupancy("RD_OCC", seen_now, seen_peak);
      if (seen_now != now) begin
        report_error($sformatf("%s: RD_OCC.NOW %0d, expected %0d", when, seen_now, now));
      end else begin
        note($sformatf("queue: %s: RD_OCC.NOW %0d", when, seen_now));
      end
    endtask

    virtual task run();
      lmc_axi_txn                txns [$];
      lmc_axi_txn                held;
      lmc_axi_txn                passing [$];
      lmc_axi_txn                same_line;
      lmc_axi_txn                behind;
      logic [LMC_LINE_BITS-1:0]  held_data;
      int unsigned               write_now;
      int unsigned               write_peak;
      env.boot();
      env.axi.no_backpressure();
      enter_self_refresh();

      // Fill the write queue while self-refresh keeps it from draining
      queue_requests(0, LMC_WR_ENTRIES, 60000, txns);
      occupancy("WR_OCC", write_now, write_peak);
      if (write_now != LMC_WR_ENTRIES) begin
        report_error($sformatf("WR_OCC.NOW %0d with the write queue filled, expected %0d", write_now, LMC_WR_ENTRIES));
      end

      // Send one more write, which the full queue must hold
      held_data = random_line();
      held      = env.line_write(HELD_LINE, held_data, '1, 3);
      env.board.core_cycles(60);
      if (held.request_cycle < 0 || held.done) begin
        report_error($sformatf("held write: AW cycle %0d, B %0s, expected an accepted AW and no B",
                               held.request_cycle, held.done ? "seen" : "not seen"));
      end

      // Check that reads to other lines pass the held write
      passing.push_back(env.line_read(HELD_LINE + 2, 4));
      passing.push_back(env.line_read(HELD_LINE + 4, 5));
      env.board.core_cycles(60);
      expect_read_occupancy(2, "two reads to other lines behind the held write");

      // Check that a read to the held line waits, and the read behind it too
      same_line = env.line_read(HELD_LINE, 6);
      behind    = env.line_read(HELD_LINE + 6, 7);
      env.board.core_cycles(60);
      expect_read_occupancy(2, "a read to the held line and one more behind it");
      if (same_line.done || behind.done) report_error("a read completed in self-refresh");

      // Drain and compare the same-line read with the held write's data
      leave_self_refresh();
      env.wait_queues_empty();
      if (!held.done || !same_line.done || !behind.done) begin
        report_error("held write or the reads behind it not complete after the drain");
      end else if (same_line.resp[0] != RESP_OKAY || same_line.rdata[0] != held_data) begin
        report_error($sformatf("read of the held line: RRESP %0d, low bytes %h, expected OKAY and the held write's %h",
                               same_line.resp[0], same_line.rdata[0][127:0], held_data[127:0]));
      end else begin
        note("queue: the read of the held line returned the held write's data");
      end
      env.finish();
    endtask
  endclass

  // Occupancy, cycle and slot counters against the requests held and the stack model
  class test_counters_occupancy_slots extends lmc_header_test;
    localparam int unsigned READS  = 40;
    localparam int unsigned WRITES = 24;

    // Read a sum counter between two reads of CYCLES and bound it by the count per cycle
    task expect_sum(input string name, input int unsigned per_cycle, input string when);
      logic [31:0] first;
      logic [31:0] value;
      logic [31:0] last;
      env.apb.read(offset_of("CYCLES"), first);
      env.apb.read(offset_of(name), value);
      env.apb.read(offset_of("CYCLES"), last);
      if (longint'(value) + per_cycle < longint'(per_cycle) * first ||
          longint'(value) > longint'(per_cycle) * (longint'(last) + 1)) begin
        report_error($sformatf("%s: %s is %0d, expected %0d per cycle over %0d to %0d cycles", when, name, value,
                               per_cycle, first, last));
      end else begin
        note($sformatf("counters: %s: %s %0d over %0d to %0d cycles", when, name, value, first, last));
      end
    endtask

    task occupancy_phase();
      lmc_axi_txn txns [$];
      enter_self_refresh();
      queue_requests(READS, WRITES, 60000, txns);
      env.board.core_cycles(20);
      expect_occupancy("RD_OCC", READS, READS, "requests held in self-refresh");
      expect_occupancy("WR_OCC", WRITES, WRITES, "requests held in self-refresh");

      // Clear, then let the held requests sit for a while
      env.apb.write(offset_of("CLEAR"), header("CLEAR_COUNTERS"));
      env.board.core_cycles(300);
      expect_occupancy("RD_OCC", READS, READS, "after CLEAR.COUNTERS");
      expect_occupancy("WR_OCC", WRITES, WRITES, "after CLEAR.COUNTERS");
      expect_sum("RD_OCC_SUM", READS, "held requests");
      expect_sum("WR_OCC_SUM", WRITES, "held requests");
      expect_sum("SLOTS", env.cfg.beats_per_cycle(), "frames running");

      leave_self_refresh();
      env.wait_queues_empty();
      expect_occupancy("RD_OCC", 0, READS, "after the drain");
      expect_occupancy("WR_OCC", 0, WRITES, "after the drain");
    endtask

    task slot_phase(input int unsigned bursts);
      logic [31:0] slots;
      longint      from_log [8];
      longint      first_cycle;
      env.wait_queues_empty();
      env.apb.write(offset_of("CLEAR"), header("CLEAR_COUNTERS"));
      env.stack.mark_stats();
      first_cycle = core_cycle;
      random_traffic(bursts, 64);
      env.wait_queues_empty();
      env.board.core_cycles(100);
      foreach (from_log[layer]) from_log[layer] = 0;
      foreach (env.monitor.col_log[index]) begin
        if (env.monitor.col_log[index].cycle < first_cycle) continue;
        for (int beat = 0; beat < 4; beat++) begin
          from_log[env.map.beat_layer(env.monitor.col_log[index].layer, env.monitor.col_log[index].col, beat,
                                      env.cfg.layers())]++;
        end
      end
      env.apb.read(offset_of("SLOTS"), slots);
      for (int layer = 0; layer < 8; layer++) begin
        logic [31:0] data_slots;
        env.apb.read(offset_of($sformatf("SLOT_DATA%0d", layer)), data_slots);
        if (longint'(data_slots) != env.stack.data_slots(layer) || longint'(data_slots) != from_log[layer]) begin
          report_error($sformatf("SLOT_DATA%0d is %0d, the stack model counted %0d data beats and the command log %0d",
                                 layer, data_slots, env.stack.data_slots(layer), from_log[layer]));
        end else if (layer < int'(env.cfg.layers())) begin
          note($sformatf("counters: SLOT_DATA%0d %0d beats, layer slot use %0.2f%% by the counters, %0.2f%% by the stack model",
                         layer, data_slots, 100.0 * real'(data_slots) * env.cfg.layers() / real'(slots),
                         100.0 * env.stack.slot_use(layer)));
        end
      end
    endtask

    virtual task run();
      for (int merged = 0; merged < 2; merged++) begin
        configure(4, merged);
        env.boot();
        env.axi.no_backpressure();
        occupancy_phase();
        env.axi.bready_percent = 70;
        env.axi.rready_percent = 70;
        slot_phase(1500);
        env.finish();
      end
    endtask
  endclass

  // Every error counter and every interrupt source, raised, masked and cleared by software
  class test_counters_interrupts extends test_error_log_overflow;
    logic [31:0] all_sources;

    // Boot with every interrupt masked, and check INIT_DONE as the first source
    task boot_masked();
      logic [31:0] status;
      int unsigned polls;
      env.cfg.int_enable = '0;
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
      env.configure_stack();
      env.program_registers();
      env.board.init_started(1'b1);
      env.apb.write(REG_INIT, 32'h1);
      polls = 0;
      do begin
        env.apb.read(offset_of("STATUS"), status);
        polls++;
      end while ((status & header("STATUS_INIT_DONE")) == 0 && polls < 2000);
      if ((status & header("STATUS_INIT_DONE")) == 0) begin
        report_error("initialization never completed");
      end
      env.boot_cycle = core_cycle;
      env.axi.start();
      cycle_source("INT_INIT_DONE");
    endtask

    // Expect exactly one status bit, then mask, unmask and clear it
    task cycle_source(input string name);
      logic [31:0] bit_mask;
      logic [31:0] status;
      bit_mask = header(name);
      env.apb.read(offset_of("INT_STATUS"), status);
      if (status != bit_mask) begin
        report_error($sformatf("%s: INT_STATUS 0x%02h, expected only 0x%02h", name, status, bit_mask));
      end
      env.board.core_cycles(4);
      if (env.board.irq()) report_error($sformatf("%s: irq high with INT_ENABLE clear", name));
      env.apb.write(offset_of("INT_ENABLE"), all_sources & ~bit_mask);
      env.board.core_cycles(4);
      if (env.board.irq()) report_error($sformatf("%s: irq high with only the other sources enabled", name));
      env.apb.write(offset_of("INT_ENABLE"), bit_mask);
      env.board.core_cycles(4);
      if (!env.board.irq()) report_error($sformatf("%s: irq low with the source enabled and its status set", name));
      env.apb.expect_read(offset_of("INT_ENABLE"), bit_mask);
      env.apb.write(offset_of("INT_CLEAR"), bit_mask);
      env.board.core_cycles(4);
      if (env.board.irq()) report_error($sformatf("%s: irq still high after INT_CLEAR", name));
      env.apb.expect_read(offset_of("INT_STATUS"), 32'h0);
      env.apb.expect_read(offset_of("INT_CLEAR"), 32'h0);
      env.apb.write(offset_of("INT_ENABLE"), 32'h0);
      note($sformatf("interrupt: %s raised, masked, enabled and cleared", name));
    endtask

    task commit_source();
      env.apb.write(offset_of("AGE_CAP"), 32'(env.cfg.age_cap));
      env.apb.write(offset_of("COMMIT"), 32'h1);
      env.board.core_cycles(20);
      env.apb.expect_read(offset_of("STATUS"), 32'h0, header("STATUS_COMMIT_PENDING"));
      cycle_source("INT_COMMIT_DONE");
    endtask

    // Copy a written row to a spare row with no traffic on either
    task spare_source();
      logic [31:0] status;
      int unsigned polls;
      for (int col = 0; col < 64; col++) begin
        void'(env.line_write(line_at(3, 15, 300, col), random_line(), '1, 0));
      end
      env.wait_queues_empty();
      env.apb.write(offset_of("SPARE_INDEX"), 32'd0);
      env.apb.write(offset_of("SPARE_TARGET"), {1'b1, 23'd0, 4'd15, 1'b0, 3'd3});
      env.apb.write(offset_of("SPARE_ROWS"), {16'd301, 16'd300});
      env.apb.write(offset_of("SPARE_CMD"), header("SPARE_CMD_COPY"));
      polls = 0;
      do begin
        env.apb.read(offset_of("STATUS"), status);
        polls++;
      end while ((status & header("STATUS_SPARE_BUSY")) != 0 && polls < 2000);
      if ((status & header("STATUS_SPARE_BUSY")) != 0) begin
        report_error("sparing copy still busy after 2000 status reads");
      end
      env.board.core_cycles(8);
      cycle_source("INT_SPARE_DONE");
    endtask

    task retrain_source();
      longint      granted;
      int unsigned waited;
      granted = env.stack.retrain_count_granted();
      env.stack.request_retrain();
      waited = 0;
      while ((env.stack.retrain_count_granted() == granted || env.stack.retrain_acknowledged()) && waited < 20000) begin
        env.board.core_cycles(1);
        waited++;
      end
      if (env.stack.retrain_count_granted() == granted) begin
        report_error("PHY training request never granted");
      end
      env.board.core_cycles(8);
      cycle_source("INT_RETRAIN_DONE");
    endtask

    // Scrub reads of a line with one flipped bit and of a line with two, then stop the scrubber
    task scrub_source();
      logic [11:0] offsets [$];
      logic [31:0] values [$];
      logic [31:0] corrected;
      logic [31:0] uncorrectable;
      int unsigned polls;
      longint      clean_line;
      longint      bad_line;
      clean_line = 3;
      bad_line   = 5;
      fill_lines(0, 64);
      env.flip_word(clean_line, 2, 72'(1) << 17);
      env.flip_word(bad_line, 6, (72'(1) << 3) | (72'(1) << 40));
      env.model.scrub_may_clean[clean_line] = 1'b1;
      offsets.push_back(offset_of("SCRUB_INTERVAL"));
      values.push_back(32'd64);
      offsets.push_back(offset_of("SCRUB"));
      values.push_back(header("SCRUB_ENABLE"));
      commit_registers(env, offsets, values);
      polls = 0;
      do begin
        env.apb.read(offset_of("ERR_SCRUB_CE"), corrected);
        env.apb.read(offset_of("ERR_SCRUB_UE"), uncorrectable);
        polls++;
      end while ((corrected == 0 || uncorrectable == 0) && polls < 200);
      offsets.delete();
      values.delete();
      offsets.push_back(offset_of("SCRUB"));
      values.push_back(32'h0);
      commit_registers(env, offsets, values);
      env.apb.write(offset_of("INT_CLEAR"), header("INT_COMMIT_DONE"));
      env.model.expect_error(KIND_SCRUB_CE, 8'h04, 8'h04, clean_line, "scrub read");
      env.model.expect_error(KIND_SCRUB_UE, 8'h40, 8'h40, bad_line, "scrub read");
      events.push_back(env.model.expected_errors.size() - 2);
      events.push_back(env.model.expected_errors.size() - 1);
      expect_counters("after the scrub pass");
      env.apb.read(offset_of("INT_STATUS"), corrected);
      if (corrected != (header("INT_CE") | header("INT_UE"))) begin
        report_error($sformatf("INT_STATUS 0x%02h after scrub CE and UE, expected CE and UE", corrected));
      end
      env.apb.write(offset_of("INT_CLEAR"), header("INT_UE"));
      cycle_source("INT_CE");
      env.apb.write(offset_of("INT_CLEAR"), header("INT_CE"));
    endtask

    virtual task run();
      longint error_lines [4];
      configure(4, 1'b0);
      env.cfg.capacity_log2 = -1;
      all_sources = header("INT_INIT_DONE") | header("INT_COMMIT_DONE") | header("INT_SPARE_DONE") |
                    header("INT_CE") | header("INT_UE") | header("INT_PHY_ERR") | header("INT_LOG_OVERFLOW") |
                    header("INT_RETRAIN_DONE");
      boot_masked();
      env.axi.no_backpressure();
      env.apb.write(offset_of("CLEAR"), header("CLEAR_COUNTERS"));

      // Scrub first, while only the two planted lines hold errors
      scrub_source();
      env.apb.write(offset_of("CLEAR"), header("CLEAR_LOG_RESET"));
      commit_source();
      spare_source();
      retrain_source();

      // Host read errors, one source at a time
      error_lines = '{line_at(1, 3, 900, 5), line_at(2, 14, 901, 63), line_at(3, 0, 902, 0), line_at(0, 9, 903, 31)};
      foreach (error_lines[index]) void'(env.line_write(error_lines[index], random_line(), '1, 0));
      env.wait_queues_empty();
      env.flip_word(error_lines[0], 0, 72'(1) << 5);
      env.flip_word(error_lines[1], 3, (72'(1) << 7) | (72'(1) << 61));
      env.flip_word(error_lines[2], 5, {8'h03, 64'h0});
      read_event(error_lines[0], KIND_CE);
      cycle_source("INT_CE");
      read_event(error_lines[1], KIND_UE);
      cycle_source("INT_UE");
      read_event(error_lines[2], KIND_POISON);
      cycle_source("INT_UE");
      missing_beat_event(error_lines[3], 2);
      cycle_source("INT_PHY_ERR");
      orphan_event(1);
      cycle_source("INT_PHY_ERR");
      expect_counters("after one event of each kind");

      // Fill the log, then one more event overflows it
      for (int index = 0; index < 3; index++) begin
        read_event(error_lines[0], KIND_CE);
      end
      expect_log(8, 1'b0, "with a full log");
      env.apb.write(offset_of("INT_CLEAR"), header("INT_CE"));
      read_event(error_lines[0], KIND_CE);
      env.apb.write(offset_of("INT_CLEAR"), header("INT_CE"));
      cycle_source("INT_LOG_OVERFLOW");
      expect_counters("after the overflow");

      // Counters return to zero on CLEAR.COUNTERS and the model starts again
      env.apb.write(offset_of("CLEAR"), header("CLEAR_COUNTERS"));
      env.apb.write(offset_of("CLEAR"), header("CLEAR_LOG_RESET"));
      env.model.expected_errors.delete();
      env.error_matched.delete();
      foreach (env.int_cleared[index]) env.int_cleared[index] = 0;
      expect_counters("after CLEAR.COUNTERS");
      foreach (error_lines[index]) void'(env.line_write(error_lines[index], random_line(), '1, 0));
      env.finish();
    endtask
  endclass

  // Each domain's reset alone under traffic, with AXI and APB accesses in the first cycle after it
  class test_reset_domains extends lmc_header_test;
    int unsigned apb_base_cycles;

    // Time one APB read with no reset near it
    task time_apb_read();
      logic [31:0] value;
      bit          error;
      bit          aborted;
      longint      start;
      start = core_cycle;
      env.apb.transfer(1'b0, offset_of("AGE_CAP"), '0, value, error, aborted);
      apb_base_cycles = core_cycle - start;
      note($sformatf("reset: an APB read takes %0d core cycles", apb_base_cycles));
    endtask

    // Hold a map commit pending behind requests queued in self-refresh
    task hold_commit();
      logic [31:0] capacity;
      enter_self_refresh();
      for (int index = 0; index < 12; index++) begin
        void'(env.line_read(90000 + 2 * index, 3));
        void'(env.line_write(90001 + 2 * index, random_line(), '1, 4));
      end
      env.board.core_cycles(80);
      env.apb.read(offset_of("MAP_CAPACITY"), capacity);
      env.apb.write(offset_of("MAP_CAPACITY"), capacity);
      env.apb.write(offset_of("COMMIT"), 32'h1);
      env.board.core_cycles(60);
      env.apb.expect_read(offset_of("STATUS"), header("STATUS_COMMIT_PENDING"), header("STATUS_COMMIT_PENDING"));
      note("reset: address-map commit pending behind requests held in self-refresh");
    endtask

    // Core reset of a given length in mid-traffic, then AXI and APB requests in its first cycle after
    task core_round(input int unsigned length, input bit with_commit);
      lmc_axi_txn  write_txn;
      lmc_axi_txn  read_txn;
      lmc_axi_txn  probe;
      logic [31:0] value;
      logic [31:0] age_cap;
      bit          error;
      bit          aborted;
      bit          late_error;
      longint      rise_cycle;
      env.traffic.window_lines = 256;
      for (int index = 0; index < 200; index++) begin
        env.axi.send(env.traffic.make(chance(50)));
      end
      env.board.core_cycles(100 + $urandom % 100);
      if (with_commit) hold_commit();
      note($sformatf("reset: core reset of %0d cycles%s with %0d reads and %0d writes open", length,
                     with_commit ? ", a commit pending" : "", env.axi.reads_open, env.axi.writes_open));

      // Reset with a shadow write in flight
      fork
        env.apb.transfer(1'b1, REG_SCHED, SCHED_RESET ^ 32'h0000_0202, value, error, aborted);
        begin
          env.board.core_cycles($urandom % 3);
          env.board.core_negedge();
          env.board.init_started(1'b0);
          env.board.core_reset(1'b0);
          env.axi.abandon();
          env.board.core_cycles(length);
          env.board.core_negedge();
        end
      join
      env.board.core_reset(1'b1);
      rise_cycle = core_cycle;
      env.monitor.reset();
      env.build_model();

      // Present AXI requests so that valid is first high in the first cycle out of reset
      age_cap = 32'h0000_0123 + length;
      env.board.core_cycles(1);
      env.board.core_negedge();
      env.axi.no_backpressure();
      write_txn = env.line_write(77, random_line(), '1, 5);
      read_txn  = env.line_read(1234, 6);
      env.apb.transfer(1'b1, offset_of("AGE_CAP"), age_cap, value, late_error, aborted);
      note($sformatf("reset: APB write %0d core cycles after the reset ended returned PSLVERR %0d",
                     core_cycle - rise_cycle, late_error));
      env.board.pclk_cycles(8);

      // A write inside the window either took effect or returned PSLVERR and did not
      env.apb.expect_read(offset_of("AGE_CAP"), late_error ? header("AGE_CAP_RESET") : age_cap);
      env.apb.expect_read(REG_SCHED, SCHED_RESET);
      env.apb.expect_read(offset_of("HIT_LIMIT"), header("HIT_LIMIT_RESET"));
      env.apb.expect_read(offset_of("STATUS"), 32'h0);
      env.apb.expect_read(offset_of("CTRL"), 32'h0);
      env.apb.expect_read(offset_of("INT_STATUS"), 32'h0);
      if (with_commit) env.apb.expect_read(offset_of("MAP_CAPACITY"), header("MAP_CAPACITY_RESET"));
      env.board.core_cycles(4);
      if (write_txn.request_cycle >= 0 || read_txn.request_cycle >= 0) begin
        report_error("AXI request accepted before initialization");
      end

      // Boot again: the requests held since the first cycle complete, and no old commit returns
      env.configure_stack();
      env.program_registers();
      env.boot_start();
      env.wait_done(write_txn);
      env.wait_done(read_txn);
      probe = env.line_read(77, 5);
      env.wait_done(probe);
      env.board.core_cycles(100);
      env.apb.expect_read(offset_of("INT_STATUS"), 32'h0);
      env.apb.expect_read(offset_of("STATUS"), header("STATUS_INIT_DONE"), 32'h3FF);
      env.axi.bready_percent = 80;
      env.axi.rready_percent = 80;
      env.axi.gap_percent    = 10;
      env.axi.max_delay      = 6;
      random_traffic(300, 64);
      env.finish();
    endtask

    // APB reset alone in mid-traffic, then an APB and an AXI access in its first cycle after
    task apb_round();
      logic [31:0] old_value;
      logic [31:0] new_value;
      logic [31:0] value;
      bit          error;
      bit          aborted;
      longint      start;
      longint      apb_cycles;
      lmc_axi_txn  read_txn;
      lmc_axi_txn  write_txn;
      longint      done_before;
      for (int index = 0; index < 120; index++) begin
        env.axi.send(env.traffic.make(chance(50)));
      end
      env.board.core_cycles(100);
      old_value = 32'(env.cfg.page_idle);
      new_value = old_value + 77;
      note($sformatf("reset: APB reset during a write of PAGE with %0d reads and %0d writes open", env.axi.reads_open,
                     env.axi.writes_open));
      fork
        env.apb.transfer(1'b1, REG_PAGE, new_value, value, error, aborted);
        begin
          env.board.pclk_cycles(1 + $urandom % 5);
          env.board.apb_reset(1'b0);
          env.board.pclk_cycles(2);
          env.apb.idle();
          env.board.apb_reset(1'b1);
        end
      join
      env.board.pclk_cycles(2);
      start = core_cycle;
      done_before = env.axi.reads_done + env.axi.writes_done;
      fork
        env.apb.transfer(1'b0, REG_PAGE, '0, value, error, aborted, 1'b1);
        begin
          read_txn  = env.line_read(2000 + $urandom % 64, 11);
          write_txn = env.line_write(2100 + $urandom % 64, random_line(), '1, 12);
        end
      join
      apb_cycles = core_cycle - start;
      if (error || aborted) report_error("first APB read after the APB reset failed");
      if (value != old_value && value != new_value) begin
        report_error($sformatf("PAGE reads 0x%08h after an interrupted write of 0x%08h over 0x%08h", value, new_value,
                               old_value));
      end

      // The extension is at most 8 pclk cycles, which is under 14 core cycles
      if (apb_cycles > apb_base_cycles + 14) begin
        report_error($sformatf("first APB read after the APB reset took %0d core cycles, %0d without a reset",
                               apb_cycles, apb_base_cycles));
      end
      note($sformatf("reset: first APB read after the APB reset took %0d core cycles", apb_cycles));
      env.board.core_cycles(40);
      if (env.axi.reads_done + env.axi.writes_done == done_before) begin
        report_error("no AXI transfer completed in the 40 cycles after an APB reset");
      end
      env.wait_done(read_txn, 8000);
      env.wait_done(write_txn, 8000);
      env.apb.write(REG_PAGE, old_value);
      env.apb.expect_read(REG_PAGE, old_value);
      env.apb.expect_read(REG_SCHED, SCHED_RESET);
      env.wait_idle();
    endtask

    // Classify APB completions around the falling edge of a core reset
    task falling_window();
      int unsigned edge_count;
      bit          resetting;
      bit          stop;
      int unsigned early_errors;
      int unsigned window_mixed;
      int unsigned late_normal;
      int unsigned late_errors;
      early_errors = 0;
      window_mixed = 0;
      late_normal  = 0;
      late_errors  = 0;
      for (int trial = 0; trial < 8; trial++) begin
        stop       = 1'b0;
        resetting  = 1'b0;
        edge_count = 0;
        fork
          begin
            logic [31:0] value;
            bit          error;
            bit          aborted;
            while (!stop) env.apb.transfer(1'b0, REG_SCHED, '0, value, error, aborted);
          end
          begin
            forever begin
              @(posedge env.apb.vif.pclk);
              if (stop) break;
              if (resetting) edge_count++;
              if (env.apb.vif.psel && env.apb.vif.penable && env.apb.vif.pready) begin
                if (!resetting && env.apb.vif.pslverr) early_errors++;
                if (resetting && edge_count >= 1 && edge_count <= 3) window_mixed++;
                if (resetting && edge_count > 3 && !env.apb.vif.pslverr) late_normal++;
                if (resetting && edge_count > 3 && env.apb.vif.pslverr) late_errors++;
              end
            end
          end
          begin
            env.board.core_cycles(20 + 3 * trial);
            env.board.core_negedge();
            env.board.init_started(1'b0);
            env.board.core_reset(1'b0);
            resetting = 1'b1;
            env.board.core_cycles(60);
            stop = 1'b1;
          end
        join
        env.apb.idle();
        env.board.pclk_cycles(2);
        env.board.core_negedge();
        env.board.core_reset(1'b1);
        env.board.core_cycles(20);
      end
      note($sformatf("reset: around the fall, %0d errors before it, %0d completions in edges 1 to 3, %0d normal and %0d PSLVERR later",
                     early_errors, window_mixed, late_normal, late_errors));
      if (early_errors != 0) report_error("APB transfers completed before the core reset fell returned PSLVERR");
      if (late_normal != 0) report_error("APB transfers completed normally more than 3 pclk edges into a core reset");
      if (late_errors == 0) report_error("no APB transfer completed during a core reset");
    endtask

    // Start an access phase at each pclk edge after a core reset rises
    task rising_window();
      for (int offset = 0; offset < 10; offset++) begin
        logic [31:0] value;
        logic [31:0] written;
        bit          error;
        bit          aborted;
        env.board.core_negedge();
        env.board.core_reset(1'b0);
        env.board.core_cycles((offset % 2) ? 1 : 4);
        env.board.core_negedge();
        env.board.core_reset(1'b1);
        env.board.pclk_cycles(offset);
        written = 32'h0000_0200 + offset;
        env.apb.transfer(1'b1, offset_of("AGE_CAP"), written, value, error, aborted, 1'b1);
        env.board.pclk_cycles(8);
        env.apb.expect_read(offset_of("AGE_CAP"), error ? header("AGE_CAP_RESET") : written);
        note($sformatf("reset: write with its access phase at pclk edge %0d after the rise: PSLVERR %0d", offset + 1,
                       error));
        if (offset + 1 > 6 && error) begin
          report_error($sformatf("APB write with its access phase at pclk edge %0d after a core reset returned PSLVERR",
                                 offset + 1));
        end
      end
    endtask

    virtual task run();
      env.check_port_open = 1'b1;
      env.boot();
      time_apb_read();
      core_round(40, 1'b0);
      core_round(1, 1'b0);
      core_round(4, 1'b0);
      core_round(30, 1'b1);
      for (int round = 0; round < 3; round++) begin
        apb_round();
      end
      falling_window();
      rising_window();
      env.boot();
      random_traffic(300, 64);
      env.finish();
    endtask
  endclass

  // Partial writes to hot lines in every cycle around their selection, under write drain
  class test_partial_at_selection extends lmc_header_test;
    localparam int unsigned HOT = 6;

    virtual task run();
      longint      hot [HOT];
      lmc_axi_txn  partials [$];
      lmc_axi_txn  cold [$];
      int unsigned covered [int];
      int unsigned peak;
      int unsigned now;
      env.boot();
      env.axi.no_backpressure();
      foreach (hot[index]) hot[index] = line_at(index % 4, 2 + index, 700 + index, 9);
      foreach (hot[index]) void'(env.line_write(hot[index], random_line(), '1, 0));
      env.wait_queues_empty();

      // Fill the write queue past the high mark in self-refresh, then stream partial writes to the hot lines
      // into the drain that starts at the exit
      for (int round = 0; round < 6; round++) begin
        cold.delete();
        enter_self_refresh();
        for (int index = 0; index < 52; index++) begin
          cold.push_back(env.line_write(80000 + $urandom % 16384, random_line(), '1, 7));
        end
        foreach (cold[index]) env.wait_done(cold[index], 4000);
        occupancy("WR_OCC", now, peak);
        note($sformatf("selection: round %0d, %0d writes held in self-refresh", round, now));
        for (int index = 0; index < 12; index++) begin
          partials.push_back(env.line_write(hot[$urandom % HOT], random_line(), mixed_strobes(2), 1 + index % 4));
        end
        leave_self_refresh();
        for (int index = 0; index < 200; index++) begin
          partials.push_back(env.line_write(hot[$urandom % HOT], random_line(), mixed_strobes(2), 1 + index % 4));
          if (chance(30)) void'(env.line_write(80000 + $urandom % 16384, random_line(), '1, 7));
          if (chance(8)) void'(env.line_read(hot[$urandom % HOT], 9));
        end
        env.wait_idle();
        foreach (hot[index]) void'(env.line_read(hot[index], 10));
        env.wait_idle();
      end

      // Relate each WR to a hot line with the partial writes that reached the port around it
      foreach (env.monitor.col_log[index]) begin
        lmc_col_record_t record;
        record = env.monitor.col_log[index];
        if (!record.write) continue;
        foreach (partials[other]) begin
          int unsigned layer;
          int unsigned bank;
          int unsigned row;
          int unsigned col;
          int          offset;
          env.map.decode(partials[other].line_of(0), layer, bank, row, col);
          if (layer != record.layer || bank != record.bank || row != record.row || col != record.col) continue;
          offset = int'(partials[other].w_cycle[0] - record.cycle);
          if (offset >= -6 && offset <= 6) covered[offset]++;
        end
      end
      for (int offset = -6; offset <= 6; offset++) begin
        note($sformatf("selection: %0d partial writes had their W beat %0d cycles from a WR to their line",
                       covered.exists(offset) ? covered[offset] : 0, offset));
      end
      for (int offset = -4; offset <= 2; offset++) begin
        if (!covered.exists(offset)) begin
          report_error($sformatf("no partial write reached the port %0d cycles from a WR to its line", offset));
        end
      end
      write_queue_peak(peak);
      note($sformatf("selection: write queue peak occupancy %0d", peak));
      if (peak < env.cfg.wr_high_mark) begin
        report_error($sformatf("write drain never started: peak occupancy %0d", peak));
      end
      env.finish();
    endtask
  endclass

  // Pinned forwards that free their entry late, beside write issue, must leave the counts exact
  class test_pinned_forward_free extends lmc_header_test;
    localparam int unsigned HOT = 16;

    virtual task run();
      lmc_axi_txn  forwards [$];
      lmc_axi_txn  cold [$];
      longint      hot [HOT];
      int unsigned forwarded;
      int unsigned pinned_at_issue;
      int unsigned now;
      int unsigned peak;
      env.boot();
      env.axi.no_backpressure();
      env.axi.rready_percent = 60;
      for (int round = 0; round < 6; round++) begin
        foreach (hot[index]) hot[index] = 120000 + 64 * round + index;

        // Hold a drain's worth of writes and the hot writes, then read the hot lines through the drain
        cold.delete();
        enter_self_refresh();
        for (int index = 0; index < 40; index++) begin
          cold.push_back(env.line_write(100000 + $urandom % 16384, random_line(), '1, 7));
        end
        foreach (hot[index]) cold.push_back(env.line_write(hot[index], random_line(), '1, 1));
        foreach (cold[index]) env.wait_done(cold[index], 4000);
        leave_self_refresh();
        for (int index = 0; index < 160; index++) begin
          forwards.push_back(env.line_read(hot[index % HOT], 2 + index % 4));
        end
        env.wait_queues_empty();
        occupancy("WR_OCC", now, peak);
        if (now != 0 || peak > LMC_WR_ENTRIES) begin
          report_error($sformatf("WR_OCC NOW %0d MAX %0d with the queues drained", now, peak));
        end
        occupancy("RD_OCC", now, peak);
        if (now != 0 || peak > LMC_RD_ENTRIES) begin
          report_error($sformatf("RD_OCC NOW %0d MAX %0d with the queues drained", now, peak));
        end
        note($sformatf("forward free: round %0d done, occupancy back to zero", round));
      end

      // A forward whose write command issued between its request and its data pinned the entry at issue
      forwarded       = 0;
      pinned_at_issue = 0;
      foreach (forwards[index]) begin
        int unsigned layer;
        int unsigned bank;
        int unsigned row;
        int unsigned col;
        if (!env.forwarded(forwards[index])) continue;
        forwarded++;
        env.map.decode(forwards[index].line_of(0), layer, bank, row, col);
        if (env.monitor.commands_to(1'b1, layer, bank, row, col, forwards[index].request_cycle,
                                    forwards[index].first_valid_cycle) != 0) begin
          pinned_at_issue++;
        end
      end
      note($sformatf("forward free: %0d of %0d reads forwarded, %0d with their write issued while the forward ran",
                     forwarded, forwards.size(), pinned_at_issue));
      if (forwarded == 0) report_error("no read was forwarded, so no entry was pinned");
      if (pinned_at_issue == 0) report_error("no write issued while a forward of its line was in flight");
      env.finish();
    endtask
  endclass

  // Slot use of four merged layers under random reads, across the capacity and within open rows
  class test_slot_use_merged extends lmc_test;
    // Keep 64 single-line reads outstanding and return the slot use after a warm-up
    task measure_reads(input bit row_hits, output real use_fraction, output longint window);
      longint first;
      for (int unsigned count = 0; count < 12000; count++) begin
        while (env.axi.reads_open >= 64) begin
          env.board.core_cycles(1);
        end
        if (row_hits) begin
          void'(env.line_read(line_at(0, $urandom % 16, 5, $urandom % 64), $urandom % 16));
        end else begin
          env.axi.send(env.traffic.make(1'b0));
        end
        if (count == 2000) begin
          env.stack.mark_stats();
          first = core_cycle;
        end
        if ((count % 4000) == 3999) begin
          note($sformatf("slot use: %0d reads sent, %0.1f%% so far", count + 1, 100.0 * env.stack.slot_use(-1)));
        end
      end
      use_fraction = env.stack.slot_use(-1);
      window       = core_cycle - first;
      env.wait_idle();
    endtask

    virtual task run();
      real         use_fraction;
      longint      window;
      lmc_timing_t t;
      configure(4, 1'b1);
      env.cfg.page_idle = 255;
      env.boot();
      env.axi.no_backpressure();
      env.traffic.window_lines   = env.model.capacity_lines;
      env.traffic.narrow_percent = 0;
      env.traffic.long_percent   = 0;
      env.traffic.wrap_percent   = 0;
      env.traffic.fixed_percent  = 0;
      env.traffic.beyond_percent = 0;
      t = env.cfg.active_timing();

      // Every read opens a row, so four activates per tFAW bound the slot use
      measure_reads(1'b0, use_fraction, window);
      $display("MEASURE perf_slot_use_merged4 %0.1f reported (%0d cycles, four merged layers, random 64-byte reads across the capacity, 64 outstanding, refresh on, tFAW bound %0.1f)",
               100.0 * use_fraction, window, 400.0 / real'(t.t_faw));

      // Reads within one open row per bank need one column command per cycle, so a lost cycle per command halves this
      measure_reads(1'b1, use_fraction, window);
      $display("MEASURE perf_slot_use_merged4_row_hits %0.1f reported (%0d cycles, four merged layers, random 64-byte reads within one row of each bank, 64 outstanding, refresh on)",
               100.0 * use_fraction, window);
      env.finish();
    endtask
  endclass

endpackage
