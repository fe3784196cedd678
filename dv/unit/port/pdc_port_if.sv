// Signals of one port's read and write side and of its two channels
interface pdc_port_if (
  input logic clk
);
  logic          rst_n;
  logic [1279:0] cfg;

  // AXI
  logic [7:0]    arid;
  logic [33:0]   araddr;
  logic [7:0]    arlen;
  logic [2:0]    arsize;
  logic [1:0]    arburst;
  logic          arlock;
  logic [3:0]    arqos;
  logic          arvalid;
  logic          arready;
  logic [7:0]    rid;
  logic [255:0]  rdata;
  logic [1:0]    rresp;
  logic          rlast;
  logic          rvalid;
  logic          rready;
  logic [7:0]    awid;
  logic [33:0]   awaddr;
  logic [7:0]    awlen;
  logic [2:0]    awsize;
  logic [1:0]    awburst;
  logic          awlock;
  logic [3:0]    awqos;
  logic          awvalid;
  logic          awready;
  logic [255:0]  wdata;
  logic [31:0]   wstrb;
  logic          wlast;
  logic          wvalid;
  logic          wready;
  logic [7:0]    bid;
  logic [1:0]    bresp;
  logic          bvalid;
  logic          bready;

  // requests to the channels
  logic          rd_valid;
  logic [1:0]    rd_ready_ch;
  logic          rd_ch;
  logic [3:0]    rd_bank;
  logic [17:0]   rd_row;
  logic [4:0]    rd_line;
  logic [1:0]    rd_gmask;
  logic [9:0]    rd_slot;
  logic [1:0]    rd_urg;
  logic          rd_disp;
  logic          wr_valid;
  logic [1:0]    wr_ready_ch;
  logic          wr_ch;
  logic [3:0]    wr_bank;
  logic [17:0]   wr_row;
  logic [4:0]    wr_line;
  logic [1:0]    wr_gmask;
  logic [511:0]  wr_data;
  logic [63:0]   wr_strb;
  logic [1:0]    wr_urg;
  logic [1:0]    adm_wr_done;

  // data from the channels
  logic [1:0]    rdata_valid;
  logic [3:0]    rdata_port;
  logic [9:0]    rdata_slot;
  logic [511:0]  rdata_data;
  logic [1:0]    fwd_valid;
  logic [1:0]    fwd_ready;
  logic [3:0]    fwd_port;
  logic [9:0]    fwd_slot;
  logic [511:0]  fwd_data;
endinterface
