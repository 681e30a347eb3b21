// Bank and timing engine checker

module lmc_bank_timing_checker
  import lmc_pkg::*;
#(
  parameter int unsigned LAYERS_MAX = LMC_LAYERS_MAX,
  parameter int unsigned BANKS_PER_LAYER = LMC_BANKS_PER_LAYER
) (
  input logic                                    clk,
  input logic                                    rst_n,
  // verilator lint_off UNUSEDSIGNAL
  // The checker reads only the fields its properties need
  input lmc_cfg_t                                cfg,
  input lmc_cmd_issue_t                          sched_all_cmd,
  // verilator lint_on UNUSEDSIGNAL
  input logic [LMC_BANKS_MAX-1:0]                bank_sched_act_ok,
  input logic [LMC_BANKS_MAX-1:0]                bank_sched_pre_ok,
  input logic [LMC_BANKS_MAX-1:0]                bank_sched_rd_ok,
  input logic [LMC_BANKS_MAX-1:0]                bank_sched_wr_ok,
  input logic [LMC_BANKS_MAX-1:0]                bank_sched_refpb_ok,
  input logic [LMC_LAYERS_MAX-1:0]               bank_sched_refab_ok,
  input logic [15:0]                             bank_sched_chan_ok,
  input logic [LMC_BANKS_MAX-1:0]                bank_all_open,
  input logic [LMC_BANKS_MAX-1:0][LMC_ROW_W-1:0] bank_all_open_row,
  input logic                                    bank_all_closed,
  input logic                                    bank_pwr_powerdown,
  input logic                                    bank_pwr_selfrefresh
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Keep the readiness seen one cycle before each command
  logic [LMC_BANKS_MAX-1:0]  act_ok_q;
  logic [LMC_BANKS_MAX-1:0]  pre_ok_q;
  logic [LMC_BANKS_MAX-1:0]  rd_ok_q;
  logic [LMC_BANKS_MAX-1:0]  wr_ok_q;
  logic [LMC_BANKS_MAX-1:0]  refpb_ok_q;
  logic [LMC_LAYERS_MAX-1:0] refab_ok_q;
  logic [15:0]               chan_ok_q;

  logic [LMC_BANKS_MAX-1:0]  act_ok_p;
  logic [LMC_BANKS_MAX-1:0]  pre_ok_p;
  logic [LMC_BANKS_MAX-1:0]  rd_ok_p;
  logic [LMC_BANKS_MAX-1:0]  wr_ok_p;
  logic [LMC_BANKS_MAX-1:0]  refpb_ok_p;
  logic [LMC_LAYERS_MAX-1:0] refab_ok_p;
  logic [15:0]               chan_ok_p;

  // Keep the readiness seen two cycles before
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act_ok_p   <= '0;
      pre_ok_p   <= '0;
      rd_ok_p    <= '0;
      wr_ok_p    <= '0;
      refpb_ok_p <= '0;
      refab_ok_p <= '0;
      chan_ok_p  <= '0;
      act_ok_q   <= '0;
      pre_ok_q   <= '0;
      rd_ok_q    <= '0;
      wr_ok_q    <= '0;
      refpb_ok_q <= '0;
      refab_ok_q <= '0;
      chan_ok_q  <= '0;
    end else begin
      act_ok_p   <= bank_sched_act_ok;
      pre_ok_p   <= bank_sched_pre_ok;
      rd_ok_p    <= bank_sched_rd_ok;
      wr_ok_p    <= bank_sched_wr_ok;
      refpb_ok_p <= bank_sched_refpb_ok;
      refab_ok_p <= bank_sched_refab_ok;
      chan_ok_p  <= bank_sched_chan_ok;
      act_ok_q   <= act_ok_p;
      pre_ok_q   <= pre_ok_p;
      rd_ok_q    <= rd_ok_p;
      wr_ok_q    <= wr_ok_p;
      refpb_ok_q <= refpb_ok_p;
      refab_ok_q <= refab_ok_p;
      chan_ok_q  <= chan_ok_p;
    end
  end

  // Look up the readiness of one row command
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic row_was_ready(input lmc_row_cmd_t cmd, input logic merged);
    logic [LMC_LAYER_W-1:0]    layer;
    logic [LMC_BANK_IDX_W-1:0] index;
    layer = merged ? '0 : cmd.layer;
    index = lmc_bank_index(layer, cmd.bank);
    unique case (cmd.op)
      LMC_ROW_ACT:   return act_ok_q[index];
      LMC_ROW_PRE:   return pre_ok_q[index];
      LMC_ROW_REFPB: return refpb_ok_q[index];
      LMC_ROW_REFAB: return cmd.all_layers ? chan_ok_q[LMC_ROW_REFAB] : refab_ok_q[layer];
      LMC_ROW_PREA,
      LMC_ROW_PDE,
      LMC_ROW_PDX,
      LMC_ROW_SRE,
      LMC_ROW_SRX,
      LMC_ROW_MRW:   return chan_ok_q[cmd.op];
      default:       return 1'b0;
    endcase
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic logic row_is_channel(input lmc_row_op_e op);
    return (op == LMC_ROW_PREA) || (op == LMC_ROW_PDE) || (op == LMC_ROW_PDX)
           || (op == LMC_ROW_SRE) || (op == LMC_ROW_SRX) || (op == LMC_ROW_MRW);
  endfunction

  logic [LMC_BANK_IDX_W-1:0] col_index;
  logic                      col_was_ready;

  assign col_index     = lmc_bank_index(cfg.boot.merged ? '0 : sched_all_cmd.col.layer,
                                        sched_all_cmd.col.bank);
  assign col_was_ready = sched_all_cmd.col.write ? wr_ok_q[col_index] : rd_ok_q[col_index];

  // Every issued command was ready two cycles before
  for (genvar p = 0; p < 2; p++) begin : g_port
    a_row_issue_ready : assert property (
      sched_all_cmd.row[p].valid |-> row_was_ready(sched_all_cmd.row[p], cfg.boot.merged)
    ) else $error("row port %0d issued op %0d while not ready", p, sched_all_cmd.row[p].op);
  end

  a_col_issue_ready : assert property (sched_all_cmd.col.valid |-> col_was_ready)
    else $error("column command issued to bank %0d while not ready", col_index);

  // Row port use
  a_port1_merged_idle : assert property (
    cfg.boot.merged |-> !sched_all_cmd.row[1].valid
  ) else $error("row port 1 used in the merged organization");

  a_ports_distinct_layers : assert property (
    (sched_all_cmd.row[0].valid && sched_all_cmd.row[1].valid)
    |-> (!sched_all_cmd.row[0].all_layers && !sched_all_cmd.row[1].all_layers
         && (sched_all_cmd.row[0].layer != sched_all_cmd.row[1].layer))
  ) else $error("both row ports address one layer");

  a_channel_on_port0 : assert property (
    sched_all_cmd.row[1].valid |-> !row_is_channel(sched_all_cmd.row[1].op)
  ) else $error("channel-wide command on row port 1");

  // Readiness agrees with the open-row table of the next cycle, which includes the command issued with it
  a_act_closed : assert property ((act_ok_p & bank_all_open) == '0)
    else $error("ACT ready on an open bank");
  a_refpb_closed : assert property ((refpb_ok_p & bank_all_open) == '0)
    else $error("REFPB ready on an open bank");
  a_column_open : assert property (((rd_ok_p | wr_ok_p) & ~bank_all_open) == '0)
    else $error("column command ready on a closed bank");
  a_pre_open : assert property ((pre_ok_p & ~bank_all_open) == '0)
    else $error("PRE ready on a closed bank");
  a_all_closed : assert property (bank_all_closed |-> (bank_all_open == '0))
    else $error("all-closed flag with an open bank");

  // Only the exit command was ready for a cycle in a power state
  logic [15:0] chan_pdx_only;
  logic [15:0] chan_srx_only;

  assign chan_pdx_only = 16'(1) << LMC_ROW_PDX;
  assign chan_srx_only = 16'(1) << LMC_ROW_SRX;

  a_powerdown_quiet : assert property (
    bank_pwr_powerdown
    |-> ((act_ok_p | pre_ok_p | rd_ok_p | wr_ok_p | refpb_ok_p) == '0)
        && (refab_ok_p == '0) && ((chan_ok_p & ~chan_pdx_only) == '0)
  ) else $error("command other than PDX ready in power-down");

  a_selfrefresh_quiet : assert property (
    bank_pwr_selfrefresh
    |-> ((act_ok_p | pre_ok_p | rd_ok_p | wr_ok_p | refpb_ok_p) == '0)
        && (refab_ok_p == '0) && ((chan_ok_p & ~chan_srx_only) == '0)
  ) else $error("command other than SRX ready in self-refresh");

  a_one_power_state : assert property (!(bank_pwr_powerdown && bank_pwr_selfrefresh))
    else $error("power-down and self-refresh at once");

  // Activates open their bank in the next cycle
  for (genvar p = 0; p < 2; p++) begin : g_open
    logic [LMC_BANK_IDX_W-1:0] index;
    logic [LMC_BANK_IDX_W-1:0] index_q;
    logic [LMC_ROW_W-1:0]      row_q;
    logic                      act_q;
    logic                      pre_q;

    assign index = lmc_bank_index(cfg.boot.merged ? '0 : sched_all_cmd.row[p].layer,
                                  sched_all_cmd.row[p].bank);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        act_q   <= 1'b0;
        pre_q   <= 1'b0;
        index_q <= '0;
        row_q   <= '0;
      end else begin
        act_q   <= sched_all_cmd.row[p].valid && (sched_all_cmd.row[p].op == LMC_ROW_ACT);
        pre_q   <= sched_all_cmd.row[p].valid && (sched_all_cmd.row[p].op == LMC_ROW_PRE);
        index_q <= index;
        row_q   <= sched_all_cmd.row[p].row;
      end
    end

    a_act_opens : assert property (
      act_q |-> bank_all_open[index_q] && (bank_all_open_row[index_q] == row_q)
    ) else $error("ACT on port %0d did not open its bank", p);

    a_pre_closes : assert property (pre_q |-> !bank_all_open[index_q])
      else $error("PRE on port %0d did not close its bank", p);
  end

  // Unused layers and banks are never ready
  logic [LMC_BANKS_MAX-1:0] bank_used;

  always_comb begin
    bank_used = '0;
    for (int unsigned l = 0; l < LAYERS_MAX; l++) begin
      for (int unsigned b = 0; b < BANKS_PER_LAYER; b++) begin
        if (cfg.boot.merged ? (l == 0) : (l < (1 << cfg.boot.layers_log2))) begin
          bank_used[l*LMC_BANKS_PER_LAYER+b] = 1'b1;
        end
      end
    end
  end

  // Compare with the layer set of the previous cycle, because readiness is
  // registered and lags a boot configuration write by one cycle
  logic [LMC_BANKS_MAX-1:0] bank_used_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_used_q <= '0;
    end else begin
      bank_used_q <= bank_used;
    end
  end

  a_unused_quiet : assert property (
    ((bank_sched_act_ok | bank_sched_pre_ok | bank_sched_rd_ok | bank_sched_wr_ok
      | bank_sched_refpb_ok) & ~(bank_used | bank_used_q)) == '0
  ) else $error("unused bank reported ready");

endmodule

bind lmc_bank_timing lmc_bank_timing_checker #(
  .LAYERS_MAX      (LAYERS_MAX),
  .BANKS_PER_LAYER (BANKS_PER_LAYER)
) u_lmc_bank_timing_checker (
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
