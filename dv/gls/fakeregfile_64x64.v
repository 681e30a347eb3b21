// Register-file macro model for gate-level simulation
module fakeregfile_64x64 (
  input             rclk,
  input             wclk,
  input             ren_in,
  input      [5:0]  raddr_in,
  output reg [63:0] rdata_out,
  input             wen_in,
  input      [5:0]  waddr_in,
  input      [63:0] wdata_in,
  input      [63:0] wmask_in
);
  reg [63:0] storage [0:63];

  // Write the masked bits
  always @(posedge wclk) begin
`ifndef VERILATOR
    // Spoil every word on an unknown enable or address, because the macro may write any of them
    if (wen_in === 1'bx || wen_in === 1'bz || (wen_in === 1'b1 && ^waddr_in === 1'bx)) begin
      for (int word = 0; word < 64; word++) storage[word] <= 64'bx;
    end else
`endif
    if (wen_in) begin
      storage[waddr_in] <= (storage[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // Register the read, old data on a same-address write
  always @(posedge rclk) begin
`ifndef VERILATOR
    // Return unknown data on an unknown enable or address
    if (ren_in === 1'bx || ren_in === 1'bz || (ren_in === 1'b1 && ^raddr_in === 1'bx)) begin
      rdata_out <= 64'bx;
    end else
`endif
    if (ren_in) begin
      rdata_out <= storage[raddr_in];
    end
  end
endmodule
