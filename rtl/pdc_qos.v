// Per-port token regulators shared by both channels
module pdc_qos (
    clk,
    rst_n,
    cfg,
    adm_rd_done,
    adm_wr_done,
    qos_over
);

  `include "pdc_params.vh"
  `include "pdc_regmap.vh"

  localparam P = PDC_NUM_PORTS;

  input clk;
  input rst_n;
  input [PDC_CFG_W-1:0] cfg;

  // admitted granules, channel c port p in bit c*4+p
  input [PDC_NUM_CH*P-1:0] adm_rd_done;
  input [PDC_NUM_CH*P-1:0] adm_wr_done;
  output [P-1:0] qos_over;

  localparam TOKEN_W = PDC_QOS_REG0_LIMIT_MSB - PDC_QOS_REG0_LIMIT_LSB + 1;
  localparam RATE_W = PDC_QOS_REG0_RATE_MSB - PDC_QOS_REG0_RATE_LSB + 1;

  // refill period of 256 cycles
  reg  [7:0] qos_period_q;
  reg        qos_refill_q;

  // The refill strobe is decoded one count early and registered, so it is high exactly
  // while the period counter reads 8'hFF and no compare sits in front of the token adder.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qos_period_q <= 8'd0;
      qos_refill_q <= 1'b0;
    end else begin
      qos_period_q <= qos_period_q + 8'd1;
      qos_refill_q <= (qos_period_q == 8'hFE);
    end
  end

  // token regulators
  genvar p;
  generate
    for (p = 0; p < P; p = p + 1) begin : g_port
      localparam integer LIMIT_LSB = (p == 0) ? PDC_CFG_QOS_REG0_LIMIT_LSB :
                                     (p == 1) ? PDC_CFG_QOS_REG1_LIMIT_LSB :
                                     (p == 2) ? PDC_CFG_QOS_REG2_LIMIT_LSB :
                                                PDC_CFG_QOS_REG3_LIMIT_LSB;
      localparam integer RATE_LSB  = (p == 0) ? PDC_CFG_QOS_REG0_RATE_LSB :
                                     (p == 1) ? PDC_CFG_QOS_REG1_RATE_LSB :
                                     (p == 2) ? PDC_CFG_QOS_REG2_RATE_LSB :
                                                PDC_CFG_QOS_REG3_RATE_LSB;
      localparam integer EN_BIT    = (p == 0) ? PDC_CFG_QOS_REG0_EN_LSB :
                                     (p == 1) ? PDC_CFG_QOS_REG1_EN_LSB :
                                     (p == 2) ? PDC_CFG_QOS_REG2_EN_LSB :
                                                PDC_CFG_QOS_REG3_EN_LSB;

      wire [TOKEN_W-1:0] limit;
      wire [ RATE_W-1:0] rate;
      wire               enable;
      wire [        2:0] taken;
      wire [  TOKEN_W:0] filled;
      wire [TOKEN_W-1:0] capped;
      wire [TOKEN_W-1:0] left;
      wire               spent;
      wire [TOKEN_W-1:0] start;
      reg  [TOKEN_W-1:0] tokens_q;
      reg                enabled_q;
      reg                over_q;

      assign limit = cfg[LIMIT_LSB+:TOKEN_W];
      assign rate = cfg[RATE_LSB+:RATE_W];
      assign enable = cfg[EN_BIT];

      // one token per admitted granule, up to four a cycle
      assign taken = {2'b00, adm_rd_done[p]} + {2'b00, adm_rd_done[P+p]} +
                     {2'b00, adm_wr_done[p]} + {2'b00, adm_wr_done[P+p]};

      // A regulator starts from a full budget in its first enabled cycle.
      assign start = enabled_q ? tokens_q : limit;
      assign filled = {1'b0, start} + (qos_refill_q ? {{(TOKEN_W + 1 - RATE_W) {1'b0}}, rate} :
                                                      {(TOKEN_W + 1) {1'b0}});
      assign capped = (filled > {1'b0, limit}) ? limit : filled[TOKEN_W-1:0];

      // The budget is spent exactly when the tokens do not exceed what was taken, which
      // is the compare the subtraction needs anyway, so over_q skips a zero test.
      assign spent = (capped <= {{(TOKEN_W - 3) {1'b0}}, taken});
      assign left  = spent ? {TOKEN_W{1'b0}} : capped - {{(TOKEN_W - 3) {1'b0}}, taken};

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          tokens_q  <= {TOKEN_W{1'b0}};
          enabled_q <= 1'b0;
          over_q    <= 1'b0;
        end else begin
          tokens_q  <= enable ? left : limit;
          enabled_q <= enable;
          over_q    <= enable && spent;
        end
      end

      assign qos_over[p] = over_q;
    end
  endgenerate

endmodule
