`include "pdc_widths.vh"

// Bank machines and device timers of one channel
//
// We keep one down-counter per constraint, in nCK left from phase 0 of the current cycle. The
// granted commands of the issue stage are decoded and registered, and a command in phase q
// with a spacing of t loads t + q - 4 in the next cycle, because the counter is first seen two
// cycles after the command. Every granted command loads as if sent, so a dropped one only
// holds later ones back, while the bank, power and WCK state follow the commands that went.
// Readiness is registered for six points, from phase 0 of the next cycle to phase 1 three
// cycles ahead, for the issue stage, the pick and candidacy.

module pdc_bank_timing (
  input  wire                       clk,
  input  wire                       rst_n,
  input  wire [`PDC_TV_W-1:0]       tim,
  input  wire                       pwr_clk_stop,
  input  wire                       device_reset,

  // granted commands in this cycle's slots, and whether each went
  input  wire                       cmd_valid_ph0,
  input  wire                       cmd_go_ph0,
  input  wire [`PDC_OP_W-1:0]       cmd_op_ph0,
  input  wire [`PDC_BANK_W-1:0]     cmd_bank_ph0,
  input  wire [`PDC_ROW_W-1:0]      cmd_row_ph0,
  input  wire                       cmd_ap_ph0,
  input  wire                       cmd_pair_ph0,
  input  wire                       cmd_valid_ph1,
  input  wire                       cmd_go_ph1,
  input  wire [`PDC_OP_W-1:0]       cmd_op_ph1,
  input  wire [`PDC_BANK_W-1:0]     cmd_bank_ph1,
  input  wire [`PDC_ROW_W-1:0]      cmd_row_ph1,
  input  wire                       cmd_ap_ph1,
  input  wire                       cmd_pair_ph1,

  // per-bank readiness for the pick, each phase of the next cycle
  output reg  [`PDC_NUM_BANKS-1:0]  bt_pre_rdy_ph0,
  output reg  [`PDC_NUM_BANKS-1:0]  bt_pre_rdy,
  output reg  [`PDC_NUM_BANKS-1:0]  bt_ref_rdy_ph0,
  output reg  [`PDC_NUM_BANKS-1:0]  bt_ref_rdy,

  // per-bank readiness for candidacy, each phase two cycles after the next
  output reg  [`PDC_NUM_BANKS-1:0]  bt_act_cnd_ph0,
  output reg  [`PDC_NUM_BANKS-1:0]  bt_act_cnd,
  output reg  [`PDC_NUM_BANKS-1:0]  bt_pre_cnd_ph0,
  output reg  [`PDC_NUM_BANKS-1:0]  bt_pre_cnd,
  output reg  [`PDC_NUM_BANKS-1:0]  bt_rd_cnd_ph0,
  output reg  [`PDC_NUM_BANKS-1:0]  bt_rd_cnd,
  output reg  [`PDC_NUM_BANKS-1:0]  bt_wr_cnd_ph0,
  output reg  [`PDC_NUM_BANKS-1:0]  bt_wr_cnd,
  output reg  [`PDC_NUM_BANKS-1:0]  bt_mwr_cnd_ph0,
  output reg  [`PDC_NUM_BANKS-1:0]  bt_mwr_cnd,
  output reg                        bt_wck_cnd_ph0,
  output reg                        bt_wck_cnd,
  output reg  [`PDC_NUM_BANKS-1:0]  bt_rdap_cnd,
  output reg  [`PDC_NUM_BANKS-1:0]  bt_wrap_cnd,

  // per-bank readiness in this cycle
  output reg  [`PDC_NUM_BANKS-1:0]  bt_act_ph0,
  output reg  [`PDC_NUM_BANKS-1:0]  bt_act_ph1,
  output reg  [`PDC_NUM_BANKS-1:0]  bt_pre_ph0,
  output reg  [`PDC_NUM_BANKS-1:0]  bt_pre_ph1,
  output reg  [`PDC_NUM_BANKS-1:0]  bt_ref_ph0,
  output reg  [`PDC_NUM_BANKS-1:0]  bt_ref_ph1,
  output reg  [`PDC_NUM_BANKS-1:0]  bt_rd_ph0,
  output reg  [`PDC_NUM_BANKS-1:0]  bt_rd_ph1,
  output reg  [`PDC_NUM_BANKS-1:0]  bt_wr_ph0,
  output reg  [`PDC_NUM_BANKS-1:0]  bt_wr_ph1,
  output reg  [`PDC_NUM_BANKS-1:0]  bt_mwr_ph0,
  output reg  [`PDC_NUM_BANKS-1:0]  bt_mwr_ph1,
  output reg  [`PDC_NUM_BANKS-1:0]  bt_rdap_ph0,
  output reg  [`PDC_NUM_BANKS-1:0]  bt_rdap_ph1,
  output reg  [`PDC_NUM_BANKS-1:0]  bt_wrap_ph0,
  output reg  [`PDC_NUM_BANKS-1:0]  bt_wrap_ph1,

  // channel commands by opcode, for the pick and in this cycle
  output reg  [(1<<`PDC_OP_W)-1:0]  bt_op_rdy_ph0,
  output reg  [(1<<`PDC_OP_W)-1:0]  bt_op_rdy,
  output reg  [(1<<`PDC_OP_W)-1:0]  bt_op_ph0,
  output reg  [(1<<`PDC_OP_W)-1:0]  bt_op_ph1,
  output reg                        bt_zql_rdy_ph0,
  output reg                        bt_zql_rdy,
  output reg                        bt_zql_ph0,
  output reg                        bt_zql_ph1,

  // WCK sync for RD, WR, MWR and MRR
  output reg                        bt_wck_on,
  output reg                        bt_wck_ph0,
  output reg                        bt_wck_ph1,

  // state
  output reg  [`PDC_NUM_BANKS-1:0]  bt_open,
  output reg                        bt_banks_idle,
  output reg  [1:0]                 bt_pwr_state
);

`include "pdc_params.vh"
`include "pdc_dfi.vh"
`include "pdc_regmap.vh"

  localparam integer NCK_W = `PDC_NCK_W;
  localparam integer NUM_BANKS = `PDC_NUM_BANKS;
  localparam integer NUM_GROUPS = 1 << `PDC_BG_W;
  localparam integer NUM_OPS = 1 << `PDC_OP_W;

  // readiness points, in nCK from phase 0 of the next cycle
  localparam integer AT_PH0 = 0;
  localparam integer AT_PH1 = 1;
  localparam integer AT_PICK_PH0 = 2;
  localparam integer AT_PICK_PH1 = 3;
  localparam integer AT_CND_PH0 = 4;
  localparam integer AT_CND_PH1 = 5;
  localparam integer NUM_AT = 6;

  localparam [1:0] ST_ACTIVE = 2'd0;
  localparam [1:0] ST_PD = 2'd1;
  localparam [1:0] ST_SR = 2'd2;
  localparam [1:0] ST_DS = 2'd3;

  localparam [NCK_W-1:0] NCK_ZERO = {NCK_W{1'b0}};
  localparam [NCK_W-1:0] NCK_TWO = 2;
  localparam [NCK_W-1:0] NCK_FOUR = 4;

  // counter helpers
  function automatic [NCK_W-1:0] count_down;
    input [NCK_W-1:0] count;
    begin
      count_down = (count > NCK_TWO) ? count - NCK_TWO : NCK_ZERO;
    end
  endfunction

  function automatic [NCK_W-1:0] load_of;
    input [NCK_W-1:0] spacing;
    input             phase;
    begin
      load_of = ({1'b0, spacing} + {{NCK_W{1'b0}}, phase} > {1'b0, NCK_FOUR}) ?
                spacing + {{(NCK_W-1){1'b0}}, phase} - NCK_FOUR : NCK_ZERO;
    end
  endfunction

  // timing fields
  wire [NCK_W-1:0] t_rcd     = {8'd0, tim[PDC_TV_TRCD_MSB:PDC_TV_TRCD_LSB]};
  wire [NCK_W-1:0] t_rppb    = {8'd0, tim[PDC_TV_TRPPB_MSB:PDC_TV_TRPPB_LSB]};
  wire [NCK_W-1:0] t_rpab    = {8'd0, tim[PDC_TV_TRPAB_MSB:PDC_TV_TRPAB_LSB]};
  wire [NCK_W-1:0] t_ras     = {8'd0, tim[PDC_TV_TRAS_MSB:PDC_TV_TRAS_LSB]};
  wire [NCK_W-1:0] t_rc      = {8'd0, tim[PDC_TV_TRC_MSB:PDC_TV_TRC_LSB]};
  wire [NCK_W-1:0] t_rrd     = {8'd0, tim[PDC_TV_TRRD_MSB:PDC_TV_TRRD_LSB]};
  wire [NCK_W-1:0] t_faw     = {8'd0, tim[PDC_TV_TFAW_MSB:PDC_TV_TFAW_LSB]};
  wire [NCK_W-1:0] t_ccds    = {8'd0, tim[PDC_TV_TCCDS_MSB:PDC_TV_TCCDS_LSB]};
  wire [NCK_W-1:0] t_ccdl    = {8'd0, tim[PDC_TV_TCCDL_MSB:PDC_TV_TCCDL_LSB]};
  wire [NCK_W-1:0] t_ccdmw   = {8'd0, tim[PDC_TV_TCCDMW_MSB:PDC_TV_TCCDMW_LSB]};
  wire [NCK_W-1:0] t_rtp     = {8'd0, tim[PDC_TV_TRTP_MSB:PDC_TV_TRTP_LSB]};
  wire [NCK_W-1:0] t_wtrs    = {8'd0, tim[PDC_TV_TWTRS_MSB:PDC_TV_TWTRS_LSB]};
  wire [NCK_W-1:0] t_wtrl    = {8'd0, tim[PDC_TV_TWTRL_MSB:PDC_TV_TWTRL_LSB]};
  wire [NCK_W-1:0] t_rtw     = {8'd0, tim[PDC_TV_TRTW_MSB:PDC_TV_TRTW_LSB]};
  wire [NCK_W-1:0] t_wrpre   = {8'd0, tim[PDC_TV_TWRPRE_MSB:PDC_TV_TWRPRE_LSB]};
  wire [NCK_W-1:0] t_pbr2pbr = {8'd0, tim[PDC_TV_TPBR2PBR_MSB:PDC_TV_TPBR2PBR_LSB]};
  wire [NCK_W-1:0] t_pbr2act = {8'd0, tim[PDC_TV_TPBR2ACT_MSB:PDC_TV_TPBR2ACT_LSB]};
  wire [NCK_W-1:0] t_rfcpb   = tim[PDC_TV_TRFCPB_MSB:PDC_TV_TRFCPB_LSB];
  wire [NCK_W-1:0] t_rfcab   = tim[PDC_TV_TRFCAB_MSB:PDC_TV_TRFCAB_LSB];
  wire [NCK_W-1:0] t_mrw     = {8'd0, tim[PDC_TV_TMRW_MSB:PDC_TV_TMRW_LSB]};
  wire [NCK_W-1:0] t_mrd     = {8'd0, tim[PDC_TV_TMRD_MSB:PDC_TV_TMRD_LSB]};
  wire [NCK_W-1:0] t_mrr     = {8'd0, tim[PDC_TV_TMRR_MSB:PDC_TV_TMRR_LSB]};
  wire [NCK_W-1:0] t_mpc     = {8'd0, tim[PDC_TV_TMPC_MSB:PDC_TV_TMPC_LSB]};
  wire [NCK_W-1:0] t_wcks    = {8'd0, tim[PDC_TV_TWCKS_MSB:PDC_TV_TWCKS_LSB]};
  wire [NCK_W-1:0] t_xp      = {8'd0, tim[PDC_TV_TXP_MSB:PDC_TV_TXP_LSB]};
  wire [NCK_W-1:0] t_cke     = {8'd0, tim[PDC_TV_TCKE_MSB:PDC_TV_TCKE_LSB]};
  wire [NCK_W-1:0] t_sr      = {8'd0, tim[PDC_TV_TSR_MSB:PDC_TV_TSR_LSB]};
  wire [NCK_W-1:0] t_xsr     = tim[PDC_TV_TXSR_MSB:PDC_TV_TXSR_LSB];
  wire [NCK_W-1:0] t_xdsm    = tim[PDC_TV_TXDSM_MSB:PDC_TV_TXDSM_LSB];
  wire [NCK_W-1:0] t_zqlat   = {8'd0, tim[PDC_TV_TZQLAT_MSB:PDC_TV_TZQLAT_LSB]};
  wire [NCK_W-1:0] t_zqcal   = tim[PDC_TV_TZQCAL_MSB:PDC_TV_TZQCAL_LSB];

  // Load values per phase and auto-precharge limits, registered because the fields are
  // quasi-static. This keeps the adders out of the paths from the command slots.
  localparam integer LD_RCD = 0;
  localparam integer LD_RPPB = 1;
  localparam integer LD_RPAB = 2;
  localparam integer LD_RAS = 3;
  localparam integer LD_RC = 4;
  localparam integer LD_RRD = 5;
  localparam integer LD_FAW = 6;
  localparam integer LD_CCDS = 7;
  localparam integer LD_CCDL = 8;
  localparam integer LD_CCDMW = 9;
  localparam integer LD_RTP = 10;
  localparam integer LD_WTRS = 11;
  localparam integer LD_WTRL = 12;
  localparam integer LD_RTW = 13;
  localparam integer LD_WRPRE = 14;
  localparam integer LD_PBR2PBR = 15;
  localparam integer LD_PBR2ACT = 16;
  localparam integer LD_RFCPB = 17;
  localparam integer LD_RFCAB = 18;
  localparam integer LD_MRW = 19;
  localparam integer LD_MRD = 20;
  localparam integer LD_MRR = 21;
  localparam integer LD_MPC = 22;
  localparam integer LD_WCKS = 23;
  localparam integer LD_XP = 24;
  localparam integer LD_CKE = 25;
  localparam integer LD_SR = 26;
  localparam integer LD_XSR = 27;
  localparam integer LD_XDSM = 28;
  localparam integer LD_ZQLAT = 29;
  localparam integer LD_ZQCAL = 30;
  localparam integer LD_RTP_RP = 31;
  localparam integer LD_WRPRE_RP = 32;
  localparam integer NUM_LD = 33;

  reg [NCK_W-1:0] spacing_of [0:NUM_LD-1];

  always @(*) begin
    spacing_of[LD_RCD]      = t_rcd;
    spacing_of[LD_RPPB]     = t_rppb;
    spacing_of[LD_RPAB]     = t_rpab;
    spacing_of[LD_RAS]      = t_ras;
    spacing_of[LD_RC]       = t_rc;
    spacing_of[LD_RRD]      = t_rrd;
    spacing_of[LD_FAW]      = t_faw;
    spacing_of[LD_CCDS]     = t_ccds;
    spacing_of[LD_CCDL]     = t_ccdl;
    spacing_of[LD_CCDMW]    = t_ccdmw;
    spacing_of[LD_RTP]      = t_rtp;
    spacing_of[LD_WTRS]     = t_wtrs;
    spacing_of[LD_WTRL]     = t_wtrl;
    spacing_of[LD_RTW]      = t_rtw;
    spacing_of[LD_WRPRE]    = t_wrpre;
    spacing_of[LD_PBR2PBR]  = t_pbr2pbr;
    spacing_of[LD_PBR2ACT]  = t_pbr2act;
    spacing_of[LD_RFCPB]    = t_rfcpb;
    spacing_of[LD_RFCAB]    = t_rfcab;
    spacing_of[LD_MRW]      = t_mrw;
    spacing_of[LD_MRD]      = t_mrd;
    spacing_of[LD_MRR]      = t_mrr;
    spacing_of[LD_MPC]      = t_mpc;
    spacing_of[LD_WCKS]     = t_wcks;
    spacing_of[LD_XP]       = t_xp;
    spacing_of[LD_CKE]      = t_cke;
    spacing_of[LD_SR]       = t_sr;
    spacing_of[LD_XSR]      = t_xsr;
    spacing_of[LD_XDSM]     = t_xdsm;
    spacing_of[LD_ZQLAT]    = (t_mpc > t_zqlat) ? t_mpc : t_zqlat;
    spacing_of[LD_ZQCAL]    = t_zqcal;
    spacing_of[LD_RTP_RP]   = t_rtp + t_rppb;
    spacing_of[LD_WRPRE_RP] = t_wrpre + t_rppb;
  end

  reg [NCK_W-1:0] ld_val [0:1][0:NUM_LD-1];
  reg [NCK_W-1:0] rtp_lim [0:NUM_AT+1];
  reg [NCK_W-1:0] wrpre_lim [0:NUM_AT+1];

  integer v;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (v = 0; v < NUM_LD; v = v + 1) begin
        ld_val[0][v] <= NCK_ZERO;
        ld_val[1][v] <= NCK_ZERO;
      end
      for (v = 0; v < NUM_AT + 2; v = v + 1) begin
        rtp_lim[v]   <= NCK_ZERO;
        wrpre_lim[v] <= NCK_ZERO;
      end
    end else begin
      for (v = 0; v < NUM_LD; v = v + 1) begin
        ld_val[0][v] <= load_of(spacing_of[v], 1'b0);
        ld_val[1][v] <= load_of(spacing_of[v], 1'b1);
      end
      for (v = 0; v < NUM_AT + 2; v = v + 1) begin
        rtp_lim[v]   <= t_rtp + v[NCK_W-1:0];
        wrpre_lim[v] <= t_wrpre + v[NCK_W-1:0];
      end
    end
  end

  // command decode per slot
  wire [1:0]             slot_valid = {cmd_valid_ph1, cmd_valid_ph0};
  wire [1:0]             slot_go = {cmd_go_ph1, cmd_go_ph0};
  wire [`PDC_OP_W-1:0]   slot_op [0:1];
  wire [`PDC_BANK_W-1:0] slot_bank [0:1];
  wire [7:0]             slot_arg [0:1];
  wire [1:0]             slot_ap = {cmd_ap_ph1, cmd_ap_ph0};
  wire [1:0]             slot_pair = {cmd_pair_ph1, cmd_pair_ph0};

  assign slot_op[0]   = cmd_op_ph0;
  assign slot_op[1]   = cmd_op_ph1;
  assign slot_bank[0] = cmd_bank_ph0;
  assign slot_bank[1] = cmd_bank_ph1;
  assign slot_arg[0]  = cmd_row_ph0[7:0];
  assign slot_arg[1]  = cmd_row_ph1[7:0];

  wire unused_row = ^{cmd_row_ph0[`PDC_ROW_W-1:8], cmd_row_ph1[`PDC_ROW_W-1:8]};

  reg [1:0] dec_act1;
  reg [1:0] dec_act2;
  reg [1:0] dec_prepb;
  reg [1:0] dec_preab;
  reg [1:0] dec_refpb;
  reg [1:0] dec_refab;
  reg [1:0] dec_rd;
  reg [1:0] dec_wr;
  reg [1:0] dec_mwr;
  reg [1:0] dec_mrw2;
  reg [1:0] dec_mrr;
  reg [1:0] dec_cas;
  reg [1:0] dec_mpc;
  reg [1:0] dec_zq_start;
  reg [1:0] dec_zq_latch;
  reg [1:0] dec_sre;
  reg [1:0] dec_srx;
  reg [1:0] dec_pde;
  reg [1:0] dec_pdx;
  reg [1:0] dec_dse;
  reg [1:0] dec_dsx;

  integer s;
  always @(*) begin
    for (s = 0; s < 2; s = s + 1) begin
      dec_act1[s]     = slot_valid[s] && (slot_op[s] == PDC_OP_ACT1);
      dec_act2[s]     = slot_valid[s] && (slot_op[s] == PDC_OP_ACT2);
      dec_prepb[s]    = slot_valid[s] && (slot_op[s] == PDC_OP_PREPB);
      dec_preab[s]    = slot_valid[s] && (slot_op[s] == PDC_OP_PREAB);
      dec_refpb[s]    = slot_valid[s] && (slot_op[s] == PDC_OP_REFPB);
      dec_refab[s]    = slot_valid[s] && (slot_op[s] == PDC_OP_REFAB);
      dec_rd[s]       = slot_valid[s] && (slot_op[s] == PDC_OP_RD);
      dec_wr[s]       = slot_valid[s] && (slot_op[s] == PDC_OP_WR);
      dec_mwr[s]      = slot_valid[s] && (slot_op[s] == PDC_OP_MWR);
      dec_mrw2[s]     = slot_valid[s] && (slot_op[s] == PDC_OP_MRW2);
      dec_mrr[s]      = slot_valid[s] && (slot_op[s] == PDC_OP_MRR);
      dec_cas[s]      = slot_valid[s] && (slot_op[s] == PDC_OP_CAS);
      dec_mpc[s]      = slot_valid[s] && (slot_op[s] == PDC_OP_MPC);
      dec_zq_start[s] = dec_mpc[s] && (slot_arg[s] == PDC_MPC_ZQ_START);
      dec_zq_latch[s] = dec_mpc[s] && (slot_arg[s] == PDC_MPC_ZQ_LATCH);
      dec_sre[s]      = slot_valid[s] && (slot_op[s] == PDC_OP_SRE);
      dec_srx[s]      = slot_valid[s] && (slot_op[s] == PDC_OP_SRX);
      dec_pde[s]      = slot_valid[s] && (slot_op[s] == PDC_OP_PDE);
      dec_pdx[s]      = slot_valid[s] && (slot_op[s] == PDC_OP_PDX);
      dec_dse[s]      = slot_valid[s] && (slot_op[s] == PDC_OP_DSE);
      dec_dsx[s]      = slot_valid[s] && (slot_op[s] == PDC_OP_DSX);
    end
  end


  // The decoded commands are registered before they load the counters, so the counters
  // and the state see a command one cycle after it was sent. The loads are 2 nCK shorter to
  // make up for it. The pick keeps the spacings to the command of the last cycle itself.
  reg [1:0]             slot_pair_q;
  reg [`PDC_BANK_W-1:0] slot_bank_q [0:1];
  reg [1:0] is_act1;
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
  reg [1:0] is_dsx;

  integer sq;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_pair_q <= 2'b00;
      for (sq = 0; sq < 2; sq = sq + 1) begin
        slot_bank_q[sq] <= {`PDC_BANK_W{1'b0}};
      end
      is_act1 <= 2'b00;
      is_act2 <= 2'b00;
      is_prepb <= 2'b00;
      is_preab <= 2'b00;
      is_refpb <= 2'b00;
      is_refab <= 2'b00;
      is_rd <= 2'b00;
      is_wr <= 2'b00;
      is_mwr <= 2'b00;
      is_mrw2 <= 2'b00;
      is_mrr <= 2'b00;
      is_cas <= 2'b00;
      is_mpc <= 2'b00;
      is_zq_start <= 2'b00;
      is_zq_latch <= 2'b00;
      is_sre <= 2'b00;
      is_srx <= 2'b00;
      is_pde <= 2'b00;
      is_pdx <= 2'b00;
      is_dsx <= 2'b00;
    end else begin
      slot_pair_q <= slot_pair;
      for (sq = 0; sq < 2; sq = sq + 1) begin
        slot_bank_q[sq] <= slot_bank[sq];
      end
      is_act1 <= dec_act1;
      is_act2 <= dec_act2;
      is_prepb <= dec_prepb;
      is_preab <= dec_preab;
      is_refpb <= dec_refpb;
      is_refab <= dec_refab;
      is_rd <= dec_rd;
      is_wr <= dec_wr;
      is_mwr <= dec_mwr;
      is_mrw2 <= dec_mrw2;
      is_mrr <= dec_mrr;
      is_cas <= dec_cas;
      is_mpc <= dec_mpc;
      is_zq_start <= dec_zq_start;
      is_zq_latch <= dec_zq_latch;
      is_sre <= dec_sre;
      is_srx <= dec_srx;
      is_pde <= dec_pde;
      is_pdx <= dec_pdx;
      is_dsx <= dec_dsx;
    end
  end

  // Counters, one per constraint: channel, per bank group and per bank. Every counter is
  // kept as two registers, the count for the commands up to two cycles back and the load of the
  // commands of the last cycle, which are merged a cycle later. Readiness needs no maximum
  // either, because a count is within a limit when each of its parts is.
  localparam integer CT_RD = 0;
  localparam integer CT_WR = 1;
  localparam integer CT_RRD = 2;
  localparam integer CT_PBR = 3;
  localparam integer CT_ANY = 4;
  localparam integer CT_NMRW = 5;
  localparam integer CT_MRW = 6;
  localparam integer CT_ZQ = 7;
  localparam integer CT_CAS = 8;
  localparam integer CT_SR = 9;
  localparam integer CT_PD = 10;
  localparam integer CT_CK = 11;
  localparam integer CT_BG_RD = 12;
  localparam integer CT_BG_WR = CT_BG_RD + NUM_GROUPS;
  localparam integer CT_ACT = CT_BG_WR + NUM_GROUPS;
  localparam integer CT_PRE = CT_ACT + NUM_BANKS;
  localparam integer CT_COL = CT_PRE + NUM_BANKS;
  localparam integer CT_MWR = CT_COL + NUM_BANKS;
  localparam integer NUM_CT = CT_MWR + NUM_BANKS;

  // Loads of this cycle. The pick grants one row and one column command, never to one bank,
  // so at most one slot loads any counter and the slots are ORed. tRRD and the four-activate
  // window count from ACT1, so the second parts, which follow their first parts by exactly
  // 2 nCK, are spaced the same. A read or write loads the auto-precharge close of tRTP or
  // tWRPRE plus tRPpb for ACT whether or not it carried auto-precharge, because a later PREPB
  // cannot allow an earlier ACT.
  reg [NCK_W-1:0] load [0:NUM_CT-1];
  reg             hit;
  reg             pair_hit;
  reg             in_group;

  integer c;
  integer b;
  integer g;
  always @(*) begin
    for (c = 0; c < NUM_CT; c = c + 1) begin
      load[c] = NCK_ZERO;
    end
    for (c = 0; c < 2; c = c + 1) begin
      load[CT_RD]   = load[CT_RD] | (is_rd[c] ? ld_val[c][LD_CCDS] :
                                     (is_wr[c] || is_mwr[c]) ? ld_val[c][LD_WTRS] : NCK_ZERO);
      load[CT_WR]   = load[CT_WR] | ((is_wr[c] || is_mwr[c]) ? ld_val[c][LD_CCDS] :
                                     is_rd[c] ? ld_val[c][LD_RTW] : NCK_ZERO);
      load[CT_RRD]  = load[CT_RRD] | (is_act1[c] ? ld_val[c][LD_RRD] :
                                      is_refpb[c] ? ld_val[c][LD_PBR2ACT] : NCK_ZERO);
      load[CT_PBR]  = load[CT_PBR] | (is_refpb[c] ? ld_val[c][LD_PBR2PBR] : NCK_ZERO);
      load[CT_ANY]  = load[CT_ANY] | (is_refab[c] ? ld_val[c][LD_RFCAB] :
                                      is_mrr[c] ? ld_val[c][LD_MRR] :
                                      is_zq_latch[c] ? ld_val[c][LD_ZQLAT] :
                                      is_mpc[c] ? ld_val[c][LD_MPC] :
                                      is_srx[c] ? ld_val[c][LD_XSR] :
                                      is_pdx[c] ? ld_val[c][LD_XP] :
                                      is_dsx[c] ? ld_val[c][LD_XDSM] : NCK_ZERO);
      load[CT_NMRW] = load[CT_NMRW] | (is_mrw2[c] ? ld_val[c][LD_MRD] : NCK_ZERO);
      load[CT_MRW]  = load[CT_MRW] | (is_mrw2[c] ? ld_val[c][LD_MRW] : NCK_ZERO);
      load[CT_ZQ]   = load[CT_ZQ] | (is_zq_start[c] ? ld_val[c][LD_ZQCAL] : NCK_ZERO);
      load[CT_CAS]  = load[CT_CAS] | (is_cas[c] ? ld_val[c][LD_WCKS] : NCK_ZERO);
      load[CT_SR]   = load[CT_SR] | (is_sre[c] ? ld_val[c][LD_SR] : NCK_ZERO);
      load[CT_PD]   = load[CT_PD] | (is_pde[c] ? ld_val[c][LD_CKE] : NCK_ZERO);

      for (g = 0; g < NUM_GROUPS; g = g + 1) begin
        in_group = (slot_bank_q[c][`PDC_BANK_W-1 -: `PDC_BG_W] == g[`PDC_BG_W-1:0]);
        load[CT_BG_RD+g] = load[CT_BG_RD+g] |
                           (!in_group ? NCK_ZERO :
                            is_rd[c] ? ld_val[c][LD_CCDL] :
                            (is_wr[c] || is_mwr[c]) ? ld_val[c][LD_WTRL] : NCK_ZERO);
        load[CT_BG_WR+g] = load[CT_BG_WR+g] |
                           ((in_group && (is_wr[c] || is_mwr[c])) ? ld_val[c][LD_CCDL] : NCK_ZERO);
      end

      for (b = 0; b < NUM_BANKS; b = b + 1) begin
        hit = (slot_bank_q[c] == b[`PDC_BANK_W-1:0]);
        pair_hit = hit || (slot_pair_q[c] && (slot_bank_q[c] == (b[`PDC_BANK_W-1:0] ^ 4'd8)));
        load[CT_ACT+b] = load[CT_ACT+b] |
                         ((is_act2[c] && hit) ? ld_val[c][LD_RC] :
                          (is_prepb[c] && hit) ? ld_val[c][LD_RPPB] :
                          is_preab[c] ? ld_val[c][LD_RPAB] :
                          (is_refpb[c] && pair_hit) ? ld_val[c][LD_RFCPB] :
                          is_refab[c] ? ld_val[c][LD_RFCAB] :
                          (is_rd[c] && hit) ? ld_val[c][LD_RTP_RP] :
                          ((is_wr[c] || is_mwr[c]) && hit) ? ld_val[c][LD_WRPRE_RP] : NCK_ZERO);
        load[CT_PRE+b] = load[CT_PRE+b] |
                         ((is_act2[c] && hit) ? ld_val[c][LD_RAS] :
                          (is_rd[c] && hit) ? ld_val[c][LD_RTP] :
                          ((is_wr[c] || is_mwr[c]) && hit) ? ld_val[c][LD_WRPRE] : NCK_ZERO);
        load[CT_COL+b] = load[CT_COL+b] | ((is_act2[c] && hit) ? ld_val[c][LD_RCD] : NCK_ZERO);
        load[CT_MWR+b] = load[CT_MWR+b] | ((is_mwr[c] && hit) ? ld_val[c][LD_CCDMW] : NCK_ZERO);
      end
    end

    // The clock-stop hold keeps every command off for two cycles after the clock restarts.
    load[CT_CK] = pwr_clk_stop ? 16'd5 : NCK_ZERO;
  end

  reg [NCK_W-1:0] cnt [0:NUM_CT-1];
  reg [NCK_W-1:0] cnt_last [0:NUM_CT-1];

  // four-activate window of ACT1s, newest first, loaded in the cycle of the ACT1
  reg  [NCK_W-1:0] cnt_faw [0:3];
  wire             act1_any = |is_act1;
  wire [NCK_W-1:0] faw_new  = is_act1[1] ? ld_val[1][LD_FAW] : ld_val[0][LD_FAW];

  // Open rows, from the commands that went, slot 1 after slot 0. The state is updated at once
  // and read by the readiness one cycle later, together with the loads of the same commands.
  reg [NUM_BANKS-1:0] open_nxt;
  reg                 open_hit;

  integer k;
  integer ob;
  always @(*) begin
    open_nxt = bt_open;
    for (ob = 0; ob < NUM_BANKS; ob = ob + 1) begin
      for (k = 0; k < 2; k = k + 1) begin
        open_hit = (slot_bank[k] == ob[`PDC_BANK_W-1:0]);
        if (slot_go[k]) begin
          if (dec_act2[k] && open_hit) begin
            open_nxt[ob] = 1'b1;
          end
          if ((dec_prepb[k] && open_hit) || dec_preab[k]) begin
            open_nxt[ob] = 1'b0;
          end
          if ((dec_rd[k] || dec_wr[k] || dec_mwr[k]) && open_hit && slot_ap[k]) begin
            open_nxt[ob] = 1'b0;
          end
        end
      end
    end

    // reset pin low
    if (device_reset) begin
      open_nxt = {NUM_BANKS{1'b0}};
    end
  end

  // power and WCK state, from the commands that went
  reg [1:0] pwr_nxt;
  reg       wck_nxt;

  integer q;
  always @(*) begin
    pwr_nxt = bt_pwr_state;
    wck_nxt = bt_wck_on;
    for (q = 0; q < 2; q = q + 1) begin
      if (slot_go[q]) begin
        if (dec_cas[q]) begin
          wck_nxt = 1'b1;
        end
        if (dec_pde[q] || dec_sre[q] || dec_dse[q]) begin
          wck_nxt = 1'b0;
        end
        if (dec_pde[q]) begin
          pwr_nxt = ST_PD;
        end
        if (dec_sre[q] || dec_dsx[q]) begin
          pwr_nxt = ST_SR;
        end
        if (dec_dse[q]) begin
          pwr_nxt = ST_DS;
        end
        if (dec_pdx[q] || dec_srx[q]) begin
          pwr_nxt = ST_ACTIVE;
        end
      end
    end
    // A device whose reset pin is low leaves any low-power state and needs the init list again.
    if (device_reset) begin
      wck_nxt = 1'b0;
      pwr_nxt = ST_ACTIVE;
    end
  end

  // Readiness at each point. A count of c nCK from phase 0 of this cycle allows point p of
  // the next cycle when c <= p + 2, and a load of this cycle when it is at most p.
  function automatic ok_at;
    input [NCK_W-1:0] count;
    input [NCK_W-1:0] last;
    input [NCK_W-1:0] loaded;
    input [2:0]       at;
    begin
      ok_at = (count <= {{(NCK_W-3){1'b0}}, at} + NCK_TWO) &&
              (last <= {{(NCK_W-3){1'b0}}, at} + NCK_TWO) &&
              (loaded <= {{(NCK_W-3){1'b0}}, at});
    end
  endfunction

  reg [NUM_AT-1:0]    ct_ok [0:NUM_CT-1];
  reg [NUM_AT-1:0]    faw_ok;
  reg [NUM_AT-1:0]    gen_ok;
  reg [NUM_AT-1:0]    row_ok;
  reg [NUM_AT-1:0]    act_ch_ok;
  reg [NUM_AT-1:0]    rd_ch_ok;
  reg [NUM_AT-1:0]    wr_ch_ok;
  reg [NUM_AT-1:0]    cas_ok;
  reg [NUM_AT-1:0]    all_pre_ok;
  reg [NUM_AT-1:0]    all_act_ok;
  reg                 act_state;
  reg                 all_closed;
  reg [NUM_BANKS-1:0] b_act [0:NUM_AT-1];
  reg [NUM_BANKS-1:0] b_pre [0:NUM_AT-1];
  reg [NUM_BANKS-1:0] b_ref [0:NUM_AT-1];
  reg [NUM_BANKS-1:0] b_rd [0:NUM_AT-1];
  reg [NUM_BANKS-1:0] b_wr [0:NUM_AT-1];
  reg [NUM_BANKS-1:0] b_mwr [0:NUM_AT-1];
  reg [NUM_BANKS-1:0] b_rdap [0:NUM_AT-1];
  reg [NUM_BANKS-1:0] b_wrap [0:NUM_AT-1];
  reg [NUM_OPS-1:0]   op_ok [0:NUM_AT-1];
  reg [NUM_BANKS-1:0] act_ok;
  reg [NUM_BANKS-1:0] pre_ok;
  reg [NUM_BANKS-1:0] col_ok;

  integer p;
  integer n;
  always @(*) begin
    act_state = (bt_pwr_state == ST_ACTIVE);
    all_closed = (bt_open == {NUM_BANKS{1'b0}});

    for (n = 0; n < NUM_CT; n = n + 1) begin
      for (p = 0; p < NUM_AT; p = p + 1) begin
        ct_ok[n][p] = ok_at(cnt[n], cnt_last[n], load[n], p[2:0]);
      end
    end

    for (p = 0; p < NUM_AT; p = p + 1) begin
      faw_ok[p]    = act1_any ? (cnt_faw[2] <= p[NCK_W-1:0] + NCK_TWO) :
                                (cnt_faw[3] <= p[NCK_W-1:0] + NCK_TWO);
      gen_ok[p]    = ct_ok[CT_ANY][p] && ct_ok[CT_CK][p];
      row_ok[p]    = gen_ok[p] && ct_ok[CT_NMRW][p];
      act_ch_ok[p] = ct_ok[CT_RRD][p] && faw_ok[p];
      cas_ok[p]    = bt_wck_on && ct_ok[CT_CAS][p];

      rd_ch_ok[p]  = ct_ok[CT_RD][p];
      wr_ch_ok[p]  = ct_ok[CT_WR][p];
      for (n = 0; n < NUM_BANKS; n = n + 1) begin
        act_ok[n] = ct_ok[CT_ACT+n][p];
        pre_ok[n] = ct_ok[CT_PRE+n][p];
        col_ok[n] = ct_ok[CT_COL+n][p];
      end
      all_pre_ok[p] = &pre_ok;
      all_act_ok[p] = &act_ok;

      for (n = 0; n < NUM_BANKS; n = n + 1) begin
        b_act[p][n] = act_state && row_ok[p] && !bt_open[n] && act_ok[n] && act_ch_ok[p];
        b_pre[p][n] = act_state && row_ok[p] && pre_ok[n];
        b_ref[p][n] = act_state && row_ok[p] && !bt_open[n] && act_ok[n] && ct_ok[CT_PBR][p];
        b_rd[p][n]  = act_state && row_ok[p] && bt_open[n] && col_ok[n] && rd_ch_ok[p] &&
                      ct_ok[CT_BG_RD+n/4][p];
        b_wr[p][n]  = act_state && row_ok[p] && bt_open[n] && col_ok[n] && wr_ch_ok[p] &&
                      ct_ok[CT_BG_WR+n/4][p];
        b_mwr[p][n] = b_wr[p][n] && ct_ok[CT_MWR+n][p];
      end

      op_ok[p] = {NUM_OPS{1'b0}};
      op_ok[p][PDC_OP_PREAB] = act_state && row_ok[p] && all_pre_ok[p];
      op_ok[p][PDC_OP_REFAB] = act_state && row_ok[p] && all_closed && all_act_ok[p];
      op_ok[p][PDC_OP_MRW1]  = ((bt_pwr_state == ST_ACTIVE) || (bt_pwr_state == ST_SR)) && gen_ok[p] &&
                               ct_ok[CT_MRW][p];
      op_ok[p][PDC_OP_MRR]   = act_state && row_ok[p] && cas_ok[p];
      op_ok[p][PDC_OP_CAS]   = act_state && row_ok[p];
      op_ok[p][PDC_OP_MPC]   = act_state && row_ok[p];
      op_ok[p][PDC_OP_SRE]   = act_state && row_ok[p] && all_closed && all_act_ok[p];
      op_ok[p][PDC_OP_PDE]   = act_state && row_ok[p] && all_closed && all_act_ok[p];
      op_ok[p][PDC_OP_SRX]   = (bt_pwr_state == ST_SR) && row_ok[p] && ct_ok[CT_SR][p];
      op_ok[p][PDC_OP_DSE]   = (bt_pwr_state == ST_SR) && row_ok[p];
      op_ok[p][PDC_OP_PDX]   = (bt_pwr_state == ST_PD) && row_ok[p] && ct_ok[CT_PD][p];
      op_ok[p][PDC_OP_DSX]   = (bt_pwr_state == ST_DS) && row_ok[p];
    end

    // auto-precharge allowed where the bank's close would be legal anyway
    for (p = 0; p < NUM_AT; p = p + 1) begin
      for (n = 0; n < NUM_BANKS; n = n + 1) begin
        b_rdap[p][n] = (cnt[CT_PRE+n] <= rtp_lim[p+2]) && (cnt_last[CT_PRE+n] <= rtp_lim[p+2]) &&
                       (load[CT_PRE+n] <= rtp_lim[p]);
        b_wrap[p][n] = (cnt[CT_PRE+n] <= wrpre_lim[p+2]) &&
                       (cnt_last[CT_PRE+n] <= wrpre_lim[p+2]) && (load[CT_PRE+n] <= wrpre_lim[p]);
      end
    end
  end

  // Commands of this cycle that the readiness for the pick and for candidacy cannot see yet,
  // because their loads come one cycle later. We hold back what they could forbid, a bank
  // at a time, for that one cycle. The issue stage needs no such term, because the pick masks
  // the grant before it exactly.
  reg [NUM_BANKS-1:0] now_row_bank;
  reg [NUM_BANKS-1:0] now_col_bank;
  reg [NUM_BANKS-1:0] now_mwr_bank;
  reg                 now_refpb;
  reg                 now_rd;
  reg                 now_wr;
  reg                 now_alone;
  reg                 now_any;

  integer nb;
  integer ns;
  always @(*) begin
    now_row_bank = {NUM_BANKS{1'b0}};
    now_col_bank = {NUM_BANKS{1'b0}};
    now_mwr_bank = {NUM_BANKS{1'b0}};
    now_refpb    = |dec_refpb;
    now_rd       = |dec_rd;
    now_wr       = |(dec_wr | dec_mwr);
    now_alone    = |(dec_refab | dec_preab | dec_mrw2 | dec_mrr | dec_cas | dec_mpc | dec_sre |
                     dec_srx | dec_pde | dec_pdx | dec_dsx);
    now_any      = |slot_valid;
    for (nb = 0; nb < NUM_BANKS; nb = nb + 1) begin
      for (ns = 0; ns < 2; ns = ns + 1) begin
        if (slot_bank[ns] == nb[`PDC_BANK_W-1:0]) begin
          now_row_bank[nb] = now_row_bank[nb] | dec_act2[ns] | dec_prepb[ns] | dec_refpb[ns];
          now_col_bank[nb] = now_col_bank[nb] | dec_rd[ns] | dec_wr[ns] | dec_mwr[ns];
          now_mwr_bank[nb] = now_mwr_bank[nb] | dec_mwr[ns];
        end
        if (slot_pair[ns] && (slot_bank[ns] == (nb[`PDC_BANK_W-1:0] ^ 4'd8))) begin
          now_row_bank[nb] = now_row_bank[nb] | dec_refpb[ns];
        end
      end
    end
  end

  wire [NUM_BANKS-1:0] keep_row = ~(now_row_bank | now_col_bank) & {NUM_BANKS{!now_alone}};
  wire [NUM_BANKS-1:0] keep_act = keep_row & {NUM_BANKS{!now_refpb}};
  wire [NUM_BANKS-1:0] keep_rd  = ~now_row_bank & {NUM_BANKS{!now_alone && !now_wr}};
  wire [NUM_BANKS-1:0] keep_wr  = ~now_row_bank & {NUM_BANKS{!now_alone && !now_rd}};
  wire [NUM_BANKS-1:0] keep_mwr = keep_wr & ~now_mwr_bank;
  wire [NUM_OPS-1:0]   keep_op  = {NUM_OPS{!now_any}};

  // registers
  integer r;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (r = 0; r < NUM_CT; r = r + 1) begin
        cnt[r]      <= NCK_ZERO;
        cnt_last[r] <= NCK_ZERO;
      end
      for (r = 0; r < 4; r = r + 1) begin
        cnt_faw[r] <= NCK_ZERO;
      end
      bt_open        <= {NUM_BANKS{1'b0}};
      bt_pwr_state   <= ST_ACTIVE;
      bt_wck_on      <= 1'b0;
      bt_banks_idle  <= 1'b0;
      bt_pre_rdy_ph0 <= {NUM_BANKS{1'b0}};
      bt_pre_rdy     <= {NUM_BANKS{1'b0}};
      bt_ref_rdy_ph0 <= {NUM_BANKS{1'b0}};
      bt_ref_rdy     <= {NUM_BANKS{1'b0}};
      bt_act_cnd_ph0 <= {NUM_BANKS{1'b0}};
      bt_act_cnd     <= {NUM_BANKS{1'b0}};
      bt_pre_cnd_ph0 <= {NUM_BANKS{1'b0}};
      bt_pre_cnd     <= {NUM_BANKS{1'b0}};
      bt_rd_cnd_ph0  <= {NUM_BANKS{1'b0}};
      bt_rd_cnd      <= {NUM_BANKS{1'b0}};
      bt_wr_cnd_ph0  <= {NUM_BANKS{1'b0}};
      bt_wr_cnd      <= {NUM_BANKS{1'b0}};
      bt_mwr_cnd_ph0 <= {NUM_BANKS{1'b0}};
      bt_mwr_cnd     <= {NUM_BANKS{1'b0}};
      bt_wck_cnd_ph0 <= 1'b0;
      bt_wck_cnd     <= 1'b0;
      bt_rdap_cnd    <= {NUM_BANKS{1'b0}};
      bt_wrap_cnd    <= {NUM_BANKS{1'b0}};
      bt_act_ph0     <= {NUM_BANKS{1'b0}};
      bt_act_ph1     <= {NUM_BANKS{1'b0}};
      bt_pre_ph0     <= {NUM_BANKS{1'b0}};
      bt_pre_ph1     <= {NUM_BANKS{1'b0}};
      bt_ref_ph0     <= {NUM_BANKS{1'b0}};
      bt_ref_ph1     <= {NUM_BANKS{1'b0}};
      bt_rd_ph0      <= {NUM_BANKS{1'b0}};
      bt_rd_ph1      <= {NUM_BANKS{1'b0}};
      bt_wr_ph0      <= {NUM_BANKS{1'b0}};
      bt_wr_ph1      <= {NUM_BANKS{1'b0}};
      bt_mwr_ph0     <= {NUM_BANKS{1'b0}};
      bt_mwr_ph1     <= {NUM_BANKS{1'b0}};
      bt_rdap_ph0    <= {NUM_BANKS{1'b0}};
      bt_rdap_ph1    <= {NUM_BANKS{1'b0}};
      bt_wrap_ph0    <= {NUM_BANKS{1'b0}};
      bt_wrap_ph1    <= {NUM_BANKS{1'b0}};
      bt_op_rdy_ph0  <= {NUM_OPS{1'b0}};
      bt_op_rdy      <= {NUM_OPS{1'b0}};
      bt_op_ph0      <= {NUM_OPS{1'b0}};
      bt_op_ph1      <= {NUM_OPS{1'b0}};
      bt_zql_rdy_ph0 <= 1'b0;
      bt_zql_rdy     <= 1'b0;
      bt_zql_ph0     <= 1'b0;
      bt_zql_ph1     <= 1'b0;
      bt_wck_ph0     <= 1'b0;
      bt_wck_ph1     <= 1'b0;
    end else begin
      for (r = 0; r < NUM_CT; r = r + 1) begin
        cnt[r]      <= count_down((cnt[r] > cnt_last[r]) ? cnt[r] : cnt_last[r]);
        cnt_last[r] <= load[r];
      end
      cnt_faw[0] <= act1_any ? faw_new : count_down(cnt_faw[0]);
      cnt_faw[1] <= count_down(act1_any ? cnt_faw[0] : cnt_faw[1]);
      cnt_faw[2] <= count_down(act1_any ? cnt_faw[1] : cnt_faw[2]);
      cnt_faw[3] <= count_down(act1_any ? cnt_faw[2] : cnt_faw[3]);
      bt_open        <= open_nxt;
      bt_pwr_state   <= pwr_nxt;
      bt_wck_on      <= wck_nxt;
      bt_banks_idle  <= (open_nxt == {NUM_BANKS{1'b0}}) && all_act_ok[AT_PH0];
      bt_pre_rdy_ph0 <= b_pre[AT_PICK_PH0] & keep_row;
      bt_pre_rdy     <= b_pre[AT_PICK_PH1] & keep_row;
      bt_ref_rdy_ph0 <= b_ref[AT_PICK_PH0] & keep_act;
      bt_ref_rdy     <= b_ref[AT_PICK_PH1] & keep_act;
      bt_act_cnd_ph0 <= b_act[AT_CND_PH0] & keep_act;
      bt_act_cnd     <= b_act[AT_CND_PH1] & keep_act;
      bt_pre_cnd_ph0 <= b_pre[AT_CND_PH0] & keep_row;
      bt_pre_cnd     <= b_pre[AT_CND_PH1] & keep_row;
      bt_rd_cnd_ph0  <= b_rd[AT_CND_PH0] & keep_rd;
      bt_rd_cnd      <= b_rd[AT_CND_PH1] & keep_rd;
      bt_wr_cnd_ph0  <= b_wr[AT_CND_PH0] & keep_wr;
      bt_wr_cnd      <= b_wr[AT_CND_PH1] & keep_wr;
      bt_mwr_cnd_ph0 <= b_mwr[AT_CND_PH0] & keep_mwr;
      bt_mwr_cnd     <= b_mwr[AT_CND_PH1] & keep_mwr;
      bt_wck_cnd_ph0 <= cas_ok[AT_CND_PH0] && !now_alone;
      bt_wck_cnd     <= cas_ok[AT_CND_PH1] && !now_alone;
      bt_rdap_cnd    <= b_rdap[AT_CND_PH1];
      bt_wrap_cnd    <= b_wrap[AT_CND_PH1];
      bt_act_ph0     <= b_act[AT_PH0];
      bt_act_ph1     <= b_act[AT_PH1];
      bt_pre_ph0     <= b_pre[AT_PH0];
      bt_pre_ph1     <= b_pre[AT_PH1];
      bt_ref_ph0     <= b_ref[AT_PH0];
      bt_ref_ph1     <= b_ref[AT_PH1];
      bt_rd_ph0      <= b_rd[AT_PH0];
      bt_rd_ph1      <= b_rd[AT_PH1];
      bt_wr_ph0      <= b_wr[AT_PH0];
      bt_wr_ph1      <= b_wr[AT_PH1];
      bt_mwr_ph0     <= b_mwr[AT_PH0];
      bt_mwr_ph1     <= b_mwr[AT_PH1];
      bt_rdap_ph0    <= b_rdap[AT_PH0];
      bt_rdap_ph1    <= b_rdap[AT_PH1];
      bt_wrap_ph0    <= b_wrap[AT_PH0];
      bt_wrap_ph1    <= b_wrap[AT_PH1];
      bt_op_rdy_ph0  <= op_ok[AT_PICK_PH0] & keep_op;
      bt_op_rdy      <= op_ok[AT_PICK_PH1] & keep_op;
      bt_op_ph0      <= op_ok[AT_PH0];
      bt_op_ph1      <= op_ok[AT_PH1];
      bt_zql_rdy_ph0 <= ct_ok[CT_ZQ][AT_PICK_PH0] && !now_any;
      bt_zql_rdy     <= ct_ok[CT_ZQ][AT_PICK_PH1] && !now_any;
      bt_zql_ph0     <= ct_ok[CT_ZQ][AT_PH0];
      bt_zql_ph1     <= ct_ok[CT_ZQ][AT_PH1];
      bt_wck_ph0     <= cas_ok[AT_PH0];
      bt_wck_ph1     <= cas_ok[AT_PH1];
    end
  end

endmodule
