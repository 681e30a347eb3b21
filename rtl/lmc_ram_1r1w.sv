// Two-port register-file wrapper

module lmc_ram_1r1w #(
  parameter int unsigned WIDTH = 64,
  parameter int unsigned DEPTH = 64,
  localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
  input  logic              clk,
  input  logic              write_enable,
  input  logic [ADDR_W-1:0] write_addr,
  input  logic [WIDTH-1:0]  write_data,
  input  logic              read_enable,
  input  logic [ADDR_W-1:0] read_addr,
  output logic [WIDTH-1:0]  read_data
);

`ifdef LMC_ASAP7_MACROS

  localparam int unsigned TILE_W = 64;
  localparam int unsigned TILES  = WIDTH / TILE_W;

  // Map onto 64x64 macros, which match this wrapper's only synthesized shape
  if (DEPTH != 64 || WIDTH % TILE_W != 0) begin : g_bad_shape
    $error("lmc_ram_1r1w: no macro for this shape");
  end

  for (genvar tile = 0; tile < TILES; tile++) begin : g_tile
    fakeregfile_64x64 u_macro (
      .rclk      (clk),
      .wclk      (clk),
      .ren_in    (read_enable),
      .raddr_in  (read_addr),
      .rdata_out (read_data[tile*TILE_W +: TILE_W]),
      .wen_in    (write_enable),
      .waddr_in  (write_addr),
      .wdata_in  (write_data[tile*TILE_W +: TILE_W]),
      .wmask_in  ({TILE_W{1'b1}})
    );
  end

`else

  logic [WIDTH-1:0] storage [DEPTH];

  // Write port
  always_ff @(posedge clk) begin
    if (write_enable) begin
      storage[write_addr] <= write_data;
    end
  end

  // Registered read, old data on a same-address write
  always_ff @(posedge clk) begin
    if (read_enable) begin
      read_data <= storage[read_addr];
    end
  end

`endif

endmodule
