`include "pdc_widths.vh"

// Open-row table and row-hit events for one command queue. The table follows the scheduler's
// ACT and close events, and a new entry takes its row-hit bit from the table in _s1, corrected
// by the events that land in _s1 and _s2.
module pdc_open_rows (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   sch_act_valid,
    input  wire [`PDC_BANK_W-1:0] sch_act_bank,
    input  wire [ `PDC_ROW_W-1:0] sch_act_row,
    input  wire                   sch_pre_valid,
    input  wire [`PDC_BANK_W-1:0] sch_pre_bank,
    input  wire                   sch_pre_all,

    // ACT as the entries see it, one cycle late
    output wire                   orw_act_valid,
    output wire [`PDC_BANK_W-1:0] orw_act_bank,
    output wire [ `PDC_ROW_W-1:0] orw_act_row,

    // hit bit of a new entry
    input  wire [`PDC_BANK_W-1:0] orw_key_bank_s1,
    input  wire [ `PDC_ROW_W-1:0] orw_key_row_s1,
    input  wire [`PDC_BANK_W-1:0] orw_key_bank_s2,
    input  wire [ `PDC_ROW_W-1:0] orw_key_row_s2,
    output wire                   orw_hit_s2
);

  `include "pdc_params.vh"

  localparam integer NUM_BANKS = PDC_NUM_BANKS;

  reg                   orw_act_valid_q;
  reg  [PDC_BANK_W-1:0] orw_act_bank_q;
  reg  [PDC_ROW_W-1:0]  orw_act_row_q;
  reg  [NUM_BANKS-1:0]  orw_open_q;
  reg  [PDC_ROW_W-1:0]  orw_open_row_q [0:NUM_BANKS-1];
  reg                   orw_hit_s2_q;
  wire                  orw_table_hit_s1;
  wire                  orw_hit_s1;
  wire [NUM_BANKS-1:0]  orw_pre_sel;
  wire [NUM_BANKS-1:0]  orw_act_sel;
  wire [NUM_BANKS-1:0]  orw_open_next;

  // delayed ACT
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      orw_act_valid_q <= 1'b0;
      orw_act_bank_q  <= {PDC_BANK_W{1'b0}};
      orw_act_row_q   <= {PDC_ROW_W{1'b0}};
    end else begin
      orw_act_valid_q <= sch_act_valid;
      if (sch_act_valid) begin
        orw_act_bank_q <= sch_act_bank;
        orw_act_row_q  <= sch_act_row;
      end
    end
  end

  assign orw_act_valid = orw_act_valid_q;
  assign orw_act_bank  = orw_act_bank_q;
  assign orw_act_row   = orw_act_row_q;

  // table of open rows
  assign orw_pre_sel = sch_pre_all ? {NUM_BANKS{sch_pre_valid}}
                                  : ({{(NUM_BANKS - 1) {1'b0}}, sch_pre_valid} << sch_pre_bank);
  assign orw_act_sel = {{(NUM_BANKS - 1) {1'b0}}, orw_act_valid_q} << orw_act_bank_q;

  assign orw_open_next = (orw_open_q | orw_act_sel) & ~orw_pre_sel;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      orw_open_q <= {NUM_BANKS{1'b0}};
    end else begin
      orw_open_q <= orw_open_next;
    end
  end

  // Row values are not reset because they are read only while the bank is marked open.
  always @(posedge clk) begin
    if (orw_act_valid_q) begin
      orw_open_row_q[orw_act_bank_q] <= orw_act_row_q;
    end
  end

  // new entry, with the events of _s1 and _s2 applied
  assign orw_table_hit_s1 = orw_open_q[orw_key_bank_s1]
                         && (orw_open_row_q[orw_key_bank_s1] == orw_key_row_s1);

  assign orw_hit_s1 = event_hit(orw_key_bank_s1, orw_key_row_s1, orw_table_hit_s1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      orw_hit_s2_q <= 1'b0;
    end else begin
      orw_hit_s2_q <= orw_hit_s1;
    end
  end

  assign orw_hit_s2 = event_hit(orw_key_bank_s2, orw_key_row_s2, orw_hit_s2_q);

  // A close wins over a delayed ACT of the same bank because a stale value may only be a miss.
  function automatic event_hit;
    input [PDC_BANK_W-1:0] bank;
    input [PDC_ROW_W-1:0] row;
    input hit;
    begin
      if (sch_pre_valid && (sch_pre_all || (sch_pre_bank == bank))) begin
        event_hit = 1'b0;
      end else if (orw_act_valid_q && (orw_act_bank_q == bank)) begin
        event_hit = (orw_act_row_q == row);
      end else begin
        event_hit = hit;
      end
    end
  endfunction

endmodule
