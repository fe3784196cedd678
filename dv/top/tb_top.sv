// Top-level testbench of pdc_top
module tb_top;

  import pdc_tb_pkg::*;
  import pdc_top_env_pkg::*;

  logic clk = 0;
  logic pclk = 0;

  // Delays are in the default unit of 1 ps: 2 ns controller clock, APB clock unrelated at 3.3 ns
  always #1000 clk = ~clk;
  always #1650 pclk = ~pclk;

  pdc_top_sys_if sys (.clk(clk));
  pdc_apb_if apb (.pclk(pclk));
  pdc_axi_if axi0 (.clk(clk));
  pdc_axi_if axi1 (.clk(clk));
  pdc_axi_if axi2 (.clk(clk));
  pdc_axi_if axi3 (.clk(clk));
  pdc_dfi_ch_if dfi0 (.clk(clk));
  pdc_dfi_ch_if dfi1 (.clk(clk));

  // packed AXI ports
  wire [4*8-1:0] s_arid = {axi3.arid, axi2.arid, axi1.arid, axi0.arid};
  wire [4*34-1:0] s_araddr = {axi3.araddr, axi2.araddr, axi1.araddr, axi0.araddr};
  wire [4*8-1:0] s_arlen = {axi3.arlen, axi2.arlen, axi1.arlen, axi0.arlen};
  wire [4*3-1:0] s_arsize = {axi3.arsize, axi2.arsize, axi1.arsize, axi0.arsize};
  wire [4*2-1:0] s_arburst = {axi3.arburst, axi2.arburst, axi1.arburst, axi0.arburst};
  wire [3:0] s_arlock = {axi3.arlock, axi2.arlock, axi1.arlock, axi0.arlock};
  wire [4*4-1:0] s_arqos = {axi3.arqos, axi2.arqos, axi1.arqos, axi0.arqos};
  wire [3:0] s_arvalid = {axi3.arvalid, axi2.arvalid, axi1.arvalid, axi0.arvalid};
  wire [3:0] s_arready;
  wire [4*8-1:0] s_rid;
  wire [4*256-1:0] s_rdata;
  wire [4*2-1:0] s_rresp;
  wire [3:0] s_rlast;
  wire [3:0] s_rvalid;
  wire [3:0] s_rready = {axi3.rready, axi2.rready, axi1.rready, axi0.rready};
  wire [4*8-1:0] s_awid = {axi3.awid, axi2.awid, axi1.awid, axi0.awid};
  wire [4*34-1:0] s_awaddr = {axi3.awaddr, axi2.awaddr, axi1.awaddr, axi0.awaddr};
  wire [4*8-1:0] s_awlen = {axi3.awlen, axi2.awlen, axi1.awlen, axi0.awlen};
  wire [4*3-1:0] s_awsize = {axi3.awsize, axi2.awsize, axi1.awsize, axi0.awsize};
  wire [4*2-1:0] s_awburst = {axi3.awburst, axi2.awburst, axi1.awburst, axi0.awburst};
  wire [3:0] s_awlock = {axi3.awlock, axi2.awlock, axi1.awlock, axi0.awlock};
  wire [4*4-1:0] s_awqos = {axi3.awqos, axi2.awqos, axi1.awqos, axi0.awqos};
  wire [3:0] s_awvalid = {axi3.awvalid, axi2.awvalid, axi1.awvalid, axi0.awvalid};
  wire [3:0] s_awready;
  wire [4*256-1:0] s_wdata = {axi3.wdata, axi2.wdata, axi1.wdata, axi0.wdata};
  wire [4*32-1:0] s_wstrb = {axi3.wstrb, axi2.wstrb, axi1.wstrb, axi0.wstrb};
  wire [3:0] s_wlast = {axi3.wlast, axi2.wlast, axi1.wlast, axi0.wlast};
  wire [3:0] s_wvalid = {axi3.wvalid, axi2.wvalid, axi1.wvalid, axi0.wvalid};
  wire [3:0] s_wready;
  wire [4*8-1:0] s_bid;
  wire [4*2-1:0] s_bresp;
  wire [3:0] s_bvalid;
  wire [3:0] s_bready = {axi3.bready, axi2.bready, axi1.bready, axi0.bready};

  assign {axi3.arready, axi2.arready, axi1.arready, axi0.arready} = s_arready;
  assign {axi3.rid, axi2.rid, axi1.rid, axi0.rid} = s_rid;
  assign {axi3.rdata, axi2.rdata, axi1.rdata, axi0.rdata} = s_rdata;
  assign {axi3.rresp, axi2.rresp, axi1.rresp, axi0.rresp} = s_rresp;
  assign {axi3.rlast, axi2.rlast, axi1.rlast, axi0.rlast} = s_rlast;
  assign {axi3.rvalid, axi2.rvalid, axi1.rvalid, axi0.rvalid} = s_rvalid;
  assign {axi3.awready, axi2.awready, axi1.awready, axi0.awready} = s_awready;
  assign {axi3.wready, axi2.wready, axi1.wready, axi0.wready} = s_wready;
  assign {axi3.bid, axi2.bid, axi1.bid, axi0.bid} = s_bid;
  assign {axi3.bresp, axi2.bresp, axi1.bresp, axi0.bresp} = s_bresp;
  assign {axi3.bvalid, axi2.bvalid, axi1.bvalid, axi0.bvalid} = s_bvalid;

  // PHY bundles, channel c in [c*W +: W]
  wire [1:0] dfi_cmd_valid_ph0;
  wire [2*5-1:0] dfi_cmd_op_ph0;
  wire [2*4-1:0] dfi_cmd_bank_ph0;
  wire [2*18-1:0] dfi_cmd_row_ph0;
  wire [2*6-1:0] dfi_cmd_col_ph0;
  wire [1:0] dfi_cmd_ap_ph0;
  wire [1:0] dfi_cmd_valid_ph1;
  wire [2*5-1:0] dfi_cmd_op_ph1;
  wire [2*4-1:0] dfi_cmd_bank_ph1;
  wire [2*18-1:0] dfi_cmd_row_ph1;
  wire [2*6-1:0] dfi_cmd_col_ph1;
  wire [1:0] dfi_cmd_ap_ph1;
  wire [1:0] dfi_wrdata_en_ph0;
  wire [2*128-1:0] dfi_wrdata_ph0;
  wire [2*16-1:0] dfi_wrdata_mask_ph0;
  wire [1:0] dfi_wrdata_en_ph1;
  wire [2*128-1:0] dfi_wrdata_ph1;
  wire [2*16-1:0] dfi_wrdata_mask_ph1;
  wire [1:0] dfi_rddata_en_ph0;
  wire [1:0] dfi_rddata_en_ph1;
  wire [1:0] dfi_phyupd_ack;
  wire [1:0] dfi_ctrlupd_req;
  wire [1:0] dfi_init_start;
  wire [2*2-1:0] dfi_frequency;
  wire [1:0] dfi_lp_req;
  wire [2*4-1:0] dfi_lp_wakeup;
  wire [1:0] dfi_dram_clk_disable;
  wire [1:0] dfi_reset_n;

  pdc_top dut (
    .clk(clk),
    .rst_n(sys.rst_n),
    .pclk(pclk),
    .presetn(apb.presetn),
    .psel(apb.psel),
    .penable(apb.penable),
    .pwrite(apb.pwrite),
    .paddr(apb.paddr),
    .pwdata(apb.pwdata),
    .prdata(apb.prdata),
    .pready(apb.pready),
    .pslverr(apb.pslverr),
    .s_arid(s_arid),
    .s_araddr(s_araddr),
    .s_arlen(s_arlen),
    .s_arsize(s_arsize),
    .s_arburst(s_arburst),
    .s_arlock(s_arlock),
    .s_arqos(s_arqos),
    .s_arvalid(s_arvalid),
    .s_arready(s_arready),
    .s_rid(s_rid),
    .s_rdata(s_rdata),
    .s_rresp(s_rresp),
    .s_rlast(s_rlast),
    .s_rvalid(s_rvalid),
    .s_rready(s_rready),
    .s_awid(s_awid),
    .s_awaddr(s_awaddr),
    .s_awlen(s_awlen),
    .s_awsize(s_awsize),
    .s_awburst(s_awburst),
    .s_awlock(s_awlock),
    .s_awqos(s_awqos),
    .s_awvalid(s_awvalid),
    .s_awready(s_awready),
    .s_wdata(s_wdata),
    .s_wstrb(s_wstrb),
    .s_wlast(s_wlast),
    .s_wvalid(s_wvalid),
    .s_wready(s_wready),
    .s_bid(s_bid),
    .s_bresp(s_bresp),
    .s_bvalid(s_bvalid),
    .s_bready(s_bready),
    .dfi_cmd_valid_ph0(dfi_cmd_valid_ph0),
    .dfi_cmd_op_ph0(dfi_cmd_op_ph0),
    .dfi_cmd_bank_ph0(dfi_cmd_bank_ph0),
    .dfi_cmd_row_ph0(dfi_cmd_row_ph0),
    .dfi_cmd_col_ph0(dfi_cmd_col_ph0),
    .dfi_cmd_ap_ph0(dfi_cmd_ap_ph0),
    .dfi_cmd_valid_ph1(dfi_cmd_valid_ph1),
    .dfi_cmd_op_ph1(dfi_cmd_op_ph1),
    .dfi_cmd_bank_ph1(dfi_cmd_bank_ph1),
    .dfi_cmd_row_ph1(dfi_cmd_row_ph1),
    .dfi_cmd_col_ph1(dfi_cmd_col_ph1),
    .dfi_cmd_ap_ph1(dfi_cmd_ap_ph1),
    .dfi_wrdata_en_ph0(dfi_wrdata_en_ph0),
    .dfi_wrdata_ph0(dfi_wrdata_ph0),
    .dfi_wrdata_mask_ph0(dfi_wrdata_mask_ph0),
    .dfi_wrdata_en_ph1(dfi_wrdata_en_ph1),
    .dfi_wrdata_ph1(dfi_wrdata_ph1),
    .dfi_wrdata_mask_ph1(dfi_wrdata_mask_ph1),
    .dfi_rddata_en_ph0(dfi_rddata_en_ph0),
    .dfi_rddata_en_ph1(dfi_rddata_en_ph1),
    .dfi_rddata_valid_ph0({dfi1.dfi_rddata_valid_ph0, dfi0.dfi_rddata_valid_ph0}),
    .dfi_rddata_ph0({dfi1.dfi_rddata_ph0, dfi0.dfi_rddata_ph0}),
    .dfi_rddata_valid_ph1({dfi1.dfi_rddata_valid_ph1, dfi0.dfi_rddata_valid_ph1}),
    .dfi_rddata_ph1({dfi1.dfi_rddata_ph1, dfi0.dfi_rddata_ph1}),
    .dfi_phyupd_req({dfi1.dfi_phyupd_req, dfi0.dfi_phyupd_req}),
    .dfi_phyupd_ack(dfi_phyupd_ack),
    .dfi_ctrlupd_req(dfi_ctrlupd_req),
    .dfi_ctrlupd_ack({dfi1.dfi_ctrlupd_ack, dfi0.dfi_ctrlupd_ack}),
    .dfi_init_start(dfi_init_start),
    .dfi_frequency(dfi_frequency),
    .dfi_init_complete({dfi1.dfi_init_complete, dfi0.dfi_init_complete}),
    .dfi_lp_req(dfi_lp_req),
    .dfi_lp_wakeup(dfi_lp_wakeup),
    .dfi_lp_ack({dfi1.dfi_lp_ack, dfi0.dfi_lp_ack}),
    .dfi_dram_clk_disable(dfi_dram_clk_disable),
    .dfi_reset_n(dfi_reset_n),
    .irq(sys.irq)
  );

  // controller outputs into the two channel bundles
  `define PDC_TB_DFI_OUT(ch, vif) \
    assign vif.dfi_cmd_valid_ph0 = dfi_cmd_valid_ph0[ch]; \
    assign vif.dfi_cmd_op_ph0 = dfi_cmd_op_ph0[ch*5+:5]; \
    assign vif.dfi_cmd_bank_ph0 = dfi_cmd_bank_ph0[ch*4+:4]; \
    assign vif.dfi_cmd_row_ph0 = dfi_cmd_row_ph0[ch*18+:18]; \
    assign vif.dfi_cmd_col_ph0 = dfi_cmd_col_ph0[ch*6+:6]; \
    assign vif.dfi_cmd_ap_ph0 = dfi_cmd_ap_ph0[ch]; \
    assign vif.dfi_cmd_valid_ph1 = dfi_cmd_valid_ph1[ch]; \
    assign vif.dfi_cmd_op_ph1 = dfi_cmd_op_ph1[ch*5+:5]; \
    assign vif.dfi_cmd_bank_ph1 = dfi_cmd_bank_ph1[ch*4+:4]; \
    assign vif.dfi_cmd_row_ph1 = dfi_cmd_row_ph1[ch*18+:18]; \
    assign vif.dfi_cmd_col_ph1 = dfi_cmd_col_ph1[ch*6+:6]; \
    assign vif.dfi_cmd_ap_ph1 = dfi_cmd_ap_ph1[ch]; \
    assign vif.dfi_wrdata_en_ph0 = dfi_wrdata_en_ph0[ch]; \
    assign vif.dfi_wrdata_ph0 = dfi_wrdata_ph0[ch*128+:128]; \
    assign vif.dfi_wrdata_mask_ph0 = dfi_wrdata_mask_ph0[ch*16+:16]; \
    assign vif.dfi_wrdata_en_ph1 = dfi_wrdata_en_ph1[ch]; \
    assign vif.dfi_wrdata_ph1 = dfi_wrdata_ph1[ch*128+:128]; \
    assign vif.dfi_wrdata_mask_ph1 = dfi_wrdata_mask_ph1[ch*16+:16]; \
    assign vif.dfi_rddata_en_ph0 = dfi_rddata_en_ph0[ch]; \
    assign vif.dfi_rddata_en_ph1 = dfi_rddata_en_ph1[ch]; \
    assign vif.dfi_phyupd_ack = dfi_phyupd_ack[ch]; \
    assign vif.dfi_ctrlupd_req = dfi_ctrlupd_req[ch]; \
    assign vif.dfi_init_start = dfi_init_start[ch]; \
    assign vif.dfi_frequency = dfi_frequency[ch*2+:2]; \
    assign vif.dfi_lp_req = dfi_lp_req[ch]; \
    assign vif.dfi_lp_wakeup = dfi_lp_wakeup[ch*4+:4]; \
    assign vif.dfi_dram_clk_disable = dfi_dram_clk_disable[ch]; \
    assign vif.dfi_reset_n = dfi_reset_n[ch];

  `PDC_TB_DFI_OUT(0, dfi0)
  `PDC_TB_DFI_OUT(1, dfi1)
  `undef PDC_TB_DFI_OUT

  // issue-stage drops and queue levels for the cycle account
`ifndef PDC_GATE_NETLIST
  always @* begin
    pdc_top_pkg::issue_drop_wired = 1;
    pdc_top_pkg::issue_drops[0] = int'(dut.g_channel[0].u_channel.u_sched.iss_drop_count);
    pdc_top_pkg::issue_drops[1] = int'(dut.g_channel[1].u_channel.u_sched.iss_drop_count);
  end

  always @* begin
    pdc_top_pkg::queue_level_wired = 1;
    pdc_top_pkg::queue_level[0][0] = int'(dut.g_channel[0].u_channel.rdq_count);
    pdc_top_pkg::queue_level[0][1] = int'(dut.g_channel[0].u_channel.wrq_count);
    pdc_top_pkg::queue_level[1][0] = int'(dut.g_channel[1].u_channel.rdq_count);
    pdc_top_pkg::queue_level[1][1] = int'(dut.g_channel[1].u_channel.wrq_count);
  end
`endif

  initial begin
    pdc_top_env env;
    env = new(sys, apb, '{axi0, axi1, axi2, axi3}, dfi0, dfi1);
    env.run();
  end

endmodule
