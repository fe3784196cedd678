`include "pdc_widths.vh"

// Read return of one AXI port. Device and forwarded data land in one read-data RAM per channel
// at the slots that pdc_port_rd reserved, one or two per line access, and each burst links its
// slots in split order. We offer the lowest and the highest free slot of each channel, which
// differ whenever two are free, so a two-granule access takes both in one cycle. The R
// arbiter takes the oldest eligible burst and stays on it until RLAST. A burst is eligible once
// it is the oldest of its ID, its first granule is in, and all its granules hold slots or it is
// the oldest unfinished burst, so a started burst never waits on a slot only R could free.
module pdc_rd_return #(
  parameter PORT = 0
) (
  input  wire                                               clk,
  input  wire                                               rst_n,

  output wire [`PDC_AXI_ID_W-1:0]                           s_rid,
  output wire [`PDC_AXI_DATA_W-1:0]                         s_rdata,
  output wire [`PDC_AXI_RESP_W-1:0]                         s_rresp,
  output wire                                               s_rlast,
  output wire                                               s_rvalid,
  input  wire                                               s_rready,

  input  wire                                               rdp_alloc_valid,
  input  wire [`PDC_AXI_ID_W-1:0]                           rdp_alloc_id,
  input  wire [`PDC_AXI_LEN_W-1:0]                          rdp_alloc_len,
  input  wire [`PDC_AXI_SIZE_W-1:0]                         rdp_alloc_size,
  input  wire [`PDC_GRAN_SHIFT-1:0]                         rdp_alloc_wmask,
  input  wire [`PDC_AXI_RESP_W-1:0]                         rdp_alloc_resp,
  output wire [`PDC_RD_BURST_W-1:0]                         rrt_alloc_idx,

  input  wire                                               rdp_resv_valid,
  input  wire                                               rdp_resv_ch,
  input  wire                                               rdp_resv_pair,
  input  wire [`PDC_LINE_GRANS*`PDC_SLOT_W-1:0]             rdp_resv_slot,
  input  wire [`PDC_RD_BURST_W-1:0]                         rdp_resv_burst,
  input  wire [`PDC_GRAN_SHIFT-1:0]                         rdp_resv_off,
  input  wire [`PDC_LINE_GRANS*(`PDC_GRAN_SHIFT+1)-1:0]     rdp_resv_beats,
  input  wire                                               rdp_resv_last,
  output wire [`PDC_NUM_CH-1:0]                             rrt_slot_vld,
  output wire [`PDC_NUM_CH-1:0]                             rrt_slot_pair,
  output wire [`PDC_NUM_CH*`PDC_LINE_GRANS*`PDC_SLOT_W-1:0] rrt_slot_idx,
  output wire                                               rrt_retire,

  input  wire [`PDC_NUM_CH-1:0]                             ch_rdata_valid,
  input  wire [`PDC_NUM_CH*`PDC_PORT_W-1:0]                 ch_rdata_port,
  input  wire [`PDC_NUM_CH*`PDC_SLOT_W-1:0]                 ch_rdata_slot,
  input  wire [`PDC_NUM_CH*`PDC_GRAN_W-1:0]                 ch_rdata_data,
  input  wire [`PDC_NUM_CH-1:0]                             ch_fwd_valid,
  output wire [`PDC_NUM_CH-1:0]                             ch_fwd_ready,
  input  wire [`PDC_NUM_CH*`PDC_PORT_W-1:0]                 ch_fwd_port,
  input  wire [`PDC_NUM_CH*`PDC_SLOT_W-1:0]                 ch_fwd_slot,
  input  wire [`PDC_NUM_CH*`PDC_GRAN_W-1:0]                 ch_fwd_data
);

`include "pdc_params.vh"

  localparam BURSTS   = PDC_RD_OUTSTANDING;
  localparam SLOTS    = PDC_RDB_SLOTS;
  localparam ALL_SLOTS = 2 * SLOTS;

  localparam [1:0] OUT_LAST = 2'd2;
  localparam [1:0] PORT_ID  = PORT;

  // burst tracker
  reg  [BURSTS-1:0]              rrt_trk_vld;
  reg  [BURSTS-1:0]              rrt_trk_done;
  reg  [BURSTS-1:0]              rrt_trk_err;
  reg  [BURSTS-1:0]              rrt_trk_held;
  reg  [BURSTS-1:0]              rrt_trk_head_vld;
  reg  [BURSTS-1:0]              rrt_trk_head_in;
  reg  [PDC_AXI_ID_W-1:0]        rrt_trk_id[0:BURSTS-1];
  reg  [PDC_AXI_LEN_W-1:0]       rrt_trk_len[0:BURSTS-1];
  reg  [2:0]                     rrt_trk_size[0:BURSTS-1];
  reg  [4:0]                     rrt_trk_wmask[0:BURSTS-1];
  reg  [1:0]                     rrt_trk_resp[0:BURSTS-1];
  reg  [5:0]                     rrt_trk_head[0:BURSTS-1];
  reg  [5:0]                     rrt_trk_tail[0:BURSTS-1];
  reg  [BURSTS-1:0]              rrt_trk_dep[0:BURSTS-1];
  reg  [BURSTS-1:0]              rrt_trk_older[0:BURSTS-1];
  reg  [4:0]                     rrt_alloc_idx_r;
  reg                            rrt_retire_r;
  wire [BURSTS-1:0]              rrt_live;
  wire [BURSTS-1:0]              rrt_alloc_hot;
  wire [BURSTS-1:0]              rrt_done_hot;
  wire [BURSTS-1:0]              rrt_retire_hot;
  wire [BURSTS-1:0]              rrt_vld_next;
  wire [BURSTS-1:0]              rrt_same_id;
  wire [4:0]                     rrt_alloc_free;

  // slots, channel in bit 5 of the slot index
  reg  [ALL_SLOTS-1:0]           rrt_slot_busy;
  reg  [ALL_SLOTS-1:0]           rrt_slot_filled;
  reg  [ALL_SLOTS-1:0]           rrt_slot_first;
  reg  [ALL_SLOTS-1:0]           rrt_slot_next_vld;
  reg  [4:0]                     rrt_slot_burst[0:ALL_SLOTS-1];
  reg  [4:0]                     rrt_slot_off[0:ALL_SLOTS-1];
  reg  [5:0]                     rrt_slot_beats[0:ALL_SLOTS-1];
  reg  [5:0]                     rrt_slot_next[0:ALL_SLOTS-1];
  reg  [1:0]                     rrt_slot_vld_r;
  reg  [1:0]                     rrt_slot_pair_r;
  reg  [4*PDC_SLOT_W-1:0]        rrt_slot_idx_r;
  wire [5:0]                     rrt_resv_first;
  wire [5:0]                     rrt_resv_second;
  wire [ALL_SLOTS-1:0]           rrt_resv_hot;
  wire [ALL_SLOTS-1:0]           rrt_free_hot;
  wire [ALL_SLOTS-1:0]           rrt_busy_next;
  wire [ALL_SLOTS-1:0]           rrt_slot_held;
  wire [ALL_SLOTS-1:0]           rrt_fill_hot;
  wire [4:0]                     rrt_slot_low0;
  wire [4:0]                     rrt_slot_low1;
  wire [4:0]                     rrt_slot_high0;
  wire [4:0]                     rrt_slot_high1;

  // reservation, one cycle behind the slot offer
  reg                            rrt_resv_vld_s1;
  reg  [5:0]                     rrt_resv_slot_s1;
  reg  [5:0]                     rrt_resv_second_s1;
  reg                            rrt_resv_pair_s1;
  reg  [4:0]                     rrt_resv_burst_s1;
  reg                            rrt_resv_last_s1;

  // data writes and forward skid buffers
  wire [1:0]                     rrt_dev_hit;
  wire [1:0]                     rrt_fwd_hit;
  reg  [PDC_SLOT_W-1:0]          rrt_skid_slot[0:3];
  reg  [PDC_GRAN_W-1:0]          rrt_skid_data[0:3];
  reg  [1:0]                     rrt_skid_rd;
  reg  [1:0]                     rrt_skid_wr;
  reg  [1:0]                     rrt_skid_count[0:1];
  reg  [1:0]                     rrt_fwd_ready_r;
  wire [1:0]                     rrt_skid_pop;
  wire [1:0]                     rrt_skid_push;
  wire [1:0]                     rrt_bypass;
  wire [1:0]                     rrt_ram_we;
  wire [PDC_SLOT_W-1:0]          rrt_ram_waddr[0:1];
  wire [PDC_GRAN_W-1:0]          rrt_ram_wdata[0:1];
  wire [1:0]                     rrt_ram_re;
  wire [PDC_GRAN_W-1:0]          rrt_ram_rdata[0:1];

  // arbiter
  wire [BURSTS-1:0]              rrt_cur_hot;
  wire [BURSTS-1:0]              rrt_eligible;
  wire [BURSTS-1:0]              rrt_pick;
  wire [4:0]                     rrt_pick_idx;
  reg                            rrt_next_vld;
  reg  [4:0]                     rrt_next_idx;
  wire                           rrt_load_cur;

  // current burst
  reg                            rrt_cur_vld;
  reg  [4:0]                     rrt_cur_idx;
  reg                            rrt_cur_err;
  reg  [PDC_AXI_ID_W-1:0]        rrt_cur_id;
  reg  [1:0]                     rrt_cur_resp;
  reg  [2:0]                     rrt_cur_size;
  reg  [4:0]                     rrt_cur_wmask;
  reg  [8:0]                     rrt_cur_left;
  reg  [5:0]                     rrt_cur_head;
  reg                            rrt_cur_fresh;
  reg                            rrt_cur_wait;
  reg  [4:0]                     rrt_cur_off;
  reg  [5:0]                     rrt_cur_slot_beats;
  wire [4:0]                     rrt_beat_off;
  wire [5:0]                     rrt_beat_slot_beats;
  wire [4:0]                     rrt_size_mask;
  wire [4:0]                     rrt_off_next;
  wire [PDC_MASK_W-1:0]          rrt_lanes;
  wire                           rrt_room;
  wire                           rrt_issue;
  wire                           rrt_last_beat;
  wire                           rrt_slot_end;
  wire                           rrt_link_ok;
  wire                           rrt_step;
  wire                           rrt_finish;

  // beat in the RAM read
  reg                            rrt_vld_s1;
  reg                            rrt_ch_s1;
  reg                            rrt_err_s1;
  reg  [PDC_MASK_W-1:0]          rrt_lanes_s1;
  reg  [PDC_AXI_ID_W-1:0]        rrt_id_s1;
  reg  [1:0]                     rrt_resp_s1;
  reg                            rrt_last_s1;
  reg  [4:0]                     rrt_burst_s1;
  wire [PDC_GRAN_W-1:0]          rrt_data_s1;
  reg  [PDC_GRAN_W-1:0]          rrt_lane_bits_s1;

  // R output queue
  reg  [PDC_GRAN_W-1:0]          rrt_out_data[0:OUT_LAST];
  reg  [PDC_AXI_ID_W-1:0]        rrt_out_id[0:OUT_LAST];
  reg  [1:0]                     rrt_out_resp[0:OUT_LAST];
  reg                            rrt_out_last[0:OUT_LAST];
  reg  [4:0]                     rrt_out_burst[0:OUT_LAST];
  reg  [1:0]                     rrt_out_rd;
  reg  [1:0]                     rrt_out_wr;
  reg  [1:0]                     rrt_out_count;
  wire                           rrt_out_pop;

  integer                        entry;
  integer                        lane;
  genvar                         ch;

  function [4:0] encode;
    input [BURSTS-1:0] hot;
    integer i;
    begin
      encode = 5'd0;
      for (i = 0; i < BURSTS; i = i + 1) begin
        if (hot[i]) begin
          encode = encode | i[4:0];
        end
      end
    end
  endfunction

  // lowest free entry as a one-hot, then encoded, to keep the depth logarithmic
  function [4:0] first_free;
    input [SLOTS-1:0] busy;
    reg   [SLOTS-1:0] free_bits;
    reg   [SLOTS-1:0] hot;
    integer i;
    begin
      free_bits = ~busy;
      for (i = 0; i < SLOTS; i = i + 1) begin
        hot[i] = free_bits[i] && (free_bits & ((32'd1 << i) - 32'd1)) == {SLOTS{1'b0}};
      end
      first_free = encode(hot);
    end
  endfunction

  // highest free entry, found apart from the lowest so the two searches run side by side
  function [4:0] last_free;
    input [SLOTS-1:0] busy;
    reg   [SLOTS-1:0] free_bits;
    reg   [SLOTS-1:0] hot;
    integer i;
    begin
      free_bits = ~busy;
      for (i = 0; i < SLOTS; i = i + 1) begin
        hot[i] = free_bits[i] && (free_bits & ~((32'd2 << i) - 32'd1)) == {SLOTS{1'b0}};
      end
      last_free = encode(hot);
    end
  endfunction

  // one-hot events
  assign rrt_alloc_hot  = rdp_alloc_valid ? ({{(BURSTS-1){1'b0}}, 1'b1} << rrt_alloc_idx_r) :
                                            {BURSTS{1'b0}};
  assign rrt_done_hot   = rrt_finish ? ({{(BURSTS-1){1'b0}}, 1'b1} << rrt_cur_idx) :
                                       {BURSTS{1'b0}};
  assign rrt_retire_hot = (rrt_out_pop && rrt_out_last[rrt_out_rd]) ?
                          ({{(BURSTS-1){1'b0}}, 1'b1} << rrt_out_burst[rrt_out_rd]) :
                          {BURSTS{1'b0}};
  assign rrt_live       = rrt_trk_vld & ~rrt_trk_done & ~rrt_done_hot;
  assign rrt_vld_next   = (rrt_trk_vld | rrt_alloc_hot) & ~rrt_retire_hot;
  assign rrt_alloc_free = first_free(rrt_vld_next);

  generate
    genvar same;
    for (same = 0; same < BURSTS; same = same + 1) begin : g_same_id
      assign rrt_same_id[same] = rrt_trk_id[same] == rdp_alloc_id;
    end
  endgenerate

  // tracker flags
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rrt_trk_vld     <= {BURSTS{1'b0}};
      rrt_trk_done    <= {BURSTS{1'b0}};
      rrt_trk_err     <= {BURSTS{1'b0}};
      rrt_trk_held   <= {BURSTS{1'b0}};
      rrt_trk_head_vld    <= {BURSTS{1'b0}};
      rrt_trk_head_in    <= {BURSTS{1'b0}};
      rrt_alloc_idx_r <= 5'd0;
      rrt_retire_r    <= 1'b0;
      for (entry = 0; entry < BURSTS; entry = entry + 1) begin
        rrt_trk_dep[entry] <= {BURSTS{1'b0}};
        rrt_trk_older[entry] <= {BURSTS{1'b0}};
      end
    end else begin
      rrt_trk_vld     <= rrt_vld_next;
      rrt_trk_done    <= (rrt_trk_done | rrt_done_hot) & ~rrt_alloc_hot;
      rrt_alloc_idx_r <= rrt_alloc_free;
      rrt_retire_r    <= |rrt_retire_hot;

      for (entry = 0; entry < BURSTS; entry = entry + 1) begin
        rrt_trk_dep[entry] <= rrt_trk_dep[entry] & ~rrt_done_hot;
        rrt_trk_older[entry] <= rrt_trk_older[entry] & ~rrt_done_hot;
      end

      // new burst
      if (rdp_alloc_valid) begin
        rrt_trk_err[rrt_alloc_idx_r]   <= rdp_alloc_resp != PDC_RESP_OKAY;
        rrt_trk_held[rrt_alloc_idx_r] <= rdp_alloc_resp != PDC_RESP_OKAY;
        rrt_trk_head_vld[rrt_alloc_idx_r]  <= 1'b0;
        rrt_trk_head_in[rrt_alloc_idx_r]  <= 1'b0;
        rrt_trk_dep[rrt_alloc_idx_r]   <= rrt_live & rrt_same_id;
        rrt_trk_older[rrt_alloc_idx_r]   <= rrt_live;
      end

      // slot linked to its burst
      if (rrt_resv_vld_s1) begin
        rrt_trk_head_vld[rrt_resv_burst_s1] <= 1'b1;
        if (rrt_resv_last_s1) begin
          rrt_trk_held[rrt_resv_burst_s1] <= 1'b1;
        end
      end

      // first granule in
      for (entry = 0; entry < ALL_SLOTS; entry = entry + 1) begin
        if (rrt_fill_hot[entry] && rrt_slot_first[entry]) begin
          rrt_trk_head_in[rrt_slot_burst[entry]] <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rdp_alloc_valid) begin
      rrt_trk_id[rrt_alloc_idx_r]    <= rdp_alloc_id;
      rrt_trk_len[rrt_alloc_idx_r]   <= rdp_alloc_len;
      rrt_trk_size[rrt_alloc_idx_r]  <= rdp_alloc_size;
      rrt_trk_wmask[rrt_alloc_idx_r] <= rdp_alloc_wmask;
      rrt_trk_resp[rrt_alloc_idx_r]  <= rdp_alloc_resp;
    end
    // links in split order, the second slot of a pair behind the first
    if (rrt_resv_vld_s1) begin
      if (!rrt_trk_head_vld[rrt_resv_burst_s1]) begin
        rrt_trk_head[rrt_resv_burst_s1] <= rrt_resv_slot_s1;
      end else begin
        rrt_slot_next[rrt_trk_tail[rrt_resv_burst_s1]] <= rrt_resv_slot_s1;
      end
      if (rrt_resv_pair_s1) begin
        rrt_slot_next[rrt_resv_slot_s1] <= rrt_resv_second_s1;
        rrt_trk_tail[rrt_resv_burst_s1] <= rrt_resv_second_s1;
      end else begin
        rrt_trk_tail[rrt_resv_burst_s1] <= rrt_resv_slot_s1;
      end
    end

    // The second slot of a pair starts at the granule's first byte.
    if (rdp_resv_valid) begin
      rrt_slot_burst[rrt_resv_first] <= rdp_resv_burst;
      rrt_slot_off[rrt_resv_first]   <= rdp_resv_off;
      rrt_slot_beats[rrt_resv_first] <= rdp_resv_beats[PDC_GRAN_SHIFT:0];
    end
    if (rdp_resv_valid && rdp_resv_pair) begin
      rrt_slot_burst[rrt_resv_second] <= rdp_resv_burst;
      rrt_slot_off[rrt_resv_second]   <= 5'd0;
      rrt_slot_beats[rrt_resv_second] <= rdp_resv_beats[2*PDC_GRAN_SHIFT+1:PDC_GRAN_SHIFT+1];
    end
  end

  assign rrt_alloc_idx = rrt_alloc_idx_r;
  assign rrt_retire    = rrt_retire_r;

  // slot state
  assign rrt_resv_first  = {rdp_resv_ch, rdp_resv_slot[PDC_SLOT_W-1:0]};
  assign rrt_resv_second = {rdp_resv_ch, rdp_resv_slot[2*PDC_SLOT_W-1:PDC_SLOT_W]};
  assign rrt_resv_hot    = (rdp_resv_valid ? ({{(ALL_SLOTS-1){1'b0}}, 1'b1} << rrt_resv_first) :
                                             {ALL_SLOTS{1'b0}})
                         | ((rdp_resv_valid && rdp_resv_pair) ?
                            ({{(ALL_SLOTS-1){1'b0}}, 1'b1} << rrt_resv_second) : {ALL_SLOTS{1'b0}});
  assign rrt_free_hot  = (rrt_step && !rrt_cur_err) ?
                         ({{(ALL_SLOTS-1){1'b0}}, 1'b1} << rrt_cur_head) : {ALL_SLOTS{1'b0}};
  assign rrt_busy_next = (rrt_slot_busy | rrt_resv_hot) & ~rrt_free_hot;

  // A slot freed in this cycle is offered one cycle later, which keeps the R issue logic out
  // of the offer path.
  assign rrt_slot_held = rrt_slot_busy | rrt_resv_hot;
  assign rrt_slot_low0  = first_free(rrt_slot_held[SLOTS-1:0]);
  assign rrt_slot_low1  = first_free(rrt_slot_held[ALL_SLOTS-1:SLOTS]);
  assign rrt_slot_high0 = last_free(rrt_slot_held[SLOTS-1:0]);
  assign rrt_slot_high1 = last_free(rrt_slot_held[ALL_SLOTS-1:SLOTS]);
  assign rrt_fill_hot   = {({{(SLOTS-1){1'b0}}, rrt_ram_we[1]} << rrt_ram_waddr[1]),
                          ({{(SLOTS-1){1'b0}}, rrt_ram_we[0]} << rrt_ram_waddr[0])};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rrt_slot_busy   <= {ALL_SLOTS{1'b0}};
      rrt_slot_filled    <= {ALL_SLOTS{1'b0}};
      rrt_slot_first  <= {ALL_SLOTS{1'b0}};
      rrt_slot_next_vld   <= {ALL_SLOTS{1'b0}};
      rrt_slot_vld_r  <= 2'b00;
      rrt_slot_pair_r <= 2'b00;
      rrt_slot_idx_r  <= {(4*PDC_SLOT_W){1'b0}};
      rrt_resv_vld_s1   <= 1'b0;
      rrt_resv_slot_s1  <= 6'd0;
      rrt_resv_second_s1 <= 6'd0;
      rrt_resv_pair_s1  <= 1'b0;
      rrt_resv_burst_s1 <= 5'd0;
      rrt_resv_last_s1  <= 1'b0;
    end else begin
      rrt_slot_busy <= rrt_busy_next;
      rrt_slot_filled  <= (rrt_slot_filled | rrt_fill_hot) & ~rrt_free_hot;

      // offers for the next reservation, two apart only when two slots are free
      rrt_slot_vld_r[0]   <= ~&rrt_slot_held[SLOTS-1:0];
      rrt_slot_vld_r[1]   <= ~&rrt_slot_held[ALL_SLOTS-1:SLOTS];
      rrt_slot_pair_r[0]  <= rrt_slot_low0 != rrt_slot_high0;
      rrt_slot_pair_r[1]  <= rrt_slot_low1 != rrt_slot_high1;
      rrt_slot_idx_r[4:0]   <= rrt_slot_low0;
      rrt_slot_idx_r[9:5]   <= rrt_slot_high0;
      rrt_slot_idx_r[14:10] <= rrt_slot_low1;
      rrt_slot_idx_r[19:15] <= rrt_slot_high1;

      rrt_resv_vld_s1 <= rdp_resv_valid;
      if (rdp_resv_valid) begin
        rrt_resv_slot_s1   <= rrt_resv_first;
        rrt_resv_second_s1 <= rrt_resv_second;
        rrt_resv_pair_s1   <= rdp_resv_pair;
        rrt_resv_burst_s1  <= rdp_resv_burst;
        rrt_resv_last_s1   <= rdp_resv_last;
      end

      // links
      if (rdp_resv_valid) begin
        rrt_slot_next_vld[rrt_resv_first] <= 1'b0;
        rrt_slot_first[rrt_resv_first]    <= 1'b0;
      end
      if (rdp_resv_valid && rdp_resv_pair) begin
        rrt_slot_next_vld[rrt_resv_second] <= 1'b0;
        rrt_slot_first[rrt_resv_second]    <= 1'b0;
      end
      if (rrt_resv_vld_s1) begin
        if (rrt_trk_head_vld[rrt_resv_burst_s1]) begin
          rrt_slot_next_vld[rrt_trk_tail[rrt_resv_burst_s1]] <= 1'b1;
        end else begin
          rrt_slot_first[rrt_resv_slot_s1] <= 1'b1;
        end
        if (rrt_resv_pair_s1) begin
          rrt_slot_next_vld[rrt_resv_slot_s1] <= 1'b1;
        end
      end
    end
  end

  assign rrt_slot_vld  = rrt_slot_vld_r;
  assign rrt_slot_pair = rrt_slot_pair_r;
  assign rrt_slot_idx = rrt_slot_idx_r;

  // data writes, device data first
  generate
    for (ch = 0; ch < 2; ch = ch + 1) begin : g_ch
      assign rrt_dev_hit[ch]   = ch_rdata_valid[ch] && ch_rdata_port[ch*PDC_PORT_W +: PDC_PORT_W] == PORT_ID;
      assign rrt_fwd_hit[ch]   = ch_fwd_valid[ch] && ch_fwd_port[ch*PDC_PORT_W +: PDC_PORT_W] == PORT_ID;
      assign rrt_skid_pop[ch]  = !rrt_dev_hit[ch] && rrt_skid_count[ch] != 2'd0;
      assign rrt_bypass[ch]    = !rrt_dev_hit[ch] && rrt_skid_count[ch] == 2'd0 && rrt_fwd_hit[ch];
      assign rrt_skid_push[ch] = rrt_fwd_hit[ch] && !rrt_bypass[ch];
      assign rrt_ram_we[ch]    = rrt_dev_hit[ch] || rrt_skid_pop[ch] || rrt_bypass[ch];
      assign rrt_ram_waddr[ch] = rrt_dev_hit[ch] ? ch_rdata_slot[ch*PDC_SLOT_W +: PDC_SLOT_W] :
                                 rrt_skid_pop[ch] ? rrt_skid_slot[{ch[0], rrt_skid_rd[ch]}] :
                                 ch_fwd_slot[ch*PDC_SLOT_W +: PDC_SLOT_W];
      assign rrt_ram_wdata[ch] = rrt_dev_hit[ch] ? ch_rdata_data[ch*PDC_GRAN_W +: PDC_GRAN_W] :
                                 rrt_skid_pop[ch] ? rrt_skid_data[{ch[0], rrt_skid_rd[ch]}] :
                                 ch_fwd_data[ch*PDC_GRAN_W +: PDC_GRAN_W];
      assign rrt_ram_re[ch]    = rrt_issue && !rrt_cur_err && rrt_cur_head[5] == ch[0];

      // The channel sends a forward one cycle after it saw ready, so ready stays low unless
      // both skid entries are free.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rrt_skid_rd[ch]     <= 1'b0;
          rrt_skid_wr[ch]     <= 1'b0;
          rrt_skid_count[ch]  <= 2'd0;
          rrt_fwd_ready_r[ch] <= 1'b0;
        end else begin
          if (rrt_skid_pop[ch]) begin
            rrt_skid_rd[ch] <= !rrt_skid_rd[ch];
          end
          if (rrt_skid_push[ch]) begin
            rrt_skid_wr[ch] <= !rrt_skid_wr[ch];
          end
          rrt_skid_count[ch]  <= rrt_skid_count[ch] + {1'b0, rrt_skid_push[ch]} - {1'b0, rrt_skid_pop[ch]};
          rrt_fwd_ready_r[ch] <= (rrt_skid_count[ch] + {1'b0, rrt_skid_push[ch]} - {1'b0, rrt_skid_pop[ch]}) == 2'd0;
        end
      end

      always @(posedge clk) begin
        if (rrt_skid_push[ch]) begin
          rrt_skid_slot[{ch[0], rrt_skid_wr[ch]}] <= ch_fwd_slot[ch*PDC_SLOT_W +: PDC_SLOT_W];
          rrt_skid_data[{ch[0], rrt_skid_wr[ch]}] <= ch_fwd_data[ch*PDC_GRAN_W +: PDC_GRAN_W];
        end
      end

      pdc_ram_1r1w #(
        .DEPTH(SLOTS),
        .WIDTH(PDC_GRAN_W)
      ) u_ram (
        .clk    (clk),
        .wr_en  (rrt_ram_we[ch]),
        .wr_addr(rrt_ram_waddr[ch]),
        .wr_data(rrt_ram_wdata[ch]),
        .rd_en  (rrt_ram_re[ch]),
        .rd_addr(rrt_cur_head[4:0]),
        .rd_data(rrt_ram_rdata[ch])
      );
    end
  endgenerate

  assign ch_fwd_ready = rrt_fwd_ready_r;

  // Eligible bursts. A burst whose only older unfinished burst is the current one counts as
  // the oldest, because it cannot start before the current one has sent RLAST.
  assign rrt_cur_hot = rrt_cur_vld ? ({{(BURSTS-1){1'b0}}, 1'b1} << rrt_cur_idx) : {BURSTS{1'b0}};

  generate
    genvar burst;
    for (burst = 0; burst < BURSTS; burst = burst + 1) begin : g_burst
      assign rrt_eligible[burst] = rrt_trk_vld[burst] && !rrt_trk_done[burst]
                            && rrt_trk_dep[burst] == {BURSTS{1'b0}}
                            && (rrt_trk_err[burst] || rrt_trk_head_in[burst])
                            && (rrt_trk_held[burst] || (rrt_trk_older[burst] & ~rrt_cur_hot) == {BURSTS{1'b0}})
                            && !(rrt_cur_vld && rrt_cur_idx == burst)
                            && !(rrt_next_vld && rrt_next_idx == burst);
      assign rrt_pick[burst] = rrt_eligible[burst] && (rrt_eligible & rrt_trk_older[burst]) == {BURSTS{1'b0}};
    end
  endgenerate

  assign rrt_pick_idx = encode(rrt_pick);
  assign rrt_load_cur = !rrt_cur_vld || rrt_finish;

  // next burst, picked ahead of time
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rrt_next_vld <= 1'b0;
      rrt_next_idx <= 5'd0;
    end else if (!rrt_next_vld || rrt_load_cur) begin
      rrt_next_vld <= |rrt_pick;
      rrt_next_idx <= rrt_pick_idx;
    end
  end

  // beat of the current burst
  assign rrt_beat_off    = rrt_cur_fresh ? rrt_slot_off[rrt_cur_head] : rrt_cur_off;
  assign rrt_beat_slot_beats = rrt_cur_fresh ? rrt_slot_beats[rrt_cur_head] : rrt_cur_slot_beats;
  assign rrt_size_mask   = ~(5'h1F << rrt_cur_size);
  assign rrt_off_next    = (rrt_beat_off & ~rrt_cur_wmask)
                         | (((rrt_beat_off & ~rrt_size_mask) + (5'd1 << rrt_cur_size)) & rrt_cur_wmask);
  assign rrt_room        = ({1'b0, rrt_out_count} + {2'd0, rrt_vld_s1}) <= {1'b0, OUT_LAST};
  assign rrt_issue       = rrt_cur_vld && rrt_room && !rrt_cur_wait
                         && (rrt_cur_err || rrt_slot_filled[rrt_cur_head]);
  assign rrt_last_beat   = rrt_cur_left == 9'd1;
  assign rrt_slot_end    = rrt_beat_slot_beats == 6'd1;
  assign rrt_link_ok     = rrt_slot_next_vld[rrt_cur_head];
  assign rrt_finish      = rrt_issue && rrt_last_beat;

  // A slot is let go once its last beat is read and the next slot of its burst is linked, so a
  // late link never lands on a slot that has been handed out again.
  assign rrt_step = rrt_cur_vld && (rrt_cur_wait ? rrt_link_ok :
                    (rrt_issue && (rrt_cur_err || (rrt_slot_end && (rrt_last_beat || rrt_link_ok)))));

  assign rrt_lanes = ({PDC_MASK_W{1'b1}} << rrt_beat_off)
                   & (~({PDC_MASK_W{1'b1}} << (6'd1 << rrt_cur_size)) << (rrt_beat_off & ~rrt_size_mask));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rrt_cur_vld    <= 1'b0;
      rrt_cur_idx    <= 5'd0;
      rrt_cur_err    <= 1'b0;
      rrt_cur_id     <= {PDC_AXI_ID_W{1'b0}};
      rrt_cur_resp   <= 2'd0;
      rrt_cur_size   <= 3'd0;
      rrt_cur_wmask  <= 5'd0;
      rrt_cur_left   <= 9'd0;
      rrt_cur_head   <= 6'd0;
      rrt_cur_fresh  <= 1'b0;
      rrt_cur_wait   <= 1'b0;
      rrt_cur_off    <= 5'd0;
      rrt_cur_slot_beats <= 6'd0;
    end else if (rrt_load_cur) begin
      rrt_cur_vld    <= rrt_next_vld;
      rrt_cur_idx    <= rrt_next_idx;
      rrt_cur_err    <= rrt_trk_err[rrt_next_idx];
      rrt_cur_id     <= rrt_trk_id[rrt_next_idx];
      rrt_cur_resp   <= rrt_trk_resp[rrt_next_idx];
      rrt_cur_size   <= rrt_trk_size[rrt_next_idx];
      rrt_cur_wmask  <= rrt_trk_wmask[rrt_next_idx];
      rrt_cur_left   <= {1'b0, rrt_trk_len[rrt_next_idx]} + 9'd1;
      rrt_cur_head   <= rrt_trk_head[rrt_next_idx];
      rrt_cur_fresh  <= 1'b1;
      rrt_cur_wait   <= 1'b0;
    end else begin
      if (rrt_issue) begin
        rrt_cur_left   <= rrt_cur_left - 9'd1;
        rrt_cur_off    <= rrt_off_next;
        rrt_cur_slot_beats <= rrt_beat_slot_beats - 6'd1;
        rrt_cur_fresh  <= 1'b0;
        if (!rrt_cur_err && rrt_slot_end && !rrt_link_ok) begin
          rrt_cur_wait <= 1'b1;
        end
      end
      if (rrt_step) begin
        rrt_cur_head  <= rrt_slot_next[rrt_cur_head];
        rrt_cur_fresh <= 1'b1;
        rrt_cur_wait  <= 1'b0;
      end
    end
  end

  // RAM read stage
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rrt_vld_s1   <= 1'b0;
      rrt_ch_s1    <= 1'b0;
      rrt_err_s1   <= 1'b0;
      rrt_lanes_s1 <= {PDC_MASK_W{1'b0}};
      rrt_id_s1    <= {PDC_AXI_ID_W{1'b0}};
      rrt_resp_s1  <= 2'd0;
      rrt_last_s1  <= 1'b0;
      rrt_burst_s1 <= 5'd0;
    end else begin
      rrt_vld_s1 <= rrt_issue;
      if (rrt_issue) begin
        rrt_ch_s1    <= rrt_cur_head[5];
        rrt_err_s1   <= rrt_cur_err;
        rrt_lanes_s1 <= rrt_lanes;
        rrt_id_s1    <= rrt_cur_id;
        rrt_resp_s1  <= rrt_cur_resp;
        rrt_last_s1  <= rrt_last_beat;
        rrt_burst_s1 <= rrt_cur_idx;
      end
    end
  end

  always @(*) begin
    for (lane = 0; lane < PDC_MASK_W; lane = lane + 1) begin
      rrt_lane_bits_s1[lane*8 +: 8] = {8{rrt_lanes_s1[lane] && !rrt_err_s1}};
    end
  end

  assign rrt_data_s1 = (rrt_ch_s1 ? rrt_ram_rdata[1] : rrt_ram_rdata[0]) & rrt_lane_bits_s1;

  // R output queue
  assign rrt_out_pop = rrt_out_count != 2'd0 && s_rready;

  always @(posedge clk) begin
    if (rrt_vld_s1) begin
      rrt_out_data[rrt_out_wr]  <= rrt_data_s1;
      rrt_out_id[rrt_out_wr]    <= rrt_id_s1;
      rrt_out_resp[rrt_out_wr]  <= rrt_resp_s1;
      rrt_out_last[rrt_out_wr]  <= rrt_last_s1;
      rrt_out_burst[rrt_out_wr] <= rrt_burst_s1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rrt_out_rd    <= 2'd0;
      rrt_out_wr    <= 2'd0;
      rrt_out_count <= 2'd0;
    end else begin
      if (rrt_out_pop) begin
        rrt_out_rd <= (rrt_out_rd == OUT_LAST) ? 2'd0 : rrt_out_rd + 2'd1;
      end
      if (rrt_vld_s1) begin
        rrt_out_wr <= (rrt_out_wr == OUT_LAST) ? 2'd0 : rrt_out_wr + 2'd1;
      end
      rrt_out_count <= rrt_out_count + {1'b0, rrt_vld_s1} - {1'b0, rrt_out_pop};
    end
  end

  assign s_rvalid = rrt_out_count != 2'd0;
  assign s_rid    = rrt_out_id[rrt_out_rd];
  assign s_rdata  = rrt_out_data[rrt_out_rd];
  assign s_rresp  = rrt_out_resp[rrt_out_rd];
  assign s_rlast  = rrt_out_last[rrt_out_rd];

endmodule
