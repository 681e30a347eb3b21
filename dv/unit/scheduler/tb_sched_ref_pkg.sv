// Scheduler testbench reference model

package tb_sched_ref_pkg;
  import lmc_pkg::*;
  import tb_sched_bank_pkg::*;

  localparam int ROW_NONE = 0;
  localparam int ROW_MAINT = 1;
  localparam int ROW_PREA = 2;
  localparam int ROW_REFRESH = 3;
  localparam int ROW_ENTRY = 4;
  localparam int ROW_IDLE = 5;

  // Per-entry state is held in plain arrays indexed by key(), read entries first
  localparam int KEY_WQ = 256;
  localparam int KEYS = 2 * KEY_WQ;

  // Cycles that the requests owed at an age switch hold the direction while the other direction is capped
  localparam int OWED_HOLD = 96;

  // What the scheduler sees of one entry in one cycle
  typedef struct {
    bit             valid;
    bit             wq;
    int             index;
    bit             fill;
    int             bank;
    int unsigned    row;
    int unsigned    col;
    lmc_row_state_e state;
    bit             qos;
    bit             past_cap;
    bit             due;
    longint         seq;
  } ref_entry_t;

  // Inputs of one cycle
  typedef struct {
    lmc_cfg_t                          cfg;
    lmc_cmd_issue_t                    cmd;
    bit [BANKS-1:0]                    act_ok;
    bit [BANKS-1:0]                    pre_ok;
    bit [BANKS-1:0]                    rd_ok;
    bit [BANKS-1:0]                    wr_ok;
    bit [BANKS-1:0]                    refpb_ok;
    bit [7:0]                          refab_ok;
    bit [15:0]                         chan_ok;
    bit [BANKS-1:0]                    open;
    bit                                all_closed;
    bit [7:0]                          slot_rd_ok;
    bit [7:0]                          slot_wr_ok;
    lmc_ref_req_t [LMC_LAYERS_MAX-1:0] ref_req;
    lmc_row_cmd_t                      init_cmd;
    lmc_row_cmd_t                      seq_cmd;
    lmc_row_cmd_t                      pwr_cmd;
    bit                                powerdown;
    bit                                wake;
    bit                                quiesce;
    int                                wr_count;
    int                                wr_entries;
    // Look-ahead readiness for stage 1; the fields above are its registered copy
    bit [BANKS-1:0]                    la_act_ok;
    bit [BANKS-1:0]                    la_pre_ok;
    bit [BANKS-1:0]                    la_rd_ok;
    bit [BANKS-1:0]                    la_wr_ok;
    bit [7:0]                          la_slot_rd_ok;
    bit [7:0]                          la_slot_wr_ok;
    // Address-map register and the read queue's free entry
    bit                                map_valid;
    bit                                map_rd_ready;
    bit                                map_read;
    int                                map_bank;
    int unsigned                       map_row;
    int unsigned                       map_col;
    int                                rd_count;
    int                                rd_free;
    int unsigned                       open_row       [BANKS];
  } ref_in_t;

  // Stage-1 register of one entry
  typedef struct {
    bit          row;
    bit          col;
    bit          head;
    bit          act;
    bit          auto_pre;
    int          rank;
    int          bank;
    int unsigned erow;
    int unsigned ecol;
    bit          fill;
  } ref_stage_t;

  // Fast-path retry register
  typedef struct {
    bit          valid;
    int          bank;
    int unsigned col;
    int          entry;
  } ref_fast_t;

  class ref_sched;
    ref_entry_t     ent            [    $];
    ref_in_t        in;

    // State kept across cycles
    bit             mode_write;
    int             count;
    bit             owed           [    $];
    int             hold_left;
    bit             jump_now       [KEYS];
    bit             jump_prev      [KEYS];
    int             served         [BANKS];
    bit             row_used       [BANKS];
    bit             hit_any_q      [BANKS];
    bit             hit_any_next   [BANKS];
    bit             close_q        [    8];
    lmc_ref_req_t   ref_req_q      [    8];
    int             busy_bank      [    8];
    longint         r19_drops;
    longint         limit_blocks;
    longint         limit_holds;
    longint         fresh_keeps;
    longint         hold_releases;
    longint         full_turns;
    int             idle_count     [BANKS];
    bit             idle_seen      [BANKS];
    int             serve_count    [    8];
    int             inflight;
    bit             pwr_idle;

    // Entries valid in the previous cycle, by queue and entry
    bit             was_valid      [KEYS];
    bit             next_valid     [KEYS];
    bit             cand_row       [    $];
    bit             cand_col       [    $];
    longint         fast_picks;
    ref_stage_t     stage          [KEYS];
    ref_stage_t     stage_next     [KEYS];
    bit             stage_mode;
    bit             stage_mode_next;
    bit             stage_in_order;
    bit             stage_any;
    bit             stage_any_next;
    ref_fast_t      fast_q;
    ref_fast_t      fast_next;
    bit             open_seen      [BANKS];
    int unsigned    open_row_seen  [BANKS];
    bit             snap_q         [KEYS];
    bit             snap_next      [KEYS];
    bit             forced_q       [    8];
    bit             join_q         [    8];
    bit             join_next      [    8];
    longint         last_refresh   [    8];
    longint         cycle;
    bit             rise           [    8];
    bit             map_hit        [    8];
    bit             fast_issue;
    ref_fast_t      fast_f;

    // Results of one cycle
    lmc_pick_t      exp_pick;
    lmc_cmd_issue_t exp_cmd;
    bit             exp_init_ready;
    bit             exp_seq_ready;
    bit             exp_pwr_ready;
    bit             exp_quiesced;
    int             row_kind       [    2];
    bit             mode_change;
    bit             next_pwr_idle;
    bit             pdx_take;

    // Derived per cycle
    lmc_timing_t    t;
    bit             merged;
    bit             eight;
    int             layers;
    bit             in_order;
    bit             pick_in_order;
    bit             entry_hold;
    bit             cmd_empty;
    bit             live           [    8];
    bit             forced         [    8];
    bit             serve          [    8];
    bit             close_phase    [    8];
    bit             close_now      [    8];
    bit             polite         [    8];

    // Bank policy of this cycle's view
    bit             pol_col_hold   [BANKS];
    bit             pol_pre_veto   [BANKS];
    bit             pol_auto_pre   [BANKS];
    bit             pol_hit_any    [BANKS];
    bit             pol_full       [BANKS];
    bit             col_none;
    bit             limit_closed   [BANKS];
    int             served_next    [BANKS];
    bit             row_used_next  [BANKS];

    function new();
      reset();
    endfunction

    function void reset();
      mode_write = 0;
      count      = 0;
      owed.delete();
      hold_left = 0;
      foreach (jump_now[k]) begin
        jump_now[k]   = 0;
        jump_prev[k]  = 0;
      end
      foreach (served[b]) begin
        limit_closed[b]  = 0;
        served[b]        = 0;
        row_used[b]      = 0;
        hit_any_q[b]     = 0;
        idle_count[b]    = 0;
        idle_seen[b]     = 0;
        open_seen[b]     = 0;
        open_row_seen[b] = 0;
      end
      r19_drops    = 0;
      limit_blocks = 0;
      limit_holds   = 0;
      fresh_keeps   = 0;
      hold_releases = 0;
      full_turns    = 0;
      foreach (serve_count[l]) begin
        serve_count[l] = 0;
      end
      inflight = 0;
      pwr_idle = 0;
      fast_picks   = 0;
      foreach (stage[k]) begin
        was_valid[k] = 0;
        stage[k]     = '{default: 0};
        snap_q[k]    = 0;
        snap_next[k] = 0;
      end
      stage_mode = 0;
      stage_in_order = 0;
      stage_any  = 0;
      fast_q     = '{default: 0};
      foreach (forced_q[l]) begin
        close_q[l]      = 0;
        ref_req_q[l]    = '0;
        busy_bank[l]    = 0;
        forced_q[l]     = 0;
        join_q[l]       = 0;
        last_refresh[l] = -1000;
      end
      cycle = 0;
    endfunction

    function int key(ref_entry_t e);
      if (e.index >= KEY_WQ) $fatal(1, "queue entry %0d beyond the reference model's key range", e.index);
      return (e.wq ? KEY_WQ : 0) + e.index;
    endfunction

    function int layer_of(int b);
      return b / 16;
    endfunction

    function int rank(ref_entry_t e);
      // Past the cap is one class, served oldest first whatever the QoS
      return urgent(e) ? 2 : (e.qos ? 1 : 0);
    endfunction

    // An entry belongs to the current direction
    function bit in_dir(ref_entry_t e);
      if (!e.valid) begin
        return 0;
      end
      if (mode_write) begin
        return e.wq && !e.fill;
      end
      return !e.wq || e.fill;
    endfunction

    function bit targeted(ref_entry_t e);
      int l;
      l = layer_of(e.bank);
      return live[l] && (in.cfg.power.all_bank || in.ref_req[l].bank == (e.bank % 16));
    endfunction

    // Snapshot of a forced refresh: entries present when it became forced
    function bit in_snap(ref_entry_t e);
      int l;
      l = layer_of(e.bank);
      if (!(targeted(e) && forced[l])) return 0;
      return rise[l] || snap_q[key(e)];
    endfunction

    function bit urgent(ref_entry_t e);
      return e.past_cap || (e.due && in_snap(e));
    endfunction

    function int stage_rank(ref_entry_t e);
      return stage[key(e)].rank;
    endfunction

    // Scopes in which the command in the issue register starts a rule, as {row, column} blocks
    // Whether the command in the issue register opens, closes or refreshes bank b; power and mode commands do not
    function bit open_changed(int b);
      for (int p = 0; p < 2; p++) begin
        lmc_row_cmd_t r;
        r = in.cmd.row[p];
        if (!r.valid) continue;
        if (r.op == LMC_ROW_PREA) return 1;
        if (!(r.op inside {LMC_ROW_ACT, LMC_ROW_PRE, LMC_ROW_REFPB, LMC_ROW_REFAB})) continue;
        if (r.all_layers || merged || r.layer == layer_of(b)) begin
          if (r.op == LMC_ROW_REFAB || r.bank == b % 16) return 1;
        end
      end
      return in.cmd.col.valid && in.cmd.col.auto_pre && col_bank() == b;
    endfunction

    function bit [1:0] issue_mask(int b, bit act);
      bit row_block;
      bit col_block;
      row_block = 0;
      col_block = 0;
      for (int p = 0; p < 2; p++) begin
        lmc_row_cmd_t r;
        int           rb;
        bit           same_layer;
        r          = in.cmd.row[p];
        rb         = (merged ? 0 : r.layer) * 16 + r.bank;
        same_layer = (merged ? 0 : r.layer) == layer_of(b);
        if (!r.valid) continue;
        if (chan_cmd(r) || (r.op == LMC_ROW_REFAB && r.all_layers)) begin
          row_block = 1;
          col_block = 1;
        end else if (r.op == LMC_ROW_REFAB) begin
          if (same_layer) begin
            row_block = 1;
            col_block = 1;
          end
        end else begin
          if (rb == b) begin
            row_block = 1;
            col_block = 1;
          end
          if (r.op inside {LMC_ROW_ACT, LMC_ROW_REFPB} && act && same_layer) row_block = 1;
        end
      end
      if (in.cmd.col.valid) begin
        if (col_bank() == b) begin
          row_block = 1;
          if (in.cmd.col.auto_pre) col_block = 1;
        end
        if (in.cmd.col.write != stage_mode) col_block = 1;
        if (merged && (t.half_rate || t.t_ccd_s > 1)) col_block = 1;
        if (merged && t.t_ccd_l > 1 && (b % 16) / 4 == in.cmd.col.bank / 4) col_block = 1;
        if (!merged && layer_of(b) == in.cmd.col.layer) col_block = 1;
      end
      return {row_block, col_block};
    endfunction

    // Commands in the issue register that rule out a command next cycle
    function bit row_touches(lmc_row_cmd_t r, int b, bit whole_layer);
      bit layer_match;
      if (!r.valid) begin
        return 0;
      end
      layer_match = r.all_layers || (r.layer == layer_of(b));
      return whole_layer ? layer_match : (layer_match && r.bank == (b % 16));
    endfunction

    function bit chan_cmd(lmc_row_cmd_t r);
      return r.valid && !(r.op inside {LMC_ROW_ACT, LMC_ROW_PRE, LMC_ROW_REFPB, LMC_ROW_REFAB});
    endfunction

    function int col_bank();
      return (merged ? 0 : in.cmd.col.layer) * 16 + in.cmd.col.bank;
    endfunction

    function bit act_blocked(int b);
      for (int p = 0; p < 2; p++) begin
        lmc_row_cmd_t r;
        r = in.cmd.row[p];
        if (chan_cmd(r)) return 1;
        if (r.valid && r.op inside {LMC_ROW_ACT, LMC_ROW_REFPB, LMC_ROW_REFAB} && row_touches(
                r, b, 1
            ))
          return 1;
        if (r.valid && r.op == LMC_ROW_PRE && row_touches(r, b, 0)) return 1;
      end
      return in.cmd.col.valid && col_bank() == b;
    endfunction

    function bit pre_blocked(int b);
      for (int p = 0; p < 2; p++) begin
        lmc_row_cmd_t r;
        r = in.cmd.row[p];
        if (chan_cmd(r)) return 1;
        if (r.valid && r.op == LMC_ROW_REFAB && row_touches(r, b, 1)) return 1;
        if (r.valid && r.op inside {LMC_ROW_ACT, LMC_ROW_PRE, LMC_ROW_REFPB} && row_touches(
                r, b, 0
            ))
          return 1;
      end
      return in.cmd.col.valid && col_bank() == b;
    endfunction

    function bit col_blocked(int b);
      if (pre_blocked(b) && !(in.cmd.col.valid && col_bank() == b)) return 1;
      if (!in.cmd.col.valid) return 0;
      if (col_bank() == b && in.cmd.col.auto_pre) return 1;
      if (in.cmd.col.write != mode_write) return 1;
      if (merged) begin
        if (t.half_rate || t.t_ccd_s > 1) return 1;
        if (t.t_ccd_l > 1 && (b % 16) / 4 == in.cmd.col.bank / 4) return 1;
        return 0;
      end
      return layer_of(b) == in.cmd.col.layer;
    endfunction

    // The bank after the refresh pointer, which a forced refresh at a high debt holds as well
    function bit held_bank(int l, int b);
      return !in.cfg.power.all_bank && in.ref_req[l].hold_next && ((in.ref_req[l].bank + 1) % 16 == (b % 16));
    endfunction

    // Closing phase registered with its request, as stage 2 sees it
    function bit closing_now(int b);
      int l;
      l = layer_of(b);
      return close_now[l] && (in.cfg.power.all_bank || in.ref_req[l].bank == (b % 16) || held_bank(l, b));
    endfunction

    // Closing phase decided now, as stage 1 sees it for the next pick
    function bit closing_next(int b);
      int l;
      l = layer_of(b);
      return close_phase[l] && (in.cfg.power.all_bank || in.ref_req[l].bank == (b % 16) || held_bank(l, b));
    endfunction

    // The entry waits for a refresh: its bank is being closed for one or is being refreshed
    function bit ref_blocked(ref_entry_t e);
      int l;
      l = layer_of(e.bank);
      if (closing_next(e.bank)) return 1;
      if (cycle + 1 - last_refresh[l] < longint'(in.cfg.power.all_bank ? t.t_rfcab : t.t_rfcpb) &&
          (in.cfg.power.all_bank || busy_bank[l] == e.bank % 16)) begin
        return 1;
      end
      return 0;
    endfunction

    function bit slot_ok(ref_entry_t e);
      bit [7:0] v;
      v = mode_write ? in.la_slot_wr_ok : in.la_slot_rd_ok;
      if (merged) begin
        return v[eight?e.col[0] : 0];
      end
      return v[layer_of(e.bank)];
    endfunction

    // Bank policy from the current view: the best class of in-direction hits against that of conflicts,
    // and the hit-streak count
    function void compute_policy();
      bit hit_ge [BANKS][4];
      bit conf_ge[BANKS][4];
      int hits   [BANKS];
      bit conf   [BANKS];
      bit hit_free [BANKS];
      foreach (hits[b]) begin
        hits[b] = 0;
        conf[b] = 0;
        for (int r = 0; r < 4; r++) begin
          hit_ge[b][r]  = 0;
          conf_ge[b][r] = 0;
        end
      end
      foreach (ent[i]) begin
        if (!ent[i].valid) continue;
        if (ent[i].state == LMC_ROWST_HIT) hits[ent[i].bank]++;
        if (ent[i].state == LMC_ROWST_CONFLICT) conf[ent[i].bank] = 1;
        if (in_dir(ent[i])) begin
          for (int r = 0; r <= rank(ent[i]); r++) begin
            if (ent[i].state == LMC_ROWST_HIT) hit_ge[ent[i].bank][r] = 1;
            if (ent[i].state == LMC_ROWST_CONFLICT) conf_ge[ent[i].bank][r] = 1;
          end
        end
      end
      // Hits that would pass an older request of their queue waiting for another row of their bank
      foreach (jump_now[k]) jump_now[k] = 0;
      foreach (ent[i]) begin
        if (!(ent[i].valid && ent[i].state == LMC_ROWST_HIT && in_dir(ent[i]))) continue;
        foreach (ent[j]) begin
          if (ent[j].valid && ent[j].wq == ent[i].wq && ent[j].bank == ent[i].bank &&
              ent[j].state == LMC_ROWST_CONFLICT && in_dir(ent[j]) && ent[j].seq < ent[i].seq) begin
            jump_now[key(ent[i])] = 1;
          end
        end
      end

      foreach (hit_free[b]) hit_free[b] = 0;
      foreach (ent[i]) begin
        if (ent[i].valid && ent[i].state == LMC_ROWST_HIT && in_dir(ent[i]) && !jump_now[key(ent[i])]) begin
          hit_free[ent[i].bank] = 1;
        end
      end

      for (int b = 0; b < BANKS; b++) begin
        bit conflict_wins;
        bit outranked;
        bit full;
        bit col_here;
        col_here = in.cmd.col.valid && col_bank() == b &&
                   jump_prev[(in.cmd.col_src != LMC_SRC_READ ? KEY_WQ : 0) + in.cmd.col_entry];
        if (!in.open[b] || !conf_ge[b][0]) served_next[b] = 0;
        else if (col_here && served[b] < 63) served_next[b] = served[b] + 1;
        else served_next[b] = served[b];
        full = !in_order && in.cfg.sched.hit_limit != 0 && served_next[b] >= in.cfg.sched.hit_limit;
        // A row that has served no column command since its activate yields only to a conflict past the cap
        row_used_next[b] = in.open[b] && (row_used[b] || (in.cmd.col.valid && col_bank() == b));
        outranked = 0;
        for (int r = 0; r < 4; r++) outranked |= conf_ge[b][r] && !hit_ge[b][r];
        conflict_wins = (conf_ge[b][2] && !hit_ge[b][2]) || (row_used_next[b] && outranked);
        if (outranked && !conflict_wins && hit_ge[b][0]) fresh_keeps++;
        pol_col_hold[b] = !in_order && conflict_wins;
        pol_pre_veto[b] = !in_order && !conflict_wins && (full ? hit_free[b] : hit_ge[b][0]);
        pol_auto_pre[b] = conf[b] && hits[b] < 2;
        pol_hit_any[b]  = hits[b] > 0;
        pol_full[b]     = full;
      end
    endfunction


    // Stage 1, for the pick of the next cycle
    function bit row_ready(ref_entry_t e);
      int b;
      b = e.bank;
      if (!in_dir(e) || e.state == LMC_ROWST_HIT) return 0;
      if (e.state == LMC_ROWST_CLOSED) begin
        if (targeted(e) && forced[layer_of(b)] && serve[layer_of(b)] && !urgent(e)) return 0;
        return in.la_act_ok[b] && !closing_next(b);
      end
      return in.la_pre_ok[b] && !pol_pre_veto[b];
    endfunction

    function bit col_ready(ref_entry_t e);
      int b;
      b = e.bank;
      if (!in_dir(e) || e.state != LMC_ROWST_HIT) return 0;
      if (!(mode_write ? in.la_wr_ok[b] : in.la_rd_ok[b])) return 0;
      if (jump_now[key(e)] && pol_full[b]) begin
        limit_holds++;
        return 0;
      end
      return !pol_col_hold[b] && !closing_next(b) && slot_ok(e);
    endfunction

    // Stage 2: the stage-1 register masked against the issue register and the current view
    bit cand_head[$];

    function void candidates();
      cand_row.delete();
      cand_col.delete();
      cand_head.delete();
      foreach (stage_next[k]) begin
        next_valid[k] = 0;
        stage_next[k] = '{default: 0};
      end
      stage_any_next = 0;
      col_none       = 1;
      foreach (ent[i]) begin
        ref_stage_t st;
        ref_stage_t nx;
        bit         entry_live;
        bit [1:0]   block;
        st = stage[key(ent[i])];
        entry_live = ent[i].valid &&
               !(in.cmd.col.valid && (in.cmd.col_src != LMC_SRC_READ) == ent[i].wq && in.cmd.col_entry == ent[i].index);
        block = issue_mask(st.bank, st.act);
        cand_row.push_back(st.row && entry_live && !block[1]);
        cand_col.push_back(st.col && entry_live && !block[0] && stage_mode == mode_write);
        cand_head.push_back(st.head && entry_live && stage_mode == mode_write);
        next_valid[key(ent[i])] = ent[i].valid;
        nx.row      = ent[i].valid && row_ready(ent[i]);
        nx.col      = ent[i].valid && col_ready(ent[i]);
        nx.head     = in_dir(ent[i]);
        nx.act      = ent[i].state == LMC_ROWST_CLOSED;
        nx.auto_pre = in.cfg.sched.page_idle == 0 || pol_auto_pre[ent[i].bank];
        // A bank that reached its limit ranks its requests without QoS until its next ACT
        nx.rank     = (limit_closed[ent[i].bank] || pol_full[ent[i].bank]) && !urgent(ent[i]) ? 0 : rank(ent[i]);
        nx.bank     = ent[i].bank;
        nx.erow     = ent[i].row;
        nx.ecol     = ent[i].col;
        nx.fill     = ent[i].fill;
        stage_next[key(ent[i])] = nx;
        if (nx.col) col_none = 0;
        stage_any_next |= ent[i].valid;
      end
      stage_mode_next = mode_write;
    endfunction


    function int port_of(int b);
      return merged ? 0 : layer_of(b) % 2;
    endfunction

    // Better entry under rank, then age, then the read queue
    function bit better(int a, int b, bit use_rank);
      if (b < 0) return 1;
      if (use_rank && stage_rank(ent[a]) != stage_rank(ent[b])) return stage_rank(ent[a]) > stage_rank(ent[b]);
      if (ent[a].wq != ent[b].wq) begin
        if (!use_rank && stage_rank(ent[a]) != stage_rank(ent[b])) return stage_rank(ent[a]) > stage_rank(ent[b]);
        return !ent[a].wq;
      end
      return ent[a].seq < ent[b].seq;
    endfunction

    function lmc_row_cmd_t row_from_entry(int i);
      lmc_row_cmd_t r;
      r            = '0;
      r.valid      = 1;
      r.op         = stage[key(ent[i])].act ? LMC_ROW_ACT : LMC_ROW_PRE;
      r.all_layers = merged;
      r.layer      = layer_of(stage[key(ent[i])].bank);
      r.bank       = stage[key(ent[i])].bank % 16;
      r.row        = (r.op == LMC_ROW_ACT) ? stage[key(ent[i])].erow : 0;
      return r;
    endfunction

    // Next refresh step of one layer
    function bit refresh_step(int l, output lmc_row_cmd_t r, output bit chan);
      bit any_open;
      r            = '0;
      chan         = 0;
      r.all_layers = merged;
      r.layer      = merged ? 0 : l;
      any_open     = 0;
      for (int x = 0; x < 16; x++) begin
        int b;
        b = l * 16 + x;
        if ((in.cfg.power.all_bank || x == in.ref_req[l].bank) && in.open[b]) begin
          any_open = 1;
        end
      end
      if (any_open) begin
        for (int x = 0; x < 16; x++) begin
          int b;
          b = l * 16 + x;
          if ((in.cfg.power.all_bank || x == in.ref_req[l].bank) && in.open[b] && in.pre_ok[b] &&
              !pre_blocked(
                  b
              )) begin
            r.valid = 1;
            r.op    = LMC_ROW_PRE;
            r.bank  = x;
            return 1;
          end
        end
        return 0;
      end
      if (!in.cfg.power.all_bank) begin
        int b;
        b       = l * 16 + in.ref_req[l].bank;
        r.bank  = in.ref_req[l].bank;
        r.op    = LMC_ROW_REFPB;
        r.valid = in.refpb_ok[b] && !act_blocked(b) && !pre_blocked(b);
      end else if (merged) begin
        r.op    = LMC_ROW_REFAB;
        chan    = 1;
        r.valid = in.chan_ok[LMC_ROW_REFAB] && cmd_empty;
      end else begin
        bit busy;
        busy = 0;
        for (int x = 0; x < 16; x++) begin
          if (act_blocked(l * 16 + x) || pre_blocked(l * 16 + x)) begin
            busy = 1;
          end
        end
        r.op    = LMC_ROW_REFAB;
        r.valid = in.refab_ok[l] && !busy;
      end
      return r.valid;
    endfunction

    function void compute();
      lmc_row_cmd_t maint;
      bit           maint_pending;
      bit           maint_accept;
      bit           prea_go;
      int           col_pick;
      bit           col_issue;
      lmc_row_cmd_t row_cmd       [2];
      bit           row_chan      [2];
      int           row_rank      [2];
      int           n;

      t = in.cfg.timing[in.cfg.timing_sel];
      merged = in.cfg.boot.merged;
      eight = in.cfg.boot.layers_log2 == 3;
      layers = merged ? 1 : (1 << in.cfg.boot.layers_log2);
      in_order = in.cfg.sched.in_order;
      pick_in_order = stage_in_order;
      n = ent.size();
      cmd_empty = !in.cmd.row[0].valid && !in.cmd.row[1].valid && !in.cmd.col.valid;

      // Power-down exit on host wake, then maintenance and quiesce
      pdx_take = in.powerdown && in.wake && in.chan_ok[LMC_ROW_PDX] &&
                 !(in.cmd.row[0].valid && in.cmd.row[0].op == LMC_ROW_PDX);
      maint = in.init_cmd.valid ? in.init_cmd : (in.seq_cmd.valid ? in.seq_cmd : in.pwr_cmd);
      maint_pending = in.init_cmd.valid || in.seq_cmd.valid || in.pwr_cmd.valid;
      maint_accept = !pdx_take && maint_pending && cmd_empty && in.chan_ok[maint.op];
      exp_init_ready = maint_accept && in.init_cmd.valid;
      exp_seq_ready = maint_accept && !in.init_cmd.valid && in.seq_cmd.valid;
      exp_pwr_ready = !in.init_cmd.valid && !in.seq_cmd.valid &&
                      (maint_accept || (pdx_take && in.pwr_cmd.valid && in.pwr_cmd.op == LMC_ROW_PDX));
      entry_hold = in.quiesce || maint_pending;
      prea_go = in.quiesce && cmd_empty && (|in.open) && in.chan_ok[LMC_ROW_PREA];
      exp_quiesced = in.quiesce && in.all_closed && cmd_empty && inflight == 0;

      // Refresh phases. The request in the address-map register counts as queued, and only the snapshot
      // taken when a refresh becomes forced is served first.
      for (int l = 0; l < 8; l++) begin
        live[l]    = in.ref_req[l].valid && (l < layers);
        forced[l]  = live[l] && in.ref_req[l].forced;
        rise[l]    = forced[l] && !forced_q[l];
        map_hit[l] = in.map_valid && live[l] && layer_of(in.map_bank) == l &&
                     (in.cfg.power.all_bank || (in.map_bank % 16) == in.ref_req[l].bank);
      end
      for (int l = 0; l < 8; l++) begin
        bit queued;
        bit due_here;
        bit joined;
        queued    = map_hit[l];
        due_here  = 0;
        joined    = 0;
        for (int i = 0; i < n; i++) begin
          if (ent[i].valid && layer_of(ent[i].bank) == l && targeted(ent[i])) begin
            queued = 1;
            if (in_snap(ent[i]) && (ent[i].due || ent[i].past_cap)) begin
              due_here = 1;
            end
          end
        end
        foreach (ent[i]) begin
          bit was;
          bit join_here;
          was = was_valid[key(ent[i])];
          join_here = targeted(ent[i]) && forced[layer_of(ent[i].bank)] && ent[i].valid && !was &&
                      join_q[layer_of(ent[i].bank)];
          if (layer_of(ent[i].bank) == l) begin
            joined |= join_here;
            snap_next[key(ent[i])] = ent[i].valid && (in_snap(ent[i]) || join_here);
          end
        end
        join_next[l] = forced[l] && ((rise[l] && map_hit[l]) || (join_q[l] && !joined));
        // The quiesce holds the requests, so a forced refresh serves none of them first. Nor does a
        // refresh that the refresh unit does not let serve.
        serve[l]       = forced[l] && in.ref_req[l].serve && due_here && !in.quiesce &&
                         (serve_count[l] < (in.cfg.power.all_bank ? t.t_rfcab : t.t_rfcpb));
        close_phase[l] = forced[l] && !serve[l];
        // A polite refresh issues no earlier than one refresh time after the layer's previous refresh
        polite[l] = live[l] && !in.ref_req[l].forced && !queued && !in.quiesce &&
                    (cycle + 1 - last_refresh[l] >= longint'(in.cfg.power.all_bank ? t.t_rfcab : t.t_rfcpb));
      end

      for (int l = 0; l < 8; l++) begin
        close_now[l] = close_q[l] && ref_req_q[l].valid == live[l] && ref_req_q[l].forced == in.ref_req[l].forced &&
                       ref_req_q[l].bank == in.ref_req[l].bank;
      end

      compute_policy();
      candidates();

      // Column pick: class, then the read queue, then age; in order, the oldest of each queue and the queue
      // with the higher class among its heads
      col_pick = -1;
      if (pick_in_order) begin
        int head_rd;
        int head_wr;
        int top_rd;
        int top_wr;
        head_rd = -1;
        head_wr = -1;
        top_rd  = 0;
        top_wr  = 0;
        for (int i = 0; i < n; i++) begin
          if (cand_head[i]) begin
            if (!ent[i].wq && (head_rd < 0 || ent[i].seq < ent[head_rd].seq)) head_rd = i;
            if (ent[i].wq && (head_wr < 0 || ent[i].seq < ent[head_wr].seq)) head_wr = i;
            if (!ent[i].wq && stage_rank(ent[i]) > top_rd) top_rd = stage_rank(ent[i]);
            if (ent[i].wq && stage_rank(ent[i]) > top_wr) top_wr = stage_rank(ent[i]);
          end
        end
        col_pick = head_rd;
        if (head_wr >= 0 && (head_rd < 0 || top_wr > top_rd)) begin
          col_pick = head_wr;
        end
        col_issue = col_pick >= 0 && cand_col[col_pick] && !entry_hold;
      end else begin
        for (int i = 0; i < n; i++) begin
          if (cand_col[i] && better(i, col_pick, 1)) begin
            col_pick = i;
          end
        end
        col_issue = col_pick >= 0 && !entry_hold;
      end

      // Row commands
      for (int p = 0; p < 2; p++) begin
        int best;
        best = -1;
        if (pick_in_order) begin
          if (col_pick >= 0 && cand_row[col_pick] && port_of(ent[col_pick].bank) == p) begin
            best = col_pick;
          end
        end else begin
          for (int i = 0; i < n; i++) begin
            if (cand_row[i] && port_of(stage[key(ent[i])].bank) == p && better(i, best, 1)) begin
              best = i;
            end
          end
        end
        if (entry_hold) best = -1;
        row_cmd[p]  = '0;
        row_chan[p] = 0;
        row_kind[p] = ROW_NONE;
        row_rank[p] = (best >= 0) ? stage_rank(ent[best]) : 0;

        // Sources in priority order
        if (p == 0 && pdx_take) begin
          row_cmd[p].valid      = 1;
          row_cmd[p].op         = LMC_ROW_PDX;
          row_cmd[p].all_layers = 1;
          row_chan[p]           = 1;
          row_kind[p]           = ROW_MAINT;
        end else if (p == 0 && maint_accept) begin
          row_cmd[p]       = maint;
          row_cmd[p].valid = 1;
          row_chan[p]      = 1;
          row_kind[p]      = ROW_MAINT;
        end else if (p == 0 && prea_go) begin
          row_cmd[p].valid      = 1;
          row_cmd[p].op         = LMC_ROW_PREA;
          row_cmd[p].all_layers = 1;
          row_chan[p]           = 1;
          row_kind[p]           = ROW_PREA;
        end else begin
          bit found;
          found = 0;
          for (int l = 0; l < layers && !found; l++) begin
            lmc_row_cmd_t r;
            bit           chan;
            if ((merged ? 0 : l % 2) == p && close_now[l] && !maint_pending && refresh_step(
                    l, r, chan
                )) begin
              row_cmd[p]  = r;
              row_chan[p] = chan;
              row_kind[p] = ROW_REFRESH;
              found       = 1;
            end
          end
          if (!found && best >= 0) begin
            row_cmd[p]  = row_from_entry(best);
            row_kind[p] = ROW_ENTRY;
            found       = 1;
          end
          for (int l = 0; l < layers && !found; l++) begin
            lmc_row_cmd_t r;
            bit           chan;
            if ((merged ? 0 : l % 2) == p && polite[l] && !maint_pending && refresh_step(
                    l, r, chan
                )) begin
              row_cmd[p]  = r;
              row_chan[p] = chan;
              row_kind[p] = ROW_REFRESH;
              found       = 1;
            end
          end
          for (int b = 0; b < BANKS && !found; b++) begin
            if (port_of(
                    b
                ) == p && layer_of(
                    b
                ) < layers && !entry_hold && in.open[b] && in.cfg.sched.page_idle != 0 &&
                    (!idle_seen[b] || idle_count[b] >= in.cfg.sched.page_idle) && in.pre_ok[b] &&
                    !pre_blocked(
                    b
                ) && !hit_any_q[b]) begin
              row_cmd[p].valid      = 1;
              row_cmd[p].op         = LMC_ROW_PRE;
              row_cmd[p].all_layers = merged;
              row_cmd[p].layer      = layer_of(b);
              row_cmd[p].bank       = b % 16;
              row_kind[p]           = ROW_IDLE;
              found                 = 1;
            end
          end
        end
      end

      // Idle fast path, offered only when stage 1 found nothing
      fast_issue = 0;
      fast_next  = '{default: 0};
      fast_f     = '{default: 0};
      begin
        ref_fast_t f;
        bit        found;
        int        slot;
        bit [1:0]  block;
        fast_next.bank  = in.map_bank;
        fast_next.col   = in.map_col;
        fast_next.entry = in.rd_free;
        fast_next.valid = in.map_valid && in.map_rd_ready && in.map_read && open_seen[in.map_bank] &&
                          open_row_seen[in.map_bank] == in.map_row && in.rd_count == 0 && in.wr_count == 0 &&
                          !stage_any && !fast_q.valid;
        f = fast_q.valid ? fast_q : fast_next;
        if (fast_q.valid) begin
          f.valid = 0;
          foreach (ent[i]) begin
            if (!ent[i].wq && ent[i].index == fast_q.entry) f.valid = ent[i].valid;
          end
        end
        fast_f = f;
        slot  = merged ? (eight ? f.col % 2 : 0) : layer_of(f.bank);
        block = issue_mask(f.bank, 0);
        found = 0;
        for (int i = 0; i < n; i++) begin
          if (pick_in_order ? cand_head[i] : cand_col[i]) found = 1;
        end
        if (f.valid && !found && !entry_hold && in.rd_ok[f.bank] && in.slot_rd_ok[slot] &&
            !closing_now(f.bank) && !block[0] && !(in.cmd.col.valid && in.cmd.col.write)) begin
          fast_issue = 1;
        end
      end

      // Power-down stops the column slot; a channel refresh on port 0 waits for a column command
      if (in.powerdown) begin
        col_issue  = 0;
        fast_issue = 0;
      end
      if (row_chan[0] && (col_issue || fast_issue)) begin
        if (row_kind[0] != ROW_REFRESH) begin
          col_issue  = 0;
          fast_issue = 0;
        end
      end
      if (fast_issue) begin
        fast_picks++;
      end
      fast_next.valid = fast_next.valid && !fast_issue;

      // Column command, with the auto-precharge choice that stage 1 registered
      exp_pick = '0;
      exp_cmd  = '0;
      if (col_issue || fast_issue) begin
        ref_stage_t st;
        int         b;
        if (!fast_issue) st = stage[key(ent[col_pick])];
        b = fast_issue ? fast_f.bank : st.bank;
        exp_pick.valid = 1;
        if (fast_issue) begin
          exp_pick.fast  = !fast_q.valid;
          exp_pick.src   = LMC_SRC_READ;
          exp_pick.entry = fast_f.entry;
        end else begin
          exp_pick.src   = !ent[col_pick].wq ? LMC_SRC_READ : (st.fill ? LMC_SRC_FILL : LMC_SRC_WRITE);
          exp_pick.entry = ent[col_pick].index;
        end
        exp_cmd.col.valid       = 1;
        exp_cmd.col.write       = !fast_issue && ent[col_pick].wq && !st.fill;
        exp_cmd.col.auto_pre    = fast_issue ? (in.cfg.sched.page_idle == 0) : st.auto_pre;
        exp_cmd.col.layer       = merged ? 0 : layer_of(b);
        exp_cmd.col.layer_group = merged && eight && ((fast_issue ? fast_f.col : st.ecol) % 2 == 1);
        exp_cmd.col.bank        = b % 16;
        exp_cmd.col.col         = fast_issue ? fast_f.col : st.ecol;
        exp_cmd.col_src         = exp_pick.src;
        exp_cmd.col_entry       = exp_pick.entry;
      end

      // Refresh and idle precharges stay off the bank of a fast-path read; port 1 yields to a channel command
      for (int p = 0; p < 2; p++) begin
        int b;
        bit drop;
        b    = (merged ? 0 : row_cmd[p].layer) * 16 + row_cmd[p].bank;
        drop = 0;
        if (fast_f.valid && row_cmd[p].valid && row_cmd[p].op == LMC_ROW_PRE &&
            (row_kind[p] == ROW_IDLE || row_kind[p] == ROW_REFRESH) && b == fast_f.bank) begin
          drop = 1;
          r19_drops++;
        end
        if (p == 1 && row_chan[0]) drop = 1;
        if (p == 0 && row_chan[0] && row_kind[0] == ROW_REFRESH && exp_pick.valid) drop = 1;
        exp_cmd.row[p] = row_cmd[p];
        if (drop) begin
          exp_cmd.row[p].valid = 0;
        end
      end
    endfunction

    // Update the kept state after the cycle
    function void commit();
      bit read_pending;
      bit write_pending;
      bit read_capped;
      bit write_capped;
      bit hold;
      bit owed_left;
      bit other_capped;
      bit age_switch;
      bit mark_switch;
      bit any_valid;
      int excess;
      int high_mark;
      int low_mark;
      int load;

      read_pending  = 0;
      write_pending = 0;
      read_capped   = 0;
      write_capped  = 0;
      any_valid     = 0;
      // Requests that wait for a refresh neither turn nor hold the direction
      foreach (ent[i]) begin
        if (ent[i].valid) begin
          any_valid = 1;
          if (ref_blocked(ent[i])) continue;
          if (!ent[i].wq || ent[i].fill) begin
            read_pending = 1;
            read_capped |= urgent(ent[i]);
          end else begin
            write_pending = 1;
            write_capped |= urgent(ent[i]);
          end
        end
      end

      // Direction
      hold = 0;
      foreach (owed[i]) begin
        if (i < ent.size() && !ref_blocked(ent[i])) hold |= owed[i];
      end
      other_capped = mode_write ? read_capped : write_capped;
      // The owed requests hold the direction for a bounded time once the other direction is capped
      owed_left = hold;
      hold = hold && (hold_left != 0 || !other_capped);
      age_switch   = other_capped && count >= in.cfg.sched.switch_after;
      // A high mark above the queue depth lowers both marks by its excess
      high_mark = in.cfg.sched.wr_high_mark;
      low_mark  = in.cfg.sched.wr_low_mark;
      excess    = (high_mark > in.wr_entries) ? high_mark - in.wr_entries : 0;
      high_mark = high_mark - excess;
      low_mark  = (low_mark > excess) ? low_mark - excess : 0;
      if (mode_write) begin
        // Leave at the low mark only below the high mark, and stay while a write is past the cap and no read is
        mark_switch = !write_pending ||
                      (in.wr_count <= low_mark && in.wr_count < high_mark && read_pending &&
                       (read_capped || !write_capped));
      end else begin
        mark_switch = write_pending && (in.wr_count >= high_mark || !read_pending);
      end
      mode_change = !hold && (age_switch || mark_switch);
      if (mode_change && owed_left) hold_releases++;
      if (mode_change && !mode_write && !age_switch && read_pending && in.wr_count >= in.wr_entries) full_turns++;

      // Urgent entries at an age switch are owed a column before the direction may change again
      if (owed.size() != ent.size()) begin
        owed.delete();
        foreach (ent[i]) owed.push_back(0);
      end
      foreach (ent[i]) begin
        bit new_dir;
        new_dir = !mode_write ? (ent[i].wq && !ent[i].fill) : (!ent[i].wq || ent[i].fill);
        if (mode_change && age_switch) begin
          owed[i] = ent[i].valid && urgent(ent[i]) && new_dir && !ref_blocked(ent[i]);
        end else if (mode_change) begin
          owed[i] = 0;
        end else begin
          owed[i] = owed[i] && in_dir(ent[i]) &&
              !(exp_pick.valid && exp_pick.entry == ent[i].index &&
                ((exp_pick.src != LMC_SRC_READ) == ent[i].wq));
        end
      end
      if (mode_change || !other_capped) begin
        count = 0;
      end else if ((exp_cmd.col.valid || col_none) && count < 15) begin
        // A cycle with no column candidate in the current direction counts like a column command
        count++;
      end

      // Hit-streak counts and the idle-close view
      for (int b = 0; b < BANKS; b++) begin
        bit act_here;
        act_here = 0;
        for (int p = 0; p < 2; p++) begin
          if (in.cmd.row[p].valid && in.cmd.row[p].op == LMC_ROW_ACT &&
              (merged ? 0 : in.cmd.row[p].layer) * 16 + in.cmd.row[p].bank == b)
            act_here = 1;
        end
        limit_closed[b] = (limit_closed[b] || pol_full[b]) && !act_here;
        served[b]    = served_next[b];
        row_used[b]  = row_used_next[b];
        hit_any_q[b] = pol_hit_any[b];
      end
      if (mode_change) begin
        mode_write = !mode_write;
      end
      if (mode_change && age_switch) begin
        hold_left = OWED_HOLD;
      end else if (hold_left > 0) begin
        hold_left--;
      end
      jump_prev = jump_now;

      // Idle timers count from the last access and stop from the cycle after PDE to the PDX cycle
      for (int b = 0; b < BANKS; b++) begin
        bit access;
        access = 0;
        for (int p = 0; p < 2; p++) begin
          if (in.cmd.row[p].valid && in.cmd.row[p].op == LMC_ROW_ACT &&
              (merged ? 0 : in.cmd.row[p].layer) * 16 + in.cmd.row[p].bank == b)
            access = 1;
        end
        if (in.cmd.col.valid && (merged ? 0 : in.cmd.col.layer) * 16 + in.cmd.col.bank == b)
          access = 1;
        if (access) begin
          idle_count[b] = 1;
        end else if (!in.powerdown && idle_count[b] < 255) begin
          idle_count[b]++;
        end
        idle_seen[b] |= access;
      end

      for (int l = 0; l < 8; l++) begin
        if (!forced[l]) begin
          serve_count[l] = 0;
        end else if (serve_count[l] < 1023) begin
          serve_count[l]++;
        end
      end

      // Bursts in flight
      inflight = (inflight > 0) ? inflight - 1 : 0;
      if (in.cmd.col.valid) begin
        load = (in.cmd.col.write ? t.wl : t.rl) +
            burst_span(merged, t.half_rate, in.cfg.boot.layers_log2) + 2;
        if (load > inflight) begin
          inflight = load;
        end
      end
      pwr_idle = !any_valid && !exp_cmd.col.valid && inflight == 0;
      was_valid = next_valid;

      // Open rows for the fast path of the next cycle
      foreach (open_seen[b]) begin
        open_seen[b]     = in.open[b] && !open_changed(b);
        open_row_seen[b] = in.open_row[b];
      end

      // Stage-1 register, fast-path retry and refresh snapshot
      stage      = stage_next;
      stage_mode = stage_mode_next;
      stage_in_order = in_order;
      stage_any  = stage_any_next;
      fast_q     = fast_next;
      snap_q     = snap_next;
      foreach (snap_next[k]) snap_next[k] = 0;
      for (int l = 0; l < 8; l++) begin
        forced_q[l]        = forced[l];
        join_q[l]          = join_next[l];
        close_q[l]         = close_phase[l];
        ref_req_q[l]       = in.ref_req[l];
        ref_req_q[l].valid = live[l];
        for (int p = 0; p < 2; p++) begin
          if (in.cmd.row[p].valid && in.cmd.row[p].op inside {LMC_ROW_REFPB, LMC_ROW_REFAB} &&
              (in.cmd.row[p].all_layers || merged || in.cmd.row[p].layer == l)) begin
            last_refresh[l] = cycle;
            busy_bank[l]    = in.ref_req[l].bank;
          end
        end
      end
      cycle++;
    endfunction
  endclass

endpackage
