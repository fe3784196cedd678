// Saturating age of a spacing, in cycles since its first command, checked against its limit
module pdc_sat_count #(
    parameter integer WIDTH = 8
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             start,
    input  wire             clk_chg,
    input  wire [WIDTH-1:0] limit,
    output wire             met
);

  localparam [WIDTH-1:0] FULL = {WIDTH{1'b1}};
  localparam [WIDTH-1:0] ONE  = {{(WIDTH-1){1'b0}}, 1'b1};

  reg [WIDTH-1:0] age;

  // The next command is picked at the earliest in the cycle it is shown and placed a cycle
  // later, so an age of a cycles covers 2 * a + 1 nCK. The top bit marks an age met for good.
  assign met = ({1'b0, age[WIDTH-2:0], 1'b1} >= {1'b0, limit}) || age[WIDTH-1];

  // An age that meets the old set at a clock change is saturated, so it holds nothing after it.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age <= FULL;
    end else if (start) begin
      age <= ONE;
    end else if (clk_chg && met) begin
      age <= FULL;
    end else if (age != FULL) begin
      age <= age + ONE;
    end
  end

endmodule
