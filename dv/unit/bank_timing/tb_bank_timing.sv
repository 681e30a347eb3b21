// Bank and timing engine unit testbench

module tb_bank_timing;

  import lmc_pkg::*;

  parameter int unsigned LAYERS_MAX      = LMC_LAYERS_MAX;
  parameter int unsigned BANKS_PER_LAYER = LMC_BANKS_PER_LAYER;
  parameter int unsigned SEED            = 1;
  parameter int unsigned PHASE_CYCLES    = 12000;

  localparam int unsigned GROUPS       = (BANKS_PER_LAYER + 3) / 4;
  localparam int unsigned GOAL_TIMEOUT = 400;
  localparam int unsigned REPORT_LIMIT = 20;

  // Command kinds of the model, IDLE stands for bank_all_closed
  typedef enum int {
    K_ACT,
    K_PRE,
    K_RD,
    K_WR,
    K_REFPB,
    K_REFAB,
    K_PREA,
    K_PDE,
    K_PDX,
    K_SRE,
    K_SRX,
    K_MRW,
    K_IDLE,
    K_COUNT
  } kind_e;

  typedef enum int {
    S_BANK,
    S_GROUP,
    S_LAYER,
    S_CHAN
  } scope_e;

  typedef enum int {
    N_RCD,
    N_RP,
    N_RAS,
    N_RC,
    N_RRD_S,
    N_RRD_L,
    N_CCD_S,
    N_CCD_L,
    N_RTP,
    N_WRITE_PRE,
    N_WTR_S,
    N_WTR_L,
    N_RFCPB,
    N_RFCAB,
    N_XP,
    N_CKE,
    N_XS,
    N_CKESR,
    N_MRD,
    N_READ_END,
    N_WRITE_END
  } limit_e;

  // One rule: command x at least N cycles after command y in scope
  typedef struct {
    kind_e  x;
    kind_e  y;
    scope_e scope;
    limit_e limit;
    bit     merged_only;
  } rule_t;

  typedef struct {
    int     layer;
    int     bank;
    longint at;
  } pending_t;

  // Clock, reset and DUT
  logic                                    clk;
  logic                                    rst_n;
  lmc_cfg_t                                cfg;
  lmc_cmd_issue_t                          sched_all_cmd;
  logic [LMC_BANKS_MAX-1:0]                bank_sched_act_ok;
  logic [LMC_BANKS_MAX-1:0]                bank_sched_pre_ok;
  logic [LMC_BANKS_MAX-1:0]                bank_sched_rd_ok;
  logic [LMC_BANKS_MAX-1:0]                bank_sched_wr_ok;
  logic [LMC_BANKS_MAX-1:0]                bank_sched_refpb_ok;
  logic [LMC_LAYERS_MAX-1:0]               bank_sched_refab_ok;
  logic [15:0]                             bank_sched_chan_ok;
  logic [LMC_BANKS_MAX-1:0]                bank_all_open;
  logic [LMC_BANKS_MAX-1:0][LMC_ROW_W-1:0] bank_all_open_row;
  logic                                    bank_all_closed;
  logic                                    bank_pwr_powerdown;
  logic                                    bank_pwr_selfrefresh;

  lmc_bank_timing #(
    .LAYERS_MAX      (LAYERS_MAX),
    .BANKS_PER_LAYER (BANKS_PER_LAYER)
  ) u_dut (
    .clk                  (clk),
    .rst_n                (rst_n),
    .cfg                  (cfg),
    .sched_all_cmd        (sched_all_cmd),
    .bank_sched_act_ok    (bank_sched_act_ok),
    .bank_sched_pre_ok    (bank_sched_pre_ok),
    .bank_sched_rd_ok     (bank_sched_rd_ok),
    .bank_sched_wr_ok     (bank_sched_wr_ok),
    .bank_sched_refpb_ok  (bank_sched_refpb_ok),
    .bank_sched_refab_ok  (bank_sched_refab_ok),
    .bank_sched_chan_ok   (bank_sched_chan_ok),
    .bank_all_open        (bank_all_open),
    .bank_all_open_row    (bank_all_open_row),
    .bank_all_closed      (bank_all_closed),
    .bank_pwr_powerdown   (bank_pwr_powerdown),
    .bank_pwr_selfrefresh (bank_pwr_selfrefresh)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Model state
  rule_t    rules[$];
  longint   now;
  longint   dl_bank[K_COUNT][LAYERS_MAX][BANKS_PER_LAYER];
  longint   dl_group[K_COUNT][LAYERS_MAX][GROUPS];
  longint   dl_layer[K_COUNT][LAYERS_MAX];
  longint   dl_chan[K_COUNT];
  longint   faw_window[LAYERS_MAX][$];
  bit       model_open[LAYERS_MAX][BANKS_PER_LAYER];
  int       model_row[LAYERS_MAX][BANKS_PER_LAYER];
  pending_t pending[$];
  bit       model_pd;
  bit       model_sr;
  bit       running;

  // Results
  int unsigned checks;
  int unsigned early_errors;
  int unsigned refusals;
  int unsigned state_errors;
  int unsigned issued[K_COUNT];
  int unsigned boundary_issues;
  int unsigned set_switches;
  int unsigned phase_commands;

  // Build the rule table
  function automatic void add_rule(kind_e x, kind_e y, scope_e scope, limit_e limit,
                                   bit merged_only = 1'b0);
    rule_t rule;
    rule.x           = x;
    rule.y           = y;
    rule.scope       = scope;
    rule.limit       = limit;
    rule.merged_only = merged_only;
    rules.push_back(rule);
  endfunction

  function automatic void build_rules();
    rules.delete();

    // Same bank
    add_rule(K_ACT, K_ACT, S_BANK, N_RC);
    add_rule(K_ACT, K_PRE, S_BANK, N_RP);
    add_rule(K_ACT, K_REFPB, S_BANK, N_RFCPB);
    add_rule(K_PRE, K_ACT, S_BANK, N_RAS);
    add_rule(K_PRE, K_RD, S_BANK, N_RTP);
    add_rule(K_PRE, K_WR, S_BANK, N_WRITE_PRE);
    add_rule(K_RD, K_ACT, S_BANK, N_RCD);
    add_rule(K_WR, K_ACT, S_BANK, N_RCD);
    add_rule(K_REFPB, K_ACT, S_BANK, N_RC);
    add_rule(K_REFPB, K_PRE, S_BANK, N_RP);
    add_rule(K_REFPB, K_REFPB, S_BANK, N_RFCPB);

    // Same layer and bank group, REFPB spacing like ACT
    add_rule(K_ACT, K_ACT, S_LAYER, N_RRD_S);
    add_rule(K_ACT, K_ACT, S_GROUP, N_RRD_L);
    add_rule(K_ACT, K_REFPB, S_LAYER, N_RRD_S);
    add_rule(K_ACT, K_REFPB, S_GROUP, N_RRD_L);
    add_rule(K_REFPB, K_ACT, S_LAYER, N_RRD_S);
    add_rule(K_REFPB, K_ACT, S_GROUP, N_RRD_L);
    add_rule(K_REFPB, K_REFPB, S_LAYER, N_RRD_S);
    add_rule(K_REFPB, K_REFPB, S_GROUP, N_RRD_L);
    add_rule(K_ACT, K_REFAB, S_LAYER, N_RFCAB);
    add_rule(K_REFPB, K_REFAB, S_LAYER, N_RFCAB);
    add_rule(K_REFAB, K_REFAB, S_LAYER, N_RFCAB);
    add_rule(K_REFAB, K_ACT, S_LAYER, N_RC);
    add_rule(K_REFAB, K_PRE, S_LAYER, N_RP);
    add_rule(K_REFAB, K_REFPB, S_LAYER, N_RFCPB);
    add_rule(K_RD, K_WR, S_LAYER, N_WTR_S);
    add_rule(K_RD, K_WR, S_GROUP, N_WTR_L);

    // Column spacing of the merged rank
    add_rule(K_RD, K_RD, S_LAYER, N_CCD_S, 1'b1);
    add_rule(K_WR, K_WR, S_LAYER, N_CCD_S, 1'b1);
    add_rule(K_RD, K_RD, S_GROUP, N_CCD_L, 1'b1);
    add_rule(K_WR, K_WR, S_GROUP, N_CCD_L, 1'b1);

    // Channel-wide commands
    add_rule(K_SRE, K_ACT, S_CHAN, N_RC);
    add_rule(K_SRE, K_PRE, S_CHAN, N_RP);
    add_rule(K_SRE, K_REFPB, S_CHAN, N_RFCPB);
    add_rule(K_SRE, K_REFAB, S_CHAN, N_RFCAB);
    add_rule(K_MRW, K_ACT, S_CHAN, N_RC);
    add_rule(K_MRW, K_PRE, S_CHAN, N_RP);
    add_rule(K_MRW, K_REFPB, S_CHAN, N_RFCPB);
    add_rule(K_MRW, K_REFAB, S_CHAN, N_RFCAB);
    add_rule(K_PDE, K_RD, S_CHAN, N_READ_END);
    add_rule(K_PDE, K_WR, S_CHAN, N_WRITE_END);
    add_rule(K_SRE, K_RD, S_CHAN, N_READ_END);
    add_rule(K_SRE, K_WR, S_CHAN, N_WRITE_END);
    add_rule(K_MRW, K_RD, S_CHAN, N_READ_END);
    add_rule(K_MRW, K_WR, S_CHAN, N_WRITE_END);
    add_rule(K_PDE, K_REFPB, S_CHAN, N_RFCPB);
    add_rule(K_PDE, K_REFAB, S_CHAN, N_RFCAB);
    add_rule(K_PREA, K_REFAB, S_CHAN, N_RFCAB);
    add_rule(K_PDX, K_PDE, S_CHAN, N_CKE);
    add_rule(K_SRX, K_SRE, S_CHAN, N_CKESR);

    // All banks closed and settled
    add_rule(K_IDLE, K_ACT, S_CHAN, N_RC);
    add_rule(K_IDLE, K_PRE, S_CHAN, N_RP);
    add_rule(K_IDLE, K_REFPB, S_CHAN, N_RFCPB);

    // Every command after an exit or a mode-register write
    for (int k = 0; k < K_IDLE; k++) begin
      add_rule(kind_e'(k), K_PDX, S_CHAN, N_XP);
      add_rule(kind_e'(k), K_SRX, S_CHAN, N_XS);
      add_rule(kind_e'(k), K_MRW, S_CHAN, N_MRD);
    end
  endfunction

  // Number of layers in use
  function automatic int layer_count();
    return 1 << cfg.boot.layers_log2;
  endfunction

  function automatic int model_layers();
    return cfg.boot.merged ? 1 : layer_count();
  endfunction

  // Burst span D of the specification
  function automatic int burst_span(int set);
    int beats_per_cycle;
    beats_per_cycle = cfg.timing[set].half_rate ? 2 : 4;
    if (cfg.boot.merged) begin
      return 4 / beats_per_cycle - 1;
    end
    return 3 * layer_count() / beats_per_cycle;
  endfunction

  // Value of a rule under one timing set
  function automatic int limit_value(limit_e limit, int set);
    lmc_timing_t timing;
    timing = cfg.timing[set];
    unique case (limit)
      N_RCD:       return int'(timing.t_rcd);
      N_RP:        return int'(timing.t_rp);
      N_RAS:       return int'(timing.t_ras);
      N_RC:        return int'(timing.t_rc);
      N_RRD_S:     return int'(timing.t_rrd_s);
      N_RRD_L:     return int'(timing.t_rrd_l);
      N_CCD_S:     return int'(timing.t_ccd_s);
      N_CCD_L:     return int'(timing.t_ccd_l);
      N_RTP:       return int'(timing.t_rtp);
      N_WRITE_PRE: return int'(timing.wl) + burst_span(set) + int'(timing.t_wr);
      N_WTR_S:     return int'(timing.wl) + burst_span(set) + int'(timing.t_wtr_s);
      N_WTR_L:     return int'(timing.wl) + burst_span(set) + int'(timing.t_wtr_l);
      N_RFCPB:     return int'(timing.t_rfcpb);
      N_RFCAB:     return int'(timing.t_rfcab);
      N_XP:        return int'(timing.t_xp);
      N_CKE:       return int'(timing.t_cke);
      N_XS:        return int'(timing.t_xs);
      N_CKESR:     return int'((cfg.timing[0].t_ckesr > cfg.timing[1].t_ckesr) ? cfg.timing[0].t_ckesr
                                                                              : cfg.timing[1].t_ckesr);
      N_MRD:       return int'(timing.t_mrd);
      N_READ_END:  return int'(timing.rl) + burst_span(set) + 1;
      N_WRITE_END: return int'(timing.wl) + burst_span(set) + 1;
      default:     return 0;
    endcase
  endfunction

  function automatic void raise(ref longint deadline, input longint value);
    if (value > deadline) begin
      deadline = value;
    end
  endfunction

  // Record command y at time t for every rule that follows it
  function automatic void apply_rules(kind_e y, int layer, int bank, longint t, int set);
    foreach (rules[i]) begin
      longint value;
      if (rules[i].y != y) continue;
      if (rules[i].merged_only && !cfg.boot.merged) continue;
      value = t + longint'(limit_value(rules[i].limit, set));
      unique case (rules[i].scope)
        S_BANK:  raise(dl_bank[rules[i].x][layer][bank], value);
        S_GROUP: raise(dl_group[rules[i].x][layer][bank / 4], value);
        S_LAYER: raise(dl_layer[rules[i].x][layer], value);
        default: raise(dl_chan[rules[i].x], value);
      endcase
    end
    if ((y == K_ACT) || (y == K_REFPB)) begin
      faw_window[layer].push_back(t + longint'(cfg.timing[set].t_faw));
      if (faw_window[layer].size() > 4) begin
        void'(faw_window[layer].pop_front());
      end
    end
  endfunction

  function automatic longint bank_deadline(kind_e x, int layer, int bank);
    longint deadline;
    deadline = dl_chan[x];
    raise(deadline, dl_layer[x][layer]);
    raise(deadline, dl_group[x][layer][bank / 4]);
    raise(deadline, dl_bank[x][layer][bank]);
    return deadline;
  endfunction

  function automatic bit bank_pending(int layer, int bank, longint t);
    foreach (pending[i]) begin
      if ((pending[i].layer == layer) && (pending[i].bank == bank) && (pending[i].at >= t)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit layer_settled(int layer, longint t);
    for (int b = 0; b < BANKS_PER_LAYER; b++) begin
      if (model_open[layer][b] || bank_pending(layer, b, t)) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic bit all_settled(longint t);
    for (int l = 0; l < model_layers(); l++) begin
      if (!layer_settled(l, t)) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Legality of a bank command at time t
  function automatic bit bank_legal(kind_e x, int layer, int bank, longint t);
    if (model_pd || model_sr) begin
      return 1'b0;
    end
    if (t < bank_deadline(x, layer, bank)) begin
      return 1'b0;
    end
    unique case (x)
      K_ACT: begin
        if (model_open[layer][bank] || bank_pending(layer, bank, t)) return 1'b0;
        if ((faw_window[layer].size() >= 4) && (t < faw_window[layer][0])) return 1'b0;
        return 1'b1;
      end
      K_REFPB: begin
        if (model_open[layer][bank] || bank_pending(layer, bank, t)) return 1'b0;
        if ((faw_window[layer].size() >= 4) && (t < faw_window[layer][0])) return 1'b0;
        return 1'b1;
      end
      default: return model_open[layer][bank];
    endcase
  endfunction

  function automatic bit refab_legal(int layer, longint t);
    if (model_pd || model_sr) return 1'b0;
    if (t < dl_chan[K_REFAB] || t < dl_layer[K_REFAB][layer]) return 1'b0;
    return layer_settled(layer, t);
  endfunction

  // Legality of a channel-wide command at time t
  function automatic bit chan_legal(kind_e x, longint t);
    if (t < dl_chan[x]) return 1'b0;
    unique case (x)
      K_PDX: return model_pd;
      K_SRX: return model_sr;
      default: ;
    endcase
    if (model_pd || model_sr) return 1'b0;
    unique case (x)
      K_PREA: begin
        for (int l = 0; l < model_layers(); l++) begin
          for (int b = 0; b < BANKS_PER_LAYER; b++) begin
            if (model_open[l][b] && (t < bank_deadline(K_PRE, l, b))) return 1'b0;
          end
        end
        // A bank closed by auto-precharge counts as open until its precharge
        foreach (pending[i]) begin
          if ((pending[i].layer < model_layers()) && (t < pending[i].at)) return 1'b0;
        end
        return 1'b1;
      end
      K_REFAB: begin
        for (int l = 0; l < model_layers(); l++) begin
          if (!refab_legal(l, t)) return 1'b0;
        end
        return 1'b1;
      end
      K_SRE, K_MRW: return all_settled(t);
      default: return 1'b1;
    endcase
  endfunction

  function automatic bit idle_expected(longint t);
    return all_settled(t) && (t >= dl_chan[K_IDLE]);
  endfunction

  // Reset the model
  function automatic void model_reset();
    for (int k = 0; k < K_COUNT; k++) begin
      dl_chan[k] = 0;
      for (int l = 0; l < LAYERS_MAX; l++) begin
        dl_layer[k][l] = 0;
        for (int g = 0; g < GROUPS; g++) dl_group[k][l][g] = 0;
        for (int b = 0; b < BANKS_PER_LAYER; b++) dl_bank[k][l][b] = 0;
      end
    end
    for (int l = 0; l < LAYERS_MAX; l++) begin
      faw_window[l].delete();
      for (int b = 0; b < BANKS_PER_LAYER; b++) begin
        model_open[l][b] = 1'b0;
        model_row[l][b]  = 0;
      end
    end
    pending.delete();
    model_pd = 1'b0;
    model_sr = 1'b0;
  endfunction

  // Compare every readiness output with the model
  function automatic void report(string what, int index, bit dut, bit expected);
    if (dut && !expected) begin
      early_errors++;
      if (early_errors <= REPORT_LIMIT) begin
        $display("ERROR cycle %0d: %s[%0d] says legal too early", now, what, index);
      end
    end else if (!dut && expected) begin
      refusals++;
      if (refusals <= REPORT_LIMIT) begin
        $display("ERROR cycle %0d: %s[%0d] refuses a legal command", now, what, index);
      end
    end
  endfunction

  // Check the state flags, which describe the commands before this cycle
  function automatic void check_state();
    for (int l = 0; l < LAYERS_MAX; l++) begin
      bit used;
      used = (l < model_layers());
      for (int b = 0; b < BANKS_PER_LAYER; b++) begin
        int index;
        index = l * LMC_BANKS_PER_LAYER + b;
        if (bank_all_open[index] !== (used && model_open[l][b])) begin
          state_errors++;
          $display("ERROR cycle %0d: open flag of bank %0d is %0b", now, index, bank_all_open[index]);
        end else if (bank_all_open[index] && (int'(bank_all_open_row[index]) != model_row[l][b])) begin
          state_errors++;
          $display("ERROR cycle %0d: open row of bank %0d is %0h, expected %0h", now, index,
                   bank_all_open_row[index], model_row[l][b]);
        end
      end
    end
    report("bank_all_closed", 0, bank_all_closed, idle_expected(now + 1));
    checks += 1;
    if ((bank_pwr_powerdown !== model_pd) || (bank_pwr_selfrefresh !== model_sr)) begin
      state_errors++;
      $display("ERROR cycle %0d: power flags %0b %0b, expected %0b %0b", now,
               bank_pwr_powerdown, bank_pwr_selfrefresh, model_pd, model_sr);
    end
  endfunction

  // Check readiness for a command two cycles ahead, once this cycle's command is in the model
  function automatic void check_outputs();
    longint t;
    t = now + 2;
    for (int l = 0; l < LAYERS_MAX; l++) begin
      bit used;
      used = (l < model_layers());
      report("refab_ok", l, bank_sched_refab_ok[l], used && refab_legal(l, t));
      for (int b = 0; b < BANKS_PER_LAYER; b++) begin
        int index;
        index = l * LMC_BANKS_PER_LAYER + b;
        report("act_ok", index, bank_sched_act_ok[index], used && bank_legal(K_ACT, l, b, t));
        report("pre_ok", index, bank_sched_pre_ok[index], used && bank_legal(K_PRE, l, b, t));
        report("rd_ok", index, bank_sched_rd_ok[index], used && bank_legal(K_RD, l, b, t));
        report("wr_ok", index, bank_sched_wr_ok[index], used && bank_legal(K_WR, l, b, t));
        report("refpb_ok", index, bank_sched_refpb_ok[index],
               used && bank_legal(K_REFPB, l, b, t));
        checks += 5;
      end
    end
    report("chan_ok.PREA", int'(LMC_ROW_PREA), bank_sched_chan_ok[LMC_ROW_PREA], chan_legal(K_PREA, t));
    report("chan_ok.REFAB", int'(LMC_ROW_REFAB), bank_sched_chan_ok[LMC_ROW_REFAB], chan_legal(K_REFAB, t));
    report("chan_ok.PDE", int'(LMC_ROW_PDE), bank_sched_chan_ok[LMC_ROW_PDE], chan_legal(K_PDE, t));
    report("chan_ok.PDX", int'(LMC_ROW_PDX), bank_sched_chan_ok[LMC_ROW_PDX], chan_legal(K_PDX, t));
    report("chan_ok.SRE", int'(LMC_ROW_SRE), bank_sched_chan_ok[LMC_ROW_SRE], chan_legal(K_SRE, t));
    report("chan_ok.SRX", int'(LMC_ROW_SRX), bank_sched_chan_ok[LMC_ROW_SRX], chan_legal(K_SRX, t));
    report("chan_ok.MRW", int'(LMC_ROW_MRW), bank_sched_chan_ok[LMC_ROW_MRW], chan_legal(K_MRW, t));
    checks += 7;
  endfunction

  // Apply the commands issued in the current cycle
  function automatic kind_e row_kind(lmc_row_op_e op);
    unique case (op)
      LMC_ROW_ACT:   return K_ACT;
      LMC_ROW_PRE:   return K_PRE;
      LMC_ROW_REFPB: return K_REFPB;
      LMC_ROW_REFAB: return K_REFAB;
      LMC_ROW_PREA:  return K_PREA;
      LMC_ROW_PDE:   return K_PDE;
      LMC_ROW_PDX:   return K_PDX;
      LMC_ROW_SRE:   return K_SRE;
      LMC_ROW_SRX:   return K_SRX;
      default:       return K_MRW;
    endcase
  endfunction

  function automatic void note_boundary(longint deadline);
    if (deadline == now) begin
      boundary_issues++;
    end
  endfunction

  function automatic void apply_row(lmc_row_cmd_t cmd, int set);
    kind_e kind;
    int    layer;
    int    bank;
    kind  = row_kind(cmd.op);
    layer = cfg.boot.merged ? 0 : int'(cmd.layer);
    bank  = int'(cmd.bank);
    issued[kind]++;
    unique case (kind)
      K_ACT: begin
        note_boundary(bank_deadline(K_ACT, layer, bank));
        apply_rules(K_ACT, layer, bank, now, set);
        model_open[layer][bank] = 1'b1;
        model_row[layer][bank]  = int'(cmd.row);
      end
      K_PRE: begin
        note_boundary(bank_deadline(K_PRE, layer, bank));
        apply_rules(K_PRE, layer, bank, now, set);
        model_open[layer][bank] = 1'b0;
      end
      K_REFPB: begin
        note_boundary(bank_deadline(K_REFPB, layer, bank));
        apply_rules(K_REFPB, layer, bank, now, set);
      end
      K_REFAB: begin
        for (int l = 0; l < model_layers(); l++) begin
          if (cmd.all_layers || cfg.boot.merged || (l == layer)) begin
            apply_rules(K_REFAB, l, 0, now, set);
          end
        end
      end
      K_PREA: begin
        for (int l = 0; l < model_layers(); l++) begin
          for (int b = 0; b < BANKS_PER_LAYER; b++) begin
            if (model_open[l][b]) begin
              apply_rules(K_PRE, l, b, now, set);
              model_open[l][b] = 1'b0;
            end
          end
        end
      end
      K_PDE: begin
        apply_rules(K_PDE, 0, 0, now, set);
        model_pd = 1'b1;
      end
      K_PDX: begin
        apply_rules(K_PDX, 0, 0, now, set);
        model_pd = 1'b0;
      end
      K_SRE: begin
        apply_rules(K_SRE, 0, 0, now, set);
        model_sr = 1'b1;
      end
      K_SRX: begin
        apply_rules(K_SRX, 0, 0, now, set);
        model_sr = 1'b0;
      end
      default: begin
        apply_rules(K_MRW, 0, 0, now, set);
      end
    endcase
  endfunction

  function automatic void apply_col(lmc_col_cmd_t cmd, int set);
    kind_e  kind;
    int     layer;
    int     bank;
    longint implied;
    kind  = cmd.write ? K_WR : K_RD;
    layer = cfg.boot.merged ? 0 : int'(cmd.layer);
    bank  = int'(cmd.bank);
    issued[kind]++;
    note_boundary(bank_deadline(kind, layer, bank));
    apply_rules(kind, layer, bank, now, set);
    if (cmd.auto_pre) begin
      // The implied precharge takes the first cycle a PRE would be legal
      implied = dl_bank[K_PRE][layer][bank];
      if (implied < now + 1) begin
        implied = now + 1;
      end
      model_open[layer][bank] = 1'b0;
      pending.push_back('{layer: layer, bank: bank, at: implied});
    end
  endfunction

  // Fire implied precharges due in the next cycle with this cycle's set
  function automatic void fire_pending(int set);
    for (int i = pending.size() - 1; i >= 0; i--) begin
      if (pending[i].at == now + 1) begin
        apply_rules(K_PRE, pending[i].layer, pending[i].bank, pending[i].at, set);
        pending.delete(i);
      end
    end
  endfunction

  // Stimulus goals, each issued in the first cycle it becomes legal
  typedef struct {
    bit           active;
    lmc_row_cmd_t cmd;
    longint       since;
  } row_goal_t;

  typedef struct {
    bit           active;
    lmc_col_cmd_t cmd;
    longint       since;
  } col_goal_t;

  row_goal_t      port_goal[2];
  row_goal_t      chan_goal;
  col_goal_t      col_goal;
  lmc_cmd_issue_t next_cmd;
  logic           next_sel;
  int unsigned    chan_weight;
  int unsigned    switch_weight;

  function automatic int port_layer(int port);
    int choices;
    if (cfg.boot.merged) begin
      return 0;
    end
    choices = layer_count() / 2;
    return port + 2 * int'($urandom_range(choices - 1));
  endfunction

  function automatic void new_port_goal(int port);
    int layer;
    int bank;
    int pick;
    port_goal[port].active = 1'b0;
    if (cfg.boot.merged && (port == 1)) return;
    layer = port_layer(port);
    bank  = int'($urandom_range(BANKS_PER_LAYER - 1));
    pick  = int'($urandom_range(99));
    port_goal[port].cmd            = '0;
    port_goal[port].cmd.valid      = 1'b1;
    port_goal[port].cmd.layer      = LMC_LAYER_W'(layer);
    port_goal[port].cmd.bank       = LMC_BANK_W'(bank);
    port_goal[port].cmd.all_layers = cfg.boot.merged;
    port_goal[port].since          = now;
    if (chan_goal.active) begin
      // Drain toward a channel-wide command by closing banks only
      if (!model_open[layer][bank]) return;
      port_goal[port].cmd.op = LMC_ROW_PRE;
    end else if (pick < 4) begin
      port_goal[port].cmd.op = LMC_ROW_REFAB;
      port_goal[port].cmd.bank = '0;
    end else if (model_open[layer][bank]) begin
      if (pick < 50) return;
      port_goal[port].cmd.op = LMC_ROW_PRE;
    end else if (pick < 20) begin
      port_goal[port].cmd.op = LMC_ROW_REFPB;
    end else begin
      port_goal[port].cmd.op  = LMC_ROW_ACT;
      port_goal[port].cmd.row = LMC_ROW_W'($urandom_range(3) * 16'h1111);
    end
    port_goal[port].active = 1'b1;
  endfunction

  function automatic void new_col_goal();
    int layer;
    int bank;
    int open_count;
    int choice;
    col_goal.active = 1'b0;
    if (chan_goal.active) return;

    // Pick one open bank at random
    open_count = 0;
    for (int l = 0; l < model_layers(); l++) begin
      for (int b = 0; b < BANKS_PER_LAYER; b++) begin
        if (model_open[l][b]) open_count++;
      end
    end
    if (open_count == 0) return;
    choice = int'($urandom_range(open_count - 1));
    layer  = 0;
    bank   = 0;
    for (int l = 0; l < model_layers(); l++) begin
      for (int b = 0; b < BANKS_PER_LAYER; b++) begin
        if (model_open[l][b]) begin
          if (choice == 0) begin
            layer = l;
            bank  = b;
          end
          choice--;
        end
      end
    end
    col_goal.cmd          = '0;
    col_goal.cmd.valid    = 1'b1;
    col_goal.cmd.write    = 1'($urandom_range(1));
    col_goal.cmd.auto_pre = ($urandom_range(99) < 25);
    col_goal.cmd.layer    = LMC_LAYER_W'(layer);
    col_goal.cmd.bank     = LMC_BANK_W'(bank);
    col_goal.cmd.col      = LMC_COL_W'($urandom_range(63));
    col_goal.since        = now;
    col_goal.active       = 1'b1;
  endfunction

  function automatic void new_chan_goal();
    int pick;
    chan_goal.active         = 1'b0;
    chan_goal.cmd            = '0;
    chan_goal.cmd.valid      = 1'b1;
    chan_goal.cmd.all_layers = 1'b1;
    chan_goal.since          = now;
    if (model_pd) begin
      chan_goal.cmd.op = LMC_ROW_PDX;
    end else if (model_sr) begin
      chan_goal.cmd.op = LMC_ROW_SRX;
    end else begin
      if ($urandom_range(999) >= chan_weight) return;
      pick = int'($urandom_range(99));
      if (pick < 25) chan_goal.cmd.op = LMC_ROW_PDE;
      else if (pick < 45) chan_goal.cmd.op = LMC_ROW_SRE;
      else if (pick < 65) chan_goal.cmd.op = LMC_ROW_PREA;
      else if (pick < 85) chan_goal.cmd.op = LMC_ROW_REFAB;
      else chan_goal.cmd.op = LMC_ROW_MRW;
    end
    chan_goal.active = 1'b1;
  endfunction

  // Readiness the engine showed in the cycle before, for a goal issued next cycle
  logic [LMC_BANKS_MAX-1:0]  act_seen_q;
  logic [LMC_BANKS_MAX-1:0]  pre_seen_q;
  logic [LMC_BANKS_MAX-1:0]  rd_seen_q;
  logic [LMC_BANKS_MAX-1:0]  wr_seen_q;
  logic [LMC_BANKS_MAX-1:0]  refpb_seen_q;
  logic [LMC_LAYERS_MAX-1:0] refab_seen_q;
  logic [15:0]               chan_seen_q;

  function automatic bit engine_row_ok(lmc_row_cmd_t cmd);
    int index;
    index = (cfg.boot.merged ? 0 : int'(cmd.layer)) * LMC_BANKS_PER_LAYER + int'(cmd.bank);
    unique case (cmd.op)
      LMC_ROW_ACT:   return act_seen_q[index];
      LMC_ROW_PRE:   return pre_seen_q[index];
      LMC_ROW_REFPB: return refpb_seen_q[index];
      LMC_ROW_REFAB: return cmd.all_layers ? chan_seen_q[LMC_ROW_REFAB]
                                           : refab_seen_q[cmd.layer];
      default:       return chan_seen_q[cmd.op];
    endcase
  endfunction

  function automatic bit model_row_ok(lmc_row_cmd_t cmd, longint t);
    int layer;
    layer = cfg.boot.merged ? 0 : int'(cmd.layer);
    unique case (cmd.op)
      LMC_ROW_ACT:   return bank_legal(K_ACT, layer, int'(cmd.bank), t);
      LMC_ROW_PRE:   return bank_legal(K_PRE, layer, int'(cmd.bank), t);
      LMC_ROW_REFPB: return bank_legal(K_REFPB, layer, int'(cmd.bank), t);
      LMC_ROW_REFAB: return cmd.all_layers ? chan_legal(K_REFAB, t) : refab_legal(layer, t);
      default:       return chan_legal(row_kind(cmd.op), t);
    endcase
  endfunction

  function automatic void plan_next();
    longint t;
    bit     chan_now;
    t        = now + 1;
    next_cmd = '0;
    chan_now = 1'b0;

    // Refresh stale or finished goals
    if (!chan_goal.active || ((now - chan_goal.since) > longint'(GOAL_TIMEOUT))) new_chan_goal();
    for (int p = 0; p < 2; p++) begin
      if (!port_goal[p].active || ((now - port_goal[p].since) > longint'(GOAL_TIMEOUT))) new_port_goal(p);
    end
    if (!col_goal.active || ((now - col_goal.since) > longint'(GOAL_TIMEOUT))) new_col_goal();

    // Issue a channel-wide command alone
    if (chan_goal.active && engine_row_ok(chan_goal.cmd) && model_row_ok(chan_goal.cmd, t)) begin
      next_cmd.row[0]  = chan_goal.cmd;
      chan_goal.active = 1'b0;
      chan_now         = 1'b1;
    end

    // Issue row goals on their ports
    for (int p = 0; p < 2; p++) begin
      if (chan_now || !port_goal[p].active) continue;
      if (engine_row_ok(port_goal[p].cmd) && model_row_ok(port_goal[p].cmd, t)) begin
        next_cmd.row[p]        = port_goal[p].cmd;
        port_goal[p].active    = 1'b0;
      end
    end

    // Issue the column goal unless a row command meets its bank
    if (!chan_now && col_goal.active) begin
      bit clash;
      int layer;
      clash = 1'b0;
      layer = cfg.boot.merged ? 0 : int'(col_goal.cmd.layer);
      for (int p = 0; p < 2; p++) begin
        if (next_cmd.row[p].valid && ((cfg.boot.merged ? 0 : int'(next_cmd.row[p].layer)) == layer)
            && ((next_cmd.row[p].bank == col_goal.cmd.bank)
                || (next_cmd.row[p].op == LMC_ROW_REFAB))) begin
          clash = 1'b1;
        end
      end
      if (!clash) begin
        kind_e kind;
        kind = col_goal.cmd.write ? K_WR : K_RD;
        if ((col_goal.cmd.write ? wr_seen_q[layer * LMC_BANKS_PER_LAYER + int'(col_goal.cmd.bank)]
                                : rd_seen_q[layer * LMC_BANKS_PER_LAYER + int'(col_goal.cmd.bank)])
            && bank_legal(kind, layer, int'(col_goal.cmd.bank), t)) begin
          next_cmd.col    = col_goal.cmd;
          col_goal.active = 1'b0;
        end
      end
    end

    // Switch the timing set now and then, more often in self-refresh
    next_sel = cfg.timing_sel;
    if ($urandom_range(9999) < (model_sr ? 20 * switch_weight : switch_weight)) begin
      next_sel = !cfg.timing_sel;
      set_switches++;
    end
  endfunction

  // Cycle process: check, apply, plan
  always @(negedge clk) begin
    if (running) begin
      int set;
      set = int'(cfg.timing_sel);
      check_state();
      for (int p = 0; p < 2; p++) begin
        if (sched_all_cmd.row[p].valid) begin
          apply_row(sched_all_cmd.row[p], set);
          phase_commands++;
        end
      end
      if (sched_all_cmd.col.valid) begin
        apply_col(sched_all_cmd.col, set);
        phase_commands++;
      end
      fire_pending(set);
      check_outputs();
      plan_next();
      act_seen_q   = bank_sched_act_ok;
      pre_seen_q   = bank_sched_pre_ok;
      rd_seen_q    = bank_sched_rd_ok;
      wr_seen_q    = bank_sched_wr_ok;
      refpb_seen_q = bank_sched_refpb_ok;
      refab_seen_q = bank_sched_refab_ok;
      chan_seen_q  = bank_sched_chan_ok;
      now++;
    end
  end

  // Drive the command register and the set select
  lmc_cfg_t cfg_base;
  logic     sel_q;

  always @(posedge clk) begin
    if (running) begin
      sched_all_cmd <= next_cmd;
      sel_q         <= next_sel;
    end else begin
      sched_all_cmd <= '0;
      sel_q         <= 1'b0;
    end
  end

  always_comb begin
    cfg            = cfg_base;
    cfg.timing_sel = sel_q;
  end

  // Timing sets
  function automatic lmc_timing_t default_set(bit half);
    lmc_timing_t timing;
    timing           = '0;
    timing.half_rate = half;
    timing.t_rcd     = half ? 8'd6 : 8'd5;
    timing.t_rp      = half ? 8'd6 : 8'd5;
    timing.t_ras     = half ? 8'd12 : 8'd11;
    timing.t_rc      = half ? 8'd18 : 8'd16;
    timing.t_rrd_s   = half ? 8'd3 : 8'd2;
    timing.t_rrd_l   = half ? 8'd3 : 8'd2;
    timing.t_ccd_s   = half ? 8'd2 : 8'd1;
    timing.t_ccd_l   = half ? 8'd3 : 8'd2;
    timing.t_faw     = half ? 8'd12 : 8'd10;
    timing.t_rtp     = half ? 8'd4 : 8'd3;
    timing.t_wr      = half ? 8'd6 : 8'd5;
    timing.t_wtr_s   = half ? 8'd2 : 8'd1;
    timing.t_wtr_l   = half ? 8'd4 : 8'd3;
    timing.t_refi    = 16'd1300;
    timing.t_rfcpb   = half ? 10'd48 : 10'd44;
    timing.t_rfcab   = half ? 10'd90 : 10'd87;
    timing.t_xp      = half ? 8'd4 : 8'd3;
    timing.t_cke     = half ? 8'd4 : 8'd3;
    timing.t_xs      = half ? 10'd96 : 10'd90;
    timing.t_ckesr   = half ? 10'd6 : 10'd5;
    timing.t_mrd     = half ? 8'd4 : 8'd3;
    timing.rl        = half ? 6'd14 : 6'd12;
    timing.wl        = half ? 6'd8 : 6'd6;
    timing.gap_rw    = 4'd2;
    timing.gap_wr    = 4'd2;
    return timing;
  endfunction

  function automatic logic [7:0] small_value(int low, int high);
    return 8'($urandom_range(high, low));
  endfunction

  // Random set with short and edge values, tRP kept at one or more
  function automatic lmc_timing_t random_set();
    lmc_timing_t timing;
    timing           = '0;
    timing.half_rate = 1'($urandom_range(1));
    timing.t_rcd     = small_value(0, 9);
    timing.t_rp      = small_value(1, 9);
    timing.t_ras     = small_value(0, 20);
    timing.t_rc      = small_value(0, 30);
    timing.t_rrd_s   = small_value(0, 6);
    timing.t_rrd_l   = small_value(0, 8);
    timing.t_ccd_s   = small_value(0, 4);
    timing.t_ccd_l   = small_value(0, 6);
    timing.t_faw     = small_value(0, 30);
    timing.t_rtp     = small_value(0, 6);
    timing.t_wr      = small_value(0, 9);
    timing.t_wtr_s   = small_value(0, 4);
    timing.t_wtr_l   = small_value(0, 8);
    timing.t_refi    = 16'd1300;
    timing.t_rfcpb   = 10'(small_value(0, 60));
    timing.t_rfcab   = 10'(small_value(0, 120));
    timing.t_xp      = small_value(0, 6);
    timing.t_cke     = small_value(0, 6);
    timing.t_xs      = 10'(small_value(0, 100));
    timing.t_ckesr   = 10'(small_value(0, 12));
    timing.t_mrd     = small_value(0, 6);
    timing.rl        = 6'(small_value(0, 40));
    timing.wl        = 6'(small_value(0, 30));
    return timing;
  endfunction

  // Long values that reach the top bits of every counter
  function automatic lmc_timing_t long_set();
    lmc_timing_t timing;
    timing         = default_set(1'b1);
    timing.t_rc    = 8'd255;
    timing.t_ras   = 8'd200;
    timing.t_wr    = 8'd255;
    timing.t_rfcpb = 10'd1023;
    timing.t_rfcab = 10'd1000;
    timing.t_xs    = 10'd1023;
    timing.t_ckesr = 10'd700;
    timing.wl      = 6'd63;
    timing.rl      = 6'd63;
    timing.t_wtr_l = 8'd255;
    timing.t_faw   = 8'd255;
    return timing;
  endfunction

  // Run one configuration
  task automatic run_phase(string name, logic [1:0] layers_log2, logic merged,
                           lmc_timing_t set0, lmc_timing_t set1, int unsigned chan_rate,
                           int unsigned switch_rate, int unsigned cycles,
                           int unsigned min_commands);
    int unsigned errors_before;
    int unsigned commands_before;
    running = 1'b0;
    rst_n   = 1'b0;
    @(posedge clk);
    cfg_base                  = '0;
    cfg_base.boot.layers_log2 = layers_log2;
    cfg_base.boot.merged      = merged;
    cfg_base.timing[0]        = set0;
    cfg_base.timing[1]        = set1;
    next_cmd             = '0;
    next_sel             = 1'b0;
    chan_weight          = chan_rate;
    switch_weight        = switch_rate;
    model_reset();
    port_goal[0].active = 1'b0;
    port_goal[1].active = 1'b0;
    chan_goal.active    = 1'b0;
    col_goal.active     = 1'b0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    repeat (3) @(posedge clk);
    errors_before   = early_errors + refusals + state_errors;
    commands_before = phase_commands;
    now             = 0;
    @(posedge clk);
    running = 1'b1;
    repeat (cycles) @(posedge clk);
    running = 1'b0;
    $display("phase %-28s layers %0d merged %0b: %0d commands, errors %0d", name,
             1 << layers_log2, merged, phase_commands - commands_before,
             early_errors + refusals + state_errors - errors_before);
    if (phase_commands - commands_before < min_commands) begin
      $display("ERROR phase %s issued too few commands", name);
      state_errors++;
    end
  endtask

  // Cycle watchdog
  initial begin
    #(64'd400_000_000);
    $display("TEST FAILED: watchdog expired");
    $fatal(1, "watchdog");
  end

  initial begin
    int unsigned seed;
    lmc_timing_t set0;
    lmc_timing_t set1;
    int unsigned max_log2;
    // Take the seed from the command line when given
    seed = SEED;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    build_rules();
    running        = 1'b0;
    checks         = 0;
    early_errors   = 0;
    refusals       = 0;
    state_errors   = 0;
    boundary_issues = 0;
    set_switches   = 0;
    phase_commands = 0;
    foreach (issued[k]) issued[k] = 0;
    max_log2 = $clog2(LAYERS_MAX);
    set0     = default_set(1'b0);
    set1     = default_set(1'b1);
    $display("tb_bank_timing: %0d layers max, %0d banks per layer, seed %0d, %0d rules",
             LAYERS_MAX, BANKS_PER_LAYER, seed, rules.size());

    // Default sets without switching, then with switches
    for (int unsigned log2 = 1; log2 <= max_log2; log2++) begin
      for (int merged = 0; merged < 2; merged++) begin
        run_phase("default sets", 2'(log2), 1'(merged), set0, set1, 4, 0, PHASE_CYCLES,
                  PHASE_CYCLES / 40);
        run_phase("default sets, switching", 2'(log2), 1'(merged), set0, set1, 6, 10,
                  PHASE_CYCLES, PHASE_CYCLES / 40);
      end
    end

    // Random short sets with frequent switches and channel commands
    for (int r = 0; r < 6; r++) begin
      for (int unsigned log2 = 1; log2 <= max_log2; log2++) begin
        run_phase("random sets", 2'(log2), 1'($urandom_range(1)), random_set(), random_set(),
                  10, 40, PHASE_CYCLES / 2, PHASE_CYCLES / 80);
      end
    end

    // Long values in one set
    run_phase("long set", 2'(max_log2), 1'b0, set0, long_set(), 4, 5, PHASE_CYCLES * 2,
              PHASE_CYCLES / 100);
    run_phase("long set merged", 2'(max_log2), 1'b1, long_set(), set0, 4, 5, PHASE_CYCLES * 2,
              PHASE_CYCLES / 100);

    $display("checks %0d, early %0d, refusals %0d, state errors %0d", checks, early_errors,
             refusals, state_errors);
    $display("issued ACT %0d PRE %0d RD %0d WR %0d REFPB %0d REFAB %0d PREA %0d", issued[K_ACT],
             issued[K_PRE], issued[K_RD], issued[K_WR], issued[K_REFPB], issued[K_REFAB],
             issued[K_PREA]);
    $display("issued PDE %0d PDX %0d SRE %0d SRX %0d MRW %0d, set switches %0d", issued[K_PDE],
             issued[K_PDX], issued[K_SRE], issued[K_SRX], issued[K_MRW], set_switches);
    $display("commands issued in the first legal cycle: %0d", boundary_issues);
    if (early_errors + refusals + state_errors != 0) begin
      $display("TEST FAILED: %0d early, %0d refusals, %0d state errors", early_errors, refusals,
               state_errors);
      $fatal(1, "bank timing mismatches");
    end
    for (int k = 0; k < K_IDLE; k++) begin
      if (issued[k] == 0) begin
        $display("TEST FAILED: command kind %0d never issued", k);
        $fatal(1, "coverage hole");
      end
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
