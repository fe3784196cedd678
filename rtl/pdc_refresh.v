// Refresh debt and refresh requests of one channel
//
// The debt counts per-bank refreshes owed. It gains one every TREFIPB nCK, scaled by the
// REF_RATE entry of the last MR4 code, and loses one per REFpb and a round per REFab seen on
// the command bus, whoever sent it. Requests go to the scheduler with the round-robin target
// bank and an urgency, and the debt is carried while the device refreshes itself.
module pdc_refresh (
  input  wire               clk,
  input  wire               rst_n,
  input  wire [1279:0]      cfg,
  input  wire [351:0]       tim,
  input  wire               ch_init_done,
  input  wire [1:0]         pwr_state,

  // temperature
  input  wire               ch_mr4_valid,
  input  wire [2:0]         ch_mr4_code,

  // refreshes on the command bus
  input  wire               ref_pb_done,
  input  wire [3:0]         ref_pb_bank,
  input  wire               ref_ab_done,

  // requests to the pick
  output reg                ref_pb_want,
  output reg                ref_ab_want,
  output reg  [3:0]         ref_bank,
  output reg                ref_pair,
  output reg                ref_urgent,
  output reg                ref_positive,

  // status
  output reg                ref_seq_ok,
  output reg                ref_due,
  output reg                ref_overflow,
  output reg                mr4_alarm,
  output reg  signed [10:0] ref_debt
);

`include "pdc_regmap.vh"

  localparam [1:0] ST_SR = 2'd2;
  localparam [1:0] ST_DS = 2'd3;

  wire        cfg_en       = cfg[PDC_CFG_REF_CTRL_EN_LSB];
  wire        cfg_pb_en    = cfg[PDC_CFG_REF_CTRL_PB_EN_LSB];
  wire        cfg_pair     = cfg[PDC_CFG_REF_CTRL_PAIR_LSB];
  wire [7:0]  cfg_postpone = cfg[PDC_CFG_REF_CTRL_POSTPONE_MSB:PDC_CFG_REF_CTRL_POSTPONE_LSB];
  wire [7:0]  cfg_pullin   = cfg[PDC_CFG_REF_CTRL_PULLIN_MSB:PDC_CFG_REF_CTRL_PULLIN_LSB];
  wire [7:0]  cfg_ab_thr   = cfg[PDC_CFG_REF_CTRL_AB_THRESH_MSB:PDC_CFG_REF_CTRL_AB_THRESH_LSB];
  wire [7:0]  cfg_urgent   = cfg[PDC_CFG_REF_CTRL2_URGENT_MSB:PDC_CFG_REF_CTRL2_URGENT_LSB];
  wire [2:0]  cfg_alarm    = cfg[PDC_CFG_REF_CTRL2_ALARM_CODE_MSB:PDC_CFG_REF_CTRL2_ALARM_CODE_LSB];
  wire [7:0]  cfg_seq_debt = cfg[PDC_CFG_REF_CTRL2_SEQ_DEBT_MSB:PDC_CFG_REF_CTRL2_SEQ_DEBT_LSB];
  wire [31:0] cfg_rate     = cfg[PDC_CFG_REF_RATE_TABLE_MSB:PDC_CFG_REF_RATE_TABLE_LSB];
  wire [15:0] t_refipb     = tim[PDC_TV_TREFIPB_MSB:PDC_TV_TREFIPB_LSB];

  wire running = cfg_en && ch_init_done;

  // interval for the last MR4 code
  reg  [2:0]  code;
  reg  [18:0] interval;
  wire [3:0]  rate = cfg_rate[{code, 2'b00} +: 4];
  wire        unused_rate = rate[2];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      code      <= 3'd0;
      mr4_alarm <= 1'b0;
      interval  <= 19'd0;
    end else begin
      if (ch_mr4_valid) begin
        code <= ch_mr4_code;
      end
      mr4_alarm <= ch_mr4_valid && (ch_mr4_code > cfg_alarm);
      interval  <= rate[3] ? ({3'd0, t_refipb} << rate[1:0]) : ({3'd0, t_refipb} >> rate[1:0]);
    end
  end

  // interval clock, 2 nCK a cycle, stopped while the device refreshes itself
  reg  [18:0] remain;
  wire        counting = running && (pwr_state != ST_SR) && (pwr_state != ST_DS);
  wire        tick = counting && (remain <= 19'd2);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      remain <= 19'd0;
    end else if (!running) begin
      remain <= interval;
    end else if (counting) begin
      remain <= tick ? remain + interval - 19'd2 : remain - 19'd2;
    end
  end

  // debt
  wire signed [10:0] round     = cfg_pair ? 11'sd8 : 11'sd16;
  wire signed [10:0] postpone  = $signed({3'd0, cfg_postpone});
  wire signed [10:0] pullin    = -$signed({3'd0, cfg_pullin});
  wire signed [10:0] urgent    = $signed({3'd0, cfg_urgent});
  wire signed [10:0] ab_thr    = $signed({3'd0, cfg_ab_thr});
  wire signed [10:0] seq_debt  = $signed({3'd0, cfg_seq_debt});
  wire signed [10:0] paid      = (ref_ab_done ? round : 11'sd0) + (ref_pb_done ? 11'sd1 : 11'sd0);
  wire signed [10:0] debt_sum  = ref_debt + (tick ? 11'sd1 : 11'sd0) - paid;
  wire               overflow  = debt_sum > postpone;
  wire signed [10:0] debt_nxt  = overflow ? postpone : debt_sum;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_debt     <= 11'sd0;
      ref_overflow <= 1'b0;
    end else if (!running) begin
      ref_debt     <= 11'sd0;
      ref_overflow <= 1'b0;
    end else begin
      ref_debt     <= debt_nxt;
      ref_overflow <= overflow;
    end
  end

  // round-robin target
  reg [3:0] target;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      target <= 4'd0;
    end else if (!running) begin
      target <= 4'd0;
    end else if (ref_pb_done && (ref_pb_bank == target)) begin
      target <= cfg_pair ? {1'b0, target[2:0] + 3'd1} : target + 4'd1;
    end
  end

  // requests
  wire ab_thr_hit = (cfg_ab_thr != 8'd0) && (ref_debt >= ab_thr);
  wire ab_mode    = !cfg_pb_en || ab_thr_hit;
  wire active     = (pwr_state == 2'd0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_pb_want  <= 1'b0;
      ref_ab_want  <= 1'b0;
      ref_bank     <= 4'd0;
      ref_pair     <= 1'b0;
      ref_urgent   <= 1'b0;
      ref_positive <= 1'b0;
      ref_seq_ok   <= 1'b1;
      ref_due      <= 1'b0;
    end else begin
      ref_pb_want  <= running && active && !ab_mode && (ref_debt - 11'sd1 >= pullin) &&
                      !ref_pb_done;
      ref_ab_want  <= running && active && ab_mode && !ref_ab_done &&
                      ((ref_debt - round >= pullin) || ab_thr_hit || (ref_debt >= urgent));
      ref_bank     <= (ref_pb_done && (ref_pb_bank == target)) ?
                      (cfg_pair ? {1'b0, target[2:0] + 3'd1} : target + 4'd1) : target;
      ref_pair     <= cfg_pair;
      ref_urgent   <= running && ((ref_debt >= urgent) || ab_thr_hit);
      ref_positive <= ref_debt > 11'sd0;
      ref_seq_ok   <= !running || (ref_debt + seq_debt <= postpone);
      ref_due      <= running && (ref_debt >= urgent);
    end
  end

endmodule
