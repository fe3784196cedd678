// Protocol, access and slot rules of pdc_port_rd
module pdc_port_rd_chk (
  input logic        clk,
  input logic        rst_n,
  input logic [7:0]  s_arid,
  input logic [33:0] s_araddr,
  input logic [7:0]  s_arlen,
  input logic [2:0]  s_arsize,
  input logic [1:0]  s_arburst,
  input logic        s_arlock,
  input logic [3:0]  s_arqos,
  input logic        s_arvalid,
  input logic        s_arready,
  input logic        prt_rd_valid,
  input logic        prt_rd_ready,
  input logic        prt_rd_ch,
  input logic [3:0]  prt_rd_bank,
  input logic [17:0] prt_rd_row,
  input logic [4:0]  prt_rd_line,
  input logic [1:0]  prt_rd_gmask,
  input logic [9:0]  prt_rd_slot,
  input logic [1:0]  prt_rd_urg,
  input logic        rdp_resv_valid,
  input logic        rdp_resv_ch,
  input logic        rdp_resv_pair,
  input logic [9:0]  rdp_resv_slot,
  input logic [11:0] rdp_resv_beats,
  input logic [1:0]  rrt_slot_vld,
  input logic [1:0]  rrt_slot_pair,
  input logic [19:0] rrt_slot_idx,
  input logic        rrt_retire
);

  logic [5:0]  outstanding;
  logic [63:0] reserved;
  logic [5:0]  request_slot[2];
  logic [5:0]  resv_first;
  logic [5:0]  resv_second;
  logic [4:0]  offer_low;
  logic [4:0]  offer_high;
  logic        request_fire;
  logic        slots_reserved;

  // reservations not yet requested, in order
  logic        pend_pair[2];
  logic [9:0]  pend_slot[2];
  logic        pend_ch[2];
  logic [1:0]  pend_count;
  logic        pend_wr;

  assign request_slot[0] = {prt_rd_ch, prt_rd_slot[4:0]};
  assign request_slot[1] = {prt_rd_ch, prt_rd_slot[9:5]};
  assign resv_first      = {rdp_resv_ch, rdp_resv_slot[4:0]};
  assign resv_second     = {rdp_resv_ch, rdp_resv_slot[9:5]};
  assign offer_low       = rdp_resv_ch ? rrt_slot_idx[14:10] : rrt_slot_idx[4:0];
  assign offer_high      = rdp_resv_ch ? rrt_slot_idx[19:15] : rrt_slot_idx[9:5];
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
      outstanding <= outstanding + 6'(s_arvalid && s_arready) - 6'(rrt_retire);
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
  a_limit: assert property (@(posedge clk) disable iff (!rst_n) outstanding <= 6'd32)
    else $error("%0d read bursts outstanding", outstanding);

  a_limit_ready: assert property (@(posedge clk) disable iff (!rst_n)
    outstanding == 6'd32 |-> !s_arready)
    else $error("ARREADY high with 32 read bursts outstanding");

  // accesses
  a_gmask: assert property (@(posedge clk) disable iff (!rst_n)
    prt_rd_valid |-> prt_rd_gmask != 2'b00)
    else $error("read access with an empty granule mask");

  a_slots_before_request: assert property (@(posedge clk) disable iff (!rst_n)
    prt_rd_valid |-> slots_reserved)
    else $error("read access on channel %0d, mask %b, slots %h without both reservations",
                prt_rd_ch, prt_rd_gmask, prt_rd_slot);

  // A one-granule access carries its slot in the field of its granule, while the reservation
  // has it in the low field.
  a_request_order: assert property (@(posedge clk) disable iff (!rst_n)
    prt_rd_valid |-> pend_count != 2'd0 && prt_rd_ch == pend_ch[0]
      && (pend_pair[0] ? prt_rd_gmask == 2'b11 && prt_rd_slot == pend_slot[0]
                       : prt_rd_gmask != 2'b11
                         && prt_rd_slot[prt_rd_gmask[1]*5 +: 5] == pend_slot[0][4:0]))
    else $error("read access out of reservation order");

  // slots
  a_slot_offered: assert property (@(posedge clk) disable iff (!rst_n)
    rdp_resv_valid |-> rrt_slot_vld[rdp_resv_ch] && rdp_resv_slot[4:0] == offer_low)
    else $error("slot %0d of channel %0d reserved without an offer", rdp_resv_slot[4:0],
                rdp_resv_ch);

  a_pair_offered: assert property (@(posedge clk) disable iff (!rst_n)
    rdp_resv_valid && rdp_resv_pair |-> rrt_slot_pair[rdp_resv_ch]
      && rdp_resv_slot[9:5] == offer_high && offer_high != offer_low)
    else $error("second slot %0d of channel %0d reserved without an offer", rdp_resv_slot[9:5],
                rdp_resv_ch);

  a_slot_once: assert property (@(posedge clk) disable iff (!rst_n)
    rdp_resv_valid |-> !reserved[resv_first] && (!rdp_resv_pair || !reserved[resv_second]))
    else $error("slot of channel %0d reserved twice", rdp_resv_ch);

  a_beats: assert property (@(posedge clk) disable iff (!rst_n)
    rdp_resv_valid |-> rdp_resv_beats[5:0] != 6'd0 && rdp_resv_beats[5:0] <= 6'd32
      && (!rdp_resv_pair || (rdp_resv_beats[11:6] != 6'd0 && rdp_resv_beats[11:6] <= 6'd32)))
    else $error("granule with %0d or %0d beats", rdp_resv_beats[5:0], rdp_resv_beats[11:6]);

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
