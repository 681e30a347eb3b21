// Scheduler candidacy for one queue

module lmc_sched_cand
  import lmc_pkg::*;
#(
    parameter int unsigned ENTRIES     = 64,
    parameter bit          WRITE_QUEUE = 1'b0
) (
    input  logic                                                    clk,
    input  logic                                                    rst_n,
    input  lmc_sched_ent_t [       ENTRIES-1:0]                     queue_sched_ent,
    input  logic           [       ENTRIES-1:0]                     queue_sched_due,
    input  logic                                                    mode_write_s0,
    input  logic                                                    merged,
    input  logic                                                    eight_layers,
    input  logic           [ LMC_BANKS_MAX-1:0]                     col_ready_s0,
    input  logic           [LMC_LAYERS_MAX-1:0]                     slot_ok_s0,
    input  lmc_ref_req_t   [LMC_LAYERS_MAX-1:0]                     ref_live_s0,
    input  logic                                                    ref_all_bank,
    input  logic           [LMC_LAYERS_MAX-1:0]                     ref_serve_s0,
    input  logic           [LMC_LAYERS_MAX-1:0]                     ref_rise_s0,
    input  logic           [LMC_LAYERS_MAX-1:0]                     ref_join_s0,
    input  logic           [ LMC_BANKS_MAX-1:0]                     ref_block_s0,
    output logic           [       ENTRIES-1:0][LMC_BANK_IDX_W-1:0] bank_s0,
    output logic           [       ENTRIES-1:0]                     read_type_s0,
    output logic           [       ENTRIES-1:0]                     write_type_s0,
    output logic           [       ENTRIES-1:0]                     dir_valid_s0,
    output logic           [       ENTRIES-1:0]                     hit_s0,
    output logic           [       ENTRIES-1:0]                     conflict_s0,
    output logic           [       ENTRIES-1:0]                     urgent_s0,
    output logic           [       ENTRIES-1:0]                     qos_s0,
    output logic           [       ENTRIES-1:0]                     odd_port_s0,
    output logic           [       ENTRIES-1:0]                     row_need_s0,
    output logic           [       ENTRIES-1:0]                     col_need_s0,
    output logic           [       ENTRIES-1:0]                     col_cand_s0,
    output logic           [       ENTRIES-1:0]                     ref_blocked_s0,
    output logic           [LMC_LAYERS_MAX-1:0]                     ref_queued_s0,
    output logic           [LMC_LAYERS_MAX-1:0]                     ref_due_s0,
    output logic           [LMC_LAYERS_MAX-1:0]                     ref_joined_s0
);

  logic [ENTRIES-1:0][LMC_LAYER_W-1:0] layer;
  logic [ENTRIES-1:0]                  closed;
  logic [ENTRIES-1:0]                  target;
  logic [ENTRIES-1:0]                  forced_target;
  logic [ENTRIES-1:0]                  serve_block;
  logic [ENTRIES-1:0]                  slot_ok;
  logic [ENTRIES-1:0]                  col_ready;

  // Decode bank, layer and type. Merged entries carry layer 0 in their bank index, so no mask is needed.
  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      bank_s0[i] = queue_sched_ent[i].bank;
      layer[i] = bank_s0[i][LMC_BANK_IDX_W-1:LMC_BANK_W];
      read_type_s0[i] = queue_sched_ent[i].valid && (!WRITE_QUEUE || queue_sched_ent[i].fill);
      write_type_s0[i] = queue_sched_ent[i].valid && WRITE_QUEUE && !queue_sched_ent[i].fill;
      dir_valid_s0[i] = mode_write_s0 ? write_type_s0[i] : read_type_s0[i];
      hit_s0[i] = queue_sched_ent[i].valid && (queue_sched_ent[i].row_state == LMC_ROWST_HIT);
      conflict_s0[i]   = queue_sched_ent[i].valid &&
                         (queue_sched_ent[i].row_state == LMC_ROWST_CONFLICT);
      closed[i] = queue_sched_ent[i].valid && (queue_sched_ent[i].row_state == LMC_ROWST_CLOSED);
      qos_s0[i] = queue_sched_ent[i].qos_high;
      odd_port_s0[i] = !merged && layer[i][0];
    end
  end

  // Match the refresh target of the entry layer
  logic [ENTRIES-1:0] valid_q;
  logic [ENTRIES-1:0] snap_q;
  logic [ENTRIES-1:0] snap;
  logic [ENTRIES-1:0] snap_join;

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      target[i]        = ref_live_s0[layer[i]].valid &&
                         (ref_all_bank || (ref_live_s0[layer[i]].bank == bank_s0[i][LMC_BANK_W-1:0]));
      forced_target[i] = target[i] && ref_live_s0[layer[i]].forced;
      snap_join[i]     = forced_target[i] && queue_sched_ent[i].valid && !valid_q[i] && ref_join_s0[layer[i]];
      snap[i]          = forced_target[i] && (snap_q[i] || ref_rise_s0[layer[i]]);
      urgent_s0[i]     = queue_sched_ent[i].past_cap || (queue_sched_due[i] && snap[i]);
    end
  end

  // Keep the snapshot of a forced refresh, which takes the entries present when it is forced and the one
  // request then in the address-map register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      snap_q  <= '0;
    end else begin
      for (int i = 0; i < ENTRIES; i++) begin
        valid_q[i] <= queue_sched_ent[i].valid;
        snap_q[i]  <= queue_sched_ent[i].valid && (snap[i] || snap_join[i]);
      end
    end
  end

  // Sum queued requests, and due requests of the snapshot, per refresh target
  always_comb begin
    for (int l = 0; l < LMC_LAYERS_MAX; l++) begin
      ref_queued_s0[l] = 1'b0;
      ref_due_s0[l]    = 1'b0;
      ref_joined_s0[l] = 1'b0;
      for (int i = 0; i < ENTRIES; i++) begin
        if (queue_sched_ent[i].valid && target[i] && (layer[i] == LMC_LAYER_W'(l))) begin
          ref_queued_s0[l] = 1'b1;
          if (snap[i] && (queue_sched_due[i] || queue_sched_ent[i].past_cap)) begin
            ref_due_s0[l] = 1'b1;
          end
        end
        if (snap_join[i] && (layer[i] == LMC_LAYER_W'(l))) begin
          ref_joined_s0[l] = 1'b1;
        end
      end
    end
  end

  // Look up readiness by bank index
  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      col_ready[i] = col_ready_s0[bank_s0[i]];
      ref_blocked_s0[i] = ref_block_s0[bank_s0[i]];
      slot_ok[i]   = merged ? slot_ok_s0[{2'b00, eight_layers && queue_sched_ent[i].col[0]}] : slot_ok_s0[layer[i]];
    end
  end

  // Form the terms that need no bank lookup, and the column candidates of the fast path
  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      serve_block[i] = forced_target[i] && ref_serve_s0[layer[i]] && !urgent_s0[i];
      row_need_s0[i] = dir_valid_s0[i] && ((closed[i] && !serve_block[i]) || conflict_s0[i]);
      col_need_s0[i] = dir_valid_s0[i] && hit_s0[i] && slot_ok[i];
      col_cand_s0[i] = col_need_s0[i] && col_ready[i];
    end
  end

endmodule
