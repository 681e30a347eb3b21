// Loimaa-MC scheduler policy tests

package lmc_policy_tests_pkg;
  import lmc_pkg::*;
  import lmc_tb_pkg::*;
  import lmc_test_base_pkg::*;
  import lmc_conformance_tests_pkg::header;

  // A request is taken as queued this many cycles after its AXI handshake, which covers the host port,
  // the address map and the enqueue with a cycle to spare.
  localparam int unsigned ENQUEUE_CYCLES = 6;

  // Read the refresh pointer this many cycles after an interval boundary, once the refresh that the
  // boundary brings has moved it
  localparam int unsigned REFRESH_SETTLE = 12;

  // One request, timed from its AXI handshake to its column command
  class lmc_policy_request;
    lmc_axi_txn  txn;
    lmc_watch    watch;
    longint      line_index;
    int unsigned bank;
    int unsigned row;
    string       kind;
    bit          forwarded;
    longint      wait_cycles = -1;

    // Count a read from its AR handshake and a write from the later of its AW and last W handshakes
    function longint start_cycle();
      longint last_beat;
      if (!txn.write) return txn.request_cycle;
      if (txn.request_cycle < 0 || txn.w_cycle.size() != txn.len + 1) return -1;
      last_beat = txn.w_cycle[txn.len];
      return (last_beat > txn.request_cycle) ? last_beat : txn.request_cycle;
    endfunction

    function bit waiting();
      return start_cycle() >= 0 && watch.col_cycle < 0 && !txn.done;
    endfunction

    function bit queued();
      return waiting() && core_cycle - start_cycle() >= ENQUEUE_CYCLES;
    endfunction

    function string describe();
      return $sformatf("%s %s to bank %0d row %0d, handshake in cycle %0d, column command in cycle %0d", kind,
                       choose(txn.write, "write", "read"), bank, row, start_cycle(), watch.col_cycle);
    endfunction
  endclass

  // Requests in flight, at most one per line and direction so that every column command names its request
  class lmc_policy_pool;
    lmc_env            env;
    lmc_policy_request open [$];
    bit                read_busy [longint];
    bit                write_busy [longint];
    longint            worst [string];
    lmc_policy_request worst_request [string];
    int unsigned       finished [string];
    int unsigned       forwards;

    function new(lmc_env env);
      this.env = env;
    endfunction

    function lmc_policy_request send(input bit write, input int unsigned layer, input int unsigned bank,
                                     input int unsigned row, input int unsigned col, input int unsigned qos,
                                     input string kind);
      lmc_policy_request request;
      longint            line_index;
      line_index = env.map.encode(layer, bank, row, col);
      if (write ? write_busy.exists(line_index) : read_busy.exists(line_index)) return null;
      request            = new();
      request.line_index = line_index;
      request.bank       = bank;
      request.row        = row;
      request.kind       = kind;
      request.watch      = env.monitor.watch(write, layer, bank, row, col, -1);
      if (write) begin
        request.txn = env.line_write(line_index, random_line(), '1, 8 + $urandom % 8);
        write_busy[line_index] = 1'b1;
      end else begin
        request.txn = env.line_read(line_index, $urandom % 8);
        read_busy[line_index] = 1'b1;
      end
      request.txn.qos = qos;
      open.push_back(request);
      return request;
    endfunction

    function int unsigned outstanding(input string kind);
      int unsigned count;
      count = 0;
      foreach (open[index]) count += open[index].kind == kind;
      return count;
    endfunction

    // Close the requests whose column command or forwarded data has arrived
    function void update();
      for (int index = open.size() - 1; index >= 0; index--) begin
        lmc_policy_request request;
        request = open[index];
        if (request.txn.write) begin
          if (request.watch.col_cycle < 0 || request.start_cycle() < 0) continue;
          request.wait_cycles = request.watch.col_cycle - request.start_cycle();
          write_busy.delete(request.line_index);
        end else begin
          if (!request.txn.done) continue;
          if (request.watch.col_cycle >= 0) begin
            request.wait_cycles = request.watch.col_cycle - request.start_cycle();
          end else begin
            request.forwarded   = 1'b1;
            request.wait_cycles = request.txn.first_valid_cycle - request.start_cycle();
            forwards++;
            foreach (env.monitor.watches[entry]) begin
              if (env.monitor.watches[entry] == request.watch) begin
                env.monitor.watches.delete(entry);
                break;
              end
            end
          end
          read_busy.delete(request.line_index);
        end
        if (!finished.exists(request.kind)) begin
          finished[request.kind] = 0;
          worst[request.kind]    = -1;
        end
        finished[request.kind]++;
        if (request.wait_cycles > worst[request.kind]) begin
          worst[request.kind]         = request.wait_cycles;
          worst_request[request.kind] = request;
        end
        open.delete(index);
      end
    endfunction

    function longint worst_of_all();
      longint result;
      result = -1;
      foreach (worst[kind]) begin
        if (worst[kind] > result) result = worst[kind];
      end
      return result;
    endfunction

    // Name the worst request of every kind
    function void report(input string prefix);
      foreach (worst[kind]) begin
        note($sformatf("%s: %0d %s requests, worst wait %0d (%s)", prefix, finished[kind], kind, worst[kind],
                       worst_request[kind].describe()));
      end
    endfunction

    task drain(input int unsigned limit = 20000);
      int unsigned waited;
      waited = 0;
      while (open.size() != 0 && waited < limit) begin
        env.board.core_cycles(1);
        update();
        waited++;
      end
      if (open.size() != 0) begin
        report_error($sformatf("%0d requests never reached a column command, first: %s", open.size(),
                               open[0].describe()));
      end
    endtask
  endclass

  // Boot with the scheduler registers at their reset values from the register header
  class lmc_policy_test extends lmc_test;
    lmc_policy_pool pool;

    task boot_defaults(input int unsigned layers, input bit merged, input bit spec_limits = 1'b0);
      configure(layers, merged);
      env.cfg.age_cap   = header("AGE_CAP_RESET");
      env.cfg.hit_limit = header("HIT_LIMIT_RESET");
      if (spec_limits) organization_wait_limits();
      env.boot();
      env.axi.no_backpressure();
      pool = new(env);
      note($sformatf("policy: %s, AGE_CAP %0d and HIT_LIMIT %0d %s", env.cfg.describe(), env.cfg.age_cap,
                     env.cfg.hit_limit, choose(spec_limits, "of the organization", "from the register header")));
    endtask

    // Fail every request past AGE_CAP + 64 cycles and print the worst one against that bound
    function void check_waits(input string name, input string detail);
      longint bound;
      longint worst;
      bound = env.cfg.age_cap + 64;
      worst = pool.worst_of_all();
      pool.report(name);
      measure(name, real'(worst), real'(bound), 1'b1, detail);
      if (worst > bound) begin
        foreach (pool.worst[kind]) begin
          if (pool.worst[kind] > bound) begin
            report_error($sformatf("%s: %s waited %0d cycles, bound AGE_CAP + 64 = %0d", name,
                                   pool.worst_request[kind].describe(), pool.worst[kind], bound));
          end
        end
      end
    endfunction
  endclass

  // Forced refresh in the merged rank, with high-QoS requests to its bank after the snapshot
  //
  // Row hits keep the bank at the refresh pointer busy until its refresh is forced. Two misses to that
  // bank arrive just before, so they are in the snapshot and need activates, and three high-QoS misses
  // to it arrive just after. Misses to banks away from the pointer keep row port 0 in demand.
  class test_forced_refresh_late_qos extends lmc_policy_test;
    int unsigned pointer;
    longint      stall_worst;
    longint      stall_end;
    longint      work_since;
    int          debt_peak;
    int unsigned snapshot_after_forcing;

    function void keep_hits(input int unsigned bank, input int unsigned row, input int unsigned target);
      for (int tries = 0; tries < 4 && pool.outstanding("hit") < target; tries++) begin
        void'(pool.send(1'b0, 0, bank, row, $urandom % 64, $urandom % 8, "hit"));
      end
    endfunction

    // Misses to banks four to eleven past the pointer, which no refresh reaches meanwhile
    function void keep_misses(input int unsigned target);
      for (int tries = 0; tries < 4 && pool.outstanding("miss") < target; tries++) begin
        void'(pool.send(1'b0, 0, (pointer + 4 + $urandom % 8) % 16, 1000 + $urandom % 4096, $urandom % 64,
                        $urandom % 8, "miss"));
      end
    endfunction

    function bit refreshed_within(input int unsigned bank, input longint window);
      for (int index = env.monitor.refreshes.size() - 1; index >= 0; index--) begin
        if (env.monitor.refreshes[index].cycle < core_cycle - window) break;
        if (env.monitor.refreshes[index].bank == bank) return 1'b1;
      end
      return 1'b0;
    endfunction

    function longint refresh_after(input int unsigned bank, input longint first);
      foreach (env.monitor.refreshes[index]) begin
        if (env.monitor.refreshes[index].cycle >= first && env.monitor.refreshes[index].bank == bank) begin
          return env.monitor.refreshes[index].cycle;
        end
      end
      return -1;
    endfunction

    // Track the longest run without a row command while a queued miss outside the refresh needs one
    function void sample_port(input int unsigned forced_bank);
      lmc_timing_t t;
      bit          pending;
      longint      last_row;
      longint      run;
      t       = env.cfg.active_timing();
      pending = 1'b0;
      foreach (pool.open[index]) begin
        lmc_policy_request request;
        request = pool.open[index];
        if (request.kind != "miss" || !request.queued() || request.bank == forced_bank) continue;
        if (refreshed_within(request.bank, t.t_rfcpb + t.t_rp)) continue;
        if (env.monitor.row_open[0][request.bank] && env.monitor.open_row[0][request.bank] == request.row) continue;
        pending = 1'b1;
        break;
      end
      if (!pending) begin
        work_since = -1;
        return;
      end
      if (work_since < 0) work_since = core_cycle;
      last_row = (env.monitor.row_log.size() != 0) ? env.monitor.row_log[env.monitor.row_log.size() - 1].cycle : 0;
      run = core_cycle - ((last_row > work_since) ? last_row : work_since);
      if (run > stall_worst) begin
        stall_worst = run;
        stall_end   = core_cycle;
      end
    endfunction

    task step(input bit misses, input int forced_bank);
      if (misses) keep_misses(12);
      env.board.core_cycles(1);
      pool.update();
      if (env.stack.refresh_debt(0) > debt_peak) debt_peak = env.stack.refresh_debt(0);
      if (forced_bank >= 0) sample_port(forced_bank);
    endtask

    task run_round(input int unsigned round);
      lmc_policy_request snapshot [$];
      lmc_policy_request late [$];
      longint            refpb_seen;
      longint            forced_cycle;
      longint            refresh_cycle;
      longint            deadline;
      int unsigned       bank;
      bit                misses;

      // Let the refreshes pay the debt down on an idle channel
      deadline = core_cycle + 3000;
      while (env.stack.refresh_debt(0) > 0 && core_cycle < deadline) step(1'b0, -1);

      // Keep row hits queued to the pointer bank, so that its refresh cannot be polite and is forced
      bank         = env.monitor.refpb[0] % 16;
      pointer      = bank;
      refpb_seen   = env.monitor.refpb[0];
      forced_cycle = -1;
      misses       = 1'b0;
      deadline     = core_cycle + 3000;
      while (forced_cycle < 0 && core_cycle < deadline) begin
        if (env.monitor.refpb[0] != refpb_seen) begin
          if (snapshot.size() != 0) begin
            report_error($sformatf("round %0d: bank %0d was refreshed before its refresh was forced", round, bank));
          end
          refpb_seen = env.monitor.refpb[0];
          bank       = refpb_seen % 16;
          pointer    = bank;
        end
        keep_hits(bank, 40 + round, 8);

        // Two misses to the pointer bank that the snapshot must hold
        if (snapshot.size() == 0 && env.stack.refresh_debt(0) == 4 &&
            env.stack.refresh_interval(0) - env.stack.refresh_timer(0) <= 10) begin
          snapshot.push_back(pool.send(1'b0, 0, bank, 300 + 2 * round, $urandom % 64, 0, "snapshot"));
          snapshot.push_back(pool.send(1'b0, 0, bank, 301 + 2 * round, $urandom % 64, 0, "snapshot"));
          misses = 1'b1;
        end
        step(misses, -1);
        if (env.stack.refresh_debt(0) >= 5) forced_cycle = core_cycle;
      end
      if (forced_cycle < 0 || snapshot.size() == 0) begin
        report_error($sformatf("round %0d: the refresh of bank %0d was never forced with the snapshot requests queued",
                               round, bank));
        return;
      end
      foreach (snapshot[index]) begin
        if (snapshot[index].start_cycle() < 0 || snapshot[index].start_cycle() + 2 > forced_cycle) begin
          report_error($sformatf("round %0d: %s was not accepted before the refresh was forced in cycle %0d", round,
                                 snapshot[index].describe(), forced_cycle));
        end
      end

      // High-QoS misses to the same bank after the snapshot
      repeat (4) step(1'b1, bank);
      for (int index = 0; index < 3; index++) begin
        late.push_back(pool.send(1'b0, 0, bank, 500 + 3 * round + index, $urandom % 64, 15, "late"));
      end

      // Run until the refresh has issued and every request to the bank has its column command
      refresh_cycle = -1;
      deadline      = core_cycle + 3000;
      while (core_cycle < deadline) begin
        bit pending;
        step(1'b1, bank);
        if (refresh_cycle < 0) refresh_cycle = refresh_after(bank, forced_cycle);
        pending = 1'b0;
        foreach (snapshot[index]) pending |= snapshot[index].watch.col_cycle < 0;
        foreach (late[index]) pending |= late[index].watch.col_cycle < 0;
        if (refresh_cycle >= 0 && !pending) break;
      end
      while (pool.open.size() != 0 && core_cycle < deadline) step(1'b0, bank);

      // Check the order of service around the refresh
      note($sformatf("round %0d: bank %0d forced in cycle %0d, REFPB in cycle %0d, snapshot RD in cycles %0d and %0d, late RD in cycles %0d %0d %0d, worst row port stall %0d so far",
                     round, bank, forced_cycle, refresh_cycle, snapshot[0].watch.col_cycle, snapshot[1].watch.col_cycle,
                     late[0].watch.col_cycle, late[1].watch.col_cycle, late[2].watch.col_cycle, stall_worst));
      if (refresh_cycle < 0) begin
        report_error($sformatf("round %0d: no REFPB to bank %0d after its refresh was forced in cycle %0d", round, bank,
                               forced_cycle));
      end
      foreach (snapshot[index]) begin
        if (snapshot[index].watch.col_cycle < 0) begin
          report_error($sformatf("round %0d: %s never got its activate", round, snapshot[index].describe()));
        end else if (snapshot[index].watch.col_cycle > forced_cycle) begin
          snapshot_after_forcing++;
        end
      end
      foreach (late[index]) begin
        if (late[index].watch.col_cycle < 0) begin
          report_error($sformatf("round %0d: %s never got its activate", round, late[index].describe()));
        end else if (refresh_cycle >= 0 && late[index].watch.col_cycle < refresh_cycle) begin
          report_error($sformatf("round %0d: %s was served before the forced REFPB in cycle %0d", round,
                                 late[index].describe(), refresh_cycle));
        end
      end
    endtask

    virtual task run();
      lmc_timing_t t;
      longint      bound;
      configure(4, 1'b1);

      // A short cap makes the snapshot misses due before the refresh could end
      env.cfg.age_cap = 32;
      env.boot();
      env.axi.no_backpressure();
      pool        = new(env);
      stall_worst = 0;
      work_since  = -1;
      debt_peak   = 0;
      for (int unsigned round = 0; round < 3; round++) begin
        run_round(round);
      end
      pool.drain();

      // A bank that waits for a row command can take one within tRC of its own last ACT and within tFAW
      // of the fourth ACT before, and the scheduler pipeline adds up to four cycles
      t     = env.cfg.active_timing();
      bound = t.t_rc + t.t_faw + 4;
      pool.report("forced refresh");
      note($sformatf("forced refresh: %0d of 6 snapshot reads served after forcing, refresh debt peak %0d",
                     snapshot_after_forcing, debt_peak));
      measure("sched_forced_refresh_row_port_stall", real'(stall_worst), real'(bound), 1'b1,
              $sformatf("cycles without a row command while a miss outside the refresh waits, ending in cycle %0d",
                        stall_end));
      if (stall_worst > bound) begin
        report_error($sformatf("row port 0 issued nothing for %0d cycles up to cycle %0d while misses to other banks waited, bound %0d",
                               stall_worst, stall_end, bound));
      end
      if (debt_peak > 8) begin
        report_error($sformatf("refresh debt reached %0d, limit 8", debt_peak));
      end
      if (pool.worst.exists("snapshot") && pool.worst["snapshot"] > env.cfg.age_cap + 64) begin
        report_error($sformatf("a snapshot read waited %0d cycles, past AGE_CAP + 64 = %0d",
                               pool.worst["snapshot"], env.cfg.age_cap + 64));
      end
      if (snapshot_after_forcing == 0) begin
        report_error("every snapshot read was served before its refresh was forced, so the case was not reached");
      end
      env.finish();
    endtask
  endclass

  // Row hits to one bank with misses to that bank and to the others, at the reset values of the registers
  class test_hot_row extends lmc_policy_test;
    bit bank_groups;
    bit spec_limits;
    int hot_percent = -1;

    // Merged random traffic when bank_groups is clear, groups of misses to the hot bank when it is set
    function new(input bit bank_groups, input bit spec_limits = 1'b0);
      this.bank_groups = bank_groups;
      this.spec_limits = spec_limits;
    endfunction

    // Send one random request: a hit to bank 2 row 10, a miss to that bank, or a miss elsewhere
    function void send_random();
      int unsigned pick;
      int unsigned bank;
      pick = $urandom % 100;
      if (pick < 55) begin
        void'(pool.send(1'b0, 0, 2, 10, $urandom % 64, $urandom % 16, "hot"));
      end else if (pick < 62) begin
        void'(pool.send(1'b0, 0, 2, 11 + $urandom % 64, $urandom % 64, $urandom % 16, "bank miss"));
      end else begin
        bank = (3 + $urandom % 15) % 16;
        void'(pool.send(chance(20), 0, bank, 100 + $urandom % 4096, $urandom % 64, $urandom % 16, "miss"));
      end
    endfunction

    // Random traffic in the merged rank with one hot row
    task run_random(input longint cycles, input int unsigned outstanding);
      longint first;
      real    use_fraction;
      boot_defaults(4, 1'b1);
      first = -1;
      for (longint cycle = 0; cycle < cycles; cycle++) begin
        for (int tries = 0; tries < 4 && pool.open.size() < outstanding; tries++) send_random();
        env.board.core_cycles(1);
        pool.update();
        if (cycle == 1000) begin
          env.stack.mark_stats();
          first = core_cycle;
        end
        if ((cycle % 4000) == 3999) begin
          note($sformatf("hot row: %0d cycles, %0d reads and %0d writes done, slot use %0.1f%%", cycle + 1,
                         env.axi.reads_done, env.axi.writes_done, 100.0 * env.stack.slot_use(-1)));
        end
      end
      use_fraction = env.stack.slot_use(-1);
      pool.drain();
      $display("MEASURE sched_hot_row_merged4_slot_use %0.1f reported (%0d cycles, four merged layers, 55%% reads to bank 2 row 10, 7%% misses to bank 2, the rest misses to other banks with 20%% writes, %0d outstanding)",
               100.0 * use_fraction, core_cycle - first, outstanding);
      check_waits("sched_hot_row_merged4_worst_wait",
                  $sformatf("AXI handshake to column command, AGE_CAP %0d, HIT_LIMIT %0d", env.cfg.age_cap,
                            env.cfg.hit_limit));
      env.finish();
    endtask

    // A steady hit stream to bank 0 row 7, with groups of misses to other rows of that bank
    task run_groups(input int unsigned layers, input bit merged, input longint cycles);
      longint next_group;
      int unsigned groups;
      string  name;
      longint all_requests;
      longint hot_requests;
      boot_defaults(layers, merged, spec_limits);
      next_group = core_cycle + 200;
      groups     = 0;
      for (longint cycle = 0; cycle < cycles; cycle++) begin
        if (hot_percent < 0) begin
          for (int tries = 0; tries < 4 && pool.outstanding("hot") < 24; tries++) begin
            send_hot();
          end
          for (int tries = 0; tries < 2 && pool.outstanding("miss") < 8; tries++) begin
            send_miss(layers);
          end
        end else begin
          for (int tries = 0; tries < 4 && pool.outstanding("hot") + pool.outstanding("miss") < 32; tries++) begin
            if (chance(hot_percent)) send_hot();
            else send_miss(layers);
          end
        end
        if (core_cycle >= next_group) begin
          int unsigned size;
          size = 3 + $urandom % 4;
          for (int index = 0; index < int'(size); index++) begin
            void'(pool.send(1'b0, 0, 0, 8 + $urandom % 1000, $urandom % 64, $urandom % 16, "bank miss"));
          end
          groups++;
          next_group = core_cycle + 80 + $urandom % 160;
        end
        env.board.core_cycles(1);
        pool.update();
        if ((cycle % 4000) == 3999) begin
          note($sformatf("bank misses: %0d cycles, %0d groups, %0d reads and %0d writes done", cycle + 1, groups,
                         env.axi.reads_done, env.axi.writes_done));
        end
      end
      pool.drain();

      // Report the share of the hot row among all finished requests
      name         = $sformatf("sched_hot_row_bank_misses_%s%0d", choose(merged, "merged", "indep"), layers);
      all_requests = 0;
      hot_requests = pool.finished.exists("hot") ? pool.finished["hot"] : 0;
      foreach (pool.finished[kind]) all_requests += pool.finished[kind];
      report_figure({name, "_hot_share"}, 100.0 * hot_requests / (all_requests == 0 ? 1 : all_requests),
                    $sformatf("percent of %0d requests, %s", all_requests,
                              choose(hot_percent < 0, "24 hot and 8 other misses open",
                                     $sformatf("%0d%% of new requests hot, 32 open", hot_percent))));
      check_waits({name, "_worst_wait"},
                  $sformatf("%0d groups of misses to the hot bank, AGE_CAP %0d, HIT_LIMIT %0d", groups,
                            env.cfg.age_cap, env.cfg.hit_limit));
      env.finish();
    endtask

    function void send_hot();
      void'(pool.send(1'b0, 0, 0, 7, $urandom % 64, $urandom % 16, "hot"));
    endfunction

    function void send_miss(input int unsigned layers);
      void'(pool.send(chance(25), $urandom % layers, 1 + $urandom % 15, 100 + $urandom % 4096, $urandom % 64,
                      $urandom % 16, "miss"));
    endfunction

    virtual task run();
      string organization;
      if (!bank_groups) begin
        run_random(12000, 48);
        return;
      end
      void'($value$plusargs("hot_percent=%d", hot_percent));
      spec_limits = spec_limits || $test$plusargs("org_limits");
      if (!$value$plusargs("organization=%s", organization)) organization = "both";
      if (organization != "indep4") run_groups(4, 1'b1, 8000);
      if (organization != "merged4") run_groups(4, 1'b0, 8000);
    endtask
  endclass

  // Idle row-hit reads whose fast-path RD meets the precharge of their bank
  //
  // Each trial opens a row with one read on an idle channel and then sends a read to that row, timed so
  // that its RD would come a few cycles before or after the bank is closed by its page idle timer. The
  // close and the fast-path latency are first measured without the second read. The stack model
  // rejects a PRE and a RD to one bank in one cycle, and a RD to a closed bank.
  class test_idle_close_fast_path extends lmc_policy_test;
    longint send_lag;
    longint fast_latency;

    function longint row_op_after(input lmc_row_op_e op, input int unsigned bank, input longint first);
      foreach (env.monitor.row_log[index]) begin
        if (env.monitor.row_log[index].cycle >= first && env.monitor.row_log[index].op == op &&
            env.monitor.row_log[index].layer == 0 && env.monitor.row_log[index].bank == bank) begin
          return env.monitor.row_log[index].cycle;
        end
      end
      return -1;
    endfunction

    // Banks six to eleven past the refresh pointer, which no refresh reaches during a trial
    function int unsigned far_bank(input int unsigned index);
      return (env.monitor.refpb[0] + 6 + index % 6) % 16;
    endfunction

    task wait_column(lmc_policy_request request, input int unsigned limit = 2000);
      int unsigned waited;
      waited = 0;
      while ((request.watch.col_cycle < 0 || !request.txn.done) && waited < limit) begin
        env.board.core_cycles(1);
        pool.update();
        waited++;
      end
      if (request.watch.col_cycle < 0) report_error($sformatf("%s got no RD in %0d cycles", request.describe(), limit));
    endtask

    // Open a row with one read on the idle channel and return the cycle of its RD
    task open_row(input int unsigned bank, input int unsigned row, output longint rd_cycle);
      lmc_policy_request request;
      request = pool.send(1'b0, 0, bank, row, 0, 0, "open");
      wait_column(request);
      rd_cycle = request.watch.col_cycle;
    endtask

    // Find how long an idle row stays open after its RD, and the fast-path latency of a row hit
    task calibrate(output longint close_delay);
      int unsigned       bank;
      longint            rd_cycle;
      longint            sent;
      lmc_policy_request request;
      bank = far_bank(0);
      open_row(bank, 500, rd_cycle);
      env.board.core_cycles(300);
      close_delay = row_op_after(LMC_ROW_PRE, bank, rd_cycle) - rd_cycle;
      open_row(bank, 501, rd_cycle);
      sent    = core_cycle;
      request = pool.send(1'b0, 0, bank, 501, 1, 0, "calibration");
      wait_column(request);
      send_lag     = request.start_cycle() - sent;
      fast_latency = request.watch.col_cycle - request.start_cycle();
      env.board.core_cycles(300);
      note($sformatf("idle close: %s, an idle row closes %0d cycles after its RD, a row hit takes %0d cycles from AR to RD and %0d from send to AR",
                     env.cfg.describe(), close_delay, fast_latency, send_lag));
    endtask

    // Sweep the arrival of a row hit over the cycles around its bank's idle close
    task sweep_idle(input int unsigned window, output int unsigned exact);
      longint close_delay;
      calibrate(close_delay);
      exact = 0;
      if (close_delay <= 0 || fast_latency <= 0) begin
        report_error($sformatf("%s: the idle close or the fast path could not be measured", env.cfg.describe()));
        return;
      end
      for (int offset = -int'(window); offset <= int'(window); offset++) begin
        for (int repeat_index = 0; repeat_index < 2; repeat_index++) begin
          lmc_policy_request request;
          int unsigned       bank;
          int unsigned       row;
          int unsigned       violations;
          longint            rd_cycle;
          longint            target;
          longint            landed;
          longint            close_cycle;
          bank = far_bank(offset + int'(window) + repeat_index);
          row  = 600 + 2 * (offset + int'(window)) + repeat_index;
          violations = env.stack.violations();
          open_row(bank, row, rd_cycle);
          target = rd_cycle + close_delay - fast_latency + offset - send_lag;
          if (core_cycle > target) begin
            report_error($sformatf("%s: offset %0d cannot be reached, the RD came too late", env.cfg.describe(), offset));
            continue;
          end
          env.board.core_cycles(target - core_cycle);
          request = pool.send(1'b0, 0, bank, row, 2, 0, "idle hit");
          wait_column(request);
          landed      = request.start_cycle() + fast_latency - (rd_cycle + close_delay);
          close_cycle = row_op_after(LMC_ROW_PRE, bank, rd_cycle);
          exact += landed == 0;
          note($sformatf("idle close: bank %0d, AR %0d cycles from the aimed cycle, RD in cycle %0d, PRE in cycle %0d, ACT %s, %0d new stack model violations",
                         bank, landed, request.watch.col_cycle, close_cycle,
                         choose(row_op_after(LMC_ROW_ACT, bank, rd_cycle + 1) >= 0, "again", "none"),
                         env.stack.violations() - violations));
          env.board.core_cycles(close_delay + 40);
        end
      end
    endtask

    // Step one cycle and note where the refresh interval of layer 0 (the rank when merged) restarts
    task step_boundary(inout longint boundary);
      int unsigned previous;
      previous = env.stack.refresh_timer(0);
      env.board.core_cycles(1);
      pool.update();
      if (env.stack.refresh_timer(0) < previous) boundary = core_cycle;
    endtask

    task wait_boundary(output longint boundary);
      longint seen;
      seen = -1;
      while (seen < 0) step_boundary(seen);
      boundary = seen;
    endtask

    // Find which interval boundary after an idle row is opened at the pointer brings its refresh, and
    // how many cycles after that boundary the precharge comes
    task calibrate_refresh(output int unsigned boundaries, output longint phase);
      longint      start;
      longint      rd_cycle;
      longint      boundary;
      longint      last_boundary;
      longint      pre_cycle;
      int unsigned bank;
      boundaries = 0;
      phase      = -1;
      for (int trial = 0; trial < 3; trial++) begin
        int unsigned count;
        wait_boundary(start);
        env.board.core_cycles(REFRESH_SETTLE);
        bank = env.monitor.refpb[0] % 16;
        open_row(bank, 700 + trial, rd_cycle);
        count         = 0;
        last_boundary = start;
        pre_cycle     = -1;
        while (pre_cycle < 0 && core_cycle < start + 5 * env.stack.refresh_interval(0)) begin
          boundary = -1;
          step_boundary(boundary);
          if (boundary >= 0) begin
            count++;
            last_boundary = boundary;
          end
          pre_cycle = row_op_after(LMC_ROW_PRE, bank, rd_cycle + 1);
        end
        env.board.core_cycles(env.cfg.active_timing().t_rp + 8);
        if (pre_cycle < 0 || row_op_after(LMC_ROW_REFPB, bank, pre_cycle) < 0) begin
          report_error($sformatf("%s: no refresh closed idle bank %0d opened in cycle %0d", env.cfg.describe(), bank,
                                 rd_cycle));
          phase = -1;
          return;
        end
        note($sformatf("refresh close: bank %0d opened in cycle %0d, PRE in cycle %0d, %0d cycles after interval boundary %0d",
                       bank, rd_cycle, pre_cycle, pre_cycle - last_boundary, count));
        if (trial > 0 && (count != boundaries || pre_cycle - last_boundary != phase)) begin
          note($sformatf("refresh close: moved from boundary %0d plus %0d cycles, the sweep aims at the last one",
                         boundaries, phase));
        end
        boundaries = count;
        phase      = pre_cycle - last_boundary;
      end
    endtask

    // Sweep the arrival of a row hit over the cycles around the refresh precharge of its bank
    task sweep_refresh(input int unsigned window, output int unsigned exact);
      int unsigned boundaries;
      longint      phase;
      exact = 0;
      calibrate_refresh(boundaries, phase);
      if (phase < 0) return;
      for (int offset = -int'(window); offset <= int'(window); offset++) begin
        for (int repeat_index = 0; repeat_index < 2; repeat_index++) begin
          lmc_policy_request request;
          int unsigned       bank;
          int unsigned       row;
          int unsigned       violations;
          longint            start;
          longint            rd_cycle;
          longint            close_cycle;
          longint            target;
          longint            landed;
          row        = 800 + 2 * (offset + int'(window)) + repeat_index;
          violations = env.stack.violations();
          wait_boundary(start);
          env.board.core_cycles(REFRESH_SETTLE);
          bank = env.monitor.refpb[0] % 16;
          open_row(bank, row, rd_cycle);
          close_cycle = start + boundaries * env.stack.refresh_interval(0) + phase;
          target      = close_cycle - fast_latency + offset - send_lag;
          if (core_cycle > target) begin
            report_error($sformatf("%s: offset %0d cannot be reached, the RD came too late", env.cfg.describe(), offset));
            continue;
          end
          env.board.core_cycles(target - core_cycle);
          request = pool.send(1'b0, 0, bank, row, 3, 0, "refresh hit");
          wait_column(request);
          landed = request.start_cycle() + fast_latency - close_cycle;
          exact += landed == 0;
          env.board.core_cycles(env.stack.refresh_interval(0));
          note($sformatf("refresh close: bank %0d, AR %0d cycles from the aimed cycle, RD in cycle %0d, PRE in cycle %0d, REFPB in cycle %0d, %0d new stack model violations",
                         bank, landed, request.watch.col_cycle, row_op_after(LMC_ROW_PRE, bank, rd_cycle + 1),
                         row_op_after(LMC_ROW_REFPB, bank, rd_cycle + 1), env.stack.violations() - violations));
        end
      end
    endtask

    virtual task run();
      int unsigned exact [2];
      int unsigned total [2];
      total = '{0, 0};
      for (int merged = 0; merged < 2; merged++) begin
        // Keep an idle row open past the return of the read that opened it and past one refresh
        // interval, so the next read finds the queues empty and a refresh can close the row
        env.cfg.page_idle = 128;
        boot_defaults(4, merged == 1);
        sweep_idle(4, exact[0]);
        sweep_refresh(4, exact[1]);
        note($sformatf("idle close: %s, %0d arrivals met the idle close and %0d the refresh close in its cycle",
                       env.cfg.describe(), exact[0], exact[1]));
        if (exact[0] == 0) report_error($sformatf("%s: no arrival met the idle close in its cycle", env.cfg.describe()));
        if (exact[1] == 0) report_error($sformatf("%s: no arrival met the refresh close in its cycle", env.cfg.describe()));
        total[0] += exact[0];
        total[1] += exact[1];
        env.finish();
      end
      $display("MEASURE sched_idle_close_exact_arrivals %0d reported (fast-path RD aimed at the cycle of the idle close)",
               total[0]);
      $display("MEASURE sched_refresh_close_exact_arrivals %0d reported (fast-path RD aimed at the cycle of the refresh precharge)",
               total[1]);
    endtask
  endclass

endpackage
