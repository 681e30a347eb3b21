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
  output logic                      map_seq_idle,
  output logic                      map_pwr_idle
);

  // Grant cycles a waiting scrub request gives up to host traffic
  localparam int unsigned SCRUB_WAIT_MAX = 8;
  localparam int unsigned SCRUB_WAIT_W   = $clog2(SCRUB_WAIT_MAX + 1);

  function automatic logic is_host_kind(lmc_req_kind_e kind);
    return (kind == LMC_REQ_HOST_RD) || (kind == LMC_REQ_HOST_WR);
  endfunction

  function automatic logic lines_meet(lmc_dram_addr_t first_addr, logic first_mirror,
                                      logic [LMC_ROW_W-1:0] first_mirror_row,
                                      lmc_dram_addr_t second_addr, logic second_mirror,
                                      logic [LMC_ROW_W-1:0] second_mirror_row);
    lmc_dram_addr_t first_spare;
    lmc_dram_addr_t second_spare;
    first_spare      = first_addr;
    first_spare.row  = first_mirror_row;
    second_spare     = second_addr;
    second_spare.row = second_mirror_row;
    return (first_addr == second_addr) || (first_mirror && (first_spare == second_addr)) ||
           (second_mirror && (first_addr == second_spare));
  endfunction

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

  // Put copy requests ahead of scrub in the internal slot. The slot follows
  // the copy valid of the cycle before, because the valid arrives late and
  // would otherwise steer the whole request bus.
  lmc_int_req_t internal_req_s0;
  logic         internal_is_copy_s0;
  logic         internal_valid_s0;
  logic         copy_turn_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_turn_q <= 1'b0;
    end else begin
      copy_turn_q <= seq_map_copy_valid;
    end
  end

  assign internal_is_copy_s0 = copy_turn_q;
  assign internal_valid_s0   = copy_turn_q ? seq_map_copy_valid : scrub_map_valid;
  assign internal_req_s0     = copy_turn_q ? seq_map_copy_req : scrub_map_req;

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
  logic write_limit_any;
  logic internal_drop_s0;
  logic grant_read_s0;
  logic grant_write_s0;
  logic grant_internal_s0;

  lmc_map_copy_window u_copy_window (
    .clk                  (clk),
    .rst_n                (rst_n),
    .seq_map_copy_window  (seq_map_copy_window),
    .write_addr_s0        (write_addr_s0),
    .write_mirror_s0      (write_mirror_s0),
    .write_hold_s0        (write_hold_s0),
    .write_limit_any      (write_limit_any),
    .internal_kind_s0     (internal_req_s0.kind),
    .internal_addr_s0     (internal_addr_s0),
    .internal_drop_s0     (internal_drop_s0),
    .write_load_s0        (grant_write_s0),
    .internal_load_s0     (grant_internal_s0),
    .map_seq_copy_restart (map_seq_copy_restart),
    .map_seq_restart_col  (map_seq_restart_col)
  );

  // Hand the queue the oldest request, or the younger one when the oldest
  // waits for a full queue and the two are of different directions and lines.
  // The offered request sits in its own register and is chosen a cycle ahead
  // from the readies of this cycle, because the readies arrive too late to
  // steer the request bus. Once the oldest request has seen room in its own
  // queue it is offered until taken, so it cannot starve.
  lmc_req_t head_req_q;
  logic     head_valid_q;
  logic     head_is_read_q;
  logic     head_seen_q;
  lmc_req_t pass_req_q;
  logic     pass_valid_q;
  logic     pass_is_read_q;
  logic     pass_allowed_q;
  lmc_req_t offer_req_q;
  logic     offer_pass_q;
  logic     offer_is_read_q;
  logic     offer_taken;
  logic     head_taken;
  logic     pass_taken;

  assign offer_taken     = head_valid_q && (offer_is_read_q ? queue_map_rd_ready : queue_map_wr_ready);
  assign head_taken      = offer_taken && !offer_pass_q;
  assign pass_taken      = offer_taken && offer_pass_q;
  assign map_queue_valid = head_valid_q;
  assign map_queue_req   = offer_req_q;

  // Find what stays after this cycle's handshake
  lmc_dram_addr_t       stay_head_addr;
  logic                 stay_head_mirror;
  logic [LMC_ROW_W-1:0] stay_head_mirror_row;
  logic                 stay_head_valid;
  logic                 stay_head_is_read;
  logic                 stay_pass_valid;

  assign stay_head_addr       = head_taken ? pass_req_q.addr : head_req_q.addr;
  assign stay_head_mirror     = head_taken ? pass_req_q.mirror : head_req_q.mirror;
  assign stay_head_mirror_row = head_taken ? pass_req_q.mirror_row : head_req_q.mirror_row;
  assign stay_head_valid      = head_taken ? pass_valid_q : head_valid_q;
  assign stay_head_is_read    = head_taken ? pass_is_read_q : head_is_read_q;
  assign stay_pass_valid   = pass_valid_q && !head_taken && !pass_taken;

  // Admit a direction while the registers hold no request of it
  logic allow_read_s0;
  logic allow_write_s0;

  assign allow_read_s0  = !stay_head_valid || (!stay_pass_valid && !stay_head_is_read);
  assign allow_write_s0 = !stay_head_valid || (!stay_pass_valid && stay_head_is_read);

  // Judge the hold of a waiting host write a cycle ahead. While no column is
  // at the restart limit no write can be held, and the write grant does not
  // wait for the address map. Otherwise a write goes on the verdict taken in
  // the cycle before, unless that cycle restarted a copy, because only a
  // restart can turn a write into a held one.
  logic hold_known_q;
  logic hold_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_known_q <= 1'b0;
      hold_seen_q  <= 1'b0;
    end else begin
      hold_known_q <= host_map_wr_valid && !map_host_wr_ready;
      hold_seen_q  <= write_hold_s0;
    end
  end

  // Arbitrate one request per cycle
  logic                    write_turn_q;
  logic [SCRUB_WAIT_W-1:0] scrub_wait_q;
  logic                    internal_is_read_s0;
  logic                    write_clear_s0;
  logic                    scrub_urgent_s0;
  logic [             3:0] case_read_s0;
  logic [             3:0] case_write_s0;
  logic [             3:0] case_internal_s0;

  assign internal_is_read_s0 = internal_is_copy_s0 ? lmc_req_is_read(seq_map_copy_req.kind) :
                                                     lmc_req_is_read(scrub_map_req.kind);
  assign write_clear_s0      = !write_limit_any ||
                               (hold_known_q && !hold_seen_q && !map_seq_copy_restart);
  assign scrub_urgent_s0     = 32'(scrub_wait_q) >= SCRUB_WAIT_MAX;

  // Work out the grants for all four values of the room flags and select by
  // the flags last, because they arrive late from the queue's readies. An
  // urgent scrub request whose direction has no room keeps host traffic out
  // until it has room, so that its wait stays bounded.
  always_comb begin
    for (int room = 0; room < 4; room++) begin
      logic room_read;
      logic room_write;
      logic room_internal;
      logic read_request;
      logic write_request;
      room_read               = room[0];
      room_write              = room[1];
      room_internal           = internal_is_read_s0 ? room_read : room_write;
      read_request            = host_map_rd_valid && room_read;
      write_request           = host_map_wr_valid && room_write && write_clear_s0;
      case_read_s0[room]      = 1'b0;
      case_write_s0[room]     = 1'b0;
      case_internal_s0[room]  = 1'b0;
      if (internal_is_copy_s0 && internal_valid_s0 && room_internal) begin
        case_internal_s0[room] = 1'b1;
      end else if (!internal_is_copy_s0 && internal_valid_s0 && room_internal &&
                   (scrub_urgent_s0 || !(read_request || write_request))) begin
        case_internal_s0[room] = 1'b1;
      end else if (!(internal_is_copy_s0 && internal_valid_s0) && scrub_map_valid && scrub_urgent_s0) begin
        case_internal_s0[room] = 1'b0;
      end else if (read_request && write_request) begin
        case_write_s0[room] = write_turn_q;
        case_read_s0[room]  = !write_turn_q;
      end else begin
        case_write_s0[room] = write_request;
        case_read_s0[room]  = read_request;
      end
    end
  end

  assign grant_read_s0     = case_read_s0[{allow_write_s0, allow_read_s0}];
  assign grant_write_s0    = case_write_s0[{allow_write_s0, allow_read_s0}];
  assign grant_internal_s0 = case_internal_s0[{allow_write_s0, allow_read_s0}];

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
    end else if ((grant_read_s0 || grant_write_s0) && !scrub_urgent_s0) begin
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
      next_req_s0.waited    = lmc_wait_step(host_map_rd.waited);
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
      next_req_s0.waited     = lmc_wait_step(host_map_wr.waited);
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

  // Compare each candidate with the request it would wait behind, and pick
  // the answer by the grant. A mirrored write also covers its spare-row line.
  logic read_meets_head_s0;
  logic write_meets_head_s0;
  logic internal_meets_head_s0;
  logic next_meets_head_s0;
  logic next_is_read_s0;

  assign read_meets_head_s0     = lines_meet(read_addr_s0, 1'b0, '0, stay_head_addr, stay_head_mirror,
                                             stay_head_mirror_row);
  assign write_meets_head_s0    = lines_meet(write_addr_s0, write_mirror_s0, seq_map_copy_window.spare_row,
                                             stay_head_addr, stay_head_mirror, stay_head_mirror_row);
  assign internal_meets_head_s0 = lines_meet(internal_addr_s0, 1'b0, '0, stay_head_addr, stay_head_mirror,
                                             stay_head_mirror_row);
  assign next_meets_head_s0     = grant_read_s0 ? read_meets_head_s0 :
                                  grant_write_s0 ? write_meets_head_s0 : internal_meets_head_s0;
  assign next_is_read_s0        = grant_read_s0 || (grant_internal_s0 && internal_is_read_s0);

  // Age the held host requests, while internal requests keep zero
  lmc_req_t head_req_aged;
  lmc_req_t pass_req_aged;

  always_comb begin
    head_req_aged        = head_req_q;
    head_req_aged.waited = is_host_kind(head_req_q.kind) ? lmc_wait_step(head_req_q.waited) : '0;
    pass_req_aged        = pass_req_q;
    pass_req_aged.waited = is_host_kind(pass_req_q.kind) ? lmc_wait_step(pass_req_q.waited) : '0;
  end

  // Count a ready as room for the next head only in a cycle that offered the
  // other direction or nothing. An offer of the head's own direction takes
  // the entry that the ready reports, and the queue may then be full.
  logic read_room_left;
  logic write_room_left;

  assign read_room_left  = queue_map_rd_ready && !(head_valid_q && offer_is_read_q);
  assign write_room_left = queue_map_wr_ready && !(head_valid_q && !offer_is_read_q);

  // Decide the contents of the next cycle
  logic     load_head_s0;
  logic     load_pass_s0;
  logic     head_valid_next;
  logic     head_is_read_next;
  logic     head_ready_now;
  logic     head_seen_next;
  logic     pass_valid_next;
  logic     pass_is_read_next;
  logic     pass_allowed_next;
  logic     offer_pass_next;
  lmc_req_t offer_req_next;

  assign load_head_s0      = next_valid_s0 && !stay_head_valid;
  assign load_pass_s0      = next_valid_s0 && stay_head_valid;
  assign head_valid_next   = stay_head_valid || load_head_s0;
  assign head_is_read_next = load_head_s0 ? next_is_read_s0 : stay_head_is_read;
  assign head_ready_now    = head_is_read_next ? read_room_left : write_room_left;
  assign head_seen_next    = (head_valid_q && !head_taken && head_seen_q) || head_ready_now;
  assign pass_valid_next   = stay_pass_valid || load_pass_s0;
  assign pass_is_read_next = load_pass_s0 ? next_is_read_s0 : pass_is_read_q;
  assign pass_allowed_next = load_pass_s0 ? !next_meets_head_s0 : pass_allowed_q;
  assign offer_pass_next   = pass_valid_next && pass_allowed_next && !head_seen_next;

  always_comb begin
    if (offer_pass_next) begin
      offer_req_next = load_pass_s0 ? next_req_s0 : pass_req_aged;
    end else if (load_head_s0) begin
      offer_req_next = next_req_s0;
    end else begin
      offer_req_next = head_taken ? pass_req_aged : head_req_aged;
    end
  end

  // Register the head, the passing request, the offer and the idle flags
  // The power flag stays low for a cycle after the head leaves, because the
  // scheduler's own idle flag sees a new queue entry a cycle late.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q    <= 1'b0;
      head_is_read_q  <= 1'b0;
      head_seen_q     <= 1'b0;
      pass_valid_q    <= 1'b0;
      pass_is_read_q  <= 1'b0;
      pass_allowed_q  <= 1'b0;
      offer_pass_q    <= 1'b0;
      offer_is_read_q <= 1'b0;
      map_seq_idle    <= 1'b1;
      map_pwr_idle    <= 1'b1;
    end else begin
      head_valid_q    <= head_valid_next;
      head_is_read_q  <= head_is_read_next;
      head_seen_q     <= head_seen_next;
      pass_valid_q    <= pass_valid_next;
      pass_is_read_q  <= pass_is_read_next;
      pass_allowed_q  <= pass_allowed_next;
      offer_pass_q    <= offer_pass_next;
      offer_is_read_q <= offer_pass_next ? pass_is_read_next : head_is_read_next;
      map_seq_idle    <= !head_valid_next;
      map_pwr_idle    <= !head_valid_next && !head_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (load_head_s0) begin
      head_req_q <= next_req_s0;
    end else if (head_taken) begin
      head_req_q <= pass_req_aged;
    end else if (head_valid_q) begin
      head_req_q.waited <= head_req_aged.waited;
    end
    if (load_pass_s0) begin
      pass_req_q <= next_req_s0;
    end else if (pass_valid_q) begin
      pass_req_q.waited <= pass_req_aged.waited;
    end
    if (head_valid_next) begin
      offer_req_q <= offer_req_next;
    end
  end

endmodule
