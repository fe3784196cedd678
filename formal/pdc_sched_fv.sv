// Formal wrapper of admission, the command queues and the scheduler, for the progress proof
module pdc_sched_fv #(
    parameter int RDQ_DEPTH = 4,
    parameter int RDQ_CRIT  = 1,
    parameter int WRQ_DEPTH = 4,
    parameter int PORTS     = 2,
    parameter int FREE_LAT  = 4,
    parameter int AGE_LEAD  = 27,
    parameter int AGE_CAP   = 32
) (
    input logic               clk,
    input logic               rst_n,
    input logic [        3:0] qos_over,
    input logic [  PORTS-1:0] rd_valid,
    input logic [4*PORTS-1:0] rd_addr,
    input logic [2*PORTS-1:0] rd_urg,
    input logic [  PORTS-1:0] wr_valid,
    input logic [4*PORTS-1:0] wr_addr,
    input logic [2*PORTS-1:0] wr_urg,
    input logic [  PORTS-1:0] wr_full,
    input logic [WRQ_DEPTH-1:0] wbf_free
);

`include "pdc_params.vh"
`include "pdc_regmap.vh"

  localparam int N = RDQ_DEPTH;
  localparam int M = WRQ_DEPTH;
  localparam int RI = (N > 1) ? $clog2(N) : 1;
  localparam int WI = (M > 1) ? $clog2(M) : 1;

  // Small timing set in nCK, so that the age cap fits the proof depth. Refresh is on, per bank,
  // with a short interval so that REFpb and its catching up fall inside the depth too.
  // LEAD follows the rule of the specification for this set: no sequence (S = 0), R = 2 + 1,
  // Q = 8 entries, C = 2 + 1 and no display traffic (d = 0), which gives 27.
  logic [PDC_TV_W-1:0] tim;
  logic [PDC_CFG_W-1:0] cfg;

  always_comb begin
    tim = '0;
    tim[PDC_TV_TRCD_MSB:PDC_TV_TRCD_LSB]         = 8'd2;
    tim[PDC_TV_TRPPB_MSB:PDC_TV_TRPPB_LSB]       = 8'd1;
    tim[PDC_TV_TRPAB_MSB:PDC_TV_TRPAB_LSB]       = 8'd2;
    tim[PDC_TV_TRAS_MSB:PDC_TV_TRAS_LSB]         = 8'd2;
    tim[PDC_TV_TRC_MSB:PDC_TV_TRC_LSB]           = 8'd4;
    tim[PDC_TV_TRRD_MSB:PDC_TV_TRRD_LSB]         = 8'd2;
    tim[PDC_TV_TFAW_MSB:PDC_TV_TFAW_LSB]         = 8'd4;
    tim[PDC_TV_TAAD_MSB:PDC_TV_TAAD_LSB]         = 8'd2;
    tim[PDC_TV_TCCDS_MSB:PDC_TV_TCCDS_LSB]       = 8'd2;
    tim[PDC_TV_TCCDL_MSB:PDC_TV_TCCDL_LSB]       = 8'd2;
    tim[PDC_TV_TCCDMW_MSB:PDC_TV_TCCDMW_LSB]     = 8'd4;
    tim[PDC_TV_TRTP_MSB:PDC_TV_TRTP_LSB]         = 8'd1;
    tim[PDC_TV_TWTRS_MSB:PDC_TV_TWTRS_LSB]       = 8'd2;
    tim[PDC_TV_TWTRL_MSB:PDC_TV_TWTRL_LSB]       = 8'd2;
    tim[PDC_TV_TRTW_MSB:PDC_TV_TRTW_LSB]         = 8'd2;
    tim[PDC_TV_TWRPRE_MSB:PDC_TV_TWRPRE_LSB]     = 8'd1;
    tim[PDC_TV_RLPH_MSB:PDC_TV_RLPH_LSB]         = 8'd4;
    tim[PDC_TV_WLPH_MSB:PDC_TV_WLPH_LSB]         = 8'd2;
    tim[PDC_TV_TPBR2PBR_MSB:PDC_TV_TPBR2PBR_LSB] = 8'd2;
    tim[PDC_TV_TPBR2ACT_MSB:PDC_TV_TPBR2ACT_LSB] = 8'd2;
    tim[PDC_TV_TRFCPB_MSB:PDC_TV_TRFCPB_LSB]     = 16'd4;
    tim[PDC_TV_TRFCAB_MSB:PDC_TV_TRFCAB_LSB]     = 16'd4;
    tim[PDC_TV_TMRW_MSB:PDC_TV_TMRW_LSB]         = 8'd4;
    tim[PDC_TV_TMRD_MSB:PDC_TV_TMRD_LSB]         = 8'd4;
    tim[PDC_TV_TMRR_MSB:PDC_TV_TMRR_LSB]         = 8'd4;
    tim[PDC_TV_TMPC_MSB:PDC_TV_TMPC_LSB]         = 8'd4;
    tim[PDC_TV_TWCKS_MSB:PDC_TV_TWCKS_LSB]       = 8'd1;
    tim[PDC_TV_TXP_MSB:PDC_TV_TXP_LSB]           = 8'd4;
    tim[PDC_TV_TCKE_MSB:PDC_TV_TCKE_LSB]         = 8'd4;
    tim[PDC_TV_TSR_MSB:PDC_TV_TSR_LSB]           = 8'd8;
    tim[PDC_TV_TXSR_MSB:PDC_TV_TXSR_LSB]         = 16'd20;
    tim[PDC_TV_TXDSM_MSB:PDC_TV_TXDSM_LSB]       = 16'd100;
    tim[PDC_TV_TREFIPB_MSB:PDC_TV_TREFIPB_LSB]   = 16'd16;
    tim[PDC_TV_TZQLAT_MSB:PDC_TV_TZQLAT_LSB]     = 8'd10;
    tim[PDC_TV_TZQCAL_MSB:PDC_TV_TZQCAL_LSB]     = 16'd200;
    tim[PDC_TV_TOSCRUN_MSB:PDC_TV_TOSCRUN_LSB]   = 16'd100;

    cfg = '0;
    cfg[PDC_CFG_SCHED_WM_WR_HI_MSB:PDC_CFG_SCHED_WM_WR_HI_LSB]             = 6'd3;
    cfg[PDC_CFG_SCHED_WM_WR_LO_MSB:PDC_CFG_SCHED_WM_WR_LO_LSB]             = 6'd1;
    cfg[PDC_CFG_SCHED_WM_RD_BATCH_MSB:PDC_CFG_SCHED_WM_RD_BATCH_LSB]       = 6'd1;
    cfg[PDC_CFG_SCHED_WM_WR_BATCH_MSB:PDC_CFG_SCHED_WM_WR_BATCH_LSB]       = 6'd1;
    cfg[PDC_CFG_SCHED_AGE_CAP_MSB:PDC_CFG_SCHED_AGE_CAP_LSB]               = 16'(AGE_CAP);
    cfg[PDC_CFG_SCHED_AGE_LEAD_MSB:PDC_CFG_SCHED_AGE_LEAD_LSB]             = 16'(AGE_LEAD);
    cfg[PDC_CFG_SCHED_PAGE_POLICY_MSB:PDC_CFG_SCHED_PAGE_POLICY_LSB]       = 2'd0;
    cfg[PDC_CFG_SCHED_PAGE_ADAPT_MIN_MSB:PDC_CFG_SCHED_PAGE_ADAPT_MIN_LSB] = 8'd4;
    cfg[PDC_CFG_SCHED_PAGE_ADAPT_MAX_MSB:PDC_CFG_SCHED_PAGE_ADAPT_MAX_LSB] = 8'd16;
    cfg[PDC_CFG_SCHED_PAGE_ADAPT_STEP_MSB:PDC_CFG_SCHED_PAGE_ADAPT_STEP_LSB] = 4'd4;
    cfg[PDC_CFG_QOS_ADMIT_AGE_AGE_MSB:PDC_CFG_QOS_ADMIT_AGE_AGE_LSB]       = 16'd16;
    cfg[PDC_CFG_REF_CTRL_EN_LSB]                                           = 1'b1;
    cfg[PDC_CFG_REF_CTRL_PB_EN_LSB]                                        = 1'b1;
    cfg[PDC_CFG_REF_CTRL_POSTPONE_MSB:PDC_CFG_REF_CTRL_POSTPONE_LSB]       = 8'd8;
    cfg[PDC_CFG_REF_CTRL_PULLIN_MSB:PDC_CFG_REF_CTRL_PULLIN_LSB]           = 8'd4;
    cfg[PDC_CFG_REF_CTRL_AB_THRESH_MSB:PDC_CFG_REF_CTRL_AB_THRESH_LSB]     = 8'd12;
    cfg[PDC_CFG_REF_CTRL2_URGENT_MSB:PDC_CFG_REF_CTRL2_URGENT_LSB]         = 8'd6;
    cfg[PDC_CFG_REF_CTRL2_ALARM_CODE_MSB:PDC_CFG_REF_CTRL2_ALARM_CODE_LSB] = 3'd6;
    cfg[PDC_CFG_REF_CTRL2_SEQ_DEBT_MSB:PDC_CFG_REF_CTRL2_SEQ_DEBT_LSB]     = 8'd8;
  end

  // port requests
  logic [      3:0] ch_rd_valid;
  logic [      3:0] ch_rd_ready;
  logic [   4*4-1:0] ch_rd_bank;
  logic [  4*18-1:0] ch_rd_row;
  logic [   4*6-1:0] ch_rd_col;
  logic [   4*2-1:0] ch_rd_urg;
  logic [      3:0] ch_rd_disp;
  logic [      3:0] ch_rd_done;
  logic [      3:0] ch_wr_valid;
  logic [      3:0] ch_wr_ready;
  logic [   4*4-1:0] ch_wr_bank;
  logic [  4*18-1:0] ch_wr_row;
  logic [   4*6-1:0] ch_wr_col;
  logic [  4*32-1:0] ch_wr_strb;
  logic [   4*2-1:0] ch_wr_urg;
  logic [      3:0] ch_wr_done;

  // The address set is four bits: banks 0, 1, 8 and 9 (two bank groups), one row bit and one
  // column bit.
  always_comb begin
    ch_rd_valid = '0;
    ch_rd_bank  = '0;
    ch_rd_row   = '0;
    ch_rd_col   = '0;
    ch_rd_urg   = '0;
    ch_rd_disp  = '0;
    ch_wr_valid = '0;
    ch_wr_bank  = '0;
    ch_wr_row   = '0;
    ch_wr_col   = '0;
    ch_wr_strb  = '0;
    ch_wr_urg   = '0;
    for (int p = 0; p < PORTS; p++) begin
      ch_rd_valid[p]       = rd_valid[p];
      ch_rd_bank[p*4+:4]   = {rd_addr[p*4+1], 2'b00, rd_addr[p*4]};
      ch_rd_row[p*18]      = rd_addr[p*4+2];
      ch_rd_col[p*6]       = rd_addr[p*4+3];
      ch_rd_urg[p*2+:2]    = rd_urg[p*2+:2];
      ch_wr_valid[p]       = wr_valid[p];
      ch_wr_bank[p*4+:4]   = {wr_addr[p*4+1], 2'b00, wr_addr[p*4]};
      ch_wr_row[p*18]      = wr_addr[p*4+2];
      ch_wr_col[p*6]       = wr_addr[p*4+3];
      ch_wr_strb[p*32+:32] = wr_full[p] ? 32'hffff_ffff : 32'h0000_ffff;
      ch_wr_urg[p*2+:2]    = wr_urg[p*2+:2];
    end
  end

  // scheduler to the queues
  logic                 sch_act_valid;
  logic [          3:0] sch_act_bank;
  logic [         17:0] sch_act_row;
  logic                 sch_pre_valid;
  logic [          3:0] sch_pre_bank;
  logic                 sch_pre_all;
  logic [        N-1:0] sch_rd_issue;
  logic [        M-1:0] sch_wr_issue;

  // between admission and the queues
  logic                 rdq_alloc_vld;
  logic                 rdq_alloc_norm;
  logic [       RI-1:0] rdq_alloc_idx;
  logic                 adm_rd_take_s0;
  logic                 wrq_alloc_vld;
  logic [       WI-1:0] wrq_alloc_idx;
  logic                 adm_wr_take_s0;
  logic                 adm_rd_valid_s1;
  logic [          3:0] adm_rd_bank_s1;
  logic [         17:0] adm_rd_row_s1;
  logic [          5:0] adm_rd_col_s1;
  logic                 adm_wr_valid_s1;
  logic [          3:0] adm_wr_bank_s1;
  logic [         17:0] adm_wr_row_s1;
  logic [          5:0] adm_wr_col_s1;
  logic [        N-1:0] rdq_lkp_wr_s2;
  logic [        M-1:0] wrq_lkp_rd_s2;
  logic                 wrq_lkp_rd_full_s2;
  logic [        M-1:0] wrq_lkp_wr_s2;
  logic                 adm_rd_valid_s2;
  logic                 adm_rd_release_s2;
  logic [       RI-1:0] adm_rd_idx_s2;
  logic [          3:0] adm_rd_bank_s2;
  logic [         17:0] adm_rd_row_s2;
  logic [          5:0] adm_rd_col_s2;
  logic [          6:0] adm_rd_tag_s2;
  logic [          1:0] adm_rd_urg_s2;
  logic                 adm_rd_disp_s2;
  logic [         15:0] adm_rd_age_s2;
  logic                 adm_rd_dep_vld_s2;
  logic [       WI-1:0] adm_rd_dep_idx_s2;
  logic                 adm_wr_valid_s2;
  logic [       WI-1:0] adm_wr_idx_s2;
  logic [          3:0] adm_wr_bank_s2;
  logic [         17:0] adm_wr_row_s2;
  logic [          5:0] adm_wr_col_s2;
  logic [          1:0] adm_wr_urg_s2;
  logic                 adm_wr_full_s2;
  logic [         15:0] adm_wr_age_s2;
  logic [        N-1:0] adm_wr_dep_rd_s2;
  logic                 adm_wr_dep_vld_s2;
  logic [       WI-1:0] adm_wr_dep_idx_s2;
  logic                 adm_flush_valid_s2;
  logic [       WI-1:0] adm_flush_idx_s2;
  logic                 adm_wb_we;
  logic [       WI-1:0] adm_wb_idx;
  logic [        255:0] adm_wb_data;
  logic [         31:0] adm_wb_strb;
  logic                 adm_fwd_valid;
  logic [       WI-1:0] adm_fwd_idx;
  logic [          6:0] adm_fwd_tag;
  logic                 adm_pending;

  // queue state seen by the scheduler
  logic [        N-1:0] rdq_vld;
  logic [        N-1:0] rdq_dep_clr;
  logic [      N*4-1:0] rdq_bank;
  logic [     N*18-1:0] rdq_row;
  logic [      N*6-1:0] rdq_col;
  logic [      N*7-1:0] rdq_tag;
  logic [        N-1:0] rdq_hit;
  logic [        N-1:0] rdq_crit;
  logic [        N-1:0] rdq_prom;
  logic [      N*2-1:0] rdq_urg;
  logic [      N*N-1:0] rdq_older;
  logic [$clog2(N+1)-1:0] rdq_count;
  logic [        M-1:0] wrq_vld;
  logic [        M-1:0] wrq_dep_clr;
  logic [      M*4-1:0] wrq_bank;
  logic [     M*18-1:0] wrq_row;
  logic [      M*6-1:0] wrq_col;
  logic [        M-1:0] wrq_hit;
  logic [        M-1:0] wrq_prom;
  logic [      M*2-1:0] wrq_urg;
  logic [        M-1:0] wrq_full;
  logic [        M-1:0] wrq_flush;
  logic [      M*M-1:0] wrq_older;
  logic [$clog2(M+1)-1:0] wrq_count;

  pdc_admit #(
      .RDQ_DEPTH(N),
      .WRQ_DEPTH(M)
  ) u_admit (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg               (cfg),
      .ch_init_done      (1'b1),
      .qos_over          (qos_over),
      .wbf_fwd_afull     (4'b0000),
      .ch_rd_valid       (ch_rd_valid),
      .ch_rd_ready       (ch_rd_ready),
      .ch_rd_bank        (ch_rd_bank),
      .ch_rd_row         (ch_rd_row),
      .ch_rd_col         (ch_rd_col),
      .ch_rd_slot        ('0),
      .ch_rd_urg         (ch_rd_urg),
      .ch_rd_disp        (ch_rd_disp),
      .ch_rd_done        (ch_rd_done),
      .ch_wr_valid       (ch_wr_valid),
      .ch_wr_ready       (ch_wr_ready),
      .ch_wr_bank        (ch_wr_bank),
      .ch_wr_row         (ch_wr_row),
      .ch_wr_col         (ch_wr_col),
      .ch_wr_data        ('0),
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
      .adm_rd_col_s1     (adm_rd_col_s1),
      .adm_wr_valid_s1   (adm_wr_valid_s1),
      .adm_wr_bank_s1    (adm_wr_bank_s1),
      .adm_wr_row_s1     (adm_wr_row_s1),
      .adm_wr_col_s1     (adm_wr_col_s1),
      .rdq_lkp_wr_s2     (rdq_lkp_wr_s2),
      .wrq_lkp_rd_s2     (wrq_lkp_rd_s2),
      .wrq_lkp_rd_full_s2(wrq_lkp_rd_full_s2),
      .wrq_lkp_wr_s2     (wrq_lkp_wr_s2),
      .adm_rd_valid_s2   (adm_rd_valid_s2),
      .adm_rd_release_s2 (adm_rd_release_s2),
      .adm_rd_idx_s2     (adm_rd_idx_s2),
      .adm_rd_bank_s2    (adm_rd_bank_s2),
      .adm_rd_row_s2     (adm_rd_row_s2),
      .adm_rd_col_s2     (adm_rd_col_s2),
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
      .adm_wr_col_s2     (adm_wr_col_s2),
      .adm_wr_urg_s2     (adm_wr_urg_s2),
      .adm_wr_full_s2    (adm_wr_full_s2),
      .adm_wr_age_s2     (adm_wr_age_s2),
      .adm_wr_dep_rd_s2  (adm_wr_dep_rd_s2),
      .adm_wr_dep_vld_s2 (adm_wr_dep_vld_s2),
      .adm_wr_dep_idx_s2 (adm_wr_dep_idx_s2),
      .adm_flush_valid_s2(adm_flush_valid_s2),
      .adm_flush_idx_s2  (adm_flush_idx_s2),
      .adm_wb_we         (adm_wb_we),
      .adm_wb_idx        (adm_wb_idx),
      .adm_wb_data       (adm_wb_data),
      .adm_wb_strb       (adm_wb_strb),
      .adm_fwd_valid     (adm_fwd_valid),
      .adm_fwd_idx       (adm_fwd_idx),
      .adm_fwd_tag       (adm_fwd_tag),
      .sch_rd_issue      (sch_rd_issue),
      .sch_wr_issue      (sch_wr_issue)
  );

  pdc_rd_queue #(
      .RDQ_DEPTH(N),
      .RDQ_CRIT (RDQ_CRIT),
      .WRQ_DEPTH(M)
  ) u_rd_queue (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg              (cfg),
      .wake_lat         ('0),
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
      .adm_wr_col_s1    (adm_wr_col_s1),
      .rdq_lkp_wr_s2    (rdq_lkp_wr_s2),
      .adm_rd_valid_s2  (adm_rd_valid_s2),
      .adm_rd_release_s2(adm_rd_release_s2),
      .adm_rd_idx_s2    (adm_rd_idx_s2),
      .adm_rd_bank_s2   (adm_rd_bank_s2),
      .adm_rd_row_s2    (adm_rd_row_s2),
      .adm_rd_col_s2    (adm_rd_col_s2),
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
      .rdq_col          (rdq_col),
      .rdq_tag          (rdq_tag),
      .rdq_hit          (rdq_hit),
      .rdq_crit         (rdq_crit),
      .rdq_prom         (rdq_prom),
      .rdq_urg          (rdq_urg),
      .rdq_older        (rdq_older),
      .rdq_count        (rdq_count)
  );

  pdc_wr_queue #(
      .RDQ_DEPTH(N),
      .WRQ_DEPTH(M)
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
      .adm_rd_col_s1     (adm_rd_col_s1),
      .adm_wr_valid_s1   (adm_wr_valid_s1),
      .adm_wr_bank_s1    (adm_wr_bank_s1),
      .adm_wr_row_s1     (adm_wr_row_s1),
      .adm_wr_col_s1     (adm_wr_col_s1),
      .wrq_lkp_rd_s2     (wrq_lkp_rd_s2),
      .wrq_lkp_rd_full_s2(wrq_lkp_rd_full_s2),
      .wrq_lkp_wr_s2     (wrq_lkp_wr_s2),
      .adm_wr_valid_s2   (adm_wr_valid_s2),
      .adm_wr_idx_s2     (adm_wr_idx_s2),
      .adm_wr_bank_s2    (adm_wr_bank_s2),
      .adm_wr_row_s2     (adm_wr_row_s2),
      .adm_wr_col_s2     (adm_wr_col_s2),
      .adm_wr_urg_s2     (adm_wr_urg_s2),
      .adm_wr_full_s2    (adm_wr_full_s2),
      .adm_wr_age_s2     (adm_wr_age_s2),
      .adm_wr_dep_rd_s2  (adm_wr_dep_rd_s2),
      .adm_wr_dep_vld_s2 (adm_wr_dep_vld_s2),
      .adm_wr_dep_idx_s2 (adm_wr_dep_idx_s2),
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
      .wrq_col           (wrq_col),
      .wrq_hit           (wrq_hit),
      .wrq_prom          (wrq_prom),
      .wrq_urg           (wrq_urg),
      .wrq_full          (wrq_full),
      .wrq_flush         (wrq_flush),
      .wrq_older         (wrq_older),
      .wrq_count         (wrq_count)
  );

  pdc_sched #(
      .RDQ_DEPTH(N),
      .WRQ_DEPTH(M)
  ) u_sched (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg              (cfg),
      .tim              (tim),
      .ch_init_done     (1'b1),
      .own_traffic      (1'b1),
      .own_refresh      (1'b1),
      .dfi_inflight     (1'b0),
      .pwr_clk_stop     (1'b0),
      .dram_reset_n     (1'b1),
      .rdq_vld          (rdq_vld),
      .rdq_dep_clr      (rdq_dep_clr),
      .rdq_bank         (rdq_bank),
      .rdq_row          (rdq_row),
      .rdq_col          (rdq_col),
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
      .wrq_col          (wrq_col),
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
      .sch_cmd_valid_ph0(),
      .sch_cmd_op_ph0   (),
      .sch_cmd_bank_ph0 (),
      .sch_cmd_row_ph0  (),
      .sch_cmd_col_ph0  (),
      .sch_cmd_ap_ph0   (),
      .sch_cmd_tag_ph0  (),
      .sch_cmd_widx_ph0 (),
      .sch_cmd_valid_ph1(),
      .sch_cmd_op_ph1   (),
      .sch_cmd_bank_ph1 (),
      .sch_cmd_row_ph1  (),
      .sch_cmd_col_ph1  (),
      .sch_cmd_ap_ph1   (),
      .sch_cmd_tag_ph1  (),
      .sch_cmd_widx_ph1 (),
      .seq_cmd_valid    (1'b0),
      .seq_cmd_op       ('0),
      .seq_cmd_bank     ('0),
      .seq_cmd_arg      ('0),
      .seq_cmd_ap       (1'b0),
      .seq_cmd_tag      ('0),
      .seq_cmd_ready    (),
      .ch_mr4_valid     (1'b0),
      .ch_mr4_code      ('0),
      .ref_seq_ok       (),
      .ref_due          (),
      .ref_overflow     (),
      .mr4_alarm        (),
      .sched_idle       (),
      .sch_pipe_busy    (),
      .sch_pwr_state    (),
      .sch_wck_on       (),
      .sch_banks_idle   ()
  );

  pdc_sched_fv_chk #(
      .RDQ_DEPTH(N),
      .WRQ_DEPTH(M),
      .COUNT_W  (16)
  ) u_chk (
      .clk         (clk),
      .rst_n       (rst_n),
      .stall       (1'b0),
      .bound       (16'(AGE_CAP)),
      .rdq_vld     (rdq_vld),
      .wrq_vld     (wrq_vld),
      .sch_rd_issue(sch_rd_issue),
      .sch_wr_issue(sch_wr_issue)
  );

  // reset in the first cycle only
  logic first_q = 1'b1;

  always_ff @(posedge clk) first_q <= 1'b0;

  always_comb begin
    assume (rst_n == !first_q);
  end

  // The write buffer frees a write at the latest FREE_LAT cycles after its WR.
  logic [M-1:0]      free_due_q;
  logic [M-1:0][2:0] free_wait_q;

  always_ff @(posedge clk) begin
    if (!rst_n) free_due_q <= '0;
    else free_due_q <= (free_due_q & ~wbf_free) | sch_wr_issue;
    for (int w = 0; w < M; w++) begin
      if (!rst_n || !free_due_q[w] || wbf_free[w]) free_wait_q[w] <= '0;
      else free_wait_q[w] <= free_wait_q[w] + 1'b1;
    end
  end

  always_comb begin
    assume ((wbf_free & ~free_due_q) == '0);
    for (int w = 0; w < M; w++) begin
      assume (free_wait_q[w] < FREE_LAT);
    end
  end

  // every queued entry sends its column command within AGE_CAP cycles
  always_comb begin
    if (rst_n) begin
      assert (u_chk.ok_rd_wait);
      assert (u_chk.ok_wr_wait);
    end
  end

endmodule
