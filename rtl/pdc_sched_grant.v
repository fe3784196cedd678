`include "pdc_widths.vh"

// Grant choice of one channel
//
// We rank the queue picks against refresh, the idle close, the auto-CAS and the sequencer and
// register at most one column grant and one row grant with their kind and bank. The queue of
// the current direction owns the row slot. Only in the last part of a batch, and only when
// the current direction has no ACT to send, the next direction's activations take it so that
// its first column commands find rows open.
// The phase unit sees each new grant and may withhold it. The masks that the picks and
// candidacy need for the grants in the issue stage are decoded here and registered with them.
module pdc_sched_grant #(
  parameter integer RDQ_DEPTH = 48,
  parameter integer WRQ_DEPTH = 32
) (
  input  wire                                  clk,
  input  wire                                  rst_n,

  // sequencer port
  input  wire                                  seq_cmd_valid,
  input  wire [`PDC_OP_W-1:0]                  seq_cmd_op,
  input  wire [`PDC_BANK_W-1:0]                seq_cmd_bank,
  input  wire [`PDC_ROW_W-1:0]                 seq_cmd_arg,
  input  wire                                  seq_cmd_ap,
  input  wire                                  seq_cmd_zq_latch,
  input  wire [`PDC_TAG_W-1:0]                 seq_cmd_tag,

  // engine readiness
  input  wire [`PDC_NUM_BANKS-1:0]             bt_pre_rdy,
  input  wire [`PDC_NUM_BANKS-1:0]             bt_ref_rdy,
  input  wire [(1<<`PDC_OP_W)-1:0]             bt_op_rdy,
  input  wire                                  bt_zql_rdy,
  input  wire                                  bt_wck_on,

  // enables and masks for the issue stage
  input  wire                                  gnt_traffic_en_s1,
  input  wire                                  msk_any_issue_s2,
  input  wire                                  msk_row_slot_s2,
  input  wire                                  mode_wr_s2,
  input  wire                                  mode_prep_s2,
  input  wire                                  mode_switch_s1,
  input  wire                                  pend_any_s1,
  input  wire [`PDC_NUM_BANKS-1:0]             sum_col_hit_s1,
  input  wire [`PDC_NUM_BANKS-1:0]             cnd_ap_last_s1,

  // queue picks
  input  wire [RDQ_DEPTH-1:0]                  pck_rd_col_win_s1,
  input  wire                                  pck_rd_col_any_s1,
  input  wire [`PDC_BANK_W-1:0]                pck_rd_col_bank_s1,
  input  wire [RDQ_DEPTH-1:0]                  pck_rd_row_win_s1,
  input  wire                                  pck_rd_row_any_s1,
  input  wire                                  pck_rd_row_forced_s1,
  input  wire [`PDC_BANK_W-1:0]                pck_rd_row_bank_s1,
  input  wire [WRQ_DEPTH-1:0]                  pck_wr_col_win_s1,
  input  wire                                  pck_wr_col_any_s1,
  input  wire [`PDC_BANK_W-1:0]                pck_wr_col_bank_s1,
  input  wire [WRQ_DEPTH-1:0]                  pck_wr_row_win_s1,
  input  wire                                  pck_wr_row_any_s1,
  input  wire                                  pck_wr_row_forced_s1,
  input  wire [`PDC_BANK_W-1:0]                pck_wr_row_bank_s1,
  input  wire                                  pck_rd_row_act_s1,
  input  wire                                  pck_wr_row_act_s1,
  input  wire                                  pck_rd_row_act_any_s1,
  input  wire                                  pck_wr_row_act_any_s1,

  // channel spacings and the phase unit's answer
  input  wire                                  phs_rd_ph1_s1,
  input  wire                                  phs_wr_ph1_s1,
  input  wire                                  phs_row_kill_s1,
  input  wire                                  phs_col_kill_s1,

  // refresh and idle close
  input  wire                                  page_ref_cand_s1,
  input  wire [`PDC_OP_W-1:0]                  page_ref_op_s1,
  input  wire [`PDC_BANK_W-1:0]                page_ref_bank_s1,
  input  wire                                  page_ref_pair_s1,
  input  wire                                  page_ref_urgent_s1,
  input  wire                                  page_ref_due_s1,
  input  wire                                  page_idle_cand_s1,
  input  wire [`PDC_BANK_W-1:0]                page_idle_bank_s1,

  // row command that the issue stage sends
  input  wire                                  iss_row_go_s2,
  input  wire [`PDC_OP_W-1:0]                  iss_row_op_s2,
  input  wire [`PDC_BANK_W-1:0]                iss_row_bank_s2,
  input  wire [`PDC_ROW_W-1:0]                 iss_row_row_s2,
  input  wire                                  iss_row_phase_s2,

  // nothing granted this cycle
  output wire                                  gnt_none_s1,

  // new grants, to the phase unit
  output wire                                  gnt_new_col_rd_s1,
  output wire                                  gnt_new_col_wr_s1,
  output wire                                  gnt_new_col_cas_s1,
  output wire                                  gnt_new_col_seq_s1,
  output wire                                  gnt_new_row_rdq_s1,
  output wire                                  gnt_new_row_wrq_s1,
  output wire                                  gnt_new_row_cmd_s1,
  output wire                                  gnt_new_row_seq_s1,
  output wire [`PDC_OP_W-1:0]                  gnt_cmd_op_s1,
  output wire [`PDC_BANK_W-1:0]                gnt_cmd_bank_s1,
  output wire                                  gnt_cmd_ap_s1,

  // grants
  output reg  [2:0]                            gnt_col_kind_s2,
  output reg  [RDQ_DEPTH-1:0]                  gnt_col_rd_s2,
  output reg  [WRQ_DEPTH-1:0]                  gnt_col_wr_s2,
  output reg  [`PDC_BANK_W-1:0]                gnt_col_bank_s2,
  output reg  [2:0]                            gnt_row_kind_s2,
  output wire [RDQ_DEPTH-1:0]                  gnt_row_rd_s2,
  output wire [WRQ_DEPTH-1:0]                  gnt_row_wr_s2,
  output reg  [`PDC_OP_W-1:0]                  gnt_row_op_s2,
  output reg  [(1<<`PDC_OP_W)-1:0]             gnt_op_hot_s2,
  output reg  [`PDC_BANK_W-1:0]                gnt_row_bank_s2,
  output reg                                   gnt_row_ap_s2,
  output reg  [`PDC_OP_W-1:0]                  gnt_seq_op_s2,
  output reg  [`PDC_BANK_W-1:0]                gnt_seq_bank_s2,
  output reg  [`PDC_ROW_W-1:0]                 gnt_seq_arg_s2,
  output reg                                   gnt_seq_ap_s2,
  output reg  [`PDC_TAG_W-1:0]                 gnt_seq_tag_s2,

  // second part of ACT or MRW
  output reg                                   gnt_p2_valid_s2,
  output reg  [`PDC_OP_W-1:0]                  gnt_p2_op_s2,
  output reg  [`PDC_BANK_W-1:0]                gnt_p2_bank_s2,
  output reg  [`PDC_ROW_W-1:0]                 gnt_p2_row_s2,
  output reg                                   gnt_p2_phase_s2,
  output reg                                   gnt_p2_seq_s2,

  // decoded grants of the issue stage
  output reg                                   gnt_col_data_s2,
  output reg  [`PDC_NUM_BANKS-1:0]             gnt_col_bank_hot_s2,
  output reg                                   gnt_row_queue_s2,
  output reg                                   gnt_row_bank_vld_s2,
  output reg                                   gnt_row_refpb_s2,
  output reg                                   gnt_row_mrw1_s2,
  output reg                                   gnt_all_s2,
  output reg  [`PDC_NUM_BANKS-1:0]             gnt_row_bank_hot_s2,
  output reg  [`PDC_NUM_BANKS-1:0]             gnt_p2_bank_hot_s2
);

`include "pdc_params.vh"
`include "pdc_dfi.vh"
`include "pdc_sched_kinds.vh"

  localparam integer OPS   = 1 << PDC_OP_W;
  localparam integer BANKS = PDC_NUM_BANKS;

  localparam [BANKS-1:0] BANK_ONE = {{(BANKS-1){1'b0}}, 1'b1};
  localparam [OPS-1:0]   OP_ONE   = {{(OPS-1){1'b0}}, 1'b1};

  // sequencer command readiness
  reg gnt_seq_rdy_s1;
  reg gnt_seq_is_col_s1;

  always @(*) begin
    gnt_seq_is_col_s1 = (seq_cmd_op == PDC_OP_MRR) || (seq_cmd_op == PDC_OP_CAS);
    case (seq_cmd_op)
      PDC_OP_PREPB: gnt_seq_rdy_s1 = bt_pre_rdy[seq_cmd_bank];
      PDC_OP_REFPB: gnt_seq_rdy_s1 = bt_ref_rdy[seq_cmd_bank] &&
                                     (!seq_cmd_ap || bt_ref_rdy[seq_cmd_bank ^ PDC_SCH_PAIR_XOR]);
      PDC_OP_MPC:   gnt_seq_rdy_s1 = bt_op_rdy[PDC_OP_MPC] &&
                                     (!seq_cmd_zq_latch || bt_zql_rdy);
      default:      gnt_seq_rdy_s1 = bt_op_rdy[seq_cmd_op];
    endcase
  end

  // Column directions left open by the column grant in the issue stage
  reg gnt_col_rd_ok_s2;
  reg gnt_col_wr_ok_s2;

  // No sequencer command goes between the two column commands of an entry.
  wire gnt_seq_free_s1 = seq_cmd_valid && !msk_any_issue_s2 && !pend_any_s1;
  wire gnt_seq_cas_s1  = gnt_seq_free_s1 && (seq_cmd_op == PDC_OP_MRR) && !bt_wck_on &&
                         bt_op_rdy[PDC_OP_CAS];
  wire gnt_seq_go_s1   = gnt_seq_free_s1 && gnt_seq_rdy_s1 && !gnt_seq_cas_s1;
  wire gnt_seq_any_s1  = gnt_seq_go_s1 || gnt_seq_cas_s1;
  wire gnt_auto_cas_s1 = gnt_traffic_en_s1 && !gnt_all_s2 && !bt_wck_on &&
                         (sum_col_hit_s1 != {BANKS{1'b0}}) &&
                         (gnt_col_kind_s2 != PDC_SCH_COL_CAS) && bt_op_rdy[PDC_OP_CAS];

  // refresh and idle close, both known early in the cycle
  wire gnt_cmd_cand_s1  = page_ref_cand_s1 || page_idle_cand_s1;
  wire gnt_cmd_alone_s1 = page_ref_cand_s1 &&
                          ((page_ref_op_s1 == PDC_OP_REFAB) || (page_ref_op_s1 == PDC_OP_PREAB));
  wire gnt_cmd_pre_s1   = page_ref_cand_s1 ? (page_ref_op_s1 == PDC_OP_PREPB) : 1'b1;

  assign gnt_cmd_op_s1   = page_ref_cand_s1 ? page_ref_op_s1 : PDC_OP_PREPB;
  assign gnt_cmd_bank_s1 = page_ref_cand_s1 ? page_ref_bank_s1 : page_idle_bank_s1;
  assign gnt_cmd_ap_s1   = page_ref_cand_s1 && page_ref_pair_s1;

  // The queue of the current direction ranks its row commands by class, above every refresh
  // but an urgent one and, for promoted or critical entries, above a due one. The other queue
  // sends ACTs only in the last part of a batch, when the current direction has no ACT that can
  // go and no forced close, and refresh is not due. It never sends a PREpb, so two directions
  // cannot close each other's rows. A row opened earlier would hold its bank idle.
  //
  // The picks' winners and their ACT flags come last in the cycle, so every choice below is
  // a flat AND-OR with the pick terms in its last levels.
  wire gnt_ref_low_s1     = !page_ref_cand_s1 || (!page_ref_urgent_s1 && !page_ref_due_s1);
  wire gnt_row_open_s1    = !gnt_seq_any_s1 && !msk_row_slot_s2;
  wire gnt_base_any_s1    = mode_wr_s2 ? pck_wr_row_any_s1 : pck_rd_row_any_s1;
  wire gnt_base_forced_s1 = mode_wr_s2 ? pck_wr_row_forced_s1 : pck_rd_row_forced_s1;
  wire gnt_other_any_s1   = mode_wr_s2 ? pck_rd_row_any_s1 : pck_wr_row_any_s1;
  wire gnt_other_act_s1   = mode_wr_s2 ? pck_rd_row_act_s1 : pck_wr_row_act_s1;
  wire gnt_base_act_s1    = mode_wr_s2 ? pck_wr_row_act_any_s1 : pck_rd_row_act_any_s1;
  wire gnt_base_wins_s1   = gnt_base_any_s1 &&
                            (gnt_ref_low_s1 || (page_ref_due_s1 && gnt_base_forced_s1));
  wire gnt_other_ok_s1    = mode_prep_s2 && gnt_other_any_s1 && gnt_ref_low_s1 &&
                            !gnt_base_forced_s1;
  wire gnt_other_go_s1    = gnt_other_ok_s1 && gnt_other_act_s1 && !gnt_base_act_s1;

  wire gnt_sel_base_s1  = gnt_row_open_s1 && gnt_base_wins_s1 && !gnt_other_go_s1;
  wire gnt_sel_other_s1 = gnt_row_open_s1 && gnt_other_go_s1;
  wire gnt_sel_cmd_s1   = gnt_row_open_s1 && !gnt_base_wins_s1 && gnt_cmd_cand_s1 &&
                          !gnt_other_go_s1;

  wire gnt_row_rdq_s1 = mode_wr_s2 ? gnt_sel_other_s1 : gnt_sel_base_s1;
  wire gnt_row_wrq_s1 = mode_wr_s2 ? gnt_sel_base_s1 : gnt_sel_other_s1;
  wire gnt_row_seq_s1 = gnt_seq_go_s1 && !gnt_seq_is_col_s1;

  // Column, auto-CAS first, and nothing beside an all-bank command. The picks apply traffic
  // ownership themselves, because a second column goes without it. No column is granted in
  // the cycle that changes direction, so a first column never goes out into the new batch.
  wire gnt_col_free_s1 = !gnt_seq_any_s1 && !(gnt_sel_cmd_s1 && gnt_cmd_alone_s1);
  wire gnt_col_en_s1   = gnt_col_free_s1 && !gnt_auto_cas_s1 && !mode_switch_s1 && !gnt_all_s2;
  wire gnt_col_rd_s1   = gnt_col_en_s1 && !mode_wr_s2 && gnt_col_rd_ok_s2 && phs_rd_ph1_s1 &&
                         pck_rd_col_any_s1;
  wire gnt_col_wr_s1   = gnt_col_en_s1 && mode_wr_s2 && gnt_col_wr_ok_s2 && phs_wr_ph1_s1 &&
                         pck_wr_col_any_s1;
  wire gnt_col_cas_s1  = gnt_seq_cas_s1 || (gnt_col_free_s1 && gnt_auto_cas_s1);
  wire gnt_col_seq_s1  = gnt_seq_go_s1 && gnt_seq_is_col_s1;

  // A column command with auto-precharge and a PREpb cannot both report their close in one
  // cycle, so a PREpb that would meet an expected auto-precharge waits a cycle.
  wire gnt_col_ap_s1   = (gnt_col_rd_s1 && cnd_ap_last_s1[pck_rd_col_bank_s1]) ||
                         (gnt_col_wr_s1 && cnd_ap_last_s1[pck_wr_col_bank_s1]);
  wire gnt_row_pre_s1  = (gnt_row_rdq_s1 && !pck_rd_row_act_s1) ||
                         (gnt_row_wrq_s1 && !pck_wr_row_act_s1) ||
                         (gnt_sel_cmd_s1 && gnt_cmd_pre_s1 && !page_ref_urgent_s1);
  wire gnt_row_hold_s1 = gnt_col_ap_s1 && gnt_row_pre_s1;

  // The hold needs a column grant, so it never turns a grant into none.
  assign gnt_none_s1 = !gnt_seq_any_s1 && !gnt_col_cas_s1 && !gnt_col_rd_s1 && !gnt_col_wr_s1 &&
                       !gnt_row_rdq_s1 && !gnt_row_wrq_s1 && !gnt_sel_cmd_s1;

  assign gnt_new_col_rd_s1  = gnt_col_rd_s1;
  assign gnt_new_col_wr_s1  = gnt_col_wr_s1;
  assign gnt_new_col_cas_s1 = gnt_col_cas_s1;
  assign gnt_new_col_seq_s1 = gnt_col_seq_s1;
  assign gnt_new_row_rdq_s1 = gnt_row_rdq_s1 && !gnt_row_hold_s1;
  assign gnt_new_row_wrq_s1 = gnt_row_wrq_s1 && !gnt_row_hold_s1;
  assign gnt_new_row_cmd_s1 = gnt_sel_cmd_s1 && !gnt_row_hold_s1;
  assign gnt_new_row_seq_s1 = gnt_row_seq_s1;

  // grant fields
  reg  [2:0]            gnt_col_kind_s1;
  reg  [PDC_BANK_W-1:0] gnt_col_bank_s1;
  reg  [2:0]            gnt_row_kind_s1;
  reg  [PDC_OP_W-1:0]   gnt_row_op_s1;
  reg  [PDC_BANK_W-1:0] gnt_row_bank_s1;

  always @(*) begin
    gnt_col_kind_s1 = PDC_SCH_COL_NONE;
    if (gnt_col_cas_s1) begin
      gnt_col_kind_s1 = PDC_SCH_COL_CAS;
    end
    if (gnt_col_seq_s1) begin
      gnt_col_kind_s1 = PDC_SCH_COL_SEQ;
    end
    if (gnt_col_rd_s1) begin
      gnt_col_kind_s1 = PDC_SCH_COL_RD;
    end
    if (gnt_col_wr_s1) begin
      gnt_col_kind_s1 = PDC_SCH_COL_WR;
    end

    gnt_row_kind_s1 = PDC_SCH_ROW_NONE;
    if (gnt_row_seq_s1) begin
      gnt_row_kind_s1 = PDC_SCH_ROW_SEQ;
    end
    if (gnt_sel_cmd_s1) begin
      gnt_row_kind_s1 = PDC_SCH_ROW_CMD;
    end
    if (gnt_row_rdq_s1) begin
      gnt_row_kind_s1 = PDC_SCH_ROW_RDQ;
    end
    if (gnt_row_wrq_s1) begin
      gnt_row_kind_s1 = PDC_SCH_ROW_WRQ;
    end

    gnt_col_bank_s1 = ({PDC_BANK_W{gnt_col_rd_s1}} & pck_rd_col_bank_s1) |
                      ({PDC_BANK_W{gnt_col_wr_s1}} & pck_wr_col_bank_s1);
    gnt_row_op_s1   = gnt_sel_cmd_s1 ? gnt_cmd_op_s1 : PDC_OP_NOP;
    gnt_row_bank_s1 = ({PDC_BANK_W{gnt_row_seq_s1}} & seq_cmd_bank) |
                      ({PDC_BANK_W{gnt_sel_cmd_s1}} & gnt_cmd_bank_s1) |
                      ({PDC_BANK_W{gnt_row_rdq_s1}} & pck_rd_row_bank_s1) |
                      ({PDC_BANK_W{gnt_row_wrq_s1}} & pck_wr_row_bank_s1);
  end

  // A grant without a phase waits. The queue entry vectors are registered without the phase
  // answer, which arrives last, and are masked with a registered keep flag after the flop.
  wire gnt_row_drop_s1 = gnt_row_hold_s1 || phs_row_kill_s1;
  wire gnt_row_keep_s1 = !gnt_row_drop_s1;
  wire gnt_col_keep_s1 = !phs_col_kill_s1;

  reg [RDQ_DEPTH-1:0] gnt_row_rd_win_s2;
  reg [WRQ_DEPTH-1:0] gnt_row_wr_win_s2;
  reg                 gnt_row_keep_s2;

  assign gnt_row_rd_s2 = gnt_row_rd_win_s2 & {RDQ_DEPTH{gnt_row_keep_s2}};
  assign gnt_row_wr_s2 = gnt_row_wr_win_s2 & {WRQ_DEPTH{gnt_row_keep_s2}};

  // decoded masks of the kept grants
  wire gnt_cmd_refpb_s1     = (gnt_cmd_op_s1 == PDC_OP_REFPB);
  wire gnt_cmd_pb_s1        = gnt_sel_cmd_s1 &&
                              (gnt_cmd_refpb_s1 || (gnt_cmd_op_s1 == PDC_OP_PREPB));
  wire gnt_row_cmd_kept_s1  = gnt_sel_cmd_s1 && gnt_row_keep_s1;
  wire gnt_col_cas_kept_s1  = gnt_col_cas_s1 && gnt_col_keep_s1;
  wire gnt_row_bank_sel_s1  = (gnt_row_rdq_s1 || gnt_row_wrq_s1 || gnt_cmd_pb_s1) &&
                              gnt_row_keep_s1;
  wire gnt_p2_next_s1       = iss_row_go_s2 &&
                              ((iss_row_op_s2 == PDC_OP_ACT1) || (iss_row_op_s2 == PDC_OP_MRW1));
  wire [BANKS-1:0] gnt_pair_hot_s1 = {BANKS{gnt_row_keep_s1 && gnt_sel_cmd_s1 && gnt_cmd_refpb_s1 &&
                                            gnt_cmd_ap_s1}} &
                                     (BANK_ONE << (gnt_cmd_bank_s1 ^ PDC_SCH_PAIR_XOR));

  // grants and second parts
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gnt_col_kind_s2     <= PDC_SCH_COL_NONE;
      gnt_col_rd_s2       <= {RDQ_DEPTH{1'b0}};
      gnt_col_wr_s2       <= {WRQ_DEPTH{1'b0}};
      gnt_col_bank_s2     <= {PDC_BANK_W{1'b0}};
      gnt_row_kind_s2     <= PDC_SCH_ROW_NONE;
      gnt_row_rd_win_s2   <= {RDQ_DEPTH{1'b0}};
      gnt_row_wr_win_s2   <= {WRQ_DEPTH{1'b0}};
      gnt_row_keep_s2     <= 1'b0;
      gnt_row_op_s2       <= PDC_OP_NOP;
      gnt_op_hot_s2       <= {OPS{1'b0}};
      gnt_row_bank_s2     <= {PDC_BANK_W{1'b0}};
      gnt_row_ap_s2       <= 1'b0;
      gnt_seq_op_s2       <= PDC_OP_NOP;
      gnt_seq_bank_s2     <= {PDC_BANK_W{1'b0}};
      gnt_seq_arg_s2      <= {PDC_ROW_W{1'b0}};
      gnt_seq_ap_s2       <= 1'b0;
      gnt_seq_tag_s2      <= {PDC_TAG_W{1'b0}};
      gnt_p2_valid_s2     <= 1'b0;
      gnt_p2_op_s2        <= PDC_OP_NOP;
      gnt_p2_bank_s2      <= {PDC_BANK_W{1'b0}};
      gnt_p2_row_s2       <= {PDC_ROW_W{1'b0}};
      gnt_p2_phase_s2     <= 1'b0;
      gnt_p2_seq_s2       <= 1'b0;
      gnt_col_data_s2     <= 1'b0;
      gnt_col_rd_ok_s2    <= 1'b1;
      gnt_col_wr_ok_s2    <= 1'b1;
      gnt_col_bank_hot_s2 <= {BANKS{1'b0}};
      gnt_row_queue_s2    <= 1'b0;
      gnt_row_bank_vld_s2 <= 1'b0;
      gnt_row_refpb_s2    <= 1'b0;
      gnt_row_mrw1_s2     <= 1'b0;
      gnt_all_s2          <= 1'b0;
      gnt_row_bank_hot_s2 <= {BANKS{1'b0}};
      gnt_p2_bank_hot_s2  <= {BANKS{1'b0}};
    end else begin
      gnt_col_kind_s2     <= gnt_col_keep_s1 ? gnt_col_kind_s1 : PDC_SCH_COL_NONE;
      gnt_col_rd_s2       <= pck_rd_col_win_s1 & {RDQ_DEPTH{gnt_col_rd_s1 && gnt_col_keep_s1}};
      gnt_col_wr_s2       <= pck_wr_col_win_s1 & {WRQ_DEPTH{gnt_col_wr_s1 && gnt_col_keep_s1}};
      gnt_col_bank_s2     <= gnt_col_bank_s1;
      gnt_row_kind_s2     <= gnt_row_keep_s1 ? gnt_row_kind_s1 : PDC_SCH_ROW_NONE;
      gnt_row_rd_win_s2   <= pck_rd_row_win_s1 & {RDQ_DEPTH{gnt_row_rdq_s1}};
      gnt_row_wr_win_s2   <= pck_wr_row_win_s1 & {WRQ_DEPTH{gnt_row_wrq_s1}};
      gnt_row_keep_s2     <= gnt_row_keep_s1;
      gnt_row_op_s2       <= gnt_row_op_s1;
      gnt_op_hot_s2       <= OP_ONE <<
                             (gnt_seq_any_s1 ? seq_cmd_op : gnt_row_op_s1);
      gnt_row_bank_s2     <= gnt_row_bank_s1;
      gnt_row_ap_s2       <= gnt_sel_cmd_s1 && gnt_cmd_ap_s1;
      gnt_seq_op_s2       <= seq_cmd_op;
      gnt_seq_bank_s2     <= seq_cmd_bank;
      gnt_seq_arg_s2      <= seq_cmd_arg;
      gnt_seq_ap_s2       <= seq_cmd_ap;
      gnt_seq_tag_s2      <= seq_cmd_tag;
      gnt_p2_valid_s2     <= gnt_p2_next_s1;
      gnt_p2_op_s2        <= (iss_row_op_s2 == PDC_OP_MRW1) ? PDC_OP_MRW2 : PDC_OP_ACT2;
      gnt_p2_bank_s2      <= iss_row_bank_s2;
      gnt_p2_row_s2       <= iss_row_row_s2;
      gnt_p2_phase_s2     <= iss_row_phase_s2;
      gnt_p2_seq_s2       <= (gnt_row_kind_s2 == PDC_SCH_ROW_SEQ);

      gnt_col_data_s2     <= (gnt_col_rd_s1 || gnt_col_wr_s1) && gnt_col_keep_s1;
      gnt_col_rd_ok_s2    <= !(gnt_col_wr_s1 && gnt_col_keep_s1) && !gnt_col_cas_kept_s1;
      gnt_col_wr_ok_s2    <= !(gnt_col_rd_s1 && gnt_col_keep_s1) && !gnt_col_cas_kept_s1;
      gnt_col_bank_hot_s2 <= {BANKS{(gnt_col_rd_s1 || gnt_col_wr_s1) && gnt_col_keep_s1}} &
                             (BANK_ONE << gnt_col_bank_s1);
      gnt_row_queue_s2    <= (gnt_row_rdq_s1 || gnt_row_wrq_s1) && gnt_row_keep_s1;
      gnt_row_bank_vld_s2 <= (gnt_row_rdq_s1 || gnt_row_wrq_s1 || gnt_sel_cmd_s1) &&
                             gnt_row_keep_s1;
      gnt_row_refpb_s2    <= gnt_row_cmd_kept_s1 && gnt_cmd_refpb_s1;
      gnt_row_mrw1_s2     <= gnt_row_seq_s1 && gnt_row_keep_s1 && (seq_cmd_op == PDC_OP_MRW1);
      gnt_all_s2          <= ((gnt_col_seq_s1 && gnt_col_keep_s1) ||
                              (gnt_row_seq_s1 && gnt_row_keep_s1) ||
                              (gnt_row_cmd_kept_s1 && !gnt_cmd_pb_s1) ||
                              (gnt_p2_next_s1 && (iss_row_op_s2 == PDC_OP_MRW1)));
      gnt_row_bank_hot_s2 <= ({BANKS{gnt_row_bank_sel_s1}} & (BANK_ONE << gnt_row_bank_s1)) |
                             gnt_pair_hot_s1;
      gnt_p2_bank_hot_s2  <= {BANKS{gnt_p2_next_s1}} & (BANK_ONE << iss_row_bank_s2);
    end
  end

endmodule
