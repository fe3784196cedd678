`include "pdc_widths.vh"

// Bank machines and device timers of one channel
//
// We keep one down-counter per constraint, in nCK left from phase 0 of the current cycle. The
// commands of the issue stage that went are decoded and registered, and a command in phase q
// with a spacing of t loads t + q - 4 in the next cycle, because the counter is first seen two
// cycles after the command. Readiness is registered for six points, from phase 0 of the next
// cycle to phase 1 three cycles ahead, for the issue stage, the pick and candidacy.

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
  output reg  [`PDC_NUM_BANKS-1:0]  bt_rdap_cnd_ph0,
  output reg  [`PDC_NUM_BANKS-1:0]  bt_rdap_cnd,
  output reg  [`PDC_NUM_BANKS-1:0]  bt_wrap_cnd_ph0,
  output reg  [`PDC_NUM_BANKS-1:0]  bt_wrap_cnd,
  output reg  [`PDC_NUM_BANKS-1:0]  bt_rdap_two_cnd_ph0,
  output reg  [`PDC_NUM_BANKS-1:0]  bt_rdap_two_cnd,
  output reg  [`PDC_NUM_BANKS-1:0]  bt_wrap_two_cnd_ph0,
  output reg  [`PDC_NUM_BANKS-1:0]  bt_wrap_two_cnd,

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
  output wire                       bt_banks_idle,
  output reg  [`PDC_DEV_STATE_W-1:0] bt_pwr_state
);

`include "pdc_params.vh"
`include "pdc_dfi.vh"
`include "pdc_regmap.vh"
`include "pdc_sched_kinds.vh"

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

  localparam integer STATE_W = `PDC_DEV_STATE_W;

  localparam [STATE_W-1:0] ST_ACTIVE = 0;
  localparam [STATE_W-1:0] ST_PD     = 1;
  localparam [STATE_W-1:0] ST_SR     = 2;
  localparam [STATE_W-1:0] ST_DS     = 3;

  // two command slots a cycle, one per phase
  localparam integer SLOTS = 2;

  // readiness points and the MPC argument
  localparam integer AT_W      = 3;
  localparam integer MPC_ARG_W = 8;

  // Most timing fields are one byte wide and are widened to the counter width.
  localparam integer TV_BYTE_W = 8;

  // The clock-stop hold keeps every command off for two cycles after the clock restarts.
  localparam [NCK_W-1:0] CK_STOP_LOAD = 5;

  localparam integer BANKS_PER_GROUP = NUM_BANKS / NUM_GROUPS;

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

  function automatic [NCK_W-1:0] byte_field;
    input [TV_BYTE_W-1:0] field;
    begin
      byte_field = {{(NCK_W-TV_BYTE_W){1'b0}}, field};
    end
  endfunction

  function automatic [NCK_W-1:0] load_if;
    input             cond;
    input [NCK_W-1:0] value;
    begin
      load_if = cond ? value : NCK_ZERO;
    end
  endfunction

  // timing fields
  wire [NCK_W-1:0] bt_trcd     = byte_field(tim[PDC_TV_TRCD_MSB:PDC_TV_TRCD_LSB]);
  wire [NCK_W-1:0] bt_trppb    = byte_field(tim[PDC_TV_TRPPB_MSB:PDC_TV_TRPPB_LSB]);
  wire [NCK_W-1:0] bt_trpab    = byte_field(tim[PDC_TV_TRPAB_MSB:PDC_TV_TRPAB_LSB]);
  wire [NCK_W-1:0] bt_tras     = byte_field(tim[PDC_TV_TRAS_MSB:PDC_TV_TRAS_LSB]);
  wire [NCK_W-1:0] bt_trc      = byte_field(tim[PDC_TV_TRC_MSB:PDC_TV_TRC_LSB]);
  wire [NCK_W-1:0] bt_trrd     = byte_field(tim[PDC_TV_TRRD_MSB:PDC_TV_TRRD_LSB]);
  wire [NCK_W-1:0] bt_tfaw     = byte_field(tim[PDC_TV_TFAW_MSB:PDC_TV_TFAW_LSB]);
  wire [NCK_W-1:0] bt_tccds    = byte_field(tim[PDC_TV_TCCDS_MSB:PDC_TV_TCCDS_LSB]);
  wire [NCK_W-1:0] bt_tccdl    = byte_field(tim[PDC_TV_TCCDL_MSB:PDC_TV_TCCDL_LSB]);
  wire [NCK_W-1:0] bt_tccdmw   = byte_field(tim[PDC_TV_TCCDMW_MSB:PDC_TV_TCCDMW_LSB]);
  wire [NCK_W-1:0] bt_trtp     = byte_field(tim[PDC_TV_TRTP_MSB:PDC_TV_TRTP_LSB]);
  wire [NCK_W-1:0] bt_twtrs    = byte_field(tim[PDC_TV_TWTRS_MSB:PDC_TV_TWTRS_LSB]);
  wire [NCK_W-1:0] bt_twtrl    = byte_field(tim[PDC_TV_TWTRL_MSB:PDC_TV_TWTRL_LSB]);
  wire [NCK_W-1:0] bt_trtw     = byte_field(tim[PDC_TV_TRTW_MSB:PDC_TV_TRTW_LSB]);
  wire [NCK_W-1:0] bt_twrpre   = byte_field(tim[PDC_TV_TWRPRE_MSB:PDC_TV_TWRPRE_LSB]);
  wire [NCK_W-1:0] bt_tpbr2pbr = byte_field(tim[PDC_TV_TPBR2PBR_MSB:PDC_TV_TPBR2PBR_LSB]);
  wire [NCK_W-1:0] bt_tpbr2act = byte_field(tim[PDC_TV_TPBR2ACT_MSB:PDC_TV_TPBR2ACT_LSB]);
  wire [NCK_W-1:0] bt_trfcpb   = tim[PDC_TV_TRFCPB_MSB:PDC_TV_TRFCPB_LSB];
  wire [NCK_W-1:0] bt_trfcab   = tim[PDC_TV_TRFCAB_MSB:PDC_TV_TRFCAB_LSB];
  wire [NCK_W-1:0] bt_tmrw     = byte_field(tim[PDC_TV_TMRW_MSB:PDC_TV_TMRW_LSB]);
  wire [NCK_W-1:0] bt_tmrd     = byte_field(tim[PDC_TV_TMRD_MSB:PDC_TV_TMRD_LSB]);
  wire [NCK_W-1:0] bt_tmrr     = byte_field(tim[PDC_TV_TMRR_MSB:PDC_TV_TMRR_LSB]);
  wire [NCK_W-1:0] bt_tmpc     = byte_field(tim[PDC_TV_TMPC_MSB:PDC_TV_TMPC_LSB]);
  wire [NCK_W-1:0] bt_twcks    = byte_field(tim[PDC_TV_TWCKS_MSB:PDC_TV_TWCKS_LSB]);
  wire [NCK_W-1:0] bt_txp      = byte_field(tim[PDC_TV_TXP_MSB:PDC_TV_TXP_LSB]);
  wire [NCK_W-1:0] bt_tcke     = byte_field(tim[PDC_TV_TCKE_MSB:PDC_TV_TCKE_LSB]);
  wire [NCK_W-1:0] bt_tsr      = byte_field(tim[PDC_TV_TSR_MSB:PDC_TV_TSR_LSB]);
  wire [NCK_W-1:0] bt_txsr     = tim[PDC_TV_TXSR_MSB:PDC_TV_TXSR_LSB];
  wire [NCK_W-1:0] bt_txdsm    = tim[PDC_TV_TXDSM_MSB:PDC_TV_TXDSM_LSB];
  wire [NCK_W-1:0] bt_tzqlat   = byte_field(tim[PDC_TV_TZQLAT_MSB:PDC_TV_TZQLAT_LSB]);
  wire [NCK_W-1:0] bt_tzqcal   = tim[PDC_TV_TZQCAL_MSB:PDC_TV_TZQCAL_LSB];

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

  reg [NCK_W-1:0] bt_spacing [0:NUM_LD-1];

  always @(*) begin
    bt_spacing[LD_RCD]      = bt_trcd;
    bt_spacing[LD_RPPB]     = bt_trppb;
    bt_spacing[LD_RPAB]     = bt_trpab;
    bt_spacing[LD_RAS]      = bt_tras;
    bt_spacing[LD_RC]       = bt_trc;
    bt_spacing[LD_RRD]      = bt_trrd;
    bt_spacing[LD_FAW]      = bt_tfaw;
    bt_spacing[LD_CCDS]     = bt_tccds;
    bt_spacing[LD_CCDL]     = bt_tccdl;
    bt_spacing[LD_CCDMW]    = bt_tccdmw;
    bt_spacing[LD_RTP]      = bt_trtp;
    bt_spacing[LD_WTRS]     = bt_twtrs;
    bt_spacing[LD_WTRL]     = bt_twtrl;
    bt_spacing[LD_RTW]      = bt_trtw;
    bt_spacing[LD_WRPRE]    = bt_twrpre;
    bt_spacing[LD_PBR2PBR]  = bt_tpbr2pbr;
    bt_spacing[LD_PBR2ACT]  = bt_tpbr2act;
    bt_spacing[LD_RFCPB]    = bt_trfcpb;
    bt_spacing[LD_RFCAB]    = bt_trfcab;
    bt_spacing[LD_MRW]      = bt_tmrw;
    bt_spacing[LD_MRD]      = bt_tmrd;
    bt_spacing[LD_MRR]      = bt_tmrr;
    bt_spacing[LD_MPC]      = bt_tmpc;
    bt_spacing[LD_WCKS]     = bt_twcks;
    bt_spacing[LD_XP]       = bt_txp;
    bt_spacing[LD_CKE]      = bt_tcke;
    bt_spacing[LD_SR]       = bt_tsr;
    bt_spacing[LD_XSR]      = bt_txsr;
    bt_spacing[LD_XDSM]     = bt_txdsm;
    bt_spacing[LD_ZQLAT]    = (bt_tmpc > bt_tzqlat) ? bt_tmpc : bt_tzqlat;
    bt_spacing[LD_ZQCAL]    = bt_tzqcal;
    bt_spacing[LD_RTP_RP]   = bt_trtp + bt_trppb;
    bt_spacing[LD_WRPRE_RP] = bt_twrpre + bt_trppb;
  end

  reg [NCK_W-1:0] bt_load_val_q [0:SLOTS-1][0:NUM_LD-1];
  reg [NCK_W-1:0] bt_rtp_limit_q [0:NUM_AT+1];
  reg [NCK_W-1:0] bt_wrpre_limit_q [0:NUM_AT+1];

  // limits of the candidacy points shifted by tCCD_L, for the second column of an entry
  localparam integer TWO_LIMITS = 4;

  reg [NCK_W-1:0] bt_rtp_two_limit_q [0:TWO_LIMITS-1];
  reg [NCK_W-1:0] bt_wrpre_two_limit_q [0:TWO_LIMITS-1];

  // tCCD_L of a column in slot q against its group at the candidacy points
  reg [1:0] bt_ccdl_far_q [0:SLOTS-1];

  integer v;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bt_ccdl_far_q[0] <= 2'b00;
      bt_ccdl_far_q[1] <= 2'b00;
      for (v = 0; v < NUM_LD; v = v + 1) begin
        bt_load_val_q[0][v] <= NCK_ZERO;
        bt_load_val_q[1][v] <= NCK_ZERO;
      end
      for (v = 0; v < NUM_AT + 2; v = v + 1) begin
        bt_rtp_limit_q[v]   <= NCK_ZERO;
        bt_wrpre_limit_q[v] <= NCK_ZERO;
      end
      for (v = 0; v < TWO_LIMITS; v = v + 1) begin
        bt_rtp_two_limit_q[v]   <= NCK_ZERO;
        bt_wrpre_two_limit_q[v] <= NCK_ZERO;
      end
    end else begin
      for (v = 0; v < SLOTS; v = v + 1) begin
        bt_ccdl_far_q[v][0] <= bt_tccdl + v[NCK_W-1:0] > AT_CND_PH0[NCK_W-1:0] + NCK_TWO;
        bt_ccdl_far_q[v][1] <= bt_tccdl + v[NCK_W-1:0] > AT_CND_PH1[NCK_W-1:0] + NCK_TWO;
      end
      for (v = 0; v < NUM_LD; v = v + 1) begin
        bt_load_val_q[0][v] <= load_of(bt_spacing[v], 1'b0);
        bt_load_val_q[1][v] <= load_of(bt_spacing[v], 1'b1);
      end
      for (v = 0; v < NUM_AT + 2; v = v + 1) begin
        bt_rtp_limit_q[v]   <= bt_trtp + v[NCK_W-1:0];
        bt_wrpre_limit_q[v] <= bt_twrpre + v[NCK_W-1:0];
      end
      for (v = 0; v < TWO_LIMITS; v = v + 1) begin
        bt_rtp_two_limit_q[v]   <= bt_trtp + bt_tccdl + AT_CND_PH0[NCK_W-1:0] + v[NCK_W-1:0];
        bt_wrpre_two_limit_q[v] <= bt_twrpre + bt_tccdl + AT_CND_PH0[NCK_W-1:0] + v[NCK_W-1:0];
      end
    end
  end

  // Command decode per slot, in the issue stage (_s2). Only commands that went are decoded. A
  // grant that the issue stage dropped must load nothing, because its load would hold back the
  // same command when the pick grants it again, and from tCCD_L = 5 on that repeats for good.
  wire [SLOTS-1:0]       bt_sent_s2 = {cmd_valid_ph1 && cmd_go_ph1, cmd_valid_ph0 && cmd_go_ph0};
  wire [`PDC_OP_W-1:0]   bt_op_s2 [0:SLOTS-1];
  wire [`PDC_BANK_W-1:0] bt_bank_s2 [0:SLOTS-1];
  wire [MPC_ARG_W-1:0]   bt_arg_s2 [0:SLOTS-1];
  wire [SLOTS-1:0]       bt_ap_s2 = {cmd_ap_ph1, cmd_ap_ph0};
  wire [SLOTS-1:0]       bt_pair_s2 = {cmd_pair_ph1, cmd_pair_ph0};

  assign bt_op_s2[0]   = cmd_op_ph0;
  assign bt_op_s2[1]   = cmd_op_ph1;
  assign bt_bank_s2[0] = cmd_bank_ph0;
  assign bt_bank_s2[1] = cmd_bank_ph1;
  assign bt_arg_s2[0]  = cmd_row_ph0[MPC_ARG_W-1:0];
  assign bt_arg_s2[1]  = cmd_row_ph1[MPC_ARG_W-1:0];

  wire unused_row_msb = ^{cmd_row_ph0[`PDC_ROW_W-1:MPC_ARG_W], cmd_row_ph1[`PDC_ROW_W-1:MPC_ARG_W]};

  reg [SLOTS-1:0] bt_act1_s2;
  reg [SLOTS-1:0] bt_act2_s2;
  reg [SLOTS-1:0] bt_prepb_s2;
  reg [SLOTS-1:0] bt_preab_s2;
  reg [SLOTS-1:0] bt_refpb_s2;
  reg [SLOTS-1:0] bt_refab_s2;
  reg [SLOTS-1:0] bt_rd_s2;
  reg [SLOTS-1:0] bt_wr_s2;
  reg [SLOTS-1:0] bt_mwr_s2;
  reg [SLOTS-1:0] bt_mrw2_s2;
  reg [SLOTS-1:0] bt_mrr_s2;
  reg [SLOTS-1:0] bt_cas_s2;
  reg [SLOTS-1:0] bt_mpc_s2;
  reg [SLOTS-1:0] bt_zq_start_s2;
  reg [SLOTS-1:0] bt_zq_latch_s2;
  reg [SLOTS-1:0] bt_sre_s2;
  reg [SLOTS-1:0] bt_srx_s2;
  reg [SLOTS-1:0] bt_pde_s2;
  reg [SLOTS-1:0] bt_pdx_s2;
  reg [SLOTS-1:0] bt_dse_s2;
  reg [SLOTS-1:0] bt_dsx_s2;

  integer s;
  always @(*) begin
    for (s = 0; s < SLOTS; s = s + 1) begin
      bt_act1_s2[s]     = bt_sent_s2[s] && (bt_op_s2[s] == PDC_OP_ACT1);
      bt_act2_s2[s]     = bt_sent_s2[s] && (bt_op_s2[s] == PDC_OP_ACT2);
      bt_prepb_s2[s]    = bt_sent_s2[s] && (bt_op_s2[s] == PDC_OP_PREPB);
      bt_preab_s2[s]    = bt_sent_s2[s] && (bt_op_s2[s] == PDC_OP_PREAB);
      bt_refpb_s2[s]    = bt_sent_s2[s] && (bt_op_s2[s] == PDC_OP_REFPB);
      bt_refab_s2[s]    = bt_sent_s2[s] && (bt_op_s2[s] == PDC_OP_REFAB);
      bt_rd_s2[s]       = bt_sent_s2[s] && (bt_op_s2[s] == PDC_OP_RD);
      bt_wr_s2[s]       = bt_sent_s2[s] && (bt_op_s2[s] == PDC_OP_WR);
      bt_mwr_s2[s]      = bt_sent_s2[s] && (bt_op_s2[s] == PDC_OP_MWR);
      bt_mrw2_s2[s]     = bt_sent_s2[s] && (bt_op_s2[s] == PDC_OP_MRW2);
      bt_mrr_s2[s]      = bt_sent_s2[s] && (bt_op_s2[s] == PDC_OP_MRR);
      bt_cas_s2[s]      = bt_sent_s2[s] && (bt_op_s2[s] == PDC_OP_CAS);
      bt_mpc_s2[s]      = bt_sent_s2[s] && (bt_op_s2[s] == PDC_OP_MPC);
      bt_zq_start_s2[s] = bt_mpc_s2[s] && (bt_arg_s2[s] == PDC_MPC_ZQ_START);
      bt_zq_latch_s2[s] = bt_mpc_s2[s] && (bt_arg_s2[s] == PDC_MPC_ZQ_LATCH);
      bt_sre_s2[s]      = bt_sent_s2[s] && (bt_op_s2[s] == PDC_OP_SRE);
      bt_srx_s2[s]      = bt_sent_s2[s] && (bt_op_s2[s] == PDC_OP_SRX);
      bt_pde_s2[s]      = bt_sent_s2[s] && (bt_op_s2[s] == PDC_OP_PDE);
      bt_pdx_s2[s]      = bt_sent_s2[s] && (bt_op_s2[s] == PDC_OP_PDX);
      bt_dse_s2[s]      = bt_sent_s2[s] && (bt_op_s2[s] == PDC_OP_DSE);
      bt_dsx_s2[s]      = bt_sent_s2[s] && (bt_op_s2[s] == PDC_OP_DSX);
    end
  end


  // The decoded commands are registered (_s3) before they load the counters, so the counters
  // see a command one cycle after it was sent, and the loads are 2 nCK shorter to make up for
  // it. The pick keeps the spacings to the command of the last cycle itself.
  reg [SLOTS-1:0]       bt_pair_s3;
  reg [`PDC_BANK_W-1:0] bt_bank_s3 [0:SLOTS-1];
  reg [SLOTS-1:0] bt_act1_s3;
  reg [SLOTS-1:0] bt_act2_s3;
  reg [SLOTS-1:0] bt_prepb_s3;
  reg [SLOTS-1:0] bt_preab_s3;
  reg [SLOTS-1:0] bt_refpb_s3;
  reg [SLOTS-1:0] bt_refab_s3;
  reg [SLOTS-1:0] bt_rd_s3;
  reg [SLOTS-1:0] bt_wr_s3;
  reg [SLOTS-1:0] bt_mwr_s3;
  reg [SLOTS-1:0] bt_mrw2_s3;
  reg [SLOTS-1:0] bt_mrr_s3;
  reg [SLOTS-1:0] bt_cas_s3;
  reg [SLOTS-1:0] bt_mpc_s3;
  reg [SLOTS-1:0] bt_zq_start_s3;
  reg [SLOTS-1:0] bt_zq_latch_s3;
  reg [SLOTS-1:0] bt_sre_s3;
  reg [SLOTS-1:0] bt_srx_s3;
  reg [SLOTS-1:0] bt_pde_s3;
  reg [SLOTS-1:0] bt_pdx_s3;
  reg [SLOTS-1:0] bt_dsx_s3;

  integer sq;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bt_pair_s3 <= {SLOTS{1'b0}};
      for (sq = 0; sq < SLOTS; sq = sq + 1) begin
        bt_bank_s3[sq] <= {`PDC_BANK_W{1'b0}};
      end
      bt_act1_s3 <= {SLOTS{1'b0}};
      bt_act2_s3 <= {SLOTS{1'b0}};
      bt_prepb_s3 <= {SLOTS{1'b0}};
      bt_preab_s3 <= {SLOTS{1'b0}};
      bt_refpb_s3 <= {SLOTS{1'b0}};
      bt_refab_s3 <= {SLOTS{1'b0}};
      bt_rd_s3 <= {SLOTS{1'b0}};
      bt_wr_s3 <= {SLOTS{1'b0}};
      bt_mwr_s3 <= {SLOTS{1'b0}};
      bt_mrw2_s3 <= {SLOTS{1'b0}};
      bt_mrr_s3 <= {SLOTS{1'b0}};
      bt_cas_s3 <= {SLOTS{1'b0}};
      bt_mpc_s3 <= {SLOTS{1'b0}};
      bt_zq_start_s3 <= {SLOTS{1'b0}};
      bt_zq_latch_s3 <= {SLOTS{1'b0}};
      bt_sre_s3 <= {SLOTS{1'b0}};
      bt_srx_s3 <= {SLOTS{1'b0}};
      bt_pde_s3 <= {SLOTS{1'b0}};
      bt_pdx_s3 <= {SLOTS{1'b0}};
      bt_dsx_s3 <= {SLOTS{1'b0}};
    end else begin
      bt_pair_s3 <= bt_pair_s2;
      for (sq = 0; sq < SLOTS; sq = sq + 1) begin
        bt_bank_s3[sq] <= bt_bank_s2[sq];
      end
      bt_act1_s3 <= bt_act1_s2;
      bt_act2_s3 <= bt_act2_s2;
      bt_prepb_s3 <= bt_prepb_s2;
      bt_preab_s3 <= bt_preab_s2;
      bt_refpb_s3 <= bt_refpb_s2;
      bt_refab_s3 <= bt_refab_s2;
      bt_rd_s3 <= bt_rd_s2;
      bt_wr_s3 <= bt_wr_s2;
      bt_mwr_s3 <= bt_mwr_s2;
      bt_mrw2_s3 <= bt_mrw2_s2;
      bt_mrr_s3 <= bt_mrr_s2;
      bt_cas_s3 <= bt_cas_s2;
      bt_mpc_s3 <= bt_mpc_s2;
      bt_zq_start_s3 <= bt_zq_start_s2;
      bt_zq_latch_s3 <= bt_zq_latch_s2;
      bt_sre_s3 <= bt_sre_s2;
      bt_srx_s3 <= bt_srx_s2;
      bt_pde_s3 <= bt_pde_s2;
      bt_pdx_s3 <= bt_pdx_s2;
      bt_dsx_s3 <= bt_dsx_s2;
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
  reg [NCK_W-1:0] bt_load_s3 [0:NUM_CT-1];
  reg             bt_hit_s3;
  reg             bt_pair_hit_s3;
  reg             bt_in_group_s3;
  reg [SLOTS-1:0] bt_wr_any_s3;

  integer c;
  integer b;
  integer g;
  always @(*) begin
    for (c = 0; c < NUM_CT; c = c + 1) begin
      bt_load_s3[c] = NCK_ZERO;
    end

    // A slot holds one command, so the terms of one slot never overlap.
    for (c = 0; c < SLOTS; c = c + 1) begin
      bt_wr_any_s3[c] = bt_wr_s3[c] || bt_mwr_s3[c];

      // channel
      bt_load_s3[CT_RD]   = bt_load_s3[CT_RD] |
                            load_if(bt_rd_s3[c], bt_load_val_q[c][LD_CCDS]) |
                            load_if(bt_wr_any_s3[c], bt_load_val_q[c][LD_WTRS]);
      bt_load_s3[CT_WR]   = bt_load_s3[CT_WR] |
                            load_if(bt_wr_any_s3[c], bt_load_val_q[c][LD_CCDS]) |
                            load_if(bt_rd_s3[c], bt_load_val_q[c][LD_RTW]);
      bt_load_s3[CT_RRD]  = bt_load_s3[CT_RRD] |
                            load_if(bt_act1_s3[c], bt_load_val_q[c][LD_RRD]) |
                            load_if(bt_refpb_s3[c], bt_load_val_q[c][LD_PBR2ACT]);
      bt_load_s3[CT_PBR]  = bt_load_s3[CT_PBR] |
                            load_if(bt_refpb_s3[c], bt_load_val_q[c][LD_PBR2PBR]);
      bt_load_s3[CT_ANY]  = bt_load_s3[CT_ANY] |
                            load_if(bt_refab_s3[c], bt_load_val_q[c][LD_RFCAB]) |
                            load_if(bt_mrr_s3[c], bt_load_val_q[c][LD_MRR]) |
                            load_if(bt_zq_latch_s3[c], bt_load_val_q[c][LD_ZQLAT]) |
                            load_if(bt_mpc_s3[c] && !bt_zq_latch_s3[c], bt_load_val_q[c][LD_MPC]) |
                            load_if(bt_srx_s3[c], bt_load_val_q[c][LD_XSR]) |
                            load_if(bt_pdx_s3[c], bt_load_val_q[c][LD_XP]) |
                            load_if(bt_dsx_s3[c], bt_load_val_q[c][LD_XDSM]);
      bt_load_s3[CT_NMRW] = bt_load_s3[CT_NMRW] | load_if(bt_mrw2_s3[c], bt_load_val_q[c][LD_MRD]);
      bt_load_s3[CT_MRW]  = bt_load_s3[CT_MRW] | load_if(bt_mrw2_s3[c], bt_load_val_q[c][LD_MRW]);
      bt_load_s3[CT_ZQ]   = bt_load_s3[CT_ZQ] |
                            load_if(bt_zq_start_s3[c], bt_load_val_q[c][LD_ZQCAL]);
      bt_load_s3[CT_CAS]  = bt_load_s3[CT_CAS] | load_if(bt_cas_s3[c], bt_load_val_q[c][LD_WCKS]);
      bt_load_s3[CT_SR]   = bt_load_s3[CT_SR] | load_if(bt_sre_s3[c], bt_load_val_q[c][LD_SR]);
      bt_load_s3[CT_PD]   = bt_load_s3[CT_PD] | load_if(bt_pde_s3[c], bt_load_val_q[c][LD_CKE]);

      // bank groups
      for (g = 0; g < NUM_GROUPS; g = g + 1) begin
        bt_in_group_s3 = (bt_bank_s3[c][`PDC_BANK_W-1 -: `PDC_BG_W] == g[`PDC_BG_W-1:0]);
        bt_load_s3[CT_BG_RD+g] = bt_load_s3[CT_BG_RD+g] |
                                 load_if(bt_in_group_s3 && bt_rd_s3[c],
                                         bt_load_val_q[c][LD_CCDL]) |
                                 load_if(bt_in_group_s3 && bt_wr_any_s3[c],
                                         bt_load_val_q[c][LD_WTRL]);
        bt_load_s3[CT_BG_WR+g] = bt_load_s3[CT_BG_WR+g] |
                                 load_if(bt_in_group_s3 && bt_wr_any_s3[c],
                                         bt_load_val_q[c][LD_CCDL]);
      end

      // banks
      for (b = 0; b < NUM_BANKS; b = b + 1) begin
        bt_hit_s3      = (bt_bank_s3[c] == b[`PDC_BANK_W-1:0]);
        bt_pair_hit_s3 = bt_hit_s3 ||
                         (bt_pair_s3[c] &&
                          (bt_bank_s3[c] == (b[`PDC_BANK_W-1:0] ^ PDC_SCH_PAIR_XOR)));
        bt_load_s3[CT_ACT+b] = bt_load_s3[CT_ACT+b] |
                               load_if(bt_act2_s3[c] && bt_hit_s3, bt_load_val_q[c][LD_RC]) |
                               load_if(bt_prepb_s3[c] && bt_hit_s3, bt_load_val_q[c][LD_RPPB]) |
                               load_if(bt_preab_s3[c], bt_load_val_q[c][LD_RPAB]) |
                               load_if(bt_refpb_s3[c] && bt_pair_hit_s3,
                                       bt_load_val_q[c][LD_RFCPB]) |
                               load_if(bt_refab_s3[c], bt_load_val_q[c][LD_RFCAB]) |
                               load_if(bt_rd_s3[c] && bt_hit_s3, bt_load_val_q[c][LD_RTP_RP]) |
                               load_if(bt_wr_any_s3[c] && bt_hit_s3,
                                       bt_load_val_q[c][LD_WRPRE_RP]);
        bt_load_s3[CT_PRE+b] = bt_load_s3[CT_PRE+b] |
                               load_if(bt_act2_s3[c] && bt_hit_s3, bt_load_val_q[c][LD_RAS]) |
                               load_if(bt_rd_s3[c] && bt_hit_s3, bt_load_val_q[c][LD_RTP]) |
                               load_if(bt_wr_any_s3[c] && bt_hit_s3, bt_load_val_q[c][LD_WRPRE]);
        bt_load_s3[CT_COL+b] = bt_load_s3[CT_COL+b] |
                               load_if(bt_act2_s3[c] && bt_hit_s3, bt_load_val_q[c][LD_RCD]);
        bt_load_s3[CT_MWR+b] = bt_load_s3[CT_MWR+b] |
                               load_if(bt_mwr_s3[c] && bt_hit_s3, bt_load_val_q[c][LD_CCDMW]);
      end
    end

    bt_load_s3[CT_CK] = pwr_clk_stop ? CK_STOP_LOAD : NCK_ZERO;
  end

  reg [NCK_W-1:0] bt_count_q [0:NUM_CT-1];
  reg [NCK_W-1:0] bt_load_q [0:NUM_CT-1];

  // four-activate window of ACT1s, newest first, loaded in the cycle of the ACT1
  reg  [NCK_W-1:0] bt_faw_q [0:3];
  wire             bt_act1_any_s3 = |bt_act1_s3;
  wire [NCK_W-1:0] bt_faw_load_s3 = bt_act1_s3[1] ? bt_load_val_q[1][LD_FAW] :
                                                    bt_load_val_q[0][LD_FAW];

  // Open rows, from the commands that went, slot 1 after slot 0. The state is updated at once
  // and read by the readiness one cycle later, together with the loads of the same commands.
  reg [NUM_BANKS-1:0] bt_open_next_s2;
  reg                 bt_open_hit_s2;

  integer k;
  integer ob;
  always @(*) begin
    bt_open_next_s2 = bt_open;
    for (ob = 0; ob < NUM_BANKS; ob = ob + 1) begin
      for (k = 0; k < SLOTS; k = k + 1) begin
        bt_open_hit_s2 = (bt_bank_s2[k] == ob[`PDC_BANK_W-1:0]);
        if (bt_act2_s2[k] && bt_open_hit_s2) begin
          bt_open_next_s2[ob] = 1'b1;
        end
        if ((bt_prepb_s2[k] && bt_open_hit_s2) || bt_preab_s2[k]) begin
          bt_open_next_s2[ob] = 1'b0;
        end
        if ((bt_rd_s2[k] || bt_wr_s2[k] || bt_mwr_s2[k]) && bt_open_hit_s2 && bt_ap_s2[k]) begin
          bt_open_next_s2[ob] = 1'b0;
        end
      end
    end

    // reset pin low
    if (device_reset) begin
      bt_open_next_s2 = {NUM_BANKS{1'b0}};
    end
  end

  // power and WCK state, from the commands that went
  reg [STATE_W-1:0] bt_pwr_next_s2;
  reg       bt_wck_next_s2;

  integer q;
  always @(*) begin
    bt_pwr_next_s2 = bt_pwr_state;
    bt_wck_next_s2 = bt_wck_on;
    for (q = 0; q < SLOTS; q = q + 1) begin
      if (bt_cas_s2[q]) begin
        bt_wck_next_s2 = 1'b1;
      end
      if (bt_pde_s2[q] || bt_sre_s2[q] || bt_dse_s2[q]) begin
        bt_wck_next_s2 = 1'b0;
      end
      if (bt_pde_s2[q]) begin
        bt_pwr_next_s2 = ST_PD;
      end
      if (bt_sre_s2[q] || bt_dsx_s2[q]) begin
        bt_pwr_next_s2 = ST_SR;
      end
      if (bt_dse_s2[q]) begin
        bt_pwr_next_s2 = ST_DS;
      end
      if (bt_pdx_s2[q] || bt_srx_s2[q]) begin
        bt_pwr_next_s2 = ST_ACTIVE;
      end
    end
    // A device whose reset pin is low leaves any low-power state and needs the init list again.
    if (device_reset) begin
      bt_wck_next_s2 = 1'b0;
      bt_pwr_next_s2 = ST_ACTIVE;
    end
  end

  // Readiness at each point. A count of c nCK from phase 0 of this cycle allows point p of
  // the next cycle when c <= p + 2, and a load of this cycle when it is at most p.
  function automatic ok_at;
    input [NCK_W-1:0] count;
    input [NCK_W-1:0] last;
    input [NCK_W-1:0] loaded;
    input [AT_W-1:0]  at;
    begin
      ok_at = (count <= {{(NCK_W-AT_W){1'b0}}, at} + NCK_TWO) &&
              (last <= {{(NCK_W-AT_W){1'b0}}, at} + NCK_TWO) &&
              (loaded <= {{(NCK_W-AT_W){1'b0}}, at});
    end
  endfunction

  reg [NUM_AT-1:0]    bt_count_ok_s3 [0:NUM_CT-1];
  reg [NUM_AT-1:0]    bt_faw_ok_s3;
  reg [NUM_AT-1:0]    bt_any_ok_s3;
  reg [NUM_AT-1:0]    bt_row_ok_s3;
  reg [NUM_AT-1:0]    bt_cmd_ok_s3;
  reg [NUM_AT-1:0]    bt_act_chan_ok_s3;
  reg [NUM_AT-1:0]    bt_rd_chan_ok_s3;
  reg [NUM_AT-1:0]    bt_wr_chan_ok_s3;
  reg [NUM_AT-1:0]    bt_cas_ok_s3;
  reg [NUM_AT-1:0]    bt_all_pre_ok_s3;
  reg [NUM_AT-1:0]    bt_all_act_ok_s3;
  reg                 bt_active_s3;
  reg                 bt_all_closed_s3;
  reg [NUM_BANKS-1:0] bt_bank_act_s3 [0:NUM_AT-1];
  reg [NUM_BANKS-1:0] bt_bank_pre_s3 [0:NUM_AT-1];
  reg [NUM_BANKS-1:0] bt_bank_ref_s3 [0:NUM_AT-1];
  reg [NUM_BANKS-1:0] bt_bank_rd_s3 [0:NUM_AT-1];
  reg [NUM_BANKS-1:0] bt_bank_wr_s3 [0:NUM_AT-1];
  reg [NUM_BANKS-1:0] bt_bank_mwr_s3 [0:NUM_AT-1];
  reg [NUM_BANKS-1:0] bt_bank_rdap_s3 [0:NUM_AT-1];
  reg [NUM_BANKS-1:0] bt_bank_wrap_s3 [0:NUM_AT-1];
  reg [NUM_BANKS-1:0] bt_bank_rdap_two_s3 [0:1];
  reg [NUM_BANKS-1:0] bt_bank_wrap_two_s3 [0:1];
  reg [NUM_OPS-1:0]   bt_op_ok_s3 [0:NUM_AT-1];
  reg [NUM_BANKS-1:0] bt_act_ok_s3;
  reg [NUM_BANKS-1:0] bt_pre_ok_s3;
  reg [NUM_BANKS-1:0] bt_col_ok_s3;

  integer p;
  integer n;
  always @(*) begin
    bt_active_s3     = (bt_pwr_state == ST_ACTIVE);
    bt_all_closed_s3 = (bt_open == {NUM_BANKS{1'b0}});

    for (n = 0; n < NUM_CT; n = n + 1) begin
      for (p = 0; p < NUM_AT; p = p + 1) begin
        bt_count_ok_s3[n][p] = ok_at(bt_count_q[n], bt_load_q[n], bt_load_s3[n], p[AT_W-1:0]);
      end
    end

    for (p = 0; p < NUM_AT; p = p + 1) begin
      bt_faw_ok_s3[p]      = bt_act1_any_s3 ? (bt_faw_q[2] <= p[NCK_W-1:0] + NCK_TWO) :
                                              (bt_faw_q[3] <= p[NCK_W-1:0] + NCK_TWO);
      bt_any_ok_s3[p]      = bt_count_ok_s3[CT_ANY][p] && bt_count_ok_s3[CT_CK][p];
      bt_row_ok_s3[p]      = bt_any_ok_s3[p] && bt_count_ok_s3[CT_NMRW][p];
      bt_cmd_ok_s3[p]      = bt_active_s3 && bt_row_ok_s3[p];
      bt_act_chan_ok_s3[p] = bt_count_ok_s3[CT_RRD][p] && bt_faw_ok_s3[p];
      bt_cas_ok_s3[p]      = bt_wck_on && bt_count_ok_s3[CT_CAS][p];
      bt_rd_chan_ok_s3[p]  = bt_count_ok_s3[CT_RD][p];
      bt_wr_chan_ok_s3[p]  = bt_count_ok_s3[CT_WR][p];

      for (n = 0; n < NUM_BANKS; n = n + 1) begin
        bt_act_ok_s3[n] = bt_count_ok_s3[CT_ACT+n][p];
        bt_pre_ok_s3[n] = bt_count_ok_s3[CT_PRE+n][p];
        bt_col_ok_s3[n] = bt_count_ok_s3[CT_COL+n][p];
      end
      bt_all_pre_ok_s3[p] = &bt_pre_ok_s3;
      bt_all_act_ok_s3[p] = &bt_act_ok_s3;

      // banks
      for (n = 0; n < NUM_BANKS; n = n + 1) begin
        bt_bank_act_s3[p][n] = bt_cmd_ok_s3[p] && !bt_open[n] && bt_act_ok_s3[n] &&
                               bt_act_chan_ok_s3[p];
        bt_bank_pre_s3[p][n] = bt_cmd_ok_s3[p] && bt_pre_ok_s3[n];
        bt_bank_ref_s3[p][n] = bt_cmd_ok_s3[p] && !bt_open[n] && bt_act_ok_s3[n] &&
                               bt_count_ok_s3[CT_PBR][p];
        bt_bank_rd_s3[p][n] = bt_cmd_ok_s3[p] && bt_open[n] && bt_col_ok_s3[n] && bt_rd_chan_ok_s3[p] &&
                              bt_count_ok_s3[CT_BG_RD+n/BANKS_PER_GROUP][p];
        bt_bank_wr_s3[p][n] = bt_cmd_ok_s3[p] && bt_open[n] && bt_col_ok_s3[n] && bt_wr_chan_ok_s3[p] &&
                              bt_count_ok_s3[CT_BG_WR+n/BANKS_PER_GROUP][p];
        bt_bank_mwr_s3[p][n] = bt_bank_wr_s3[p][n] && bt_count_ok_s3[CT_MWR+n][p];
      end

      // channel commands
      bt_op_ok_s3[p] = {NUM_OPS{1'b0}};
      bt_op_ok_s3[p][PDC_OP_PREAB] = bt_cmd_ok_s3[p] && bt_all_pre_ok_s3[p];
      bt_op_ok_s3[p][PDC_OP_REFAB] = bt_cmd_ok_s3[p] && bt_all_closed_s3 && bt_all_act_ok_s3[p];
      bt_op_ok_s3[p][PDC_OP_MRW1]  = ((bt_pwr_state == ST_ACTIVE) || (bt_pwr_state == ST_SR)) &&
                                     bt_any_ok_s3[p] && bt_count_ok_s3[CT_MRW][p];
      bt_op_ok_s3[p][PDC_OP_MRR]   = bt_cmd_ok_s3[p] && bt_cas_ok_s3[p];
      bt_op_ok_s3[p][PDC_OP_CAS]   = bt_cmd_ok_s3[p];
      bt_op_ok_s3[p][PDC_OP_MPC]   = bt_cmd_ok_s3[p];
      bt_op_ok_s3[p][PDC_OP_SRE]   = bt_cmd_ok_s3[p] && bt_all_closed_s3 && bt_all_act_ok_s3[p];
      bt_op_ok_s3[p][PDC_OP_PDE]   = bt_cmd_ok_s3[p] && bt_all_closed_s3 && bt_all_act_ok_s3[p];
      bt_op_ok_s3[p][PDC_OP_SRX]   = (bt_pwr_state == ST_SR) && bt_row_ok_s3[p] &&
                                     bt_count_ok_s3[CT_SR][p];
      bt_op_ok_s3[p][PDC_OP_DSE]   = (bt_pwr_state == ST_SR) && bt_row_ok_s3[p];
      bt_op_ok_s3[p][PDC_OP_PDX]   = (bt_pwr_state == ST_PD) && bt_row_ok_s3[p] &&
                                     bt_count_ok_s3[CT_PD][p];
      bt_op_ok_s3[p][PDC_OP_DSX]   = (bt_pwr_state == ST_DS) && bt_row_ok_s3[p];
    end

    // auto-precharge allowed where the bank's close would be legal anyway
    for (p = 0; p < NUM_AT; p = p + 1) begin
      for (n = 0; n < NUM_BANKS; n = n + 1) begin
        bt_bank_rdap_s3[p][n] = (bt_count_q[CT_PRE+n] <= bt_rtp_limit_q[p+2]) &&
                                (bt_load_q[CT_PRE+n] <= bt_rtp_limit_q[p+2]) &&
                                (bt_load_s3[CT_PRE+n] <= bt_rtp_limit_q[p]);
        bt_bank_wrap_s3[p][n] = (bt_count_q[CT_PRE+n] <= bt_wrpre_limit_q[p+2]) &&
                                (bt_load_q[CT_PRE+n] <= bt_wrpre_limit_q[p+2]) &&
                                (bt_load_s3[CT_PRE+n] <= bt_wrpre_limit_q[p]);
      end
    end

    // the same at the candidacy points plus tCCD_L
    for (p = 0; p < 2; p = p + 1) begin
      for (n = 0; n < NUM_BANKS; n = n + 1) begin
        bt_bank_rdap_two_s3[p][n] = (bt_count_q[CT_PRE+n] <= bt_rtp_two_limit_q[p+2]) &&
                                    (bt_load_q[CT_PRE+n] <= bt_rtp_two_limit_q[p+2]) &&
                                    (bt_load_s3[CT_PRE+n] <= bt_rtp_two_limit_q[p]);
        bt_bank_wrap_two_s3[p][n] = (bt_count_q[CT_PRE+n] <= bt_wrpre_two_limit_q[p+2]) &&
                                    (bt_load_q[CT_PRE+n] <= bt_wrpre_two_limit_q[p+2]) &&
                                    (bt_load_s3[CT_PRE+n] <= bt_wrpre_two_limit_q[p]);
      end
    end
  end

  // Commands of this cycle that the readiness for the pick and for candidacy cannot see yet,
  // because their loads come one cycle later. We hold back what they could forbid, a bank
  // at a time, for that one cycle. The issue stage needs no such term, because the pick masks
  // the grant before it exactly. A dropped grant holds nothing, or it would keep its own retry
  // and the rest of its bank group out of candidacy for a cycle.
  //
  // A column also bars its own group at the candidacy points when tCCD_L + q > 6 (phase 0)
  // or > 7 (phase 1), which is three cycles after it. The pick only knows the columns of the
  // two cycles before a grant.
  reg [NUM_BANKS-1:0] bt_now_row_bank_s2;
  reg [NUM_BANKS-1:0] bt_now_col_bank_s2;
  reg [NUM_BANKS-1:0] bt_now_mwr_bank_s2;
  reg [NUM_BANKS-1:0] bt_now_group_ph0_s2;
  reg [NUM_BANKS-1:0] bt_now_group_ph1_s2;
  reg                 bt_now_col_s2;
  reg                 bt_now_refpb_s2;
  reg                 bt_now_rd_s2;
  reg                 bt_now_wr_s2;
  reg                 bt_now_alone_s2;
  reg                 bt_now_any_s2;

  integer nb;
  integer ns;
  always @(*) begin
    bt_now_row_bank_s2 = {NUM_BANKS{1'b0}};
    bt_now_col_bank_s2 = {NUM_BANKS{1'b0}};
    bt_now_mwr_bank_s2 = {NUM_BANKS{1'b0}};
    bt_now_group_ph0_s2 = {NUM_BANKS{1'b0}};
    bt_now_group_ph1_s2 = {NUM_BANKS{1'b0}};
    bt_now_refpb_s2    = |bt_refpb_s2;
    bt_now_rd_s2       = |bt_rd_s2;
    bt_now_wr_s2       = |(bt_wr_s2 | bt_mwr_s2);
    bt_now_alone_s2    = |(bt_refab_s2 | bt_preab_s2 | bt_mrw2_s2 | bt_mrr_s2 | bt_cas_s2 |
                           bt_mpc_s2 | bt_sre_s2 | bt_srx_s2 | bt_pde_s2 | bt_pdx_s2 | bt_dsx_s2);
    bt_now_any_s2      = |bt_sent_s2;
    for (nb = 0; nb < NUM_BANKS; nb = nb + 1) begin
      for (ns = 0; ns < SLOTS; ns = ns + 1) begin
        if (bt_bank_s2[ns] == nb[`PDC_BANK_W-1:0]) begin
          bt_now_row_bank_s2[nb] = bt_now_row_bank_s2[nb] | bt_act2_s2[ns] | bt_prepb_s2[ns] |
                                   bt_refpb_s2[ns];
          bt_now_col_bank_s2[nb] = bt_now_col_bank_s2[nb] | bt_rd_s2[ns] | bt_wr_s2[ns] |
                                   bt_mwr_s2[ns];
          bt_now_mwr_bank_s2[nb] = bt_now_mwr_bank_s2[nb] | bt_mwr_s2[ns];
        end
        if (bt_pair_s2[ns] && (bt_bank_s2[ns] == (nb[`PDC_BANK_W-1:0] ^ PDC_SCH_PAIR_XOR))) begin
          bt_now_row_bank_s2[nb] = bt_now_row_bank_s2[nb] | bt_refpb_s2[ns];
        end
        bt_now_col_s2 = bt_rd_s2[ns] | bt_wr_s2[ns] | bt_mwr_s2[ns];
        if (bt_bank_s2[ns][`PDC_BANK_W-1 -: `PDC_BG_W] == nb[`PDC_BANK_W-1 -: `PDC_BG_W]) begin
          bt_now_group_ph0_s2[nb] = bt_now_group_ph0_s2[nb] |
                                    (bt_now_col_s2 & bt_ccdl_far_q[ns][0]);
          bt_now_group_ph1_s2[nb] = bt_now_group_ph1_s2[nb] |
                                    (bt_now_col_s2 & bt_ccdl_far_q[ns][1]);
        end
      end
    end
  end

  wire [NUM_BANKS-1:0] bt_keep_row_s2 = ~(bt_now_row_bank_s2 | bt_now_col_bank_s2) &
                                        {NUM_BANKS{!bt_now_alone_s2}};
  wire [NUM_BANKS-1:0] bt_keep_act_s2 = bt_keep_row_s2 & {NUM_BANKS{!bt_now_refpb_s2}};
  wire [NUM_BANKS-1:0] bt_keep_rd_s2  = ~bt_now_row_bank_s2 &
                                        {NUM_BANKS{!bt_now_alone_s2 && !bt_now_wr_s2}};
  wire [NUM_BANKS-1:0] bt_keep_wr_s2  = ~bt_now_row_bank_s2 &
                                        {NUM_BANKS{!bt_now_alone_s2 && !bt_now_rd_s2}};
  wire [NUM_BANKS-1:0] bt_keep_mwr_s2 = bt_keep_wr_s2 & ~bt_now_mwr_bank_s2;
  wire [NUM_OPS-1:0]   bt_keep_op_s2  = {NUM_OPS{!bt_now_any_s2}};

  // The idle flag is taken from the registered open state, which is what the closes of this
  // cycle's commands load.
  reg bt_all_act_ok_q;

  assign bt_banks_idle = (bt_open == {NUM_BANKS{1'b0}}) && bt_all_act_ok_q;

  // registers
  integer r;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (r = 0; r < NUM_CT; r = r + 1) begin
        bt_count_q[r] <= NCK_ZERO;
        bt_load_q[r]  <= NCK_ZERO;
      end
      for (r = 0; r < 4; r = r + 1) begin
        bt_faw_q[r] <= NCK_ZERO;
      end
      bt_open        <= {NUM_BANKS{1'b0}};
      bt_pwr_state   <= ST_ACTIVE;
      bt_wck_on      <= 1'b0;
      bt_all_act_ok_q <= 1'b0;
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
      bt_rdap_cnd_ph0 <= {NUM_BANKS{1'b0}};
      bt_rdap_cnd    <= {NUM_BANKS{1'b0}};
      bt_wrap_cnd_ph0 <= {NUM_BANKS{1'b0}};
      bt_wrap_cnd    <= {NUM_BANKS{1'b0}};
      bt_rdap_two_cnd_ph0 <= {NUM_BANKS{1'b0}};
      bt_rdap_two_cnd     <= {NUM_BANKS{1'b0}};
      bt_wrap_two_cnd_ph0 <= {NUM_BANKS{1'b0}};
      bt_wrap_two_cnd     <= {NUM_BANKS{1'b0}};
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
        bt_count_q[r] <= count_down((bt_count_q[r] > bt_load_q[r]) ? bt_count_q[r] : bt_load_q[r]);
        bt_load_q[r]  <= bt_load_s3[r];
      end
      bt_faw_q[0] <= bt_act1_any_s3 ? bt_faw_load_s3 : count_down(bt_faw_q[0]);
      bt_faw_q[1] <= count_down(bt_act1_any_s3 ? bt_faw_q[0] : bt_faw_q[1]);
      bt_faw_q[2] <= count_down(bt_act1_any_s3 ? bt_faw_q[1] : bt_faw_q[2]);
      bt_faw_q[3] <= count_down(bt_act1_any_s3 ? bt_faw_q[2] : bt_faw_q[3]);
      bt_open        <= bt_open_next_s2;
      bt_pwr_state   <= bt_pwr_next_s2;
      bt_wck_on      <= bt_wck_next_s2;
      bt_all_act_ok_q <= bt_all_act_ok_s3[AT_PH0];
      bt_pre_rdy_ph0 <= bt_bank_pre_s3[AT_PICK_PH0] & bt_keep_row_s2;
      bt_pre_rdy     <= bt_bank_pre_s3[AT_PICK_PH1] & bt_keep_row_s2;
      bt_ref_rdy_ph0 <= bt_bank_ref_s3[AT_PICK_PH0] & bt_keep_act_s2;
      bt_ref_rdy     <= bt_bank_ref_s3[AT_PICK_PH1] & bt_keep_act_s2;
      bt_act_cnd_ph0 <= bt_bank_act_s3[AT_CND_PH0] & bt_keep_act_s2;
      bt_act_cnd     <= bt_bank_act_s3[AT_CND_PH1] & bt_keep_act_s2;
      bt_pre_cnd_ph0 <= bt_bank_pre_s3[AT_CND_PH0] & bt_keep_row_s2;
      bt_pre_cnd     <= bt_bank_pre_s3[AT_CND_PH1] & bt_keep_row_s2;
      bt_rd_cnd_ph0  <= bt_bank_rd_s3[AT_CND_PH0] & bt_keep_rd_s2 & ~bt_now_group_ph0_s2;
      bt_rd_cnd      <= bt_bank_rd_s3[AT_CND_PH1] & bt_keep_rd_s2 & ~bt_now_group_ph1_s2;
      bt_wr_cnd_ph0  <= bt_bank_wr_s3[AT_CND_PH0] & bt_keep_wr_s2 & ~bt_now_group_ph0_s2;
      bt_wr_cnd      <= bt_bank_wr_s3[AT_CND_PH1] & bt_keep_wr_s2 & ~bt_now_group_ph1_s2;
      bt_mwr_cnd_ph0 <= bt_bank_mwr_s3[AT_CND_PH0] & bt_keep_mwr_s2 & ~bt_now_group_ph0_s2;
      bt_mwr_cnd     <= bt_bank_mwr_s3[AT_CND_PH1] & bt_keep_mwr_s2 & ~bt_now_group_ph1_s2;
      bt_wck_cnd_ph0 <= bt_cas_ok_s3[AT_CND_PH0] && !bt_now_alone_s2;
      bt_wck_cnd     <= bt_cas_ok_s3[AT_CND_PH1] && !bt_now_alone_s2;
      bt_rdap_cnd_ph0 <= bt_bank_rdap_s3[AT_CND_PH0];
      bt_rdap_cnd    <= bt_bank_rdap_s3[AT_CND_PH1];
      bt_wrap_cnd_ph0 <= bt_bank_wrap_s3[AT_CND_PH0];
      bt_wrap_cnd    <= bt_bank_wrap_s3[AT_CND_PH1];
      bt_rdap_two_cnd_ph0 <= bt_bank_rdap_two_s3[0];
      bt_rdap_two_cnd     <= bt_bank_rdap_two_s3[1];
      bt_wrap_two_cnd_ph0 <= bt_bank_wrap_two_s3[0];
      bt_wrap_two_cnd     <= bt_bank_wrap_two_s3[1];
      bt_act_ph0     <= bt_bank_act_s3[AT_PH0];
      bt_act_ph1     <= bt_bank_act_s3[AT_PH1];
      bt_pre_ph0     <= bt_bank_pre_s3[AT_PH0];
      bt_pre_ph1     <= bt_bank_pre_s3[AT_PH1];
      bt_ref_ph0     <= bt_bank_ref_s3[AT_PH0];
      bt_ref_ph1     <= bt_bank_ref_s3[AT_PH1];
      bt_rd_ph0      <= bt_bank_rd_s3[AT_PH0];
      bt_rd_ph1      <= bt_bank_rd_s3[AT_PH1];
      bt_wr_ph0      <= bt_bank_wr_s3[AT_PH0];
      bt_wr_ph1      <= bt_bank_wr_s3[AT_PH1];
      bt_mwr_ph0     <= bt_bank_mwr_s3[AT_PH0];
      bt_mwr_ph1     <= bt_bank_mwr_s3[AT_PH1];
      bt_rdap_ph0    <= bt_bank_rdap_s3[AT_PH0];
      bt_rdap_ph1    <= bt_bank_rdap_s3[AT_PH1];
      bt_wrap_ph0    <= bt_bank_wrap_s3[AT_PH0];
      bt_wrap_ph1    <= bt_bank_wrap_s3[AT_PH1];
      bt_op_rdy_ph0  <= bt_op_ok_s3[AT_PICK_PH0] & bt_keep_op_s2;
      bt_op_rdy      <= bt_op_ok_s3[AT_PICK_PH1] & bt_keep_op_s2;
      bt_op_ph0      <= bt_op_ok_s3[AT_PH0];
      bt_op_ph1      <= bt_op_ok_s3[AT_PH1];
      bt_zql_rdy_ph0 <= bt_count_ok_s3[CT_ZQ][AT_PICK_PH0] && !bt_now_any_s2;
      bt_zql_rdy     <= bt_count_ok_s3[CT_ZQ][AT_PICK_PH1] && !bt_now_any_s2;
      bt_zql_ph0     <= bt_count_ok_s3[CT_ZQ][AT_PH0];
      bt_zql_ph1     <= bt_count_ok_s3[CT_ZQ][AT_PH1];
      bt_wck_ph0     <= bt_cas_ok_s3[AT_PH0];
      bt_wck_ph1     <= bt_cas_ok_s3[AT_PH1];
    end
  end

endmodule
