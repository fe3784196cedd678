// Activation and column accounts of pdc_sched, from its internal signals
`ifndef PDC_GATE_NETLIST

package pdc_sched_acct_pkg;

  // window control, shared by every bound monitor
  int unsigned window_start_count;
  int unsigned window_print_count;
  string window_name = "run";

  function automatic void start();
    window_start_count++;
  endfunction

  function automatic void print(string name);
    window_name = name;
    window_print_count++;
  endfunction

  // Reasons for a cycle in which tRRD and the four-activate window allow an ACT1 and none goes.
  // The first group is decided by the pick of the cycle before, the second by the candidacy one
  // cycle earlier still.
  typedef enum int {
    ACT_SLOT_PART2,
    ACT_SLOT_SEQ,
    ACT_SLOT_PREPB_QUEUE,
    ACT_SLOT_PREPB_IDLE,
    ACT_SLOT_REFRESH,
    ACT_PHASE_EXCEPTION,
    ACT_ROW_KILL,
    ACT_PRE_HOLD,
    ACT_REFRESH_DUE,
    ACT_OTHER_PRE_WINNER,
    ACT_OTHER_RULE,
    ACT_PICK_SPACING,
    ACT_PICK_REFPB,
    ACT_PICK_ALL,
    ACT_PICK_BANK,
    ACT_DROPPED,
    ACT_CND_ROW_OFF,
    ACT_CND_REFPB_HOLD,
    ACT_CND_BG_HOLD,
    ACT_CND_OTHER,
    ACT_CND_ENTRY,
    ACT_CND_ISSUE_BANK,
    ACT_CND_REFRESH_BLOCK,
    ACT_CND_NOT_READY,
    ACT_CND_LAST_HIT_TRAS,
    ACT_CND_OPEN_HITS,
    ACT_CND_OPEN_IDLE,
    ACT_CND_NO_MISS,
    ACT_REASONS
  } act_reason_t;

  // Reasons for a cycle without a read or write command
  typedef enum int {
    COL_PHASE_KILL,
    COL_SEQ,
    COL_AUTO_CAS,
    COL_DIR_CHANGE,
    COL_TCCDS,
    COL_PICK_MASK,
    COL_PICK_GROUP,
    COL_DROPPED,
    COL_OTHER_DIR_ONLY,
    COL_NO_HIT,
    COL_AP_HOLD,
    COL_BLOCKED,
    COL_NOT_READY,
    COL_OTHER,
    COL_REASONS
  } col_reason_t;

  function automatic string act_name(int reason);
    case (reason)
      ACT_SLOT_PART2: return "slot_act2";
      ACT_SLOT_SEQ: return "slot_sequencer";
      ACT_SLOT_PREPB_QUEUE: return "slot_prepb_queue";
      ACT_SLOT_PREPB_IDLE: return "slot_prepb_idle";
      ACT_SLOT_REFRESH: return "slot_refresh";
      ACT_PHASE_EXCEPTION: return "phase_exception";
      ACT_ROW_KILL: return "row_phase_kill";
      ACT_PRE_HOLD: return "prepb_close_hold";
      ACT_REFRESH_DUE: return "other_dir_refresh_due";
      ACT_OTHER_PRE_WINNER: return "other_dir_pre_winner";
      ACT_OTHER_RULE: return "other_dir_rule";
      ACT_PICK_SPACING: return "pick_mask_spacing";
      ACT_PICK_REFPB: return "pick_mask_refpb";
      ACT_PICK_ALL: return "pick_mask_all";
      ACT_PICK_BANK: return "pick_mask_bank";
      ACT_DROPPED: return "dropped";
      ACT_CND_ROW_OFF: return "cand_rows_off";
      ACT_CND_REFPB_HOLD: return "cand_refpb_hold";
      ACT_CND_BG_HOLD: return "cand_bg_alternation";
      ACT_CND_OTHER: return "cand_other";
      ACT_CND_ENTRY: return "cand_entry_mask";
      ACT_CND_ISSUE_BANK: return "cand_issue_bank";
      ACT_CND_REFRESH_BLOCK: return "cand_refresh_block";
      ACT_CND_NOT_READY: return "no_bank_closed_not_ready";
      ACT_CND_LAST_HIT_TRAS: return "no_bank_last_hit_tras";
      ACT_CND_OPEN_HITS: return "no_bank_open_with_hits";
      ACT_CND_OPEN_IDLE: return "no_bank_open_no_hits";
      ACT_CND_NO_MISS: return "no_queued_miss";
      default: return "other";
    endcase
  endfunction

  function automatic string col_name(int reason);
    case (reason)
      COL_PHASE_KILL: return "phase_kill";
      COL_SEQ: return "sequencer_or_all_bank";
      COL_AUTO_CAS: return "auto_cas";
      COL_DIR_CHANGE: return "direction_change";
      COL_TCCDS: return "tccds";
      COL_PICK_MASK: return "pick_mask";
      COL_PICK_GROUP: return "pick_mask_one_group";
      COL_DROPPED: return "dropped";
      COL_OTHER_DIR_ONLY: return "held_by_batch";
      COL_NO_HIT: return "no_hit";
      COL_AP_HOLD: return "last_hit_tras";
      COL_BLOCKED: return "bank_blocked";
      COL_NOT_READY: return "bank_not_ready";
      default: return "other";
    endcase
  endfunction

endpackage

module pdc_sched_acct #(
  parameter int RDQ_DEPTH = 48,
  parameter int WRQ_DEPTH = 32,
  parameter int BANKS = 16
) (
  input logic                  clk,
  input logic                  rst_n,
  input logic [7:0]            t_rrd,
  input logic [7:0]            t_faw,

  // command slots
  input logic                  v0,
  input logic [4:0]            op0,
  input logic                  v1,
  input logic [4:0]            op1,

  // issue stage
  input logic                  iss_act1,
  input logic                  iss_col_data,
  input logic                  row_slot_taken,
  input logic                  mode_wr,
  input logic                  mode_prep,
  input logic                  col_rd_ok,
  input logic                  col_wr_ok,

  // grant choice
  input logic                  seq_any,
  input logic                  new_row_rdq,
  input logic                  new_row_wrq,
  input logic                  new_row_cmd,
  input logic                  new_row_seq,
  input logic                  new_col_rd,
  input logic                  new_col_wr,
  input logic                  new_col_cas,
  input logic                  new_col_seq,
  input logic                  row_hold,
  input logic                  row_kill,
  input logic                  col_kill,
  input logic                  cmd_pre,
  input logic                  ref_cand,
  input logic                  ref_low,
  input logic                  rd_ph1,
  input logic                  wr_ph1,
  input logic                  act_ph1,
  input logic                  act_refpb_mask,
  input logic                  row_mask,

  // picks
  input logic                  rd_row_any,
  input logic                  rd_row_act,
  input logic                  wr_row_any,
  input logic                  wr_row_act,
  input logic                  rd_col_any,
  input logic                  wr_col_any,
  input logic [RDQ_DEPTH-1:0]  rd_act_cand,
  input logic [RDQ_DEPTH-1:0]  rd_row_live,
  input logic [WRQ_DEPTH-1:0]  wr_act_cand,
  input logic [WRQ_DEPTH-1:0]  wr_row_live,
  input logic [RDQ_DEPTH-1:0]  rd_col_cand,
  input logic [WRQ_DEPTH-1:0]  wr_col_cand,
  input logic                  col_bg_vld,
  input logic [1:0]            col_bg,
  input logic [WRQ_DEPTH*4-1:0] wrq_bank,

  // candidacy
  input logic                  row_en,
  input logic [BANKS-1:0]      open,
  input logic [BANKS-1:0]      act_ready,
  input logic [BANKS-1:0]      act_block,
  input logic [BANKS-1:0]      busy_bank,
  input logic [BANKS-1:0]      act_base,
  input logic [BANKS-1:0]      act_ok,
  input logic                  act_hold,
  input logic                  bg_hold,
  input logic [BANKS-1:0]      rd_miss,
  input logic [BANKS-1:0]      wr_miss,
  input logic [BANKS-1:0]      rd_hit,
  input logic [BANKS-1:0]      wr_hit,
  input logic [BANKS-1:0]      rd_ap_hold,
  input logic [BANKS-1:0]      wr_ap_hold,
  input logic [BANKS-1:0]      col_block,
  input logic [BANKS-1:0]      rd_ready,
  input logic [BANKS-1:0]      wr_ready,

  // read entries, for the path of the slowest critical read
  input logic [RDQ_DEPTH-1:0]  rdq_vld,
  input logic [RDQ_DEPTH-1:0]  rdq_crit,
  input logic [RDQ_DEPTH-1:0]  rdq_hit,
  input logic [RDQ_DEPTH*4-1:0] rdq_bank,
  input logic [RDQ_DEPTH-1:0]  rd_issue,
  input logic                  drain
);

  import pdc_sched_acct_pkg::*;

`include "pdc_dfi.vh"

  longint cycle;
  longint act_clock[$];
  int unsigned start_seen;
  int unsigned print_seen;

  longint allowed;
  longint sent;
  longint sent_unallowed;
  longint act_count[ACT_REASONS];
  longint col_cycles;
  longint col_count[COL_REASONS];
  longint col_count_prep[COL_REASONS];

  // Cycles without a column by the number of reads queued. The queue fills only as fast as
  // the ports get their return slots back, and a thin queue leaves rows without hits.
  localparam int LEVEL_BANDS = 4;
  longint col_count_level[LEVEL_BANDS];
  longint level_cycles[LEVEL_BANDS];

  act_reason_t cand_reason_q;
  act_reason_t pick_reason_q;
  col_reason_t col_cand_reason_q;
  col_reason_t col_pick_reason_q;
  logic        prep_q;

  // Path of each read entry from its first cycle in the queue to its last column: cycles in a
  // write batch, as a miss to an open row, as a miss to a closed bank and as a hit. The
  // slowest entry that was critical is kept for the report.
  typedef enum int {
    PATH_WRITE_BATCH,
    PATH_DRAIN,
    PATH_MISS_OPEN,
    PATH_MISS_CLOSED,
    PATH_HIT,
    PATH_STATES
  } path_state_t;

  longint path_born[RDQ_DEPTH];
  longint path_crit[RDQ_DEPTH];
  longint path_count[RDQ_DEPTH][PATH_STATES];
  longint crit_reads;
  longint crit_worst;
  longint crit_worst_born;
  longint crit_worst_crit;
  int     crit_worst_bank;
  longint crit_worst_count[PATH_STATES];

  function automatic string path_name(int state);
    case (state)
      PATH_WRITE_BATCH: return "write_batch";
      PATH_DRAIN: return "drain";
      PATH_MISS_OPEN: return "miss_open_row";
      PATH_MISS_CLOSED: return "miss_closed_bank";
      default: return "hit";
    endcase
  endfunction

  function automatic void path_step();
    for (int e = 0; e < RDQ_DEPTH; e++) begin
      path_state_t state;
      int bank = int'(rdq_bank[e*4 +: 4]);
      if (!rdq_vld[e]) begin
        path_born[e] = -1;
        continue;
      end
      if (path_born[e] < 0) begin
        path_born[e] = cycle;
        path_crit[e] = -1;
        foreach (path_count[e][k]) path_count[e][k] = 0;
      end
      if (rdq_crit[e] && path_crit[e] < 0) path_crit[e] = cycle;
      state = mode_wr ? PATH_WRITE_BATCH : drain ? PATH_DRAIN : rdq_hit[e] ? PATH_HIT :
              open[bank] ? PATH_MISS_OPEN : PATH_MISS_CLOSED;
      path_count[e][state]++;
      if (rd_issue[e] && path_crit[e] >= 0) begin
        crit_reads++;
        if (cycle - path_born[e] > crit_worst) begin
          crit_worst = cycle - path_born[e];
          crit_worst_born = path_born[e];
          crit_worst_crit = path_crit[e] - path_born[e];
          crit_worst_bank = bank;
          foreach (crit_worst_count[k]) crit_worst_count[k] = path_count[e][k];
        end
        path_born[e] = -1;
      end
    end
  endfunction

  function automatic bit act_legal(longint clock);
    if (act_clock.size() > 0 && clock - act_clock[$] < t_rrd) return 0;
    if (act_clock.size() >= 4 && clock - act_clock[act_clock.size()-4] < t_faw) return 0;
    return 1;
  endfunction

  // candidacy of this cycle, for the pick of the next
  function automatic act_reason_t cand_reason();
    logic [BANKS-1:0] miss = rd_miss | wr_miss;
    logic [BANKS-1:0] closed_miss = miss & ~open;
    if (!row_en) return ACT_CND_ROW_OFF;
    if ((closed_miss & act_base) != 0) begin
      if (act_hold) return ACT_CND_REFPB_HOLD;
      if ((closed_miss & act_ok) == 0 && bg_hold) return ACT_CND_BG_HOLD;
      if ((closed_miss & act_ok) == 0) return ACT_CND_OTHER;
      return ACT_CND_ENTRY;
    end
    if ((closed_miss & act_ready & ~act_block & busy_bank) != 0) return ACT_CND_ISSUE_BANK;
    if ((closed_miss & act_ready & act_block) != 0) return ACT_CND_REFRESH_BLOCK;
    if ((closed_miss & ~act_ready) != 0) return ACT_CND_NOT_READY;
    if ((miss & open & ((rd_hit & rd_ap_hold) | (wr_hit & wr_ap_hold))) != 0)
      return ACT_CND_LAST_HIT_TRAS;
    if ((miss & open & (rd_hit | wr_hit)) != 0) return ACT_CND_OPEN_HITS;
    if ((miss & open) != 0) return ACT_CND_OPEN_IDLE;
    return ACT_CND_NO_MISS;
  endfunction

  // pick of this cycle, for the row slot of the next
  function automatic act_reason_t pick_reason();
    bit base_act = mode_wr ? (wr_row_any && wr_row_act) : (rd_row_any && rd_row_act);
    bit other_act = mode_wr ? (rd_row_any && rd_row_act) : (wr_row_any && wr_row_act);
    bit other_pre = mode_wr ? (rd_row_any && !rd_row_act) : (wr_row_any && !wr_row_act);
    bit other_live_act = mode_wr ? ((rd_row_live & rd_act_cand) != 0) :
                                   ((wr_row_live & wr_act_cand) != 0);
    bit queue_act = (new_row_rdq && rd_row_act) || (new_row_wrq && wr_row_act);
    if (row_slot_taken) return ACT_SLOT_PART2;
    if (seq_any) return ACT_SLOT_SEQ;
    if (row_kill && queue_act) return ACT_PHASE_EXCEPTION;
    if (row_kill) return ACT_ROW_KILL;
    if (new_row_rdq || new_row_wrq) return queue_act ? ACT_OTHER_RULE : ACT_SLOT_PREPB_QUEUE;
    if (new_row_cmd) return (cmd_pre && !ref_cand) ? ACT_SLOT_PREPB_IDLE : ACT_SLOT_REFRESH;
    if (row_hold) return ACT_PRE_HOLD;
    if (other_act && !ref_low) return ACT_REFRESH_DUE;
    if (other_act || base_act) return ACT_OTHER_RULE;
    if (other_pre && other_live_act) return ACT_OTHER_PRE_WINNER;
    if (rd_act_cand != 0 || wr_act_cand != 0) begin
      if (row_mask) return ACT_PICK_ALL;
      if (act_refpb_mask) return ACT_PICK_REFPB;
      if (!act_ph1) return ACT_PICK_SPACING;
      return ACT_PICK_BANK;
    end
    return cand_reason_q;
  endfunction

  function automatic col_reason_t col_cand_reason();
    logic [BANKS-1:0] hit = mode_wr ? wr_hit : rd_hit;
    logic [BANKS-1:0] other = mode_wr ? rd_hit : wr_hit;
    logic [BANKS-1:0] ready = mode_wr ? wr_ready : rd_ready;
    logic [BANKS-1:0] ap_hold = mode_wr ? wr_ap_hold : rd_ap_hold;
    hit = hit & open;
    if (hit == 0) return ((other & open) != 0) ? COL_OTHER_DIR_ONLY : COL_NO_HIT;
    if ((hit & ready & ~col_block & ~ap_hold) != 0) return COL_OTHER;
    if ((hit & ready & ~col_block) != 0) return COL_AP_HOLD;
    if ((hit & ready) != 0) return COL_BLOCKED;
    return COL_NOT_READY;
  endfunction

  // every column candidate of the current direction is in the bank group of the column in the
  // issue stage, which tCCD_L keeps out
  function automatic bit one_group();
    if (!col_bg_vld) return 0;
    if (mode_wr) begin
      for (int e = 0; e < WRQ_DEPTH; e++)
        if (wr_col_cand[e] && wrq_bank[e*4+2 +: 2] != col_bg) return 0;
    end else begin
      for (int e = 0; e < RDQ_DEPTH; e++)
        if (rd_col_cand[e] && rdq_bank[e*4+2 +: 2] != col_bg) return 0;
    end
    return 1;
  endfunction

  function automatic int level_band();
    int queued = $countones(rdq_vld);
    return (queued < 16) ? 0 : (queued < 32) ? 1 : (queued < 44) ? 2 : 3;
  endfunction

  function automatic string level_name(int band);
    case (band)
      0: return "below_16";
      1: return "16_to_31";
      2: return "32_to_43";
      default: return "from_44";
    endcase
  endfunction

  function automatic col_reason_t col_pick_reason();
    bit live = mode_wr ? wr_col_any : rd_col_any;
    bit cand = mode_wr ? (wr_col_cand != 0) : (rd_col_cand != 0);
    if (col_kill && (new_col_rd || new_col_wr)) return COL_PHASE_KILL;
    if (new_col_cas) return COL_AUTO_CAS;
    if (new_col_seq || seq_any) return COL_SEQ;
    if (new_col_rd || new_col_wr) return COL_OTHER;
    if (mode_wr ? !col_wr_ok : !col_rd_ok) return COL_DIR_CHANGE;
    if (live && (mode_wr ? !wr_ph1 : !rd_ph1)) return COL_TCCDS;
    if (cand && !live) return one_group() ? COL_PICK_GROUP : COL_PICK_MASK;
    if (cand) return COL_OTHER;
    return col_cand_reason_q;
  endfunction

  function automatic void clear();
    allowed = 0;
    sent = 0;
    sent_unallowed = 0;
    col_cycles = 0;
    foreach (act_count[r]) act_count[r] = 0;
    crit_reads = 0;
    crit_worst = 0;
    crit_worst_born = 0;
    crit_worst_crit = 0;
    crit_worst_bank = 0;
    foreach (crit_worst_count[k]) crit_worst_count[k] = 0;
    foreach (col_count[r]) begin
      col_count[r] = 0;
      col_count_prep[r] = 0;
    end
    foreach (col_count_level[b]) begin
      col_count_level[b] = 0;
      level_cycles[b] = 0;
    end
  endfunction

  function automatic void report(string name);
    string line;
    longint held = 0;
    foreach (act_count[r]) held += act_count[r];
    $display("PERF act_account %s %m cycles_allowed %0d act1_sent %0d held %0d sent_unallowed %0d",
             name, allowed, sent, held, sent_unallowed);
    line = $sformatf("PERF act_account %s %m", name);
    foreach (act_count[r]) if (act_count[r] != 0) line = {line, $sformatf(" %s %0d", act_name(r), act_count[r])};
    $display("%s", line);
    line = $sformatf("PERF col_account %s %m cycles_without_column %0d", name, col_cycles);
    foreach (col_count[r]) if (col_count[r] != 0) line = {line, $sformatf(" %s %0d", col_name(r), col_count[r])};
    $display("%s", line);
    line = $sformatf("PERF col_account %s %m of_which_last_part_of_batch", name);
    foreach (col_count_prep[r])
      if (col_count_prep[r] != 0) line = {line, $sformatf(" %s %0d", col_name(r), col_count_prep[r])};
    $display("%s", line);
    line = $sformatf("PERF col_account %s %m by_reads_queued", name);
    foreach (col_count_level[b])
      line = {line, $sformatf(" %s %0d of %0d", level_name(b), col_count_level[b], level_cycles[b])};
    $display("%s", line);
    if (crit_reads != 0) begin
      line = $sformatf("PERF crit_path %s %m reads %0d worst %0d queued_at %0d", name,
                       crit_reads, crit_worst, crit_worst_born);
      line = {line, $sformatf(" critical_after %0d bank %0d", crit_worst_crit, crit_worst_bank)};
      foreach (crit_worst_count[k])
        line = {line, $sformatf(" %s %0d", path_name(k), crit_worst_count[k])};
      $display("%s", line);
    end
  endfunction

  initial clear();

  always @(posedge clk) begin
    if (!rst_n) begin
      cycle = 0;
      act_clock.delete();
      foreach (path_born[e]) path_born[e] = -1;
      cand_reason_q <= ACT_CND_NO_MISS;
      pick_reason_q <= ACT_CND_NO_MISS;
      col_cand_reason_q <= COL_NO_HIT;
      col_pick_reason_q <= COL_NO_HIT;
      prep_q <= 1'b0;
    end else begin
      bit act0, act1, column, legal;
      col_reason_t reason;
      act0 = v0 && op0 == PDC_OP_ACT1;
      act1 = v1 && op1 == PDC_OP_ACT1;
      column = (v0 && (op0 == PDC_OP_RD || op0 == PDC_OP_WR || op0 == PDC_OP_MWR)) ||
               (v1 && (op1 == PDC_OP_RD || op1 == PDC_OP_WR || op1 == PDC_OP_MWR));
      legal = act_legal(2 * cycle) || act_legal(2 * cycle + 1);

      if (start_seen != window_start_count) begin
        start_seen = window_start_count;
        clear();
      end

      // this cycle's slots against the pick of the last cycle
      if (act0 || act1) begin
        sent++;
        if (!legal) sent_unallowed++;
      end else if (legal) begin
        allowed++;
        act_count[iss_act1 ? ACT_DROPPED : pick_reason_q]++;
      end
      if (legal && (act0 || act1)) allowed++;
      level_cycles[level_band()]++;
      if (!column) begin
        reason = iss_col_data ? COL_DROPPED : col_pick_reason_q;
        col_cycles++;
        col_count[reason]++;
        col_count_level[level_band()]++;
        if (prep_q) col_count_prep[reason]++;
      end

      path_step();

      if (act0) act_clock.push_back(2 * cycle);
      if (act1) act_clock.push_back(2 * cycle + 1);
      while (act_clock.size() > 4) void'(act_clock.pop_front());

      pick_reason_q <= pick_reason();
      cand_reason_q <= cand_reason();
      col_pick_reason_q <= col_pick_reason();
      col_cand_reason_q <= col_cand_reason();
      prep_q <= mode_prep;
      cycle++;

      if (print_seen != window_print_count) begin
        print_seen = window_print_count;
        report(window_name);
      end
    end
  end

  // The channel bench never opens a window, so its run is reported at the end.
  final begin
    if (window_print_count == 0 && (allowed != 0 || col_cycles != 0)) report("run");
  end

endmodule

bind pdc_sched pdc_sched_acct #(
  .RDQ_DEPTH(RDQ_DEPTH),
  .WRQ_DEPTH(WRQ_DEPTH),
  .BANKS    (PDC_NUM_BANKS)
) u_pdc_sched_acct (
  .clk             (clk),
  .rst_n           (rst_n),
  .t_rrd           (tim[PDC_TV_TRRD_MSB:PDC_TV_TRRD_LSB]),
  .t_faw           (tim[PDC_TV_TFAW_MSB:PDC_TV_TFAW_LSB]),
  .v0              (sch_cmd_valid_ph0),
  .op0             (sch_cmd_op_ph0),
  .v1              (sch_cmd_valid_ph1),
  .op1             (sch_cmd_op_ph1),
  .iss_act1        (msk_act1_s2),
  .iss_col_data    (gnt_col_data_s2),
  .row_slot_taken  (msk_row_slot_s2),
  .mode_wr         (mode_wr_s2),
  .mode_prep       (mode_prep_s2),
  .col_rd_ok       (u_grant.gnt_col_rd_ok_s2),
  .col_wr_ok       (u_grant.gnt_col_wr_ok_s2),
  .seq_any         (u_grant.gnt_seq_any_s1),
  .new_row_rdq     (gnt_new_row_rdq_s1),
  .new_row_wrq     (gnt_new_row_wrq_s1),
  .new_row_cmd     (gnt_new_row_cmd_s1),
  .new_row_seq     (gnt_new_row_seq_s1),
  .new_col_rd      (gnt_new_col_rd_s1),
  .new_col_wr      (gnt_new_col_wr_s1),
  .new_col_cas     (gnt_new_col_cas_s1),
  .new_col_seq     (gnt_new_col_seq_s1),
  .row_hold        (u_grant.gnt_row_hold_s1),
  .row_kill        (phs_row_kill_s1),
  .col_kill        (phs_col_kill_s1),
  .cmd_pre         (gnt_cmd_op_s1 == PDC_OP_PREPB),
  .ref_cand        (page_ref_cand_s1),
  .ref_low         (u_grant.gnt_ref_low_s1),
  .rd_ph1          (phs_rd_ph1_s1),
  .wr_ph1          (phs_wr_ph1_s1),
  .act_ph1         (phs_act_ph1_s1),
  .act_refpb_mask  (msk_act_s2),
  .row_mask        (msk_all_s2 || !page_traffic_en_s1),
  .rd_row_any      (pck_rd_row_any_s1),
  .rd_row_act      (pck_rd_row_act_s1),
  .wr_row_any      (pck_wr_row_any_s1),
  .wr_row_act      (pck_wr_row_act_s1),
  .rd_col_any      (pck_rd_col_any_s1),
  .wr_col_any      (pck_wr_col_any_s1),
  .rd_act_cand     (u_pick_rd.act_cand_s1),
  .rd_row_live     (u_pick_rd.row_live_s1),
  .wr_act_cand     (u_pick_wr.act_cand_s1),
  .wr_row_live     (u_pick_wr.row_live_s1),
  .rd_col_cand     (u_pick_rd.col_cand_s1),
  .wr_col_cand     (u_pick_wr.col_cand_s1),
  .col_bg_vld      (msk_col_data_s2),
  .col_bg          (gnt_col_bank_s2[PDC_BANK_W-1 -: PDC_BG_W]),
  .wrq_bank        (wrq_bank),
  .row_en          (cnd_row_en_s0),
  .open            (bt_open),
  .act_ready       (bt_act_cnd),
  .act_block       (page_act_block_s1),
  .busy_bank       (msk_busy_bank_s2),
  .act_base        (cnd_act_base_s0),
  .act_ok          (cnd_act_ok_s0),
  .act_hold        (cnd_act_hold_s0),
  .bg_hold         (cnd_bg_pref_s0),
  .rd_miss         (sum_rd_miss_s1),
  .wr_miss         (sum_wr_miss_s1),
  .rd_hit          (sum_rd_hit_s1),
  .wr_hit          (sum_wr_hit_s1),
  .rd_ap_hold      (cnd_rd_ap_hold_s0),
  .wr_ap_hold      (cnd_wr_ap_hold_s0),
  .col_block       (cnd_col_block_s0),
  .rd_ready        (bt_rd_cnd),
  .wr_ready        (bt_wr_cnd),
  .rdq_vld         (rdq_vld),
  .rdq_crit        (rdq_crit),
  .rdq_hit         (rdq_hit),
  .rdq_bank        (rdq_bank),
  .rd_issue        (sch_rd_issue),
  .drain           (mode_drain_s2)
);

`endif
