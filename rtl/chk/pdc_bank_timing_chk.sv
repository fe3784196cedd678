// State rules and readiness bounds of pdc_bank_timing
`include "pdc_widths.vh"

module pdc_bank_timing_chk #(
    parameter int HOLD_W = `PDC_NCK_W + 2,
    parameter int AGE_W  = `PDC_NCK_W
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic [       `PDC_TV_W-1:0] tim,
    input logic                        pwr_clk_stop,
    input logic                        device_reset,
    input logic                        cmd_valid_ph0,
    input logic                        cmd_go_ph0 = 1'b1,
    input logic [       `PDC_OP_W-1:0] cmd_op_ph0,
    input logic [     `PDC_BANK_W-1:0] cmd_bank_ph0,
    input logic [      `PDC_ROW_W-1:0] cmd_row_ph0,
    input logic                        cmd_pair_ph0,
    input logic                        cmd_valid_ph1,
    input logic                        cmd_go_ph1 = 1'b1,
    input logic [       `PDC_OP_W-1:0] cmd_op_ph1,
    input logic [     `PDC_BANK_W-1:0] cmd_bank_ph1,
    input logic [      `PDC_ROW_W-1:0] cmd_row_ph1,
    input logic                        cmd_pair_ph1,
    input logic [  `PDC_NUM_BANKS-1:0] bt_open,
    input logic [`PDC_DEV_STATE_W-1:0] bt_pwr_state,
    input logic                        bt_wck_on,
    input logic [  `PDC_NUM_BANKS-1:0] bt_rd_cnd,
    input logic [  `PDC_NUM_BANKS-1:0] bt_wr_cnd,
    input logic [  `PDC_NUM_BANKS-1:0] bt_act_cnd,
    input logic [  `PDC_NUM_BANKS-1:0] bt_act_cnd_ph0,
    input logic [  `PDC_NUM_BANKS-1:0] bt_rd_cnd_ph0,
    input logic [  `PDC_NUM_BANKS-1:0] bt_pre_rdy,
    input logic [  `PDC_NUM_BANKS-1:0] bt_pre_rdy_ph0,
    input logic [  `PDC_NUM_BANKS-1:0] bt_act_ph0,
    input logic [  `PDC_NUM_BANKS-1:0] bt_act_ph1,
    input logic [  `PDC_NUM_BANKS-1:0] bt_pre_ph0,
    input logic [  `PDC_NUM_BANKS-1:0] bt_pre_ph1,
    input logic [  `PDC_NUM_BANKS-1:0] bt_ref_ph0,
    input logic [  `PDC_NUM_BANKS-1:0] bt_ref_ph1,
    input logic [  `PDC_NUM_BANKS-1:0] bt_rd_ph0,
    input logic [  `PDC_NUM_BANKS-1:0] bt_rd_ph1,
    input logic [  `PDC_NUM_BANKS-1:0] bt_wr_ph0,
    input logic [  `PDC_NUM_BANKS-1:0] bt_wr_ph1,
    input logic [  `PDC_NUM_BANKS-1:0] bt_mwr_ph0,
    input logic [  `PDC_NUM_BANKS-1:0] bt_mwr_ph1,
    input logic [  (1<<`PDC_OP_W)-1:0] bt_op_ph0,
    input logic [  (1<<`PDC_OP_W)-1:0] bt_op_ph1,
    input logic                        bt_wck_ph0,
    input logic                        bt_wck_ph1
);

  `include "pdc_params.vh"
  `include "pdc_regmap.vh"
  `include "pdc_dfi.vh"
  `include "pdc_sched_kinds.vh"

  localparam int NB = `PDC_NUM_BANKS;
  localparam int BANK_W = `PDC_BANK_W;
  localparam int BG_W = `PDC_BG_W;
  localparam int NG = 1 << BG_W;
  localparam int BANKS_PER_GROUP = NB / NG;
  localparam int MPC_ARG_W = 8;

  localparam logic [HOLD_W-1:0] HOLD_ZERO = '0;
  localparam logic [HOLD_W-1:0] HOLD_TWO = 2;

  // The clock-stop hold of the engine, as a spacing seen from the next cycle.
  localparam logic [HOLD_W-1:0] HOLD_CLOCK_STOP = 5;

  typedef logic [HOLD_W-1:0] hold_t;
  typedef logic [AGE_W-1:0] age_t;

  // Readiness follows the bank and power state of the cycle before, which it is computed from
  // together with the loads of the same commands.
  logic [              NB-1:0] open_before;
  logic [`PDC_DEV_STATE_W-1:0] pwr_before;
  logic                        wck_before;
  logic                        live_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_before <= '0;
      pwr_before  <= '0;
      wck_before  <= 1'b0;
      live_q      <= 1'b0;
    end else begin
      open_before <= bt_open;
      pwr_before  <= bt_pwr_state;
      wck_before  <= bt_wck_on;
      live_q      <= 1'b1;
    end
  end

  wire active_before = (pwr_before == '0);

`ifndef FORMAL
  a_rd_open :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((bt_rd_cnd | bt_wr_cnd | bt_rd_ph0 | bt_rd_ph1) & ~open_before) == '0)
  else $error("column readiness on a closed bank");
  a_act_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((bt_act_cnd | bt_act_ph0 | bt_act_ph1) & open_before) == '0)
  else $error("ACT readiness on an open bank");
  a_phase_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((bt_rd_ph0 & ~bt_rd_ph1) == '0) && ((bt_act_ph0 & ~bt_act_ph1) == '0))
  else $error("ready in phase 0 but not in phase 1");
  a_phase_order_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((bt_act_cnd_ph0 & ~bt_act_cnd) == '0) && ((bt_rd_cnd_ph0 & ~bt_rd_cnd) == '0) &&
    ((bt_pre_rdy_ph0 & ~bt_pre_rdy) == '0))
  else $error("ready ahead in phase 0 but not in phase 1");
  a_sleep_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
    (bt_pwr_state != '0) |-> ((bt_open == '0) && !bt_wck_on))
  else $error("bank open or WCK running outside the active state");
  a_reset_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
    device_reset |=> ((bt_open == '0) && !bt_wck_on))
  else $error("bank open or WCK running after the reset pin went low");
`endif

  // helpers
  function automatic hold_t field(input logic [15:0] value);
    field = hold_t'(value);
  endfunction

  function automatic hold_t later(input hold_t count);
    later = (count > HOLD_TWO) ? count - HOLD_TWO : HOLD_ZERO;
  endfunction

  function automatic hold_t load(input hold_t spacing, input logic phase);
    load = (spacing + hold_t'(phase) > HOLD_TWO) ? spacing + hold_t'(phase) - HOLD_TWO : HOLD_ZERO;
  endfunction

  function automatic hold_t larger(input hold_t a, input hold_t b);
    larger = (a > b) ? a : b;
  endfunction

  // cycles after its source command from which a spacing no longer holds a command back
  function automatic hold_t wait_of(input hold_t spacing, input logic phase);
    hold_t half;
    half = (spacing + hold_t'(phase) + hold_t'(1)) >> 1;
    wait_of = (half > HOLD_TWO) ? half : HOLD_TWO;
  endfunction

  // timing fields
  hold_t t_rcd, t_rppb, t_rpab, t_ras, t_rc, t_rrd, t_faw, t_ccds, t_ccdl, t_ccdmw, t_rtp;
  hold_t t_wtrs, t_wtrl, t_rtw, t_wrpre, t_pbr2pbr, t_pbr2act, t_rfcpb, t_rfcab, t_wcks;
  hold_t t_mrd, t_mrr, t_mpc, t_zqlat, t_xp, t_xsr, t_xdsm, t_rtp_rp, t_wrpre_rp;

  always_comb begin
    t_rcd      = field(16'(tim[PDC_TV_TRCD_MSB:PDC_TV_TRCD_LSB]));
    t_rppb     = field(16'(tim[PDC_TV_TRPPB_MSB:PDC_TV_TRPPB_LSB]));
    t_rpab     = field(16'(tim[PDC_TV_TRPAB_MSB:PDC_TV_TRPAB_LSB]));
    t_ras      = field(16'(tim[PDC_TV_TRAS_MSB:PDC_TV_TRAS_LSB]));
    t_rc       = field(16'(tim[PDC_TV_TRC_MSB:PDC_TV_TRC_LSB]));
    t_rrd      = field(16'(tim[PDC_TV_TRRD_MSB:PDC_TV_TRRD_LSB]));
    t_faw      = field(16'(tim[PDC_TV_TFAW_MSB:PDC_TV_TFAW_LSB]));
    t_ccds     = field(16'(tim[PDC_TV_TCCDS_MSB:PDC_TV_TCCDS_LSB]));
    t_ccdl     = field(16'(tim[PDC_TV_TCCDL_MSB:PDC_TV_TCCDL_LSB]));
    t_ccdmw    = field(16'(tim[PDC_TV_TCCDMW_MSB:PDC_TV_TCCDMW_LSB]));
    t_rtp      = field(16'(tim[PDC_TV_TRTP_MSB:PDC_TV_TRTP_LSB]));
    t_wtrs     = field(16'(tim[PDC_TV_TWTRS_MSB:PDC_TV_TWTRS_LSB]));
    t_wtrl     = field(16'(tim[PDC_TV_TWTRL_MSB:PDC_TV_TWTRL_LSB]));
    t_rtw      = field(16'(tim[PDC_TV_TRTW_MSB:PDC_TV_TRTW_LSB]));
    t_wrpre    = field(16'(tim[PDC_TV_TWRPRE_MSB:PDC_TV_TWRPRE_LSB]));
    t_pbr2pbr  = field(16'(tim[PDC_TV_TPBR2PBR_MSB:PDC_TV_TPBR2PBR_LSB]));
    t_pbr2act  = field(16'(tim[PDC_TV_TPBR2ACT_MSB:PDC_TV_TPBR2ACT_LSB]));
    t_rfcpb    = field(tim[PDC_TV_TRFCPB_MSB:PDC_TV_TRFCPB_LSB]);
    t_rfcab    = field(tim[PDC_TV_TRFCAB_MSB:PDC_TV_TRFCAB_LSB]);
    t_wcks     = field(16'(tim[PDC_TV_TWCKS_MSB:PDC_TV_TWCKS_LSB]));
    t_mrd      = field(16'(tim[PDC_TV_TMRD_MSB:PDC_TV_TMRD_LSB]));
    t_mrr      = field(16'(tim[PDC_TV_TMRR_MSB:PDC_TV_TMRR_LSB]));
    t_mpc      = field(16'(tim[PDC_TV_TMPC_MSB:PDC_TV_TMPC_LSB]));
    t_zqlat    = larger(t_mpc, field(16'(tim[PDC_TV_TZQLAT_MSB:PDC_TV_TZQLAT_LSB])));
    t_xp       = field(16'(tim[PDC_TV_TXP_MSB:PDC_TV_TXP_LSB]));
    t_xsr      = field(tim[PDC_TV_TXSR_MSB:PDC_TV_TXSR_LSB]);
    t_xdsm     = field(tim[PDC_TV_TXDSM_MSB:PDC_TV_TXDSM_LSB]);
    t_rtp_rp   = t_rtp + t_rppb;
    t_wrpre_rp = t_wrpre + t_rppb;
  end

  // Command decode per slot. Only commands that went count, as in the engine. A wrapper that
  // leaves cmd_go open counts every grant, which holds the targets back longer.
  logic [          1:0] valid;
  logic [`PDC_OP_W-1:0] op    [2];
  logic [   BANK_W-1:0] bank  [2];
  logic [          1:0] pair;
  logic [MPC_ARG_W-1:0] arg   [2];

  assign valid   = {cmd_valid_ph1 && cmd_go_ph1, cmd_valid_ph0 && cmd_go_ph0};
  assign op[0]   = cmd_op_ph0;
  assign op[1]   = cmd_op_ph1;
  assign bank[0] = cmd_bank_ph0;
  assign bank[1] = cmd_bank_ph1;
  assign pair    = {cmd_pair_ph1, cmd_pair_ph0};
  assign arg[0]  = cmd_row_ph0[MPC_ARG_W-1:0];
  assign arg[1]  = cmd_row_ph1[MPC_ARG_W-1:0];

  wire unused_row_msb = ^{cmd_row_ph0[`PDC_ROW_W-1:MPC_ARG_W], cmd_row_ph1[`PDC_ROW_W-1:MPC_ARG_W]};

  logic [1:0] is_act1, is_act2, is_prepb, is_preab, is_refpb, is_refab, is_rd, is_wr, is_mwr;
  logic [1:0] is_cas, is_other;

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      is_act1[s] = valid[s] && (op[s] == PDC_OP_ACT1);
      is_act2[s] = valid[s] && (op[s] == PDC_OP_ACT2);
      is_prepb[s] = valid[s] && (op[s] == PDC_OP_PREPB);
      is_preab[s] = valid[s] && (op[s] == PDC_OP_PREAB);
      is_refpb[s] = valid[s] && (op[s] == PDC_OP_REFPB);
      is_refab[s] = valid[s] && (op[s] == PDC_OP_REFAB);
      is_rd[s] = valid[s] && (op[s] == PDC_OP_RD);
      is_wr[s] = valid[s] && ((op[s] == PDC_OP_WR) || (op[s] == PDC_OP_MWR));
      is_mwr[s] = valid[s] && (op[s] == PDC_OP_MWR);
      is_cas[s] = valid[s] && (op[s] == PDC_OP_CAS);
      is_other[s] = valid[s] && ((op[s] == PDC_OP_MRW2) || (op[s] == PDC_OP_MRR) ||
                                 (op[s] == PDC_OP_MPC) || (op[s] == PDC_OP_SRX) ||
                                 (op[s] == PDC_OP_PDX) || (op[s] == PDC_OP_DSX));
    end
  end

  // Ghost spacings. Each one holds, in nCK from phase 0 of this cycle, how long the commands
  // of its kind still hold their targets back. A command in phase q with a spacing of t starts
  // at t + q - 2 in the next cycle, and the value falls by 2 every cycle.
  hold_t [NB-1:0] hold_rc_q, hold_rppb_q, hold_rfcpb_q, hold_rtprp_q, hold_wrprerp_q;
  hold_t [NB-1:0] hold_ras_q, hold_rtp_q, hold_wrpre_q, hold_rcd_q, hold_ccdmw_q;
  hold_t [NG-1:0] hold_ccdl_rd_q, hold_wtrl_q, hold_ccdl_wr_q;
  hold_t hold_rpab_q, hold_rfcab_q, hold_rrd_q, hold_pbr2act_q, hold_pbr2pbr_q;
  hold_t hold_ccds_rd_q, hold_wtrs_q, hold_ccds_wr_q, hold_rtw_q, hold_wcks_q, hold_other_q;
  hold_t [3:0] hold_faw_q;

  hold_t [NB-1:0] hold_rc_d, hold_rppb_d, hold_rfcpb_d, hold_rtprp_d, hold_wrprerp_d;
  hold_t [NB-1:0] hold_ras_d, hold_rtp_d, hold_wrpre_d, hold_rcd_d, hold_ccdmw_d;
  hold_t [NG-1:0] hold_ccdl_rd_d, hold_wtrl_d, hold_ccdl_wr_d;
  hold_t hold_rpab_d, hold_rfcab_d, hold_rrd_d, hold_pbr2act_d, hold_pbr2pbr_d;
  hold_t hold_ccds_rd_d, hold_wtrs_d, hold_ccds_wr_d, hold_rtw_d, hold_wcks_d, hold_other_d;
  hold_t [3:0] hold_faw_d;

  // Waits, in cycles since the last command that can hold each target back. A maintenance
  // command or a clock stop counts as one too.
  age_t [NB-1:0] age_act_q, age_ref_q, age_pre_q, age_rd_q, age_wr_q;
  age_t age_refab_q, age_preab_q, age_cas_q, age_wck_q;

  logic [NB-1:0] src_act, src_ref, src_pre, src_col;
  logic src_refab, src_preab, src_cas, src_wck;

  logic any_act1, any_act2, any_prepb, any_preab, any_refpb, any_refab;
  logic any_rd, any_wr, any_other;
  logic hit, pair_hit, in_group;

  always_comb begin
    // decay
    for (int b = 0; b < NB; b++) begin
      hold_rc_d[b]      = later(hold_rc_q[b]);
      hold_rppb_d[b]    = later(hold_rppb_q[b]);
      hold_rfcpb_d[b]   = later(hold_rfcpb_q[b]);
      hold_rtprp_d[b]   = later(hold_rtprp_q[b]);
      hold_wrprerp_d[b] = later(hold_wrprerp_q[b]);
      hold_ras_d[b]     = later(hold_ras_q[b]);
      hold_rtp_d[b]     = later(hold_rtp_q[b]);
      hold_wrpre_d[b]   = later(hold_wrpre_q[b]);
      hold_rcd_d[b]     = later(hold_rcd_q[b]);
      hold_ccdmw_d[b]   = later(hold_ccdmw_q[b]);
    end
    for (int g = 0; g < NG; g++) begin
      hold_ccdl_rd_d[g] = later(hold_ccdl_rd_q[g]);
      hold_wtrl_d[g]    = later(hold_wtrl_q[g]);
      hold_ccdl_wr_d[g] = later(hold_ccdl_wr_q[g]);
    end
    hold_rpab_d    = later(hold_rpab_q);
    hold_rfcab_d   = later(hold_rfcab_q);
    hold_rrd_d     = later(hold_rrd_q);
    hold_pbr2act_d = later(hold_pbr2act_q);
    hold_pbr2pbr_d = later(hold_pbr2pbr_q);
    hold_ccds_rd_d = later(hold_ccds_rd_q);
    hold_wtrs_d    = later(hold_wtrs_q);
    hold_ccds_wr_d = later(hold_ccds_wr_q);
    hold_rtw_d     = later(hold_rtw_q);
    hold_wcks_d    = later(hold_wcks_q);
    hold_other_d   = later(hold_other_q);
    for (int i = 0; i < 4; i++) begin
      hold_faw_d[i] = later(hold_faw_q[i]);
    end

    // four-activate window, newest first
    if (|is_act1) begin
      hold_faw_d[0] = load(t_faw, is_act1[1]);
      for (int i = 1; i < 4; i++) begin
        hold_faw_d[i] = later(hold_faw_q[i-1]);
      end
    end

    // loads
    for (int s = 0; s < 2; s++) begin
      logic phase;
      phase = s[0];
      if (is_act1[s]) hold_rrd_d = larger(hold_rrd_d, load(t_rrd, phase));
      if (is_refpb[s]) begin
        hold_pbr2act_d = larger(hold_pbr2act_d, load(t_pbr2act, phase));
        hold_pbr2pbr_d = larger(hold_pbr2pbr_d, load(t_pbr2pbr, phase));
      end
      if (is_preab[s]) hold_rpab_d = larger(hold_rpab_d, load(t_rpab, phase));
      if (is_refab[s]) hold_rfcab_d = larger(hold_rfcab_d, load(t_rfcab, phase));
      if (is_rd[s]) begin
        hold_ccds_rd_d = larger(hold_ccds_rd_d, load(t_ccds, phase));
        hold_rtw_d     = larger(hold_rtw_d, load(t_rtw, phase));
      end
      if (is_wr[s]) begin
        hold_ccds_wr_d = larger(hold_ccds_wr_d, load(t_ccds, phase));
        hold_wtrs_d    = larger(hold_wtrs_d, load(t_wtrs, phase));
      end
      if (is_cas[s]) hold_wcks_d = larger(hold_wcks_d, load(t_wcks, phase));
      if (is_other[s]) begin
        case (op[s])
          PDC_OP_MRW2: hold_other_d = larger(hold_other_d, load(t_mrd, phase));
          PDC_OP_MRR: hold_other_d = larger(hold_other_d, load(t_mrr, phase));
          PDC_OP_MPC:
          hold_other_d =
              larger(hold_other_d, load((arg[s] == PDC_MPC_ZQ_LATCH) ? t_zqlat : t_mpc, phase));
          PDC_OP_SRX: hold_other_d = larger(hold_other_d, load(t_xsr, phase));
          PDC_OP_PDX: hold_other_d = larger(hold_other_d, load(t_xp, phase));
          default: hold_other_d = larger(hold_other_d, load(t_xdsm, phase));
        endcase
      end

      // bank groups
      for (int g = 0; g < NG; g++) begin
        in_group = (bank[s][BANK_W-1-:BG_W] == BG_W'(unsigned'(g)));
        if (in_group && is_rd[s])
          hold_ccdl_rd_d[g] = larger(hold_ccdl_rd_d[g], load(t_ccdl, phase));
        if (in_group && is_wr[s]) begin
          hold_ccdl_wr_d[g] = larger(hold_ccdl_wr_d[g], load(t_ccdl, phase));
          hold_wtrl_d[g]    = larger(hold_wtrl_d[g], load(t_wtrl, phase));
        end
      end

      // banks
      for (int b = 0; b < NB; b++) begin
        hit      = (bank[s] == BANK_W'(unsigned'(b)));
        pair_hit = hit || (pair[s] && (bank[s] == (BANK_W'(unsigned'(b)) ^ PDC_SCH_PAIR_XOR)));
        if (hit && is_act2[s]) begin
          hold_rc_d[b]  = larger(hold_rc_d[b], load(t_rc, phase));
          hold_ras_d[b] = larger(hold_ras_d[b], load(t_ras, phase));
          hold_rcd_d[b] = larger(hold_rcd_d[b], load(t_rcd, phase));
        end
        if (hit && is_prepb[s]) hold_rppb_d[b] = larger(hold_rppb_d[b], load(t_rppb, phase));
        if (pair_hit && is_refpb[s])
          hold_rfcpb_d[b] = larger(hold_rfcpb_d[b], load(t_rfcpb, phase));
        if (hit && is_rd[s]) begin
          hold_rtp_d[b]   = larger(hold_rtp_d[b], load(t_rtp, phase));
          hold_rtprp_d[b] = larger(hold_rtprp_d[b], load(t_rtp_rp, phase));
        end
        if (hit && is_wr[s]) begin
          hold_wrpre_d[b]   = larger(hold_wrpre_d[b], load(t_wrpre, phase));
          hold_wrprerp_d[b] = larger(hold_wrprerp_d[b], load(t_wrpre_rp, phase));
        end
        if (hit && is_mwr[s]) hold_ccdmw_d[b] = larger(hold_ccdmw_d[b], load(t_ccdmw, phase));
      end
    end
    if (pwr_clk_stop) hold_other_d = larger(hold_other_d, HOLD_CLOCK_STOP);

    // sources of each target
    any_act1  = |is_act1;
    any_act2  = |is_act2;
    any_prepb = |is_prepb;
    any_preab = |is_preab;
    any_refpb = |is_refpb;
    any_refab = |is_refab;
    any_rd    = |is_rd;
    any_wr    = |is_wr;
    any_other = (|is_other) || pwr_clk_stop;
    for (int b = 0; b < NB; b++) begin
      hit = 1'b0;
      for (int s = 0; s < 2; s++) begin
        hit = hit || ((bank[s] == BANK_W'(unsigned'(b))) &&
                      (is_act2[s] || is_prepb[s] || is_rd[s] || is_wr[s]));
      end
      src_ref[b] = hit || any_preab || any_refab || any_refpb || any_other;
      src_act[b] = src_ref[b] || any_act1;
      src_pre[b] = 1'b0;
      src_col[b] = 1'b0;
      for (int s = 0; s < 2; s++) begin
        src_pre[b] = src_pre[b] ||
                     ((bank[s] == BANK_W'(unsigned'(b))) && (is_act2[s] || is_rd[s] || is_wr[s]));
        src_col[b] = src_col[b] || ((bank[s] == BANK_W'(unsigned'(b))) && is_act2[s]);
      end
      src_pre[b] = src_pre[b] || any_refab || any_other;
      src_col[b] = src_col[b] || any_rd || any_wr || any_refab || any_other;
    end
    src_refab = any_act2 || any_prepb || any_rd || any_wr || any_preab || any_refab ||
                any_refpb || any_other;
    src_preab = any_act2 || any_rd || any_wr || any_refab || any_other;
    src_cas = any_refab || any_other;
    src_wck = |is_cas;
  end

  function automatic logic in_bound(input age_t age, input hold_t bound);
    in_bound = 32'(age) < 32'(bound);
  endfunction

  function automatic age_t older(input logic source, input age_t age);
    older = source ? age_t'(1) : ((age == '1) ? age : age + age_t'(1));
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_rc_q      <= '0;
      hold_rppb_q    <= '0;
      hold_rfcpb_q   <= '0;
      hold_rtprp_q   <= '0;
      hold_wrprerp_q <= '0;
      hold_ras_q     <= '0;
      hold_rtp_q     <= '0;
      hold_wrpre_q   <= '0;
      hold_rcd_q     <= '0;
      hold_ccdmw_q   <= '0;
      hold_ccdl_rd_q <= '0;
      hold_wtrl_q    <= '0;
      hold_ccdl_wr_q <= '0;
      hold_rpab_q    <= '0;
      hold_rfcab_q   <= '0;
      hold_rrd_q     <= '0;
      hold_pbr2act_q <= '0;
      hold_pbr2pbr_q <= '0;
      hold_ccds_rd_q <= '0;
      hold_wtrs_q    <= '0;
      hold_ccds_wr_q <= '0;
      hold_rtw_q     <= '0;
      hold_wcks_q    <= '0;
      hold_other_q   <= '0;
      hold_faw_q     <= '0;
      age_act_q      <= '1;
      age_ref_q      <= '1;
      age_pre_q      <= '1;
      age_rd_q       <= '1;
      age_wr_q       <= '1;
      age_refab_q    <= '1;
      age_preab_q    <= '1;
      age_cas_q      <= '1;
      age_wck_q      <= '1;
    end else begin
      hold_rc_q      <= hold_rc_d;
      hold_rppb_q    <= hold_rppb_d;
      hold_rfcpb_q   <= hold_rfcpb_d;
      hold_rtprp_q   <= hold_rtprp_d;
      hold_wrprerp_q <= hold_wrprerp_d;
      hold_ras_q     <= hold_ras_d;
      hold_rtp_q     <= hold_rtp_d;
      hold_wrpre_q   <= hold_wrpre_d;
      hold_rcd_q     <= hold_rcd_d;
      hold_ccdmw_q   <= hold_ccdmw_d;
      hold_ccdl_rd_q <= hold_ccdl_rd_d;
      hold_wtrl_q    <= hold_wtrl_d;
      hold_ccdl_wr_q <= hold_ccdl_wr_d;
      hold_rpab_q    <= hold_rpab_d;
      hold_rfcab_q   <= hold_rfcab_d;
      hold_rrd_q     <= hold_rrd_d;
      hold_pbr2act_q <= hold_pbr2act_d;
      hold_pbr2pbr_q <= hold_pbr2pbr_d;
      hold_ccds_rd_q <= hold_ccds_rd_d;
      hold_wtrs_q    <= hold_wtrs_d;
      hold_ccds_wr_q <= hold_ccds_wr_d;
      hold_rtw_q     <= hold_rtw_d;
      hold_wcks_q    <= hold_wcks_d;
      hold_other_q   <= hold_other_d;
      hold_faw_q     <= hold_faw_d;
      for (int b = 0; b < NB; b++) begin
        age_act_q[b] <= older(src_act[b], age_act_q[b]);
        age_ref_q[b] <= older(src_ref[b], age_ref_q[b]);
        age_pre_q[b] <= older(src_pre[b], age_pre_q[b]);
        age_rd_q[b]  <= older(src_col[b], age_rd_q[b]);
        age_wr_q[b]  <= older(src_col[b], age_wr_q[b]);
      end
      age_refab_q <= older(src_refab, age_refab_q);
      age_preab_q <= older(src_preab, age_preab_q);
      age_cas_q   <= older(src_cas, age_cas_q);
      age_wck_q   <= older(src_wck, age_wck_q);
    end
  end

  // A change of the timing set can leave spacings of the old set that outlast the bounds of the
  // new one, so the waits are checked again only once every ghost spacing has run out. The
  // bounds follow tim at once and settled_q falls a cycle later, so settled also leaves out the
  // cycle in which tim changes.
  logic [`PDC_TV_W-1:0] tim_q;
  logic                 settled_q;
  logic                 settled;
  logic                 all_out;

  always_comb begin
    all_out = (hold_rpab_q | hold_rfcab_q | hold_rrd_q | hold_pbr2act_q | hold_pbr2pbr_q |
               hold_ccds_rd_q | hold_wtrs_q | hold_ccds_wr_q | hold_rtw_q | hold_wcks_q |
               hold_other_q) == '0;
    for (int i = 0; i < 4; i++) all_out = all_out && (hold_faw_q[i] == '0);
    for (int g = 0; g < NG; g++) begin
      all_out = all_out && ((hold_ccdl_rd_q[g] | hold_wtrl_q[g] | hold_ccdl_wr_q[g]) == '0);
    end
    for (int b = 0; b < NB; b++) begin
      all_out = all_out && ((hold_rc_q[b] | hold_rppb_q[b] | hold_rfcpb_q[b] | hold_rtprp_q[b] |
                             hold_wrprerp_q[b] | hold_ras_q[b] | hold_rtp_q[b] | hold_wrpre_q[b] |
                             hold_rcd_q[b] | hold_ccdmw_q[b]) == '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tim_q     <= '0;
      settled_q <= 1'b1;
    end else begin
      tim_q     <= tim;
      settled_q <= (!live_q || (tim == tim_q)) && (settled_q || all_out);
    end
  end

  assign settled = settled_q && (tim == tim_q);

  // spacings left per target
  hold_t [NB-1:0] left_act, left_ref, left_pre, left_rd, left_wr, left_mwr;
  hold_t left_any, left_refab, left_preab, left_wck;

  always_comb begin
    left_any   = larger(hold_rfcab_q, hold_other_q);
    left_refab = larger(left_any, hold_rpab_q);
    left_preab = left_any;
    for (int b = 0; b < NB; b++) begin
      int g;
      g = b / BANKS_PER_GROUP;
      left_ref[b] = larger(
        larger(
          larger(hold_rc_q[b], hold_rppb_q[b]), larger(hold_rfcpb_q[b], hold_rtprp_q[b])
        ),
        larger(
          hold_wrprerp_q[b], larger(hold_rpab_q, left_any))
      );
      left_act[b] = larger(larger(left_ref[b], hold_rrd_q), larger(hold_pbr2act_q, hold_faw_q[3]));
      left_refab = larger(left_refab, left_ref[b]);
      left_ref[b] = larger(left_ref[b], hold_pbr2pbr_q);
      left_pre[b] = larger(larger(hold_ras_q[b], hold_rtp_q[b]), larger(hold_wrpre_q[b], left_any));
      left_preab = larger(left_preab, left_pre[b]);
      left_rd[b] = larger(
        larger(
          larger(hold_rcd_q[b], hold_ccds_rd_q), larger(hold_wtrs_q, hold_ccdl_rd_q[g])
        ),
        larger(
          hold_wtrl_q[g], left_any)
      );
      left_wr[b] = larger(
        larger(
          larger(hold_rcd_q[b], hold_ccds_wr_q), larger(hold_rtw_q, hold_ccdl_wr_q[g])
        ),
        left_any
      );
      left_mwr[b] = larger(left_wr[b], hold_ccdmw_q[b]);
    end
    left_wck = hold_wcks_q;
  end

  // Wait bounds in cycles, per target and phase, from the longest spacing of the traffic
  // commands that can hold it back. The engine sees a command one cycle late, so no bound is
  // below two. A REFAB holds every command for TRFCAB, which is bounded by the CAS wait, and the
  // other waits are checked once it has run out, as are those of maintenance commands.
  hold_t span_act, span_ref, span_pre, span_rd, span_wr, span_mwr, span_refab;
  hold_t [1:0] bound_act, bound_ref, bound_pre, bound_rd, bound_wr, bound_mwr, bound_refab;
  hold_t [1:0] bound_preab, bound_cas, bound_wck;

  always_comb begin
    span_refab =
        larger(larger(larger(t_rc, t_rppb), larger(t_rpab, t_rfcpb)), larger(t_rtp_rp, t_wrpre_rp));
    span_act = larger(larger(span_refab, t_rrd), larger(t_pbr2act, t_faw));
    span_ref = larger(span_refab, t_pbr2pbr);
    span_pre = larger(larger(t_ras, t_rtp), t_wrpre);
    span_rd = larger(larger(larger(t_rcd, t_ccds), larger(t_ccdl, t_wtrs)), t_wtrl);
    span_wr = larger(larger(t_rcd, t_ccds), larger(t_ccdl, t_rtw));
    span_mwr = larger(span_wr, t_ccdmw);
    for (int p = 0; p < 2; p++) begin
      bound_act[p]   = wait_of(span_act, !p[0]);
      bound_ref[p]   = wait_of(span_ref, !p[0]);
      bound_pre[p]   = wait_of(span_pre, !p[0]);
      bound_rd[p]    = wait_of(span_rd, !p[0]);
      bound_wr[p]    = wait_of(span_wr, !p[0]);
      bound_mwr[p]   = wait_of(span_mwr, !p[0]);
      bound_refab[p] = wait_of(span_refab, !p[0]);
      bound_preab[p] = wait_of(span_pre, !p[0]);
      bound_cas[p]   = wait_of(t_rfcab, !p[0]);
      bound_wck[p]   = wait_of(t_wcks, !p[0]);
    end
  end

  // Properties. A target whose state allows it is ready in phase p once every spacing left is
  // at most p, and it is ready again at the latest in the cycle its bound after the last command
  // that constrains it.
  logic [1:0][NB-1:0] ready_act, ready_pre, ready_ref, ready_rd, ready_wr, ready_mwr;
  logic [1:0] ready_refab, ready_preab, ready_cas, ready_wck;

  assign ready_act   = {bt_act_ph1, bt_act_ph0};
  assign ready_pre   = {bt_pre_ph1, bt_pre_ph0};
  assign ready_ref   = {bt_ref_ph1, bt_ref_ph0};
  assign ready_rd    = {bt_rd_ph1, bt_rd_ph0};
  assign ready_wr    = {bt_wr_ph1, bt_wr_ph0};
  assign ready_mwr   = {bt_mwr_ph1, bt_mwr_ph0};
  assign ready_refab = {bt_op_ph1[PDC_OP_REFAB], bt_op_ph0[PDC_OP_REFAB]};
  assign ready_preab = {bt_op_ph1[PDC_OP_PREAB], bt_op_ph0[PDC_OP_PREAB]};
  assign ready_cas   = {bt_op_ph1[PDC_OP_CAS], bt_op_ph0[PDC_OP_CAS]};
  assign ready_wck   = {bt_wck_ph1, bt_wck_ph0};

  logic ok_act, ok_pre, ok_ref, ok_rd, ok_wr, ok_mwr, ok_refab, ok_preab, ok_cas, ok_wck;
  logic wait_act, wait_pre, wait_ref, wait_rd, wait_wr, wait_mwr;
  logic wait_refab, wait_preab, wait_cas, wait_wck;

  logic watch;
  logic watch_traffic;

  always_comb begin
    watch         = live_q && settled && (hold_other_q == '0);
    watch_traffic = watch && (hold_rfcab_q == '0);
    ok_act        = 1'b1;
    ok_pre        = 1'b1;
    ok_ref        = 1'b1;
    ok_rd         = 1'b1;
    ok_wr         = 1'b1;
    ok_mwr        = 1'b1;
    ok_refab      = 1'b1;
    ok_preab      = 1'b1;
    ok_cas        = 1'b1;
    ok_wck        = 1'b1;
    wait_act      = 1'b1;
    wait_pre      = 1'b1;
    wait_ref      = 1'b1;
    wait_rd       = 1'b1;
    wait_wr       = 1'b1;
    wait_mwr      = 1'b1;
    wait_refab    = 1'b1;
    wait_preab    = 1'b1;
    wait_cas      = 1'b1;
    wait_wck      = 1'b1;
    for (int p = 0; p < 2; p++) begin
      for (int b = 0; b < NB; b++) begin
        // ready
        if (live_q && active_before && !open_before[b]) begin
          ok_act = ok_act && ((left_act[b] > hold_t'(p)) || ready_act[p][b]);
          ok_ref = ok_ref && ((left_ref[b] > hold_t'(p)) || ready_ref[p][b]);
        end
        if (live_q && active_before) begin
          ok_pre = ok_pre && ((left_pre[b] > hold_t'(p)) || ready_pre[p][b]);
        end
        if (live_q && active_before && open_before[b]) begin
          ok_rd  = ok_rd && ((left_rd[b] > hold_t'(p)) || ready_rd[p][b]);
          ok_wr  = ok_wr && ((left_wr[b] > hold_t'(p)) || ready_wr[p][b]);
          ok_mwr = ok_mwr && ((left_mwr[b] > hold_t'(p)) || ready_mwr[p][b]);
        end

        // bounded wait
        if (watch_traffic && active_before && !open_before[b]) begin
          wait_act = wait_act && (ready_act[p][b] || in_bound(age_act_q[b], bound_act[p]));
          wait_ref = wait_ref && (ready_ref[p][b] || in_bound(age_ref_q[b], bound_ref[p]));
        end
        if (watch_traffic && active_before) begin
          wait_pre = wait_pre && (ready_pre[p][b] || in_bound(age_pre_q[b], bound_pre[p]));
        end
        if (watch_traffic && active_before && open_before[b]) begin
          wait_rd  = wait_rd && (ready_rd[p][b] || in_bound(age_rd_q[b], bound_rd[p]));
          wait_wr  = wait_wr && (ready_wr[p][b] || in_bound(age_wr_q[b], bound_wr[p]));
          wait_mwr = wait_mwr && (ready_mwr[p][b] || in_bound(age_wr_q[b], bound_mwr[p]));
        end
      end

      if (live_q && active_before && (open_before == '0)) begin
        ok_refab = ok_refab && ((left_refab > hold_t'(p)) || ready_refab[p]);
      end
      if (live_q && active_before) begin
        ok_preab = ok_preab && ((left_preab > hold_t'(p)) || ready_preab[p]);
        ok_cas   = ok_cas && ((left_any > hold_t'(p)) || ready_cas[p]);
      end
      if (live_q && wck_before) begin
        ok_wck = ok_wck && ((left_wck > hold_t'(p)) || ready_wck[p]);
      end
      if (watch_traffic && active_before && (open_before == '0)) begin
        wait_refab = wait_refab && (ready_refab[p] || in_bound(age_refab_q, bound_refab[p]));
      end
      if (watch_traffic && active_before) begin
        wait_preab = wait_preab && (ready_preab[p] || in_bound(age_preab_q, bound_preab[p]));
      end
      if (watch && active_before) begin
        wait_cas = wait_cas && (ready_cas[p] || in_bound(age_cas_q, bound_cas[p]));
      end
      if (live_q && settled && wck_before) begin
        wait_wck = wait_wck && (ready_wck[p] || in_bound(age_wck_q, bound_wck[p]));
      end
    end
  end

`ifndef FORMAL
  a_act_ready :
  assert property (@(posedge clk) disable iff (!rst_n) ok_act)
  else $error("ACT held back with every spacing run out");
  a_pre_ready :
  assert property (@(posedge clk) disable iff (!rst_n) ok_pre)
  else $error("PREPB held back with every spacing run out");
  a_ref_ready :
  assert property (@(posedge clk) disable iff (!rst_n) ok_ref)
  else $error("REFPB held back with every spacing run out");
  a_rd_ready :
  assert property (@(posedge clk) disable iff (!rst_n) ok_rd)
  else $error("RD held back with every spacing run out");
  a_wr_ready :
  assert property (@(posedge clk) disable iff (!rst_n) ok_wr)
  else $error("WR held back with every spacing run out");
  a_mwr_ready :
  assert property (@(posedge clk) disable iff (!rst_n) ok_mwr)
  else $error("MWR held back with every spacing run out");
  a_refab_ready :
  assert property (@(posedge clk) disable iff (!rst_n) ok_refab)
  else $error("REFAB held back with every spacing run out");
  a_preab_ready :
  assert property (@(posedge clk) disable iff (!rst_n) ok_preab)
  else $error("PREAB held back with every spacing run out");
  a_cas_ready :
  assert property (@(posedge clk) disable iff (!rst_n) ok_cas)
  else $error("CAS held back with every spacing run out");
  a_wck_ready :
  assert property (@(posedge clk) disable iff (!rst_n) ok_wck)
  else $error("column command held back by tWCKS after it ran out");

  a_act_wait :
  assert property (@(posedge clk) disable iff (!rst_n) wait_act)
  else $error("ACT held back beyond its bound");
  a_pre_wait :
  assert property (@(posedge clk) disable iff (!rst_n) wait_pre)
  else $error("PREPB held back beyond its bound");
  a_ref_wait :
  assert property (@(posedge clk) disable iff (!rst_n) wait_ref)
  else $error("REFPB held back beyond its bound");
  a_rd_wait :
  assert property (@(posedge clk) disable iff (!rst_n) wait_rd)
  else $error("RD held back beyond its bound");
  a_wr_wait :
  assert property (@(posedge clk) disable iff (!rst_n) wait_wr)
  else $error("WR held back beyond its bound");
  a_mwr_wait :
  assert property (@(posedge clk) disable iff (!rst_n) wait_mwr)
  else $error("MWR held back beyond its bound");
  a_refab_wait :
  assert property (@(posedge clk) disable iff (!rst_n) wait_refab)
  else $error("REFAB held back beyond its bound");
  a_preab_wait :
  assert property (@(posedge clk) disable iff (!rst_n) wait_preab)
  else $error("PREAB held back beyond its bound");
  a_cas_wait :
  assert property (@(posedge clk) disable iff (!rst_n) wait_cas)
  else $error("CAS held back beyond its bound");
  a_wck_wait :
  assert property (@(posedge clk) disable iff (!rst_n) wait_wck)
  else $error("column command held back by tWCKS beyond its bound");
`endif

endmodule

`ifndef FORMAL
bind pdc_bank_timing pdc_bank_timing_chk u_pdc_bank_timing_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .tim           (tim),
    .pwr_clk_stop  (pwr_clk_stop),
    .device_reset  (device_reset),
    .cmd_valid_ph0 (cmd_valid_ph0),
    .cmd_go_ph0    (cmd_go_ph0),
    .cmd_op_ph0    (cmd_op_ph0),
    .cmd_bank_ph0  (cmd_bank_ph0),
    .cmd_row_ph0   (cmd_row_ph0),
    .cmd_pair_ph0  (cmd_pair_ph0),
    .cmd_valid_ph1 (cmd_valid_ph1),
    .cmd_go_ph1    (cmd_go_ph1),
    .cmd_op_ph1    (cmd_op_ph1),
    .cmd_bank_ph1  (cmd_bank_ph1),
    .cmd_row_ph1   (cmd_row_ph1),
    .cmd_pair_ph1  (cmd_pair_ph1),
    .bt_open       (bt_open),
    .bt_pwr_state  (bt_pwr_state),
    .bt_wck_on     (bt_wck_on),
    .bt_rd_cnd     (bt_rd_cnd),
    .bt_wr_cnd     (bt_wr_cnd),
    .bt_act_cnd    (bt_act_cnd),
    .bt_act_cnd_ph0(bt_act_cnd_ph0),
    .bt_rd_cnd_ph0 (bt_rd_cnd_ph0),
    .bt_pre_rdy    (bt_pre_rdy),
    .bt_pre_rdy_ph0(bt_pre_rdy_ph0),
    .bt_act_ph0    (bt_act_ph0),
    .bt_act_ph1    (bt_act_ph1),
    .bt_pre_ph0    (bt_pre_ph0),
    .bt_pre_ph1    (bt_pre_ph1),
    .bt_ref_ph0    (bt_ref_ph0),
    .bt_ref_ph1    (bt_ref_ph1),
    .bt_rd_ph0     (bt_rd_ph0),
    .bt_rd_ph1     (bt_rd_ph1),
    .bt_wr_ph0     (bt_wr_ph0),
    .bt_wr_ph1     (bt_wr_ph1),
    .bt_mwr_ph0    (bt_mwr_ph0),
    .bt_mwr_ph1    (bt_mwr_ph1),
    .bt_op_ph0     (bt_op_ph0),
    .bt_op_ph1     (bt_op_ph1),
    .bt_wck_ph0    (bt_wck_ph0),
    .bt_wck_ph1    (bt_wck_ph1)
);
`endif
