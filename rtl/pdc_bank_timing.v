// Bank machines and device timers of one channel
//
// We watch both command slots of every cycle and keep one down-counter per constraint, in nCK
// left from phase 0 of the current cycle. A command in phase q with a spacing of t loads
// t + q - 2, because the counter is first seen one cycle later. Readiness is taken from the next
// counter values and registered twice over: per phase for the issue stage, and two cycles
// ahead for the pick, which masks the command issued in between itself.
module pdc_bank_timing (
  input  wire          clk,
  input  wire          rst_n,
  input  wire [351:0]  tim,
  input  wire          pwr_clk_stop,
  input  wire          device_reset,

  // commands on the bus this cycle
  input  wire          cmd_valid_ph0,
  input  wire [4:0]    cmd_op_ph0,
  input  wire [3:0]    cmd_bank_ph0,
  input  wire [17:0]   cmd_row_ph0,
  input  wire          cmd_ap_ph0,
  input  wire          cmd_valid_ph1,
  input  wire [4:0]    cmd_op_ph1,
  input  wire [3:0]    cmd_bank_ph1,
  input  wire [17:0]   cmd_row_ph1,
  input  wire          cmd_ap_ph1,

  // per-bank readiness for the pick (either phase of the cycle after next)
  output reg  [15:0]   bt_pre_rdy,
  output reg  [15:0]   bt_ref_rdy,

  // per-bank readiness for candidacy (either phase two cycles after next)
  output reg  [15:0]   bt_act_cnd,
  output reg  [15:0]   bt_pre_cnd,
  output reg  [15:0]   bt_rd_cnd,
  output reg  [15:0]   bt_wr_cnd,
  output reg  [15:0]   bt_mwr_cnd,
  output reg           bt_wck_cnd,
  output reg  [15:0]   bt_rdap_cnd,
  output reg  [15:0]   bt_wrap_cnd,

  // per-bank readiness in this cycle
  output reg  [15:0]   bt_act_ph0,
  output reg  [15:0]   bt_act_ph1,
  output reg  [15:0]   bt_pre_ph0,
  output reg  [15:0]   bt_pre_ph1,
  output reg  [15:0]   bt_ref_ph0,
  output reg  [15:0]   bt_ref_ph1,
  output reg  [15:0]   bt_rd_ph0,
  output reg  [15:0]   bt_rd_ph1,
  output reg  [15:0]   bt_wr_ph0,
  output reg  [15:0]   bt_wr_ph1,
  output reg  [15:0]   bt_mwr_ph0,
  output reg  [15:0]   bt_mwr_ph1,
  output reg  [15:0]   bt_rdap_ph0,
  output reg  [15:0]   bt_rdap_ph1,
  output reg  [15:0]   bt_wrap_ph0,
  output reg  [15:0]   bt_wrap_ph1,

  // channel commands by opcode, pick and this cycle
  output reg  [31:0]   bt_op_rdy,
  output reg  [31:0]   bt_op_ph0,
  output reg  [31:0]   bt_op_ph1,
  output reg           bt_zql_rdy,
  output reg           bt_zql_ph0,
  output reg           bt_zql_ph1,

  // WCK sync for RD, WR, MWR and MRR
  output reg           bt_wck_on,
  output reg           bt_wck_ph0,
  output reg           bt_wck_ph1,

  // state
  output reg  [15:0]   bt_open,
  output reg           bt_banks_idle,
  output reg  [1:0]    bt_pwr_state
);

`include "pdc_params.vh"
`include "pdc_dfi.vh"
`include "pdc_regmap.vh"

  localparam [1:0] ST_ACTIVE = 2'd0;
  localparam [1:0] ST_PD = 2'd1;
  localparam [1:0] ST_SR = 2'd2;
  localparam [1:0] ST_DS = 2'd3;

  // counter helpers
  function automatic [15:0] max2;
    input [15:0] first;
    input [15:0] second;
    begin
      max2 = (first > second) ? first : second;
    end
  endfunction

  function automatic [15:0] load_value;
    input [15:0] spacing;
    input        phase;
    begin
      load_value = ({1'b0, spacing} + {16'd0, phase} > 17'd2) ?
                   spacing + {15'd0, phase} - 16'd2 : 16'd0;
    end
  endfunction

  function automatic [15:0] count_down;
    input [15:0] count;
    begin
      count_down = (count > 16'd2) ? count - 16'd2 : 16'd0;
    end
  endfunction

  function automatic [15:0] next_count;
    input [15:0] count;
    input [15:0] load0;
    input [15:0] load1;
    begin
      next_count = max2(max2(load0, load1), count_down(count));
    end
  endfunction

  // timing fields
  wire [15:0] t_rcd    = {8'd0, tim[PDC_TV_TRCD_MSB:PDC_TV_TRCD_LSB]};
  wire [15:0] t_rppb   = {8'd0, tim[PDC_TV_TRPPB_MSB:PDC_TV_TRPPB_LSB]};
  wire [15:0] t_rpab   = {8'd0, tim[PDC_TV_TRPAB_MSB:PDC_TV_TRPAB_LSB]};
  wire [15:0] t_ras    = {8'd0, tim[PDC_TV_TRAS_MSB:PDC_TV_TRAS_LSB]};
  wire [15:0] t_rc     = {8'd0, tim[PDC_TV_TRC_MSB:PDC_TV_TRC_LSB]};
  wire [15:0] t_rrd    = {8'd0, tim[PDC_TV_TRRD_MSB:PDC_TV_TRRD_LSB]};
  wire [15:0] t_faw    = {8'd0, tim[PDC_TV_TFAW_MSB:PDC_TV_TFAW_LSB]};
  wire [15:0] t_ccds   = {8'd0, tim[PDC_TV_TCCDS_MSB:PDC_TV_TCCDS_LSB]};
  wire [15:0] t_ccdl   = {8'd0, tim[PDC_TV_TCCDL_MSB:PDC_TV_TCCDL_LSB]};
  wire [15:0] t_ccdmw  = {8'd0, tim[PDC_TV_TCCDMW_MSB:PDC_TV_TCCDMW_LSB]};
  wire [15:0] t_rtp    = {8'd0, tim[PDC_TV_TRTP_MSB:PDC_TV_TRTP_LSB]};
  wire [15:0] t_wtrs   = {8'd0, tim[PDC_TV_TWTRS_MSB:PDC_TV_TWTRS_LSB]};
  wire [15:0] t_wtrl   = {8'd0, tim[PDC_TV_TWTRL_MSB:PDC_TV_TWTRL_LSB]};
  wire [15:0] t_rtw    = {8'd0, tim[PDC_TV_TRTW_MSB:PDC_TV_TRTW_LSB]};
  wire [15:0] t_wrpre  = {8'd0, tim[PDC_TV_TWRPRE_MSB:PDC_TV_TWRPRE_LSB]};
  wire [15:0] t_pbr2pbr = {8'd0, tim[PDC_TV_TPBR2PBR_MSB:PDC_TV_TPBR2PBR_LSB]};
  wire [15:0] t_pbr2act = {8'd0, tim[PDC_TV_TPBR2ACT_MSB:PDC_TV_TPBR2ACT_LSB]};
  wire [15:0] t_rfcpb  = tim[PDC_TV_TRFCPB_MSB:PDC_TV_TRFCPB_LSB];
  wire [15:0] t_rfcab  = tim[PDC_TV_TRFCAB_MSB:PDC_TV_TRFCAB_LSB];
  wire [15:0] t_mrw    = {8'd0, tim[PDC_TV_TMRW_MSB:PDC_TV_TMRW_LSB]};
  wire [15:0] t_mrd    = {8'd0, tim[PDC_TV_TMRD_MSB:PDC_TV_TMRD_LSB]};
  wire [15:0] t_mrr    = {8'd0, tim[PDC_TV_TMRR_MSB:PDC_TV_TMRR_LSB]};
  wire [15:0] t_mpc    = {8'd0, tim[PDC_TV_TMPC_MSB:PDC_TV_TMPC_LSB]};
  wire [15:0] t_wcks   = {8'd0, tim[PDC_TV_TWCKS_MSB:PDC_TV_TWCKS_LSB]};
  wire [15:0] t_xp     = {8'd0, tim[PDC_TV_TXP_MSB:PDC_TV_TXP_LSB]};
  wire [15:0] t_cke    = {8'd0, tim[PDC_TV_TCKE_MSB:PDC_TV_TCKE_LSB]};
  wire [15:0] t_sr     = {8'd0, tim[PDC_TV_TSR_MSB:PDC_TV_TSR_LSB]};
  wire [15:0] t_xsr    = tim[PDC_TV_TXSR_MSB:PDC_TV_TXSR_LSB];
  wire [15:0] t_xdsm   = tim[PDC_TV_TXDSM_MSB:PDC_TV_TXDSM_LSB];
  wire [15:0] t_zqlat  = {8'd0, tim[PDC_TV_TZQLAT_MSB:PDC_TV_TZQLAT_LSB]};
  wire [15:0] t_zqcal  = tim[PDC_TV_TZQCAL_MSB:PDC_TV_TZQCAL_LSB];

  // auto-precharge thresholds, registered because the fields are quasi-static
  reg  [15:0] rtp_pick;
  reg  [15:0] rtp_ph1;
  reg  [15:0] wrpre_pick;
  reg  [15:0] wrpre_ph1;
  reg  [15:0] rtp_cnd;
  reg  [15:0] wrpre_cnd;
  reg  [15:0] rtp_rp;
  reg  [15:0] wrpre_rp;
  reg  [15:0] mpc_latch;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rtp_pick   <= 16'd0;
      rtp_ph1    <= 16'd0;
      wrpre_pick <= 16'd0;
      wrpre_ph1  <= 16'd0;
      rtp_cnd    <= 16'd0;
      wrpre_cnd  <= 16'd0;
      rtp_rp     <= 16'd0;
      wrpre_rp   <= 16'd0;
      mpc_latch  <= 16'd0;
    end else begin
      rtp_pick   <= t_rtp + 16'd3;
      rtp_ph1    <= t_rtp + 16'd1;
      wrpre_pick <= t_wrpre + 16'd3;
      wrpre_ph1  <= t_wrpre + 16'd1;
      rtp_cnd    <= t_rtp + 16'd5;
      wrpre_cnd  <= t_wrpre + 16'd5;
      rtp_rp     <= t_rtp + t_rppb;
      wrpre_rp   <= t_wrpre + t_rppb;
      mpc_latch  <= (t_mpc > t_zqlat) ? t_mpc : t_zqlat;
    end
  end

  // command decode per slot
  wire [1:0]  slot_valid = {cmd_valid_ph1, cmd_valid_ph0};
  wire [4:0]  slot_op [0:1];
  wire [3:0]  slot_bank [0:1];
  wire [17:0] slot_row [0:1];
  wire [1:0]  slot_ap = {cmd_ap_ph1, cmd_ap_ph0};

  assign slot_op[0] = cmd_op_ph0;
  assign slot_op[1] = cmd_op_ph1;
  assign slot_bank[0] = cmd_bank_ph0;
  assign slot_bank[1] = cmd_bank_ph1;
  assign slot_row[0] = cmd_row_ph0;
  assign slot_row[1] = cmd_row_ph1;

  reg [1:0] is_act2;
  reg [1:0] is_prepb;
  reg [1:0] is_preab;
  reg [1:0] is_refpb;
  reg [1:0] is_refab;
  reg [1:0] is_rd;
  reg [1:0] is_wr;
  reg [1:0] is_mwr;
  reg [1:0] is_mrw2;
  reg [1:0] is_mrr;
  reg [1:0] is_cas;
  reg [1:0] is_mpc;
  reg [1:0] is_zq_start;
  reg [1:0] is_zq_latch;
  reg [1:0] is_sre;
  reg [1:0] is_srx;
  reg [1:0] is_pde;
  reg [1:0] is_pdx;
  reg [1:0] is_dse;
  reg [1:0] is_dsx;

  integer s;
  always @(*) begin
    for (s = 0; s < 2; s = s + 1) begin
      is_act2[s]     = slot_valid[s] && (slot_op[s] == PDC_OP_ACT2);
      is_prepb[s]    = slot_valid[s] && (slot_op[s] == PDC_OP_PREPB);
      is_preab[s]    = slot_valid[s] && (slot_op[s] == PDC_OP_PREAB);
      is_refpb[s]    = slot_valid[s] && (slot_op[s] == PDC_OP_REFPB);
      is_refab[s]    = slot_valid[s] && (slot_op[s] == PDC_OP_REFAB);
      is_rd[s]       = slot_valid[s] && (slot_op[s] == PDC_OP_RD);
      is_wr[s]       = slot_valid[s] && (slot_op[s] == PDC_OP_WR);
      is_mwr[s]      = slot_valid[s] && (slot_op[s] == PDC_OP_MWR);
      is_mrw2[s]     = slot_valid[s] && (slot_op[s] == PDC_OP_MRW2);
      is_mrr[s]      = slot_valid[s] && (slot_op[s] == PDC_OP_MRR);
      is_cas[s]      = slot_valid[s] && (slot_op[s] == PDC_OP_CAS);
      is_mpc[s]      = slot_valid[s] && (slot_op[s] == PDC_OP_MPC);
      is_zq_start[s] = is_mpc[s] && (slot_row[s][7:0] == PDC_MPC_ZQ_START);
      is_zq_latch[s] = is_mpc[s] && (slot_row[s][7:0] == PDC_MPC_ZQ_LATCH);
      is_sre[s]      = slot_valid[s] && (slot_op[s] == PDC_OP_SRE);
      is_srx[s]      = slot_valid[s] && (slot_op[s] == PDC_OP_SRX);
      is_pde[s]      = slot_valid[s] && (slot_op[s] == PDC_OP_PDE);
      is_pdx[s]      = slot_valid[s] && (slot_op[s] == PDC_OP_PDX);
      is_dse[s]      = slot_valid[s] && (slot_op[s] == PDC_OP_DSE);
      is_dsx[s]      = slot_valid[s] && (slot_op[s] == PDC_OP_DSX);
    end
  end

  // channel loads per slot
  reg [15:0] ld_rd [0:1];
  reg [15:0] ld_wr [0:1];
  reg [15:0] ld_rrd [0:1];
  reg [15:0] ld_faw [0:1];
  reg [15:0] ld_pbr [0:1];
  reg [15:0] ld_any [0:1];
  reg [15:0] ld_nmrw [0:1];
  reg [15:0] ld_mrw [0:1];
  reg [15:0] ld_zq [0:1];
  reg [15:0] ld_cas [0:1];
  reg [15:0] ld_sr [0:1];
  reg [15:0] ld_pd [0:1];
  reg [15:0] ld_ck;

  integer c;
  always @(*) begin
    for (c = 0; c < 2; c = c + 1) begin
      ld_rd[c]   = is_rd[c] ? load_value(t_ccds, c[0]) :
                   (is_wr[c] || is_mwr[c]) ? load_value(t_wtrs, c[0]) : 16'd0;
      ld_wr[c]   = (is_wr[c] || is_mwr[c]) ? load_value(t_ccds, c[0]) :
                   is_rd[c] ? load_value(t_rtw, c[0]) : 16'd0;
      ld_rrd[c]  = is_act2[c] ? load_value(t_rrd, c[0]) :
                   is_refpb[c] ? load_value(t_pbr2act, c[0]) : 16'd0;
      ld_faw[c]  = load_value(t_faw, c[0]);
      ld_pbr[c]  = is_refpb[c] ? load_value(t_pbr2pbr, c[0]) : 16'd0;
      ld_any[c]  = is_refab[c] ? load_value(t_rfcab, c[0]) :
                   is_mrr[c] ? load_value(t_mrr, c[0]) :
                   is_zq_latch[c] ? load_value(mpc_latch, c[0]) :
                   is_mpc[c] ? load_value(t_mpc, c[0]) :
                   is_srx[c] ? load_value(t_xsr, c[0]) :
                   is_pdx[c] ? load_value(t_xp, c[0]) :
                   is_dsx[c] ? load_value(t_xdsm, c[0]) : 16'd0;
      ld_nmrw[c] = is_mrw2[c] ? load_value(t_mrd, c[0]) : 16'd0;
      ld_mrw[c]  = is_mrw2[c] ? load_value(t_mrw, c[0]) : 16'd0;
      ld_zq[c]   = is_zq_start[c] ? load_value(t_zqcal, c[0]) : 16'd0;
      ld_cas[c]  = is_cas[c] ? load_value(t_wcks, c[0]) : 16'd0;
      ld_sr[c]   = is_sre[c] ? load_value(t_sr, c[0]) : 16'd0;
      ld_pd[c]   = is_pde[c] ? load_value(t_cke, c[0]) : 16'd0;
    end

    // The clock-stop hold keeps every command off for two cycles after the clock restarts.
    ld_ck = pwr_clk_stop ? 16'd5 : 16'd0;
  end

  // channel counters
  reg [15:0] cnt_rd;
  reg [15:0] cnt_wr;
  reg [15:0] cnt_rrd;
  reg [15:0] cnt_faw [0:3];
  reg [15:0] cnt_pbr;
  reg [15:0] cnt_any;
  reg [15:0] cnt_nmrw;
  reg [15:0] cnt_mrw;
  reg [15:0] cnt_zq;
  reg [15:0] cnt_cas;
  reg [15:0] cnt_sr;
  reg [15:0] cnt_pd;
  reg [15:0] cnt_ck;

  wire [15:0] nxt_rd   = next_count(cnt_rd, ld_rd[0], ld_rd[1]);
  wire [15:0] nxt_wr   = next_count(cnt_wr, ld_wr[0], ld_wr[1]);
  wire [15:0] nxt_rrd  = next_count(cnt_rrd, ld_rrd[0], ld_rrd[1]);
  wire [15:0] nxt_pbr  = next_count(cnt_pbr, ld_pbr[0], ld_pbr[1]);
  wire [15:0] nxt_any  = next_count(cnt_any, ld_any[0], ld_any[1]);
  wire [15:0] nxt_nmrw = next_count(cnt_nmrw, ld_nmrw[0], ld_nmrw[1]);
  wire [15:0] nxt_mrw  = next_count(cnt_mrw, ld_mrw[0], ld_mrw[1]);
  wire [15:0] nxt_zq   = next_count(cnt_zq, ld_zq[0], ld_zq[1]);
  wire [15:0] nxt_cas  = next_count(cnt_cas, ld_cas[0], ld_cas[1]);
  wire [15:0] nxt_sr   = next_count(cnt_sr, ld_sr[0], ld_sr[1]);
  wire [15:0] nxt_pd   = next_count(cnt_pd, ld_pd[0], ld_pd[1]);
  wire [15:0] nxt_ck   = next_count(cnt_ck, ld_ck, 16'd0);

  // four-activate window, newest first
  wire        act2_any = |is_act2;
  wire [15:0] faw_new = is_act2[1] ? ld_faw[1] : ld_faw[0];
  wire [15:0] nxt_faw0 = act2_any ? faw_new : next_count(cnt_faw[0], 16'd0, 16'd0);
  wire [15:0] nxt_faw1 = next_count(act2_any ? cnt_faw[0] : cnt_faw[1], 16'd0, 16'd0);
  wire [15:0] nxt_faw2 = next_count(act2_any ? cnt_faw[1] : cnt_faw[2], 16'd0, 16'd0);
  wire [15:0] nxt_faw3 = next_count(act2_any ? cnt_faw[2] : cnt_faw[3], 16'd0, 16'd0);

  // bank group counters
  reg [15:0] cnt_bg_rd [0:3];
  reg [15:0] cnt_bg_wr [0:3];
  reg [15:0] nxt_bg_rd [0:3];
  reg [15:0] nxt_bg_wr [0:3];

  integer g;
  always @(*) begin
    for (g = 0; g < 4; g = g + 1) begin
      nxt_bg_rd[g] = next_count(cnt_bg_rd[g],
        (slot_bank[0][3:2] == g[1:0]) ? (is_rd[0] ? load_value(t_ccdl, 1'b0) :
          (is_wr[0] || is_mwr[0]) ? load_value(t_wtrl, 1'b0) : 16'd0) : 16'd0,
        (slot_bank[1][3:2] == g[1:0]) ? (is_rd[1] ? load_value(t_ccdl, 1'b1) :
          (is_wr[1] || is_mwr[1]) ? load_value(t_wtrl, 1'b1) : 16'd0) : 16'd0);
      nxt_bg_wr[g] = next_count(cnt_bg_wr[g],
        ((slot_bank[0][3:2] == g[1:0]) && (is_wr[0] || is_mwr[0])) ?
          load_value(t_ccdl, 1'b0) : 16'd0,
        ((slot_bank[1][3:2] == g[1:0]) && (is_wr[1] || is_mwr[1])) ?
          load_value(t_ccdl, 1'b1) : 16'd0);
    end
  end

  // bank counters and state
  reg [15:0] cnt_act [0:15];
  reg [15:0] cnt_pre [0:15];
  reg [15:0] cnt_col [0:15];
  reg [15:0] cnt_mwr [0:15];
  reg [15:0] nxt_act [0:15];
  reg [15:0] nxt_pre [0:15];
  reg [15:0] nxt_col [0:15];
  reg [15:0] nxt_mwr [0:15];
  reg [15:0] open_nxt;
  reg [15:0] ld_bank_act [0:1];
  reg [15:0] ld_bank_pre [0:1];
  reg [15:0] ld_bank_col [0:1];
  reg [15:0] ld_bank_mwr [0:1];
  reg        hit;
  reg        pair_hit;

  integer b;
  integer k;
  always @(*) begin
    open_nxt = bt_open;
    for (b = 0; b < 16; b = b + 1) begin
      for (k = 0; k < 2; k = k + 1) begin
        hit = (slot_bank[k] == b[3:0]);
        pair_hit = hit || (slot_ap[k] && (slot_bank[k] == (b[3:0] ^ 4'd8)));
        ld_bank_act[k] = 16'd0;
        ld_bank_pre[k] = 16'd0;
        ld_bank_col[k] = 16'd0;
        ld_bank_mwr[k] = 16'd0;
        if (is_act2[k] && hit) begin
          ld_bank_act[k] = load_value(t_rc, k[0]);
          ld_bank_pre[k] = load_value(t_ras, k[0]);
          ld_bank_col[k] = load_value(t_rcd, k[0]);
        end
        if (is_prepb[k] && hit) begin
          ld_bank_act[k] = load_value(t_rppb, k[0]);
        end
        if (is_preab[k]) begin
          ld_bank_act[k] = load_value(t_rpab, k[0]);
        end
        if (is_refpb[k] && pair_hit) begin
          ld_bank_act[k] = load_value(t_rfcpb, k[0]);
        end
        if (is_refab[k]) begin
          ld_bank_act[k] = load_value(t_rfcab, k[0]);
        end
        if (is_rd[k] && hit) begin
          ld_bank_pre[k] = load_value(t_rtp, k[0]);
          if (slot_ap[k]) begin
            ld_bank_act[k] = load_value(rtp_rp, k[0]);
          end
        end
        if ((is_wr[k] || is_mwr[k]) && hit) begin
          ld_bank_pre[k] = load_value(t_wrpre, k[0]);
          if (slot_ap[k]) begin
            ld_bank_act[k] = load_value(wrpre_rp, k[0]);
          end
        end
        if (is_mwr[k] && hit) begin
          ld_bank_mwr[k] = load_value(t_ccdmw, k[0]);
        end

        // open row tracking, slot 1 after slot 0
        if (is_act2[k] && hit) begin
          open_nxt[b] = 1'b1;
        end
        if ((is_prepb[k] && hit) || is_preab[k]) begin
          open_nxt[b] = 1'b0;
        end
        if ((is_rd[k] || is_wr[k] || is_mwr[k]) && hit && slot_ap[k]) begin
          open_nxt[b] = 1'b0;
        end
      end
      nxt_act[b] = next_count(cnt_act[b], ld_bank_act[0], ld_bank_act[1]);
      nxt_pre[b] = next_count(cnt_pre[b], ld_bank_pre[0], ld_bank_pre[1]);
      nxt_col[b] = next_count(cnt_col[b], ld_bank_col[0], ld_bank_col[1]);
      nxt_mwr[b] = next_count(cnt_mwr[b], ld_bank_mwr[0], ld_bank_mwr[1]);
    end

    // reset pin low
    if (device_reset) begin
      open_nxt = 16'd0;
    end
  end

  // power and WCK state
  reg [1:0] pwr_nxt;
  reg       wck_nxt;

  integer q;
  always @(*) begin
    pwr_nxt = bt_pwr_state;
    wck_nxt = bt_wck_on;
    for (q = 0; q < 2; q = q + 1) begin
      if (is_cas[q]) begin
        wck_nxt = 1'b1;
      end
      if (is_pde[q] || is_sre[q] || is_dse[q]) begin
        wck_nxt = 1'b0;
      end
      if (is_pde[q]) begin
        pwr_nxt = ST_PD;
      end
      if (is_sre[q] || is_dsx[q]) begin
        pwr_nxt = ST_SR;
      end
      if (is_dse[q]) begin
        pwr_nxt = ST_DS;
      end
      if (is_pdx[q] || is_srx[q]) begin
        pwr_nxt = ST_ACTIVE;
      end
    end
    if (device_reset) begin
      wck_nxt = 1'b0;
    end
  end

  // readiness from next counts: phase 0, phase 1, the pick, and candidacy
  function automatic ok_ph0;
    input [15:0] count;
    begin
      ok_ph0 = (count == 16'd0);
    end
  endfunction

  function automatic ok_ph1;
    input [15:0] count;
    begin
      ok_ph1 = (count <= 16'd1);
    end
  endfunction

  function automatic ok_pick;
    input [15:0] count;
    begin
      ok_pick = (count <= 16'd3);
    end
  endfunction

  function automatic ok_cnd;
    input [15:0] count;
    begin
      ok_cnd = (count <= 16'd5);
    end
  endfunction

  function automatic ok_at;
    input [15:0] count;
    input integer at;
    begin
      ok_at = (at == 0) ? ok_ph0(count) : (at == 1) ? ok_ph1(count) :
              (at == 2) ? ok_pick(count) : ok_cnd(count);
    end
  endfunction

  reg [3:0]  gen_ok;
  reg [3:0]  mrw_ok;
  reg [3:0]  row_ok;
  reg [3:0]  act_ch_ok;
  reg [3:0]  rd_ch_ok;
  reg [3:0]  wr_ch_ok;
  reg [3:0]  pbr_ok;
  reg [3:0]  zq_ok;
  wire       unused_zq_cnd;
  reg [3:0]  cas_ok;
  reg [3:0]  sr_ok;
  reg [3:0]  pd_ok;
  reg [3:0]  all_pre_ok;
  reg [3:0]  all_act_ok;
  reg        act_state;
  reg        all_closed;
  reg [15:0] b_act [0:3];
  reg [15:0] b_pre [0:3];
  reg [15:0] b_ref [0:3];
  reg [15:0] b_rd [0:3];
  reg [15:0] b_wr [0:3];
  reg [15:0] b_mwr [0:3];
  reg [15:0] b_rdap [0:3];
  reg [15:0] b_wrap [0:3];
  reg [31:0] op_ok [0:3];
  reg [15:0] rtp_limit [0:3];
  reg [15:0] wrpre_limit [0:3];
  reg [15:0] col_ok;
  reg [15:0] act_ok;
  reg [15:0] pre_ok;
  reg [15:0] mwr_ok;

  assign unused_zq_cnd = zq_ok[3];

  integer p;
  integer n;
  always @(*) begin
    act_state = (pwr_nxt == ST_ACTIVE);
    all_closed = (open_nxt == 16'd0);
    rtp_limit[0] = t_rtp;
    rtp_limit[1] = rtp_ph1;
    rtp_limit[2] = rtp_pick;
    wrpre_limit[0] = t_wrpre;
    wrpre_limit[1] = wrpre_ph1;
    wrpre_limit[2] = wrpre_pick;

    rtp_limit[3] = rtp_cnd;
    wrpre_limit[3] = wrpre_cnd;

    for (p = 0; p < 4; p = p + 1) begin
      gen_ok[p]    = ok_at(nxt_any, p) && ok_at(nxt_ck, p);
      mrw_ok[p]    = ok_at(nxt_mrw, p);
      row_ok[p]    = gen_ok[p] && ok_at(nxt_nmrw, p);
      act_ch_ok[p] = ok_at(nxt_rrd, p) && ok_at(nxt_faw3, p);
      rd_ch_ok[p]  = ok_at(nxt_rd, p);
      wr_ch_ok[p]  = ok_at(nxt_wr, p);
      pbr_ok[p]    = ok_at(nxt_pbr, p);
      zq_ok[p]     = ok_at(nxt_zq, p);
      cas_ok[p]    = wck_nxt && ok_at(nxt_cas, p);
      sr_ok[p]     = ok_at(nxt_sr, p);
      pd_ok[p]     = ok_at(nxt_pd, p);

      for (n = 0; n < 16; n = n + 1) begin
        act_ok[n] = ok_at(nxt_act[n], p);
        pre_ok[n] = ok_at(nxt_pre[n], p);
        col_ok[n] = ok_at(nxt_col[n], p);
        mwr_ok[n] = ok_at(nxt_mwr[n], p);
      end
      all_pre_ok[p] = &pre_ok;
      all_act_ok[p] = &act_ok;

      for (n = 0; n < 16; n = n + 1) begin
        b_act[p][n] = act_state && row_ok[p] && !open_nxt[n] && act_ok[n] && act_ch_ok[p];
        b_pre[p][n] = act_state && row_ok[p] && pre_ok[n];
        b_ref[p][n] = act_state && row_ok[p] && !open_nxt[n] && act_ok[n] && pbr_ok[p];
        b_rd[p][n]  = act_state && row_ok[p] && open_nxt[n] && col_ok[n] && rd_ch_ok[p] &&
                      ok_at(nxt_bg_rd[n/4], p);
        b_wr[p][n]  = act_state && row_ok[p] && open_nxt[n] && col_ok[n] && wr_ch_ok[p] &&
                      ok_at(nxt_bg_wr[n/4], p);
        b_mwr[p][n] = b_wr[p][n] && mwr_ok[n];
        b_rdap[p][n] = (nxt_pre[n] <= rtp_limit[p]);
        b_wrap[p][n] = (nxt_pre[n] <= wrpre_limit[p]);
      end

      op_ok[p] = 32'd0;
      op_ok[p][PDC_OP_PREAB] = act_state && row_ok[p] && all_pre_ok[p];
      op_ok[p][PDC_OP_REFAB] = act_state && row_ok[p] && all_closed && all_act_ok[p];
      op_ok[p][PDC_OP_MRW1]  = ((pwr_nxt == ST_ACTIVE) || (pwr_nxt == ST_SR)) && gen_ok[p] &&
                               mrw_ok[p];
      op_ok[p][PDC_OP_MRR]   = act_state && row_ok[p] && cas_ok[p];
      op_ok[p][PDC_OP_CAS]   = act_state && row_ok[p];
      op_ok[p][PDC_OP_MPC]   = act_state && row_ok[p];
      op_ok[p][PDC_OP_SRE]   = act_state && row_ok[p] && all_closed && all_act_ok[p];
      op_ok[p][PDC_OP_PDE]   = act_state && row_ok[p] && all_closed && all_act_ok[p];
      op_ok[p][PDC_OP_SRX]   = (pwr_nxt == ST_SR) && row_ok[p] && sr_ok[p];
      op_ok[p][PDC_OP_DSE]   = (pwr_nxt == ST_SR) && row_ok[p];
      op_ok[p][PDC_OP_PDX]   = (pwr_nxt == ST_PD) && row_ok[p] && pd_ok[p];
      op_ok[p][PDC_OP_DSX]   = (pwr_nxt == ST_DS) && row_ok[p];
    end
  end

  // registers
  integer r;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_rd   <= 16'd0;
      cnt_wr   <= 16'd0;
      cnt_rrd  <= 16'd0;
      cnt_pbr  <= 16'd0;
      cnt_any  <= 16'd0;
      cnt_nmrw <= 16'd0;
      cnt_mrw  <= 16'd0;
      cnt_zq   <= 16'd0;
      cnt_cas  <= 16'd0;
      cnt_sr   <= 16'd0;
      cnt_pd   <= 16'd0;
      cnt_ck   <= 16'd0;
      for (r = 0; r < 4; r = r + 1) begin
        cnt_faw[r]   <= 16'd0;
        cnt_bg_rd[r] <= 16'd0;
        cnt_bg_wr[r] <= 16'd0;
      end
      for (r = 0; r < 16; r = r + 1) begin
        cnt_act[r] <= 16'd0;
        cnt_pre[r] <= 16'd0;
        cnt_col[r] <= 16'd0;
        cnt_mwr[r] <= 16'd0;
      end
      bt_open       <= 16'd0;
      bt_pwr_state  <= ST_ACTIVE;
      bt_wck_on     <= 1'b0;
      bt_banks_idle <= 1'b0;
      bt_pre_rdy    <= 16'd0;
      bt_ref_rdy    <= 16'd0;
      bt_act_cnd    <= 16'd0;
      bt_pre_cnd    <= 16'd0;
      bt_rd_cnd     <= 16'd0;
      bt_wr_cnd     <= 16'd0;
      bt_mwr_cnd    <= 16'd0;
      bt_wck_cnd    <= 1'b0;
      bt_rdap_cnd   <= 16'd0;
      bt_wrap_cnd   <= 16'd0;
      bt_act_ph0    <= 16'd0;
      bt_act_ph1    <= 16'd0;
      bt_pre_ph0    <= 16'd0;
      bt_pre_ph1    <= 16'd0;
      bt_ref_ph0    <= 16'd0;
      bt_ref_ph1    <= 16'd0;
      bt_rd_ph0     <= 16'd0;
      bt_rd_ph1     <= 16'd0;
      bt_wr_ph0     <= 16'd0;
      bt_wr_ph1     <= 16'd0;
      bt_mwr_ph0    <= 16'd0;
      bt_mwr_ph1    <= 16'd0;
      bt_rdap_ph0   <= 16'd0;
      bt_rdap_ph1   <= 16'd0;
      bt_wrap_ph0   <= 16'd0;
      bt_wrap_ph1   <= 16'd0;
      bt_op_rdy     <= 32'd0;
      bt_op_ph0     <= 32'd0;
      bt_op_ph1     <= 32'd0;
      bt_zql_rdy    <= 1'b0;
      bt_zql_ph0    <= 1'b0;
      bt_zql_ph1    <= 1'b0;
      bt_wck_ph0    <= 1'b0;
      bt_wck_ph1    <= 1'b0;
    end else begin
      cnt_rd   <= nxt_rd;
      cnt_wr   <= nxt_wr;
      cnt_rrd  <= nxt_rrd;
      cnt_pbr  <= nxt_pbr;
      cnt_any  <= nxt_any;
      cnt_nmrw <= nxt_nmrw;
      cnt_mrw  <= nxt_mrw;
      cnt_zq   <= nxt_zq;
      cnt_cas  <= nxt_cas;
      cnt_sr   <= nxt_sr;
      cnt_pd   <= nxt_pd;
      cnt_ck   <= nxt_ck;
      cnt_faw[0] <= nxt_faw0;
      cnt_faw[1] <= nxt_faw1;
      cnt_faw[2] <= nxt_faw2;
      cnt_faw[3] <= nxt_faw3;
      for (r = 0; r < 4; r = r + 1) begin
        cnt_bg_rd[r] <= nxt_bg_rd[r];
        cnt_bg_wr[r] <= nxt_bg_wr[r];
      end
      for (r = 0; r < 16; r = r + 1) begin
        cnt_act[r] <= nxt_act[r];
        cnt_pre[r] <= nxt_pre[r];
        cnt_col[r] <= nxt_col[r];
        cnt_mwr[r] <= nxt_mwr[r];
      end
      bt_open       <= open_nxt;
      bt_pwr_state  <= pwr_nxt;
      bt_wck_on     <= wck_nxt;
      bt_banks_idle <= all_closed && all_act_ok[0];
      bt_pre_rdy    <= b_pre[2];
      bt_ref_rdy    <= b_ref[2];
      bt_act_cnd    <= b_act[3];
      bt_pre_cnd    <= b_pre[3];
      bt_rd_cnd     <= b_rd[3];
      bt_wr_cnd     <= b_wr[3];
      bt_mwr_cnd    <= b_mwr[3];
      bt_wck_cnd    <= cas_ok[3];
      bt_rdap_cnd   <= b_rdap[3];
      bt_wrap_cnd   <= b_wrap[3];
      bt_act_ph0    <= b_act[0];
      bt_act_ph1    <= b_act[1];
      bt_pre_ph0    <= b_pre[0];
      bt_pre_ph1    <= b_pre[1];
      bt_ref_ph0    <= b_ref[0];
      bt_ref_ph1    <= b_ref[1];
      bt_rd_ph0     <= b_rd[0];
      bt_rd_ph1     <= b_rd[1];
      bt_wr_ph0     <= b_wr[0];
      bt_wr_ph1     <= b_wr[1];
      bt_mwr_ph0    <= b_mwr[0];
      bt_mwr_ph1    <= b_mwr[1];
      bt_rdap_ph0   <= b_rdap[0];
      bt_rdap_ph1   <= b_rdap[1];
      bt_wrap_ph0   <= b_wrap[0];
      bt_wrap_ph1   <= b_wrap[1];
      bt_op_rdy     <= op_ok[2];
      bt_op_ph0     <= op_ok[0];
      bt_op_ph1     <= op_ok[1];
      bt_zql_rdy    <= zq_ok[2];
      bt_zql_ph0    <= zq_ok[0];
      bt_zql_ph1    <= zq_ok[1];
      bt_wck_ph0    <= cas_ok[0];
      bt_wck_ph1    <= cas_ok[1];
    end
  end

endmodule
