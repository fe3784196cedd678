// Issue stage of pdc_sched
//
// The registered grants become PHY commands here. Every grant already carries the phase that
// the pick gave it, so we mux the entry fields, check the engine's readiness for that phase in
// this very cycle and either send the command there or drop it. A command is never moved to
// the other phase, and every drop is reported. The second part of ACT or MRW always goes, one
// cycle after its first part and in the same phase.
`include "pdc_widths.vh"

module pdc_sched_issue #(
  parameter integer RDQ_DEPTH = 48,
  parameter integer WRQ_DEPTH = 32,
  parameter integer KIND_W = 3
) (
  // grants
  input  wire [KIND_W-1:0]                     g_col_kind,
  input  wire [RDQ_DEPTH-1:0]                  g_col_rd,
  input  wire [WRQ_DEPTH-1:0]                  g_col_wr,
  input  wire [`PDC_BANK_W-1:0]                g_col_bank,
  input  wire                                  g_col_phase,
  input  wire [KIND_W-1:0]                     g_row_kind,
  input  wire [RDQ_DEPTH-1:0]                  g_row_rd,
  input  wire [WRQ_DEPTH-1:0]                  g_row_wr,
  input  wire [`PDC_OP_W-1:0]                  g_row_op,
  input  wire [(1<<`PDC_OP_W)-1:0]             g_op_hot,
  input  wire [`PDC_BANK_W-1:0]                g_row_bank,
  input  wire                                  g_row_ap,
  input  wire                                  g_row_phase,
  input  wire [`PDC_OP_W-1:0]                  g_seq_op,
  input  wire [`PDC_BANK_W-1:0]                g_seq_bank,
  input  wire [`PDC_ROW_W-1:0]                 g_seq_arg,
  input  wire                                  g_seq_ap,
  input  wire [`PDC_TAG_W-1:0]                 g_seq_tag,
  input  wire                                  p2_valid,
  input  wire [`PDC_OP_W-1:0]                  p2_op,
  input  wire [`PDC_BANK_W-1:0]                p2_bank,
  input  wire [`PDC_ROW_W-1:0]                 p2_row,
  input  wire                                  p2_phase,
  input  wire                                  p2_seq,

  // entry fields
  input  wire [RDQ_DEPTH*`PDC_ROW_W-1:0]       rdq_row,
  input  wire [RDQ_DEPTH*`PDC_COL_W-1:0]       rdq_col,
  input  wire [RDQ_DEPTH*(`PDC_TAG_W-1)-1:0]   rdq_tag,
  input  wire [WRQ_DEPTH*`PDC_ROW_W-1:0]       wrq_row,
  input  wire [WRQ_DEPTH*`PDC_COL_W-1:0]       wrq_col,
  input  wire [WRQ_DEPTH-1:0]                  wrq_full,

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
  input  wire [`PDC_NUM_BANKS-1:0]             ap_policy,
  input  wire [`PDC_NUM_BANKS-1:0]             hitmulti_r,

  // what goes out
  output reg                                   c_go,
  output reg  [`PDC_BANK_W-1:0]                c_bank,
  output reg                                   c_traffic,
  output reg                                   c_ap,
  output reg                                   r_go,
  output reg  [`PDC_OP_W-1:0]                  r_op,
  output reg  [`PDC_BANK_W-1:0]                r_bank,
  output reg  [`PDC_ROW_W-1:0]                 r_row,
  output wire                                  r_phase,
  output reg                                   iss_col_drop,
  output reg                                   iss_row_drop,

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
  reg [ROW_W-1:0]  rcol_row;
  reg [COL_W-1:0]  rcol_col;
  reg [TAG_W-2:0]  rcol_tag;
  reg [ROW_W-1:0]  wcol_row;
  reg [COL_W-1:0]  wcol_col;
  reg [WIDX_W-1:0] wcol_idx;
  reg              wcol_full;
  reg [ROW_W-1:0]  rrow_row;
  reg [ROW_W-1:0]  wrow_row;

  integer f;
  always @(*) begin
    rcol_row = {ROW_W{1'b0}};
    rcol_col = {COL_W{1'b0}};
    rcol_tag = {(TAG_W-1){1'b0}};
    rrow_row = {ROW_W{1'b0}};
    for (f = 0; f < RDQ_DEPTH; f = f + 1) begin
      rcol_row = rcol_row | ({ROW_W{g_col_rd[f]}} & rdq_row[f*ROW_W +: ROW_W]);
      rcol_col = rcol_col | ({COL_W{g_col_rd[f]}} & rdq_col[f*COL_W +: COL_W]);
      rcol_tag = rcol_tag | ({(TAG_W-1){g_col_rd[f]}} & rdq_tag[f*(TAG_W-1) +: (TAG_W-1)]);
      rrow_row = rrow_row | ({ROW_W{g_row_rd[f]}} & rdq_row[f*ROW_W +: ROW_W]);
    end
    wcol_row  = {ROW_W{1'b0}};
    wcol_col  = {COL_W{1'b0}};
    wcol_idx  = {WIDX_W{1'b0}};
    wcol_full = 1'b0;
    wrow_row  = {ROW_W{1'b0}};
    for (f = 0; f < WRQ_DEPTH; f = f + 1) begin
      wcol_row  = wcol_row | ({ROW_W{g_col_wr[f]}} & wrq_row[f*ROW_W +: ROW_W]);
      wcol_col  = wcol_col | ({COL_W{g_col_wr[f]}} & wrq_col[f*COL_W +: COL_W]);
      wcol_idx  = wcol_idx | ({WIDX_W{g_col_wr[f]}} & f[WIDX_W-1:0]);
      wcol_full = wcol_full | (g_col_wr[f] & wrq_full[f]);
      wrow_row  = wrow_row | ({ROW_W{g_row_wr[f]}} & wrq_row[f*ROW_W +: ROW_W]);
    end
  end

  wire unused_col_row = ^{rcol_row, wcol_row};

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
      op_ready = (g_op_hot[PDC_OP_PREPB] && (phase ? bt_pre_ph1[bank] : bt_pre_ph0[bank])) ||
                 (g_op_hot[PDC_OP_REFPB] &&
                  (phase ? (bt_ref_ph1[bank] && (!ap || bt_ref_ph1[bank ^ 4'd8])) :
                           (bt_ref_ph0[bank] && (!ap || bt_ref_ph0[bank ^ 4'd8])))) ||
                 (g_op_hot[PDC_OP_MPC] && (phase ? bt_op_ph1[PDC_OP_MPC] : bt_op_ph0[PDC_OP_MPC]) &&
                  ((arg != PDC_MPC_ZQ_LATCH) || (phase ? bt_zql_ph1 : bt_zql_ph0))) ||
                 (g_op_hot[PDC_OP_ACT1] && (phase ? bt_act_ph1[bank] : bt_act_ph0[bank])) ||
                 (|(g_op_hot & OP_PLAIN & (phase ? bt_op_ph1 : bt_op_ph0)));
    end
  endfunction

  // per-bank readiness in the granted phases
  wire [`PDC_NUM_BANKS-1:0] col_rd_rdy   = g_col_phase ? bt_rd_ph1 : bt_rd_ph0;
  wire [`PDC_NUM_BANKS-1:0] col_wr_rdy   = g_col_phase ? bt_wr_ph1 : bt_wr_ph0;
  wire [`PDC_NUM_BANKS-1:0] col_mwr_rdy  = g_col_phase ? bt_mwr_ph1 : bt_mwr_ph0;
  wire [`PDC_NUM_BANKS-1:0] col_rdap_rdy = g_col_phase ? bt_rdap_ph1 : bt_rdap_ph0;
  wire [`PDC_NUM_BANKS-1:0] col_wrap_rdy = g_col_phase ? bt_wrap_ph1 : bt_wrap_ph0;
  wire                      col_wck_rdy  = g_col_phase ? bt_wck_ph1 : bt_wck_ph0;
  wire [NUM_OPS-1:0]        col_op_rdy   = g_col_phase ? bt_op_ph1 : bt_op_ph0;
  wire [`PDC_NUM_BANKS-1:0] row_act_rdy  = g_row_phase ? bt_act_ph1 : bt_act_ph0;
  wire [`PDC_NUM_BANKS-1:0] row_pre_rdy  = g_row_phase ? bt_pre_ph1 : bt_pre_ph0;

  // Row readiness is looked up per grant kind from the registered grant, never through the
  // opcode that the issue stage derives.
  wire queue_ok = bt_open[g_row_bank] ? row_pre_rdy[g_row_bank] : row_act_rdy[g_row_bank];

  // column command of this cycle
  reg              c_valid;
  reg [`PDC_OP_W-1:0] c_op;
  reg [COL_W-1:0]  c_col;
  reg [ROW_W-1:0]  c_row;
  reg [TAG_W-1:0]  c_tag;
  reg [WIDX_W-1:0] c_widx;
  reg              c_ok;
  reg              c_ap_want;
  reg              c_ap_ok;

  // row command of this cycle
  reg              r_valid;
  reg              r_ap;
  reg              r_ok;
  reg              r_bank_cmd;
  reg              r_second;
  reg [TAG_W-1:0]  r_tag;

  always @(*) begin
    // column
    c_valid   = 1'b0;
    c_op      = PDC_OP_NOP;
    c_bank    = {BANK_W{1'b0}};
    c_col     = {COL_W{1'b0}};
    c_row     = {ROW_W{1'b0}};
    c_tag     = {TAG_W{1'b0}};
    c_widx    = {WIDX_W{1'b0}};
    c_ok      = 1'b0;
    c_ap_want = 1'b0;
    c_ap_ok   = 1'b0;
    c_traffic = 1'b0;
    case (g_col_kind)
      COL_RD: begin
        c_valid   = 1'b1;
        c_op      = PDC_OP_RD;
        c_bank    = g_col_bank;
        c_col     = rcol_col;
        c_tag     = {1'b0, rcol_tag};
        c_ok      = col_rd_rdy[g_col_bank] && col_wck_rdy;
        c_ap_want = ap_policy[g_col_bank] && !hitmulti_r[g_col_bank];
        c_ap_ok   = col_rdap_rdy[g_col_bank];
        c_traffic = 1'b1;
      end
      COL_WR: begin
        c_valid   = 1'b1;
        c_op      = wcol_full ? PDC_OP_WR : PDC_OP_MWR;
        c_bank    = g_col_bank;
        c_col     = wcol_col;
        c_widx    = wcol_idx;
        c_ok      = (wcol_full ? col_wr_rdy[g_col_bank] : col_mwr_rdy[g_col_bank]) && col_wck_rdy;
        c_ap_want = ap_policy[g_col_bank] && !hitmulti_r[g_col_bank];
        c_ap_ok   = col_wrap_rdy[g_col_bank];
        c_traffic = 1'b1;
      end
      COL_CAS: begin
        c_valid = 1'b1;
        c_op    = PDC_OP_CAS;
        c_ok    = col_op_rdy[PDC_OP_CAS];
      end
      COL_SEQ: begin
        c_valid = 1'b1;
        c_op    = g_seq_op;
        c_bank  = g_seq_bank;
        c_row   = g_seq_arg;
        c_tag   = g_seq_tag;
        c_ok    = op_ready(g_seq_bank, g_seq_arg[7:0], g_seq_ap, g_col_phase);
      end
      default: begin
        c_valid = 1'b0;
      end
    endcase

    // row
    r_valid    = 1'b0;
    r_op       = PDC_OP_NOP;
    r_bank     = {BANK_W{1'b0}};
    r_row      = {ROW_W{1'b0}};
    r_ap       = 1'b0;
    r_ok       = 1'b0;
    r_bank_cmd = 1'b0;
    r_second   = 1'b0;
    r_tag      = {TAG_W{1'b0}};
    if (p2_valid) begin
      r_valid    = 1'b1;
      r_op       = p2_op;
      r_bank     = p2_bank;
      r_row      = p2_row;
      r_second   = 1'b1;
      r_ok       = 1'b1;
      r_bank_cmd = (p2_op == PDC_OP_ACT2);
    end else begin
      case (g_row_kind)
        ROW_RDQ: begin
          r_valid    = 1'b1;
          r_op       = bt_open[g_row_bank] ? PDC_OP_PREPB : PDC_OP_ACT1;
          r_bank     = g_row_bank;
          r_row      = rrow_row;
          r_bank_cmd = 1'b1;
          r_ok       = queue_ok;
        end
        ROW_WRQ: begin
          r_valid    = 1'b1;
          r_op       = bt_open[g_row_bank] ? PDC_OP_PREPB : PDC_OP_ACT1;
          r_bank     = g_row_bank;
          r_row      = wrow_row;
          r_bank_cmd = 1'b1;
          r_ok       = queue_ok;
        end
        ROW_CMD: begin
          r_valid    = 1'b1;
          r_op       = g_row_op;
          r_bank     = g_row_bank;
          r_ap       = g_row_ap;
          r_bank_cmd = (g_row_op == PDC_OP_PREPB) || (g_row_op == PDC_OP_REFPB);
          r_ok       = op_ready(g_row_bank, 8'd0, g_row_ap, g_row_phase);
        end
        ROW_SEQ: begin
          r_valid    = 1'b1;
          r_op       = g_seq_op;
          r_bank     = g_seq_bank;
          r_row      = g_seq_arg;
          r_ap       = g_seq_ap;
          r_tag      = g_seq_tag;
          r_bank_cmd = (g_seq_op == PDC_OP_PREPB) || (g_seq_op == PDC_OP_REFPB);
          r_ok       = op_ready(g_seq_bank, g_seq_arg[7:0], g_seq_ap, g_row_phase);
        end
        default: begin
          r_valid = 1'b0;
        end
      endcase
    end
  end

  assign r_phase = p2_valid ? p2_phase : g_row_phase;

  // Send or drop. The column keeps a bank that a new row command also wants, and a column
  // that shares its phase with a second part is dropped, although the pick never grants one.
  reg c_phase_clash;
  reg r_bank_clash;

  always @(*) begin
    c_phase_clash = c_valid && r_valid && (g_col_phase == r_phase);
    r_bank_clash  = c_valid && r_valid && r_bank_cmd && !r_second && (c_bank == r_bank);
    c_go          = c_valid && c_ok && !c_phase_clash;
    r_go          = r_valid && r_ok && !r_bank_clash;
    iss_col_drop  = c_valid && !c_go;
    iss_row_drop  = r_valid && !r_go;

    // auto-precharge only when no other close is reported this cycle
    c_ap = c_go && c_traffic && c_ap_want && c_ap_ok &&
           !(r_go && ((r_op == PDC_OP_PREPB) || (r_op == PDC_OP_PREAB)));
  end

  // Granted commands by phase, for the timer loads. A row command that loses its bank to the
  // column is left out, so that no two of them ever load one bank's counters.
  wire r_grant = r_valid && !r_bank_clash;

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
    if (c_valid && !g_col_phase) begin
      iss_grant_valid_ph0 = 1'b1;
      iss_grant_go_ph0    = c_go;
      iss_grant_op_ph0    = c_op;
      iss_grant_bank_ph0  = c_bank;
      iss_grant_row_ph0   = c_row;
      iss_grant_ap_ph0    = c_ap;
    end
    if (c_valid && g_col_phase) begin
      iss_grant_valid_ph1 = 1'b1;
      iss_grant_go_ph1    = c_go;
      iss_grant_op_ph1    = c_op;
      iss_grant_bank_ph1  = c_bank;
      iss_grant_row_ph1   = c_row;
      iss_grant_ap_ph1    = c_ap;
    end
    if (r_grant && !r_phase) begin
      iss_grant_valid_ph0 = 1'b1;
      iss_grant_go_ph0    = r_go;
      iss_grant_op_ph0    = r_op;
      iss_grant_bank_ph0  = r_bank;
      iss_grant_row_ph0   = r_row;
      iss_grant_pair_ph0  = r_ap;
    end
    if (r_grant && r_phase) begin
      iss_grant_valid_ph1 = 1'b1;
      iss_grant_go_ph1    = r_go;
      iss_grant_op_ph1    = r_op;
      iss_grant_bank_ph1  = r_bank;
      iss_grant_row_ph1   = r_row;
      iss_grant_pair_ph1  = r_ap;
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
    if (c_go && !g_col_phase) begin
      sch_cmd_valid_ph0 = 1'b1;
      sch_cmd_op_ph0    = c_op;
      sch_cmd_bank_ph0  = c_bank;
      sch_cmd_row_ph0   = c_row;
      sch_cmd_col_ph0   = c_col;
      sch_cmd_ap_ph0    = c_ap;
      sch_cmd_tag_ph0   = c_tag;
      sch_cmd_widx_ph0  = c_widx;
    end
    if (c_go && g_col_phase) begin
      sch_cmd_valid_ph1 = 1'b1;
      sch_cmd_op_ph1    = c_op;
      sch_cmd_bank_ph1  = c_bank;
      sch_cmd_row_ph1   = c_row;
      sch_cmd_col_ph1   = c_col;
      sch_cmd_ap_ph1    = c_ap;
      sch_cmd_tag_ph1   = c_tag;
      sch_cmd_widx_ph1  = c_widx;
    end
    if (r_go && !r_phase) begin
      sch_cmd_valid_ph0 = 1'b1;
      sch_cmd_op_ph0    = r_op;
      sch_cmd_bank_ph0  = r_bank;
      sch_cmd_row_ph0   = r_row;
      sch_cmd_ap_ph0    = r_ap;
      sch_cmd_tag_ph0   = r_tag;
    end
    if (r_go && r_phase) begin
      sch_cmd_valid_ph1 = 1'b1;
      sch_cmd_op_ph1    = r_op;
      sch_cmd_bank_ph1  = r_bank;
      sch_cmd_row_ph1   = r_row;
      sch_cmd_ap_ph1    = r_ap;
      sch_cmd_tag_ph1   = r_tag;
    end

    sch_rd_issue  = (c_go && (g_col_kind == COL_RD)) ? g_col_rd : {RDQ_DEPTH{1'b0}};
    sch_wr_issue  = (c_go && (g_col_kind == COL_WR)) ? g_col_wr : {WRQ_DEPTH{1'b0}};
    sch_act_valid = r_go && (r_op == PDC_OP_ACT2);
    sch_act_bank  = r_bank;
    sch_act_row   = r_row;
    sch_pre_valid = (r_go && ((r_op == PDC_OP_PREPB) || (r_op == PDC_OP_PREAB))) || c_ap;
    sch_pre_bank  = (r_go && (r_op == PDC_OP_PREPB)) ? r_bank : c_bank;
    sch_pre_all   = r_go && (r_op == PDC_OP_PREAB);

    seq_cmd_ready = (c_go && (g_col_kind == COL_SEQ)) ||
                    (r_go && !r_second && (g_row_kind == ROW_SEQ) && (r_op != PDC_OP_MRW1)) ||
                    (r_go && r_second && p2_seq);

    ref_pb_done = r_go && (r_op == PDC_OP_REFPB);
    ref_pb_bank = r_bank;
    ref_ab_done = r_go && (r_op == PDC_OP_REFAB);
  end

endmodule
