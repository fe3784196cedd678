`include "pdc_widths.vh"

// Read side of one AXI port. An accepted AR is checked for errors, entered in the read-return
// tracker and queued for the splitter, which cuts good bursts in AR order into one line access
// a cycle. An access holds the one or two granules of an aligned 64-byte line that follow each
// other in beat order, so a burst splits at line boundaries and at its wrap point. An access
// takes one slot of its channel's read-data RAM per granule before its request goes out, and
// error bursts get no requests.
module pdc_port_rd #(
  parameter PORT = 0
) (
  input  wire                                               clk,
  input  wire                                               rst_n,
  input  wire [`PDC_CFG_W-1:0]                              cfg,

  input  wire [`PDC_AXI_ID_W-1:0]                           s_arid,
  input  wire [`PDC_AXI_ADDR_W-1:0]                         s_araddr,
  input  wire [`PDC_AXI_LEN_W-1:0]                          s_arlen,
  input  wire [`PDC_AXI_SIZE_W-1:0]                         s_arsize,
  input  wire [`PDC_AXI_BURST_W-1:0]                        s_arburst,
  input  wire                                               s_arlock,
  input  wire [`PDC_AXI_QOS_W-1:0]                          s_arqos,
  input  wire                                               s_arvalid,
  output wire                                               s_arready,

  output wire [`PDC_AXI_ADDR_W-1:0]                         rdp_map_addr,
  output wire [`PDC_AXI_ADDR_W-1:0]                         rdp_chk_addr,
  input  wire                                               map_ch,
  input  wire [`PDC_BANK_W-1:0]                             map_bank,
  input  wire [`PDC_ROW_W-1:0]                              map_row,
  input  wire [`PDC_COL_W-1:0]                              map_col,
  input  wire                                               map_chk_decerr,

  output wire                                               prt_rd_valid,
  input  wire                                               prt_rd_ready,
  output wire                                               prt_rd_ch,
  output wire [`PDC_BANK_W-1:0]                             prt_rd_bank,
  output wire [`PDC_ROW_W-1:0]                              prt_rd_row,
  output wire [`PDC_LINE_COL_W-1:0]                         prt_rd_line,
  output wire [`PDC_GMASK_W-1:0]                            prt_rd_gmask,
  output wire [`PDC_LINE_GRANS*`PDC_SLOT_W-1:0]             prt_rd_slot,
  output wire [`PDC_URG_W-1:0]                              prt_rd_urg,
  output wire                                               prt_rd_disp,

  output wire                                               rdp_alloc_valid,
  output wire [`PDC_AXI_ID_W-1:0]                           rdp_alloc_id,
  output wire [`PDC_AXI_LEN_W-1:0]                          rdp_alloc_len,
  output wire [`PDC_AXI_SIZE_W-1:0]                         rdp_alloc_size,
  output wire [`PDC_GRAN_SHIFT-1:0]                         rdp_alloc_wmask,
  output wire [`PDC_AXI_RESP_W-1:0]                         rdp_alloc_resp,
  input  wire [`PDC_RD_BURST_W-1:0]                         rrt_alloc_idx,

  output wire                                               rdp_resv_valid,
  output wire                                               rdp_resv_ch,
  output wire                                               rdp_resv_pair,
  output wire [`PDC_LINE_GRANS*`PDC_SLOT_W-1:0]             rdp_resv_slot,
  output wire [`PDC_RD_BURST_W-1:0]                         rdp_resv_burst,
  output wire [`PDC_GRAN_SHIFT-1:0]                         rdp_resv_off,
  output wire [`PDC_LINE_GRANS*(`PDC_GRAN_SHIFT+1)-1:0]     rdp_resv_beats,
  output wire                                               rdp_resv_last,
  input  wire [`PDC_NUM_CH-1:0]                             rrt_slot_vld,
  input  wire [`PDC_NUM_CH-1:0]                             rrt_slot_pair,
  input  wire [`PDC_NUM_CH*`PDC_LINE_GRANS*`PDC_SLOT_W-1:0] rrt_slot_idx,
  input  wire                                               rrt_retire
);

`include "pdc_params.vh"
`include "pdc_regmap.vh"
`include "pdc_dfi.vh"

  localparam QUEUE_DEPTH = PDC_RD_OUTSTANDING;
  localparam QUEUE_W     = 5;

  // The cfg, tim and opcode widths are written out again in pdc_regmap.vh and pdc_dfi.vh, while
  // port lists take them from pdc_widths.vh. A mismatch makes the replication count negative,
  // which stops lint and elaboration.
  localparam [0:0] WIDTHS_AGREE = {((PDC_CFG_W == `PDC_CFG_W && PDC_TV_W == `PDC_TV_W
                                     && PDC_OP_W == `PDC_OP_W) ? 1 : -1){1'b1}};

  // acceptance
  reg  [5:0]                  rdp_count;
  reg                         rdp_arready;
  wire                        rdp_ar_fire;
  wire [5:0]                  rdp_count_next;

  // checked AR
  reg                         rdp_vld_s0;
  reg  [PDC_AXI_ID_W-1:0]     rdp_id_s0;
  reg  [PDC_AXI_ADDR_W-1:0]   rdp_addr_s0;
  reg  [PDC_AXI_LEN_W-1:0]    rdp_len_s0;
  reg  [2:0]                  rdp_size_s0;
  reg  [1:0]                  rdp_burst_s0;
  reg  [3:0]                  rdp_qos_s0;
  wire [3:0]                  rdp_thr1;
  wire [3:0]                  rdp_thr2;
  wire [3:0]                  rdp_thr3;
  wire [1:0]                  rdp_urg_s0;
  wire [4:0]                  rdp_size_mask_s0;
  wire [13:0]                 rdp_last_beat_s0;
  wire [2:0]                  rdp_len_log_s0;
  wire [3:0]                  rdp_win_log_s0;
  wire                        rdp_wrap_len_ok_s0;
  wire                        rdp_is_fixed_s0;
  wire                        rdp_is_wrap_s0;
  wire                        rdp_slverr_s0;
  wire [1:0]                  rdp_resp_s0;
  wire                        rdp_wrap_small_s0;
  wire [4:0]                  rdp_wmask_s0;
  wire [3:0]                  rdp_wrap_s0;
  wire [5:0]                  rdp_room_s0;
  wire [6:0]                  rdp_line_room_s0;

  // split queue
  reg  [PDC_AXI_ADDR_W-1:0]   rdp_queue_addr[0:QUEUE_DEPTH-1];
  reg  [PDC_AXI_LEN_W-1:0]    rdp_queue_len[0:QUEUE_DEPTH-1];
  reg  [2:0]                  rdp_queue_size[0:QUEUE_DEPTH-1];
  reg                         rdp_queue_fixed[0:QUEUE_DEPTH-1];
  reg                         rdp_queue_small[0:QUEUE_DEPTH-1];
  reg  [3:0]                  rdp_queue_wrap[0:QUEUE_DEPTH-1];
  reg  [PDC_URG_W-1:0]        rdp_queue_urg[0:QUEUE_DEPTH-1];
  reg  [4:0]                  rdp_queue_burst[0:QUEUE_DEPTH-1];
  reg  [5:0]                  rdp_queue_room[0:QUEUE_DEPTH-1];
  reg  [6:0]                  rdp_queue_line_room[0:QUEUE_DEPTH-1];
  reg  [QUEUE_W-1:0]          rdp_queue_wr;
  reg  [QUEUE_W-1:0]          rdp_queue_rd;
  reg                         rdp_queue_wr_lap;
  reg                         rdp_queue_rd_lap;
  wire                        rdp_queue_any;
  wire                        rdp_queue_push;
  wire                        rdp_queue_pop;

  // splitter
  reg                         rdp_split_vld;
  reg  [PDC_AXI_ADDR_W-1:5]   rdp_split_granule;
  reg  [4:0]                  rdp_split_offset;
  reg  [8:0]                  rdp_split_left;
  reg  [2:0]                  rdp_split_size;
  reg                         rdp_split_fixed;
  reg                         rdp_split_small;
  reg  [5:0]                  rdp_split_wrap;
  reg  [PDC_URG_W-1:0]        rdp_split_urg;
  reg  [4:0]                  rdp_split_burst;
  reg  [5:0]                  rdp_split_room;
  reg  [6:0]                  rdp_split_line_room;
  wire [8:0]                  rdp_split_beats;
  wire [5:0]                  rdp_split_first_beats;
  wire [5:0]                  rdp_split_second_beats;
  wire                        rdp_split_pair;
  wire                        rdp_split_last;
  wire                        rdp_split_adv;
  wire                        rdp_split_load;
  wire [5:0]                  rdp_split_line_next;

  // mapped access
  reg                         rdp_vld_s1;
  reg                         rdp_ch_s1;
  reg  [PDC_BANK_W-1:0]       rdp_bank_s1;
  reg  [PDC_ROW_W-1:0]        rdp_row_s1;
  reg  [PDC_LINE_COL_W-1:0]   rdp_line_s1;
  reg  [PDC_GMASK_W-1:0]      rdp_gmask_s1;
  reg                         rdp_pair_s1;
  reg  [4:0]                  rdp_burst_s1;
  reg  [4:0]                  rdp_off_s1;
  reg  [11:0]                 rdp_beats_s1;
  reg                         rdp_last_s1;
  reg  [PDC_URG_W-1:0]        rdp_urg_s1;
  wire                        rdp_slot_ok_s1;
  wire [PDC_SLOT_W-1:0]       rdp_slot_low_s1;
  wire [PDC_SLOT_W-1:0]       rdp_slot_high_s1;
  wire [2*PDC_SLOT_W-1:0]     rdp_slot_s1;
  wire                        rdp_adv_s1;
  wire                        rdp_free_s1;

  // request
  reg                         rdp_vld_s2;
  reg                         rdp_ch_s2;
  reg  [PDC_BANK_W-1:0]       rdp_bank_s2;
  reg  [PDC_ROW_W-1:0]        rdp_row_s2;
  reg  [PDC_LINE_COL_W-1:0]   rdp_line_s2;
  reg  [PDC_GMASK_W-1:0]      rdp_gmask_s2;
  reg  [2*PDC_SLOT_W-1:0]     rdp_slot_s2;
  reg  [PDC_URG_W-1:0]        rdp_urg_s2;
  wire                        rdp_free_s2;

  wire                        unused_rdp;

  // outstanding bursts
  assign rdp_ar_fire    = s_arvalid && rdp_arready;
  assign rdp_count_next = rdp_count + {5'd0, rdp_ar_fire} - {5'd0, rrt_retire};
  assign s_arready      = rdp_arready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdp_count   <= 6'd0;
      rdp_arready <= 1'b0;
    end else begin
      rdp_count   <= rdp_count_next;
      rdp_arready <= rdp_count_next < PDC_RD_OUTSTANDING[5:0];
    end
  end

  // AR register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdp_vld_s0   <= 1'b0;
      rdp_id_s0    <= {PDC_AXI_ID_W{1'b0}};
      rdp_addr_s0  <= {PDC_AXI_ADDR_W{1'b0}};
      rdp_len_s0   <= {PDC_AXI_LEN_W{1'b0}};
      rdp_size_s0  <= 3'd0;
      rdp_burst_s0 <= 2'd0;
      rdp_qos_s0   <= 4'd0;
    end else begin
      rdp_vld_s0 <= rdp_ar_fire;
      if (rdp_ar_fire) begin
        rdp_id_s0    <= s_arid;
        rdp_addr_s0  <= s_araddr;
        rdp_len_s0   <= s_arlen;
        rdp_size_s0  <= s_arsize;
        rdp_burst_s0 <= s_arburst;
        rdp_qos_s0   <= s_arqos;
      end
    end
  end

  // urgency
  assign rdp_thr1   = cfg[PDC_CFG_QOS_URGENCY_THR1_MSB:PDC_CFG_QOS_URGENCY_THR1_LSB];
  assign rdp_thr2   = cfg[PDC_CFG_QOS_URGENCY_THR2_MSB:PDC_CFG_QOS_URGENCY_THR2_LSB];
  assign rdp_thr3   = cfg[PDC_CFG_QOS_URGENCY_THR3_MSB:PDC_CFG_QOS_URGENCY_THR3_LSB];
  assign rdp_urg_s0 = {1'b0, rdp_qos_s0 >= rdp_thr1} + {1'b0, rdp_qos_s0 >= rdp_thr2}
                    + {1'b0, rdp_qos_s0 >= rdp_thr3};

  // burst checks
  assign rdp_is_fixed_s0    = rdp_burst_s0 == PDC_BURST_FIXED;
  assign rdp_is_wrap_s0     = rdp_burst_s0 == PDC_BURST_WRAP;
  assign rdp_size_mask_s0   = ~(5'h1F << rdp_size_s0);
  assign rdp_last_beat_s0   = {2'b00, rdp_addr_s0[11:0] & ~{7'd0, rdp_size_mask_s0}}
                            + ({6'd0, rdp_len_s0} << rdp_size_s0);
  assign rdp_len_log_s0     = (rdp_len_s0 == 8'd1)  ? 3'd1 :
                              (rdp_len_s0 == 8'd3)  ? 3'd2 :
                              (rdp_len_s0 == 8'd7)  ? 3'd3 :
                              (rdp_len_s0 == 8'd15) ? 3'd4 : 3'd0;
  assign rdp_wrap_len_ok_s0 = rdp_len_log_s0 != 3'd0;
  assign rdp_win_log_s0     = {1'b0, rdp_size_s0} + {1'b0, rdp_len_log_s0};

  // Sizes above 32 bytes and the reserved burst type get SLVERR. The error table does not
  // list them, and they must not reach the splitter.
  assign rdp_slverr_s0 = (rdp_size_s0 > 3'd5)
                       || (rdp_burst_s0 == 2'd3)
                       || (rdp_burst_s0 == PDC_BURST_INCR && rdp_last_beat_s0[13:12] != 2'b00)
                       || (rdp_is_fixed_s0 && rdp_len_s0 > 8'd15)
                       || (rdp_is_wrap_s0 && !rdp_wrap_len_ok_s0)
                       || (rdp_is_wrap_s0 && (rdp_addr_s0[4:0] & rdp_size_mask_s0) != 5'd0);
  assign rdp_resp_s0   = rdp_slverr_s0  ? PDC_RESP_SLVERR :
                         map_chk_decerr ? PDC_RESP_DECERR : PDC_RESP_OKAY;
  assign rdp_chk_addr  = rdp_addr_s0;

  // wrap windows
  assign rdp_wrap_small_s0 = rdp_is_wrap_s0 && rdp_win_log_s0 <= 4'd5;
  assign rdp_wmask_s0      = rdp_wrap_small_s0 ? ~(5'h1F << rdp_win_log_s0) : 5'h1F;
  assign rdp_wrap_s0      = (rdp_is_wrap_s0 && !rdp_wrap_small_s0) ?
                             ~(4'hF << (rdp_win_log_s0 - 4'd5)) : 4'h0;

  // beats that fit in the first granule and in the rest of its line
  assign rdp_room_s0      = (6'd32 >> rdp_size_s0) - {1'b0, rdp_addr_s0[4:0] >> rdp_size_s0};
  assign rdp_line_room_s0 = {1'b0, rdp_room_s0} + (rdp_addr_s0[5] ? 7'd0 : (7'd32 >> rdp_size_s0));

  // tracker entry
  assign rdp_alloc_valid = rdp_vld_s0;
  assign rdp_alloc_id    = rdp_id_s0;
  assign rdp_alloc_len   = rdp_len_s0;
  assign rdp_alloc_size  = rdp_size_s0;
  assign rdp_alloc_wmask = rdp_wmask_s0;
  assign rdp_alloc_resp  = rdp_resp_s0;

  // Split queue. Every queued burst is counted as outstanding, so it can never overflow.
  assign rdp_queue_push = rdp_vld_s0 && rdp_resp_s0 == PDC_RESP_OKAY;
  assign rdp_queue_pop  = rdp_split_load;
  assign rdp_queue_any  = rdp_queue_wr != rdp_queue_rd || rdp_queue_wr_lap != rdp_queue_rd_lap;

  always @(posedge clk) begin
    if (rdp_queue_push) begin
      rdp_queue_addr[rdp_queue_wr]  <= rdp_addr_s0;
      rdp_queue_len[rdp_queue_wr]   <= rdp_len_s0;
      rdp_queue_size[rdp_queue_wr]  <= rdp_size_s0;
      rdp_queue_fixed[rdp_queue_wr] <= rdp_is_fixed_s0;
      rdp_queue_small[rdp_queue_wr] <= rdp_wrap_small_s0;
      rdp_queue_wrap[rdp_queue_wr] <= rdp_wrap_s0;
      rdp_queue_urg[rdp_queue_wr]   <= rdp_urg_s0;
      rdp_queue_burst[rdp_queue_wr] <= rrt_alloc_idx;
      rdp_queue_room[rdp_queue_wr]  <= rdp_room_s0;
      rdp_queue_line_room[rdp_queue_wr] <= rdp_line_room_s0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdp_queue_wr    <= {QUEUE_W{1'b0}};
      rdp_queue_rd    <= {QUEUE_W{1'b0}};
      rdp_queue_wr_lap <= 1'b0;
      rdp_queue_rd_lap <= 1'b0;
    end else begin
      if (rdp_queue_push) begin
        rdp_queue_wr <= rdp_queue_wr + 1'b1;
        if (&rdp_queue_wr) begin
          rdp_queue_wr_lap <= !rdp_queue_wr_lap;
        end
      end
      if (rdp_queue_pop) begin
        rdp_queue_rd <= rdp_queue_rd + 1'b1;
        if (&rdp_queue_rd) begin
          rdp_queue_rd_lap <= !rdp_queue_rd_lap;
        end
      end
    end
  end

  // Access of the splitter. The beats left in the first granule and in its line are kept in
  // registers, so the access length never waits on a shift and subtract. After the first
  // access every access starts at granule 0 of its line, because WRAP windows above one
  // granule are whole lines.
  assign rdp_split_pair = !rdp_split_fixed && !rdp_split_small && !rdp_split_granule[5]
                        && rdp_split_left > {3'd0, rdp_split_room};
  assign rdp_split_last = rdp_split_fixed ? rdp_split_left == 9'd1 :
                          rdp_split_small || rdp_split_left <= {2'd0, rdp_split_line_room};
  assign rdp_split_beats = rdp_split_fixed ? 9'd1 :
                           rdp_split_last  ? rdp_split_left : {2'd0, rdp_split_line_room};
  assign rdp_split_first_beats  = rdp_split_pair ? rdp_split_room : rdp_split_beats[5:0];
  assign rdp_split_second_beats = rdp_split_beats[5:0] - rdp_split_room;
  assign rdp_split_adv  = rdp_split_vld && rdp_free_s1;
  assign rdp_split_load = (!rdp_split_vld || (rdp_split_adv && rdp_split_last)) && rdp_queue_any;
  assign rdp_split_line_next = (rdp_split_granule[11:6] & ~rdp_split_wrap)
                             | ((rdp_split_granule[11:6] + 6'd1) & rdp_split_wrap);
  assign rdp_map_addr = {rdp_split_granule, 5'd0};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdp_split_vld       <= 1'b0;
      rdp_split_granule   <= {(PDC_AXI_ADDR_W-5){1'b0}};
      rdp_split_offset    <= 5'd0;
      rdp_split_room      <= 6'd0;
      rdp_split_line_room <= 7'd0;
      rdp_split_left      <= 9'd0;
      rdp_split_size      <= 3'd0;
      rdp_split_fixed     <= 1'b0;
      rdp_split_small     <= 1'b0;
      rdp_split_wrap      <= 6'd0;
      rdp_split_urg       <= {PDC_URG_W{1'b0}};
      rdp_split_burst     <= 5'd0;
    end else if (rdp_split_load) begin
      rdp_split_vld       <= 1'b1;
      rdp_split_granule   <= rdp_queue_addr[rdp_queue_rd][PDC_AXI_ADDR_W-1:5];
      rdp_split_offset    <= rdp_queue_addr[rdp_queue_rd][4:0];
      rdp_split_room      <= rdp_queue_room[rdp_queue_rd];
      rdp_split_line_room <= rdp_queue_line_room[rdp_queue_rd];
      rdp_split_left      <= {1'b0, rdp_queue_len[rdp_queue_rd]} + 9'd1;
      rdp_split_size      <= rdp_queue_size[rdp_queue_rd];
      rdp_split_fixed     <= rdp_queue_fixed[rdp_queue_rd];
      rdp_split_small     <= rdp_queue_small[rdp_queue_rd];
      rdp_split_urg       <= rdp_queue_urg[rdp_queue_rd];
      rdp_split_burst     <= rdp_queue_burst[rdp_queue_rd];
      // INCR steps through bits 11:6 and never wraps there because it does not cross 4 KB
      rdp_split_wrap      <= rdp_queue_fixed[rdp_queue_rd] ? 6'h00 :
                             (rdp_queue_wrap[rdp_queue_rd] != 4'h0) ?
                             {3'd0, rdp_queue_wrap[rdp_queue_rd][3:1]} : 6'h3F;
    end else if (rdp_split_adv) begin
      if (rdp_split_last) begin
        rdp_split_vld <= 1'b0;
      end
      rdp_split_left <= rdp_split_left - rdp_split_beats;
      if (!rdp_split_fixed) begin
        rdp_split_offset        <= 5'd0;
        rdp_split_room          <= 6'd32 >> rdp_split_size;
        rdp_split_line_room     <= 7'd64 >> rdp_split_size;
        rdp_split_granule[11:5] <= {rdp_split_line_next, 1'b0};
      end
    end
  end

  // map stage
  assign rdp_slot_ok_s1   = rdp_pair_s1 ? rrt_slot_pair[rdp_ch_s1] : rrt_slot_vld[rdp_ch_s1];
  assign rdp_slot_low_s1  = rrt_slot_idx[{rdp_ch_s1, 1'b0}*PDC_SLOT_W +: PDC_SLOT_W];
  assign rdp_slot_high_s1 = rrt_slot_idx[{rdp_ch_s1, 1'b1}*PDC_SLOT_W +: PDC_SLOT_W];
  assign rdp_slot_s1      = rdp_pair_s1     ? {rdp_slot_high_s1, rdp_slot_low_s1} :
                            rdp_gmask_s1[1] ? {rdp_slot_low_s1, {PDC_SLOT_W{1'b0}}} :
                                              {{PDC_SLOT_W{1'b0}}, rdp_slot_low_s1};
  assign rdp_adv_s1       = rdp_vld_s1 && rdp_slot_ok_s1 && rdp_free_s2;
  assign rdp_free_s1      = !rdp_vld_s1 || rdp_adv_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdp_vld_s1   <= 1'b0;
      rdp_ch_s1    <= 1'b0;
      rdp_bank_s1  <= {PDC_BANK_W{1'b0}};
      rdp_row_s1   <= {PDC_ROW_W{1'b0}};
      rdp_line_s1  <= {PDC_LINE_COL_W{1'b0}};
      rdp_gmask_s1 <= {PDC_GMASK_W{1'b0}};
      rdp_pair_s1  <= 1'b0;
      rdp_burst_s1 <= 5'd0;
      rdp_off_s1   <= 5'd0;
      rdp_beats_s1 <= 12'd0;
      rdp_last_s1  <= 1'b0;
      rdp_urg_s1   <= {PDC_URG_W{1'b0}};
    end else if (rdp_free_s1) begin
      rdp_vld_s1 <= rdp_split_vld;
      if (rdp_split_vld) begin
        rdp_ch_s1    <= map_ch;
        rdp_bank_s1  <= map_bank;
        rdp_row_s1   <= map_row;
        rdp_line_s1  <= map_col[PDC_COL_W-1:1];
        rdp_gmask_s1 <= rdp_split_pair ? 2'b11 : {rdp_split_granule[5], !rdp_split_granule[5]};
        rdp_pair_s1  <= rdp_split_pair;
        rdp_burst_s1 <= rdp_split_burst;
        rdp_off_s1   <= rdp_split_offset;
        rdp_beats_s1 <= {rdp_split_second_beats, rdp_split_first_beats};
        rdp_last_s1  <= rdp_split_last;
        rdp_urg_s1   <= rdp_split_urg;
      end
    end
  end

  // Slot reservation. A pair takes the lowest free slot for granule 0 and the highest for
  // granule 1, and goes only when both are offered.
  assign rdp_resv_valid = rdp_adv_s1;
  assign rdp_resv_ch    = rdp_ch_s1;
  assign rdp_resv_pair  = rdp_pair_s1;
  assign rdp_resv_slot  = {rdp_slot_high_s1, rdp_slot_low_s1};
  assign rdp_resv_burst = rdp_burst_s1;
  assign rdp_resv_off   = rdp_off_s1;
  assign rdp_resv_beats = rdp_beats_s1;
  assign rdp_resv_last  = rdp_last_s1;

  // request to the channel
  assign rdp_free_s2 = !rdp_vld_s2 || prt_rd_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdp_vld_s2   <= 1'b0;
      rdp_ch_s2    <= 1'b0;
      rdp_bank_s2  <= {PDC_BANK_W{1'b0}};
      rdp_row_s2   <= {PDC_ROW_W{1'b0}};
      rdp_line_s2  <= {PDC_LINE_COL_W{1'b0}};
      rdp_gmask_s2 <= {PDC_GMASK_W{1'b0}};
      rdp_slot_s2  <= {(2*PDC_SLOT_W){1'b0}};
      rdp_urg_s2   <= {PDC_URG_W{1'b0}};
    end else if (rdp_free_s2) begin
      rdp_vld_s2 <= rdp_adv_s1;
      if (rdp_adv_s1) begin
        rdp_ch_s2    <= rdp_ch_s1;
        rdp_bank_s2  <= rdp_bank_s1;
        rdp_row_s2   <= rdp_row_s1;
        rdp_line_s2  <= rdp_line_s1;
        rdp_gmask_s2 <= rdp_gmask_s1;
        rdp_slot_s2  <= rdp_slot_s1;
        rdp_urg_s2   <= rdp_urg_s1;
      end
    end
  end

  assign prt_rd_valid = rdp_vld_s2;
  assign prt_rd_ch    = rdp_ch_s2;
  assign prt_rd_bank  = rdp_bank_s2;
  assign prt_rd_row   = rdp_row_s2;
  assign prt_rd_line  = rdp_line_s2;
  assign prt_rd_gmask = rdp_gmask_s2;
  assign prt_rd_slot  = rdp_slot_s2;
  assign prt_rd_urg   = rdp_urg_s2;
  assign prt_rd_disp  = cfg[PDC_CFG_QOS_DISPLAY_PORTS_LSB + PORT];

  // Exclusive accesses are served as ordinary reads, so the lock bit is dropped.
  assign unused_rdp = ^{cfg, s_arlock, rdp_last_beat_s0[11:0], WIDTHS_AGREE, map_col[0]};

endmodule
