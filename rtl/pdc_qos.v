`include "pdc_widths.vh"

// Per-port token regulators shared by both channels. Each enabled port starts from a full
// budget of LIMIT tokens, gets RATE tokens back every 256 cycles and spends one per admitted
// access in either channel. A port with no tokens left is shown as over its budget.
module pdc_qos (
    input  wire                                  clk,
    input  wire                                  rst_n,
    input  wire [`PDC_CFG_W-1:0]                 cfg,

    // admitted accesses, channel c port p in bit c*PDC_NUM_PORTS+p
    input  wire [`PDC_NUM_CH*`PDC_NUM_PORTS-1:0] adm_rd_done,
    input  wire [`PDC_NUM_CH*`PDC_NUM_PORTS-1:0] adm_wr_done,
    output wire [`PDC_NUM_PORTS-1:0]             qos_over
);

  `include "pdc_params.vh"
  `include "pdc_regmap.vh"

  localparam integer NUM_PORTS = PDC_NUM_PORTS;
  localparam integer TOKEN_W = PDC_QOS_REG0_LIMIT_MSB - PDC_QOS_REG0_LIMIT_LSB + 1;
  localparam integer RATE_W = PDC_QOS_REG0_RATE_MSB - PDC_QOS_REG0_RATE_LSB + 1;

  // refill period of 256 cycles
  reg [7:0] qos_period_q;
  reg       qos_refill_q;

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
    for (p = 0; p < NUM_PORTS; p = p + 1) begin : g_port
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

      wire [TOKEN_W-1:0] qos_limit;
      wire [ RATE_W-1:0] qos_rate;
      wire               qos_enable;
      wire [        2:0] qos_taken;
      wire [TOKEN_W-1:0] qos_start;
      wire [  TOKEN_W:0] qos_filled;
      wire [TOKEN_W-1:0] qos_capped;
      wire               qos_spent;
      wire [TOKEN_W-1:0] qos_left;
      reg  [TOKEN_W-1:0] qos_tokens_q;
      reg                qos_enabled_q;
      reg                qos_over_q;

      assign qos_limit  = cfg[LIMIT_LSB+:TOKEN_W];
      assign qos_rate   = cfg[RATE_LSB+:RATE_W];
      assign qos_enable = cfg[EN_BIT];

      // one token per admitted granule, up to four a cycle
      assign qos_taken = {2'b00, adm_rd_done[p]} + {2'b00, adm_rd_done[NUM_PORTS+p]}
                       + {2'b00, adm_wr_done[p]} + {2'b00, adm_wr_done[NUM_PORTS+p]};

      // A regulator starts from a full budget in its first enabled cycle.
      assign qos_start  = qos_enabled_q ? qos_tokens_q : qos_limit;
      assign qos_filled = {1'b0, qos_start}
                        + (qos_refill_q ? {{(TOKEN_W + 1 - RATE_W) {1'b0}}, qos_rate}
                                        : {(TOKEN_W + 1) {1'b0}});
      assign qos_capped = (qos_filled > {1'b0, qos_limit}) ? qos_limit
                                                           : qos_filled[TOKEN_W-1:0];

      // The budget is spent exactly when the tokens do not exceed what was taken, which
      // is the compare the subtraction needs anyway, so qos_over_q skips a zero test.
      assign qos_spent = (qos_capped <= {{(TOKEN_W - 3) {1'b0}}, qos_taken});
      assign qos_left  = qos_spent ? {TOKEN_W{1'b0}}
                                   : qos_capped - {{(TOKEN_W - 3) {1'b0}}, qos_taken};

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          qos_tokens_q  <= {TOKEN_W{1'b0}};
          qos_enabled_q <= 1'b0;
          qos_over_q    <= 1'b0;
        end else begin
          qos_tokens_q  <= qos_enable ? qos_left : qos_limit;
          qos_enabled_q <= qos_enable;
          qos_over_q    <= qos_enable && qos_spent;
        end
      end

      assign qos_over[p] = qos_over_q;
    end
  endgenerate

endmodule
