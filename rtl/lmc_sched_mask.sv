// Scheduler stage-2 masks

module lmc_sched_mask
  import lmc_pkg::*;
  import lmc_sched_pkg::*;
#(
    parameter int unsigned RD_ENTRIES = 64,
    parameter int unsigned WR_ENTRIES = 64
) (
    input  logic                                        merged,
    input  logic                                        col_all_s1,
    input  logic                                        col_group_s1,
    input  lmc_cmd_issue_t                              cmd_s1,
    input  logic                                        mode_write_s1,
    input  logic                                        mode_write_s0,
    input  lmc_sched_ent_t   [RD_ENTRIES-1:0]           queue_sched_rd_ent,
    input  lmc_sched_ent_t   [WR_ENTRIES-1:0]           queue_sched_wr_ent,
    input  lmc_sched_stage_t [RD_ENTRIES-1:0]           rd_stage_s1,
    input  lmc_sched_stage_t [WR_ENTRIES-1:0]           wr_stage_s1,
    input  logic             [LMC_BANK_IDX_W-1:0]       fast_bank_s0,
    output logic             [RD_ENTRIES-1:0]           rd_row_cand_s0,
    output logic             [RD_ENTRIES-1:0]           rd_col_cand_s0,
    output logic             [RD_ENTRIES-1:0]           rd_head_s0,
    output logic             [WR_ENTRIES-1:0]           wr_row_cand_s0,
    output logic             [WR_ENTRIES-1:0]           wr_col_cand_s0,
    output logic             [WR_ENTRIES-1:0]           wr_head_s0,
    output logic                                        fast_block_s0
);

  localparam int unsigned IDX_W = LMC_BANK_IDX_W;

  // Decode the scopes of the issue register once
  logic [1:0]            cmd_row_live;
  logic [1:0]            cmd_row_act;
  logic [1:0]            cmd_row_refab;
  logic [1:0][IDX_W-1:0] cmd_row_bank;
  logic [IDX_W-1:0]      cmd_col_bank;
  logic                  cmd_chan;
  logic                  cmd_col_all;
  logic                  cmd_col_group;

  always_comb begin
    cmd_chan = 1'b0;
    for (int p = 0; p < 2; p++) begin
      cmd_row_live[p]  = 1'b0;
      cmd_row_act[p]   = 1'b0;
      cmd_row_refab[p] = 1'b0;
      cmd_row_bank[p]  = {merged ? 3'b000 : cmd_s1.row[p].layer, cmd_s1.row[p].bank};
      if (cmd_s1.row[p].valid) begin
        unique case (cmd_s1.row[p].op)
          LMC_ROW_ACT, LMC_ROW_REFPB: begin
            cmd_row_live[p] = 1'b1;
            cmd_row_act[p]  = 1'b1;
          end
          LMC_ROW_PRE: cmd_row_live[p] = 1'b1;
          LMC_ROW_REFAB: begin
            cmd_row_refab[p] = !cmd_s1.row[p].all_layers;
            cmd_chan |= cmd_s1.row[p].all_layers;
          end
          default: cmd_chan = 1'b1;
        endcase
      end
    end
    cmd_col_bank  = {merged ? 3'b000 : cmd_s1.col.layer, cmd_s1.col.bank};
    cmd_col_all   = cmd_s1.col.valid && ((cmd_s1.col.write != mode_write_s1) || col_all_s1);
    cmd_col_group = cmd_s1.col.valid && col_group_s1;
  end

  // Mask one entry against the issue register, as {row, column}
  function automatic logic [1:0] issue_mask(input logic [IDX_W-1:0] bank, input logic act);
    logic row_block;
    logic col_block;
    row_block = cmd_chan;
    col_block = cmd_chan;
    for (int p = 0; p < 2; p++) begin
      logic same_layer;
      same_layer = cmd_row_bank[p][IDX_W-1:LMC_BANK_W] == bank[IDX_W-1:LMC_BANK_W];
      if ((cmd_row_live[p] && (cmd_row_bank[p] == bank)) || (cmd_row_refab[p] && same_layer)) begin
        row_block = 1'b1;
        col_block = 1'b1;
      end
      if (cmd_row_act[p] && act && same_layer) begin
        row_block = 1'b1;
      end
    end
    if (cmd_s1.col.valid) begin
      if (cmd_col_bank == bank) begin
        row_block = 1'b1;
        col_block |= cmd_s1.col.auto_pre;
      end
      col_block |= cmd_col_all;
      col_block |= cmd_col_group &&
                   (bank[LMC_BANK_W-1:LMC_BA_W] == cmd_s1.col.bank[LMC_BANK_W-1:LMC_BA_W]);
      col_block |= !merged && (bank[IDX_W-1:LMC_BANK_W] == cmd_s1.col.layer);
    end
    return {row_block, col_block};
  endfunction

  // Drop masked and issued entries, and columns picked in the other direction
  logic mode_same;

  assign mode_same = mode_write_s1 == mode_write_s0;

  always_comb begin
    for (int i = 0; i < RD_ENTRIES; i++) begin
      logic [1:0] block;
      logic       live;
      block             = issue_mask(rd_stage_s1[i].bank, rd_stage_s1[i].act);
      live              = queue_sched_rd_ent[i].valid &&
                          !(cmd_s1.col.valid && (cmd_s1.col_src == LMC_SRC_READ) &&
                            (cmd_s1.col_entry == LMC_WR_IDX_W'(i)));
      rd_row_cand_s0[i] = rd_stage_s1[i].row_cand && live && !block[1];
      rd_col_cand_s0[i] = rd_stage_s1[i].col_cand && live && !block[0] && mode_same;
      rd_head_s0[i]     = rd_stage_s1[i].head && live && mode_same;
    end
    for (int i = 0; i < WR_ENTRIES; i++) begin
      logic [1:0] block;
      logic       live;
      block             = issue_mask(wr_stage_s1[i].bank, wr_stage_s1[i].act);
      live              = queue_sched_wr_ent[i].valid &&
                          !(cmd_s1.col.valid && (cmd_s1.col_src != LMC_SRC_READ) &&
                            (cmd_s1.col_entry == LMC_WR_IDX_W'(i)));
      wr_row_cand_s0[i] = wr_stage_s1[i].row_cand && live && !block[1];
      wr_col_cand_s0[i] = wr_stage_s1[i].col_cand && live && !block[0] && mode_same;
      wr_head_s0[i]     = wr_stage_s1[i].head && live && mode_same;
    end
  end

  // Mask the fast-path read the same way
  logic [1:0] fast_mask;

  assign fast_mask     = issue_mask(fast_bank_s0, 1'b0);
  assign fast_block_s0 = fast_mask[0];

endmodule
