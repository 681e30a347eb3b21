// Scheduler testbench bank, timing and slot models

package tb_sched_bank_pkg;
  import lmc_pkg::*;

  localparam int BANKS = LMC_BANKS_MAX;
  localparam longint NEVER = -100000;

  // Cycles from the first beat of a burst to one past its last (the span D plus one)
  function automatic int burst_span(bit merged, bit half_rate, int layers_log2);
    int lanes;
    int layers;
    lanes  = half_rate ? 2 : 4;
    layers = 1 << layers_log2;
    if (merged) begin
      return 4 / lanes;
    end
    if (layers <= lanes) begin
      return 4 * layers / lanes;
    end
    return 3 * (layers / lanes) + 1;
  endfunction

  // Bank states and timing rules, stated as "X at least N cycles after Y"
  // Timing set as signed cycle counts
  typedef struct {
    int half_rate;
    int t_rcd;
    int t_rp;
    int t_ras;
    int t_rc;
    int t_rrd_s;
    int t_rrd_l;
    int t_ccd_s;
    int t_ccd_l;
    int t_faw;
    int t_rtp;
    int t_wr;
    int t_wtr_s;
    int t_wtr_l;
    int t_rfcpb;
    int t_rfcab;
    int t_xp;
    int t_cke;
    int t_xs;
    int t_ckesr;
    int t_mrd;
    int rl;
    int wl;
  } tb_timing_t;

  function automatic tb_timing_t to_cycles(lmc_timing_t v);
    tb_timing_t c;
    c.half_rate = v.half_rate;
    c.t_rcd = int'(v.t_rcd);
    c.t_rp = int'(v.t_rp);
    c.t_ras = int'(v.t_ras);
    c.t_rc = int'(v.t_rc);
    c.t_rrd_s = int'(v.t_rrd_s);
    c.t_rrd_l = int'(v.t_rrd_l);
    c.t_ccd_s = int'(v.t_ccd_s);
    c.t_ccd_l = int'(v.t_ccd_l);
    c.t_faw = int'(v.t_faw);
    c.t_rtp = int'(v.t_rtp);
    c.t_wr = int'(v.t_wr);
    c.t_wtr_s = int'(v.t_wtr_s);
    c.t_wtr_l = int'(v.t_wtr_l);
    c.t_rfcpb = int'(v.t_rfcpb);
    c.t_rfcab = int'(v.t_rfcab);
    c.t_xp = int'(v.t_xp);
    c.t_cke = int'(v.t_cke);
    c.t_xs = int'(v.t_xs);
    c.t_ckesr = int'(v.t_ckesr);
    c.t_mrd = int'(v.t_mrd);
    c.rl = int'(v.rl);
    c.wl = int'(v.wl);
    return c;
  endfunction

  class bank_model;
    tb_timing_t  t;
    bit          merged;
    int          layers_log2;
    int          span;

    bit          open        [BANKS];
    int unsigned open_row    [BANKS];
    longint      last_act    [BANKS];
    longint      pre_at      [BANKS];
    longint      ref_until   [BANKS];
    longint      last_rd     [BANKS];
    longint      last_wr     [BANKS];
    longint      act_group   [    8] [4];
    longint      act_window  [    8] [$];
    longint      col_any     [    2];
    longint      col_group   [    2] [4];
    longint      wr_end_group[    8] [4];
    longint      chan_until;
    int          power;
    longint      power_at;

    function new(lmc_timing_t timing, bit merged_org, int log2_layers);
      t           = to_cycles(timing);
      merged      = merged_org;
      layers_log2 = log2_layers;
      span        = burst_span(merged, t.half_rate, layers_log2) - 1;
      for (int b = 0; b < BANKS; b++) begin
        open[b]      = 0;
        open_row[b]  = 0;
        last_act[b]  = NEVER;
        pre_at[b]    = NEVER;
        ref_until[b] = NEVER;
        last_rd[b]   = NEVER;
        last_wr[b]   = NEVER;
      end
      for (int l = 0; l < 8; l++) begin
        for (int g = 0; g < 4; g++) begin
          act_group[l][g]    = NEVER;
          wr_end_group[l][g] = NEVER;
        end
        act_window[l].delete();
      end
      col_any[0] = NEVER;
      col_any[1] = NEVER;
      for (int g = 0; g < 4; g++) begin
        col_group[0][g] = NEVER;
        col_group[1][g] = NEVER;
      end
      chan_until = NEVER;
      power      = 0;
      power_at   = NEVER;
    endfunction

    function int layers();
      return merged ? 1 : (1 << layers_log2);
    endfunction

    function int index(int layer, int bank);
      return (merged ? 0 : layer) * 16 + bank;
    endfunction

    function int scope(int b);
      return merged ? 0 : b / 16;
    endfunction

    function bit bank_exists(int b);
      return merged ? (b < 16) : (b / 16 < layers());
    endfunction

    function longint wr_recovery(int b);
      return last_wr[b] + t.wl + span + t.t_wr;
    endfunction

    function bit act_legal(int b, longint now, output string why);
      int l;
      int g;
      l = scope(b);
      g = (b % 16) / 4;
      if (!bank_exists(b)) begin
        why = "ACT to absent bank";
        return 0;
      end
      if (power != 0) begin
        why = "ACT in a power state";
        return 0;
      end
      if (now < chan_until) begin
        why = "ACT inside a channel command";
        return 0;
      end
      if (open[b]) begin
        why = "ACT to an open bank";
        return 0;
      end
      if (now < last_act[b] + t.t_rc) begin
        why = "ACT within tRC";
        return 0;
      end
      if (now < pre_at[b] + t.t_rp) begin
        why = "ACT within tRP";
        return 0;
      end
      if (now < ref_until[b]) begin
        why = "ACT inside refresh";
        return 0;
      end
      for (int h = 0; h < 4; h++) begin
        if (now < act_group[l][h] + ((h == g) ? t.t_rrd_l : t.t_rrd_s)) begin
          why = "ACT within tRRD";
          return 0;
        end
      end
      if (act_window[l].size() >= 4 && now < act_window[l][act_window[l].size()-4] + t.t_faw) begin
        why = "ACT within tFAW";
        return 0;
      end
      return 1;
    endfunction

    function bit pre_legal(int b, longint now, output string why);
      if (!bank_exists(b)) begin
        why = "PRE to absent bank";
        return 0;
      end
      if (power != 0) begin
        why = "PRE in a power state";
        return 0;
      end
      if (now < chan_until) begin
        why = "PRE inside a channel command";
        return 0;
      end
      if (!open[b]) begin
        why = "PRE to a closed bank";
        return 0;
      end
      if (now < last_act[b] + t.t_ras) begin
        why = "PRE within tRAS";
        return 0;
      end
      if (now < last_rd[b] + t.t_rtp) begin
        why = "PRE within tRTP";
        return 0;
      end
      if (now < wr_recovery(b)) begin
        why = "PRE within write recovery";
        return 0;
      end
      return 1;
    endfunction

    function bit col_legal(int b, bit write, longint now, output string why);
      int l;
      int g;
      l = scope(b);
      g = (b % 16) / 4;
      if (!bank_exists(b)) begin
        why = "column to absent bank";
        return 0;
      end
      if (power != 0) begin
        why = "column in a power state";
        return 0;
      end
      if (now < chan_until) begin
        why = "column inside a channel command";
        return 0;
      end
      if (!open[b]) begin
        why = "column to a closed bank";
        return 0;
      end
      if (now < last_act[b] + t.t_rcd) begin
        why = "column within tRCD";
        return 0;
      end
      if (merged && now < col_any[write] + t.t_ccd_s) begin
        why = "column within tCCD_S";
        return 0;
      end
      if (merged && now < col_group[write][g] + t.t_ccd_l) begin
        why = "column within tCCD_L";
        return 0;
      end
      if (!write) begin
        for (int h = 0; h < 4; h++) begin
          if (now < wr_end_group[l][h] + ((h == g) ? t.t_wtr_l : t.t_wtr_s)) begin
            why = "read within tWTR";
            return 0;
          end
        end
      end
      return 1;
    endfunction

    function bit closed_for_refresh(int b, longint now);
      return !open[b] && now >= pre_at[b] + t.t_rp && now >= last_act[b] + t.t_rc && now >= ref_until[b];
    endfunction

    function bit refpb_legal(int b, longint now, output string why);
      if (!bank_exists(b) || power != 0 || now < chan_until) begin
        why = "REFPB not allowed";
        return 0;
      end
      if (!closed_for_refresh(b, now)) begin
        why = "REFPB to a busy bank";
        return 0;
      end
      return 1;
    endfunction

    function bit refab_legal(int layer, bit all_layers, longint now, output string why);
      if (power != 0 || now < chan_until) begin
        why = "REFAB not allowed";
        return 0;
      end
      for (int b = 0; b < BANKS; b++) begin
        if (bank_exists(
                b
            ) && (all_layers || scope(
                b
            ) == layer) && !closed_for_refresh(
                b, now
            )) begin
          why = "REFAB with a busy bank";
          return 0;
        end
      end
      return 1;
    endfunction

    function bit all_closed(longint now);
      for (int b = 0; b < BANKS; b++) begin
        if (bank_exists(b) && (open[b] || now < pre_at[b] + t.t_rp)) begin
          return 0;
        end
      end
      return 1;
    endfunction

    function bit row_legal(lmc_row_cmd_t c, longint now, output string why);
      int b;
      b   = index(c.layer, c.bank);
      why = "";
      if (merged && !c.all_layers && c.op inside {LMC_ROW_ACT, LMC_ROW_PRE, LMC_ROW_REFPB}) begin
        why = "merged row command without all_layers";
        return 0;
      end
      case (c.op)
        LMC_ROW_ACT:   return act_legal(b, now, why);
        LMC_ROW_PRE:   return pre_legal(b, now, why);
        LMC_ROW_REFPB: return refpb_legal(b, now, why);
        LMC_ROW_REFAB: return refab_legal(c.layer, c.all_layers, now, why);
        LMC_ROW_PREA: begin
          if (power != 0 || now < chan_until) begin
            why = "PREA not allowed";
            return 0;
          end
          for (int x = 0; x < BANKS; x++) begin
            if (bank_exists(x) && open[x] && !pre_legal(x, now, why)) begin
              why = {"PREA: ", why};
              return 0;
            end
          end
          return 1;
        end
        LMC_ROW_MRW: begin
          if (power != 0 || now < chan_until || !all_closed(now)) begin
            why = "MRW not allowed";
            return 0;
          end
          return 1;
        end
        LMC_ROW_PDE: begin
          if (power != 0 || now < chan_until) begin
            why = "PDE not allowed";
            return 0;
          end
          return 1;
        end
        LMC_ROW_PDX: begin
          if (power != 1 || now < power_at + t.t_cke) begin
            why = "PDX not allowed";
            return 0;
          end
          return 1;
        end
        LMC_ROW_SRE: begin
          if (power != 0 || now < chan_until || !all_closed(now)) begin
            why = "SRE not allowed";
            return 0;
          end
          return 1;
        end
        LMC_ROW_SRX: begin
          if (power != 2 || now < power_at + t.t_ckesr) begin
            why = "SRX not allowed";
            return 0;
          end
          return 1;
        end
        default: begin
          why = "unknown row command";
          return 0;
        end
      endcase
    endfunction

    function void apply_row(lmc_row_cmd_t c, longint now);
      int b;
      int l;
      b = index(c.layer, c.bank);
      l = scope(b);
      case (c.op)
        LMC_ROW_ACT: begin
          open[b]                = 1;
          open_row[b]            = c.row;
          last_act[b]            = now;
          act_group[l][(b%16)/4] = now;
          act_window[l].push_back(now);
          if (act_window[l].size() > 4) begin
            void'(act_window[l].pop_front());
          end
        end
        LMC_ROW_PRE: begin
          open[b]   = 0;
          pre_at[b] = now;
        end
        LMC_ROW_PREA: begin
          for (int x = 0; x < BANKS; x++) begin
            if (open[x]) begin
              open[x]   = 0;
              pre_at[x] = now;
            end
          end
        end
        LMC_ROW_REFPB: ref_until[b] = now + t.t_rfcpb;
        LMC_ROW_REFAB: begin
          for (int x = 0; x < BANKS; x++) begin
            if (c.all_layers || scope(x) == c.layer) begin
              ref_until[x] = now + t.t_rfcab;
            end
          end
        end
        LMC_ROW_MRW: chan_until = now + t.t_mrd;
        LMC_ROW_PDE: begin
          power = 1;
          power_at = now;
        end
        LMC_ROW_PDX: begin
          power = 0;
          chan_until = now + t.t_xp;
        end
        LMC_ROW_SRE: begin
          power = 2;
          power_at = now;
        end
        LMC_ROW_SRX: begin
          power = 0;
          chan_until = now + t.t_xs;
        end
        default: ;
      endcase
    endfunction

    function void apply_col(lmc_col_cmd_t c, longint now);
      int     b;
      int     l;
      int     g;
      longint implied;
      b            = index(c.layer, c.bank);
      l            = scope(b);
      g            = (b % 16) / 4;
      col_any[c.write]      = now;
      col_group[c.write][g] = now;
      if (c.write) begin
        last_wr[b]         = now;
        wr_end_group[l][g] = now + t.wl + span;
        implied            = wr_recovery(b);
      end else begin
        last_rd[b] = now;
        implied    = now + t.t_rtp;
      end
      if (c.auto_pre) begin
        if (last_act[b] + t.t_ras > implied) begin
          implied = last_act[b] + t.t_ras;
        end
        open[b]   = 0;
        pre_at[b] = implied;
      end
    endfunction
  endclass

  // Data slots of the TSV bus, numbered from reset
  class slot_model;
    int layers;
    int lanes;
    bit merged;
    int rl;
    int wl;
    int gap_rw;
    int gap_wr;
    int owner[longint];

    function new(lmc_timing_t t, bit merged_org, int log2_layers);
      layers = 1 << log2_layers;
      lanes  = t.half_rate ? 2 : 4;
      merged = merged_org;
      rl     = t.rl;
      wl     = t.wl;
      gap_rw = t.gap_rw;
      gap_wr = t.gap_wr;
    endfunction

    // Slots of a burst issued at cycle now, or an empty list if it has no start slot
    function void burst_slots(int target, bit write, longint now, ref longint slots[$]);
      longint cycle;
      slots.delete();
      cycle = now + (write ? wl : rl);
      for (int lane = 0; lane < lanes; lane++) begin
        longint s;
        s = cycle * lanes + lane;
        if (merged) begin
          if ((s % layers) == ((layers == 8) ? 4 * target : 0) && (layers == 2 || (s % 4) == 0)) begin
            for (int i = 0; i < 4; i++) begin
              slots.push_back(s + i);
            end
            return;
          end
        end else if ((s % layers) == target) begin
          for (int i = 0; i < 4; i++) begin
            slots.push_back(s + i * layers);
          end
          return;
        end
      end
    endfunction

    function bit legal(int target, bit write, longint now, output string why);
      longint slots[$];
      burst_slots(target, write, now, slots);
      if (slots.size() == 0) begin
        why = "column with no slot of its layer";
        return 0;
      end
      foreach (slots[i]) begin
        if (owner.exists(slots[i])) begin
          why = "column on a taken slot";
          return 0;
        end
        for (int d = 1; d <= 15; d++) begin
          // Another direction before this beat
          if (owner.exists(slots[i] - d)) begin
            if (write && owner[slots[i]-d] == 0 && d <= gap_rw) begin
              why = "write inside read gap";
              return 0;
            end
            if (!write && owner[slots[i]-d] == 1 && d <= gap_wr) begin
              why = "read inside write gap";
              return 0;
            end
          end
          // Another direction after this beat
          if (owner.exists(slots[i] + d)) begin
            if (!write && owner[slots[i]+d] == 1 && d <= gap_rw) begin
              why = "read gap before write";
              return 0;
            end
            if (write && owner[slots[i]+d] == 0 && d <= gap_wr) begin
              why = "write gap before read";
              return 0;
            end
          end
        end
      end
      return 1;
    endfunction

    function void apply(int target, bit write, longint now);
      longint slots[$];
      burst_slots(target, write, now, slots);
      foreach (slots[i]) begin
        owner[slots[i]] = write ? 1 : 0;
      end
    endfunction

    // Forget slots far in the past
    function void prune(longint now);
      longint limit;
      longint keys  [$];
      limit = (now - 40) * lanes;
      foreach (owner[s]) begin
        if (s < limit) begin
          keys.push_back(s);
        end
      end
      foreach (keys[i]) begin
        owner.delete(keys[i]);
      end
    endfunction
  endclass

endpackage
