`include "pdc_widths.vh"

// Refresh and page-policy candidates of one channel
//
// We turn the refresh controller's requests into one row candidate (REFpb, the PREpb that an
// urgent REFpb needs, REFab or PREab) with its rank, pick the idle close of the closed and
// adaptive policies, and keep the adaptive per-bank timers. The timers see the issued
// commands one cycle late, from registers. A bank whose timer sits at its minimum closes with
// auto-precharge on the last queued hit rather than with an idle PREpb. No close of any kind
// goes to a bank whose open row still owes the second column of an entry, and only a refresh
// closes a row that its queue has opened for a promoted or critical entry and not yet used.
// A bank closed for such an entry is reserved for its queue until the ACT.
module pdc_sched_page (
  input  wire                                  clk,
  input  wire                                  rst_n,
  input  wire [`PDC_CFG_W-1:0]                 cfg,
  input  wire                                  page_traffic_en_s1,
  input  wire                                  page_refresh_en_s1,

  // bank state
  input  wire [`PDC_NUM_BANKS-1:0]             bt_open,
  input  wire [`PDC_NUM_BANKS-1:0]             bt_pre_rdy,
  input  wire [`PDC_NUM_BANKS-1:0]             bt_ref_rdy,
  input  wire [(1<<`PDC_OP_W)-1:0]             bt_op_rdy,

  // refresh requests
  input  wire                                  ref_pb_want,
  input  wire                                  ref_ab_want,
  input  wire [`PDC_BANK_W-1:0]                ref_bank,
  input  wire                                  ref_pair,
  input  wire                                  ref_urgent,
  input  wire                                  ref_park,
  input  wire                                  ref_positive,

  // queue summaries and masks for the issue stage
  input  wire [`PDC_NUM_BANKS-1:0]             sum_col_hit_s1,
  input  wire [`PDC_NUM_BANKS-1:0]             sum_rd_hit_s1,
  input  wire [`PDC_NUM_BANKS-1:0]             sum_wr_hit_s1,
  input  wire [`PDC_NUM_BANKS-1:0]             sum_rd_miss_s1,
  input  wire [`PDC_NUM_BANKS-1:0]             sum_wr_miss_s1,
  input  wire [`PDC_NUM_BANKS-1:0]             sum_forced_s1,
  input  wire [`PDC_NUM_BANKS-1:0]             msk_busy_bank_s2,
  input  wire                                  msk_all_s2,
  input  wire                                  msk_ref_s2,
  input  wire                                  msk_any_issue_s2,
  input  wire [`PDC_NUM_BANKS-1:0]             page_protect_s1,

  // forced queue PREpb in the issue stage
  input  wire                                  gnt_pre_rd_s2,
  input  wire                                  gnt_pre_wr_s2,
  input  wire [`PDC_BANK_W-1:0]                gnt_pre_bank_s2,

  // issued commands, one cycle late
  input  wire                                  iss_col_s3,
  input  wire [`PDC_BANK_W-1:0]                iss_col_bank_s3,
  input  wire                                  iss_ap_s3,
  input  wire                                  iss_rd_s3,
  input  wire                                  iss_wr_s3,
  input  wire                                  iss_act_s3,
  input  wire                                  iss_act_rd_s3,
  input  wire                                  iss_act_wr_s3,
  input  wire [`PDC_BANK_W-1:0]                iss_act_bank_s3,
  input  wire [`PDC_ROW_W-1:0]                 iss_act_row_s3,
  input  wire                                  iss_pre_s3,
  input  wire [`PDC_BANK_W-1:0]                iss_pre_bank_s3,
  input  wire                                  iss_pre_idle_s3,
  input  wire                                  iss_pre_queue_s3,

  // closes and activation blocks
  output reg  [`PDC_NUM_BANKS-1:0]             page_closing_s1,
  output reg  [`PDC_NUM_BANKS-1:0]             page_act_block_s1,
  output wire [`PDC_NUM_BANKS-1:0]             page_fresh_s1,
  output reg  [`PDC_NUM_BANKS-1:0]             page_claim_rd_s2,
  output reg  [`PDC_NUM_BANKS-1:0]             page_claim_wr_s2,
  output reg  [`PDC_NUM_BANKS-1:0]             page_resv_rd_s2,
  output reg  [`PDC_NUM_BANKS-1:0]             page_resv_wr_s2,

  // refresh candidate
  output reg                                   page_ref_cand_s1,
  output reg  [`PDC_OP_W-1:0]                  page_ref_op_s1,
  output reg  [`PDC_BANK_W-1:0]                page_ref_bank_s1,
  output reg                                   page_ref_pair_s1,
  output reg                                   page_ref_urgent_s1,
  output reg                                   page_ref_due_s1,

  // idle close and auto-precharge
  output reg                                   page_idle_cand_s1,
  output reg  [`PDC_BANK_W-1:0]                page_idle_bank_s1,
  output reg  [`PDC_NUM_BANKS-1:0]             page_ap_policy_s1
);

`include "pdc_params.vh"
`include "pdc_dfi.vh"
`include "pdc_regmap.vh"
`include "pdc_sched_kinds.vh"

  localparam integer BANKS  = PDC_NUM_BANKS;
  localparam integer TIMER_W =
    PDC_CFG_SCHED_PAGE_ADAPT_MAX_MSB - PDC_CFG_SCHED_PAGE_ADAPT_MAX_LSB + 1;
  localparam integer STEP_W =
    PDC_CFG_SCHED_PAGE_ADAPT_STEP_MSB - PDC_CFG_SCHED_PAGE_ADAPT_STEP_LSB + 1;

  // page policies
  localparam [1:0] POLICY_OPEN     = 2'd0;
  localparam [1:0] POLICY_CLOSED   = 2'd1;
  localparam [1:0] POLICY_ADAPTIVE = 2'd2;

  wire [1:0]         cfg_policy =
    cfg[PDC_CFG_SCHED_PAGE_POLICY_MSB:PDC_CFG_SCHED_PAGE_POLICY_LSB];
  wire [TIMER_W-1:0] cfg_adapt_min =
    cfg[PDC_CFG_SCHED_PAGE_ADAPT_MIN_MSB:PDC_CFG_SCHED_PAGE_ADAPT_MIN_LSB];
  wire [TIMER_W-1:0] cfg_adapt_max =
    cfg[PDC_CFG_SCHED_PAGE_ADAPT_MAX_MSB:PDC_CFG_SCHED_PAGE_ADAPT_MAX_LSB];
  wire [STEP_W-1:0]  cfg_adapt_step =
    cfg[PDC_CFG_SCHED_PAGE_ADAPT_STEP_MSB:PDC_CFG_SCHED_PAGE_ADAPT_STEP_LSB];

  // the refresh target and its partner bank
  wire [BANKS-1:0] page_ref_hot_s1 =
    ({{(BANKS-1){1'b0}}, 1'b1} << ref_bank) |
    (ref_pair ? ({{(BANKS-1){1'b0}}, 1'b1} << (ref_bank ^ PDC_SCH_PAIR_XOR)) : {BANKS{1'b0}});
  wire page_ref_closed_s1 = ((bt_open & page_ref_hot_s1) == {BANKS{1'b0}});
  wire page_ab_urgent_s1  = ref_ab_want && ref_urgent;
  wire page_pb_urgent_s1  = ref_pb_want && ref_urgent;

  // Rows opened in the last two cycles. Their hits reach the summary only in the third cycle
  // after the ACT, so until then a close would be decided from the old row's entries.
  reg  [BANKS-1:0] page_opened_s2;
  wire [BANKS-1:0] page_act_hot_s1 =
    iss_act_s3 ? ({{(BANKS-1){1'b0}}, 1'b1} << iss_act_bank_s3) : {BANKS{1'b0}};
  wire [BANKS-1:0] page_col_hot_s1 =
    ({{(BANKS-1){1'b0}}, 1'b1} << iss_col_bank_s3);
  wire [BANKS-1:0] page_new_s1 = page_act_hot_s1 | page_opened_s2;

  // Claims. A row that a queue opened for a promoted or critical entry is held for that queue
  // until two of its column commands have gone to the bank. Only an urgent or parked refresh
  // closes it earlier. Without the claim the entry could lose its row to the other direction's
  // forced close, or to a batch end, before its column, and the same bank could be opened and
  // closed for the two directions in turn while the entry ages past the cap. We wait for two
  // columns because an older one-granule entry to the same row may go first. A claim also
  // lapses when the bank closes, or when the queue no longer hits the row once the summary
  // shows it.
  reg  [BANKS-1:0] page_claim_once_s2;
  wire [BANKS-1:0] page_rd_col_s1  = page_col_hot_s1 & {BANKS{iss_rd_s3}} & page_claim_rd_s2;
  wire [BANKS-1:0] page_wr_col_s1  = page_col_hot_s1 & {BANKS{iss_wr_s3}} & page_claim_wr_s2;
  wire [BANKS-1:0] page_rd_used_s1 = page_rd_col_s1 & page_claim_once_s2;
  wire [BANKS-1:0] page_wr_used_s1 = page_wr_col_s1 & page_claim_once_s2;
  wire [BANKS-1:0] page_rd_gone_s1 = ~bt_open | (~page_new_s1 & ~sum_rd_hit_s1);
  wire [BANKS-1:0] page_wr_gone_s1 = ~bt_open | (~page_new_s1 & ~sum_wr_hit_s1);

  // Reservations. A forced PREpb of a queue reserves its bank for that queue from the grant
  // until the ACT, which then claims the row. Without it the batch could end between the
  // PREpb and the ACT, and the other direction would open its own row in the bank while the
  // entry waits. The reservation lapses when the queue has no entry left for the bank, and a
  // forced PREpb of the other queue takes it over, which happens only after a dropped PREpb.
  wire [BANKS-1:0] page_pre_hot_s1 = {{(BANKS-1){1'b0}}, 1'b1} << gnt_pre_bank_s2;
  wire [BANKS-1:0] page_rd_wants_s1 = sum_rd_hit_s1 | sum_rd_miss_s1;
  wire [BANKS-1:0] page_wr_wants_s1 = sum_wr_hit_s1 | sum_wr_miss_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      page_opened_s2     <= {BANKS{1'b0}};
      page_claim_rd_s2   <= {BANKS{1'b0}};
      page_claim_wr_s2   <= {BANKS{1'b0}};
      page_claim_once_s2 <= {BANKS{1'b0}};
      page_resv_rd_s2    <= {BANKS{1'b0}};
      page_resv_wr_s2    <= {BANKS{1'b0}};
    end else begin
      page_opened_s2     <= page_act_hot_s1;
      page_claim_once_s2 <= ~page_act_hot_s1 &
                            (page_claim_once_s2 | page_rd_col_s1 | page_wr_col_s1);
      page_claim_rd_s2 <= (page_act_hot_s1 & ({BANKS{iss_act_rd_s3}} | page_resv_rd_s2)) |
                          (page_claim_rd_s2 & ~page_act_hot_s1 & ~page_rd_used_s1 &
                           ~page_rd_gone_s1);
      page_claim_wr_s2 <= (page_act_hot_s1 & ({BANKS{iss_act_wr_s3}} | page_resv_wr_s2)) |
                          (page_claim_wr_s2 & ~page_act_hot_s1 & ~page_wr_used_s1 &
                           ~page_wr_gone_s1);
      page_resv_rd_s2 <= (page_pre_hot_s1 & {BANKS{gnt_pre_rd_s2}}) |
                         (page_resv_rd_s2 & ~page_act_hot_s1 & page_rd_wants_s1 &
                          ~(page_pre_hot_s1 & {BANKS{gnt_pre_wr_s2}}));
      page_resv_wr_s2 <= (page_pre_hot_s1 & {BANKS{gnt_pre_wr_s2}}) |
                         (page_resv_wr_s2 & ~page_act_hot_s1 & page_wr_wants_s1 &
                          ~(page_pre_hot_s1 & {BANKS{gnt_pre_rd_s2}}));
    end
  end

  // Every queue and idle close waits for a new or claimed row. Two promoted misses to one
  // bank would otherwise close each other's new row before its column command, for ever.
  assign page_fresh_s1 = page_new_s1 | page_claim_rd_s2 | page_claim_wr_s2;

  // forced closes
  always @(*) begin
    page_closing_s1   = sum_forced_s1 & bt_open & ~page_fresh_s1 & ~page_protect_s1;
    page_act_block_s1 = {BANKS{1'b0}};
    if (page_pb_urgent_s1) begin
      page_closing_s1   = page_closing_s1 | (page_ref_hot_s1 & bt_open & ~page_protect_s1);
      page_act_block_s1 = page_ref_hot_s1;
    end
    if (page_ab_urgent_s1 || ref_park) begin
      page_closing_s1   = bt_open & ~page_protect_s1;
      page_act_block_s1 = {BANKS{1'b1}};
    end
  end

  // refresh candidate
  always @(*) begin
    page_ref_cand_s1   = 1'b0;
    page_ref_op_s1     = PDC_OP_NOP;
    page_ref_bank_s1   = ref_bank;
    page_ref_pair_s1   = 1'b0;
    page_ref_urgent_s1 = 1'b0;
    page_ref_due_s1    = 1'b0;
    if (page_refresh_en_s1 && !msk_all_s2) begin
      if (ref_pb_want && page_ref_closed_s1 && !msk_ref_s2 &&
          ((msk_busy_bank_s2 & page_ref_hot_s1) == {BANKS{1'b0}}) && bt_ref_rdy[ref_bank] &&
          (!ref_pair || bt_ref_rdy[ref_bank ^ PDC_SCH_PAIR_XOR])) begin
        page_ref_cand_s1   = 1'b1;
        page_ref_op_s1     = PDC_OP_REFPB;
        page_ref_pair_s1   = ref_pair;
        page_ref_urgent_s1 = ref_urgent;
        page_ref_due_s1    = !ref_urgent && ref_positive;
      end else if (page_pb_urgent_s1 && !page_ref_closed_s1) begin
        page_ref_bank_s1 = bt_open[ref_bank] ? ref_bank : (ref_bank ^ PDC_SCH_PAIR_XOR);
        if (bt_pre_rdy[page_ref_bank_s1] && !msk_busy_bank_s2[page_ref_bank_s1] &&
            !page_protect_s1[page_ref_bank_s1]) begin
          page_ref_cand_s1   = 1'b1;
          page_ref_op_s1     = PDC_OP_PREPB;
          page_ref_urgent_s1 = 1'b1;
        end
      end else if (ref_ab_want && !msk_any_issue_s2) begin
        if (bt_open == {BANKS{1'b0}}) begin
          page_ref_cand_s1   = bt_op_rdy[PDC_OP_REFAB];
          page_ref_op_s1     = PDC_OP_REFAB;
          page_ref_urgent_s1 = ref_urgent;
          page_ref_due_s1    = !ref_urgent;
        end else if (page_ab_urgent_s1) begin
          page_ref_cand_s1   = bt_op_rdy[PDC_OP_PREAB] &&
                               (page_protect_s1 == {BANKS{1'b0}});
          page_ref_op_s1     = PDC_OP_PREAB;
          page_ref_urgent_s1 = 1'b1;
        end
      end
    end
  end

  // idle close for the closed and adaptive policies
  reg [TIMER_W-1:0] page_idle_cnt_s2   [0:BANKS-1];
  reg [TIMER_W-1:0] page_limit_s2      [0:BANKS-1];
  reg [TIMER_W-1:0] page_limit_eff_s2  [0:BANKS-1];
  reg [BANKS-1:0]   page_idle_due_s1;

  // Auto-precharge policy per bank, registered with the limit it compares, because the
  // compare with the cfg field was the deepest port path into the command slots.
  reg [BANKS-1:0] page_ap_policy_s2;

  integer bank;
  always @(*) begin
    page_idle_cand_s1 = 1'b0;
    page_idle_bank_s1 = {PDC_BANK_W{1'b0}};
    page_ap_policy_s1 = page_ap_policy_s2;
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      page_idle_due_s1[bank] = (cfg_policy != POLICY_OPEN) && bt_open[bank] &&
                               !sum_col_hit_s1[bank] &&
                               ((cfg_policy == POLICY_CLOSED) ||
                                (page_idle_cnt_s2[bank] >= page_limit_eff_s2[bank])) &&
                               bt_pre_rdy[bank] && !msk_busy_bank_s2[bank] &&
                               !page_protect_s1[bank] &&
                               !page_closing_s1[bank] && !page_fresh_s1[bank];
    end
    for (bank = BANKS - 1; bank >= 0; bank = bank - 1) begin
      if (page_idle_due_s1[bank]) begin
        page_idle_cand_s1 = page_traffic_en_s1 && !msk_all_s2;
        page_idle_bank_s1 = bank[PDC_BANK_W-1:0];
      end
    end
  end

  // Adaptive page timers. A row closed by policy (idle PREpb or auto-precharge) and opened
  // again raises the bank's limit, a conflict PREpb lowers it.
  reg [BANKS-1:0]     page_closed_idle_s2;
  reg [PDC_ROW_W-1:0] page_last_row_s2 [0:BANKS-1];
  wire [TIMER_W-1:0]  page_step = {{(TIMER_W-STEP_W){1'b0}}, cfg_adapt_step};
  reg  [TIMER_W-1:0]  page_limit_next_s1 [0:BANKS-1];

  integer clamp;
  always @(*) begin
    for (clamp = 0; clamp < BANKS; clamp = clamp + 1) begin
      page_limit_next_s1[clamp] = (page_limit_s2[clamp] < cfg_adapt_min) ? cfg_adapt_min :
                                  (page_limit_s2[clamp] > cfg_adapt_max) ? cfg_adapt_max :
                                  page_limit_s2[clamp];
    end
  end

  integer timer;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      page_closed_idle_s2 <= {BANKS{1'b0}};
      page_ap_policy_s2   <= {BANKS{1'b0}};
      for (timer = 0; timer < BANKS; timer = timer + 1) begin
        page_idle_cnt_s2[timer]  <= {TIMER_W{1'b0}};
        page_limit_s2[timer]     <= {TIMER_W{1'b0}};
        page_limit_eff_s2[timer] <= {TIMER_W{1'b0}};
        page_last_row_s2[timer]  <= {PDC_ROW_W{1'b0}};
      end
    end else begin
      for (timer = 0; timer < BANKS; timer = timer + 1) begin
        page_limit_eff_s2[timer] <= page_limit_next_s1[timer];
        page_ap_policy_s2[timer] <= (cfg_policy == POLICY_CLOSED) ||
                                    ((cfg_policy == POLICY_ADAPTIVE) &&
                                     (page_limit_next_s1[timer] <= cfg_adapt_min));
        if (!bt_open[timer] || sum_col_hit_s1[timer] ||
            (iss_col_s3 && (iss_col_bank_s3 == timer[PDC_BANK_W-1:0]))) begin
          page_idle_cnt_s2[timer] <= {TIMER_W{1'b0}};
        end else if (page_idle_cnt_s2[timer] != {TIMER_W{1'b1}}) begin
          page_idle_cnt_s2[timer] <= page_idle_cnt_s2[timer] + {{(TIMER_W-1){1'b0}}, 1'b1};
        end
        if (iss_act_s3 && (iss_act_bank_s3 == timer[PDC_BANK_W-1:0])) begin
          page_last_row_s2[timer] <= iss_act_row_s3;
          if (page_closed_idle_s2[timer] && (iss_act_row_s3 == page_last_row_s2[timer])) begin
            page_limit_s2[timer] <=
              ({1'b0, page_limit_eff_s2[timer]} + {1'b0, page_step} > {1'b0, cfg_adapt_max}) ?
              cfg_adapt_max : page_limit_eff_s2[timer] + page_step;
          end
        end
        if (iss_pre_s3 && (iss_pre_bank_s3 == timer[PDC_BANK_W-1:0])) begin
          page_closed_idle_s2[timer] <= iss_pre_idle_s3;
          if (iss_pre_queue_s3) begin
            page_limit_s2[timer] <=
              ({1'b0, page_limit_eff_s2[timer]} < {1'b0, cfg_adapt_min} + {1'b0, page_step}) ?
              cfg_adapt_min : page_limit_eff_s2[timer] - page_step;
          end
        end
        if (iss_ap_s3 && (iss_col_bank_s3 == timer[PDC_BANK_W-1:0])) begin
          page_closed_idle_s2[timer] <= 1'b1;
        end
      end
    end
  end

endmodule
