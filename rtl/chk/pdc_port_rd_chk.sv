// Protocol and slot rules of pdc_port_rd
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
  input logic [5:0]  prt_rd_col,
  input logic [4:0]  prt_rd_slot,
  input logic [1:0]  prt_rd_urg,
  input logic        rdp_resv_valid,
  input logic        rdp_resv_ch,
  input logic [4:0]  rdp_resv_slot,
  input logic [5:0]  rdp_resv_beats,
  input logic [1:0]  rrt_slot_vld,
  input logic [9:0]  rrt_slot_idx,
  input logic        rrt_retire
);

  logic [5:0]  outstanding;
  logic [63:0] reserved;
  logic [5:0]  request_slot;
  logic [5:0]  resv_slot;

  assign request_slot = {prt_rd_ch, prt_rd_slot};
  assign resv_slot    = {rdp_resv_ch, rdp_resv_slot};

  // bursts from AR to RLAST, and slots reserved but not yet requested
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding <= '0;
      reserved    <= '0;
    end else begin
      outstanding <= outstanding + 6'(s_arvalid && s_arready) - 6'(rrt_retire);
      if (prt_rd_valid && prt_rd_ready) reserved[request_slot] <= 1'b0;
      if (rdp_resv_valid) reserved[resv_slot] <= 1'b1;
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
      && $stable({prt_rd_ch, prt_rd_bank, prt_rd_row, prt_rd_col, prt_rd_slot, prt_rd_urg}))
    else $error("read request changed while waiting for ready");

  // outstanding limit
  a_limit: assert property (@(posedge clk) disable iff (!rst_n) outstanding <= 6'd32)
    else $error("%0d read bursts outstanding", outstanding);

  a_limit_ready: assert property (@(posedge clk) disable iff (!rst_n)
    outstanding == 6'd32 |-> !s_arready)
    else $error("ARREADY high with 32 read bursts outstanding");

  // slots
  a_slot_before_request: assert property (@(posedge clk) disable iff (!rst_n)
    prt_rd_valid |-> reserved[request_slot])
    else $error("read request on channel %0d slot %0d without a reservation", prt_rd_ch, prt_rd_slot);

  a_slot_offered: assert property (@(posedge clk) disable iff (!rst_n)
    rdp_resv_valid |-> rrt_slot_vld[rdp_resv_ch]
      && rdp_resv_slot == (rdp_resv_ch ? rrt_slot_idx[9:5] : rrt_slot_idx[4:0]))
    else $error("slot %0d of channel %0d reserved without an offer", rdp_resv_slot, rdp_resv_ch);

  a_slot_once: assert property (@(posedge clk) disable iff (!rst_n)
    rdp_resv_valid |-> !reserved[resv_slot])
    else $error("slot %0d of channel %0d reserved twice", rdp_resv_slot, rdp_resv_ch);

  a_beats: assert property (@(posedge clk) disable iff (!rst_n)
    rdp_resv_valid |-> rdp_resv_beats != 6'd0 && rdp_resv_beats <= 6'd32)
    else $error("granule with %0d beats", rdp_resv_beats);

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
  .prt_rd_col    (prt_rd_col),
  .prt_rd_slot   (prt_rd_slot),
  .prt_rd_urg    (prt_rd_urg),
  .rdp_resv_valid(rdp_resv_valid),
  .rdp_resv_ch   (rdp_resv_ch),
  .rdp_resv_slot (rdp_resv_slot),
  .rdp_resv_beats(rdp_resv_beats),
  .rrt_slot_vld  (rrt_slot_vld),
  .rrt_slot_idx  (rrt_slot_idx),
  .rrt_retire    (rrt_retire)
);
