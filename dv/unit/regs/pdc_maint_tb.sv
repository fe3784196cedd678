// Bench of pdc_maint and pdc_freq_chg with channel and PHY stand-ins
`timescale 1ps / 1ps
module pdc_maint_tb;
  import pdc_maint_pkg::*;

  logic clk = 1'b0;

  always #1067 clk = ~clk;

  pdc_maint_if vif (.clk(clk));

  wire [ 1:0] maint_gseq_req;
  wire [ 1:0] maint_gseq_stop;
  wire [ 1:0] maint_cmd_valid;
  wire [ 9:0] maint_cmd_op;
  wire [ 7:0] maint_cmd_bank;
  wire [35:0] maint_cmd_arg;
  wire [ 1:0] maint_init_start;
  wire [ 1:0] maint_frequency;
  wire        maint_ev_timeout;
  wire        fc_active;
  wire        fc_list_start;
  wire [ 1:0] fc_list_sel;
  wire        fc_list_done;
  wire        fc_list_err;
  wire [ 1:0] fc_gseq_req;
  wire [ 1:0] fc_gseq_stop;
  wire [ 1:0] fc_gseq_clk_chg;
  wire [ 1:0] fc_cmd_valid;
  wire [ 9:0] fc_cmd_op;
  wire [ 7:0] fc_cmd_bank;
  wire [35:0] fc_cmd_arg;
  wire [ 1:0] fc_init_start;
  wire [ 1:0] fc_frequency;

  pdc_maint u_maint (
      .clk              (clk),
      .rst_n            (vif.rst_n),
      .cfg              (vif.cfg),
      .tim              (vif.tim),
      .list_addr        (vif.list_addr),
      .list_data        (vif.list_data),
      .init_start       (vif.init_start),
      .retrain_req      (vif.retrain_req),
      .tim_load_init    (vif.tim_load_init),
      .fc_active        (fc_active),
      .fc_list_start    (fc_list_start),
      .fc_list_sel      (fc_list_sel),
      .fc_list_done     (fc_list_done),
      .fc_list_err      (fc_list_err),
      .gseq_req         (maint_gseq_req),
      .gseq_stop        (maint_gseq_stop),
      .gseq_own         (vif.maint_own),
      .arb_gfree        (vif.arb_gfree),
      .ch_drained       (vif.ch_drained),
      .gseq_cmd_valid   (maint_cmd_valid),
      .gseq_cmd_op      (maint_cmd_op),
      .gseq_cmd_bank    (maint_cmd_bank),
      .gseq_cmd_arg     (maint_cmd_arg),
      .gseq_cmd_ready   (vif.gseq_cmd_ready),
      .pseq_req         (vif.pseq_req),
      .pseq_gnt         (vif.pseq_gnt),
      .pseq_cmd_valid   (vif.pseq_cmd_valid),
      .pseq_cmd_op      (vif.pseq_cmd_op),
      .pseq_cmd_bank    (vif.pseq_cmd_bank),
      .pseq_cmd_arg     (vif.pseq_cmd_arg),
      .pseq_cmd_ready   (vif.pseq_cmd_ready),
      .ch_mrr_valid     (vif.ch_mrr_valid),
      .ch_mrr_data      (vif.ch_mrr_data),
      .ch_mr4_valid     (vif.ch_mr4_valid),
      .ch_mr4_code      (vif.ch_mr4_code),
      .dfi_init_start   (maint_init_start),
      .dfi_frequency    (maint_frequency),
      .phy_init_busy    (vif.phy_init_busy),
      .dfi_init_complete(vif.dfi_init_complete),
      .dfi_ctrlupd_req  (vif.dfi_ctrlupd_req),
      .dfi_ctrlupd_ack  (vif.dfi_ctrlupd_ack),
      .dfi_reset_n      (vif.dfi_reset_n),
      .ch_init_done     (vif.ch_init_done),
      .ch_run           (vif.ch_run),
      .list_busy        (vif.list_busy),
      .ch_blocked       (vif.ch_blocked),
      .list_pc          (vif.list_pc),
      .list_err_code    (vif.list_err_code),
      .mrr_valid        (vif.mrr_valid),
      .mrr_ma           (vif.mrr_ma),
      .mrr_data         (vif.mrr_data),
      .ev_list_done     (vif.ev_list_done),
      .ev_list_err      (vif.ev_list_err),
      .ev_phy_timeout   (maint_ev_timeout),
      .ev_mrr_timeout   (vif.ev_mrr_timeout),
      .ev_retrain_done  (vif.ev_retrain_done),
      .ev_osc_drift     (vif.ev_osc_drift)
  );

  pdc_freq_chg u_freq_chg (
      .clk              (clk),
      .rst_n            (vif.rst_n),
      .cfg              (vif.cfg),
      .freq_req         (vif.freq_req),
      .freq_target      (vif.freq_target),
      .maint_busy       (vif.list_busy),
      .ch_init_done     (vif.ch_run),
      .fc_active        (fc_active),
      .gseq_req         (fc_gseq_req),
      .gseq_freq        (vif.gseq_freq),
      .gseq_stop        (fc_gseq_stop),
      .gseq_clk_chg     (fc_gseq_clk_chg),
      .gseq_own         (vif.fc_own),
      .arb_gfree        (vif.arb_gfree),
      .ch_drained       (vif.ch_drained),
      .ch_pwr_state     (vif.ch_pwr_state),
      .gseq_cmd_valid   (fc_cmd_valid),
      .gseq_cmd_op      (fc_cmd_op),
      .gseq_cmd_bank    (fc_cmd_bank),
      .gseq_cmd_arg     (fc_cmd_arg),
      .gseq_cmd_ready   (vif.gseq_cmd_ready),
      .list_start       (fc_list_start),
      .list_sel         (fc_list_sel),
      .list_done        (fc_list_done),
      .list_err         (fc_list_err),
      .dfi_init_start   (fc_init_start),
      .dfi_frequency    (fc_frequency),
      .dfi_init_complete(vif.dfi_init_complete),
      .dfi_reset_n      (vif.dfi_reset_n),
      .tim_load         (vif.tim_load),
      .tim_bank         (vif.tim_bank),
      .cur_setpoint     (vif.cur_setpoint),
      .freq_busy        (vif.freq_busy),
      .ch_blocked       (vif.fc_blocked),
      .ev_freq_done     (vif.ev_freq_done),
      .ev_freq_err      (vif.ev_freq_err),
      .ev_phy_timeout   (vif.fc_ev_timeout)
  );

  // the two sequencers share the channel ports as in pdc_top
  assign vif.gseq_req       = maint_gseq_req | fc_gseq_req;
  assign vif.gseq_stop      = maint_gseq_stop | fc_gseq_stop;
  assign vif.gseq_own       = vif.maint_own | vif.fc_own;
  assign vif.gseq_cmd_valid = maint_cmd_valid | fc_cmd_valid;
  assign vif.dfi_init_start = maint_init_start | fc_init_start;
  assign vif.dfi_frequency  = vif.phy_init_busy ? maint_frequency : fc_frequency;
  assign vif.fc_active      = fc_active;
  assign vif.fc_list_start  = fc_list_start;
  assign vif.fc_list_sel    = fc_list_sel;
  assign vif.ev_phy_timeout = maint_ev_timeout || vif.fc_ev_timeout;

  genvar gc;
  for (gc = 0; gc < 2; gc++) begin : g_mux
    assign vif.gseq_cmd_op[gc*5+:5] = fc_cmd_valid[gc] ? fc_cmd_op[gc*5+:5] : maint_cmd_op[gc*5+:5];
    assign vif.gseq_cmd_bank[gc*4 +: 4]  = fc_cmd_valid[gc] ? fc_cmd_bank[gc*4 +: 4] : maint_cmd_bank[gc*4 +: 4];
    assign vif.gseq_cmd_arg[gc*18 +: 18] = fc_cmd_valid[gc] ? fc_cmd_arg[gc*18 +: 18] : maint_cmd_arg[gc*18 +: 18];
  end

  initial begin
    $assertoff;
    #10000;
    $asserton;
  end

  initial begin
    maint_test test;
    string name;
    int seed;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", name)) name = "maint_list";
    void'($urandom(seed));
    test = new(vif, name);
    test.run();
    $finish;
  end

  initial begin
    #2000000000;
    $display("TEST FAILED: time limit");
    $finish;
  end

endmodule
