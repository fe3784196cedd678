`include "pdc_widths.vh"

// Write command queue of one channel. Admission reserves an index at _s0 and writes the entry
// at _s2, the entry leaves the scheduler's view when its last column issues, and the index is
// reused only after the write buffer frees it. Every entry holds one line access with its
// granule mask and full flags, the reads and the one older write it waits for, a bit per
// granule that marks the youngest write of that granule and a bit for the youngest write of the
// line. With these the lookups of _s1 find at most one write for the new read and one for the
// new write.
module pdc_wr_queue #(
    parameter RDQ_DEPTH = 48,
    parameter WRQ_DEPTH = 32
) (
    input  wire                             clk,
    input  wire                             rst_n,
    input  wire [`PDC_CFG_W-1:0]            cfg,

    // index allocation
    output wire                             wrq_alloc_vld,
    output wire [`PDC_IDX_W(WRQ_DEPTH)-1:0] wrq_alloc_idx,
    input  wire                             adm_wr_take_s0,

    // lookup keys
    input  wire                             adm_rd_valid_s1,
    input  wire [`PDC_BANK_W-1:0]           adm_rd_bank_s1,
    input  wire [`PDC_ROW_W-1:0]            adm_rd_row_s1,
    input  wire [`PDC_LINE_COL_W-1:0]       adm_rd_line_s1,
    input  wire [`PDC_GMASK_W-1:0]          adm_rd_gmask_s1,
    input  wire                             adm_wr_valid_s1,
    input  wire [`PDC_BANK_W-1:0]           adm_wr_bank_s1,
    input  wire [`PDC_ROW_W-1:0]            adm_wr_row_s1,
    input  wire [`PDC_LINE_COL_W-1:0]       adm_wr_line_s1,
    input  wire [`PDC_GMASK_W-1:0]          adm_wr_gmask_s1,
    output wire [WRQ_DEPTH-1:0]             wrq_lkp_rd_s2,
    output wire                             wrq_lkp_rd_full_s2,
    output wire [WRQ_DEPTH-1:0]             wrq_lkp_wr_s2,
    output wire [WRQ_DEPTH-1:0]             wrq_lkp_gran_s2,

    // entry write
    input  wire                             adm_wr_valid_s2,
    input  wire [`PDC_IDX_W(WRQ_DEPTH)-1:0] adm_wr_idx_s2,
    input  wire [`PDC_BANK_W-1:0]           adm_wr_bank_s2,
    input  wire [`PDC_ROW_W-1:0]            adm_wr_row_s2,
    input  wire [`PDC_LINE_COL_W-1:0]       adm_wr_line_s2,
    input  wire [`PDC_GMASK_W-1:0]          adm_wr_gmask_s2,
    input  wire [`PDC_URG_W-1:0]            adm_wr_urg_s2,
    input  wire [`PDC_LINE_GRANS-1:0]       adm_wr_full_s2,
    input  wire [`PDC_AGE_W-1:0]            adm_wr_age_s2,
    input  wire [RDQ_DEPTH-1:0]             adm_wr_dep_rd_s2,
    input  wire                             adm_wr_dep_vld_s2,
    input  wire [`PDC_IDX_W(WRQ_DEPTH)-1:0] adm_wr_dep_idx_s2,
    input  wire [WRQ_DEPTH-1:0]             adm_wr_young_s2,
    input  wire                             adm_flush_valid_s2,
    input  wire [`PDC_IDX_W(WRQ_DEPTH)-1:0] adm_flush_idx_s2,
    input  wire [WRQ_DEPTH-1:0]             wbf_free,

    // scheduler broadcasts
    input  wire [RDQ_DEPTH-1:0]             sch_rd_issue,
    input  wire [WRQ_DEPTH-1:0]             sch_wr_issue,
    input  wire                             sch_act_valid,
    input  wire [`PDC_BANK_W-1:0]           sch_act_bank,
    input  wire [`PDC_ROW_W-1:0]            sch_act_row,
    input  wire                             sch_pre_valid,
    input  wire [`PDC_BANK_W-1:0]           sch_pre_bank,
    input  wire                             sch_pre_all,

    // entry state
    output wire [WRQ_DEPTH-1:0]             wrq_vld,
    output wire [WRQ_DEPTH-1:0]             wrq_dep_clr,
    output wire [WRQ_DEPTH*`PDC_BANK_W-1:0] wrq_bank,
    output wire [WRQ_DEPTH*`PDC_ROW_W-1:0]  wrq_row,
    output wire [WRQ_DEPTH*`PDC_LINE_COL_W-1:0] wrq_line,
    output wire [WRQ_DEPTH*`PDC_GMASK_W-1:0] wrq_gmask,
    output wire [WRQ_DEPTH-1:0]             wrq_hit,
    output wire [WRQ_DEPTH-1:0]             wrq_prom,
    output wire [WRQ_DEPTH*`PDC_URG_W-1:0]  wrq_urg,
    output wire [WRQ_DEPTH*`PDC_LINE_GRANS-1:0] wrq_full,
    output wire [WRQ_DEPTH-1:0]             wrq_flush,
    output wire [WRQ_DEPTH*WRQ_DEPTH-1:0]   wrq_older,
    output wire [$clog2(WRQ_DEPTH + 1)-1:0] wrq_count
);

  `include "pdc_params.vh"
  `include "pdc_regmap.vh"

  localparam integer NUM_ENTRIES = WRQ_DEPTH;
  localparam integer WRQ_IDX_W = (WRQ_DEPTH > 1) ? $clog2(WRQ_DEPTH) : 1;
  localparam integer WRQ_COUNT_W = $clog2(WRQ_DEPTH + 1);

  localparam [PDC_AGE_W-1:0] AGE_MAX = {PDC_AGE_W{1'b1}};

  // allocation
  reg                                  wrq_offer_vld_q;
  reg     [WRQ_IDX_W-1:0]              wrq_offer_idx_q;
  reg     [NUM_ENTRIES-1:0]            wrq_busy_q;
  wire    [NUM_ENTRIES-1:0]            wrq_offer_sel;
  wire    [NUM_ENTRIES-1:0]            wrq_take_sel_s0;
  wire    [NUM_ENTRIES-1:0]            wrq_spare;
  wire    [WRQ_IDX_W-1:0]              wrq_spare_idx;

  // entry state
  reg     [NUM_ENTRIES-1:0]            wrq_vld_q;
  reg     [NUM_ENTRIES-1:0]            wrq_young_line_q;
  reg     [NUM_ENTRIES*PDC_GMASK_W-1:0] wrq_young_gran_q;
  reg     [NUM_ENTRIES-1:0]            wrq_flush_q;
  reg     [NUM_ENTRIES*RDQ_DEPTH-1:0]  wrq_dep_rd_q;
  reg     [NUM_ENTRIES-1:0]            wrq_dep_wr_vld_q;
  reg     [NUM_ENTRIES-1:0]            wrq_dep_clr_q;
  reg     [NUM_ENTRIES-1:0]            wrq_hit_q;
  reg     [NUM_ENTRIES-1:0]            wrq_prom_q;
  reg     [WRQ_COUNT_W-1:0]            wrq_count_q;
  reg     [NUM_ENTRIES-1:0]            wrq_vld_next;
  reg     [NUM_ENTRIES-1:0]            wrq_young_line_next;
  reg     [NUM_ENTRIES*PDC_GMASK_W-1:0] wrq_young_gran_next;
  reg     [NUM_ENTRIES-1:0]            wrq_flush_next;
  reg     [NUM_ENTRIES*RDQ_DEPTH-1:0]  wrq_dep_rd_next;
  reg     [NUM_ENTRIES-1:0]            wrq_dep_wr_vld_next;
  reg     [NUM_ENTRIES-1:0]            wrq_dep_clr_next;
  reg     [NUM_ENTRIES-1:0]            wrq_hit_next;
  reg     [NUM_ENTRIES-1:0]            wrq_prom_next;
  wire    [NUM_ENTRIES-1:0]            wrq_write_sel_s2;
  wire    [NUM_ENTRIES-1:0]            wrq_flush_sel_s2;
  wire    [NUM_ENTRIES-1:0]            wrq_older_sel_s2;
  wire    [NUM_ENTRIES-1:0]            wrq_young_sel_s2;
  wire    [NUM_ENTRIES-1:0]            wrq_release;
  wire    [WRQ_COUNT_W-1:0]            wrq_write_count_s2;
  wire                                 wrq_issue_any;
  wire    [WRQ_COUNT_W-1:0]            wrq_issue_count;
  wire    [WRQ_IDX_W-1:0]              wrq_issue_idx;

  // entry payload
  reg     [NUM_ENTRIES*PDC_LINE_GRANS-1:0] wrq_full_q;
  reg     [NUM_ENTRIES*WRQ_IDX_W-1:0]  wrq_dep_wr_idx_q;
  reg     [NUM_ENTRIES*PDC_BANK_W-1:0] wrq_bank_q;
  reg     [NUM_ENTRIES*PDC_ROW_W-1:0]  wrq_row_q;
  reg     [NUM_ENTRIES*PDC_LINE_COL_W-1:0] wrq_line_q;
  reg     [NUM_ENTRIES*PDC_GMASK_W-1:0] wrq_gmask_q;
  reg     [NUM_ENTRIES*PDC_URG_W-1:0]  wrq_urg_q;
  reg     [NUM_ENTRIES*PDC_AGE_W-1:0]  wrq_age_q;

  // lookups of the new read and write
  reg     [NUM_ENTRIES-1:0]            wrq_lkp_rd_s1;
  reg     [NUM_ENTRIES-1:0]            wrq_lkp_wr_s1;
  reg     [NUM_ENTRIES-1:0]            wrq_lkp_gran_s1;
  reg     [NUM_ENTRIES-1:0]            wrq_lkp_cover_s1;
  reg     [NUM_ENTRIES-1:0]            wrq_line_rd_s1;
  reg     [NUM_ENTRIES-1:0]            wrq_line_wr_s1;
  reg     [NUM_ENTRIES-1:0]            wrq_lkp_rd_s2_q;
  reg                                  wrq_lkp_rd_full_s2_q;
  reg     [NUM_ENTRIES-1:0]            wrq_lkp_wr_s2_q;
  reg     [NUM_ENTRIES-1:0]            wrq_lkp_gran_s2_q;

  // promotion threshold
  reg                                  wrq_prom_thr_zero_q;
  reg     [PDC_AGE_W-1:0]              wrq_prom_thr_m1_q;
  wire    [PDC_AGE_W-1:0]              wrq_age_cap;
  wire    [PDC_AGE_W-1:0]              wrq_age_lead;
  wire    [PDC_AGE_W-1:0]              wrq_prom_thr;

  // row events
  wire                                 wrq_act_valid;
  wire    [PDC_BANK_W-1:0]             wrq_act_bank;
  wire    [PDC_ROW_W-1:0]              wrq_act_row;
  wire                                 wrq_new_hit_s2;
  wire    [PDC_NUM_BANKS-1:0]          wrq_pre_sel;

  integer                              i;
  integer                              j;
  integer                              e;

  // An index returns to the free list when the write buffer frees it, and never while its
  // entry still waits for its last column.
  assign wrq_release = wbf_free & ~wrq_vld_q;

  // index allocation
  assign wrq_offer_sel = {{(NUM_ENTRIES - 1) {1'b0}}, wrq_offer_vld_q} << wrq_offer_idx_q;
  assign wrq_take_sel_s0 = {{(NUM_ENTRIES - 1) {1'b0}}, adm_wr_take_s0} << wrq_offer_idx_q;
  assign wrq_spare = ~wrq_busy_q & ~wrq_offer_sel;
  assign wrq_spare_idx = first_index(wrq_spare);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wrq_offer_vld_q <= 1'b0;
      wrq_offer_idx_q <= {WRQ_IDX_W{1'b0}};
      wrq_busy_q      <= {NUM_ENTRIES{1'b0}};
    end else begin
      wrq_busy_q <= (wrq_busy_q | wrq_take_sel_s0) & ~wrq_release;
      if (adm_wr_take_s0 || !wrq_offer_vld_q) begin
        wrq_offer_vld_q <= |wrq_spare;
        wrq_offer_idx_q <= wrq_spare_idx;
      end
    end
  end

  assign wrq_alloc_vld = wrq_offer_vld_q;
  assign wrq_alloc_idx = wrq_offer_idx_q;

  // promotion threshold
  assign wrq_age_cap  = cfg[PDC_CFG_SCHED_AGE_CAP_MSB:PDC_CFG_SCHED_AGE_CAP_LSB];
  assign wrq_age_lead = cfg[PDC_CFG_SCHED_AGE_LEAD_MSB:PDC_CFG_SCHED_AGE_LEAD_LSB];
  assign wrq_prom_thr = (wrq_age_cap > wrq_age_lead) ? wrq_age_cap - wrq_age_lead
                                                     : {PDC_AGE_W{1'b0}};

  // The flag is registered together with the incremented age, so we compare the age with the
  // threshold minus one. A zero threshold is kept apart because the minus one wraps.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wrq_prom_thr_zero_q <= 1'b1;
      wrq_prom_thr_m1_q   <= {PDC_AGE_W{1'b0}};
    end else begin
      wrq_prom_thr_zero_q <= (wrq_prom_thr == {PDC_AGE_W{1'b0}});
      wrq_prom_thr_m1_q   <= wrq_prom_thr - {{(PDC_AGE_W - 1) {1'b0}}, 1'b1};
    end
  end

  // row events
  pdc_open_rows u_open_rows (
      .clk            (clk),
      .rst_n          (rst_n),
      .sch_act_valid  (sch_act_valid),
      .sch_act_bank   (sch_act_bank),
      .sch_act_row    (sch_act_row),
      .sch_pre_valid  (sch_pre_valid),
      .sch_pre_bank   (sch_pre_bank),
      .sch_pre_all    (sch_pre_all),
      .orw_act_valid  (wrq_act_valid),
      .orw_act_bank   (wrq_act_bank),
      .orw_act_row    (wrq_act_row),
      .orw_key_bank_s1(adm_wr_bank_s1),
      .orw_key_row_s1 (adm_wr_row_s1),
      .orw_key_bank_s2(adm_wr_bank_s2),
      .orw_key_row_s2 (adm_wr_row_s2),
      .orw_hit_s2     (wrq_new_hit_s2)
  );

  assign wrq_pre_sel = sch_pre_all
                     ? {PDC_NUM_BANKS{sch_pre_valid}}
                     : ({{(PDC_NUM_BANKS - 1) {1'b0}}, sch_pre_valid} << sch_pre_bank);

  // entry write, issue and flush
  assign wrq_write_sel_s2 = {{(NUM_ENTRIES - 1) {1'b0}}, adm_wr_valid_s2} << adm_wr_idx_s2;
  assign wrq_flush_sel_s2 = {{(NUM_ENTRIES - 1) {1'b0}}, adm_flush_valid_s2} << adm_flush_idx_s2;
  assign wrq_older_sel_s2 = {{(NUM_ENTRIES - 1) {1'b0}}, adm_wr_valid_s2 && adm_wr_dep_vld_s2}
                          << adm_wr_dep_idx_s2;
  assign wrq_young_sel_s2 = adm_wr_valid_s2 ? adm_wr_young_s2 : {NUM_ENTRIES{1'b0}};
  assign wrq_issue_any = |sch_wr_issue;
  assign wrq_issue_idx = onehot_index(sch_wr_issue);

  always @(*) begin
    for (i = 0; i < NUM_ENTRIES; i = i + 1) begin
      wrq_vld_next[i]      = wrq_vld_q[i];
      wrq_young_line_next[i] = wrq_young_line_q[i];
      wrq_young_gran_next[i*PDC_GMASK_W+:PDC_GMASK_W] = wrq_young_gran_q[i*PDC_GMASK_W+:PDC_GMASK_W];
      wrq_flush_next[i]    = wrq_flush_q[i];
      wrq_hit_next[i]      = wrq_hit_q[i];

      if (wrq_write_sel_s2[i]) begin
        wrq_dep_rd_next[i*RDQ_DEPTH+:RDQ_DEPTH] = adm_wr_dep_rd_s2;
        wrq_dep_wr_vld_next[i] = adm_wr_dep_vld_s2;
        wrq_vld_next[i]        = 1'b1;
        wrq_young_line_next[i] = 1'b1;
        wrq_young_gran_next[i*PDC_GMASK_W+:PDC_GMASK_W] = adm_wr_gmask_s2;
        wrq_flush_next[i]      = 1'b0;
        wrq_hit_next[i]        = wrq_new_hit_s2;
        wrq_prom_next[i]       = wrq_prom_thr_zero_q || (adm_wr_age_s2 >= wrq_prom_thr_m1_q);
      end else begin
        wrq_dep_rd_next[i*RDQ_DEPTH+:RDQ_DEPTH] = wrq_dep_rd_q[i*RDQ_DEPTH+:RDQ_DEPTH]
                                                & ~sch_rd_issue;
        wrq_dep_wr_vld_next[i] = wrq_dep_wr_vld_q[i];
        if (wrq_issue_any && (wrq_dep_wr_idx_q[i*WRQ_IDX_W+:WRQ_IDX_W] == wrq_issue_idx)) begin
          wrq_dep_wr_vld_next[i] = 1'b0;
        end

        if (sch_wr_issue[i]) begin
          wrq_vld_next[i]   = 1'b0;
          wrq_flush_next[i] = 1'b0;
        end else if (wrq_flush_sel_s2[i]) begin
          wrq_flush_next[i] = 1'b1;
        end

        if (wrq_older_sel_s2[i]) begin
          wrq_young_line_next[i] = 1'b0;
        end
        if (wrq_young_sel_s2[i]) begin
          wrq_young_gran_next[i*PDC_GMASK_W+:PDC_GMASK_W] =
              wrq_young_gran_q[i*PDC_GMASK_W+:PDC_GMASK_W] & ~adm_wr_gmask_s2;
        end

        if (wrq_pre_sel[wrq_bank_q[i*PDC_BANK_W+:PDC_BANK_W]]) begin
          wrq_hit_next[i] = 1'b0;
        end else if (wrq_act_valid && (wrq_bank_q[i*PDC_BANK_W+:PDC_BANK_W] == wrq_act_bank)) begin
          wrq_hit_next[i] = (wrq_row_q[i*PDC_ROW_W+:PDC_ROW_W] == wrq_act_row);
        end

        wrq_prom_next[i] = wrq_prom_thr_zero_q
                        || (wrq_age_q[i*PDC_AGE_W+:PDC_AGE_W] >= wrq_prom_thr_m1_q);
      end

      wrq_dep_clr_next[i] = !(|wrq_dep_rd_next[i*RDQ_DEPTH+:RDQ_DEPTH]) && !wrq_dep_wr_vld_next[i];
    end
  end

  assign wrq_write_count_s2 = {{(WRQ_COUNT_W - 1) {1'b0}}, adm_wr_valid_s2};
  assign wrq_issue_count    = {{(WRQ_COUNT_W - 1) {1'b0}}, wrq_issue_any};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wrq_vld_q        <= {NUM_ENTRIES{1'b0}};
      wrq_young_line_q <= {NUM_ENTRIES{1'b0}};
      wrq_young_gran_q <= {(NUM_ENTRIES * PDC_GMASK_W) {1'b0}};
      wrq_flush_q      <= {NUM_ENTRIES{1'b0}};
      wrq_dep_rd_q     <= {(NUM_ENTRIES * RDQ_DEPTH) {1'b0}};
      wrq_dep_wr_vld_q <= {NUM_ENTRIES{1'b0}};
      wrq_dep_clr_q    <= {NUM_ENTRIES{1'b1}};
      wrq_hit_q        <= {NUM_ENTRIES{1'b0}};
      wrq_prom_q       <= {NUM_ENTRIES{1'b0}};
      wrq_count_q      <= {WRQ_COUNT_W{1'b0}};
    end else begin
      wrq_vld_q        <= wrq_vld_next;
      wrq_young_line_q <= wrq_young_line_next;
      wrq_young_gran_q <= wrq_young_gran_next;
      wrq_flush_q      <= wrq_flush_next;
      wrq_dep_rd_q     <= wrq_dep_rd_next;
      wrq_dep_wr_vld_q <= wrq_dep_wr_vld_next;
      wrq_dep_clr_q    <= wrq_dep_clr_next;
      wrq_hit_q        <= wrq_hit_next;
      wrq_prom_q       <= wrq_prom_next;
      wrq_count_q      <= wrq_count_q + wrq_write_count_s2 - wrq_issue_count;
    end
  end

  // Payload fields are not reset because they are read only while the entry is valid.
  always @(posedge clk) begin
    for (j = 0; j < NUM_ENTRIES; j = j + 1) begin
      if (wrq_write_sel_s2[j]) begin
        wrq_full_q[j*PDC_LINE_GRANS+:PDC_LINE_GRANS] <= adm_wr_full_s2;
        wrq_dep_wr_idx_q[j*WRQ_IDX_W+:WRQ_IDX_W] <= adm_wr_dep_idx_s2;
        wrq_bank_q[j*PDC_BANK_W+:PDC_BANK_W]     <= adm_wr_bank_s2;
        wrq_row_q[j*PDC_ROW_W+:PDC_ROW_W]        <= adm_wr_row_s2;
        wrq_line_q[j*PDC_LINE_COL_W+:PDC_LINE_COL_W] <= adm_wr_line_s2;
        wrq_gmask_q[j*PDC_GMASK_W+:PDC_GMASK_W]  <= adm_wr_gmask_s2;
        wrq_urg_q[j*PDC_URG_W+:PDC_URG_W]        <= adm_wr_urg_s2;
        wrq_age_q[j*PDC_AGE_W+:PDC_AGE_W]        <= age_next(adm_wr_age_s2);
      end else if (wrq_vld_q[j]) begin
        wrq_age_q[j*PDC_AGE_W+:PDC_AGE_W] <= age_next(wrq_age_q[j*PDC_AGE_W+:PDC_AGE_W]);
      end
    end
  end

  // age order
  pdc_age_matrix #(
      .DEPTH(NUM_ENTRIES)
  ) u_age_matrix (
      .clk          (clk),
      .rst_n        (rst_n),
      .age_write    (adm_wr_valid_s2),
      .age_write_idx(adm_wr_idx_s2),
      .age_live     (wrq_vld_q & ~sch_wr_issue),
      .age_older    (wrq_older)
  );

  // The read follows the youngest write that overlaps its mask. That is the youngest write of
  // the line if it overlaps at all, and otherwise a write that is still the youngest of every
  // granule of the read. Each result has at most one bit set.
  always @(*) begin
    for (e = 0; e < NUM_ENTRIES; e = e + 1) begin
      wrq_line_rd_s1[e] = wrq_vld_q[e]
                       && (wrq_bank_q[e*PDC_BANK_W+:PDC_BANK_W] == adm_rd_bank_s1)
                       && (wrq_row_q[e*PDC_ROW_W+:PDC_ROW_W] == adm_rd_row_s1)
                       && (wrq_line_q[e*PDC_LINE_COL_W+:PDC_LINE_COL_W] == adm_rd_line_s1);
      wrq_line_wr_s1[e] = wrq_vld_q[e]
                       && (wrq_bank_q[e*PDC_BANK_W+:PDC_BANK_W] == adm_wr_bank_s1)
                       && (wrq_row_q[e*PDC_ROW_W+:PDC_ROW_W] == adm_wr_row_s1)
                       && (wrq_line_q[e*PDC_LINE_COL_W+:PDC_LINE_COL_W] == adm_wr_line_s1);

      wrq_lkp_rd_s1[e] = adm_rd_valid_s1 && wrq_line_rd_s1[e] && !sch_wr_issue[e]
                      && (wrq_young_line_q[e]
                          ? (|(wrq_young_gran_q[e*PDC_GMASK_W+:PDC_GMASK_W] & adm_rd_gmask_s1))
                          : ((adm_rd_gmask_s1 & ~wrq_young_gran_q[e*PDC_GMASK_W+:PDC_GMASK_W])
                             == {PDC_GMASK_W{1'b0}}));
      wrq_lkp_cover_s1[e] = (adm_rd_gmask_s1 & ~wrq_full_q[e*PDC_LINE_GRANS+:PDC_LINE_GRANS])
                         == {PDC_GMASK_W{1'b0}};

      wrq_lkp_wr_s1[e] = adm_wr_valid_s1 && wrq_line_wr_s1[e] && wrq_young_line_q[e]
                      && !sch_wr_issue[e];
      wrq_lkp_gran_s1[e] = adm_wr_valid_s1 && wrq_line_wr_s1[e] && !sch_wr_issue[e]
                        && (|(wrq_young_gran_q[e*PDC_GMASK_W+:PDC_GMASK_W] & adm_wr_gmask_s1));
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wrq_lkp_rd_s2_q      <= {NUM_ENTRIES{1'b0}};
      wrq_lkp_rd_full_s2_q <= 1'b0;
      wrq_lkp_wr_s2_q      <= {NUM_ENTRIES{1'b0}};
      wrq_lkp_gran_s2_q    <= {NUM_ENTRIES{1'b0}};
    end else begin
      wrq_lkp_rd_s2_q      <= wrq_lkp_rd_s1;
      wrq_lkp_rd_full_s2_q <= |(wrq_lkp_rd_s1 & wrq_lkp_cover_s1);
      wrq_lkp_wr_s2_q      <= wrq_lkp_wr_s1;
      wrq_lkp_gran_s2_q    <= wrq_lkp_gran_s1;
    end
  end

  assign wrq_lkp_rd_s2      = wrq_lkp_rd_s2_q;
  assign wrq_lkp_rd_full_s2 = wrq_lkp_rd_full_s2_q;
  assign wrq_lkp_wr_s2      = wrq_lkp_wr_s2_q;
  assign wrq_lkp_gran_s2    = wrq_lkp_gran_s2_q;

  // exported state
  assign wrq_vld     = wrq_vld_q;
  assign wrq_dep_clr = wrq_dep_clr_q;
  assign wrq_bank    = wrq_bank_q;
  assign wrq_row     = wrq_row_q;
  assign wrq_line    = wrq_line_q;
  assign wrq_gmask   = wrq_gmask_q;
  assign wrq_hit     = wrq_hit_q;
  assign wrq_prom    = wrq_prom_q;
  assign wrq_urg     = wrq_urg_q;
  assign wrq_full    = wrq_full_q;
  assign wrq_flush   = wrq_flush_q;
  assign wrq_count   = wrq_count_q;

  // saturating age step
  function automatic [PDC_AGE_W-1:0] age_next;
    input [PDC_AGE_W-1:0] age;
    begin
      age_next = (age == AGE_MAX) ? age : age + {{(PDC_AGE_W - 1) {1'b0}}, 1'b1};
    end
  endfunction

  // lowest set bit
  function automatic [WRQ_IDX_W-1:0] first_index;
    input [NUM_ENTRIES-1:0] bits;
    integer k;
    begin
      first_index = {WRQ_IDX_W{1'b0}};
      for (k = NUM_ENTRIES - 1; k >= 0; k = k - 1) begin
        if (bits[k]) begin
          first_index = k[WRQ_IDX_W-1:0];
        end
      end
    end
  endfunction

  // index of a one-hot vector
  function automatic [WRQ_IDX_W-1:0] onehot_index;
    input [NUM_ENTRIES-1:0] bits;
    integer k;
    begin
      onehot_index = {WRQ_IDX_W{1'b0}};
      for (k = 0; k < NUM_ENTRIES; k = k + 1) begin
        if (bits[k]) begin
          onehot_index = onehot_index | k[WRQ_IDX_W-1:0];
        end
      end
    end
  endfunction

endmodule
