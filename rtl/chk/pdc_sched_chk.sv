// Command bus rules and grant invariants of pdc_sched
`include "pdc_widths.vh"

module pdc_sched_chk #(
  parameter int RDQ_DEPTH = 48,
  parameter int WRQ_DEPTH = 32
) (
  input logic                         clk,
  input logic                         rst_n,
  input logic [7:0]                   t_aad,
  input logic                         v0,
  input logic [`PDC_OP_W-1:0]         op0,
  input logic [`PDC_BANK_W-1:0]       bank0,
  input logic [`PDC_ROW_W-1:0]        row0,
  input logic                         v1,
  input logic [`PDC_OP_W-1:0]         op1,
  input logic [`PDC_BANK_W-1:0]       bank1,
  input logic [`PDC_ROW_W-1:0]        row1,
  input logic [RDQ_DEPTH-1:0]         rd_issue,
  input logic [WRQ_DEPTH-1:0]         wr_issue,
  input logic [RDQ_DEPTH-1:0]         g_col_rd,
  input logic [WRQ_DEPTH-1:0]         g_col_wr,
  input logic [RDQ_DEPTH-1:0]         g_row_rd,
  input logic [WRQ_DEPTH-1:0]         g_row_wr,
  input logic                         grant_v0,
  input logic [`PDC_OP_W-1:0]         grant_op0,
  input logic [`PDC_BANK_W-1:0]       grant_bank0,
  input logic                         grant_v1,
  input logic [`PDC_OP_W-1:0]         grant_op1,
  input logic [`PDC_BANK_W-1:0]       grant_bank1,
  input logic                         col_grant,
  input logic                         col_phase,
  input logic                         row_grant,
  input logic                         row_phase,
  input logic                         col_drop,
  input logic                         row_drop,
  input logic                         last_col,
  input logic [RDQ_DEPTH-1:0]         rdq_vld,
  input logic [WRQ_DEPTH-1:0]         wrq_vld,
  input logic [`PDC_NUM_BANKS-1:0]    bt_open,
  input logic [`PDC_NUM_BANKS-1:0]    bt_rd_ph0,
  input logic [`PDC_NUM_BANKS-1:0]    bt_rd_ph1,
  input logic [`PDC_NUM_BANKS-1:0]    bt_wr_ph0,
  input logic [`PDC_NUM_BANKS-1:0]    bt_wr_ph1,
  input logic [`PDC_NUM_BANKS-1:0]    bt_mwr_ph0,
  input logic [`PDC_NUM_BANKS-1:0]    bt_mwr_ph1,
  input logic [`PDC_NUM_BANKS-1:0]    bt_act_ph0,
  input logic [`PDC_NUM_BANKS-1:0]    bt_act_ph1,
  input logic [`PDC_NUM_BANKS-1:0]    bt_pre_ph0,
  input logic [`PDC_NUM_BANKS-1:0]    bt_pre_ph1,
  input logic                         bt_wck_ph0,
  input logic                         bt_wck_ph1,
  input logic                         seq_cmd_valid,
  input logic                         seq_cmd_ready,

  // entries between their two column commands
  input logic [`PDC_NUM_BANKS-1:0]    pend_bank,
  input logic                         pend_any,
  input logic                         mode_switch,
  input logic                         mode_want,
  input logic                         first_go,
  input logic                         traffic_en,

  // grant registers and the masks registered with them
  input logic [2:0]                   col_kind,
  input logic [`PDC_BANK_W-1:0]       col_bank,
  input logic [2:0]                   row_kind,
  input logic [`PDC_OP_W-1:0]         row_op,
  input logic [`PDC_BANK_W-1:0]       row_bank,
  input logic                         row_ap,
  input logic [`PDC_OP_W-1:0]         seq_op,
  input logic                         p2_valid,
  input logic [`PDC_OP_W-1:0]         p2_op,
  input logic [`PDC_BANK_W-1:0]       p2_bank,
  input logic                         col_data,
  input logic [`PDC_NUM_BANKS-1:0]    col_bank_hot,
  input logic                         row_queue,
  input logic                         row_bank_vld,
  input logic                         row_refpb,
  input logic                         row_mrw1,
  input logic                         all_hold,
  input logic [`PDC_NUM_BANKS-1:0]    row_bank_hot,
  input logic [`PDC_NUM_BANKS-1:0]    p2_bank_hot,
  input logic                         mode_wr,
  input logic                         rd_rank,
  input logic                         wr_rank,

  // batch ends
  input logic                         rd_any,
  input logic                         wr_any,
  input logic                         prom_wr,
  input logic                         crit_hold,
  input logic                         crit_end,
  input logic                         wr_done,

  // rows held for the queue that opened them
  input logic [`PDC_NUM_BANKS-1:0]    claim_rd,
  input logic [`PDC_NUM_BANKS-1:0]    claim_wr,
  input logic [`PDC_NUM_BANKS-1:0]    resv_rd,
  input logic [`PDC_NUM_BANKS-1:0]    resv_wr,
  input logic                         pre_rd,
  input logic                         pre_wr,
  input logic                         claim_cut,
  input logic [`PDC_NUM_BANKS-1:0]    crit_open,
  input logic                         ref_hurry
);

  `include "pdc_params.vh"
  `include "pdc_dfi.vh"
  `include "pdc_sched_kinds.vh"

  function automatic logic is_col(input logic [`PDC_OP_W-1:0] op);
    return (op == PDC_OP_RD) || (op == PDC_OP_WR) || (op == PDC_OP_MWR) ||
           (op == PDC_OP_MRR) || (op == PDC_OP_CAS);
  endfunction

  function automatic logic is_data(input logic [`PDC_OP_W-1:0] op);
    return (op == PDC_OP_RD) || (op == PDC_OP_WR) || (op == PDC_OP_MWR);
  endfunction

  function automatic logic is_bank_row(input logic [`PDC_OP_W-1:0] op);
    return (op == PDC_OP_ACT1) || (op == PDC_OP_ACT2) || (op == PDC_OP_PREPB) ||
           (op == PDC_OP_REFPB);
  endfunction

  // grants and issue vectors
  a_col_rd_onehot: assert property (@(posedge clk) disable iff (!rst_n) $onehot0(g_col_rd))
    else $error("read column grant not one-hot");
  a_col_wr_onehot: assert property (@(posedge clk) disable iff (!rst_n) $onehot0(g_col_wr))
    else $error("write column grant not one-hot");
  a_row_rd_onehot: assert property (@(posedge clk) disable iff (!rst_n) $onehot0(g_row_rd))
    else $error("read row grant not one-hot");
  a_row_wr_onehot: assert property (@(posedge clk) disable iff (!rst_n) $onehot0(g_row_wr))
    else $error("write row grant not one-hot");
  a_one_col_grant: assert property (@(posedge clk) disable iff (!rst_n)
    !((g_col_rd != '0) && (g_col_wr != '0)))
    else $error("column granted from both queues");
  a_rd_issue: assert property (@(posedge clk) disable iff (!rst_n)
    $onehot0(rd_issue) && ((rd_issue & ~rdq_vld) == '0))
    else $error("read issue vector not one-hot or to an empty entry");
  a_wr_issue: assert property (@(posedge clk) disable iff (!rst_n)
    $onehot0(wr_issue) && ((wr_issue & ~wrq_vld) == '0))
    else $error("write issue vector not one-hot or to an empty entry");

  // Between the two column commands of an entry its row stays open, the direction stays and
  // no sequencer command goes.
  a_pend_pre_0: assert property (@(posedge clk) disable iff (!rst_n)
    (v0 && (op0 == PDC_OP_PREPB)) |-> !pend_bank[bank0])
    else $error("PREPB to bank %0d between the columns of an entry", bank0);
  a_pend_pre_1: assert property (@(posedge clk) disable iff (!rst_n)
    (v1 && (op1 == PDC_OP_PREPB)) |-> !pend_bank[bank1])
    else $error("PREPB to bank %0d between the columns of an entry", bank1);
  a_pend_mode: assert property (@(posedge clk) disable iff (!rst_n)
    pend_any |-> !mode_switch)
    else $error("direction changed between the columns of an entry");
  a_pend_seq: assert property (@(posedge clk) disable iff (!rst_n)
    pend_any |-> !seq_cmd_ready)
    else $error("sequencer command between the columns of an entry");

  // A pending entry goes without traffic ownership, so an entry wrongly shown as pending would
  // send a first column without it.
  a_first_own: assert property (@(posedge clk) disable iff (!rst_n)
    first_go |-> $past(traffic_en))
    else $error("first column of an entry sent without traffic ownership");

  // No first column of two starts while a change of direction waits for pending entries, so
  // the wait lasts only as long as their second columns take.
  localparam logic [7:0] PEND_WAIT = 8'd64;

  logic [7:0] pend_wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_wait_q <= '0;
    end else if (!(pend_any && mode_want)) begin
      pend_wait_q <= '0;
    end else if (pend_wait_q != '1) begin
      pend_wait_q <= pend_wait_q + 1'b1;
    end
  end

  a_pend_wait: assert property (@(posedge clk) disable iff (!rst_n)
    pend_wait_q < PEND_WAIT)
    else $error("direction change waited %0d cycles for pending entries", PEND_WAIT);

  // Only a promoted write or running out of reads ends a read batch while a critical read hits
  // an open row, and only a critical read ends a write batch short of its minimum.
  a_crit_open: assert property (@(posedge clk) disable iff (!rst_n)
    (mode_switch && !mode_wr && rd_any && crit_hold) |-> prom_wr)
    else $error("read batch ended with a critical read on its open row");
  a_wr_short: assert property (@(posedge clk) disable iff (!rst_n)
    (mode_switch && mode_wr && wr_any && !wr_done) |-> (crit_end || claim_cut))
    else $error("write batch ended short of its minimum without a critical read or a claim");

  // Only a refresh closes a row that its queue has opened and not yet used (the hurry may
  // have ended in the three cycles from candidacy to the bus), and a batch
  // holding such a row of its own ends only with its queue empty. A read batch may leave a
  // row that a critical read hits, since no write closes it, and a critical read may end a
  // write batch all the same.
  a_claim_pre_0: assert property (@(posedge clk) disable iff (!rst_n)
    (v0 && (op0 == PDC_OP_PREPB) && (claim_rd[bank0] || claim_wr[bank0])) |->
    (ref_hurry || $past(ref_hurry) || $past(ref_hurry, 2) || $past(ref_hurry, 3)))
    else $error("PREPB to bank %0d before the column its row was opened for", bank0);
  a_claim_pre_1: assert property (@(posedge clk) disable iff (!rst_n)
    (v1 && (op1 == PDC_OP_PREPB) && (claim_rd[bank1] || claim_wr[bank1])) |->
    (ref_hurry || $past(ref_hurry) || $past(ref_hurry, 2) || $past(ref_hurry, 3)))
    else $error("PREPB to bank %0d before the column its row was opened for", bank1);
  a_claim_batch: assert property (@(posedge clk) disable iff (!rst_n)
    (mode_switch && (mode_wr ? ((claim_wr | resv_wr) != '0) || pre_wr :
                               ((claim_rd & ~crit_open) | resv_rd) != '0 || pre_rd)) |->
    (mode_wr ? (!wr_any || crit_end) : !rd_any))
    else $error("batch ended while holding an unused row or a reserved bank of its own");

  // A bank closed for one queue's forced entry takes no ACT of the other queue.
  a_resv_act: assert property (@(posedge clk) disable iff (!rst_n)
    !(!bt_open[row_bank] && (((row_kind == PDC_SCH_ROW_RDQ) && resv_wr[row_bank]) ||
                             ((row_kind == PDC_SCH_ROW_WRQ) && resv_rd[row_bank]))))
    else $error("ACT to bank %0d reserved for the other queue", row_bank);

  // one row and one column command per cycle, never one bank twice
  a_classes: assert property (@(posedge clk) disable iff (!rst_n)
    (v0 && v1) |-> (is_col(op0) != is_col(op1)))
    else $error("two commands of one class in a cycle: %0d %0d", op0, op1);
  a_same_bank: assert property (@(posedge clk) disable iff (!rst_n)
    (v0 && v1 && is_bank_row(op0) && is_data(op1)) |-> (bank0 != bank1))
    else $error("row and column command to bank %0d in one cycle", bank0);
  a_same_bank_1: assert property (@(posedge clk) disable iff (!rst_n)
    (v0 && v1 && is_bank_row(op1) && is_data(op0)) |-> (bank0 != bank1))
    else $error("column and row command to bank %0d in one cycle", bank0);

  // column commands go to an open bank, ACT to a closed one
  a_col_open_0: assert property (@(posedge clk) disable iff (!rst_n)
    (v0 && is_data(op0)) |-> bt_open[bank0])
    else $error("column command to closed bank %0d", bank0);
  a_col_open_1: assert property (@(posedge clk) disable iff (!rst_n)
    (v1 && is_data(op1)) |-> bt_open[bank1])
    else $error("column command to closed bank %0d", bank1);
  a_act_closed_0: assert property (@(posedge clk) disable iff (!rst_n)
    (v0 && (op0 == PDC_OP_ACT1)) |-> !bt_open[bank0])
    else $error("ACT to open bank %0d", bank0);
  a_act_closed_1: assert property (@(posedge clk) disable iff (!rst_n)
    (v1 && (op1 == PDC_OP_ACT1)) |-> !bt_open[bank1])
    else $error("ACT to open bank %0d", bank1);

  // every command met the engine's readiness for its phase
  a_rd_ready: assert property (@(posedge clk) disable iff (!rst_n)
    ((v0 && op0 == PDC_OP_RD) |-> (bt_rd_ph0[bank0] && bt_wck_ph0)) and
    ((v1 && op1 == PDC_OP_RD) |-> (bt_rd_ph1[bank1] && bt_wck_ph1)))
    else $error("RD placed before it was ready");
  a_wr_ready: assert property (@(posedge clk) disable iff (!rst_n)
    ((v0 && op0 == PDC_OP_WR) |-> (bt_wr_ph0[bank0] && bt_wck_ph0)) and
    ((v1 && op1 == PDC_OP_WR) |-> (bt_wr_ph1[bank1] && bt_wck_ph1)) and
    ((v0 && op0 == PDC_OP_MWR) |-> (bt_mwr_ph0[bank0] && bt_wck_ph0)) and
    ((v1 && op1 == PDC_OP_MWR) |-> (bt_mwr_ph1[bank1] && bt_wck_ph1)))
    else $error("WR or MWR placed before it was ready");
  a_act_ready: assert property (@(posedge clk) disable iff (!rst_n)
    ((v0 && op0 == PDC_OP_ACT1) |-> bt_act_ph0[bank0]) and
    ((v1 && op1 == PDC_OP_ACT1) |-> bt_act_ph1[bank1]))
    else $error("ACT placed before it was ready");
  a_pre_ready: assert property (@(posedge clk) disable iff (!rst_n)
    ((v0 && op0 == PDC_OP_PREPB) |-> bt_pre_ph0[bank0]) and
    ((v1 && op1 == PDC_OP_PREPB) |-> bt_pre_ph1[bank1]))
    else $error("PREPB placed before it was ready");

  // The timing engine ORs the loads of its two slots, so two granted commands never load the
  // counters of one bank.
  function automatic logic is_bank_load(input logic [`PDC_OP_W-1:0] op);
    return (op == PDC_OP_ACT2) || (op == PDC_OP_PREPB) || (op == PDC_OP_REFPB) ||
           (op == PDC_OP_RD) || (op == PDC_OP_WR) || (op == PDC_OP_MWR);
  endfunction

  a_one_load_per_bank: assert property (@(posedge clk) disable iff (!rst_n)
    (grant_v0 && grant_v1 && is_bank_load(grant_op0) && is_bank_load(grant_op1)) |->
    (grant_bank0 != grant_bank1))
    else $error("two granted commands to bank %0d in one cycle", grant_bank0);

  // the pick gives the row and the column command of one cycle different phases
  a_grant_phases: assert property (@(posedge clk) disable iff (!rst_n)
    (col_grant && row_grant) |-> (col_phase != row_phase))
    else $error("row and column grant in one phase");
  a_col_drop: assert property (@(posedge clk) disable iff (!rst_n) col_drop |-> col_grant)
    else $error("column drop without a column grant");
  a_row_drop: assert property (@(posedge clk) disable iff (!rst_n) row_drop |-> row_grant)
    else $error("row drop without a row grant");

  // a column dropped at issue keeps its bank group out of no later pick
  a_drop_no_bar: assert property (@(posedge clk) disable iff (!rst_n)
    (col_data && col_drop) |=> !last_col)
    else $error("dropped column still bars its bank group");

  // Two-part commands: the second part comes in the next cycle and the same phase, to the same
  // bank and row, within TAAD.
  logic                     first_valid;
  logic [`PDC_OP_W-1:0]     first_op;
  logic [`PDC_BANK_W-1:0]   first_bank;
  logic [`PDC_ROW_W-1:0]    first_row;
  logic                     first_phase;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_valid <= 1'b0;
      first_op    <= '0;
      first_bank  <= '0;
      first_row   <= '0;
      first_phase <= 1'b0;
    end else begin
      first_valid <= (v0 && (op0 == PDC_OP_ACT1 || op0 == PDC_OP_MRW1)) ||
                     (v1 && (op1 == PDC_OP_ACT1 || op1 == PDC_OP_MRW1));
      first_op    <= (v0 && (op0 == PDC_OP_ACT1 || op0 == PDC_OP_MRW1)) ? op0 : op1;
      first_bank  <= (v0 && (op0 == PDC_OP_ACT1 || op0 == PDC_OP_MRW1)) ? bank0 : bank1;
      first_row   <= (v0 && (op0 == PDC_OP_ACT1 || op0 == PDC_OP_MRW1)) ? row0 : row1;
      first_phase <= !(v0 && (op0 == PDC_OP_ACT1 || op0 == PDC_OP_MRW1));
    end
  end

  logic       second0;
  logic       second1;
  assign second0 = v0 && (op0 == first_op + 5'd1) && (bank0 == first_bank) && (row0 == first_row);
  assign second1 = v1 && (op1 == first_op + 5'd1) && (bank1 == first_bank) && (row1 == first_row);

  a_second_part: assert property (@(posedge clk) disable iff (!rst_n)
    first_valid |-> (first_phase ? second1 : second0))
    else $error("second part of op %0d missing or not in the phase of its first part", first_op);
  a_second_taad: assert property (@(posedge clk) disable iff (!rst_n)
    first_valid |-> (8'd2 <= t_aad))
    else $error("second part later than TAAD");
  a_no_row_between: assert property (@(posedge clk) disable iff (!rst_n)
    first_valid |-> !((v0 && !is_col(op0) && !second0) || (v1 && !is_col(op1) && !second1)))
    else $error("row command between the parts of op %0d", first_op);
  a_lone_second: assert property (@(posedge clk) disable iff (!rst_n)
    ((v0 && (op0 == PDC_OP_ACT2 || op0 == PDC_OP_MRW2)) ||
     (v1 && (op1 == PDC_OP_ACT2 || op1 == PDC_OP_MRW2))) |-> first_valid)
    else $error("second part without a first part");

  // sequencer handshake
  a_seq_ready: assert property (@(posedge clk) disable iff (!rst_n)
    seq_cmd_ready |-> seq_cmd_valid)
    else $error("seq_cmd_ready without a command");

  // The grant unit registers the masks with the grants. Each must equal the decode of the
  // grant registers that the masks replace.
  logic                       exp_col_data;
  logic                       exp_row_queue;
  logic                       exp_row_pb;
  logic                       exp_all;
  logic [`PDC_NUM_BANKS-1:0]  exp_row_bank_hot;

  always_comb begin
    exp_col_data     = (col_kind == PDC_SCH_COL_RD) || (col_kind == PDC_SCH_COL_WR);
    exp_row_queue    = (row_kind == PDC_SCH_ROW_RDQ) || (row_kind == PDC_SCH_ROW_WRQ);
    exp_row_pb       = (row_kind == PDC_SCH_ROW_CMD) &&
                       ((row_op == PDC_OP_REFPB) || (row_op == PDC_OP_PREPB));
    exp_all          = (col_kind == PDC_SCH_COL_SEQ) || (row_kind == PDC_SCH_ROW_SEQ) ||
                       ((row_kind == PDC_SCH_ROW_CMD) && !exp_row_pb) ||
                       (p2_valid && (p2_op == PDC_OP_MRW2));
    exp_row_bank_hot = '0;
    if (exp_row_queue || exp_row_pb) begin
      exp_row_bank_hot[row_bank] = 1'b1;
    end
    if ((row_kind == PDC_SCH_ROW_CMD) && (row_op == PDC_OP_REFPB) && row_ap) begin
      exp_row_bank_hot[row_bank ^ PDC_SCH_PAIR_XOR] = 1'b1;
    end
  end

  a_mask_col: assert property (@(posedge clk) disable iff (!rst_n)
    (col_data == exp_col_data) &&
    (col_bank_hot == (exp_col_data ? (`PDC_NUM_BANKS'(1) << col_bank) : '0)))
    else $error("registered column mask differs from the column grant");
  a_mask_row: assert property (@(posedge clk) disable iff (!rst_n)
    (row_queue == exp_row_queue) &&
    (row_bank_vld == (exp_row_queue || (row_kind == PDC_SCH_ROW_CMD))) &&
    (row_refpb == ((row_kind == PDC_SCH_ROW_CMD) && (row_op == PDC_OP_REFPB))) &&
    (row_mrw1 == ((row_kind == PDC_SCH_ROW_SEQ) && (seq_op == PDC_OP_MRW1))) &&
    (row_bank_hot == exp_row_bank_hot))
    else $error("registered row mask differs from the row grant");
  a_mask_p2: assert property (@(posedge clk) disable iff (!rst_n)
    (all_hold == exp_all) &&
    (p2_bank_hot == (p2_valid ? (`PDC_NUM_BANKS'(1) << p2_bank) : '0)))
    else $error("registered second-part or all-bank mask differs from the grants");
  a_rank_copy: assert property (@(posedge clk) disable iff (!rst_n)
    (rd_rank == !mode_wr) && (wr_rank == mode_wr))
    else $error("rank copy of the mode differs from the mode");

endmodule

bind pdc_sched pdc_sched_chk #(
  .RDQ_DEPTH(RDQ_DEPTH),
  .WRQ_DEPTH(WRQ_DEPTH)
) u_pdc_sched_chk (
  .clk          (clk),
  .rst_n        (rst_n),
  .t_aad        (tim[PDC_TV_TAAD_MSB:PDC_TV_TAAD_LSB]),
  .v0           (sch_cmd_valid_ph0),
  .op0          (sch_cmd_op_ph0),
  .bank0        (sch_cmd_bank_ph0),
  .row0         (sch_cmd_row_ph0),
  .v1           (sch_cmd_valid_ph1),
  .op1          (sch_cmd_op_ph1),
  .bank1        (sch_cmd_bank_ph1),
  .row1         (sch_cmd_row_ph1),
  .rd_issue     (sch_rd_issue),
  .wr_issue     (sch_wr_issue),
  .g_col_rd     (gnt_col_rd_s2),
  .g_col_wr     (gnt_col_wr_s2),
  .g_row_rd     (gnt_row_rd_s2),
  .g_row_wr     (gnt_row_wr_s2),
  .grant_v0     (iss_grant_valid_ph0),
  .grant_op0    (iss_grant_op_ph0),
  .grant_bank0  (iss_grant_bank_ph0),
  .grant_v1     (iss_grant_valid_ph1),
  .grant_op1    (iss_grant_op_ph1),
  .grant_bank1  (iss_grant_bank_ph1),
  .col_grant    (gnt_col_kind_s2 != 3'd0),
  .col_phase    (gnt_col_phase_s2),
  .row_grant    ((gnt_row_kind_s2 != 3'd0) || gnt_p2_valid_s2),
  .row_phase    (iss_row_phase_s2),
  .col_drop     (iss_col_drop_s2),
  .row_drop     (iss_row_drop_s2),
  .last_col     (u_phase.phs_last_col_q),
  .rdq_vld      (rdq_vld),
  .wrq_vld      (wrq_vld),
  .bt_open      (bt_open),
  .bt_rd_ph0    (bt_rd_ph0),
  .bt_rd_ph1    (bt_rd_ph1),
  .bt_wr_ph0    (bt_wr_ph0),
  .bt_wr_ph1    (bt_wr_ph1),
  .bt_mwr_ph0   (bt_mwr_ph0),
  .bt_mwr_ph1   (bt_mwr_ph1),
  .bt_act_ph0   (bt_act_ph0),
  .bt_act_ph1   (bt_act_ph1),
  .bt_pre_ph0   (bt_pre_ph0),
  .bt_pre_ph1   (bt_pre_ph1),
  .bt_wck_ph0   (bt_wck_ph0),
  .bt_wck_ph1   (bt_wck_ph1),
  .seq_cmd_valid(seq_cmd_valid),
  .seq_cmd_ready(seq_cmd_ready),
  .pend_bank    (pend_bank_s1),
  .pend_any     (pend_any_s1),
  .mode_switch  (mode_switch_s1),
  .mode_want    (u_mode.mode_want_s1),
  .first_go     (pend_set_s2),
  .traffic_en   (page_traffic_en_s1),
  .col_kind     (gnt_col_kind_s2),
  .col_bank     (gnt_col_bank_s2),
  .row_kind     (gnt_row_kind_s2),
  .row_op       (gnt_row_op_s2),
  .row_bank     (gnt_row_bank_s2),
  .row_ap       (gnt_row_ap_s2),
  .seq_op       (gnt_seq_op_s2),
  .p2_valid     (gnt_p2_valid_s2),
  .p2_op        (gnt_p2_op_s2),
  .p2_bank      (gnt_p2_bank_s2),
  .col_data     (gnt_col_data_s2),
  .col_bank_hot (gnt_col_bank_hot_s2),
  .row_queue    (gnt_row_queue_s2),
  .row_bank_vld (gnt_row_bank_vld_s2),
  .row_refpb    (gnt_row_refpb_s2),
  .row_mrw1     (gnt_row_mrw1_s2),
  .all_hold     (gnt_all_s2),
  .row_bank_hot (gnt_row_bank_hot_s2),
  .p2_bank_hot  (gnt_p2_bank_hot_s2),
  .mode_wr      (mode_wr_s2),
  .rd_rank      (sch_rd_rank_s2),
  .wr_rank      (sch_wr_rank_s2),
  .rd_any       (sum_rd_any_s1),
  .wr_any       (sum_wr_any_s1),
  .prom_wr      (sum_prom_wr_s1),
  .crit_hold    (u_mode.mode_crit_hold_s1),
  .crit_end     (u_mode.mode_crit_end_s1),
  .wr_done      (u_mode.mode_wr_done_s1),
  .claim_rd     (page_claim_rd_s2),
  .claim_wr     (page_claim_wr_s2),
  .resv_rd      (page_resv_rd_s2),
  .resv_wr      (page_resv_wr_s2),
  .pre_rd       (gnt_pre_rd_s2),
  .pre_wr       (gnt_pre_wr_s2),
  .claim_cut    (u_mode.mode_claim_cut_s2),
  .crit_open    (u_mode.mode_crit_open_s1),
  .ref_hurry    ((ref_urgent && (ref_pb_want || ref_ab_want)) || ref_park)
);
