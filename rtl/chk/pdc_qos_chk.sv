`include "pdc_widths.vh"

// Rules of pdc_qos
module pdc_qos_chk (
    input logic                      clk,
    input logic                      rst_n,
    input logic [`PDC_CFG_W-1:0]     cfg,
    input logic [`PDC_NUM_PORTS-1:0] qos_over
);

  `include "pdc_regmap.vh"

  logic [`PDC_NUM_PORTS-1:0] enabled;

  assign enabled = {
    cfg[PDC_CFG_QOS_REG3_EN_LSB],
    cfg[PDC_CFG_QOS_REG2_EN_LSB],
    cfg[PDC_CFG_QOS_REG1_EN_LSB],
    cfg[PDC_CFG_QOS_REG0_EN_LSB]
  };

  a_over_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> ((qos_over & ~$past(
      enabled
  )) == '0))
  else $error("disabled regulator demotes its port, over %b", qos_over);

endmodule

bind pdc_qos pdc_qos_chk u_chk (.*);
