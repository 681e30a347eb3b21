// Bank progress proof harness

module lmc_sched_progress_formal
  import lmc_pkg::*;
#(
  parameter int unsigned RD_ENTRIES = 2,
  parameter int unsigned WR_ENTRIES = 2,
  parameter int unsigned READY_GAP  = 3
) (
  input logic                                           clk,
  input logic                                           rst_n,
  input lmc_cfg_t                                       cfg,
  input lmc_sched_ent_t [RD_ENTRIES-1:0]                queue_sched_rd_ent,
  input lmc_sched_ent_t [WR_ENTRIES-1:0]                queue_sched_wr_ent,
  input logic           [RD_ENTRIES-1:0][RD_ENTRIES-1:0] queue_sched_rd_older,
  input logic           [WR_ENTRIES-1:0][WR_ENTRIES-1:0] queue_sched_wr_older,
  input logic           [RD_ENTRIES-1:0][RD_ENTRIES-1:0] queue_sched_rd_same,
  input logic           [WR_ENTRIES-1:0][WR_ENTRIES-1:0] queue_sched_wr_same,
  input logic           [RD_ENTRIES-1:0][WR_ENTRIES-1:0] queue_sched_rw_same,
  input logic           [6:0]                           queue_sched_rd_count,
  input logic           [6:0]                           queue_sched_wr_count,
  input logic           [$clog2(RD_ENTRIES)-1:0]        queue_sched_rd_free,
  input lmc_req_t                                       map_queue_req,
  input logic                                           map_queue_valid,
  input logic                                           queue_map_rd_ready,
  input logic           [RD_ENTRIES-1:0]                queue_sched_rd_due,
  input logic           [WR_ENTRIES-1:0]                queue_sched_wr_due,
  input logic           [LMC_BANKS_MAX-1:0]             bank_sched_act_ok,
  input logic           [LMC_BANKS_MAX-1:0]             bank_sched_pre_ok,
  input logic           [LMC_BANKS_MAX-1:0]             bank_sched_rd_ok,
  input logic           [LMC_BANKS_MAX-1:0]             bank_sched_wr_ok,
  input logic           [LMC_BANKS_MAX-1:0]             bank_sched_refpb_ok,
  input logic           [LMC_LAYERS_MAX-1:0]            bank_sched_refab_ok,
  input logic           [15:0]                          bank_sched_chan_ok,
  input logic           [LMC_BANKS_MAX-1:0]             bank_all_open,
  input logic [LMC_BANKS_MAX-1:0][LMC_ROW_W-1:0]        bank_all_open_row,
  input logic                                           bank_all_closed,
  input logic           [LMC_LAYERS_MAX-1:0]            slot_sched_rd_ok,
  input logic           [LMC_LAYERS_MAX-1:0]            slot_sched_wr_ok,
  input lmc_ref_req_t   [LMC_LAYERS_MAX-1:0]            ref_sched_req,
  input lmc_row_cmd_t                                   pwr_sched_cmd,
  input logic                                           pwr_sched_yield,
  input logic                                           bank_sched_powerdown,
  input logic                                           host_sched_wake,
  input lmc_row_cmd_t                                   seq_sched_cmd,
  input lmc_row_cmd_t                                   init_sched_cmd,
  input logic                                           seq_sched_quiesce,
  input logic                                           init_sched_quiesce,
  input logic                                           pwr_sched_quiesce
);

  localparam int unsigned BANKS = 4;
  localparam int unsigned IDX_W = LMC_BANK_IDX_W;
  localparam int unsigned WAIT_W = $clog2(READY_GAP + 3);

  // Keep every bank index, address and command inside two layers of two
  // banks, layer 0 when merged. The free inputs are narrowed here rather than
  // by assumptions, so that the logic of absent banks folds to constants.
  localparam logic [LMC_BANKS_MAX-1:0] BANK_MASK = LMC_BANKS_MAX'(
      (1 << 0) | (1 << 1) | (1 << LMC_BANKS_PER_LAYER) | (1 << (LMC_BANKS_PER_LAYER + 1)));

  logic                              merged;
  logic                              eight_layers;
  lmc_sched_ent_t [RD_ENTRIES-1:0]   rd_ent;
  lmc_sched_ent_t [WR_ENTRIES-1:0]   wr_ent;
  lmc_req_t                          map_req;
  lmc_ref_req_t [LMC_LAYERS_MAX-1:0] ref_req;
  lmc_row_cmd_t                      seq_cmd;
  lmc_row_cmd_t                      init_cmd;
  lmc_row_cmd_t                      pwr_cmd;
  logic [LMC_BANKS_MAX-1:0]          act_ok;
  logic [LMC_BANKS_MAX-1:0]          pre_ok;
  logic [LMC_BANKS_MAX-1:0]          rd_ok;
  logic [LMC_BANKS_MAX-1:0]          wr_ok;

  assign merged       = cfg.boot.merged;
  assign eight_layers = cfg.boot.layers_log2 == 2'd3;
  assign act_ok       = bank_sched_act_ok & BANK_MASK;
  assign pre_ok       = bank_sched_pre_ok & BANK_MASK;
  assign rd_ok        = bank_sched_rd_ok & BANK_MASK;
  assign wr_ok        = bank_sched_wr_ok & BANK_MASK;

  function automatic logic [IDX_W-1:0] narrow_bank(input logic [IDX_W-1:0] bank);
    return {2'b00, bank[LMC_BANK_W] && !merged, 3'b000, bank[0]};
  endfunction

  function automatic lmc_row_cmd_t narrow_cmd(input lmc_row_cmd_t cmd);
    lmc_row_cmd_t narrow;
    narrow       = cmd;
    narrow.layer = {2'b00, cmd.layer[0] && !merged};
    narrow.bank  = {3'b000, cmd.bank[0]};
    return narrow;
  endfunction

  always_comb begin
    for (int unsigned entry = 0; entry < RD_ENTRIES; entry++) begin
      rd_ent[entry]      = queue_sched_rd_ent[entry];
      rd_ent[entry].bank = narrow_bank(queue_sched_rd_ent[entry].bank);
    end
    for (int unsigned entry = 0; entry < WR_ENTRIES; entry++) begin
      wr_ent[entry]      = queue_sched_wr_ent[entry];
      wr_ent[entry].bank = narrow_bank(queue_sched_wr_ent[entry].bank);
    end
    map_req                 = map_queue_req;
    map_req.addr.layer      = {2'b00, map_queue_req.addr.layer[0] && !merged};
    map_req.addr.bank_group = '0;
    map_req.addr.bank       = {1'b0, map_queue_req.addr.bank[0]};
    for (int unsigned l = 0; l < LMC_LAYERS_MAX; l++) begin
      ref_req[l]       = ref_sched_req[l];
      ref_req[l].valid = ref_sched_req[l].valid && (l < 2);
      ref_req[l].bank  = {3'b000, ref_sched_req[l].bank[0]};
    end
    seq_cmd  = narrow_cmd(seq_sched_cmd);
    init_cmd = narrow_cmd(init_sched_cmd);
    pwr_cmd  = narrow_cmd(pwr_sched_cmd);
  end

  lmc_pick_t      sched_queue_pick;
  logic [WR_ENTRIES-1:0] sched_queue_wr_closed;
  logic           sched_pwr_ready;
  logic           sched_seq_ready;
  logic           sched_init_ready;
  logic           sched_all_quiesced;
  logic           sched_pwr_idle;
  lmc_cmd_issue_t sched_all_cmd;

  lmc_scheduler #(
    .RD_ENTRIES (RD_ENTRIES),
    .WR_ENTRIES (WR_ENTRIES)
  ) dut (
    .clk                  (clk),
    .rst_n                (rst_n),
    .cfg                  (cfg),
    .queue_sched_rd_ent   (rd_ent),
    .queue_sched_wr_ent   (wr_ent),
    .queue_sched_rd_older (queue_sched_rd_older),
    .queue_sched_wr_older (queue_sched_wr_older),
    .queue_sched_rd_same  (queue_sched_rd_same),
    .queue_sched_wr_same  (queue_sched_wr_same),
    .queue_sched_rw_same  (queue_sched_rw_same),
    .queue_sched_rd_count (queue_sched_rd_count),
    .queue_sched_wr_count (queue_sched_wr_count),
    .queue_sched_rd_free  (queue_sched_rd_free),
    .map_queue_req        (map_req),
    .map_queue_valid      (map_queue_valid),
    .queue_map_rd_ready   (queue_map_rd_ready),
    .sched_queue_wr_closed(sched_queue_wr_closed),
    .queue_sched_rd_due   (queue_sched_rd_due),
    .queue_sched_wr_due   (queue_sched_wr_due),
    .sched_queue_pick     (sched_queue_pick),
    .bank_sched_act_ok    (act_ok),
    .bank_sched_pre_ok    (pre_ok),
    .bank_sched_rd_ok     (rd_ok),
    .bank_sched_wr_ok     (wr_ok),
    .bank_sched_refpb_ok  (bank_sched_refpb_ok & BANK_MASK),
    .bank_sched_refab_ok  (bank_sched_refab_ok),
    .bank_sched_chan_ok   (bank_sched_chan_ok),
    .bank_all_open        (bank_all_open & BANK_MASK),
    .bank_all_open_row    (bank_all_open_row),
    .bank_all_closed      (bank_all_closed),
    .slot_sched_rd_ok     (slot_sched_rd_ok),
    .slot_sched_wr_ok     (slot_sched_wr_ok),
    .ref_sched_req        (ref_req),
    .pwr_sched_cmd        (pwr_cmd),
    .pwr_sched_yield      (pwr_sched_yield),
    .sched_pwr_ready      (sched_pwr_ready),
    .bank_sched_powerdown (bank_sched_powerdown),
    .host_sched_wake      (host_sched_wake),
    .seq_sched_cmd        (seq_cmd),
    .sched_seq_ready      (sched_seq_ready),
    .init_sched_cmd       (init_cmd),
    .sched_init_ready     (sched_init_ready),
    .seq_sched_quiesce    (seq_sched_quiesce),
    .init_sched_quiesce   (init_sched_quiesce),
    .pwr_sched_quiesce    (pwr_sched_quiesce),
    .sched_all_quiesced   (sched_all_quiesced),
    .sched_pwr_idle       (sched_pwr_idle),
    .sched_all_cmd        (sched_all_cmd)
  );

  // Direction of the stage-1 view
  logic mode_write;

  assign mode_write = dut.mode_write_s0;

  // Previous-cycle copies
  logic           first_q = 1'b1;
  lmc_cfg_t       cfg_q;
  lmc_sched_ent_t [RD_ENTRIES-1:0] rd_ent_q;
  lmc_sched_ent_t [WR_ENTRIES-1:0] wr_ent_q;

  always_ff @(posedge clk) begin
    first_q  <= 1'b0;
    cfg_q    <= cfg;
    rd_ent_q <= rst_n ? rd_ent : '0;
    wr_ent_q <= rst_n ? wr_ent : '0;
  end

  // Reset in the first cycle only
  always_comb begin
    assume (rst_n == !first_q);
  end

  // Two layers of two banks, any other configuration held constant
  always_comb begin
    assume (cfg.boot.layers_log2 == 2'd1);
    if (!first_q) begin
      assume (cfg == cfg_q);
    end
  end

  // Queue view: valid entries keep their address and fill flag and carry a
  // defined row state
  always_comb begin
    for (int unsigned entry = 0; entry < RD_ENTRIES; entry++) begin
      if (rd_ent[entry].valid && rd_ent_q[entry].valid) begin
        assume (rd_ent[entry].bank == rd_ent_q[entry].bank);
        assume (rd_ent[entry].row == rd_ent_q[entry].row);
        assume (rd_ent[entry].col == rd_ent_q[entry].col);
      end
      assume (!rd_ent[entry].valid || (rd_ent[entry].row_state != 2'd3));
    end
    for (int unsigned entry = 0; entry < WR_ENTRIES; entry++) begin
      if (wr_ent[entry].valid && wr_ent_q[entry].valid) begin
        assume (wr_ent[entry].bank == wr_ent_q[entry].bank);
        assume (wr_ent[entry].row == wr_ent_q[entry].row);
        assume (wr_ent[entry].col == wr_ent_q[entry].col);
        assume (wr_ent[entry].fill == wr_ent_q[entry].fill);
      end
      assume (!wr_ent[entry].valid || (wr_ent[entry].row_state != 2'd3));
    end
  end

  // Age matrices order every pair of valid entries one way
  always_comb begin
    for (int unsigned entry = 0; entry < RD_ENTRIES; entry++) begin
      assume (!queue_sched_rd_older[entry][entry]);
      for (int unsigned other = 0; other < RD_ENTRIES; other++) begin
        if ((entry != other) && rd_ent[entry].valid && rd_ent[other].valid) begin
          assume (queue_sched_rd_older[entry][other] != queue_sched_rd_older[other][entry]);
        end
      end
    end
    for (int unsigned entry = 0; entry < WR_ENTRIES; entry++) begin
      assume (!queue_sched_wr_older[entry][entry]);
      for (int unsigned other = 0; other < WR_ENTRIES; other++) begin
        if ((entry != other) && wr_ent[entry].valid && wr_ent[other].valid) begin
          assume (queue_sched_wr_older[entry][other] != queue_sched_wr_older[other][entry]);
        end
      end
    end
  end

  // Same-bank matrices match the banks of every pair of valid entries, so
  // every valid entry has its own diagonal bit set
  always_comb begin
    for (int unsigned entry = 0; entry < RD_ENTRIES; entry++) begin
      for (int unsigned other = 0; other < RD_ENTRIES; other++) begin
        if (rd_ent[entry].valid && rd_ent[other].valid) begin
          assume (queue_sched_rd_same[entry][other] == (rd_ent[entry].bank == rd_ent[other].bank));
        end
      end
      for (int unsigned other = 0; other < WR_ENTRIES; other++) begin
        if (rd_ent[entry].valid && wr_ent[other].valid) begin
          assume (queue_sched_rw_same[entry][other] == (rd_ent[entry].bank == wr_ent[other].bank));
        end
      end
    end
    for (int unsigned entry = 0; entry < WR_ENTRIES; entry++) begin
      for (int unsigned other = 0; other < WR_ENTRIES; other++) begin
        if (wr_ent[entry].valid && wr_ent[other].valid) begin
          assume (queue_sched_wr_same[entry][other] == (wr_ent[entry].bank == wr_ent[other].bank));
        end
      end
    end
  end

  // Check whether the command an entry needs next is ready
  function automatic logic entry_ready(input lmc_sched_ent_t ent);
    logic [LMC_LAYER_W-1:0] slot;
    logic                   slot_ok;
    logic                   col_ok;
    logic                   ready;
    slot    = merged ? LMC_LAYER_W'(eight_layers && ent.col[0]) : ent.bank[IDX_W-1:LMC_BANK_W];
    slot_ok = mode_write ? slot_sched_wr_ok[slot] : slot_sched_rd_ok[slot];
    col_ok  = mode_write ? wr_ok[ent.bank] : rd_ok[ent.bank];
    if (ent.row_state == LMC_ROWST_CLOSED) begin
      ready = act_ok[ent.bank];
    end else if (ent.row_state == LMC_ROWST_CONFLICT) begin
      ready = pre_ok[ent.bank];
    end else begin
      ready = col_ok && slot_ok;
    end
    return ready;
  endfunction

  // Requests of the current direction per bank, and whether the bank is free
  // for all of them with no forced refresh on it or held after one
  logic [BANKS-1:0] request;
  logic [BANKS-1:0] free;
  logic [BANKS-1:0] hit_seen;
  logic [BANKS-1:0] conflict_seen;

  always_comb begin
    for (int unsigned b = 0; b < BANKS; b++) begin
      logic [IDX_W-1:0] bank_idx;
      lmc_ref_req_t     refresh;
      bank_idx         = IDX_W'(((b / 2) << LMC_BANK_W) + (b % 2));
      refresh          = ref_req[b/2];
      request[b]       = 1'b0;
      free[b]          = !(refresh.valid && refresh.forced &&
                           (cfg.power.all_bank || (refresh.bank == bank_idx[LMC_BANK_W-1:0]) ||
                            (refresh.hold_next &&
                             (lmc_ref_next_bank(refresh.bank) == bank_idx[LMC_BANK_W-1:0]))));
      hit_seen[b]      = 1'b0;
      conflict_seen[b] = 1'b0;
      for (int unsigned entry = 0; entry < RD_ENTRIES; entry++) begin
        if (rd_ent[entry].valid && !mode_write && (rd_ent[entry].bank == bank_idx)) begin
          request[b] = 1'b1;
          free[b] &= entry_ready(rd_ent[entry]);
          hit_seen[b] |= rd_ent[entry].row_state == LMC_ROWST_HIT;
          conflict_seen[b] |= rd_ent[entry].row_state == LMC_ROWST_CONFLICT;
        end
      end
      for (int unsigned entry = 0; entry < WR_ENTRIES; entry++) begin
        if (wr_ent[entry].valid && (wr_ent[entry].fill != mode_write) &&
            (wr_ent[entry].bank == bank_idx)) begin
          request[b] = 1'b1;
          free[b] &= entry_ready(wr_ent[entry]);
          hit_seen[b] |= wr_ent[entry].row_state == LMC_ROWST_HIT;
          conflict_seen[b] |= wr_ent[entry].row_state == LMC_ROWST_CONFLICT;
        end
      end
    end
  end

  // Registered stage-1 candidates per bank
  logic [BANKS-1:0] candidate;

  always_comb begin
    for (int unsigned b = 0; b < BANKS; b++) begin
      logic [IDX_W-1:0] bank_idx;
      bank_idx     = IDX_W'(((b / 2) << LMC_BANK_W) + (b % 2));
      candidate[b] = 1'b0;
      for (int unsigned entry = 0; entry < RD_ENTRIES; entry++) begin
        if ((dut.rd_stage_q[entry].row_cand || dut.rd_stage_q[entry].col_cand) &&
            (dut.rd_stage_q[entry].bank == bank_idx)) begin
          candidate[b] = 1'b1;
        end
      end
      for (int unsigned entry = 0; entry < WR_ENTRIES; entry++) begin
        if ((dut.wr_stage_q[entry].row_cand || dut.wr_stage_q[entry].col_cand) &&
            (dut.wr_stage_q[entry].bank == bank_idx)) begin
          candidate[b] = 1'b1;
        end
      end
    end
  end

  // Count busy cycles and waiting cycles per bank. The wait counts every
  // cycle that has a request and no registered candidate yet.
  logic [BANKS-1:0]             free_request_q;
  logic [BANKS-1:0][WAIT_W-1:0] busy_q;
  logic [BANKS-1:0][WAIT_W-1:0] wait_q;

  always_ff @(posedge clk) begin
    for (int unsigned b = 0; b < BANKS; b++) begin
      if (!rst_n) begin
        free_request_q[b] <= 1'b0;
        busy_q[b]         <= '0;
        wait_q[b]         <= '0;
      end else begin
        free_request_q[b] <= request[b] && free[b];
        busy_q[b]         <= (request[b] && !free[b]) ? busy_q[b] + WAIT_W'(1) : '0;
        wait_q[b]         <= (request[b] && !candidate[b]) ? wait_q[b] + WAIT_W'(1) : '0;
      end
    end
  end

  // Readiness is withheld from a bank with requests for at most READY_GAP cycles in a row
  always_comb begin
    for (int unsigned b = 0; b < BANKS; b++) begin
      if (rst_n && request[b] && !free[b]) begin
        assume (busy_q[b] < WAIT_W'(READY_GAP));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && !first_q) begin
      for (int unsigned b = 0; b < BANKS; b++) begin
        // A free bank with a request holds a candidate one cycle later
        assert (!free_request_q[b] || candidate[b]);

        // The wait ends within the readiness gap and the stage-1 register
        assert (wait_q[b] <= WAIT_W'(READY_GAP + 1));
      end

      // The bound is reached, also with a hit and a conflict on one bank,
      // and in both directions
      cover (wait_q[0] == WAIT_W'(READY_GAP + 1));
      cover (free_request_q[1] && hit_seen[1] && conflict_seen[1] && !mode_write);
      cover (free_request_q[2] && hit_seen[2] && conflict_seen[2] && mode_write);
      cover (wait_q[3] == WAIT_W'(READY_GAP + 1) && cfg.sched.in_order);
    end
  end

endmodule
