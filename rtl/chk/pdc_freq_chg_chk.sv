`include "pdc_widths.vh"

// Ownership and handshake rules of pdc_freq_chg
module pdc_freq_chg_chk (
    input logic                             clk,
    input logic                             rst_n,
    input logic [`PDC_NUM_CH-1:0]           gseq_req,
    input logic [`PDC_NUM_CH-1:0]           gseq_own,
    input logic [`PDC_NUM_CH-1:0]           arb_gfree,
    input logic [`PDC_NUM_CH-1:0]           ch_drained,
    input logic [`PDC_NUM_CH-1:0]           gseq_cmd_valid,
    input logic [`PDC_NUM_CH*`PDC_OP_W-1:0] gseq_cmd_op,
    input logic [`PDC_NUM_CH-1:0]           gseq_cmd_ready,
    input logic [`PDC_NUM_CH-1:0]           dfi_init_start,
    input logic [`PDC_FREQ_W-1:0]           dfi_frequency,
    input logic                             tim_load,
    input logic                             list_start,
    input logic                             maint_busy,
    input logic                             freq_req,
    input logic [`PDC_FREQ_W-1:0]           freq_target,
    input logic                             ev_freq_err,
    input logic                             ev_freq_done
);

  a_cmd_owned :
  assert property (@(posedge clk) disable iff (!rst_n) |gseq_cmd_valid |-> &gseq_own)
  else $error("switch command on a channel that is not owned");

  a_own_both_free :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      gseq_own[0]
  ) |-> $past(
      (&arb_gfree) && (&ch_drained) && (&gseq_req)
  ))
  else $error("channels taken before both were free and drained");

  a_own_needs_req :
  assert property (@(posedge clk) disable iff (!rst_n) |gseq_own |-> &gseq_req)
  else $error("ownership without a request");

  a_no_start_with_list :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(gseq_req[0]) |-> !$past(maint_busy))
  else $error("switch started while a list sequence runs");

  a_load_owned :
  assert property (@(posedge clk) disable iff (!rst_n) tim_load |-> &gseq_own)
  else $error("timing load outside the switch");

  a_list_owned :
  assert property (@(posedge clk) disable iff (!rst_n) list_start |-> &gseq_own)
  else $error("MR list started without owning the channels");

  a_refuse_target3 :
  assert property (@(posedge clk) disable iff (!rst_n) freq_req && (freq_target == 2'd3) |=> ev_freq_err)
  else $error("FREQ_REQ to set point 3 not refused");

  a_done_released :
  assert property (@(posedge clk) disable iff (!rst_n) ev_freq_done |-> !(|gseq_own))
  else $error("FREQ_DONE while still owning the channels");

  genvar c;
  for (c = 0; c < 2; c++) begin : g_ch
    a_cmd_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
      gseq_cmd_valid[c] && !gseq_cmd_ready[c] |=>
        gseq_cmd_valid[c] && $stable(
        gseq_cmd_op[c*5+:5]
    ))
    else $error("switch command changed before its ready on channel %0d", c);

    a_init_freq_stable :
    assert property (@(posedge clk) disable iff (!rst_n) dfi_init_start[c] |-> $stable(
        dfi_frequency
    ))
    else $error("dfi_frequency changed during init_start on channel %0d", c);

    a_quiet_handshake :
    assert property (@(posedge clk) disable iff (!rst_n) dfi_init_start[c] |-> !gseq_cmd_valid[c])
    else $error("command during the frequency handshake on channel %0d", c);
  end

endmodule

bind pdc_freq_chg pdc_freq_chg_chk u_pdc_freq_chg_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .gseq_req      (gseq_req),
    .gseq_own      (gseq_own),
    .arb_gfree     (arb_gfree),
    .ch_drained    (ch_drained),
    .gseq_cmd_valid(gseq_cmd_valid),
    .gseq_cmd_op   (gseq_cmd_op),
    .gseq_cmd_ready(gseq_cmd_ready),
    .dfi_init_start(dfi_init_start),
    .dfi_frequency (dfi_frequency),
    .tim_load      (tim_load),
    .list_start    (list_start),
    .maint_busy    (maint_busy),
    .freq_req      (freq_req),
    .freq_target   (freq_target),
    .ev_freq_err   (ev_freq_err),
    .ev_freq_done  (ev_freq_done)
);
