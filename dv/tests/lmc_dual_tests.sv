// Loimaa-MC tests of two controllers on one APB bus

package lmc_dual_tests_pkg;
  import lmc_pkg::*;
  import lmc_tb_pkg::*;
  import lmc_test_base_pkg::*;
  import lmc_config_tests_pkg::*;
  import lmc_reconfig_tests_pkg::*;

  // APB master that waits for the shared bus before each transfer
  class lmc_apb_shared extends lmc_apb_master;
    static semaphore bus = new(1);

    function new(virtual lmc_apb_if vif);
      super.new(vif);
    endfunction

    static function lmc_apb_shared attach(virtual lmc_apb_if vif);
      lmc_apb_shared master;
      master = new(vif);
      return master;
    endfunction

    virtual task transfer(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                          output logic [31:0] rdata, output bit error, output bit aborted,
                          input bit start_now = 1'b0);
      bus.get(1);
      super.transfer(write, addr, wdata, rdata, error, aborted, start_now);
      bus.put(1);
    endtask
  endclass

  class lmc_dual_test extends lmc_reconfig_test;
    lmc_env sibling;
  endclass

  // One instance is reconfigured while the sibling runs, and the sibling is compared with a quiet run
  class test_dual_sibling extends lmc_dual_test;
    localparam longint      START_AFTER_REFAB = 5000;
    // Five core cycles take as long as three APB cycles, after which both clocks repeat
    localparam longint      CLOCK_PATTERN     = 5;
    localparam longint      WINDOW            = 14000;
    localparam longint      BIN               = 1000;
    localparam int unsigned BINS              = WINDOW / BIN;
    localparam int unsigned SPARE_LAYER       = 1;
    localparam int unsigned SPARE_BANK        = 3;
    localparam int unsigned SPARE_ROW         = 0;
    localparam int unsigned SPARE_TO          = 61000;

    lmc_axi_txn  sibling_bursts [$];
    bit          sibling_on;
    longint      sibling_bins [2][BINS];
    longint      sibling_done [2][$];
    longint      window_start;

    function lmc_axi_txn clone(lmc_axi_txn original);
      lmc_axi_txn txn;
      txn       = new();
      txn.write = original.write;
      txn.id    = original.id;
      txn.addr  = original.addr;
      txn.len   = original.len;
      txn.size  = original.size;
      txn.burst = original.burst;
      txn.qos   = original.qos;
      txn.lock  = original.lock;
      txn.data  = original.data;
      txn.strb  = original.strb;
      return txn;
    endfunction

    // Replay the sibling's fixed burst list with 64 outstanding
    task sibling_traffic();
      int unsigned next;
      next = 0;
      while (sibling_on && next < sibling_bursts.size()) begin
        if (sibling.axi.reads_open + sibling.axi.writes_open < 64) begin
          sibling.axi.send(clone(sibling_bursts[next]));
          next++;
        end
        sibling.board.core_cycles(1);
      end
      if (sibling_on) begin
        report_error("the sibling's burst list ran out inside the window");
      end
    endtask

    // Record the window cycle of every sibling completion and count them in bins
    task sibling_count(input int unsigned run);
      longint last;
      longint now;
      foreach (sibling_bins[run][bin]) sibling_bins[run][bin] = 0;
      sibling_done[run].delete();
      last = sibling.axi.reads_done + sibling.axi.writes_done;
      for (longint offset = 0; offset < WINDOW; offset++) begin
        sibling.board.core_cycles(1);
        now = sibling.axi.reads_done + sibling.axi.writes_done;
        for (longint count = last; count < now; count++) begin
          sibling_done[run].push_back(offset);
        end
        sibling_bins[run][offset / BIN] += now - last;
        last = now;
      end
    endtask

    // Address map that swaps column bit 0 with row bit 0
    function lmc_map_model swapped_map();
      lmc_map_model next_map;
      int unsigned  swap;
      next_map = new();
      next_map.standard(env.cfg);
      swap = next_map.col_sel[0];
      next_map.col_sel[0] = next_map.row_sel[0];
      next_map.row_sel[0] = swap;
      return next_map;
    endfunction

    // Timing-set and rate switch, map commit, row sparing and the switch back, all on the first instance
    task reconfigure();
      lmc_switch_record_t record;
      lmc_map_model       next_map;
      logic [31:0]        words [9];
      logic [31:0]        old_words [9];
      longint             commit_cycle;
      longint             copy_done;
      env.board.core_cycles(500);
      switch_set(1, record);
      env.board.core_cycles(1000);

      // Commit a new map with the first instance drained, so the model knows which map every request used
      next_map = swapped_map();
      env.map.register_words(old_words);
      next_map.register_words(words);
      for (int index = 0; index < 9; index++) begin
        if (words[index] != old_words[index]) begin
          write_shadow(REG_MAP_CAPACITY + 12'(4 * index), words[index]);
        end
      end
      stop_traffic();
      commit(commit_cycle);
      env.model.commit_map(next_map);
      note($sformatf("dual: address map committed in cycle %0d", commit_cycle));
      start_traffic(64, 50);
      env.board.core_cycles(800);

      // Spare a row that the traffic hits under the new map
      start_copy(0, SPARE_LAYER, SPARE_BANK, SPARE_ROW, SPARE_TO);
      wait_copy(0, SPARE_LAYER, SPARE_BANK, SPARE_ROW, SPARE_TO, 40000, copy_done);
      env.board.core_cycles(500);
      switch_set(0, record);
      note($sformatf("dual: reconfiguration done by cycle %0d, window ends in cycle %0d", core_cycle,
                     window_start + WINDOW));
      if (core_cycle >= window_start + WINDOW) begin
        report_error("the reconfiguration ran past the sibling's window");
      end
    endtask

    // Boot both, run the sibling's fixed traffic over the window, and reconfigure the first instance or not
    task run_phase(input int unsigned run, input bit reconfiguring);
      note($sformatf("dual: run %0d, %s", run, reconfiguring ? "first instance reconfigured" : "nothing reconfigured"));
      // Boot the sibling from the same phase of the two clocks in every run, then the other instance.
      // The other master's idle view must drive zeros first, because the bus is the OR of both views
      env.apb.idle();
      env.board.core_reset(1'b0);
      env.board.apb_reset(1'b0);
      sibling.board.core_reset(1'b0);
      sibling.board.apb_reset(1'b0);
      sibling.board.core_cycles(8);
      while ((core_cycle % CLOCK_PATTERN) != 0) begin
        sibling.board.core_cycles(1);
      end
      sibling.boot();
      sibling.axi.no_backpressure();
      env.boot();

      // Start the window at a fixed distance from the sibling's initial refresh
      window_start = sibling.monitor.init_refab_cycle + START_AFTER_REFAB;
      if (core_cycle >= window_start) begin
        report_error($sformatf("boot ended in cycle %0d, after the window start %0d", core_cycle, window_start));
      end
      while (core_cycle < window_start) begin
        sibling.board.core_cycles(1);
      end
      start_traffic(64, 50);
      sibling_on = 1'b1;
      fork
        sibling_traffic();
      join_none
      fork
        sibling_count(run);
        if (reconfiguring) begin
          reconfigure();
        end
      join
      sibling_on = 1'b0;
      stop_traffic();
      sibling.wait_idle();
      if (reconfiguring) begin
        check_sibling_registers();
      end
      env.finish();
      sibling.finish();
      note($sformatf("dual: run %0d done, sibling completed %0d reads and %0d writes", run, sibling.axi.reads_done,
                     sibling.axi.writes_done));
    endtask

    // The sibling kept its own configuration while the bus carried the other instance's commits
    task check_sibling_registers();
      logic [31:0] words [9];
      sibling.map.register_words(words);
      for (int index = 0; index < 9; index++) begin
        sibling.apb.expect_read(REG_MAP_CAPACITY + 12'(4 * index), words[index]);
      end
      sibling.apb.expect_read(REG_TIMING_SEL, 32'h0);
      sibling.apb.expect_read(REG_STATUS, 32'h0, STATUS_TIMING_SEL | STATUS_HALF_RATE | STATUS_COMMIT_PENDING);
      sibling.apb.write(REG_SPARE_INDEX, 32'h0);
      sibling.apb.expect_read(REG_SPARE_READ_TARGET, 32'h0);
      sibling.apb.expect_read(REG_INT_STATUS, 32'h0, INT_COMMIT_DONE | INT_SPARE_DONE);
      if (sibling.stack.active_set() != 0) begin
        report_error("the sibling's stack model left timing set 0");
      end
    endtask

    virtual task run();
      longint total [2];
      int     differing;
      int     reconfigured_run;
      configure(4, 1'b0);
      env.cfg.int_enable = INT_COMMIT_DONE;
      sibling.cfg.layers_log2 = 2;
      sibling.cfg.merged      = 1'b0;
      sibling.cfg.half_rate   = 1'b0;
      env.traffic.id_count     = 32;
      env.traffic.window_lines = 4096;

      // Draw the sibling's bursts once, so both runs replay the same list
      sibling.build_model();
      sibling.traffic.window_lines   = 4096;
      sibling.traffic.hot_percent    = 10;
      sibling.traffic.beyond_percent = 0;
      sibling.traffic.id_count       = 16;
      for (int index = 0; index < 12000; index++) begin
        sibling_bursts.push_back(sibling.traffic.make(chance(50)));
      end

      // Both runs can be left quiet to tell coupling from testbench noise
      if (!$value$plusargs("reconfigured_run=%d", reconfigured_run)) begin
        reconfigured_run = 1;
      end
      run_phase(0, reconfigured_run == 0);
      env.cfg.half_rate = 1'b0;
      run_phase(1, reconfigured_run == 1);

      // Compare the sibling's completions bin by bin
      differing = 0;
      total     = '{0, 0};
      for (int unsigned bin = 0; bin < BINS; bin++) begin
        total[0] += sibling_bins[0][bin];
        total[1] += sibling_bins[1][bin];
        if (sibling_bins[0][bin] != sibling_bins[1][bin]) begin
          differing++;
          report_error($sformatf("sibling completed %0d accesses in cycles %0d to %0d of the window, %0d without the reconfiguration",
                                 sibling_bins[1][bin], bin * BIN, (bin + 1) * BIN - 1, sibling_bins[0][bin]));
        end
      end
      foreach (sibling_done[0][index]) begin
        if (index >= sibling_done[1].size() || sibling_done[0][index] != sibling_done[1][index]) begin
          note($sformatf("dual: sibling completion %0d came in window cycle %0d in run 0 and %0d in run 1", index,
                         sibling_done[0][index], index < sibling_done[1].size() ? sibling_done[1][index] : -1));
          break;
        end
      end
      note($sformatf("dual: sibling completions per %0d-cycle bin, run 0 then run 1 (run %0d reconfigured)", BIN,
                     reconfigured_run));
      for (int unsigned bin = 0; bin < BINS; bin++) begin
        note($sformatf("dual:   bin %0d: %0d and %0d", bin, sibling_bins[0][bin], sibling_bins[1][bin]));
      end
      measure("dual_sibling_completions", total[1], total[0], 1'b0,
              $sformatf("%0d-cycle window, %0d of %0d bins differ", WINDOW, differing, BINS));
      if (total[0] == 0) begin
        report_error("the sibling completed nothing in the window");
      end
      report_switches("dual_switch_overhead");
    endtask
  endclass

  function automatic lmc_dual_test lmc_dual_test_factory(input string name);
    case (name)
      "dual_sibling_throughput": begin
        test_dual_sibling test = new();
        return test;
      end
      default: return null;
    endcase
  endfunction

endpackage
