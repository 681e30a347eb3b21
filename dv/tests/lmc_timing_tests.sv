// Loimaa-MC exact DRAM timing tests

package lmc_timing_tests_pkg;
  import lmc_pkg::*;
  import lmc_tb_pkg::*;
  import lmc_test_base_pkg::*;
  import lmc_config_tests_pkg::*;

  localparam logic [31:0] CTRL_SELF_REFRESH = 32'h1;

  // Earliest issue after the AXI handshake, set by the request pipeline and the two scheduler stages
  localparam longint ROW_AFTER_HANDSHAKE       = 5;
  localparam longint COLUMN_AFTER_HANDSHAKE    = 5;
  localparam longint FAST_PATH_AFTER_HANDSHAKE = 3;

  // One request of a directed scenario
  typedef struct {
    bit          write;
    int unsigned layer;
    int unsigned bank;
    int unsigned row;
    int unsigned col;
  } lmc_probe_t;

  // Host request whose commands an audit judges, with its AXI handshake
  typedef struct {
    bit          write;
    int unsigned layer;
    int unsigned bank;
    int unsigned row;
    int unsigned col;
    longint      handshake;
    longint      done;
  } lmc_timed_request_t;

  // Earliest issue cycle of every command of a window, from the timing rules and the commands before it
  class lmc_timing_audit;
    lmc_env      env;
    lmc_timing_t t;
    int unsigned span;
    int unsigned checked;
    int unsigned late;
    int unsigned early;
    int unsigned policy;
    bit          judge_precharge = 1'b1;
    string       failures [$];
    lmc_timed_request_t requests [$];

    function new(lmc_env env);
      this.env = env;
    endfunction

    function void start();
      t    = env.cfg.active_timing();
      span = env.cfg.merged ? 0 : ((env.cfg.layers() == 2) ? 1 : (env.cfg.layers() == 4) ? 3 : 6);
    endfunction

    function bit covers(lmc_row_record_t record, input int unsigned layer);
      return env.cfg.merged || record.all_layers || record.layer == layer;
    endfunction

    function void raise(ref longint bound, ref string rule, input longint value, input string name);
      if (value > bound) begin
        bound = value;
        rule  = name;
      end
    endfunction

    // Cycle of the first command of an operation at or after a cycle, or -1
    function longint next_row(input lmc_row_op_e op, input longint from);
      foreach (env.monitor.row_log[index]) begin
        if (env.monitor.row_log[index].cycle >= from && env.monitor.row_log[index].op == op) begin
          return env.monitor.row_log[index].cycle;
        end
      end
      return -1;
    endfunction

    // Rules that hold off any command to a layer
    function void channel_bound(input int unsigned layer, input longint at, ref longint bound, ref string rule);
      longint entry;
      lmc_row_op_e exit_op;
      entry = -1;
      foreach (env.monitor.row_log[index]) begin
        lmc_row_record_t record;
        record = env.monitor.row_log[index];
        if (record.cycle >= at) break;
        case (record.op)
          LMC_ROW_PDE, LMC_ROW_SRE: begin
            entry   = record.cycle;
            exit_op = (record.op == LMC_ROW_PDE) ? LMC_ROW_PDX : LMC_ROW_SRX;
          end
          default: begin
          end
        endcase
        if (record.op == LMC_ROW_PDX || record.op == LMC_ROW_SRX) entry = -1;
        case (record.op)
          LMC_ROW_SRX: raise(bound, rule, record.cycle + t.t_xs, "tXS after SRX");
          LMC_ROW_PDX: raise(bound, rule, record.cycle + t.t_xp, "tXP after PDX");
          LMC_ROW_MRW: raise(bound, rule, record.cycle + t.t_mrd, "tMRD after MRW");
          LMC_ROW_REFAB: begin
            if (covers(record, layer)) raise(bound, rule, record.cycle + t.t_rfcab, "tRFCab after REFAB");
          end
          default: begin
          end
        endcase
      end

      // Hold a command that would fall inside power-down or self-refresh until after the exit
      if (entry >= 0) begin
        longint exit_cycle;
        exit_cycle = next_row(exit_op, at);
        if (exit_cycle < 0) begin
          raise(bound, rule, longint'(1) << 60, "no exit yet");
        end else if (exit_op == LMC_ROW_PDX) begin
          raise(bound, rule, exit_cycle + t.t_xp, "tXP after PDX");
        end else begin
          raise(bound, rule, exit_cycle + t.t_xs, "tXS after SRX");
        end
      end
    endfunction

    // Cycle at which the bank's last column command before a cycle closed it, or -1
    function longint auto_close(input int unsigned layer, input int unsigned bank, input longint at,
                                input longint act);
      longint close_at;
      close_at = -1;
      foreach (env.monitor.col_log[index]) begin
        lmc_col_record_t record;
        record = env.monitor.col_log[index];
        if (record.cycle >= at) break;
        if (record.cycle < act || record.layer != layer || record.bank != bank || !record.auto_pre) continue;
        close_at = record.write ? record.cycle + t.wl + span + t.t_wr : record.cycle + t.t_rtp;
        if (close_at < act + t.t_ras) close_at = act + t.t_ras;
      end
      return close_at;
    endfunction

    function longint last_row(input lmc_row_op_e op, input int unsigned layer, input int bank, input longint at);
      longint found;
      found = -1;
      foreach (env.monitor.row_log[index]) begin
        lmc_row_record_t record;
        record = env.monitor.row_log[index];
        if (record.cycle >= at) break;
        if (record.op == op && covers(record, layer) && (bank < 0 || record.bank == bank)) found = record.cycle;
      end
      return found;
    endfunction

    // Lower bound of an ACT from the rules of its bank and layer
    function longint act_bound(input int unsigned layer, input int unsigned bank, input longint at, ref string rule);
      longint bound;
      longint act;
      longint close_at;
      longint window [$];
      bound = -1;
      channel_bound(layer, at, bound, rule);
      act = last_row(LMC_ROW_ACT, layer, bank, at);
      if (act >= 0) begin
        longint closed;
        raise(bound, rule, act + t.t_rc, "tRC after ACT");
        close_at = auto_close(layer, bank, at, act);
        closed   = last_row(LMC_ROW_PRE, layer, bank, at);
        if (last_row(LMC_ROW_PREA, layer, -1, at) > closed) closed = last_row(LMC_ROW_PREA, layer, -1, at);
        if (close_at >= 0) begin
          raise(bound, rule, close_at + t.t_rp, "tRP after auto-precharge");
        end else if (closed < act) begin
          raise(bound, rule, at + 1, "bank still open");
        end
      end
      foreach (env.monitor.row_log[index]) begin
        lmc_row_record_t record;
        record = env.monitor.row_log[index];
        if (record.cycle >= at) break;
        if (!covers(record, layer)) continue;
        if ((record.op == LMC_ROW_PRE && record.bank == bank) || record.op == LMC_ROW_PREA) begin
          raise(bound, rule, record.cycle + t.t_rp, "tRP after PRE");
        end
        if (record.op == LMC_ROW_REFPB && record.bank == bank) begin
          raise(bound, rule, record.cycle + t.t_rfcpb, "tRFCpb after REFPB");
        end
        if (record.op == LMC_ROW_ACT || record.op == LMC_ROW_REFPB) begin
          window.push_back(record.cycle);
          if (record.bank != bank && record.bank / 4 == bank / 4) begin
            raise(bound, rule, record.cycle + t.t_rrd_l, "tRRD_L after ACT or REFPB");
          end else if (record.bank != bank) begin
            raise(bound, rule, record.cycle + t.t_rrd_s, "tRRD_S after ACT or REFPB");
          end
        end
      end
      if (window.size() >= 4) begin
        raise(bound, rule, window[window.size() - 4] + t.t_faw, "tFAW");
      end
      return bound;
    endfunction

    // Lower bound of a PRE from the accesses since the bank's ACT
    function longint pre_bound(input int unsigned layer, input int unsigned bank, input longint at,
                               input longint issued, ref string rule);
      longint bound;
      longint act;
      bound = -1;
      channel_bound(layer, at, bound, rule);
      act = last_row(LMC_ROW_ACT, layer, bank, issued);
      if (act >= 0) raise(bound, rule, act + t.t_ras, "tRAS after ACT");
      foreach (env.monitor.col_log[index]) begin
        lmc_col_record_t record;
        record = env.monitor.col_log[index];
        if (record.cycle >= at) break;
        if (record.cycle < act || record.layer != layer || record.bank != bank) continue;
        if (record.write) begin
          raise(bound, rule, record.cycle + t.wl + span + t.t_wr, "WL+D+tWR after WR");
        end else begin
          raise(bound, rule, record.cycle + t.t_rtp, "tRTP after RD");
        end
      end
      return bound;
    endfunction

    // Global slots of a burst whose command is presented in cycle at (two or four layers, full rate)
    function void burst_slots(input bit write, input int unsigned layer, input longint at, output longint slots [4]);
      longint first_cycle;
      first_cycle = at + (write ? t.wl : t.rl);
      for (int beat = 0; beat < 4; beat++) begin
        if (env.cfg.merged) begin
          slots[beat] = 4 * first_cycle + beat;
        end else begin
          slots[beat] = 4 * first_cycle + layer + beat * env.cfg.layers();
        end
      end
    endfunction

    // Tell whether a burst at a cycle keeps clear of the slots and direction gaps of earlier bursts
    function bit slots_free(input bit write, input int unsigned layer, input longint at);
      longint mine [4];
      burst_slots(write, layer, at, mine);
      foreach (env.monitor.col_log[index]) begin
        lmc_col_record_t record;
        longint          theirs [4];
        record = env.monitor.col_log[index];
        if (record.cycle >= at) break;
        if (record.cycle + 40 < at) continue;
        burst_slots(record.write, record.layer, record.cycle, theirs);

        // Place a burst of the other direction only beyond the gap after every beat of the earlier one
        if (record.write != write) begin
          longint first_mine;
          longint last_theirs;
          first_mine  = mine[0];
          last_theirs = theirs[0];
          foreach (mine[beat]) if (mine[beat] < first_mine) first_mine = mine[beat];
          foreach (theirs[beat]) if (theirs[beat] > last_theirs) last_theirs = theirs[beat];
          if (first_mine - last_theirs <= longint'(record.write ? t.gap_wr : t.gap_rw)) return 1'b0;
          continue;
        end
        foreach (mine[beat]) begin
          foreach (theirs[other]) begin
            if (mine[beat] == theirs[other]) return 1'b0;
          end
        end
      end
      return 1'b1;
    endfunction

    // Lower bound of a column command from its bank, layer and same-direction rules
    function longint col_bound(input bit write, input int unsigned layer, input int unsigned bank, input longint at,
                               input longint issued, ref string rule);
      longint bound;
      longint act;
      bound = -1;
      channel_bound(layer, at, bound, rule);
      act = last_row(LMC_ROW_ACT, layer, bank, issued);
      if (act >= 0) raise(bound, rule, act + t.t_rcd, "tRCD after ACT");
      foreach (env.monitor.col_log[index]) begin
        lmc_col_record_t record;
        bit              same_group;
        record = env.monitor.col_log[index];
        if (record.cycle >= at) break;
        if (record.layer != layer) continue;
        same_group = record.bank / 4 == bank / 4;
        if (!write && record.write) begin
          raise(bound, rule, record.cycle + t.wl + span + (same_group ? t.t_wtr_l : t.t_wtr_s),
                same_group ? "WL+D+tWTR_L after WR" : "WL+D+tWTR_S after WR");
        end
        if (env.cfg.merged && record.write == write) begin
          raise(bound, rule, record.cycle + (same_group ? t.t_ccd_l : t.t_ccd_s), same_group ? "tCCD_L" : "tCCD_S");
        end
      end
      return bound;
    endfunction

    function bit row_port_busy(input int unsigned port, input longint at);
      foreach (env.monitor.row_log[index]) begin
        lmc_row_record_t record;
        record = env.monitor.row_log[index];
        if (record.cycle > at) break;
        if (record.cycle == at && (env.cfg.merged || record.all_layers || record.layer % 2 == port)) return 1'b1;
      end
      return 1'b0;
    endfunction

    function bit col_port_busy(input longint at);
      foreach (env.monitor.col_log[index]) begin
        if (env.monitor.col_log[index].cycle > at) break;
        if (env.monitor.col_log[index].cycle == at) return 1'b1;
      end
      return 1'b0;
    endfunction

    // Tell whether an ACT opens a row for a write while reads of the same window went first
    function bit write_activate_after_read(lmc_row_record_t act, input longint first);
      bit read_before;
      read_before = 1'b0;
      foreach (env.monitor.col_log[index]) begin
        lmc_col_record_t record;
        record = env.monitor.col_log[index];
        if (record.cycle <= first) continue;
        if (record.cycle <= act.cycle && !record.write) read_before = 1'b1;
        if (record.cycle > act.cycle && record.layer == act.layer && record.bank == act.bank) begin
          return record.write && read_before;
        end
      end
      return 1'b0;
    endfunction

    // Compare one command with the first cycle from which the rules and its port allowed it
    function void judge(input string scenario, input string what, input longint seen, input longint ready,
                        input longint expected, input string rule);
      string line;
      checked++;
      line = $sformatf("%s: %s in cycle %0d, available from %0d, earliest %0d by %s", scenario, what, seen, ready,
                       expected, rule);
      if (rule == "availability") begin
        note($sformatf("timing: %s, not judged", line));
        checked--;
        return;
      end
      if (seen > expected) begin
        late++;
        failures.push_back($sformatf("%s, %0d cycles late", line, seen - expected));
        report_error($sformatf("timing: %s, %0d cycles late", line, seen - expected));
      end else if (seen < expected) begin
        early++;
        failures.push_back($sformatf("%s, %0d cycles early", line, expected - seen));
        report_error($sformatf("timing: %s, %0d cycles early", line, expected - seen));
      end else begin
        note($sformatf("timing: %s, exact", line));
      end
    endfunction

    // Record a request once it is done, its handshake being the later of the address and the last data beat
    function void add_request(lmc_axi_txn txn);
      lmc_timed_request_t request;
      int unsigned        layer;
      int unsigned        bank;
      int unsigned        row;
      int unsigned        col;
      env.map.decode(txn.addr >> 6, layer, bank, row, col);
      request.write     = txn.write;
      request.layer     = env.cfg.merged ? 0 : layer;
      request.bank      = bank;
      request.row       = row;
      request.col       = col;
      request.handshake = txn.request_cycle;
      request.done      = txn.done_cycle;
      foreach (txn.w_cycle[beat]) begin
        if (txn.w_cycle[beat] > request.handshake) request.handshake = txn.w_cycle[beat];
      end
      requests.push_back(request);
    endfunction

    // Cycle of the column command that served a request, or -1
    function longint column_of(input int index);
      foreach (env.monitor.col_log[other]) begin
        lmc_col_record_t record;
        record = env.monitor.col_log[other];
        if (record.cycle > requests[index].handshake && record.write == requests[index].write &&
            record.layer == requests[index].layer && record.bank == requests[index].bank &&
            record.row == requests[index].row && record.col == requests[index].col) begin
          return record.cycle;
        end
      end
      return -1;
    endfunction

    // Earliest handshake of the requests that waited for a row command, or -1. An ACT serves the requests
    // to the row it opens, and a PRE those to another row of its bank.
    function longint waiting_handshake(lmc_row_record_t command);
      longint      found;
      int unsigned row;
      bit          row_known;
      found     = -1;
      row_known = 1'b0;
      foreach (env.monitor.col_log[index]) begin
        lmc_col_record_t record;
        record = env.monitor.col_log[index];
        if (record.layer != command.layer || record.bank != command.bank) continue;
        if (command.op == LMC_ROW_ACT && record.cycle > command.cycle) begin
          row       = record.row;
          row_known = 1'b1;
          break;
        end
        if (command.op == LMC_ROW_PRE) begin
          if (record.cycle >= command.cycle) break;
          row       = record.row;
          row_known = 1'b1;
        end
      end
      if (command.op == LMC_ROW_ACT && !row_known) return -1;
      foreach (requests[index]) begin
        longint issued;
        if (requests[index].layer != command.layer || requests[index].bank != command.bank) continue;
        if (requests[index].handshake >= command.cycle) continue;
        if (command.op == LMC_ROW_ACT && requests[index].row != row) continue;
        if (command.op == LMC_ROW_PRE && row_known && requests[index].row == row) continue;
        issued = column_of(index);
        if (issued <= command.cycle) continue;
        if (found < 0 || requests[index].handshake < found) found = requests[index].handshake;
      end
      return found;
    endfunction

    // Index of the request that a column command served, or -1
    function int served_request(lmc_col_record_t command);
      int found;
      found = -1;
      foreach (requests[index]) begin
        if (requests[index].handshake < command.cycle && requests[index].write == command.write &&
            requests[index].layer == command.layer && requests[index].bank == command.bank &&
            requests[index].row == command.row && requests[index].col == command.col &&
            (found < 0 || requests[index].handshake > requests[found].handshake)) begin
          found = index;
        end
      end
      return found;
    endfunction

    // Tell whether the idle fast path was open to a read: 1 it was, 0 it was not, -1 the ports cannot tell.
    // An entry is surely queued until its column command, and surely gone once a write has issued or a
    // read's R handshake is done. In between it may still hold its queue.
    function int fast_path(input int index, input longint issued);
      longint handshake;
      bit     clear;
      handshake = requests[index].handshake;
      clear     = 1'b1;
      if (requests[index].write) return 0;
      if (last_row(LMC_ROW_ACT, requests[index].layer, requests[index].bank, issued) > handshake) return 0;
      foreach (requests[other]) begin
        longint column;
        longint gone;
        if (other == index || requests[other].handshake > handshake) continue;
        column = column_of(other);
        gone   = requests[other].write ? column : requests[other].done;
        if (column > handshake + 2) return 0;
        if (gone < 0 || gone >= handshake) clear = 1'b0;
      end
      return clear ? 1 : -1;
    endfunction

    // First cycle from avail at which the timing rules and the row port allowed a row command
    function longint earliest_row(input lmc_row_record_t command, input longint avail, input string avail_rule,
                                  output string rule);
      int unsigned port;
      port = env.cfg.merged ? 0 : command.layer % 2;
      rule = avail_rule;
      if (avail > command.cycle) return avail;
      for (longint at = avail; at <= command.cycle; at++) begin
        longint bound;
        string  binding;
        binding = "availability";
        if (at < command.cycle && row_port_busy(port, at)) continue;
        bound = (command.op == LMC_ROW_ACT) ? act_bound(command.layer, command.bank, at, binding) :
                                              pre_bound(command.layer, command.bank, at, command.cycle, binding);
        if (at >= bound) begin
          rule = (bound == at) ? binding : (at == avail) ? avail_rule : "row port";
          return at;
        end
      end
      rule = "no earlier cycle";
      return command.cycle;
    endfunction

    // First cycle from avail at which the timing rules, the column port and the slots allowed a column command
    function longint earliest_col(input lmc_col_record_t command, input longint avail, input string avail_rule,
                                  output string rule);
      rule = avail_rule;
      if (avail > command.cycle) return avail;
      for (longint at = avail; at <= command.cycle; at++) begin
        longint bound;
        string  binding;
        binding = "availability";
        if (at < command.cycle && col_port_busy(at)) continue;
        bound = col_bound(command.write, command.layer, command.bank, at, command.cycle, binding);
        if (at >= bound && slots_free(command.write, command.layer, at)) begin
          rule = (bound == at) ? binding : (at == avail) ? avail_rule : "column port, slot occupancy or direction gap";
          return at;
        end
      end
      rule = "slot occupancy or direction gap";
      return command.cycle;
    endfunction

    // Judge a precharge that no request waited for against the page idle timer. The timer counts the cycles
    // after the last access except those from the cycle after PDE to the PDX cycle, and the PRE may issue in
    // the cycle after it has counted PAGE_IDLE of them.
    function void judge_idle_close(input string scenario, input lmc_row_record_t command);
      longint access;
      longint at;
      longint counted;
      longint held;
      longint avail;
      longint expected;
      string  rule;
      string  what;
      what   = $sformatf("idle PRE layer %0d bank %0d", command.layer, command.bank);
      access = last_row(LMC_ROW_ACT, command.layer, command.bank, command.cycle);
      foreach (env.monitor.col_log[index]) begin
        if (env.monitor.col_log[index].cycle >= command.cycle) break;
        if (env.monitor.col_log[index].layer == command.layer && env.monitor.col_log[index].bank == command.bank &&
            env.monitor.col_log[index].cycle > access) begin
          access = env.monitor.col_log[index].cycle;
        end
      end
      if (access < 0 || env.cfg.page_idle == 0) begin
        note($sformatf("timing: %s: %s in cycle %0d with no access before it, not judged", scenario, what,
                       command.cycle));
        return;
      end

      // Count the cycles after the access, skipping those in power-down
      at      = access;
      counted = 0;
      held    = 0;
      while (counted < env.cfg.page_idle && at <= command.cycle) begin
        at++;
        if (last_row(LMC_ROW_PDE, 0, -1, at) > last_row(LMC_ROW_PDX, 0, -1, at)) begin
          held++;
        end else begin
          counted++;
        end
      end
      avail = at + 1;
      if (held != 0) begin
        note($sformatf("timing: %s: %s, last access %0d, idle timer held for %0d power-down cycles", scenario, what,
                       access, held));
      end
      expected = earliest_row(command, avail, "PAGE_IDLE after the last access", rule);
      judge(scenario, what, command.cycle, avail, expected, rule);
    endfunction

    // Judge every ACT, PRE and column command issued after first and up to last. A command served by a
    // recorded request is available from that request's handshake, any other one from ready.
    function void audit(input string scenario, input longint first, input longint ready, input longint last);
      foreach (env.monitor.row_log[index]) begin
        lmc_row_record_t record;
        longint          waiting;
        longint          expected;
        longint          avail;
        string           avail_rule;
        string           rule;
        record = env.monitor.row_log[index];
        if (record.cycle <= first || record.cycle > last) continue;
        if (record.op != LMC_ROW_ACT && (record.op != LMC_ROW_PRE || !judge_precharge)) continue;
        waiting = waiting_handshake(record);
        if (record.op == LMC_ROW_PRE && waiting < 0) begin
          judge_idle_close(scenario, record);
          continue;
        end
        avail      = ready;
        avail_rule = "availability";
        if (waiting >= 0 && waiting + ROW_AFTER_HANDSHAKE >= avail) begin
          avail      = waiting + ROW_AFTER_HANDSHAKE;
          avail_rule = "request pipeline after the AXI handshake";
        end

        // Leave the bank to its hits before a precharge, which is policy
        if (record.op == LMC_ROW_PRE) begin
          foreach (env.monitor.col_log[other]) begin
            if (env.monitor.col_log[other].cycle < record.cycle && env.monitor.col_log[other].layer == record.layer &&
                env.monitor.col_log[other].bank == record.bank && env.monitor.col_log[other].cycle >= avail) begin
              avail      = env.monitor.col_log[other].cycle + 1;
              avail_rule = "availability";
            end
          end
        end
        expected = earliest_row(record, avail, avail_rule, rule);
        if (record.op == LMC_ROW_ACT && write_activate_after_read(record, first)) begin
          policy++;
          note($sformatf("timing: %s: ACT layer %0d bank %0d for a write in cycle %0d, earliest %0d, not judged because reads went first",
                         scenario, record.layer, record.bank, record.cycle, expected));
          continue;
        end
        judge(scenario, $sformatf("%s layer %0d bank %0d", record.op == LMC_ROW_ACT ? "ACT" : "PRE", record.layer,
                                  record.bank), record.cycle, avail, expected, rule);
      end
      foreach (env.monitor.col_log[index]) begin
        lmc_col_record_t record;
        longint          expected;
        longint          avail;
        string           avail_rule;
        string           rule;
        string           what;
        int              request;
        record = env.monitor.col_log[index];
        if (record.cycle <= first || record.cycle > last) continue;
        what       = $sformatf("%s layer %0d bank %0d col %0d", record.write ? "WR" : "RD", record.layer, record.bank,
                               record.col);
        avail      = ready;
        avail_rule = "availability";
        request    = served_request(record);
        if (request >= 0) begin
          longint queued;
          longint fast;
          int     path;
          queued = requests[request].handshake + COLUMN_AFTER_HANDSHAKE;
          fast   = requests[request].handshake + FAST_PATH_AFTER_HANDSHAKE;
          path   = fast_path(request, record.cycle);

          // Judge against the fast path at or before its cycle and against the queue at or after its cycle,
          // when the ports do not show which one was open
          if (path < 0) begin
            longint by_queue;
            longint by_fast;
            string  queue_rule;
            string  fast_rule;
            by_queue = earliest_col(record, (queued > ready) ? queued : ready, "request pipeline after the AXI handshake",
                                    queue_rule);
            by_fast  = earliest_col(record, (fast > ready) ? fast : ready, "idle fast path after the AXI handshake",
                                    fast_rule);
            if (record.cycle <= by_fast) begin
              judge(scenario, what, record.cycle, fast, by_fast, fast_rule);
            end else if (record.cycle >= by_queue) begin
              judge(scenario, what, record.cycle, queued, by_queue, queue_rule);
            end else begin
              note($sformatf("timing: %s: %s in cycle %0d, earliest %0d by the idle fast path or %0d through the queue, not judged because the ports do not show which one was open",
                             scenario, what, record.cycle, by_fast, by_queue));
            end
            continue;
          end
          if (path == 1 && fast >= avail) begin
            avail      = fast;
            avail_rule = "idle fast path after the AXI handshake";
          end else if (path != 1 && queued >= avail) begin
            avail      = queued;
            avail_rule = "request pipeline after the AXI handshake";
          end
        end
        expected = earliest_col(record, avail, avail_rule, rule);
        judge(scenario, what, record.cycle, avail, expected, rule);
      end
    endfunction
  endclass

  // Directed pairs of commands released together from self-refresh, each expected at its exact minimum
  class test_timing_exact extends lmc_config_test;
    lmc_timing_audit audit;
    int unsigned     next_row = 200;

    // Enter self-refresh by software and return once SRE is seen
    task enter_self_refresh();
      longint earlier_count;
      int unsigned waited;
      earlier_count = env.monitor.row_ops[LMC_ROW_SRE];
      env.apb.write(REG_CTRL, CTRL_SELF_REFRESH);
      waited = 0;
      while (env.monitor.row_ops[LMC_ROW_SRE] == earlier_count && waited < 3000) begin
        env.board.core_cycles(1);
        waited++;
      end
      if (env.monitor.row_ops[LMC_ROW_SRE] == earlier_count) report_error("no SRE after CTRL.SR_REQ was set");
    endtask

    task leave_self_refresh(output longint srx);
      longint earlier_count;
      int unsigned waited;
      earlier_count = env.monitor.row_ops[LMC_ROW_SRX];
      env.apb.write(REG_CTRL, 32'h0);
      waited = 0;
      while (env.monitor.row_ops[LMC_ROW_SRX] == earlier_count && waited < 3000) begin
        env.board.core_cycles(1);
        waited++;
      end
      srx = audit.last_row(LMC_ROW_SRX, 0, -1, core_cycle + 1);
      if (env.monitor.row_ops[LMC_ROW_SRX] == earlier_count) report_error("no SRX after CTRL.SR_REQ was cleared");
    endtask

    function lmc_axi_txn send_probe(input lmc_probe_t probe, input int unsigned row_base);
      longint line_index;
      line_index = line_at(probe.layer, probe.bank, row_base + probe.row, probe.col);
      if (probe.write) begin
        return env.line_write(line_index, random_line(), '1, 1);
      end
      return env.line_read(line_index, 2);
    endfunction

    // Queue the requests in self-refresh and release them together. Requests in follow are sent once the
    // first column command of the trigger direction is seen.
    task scenario(input string name, input lmc_probe_t probes [$], input lmc_probe_t follow [$] = '{},
                  input bit trigger_write = 1'b1);
      lmc_axi_txn  txns [$];
      lmc_axi_txn  sent [$];
      longint      srx;
      longint      trigger;
      longint      arrival;
      int unsigned row_base;
      int unsigned waited;
      note($sformatf("timing: scenario %s with %0d requests and %0d later", name, probes.size(), follow.size()));
      row_base = next_row;
      next_row += 8;
      enter_self_refresh();
      foreach (probes[index]) txns.push_back(send_probe(probes[index], row_base));
      sent = txns;
      wait_requests_sent();
      foreach (txns[index]) begin
        if (txns[index].write) env.wait_done(txns[index], 2000);
      end
      env.board.core_cycles(16);
      leave_self_refresh(srx);
      arrival = -1;
      if (follow.size() != 0) begin
        trigger = -1;
        waited  = 0;
        while (trigger < 0 && waited < 2000) begin
          foreach (env.monitor.col_log[index]) begin
            if (env.monitor.col_log[index].cycle > srx && env.monitor.col_log[index].write == trigger_write) begin
              trigger = env.monitor.col_log[index].cycle;
            end
          end
          if (trigger < 0) env.board.core_cycles(1);
          waited++;
        end
        if (trigger < 0) report_error($sformatf("timing: %s: no %s after SRX", name, trigger_write ? "WR" : "RD"));
        txns.delete();
        foreach (follow[index]) txns.push_back(send_probe(follow[index], row_base));
        foreach (txns[index]) sent.push_back(txns[index]);
        wait_requests_sent();
        foreach (txns[index]) begin
          if (txns[index].request_cycle > arrival) arrival = txns[index].request_cycle;
        end
        note($sformatf("timing: %s: later requests sent after the command in cycle %0d, accepted by cycle %0d", name,
                       trigger, arrival));
      end
      env.wait_idle();
      env.board.core_cycles(120);
      audit.requests.delete();
      foreach (sent[index]) audit.add_request(sent[index]);
      audit.audit(name, srx, srx, core_cycle);
    endtask

    function lmc_probe_t rd(input int unsigned layer, input int unsigned bank, input int unsigned row,
                            input int unsigned col);
      return '{write: 1'b0, layer: layer, bank: bank, row: row, col: col};
    endfunction

    function lmc_probe_t wr(input int unsigned layer, input int unsigned bank, input int unsigned row,
                            input int unsigned col);
      return '{write: 1'b1, layer: layer, bank: bank, row: row, col: col};
    endfunction

    // Boot with one read waiting at the closed port, so its ACT follows the closing REFAB by exactly tRFCab
    task boot_with_waiting_read();
      lmc_axi_txn txn;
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
      note($sformatf("boot: %s with a read waiting", env.cfg.describe()));
      env.configure_stack();
      env.program_registers();
      env.axi.start();
      env.axi.no_backpressure();
      txn = env.line_read(line_at(2, 3, 77, 5), 4);
      env.boot_start();
      env.wait_done(txn);
      audit.start();
      audit.requests.delete();
      audit.add_request(txn);
      audit.audit("first request after initialization", env.monitor.init_refab_cycle, env.monitor.init_refab_cycle,
                  core_cycle);
    endtask

    // Mode-register writes of initialization go exactly tMRD apart
    function void check_init_mrw();
      longint previous;
      previous = -1;
      foreach (env.monitor.row_log[index]) begin
        lmc_row_record_t record;
        record = env.monitor.row_log[index];
        if (record.op != LMC_ROW_MRW) continue;
        if (previous >= 0) begin
          audit.judge("initialization", "MRW", record.cycle, previous, previous + audit.t.t_mrd, "tMRD after MRW");
        end
        previous = record.cycle;
      end
    endfunction

    // A read that arrives in power-down: PDX within a cycle or at tCKE, then its ACT at the later of tXP and
    // the request pipeline
    task power_down_exit(input bit refresh_on);
      logic [11:0] offsets [$];
      logic [31:0] values [$];
      longint      pde;
      longint      pdx;
      longint      valid_cycle;
      lmc_axi_txn  txn;
      int unsigned waited;
      offsets.push_back(REG_POWER);
      values.push_back({6'd0, 10'd32, 14'd0, 1'b0, 1'b1});
      lmc_maintenance_tests_pkg::commit_registers(env, offsets, values);
      audit.judge_precharge = !refresh_on;
      for (int round = 0; round < 3; round++) begin
        waited = 0;
        while (!env.monitor.in_powerdown && waited < 4000) begin
          env.board.core_cycles(1);
          waited++;
        end
        if (!env.monitor.in_powerdown) begin
          logic [31:0] power;
          logic [31:0] status;
          env.apb.read(REG_POWER, power);
          env.apb.read(REG_STATUS, status);
          report_error($sformatf("no PDE in 4000 idle cycles with POWER 0x%08h committed, STATUS 0x%03h, refresh %s",
                                 power, status, refresh_on ? "enabled" : "disabled"));
          break;
        end
        pde = audit.last_row(LMC_ROW_PDE, 0, -1, core_cycle + 1);
        env.board.core_cycles(round);

        // Note the first cycle with ARVALID high, from which PDX may lag by one cycle
        txn = env.line_read(line_at(round % 4, 9, next_row++, 3), 5);
        do env.board.core_negedge(); while (!env.axi.vif.arvalid);
        valid_cycle = core_cycle;
        env.wait_done(txn);
        pdx = audit.last_row(LMC_ROW_PDX, 0, -1, core_cycle + 1);
        note($sformatf("timing: PDE in cycle %0d, ARVALID from cycle %0d, AR handshake %0d, PDX %0d", pde, valid_cycle,
                       txn.request_cycle, pdx));
        if (pdx < pde) begin
          report_error("no PDX after the read arrived in power-down");
        end else if (pdx < valid_cycle) begin
          note("timing: the channel left power-down before the read arrived, PDX not judged");
        end else if (pdx > valid_cycle + 1 && pdx > pde + audit.t.t_cke) begin
          audit.judge("power-down exit", "PDX", pdx, valid_cycle,
                      (valid_cycle + 1 > pde + audit.t.t_cke) ? valid_cycle + 1 : pde + audit.t.t_cke,
                      (valid_cycle + 1 > pde + audit.t.t_cke) ? "one cycle after ARVALID" : "tCKE after PDE");
        end else begin
          note($sformatf("timing: PDX in cycle %0d, within one cycle of ARVALID or at tCKE after PDE", pdx));
        end
        audit.requests.delete();
        audit.add_request(txn);
        audit.audit($sformatf("power-down exit %0d, refresh %s", round, refresh_on ? "on" : "off"), pdx, pdx,
                    core_cycle);
      end
      audit.judge_precharge = 1'b1;
      offsets.delete();
      values.delete();
      offsets.push_back(REG_POWER);
      values.push_back({6'd0, 10'd32, 14'd0, 1'b0, 1'b0});
      lmc_maintenance_tests_pkg::commit_registers(env, offsets, values);
    endtask

    // A read sent right after a per-bank refresh of its bank waits exactly tRFCpb for its ACT
    task refresh_then_activate();
      logic [11:0] offsets [$];
      logic [31:0] values [$];
      offsets.push_back(REG_REFRESH);
      values.push_back(32'h1);
      env.stack.change_refresh(1'b1, 1'b0);
      lmc_maintenance_tests_pkg::commit_registers(env, offsets, values);

      // Refresh closes rows on its own schedule, so only ACT and column commands are judged here
      audit.judge_precharge = 1'b0;
      for (int round = 0; round < 4; round++) begin
        int unsigned          seen;
        int unsigned          waited;
        lmc_refresh_record_t  refresh;
        lmc_axi_txn           txn;
        seen   = env.monitor.refreshes.size();
        waited = 0;
        while (env.monitor.refreshes.size() == seen && waited < 2000) begin
          env.board.core_cycles(1);
          waited++;
        end
        if (env.monitor.refreshes.size() == seen) begin
          report_error("no REFPB within 2000 cycles with refresh enabled");
          return;
        end
        refresh = env.monitor.refreshes[env.monitor.refreshes.size() - 1];
        txn = env.line_read(line_at(refresh.layer, refresh.bank, next_row++, 7), 6);
        env.wait_done(txn);
        audit.requests.delete();
        audit.add_request(txn);
        audit.audit($sformatf("REFPB to layer %0d bank %0d, then a read", refresh.layer, refresh.bank),
                    txn.request_cycle + 1, txn.request_cycle + 2, core_cycle);
      end
      audit.judge_precharge = 1'b1;
    endtask

    task independent_pairs();
      scenario("tXS and tRCD", '{rd(0, 0, 0, 0)});
      scenario("tRRD_L", '{rd(0, 0, 0, 0), rd(0, 1, 0, 0)});
      scenario("tRRD_S", '{rd(0, 0, 0, 0), rd(0, 4, 0, 0)});
      scenario("tFAW", '{rd(0, 0, 0, 0), rd(0, 4, 0, 0), rd(0, 8, 0, 0), rd(0, 12, 0, 0), rd(0, 1, 0, 0)});
      scenario("tRAS, tRP and tRC", '{rd(0, 0, 0, 0), rd(0, 0, 1, 0)});
      scenario("tRTP", '{rd(0, 0, 0, 0), rd(0, 0, 0, 1), rd(0, 0, 1, 0)});
      scenario("tWR write recovery", '{wr(0, 0, 0, 0)}, '{rd(0, 0, 1, 1)});
      scenario("tWTR_L write to read", '{rd(0, 1, 0, 1), wr(0, 0, 0, 0)}, '{rd(0, 1, 0, 0)});
      scenario("tWTR_S write to read", '{rd(0, 4, 0, 1), wr(0, 0, 0, 0)}, '{rd(0, 4, 0, 0)});
      scenario("read and write on two layers", '{rd(0, 0, 0, 0), wr(1, 0, 0, 0)});
      scenario("read to write on one layer", '{rd(0, 0, 0, 0), wr(0, 4, 0, 0)});
      scenario("read to write in one row", '{rd(0, 0, 0, 0), wr(0, 0, 0, 1)});
      scenario("write then read on two layers", '{rd(1, 0, 0, 1), wr(0, 0, 0, 0)}, '{rd(1, 0, 0, 0)});
    endtask

    task merged_pairs();
      scenario("merged tCCD_L", '{rd(0, 0, 0, 0), rd(0, 0, 0, 1)});
      scenario("merged tCCD_S", '{rd(0, 0, 0, 0), rd(0, 0, 0, 1), rd(0, 4, 0, 0)});
      scenario("merged write to write", '{wr(0, 0, 0, 0), wr(0, 0, 0, 1), wr(0, 4, 0, 0)});
      scenario("merged read to write", '{rd(0, 0, 0, 0), wr(0, 0, 0, 1)});
      scenario("merged tWTR_S write to read", '{rd(0, 4, 0, 1), wr(0, 0, 0, 0)}, '{rd(0, 4, 0, 0)});
      scenario("merged tWTR_L write to read", '{rd(0, 1, 0, 1), wr(0, 0, 0, 0)}, '{rd(0, 1, 0, 0)});
      scenario("merged tWR write recovery", '{wr(0, 0, 0, 0)}, '{rd(0, 0, 1, 1)});
    endtask

    virtual task run();
      audit = new(env);
      for (int merged = 0; merged < 2; merged++) begin
        configure(4, merged);
        env.cfg.refresh   = 1'b0;
        env.cfg.page_idle = 255;
        boot_with_waiting_read();
        check_init_mrw();
        if (merged) begin
          merged_pairs();
        end else begin
          independent_pairs();
        end
        power_down_exit(1'b0);
        refresh_then_activate();
        power_down_exit(1'b1);
        env.finish();
        note($sformatf("timing: up to %s, %0d commands judged, %0d late, %0d early, %0d write activates left to policy",
                       env.cfg.describe(), audit.checked, audit.late, audit.early, audit.policy));
      end
      foreach (audit.failures[index]) begin
        note($sformatf("timing summary: %s", audit.failures[index]));
      end
      measure("timing_exact_late_commands", real'(audit.late), 0.0, 1'b1,
              $sformatf("%0d commands judged against their earliest legal cycle, %0d early", audit.checked,
                        audit.early));
    endtask
  endclass

endpackage
