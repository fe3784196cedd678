`include "pdc_widths.vh"

// Channel spacings and phase choice of the pick
//
// The pick gives every grant its phase, so it keeps tRRD, the four-activate window and tCCD_S
// as counters of its own, loaded from the grants of the issue stage and the phases they were
// given. Early in the cycle these tell in which phases of the next cycle an ACT1 or a column
// may go. Late in the cycle the new grants get their phases: a second part or an ACT1 keeps
// its phase, and the column takes the other one or waits.
module pdc_sched_phase (
  input  wire                         clk,
  input  wire                         rst_n,
  input  wire [`PDC_TV_W-1:0]         tim,

  // grants in the issue stage
  input  wire                         iss_act1_s2,
  input  wire                         iss_two_part_s2,
  input  wire                         iss_rd_s2,
  input  wire                         iss_wr_s2,
  input  wire [`PDC_BG_W-1:0]         iss_col_bg_s2,
  input  wire                         iss_col_go_s2,
  input  wire                         iss_row_go_s2,

  // what the next cycle allows, early in the cycle
  output wire                         phs_act_ph1_s1,
  output wire                         phs_rd_ph1_s1,
  output wire                         phs_wr_ph1_s1,
  output wire                         phs_ph0_bg_vld_s1,
  output wire [`PDC_BG_W-1:0]         phs_ph0_bg_s1,
  output wire                         phs_col_bg_vld_s1,

  // new grants and their phase-0 readiness
  input  wire                         gnt_new_col_rd_s1,
  input  wire                         gnt_new_col_wr_s1,
  input  wire                         gnt_new_col_cas_s1,
  input  wire                         gnt_new_col_seq_s1,
  input  wire                         gnt_new_row_rdq_s1,
  input  wire                         gnt_new_row_wrq_s1,
  input  wire                         gnt_new_row_cmd_s1,
  input  wire                         gnt_new_row_seq_s1,
  input  wire [`PDC_OP_W-1:0]         gnt_cmd_op_s1,
  input  wire [`PDC_BANK_W-1:0]       gnt_cmd_bank_s1,
  input  wire                         gnt_cmd_ap_s1,
  input  wire                         pck_rd_col_ph0_s1,
  input  wire                         pck_wr_col_ph0_s1,
  input  wire                         pck_rd_row_act_s1,
  input  wire                         pck_rd_row_ph0_s1,
  input  wire                         pck_wr_row_act_s1,
  input  wire                         pck_wr_row_ph0_s1,
  input  wire [`PDC_OP_W-1:0]         seq_cmd_op,
  input  wire [`PDC_BANK_W-1:0]       seq_cmd_bank,
  input  wire                         seq_cmd_zq_latch,
  input  wire                         seq_cmd_ap,
  input  wire [`PDC_NUM_BANKS-1:0]    bt_pre_rdy_ph0,
  input  wire [`PDC_NUM_BANKS-1:0]    bt_ref_rdy_ph0,
  input  wire [(1<<`PDC_OP_W)-1:0]    bt_op_rdy_ph0,
  input  wire                         bt_zql_rdy_ph0,

  // phases, and grants that get none
  output reg                          phs_row_kill_s1,
  output reg                          phs_col_kill_s1,
  output reg                          phs_row_phase_s2,
  output reg                          phs_col_phase_s2
);

`include "pdc_params.vh"
`include "pdc_dfi.vh"
`include "pdc_regmap.vh"

  localparam integer NCK_W = 8;
  localparam integer FAW_DEPTH = 4;

  localparam [`PDC_BANK_W-1:0] PAIR_XOR = {1'b1, {(`PDC_BANK_W-1){1'b0}}};

  localparam [NCK_W-1:0] NCK_ZERO = {NCK_W{1'b0}};
  localparam [NCK_W-1:0] NCK_ONE = 1;
  localparam [NCK_W-1:0] NCK_TWO = 2;
  localparam [NCK_W-1:0] NCK_THREE = 3;
  localparam [NCK_W-1:0] NCK_FOUR = 4;
  localparam [NCK_W-1:0] NCK_FIVE = 5;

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
      load_of = ({1'b0, spacing} + {{NCK_W{1'b0}}, phase} > {1'b0, NCK_TWO}) ?
                spacing + {{(NCK_W-1){1'b0}}, phase} - NCK_TWO : NCK_ZERO;
    end
  endfunction

  wire [NCK_W-1:0] t_rrd  = tim[PDC_TV_TRRD_MSB:PDC_TV_TRRD_LSB];
  wire [NCK_W-1:0] t_faw  = tim[PDC_TV_TFAW_MSB:PDC_TV_TFAW_LSB];
  wire [NCK_W-1:0] t_ccds = tim[PDC_TV_TCCDS_MSB:PDC_TV_TCCDS_LSB];
  wire [NCK_W-1:0] t_ccdl = tim[PDC_TV_TCCDL_MSB:PDC_TV_TCCDL_LSB];

  // Load values and short-spacing flags, registered because the fields are quasi-static
  reg [NCK_W-1:0] phs_rrd_ld_ph0_q;
  reg [NCK_W-1:0] phs_rrd_ld_ph1_q;
  reg [NCK_W-1:0] phs_faw_ld_ph0_q;
  reg [NCK_W-1:0] phs_faw_ld_ph1_q;
  reg [NCK_W-1:0] phs_ccds_ld_ph0_q;
  reg [NCK_W-1:0] phs_ccds_ld_ph1_q;
  reg [1:0]       phs_ccds_gap_ph0_q;
  reg [1:0]       phs_ccds_gap_ph1_q;
  reg [1:0]       phs_ccdl_late_q;
  reg [1:0]       phs_ccdl_hold_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phs_rrd_ld_ph0_q   <= NCK_ZERO;
      phs_rrd_ld_ph1_q   <= NCK_ZERO;
      phs_faw_ld_ph0_q   <= NCK_ZERO;
      phs_faw_ld_ph1_q   <= NCK_ZERO;
      phs_ccds_ld_ph0_q  <= NCK_ZERO;
      phs_ccds_ld_ph1_q  <= NCK_ZERO;
      phs_ccds_gap_ph0_q <= 2'b00;
      phs_ccds_gap_ph1_q <= 2'b00;
      phs_ccdl_late_q    <= 2'b00;
      phs_ccdl_hold_q    <= 2'b00;
    end else begin
      phs_rrd_ld_ph0_q   <= load_of(t_rrd, 1'b0);
      phs_rrd_ld_ph1_q   <= load_of(t_rrd, 1'b1);
      phs_faw_ld_ph0_q   <= load_of(t_faw, 1'b0);
      phs_faw_ld_ph1_q   <= load_of(t_faw, 1'b1);
      phs_ccds_ld_ph0_q  <= load_of(t_ccds, 1'b0);
      phs_ccds_ld_ph1_q  <= load_of(t_ccds, 1'b1);
      // A column in phase q of this cycle lets one in phase p of the next go when
      // tCCD_S <= 2 + p - q, here per q and p.
      phs_ccds_gap_ph0_q <= {t_ccds <= NCK_THREE, t_ccds <= NCK_TWO};
      phs_ccds_gap_ph1_q <= {t_ccds <= NCK_TWO, t_ccds <= NCK_ONE};
      // a column in phase q bars its group from phase 0 two cycles later when tCCD_L > 4 - q
      phs_ccdl_late_q    <= {t_ccdl > NCK_THREE, t_ccdl > NCK_FOUR};
      // and from phase 1 as well when tCCD_L > 5 - q
      phs_ccdl_hold_q    <= {t_ccdl > NCK_FOUR, t_ccdl > NCK_FIVE};
    end
  end

  // Counters in nCK from phase 0 of this cycle, for the grants up to the last cycle. The
  // grant in the issue stage goes into the next value and, for columns, into this cycle's
  // answer. An ACT1 now leaves the next row slot to its second part, so only the older ACT1s
  // count for the next one.
  reg [NCK_W-1:0] phs_rrd_q;
  reg [NCK_W-1:0] phs_faw_q [0:FAW_DEPTH-1];
  reg [NCK_W-1:0] phs_rd_q;
  reg [NCK_W-1:0] phs_wr_q;

  wire [NCK_W-1:0] phs_act_ld_s2  = phs_row_phase_s2 ? phs_rrd_ld_ph1_q : phs_rrd_ld_ph0_q;
  wire [NCK_W-1:0] phs_faw_ld_s2  = phs_row_phase_s2 ? phs_faw_ld_ph1_q : phs_faw_ld_ph0_q;
  wire [NCK_W-1:0] phs_col_ld_s2  = phs_col_phase_s2 ? phs_ccds_ld_ph1_q : phs_ccds_ld_ph0_q;
  wire [NCK_W-1:0] phs_rrd_dn_s2  = count_down(phs_rrd_q);
  wire [NCK_W-1:0] phs_rd_dn_s2   = count_down(phs_rd_q);
  wire [NCK_W-1:0] phs_wr_dn_s2   = count_down(phs_wr_q);
  wire [1:0]       phs_col_gap_s2 = phs_col_phase_s2 ? phs_ccds_gap_ph1_q : phs_ccds_gap_ph0_q;

  // Counter loads take only the grants that went. The early answers below still see every
  // grant, because the go signals come too late in the cycle for the pick.
  wire phs_act1_go_s2 = iss_act1_s2 && iss_row_go_s2;
  wire phs_rd_go_s2   = iss_rd_s2 && iss_col_go_s2;
  wire phs_wr_go_s2   = iss_wr_s2 && iss_col_go_s2;

  wire phs_act_ph0_s1 = (phs_rrd_q <= NCK_TWO) && (phs_faw_q[FAW_DEPTH-1] <= NCK_TWO);
  assign phs_act_ph1_s1 = (phs_rrd_q <= NCK_THREE) && (phs_faw_q[FAW_DEPTH-1] <= NCK_THREE);

  wire phs_rd_ph0_s1 = (phs_rd_q <= NCK_TWO) && (!iss_rd_s2 || phs_col_gap_s2[0]);
  wire phs_wr_ph0_s1 = (phs_wr_q <= NCK_TWO) && (!iss_wr_s2 || phs_col_gap_s2[0]);

  assign phs_rd_ph1_s1 = (phs_rd_q <= NCK_THREE) && (!iss_rd_s2 || phs_col_gap_s2[1]);
  assign phs_wr_ph1_s1 = (phs_wr_q <= NCK_THREE) && (!iss_wr_s2 || phs_col_gap_s2[1]);

  // the column that went in the last cycle, for its group's phase 0 two cycles later
  reg                 phs_last_col_q;
  reg [`PDC_BG_W-1:0] phs_last_bg_q;
  reg                 phs_last_phase_q;

  assign phs_ph0_bg_vld_s1 = phs_last_col_q && phs_ccdl_late_q[phs_last_phase_q];
  assign phs_ph0_bg_s1     = phs_last_bg_q;
  assign phs_col_bg_vld_s1 = phs_last_col_q && phs_ccdl_hold_q[phs_last_phase_q];

  integer slot;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phs_rrd_q        <= NCK_ZERO;
      phs_rd_q         <= NCK_ZERO;
      phs_wr_q         <= NCK_ZERO;
      for (slot = 0; slot < FAW_DEPTH; slot = slot + 1) begin
        phs_faw_q[slot] <= NCK_ZERO;
      end
      phs_last_col_q   <= 1'b0;
      phs_last_bg_q    <= {`PDC_BG_W{1'b0}};
      phs_last_phase_q <= 1'b0;
    end else begin
      phs_rrd_q <= (phs_act1_go_s2 && (phs_act_ld_s2 > phs_rrd_dn_s2)) ? phs_act_ld_s2 :
                                                                           phs_rrd_dn_s2;
      phs_rd_q  <= (phs_rd_go_s2 && (phs_col_ld_s2 > phs_rd_dn_s2)) ? phs_col_ld_s2 : phs_rd_dn_s2;
      phs_wr_q  <= (phs_wr_go_s2 && (phs_col_ld_s2 > phs_wr_dn_s2)) ? phs_col_ld_s2 : phs_wr_dn_s2;
      if (phs_act1_go_s2) begin
        phs_faw_q[0] <= phs_faw_ld_s2;
        for (slot = 1; slot < FAW_DEPTH; slot = slot + 1) begin
          phs_faw_q[slot] <= count_down(phs_faw_q[slot-1]);
        end
      end else begin
        for (slot = 0; slot < FAW_DEPTH; slot = slot + 1) begin
          phs_faw_q[slot] <= count_down(phs_faw_q[slot]);
        end
      end
      phs_last_col_q   <= phs_rd_go_s2 || phs_wr_go_s2;
      phs_last_bg_q    <= iss_col_bg_s2;
      phs_last_phase_q <= phs_col_phase_s2;
    end
  end

  // Phase-0 readiness of every source, ahead of the grant, which arrives late and only
  // selects among them.
  reg phs_seq_ph0_s1;
  reg phs_cmd_ph0_s1;

  always @(*) begin
    case (seq_cmd_op)
      PDC_OP_PREPB: phs_seq_ph0_s1 = bt_pre_rdy_ph0[seq_cmd_bank];
      PDC_OP_REFPB: phs_seq_ph0_s1 = bt_ref_rdy_ph0[seq_cmd_bank] &&
                                     (!seq_cmd_ap || bt_ref_rdy_ph0[seq_cmd_bank ^ PAIR_XOR]);
      PDC_OP_MPC:   phs_seq_ph0_s1 = bt_op_rdy_ph0[PDC_OP_MPC] &&
                                     (!seq_cmd_zq_latch || bt_zql_rdy_ph0);
      default:      phs_seq_ph0_s1 = bt_op_rdy_ph0[seq_cmd_op];
    endcase

    case (gnt_cmd_op_s1)
      PDC_OP_REFPB: phs_cmd_ph0_s1 = bt_ref_rdy_ph0[gnt_cmd_bank_s1] &&
                                     (!gnt_cmd_ap_s1 || bt_ref_rdy_ph0[gnt_cmd_bank_s1 ^ PAIR_XOR]);
      PDC_OP_PREPB: phs_cmd_ph0_s1 = bt_pre_rdy_ph0[gnt_cmd_bank_s1];
      default:      phs_cmd_ph0_s1 = bt_op_rdy_ph0[gnt_cmd_op_s1];
    endcase
  end

  wire phs_rd_row_ph0_s1 = pck_rd_row_ph0_s1 && (!pck_rd_row_act_s1 || phs_act_ph0_s1);
  wire phs_wr_row_ph0_s1 = pck_wr_row_ph0_s1 && (!pck_wr_row_act_s1 || phs_act_ph0_s1);

  wire phs_col_ph0_s1 = (gnt_new_col_rd_s1 && pck_rd_col_ph0_s1 && phs_rd_ph0_s1) ||
                        (gnt_new_col_wr_s1 && pck_wr_col_ph0_s1 && phs_wr_ph0_s1) ||
                        (gnt_new_col_cas_s1 && bt_op_rdy_ph0[PDC_OP_CAS]) ||
                        (gnt_new_col_seq_s1 && phs_seq_ph0_s1);
  wire phs_row_ph0_s1 = (gnt_new_row_rdq_s1 && phs_rd_row_ph0_s1) ||
                        (gnt_new_row_wrq_s1 && phs_wr_row_ph0_s1) ||
                        (gnt_new_row_cmd_s1 && phs_cmd_ph0_s1) ||
                        (gnt_new_row_seq_s1 && phs_seq_ph0_s1);
  wire phs_row_act_s1 = (gnt_new_row_rdq_s1 && pck_rd_row_act_s1) ||
                        (gnt_new_row_wrq_s1 && pck_wr_row_act_s1);

  // Phases of the new grants. A second part of the grant in the issue stage or an ACT1 keeps
  // its phase and the column takes the other one, or waits when that one is not ready. Any
  // other row command yields its phase to the column and waits in the same way.
  wire phs_row_vld_s1 = gnt_new_row_rdq_s1 || gnt_new_row_wrq_s1 || gnt_new_row_cmd_s1 ||
                        gnt_new_row_seq_s1;
  wire phs_col_vld_s1 = gnt_new_col_rd_s1 || gnt_new_col_wr_s1 || gnt_new_col_cas_s1 ||
                        gnt_new_col_seq_s1;
  reg  phs_row_phase_s1;
  reg  phs_col_phase_s1;

  always @(*) begin
    phs_row_phase_s1 = !phs_row_ph0_s1;
    phs_row_kill_s1  = 1'b0;
    phs_col_phase_s1 = !phs_col_ph0_s1;
    phs_col_kill_s1  = 1'b0;
    if (iss_two_part_s2) begin
      phs_col_phase_s1 = !phs_row_phase_s2;
      phs_col_kill_s1  = phs_row_phase_s2 && !phs_col_ph0_s1;
    end else if (phs_row_vld_s1 && phs_row_act_s1) begin
      phs_col_phase_s1 = phs_row_ph0_s1;
      phs_col_kill_s1  = !phs_row_ph0_s1 && !phs_col_ph0_s1;
    end else if (phs_row_vld_s1 && phs_col_vld_s1) begin
      phs_row_phase_s1 = phs_col_ph0_s1;
      phs_row_kill_s1  = !phs_col_ph0_s1 && !phs_row_ph0_s1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phs_row_phase_s2 <= 1'b0;
      phs_col_phase_s2 <= 1'b0;
    end else begin
      phs_row_phase_s2 <= phs_row_phase_s1;
      phs_col_phase_s2 <= phs_col_phase_s1;
    end
  end

endmodule
