`include "pdc_widths.vh"

// Protocol, access, limit and B order rules of pdc_port_wr
module pdc_port_wr_chk (
  input logic                        clk,
  input logic                        rst_n,
  input logic [`PDC_AXI_ID_W-1:0]    s_awid,
  input logic [`PDC_AXI_ADDR_W-1:0]  s_awaddr,
  input logic [`PDC_AXI_LEN_W-1:0]   s_awlen,
  input logic [`PDC_AXI_SIZE_W-1:0]  s_awsize,
  input logic [`PDC_AXI_BURST_W-1:0] s_awburst,
  input logic                        s_awlock,
  input logic [`PDC_AXI_QOS_W-1:0]   s_awqos,
  input logic                        s_awvalid,
  input logic                        s_awready,
  input logic [`PDC_AXI_DATA_W-1:0]  s_wdata,
  input logic [`PDC_AXI_STRB_W-1:0]  s_wstrb,
  input logic                        s_wlast,
  input logic                        s_wvalid,
  input logic                        s_wready,
  input logic [`PDC_AXI_ID_W-1:0]    s_bid,
  input logic [`PDC_AXI_RESP_W-1:0]  s_bresp,
  input logic                        s_bvalid,
  input logic                        s_bready,
  input logic                        prt_wr_valid,
  input logic                        prt_wr_ready,
  input logic                        prt_wr_ch,
  input logic [`PDC_BANK_W-1:0]      prt_wr_bank,
  input logic [`PDC_ROW_W-1:0]       prt_wr_row,
  input logic [`PDC_LINE_COL_W-1:0]  prt_wr_line,
  input logic [`PDC_GMASK_W-1:0]     prt_wr_gmask,
  input logic [`PDC_LINE_W-1:0]      prt_wr_data,
  input logic [`PDC_LINE_MASK_W-1:0] prt_wr_strb,
  input logic [`PDC_URG_W-1:0]       prt_wr_urg,
  input logic [`PDC_NUM_CH-1:0]      adm_wr_done,
  input logic                        wrp_burst_end,
  input logic                        wrp_burst_tok,
  input logic                        wrp_merge_last
);

  `include "pdc_params.vh"

  localparam int OUT_W = $clog2(PDC_WR_OUTSTANDING + 1);
  localparam int AW_IDX_W = $clog2(PDC_WR_OUTSTANDING);
  localparam int COUNT_W = 16;

  logic        [OUT_W-1:0]        outstanding;
  logic        [PDC_AXI_ID_W-1:0] aw_id      [PDC_WR_OUTSTANDING];
  logic        [AW_IDX_W-1:0]     aw_wr;
  logic        [AW_IDX_W-1:0]     aw_rd;
  logic        [COUNT_W-1:0]      handed;
  logic        [COUNT_W-1:0]      admitted;
  logic        [COUNT_W-1:0]      mark       [PDC_WR_OUTSTANDING];
  logic        [AW_IDX_W-1:0]     mark_wr;
  logic        [AW_IDX_W-1:0]     mark_rd;
  logic signed [COUNT_W-1:0]      slack;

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
      outstanding <= outstanding + OUT_W'(s_awvalid && s_awready) - OUT_W'(s_bvalid && s_bready);
      handed      <= handed + COUNT_W'(prt_wr_valid && prt_wr_ready);
      admitted    <= admitted + COUNT_W'(adm_wr_done[0]) + COUNT_W'(adm_wr_done[1]);
      if (s_awvalid && s_awready) begin
        aw_id[aw_wr] <= s_awid;
        aw_wr        <= aw_wr + 1;
      end
      if (s_bvalid && s_bready) begin
        aw_rd   <= aw_rd + 1;
        mark_rd <= mark_rd + 1;
      end
      if (wrp_burst_end) begin
        mark[mark_wr] <= handed + COUNT_W'(!wrp_burst_tok && prt_wr_ready);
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
    prt_wr_valid |-> prt_wr_gmask != '0)
    else $error("write access with an empty granule mask");

  a_strb_in_mask: assert property (@(posedge clk) disable iff (!rst_n)
    prt_wr_valid |-> (prt_wr_gmask[0] || prt_wr_strb[0+:PDC_MASK_W] == '0)
      && (prt_wr_gmask[1] || prt_wr_strb[PDC_MASK_W+:PDC_MASK_W] == '0))
    else $error("write strobes outside the granule mask %b", prt_wr_gmask);

  a_wlast: assert property (@(posedge clk) disable iff (!rst_n)
    s_wvalid && s_wready |-> s_wlast == wrp_merge_last)
    else $error("WLAST does not match AWLEN");

  // limit and order
  a_limit: assert property (@(posedge clk) disable iff (!rst_n)
    int'(outstanding) <= PDC_WR_OUTSTANDING)
    else $error("%0d write bursts outstanding", outstanding);

  a_limit_ready: assert property (@(posedge clk) disable iff (!rst_n)
    int'(outstanding) == PDC_WR_OUTSTANDING |-> !s_awready)
    else $error("AWREADY high with %0d write bursts outstanding", PDC_WR_OUTSTANDING);

  a_b_order: assert property (@(posedge clk) disable iff (!rst_n)
    s_bvalid |-> s_bid == aw_id[aw_rd])
    else $error("B of ID %0d out of AW order, expected ID %0d", s_bid, aw_id[aw_rd]);

  a_b_admitted: assert property (@(posedge clk) disable iff (!rst_n)
    s_bvalid |-> slack >= 0)
    else $error("B before every access of its burst was admitted");

endmodule

bind pdc_port_wr pdc_port_wr_chk u_pdc_port_wr_chk (
  .clk           (clk),
  .rst_n         (rst_n),
  .s_awid        (s_awid),
  .s_awaddr      (s_awaddr),
  .s_awlen       (s_awlen),
  .s_awsize      (s_awsize),
  .s_awburst     (s_awburst),
  .s_awlock      (s_awlock),
  .s_awqos       (s_awqos),
  .s_awvalid     (s_awvalid),
  .s_awready     (s_awready),
  .s_wdata       (s_wdata),
  .s_wstrb       (s_wstrb),
  .s_wlast       (s_wlast),
  .s_wvalid      (s_wvalid),
  .s_wready      (s_wready),
  .s_bid         (s_bid),
  .s_bresp       (s_bresp),
  .s_bvalid      (s_bvalid),
  .s_bready      (s_bready),
  .prt_wr_valid  (prt_wr_valid),
  .prt_wr_ready  (prt_wr_ready),
  .prt_wr_ch     (prt_wr_ch),
  .prt_wr_bank   (prt_wr_bank),
  .prt_wr_row    (prt_wr_row),
  .prt_wr_line   (prt_wr_line),
  .prt_wr_gmask  (prt_wr_gmask),
  .prt_wr_data   (prt_wr_data),
  .prt_wr_strb   (prt_wr_strb),
  .prt_wr_urg    (prt_wr_urg),
  .adm_wr_done   (adm_wr_done),
  .wrp_burst_end (wrp_adv_s1 && wrp_last_s1),
  .wrp_burst_tok (wrp_tok_s1),
  .wrp_merge_last(wrp_merge_last)
);
