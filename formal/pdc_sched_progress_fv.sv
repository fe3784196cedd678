// Formal wrapper of the scheduler cut from its timing engine and refresh, for the oldest entry
module pdc_sched_progress_fv #(
    parameter int RDQ_DEPTH = 4,
    parameter int RDQ_CRIT  = 1,
    parameter int WRQ_DEPTH = 4,
    parameter int PORTS     = 1,
    parameter int ADDR_W    = 3,
    parameter int FREE_LAT  = 4,
    parameter int AGE_LEAD  = 172,
    parameter int AGE_CAP   = 177,
    parameter int REF_GAP   = 64,
    parameter int HOLD_W    = 5,
    parameter int AGE_W     = 4,
    parameter int COL_BOUND = 40,
    parameter int TURN_BOUND = 40,
    parameter int HIT_BOUND = 16
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic [              3:0] qos_over,
    input logic [        PORTS-1:0] rd_valid,
    input logic [ ADDR_W*PORTS-1:0] rd_addr,
    input logic [      2*PORTS-1:0] rd_gmask,
    input logic [      2*PORTS-1:0] rd_urg,
    input logic [        PORTS-1:0] wr_valid,
    input logic [ ADDR_W*PORTS-1:0] wr_addr,
    input logic [      2*PORTS-1:0] wr_gmask,
    input logic [      2*PORTS-1:0] wr_urg,
    input logic [      2*PORTS-1:0] wr_full,
    input logic [    WRQ_DEPTH-1:0] wbf_free
);

`include "pdc_params.vh"
`include "pdc_regmap.vh"
`include "pdc_dfi.vh"
`include "pdc_sched_kinds.vh"

  localparam int N = RDQ_DEPTH;
  localparam int M = WRQ_DEPTH;
  localparam int RI = (N > 1) ? $clog2(N) : 1;
  localparam int WI = (M > 1) ? $clog2(M) : 1;
  localparam int NB = PDC_NUM_BANKS;
  localparam int COUNT_W = 8;

  // timing set and configuration of the progress wrapper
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

  // scheduler to the queues
  logic                 sch_act_valid;
  logic [          3:0] sch_act_bank;
  logic [         17:0] sch_act_row;
  logic                 sch_pre_valid;
  logic [          3:0] sch_pre_bank;
  logic                 sch_pre_all;
  logic [        N-1:0] sch_rd_issue;
  logic [        M-1:0] sch_wr_issue;

  logic             ch_init_done;
  logic             wbf_fwd_afull;
  logic [PORTS-1:0] rd_disp;

  assign ch_init_done  = 1'b1;
  assign wbf_fwd_afull = 1'b0;
  assign rd_disp       = '0;

`include "pdc_fv_queues.svh"

  // every request names at least one granule of its line
  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      assume (!rd_valid[p] || (rd_gmask[p*2+:2] != '0));
      assume (!wr_valid[p] || (wr_gmask[p*2+:2] != '0));
    end
  end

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
      .gseq_clk_chg     (1'b0),
      .dfi_inflight     (1'b0),
      .pwr_clk_stop     (1'b0),
      .dram_reset_n     (1'b1),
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
      .ref_hurry        (1'b0),
      .ref_seq_ok       (),
      .ref_due          (),
      .ref_list_room    (),
      .ref_overflow     (),
      .mr4_alarm        (),
      .sched_idle       (),
      .sch_pipe_busy    (),
      .sch_pwr_state    (),
      .sch_wck_on       (),
      .sch_banks_idle   (),
      .sch_drop_total   ()
  );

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

  // Engine outputs are cut in the script. The engine's own checker watches the granted commands
  // and the bank state, and what its proof asserts is assumed here.
  pdc_bank_timing_chk #(
      .HOLD_W(HOLD_W),
      .AGE_W (AGE_W)
  ) u_engine (
      .clk           (clk),
      .rst_n         (rst_n),
      .tim           (tim),
      .pwr_clk_stop  (1'b0),
      .device_reset  (1'b0),
      .cmd_valid_ph0 (u_sched.iss_grant_valid_ph0),
      .cmd_op_ph0    (u_sched.iss_grant_op_ph0),
      .cmd_bank_ph0  (u_sched.iss_grant_bank_ph0),
      .cmd_row_ph0   (u_sched.iss_grant_row_ph0),
      .cmd_pair_ph0  (u_sched.iss_grant_pair_ph0),
      .cmd_valid_ph1 (u_sched.iss_grant_valid_ph1),
      .cmd_op_ph1    (u_sched.iss_grant_op_ph1),
      .cmd_bank_ph1  (u_sched.iss_grant_bank_ph1),
      .cmd_row_ph1   (u_sched.iss_grant_row_ph1),
      .cmd_pair_ph1  (u_sched.iss_grant_pair_ph1),
      .bt_open       (u_sched.bt_open),
      .bt_pwr_state  (u_sched.bt_pwr_state),
      .bt_wck_on     (u_sched.bt_wck_on),
      .bt_rd_cnd     (u_sched.bt_rd_cnd),
      .bt_wr_cnd     (u_sched.bt_wr_cnd),
      .bt_act_cnd    (u_sched.bt_act_cnd),
      .bt_act_cnd_ph0(u_sched.bt_act_cnd_ph0),
      .bt_rd_cnd_ph0 (u_sched.bt_rd_cnd_ph0),
      .bt_pre_rdy    (u_sched.bt_pre_rdy),
      .bt_pre_rdy_ph0(u_sched.bt_pre_rdy_ph0),
      .bt_act_ph0    (u_sched.bt_act_ph0),
      .bt_act_ph1    (u_sched.bt_act_ph1),
      .bt_pre_ph0    (u_sched.bt_pre_ph0),
      .bt_pre_ph1    (u_sched.bt_pre_ph1),
      .bt_ref_ph0    (u_sched.bt_ref_ph0),
      .bt_ref_ph1    (u_sched.bt_ref_ph1),
      .bt_rd_ph0     (u_sched.bt_rd_ph0),
      .bt_rd_ph1     (u_sched.bt_rd_ph1),
      .bt_wr_ph0     (u_sched.bt_wr_ph0),
      .bt_wr_ph1     (u_sched.bt_wr_ph1),
      .bt_mwr_ph0    (u_sched.bt_mwr_ph0),
      .bt_mwr_ph1    (u_sched.bt_mwr_ph1),
      .bt_op_ph0     (u_sched.bt_op_ph0),
      .bt_op_ph1     (u_sched.bt_op_ph1),
      .bt_wck_ph0    (u_sched.bt_wck_ph0),
      .bt_wck_ph1    (u_sched.bt_wck_ph1)
  );

  always_comb begin
    if (rst_n) begin
      assume (u_engine.ok_act);
      assume (u_engine.ok_pre);
      assume (u_engine.ok_ref);
      assume (u_engine.ok_rd);
      assume (u_engine.ok_wr);
      assume (u_engine.ok_mwr);
      assume (u_engine.ok_refab);
      assume (u_engine.ok_preab);
      assume (u_engine.ok_cas);
      assume (u_engine.ok_wck);
      assume (u_engine.wait_act);
      assume (u_engine.wait_pre);
      assume (u_engine.wait_ref);
      assume (u_engine.wait_rd);
      assume (u_engine.wait_wr);
      assume (u_engine.wait_mwr);
      assume (u_engine.wait_refab);
      assume (u_engine.wait_preab);
      assume (u_engine.wait_cas);
      assume (u_engine.wait_wck);
    end
  end

  // The readiness ahead, for the pick and for candidacy, is held to the same bounds as the
  // readiness of the issue stage. The engine proof does not cover it yet.
  logic [NB-1:0] ahead_act, ahead_pre, ahead_ref, ahead_col;
  logic          ahead_wck, ahead_cas, ahead_preab, ahead_refab;

  always_comb begin
    for (int b = 0; b < NB; b++) begin
      ahead_act[b] = u_engine.watch_traffic && !u_engine.open_before[b] &&
                     (32'(u_engine.age_act_q[b]) >= 32'(u_engine.bound_act[0]));
      ahead_ref[b] = u_engine.watch_traffic && !u_engine.open_before[b] &&
                     (32'(u_engine.age_ref_q[b]) >= 32'(u_engine.bound_ref[0]));
      ahead_pre[b] = u_engine.watch_traffic &&
                     (32'(u_engine.age_pre_q[b]) >= 32'(u_engine.bound_pre[0]));
      ahead_col[b] = u_engine.watch_traffic && u_engine.open_before[b] &&
                     (32'(u_engine.age_rd_q[b]) >= 32'(u_engine.bound_mwr[0]));
    end
    ahead_wck = u_engine.live_q && u_engine.settled_q && u_engine.wck_before &&
                (32'(u_engine.age_wck_q) >= 32'(u_engine.bound_wck[0]));
    ahead_cas = u_engine.watch && (32'(u_engine.age_cas_q) >= 32'(u_engine.bound_cas[0]));
    ahead_preab = u_engine.watch_traffic &&
                  (32'(u_engine.age_preab_q) >= 32'(u_engine.bound_preab[0]));
    ahead_refab = u_engine.watch_traffic && (u_engine.open_before == '0) &&
                  (32'(u_engine.age_refab_q) >= 32'(u_engine.bound_refab[0]));
    if (rst_n) begin
      assume ((ahead_act & ~u_sched.bt_act_cnd) == '0);
      assume ((ahead_act & ~u_sched.bt_act_cnd_ph0) == '0);
      assume ((ahead_pre & ~u_sched.bt_pre_cnd) == '0);
      assume ((ahead_pre & ~u_sched.bt_pre_cnd_ph0) == '0);
      assume ((ahead_pre & ~u_sched.bt_pre_rdy) == '0);
      assume ((ahead_pre & ~u_sched.bt_pre_rdy_ph0) == '0);
      assume ((ahead_ref & ~u_sched.bt_ref_rdy) == '0);
      assume ((ahead_ref & ~u_sched.bt_ref_rdy_ph0) == '0);
      assume ((ahead_col & ~u_sched.bt_rd_cnd) == '0);
      assume ((ahead_col & ~u_sched.bt_rd_cnd_ph0) == '0);
      assume ((ahead_col & ~u_sched.bt_wr_cnd) == '0);
      assume ((ahead_col & ~u_sched.bt_wr_cnd_ph0) == '0);
      assume ((ahead_col & ~u_sched.bt_mwr_cnd) == '0);
      assume ((ahead_col & ~u_sched.bt_mwr_cnd_ph0) == '0);
      assume (!ahead_wck || (u_sched.bt_wck_cnd && u_sched.bt_wck_cnd_ph0));
      assume (!ahead_cas || (u_sched.bt_op_rdy[PDC_OP_CAS] && u_sched.bt_op_rdy_ph0[PDC_OP_CAS]));
      assume (!ahead_preab ||
              (u_sched.bt_op_rdy[PDC_OP_PREAB] && u_sched.bt_op_rdy_ph0[PDC_OP_PREAB]));
      assume (!ahead_refab ||
              (u_sched.bt_op_rdy[PDC_OP_REFAB] && u_sched.bt_op_rdy_ph0[PDC_OP_REFAB]));
    end
  end

  // State rules of the engine, which its checker asserts in simulation. Column and WCK
  // readiness need an open bank and a running WCK, row readiness a closed bank, and phase 0
  // readiness implies phase 1.
  logic [NB-1:0] col_any, row_any, col_ahead, row_ahead;
  logic          wck_any;

  always_comb begin
    col_any = u_sched.bt_rd_cnd | u_sched.bt_rd_cnd_ph0 | u_sched.bt_wr_cnd |
              u_sched.bt_wr_cnd_ph0 | u_sched.bt_mwr_cnd | u_sched.bt_mwr_cnd_ph0 |
              u_sched.bt_rdap_cnd | u_sched.bt_rdap_cnd_ph0 | u_sched.bt_wrap_cnd |
              u_sched.bt_wrap_cnd_ph0 | u_sched.bt_rdap_two_cnd | u_sched.bt_rdap_two_cnd_ph0 |
              u_sched.bt_wrap_two_cnd | u_sched.bt_wrap_two_cnd_ph0 | u_sched.bt_rd_ph0 |
              u_sched.bt_rd_ph1 | u_sched.bt_wr_ph0 | u_sched.bt_wr_ph1 | u_sched.bt_mwr_ph0 |
              u_sched.bt_mwr_ph1 | u_sched.bt_rdap_ph0 | u_sched.bt_rdap_ph1 |
              u_sched.bt_wrap_ph0 | u_sched.bt_wrap_ph1;
    row_any = u_sched.bt_act_cnd | u_sched.bt_act_cnd_ph0 | u_sched.bt_act_ph0 |
              u_sched.bt_act_ph1 | u_sched.bt_ref_rdy | u_sched.bt_ref_rdy_ph0 |
              u_sched.bt_ref_ph0 | u_sched.bt_ref_ph1;
    col_ahead = u_sched.bt_rd_cnd | u_sched.bt_rd_cnd_ph0 | u_sched.bt_wr_cnd |
                u_sched.bt_wr_cnd_ph0 | u_sched.bt_mwr_cnd | u_sched.bt_mwr_cnd_ph0;
    row_ahead = u_sched.bt_act_cnd | u_sched.bt_act_cnd_ph0 | u_sched.bt_ref_rdy |
                u_sched.bt_ref_rdy_ph0;
    wck_any = u_sched.bt_wck_cnd | u_sched.bt_wck_cnd_ph0 | u_sched.bt_wck_ph0 |
              u_sched.bt_wck_ph1;
    if (rst_n && u_engine.live_q) begin
      assume ((col_any & ~u_engine.open_before) == '0);
      assume ((row_any & u_engine.open_before) == '0);
      assume ((col_ahead & ~u_sched.bt_open) == '0);
      assume ((row_ahead & u_sched.bt_open) == '0);
      assume (!wck_any || u_engine.wck_before);
      assume ((u_sched.bt_rd_ph0 & ~u_sched.bt_rd_ph1) == '0);
      assume ((u_sched.bt_wr_ph0 & ~u_sched.bt_wr_ph1) == '0);
      assume ((u_sched.bt_act_ph0 & ~u_sched.bt_act_ph1) == '0);
      assume ((u_sched.bt_act_cnd_ph0 & ~u_sched.bt_act_cnd) == '0);
      assume ((u_sched.bt_rd_cnd_ph0 & ~u_sched.bt_rd_cnd) == '0);
      assume ((u_sched.bt_wr_cnd_ph0 & ~u_sched.bt_wr_cnd) == '0);
      assume ((u_sched.bt_pre_rdy_ph0 & ~u_sched.bt_pre_rdy) == '0);
      assume ((u_sched.bt_pre_cnd_ph0 & ~u_sched.bt_pre_cnd) == '0);
      assume (!u_sched.bt_wck_cnd_ph0 || u_sched.bt_wck_cnd);
      assume (!u_sched.bt_wck_ph0 || u_sched.bt_wck_ph1);
    end
  end

  // Refresh is cut too. A request stays up, with its bank and urgency, until its refresh is
  // granted, and after each refresh none comes for REF_GAP cycles.
  logic [           6:0] ref_quiet_q;
  logic [PDC_BANK_W-1:0] ref_bank_q;
  logic                  ref_pb_q;
  logic                  ref_ab_q;
  logic                  ref_urgent_q;
  logic                  ref_sent;

  assign ref_sent = u_sched.iss_ref_pb_done_s2 || u_sched.iss_ref_ab_done_s2;

  always_ff @(posedge clk) begin
    if (!rst_n) ref_quiet_q <= '0;
    else if (ref_sent) ref_quiet_q <= 7'(REF_GAP);
    else if (ref_quiet_q != '0) ref_quiet_q <= ref_quiet_q - 1'b1;
    ref_bank_q   <= u_sched.ref_bank;
    ref_pb_q     <= rst_n && u_sched.ref_pb_want && !ref_sent;
    ref_ab_q     <= rst_n && u_sched.ref_ab_want && !ref_sent;
    ref_urgent_q <= rst_n && u_sched.ref_urgent && !ref_sent;
  end

  always_comb begin
    if (rst_n) begin
      assume (!u_sched.ref_pair);
      if (ref_quiet_q != '0) begin
        assume (!u_sched.ref_pb_want);
        assume (!u_sched.ref_ab_want);
      end
      if (ref_pb_q) begin
        assume (u_sched.ref_pb_want);
        assume (u_sched.ref_bank == ref_bank_q);
      end
      if (ref_ab_q) assume (u_sched.ref_ab_want);
      if (ref_urgent_q) assume (u_sched.ref_urgent);
      if (!u_sched.ref_pb_want && !u_sched.ref_ab_want) assume (!u_sched.ref_urgent);
    end
  end

  pdc_sched_progress_chk #(
      .RDQ_DEPTH(N),
      .WRQ_DEPTH(M),
      .COUNT_W  (COUNT_W)
  ) u_chk (
      .clk         (clk),
      .rst_n       (rst_n),
      .stall       (1'b0),
      .col_bound   (COUNT_W'(COL_BOUND)),
      .turn_bound  (COUNT_W'(TURN_BOUND)),
      .hit_bound   (COUNT_W'(HIT_BOUND)),
      .wck_on      (u_sched.bt_wck_on),
      .mode_wr     (u_sched.mode_wr_s2),
      .rdq_vld     (rdq_vld),
      .rdq_dep_clr (rdq_dep_clr),
      .rdq_prom    (rdq_prom),
      .rdq_older   (rdq_older),
      .rdq_hit     (rdq_hit),
      .wrq_vld     (wrq_vld),
      .wrq_dep_clr (wrq_dep_clr),
      .wrq_prom    (wrq_prom),
      .wrq_older   (wrq_older),
      .wrq_hit     (wrq_hit),
      .sch_rd_issue(sch_rd_issue),
      .sch_wr_issue(sch_wr_issue)
  );

  // Strengthening for the induction. Pending entries and their per-group register agree, only
  // the first entry of a queue counts, and the engine's ghost spacings stay within their loads.
  localparam int GROUPS = 1 << PDC_BG_W;

  logic [GROUPS-1:0] group_first;
  logic [GROUPS-1:0] group_two;

  always_comb begin
    group_first = '0;
    group_two = '0;
    for (int r = 0; r < N; r++) begin
      if (u_sched.sch_rd_first_q[r]) begin
        group_two[rdq_bank[r*4+2+:2]] = group_two[rdq_bank[r*4+2+:2]] |
                                        group_first[rdq_bank[r*4+2+:2]];
        group_first[rdq_bank[r*4+2+:2]] = 1'b1;
      end
    end
    for (int w = 0; w < M; w++) begin
      if (u_sched.sch_wr_first_q[w]) begin
        group_two[wrq_bank[w*4+2+:2]] = group_two[wrq_bank[w*4+2+:2]] |
                                        group_first[wrq_bank[w*4+2+:2]];
        group_first[wrq_bank[w*4+2+:2]] = 1'b1;
      end
    end
    if (rst_n) begin
      assert ((u_sched.gnt_col_rd_s2 & ~rdq_vld) == '0);
      assert ((u_sched.gnt_col_wr_s2 & ~wrq_vld) == '0);
      assert ($countones({u_sched.gnt_col_rd_s2, u_sched.gnt_col_wr_s2}) <= 1);
      assert ((u_sched.gnt_col_rd_s2 == '0) || (u_sched.gnt_col_kind_s2 == PDC_SCH_COL_RD));
      assert ((u_sched.gnt_col_wr_s2 == '0) || (u_sched.gnt_col_kind_s2 == PDC_SCH_COL_WR));
      for (int r = 0; r < N; r++) begin
        if (u_sched.gnt_col_rd_s2[r]) begin
          assert (u_sched.gnt_col_bank_s2 == rdq_bank[r*4+:4]);
          assert (u_sched.iss_col_bank_s2 == rdq_bank[r*4+:4]);
        end
      end
      for (int w = 0; w < M; w++) begin
        if (u_sched.gnt_col_wr_s2[w]) begin
          assert (u_sched.gnt_col_bank_s2 == wrq_bank[w*4+:4]);
          assert (u_sched.iss_col_bank_s2 == wrq_bank[w*4+:4]);
        end
      end
      for (int a = 0; a < N; a++) begin
        for (int b = 0; b < N; b++) begin
          if ((a != b) && rdq_vld[a] && rdq_vld[b]) begin
            assert (rdq_older[a*N+b] != rdq_older[b*N+a]);
            for (int c = 0; c < N; c++) begin
              if (rdq_vld[c] && rdq_older[a*N+b] && rdq_older[b*N+c]) assert (rdq_older[a*N+c]);
            end
          end
        end
      end
      for (int a = 0; a < M; a++) begin
        for (int b = 0; b < M; b++) begin
          if ((a != b) && wrq_vld[a] && wrq_vld[b]) begin
            assert (wrq_older[a*M+b] != wrq_older[b*M+a]);
            for (int c = 0; c < M; c++) begin
              if (wrq_vld[c] && wrq_older[a*M+b] && wrq_older[b*M+c]) assert (wrq_older[a*M+c]);
            end
          end
        end
      end
      assert ((u_sched.sch_rd_first_q & ~rdq_vld) == '0);
      assert ((u_sched.sch_wr_first_q & ~wrq_vld) == '0);
      assert (group_two == '0);
      assert (u_sched.pend_vld_q == group_first);
      for (int r = 0; r < N; r++) begin
        if (u_sched.sch_rd_first_q[r]) begin
          assert (rdq_gmask[r*2+:2] == 2'b11);
          assert (u_sched.pend_bank_q[rdq_bank[r*4+2+:2]] == rdq_bank[r*4+:4]);
          assert (!u_sched.mode_wr_s2);
        end
      end
      for (int w = 0; w < M; w++) begin
        if (u_sched.sch_wr_first_q[w]) begin
          assert (wrq_gmask[w*2+:2] == 2'b11);
          assert (u_sched.pend_bank_q[wrq_bank[w*4+2+:2]] == wrq_bank[w*4+:4]);
          assert (u_sched.mode_wr_s2);
        end
      end
      for (int r = 0; r < N; r++) begin
        assert ((u_chk.rd_hit_q[r] == '0) || rdq_vld[r]);
        assert (u_chk.rd_hit_q[r] <= u_chk.rd_col_q[r]);
        for (int o = 0; o < N; o++) begin
          if (o != r) assert ((u_chk.rd_col_q[r] == '0) || (u_chk.rd_col_q[o] == '0));
        end
      end
      for (int w = 0; w < M; w++) begin
        assert ((u_chk.wr_hit_q[w] == '0) || wrq_vld[w]);
        assert (u_chk.wr_hit_q[w] <= u_chk.wr_col_q[w]);
        for (int o = 0; o < M; o++) begin
          if (o != w) assert ((u_chk.wr_col_q[w] == '0) || (u_chk.wr_col_q[o] == '0));
        end
        if (u_chk.wr_col_q[w] != '0) assert (u_chk.rd_col_q == '0);
      end
      assert ((u_engine.hold_rfcab_q == '0) || (u_engine.hold_rfcab_q < u_engine.t_rfcab));
    end
  end

  // ghost state of the engine's checker that no run can leave, and the waits
  always_comb begin
    if (rst_n) begin
      assert (u_engine.hold_other_q == '0);
      assert (u_engine.settled_q);
      assert (!u_engine.live_q || (u_engine.tim_q == tim));
`ifdef PROGRESS_TURN
      assert (u_chk.ok_turn);
`elsif PROGRESS_HIT
      assert (u_chk.ok_hit);
`else
      assert (u_chk.ok_rd_col);
      assert (u_chk.ok_wr_col);
`endif
    end
  end

endmodule
