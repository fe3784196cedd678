// Formal wrapper of one port's read return, with the port read side and both channels as the
// interface allows
module pdc_rd_return_fv #(
    parameter int MAX_LEN   = 3,
    parameter int CHECK     = 1,
    parameter bit INDUCTION = 0
) (
    input logic       clk,
    input logic       rst_n,
    input logic       s_rready,
    input logic       alloc_valid,
    input logic [1:0] alloc_id,
    input logic [1:0] alloc_len,
    input logic       resv_valid,
    input logic       resv_ch,
    input logic       resv_pair,
    input logic [4:0] resv_burst,
    input logic [1:0] rdata_valid,
    input logic [3:0] rdata_port,
    input logic [9:0] rdata_slot,
    input logic [1:0] fwd_valid,
    input logic [3:0] fwd_port,
    input logic [9:0] fwd_slot
);

  logic [  7:0]      s_rid;
  logic [255:0]      s_rdata;
  logic [  1:0]      s_rresp;
  logic              s_rlast;
  logic              s_rvalid;
  logic [  4:0]      rrt_alloc_idx;
  logic [  1:0]      rrt_slot_vld;
  logic [  1:0]      rrt_slot_pair;
  logic [ 19:0]      rrt_slot_idx;
  logic              rrt_retire;
  logic [  1:0]      ch_fwd_ready;
  logic [511:0]      rdata_data;
  logic [511:0]      fwd_data;
  logic [  4:0]      resv_slot;
  logic [  4:0]      resv_second;
  logic [  5:0]      resv_first_hot;
  logic [  5:0]      resv_second_hot;
  logic [  2:0]      resv_grans;
  logic              resv_last;

  // Every beat is a full granule (SIZE 5, INCR), so each slot holds one beat. The data carries
  // the slot and its reservation count, which the R output is checked against.
  logic [ 63:0][1:0] gen_q;

  always_comb begin
    rdata_data = '0;
    fwd_data   = '0;
    for (int c = 0; c < 2; c++) begin
      rdata_data[c*256+:8] = {gen_q[{1'(c), rdata_slot[c*5+:5]}], 1'(c), rdata_slot[c*5+:5]};
      fwd_data[c*256+:8]   = {gen_q[{1'(c), fwd_slot[c*5+:5]}], 1'(c), fwd_slot[c*5+:5]};
    end
  end

  // A reservation takes the lowest slot offered, and a pair the highest too.
  assign resv_slot       = rrt_slot_idx[resv_ch*10+:5];
  assign resv_second     = rrt_slot_idx[resv_ch*10+5+:5];
  assign resv_first_hot  = {resv_ch, resv_slot};
  assign resv_second_hot = {resv_ch, resv_second};
  assign resv_grans      = resv_pair ? 3'd2 : 3'd1;

  pdc_rd_return #(
      .PORT(0)
  ) u_rd_return (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_rid          (s_rid),
      .s_rdata        (s_rdata),
      .s_rresp        (s_rresp),
      .s_rlast        (s_rlast),
      .s_rvalid       (s_rvalid),
      .s_rready       (s_rready),
      .rdp_alloc_valid(alloc_valid),
      .rdp_alloc_id   ({6'd0, alloc_id}),
      .rdp_alloc_len  ({6'd0, alloc_len}),
      .rdp_alloc_size (3'd5),
      .rdp_alloc_wmask(5'd0),
      .rdp_alloc_resp (2'd0),
      .rrt_alloc_idx  (rrt_alloc_idx),
      .rdp_resv_valid (resv_valid),
      .rdp_resv_ch    (resv_ch),
      .rdp_resv_pair  (resv_pair),
      .rdp_resv_slot  ({resv_second, resv_slot}),
      .rdp_resv_burst (resv_burst),
      .rdp_resv_off   (5'd0),
      .rdp_resv_beats ({6'd1, 6'd1}),
      .rdp_resv_last  (resv_last),
      .rrt_slot_vld   (rrt_slot_vld),
      .rrt_slot_pair  (rrt_slot_pair),
      .rrt_slot_idx   (rrt_slot_idx),
      .rrt_retire     (rrt_retire),
      .ch_rdata_valid (rdata_valid),
      .ch_rdata_port  (rdata_port),
      .ch_rdata_slot  (rdata_slot),
      .ch_rdata_data  (rdata_data),
      .ch_fwd_valid   (fwd_valid),
      .ch_fwd_ready   (ch_fwd_ready),
      .ch_fwd_port    (fwd_port),
      .ch_fwd_slot    (fwd_slot),
      .ch_fwd_data    (fwd_data)
  );

  pdc_rd_return_fv_chk #(
      .PORT (0),
      .SEQ_W(3)
  ) u_chk (
      .clk            (clk),
      .rst_n          (rst_n),
      .rdp_alloc_valid(alloc_valid),
      .rrt_alloc_idx  (rrt_alloc_idx),
      .rdp_resv_valid (resv_valid),
      .rdp_resv_ch    (resv_ch),
      .rdp_resv_pair  (resv_pair),
      .rdp_resv_slot  ({resv_second, resv_slot}),
      .rdp_resv_burst (resv_burst),
      .rdp_resv_last  (resv_last),
      .ch_rdata_valid (rdata_valid),
      .ch_rdata_port  (rdata_port),
      .ch_rdata_slot  (rdata_slot),
      .ch_fwd_valid   (fwd_valid),
      .ch_fwd_ready   (ch_fwd_ready),
      .ch_fwd_port    (fwd_port),
      .ch_fwd_slot    (fwd_slot),
      .rd_issue       (u_rd_return.rrt_issue && !u_rd_return.rrt_cur_err),
      .rd_slot        (u_rd_return.rrt_cur_head),
      .rd_burst       (u_rd_return.rrt_cur_idx),
      .rd_slot_end    (u_rd_return.rrt_slot_end),
      .rd_last        (u_rd_return.rrt_last_beat)
  );

  // reset in the first cycle only
  logic first_q = 1'b1;

  always_ff @(posedge clk) first_q <= 1'b0;

  always_comb begin
    assume (rst_n == !first_q);
  end

  // port read side: bursts in flight as pdc_port_rd counts them, granules reserved in order
  logic [ 5:0]      count_q;
  logic [31:0]      alloc_q;
  logic [31:0][2:0] left_q;
  logic [63:0]      resv_recent_q;

  assign resv_last = (left_q[resv_burst] == resv_grans);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q       <= '0;
      alloc_q       <= '0;
      left_q        <= '0;
      resv_recent_q <= '0;
      gen_q         <= '0;
    end else begin
      count_q <= count_q + {5'd0, alloc_valid} - {5'd0, rrt_retire};
      alloc_q <= alloc_valid ? (32'd1 << rrt_alloc_idx) : '0;
      if (resv_valid) left_q[resv_burst] <= left_q[resv_burst] - resv_grans;
      if (alloc_valid) left_q[rrt_alloc_idx] <= {1'b0, alloc_len} + 3'd1;
      resv_recent_q <= (resv_valid ? (64'd1 << resv_first_hot) : '0)
                     | ((resv_valid && resv_pair) ? (64'd1 << resv_second_hot) : '0);
      if (resv_valid) gen_q[resv_first_hot] <= gen_q[resv_first_hot] + 1'b1;
      if (resv_valid && resv_pair) gen_q[resv_second_hot] <= gen_q[resv_second_hot] + 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      assume (!alloc_valid || (count_q < 6'd32));
      assume (alloc_len <= 2'(MAX_LEN));
      assume (!resv_valid || (rrt_slot_vld[resv_ch] && (left_q[resv_burst] >= resv_grans) &&
                              !alloc_q[resv_burst]));
      assume (!(resv_valid && resv_pair) || rrt_slot_pair[resv_ch]);
      assume (!(alloc_valid && resv_valid && (rrt_alloc_idx == resv_burst)));
      assume (u_chk.ok_fill);
      for (int c = 0; c < 2; c++) begin
        assume (!(rdata_valid[c] && resv_recent_q[{1'(c), rdata_slot[c*5+:5]}]));
        assume (!(fwd_valid[c] && resv_recent_q[{1'(c), fwd_slot[c*5+:5]}]));
      end
    end
  end

  // R beats carry the slots in the order they were read from the RAM
  logic [3:0][7:0] out_tag_q;
  logic [2:0]      out_count_q;
  logic [7:0]      read_tag;

  assign read_tag = {gen_q[u_rd_return.rrt_cur_head], u_rd_return.rrt_cur_head};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_count_q <= '0;
    end else begin
      if (s_rvalid && s_rready) begin
        for (int i = 0; i < 3; i++) out_tag_q[i] <= out_tag_q[i+1];
      end
      if (u_rd_return.rrt_issue) begin
        out_tag_q[out_count_q-{2'd0, s_rvalid&&s_rready}] <= read_tag;
      end
      out_count_q <= out_count_q + {2'd0, u_rd_return.rrt_issue} - {2'd0, s_rvalid && s_rready};
    end
  end

  // The lemmas come in parts, and CHECK selects the parts a task asserts. In an induction task
  // the other parts are assumed as they held one cycle earlier, never in the cycle being
  // proved, so the tasks together make one induction over all lemmas while each solver call
  // stays small. The bounded and cover tasks assert the properties alone and assume nothing.
  localparam int PROPS = 0;
  localparam int TRACK = 1;
  localparam int BURST = 2;
  localparam int SLOT = 3;
  localparam int LINK = 4;
  localparam int FILL = 5;
  localparam int SKID = 6;
  localparam int CUR = 7;
  localparam int OUT = 8;
  localparam int PARTS = 9;

  `define PDC_RR_LEMMA(flag, part, cond) \
  begin \
    flag = flag && (cond); \
    if (CHECK[part]) assert (cond); \
  end

  logic             ok_props;
  logic             ok_track;
  logic             ok_burst;
  logic             ok_slot;
  logic             ok_link;
  logic             ok_fill;
  logic             ok_skid;
  logic             ok_cur;
  logic             ok_out;
  logic [PARTS-1:0] lemma_q;

  always_ff @(posedge clk) begin
    if (!rst_n) lemma_q <= '1;
    else
      lemma_q <= {ok_out, ok_cur, ok_skid, ok_fill, ok_link, ok_slot, ok_burst, ok_track, ok_props};
  end

  always_comb begin
    if (rst_n) begin
      for (int i = 0; i < PARTS; i++) begin
        if (INDUCTION && !CHECK[i]) assume (lemma_q[i]);
      end
    end
  end

  always_comb begin
    ok_props = 1'b1;
    if (rst_n) begin
      `PDC_RR_LEMMA(ok_props, PROPS, u_chk.ok_resv);
      `PDC_RR_LEMMA(ok_props, PROPS, u_chk.ok_read);
      `PDC_RR_LEMMA(ok_props, PROPS, u_chk.ok_finish);
      `PDC_RR_LEMMA(ok_props, PROPS,
                    !s_rvalid || ((out_count_q != '0) && (s_rdata[7:0] == out_tag_q[0]) &&
                            (s_rresp == 2'd0)));
      `PDC_RR_LEMMA(ok_props, PROPS, out_count_q <= 3'd4);
    end
  end

  // Lemmas of the induction. The properties above hold only for states the unit can reach, so
  // every piece of state they depend on is tied here to the ghost state of the checker.
  logic [31:0] trk_live;
  logic [31:0] trk_pend;
  logic [ 2:0] pend_grans;
  logic [63:0] slot_pend;
  logic [63:0] skid_hold;
  logic [ 5:0] trk_count;
  logic        slot_unique;
  logic [ 5:0] cur_head;
  logic [ 4:0] cur_burst;
  logic [ 4:0] next_burst;

  always_comb begin
    cur_head   = u_rd_return.rrt_cur_head;
    cur_burst  = u_rd_return.rrt_cur_idx;
    next_burst = u_rd_return.rrt_next_idx;
    trk_live   = u_rd_return.rrt_trk_vld & ~u_rd_return.rrt_trk_done;
    trk_pend   = u_rd_return.rrt_resv_vld_s1 ? (32'd1 << u_rd_return.rrt_resv_burst_s1) : '0;
    pend_grans = u_rd_return.rrt_resv_pair_s1 ? 3'd2 : 3'd1;
    slot_pend  = u_rd_return.rrt_resv_vld_s1 ? (64'd1 << u_rd_return.rrt_resv_slot_s1) : '0;
    if (u_rd_return.rrt_resv_vld_s1 && u_rd_return.rrt_resv_pair_s1) begin
      slot_pend = slot_pend | (64'd1 << u_rd_return.rrt_resv_second_s1);
    end
    trk_count  = '0;
    for (int b = 0; b < 32; b++) trk_count += 6'(u_rd_return.rrt_trk_vld[b]);
    slot_unique = 1'b1;
    for (int s = 0; s < 64; s++) begin
      for (int t = s + 1; t < 64; t++) begin
        if (u_chk.held_q[s] && u_chk.held_q[t] && (u_chk.slot_burst_q[s] == u_chk.slot_burst_q[t]) &&
            (u_chk.slot_seq_q[s] == u_chk.slot_seq_q[t])) begin
          slot_unique = 1'b0;
        end
      end
    end
    skid_hold = '0;
    for (int c = 0; c < 2; c++) begin
      for (int k = 0; k < 2; k++) begin
        if (k < int'(u_rd_return.rrt_skid_count[c])) begin
          skid_hold[{
            1'(c), u_rd_return.rrt_skid_slot[{1'(c), u_rd_return.rrt_skid_rd[c]^1'(k)}]
          }] = 1'b1;
        end
      end
    end
  end

  // burst trackers
  always_comb begin
    ok_track = 1'b1;
    if (rst_n) begin
      `PDC_RR_LEMMA(ok_track, TRACK, count_q == trk_count + {5'd0, u_rd_return.rrt_retire_r});
      `PDC_RR_LEMMA(
          ok_track, TRACK,
          &u_rd_return.rrt_trk_vld || !u_rd_return.rrt_trk_vld[u_rd_return.rrt_alloc_idx_r]);
      for (int b = 0; b < 32; b++) begin
        if (!trk_live[b]) begin
          `PDC_RR_LEMMA(ok_track, TRACK, left_q[b] == '0);
          `PDC_RR_LEMMA(ok_track, TRACK, !trk_pend[b]);
          `PDC_RR_LEMMA(ok_track, TRACK, !(u_rd_return.rrt_cur_vld && (cur_burst == 5'(b))));
          `PDC_RR_LEMMA(ok_track, TRACK, !(u_rd_return.rrt_next_vld && (next_burst == 5'(b))));
        end
        for (int a = 0; a < 32; a++) begin
          if (trk_live[b] && trk_live[a] && (a != b)) begin
            `PDC_RR_LEMMA(ok_track, TRACK,
                          u_rd_return.rrt_trk_older[b][a] != u_rd_return.rrt_trk_older[a][b]);
          end else begin
            `PDC_RR_LEMMA(ok_track, TRACK, !u_rd_return.rrt_trk_older[b][a] || !trk_live[b]);
          end
        end
        if (u_rd_return.rrt_trk_vld[b]) begin
          `PDC_RR_LEMMA(ok_track, TRACK, u_rd_return.rrt_trk_len[b] <= 8'(MAX_LEN));
          `PDC_RR_LEMMA(ok_track, TRACK, u_rd_return.rrt_trk_size[b] == 3'd5);
          `PDC_RR_LEMMA(ok_track, TRACK, u_rd_return.rrt_trk_wmask[b] == '0);
          `PDC_RR_LEMMA(ok_track, TRACK, u_rd_return.rrt_trk_resp[b] == 2'd0);
          `PDC_RR_LEMMA(ok_track, TRACK, !u_rd_return.rrt_trk_err[b]);
        end
      end
    end
  end

  // reservations and reads of a live burst
  always_comb begin
    ok_burst = 1'b1;
    if (rst_n) begin
      for (int b = 0; b < 32; b++) begin
        if (trk_live[b]) begin
          `PDC_RR_LEMMA(ok_burst, BURST,
                        {1'b0, left_q[b]} + {1'b0, u_chk.resv_cnt_q[b]} ==
                  {1'b0, u_rd_return.rrt_trk_len[b][2:0]} + 4'd1);
          `PDC_RR_LEMMA(ok_burst, BURST, u_chk.resv_end_q[b] == (left_q[b] == '0));
          `PDC_RR_LEMMA(ok_burst, BURST, u_chk.read_cnt_q[b] <= u_chk.resv_cnt_q[b]);
          `PDC_RR_LEMMA(
              ok_burst, BURST,
              u_rd_return.rrt_trk_head_vld[b] ==
              (u_chk.resv_cnt_q[b] > (trk_pend[b] ? pend_grans : 3'd0)));
          `PDC_RR_LEMMA(ok_burst, BURST,
                        !u_rd_return.rrt_trk_head_in[b] || u_rd_return.rrt_trk_head_vld[b]);
          if (!(u_rd_return.rrt_cur_vld && (cur_burst == 5'(b)))) begin
            `PDC_RR_LEMMA(ok_burst, BURST, u_chk.read_cnt_q[b] == '0);
            if (u_rd_return.rrt_trk_head_vld[b]) begin
              `PDC_RR_LEMMA(ok_burst, BURST, u_chk.held_q[u_rd_return.rrt_trk_head[b]]);
              `PDC_RR_LEMMA(ok_burst, BURST,
                            u_chk.slot_burst_q[u_rd_return.rrt_trk_head[b]] == 5'(b));
              `PDC_RR_LEMMA(ok_burst, BURST, u_chk.slot_seq_q[u_rd_return.rrt_trk_head[b]] == '0);
            end
          end
          if (u_rd_return.rrt_trk_head_vld[b]) begin
            `PDC_RR_LEMMA(ok_burst, BURST, u_rd_return.rrt_slot_busy[u_rd_return.rrt_trk_tail[b]]);
            `PDC_RR_LEMMA(ok_burst, BURST,
                          !u_rd_return.rrt_slot_next_vld[u_rd_return.rrt_trk_tail[b]]);
            `PDC_RR_LEMMA(ok_burst, BURST,
                          u_chk.slot_burst_q[u_rd_return.rrt_trk_tail[b]] == 5'(b));
            `PDC_RR_LEMMA(ok_burst, BURST,
                          u_chk.slot_seq_q[u_rd_return.rrt_trk_tail[b]] ==
                    u_chk.resv_cnt_q[b] - 3'd1 - (trk_pend[b] ? pend_grans : 3'd0));
          end
        end
      end
    end
  end

  // slots
  always_comb begin
    ok_slot = 1'b1;
    if (rst_n) begin
      for (int s = 0; s < 64; s++) begin
        if (u_chk.held_q[s]) begin
          `PDC_RR_LEMMA(ok_slot, SLOT, u_rd_return.rrt_slot_busy[s]);
          `PDC_RR_LEMMA(ok_slot, SLOT,
                        u_chk.slot_seq_q[s] >= u_chk.read_cnt_q[u_chk.slot_burst_q[s]]);
          `PDC_RR_LEMMA(ok_slot, SLOT,
                        u_chk.slot_seq_q[s] < u_chk.resv_cnt_q[u_chk.slot_burst_q[s]]);
        end
        if (slot_pend[s]) begin
          `PDC_RR_LEMMA(ok_slot, SLOT, u_chk.held_q[s] && !u_chk.filled_q[s]);
          `PDC_RR_LEMMA(ok_slot, SLOT, u_chk.slot_burst_q[s] == u_rd_return.rrt_resv_burst_s1);
          `PDC_RR_LEMMA(ok_slot, SLOT,
                        u_chk.slot_seq_q[s] == u_chk.resv_cnt_q[u_chk.slot_burst_q[s]] - 3'd1 -
                  3'(u_rd_return.rrt_resv_pair_s1 && (u_rd_return.rrt_resv_slot_s1 == 6'(s))));
        end
      end
      `PDC_RR_LEMMA(ok_slot, SLOT, slot_unique);
      `PDC_RR_LEMMA(ok_slot, SLOT, resv_recent_q == slot_pend);
      if (u_rd_return.rrt_resv_vld_s1 && u_rd_return.rrt_resv_pair_s1) begin
        `PDC_RR_LEMMA(ok_slot, SLOT,
                      u_rd_return.rrt_resv_second_s1 != u_rd_return.rrt_resv_slot_s1);
      end
      for (int c = 0; c < 2; c++) begin
        if (u_rd_return.rrt_slot_pair_r[c]) begin
          `PDC_RR_LEMMA(ok_slot, SLOT, u_rd_return.rrt_slot_vld_r[c]);
          `PDC_RR_LEMMA(ok_slot, SLOT,
                        u_rd_return.rrt_slot_idx_r[c*10+5+:5] != u_rd_return.rrt_slot_idx_r[c*10+:5]);
          `PDC_RR_LEMMA(ok_slot, SLOT, !u_rd_return.rrt_slot_busy[{
                        1'(c), u_rd_return.rrt_slot_idx_r[c*10+5+:5]}]);
        end
        if (u_rd_return.rrt_slot_vld_r[c]) begin
          `PDC_RR_LEMMA(ok_slot, SLOT, !u_rd_return.rrt_slot_busy[{
                        1'(c), u_rd_return.rrt_slot_idx_r[c*10+:5]}]);
        end
      end
    end
  end

  // slot lists
  always_comb begin
    ok_link = 1'b1;
    if (rst_n) begin
      for (int s = 0; s < 64; s++) begin
        if (u_chk.held_q[s] && u_rd_return.rrt_slot_first[s]) begin
          `PDC_RR_LEMMA(ok_link, LINK, u_rd_return.rrt_trk_head_vld[u_chk.slot_burst_q[s]]);
        end
        if (u_rd_return.rrt_slot_busy[s]) begin
          `PDC_RR_LEMMA(ok_link, LINK,
                        u_chk.held_q[s] ||
                  (u_rd_return.rrt_cur_vld && u_rd_return.rrt_cur_wait && (cur_head == 6'(s))));
          `PDC_RR_LEMMA(ok_link, LINK, trk_live[u_chk.slot_burst_q[s]]);
          `PDC_RR_LEMMA(ok_link, LINK, u_rd_return.rrt_slot_burst[s] == u_chk.slot_burst_q[s]);
          `PDC_RR_LEMMA(ok_link, LINK, u_rd_return.rrt_slot_off[s] == '0);
          `PDC_RR_LEMMA(ok_link, LINK, u_rd_return.rrt_slot_beats[s] == 6'd1);
          if (u_rd_return.rrt_slot_next_vld[s]) begin
            `PDC_RR_LEMMA(ok_link, LINK, u_chk.held_q[u_rd_return.rrt_slot_next[s]]);
            `PDC_RR_LEMMA(
                ok_link, LINK,
                u_chk.slot_burst_q[u_rd_return.rrt_slot_next[s]] == u_chk.slot_burst_q[s]);
            `PDC_RR_LEMMA(
                ok_link, LINK,
                u_chk.slot_seq_q[u_rd_return.rrt_slot_next[s]] == u_chk.slot_seq_q[s] + 1'b1);
          end
        end
        if (slot_pend[s]) `PDC_RR_LEMMA(ok_link, LINK, !u_rd_return.rrt_slot_next_vld[s]);
      end
    end
  end

  // filled slots and their RAM contents
  always_comb begin
    ok_fill = 1'b1;
    if (rst_n) begin
      for (int s = 0; s < 64; s++) begin
        if (u_chk.held_q[s]) begin
          `PDC_RR_LEMMA(ok_fill, FILL,
                        u_rd_return.rrt_slot_filled[s] == (u_chk.filled_q[s] && !skid_hold[s]));
        end
        if (u_chk.filled_q[s] || skid_hold[s])
          `PDC_RR_LEMMA(ok_fill, FILL, u_chk.held_q[s] && u_chk.filled_q[s]);
        if (u_rd_return.rrt_slot_filled[s])
          `PDC_RR_LEMMA(ok_fill, FILL, u_rd_return.rrt_slot_busy[s]);
      end
      for (int i = 0; i < 32; i++) begin
        if (u_chk.held_q[i] && u_rd_return.rrt_slot_filled[i]) begin
          `PDC_RR_LEMMA(ok_fill, FILL,
                        u_rd_return.g_ch[0].u_ram.u_model.ram_array[i][7:0] == {gen_q[i], 6'(i)});
        end
        if (u_chk.held_q[32+i] && u_rd_return.rrt_slot_filled[32+i]) begin
          `PDC_RR_LEMMA(
              ok_fill, FILL,
              u_rd_return.g_ch[1].u_ram.u_model.ram_array[i][7:0] == {gen_q[32+i], 6'(32 + i)});
        end
      end
    end
  end

  // forward skid buffers
  always_comb begin
    ok_skid = 1'b1;
    if (rst_n) begin
      for (int c = 0; c < 2; c++) begin
        `PDC_RR_LEMMA(ok_skid, SKID, u_rd_return.rrt_skid_count[c] <= 2'd2);
        if (u_rd_return.rrt_fwd_ready_r[c])
          `PDC_RR_LEMMA(ok_skid, SKID, u_rd_return.rrt_skid_count[c] == 2'd0);
        `PDC_RR_LEMMA(ok_skid, SKID,
                      u_rd_return.rrt_skid_wr[c] ==
                (u_rd_return.rrt_skid_rd[c] ^ u_rd_return.rrt_skid_count[c][0]));
        if (u_chk.fwd_ready_q[c])
          `PDC_RR_LEMMA(ok_skid, SKID, u_rd_return.rrt_skid_count[c] <= 2'd1);
        if (u_rd_return.rrt_skid_count[c] == 2'd2) begin
          `PDC_RR_LEMMA(
              ok_skid, SKID,
              u_rd_return.rrt_skid_slot[{1'(c), 1'b0}] != u_rd_return.rrt_skid_slot[{1'(c), 1'b1}]);
        end
        for (int k = 0; k < 2; k++) begin
          if (k < int'(u_rd_return.rrt_skid_count[c])) begin
            `PDC_RR_LEMMA(ok_skid, SKID,
                          u_rd_return.rrt_skid_data[{1'(c), u_rd_return.rrt_skid_rd[c] ^ 1'(k)}][7:0] ==
                    {gen_q[{1'(c), u_rd_return.rrt_skid_slot[{1'(c), u_rd_return.rrt_skid_rd[c] ^ 1'(k)}]}],
                     1'(c), u_rd_return.rrt_skid_slot[{1'(c), u_rd_return.rrt_skid_rd[c] ^ 1'(k)}]});
          end
        end
      end
    end
  end

  // current and next burst
  always_comb begin
    ok_cur = 1'b1;
    if (rst_n) begin
      if (u_rd_return.rrt_cur_vld) begin
        `PDC_RR_LEMMA(ok_cur, CUR, trk_live[cur_burst]);
        `PDC_RR_LEMMA(ok_cur, CUR, !u_rd_return.rrt_cur_err);
        `PDC_RR_LEMMA(ok_cur, CUR, u_rd_return.rrt_cur_size == 3'd5);
        `PDC_RR_LEMMA(ok_cur, CUR, u_rd_return.rrt_cur_wmask == '0);
        `PDC_RR_LEMMA(ok_cur, CUR, u_rd_return.rrt_cur_resp == 2'd0);
        `PDC_RR_LEMMA(ok_cur, CUR, u_rd_return.rrt_cur_left != '0);
        `PDC_RR_LEMMA(ok_cur, CUR,
                      u_rd_return.rrt_cur_left == {1'b0, u_rd_return.rrt_trk_len[cur_burst]} + 9'd1 -
                                            {6'd0, u_chk.read_cnt_q[cur_burst]});
        `PDC_RR_LEMMA(ok_cur, CUR, u_rd_return.rrt_slot_busy[cur_head]);
        `PDC_RR_LEMMA(ok_cur, CUR, u_chk.slot_burst_q[cur_head] == cur_burst);
        if (u_rd_return.rrt_cur_wait) begin
          `PDC_RR_LEMMA(ok_cur, CUR, !u_rd_return.rrt_cur_fresh);
          `PDC_RR_LEMMA(ok_cur, CUR, !u_chk.held_q[cur_head]);
          `PDC_RR_LEMMA(ok_cur, CUR,
                        u_chk.slot_seq_q[cur_head] + 1'b1 == u_chk.read_cnt_q[cur_burst]);
        end else begin
          `PDC_RR_LEMMA(ok_cur, CUR, u_rd_return.rrt_cur_fresh);
          `PDC_RR_LEMMA(ok_cur, CUR, u_chk.held_q[cur_head]);
          `PDC_RR_LEMMA(ok_cur, CUR, u_chk.slot_seq_q[cur_head] == u_chk.read_cnt_q[cur_burst]);
        end
      end
      if (u_rd_return.rrt_next_vld) begin
        `PDC_RR_LEMMA(ok_cur, CUR, trk_live[next_burst]);
        `PDC_RR_LEMMA(ok_cur, CUR, u_rd_return.rrt_trk_head_vld[next_burst]);
        `PDC_RR_LEMMA(ok_cur, CUR, !(u_rd_return.rrt_cur_vld && (cur_burst == next_burst)));
      end
    end
  end

  // RAM read stage and R output queue
  logic [1:0] out_entry[3];
  logic [7:0] read_data_s1;

  always_comb begin
    for (int k = 0; k < 3; k++) begin
      out_entry[k] = (int'(u_rd_return.rrt_out_rd) + k >= 3) ? 2'(int'(u_rd_return.rrt_out_rd) + k - 3) :
                                                                2'(int'(u_rd_return.rrt_out_rd) + k);
    end
    read_data_s1 = u_rd_return.rrt_ch_s1 ? u_rd_return.rrt_ram_rdata[1][7:0] :
                                           u_rd_return.rrt_ram_rdata[0][7:0];
  end

  always_comb begin
    ok_out = 1'b1;
    if (rst_n) begin
      `PDC_RR_LEMMA(ok_out, OUT, u_rd_return.rrt_out_rd <= 2'd2);
      `PDC_RR_LEMMA(ok_out, OUT, out_count_q <= 3'd3);
      `PDC_RR_LEMMA(ok_out, OUT,
                    u_rd_return.rrt_out_wr == ((u_rd_return.rrt_out_count == 2'd3) ? u_rd_return.rrt_out_rd :
                                         out_entry[u_rd_return.rrt_out_count]));
      `PDC_RR_LEMMA(
          ok_out, OUT,
          out_count_q == {1'b0, u_rd_return.rrt_out_count} + {2'd0, u_rd_return.rrt_vld_s1});
      for (int k = 0; k < 3; k++) begin
        if (k < int'(u_rd_return.rrt_out_count)) begin
          `PDC_RR_LEMMA(ok_out, OUT, u_rd_return.rrt_out_data[out_entry[k]][7:0] == out_tag_q[k]);
          `PDC_RR_LEMMA(ok_out, OUT, u_rd_return.rrt_out_resp[out_entry[k]] == 2'd0);
          if (u_rd_return.rrt_out_last[out_entry[k]]) begin
            `PDC_RR_LEMMA(ok_out, OUT,
                          u_rd_return.rrt_trk_vld[u_rd_return.rrt_out_burst[out_entry[k]]]);
            `PDC_RR_LEMMA(ok_out, OUT,
                          u_rd_return.rrt_trk_done[u_rd_return.rrt_out_burst[out_entry[k]]]);
            for (int j = k + 1; j < 3; j++) begin
              if (j < int'(u_rd_return.rrt_out_count) && u_rd_return.rrt_out_last[out_entry[j]]) begin
                `PDC_RR_LEMMA(ok_out, OUT,
                              u_rd_return.rrt_out_burst[out_entry[j]] != u_rd_return.rrt_out_burst[out_entry[k]]);
              end
            end
            if (u_rd_return.rrt_vld_s1 && u_rd_return.rrt_last_s1) begin
              `PDC_RR_LEMMA(ok_out, OUT,
                            u_rd_return.rrt_burst_s1 != u_rd_return.rrt_out_burst[out_entry[k]]);
            end
          end
        end
      end
      if (u_rd_return.rrt_vld_s1) begin
        `PDC_RR_LEMMA(ok_out, OUT, !u_rd_return.rrt_err_s1);
        `PDC_RR_LEMMA(ok_out, OUT, u_rd_return.rrt_lanes_s1[0]);
        `PDC_RR_LEMMA(ok_out, OUT, u_rd_return.rrt_resp_s1 == 2'd0);
        `PDC_RR_LEMMA(ok_out, OUT, read_data_s1 == out_tag_q[u_rd_return.rrt_out_count]);
        if (u_rd_return.rrt_last_s1) begin
          `PDC_RR_LEMMA(ok_out, OUT, u_rd_return.rrt_trk_vld[u_rd_return.rrt_burst_s1]);
          `PDC_RR_LEMMA(ok_out, OUT, u_rd_return.rrt_trk_done[u_rd_return.rrt_burst_s1]);
        end
      end
    end
  end

  // Reach of the proof depth: a burst of two beats ends on R, and a slot is reserved again
  // after its first granule was read out, and returned again on R.
  logic [2:0] beats_q;

  always_ff @(posedge clk) begin
    if (!rst_n || (s_rvalid && s_rready && s_rlast)) beats_q <= '0;
    else if (s_rvalid && s_rready && (beats_q != '1)) beats_q <= beats_q + 1'b1;
  end

  always_comb begin
    if (rst_n) begin
      cover (s_rvalid && s_rready);
      cover (s_rvalid && s_rready && s_rlast && (beats_q != '0));
      cover (resv_valid && (gen_q[{resv_ch, resv_slot}] != '0));
      cover (resv_valid && resv_pair);
      cover (s_rvalid && s_rready && (s_rdata[7:6] == 2'd2));
    end
  end

  `undef PDC_RR_LEMMA

endmodule
