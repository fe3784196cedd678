// State rules of pdc_bank_timing
`include "pdc_widths.vh"

module pdc_bank_timing_chk (
  input logic                      clk,
  input logic                      rst_n,
  input logic                      device_reset,
  input logic [`PDC_NUM_BANKS-1:0] bt_open,
  input logic [1:0]                bt_pwr_state,
  input logic                      bt_wck_on,
  input logic [`PDC_NUM_BANKS-1:0] bt_rd_cnd,
  input logic [`PDC_NUM_BANKS-1:0] bt_wr_cnd,
  input logic [`PDC_NUM_BANKS-1:0] bt_act_cnd,
  input logic [`PDC_NUM_BANKS-1:0] bt_act_cnd_ph0,
  input logic [`PDC_NUM_BANKS-1:0] bt_rd_cnd_ph0,
  input logic [`PDC_NUM_BANKS-1:0] bt_pre_rdy,
  input logic [`PDC_NUM_BANKS-1:0] bt_pre_rdy_ph0,
  input logic [`PDC_NUM_BANKS-1:0] bt_rd_ph1,
  input logic [`PDC_NUM_BANKS-1:0] bt_rd_ph0,
  input logic [`PDC_NUM_BANKS-1:0] bt_act_ph1,
  input logic [`PDC_NUM_BANKS-1:0] bt_act_ph0
);

  // Readiness follows the bank state of the cycle before, which it is computed from together
  // with the loads of the same commands.
  logic [`PDC_NUM_BANKS-1:0] open_before;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_before <= '0;
    end else begin
      open_before <= bt_open;
    end
  end

  a_rd_open: assert property (@(posedge clk) disable iff (!rst_n)
    ((bt_rd_cnd | bt_wr_cnd | bt_rd_ph0 | bt_rd_ph1) & ~open_before) == '0)
    else $error("column readiness on a closed bank");
  a_act_closed: assert property (@(posedge clk) disable iff (!rst_n)
    ((bt_act_cnd | bt_act_ph0 | bt_act_ph1) & open_before) == '0)
    else $error("ACT readiness on an open bank");
  a_phase_order: assert property (@(posedge clk) disable iff (!rst_n)
    ((bt_rd_ph0 & ~bt_rd_ph1) == '0) && ((bt_act_ph0 & ~bt_act_ph1) == '0))
    else $error("ready in phase 0 but not in phase 1");
  a_phase_order_ahead: assert property (@(posedge clk) disable iff (!rst_n)
    ((bt_act_cnd_ph0 & ~bt_act_cnd) == '0) && ((bt_rd_cnd_ph0 & ~bt_rd_cnd) == '0) &&
    ((bt_pre_rdy_ph0 & ~bt_pre_rdy) == '0))
    else $error("ready ahead in phase 0 but not in phase 1");
  a_sleep_closed: assert property (@(posedge clk) disable iff (!rst_n)
    (bt_pwr_state != 2'd0) |-> ((bt_open == '0) && !bt_wck_on))
    else $error("bank open or WCK running outside the active state");
  a_reset_closed: assert property (@(posedge clk) disable iff (!rst_n)
    device_reset |=> ((bt_open == '0) && !bt_wck_on))
    else $error("bank open or WCK running after the reset pin went low");

endmodule

bind pdc_bank_timing pdc_bank_timing_chk u_pdc_bank_timing_chk (
  .clk         (clk),
  .rst_n       (rst_n),
  .device_reset(device_reset),
  .bt_open     (bt_open),
  .bt_pwr_state(bt_pwr_state),
  .bt_wck_on   (bt_wck_on),
  .bt_rd_cnd   (bt_rd_cnd),
  .bt_wr_cnd   (bt_wr_cnd),
  .bt_act_cnd  (bt_act_cnd),
  .bt_act_cnd_ph0(bt_act_cnd_ph0),
  .bt_rd_cnd_ph0(bt_rd_cnd_ph0),
  .bt_pre_rdy  (bt_pre_rdy),
  .bt_pre_rdy_ph0(bt_pre_rdy_ph0),
  .bt_rd_ph1   (bt_rd_ph1),
  .bt_rd_ph0   (bt_rd_ph0),
  .bt_act_ph1  (bt_act_ph1),
  .bt_act_ph0  (bt_act_ph0)
);
