// Bank state and timers of one layer

module lmc_bank_layer
  import lmc_pkg::*;
  import lmc_bank_pkg::*;
#(
  parameter int unsigned BANKS   = LMC_BANKS_PER_LAYER,
  parameter bit          HAS_CCD = 1'b0
) (
  input  logic                                clk,
  input  logic                                rst_n,
  // verilator lint_off UNUSEDSIGNAL
  // A layer reads only the limits and command fields it times, and only
  // layer 0 applies tCCD
  input  lmc_bank_limits_t                    limits,
  input  logic                                layer_enable,
  input  logic                                ccd_enable,
  input  logic                                chan_ok_next,
  input  lmc_row_cmd_t                        row_cmd,
  input  lmc_col_cmd_t                        col_cmd,
  // verilator lint_on UNUSEDSIGNAL
  output logic [BANKS-1:0]                    act_ok,
  output logic [BANKS-1:0]                    pre_ok,
  output logic [BANKS-1:0]                    rd_ok,
  output logic [BANKS-1:0]                    wr_ok,
  output logic [BANKS-1:0]                    refpb_ok,
  output logic                                refab_ok,
  output logic [BANKS-1:0]                    open_q,
  output logic [BANKS-1:0][LMC_ROW_W-1:0]     open_row_q,
  output logic                                idle_next,
  output logic                                closed_next,
  output logic                                prea_next
);

  // Only the precharge timers use the current-cycle zero flag
  // verilator lint_off PINCONNECTEMPTY

  localparam int unsigned GROUPS = (BANKS + LMC_BANK_GROUPS - 1) / LMC_BANK_GROUPS;
  localparam int unsigned GROUP_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;

  // Layer command decode
  logic                   layer_act;
  logic                   layer_prea;
  logic                   layer_refab;
  logic                   layer_write;
  logic [GROUP_W-1:0]     row_group;
  logic [GROUP_W-1:0]     col_group;
  logic [GROUPS-1:0]      group_act;
  logic [GROUPS-1:0]      group_write;

  // REFPB spaces like an activate for tRRD and tFAW
  assign layer_act   = row_cmd.valid
                       && ((row_cmd.op == LMC_ROW_ACT) || (row_cmd.op == LMC_ROW_REFPB));
  assign layer_prea  = row_cmd.valid && (row_cmd.op == LMC_ROW_PREA);
  assign layer_refab = row_cmd.valid && (row_cmd.op == LMC_ROW_REFAB);
  assign layer_write = col_cmd.valid && col_cmd.write;
  assign row_group   = GROUP_W'(row_cmd.bank >> $clog2(LMC_BANK_GROUPS));
  assign col_group   = GROUP_W'(col_cmd.bank >> $clog2(LMC_BANK_GROUPS));

  for (genvar g = 0; g < GROUPS; g++) begin : g_group_decode
    assign group_act[g]   = layer_act && (row_group == GROUP_W'(g));
    assign group_write[g] = layer_write && (col_group == GROUP_W'(g));
  end

  // Activate spacing per layer and group
  logic                        rrd_short_zero;
  logic [GROUPS-1:0]           rrd_long_zero;

  lmc_bank_timer #(
    .WIDTH (LMC_BANK_SHORT_W)
  ) u_rrd_short (
    .clk        (clk),
    .rst_n      (rst_n),
    .load       (layer_act),
    .load_value (limits.rrd_short),
    .load_zero  ((limits.rrd_short == '0)),
    .zero_q     (),
    .zero_next  (rrd_short_zero)
  );

  for (genvar g = 0; g < GROUPS; g++) begin : g_rrd_long
    lmc_bank_timer #(
      .WIDTH (LMC_BANK_SHORT_W)
    ) u_timer (
      .clk        (clk),
      .rst_n      (rst_n),
      .load       (group_act[g]),
      .load_value (limits.rrd_long),
      .load_zero  ((limits.rrd_long == '0)),
      .zero_q     (),
      .zero_next  (rrd_long_zero[g])
    );
  end

  // Four-activate window
  logic [1:0] faw_pointer_q;
  logic [1:0] faw_pointer_d;
  logic [3:0] faw_zero;
  logic       faw_ok;

  assign faw_pointer_d = faw_pointer_q + 2'd1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      faw_pointer_q <= '0;
    end else if (layer_act) begin
      faw_pointer_q <= faw_pointer_d;
    end
  end

  for (genvar e = 0; e < 4; e++) begin : g_faw
    lmc_bank_timer #(
      .WIDTH (LMC_BANK_SHORT_W)
    ) u_timer (
      .clk        (clk),
      .rst_n      (rst_n),
      .load       (layer_act && (faw_pointer_q == 2'(e))),
      .load_value (limits.faw),
      .load_zero  ((limits.faw == '0)),
      .zero_q     (),
      .zero_next  (faw_zero[e])
    );
  end

  // Check the entry that will be oldest after this cycle
  assign faw_ok = faw_zero[layer_act ? faw_pointer_d : faw_pointer_q];

  // All-bank refresh of this layer
  logic                       rfcab_zero;

  lmc_bank_timer #(
    .WIDTH (LMC_BANK_LONG_W)
  ) u_rfcab (
    .clk        (clk),
    .rst_n      (rst_n),
    .load       (layer_refab),
    .load_value (limits.rfcab),
    .load_zero  ((limits.rfcab == '0)),
    .zero_q     (),
    .zero_next  (rfcab_zero)
  );

  // Write to read turnaround
  logic                       wtr_short_zero;
  logic [GROUPS-1:0]          wtr_long_zero;

  lmc_bank_timer #(
    .WIDTH (LMC_BANK_MID_W)
  ) u_wtr_short (
    .clk        (clk),
    .rst_n      (rst_n),
    .load       (layer_write),
    .load_value (limits.wtr_short),
    .load_zero  ((limits.wtr_short == '0)),
    .zero_q     (),
    .zero_next  (wtr_short_zero)
  );

  for (genvar g = 0; g < GROUPS; g++) begin : g_wtr_long
    lmc_bank_timer #(
      .WIDTH (LMC_BANK_MID_W)
    ) u_timer (
      .clk        (clk),
      .rst_n      (rst_n),
      .load       (group_write[g]),
      .load_value (limits.wtr_long),
      .load_zero  ((limits.wtr_long == '0)),
      .zero_q     (),
      .zero_next  (wtr_long_zero[g])
    );
  end

  // Column spacing of the merged rank, per direction
  logic              ccd_read_short_ok;
  logic              ccd_write_short_ok;
  logic [GROUPS-1:0] ccd_read_long_ok;
  logic [GROUPS-1:0] ccd_write_long_ok;

  if (HAS_CCD) begin : g_ccd
    logic [1:0]              short_zero;
    logic [1:0][GROUPS-1:0]  long_zero;

    for (genvar d = 0; d < 2; d++) begin : g_dir
      logic dir_col;

      assign dir_col = col_cmd.valid && (col_cmd.write == (d == 1));

      lmc_bank_timer #(
        .WIDTH (LMC_BANK_SHORT_W)
      ) u_ccd_short (
        .clk        (clk),
        .rst_n      (rst_n),
        .load       (dir_col),
        .load_value (limits.ccd_short),
        .load_zero  ((limits.ccd_short == '0)),
        .zero_q     (),
        .zero_next  (short_zero[d])
      );

      for (genvar g = 0; g < GROUPS; g++) begin : g_long
        lmc_bank_timer #(
          .WIDTH (LMC_BANK_SHORT_W)
        ) u_timer (
          .clk        (clk),
          .rst_n      (rst_n),
          .load       (dir_col && (col_group == GROUP_W'(g))),
          .load_value (limits.ccd_long),
          .load_zero  ((limits.ccd_long == '0)),
          .zero_q     (),
          .zero_next  (long_zero[d][g])
        );
      end
    end

    assign ccd_read_short_ok  = !ccd_enable || short_zero[0];
    assign ccd_write_short_ok = !ccd_enable || short_zero[1];
    assign ccd_read_long_ok   = {GROUPS{!ccd_enable}} | long_zero[0];
    assign ccd_write_long_ok  = {GROUPS{!ccd_enable}} | long_zero[1];
  end else begin : g_no_ccd
    assign ccd_read_short_ok  = 1'b1;
    assign ccd_write_short_ok = 1'b1;
    assign ccd_read_long_ok   = '1;
    assign ccd_write_long_ok  = '1;
  end

  // Layer-wide terms shared by every bank
  logic layer_act_ok;
  logic layer_ref_ok;
  logic layer_rd_ok;
  logic layer_wr_ok;
  logic layer_any_ok;

  assign layer_any_ok = chan_ok_next && layer_enable;
  assign layer_act_ok = layer_any_ok && rrd_short_zero && faw_ok && rfcab_zero;
  assign layer_ref_ok = layer_any_ok && rfcab_zero;
  assign layer_rd_ok  = layer_any_ok && wtr_short_zero && ccd_read_short_ok;
  assign layer_wr_ok  = layer_any_ok && ccd_write_short_ok;

  // Per-bank state
  logic [BANKS-1:0] bank_idle;
  logic [BANKS-1:0] bank_pre_ready;

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    localparam int unsigned GROUP = b / LMC_BANK_GROUPS;

    logic                        row_hit;
    logic                        act_hit;
    logic                        pre_hit;
    logic                        refpb_hit;
    logic                        col_hit;
    logic                        rd_hit;
    logic                        wr_hit;
    logic                        auto_pre_hit;
    logic                        close_hit;
    logic                        open_next;
    logic                        pend_q;
    logic                        pend_d;
    logic                        fire;
    logic                        fire_now;
    logic                        act_load;
    logic [LMC_BANK_LONG_W-1:0]  act_value;
    logic                        act_value_zero;
    logic                        act_zero;
    logic                        pre_load;
    logic [LMC_BANK_MID_W-1:0]   pre_value;
    logic                        pre_value_zero;
    logic                        pre_zero_now;
    logic                        pre_zero;
    logic                        col_zero;
    logic                        idle;

    // Decode commands to this bank
    assign row_hit      = row_cmd.valid && (row_cmd.bank == LMC_BANK_W'(b));
    assign act_hit      = row_hit && (row_cmd.op == LMC_ROW_ACT);
    assign refpb_hit    = row_hit && (row_cmd.op == LMC_ROW_REFPB);
    assign pre_hit      = open_q[b] && ((row_hit && (row_cmd.op == LMC_ROW_PRE)) || layer_prea);
    assign col_hit      = col_cmd.valid && (col_cmd.bank == LMC_BANK_W'(b));
    assign rd_hit       = col_hit && !col_cmd.write;
    assign wr_hit       = col_hit && col_cmd.write;
    assign auto_pre_hit = col_hit && col_cmd.auto_pre;
    assign close_hit    = pre_hit || auto_pre_hit || refpb_hit || layer_refab;

    // Track the open row
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        open_q[b] <= 1'b0;
      end else if (act_hit || close_hit) begin
        open_q[b] <= act_hit;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        open_row_q[b] <= '0;
      end else if (act_hit) begin
        open_row_q[b] <= row_cmd.row;
      end
    end

    assign open_next = act_hit || (open_q[b] && !close_hit);

    // Time the implied precharge of an auto-precharge command.
    // It fires in the cycle before the first cycle an explicit PRE would be
    // legal, or at once when that is the cycle after the column command.
    assign fire_now = auto_pre_hit && pre_zero_now
                      && (col_cmd.write ? limits.write_pre_next : limits.read_pre_next);
    assign fire     = fire_now || (pend_q && pre_zero_now);
    assign pend_d   = (auto_pre_hit && !fire_now) || (pend_q && !pre_zero_now);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pend_q <= 1'b0;
      end else if (auto_pre_hit || pend_q) begin
        pend_q <= pend_d;
      end
    end

    // Select the activate timer load
    assign act_load = act_hit || refpb_hit || pre_hit || fire;

    always_comb begin
      if (act_hit) begin
        act_value = LMC_BANK_LONG_W'(limits.rc);
      end else if (refpb_hit) begin
        act_value = limits.rfcpb;
      end else if (pre_hit) begin
        act_value = LMC_BANK_LONG_W'(limits.rp);
      end else begin
        act_value = LMC_BANK_LONG_W'(limits.precharge_fire);
      end
    end

    // Decode the zero flag of each load value ahead of the select, because the
    // flag feeds the readiness outputs within their share of the period
    assign act_value_zero = act_hit   ? (limits.rc == '0)
                          : refpb_hit ? (limits.rfcpb == '0)
                          : pre_hit   ? (limits.rp == '0)
                          :             (limits.precharge_fire == '0);

    lmc_bank_timer #(
      .WIDTH (LMC_BANK_LONG_W)
    ) u_act (
      .clk        (clk),
      .rst_n      (rst_n),
      .load       (act_load),
      .load_value (act_value),
      .load_zero  (act_value_zero),
      .zero_q     (),
      .zero_next  (act_zero)
    );

    // Select the precharge timer load
    assign pre_load = act_hit || rd_hit || wr_hit;

    always_comb begin
      if (act_hit) begin
        pre_value = LMC_BANK_MID_W'(limits.ras);
      end else if (wr_hit) begin
        pre_value = limits.write_recovery;
      end else begin
        pre_value = LMC_BANK_MID_W'(limits.rtp);
      end
    end

    assign pre_value_zero = act_hit ? (limits.ras == '0)
                          : wr_hit  ? (limits.write_recovery == '0)
                          :           (limits.rtp == '0);

    lmc_bank_timer #(
      .WIDTH (LMC_BANK_MID_W)
    ) u_pre (
      .clk        (clk),
      .rst_n      (rst_n),
      .load       (pre_load),
      .load_value (pre_value),
      .load_zero  (pre_value_zero),
      .zero_q     (pre_zero_now),
      .zero_next  (pre_zero)
    );

    // Activate to column delay
    lmc_bank_timer #(
      .WIDTH (LMC_BANK_SHORT_W)
    ) u_col (
      .clk        (clk),
      .rst_n      (rst_n),
      .load       (act_hit),
      .load_value (limits.rcd),
      .load_zero  ((limits.rcd == '0)),
      .zero_q     (),
      .zero_next  (col_zero)
    );

    // Readiness for a command two cycles ahead, counting the one issued now.
    // PREA treats a bank with a row or a pending auto-precharge as a PRE
    // would, until its precharge timer ends. The flops stand in for the next
    // state, because a legal PRE or PREA that closes the bank now finds the
    // timer at zero, and an auto-precharge leaves the timer running.
    assign idle              = !open_next && !pend_d && act_zero;
    assign bank_idle[b]      = idle;
    assign bank_pre_ready[b] = !(act_hit || open_q[b] || pend_q) || pre_zero;
    assign act_ok[b]         = idle && layer_act_ok && rrd_long_zero[GROUP];
    assign refpb_ok[b]       = idle && layer_act_ok && rrd_long_zero[GROUP];
    assign pre_ok[b]         = open_next && pre_zero && layer_any_ok;
    assign rd_ok[b]          = open_next && col_zero && layer_rd_ok && wtr_long_zero[GROUP]
                               && ccd_read_long_ok[GROUP];
    assign wr_ok[b]          = open_next && col_zero && layer_wr_ok && ccd_write_long_ok[GROUP];
  end

  // Layer summaries for channel-wide commands
  assign closed_next = &bank_idle;
  assign idle_next   = closed_next && rfcab_zero;
  assign prea_next   = (&bank_pre_ready) && rfcab_zero;

  assign refab_ok = idle_next && layer_ref_ok;

  // verilator lint_on PINCONNECTEMPTY
endmodule

