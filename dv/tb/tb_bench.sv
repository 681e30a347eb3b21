// Loimaa-MC testbench of one controller or two on one APB bus

// Hold both benches in one binary, so that the design is compiled once. The test named on
// the command line starts the clocks of one of them, and the other stays still.
module tb_bench;

  tb_top u_single ();

  tb_dual u_dual ();

endmodule
