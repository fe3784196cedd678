// Two-flop synchronizer
module pdc_sync_2ff #(
    parameter WIDTH = 1
) (
    input              clk,
    input              rst_n,
    input  [WIDTH-1:0] d,
    output [WIDTH-1:0] q
);

  reg [WIDTH-1:0] sync_s1;
  reg [WIDTH-1:0] sync_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_s1 <= {WIDTH{1'b0}};
      sync_s2 <= {WIDTH{1'b0}};
    end else begin
      sync_s1 <= d;
      sync_s2 <= sync_s1;
    end
  end

  assign q = sync_s2;

endmodule
