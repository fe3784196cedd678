`include "pdc_widths.vh"

// Ownership and handshake rules of pdc_maint
module pdc_maint_chk (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               lst_own,
    input logic [                        1:0] lst_mode,
    input logic [                        3:0] lst_state,
    input logic [                        3:0] lst_err_code,
    input logic                               ev_phy_timeout,
    input logic                               fc_list_start,
    input logic [            `PDC_NUM_CH-1:0] arb_gfree,
    input logic [            `PDC_NUM_CH-1:0] ch_drained,
    input logic [            `PDC_NUM_CH-1:0] gseq_req,
    input logic [            `PDC_NUM_CH-1:0] gseq_own,
    input logic [            `PDC_NUM_CH-1:0] gseq_cmd_valid,
    input logic [  `PDC_NUM_CH*`PDC_OP_W-1:0] gseq_cmd_op,
    input logic [`PDC_NUM_CH*`PDC_BANK_W-1:0] gseq_cmd_bank,
    input logic [ `PDC_NUM_CH*`PDC_ROW_W-1:0] gseq_cmd_arg,
    input logic [            `PDC_NUM_CH-1:0] gseq_cmd_ready,
    input logic [            `PDC_NUM_CH-1:0] pseq_req,
    input logic [            `PDC_NUM_CH-1:0] pseq_gnt,
    input logic [            `PDC_NUM_CH-1:0] pseq_cmd_valid,
    input logic [  `PDC_NUM_CH*`PDC_OP_W-1:0] pseq_cmd_op,
    input logic [ `PDC_NUM_CH*`PDC_ROW_W-1:0] pseq_cmd_arg,
    input logic [            `PDC_NUM_CH-1:0] pseq_cmd_ready,
    input logic [            `PDC_NUM_CH-1:0] dfi_init_start,
    input logic [            `PDC_NUM_CH-1:0] dfi_init_complete,
    input logic [            `PDC_NUM_CH-1:0] dfi_ctrlupd_req,
    input logic [            `PDC_NUM_CH-1:0] dfi_ctrlupd_ack,
    input logic [            `PDC_FREQ_W-1:0] dfi_frequency,
    input logic                               fc_active
);

  localparam logic [1:0] MODE_SP = 2'd2;
  localparam logic [3:0] LST_IDLE = 4'd0;
  localparam logic [3:0] LST_ERR = 4'd11;
  localparam logic [3:0] ERR_TIMEOUT = 4'd3;

  // the list issues only on channels that it or the frequency change owns
  a_cmd_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
    |gseq_cmd_valid |-> lst_own || (lst_mode == MODE_SP))
  else $error("list command on a channel that is not owned");

  a_own_both_free :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      lst_own
  ) |-> $past(
      (&arb_gfree) && (&ch_drained) && (&gseq_req)
  ))
  else $error("channels taken before both were free and drained");

  a_own_needs_req :
  assert property (@(posedge clk) disable iff (!rst_n) |gseq_own |-> &gseq_req)
  else $error("ownership without a request");

  a_no_start_with_fc :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(gseq_req[0]) |-> !$past(fc_active))
  else $error("list sequence started while a frequency change is active");

  a_sp_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) fc_list_start |-> lst_state == LST_IDLE)
  else $error("MR list requested while the engine is busy");

  // every list handshake timeout, a set point's MR list included
  a_list_timeout_event :
  assert property (@(posedge clk) disable iff (!rst_n)
    (lst_state == LST_ERR) && (lst_err_code == ERR_TIMEOUT) |=> ev_phy_timeout)
  else $error("list handshake timeout without PHY_TIMEOUT");

  a_timeout_event_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
    ev_phy_timeout |-> $past((lst_state == LST_ERR) && (lst_err_code == ERR_TIMEOUT)))
  else $error("PHY_TIMEOUT from the list without a handshake timeout");

  genvar c;
  for (c = 0; c < 2; c++) begin : g_ch
    a_gcmd_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
      gseq_cmd_valid[c] && !gseq_cmd_ready[c] |=>
        gseq_cmd_valid[c] && $stable(
        {gseq_cmd_op[c*5+:5], gseq_cmd_bank[c*4+:4], gseq_cmd_arg[c*18+:18]}
    ))
    else $error("list command changed before its ready on channel %0d", c);

    a_pcmd_granted :
    assert property (@(posedge clk) disable iff (!rst_n)
      pseq_cmd_valid[c] |-> pseq_req[c] && pseq_gnt[c])
    else $error("periodic command without a grant on channel %0d", c);

    a_pcmd_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
      pseq_cmd_valid[c] && !pseq_cmd_ready[c] |=>
        pseq_cmd_valid[c] && $stable(
        {pseq_cmd_op[c*5+:5], pseq_cmd_arg[c*18+:18]}
    ))
    else $error("periodic command changed before its ready on channel %0d", c);

    a_init_freq_stable :
    assert property (@(posedge clk) disable iff (!rst_n) dfi_init_start[c] |-> $stable(
        dfi_frequency
    ))
    else $error("dfi_frequency changed during init_start on channel %0d", c);

    a_upd_rise :
    assert property (@(posedge clk) disable iff (!rst_n) $rose(
        dfi_ctrlupd_req[c]
    ) |-> !$past(
        dfi_ctrlupd_ack[c]
    ))
    else $error("ctrlupd_req raised before the last ack fell on channel %0d", c);

    a_init_rise :
    assert property (@(posedge clk) disable iff (!rst_n) $rose(
        dfi_init_start[c]
    ) |-> $past(
        lst_own || (lst_mode == MODE_SP)
    ))
    else $error("init_start raised without owning the channel %0d", c);

    // a PHY handshake never runs with a command waiting
    a_quiet_handshake :
    assert property (@(posedge clk) disable iff (!rst_n)
      (dfi_init_start[c] || dfi_ctrlupd_req[c]) |-> !gseq_cmd_valid[c])
    else $error("command during a PHY handshake on channel %0d", c);

    c_init_done :
    cover property (@(posedge clk) disable iff (!rst_n) $fell(
        dfi_init_start[c]
    ) && dfi_init_complete[c]);
  end

endmodule

bind pdc_maint pdc_maint_chk u_pdc_maint_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .lst_own          (lst_own),
    .lst_mode         (lst_mode),
    .lst_state        (lst_state),
    .lst_err_code     (lst_err_code),
    .ev_phy_timeout   (ev_phy_timeout),
    .fc_list_start    (fc_list_start),
    .arb_gfree        (arb_gfree),
    .ch_drained       (ch_drained),
    .gseq_req         (gseq_req),
    .gseq_own         (gseq_own),
    .gseq_cmd_valid   (gseq_cmd_valid),
    .gseq_cmd_op      (gseq_cmd_op),
    .gseq_cmd_bank    (gseq_cmd_bank),
    .gseq_cmd_arg     (gseq_cmd_arg),
    .gseq_cmd_ready   (gseq_cmd_ready),
    .pseq_req         (pseq_req),
    .pseq_gnt         (pseq_gnt),
    .pseq_cmd_valid   (pseq_cmd_valid),
    .pseq_cmd_op      (pseq_cmd_op),
    .pseq_cmd_arg     (pseq_cmd_arg),
    .pseq_cmd_ready   (pseq_cmd_ready),
    .dfi_init_start   (dfi_init_start),
    .dfi_init_complete(dfi_init_complete),
    .dfi_ctrlupd_req  (dfi_ctrlupd_req),
    .dfi_ctrlupd_ack  (dfi_ctrlupd_ack),
    .dfi_frequency    (dfi_frequency),
    .fc_active        (fc_active)
);
