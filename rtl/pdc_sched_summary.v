`include "pdc_widths.vh"

// Per-bank summaries of the command queues
//
// We fold the entries of both queues into per-bank vectors (row hits, forced closes, two and
// three or more hits) and a few queue-wide flags, and register them, so the candidacy,
// the page policy and the read/write mode read them one cycle old. The hit counts are column
// commands still to go, two for an entry of two granules before its first column. They leave
// out the column grant of the issue stage, because that entry is still valid in the queue
// while it goes out and would otherwise keep auto-precharge off for the last column.
module pdc_sched_summary #(
  parameter integer RDQ_DEPTH = 48,
  parameter integer WRQ_DEPTH = 32
) (
  input  wire                                  clk,
  input  wire                                  rst_n,

  // read queue
  input  wire [RDQ_DEPTH-1:0]                  rdq_vld,
  input  wire [RDQ_DEPTH-1:0]                  rdq_dep_clr,
  input  wire [RDQ_DEPTH*`PDC_BANK_W-1:0]      rdq_bank,
  input  wire [RDQ_DEPTH-1:0]                  rdq_hit,
  input  wire [RDQ_DEPTH-1:0]                  rdq_crit,
  input  wire [RDQ_DEPTH-1:0]                  rdq_prom,
  input  wire [RDQ_DEPTH-1:0]                  rdq_first,
  input  wire [RDQ_DEPTH-1:0]                  rdq_two,

  // write queue
  input  wire [WRQ_DEPTH-1:0]                  wrq_vld,
  input  wire [WRQ_DEPTH-1:0]                  wrq_dep_clr,
  input  wire [WRQ_DEPTH*`PDC_BANK_W-1:0]      wrq_bank,
  input  wire [WRQ_DEPTH-1:0]                  wrq_hit,
  input  wire [WRQ_DEPTH-1:0]                  wrq_prom,
  input  wire [WRQ_DEPTH-1:0]                  wrq_first,
  input  wire [WRQ_DEPTH-1:0]                  wrq_flush,
  input  wire [WRQ_DEPTH-1:0]                  wrq_two,

  // column grant of the issue stage and whether it went
  input  wire [RDQ_DEPTH-1:0]                  gnt_col_rd_s2,
  input  wire [WRQ_DEPTH-1:0]                  gnt_col_wr_s2,
  input  wire                                  iss_col_go_s2,

  // summaries
  output reg  [`PDC_NUM_BANKS-1:0]             sum_col_hit_s1,
  output reg  [`PDC_NUM_BANKS-1:0]             sum_rd_hit_s1,
  output reg  [`PDC_NUM_BANKS-1:0]             sum_wr_hit_s1,
  output reg  [`PDC_NUM_BANKS-1:0]             sum_rd_miss_s1,
  output reg  [`PDC_NUM_BANKS-1:0]             sum_wr_miss_s1,
  output reg  [`PDC_NUM_BANKS-1:0]             sum_hit_multi_s1,
  output reg  [`PDC_NUM_BANKS-1:0]             sum_hit_three_s1,
  output reg  [`PDC_NUM_BANKS-1:0]             sum_forced_rd_s1,
  output reg  [`PDC_NUM_BANKS-1:0]             sum_forced_wr_s1,
  output reg  [`PDC_NUM_BANKS-1:0]             sum_crit_hit_s1,
  output reg                                   sum_rd_any_s1,
  output reg                                   sum_wr_any_s1,
  output reg                                   sum_crit_wait_s1,
  output reg                                   sum_prom_rd_s1,
  output reg                                   sum_prom_wr_s1,
  output reg                                   sum_flush_s1
);

`include "pdc_params.vh"

  localparam integer BANKS = PDC_NUM_BANKS;

  // per-bank vectors
  reg [BANKS-1:0] sum_rd_hit_s0;
  reg [BANKS-1:0] sum_wr_hit_s0;
  reg [BANKS-1:0] sum_rd_miss_s0;
  reg [BANKS-1:0] sum_wr_miss_s0;
  reg [BANKS-1:0] sum_rd_forced_s0;
  reg [BANKS-1:0] sum_rd_forced_hit_s0;
  reg [BANKS-1:0] sum_rd_prom_hit_s0;
  reg [BANKS-1:0] sum_crit_miss_s0;
  reg [BANKS-1:0] sum_crit_hit_s0;
  reg [BANKS-1:0] sum_wr_forced_s0;
  reg [BANKS-1:0] sum_wr_forced_hit_s0;
  reg [BANKS-1:0] sum_rd_first_s0;
  reg [BANKS-1:0] sum_wr_first_s0;
  reg [BANKS-1:0] sum_bank_hot_s0;

  integer entry;
  always @(*) begin
    sum_rd_hit_s0        = {BANKS{1'b0}};
    sum_rd_miss_s0       = {BANKS{1'b0}};
    sum_rd_forced_s0     = {BANKS{1'b0}};
    sum_rd_forced_hit_s0 = {BANKS{1'b0}};
    sum_rd_prom_hit_s0   = {BANKS{1'b0}};
    sum_crit_miss_s0     = {BANKS{1'b0}};
    sum_crit_hit_s0      = {BANKS{1'b0}};
    sum_rd_first_s0      = {BANKS{1'b0}};
    for (entry = 0; entry < RDQ_DEPTH; entry = entry + 1) begin
      sum_bank_hot_s0 = {{(BANKS-1){1'b0}}, 1'b1} << rdq_bank[entry*PDC_BANK_W +: PDC_BANK_W];
      if (rdq_vld[entry] && rdq_dep_clr[entry] && rdq_hit[entry]) begin
        sum_rd_hit_s0 = sum_rd_hit_s0 | sum_bank_hot_s0;
        if (rdq_crit[entry]) begin
          sum_crit_hit_s0 = sum_crit_hit_s0 | sum_bank_hot_s0;
        end
        if (rdq_crit[entry] || rdq_prom[entry]) begin
          sum_rd_forced_hit_s0 = sum_rd_forced_hit_s0 | sum_bank_hot_s0;
        end
        if (rdq_prom[entry]) begin
          sum_rd_prom_hit_s0 = sum_rd_prom_hit_s0 | sum_bank_hot_s0;
        end
      end
      if (rdq_vld[entry] && rdq_dep_clr[entry] && !rdq_hit[entry]) begin
        sum_rd_miss_s0 = sum_rd_miss_s0 | sum_bank_hot_s0;
      end
      if (rdq_vld[entry] && rdq_dep_clr[entry] && !rdq_hit[entry] &&
          (rdq_crit[entry] || rdq_prom[entry])) begin
        sum_rd_forced_s0 = sum_rd_forced_s0 | sum_bank_hot_s0;
      end
      if (rdq_vld[entry] && rdq_dep_clr[entry] && !rdq_hit[entry] && rdq_first[entry]) begin
        sum_rd_first_s0 = sum_rd_first_s0 | sum_bank_hot_s0;
      end
      if (rdq_vld[entry] && !rdq_hit[entry] && rdq_crit[entry]) begin
        sum_crit_miss_s0 = sum_crit_miss_s0 | sum_bank_hot_s0;
      end
    end

    sum_wr_hit_s0        = {BANKS{1'b0}};
    sum_wr_miss_s0       = {BANKS{1'b0}};
    sum_wr_forced_s0     = {BANKS{1'b0}};
    sum_wr_forced_hit_s0 = {BANKS{1'b0}};
    sum_wr_first_s0      = {BANKS{1'b0}};
    for (entry = 0; entry < WRQ_DEPTH; entry = entry + 1) begin
      sum_bank_hot_s0 = {{(BANKS-1){1'b0}}, 1'b1} << wrq_bank[entry*PDC_BANK_W +: PDC_BANK_W];
      if (wrq_vld[entry] && wrq_dep_clr[entry] && wrq_hit[entry]) begin
        sum_wr_hit_s0 = sum_wr_hit_s0 | sum_bank_hot_s0;
        if (wrq_prom[entry]) begin
          sum_wr_forced_hit_s0 = sum_wr_forced_hit_s0 | sum_bank_hot_s0;
        end
      end
      if (wrq_vld[entry] && wrq_dep_clr[entry] && !wrq_hit[entry]) begin
        sum_wr_miss_s0 = sum_wr_miss_s0 | sum_bank_hot_s0;
      end
      if (wrq_vld[entry] && wrq_dep_clr[entry] && !wrq_hit[entry] && wrq_prom[entry]) begin
        sum_wr_forced_s0 = sum_wr_forced_s0 | sum_bank_hot_s0;
      end
      if (wrq_vld[entry] && wrq_dep_clr[entry] && !wrq_hit[entry] && wrq_first[entry]) begin
        sum_wr_first_s0 = sum_wr_first_s0 | sum_bank_hot_s0;
      end
    end
  end

  // Column hits per bank, counted up to three, as saturating counts of groups of four entries
  // summed in a tree. An entry gives one or two, so its two bits take the place of a pair of
  // entries. A running count over the entries would be a chain of 80 stages. The grant is left
  // out whether or not it goes, because the go comes too late for the tree. A dropped column
  // shows its bank one hit short for a cycle and loads nothing, so it cannot repeat the drop.
  localparam integer HIT_GROUPS = (RDQ_DEPTH + WRQ_DEPTH + 3) / 4;

  reg [BANKS-1:0] sum_hit_multi_s0;
  reg [BANKS-1:0] sum_hit_three_s0;

  // saturating sum of two counts of up to three
  function automatic [1:0] sat_add;
    input [1:0] left;
    input [1:0] right;
    reg   [2:0] total;
    begin
      total   = {1'b0, left} + {1'b0, right};
      sat_add = total[2] ? 2'd3 : total[1:0];
    end
  endfunction

  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_hit_bank
      reg [HIT_GROUPS*8-1:0] hit_bank;
      reg [1:0]              group_count [0:HIT_GROUPS-1];
      reg [1:0]              pair_count  [0:HIT_GROUPS-1];
      reg [1:0]              bank_count;
      reg                    hit_entry;

      integer group;
      integer slot;
      always @(*) begin
        hit_bank = {HIT_GROUPS*8{1'b0}};
        for (slot = 0; slot < RDQ_DEPTH; slot = slot + 1) begin
          hit_entry = rdq_vld[slot] && rdq_dep_clr[slot] && rdq_hit[slot] &&
                      (rdq_bank[slot*PDC_BANK_W +: PDC_BANK_W] == bank);
          hit_bank[2*slot]     = hit_entry && (rdq_two[slot] || !gnt_col_rd_s2[slot]);
          hit_bank[2*slot + 1] = hit_entry && rdq_two[slot] && !gnt_col_rd_s2[slot];
        end
        for (slot = 0; slot < WRQ_DEPTH; slot = slot + 1) begin
          hit_entry = wrq_vld[slot] && wrq_dep_clr[slot] && wrq_hit[slot] &&
                      (wrq_bank[slot*PDC_BANK_W +: PDC_BANK_W] == bank);
          hit_bank[2*(RDQ_DEPTH + slot)]     = hit_entry && (wrq_two[slot] || !gnt_col_wr_s2[slot]);
          hit_bank[2*(RDQ_DEPTH + slot) + 1] = hit_entry && wrq_two[slot] && !gnt_col_wr_s2[slot];
        end

        // count per group of eight, as four pairs
        for (group = 0; group < HIT_GROUPS; group = group + 1) begin
          group_count[group] = 2'd0;
          for (slot = 0; slot < 8; slot = slot + 2) begin
            group_count[group] = sat_add(group_count[group],
                                         {hit_bank[group*8 + slot] & hit_bank[group*8 + slot + 1],
                                          hit_bank[group*8 + slot] ^ hit_bank[group*8 + slot + 1]});
          end
        end

        // tree over the groups
        for (group = 0; group < HIT_GROUPS; group = group + 1) begin
          pair_count[group] = group_count[group];
        end
        for (slot = 1; slot < HIT_GROUPS; slot = slot * 2) begin
          for (group = 0; group + slot < HIT_GROUPS; group = group + 2 * slot) begin
            pair_count[group] = sat_add(pair_count[group], pair_count[group + slot]);
          end
        end
        bank_count = pair_count[0];
      end

      always @(*) begin
        sum_hit_multi_s0[bank] = bank_count[1];
        sum_hit_three_s0[bank] = &bank_count;
      end
    end
  endgenerate

  // Hit streaks behind a forced miss. A forced hit keeps its row open against a forced miss
  // of the same bank, but younger hits that keep arriving, promoted ones included, would then
  // hold the miss for ever. We count the entries that send their last column to a bank while
  // it has a forced miss of either direction. After STREAK_MAX of them the miss of the current
  // direction closes the row all the same unless a promoted entry hits it, and after
  // STREAK_PROM also against promoted hits. The longer limit keeps a row open for a run of
  // promoted hits when many entries are promoted at once. The count spans both directions,
  // because with short batches neither direction alone reaches a limit. It restarts once the
  // bank has no forced miss or no hits left. A dropped last column is not counted, because
  // its entry is granted again and would count twice.
  localparam integer STREAK_MAX  = 2;
  localparam integer STREAK_PROM = 4;
  localparam integer STREAK_W    = 3;

  reg [BANKS-1:0]    sum_forced_any_s0;
  reg [BANKS-1:0]    sum_hit_any_s0;
  reg [BANKS-1:0]    sum_grant_hot_s0;
  reg [STREAK_W-1:0] sum_streak_s1 [0:BANKS-1];
  reg [BANKS-1:0]    sum_streak_full_s1;
  reg [BANKS-1:0]    sum_streak_long_s1;

  integer grant;
  always @(*) begin
    sum_forced_any_s0  = sum_wr_forced_s0 | sum_crit_miss_s0 | sum_rd_forced_s0;
    sum_hit_any_s0     = sum_rd_hit_s0 | sum_wr_hit_s0;
    sum_grant_hot_s0   = {BANKS{1'b0}};
    for (grant = 0; grant < RDQ_DEPTH; grant = grant + 1) begin
      if (gnt_col_rd_s2[grant] && !rdq_two[grant]) begin
        sum_grant_hot_s0 = sum_grant_hot_s0 |
                           ({{(BANKS-1){1'b0}}, 1'b1} << rdq_bank[grant*PDC_BANK_W +: PDC_BANK_W]);
      end
    end
    for (grant = 0; grant < WRQ_DEPTH; grant = grant + 1) begin
      if (gnt_col_wr_s2[grant] && !wrq_two[grant]) begin
        sum_grant_hot_s0 = sum_grant_hot_s0 |
                           ({{(BANKS-1){1'b0}}, 1'b1} << wrq_bank[grant*PDC_BANK_W +: PDC_BANK_W]);
      end
    end
  end

  integer streak;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (streak = 0; streak < BANKS; streak = streak + 1) begin
        sum_streak_s1[streak] <= {STREAK_W{1'b0}};
      end
    end else begin
      for (streak = 0; streak < BANKS; streak = streak + 1) begin
        if (!sum_forced_any_s0[streak] || !sum_hit_any_s0[streak]) begin
          sum_streak_s1[streak] <= {STREAK_W{1'b0}};
        end else if (sum_grant_hot_s0[streak] && iss_col_go_s2 && !sum_streak_long_s1[streak]) begin
          sum_streak_s1[streak] <= sum_streak_s1[streak] + {{(STREAK_W-1){1'b0}}, 1'b1};
        end
      end
    end
  end

  integer full;
  always @(*) begin
    for (full = 0; full < BANKS; full = full + 1) begin
      sum_streak_full_s1[full] = (sum_streak_s1[full] >= STREAK_MAX[STREAK_W-1:0]);
      sum_streak_long_s1[full] = (sum_streak_s1[full] >= STREAK_PROM[STREAK_W-1:0]);
    end
  end

  // registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_col_hit_s1   <= {BANKS{1'b0}};
      sum_rd_hit_s1    <= {BANKS{1'b0}};
      sum_wr_hit_s1    <= {BANKS{1'b0}};
      sum_rd_miss_s1   <= {BANKS{1'b0}};
      sum_wr_miss_s1   <= {BANKS{1'b0}};
      sum_hit_multi_s1 <= {BANKS{1'b0}};
      sum_hit_three_s1 <= {BANKS{1'b0}};
      sum_forced_rd_s1 <= {BANKS{1'b0}};
      sum_forced_wr_s1 <= {BANKS{1'b0}};
      sum_crit_hit_s1  <= {BANKS{1'b0}};
      sum_rd_any_s1    <= 1'b0;
      sum_wr_any_s1    <= 1'b0;
      sum_crit_wait_s1 <= 1'b0;
      sum_prom_rd_s1   <= 1'b0;
      sum_prom_wr_s1   <= 1'b0;
      sum_flush_s1     <= 1'b0;
    end else begin
      sum_col_hit_s1   <= sum_rd_hit_s0 | sum_wr_hit_s0;
      sum_rd_hit_s1    <= sum_rd_hit_s0;
      sum_wr_hit_s1    <= sum_wr_hit_s0;
      sum_rd_miss_s1   <= sum_rd_miss_s0;
      sum_wr_miss_s1   <= sum_wr_miss_s0;
      sum_hit_multi_s1 <= sum_hit_multi_s0;
      sum_hit_three_s1 <= sum_hit_three_s0;
      // The oldest promoted entry of a queue closes the row of its bank against younger
      // promoted hits. These can arrive one after another, each holding the close, while the
      // batches turn, and then no streak builds up because the bank runs out of hits between
      // them. Critical hits still hold it until the streak is full.
      sum_forced_rd_s1 <= (sum_crit_miss_s0 & ~sum_crit_hit_s0 & ~sum_rd_prom_hit_s0) |
                          (sum_rd_forced_s0 & ~sum_rd_forced_hit_s0) |
                          ((sum_crit_miss_s0 | sum_rd_forced_s0) &
                           ((sum_streak_full_s1 & ~sum_rd_prom_hit_s0) | sum_streak_long_s1)) |
                          (sum_rd_first_s0 & (~sum_crit_hit_s0 | sum_streak_full_s1));
      // A promoted write does not close a row that a critical read hits. The write batch ends
      // soon after anyway, and the read is served first in the read batch that follows.
      sum_forced_wr_s1 <= ((sum_wr_forced_s0 & ~sum_wr_forced_hit_s0) |
                           (sum_wr_forced_s0 & sum_streak_long_s1) | sum_wr_first_s0) &
                          ~sum_crit_hit_s0;
      sum_crit_hit_s1  <= sum_crit_hit_s0;
      sum_rd_any_s1    <= |(rdq_vld & rdq_dep_clr);
      sum_wr_any_s1    <= |(wrq_vld & wrq_dep_clr);
      sum_crit_wait_s1 <= |(rdq_vld & rdq_dep_clr & rdq_crit);
      sum_prom_rd_s1   <= |(rdq_vld & rdq_dep_clr & rdq_prom);
      sum_prom_wr_s1   <= |(wrq_vld & wrq_dep_clr & wrq_prom);
      sum_flush_s1     <= |(wrq_vld & wrq_flush);
    end
  end

endmodule
