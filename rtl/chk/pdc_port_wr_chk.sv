// Protocol, access, limit and B order rules of pdc_port_wr
module pdc_port_wr_chk (
  input logic         clk,
  input logic         rst_n,
  input logic [7:0]   s_awid,
  input logic [33:0]  s_awaddr,
  input logic [7:0]   s_awlen,
  input logic [2:0]   s_awsize,
  input logic [1:0]   s_awburst,
  input logic         s_awlock,
  input logic [3:0]   s_awqos,
  input logic         s_awvalid,
  input logic         s_awready,
  input logic [255:0] s_wdata,
  input logic [31:0]  s_wstrb,
  input logic         s_wlast,
  input logic         s_wvalid,
  input logic         s_wready,
  input logic [7:0]   s_bid,
  input logic [1:0]   s_bresp,
  input logic         s_bvalid,
  input logic         s_bready,
  input logic         prt_wr_valid,
  input logic         prt_wr_ready,
  input logic         prt_wr_ch,
  input logic [3:0]   prt_wr_bank,
  input logic [17:0]  prt_wr_row,
  input logic [4:0]   prt_wr_line,
  input logic [1:0]   prt_wr_gmask,
  input logic [511:0] prt_wr_data,
  input logic [63:0]  prt_wr_strb,
  input logic [1:0]   prt_wr_urg,
  input logic [1:0]   adm_wr_done,
  input logic         wrp_burst_end,
  input logic         wrp_burst_tok,
  input logic         wrp_merge_last
);

  logic [4:0]  outstanding;
  logic [7:0]  aw_id[16];
  logic [3:0]  aw_wr;
  logic [3:0]  aw_rd;
  logic [15:0] handed;
  logic [15:0] admitted;
  logic [15:0] mark[16];
  logic [3:0]  mark_wr;
  logic [3:0]  mark_rd;
  logic signed [15:0] slack;

  assign slack = $signed(admitted - mark[mark_rd]);

  // AW order, handed and admitted accesses
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding <= '0;
      aw_wr       <= '0;
      aw_rd       <= '0;
      handed      <= '0;
      admitted    <= '0;
      mark_wr     <= '0;
      mark_rd     <= '0;
    end else begin
      outstanding <= outstanding + 5'(s_awvalid && s_awready) - 5'(s_bvalid && s_bready);
      handed      <= handed + 16'(prt_wr_valid && prt_wr_ready);
      admitted    <= admitted + 16'(adm_wr_done[0]) + 16'(adm_wr_done[1]);
      if (s_awvalid && s_awready) begin
        aw_id[aw_wr] <= s_awid;
        aw_wr        <= aw_wr + 1;
      end
      if (s_bvalid && s_bready) begin
        aw_rd   <= aw_rd + 1;
        mark_rd <= mark_rd + 1;
      end
      if (wrp_burst_end) begin
        mark[mark_wr] <= handed + 16'(!wrp_burst_tok && prt_wr_ready);
        mark_wr       <= mark_wr + 1;
      end
    end
  end

  // reset
  // A reset that is low from time zero gives the flops no edge, so they settle only at the
  // first clock edge. The check starts one edge later.
  a_reset_quiet: assert property (@(posedge clk)
    !rst_n ##1 !rst_n |-> !s_awready && !s_wready && !s_bvalid && !prt_wr_valid)
    else $error("write READY or VALID during reset");

  // handshakes
  a_aw_stable: assert property (@(posedge clk) disable iff (!rst_n)
    s_awvalid && !s_awready |=> s_awvalid
      && $stable({s_awid, s_awaddr, s_awlen, s_awsize, s_awburst, s_awlock, s_awqos}))
    else $error("AW changed while waiting for AWREADY");

  a_w_stable: assert property (@(posedge clk) disable iff (!rst_n)
    s_wvalid && !s_wready |=> s_wvalid && $stable({s_wdata, s_wstrb, s_wlast}))
    else $error("W changed while waiting for WREADY");

  a_b_stable: assert property (@(posedge clk) disable iff (!rst_n)
    s_bvalid && !s_bready |=> s_bvalid && $stable({s_bid, s_bresp}))
    else $error("B changed while waiting for BREADY");

  a_req_stable: assert property (@(posedge clk) disable iff (!rst_n)
    prt_wr_valid && !prt_wr_ready |=> prt_wr_valid
      && $stable({prt_wr_ch, prt_wr_bank, prt_wr_row, prt_wr_line, prt_wr_gmask, prt_wr_data,
                  prt_wr_strb, prt_wr_urg}))
    else $error("write request changed while waiting for ready");

  // accesses
  a_gmask: assert property (@(posedge clk) disable iff (!rst_n)
    prt_wr_valid |-> prt_wr_gmask != 2'b00)
    else $error("write access with an empty granule mask");

  a_strb_in_mask: assert property (@(posedge clk) disable iff (!rst_n)
    prt_wr_valid |-> (prt_wr_gmask[0] || prt_wr_strb[31:0] == 32'd0)
      && (prt_wr_gmask[1] || prt_wr_strb[63:32] == 32'd0))
    else $error("write strobes outside the granule mask %b", prt_wr_gmask);

  a_wlast: assert property (@(posedge clk) disable iff (!rst_n)
    s_wvalid && s_wready |-> s_wlast == wrp_merge_last)
    else $error("WLAST does not match AWLEN");

  // limit and order
  a_limit: assert property (@(posedge clk) disable iff (!rst_n) outstanding <= 5'd16)
    else $error("%0d write bursts outstanding", outstanding);

  a_limit_ready: assert property (@(posedge clk) disable iff (!rst_n)
    outstanding == 5'd16 |-> !s_awready)
    else $error("AWREADY high with 16 write bursts outstanding");

  a_b_order: assert property (@(posedge clk) disable iff (!rst_n)
    s_bvalid |-> s_bid == aw_id[aw_rd])
    else $error("B of ID %0d out of AW order, expected ID %0d", s_bid, aw_id[aw_rd]);

  a_b_admitted: assert property (@(posedge clk) disable iff (!rst_n)
    s_bvalid |-> slack >= 0)
    else $error("B before every access of its burst was admitted");

endmodule

bind pdc_port_wr pdc_port_wr_chk u_pdc_port_wr_chk (
  .clk          (clk),
  .rst_n        (rst_n),
  .s_awid       (s_awid),
  .s_awaddr     (s_awaddr),
  .s_awlen      (s_awlen),
  .s_awsize     (s_awsize),
  .s_awburst    (s_awburst),
  .s_awlock     (s_awlock),
  .s_awqos      (s_awqos),
  .s_awvalid    (s_awvalid),
  .s_awready    (s_awready),
  .s_wdata      (s_wdata),
  .s_wstrb      (s_wstrb),
  .s_wlast      (s_wlast),
  .s_wvalid     (s_wvalid),
  .s_wready     (s_wready),
  .s_bid        (s_bid),
  .s_bresp      (s_bresp),
  .s_bvalid     (s_bvalid),
  .s_bready     (s_bready),
  .prt_wr_valid (prt_wr_valid),
  .prt_wr_ready (prt_wr_ready),
  .prt_wr_ch    (prt_wr_ch),
  .prt_wr_bank  (prt_wr_bank),
  .prt_wr_row   (prt_wr_row),
  .prt_wr_line  (prt_wr_line),
  .prt_wr_gmask (prt_wr_gmask),
  .prt_wr_data  (prt_wr_data),
  .prt_wr_strb  (prt_wr_strb),
  .prt_wr_urg   (prt_wr_urg),
  .adm_wr_done  (adm_wr_done),
  .wrp_burst_end(wrp_adv_s1 && wrp_last_s1),
  .wrp_burst_tok(wrp_tok_s1),
  .wrp_merge_last  (wrp_merge_last)
);
