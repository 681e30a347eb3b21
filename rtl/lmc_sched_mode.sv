// Scheduler read and write mode

module lmc_sched_mode
  import lmc_pkg::*;
#(
    parameter int unsigned RD_ENTRIES = 64,
    parameter int unsigned WR_ENTRIES = 64
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  lmc_sched_cfg_t                  sched_cfg,
    input  logic           [           6:0] queue_sched_wr_count,
    input  logic           [RD_ENTRIES-1:0] rd_read_type_s0,
    input  logic           [RD_ENTRIES-1:0] rd_urgent_s0,
    input  logic           [WR_ENTRIES-1:0] wr_read_type_s0,
    input  logic           [WR_ENTRIES-1:0] wr_write_type_s0,
    input  logic           [WR_ENTRIES-1:0] wr_urgent_s0,
    input  logic           [RD_ENTRIES-1:0] rd_blocked_s0,
    input  logic           [WR_ENTRIES-1:0] wr_blocked_s0,
    input  logic                            col_issue_s0,
    input  logic                            col_none_s0,
    input  logic           [RD_ENTRIES-1:0] col_rd_sel_s0,
    input  logic           [WR_ENTRIES-1:0] col_wr_sel_s0,
    output logic                            mode_write_s0
);

  localparam logic [7:0] OWED_HOLD = 8'd96;

  logic                  mode_write_q;
  logic [           3:0] switch_count_q;
  logic [           3:0] switch_count_d;
  logic [RD_ENTRIES-1:0] rd_owed_q;
  logic [WR_ENTRIES-1:0] wr_owed_q;
  logic [RD_ENTRIES-1:0] rd_owed_d;
  logic [WR_ENTRIES-1:0] wr_owed_d;
  logic                  switch_hold;
  logic                  read_pending;
  logic                  write_pending;
  logic                  read_capped;
  logic                  write_capped;
  logic                  other_capped;
  logic                  age_switch;
  logic                  mark_switch;
  logic                  mode_change_s0;
  logic [RD_ENTRIES-1:0] rd_read_ready;
  logic [WR_ENTRIES-1:0] wr_read_ready;
  logic [WR_ENTRIES-1:0] wr_write_ready;
  logic [           7:0] hold_left_q;
  logic                  owed_pending;

  // Leave out requests that wait for a refresh, so they neither turn nor hold the direction
  assign rd_read_ready  = rd_read_type_s0 & ~rd_blocked_s0;
  assign wr_read_ready  = wr_read_type_s0 & ~wr_blocked_s0;
  assign wr_write_ready = wr_write_type_s0 & ~wr_blocked_s0;

  // Hold for owed requests for at most OWED_HOLD cycles while the other direction has a capped request.
  // Without the bound, owed requests piled on one bank keep every capped request of the other direction
  // waiting until the whole pile has issued. A shorter hold spends most of each turn on the turnaround and
  // on opening rows, and under a flood of both directions the waits grow instead.
  assign mode_write_s0 = mode_write_q;
  assign owed_pending  = |(rd_owed_q & ~rd_blocked_s0) || |(wr_owed_q & ~wr_blocked_s0);
  assign switch_hold   = owed_pending && ((hold_left_q != '0) || !other_capped);
  assign read_pending  = |rd_read_ready || |wr_read_ready;
  assign write_pending = |wr_write_ready;
  assign read_capped   = |(rd_urgent_s0 & rd_read_ready) || |(wr_urgent_s0 & wr_read_ready);
  assign write_capped  = |(wr_urgent_s0 & wr_write_ready);

  // Lower both marks by the excess of the high mark over the queue depth, so a full write queue always reaches
  // the high mark and a batch keeps the size that the two marks set
  localparam logic [6:0] WR_DEPTH = 7'(WR_ENTRIES);

  logic [6:0] high_mark;
  logic [6:0] low_mark;
  logic [6:0] mark_excess;

  always_comb begin
    mark_excess = (sched_cfg.wr_high_mark > WR_DEPTH) ? sched_cfg.wr_high_mark - WR_DEPTH : '0;
    high_mark   = sched_cfg.wr_high_mark - mark_excess;
    low_mark    = (sched_cfg.wr_low_mark > mark_excess) ? sched_cfg.wr_low_mark - mark_excess : '0;
  end

  // Decide the next direction
  always_comb begin
    other_capped = mode_write_q ? read_capped : write_capped;
    age_switch   = other_capped && (switch_count_q >= sched_cfg.switch_after);

    // Leave write mode at the low mark only below the high mark, so that no occupancy both enters and leaves.
    // Stay in write mode below the low mark while a write is past the cap and no read is.
    if (mode_write_q) begin
      mark_switch = !write_pending ||
                    ((queue_sched_wr_count <= low_mark) && (queue_sched_wr_count < high_mark) &&
                     read_pending && (read_capped || !write_capped));
    end else begin
      mark_switch = write_pending && ((queue_sched_wr_count >= high_mark) || !read_pending);
    end

    mode_change_s0 = !switch_hold && (age_switch || mark_switch);
  end

  // Owe a column to every entry that was past the cap at an age switch, and keep the direction until all are
  // picked or the hold runs out. An owed entry that waits for a refresh does not hold the direction, so the
  // direction can change under it, and it is then no longer owed. The switch count advances on column commands,
  // and on cycles in which the current direction has no column candidate, so a direction that cannot issue
  // does not keep a capped request of the other waiting.
  always_comb begin
    if (mode_change_s0 && age_switch) begin
      rd_owed_d = mode_write_q ? (rd_urgent_s0 & rd_read_ready) : '0;
      wr_owed_d = mode_write_q ? (wr_urgent_s0 & wr_read_ready) : (wr_urgent_s0 & wr_write_ready);
    end else if (mode_change_s0) begin
      rd_owed_d = '0;
      wr_owed_d = '0;
    end else begin
      rd_owed_d = rd_owed_q & (mode_write_q ? '0 : rd_read_type_s0) & ~(col_issue_s0 ? col_rd_sel_s0 : '0);
      wr_owed_d = wr_owed_q & (mode_write_q ? wr_write_type_s0 : wr_read_type_s0) &
                  ~(col_issue_s0 ? col_wr_sel_s0 : '0);
    end

    if (mode_change_s0 || !other_capped) begin
      switch_count_d = '0;
    end else if ((col_issue_s0 || col_none_s0) && (switch_count_q != '1)) begin
      switch_count_d = switch_count_q + 4'd1;
    end else begin
      switch_count_d = switch_count_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_write_q   <= 1'b0;
      switch_count_q <= '0;
      hold_left_q    <= '0;
      rd_owed_q      <= '0;
      wr_owed_q      <= '0;
    end else begin
      if (mode_change_s0) begin
        mode_write_q <= !mode_write_q;
      end
      if (mode_change_s0 && age_switch) begin
        hold_left_q <= OWED_HOLD;
      end else if (hold_left_q != '0) begin
        hold_left_q <= hold_left_q - 8'd1;
      end
      switch_count_q <= switch_count_d;
      rd_owed_q      <= rd_owed_d;
      wr_owed_q      <= wr_owed_d;
    end
  end

endmodule
