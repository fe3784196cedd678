// Column and row pick over one command queue
//
// In the first cycle every entry is checked against registered per-bank readiness and becomes
// a column candidate (row hit) or a row candidate (ACT or PRE for a miss), and we register the
// candidates together with two "beats" matrices that fold the class into the age order, one for
// row and one for column candidates. An entry between its two column commands ranks above
// every class, and urgency ranks row candidates only. In the second cycle the pick only
// masks the candidates that the grant now in the issue stage makes stale, takes the one that
// nobody beats, and muxes out its bank and whether its bank is ready in phase 0 of the issue
// cycle, from which the grant's phase is chosen.
`include "pdc_widths.vh"

module pdc_sched_pick #(
  parameter integer DEPTH = 48
) (
  input  wire                                clk,
  input  wire                                rst_n,

  // entry state
  input  wire [DEPTH-1:0]                    ent_vld,
  input  wire [DEPTH-1:0]                    ent_dep_clr,
  input  wire [DEPTH*`PDC_BANK_W-1:0]        ent_bank,
  input  wire [DEPTH-1:0]                    ent_hit,
  input  wire [DEPTH-1:0]                    ent_crit,
  input  wire [DEPTH-1:0]                    ent_prom,
  input  wire [DEPTH*`PDC_URG_W-1:0]         ent_urg,
  input  wire [DEPTH*DEPTH-1:0]              ent_older,
  input  wire [DEPTH-1:0]                    ent_sel,
  input  wire [DEPTH-1:0]                    ent_pend,
  input  wire [DEPTH-1:0]                    ent_two,

  // candidacy, from registered bank state, ready in phase 1 or already in phase 0
  input  wire [`PDC_NUM_BANKS-1:0]           cnd_col_ok_sel_s0,
  input  wire [`PDC_NUM_BANKS-1:0]           cnd_col_ok_other_s0,
  input  wire [`PDC_NUM_BANKS-1:0]           cnd_act_ok_s0,
  input  wire [`PDC_NUM_BANKS-1:0]           cnd_pre_plain_s0,
  input  wire [`PDC_NUM_BANKS-1:0]           cnd_pre_forced_s0,
  input  wire [`PDC_NUM_BANKS-1:0]           cnd_col_ph0_sel_s0,
  input  wire [`PDC_NUM_BANKS-1:0]           cnd_col_ph0_other_s0,
  input  wire [`PDC_NUM_BANKS-1:0]           cnd_act_ph0_s0,
  input  wire [`PDC_NUM_BANKS-1:0]           cnd_pre_ph0_s0,
  input  wire                                cnd_act_ph0_first_s0,
  input  wire [DEPTH-1:0]                    cnd_ent_mask_s0,
  input  wire [`PDC_NUM_BANKS-1:0]           cnd_pend_block_s0,
  input  wire [`PDC_NUM_BANKS-1:0]           cnd_two_hold_s0,
  input  wire [`PDC_NUM_BANKS-1:0]           cnd_ph0_late_s0,
  input  wire                                cnd_col_en_s0,
  input  wire                                cnd_pend_en_s0,
  input  wire                                cnd_row_en_s0,

  // pick masks, from the grant registers
  input  wire [DEPTH-1:0]                    pck_ent_mask_s1,
  input  wire                                pck_col_en_s1,
  input  wire                                pck_col_bg_vld_s1,
  input  wire [`PDC_BG_W-1:0]                pck_col_bg_s1,
  input  wire [`PDC_BANK_W-1:0]              pck_col_bank_s1,
  input  wire                                pck_row_bank_vld_s1,
  input  wire [`PDC_BANK_W-1:0]              pck_row_bank_s1,
  input  wire                                pck_act_mask_s1,
  input  wire                                pck_row_mask_s1,
  input  wire                                pck_row_base_s1,
  input  wire                                pck_ph0_bg_vld_s1,
  input  wire [`PDC_BG_W-1:0]                pck_ph0_bg_s1,
  input  wire                                pck_late_bg_vld_s1,

  // picks
  output reg  [DEPTH-1:0]                    pck_col_win_s1,
  output reg                                 pck_col_any_s1,
  output reg  [`PDC_BANK_W-1:0]              pck_col_bank_win_s1,
  output reg                                 pck_col_ph0_win_s1,
  output reg  [DEPTH-1:0]                    pck_row_win_s1,
  output reg                                 pck_row_any_s1,
  output reg                                 pck_row_forced_s1,
  output reg                                 pck_row_act_any_s1,
  output reg  [`PDC_BANK_W-1:0]              pck_row_bank_win_s1,
  output reg                                 pck_row_act_win_s1,
  output reg                                 pck_row_ph0_win_s1
);

`include "pdc_params.vh"

  // candidacy
  reg [DEPTH-1:0] col_cand_s0;
  reg [DEPTH-1:0] act_cand_s0;
  reg [DEPTH-1:0] pre_cand_s0;
  reg [DEPTH-1:0] col_ph0_s0;
  reg [DEPTH-1:0] row_ph0_s0;
  reg [2:0]       ent_class [0:DEPTH-1];
  reg [2:0]       ent_col_class [0:DEPTH-1];
  reg             eligible;
  reg [PDC_BANK_W-1:0] ent_bank_now;

  integer i;
  always @(*) begin
    for (i = 0; i < DEPTH; i = i + 1) begin
      ent_bank_now = ent_bank[i*PDC_BANK_W +: PDC_BANK_W];
      eligible = ent_vld[i] && ent_dep_clr[i] && !cnd_ent_mask_s0[i];
      col_cand_s0[i] = eligible && ent_hit[i] &&
                       (ent_pend[i] ? cnd_pend_en_s0 :
                                      (cnd_col_en_s0 && !cnd_pend_block_s0[ent_bank_now] &&
                                       !(ent_two[i] && cnd_two_hold_s0[ent_bank_now]))) &&
                       (ent_sel[i] ? cnd_col_ok_sel_s0[ent_bank_now] :
                                     cnd_col_ok_other_s0[ent_bank_now]);
      act_cand_s0[i] = cnd_row_en_s0 && eligible && !ent_hit[i] && cnd_act_ok_s0[ent_bank_now];
      pre_cand_s0[i] = cnd_row_en_s0 && eligible && !ent_hit[i] &&
                       ((ent_crit[i] || ent_prom[i]) ? cnd_pre_forced_s0[ent_bank_now] :
                                                       cnd_pre_plain_s0[ent_bank_now]);
      col_ph0_s0[i] = ent_sel[i] ? cnd_col_ph0_sel_s0[ent_bank_now] :
                                   cnd_col_ph0_other_s0[ent_bank_now];
      row_ph0_s0[i] = act_cand_s0[i] ? cnd_act_ph0_s0[ent_bank_now] : cnd_pre_ph0_s0[ent_bank_now];
      ent_class[i] = ent_pend[i] ? 3'd6 : ent_crit[i] ? 3'd5 : ent_prom[i] ? 3'd4 :
                     {1'b0, ent_urg[i*PDC_URG_W +: PDC_URG_W]};
      ent_col_class[i] = ent_pend[i] ? 3'd6 : ent_crit[i] ? 3'd5 : ent_prom[i] ? 3'd4 : 3'd0;
    end
  end

  // Entry j beats entry m when its class is higher, or equal and j is older. Under the closed
  // policy an ACT candidate whose bank is ready in phase 0 goes ahead of the other row
  // candidates of its class, because an ACT1 placed in phase 1 pushes every later ACT1 back by
  // 1 nCK. Under the adaptive policy this reordering cost linear streams 1.5 points.
  // Likewise a pending entry whose second column can go in phase 0 goes ahead of one that
  // needs phase 1, which the second part of an ACT may hold. Otherwise the older entry wins,
  // loses its phase and the cycle, and the younger second column is late. Pending entries are
  // hits, so the two preferences never meet in one class.
  //
  // Column candidates rank without urgency. Hits that overtook older hits of other ports on
  // urgency left those ports' reads waiting for their return slots, so fewer reads were
  // queued and rows were closed with their hits still to come. Linear streams with AxQOS drawn
  // per burst then needed four times the activations and fell below 90%. Urgency still
  // decides which rows open first.
  reg [DEPTH*DEPTH-1:0] beats_s0;
  reg [DEPTH*DEPTH-1:0] col_beats_s0;
  reg [DEPTH-1:0]       act_ph0_s0;
  reg [DEPTH-1:0]       pend_ph0_s0;
  reg [DEPTH-1:0]       ph0_first_s0;

  integer m;
  integer j;
  always @(*) begin
    act_ph0_s0 = act_cand_s0 & row_ph0_s0 & {DEPTH{cnd_act_ph0_first_s0}};
    for (m = 0; m < DEPTH; m = m + 1) begin
      pend_ph0_s0[m] = ent_pend[m] && col_ph0_s0[m] &&
                       !cnd_ph0_late_s0[ent_bank[m*PDC_BANK_W +: PDC_BANK_W]];
    end
    ph0_first_s0 = act_ph0_s0 | pend_ph0_s0;
    for (m = 0; m < DEPTH; m = m + 1) begin
      for (j = 0; j < DEPTH; j = j + 1) begin
        beats_s0[m*DEPTH + j] = (ent_class[j] > ent_class[m]) ||
                                ((ent_class[j] == ent_class[m]) &&
                                 ((ph0_first_s0[j] && !ph0_first_s0[m]) ||
                                  ((ph0_first_s0[j] == ph0_first_s0[m]) &&
                                   ent_older[m*DEPTH + j])));
        col_beats_s0[m*DEPTH + j] = (ent_col_class[j] > ent_col_class[m]) ||
                                    ((ent_col_class[j] == ent_col_class[m]) &&
                                     ((pend_ph0_s0[j] && !pend_ph0_s0[m]) ||
                                      ((pend_ph0_s0[j] == pend_ph0_s0[m]) &&
                                       ent_older[m*DEPTH + j])));
      end
    end
  end

  reg [DEPTH-1:0]       col_cand_s1;
  reg [DEPTH-1:0]       act_cand_s1;
  reg [DEPTH-1:0]       pre_cand_s1;
  reg [DEPTH-1:0]       forced_s1;
  reg [DEPTH-1:0]       pend_s1;
  reg [DEPTH-1:0]       col_ph0_s1;
  reg [DEPTH-1:0]       row_ph0_s1;
  reg [DEPTH*DEPTH-1:0] beats_s1;
  reg [DEPTH*DEPTH-1:0] col_beats_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      col_cand_s1 <= {DEPTH{1'b0}};
      act_cand_s1 <= {DEPTH{1'b0}};
      pre_cand_s1 <= {DEPTH{1'b0}};
      forced_s1   <= {DEPTH{1'b0}};
      pend_s1     <= {DEPTH{1'b0}};
      col_ph0_s1  <= {DEPTH{1'b0}};
      row_ph0_s1  <= {DEPTH{1'b0}};
      beats_s1    <= {DEPTH*DEPTH{1'b0}};
      col_beats_s1 <= {DEPTH*DEPTH{1'b0}};
    end else begin
      col_cand_s1 <= col_cand_s0;
      act_cand_s1 <= act_cand_s0;
      pre_cand_s1 <= pre_cand_s0;
      forced_s1   <= ent_crit | ent_prom;
      pend_s1     <= ent_pend;
      col_ph0_s1  <= col_ph0_s0;
      row_ph0_s1  <= row_ph0_s0;
      beats_s1    <= beats_s0;
      col_beats_s1 <= col_beats_s0;
    end
  end

  // Masks for the grant in the issue stage. A column grant blocks its bank group (TCCD_L) for
  // columns and its bank for rows, a row grant its bank, and a command that spaces all others
  // every row. The column issued the cycle before that can still keep its bank group out of
  // phase 0, or out of both phases when tCCD_L is long. The engine sees the grant in the issue
  // stage only one cycle later, so these masks must be exact and not only save slots. Without
  // traffic ownership only second columns go.
  //
  // The masks and the candidacy mask of the granted entry take the grant, because its go comes
  // too late for the pick. A dropped grant costs its entry the candidacy and the pick of that
  // one cycle and loads nothing, so the entry is picked again and no drop repeats from here.
  reg [DEPTH-1:0] col_live_s1;
  reg [DEPTH-1:0] row_live_s1;
  reg [DEPTH-1:0] col_ph0_live_s1;
  reg [PDC_BANK_W-1:0] bank_s1;

  integer k;
  always @(*) begin
    for (k = 0; k < DEPTH; k = k + 1) begin
      bank_s1 = ent_bank[k*PDC_BANK_W +: PDC_BANK_W];
      col_live_s1[k] = col_cand_s1[k] && !pck_ent_mask_s1[k] &&
                       (pend_s1[k] || pck_col_en_s1) &&
                       !(pck_col_bg_vld_s1 && (bank_s1[PDC_BANK_W-1 -: PDC_BG_W] == pck_col_bg_s1)) &&
                       !(pck_row_bank_vld_s1 && (bank_s1 == pck_row_bank_s1)) &&
                       !(pck_late_bg_vld_s1 && (bank_s1[PDC_BANK_W-1 -: PDC_BG_W] == pck_ph0_bg_s1));
      col_ph0_live_s1[k] = col_ph0_s1[k] &&
                           !(pck_ph0_bg_vld_s1 && (bank_s1[PDC_BANK_W-1 -: PDC_BG_W] == pck_ph0_bg_s1));
      row_live_s1[k] = (pre_cand_s1[k] || (act_cand_s1[k] && !pck_act_mask_s1)) &&
                       !pck_row_mask_s1 && !pck_ent_mask_s1[k] &&
                       !(pck_col_bg_vld_s1 && (bank_s1 == pck_col_bank_s1)) &&
                       !(pck_row_bank_vld_s1 && (bank_s1 == pck_row_bank_s1));
    end
  end

  // Outside its own direction a queue's row commands go by age alone.
  reg [DEPTH-1:0] col_beaten;
  reg [DEPTH-1:0] row_beaten;
  reg [DEPTH-1:0] row_rank;

  integer n;
  always @(*) begin
    for (n = 0; n < DEPTH; n = n + 1) begin
      row_rank = pck_row_base_s1 ? beats_s1[n*DEPTH +: DEPTH] : ent_older[n*DEPTH +: DEPTH];
      col_beaten[n] = |(col_live_s1 & col_beats_s1[n*DEPTH +: DEPTH]);
      row_beaten[n] = |(row_live_s1 & row_rank);
    end
  end

  integer w;
  always @(*) begin
    pck_col_win_s1 = col_live_s1 & ~col_beaten;
    pck_row_win_s1 = row_live_s1 & ~row_beaten;
    pck_col_any_s1 = |col_live_s1;
    pck_row_any_s1 = |row_live_s1;
    pck_row_forced_s1 = |(row_live_s1 & forced_s1);
    pck_row_act_any_s1 = |(row_live_s1 & act_cand_s1);
    pck_col_ph0_win_s1 = |(pck_col_win_s1 & col_ph0_live_s1);
    pck_row_act_win_s1 = |(pck_row_win_s1 & act_cand_s1);
    pck_row_ph0_win_s1 = |(pck_row_win_s1 & row_ph0_s1);
    pck_col_bank_win_s1 = {PDC_BANK_W{1'b0}};
    pck_row_bank_win_s1 = {PDC_BANK_W{1'b0}};
    for (w = 0; w < DEPTH; w = w + 1) begin
      pck_col_bank_win_s1 = pck_col_bank_win_s1 |
                            ({PDC_BANK_W{pck_col_win_s1[w]}} & ent_bank[w*PDC_BANK_W +: PDC_BANK_W]);
      pck_row_bank_win_s1 = pck_row_bank_win_s1 |
                            ({PDC_BANK_W{pck_row_win_s1[w]}} & ent_bank[w*PDC_BANK_W +: PDC_BANK_W]);
    end
  end

endmodule
