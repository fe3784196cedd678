`include "pdc_widths.vh"

// Write command queue of one channel. An index is reserved at _s0, the entry is written at
// _s2, leaves the scheduler's view when its WR issues and is reused only after the write
// buffer frees it. Besides the row CAM we keep, per entry, the reads and the one older write
// it waits for, and a youngest bit per granule address, so that a lookup at _s1 finds at most
// one write for the new read and at most one for the new write.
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
    input  wire [`PDC_COL_W-1:0]            adm_rd_col_s1,
    input  wire                             adm_wr_valid_s1,
    input  wire [`PDC_BANK_W-1:0]           adm_wr_bank_s1,
    input  wire [`PDC_ROW_W-1:0]            adm_wr_row_s1,
    input  wire [`PDC_COL_W-1:0]            adm_wr_col_s1,
    output wire [WRQ_DEPTH-1:0]             wrq_lkp_rd_s2,
    output wire                             wrq_lkp_rd_full_s2,
    output wire [WRQ_DEPTH-1:0]             wrq_lkp_wr_s2,

    // entry write
    input  wire                             adm_wr_valid_s2,
    input  wire [`PDC_IDX_W(WRQ_DEPTH)-1:0] adm_wr_idx_s2,
    input  wire [`PDC_BANK_W-1:0]           adm_wr_bank_s2,
    input  wire [`PDC_ROW_W-1:0]            adm_wr_row_s2,
    input  wire [`PDC_COL_W-1:0]            adm_wr_col_s2,
    input  wire [`PDC_URG_W-1:0]            adm_wr_urg_s2,
    input  wire                             adm_wr_full_s2,
    input  wire [`PDC_AGE_W-1:0]            adm_wr_age_s2,
    input  wire [RDQ_DEPTH-1:0]             adm_wr_dep_rd_s2,
    input  wire                             adm_wr_dep_vld_s2,
    input  wire [`PDC_IDX_W(WRQ_DEPTH)-1:0] adm_wr_dep_idx_s2,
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
    output wire [WRQ_DEPTH*`PDC_COL_W-1:0]  wrq_col,
    output wire [WRQ_DEPTH-1:0]             wrq_hit,
    output wire [WRQ_DEPTH-1:0]             wrq_prom,
    output wire [WRQ_DEPTH*`PDC_URG_W-1:0]  wrq_urg,
    output wire [WRQ_DEPTH-1:0]             wrq_full,
    output wire [WRQ_DEPTH-1:0]             wrq_flush,
    output wire [WRQ_DEPTH*WRQ_DEPTH-1:0]   wrq_older,
    output wire [$clog2(WRQ_DEPTH + 1)-1:0] wrq_count
);

  `include "pdc_params.vh"
  `include "pdc_regmap.vh"

  localparam NUM_ENTRIES = WRQ_DEPTH;
  localparam WRQ_IDX_W = (WRQ_DEPTH > 1) ? $clog2(WRQ_DEPTH) : 1;
  localparam WRQ_COUNT_W = $clog2(WRQ_DEPTH + 1);

  localparam RDQ_ENTRIES = RDQ_DEPTH;
  localparam AGE_MAX = {PDC_AGE_W{1'b1}};

  // allocation state
  reg                         offer_vld_q;
  reg     [           WRQ_IDX_W-1:0] offer_idx_q;
  reg     [            NUM_ENTRIES-1:0] busy_q;
  wire    [            NUM_ENTRIES-1:0] offer_sel;
  wire    [            NUM_ENTRIES-1:0] take_sel;
  wire    [            NUM_ENTRIES-1:0] spare;
  wire    [           WRQ_IDX_W-1:0] spare_idx;

  // entries
  reg     [            NUM_ENTRIES-1:0] vld_q;
  reg     [            NUM_ENTRIES-1:0] youngest_q;
  reg     [            NUM_ENTRIES-1:0] full_q;
  reg     [            NUM_ENTRIES-1:0] flush_q;
  reg     [          NUM_ENTRIES*RDQ_ENTRIES-1:0] dep_rd_q;
  reg     [            NUM_ENTRIES-1:0] dep_wr_vld_q;
  reg     [         NUM_ENTRIES*WRQ_IDX_W-1:0] dep_wr_idx_q;
  reg     [            NUM_ENTRIES-1:0] dep_clr_q;
  reg     [ NUM_ENTRIES*PDC_BANK_W-1:0] bank_q;
  reg     [  NUM_ENTRIES*PDC_ROW_W-1:0] row_q;
  reg     [  NUM_ENTRIES*PDC_COL_W-1:0] col_q;
  reg     [  NUM_ENTRIES*PDC_URG_W-1:0] urg_q;
  reg     [  NUM_ENTRIES*PDC_AGE_W-1:0] age_q;
  reg     [            NUM_ENTRIES-1:0] hit_q;
  reg     [            NUM_ENTRIES-1:0] prom_q;
  reg     [           WRQ_COUNT_W-1:0] count_q;
  reg     [            NUM_ENTRIES-1:0] lkp_rd_q;
  reg                         lkp_rd_full_q;
  reg     [            NUM_ENTRIES-1:0] lkp_wr_q;
  reg     [            NUM_ENTRIES-1:0] lkp_rd_d;
  reg     [            NUM_ENTRIES-1:0] lkp_wr_d;
  reg     [          NUM_ENTRIES*RDQ_ENTRIES-1:0] dep_rd_d;
  reg     [            NUM_ENTRIES-1:0] dep_wr_vld_d;
  reg     [            NUM_ENTRIES-1:0] vld_d;
  reg     [            NUM_ENTRIES-1:0] youngest_d;
  reg     [            NUM_ENTRIES-1:0] flush_d;
  reg     [            NUM_ENTRIES-1:0] hit_d;
  reg     [            NUM_ENTRIES-1:0] prom_d;
  reg     [            NUM_ENTRIES-1:0] dep_clr_d;
  wire    [            NUM_ENTRIES-1:0] write_sel;
  wire    [            NUM_ENTRIES-1:0] flush_sel;
  wire    [            NUM_ENTRIES-1:0] older_sel;
  wire                        issue_any;
  wire    [           WRQ_IDX_W-1:0] issue_idx;

  // threshold state
  reg                         prom_zero_q;
  reg     [    PDC_AGE_W-1:0] prom_m1_q;
  wire    [    PDC_AGE_W-1:0] age_cap;
  wire    [    PDC_AGE_W-1:0] age_lead;
  wire    [    PDC_AGE_W-1:0] prom_thr;

  // row event wires
  wire                        act_valid;
  wire    [   PDC_BANK_W-1:0] act_bank;
  wire    [    PDC_ROW_W-1:0] act_row;
  wire                        new_hit_s2;
  wire    [PDC_NUM_BANKS-1:0] pre_sel;

  integer                     i;
  integer                     j;
  integer                     e;

  // index allocation
  assign offer_sel = {{(NUM_ENTRIES - 1) {1'b0}}, offer_vld_q} << offer_idx_q;
  assign take_sel  = {{(NUM_ENTRIES - 1) {1'b0}}, adm_wr_take_s0} << offer_idx_q;
  assign spare     = ~busy_q & ~offer_sel;
  assign spare_idx = first_index(spare);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_vld_q <= 1'b0;
      offer_idx_q <= {WRQ_IDX_W{1'b0}};
      busy_q      <= {NUM_ENTRIES{1'b0}};
    end else begin
      busy_q <= (busy_q | take_sel) & ~wbf_free;
      if (adm_wr_take_s0 || !offer_vld_q) begin
        offer_vld_q <= |spare;
        offer_idx_q <= spare_idx;
      end
    end
  end

  assign wrq_alloc_vld = offer_vld_q;
  assign wrq_alloc_idx = offer_idx_q;

  // promotion threshold
  assign age_cap = cfg[PDC_CFG_SCHED_AGE_CAP_MSB:PDC_CFG_SCHED_AGE_CAP_LSB];
  assign age_lead = cfg[PDC_CFG_SCHED_AGE_LEAD_MSB:PDC_CFG_SCHED_AGE_LEAD_LSB];
  assign prom_thr = (age_cap > age_lead) ? age_cap - age_lead : {PDC_AGE_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prom_zero_q <= 1'b1;
      prom_m1_q   <= {PDC_AGE_W{1'b0}};
    end else begin
      prom_zero_q <= (prom_thr == {PDC_AGE_W{1'b0}});
      prom_m1_q   <= prom_thr - {{(PDC_AGE_W - 1) {1'b0}}, 1'b1};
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
      .orw_key_bank_s1(adm_wr_bank_s1),
      .orw_key_row_s1 (adm_wr_row_s1),
      .orw_key_bank_s2(adm_wr_bank_s2),
      .orw_key_row_s2 (adm_wr_row_s2),
      .orw_hit_s2     (new_hit_s2)
  );

  assign pre_sel = sch_pre_all ? {PDC_NUM_BANKS{sch_pre_valid}} :
                   ({{(PDC_NUM_BANKS - 1) {1'b0}}, sch_pre_valid} << sch_pre_bank);

  // entry write, issue and flush
  assign write_sel = {{(NUM_ENTRIES - 1) {1'b0}}, adm_wr_valid_s2} << adm_wr_idx_s2;
  assign flush_sel = {{(NUM_ENTRIES - 1) {1'b0}}, adm_flush_valid_s2} << adm_flush_idx_s2;
  assign older_sel = {{(NUM_ENTRIES - 1) {1'b0}}, adm_wr_valid_s2 && adm_wr_dep_vld_s2}
                     << adm_wr_dep_idx_s2;
  assign issue_any = |sch_wr_issue;
  assign issue_idx = index_of(sch_wr_issue);

  // entry state after this cycle's write and issues
  always @(*) begin
    for (i = 0; i < NUM_ENTRIES; i = i + 1) begin
      vld_d[i]      = vld_q[i];
      youngest_d[i] = youngest_q[i];
      flush_d[i]    = flush_q[i];
      hit_d[i]      = hit_q[i];
      if (write_sel[i]) begin
        dep_rd_d[i*RDQ_ENTRIES+:RDQ_ENTRIES] = adm_wr_dep_rd_s2;
        dep_wr_vld_d[i]  = adm_wr_dep_vld_s2;
        vld_d[i]         = 1'b1;
        youngest_d[i]    = 1'b1;
        flush_d[i]       = 1'b0;
        hit_d[i]         = new_hit_s2;
        prom_d[i]        = prom_zero_q || (adm_wr_age_s2 >= prom_m1_q);
      end else begin
        dep_rd_d[i*RDQ_ENTRIES+:RDQ_ENTRIES] = dep_rd_q[i*RDQ_ENTRIES+:RDQ_ENTRIES] & ~sch_rd_issue;
        dep_wr_vld_d[i]  = dep_wr_vld_q[i]
                           && !(issue_any && (dep_wr_idx_q[i*WRQ_IDX_W+:WRQ_IDX_W] == issue_idx));
        if (sch_wr_issue[i]) begin
          vld_d[i]   = 1'b0;
          flush_d[i] = 1'b0;
        end else if (flush_sel[i]) begin
          flush_d[i] = 1'b1;
        end
        if (older_sel[i]) begin
          youngest_d[i] = 1'b0;
        end
        if (pre_sel[bank_q[i*PDC_BANK_W+:PDC_BANK_W]]) begin
          hit_d[i] = 1'b0;
        end else if (act_valid && (bank_q[i*PDC_BANK_W+:PDC_BANK_W] == act_bank)) begin
          hit_d[i] = (row_q[i*PDC_ROW_W+:PDC_ROW_W] == act_row);
        end
        prom_d[i] = prom_zero_q || (age_q[i*PDC_AGE_W+:PDC_AGE_W] >= prom_m1_q);
      end
      dep_clr_d[i] = !(|dep_rd_d[i*RDQ_ENTRIES+:RDQ_ENTRIES]) && !dep_wr_vld_d[i];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vld_q        <= {NUM_ENTRIES{1'b0}};
      youngest_q   <= {NUM_ENTRIES{1'b0}};
      flush_q      <= {NUM_ENTRIES{1'b0}};
      dep_rd_q     <= {(NUM_ENTRIES * RDQ_ENTRIES) {1'b0}};
      dep_wr_vld_q <= {NUM_ENTRIES{1'b0}};
      dep_clr_q    <= {NUM_ENTRIES{1'b1}};
      hit_q        <= {NUM_ENTRIES{1'b0}};
      prom_q       <= {NUM_ENTRIES{1'b0}};
      count_q      <= {WRQ_COUNT_W{1'b0}};
    end else begin
      vld_q <= vld_d;
      youngest_q <= youngest_d;
      flush_q <= flush_d;
      dep_rd_q <= dep_rd_d;
      dep_wr_vld_q <= dep_wr_vld_d;
      dep_clr_q <= dep_clr_d;
      hit_q <= hit_d;
      prom_q <= prom_d;
      count_q <= count_q + {{(WRQ_COUNT_W - 1) {1'b0}}, adm_wr_valid_s2}
                 - {{(WRQ_COUNT_W - 1) {1'b0}}, issue_any};
    end
  end

  // Payload fields are not reset because they are read only while the entry is valid.
  always @(posedge clk) begin
    for (j = 0; j < NUM_ENTRIES; j = j + 1) begin
      if (write_sel[j]) begin
        full_q[j]                        <= adm_wr_full_s2;
        dep_wr_idx_q[j*WRQ_IDX_W+:WRQ_IDX_W]           <= adm_wr_dep_idx_s2;
        bank_q[j*PDC_BANK_W+:PDC_BANK_W] <= adm_wr_bank_s2;
        row_q[j*PDC_ROW_W+:PDC_ROW_W]    <= adm_wr_row_s2;
        col_q[j*PDC_COL_W+:PDC_COL_W]    <= adm_wr_col_s2;
        urg_q[j*PDC_URG_W+:PDC_URG_W]    <= adm_wr_urg_s2;
        age_q[j*PDC_AGE_W+:PDC_AGE_W]    <= age_next(adm_wr_age_s2);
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
      .age_write    (adm_wr_valid_s2),
      .age_write_idx(adm_wr_idx_s2),
      .age_live     (vld_q & ~sch_wr_issue),
      .age_older    (wrq_older)
  );

  // Lookup of the new read and the new write. Only the youngest unissued write of a granule
  // can match, and each result has at most one bit set.
  always @(*) begin
    for (e = 0; e < NUM_ENTRIES; e = e + 1) begin
      lkp_rd_d[e] = adm_rd_valid_s1 && vld_q[e] && youngest_q[e] && !sch_wr_issue[e] &&
                    (bank_q[e*PDC_BANK_W+:PDC_BANK_W] == adm_rd_bank_s1) &&
                    (row_q[e*PDC_ROW_W+:PDC_ROW_W] == adm_rd_row_s1) &&
                    (col_q[e*PDC_COL_W+:PDC_COL_W] == adm_rd_col_s1);
      lkp_wr_d[e] = adm_wr_valid_s1 && vld_q[e] && youngest_q[e] && !sch_wr_issue[e] &&
                    (bank_q[e*PDC_BANK_W+:PDC_BANK_W] == adm_wr_bank_s1) &&
                    (row_q[e*PDC_ROW_W+:PDC_ROW_W] == adm_wr_row_s1) &&
                    (col_q[e*PDC_COL_W+:PDC_COL_W] == adm_wr_col_s1);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lkp_rd_q      <= {NUM_ENTRIES{1'b0}};
      lkp_rd_full_q <= 1'b0;
      lkp_wr_q      <= {NUM_ENTRIES{1'b0}};
    end else begin
      lkp_rd_q      <= lkp_rd_d;
      lkp_rd_full_q <= |(lkp_rd_d & full_q);
      lkp_wr_q      <= lkp_wr_d;
    end
  end

  assign wrq_lkp_rd_s2      = lkp_rd_q;
  assign wrq_lkp_rd_full_s2 = lkp_rd_full_q;
  assign wrq_lkp_wr_s2      = lkp_wr_q;

  // exported state
  assign wrq_vld            = vld_q;
  assign wrq_dep_clr        = dep_clr_q;
  assign wrq_bank           = bank_q;
  assign wrq_row            = row_q;
  assign wrq_col            = col_q;
  assign wrq_hit            = hit_q;
  assign wrq_prom           = prom_q;
  assign wrq_urg            = urg_q;
  assign wrq_full           = full_q;
  assign wrq_flush          = flush_q;
  assign wrq_count          = count_q;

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
  function automatic [WRQ_IDX_W-1:0] index_of;
    input [NUM_ENTRIES-1:0] bits;
    integer k;
    begin
      index_of = {WRQ_IDX_W{1'b0}};
      for (k = 0; k < NUM_ENTRIES; k = k + 1) begin
        if (bits[k]) begin
          index_of = index_of | k[WRQ_IDX_W-1:0];
        end
      end
    end
  endfunction

endmodule
