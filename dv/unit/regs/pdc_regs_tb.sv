// Bench of pdc_apb_cdc and pdc_regs with unrelated clocks
`timescale 1ps / 1ps
module pdc_regs_tb;
  import pdc_regs_pkg::*;

  logic pclk = 1'b0;
  logic clk = 1'b0;

  // pclk near 100 MHz, clk at 468.75 MHz
  always #4987 pclk = ~pclk;
  always #1067 clk = ~clk;

  pdc_regs_if vif (
      .pclk(pclk),
      .clk (clk)
  );

  wire        ctrl_rst_n;
  wire        apb_rst_n;
  wire        reg_req;
  wire        reg_write;
  wire [11:0] reg_addr;
  wire [31:0] reg_wdata;
  wire        reg_ack;
  wire [31:0] reg_rdata;

  pdc_rst_sync u_ctrl_rst_sync (
      .clk      (clk),
      .rst_n_in (vif.rst_n),
      .rst_n_out(ctrl_rst_n)
  );

  pdc_rst_sync u_apb_rst_sync (
      .clk      (pclk),
      .rst_n_in (vif.presetn),
      .rst_n_out(apb_rst_n)
  );

  pdc_apb_cdc u_apb_cdc (
      .pclk     (pclk),
      .presetn  (apb_rst_n),
      .clk      (clk),
      .rst_n    (ctrl_rst_n),
      .psel     (vif.psel),
      .penable  (vif.penable),
      .pwrite   (vif.pwrite),
      .paddr    (vif.paddr),
      .pwdata   (vif.pwdata),
      .prdata   (vif.prdata),
      .pready   (vif.pready),
      .pslverr  (vif.pslverr),
      .reg_req  (reg_req),
      .reg_write(reg_write),
      .reg_addr (reg_addr),
      .reg_wdata(reg_wdata),
      .reg_ack  (reg_ack),
      .reg_rdata(reg_rdata)
  );

  pdc_regs u_regs (
      .clk             (clk),
      .rst_n           (ctrl_rst_n),
      .reg_req         (reg_req),
      .reg_write       (reg_write),
      .reg_addr        (reg_addr),
      .reg_wdata       (reg_wdata),
      .reg_ack         (reg_ack),
      .reg_rdata       (reg_rdata),
      .cfg             (vif.cfg),
      .tim             (vif.tim),
      .list_addr       (vif.list_addr),
      .list_data       (vif.list_data),
      .ctrl_init_start (vif.ctrl_init_start),
      .ctrl_freq_req   (vif.ctrl_freq_req),
      .ctrl_freq_target(vif.ctrl_freq_target),
      .ctrl_retrain_req(vif.ctrl_retrain_req),
      .ctrl_deep_sleep (vif.ctrl_deep_sleep),
      .ctrl_sr_req     (vif.ctrl_sr_req),
      .maint_tim_load  (vif.maint_tim_load),
      .fc_tim_load     (vif.fc_tim_load),
      .fc_tim_bank     (vif.fc_tim_bank),
      .ch_idle         (vif.ch_idle),
      .ch_init_done    (vif.ch_init_done),
      .cur_setpoint    (vif.cur_setpoint),
      .list_busy       (vif.list_busy),
      .freq_busy       (vif.freq_busy),
      .ch_blocked      (vif.ch_blocked),
      .ch_pwr_state    (vif.ch_pwr_state),
      .list_pc         (vif.list_pc),
      .list_err_code   (vif.list_err_code),
      .int_event       (vif.int_event),
      .irq             (vif.irq),
      .mrr_valid       (vif.mrr_valid),
      .mrr_ma          (vif.mrr_ma),
      .mrr_data        (vif.mrr_data)
  );

  // crossing still busy, seen by the APB reset test
  assign vif.xfer_busy = u_apb_cdc.xfer_req_p || u_apb_cdc.xfer_ack_p;

  // Checks start once the first reset has reached every flop through the synchronizers.
  bit checks_on = 1'b0;

  initial begin
    $assertoff;
    #20000;
    checks_on = 1'b1;
    $asserton;
  end

  // PREADY and PSLVERR stay low through an APB reset
  always @(posedge pclk) begin
    if (checks_on && !vif.presetn && (vif.pready || vif.pslverr)) begin
      $display("TEST FAILED: pready or pslverr high during presetn");
      $finish;
    end
  end

  initial begin
    regs_test test;
    string name;
    int seed;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", name)) name = "regs_random";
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
