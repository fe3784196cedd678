// Issue stage of pdc_sched
//
// The registered grants become PHY commands here. We mux the entry fields, place the column
// command in its earliest legal phase and the row command in the other one, using the engine's
// readiness for this very cycle, and report what went out. A grant that fits no phase is
// dropped and picked again later.
module pdc_sched_issue #(
  parameter integer RDQ_DEPTH = 48,
  parameter integer WRQ_DEPTH = 32
) (
  // grants
  input  wire [2:0]                 g_col_kind,
  input  wire [RDQ_DEPTH-1:0]       g_col_rd,
  input  wire [WRQ_DEPTH-1:0]       g_col_wr,
  input  wire [3:0]                 g_col_bank,
  input  wire [2:0]                 g_row_kind,
  input  wire [RDQ_DEPTH-1:0]       g_row_rd,
  input  wire [WRQ_DEPTH-1:0]       g_row_wr,
  input  wire [4:0]                 g_row_op,
  input  wire [31:0]                g_op_hot,
  input  wire [3:0]                 g_row_bank,
  input  wire                       g_row_ap,
  input  wire [4:0]                 g_seq_op,
  input  wire [3:0]                 g_seq_bank,
  input  wire [17:0]                g_seq_arg,
  input  wire                       g_seq_ap,
  input  wire [7:0]                 g_seq_tag,
  input  wire                       p2_valid,
  input  wire [4:0]                 p2_op,
  input  wire [3:0]                 p2_bank,
  input  wire [17:0]                p2_row,
  input  wire                       p2_phase,
  input  wire                       p2_seq,

  // entry fields
  input  wire [RDQ_DEPTH*18-1:0]    rdq_row,
  input  wire [RDQ_DEPTH*6-1:0]     rdq_col,
  input  wire [RDQ_DEPTH*7-1:0]     rdq_tag,
  input  wire [WRQ_DEPTH*18-1:0]    wrq_row,
  input  wire [WRQ_DEPTH*6-1:0]     wrq_col,
  input  wire [WRQ_DEPTH-1:0]       wrq_full,

  // readiness in this cycle and page state
  input  wire [15:0]                bt_open,
  input  wire [15:0]                bt_act_ph0,
  input  wire [15:0]                bt_act_ph1,
  input  wire [15:0]                bt_pre_ph0,
  input  wire [15:0]                bt_pre_ph1,
  input  wire [15:0]                bt_ref_ph0,
  input  wire [15:0]                bt_ref_ph1,
  input  wire [15:0]                bt_rd_ph0,
  input  wire [15:0]                bt_rd_ph1,
  input  wire [15:0]                bt_wr_ph0,
  input  wire [15:0]                bt_wr_ph1,
  input  wire [15:0]                bt_mwr_ph0,
  input  wire [15:0]                bt_mwr_ph1,
  input  wire [15:0]                bt_rdap_ph0,
  input  wire [15:0]                bt_rdap_ph1,
  input  wire [15:0]                bt_wrap_ph0,
  input  wire [15:0]                bt_wrap_ph1,
  input  wire [31:0]                bt_op_ph0,
  input  wire [31:0]                bt_op_ph1,
  input  wire                       bt_zql_ph0,
  input  wire                       bt_zql_ph1,
  input  wire                       bt_wck_ph0,
  input  wire                       bt_wck_ph1,
  input  wire [15:0]                ap_policy,
  input  wire [15:0]                hitmulti_r,
  input  wire [7:0]                 t_aad,

  // what goes out
  output reg                        c_go,
  output reg  [3:0]                 c_bank,
  output reg                        c_traffic,
  output reg                        c_ap,
  output reg                        r_go,
  output reg  [4:0]                 r_op,
  output reg  [3:0]                 r_bank,
  output reg  [17:0]                r_row,
  output reg                        r_phase,

  output reg                        sch_cmd_valid_ph0,
  output reg  [4:0]                 sch_cmd_op_ph0,
  output reg  [3:0]                 sch_cmd_bank_ph0,
  output reg  [17:0]                sch_cmd_row_ph0,
  output reg  [5:0]                 sch_cmd_col_ph0,
  output reg                        sch_cmd_ap_ph0,
  output reg  [7:0]                 sch_cmd_tag_ph0,
  output reg  [4:0]                 sch_cmd_widx_ph0,
  output reg                        sch_cmd_valid_ph1,
  output reg  [4:0]                 sch_cmd_op_ph1,
  output reg  [3:0]                 sch_cmd_bank_ph1,
  output reg  [17:0]                sch_cmd_row_ph1,
  output reg  [5:0]                 sch_cmd_col_ph1,
  output reg                        sch_cmd_ap_ph1,
  output reg  [7:0]                 sch_cmd_tag_ph1,
  output reg  [4:0]                 sch_cmd_widx_ph1,
  output reg  [RDQ_DEPTH-1:0]       sch_rd_issue,
  output reg  [WRQ_DEPTH-1:0]       sch_wr_issue,
  output reg                        sch_act_valid,
  output reg  [3:0]                 sch_act_bank,
  output reg  [17:0]                sch_act_row,
  output reg                        sch_pre_valid,
  output reg  [3:0]                 sch_pre_bank,
  output reg                        sch_pre_all,
  output reg                        seq_cmd_ready,
  output reg                        ref_pb_done,
  output reg  [3:0]                 ref_pb_bank,
  output reg                        ref_ab_done
);

`include "pdc_dfi.vh"

  localparam integer N = RDQ_DEPTH;
  localparam integer M = WRQ_DEPTH;

  localparam [2:0] COL_RD   = 3'd1;
  localparam [2:0] COL_WR   = 3'd2;
  localparam [2:0] COL_CAS  = 3'd3;
  localparam [2:0] COL_SEQ  = 3'd4;

  localparam [2:0] ROW_RDQ  = 3'd1;
  localparam [2:0] ROW_WRQ  = 3'd2;
  localparam [2:0] ROW_CMD  = 3'd3;
  localparam [2:0] ROW_SEQ  = 3'd4;

  // field mux

  reg  [17:0] rcol_row;
  reg  [5:0]  rcol_col;
  reg  [6:0]  rcol_tag;
  reg  [17:0] wcol_row;
  reg  [5:0]  wcol_col;
  reg  [4:0]  wcol_idx;
  reg         wcol_full;
  reg  [17:0] rrow_row;
  reg  [17:0] wrow_row;

  integer f;
  always @(*) begin
    rcol_row  = 18'd0;
    rcol_col  = 6'd0;
    rcol_tag  = 7'd0;
    rrow_row  = 18'd0;
    for (f = 0; f < N; f = f + 1) begin
      rcol_row  = rcol_row | ({18{g_col_rd[f]}} & rdq_row[f*18 +: 18]);
      rcol_col  = rcol_col | ({6{g_col_rd[f]}} & rdq_col[f*6 +: 6]);
      rcol_tag  = rcol_tag | ({7{g_col_rd[f]}} & rdq_tag[f*7 +: 7]);
      rrow_row  = rrow_row | ({18{g_row_rd[f]}} & rdq_row[f*18 +: 18]);
    end
    wcol_row  = 18'd0;
    wcol_col  = 6'd0;
    wcol_idx  = 5'd0;
    wcol_full = 1'b0;
    wrow_row  = 18'd0;
    for (f = 0; f < M; f = f + 1) begin
      wcol_row  = wcol_row | ({18{g_col_wr[f]}} & wrq_row[f*18 +: 18]);
      wcol_col  = wcol_col | ({6{g_col_wr[f]}} & wrq_col[f*6 +: 6]);
      wcol_idx  = wcol_idx | ({5{g_col_wr[f]}} & f[4:0]);
      wcol_full = wcol_full | (g_col_wr[f] & wrq_full[f]);
      wrow_row  = wrow_row | ({18{g_row_wr[f]}} & wrq_row[f*18 +: 18]);
    end
  end

  wire unused_col_row = ^{rcol_row, wcol_row};

  // column command of this cycle
  reg         c_valid;
  reg  [4:0]  c_op;
  reg  [5:0]  c_col;
  reg  [17:0] c_row;
  reg  [7:0]  c_tag;
  reg  [4:0]  c_widx;
  reg         c_ok0;
  reg         c_ok1;
  reg         c_ap_want;
  reg         c_ap_ok0;
  reg         c_ap_ok1;

  // row command of this cycle
  reg         r_valid;
  reg         r_ap;
  reg         r_ok0;
  reg         r_ok1;
  reg         r_bank_cmd;
  reg         r_second;
  reg  [7:0]  r_tag;

  // Readiness of a refresh or sequencer command, selected by the registered one-hot opcode so
  // that no opcode-indexed mux sits in front of the phase placement.
  localparam [31:0] OP_PLAIN = ~((32'd1 << PDC_OP_PREPB) | (32'd1 << PDC_OP_REFPB) |
                                 (32'd1 << PDC_OP_MPC) | (32'd1 << PDC_OP_ACT1));

  function automatic op_ready;
    input [3:0] bank;
    input [7:0] arg;
    input       ap;
    input       phase;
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

  // Row readiness is looked up per grant kind from the registered grant, never through the
  // opcode that the issue stage derives.
  wire queue_ok0 = bt_open[g_row_bank] ? bt_pre_ph0[g_row_bank] : bt_act_ph0[g_row_bank];
  wire queue_ok1 = bt_open[g_row_bank] ? bt_pre_ph1[g_row_bank] : bt_act_ph1[g_row_bank];

  always @(*) begin
    // column
    c_valid   = 1'b0;
    c_op      = PDC_OP_NOP;
    c_bank    = 4'd0;
    c_col     = 6'd0;
    c_row     = 18'd0;
    c_tag     = 8'd0;
    c_widx    = 5'd0;
    c_ok0     = 1'b0;
    c_ok1     = 1'b0;
    c_ap_want = 1'b0;
    c_ap_ok0  = 1'b0;
    c_ap_ok1  = 1'b0;
    c_traffic = 1'b0;
    case (g_col_kind)
      COL_RD: begin
        c_valid   = 1'b1;
        c_op      = PDC_OP_RD;
        c_bank    = g_col_bank;
        c_col     = rcol_col;
        c_tag     = {1'b0, rcol_tag};
        c_ok0     = bt_rd_ph0[g_col_bank] && bt_wck_ph0;
        c_ok1     = bt_rd_ph1[g_col_bank] && bt_wck_ph1;
        c_ap_want = ap_policy[g_col_bank] && !hitmulti_r[g_col_bank];
        c_ap_ok0  = bt_rdap_ph0[g_col_bank];
        c_ap_ok1  = bt_rdap_ph1[g_col_bank];
        c_traffic = 1'b1;
      end
      COL_WR: begin
        c_valid   = 1'b1;
        c_op      = wcol_full ? PDC_OP_WR : PDC_OP_MWR;
        c_bank    = g_col_bank;
        c_col     = wcol_col;
        c_widx    = wcol_idx;
        c_ok0     = (wcol_full ? bt_wr_ph0[g_col_bank] : bt_mwr_ph0[g_col_bank]) && bt_wck_ph0;
        c_ok1     = (wcol_full ? bt_wr_ph1[g_col_bank] : bt_mwr_ph1[g_col_bank]) && bt_wck_ph1;
        c_ap_want = ap_policy[g_col_bank] && !hitmulti_r[g_col_bank];
        c_ap_ok0  = bt_wrap_ph0[g_col_bank];
        c_ap_ok1  = bt_wrap_ph1[g_col_bank];
        c_traffic = 1'b1;
      end
      COL_CAS: begin
        c_valid = 1'b1;
        c_op    = PDC_OP_CAS;
        c_ok0   = bt_op_ph0[PDC_OP_CAS];
        c_ok1   = bt_op_ph1[PDC_OP_CAS];
      end
      COL_SEQ: begin
        c_valid = 1'b1;
        c_op    = g_seq_op;
        c_bank  = g_seq_bank;
        c_row   = g_seq_arg;
        c_tag   = g_seq_tag;
        c_ok0   = op_ready(g_seq_bank, g_seq_arg[7:0], g_seq_ap, 1'b0);
        c_ok1   = op_ready(g_seq_bank, g_seq_arg[7:0], g_seq_ap, 1'b1);
      end
      default: begin
        c_valid = 1'b0;
      end
    endcase

    // row
    r_valid    = 1'b0;
    r_op       = PDC_OP_NOP;
    r_bank     = 4'd0;
    r_row      = 18'd0;
    r_ap       = 1'b0;
    r_ok0      = 1'b0;
    r_ok1      = 1'b0;
    r_bank_cmd = 1'b0;
    r_second   = 1'b0;
    r_tag      = 8'd0;
    if (p2_valid) begin
      r_valid  = 1'b1;
      r_op     = p2_op;
      r_bank   = p2_bank;
      r_row    = p2_row;
      r_second = 1'b1;
      r_ok0    = ({8'd0, 1'b0} + 9'd2 <= {1'b0, t_aad} + {8'd0, p2_phase});
      r_ok1    = ({8'd0, 1'b1} + 9'd2 <= {1'b0, t_aad} + {8'd0, p2_phase});
      r_bank_cmd = (p2_op == PDC_OP_ACT2);
    end else begin
      case (g_row_kind)
        ROW_RDQ: begin
          r_valid    = 1'b1;
          r_op       = bt_open[g_row_bank] ? PDC_OP_PREPB : PDC_OP_ACT1;
          r_bank     = g_row_bank;
          r_row      = rrow_row;
          r_bank_cmd = 1'b1;
          r_ok0      = queue_ok0;
          r_ok1      = queue_ok1;
        end
        ROW_WRQ: begin
          r_valid    = 1'b1;
          r_op       = bt_open[g_row_bank] ? PDC_OP_PREPB : PDC_OP_ACT1;
          r_bank     = g_row_bank;
          r_row      = wrow_row;
          r_bank_cmd = 1'b1;
          r_ok0      = queue_ok0;
          r_ok1      = queue_ok1;
        end
        ROW_CMD: begin
          r_valid    = 1'b1;
          r_op       = g_row_op;
          r_bank     = g_row_bank;
          r_ap       = g_row_ap;
          r_bank_cmd = (g_row_op == PDC_OP_PREPB) || (g_row_op == PDC_OP_REFPB);
          r_ok0      = op_ready(g_row_bank, 8'd0, g_row_ap, 1'b0);
          r_ok1      = op_ready(g_row_bank, 8'd0, g_row_ap, 1'b1);
        end
        ROW_SEQ: begin
          r_valid    = 1'b1;
          r_op       = g_seq_op;
          r_bank     = g_seq_bank;
          r_row      = g_seq_arg;
          r_ap       = g_seq_ap;
          r_tag      = g_seq_tag;
          r_bank_cmd = (g_seq_op == PDC_OP_PREPB) || (g_seq_op == PDC_OP_REFPB);
          r_ok0      = op_ready(g_seq_bank, g_seq_arg[7:0], g_seq_ap, 1'b0);
          r_ok1      = op_ready(g_seq_bank, g_seq_arg[7:0], g_seq_ap, 1'b1);
        end
        default: begin
          r_valid = 1'b0;
        end
      endcase
    end

    // The column wins the bank, and keeps its phase unless a second part would run past TAAD.
    if (c_valid && r_valid && r_bank_cmd && !r_second && (c_bank == r_bank)) begin
      r_valid = 1'b0;
    end
  end

  // phase placement
  reg c_phase;

  always @(*) begin
    c_go    = 1'b0;
    c_phase = 1'b0;
    r_go    = 1'b0;
    r_phase = 1'b0;
    if (c_valid && r_valid) begin
      if (c_ok0 && r_ok1) begin
        c_go = 1'b1;
        c_phase = 1'b0;
        r_go = 1'b1;
        r_phase = 1'b1;
      end else if (c_ok1 && r_ok0) begin
        c_go = 1'b1;
        c_phase = 1'b1;
        r_go = 1'b1;
        r_phase = 1'b0;
      end else if (r_second) begin
        r_go = 1'b1;
        r_phase = !r_ok0;
      end else if (c_ok0 || c_ok1) begin
        c_go = 1'b1;
        c_phase = !c_ok0;
      end
    end else if (c_valid) begin
      c_go = c_ok0 || c_ok1;
      c_phase = !c_ok0;
    end else if (r_valid) begin
      r_go = r_ok0 || r_ok1;
      r_phase = !r_ok0;
    end

    // auto-precharge only when no other close is reported this cycle
    c_ap = c_go && c_traffic && c_ap_want && (c_phase ? c_ap_ok1 : c_ap_ok0) &&
           !(r_go && ((r_op == PDC_OP_PREPB) || (r_op == PDC_OP_PREAB)));
  end

  // command slots and reports
  always @(*) begin
    sch_cmd_valid_ph0 = 1'b0;
    sch_cmd_op_ph0    = PDC_OP_NOP;
    sch_cmd_bank_ph0  = 4'd0;
    sch_cmd_row_ph0   = 18'd0;
    sch_cmd_col_ph0   = 6'd0;
    sch_cmd_ap_ph0    = 1'b0;
    sch_cmd_tag_ph0   = 8'd0;
    sch_cmd_widx_ph0  = 5'd0;
    sch_cmd_valid_ph1 = 1'b0;
    sch_cmd_op_ph1    = PDC_OP_NOP;
    sch_cmd_bank_ph1  = 4'd0;
    sch_cmd_row_ph1   = 18'd0;
    sch_cmd_col_ph1   = 6'd0;
    sch_cmd_ap_ph1    = 1'b0;
    sch_cmd_tag_ph1   = 8'd0;
    sch_cmd_widx_ph1  = 5'd0;
    if (c_go && !c_phase) begin
      sch_cmd_valid_ph0 = 1'b1;
      sch_cmd_op_ph0    = c_op;
      sch_cmd_bank_ph0  = c_bank;
      sch_cmd_row_ph0   = c_row;
      sch_cmd_col_ph0   = c_col;
      sch_cmd_ap_ph0    = c_ap;
      sch_cmd_tag_ph0   = c_tag;
      sch_cmd_widx_ph0  = c_widx;
    end
    if (c_go && c_phase) begin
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

    sch_rd_issue  = (c_go && (g_col_kind == COL_RD)) ? g_col_rd : {N{1'b0}};
    sch_wr_issue  = (c_go && (g_col_kind == COL_WR)) ? g_col_wr : {M{1'b0}};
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
