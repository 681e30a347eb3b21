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
    output logic             [ LMC_BANKS_MAX-1:0]       act_block_s0,
    output logic             [ LMC_BANKS_MAX-1:0]       pre_block_s0,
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

  // Mask a row command to one bank against the issue register
  function automatic logic row_mask(input logic [IDX_W-1:0] bank, input logic act);
    logic block;
    block = cmd_chan;
    for (int p = 0; p < 2; p++) begin
      logic same_layer;
      same_layer = cmd_row_bank[p][IDX_W-1:LMC_BANK_W] == bank[IDX_W-1:LMC_BANK_W];
      block |= (cmd_row_live[p] && (cmd_row_bank[p] == bank)) || (cmd_row_refab[p] && same_layer);
      block |= cmd_row_act[p] && act && same_layer;
    end
    block |= cmd_s1.col.valid && (cmd_col_bank == bank);
    return block;
  endfunction

  // Mask a column command to one bank against the issue register
  function automatic logic col_mask(input logic [IDX_W-1:0] bank);
    logic block;
    block = cmd_chan;
    for (int p = 0; p < 2; p++) begin
      block |= (cmd_row_live[p] && (cmd_row_bank[p] == bank)) ||
               (cmd_row_refab[p] && (cmd_row_bank[p][IDX_W-1:LMC_BANK_W] == bank[IDX_W-1:LMC_BANK_W]));
    end
    if (cmd_s1.col.valid) begin
      block |= (cmd_col_bank == bank) && cmd_s1.col.auto_pre;
      block |= cmd_col_all;
      block |= cmd_col_group && (bank[LMC_BANK_W-1:LMC_BA_W] == cmd_s1.col.bank[LMC_BANK_W-1:LMC_BA_W]);
      block |= !merged && (bank[IDX_W-1:LMC_BANK_W] == cmd_s1.col.layer);
    end
    return block;
  endfunction

  // Drop masked and issued entries, and columns picked in the other direction
  logic mode_same;

  assign mode_same = mode_write_s1 == mode_write_s0;

  always_comb begin
    for (int i = 0; i < RD_ENTRIES; i++) begin
      logic live;
      live              = queue_sched_rd_ent[i].valid &&
                          !(cmd_s1.col.valid && (cmd_s1.col_src == LMC_SRC_READ) &&
                            (cmd_s1.col_entry == LMC_WR_IDX_W'(i)));
      rd_row_cand_s0[i] = rd_stage_s1[i].row_cand && live && !row_mask(rd_stage_s1[i].bank, rd_stage_s1[i].act);
      rd_col_cand_s0[i] = rd_stage_s1[i].col_cand && live && !col_mask(rd_stage_s1[i].bank) && mode_same;
      rd_head_s0[i]     = rd_stage_s1[i].head && live && mode_same;
    end
    for (int i = 0; i < WR_ENTRIES; i++) begin
      logic live;
      live              = queue_sched_wr_ent[i].valid &&
                          !(cmd_s1.col.valid && (cmd_s1.col_src != LMC_SRC_READ) &&
                            (cmd_s1.col_entry == LMC_WR_IDX_W'(i)));
      wr_row_cand_s0[i] = wr_stage_s1[i].row_cand && live && !row_mask(wr_stage_s1[i].bank, wr_stage_s1[i].act);
      wr_col_cand_s0[i] = wr_stage_s1[i].col_cand && live && !col_mask(wr_stage_s1[i].bank) && mode_same;
      wr_head_s0[i]     = wr_stage_s1[i].head && live && mode_same;
    end
  end

  // Mask the fast-path read the same way
  assign fast_block_s0 = col_mask(fast_bank_s0);

  // Mask an ACT and a PRE to every bank, for refresh and the idle close
  always_comb begin
    for (int b = 0; b < LMC_BANKS_MAX; b++) begin
      act_block_s0[b] = row_mask(IDX_W'(b), 1'b1);
      pre_block_s0[b] = row_mask(IDX_W'(b), 1'b0);
    end
  end

endmodule
