// Usage rules of pdc_ram_1r1w
module pdc_ram_1r1w_chk #(
    parameter int DEPTH  = 32,
    parameter int WIDTH  = 256,
    parameter int ADDR_W = 5
) (
    input logic              clk,
    input logic              wr_en,
    input logic [ADDR_W-1:0] wr_addr,
    input logic              rd_en,
    input logic [ADDR_W-1:0] rd_addr,
    input logic [ WIDTH-1:0] rd_data
);

  // The RAM has no reset. In simulation a reset synchronizer can start low, and the flops
  // behind it then take their reset only at the first clock edge, so the rules hold from the
  // second edge on.
  logic started;

  initial started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  // port rules
  a_same_address :
  assert property (@(posedge clk) disable iff (!started) !(wr_en && rd_en && (wr_addr == rd_addr)))
  else $error("read and write of address %0d in one cycle", rd_addr);

  a_write_range :
  assert property (@(posedge clk) disable iff (!started) wr_en |-> (int'(wr_addr) < DEPTH))
  else $error("write address %0d beyond depth %0d", wr_addr, DEPTH);

  a_read_range :
  assert property (@(posedge clk) disable iff (!started) rd_en |-> (int'(rd_addr) < DEPTH))
  else $error("read address %0d beyond depth %0d", rd_addr, DEPTH);

  // read data holds without rd_en
  a_read_hold :
  assert property (@(posedge clk) disable iff (!started) !rd_en |=> $stable(rd_data))
  else $error("read data changed without rd_en");

endmodule

bind pdc_ram_1r1w pdc_ram_1r1w_chk #(
    .DEPTH (DEPTH),
    .WIDTH (WIDTH),
    .ADDR_W(ADDR_W)
) u_pdc_ram_1r1w_chk (
    .clk    (clk),
    .wr_en  (wr_en),
    .wr_addr(wr_addr),
    .rd_en  (rd_en),
    .rd_addr(rd_addr),
    .rd_data(rd_data)
);
