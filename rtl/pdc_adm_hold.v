`include "pdc_widths.vh"

// Holding register of one port and direction at admission, with request ages
module pdc_adm_hold #(
    parameter WIDTH = 36
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        hold_in_valid,
    output wire                        hold_in_ready,
    input  wire [WIDTH-1:0]            hold_in_data,
    input  wire [`PDC_ADMIT_AGE_W-1:0] hold_age_limit,
    input  wire                        hold_pop,
    output wire                        hold_valid,
    output wire [WIDTH-1:0]            hold_data,
    output wire [`PDC_AGE_W-1:0]       hold_age,
    output wire                        hold_aged
);

  `include "pdc_params.vh"

  localparam [PDC_AGE_W-1:0] AGE_MAX = {PDC_AGE_W{1'b1}};

  reg  [          1:0] hold_count_q;
  reg                  hold_ready_q;
  reg  [PDC_AGE_W-1:0] hold_wait_q;
  reg  [    WIDTH-1:0] hold_head_q;
  reg  [    WIDTH-1:0] hold_tail_q;
  reg  [PDC_AGE_W-1:0] hold_head_age_q;
  reg  [PDC_AGE_W-1:0] hold_tail_age_q;
  reg                  hold_aged_q;
  reg  [PDC_AGE_W-1:0] hold_head_age_next;
  wire                 hold_accept;
  wire [          1:0] hold_count_next;
  wire [          1:0] hold_count_left;
  wire [PDC_AGE_W-1:0] hold_in_age;
  wire [PDC_AGE_W-1:0] hold_wait_next;
  wire                 hold_aged_next;

  assign hold_accept     = hold_in_valid && hold_ready_q;
  assign hold_count_left = hold_count_q - {1'b0, hold_pop};
  assign hold_count_next = hold_count_left + {1'b0, hold_accept};
  assign hold_in_age     = age_next(hold_wait_q);
  assign hold_wait_next  = (hold_in_valid && !hold_ready_q) ? hold_in_age : {PDC_AGE_W{1'b0}};
  assign hold_aged_next  = (hold_count_next != 2'd0)
                        && (hold_head_age_next
                            >= {{(PDC_AGE_W - `PDC_ADMIT_AGE_W) {1'b0}}, hold_age_limit});

  // head age after this cycle
  always @(*) begin
    if (hold_pop && (hold_count_q == 2'd2)) begin
      hold_head_age_next = age_next(hold_tail_age_q);
    end else if (hold_accept && (hold_count_left == 2'd0)) begin
      hold_head_age_next = hold_in_age;
    end else begin
      hold_head_age_next = age_next(hold_head_age_q);
    end
  end

  // A second entry lets ready stay registered while the port sends a granule every cycle. Ages
  // count from the first cycle a request is presented, including cycles with ready low.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_count_q <= 2'd0;
      hold_ready_q <= 1'b0;
      hold_wait_q  <= {PDC_AGE_W{1'b0}};
      hold_aged_q  <= 1'b0;
    end else begin
      hold_count_q <= hold_count_next;
      hold_ready_q <= (hold_count_next != 2'd2);
      hold_wait_q  <= hold_wait_next;
      hold_aged_q  <= hold_aged_next;
    end
  end

  // Entries are not reset because they are read only while counted.
  always @(posedge clk) begin
    hold_head_age_q <= hold_head_age_next;
    hold_tail_age_q <= age_next(hold_tail_age_q);
    if (hold_pop && (hold_count_q == 2'd2)) begin
      hold_head_q <= hold_tail_q;
    end else if (hold_accept && (hold_count_left == 2'd0)) begin
      hold_head_q <= hold_in_data;
    end
    if (hold_accept && (hold_count_left == 2'd1)) begin
      hold_tail_q     <= hold_in_data;
      hold_tail_age_q <= hold_in_age;
    end
  end

  assign hold_in_ready = hold_ready_q;
  assign hold_valid    = (hold_count_q != 2'd0);
  assign hold_data     = hold_head_q;
  assign hold_age      = hold_head_age_q;
  assign hold_aged     = hold_aged_q;

  function automatic [PDC_AGE_W-1:0] age_next;
    input [PDC_AGE_W-1:0] age;
    begin
      age_next = (age == AGE_MAX) ? age : age + {{(PDC_AGE_W - 1) {1'b0}}, 1'b1};
    end
  endfunction

endmodule
