// Column and row pick over one queue
//
// Each entry is a column candidate when it hits an open, ready bank, and a row candidate (ACT
// or PRE) when it misses. Candidates are ranked by class, and the oldest of the best class
// wins through the queue's age matrix, so both grants are one-hot. Readiness and masks come in
// per bank and are already registered or derived from registered state.
module pdc_sched_pick #(
  parameter integer DEPTH = 48
) (
  // entry state
  input  wire [DEPTH-1:0]       ent_vld,
  input  wire [DEPTH-1:0]       ent_dep_clr,
  input  wire [DEPTH*4-1:0]     ent_bank,
  input  wire [DEPTH-1:0]       ent_hit,
  input  wire [DEPTH-1:0]       ent_crit,
  input  wire [DEPTH-1:0]       ent_prom,
  input  wire [DEPTH*2-1:0]     ent_urg,
  input  wire [DEPTH*DEPTH-1:0] ent_older,
  input  wire [DEPTH-1:0]       ent_sel,

  // per-bank conditions
  input  wire [15:0]            col_ok_sel,
  input  wire [15:0]            col_ok_other,
  input  wire [15:0]            act_ok,
  input  wire [15:0]            pre_ok,
  input  wire [15:0]            col_busy,
  input  wire [15:0]            closing,
  input  wire                   col_en,
  input  wire                   row_en,
  input  wire                   row_base,

  // grants
  output reg  [DEPTH-1:0]       col_win,
  output reg                    col_any,
  output reg  [DEPTH-1:0]       row_win,
  output reg                    row_any,
  output reg  [2:0]             row_level
);

  // candidates and classes
  reg [DEPTH-1:0] col_cand;
  reg [DEPTH-1:0] row_cand;
  reg [15:0]      bank_hot;
  reg [2:0]       col_class [0:DEPTH-1];
  reg [2:0]       row_class [0:DEPTH-1];
  reg             eligible;
  reg             forced;

  integer i;
  always @(*) begin
    for (i = 0; i < DEPTH; i = i + 1) begin
      bank_hot = 16'd1 << ent_bank[i*4 +: 4];
      eligible = ent_vld[i] && ent_dep_clr[i];
      forced = ent_crit[i] || ent_prom[i];

      col_cand[i] = col_en && eligible && ent_hit[i] && !(|(bank_hot & closing)) &&
                    (|(bank_hot & (ent_sel[i] ? col_ok_sel : col_ok_other)));
      row_cand[i] = row_en && eligible && !ent_hit[i] &&
                    ((|(bank_hot & act_ok)) ||
                     ((|(bank_hot & pre_ok)) &&
                      (forced ? (|(bank_hot & closing)) : !(|(bank_hot & col_busy)))));

      col_class[i] = ent_crit[i] ? 3'd5 : ent_prom[i] ? 3'd4 : {1'b0, ent_urg[i*2 +: 2]};
      row_class[i] = !row_base ? 3'd0 : ent_crit[i] ? 3'd6 : ent_prom[i] ? 3'd5 :
                     ({1'b0, ent_urg[i*2 +: 2]} + 3'd1);
    end
  end

  // best class present
  reg [7:0] col_present;
  reg [7:0] row_present;
  reg [7:0] col_top;
  reg [7:0] row_top;

  integer l;
  integer j;
  always @(*) begin
    col_present = 8'd0;
    row_present = 8'd0;
    for (j = 0; j < DEPTH; j = j + 1) begin
      col_present = col_present | ({7'd0, col_cand[j]} << col_class[j]);
      row_present = row_present | ({7'd0, row_cand[j]} << row_class[j]);
    end
    col_top = 8'd0;
    row_top = 8'd0;
    row_level = 3'd0;
    for (l = 0; l < 8; l = l + 1) begin
      col_top[l] = col_present[l] && ((col_present >> (l + 1)) == 8'd0);
      row_top[l] = row_present[l] && ((row_present >> (l + 1)) == 8'd0);
      if (row_top[l]) begin
        row_level = l[2:0];
      end
    end
  end

  // oldest of the best class
  reg [DEPTH-1:0] col_best;
  reg [DEPTH-1:0] row_best;

  integer m;

  always @(*) begin
    for (m = 0; m < DEPTH; m = m + 1) begin
      col_best[m] = col_cand[m] && col_top[col_class[m]];
      row_best[m] = row_cand[m] && row_top[row_class[m]];
    end
    for (m = 0; m < DEPTH; m = m + 1) begin
      col_win[m] = col_best[m] && !(|(col_best & ent_older[m*DEPTH +: DEPTH]));
      row_win[m] = row_best[m] && !(|(row_best & ent_older[m*DEPTH +: DEPTH]));
    end
    col_any = |col_cand;
    row_any = |row_cand;
  end

endmodule
