// Loimaa-MC test base

package lmc_test_base_pkg;
  import lmc_pkg::*;
  import lmc_tb_pkg::*;

  import "DPI-C" function int lmc_header_value(input string name);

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

    // Print one figure against its target, and fail the test when it is missed
    function void measure(input string name, input real value, input real target, input bit at_most,
                          input string detail = "");
      bit met;
      met = at_most ? value <= target : value >= target;
      $display("MEASURE %s %0.1f target %0.1f %s%s", name, value, target, choose(met, "met", "missed"),
               choose(detail == "", "", {" (", detail, ")"}));
      if (!met) begin
        report_error($sformatf("%s is %0.1f, target %s %0.1f", name, value, choose(at_most, "at most", "at least"),
                               target));
      end
    endfunction

    // Print a figure that has no target of its own
    function void report_figure(input string name, input real value, input string detail = "");
      $display("MEASURE %s %0.1f reported%s", name, value, choose(detail == "", "", {" (", detail, ")"}));
    endfunction

    // Take AGE_CAP from the register header's reset value, for tests whose wait bound holds at the defaults
    function void default_wait_limits();
      int value;
      value = lmc_header_value("AGE_CAP_RESET");
      if (value < 0) begin
        report_error("register header has no AGE_CAP_RESET");
        return;
      end
      env.cfg.age_cap = value;
    endfunction

    // Take AGE_CAP and HIT_LIMIT from the wait budget of the specification for the configured organization
    function void organization_wait_limits();
      int unsigned age_caps [2][2];
      int unsigned hit_limits [2][2];
      int unsigned size;
      age_caps   = '{'{193, 206}, '{327, 328}};
      hit_limits = '{'{4, 2}, '{8, 8}};
      if (env.cfg.layers() != 4 && env.cfg.layers() != 8) begin
        report_error($sformatf("the wait budget has no column for %s", env.cfg.describe()));
        return;
      end
      size              = (env.cfg.layers() == 8) ? 1 : 0;
      env.cfg.age_cap   = age_caps[env.cfg.merged][size];
      env.cfg.hit_limit = hit_limits[env.cfg.merged][size];
      note($sformatf("wait limits: AGE_CAP %0d and HIT_LIMIT %0d for %s", env.cfg.age_cap, env.cfg.hit_limit,
                     env.cfg.describe()));
    endfunction

    // Check that the controller runs with the reset AGE_CAP and, where the header has it, HIT_LIMIT
    task check_wait_limits();
      string       names [2];
      logic [31:0] value;
      names = '{"AGE_CAP", "HIT_LIMIT"};
      foreach (names[index]) begin
        int offset;
        int reset_value;
        offset      = lmc_header_value(names[index]);
        reset_value = lmc_header_value({names[index], "_RESET"});
        if (offset < 0 || reset_value < 0) begin
          if (index == 0) report_error($sformatf("register header has no %s or %s_RESET", names[index], names[index]));
          else note($sformatf("wait limits: the register header has no %s, so the controller keeps its own reset value",
                              names[index]));
          continue;
        end
        env.apb.read(12'(offset), value);
        note($sformatf("wait limits: %s reads %0d, reset value %0d", names[index], value, reset_value));
        if (value != 32'(reset_value)) begin
          report_error($sformatf("%s is 0x%08h, expected its reset value 0x%08h", names[index], value, reset_value));
        end
      end
    endtask

    // Highest occupancy of the write queue since the last clear
    task write_queue_peak(output int unsigned peak);
      logic [31:0] value;
      env.apb.read(REG_WR_OCC, value);
      peak = value[22:16];
    endtask
  endclass

endpackage
