// Ownership rules of pdc_chan_arb
module pdc_chan_arb_chk (
  input logic       clk,
  input logic       rst_n,
  input logic       ref_seq_ok,
  input logic       arb_ref_hurry,
  input logic       dfi_upd_req,
  input logic       arb_upd_gnt,
  input logic       pwr_req,
  input logic       arb_pwr_gnt,
  input logic       pwr_cmd_valid,
  input logic       pseq_req,
  input logic       pseq_gnt,
  input logic       pseq_cmd_valid,
  input logic       arb_mr4_read,
  input logic       gseq_req,
  input logic       gseq_own,
  input logic       gseq_cmd_valid,
  input logic       gseq_clk_chg,
  input logic       arb_gfree,
  input logic       seq_cmd_valid,
  input logic       own_traffic,
  input logic [2:0] arb_owner
);

  localparam logic [2:0] OWN_GLOBAL = 3'd4;
  localparam logic [2:0] OWN_CLOSE  = 3'd5;

  logic global_gnt;
  logic local_gnt;

  assign global_gnt = (arb_owner == OWN_GLOBAL);
  assign local_gnt  = arb_upd_gnt || arb_pwr_gnt || pseq_gnt;

  // one owner
  a_one_owner: assert property (@(posedge clk) disable iff (!rst_n)
    $onehot0({arb_upd_gnt, arb_pwr_gnt, pseq_gnt, global_gnt, own_traffic}))
    else $error("channel granted to more than one owner");

  // grants
  a_grant_needs_room: assert property (@(posedge clk) disable iff (!rst_n)
    $rose(local_gnt) |-> $past((ref_seq_ok || arb_mr4_read) && !gseq_req))
    else $error("sequence granted with no refresh room or with a global request pending");

  a_no_room_only_mr4: assert property (@(posedge clk) disable iff (!rst_n)
    $rose(local_gnt) && $past(!ref_seq_ok) |-> pseq_gnt)
    else $error("sequence other than an MR4 read granted with no refresh room");

  a_upd_kept: assert property (@(posedge clk) disable iff (!rst_n)
    arb_upd_gnt && dfi_upd_req |=> arb_upd_gnt)
    else $error("PHY update preempted");

  a_pseq_kept: assert property (@(posedge clk) disable iff (!rst_n)
    pseq_gnt && pseq_req |=> pseq_gnt)
    else $error("maintenance sequence preempted");

  a_pwr_kept: assert property (@(posedge clk) disable iff (!rst_n)
    arb_pwr_gnt && pwr_req && !gseq_own |=> arb_pwr_gnt)
    else $error("power sequence preempted");

  a_global_from_free: assert property (@(posedge clk) disable iff (!rst_n)
    $rose(gseq_own) |-> $past(arb_gfree))
    else $error("global sequence took the channel without arb_gfree");

  a_global_not_over_local: assert property (@(posedge clk) disable iff (!rst_n)
    gseq_own |-> !arb_upd_gnt && !pseq_gnt)
    else $error("global sequence owns the channel during a PHY update or maintenance");

  a_clk_chg_in_global: assert property (@(posedge clk) disable iff (!rst_n)
    gseq_clk_chg |-> global_gnt)
    else $error("clock change marked on a channel that the global sequence does not own");

  // refresh hurry
  a_hurry_for_waiting: assert property (@(posedge clk) disable iff (!rst_n)
    arb_ref_hurry |-> $past(!ref_seq_ok && !local_gnt && (dfi_upd_req || pseq_req || pwr_req)))
    else $error("refresh hurried with no channel request waiting for room");

  // sequencer port
  a_seq_from_owner: assert property (@(posedge clk) disable iff (!rst_n)
    seq_cmd_valid |-> (arb_pwr_gnt && pwr_cmd_valid) || (pseq_gnt && pseq_cmd_valid)
                      || (global_gnt && gseq_cmd_valid) || (arb_owner == OWN_CLOSE))
    else $error("sequencer command from a requester that does not own the channel");

  // early close for a global request
  a_close_for_global: assert property (@(posedge clk) disable iff (!rst_n)
    $rose(arb_owner == OWN_CLOSE) |-> $past(gseq_req && !ref_seq_ok))
    else $error("banks closed early without a global request waiting for refresh room");

endmodule

bind pdc_chan_arb pdc_chan_arb_chk u_pdc_chan_arb_chk (
  .clk           (clk),
  .rst_n         (rst_n),
  .ref_seq_ok    (ref_seq_ok),
  .arb_ref_hurry (arb_ref_hurry),
  .dfi_upd_req   (dfi_upd_req),
  .arb_upd_gnt   (arb_upd_gnt),
  .pwr_req       (pwr_req),
  .arb_pwr_gnt   (arb_pwr_gnt),
  .pwr_cmd_valid (pwr_cmd_valid),
  .pseq_req      (pseq_req),
  .pseq_gnt      (pseq_gnt),
  .pseq_cmd_valid(pseq_cmd_valid),
  .arb_mr4_read  (arb_mr4_read),
  .gseq_req      (gseq_req),
  .gseq_own      (gseq_own),
  .gseq_cmd_valid(gseq_cmd_valid),
  .gseq_clk_chg  (gseq_clk_chg),
  .arb_gfree     (arb_gfree),
  .seq_cmd_valid (seq_cmd_valid),
  .own_traffic   (own_traffic),
  .arb_owner     (arb_owner)
);
