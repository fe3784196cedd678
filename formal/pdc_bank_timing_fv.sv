// Formal wrapper of the timing engine, driven as the issue stage may drive it
`include "pdc_widths.vh"

module pdc_bank_timing_fv #(
    parameter int TIMING_SET = -1,
    parameter int FIELD_MAX  = 12,
    parameter int HOLD_W     = 6,
    parameter int AGE_W      = 5
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic [  `PDC_TV_W-1:0] tim_in,
    input logic                   cmd_valid_ph0,
    input logic [  `PDC_OP_W-1:0] cmd_op_ph0,
    input logic [`PDC_BANK_W-1:0] cmd_bank_ph0,
    input logic                   cmd_ap_ph0,
    input logic                   cmd_pair_ph0,
    input logic                   cmd_valid_ph1,
    input logic [  `PDC_OP_W-1:0] cmd_op_ph1,
    input logic [`PDC_BANK_W-1:0] cmd_bank_ph1,
    input logic                   cmd_ap_ph1,
    input logic                   cmd_pair_ph1
);

  `include "pdc_params.vh"
  `include "pdc_regmap.vh"
  `include "pdc_dfi.vh"
  `include "pdc_sched_kinds.vh"

  localparam int NB = PDC_NUM_BANKS;
  localparam int NG = 1 << PDC_BG_W;
  localparam int BANKS_PER_GROUP = NB / NG;
  localparam int NUM_OPS = 1 << PDC_OP_W;

  // counter indices of the engine
  localparam int CT_RD = 0;
  localparam int CT_WR = 1;
  localparam int CT_RRD = 2;
  localparam int CT_PBR = 3;
  localparam int CT_ANY = 4;
  localparam int CT_NMRW = 5;
  localparam int CT_CAS = 8;
  localparam int CT_CK = 11;
  localparam int CT_BG_RD = 12;
  localparam int CT_BG_WR = CT_BG_RD + NG;
  localparam int CT_ACT = CT_BG_WR + NG;
  localparam int CT_PRE = CT_ACT + NB;
  localparam int CT_COL = CT_PRE + NB;
  localparam int CT_MWR = CT_COL + NB;
  localparam int LD_NUM = 33;

  typedef logic [HOLD_W-1:0] hold_t;

  // reset in the first cycle only
  logic first_q = 1'b1;

  always_ff @(posedge clk) first_q <= 1'b0;

  always_comb begin
    assume (rst_n == !first_q);
  end

  // Timing sets of the testbench in nCK, set points 0 to 2. The refresh interval, the
  // oscillator run time and the latencies are not used by the engine and are left at zero.
  function automatic logic [PDC_TV_W-1:0] timing_set(input int set);
    timing_set = '0;
    case (set)
      0: begin
        timing_set[PDC_TV_TRCD_MSB:PDC_TV_TRCD_LSB] = 8'd17;
        timing_set[PDC_TV_TRPPB_MSB:PDC_TV_TRPPB_LSB] = 8'd17;
        timing_set[PDC_TV_TRPAB_MSB:PDC_TV_TRPAB_LSB] = 8'd20;
        timing_set[PDC_TV_TRAS_MSB:PDC_TV_TRAS_LSB] = 8'd40;
        timing_set[PDC_TV_TRC_MSB:PDC_TV_TRC_LSB] = 8'd57;
        timing_set[PDC_TV_TRRD_MSB:PDC_TV_TRRD_LSB] = 8'd5;
        timing_set[PDC_TV_TFAW_MSB:PDC_TV_TFAW_LSB] = 8'd19;
        timing_set[PDC_TV_TAAD_MSB:PDC_TV_TAAD_LSB] = 8'd8;
        timing_set[PDC_TV_TCCDS_MSB:PDC_TV_TCCDS_LSB] = 8'd2;
        timing_set[PDC_TV_TCCDL_MSB:PDC_TV_TCCDL_LSB] = 8'd4;
        timing_set[PDC_TV_TCCDMW_MSB:PDC_TV_TCCDMW_LSB] = 8'd16;
        timing_set[PDC_TV_TRTP_MSB:PDC_TV_TRTP_LSB] = 8'd10;
        timing_set[PDC_TV_TWTRS_MSB:PDC_TV_TWTRS_LSB] = 8'd19;
        timing_set[PDC_TV_TWTRL_MSB:PDC_TV_TWTRL_LSB] = 8'd25;
        timing_set[PDC_TV_TRTW_MSB:PDC_TV_TRTW_LSB] = 8'd15;
        timing_set[PDC_TV_TWRPRE_MSB:PDC_TV_TWRPRE_LSB] = 8'd45;
        timing_set[PDC_TV_TPBR2PBR_MSB:PDC_TV_TPBR2PBR_LSB] = 8'd85;
        timing_set[PDC_TV_TPBR2ACT_MSB:PDC_TV_TPBR2ACT_LSB] = 8'd8;
        timing_set[PDC_TV_TRFCPB_MSB:PDC_TV_TRFCPB_LSB] = 16'd132;
        timing_set[PDC_TV_TRFCAB_MSB:PDC_TV_TRFCAB_LSB] = 16'd263;
        timing_set[PDC_TV_TMRW_MSB:PDC_TV_TMRW_LSB] = 8'd10;
        timing_set[PDC_TV_TMRD_MSB:PDC_TV_TMRD_LSB] = 8'd14;
        timing_set[PDC_TV_TMRR_MSB:PDC_TV_TMRR_LSB] = 8'd8;
        timing_set[PDC_TV_TMPC_MSB:PDC_TV_TMPC_LSB] = 8'd14;
        timing_set[PDC_TV_TWCKS_MSB:PDC_TV_TWCKS_LSB] = 8'd4;
        timing_set[PDC_TV_TXP_MSB:PDC_TV_TXP_LSB] = 8'd8;
        timing_set[PDC_TV_TCKE_MSB:PDC_TV_TCKE_LSB] = 8'd8;
        timing_set[PDC_TV_TSR_MSB:PDC_TV_TSR_LSB] = 8'd15;
        timing_set[PDC_TV_TXSR_MSB:PDC_TV_TXSR_LSB] = 16'd270;
        timing_set[PDC_TV_TXDSM_MSB:PDC_TV_TXDSM_LSB] = 16'd2812;
        timing_set[PDC_TV_TZQLAT_MSB:PDC_TV_TZQLAT_LSB] = 8'd29;
        timing_set[PDC_TV_TZQCAL_MSB:PDC_TV_TZQCAL_LSB] = 16'd938;
      end
      1: begin
        timing_set[PDC_TV_TRCD_MSB:PDC_TV_TRCD_LSB] = 8'd10;
        timing_set[PDC_TV_TRPPB_MSB:PDC_TV_TRPPB_LSB] = 8'd10;
        timing_set[PDC_TV_TRPAB_MSB:PDC_TV_TRPAB_LSB] = 8'd12;
        timing_set[PDC_TV_TRAS_MSB:PDC_TV_TRAS_LSB] = 8'd23;
        timing_set[PDC_TV_TRC_MSB:PDC_TV_TRC_LSB] = 8'd33;
        timing_set[PDC_TV_TRRD_MSB:PDC_TV_TRRD_LSB] = 8'd3;
        timing_set[PDC_TV_TFAW_MSB:PDC_TV_TFAW_LSB] = 8'd11;
        timing_set[PDC_TV_TAAD_MSB:PDC_TV_TAAD_LSB] = 8'd8;
        timing_set[PDC_TV_TCCDS_MSB:PDC_TV_TCCDS_LSB] = 8'd2;
        timing_set[PDC_TV_TCCDL_MSB:PDC_TV_TCCDL_LSB] = 8'd4;
        timing_set[PDC_TV_TCCDMW_MSB:PDC_TV_TCCDMW_LSB] = 8'd16;
        timing_set[PDC_TV_TRTP_MSB:PDC_TV_TRTP_LSB] = 8'd6;
        timing_set[PDC_TV_TWTRS_MSB:PDC_TV_TWTRS_LSB] = 8'd13;
        timing_set[PDC_TV_TWTRL_MSB:PDC_TV_TWTRL_LSB] = 8'd16;
        timing_set[PDC_TV_TRTW_MSB:PDC_TV_TRTW_LSB] = 8'd12;
        timing_set[PDC_TV_TWRPRE_MSB:PDC_TV_TWRPRE_LSB] = 8'd28;
        timing_set[PDC_TV_TPBR2PBR_MSB:PDC_TV_TPBR2PBR_LSB] = 8'd48;
        timing_set[PDC_TV_TPBR2ACT_MSB:PDC_TV_TPBR2ACT_LSB] = 8'd4;
        timing_set[PDC_TV_TRFCPB_MSB:PDC_TV_TRFCPB_LSB] = 16'd75;
        timing_set[PDC_TV_TRFCAB_MSB:PDC_TV_TRFCAB_LSB] = 16'd150;
        timing_set[PDC_TV_TMRW_MSB:PDC_TV_TMRW_LSB] = 8'd6;
        timing_set[PDC_TV_TMRD_MSB:PDC_TV_TMRD_LSB] = 8'd8;
        timing_set[PDC_TV_TMRR_MSB:PDC_TV_TMRR_LSB] = 8'd8;
        timing_set[PDC_TV_TMPC_MSB:PDC_TV_TMPC_LSB] = 8'd8;
        timing_set[PDC_TV_TWCKS_MSB:PDC_TV_TWCKS_LSB] = 8'd4;
        timing_set[PDC_TV_TXP_MSB:PDC_TV_TXP_LSB] = 8'd4;
        timing_set[PDC_TV_TCKE_MSB:PDC_TV_TCKE_LSB] = 8'd4;
        timing_set[PDC_TV_TSR_MSB:PDC_TV_TSR_LSB] = 8'd8;
        timing_set[PDC_TV_TXSR_MSB:PDC_TV_TXSR_LSB] = 16'd154;
        timing_set[PDC_TV_TXDSM_MSB:PDC_TV_TXDSM_LSB] = 16'd1600;
        timing_set[PDC_TV_TZQLAT_MSB:PDC_TV_TZQLAT_LSB] = 8'd16;
        timing_set[PDC_TV_TZQCAL_MSB:PDC_TV_TZQCAL_LSB] = 16'd534;
      end
      2: begin
        timing_set[PDC_TV_TRCD_MSB:PDC_TV_TRCD_LSB] = 8'd4;
        timing_set[PDC_TV_TRPPB_MSB:PDC_TV_TRPPB_LSB] = 8'd4;
        timing_set[PDC_TV_TRPAB_MSB:PDC_TV_TRPAB_LSB] = 8'd5;
        timing_set[PDC_TV_TRAS_MSB:PDC_TV_TRAS_LSB] = 8'd9;
        timing_set[PDC_TV_TRC_MSB:PDC_TV_TRC_LSB] = 8'd13;
        timing_set[PDC_TV_TRRD_MSB:PDC_TV_TRRD_LSB] = 8'd2;
        timing_set[PDC_TV_TFAW_MSB:PDC_TV_TFAW_LSB] = 8'd4;
        timing_set[PDC_TV_TAAD_MSB:PDC_TV_TAAD_LSB] = 8'd8;
        timing_set[PDC_TV_TCCDS_MSB:PDC_TV_TCCDS_LSB] = 8'd2;
        timing_set[PDC_TV_TCCDL_MSB:PDC_TV_TCCDL_LSB] = 8'd4;
        timing_set[PDC_TV_TCCDMW_MSB:PDC_TV_TCCDMW_LSB] = 8'd16;
        timing_set[PDC_TV_TRTP_MSB:PDC_TV_TRTP_LSB] = 8'd6;
        timing_set[PDC_TV_TWTRS_MSB:PDC_TV_TWTRS_LSB] = 8'd8;
        timing_set[PDC_TV_TWTRL_MSB:PDC_TV_TWTRL_LSB] = 8'd10;
        timing_set[PDC_TV_TRTW_MSB:PDC_TV_TRTW_LSB] = 8'd8;
        timing_set[PDC_TV_TWRPRE_MSB:PDC_TV_TWRPRE_LSB] = 8'd13;
        timing_set[PDC_TV_TPBR2PBR_MSB:PDC_TV_TPBR2PBR_LSB] = 8'd18;
        timing_set[PDC_TV_TPBR2ACT_MSB:PDC_TV_TPBR2ACT_LSB] = 8'd2;
        timing_set[PDC_TV_TRFCPB_MSB:PDC_TV_TRFCPB_LSB] = 16'd28;
        timing_set[PDC_TV_TRFCAB_MSB:PDC_TV_TRFCAB_LSB] = 16'd56;
        timing_set[PDC_TV_TMRW_MSB:PDC_TV_TMRW_LSB] = 8'd5;
        timing_set[PDC_TV_TMRD_MSB:PDC_TV_TMRD_LSB] = 8'd5;
        timing_set[PDC_TV_TMRR_MSB:PDC_TV_TMRR_LSB] = 8'd8;
        timing_set[PDC_TV_TMPC_MSB:PDC_TV_TMPC_LSB] = 8'd5;
        timing_set[PDC_TV_TWCKS_MSB:PDC_TV_TWCKS_LSB] = 8'd4;
        timing_set[PDC_TV_TXP_MSB:PDC_TV_TXP_LSB] = 8'd3;
        timing_set[PDC_TV_TCKE_MSB:PDC_TV_TCKE_LSB] = 8'd3;
        timing_set[PDC_TV_TSR_MSB:PDC_TV_TSR_LSB] = 8'd3;
        timing_set[PDC_TV_TXSR_MSB:PDC_TV_TXSR_LSB] = 16'd58;
        timing_set[PDC_TV_TXDSM_MSB:PDC_TV_TXDSM_LSB] = 16'd600;
        timing_set[PDC_TV_TZQLAT_MSB:PDC_TV_TZQLAT_LSB] = 8'd8;
        timing_set[PDC_TV_TZQCAL_MSB:PDC_TV_TZQCAL_LSB] = 16'd200;
      end
      default: timing_set = '0;
    endcase
  endfunction

  // Timing set, either one of the testbench's or free and constant, with every field that
  // the targets depend on at most FIELD_MAX nCK.
  logic [PDC_TV_W-1:0] tim;
  logic [PDC_TV_W-1:0] tim_q;

  assign tim = (TIMING_SET < 0) ? tim_in : timing_set(TIMING_SET);

  always_ff @(posedge clk) tim_q <= tim;

  always_comb begin
    if (!first_q) assume (tim == tim_q);
    if (TIMING_SET < 0) begin
      assume (tim[PDC_TV_TRCD_MSB:PDC_TV_TRCD_LSB] <= FIELD_MAX);
      assume (tim[PDC_TV_TRPPB_MSB:PDC_TV_TRPPB_LSB] <= FIELD_MAX);
      assume (tim[PDC_TV_TRPAB_MSB:PDC_TV_TRPAB_LSB] <= FIELD_MAX);
      assume (tim[PDC_TV_TRAS_MSB:PDC_TV_TRAS_LSB] <= FIELD_MAX);
      assume (tim[PDC_TV_TRC_MSB:PDC_TV_TRC_LSB] <= FIELD_MAX);
      assume (tim[PDC_TV_TRRD_MSB:PDC_TV_TRRD_LSB] <= FIELD_MAX);
      assume (tim[PDC_TV_TFAW_MSB:PDC_TV_TFAW_LSB] <= FIELD_MAX);
      assume (tim[PDC_TV_TCCDS_MSB:PDC_TV_TCCDS_LSB] <= FIELD_MAX);
      assume (tim[PDC_TV_TCCDL_MSB:PDC_TV_TCCDL_LSB] <= FIELD_MAX);
      assume (tim[PDC_TV_TCCDMW_MSB:PDC_TV_TCCDMW_LSB] <= FIELD_MAX);
      assume (tim[PDC_TV_TRTP_MSB:PDC_TV_TRTP_LSB] <= FIELD_MAX);
      assume (tim[PDC_TV_TWTRS_MSB:PDC_TV_TWTRS_LSB] <= FIELD_MAX);
      assume (tim[PDC_TV_TWTRL_MSB:PDC_TV_TWTRL_LSB] <= FIELD_MAX);
      assume (tim[PDC_TV_TRTW_MSB:PDC_TV_TRTW_LSB] <= FIELD_MAX);
      assume (tim[PDC_TV_TWRPRE_MSB:PDC_TV_TWRPRE_LSB] <= FIELD_MAX);
      assume (tim[PDC_TV_TPBR2PBR_MSB:PDC_TV_TPBR2PBR_LSB] <= FIELD_MAX);
      assume (tim[PDC_TV_TPBR2ACT_MSB:PDC_TV_TPBR2ACT_LSB] <= FIELD_MAX);
      assume (tim[PDC_TV_TRFCPB_MSB:PDC_TV_TRFCPB_LSB] <= FIELD_MAX);
      assume (tim[PDC_TV_TRFCAB_MSB:PDC_TV_TRFCAB_LSB] <= FIELD_MAX);
      assume (tim[PDC_TV_TWCKS_MSB:PDC_TV_TWCKS_LSB] <= FIELD_MAX);
    end
  end

  // engine
  logic [NB-1:0] bt_act_ph0, bt_act_ph1, bt_pre_ph0, bt_pre_ph1, bt_ref_ph0, bt_ref_ph1;
  logic [NB-1:0] bt_rd_ph0, bt_rd_ph1, bt_wr_ph0, bt_wr_ph1, bt_mwr_ph0, bt_mwr_ph1;
  logic [NB-1:0] bt_rdap_ph0, bt_rdap_ph1, bt_wrap_ph0, bt_wrap_ph1;
  logic [NUM_OPS-1:0] bt_op_ph0, bt_op_ph1;
  logic bt_wck_ph0, bt_wck_ph1, bt_wck_on;
  logic [              NB-1:0] bt_open;
  logic [`PDC_DEV_STATE_W-1:0] bt_pwr_state;
  logic [NB-1:0] bt_pre_rdy_ph0, bt_pre_rdy, bt_act_cnd_ph0, bt_act_cnd;
  logic [NB-1:0] bt_rd_cnd_ph0, bt_rd_cnd, bt_wr_cnd;

  pdc_bank_timing u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .tim            (tim),
      .pwr_clk_stop   (1'b0),
      .device_reset   (1'b0),
      .cmd_valid_ph0  (cmd_valid_ph0),
      .cmd_go_ph0     (cmd_valid_ph0),
      .cmd_op_ph0     (cmd_op_ph0),
      .cmd_bank_ph0   (cmd_bank_ph0),
      .cmd_row_ph0    ('0),
      .cmd_ap_ph0     (cmd_ap_ph0),
      .cmd_pair_ph0   (cmd_pair_ph0),
      .cmd_valid_ph1  (cmd_valid_ph1),
      .cmd_go_ph1     (cmd_valid_ph1),
      .cmd_op_ph1     (cmd_op_ph1),
      .cmd_bank_ph1   (cmd_bank_ph1),
      .cmd_row_ph1    ('0),
      .cmd_ap_ph1     (cmd_ap_ph1),
      .cmd_pair_ph1   (cmd_pair_ph1),
      .bt_pre_rdy_ph0 (bt_pre_rdy_ph0),
      .bt_pre_rdy     (bt_pre_rdy),
      .bt_ref_rdy_ph0 (),
      .bt_ref_rdy     (),
      .bt_act_cnd_ph0 (bt_act_cnd_ph0),
      .bt_act_cnd     (bt_act_cnd),
      .bt_pre_cnd_ph0 (),
      .bt_pre_cnd     (),
      .bt_rd_cnd_ph0  (bt_rd_cnd_ph0),
      .bt_rd_cnd      (bt_rd_cnd),
      .bt_wr_cnd_ph0  (),
      .bt_wr_cnd      (bt_wr_cnd),
      .bt_mwr_cnd_ph0 (),
      .bt_mwr_cnd     (),
      .bt_wck_cnd_ph0 (),
      .bt_wck_cnd     (),
      .bt_rdap_cnd_ph0(),
      .bt_rdap_cnd    (),
      .bt_wrap_cnd_ph0(),
      .bt_wrap_cnd    (),
      .bt_act_ph0     (bt_act_ph0),
      .bt_act_ph1     (bt_act_ph1),
      .bt_pre_ph0     (bt_pre_ph0),
      .bt_pre_ph1     (bt_pre_ph1),
      .bt_ref_ph0     (bt_ref_ph0),
      .bt_ref_ph1     (bt_ref_ph1),
      .bt_rd_ph0      (bt_rd_ph0),
      .bt_rd_ph1      (bt_rd_ph1),
      .bt_wr_ph0      (bt_wr_ph0),
      .bt_wr_ph1      (bt_wr_ph1),
      .bt_mwr_ph0     (bt_mwr_ph0),
      .bt_mwr_ph1     (bt_mwr_ph1),
      .bt_rdap_ph0    (bt_rdap_ph0),
      .bt_rdap_ph1    (bt_rdap_ph1),
      .bt_wrap_ph0    (bt_wrap_ph0),
      .bt_wrap_ph1    (bt_wrap_ph1),
      .bt_op_rdy_ph0  (),
      .bt_op_rdy      (),
      .bt_op_ph0      (bt_op_ph0),
      .bt_op_ph1      (bt_op_ph1),
      .bt_zql_rdy_ph0 (),
      .bt_zql_rdy     (),
      .bt_zql_ph0     (),
      .bt_zql_ph1     (),
      .bt_wck_on      (bt_wck_on),
      .bt_wck_ph0     (bt_wck_ph0),
      .bt_wck_ph1     (bt_wck_ph1),
      .bt_open        (bt_open),
      .bt_banks_idle  (),
      .bt_pwr_state   (bt_pwr_state)
  );

  pdc_bank_timing_chk #(
      .HOLD_W(HOLD_W),
      .AGE_W (AGE_W)
  ) u_chk (
      .clk           (clk),
      .rst_n         (rst_n),
      .tim           (tim),
      .pwr_clk_stop  (1'b0),
      .device_reset  (1'b0),
      .cmd_valid_ph0 (cmd_valid_ph0),
      .cmd_go_ph0    (cmd_valid_ph0),
      .cmd_op_ph0    (cmd_op_ph0),
      .cmd_bank_ph0  (cmd_bank_ph0),
      .cmd_row_ph0   ('0),
      .cmd_pair_ph0  (cmd_pair_ph0),
      .cmd_valid_ph1 (cmd_valid_ph1),
      .cmd_go_ph1    (cmd_valid_ph1),
      .cmd_op_ph1    (cmd_op_ph1),
      .cmd_bank_ph1  (cmd_bank_ph1),
      .cmd_row_ph1   ('0),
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

  // command slots
  logic                  valid [2];
  logic [  PDC_OP_W-1:0] op    [2];
  logic [PDC_BANK_W-1:0] bank  [2];
  logic                  ap    [2];
  logic                  pair  [2];
  logic                  is_row[2];
  logic                  is_col[2];
  logic                  alone [2];
  logic                  legal [2];

  assign valid[0] = cmd_valid_ph0;
  assign valid[1] = cmd_valid_ph1;
  assign op[0]    = cmd_op_ph0;
  assign op[1]    = cmd_op_ph1;
  assign bank[0]  = cmd_bank_ph0;
  assign bank[1]  = cmd_bank_ph1;
  assign ap[0]    = cmd_ap_ph0;
  assign ap[1]    = cmd_ap_ph1;
  assign pair[0]  = cmd_pair_ph0;
  assign pair[1]  = cmd_pair_ph1;

  // ACT2 one cycle after its ACT1, same phase and bank
  logic                  act_due_q;
  logic                  act_due_phase_q;
  logic [PDC_BANK_W-1:0] act_due_bank_q;

  always_ff @(posedge clk) begin
    act_due_q       <= rst_n && ((valid[0] && (op[0] == PDC_OP_ACT1)) ||
                                 (valid[1] && (op[1] == PDC_OP_ACT1)));
    act_due_phase_q <= valid[1] && (op[1] == PDC_OP_ACT1);
    act_due_bank_q <= (valid[1] && (op[1] == PDC_OP_ACT1)) ? bank[1] : bank[0];
  end

  // engine readiness of this cycle per slot
  logic [     NB-1:0] ready_act [2];
  logic [     NB-1:0] ready_pre [2];
  logic [     NB-1:0] ready_ref [2];
  logic [     NB-1:0] ready_rd  [2];
  logic [     NB-1:0] ready_wr  [2];
  logic [     NB-1:0] ready_mwr [2];
  logic [     NB-1:0] ready_rdap[2];
  logic [     NB-1:0] ready_wrap[2];
  logic [NUM_OPS-1:0] ready_op  [2];

  assign ready_act[0]  = bt_act_ph0;
  assign ready_act[1]  = bt_act_ph1;
  assign ready_pre[0]  = bt_pre_ph0;
  assign ready_pre[1]  = bt_pre_ph1;
  assign ready_ref[0]  = bt_ref_ph0;
  assign ready_ref[1]  = bt_ref_ph1;
  assign ready_rd[0]   = bt_rd_ph0;
  assign ready_rd[1]   = bt_rd_ph1;
  assign ready_wr[0]   = bt_wr_ph0;
  assign ready_wr[1]   = bt_wr_ph1;
  assign ready_mwr[0]  = bt_mwr_ph0;
  assign ready_mwr[1]  = bt_mwr_ph1;
  assign ready_rdap[0] = bt_rdap_ph0;
  assign ready_rdap[1] = bt_rdap_ph1;
  assign ready_wrap[0] = bt_wrap_ph0;
  assign ready_wrap[1] = bt_wrap_ph1;
  assign ready_op[0]   = bt_op_ph0;
  assign ready_op[1]   = bt_op_ph1;

  // Traffic and refresh commands only. Each is legal in its own phase by the engine's
  // readiness of this cycle, one row and one column command at most, never to one bank, and
  // PREAB and REFAB alone.
  logic [PDC_BANK_W-1:0] partner[2];

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      partner[s] = bank[s] ^ PDC_SCH_PAIR_XOR;
      is_row[s] = (op[s] == PDC_OP_ACT1) || (op[s] == PDC_OP_ACT2) || (op[s] == PDC_OP_PREPB) ||
                  (op[s] == PDC_OP_PREAB) || (op[s] == PDC_OP_REFPB) || (op[s] == PDC_OP_REFAB);
      is_col[s] = (op[s] == PDC_OP_RD) || (op[s] == PDC_OP_WR) || (op[s] == PDC_OP_MWR) ||
                  (op[s] == PDC_OP_CAS);
      alone[s] = (op[s] == PDC_OP_PREAB) || (op[s] == PDC_OP_REFAB);
      case (op[s])
        PDC_OP_ACT1: legal[s] = ready_act[s][bank[s]];
        PDC_OP_ACT2:
        legal[s] = act_due_q && (act_due_phase_q == s[0]) && (act_due_bank_q == bank[s]);
        PDC_OP_PREPB: legal[s] = ready_pre[s][bank[s]];
        PDC_OP_REFPB: legal[s] = ready_ref[s][bank[s]] && (!pair[s] || ready_ref[s][partner[s]]);
        PDC_OP_RD: legal[s] = ready_rd[s][bank[s]] && (!ap[s] || ready_rdap[s][bank[s]]);
        PDC_OP_WR: legal[s] = ready_wr[s][bank[s]] && (!ap[s] || ready_wrap[s][bank[s]]);
        PDC_OP_MWR: legal[s] = ready_mwr[s][bank[s]] && (!ap[s] || ready_wrap[s][bank[s]]);
        default: legal[s] = ready_op[s][op[s]];
      endcase
    end

    if (rst_n) begin
      for (int s = 0; s < 2; s++) begin
        if (valid[s]) begin
          assume (is_row[s] || is_col[s]);
          assume (legal[s]);
          assume (!alone[s] || !valid[1-s]);
        end
      end
      if (act_due_q) begin
        assume (valid[act_due_phase_q] && (op[act_due_phase_q] == PDC_OP_ACT2));
      end
      if (valid[0] && valid[1]) begin
        assume (is_row[0] != is_row[1]);
        assume (bank[0] != bank[1]);
        assume (!pair[0] || (op[0] != PDC_OP_REFPB) || (bank[1] != partner[0]));
        assume (!pair[1] || (op[1] != PDC_OP_REFPB) || (bank[0] != partner[1]));
      end
    end
  end

  // properties
  always_comb begin
    if (rst_n) begin
      assert (u_chk.ok_act);
      assert (u_chk.ok_pre);
      assert (u_chk.ok_ref);
      assert (u_chk.ok_rd);
      assert (u_chk.ok_wr);
      assert (u_chk.ok_mwr);
      assert (u_chk.ok_refab);
      assert (u_chk.ok_preab);
      assert (u_chk.ok_cas);
      assert (u_chk.ok_wck);
      assert (u_chk.wait_act);
      assert (u_chk.wait_pre);
      assert (u_chk.wait_ref);
      assert (u_chk.wait_rd);
      assert (u_chk.wait_wr);
      assert (u_chk.wait_mwr);
      assert (u_chk.wait_refab);
      assert (u_chk.wait_preab);
      assert (u_chk.wait_cas);
      assert (u_chk.wait_wck);
    end
  end

`ifdef COVER
  // Each wait can last until the cycle before its bound, for bounds of four cycles and more.
  function automatic logic last(input logic [AGE_W-1:0] age, input hold_t bound);
    last = (bound > 3) && (32'(age) + 1 == 32'(bound));
  endfunction

  always_comb begin
    if (rst_n && u_chk.watch_traffic && u_chk.active_before) begin
      cover (!u_chk.open_before[0] && !bt_act_ph1[0] && last(
          u_chk.age_act_q[0], u_chk.bound_act[1]
      ));
      cover (!u_chk.open_before[0] && !bt_ref_ph1[0] && last(
          u_chk.age_ref_q[0], u_chk.bound_ref[1]
      ));
      cover (!bt_pre_ph1[0] && last(u_chk.age_pre_q[0], u_chk.bound_pre[1]));
      cover (u_chk.open_before[0] && !bt_rd_ph1[0] && last(u_chk.age_rd_q[0], u_chk.bound_rd[1]));
      cover (u_chk.open_before[0] && !bt_wr_ph1[0] && last(u_chk.age_wr_q[0], u_chk.bound_wr[1]));
      cover (u_chk.open_before[0] && !bt_mwr_ph1[0] && last(u_chk.age_wr_q[0], u_chk.bound_mwr[1]));
      cover ((u_chk.open_before == '0) && !bt_op_ph1[PDC_OP_REFAB] && last(
          u_chk.age_refab_q, u_chk.bound_refab[1]
      ));
      cover (!bt_op_ph1[PDC_OP_PREAB] && last(u_chk.age_preab_q, u_chk.bound_preab[1]));
    end
    if (rst_n && u_chk.watch && u_chk.active_before) begin
      cover (!bt_op_ph1[PDC_OP_CAS] && last(u_chk.age_cas_q, u_chk.bound_cas[1]));
    end
    if (rst_n && u_chk.live_q && u_chk.wck_before) begin
      cover (!bt_wck_ph1 && last(u_chk.age_wck_q, u_chk.bound_wck[1]));
    end
  end
`endif

  // Lemmas of the induction. Every engine counter is at most the longest ghost spacing of
  // the commands that load it, and every ghost spacing is within its field and within what its
  // targets' waits leave of it.
  function automatic logic [PDC_NCK_W-1:0] wide(input hold_t value);
    wide = PDC_NCK_W'(value);
  endfunction

  function automatic hold_t top(input hold_t spacing);
    top = (spacing > 0) ? spacing - 1'b1 : '0;
  endfunction

  function automatic hold_t reach(input hold_t spacing, input logic [AGE_W-1:0] age);
    logic [HOLD_W+AGE_W:0] twice;
    logic [HOLD_W+AGE_W:0] span;
    twice = {age, 1'b0};
    span  = (HOLD_W + AGE_W + 1)'(spacing) + 1'b1;
    reach = (span > twice) ? hold_t'(span - twice) : '0;
  endfunction

  function automatic hold_t larger(input hold_t a, input hold_t b);
    larger = (a > b) ? a : b;
  endfunction

  function automatic hold_t later(input hold_t count);
    later = (count > 2) ? count - 2'd2 : '0;
  endfunction

  // load of a spacing in the engine, counted from phase 0 two cycles after its command
  function automatic logic [PDC_NCK_W-1:0] engine_load(input logic [PDC_NCK_W-1:0] spacing,
                                                       input logic phase);
    engine_load = (spacing + phase > 4) ? spacing + phase - 3'd4 : '0;
  endfunction

  hold_t [NB-1:0] held_act, held_pre;
  hold_t [NG-1:0] held_bg_rd;

  always_comb begin
    for (int b = 0; b < NB; b++) begin
      held_act[b] = larger(
        larger(
          larger(
            u_chk.hold_rc_q[b], u_chk.hold_rppb_q[b]
          ),
          larger(
            u_chk.hold_rpab_q, u_chk.hold_rfcpb_q[b])
        ),
        larger(
          larger(u_chk.hold_rfcab_q, u_chk.hold_rtprp_q[b]), u_chk.hold_wrprerp_q[b])
      );
      held_pre[b] = larger(larger(u_chk.hold_ras_q[b], u_chk.hold_rtp_q[b]), u_chk.hold_wrpre_q[b]);
    end
    for (int g = 0; g < NG; g++) begin
      held_bg_rd[g] = larger(u_chk.hold_ccdl_rd_q[g], u_chk.hold_wtrl_q[g]);
    end
  end

  always_comb begin
    if (rst_n) begin
      // engine state
      assert (bt_pwr_state == '0);
      assert (u_chk.hold_other_q == '0);
      assert (u_chk.settled_q);
      assert (!u_chk.live_q || (u_chk.tim_q == tim));
      for (int v = 0; v < LD_NUM; v++) begin
        if (u_chk.live_q) begin
          assert (u_dut.bt_load_val_q[0][v] == engine_load(u_dut.bt_spacing[v], 1'b0));
          assert (u_dut.bt_load_val_q[1][v] == engine_load(u_dut.bt_spacing[v], 1'b1));
        end
      end
      assert (u_dut.bt_count_q[CT_RD] <= wide(larger(u_chk.hold_ccds_rd_q, u_chk.hold_wtrs_q)));
      assert (u_dut.bt_load_q[CT_RD] <= wide(larger(u_chk.hold_ccds_rd_q, u_chk.hold_wtrs_q)));
      assert (u_dut.bt_load_s3[CT_RD] <= wide(
          later(larger(u_chk.hold_ccds_rd_q, u_chk.hold_wtrs_q))
      ));
      assert (u_dut.bt_count_q[CT_WR] <= wide(larger(u_chk.hold_ccds_wr_q, u_chk.hold_rtw_q)));
      assert (u_dut.bt_load_q[CT_WR] <= wide(larger(u_chk.hold_ccds_wr_q, u_chk.hold_rtw_q)));
      assert (u_dut.bt_load_s3[CT_WR] <= wide(
          later(larger(u_chk.hold_ccds_wr_q, u_chk.hold_rtw_q))
      ));
      assert (u_dut.bt_count_q[CT_RRD] <= wide(larger(u_chk.hold_rrd_q, u_chk.hold_pbr2act_q)));
      assert (u_dut.bt_load_q[CT_RRD] <= wide(larger(u_chk.hold_rrd_q, u_chk.hold_pbr2act_q)));
      assert (u_dut.bt_load_s3[CT_RRD] <= wide(
          later(larger(u_chk.hold_rrd_q, u_chk.hold_pbr2act_q))
      ));
      assert (u_dut.bt_count_q[CT_PBR] <= wide(u_chk.hold_pbr2pbr_q));
      assert (u_dut.bt_load_q[CT_PBR] <= wide(u_chk.hold_pbr2pbr_q));
      assert (u_dut.bt_load_s3[CT_PBR] <= wide(later(u_chk.hold_pbr2pbr_q)));
      assert (u_dut.bt_count_q[CT_ANY] <= wide(u_chk.hold_rfcab_q));
      assert (u_dut.bt_load_q[CT_ANY] <= wide(u_chk.hold_rfcab_q));
      assert (u_dut.bt_load_s3[CT_ANY] <= wide(later(u_chk.hold_rfcab_q)));
      assert (u_dut.bt_count_q[CT_NMRW] == '0);
      assert (u_dut.bt_load_q[CT_NMRW] == '0);
      assert (u_dut.bt_load_s3[CT_NMRW] == '0);
      assert (u_dut.bt_count_q[CT_CK] == '0);
      assert (u_dut.bt_load_q[CT_CK] == '0);
      assert (u_dut.bt_load_s3[CT_CK] == '0);
      assert (u_dut.bt_count_q[CT_CAS] <= wide(u_chk.hold_wcks_q));
      assert (u_dut.bt_load_q[CT_CAS] <= wide(u_chk.hold_wcks_q));
      assert (u_dut.bt_load_s3[CT_CAS] <= wide(later(u_chk.hold_wcks_q)));
      for (int g = 0; g < NG; g++) begin
        assert (u_dut.bt_count_q[CT_BG_RD+g] <= wide(held_bg_rd[g]));
        assert (u_dut.bt_load_q[CT_BG_RD+g] <= wide(held_bg_rd[g]));
        assert (u_dut.bt_load_s3[CT_BG_RD+g] <= wide(later(held_bg_rd[g])));
        assert (u_dut.bt_count_q[CT_BG_WR+g] <= wide(u_chk.hold_ccdl_wr_q[g]));
        assert (u_dut.bt_load_q[CT_BG_WR+g] <= wide(u_chk.hold_ccdl_wr_q[g]));
        assert (u_dut.bt_load_s3[CT_BG_WR+g] <= wide(later(u_chk.hold_ccdl_wr_q[g])));
      end
      for (int b = 0; b < NB; b++) begin
        assert (u_dut.bt_count_q[CT_ACT+b] <= wide(held_act[b]));
        assert (u_dut.bt_load_q[CT_ACT+b] <= wide(held_act[b]));
        assert (u_dut.bt_load_s3[CT_ACT+b] <= wide(later(held_act[b])));
        assert (u_dut.bt_count_q[CT_PRE+b] <= wide(held_pre[b]));
        assert (u_dut.bt_load_q[CT_PRE+b] <= wide(held_pre[b]));
        assert (u_dut.bt_load_s3[CT_PRE+b] <= wide(later(held_pre[b])));
        assert (u_dut.bt_count_q[CT_COL+b] <= wide(u_chk.hold_rcd_q[b]));
        assert (u_dut.bt_load_q[CT_COL+b] <= wide(u_chk.hold_rcd_q[b]));
        assert (u_dut.bt_load_s3[CT_COL+b] <= wide(later(u_chk.hold_rcd_q[b])));
        assert (u_dut.bt_count_q[CT_MWR+b] <= wide(u_chk.hold_ccdmw_q[b]));
        assert (u_dut.bt_load_q[CT_MWR+b] <= wide(u_chk.hold_ccdmw_q[b]));
        assert (u_dut.bt_load_s3[CT_MWR+b] <= wide(later(u_chk.hold_ccdmw_q[b])));
      end

      // four-activate window, one place behind the ghost while an ACT1 is in _s3
      for (int i = 0; i < 3; i++) begin
        assert (u_chk.hold_faw_q[i+1] <= u_chk.hold_faw_q[i]);
        if (u_dut.bt_act1_any_s3) begin
          assert (u_dut.bt_faw_q[i] <= wide(u_chk.hold_faw_q[i+1]));
        end
      end
      if (u_dut.bt_act1_any_s3) begin
        assert (u_dut.bt_faw_load_s3 <= wide(later(u_chk.hold_faw_q[0])));
      end
      for (int i = 0; i < 4; i++) begin
        if (!u_dut.bt_act1_any_s3) begin
          assert (u_dut.bt_faw_q[i] <= wide(u_chk.hold_faw_q[i]));
        end
        assert (u_chk.hold_faw_q[i] <= top(u_chk.t_faw));
      end

      // ghost spacings within their fields and their targets' waits
      assert (u_chk.hold_rpab_q <= top(u_chk.t_rpab));
      assert (u_chk.hold_rfcab_q <= top(u_chk.t_rfcab));
      assert (u_chk.hold_rrd_q <= top(u_chk.t_rrd));
      assert (u_chk.hold_pbr2act_q <= top(u_chk.t_pbr2act));
      assert (u_chk.hold_pbr2pbr_q <= top(u_chk.t_pbr2pbr));
      assert (u_chk.hold_ccds_rd_q <= top(u_chk.t_ccds));
      assert (u_chk.hold_wtrs_q <= top(u_chk.t_wtrs));
      assert (u_chk.hold_ccds_wr_q <= top(u_chk.t_ccds));
      assert (u_chk.hold_rtw_q <= top(u_chk.t_rtw));
      assert (u_chk.hold_wcks_q <= top(u_chk.t_wcks));
      assert (u_chk.hold_rfcab_q <= reach(u_chk.t_rfcab, u_chk.age_cas_q));
      assert (u_chk.hold_wcks_q <= reach(u_chk.t_wcks, u_chk.age_wck_q));
      assert (u_chk.hold_rpab_q <= reach(u_chk.t_rpab, u_chk.age_refab_q));
      assert (u_chk.hold_rfcab_q <= reach(u_chk.t_rfcab, u_chk.age_refab_q));
      assert (u_chk.hold_rfcab_q <= reach(u_chk.t_rfcab, u_chk.age_preab_q));
      for (int g = 0; g < NG; g++) begin
        assert (u_chk.hold_ccdl_rd_q[g] <= top(u_chk.t_ccdl));
        assert (u_chk.hold_wtrl_q[g] <= top(u_chk.t_wtrl));
        assert (u_chk.hold_ccdl_wr_q[g] <= top(u_chk.t_ccdl));
      end
      for (int b = 0; b < NB; b++) begin
        int g;
        g = b / BANKS_PER_GROUP;
        assert (u_chk.hold_rc_q[b] <= top(u_chk.t_rc));
        assert (u_chk.hold_rppb_q[b] <= top(u_chk.t_rppb));
        assert (u_chk.hold_rfcpb_q[b] <= top(u_chk.t_rfcpb));
        assert (u_chk.hold_rtprp_q[b] <= top(u_chk.t_rtp_rp));
        assert (u_chk.hold_wrprerp_q[b] <= top(u_chk.t_wrpre_rp));
        assert (u_chk.hold_ras_q[b] <= top(u_chk.t_ras));
        assert (u_chk.hold_rtp_q[b] <= top(u_chk.t_rtp));
        assert (u_chk.hold_wrpre_q[b] <= top(u_chk.t_wrpre));
        assert (u_chk.hold_rcd_q[b] <= top(u_chk.t_rcd));
        assert (u_chk.hold_ccdmw_q[b] <= top(u_chk.t_ccdmw));

        // ACT and REFPB
        assert (u_chk.hold_rc_q[b] <= reach(u_chk.t_rc, u_chk.age_ref_q[b]));
        assert (u_chk.hold_rppb_q[b] <= reach(u_chk.t_rppb, u_chk.age_ref_q[b]));
        assert (u_chk.hold_rpab_q <= reach(u_chk.t_rpab, u_chk.age_ref_q[b]));
        assert (u_chk.hold_rfcpb_q[b] <= reach(u_chk.t_rfcpb, u_chk.age_ref_q[b]));
        assert (u_chk.hold_rfcab_q <= reach(u_chk.t_rfcab, u_chk.age_ref_q[b]));
        assert (u_chk.hold_rtprp_q[b] <= reach(u_chk.t_rtp_rp, u_chk.age_ref_q[b]));
        assert (u_chk.hold_wrprerp_q[b] <= reach(u_chk.t_wrpre_rp, u_chk.age_ref_q[b]));
        assert (u_chk.hold_pbr2pbr_q <= reach(u_chk.t_pbr2pbr, u_chk.age_ref_q[b]));
        assert (u_chk.age_act_q[b] <= u_chk.age_ref_q[b]);
        assert (u_chk.hold_rrd_q <= reach(u_chk.t_rrd, u_chk.age_act_q[b]));
        assert (u_chk.hold_pbr2act_q <= reach(u_chk.t_pbr2act, u_chk.age_act_q[b]));
        for (int i = 0; i < 4; i++) begin
          assert (u_chk.hold_faw_q[i] <= reach(u_chk.t_faw, u_chk.age_act_q[b]));
        end

        // refresh of every bank
        assert (u_chk.hold_rc_q[b] <= reach(u_chk.t_rc, u_chk.age_refab_q));
        assert (u_chk.hold_rppb_q[b] <= reach(u_chk.t_rppb, u_chk.age_refab_q));
        assert (u_chk.hold_rfcpb_q[b] <= reach(u_chk.t_rfcpb, u_chk.age_refab_q));
        assert (u_chk.hold_rtprp_q[b] <= reach(u_chk.t_rtp_rp, u_chk.age_refab_q));
        assert (u_chk.hold_wrprerp_q[b] <= reach(u_chk.t_wrpre_rp, u_chk.age_refab_q));

        // PREPB and PREAB
        assert (u_chk.hold_ras_q[b] <= reach(u_chk.t_ras, u_chk.age_pre_q[b]));
        assert (u_chk.hold_rtp_q[b] <= reach(u_chk.t_rtp, u_chk.age_pre_q[b]));
        assert (u_chk.hold_wrpre_q[b] <= reach(u_chk.t_wrpre, u_chk.age_pre_q[b]));
        assert (u_chk.hold_rfcab_q <= reach(u_chk.t_rfcab, u_chk.age_pre_q[b]));
        assert (u_chk.hold_ras_q[b] <= reach(u_chk.t_ras, u_chk.age_preab_q));
        assert (u_chk.hold_rtp_q[b] <= reach(u_chk.t_rtp, u_chk.age_preab_q));
        assert (u_chk.hold_wrpre_q[b] <= reach(u_chk.t_wrpre, u_chk.age_preab_q));

        // column commands
        assert (u_chk.age_rd_q[b] == u_chk.age_wr_q[b]);
        assert (u_chk.hold_rcd_q[b] <= reach(u_chk.t_rcd, u_chk.age_rd_q[b]));
        assert (u_chk.hold_ccds_rd_q <= reach(u_chk.t_ccds, u_chk.age_rd_q[b]));
        assert (u_chk.hold_wtrs_q <= reach(u_chk.t_wtrs, u_chk.age_rd_q[b]));
        assert (u_chk.hold_ccdl_rd_q[g] <= reach(u_chk.t_ccdl, u_chk.age_rd_q[b]));
        assert (u_chk.hold_wtrl_q[g] <= reach(u_chk.t_wtrl, u_chk.age_rd_q[b]));
        assert (u_chk.hold_rfcab_q <= reach(u_chk.t_rfcab, u_chk.age_rd_q[b]));
        assert (u_chk.hold_ccds_wr_q <= reach(u_chk.t_ccds, u_chk.age_rd_q[b]));
        assert (u_chk.hold_rtw_q <= reach(u_chk.t_rtw, u_chk.age_rd_q[b]));
        assert (u_chk.hold_ccdl_wr_q[g] <= reach(u_chk.t_ccdl, u_chk.age_rd_q[b]));
        assert (u_chk.hold_ccdmw_q[b] <= reach(u_chk.t_ccdmw, u_chk.age_rd_q[b]));
      end
    end
  end

endmodule
