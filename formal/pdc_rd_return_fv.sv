// Formal wrapper of one port's read return, with the port read side and both channels as the
// interface allows
module pdc_rd_return_fv #(
    parameter int MAX_LEN = 3
) (
    input logic        clk,
    input logic        rst_n,
    input logic        s_rready,
    input logic        alloc_valid,
    input logic [ 1:0] alloc_id,
    input logic [ 1:0] alloc_len,
    input logic        resv_valid,
    input logic        resv_ch,
    input logic [ 4:0] resv_burst,
    input logic [ 1:0] rdata_valid,
    input logic [ 3:0] rdata_port,
    input logic [ 9:0] rdata_slot,
    input logic [ 1:0] fwd_valid,
    input logic [ 3:0] fwd_port,
    input logic [ 9:0] fwd_slot
);

  logic [  7:0] s_rid;
  logic [255:0] s_rdata;
  logic [  1:0] s_rresp;
  logic         s_rlast;
  logic         s_rvalid;
  logic [  4:0] rrt_alloc_idx;
  logic [  1:0] rrt_slot_vld;
  logic [  9:0] rrt_slot_idx;
  logic         rrt_retire;
  logic [  1:0] ch_fwd_ready;
  logic [511:0] rdata_data;
  logic [511:0] fwd_data;
  logic [  4:0] resv_slot;
  logic         resv_last;

  // Every beat is a full granule (SIZE 5, INCR), so each slot holds one beat. The data carries
  // the slot and its reservation count, which the R output is checked against.
  logic [63:0][1:0] gen_q;

  always_comb begin
    rdata_data = '0;
    fwd_data   = '0;
    for (int c = 0; c < 2; c++) begin
      rdata_data[c*256+:8] = {gen_q[{1'(c), rdata_slot[c*5+:5]}], 1'(c), rdata_slot[c*5+:5]};
      fwd_data[c*256+:8]   = {gen_q[{1'(c), fwd_slot[c*5+:5]}], 1'(c), fwd_slot[c*5+:5]};
    end
  end

  assign resv_slot = rrt_slot_idx[resv_ch*5+:5];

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
      .rdp_resv_slot  (resv_slot),
      .rdp_resv_burst (resv_burst),
      .rdp_resv_off   (5'd0),
      .rdp_resv_beats (6'd1),
      .rdp_resv_last  (resv_last),
      .rrt_slot_vld   (rrt_slot_vld),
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
      .rdp_resv_slot  (resv_slot),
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

  assign resv_last = (left_q[resv_burst] == 3'd1);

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
      if (resv_valid) left_q[resv_burst] <= left_q[resv_burst] - 1'b1;
      if (alloc_valid) left_q[rrt_alloc_idx] <= {1'b0, alloc_len} + 3'd1;
      resv_recent_q <= resv_valid ? (64'd1 << {resv_ch, resv_slot}) : '0;
      if (resv_valid) gen_q[{resv_ch, resv_slot}] <= gen_q[{resv_ch, resv_slot}] + 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      assume (!alloc_valid || (count_q < 6'd32));
      assume (alloc_len <= 2'(MAX_LEN));
      assume (!resv_valid || (rrt_slot_vld[resv_ch] && (left_q[resv_burst] != 3'd0) &&
                              !alloc_q[resv_burst]));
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
        out_tag_q[out_count_q - {2'd0, s_rvalid && s_rready}] <= read_tag;
      end
      out_count_q <= out_count_q + {2'd0, u_rd_return.rrt_issue} - {2'd0, s_rvalid && s_rready};
    end
  end

  always_comb begin
    if (rst_n) begin
      assert (u_chk.ok_resv);
      assert (u_chk.ok_read);
      assert (u_chk.ok_finish);
      assert (!s_rvalid || ((out_count_q != '0) && (s_rdata[7:0] == out_tag_q[0]) &&
                            (s_rresp == 2'd0)));
      assert (out_count_q <= 3'd4);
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
      cover (s_rvalid && s_rready && (s_rdata[7:6] == 2'd2));
    end
  end

endmodule
