`include "pdc_widths.vh"

// Protocol, access and slot rules of pdc_port_rd
module pdc_port_rd_chk (
  input logic                                               clk,
  input logic                                               rst_n,
  input logic [`PDC_AXI_ID_W-1:0]                           s_arid,
  input logic [`PDC_AXI_ADDR_W-1:0]                         s_araddr,
  input logic [`PDC_AXI_LEN_W-1:0]                          s_arlen,
  input logic [`PDC_AXI_SIZE_W-1:0]                         s_arsize,
  input logic [`PDC_AXI_BURST_W-1:0]                        s_arburst,
  input logic                                               s_arlock,
  input logic [`PDC_AXI_QOS_W-1:0]                          s_arqos,
  input logic                                               s_arvalid,
  input logic                                               s_arready,
  input logic                                               prt_rd_valid,
  input logic                                               prt_rd_ready,
  input logic                                               prt_rd_ch,
  input logic [`PDC_BANK_W-1:0]                             prt_rd_bank,
  input logic [`PDC_ROW_W-1:0]                              prt_rd_row,
  input logic [`PDC_LINE_COL_W-1:0]                         prt_rd_line,
  input logic [`PDC_GMASK_W-1:0]                            prt_rd_gmask,
  input logic [`PDC_LINE_GRANS*`PDC_SLOT_W-1:0]             prt_rd_slot,
  input logic [`PDC_URG_W-1:0]                              prt_rd_urg,
  input logic                                               rdp_resv_valid,
  input logic                                               rdp_resv_ch,
  input logic                                               rdp_resv_pair,
  input logic [`PDC_LINE_GRANS*`PDC_SLOT_W-1:0]             rdp_resv_slot,
  input logic [`PDC_LINE_GRANS*(`PDC_GRAN_SHIFT+1)-1:0]     rdp_resv_beats,
  input logic [`PDC_NUM_CH-1:0]                             rrt_slot_vld,
  input logic [`PDC_NUM_CH-1:0]                             rrt_slot_pair,
  input logic [`PDC_NUM_CH*`PDC_LINE_GRANS*`PDC_SLOT_W-1:0] rrt_slot_idx,
  input logic                                               rrt_retire
);

  `include "pdc_params.vh"

  localparam int SLOTS_W = PDC_LINE_GRANS * PDC_SLOT_W;
  localparam int CH_SLOT_W = 1 + PDC_SLOT_W;
  localparam int BEATS_W = PDC_GRAN_SHIFT + 1;
  localparam int GRAN_BEATS = 1 << PDC_GRAN_SHIFT;
  localparam int OUT_W = $clog2(PDC_RD_OUTSTANDING + 1);

  logic [OUT_W-1:0]                    outstanding;
  logic [PDC_NUM_CH*PDC_RDB_SLOTS-1:0] reserved;
  logic [CH_SLOT_W-1:0]                request_slot[PDC_LINE_GRANS];
  logic [CH_SLOT_W-1:0]                resv_first;
  logic [CH_SLOT_W-1:0]                resv_second;
  logic [PDC_SLOT_W-1:0]               offer_low;
  logic [PDC_SLOT_W-1:0]               offer_high;
  logic [BEATS_W-1:0]                  beats_first;
  logic [BEATS_W-1:0]                  beats_second;
  logic                                request_fire;
  logic                                slots_reserved;

  // reservations not yet requested, in order
  logic                                pend_pair[2];
  logic [SLOTS_W-1:0]                  pend_slot[2];
  logic                                pend_ch[2];
  logic [1:0]                          pend_count;
  logic                                pend_wr;

  assign request_slot[0] = {prt_rd_ch, prt_rd_slot[0+:PDC_SLOT_W]};
  assign request_slot[1] = {prt_rd_ch, prt_rd_slot[PDC_SLOT_W+:PDC_SLOT_W]};
  assign resv_first      = {rdp_resv_ch, rdp_resv_slot[0+:PDC_SLOT_W]};
  assign resv_second     = {rdp_resv_ch, rdp_resv_slot[PDC_SLOT_W+:PDC_SLOT_W]};
  assign offer_low       = rrt_slot_idx[rdp_resv_ch*SLOTS_W+:PDC_SLOT_W];
  assign offer_high      = rrt_slot_idx[rdp_resv_ch*SLOTS_W+PDC_SLOT_W+:PDC_SLOT_W];
  assign beats_first     = rdp_resv_beats[0+:BEATS_W];
  assign beats_second    = rdp_resv_beats[BEATS_W+:BEATS_W];
  assign request_fire    = prt_rd_valid && prt_rd_ready;
  assign pend_wr         = pend_count == 2'd2 || (pend_count == 2'd1 && !request_fire);
  assign slots_reserved  = (!prt_rd_gmask[0] || reserved[request_slot[0]])
                        && (!prt_rd_gmask[1] || reserved[request_slot[1]]);

  // bursts from AR to RLAST, and slots reserved but not yet requested
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding <= '0;
      reserved    <= '0;
      pend_count  <= '0;
    end else begin
      outstanding <= outstanding + OUT_W'(s_arvalid && s_arready) - OUT_W'(rrt_retire);
      if (request_fire && prt_rd_gmask[0]) reserved[request_slot[0]] <= 1'b0;
      if (request_fire && prt_rd_gmask[1]) reserved[request_slot[1]] <= 1'b0;
      if (rdp_resv_valid) reserved[resv_first] <= 1'b1;
      if (rdp_resv_valid && rdp_resv_pair) reserved[resv_second] <= 1'b1;

      if (request_fire) begin
        pend_pair[0]  <= pend_pair[1];
        pend_slot[0]  <= pend_slot[1];
        pend_ch[0]    <= pend_ch[1];
      end
      if (rdp_resv_valid) begin
        pend_pair[pend_wr] <= rdp_resv_pair;
        pend_slot[pend_wr] <= rdp_resv_slot;
        pend_ch[pend_wr]   <= rdp_resv_ch;
      end
      pend_count <= pend_count + 2'(rdp_resv_valid) - 2'(request_fire);
    end
  end

  // reset
  // A reset that is low from time zero gives the flops no edge, so they settle only at the
  // first clock edge. The check starts one edge later.
  a_reset_quiet: assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !s_arready && !prt_rd_valid)
    else $error("AR ready or read request during reset");

  // handshakes
  a_ar_stable: assert property (@(posedge clk) disable iff (!rst_n)
    s_arvalid && !s_arready |=> s_arvalid
      && $stable({s_arid, s_araddr, s_arlen, s_arsize, s_arburst, s_arlock, s_arqos}))
    else $error("AR changed while waiting for ARREADY");

  a_req_stable: assert property (@(posedge clk) disable iff (!rst_n)
    prt_rd_valid && !prt_rd_ready |=> prt_rd_valid
      && $stable({prt_rd_ch, prt_rd_bank, prt_rd_row, prt_rd_line, prt_rd_gmask, prt_rd_slot,
                  prt_rd_urg}))
    else $error("read request changed while waiting for ready");

  // outstanding limit
  a_limit: assert property (@(posedge clk) disable iff (!rst_n)
    int'(outstanding) <= PDC_RD_OUTSTANDING)
    else $error("%0d read bursts outstanding", outstanding);

  a_limit_ready: assert property (@(posedge clk) disable iff (!rst_n)
    int'(outstanding) == PDC_RD_OUTSTANDING |-> !s_arready)
    else $error("ARREADY high with %0d read bursts outstanding", PDC_RD_OUTSTANDING);

  // accesses
  a_gmask: assert property (@(posedge clk) disable iff (!rst_n)
    prt_rd_valid |-> prt_rd_gmask != '0)
    else $error("read access with an empty granule mask");

  a_slots_before_request: assert property (@(posedge clk) disable iff (!rst_n)
    prt_rd_valid |-> slots_reserved)
    else $error("read access on channel %0d, mask %b, slots %h without both reservations",
                prt_rd_ch, prt_rd_gmask, prt_rd_slot);

  // A one-granule access carries its slot in the field of its granule, while the reservation
  // has it in the low field.
  a_request_order: assert property (@(posedge clk) disable iff (!rst_n)
    prt_rd_valid |-> pend_count != 2'd0 && prt_rd_ch == pend_ch[0]
      && (pend_pair[0] ? prt_rd_gmask == '1 && prt_rd_slot == pend_slot[0]
                       : prt_rd_gmask != '1
                         && prt_rd_slot[prt_rd_gmask[1]*PDC_SLOT_W+:PDC_SLOT_W]
                            == pend_slot[0][0+:PDC_SLOT_W]))
    else $error("read access out of reservation order");

  // slots
  a_slot_offered: assert property (@(posedge clk) disable iff (!rst_n)
    rdp_resv_valid |-> rrt_slot_vld[rdp_resv_ch] && rdp_resv_slot[0+:PDC_SLOT_W] == offer_low)
    else $error("slot %0d of channel %0d reserved without an offer", rdp_resv_slot[0+:PDC_SLOT_W],
                rdp_resv_ch);

  a_pair_offered: assert property (@(posedge clk) disable iff (!rst_n)
    rdp_resv_valid && rdp_resv_pair |-> rrt_slot_pair[rdp_resv_ch]
      && rdp_resv_slot[PDC_SLOT_W+:PDC_SLOT_W] == offer_high && offer_high != offer_low)
    else $error("second slot %0d of channel %0d reserved without an offer",
                rdp_resv_slot[PDC_SLOT_W+:PDC_SLOT_W], rdp_resv_ch);

  a_slot_once: assert property (@(posedge clk) disable iff (!rst_n)
    rdp_resv_valid |-> !reserved[resv_first] && (!rdp_resv_pair || !reserved[resv_second]))
    else $error("slot of channel %0d reserved twice", rdp_resv_ch);

  a_beats: assert property (@(posedge clk) disable iff (!rst_n)
    rdp_resv_valid |-> beats_first != '0 && int'(beats_first) <= GRAN_BEATS
      && (!rdp_resv_pair || (beats_second != '0 && int'(beats_second) <= GRAN_BEATS)))
    else $error("granule with %0d or %0d beats", beats_first, beats_second);

endmodule

bind pdc_port_rd pdc_port_rd_chk u_pdc_port_rd_chk (
  .clk           (clk),
  .rst_n         (rst_n),
  .s_arid        (s_arid),
  .s_araddr      (s_araddr),
  .s_arlen       (s_arlen),
  .s_arsize      (s_arsize),
  .s_arburst     (s_arburst),
  .s_arlock      (s_arlock),
  .s_arqos       (s_arqos),
  .s_arvalid     (s_arvalid),
  .s_arready     (s_arready),
  .prt_rd_valid  (prt_rd_valid),
  .prt_rd_ready  (prt_rd_ready),
  .prt_rd_ch     (prt_rd_ch),
  .prt_rd_bank   (prt_rd_bank),
  .prt_rd_row    (prt_rd_row),
  .prt_rd_line   (prt_rd_line),
  .prt_rd_gmask  (prt_rd_gmask),
  .prt_rd_slot   (prt_rd_slot),
  .prt_rd_urg    (prt_rd_urg),
  .rdp_resv_valid(rdp_resv_valid),
  .rdp_resv_ch   (rdp_resv_ch),
  .rdp_resv_pair (rdp_resv_pair),
  .rdp_resv_slot (rdp_resv_slot),
  .rdp_resv_beats(rdp_resv_beats),
  .rrt_slot_vld  (rrt_slot_vld),
  .rrt_slot_pair (rrt_slot_pair),
  .rrt_slot_idx  (rrt_slot_idx),
  .rrt_retire    (rrt_retire)
);
