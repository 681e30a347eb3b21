// Test plan cover points

module lmc_cover_top
  import lmc_pkg::*;
#(
  parameter int unsigned RD_ENTRIES = LMC_RD_ENTRIES,
  parameter int unsigned WR_ENTRIES = LMC_WR_ENTRIES
) (
  input logic                                    clk,
  input logic                                    rst_n,
  input logic                                    pclk,
  input logic                                    preset_n,
  input logic                                    core_rst_n,
  input logic                                    apb_rst_n,

  // Ports and unit wires of the top level
  // verilator lint_off UNUSEDSIGNAL
  // Cover points read only a few fields of these buses
  input lmc_cfg_t                                regs_all_cfg,
  input logic                                    phy_frame_start,
  input logic [LMC_LANES-1:0]                    phy_wr_valid,
  input logic [LMC_LANES-1:0]                    phy_rd_valid,
  input lmc_cmd_issue_t                          sched_all_cmd,
  input lmc_rd_cpl_t                             slot_all_cpl,
  input logic [6:0]                              queue_regs_rd_count,
  input logic [6:0]                              queue_regs_wr_count,
  input logic [LMC_LAYERS_MAX-1:0][4:0]          pwr_regs_debt,
  input lmc_commit_req_t                         regs_seq_commit,
  input logic                                    seq_regs_commit_apply,
  input logic                                    phy_rate_req,
  input logic                                    seq_regs_spare_done,
  input lmc_err_event_t                          slot_regs_err,
  input lmc_err_event_t                          queue_regs_err,
  input lmc_err_event_t                          scrub_regs_err,
  input logic [1:0]                              host_regs_decerr,
  input logic                                    axi_arvalid,
  input logic                                    axi_awvalid,
  input logic                                    axi_rvalid,
  input logic                                    axi_bvalid,
  input logic                                    apb_psel,
  // verilator lint_on UNUSEDSIGNAL

  // Queue internals, connected by the bind below
  input logic                                    queue_cover_merge,
  input logic                                    queue_cover_forward_partial
);

  localparam int unsigned SLOT_W = 32;

  // Count nothing before the first reset of each domain. The testbench starts
  // with flops at random values, so a pulse before that reset is not real.
  // verilator lint_off PROCASSINIT
  bit   core_reset_seen = 1'b0;
  bit   apb_reset_seen = 1'b0;
  // verilator lint_on PROCASSINIT
  logic core_live;
  logic apb_live;

  always @(negedge rst_n) begin
    core_reset_seen <= 1'b1;
  end

  always @(negedge preset_n) begin
    apb_reset_seen <= 1'b1;
  end

  assign core_live = core_reset_seen && core_rst_n;
  assign apb_live  = apb_reset_seen && apb_rst_n;

  // Decode the active configuration
  // verilator lint_off UNUSEDSIGNAL
  lmc_timing_t active_timing;
  // verilator lint_on UNUSEDSIGNAL
  logic [3:0]  layer_count;
  logic [2:0]  beat_count;
  logic        merged;

  assign active_timing = regs_all_cfg.timing[regs_all_cfg.timing_sel];
  assign layer_count   = 4'(1) << regs_all_cfg.boot.layers_log2;
  assign beat_count    = active_timing.half_rate ? 3'd2 : 3'd4;
  assign merged        = regs_all_cfg.boot.merged;

  // Count frame cycles
  logic [2:0] frame_cycle_q;

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      frame_cycle_q <= '0;
    end else if (phy_frame_start) begin
      frame_cycle_q <= 3'd1;
    end else begin
      frame_cycle_q <= frame_cycle_q + 3'd1;
    end
  end

  // Find the owner of every lane that carries a beat
  logic [2:0]                 frame_cycle;
  logic [LMC_LANES-1:0]       lane_used;
  logic [LMC_LANES-1:0]       lane_write;
  logic [LMC_LANES-1:0][2:0]  lane_owner;
  logic [LMC_LAYERS_MAX-1:0]  owner_indep;
  logic [LMC_LAYERS_MAX-1:0]  owner_merged;

  assign frame_cycle = phy_frame_start ? 3'd0 : frame_cycle_q;

  always_comb begin
    owner_indep  = '0;
    owner_merged = '0;
    for (int lane = 0; lane < LMC_LANES; lane++) begin
      lane_used[lane]  = (lane < beat_count) && (phy_wr_valid[lane] || phy_rd_valid[lane]);
      lane_write[lane] = phy_wr_valid[lane];
      lane_owner[lane] = 3'((5'(frame_cycle) * 5'(beat_count) + 5'(lane)) & 5'(layer_count - 4'd1));
      if (lane_used[lane]) begin
        owner_indep[lane_owner[lane]]  = !merged;
        owner_merged[lane_owner[lane]] = merged;
      end
    end
  end

  // Follow the bus direction slot by slot. Slots count on across frames, and
  // the last beat of each direction is kept to measure the gap.
  logic [SLOT_W-1:0] slot_base_q;
  logic              last_valid_q;
  logic              last_write_q;
  logic [SLOT_W-1:0] last_slot_q;
  logic [2:0]        last_owner_q;
  logic              last_valid_d;
  logic              last_write_d;
  logic [SLOT_W-1:0] last_slot_d;
  logic [2:0]        last_owner_d;
  logic              turn_read_write;
  logic              turn_write_read;
  logic              turn_read_write_tight;
  logic              turn_write_read_tight;
  logic              turn_read_write_last;
  logic              turn_write_read_last;

  always_comb begin
    last_valid_d          = last_valid_q;
    last_write_d          = last_write_q;
    last_slot_d           = last_slot_q;
    last_owner_d          = last_owner_q;
    turn_read_write       = 1'b0;
    turn_write_read       = 1'b0;
    turn_read_write_tight = 1'b0;
    turn_write_read_tight = 1'b0;
    turn_read_write_last  = 1'b0;
    turn_write_read_last  = 1'b0;
    for (int lane = 0; lane < LMC_LANES; lane++) begin
      if (lane_used[lane]) begin
        if (last_valid_d && (last_write_d != lane_write[lane])) begin
          if (lane_write[lane]) begin
            turn_read_write       = 1'b1;
            turn_read_write_tight |= (slot_base_q + SLOT_W'(lane) - last_slot_d - 1)
                                     == SLOT_W'(active_timing.gap_rw);
            turn_read_write_last  |= (4'(last_owner_d) == layer_count - 4'd1);
          end else begin
            turn_write_read       = 1'b1;
            turn_write_read_tight |= (slot_base_q + SLOT_W'(lane) - last_slot_d - 1)
                                     == SLOT_W'(active_timing.gap_wr);
            turn_write_read_last  |= (4'(last_owner_d) == layer_count - 4'd1);
          end
        end
        last_valid_d = 1'b1;
        last_write_d = lane_write[lane];
        last_slot_d  = slot_base_q + SLOT_W'(lane);
        last_owner_d = lane_owner[lane];
      end
    end
  end

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      slot_base_q  <= '0;
      last_valid_q <= 1'b0;
      last_write_q <= 1'b0;
      last_slot_q  <= '0;
      last_owner_q <= '0;
    end else begin
      slot_base_q  <= slot_base_q + SLOT_W'(beat_count);
      last_valid_q <= last_valid_d;
      last_write_q <= last_write_d;
      last_slot_q  <= last_slot_d;
      last_owner_q <= last_owner_d;
    end
  end

  // Count fill reads between their command and their completion
  logic [7:0] fills_in_flight_q;
  logic       fill_issue;
  logic       fill_done;

  assign fill_issue = sched_all_cmd.col.valid && (sched_all_cmd.col_src == LMC_SRC_FILL);
  assign fill_done  = slot_all_cpl.valid && (slot_all_cpl.tag.kind == LMC_RET_FILL);

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      fills_in_flight_q <= '0;
    end else if (fill_issue != fill_done) begin
      fills_in_flight_q <= fill_issue ? fills_in_flight_q + 8'd1 : fills_in_flight_q - 8'd1;
    end
  end

  // Decode refresh debt levels of the active layers
  logic [16:0] debt_level;

  always_comb begin
    debt_level = '0;
    for (int layer = 0; layer < LMC_LAYERS_MAX; layer++) begin
      if ((layer == 0) || (!merged && (4'(layer) < layer_count))) begin
        for (int level = -8; level <= 8; level++) begin
          if ($signed(pwr_regs_debt[layer]) == 5'(level)) begin
            debt_level[level+8] = 1'b1;
          end
        end
      end
    end
  end

  // Collect error events of every source
  logic [6:0] error_kind;

  always_comb begin
    error_kind = '0;
    if (slot_regs_err.valid) error_kind[slot_regs_err.kind] = 1'b1;
    if (queue_regs_err.valid) error_kind[queue_regs_err.kind] = 1'b1;
    if (scrub_regs_err.valid) error_kind[scrub_regs_err.kind] = 1'b1;
    error_kind[0] = host_regs_decerr != '0;
  end

  // Tell traffic in flight at a reset
  logic core_traffic;
  logic rate_change_q;

  assign core_traffic = (queue_regs_rd_count != '0) || (queue_regs_wr_count != '0) ||
                        axi_arvalid || axi_awvalid || axi_rvalid || axi_bvalid;

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      rate_change_q <= 1'b0;
    end else if (phy_rate_req) begin
      rate_change_q <= 1'b1;
    end else if (seq_regs_commit_apply) begin
      rate_change_q <= 1'b0;
    end
  end

  // Slot owners
  c_owner_indep_layer0: cover property (@(posedge clk) core_live && owner_indep[0]);
  c_owner_indep_layer1: cover property (@(posedge clk) core_live && owner_indep[1]);
  c_owner_indep_layer2: cover property (@(posedge clk) core_live && owner_indep[2]);
  c_owner_indep_layer3: cover property (@(posedge clk) core_live && owner_indep[3]);
  c_owner_indep_layer4: cover property (@(posedge clk) core_live && owner_indep[4]);
  c_owner_indep_layer5: cover property (@(posedge clk) core_live && owner_indep[5]);
  c_owner_indep_layer6: cover property (@(posedge clk) core_live && owner_indep[6]);
  c_owner_indep_layer7: cover property (@(posedge clk) core_live && owner_indep[7]);
  c_owner_merged_layer0: cover property (@(posedge clk) core_live && owner_merged[0]);
  c_owner_merged_layer1: cover property (@(posedge clk) core_live && owner_merged[1]);
  c_owner_merged_layer2: cover property (@(posedge clk) core_live && owner_merged[2]);
  c_owner_merged_layer3: cover property (@(posedge clk) core_live && owner_merged[3]);
  c_owner_merged_layer4: cover property (@(posedge clk) core_live && owner_merged[4]);
  c_owner_merged_layer5: cover property (@(posedge clk) core_live && owner_merged[5]);
  c_owner_merged_layer6: cover property (@(posedge clk) core_live && owner_merged[6]);
  c_owner_merged_layer7: cover property (@(posedge clk) core_live && owner_merged[7]);

  // Turnarounds
  c_turn_read_write: cover property (@(posedge clk) core_live && turn_read_write);
  c_turn_write_read: cover property (@(posedge clk) core_live && turn_write_read);
  c_turn_read_write_tight: cover property (@(posedge clk) core_live && turn_read_write_tight);
  c_turn_write_read_tight: cover property (@(posedge clk) core_live && turn_write_read_tight);
  c_turn_read_write_last_slot: cover property (@(posedge clk) core_live && turn_read_write_last);
  c_turn_write_read_last_slot: cover property (@(posedge clk) core_live && turn_write_read_last);

  // Queues
  c_queues_both_full: cover property (@(posedge clk)
      core_live && (32'(queue_regs_rd_count) == RD_ENTRIES) && (32'(queue_regs_wr_count) == WR_ENTRIES));
  c_forward_partial_write: cover property (@(posedge clk) core_live && queue_cover_forward_partial);
  c_merge_open_entry: cover property (@(posedge clk) core_live && queue_cover_merge);
  c_fill_during_drain: cover property (@(posedge clk)
      core_live && sched_all_cmd.col.valid && sched_all_cmd.col.write && (fills_in_flight_q != '0));

  // Refresh debt from -8 to +8
  c_debt_minus8: cover property (@(posedge clk) core_live && debt_level[0]);
  c_debt_minus7: cover property (@(posedge clk) core_live && debt_level[1]);
  c_debt_minus6: cover property (@(posedge clk) core_live && debt_level[2]);
  c_debt_minus5: cover property (@(posedge clk) core_live && debt_level[3]);
  c_debt_minus4: cover property (@(posedge clk) core_live && debt_level[4]);
  c_debt_minus3: cover property (@(posedge clk) core_live && debt_level[5]);
  c_debt_minus2: cover property (@(posedge clk) core_live && debt_level[6]);
  c_debt_minus1: cover property (@(posedge clk) core_live && debt_level[7]);
  c_debt_zero: cover property (@(posedge clk) core_live && debt_level[8]);
  c_debt_plus1: cover property (@(posedge clk) core_live && debt_level[9]);
  c_debt_plus2: cover property (@(posedge clk) core_live && debt_level[10]);
  c_debt_plus3: cover property (@(posedge clk) core_live && debt_level[11]);
  c_debt_plus4: cover property (@(posedge clk) core_live && debt_level[12]);
  c_debt_plus5: cover property (@(posedge clk) core_live && debt_level[13]);
  c_debt_plus6: cover property (@(posedge clk) core_live && debt_level[14]);
  c_debt_plus7: cover property (@(posedge clk) core_live && debt_level[15]);
  c_debt_plus8: cover property (@(posedge clk) core_live && debt_level[16]);

  // Commit kinds
  c_commit_fields: cover property (@(posedge clk)
      core_live && seq_regs_commit_apply && !regs_seq_commit.map_change && !regs_seq_commit.switch_set);
  c_commit_address_map: cover property (@(posedge clk)
      core_live && seq_regs_commit_apply && regs_seq_commit.map_change);
  c_commit_timing_switch: cover property (@(posedge clk)
      core_live && seq_regs_commit_apply && regs_seq_commit.switch_set && !rate_change_q);
  c_commit_rate_switch: cover property (@(posedge clk)
      core_live && seq_regs_commit_apply && regs_seq_commit.switch_set && rate_change_q);
  c_commit_spare_swap: cover property (@(posedge clk) core_live && seq_regs_spare_done);

  // Error kinds
  c_error_decerr: cover property (@(posedge clk) core_live && error_kind[0]);
  c_error_ce: cover property (@(posedge clk) core_live && error_kind[LMC_ERR_CE]);
  c_error_ue: cover property (@(posedge clk) core_live && error_kind[LMC_ERR_UE]);
  c_error_phy: cover property (@(posedge clk) core_live && error_kind[LMC_ERR_PHY]);
  c_error_poison: cover property (@(posedge clk) core_live && error_kind[LMC_ERR_POISON]);
  c_error_scrub_ce: cover property (@(posedge clk) core_live && error_kind[LMC_ERR_SCRUB_CE]);
  c_error_scrub_ue: cover property (@(posedge clk) core_live && error_kind[LMC_ERR_SCRUB_UE]);

  // Resets in mid-traffic
  c_reset_core_traffic: cover property (@(posedge clk) $fell(rst_n) && $past(core_live && core_traffic));
  c_reset_core_commit_pending: cover property (@(posedge clk)
      $fell(rst_n) && $past(core_live && regs_seq_commit.valid));
  c_reset_apb_transfer: cover property (@(posedge pclk) $fell(preset_n) && $past(apb_live && apb_psel));
  c_reset_apb_core_traffic: cover property (@(posedge pclk)
      $fell(preset_n) && $past(apb_live) && core_live && core_traffic);

endmodule

bind lmc_top lmc_cover_top #(
  .RD_ENTRIES (RD_ENTRIES),
  .WR_ENTRIES (WR_ENTRIES)
) u_cover (
  .*,
  .queue_cover_merge           (u_cmd_queue.enq_wr_merge),
  .queue_cover_forward_partial (u_cmd_queue.rd_alloc_valid && u_cmd_queue.rd_alloc_fwd
                                && !u_cmd_queue.rd_alloc_src_ready)
);
