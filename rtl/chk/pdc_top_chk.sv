// Global ownership and reset rules of pdc_top
module pdc_top_chk (
    input logic       clk,
    input logic       ctrl_rst_n,
    input logic       pclk,
    input logic       presetn,
    input logic       apb_rst_n,
    input logic       pready,
    input logic       pslverr,
    input logic [1:0] maint_gseq_own,
    input logic [1:0] fc_gseq_own,
    input logic [1:0] maint_cmd_valid,
    input logic [1:0] fc_cmd_valid,
    input logic [1:0] gseq_own,
    input logic [1:0] gseq_cmd_valid,
    input logic [3:0] s_arready,
    input logic [3:0] s_awready,
    input logic [3:0] s_wready,
    input logic [3:0] s_rvalid,
    input logic [3:0] s_bvalid,
    input logic [1:0] dfi_cmd_valid_ph0,
    input logic [1:0] dfi_cmd_valid_ph1,
    input logic [1:0] dfi_wrdata_en_ph0,
    input logic [1:0] dfi_wrdata_en_ph1,
    input logic [1:0] dfi_rddata_en_ph0,
    input logic [1:0] dfi_rddata_en_ph1,
    input logic [1:0] dfi_ctrlupd_req,
    input logic [1:0] dfi_init_start,
    input logic [1:0] dfi_lp_req,
    input logic [1:0] dfi_reset_n,
    input logic       irq
);

  a_one_owner :
  assert property (@(posedge clk) disable iff (!ctrl_rst_n) !((|maint_gseq_own) && (|fc_gseq_own)))
  else $error("two global owners");

  a_one_sender :
  assert property (@(posedge clk) disable iff (!ctrl_rst_n)
    !((|maint_cmd_valid) && (|fc_cmd_valid)))
  else $error("both sequencers drive the global command port");

  a_own_together :
  assert property (@(posedge clk) disable iff (!ctrl_rst_n) gseq_own[0] == gseq_own[1])
  else $error("global ownership differs between the channels");

  a_cmd_owned :
  assert property (@(posedge clk) disable iff (!ctrl_rst_n) (gseq_cmd_valid & ~gseq_own) == 2'b00)
  else $error("global command on a channel that is not owned");

  // Nothing is accepted, presented or driven while the controller side is in reset. The first
  // edge is skipped because a reset that is already low at time zero gives the flops no edge, so
  // they take their reset values only at that clock edge.
  logic reset_seen;
  logic apb_reset_seen;

  initial reset_seen = 1'b0;
  initial apb_reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!ctrl_rst_n) reset_seen <= 1'b1;
  end

  always @(posedge pclk) begin
    if (!apb_rst_n) apb_reset_seen <= 1'b1;
  end

  // AXI handshakes against the controller reset
  a_arready_reset :
  assert property (@(posedge clk) reset_seen && !ctrl_rst_n |-> s_arready == '0)
  else $error("ARREADY %b during the controller reset", s_arready);

  a_awready_reset :
  assert property (@(posedge clk) reset_seen && !ctrl_rst_n |-> s_awready == '0)
  else $error("AWREADY %b during the controller reset", s_awready);

  a_wready_reset :
  assert property (@(posedge clk) reset_seen && !ctrl_rst_n |-> s_wready == '0)
  else $error("WREADY %b during the controller reset", s_wready);

  a_rvalid_reset :
  assert property (@(posedge clk) reset_seen && !ctrl_rst_n |-> s_rvalid == '0)
  else $error("RVALID %b during the controller reset", s_rvalid);

  a_bvalid_reset :
  assert property (@(posedge clk) reset_seen && !ctrl_rst_n |-> s_bvalid == '0)
  else $error("BVALID %b during the controller reset", s_bvalid);

  // PHY and interrupt against the controller reset
  a_reset_quiet :
  assert property (@(posedge clk)
    reset_seen && !ctrl_rst_n |-> (dfi_cmd_valid_ph0 == '0) && (dfi_cmd_valid_ph1 == '0)
                 && (dfi_wrdata_en_ph0 == '0) && (dfi_wrdata_en_ph1 == '0)
                 && (dfi_rddata_en_ph0 == '0) && (dfi_rddata_en_ph1 == '0)
                 && (dfi_ctrlupd_req == '0) && (dfi_init_start == '0) && (dfi_lp_req == '0)
                 && (dfi_reset_n == '0) && !irq)
  else $error("a PHY output or irq is active during the controller reset");

  // PREADY is low while presetn is low and until its release has crossed into pclk. While the
  // controller is in reset, seen from pclk, an access may complete only with PSLVERR.
  a_pready_apb_reset :
  assert property (@(posedge pclk) apb_reset_seen && (!presetn || !apb_rst_n) |-> !pready && !pslverr)
  else $error("PREADY or PSLVERR during the APB reset");

  a_pready_ctrl_reset :
  assert property (@(posedge pclk) apb_reset_seen && reset_seen && !ctrl_rst_n && pready
                   |-> pslverr)
  else $error("APB access completed without PSLVERR during the controller reset");

endmodule

bind pdc_top pdc_top_chk u_pdc_top_chk (
    .clk              (clk),
    .ctrl_rst_n       (ctrl_rst_n),
    .pclk             (pclk),
    .presetn          (presetn),
    .apb_rst_n        (apb_rst_n),
    .pready           (pready),
    .pslverr          (pslverr),
    .maint_gseq_own   (maint_gseq_own),
    .fc_gseq_own      (fc_gseq_own),
    .maint_cmd_valid  (maint_cmd_valid),
    .fc_cmd_valid     (fc_cmd_valid),
    .gseq_own         (gseq_own),
    .gseq_cmd_valid   (gseq_cmd_valid),
    .s_arready        (s_arready),
    .s_awready        (s_awready),
    .s_wready         (s_wready),
    .s_rvalid         (s_rvalid),
    .s_bvalid         (s_bvalid),
    .dfi_cmd_valid_ph0(dfi_cmd_valid_ph0),
    .dfi_cmd_valid_ph1(dfi_cmd_valid_ph1),
    .dfi_wrdata_en_ph0(dfi_wrdata_en_ph0),
    .dfi_wrdata_en_ph1(dfi_wrdata_en_ph1),
    .dfi_rddata_en_ph0(dfi_rddata_en_ph0),
    .dfi_rddata_en_ph1(dfi_rddata_en_ph1),
    .dfi_ctrlupd_req  (dfi_ctrlupd_req),
    .dfi_init_start   (dfi_init_start),
    .dfi_lp_req       (dfi_lp_req),
    .dfi_reset_n      (dfi_reset_n),
    .irq              (irq)
);
