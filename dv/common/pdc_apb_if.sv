// APB register slave of pdc_top
interface pdc_apb_if (
  input logic pclk
);

  logic        presetn;
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;

endinterface
