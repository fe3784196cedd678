// APB protocol and crossing handshake of pdc_apb_cdc
module pdc_apb_cdc_chk (
    input logic        pclk,
    input logic        presetn,
    input logic        clk,
    input logic        rst_n,
    input logic        ctrl_rst_p_n,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [11:0] paddr,
    input logic [31:0] pwdata,
    input logic        pready,
    input logic        pslverr,
    input logic        xfer_req_p,
    input logic        xfer_ack_p,
    input logic        xfer_write_p,
    input logic [11:0] xfer_addr_p,
    input logic [31:0] xfer_wdata_p,
    input logic        xfer_req_c,
    input logic        xfer_ack_c,
    input logic        reg_req
);

  // APB master rules
  a_enable_needs_select :
  assert property (@(posedge pclk) disable iff (!presetn) penable |-> psel)
  else $error("penable without psel");

  a_setup_then_access :
  assert property (@(posedge pclk) disable iff (!presetn) psel && !penable |=> psel && penable)
  else $error("setup phase not followed by access phase");

  a_access_stable :
  assert property (@(posedge pclk) disable iff (!presetn) psel && penable && !pready |=> $stable(
      {pwrite, paddr, pwdata}
  ) && psel)
  else $error("APB signals changed during a waited access");

  // APB slave rules
  a_ready_in_access :
  assert property (@(posedge pclk) disable iff (!presetn) pready |-> psel && penable)
  else $error("pready outside an access phase");

  a_ready_one_cycle :
  assert property (@(posedge pclk) disable iff (!presetn) pready |=> !pready)
  else $error("pready held for two cycles");

  a_error_with_ready :
  assert property (@(posedge pclk) disable iff (!presetn) pslverr |-> pready)
  else $error("pslverr without pready");

  // The pclk copy of the controller reset comes from a synchronizer behind another one. When
  // the first stage starts at its reset value it gives the second no edge, so the second and
  // the crossing flops keep their random start values until the first pclk edge. We check the
  // crossing only once that reset has been seen low at a pclk edge.
  logic ctrl_reset_seen_p;

  initial ctrl_reset_seen_p = 1'b0;

  always @(posedge pclk) begin
    if (!ctrl_rst_p_n) ctrl_reset_seen_p <= 1'b1;
  end

  // four-phase order, pclk side
  a_req_rise :
  assert property (@(posedge pclk) disable iff (!ctrl_rst_p_n || !ctrl_reset_seen_p) $rose(
      xfer_req_p
  ) |-> !$past(
      xfer_ack_p
  ))
  else $error("request raised before the last acknowledge fell");

  a_req_fall :
  assert property (@(posedge pclk) disable iff (!ctrl_rst_p_n || !ctrl_reset_seen_p) $fell(
      xfer_req_p
  ) |-> $past(
      xfer_ack_p
  ))
  else $error("request dropped before its acknowledge");

  a_payload_stable :
  assert property (@(posedge pclk) disable iff (!ctrl_rst_p_n || !ctrl_reset_seen_p) $past(
      xfer_req_p || xfer_ack_p
  ) |-> $stable(
      {xfer_write_p, xfer_addr_p, xfer_wdata_p}
  ))
  else $error("crossing payload changed while the crossing was busy");

  a_payload_whole :
  assert property (@(posedge pclk) disable iff (!ctrl_rst_p_n || !ctrl_reset_seen_p) $rose(
      xfer_req_p
  ) |-> {xfer_write_p, xfer_addr_p, xfer_wdata_p} == $past(
      {pwrite, paddr, pwdata}
  ))
  else $error("request raised with a payload other than the APB access of its edge");

  // four-phase order, clk side
  a_ack_rise :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(xfer_ack_c) |-> $past(xfer_req_c))
  else $error("acknowledge raised without a request");

  a_ack_fall :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(xfer_ack_c) |-> !$past(xfer_req_c))
  else $error("acknowledge dropped while the request is up");

  a_one_access :
  assert property (@(posedge clk) disable iff (!rst_n) reg_req |=> !reg_req ##1 !reg_req)
  else $error("second register access before the first was answered");

endmodule

bind pdc_apb_cdc pdc_apb_cdc_chk u_pdc_apb_cdc_chk (
    .pclk        (pclk),
    .presetn     (presetn),
    .clk         (clk),
    .rst_n       (rst_n),
    .ctrl_rst_p_n(ctrl_rst_p_n),
    .psel        (psel),
    .penable     (penable),
    .pwrite      (pwrite),
    .paddr       (paddr),
    .pwdata      (pwdata),
    .pready      (pready),
    .pslverr     (pslverr),
    .xfer_req_p  (xfer_req_p),
    .xfer_ack_p  (xfer_ack_p),
    .xfer_write_p(xfer_write_p),
    .xfer_addr_p (xfer_addr_p),
    .xfer_wdata_p(xfer_wdata_p),
    .xfer_req_c  (xfer_req_c),
    .xfer_ack_c  (xfer_ack_c),
    .reg_req     (reg_req)
);
