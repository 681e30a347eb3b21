// AXI4 bus of the host port

interface lmc_axi_if
  import lmc_pkg::*;
(
  input logic clk,
  input logic rst_n
);

  logic [LMC_AXI_ID_WIDTH-1:0]   awid;
  logic [LMC_AXI_ADDR_WIDTH-1:0] awaddr;
  logic [7:0]                    awlen;
  logic [2:0]                    awsize;
  logic [1:0]                    awburst;
  logic                          awlock;
  logic [3:0]                    awcache;
  logic [2:0]                    awprot;
  logic [3:0]                    awqos;
  logic                          awvalid;
  logic                          awready;
  logic [LMC_AXI_DATA_WIDTH-1:0] wdata;
  logic [LMC_AXI_STRB_WIDTH-1:0] wstrb;
  logic                          wlast;
  logic                          wvalid;
  logic                          wready;
  logic [LMC_AXI_ID_WIDTH-1:0]   bid;
  logic [1:0]                    bresp;
  logic                          bvalid;
  logic                          bready;
  logic [LMC_AXI_ID_WIDTH-1:0]   arid;
  logic [LMC_AXI_ADDR_WIDTH-1:0] araddr;
  logic [7:0]                    arlen;
  logic [2:0]                    arsize;
  logic [1:0]                    arburst;
  logic                          arlock;
  logic [3:0]                    arcache;
  logic [2:0]                    arprot;
  logic [3:0]                    arqos;
  logic                          arvalid;
  logic                          arready;
  logic [LMC_AXI_ID_WIDTH-1:0]   rid;
  logic [LMC_AXI_DATA_WIDTH-1:0] rdata;
  logic [1:0]                    rresp;
  logic                          rlast;
  logic                          rvalid;
  logic                          rready;

endinterface
