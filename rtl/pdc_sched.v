// Command scheduler of one channel
//
// Commands take three cycles from queue state to the PHY. Candidacy registers, per entry, whether
// it could send a column or row command two cycles later. The pick ranks those candidates with
// refresh and the sequencer and registers at most one row and one column grant with its bank.
// The issue stage muxes the entry fields, places both commands in their phases and loads the
// timers. Every stage masks what the grant in the issue stage is about to change, so a stale
// view only ever holds a command back.
module pdc_sched #(
  parameter integer RDQ_DEPTH = 48,
  parameter integer WRQ_DEPTH = 32
) (
  clk,
  rst_n,
  cfg,
  tim,
  ch_init_done,
  own_traffic,
  own_refresh,
  dfi_inflight,
  pwr_clk_stop,
  dram_reset_n,
  rdq_vld,
  rdq_dep_clr,
  rdq_bank,
  rdq_row,
  rdq_col,
  rdq_tag,
  rdq_hit,
  rdq_crit,
  rdq_prom,
  rdq_urg,
  rdq_older,
  rdq_count,
  wrq_vld,
  wrq_dep_clr,
  wrq_bank,
  wrq_row,
  wrq_col,
  wrq_hit,
  wrq_prom,
  wrq_urg,
  wrq_older,
  wrq_count,
  wrq_full,
  wrq_flush,
  sch_rd_issue,
  sch_wr_issue,
  sch_act_valid,
  sch_act_bank,
  sch_act_row,
  sch_pre_valid,
  sch_pre_bank,
  sch_pre_all,
  sch_cmd_valid_ph0,
  sch_cmd_op_ph0,
  sch_cmd_bank_ph0,
  sch_cmd_row_ph0,
  sch_cmd_col_ph0,
  sch_cmd_ap_ph0,
  sch_cmd_tag_ph0,
  sch_cmd_widx_ph0,
  sch_cmd_valid_ph1,
  sch_cmd_op_ph1,
  sch_cmd_bank_ph1,
  sch_cmd_row_ph1,
  sch_cmd_col_ph1,
  sch_cmd_ap_ph1,
  sch_cmd_tag_ph1,
  sch_cmd_widx_ph1,
  seq_cmd_valid,
  seq_cmd_op,
  seq_cmd_bank,
  seq_cmd_arg,
  seq_cmd_ap,
  seq_cmd_tag,
  seq_cmd_ready,
  ch_mr4_valid,
  ch_mr4_code,
  ref_seq_ok,
  ref_due,
  ref_overflow,
  mr4_alarm,
  sched_idle,
  sch_pipe_busy,
  sch_pwr_state,
  sch_wck_on,
  sch_banks_idle
);

`include "pdc_params.vh"
`include "pdc_dfi.vh"
`include "pdc_regmap.vh"

  input                                         clk;
  input                                         rst_n;
  input      [PDC_CFG_W-1:0]                    cfg;
  input      [PDC_TV_W-1:0]                     tim;

  // channel state
  input                                         ch_init_done;
  input                                         own_traffic;
  input                                         own_refresh;
  input                                         dfi_inflight;
  input                                         pwr_clk_stop;
  input                                         dram_reset_n;

  // read queue
  input      [RDQ_DEPTH-1:0]                    rdq_vld;
  input      [RDQ_DEPTH-1:0]                    rdq_dep_clr;
  input      [RDQ_DEPTH*PDC_BANK_W-1:0]         rdq_bank;
  input      [RDQ_DEPTH*PDC_ROW_W-1:0]          rdq_row;
  input      [RDQ_DEPTH*PDC_COL_W-1:0]          rdq_col;
  input      [RDQ_DEPTH*(PDC_TAG_W-1)-1:0]      rdq_tag;
  input      [RDQ_DEPTH-1:0]                    rdq_hit;
  input      [RDQ_DEPTH-1:0]                    rdq_crit;
  input      [RDQ_DEPTH-1:0]                    rdq_prom;
  input      [RDQ_DEPTH*PDC_URG_W-1:0]          rdq_urg;
  input      [RDQ_DEPTH*RDQ_DEPTH-1:0]          rdq_older;
  input      [$clog2(RDQ_DEPTH+1)-1:0]          rdq_count;

  // write queue
  input      [WRQ_DEPTH-1:0]                    wrq_vld;
  input      [WRQ_DEPTH-1:0]                    wrq_dep_clr;
  input      [WRQ_DEPTH*PDC_BANK_W-1:0]         wrq_bank;
  input      [WRQ_DEPTH*PDC_ROW_W-1:0]          wrq_row;
  input      [WRQ_DEPTH*PDC_COL_W-1:0]          wrq_col;
  input      [WRQ_DEPTH-1:0]                    wrq_hit;
  input      [WRQ_DEPTH-1:0]                    wrq_prom;
  input      [WRQ_DEPTH*PDC_URG_W-1:0]          wrq_urg;
  input      [WRQ_DEPTH*WRQ_DEPTH-1:0]          wrq_older;
  input      [$clog2(WRQ_DEPTH+1)-1:0]          wrq_count;
  input      [WRQ_DEPTH-1:0]                    wrq_full;
  input      [WRQ_DEPTH-1:0]                    wrq_flush;

  // issue report to the queues
  output     [RDQ_DEPTH-1:0]                    sch_rd_issue;
  output     [WRQ_DEPTH-1:0]                    sch_wr_issue;
  output                                        sch_act_valid;
  output     [PDC_BANK_W-1:0]                   sch_act_bank;
  output     [PDC_ROW_W-1:0]                    sch_act_row;
  output                                        sch_pre_valid;
  output     [PDC_BANK_W-1:0]                   sch_pre_bank;
  output                                        sch_pre_all;

  // command slots to pdc_dfi_if
  output                                        sch_cmd_valid_ph0;
  output     [PDC_OP_W-1:0]                     sch_cmd_op_ph0;
  output     [PDC_BANK_W-1:0]                   sch_cmd_bank_ph0;
  output     [PDC_ROW_W-1:0]                    sch_cmd_row_ph0;
  output     [PDC_COL_W-1:0]                    sch_cmd_col_ph0;
  output                                        sch_cmd_ap_ph0;
  output     [PDC_TAG_W-1:0]                    sch_cmd_tag_ph0;
  output     [PDC_WIDX_W-1:0]                   sch_cmd_widx_ph0;
  output                                        sch_cmd_valid_ph1;
  output     [PDC_OP_W-1:0]                     sch_cmd_op_ph1;
  output     [PDC_BANK_W-1:0]                   sch_cmd_bank_ph1;
  output     [PDC_ROW_W-1:0]                    sch_cmd_row_ph1;
  output     [PDC_COL_W-1:0]                    sch_cmd_col_ph1;
  output                                        sch_cmd_ap_ph1;
  output     [PDC_TAG_W-1:0]                    sch_cmd_tag_ph1;
  output     [PDC_WIDX_W-1:0]                   sch_cmd_widx_ph1;

  // sequencer port
  input                                         seq_cmd_valid;
  input      [PDC_OP_W-1:0]                     seq_cmd_op;
  input      [PDC_BANK_W-1:0]                   seq_cmd_bank;
  input      [PDC_ROW_W-1:0]                    seq_cmd_arg;
  input                                         seq_cmd_ap;
  input      [PDC_TAG_W-1:0]                    seq_cmd_tag;
  output                                        seq_cmd_ready;

  // refresh and temperature
  input                                         ch_mr4_valid;
  input      [2:0]                              ch_mr4_code;
  output                                        ref_seq_ok;
  output                                        ref_due;
  output                                        ref_overflow;
  output                                        mr4_alarm;

  // state for the power manager
  output reg                                    sched_idle;
  output                                        sch_pipe_busy;
  output     [1:0]                              sch_pwr_state;
  output                                        sch_wck_on;
  output                                        sch_banks_idle;


  localparam integer N = RDQ_DEPTH;
  localparam integer M = WRQ_DEPTH;

  // column grant kinds
  localparam [2:0] COL_NONE = 3'd0;
  localparam [2:0] COL_RD   = 3'd1;
  localparam [2:0] COL_WR   = 3'd2;
  localparam [2:0] COL_CAS  = 3'd3;
  localparam [2:0] COL_SEQ  = 3'd4;

  // row grant kinds
  localparam [2:0] ROW_NONE = 3'd0;
  localparam [2:0] ROW_RDQ  = 3'd1;
  localparam [2:0] ROW_WRQ  = 3'd2;
  localparam [2:0] ROW_CMD  = 3'd3;
  localparam [2:0] ROW_SEQ  = 3'd4;

  // row ranks, higher wins
  localparam [3:0] RANK_REF_URGENT = 4'd9;
  localparam [3:0] RANK_REF_DUE    = 4'd6;
  localparam [3:0] RANK_LOW        = 4'd0;

  wire [1:0] cfg_policy   = cfg[PDC_CFG_SCHED_PAGE_POLICY_MSB:PDC_CFG_SCHED_PAGE_POLICY_LSB];
  wire [7:0] cfg_adapt_min = cfg[PDC_CFG_SCHED_PAGE_ADAPT_MIN_MSB:PDC_CFG_SCHED_PAGE_ADAPT_MIN_LSB];
  wire [7:0] cfg_adapt_max = cfg[PDC_CFG_SCHED_PAGE_ADAPT_MAX_MSB:PDC_CFG_SCHED_PAGE_ADAPT_MAX_LSB];
  wire [3:0] cfg_adapt_step =
    cfg[PDC_CFG_SCHED_PAGE_ADAPT_STEP_MSB:PDC_CFG_SCHED_PAGE_ADAPT_STEP_LSB];
  wire [5:0] cfg_wr_hi    = cfg[PDC_CFG_SCHED_WM_WR_HI_MSB:PDC_CFG_SCHED_WM_WR_HI_LSB];
  wire [5:0] cfg_wr_lo    = cfg[PDC_CFG_SCHED_WM_WR_LO_MSB:PDC_CFG_SCHED_WM_WR_LO_LSB];
  wire [5:0] cfg_rd_batch = cfg[PDC_CFG_SCHED_WM_RD_BATCH_MSB:PDC_CFG_SCHED_WM_RD_BATCH_LSB];
  wire [5:0] cfg_wr_batch = cfg[PDC_CFG_SCHED_WM_WR_BATCH_MSB:PDC_CFG_SCHED_WM_WR_BATCH_LSB];

  //--------------------------------------------------------------------------------------------
  // Timing engine and refresh
  //--------------------------------------------------------------------------------------------

  // While the DRAM reset pin is low the device closes every bank and stops WCK. We register the
  // pin and hold the engine in that state, and show it to the queues and open-row tables as a
  // precharge-all, so no row hit survives the reset.
  reg device_reset_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      device_reset_q <= 1'b0;
    end else begin
      device_reset_q <= !dram_reset_n;
    end
  end

  wire [PDC_NUM_BANKS-1:0] bt_pre_rdy_ph0;
  wire [PDC_NUM_BANKS-1:0] bt_pre_rdy;
  wire [PDC_NUM_BANKS-1:0] bt_ref_rdy_ph0;
  wire [PDC_NUM_BANKS-1:0] bt_ref_rdy;
  wire [PDC_NUM_BANKS-1:0] bt_act_cnd_ph0;
  wire [PDC_NUM_BANKS-1:0] bt_act_cnd;
  wire [PDC_NUM_BANKS-1:0] bt_pre_cnd_ph0;
  wire [PDC_NUM_BANKS-1:0] bt_pre_cnd;
  wire [PDC_NUM_BANKS-1:0] bt_rd_cnd_ph0;
  wire [PDC_NUM_BANKS-1:0] bt_rd_cnd;
  wire [PDC_NUM_BANKS-1:0] bt_wr_cnd_ph0;
  wire [PDC_NUM_BANKS-1:0] bt_wr_cnd;
  wire [PDC_NUM_BANKS-1:0] bt_mwr_cnd_ph0;
  wire [PDC_NUM_BANKS-1:0] bt_mwr_cnd;
  wire                     bt_wck_cnd_ph0;
  wire                     bt_wck_cnd;
  wire [PDC_NUM_BANKS-1:0] bt_rdap_cnd;
  wire [PDC_NUM_BANKS-1:0] bt_wrap_cnd;
  wire                     unused_ap_cnd = ^{bt_rdap_cnd, bt_wrap_cnd};
  wire [PDC_NUM_BANKS-1:0] bt_act_ph0;
  wire [PDC_NUM_BANKS-1:0] bt_act_ph1;
  wire [PDC_NUM_BANKS-1:0] bt_pre_ph0;
  wire [PDC_NUM_BANKS-1:0] bt_pre_ph1;
  wire [PDC_NUM_BANKS-1:0] bt_ref_ph0;
  wire [PDC_NUM_BANKS-1:0] bt_ref_ph1;
  wire [PDC_NUM_BANKS-1:0] bt_rd_ph0;
  wire [PDC_NUM_BANKS-1:0] bt_rd_ph1;
  wire [PDC_NUM_BANKS-1:0] bt_wr_ph0;
  wire [PDC_NUM_BANKS-1:0] bt_wr_ph1;
  wire [PDC_NUM_BANKS-1:0] bt_mwr_ph0;
  wire [PDC_NUM_BANKS-1:0] bt_mwr_ph1;
  wire [PDC_NUM_BANKS-1:0] bt_rdap_ph0;
  wire [PDC_NUM_BANKS-1:0] bt_rdap_ph1;
  wire [PDC_NUM_BANKS-1:0] bt_wrap_ph0;
  wire [PDC_NUM_BANKS-1:0] bt_wrap_ph1;
  wire [(1<<PDC_OP_W)-1:0] bt_op_rdy_ph0;
  wire [(1<<PDC_OP_W)-1:0] bt_op_rdy;
  wire [(1<<PDC_OP_W)-1:0] bt_op_ph0;
  wire [(1<<PDC_OP_W)-1:0] bt_op_ph1;
  wire                     bt_zql_rdy_ph0;
  wire                     bt_zql_rdy;
  wire                     bt_zql_ph0;
  wire                     bt_zql_ph1;
  wire                     bt_wck_on;
  wire                     bt_wck_ph0;
  wire                     bt_wck_ph1;
  wire [PDC_NUM_BANKS-1:0] bt_open;
  wire                     bt_banks_idle;
  wire [1:0]  bt_pwr_state;

  // granted commands of the issue stage by phase, for the timer loads
  wire                   iss_grant_valid_ph0;
  wire                   iss_grant_go_ph0;
  wire [PDC_OP_W-1:0]    iss_grant_op_ph0;
  wire [PDC_BANK_W-1:0]  iss_grant_bank_ph0;
  wire [PDC_ROW_W-1:0]   iss_grant_row_ph0;
  wire                   iss_grant_ap_ph0;
  wire                   iss_grant_pair_ph0;
  wire                   iss_grant_valid_ph1;
  wire                   iss_grant_go_ph1;
  wire [PDC_OP_W-1:0]    iss_grant_op_ph1;
  wire [PDC_BANK_W-1:0]  iss_grant_bank_ph1;
  wire [PDC_ROW_W-1:0]   iss_grant_row_ph1;
  wire                   iss_grant_ap_ph1;
  wire                   iss_grant_pair_ph1;

  pdc_bank_timing u_bank_timing (
    .clk          (clk),
    .rst_n        (rst_n),
    .tim          (tim),
    .pwr_clk_stop (pwr_clk_stop),
    .device_reset (device_reset_q),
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
    .bt_rdap_cnd   (bt_rdap_cnd),
    .bt_wrap_cnd   (bt_wrap_cnd),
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

  wire              ref_pb_want;
  wire              ref_ab_want;
  wire [3:0]        ref_bank;
  wire              ref_pair;
  wire              ref_urgent;
  wire              ref_positive;
  wire signed [10:0] ref_debt;
  reg               ref_pb_done;
  reg  [3:0]        ref_pb_bank;
  reg               ref_ab_done;

  pdc_refresh u_refresh (
    .clk         (clk),
    .rst_n       (rst_n),
    .cfg         (cfg),
    .tim         (tim),
    .ch_init_done(ch_init_done),
    .pwr_state   (bt_pwr_state),
    .ch_mr4_valid(ch_mr4_valid),
    .ch_mr4_code (ch_mr4_code),
    .ref_pb_done (ref_pb_done),
    .ref_pb_bank (ref_pb_bank),
    .ref_ab_done (ref_ab_done),
    .ref_pb_want (ref_pb_want),
    .ref_ab_want (ref_ab_want),
    .ref_bank    (ref_bank),
    .ref_pair    (ref_pair),
    .ref_urgent  (ref_urgent),
    .ref_positive(ref_positive),
    .ref_seq_ok  (ref_seq_ok),
    .ref_due     (ref_due),
    .ref_overflow(ref_overflow),
    .mr4_alarm   (mr4_alarm),
    .ref_debt    (ref_debt)
  );

  wire unused_debt = ^ref_debt;

  // read or write mode
  reg          wmode;
  reg  [5:0]   batch;

  //--------------------------------------------------------------------------------------------
  // Per-bank summaries of the queues, one cycle old
  //--------------------------------------------------------------------------------------------

  reg [15:0] colhit_r;
  reg [15:0] rdhit_r;
  reg [15:0] wrhit_r;
  reg [15:0] hitmulti_r;
  reg [15:0] forced_r;
  reg        rd_any_r;
  reg        wr_any_r;
  reg        crit_wait_r;
  reg        prom_rd_r;
  reg        prom_wr_r;
  reg        flush_r;

  reg [15:0] colhit_c;
  reg [15:0] rdhit_c;
  reg [15:0] wrhit_c;
  reg [15:0] hitmulti_c;
  reg [15:0] forced_c;
  reg [15:0] crit_miss_c;
  reg [15:0] crit_hit_c;
  reg [15:0] forced_hit_c;
  reg [15:0] wr_forced_hit_c;
  reg [15:0] wr_forced_c;
  reg [15:0] hot;

  integer e;
  always @(*) begin
    colhit_c = 16'd0;
    rdhit_c = 16'd0;
    forced_c = 16'd0;
    crit_miss_c = 16'd0;
    crit_hit_c = 16'd0;
    forced_hit_c = 16'd0;
    wr_forced_hit_c = 16'd0;
    wr_forced_c = 16'd0;
    for (e = 0; e < N; e = e + 1) begin
      hot = 16'd1 << rdq_bank[e*4 +: 4];
      if (rdq_vld[e] && rdq_dep_clr[e] && rdq_hit[e]) begin
        colhit_c = colhit_c | hot;
        if (rdq_crit[e]) begin
          crit_hit_c = crit_hit_c | hot;
        end
        if (rdq_crit[e] || rdq_prom[e]) begin
          forced_hit_c = forced_hit_c | hot;
        end
      end
      if (rdq_vld[e] && rdq_dep_clr[e] && !rdq_hit[e] && (rdq_crit[e] || rdq_prom[e])) begin
        forced_c = forced_c | hot;
      end
      if (rdq_vld[e] && !rdq_hit[e] && rdq_crit[e]) begin
        crit_miss_c = crit_miss_c | hot;
      end
    end
    rdhit_c = colhit_c;
    wrhit_c = 16'd0;
    for (e = 0; e < M; e = e + 1) begin
      hot = 16'd1 << wrq_bank[e*4 +: 4];
      if (wrq_vld[e] && wrq_dep_clr[e] && wrq_hit[e]) begin
        colhit_c = colhit_c | hot;
        wrhit_c = wrhit_c | hot;
      end
      if (wrq_vld[e] && wrq_dep_clr[e] && wrq_hit[e] && wrq_prom[e]) begin
        wr_forced_hit_c = wr_forced_hit_c | hot;
      end
      if (wrq_vld[e] && wrq_dep_clr[e] && !wrq_hit[e] && wrq_prom[e]) begin
        wr_forced_c = wr_forced_c | hot;
      end
    end
  end

  // Two or more hits per bank, as a sum of pairs in groups of eight. A running count over the
  // entries would be a chain of 80 stages.
  localparam integer HIT_GROUPS = (N + M + 7) / 8;

  genvar hb;
  generate
    for (hb = 0; hb < 16; hb = hb + 1) begin : g_hit_bank
      reg [HIT_GROUPS*8-1:0] hit_bank;
      reg [HIT_GROUPS-1:0]   group_any;
      reg [HIT_GROUPS-1:0]   group_two;
      reg                    multi;

      integer hg;
      integer hi;
      integer hj;
      always @(*) begin
        hit_bank = {HIT_GROUPS*8{1'b0}};
        for (hi = 0; hi < N; hi = hi + 1) begin
          hit_bank[hi] = rdq_vld[hi] && rdq_dep_clr[hi] && rdq_hit[hi] &&
                         (rdq_bank[hi*4 +: 4] == hb);
        end
        for (hi = 0; hi < M; hi = hi + 1) begin
          hit_bank[N + hi] = wrq_vld[hi] && wrq_dep_clr[hi] && wrq_hit[hi] &&
                             (wrq_bank[hi*4 +: 4] == hb);
        end
        for (hg = 0; hg < HIT_GROUPS; hg = hg + 1) begin
          group_any[hg] = |hit_bank[hg*8 +: 8];
          group_two[hg] = 1'b0;
          for (hi = 0; hi < 8; hi = hi + 1) begin
            for (hj = hi + 1; hj < 8; hj = hj + 1) begin
              group_two[hg] = group_two[hg] | (hit_bank[hg*8 + hi] & hit_bank[hg*8 + hj]);
            end
          end
        end
        multi = |group_two;
        for (hi = 0; hi < HIT_GROUPS; hi = hi + 1) begin
          for (hj = hi + 1; hj < HIT_GROUPS; hj = hj + 1) begin
            multi = multi | (group_any[hi] & group_any[hj]);
          end
        end
      end

      always @(*) begin
        hitmulti_c[hb] = multi;
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      colhit_r    <= 16'd0;
      rdhit_r     <= 16'd0;
      wrhit_r     <= 16'd0;
      hitmulti_r  <= 16'd0;
      forced_r    <= 16'd0;
      rd_any_r    <= 1'b0;
      wr_any_r    <= 1'b0;
      crit_wait_r <= 1'b0;
      prom_rd_r   <= 1'b0;
      prom_wr_r   <= 1'b0;
      flush_r     <= 1'b0;
    end else begin
      colhit_r    <= colhit_c;
      rdhit_r     <= rdhit_c;
      wrhit_r     <= wrhit_c;
      hitmulti_r  <= hitmulti_c;
      forced_r    <= wmode ? (wr_forced_c & ~wr_forced_hit_c) :
                     ((crit_miss_c & ~crit_hit_c) | (forced_c & ~forced_hit_c));
      rd_any_r    <= |(rdq_vld & rdq_dep_clr);
      wr_any_r    <= |(wrq_vld & wrq_dep_clr);
      crit_wait_r <= |(rdq_vld & rdq_crit);
      prom_rd_r   <= |(rdq_vld & rdq_prom);
      prom_wr_r   <= |(wrq_vld & wrq_prom);
      flush_r     <= |(wrq_vld & wrq_flush);
    end
  end

  //--------------------------------------------------------------------------------------------
  // Grant registers (issue stage state)
  //--------------------------------------------------------------------------------------------

  reg  [2:0]   g_col_kind;
  reg  [N-1:0] g_col_rd;
  reg  [M-1:0] g_col_wr;
  reg  [3:0]   g_col_bank;
  reg  [2:0]   g_row_kind;
  reg  [N-1:0] g_row_rd;
  reg  [M-1:0] g_row_wr;
  reg  [4:0]   g_row_op;
  reg  [31:0]  g_op_hot;
  reg  [3:0]   g_row_bank;
  reg          g_row_ap;
  reg  [4:0]   g_seq_op;
  reg  [3:0]   g_seq_bank;
  reg  [17:0]  g_seq_arg;
  reg          g_seq_ap;
  reg  [7:0]   g_seq_tag;
  wire         g_col_phase;
  wire         g_row_phase;

  // second part of ACT or MRW
  reg          p2_valid;
  reg  [4:0]   p2_op;
  reg  [3:0]   p2_bank;
  reg  [17:0]  p2_row;
  reg          p2_phase;
  reg          p2_seq;

  //--------------------------------------------------------------------------------------------
  // Issue stage
  //--------------------------------------------------------------------------------------------

  wire        c_go;
  wire [3:0]  c_bank;
  wire        c_traffic;
  wire        c_ap;
  wire        r_go;
  wire [4:0]  r_op;
  wire [3:0]  r_bank;
  wire [17:0] r_row;
  wire        r_phase;
  wire        iss_col_drop;
  wire        iss_row_drop;
  wire [1:0]  iss_drop_count = {1'b0, iss_col_drop} + {1'b0, iss_row_drop};
  wire [15:0] iss_drop_total;
  wire        iss_pre_valid;
  wire        iss_pre_all;
  wire        iss_ref_pb_done;
  wire [3:0]  iss_ref_pb_bank;
  wire        iss_ref_ab_done;
  reg  [7:0]  limit [0:15];
  reg  [7:0]  limit_eff [0:15];
  reg  [15:0] ap_policy;

  pdc_sched_issue #(
    .RDQ_DEPTH(N),
    .WRQ_DEPTH(M)
  ) u_issue (
    .clk                 (clk),
    .rst_n               (rst_n),
    .gnt_col_kind_s2     (g_col_kind),
    .gnt_col_rd_s2       (g_col_rd),
    .gnt_col_wr_s2       (g_col_wr),
    .gnt_col_bank_s2     (g_col_bank),
    .gnt_col_phase_s2    (g_col_phase),
    .gnt_row_kind_s2     (g_row_kind),
    .gnt_row_rd_s2       (g_row_rd),
    .gnt_row_wr_s2       (g_row_wr),
    .gnt_row_op_s2       (g_row_op),
    .gnt_op_hot_s2       (g_op_hot),
    .gnt_row_bank_s2     (g_row_bank),
    .gnt_row_ap_s2       (g_row_ap),
    .gnt_row_phase_s2    (g_row_phase),
    .gnt_seq_op_s2       (g_seq_op),
    .gnt_seq_bank_s2     (g_seq_bank),
    .gnt_seq_arg_s2      (g_seq_arg),
    .gnt_seq_ap_s2       (g_seq_ap),
    .gnt_seq_tag_s2      (g_seq_tag),
    .gnt_p2_valid_s2     (p2_valid),
    .gnt_p2_op_s2        (p2_op),
    .gnt_p2_bank_s2      (p2_bank),
    .gnt_p2_row_s2       (p2_row),
    .gnt_p2_phase_s2     (p2_phase),
    .gnt_p2_seq_s2       (p2_seq),
    .rdq_row             (rdq_row),
    .rdq_col             (rdq_col),
    .rdq_tag             (rdq_tag),
    .wrq_row             (wrq_row),
    .wrq_col             (wrq_col),
    .wrq_full            (wrq_full),
    .bt_open             (bt_open),
    .bt_act_ph0          (bt_act_ph0),
    .bt_act_ph1          (bt_act_ph1),
    .bt_pre_ph0          (bt_pre_ph0),
    .bt_pre_ph1          (bt_pre_ph1),
    .bt_ref_ph0          (bt_ref_ph0),
    .bt_ref_ph1          (bt_ref_ph1),
    .bt_rd_ph0           (bt_rd_ph0),
    .bt_rd_ph1           (bt_rd_ph1),
    .bt_wr_ph0           (bt_wr_ph0),
    .bt_wr_ph1           (bt_wr_ph1),
    .bt_mwr_ph0          (bt_mwr_ph0),
    .bt_mwr_ph1          (bt_mwr_ph1),
    .bt_rdap_ph0         (bt_rdap_ph0),
    .bt_rdap_ph1         (bt_rdap_ph1),
    .bt_wrap_ph0         (bt_wrap_ph0),
    .bt_wrap_ph1         (bt_wrap_ph1),
    .bt_op_ph0           (bt_op_ph0),
    .bt_op_ph1           (bt_op_ph1),
    .bt_zql_ph0          (bt_zql_ph0),
    .bt_zql_ph1          (bt_zql_ph1),
    .bt_wck_ph0          (bt_wck_ph0),
    .bt_wck_ph1          (bt_wck_ph1),
    .page_ap_policy_s1   (ap_policy),
    .sum_hit_multi_s1    (hitmulti_r),
    .iss_col_go_s2       (c_go),
    .iss_col_bank_s2     (c_bank),
    .iss_col_traffic_s2  (c_traffic),
    .iss_col_ap_s2       (c_ap),
    .iss_row_go_s2       (r_go),
    .iss_row_op_s2       (r_op),
    .iss_row_bank_s2     (r_bank),
    .iss_row_row_s2      (r_row),
    .iss_row_phase_s2    (r_phase),
    .iss_col_drop_s2     (iss_col_drop),
    .iss_row_drop_s2     (iss_row_drop),
    .iss_drop_total_q    (iss_drop_total),
    .iss_grant_valid_ph0 (iss_grant_valid_ph0),
    .iss_grant_go_ph0    (iss_grant_go_ph0),
    .iss_grant_op_ph0    (iss_grant_op_ph0),
    .iss_grant_bank_ph0  (iss_grant_bank_ph0),
    .iss_grant_row_ph0   (iss_grant_row_ph0),
    .iss_grant_ap_ph0    (iss_grant_ap_ph0),
    .iss_grant_pair_ph0  (iss_grant_pair_ph0),
    .iss_grant_valid_ph1 (iss_grant_valid_ph1),
    .iss_grant_go_ph1    (iss_grant_go_ph1),
    .iss_grant_op_ph1    (iss_grant_op_ph1),
    .iss_grant_bank_ph1  (iss_grant_bank_ph1),
    .iss_grant_row_ph1   (iss_grant_row_ph1),
    .iss_grant_ap_ph1    (iss_grant_ap_ph1),
    .iss_grant_pair_ph1  (iss_grant_pair_ph1),
    .sch_cmd_valid_ph0   (sch_cmd_valid_ph0),
    .sch_cmd_op_ph0      (sch_cmd_op_ph0),
    .sch_cmd_bank_ph0    (sch_cmd_bank_ph0),
    .sch_cmd_row_ph0     (sch_cmd_row_ph0),
    .sch_cmd_col_ph0     (sch_cmd_col_ph0),
    .sch_cmd_ap_ph0      (sch_cmd_ap_ph0),
    .sch_cmd_tag_ph0     (sch_cmd_tag_ph0),
    .sch_cmd_widx_ph0    (sch_cmd_widx_ph0),
    .sch_cmd_valid_ph1   (sch_cmd_valid_ph1),
    .sch_cmd_op_ph1      (sch_cmd_op_ph1),
    .sch_cmd_bank_ph1    (sch_cmd_bank_ph1),
    .sch_cmd_row_ph1     (sch_cmd_row_ph1),
    .sch_cmd_col_ph1     (sch_cmd_col_ph1),
    .sch_cmd_ap_ph1      (sch_cmd_ap_ph1),
    .sch_cmd_tag_ph1     (sch_cmd_tag_ph1),
    .sch_cmd_widx_ph1    (sch_cmd_widx_ph1),
    .sch_rd_issue        (sch_rd_issue),
    .sch_wr_issue        (sch_wr_issue),
    .sch_act_valid       (sch_act_valid),
    .sch_act_bank        (sch_act_bank),
    .sch_act_row         (sch_act_row),
    .sch_pre_valid       (iss_pre_valid),
    .sch_pre_bank        (sch_pre_bank),
    .sch_pre_all         (iss_pre_all),
    .seq_cmd_ready       (seq_cmd_ready),
    .ref_pb_done         (iss_ref_pb_done),
    .ref_pb_bank         (iss_ref_pb_bank),
    .ref_ab_done         (iss_ref_ab_done)
  );

  assign sch_pre_valid = iss_pre_valid || device_reset_q;
  assign sch_pre_all   = iss_pre_all || device_reset_q;

  // What went out is registered before the refresh debt, the batch count and the page timers
  // see it, because those updates would not fit behind the phase placement.
  reg        iss_rd_q;
  reg        iss_wr_q;
  reg        iss_col_q;
  reg [3:0]  iss_col_bank_q;
  reg        iss_ap_q;
  reg        iss_act_q;
  reg [3:0]  iss_act_bank_q;
  reg [17:0] iss_act_row_q;
  reg        iss_pre_q;
  reg [3:0]  iss_pre_bank_q;
  reg        iss_pre_idle_q;
  reg        iss_pre_queue_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iss_rd_q        <= 1'b0;
      iss_wr_q        <= 1'b0;
      iss_col_q       <= 1'b0;
      iss_col_bank_q  <= 4'd0;
      iss_ap_q        <= 1'b0;
      iss_act_q       <= 1'b0;
      iss_act_bank_q  <= 4'd0;
      iss_act_row_q   <= 18'd0;
      iss_pre_q       <= 1'b0;
      iss_pre_bank_q  <= 4'd0;
      iss_pre_idle_q  <= 1'b0;
      iss_pre_queue_q <= 1'b0;
      ref_pb_done     <= 1'b0;
      ref_pb_bank     <= 4'd0;
      ref_ab_done     <= 1'b0;
    end else begin
      iss_rd_q        <= c_go && (g_col_kind == COL_RD);
      iss_wr_q        <= c_go && (g_col_kind == COL_WR);
      iss_col_q       <= c_go && c_traffic;
      iss_col_bank_q  <= c_bank;
      iss_ap_q        <= c_ap;
      iss_act_q       <= sch_act_valid;
      iss_act_bank_q  <= sch_act_bank;
      iss_act_row_q   <= sch_act_row;
      iss_pre_q       <= r_go && (r_op == PDC_OP_PREPB);
      iss_pre_bank_q  <= r_bank;
      iss_pre_idle_q  <= (g_row_kind == ROW_CMD) && (g_row_op == PDC_OP_PREPB) && !ref_pb_want;
      iss_pre_queue_q <= (g_row_kind == ROW_RDQ) || (g_row_kind == ROW_WRQ);
      ref_pb_done     <= iss_ref_pb_done;
      ref_pb_bank     <= iss_ref_pb_bank;
      ref_ab_done     <= iss_ref_ab_done;
    end
  end

  //--------------------------------------------------------------------------------------------
  // Masks for what the issue stage sends now
  //--------------------------------------------------------------------------------------------

  reg [15:0] busy_bank;
  reg [15:0] row_bank_now;
  reg        mask_all;
  reg        mask_act;
  reg        mask_ref;
  reg        col_dir_rd;
  reg        col_dir_wr;

  wire       g_col_data  = (g_col_kind == COL_RD) || (g_col_kind == COL_WR);
  wire       g_row_queue = (g_row_kind == ROW_RDQ) || (g_row_kind == ROW_WRQ);

  // The second part of ACT or MRW owns the row slot of the next cycle. We assume the first part
  // goes, so a dropped ACT1 costs one row slot.
  wire       row_slot_taken = (g_row_queue && !bt_open[g_row_bank]) ||
                              ((g_row_kind == ROW_SEQ) && (g_seq_op == PDC_OP_MRW1));

  always @(*) begin
    busy_bank    = 16'd0;
    row_bank_now = 16'd0;
    mask_all     = 1'b0;
    mask_act     = 1'b0;
    mask_ref     = 1'b0;
    col_dir_rd   = 1'b1;
    col_dir_wr   = 1'b1;

    if (g_col_data) begin
      busy_bank[g_col_bank] = 1'b1;
      col_dir_rd = (g_col_kind == COL_RD);
      col_dir_wr = (g_col_kind == COL_WR);
    end
    if (g_col_kind == COL_CAS) begin
      col_dir_rd = 1'b0;
      col_dir_wr = 1'b0;
    end
    if (g_col_kind == COL_SEQ || g_row_kind == ROW_SEQ) begin
      mask_all = 1'b1;
    end
    if (g_row_queue) begin
      row_bank_now[g_row_bank] = 1'b1;
    end
    if (g_row_kind == ROW_CMD) begin
      if (g_row_op == PDC_OP_REFPB) begin
        row_bank_now[g_row_bank] = 1'b1;
        row_bank_now[g_row_bank ^ 4'd8] = row_bank_now[g_row_bank ^ 4'd8] | g_row_ap;
        mask_ref = 1'b1;
        mask_act = 1'b1;
      end else if (g_row_op == PDC_OP_PREPB) begin
        row_bank_now[g_row_bank] = 1'b1;
      end else begin
        mask_all = 1'b1;
      end
    end
    if (p2_valid) begin
      row_bank_now[p2_bank] = 1'b1;
      if (p2_op == PDC_OP_MRW2) begin
        mask_all = 1'b1;
      end
    end
    busy_bank = busy_bank | row_bank_now;
  end

  wire any_issue_now = (g_col_kind != COL_NONE) || (g_row_kind != ROW_NONE) || p2_valid;

  assign sch_pipe_busy = any_issue_now;

  //--------------------------------------------------------------------------------------------
  // Refresh and page-policy candidates
  //--------------------------------------------------------------------------------------------

  wire        traffic_en = own_traffic && !seq_cmd_valid;
  wire        refresh_en = own_refresh && !seq_cmd_valid;
  wire [15:0] ref_hot    = (16'd1 << ref_bank) | (ref_pair ? (16'd1 << (ref_bank ^ 4'd8)) : 16'd0);
  wire        ref_closed = ((bt_open & ref_hot) == 16'd0);
  wire        ab_urgent  = ref_ab_want && ref_urgent;
  wire        pb_urgent  = ref_pb_want && ref_urgent;

  reg [15:0] closing;
  reg [15:0] act_block;

  always @(*) begin
    closing   = forced_r & bt_open;
    act_block = 16'd0;
    if (pb_urgent) begin
      closing   = closing | (ref_hot & bt_open);
      act_block = ref_hot;
    end
    if (ab_urgent) begin
      closing   = bt_open;
      act_block = 16'hFFFF;
    end
  end

  reg        ref_cand;
  reg [4:0]  ref_op;
  reg [3:0]  ref_cmd_bank;
  reg        ref_cmd_pair;
  reg [3:0]  ref_rank;

  always @(*) begin
    ref_cand     = 1'b0;
    ref_op       = PDC_OP_NOP;
    ref_cmd_bank = ref_bank;
    ref_cmd_pair = 1'b0;
    ref_rank     = RANK_LOW;
    if (refresh_en && !mask_all) begin
      if (ref_pb_want && ref_closed && !mask_ref && ((busy_bank & ref_hot) == 16'd0) &&
          bt_ref_rdy[ref_bank] && (!ref_pair || bt_ref_rdy[ref_bank ^ 4'd8])) begin
        ref_cand     = 1'b1;
        ref_op       = PDC_OP_REFPB;
        ref_cmd_pair = ref_pair;
        ref_rank     = ref_urgent ? RANK_REF_URGENT : ref_positive ? RANK_REF_DUE : RANK_LOW;
      end else if (pb_urgent && !ref_closed) begin
        ref_cmd_bank = bt_open[ref_bank] ? ref_bank : (ref_bank ^ 4'd8);
        if (bt_pre_rdy[ref_cmd_bank] && !busy_bank[ref_cmd_bank]) begin
          ref_cand = 1'b1;
          ref_op   = PDC_OP_PREPB;
          ref_rank = RANK_REF_URGENT;
        end
      end else if (ref_ab_want && !any_issue_now) begin
        if (bt_open == 16'd0) begin
          ref_cand = bt_op_rdy[PDC_OP_REFAB];
          ref_op   = PDC_OP_REFAB;
          ref_rank = ref_urgent ? RANK_REF_URGENT : RANK_REF_DUE;
        end else if (ab_urgent) begin
          ref_cand = bt_op_rdy[PDC_OP_PREAB];
          ref_op   = PDC_OP_PREAB;
          ref_rank = RANK_REF_URGENT;
        end
      end
    end
  end

  // idle close for the closed and adaptive policies
  reg [7:0]  idle_cnt [0:15];
  reg [15:0] idle_due;
  reg        idle_cand;
  reg [3:0]  idle_bank;

  integer bk;
  always @(*) begin
    idle_cand = 1'b0;
    idle_bank = 4'd0;
    for (bk = 0; bk < 16; bk = bk + 1) begin
      ap_policy[bk] = (cfg_policy == 2'd1) ||
                      ((cfg_policy == 2'd2) && (limit_eff[bk] <= cfg_adapt_min));
      idle_due[bk] = (cfg_policy != 2'd0) && bt_open[bk] && !colhit_r[bk] &&
                     ((cfg_policy == 2'd1) || (idle_cnt[bk] >= limit_eff[bk])) &&
                     bt_pre_rdy[bk] && !busy_bank[bk] && !closing[bk];
    end
    for (bk = 15; bk >= 0; bk = bk - 1) begin
      if (idle_due[bk]) begin
        idle_cand = traffic_en && !mask_all;
        idle_bank = bk[3:0];
      end
    end
  end

  //--------------------------------------------------------------------------------------------
  // Candidacy and queue picks
  //--------------------------------------------------------------------------------------------

  // A column command now closes its bank when auto-precharge is expected, and its entries
  // must not be column candidates two cycles later.
  wire [15:0] ap_close  = (g_col_data && ap_policy[g_col_bank] && !hitmulti_r[g_col_bank]) ?
                          (16'd1 << g_col_bank) : 16'd0;
  wire [15:0] col_block = row_bank_now | closing | ap_close;
  wire [15:0] col_busy  = wmode ? wrhit_r : rdhit_r;
  wire        act_hold  = mask_act;

  wire [15:0] cnd_rd_ok     = bt_rd_cnd & {16{bt_wck_cnd}} & ~col_block;
  wire [15:0] cnd_wr_ok     = bt_wr_cnd & {16{bt_wck_cnd}} & ~col_block;
  wire [15:0] cnd_mwr_ok    = bt_mwr_cnd & {16{bt_wck_cnd}} & ~col_block;
  wire [15:0] cnd_act_ok    = bt_act_cnd & ~act_block & ~busy_bank & {16{!act_hold}};
  wire [15:0] cnd_pre_plain = bt_pre_cnd & bt_open & ~busy_bank & ~col_busy;
  wire [15:0] cnd_pre_force = bt_pre_cnd & bt_open & ~busy_bank & closing;
  wire        cnd_row_en    = traffic_en && !mask_all;
  wire [PDC_NUM_BANKS-1:0] cnd_rd_ph0  = bt_rd_cnd_ph0 & {PDC_NUM_BANKS{bt_wck_cnd_ph0}};
  wire [PDC_NUM_BANKS-1:0] cnd_wr_ph0  = bt_wr_cnd_ph0 & {PDC_NUM_BANKS{bt_wck_cnd_ph0}};
  wire [PDC_NUM_BANKS-1:0] cnd_mwr_ph0 = bt_mwr_cnd_ph0 & {PDC_NUM_BANKS{bt_wck_cnd_ph0}};

  // channel spacings and phases of the pick
  wire        phs_act_ph1;
  wire        phs_rd_ph1;
  wire        phs_wr_ph1;
  wire        phs_ph0_bg_vld;
  wire [PDC_BG_W-1:0] phs_ph0_bg;
  wire        phs_row_kill;
  wire        phs_col_kill;
  wire        pck_act_mask = mask_act || !phs_act_ph1;

  wire [N-1:0] rd_col_win;
  wire         rd_col_any;
  wire [3:0]   rd_col_bank;
  wire [N-1:0] rd_row_win;
  wire         rd_row_any;
  wire         rd_row_forced;
  wire [3:0]   rd_row_bank;
  wire         rd_col_ph0;
  wire         rd_row_act;
  wire         rd_row_ph0;
  wire         wr_col_ph0;
  wire         wr_row_act;
  wire         wr_row_ph0;
  wire [M-1:0] wr_col_win;
  wire         wr_col_any;
  wire [3:0]   wr_col_bank;
  wire [M-1:0] wr_row_win;
  wire         wr_row_any;
  wire         wr_row_forced;
  wire [3:0]   wr_row_bank;

  pdc_sched_pick #(
    .DEPTH(N)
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
    .ent_sel            ({N{1'b1}}),
    .cnd_col_ok_sel_s0  (cnd_rd_ok),
    .cnd_col_ok_other_s0(16'd0),
    .cnd_act_ok_s0      (cnd_act_ok),
    .cnd_pre_plain_s0   (cnd_pre_plain),
    .cnd_pre_forced_s0  (cnd_pre_force),
    .cnd_col_ph0_sel_s0 (cnd_rd_ph0),
    .cnd_col_ph0_other_s0(16'd0),
    .cnd_act_ph0_s0     (bt_act_cnd_ph0),
    .cnd_pre_ph0_s0     (bt_pre_cnd_ph0),
    .cnd_ent_mask_s0    (g_col_rd | g_row_rd),
    .cnd_col_en_s0      (cnd_row_en && !wmode),
    .cnd_row_en_s0      (cnd_row_en),
    .pck_ent_mask_s1    (g_col_rd | g_row_rd),
    .pck_col_bg_vld_s1  (g_col_data),
    .pck_col_bg_s1      (g_col_bank[3:2]),
    .pck_col_bank_s1    (g_col_bank),
    .pck_row_bank_vld_s1(g_row_queue || (g_row_kind == ROW_CMD)),
    .pck_row_bank_s1    (g_row_bank),
    .pck_act_mask_s1    (pck_act_mask),
    .pck_row_mask_s1    (mask_all || !traffic_en),
    .pck_row_base_s1    (!wmode),
    .pck_ph0_bg_vld_s1  (phs_ph0_bg_vld),
    .pck_ph0_bg_s1      (phs_ph0_bg),
    .pck_col_win_s1     (rd_col_win),
    .pck_col_any_s1     (rd_col_any),
    .pck_col_bank_win_s1(rd_col_bank),
    .pck_col_ph0_win_s1 (rd_col_ph0),
    .pck_row_win_s1     (rd_row_win),
    .pck_row_any_s1     (rd_row_any),
    .pck_row_forced_s1  (rd_row_forced),
    .pck_row_bank_win_s1(rd_row_bank),
    .pck_row_act_win_s1 (rd_row_act),
    .pck_row_ph0_win_s1 (rd_row_ph0)
  );

  pdc_sched_pick #(
    .DEPTH(M)
  ) u_pick_wr (
    .clk                (clk),
    .rst_n              (rst_n),
    .ent_vld            (wrq_vld),
    .ent_dep_clr        (wrq_dep_clr),
    .ent_bank           (wrq_bank),
    .ent_hit            (wrq_hit),
    .ent_crit           ({M{1'b0}}),
    .ent_prom           (wrq_prom),
    .ent_urg            (wrq_urg),
    .ent_older          (wrq_older),
    .ent_sel            (wrq_full),
    .cnd_col_ok_sel_s0  (cnd_wr_ok),
    .cnd_col_ok_other_s0(cnd_mwr_ok),
    .cnd_act_ok_s0      (cnd_act_ok),
    .cnd_pre_plain_s0   (cnd_pre_plain),
    .cnd_pre_forced_s0  (cnd_pre_force),
    .cnd_col_ph0_sel_s0 (cnd_wr_ph0),
    .cnd_col_ph0_other_s0(cnd_mwr_ph0),
    .cnd_act_ph0_s0     (bt_act_cnd_ph0),
    .cnd_pre_ph0_s0     (bt_pre_cnd_ph0),
    .cnd_ent_mask_s0    (g_col_wr | g_row_wr),
    .cnd_col_en_s0      (cnd_row_en && wmode),
    .cnd_row_en_s0      (cnd_row_en),
    .pck_ent_mask_s1    (g_col_wr | g_row_wr),
    .pck_col_bg_vld_s1  (g_col_data),
    .pck_col_bg_s1      (g_col_bank[3:2]),
    .pck_col_bank_s1    (g_col_bank),
    .pck_row_bank_vld_s1(g_row_queue || (g_row_kind == ROW_CMD)),
    .pck_row_bank_s1    (g_row_bank),
    .pck_act_mask_s1    (pck_act_mask),
    .pck_row_mask_s1    (mask_all || !traffic_en),
    .pck_row_base_s1    (wmode),
    .pck_ph0_bg_vld_s1  (phs_ph0_bg_vld),
    .pck_ph0_bg_s1      (phs_ph0_bg),
    .pck_col_win_s1     (wr_col_win),
    .pck_col_any_s1     (wr_col_any),
    .pck_col_bank_win_s1(wr_col_bank),
    .pck_col_ph0_win_s1 (wr_col_ph0),
    .pck_row_win_s1     (wr_row_win),
    .pck_row_any_s1     (wr_row_any),
    .pck_row_forced_s1  (wr_row_forced),
    .pck_row_bank_win_s1(wr_row_bank),
    .pck_row_act_win_s1 (wr_row_act),
    .pck_row_ph0_win_s1 (wr_row_ph0)
  );

  // sequencer command readiness
  reg seq_rdy;
  reg seq_is_col;

  always @(*) begin
    seq_is_col = (seq_cmd_op == PDC_OP_MRR) || (seq_cmd_op == PDC_OP_CAS);
    case (seq_cmd_op)
      PDC_OP_PREPB: seq_rdy = bt_pre_rdy[seq_cmd_bank];
      PDC_OP_REFPB: seq_rdy = bt_ref_rdy[seq_cmd_bank] &&
                              (!seq_cmd_ap || bt_ref_rdy[seq_cmd_bank ^ 4'd8]);
      PDC_OP_MPC:   seq_rdy = bt_op_rdy[PDC_OP_MPC] &&
                              ((seq_cmd_arg[7:0] != PDC_MPC_ZQ_LATCH) || bt_zql_rdy);
      default:      seq_rdy = bt_op_rdy[seq_cmd_op];
    endcase
  end

  wire seq_go  = seq_cmd_valid && !any_issue_now && seq_rdy;
  wire seq_cas = seq_cmd_valid && !any_issue_now && (seq_cmd_op == PDC_OP_MRR) && !bt_wck_on &&
                 bt_op_rdy[PDC_OP_CAS];
  wire auto_cas = traffic_en && !mask_all && !bt_wck_on && (colhit_r != 16'd0) &&
                  (g_col_kind != COL_CAS) && bt_op_rdy[PDC_OP_CAS];

  //--------------------------------------------------------------------------------------------
  // Grant choice
  //--------------------------------------------------------------------------------------------

  // The queue of the current direction ranks its row commands by class, above every refresh
  // but an urgent one and, for promoted or critical entries, above a due one. The other queue
  // only gets the row slot when the first has nothing and refresh is not due.
  wire base_row_any    = wmode ? wr_row_any : rd_row_any;
  wire base_row_forced = wmode ? wr_row_forced : rd_row_forced;
  wire other_row_any   = wmode ? rd_row_any : wr_row_any;
  wire base_row_wins   = base_row_any &&
                         (!ref_cand || (ref_rank == RANK_LOW) ||
                          ((ref_rank == RANK_REF_DUE) && base_row_forced));
  wire other_row_wins  = other_row_any && (!ref_cand || (ref_rank == RANK_LOW));
  wire col_en          = traffic_en && !mask_all;

  reg  [2:0]   n_col_kind;
  reg  [N-1:0] n_col_rd;
  reg  [M-1:0] n_col_wr;
  reg  [3:0]   n_col_bank;
  reg  [2:0]   n_row_kind;
  reg  [N-1:0] n_row_rd;
  reg  [M-1:0] n_row_wr;
  reg  [4:0]   n_row_op;
  reg  [3:0]   n_row_bank;
  reg          n_row_ap;

  always @(*) begin
    n_col_kind = COL_NONE;
    n_col_rd   = {N{1'b0}};
    n_col_wr   = {M{1'b0}};
    n_col_bank = 4'd0;
    n_row_kind = ROW_NONE;
    n_row_rd   = {N{1'b0}};
    n_row_wr   = {M{1'b0}};
    n_row_op   = PDC_OP_NOP;
    n_row_bank = 4'd0;
    n_row_ap   = 1'b0;

    if (seq_cas) begin
      n_col_kind = COL_CAS;
    end else if (seq_go) begin
      if (seq_is_col) begin
        n_col_kind = COL_SEQ;
      end else begin
        n_row_kind = ROW_SEQ;
        n_row_bank = seq_cmd_bank;
      end
    end else begin
      // row: refresh, entries, idle close
      if (!row_slot_taken) begin
        if (base_row_wins && !wmode) begin
          n_row_kind = ROW_RDQ;
          n_row_rd   = rd_row_win;
          n_row_bank = rd_row_bank;
        end else if (base_row_wins && wmode) begin
          n_row_kind = ROW_WRQ;
          n_row_wr   = wr_row_win;
          n_row_bank = wr_row_bank;
        end else if (other_row_wins && wmode) begin
          n_row_kind = ROW_RDQ;
          n_row_rd   = rd_row_win;
          n_row_bank = rd_row_bank;
        end else if (other_row_wins && !wmode) begin
          n_row_kind = ROW_WRQ;
          n_row_wr   = wr_row_win;
          n_row_bank = wr_row_bank;
        end else if (ref_cand) begin
          n_row_kind = ROW_CMD;
          n_row_op   = ref_op;
          n_row_bank = ref_cmd_bank;
          n_row_ap   = ref_cmd_pair;
        end else if (idle_cand) begin
          n_row_kind = ROW_CMD;
          n_row_op   = PDC_OP_PREPB;
          n_row_bank = idle_bank;
        end
      end

      // column: auto CAS, then the queue of the current direction
      if (auto_cas) begin
        n_col_kind = COL_CAS;
      end else if (col_en && !wmode && col_dir_rd && phs_rd_ph1 && rd_col_any) begin
        n_col_kind = COL_RD;
        n_col_rd   = rd_col_win;
        n_col_bank = rd_col_bank;
      end else if (col_en && wmode && col_dir_wr && phs_wr_ph1 && wr_col_any) begin
        n_col_kind = COL_WR;
        n_col_wr   = wr_col_win;
        n_col_bank = wr_col_bank;
      end

      // all-bank commands go alone
      if (n_row_kind == ROW_CMD && (n_row_op == PDC_OP_REFAB || n_row_op == PDC_OP_PREAB)) begin
        n_col_kind = COL_NONE;
        n_col_rd   = {N{1'b0}};
        n_col_wr   = {M{1'b0}};
      end
    end
  end

  //--------------------------------------------------------------------------------------------
  // Phases of the grants
  //--------------------------------------------------------------------------------------------

  pdc_sched_phase u_phase (
    .clk              (clk),
    .rst_n            (rst_n),
    .tim              (tim),
    .iss_act1_s2      (g_row_queue && !bt_open[g_row_bank]),
    .iss_two_part_s2  (row_slot_taken),
    .iss_rd_s2        (g_col_kind == COL_RD),
    .iss_wr_s2        (g_col_kind == COL_WR),
    .iss_col_bg_s2    (g_col_bank[3:2]),
    .phs_act_ph1_s1   (phs_act_ph1),
    .phs_rd_ph1_s1    (phs_rd_ph1),
    .phs_wr_ph1_s1    (phs_wr_ph1),
    .phs_ph0_bg_vld_s1(phs_ph0_bg_vld),
    .phs_ph0_bg_s1    (phs_ph0_bg),
    .pck_col_kind_s1  (n_col_kind),
    .pck_row_kind_s1  (n_row_kind),
    .pck_row_op_s1    (n_row_op),
    .pck_row_bank_s1  (n_row_bank),
    .pck_row_ap_s1    (n_row_ap),
    .pck_rd_col_ph0_s1(rd_col_ph0),
    .pck_wr_col_ph0_s1(wr_col_ph0),
    .pck_rd_row_act_s1(rd_row_act),
    .pck_rd_row_ph0_s1(rd_row_ph0),
    .pck_wr_row_act_s1(wr_row_act),
    .pck_wr_row_ph0_s1(wr_row_ph0),
    .seq_cmd_op       (seq_cmd_op),
    .seq_cmd_bank     (seq_cmd_bank),
    .seq_cmd_arg      (seq_cmd_arg[7:0]),
    .seq_cmd_ap       (seq_cmd_ap),
    .bt_pre_rdy_ph0   (bt_pre_rdy_ph0),
    .bt_ref_rdy_ph0   (bt_ref_rdy_ph0),
    .bt_op_rdy_ph0    (bt_op_rdy_ph0),
    .bt_zql_rdy_ph0   (bt_zql_rdy_ph0),
    .phs_row_kill_s1  (phs_row_kill),
    .phs_col_kill_s1  (phs_col_kill),
    .phs_row_phase_s2 (g_row_phase),
    .phs_col_phase_s2 (g_col_phase)
  );

  // a grant without a phase waits
  wire [2:0]   fin_col_kind = phs_col_kill ? COL_NONE : n_col_kind;
  wire [N-1:0] fin_col_rd   = phs_col_kill ? {N{1'b0}} : n_col_rd;
  wire [M-1:0] fin_col_wr   = phs_col_kill ? {M{1'b0}} : n_col_wr;
  wire [2:0]   fin_row_kind = phs_row_kill ? ROW_NONE : n_row_kind;
  wire [N-1:0] fin_row_rd   = phs_row_kill ? {N{1'b0}} : n_row_rd;
  wire [M-1:0] fin_row_wr   = phs_row_kill ? {M{1'b0}} : n_row_wr;

  //--------------------------------------------------------------------------------------------
  // Registers
  //--------------------------------------------------------------------------------------------

  // read and write mode
  wire wr_hi     = ({2'd0, wrq_count} >= {2'd0, cfg_wr_hi}) && (cfg_wr_hi != 6'd0);
  wire wr_lo     = ({2'd0, wrq_count} <= {2'd0, cfg_wr_lo});
  wire rd_done   = (batch >= cfg_rd_batch);
  wire wr_done   = (batch >= cfg_wr_batch);
  wire to_write  = !wmode && wr_any_r &&
                   (!rd_any_r || flush_r || (prom_wr_r && (!prom_rd_r || rd_done)) ||
                    (wr_hi && rd_done));
  wire to_read   = wmode && (!wr_any_r ||
                   (rd_any_r && !flush_r && ((prom_rd_r && (!prom_wr_r || wr_done)) ||
                    (wr_done && (wr_lo || crit_wait_r)))));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wmode <= 1'b0;
      batch <= 6'd0;
    end else if (to_write || to_read) begin
      wmode <= !wmode;
      batch <= 6'd0;
    end else if ((iss_rd_q || iss_wr_q) && (batch != 6'h3F)) begin
      batch <= batch + 6'd1;
    end
  end

  // grants and second parts
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      g_col_kind <= COL_NONE;
      g_col_rd   <= {N{1'b0}};
      g_col_wr   <= {M{1'b0}};
      g_col_bank <= 4'd0;
      g_row_kind <= ROW_NONE;
      g_row_rd   <= {N{1'b0}};
      g_row_wr   <= {M{1'b0}};
      g_row_op   <= PDC_OP_NOP;
      g_op_hot   <= 32'd0;
      g_row_bank <= 4'd0;
      g_row_ap   <= 1'b0;
      g_seq_op   <= PDC_OP_NOP;
      g_seq_bank <= 4'd0;
      g_seq_arg  <= 18'd0;
      g_seq_ap   <= 1'b0;
      g_seq_tag  <= 8'd0;
      p2_valid   <= 1'b0;
      p2_op      <= PDC_OP_NOP;
      p2_bank    <= 4'd0;
      p2_row     <= 18'd0;
      p2_phase   <= 1'b0;
      p2_seq     <= 1'b0;
    end else begin
      g_col_kind <= fin_col_kind;
      g_col_rd   <= fin_col_rd;
      g_col_wr   <= fin_col_wr;
      g_col_bank <= n_col_bank;
      g_row_kind <= fin_row_kind;
      g_row_rd   <= fin_row_rd;
      g_row_wr   <= fin_row_wr;
      g_row_op   <= n_row_op;
      g_op_hot   <= 32'd1 << ((seq_go || seq_cas) ? seq_cmd_op : n_row_op);
      g_row_bank <= n_row_bank;
      g_row_ap   <= n_row_ap;
      g_seq_op   <= seq_cmd_op;
      g_seq_bank <= seq_cmd_bank;
      g_seq_arg  <= seq_cmd_arg;
      g_seq_ap   <= seq_cmd_ap;
      g_seq_tag  <= seq_cmd_tag;
      p2_valid   <= r_go && ((r_op == PDC_OP_ACT1) || (r_op == PDC_OP_MRW1));
      p2_op      <= (r_op == PDC_OP_MRW1) ? PDC_OP_MRW2 : PDC_OP_ACT2;
      p2_bank    <= r_bank;
      p2_row     <= r_row;
      p2_phase   <= r_phase;
      p2_seq     <= (g_row_kind == ROW_SEQ);
    end
  end

  // Adaptive page timers, one cycle behind the commands. A row closed by policy (idle PREpb or
  // auto-precharge) and opened again raises the bank's limit, a conflict PREpb lowers it.
  reg [15:0] closed_idle;
  reg [17:0] last_row [0:15];
  wire [7:0] step = {4'd0, cfg_adapt_step};

  integer a;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      closed_idle <= 16'd0;
      for (a = 0; a < 16; a = a + 1) begin
        idle_cnt[a]  <= 8'd0;
        limit[a]     <= 8'd0;
        limit_eff[a] <= 8'd0;
        last_row[a]  <= 18'd0;
      end
    end else begin
      for (a = 0; a < 16; a = a + 1) begin
        limit_eff[a] <= (limit[a] < cfg_adapt_min) ? cfg_adapt_min :
                        (limit[a] > cfg_adapt_max) ? cfg_adapt_max : limit[a];
        if (!bt_open[a] || colhit_r[a] || (iss_col_q && (iss_col_bank_q == a[3:0]))) begin
          idle_cnt[a] <= 8'd0;
        end else if (idle_cnt[a] != 8'hFF) begin
          idle_cnt[a] <= idle_cnt[a] + 8'd1;
        end
        if (iss_act_q && (iss_act_bank_q == a[3:0])) begin
          last_row[a] <= iss_act_row_q;
          if (closed_idle[a] && (iss_act_row_q == last_row[a])) begin
            limit[a] <= ({1'b0, limit_eff[a]} + {1'b0, step} > {1'b0, cfg_adapt_max}) ?
                        cfg_adapt_max : limit_eff[a] + step;
          end
        end
        if (iss_pre_q && (iss_pre_bank_q == a[3:0])) begin
          closed_idle[a] <= iss_pre_idle_q;
          if (iss_pre_queue_q) begin
            limit[a] <= ({1'b0, limit_eff[a]} < {1'b0, cfg_adapt_min} + {1'b0, step}) ?
                        cfg_adapt_min : limit_eff[a] - step;
          end
        end
        if (iss_ap_q && (iss_col_bank_q == a[3:0])) begin
          closed_idle[a] <= 1'b1;
        end
      end
    end
  end

  // idle report
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_idle <= 1'b0;
    end else begin
      sched_idle <= (rdq_count == {$clog2(N+1){1'b0}}) && (wrq_count == {$clog2(M+1){1'b0}}) &&
                    !any_issue_now && (n_col_kind == COL_NONE) && (n_row_kind == ROW_NONE) &&
                    !row_slot_taken && !ref_urgent && !dfi_inflight;
    end
  end

endmodule
