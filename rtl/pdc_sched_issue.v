// Issue stage of pdc_sched
//
// The registered grants become PHY commands here. Every grant already carries the phase that
// the pick gave it, so we mux the entry fields, check the engine's readiness for that phase in
// this very cycle and either send the command there or drop it. A command is never moved to
// the other phase, and every drop is reported. A column command of a queue entry sends the
// granule that the entry has next, and the entry is reported issued only with its last
// column. The second part of ACT or MRW always goes, one
// cycle after its first part and in the same phase, and so does a PDX that a PDE asked for.
`include "pdc_widths.vh"

module pdc_sched_issue #(
  parameter integer RDQ_DEPTH = 48,
  parameter integer WRQ_DEPTH = 32,
  parameter integer KIND_W = 3,
  parameter integer DROP_W = 16
) (
  input  wire                                  clk,
  input  wire                                  rst_n,

  // grants
  input  wire [KIND_W-1:0]                     gnt_col_kind_s2,
  input  wire [RDQ_DEPTH-1:0]                  gnt_col_rd_s2,
  input  wire [WRQ_DEPTH-1:0]                  gnt_col_wr_s2,
  input  wire [`PDC_BANK_W-1:0]                gnt_col_bank_s2,
  input  wire                                  gnt_col_phase_s2,
  input  wire [KIND_W-1:0]                     gnt_row_kind_s2,
  input  wire [RDQ_DEPTH-1:0]                  gnt_row_rd_s2,
  input  wire [WRQ_DEPTH-1:0]                  gnt_row_wr_s2,
  input  wire [`PDC_OP_W-1:0]                  gnt_row_op_s2,
  input  wire [(1<<`PDC_OP_W)-1:0]             gnt_op_hot_s2,
  input  wire [`PDC_BANK_W-1:0]                gnt_row_bank_s2,
  input  wire                                  gnt_row_ap_s2,
  input  wire                                  gnt_row_phase_s2,
  input  wire [`PDC_OP_W-1:0]                  gnt_seq_op_s2,
  input  wire [`PDC_BANK_W-1:0]                gnt_seq_bank_s2,
  input  wire [`PDC_ROW_W-1:0]                 gnt_seq_arg_s2,
  input  wire                                  gnt_seq_ap_s2,
  input  wire [`PDC_TAG_W-1:0]                 gnt_seq_tag_s2,
  input  wire                                  gnt_p2_valid_s2,
  input  wire [`PDC_OP_W-1:0]                  gnt_p2_op_s2,
  input  wire [`PDC_BANK_W-1:0]                gnt_p2_bank_s2,
  input  wire [`PDC_ROW_W-1:0]                 gnt_p2_row_s2,
  input  wire                                  gnt_p2_phase_s2,
  input  wire                                  gnt_p2_seq_s2,

  // entry fields
  input  wire [RDQ_DEPTH*`PDC_ROW_W-1:0]       rdq_row,
  input  wire [RDQ_DEPTH*`PDC_LINE_COL_W-1:0]  rdq_line,
  input  wire [RDQ_DEPTH-1:0]                  rdq_gran,
  input  wire [RDQ_DEPTH-1:0]                  rdq_last,
  input  wire [RDQ_DEPTH*(`PDC_TAG_W-1)-1:0]   rdq_tag_now,
  input  wire [WRQ_DEPTH*`PDC_ROW_W-1:0]       wrq_row,
  input  wire [WRQ_DEPTH*`PDC_LINE_COL_W-1:0]  wrq_line,
  input  wire [WRQ_DEPTH-1:0]                  wrq_gran,
  input  wire [WRQ_DEPTH-1:0]                  wrq_last,
  input  wire [WRQ_DEPTH-1:0]                  wrq_full_now,
  input  wire                                  gnt_col_wait_s2,

  // readiness in this cycle and page state
  input  wire [`PDC_NUM_BANKS-1:0]             bt_open,
  input  wire [`PDC_NUM_BANKS-1:0]             bt_act_ph0,
  input  wire [`PDC_NUM_BANKS-1:0]             bt_act_ph1,
  input  wire [`PDC_NUM_BANKS-1:0]             bt_pre_ph0,
  input  wire [`PDC_NUM_BANKS-1:0]             bt_pre_ph1,
  input  wire [`PDC_NUM_BANKS-1:0]             bt_ref_ph0,
  input  wire [`PDC_NUM_BANKS-1:0]             bt_ref_ph1,
  input  wire [`PDC_NUM_BANKS-1:0]             bt_rd_ph0,
  input  wire [`PDC_NUM_BANKS-1:0]             bt_rd_ph1,
  input  wire [`PDC_NUM_BANKS-1:0]             bt_wr_ph0,
  input  wire [`PDC_NUM_BANKS-1:0]             bt_wr_ph1,
  input  wire [`PDC_NUM_BANKS-1:0]             bt_mwr_ph0,
  input  wire [`PDC_NUM_BANKS-1:0]             bt_mwr_ph1,
  input  wire [`PDC_NUM_BANKS-1:0]             bt_rdap_ph0,
  input  wire [`PDC_NUM_BANKS-1:0]             bt_rdap_ph1,
  input  wire [`PDC_NUM_BANKS-1:0]             bt_wrap_ph0,
  input  wire [`PDC_NUM_BANKS-1:0]             bt_wrap_ph1,
  input  wire [(1<<`PDC_OP_W)-1:0]             bt_op_ph0,
  input  wire [(1<<`PDC_OP_W)-1:0]             bt_op_ph1,
  input  wire                                  bt_zql_ph0,
  input  wire                                  bt_zql_ph1,
  input  wire                                  bt_wck_ph0,
  input  wire                                  bt_wck_ph1,
  input  wire [`PDC_NUM_BANKS-1:0]             page_ap_policy_s1,
  input  wire [`PDC_NUM_BANKS-1:0]             sum_hit_multi_s1,

  // what goes out
  output reg                                   iss_col_go_s2,
  output reg  [`PDC_BANK_W-1:0]                iss_col_bank_s2,
  output reg                                   iss_col_traffic_s2,
  output reg                                   iss_col_ap_s2,
  output reg                                   iss_col_last_s2,
  output reg                                   iss_row_go_s2,
  output reg  [`PDC_OP_W-1:0]                  iss_row_op_s2,
  output reg  [`PDC_BANK_W-1:0]                iss_row_bank_s2,
  output reg  [`PDC_ROW_W-1:0]                 iss_row_row_s2,
  output wire                                  iss_row_phase_s2,
  output reg                                   iss_col_drop_s2,
  output reg                                   iss_row_drop_s2,
  output reg  [DROP_W-1:0]                     iss_drop_total_q,

  // granted commands for the timing engine, whether or not they go
  output reg                                   iss_grant_valid_ph0,
  output reg                                   iss_grant_go_ph0,
  output reg  [`PDC_OP_W-1:0]                  iss_grant_op_ph0,
  output reg  [`PDC_BANK_W-1:0]                iss_grant_bank_ph0,
  output reg  [`PDC_ROW_W-1:0]                 iss_grant_row_ph0,
  output reg                                   iss_grant_ap_ph0,
  output reg                                   iss_grant_pair_ph0,
  output reg                                   iss_grant_valid_ph1,
  output reg                                   iss_grant_go_ph1,
  output reg  [`PDC_OP_W-1:0]                  iss_grant_op_ph1,
  output reg  [`PDC_BANK_W-1:0]                iss_grant_bank_ph1,
  output reg  [`PDC_ROW_W-1:0]                 iss_grant_row_ph1,
  output reg                                   iss_grant_ap_ph1,
  output reg                                   iss_grant_pair_ph1,

  output reg                                   sch_cmd_valid_ph0,
  output reg  [`PDC_OP_W-1:0]                  sch_cmd_op_ph0,
  output reg  [`PDC_BANK_W-1:0]                sch_cmd_bank_ph0,
  output reg  [`PDC_ROW_W-1:0]                 sch_cmd_row_ph0,
  output reg  [`PDC_COL_W-1:0]                 sch_cmd_col_ph0,
  output reg                                   sch_cmd_ap_ph0,
  output reg  [`PDC_TAG_W-1:0]                 sch_cmd_tag_ph0,
  output reg  [`PDC_WIDX_W-1:0]                sch_cmd_widx_ph0,
  output reg                                   sch_cmd_valid_ph1,
  output reg  [`PDC_OP_W-1:0]                  sch_cmd_op_ph1,
  output reg  [`PDC_BANK_W-1:0]                sch_cmd_bank_ph1,
  output reg  [`PDC_ROW_W-1:0]                 sch_cmd_row_ph1,
  output reg  [`PDC_COL_W-1:0]                 sch_cmd_col_ph1,
  output reg                                   sch_cmd_ap_ph1,
  output reg  [`PDC_TAG_W-1:0]                 sch_cmd_tag_ph1,
  output reg  [`PDC_WIDX_W-1:0]                sch_cmd_widx_ph1,
  output reg  [RDQ_DEPTH-1:0]                  sch_rd_issue,
  output reg  [WRQ_DEPTH-1:0]                  sch_wr_issue,
  output reg                                   sch_act_valid,
  output reg  [`PDC_BANK_W-1:0]                sch_act_bank,
  output reg  [`PDC_ROW_W-1:0]                 sch_act_row,
  output reg                                   sch_pre_valid,
  output reg  [`PDC_BANK_W-1:0]                sch_pre_bank,
  output reg                                   sch_pre_all,
  output reg                                   seq_cmd_ready,
  output reg                                   ref_pb_done,
  output reg  [`PDC_BANK_W-1:0]                ref_pb_bank,
  output reg                                   ref_ab_done
);

`include "pdc_params.vh"
`include "pdc_dfi.vh"

  localparam integer ROW_W = `PDC_ROW_W;
  localparam integer COL_W = `PDC_COL_W;
  localparam integer LINE_W = `PDC_LINE_COL_W;
  localparam integer TAG_W = `PDC_TAG_W;
  localparam integer WIDX_W = `PDC_WIDX_W;
  localparam integer BANK_W = `PDC_BANK_W;
  localparam integer NUM_OPS = 1 << `PDC_OP_W;

  localparam [KIND_W-1:0] COL_RD  = 3'd1;
  localparam [KIND_W-1:0] COL_WR  = 3'd2;
  localparam [KIND_W-1:0] COL_CAS = 3'd3;
  localparam [KIND_W-1:0] COL_SEQ = 3'd4;

  localparam [KIND_W-1:0] ROW_RDQ = 3'd1;
  localparam [KIND_W-1:0] ROW_WRQ = 3'd2;
  localparam [KIND_W-1:0] ROW_CMD = 3'd3;
  localparam [KIND_W-1:0] ROW_SEQ = 3'd4;

  // field mux
  reg [ROW_W-1:0]  iss_rd_col_row_s2;
  reg [LINE_W-1:0] iss_rd_col_line_s2;
  reg              iss_rd_col_gran_s2;
  reg              iss_rd_col_last_s2;
  reg [TAG_W-2:0]  iss_rd_col_tag_s2;
  reg [ROW_W-1:0]  iss_wr_col_row_s2;
  reg [LINE_W-1:0] iss_wr_col_line_s2;
  reg              iss_wr_col_gran_s2;
  reg              iss_wr_col_last_s2;
  reg [WIDX_W-1:0] iss_wr_col_idx_s2;
  reg              iss_wr_col_full_s2;
  reg [ROW_W-1:0]  iss_rd_row_row_s2;
  reg [ROW_W-1:0]  iss_wr_row_row_s2;

  integer f;
  always @(*) begin
    iss_rd_col_row_s2 = {ROW_W{1'b0}};
    iss_rd_col_line_s2 = {LINE_W{1'b0}};
    iss_rd_col_gran_s2 = 1'b0;
    iss_rd_col_last_s2 = 1'b0;
    iss_rd_col_tag_s2 = {(TAG_W-1){1'b0}};
    iss_rd_row_row_s2 = {ROW_W{1'b0}};
    for (f = 0; f < RDQ_DEPTH; f = f + 1) begin
      iss_rd_col_row_s2 = iss_rd_col_row_s2 | ({ROW_W{gnt_col_rd_s2[f]}} & rdq_row[f*ROW_W +: ROW_W]);
      iss_rd_col_line_s2 = iss_rd_col_line_s2 |
                           ({LINE_W{gnt_col_rd_s2[f]}} & rdq_line[f*LINE_W +: LINE_W]);
      iss_rd_col_gran_s2 = iss_rd_col_gran_s2 | (gnt_col_rd_s2[f] & rdq_gran[f]);
      iss_rd_col_last_s2 = iss_rd_col_last_s2 | (gnt_col_rd_s2[f] & rdq_last[f]);
      iss_rd_col_tag_s2 = iss_rd_col_tag_s2 |
                          ({(TAG_W-1){gnt_col_rd_s2[f]}} & rdq_tag_now[f*(TAG_W-1) +: (TAG_W-1)]);
      iss_rd_row_row_s2 = iss_rd_row_row_s2 | ({ROW_W{gnt_row_rd_s2[f]}} & rdq_row[f*ROW_W +: ROW_W]);
    end
    iss_wr_col_row_s2  = {ROW_W{1'b0}};
    iss_wr_col_line_s2 = {LINE_W{1'b0}};
    iss_wr_col_gran_s2 = 1'b0;
    iss_wr_col_last_s2 = 1'b0;
    iss_wr_col_idx_s2  = {WIDX_W{1'b0}};
    iss_wr_col_full_s2 = 1'b0;
    iss_wr_row_row_s2  = {ROW_W{1'b0}};
    for (f = 0; f < WRQ_DEPTH; f = f + 1) begin
      iss_wr_col_row_s2  = iss_wr_col_row_s2 | ({ROW_W{gnt_col_wr_s2[f]}} & wrq_row[f*ROW_W +: ROW_W]);
      iss_wr_col_line_s2 = iss_wr_col_line_s2 |
                           ({LINE_W{gnt_col_wr_s2[f]}} & wrq_line[f*LINE_W +: LINE_W]);
      iss_wr_col_gran_s2 = iss_wr_col_gran_s2 | (gnt_col_wr_s2[f] & wrq_gran[f]);
      iss_wr_col_last_s2 = iss_wr_col_last_s2 | (gnt_col_wr_s2[f] & wrq_last[f]);
      iss_wr_col_idx_s2  = iss_wr_col_idx_s2 | ({WIDX_W{gnt_col_wr_s2[f]}} & f[WIDX_W-1:0]);
      iss_wr_col_full_s2 = iss_wr_col_full_s2 | (gnt_col_wr_s2[f] & wrq_full_now[f]);
      iss_wr_row_row_s2  = iss_wr_row_row_s2 | ({ROW_W{gnt_row_wr_s2[f]}} & wrq_row[f*ROW_W +: ROW_W]);
    end
  end

  wire unused_col_row = ^{iss_rd_col_row_s2, iss_wr_col_row_s2};

  // Readiness of a refresh or sequencer command, selected by the registered one-hot opcode so
  // that no opcode-indexed mux sits in front of the drop decision.
  localparam [NUM_OPS-1:0] OP_PLAIN = ~((32'd1 << PDC_OP_PREPB) | (32'd1 << PDC_OP_REFPB) |
                                        (32'd1 << PDC_OP_MPC) | (32'd1 << PDC_OP_ACT1));

  function automatic op_ready;
    input [BANK_W-1:0] bank;
    input [7:0]        arg;
    input              ap;
    input              phase;
    begin
      op_ready = (gnt_op_hot_s2[PDC_OP_PREPB] && (phase ? bt_pre_ph1[bank] : bt_pre_ph0[bank])) ||
                 (gnt_op_hot_s2[PDC_OP_REFPB] &&
                  (phase ? (bt_ref_ph1[bank] && (!ap || bt_ref_ph1[bank ^ 4'd8])) :
                           (bt_ref_ph0[bank] && (!ap || bt_ref_ph0[bank ^ 4'd8])))) ||
                 (gnt_op_hot_s2[PDC_OP_MPC] && (phase ? bt_op_ph1[PDC_OP_MPC] : bt_op_ph0[PDC_OP_MPC]) &&
                  ((arg != PDC_MPC_ZQ_LATCH) || (phase ? bt_zql_ph1 : bt_zql_ph0))) ||
                 (gnt_op_hot_s2[PDC_OP_ACT1] && (phase ? bt_act_ph1[bank] : bt_act_ph0[bank])) ||
                 (|(gnt_op_hot_s2 & OP_PLAIN & (phase ? bt_op_ph1 : bt_op_ph0)));
    end
  endfunction

  // per-bank readiness in the granted phases
  wire [`PDC_NUM_BANKS-1:0] iss_rd_rdy_s2   = gnt_col_phase_s2 ? bt_rd_ph1 : bt_rd_ph0;
  wire [`PDC_NUM_BANKS-1:0] iss_wr_rdy_s2   = gnt_col_phase_s2 ? bt_wr_ph1 : bt_wr_ph0;
  wire [`PDC_NUM_BANKS-1:0] iss_mwr_rdy_s2  = gnt_col_phase_s2 ? bt_mwr_ph1 : bt_mwr_ph0;
  wire [`PDC_NUM_BANKS-1:0] iss_rdap_rdy_s2 = gnt_col_phase_s2 ? bt_rdap_ph1 : bt_rdap_ph0;
  wire [`PDC_NUM_BANKS-1:0] iss_wrap_rdy_s2 = gnt_col_phase_s2 ? bt_wrap_ph1 : bt_wrap_ph0;
  wire                      iss_wck_rdy_s2  = gnt_col_phase_s2 ? bt_wck_ph1 : bt_wck_ph0;
  wire [NUM_OPS-1:0]        iss_col_op_rdy_s2   = gnt_col_phase_s2 ? bt_op_ph1 : bt_op_ph0;
  wire [`PDC_NUM_BANKS-1:0] iss_act_rdy_s2  = gnt_row_phase_s2 ? bt_act_ph1 : bt_act_ph0;
  wire [`PDC_NUM_BANKS-1:0] iss_pre_rdy_s2  = gnt_row_phase_s2 ? bt_pre_ph1 : bt_pre_ph0;

  // Row readiness is looked up per grant kind from the registered grant, never through the
  // opcode that the issue stage derives.
  wire iss_queue_ok_s2 = bt_open[gnt_row_bank_s2] ? iss_pre_rdy_s2[gnt_row_bank_s2] : iss_act_rdy_s2[gnt_row_bank_s2];

  // PDX after a PDE
  // The pick holds every command back for one cycle after a PDE, so a sequencer PDX would go
  // three cycles after it at the earliest. A PDE whose argument asks for it (the power manager
  // does this when a request is already waiting) is followed by its PDX from here instead, at
  // PDE + TCKE when that clock lies in the next two cycles. We take the PDX off the port with a
  // ready in the cycle after the PDE, which the pick cannot grant, and send it in the row slot
  // like a second part.
  localparam integer PDE_ARG_TCKE   = 8;
  localparam integer PDE_ARG_TCKE_W = 3;
  localparam integer PDE_ARG_FOLLOW = 11;
  localparam [3:0]   FOLLOW_FIRST   = 4'd2;
  localparam [3:0]   FOLLOW_LAST    = 4'd5;

  reg              iss_pde_sent_q;
  reg              iss_pde_phase_q;
  reg              iss_pdx_due_q;
  reg              iss_pdx_due_phase_q;

  wire [3:0] iss_pdx_clock_s2  = {3'd0, iss_pde_phase_q} +
                                 {1'b0, gnt_seq_arg_s2[PDE_ARG_TCKE +: PDE_ARG_TCKE_W]};
  wire       iss_pdx_want_s2   = iss_pde_sent_q && (gnt_seq_op_s2 == PDC_OP_PDE) &&
                                 gnt_seq_arg_s2[PDE_ARG_FOLLOW];
  wire       iss_pdx_take_s2   = iss_pdx_want_s2 && (iss_pdx_clock_s2 <= FOLLOW_LAST);
  wire       iss_pdx_now_s2    = iss_pdx_take_s2 && (iss_pdx_clock_s2 <= FOLLOW_FIRST + 4'd1);
  wire       iss_pdx_send_s2   = iss_pdx_now_s2 || iss_pdx_due_q;
  wire       iss_pdx_phase_s2  = iss_pdx_due_q ? iss_pdx_due_phase_q :
                                 (iss_pdx_clock_s2 == FOLLOW_FIRST + 4'd1);

  // column command of this cycle
  reg              iss_col_valid_s2;
  reg [`PDC_OP_W-1:0] iss_col_op_s2;
  reg [COL_W-1:0]  iss_col_col_s2;
  reg [ROW_W-1:0]  iss_col_row_s2;
  reg [TAG_W-1:0]  iss_col_tag_s2;
  reg [WIDX_W-1:0] iss_col_widx_s2;
  reg              iss_col_ok_s2;
  reg              iss_col_ap_want_s2;
  reg              iss_col_ap_ok_s2;

  // row command of this cycle
  reg              iss_row_valid_s2;
  reg              iss_row_ap_s2;
  reg              iss_row_ok_s2;
  reg              iss_row_bank_cmd_s2;
  reg              iss_row_second_s2;
  reg [TAG_W-1:0]  iss_row_tag_s2;

  always @(*) begin
    // column
    iss_col_valid_s2   = 1'b0;
    iss_col_op_s2      = PDC_OP_NOP;
    iss_col_bank_s2    = {BANK_W{1'b0}};
    iss_col_col_s2     = {COL_W{1'b0}};
    iss_col_row_s2     = {ROW_W{1'b0}};
    iss_col_tag_s2     = {TAG_W{1'b0}};
    iss_col_widx_s2    = {WIDX_W{1'b0}};
    iss_col_ok_s2      = 1'b0;
    iss_col_ap_want_s2 = 1'b0;
    iss_col_ap_ok_s2   = 1'b0;
    iss_col_traffic_s2 = 1'b0;
    iss_col_last_s2    = 1'b0;
    case (gnt_col_kind_s2)
      COL_RD: begin
        iss_col_valid_s2   = 1'b1;
        iss_col_op_s2      = PDC_OP_RD;
        iss_col_bank_s2    = gnt_col_bank_s2;
        iss_col_col_s2     = {iss_rd_col_line_s2, iss_rd_col_gran_s2};
        iss_col_last_s2    = iss_rd_col_last_s2;
        iss_col_tag_s2     = {1'b0, iss_rd_col_tag_s2};
        iss_col_ok_s2      = iss_rd_rdy_s2[gnt_col_bank_s2] && iss_wck_rdy_s2 && !gnt_col_wait_s2;
        iss_col_ap_want_s2 = page_ap_policy_s1[gnt_col_bank_s2] && !sum_hit_multi_s1[gnt_col_bank_s2];
        iss_col_ap_ok_s2   = iss_rdap_rdy_s2[gnt_col_bank_s2];
        iss_col_traffic_s2 = 1'b1;
      end
      COL_WR: begin
        iss_col_valid_s2   = 1'b1;
        iss_col_op_s2      = iss_wr_col_full_s2 ? PDC_OP_WR : PDC_OP_MWR;
        iss_col_bank_s2    = gnt_col_bank_s2;
        iss_col_col_s2     = {iss_wr_col_line_s2, iss_wr_col_gran_s2};
        iss_col_last_s2    = iss_wr_col_last_s2;
        iss_col_widx_s2    = iss_wr_col_idx_s2;
        iss_col_ok_s2      = (iss_wr_col_full_s2 ? iss_wr_rdy_s2[gnt_col_bank_s2] :
                                                   iss_mwr_rdy_s2[gnt_col_bank_s2]) &&
                             iss_wck_rdy_s2 && !gnt_col_wait_s2;
        iss_col_ap_want_s2 = page_ap_policy_s1[gnt_col_bank_s2] && !sum_hit_multi_s1[gnt_col_bank_s2];
        iss_col_ap_ok_s2   = iss_wrap_rdy_s2[gnt_col_bank_s2];
        iss_col_traffic_s2 = 1'b1;
      end
      COL_CAS: begin
        iss_col_valid_s2 = 1'b1;
        iss_col_op_s2    = PDC_OP_CAS;
        iss_col_ok_s2    = iss_col_op_rdy_s2[PDC_OP_CAS];
      end
      COL_SEQ: begin
        iss_col_valid_s2 = 1'b1;
        iss_col_op_s2    = gnt_seq_op_s2;
        iss_col_bank_s2  = gnt_seq_bank_s2;
        iss_col_row_s2   = gnt_seq_arg_s2;
        iss_col_tag_s2   = gnt_seq_tag_s2;
        iss_col_ok_s2    = op_ready(gnt_seq_bank_s2, gnt_seq_arg_s2[7:0], gnt_seq_ap_s2, gnt_col_phase_s2);
      end
      default: begin
        iss_col_valid_s2 = 1'b0;
      end
    endcase

    // row
    iss_row_valid_s2    = 1'b0;
    iss_row_op_s2       = PDC_OP_NOP;
    iss_row_bank_s2     = {BANK_W{1'b0}};
    iss_row_row_s2      = {ROW_W{1'b0}};
    iss_row_ap_s2       = 1'b0;
    iss_row_ok_s2       = 1'b0;
    iss_row_bank_cmd_s2 = 1'b0;
    iss_row_second_s2   = 1'b0;
    iss_row_tag_s2      = {TAG_W{1'b0}};
    if (gnt_p2_valid_s2) begin
      iss_row_valid_s2    = 1'b1;
      iss_row_op_s2       = gnt_p2_op_s2;
      iss_row_bank_s2     = gnt_p2_bank_s2;
      iss_row_row_s2      = gnt_p2_row_s2;
      iss_row_second_s2   = 1'b1;
      iss_row_ok_s2       = 1'b1;
      iss_row_bank_cmd_s2 = (gnt_p2_op_s2 == PDC_OP_ACT2);
    end else if (iss_pdx_send_s2) begin
      iss_row_valid_s2    = 1'b1;
      iss_row_op_s2       = PDC_OP_PDX;
      iss_row_ok_s2       = 1'b1;
    end else begin
      case (gnt_row_kind_s2)
        ROW_RDQ: begin
          iss_row_valid_s2    = 1'b1;
          iss_row_op_s2       = bt_open[gnt_row_bank_s2] ? PDC_OP_PREPB : PDC_OP_ACT1;
          iss_row_bank_s2     = gnt_row_bank_s2;
          iss_row_row_s2      = iss_rd_row_row_s2;
          iss_row_bank_cmd_s2 = 1'b1;
          iss_row_ok_s2       = iss_queue_ok_s2;
        end
        ROW_WRQ: begin
          iss_row_valid_s2    = 1'b1;
          iss_row_op_s2       = bt_open[gnt_row_bank_s2] ? PDC_OP_PREPB : PDC_OP_ACT1;
          iss_row_bank_s2     = gnt_row_bank_s2;
          iss_row_row_s2      = iss_wr_row_row_s2;
          iss_row_bank_cmd_s2 = 1'b1;
          iss_row_ok_s2       = iss_queue_ok_s2;
        end
        ROW_CMD: begin
          iss_row_valid_s2    = 1'b1;
          iss_row_op_s2       = gnt_row_op_s2;
          iss_row_bank_s2     = gnt_row_bank_s2;
          iss_row_ap_s2       = gnt_row_ap_s2;
          iss_row_bank_cmd_s2 = (gnt_row_op_s2 == PDC_OP_PREPB) || (gnt_row_op_s2 == PDC_OP_REFPB);
          iss_row_ok_s2       = op_ready(gnt_row_bank_s2, 8'd0, gnt_row_ap_s2, gnt_row_phase_s2);
        end
        ROW_SEQ: begin
          iss_row_valid_s2    = 1'b1;
          iss_row_op_s2       = gnt_seq_op_s2;
          iss_row_bank_s2     = gnt_seq_bank_s2;
          iss_row_row_s2      = gnt_seq_arg_s2 & {ROW_W{!gnt_op_hot_s2[PDC_OP_PDE]}};
          iss_row_ap_s2       = gnt_seq_ap_s2;
          iss_row_tag_s2      = gnt_seq_tag_s2;
          iss_row_bank_cmd_s2 = (gnt_seq_op_s2 == PDC_OP_PREPB) || (gnt_seq_op_s2 == PDC_OP_REFPB);
          iss_row_ok_s2       = op_ready(gnt_seq_bank_s2, gnt_seq_arg_s2[7:0], gnt_seq_ap_s2, gnt_row_phase_s2);
        end
        default: begin
          iss_row_valid_s2 = 1'b0;
        end
      endcase
    end
  end

  assign iss_row_phase_s2 = gnt_p2_valid_s2 ? gnt_p2_phase_s2 :
                            iss_pdx_send_s2 ? iss_pdx_phase_s2 : gnt_row_phase_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iss_pde_sent_q      <= 1'b0;
      iss_pde_phase_q     <= 1'b0;
      iss_pdx_due_q       <= 1'b0;
      iss_pdx_due_phase_q <= 1'b0;
    end else begin
      iss_pde_sent_q      <= iss_row_go_s2 && !iss_row_second_s2 && !iss_pdx_send_s2 &&
                             (gnt_row_kind_s2 == ROW_SEQ) && gnt_op_hot_s2[PDC_OP_PDE];
      iss_pde_phase_q     <= iss_row_phase_s2;
      iss_pdx_due_q       <= iss_pdx_take_s2 && !iss_pdx_now_s2;
      iss_pdx_due_phase_q <= iss_pdx_clock_s2[0];
    end
  end

  // Send or drop. The column keeps a bank that a new row command also wants, and a column
  // that shares its phase with a second part is dropped, although the pick never grants one.
  reg iss_phase_clash_s2;
  reg iss_bank_clash_s2;

  always @(*) begin
    iss_phase_clash_s2 = iss_col_valid_s2 && iss_row_valid_s2 && (gnt_col_phase_s2 == iss_row_phase_s2);
    iss_bank_clash_s2  = iss_col_valid_s2 && iss_row_valid_s2 && iss_row_bank_cmd_s2 && !iss_row_second_s2 && (iss_col_bank_s2 == iss_row_bank_s2);
    iss_col_go_s2          = iss_col_valid_s2 && iss_col_ok_s2 && !iss_phase_clash_s2;
    iss_row_go_s2          = iss_row_valid_s2 && iss_row_ok_s2 && !iss_bank_clash_s2;
    iss_col_drop_s2  = iss_col_valid_s2 && !iss_col_go_s2;
    iss_row_drop_s2  = iss_row_valid_s2 && !iss_row_go_s2;

    // auto-precharge only on the last column and when no other close is reported this cycle
    iss_col_ap_s2 = iss_col_go_s2 && iss_col_traffic_s2 && iss_col_last_s2 && iss_col_ap_want_s2 &&
                    iss_col_ap_ok_s2 &&
           !(iss_row_go_s2 && ((iss_row_op_s2 == PDC_OP_PREPB) || (iss_row_op_s2 == PDC_OP_PREAB)));
  end

  // running count of drops, saturating
  wire [DROP_W:0] iss_drop_sum_s2 = {1'b0, iss_drop_total_q} +
                                    {{DROP_W{1'b0}}, iss_col_drop_s2} +
                                    {{DROP_W{1'b0}}, iss_row_drop_s2};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iss_drop_total_q <= {DROP_W{1'b0}};
    end else if (iss_col_drop_s2 || iss_row_drop_s2) begin
      iss_drop_total_q <= iss_drop_sum_s2[DROP_W] ? {DROP_W{1'b1}} : iss_drop_sum_s2[DROP_W-1:0];
    end
  end

  // Granted commands by phase, each with whether it went. The engine loads its timers only
  // from those that went, and the grants hold its readiness back for one cycle. A row command
  // that loses its bank to the column is left out.
  wire iss_row_grant_s2 = iss_row_valid_s2 && !iss_bank_clash_s2;

  always @(*) begin
    iss_grant_valid_ph0 = 1'b0;
    iss_grant_go_ph0    = 1'b0;
    iss_grant_op_ph0    = PDC_OP_NOP;
    iss_grant_bank_ph0  = {BANK_W{1'b0}};
    iss_grant_row_ph0   = {ROW_W{1'b0}};
    iss_grant_ap_ph0    = 1'b0;
    iss_grant_pair_ph0  = 1'b0;
    iss_grant_valid_ph1 = 1'b0;
    iss_grant_go_ph1    = 1'b0;
    iss_grant_op_ph1    = PDC_OP_NOP;
    iss_grant_bank_ph1  = {BANK_W{1'b0}};
    iss_grant_row_ph1   = {ROW_W{1'b0}};
    iss_grant_ap_ph1    = 1'b0;
    iss_grant_pair_ph1  = 1'b0;
    if (iss_col_valid_s2 && !gnt_col_phase_s2) begin
      iss_grant_valid_ph0 = 1'b1;
      iss_grant_go_ph0    = iss_col_go_s2;
      iss_grant_op_ph0    = iss_col_op_s2;
      iss_grant_bank_ph0  = iss_col_bank_s2;
      iss_grant_row_ph0   = iss_col_row_s2;
      iss_grant_ap_ph0    = iss_col_ap_s2;
    end
    if (iss_col_valid_s2 && gnt_col_phase_s2) begin
      iss_grant_valid_ph1 = 1'b1;
      iss_grant_go_ph1    = iss_col_go_s2;
      iss_grant_op_ph1    = iss_col_op_s2;
      iss_grant_bank_ph1  = iss_col_bank_s2;
      iss_grant_row_ph1   = iss_col_row_s2;
      iss_grant_ap_ph1    = iss_col_ap_s2;
    end
    if (iss_row_grant_s2 && !iss_row_phase_s2) begin
      iss_grant_valid_ph0 = 1'b1;
      iss_grant_go_ph0    = iss_row_go_s2;
      iss_grant_op_ph0    = iss_row_op_s2;
      iss_grant_bank_ph0  = iss_row_bank_s2;
      iss_grant_row_ph0   = iss_row_row_s2;
      iss_grant_pair_ph0  = iss_row_ap_s2;
    end
    if (iss_row_grant_s2 && iss_row_phase_s2) begin
      iss_grant_valid_ph1 = 1'b1;
      iss_grant_go_ph1    = iss_row_go_s2;
      iss_grant_op_ph1    = iss_row_op_s2;
      iss_grant_bank_ph1  = iss_row_bank_s2;
      iss_grant_row_ph1   = iss_row_row_s2;
      iss_grant_pair_ph1  = iss_row_ap_s2;
    end
  end

  // command slots and reports
  always @(*) begin
    sch_cmd_valid_ph0 = 1'b0;
    sch_cmd_op_ph0    = PDC_OP_NOP;
    sch_cmd_bank_ph0  = {BANK_W{1'b0}};
    sch_cmd_row_ph0   = {ROW_W{1'b0}};
    sch_cmd_col_ph0   = {COL_W{1'b0}};
    sch_cmd_ap_ph0    = 1'b0;
    sch_cmd_tag_ph0   = {TAG_W{1'b0}};
    sch_cmd_widx_ph0  = {WIDX_W{1'b0}};
    sch_cmd_valid_ph1 = 1'b0;
    sch_cmd_op_ph1    = PDC_OP_NOP;
    sch_cmd_bank_ph1  = {BANK_W{1'b0}};
    sch_cmd_row_ph1   = {ROW_W{1'b0}};
    sch_cmd_col_ph1   = {COL_W{1'b0}};
    sch_cmd_ap_ph1    = 1'b0;
    sch_cmd_tag_ph1   = {TAG_W{1'b0}};
    sch_cmd_widx_ph1  = {WIDX_W{1'b0}};
    if (iss_col_go_s2 && !gnt_col_phase_s2) begin
      sch_cmd_valid_ph0 = 1'b1;
      sch_cmd_op_ph0    = iss_col_op_s2;
      sch_cmd_bank_ph0  = iss_col_bank_s2;
      sch_cmd_row_ph0   = iss_col_row_s2;
      sch_cmd_col_ph0   = iss_col_col_s2;
      sch_cmd_ap_ph0    = iss_col_ap_s2;
      sch_cmd_tag_ph0   = iss_col_tag_s2;
      sch_cmd_widx_ph0  = iss_col_widx_s2;
    end
    if (iss_col_go_s2 && gnt_col_phase_s2) begin
      sch_cmd_valid_ph1 = 1'b1;
      sch_cmd_op_ph1    = iss_col_op_s2;
      sch_cmd_bank_ph1  = iss_col_bank_s2;
      sch_cmd_row_ph1   = iss_col_row_s2;
      sch_cmd_col_ph1   = iss_col_col_s2;
      sch_cmd_ap_ph1    = iss_col_ap_s2;
      sch_cmd_tag_ph1   = iss_col_tag_s2;
      sch_cmd_widx_ph1  = iss_col_widx_s2;
    end
    if (iss_row_go_s2 && !iss_row_phase_s2) begin
      sch_cmd_valid_ph0 = 1'b1;
      sch_cmd_op_ph0    = iss_row_op_s2;
      sch_cmd_bank_ph0  = iss_row_bank_s2;
      sch_cmd_row_ph0   = iss_row_row_s2;
      sch_cmd_ap_ph0    = iss_row_ap_s2;
      sch_cmd_tag_ph0   = iss_row_tag_s2;
    end
    if (iss_row_go_s2 && iss_row_phase_s2) begin
      sch_cmd_valid_ph1 = 1'b1;
      sch_cmd_op_ph1    = iss_row_op_s2;
      sch_cmd_bank_ph1  = iss_row_bank_s2;
      sch_cmd_row_ph1   = iss_row_row_s2;
      sch_cmd_ap_ph1    = iss_row_ap_s2;
      sch_cmd_tag_ph1   = iss_row_tag_s2;
    end

    sch_rd_issue  = (iss_col_go_s2 && iss_col_last_s2 && (gnt_col_kind_s2 == COL_RD)) ?
                    gnt_col_rd_s2 : {RDQ_DEPTH{1'b0}};
    sch_wr_issue  = (iss_col_go_s2 && iss_col_last_s2 && (gnt_col_kind_s2 == COL_WR)) ?
                    gnt_col_wr_s2 : {WRQ_DEPTH{1'b0}};
    sch_act_valid = iss_row_go_s2 && (iss_row_op_s2 == PDC_OP_ACT2);
    sch_act_bank  = iss_row_bank_s2;
    sch_act_row   = iss_row_row_s2;
    sch_pre_valid = (iss_row_go_s2 && ((iss_row_op_s2 == PDC_OP_PREPB) || (iss_row_op_s2 == PDC_OP_PREAB))) || iss_col_ap_s2;
    sch_pre_bank  = (iss_row_go_s2 && (iss_row_op_s2 == PDC_OP_PREPB)) ? iss_row_bank_s2 : iss_col_bank_s2;
    sch_pre_all   = iss_row_go_s2 && (iss_row_op_s2 == PDC_OP_PREAB);

    seq_cmd_ready = (iss_col_go_s2 && (gnt_col_kind_s2 == COL_SEQ)) ||
                    (iss_row_go_s2 && !iss_row_second_s2 && !iss_pdx_send_s2 && (gnt_row_kind_s2 == ROW_SEQ) && (iss_row_op_s2 != PDC_OP_MRW1)) ||
                    (iss_row_go_s2 && iss_row_second_s2 && gnt_p2_seq_s2) ||
                    iss_pdx_take_s2;

    ref_pb_done = iss_row_go_s2 && (iss_row_op_s2 == PDC_OP_REFPB);
    ref_pb_bank = iss_row_bank_s2;
    ref_ab_done = iss_row_go_s2 && (iss_row_op_s2 == PDC_OP_REFAB);
  end

endmodule
