`include "pdc_widths.vh"

// Read and write mode of one channel
//
// Reads and writes are served in batches. A write batch starts at the high watermark and ends
// at the low one, a read batch lasts until the writes reach the high watermark again, and a
// critical read, a promoted entry, a flush or an empty queue may end a batch early once its
// minimum length is done. A critical read that hits an open row holds a read batch against the
// watermark and a flush, and ends a write batch at once when every write misses such a row, or
// after 4 * WR_BATCH cycles of a slow batch. A write batch also ends when none of its writes
// can be activated or hit while enough reads wait, and the high watermark then stays disarmed
// for a programmed number of reads. Rows that one direction has opened and not yet used, and
// banks it has closed to open its own row, are held for it, so a batch that can only wait for
// such banks ends early. We flag the last part of each batch, in which the row slot may carry
// the next direction's activations so that its first column commands find rows open. The
// direction never changes between the two column commands of an entry.
module pdc_sched_mode #(
  parameter integer RDQ_DEPTH = 48,
  parameter integer WRQ_DEPTH = 32
) (
  input  wire                                  clk,
  input  wire                                  rst_n,
  input  wire [`PDC_CFG_W-1:0]                 cfg,

  // queue state
  input  wire [$clog2(WRQ_DEPTH+1)-1:0]        wrq_count,
  input  wire [$clog2(RDQ_DEPTH+1)-1:0]        rdq_count,
  input  wire                                  sum_rd_any_s1,
  input  wire                                  sum_wr_any_s1,
  input  wire                                  sum_crit_wait_s1,
  input  wire                                  sum_prom_rd_s1,
  input  wire                                  sum_prom_wr_s1,
  input  wire                                  sum_flush_s1,
  input  wire [`PDC_NUM_BANKS-1:0]             sum_rd_hit_s1,
  input  wire [`PDC_NUM_BANKS-1:0]             sum_wr_hit_s1,
  input  wire [`PDC_NUM_BANKS-1:0]             sum_rd_miss_s1,
  input  wire [`PDC_NUM_BANKS-1:0]             sum_wr_miss_s1,
  input  wire [`PDC_NUM_BANKS-1:0]             sum_crit_hit_s1,
  input  wire [`PDC_NUM_BANKS-1:0]             sum_forced_s1,
  input  wire [`PDC_NUM_BANKS-1:0]             page_claim_rd_s2,
  input  wire [`PDC_NUM_BANKS-1:0]             page_claim_wr_s2,
  input  wire [`PDC_NUM_BANKS-1:0]             page_resv_rd_s2,
  input  wire [`PDC_NUM_BANKS-1:0]             page_resv_wr_s2,
  input  wire                                  gnt_pre_rd_s2,
  input  wire                                  gnt_pre_wr_s2,
  input  wire [`PDC_NUM_BANKS-1:0]             bt_open,
  input  wire [`PDC_NUM_BANKS-1:0]             mode_act_rdy_s1,
  input  wire [`PDC_NUM_BANKS-1:0]             mode_row_held_s1,
  input  wire                                  pend_any_s1,

  // column commands that went out, one cycle late
  input  wire                                  iss_rd_s3,
  input  wire                                  iss_wr_s3,
  input  wire                                  iss_rd_last_s3,

  // mode
  output reg                                   mode_wr_s2,
  output reg                                   mode_prep_s2,
  output reg                                   mode_drain_s2,
  output reg                                   mode_wr_stall_s2,
  output reg                                   mode_closing_s2,
  output wire                                  mode_switch_s1
);

`include "pdc_params.vh"
`include "pdc_regmap.vh"

  localparam integer WM_W    = PDC_CFG_SCHED_WM_WR_HI_MSB - PDC_CFG_SCHED_WM_WR_HI_LSB + 1;
  localparam integer COUNT_W = $clog2(WRQ_DEPTH + 1);
  localparam integer CYCLE_W = WM_W + 2;
  localparam integer CMP_W   = (COUNT_W > WM_W ? COUNT_W : WM_W) + 1;

  // Entries before the end of a batch in which the next direction's activations may go.
  // Writes need fewer, because the read-to-write gap is short.
  localparam integer PREP_WR_ENTRIES = 2;
  localparam integer PREP_RD_ENTRIES = 4;

  // Column commands before the minimum of a write batch that a waiting critical or promoted
  // read will end, counted as its last part.
  localparam integer PREP_RD_COLUMNS = 8;

  // The next direction's activations go first only until this many of its rows are open.
  // More only take row slots from the current direction, whose data bus is still busy.
  localparam integer PREP_OPEN_BANKS = 4;
  localparam integer OPEN_W          = 3;

  wire [WM_W-1:0] cfg_wr_hi    = cfg[PDC_CFG_SCHED_WM_WR_HI_MSB:PDC_CFG_SCHED_WM_WR_HI_LSB];
  wire [WM_W-1:0] cfg_wr_lo    = cfg[PDC_CFG_SCHED_WM_WR_LO_MSB:PDC_CFG_SCHED_WM_WR_LO_LSB];
  wire [WM_W-1:0] cfg_rd_batch = cfg[PDC_CFG_SCHED_WM_RD_BATCH_MSB:PDC_CFG_SCHED_WM_RD_BATCH_LSB];
  wire [WM_W-1:0] cfg_wr_batch = cfg[PDC_CFG_SCHED_WM_WR_BATCH_MSB:PDC_CFG_SCHED_WM_WR_BATCH_LSB];
  wire [WM_W-1:0] cfg_early_rd =
    cfg[PDC_CFG_SCHED_WM2_EARLY_READS_MSB:PDC_CFG_SCHED_WM2_EARLY_READS_LSB];
  wire [WM_W-1:0] cfg_rearm_rd =
    cfg[PDC_CFG_SCHED_WM2_REARM_READS_MSB:PDC_CFG_SCHED_WM2_REARM_READS_LSB];

  wire [CMP_W-1:0] mode_count_s1 = {{(CMP_W-COUNT_W){1'b0}}, wrq_count};
  wire [CMP_W-1:0] mode_hi_s1    = {{(CMP_W-WM_W){1'b0}}, cfg_wr_hi};
  wire [CMP_W-1:0] mode_lo_s1    = {{(CMP_W-WM_W){1'b0}}, cfg_wr_lo};

  reg  [WM_W-1:0] mode_batch_s2;
  reg             mode_own_s2;
  reg  [WM_W-1:0] mode_rearm_s2;
  reg             mode_armed_s2;
  reg             mode_early_s2;
  reg             mode_crit_cut_s2;
  reg             mode_claim_cut_s2;
  reg             mode_claim_yield_s2;
  reg             mode_wr_long_s2;
  reg [CYCLE_W-1:0] mode_cycles_s2;

  // Watermarks and minimum batches. The count includes the column commands of the previous
  // batch that leave after the change, but a batch also needs one command of its own, because
  // with a small minimum two promoted directions could otherwise hand the channel to
  // each other without either sending anything.
  wire mode_wr_hi_s1   = (mode_count_s1 >= mode_hi_s1) && (cfg_wr_hi != {WM_W{1'b0}}) &&
                         mode_armed_s2;
  wire mode_wr_lo_s1   = (mode_count_s1 <= mode_lo_s1);
  wire mode_rd_done_s1 = (mode_batch_s2 >= cfg_rd_batch) &&
                         (mode_own_s2 || (cfg_rd_batch == {WM_W{1'b0}}));
  wire mode_wr_done_s1 = (mode_batch_s2 >= cfg_wr_batch) &&
                         (mode_own_s2 || (cfg_wr_batch == {WM_W{1'b0}}));

  // ends of a batch
  wire mode_rd_forced_s1 = sum_crit_wait_s1 || sum_prom_rd_s1;

  // critical read on an open row
  wire [PDC_NUM_BANKS-1:0] mode_crit_open_s1 = sum_crit_hit_s1 & bt_open;
  wire                     mode_crit_hold_s1 = |mode_crit_open_s1;

  // Rows opened by the other direction for a promoted or critical entry and not yet used, and
  // banks it has closed for such an entry and not yet activated. The current direction can
  // neither close nor open them. A batch ends at once (the claim cut) when some of its
  // entries miss such a bank and none of the others can go now: none hits an open row, none
  // is queued for a free closed bank that is ready for an ACT, and every open row they miss
  // is claimed or, against a write, held by a critical read. A batch whose forced miss waits
  // for a claimed row ends after its minimum (the claim yield). Both are registered. A batch
  // whose own direction holds a claim or a reservation, or sends a forced PREpb now, ends only
  // once that row has had its column, or its entry would wait through the other batch with
  // the bank taken. A row that a critical read hits is left out, because no write closes it
  // anyway, and a critical read that ends a write batch does not wait for the writes' claims,
  // since the display bound counts on the long-batch end. While such an end waits, the batch
  // opens and closes no rows outside its reserved banks, so the claims run out.
  wire [PDC_NUM_BANKS-1:0] mode_resv_other_s1 = mode_wr_s2 ? page_resv_rd_s2 : page_resv_wr_s2;
  wire [PDC_NUM_BANKS-1:0] mode_claim_other_s1 =
    (bt_open & (mode_wr_s2 ? page_claim_rd_s2 : page_claim_wr_s2)) | mode_resv_other_s1;
  wire [PDC_NUM_BANKS-1:0] mode_dir_hit_s1  = mode_wr_s2 ? sum_wr_hit_s1 : sum_rd_hit_s1;
  wire [PDC_NUM_BANKS-1:0] mode_dir_miss_s1 = mode_wr_s2 ? sum_wr_miss_s1 : sum_rd_miss_s1;
  wire [PDC_NUM_BANKS-1:0] mode_barred_s1   =
    mode_claim_other_s1 | (mode_crit_open_s1 & {PDC_NUM_BANKS{mode_wr_s2}});

  wire mode_claim_cut_s1   = ((mode_dir_miss_s1 & mode_claim_other_s1) != {PDC_NUM_BANKS{1'b0}}) &&
                             ((mode_dir_hit_s1 & bt_open) == {PDC_NUM_BANKS{1'b0}}) &&
                             ((mode_dir_miss_s1 & ~bt_open & mode_act_rdy_s1 &
                               ~mode_resv_other_s1) == {PDC_NUM_BANKS{1'b0}}) &&
                             ((mode_dir_miss_s1 & bt_open & ~mode_barred_s1) ==
                              {PDC_NUM_BANKS{1'b0}});
  wire mode_claim_yield_s1 = ((sum_forced_s1 & mode_claim_other_s1) != {PDC_NUM_BANKS{1'b0}});
  wire mode_claim_wait_s1  = ((mode_wr_s2 ? (page_claim_wr_s2 | page_resv_wr_s2) :
                                            ((page_claim_rd_s2 & ~mode_crit_open_s1) |
                                             page_resv_rd_s2)) !=
                              {PDC_NUM_BANKS{1'b0}}) ||
                             (mode_wr_s2 ? gnt_pre_wr_s2 : gnt_pre_rd_s2);

  // A flush starts a write batch at once, unless a promoted or critical read waits. Then the
  // read batch first sends its minimum, and that read may end the write batch the flush
  // holds, because a stream of flushes would otherwise keep the channel writing past the cap.
  // Neither the watermark nor a flush ends a read batch while a critical read hits an open
  // row, since the writes could close that row before its column. A promoted write still
  // does, but only after a read of the batch's own even at a minimum of 0, because the cut
  // of a write batch needs no write of its own.
  wire mode_rd_end_s1     = (mode_claim_cut_s2 && !mode_crit_hold_s1) ||
                            (sum_flush_s1 && !mode_crit_hold_s1 &&
                             (!mode_rd_forced_s1 || mode_rd_done_s1)) ||
                            (mode_rd_done_s1 &&
                             ((mode_wr_hi_s1 && !mode_crit_hold_s1) ||
                              (sum_prom_wr_s1 && (mode_own_s2 || !mode_crit_hold_s1)) ||
                              (mode_claim_yield_s2 && !mode_crit_hold_s1)));
  wire mode_crit_end_s1   = sum_crit_wait_s1 &&
                            (mode_crit_cut_s2 || (mode_own_s2 && mode_wr_long_s2));
  wire mode_wr_end_s1     = mode_crit_end_s1 || mode_claim_cut_s2 ||
                            (mode_wr_done_s1 &&
                             (mode_rd_forced_s1 || (mode_wr_lo_s1 && !sum_flush_s1) ||
                              mode_early_s2 || mode_claim_yield_s2));
  wire mode_end_s1        = sum_rd_any_s1 && sum_wr_any_s1 &&
                            (mode_wr_s2 ? mode_wr_end_s1 : mode_rd_end_s1);

  wire mode_want_write_s1 = !mode_wr_s2 && sum_wr_any_s1 &&
                            (!sum_rd_any_s1 || (mode_end_s1 && !mode_claim_wait_s1));
  wire mode_want_read_s1  = mode_wr_s2 &&
                            (!sum_wr_any_s1 ||
                             (mode_end_s1 && (!mode_claim_wait_s1 || mode_crit_end_s1)));
  wire mode_to_write_s1   = mode_want_write_s1 && !pend_any_s1;
  wire mode_to_read_s1    = mode_want_read_s1 && !pend_any_s1;
  wire mode_want_s1       = mode_want_write_s1 || mode_want_read_s1;

  // Early end of a write batch. No queued write is in a closed bank that is ready for an ACT or
  // in an open row, no flush waits and at least EARLY_READS reads are queued. The flag is
  // registered, so it acts one cycle after the queues show it. EARLY_READS of 0 turns it off.
  wire [CMP_W-1:0] mode_rd_count_s1 =
    {{(CMP_W-$clog2(RDQ_DEPTH+1)){1'b0}}, rdq_count};
  wire mode_wr_stuck_s1 = ((sum_wr_hit_s1 & bt_open) == {PDC_NUM_BANKS{1'b0}}) &&
                          ((sum_wr_miss_s1 & ~bt_open & mode_act_rdy_s1) ==
                           {PDC_NUM_BANKS{1'b0}});
  wire mode_wr_held_s1 = ((sum_wr_hit_s1 & bt_open) == {PDC_NUM_BANKS{1'b0}}) &&
                         ((sum_wr_miss_s1 & ~(bt_open & mode_row_held_s1)) ==
                          {PDC_NUM_BANKS{1'b0}});

  // Every write misses a row that a critical read hits. None can go before the read, so the
  // batch ends whatever its length, also when one of the writes is promoted and before a
  // write of its own. The read batch that follows sends the read, since neither WR_HI nor a
  // flush can end it first.
  wire mode_crit_cut_s1 = mode_wr_s2 && sum_crit_wait_s1 && !sum_flush_s1 &&
                          (sum_wr_miss_s1 != {PDC_NUM_BANKS{1'b0}}) &&
                          ((sum_wr_hit_s1 & bt_open) == {PDC_NUM_BANKS{1'b0}}) &&
                          ((sum_wr_miss_s1 & ~mode_crit_open_s1) == {PDC_NUM_BANKS{1'b0}});

  // A write batch of row misses can take hundreds of cycles for its minimum, so a waiting
  // critical read ends it after 4 * WR_BATCH cycles.
  wire [CYCLE_W-1:0] mode_long_s1 = {cfg_wr_batch, 2'b00};
  wire [CYCLE_W-1:0] mode_cycles_next_s1 =
    mode_cycles_s2 + {{(CYCLE_W-1){1'b0}}, (mode_cycles_s2 != {CYCLE_W{1'b1}})};

  wire mode_early_s1 = mode_wr_s2 && mode_wr_stuck_s1 && !sum_flush_s1 &&
                       (cfg_early_rd != {WM_W{1'b0}}) &&
                       (mode_rd_count_s1 >= {{(CMP_W-WM_W){1'b0}}, cfg_early_rd});

  // next direction's open rows, counted by groups of four and saturated at PREP_OPEN_BANKS
  wire [PDC_NUM_BANKS-1:0] mode_next_open_s1 = bt_open &
                                              (mode_wr_s2 ? sum_rd_hit_s1 : sum_wr_hit_s1);
  reg  [OPEN_W-1:0]        mode_group_count_s1;
  reg  [OPEN_W:0]          mode_sum_s1;
  reg  [OPEN_W-1:0]        mode_next_count_s1;

  integer group;
  always @(*) begin
    mode_next_count_s1 = {OPEN_W{1'b0}};
    for (group = 0; group < PDC_NUM_BANKS / 4; group = group + 1) begin
      mode_group_count_s1 = {{(OPEN_W-1){1'b0}}, mode_next_open_s1[4*group]} +
                            {{(OPEN_W-1){1'b0}}, mode_next_open_s1[4*group+1]} +
                            {{(OPEN_W-1){1'b0}}, mode_next_open_s1[4*group+2]} +
                            {{(OPEN_W-1){1'b0}}, mode_next_open_s1[4*group+3]};
      mode_sum_s1 = {1'b0, mode_next_count_s1} + {1'b0, mode_group_count_s1};
      mode_next_count_s1 = (mode_sum_s1 >= PREP_OPEN_BANKS[OPEN_W:0]) ?
                           PREP_OPEN_BANKS[OPEN_W-1:0] : mode_sum_s1[OPEN_W-1:0];
    end
  end

  wire mode_next_short_s1 = (mode_next_count_s1 != PREP_OPEN_BANKS[OPEN_W-1:0]);

  // last part of a batch
  wire mode_prep_wr_s1 = !mode_wr_s2 && mode_rd_done_s1 && sum_wr_any_s1 &&
                         (mode_count_s1 + PREP_WR_ENTRIES[CMP_W-1:0] >= mode_hi_s1) &&
                         (cfg_wr_hi != {WM_W{1'b0}}) && mode_armed_s2;
  // A write batch that is about to end early, or that a waiting critical or promoted read will
  // end at its minimum, is in its last part as well.
  wire mode_wr_near_s1 = ({1'b0, mode_batch_s2} + PREP_RD_COLUMNS[WM_W:0] >=
                          {1'b0, cfg_wr_batch});
  wire mode_prep_rd_s1 = mode_wr_s2 && sum_rd_any_s1 &&
                         ((mode_wr_done_s1 &&
                           (mode_count_s1 <= mode_lo_s1 + PREP_RD_ENTRIES[CMP_W-1:0])) ||
                          mode_early_s1 || (mode_rd_forced_s1 && mode_wr_near_s1));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_wr_s2    <= 1'b0;
      mode_prep_s2  <= 1'b0;
      mode_batch_s2 <= {WM_W{1'b0}};
      mode_own_s2   <= 1'b0;
      mode_rearm_s2 <= {WM_W{1'b0}};
      mode_armed_s2 <= 1'b1;
      mode_early_s2 <= 1'b0;
      mode_drain_s2 <= 1'b0;
      mode_closing_s2 <= 1'b0;
      mode_wr_stall_s2 <= 1'b0;
      mode_crit_cut_s2 <= 1'b0;
      mode_claim_cut_s2   <= 1'b0;
      mode_claim_yield_s2 <= 1'b0;
      mode_wr_long_s2  <= 1'b0;
      mode_cycles_s2   <= {CYCLE_W{1'b0}};
    end else begin
      mode_early_s2    <= mode_early_s1;
      mode_crit_cut_s2 <= mode_crit_cut_s1 && !mode_switch_s1;
      mode_claim_cut_s2   <= mode_claim_cut_s1 && !mode_switch_s1;
      mode_claim_yield_s2 <= mode_claim_yield_s1 && !mode_switch_s1;

      // write batch length in cycles
      if (mode_switch_s1 || !mode_wr_s2) begin
        mode_cycles_s2  <= {CYCLE_W{1'b0}};
        mode_wr_long_s2 <= 1'b0;
      end else begin
        mode_cycles_s2  <= mode_cycles_next_s1;
        mode_wr_long_s2 <= ({1'b0, mode_cycles_next_s1} + {{CYCLE_W{1'b0}}, 1'b1} >=
                            {1'b0, mode_long_s1});
      end

      // A change that waits for a pending second column stops new first columns of two, or
      // entries interleaved over the bank groups would keep some entry pending for good.
      mode_drain_s2 <= mode_want_s1 && pend_any_s1;

      // a batch end that waits for the batch's own claims
      mode_closing_s2 <= mode_end_s1 && mode_claim_wait_s1 && !(mode_wr_s2 && mode_crit_end_s1);

      // A write batch that cannot end yet, in which every write misses a row that the reads
      // hold open, would wait for good, so those rows lose their hold.
      // The cut flag takes a cycle, in which the stall flag must not let a write close the
      // critical read's row.
      mode_wr_stall_s2 <= mode_wr_s2 && !mode_want_read_s1 && !mode_crit_cut_s1 &&
                          !mode_claim_cut_s1 && mode_wr_held_s1;

      // high watermark re-arm after an early end
      if (mode_to_read_s1 && mode_early_s2 && !mode_rd_forced_s1 &&
          !(mode_wr_lo_s1 && !sum_flush_s1) && sum_wr_any_s1) begin
        mode_armed_s2 <= (cfg_rearm_rd == {WM_W{1'b0}});
        mode_rearm_s2 <= {WM_W{1'b0}};
      end else if (!mode_armed_s2 && iss_rd_last_s3) begin
        mode_rearm_s2 <= mode_rearm_s2 + {{(WM_W-1){1'b0}}, 1'b1};
        if (mode_rearm_s2 + {{(WM_W-1){1'b0}}, 1'b1} >= cfg_rearm_rd) begin
          mode_armed_s2 <= 1'b1;
        end
      end

      mode_prep_s2 <= (mode_prep_wr_s1 || mode_prep_rd_s1) && mode_next_short_s1 &&
                      !mode_to_write_s1 && !mode_to_read_s1;
      if (mode_to_write_s1 || mode_to_read_s1) begin
        mode_wr_s2    <= !mode_wr_s2;
        mode_batch_s2 <= {WM_W{1'b0}};
        mode_own_s2   <= 1'b0;
      end else begin
        if ((iss_rd_s3 || iss_wr_s3) && (mode_batch_s2 != {WM_W{1'b1}})) begin
          mode_batch_s2 <= mode_batch_s2 + {{(WM_W-1){1'b0}}, 1'b1};
        end
        if (mode_wr_s2 ? iss_wr_s3 : iss_rd_s3) begin
          mode_own_s2 <= 1'b1;
        end
      end
    end
  end

  assign mode_switch_s1 = mode_to_write_s1 || mode_to_read_s1;

endmodule
