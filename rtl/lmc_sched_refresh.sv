// Scheduler refresh issue

module lmc_sched_refresh
  import lmc_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  lmc_ref_req_t [LMC_LAYERS_MAX-1:0] ref_sched_req,
    input  logic         [LMC_LAYERS_MAX-1:0] layer_active,
    input  logic                              merged,
    input  logic                              all_bank,
    input  logic         [               9:0] serve_limit,
    input  logic         [LMC_LAYERS_MAX-1:0] ref_queued_s0,
    input  logic         [LMC_LAYERS_MAX-1:0] ref_due_s0,
    input  logic                              quiesce_s0,
    input  logic                              maint_pending_s0,
    input  logic                              cmd_empty_s1,
    input  logic         [LMC_LAYERS_MAX-1:0] ref_issued_s1,
    input  logic         [ LMC_BANKS_MAX-1:0] bank_all_open,
    input  logic         [ LMC_BANKS_MAX-1:0] bank_sched_pre_ok,
    input  logic         [ LMC_BANKS_MAX-1:0] bank_sched_refpb_ok,
    input  logic         [LMC_LAYERS_MAX-1:0] bank_sched_refab_ok,
    input  logic                              chan_refab_ok,
    input  logic         [ LMC_BANKS_MAX-1:0] act_block_s0,
    input  logic         [ LMC_BANKS_MAX-1:0] pre_block_s0,
    output lmc_ref_req_t [LMC_LAYERS_MAX-1:0] ref_live_s0,
    output logic         [LMC_LAYERS_MAX-1:0] ref_serve_s0,
    output logic         [LMC_LAYERS_MAX-1:0] ref_close_now_s0,
    output logic         [ LMC_BANKS_MAX-1:0] ref_close_next_s0,
    output logic         [ LMC_BANKS_MAX-1:0] ref_block_s0,
    output lmc_row_cmd_t [               1:0] forced_cmd_s0,
    output lmc_row_cmd_t [               1:0] polite_cmd_s0,
    output logic         [               1:0] forced_chan_s0,
    output logic         [               1:0] polite_chan_s0
);

  localparam int unsigned BPL = LMC_BANKS_PER_LAYER;

  logic         [LMC_LAYERS_MAX-1:0][    9:0] serve_count_q;
  logic         [LMC_LAYERS_MAX-1:0][BPL-1:0] target;
  logic         [LMC_LAYERS_MAX-1:0][BPL-1:0] held;
  logic         [LMC_LAYERS_MAX-1:0][BPL-1:0] open_target;
  logic         [LMC_LAYERS_MAX-1:0][BPL-1:0] pre_can;
  logic         [LMC_LAYERS_MAX-1:0][BPL-1:0] layer_busy;
  logic         [LMC_LAYERS_MAX-1:0]          forced;
  logic         [LMC_LAYERS_MAX-1:0]          close;
  logic         [LMC_LAYERS_MAX-1:0]          polite;
  logic         [LMC_LAYERS_MAX-1:0]          ref_go;
  logic         [LMC_LAYERS_MAX-1:0]          action_ok;
  logic         [LMC_LAYERS_MAX-1:0]          action_chan;
  lmc_row_cmd_t [LMC_LAYERS_MAX-1:0]          action_cmd;

  // Mask requests of absent layers
  always_comb begin
    for (int l = 0; l < LMC_LAYERS_MAX; l++) begin
      ref_live_s0[l]       = ref_sched_req[l];
      ref_live_s0[l].valid = ref_sched_req[l].valid && layer_active[l];
      forced[l]            = ref_live_s0[l].valid && ref_sched_req[l].forced;
    end
  end

  // Space the polite refreshes of a layer by one refresh time. Back-to-back polite refreshes would move the bank
  // pointer faster than requests to the new pointer bank reach the queue, and those requests would all wait out
  // a refresh on one layer.
  logic [LMC_LAYERS_MAX-1:0][9:0] polite_gap_q;
  logic [                  9:0] polite_gap_load;
  logic [LMC_LAYERS_MAX-1:0][LMC_BANK_W-1:0] busy_bank_q;

  assign polite_gap_load = (serve_limit > 10'd2) ? serve_limit - 10'd2 : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      polite_gap_q <= '0;
      busy_bank_q  <= '0;
    end else begin
      for (int l = 0; l < LMC_LAYERS_MAX; l++) begin
        if (ref_issued_s1[l]) begin
          polite_gap_q[l] <= polite_gap_load;
          busy_bank_q[l]  <= ref_live_s0[l].bank;
        end else if (polite_gap_q[l] != '0) begin
          polite_gap_q[l] <= polite_gap_q[l] - 10'd1;
        end
      end
    end
  end

  // Serve due requests first, for at most serve_limit cycles of a forced request that may serve
  always_comb begin
    for (int l = 0; l < LMC_LAYERS_MAX; l++) begin
      ref_serve_s0[l] = forced[l] && ref_sched_req[l].serve && ref_due_s0[l] && (serve_count_q[l] < serve_limit) &&
                        !quiesce_s0;
      close[l] = forced[l] && !ref_serve_s0[l];
      polite[l]       = ref_live_s0[l].valid && !ref_sched_req[l].forced && !ref_queued_s0[l] &&
                        !quiesce_s0 && (polite_gap_q[l] == '0);
    end
  end

  // Register the closing phase with its request, so that stage 1 and stage 2 see one decision. A request that
  // changes meanwhile is not closed until stage 1 has seen it.
  lmc_ref_req_t [LMC_LAYERS_MAX-1:0] ref_req_q;
  logic         [LMC_LAYERS_MAX-1:0] close_q;
  logic         [LMC_LAYERS_MAX-1:0] close_now;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_req_q <= '0;
      close_q   <= '0;
    end else begin
      ref_req_q <= ref_live_s0;
      close_q   <= close;
    end
  end

  always_comb begin
    for (int l = 0; l < LMC_LAYERS_MAX; l++) begin
      close_now[l] = close_q[l] && (ref_live_s0[l].valid == ref_req_q[l].valid) &&
                     (ref_live_s0[l].forced == ref_req_q[l].forced) && (ref_live_s0[l].bank == ref_req_q[l].bank);
    end
  end

  assign ref_close_now_s0 = close_now;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      serve_count_q <= '0;
    end else begin
      for (int l = 0; l < LMC_LAYERS_MAX; l++) begin
        if (!forced[l]) begin
          serve_count_q[l] <= '0;
        end else if (serve_count_q[l] != '1) begin
          serve_count_q[l] <= serve_count_q[l] + 10'd1;
        end
      end
    end
  end

  // Find the banks each refresh must close. While the bank closes at a debt that keeps the layer forced after its
  // refresh, the bank after it gets no new row or column command either, so that no write recovery is left there
  // when the pointer reaches it.
  always_comb begin
    for (int l = 0; l < LMC_LAYERS_MAX; l++) begin
      target[l] = all_bank ? '1 : (BPL'(1) << ref_live_s0[l].bank);
      held[l] = (close[l] && ref_sched_req[l].hold_next && !all_bank) ?
          (BPL'(1) << lmc_ref_next_bank(ref_live_s0[l].bank)) : '0;
      for (int b = 0; b < BPL; b++) begin
        open_target[l][b] = bank_all_open[l*BPL+b] && target[l][b];
        pre_can[l][b] = open_target[l][b] && bank_sched_pre_ok[l*BPL+b] && !pre_block_s0[l*BPL+b];
        layer_busy[l][b] = act_block_s0[l*BPL+b] || pre_block_s0[l*BPL+b];
        ref_close_next_s0[l*BPL+b] = (close[l] && target[l][b]) || held[l][b];
        ref_block_s0[l*BPL+b] = (close[l] && target[l][b]) || held[l][b] ||
                                ((polite_gap_q[l] != '0) && (all_bank || (busy_bank_q[l] == LMC_BANK_W'(b))));
      end
    end
  end

  // Build the next refresh step of every layer
  always_comb begin
    for (int l = 0; l < LMC_LAYERS_MAX; l++) begin
      logic [LMC_BANK_IDX_W-1:0] ref_bank;
      ref_bank = {LMC_LAYER_W'(l), ref_live_s0[l].bank};

      if (!all_bank) begin
        ref_go[l] = bank_sched_refpb_ok[ref_bank] && !act_block_s0[ref_bank] && !pre_block_s0[ref_bank];
      end else if (merged) begin
        ref_go[l] = chan_refab_ok && cmd_empty_s1;
      end else begin
        ref_go[l] = bank_sched_refab_ok[l] && !(|layer_busy[l]);
      end

      action_cmd[l]            = '0;
      action_cmd[l].all_layers = merged;
      action_cmd[l].layer      = merged ? '0 : LMC_LAYER_W'(l);
      action_chan[l]           = 1'b0;
      if (|open_target[l]) begin
        action_ok[l]     = |pre_can[l];
        action_cmd[l].op = LMC_ROW_PRE;
        for (int b = BPL - 1; b >= 0; b--) begin
          if (pre_can[l][b]) begin
            action_cmd[l].bank = LMC_BANK_W'(b);
          end
        end
      end else begin
        action_ok[l]       = ref_go[l];
        action_cmd[l].op   = all_bank ? LMC_ROW_REFAB : LMC_ROW_REFPB;
        action_cmd[l].bank = all_bank ? '0 : ref_live_s0[l].bank;
        action_chan[l]     = merged && all_bank;
      end
      action_cmd[l].valid = action_ok[l] && !maint_pending_s0;
    end
  end

  // Pick one forced and one polite step per row port
  always_comb begin
    forced_cmd_s0  = '0;
    polite_cmd_s0  = '0;
    forced_chan_s0 = '0;
    polite_chan_s0 = '0;
    for (int l = LMC_LAYERS_MAX - 1; l >= 0; l--) begin
      logic port;
      port = !merged && l[0];
      if (close_now[l] && action_cmd[l].valid) begin
        forced_cmd_s0[port]  = action_cmd[l];
        forced_chan_s0[port] = action_chan[l];
      end
      if (polite[l] && action_cmd[l].valid) begin
        polite_cmd_s0[port]  = action_cmd[l];
        polite_chan_s0[port] = action_chan[l];
      end
    end
  end

endmodule
