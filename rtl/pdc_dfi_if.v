`include "pdc_widths.vh"

// PHY interface of one channel. We register the scheduler's two command slots onto the PHY
// and keep every column command in issue order with the cycle in which its data work is due,
// which is the write-data fetch for WR and MWR and the read-enable pair for RD and MRR. Returned
// read phases are paired into granules across any cycle boundary and matched to the oldest tag.
// A PHY update is acknowledged once the arbiter has stopped the scheduler and nothing moves, or
// at once in a low-power state.
module pdc_dfi_if #(
  parameter WRQ_DEPTH = 32,
  parameter TAG_DEPTH = 64
) (
    input  wire                             clk,
    input  wire                             rst_n,
    input  wire [`PDC_CFG_W-1:0]            cfg,
    input  wire [`PDC_TV_W-1:0]             tim,

    // scheduler command slots
    input  wire                             sch_cmd_valid_ph0,
    input  wire [`PDC_OP_W-1:0]             sch_cmd_op_ph0,
    input  wire [`PDC_BANK_W-1:0]           sch_cmd_bank_ph0,
    input  wire [`PDC_ROW_W-1:0]            sch_cmd_row_ph0,
    input  wire [`PDC_COL_W-1:0]            sch_cmd_col_ph0,
    input  wire                             sch_cmd_ap_ph0,
    input  wire [`PDC_TAG_W-1:0]            sch_cmd_tag_ph0,
    input  wire [`PDC_IDX_W(WRQ_DEPTH)-1:0] sch_cmd_widx_ph0,
    input  wire                             sch_cmd_valid_ph1,
    input  wire [`PDC_OP_W-1:0]             sch_cmd_op_ph1,
    input  wire [`PDC_BANK_W-1:0]           sch_cmd_bank_ph1,
    input  wire [`PDC_ROW_W-1:0]            sch_cmd_row_ph1,
    input  wire [`PDC_COL_W-1:0]            sch_cmd_col_ph1,
    input  wire                             sch_cmd_ap_ph1,
    input  wire [`PDC_TAG_W-1:0]            sch_cmd_tag_ph1,
    input  wire [`PDC_IDX_W(WRQ_DEPTH)-1:0] sch_cmd_widx_ph1,
    input  wire                             sch_pipe_busy,

    // PHY commands
    output wire                             dfi_cmd_valid_ph0,
    output wire [`PDC_OP_W-1:0]             dfi_cmd_op_ph0,
    output wire [`PDC_BANK_W-1:0]           dfi_cmd_bank_ph0,
    output wire [`PDC_ROW_W-1:0]            dfi_cmd_row_ph0,
    output wire [`PDC_COL_W-1:0]            dfi_cmd_col_ph0,
    output wire                             dfi_cmd_ap_ph0,
    output wire                             dfi_cmd_valid_ph1,
    output wire [`PDC_OP_W-1:0]             dfi_cmd_op_ph1,
    output wire [`PDC_BANK_W-1:0]           dfi_cmd_bank_ph1,
    output wire [`PDC_ROW_W-1:0]            dfi_cmd_row_ph1,
    output wire [`PDC_COL_W-1:0]            dfi_cmd_col_ph1,
    output wire                             dfi_cmd_ap_ph1,

    // write data fetch
    output wire                             dfi_wb_rd_en,
    output wire [`PDC_IDX_W(WRQ_DEPTH)-1:0] dfi_wb_rd_idx,
    output wire                             dfi_wb_rd_gran,
    input  wire [`PDC_GRAN_W-1:0]           wbf_rd_data,
    input  wire [`PDC_MASK_W-1:0]           wbf_rd_strb,

    // PHY write data
    output wire                             dfi_wrdata_en_ph0,
    output wire [`PDC_DFI_DATA_W-1:0]       dfi_wrdata_ph0,
    output wire [`PDC_DFI_MASK_W-1:0]       dfi_wrdata_mask_ph0,
    output wire                             dfi_wrdata_en_ph1,
    output wire [`PDC_DFI_DATA_W-1:0]       dfi_wrdata_ph1,
    output wire [`PDC_DFI_MASK_W-1:0]       dfi_wrdata_mask_ph1,

    // PHY read data
    output wire                             dfi_rddata_en_ph0,
    output wire                             dfi_rddata_en_ph1,
    input  wire                             dfi_rddata_valid_ph0,
    input  wire [`PDC_DFI_DATA_W-1:0]       dfi_rddata_ph0,
    input  wire                             dfi_rddata_valid_ph1,
    input  wire [`PDC_DFI_DATA_W-1:0]       dfi_rddata_ph1,

    // read data to the ports and sequencers
    output wire                             ch_rdata_valid,
    output wire [`PDC_PORT_W-1:0]           ch_rdata_port,
    output wire [`PDC_SLOT_W-1:0]           ch_rdata_slot,
    output wire [`PDC_GRAN_W-1:0]           ch_rdata_data,
    output wire                             ch_mrr_valid,
    output wire [`PDC_MRR_DATA_W-1:0]       ch_mrr_data,
    output wire                             dfi_inflight,

    // PHY update
    input  wire                             dfi_phyupd_req,
    output wire                             dfi_phyupd_ack,
    output wire                             dfi_upd_req,
    input  wire                             arb_upd_gnt,
    input  wire                             pwr_lowpower,
    output wire                             upd_timeout
);

  `include "pdc_params.vh"
  `include "pdc_dfi.vh"
  `include "pdc_regmap.vh"

  localparam WRQ_IDX_W = (WRQ_DEPTH > 1) ? $clog2(WRQ_DEPTH) : 1;
  localparam WRQ_COUNT_W = $clog2(WRQ_DEPTH + 1);
  localparam TAG_IDX_W = (TAG_DEPTH > 1) ? $clog2(TAG_DEPTH) : 1;
  localparam TAG_COUNT_W = $clog2(TAG_DEPTH + 1);
  localparam PHASE_W = PDC_DFI_DATA_W + PDC_DFI_MASK_W;

  // Due cycles are kept modulo 512, well beyond the 128 cycles that a latency of 255 phases
  // can reach.
  localparam CYC_W = 9;

  localparam [WRQ_IDX_W-1:0] WR_LAST  = WRQ_DEPTH[WRQ_IDX_W-1:0] - 1'b1;
  localparam [TAG_IDX_W-1:0] TAG_LAST = TAG_DEPTH[TAG_IDX_W-1:0] - 1'b1;

  localparam [1:0] UPD_IDLE = 2'd0;
  localparam [1:0] UPD_WAIT = 2'd1;
  localparam [1:0] UPD_ACK  = 2'd2;
  localparam [1:0] UPD_LATE = 2'd3;

  // command registers
  reg                           cmd_valid_ph0_q;
  reg  [PDC_OP_W-1:0]           cmd_op_ph0_q;
  reg  [PDC_BANK_W-1:0]         cmd_bank_ph0_q;
  reg  [PDC_ROW_W-1:0]          cmd_row_ph0_q;
  reg  [PDC_COL_W-1:0]          cmd_col_ph0_q;
  reg                           cmd_ap_ph0_q;
  reg                           cmd_valid_ph1_q;
  reg  [PDC_OP_W-1:0]           cmd_op_ph1_q;
  reg  [PDC_BANK_W-1:0]         cmd_bank_ph1_q;
  reg  [PDC_ROW_W-1:0]          cmd_row_ph1_q;
  reg  [PDC_COL_W-1:0]          cmd_col_ph1_q;
  reg                           cmd_ap_ph1_q;

  reg  [CYC_W-1:0]              dfi_now;

  // pending writes
  reg  [WRQ_IDX_W-1:0]                 wr_idx_q[0:WRQ_DEPTH-1];
  reg                           wr_mwr_q[0:WRQ_DEPTH-1];
  reg                           wr_gran_q[0:WRQ_DEPTH-1];
  reg                           wr_odd_q[0:WRQ_DEPTH-1];
  reg  [CYC_W-1:0]              wr_due_q[0:WRQ_DEPTH-1];
  reg  [WRQ_IDX_W-1:0]                 wr_push_ptr;
  reg  [WRQ_IDX_W-1:0]                 wr_fetch_ptr;
  reg  [WRQ_COUNT_W-1:0]                 wr_count;
  reg                           wr_fire_q;

  reg                           wr_fetch_s1;
  reg                           wr_mwr_s1;
  reg                           wr_odd_s1;
  reg                           wr_hold_valid;
  reg  [PHASE_W-1:0]                 wr_hold;
  reg                           wr_en_ph0_q;
  reg                           wr_en_ph1_q;
  reg  [PHASE_W-1:0]                 wr_out_ph0_q;
  reg  [PHASE_W-1:0]                 wr_out_ph1_q;

  // read tags
  reg  [PDC_TAG_W-1:0]          rd_tag_q[0:TAG_DEPTH-1];
  reg                           rd_odd_q[0:TAG_DEPTH-1];
  reg  [CYC_W-1:0]              rd_due_q[0:TAG_DEPTH-1];
  reg  [TAG_IDX_W-1:0]                 rd_push_ptr;
  reg  [TAG_IDX_W-1:0]                 rd_en_ptr;
  reg  [TAG_IDX_W-1:0]                 rd_pop_ptr;
  reg  [TAG_COUNT_W-1:0]                 rd_count;
  reg  [TAG_COUNT_W-1:0]                 rd_en_count;
  reg                           rd_fire_q;

  reg                           rd_en_ph0_q;
  reg                           rd_en_ph1_q;
  reg                           rd_en_carry;

  reg                           rd_half_valid;
  reg  [PDC_DFI_DATA_W-1:0]     rd_half;
  reg                           rd_out_valid_q;
  reg                           rd_mrr_valid_q;
  reg  [PDC_TAG_W-2:0]          rd_out_tag_q;
  reg  [PDC_GRAN_W-1:0]         rd_out_data_q;

  // PHY update
  reg  [1:0]                    upd_state;
  reg                           upd_low_power;

  wire [7:0]                    tim_rlph;
  wire [7:0]                    tim_wlph;

  wire                          col_rd_ph0;
  wire                          col_rd_ph1;
  wire                          col_wr_ph0;
  wire                          col_wr_ph1;
  wire                          rd_push;
  wire                          wr_push;
  wire [8:0]                    rd_offset;
  wire [8:0]                    wr_offset;
  wire [CYC_W-1:0]              rd_due;
  wire [CYC_W-1:0]              wr_due;

  wire [CYC_W-1:0]              dfi_next;
  wire [WRQ_IDX_W-1:0]                 wr_second_ptr;
  wire [CYC_W-1:0]              wr_head_due;
  wire                          wr_more;
  wire                          wr_fire_next;
  wire                          wr_fire;
  wire [PDC_MASK_W-1:0]         wr_mask;
  wire [PHASE_W-1:0]                 wr_low;
  wire [PHASE_W-1:0]                 wr_high;

  wire [TAG_IDX_W-1:0]                 rd_second_ptr;
  wire [CYC_W-1:0]              rd_head_due;
  wire                          rd_more;
  wire                          rd_fire_next;
  wire                          rd_fire;

  wire                          rd_complete;
  wire [PDC_DFI_DATA_W-1:0]     rd_low;
  wire [PDC_DFI_DATA_W-1:0]     rd_high;
  wire [PDC_TAG_W-1:0]          rd_head_tag;

  wire                          upd_drained;

  assign tim_rlph = tim[PDC_TV_RLPH_MSB:PDC_TV_RLPH_LSB];
  assign tim_wlph = tim[PDC_TV_WLPH_MSB:PDC_TV_WLPH_LSB];

  // command slots
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_valid_ph0_q <= 1'b0;
      cmd_op_ph0_q    <= PDC_OP_NOP;
      cmd_bank_ph0_q  <= {PDC_BANK_W{1'b0}};
      cmd_row_ph0_q   <= {PDC_ROW_W{1'b0}};
      cmd_col_ph0_q   <= {PDC_COL_W{1'b0}};
      cmd_ap_ph0_q    <= 1'b0;
      cmd_valid_ph1_q <= 1'b0;
      cmd_op_ph1_q    <= PDC_OP_NOP;
      cmd_bank_ph1_q  <= {PDC_BANK_W{1'b0}};
      cmd_row_ph1_q   <= {PDC_ROW_W{1'b0}};
      cmd_col_ph1_q   <= {PDC_COL_W{1'b0}};
      cmd_ap_ph1_q    <= 1'b0;
    end else begin
      cmd_valid_ph0_q <= sch_cmd_valid_ph0;
      cmd_op_ph0_q    <= sch_cmd_op_ph0;
      cmd_bank_ph0_q  <= sch_cmd_bank_ph0;
      cmd_row_ph0_q   <= sch_cmd_row_ph0;
      cmd_col_ph0_q   <= sch_cmd_col_ph0;
      cmd_ap_ph0_q    <= sch_cmd_ap_ph0;
      cmd_valid_ph1_q <= sch_cmd_valid_ph1;
      cmd_op_ph1_q    <= sch_cmd_op_ph1;
      cmd_bank_ph1_q  <= sch_cmd_bank_ph1;
      cmd_row_ph1_q   <= sch_cmd_row_ph1;
      cmd_col_ph1_q   <= sch_cmd_col_ph1;
      cmd_ap_ph1_q    <= sch_cmd_ap_ph1;
    end
  end

  assign dfi_cmd_valid_ph0 = cmd_valid_ph0_q;
  assign dfi_cmd_op_ph0    = cmd_op_ph0_q;
  assign dfi_cmd_bank_ph0  = cmd_bank_ph0_q;
  assign dfi_cmd_row_ph0   = cmd_row_ph0_q;
  assign dfi_cmd_col_ph0   = cmd_col_ph0_q;
  assign dfi_cmd_ap_ph0    = cmd_ap_ph0_q;
  assign dfi_cmd_valid_ph1 = cmd_valid_ph1_q;
  assign dfi_cmd_op_ph1    = cmd_op_ph1_q;
  assign dfi_cmd_bank_ph1  = cmd_bank_ph1_q;
  assign dfi_cmd_row_ph1   = cmd_row_ph1_q;
  assign dfi_cmd_col_ph1   = cmd_col_ph1_q;
  assign dfi_cmd_ap_ph1    = cmd_ap_ph1_q;

  // column commands and their due cycles
  assign col_rd_ph0 = sch_cmd_valid_ph0
                    && ((sch_cmd_op_ph0 == PDC_OP_RD) || (sch_cmd_op_ph0 == PDC_OP_MRR));
  assign col_rd_ph1 = sch_cmd_valid_ph1
                    && ((sch_cmd_op_ph1 == PDC_OP_RD) || (sch_cmd_op_ph1 == PDC_OP_MRR));
  assign col_wr_ph0 = sch_cmd_valid_ph0
                    && ((sch_cmd_op_ph0 == PDC_OP_WR) || (sch_cmd_op_ph0 == PDC_OP_MWR));
  assign col_wr_ph1 = sch_cmd_valid_ph1
                    && ((sch_cmd_op_ph1 == PDC_OP_WR) || (sch_cmd_op_ph1 == PDC_OP_MWR));

  assign rd_push = col_rd_ph0 || col_rd_ph1;
  assign wr_push = col_wr_ph0 || col_wr_ph1;

  // The command leaves one cycle after this one. Read enables are registered, so their
  // decision falls in the cycle before the first enabled phase. Write data is fetched one
  // cycle earlier still, because the RAM adds a cycle.
  assign rd_offset = {1'b0, tim_rlph} + {8'd0, !col_rd_ph0};
  assign wr_offset = {1'b0, tim_wlph} + {8'd0, !col_wr_ph0};
  assign rd_due    = dfi_now + {{(CYC_W-8){1'b0}}, rd_offset[8:1]};
  assign wr_due    = dfi_now + {{(CYC_W-8){1'b0}}, wr_offset[8:1]} - 1'b1;
  assign dfi_next  = dfi_now + 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dfi_now <= {CYC_W{1'b0}};
    end else begin
      dfi_now <= dfi_now + 1'b1;
    end
  end

  // pending write list
  always @(posedge clk) begin
    if (wr_push) begin
      wr_idx_q[wr_push_ptr] <= col_wr_ph0 ? sch_cmd_widx_ph0 : sch_cmd_widx_ph1;
      wr_mwr_q[wr_push_ptr] <= col_wr_ph0 ? (sch_cmd_op_ph0 == PDC_OP_MWR)
                                          : (sch_cmd_op_ph1 == PDC_OP_MWR);
      wr_gran_q[wr_push_ptr] <= col_wr_ph0 ? sch_cmd_col_ph0[0] : sch_cmd_col_ph1[0];
      wr_odd_q[wr_push_ptr] <= wr_offset[0];
      wr_due_q[wr_push_ptr] <= wr_due;
    end
  end

  // The fetch decision is registered, so we look one cycle ahead at whichever entry will be
  // at the head then, which is the incoming command when the list runs empty.
  assign wr_second_ptr = (wr_fetch_ptr == WR_LAST) ? {WRQ_IDX_W{1'b0}} : wr_fetch_ptr + 1'b1;
  assign wr_head_due   = wr_due_q[wr_fetch_ptr];
  assign wr_more       = wr_fire_q ? (wr_count > {{(WRQ_COUNT_W-1){1'b0}}, 1'b1})
                                   : (wr_count != {WRQ_COUNT_W{1'b0}});
  assign wr_fire_next  = wr_more ? ((wr_fire_q ? wr_due_q[wr_second_ptr] : wr_head_due) == dfi_next)
                                 : (wr_push && (wr_offset[8:1] == 8'd2));
  assign wr_fire       = wr_fire_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_push_ptr  <= {WRQ_IDX_W{1'b0}};
      wr_fetch_ptr <= {WRQ_IDX_W{1'b0}};
      wr_count     <= {WRQ_COUNT_W{1'b0}};
      wr_fire_q    <= 1'b0;
    end else begin
      wr_fire_q <= wr_fire_next;
      if (wr_push) begin
        wr_push_ptr <= (wr_push_ptr == WR_LAST) ? {WRQ_IDX_W{1'b0}} : wr_push_ptr + 1'b1;
      end
      if (wr_fire) begin
        wr_fetch_ptr <= wr_second_ptr;
      end
      wr_count <= wr_count + {{(WRQ_COUNT_W-1){1'b0}}, wr_push}
                  - {{(WRQ_COUNT_W-1){1'b0}}, wr_fire};
    end
  end

  assign dfi_wb_rd_en  = wr_fire;
  assign dfi_wb_rd_idx  = wr_idx_q[wr_fetch_ptr];
  assign dfi_wb_rd_gran = wr_gran_q[wr_fetch_ptr];

  // write data placement
  assign wr_mask = wr_mwr_s1 ? ~wbf_rd_strb : {PDC_MASK_W{1'b0}};
  assign wr_low  = {wr_mask[PDC_DFI_MASK_W-1:0], wbf_rd_data[PDC_DFI_DATA_W-1:0]};
  assign wr_high = {wr_mask[PDC_MASK_W-1:PDC_DFI_MASK_W], wbf_rd_data[PDC_GRAN_W-1:PDC_DFI_DATA_W]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_fetch_s1   <= 1'b0;
      wr_mwr_s1     <= 1'b0;
      wr_odd_s1     <= 1'b0;
      wr_hold_valid <= 1'b0;
      wr_hold       <= {PHASE_W{1'b0}};
      wr_en_ph0_q   <= 1'b0;
      wr_en_ph1_q   <= 1'b0;
      wr_out_ph0_q  <= {PHASE_W{1'b0}};
      wr_out_ph1_q  <= {PHASE_W{1'b0}};
    end else begin
      wr_fetch_s1 <= wr_fire;
      wr_mwr_s1   <= wr_mwr_q[wr_fetch_ptr];
      wr_odd_s1   <= wr_odd_q[wr_fetch_ptr];

      // An odd start puts the second half in phase 0 of the next cycle.
      wr_hold_valid <= wr_fetch_s1 && wr_odd_s1;
      if (wr_fetch_s1 && wr_odd_s1) begin
        wr_hold <= wr_high;
      end

      wr_en_ph0_q <= wr_hold_valid || (wr_fetch_s1 && !wr_odd_s1);
      wr_en_ph1_q <= wr_fetch_s1;

      if (wr_hold_valid) begin
        wr_out_ph0_q <= wr_hold;
      end else if (wr_fetch_s1 && !wr_odd_s1) begin
        wr_out_ph0_q <= wr_low;
      end else begin
        wr_out_ph0_q <= {PHASE_W{1'b0}};
      end

      if (wr_fetch_s1) begin
        wr_out_ph1_q <= wr_odd_s1 ? wr_low : wr_high;
      end else begin
        wr_out_ph1_q <= {PHASE_W{1'b0}};
      end
    end
  end

  assign dfi_wrdata_en_ph0   = wr_en_ph0_q;
  assign dfi_wrdata_ph0      = wr_out_ph0_q[PDC_DFI_DATA_W-1:0];
  assign dfi_wrdata_mask_ph0 = wr_out_ph0_q[PHASE_W-1:PDC_DFI_DATA_W];
  assign dfi_wrdata_en_ph1   = wr_en_ph1_q;
  assign dfi_wrdata_ph1      = wr_out_ph1_q[PDC_DFI_DATA_W-1:0];
  assign dfi_wrdata_mask_ph1 = wr_out_ph1_q[PHASE_W-1:PDC_DFI_DATA_W];

  // read tag list
  always @(posedge clk) begin
    if (rd_push) begin
      rd_tag_q[rd_push_ptr] <= col_rd_ph0 ? sch_cmd_tag_ph0 : sch_cmd_tag_ph1;
      rd_odd_q[rd_push_ptr] <= rd_offset[0];
      rd_due_q[rd_push_ptr] <= rd_due;
    end
  end

  assign rd_second_ptr = (rd_en_ptr == TAG_LAST) ? {TAG_IDX_W{1'b0}} : rd_en_ptr + 1'b1;
  assign rd_head_due   = rd_due_q[rd_en_ptr];
  assign rd_more       = rd_fire_q ? (rd_en_count > {{(TAG_COUNT_W-1){1'b0}}, 1'b1})
                                   : (rd_en_count != {TAG_COUNT_W{1'b0}});
  assign rd_fire_next  = rd_more ? ((rd_fire_q ? rd_due_q[rd_second_ptr] : rd_head_due) == dfi_next)
                                 : (rd_push && (rd_offset[8:1] == 8'd1));
  assign rd_fire       = rd_fire_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_push_ptr <= {TAG_IDX_W{1'b0}};
      rd_en_ptr   <= {TAG_IDX_W{1'b0}};
      rd_pop_ptr  <= {TAG_IDX_W{1'b0}};
      rd_count    <= {TAG_COUNT_W{1'b0}};
      rd_en_count <= {TAG_COUNT_W{1'b0}};
      rd_fire_q   <= 1'b0;
      rd_en_ph0_q <= 1'b0;
      rd_en_ph1_q <= 1'b0;
      rd_en_carry <= 1'b0;
    end else begin
      if (rd_push) begin
        rd_push_ptr <= (rd_push_ptr == TAG_LAST) ? {TAG_IDX_W{1'b0}} : rd_push_ptr + 1'b1;
      end
      rd_fire_q <= rd_fire_next;
      if (rd_fire) begin
        rd_en_ptr <= rd_second_ptr;
      end
      if (rd_complete) begin
        rd_pop_ptr <= (rd_pop_ptr == TAG_LAST) ? {TAG_IDX_W{1'b0}} : rd_pop_ptr + 1'b1;
      end
      rd_count    <= rd_count + {{(TAG_COUNT_W-1){1'b0}}, rd_push}
                     - {{(TAG_COUNT_W-1){1'b0}}, rd_complete};
      rd_en_count <= rd_en_count + {{(TAG_COUNT_W-1){1'b0}}, rd_push}
                     - {{(TAG_COUNT_W-1){1'b0}}, rd_fire};

      // read enables, carried into phase 0 on an odd start
      rd_en_ph0_q <= rd_en_carry || (rd_fire && !rd_odd_q[rd_en_ptr]);
      rd_en_ph1_q <= rd_fire;
      rd_en_carry <= rd_fire && rd_odd_q[rd_en_ptr];
    end
  end

  assign dfi_rddata_en_ph0 = rd_en_ph0_q;
  assign dfi_rddata_en_ph1 = rd_en_ph1_q;

  // returned data pairing
  assign rd_complete = rd_half_valid ? (dfi_rddata_valid_ph0 || dfi_rddata_valid_ph1)
                                     : (dfi_rddata_valid_ph0 && dfi_rddata_valid_ph1);
  assign rd_low      = rd_half_valid ? rd_half : dfi_rddata_ph0;
  assign rd_high     = (rd_half_valid && dfi_rddata_valid_ph0) ? dfi_rddata_ph0 : dfi_rddata_ph1;
  assign rd_head_tag = rd_tag_q[rd_pop_ptr];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_half_valid  <= 1'b0;
      rd_half        <= {PDC_DFI_DATA_W{1'b0}};
      rd_out_valid_q <= 1'b0;
      rd_mrr_valid_q <= 1'b0;
      rd_out_tag_q   <= {(PDC_TAG_W-1){1'b0}};
      rd_out_data_q  <= {PDC_GRAN_W{1'b0}};
    end else begin
      case ({rd_half_valid, dfi_rddata_valid_ph0, dfi_rddata_valid_ph1})
        3'b010: begin
          rd_half_valid <= 1'b1;
          rd_half       <= dfi_rddata_ph0;
        end
        3'b001: begin
          rd_half_valid <= 1'b1;
          rd_half       <= dfi_rddata_ph1;
        end
        3'b111: begin
          rd_half <= dfi_rddata_ph1;
        end
        3'b110,
        3'b101: begin
          rd_half_valid <= 1'b0;
        end
        default: begin
          rd_half_valid <= rd_half_valid;
        end
      endcase

      rd_out_valid_q <= rd_complete && !rd_head_tag[PDC_TAG_W-1];
      rd_mrr_valid_q <= rd_complete && rd_head_tag[PDC_TAG_W-1];
      if (rd_complete) begin
        rd_out_tag_q  <= rd_head_tag[PDC_TAG_W-2:0];
        rd_out_data_q <= {rd_high, rd_low};
      end
    end
  end

  assign ch_rdata_valid = rd_out_valid_q;
  assign ch_rdata_port  = rd_out_tag_q[PDC_PORT_W+PDC_SLOT_W-1:PDC_SLOT_W];
  assign ch_rdata_slot  = rd_out_tag_q[PDC_SLOT_W-1:0];
  assign ch_rdata_data  = rd_out_data_q;
  assign ch_mrr_valid   = rd_mrr_valid_q;
  assign ch_mrr_data    = rd_out_data_q[7:0];

  // data still to move
  assign dfi_inflight = (rd_count != {TAG_COUNT_W{1'b0}})
                     || (wr_count != {WRQ_COUNT_W{1'b0}})
                     || wr_fetch_s1
                     || wr_hold_valid
                     || wr_en_ph0_q
                     || wr_en_ph1_q;

  // PHY update
  reg  [23:0]                   upd_count;
  wire [23:0]                   upd_limit;

  assign upd_limit = cfg[PDC_CFG_PHY_TIMEOUT_CYCLES_MSB:PDC_CFG_PHY_TIMEOUT_CYCLES_LSB];

  assign upd_drained = arb_upd_gnt
                    && !dfi_inflight
                    && !sch_pipe_busy
                    && !sch_cmd_valid_ph0
                    && !sch_cmd_valid_ph1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upd_state     <= UPD_IDLE;
      upd_low_power <= 1'b0;
      upd_count     <= 24'd0;
    end else begin
      upd_count <= (upd_state == UPD_ACK) ? upd_count + 24'd1 : 24'd0;

      case (upd_state)
        UPD_IDLE: begin
          if (dfi_phyupd_req) begin
            upd_state <= UPD_WAIT;
          end
        end
        UPD_WAIT: begin
          if (!dfi_phyupd_req) begin
            upd_state <= UPD_IDLE;
          end else if (pwr_lowpower) begin
            upd_state     <= UPD_ACK;
            upd_low_power <= 1'b1;
          end else if (upd_drained) begin
            upd_state     <= UPD_ACK;
            upd_low_power <= 1'b0;
          end
        end
        UPD_ACK: begin
          if (!dfi_phyupd_req) begin
            upd_state     <= UPD_IDLE;
            upd_low_power <= 1'b0;
          end else if ((upd_limit != 24'd0) && (upd_count >= upd_limit)) begin
            upd_state <= UPD_LATE;
          end
        end

        // A PHY that overstays its update may still be moving the delays, so we keep the
        // acknowledge and the channel until the next reset.
        default: begin
          upd_state <= UPD_LATE;
        end
      endcase
    end
  end

  assign dfi_phyupd_ack = (upd_state == UPD_ACK) || (upd_state == UPD_LATE);
  assign dfi_upd_req    = ((upd_state == UPD_WAIT) && !pwr_lowpower)
                       || (dfi_phyupd_ack && !upd_low_power);
  assign upd_timeout    = (upd_state == UPD_LATE);

endmodule
