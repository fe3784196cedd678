`include "pdc_widths.vh"

// Read command queue of one channel. Entries are written at _s2 into an index that was
// reserved at _s0, and freed when the scheduler issues them or when admission forwards the
// read from the write buffer instead. Each entry keeps its row-hit bit, age, class flags and at
// most one write it waits for, and we compare every entry with the write being looked up at
// _s1 so that the write can wait for older reads to the same granule.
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
    input  wire [`PDC_COL_W-1:0]                          adm_wr_col_s1,
    output wire [RDQ_DEPTH-1:0]                           rdq_lkp_wr_s2,

    // entry write
    input  wire                                           adm_rd_valid_s2,
    input  wire                                           adm_rd_release_s2,
    input  wire [`PDC_IDX_W(RDQ_DEPTH)-1:0]               adm_rd_idx_s2,
    input  wire [`PDC_BANK_W-1:0]                         adm_rd_bank_s2,
    input  wire [`PDC_ROW_W-1:0]                          adm_rd_row_s2,
    input  wire [`PDC_COL_W-1:0]                          adm_rd_col_s2,
    input  wire [`PDC_PORT_W+`PDC_SLOT_W-1:0]             adm_rd_tag_s2,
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
    output wire [RDQ_DEPTH*`PDC_COL_W-1:0]                rdq_col,
    output wire [RDQ_DEPTH*(`PDC_PORT_W+`PDC_SLOT_W)-1:0] rdq_tag,
    output wire [RDQ_DEPTH-1:0]                           rdq_hit,
    output wire [RDQ_DEPTH-1:0]                           rdq_crit,
    output wire [RDQ_DEPTH-1:0]                           rdq_prom,
    output wire [RDQ_DEPTH*`PDC_URG_W-1:0]                rdq_urg,
    output wire [RDQ_DEPTH*RDQ_DEPTH-1:0]                 rdq_older,
    output wire [$clog2(RDQ_DEPTH + 1)-1:0]               rdq_count
);

  `include "pdc_params.vh"
  `include "pdc_regmap.vh"

  localparam NUM_ENTRIES = RDQ_DEPTH;
  localparam RDQ_IDX_W = (RDQ_DEPTH > 1) ? $clog2(RDQ_DEPTH) : 1;
  localparam WRQ_IDX_W = (WRQ_DEPTH > 1) ? $clog2(WRQ_DEPTH) : 1;
  localparam RDQ_COUNT_W = $clog2(RDQ_DEPTH + 1);
  localparam TAG_W = PDC_PORT_W + PDC_SLOT_W;

  localparam AGE_MAX = {PDC_AGE_W{1'b1}};

  // allocation state
  reg                         offer_vld_q;
  reg     [           RDQ_IDX_W-1:0] offer_idx_q;
  reg     [            NUM_ENTRIES-1:0] busy_q;
  reg     [           RDQ_COUNT_W-1:0] free_cnt_q;
  reg                         norm_q;
  wire    [            NUM_ENTRIES-1:0] offer_sel;
  wire    [            NUM_ENTRIES-1:0] take_sel;
  wire    [            NUM_ENTRIES-1:0] release_sel;
  wire    [            NUM_ENTRIES-1:0] spare;
  wire                        issue_any;
  wire    [           RDQ_COUNT_W-1:0] free_kept;
  wire    [           RDQ_COUNT_W-1:0] free_cnt_d;
  wire    [           RDQ_IDX_W-1:0] spare_idx;

  // entries
  reg     [            NUM_ENTRIES-1:0] vld_q;
  reg     [            NUM_ENTRIES-1:0] dep_vld_q;
  reg     [         NUM_ENTRIES*WRQ_IDX_W-1:0] dep_idx_q;
  reg     [ NUM_ENTRIES*PDC_BANK_W-1:0] bank_q;
  reg     [  NUM_ENTRIES*PDC_ROW_W-1:0] row_q;
  reg     [  NUM_ENTRIES*PDC_COL_W-1:0] col_q;
  reg     [         NUM_ENTRIES*TAG_W-1:0] tag_q;
  reg     [  NUM_ENTRIES*PDC_URG_W-1:0] urg_q;
  reg     [            NUM_ENTRIES-1:0] disp_q;
  reg     [  NUM_ENTRIES*PDC_AGE_W-1:0] age_q;
  reg     [            NUM_ENTRIES-1:0] hit_q;
  reg     [            NUM_ENTRIES-1:0] crit_q;
  reg     [            NUM_ENTRIES-1:0] prom_q;
  reg     [           RDQ_COUNT_W-1:0] count_q;
  reg     [            NUM_ENTRIES-1:0] lkp_wr_q;
  reg     [            NUM_ENTRIES-1:0] vld_d;
  reg     [            NUM_ENTRIES-1:0] dep_vld_d;
  reg     [            NUM_ENTRIES-1:0] disp_d;
  reg     [            NUM_ENTRIES-1:0] hit_d;
  reg     [            NUM_ENTRIES-1:0] crit_d;
  reg     [            NUM_ENTRIES-1:0] prom_d;
  reg     [            NUM_ENTRIES-1:0] lkp_wr_d;
  wire    [            NUM_ENTRIES-1:0] write_sel;
  wire                        wr_issue_any;
  wire    [           WRQ_IDX_W-1:0] wr_issue_idx;

  // threshold state
  reg                         prom_zero_q;
  reg     [    PDC_AGE_W-1:0] prom_m1_q;
  reg                         crit_zero_q;
  reg     [    PDC_AGE_W-1:0] crit_m1_q;
  wire    [    PDC_AGE_W-1:0] age_cap;
  wire    [    PDC_AGE_W-1:0] age_lead;
  wire    [    PDC_AGE_W-1:0] prom_thr;
  wire    [             11:0] crit_age;
  wire    [             11:0] crit_thr;

  // row event wires
  wire                        act_valid;
  wire    [   PDC_BANK_W-1:0] act_bank;
  wire    [    PDC_ROW_W-1:0] act_row;
  wire                        new_hit_s2;
  wire    [PDC_NUM_BANKS-1:0] pre_sel;

  wire                        unused_key_valid;

  integer                     i;
  integer                     j;
  integer                     e;

  // The open-row lookup runs on every key, valid or not.
  assign unused_key_valid = adm_rd_valid_s1;

  // index allocation
  assign offer_sel = {{(NUM_ENTRIES - 1) {1'b0}}, offer_vld_q} << offer_idx_q;
  assign take_sel = {{(NUM_ENTRIES - 1) {1'b0}}, adm_rd_take_s0} << offer_idx_q;
  assign release_sel = sch_rd_issue
                     | ({{(NUM_ENTRIES - 1) {1'b0}}, adm_rd_release_s2} << adm_rd_idx_s2);
  assign spare = ~busy_q & ~offer_sel;
  assign issue_any = |sch_rd_issue;
  assign free_kept = free_cnt_q + {{(RDQ_COUNT_W - 1) {1'b0}}, issue_any} +
                     {{(RDQ_COUNT_W - 1) {1'b0}}, adm_rd_release_s2};
  assign free_cnt_d = adm_rd_take_s0 ? free_kept - {{(RDQ_COUNT_W - 1) {1'b0}}, 1'b1} : free_kept;
  assign spare_idx = first_index(spare);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_vld_q <= 1'b0;
      offer_idx_q <= {RDQ_IDX_W{1'b0}};
      busy_q      <= {NUM_ENTRIES{1'b0}};
      free_cnt_q  <= NUM_ENTRIES[RDQ_COUNT_W-1:0];
      norm_q      <= 1'b0;
    end else begin
      busy_q <= (busy_q | take_sel) & ~release_sel;
      free_cnt_q <= free_cnt_d;
      // Both outcomes are compared ahead of the take, which arrives late from the port pick.
      norm_q <= adm_rd_take_s0 ? (free_kept > RDQ_CRIT[RDQ_COUNT_W-1:0] + 1'b1) :
                                 (free_kept > RDQ_CRIT[RDQ_COUNT_W-1:0]);
      if (adm_rd_take_s0 || !offer_vld_q) begin
        offer_vld_q <= |spare;
        offer_idx_q <= spare_idx;
      end
    end
  end

  assign rdq_alloc_vld = offer_vld_q;
  assign rdq_alloc_norm = offer_vld_q && norm_q;
  assign rdq_alloc_idx = offer_idx_q;

  // thresholds
  assign age_cap = cfg[PDC_CFG_SCHED_AGE_CAP_MSB:PDC_CFG_SCHED_AGE_CAP_LSB];
  assign age_lead = cfg[PDC_CFG_SCHED_AGE_LEAD_MSB:PDC_CFG_SCHED_AGE_LEAD_LSB];
  assign prom_thr = (age_cap > age_lead) ? age_cap - age_lead : {PDC_AGE_W{1'b0}};
  assign crit_age = cfg[PDC_CFG_QOS_DISPLAY_CRIT_AGE_MSB:PDC_CFG_QOS_DISPLAY_CRIT_AGE_LSB];
  assign crit_thr = (crit_age > wake_lat) ? crit_age - wake_lat : 12'd0;

  // Flags compare with the threshold minus one because they are registered together with the
  // incremented age.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prom_zero_q <= 1'b1;
      prom_m1_q   <= {PDC_AGE_W{1'b0}};
      crit_zero_q <= 1'b1;
      crit_m1_q   <= {PDC_AGE_W{1'b0}};
    end else begin
      prom_zero_q <= (prom_thr == {PDC_AGE_W{1'b0}});
      prom_m1_q   <= prom_thr - {{(PDC_AGE_W - 1) {1'b0}}, 1'b1};
      crit_zero_q <= (crit_thr == 12'd0);
      crit_m1_q   <= {{(PDC_AGE_W - 12) {1'b0}}, crit_thr - 12'd1};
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
      .orw_act_valid  (act_valid),
      .orw_act_bank   (act_bank),
      .orw_act_row    (act_row),
      .orw_key_bank_s1(adm_rd_bank_s1),
      .orw_key_row_s1 (adm_rd_row_s1),
      .orw_key_bank_s2(adm_rd_bank_s2),
      .orw_key_row_s2 (adm_rd_row_s2),
      .orw_hit_s2     (new_hit_s2)
  );

  assign pre_sel = sch_pre_all ? {PDC_NUM_BANKS{sch_pre_valid}} :
                   ({{(PDC_NUM_BANKS - 1) {1'b0}}, sch_pre_valid} << sch_pre_bank);

  // entry write and issue
  assign write_sel = {{(NUM_ENTRIES - 1) {1'b0}}, adm_rd_valid_s2} << adm_rd_idx_s2;
  assign wr_issue_any = |sch_wr_issue;
  assign wr_issue_idx = index_of(sch_wr_issue);

  always @(*) begin
    for (i = 0; i < NUM_ENTRIES; i = i + 1) begin
      vld_d[i]     = vld_q[i];
      dep_vld_d[i] = dep_vld_q[i];
      disp_d[i]    = disp_q[i];
      hit_d[i]     = hit_q[i];
      if (write_sel[i]) begin
        vld_d[i]     = 1'b1;
        dep_vld_d[i] = adm_rd_dep_vld_s2;
        disp_d[i]    = adm_rd_disp_s2;
        hit_d[i]     = new_hit_s2;
        prom_d[i]    = prom_zero_q || (adm_rd_age_s2 >= prom_m1_q);
        crit_d[i]    = adm_rd_disp_s2 && (crit_zero_q || (adm_rd_age_s2 >= crit_m1_q));
      end else begin
        if (sch_rd_issue[i]) begin
          vld_d[i] = 1'b0;
        end
        if (wr_issue_any && (dep_idx_q[i*WRQ_IDX_W+:WRQ_IDX_W] == wr_issue_idx)) begin
          dep_vld_d[i] = 1'b0;
        end
        if (pre_sel[bank_q[i*PDC_BANK_W+:PDC_BANK_W]]) begin
          hit_d[i] = 1'b0;
        end else if (act_valid && (bank_q[i*PDC_BANK_W+:PDC_BANK_W] == act_bank)) begin
          hit_d[i] = (row_q[i*PDC_ROW_W+:PDC_ROW_W] == act_row);
        end
        prom_d[i] = prom_zero_q || (age_q[i*PDC_AGE_W+:PDC_AGE_W] >= prom_m1_q);
        crit_d[i] = disp_q[i] && (crit_zero_q || (age_q[i*PDC_AGE_W+:PDC_AGE_W] >= crit_m1_q));
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vld_q     <= {NUM_ENTRIES{1'b0}};
      dep_vld_q <= {NUM_ENTRIES{1'b0}};
      disp_q    <= {NUM_ENTRIES{1'b0}};
      hit_q     <= {NUM_ENTRIES{1'b0}};
      crit_q    <= {NUM_ENTRIES{1'b0}};
      prom_q    <= {NUM_ENTRIES{1'b0}};
      count_q   <= {RDQ_COUNT_W{1'b0}};
    end else begin
      vld_q     <= vld_d;
      dep_vld_q <= dep_vld_d;
      disp_q    <= disp_d;
      hit_q     <= hit_d;
      crit_q    <= crit_d;
      prom_q    <= prom_d;
      count_q   <= count_q + {{(RDQ_COUNT_W - 1) {1'b0}}, adm_rd_valid_s2}
                   - {{(RDQ_COUNT_W - 1) {1'b0}}, issue_any};
    end
  end

  // Payload fields are not reset because they are read only while the entry is valid.
  always @(posedge clk) begin
    for (j = 0; j < NUM_ENTRIES; j = j + 1) begin
      if (write_sel[j]) begin
        dep_idx_q[j*WRQ_IDX_W+:WRQ_IDX_W]              <= adm_rd_dep_idx_s2;
        bank_q[j*PDC_BANK_W+:PDC_BANK_W] <= adm_rd_bank_s2;
        row_q[j*PDC_ROW_W+:PDC_ROW_W]    <= adm_rd_row_s2;
        col_q[j*PDC_COL_W+:PDC_COL_W]    <= adm_rd_col_s2;
        tag_q[j*TAG_W+:TAG_W]                  <= adm_rd_tag_s2;
        urg_q[j*PDC_URG_W+:PDC_URG_W]    <= adm_rd_urg_s2;
        age_q[j*PDC_AGE_W+:PDC_AGE_W]    <= age_next(adm_rd_age_s2);
      end else if (vld_q[j]) begin
        age_q[j*PDC_AGE_W+:PDC_AGE_W] <= age_next(age_q[j*PDC_AGE_W+:PDC_AGE_W]);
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
      .age_live     (vld_q & ~sch_rd_issue),
      .age_older    (rdq_older)
  );

  // lookup of a new write against unissued reads
  always @(*) begin
    for (e = 0; e < NUM_ENTRIES; e = e + 1) begin
      lkp_wr_d[e] = adm_wr_valid_s1 && vld_q[e] && !sch_rd_issue[e] &&
                    (bank_q[e*PDC_BANK_W+:PDC_BANK_W] == adm_wr_bank_s1) &&
                    (row_q[e*PDC_ROW_W+:PDC_ROW_W] == adm_wr_row_s1) &&
                    (col_q[e*PDC_COL_W+:PDC_COL_W] == adm_wr_col_s1);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lkp_wr_q <= {NUM_ENTRIES{1'b0}};
    end else begin
      lkp_wr_q <= lkp_wr_d;
    end
  end

  assign rdq_lkp_wr_s2 = lkp_wr_q;

  // exported state
  assign rdq_vld       = vld_q;
  assign rdq_dep_clr   = ~dep_vld_q;
  assign rdq_bank      = bank_q;
  assign rdq_row       = row_q;
  assign rdq_col       = col_q;
  assign rdq_tag       = tag_q;
  assign rdq_hit       = hit_q;
  assign rdq_crit      = crit_q;
  assign rdq_prom      = prom_q;
  assign rdq_urg       = urg_q;
  assign rdq_count     = count_q;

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
  function automatic [WRQ_IDX_W-1:0] index_of;
    input [WRQ_DEPTH-1:0] bits;
    integer k;
    begin
      index_of = {WRQ_IDX_W{1'b0}};
      for (k = 0; k < WRQ_DEPTH; k = k + 1) begin
        if (bits[k]) begin
          index_of = index_of | k[WRQ_IDX_W-1:0];
        end
      end
    end
  endfunction

endmodule
