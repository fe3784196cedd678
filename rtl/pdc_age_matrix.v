// Age matrix of a command queue, bit i*DEPTH+j set when entry j is older than entry i
module pdc_age_matrix #(
    parameter DEPTH = 48
) (
    clk,
    rst_n,
    age_write,
    age_write_idx,
    age_live,
    age_older
);

  localparam IW = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  input clk;
  input rst_n;
  input age_write;
  input [IW-1:0] age_write_idx;
  input [DEPTH-1:0] age_live;
  output [DEPTH*DEPTH-1:0] age_older;

  reg     [DEPTH*DEPTH-1:0] older_q;
  reg     [DEPTH*DEPTH-1:0] older_d;
  wire    [      DEPTH-1:0] write_sel;

  integer                   i;
  integer                   j;

  assign write_sel = {{(DEPTH - 1) {1'b0}}, age_write} << age_write_idx;

  // A new entry is younger than every live entry. Rows and columns of entries that are not
  // live are cleared, which lets the scheduler use a row without masking it.
  always @(*) begin
    for (i = 0; i < DEPTH; i = i + 1) begin
      for (j = 0; j < DEPTH; j = j + 1) begin
        if (write_sel[i]) begin
          older_d[i*DEPTH+j] = age_live[j] && !write_sel[j];
        end else if (write_sel[j]) begin
          older_d[i*DEPTH+j] = 1'b0;
        end else begin
          older_d[i*DEPTH+j] = older_q[i*DEPTH+j] && age_live[i] && age_live[j];
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      older_q <= {(DEPTH * DEPTH) {1'b0}};
    end else begin
      older_q <= older_d;
    end
  end

  assign age_older = older_q;

endmodule
