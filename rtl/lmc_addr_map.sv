// Request pipeline stage

module lmc_addr_map
  import lmc_pkg::*;
#(
  parameter int unsigned SPARE_ENTRIES = LMC_SPARE_ENTRIES
) (
  input logic                       clk,
  input logic                       rst_n,
  // Only the boot and map fields are read, and the AXI ID stays with the host port
  /* verilator lint_off UNUSEDSIGNAL */
  input lmc_cfg_t                   cfg,
  input lmc_host_rd_t               host_map_rd,
  /* verilator lint_on UNUSEDSIGNAL */
  input logic                       host_map_rd_valid,
  output logic                      map_host_rd_ready,
  input lmc_host_wr_t               host_map_wr,
  input logic                       host_map_wr_valid,
  output logic                      map_host_wr_ready,
  input lmc_int_req_t               scrub_map_req,
  input logic                       scrub_map_valid,
  output logic                      map_scrub_ready,
  input lmc_int_req_t               seq_map_copy_req,
  input logic                       seq_map_copy_valid,
  output logic                      map_seq_copy_ready,
  input lmc_copy_window_t           seq_map_copy_window,
  input lmc_spare_wr_t              seq_map_spare_wr,
  input lmc_spare_wr_t              regs_map_spare_wr,
  input logic [LMC_SPARE_IDX_W-1:0] regs_map_spare_raddr,
  output lmc_spare_ent_t            map_regs_spare_rdata,
  output logic                      map_seq_copy_restart,
  output logic [LMC_COL_W-1:0]      map_seq_restart_col,
  output lmc_req_t                  map_queue_req,
  output logic                      map_queue_valid,
  input logic                       queue_map_rd_ready,
  input logic                       queue_map_wr_ready,
  output logic                      map_seq_idle
);

  // Grant cycles a waiting scrub request gives up to host traffic
  localparam int unsigned SCRUB_WAIT_MAX = 8;
  localparam int unsigned SCRUB_WAIT_W   = $clog2(SCRUB_WAIT_MAX + 1);

  lmc_spare_ent_t [SPARE_ENTRIES-1:0] spare_entries;

  // Hold the sparing table
  lmc_map_spare_table #(
    .SPARE_ENTRIES (SPARE_ENTRIES)
  ) u_spare_table (
    .clk                  (clk),
    .rst_n                (rst_n),
    .seq_map_spare_wr     (seq_map_spare_wr),
    .regs_map_spare_wr    (regs_map_spare_wr),
    .regs_map_spare_raddr (regs_map_spare_raddr),
    .map_regs_spare_rdata (map_regs_spare_rdata),
    .spare_entries        (spare_entries)
  );

  // Put copy requests ahead of scrub in the internal slot
  lmc_int_req_t internal_req_s0;
  logic         internal_is_copy_s0;

  assign internal_is_copy_s0 = seq_map_copy_valid;
  assign internal_req_s0     = seq_map_copy_valid ? seq_map_copy_req : scrub_map_req;

  // Resolve every candidate in parallel
  lmc_dram_addr_t read_addr_s0;
  lmc_dram_addr_t write_addr_s0;
  lmc_dram_addr_t internal_addr_s0;

  lmc_map_resolve #(
    .SPARE_ENTRIES (SPARE_ENTRIES)
  ) u_resolve_read (
    .boot_cfg      (cfg.boot),
    .map_cfg       (cfg.map),
    .spare_entries (spare_entries),
    .block         (host_map_rd.block),
    .use_dram_addr (1'b0),
    .dram_addr     ('0),
    .resolved_addr (read_addr_s0)
  );

  lmc_map_resolve #(
    .SPARE_ENTRIES (SPARE_ENTRIES)
  ) u_resolve_write (
    .boot_cfg      (cfg.boot),
    .map_cfg       (cfg.map),
    .spare_entries (spare_entries),
    .block         (host_map_wr.block),
    .use_dram_addr (1'b0),
    .dram_addr     ('0),
    .resolved_addr (write_addr_s0)
  );

  lmc_map_resolve #(
    .SPARE_ENTRIES (SPARE_ENTRIES)
  ) u_resolve_internal (
    .boot_cfg      (cfg.boot),
    .map_cfg       (cfg.map),
    .spare_entries (spare_entries),
    .block         (internal_req_s0.block),
    .use_dram_addr (internal_req_s0.use_dram_addr),
    .dram_addr     (internal_req_s0.dram_addr),
    .resolved_addr (internal_addr_s0)
  );

  // Classify against the copy window
  logic write_mirror_s0;
  logic write_hold_s0;
  logic internal_drop_s0;
  logic grant_read_s0;
  logic grant_write_s0;
  logic grant_internal_s0;
  logic load_s0;

  lmc_map_copy_window u_copy_window (
    .clk                  (clk),
    .rst_n                (rst_n),
    .seq_map_copy_window  (seq_map_copy_window),
    .write_addr_s0        (write_addr_s0),
    .write_mirror_s0      (write_mirror_s0),
    .write_hold_s0        (write_hold_s0),
    .internal_kind_s0     (internal_req_s0.kind),
    .internal_addr_s0     (internal_addr_s0),
    .internal_drop_s0     (internal_drop_s0),
    .write_load_s0        (grant_write_s0),
    .internal_load_s0     (grant_internal_s0),
    .map_seq_copy_restart (map_seq_copy_restart),
    .map_seq_restart_col  (map_seq_restart_col)
  );

  // Hand the output to the queue with the ready of its direction
  logic map_queue_is_read;
  logic map_queue_taken;

  assign map_queue_is_read = (map_queue_req.kind == LMC_REQ_HOST_RD) ||
                             (map_queue_req.kind == LMC_REQ_SCRUB_RD) ||
                             (map_queue_req.kind == LMC_REQ_COPY_RD);
  assign map_queue_taken   = map_queue_valid &&
                             (map_queue_is_read ? queue_map_rd_ready : queue_map_wr_ready);

  // Arbitrate one request per cycle
  logic                    write_turn_q;
  logic [SCRUB_WAIT_W-1:0] scrub_wait_q;
  logic                    read_request_s0;
  logic                    write_request_s0;
  logic                    scrub_urgent_s0;
  logic                    host_request_s0;

  assign load_s0          = !map_queue_valid || map_queue_taken;
  assign read_request_s0  = host_map_rd_valid;
  assign write_request_s0 = host_map_wr_valid && !write_hold_s0;
  assign host_request_s0  = read_request_s0 || write_request_s0;
  assign scrub_urgent_s0  = 32'(scrub_wait_q) >= SCRUB_WAIT_MAX;

  always_comb begin
    grant_read_s0     = 1'b0;
    grant_write_s0    = 1'b0;
    grant_internal_s0 = 1'b0;
    if (load_s0) begin
      if (internal_is_copy_s0) begin
        grant_internal_s0 = 1'b1;
      end else if (scrub_map_valid && (scrub_urgent_s0 || !host_request_s0)) begin
        grant_internal_s0 = 1'b1;
      end else if (read_request_s0 && write_request_s0) begin
        grant_write_s0 = write_turn_q;
        grant_read_s0  = !write_turn_q;
      end else begin
        grant_write_s0 = write_request_s0;
        grant_read_s0  = read_request_s0;
      end
    end
  end

  assign map_host_rd_ready  = grant_read_s0;
  assign map_host_wr_ready  = grant_write_s0;
  assign map_seq_copy_ready = grant_internal_s0 && internal_is_copy_s0;
  assign map_scrub_ready    = grant_internal_s0 && !internal_is_copy_s0;

  // Alternate host reads and writes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_turn_q <= 1'b0;
    end else if (grant_read_s0 || grant_write_s0) begin
      write_turn_q <= grant_read_s0;
    end
  end

  // Count grant cycles a scrub request has waited
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_wait_q <= '0;
    end else if (map_scrub_ready || !scrub_map_valid) begin
      scrub_wait_q <= '0;
    end else if (load_s0 && !scrub_urgent_s0) begin
      scrub_wait_q <= scrub_wait_q + SCRUB_WAIT_W'(1);
    end
  end

  // Build the request for the queues
  lmc_req_t next_req_s0;
  logic     next_valid_s0;

  always_comb begin
    next_req_s0   = '0;
    next_valid_s0 = 1'b0;
    if (grant_read_s0) begin
      next_valid_s0         = 1'b1;
      next_req_s0.kind      = LMC_REQ_HOST_RD;
      next_req_s0.block     = host_map_rd.block;
      next_req_s0.addr      = read_addr_s0;
      next_req_s0.qos_high  = host_map_rd.qos_high;
      next_req_s0.tag.kind  = LMC_RET_HOST;
      next_req_s0.tag.index = host_map_rd.tag;
    end else if (grant_write_s0) begin
      next_valid_s0          = 1'b1;
      next_req_s0.kind       = LMC_REQ_HOST_WR;
      next_req_s0.block      = host_map_wr.block;
      next_req_s0.addr       = write_addr_s0;
      next_req_s0.mirror     = write_mirror_s0;
      next_req_s0.mirror_row = write_mirror_s0 ? seq_map_copy_window.spare_row : '0;
      next_req_s0.qos_high   = host_map_wr.qos_high;
      next_req_s0.strb       = host_map_wr.strb;
      next_req_s0.data       = host_map_wr.data;
    end else if (grant_internal_s0) begin
      next_valid_s0         = !internal_drop_s0;
      next_req_s0.kind      = internal_req_s0.kind;
      next_req_s0.block     = internal_req_s0.block;
      next_req_s0.addr      = internal_addr_s0;
      next_req_s0.tag.index = internal_req_s0.tag;
      next_req_s0.strb      = internal_req_s0.strb;
      next_req_s0.poison    = internal_req_s0.poison;
      next_req_s0.data      = internal_req_s0.data;
      unique case (internal_req_s0.kind)
        LMC_REQ_COPY_RD, LMC_REQ_COPY_WR: next_req_s0.tag.kind = LMC_RET_COPY;
        default:                          next_req_s0.tag.kind = LMC_RET_SCRUB;
      endcase
    end
  end

  // Register the stage output
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_queue_valid <= 1'b0;
    end else if (load_s0) begin
      map_queue_valid <= next_valid_s0;
    end
  end

  always_ff @(posedge clk) begin
    if (load_s0 && next_valid_s0) begin
      map_queue_req <= next_req_s0;
    end
  end

  assign map_seq_idle = !map_queue_valid;

endmodule
