// Testbench interfaces of the wrapper units

interface pdc_lib_ram_if #(
    parameter int DEPTH = 32,
    parameter int WIDTH = 256
) (
    input logic clk
);
  localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic              wr_en;
  logic [ADDR_W-1:0] wr_addr;
  logic [ WIDTH-1:0] wr_data;
  logic              rd_en;
  logic [ADDR_W-1:0] rd_addr;
  logic [ WIDTH-1:0] rd_data;
endinterface

interface pdc_lib_sync_if #(
    parameter int WIDTH = 3
) (
    input logic clk
);
  logic             rst_n;
  logic [WIDTH-1:0] d;
  logic [WIDTH-1:0] q;
  logic             rst_n_in;
  logic             rst_n_out;
endinterface
