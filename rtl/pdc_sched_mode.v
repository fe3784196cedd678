`include "pdc_widths.vh"

// Read and write mode of one channel
//
// Reads and writes are served in batches. A write batch starts at the high watermark and ends
// at the low one, a read batch lasts until the writes reach the high watermark again, and a
// critical read, a promoted entry, a flush or an empty queue may end a batch early once its
// minimum length is done. We also flag the last part of each batch, in which the row slot
// prefers the next direction's activations so that its first column commands find rows open.
module pdc_sched_mode #(
  parameter integer WRQ_DEPTH = 32
) (
  input  wire                                  clk,
  input  wire                                  rst_n,
  input  wire [`PDC_CFG_W-1:0]                 cfg,
  input  wire [`PDC_TV_W-1:0]                  tim,

  // queue state
  input  wire [$clog2(WRQ_DEPTH+1)-1:0]        wrq_count,
  input  wire                                  sum_rd_any_s1,
  input  wire                                  sum_wr_any_s1,
  input  wire                                  sum_crit_wait_s1,
  input  wire                                  sum_prom_rd_s1,
  input  wire                                  sum_prom_wr_s1,
  input  wire                                  sum_flush_s1,
  input  wire [`PDC_NUM_BANKS-1:0]             sum_rd_hit_s1,
  input  wire [`PDC_NUM_BANKS-1:0]             sum_wr_hit_s1,
  input  wire [`PDC_NUM_BANKS-1:0]             bt_open,

  // column commands that went out, one cycle late
  input  wire                                  iss_rd_s3,
  input  wire                                  iss_wr_s3,

  // mode
  output reg                                   mode_wr_s2,
  output reg                                   mode_prep_s2,
  output reg                                   mode_next_room_s2,
  output reg                                   mode_wr_cover_s2,
  output wire                                  mode_switch_s1
);

`include "pdc_params.vh"
`include "pdc_regmap.vh"

  localparam integer WM_W    = PDC_CFG_SCHED_WM_WR_HI_MSB - PDC_CFG_SCHED_WM_WR_HI_LSB + 1;
  localparam integer COUNT_W = $clog2(WRQ_DEPTH + 1);
  localparam integer CMP_W   = (COUNT_W > WM_W ? COUNT_W : WM_W) + 1;

  // Write granules before the high watermark in which the writes' activations go first. The
  // write count grows by about one granule in three cycles, so two granules leave time for
  // the rows that the read-to-write gap covers.
  localparam integer PREP_WR_GRANULES = 2;

  localparam integer NCK_W  = 8;
  localparam integer ROWS_W = 4;
  localparam integer SPAN_W = NCK_W + 2;
  localparam [ROWS_W-1:0] ROWS_MAX = {ROWS_W{1'b1}};

  wire [WM_W-1:0] cfg_wr_hi    = cfg[PDC_CFG_SCHED_WM_WR_HI_MSB:PDC_CFG_SCHED_WM_WR_HI_LSB];
  wire [WM_W-1:0] cfg_wr_lo    = cfg[PDC_CFG_SCHED_WM_WR_LO_MSB:PDC_CFG_SCHED_WM_WR_LO_LSB];
  wire [WM_W-1:0] cfg_rd_batch = cfg[PDC_CFG_SCHED_WM_RD_BATCH_MSB:PDC_CFG_SCHED_WM_RD_BATCH_LSB];
  wire [WM_W-1:0] cfg_wr_batch = cfg[PDC_CFG_SCHED_WM_WR_BATCH_MSB:PDC_CFG_SCHED_WM_WR_BATCH_LSB];

  // Rows of the next direction opened ahead of a turnaround. The data bus rests for the gap
  // of the turnaround, and a row opened at the start of the gap is ready tRCD later, so the
  // ACT1s that tRRD lets into the gap plus tRCD are the rows the first column commands need.
  // Any earlier ACT of that direction only holds its bank idle. The division by tRRD runs as
  // repeated addition, one step a cycle, because the timing fields are quasi-static.
  wire [NCK_W-1:0] t_rcd  = tim[PDC_TV_TRCD_MSB:PDC_TV_TRCD_LSB];
  wire [NCK_W-1:0] t_rrd  = tim[PDC_TV_TRRD_MSB:PDC_TV_TRRD_LSB];
  wire [NCK_W-1:0] t_wtrl = tim[PDC_TV_TWTRL_MSB:PDC_TV_TWTRL_LSB];
  wire [NCK_W-1:0] t_rtw  = tim[PDC_TV_TRTW_MSB:PDC_TV_TRTW_LSB];
  wire [NCK_W-1:0] t_rl   = tim[PDC_TV_RLPH_MSB:PDC_TV_RLPH_LSB];
  wire [NCK_W-1:0] t_wl   = tim[PDC_TV_WLPH_MSB:PDC_TV_WLPH_LSB];

  reg  [SPAN_W-1:0] mode_span_rd_q;
  reg  [SPAN_W-1:0] mode_span_wr_q;
  reg  [SPAN_W-1:0] mode_acc_rd_q;
  reg  [SPAN_W-1:0] mode_acc_wr_q;
  reg  [ROWS_W-1:0] mode_step_rd_q;
  reg  [ROWS_W-1:0] mode_step_wr_q;
  reg  [ROWS_W-1:0] mode_ahead_rd_q;
  reg  [ROWS_W-1:0] mode_ahead_wr_q;

  // data-bus gaps of the two turnarounds, a granule being 2 nCK
  wire [SPAN_W-1:0] mode_gap_rd = {2'b00, t_wtrl} + {2'b00, t_rl} + {2'b00, t_rcd};
  wire [SPAN_W-1:0] mode_gap_wr = {2'b00, t_rtw} + {2'b00, t_wl} + {2'b00, t_rcd};
  wire [SPAN_W-1:0] mode_sub_rd = {2'b00, t_wl} + 2;
  wire [SPAN_W-1:0] mode_sub_wr = {2'b00, t_rl} + 2;
  wire [SPAN_W-1:0] mode_next_acc_rd = mode_acc_rd_q + {2'b00, t_rrd};
  wire [SPAN_W-1:0] mode_next_acc_wr = mode_acc_wr_q + {2'b00, t_rrd};
  wire              mode_done_rd = (mode_next_acc_rd >= mode_span_rd_q) || (mode_step_rd_q == ROWS_MAX);
  wire              mode_done_wr = (mode_next_acc_wr >= mode_span_wr_q) || (mode_step_wr_q == ROWS_MAX);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_span_rd_q  <= {SPAN_W{1'b0}};
      mode_span_wr_q  <= {SPAN_W{1'b0}};
      mode_acc_rd_q   <= {SPAN_W{1'b0}};
      mode_acc_wr_q   <= {SPAN_W{1'b0}};
      mode_step_rd_q  <= {{(ROWS_W-1){1'b0}}, 1'b1};
      mode_step_wr_q  <= {{(ROWS_W-1){1'b0}}, 1'b1};
      mode_ahead_rd_q <= {{(ROWS_W-1){1'b0}}, 1'b1};
      mode_ahead_wr_q <= {{(ROWS_W-1){1'b0}}, 1'b1};
    end else begin
      mode_span_rd_q <= (mode_gap_rd > mode_sub_rd) ? mode_gap_rd - mode_sub_rd : {SPAN_W{1'b0}};
      mode_span_wr_q <= (mode_gap_wr > mode_sub_wr) ? mode_gap_wr - mode_sub_wr : {SPAN_W{1'b0}};

      if (mode_done_rd) begin
        mode_ahead_rd_q <= mode_step_rd_q;
        mode_acc_rd_q   <= {SPAN_W{1'b0}};
        mode_step_rd_q  <= {{(ROWS_W-1){1'b0}}, 1'b1};
      end else begin
        mode_acc_rd_q  <= mode_next_acc_rd;
        mode_step_rd_q <= mode_step_rd_q + {{(ROWS_W-1){1'b0}}, 1'b1};
      end

      if (mode_done_wr) begin
        mode_ahead_wr_q <= mode_step_wr_q;
        mode_acc_wr_q   <= {SPAN_W{1'b0}};
        mode_step_wr_q  <= {{(ROWS_W-1){1'b0}}, 1'b1};
      end else begin
        mode_acc_wr_q  <= mode_next_acc_wr;
        mode_step_wr_q <= mode_step_wr_q + {{(ROWS_W-1){1'b0}}, 1'b1};
      end
    end
  end

  wire [CMP_W-1:0] mode_count_s1 = {{(CMP_W-COUNT_W){1'b0}}, wrq_count};
  wire [CMP_W-1:0] mode_hi_s1    = {{(CMP_W-WM_W){1'b0}}, cfg_wr_hi};
  wire [CMP_W-1:0] mode_lo_s1    = {{(CMP_W-WM_W){1'b0}}, cfg_wr_lo};

  reg  [WM_W-1:0] mode_batch_s2;
  reg             mode_own_s2;

  // Watermarks and minimum batches. The count includes the column commands of the previous
  // batch that leave after the change, but a batch also needs one command of its own, because
  // with a small minimum two promoted directions could otherwise hand the channel to
  // each other without either sending anything.
  wire mode_wr_hi_s1   = (mode_count_s1 >= mode_hi_s1) && (cfg_wr_hi != {WM_W{1'b0}});
  wire mode_wr_lo_s1   = (mode_count_s1 <= mode_lo_s1);
  wire mode_rd_done_s1 = (mode_batch_s2 >= cfg_rd_batch) &&
                         (mode_own_s2 || (cfg_rd_batch == {WM_W{1'b0}}));
  wire mode_wr_done_s1 = (mode_batch_s2 >= cfg_wr_batch) &&
                         (mode_own_s2 || (cfg_wr_batch == {WM_W{1'b0}}));

  // ends of a batch
  wire mode_rd_forced_s1 = sum_crit_wait_s1 || sum_prom_rd_s1;

  // A flush starts a write batch at once, unless a promoted or critical read waits. Then the
  // read batch first sends its minimum, and that read may end the write batch the flush
  // holds, because a stream of flushes would otherwise keep the channel writing past the cap.
  wire mode_to_write_s1 = !mode_wr_s2 && sum_wr_any_s1 &&
                          (!sum_rd_any_s1 ||
                           (sum_flush_s1 && (!mode_rd_forced_s1 || mode_rd_done_s1)) ||
                           (mode_rd_done_s1 && (mode_wr_hi_s1 || sum_prom_wr_s1)));
  wire mode_to_read_s1  = mode_wr_s2 &&
                          (!sum_wr_any_s1 ||
                           (sum_rd_any_s1 && mode_wr_done_s1 &&
                            (mode_rd_forced_s1 || (mode_wr_lo_s1 && !sum_flush_s1))));

  // open rows of each direction, counted up to 15
  wire [PDC_NUM_BANKS-1:0] mode_rd_open_s1 = bt_open & sum_rd_hit_s1;
  wire [PDC_NUM_BANKS-1:0] mode_wr_open_s1 = bt_open & sum_wr_hit_s1;
  reg  [ROWS_W:0]          mode_rd_rows_s1;
  reg  [ROWS_W:0]          mode_wr_rows_s1;

  integer bank;
  always @(*) begin
    mode_rd_rows_s1 = {(ROWS_W+1){1'b0}};
    mode_wr_rows_s1 = {(ROWS_W+1){1'b0}};
    for (bank = 0; bank < PDC_NUM_BANKS; bank = bank + 1) begin
      mode_rd_rows_s1 = mode_rd_rows_s1 + {{ROWS_W{1'b0}}, mode_rd_open_s1[bank]};
      mode_wr_rows_s1 = mode_wr_rows_s1 + {{ROWS_W{1'b0}}, mode_wr_open_s1[bank]};
    end
  end

  wire [ROWS_W:0] mode_next_rows_s1  = mode_wr_s2 ? mode_rd_rows_s1 : mode_wr_rows_s1;
  wire [ROWS_W:0] mode_next_ahead_s1 = {1'b0, mode_wr_s2 ? mode_ahead_rd_q : mode_ahead_wr_q};
  wire            mode_next_short_s1 = (mode_next_rows_s1 < mode_next_ahead_s1);

  // A write batch is covered when its open rows hold the rest of its granules, two to a row.
  // Its further activations would serve the next write batch, so they stop while reads wait.
  wire [CMP_W-1:0] mode_cover_s1 = mode_lo_s1 + {{(CMP_W-ROWS_W-2){1'b0}}, mode_wr_rows_s1, 1'b0};
  wire             mode_covered_s1 = mode_wr_s2 && mode_wr_done_s1 && sum_rd_any_s1 &&
                                     !sum_flush_s1 && !sum_prom_wr_s1 &&
                                     (mode_count_s1 <= mode_cover_s1);

  // last part of a batch
  wire mode_prep_wr_s1 = !mode_wr_s2 && mode_rd_done_s1 && sum_wr_any_s1 &&
                         (mode_count_s1 + PREP_WR_GRANULES[CMP_W-1:0] >= mode_hi_s1) &&
                         (cfg_wr_hi != {WM_W{1'b0}});
  wire mode_prep_rd_s1 = mode_covered_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_wr_s2    <= 1'b0;
      mode_prep_s2  <= 1'b0;
      mode_next_room_s2 <= 1'b1;
      mode_wr_cover_s2  <= 1'b0;
      mode_batch_s2 <= {WM_W{1'b0}};
      mode_own_s2   <= 1'b0;
    end else begin
      mode_prep_s2 <= (mode_prep_wr_s1 || mode_prep_rd_s1) && mode_next_short_s1 &&
                      !mode_to_write_s1 && !mode_to_read_s1;
      mode_next_room_s2 <= mode_next_short_s1 || mode_to_write_s1 || mode_to_read_s1;
      mode_wr_cover_s2  <= mode_covered_s1 && !mode_to_read_s1;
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
