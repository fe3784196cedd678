// Open-row table and row-hit events for one command queue
module pdc_open_rows (
    clk,
    rst_n,
    sch_act_valid,
    sch_act_bank,
    sch_act_row,
    sch_pre_valid,
    sch_pre_bank,
    sch_pre_all,
    orw_act_valid,
    orw_act_bank,
    orw_act_row,
    orw_key_bank_s1,
    orw_key_row_s1,
    orw_key_bank_s2,
    orw_key_row_s2,
    orw_hit_s2
);

  `include "pdc_params.vh"

  localparam B = PDC_NUM_BANKS;

  input clk;
  input rst_n;
  input sch_act_valid;
  input [PDC_BANK_W-1:0] sch_act_bank;
  input [PDC_ROW_W-1:0] sch_act_row;
  input sch_pre_valid;
  input [PDC_BANK_W-1:0] sch_pre_bank;
  input sch_pre_all;

  // ACT as the entries see it, one cycle late
  output orw_act_valid;
  output [PDC_BANK_W-1:0] orw_act_bank;
  output [PDC_ROW_W-1:0] orw_act_row;

  // hit bit of a new entry
  input [PDC_BANK_W-1:0] orw_key_bank_s1;
  input [PDC_ROW_W-1:0] orw_key_row_s1;
  input [PDC_BANK_W-1:0] orw_key_bank_s2;
  input [PDC_ROW_W-1:0] orw_key_row_s2;
  output orw_hit_s2;

  reg                   act_valid_q;
  reg  [PDC_BANK_W-1:0] act_bank_q;
  reg  [ PDC_ROW_W-1:0] act_row_q;
  reg  [         B-1:0] open_q;
  reg  [ PDC_ROW_W-1:0] open_row_q   [0:B-1];
  reg                   hit_s2_q;
  wire                  table_hit_s1;
  wire                  hit_s1;
  wire [         B-1:0] pre_sel;
  wire [         B-1:0] act_sel;
  wire [         B-1:0] open_d;


  // delayed ACT
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act_valid_q <= 1'b0;
      act_bank_q  <= {PDC_BANK_W{1'b0}};
      act_row_q   <= {PDC_ROW_W{1'b0}};
    end else begin
      act_valid_q <= sch_act_valid;
      if (sch_act_valid) begin
        act_bank_q <= sch_act_bank;
        act_row_q  <= sch_act_row;
      end
    end
  end

  assign orw_act_valid = act_valid_q;
  assign orw_act_bank = act_bank_q;
  assign orw_act_row = act_row_q;

  // table of open rows
  assign pre_sel = sch_pre_all ? {B{sch_pre_valid}} : ({{(B - 1) {1'b0}}, sch_pre_valid} << sch_pre_bank);
  assign act_sel = {{(B - 1) {1'b0}}, act_valid_q} << act_bank_q;

  assign open_d = (open_q | act_sel) & ~pre_sel;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= {B{1'b0}};
    end else begin
      open_q <= open_d;
    end
  end

  // Row values are not reset because they are read only while the bank is marked open.
  always @(posedge clk) begin
    if (act_valid_q) begin
      open_row_q[act_bank_q] <= act_row_q;
    end
  end

  // new entry, with the events of _s1 and _s2 applied
  assign table_hit_s1 = open_q[orw_key_bank_s1] && (open_row_q[orw_key_bank_s1] == orw_key_row_s1);

  assign hit_s1 = event_hit(orw_key_bank_s1, orw_key_row_s1, table_hit_s1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hit_s2_q <= 1'b0;
    end else begin
      hit_s2_q <= hit_s1;
    end
  end

  assign orw_hit_s2 = event_hit(orw_key_bank_s2, orw_key_row_s2, hit_s2_q);

  // A close wins over a delayed ACT of the same bank because a stale value may only be a miss.
  function automatic event_hit;
    input [PDC_BANK_W-1:0] bank;
    input [PDC_ROW_W-1:0] row;
    input hit;
    begin
      if (sch_pre_valid && (sch_pre_all || (sch_pre_bank == bank))) begin
        event_hit = 1'b0;
      end else if (act_valid_q && (act_bank_q == bank)) begin
        event_hit = (act_row_q == row);
      end else begin
        event_hit = hit;
      end
    end
  endfunction

endmodule
