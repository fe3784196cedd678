`include "pdc_widths.vh"

// Read command queue of one channel. Admission reserves an index at _s0 and writes the entry
// there at _s2, and the entry is freed when the scheduler issues its last column or when
// admission serves the read from the write buffer instead. Every entry holds one line access
// with its granule mask and a tag per granule, its row-hit bit, age, class flags and at most one
// write it waits for. The new write of _s1 is compared with every unissued entry on bank, row
// and line, and matches where the masks overlap.
module pdc_rd_queue #(
    parameter RDQ_DEPTH = 48,
    parameter RDQ_CRIT  = 4,
    parameter WRQ_DEPTH = 32
) (
    input  wire                                           clk,
    input  wire                                           rst_n,
    input  wire [`PDC_CFG_W-1:0]                          cfg,
    input  wire [`PDC_WAKE_LAT_W-1:0]                     wake_lat,

    // index allocation
    output wire                                           rdq_alloc_vld,
    output wire                                           rdq_alloc_norm,
    output wire [`PDC_IDX_W(RDQ_DEPTH)-1:0]               rdq_alloc_idx,
    input  wire                                           adm_rd_take_s0,

    // lookup keys
    input  wire                                           adm_rd_valid_s1,
    input  wire [`PDC_BANK_W-1:0]                         adm_rd_bank_s1,
    input  wire [`PDC_ROW_W-1:0]                          adm_rd_row_s1,
    input  wire                                           adm_wr_valid_s1,
    input  wire [`PDC_BANK_W-1:0]                         adm_wr_bank_s1,
    input  wire [`PDC_ROW_W-1:0]                          adm_wr_row_s1,
    input  wire [`PDC_LINE_COL_W-1:0]                     adm_wr_line_s1,
    input  wire [`PDC_GMASK_W-1:0]                        adm_wr_gmask_s1,
    output wire [RDQ_DEPTH-1:0]                           rdq_lkp_wr_s2,

    // entry write
    input  wire                                           adm_rd_valid_s2,
    input  wire                                           adm_rd_release_s2,
    input  wire [`PDC_IDX_W(RDQ_DEPTH)-1:0]               adm_rd_idx_s2,
    input  wire [`PDC_BANK_W-1:0]                         adm_rd_bank_s2,
    input  wire [`PDC_ROW_W-1:0]                          adm_rd_row_s2,
    input  wire [`PDC_LINE_COL_W-1:0]                     adm_rd_line_s2,
    input  wire [`PDC_GMASK_W-1:0]                        adm_rd_gmask_s2,
    input  wire [`PDC_LINE_GRANS*(`PDC_PORT_W+`PDC_SLOT_W)-1:0] adm_rd_tag_s2,
    input  wire [`PDC_URG_W-1:0]                          adm_rd_urg_s2,
    input  wire                                           adm_rd_disp_s2,
    input  wire [`PDC_AGE_W-1:0]                          adm_rd_age_s2,
    input  wire                                           adm_rd_dep_vld_s2,
    input  wire [`PDC_IDX_W(WRQ_DEPTH)-1:0]               adm_rd_dep_idx_s2,

    // scheduler broadcasts
    input  wire [RDQ_DEPTH-1:0]                           sch_rd_issue,
    input  wire [WRQ_DEPTH-1:0]                           sch_wr_issue,
    input  wire                                           sch_act_valid,
    input  wire [`PDC_BANK_W-1:0]                         sch_act_bank,
    input  wire [`PDC_ROW_W-1:0]                          sch_act_row,
    input  wire                                           sch_pre_valid,
    input  wire [`PDC_BANK_W-1:0]                         sch_pre_bank,
    input  wire                                           sch_pre_all,

    // entry state
    output wire [RDQ_DEPTH-1:0]                           rdq_vld,
    output wire [RDQ_DEPTH-1:0]                           rdq_dep_clr,
    output wire [RDQ_DEPTH*`PDC_BANK_W-1:0]               rdq_bank,
    output wire [RDQ_DEPTH*`PDC_ROW_W-1:0]                rdq_row,
    output wire [RDQ_DEPTH*`PDC_LINE_COL_W-1:0]           rdq_line,
    output wire [RDQ_DEPTH*`PDC_GMASK_W-1:0]              rdq_gmask,
    output wire [RDQ_DEPTH*`PDC_LINE_GRANS*(`PDC_PORT_W+`PDC_SLOT_W)-1:0] rdq_tag,
    output wire [RDQ_DEPTH-1:0]                           rdq_hit,
    output wire [RDQ_DEPTH-1:0]                           rdq_crit,
    output wire [RDQ_DEPTH-1:0]                           rdq_prom,
    output wire [RDQ_DEPTH*`PDC_URG_W-1:0]                rdq_urg,
    output wire [RDQ_DEPTH*RDQ_DEPTH-1:0]                 rdq_older,
    output wire [$clog2(RDQ_DEPTH + 1)-1:0]               rdq_count
);

  `include "pdc_params.vh"
  `include "pdc_regmap.vh"

  localparam integer NUM_ENTRIES = RDQ_DEPTH;
  localparam integer RDQ_IDX_W = (RDQ_DEPTH > 1) ? $clog2(RDQ_DEPTH) : 1;
  localparam integer WRQ_IDX_W = (WRQ_DEPTH > 1) ? $clog2(WRQ_DEPTH) : 1;
  localparam integer RDQ_COUNT_W = $clog2(RDQ_DEPTH + 1);
  localparam integer TAG_W = PDC_LINE_GRANS * (PDC_PORT_W + PDC_SLOT_W);
  localparam integer CRIT_AGE_W = PDC_QOS_DISPLAY_CRIT_AGE_MSB - PDC_QOS_DISPLAY_CRIT_AGE_LSB + 1;

  localparam [PDC_AGE_W-1:0] AGE_MAX = {PDC_AGE_W{1'b1}};
  localparam [RDQ_COUNT_W-1:0] CRIT_FREE = RDQ_CRIT[RDQ_COUNT_W-1:0];
  localparam [RDQ_COUNT_W-1:0] COUNT_ONE = {{(RDQ_COUNT_W - 1) {1'b0}}, 1'b1};

  // allocation
  reg                                  rdq_offer_vld_q;
  reg     [RDQ_IDX_W-1:0]              rdq_offer_idx_q;
  reg     [NUM_ENTRIES-1:0]            rdq_busy_q;
  reg     [RDQ_COUNT_W-1:0]            rdq_free_count_q;
  reg                                  rdq_norm_q;
  wire    [NUM_ENTRIES-1:0]            rdq_offer_sel;
  wire    [NUM_ENTRIES-1:0]            rdq_take_sel_s0;
  wire    [NUM_ENTRIES-1:0]            rdq_release_sel;
  wire    [NUM_ENTRIES-1:0]            rdq_spare;
  wire    [RDQ_IDX_W-1:0]              rdq_spare_idx;
  wire                                 rdq_issue_any;
  wire    [RDQ_COUNT_W-1:0]            rdq_issue_count;
  wire    [RDQ_COUNT_W-1:0]            rdq_release_count;
  wire    [RDQ_COUNT_W-1:0]            rdq_free_before_take;
  wire    [RDQ_COUNT_W-1:0]            rdq_free_count_next;
  wire                                 rdq_norm_with_take;
  wire                                 rdq_norm_without_take;

  // entry state
  reg     [NUM_ENTRIES-1:0]            rdq_vld_q;
  reg     [NUM_ENTRIES-1:0]            rdq_dep_vld_q;
  reg     [NUM_ENTRIES-1:0]            rdq_disp_q;
  reg     [NUM_ENTRIES-1:0]            rdq_hit_q;
  reg     [NUM_ENTRIES-1:0]            rdq_crit_q;
  reg     [NUM_ENTRIES-1:0]            rdq_prom_q;
  reg     [RDQ_COUNT_W-1:0]            rdq_count_q;
  reg     [NUM_ENTRIES-1:0]            rdq_vld_next;
  reg     [NUM_ENTRIES-1:0]            rdq_dep_vld_next;
  reg     [NUM_ENTRIES-1:0]            rdq_disp_next;
  reg     [NUM_ENTRIES-1:0]            rdq_hit_next;
  reg     [NUM_ENTRIES-1:0]            rdq_crit_next;
  reg     [NUM_ENTRIES-1:0]            rdq_prom_next;
  wire    [NUM_ENTRIES-1:0]            rdq_write_sel_s2;
  wire    [RDQ_COUNT_W-1:0]            rdq_write_count_s2;
  wire                                 rdq_wr_issue_any;
  wire    [WRQ_IDX_W-1:0]              rdq_wr_issue_idx;

  // entry payload
  reg     [NUM_ENTRIES*WRQ_IDX_W-1:0]  rdq_dep_idx_q;
  reg     [NUM_ENTRIES*PDC_BANK_W-1:0] rdq_bank_q;
  reg     [NUM_ENTRIES*PDC_ROW_W-1:0]  rdq_row_q;
  reg     [NUM_ENTRIES*PDC_LINE_COL_W-1:0] rdq_line_q;
  reg     [NUM_ENTRIES*PDC_GMASK_W-1:0] rdq_gmask_q;
  reg     [NUM_ENTRIES*TAG_W-1:0]      rdq_tag_q;
  reg     [NUM_ENTRIES*PDC_URG_W-1:0]  rdq_urg_q;
  reg     [NUM_ENTRIES*PDC_AGE_W-1:0]  rdq_age_q;

  // lookup of the new write
  reg     [NUM_ENTRIES-1:0]            rdq_lkp_wr_s1;
  reg     [NUM_ENTRIES-1:0]            rdq_lkp_wr_s2_q;

  // thresholds
  reg                                  rdq_prom_thr_zero_q;
  reg     [PDC_AGE_W-1:0]              rdq_prom_thr_m1_q;
  reg                                  rdq_crit_thr_zero_q;
  reg     [PDC_AGE_W-1:0]              rdq_crit_thr_m1_q;
  wire    [PDC_AGE_W-1:0]              rdq_age_cap;
  wire    [PDC_AGE_W-1:0]              rdq_age_lead;
  wire    [PDC_AGE_W-1:0]              rdq_prom_thr;
  wire    [CRIT_AGE_W-1:0]             rdq_crit_age;
  wire    [CRIT_AGE_W-1:0]             rdq_crit_thr;

  // row events
  wire                                 rdq_act_valid;
  wire    [PDC_BANK_W-1:0]             rdq_act_bank;
  wire    [PDC_ROW_W-1:0]              rdq_act_row;
  wire                                 rdq_new_hit_s2;
  wire    [PDC_NUM_BANKS-1:0]          rdq_pre_sel;

  wire                                 rdq_unused_key_valid;

  integer                              i;
  integer                              j;
  integer                              e;

  // The open-row lookup runs on every key, valid or not.
  assign rdq_unused_key_valid = adm_rd_valid_s1;

  // index allocation
  assign rdq_offer_sel = {{(NUM_ENTRIES - 1) {1'b0}}, rdq_offer_vld_q} << rdq_offer_idx_q;
  assign rdq_take_sel_s0 = {{(NUM_ENTRIES - 1) {1'b0}}, adm_rd_take_s0} << rdq_offer_idx_q;
  assign rdq_release_sel = sch_rd_issue
                         | ({{(NUM_ENTRIES - 1) {1'b0}}, adm_rd_release_s2} << adm_rd_idx_s2);
  assign rdq_spare = ~rdq_busy_q & ~rdq_offer_sel;
  assign rdq_spare_idx = first_index(rdq_spare);

  // free count
  assign rdq_issue_any = |sch_rd_issue;
  assign rdq_issue_count = {{(RDQ_COUNT_W - 1) {1'b0}}, rdq_issue_any};
  assign rdq_release_count = {{(RDQ_COUNT_W - 1) {1'b0}}, adm_rd_release_s2};
  assign rdq_free_before_take = rdq_free_count_q + rdq_issue_count + rdq_release_count;
  assign rdq_free_count_next = adm_rd_take_s0 ? rdq_free_before_take - COUNT_ONE
                                              : rdq_free_before_take;

  // We compare both outcomes ahead of the take because it arrives late from the port pick.
  assign rdq_norm_with_take = rdq_free_before_take > CRIT_FREE + 1'b1;
  assign rdq_norm_without_take = rdq_free_before_take > CRIT_FREE;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdq_offer_vld_q  <= 1'b0;
      rdq_offer_idx_q  <= {RDQ_IDX_W{1'b0}};
      rdq_busy_q       <= {NUM_ENTRIES{1'b0}};
      rdq_free_count_q <= NUM_ENTRIES[RDQ_COUNT_W-1:0];
      rdq_norm_q       <= 1'b0;
    end else begin
      rdq_busy_q       <= (rdq_busy_q | rdq_take_sel_s0) & ~rdq_release_sel;
      rdq_free_count_q <= rdq_free_count_next;
      rdq_norm_q       <= adm_rd_take_s0 ? rdq_norm_with_take : rdq_norm_without_take;
      if (adm_rd_take_s0 || !rdq_offer_vld_q) begin
        rdq_offer_vld_q <= |rdq_spare;
        rdq_offer_idx_q <= rdq_spare_idx;
      end
    end
  end

  assign rdq_alloc_vld  = rdq_offer_vld_q;
  assign rdq_alloc_norm = rdq_offer_vld_q && rdq_norm_q;
  assign rdq_alloc_idx  = rdq_offer_idx_q;

  // promotion and display thresholds
  assign rdq_age_cap  = cfg[PDC_CFG_SCHED_AGE_CAP_MSB:PDC_CFG_SCHED_AGE_CAP_LSB];
  assign rdq_age_lead = cfg[PDC_CFG_SCHED_AGE_LEAD_MSB:PDC_CFG_SCHED_AGE_LEAD_LSB];
  assign rdq_prom_thr = (rdq_age_cap > rdq_age_lead) ? rdq_age_cap - rdq_age_lead
                                                     : {PDC_AGE_W{1'b0}};

  assign rdq_crit_age = cfg[PDC_CFG_QOS_DISPLAY_CRIT_AGE_MSB:PDC_CFG_QOS_DISPLAY_CRIT_AGE_LSB];
  assign rdq_crit_thr = (rdq_crit_age > wake_lat) ? rdq_crit_age - wake_lat
                                                  : {CRIT_AGE_W{1'b0}};

  // The flags are registered together with the incremented age, so we compare the age with the
  // threshold minus one. A zero threshold is kept apart because the minus one wraps.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdq_prom_thr_zero_q <= 1'b1;
      rdq_prom_thr_m1_q   <= {PDC_AGE_W{1'b0}};
      rdq_crit_thr_zero_q <= 1'b1;
      rdq_crit_thr_m1_q   <= {PDC_AGE_W{1'b0}};
    end else begin
      rdq_prom_thr_zero_q <= (rdq_prom_thr == {PDC_AGE_W{1'b0}});
      rdq_prom_thr_m1_q   <= rdq_prom_thr - {{(PDC_AGE_W - 1) {1'b0}}, 1'b1};
      rdq_crit_thr_zero_q <= (rdq_crit_thr == {CRIT_AGE_W{1'b0}});
      rdq_crit_thr_m1_q   <= {{(PDC_AGE_W - CRIT_AGE_W) {1'b0}},
                              rdq_crit_thr - {{(CRIT_AGE_W - 1) {1'b0}}, 1'b1}};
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
      .orw_act_valid  (rdq_act_valid),
      .orw_act_bank   (rdq_act_bank),
      .orw_act_row    (rdq_act_row),
      .orw_key_bank_s1(adm_rd_bank_s1),
      .orw_key_row_s1 (adm_rd_row_s1),
      .orw_key_bank_s2(adm_rd_bank_s2),
      .orw_key_row_s2 (adm_rd_row_s2),
      .orw_hit_s2     (rdq_new_hit_s2)
  );

  assign rdq_pre_sel = sch_pre_all
                     ? {PDC_NUM_BANKS{sch_pre_valid}}
                     : ({{(PDC_NUM_BANKS - 1) {1'b0}}, sch_pre_valid} << sch_pre_bank);

  // entry write and issue
  assign rdq_write_sel_s2 = {{(NUM_ENTRIES - 1) {1'b0}}, adm_rd_valid_s2} << adm_rd_idx_s2;
  assign rdq_wr_issue_any = |sch_wr_issue;
  assign rdq_wr_issue_idx = onehot_index(sch_wr_issue);

  always @(*) begin
    for (i = 0; i < NUM_ENTRIES; i = i + 1) begin
      rdq_vld_next[i]     = rdq_vld_q[i];
      rdq_dep_vld_next[i] = rdq_dep_vld_q[i];
      rdq_disp_next[i]    = rdq_disp_q[i];
      rdq_hit_next[i]     = rdq_hit_q[i];

      if (rdq_write_sel_s2[i]) begin
        rdq_vld_next[i]     = 1'b1;
        rdq_dep_vld_next[i] = adm_rd_dep_vld_s2;
        rdq_disp_next[i]    = adm_rd_disp_s2;
        rdq_hit_next[i]     = rdq_new_hit_s2;
        rdq_prom_next[i]    = rdq_prom_thr_zero_q || (adm_rd_age_s2 >= rdq_prom_thr_m1_q);
        rdq_crit_next[i]    = adm_rd_disp_s2
                           && (rdq_crit_thr_zero_q || (adm_rd_age_s2 >= rdq_crit_thr_m1_q));
      end else begin
        if (sch_rd_issue[i]) begin
          rdq_vld_next[i] = 1'b0;
        end

        if (rdq_wr_issue_any && (rdq_dep_idx_q[i*WRQ_IDX_W+:WRQ_IDX_W] == rdq_wr_issue_idx)) begin
          rdq_dep_vld_next[i] = 1'b0;
        end

        if (rdq_pre_sel[rdq_bank_q[i*PDC_BANK_W+:PDC_BANK_W]]) begin
          rdq_hit_next[i] = 1'b0;
        end else if (rdq_act_valid && (rdq_bank_q[i*PDC_BANK_W+:PDC_BANK_W] == rdq_act_bank)) begin
          rdq_hit_next[i] = (rdq_row_q[i*PDC_ROW_W+:PDC_ROW_W] == rdq_act_row);
        end

        rdq_prom_next[i] = rdq_prom_thr_zero_q
                        || (rdq_age_q[i*PDC_AGE_W+:PDC_AGE_W] >= rdq_prom_thr_m1_q);
        rdq_crit_next[i] = rdq_disp_q[i] && (rdq_crit_thr_zero_q
                        || (rdq_age_q[i*PDC_AGE_W+:PDC_AGE_W] >= rdq_crit_thr_m1_q));
      end
    end
  end

  assign rdq_write_count_s2 = {{(RDQ_COUNT_W - 1) {1'b0}}, adm_rd_valid_s2};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdq_vld_q     <= {NUM_ENTRIES{1'b0}};
      rdq_dep_vld_q <= {NUM_ENTRIES{1'b0}};
      rdq_disp_q    <= {NUM_ENTRIES{1'b0}};
      rdq_hit_q     <= {NUM_ENTRIES{1'b0}};
      rdq_crit_q    <= {NUM_ENTRIES{1'b0}};
      rdq_prom_q    <= {NUM_ENTRIES{1'b0}};
      rdq_count_q   <= {RDQ_COUNT_W{1'b0}};
    end else begin
      rdq_vld_q     <= rdq_vld_next;
      rdq_dep_vld_q <= rdq_dep_vld_next;
      rdq_disp_q    <= rdq_disp_next;
      rdq_hit_q     <= rdq_hit_next;
      rdq_crit_q    <= rdq_crit_next;
      rdq_prom_q    <= rdq_prom_next;
      rdq_count_q   <= rdq_count_q + rdq_write_count_s2 - rdq_issue_count;
    end
  end

  // Payload fields are not reset because they are read only while the entry is valid.
  always @(posedge clk) begin
    for (j = 0; j < NUM_ENTRIES; j = j + 1) begin
      if (rdq_write_sel_s2[j]) begin
        rdq_dep_idx_q[j*WRQ_IDX_W+:WRQ_IDX_W] <= adm_rd_dep_idx_s2;
        rdq_bank_q[j*PDC_BANK_W+:PDC_BANK_W]  <= adm_rd_bank_s2;
        rdq_row_q[j*PDC_ROW_W+:PDC_ROW_W]     <= adm_rd_row_s2;
        rdq_line_q[j*PDC_LINE_COL_W+:PDC_LINE_COL_W] <= adm_rd_line_s2;
        rdq_gmask_q[j*PDC_GMASK_W+:PDC_GMASK_W] <= adm_rd_gmask_s2;
        rdq_tag_q[j*TAG_W+:TAG_W]             <= adm_rd_tag_s2;
        rdq_urg_q[j*PDC_URG_W+:PDC_URG_W]     <= adm_rd_urg_s2;
        rdq_age_q[j*PDC_AGE_W+:PDC_AGE_W]     <= age_next(adm_rd_age_s2);
      end else if (rdq_vld_q[j]) begin
        rdq_age_q[j*PDC_AGE_W+:PDC_AGE_W] <= age_next(rdq_age_q[j*PDC_AGE_W+:PDC_AGE_W]);
      end
    end
  end

  // age order
  pdc_age_matrix #(
      .DEPTH(NUM_ENTRIES)
  ) u_age_matrix (
      .clk          (clk),
      .rst_n        (rst_n),
      .age_write    (adm_rd_valid_s2),
      .age_write_idx(adm_rd_idx_s2),
      .age_live     (rdq_vld_q & ~sch_rd_issue),
      .age_older    (rdq_older)
  );

  // lookup of the new write against unissued reads with an overlapping mask
  always @(*) begin
    for (e = 0; e < NUM_ENTRIES; e = e + 1) begin
      rdq_lkp_wr_s1[e] = adm_wr_valid_s1 && rdq_vld_q[e] && !sch_rd_issue[e]
                      && (rdq_bank_q[e*PDC_BANK_W+:PDC_BANK_W] == adm_wr_bank_s1)
                      && (rdq_row_q[e*PDC_ROW_W+:PDC_ROW_W] == adm_wr_row_s1)
                      && (rdq_line_q[e*PDC_LINE_COL_W+:PDC_LINE_COL_W] == adm_wr_line_s1)
                      && (|(rdq_gmask_q[e*PDC_GMASK_W+:PDC_GMASK_W] & adm_wr_gmask_s1));
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdq_lkp_wr_s2_q <= {NUM_ENTRIES{1'b0}};
    end else begin
      rdq_lkp_wr_s2_q <= rdq_lkp_wr_s1;
    end
  end

  assign rdq_lkp_wr_s2 = rdq_lkp_wr_s2_q;

  // exported state
  assign rdq_vld     = rdq_vld_q;
  assign rdq_dep_clr = ~rdq_dep_vld_q;
  assign rdq_bank    = rdq_bank_q;
  assign rdq_row     = rdq_row_q;
  assign rdq_line    = rdq_line_q;
  assign rdq_gmask   = rdq_gmask_q;
  assign rdq_tag     = rdq_tag_q;
  assign rdq_hit     = rdq_hit_q;
  assign rdq_crit    = rdq_crit_q;
  assign rdq_prom    = rdq_prom_q;
  assign rdq_urg     = rdq_urg_q;
  assign rdq_count   = rdq_count_q;

  // saturating age step
  function automatic [PDC_AGE_W-1:0] age_next;
    input [PDC_AGE_W-1:0] age;
    begin
      age_next = (age == AGE_MAX) ? age : age + {{(PDC_AGE_W - 1) {1'b0}}, 1'b1};
    end
  endfunction

  // lowest set bit
  function automatic [RDQ_IDX_W-1:0] first_index;
    input [NUM_ENTRIES-1:0] bits;
    integer k;
    begin
      first_index = {RDQ_IDX_W{1'b0}};
      for (k = NUM_ENTRIES - 1; k >= 0; k = k - 1) begin
        if (bits[k]) begin
          first_index = k[RDQ_IDX_W-1:0];
        end
      end
    end
  endfunction

  // index of a one-hot vector
  function automatic [WRQ_IDX_W-1:0] onehot_index;
    input [WRQ_DEPTH-1:0] bits;
    integer k;
    begin
      onehot_index = {WRQ_IDX_W{1'b0}};
      for (k = 0; k < WRQ_DEPTH; k = k + 1) begin
        if (bits[k]) begin
          onehot_index = onehot_index | k[WRQ_IDX_W-1:0];
        end
      end
    end
  endfunction

endmodule
