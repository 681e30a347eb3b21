// Register block

module lmc_regs
  import lmc_pkg::*;
  import lmc_regs_pkg::*;
#(
  parameter int unsigned SPARE_ENTRIES   = LMC_SPARE_ENTRIES,
  parameter int unsigned LAYERS_MAX      = LMC_LAYERS_MAX,
  parameter int unsigned BANKS_PER_LAYER = LMC_BANKS_PER_LAYER,
  parameter int unsigned RD_ENTRIES      = LMC_RD_ENTRIES,
  parameter int unsigned WR_ENTRIES      = LMC_WR_ENTRIES
) (
  input logic                           clk,
  input logic                           rst_n,
  input logic                           cdc_regs_req,
  input logic                           cdc_regs_write,
  input logic [11:0]                    cdc_regs_addr,
  input logic [31:0]                    cdc_regs_wdata,
  output logic                          regs_cdc_ack,
  output logic [31:0]                   regs_cdc_rdata,
  output logic                          regs_cdc_error,
  output lmc_cfg_t                      regs_all_cfg,
  output lmc_commit_req_t               regs_seq_commit,
  input logic                           seq_regs_commit_apply,
  input logic                           seq_regs_busy,
  input logic                           seq_regs_spare_done,
  output lmc_spare_wr_t                 regs_seq_spare_start,
  output lmc_spare_wr_t                 regs_map_spare_wr,
  output logic [LMC_SPARE_IDX_W-1:0]    regs_map_spare_raddr,
  input lmc_spare_ent_t                 map_regs_spare_rdata,
  output logic                          regs_init_start,
  input logic [3:0]                     init_regs_state,
  input logic                           init_all_done,
  input logic [6:0]                     queue_regs_rd_count,
  input logic [6:0]                     queue_regs_wr_count,
  input logic [LMC_LAYERS_MAX-1:0][2:0] slot_regs_data_slots,
  input logic [2:0]                     slot_regs_total_slots,
  input logic [LMC_LAYERS_MAX-1:0][4:0] pwr_regs_debt,
  input logic [1:0]                     pwr_regs_state,
  input logic [1:0]                     host_regs_decerr,
  input lmc_err_event_t                 slot_regs_err,
  input lmc_err_event_t                 queue_regs_err,
  input lmc_err_event_t                 scrub_regs_err,
  output logic                          irq
);

  typedef enum logic [1:0] {
    ACC_IDLE = 2'd0,
    ACC_EXEC = 2'd1,
    ACC_ACK  = 2'd2
  } lmc_access_state_e;

  // Power state encoding of the refresh and power unit
  localparam logic [1:0] PWR_POWER_DOWN   = 2'd1;
  localparam logic [1:0] PWR_SELF_REFRESH = 2'd2;

  lmc_access_state_e                  access_q;
  lmc_regs_sel_t                      sel_q;
  logic                               write_q;
  logic [31:0]                        wdata_q;
  logic [31:0]                        rdata_q;
  logic                               error_q;
  logic                               ack_q;

  logic                               access_start;
  logic                               exec;
  logic                               access_error;
  logic                               exec_write;
  logic                               status_hit;
  logic                               shadow_hit;
  logic                               locked_hit;
  logic                               boot_bad;
  logic                               latency_hit;
  logic                               latency_bad;
  logic [31:0]                        read_word;
  logic [31:0]                        local_rdata;
  logic [31:0]                        config_rdata;
  logic [31:0]                        counters_rdata;
  logic [31:0]                        log_rdata;

  logic                               init_start;
  logic                               commit_go;
  logic                               clear_counters;
  logic                               log_pop;
  logic                               log_reset;
  logic                               spare_write;
  logic                               spare_copy;
  logic [INT_BITS-1:0]                int_clear;

  logic                               init_started;
  logic                               commit_pending;
  logic                               switch_busy;
  logic [1:0]                         set_locked;
  logic                               commit_done;

  logic [LMC_SPARE_IDX_W-1:0]         spare_index_q;
  lmc_spare_ent_t                     spare_stage_q;
  lmc_spare_ent_t                     spare_rdata_q;
  logic                               spare_busy_q;
  lmc_spare_wr_t                      map_spare_wr_q;
  lmc_spare_wr_t                      seq_spare_start_q;
  logic                               init_start_q;

  logic [3:0]                         init_state_q;
  logic                               init_busy;
  logic                               init_done;
  logic                               training;
  logic                               init_done_event;
  logic                               retrain_done_event;

  lmc_err_event_t [ERR_SOURCES-1:0]   err_in;
  lmc_err_event_t [ERR_SOURCES-1:0]   err_q;
  logic [1:0]                         decerr_q;
  logic                               log_ce;
  logic                               log_ue;
  logic                               log_phy;
  logic                               log_overflow;

  logic [INT_BITS-1:0]                int_status_q;
  logic [INT_BITS-1:0]                int_status_d;
  logic [INT_BITS-1:0]                int_enable_q;
  logic [INT_BITS-1:0]                int_enable_d;
  logic [INT_BITS-1:0]                int_event;
  logic                               irq_q;
  logic [31:0]                        status_word;

  // Access sequence: decode, execute, hold the acknowledge
  assign access_start = access_q == ACC_IDLE && cdc_regs_req;
  assign exec         = access_q == ACC_EXEC;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      access_q <= ACC_IDLE;
    end else begin
      unique case (access_q)
        ACC_IDLE: if (cdc_regs_req) access_q <= ACC_EXEC;
        ACC_EXEC: access_q <= ACC_ACK;
        ACC_ACK:  if (!cdc_regs_req) access_q <= ACC_IDLE;
        default:  access_q <= ACC_IDLE;
      endcase
    end
  end

  // Capture the request and register its decode
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sel_q   <= '0;
      write_q <= 1'b0;
      wdata_q <= '0;
    end else if (access_start) begin
      sel_q   <= (cdc_regs_addr[1:0] == 2'b00) ? lmc_regs_decode(cdc_regs_addr) : '0;
      write_q <= cdc_regs_write;
      wdata_q <= cdc_regs_wdata;
    end
  end

  // Refused accesses
  assign status_hit = sel_q.params || sel_q.queues || sel_q.status || (sel_q.ref_debt != '0)
                      || sel_q.spare_read_target || sel_q.spare_read_rows || (sel_q.count.perf != '0)
                      || (sel_q.count.slot_data != '0) || (sel_q.count.err != '0) || sel_q.int_status
                      || (sel_q.err_log != '0);
  assign shadow_hit = (sel_q.cfg.map != '0) || (sel_q.cfg.policy != '0) || sel_q.cfg.timing_sel
                      || (sel_q.cfg.ts != '0) || (sel_q.cfg.mr != '0);
  assign locked_hit = ((sel_q.cfg.ts[0] != '0 || sel_q.cfg.mr[0] != '0) && set_locked[0])
                      || ((sel_q.cfg.ts[1] != '0 || sel_q.cfg.mr[1] != '0) && set_locked[1]);
  assign boot_bad   = wdata_q[1:0] == 2'd0 || (32'd1 << wdata_q[1:0]) > 32'(LAYERS_MAX);

  // Refuse latencies the data paths cannot serve, in either timing set
  assign latency_hit = sel_q.cfg.ts[0][TS_LAT] || sel_q.cfg.ts[1][TS_LAT];
  assign latency_bad = 32'(wdata_q[5:0]) < RL_MIN || 32'(wdata_q[13:8]) < WL_MIN;

  always_comb begin
    access_error = sel_q == '0;
    if (write_q) begin
      access_error |= status_hit;
      access_error |= sel_q.cfg.boot && (init_started || boot_bad);
      access_error |= latency_hit && latency_bad;
      access_error |= locked_hit;
      access_error |= (shadow_hit || sel_q.commit) && commit_pending;
      access_error |= sel_q.commit && wdata_q[0] && !init_started;
      access_error |= sel_q.init && wdata_q[0] && init_started;
      access_error |= sel_q.spare_cmd && (spare_busy_q || wdata_q[1:0] == 2'b11 || (wdata_q[1] && !init_all_done));
    end
  end

  assign exec_write = exec && write_q && !access_error;

  // Command bits
  assign init_start     = exec_write && sel_q.init && wdata_q[0];
  assign commit_go      = exec_write && sel_q.commit && wdata_q[0];
  assign clear_counters = exec_write && sel_q.clear && wdata_q[0];
  assign log_pop        = exec_write && sel_q.clear && wdata_q[1];
  assign log_reset      = exec_write && sel_q.clear && wdata_q[2];
  assign spare_write    = exec_write && sel_q.spare_cmd && wdata_q[0];
  assign spare_copy     = exec_write && sel_q.spare_cmd && wdata_q[1];
  assign int_clear      = (exec_write && sel_q.int_clear) ? wdata_q[INT_BITS-1:0] : '0;

  // Response, held until the request falls
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_q   <= 1'b0;
      error_q <= 1'b0;
      rdata_q <= '0;
    end else if (exec) begin
      ack_q   <= 1'b1;
      error_q <= access_error;
      rdata_q <= (write_q || access_error) ? '0 : read_word;
    end else if (access_q == ACC_ACK && !cdc_regs_req) begin
      ack_q <= 1'b0;
    end
  end

  assign regs_cdc_ack   = ack_q;
  assign regs_cdc_rdata = rdata_q;
  assign regs_cdc_error = error_q;

  // Configuration
  lmc_regs_config #(
    .LAYERS_MAX (LAYERS_MAX)
  ) u_config (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .regs_config_sel          (sel_q.cfg),
    .regs_config_write        (exec_write),
    .regs_config_wdata        (wdata_q),
    .regs_config_init_start   (init_start),
    .regs_config_commit_go    (commit_go),
    .seq_regs_commit_apply    (seq_regs_commit_apply),
    .seq_regs_busy            (seq_regs_busy),
    .regs_all_cfg             (regs_all_cfg),
    .regs_seq_commit          (regs_seq_commit),
    .config_regs_rdata        (config_rdata),
    .config_regs_init_started (init_started),
    .config_regs_pending      (commit_pending),
    .config_regs_switch_busy  (switch_busy),
    .config_regs_set_locked   (set_locked),
    .config_regs_commit_done  (commit_done)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_start_q <= 1'b0;
    end else begin
      init_start_q <= init_start;
    end
  end

  assign regs_init_start = init_start_q;

  // Sparing table access
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spare_index_q <= '0;
    end else if (exec_write && sel_q.spare_index) begin
      spare_index_q <= wdata_q[LMC_SPARE_IDX_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spare_stage_q <= '0;
    end else begin
      if (exec_write && sel_q.spare_target) begin
        spare_stage_q.layer <= wdata_q[2:0];
        spare_stage_q.bank  <= wdata_q[7:4];
        spare_stage_q.valid <= wdata_q[31];
      end
      if (exec_write && sel_q.spare_rows) begin
        spare_stage_q.row       <= wdata_q[15:0];
        spare_stage_q.spare_row <= wdata_q[31:16];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_spare_wr_q <= '0;
    end else begin
      map_spare_wr_q.valid <= spare_write;
      if (spare_write) begin
        map_spare_wr_q.index <= spare_index_q;
        map_spare_wr_q.entry <= spare_stage_q;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_spare_start_q <= '0;
    end else begin
      seq_spare_start_q.valid <= spare_copy;
      if (spare_copy) begin
        seq_spare_start_q.index <= spare_index_q;
        seq_spare_start_q.entry <= '{
          valid: 1'b1,
          layer: spare_stage_q.layer,
          bank: spare_stage_q.bank,
          row: spare_stage_q.row,
          spare_row: spare_stage_q.spare_row
        };
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spare_busy_q <= 1'b0;
    end else if (spare_copy) begin
      spare_busy_q <= 1'b1;
    end else if (seq_regs_spare_done) begin
      spare_busy_q <= 1'b0;
    end
  end

  // Register the table read to keep the lookup off the read path
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spare_rdata_q <= '0;
    end else begin
      spare_rdata_q <= map_regs_spare_rdata;
    end
  end

  assign regs_map_spare_wr    = map_spare_wr_q;
  assign regs_seq_spare_start = seq_spare_start_q;
  assign regs_map_spare_raddr = spare_index_q;

  // Initialization steps
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_state_q <= LMC_INIT_WAIT_START;
    end else begin
      init_state_q <= init_regs_state;
    end
  end

  assign init_busy = init_regs_state inside {LMC_INIT_WAIT_PHY, LMC_INIT_MODE_REGS, LMC_INIT_TRAINING,
                                             LMC_INIT_REFRESH};
  assign init_done = init_regs_state inside {LMC_INIT_DONE, LMC_INIT_RETRAIN_PREP, LMC_INIT_RETRAINING};
  assign training  = init_regs_state inside {LMC_INIT_TRAINING, LMC_INIT_RETRAINING};

  assign init_done_event    = init_regs_state == LMC_INIT_DONE
                              && !(init_state_q inside {LMC_INIT_DONE, LMC_INIT_RETRAIN_PREP,
                                                         LMC_INIT_RETRAINING});
  assign retrain_done_event = init_state_q == LMC_INIT_RETRAINING && init_regs_state != LMC_INIT_RETRAINING;

  // Drop events of no known kind
  always_comb begin
    err_in[ERR_SRC_SLOT]  = slot_regs_err;
    err_in[ERR_SRC_QUEUE] = queue_regs_err;
    err_in[ERR_SRC_SCRUB] = scrub_regs_err;
    for (int src = 0; src < ERR_SOURCES; src++) begin
      err_in[src].valid &= err_in[src].kind inside {[LMC_ERR_CE : LMC_ERR_SCRUB_UE]};
    end
  end

  // Register the events ahead of the counters and the log
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_q    <= '0;
      decerr_q <= '0;
    end else begin
      err_q    <= err_in;
      decerr_q <= host_regs_decerr;
    end
  end

  lmc_regs_counters u_counters (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .regs_counters_sel      (sel_q.count),
    .regs_counters_clear    (clear_counters),
    .slot_regs_data_slots   (slot_regs_data_slots),
    .slot_regs_total_slots  (slot_regs_total_slots),
    .queue_regs_rd_count    (queue_regs_rd_count),
    .queue_regs_wr_count    (queue_regs_wr_count),
    .regs_counters_err_q    (err_q),
    .regs_counters_decerr_q (decerr_q),
    .counters_regs_rdata    (counters_rdata)
  );

  lmc_regs_err_log u_err_log (
    .clk               (clk),
    .rst_n             (rst_n),
    .regs_log_sel      (sel_q.err_log),
    .regs_log_pop      (log_pop),
    .regs_log_reset    (log_reset),
    .regs_log_err_q    (err_q),
    .log_regs_rdata    (log_rdata),
    .log_regs_ce       (log_ce),
    .log_regs_ue       (log_ue),
    .log_regs_phy      (log_phy),
    .log_regs_overflow (log_overflow)
  );

  // Interrupts, an event in the clear cycle wins
  always_comb begin
    int_event                   = '0;
    int_event[INT_INIT_DONE]    = init_done_event;
    int_event[INT_COMMIT_DONE]  = commit_done;
    int_event[INT_SPARE_DONE]   = seq_regs_spare_done;
    int_event[INT_CE]           = log_ce;
    int_event[INT_UE]           = log_ue;
    int_event[INT_PHY_ERR]      = log_phy;
    int_event[INT_LOG_OVERFLOW] = log_overflow;
    int_event[INT_RETRAIN_DONE] = retrain_done_event;
  end

  assign int_status_d = (int_status_q & ~int_clear) | int_event;
  assign int_enable_d = (exec_write && sel_q.int_enable) ? wdata_q[INT_BITS-1:0] : int_enable_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      int_status_q <= '0;
      int_enable_q <= '0;
      irq_q        <= 1'b0;
    end else begin
      int_status_q <= int_status_d;
      int_enable_q <= int_enable_d;
      irq_q        <= (int_status_d & int_enable_d) != '0;
    end
  end

  assign irq = irq_q;

  // Controller state
  always_comb begin
    status_word     = '0;
    status_word[0]  = init_busy;
    status_word[1]  = init_done;
    status_word[2]  = commit_pending;
    status_word[3]  = switch_busy;
    status_word[4]  = regs_all_cfg.timing_sel;
    status_word[5]  = regs_all_cfg.timing[regs_all_cfg.timing_sel].half_rate;
    status_word[6]  = pwr_regs_state == PWR_POWER_DOWN;
    status_word[7]  = pwr_regs_state == PWR_SELF_REFRESH;
    status_word[8]  = training;
    status_word[9]  = spare_busy_q;
  end

  // Read data of the registers held here
  always_comb begin
    local_rdata = '0;
    if (sel_q.params) begin
      local_rdata |= {8'd0, 8'(SPARE_ENTRIES), 8'(BANKS_PER_LAYER), 8'(LAYERS_MAX)};
    end
    if (sel_q.queues) begin
      local_rdata |= {16'd0, 8'(WR_ENTRIES), 8'(RD_ENTRIES)};
    end
    if (sel_q.status) begin
      local_rdata |= status_word;
    end
    for (int half = 0; half < 2; half++) begin
      if (sel_q.ref_debt[half]) begin
        for (int i = 0; i < 4; i++) local_rdata[8*i+:5] |= pwr_regs_debt[4*half+i];
      end
    end
    if (sel_q.spare_index) begin
      local_rdata[LMC_SPARE_IDX_W-1:0] |= spare_index_q;
    end
    if (sel_q.spare_target) begin
      local_rdata |= {spare_stage_q.valid, 23'd0, spare_stage_q.bank, 1'b0, spare_stage_q.layer};
    end
    if (sel_q.spare_rows) begin
      local_rdata |= {spare_stage_q.spare_row, spare_stage_q.row};
    end
    if (sel_q.spare_read_target) begin
      local_rdata |= {spare_rdata_q.valid, 23'd0, spare_rdata_q.bank, 1'b0, spare_rdata_q.layer};
    end
    if (sel_q.spare_read_rows) begin
      local_rdata |= {spare_rdata_q.spare_row, spare_rdata_q.row};
    end
    if (sel_q.int_status) begin
      local_rdata[INT_BITS-1:0] |= int_status_q;
    end
    if (sel_q.int_enable) begin
      local_rdata[INT_BITS-1:0] |= int_enable_q;
    end
  end

  assign read_word = local_rdata | config_rdata | counters_rdata | log_rdata;

endmodule
