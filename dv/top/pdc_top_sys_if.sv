// Controller reset and interrupt of pdc_top
interface pdc_top_sys_if (
  input logic clk
);

  logic rst_n;
  logic irq;

endinterface
