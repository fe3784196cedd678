// Behavioural array behind pdc_ram_1r1w
module pdc_ram_1r1w_model #(
    parameter DEPTH = 32,
    parameter WIDTH = 256
) (
    clk,
    wr_en,
    wr_addr,
    wr_data,
    rd_en,
    rd_addr,
    rd_data
);

  localparam ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  input clk;
  input wr_en;
  input [ADDR_W-1:0] wr_addr;
  input [WIDTH-1:0] wr_data;
  input rd_en;
  input [ADDR_W-1:0] rd_addr;
  output [WIDTH-1:0] rd_data;

  reg [WIDTH-1:0] ram_array[0:DEPTH-1];
  reg [WIDTH-1:0] ram_rd_data_s1;

  // write port
  always @(posedge clk) begin
    if (wr_en) begin
      ram_array[wr_addr] <= wr_data;
    end
  end

  // read port
  always @(posedge clk) begin
    if (rd_en) begin
      ram_rd_data_s1 <= ram_array[rd_addr];
    end
  end

  assign rd_data = ram_rd_data_s1;

endmodule
