// Live-sparing copy window at the sparing stage

module lmc_map_copy_window
  import lmc_pkg::*;
#(
  parameter int unsigned RESTART_LIMIT = 4
) (
  input  logic                 clk,
  input  logic                 rst_n,
  // Columns are tracked from the copy requests that pass this stage, so the
  // engine's own next_col is not needed here
  /* verilator lint_off UNUSEDSIGNAL */
  input  lmc_copy_window_t     seq_map_copy_window,
  /* verilator lint_on UNUSEDSIGNAL */
  input  lmc_dram_addr_t       write_addr_s0,
  output logic                 write_mirror_s0,
  output logic                 write_hold_s0,
  output logic                 write_limit_any,
  input  lmc_req_kind_e        internal_kind_s0,
  input  lmc_dram_addr_t       internal_addr_s0,
  output logic                 internal_drop_s0,
  input  logic                 write_load_s0,
  input  logic                 internal_load_s0,
  output logic                 map_seq_copy_restart,
  output logic [LMC_COL_W-1:0] map_seq_restart_col
);

  localparam int unsigned COLUMNS   = 1 << LMC_COL_W;
  localparam int unsigned RESTART_W = $clog2(RESTART_LIMIT + 1);

  logic [COLUMNS-1:0]                copied_q;
  logic [COLUMNS-1:0]                read_in_q;
  logic [COLUMNS-1:0][RESTART_W-1:0] restarts_q;
  logic [COLUMNS-1:0]                at_limit_next;

  logic                 write_in_window;
  logic                 internal_in_window;
  logic [LMC_COL_W-1:0] write_col;
  logic                 write_restart_s0;
  logic [LMC_COL_W-1:0] internal_col;
  logic                 copy_read_s0;
  logic                 copy_write_s0;
  logic                 scrub_write_s0;

  // Compare both candidates with the source row
  assign write_in_window = seq_map_copy_window.active
                           && (write_addr_s0.layer == seq_map_copy_window.layer)
                           && ({write_addr_s0.bank_group, write_addr_s0.bank}
                               == seq_map_copy_window.bank)
                           && (write_addr_s0.row == seq_map_copy_window.row);
  assign internal_in_window = seq_map_copy_window.active
                              && (internal_addr_s0.layer == seq_map_copy_window.layer)
                              && ({internal_addr_s0.bank_group, internal_addr_s0.bank}
                                  == seq_map_copy_window.bank)
                              && (internal_addr_s0.row == seq_map_copy_window.row);

  // Classify the host write by its column
  assign write_col       = write_addr_s0.col;
  assign write_mirror_s0 = write_in_window && copied_q[write_col];
  assign write_hold_s0   = write_in_window && !copied_q[write_col]
                           && (32'(restarts_q[write_col]) >= RESTART_LIMIT);
  assign write_restart_s0 = write_in_window && !copied_q[write_col]
                            && !write_hold_s0 && read_in_q[write_col];

  // Classify the internal request
  assign internal_col   = internal_addr_s0.col;
  assign copy_read_s0   = seq_map_copy_window.active && (internal_kind_s0 == LMC_REQ_COPY_RD);
  assign copy_write_s0  = seq_map_copy_window.active && (internal_kind_s0 == LMC_REQ_COPY_WR);
  assign scrub_write_s0 = (internal_kind_s0 == LMC_REQ_SCRUB_WB) && internal_in_window;

  // Drop a copy write whose read was restarted, and scrub write-backs to the source row.
  // The copy engine may present the old copy write in the cycle the restart pulse
  // reaches it, and that line predates the host write.
  assign internal_drop_s0 = (copy_write_s0 && !read_in_q[internal_col]) || scrub_write_s0;

  // Track every column of the window
  for (genvar column = 0; column < COLUMNS; column++) begin : g_column
    logic restart_here;
    logic read_here;
    logic write_here;

    assign restart_here = write_load_s0 && write_restart_s0
                          && (write_col == LMC_COL_W'(column));
    assign read_here    = internal_load_s0 && copy_read_s0
                          && (internal_col == LMC_COL_W'(column));
    assign write_here   = internal_load_s0 && copy_write_s0 && read_in_q[column]
                          && (internal_col == LMC_COL_W'(column));

    assign at_limit_next[column] = seq_map_copy_window.active &&
                                   (32'(restarts_q[column]) + 32'(restart_here) >= RESTART_LIMIT);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        copied_q[column]   <= 1'b0;
        read_in_q[column]  <= 1'b0;
        restarts_q[column] <= '0;
      end else if (!seq_map_copy_window.active) begin
        copied_q[column]   <= 1'b0;
        read_in_q[column]  <= 1'b0;
        restarts_q[column] <= '0;
      end else if (restart_here) begin
        read_in_q[column]  <= 1'b0;
        restarts_q[column] <= restarts_q[column] + RESTART_W'(1);
      end else if (read_here) begin
        read_in_q[column] <= 1'b1;
      end else if (write_here) begin
        copied_q[column]  <= 1'b1;
        read_in_q[column] <= 1'b0;
      end
    end
  end

  // Flag a column at the restart limit from the next state, so that the
  // arbiter knows in the same cycle whether any host write may be held
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_limit_any <= 1'b0;
    end else begin
      write_limit_any <= (at_limit_next != '0);
    end
  end

  // Ask the copy engine to restart the column
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_seq_copy_restart <= 1'b0;
      map_seq_restart_col  <= '0;
    end else begin
      map_seq_copy_restart <= write_load_s0 && write_restart_s0;
      if (write_load_s0 && write_restart_s0) begin
        map_seq_restart_col <= write_col;
      end
    end
  end

endmodule
