// Bank and timing engine

module lmc_bank_timing
  import lmc_pkg::*;
  import lmc_bank_pkg::*;
#(
  parameter int unsigned LAYERS_MAX = LMC_LAYERS_MAX,
  parameter int unsigned BANKS_PER_LAYER = LMC_BANKS_PER_LAYER
) (
  input logic                                     clk,
  input logic                                     rst_n,
  // verilator lint_off UNUSEDSIGNAL
  // Only the boot fields and the timing sets are read here
  input lmc_cfg_t                                 cfg,
  // verilator lint_on UNUSEDSIGNAL
  // verilator lint_off UNUSEDSIGNAL
  // The column source and entry are for the queues
  input lmc_cmd_issue_t                           sched_all_cmd,
  // verilator lint_on UNUSEDSIGNAL
  output logic [LMC_BANKS_MAX-1:0]                bank_sched_act_ok,
  output logic [LMC_BANKS_MAX-1:0]                bank_sched_pre_ok,
  output logic [LMC_BANKS_MAX-1:0]                bank_sched_rd_ok,
  output logic [LMC_BANKS_MAX-1:0]                bank_sched_wr_ok,
  output logic [LMC_BANKS_MAX-1:0]                bank_sched_refpb_ok,
  output logic [LMC_LAYERS_MAX-1:0]               bank_sched_refab_ok,
  output logic [15:0]                             bank_sched_chan_ok,
  output logic [LMC_BANKS_MAX-1:0]                bank_all_open,
  output logic [LMC_BANKS_MAX-1:0][LMC_ROW_W-1:0] bank_all_open_row,
  output logic                                    bank_all_closed,
  output logic                                    bank_pwr_powerdown,
  output logic                                    bank_pwr_selfrefresh
);

  // The channel timers only use the next-cycle zero flag
  // verilator lint_off PINCONNECTEMPTY

  // Derived limits of both timing sets.
  // Both sets are kept so that a change of timing_sel takes effect in the
  // same cycle. A change of a set's contents lags by one cycle, which is safe
  // because the active set only changes inside self-refresh.
  lmc_bank_limits_t [1:0] limits_q;
  lmc_bank_limits_t       limits;

  for (genvar s = 0; s < 2; s++) begin : g_limits
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        limits_q[s] <= '0;
      end else begin
        limits_q[s] <= lmc_bank_limits(cfg.timing[s],
                                       lmc_bank_burst_span(cfg.boot.layers_log2,
                                                           cfg.boot.merged,
                                                           cfg.timing[s].half_rate));
      end
    end
  end

  assign limits = limits_q[cfg.timing_sel];

  // Channel-wide commands on row port 0
  // verilator lint_off UNUSEDSIGNAL
  // Channel-wide commands carry no bank or row
  lmc_row_cmd_t chan_cmd;
  // verilator lint_on UNUSEDSIGNAL
  logic         chan_pde;
  logic         chan_pdx;
  logic         chan_sre;
  logic         chan_srx;
  logic         chan_mrw;

  assign chan_cmd = sched_all_cmd.row[0];
  assign chan_pde = chan_cmd.valid && (chan_cmd.op == LMC_ROW_PDE);
  assign chan_pdx = chan_cmd.valid && (chan_cmd.op == LMC_ROW_PDX);
  assign chan_sre = chan_cmd.valid && (chan_cmd.op == LMC_ROW_SRE);
  assign chan_srx = chan_cmd.valid && (chan_cmd.op == LMC_ROW_SRX);
  assign chan_mrw = chan_cmd.valid && (chan_cmd.op == LMC_ROW_MRW);

  // Power state
  logic powerdown_q;
  logic selfrefresh_q;
  logic powerdown_next;
  logic selfrefresh_next;

  assign powerdown_next   = chan_pde || (powerdown_q && !chan_pdx);
  assign selfrefresh_next = chan_sre || (selfrefresh_q && !chan_srx);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      powerdown_q <= 1'b0;
    end else if (chan_pde || chan_pdx) begin
      powerdown_q <= chan_pde;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      selfrefresh_q <= 1'b0;
    end else if (chan_sre || chan_srx) begin
      selfrefresh_q <= chan_sre;
    end
  end

  assign bank_pwr_powerdown   = powerdown_q;
  assign bank_pwr_selfrefresh = selfrefresh_q;

  // Exit and mode-register wait for every command
  logic                       exit_load;
  logic [LMC_BANK_LONG_W-1:0] exit_value;
  logic                       exit_zero;

  assign exit_load = chan_pdx || chan_srx || chan_mrw;

  always_comb begin
    if (chan_srx) begin
      exit_value = limits.xs;
    end else if (chan_pdx) begin
      exit_value = LMC_BANK_LONG_W'(limits.xp);
    end else begin
      exit_value = LMC_BANK_LONG_W'(limits.mrd);
    end
  end

  lmc_bank_timer #(
    .WIDTH (LMC_BANK_LONG_W)
  ) u_exit (
    .clk        (clk),
    .rst_n      (rst_n),
    .load       (exit_load),
    .load_value (exit_value),
    .load_zero  ((exit_value == '0)),
    .zero_q     (),
    .zero_next  (exit_zero)
  );

  // Minimum power-down and self-refresh residency
  logic                       stay_load;
  logic [LMC_BANK_LONG_W-1:0] stay_ckesr;
  logic [LMC_BANK_LONG_W-1:0] stay_value;
  logic                       stay_zero;

  // Take the longer tCKESR of the two sets, because a switch can change the active set before SRX
  assign stay_ckesr = (limits_q[1].ckesr > limits_q[0].ckesr) ? limits_q[1].ckesr : limits_q[0].ckesr;
  assign stay_load  = chan_pde || chan_sre;
  assign stay_value = chan_sre ? stay_ckesr : LMC_BANK_LONG_W'(limits.cke);

  lmc_bank_timer #(
    .WIDTH (LMC_BANK_LONG_W)
  ) u_stay (
    .clk        (clk),
    .rst_n      (rst_n),
    .load       (stay_load),
    .load_value (stay_value),
    .load_zero  ((stay_value == '0)),
    .zero_q     (),
    .zero_next  (stay_zero)
  );

  // Bursts still on the bus before power-down or self-refresh
  logic                       burst_load;
  logic [LMC_BANK_MID_W-1:0]  burst_value;
  logic                       burst_zero;

  assign burst_load  = sched_all_cmd.col.valid;
  assign burst_value = sched_all_cmd.col.write ? LMC_BANK_MID_W'(limits.write_burst)
                                               : LMC_BANK_MID_W'(limits.read_burst);

  lmc_bank_timer #(
    .WIDTH (LMC_BANK_MID_W)
  ) u_burst (
    .clk        (clk),
    .rst_n      (rst_n),
    .load       (burst_load),
    .load_value (burst_value),
    .load_zero  ((burst_value == '0)),
    .zero_q     (),
    .zero_next  (burst_zero)
  );

  // Refresh cycles still running before power-down
  logic                       refresh_load;
  logic [LMC_BANK_LONG_W-1:0] refresh_value;
  logic                       refresh_zero;
  logic [1:0]                 port_refpb;
  logic [1:0]                 port_refab;

  for (genvar p = 0; p < 2; p++) begin : g_port_refresh
    assign port_refpb[p] = sched_all_cmd.row[p].valid && (sched_all_cmd.row[p].op == LMC_ROW_REFPB);
    assign port_refab[p] = sched_all_cmd.row[p].valid && (sched_all_cmd.row[p].op == LMC_ROW_REFAB);
  end

  assign refresh_load  = (|port_refpb) || (|port_refab);
  assign refresh_value = ((|port_refab) && (!(|port_refpb) || (limits.rfcab > limits.rfcpb)))
                         ? limits.rfcab : limits.rfcpb;

  lmc_bank_timer #(
    .WIDTH (LMC_BANK_LONG_W)
  ) u_refresh (
    .clk        (clk),
    .rst_n      (rst_n),
    .load       (refresh_load),
    .load_value (refresh_value),
    .load_zero  ((refresh_value == '0)),
    .zero_q     (),
    .zero_next  (refresh_zero)
  );

  // Every command but PDX and SRX needs an awake stack
  logic chan_ok_next;

  assign chan_ok_next = !powerdown_next && !selfrefresh_next && exit_zero;

  // Route commands to layers.
  // The merged rank lives in layer 0 whatever layer field a command carries.
  logic [LAYERS_MAX-1:0] layer_enable;
  lmc_row_cmd_t [LAYERS_MAX-1:0] layer_row_cmd;
  lmc_col_cmd_t [LAYERS_MAX-1:0] layer_col_cmd;

  for (genvar l = 0; l < LAYERS_MAX; l++) begin : g_route
    logic port0_hit;
    logic port1_hit;

    assign layer_enable[l] = cfg.boot.merged ? (l == 0)
                           : (l < (1 << cfg.boot.layers_log2));

    assign port0_hit = sched_all_cmd.row[0].valid
                       && (cfg.boot.merged ? (l == 0)
                           : (sched_all_cmd.row[0].all_layers
                              || (sched_all_cmd.row[0].layer == LMC_LAYER_W'(l))));
    assign port1_hit = sched_all_cmd.row[1].valid && !cfg.boot.merged
                       && (sched_all_cmd.row[1].all_layers
                           || (sched_all_cmd.row[1].layer == LMC_LAYER_W'(l)));

    always_comb begin
      if (port0_hit) begin
        layer_row_cmd[l] = sched_all_cmd.row[0];
      end else if (port1_hit) begin
        layer_row_cmd[l] = sched_all_cmd.row[1];
      end else begin
        layer_row_cmd[l] = '0;
      end
    end

    always_comb begin
      layer_col_cmd[l]       = sched_all_cmd.col;
      layer_col_cmd[l].valid = sched_all_cmd.col.valid
                               && (cfg.boot.merged ? (l == 0)
                                   : (sched_all_cmd.col.layer == LMC_LAYER_W'(l)));
    end
  end

  // Layer engines
  logic [LAYERS_MAX-1:0][BANKS_PER_LAYER-1:0]                layer_act_ok;
  logic [LAYERS_MAX-1:0][BANKS_PER_LAYER-1:0]                layer_pre_ok;
  logic [LAYERS_MAX-1:0][BANKS_PER_LAYER-1:0]                layer_rd_ok;
  logic [LAYERS_MAX-1:0][BANKS_PER_LAYER-1:0]                layer_wr_ok;
  logic [LAYERS_MAX-1:0][BANKS_PER_LAYER-1:0]                layer_refpb_ok;
  logic [LAYERS_MAX-1:0]                                     layer_refab_ok;
  logic [LAYERS_MAX-1:0][BANKS_PER_LAYER-1:0]                layer_open;
  logic [LAYERS_MAX-1:0][BANKS_PER_LAYER-1:0][LMC_ROW_W-1:0] layer_open_row;
  logic [LAYERS_MAX-1:0]                                     layer_idle;
  logic [LAYERS_MAX-1:0]                                     layer_closed;
  logic [LAYERS_MAX-1:0]                                     layer_prea;

  for (genvar l = 0; l < LAYERS_MAX; l++) begin : g_layer
    lmc_bank_layer #(
      .BANKS   (BANKS_PER_LAYER),
      .HAS_CCD (l == 0)
    ) u_layer (
      .clk          (clk),
      .rst_n        (rst_n),
      .limits       (limits),
      .layer_enable (layer_enable[l]),
      .ccd_enable   (cfg.boot.merged),
      .chan_ok_next (chan_ok_next),
      .row_cmd      (layer_row_cmd[l]),
      .col_cmd      (layer_col_cmd[l]),
      .act_ok       (layer_act_ok[l]),
      .pre_ok       (layer_pre_ok[l]),
      .rd_ok        (layer_rd_ok[l]),
      .wr_ok        (layer_wr_ok[l]),
      .refpb_ok     (layer_refpb_ok[l]),
      .refab_ok     (layer_refab_ok[l]),
      .open_q       (layer_open[l]),
      .open_row_q   (layer_open_row[l]),
      .idle_next    (layer_idle[l]),
      .closed_next  (layer_closed[l]),
      .prea_next    (layer_prea[l])
    );
  end

  // Channel readiness for a command two cycles ahead
  logic all_idle;
  logic quiet_next;

  assign all_idle   = &layer_idle;
  assign quiet_next = chan_ok_next && burst_zero && refresh_zero;

  always_comb begin
    bank_sched_chan_ok                = '0;
    bank_sched_chan_ok[LMC_ROW_PREA]  = chan_ok_next && (&layer_prea);
    bank_sched_chan_ok[LMC_ROW_REFAB] = chan_ok_next && all_idle;
    bank_sched_chan_ok[LMC_ROW_PDE]   = quiet_next;
    bank_sched_chan_ok[LMC_ROW_PDX]   = powerdown_next && stay_zero && exit_zero;
    bank_sched_chan_ok[LMC_ROW_SRE]   = quiet_next && all_idle;
    bank_sched_chan_ok[LMC_ROW_SRX]   = selfrefresh_next && stay_zero && exit_zero;
    bank_sched_chan_ok[LMC_ROW_MRW]   = quiet_next && all_idle;
  end

  // Register the closed flag for the quiesce handshake
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_all_closed <= 1'b0;
    end else begin
      bank_all_closed <= &layer_closed;
    end
  end

  // Spread layer results over the 128-bank index space
  always_comb begin
    bank_sched_act_ok   = '0;
    bank_sched_pre_ok   = '0;
    bank_sched_rd_ok    = '0;
    bank_sched_wr_ok    = '0;
    bank_sched_refpb_ok = '0;
    bank_sched_refab_ok = '0;
    bank_all_open       = '0;
    bank_all_open_row   = '0;
    for (int unsigned l = 0; l < LAYERS_MAX; l++) begin
      bank_sched_refab_ok[l] = layer_refab_ok[l];
      for (int unsigned b = 0; b < BANKS_PER_LAYER; b++) begin
        bank_sched_act_ok[l*LMC_BANKS_PER_LAYER+b]   = layer_act_ok[l][b];
        bank_sched_pre_ok[l*LMC_BANKS_PER_LAYER+b]   = layer_pre_ok[l][b];
        bank_sched_rd_ok[l*LMC_BANKS_PER_LAYER+b]    = layer_rd_ok[l][b];
        bank_sched_wr_ok[l*LMC_BANKS_PER_LAYER+b]    = layer_wr_ok[l][b];
        bank_sched_refpb_ok[l*LMC_BANKS_PER_LAYER+b] = layer_refpb_ok[l][b];
        bank_all_open[l*LMC_BANKS_PER_LAYER+b]       = layer_open[l][b];
        bank_all_open_row[l*LMC_BANKS_PER_LAYER+b]   = layer_open_row[l][b];
      end
    end
  end

  // verilator lint_on PINCONNECTEMPTY
endmodule

