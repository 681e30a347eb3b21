// Loimaa-MC test base

package lmc_test_base_pkg;
  import lmc_pkg::*;
  import lmc_tb_pkg::*;

  class lmc_test;
    lmc_env env;

    virtual task run();
    endtask

    function void configure(input int unsigned layers, input bit merged, input bit half_rate = 1'b0);
      env.cfg.layers_log2 = (layers == 2) ? 1 : (layers == 8) ? 3 : 2;
      env.cfg.merged      = merged;
      env.cfg.half_rate   = half_rate;
    endfunction

    // Random bursts with a bound on what is outstanding
    task random_traffic(input int unsigned bursts, input int unsigned outstanding = 96,
                        input int unsigned write_percent = 50);
      for (int unsigned count = 0; count < bursts; count++) begin
        while (env.axi.reads_open + env.axi.writes_open >= outstanding) begin
          env.board.core_cycles(1);
        end
        env.axi.send(env.traffic.make(chance(write_percent)));
        if ((count % 1000) == 999) begin
          note($sformatf("traffic: %0d bursts sent, %0d reads and %0d writes done", count + 1,
                         env.axi.reads_done, env.axi.writes_done));
        end
      end
    endtask

    // Write known data to a range of lines and wait for every response
    task fill_lines(input longint first, input longint count);
      for (longint line_index = first; line_index < first + count; line_index++) begin
        while (env.axi.writes_open >= 32) begin
          env.board.core_cycles(1);
        end
        void'(env.line_write(line_index, random_line(), '1, 0));
      end
      env.wait_idle();
    endtask

    // Block address of a DRAM location under the standard map
    function longint line_at(input int unsigned layer, input int unsigned bank, input int unsigned row,
                             input int unsigned col);
      return env.map.encode(layer, bank, row, col);
    endfunction

    // Print one figure against its target
    function void measure(input string name, input real value, input real target, input bit at_most,
                          input string detail = "");
      bit met;
      met = at_most ? value <= target : value >= target;
      $display("MEASURE %s %0.1f target %0.1f %s%s", name, value, target, choose(met, "met", "missed"),
               choose(detail == "", "", {" (", detail, ")"}));
    endfunction

    // Highest occupancy of the write queue since the last clear
    task write_queue_peak(output int unsigned peak);
      logic [31:0] value;
      env.apb.read(REG_WR_OCC, value);
      peak = value[22:16];
    endtask
  endclass

endpackage
