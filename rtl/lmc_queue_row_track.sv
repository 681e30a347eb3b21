// Queue entry row state

module lmc_queue_row_track
  import lmc_pkg::*;
#(
    parameter int unsigned ENTRIES = 64
) (
    input  logic                                                    clk,
    input  logic                                                    rst_n,
    input  logic                                                    cfg_merged,
    input  logic           [       ENTRIES-1:0]                     load,
    input  lmc_row_state_e                                          load_state,
    input  logic           [LMC_BANK_IDX_W-1:0]                     load_bank,
    input  logic           [     LMC_ROW_W-1:0]                     load_row,
    input  logic           [       ENTRIES-1:0][LMC_BANK_IDX_W-1:0] entry_bank,
    input  logic           [       ENTRIES-1:0][     LMC_ROW_W-1:0] entry_row,
    // verilator lint_off UNUSEDSIGNAL
    // The column source and entry do not change a row
    input  lmc_cmd_issue_t                                          sched_all_cmd,
    // verilator lint_on UNUSEDSIGNAL
    output lmc_row_state_e [       ENTRIES-1:0]                     row_state
);

  localparam int unsigned PORTS = 2;

  logic           [         PORTS-1:0]                     port_act;
  logic           [         PORTS-1:0]                     port_close_bank;
  logic           [         PORTS-1:0]                     port_close_layer;
  logic           [         PORTS-1:0][LMC_BANK_IDX_W-1:0] port_bank;
  logic           [         PORTS-1:0]                     port_all_layers;
  logic                                                    col_close;
  logic           [LMC_BANK_IDX_W-1:0]                     col_bank;
  logic                                                    update_enable;
  lmc_row_state_e [       ENTRIES-1:0]                     row_state_next;
  lmc_row_state_e                                          load_state_next;

  // Decode the row commands of this cycle
  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      lmc_row_op_e op;
      logic        valid;
      op = sched_all_cmd.row[port].op;
      valid = sched_all_cmd.row[port].valid;
      port_act[port] = valid && (op == LMC_ROW_ACT);
      port_close_bank[port] = valid && ((op == LMC_ROW_PRE) || (op == LMC_ROW_REFPB));
      port_close_layer[port] = valid && ((op == LMC_ROW_PREA) || (op == LMC_ROW_REFAB));
      port_all_layers[port] = sched_all_cmd.row[port].all_layers || cfg_merged;
      port_bank[port] = lmc_bank_index(cfg_merged ? '0 : sched_all_cmd.row[port].layer,
                                       sched_all_cmd.row[port].bank);
    end
  end

  assign col_close = sched_all_cmd.col.valid && sched_all_cmd.col.auto_pre;
  assign col_bank = lmc_bank_index(
      cfg_merged ? '0 : sched_all_cmd.col.layer, sched_all_cmd.col.bank
  );

  // Apply this cycle's commands to a state. A precharge and an activate of
  // one bank never share a cycle, so the activate simply takes precedence.
  function automatic lmc_row_state_e apply_commands(
      lmc_row_state_e state_in, logic [LMC_BANK_IDX_W-1:0] bank, logic [LMC_ROW_W-1:0] row);
    lmc_row_state_e state;
    state = state_in;
    if (col_close && (col_bank == bank)) begin
      state = LMC_ROWST_CLOSED;
    end
    for (int port = 0; port < PORTS; port++) begin
      if (port_close_bank[port] && (port_bank[port] == bank)) begin
        state = LMC_ROWST_CLOSED;
      end
      if (port_close_layer[port] &&
          (port_all_layers[port] || (port_bank[port][LMC_BANK_IDX_W-1:LMC_BANK_W] ==
                                     bank[LMC_BANK_IDX_W-1:LMC_BANK_W]))) begin
        state = LMC_ROWST_CLOSED;
      end
    end
    for (int port = 0; port < PORTS; port++) begin
      if (port_act[port] && (port_bank[port] == bank)) begin
        state = (sched_all_cmd.row[port].row == row) ? LMC_ROWST_HIT : LMC_ROWST_CONFLICT;
      end
    end
    return state;
  endfunction

  // The one entry loaded this cycle shares a single update
  assign load_state_next = apply_commands(load_state, load_bank, load_row);

  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      row_state_next[entry] = load[entry] ? load_state_next :
          apply_commands(row_state[entry], entry_bank[entry], entry_row[entry]);
    end
  end

  assign update_enable = (load != '0) || col_close || (port_act != '0) ||
                         (port_close_bank != '0) || (port_close_layer != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_state <= {ENTRIES{LMC_ROWST_CLOSED}};
    end else if (update_enable) begin
      row_state <= row_state_next;
    end
  end

endmodule
