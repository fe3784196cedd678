// Debt bounds and request rules of pdc_refresh
module pdc_refresh_chk (
  input logic               clk,
  input logic               rst_n,
  input logic               running,
  input logic signed [10:0] ref_debt,
  input logic [7:0]         cfg_postpone,
  input logic [7:0]         cfg_pullin,
  input logic               ref_pb_want,
  input logic               ref_ab_want,
  input logic               ref_pb_done,
  input logic               ref_ab_done
);

  // The floor allows one REFab below the pull-in credit.
  a_debt_high: assert property (@(posedge clk) disable iff (!rst_n)
    ref_debt <= $signed({3'd0, cfg_postpone}))
    else $error("refresh debt %0d above postpone", ref_debt);
  a_debt_low: assert property (@(posedge clk) disable iff (!rst_n)
    ref_debt >= -$signed({3'd0, cfg_pullin}) - 11'sd16)
    else $error("refresh debt %0d below pull-in", ref_debt);
  a_held: assert property (@(posedge clk) disable iff (!rst_n)
    !running |=> (ref_debt == 11'sd0))
    else $error("refresh debt moved while refresh is held");
  a_one_kind: assert property (@(posedge clk) disable iff (!rst_n)
    !(ref_pb_want && ref_ab_want))
    else $error("per-bank and all-bank refresh requested together");
  a_one_done: assert property (@(posedge clk) disable iff (!rst_n)
    !(ref_pb_done && ref_ab_done))
    else $error("REFpb and REFab in one cycle");

endmodule

bind pdc_refresh pdc_refresh_chk u_pdc_refresh_chk (
  .clk         (clk),
  .rst_n       (rst_n),
  .running     (ref_running),
  .ref_debt    (ref_debt),
  .cfg_postpone(cfg_postpone),
  .cfg_pullin  (cfg_pullin),
  .ref_pb_want (ref_pb_want),
  .ref_ab_want (ref_ab_want),
  .ref_pb_done (ref_pb_done),
  .ref_ab_done (ref_ab_done)
);
