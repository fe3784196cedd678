// One AXI4 slave port of pdc_top
interface pdc_axi_if (
  input logic clk
);

  // read address
  logic [7:0]   arid;
  logic [33:0]  araddr;
  logic [7:0]   arlen;
  logic [2:0]   arsize;
  logic [1:0]   arburst;
  logic         arlock;
  logic [3:0]   arqos;
  logic         arvalid;
  logic         arready;

  // read data
  logic [7:0]   rid;
  logic [255:0] rdata;
  logic [1:0]   rresp;
  logic         rlast;
  logic         rvalid;
  logic         rready;

  // write address
  logic [7:0]   awid;
  logic [33:0]  awaddr;
  logic [7:0]   awlen;
  logic [2:0]   awsize;
  logic [1:0]   awburst;
  logic         awlock;
  logic [3:0]   awqos;
  logic         awvalid;
  logic         awready;

  // write data
  logic [255:0] wdata;
  logic [31:0]  wstrb;
  logic         wlast;
  logic         wvalid;
  logic         wready;

  // write response
  logic [7:0]   bid;
  logic [1:0]   bresp;
  logic         bvalid;
  logic         bready;

endinterface
