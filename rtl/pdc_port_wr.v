`include "pdc_widths.vh"

// Write side of one AXI port. An accepted AW is checked for errors and queued, and its W beats
// are merged into the granules of a 64-byte line with a byte mask per granule. A line access
// goes to the channel, strictly in order, once the burst leaves the line, passes its wrap point
// or ends. B responses leave in AW order once the admitted-access count reaches the handed
// count recorded at the burst's last access. Error bursts take their W beats and record a mark
// without handing anything over.
module pdc_port_wr (
  input  wire                        clk,
  input  wire                        rst_n,
  input  wire [`PDC_CFG_W-1:0]       cfg,

  input  wire [`PDC_AXI_ID_W-1:0]    s_awid,
  input  wire [`PDC_AXI_ADDR_W-1:0]  s_awaddr,
  input  wire [`PDC_AXI_LEN_W-1:0]   s_awlen,
  input  wire [`PDC_AXI_SIZE_W-1:0]  s_awsize,
  input  wire [`PDC_AXI_BURST_W-1:0] s_awburst,
  input  wire                        s_awlock,
  input  wire [`PDC_AXI_QOS_W-1:0]   s_awqos,
  input  wire                        s_awvalid,
  output wire                        s_awready,

  input  wire [`PDC_AXI_DATA_W-1:0]  s_wdata,
  input  wire [`PDC_AXI_STRB_W-1:0]  s_wstrb,
  input  wire                        s_wlast,
  input  wire                        s_wvalid,
  output wire                        s_wready,

  output wire [`PDC_AXI_ID_W-1:0]    s_bid,
  output wire [`PDC_AXI_RESP_W-1:0]  s_bresp,
  output wire                        s_bvalid,
  input  wire                        s_bready,

  output wire [`PDC_AXI_ADDR_W-1:0]  wrp_map_addr,
  output wire [`PDC_AXI_ADDR_W-1:0]  wrp_chk_addr,
  input  wire                        map_ch,
  input  wire [`PDC_BANK_W-1:0]      map_bank,
  input  wire [`PDC_ROW_W-1:0]       map_row,
  input  wire [`PDC_COL_W-1:0]       map_col,
  input  wire                        map_chk_decerr,

  output wire                        prt_wr_valid,
  input  wire                        prt_wr_ready,
  output wire                        prt_wr_ch,
  output wire [`PDC_BANK_W-1:0]      prt_wr_bank,
  output wire [`PDC_ROW_W-1:0]       prt_wr_row,
  output wire [`PDC_LINE_COL_W-1:0]  prt_wr_line,
  output wire [`PDC_GMASK_W-1:0]     prt_wr_gmask,
  output wire [`PDC_LINE_W-1:0]      prt_wr_data,
  output wire [`PDC_LINE_MASK_W-1:0] prt_wr_strb,
  output wire [`PDC_URG_W-1:0]       prt_wr_urg,
  input  wire [`PDC_NUM_CH-1:0]      adm_wr_done
);

`include "pdc_params.vh"
`include "pdc_regmap.vh"

  localparam QUEUE_DEPTH = PDC_WR_OUTSTANDING;
  localparam QUEUE_W     = 4;
  localparam MARK_W      = 16;

  // acceptance
  reg  [4:0]                  wrp_count;
  reg                         wrp_awready;
  wire                        wrp_aw_fire;
  wire                        wrp_b_fire;
  wire [4:0]                  wrp_count_next;

  // checked AW
  reg                         wrp_vld_s0;
  reg  [PDC_AXI_ID_W-1:0]     wrp_id_s0;
  reg  [PDC_AXI_ADDR_W-1:0]   wrp_addr_s0;
  reg  [PDC_AXI_LEN_W-1:0]    wrp_len_s0;
  reg  [2:0]                  wrp_size_s0;
  reg  [1:0]                  wrp_burst_s0;
  reg  [3:0]                  wrp_qos_s0;
  wire [3:0]                  wrp_thr1;
  wire [3:0]                  wrp_thr2;
  wire [3:0]                  wrp_thr3;
  wire [1:0]                  wrp_urg_s0;
  wire [4:0]                  wrp_size_mask_s0;
  wire [13:0]                 wrp_last_beat_s0;
  wire [2:0]                  wrp_len_log_s0;
  wire [3:0]                  wrp_win_log_s0;
  wire                        wrp_is_fixed_s0;
  wire                        wrp_is_wrap_s0;
  wire                        wrp_slverr_s0;
  wire [1:0]                  wrp_resp_s0;
  wire                        wrp_wrap_small_s0;
  wire [4:0]                  wrp_wmask_s0;
  wire [3:0]                  wrp_wrap_s0;

  // AW queue
  reg  [PDC_AXI_ADDR_W-1:0]   wrp_queue_addr[0:QUEUE_DEPTH-1];
  reg  [PDC_AXI_LEN_W-1:0]    wrp_queue_len[0:QUEUE_DEPTH-1];
  reg  [2:0]                  wrp_queue_size[0:QUEUE_DEPTH-1];
  reg                         wrp_queue_fixed[0:QUEUE_DEPTH-1];
  reg                         wrp_queue_small[0:QUEUE_DEPTH-1];
  reg  [4:0]                  wrp_queue_wmask[0:QUEUE_DEPTH-1];
  reg  [3:0]                  wrp_queue_wrap[0:QUEUE_DEPTH-1];
  reg  [PDC_URG_W-1:0]        wrp_queue_urg[0:QUEUE_DEPTH-1];
  reg  [PDC_AXI_ID_W-1:0]     wrp_queue_id[0:QUEUE_DEPTH-1];
  reg  [1:0]                  wrp_queue_resp[0:QUEUE_DEPTH-1];
  reg  [QUEUE_W-1:0]          wrp_queue_wr;
  reg  [QUEUE_W-1:0]          wrp_queue_rd;
  reg  [QUEUE_W:0]            wrp_queue_count;
  wire                        wrp_queue_pop;

  // beat assembly
  reg                         wrp_merge_vld;
  reg  [PDC_AXI_ADDR_W-1:5]   wrp_merge_granule;
  reg  [4:0]                  wrp_merge_offset;
  reg  [8:0]                  wrp_merge_left;
  reg  [2:0]                  wrp_merge_size;
  reg                         wrp_merge_fixed;
  reg                         wrp_merge_small;
  reg  [4:0]                  wrp_merge_wmask;
  reg  [6:0]                  wrp_merge_wrap;
  reg  [PDC_URG_W-1:0]        wrp_merge_urg;
  reg  [PDC_AXI_ID_W-1:0]     wrp_merge_id;
  reg  [1:0]                  wrp_merge_resp;
  reg  [PDC_LINE_W-1:0]       wrp_merge_data;
  reg  [PDC_LINE_MASK_W-1:0]  wrp_merge_strb;
  reg  [PDC_GMASK_W-1:0]      wrp_merge_gmask;
  wire                        wrp_merge_err;
  wire                        wrp_w_fire;
  wire                        wrp_merge_load;
  wire [4:0]                  wrp_merge_size_mask;
  wire [4:0]                  wrp_merge_beat_base;
  wire [5:0]                  wrp_merge_beat_bytes;
  wire [5:0]                  wrp_merge_step;
  wire [PDC_MASK_W-1:0]       wrp_merge_window;
  wire [PDC_MASK_W-1:0]       wrp_merge_lanes;
  wire [PDC_LINE_MASK_W-1:0]  wrp_merge_line_lanes;
  wire [PDC_LINE_MASK_W-1:0]  wrp_merge_strb_next;
  wire [PDC_GMASK_W-1:0]      wrp_merge_gmask_next;
  reg  [PDC_LINE_W-1:0]       wrp_merge_data_next;
  reg  [PDC_LINE_W-1:0]       wrp_merge_data_out;
  wire                        wrp_merge_last;
  wire                        wrp_merge_gran_end;
  wire                        wrp_merge_line_end;
  wire [4:0]                  wrp_merge_offset_next;
  wire [6:0]                  wrp_merge_granule_next;

  // granule to the channel
  reg                         wrp_vld_s1;
  reg                         wrp_tok_s1;
  reg                         wrp_ch_s1;
  reg  [PDC_BANK_W-1:0]       wrp_bank_s1;
  reg  [PDC_ROW_W-1:0]        wrp_row_s1;
  reg  [PDC_LINE_COL_W-1:0]   wrp_line_s1;
  reg  [PDC_GMASK_W-1:0]      wrp_gmask_s1;
  reg  [PDC_LINE_W-1:0]       wrp_data_s1;
  reg  [PDC_LINE_MASK_W-1:0]  wrp_strb_s1;
  reg  [PDC_URG_W-1:0]        wrp_urg_s1;
  reg                         wrp_last_s1;
  reg  [PDC_AXI_ID_W-1:0]     wrp_id_s1;
  reg  [1:0]                  wrp_resp_s1;
  wire                        wrp_adv_s1;
  wire                        wrp_free_s1;
  wire                        wrp_hand;

  // B marks
  reg  [MARK_W-1:0]           wrp_handed_ch0;
  reg  [MARK_W-1:0]           wrp_handed_ch1;
  reg  [MARK_W-1:0]           wrp_admitted_ch0;
  reg  [MARK_W-1:0]           wrp_admitted_ch1;
  reg  [MARK_W-1:0]           wrp_b_mark_ch0[0:QUEUE_DEPTH-1];
  reg  [MARK_W-1:0]           wrp_b_mark_ch1[0:QUEUE_DEPTH-1];
  wire [MARK_W-1:0]           wrp_b_slack_ch0;
  wire [MARK_W-1:0]           wrp_b_slack_ch1;
  wire                        wrp_hand_ch0;
  wire                        wrp_hand_ch1;
  reg  [PDC_AXI_ID_W-1:0]     wrp_b_id[0:QUEUE_DEPTH-1];
  reg  [1:0]                  wrp_b_resp[0:QUEUE_DEPTH-1];
  reg  [QUEUE_W-1:0]          wrp_b_wr;
  reg  [QUEUE_W-1:0]          wrp_b_rd;
  reg  [QUEUE_W:0]            wrp_b_count;
  wire                        wrp_b_push;
  wire                        wrp_b_load;
  reg                         wrp_bvalid;
  reg  [PDC_AXI_ID_W-1:0]     wrp_bid;
  reg  [1:0]                  wrp_bresp;

  wire                        unused_wrp;

  integer                     lane;

  // outstanding bursts
  assign wrp_aw_fire    = s_awvalid && wrp_awready;
  assign wrp_b_fire     = wrp_bvalid && s_bready;
  assign wrp_count_next = wrp_count + {4'd0, wrp_aw_fire} - {4'd0, wrp_b_fire};
  assign s_awready      = wrp_awready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wrp_count   <= 5'd0;
      wrp_awready <= 1'b0;
    end else begin
      wrp_count   <= wrp_count_next;
      wrp_awready <= wrp_count_next < PDC_WR_OUTSTANDING[4:0];
    end
  end

  // AW register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wrp_vld_s0   <= 1'b0;
      wrp_id_s0    <= {PDC_AXI_ID_W{1'b0}};
      wrp_addr_s0  <= {PDC_AXI_ADDR_W{1'b0}};
      wrp_len_s0   <= {PDC_AXI_LEN_W{1'b0}};
      wrp_size_s0  <= 3'd0;
      wrp_burst_s0 <= 2'd0;
      wrp_qos_s0   <= 4'd0;
    end else begin
      wrp_vld_s0 <= wrp_aw_fire;
      if (wrp_aw_fire) begin
        wrp_id_s0    <= s_awid;
        wrp_addr_s0  <= s_awaddr;
        wrp_len_s0   <= s_awlen;
        wrp_size_s0  <= s_awsize;
        wrp_burst_s0 <= s_awburst;
        wrp_qos_s0   <= s_awqos;
      end
    end
  end

  // urgency
  assign wrp_thr1   = cfg[PDC_CFG_QOS_URGENCY_THR1_MSB:PDC_CFG_QOS_URGENCY_THR1_LSB];
  assign wrp_thr2   = cfg[PDC_CFG_QOS_URGENCY_THR2_MSB:PDC_CFG_QOS_URGENCY_THR2_LSB];
  assign wrp_thr3   = cfg[PDC_CFG_QOS_URGENCY_THR3_MSB:PDC_CFG_QOS_URGENCY_THR3_LSB];
  assign wrp_urg_s0 = {1'b0, wrp_qos_s0 >= wrp_thr1} + {1'b0, wrp_qos_s0 >= wrp_thr2}
                    + {1'b0, wrp_qos_s0 >= wrp_thr3};

  // burst checks
  assign wrp_is_fixed_s0   = wrp_burst_s0 == PDC_BURST_FIXED;
  assign wrp_is_wrap_s0    = wrp_burst_s0 == PDC_BURST_WRAP;
  assign wrp_size_mask_s0  = ~(5'h1F << wrp_size_s0);
  assign wrp_last_beat_s0  = {2'b00, wrp_addr_s0[11:0] & ~{7'd0, wrp_size_mask_s0}}
                           + ({6'd0, wrp_len_s0} << wrp_size_s0);
  assign wrp_len_log_s0    = (wrp_len_s0 == 8'd1)  ? 3'd1 :
                             (wrp_len_s0 == 8'd3)  ? 3'd2 :
                             (wrp_len_s0 == 8'd7)  ? 3'd3 :
                             (wrp_len_s0 == 8'd15) ? 3'd4 : 3'd0;
  assign wrp_win_log_s0    = {1'b0, wrp_size_s0} + {1'b0, wrp_len_log_s0};

  // Sizes above 32 bytes and the reserved burst type get SLVERR, as on the read side.
  assign wrp_slverr_s0 = (wrp_size_s0 > 3'd5)
                       || (wrp_burst_s0 == 2'd3)
                       || (wrp_burst_s0 == PDC_BURST_INCR && wrp_last_beat_s0[13:12] != 2'b00)
                       || (wrp_is_fixed_s0 && wrp_len_s0 > 8'd15)
                       || (wrp_is_wrap_s0 && wrp_len_log_s0 == 3'd0)
                       || (wrp_is_wrap_s0 && (wrp_addr_s0[4:0] & wrp_size_mask_s0) != 5'd0);
  assign wrp_resp_s0   = wrp_slverr_s0  ? PDC_RESP_SLVERR :
                         map_chk_decerr ? PDC_RESP_DECERR : PDC_RESP_OKAY;
  assign wrp_chk_addr  = wrp_addr_s0;

  // wrap windows
  assign wrp_wrap_small_s0 = wrp_is_wrap_s0 && wrp_win_log_s0 <= 4'd5;
  assign wrp_wmask_s0      = wrp_wrap_small_s0 ? ~(5'h1F << wrp_win_log_s0) : 5'h1F;
  assign wrp_wrap_s0      = (wrp_is_wrap_s0 && !wrp_wrap_small_s0) ?
                             ~(4'hF << (wrp_win_log_s0 - 4'd5)) : 4'h0;

  // AW queue, bounded by the outstanding limit
  always @(posedge clk) begin
    if (wrp_vld_s0) begin
      wrp_queue_addr[wrp_queue_wr]  <= wrp_addr_s0;
      wrp_queue_len[wrp_queue_wr]   <= wrp_len_s0;
      wrp_queue_size[wrp_queue_wr]  <= wrp_size_s0;
      wrp_queue_fixed[wrp_queue_wr] <= wrp_is_fixed_s0;
      wrp_queue_small[wrp_queue_wr] <= wrp_wrap_small_s0;
      wrp_queue_wmask[wrp_queue_wr] <= wrp_wmask_s0;
      wrp_queue_wrap[wrp_queue_wr]  <= wrp_wrap_s0;
      wrp_queue_urg[wrp_queue_wr]   <= wrp_urg_s0;
      wrp_queue_id[wrp_queue_wr]    <= wrp_id_s0;
      wrp_queue_resp[wrp_queue_wr]  <= wrp_resp_s0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wrp_queue_wr    <= {QUEUE_W{1'b0}};
      wrp_queue_rd    <= {QUEUE_W{1'b0}};
      wrp_queue_count <= {(QUEUE_W+1){1'b0}};
    end else begin
      if (wrp_vld_s0) begin
        wrp_queue_wr <= wrp_queue_wr + 1'b1;
      end
      if (wrp_queue_pop) begin
        wrp_queue_rd <= wrp_queue_rd + 1'b1;
      end
      wrp_queue_count <= wrp_queue_count + {{QUEUE_W{1'b0}}, wrp_vld_s0}
                         - {{QUEUE_W{1'b0}}, wrp_queue_pop};
    end
  end

  // beat lanes and granule boundary
  assign wrp_merge_err          = (wrp_merge_resp != PDC_RESP_OKAY);
  assign s_wready               = wrp_merge_vld && wrp_free_s1;
  assign wrp_w_fire             = s_wvalid && s_wready;
  assign wrp_merge_last         = (wrp_merge_left == 9'd1);
  assign wrp_merge_size_mask    = ~(5'h1F << wrp_merge_size);
  assign wrp_merge_beat_base    = wrp_merge_offset & ~wrp_merge_size_mask;
  assign wrp_merge_beat_bytes   = 6'd1 << wrp_merge_size;
  assign wrp_merge_step         = {1'b0, wrp_merge_beat_base} + wrp_merge_beat_bytes;
  assign wrp_merge_window       = ~({PDC_MASK_W{1'b1}} << wrp_merge_beat_bytes)
                                  << wrp_merge_beat_base;
  assign wrp_merge_lanes        = wrp_merge_err ? {PDC_MASK_W{1'b0}}
                                : (({PDC_MASK_W{1'b1}} << wrp_merge_offset)
                                   & wrp_merge_window & s_wstrb);
  assign wrp_merge_line_lanes   = wrp_merge_granule[5] ? {wrp_merge_lanes, {PDC_MASK_W{1'b0}}}
                                                       : {{PDC_MASK_W{1'b0}}, wrp_merge_lanes};
  assign wrp_merge_strb_next    = wrp_merge_strb | wrp_merge_line_lanes;
  assign wrp_merge_gmask_next   = wrp_merge_gmask
                                | {wrp_merge_granule[5], !wrp_merge_granule[5]};

  // A FIXED burst never leaves its granule, so all its beats merge into one write and the
  // later beat wins per byte. Leaving granule 0 always enters granule 1 of the same line,
  // because a WRAP window above one granule is whole lines, so only the end of granule 1 or
  // of the burst closes the line.
  assign wrp_merge_gran_end     = wrp_merge_last
                                || (!wrp_merge_err && !wrp_merge_fixed && !wrp_merge_small
                                    && wrp_merge_step[5]);
  assign wrp_merge_line_end     = wrp_merge_last
                                || (!wrp_merge_err && !wrp_merge_fixed && !wrp_merge_small
                                    && wrp_merge_step[5] && wrp_merge_granule[5]);
  assign wrp_merge_offset_next  = wrp_merge_fixed ? wrp_merge_offset
                                : (wrp_merge_offset & ~wrp_merge_wmask)
                                  | (wrp_merge_step[4:0] & wrp_merge_wmask);
  assign wrp_merge_granule_next = (wrp_merge_granule[11:5] & ~wrp_merge_wrap)
                                | ((wrp_merge_granule[11:5] + 7'd1) & wrp_merge_wrap);
  assign wrp_merge_load         = (!wrp_merge_vld || (wrp_w_fire && wrp_merge_last))
                                && (wrp_queue_count != 0);
  assign wrp_queue_pop          = wrp_merge_load;
  assign wrp_map_addr           = {wrp_merge_granule, 5'd0};

  always @(*) begin
    for (lane = 0; lane < PDC_LINE_MASK_W; lane = lane + 1) begin
      wrp_merge_data_next[lane*8+:8] = wrp_merge_line_lanes[lane] ?
                                       s_wdata[(lane%PDC_MASK_W)*8+:8] : wrp_merge_data[lane*8+:8];
      wrp_merge_data_out[lane*8+:8]  = wrp_merge_strb_next[lane] ? wrp_merge_data_next[lane*8+:8]
                                                                 : 8'd0;
    end
  end

  // Granule-number bits that advance within the burst. A WRAP burst keeps those above its
  // window, an INCR burst advances all of them and a FIXED burst none.
  wire [3:0] wrp_head_wrap;
  wire [6:0] wrp_load_wrap;

  assign wrp_head_wrap = wrp_queue_wrap[wrp_queue_rd];
  assign wrp_load_wrap = wrp_queue_fixed[wrp_queue_rd] ? 7'h00
                       : (wrp_head_wrap != 4'h0)       ? {3'd0, wrp_head_wrap}
                       :                                 7'h7F;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wrp_merge_vld     <= 1'b0;
      wrp_merge_granule <= {(PDC_AXI_ADDR_W-5){1'b0}};
      wrp_merge_offset  <= 5'd0;
      wrp_merge_left    <= 9'd0;
      wrp_merge_size    <= 3'd0;
      wrp_merge_fixed   <= 1'b0;
      wrp_merge_small   <= 1'b0;
      wrp_merge_wmask   <= 5'd0;
      wrp_merge_wrap    <= 7'd0;
      wrp_merge_urg     <= {PDC_URG_W{1'b0}};
      wrp_merge_id      <= {PDC_AXI_ID_W{1'b0}};
      wrp_merge_resp    <= 2'd0;
      wrp_merge_strb    <= {PDC_LINE_MASK_W{1'b0}};
      wrp_merge_gmask   <= {PDC_GMASK_W{1'b0}};
    end else if (wrp_merge_load) begin
      wrp_merge_vld     <= 1'b1;
      wrp_merge_granule <= wrp_queue_addr[wrp_queue_rd][PDC_AXI_ADDR_W-1:5];
      wrp_merge_offset  <= wrp_queue_addr[wrp_queue_rd][4:0];
      wrp_merge_left    <= {1'b0, wrp_queue_len[wrp_queue_rd]} + 9'd1;
      wrp_merge_size    <= wrp_queue_size[wrp_queue_rd];
      wrp_merge_fixed   <= wrp_queue_fixed[wrp_queue_rd];
      wrp_merge_small   <= wrp_queue_small[wrp_queue_rd];
      wrp_merge_wmask   <= wrp_queue_wmask[wrp_queue_rd];
      wrp_merge_wrap    <= wrp_load_wrap;
      wrp_merge_urg     <= wrp_queue_urg[wrp_queue_rd];
      wrp_merge_id      <= wrp_queue_id[wrp_queue_rd];
      wrp_merge_resp    <= wrp_queue_resp[wrp_queue_rd];
      wrp_merge_strb    <= {PDC_LINE_MASK_W{1'b0}};
      wrp_merge_gmask   <= {PDC_GMASK_W{1'b0}};
    end else if (wrp_w_fire) begin
      wrp_merge_vld    <= !wrp_merge_last;
      wrp_merge_left   <= wrp_merge_left - 9'd1;
      wrp_merge_offset <= wrp_merge_offset_next;
      if (wrp_merge_gran_end && !wrp_merge_fixed) begin
        wrp_merge_granule[11:5] <= wrp_merge_granule_next;
      end
      if (wrp_merge_line_end) begin
        wrp_merge_strb  <= {PDC_LINE_MASK_W{1'b0}};
        wrp_merge_gmask <= {PDC_GMASK_W{1'b0}};
      end else begin
        wrp_merge_strb  <= wrp_merge_strb_next;
        wrp_merge_gmask <= wrp_merge_gmask_next;
      end
    end
  end

  always @(posedge clk) begin
    if (wrp_w_fire && !wrp_merge_line_end) begin
      wrp_merge_data <= wrp_merge_data_next;
    end
  end

  // line stage
  assign wrp_hand    = wrp_vld_s1 && !wrp_tok_s1 && prt_wr_ready;
  assign wrp_adv_s1  = wrp_vld_s1 && (wrp_tok_s1 || prt_wr_ready);
  assign wrp_free_s1 = !wrp_vld_s1 || wrp_adv_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wrp_vld_s1  <= 1'b0;
      wrp_tok_s1  <= 1'b0;
      wrp_ch_s1   <= 1'b0;
      wrp_bank_s1 <= {PDC_BANK_W{1'b0}};
      wrp_row_s1  <= {PDC_ROW_W{1'b0}};
      wrp_line_s1  <= {PDC_LINE_COL_W{1'b0}};
      wrp_gmask_s1 <= {PDC_GMASK_W{1'b0}};
      wrp_strb_s1 <= {PDC_LINE_MASK_W{1'b0}};
      wrp_urg_s1  <= {PDC_URG_W{1'b0}};
      wrp_last_s1 <= 1'b0;
      wrp_id_s1   <= {PDC_AXI_ID_W{1'b0}};
      wrp_resp_s1 <= 2'd0;
    end else if (wrp_free_s1) begin
      wrp_vld_s1 <= wrp_w_fire && wrp_merge_line_end;
      if (wrp_w_fire && wrp_merge_line_end) begin
        wrp_tok_s1  <= wrp_merge_err;
        wrp_ch_s1   <= map_ch;
        wrp_bank_s1 <= map_bank;
        wrp_row_s1  <= map_row;
        wrp_line_s1  <= map_col[PDC_COL_W-1:1];
        wrp_gmask_s1 <= wrp_merge_gmask_next;
        wrp_strb_s1 <= wrp_merge_strb_next;
        wrp_urg_s1  <= wrp_merge_urg;
        wrp_last_s1 <= wrp_merge_last;
        wrp_id_s1   <= wrp_merge_id;
        wrp_resp_s1 <= wrp_merge_resp;
      end
    end
  end

  always @(posedge clk) begin
    if (wrp_free_s1 && wrp_w_fire && wrp_merge_line_end) begin
      wrp_data_s1 <= wrp_merge_data_out;
    end
  end

  assign prt_wr_valid = wrp_vld_s1 && !wrp_tok_s1;
  assign prt_wr_ch    = wrp_ch_s1;
  assign prt_wr_bank  = wrp_bank_s1;
  assign prt_wr_row   = wrp_row_s1;
  assign prt_wr_line  = wrp_line_s1;
  assign prt_wr_gmask = wrp_gmask_s1;
  assign prt_wr_data  = wrp_data_s1;
  assign prt_wr_strb  = wrp_strb_s1;
  assign prt_wr_urg   = wrp_urg_s1;

  // Handed and admitted accesses are counted per channel, because the two channels admit
  // independently and a younger access in one channel can be admitted before an older one in
  // the other. A single count would let a B leave before its own accesses were admitted.
  assign wrp_hand_ch0    = wrp_hand && !wrp_ch_s1;
  assign wrp_hand_ch1    = wrp_hand && wrp_ch_s1;
  assign wrp_b_push      = wrp_adv_s1 && wrp_last_s1;
  assign wrp_b_slack_ch0 = wrp_admitted_ch0 - wrp_b_mark_ch0[wrp_b_rd];
  assign wrp_b_slack_ch1 = wrp_admitted_ch1 - wrp_b_mark_ch1[wrp_b_rd];
  assign wrp_b_load      = (!wrp_bvalid || s_bready) && wrp_b_count != 0 &&
                           !wrp_b_slack_ch0[MARK_W-1] && !wrp_b_slack_ch1[MARK_W-1];

  always @(posedge clk) begin
    if (wrp_b_push) begin
      wrp_b_mark_ch0[wrp_b_wr] <= wrp_handed_ch0 + {{(MARK_W-1){1'b0}}, wrp_hand_ch0};
      wrp_b_mark_ch1[wrp_b_wr] <= wrp_handed_ch1 + {{(MARK_W-1){1'b0}}, wrp_hand_ch1};
      wrp_b_id[wrp_b_wr]       <= wrp_id_s1;
      wrp_b_resp[wrp_b_wr]     <= wrp_resp_s1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wrp_handed_ch0   <= {MARK_W{1'b0}};
      wrp_handed_ch1   <= {MARK_W{1'b0}};
      wrp_admitted_ch0 <= {MARK_W{1'b0}};
      wrp_admitted_ch1 <= {MARK_W{1'b0}};
      wrp_b_wr         <= {QUEUE_W{1'b0}};
      wrp_b_rd         <= {QUEUE_W{1'b0}};
      wrp_b_count      <= {(QUEUE_W+1){1'b0}};
      wrp_bvalid       <= 1'b0;
      wrp_bid          <= {PDC_AXI_ID_W{1'b0}};
      wrp_bresp        <= 2'd0;
    end else begin
      wrp_handed_ch0   <= wrp_handed_ch0 + {{(MARK_W-1){1'b0}}, wrp_hand_ch0};
      wrp_handed_ch1   <= wrp_handed_ch1 + {{(MARK_W-1){1'b0}}, wrp_hand_ch1};
      wrp_admitted_ch0 <= wrp_admitted_ch0 + {{(MARK_W-1){1'b0}}, adm_wr_done[0]};
      wrp_admitted_ch1 <= wrp_admitted_ch1 + {{(MARK_W-1){1'b0}}, adm_wr_done[1]};
      if (wrp_b_push) begin
        wrp_b_wr <= wrp_b_wr + 1'b1;
      end
      if (wrp_b_load) begin
        wrp_b_rd <= wrp_b_rd + 1'b1;
      end
      wrp_b_count <= wrp_b_count + {{QUEUE_W{1'b0}}, wrp_b_push} - {{QUEUE_W{1'b0}}, wrp_b_load};

      // B register
      if (wrp_b_load) begin
        wrp_bvalid <= 1'b1;
        wrp_bid    <= wrp_b_id[wrp_b_rd];
        wrp_bresp  <= wrp_b_resp[wrp_b_rd];
      end else if (s_bready) begin
        wrp_bvalid <= 1'b0;
      end
    end
  end

  assign s_bvalid = wrp_bvalid;
  assign s_bid    = wrp_bid;
  assign s_bresp  = wrp_bresp;

  // Exclusive writes are ordinary writes, and the beat count comes from AWLEN, not WLAST.
  assign unused_wrp = ^{cfg, s_awlock, s_wlast, wrp_last_beat_s0[11:0], map_col[0]};

endmodule
