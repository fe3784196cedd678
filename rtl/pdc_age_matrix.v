`include "pdc_widths.vh"

// Age matrix of a command queue, bit i*DEPTH+j set when entry j is older than entry i
module pdc_age_matrix #(
    parameter DEPTH = 48
) (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire                         age_write,
    input  wire [`PDC_IDX_W(DEPTH)-1:0] age_write_idx,
    input  wire [DEPTH-1:0]             age_live,
    output wire [DEPTH*DEPTH-1:0]       age_older
);

  reg  [DEPTH*DEPTH-1:0] age_older_q;
  reg  [DEPTH*DEPTH-1:0] age_older_next;
  wire [      DEPTH-1:0] age_write_sel;

  integer                   i;
  integer                   j;

  assign age_write_sel = {{(DEPTH - 1) {1'b0}}, age_write} << age_write_idx;

  // A new entry is younger than every live entry. Rows and columns of entries that are not
  // live are cleared, which lets the scheduler use a row without masking it.
  always @(*) begin
    for (i = 0; i < DEPTH; i = i + 1) begin
      for (j = 0; j < DEPTH; j = j + 1) begin
        if (age_write_sel[i]) begin
          age_older_next[i*DEPTH+j] = age_live[j] && !age_write_sel[j];
        end else if (age_write_sel[j]) begin
          age_older_next[i*DEPTH+j] = 1'b0;
        end else begin
          age_older_next[i*DEPTH+j] = age_older_q[i*DEPTH+j] && age_live[i] && age_live[j];
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_older_q <= {(DEPTH * DEPTH) {1'b0}};
    end else begin
      age_older_q <= age_older_next;
    end
  end

  assign age_older = age_older_q;

endmodule
