`include "pdc_widths.vh"

module pdc_channel (
  input  wire                                  clk,
  input  wire                                  rst_n,

  // configuration
  input  wire [`PDC_CFG_W-1:0]                 cfg,
  input  wire [`PDC_TV_W-1:0]                  tim,

  // read requests from the ports, port p in bits [p*W +: W]
  input  wire [`PDC_NUM_PORTS-1:0]             ch_rd_valid,
  output wire [`PDC_NUM_PORTS-1:0]             ch_rd_ready,
  input  wire [`PDC_NUM_PORTS*`PDC_BANK_W-1:0] ch_rd_bank,
  input  wire [`PDC_NUM_PORTS*`PDC_ROW_W-1:0]  ch_rd_row,
  input  wire [`PDC_NUM_PORTS*`PDC_LINE_COL_W-1:0] ch_rd_line,
  input  wire [`PDC_NUM_PORTS*`PDC_GMASK_W-1:0] ch_rd_gmask,
  input  wire [`PDC_NUM_PORTS*`PDC_LINE_GRANS*`PDC_SLOT_W-1:0] ch_rd_slot,
  input  wire [`PDC_NUM_PORTS*`PDC_URG_W-1:0]  ch_rd_urg,
  input  wire [`PDC_NUM_PORTS-1:0]             ch_rd_disp,

  // write requests from the ports
  input  wire [`PDC_NUM_PORTS-1:0]             ch_wr_valid,
  output wire [`PDC_NUM_PORTS-1:0]             ch_wr_ready,
  input  wire [`PDC_NUM_PORTS*`PDC_BANK_W-1:0] ch_wr_bank,
  input  wire [`PDC_NUM_PORTS*`PDC_ROW_W-1:0]  ch_wr_row,
  input  wire [`PDC_NUM_PORTS*`PDC_LINE_COL_W-1:0] ch_wr_line,
  input  wire [`PDC_NUM_PORTS*`PDC_GMASK_W-1:0] ch_wr_gmask,
  input  wire [`PDC_NUM_PORTS*`PDC_LINE_W-1:0] ch_wr_data,
  input  wire [`PDC_NUM_PORTS*`PDC_LINE_MASK_W-1:0] ch_wr_strb,
  input  wire [`PDC_NUM_PORTS*`PDC_URG_W-1:0]  ch_wr_urg,
  output wire [`PDC_NUM_PORTS-1:0]             ch_wr_done,
  output wire [`PDC_NUM_PORTS-1:0]             ch_rd_done,

  // device read data to the ports
  output wire                                  ch_rdata_valid,
  output wire [`PDC_PORT_W-1:0]                ch_rdata_port,
  output wire [`PDC_SLOT_W-1:0]                ch_rdata_slot,
  output wire [`PDC_GRAN_W-1:0]                ch_rdata_data,

  // forwarded read data to the ports
  output wire                                  ch_fwd_valid,
  input  wire [`PDC_NUM_PORTS-1:0]             ch_fwd_ready,
  output wire [`PDC_PORT_W-1:0]                ch_fwd_port,
  output wire [`PDC_SLOT_W-1:0]                ch_fwd_slot,
  output wire [`PDC_GRAN_W-1:0]                ch_fwd_data,

  // regulators and channel state
  input  wire [`PDC_NUM_PORTS-1:0]             qos_over,
  input  wire                                  ch_init_done,
  input  wire                                  ch_dram_reset_n,
  output wire                                  ch_idle,
  output wire [`PDC_PWR_STATE_W-1:0]           ch_pwr_state,
  output wire [`PDC_WAKE_LAT_W-1:0]            ch_wake_lat,
  output wire                                  ch_ref_overflow,
  output wire                                  ch_mr4_alarm,
  output wire                                  ch_phy_timeout,
  output wire [`PDC_DROP_CNT_W-1:0]            ch_drop_total,
  input  wire                                  ch_deep_sleep_req,
  input  wire                                  ch_sr_req,

  // global sequence port
  input  wire                                  gseq_req,
  input  wire                                  gseq_freq,
  output wire                                  arb_gfree,
  input  wire                                  gseq_own,
  input  wire                                  gseq_cmd_valid,
  input  wire [`PDC_OP_W-1:0]                  gseq_cmd_op,
  input  wire [`PDC_BANK_W-1:0]                gseq_cmd_bank,
  input  wire [`PDC_ROW_W-1:0]                 gseq_cmd_arg,
  output wire                                  gseq_cmd_ready,
  input  wire                                  gseq_stop,
  input  wire                                  gseq_clk_chg,
  output wire                                  ch_drained,

  // periodic maintenance port
  input  wire                                  pseq_req,
  output wire                                  pseq_gnt,
  input  wire                                  pseq_cmd_valid,
  input  wire [`PDC_OP_W-1:0]                  pseq_cmd_op,
  input  wire [`PDC_BANK_W-1:0]                pseq_cmd_bank,
  input  wire [`PDC_ROW_W-1:0]                 pseq_cmd_arg,
  output wire                                  pseq_cmd_ready,

  // mode-register read data for the sequencers
  output wire                                  ch_mrr_valid,
  output wire [`PDC_MRR_DATA_W-1:0]            ch_mrr_data,
  input  wire                                  ch_mr4_valid,
  input  wire [`PDC_MR4_CODE_W-1:0]            ch_mr4_code,

  // PHY bundle of this channel
  output wire                                  dfi_cmd_valid_ph0,
  output wire [`PDC_OP_W-1:0]                  dfi_cmd_op_ph0,
  output wire [`PDC_BANK_W-1:0]                dfi_cmd_bank_ph0,
  output wire [`PDC_ROW_W-1:0]                 dfi_cmd_row_ph0,
  output wire [`PDC_COL_W-1:0]                 dfi_cmd_col_ph0,
  output wire                                  dfi_cmd_ap_ph0,
  output wire                                  dfi_cmd_valid_ph1,
  output wire [`PDC_OP_W-1:0]                  dfi_cmd_op_ph1,
  output wire [`PDC_BANK_W-1:0]                dfi_cmd_bank_ph1,
  output wire [`PDC_ROW_W-1:0]                 dfi_cmd_row_ph1,
  output wire [`PDC_COL_W-1:0]                 dfi_cmd_col_ph1,
  output wire                                  dfi_cmd_ap_ph1,
  output wire                                  dfi_wrdata_en_ph0,
  output wire [`PDC_DFI_DATA_W-1:0]            dfi_wrdata_ph0,
  output wire [`PDC_DFI_MASK_W-1:0]            dfi_wrdata_mask_ph0,
  output wire                                  dfi_wrdata_en_ph1,
  output wire [`PDC_DFI_DATA_W-1:0]            dfi_wrdata_ph1,
  output wire [`PDC_DFI_MASK_W-1:0]            dfi_wrdata_mask_ph1,
  output wire                                  dfi_rddata_en_ph0,
  output wire                                  dfi_rddata_en_ph1,
  input  wire                                  dfi_rddata_valid_ph0,
  input  wire [`PDC_DFI_DATA_W-1:0]            dfi_rddata_ph0,
  input  wire                                  dfi_rddata_valid_ph1,
  input  wire [`PDC_DFI_DATA_W-1:0]            dfi_rddata_ph1,
  input  wire                                  dfi_phyupd_req,
  output wire                                  dfi_phyupd_ack,
  output wire                                  dfi_lp_req,
  output wire [`PDC_LP_WAKEUP_W-1:0]           dfi_lp_wakeup,
  input  wire                                  dfi_lp_ack,
  output wire                                  dfi_dram_clk_disable
);

`include "pdc_params.vh"
`include "pdc_dfi.vh"
`include "pdc_regmap.vh"

  localparam RDQ_DEPTH = PDC_RDQ_DEPTH;
  localparam RDQ_CRIT  = PDC_RDQ_CRIT;
  localparam WRQ_DEPTH = PDC_WRQ_DEPTH;
  localparam RI        = (RDQ_DEPTH > 1) ? $clog2(RDQ_DEPTH) : 1;
  localparam WI        = (WRQ_DEPTH > 1) ? $clog2(WRQ_DEPTH) : 1;
  localparam RC        = $clog2(RDQ_DEPTH + 1);
  localparam WC        = $clog2(WRQ_DEPTH + 1);
  localparam TW        = PDC_LINE_GRANS * (PDC_PORT_W + PDC_SLOT_W);
  localparam LW        = PDC_LINE_COL_W;
  localparam GW        = PDC_GMASK_W;
  localparam FW        = PDC_LINE_GRANS;

  // admission to queues
  wire                          adm_pending;
  wire                          rdq_alloc_vld;
  wire                          rdq_alloc_norm;
  wire [RI-1:0]                 rdq_alloc_idx;
  wire                          adm_rd_take_s0;
  wire                          wrq_alloc_vld;
  wire [WI-1:0]                 wrq_alloc_idx;
  wire                          adm_wr_take_s0;

  wire                          adm_rd_valid_s1;
  wire [PDC_BANK_W-1:0]         adm_rd_bank_s1;
  wire [PDC_ROW_W-1:0]          adm_rd_row_s1;
  wire [LW-1:0]                 adm_rd_line_s1;
  wire [GW-1:0]                 adm_rd_gmask_s1;
  wire                          adm_wr_valid_s1;
  wire [PDC_BANK_W-1:0]         adm_wr_bank_s1;
  wire [PDC_ROW_W-1:0]          adm_wr_row_s1;
  wire [LW-1:0]                 adm_wr_line_s1;
  wire [GW-1:0]                 adm_wr_gmask_s1;

  wire [RDQ_DEPTH-1:0]          rdq_lkp_wr_s2;
  wire [WRQ_DEPTH-1:0]          wrq_lkp_rd_s2;
  wire                          wrq_lkp_rd_full_s2;
  wire [WRQ_DEPTH-1:0]          wrq_lkp_wr_s2;
  wire [WRQ_DEPTH-1:0]          wrq_lkp_gran_s2;

  wire                          adm_rd_valid_s2;
  wire                          adm_rd_release_s2;
  wire [RI-1:0]                 adm_rd_idx_s2;
  wire [PDC_BANK_W-1:0]         adm_rd_bank_s2;
  wire [PDC_ROW_W-1:0]          adm_rd_row_s2;
  wire [LW-1:0]                 adm_rd_line_s2;
  wire [GW-1:0]                 adm_rd_gmask_s2;
  wire [TW-1:0]                 adm_rd_tag_s2;
  wire [PDC_URG_W-1:0]          adm_rd_urg_s2;
  wire                          adm_rd_disp_s2;
  wire [PDC_AGE_W-1:0]          adm_rd_age_s2;
  wire                          adm_rd_dep_vld_s2;
  wire [WI-1:0]                 adm_rd_dep_idx_s2;

  wire                          adm_wr_valid_s2;
  wire [WI-1:0]                 adm_wr_idx_s2;
  wire [PDC_BANK_W-1:0]         adm_wr_bank_s2;
  wire [PDC_ROW_W-1:0]          adm_wr_row_s2;
  wire [LW-1:0]                 adm_wr_line_s2;
  wire [GW-1:0]                 adm_wr_gmask_s2;
  wire [PDC_URG_W-1:0]          adm_wr_urg_s2;
  wire [FW-1:0]                 adm_wr_full_s2;
  wire [PDC_AGE_W-1:0]          adm_wr_age_s2;
  wire [RDQ_DEPTH-1:0]          adm_wr_dep_rd_s2;
  wire                          adm_wr_dep_vld_s2;
  wire [WI-1:0]                 adm_wr_dep_idx_s2;
  wire [WRQ_DEPTH-1:0]          adm_wr_young_s2;
  wire                          adm_flush_valid_s2;
  wire [WI-1:0]                 adm_flush_idx_s2;

  // write buffer traffic
  wire                          adm_wb_we;
  wire [WI-1:0]                 adm_wb_idx;
  wire [GW-1:0]                 adm_wb_gmask;
  wire [PDC_LINE_W-1:0]         adm_wb_data;
  wire [PDC_LINE_MASK_W-1:0]    adm_wb_strb;
  wire                          adm_fwd_valid;
  wire [WI-1:0]                 adm_fwd_idx;
  wire [GW-1:0]                 adm_fwd_gmask;
  wire [TW-1:0]                 adm_fwd_tag;
  wire [PDC_NUM_PORTS-1:0]      wbf_fwd_afull;
  wire [WRQ_DEPTH-1:0]          wbf_free;
  wire                          dfi_wb_rd_en;
  wire [WI-1:0]                 dfi_wb_rd_idx;
  wire                          dfi_wb_rd_gran;
  wire [PDC_GRAN_W-1:0]         wbf_rd_data;
  wire [PDC_MASK_W-1:0]         wbf_rd_strb;

  // queue state
  wire [RDQ_DEPTH-1:0]          rdq_vld;
  wire [RDQ_DEPTH-1:0]          rdq_dep_clr;
  wire [RDQ_DEPTH*PDC_BANK_W-1:0] rdq_bank;
  wire [RDQ_DEPTH*PDC_ROW_W-1:0] rdq_row;
  wire [RDQ_DEPTH*LW-1:0]       rdq_line;
  wire [RDQ_DEPTH*GW-1:0]       rdq_gmask;
  wire [RDQ_DEPTH*TW-1:0]       rdq_tag;
  wire [RDQ_DEPTH-1:0]          rdq_hit;
  wire [RDQ_DEPTH-1:0]          rdq_crit;
  wire [RDQ_DEPTH-1:0]          rdq_prom;
  wire [RDQ_DEPTH*PDC_URG_W-1:0] rdq_urg;
  wire [RDQ_DEPTH*RDQ_DEPTH-1:0] rdq_older;
  wire [RC-1:0]                 rdq_count;

  wire [WRQ_DEPTH-1:0]          wrq_vld;
  wire [WRQ_DEPTH-1:0]          wrq_dep_clr;
  wire [WRQ_DEPTH*PDC_BANK_W-1:0] wrq_bank;
  wire [WRQ_DEPTH*PDC_ROW_W-1:0] wrq_row;
  wire [WRQ_DEPTH*LW-1:0]       wrq_line;
  wire [WRQ_DEPTH*GW-1:0]       wrq_gmask;
  wire [WRQ_DEPTH-1:0]          wrq_hit;
  wire [WRQ_DEPTH-1:0]          wrq_prom;
  wire [WRQ_DEPTH*PDC_URG_W-1:0] wrq_urg;
  wire [WRQ_DEPTH*FW-1:0]       wrq_full;
  wire [WRQ_DEPTH-1:0]          wrq_flush;
  wire [WRQ_DEPTH*WRQ_DEPTH-1:0] wrq_older;
  wire [WC-1:0]                 wrq_count;

  // scheduler broadcasts and slots
  wire [RDQ_DEPTH-1:0]          sch_rd_issue;
  wire [WRQ_DEPTH-1:0]          sch_wr_issue;
  wire                          sch_act_valid;
  wire [PDC_BANK_W-1:0]         sch_act_bank;
  wire [PDC_ROW_W-1:0]          sch_act_row;
  wire                          sch_pre_valid;
  wire [PDC_BANK_W-1:0]         sch_pre_bank;
  wire                          sch_pre_all;

  wire                          sch_cmd_valid_ph0;
  wire [PDC_OP_W-1:0]           sch_cmd_op_ph0;
  wire [PDC_BANK_W-1:0]         sch_cmd_bank_ph0;
  wire [PDC_ROW_W-1:0]          sch_cmd_row_ph0;
  wire [PDC_COL_W-1:0]          sch_cmd_col_ph0;
  wire                          sch_cmd_ap_ph0;
  wire [PDC_TAG_W-1:0]          sch_cmd_tag_ph0;
  wire [WI-1:0]                 sch_cmd_widx_ph0;
  wire                          sch_cmd_valid_ph1;
  wire [PDC_OP_W-1:0]           sch_cmd_op_ph1;
  wire [PDC_BANK_W-1:0]         sch_cmd_bank_ph1;
  wire [PDC_ROW_W-1:0]          sch_cmd_row_ph1;
  wire [PDC_COL_W-1:0]          sch_cmd_col_ph1;
  wire                          sch_cmd_ap_ph1;
  wire [PDC_TAG_W-1:0]          sch_cmd_tag_ph1;
  wire [WI-1:0]                 sch_cmd_widx_ph1;

  wire                          sched_idle;
  wire                          sch_pipe_busy;
  wire                          ref_seq_ok;
  wire                          arb_ref_hurry;
  wire                          ref_due;
  wire                          ref_list_room;
  wire [1:0]                    unused_sch_pwr_state;
  wire                          unused_sch_wck_on;
  wire                          unused_sch_banks_idle;

  // channel ownership
  wire                          seq_cmd_valid;
  wire [PDC_OP_W-1:0]           seq_cmd_op;
  wire [PDC_BANK_W-1:0]         seq_cmd_bank;
  wire [PDC_ROW_W-1:0]          seq_cmd_arg;
  wire                          seq_cmd_ap;
  wire [PDC_TAG_W-1:0]          seq_cmd_tag;
  wire                          seq_cmd_ready;
  wire                          own_traffic;
  wire                          own_refresh;
  wire                          dfi_inflight;
  wire                          dfi_upd_req;
  wire                          arb_upd_gnt;

  // power
  wire                          pwr_req;
  wire                          arb_pwr_gnt;
  wire                          pwr_cmd_valid;
  wire [PDC_OP_W-1:0]           pwr_cmd_op;
  wire [PDC_ROW_W-1:0]          pwr_cmd_arg;
  wire                          pwr_cmd_ready;
  wire                          pwr_lowpower;
  wire                          pwr_sr_ready;
  wire                          pwr_awake;
  wire [11:0]                   wake_lat;

  assign ch_idle     = sched_idle && !adm_pending && !dfi_inflight;
  assign ch_wake_lat = wake_lat;

  // admission and queues
  pdc_admit #(
    .RDQ_DEPTH(RDQ_DEPTH),
    .WRQ_DEPTH(WRQ_DEPTH)
  ) u_admit (
    .clk               (clk),
    .rst_n             (rst_n),
    .cfg               (cfg),
    .ch_init_done      (ch_init_done),
    .qos_over          (qos_over),
    .wbf_fwd_afull     (wbf_fwd_afull),
    .ch_rd_valid       (ch_rd_valid),
    .ch_rd_ready       (ch_rd_ready),
    .ch_rd_bank        (ch_rd_bank),
    .ch_rd_row         (ch_rd_row),
    .ch_rd_line        (ch_rd_line),
    .ch_rd_gmask       (ch_rd_gmask),
    .ch_rd_slot        (ch_rd_slot),
    .ch_rd_urg         (ch_rd_urg),
    .ch_rd_disp        (ch_rd_disp),
    .ch_rd_done        (ch_rd_done),
    .ch_wr_valid       (ch_wr_valid),
    .ch_wr_ready       (ch_wr_ready),
    .ch_wr_bank        (ch_wr_bank),
    .ch_wr_row         (ch_wr_row),
    .ch_wr_line        (ch_wr_line),
    .ch_wr_gmask       (ch_wr_gmask),
    .ch_wr_data        (ch_wr_data),
    .ch_wr_strb        (ch_wr_strb),
    .ch_wr_urg         (ch_wr_urg),
    .ch_wr_done        (ch_wr_done),
    .adm_pending       (adm_pending),
    .rdq_alloc_vld     (rdq_alloc_vld),
    .rdq_alloc_norm    (rdq_alloc_norm),
    .rdq_alloc_idx     (rdq_alloc_idx),
    .adm_rd_take_s0    (adm_rd_take_s0),
    .wrq_alloc_vld     (wrq_alloc_vld),
    .wrq_alloc_idx     (wrq_alloc_idx),
    .adm_wr_take_s0    (adm_wr_take_s0),
    .adm_rd_valid_s1   (adm_rd_valid_s1),
    .adm_rd_bank_s1    (adm_rd_bank_s1),
    .adm_rd_row_s1     (adm_rd_row_s1),
    .adm_rd_line_s1    (adm_rd_line_s1),
    .adm_rd_gmask_s1   (adm_rd_gmask_s1),
    .adm_wr_valid_s1   (adm_wr_valid_s1),
    .adm_wr_bank_s1    (adm_wr_bank_s1),
    .adm_wr_row_s1     (adm_wr_row_s1),
    .adm_wr_line_s1    (adm_wr_line_s1),
    .adm_wr_gmask_s1   (adm_wr_gmask_s1),
    .rdq_lkp_wr_s2     (rdq_lkp_wr_s2),
    .wrq_lkp_rd_s2     (wrq_lkp_rd_s2),
    .wrq_lkp_rd_full_s2(wrq_lkp_rd_full_s2),
    .wrq_lkp_wr_s2     (wrq_lkp_wr_s2),
    .wrq_lkp_gran_s2   (wrq_lkp_gran_s2),
    .adm_rd_valid_s2   (adm_rd_valid_s2),
    .adm_rd_release_s2 (adm_rd_release_s2),
    .adm_rd_idx_s2     (adm_rd_idx_s2),
    .adm_rd_bank_s2    (adm_rd_bank_s2),
    .adm_rd_row_s2     (adm_rd_row_s2),
    .adm_rd_line_s2    (adm_rd_line_s2),
    .adm_rd_gmask_s2   (adm_rd_gmask_s2),
    .adm_rd_tag_s2     (adm_rd_tag_s2),
    .adm_rd_urg_s2     (adm_rd_urg_s2),
    .adm_rd_disp_s2    (adm_rd_disp_s2),
    .adm_rd_age_s2     (adm_rd_age_s2),
    .adm_rd_dep_vld_s2 (adm_rd_dep_vld_s2),
    .adm_rd_dep_idx_s2 (adm_rd_dep_idx_s2),
    .adm_wr_valid_s2   (adm_wr_valid_s2),
    .adm_wr_idx_s2     (adm_wr_idx_s2),
    .adm_wr_bank_s2    (adm_wr_bank_s2),
    .adm_wr_row_s2     (adm_wr_row_s2),
    .adm_wr_line_s2    (adm_wr_line_s2),
    .adm_wr_gmask_s2   (adm_wr_gmask_s2),
    .adm_wr_urg_s2     (adm_wr_urg_s2),
    .adm_wr_full_s2    (adm_wr_full_s2),
    .adm_wr_age_s2     (adm_wr_age_s2),
    .adm_wr_dep_rd_s2  (adm_wr_dep_rd_s2),
    .adm_wr_dep_vld_s2 (adm_wr_dep_vld_s2),
    .adm_wr_dep_idx_s2 (adm_wr_dep_idx_s2),
    .adm_wr_young_s2   (adm_wr_young_s2),
    .adm_flush_valid_s2(adm_flush_valid_s2),
    .adm_flush_idx_s2  (adm_flush_idx_s2),
    .adm_wb_we         (adm_wb_we),
    .adm_wb_idx        (adm_wb_idx),
    .adm_wb_gmask      (adm_wb_gmask),
    .adm_wb_data       (adm_wb_data),
    .adm_wb_strb       (adm_wb_strb),
    .adm_fwd_valid     (adm_fwd_valid),
    .adm_fwd_idx       (adm_fwd_idx),
    .adm_fwd_gmask     (adm_fwd_gmask),
    .adm_fwd_tag       (adm_fwd_tag),
    .sch_rd_issue      (sch_rd_issue),
    .sch_wr_issue      (sch_wr_issue)
  );

  pdc_rd_queue #(
    .RDQ_DEPTH(RDQ_DEPTH),
    .RDQ_CRIT (RDQ_CRIT),
    .WRQ_DEPTH(WRQ_DEPTH)
  ) u_rd_queue (
    .clk              (clk),
    .rst_n            (rst_n),
    .cfg              (cfg),
    .wake_lat         (wake_lat),
    .rdq_alloc_vld    (rdq_alloc_vld),
    .rdq_alloc_norm   (rdq_alloc_norm),
    .rdq_alloc_idx    (rdq_alloc_idx),
    .adm_rd_take_s0   (adm_rd_take_s0),
    .adm_rd_valid_s1  (adm_rd_valid_s1),
    .adm_rd_bank_s1   (adm_rd_bank_s1),
    .adm_rd_row_s1    (adm_rd_row_s1),
    .adm_wr_valid_s1  (adm_wr_valid_s1),
    .adm_wr_bank_s1   (adm_wr_bank_s1),
    .adm_wr_row_s1    (adm_wr_row_s1),
    .adm_wr_line_s1   (adm_wr_line_s1),
    .adm_wr_gmask_s1  (adm_wr_gmask_s1),
    .rdq_lkp_wr_s2    (rdq_lkp_wr_s2),
    .adm_rd_valid_s2  (adm_rd_valid_s2),
    .adm_rd_release_s2(adm_rd_release_s2),
    .adm_rd_idx_s2    (adm_rd_idx_s2),
    .adm_rd_bank_s2   (adm_rd_bank_s2),
    .adm_rd_row_s2    (adm_rd_row_s2),
    .adm_rd_line_s2   (adm_rd_line_s2),
    .adm_rd_gmask_s2  (adm_rd_gmask_s2),
    .adm_rd_tag_s2    (adm_rd_tag_s2),
    .adm_rd_urg_s2    (adm_rd_urg_s2),
    .adm_rd_disp_s2   (adm_rd_disp_s2),
    .adm_rd_age_s2    (adm_rd_age_s2),
    .adm_rd_dep_vld_s2(adm_rd_dep_vld_s2),
    .adm_rd_dep_idx_s2(adm_rd_dep_idx_s2),
    .sch_rd_issue     (sch_rd_issue),
    .sch_wr_issue     (sch_wr_issue),
    .sch_act_valid    (sch_act_valid),
    .sch_act_bank     (sch_act_bank),
    .sch_act_row      (sch_act_row),
    .sch_pre_valid    (sch_pre_valid),
    .sch_pre_bank     (sch_pre_bank),
    .sch_pre_all      (sch_pre_all),
    .rdq_vld          (rdq_vld),
    .rdq_dep_clr      (rdq_dep_clr),
    .rdq_bank         (rdq_bank),
    .rdq_row          (rdq_row),
    .rdq_line         (rdq_line),
    .rdq_gmask        (rdq_gmask),
    .rdq_tag          (rdq_tag),
    .rdq_hit          (rdq_hit),
    .rdq_crit         (rdq_crit),
    .rdq_prom         (rdq_prom),
    .rdq_urg          (rdq_urg),
    .rdq_older        (rdq_older),
    .rdq_count        (rdq_count)
  );

  pdc_wr_queue #(
    .RDQ_DEPTH(RDQ_DEPTH),
    .WRQ_DEPTH(WRQ_DEPTH)
  ) u_wr_queue (
    .clk               (clk),
    .rst_n             (rst_n),
    .cfg               (cfg),
    .wrq_alloc_vld     (wrq_alloc_vld),
    .wrq_alloc_idx     (wrq_alloc_idx),
    .adm_wr_take_s0    (adm_wr_take_s0),
    .adm_rd_valid_s1   (adm_rd_valid_s1),
    .adm_rd_bank_s1    (adm_rd_bank_s1),
    .adm_rd_row_s1     (adm_rd_row_s1),
    .adm_rd_line_s1    (adm_rd_line_s1),
    .adm_rd_gmask_s1   (adm_rd_gmask_s1),
    .adm_wr_valid_s1   (adm_wr_valid_s1),
    .adm_wr_bank_s1    (adm_wr_bank_s1),
    .adm_wr_row_s1     (adm_wr_row_s1),
    .adm_wr_line_s1    (adm_wr_line_s1),
    .adm_wr_gmask_s1   (adm_wr_gmask_s1),
    .wrq_lkp_rd_s2     (wrq_lkp_rd_s2),
    .wrq_lkp_rd_full_s2(wrq_lkp_rd_full_s2),
    .wrq_lkp_wr_s2     (wrq_lkp_wr_s2),
    .wrq_lkp_gran_s2   (wrq_lkp_gran_s2),
    .adm_wr_valid_s2   (adm_wr_valid_s2),
    .adm_wr_idx_s2     (adm_wr_idx_s2),
    .adm_wr_bank_s2    (adm_wr_bank_s2),
    .adm_wr_row_s2     (adm_wr_row_s2),
    .adm_wr_line_s2    (adm_wr_line_s2),
    .adm_wr_gmask_s2   (adm_wr_gmask_s2),
    .adm_wr_urg_s2     (adm_wr_urg_s2),
    .adm_wr_full_s2    (adm_wr_full_s2),
    .adm_wr_age_s2     (adm_wr_age_s2),
    .adm_wr_dep_rd_s2  (adm_wr_dep_rd_s2),
    .adm_wr_dep_vld_s2 (adm_wr_dep_vld_s2),
    .adm_wr_dep_idx_s2 (adm_wr_dep_idx_s2),
    .adm_wr_young_s2   (adm_wr_young_s2),
    .adm_flush_valid_s2(adm_flush_valid_s2),
    .adm_flush_idx_s2  (adm_flush_idx_s2),
    .wbf_free          (wbf_free),
    .sch_rd_issue      (sch_rd_issue),
    .sch_wr_issue      (sch_wr_issue),
    .sch_act_valid     (sch_act_valid),
    .sch_act_bank      (sch_act_bank),
    .sch_act_row       (sch_act_row),
    .sch_pre_valid     (sch_pre_valid),
    .sch_pre_bank      (sch_pre_bank),
    .sch_pre_all       (sch_pre_all),
    .wrq_vld           (wrq_vld),
    .wrq_dep_clr       (wrq_dep_clr),
    .wrq_bank          (wrq_bank),
    .wrq_row           (wrq_row),
    .wrq_line          (wrq_line),
    .wrq_gmask         (wrq_gmask),
    .wrq_hit           (wrq_hit),
    .wrq_prom          (wrq_prom),
    .wrq_urg           (wrq_urg),
    .wrq_full          (wrq_full),
    .wrq_flush         (wrq_flush),
    .wrq_older         (wrq_older),
    .wrq_count         (wrq_count)
  );

  // scheduler with bank timing and refresh
  pdc_sched #(
    .RDQ_DEPTH(RDQ_DEPTH),
    .WRQ_DEPTH(WRQ_DEPTH)
  ) u_sched (
    .clk              (clk),
    .rst_n            (rst_n),
    .cfg              (cfg),
    .tim              (tim),
    .ch_init_done     (ch_init_done),
    .own_traffic      (own_traffic),
    .own_refresh      (own_refresh),
    .gseq_clk_chg     (gseq_clk_chg),
    .dfi_inflight     (dfi_inflight),
    .pwr_clk_stop     (dfi_dram_clk_disable),
    .dram_reset_n     (ch_dram_reset_n),
    .rdq_vld          (rdq_vld),
    .rdq_dep_clr      (rdq_dep_clr),
    .rdq_bank         (rdq_bank),
    .rdq_row          (rdq_row),
    .rdq_line         (rdq_line),
    .rdq_gmask        (rdq_gmask),
    .rdq_tag          (rdq_tag),
    .rdq_hit          (rdq_hit),
    .rdq_crit         (rdq_crit),
    .rdq_prom         (rdq_prom),
    .rdq_urg          (rdq_urg),
    .rdq_older        (rdq_older),
    .rdq_count        (rdq_count),
    .wrq_vld          (wrq_vld),
    .wrq_dep_clr      (wrq_dep_clr),
    .wrq_bank         (wrq_bank),
    .wrq_row          (wrq_row),
    .wrq_line         (wrq_line),
    .wrq_gmask        (wrq_gmask),
    .wrq_hit          (wrq_hit),
    .wrq_prom         (wrq_prom),
    .wrq_urg          (wrq_urg),
    .wrq_older        (wrq_older),
    .wrq_count        (wrq_count),
    .wrq_full         (wrq_full),
    .wrq_flush        (wrq_flush),
    .sch_rd_issue     (sch_rd_issue),
    .sch_wr_issue     (sch_wr_issue),
    .sch_act_valid    (sch_act_valid),
    .sch_act_bank     (sch_act_bank),
    .sch_act_row      (sch_act_row),
    .sch_pre_valid    (sch_pre_valid),
    .sch_pre_bank     (sch_pre_bank),
    .sch_pre_all      (sch_pre_all),
    .sch_cmd_valid_ph0(sch_cmd_valid_ph0),
    .sch_cmd_op_ph0   (sch_cmd_op_ph0),
    .sch_cmd_bank_ph0 (sch_cmd_bank_ph0),
    .sch_cmd_row_ph0  (sch_cmd_row_ph0),
    .sch_cmd_col_ph0  (sch_cmd_col_ph0),
    .sch_cmd_ap_ph0   (sch_cmd_ap_ph0),
    .sch_cmd_tag_ph0  (sch_cmd_tag_ph0),
    .sch_cmd_widx_ph0 (sch_cmd_widx_ph0),
    .sch_cmd_valid_ph1(sch_cmd_valid_ph1),
    .sch_cmd_op_ph1   (sch_cmd_op_ph1),
    .sch_cmd_bank_ph1 (sch_cmd_bank_ph1),
    .sch_cmd_row_ph1  (sch_cmd_row_ph1),
    .sch_cmd_col_ph1  (sch_cmd_col_ph1),
    .sch_cmd_ap_ph1   (sch_cmd_ap_ph1),
    .sch_cmd_tag_ph1  (sch_cmd_tag_ph1),
    .sch_cmd_widx_ph1 (sch_cmd_widx_ph1),
    .seq_cmd_valid    (seq_cmd_valid),
    .seq_cmd_op       (seq_cmd_op),
    .seq_cmd_bank     (seq_cmd_bank),
    .seq_cmd_arg      (seq_cmd_arg),
    .seq_cmd_ap       (seq_cmd_ap),
    .seq_cmd_tag      (seq_cmd_tag),
    .seq_cmd_ready    (seq_cmd_ready),
    .ch_mr4_valid     (ch_mr4_valid),
    .ch_mr4_code      (ch_mr4_code),
    .ref_hurry        (arb_ref_hurry),
    .ref_seq_ok       (ref_seq_ok),
    .ref_due          (ref_due),
    .ref_list_room    (ref_list_room),
    .ref_overflow     (ch_ref_overflow),
    .mr4_alarm        (ch_mr4_alarm),
    .sched_idle       (sched_idle),
    .sch_pipe_busy    (sch_pipe_busy),
    .sch_pwr_state    (unused_sch_pwr_state),
    .sch_wck_on       (unused_sch_wck_on),
    .sch_banks_idle   (unused_sch_banks_idle),
    .sch_drop_total   (ch_drop_total)
  );

  // ownership and power
  wire                          pwr_lp_timeout;
  wire                          dfi_upd_timeout;

  wire                          sch_refab;

  assign ch_phy_timeout = pwr_lp_timeout || dfi_upd_timeout;
  assign sch_refab      = (sch_cmd_valid_ph0 && (sch_cmd_op_ph0 == PDC_OP_REFAB))
                       || (sch_cmd_valid_ph1 && (sch_cmd_op_ph1 == PDC_OP_REFAB));

  pdc_chan_arb u_chan_arb (
    .clk           (clk),
    .rst_n         (rst_n),
    .tim           (tim),
    .ch_init_done  (ch_init_done),
    .ref_seq_ok    (ref_seq_ok),
    .ref_list_room (ref_list_room),
    .arb_ref_hurry (arb_ref_hurry),
    .dfi_inflight  (dfi_inflight),
    .sch_pipe_busy (sch_pipe_busy),
    .sch_refab     (sch_refab),
    .dfi_upd_req   (dfi_upd_req),
    .arb_upd_gnt   (arb_upd_gnt),
    .pwr_req       (pwr_req),
    .arb_pwr_gnt   (arb_pwr_gnt),
    .pwr_cmd_valid (pwr_cmd_valid),
    .pwr_cmd_op    (pwr_cmd_op),
    .pwr_cmd_arg   (pwr_cmd_arg),
    .pwr_cmd_ready (pwr_cmd_ready),
    .pwr_awake     (pwr_awake),
    .pwr_sr_ready  (pwr_sr_ready),
    .pseq_req      (pseq_req),
    .pseq_gnt      (pseq_gnt),
    .pseq_cmd_valid(pseq_cmd_valid),
    .pseq_cmd_op   (pseq_cmd_op),
    .pseq_cmd_bank (pseq_cmd_bank),
    .pseq_cmd_arg  (pseq_cmd_arg),
    .pseq_cmd_ready(pseq_cmd_ready),
    .gseq_req      (gseq_req),
    .gseq_freq     (gseq_freq),
    .arb_gfree     (arb_gfree),
    .gseq_own      (gseq_own),
    .gseq_cmd_valid(gseq_cmd_valid),
    .gseq_cmd_op   (gseq_cmd_op),
    .gseq_cmd_bank (gseq_cmd_bank),
    .gseq_cmd_arg  (gseq_cmd_arg),
    .gseq_cmd_ready(gseq_cmd_ready),
    .gseq_stop     (gseq_stop),
    .gseq_clk_chg  (gseq_clk_chg),
    .ch_drained    (ch_drained),
    .seq_cmd_valid (seq_cmd_valid),
    .seq_cmd_op    (seq_cmd_op),
    .seq_cmd_bank  (seq_cmd_bank),
    .seq_cmd_arg   (seq_cmd_arg),
    .seq_cmd_ap    (seq_cmd_ap),
    .seq_cmd_tag   (seq_cmd_tag),
    .seq_cmd_ready (seq_cmd_ready),
    .own_traffic   (own_traffic),
    .own_refresh   (own_refresh)
  );

  pdc_power #(
    .RDQ_DEPTH(RDQ_DEPTH),
    .WRQ_DEPTH(WRQ_DEPTH)
  ) u_power (
    .clk                 (clk),
    .rst_n               (rst_n),
    .cfg                 (cfg),
    .tim                 (tim),
    .ch_init_done        (ch_init_done),
    .dram_reset_n        (ch_dram_reset_n),
    .sched_idle          (sched_idle),
    .adm_pending         (adm_pending),
    .rdq_count           (rdq_count),
    .wrq_count           (wrq_count),
    .ref_due             (ref_due),
    .ref_seq_ok          (ref_seq_ok),
    .pseq_req            (pseq_req),
    .gseq_req            (gseq_req),
    .gseq_freq           (gseq_freq),
    .gseq_own            (gseq_own),
    .ch_sr_req           (ch_sr_req),
    .ch_deep_sleep_req   (ch_deep_sleep_req),
    .dfi_phyupd_req      (dfi_phyupd_req),
    .dfi_phyupd_ack      (dfi_phyupd_ack),
    .sch_cmd_valid_ph0   (sch_cmd_valid_ph0),
    .sch_cmd_op_ph0      (sch_cmd_op_ph0),
    .sch_cmd_valid_ph1   (sch_cmd_valid_ph1),
    .sch_cmd_op_ph1      (sch_cmd_op_ph1),
    .pwr_req             (pwr_req),
    .arb_pwr_gnt         (arb_pwr_gnt),
    .pwr_cmd_valid       (pwr_cmd_valid),
    .pwr_cmd_op          (pwr_cmd_op),
    .pwr_cmd_arg         (pwr_cmd_arg),
    .pwr_cmd_ready       (pwr_cmd_ready),
    .pwr_lowpower        (pwr_lowpower),
    .pwr_sr_ready        (pwr_sr_ready),
    .pwr_awake           (pwr_awake),
    .ch_pwr_state        (ch_pwr_state),
    .wake_lat            (wake_lat),
    .pwr_timeout         (pwr_lp_timeout),
    .dfi_lp_req          (dfi_lp_req),
    .dfi_lp_wakeup       (dfi_lp_wakeup),
    .dfi_lp_ack          (dfi_lp_ack),
    .dfi_dram_clk_disable(dfi_dram_clk_disable)
  );

  // write data and PHY
  pdc_wr_buf #(
    .WRQ_DEPTH(WRQ_DEPTH)
  ) u_wr_buf (
    .clk          (clk),
    .rst_n        (rst_n),
    .adm_wb_we    (adm_wb_we),
    .adm_wb_idx   (adm_wb_idx),
    .adm_wb_gmask (adm_wb_gmask),
    .adm_wb_data  (adm_wb_data),
    .adm_wb_strb  (adm_wb_strb),
    .adm_fwd_valid(adm_fwd_valid),
    .adm_fwd_idx  (adm_fwd_idx),
    .adm_fwd_gmask(adm_fwd_gmask),
    .adm_fwd_tag  (adm_fwd_tag),
    .wbf_fwd_afull(wbf_fwd_afull),
    .wbf_free     (wbf_free),
    .dfi_wb_rd_en (dfi_wb_rd_en),
    .dfi_wb_rd_idx(dfi_wb_rd_idx),
    .dfi_wb_rd_gran(dfi_wb_rd_gran),
    .wbf_rd_data  (wbf_rd_data),
    .wbf_rd_strb  (wbf_rd_strb),
    .ch_fwd_ready (ch_fwd_ready),
    .ch_fwd_valid (ch_fwd_valid),
    .ch_fwd_port  (ch_fwd_port),
    .ch_fwd_slot  (ch_fwd_slot),
    .ch_fwd_data  (ch_fwd_data)
  );

  pdc_dfi_if #(
    .WRQ_DEPTH(WRQ_DEPTH)
  ) u_dfi_if (
    .clk                 (clk),
    .rst_n               (rst_n),
    .cfg                 (cfg),
    .tim                 (tim),
    .sch_cmd_valid_ph0   (sch_cmd_valid_ph0),
    .sch_cmd_op_ph0      (sch_cmd_op_ph0),
    .sch_cmd_bank_ph0    (sch_cmd_bank_ph0),
    .sch_cmd_row_ph0     (sch_cmd_row_ph0),
    .sch_cmd_col_ph0     (sch_cmd_col_ph0),
    .sch_cmd_ap_ph0      (sch_cmd_ap_ph0),
    .sch_cmd_tag_ph0     (sch_cmd_tag_ph0),
    .sch_cmd_widx_ph0    (sch_cmd_widx_ph0),
    .sch_cmd_valid_ph1   (sch_cmd_valid_ph1),
    .sch_cmd_op_ph1      (sch_cmd_op_ph1),
    .sch_cmd_bank_ph1    (sch_cmd_bank_ph1),
    .sch_cmd_row_ph1     (sch_cmd_row_ph1),
    .sch_cmd_col_ph1     (sch_cmd_col_ph1),
    .sch_cmd_ap_ph1      (sch_cmd_ap_ph1),
    .sch_cmd_tag_ph1     (sch_cmd_tag_ph1),
    .sch_cmd_widx_ph1    (sch_cmd_widx_ph1),
    .sch_pipe_busy       (sch_pipe_busy),
    .dfi_cmd_valid_ph0   (dfi_cmd_valid_ph0),
    .dfi_cmd_op_ph0      (dfi_cmd_op_ph0),
    .dfi_cmd_bank_ph0    (dfi_cmd_bank_ph0),
    .dfi_cmd_row_ph0     (dfi_cmd_row_ph0),
    .dfi_cmd_col_ph0     (dfi_cmd_col_ph0),
    .dfi_cmd_ap_ph0      (dfi_cmd_ap_ph0),
    .dfi_cmd_valid_ph1   (dfi_cmd_valid_ph1),
    .dfi_cmd_op_ph1      (dfi_cmd_op_ph1),
    .dfi_cmd_bank_ph1    (dfi_cmd_bank_ph1),
    .dfi_cmd_row_ph1     (dfi_cmd_row_ph1),
    .dfi_cmd_col_ph1     (dfi_cmd_col_ph1),
    .dfi_cmd_ap_ph1      (dfi_cmd_ap_ph1),
    .dfi_wb_rd_en        (dfi_wb_rd_en),
    .dfi_wb_rd_idx       (dfi_wb_rd_idx),
    .dfi_wb_rd_gran      (dfi_wb_rd_gran),
    .wbf_rd_data         (wbf_rd_data),
    .wbf_rd_strb         (wbf_rd_strb),
    .dfi_wrdata_en_ph0   (dfi_wrdata_en_ph0),
    .dfi_wrdata_ph0      (dfi_wrdata_ph0),
    .dfi_wrdata_mask_ph0 (dfi_wrdata_mask_ph0),
    .dfi_wrdata_en_ph1   (dfi_wrdata_en_ph1),
    .dfi_wrdata_ph1      (dfi_wrdata_ph1),
    .dfi_wrdata_mask_ph1 (dfi_wrdata_mask_ph1),
    .dfi_rddata_en_ph0   (dfi_rddata_en_ph0),
    .dfi_rddata_en_ph1   (dfi_rddata_en_ph1),
    .dfi_rddata_valid_ph0(dfi_rddata_valid_ph0),
    .dfi_rddata_ph0      (dfi_rddata_ph0),
    .dfi_rddata_valid_ph1(dfi_rddata_valid_ph1),
    .dfi_rddata_ph1      (dfi_rddata_ph1),
    .ch_rdata_valid      (ch_rdata_valid),
    .ch_rdata_port       (ch_rdata_port),
    .ch_rdata_slot       (ch_rdata_slot),
    .ch_rdata_data       (ch_rdata_data),
    .ch_mrr_valid        (ch_mrr_valid),
    .ch_mrr_data         (ch_mrr_data),
    .dfi_inflight        (dfi_inflight),
    .dfi_phyupd_req      (dfi_phyupd_req),
    .dfi_phyupd_ack      (dfi_phyupd_ack),
    .dfi_upd_req         (dfi_upd_req),
    .arb_upd_gnt         (arb_upd_gnt),
    .pwr_lowpower        (pwr_lowpower),
    .upd_timeout         (dfi_upd_timeout)
  );

endmodule
