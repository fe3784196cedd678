// Holding register of one port and direction at admission, with request ages
module pdc_adm_hold #(
    parameter WIDTH = 36
) (
    clk,
    rst_n,
    hold_in_valid,
    hold_in_ready,
    hold_in_data,
    hold_age_limit,
    hold_pop,
    hold_valid,
    hold_data,
    hold_age,
    hold_aged
);

  `include "pdc_params.vh"

  localparam AGE_MAX = {PDC_AGE_W{1'b1}};

  input clk;
  input rst_n;
  input hold_in_valid;
  output hold_in_ready;
  input [WIDTH-1:0] hold_in_data;
  input [11:0] hold_age_limit;
  input hold_pop;
  output hold_valid;
  output [WIDTH-1:0] hold_data;
  output [PDC_AGE_W-1:0] hold_age;
  output hold_aged;

  reg  [          1:0] count_q;
  reg                  ready_q;
  reg  [PDC_AGE_W-1:0] wait_q;
  reg  [    WIDTH-1:0] head_q;
  reg  [    WIDTH-1:0] tail_q;
  reg  [PDC_AGE_W-1:0] head_age_q;
  reg  [PDC_AGE_W-1:0] tail_age_q;
  reg                  aged_q;
  reg  [PDC_AGE_W-1:0] head_age_d;
  wire                 accept;
  wire [          1:0] count_d;
  wire [          1:0] count_left;
  wire [PDC_AGE_W-1:0] in_age;
  wire [PDC_AGE_W-1:0] wait_d;
  wire                 aged_d;

  assign accept = hold_in_valid && ready_q;
  assign count_left = count_q - {1'b0, hold_pop};
  assign count_d = count_left + {1'b0, accept};
  assign in_age = age_next(wait_q);
  assign wait_d = (hold_in_valid && !ready_q) ? in_age : {PDC_AGE_W{1'b0}};
  assign aged_d = (count_d != 2'd0) && (head_age_d >= {{(PDC_AGE_W - 12) {1'b0}}, hold_age_limit});

  // head age after this cycle
  always @(*) begin
    if (hold_pop && (count_q == 2'd2)) begin
      head_age_d = age_next(tail_age_q);
    end else if (accept && (count_left == 2'd0)) begin
      head_age_d = in_age;
    end else begin
      head_age_d = age_next(head_age_q);
    end
  end

  // A second entry lets ready stay registered while the port sends a granule every cycle. Ages
  // count from the first cycle a request is presented, including cycles with ready low.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= 2'd0;
      ready_q <= 1'b0;
      wait_q  <= {PDC_AGE_W{1'b0}};
      aged_q  <= 1'b0;
    end else begin
      count_q <= count_d;
      ready_q <= (count_d != 2'd2);
      wait_q  <= wait_d;
      aged_q  <= aged_d;
    end
  end

  // Entries are not reset because they are read only while counted.
  always @(posedge clk) begin
    head_age_q <= head_age_d;
    tail_age_q <= age_next(tail_age_q);
    if (hold_pop && (count_q == 2'd2)) begin
      head_q <= tail_q;
    end else if (accept && (count_left == 2'd0)) begin
      head_q <= hold_in_data;
    end
    if (accept && (count_left == 2'd1)) begin
      tail_q     <= hold_in_data;
      tail_age_q <= in_age;
    end
  end

  assign hold_in_ready = ready_q;
  assign hold_valid    = (count_q != 2'd0);
  assign hold_data     = head_q;
  assign hold_age      = head_age_q;
  assign hold_aged     = aged_q;

  function automatic [PDC_AGE_W-1:0] age_next;
    input [PDC_AGE_W-1:0] age;
    begin
      age_next = (age == AGE_MAX) ? age : age + {{(PDC_AGE_W - 1) {1'b0}}, 1'b1};
    end
  endfunction

endmodule
