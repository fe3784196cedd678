`include "pdc_widths.vh"

// R channel order and slot rules of pdc_rd_return
module pdc_rd_return_chk (
  input logic                                   clk,
  input logic                                   rst_n,
  input logic [`PDC_AXI_ID_W-1:0]               s_rid,
  input logic [`PDC_AXI_DATA_W-1:0]             s_rdata,
  input logic [`PDC_AXI_RESP_W-1:0]             s_rresp,
  input logic                                   s_rlast,
  input logic                                   s_rvalid,
  input logic                                   s_rready,
  input logic                                   rdp_alloc_valid,
  input logic [`PDC_AXI_ID_W-1:0]               rdp_alloc_id,
  input logic [`PDC_RD_BURST_W-1:0]             rrt_alloc_idx,
  input logic                                   rdp_resv_valid,
  input logic                                   rdp_resv_ch,
  input logic                                   rdp_resv_pair,
  input logic [`PDC_LINE_GRANS*`PDC_SLOT_W-1:0] rdp_resv_slot,
  input logic [`PDC_NUM_CH-1:0]                 ch_fwd_ready,
  input logic [`PDC_RD_OUTSTANDING-1:0]         rrt_trk_vld,
  input logic [`PDC_NUM_CH*`PDC_RDB_SLOTS-1:0]  rrt_slot_busy,
  input logic [`PDC_NUM_CH*`PDC_RDB_SLOTS-1:0]  rrt_slot_filled,
  input logic [`PDC_NUM_CH-1:0]                 rrt_ram_we,
  input logic [`PDC_NUM_CH*`PDC_SLOT_W-1:0]     rrt_ram_waddr_flat,
  input logic [3:0]                             rrt_skid_count_flat,
  input logic [`PDC_RD_BURST_W-1:0]             rrt_head_burst,
  input logic                                   rrt_load_cur,
  input logic                                   rrt_next_vld,
  input logic                                   rrt_next_held,
  input logic                                   rrt_next_oldest,
  input logic                                   rrt_link_vld,
  input logic                                   rrt_link_pair,
  input logic [`PDC_SLOT_W:0]                   rrt_link_first,
  input logic [`PDC_SLOT_W:0]                   rrt_link_second,
  input logic [`PDC_RD_BURST_W-1:0]             rrt_link_burst,
  input logic [`PDC_SLOT_W:0]                   rrt_slot_next[`PDC_NUM_CH*`PDC_RDB_SLOTS],
  input logic [`PDC_NUM_CH*`PDC_RDB_SLOTS-1:0]  rrt_slot_next_vld,
  input logic [`PDC_SLOT_W:0]                   rrt_trk_tail[`PDC_RD_OUTSTANDING]
);

  `include "pdc_params.vh"

  localparam int CH_SLOT_W = 1 + PDC_SLOT_W;
  localparam int BURST_W = `PDC_RD_BURST_W;

  logic                                in_burst;
  logic [PDC_AXI_ID_W-1:0]             burst_id;
  logic [BURST_W-1:0]                  burst_index;
  logic [PDC_RD_OUTSTANDING-1:0]       live;
  logic [PDC_AXI_ID_W-1:0]             live_id[PDC_RD_OUTSTANDING];
  logic [31:0]                         live_seq[PDC_RD_OUTSTANDING];
  logic [31:0]                         alloc_seq;
  logic                                older_same_id;
  logic [CH_SLOT_W-1:0]                write_slot[PDC_NUM_CH];
  logic [PDC_SLOT_W-1:0]               resv_low;
  logic [PDC_SLOT_W-1:0]               resv_high;
  logic                                link_pair_q;
  logic [CH_SLOT_W-1:0]                link_first_q;
  logic [CH_SLOT_W-1:0]                link_second_q;
  logic [BURST_W-1:0]                  link_burst_q;

  assign resv_low      = rdp_resv_slot[0+:PDC_SLOT_W];
  assign resv_high     = rdp_resv_slot[PDC_SLOT_W+:PDC_SLOT_W];
  assign write_slot[0] = {1'b0, rrt_ram_waddr_flat[0+:PDC_SLOT_W]};
  assign write_slot[1] = {1'b1, rrt_ram_waddr_flat[PDC_SLOT_W+:PDC_SLOT_W]};

  // bursts in AR order, kept apart from the tracker
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_burst    <= 1'b0;
      burst_id    <= '0;
      burst_index <= '0;
      live        <= '0;
      alloc_seq   <= '0;
      link_pair_q <= 1'b0;
    end else begin
      link_pair_q <= rrt_link_vld && rrt_link_pair;
      if (rrt_link_vld) begin
        link_first_q  <= rrt_link_first;
        link_second_q <= rrt_link_second;
        link_burst_q  <= rrt_link_burst;
      end
      if (s_rvalid && s_rready) begin
        in_burst    <= !s_rlast;
        burst_id    <= s_rid;
        burst_index <= rrt_head_burst;
        if (s_rlast) live[rrt_head_burst] <= 1'b0;
      end
      if (rdp_alloc_valid) begin
        live[rrt_alloc_idx]     <= 1'b1;
        live_id[rrt_alloc_idx]  <= rdp_alloc_id;
        live_seq[rrt_alloc_idx] <= alloc_seq;
        alloc_seq               <= alloc_seq + 1;
      end
    end
  end

  always_comb begin
    older_same_id = 1'b0;
    for (int i = 0; i < 32; i++) begin
      if (live[i] && i != int'(rrt_head_burst) && live_id[i] == live_id[rrt_head_burst]
          && live_seq[i] < live_seq[rrt_head_burst]) begin
        older_same_id = 1'b1;
      end
    end
  end

  // reset
  // A reset that is low from time zero gives the flops no edge, so they settle only at the
  // first clock edge. The check starts one edge later.
  a_reset_quiet: assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !s_rvalid && ch_fwd_ready == '0)
    else $error("R valid or forward ready during reset");

  // R handshake
  a_r_stable: assert property (@(posedge clk) disable iff (!rst_n)
    s_rvalid && !s_rready |=> s_rvalid && $stable({s_rid, s_rdata, s_rresp, s_rlast}))
    else $error("R changed while waiting for RREADY");

  a_no_interleave: assert property (@(posedge clk) disable iff (!rst_n)
    s_rvalid && in_burst |-> s_rid == burst_id && rrt_head_burst == burst_index)
    else $error("R beat of ID %0d inside a burst of ID %0d", s_rid, burst_id);

  a_id_order: assert property (@(posedge clk) disable iff (!rst_n)
    s_rvalid |-> live[rrt_head_burst] && !older_same_id)
    else $error("R of ID %0d passes an older burst of the same ID", s_rid);

  // tracker and slots
  a_alloc_free: assert property (@(posedge clk) disable iff (!rst_n)
    rdp_alloc_valid |-> !rrt_trk_vld[rrt_alloc_idx])
    else $error("tracker entry %0d allocated twice", rrt_alloc_idx);

  a_slot_free: assert property (@(posedge clk) disable iff (!rst_n)
    rdp_resv_valid |-> !rrt_slot_busy[{rdp_resv_ch, resv_low}])
    else $error("slot %0d of channel %0d reserved while in use", resv_low, rdp_resv_ch);

  a_pair_free: assert property (@(posedge clk) disable iff (!rst_n)
    rdp_resv_valid && rdp_resv_pair |-> !rrt_slot_busy[{rdp_resv_ch, resv_high}]
      && resv_high != resv_low)
    else $error("second slot %0d of channel %0d reserved while in use or twice",
                resv_high, rdp_resv_ch);

  // the two slots of a pair are linked back to back, the second one last
  a_pair_link: assert property (@(posedge clk) disable iff (!rst_n)
    link_pair_q |-> rrt_slot_next[link_first_q] == link_second_q
      && rrt_slot_next_vld[link_first_q] && rrt_trk_tail[link_burst_q] == link_second_q)
    else $error("slots of a two-granule access not linked in order");

  a_write_ch0: assert property (@(posedge clk) disable iff (!rst_n)
    rrt_ram_we[0] |-> rrt_slot_busy[write_slot[0]] && !rrt_slot_filled[write_slot[0]])
    else $error("data for slot %0d of channel 0 that is free or already filled", write_slot[0][0+:PDC_SLOT_W]);

  a_write_ch1: assert property (@(posedge clk) disable iff (!rst_n)
    rrt_ram_we[1] |-> rrt_slot_busy[write_slot[1]] && !rrt_slot_filled[write_slot[1]])
    else $error("data for slot %0d of channel 1 that is free or already filled", write_slot[1][0+:PDC_SLOT_W]);

  a_skid_bound: assert property (@(posedge clk) disable iff (!rst_n)
    rrt_skid_count_flat[1:0] <= 2'd2 && rrt_skid_count_flat[3:2] <= 2'd2)
    else $error("forward skid buffer overflow");

  // a burst starts with all its slots held, or as the oldest burst of the port once the
  // current one has finished
  a_start_rule: assert property (@(posedge clk) disable iff (!rst_n)
    rrt_load_cur && rrt_next_vld |-> rrt_next_held || rrt_next_oldest)
    else $error("burst started without its slots while not the oldest");

endmodule

bind pdc_rd_return pdc_rd_return_chk u_pdc_rd_return_chk (
  .clk                (clk),
  .rst_n              (rst_n),
  .s_rid              (s_rid),
  .s_rdata            (s_rdata),
  .s_rresp            (s_rresp),
  .s_rlast            (s_rlast),
  .s_rvalid           (s_rvalid),
  .s_rready           (s_rready),
  .rdp_alloc_valid    (rdp_alloc_valid),
  .rdp_alloc_id       (rdp_alloc_id),
  .rrt_alloc_idx      (rrt_alloc_idx),
  .rdp_resv_valid     (rdp_resv_valid),
  .rdp_resv_ch        (rdp_resv_ch),
  .rdp_resv_pair      (rdp_resv_pair),
  .rdp_resv_slot      (rdp_resv_slot),
  .ch_fwd_ready       (ch_fwd_ready),
  .rrt_trk_vld        (rrt_trk_vld),
  .rrt_slot_busy      (rrt_slot_busy),
  .rrt_slot_filled    (rrt_slot_filled),
  .rrt_ram_we         (rrt_ram_we),
  .rrt_ram_waddr_flat ({rrt_ram_waddr[1], rrt_ram_waddr[0]}),
  .rrt_skid_count_flat({rrt_skid_count[1], rrt_skid_count[0]}),
  .rrt_head_burst     (rrt_out_burst[rrt_out_rd]),
  .rrt_load_cur       (rrt_load_cur),
  .rrt_next_vld       (rrt_next_vld),
  .rrt_next_held      (rrt_trk_held[rrt_next_idx]),
  .rrt_next_oldest    ((rrt_trk_older[rrt_next_idx] & ~rrt_done_hot) == '0),
  .rrt_link_vld       (rrt_resv_vld_s1),
  .rrt_link_pair      (rrt_resv_pair_s1),
  .rrt_link_first     (rrt_resv_slot_s1),
  .rrt_link_second    (rrt_resv_second_s1),
  .rrt_link_burst     (rrt_resv_burst_s1),
  .rrt_slot_next      (rrt_slot_next),
  .rrt_slot_next_vld  (rrt_slot_next_vld),
  .rrt_trk_tail       (rrt_trk_tail)
);
