// Formal wrapper of admission, the command queues and the scheduler, for the progress proof
module pdc_sched_fv #(
    parameter int RDQ_DEPTH   = 4,
    parameter int RDQ_CRIT    = 1,
    parameter int WRQ_DEPTH   = 4,
    parameter int PORTS       = 2,
    parameter int ADDR_W      = 4,
    parameter int FREE_LAT    = 4,
    // The LEAD rule gives 172 for the timing set below, with S = 0, d = 0, Q = 8, R = 2 + 1,
    // W = 8 + 1 and C = ceil(8 / 2) + 9 + 2 + 1 + 4 = 20. CAP is LEAD + 5, so entries are
    // promoted at an age of 5, and ENTRY_LEAD is R + W + 2 * C.
    parameter int AGE_LEAD    = 172,
    parameter int AGE_CAP     = 177,
    parameter int ENTRY_LEAD  = 52,
    parameter int ENTRY_FIRST = 3,
    parameter int REACH_WAIT  = 1
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic [               3:0] qos_over,
    input logic [         PORTS-1:0] rd_valid,
    input logic [  ADDR_W*PORTS-1:0] rd_addr,
    input logic [       2*PORTS-1:0] rd_gmask,
    input logic [       2*PORTS-1:0] rd_urg,
    input logic [         PORTS-1:0] wr_valid,
    input logic [  ADDR_W*PORTS-1:0] wr_addr,
    input logic [       2*PORTS-1:0] wr_gmask,
    input logic [       2*PORTS-1:0] wr_urg,
    input logic [       2*PORTS-1:0] wr_full,
    input logic [     WRQ_DEPTH-1:0] wbf_free
);

`include "pdc_params.vh"
`include "pdc_regmap.vh"

  localparam int N = RDQ_DEPTH;
  localparam int M = WRQ_DEPTH;
  localparam int RI = (N > 1) ? $clog2(N) : 1;
  localparam int WI = (M > 1) ? $clog2(M) : 1;

  // The wait counters saturate, so eight bits hold the cap of 177. ADDR_W of 3 leaves banks 0
  // and 1 with one row and one line bit, and 4 adds banks 8 and 9.
  localparam int COUNT_W = 8;

  // Small timing set in nCK, so that the scheduler's own latencies dominate. Refresh is on, per
  // bank, with a short interval so that REFpb and its catching up fall inside the depth too.
  // ENTRY_LEAD is for an oldest promoted entry that waits for one entry of the other direction
  // and then its own. The scheduler does not keep to that (younger promoted hits of its own
  // queue go first), and with ENTRY_LEAD at 44 the lead task ends in a counterexample at step 49.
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

  assign wbf_fwd_afull = 1'b0;
  assign rd_disp       = '0;

  // Init is done from step 1, as after the init list of a channel, which runs with TREFIPB
  // already loaded. Started in step 0, refresh would take the reset value 0 of its copy of
  // TREFIPB for a TIMING_LOAD, and the rescale by zero makes a refresh due every cycle.
  logic init_done_q;

  always_ff @(posedge clk) begin
    if (!rst_n) init_done_q <= 1'b0;
    else init_done_q <= 1'b1;
  end

  assign ch_init_done = init_done_q;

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
      .ch_init_done     (ch_init_done),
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

  pdc_sched_fv_chk #(
      .RDQ_DEPTH(N),
      .WRQ_DEPTH(M),
      .COUNT_W  (COUNT_W)
  ) u_chk (
      .clk         (clk),
      .rst_n       (rst_n),
      .stall       (1'b0),
      .bound       (COUNT_W'(AGE_CAP)),
      .lead        (COUNT_W'(ENTRY_LEAD)),
      .rdq_vld     (rdq_vld),
      .rdq_dep_clr (rdq_dep_clr),
      .rdq_prom    (rdq_prom),
      .rdq_older   (rdq_older),
      .wrq_vld     (wrq_vld),
      .wrq_dep_clr (wrq_dep_clr),
      .wrq_prom    (wrq_prom),
      .wrq_older   (wrq_older),
      .sch_rd_issue(sch_rd_issue),
      .sch_wr_issue(sch_wr_issue)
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

  // cycles since reset, saturating
  logic [COUNT_W-1:0] step_q;

  always_ff @(posedge clk) begin
    if (!rst_n) step_q <= '0;
    else if (step_q != '1) step_q <= step_q + 1'b1;
  end

  // No entry is queued before step 3, and no wait count passes the steps since then. The count
  // task proves both by induction. The reach task covers the first queued entry, which comes at
  // step 5, so a wait reaches CAP at step CAP + 5 at the earliest and the cap depths leave room
  // for it.
  always_comb begin
    if (rst_n) begin
`ifdef PROGRESS_LEAD
      assert (u_chk.ok_rd_lead);
      assert (u_chk.ok_wr_lead);
`elsif PROGRESS_COUNT
      if (step_q < COUNT_W'(ENTRY_FIRST)) begin
        assert (rdq_vld == '0);
        assert (wrq_vld == '0);
      end
      for (int r = 0; r < N; r++) begin
        assert ((step_q == '1) || (u_chk.rd_wait_q[r] == '0) ||
                (int'(u_chk.rd_wait_q[r]) + ENTRY_FIRST <= int'(step_q)));
      end
      for (int w = 0; w < M; w++) begin
        assert ((step_q == '1) || (u_chk.wr_wait_q[w] == '0) ||
                (int'(u_chk.wr_wait_q[w]) + ENTRY_FIRST <= int'(step_q)));
      end
`elsif PROGRESS_REACH
      cover (rdq_vld != '0);
      cover (wrq_vld != '0);
      for (int r = 0; r < N; r++) begin
        cover (u_chk.rd_wait_q[r] == COUNT_W'(REACH_WAIT));
      end
      for (int w = 0; w < M; w++) begin
        cover (u_chk.wr_wait_q[w] == COUNT_W'(REACH_WAIT));
      end
`else
      assert (u_chk.ok_rd_wait);
      assert (u_chk.ok_wr_wait);
`endif
    end
  end

endmodule
