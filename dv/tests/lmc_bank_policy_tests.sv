// Loimaa-MC bank policy tests

package lmc_bank_policy_tests_pkg;
  import lmc_pkg::*;
  import lmc_tb_pkg::*;
  import lmc_test_base_pkg::*;
  import lmc_conformance_tests_pkg::header;
  import lmc_policy_tests_pkg::lmc_policy_request;

  // Priority classes of the bank policy, highest first
  typedef enum int unsigned {
    CLASS_CAPPED,
    CLASS_QOS,
    CLASS_REST
  } lmc_policy_class_e;

  // Per-case cycle watchdog, far beyond any bound below, so that a hang fails the case and not the run
  localparam int unsigned CASE_WATCHDOG = 3000;

  // Byte lanes 0 to 3 of word 0 only, so the write needs a fill read of the stored word
  localparam logic [LMC_AXI_STRB_WIDTH-1:0] PARTIAL_STROBES = LMC_AXI_STRB_WIDTH'(8'h0F);

  function automatic string class_name(input lmc_policy_class_e class_id);
    case (class_id)
      CLASS_CAPPED: return "capped";
      CLASS_QOS:    return "high QoS";
      default:      return "rest";
    endcase
  endfunction

  // Requests to one bank, the stack model and the scoreboard checked case by case
  class lmc_bank_test extends lmc_test;
    int unsigned layer;
    int unsigned violations_seen;
    bit          hung;

    task boot_bank(input bit merged, input int unsigned age_cap, input int unsigned page_idle,
                   input int unsigned ccd_long = 0, input int unsigned write_recovery = 0);
      configure(4, merged);
      env.cfg.refresh   = 1'b0;
      env.cfg.age_cap   = age_cap;
      env.cfg.hit_limit = header("HIT_LIMIT_RESET");
      env.cfg.page_idle = page_idle;
      if (ccd_long != 0) env.cfg.timing[0].t_ccd_l = ccd_long;
      if (write_recovery != 0) begin
        env.cfg.timing[0].t_wr    = write_recovery;
        env.cfg.timing[0].t_wtr_l = write_recovery;
      end
      env.boot();
      env.axi.no_backpressure();
      layer           = 0;
      violations_seen = env.stack.violations();
      note($sformatf("bank policy: %s, refresh off, AGE_CAP %0d, HIT_LIMIT %0d, PAGE_IDLE %0d, tCCD_L %0d, tWR %0d, tWTR_L %0d",
                     env.cfg.describe(), env.cfg.age_cap, env.cfg.hit_limit, env.cfg.page_idle,
                     env.cfg.active_timing().t_ccd_l, env.cfg.active_timing().t_wr, env.cfg.active_timing().t_wtr_l));
    endtask

    function string organization();
      return $sformatf("%s%0d", choose(env.cfg.merged, "merged", "indep"), env.cfg.layers());
    endfunction

    // Column spacing of one bank: a layer's slot turn, or tCCD_L in the merged rank
    function int unsigned column_spacing();
      if (env.cfg.merged) return env.cfg.active_timing().t_ccd_l;
      return 4 * env.cfg.layers() / env.cfg.beats_per_cycle();
    endfunction

    // Cycles from the first to the last beat of a burst
    function int unsigned burst_span();
      if (env.cfg.merged) return 4 / env.cfg.beats_per_cycle() - 1;
      return 4 * env.cfg.layers() / env.cfg.beats_per_cycle() - 1;
    endfunction

    function lmc_policy_request send(input bit write, input int unsigned target_layer, input int unsigned bank,
                                     input int unsigned row, input int unsigned col, input int unsigned qos,
                                     input int unsigned id, input string kind,
                                     input logic [LMC_AXI_STRB_WIDTH-1:0] strb = '1);
      lmc_policy_request request;
      request            = new();
      request.line_index = env.map.encode(target_layer, bank, row, col);
      request.bank       = bank;
      request.row        = row;
      request.kind       = kind;
      request.watch      = env.monitor.watch(write, target_layer, bank, row, col, -1);
      if (write) request.txn = env.line_write(request.line_index, random_line(), strb, id);
      else request.txn = env.line_read(request.line_index, id);
      request.txn.qos = qos;
      return request;
    endfunction

    function bit served(lmc_policy_request request);
      return request.watch.col_cycle >= 0 && request.txn.done;
    endfunction

    // Step until every request has its column command and its response, or the watchdog expires
    task wait_served(input lmc_policy_request requests [$], input string what);
      longint deadline;
      bit     all_served;
      deadline = core_cycle + CASE_WATCHDOG;
      do begin
        all_served = 1'b1;
        foreach (requests[index]) all_served &= served(requests[index]);
        if (all_served) return;
        env.board.core_cycles(1);
      end while (core_cycle < deadline);
      hung = 1'b1;
      foreach (requests[index]) begin
        if (!served(requests[index])) begin
          report_error($sformatf("%s: hang, %s not served within %0d cycles", what, requests[index].describe(),
                                 CASE_WATCHDOG));
        end
      end
    endtask

    task wait_handshake(lmc_policy_request request, input int unsigned limit);
      for (int unsigned count = 0; count < limit && request.start_cycle() < 0; count++) env.board.core_cycles(1);
    endtask

    // Fail the case on any stack model violation since the last check
    function void check_violations(input string what);
      int unsigned now;
      now = env.stack.violations();
      if (now != violations_seen) begin
        report_error($sformatf("%s: %0d stack model violations", what, now - violations_seen));
      end
      violations_seen = now;
    endfunction

    // Cycle of the first PRE or ACT to a bank at or after a cycle
    function longint row_command_after(input int unsigned bank, input longint first);
      foreach (env.monitor.row_log[index]) begin
        if (env.monitor.row_log[index].cycle >= first && env.monitor.row_log[index].bank == bank &&
            env.monitor.row_log[index].layer == layer &&
            (env.monitor.row_log[index].op == LMC_ROW_PRE || env.monitor.row_log[index].op == LMC_ROW_ACT)) begin
          return env.monitor.row_log[index].cycle;
        end
      end
      return -1;
    endfunction

    // Cycle of the first column command to a bank at or after a cycle
    function longint column_command_after(input int unsigned bank, input longint first);
      foreach (env.monitor.col_log[index]) begin
        if (env.monitor.col_log[index].cycle >= first && env.monitor.col_log[index].bank == bank &&
            env.monitor.col_log[index].layer == layer) begin
          return env.monitor.col_log[index].cycle;
        end
      end
      return -1;
    endfunction

    // Cycle of the last RD to a bank before a cycle
    function longint read_before(input int unsigned bank, input longint last);
      longint found;
      found = -1;
      foreach (env.monitor.col_log[index]) begin
        if (env.monitor.col_log[index].cycle >= last) break;
        if (!env.monitor.col_log[index].write && env.monitor.col_log[index].layer == layer &&
            env.monitor.col_log[index].bank == bank) begin
          found = env.monitor.col_log[index].cycle;
        end
      end
      return found;
    endfunction

    // Cycle of the first RD to one DRAM address at or after a cycle
    function longint read_after(input int unsigned bank, input int unsigned row, input int unsigned col,
                                input longint first);
      foreach (env.monitor.col_log[index]) begin
        if (env.monitor.col_log[index].cycle >= first && !env.monitor.col_log[index].write &&
            env.monitor.col_log[index].layer == layer && env.monitor.col_log[index].bank == bank &&
            env.monitor.col_log[index].row == row && env.monitor.col_log[index].col == col) begin
          return env.monitor.col_log[index].cycle;
        end
      end
      return -1;
    endfunction
  endclass

  // One hit and one conflict to an open row, for every pair of priority classes
  //
  // A full write opens the row and serves a column. The pair is queued while the write's tWR and tWTR
  // still block both the precharge and the read, so stage 1 sees them together. For a capped request
  // beside an uncapped one, tWR and tWTR_L are raised to 40 cycles and AGE_CAP lowered to 16, and the
  // uncapped request is sent so that it is still under the cap when the bank's first command is picked.
  class test_hit_conflict_classes extends lmc_bank_test;
    int unsigned case_index;
    longint      worst_wait;
    longint      worst_handshake_wait;
    string       worst_case;
    int unsigned cases_run;

    // Later of the opening write's own limits and the pair's earliest issue, plus two row visits: the
    // precharge, a visit of tRAS or RD plus tRTP, a second precharge and activate, a slot wait per
    // column command, and one cycle of stale policy at each of four decisions
    function longint wait_bound();
      lmc_timing_t t;
      longint      visit;
      t     = env.cfg.active_timing();
      visit = t.t_rcd + column_spacing() + t.t_rtp;
      if (t.t_ras > visit) visit = t.t_ras;
      return t.t_rp + visit + t.t_rp + t.t_rcd + column_spacing() + 4;
    endfunction

    function int unsigned qos_of(input lmc_policy_class_e class_id);
      return (class_id == CLASS_QOS) ? 15 : 0;
    endfunction

    task run_case(input lmc_policy_class_e hit_class, input lmc_policy_class_e conflict_class, input bit hit_first);
      lmc_policy_request opener;
      lmc_policy_request hit;
      lmc_policy_request conflict;
      lmc_policy_request first;
      lmc_policy_request second;
      lmc_policy_request pair [$];
      lmc_timing_t       t;
      string             what;
      int unsigned       bank;
      int unsigned       row;
      bit                mixed;
      longint            reference_cycle;
      longint            last_column;
      longint            wait_cycles;
      longint            first_command;
      longint            column_command;
      t    = env.cfg.active_timing();
      bank = case_index % 16;
      row  = 100 + 2 * case_index;
      mixed = (hit_class == CLASS_CAPPED) != (conflict_class == CLASS_CAPPED);
      what = $sformatf("%s case %0d: hit %s, conflict %s, %s first, bank %0d", organization(), case_index,
                       class_name(hit_class), class_name(conflict_class), choose(hit_first, "hit", "conflict"), bank);
      note({what, ": start"});

      // Open the row with a write whose tWR and tWTR still block both requests when the pair is queued
      opener = send(1'b1, layer, bank, row, 63, 0, 13, "opener");
      pair   = '{opener};
      wait_served(pair, {what, ", opening write"});
      if (hung) return;
      if (hit_first) hit = send(1'b0, layer, bank, row, 1, qos_of(hit_class), 10, "hit");
      else conflict = send(1'b0, layer, bank, row + 1, 2, qos_of(conflict_class), 11, "conflict");
      first = hit_first ? hit : conflict;

      // Send an uncapped request beside a capped one shortly before the write recovery ends
      if (mixed) begin
        while (core_cycle < opener.watch.col_cycle + t.wl + burst_span() + t.t_wr - env.cfg.age_cap + 2) begin
          env.board.core_cycles(1);
        end
      end
      if (hit_first) conflict = send(1'b0, layer, bank, row + 1, 2, qos_of(conflict_class), 11, "conflict");
      else hit = send(1'b0, layer, bank, row, 1, qos_of(hit_class), 10, "hit");
      second = hit_first ? conflict : hit;

      pair = '{hit, conflict};
      wait_served(pair, what);
      if (hung) return;
      cases_run++;

      // Check that the classes were the ones chosen when the bank's first command was picked
      first_command  = row_command_after(bank, opener.watch.col_cycle + 1);
      column_command = column_command_after(bank, opener.watch.col_cycle + 1);
      if (column_command >= 0 && (first_command < 0 || column_command < first_command)) first_command = column_command;
      if (mixed) begin
        if (first_command - 2 - first.start_cycle() <= env.cfg.age_cap ||
            first_command - 2 - second.start_cycle() >= env.cfg.age_cap) begin
          report_error($sformatf("%s: stimulus not produced, ages %0d and %0d when the first command was picked, AGE_CAP %0d",
                                 what, first_command - 2 - first.start_cycle(), first_command - 2 - second.start_cycle(),
                                 env.cfg.age_cap));
        end
      end else begin
        if (hit_class != CLASS_CAPPED && hit.watch.col_cycle - hit.start_cycle() >= env.cfg.age_cap) begin
          report_error({what, ": stimulus not produced, the hit passed the age cap"});
        end
        if (conflict_class != CLASS_CAPPED && conflict.watch.col_cycle - conflict.start_cycle() >= env.cfg.age_cap) begin
          report_error({what, ": stimulus not produced, the conflict passed the age cap"});
        end
      end
      if (first_command < second.start_cycle() + 5) begin
        report_error($sformatf("%s: stimulus not produced, bank %0d took a command in cycle %0d before stage 1 saw both requests",
                               what, bank, first_command));
      end

      // Measure from the later of the write's tWR and the pair's earliest issue
      reference_cycle = opener.watch.col_cycle + t.wl + burst_span() + t.t_wr;
      if (second.start_cycle() + 6 > reference_cycle) reference_cycle = second.start_cycle() + 6;
      last_column = (hit.watch.col_cycle > conflict.watch.col_cycle) ? hit.watch.col_cycle : conflict.watch.col_cycle;
      wait_cycles = last_column - reference_cycle;
      note($sformatf("%s: RD of the hit in cycle %0d, of the conflict in cycle %0d, %0d cycles past the reference cycle %0d",
                     what, hit.watch.col_cycle, conflict.watch.col_cycle, wait_cycles, reference_cycle));
      if (wait_cycles > worst_wait) begin
        worst_wait = wait_cycles;
        worst_case = what;
      end
      if (last_column - second.start_cycle() > worst_handshake_wait) begin
        worst_handshake_wait = last_column - second.start_cycle();
      end
      if (wait_cycles > wait_bound()) begin
        report_error($sformatf("%s: served %0d cycles past the reference cycle, bound %0d", what, wait_cycles,
                               wait_bound()));
      end
      env.wait_idle();
      check_violations(what);
      case_index++;
    endtask

    task run_organization(input bit merged);
      lmc_policy_class_e classes [3];
      classes    = '{CLASS_CAPPED, CLASS_QOS, CLASS_REST};
      worst_wait = -1;
      worst_handshake_wait = -1;
      cases_run  = 0;

      // Uncapped classes, with AGE_CAP above any wait here
      boot_bank(merged, 200, 255);
      for (int repeat_index = 0; repeat_index < 2 && !hung; repeat_index++) begin
        for (int hit_index = 1; hit_index < 3; hit_index++) begin
          for (int conflict_index = 1; conflict_index < 3; conflict_index++) begin
            for (int order = 0; order < 2 && !hung; order++) begin
              run_case(classes[hit_index], classes[conflict_index], order == 0);
            end
          end
        end
      end
      if (hung) return;
      env.finish();

      // Both capped: an AGE_CAP of one puts every request past the cap as it is queued
      boot_bank(merged, 1, 255);
      for (int repeat_index = 0; repeat_index < 2 && !hung; repeat_index++) begin
        for (int order = 0; order < 2 && !hung; order++) run_case(CLASS_CAPPED, CLASS_CAPPED, order == 0);
      end
      if (hung) return;
      env.finish();

      // One capped request, the older one, beside an uncapped one
      boot_bank(merged, 16, 255, 0, 40);
      for (int repeat_index = 0; repeat_index < 2 && !hung; repeat_index++) begin
        for (int other = 1; other < 3 && !hung; other++) begin
          run_case(CLASS_CAPPED, classes[other], 1'b1);
          if (!hung) run_case(classes[other], CLASS_CAPPED, 1'b0);
        end
      end
      if (hung) return;
      env.finish();

      measure($sformatf("sched_hit_conflict_%s_worst_wait", organization()), real'(worst_wait), real'(wait_bound()),
              1'b1, $sformatf("%0d cases, cycles past the later of the write's tWR and the pair's earliest issue, worst %s",
                              cases_run, worst_case));
      report_figure($sformatf("sched_hit_conflict_%s_worst_handshake_wait", organization()),
                    real'(worst_handshake_wait), "later handshake of the pair to its last RD");
      if (cases_run != 28) report_error($sformatf("%s: %0d of 28 cases ran", organization(), cases_run));
    endtask

    virtual task run();
      case_index = 0;
      run_organization(1'b0);
      if (hung) return;
      run_organization(1'b1);
    endtask
  endclass

  // A fill read and a host read that meet on one open bank, swept cycle by cycle
  //
  // Row A has served a RD. A partial write to one row needs a fill read, which is scheduled as a read,
  // and a host read goes to the other row, so that either the fill read or the host read is the hit.
  class test_fill_conflict_sweep extends lmc_bank_test;
    int unsigned window;
    int unsigned trial;
    int unsigned meetings [2];
    longint      worst_wait;
    string       worst_trial;
    longint      tightest;
    int unsigned at_rtp;

    function int unsigned trial_bank(input int unsigned index);
      return index % 16;
    endfunction

    function int unsigned trial_row(input int unsigned index);
      return 200 + 2 * index;
    endfunction

    // Store known data in every line the sweep touches, so the fill reads and the reads compare it
    task store_lines(input int unsigned trials);
      for (int unsigned index = 0; index < trials; index++) begin
        for (int unsigned row = 0; row < 2; row++) begin
          for (int unsigned col = 0; col < 3; col++) begin
            while (env.axi.writes_open >= 32) env.board.core_cycles(1);
            void'(env.line_write(env.map.encode(layer, trial_bank(index), trial_row(index) + row, col), random_line(),
                                 '1, 0));
          end
        end
      end
      env.wait_queues_empty();
      note($sformatf("fill sweep: %0d lines stored", 6 * trials));
    endtask

    task run_trial(input bit fill_hits, input int offset);
      lmc_policy_request opener;
      lmc_policy_request fill_write;
      lmc_policy_request host_read;
      lmc_policy_request pending [$];
      lmc_axi_txn        check;
      string             what;
      int unsigned       bank;
      int unsigned       row;
      int unsigned       fill_row;
      int unsigned       read_row;
      longint            start;
      longint            fill_cycle;
      longint            first_command;
      longint            later;
      longint            wait_cycles;
      longint            precharge;
      bank     = trial_bank(trial);
      row      = trial_row(trial);
      fill_row = fill_hits ? row : row + 1;
      read_row = fill_hits ? row + 1 : row;
      what     = $sformatf("%s trial %0d: fill read %s, write %0d cycles after the read, bank %0d", organization(), trial,
                           choose(fill_hits, "hits", "conflicts"), offset, bank);

      // Open row A with a read
      opener  = send(1'b0, layer, bank, row, 0, 0, 13, "opener");
      pending = '{opener};
      wait_served(pending, {what, ", opener"});
      if (hung) return;

      // Send the partial write and the host read, offset by the given number of cycles
      start = core_cycle;
      for (int step = 0; step <= ((offset < 0) ? -offset : offset); step++) begin
        if (step == ((offset > 0) ? offset : 0)) begin
          fill_write = send(1'b1, layer, bank, fill_row, 1, 0, 5, "partial write", PARTIAL_STROBES);
        end
        if (step == ((offset < 0) ? -offset : 0)) begin
          host_read = send(1'b0, layer, bank, read_row, 2, 0, 6, "host read");
        end
        env.board.core_cycles(1);
      end
      pending = '{fill_write, host_read};
      wait_served(pending, what);
      if (hung) return;

      // Check the fill read and whether stage 1 saw both requests before the bank took a command
      fill_cycle = read_after(bank, fill_row, 1, start);
      if (fill_cycle < 0 || fill_cycle > fill_write.watch.col_cycle) begin
        report_error({what, ": stimulus not produced, no fill read before the WR"});
      end
      later         = (fill_write.start_cycle() > host_read.start_cycle()) ? fill_write.start_cycle() : host_read.start_cycle();
      first_command = row_command_after(bank, start);
      if (first_command < 0 || (column_command_after(bank, start) >= 0 && column_command_after(bank, start) < first_command)) begin
        first_command = column_command_after(bank, start);
      end
      if (first_command >= later + 5) meetings[fill_hits]++;

      // Track how close the precharge of the open row came to the RD before it
      precharge = -1;
      foreach (env.monitor.row_log[index]) begin
        if (env.monitor.row_log[index].cycle >= start && env.monitor.row_log[index].op == LMC_ROW_PRE &&
            env.monitor.row_log[index].layer == layer && env.monitor.row_log[index].bank == bank) begin
          precharge = env.monitor.row_log[index].cycle;
          break;
        end
      end
      if (precharge >= 0 && read_before(bank, precharge) >= 0) begin
        longint spacing;
        spacing = precharge - read_before(bank, precharge);
        if (tightest < 0 || spacing < tightest) tightest = spacing;
        at_rtp += spacing == env.cfg.active_timing().t_rtp;
      end
      wait_cycles = host_read.watch.col_cycle - host_read.start_cycle();
      if (fill_cycle - fill_write.start_cycle() > wait_cycles) wait_cycles = fill_cycle - fill_write.start_cycle();
      if (wait_cycles > worst_wait) begin
        worst_wait  = wait_cycles;
        worst_trial = what;
      end
      note($sformatf("%s: handshakes %0d apart, fill RD in cycle %0d, host RD in cycle %0d, WR in cycle %0d, first command to the bank in cycle %0d%s",
                     what, fill_write.start_cycle() - host_read.start_cycle(), fill_cycle, host_read.watch.col_cycle,
                     fill_write.watch.col_cycle, first_command, choose(first_command >= later + 5, ", both seen first", "")));

      // Read the written line back against the reference model
      check = env.line_read(fill_write.line_index, 7);
      env.wait_done(check, CASE_WATCHDOG);
      if (!check.done) begin
        hung = 1'b1;
        return;
      end
      check_violations(what);
      trial++;
    endtask

    task run_organization(input bit merged);
      int unsigned trials;
      trials     = 2 * (2 * window + 1);
      worst_wait = -1;
      meetings   = '{0, 0};
      tightest   = -1;
      at_rtp     = 0;
      boot_bank(merged, header("AGE_CAP_RESET"), 255);
      trial = 0;
      store_lines(trials);
      for (int role = 0; role < 2 && !hung; role++) begin
        for (int offset = -int'(window); offset <= int'(window) && !hung; offset++) begin
          run_trial(role == 0, offset);
        end
        note($sformatf("fill sweep: %s, fill read as the %s, %0d offsets, %0d with both requests seen before the first command to the bank",
                       organization(), choose(role == 0, "hit", "conflict"), 2 * window + 1, meetings[role == 0]));
      end
      if (hung) return;
      env.finish();
      report_figure($sformatf("sched_fill_conflict_%s_worst_wait", organization()), real'(worst_wait),
                    $sformatf("handshake to RD over %0d trials, worst %s", trials, worst_trial));
      report_figure($sformatf("sched_fill_conflict_%s_meetings", organization()), real'(meetings[0] + meetings[1]),
                    $sformatf("%0d as the hit, %0d as the conflict", meetings[1], meetings[0]));
      report_figure($sformatf("sched_fill_conflict_%s_tightest_rd_to_pre", organization()), real'(tightest),
                    $sformatf("explicit PRE of the bank after its last RD, tRTP %0d, %0d trials at tRTP",
                              env.cfg.active_timing().t_rtp, at_rtp));
      if (meetings[0] == 0 || meetings[1] == 0) begin
        report_error($sformatf("%s: stimulus not produced, in one role no offset had both requests seen before the first command to the bank",
                               organization()));
      end
    endtask

    virtual task run();
      window = 8;
      run_organization(1'b0);
      if (hung) return;
      run_organization(1'b1);
    endtask
  endclass

  // Row hits allocated around the first column command of a row and the command that reaches HIT_LIMIT
  //
  // A read opens row A, and an older request for row B of the same bank waits. A stream of 24 hits,
  // one per cycle, starts at a swept offset, so hits are allocated in and after the cycles of both
  // commands. Every hit that gets its RD before the conflict passes that conflict.
  class test_hit_limit_arrival extends lmc_bank_test;
    int unsigned trial;
    int unsigned largest;
    string       largest_trial;
    int unsigned covered_first;
    int unsigned covered_limit;

    function int unsigned pass_bound();
      bit two_more;
      two_more = env.cfg.merged && env.cfg.active_timing().t_ccd_l == 1;
      return env.cfg.hit_limit + (two_more ? 2 : 1);
    endfunction

    // Tell whether a hit was allocated in the cycle of a command or up to two cycles after it
    function bit allocated_around(input lmc_policy_request hits [$], input longint command_cycle);
      if (command_cycle < 0) return 1'b0;
      foreach (hits[index]) begin
        longint allocated;
        allocated = hits[index].start_cycle() + 3;
        if (allocated >= command_cycle && allocated <= command_cycle + 2) return 1'b1;
      end
      return 1'b0;
    endfunction

    task run_trial(input bit qos_conflict, input int unsigned stream_start, input int unsigned hit_count);
      lmc_policy_request opener;
      lmc_policy_request conflict;
      lmc_policy_request hits [$];
      lmc_policy_request pending [$];
      longint            passing [$];
      longint            deadline;
      longint            limit_column;
      string             what;
      int unsigned       bank;
      int unsigned       row;
      bank = trial % 16;
      row  = 400 + 2 * trial;
      what = $sformatf("%s trial %0d: %s conflict, hits from %0d cycles after the ACT, bank %0d", organization(), trial,
                       choose(qos_conflict, "high-QoS", "equal-class"), stream_start, bank);

      // Open row A and queue the conflict, a high-QoS one only behind the ACT so that it does not take the bank first
      opener   = send(1'b0, layer, bank, row, 0, 0, 13, "opener");
      deadline = core_cycle + CASE_WATCHDOG;
      while (qos_conflict && !(env.monitor.row_open[layer][bank] && env.monitor.open_row[layer][bank] == row) &&
             core_cycle < deadline) begin
        env.board.core_cycles(1);
      end
      conflict = send(1'b0, layer, bank, row + 1, 0, qos_conflict ? 15 : 0, 11, "conflict");

      // Start the hit stream at the swept offset
      env.board.core_cycles(1 + stream_start);
      for (int unsigned index = 0; index < hit_count; index++) begin
        hits.push_back(send(1'b0, layer, bank, row, 1 + index, 0, 20 + index % 8, "hit"));
        env.board.core_cycles(1);
      end
      pending = hits;
      pending.push_back(opener);
      pending.push_back(conflict);
      wait_served(pending, what);
      if (hung) return;
      if (opener.watch.col_cycle > conflict.watch.col_cycle) begin
        report_error({what, ": stimulus not produced, the conflict was served before the row's first RD"});
      end

      // Count the hits whose RD came while the conflict waited
      foreach (hits[index]) begin
        if (hits[index].watch.col_cycle < conflict.watch.col_cycle) passing.push_back(hits[index].watch.col_cycle);
      end
      passing.sort();
      limit_column = (passing.size() >= env.cfg.hit_limit && env.cfg.hit_limit > 0) ? passing[env.cfg.hit_limit - 1] : -1;
      covered_first += allocated_around(hits, opener.watch.col_cycle);
      covered_limit += allocated_around(hits, limit_column);
      note($sformatf("%s: first RD in cycle %0d, limit reached in cycle %0d, conflict RD in cycle %0d, %0d hits passed",
                     what, opener.watch.col_cycle, limit_column, conflict.watch.col_cycle, passing.size()));
      if (passing.size() > largest) begin
        largest       = passing.size();
        largest_trial = what;
      end
      if (passing.size() > pass_bound()) begin
        report_error($sformatf("%s: %0d hits passed the conflict in one row visit, at most %0d allowed", what,
                               passing.size(), pass_bound()));
      end
      env.wait_idle();
      env.board.core_cycles(40);
      check_violations(what);
      trial++;
    endtask

    task run_configuration(input bit merged, input int unsigned ccd_long);
      string name;
      boot_bank(merged, header("AGE_CAP_RESET"), 16, ccd_long);
      name          = $sformatf("%s%s", organization(), choose(ccd_long == 1, "_ccd1", ""));
      largest       = 0;
      largest_trial = "none";
      covered_first = 0;
      covered_limit = 0;
      trial         = 0;
      for (int variant = 0; variant < 2 && !hung; variant++) begin
        for (int unsigned offset = 0; offset <= 6 && !hung; offset++) begin
          run_trial(variant == 1, offset, 24);
        end
        note($sformatf("hit limit: %s, %s conflict swept, largest pass count so far %0d", name,
                       choose(variant == 1, "high-QoS", "equal-class"), largest));
      end
      if (hung) return;
      env.finish();
      measure($sformatf("sched_hit_limit_%s_largest_pass", name), real'(largest), real'(pass_bound()), 1'b1,
              $sformatf("hits served while an older conflict waited, one row visit, HIT_LIMIT %0d, %s",
                        env.cfg.hit_limit, largest_trial));
      report_figure($sformatf("sched_hit_limit_%s_allocations", name), real'(covered_first + covered_limit),
                    $sformatf("%0d trials with a hit allocated in or just after the first RD, %0d after the limit command",
                              covered_first, covered_limit));
      if (covered_first == 0 || covered_limit == 0) begin
        report_error($sformatf("%s: stimulus not produced, no hit allocated in or just after the %s", name,
                               choose(covered_first == 0, "first RD of the row", "command that reached HIT_LIMIT")));
      end
    endtask

    virtual task run();
      run_configuration(1'b0, 0);
      if (hung) return;
      run_configuration(1'b1, 0);
      if (hung) return;
      run_configuration(1'b1, 1);
    endtask
  endclass

endpackage
