`include "pdc_widths.vh"

// Command scheduler of one channel
//
// Commands take three cycles from queue state to the PHY. Candidacy registers, per entry, whether
// it could send a column or row command two cycles later. The pick ranks those candidates with
// refresh and the sequencer and registers at most one row and one column grant with its bank.
// The issue stage muxes the entry fields, places both commands in their phases and loads the
// timers. Every stage masks what the grant in the issue stage is about to change, so a stale
// view only ever holds a command back. An entry of two granules sends two column commands, and
// between them it is pending: its second column ranks first, its row is protected and nothing
// that changes direction or ownership is granted.
module pdc_sched #(
  parameter integer RDQ_DEPTH = 48,
  parameter integer WRQ_DEPTH = 32
) (
  input  wire                                    clk,
  input  wire                                    rst_n,
  input  wire [`PDC_CFG_W-1:0]                   cfg,
  input  wire [`PDC_TV_W-1:0]                    tim,

  // channel state
  input  wire                                    ch_init_done,
  input  wire                                    own_traffic,
  input  wire                                    own_refresh,
  input  wire                                    gseq_clk_chg,
  input  wire                                    dfi_inflight,
  input  wire                                    pwr_clk_stop,
  input  wire                                    dram_reset_n,

  // read queue
  input  wire [RDQ_DEPTH-1:0]                    rdq_vld,
  input  wire [RDQ_DEPTH-1:0]                    rdq_dep_clr,
  input  wire [RDQ_DEPTH*`PDC_BANK_W-1:0]        rdq_bank,
  input  wire [RDQ_DEPTH*`PDC_ROW_W-1:0]         rdq_row,
  input  wire [RDQ_DEPTH*`PDC_LINE_COL_W-1:0]    rdq_line,
  input  wire [RDQ_DEPTH*`PDC_GMASK_W-1:0]       rdq_gmask,
  input  wire [RDQ_DEPTH*`PDC_LINE_GRANS*(`PDC_TAG_W-1)-1:0] rdq_tag,
  input  wire [RDQ_DEPTH-1:0]                    rdq_hit,
  input  wire [RDQ_DEPTH-1:0]                    rdq_crit,
  input  wire [RDQ_DEPTH-1:0]                    rdq_prom,
  input  wire [RDQ_DEPTH*`PDC_URG_W-1:0]         rdq_urg,
  input  wire [RDQ_DEPTH*RDQ_DEPTH-1:0]          rdq_older,
  input  wire [$clog2(RDQ_DEPTH+1)-1:0]          rdq_count,

  // write queue
  input  wire [WRQ_DEPTH-1:0]                    wrq_vld,
  input  wire [WRQ_DEPTH-1:0]                    wrq_dep_clr,
  input  wire [WRQ_DEPTH*`PDC_BANK_W-1:0]        wrq_bank,
  input  wire [WRQ_DEPTH*`PDC_ROW_W-1:0]         wrq_row,
  input  wire [WRQ_DEPTH*`PDC_LINE_COL_W-1:0]    wrq_line,
  input  wire [WRQ_DEPTH*`PDC_GMASK_W-1:0]       wrq_gmask,
  input  wire [WRQ_DEPTH-1:0]                    wrq_hit,
  input  wire [WRQ_DEPTH-1:0]                    wrq_prom,
  input  wire [WRQ_DEPTH*`PDC_URG_W-1:0]         wrq_urg,
  input  wire [WRQ_DEPTH*WRQ_DEPTH-1:0]          wrq_older,
  input  wire [$clog2(WRQ_DEPTH+1)-1:0]          wrq_count,
  input  wire [WRQ_DEPTH*`PDC_LINE_GRANS-1:0]    wrq_full,
  input  wire [WRQ_DEPTH-1:0]                    wrq_flush,

  // issue report to the queues
  output wire [RDQ_DEPTH-1:0]                    sch_rd_issue,
  output wire [WRQ_DEPTH-1:0]                    sch_wr_issue,
  output wire                                    sch_act_valid,
  output wire [`PDC_BANK_W-1:0]                  sch_act_bank,
  output wire [`PDC_ROW_W-1:0]                   sch_act_row,
  output wire                                    sch_pre_valid,
  output wire [`PDC_BANK_W-1:0]                  sch_pre_bank,
  output wire                                    sch_pre_all,

  // command slots to pdc_dfi_if
  output wire                                    sch_cmd_valid_ph0,
  output wire [`PDC_OP_W-1:0]                    sch_cmd_op_ph0,
  output wire [`PDC_BANK_W-1:0]                  sch_cmd_bank_ph0,
  output wire [`PDC_ROW_W-1:0]                   sch_cmd_row_ph0,
  output wire [`PDC_COL_W-1:0]                   sch_cmd_col_ph0,
  output wire                                    sch_cmd_ap_ph0,
  output wire [`PDC_TAG_W-1:0]                   sch_cmd_tag_ph0,
  output wire [`PDC_WIDX_W-1:0]                  sch_cmd_widx_ph0,
  output wire                                    sch_cmd_valid_ph1,
  output wire [`PDC_OP_W-1:0]                    sch_cmd_op_ph1,
  output wire [`PDC_BANK_W-1:0]                  sch_cmd_bank_ph1,
  output wire [`PDC_ROW_W-1:0]                   sch_cmd_row_ph1,
  output wire [`PDC_COL_W-1:0]                   sch_cmd_col_ph1,
  output wire                                    sch_cmd_ap_ph1,
  output wire [`PDC_TAG_W-1:0]                   sch_cmd_tag_ph1,
  output wire [`PDC_WIDX_W-1:0]                  sch_cmd_widx_ph1,

  // sequencer port
  input  wire                                    seq_cmd_valid,
  input  wire [`PDC_OP_W-1:0]                    seq_cmd_op,
  input  wire [`PDC_BANK_W-1:0]                  seq_cmd_bank,
  input  wire [`PDC_ROW_W-1:0]                   seq_cmd_arg,
  input  wire                                    seq_cmd_ap,
  input  wire [`PDC_TAG_W-1:0]                   seq_cmd_tag,
  output wire                                    seq_cmd_ready,

  // refresh and temperature
  input  wire                                    ch_mr4_valid,
  input  wire [`PDC_MR4_CODE_W-1:0]              ch_mr4_code,
  input  wire                                    ref_hurry,
  output wire                                    ref_seq_ok,
  output wire                                    ref_due,
  output wire                                    ref_list_room,
  output wire                                    ref_overflow,
  output wire                                    mr4_alarm,

  // state for the power manager
  output reg                                     sched_idle,
  output wire                                    sch_pipe_busy,
  output wire [1:0]                              sch_pwr_state,
  output wire                                    sch_wck_on,
  output wire                                    sch_banks_idle,

  // commands dropped at issue since reset, saturating
  output wire [`PDC_DROP_CNT_W-1:0]              sch_drop_total
);

`include "pdc_params.vh"
`include "pdc_dfi.vh"
`include "pdc_regmap.vh"
`include "pdc_sched_kinds.vh"

  localparam integer BANKS  = PDC_NUM_BANKS;
  localparam integer GROUPS = 1 << PDC_BG_W;
  localparam integer OPS    = 1 << PDC_OP_W;
  localparam integer REF_DEBT_W = 11;

  localparam integer DROP_TOTAL_W = 16;

  //--------------------------------------------------------------------------------------------
  // Timing engine and refresh
  //--------------------------------------------------------------------------------------------

  // While the DRAM reset pin is low the device closes every bank and stops WCK. We register the
  // pin and hold the engine in that state, and show it to the queues and open-row tables as a
  // precharge-all, so no row hit survives the reset.
  reg sch_device_reset_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_device_reset_s1 <= 1'b0;
    end else begin
      sch_device_reset_s1 <= !dram_reset_n;
    end
  end

  wire [BANKS-1:0]  bt_pre_rdy_ph0;
  wire [BANKS-1:0]  bt_pre_rdy;
  wire [BANKS-1:0]  bt_ref_rdy_ph0;
  wire [BANKS-1:0]  bt_ref_rdy;
  wire [BANKS-1:0]  bt_act_cnd_ph0;
  wire [BANKS-1:0]  bt_act_cnd;
  wire [BANKS-1:0]  bt_pre_cnd_ph0;
  wire [BANKS-1:0]  bt_pre_cnd;
  wire [BANKS-1:0]  bt_rd_cnd_ph0;
  wire [BANKS-1:0]  bt_rd_cnd;
  wire [BANKS-1:0]  bt_wr_cnd_ph0;
  wire [BANKS-1:0]  bt_wr_cnd;
  wire [BANKS-1:0]  bt_mwr_cnd_ph0;
  wire [BANKS-1:0]  bt_mwr_cnd;
  wire              bt_wck_cnd_ph0;
  wire              bt_wck_cnd;
  wire [BANKS-1:0]  bt_rdap_cnd_ph0;
  wire [BANKS-1:0]  bt_rdap_cnd;
  wire [BANKS-1:0]  bt_wrap_cnd_ph0;
  wire [BANKS-1:0]  bt_wrap_cnd;
  wire [BANKS-1:0]  bt_rdap_two_cnd_ph0;
  wire [BANKS-1:0]  bt_rdap_two_cnd;
  wire [BANKS-1:0]  bt_wrap_two_cnd_ph0;
  wire [BANKS-1:0]  bt_wrap_two_cnd;
  wire [BANKS-1:0]  bt_act_ph0;
  wire [BANKS-1:0]  bt_act_ph1;
  wire [BANKS-1:0]  bt_pre_ph0;
  wire [BANKS-1:0]  bt_pre_ph1;
  wire [BANKS-1:0]  bt_ref_ph0;
  wire [BANKS-1:0]  bt_ref_ph1;
  wire [BANKS-1:0]  bt_rd_ph0;
  wire [BANKS-1:0]  bt_rd_ph1;
  wire [BANKS-1:0]  bt_wr_ph0;
  wire [BANKS-1:0]  bt_wr_ph1;
  wire [BANKS-1:0]  bt_mwr_ph0;
  wire [BANKS-1:0]  bt_mwr_ph1;
  wire [BANKS-1:0]  bt_rdap_ph0;
  wire [BANKS-1:0]  bt_rdap_ph1;
  wire [BANKS-1:0]  bt_wrap_ph0;
  wire [BANKS-1:0]  bt_wrap_ph1;
  wire [OPS-1:0]    bt_op_rdy_ph0;
  wire [OPS-1:0]    bt_op_rdy;
  wire [OPS-1:0]    bt_op_ph0;
  wire [OPS-1:0]    bt_op_ph1;
  wire              bt_zql_rdy_ph0;
  wire              bt_zql_rdy;
  wire              bt_zql_ph0;
  wire              bt_zql_ph1;
  wire              bt_wck_on;
  wire              bt_wck_ph0;
  wire              bt_wck_ph1;
  wire [BANKS-1:0]  bt_open;
  wire              bt_banks_idle;
  wire [1:0]        bt_pwr_state;

  // granted commands of the issue stage by phase, for the timer loads
  wire                  iss_grant_valid_ph0;
  wire                  iss_grant_go_ph0;
  wire [PDC_OP_W-1:0]   iss_grant_op_ph0;
  wire [PDC_BANK_W-1:0] iss_grant_bank_ph0;
  wire [PDC_ROW_W-1:0]  iss_grant_row_ph0;
  wire                  iss_grant_ap_ph0;
  wire                  iss_grant_pair_ph0;
  wire                  iss_grant_valid_ph1;
  wire                  iss_grant_go_ph1;
  wire [PDC_OP_W-1:0]   iss_grant_op_ph1;
  wire [PDC_BANK_W-1:0] iss_grant_bank_ph1;
  wire [PDC_ROW_W-1:0]  iss_grant_row_ph1;
  wire                  iss_grant_ap_ph1;
  wire                  iss_grant_pair_ph1;

  pdc_bank_timing u_bank_timing (
    .clk          (clk),
    .rst_n        (rst_n),
    .tim          (tim),
    .pwr_clk_stop (pwr_clk_stop),
    .device_reset (sch_device_reset_s1),
    .cmd_valid_ph0 (iss_grant_valid_ph0),
    .cmd_go_ph0    (iss_grant_go_ph0),
    .cmd_op_ph0    (iss_grant_op_ph0),
    .cmd_bank_ph0  (iss_grant_bank_ph0),
    .cmd_row_ph0   (iss_grant_row_ph0),
    .cmd_ap_ph0    (iss_grant_ap_ph0),
    .cmd_pair_ph0  (iss_grant_pair_ph0),
    .cmd_valid_ph1 (iss_grant_valid_ph1),
    .cmd_go_ph1    (iss_grant_go_ph1),
    .cmd_op_ph1    (iss_grant_op_ph1),
    .cmd_bank_ph1  (iss_grant_bank_ph1),
    .cmd_row_ph1   (iss_grant_row_ph1),
    .cmd_ap_ph1    (iss_grant_ap_ph1),
    .cmd_pair_ph1  (iss_grant_pair_ph1),
    .bt_pre_rdy_ph0(bt_pre_rdy_ph0),
    .bt_pre_rdy    (bt_pre_rdy),
    .bt_ref_rdy_ph0(bt_ref_rdy_ph0),
    .bt_ref_rdy    (bt_ref_rdy),
    .bt_act_cnd_ph0(bt_act_cnd_ph0),
    .bt_act_cnd    (bt_act_cnd),
    .bt_pre_cnd_ph0(bt_pre_cnd_ph0),
    .bt_pre_cnd    (bt_pre_cnd),
    .bt_rd_cnd_ph0 (bt_rd_cnd_ph0),
    .bt_rd_cnd     (bt_rd_cnd),
    .bt_wr_cnd_ph0 (bt_wr_cnd_ph0),
    .bt_wr_cnd     (bt_wr_cnd),
    .bt_mwr_cnd_ph0(bt_mwr_cnd_ph0),
    .bt_mwr_cnd    (bt_mwr_cnd),
    .bt_wck_cnd_ph0(bt_wck_cnd_ph0),
    .bt_wck_cnd    (bt_wck_cnd),
    .bt_rdap_cnd_ph0(bt_rdap_cnd_ph0),
    .bt_rdap_cnd   (bt_rdap_cnd),
    .bt_wrap_cnd_ph0(bt_wrap_cnd_ph0),
    .bt_wrap_cnd   (bt_wrap_cnd),
    .bt_rdap_two_cnd_ph0(bt_rdap_two_cnd_ph0),
    .bt_rdap_two_cnd    (bt_rdap_two_cnd),
    .bt_wrap_two_cnd_ph0(bt_wrap_two_cnd_ph0),
    .bt_wrap_two_cnd    (bt_wrap_two_cnd),
    .bt_act_ph0   (bt_act_ph0),
    .bt_act_ph1   (bt_act_ph1),
    .bt_pre_ph0   (bt_pre_ph0),
    .bt_pre_ph1   (bt_pre_ph1),
    .bt_ref_ph0   (bt_ref_ph0),
    .bt_ref_ph1   (bt_ref_ph1),
    .bt_rd_ph0    (bt_rd_ph0),
    .bt_rd_ph1    (bt_rd_ph1),
    .bt_wr_ph0    (bt_wr_ph0),
    .bt_wr_ph1    (bt_wr_ph1),
    .bt_mwr_ph0   (bt_mwr_ph0),
    .bt_mwr_ph1   (bt_mwr_ph1),
    .bt_rdap_ph0  (bt_rdap_ph0),
    .bt_rdap_ph1  (bt_rdap_ph1),
    .bt_wrap_ph0  (bt_wrap_ph0),
    .bt_wrap_ph1  (bt_wrap_ph1),
    .bt_op_rdy_ph0(bt_op_rdy_ph0),
    .bt_op_rdy    (bt_op_rdy),
    .bt_op_ph0    (bt_op_ph0),
    .bt_op_ph1    (bt_op_ph1),
    .bt_zql_rdy_ph0(bt_zql_rdy_ph0),
    .bt_zql_rdy   (bt_zql_rdy),
    .bt_zql_ph0   (bt_zql_ph0),
    .bt_zql_ph1   (bt_zql_ph1),
    .bt_wck_on    (bt_wck_on),
    .bt_wck_ph0   (bt_wck_ph0),
    .bt_wck_ph1   (bt_wck_ph1),
    .bt_open      (bt_open),
    .bt_banks_idle(bt_banks_idle),
    .bt_pwr_state (bt_pwr_state)
  );

  assign sch_pwr_state  = bt_pwr_state;
  assign sch_wck_on     = bt_wck_on;
  assign sch_banks_idle = bt_banks_idle;

  wire                        ref_pb_want;
  wire                        ref_ab_want;
  wire [PDC_BANK_W-1:0]       ref_bank;
  wire                        ref_pair;
  wire                        ref_urgent;
  wire                        ref_park;
  wire                        ref_positive;
  wire signed [REF_DEBT_W-1:0] ref_debt;
  wire                        iss_ref_pb_done_s2;
  wire                        iss_ref_ab_done_s2;
  reg                         iss_ref_pb_done_s3;
  reg  [PDC_BANK_W-1:0]       iss_ref_pb_bank_s3;
  reg                         iss_ref_ab_done_s3;
  reg                         iss_mr4_s3;

  // Traffic is stopped but refresh runs only while a global sequence waits for room.
  wire                        ref_seq_wait = own_refresh && !own_traffic;

  // queued hits and misses per bank, from the queue summaries below
  wire [BANKS-1:0]            ref_bank_hit;
  wire [BANKS-1:0]            ref_bank_miss;

  pdc_refresh u_refresh (
    .clk         (clk),
    .rst_n       (rst_n),
    .cfg         (cfg),
    .tim         (tim),
    .ch_init_done(ch_init_done),
    .pwr_state   (bt_pwr_state),
    .ref_hurry   (ref_hurry),
    .ref_seq_wait(ref_seq_wait),
    .ref_clk_chg (gseq_clk_chg),
    .ref_mr4_issue(iss_mr4_s3),
    .ch_mr4_valid(ch_mr4_valid),
    .ch_mr4_code (ch_mr4_code),
    .ref_open    (bt_open),
    .ref_hit     (ref_bank_hit),
    .ref_miss    (ref_bank_miss),
    .ref_pb_done (iss_ref_pb_done_s3),
    .ref_pb_issue(iss_ref_pb_done_s2),
    .ref_pb_bank (iss_ref_pb_bank_s3),
    .ref_ab_issue(iss_ref_ab_done_s2),
    .ref_ab_done (iss_ref_ab_done_s3),
    .ref_pb_want (ref_pb_want),
    .ref_ab_want (ref_ab_want),
    .ref_bank    (ref_bank),
    .ref_pair    (ref_pair),
    .ref_urgent  (ref_urgent),
    .ref_park    (ref_park),
    .ref_positive(ref_positive),
    .ref_list_room(ref_list_room),
    .ref_seq_ok  (ref_seq_ok),
    .ref_due     (ref_due),
    .ref_overflow(ref_overflow),
    .mr4_alarm   (mr4_alarm),
    .ref_debt    (ref_debt)
  );

  wire unused_debt = ^ref_debt;

  //--------------------------------------------------------------------------------------------
  // Queue summaries and read/write mode
  //--------------------------------------------------------------------------------------------

  // entries between their column commands, see below
  wire [RDQ_DEPTH-1:0]                    sch_rd_two_s0;
  wire [RDQ_DEPTH-1:0]                    sch_rd_gran_s0;
  wire [RDQ_DEPTH-1:0]                    sch_rd_pend_s0;
  wire [RDQ_DEPTH*(PDC_TAG_W-1)-1:0]      sch_rd_tag_now_s0;
  wire [WRQ_DEPTH-1:0]                    sch_wr_two_s0;
  wire [WRQ_DEPTH-1:0]                    sch_wr_gran_s0;
  wire [WRQ_DEPTH-1:0]                    sch_wr_pend_s0;
  wire [WRQ_DEPTH-1:0]                    sch_wr_full_now_s0;
  wire [WRQ_DEPTH-1:0]                    sch_wr_full_next_s0;
  reg  [RDQ_DEPTH-1:0]                    sch_rd_two_q;
  reg  [WRQ_DEPTH-1:0]                    sch_wr_two_q;
  wire [BANKS-1:0]                        pend_bank_s1;
  wire [BANKS-1:0]                        pend_block_s0;
  wire                                    pend_any_s1;
  wire [BANKS-1:0]                        mode_act_rdy_s1;
  wire                                    sch_col_wait_s2;
  wire [BANKS-1:0]                        pend_close_s1;

  wire [BANKS-1:0]     sum_col_hit_s1;
  wire [BANKS-1:0]     sum_rd_hit_s1;
  wire [BANKS-1:0]     sum_wr_hit_s1;
  wire [BANKS-1:0]     sum_rd_miss_s1;
  wire [BANKS-1:0]     sum_wr_miss_s1;
  wire [BANKS-1:0]     sum_hit_multi_s1;
  wire [BANKS-1:0]     sum_hit_three_s1;
  wire [BANKS-1:0]     sum_forced_rd_s1;
  wire [BANKS-1:0]     sum_forced_wr_s1;
  wire [BANKS-1:0]     sum_crit_hit_s1;
  wire                 sum_rd_any_s1;
  wire                 sum_wr_any_s1;
  wire                 sum_crit_wait_s1;
  wire                 sum_prom_rd_s1;
  wire                 sum_prom_wr_s1;
  wire                 sum_flush_s1;
  wire                 mode_wr_s2;
  wire                 mode_prep_s2;
  wire                 mode_switch_s1;
  wire                 mode_drain_s2;
  wire                 mode_wr_stall_s2;
  wire                 mode_closing_s2;
  wire [BANKS-1:0]     cnd_row_held_s0;
  wire [2:0]           gnt_col_kind_s2;
  wire [RDQ_DEPTH-1:0] gnt_col_rd_s2;
  wire [WRQ_DEPTH-1:0] gnt_col_wr_s2;
  wire                 iss_col_go_s2;

  // Oldest promoted entry of each queue, one cycle old. Its forced close is held by no younger
  // promoted hit. An entry that left meanwhile is masked by its valid bit in the summary.
  wire [RDQ_DEPTH-1:0] sch_rd_prom_s0 = rdq_vld & rdq_dep_clr & rdq_prom;
  wire [WRQ_DEPTH-1:0] sch_wr_prom_s0 = wrq_vld & wrq_dep_clr & wrq_prom;
  reg  [RDQ_DEPTH-1:0] sch_rd_first_s1;
  reg  [WRQ_DEPTH-1:0] sch_wr_first_s1;

  integer first;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_rd_first_s1 <= {RDQ_DEPTH{1'b0}};
      sch_wr_first_s1 <= {WRQ_DEPTH{1'b0}};
    end else begin
      for (first = 0; first < RDQ_DEPTH; first = first + 1) begin
        sch_rd_first_s1[first] <= sch_rd_prom_s0[first] &&
                                  ((rdq_older[first*RDQ_DEPTH +: RDQ_DEPTH] & sch_rd_prom_s0) ==
                                   {RDQ_DEPTH{1'b0}});
      end
      for (first = 0; first < WRQ_DEPTH; first = first + 1) begin
        sch_wr_first_s1[first] <= sch_wr_prom_s0[first] &&
                                  ((wrq_older[first*WRQ_DEPTH +: WRQ_DEPTH] & sch_wr_prom_s0) ==
                                   {WRQ_DEPTH{1'b0}});
      end
    end
  end

  pdc_sched_summary #(
    .RDQ_DEPTH(RDQ_DEPTH),
    .WRQ_DEPTH(WRQ_DEPTH)
  ) u_summary (
    .clk             (clk),
    .rst_n           (rst_n),
    .rdq_vld         (rdq_vld),
    .rdq_dep_clr     (rdq_dep_clr),
    .rdq_bank        (rdq_bank),
    .rdq_hit         (rdq_hit),
    .rdq_crit        (rdq_crit),
    .rdq_prom        (rdq_prom),
    .rdq_first       (sch_rd_first_s1),
    .rdq_two         (sch_rd_two_s0),
    .wrq_vld         (wrq_vld),
    .wrq_dep_clr     (wrq_dep_clr),
    .wrq_bank        (wrq_bank),
    .wrq_hit         (wrq_hit),
    .wrq_prom        (wrq_prom),
    .wrq_first       (sch_wr_first_s1),
    .wrq_flush       (wrq_flush),
    .wrq_two         (sch_wr_two_s0),
    .gnt_col_rd_s2   (gnt_col_rd_s2),
    .gnt_col_wr_s2   (gnt_col_wr_s2),
    .iss_col_go_s2   (iss_col_go_s2),
    .sum_col_hit_s1  (sum_col_hit_s1),
    .sum_rd_hit_s1   (sum_rd_hit_s1),
    .sum_wr_hit_s1   (sum_wr_hit_s1),
    .sum_rd_miss_s1  (sum_rd_miss_s1),
    .sum_wr_miss_s1  (sum_wr_miss_s1),
    .sum_hit_multi_s1(sum_hit_multi_s1),
    .sum_hit_three_s1(sum_hit_three_s1),
    .sum_forced_rd_s1(sum_forced_rd_s1),
    .sum_forced_wr_s1(sum_forced_wr_s1),
    .sum_crit_hit_s1 (sum_crit_hit_s1),
    .sum_rd_any_s1   (sum_rd_any_s1),
    .sum_wr_any_s1   (sum_wr_any_s1),
    .sum_crit_wait_s1(sum_crit_wait_s1),
    .sum_prom_rd_s1  (sum_prom_rd_s1),
    .sum_prom_wr_s1  (sum_prom_wr_s1),
    .sum_flush_s1    (sum_flush_s1)
  );

  assign ref_bank_hit  = sum_col_hit_s1;
  assign ref_bank_miss = sum_rd_miss_s1 | sum_wr_miss_s1;

  reg iss_rd_s3;
  reg iss_wr_s3;
  reg iss_rd_last_s3;

  // The summary keeps the forced closes of both directions, so that the first cycle of a batch
  // already uses the new direction's.
  wire [BANKS-1:0] sum_forced_s1 = mode_wr_s2 ? sum_forced_wr_s1 : sum_forced_rd_s1;

  // rows opened by each queue and not yet used by it, and banks closed for each queue
  wire [BANKS-1:0] page_claim_rd_s2;
  wire [BANKS-1:0] page_claim_wr_s2;
  wire [BANKS-1:0] page_resv_rd_s2;
  wire [BANKS-1:0] page_resv_wr_s2;
  wire             gnt_pre_rd_s2;
  wire             gnt_pre_wr_s2;

  pdc_sched_mode #(
    .RDQ_DEPTH(RDQ_DEPTH),
    .WRQ_DEPTH(WRQ_DEPTH)
  ) u_mode (
    .clk             (clk),
    .rst_n           (rst_n),
    .cfg             (cfg),
    .wrq_count       (wrq_count),
    .rdq_count       (rdq_count),
    .sum_rd_any_s1   (sum_rd_any_s1),
    .sum_wr_any_s1   (sum_wr_any_s1),
    .sum_crit_wait_s1(sum_crit_wait_s1),
    .sum_prom_rd_s1  (sum_prom_rd_s1),
    .sum_prom_wr_s1  (sum_prom_wr_s1),
    .sum_flush_s1    (sum_flush_s1),
    .sum_rd_hit_s1   (sum_rd_hit_s1),
    .sum_wr_hit_s1   (sum_wr_hit_s1),
    .sum_rd_miss_s1  (sum_rd_miss_s1),
    .sum_wr_miss_s1  (sum_wr_miss_s1),
    .sum_crit_hit_s1 (sum_crit_hit_s1),
    .sum_forced_s1   (sum_forced_s1),
    .page_claim_rd_s2(page_claim_rd_s2),
    .page_claim_wr_s2(page_claim_wr_s2),
    .page_resv_rd_s2 (page_resv_rd_s2),
    .page_resv_wr_s2 (page_resv_wr_s2),
    .gnt_pre_rd_s2   (gnt_pre_rd_s2),
    .gnt_pre_wr_s2   (gnt_pre_wr_s2),
    .bt_open         (bt_open),
    .mode_act_rdy_s1 (mode_act_rdy_s1),
    .mode_row_held_s1(cnd_row_held_s0),
    .pend_any_s1     (pend_any_s1),
    .iss_rd_s3       (iss_rd_s3),
    .iss_wr_s3       (iss_wr_s3),
    .iss_rd_last_s3  (iss_rd_last_s3),
    .mode_wr_s2      (mode_wr_s2),
    .mode_prep_s2    (mode_prep_s2),
    .mode_drain_s2   (mode_drain_s2),
    .mode_wr_stall_s2(mode_wr_stall_s2),
    .mode_closing_s2 (mode_closing_s2),
    .mode_switch_s1  (mode_switch_s1)
  );

  // Each pick ranks its row commands by class in its own direction and by age in the other,
  // and that select fans out to every pair of entries. We keep a copy of the mode for each
  // pick so that the candidacy sees mode_wr_s2 without the buffer tree in front of it.
  reg  sch_rd_rank_s2;
  reg  sch_wr_rank_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_rd_rank_s2 <= 1'b1;
      sch_wr_rank_s2 <= 1'b0;
    end else begin
      sch_rd_rank_s2 <= mode_switch_s1 ? mode_wr_s2 : !mode_wr_s2;
      sch_wr_rank_s2 <= mode_switch_s1 ? !mode_wr_s2 : mode_wr_s2;
    end
  end


  //--------------------------------------------------------------------------------------------
  // Grant registers (issue stage state)
  //--------------------------------------------------------------------------------------------

  wire [PDC_BANK_W-1:0] gnt_col_bank_s2;
  wire                  gnt_col_phase_s2;
  wire                  gnt_row_phase_s2;
  wire [2:0]            gnt_row_kind_s2;
  wire [RDQ_DEPTH-1:0]  gnt_row_rd_s2;
  wire [WRQ_DEPTH-1:0]  gnt_row_wr_s2;
  wire [PDC_OP_W-1:0]   gnt_row_op_s2;
  wire [OPS-1:0]        gnt_op_hot_s2;
  wire [PDC_BANK_W-1:0] gnt_row_bank_s2;
  wire                  gnt_row_ap_s2;
  wire [PDC_OP_W-1:0]   gnt_seq_op_s2;
  wire [PDC_BANK_W-1:0] gnt_seq_bank_s2;
  wire [PDC_ROW_W-1:0]  gnt_seq_arg_s2;
  wire                  gnt_seq_ap_s2;
  wire [PDC_TAG_W-1:0]  gnt_seq_tag_s2;
  wire                  gnt_p2_valid_s2;
  wire [PDC_OP_W-1:0]   gnt_p2_op_s2;
  wire [PDC_BANK_W-1:0] gnt_p2_bank_s2;
  wire [PDC_ROW_W-1:0]  gnt_p2_row_s2;
  wire                  gnt_p2_phase_s2;
  wire                  gnt_p2_seq_s2;

  //--------------------------------------------------------------------------------------------
  // Issue stage
  //--------------------------------------------------------------------------------------------

  wire [PDC_BANK_W-1:0] iss_col_bank_s2;
  wire                  iss_col_traffic_s2;
  wire                  iss_col_ap_s2;
  wire                  iss_col_last_s2;
  wire                  iss_col_drop_s2;
  wire                  iss_row_drop_s2;
  wire [1:0]            iss_drop_count = {1'b0, iss_col_drop_s2} + {1'b0, iss_row_drop_s2};
  wire [DROP_TOTAL_W-1:0] iss_drop_total;
  wire                  iss_row_go_s2;
  wire [PDC_OP_W-1:0]   iss_row_op_s2;
  wire [PDC_BANK_W-1:0] iss_row_bank_s2;
  wire [PDC_ROW_W-1:0]  iss_row_row_s2;
  wire                  iss_row_phase_s2;
  wire                  iss_pre_valid_s2;
  wire                  iss_pre_all_s2;
  wire [PDC_BANK_W-1:0] iss_ref_pb_bank_s2;
  wire [BANKS-1:0]      page_ap_policy_s1;

  pdc_sched_issue #(
    .RDQ_DEPTH(RDQ_DEPTH),
    .WRQ_DEPTH(WRQ_DEPTH)
  ) u_issue (
    .clk                 (clk),
    .rst_n               (rst_n),
    .gnt_col_kind_s2       (gnt_col_kind_s2),
    .gnt_col_rd_s2         (gnt_col_rd_s2),
    .gnt_col_wr_s2         (gnt_col_wr_s2),
    .gnt_col_bank_s2       (gnt_col_bank_s2),
    .gnt_col_phase_s2      (gnt_col_phase_s2),
    .gnt_row_kind_s2       (gnt_row_kind_s2),
    .gnt_row_rd_s2         (gnt_row_rd_s2),
    .gnt_row_wr_s2         (gnt_row_wr_s2),
    .gnt_row_op_s2         (gnt_row_op_s2),
    .gnt_op_hot_s2         (gnt_op_hot_s2),
    .gnt_row_bank_s2       (gnt_row_bank_s2),
    .gnt_row_ap_s2         (gnt_row_ap_s2),
    .gnt_row_phase_s2      (gnt_row_phase_s2),
    .gnt_seq_op_s2         (gnt_seq_op_s2),
    .gnt_seq_bank_s2       (gnt_seq_bank_s2),
    .gnt_seq_arg_s2        (gnt_seq_arg_s2),
    .gnt_seq_ap_s2         (gnt_seq_ap_s2),
    .gnt_seq_tag_s2        (gnt_seq_tag_s2),
    .gnt_p2_valid_s2         (gnt_p2_valid_s2),
    .gnt_p2_op_s2            (gnt_p2_op_s2),
    .gnt_p2_bank_s2          (gnt_p2_bank_s2),
    .gnt_p2_row_s2           (gnt_p2_row_s2),
    .gnt_p2_phase_s2         (gnt_p2_phase_s2),
    .gnt_p2_seq_s2           (gnt_p2_seq_s2),
    .rdq_row          (rdq_row),
    .rdq_line         (rdq_line),
    .rdq_gran         (sch_rd_gran_s0),
    .rdq_last         (~sch_rd_two_q),
    .rdq_tag_now      (sch_rd_tag_now_s0),
    .wrq_row          (wrq_row),
    .wrq_line         (wrq_line),
    .wrq_gran         (sch_wr_gran_s0),
    .wrq_last         (~sch_wr_two_q),
    .wrq_full_now     (sch_wr_full_now_s0),
    .gnt_col_wait_s2  (sch_col_wait_s2),
    .bt_open          (bt_open),
    .bt_act_ph0       (bt_act_ph0),
    .bt_act_ph1       (bt_act_ph1),
    .bt_pre_ph0       (bt_pre_ph0),
    .bt_pre_ph1       (bt_pre_ph1),
    .bt_ref_ph0       (bt_ref_ph0),
    .bt_ref_ph1       (bt_ref_ph1),
    .bt_rd_ph0        (bt_rd_ph0),
    .bt_rd_ph1        (bt_rd_ph1),
    .bt_wr_ph0        (bt_wr_ph0),
    .bt_wr_ph1        (bt_wr_ph1),
    .bt_mwr_ph0       (bt_mwr_ph0),
    .bt_mwr_ph1       (bt_mwr_ph1),
    .bt_rdap_ph0      (bt_rdap_ph0),
    .bt_rdap_ph1      (bt_rdap_ph1),
    .bt_wrap_ph0      (bt_wrap_ph0),
    .bt_wrap_ph1      (bt_wrap_ph1),
    .bt_op_ph0        (bt_op_ph0),
    .bt_op_ph1        (bt_op_ph1),
    .bt_zql_ph0       (bt_zql_ph0),
    .bt_zql_ph1       (bt_zql_ph1),
    .bt_wck_ph0       (bt_wck_ph0),
    .bt_wck_ph1       (bt_wck_ph1),
    .page_ap_policy_s1        (page_ap_policy_s1),
    .sum_hit_multi_s1       (sum_hit_multi_s1),
    .iss_col_go_s2             (iss_col_go_s2),
    .iss_col_bank_s2           (iss_col_bank_s2),
    .iss_col_traffic_s2        (iss_col_traffic_s2),
    .iss_col_ap_s2             (iss_col_ap_s2),
    .iss_col_last_s2           (iss_col_last_s2),
    .iss_row_go_s2             (iss_row_go_s2),
    .iss_row_op_s2             (iss_row_op_s2),
    .iss_row_bank_s2           (iss_row_bank_s2),
    .iss_row_row_s2            (iss_row_row_s2),
    .iss_row_phase_s2          (iss_row_phase_s2),
    .iss_col_drop_s2     (iss_col_drop_s2),
    .iss_drop_total_q    (iss_drop_total),
    .iss_row_drop_s2     (iss_row_drop_s2),
    .iss_grant_valid_ph0(iss_grant_valid_ph0),
    .iss_grant_go_ph0 (iss_grant_go_ph0),
    .iss_grant_op_ph0 (iss_grant_op_ph0),
    .iss_grant_bank_ph0(iss_grant_bank_ph0),
    .iss_grant_row_ph0(iss_grant_row_ph0),
    .iss_grant_ap_ph0 (iss_grant_ap_ph0),
    .iss_grant_pair_ph0(iss_grant_pair_ph0),
    .iss_grant_valid_ph1(iss_grant_valid_ph1),
    .iss_grant_go_ph1 (iss_grant_go_ph1),
    .iss_grant_op_ph1 (iss_grant_op_ph1),
    .iss_grant_bank_ph1(iss_grant_bank_ph1),
    .iss_grant_row_ph1(iss_grant_row_ph1),
    .iss_grant_ap_ph1 (iss_grant_ap_ph1),
    .iss_grant_pair_ph1(iss_grant_pair_ph1),
    .sch_cmd_valid_ph0(sch_cmd_valid_ph0),
    .sch_cmd_op_ph0   (sch_cmd_op_ph0),
    .sch_cmd_bank_ph0 (sch_cmd_bank_ph0),
    .sch_cmd_row_ph0  (sch_cmd_row_ph0),
    .sch_cmd_col_ph0  (sch_cmd_col_ph0),
    .sch_cmd_ap_ph0   (sch_cmd_ap_ph0),
    .sch_cmd_tag_ph0  (sch_cmd_tag_ph0),
    .sch_cmd_widx_ph0 (sch_cmd_widx_ph0),
    .sch_cmd_valid_ph1(sch_cmd_valid_ph1),
    .sch_cmd_op_ph1   (sch_cmd_op_ph1),
    .sch_cmd_bank_ph1 (sch_cmd_bank_ph1),
    .sch_cmd_row_ph1  (sch_cmd_row_ph1),
    .sch_cmd_col_ph1  (sch_cmd_col_ph1),
    .sch_cmd_ap_ph1   (sch_cmd_ap_ph1),
    .sch_cmd_tag_ph1  (sch_cmd_tag_ph1),
    .sch_cmd_widx_ph1 (sch_cmd_widx_ph1),
    .sch_rd_issue     (sch_rd_issue),
    .sch_wr_issue     (sch_wr_issue),
    .sch_act_valid    (sch_act_valid),
    .sch_act_bank     (sch_act_bank),
    .sch_act_row      (sch_act_row),
    .sch_pre_valid    (iss_pre_valid_s2),
    .sch_pre_bank     (sch_pre_bank),
    .sch_pre_all      (iss_pre_all_s2),
    .seq_cmd_ready    (seq_cmd_ready),
    .ref_pb_done      (iss_ref_pb_done_s2),
    .ref_pb_bank      (iss_ref_pb_bank_s2),
    .ref_ab_done      (iss_ref_ab_done_s2)
  );

  assign sch_pre_valid = iss_pre_valid_s2 || sch_device_reset_s1;
  assign sch_pre_all   = iss_pre_all_s2 || sch_device_reset_s1;
  assign sch_drop_total = iss_drop_total;

  // What went out is registered before the refresh debt, the batch count and the page timers
  // see it, because those updates would not fit behind the phase placement.
  reg                  iss_col_s3;
  reg [PDC_BANK_W-1:0] iss_col_bank_s3;
  reg                  iss_ap_s3;
  reg                  iss_act_s3;
  reg                  gnt_rd_forced_s2;
  reg                  gnt_wr_forced_s2;
  reg                  iss_act1_rd_s3;
  reg                  iss_act1_wr_s3;
  reg                  iss_act_rd_s3;
  reg                  iss_act_wr_s3;
  reg [PDC_BANK_W-1:0] iss_act_bank_s3;
  reg [PDC_ROW_W-1:0]  iss_act_row_s3;
  reg                  iss_pre_s3;
  reg [PDC_BANK_W-1:0] iss_pre_bank_s3;
  reg                  iss_pre_idle_s3;
  reg                  iss_pre_queue_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iss_rd_s3          <= 1'b0;
      iss_wr_s3          <= 1'b0;
      iss_rd_last_s3     <= 1'b0;
      iss_col_s3         <= 1'b0;
      iss_col_bank_s3    <= {PDC_BANK_W{1'b0}};
      iss_ap_s3          <= 1'b0;
      iss_act_s3         <= 1'b0;
      iss_act1_rd_s3     <= 1'b0;
      iss_act1_wr_s3     <= 1'b0;
      iss_act_rd_s3      <= 1'b0;
      iss_act_wr_s3      <= 1'b0;
      iss_act_bank_s3    <= {PDC_BANK_W{1'b0}};
      iss_act_row_s3     <= {PDC_ROW_W{1'b0}};
      iss_pre_s3         <= 1'b0;
      iss_pre_bank_s3    <= {PDC_BANK_W{1'b0}};
      iss_pre_idle_s3    <= 1'b0;
      iss_pre_queue_s3   <= 1'b0;
      iss_ref_pb_done_s3 <= 1'b0;
      iss_ref_pb_bank_s3 <= {PDC_BANK_W{1'b0}};
      iss_ref_ab_done_s3 <= 1'b0;
      iss_mr4_s3         <= 1'b0;
    end else begin
      iss_rd_s3          <= iss_col_go_s2 && (gnt_col_kind_s2 == PDC_SCH_COL_RD);
      iss_wr_s3          <= iss_col_go_s2 && (gnt_col_kind_s2 == PDC_SCH_COL_WR);
      iss_rd_last_s3     <= iss_col_go_s2 && iss_col_last_s2 && (gnt_col_kind_s2 == PDC_SCH_COL_RD);
      iss_col_s3         <= iss_col_go_s2 && iss_col_traffic_s2;
      iss_col_bank_s3    <= iss_col_bank_s2;
      iss_ap_s3          <= iss_col_ap_s2;
      iss_act_s3         <= sch_act_valid;
      // ACT2 follows its ACT1 by one cycle, so the grant of an ACT2 is the one two cycles back
      iss_act1_rd_s3     <= gnt_rd_forced_s2 && (gnt_row_kind_s2 == PDC_SCH_ROW_RDQ);
      iss_act1_wr_s3     <= gnt_wr_forced_s2 && (gnt_row_kind_s2 == PDC_SCH_ROW_WRQ);
      iss_act_rd_s3      <= iss_act1_rd_s3;
      iss_act_wr_s3      <= iss_act1_wr_s3;
      iss_act_bank_s3    <= sch_act_bank;
      iss_act_row_s3     <= sch_act_row;
      iss_pre_s3         <= iss_row_go_s2 && (iss_row_op_s2 == PDC_OP_PREPB);
      iss_pre_bank_s3    <= iss_row_bank_s2;
      iss_pre_idle_s3    <= (gnt_row_kind_s2 == PDC_SCH_ROW_CMD) &&
                            (gnt_row_op_s2 == PDC_OP_PREPB) && !ref_pb_want;
      iss_pre_queue_s3   <= (gnt_row_kind_s2 == PDC_SCH_ROW_RDQ) ||
                            (gnt_row_kind_s2 == PDC_SCH_ROW_WRQ);
      iss_ref_pb_done_s3 <= iss_ref_pb_done_s2;
      iss_ref_pb_bank_s3 <= iss_ref_pb_bank_s2;
      iss_ref_ab_done_s3 <= iss_ref_ab_done_s2;
      iss_mr4_s3         <= iss_col_go_s2 && (gnt_col_kind_s2 == PDC_SCH_COL_SEQ) &&
                            (gnt_seq_op_s2 == PDC_OP_MRR) &&
                            (gnt_seq_arg_s2[15:8] == PDC_MR_REFRESH_RATE);
    end
  end

  //--------------------------------------------------------------------------------------------
  // Masks for what the issue stage sends now
  //--------------------------------------------------------------------------------------------

  // The grant unit registers the decoded grants, so each mask here is at most one gate.
  wire             gnt_col_data_s2;
  wire [BANKS-1:0] gnt_col_bank_hot_s2;
  wire             gnt_row_queue_s2;
  wire             gnt_row_bank_vld_s2;
  wire             gnt_row_refpb_s2;
  wire             gnt_row_mrw1_s2;
  wire             gnt_all_s2;
  wire [BANKS-1:0] gnt_row_bank_hot_s2;
  wire [BANKS-1:0] gnt_p2_bank_hot_s2;

  wire [BANKS-1:0] msk_row_bank_s2  = gnt_row_bank_hot_s2 | gnt_p2_bank_hot_s2;
  wire [BANKS-1:0] msk_busy_bank_s2 = msk_row_bank_s2 | gnt_col_bank_hot_s2;
  wire             msk_all_s2       = gnt_all_s2;
  wire             msk_act_s2       = gnt_row_refpb_s2;
  wire             msk_ref_s2       = gnt_row_refpb_s2;
  wire             msk_col_data_s2  = gnt_col_data_s2;
  wire             msk_row_queue_s2 = gnt_row_queue_s2;

  // The second part of ACT or MRW owns the row slot of the next cycle. We assume the first part
  // goes, so a dropped ACT1 costs one row slot.
  wire msk_act1_s2     = msk_row_queue_s2 && !bt_open[gnt_row_bank_s2];
  wire msk_row_slot_s2 = msk_act1_s2 || gnt_row_mrw1_s2;

  wire msk_any_issue_s2 = (gnt_col_kind_s2 != PDC_SCH_COL_NONE) ||
                          (gnt_row_kind_s2 != PDC_SCH_ROW_NONE) || gnt_p2_valid_s2;

  assign sch_pipe_busy = msk_any_issue_s2 || pend_any_s1;

  //--------------------------------------------------------------------------------------------
  // Entries of two column commands
  //--------------------------------------------------------------------------------------------

  // An entry sends granule 0 first when its mask has it. The first-column bit is set when that
  // column goes and cleared with the last, so the queues see only the last one.
  localparam integer GROUP_BANKS = BANKS / GROUPS;
  localparam integer TAG_LOW_W   = PDC_TAG_W - 1;

  reg  [RDQ_DEPTH-1:0] sch_rd_first_q;
  reg  [WRQ_DEPTH-1:0] sch_wr_first_q;
  reg  [RDQ_DEPTH-1:0] sch_rd_both_r;
  reg  [WRQ_DEPTH-1:0] sch_wr_both_r;

  wire sch_col_go_rd_s2 = iss_col_go_s2 && (gnt_col_kind_s2 == PDC_SCH_COL_RD);
  wire sch_col_go_wr_s2 = iss_col_go_s2 && (gnt_col_kind_s2 == PDC_SCH_COL_WR);

  wire [RDQ_DEPTH-1:0] sch_rd_first_d =
    sch_col_go_rd_s2 ?
      ((sch_rd_first_q | gnt_col_rd_s2) & ~(gnt_col_rd_s2 & ~sch_rd_two_s0) & rdq_vld) :
      (sch_rd_first_q & rdq_vld);
  wire [WRQ_DEPTH-1:0] sch_wr_first_d =
    sch_col_go_wr_s2 ?
      ((sch_wr_first_q | gnt_col_wr_s2) & ~(gnt_col_wr_s2 & ~sch_wr_two_s0) & wrq_vld) :
      (sch_wr_first_q & wrq_vld);

  integer both;
  always @(*) begin
    for (both = 0; both < RDQ_DEPTH; both = both + 1) begin
      sch_rd_both_r[both] = &rdq_gmask[both*PDC_GMASK_W +: PDC_GMASK_W];
    end
    for (both = 0; both < WRQ_DEPTH; both = both + 1) begin
      sch_wr_both_r[both] = &wrq_gmask[both*PDC_GMASK_W +: PDC_GMASK_W];
    end
  end

  // The issue stage takes "two columns left" from a register, because the path from the queues'
  // granule masks through its mux to auto-precharge on the command slots missed the period at WC.
  // Its entry was a candidate two cycles before, so the mask has not changed since the last cycle.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_rd_first_q <= {RDQ_DEPTH{1'b0}};
      sch_wr_first_q <= {WRQ_DEPTH{1'b0}};
      sch_rd_two_q   <= {RDQ_DEPTH{1'b0}};
      sch_wr_two_q   <= {WRQ_DEPTH{1'b0}};
    end else begin
      sch_rd_first_q <= sch_rd_first_d;
      sch_wr_first_q <= sch_wr_first_d;
      sch_rd_two_q   <= sch_rd_both_r & ~sch_rd_first_d;
      sch_wr_two_q   <= sch_wr_both_r & ~sch_wr_first_d;
    end
  end

  // per-entry granule, tag and mask of the column to send now and next
  reg [RDQ_DEPTH-1:0]         sch_rd_two_r;
  reg [RDQ_DEPTH-1:0]         sch_rd_gran_r;
  reg [RDQ_DEPTH*TAG_LOW_W-1:0] sch_rd_tag_r;
  reg [WRQ_DEPTH-1:0]         sch_wr_two_r;
  reg [WRQ_DEPTH-1:0]         sch_wr_gran_r;
  reg [WRQ_DEPTH-1:0]         sch_wr_full_now_r;
  reg [WRQ_DEPTH-1:0]         sch_wr_full_next_r;
  reg                         sch_wr_gran_next;

  integer entry;
  always @(*) begin
    for (entry = 0; entry < RDQ_DEPTH; entry = entry + 1) begin
      sch_rd_two_r[entry]  = (&rdq_gmask[entry*PDC_GMASK_W +: PDC_GMASK_W]) &&
                             !sch_rd_first_q[entry];
      sch_rd_gran_r[entry] = sch_rd_first_q[entry] || !rdq_gmask[entry*PDC_GMASK_W];
      sch_rd_tag_r[entry*TAG_LOW_W +: TAG_LOW_W] =
        rdq_tag[(entry*PDC_LINE_GRANS + (sch_rd_gran_r[entry] ? 1 : 0))*TAG_LOW_W +: TAG_LOW_W];
    end
    for (entry = 0; entry < WRQ_DEPTH; entry = entry + 1) begin
      sch_wr_two_r[entry]  = (&wrq_gmask[entry*PDC_GMASK_W +: PDC_GMASK_W]) &&
                             !sch_wr_first_q[entry];
      sch_wr_gran_r[entry] = sch_wr_first_q[entry] || !wrq_gmask[entry*PDC_GMASK_W];
      sch_wr_gran_next     = sch_wr_gran_r[entry] || gnt_col_wr_s2[entry];
      sch_wr_full_now_r[entry]  = wrq_full[entry*PDC_LINE_GRANS + (sch_wr_gran_r[entry] ? 1 : 0)];
      sch_wr_full_next_r[entry] = wrq_full[entry*PDC_LINE_GRANS + (sch_wr_gran_next ? 1 : 0)];
    end
  end

  assign sch_rd_two_s0       = sch_rd_two_r;
  assign sch_rd_gran_s0      = sch_rd_gran_r;
  assign sch_rd_tag_now_s0   = sch_rd_tag_r;
  assign sch_wr_two_s0       = sch_wr_two_r;
  assign sch_wr_gran_s0      = sch_wr_gran_r;
  assign sch_wr_full_now_s0  = sch_wr_full_now_r;
  assign sch_wr_full_next_s0 = sch_wr_full_next_r;

  // A first column in the issue stage makes its entry pending for the candidacy of this cycle,
  // before the first-column bit is set. One that waits for the second column of its group is
  // dropped and leaves its entry as it was, because otherwise the entry ranks as pending, is
  // granted again and dropped again, and holds that second column back for good.
  wire sch_gnt_second_s2 = |(gnt_col_rd_s2 & sch_rd_first_q) || |(gnt_col_wr_s2 & sch_wr_first_q);
  wire sch_gnt_first_s2  = (|(gnt_col_rd_s2 & sch_rd_two_s0) ||
                            |(gnt_col_wr_s2 & sch_wr_two_s0)) && !sch_col_wait_s2;

  assign sch_rd_pend_s0 = sch_rd_first_q |
                          (gnt_col_rd_s2 & sch_rd_two_s0 & {RDQ_DEPTH{!sch_col_wait_s2}});
  assign sch_wr_pend_s0 = sch_wr_first_q |
                          (gnt_col_wr_s2 & sch_wr_two_s0 & {WRQ_DEPTH{!sch_col_wait_s2}});

  // A first column dropped at issue has already shown its entry as pending to the candidacy of
  // this cycle, and a pending candidate goes without traffic ownership and ahead of every
  // class. We mask the entry in the next pick when the channel has been handed to a sequence,
  // or it could be granted again as a first column there. Masked with ownership as well, the
  // pending entry of one group in ch_phase (tCCD_L of 5 nCK) waited 5,700 cycles for its second.
  reg [RDQ_DEPTH-1:0] sch_rd_first_drop_q;
  reg [WRQ_DEPTH-1:0] sch_wr_first_drop_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_rd_first_drop_q <= {RDQ_DEPTH{1'b0}};
      sch_wr_first_drop_q <= {WRQ_DEPTH{1'b0}};
    end else begin
      sch_rd_first_drop_q <= gnt_col_rd_s2 & sch_rd_two_s0 &
                             {RDQ_DEPTH{!sch_col_wait_s2 && !sch_col_go_rd_s2}};
      sch_wr_first_drop_q <= gnt_col_wr_s2 & sch_wr_two_s0 &
                             {WRQ_DEPTH{!sch_col_wait_s2 && !sch_col_go_wr_s2}};
    end
  end

  // One pending entry per bank group at most, kept here by group with its bank. The first
  // columns of other entries in that group wait, so the group's tCCD_L belongs to the second.
  reg  [GROUPS-1:0]     pend_vld_q;
  reg  [PDC_BANK_W-1:0] pend_bank_q [0:GROUPS-1];
  reg  [BANKS-1:0]      pend_bank_r;
  reg  [BANKS-1:0]      pend_block_r;

  wire [PDC_BG_W-1:0] pend_col_bg_s2 = iss_col_bank_s2[PDC_BANK_W-1 -: PDC_BG_W];
  wire [PDC_BG_W-1:0] pend_gnt_bg_s2 = gnt_col_bank_s2[PDC_BANK_W-1 -: PDC_BG_W];

  assign sch_col_wait_s2 = pend_vld_q[pend_gnt_bg_s2] && !sch_gnt_second_s2;

  wire pend_set_s2 = (sch_col_go_rd_s2 || sch_col_go_wr_s2) && !iss_col_last_s2;
  wire pend_clr_s2 = (sch_col_go_rd_s2 && |(gnt_col_rd_s2 & sch_rd_first_q)) ||
                     (sch_col_go_wr_s2 && |(gnt_col_wr_s2 & sch_wr_first_q));

  integer group_index;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_vld_q <= {GROUPS{1'b0}};
      for (group_index = 0; group_index < GROUPS; group_index = group_index + 1) begin
        pend_bank_q[group_index] <= {PDC_BANK_W{1'b0}};
      end
    end else begin
      for (group_index = 0; group_index < GROUPS; group_index = group_index + 1) begin
        if (pend_col_bg_s2 == group_index[PDC_BG_W-1:0]) begin
          if (pend_set_s2) begin
            pend_vld_q[group_index]  <= 1'b1;
            pend_bank_q[group_index] <= iss_col_bank_s2;
          end else if (pend_clr_s2) begin
            pend_vld_q[group_index] <= 1'b0;
          end
        end
      end
    end
  end

  // We release the group for candidacy while its second column is in the issue stage, so the
  // next first column can follow at tCCD_L. Should that second column be dropped, the entry is
  // still pending when the next column to its group reaches the issue stage, and the issue stage
  // drops that one (sch_col_wait_s2). A bank that a forced miss or refresh wants closed is
  // released a cycle later as before. Its row is protected while it is pending, and early
  // release would let the next pair follow without a gap, so the close would never come. For
  // the same reason we release early only while the other direction has nothing queued, since
  // the direction can change only in a cycle without a pending entry.
  wire pend_early_s1 = mode_wr_s2 ? !sum_rd_any_s1 : !sum_wr_any_s1;

  integer block_group;
  always @(*) begin
    pend_bank_r = gnt_col_bank_hot_s2 & {BANKS{sch_gnt_first_s2}};
    for (block_group = 0; block_group < GROUPS; block_group = block_group + 1) begin
      if (pend_vld_q[block_group]) begin
        pend_bank_r = pend_bank_r | ({{(BANKS-1){1'b0}}, 1'b1} << pend_bank_q[block_group]);
      end
    end
    for (block_group = 0; block_group < GROUPS; block_group = block_group + 1) begin
      pend_block_r[block_group*GROUP_BANKS +: GROUP_BANKS] =
        ({GROUP_BANKS{pend_vld_q[block_group]}} &
         ~({GROUP_BANKS{sch_gnt_second_s2 && pend_early_s1 &&
                        (pend_gnt_bg_s2 == block_group[PDC_BG_W-1:0])}} &
           ~pend_close_s1[block_group*GROUP_BANKS +: GROUP_BANKS])) |
        {GROUP_BANKS{sch_gnt_first_s2 && (pend_gnt_bg_s2 == block_group[PDC_BG_W-1:0])}};
    end
  end

  assign pend_bank_s1  = pend_bank_r;
  assign pend_block_s0 = pend_block_r;
  assign pend_any_s1   = (pend_vld_q != {GROUPS{1'b0}}) || sch_gnt_first_s2;

  //--------------------------------------------------------------------------------------------
  // Refresh and page-policy candidates
  //--------------------------------------------------------------------------------------------

  wire                  page_traffic_en_s1 = own_traffic && !seq_cmd_valid;
  wire                  page_refresh_en_s1 = own_refresh && !seq_cmd_valid;
  wire [BANKS-1:0]      page_closing_s1;
  wire [BANKS-1:0]      page_act_block_s1;
  wire [BANKS-1:0]      page_fresh_s1;
  wire                  page_ref_cand_s1;
  wire [PDC_OP_W-1:0]   page_ref_op_s1;
  wire [PDC_BANK_W-1:0] page_ref_bank_s1;
  wire                  page_ref_pair_s1;
  wire                  page_ref_urgent_s1;
  wire                  page_ref_due_s1;
  wire                  page_idle_cand_s1;
  wire [PDC_BANK_W-1:0] page_idle_bank_s1;

  pdc_sched_page u_page (
    .clk               (clk),
    .rst_n             (rst_n),
    .cfg               (cfg),
    .page_traffic_en_s1(page_traffic_en_s1),
    .page_refresh_en_s1(page_refresh_en_s1),
    .bt_open           (bt_open),
    .bt_pre_rdy        (bt_pre_rdy),
    .bt_ref_rdy        (bt_ref_rdy),
    .bt_op_rdy         (bt_op_rdy),
    .ref_pb_want       (ref_pb_want),
    .ref_ab_want       (ref_ab_want),
    .ref_bank          (ref_bank),
    .ref_pair          (ref_pair),
    .ref_urgent        (ref_urgent),
    .ref_park          (ref_park),
    .ref_positive      (ref_positive),
    .sum_col_hit_s1    (sum_col_hit_s1),
    .sum_rd_hit_s1     (sum_rd_hit_s1),
    .sum_wr_hit_s1     (sum_wr_hit_s1),
    .sum_rd_miss_s1    (sum_rd_miss_s1),
    .sum_wr_miss_s1    (sum_wr_miss_s1),
    .sum_forced_s1     (sum_forced_s1),
    .msk_busy_bank_s2  (msk_busy_bank_s2),
    .msk_all_s2        (msk_all_s2),
    .msk_ref_s2        (msk_ref_s2),
    .msk_any_issue_s2  (msk_any_issue_s2),
    .page_protect_s1   (pend_bank_s1),
    .gnt_pre_rd_s2     (gnt_pre_rd_s2),
    .gnt_pre_wr_s2     (gnt_pre_wr_s2),
    .gnt_pre_bank_s2   (gnt_row_bank_s2),
    .iss_col_s3        (iss_col_s3),
    .iss_col_bank_s3   (iss_col_bank_s3),
    .iss_ap_s3         (iss_ap_s3),
    .iss_rd_s3         (iss_rd_s3),
    .iss_wr_s3         (iss_wr_s3),
    .iss_act_s3        (iss_act_s3),
    .iss_act_rd_s3     (iss_act_rd_s3),
    .iss_act_wr_s3     (iss_act_wr_s3),
    .iss_act_bank_s3   (iss_act_bank_s3),
    .iss_act_row_s3    (iss_act_row_s3),
    .iss_pre_s3        (iss_pre_s3),
    .iss_pre_bank_s3   (iss_pre_bank_s3),
    .iss_pre_idle_s3   (iss_pre_idle_s3),
    .iss_pre_queue_s3  (iss_pre_queue_s3),
    .page_closing_s1   (page_closing_s1),
    .page_act_block_s1 (page_act_block_s1),
    .page_fresh_s1     (page_fresh_s1),
    .page_claim_rd_s2  (page_claim_rd_s2),
    .page_claim_wr_s2  (page_claim_wr_s2),
    .page_resv_rd_s2   (page_resv_rd_s2),
    .page_resv_wr_s2   (page_resv_wr_s2),
    .page_ref_cand_s1  (page_ref_cand_s1),
    .page_ref_op_s1    (page_ref_op_s1),
    .page_ref_bank_s1  (page_ref_bank_s1),
    .page_ref_pair_s1  (page_ref_pair_s1),
    .page_ref_urgent_s1(page_ref_urgent_s1),
    .page_ref_due_s1   (page_ref_due_s1),
    .page_idle_cand_s1 (page_idle_cand_s1),
    .page_idle_bank_s1 (page_idle_bank_s1),
    .page_ap_policy_s1 (page_ap_policy_s1)
  );

  // closed banks that could take an ACT, for the early end of a write batch
  assign mode_act_rdy_s1 = bt_act_cnd & ~page_act_block_s1;
  assign pend_close_s1   = bt_open & (sum_forced_s1 | page_act_block_s1);

  //--------------------------------------------------------------------------------------------
  // Candidacy and queue picks
  //--------------------------------------------------------------------------------------------

  // A column command now closes its bank when auto-precharge is expected, and its entries
  // must not be column candidates two cycles later.
  wire [BANKS-1:0] cnd_ap_close_s0  = gnt_col_bank_hot_s2 & page_ap_policy_s1 & ~sum_hit_multi_s1;
  wire [BANKS-1:0] cnd_col_block_s0 = msk_row_bank_s2 | page_closing_s1 | cnd_ap_close_s0;
  wire             cnd_act_hold_s0  = msk_act_s2;

  // Banks whose next column command is the last queued hit, after the one in the issue stage.
  // Under an auto-precharge policy that hit waits until its auto-precharge meets tRAS, because
  // sent earlier it would leave the row open for a PREpb, which costs a row slot. The bank
  // cannot be activated again before that time anyway.
  //
  // The pick may place the hit in either phase, and in phase 0 the issue stage would find the
  // auto-precharge 1 nCK short and send the hit without it. Under the closed policy we wait
  // until phase 0 is legal too, so every row closes by auto-precharge. Under the adaptive
  // policy the phase-1 view stays, because a row left open there serves the hits of a stream
  // still to come, and the stricter hold cost linear reads 3 points.
  localparam [1:0] POLICY_CLOSED = 2'd1;

  reg sch_closed_policy_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_closed_policy_s1 <= 1'b0;
    end else begin
      sch_closed_policy_s1 <= (cfg[PDC_CFG_SCHED_PAGE_POLICY_MSB:PDC_CFG_SCHED_PAGE_POLICY_LSB] ==
                               POLICY_CLOSED);
    end
  end

  wire [BANKS-1:0] cnd_rd_ap_rdy_s0 = sch_closed_policy_s1 ? bt_rdap_cnd_ph0 : bt_rdap_cnd;
  wire [BANKS-1:0] cnd_wr_ap_rdy_s0 = sch_closed_policy_s1 ? bt_wrap_cnd_ph0 : bt_wrap_cnd;
  wire [BANKS-1:0] cnd_col_now_s0   = gnt_col_bank_hot_s2;
  wire [BANKS-1:0] cnd_last_hit_s0  = ~((cnd_col_now_s0 & sum_hit_three_s1) |
                                       (~cnd_col_now_s0 & sum_hit_multi_s1));
  wire [BANKS-1:0] cnd_ap_last_s0   = page_ap_policy_s1 & cnd_last_hit_s0;
  wire [BANKS-1:0] cnd_rd_ap_hold_s0 = cnd_ap_last_s0 & ~cnd_rd_ap_rdy_s0;
  wire [BANKS-1:0] cnd_wr_ap_hold_s0 = cnd_ap_last_s0 & ~cnd_wr_ap_rdy_s0;

  // An entry of two columns that is the last to hit its row holds its first column instead,
  // until an auto-precharge tCCD_L later is legal, so that the second column is not the one
  // held and the pair stays tCCD_L apart. With a column of the bank in the issue stage the
  // saturated count cannot tell, and the first column goes. While a change of direction waits
  // for a pending entry (mode_drain_s2), every first column of two waits too.
  wire [BANKS-1:0] cnd_rd_two_rdy_s0  = sch_closed_policy_s1 ? bt_rdap_two_cnd_ph0 :
                                                               bt_rdap_two_cnd;
  wire [BANKS-1:0] cnd_wr_two_rdy_s0  = sch_closed_policy_s1 ? bt_wrap_two_cnd_ph0 :
                                                               bt_wrap_two_cnd;
  wire [BANKS-1:0] cnd_two_last_s0    = page_ap_policy_s1 & ~cnd_col_now_s0 & ~sum_hit_three_s1;
  wire [BANKS-1:0] cnd_rd_two_hold_s0 = (cnd_two_last_s0 & ~cnd_rd_two_rdy_s0) |
                                        {BANKS{mode_drain_s2}};
  wire [BANKS-1:0] cnd_wr_two_hold_s0 = (cnd_two_last_s0 & ~cnd_wr_two_rdy_s0) |
                                        {BANKS{mode_drain_s2}};

  // Banks whose group has a column in phase 1 of the issue stage. The registered readiness does
  // not see it yet, but tCCD_L keeps the group out of phase 0 two cycles later.
  reg [BANKS-1:0] cnd_ph0_late_s0;

  integer late_bank;
  always @(*) begin
    for (late_bank = 0; late_bank < BANKS; late_bank = late_bank + 1) begin
      cnd_ph0_late_s0[late_bank] = gnt_col_data_s2 && gnt_col_phase_s2 &&
                                   (late_bank[PDC_BANK_W-1 -: PDC_BG_W] ==
                                    gnt_col_bank_s2[PDC_BANK_W-1 -: PDC_BG_W]);
    end
  end

  // A plain PREpb may not close a row with hits of the current direction, and in the last part
  // of a batch not one with hits of the next direction either, which are opened ahead. A row
  // that a critical read hits stays open through a write batch, because closed there it was
  // opened again late in the next read batch, which could end before the read's column. A write
  // batch whose writes all miss such rows before it can end drops both holds, or it would wait
  // for the reads that wait for it.
  wire [BANKS-1:0] cnd_dir_hit_s0  = mode_wr_s2 ? sum_wr_hit_s1 : sum_rd_hit_s1;
  wire [BANKS-1:0] cnd_col_busy_s0 = mode_wr_stall_s2 ? sum_wr_hit_s1 : cnd_row_held_s0;

  assign cnd_row_held_s0 = (mode_prep_s2 ? sum_col_hit_s1 : cnd_dir_hit_s0) | sum_crit_hit_s1;

  // Activations go to bank groups without open hits of the current direction while fewer
  // than two groups have them, so that column commands can alternate groups and tCCD_L does not
  // set the pace. Forced entries and the last part of a batch lift the rule.
  wire [BANKS-1:0] cnd_dir_miss_s0 = mode_wr_s2 ? sum_wr_miss_s1 : sum_rd_miss_s1;
  wire [BANKS-1:0] cnd_act_base_s0 = bt_act_cnd & ~page_act_block_s1 & ~msk_busy_bank_s2;
  reg  [GROUPS-1:0] cnd_bg_hit_s0;
  reg  [GROUPS-1:0] cnd_bg_act_s0;
  reg  [BANKS-1:0]  cnd_bg_avoid_s0;
  reg               cnd_bg_pref_s0;

  integer group;
  always @(*) begin
    for (group = 0; group < GROUPS; group = group + 1) begin
      cnd_bg_hit_s0[group] = |(cnd_dir_hit_s0[group*(BANKS/GROUPS) +: BANKS/GROUPS] &
                               bt_open[group*(BANKS/GROUPS) +: BANKS/GROUPS]);
      cnd_bg_act_s0[group] = |(cnd_dir_miss_s0[group*(BANKS/GROUPS) +: BANKS/GROUPS] &
                               cnd_act_base_s0[group*(BANKS/GROUPS) +: BANKS/GROUPS]);
      cnd_bg_avoid_s0[group*(BANKS/GROUPS) +: BANKS/GROUPS] = {(BANKS/GROUPS){cnd_bg_hit_s0[group]}};
    end
    cnd_bg_pref_s0 = ((cnd_bg_hit_s0 & (cnd_bg_hit_s0 - {{(GROUPS-1){1'b0}}, 1'b1})) ==
                      {GROUPS{1'b0}}) &&
                     ((cnd_bg_act_s0 & ~cnd_bg_hit_s0) != {GROUPS{1'b0}}) &&
                     !mode_prep_s2 && !sum_prom_rd_s1 && !sum_prom_wr_s1 && !sum_crit_wait_s1;
  end

  // The engine learns of an MWR in the issue stage a cycle too late to space the next MWR to
  // its bank by tCCDMW, so we hold that bank's MWR candidates here. Otherwise the pick grants
  // one two cycles later and the issue stage drops it.
  wire             cnd_mwr_gnt_s0 = |(gnt_col_wr_s2 & ~sch_wr_full_now_s0);
  wire [BANKS-1:0] cnd_mwr_now_s0 = gnt_col_bank_hot_s2 & {BANKS{cnd_mwr_gnt_s0}};

  wire [BANKS-1:0] cnd_rd_ok_s0      = bt_rd_cnd & {BANKS{bt_wck_cnd}} & ~cnd_col_block_s0 &
                                       ~cnd_rd_ap_hold_s0;
  wire [BANKS-1:0] cnd_wr_ok_s0      = bt_wr_cnd & {BANKS{bt_wck_cnd}} & ~cnd_col_block_s0 &
                                       ~cnd_wr_ap_hold_s0;
  wire [BANKS-1:0] cnd_mwr_ok_s0     = bt_mwr_cnd & {BANKS{bt_wck_cnd}} & ~cnd_col_block_s0 &
                                       ~cnd_wr_ap_hold_s0 & ~cnd_mwr_now_s0;
  wire [BANKS-1:0] cnd_act_ok_s0     = cnd_act_base_s0 & {BANKS{!cnd_act_hold_s0}} &
                                       ~({BANKS{cnd_bg_pref_s0}} & cnd_bg_avoid_s0);

  // A batch end that waits for the batch's own claims neither opens nor closes rows of its
  // direction, other than in its reserved banks, so that the claims run out. A forced PREpb
  // would reserve one more bank, and new promoted entries could then hold the batch for good.
  // The next direction may still open rows ahead. A bank reserved for one queue takes no ACT of
  // the other.
  wire [BANKS-1:0] cnd_rd_shut_s0    = {BANKS{mode_closing_s2 && !mode_wr_s2}} & ~page_resv_rd_s2;
  wire [BANKS-1:0] cnd_wr_shut_s0    = {BANKS{mode_closing_s2 && mode_wr_s2}} & ~page_resv_wr_s2;
  wire [BANKS-1:0] cnd_rd_act_ok_s0  = cnd_act_ok_s0 & ~page_resv_wr_s2 & ~cnd_rd_shut_s0;
  wire [BANKS-1:0] cnd_wr_act_ok_s0  = cnd_act_ok_s0 & ~page_resv_rd_s2 & ~cnd_wr_shut_s0;
  // Candidacy in the cycle of a change of direction still sees the old direction's closes and
  // hits, and the pick would use them in the first cycle of the new batch. A younger promoted
  // write could then close the row that the oldest promoted write hits, so no PREpb candidate
  // is taken in that cycle.
  wire [BANKS-1:0] cnd_pre_plain_s0  = bt_pre_cnd & bt_open & ~msk_busy_bank_s2 & ~cnd_col_busy_s0 &
                                       ~page_fresh_s1 & ~pend_bank_s1 & {BANKS{!mode_switch_s1}};
  wire [BANKS-1:0] cnd_pre_forced_s0 = bt_pre_cnd & bt_open & ~msk_busy_bank_s2 & page_closing_s1 &
                                       {BANKS{!mode_switch_s1}};
  wire [BANKS-1:0] cnd_rd_pre_plain_s0  = cnd_pre_plain_s0 & ~cnd_rd_shut_s0;
  wire [BANKS-1:0] cnd_wr_pre_plain_s0  = cnd_pre_plain_s0 & ~cnd_wr_shut_s0;
  wire [BANKS-1:0] cnd_rd_pre_forced_s0 = cnd_pre_forced_s0 & ~cnd_rd_shut_s0;
  wire [BANKS-1:0] cnd_wr_pre_forced_s0 = cnd_pre_forced_s0 & ~cnd_wr_shut_s0;
  wire             cnd_row_en_s0     = page_traffic_en_s1 && !msk_all_s2;
  wire [BANKS-1:0] cnd_rd_ph0_s0     = bt_rd_cnd_ph0 & {BANKS{bt_wck_cnd_ph0}};
  wire [BANKS-1:0] cnd_wr_ph0_s0     = bt_wr_cnd_ph0 & {BANKS{bt_wck_cnd_ph0}};
  wire [BANKS-1:0] cnd_mwr_ph0_s0    = bt_mwr_cnd_ph0 & {BANKS{bt_wck_cnd_ph0}};

  // channel spacings and phases of the pick
  wire                phs_act_ph1_s1;
  wire                phs_rd_ph1_s1;
  wire                phs_wr_ph1_s1;
  wire                phs_ph0_bg_vld_s1;
  wire [PDC_BG_W-1:0] phs_ph0_bg_s1;
  wire                phs_col_bg_vld_s1;
  wire                phs_row_kill_s1;
  wire                phs_col_kill_s1;
  wire                pck_act_mask_s1 = msk_act_s2 || !phs_act_ph1_s1;

  wire [RDQ_DEPTH-1:0]  pck_rd_col_win_s1;
  wire                  pck_rd_col_any_s1;
  wire [PDC_BANK_W-1:0] pck_rd_col_bank_s1;
  wire [RDQ_DEPTH-1:0]  pck_rd_row_win_s1;
  wire                  pck_rd_row_any_s1;
  wire                  pck_rd_row_forced_s1;
  wire                  pck_rd_row_act_any_s1;
  wire [PDC_BANK_W-1:0] pck_rd_row_bank_s1;
  wire [WRQ_DEPTH-1:0]  pck_wr_col_win_s1;
  wire                  pck_wr_col_any_s1;
  wire [PDC_BANK_W-1:0] pck_wr_col_bank_s1;
  wire [WRQ_DEPTH-1:0]  pck_wr_row_win_s1;
  wire                  pck_wr_row_any_s1;
  wire                  pck_wr_row_forced_s1;
  wire                  pck_wr_row_act_any_s1;
  wire [PDC_BANK_W-1:0] pck_wr_row_bank_s1;
  wire                  pck_rd_col_ph0_s1;
  wire                  pck_rd_row_act_s1;
  wire                  pck_rd_row_ph0_s1;
  wire                  pck_wr_col_ph0_s1;
  wire                  pck_wr_row_act_s1;
  wire                  pck_wr_row_ph0_s1;

  pdc_sched_pick #(
    .DEPTH(RDQ_DEPTH)
  ) u_pick_rd (
    .clk                (clk),
    .rst_n              (rst_n),
    .ent_vld            (rdq_vld),
    .ent_dep_clr        (rdq_dep_clr),
    .ent_bank           (rdq_bank),
    .ent_hit            (rdq_hit),
    .ent_crit           (rdq_crit),
    .ent_prom           (rdq_prom),
    .ent_urg            (rdq_urg),
    .ent_older          (rdq_older),
    .ent_sel            ({RDQ_DEPTH{1'b1}}),
    .ent_pend           (sch_rd_pend_s0),
    .ent_two            (sch_rd_two_s0),
    .cnd_col_ok_sel_s0  (cnd_rd_ok_s0),
    .cnd_col_ok_other_s0({PDC_NUM_BANKS{1'b0}}),
    .cnd_act_ok_s0      (cnd_rd_act_ok_s0),
    .cnd_pre_plain_s0   (cnd_rd_pre_plain_s0),
    .cnd_pre_forced_s0  (cnd_rd_pre_forced_s0),
    .cnd_col_ph0_sel_s0 (cnd_rd_ph0_s0),
    .cnd_col_ph0_other_s0({PDC_NUM_BANKS{1'b0}}),
    .cnd_act_ph0_s0     (bt_act_cnd_ph0),
    .cnd_pre_ph0_s0     (bt_pre_cnd_ph0),
    .cnd_act_ph0_first_s0(sch_closed_policy_s1),
    .cnd_ent_mask_s0    ((gnt_col_rd_s2 & ~sch_rd_two_s0) | gnt_row_rd_s2),
    .cnd_pend_block_s0  (pend_block_s0),
    .cnd_two_hold_s0    (cnd_rd_two_hold_s0),
    .cnd_ph0_late_s0    (cnd_ph0_late_s0),
    .cnd_col_en_s0      (cnd_row_en_s0 && !mode_wr_s2),
    .cnd_pend_en_s0     (!mode_wr_s2),
    .cnd_row_en_s0      (cnd_row_en_s0),
    .pck_ent_mask_s1    (gnt_col_rd_s2 | gnt_row_rd_s2 |
                         (sch_rd_first_drop_q & {RDQ_DEPTH{!page_traffic_en_s1}})),
    .pck_col_en_s1      (page_traffic_en_s1),
    .pck_col_bg_vld_s1  (msk_col_data_s2),
    .pck_col_bg_s1      (gnt_col_bank_s2[PDC_BANK_W-1 -: PDC_BG_W]),
    .pck_col_bank_s1    (gnt_col_bank_s2),
    .pck_row_bank_vld_s1(gnt_row_bank_vld_s2),
    .pck_row_bank_s1    (gnt_row_bank_s2),
    .pck_act_mask_s1    (pck_act_mask_s1),
    .pck_row_mask_s1    (msk_all_s2 || !page_traffic_en_s1),
    .pck_ph0_bg_vld_s1  (phs_ph0_bg_vld_s1),
    .pck_ph0_bg_s1      (phs_ph0_bg_s1),
    .pck_late_bg_vld_s1 (phs_col_bg_vld_s1),
    .pck_row_base_s1    (sch_rd_rank_s2),
    .pck_col_win_s1     (pck_rd_col_win_s1),
    .pck_col_any_s1     (pck_rd_col_any_s1),
    .pck_col_bank_win_s1(pck_rd_col_bank_s1),
    .pck_col_ph0_win_s1 (pck_rd_col_ph0_s1),
    .pck_row_win_s1     (pck_rd_row_win_s1),
    .pck_row_any_s1     (pck_rd_row_any_s1),
    .pck_row_forced_s1  (pck_rd_row_forced_s1),
    .pck_row_act_any_s1 (pck_rd_row_act_any_s1),
    .pck_row_bank_win_s1(pck_rd_row_bank_s1),
    .pck_row_act_win_s1 (pck_rd_row_act_s1),
    .pck_row_ph0_win_s1 (pck_rd_row_ph0_s1)
  );

  pdc_sched_pick #(
    .DEPTH(WRQ_DEPTH)
  ) u_pick_wr (
    .clk                (clk),
    .rst_n              (rst_n),
    .ent_vld            (wrq_vld),
    .ent_dep_clr        (wrq_dep_clr),
    .ent_bank           (wrq_bank),
    .ent_hit            (wrq_hit),
    .ent_crit           ({WRQ_DEPTH{1'b0}}),
    .ent_prom           (wrq_prom),
    .ent_urg            (wrq_urg),
    .ent_older          (wrq_older),
    .ent_sel            (sch_wr_full_next_s0),
    .ent_pend           (sch_wr_pend_s0),
    .ent_two            (sch_wr_two_s0),
    .cnd_col_ok_sel_s0  (cnd_wr_ok_s0),
    .cnd_col_ok_other_s0(cnd_mwr_ok_s0),
    .cnd_act_ok_s0      (cnd_wr_act_ok_s0),
    .cnd_pre_plain_s0   (cnd_wr_pre_plain_s0),
    .cnd_pre_forced_s0  (cnd_wr_pre_forced_s0),
    .cnd_col_ph0_sel_s0 (cnd_wr_ph0_s0),
    .cnd_col_ph0_other_s0(cnd_mwr_ph0_s0),
    .cnd_act_ph0_s0     (bt_act_cnd_ph0),
    .cnd_pre_ph0_s0     (bt_pre_cnd_ph0),
    .cnd_act_ph0_first_s0(sch_closed_policy_s1),
    .cnd_ent_mask_s0    ((gnt_col_wr_s2 & ~sch_wr_two_s0) | gnt_row_wr_s2),
    .cnd_pend_block_s0  (pend_block_s0),
    .cnd_two_hold_s0    (cnd_wr_two_hold_s0),
    .cnd_ph0_late_s0    (cnd_ph0_late_s0),
    .cnd_col_en_s0      (cnd_row_en_s0 && mode_wr_s2),
    .cnd_pend_en_s0     (mode_wr_s2),
    .cnd_row_en_s0      (cnd_row_en_s0),
    .pck_ent_mask_s1    (gnt_col_wr_s2 | gnt_row_wr_s2 |
                         (sch_wr_first_drop_q & {WRQ_DEPTH{!page_traffic_en_s1}})),
    .pck_col_en_s1      (page_traffic_en_s1),
    .pck_col_bg_vld_s1  (msk_col_data_s2),
    .pck_col_bg_s1      (gnt_col_bank_s2[PDC_BANK_W-1 -: PDC_BG_W]),
    .pck_col_bank_s1    (gnt_col_bank_s2),
    .pck_row_bank_vld_s1(gnt_row_bank_vld_s2),
    .pck_row_bank_s1    (gnt_row_bank_s2),
    .pck_act_mask_s1    (pck_act_mask_s1),
    .pck_row_mask_s1    (msk_all_s2 || !page_traffic_en_s1),
    .pck_ph0_bg_vld_s1  (phs_ph0_bg_vld_s1),
    .pck_ph0_bg_s1      (phs_ph0_bg_s1),
    .pck_late_bg_vld_s1 (phs_col_bg_vld_s1),
    .pck_row_base_s1    (sch_wr_rank_s2),
    .pck_col_win_s1     (pck_wr_col_win_s1),
    .pck_col_any_s1     (pck_wr_col_any_s1),
    .pck_col_bank_win_s1(pck_wr_col_bank_s1),
    .pck_col_ph0_win_s1 (pck_wr_col_ph0_s1),
    .pck_row_win_s1     (pck_wr_row_win_s1),
    .pck_row_any_s1     (pck_wr_row_any_s1),
    .pck_row_forced_s1  (pck_wr_row_forced_s1),
    .pck_row_act_any_s1 (pck_wr_row_act_any_s1),
    .pck_row_bank_win_s1(pck_wr_row_bank_s1),
    .pck_row_act_win_s1 (pck_wr_row_act_s1),
    .pck_row_ph0_win_s1 (pck_wr_row_ph0_s1)
  );

  //--------------------------------------------------------------------------------------------
  // Grant choice
  //--------------------------------------------------------------------------------------------

  // ZQ latch among the sequencer's MPC commands, which the engine spaces apart
  localparam integer MPC_ARG_W = 8;

  wire sch_seq_zq_latch = (seq_cmd_arg[MPC_ARG_W-1:0] == PDC_MPC_ZQ_LATCH);

  wire                  gnt_none_s1;
  wire                  gnt_new_col_rd_s1;
  wire                  gnt_new_col_wr_s1;
  wire                  gnt_new_col_cas_s1;
  wire                  gnt_new_col_seq_s1;
  wire                  gnt_new_row_rdq_s1;
  wire                  gnt_new_row_wrq_s1;
  wire                  gnt_new_row_cmd_s1;
  wire                  gnt_new_row_seq_s1;
  wire [PDC_OP_W-1:0]   gnt_cmd_op_s1;
  wire [PDC_BANK_W-1:0] gnt_cmd_bank_s1;
  wire                  gnt_cmd_ap_s1;

  pdc_sched_grant #(
    .RDQ_DEPTH(RDQ_DEPTH),
    .WRQ_DEPTH(WRQ_DEPTH)
  ) u_grant (
    .clk                 (clk),
    .rst_n               (rst_n),
    .seq_cmd_valid       (seq_cmd_valid),
    .seq_cmd_op          (seq_cmd_op),
    .seq_cmd_bank        (seq_cmd_bank),
    .seq_cmd_arg         (seq_cmd_arg),
    .seq_cmd_ap          (seq_cmd_ap),
    .seq_cmd_zq_latch    (sch_seq_zq_latch),
    .seq_cmd_tag         (seq_cmd_tag),
    .bt_pre_rdy          (bt_pre_rdy),
    .bt_ref_rdy          (bt_ref_rdy),
    .bt_op_rdy           (bt_op_rdy),
    .bt_zql_rdy          (bt_zql_rdy),
    .bt_wck_on           (bt_wck_on),
    .gnt_traffic_en_s1   (page_traffic_en_s1),
    .msk_any_issue_s2    (msk_any_issue_s2),
    .msk_row_slot_s2     (msk_row_slot_s2),
    .mode_wr_s2          (mode_wr_s2),
    .mode_prep_s2        (mode_prep_s2),
    .mode_switch_s1      (mode_switch_s1),
    .pend_any_s1         (pend_any_s1),
    .sum_col_hit_s1      (sum_col_hit_s1),
    .cnd_ap_last_s1      (cnd_ap_last_s0),
    .pck_rd_col_win_s1   (pck_rd_col_win_s1),
    .pck_rd_col_any_s1   (pck_rd_col_any_s1),
    .pck_rd_col_bank_s1  (pck_rd_col_bank_s1),
    .pck_rd_row_win_s1   (pck_rd_row_win_s1),
    .pck_rd_row_any_s1   (pck_rd_row_any_s1),
    .pck_rd_row_forced_s1(pck_rd_row_forced_s1),
    .pck_rd_row_bank_s1  (pck_rd_row_bank_s1),
    .pck_wr_col_win_s1   (pck_wr_col_win_s1),
    .pck_wr_col_any_s1   (pck_wr_col_any_s1),
    .pck_wr_col_bank_s1  (pck_wr_col_bank_s1),
    .pck_wr_row_win_s1   (pck_wr_row_win_s1),
    .pck_wr_row_any_s1   (pck_wr_row_any_s1),
    .pck_wr_row_forced_s1(pck_wr_row_forced_s1),
    .pck_wr_row_bank_s1  (pck_wr_row_bank_s1),
    .pck_rd_row_act_s1   (pck_rd_row_act_s1),
    .pck_wr_row_act_s1   (pck_wr_row_act_s1),
    .pck_rd_row_act_any_s1(pck_rd_row_act_any_s1),
    .pck_wr_row_act_any_s1(pck_wr_row_act_any_s1),
    .phs_rd_ph1_s1       (phs_rd_ph1_s1),
    .phs_wr_ph1_s1       (phs_wr_ph1_s1),
    .phs_row_kill_s1     (phs_row_kill_s1),
    .phs_col_kill_s1     (phs_col_kill_s1),
    .page_ref_cand_s1    (page_ref_cand_s1),
    .page_ref_op_s1      (page_ref_op_s1),
    .page_ref_bank_s1    (page_ref_bank_s1),
    .page_ref_pair_s1    (page_ref_pair_s1),
    .page_ref_urgent_s1  (page_ref_urgent_s1),
    .page_ref_due_s1     (page_ref_due_s1),
    .page_idle_cand_s1   (page_idle_cand_s1),
    .page_idle_bank_s1   (page_idle_bank_s1),
    .iss_row_go_s2       (iss_row_go_s2),
    .iss_row_op_s2       (iss_row_op_s2),
    .iss_row_bank_s2     (iss_row_bank_s2),
    .iss_row_row_s2      (iss_row_row_s2),
    .iss_row_phase_s2    (iss_row_phase_s2),
    .gnt_none_s1         (gnt_none_s1),
    .gnt_new_col_rd_s1   (gnt_new_col_rd_s1),
    .gnt_new_col_wr_s1   (gnt_new_col_wr_s1),
    .gnt_new_col_cas_s1  (gnt_new_col_cas_s1),
    .gnt_new_col_seq_s1  (gnt_new_col_seq_s1),
    .gnt_new_row_rdq_s1  (gnt_new_row_rdq_s1),
    .gnt_new_row_wrq_s1  (gnt_new_row_wrq_s1),
    .gnt_new_row_cmd_s1  (gnt_new_row_cmd_s1),
    .gnt_new_row_seq_s1  (gnt_new_row_seq_s1),
    .gnt_cmd_op_s1       (gnt_cmd_op_s1),
    .gnt_cmd_bank_s1     (gnt_cmd_bank_s1),
    .gnt_cmd_ap_s1       (gnt_cmd_ap_s1),
    .gnt_col_kind_s2     (gnt_col_kind_s2),
    .gnt_col_rd_s2       (gnt_col_rd_s2),
    .gnt_col_wr_s2       (gnt_col_wr_s2),
    .gnt_col_bank_s2     (gnt_col_bank_s2),
    .gnt_row_kind_s2     (gnt_row_kind_s2),
    .gnt_row_rd_s2       (gnt_row_rd_s2),
    .gnt_row_wr_s2       (gnt_row_wr_s2),
    .gnt_row_op_s2       (gnt_row_op_s2),
    .gnt_op_hot_s2       (gnt_op_hot_s2),
    .gnt_row_bank_s2     (gnt_row_bank_s2),
    .gnt_row_ap_s2       (gnt_row_ap_s2),
    .gnt_seq_op_s2       (gnt_seq_op_s2),
    .gnt_seq_bank_s2     (gnt_seq_bank_s2),
    .gnt_seq_arg_s2      (gnt_seq_arg_s2),
    .gnt_seq_ap_s2       (gnt_seq_ap_s2),
    .gnt_seq_tag_s2      (gnt_seq_tag_s2),
    .gnt_p2_valid_s2     (gnt_p2_valid_s2),
    .gnt_p2_op_s2        (gnt_p2_op_s2),
    .gnt_p2_bank_s2      (gnt_p2_bank_s2),
    .gnt_p2_row_s2       (gnt_p2_row_s2),
    .gnt_p2_phase_s2     (gnt_p2_phase_s2),
    .gnt_p2_seq_s2       (gnt_p2_seq_s2),
    .gnt_col_data_s2     (gnt_col_data_s2),
    .gnt_col_bank_hot_s2 (gnt_col_bank_hot_s2),
    .gnt_row_queue_s2    (gnt_row_queue_s2),
    .gnt_row_bank_vld_s2 (gnt_row_bank_vld_s2),
    .gnt_row_refpb_s2    (gnt_row_refpb_s2),
    .gnt_row_mrw1_s2     (gnt_row_mrw1_s2),
    .gnt_all_s2          (gnt_all_s2),
    .gnt_row_bank_hot_s2 (gnt_row_bank_hot_s2),
    .gnt_p2_bank_hot_s2  (gnt_p2_bank_hot_s2)
  );

  //--------------------------------------------------------------------------------------------
  // Phases of the grants
  //--------------------------------------------------------------------------------------------

  pdc_sched_phase u_phase (
    .clk              (clk),
    .rst_n            (rst_n),
    .tim              (tim),
    .iss_act1_s2      (msk_act1_s2),
    .iss_two_part_s2  (msk_row_slot_s2),
    .iss_rd_s2        (gnt_col_kind_s2 == PDC_SCH_COL_RD),
    .iss_wr_s2        (gnt_col_kind_s2 == PDC_SCH_COL_WR),
    .iss_col_bg_s2    (gnt_col_bank_s2[PDC_BANK_W-1 -: PDC_BG_W]),
    .iss_col_go_s2    (iss_col_go_s2),
    .iss_row_go_s2    (iss_row_go_s2),
    .phs_act_ph1_s1   (phs_act_ph1_s1),
    .phs_rd_ph1_s1    (phs_rd_ph1_s1),
    .phs_wr_ph1_s1    (phs_wr_ph1_s1),
    .phs_ph0_bg_vld_s1(phs_ph0_bg_vld_s1),
    .phs_ph0_bg_s1    (phs_ph0_bg_s1),
    .phs_col_bg_vld_s1(phs_col_bg_vld_s1),
    .gnt_new_col_rd_s1 (gnt_new_col_rd_s1),
    .gnt_new_col_wr_s1 (gnt_new_col_wr_s1),
    .gnt_new_col_cas_s1(gnt_new_col_cas_s1),
    .gnt_new_col_seq_s1(gnt_new_col_seq_s1),
    .gnt_new_row_rdq_s1(gnt_new_row_rdq_s1),
    .gnt_new_row_wrq_s1(gnt_new_row_wrq_s1),
    .gnt_new_row_cmd_s1(gnt_new_row_cmd_s1),
    .gnt_new_row_seq_s1(gnt_new_row_seq_s1),
    .gnt_cmd_op_s1     (gnt_cmd_op_s1),
    .gnt_cmd_bank_s1   (gnt_cmd_bank_s1),
    .gnt_cmd_ap_s1     (gnt_cmd_ap_s1),
    .pck_rd_col_ph0_s1(pck_rd_col_ph0_s1),
    .pck_wr_col_ph0_s1(pck_wr_col_ph0_s1),
    .pck_rd_row_act_s1(pck_rd_row_act_s1),
    .pck_rd_row_ph0_s1(pck_rd_row_ph0_s1),
    .pck_wr_row_act_s1(pck_wr_row_act_s1),
    .pck_wr_row_ph0_s1(pck_wr_row_ph0_s1),
    .seq_cmd_op       (seq_cmd_op),
    .seq_cmd_bank     (seq_cmd_bank),
    .seq_cmd_zq_latch (sch_seq_zq_latch),
    .seq_cmd_ap       (seq_cmd_ap),
    .bt_pre_rdy_ph0   (bt_pre_rdy_ph0),
    .bt_ref_rdy_ph0   (bt_ref_rdy_ph0),
    .bt_op_rdy_ph0    (bt_op_rdy_ph0),
    .bt_zql_rdy_ph0   (bt_zql_rdy_ph0),
    .phs_row_kill_s1  (phs_row_kill_s1),
    .phs_col_kill_s1  (phs_col_kill_s1),
    .phs_row_phase_s2 (gnt_row_phase_s2),
    .phs_col_phase_s2 (gnt_col_phase_s2)
  );

  // Whether a row grant of each queue is claimed, registered with the grant. The pick of the
  // current direction ranks promoted and critical entries first, so any such candidate marks
  // its winner. The other direction ranks by age, where promoted entries are the oldest, and a
  // row it opens ahead is claimed while a promoted entry of its queue waits. Critical reads do
  // not claim rows opened ahead, because those rows would then hold the write batch that the
  // display bound counts on ending.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gnt_rd_forced_s2 <= 1'b0;
      gnt_wr_forced_s2 <= 1'b0;
    end else begin
      gnt_rd_forced_s2 <= mode_wr_s2 ? sum_prom_rd_s1 : pck_rd_row_forced_s1;
      gnt_wr_forced_s2 <= mode_wr_s2 ? pck_wr_row_forced_s1 : sum_prom_wr_s1;
    end
  end

  // Forced queue PREpb in the issue stage, which reserves its bank. A queue row grant is a
  // PREpb when its bank is open, as the issue stage decides.
  assign gnt_pre_rd_s2 = gnt_rd_forced_s2 && (gnt_row_kind_s2 == PDC_SCH_ROW_RDQ) &&
                         bt_open[gnt_row_bank_s2];
  assign gnt_pre_wr_s2 = gnt_wr_forced_s2 && (gnt_row_kind_s2 == PDC_SCH_ROW_WRQ) &&
                         bt_open[gnt_row_bank_s2];

  // Idle report. Refresh urgency is left out on purpose. A power request must be able to wait
  // for refresh room, which is what ends the urgency, and power-down reads ref_due itself.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_idle <= 1'b0;
    end else begin
      sched_idle <= (rdq_count == {$clog2(RDQ_DEPTH+1){1'b0}}) &&
                    (wrq_count == {$clog2(WRQ_DEPTH+1){1'b0}}) &&
                    !msk_any_issue_s2 && gnt_none_s1 && !msk_row_slot_s2 && !dfi_inflight;
    end
  end

endmodule
