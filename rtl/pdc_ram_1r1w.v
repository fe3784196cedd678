// One-read one-write RAM with a registered read port. Read data appears in the cycle after
// rd_en and holds until the next rd_en. By default the behavioural model holds the array. With
// PDC_ASAP7_MACROS defined we tile the ASAP7 platform's 32x46 register-file macros instead, in
// rows of 32 words and columns of 46 bits, so synthesis never sees a large array.
module pdc_ram_1r1w #(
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

`ifdef PDC_ASAP7_MACROS

  // macro tiling
  localparam MACRO_DEPTH = 32;
  localparam MACRO_ADDR_W = 5;
  localparam MACRO_WIDTH = 46;
  localparam COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam ROW_W = (ADDR_W > MACRO_ADDR_W) ? ADDR_W - MACRO_ADDR_W : 1;
  localparam PAD_WIDTH = COLUMNS * MACRO_WIDTH;

  wire [MACRO_ADDR_W-1:0] ram_wr_word;
  wire [MACRO_ADDR_W-1:0] ram_rd_word;
  wire [       ROW_W-1:0] ram_wr_row;
  wire [       ROW_W-1:0] ram_rd_row;
  wire [   PAD_WIDTH-1:0] ram_wr_data_pad;
  wire [   PAD_WIDTH-1:0] ram_rd_data_row  [0:ROWS-1];
  wire [   PAD_WIDTH-1:0] ram_rd_data_pick;

  reg                     ram_rd_fresh_s1;
  reg  [       ROW_W-1:0] ram_rd_row_s1;
  reg  [       WIDTH-1:0] ram_rd_hold_s1;

  genvar row;
  genvar column;

  // address split
  generate
    if (ADDR_W > MACRO_ADDR_W) begin : g_split
      assign ram_wr_word = wr_addr[MACRO_ADDR_W-1:0];
      assign ram_rd_word = rd_addr[MACRO_ADDR_W-1:0];
      assign ram_wr_row  = wr_addr[ADDR_W-1:MACRO_ADDR_W];
      assign ram_rd_row  = rd_addr[ADDR_W-1:MACRO_ADDR_W];
    end else if (ADDR_W == MACRO_ADDR_W) begin : g_exact
      assign ram_wr_word = wr_addr;
      assign ram_rd_word = rd_addr;
      assign ram_wr_row  = 1'b0;
      assign ram_rd_row  = 1'b0;
    end else begin : g_short
      assign ram_wr_word = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, wr_addr};
      assign ram_rd_word = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, rd_addr};
      assign ram_wr_row  = 1'b0;
      assign ram_rd_row  = 1'b0;
    end
  endgenerate

  // data padding
  generate
    if (PAD_WIDTH > WIDTH) begin : g_pad
      wire unused_rd_pad;

      assign ram_wr_data_pad = {{(PAD_WIDTH - WIDTH) {1'b0}}, wr_data};
      assign unused_rd_pad   = ^ram_rd_data_pick[PAD_WIDTH-1:WIDTH];
    end else begin : g_no_pad
      assign ram_wr_data_pad = wr_data;
    end
  endgenerate

  // macro array
  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_row
      for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
        fakeregfile_32x46 u_macro (
            .rclk     (clk),
            .wclk     (clk),
            .wen_in   (wr_en && (ram_wr_row == row)),
            .waddr_in (ram_wr_word),
            .wdata_in (ram_wr_data_pad[column*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in ({MACRO_WIDTH{1'b1}}),
            .ren_in   (rd_en && (ram_rd_row == row)),
            .raddr_in (ram_rd_word),
            .rdata_out(ram_rd_data_row[row][column*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end
  endgenerate

  // Nothing says the macro keeps its output while ren_in is low, so we keep our own copy of
  // the last word read. The wrapper has no reset, and the fresh flag is settled by the first
  // clock edge, before which the read data is undefined in any case.
  always @(posedge clk) begin
    ram_rd_fresh_s1 <= rd_en;
    if (rd_en) begin
      ram_rd_row_s1 <= ram_rd_row;
    end
    if (ram_rd_fresh_s1) begin
      ram_rd_hold_s1 <= ram_rd_data_pick[WIDTH-1:0];
    end
  end

  assign ram_rd_data_pick = ram_rd_data_row[ram_rd_row_s1];
  assign rd_data          = ram_rd_fresh_s1 ? ram_rd_data_pick[WIDTH-1:0] : ram_rd_hold_s1;

`else

  pdc_ram_1r1w_model #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_model (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data)
  );

`endif

endmodule
