// Address map assertions

module lmc_addr_map_checker
  import lmc_pkg::*;
(
  input logic             clk,
  input logic             rst_n,
  input logic             host_map_rd_valid,
  input logic             map_host_rd_ready,
  input logic             host_map_wr_valid,
  input logic             map_host_wr_ready,
  input logic             scrub_map_valid,
  input logic             map_scrub_ready,
  input logic             seq_map_copy_valid,
  input logic             map_seq_copy_ready,
  input logic             copy_window_active,
  input logic             map_seq_copy_restart,
  input lmc_req_t         map_queue_req,
  input logic             map_queue_valid,
  input logic             queue_map_rd_ready,
  input logic             queue_map_wr_ready,
  input logic             map_seq_idle,
  input logic             map_pwr_idle,
  input logic             write_hold_s0,
  input lmc_req_t         head_req_q,
  input logic             head_valid_q,
  input lmc_req_t         pass_req_q,
  input logic             pass_valid_q,
  input logic             offer_pass_q,
  input logic             copy_turn,
  input logic             allow_read_s0,
  input logic             allow_write_s0,
  input logic             internal_allowed_s0
);

  localparam int unsigned SCRUB_WAIT_MAX = 8;

  function automatic bit reads(lmc_req_kind_e kind);
    return kind inside {LMC_REQ_HOST_RD, LMC_REQ_SCRUB_RD, LMC_REQ_COPY_RD};
  endfunction

  function automatic bit from_host(lmc_req_kind_e kind);
    return kind inside {LMC_REQ_HOST_RD, LMC_REQ_HOST_WR};
  endfunction

  // Request without its wait count, which moves while the request is held
  function automatic lmc_req_t unaged(lmc_req_t req);
    lmc_req_t result;
    result        = req;
    result.waited = '0;
    return result;
  endfunction

  // Wait count one cycle on
  function automatic logic [LMC_WAIT_W-1:0] aged(lmc_req_t req);
    return from_host(req.kind) ? lmc_wait_step(req.waited) : '0;
  endfunction

  // Lines that each request touches, the spare row of a mirrored write included
  function automatic bit share_line(lmc_req_t first, lmc_req_t second);
    lmc_dram_addr_t first_lines [2];
    lmc_dram_addr_t second_lines[2];
    first_lines[0]      = first.addr;
    first_lines[1]      = first.addr;
    first_lines[1].row  = first.mirror ? first.mirror_row : first.addr.row;
    second_lines[0]     = second.addr;
    second_lines[1]     = second.addr;
    second_lines[1].row = second.mirror ? second.mirror_row : second.addr.row;
    foreach (first_lines[i]) begin
      foreach (second_lines[j]) begin
        if (first_lines[i] == second_lines[j]) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  logic head_ready;
  logic head_taken;
  logic offered_taken;
  logic head_ready_before;

  assign head_ready    = head_valid_q && (reads(head_req_q.kind) ? queue_map_rd_ready :
                                                                   queue_map_wr_ready);
  assign offered_taken = map_queue_valid && (reads(map_queue_req.kind) ? queue_map_rd_ready :
                                                                         queue_map_wr_ready);
  assign head_taken    = offered_taken && !offer_pass_q;

  // Note whether the head has seen its direction ready before
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_ready_before <= 1'b0;
    end else begin
      head_ready_before <= head_valid_q && !head_taken && (head_ready_before || head_ready);
    end
  end

  // Track whether the head has seen room in its own queue. A ready seen in a
  // cycle whose offer had the same direction is that offer's entry, not room.
  logic read_room;
  logic write_room;
  logic read_room_q;
  logic write_room_q;
  logic head_stayed_q;
  logic head_room_seen;
  logic head_room_seen_q;

  assign read_room      = queue_map_rd_ready && !(map_queue_valid && reads(map_queue_req.kind));
  assign write_room     = queue_map_wr_ready && !(map_queue_valid && !reads(map_queue_req.kind));
  assign head_room_seen = head_valid_q && ((head_stayed_q && head_room_seen_q) ||
                                           (reads(head_req_q.kind) ? read_room_q : write_room_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_room_q      <= 1'b0;
      write_room_q     <= 1'b0;
      head_stayed_q    <= 1'b0;
      head_room_seen_q <= 1'b0;
    end else begin
      read_room_q      <= read_room;
      write_room_q     <= write_room;
      head_stayed_q    <= head_valid_q && !head_taken;
      head_room_seen_q <= head_room_seen;
    end
  end

  // Held requests stay put until the queue takes them
  a_head_stable : assert property (@(posedge clk) disable iff (!rst_n)
    head_valid_q && !head_taken |=> head_valid_q && $stable(unaged(head_req_q)));

  a_pass_stable : assert property (@(posedge clk) disable iff (!rst_n)
    pass_valid_q && !head_taken && !(offer_pass_q && offered_taken)
    |=> pass_valid_q && $stable(unaged(pass_req_q)));

  // Held host requests count every cycle, and internal requests count nothing
  a_head_ages : assert property (@(posedge clk) disable iff (!rst_n)
    head_valid_q && !head_taken |=> head_req_q.waited == aged($past(head_req_q)));

  a_pass_ages : assert property (@(posedge clk) disable iff (!rst_n)
    pass_valid_q && !head_taken && !(offer_pass_q && offered_taken)
    |=> pass_req_q.waited == aged($past(pass_req_q)));

  a_internal_unaged : assert property (@(posedge clk) disable iff (!rst_n)
    map_queue_valid && !from_host(map_queue_req.kind) |-> map_queue_req.waited == '0);

  // At most one request of each direction waits, the oldest in the head
  a_pass_behind_head : assert property (@(posedge clk) disable iff (!rst_n)
    pass_valid_q |-> head_valid_q && (reads(head_req_q.kind) != reads(pass_req_q.kind)));

  // A request passes only a blocked request of the other direction and another line
  a_pass_rule : assert property (@(posedge clk) disable iff (!rst_n)
    offer_pass_q |-> pass_valid_q && !share_line(head_req_q, pass_req_q));

  // A request of the other direction and another line is offered until the head has seen room
  a_pass_offered : assert property (@(posedge clk) disable iff (!rst_n)
    pass_valid_q |-> offer_pass_q == (!share_line(head_req_q, pass_req_q) && !head_room_seen));

  a_offer_source : assert property (@(posedge clk) disable iff (!rst_n)
    map_queue_valid |-> (map_queue_req == (offer_pass_q ? pass_req_q : head_req_q)));

  // The oldest request goes by the second cycle in which its direction is ready
  a_head_progress : assert property (@(posedge clk) disable iff (!rst_n)
    head_ready && head_ready_before |-> head_taken);

  // One request enters the stage per cycle
  a_one_grant : assert property (@(posedge clk) disable iff (!rst_n)
    $onehot0({host_map_rd_valid && map_host_rd_ready,
              host_map_wr_valid && map_host_wr_ready,
              scrub_map_valid && map_scrub_ready,
              seq_map_copy_valid && map_seq_copy_ready}));

  // Ready only for a direction with room
  a_read_needs_room : assert property (@(posedge clk) disable iff (!rst_n)
    map_host_rd_ready |-> allow_read_s0);

  a_write_needs_room : assert property (@(posedge clk) disable iff (!rst_n)
    map_host_wr_ready |-> allow_write_s0);

  a_internal_needs_room : assert property (@(posedge clk) disable iff (!rst_n)
    (map_seq_copy_ready || map_scrub_ready) |-> internal_allowed_s0);

  // A write blocked in the head never holds back a read, and the reverse
  a_read_room_past_write : assert property (@(posedge clk) disable iff (!rst_n)
    head_valid_q && !pass_valid_q && !reads(head_req_q.kind) |-> allow_read_s0);

  a_write_room_past_read : assert property (@(posedge clk) disable iff (!rst_n)
    head_valid_q && !pass_valid_q && reads(head_req_q.kind) |-> allow_write_s0);

  // A held host write is never taken
  a_hold_blocks_write : assert property (@(posedge clk) disable iff (!rst_n)
    map_host_wr_ready |-> !write_hold_s0);

  // Copy requests pass whatever host write is held
  a_copy_bypass : assert property (@(posedge clk) disable iff (!rst_n)
    copy_turn && seq_map_copy_valid && internal_allowed_s0 |-> map_seq_copy_ready);

  // Mirrors come only from host writes inside a copy window
  a_mirror_source : assert property (@(posedge clk) disable iff (!rst_n)
    map_queue_valid && map_queue_req.mirror |-> map_queue_req.kind == LMC_REQ_HOST_WR);

  a_restart_in_window : assert property (@(posedge clk) disable iff (!rst_n)
    map_seq_copy_restart |-> $past(copy_window_active));

  a_idle_empty : assert property (@(posedge clk) disable iff (!rst_n)
    map_seq_idle == !(head_valid_q || pass_valid_q));

  // The power flag also covers the cycle after a request leaves for its queue
  a_power_idle_empty : assert property (@(posedge clk) disable iff (!rst_n)
    map_pwr_idle |-> !map_queue_valid && !$past(map_queue_valid));

  // Count grants a scrub request loses to host traffic
  int unsigned scrub_lost;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_lost <= 0;
    end else if (!scrub_map_valid || map_scrub_ready) begin
      scrub_lost <= 0;
    end else if (!seq_map_copy_valid && ((map_host_rd_ready && host_map_rd_valid) ||
                                         (map_host_wr_ready && host_map_wr_valid))) begin
      scrub_lost <= scrub_lost + 1;
    end
  end

  a_scrub_bounded : assert property (@(posedge clk) disable iff (!rst_n)
    scrub_lost <= SCRUB_WAIT_MAX);

endmodule

bind lmc_addr_map lmc_addr_map_checker u_checker (
  .clk                  (clk),
  .rst_n                (rst_n),
  .host_map_rd_valid    (host_map_rd_valid),
  .map_host_rd_ready    (map_host_rd_ready),
  .host_map_wr_valid    (host_map_wr_valid),
  .map_host_wr_ready    (map_host_wr_ready),
  .scrub_map_valid      (scrub_map_valid),
  .map_scrub_ready      (map_scrub_ready),
  .seq_map_copy_valid   (seq_map_copy_valid),
  .map_seq_copy_ready   (map_seq_copy_ready),
  .copy_window_active   (seq_map_copy_window.active),
  .map_seq_copy_restart (map_seq_copy_restart),
  .map_queue_req        (map_queue_req),
  .map_queue_valid      (map_queue_valid),
  .queue_map_rd_ready   (queue_map_rd_ready),
  .queue_map_wr_ready   (queue_map_wr_ready),
  .map_seq_idle         (map_seq_idle),
  .map_pwr_idle         (map_pwr_idle),
  .write_hold_s0        (write_hold_s0),
  .head_req_q           (head_req_q),
  .head_valid_q         (head_valid_q),
  .pass_req_q           (pass_req_q),
  .pass_valid_q         (pass_valid_q),
  .offer_pass_q         (offer_pass_q),
  .copy_turn            (copy_turn_q),
  .allow_read_s0        (allow_read_s0),
  .allow_write_s0       (allow_write_s0),
  .internal_allowed_s0  (internal_is_read_s0 ? allow_read_s0 : allow_write_s0)
);
