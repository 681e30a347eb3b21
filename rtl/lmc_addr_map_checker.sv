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
  input logic             map_queue_taken,
  input logic             map_seq_idle,
  input logic             write_hold_s0,
  input logic             load_s0
);

  localparam int unsigned SCRUB_WAIT_MAX = 8;

  // Output register holds until the queue takes it
  a_output_stable : assert property (@(posedge clk) disable iff (!rst_n)
    map_queue_valid && !map_queue_taken |=> map_queue_valid && $stable(map_queue_req));

  // One request enters the stage per cycle
  a_one_grant : assert property (@(posedge clk) disable iff (!rst_n)
    $onehot0({host_map_rd_valid && map_host_rd_ready,
              host_map_wr_valid && map_host_wr_ready,
              scrub_map_valid && map_scrub_ready,
              seq_map_copy_valid && map_seq_copy_ready}));

  // Ready only when the output register can load
  a_ready_needs_room : assert property (@(posedge clk) disable iff (!rst_n)
    (map_host_rd_ready || map_host_wr_ready || map_scrub_ready || map_seq_copy_ready)
    |-> load_s0);

  // A held host write is never taken
  a_hold_blocks_write : assert property (@(posedge clk) disable iff (!rst_n)
    map_host_wr_ready |-> !write_hold_s0);

  // Copy requests pass whatever host write is held
  a_copy_bypass : assert property (@(posedge clk) disable iff (!rst_n)
    seq_map_copy_valid && load_s0 |-> map_seq_copy_ready);

  // Mirrors come only from host writes inside a copy window
  a_mirror_source : assert property (@(posedge clk) disable iff (!rst_n)
    map_queue_valid && map_queue_req.mirror |-> map_queue_req.kind == LMC_REQ_HOST_WR);

  a_restart_in_window : assert property (@(posedge clk) disable iff (!rst_n)
    map_seq_copy_restart |-> $past(copy_window_active));

  a_idle_empty : assert property (@(posedge clk) disable iff (!rst_n)
    map_seq_idle == !map_queue_valid);

  // Count stage loads a scrub request loses to host traffic
  int unsigned scrub_lost;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_lost <= 0;
    end else if (!scrub_map_valid || map_scrub_ready) begin
      scrub_lost <= 0;
    end else if (load_s0 && !seq_map_copy_valid) begin
      scrub_lost <= scrub_lost + 1;
    end
  end

  a_scrub_bounded : assert property (@(posedge clk) disable iff (!rst_n)
    scrub_lost <= SCRUB_WAIT_MAX);

endmodule

bind lmc_addr_map lmc_addr_map_checker u_checker (
  .clk                 (clk),
  .rst_n               (rst_n),
  .host_map_rd_valid   (host_map_rd_valid),
  .map_host_rd_ready   (map_host_rd_ready),
  .host_map_wr_valid   (host_map_wr_valid),
  .map_host_wr_ready   (map_host_wr_ready),
  .scrub_map_valid     (scrub_map_valid),
  .map_scrub_ready     (map_scrub_ready),
  .seq_map_copy_valid  (seq_map_copy_valid),
  .map_seq_copy_ready  (map_seq_copy_ready),
  .copy_window_active  (seq_map_copy_window.active),
  .map_seq_copy_restart (map_seq_copy_restart),
  .map_queue_req       (map_queue_req),
  .map_queue_valid     (map_queue_valid),
  .map_queue_taken     (map_queue_taken),
  .map_seq_idle        (map_seq_idle),
  .write_hold_s0       (write_hold_s0),
  .load_s0             (load_s0)
);
