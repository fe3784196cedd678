`include "pdc_widths.vh"

// Read slots of one port against a ghost scoreboard: every reserved slot is read out exactly once
module pdc_rd_return_fv_chk #(
    parameter int PORT  = 0,
    parameter int SEQ_W = 9
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   rdp_alloc_valid,
    input logic [`PDC_RD_BURST_W-1:0]             rrt_alloc_idx,
    input logic                                   rdp_resv_valid,
    input logic                                   rdp_resv_ch,
    input logic                                   rdp_resv_pair,
    input logic [`PDC_LINE_GRANS*`PDC_SLOT_W-1:0] rdp_resv_slot,
    input logic [`PDC_RD_BURST_W-1:0]             rdp_resv_burst,
    input logic                                   rdp_resv_last,
    input logic [`PDC_NUM_CH-1:0]                 ch_rdata_valid,
    input logic [`PDC_NUM_CH*`PDC_PORT_W-1:0]     ch_rdata_port,
    input logic [`PDC_NUM_CH*`PDC_SLOT_W-1:0]     ch_rdata_slot,
    input logic [`PDC_NUM_CH-1:0]                 ch_fwd_valid,
    input logic [`PDC_NUM_CH-1:0]                 ch_fwd_ready,
    input logic [`PDC_NUM_CH*`PDC_PORT_W-1:0]     ch_fwd_port,
    input logic [`PDC_NUM_CH*`PDC_SLOT_W-1:0]     ch_fwd_slot,
    input logic                                   rd_issue,
    input logic [`PDC_SLOT_W:0]                   rd_slot,
    input logic [`PDC_RD_BURST_W-1:0]             rd_burst,
    input logic                                   rd_slot_end,
    input logic                                   rd_last
);

  `include "pdc_params.vh"

  localparam int CH_SLOT_W = 1 + PDC_SLOT_W;
  localparam int SLOTS = PDC_NUM_CH * PDC_RDB_SLOTS;
  localparam int BURST_W = `PDC_RD_BURST_W;

  // Slot s is held from its reservation until the last beat of its granule is read from the
  // RAM, and filled once its data (device or forward) has arrived. Each slot keeps its burst
  // and its place in the burst, and each burst counts its reserved and its read granules.
  logic [SLOTS-1:0]                             held_q;
  logic [SLOTS-1:0]                             filled_q;
  logic [SLOTS-1:0][BURST_W-1:0]                slot_burst_q;
  logic [SLOTS-1:0][SEQ_W-1:0]                  slot_seq_q;
  logic [PDC_RD_OUTSTANDING-1:0][SEQ_W-1:0]     resv_cnt_q;
  logic [PDC_RD_OUTSTANDING-1:0][SEQ_W-1:0]     read_cnt_q;
  logic [PDC_RD_OUTSTANDING-1:0]                resv_end_q;
  logic [PDC_NUM_CH-1:0]                        fwd_ready_q;

  logic [CH_SLOT_W-1:0]                         resv_slot;
  logic [CH_SLOT_W-1:0]                         resv_second;
  logic [PDC_NUM_CH-1:0]                        dev_hit;
  logic [PDC_NUM_CH-1:0]                        fwd_hit;
  logic [PDC_NUM_CH-1:0][CH_SLOT_W-1:0]         dev_slot;
  logic [PDC_NUM_CH-1:0][CH_SLOT_W-1:0]         fwd_slot;

  always_comb begin
    resv_slot   = {rdp_resv_ch, rdp_resv_slot[0+:PDC_SLOT_W]};
    resv_second = {rdp_resv_ch, rdp_resv_slot[PDC_SLOT_W+:PDC_SLOT_W]};
    for (int c = 0; c < PDC_NUM_CH; c++) begin
      dev_hit[c]  = ch_rdata_valid[c] && (int'(ch_rdata_port[c*PDC_PORT_W+:PDC_PORT_W]) == PORT);
      fwd_hit[c]  = ch_fwd_valid[c] && (int'(ch_fwd_port[c*PDC_PORT_W+:PDC_PORT_W]) == PORT);
      dev_slot[c] = {1'(c), ch_rdata_slot[c*PDC_SLOT_W+:PDC_SLOT_W]};
      fwd_slot[c] = {1'(c), ch_fwd_slot[c*PDC_SLOT_W+:PDC_SLOT_W]};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q      <= '0;
      filled_q    <= '0;
      resv_cnt_q  <= '0;
      read_cnt_q  <= '0;
      resv_end_q  <= '0;
      fwd_ready_q <= '0;
    end else begin
      fwd_ready_q <= ch_fwd_ready;

      // burst start
      if (rdp_alloc_valid) begin
        resv_cnt_q[rrt_alloc_idx] <= '0;
        read_cnt_q[rrt_alloc_idx] <= '0;
        resv_end_q[rrt_alloc_idx] <= 1'b0;
      end

      // granule read out
      if (rd_issue && rd_slot_end) begin
        held_q[rd_slot]     <= 1'b0;
        filled_q[rd_slot]   <= 1'b0;
        read_cnt_q[rd_burst] <= read_cnt_q[rd_burst] + 1'b1;
      end

      // data in
      for (int c = 0; c < PDC_NUM_CH; c++) begin
        if (dev_hit[c]) filled_q[dev_slot[c]] <= 1'b1;
        if (fwd_hit[c]) filled_q[fwd_slot[c]] <= 1'b1;
      end

      // reservation, the second slot of a pair one place behind the first
      if (rdp_resv_valid) begin
        held_q[resv_slot]           <= 1'b1;
        filled_q[resv_slot]         <= 1'b0;
        slot_burst_q[resv_slot]     <= rdp_resv_burst;
        slot_seq_q[resv_slot]       <= resv_cnt_q[rdp_resv_burst];
        resv_cnt_q[rdp_resv_burst]  <= resv_cnt_q[rdp_resv_burst] + 1'b1 + SEQ_W'(rdp_resv_pair);
        if (rdp_resv_last) resv_end_q[rdp_resv_burst] <= 1'b1;
      end
      if (rdp_resv_valid && rdp_resv_pair) begin
        held_q[resv_second]       <= 1'b1;
        filled_q[resv_second]     <= 1'b0;
        slot_burst_q[resv_second] <= rdp_resv_burst;
        slot_seq_q[resv_second]   <= resv_cnt_q[rdp_resv_burst] + 1'b1;
      end
    end
  end

  // properties
  logic ok_resv;
  logic ok_fill;
  logic ok_read;
  logic ok_finish;

  always_comb begin
    // the slots offered and reserved are free, and the two of a pair differ
    ok_resv = !(rdp_resv_valid && held_q[resv_slot])
           && !(rdp_resv_valid && rdp_resv_pair
                && (held_q[resv_second] || resv_second == resv_slot));

    // Data arrives once for a held slot, and a forward only after ready. This is the channel
    // side of the contract.
    ok_fill = 1'b1;
    for (int c = 0; c < PDC_NUM_CH; c++) begin
      if (dev_hit[c] && (!held_q[dev_slot[c]] || filled_q[dev_slot[c]])) ok_fill = 1'b0;
      if (fwd_hit[c] && (!held_q[fwd_slot[c]] || filled_q[fwd_slot[c]] || !fwd_ready_q[c]))
        ok_fill = 1'b0;
      if (dev_hit[c] && fwd_hit[c] && (dev_slot[c] == fwd_slot[c])) ok_fill = 1'b0;
    end

    // a beat is read from a held and filled slot of its burst, in reservation order
    ok_read = !rd_issue ||
              (held_q[rd_slot] && filled_q[rd_slot] && (slot_burst_q[rd_slot] == rd_burst) &&
               (slot_seq_q[rd_slot] == read_cnt_q[rd_burst]));

    // the last beat of a burst reads its last reserved granule, so no slot is left behind
    ok_finish = !(rd_issue && rd_last) ||
                (rd_slot_end && resv_end_q[rd_burst] &&
                 (read_cnt_q[rd_burst] + 1'b1 == resv_cnt_q[rd_burst]));
  end

`ifndef FORMAL
  a_fv_resv :
  assert property (@(posedge clk) disable iff (!rst_n) ok_resv)
  else $error("slot %0d or %0d reserved while held", resv_slot, resv_second);

  a_fv_fill :
  assert property (@(posedge clk) disable iff (!rst_n) ok_fill)
  else $error("read data for a slot that is not waiting for it");

  a_fv_read :
  assert property (@(posedge clk) disable iff (!rst_n) ok_read)
  else $error("slot %0d read out empty, twice or out of order", rd_slot);

  a_fv_finish :
  assert property (@(posedge clk) disable iff (!rst_n) ok_finish)
  else $error("burst %0d ended with reserved slots unread", rd_burst);
`endif

endmodule

`ifndef FORMAL
bind pdc_rd_return pdc_rd_return_fv_chk #(
    .PORT(PORT)
) u_rd_return_fv_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .rdp_alloc_valid(rdp_alloc_valid),
    .rrt_alloc_idx  (rrt_alloc_idx),
    .rdp_resv_valid (rdp_resv_valid),
    .rdp_resv_ch    (rdp_resv_ch),
    .rdp_resv_pair  (rdp_resv_pair),
    .rdp_resv_slot  (rdp_resv_slot),
    .rdp_resv_burst (rdp_resv_burst),
    .rdp_resv_last  (rdp_resv_last),
    .ch_rdata_valid (ch_rdata_valid),
    .ch_rdata_port  (ch_rdata_port),
    .ch_rdata_slot  (ch_rdata_slot),
    .ch_fwd_valid   (ch_fwd_valid),
    .ch_fwd_ready   (ch_fwd_ready),
    .ch_fwd_port    (ch_fwd_port),
    .ch_fwd_slot    (ch_fwd_slot),
    .rd_issue       (rrt_issue && !rrt_cur_err),
    .rd_slot        (rrt_cur_head),
    .rd_burst       (rrt_cur_idx),
    .rd_slot_end    (rrt_slot_end),
    .rd_last        (rrt_last_beat)
);
`endif
