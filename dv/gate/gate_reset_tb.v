`timescale 1ps / 1ps
`include "pdc_widths.vh"

// Reset of the synthesized pdc_top from unknown state. Every input is held at a known value,
// both resets are asserted for RESET_CYCLES and released, and every control output must be 0
// or 1 from the end of reset for CHECK_CYCLES after the release.
module gate_reset_tb;

  localparam integer RESET_CYCLES = 16;
  localparam integer CHECK_CYCLES = 200;

  reg clk = 1'b0;
  reg pclk = 1'b0;
  reg rst_n = 1'b1;
  reg presetn = 1'b1;

  always #1000 clk = ~clk;
  always #1650 pclk = ~pclk;

  // APB
  wire [`PDC_APB_DATA_W-1:0] prdata;
  wire pready;
  wire pslverr;

  // AXI
  wire [`PDC_NUM_PORTS-1:0] s_arready;
  wire [`PDC_NUM_PORTS*`PDC_AXI_ID_W-1:0] s_rid;
  wire [`PDC_NUM_PORTS*`PDC_AXI_DATA_W-1:0] s_rdata;
  wire [`PDC_NUM_PORTS*`PDC_AXI_RESP_W-1:0] s_rresp;
  wire [`PDC_NUM_PORTS-1:0] s_rlast;
  wire [`PDC_NUM_PORTS-1:0] s_rvalid;
  wire [`PDC_NUM_PORTS-1:0] s_awready;
  wire [`PDC_NUM_PORTS-1:0] s_wready;
  wire [`PDC_NUM_PORTS*`PDC_AXI_ID_W-1:0] s_bid;
  wire [`PDC_NUM_PORTS*`PDC_AXI_RESP_W-1:0] s_bresp;
  wire [`PDC_NUM_PORTS-1:0] s_bvalid;

  // DFI
  wire [`PDC_NUM_CH-1:0] dfi_cmd_valid_ph0;
  wire [`PDC_NUM_CH*`PDC_OP_W-1:0] dfi_cmd_op_ph0;
  wire [`PDC_NUM_CH*`PDC_BANK_W-1:0] dfi_cmd_bank_ph0;
  wire [`PDC_NUM_CH*`PDC_ROW_W-1:0] dfi_cmd_row_ph0;
  wire [`PDC_NUM_CH*`PDC_COL_W-1:0] dfi_cmd_col_ph0;
  wire [`PDC_NUM_CH-1:0] dfi_cmd_ap_ph0;
  wire [`PDC_NUM_CH-1:0] dfi_cmd_valid_ph1;
  wire [`PDC_NUM_CH*`PDC_OP_W-1:0] dfi_cmd_op_ph1;
  wire [`PDC_NUM_CH*`PDC_BANK_W-1:0] dfi_cmd_bank_ph1;
  wire [`PDC_NUM_CH*`PDC_ROW_W-1:0] dfi_cmd_row_ph1;
  wire [`PDC_NUM_CH*`PDC_COL_W-1:0] dfi_cmd_col_ph1;
  wire [`PDC_NUM_CH-1:0] dfi_cmd_ap_ph1;
  wire [`PDC_NUM_CH-1:0] dfi_wrdata_en_ph0;
  wire [`PDC_NUM_CH*`PDC_DFI_DATA_W-1:0] dfi_wrdata_ph0;
  wire [`PDC_NUM_CH*`PDC_DFI_MASK_W-1:0] dfi_wrdata_mask_ph0;
  wire [`PDC_NUM_CH-1:0] dfi_wrdata_en_ph1;
  wire [`PDC_NUM_CH*`PDC_DFI_DATA_W-1:0] dfi_wrdata_ph1;
  wire [`PDC_NUM_CH*`PDC_DFI_MASK_W-1:0] dfi_wrdata_mask_ph1;
  wire [`PDC_NUM_CH-1:0] dfi_rddata_en_ph0;
  wire [`PDC_NUM_CH-1:0] dfi_rddata_en_ph1;
  wire [`PDC_NUM_CH-1:0] dfi_phyupd_ack;
  wire [`PDC_NUM_CH-1:0] dfi_ctrlupd_req;
  wire [`PDC_NUM_CH-1:0] dfi_init_start;
  wire [`PDC_NUM_CH*`PDC_FREQ_W-1:0] dfi_frequency;
  wire [`PDC_NUM_CH-1:0] dfi_lp_req;
  wire [`PDC_NUM_CH*`PDC_LP_WAKEUP_W-1:0] dfi_lp_wakeup;
  wire [`PDC_NUM_CH-1:0] dfi_dram_clk_disable;
  wire [`PDC_NUM_CH-1:0] dfi_reset_n;
  wire irq;

  pdc_top dut (
      .clk(clk),
      .rst_n(rst_n),
      .pclk(pclk),
      .presetn(presetn),
      .psel(1'b0),
      .penable(1'b0),
      .pwrite(1'b0),
      .paddr({`PDC_APB_ADDR_W{1'b0}}),
      .pwdata({`PDC_APB_DATA_W{1'b0}}),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .s_arid({`PDC_NUM_PORTS * `PDC_AXI_ID_W{1'b0}}),
      .s_araddr({`PDC_NUM_PORTS * `PDC_AXI_ADDR_W{1'b0}}),
      .s_arlen({`PDC_NUM_PORTS * `PDC_AXI_LEN_W{1'b0}}),
      .s_arsize({`PDC_NUM_PORTS * `PDC_AXI_SIZE_W{1'b0}}),
      .s_arburst({`PDC_NUM_PORTS * `PDC_AXI_BURST_W{1'b0}}),
      .s_arlock({`PDC_NUM_PORTS{1'b0}}),
      .s_arqos({`PDC_NUM_PORTS * `PDC_AXI_QOS_W{1'b0}}),
      .s_arvalid({`PDC_NUM_PORTS{1'b0}}),
      .s_arready(s_arready),
      .s_rid(s_rid),
      .s_rdata(s_rdata),
      .s_rresp(s_rresp),
      .s_rlast(s_rlast),
      .s_rvalid(s_rvalid),
      .s_rready({`PDC_NUM_PORTS{1'b1}}),
      .s_awid({`PDC_NUM_PORTS * `PDC_AXI_ID_W{1'b0}}),
      .s_awaddr({`PDC_NUM_PORTS * `PDC_AXI_ADDR_W{1'b0}}),
      .s_awlen({`PDC_NUM_PORTS * `PDC_AXI_LEN_W{1'b0}}),
      .s_awsize({`PDC_NUM_PORTS * `PDC_AXI_SIZE_W{1'b0}}),
      .s_awburst({`PDC_NUM_PORTS * `PDC_AXI_BURST_W{1'b0}}),
      .s_awlock({`PDC_NUM_PORTS{1'b0}}),
      .s_awqos({`PDC_NUM_PORTS * `PDC_AXI_QOS_W{1'b0}}),
      .s_awvalid({`PDC_NUM_PORTS{1'b0}}),
      .s_awready(s_awready),
      .s_wdata({`PDC_NUM_PORTS * `PDC_AXI_DATA_W{1'b0}}),
      .s_wstrb({`PDC_NUM_PORTS * `PDC_AXI_STRB_W{1'b0}}),
      .s_wlast({`PDC_NUM_PORTS{1'b0}}),
      .s_wvalid({`PDC_NUM_PORTS{1'b0}}),
      .s_wready(s_wready),
      .s_bid(s_bid),
      .s_bresp(s_bresp),
      .s_bvalid(s_bvalid),
      .s_bready({`PDC_NUM_PORTS{1'b1}}),
      .dfi_cmd_valid_ph0(dfi_cmd_valid_ph0),
      .dfi_cmd_op_ph0(dfi_cmd_op_ph0),
      .dfi_cmd_bank_ph0(dfi_cmd_bank_ph0),
      .dfi_cmd_row_ph0(dfi_cmd_row_ph0),
      .dfi_cmd_col_ph0(dfi_cmd_col_ph0),
      .dfi_cmd_ap_ph0(dfi_cmd_ap_ph0),
      .dfi_cmd_valid_ph1(dfi_cmd_valid_ph1),
      .dfi_cmd_op_ph1(dfi_cmd_op_ph1),
      .dfi_cmd_bank_ph1(dfi_cmd_bank_ph1),
      .dfi_cmd_row_ph1(dfi_cmd_row_ph1),
      .dfi_cmd_col_ph1(dfi_cmd_col_ph1),
      .dfi_cmd_ap_ph1(dfi_cmd_ap_ph1),
      .dfi_wrdata_en_ph0(dfi_wrdata_en_ph0),
      .dfi_wrdata_ph0(dfi_wrdata_ph0),
      .dfi_wrdata_mask_ph0(dfi_wrdata_mask_ph0),
      .dfi_wrdata_en_ph1(dfi_wrdata_en_ph1),
      .dfi_wrdata_ph1(dfi_wrdata_ph1),
      .dfi_wrdata_mask_ph1(dfi_wrdata_mask_ph1),
      .dfi_rddata_en_ph0(dfi_rddata_en_ph0),
      .dfi_rddata_en_ph1(dfi_rddata_en_ph1),
      .dfi_rddata_valid_ph0({`PDC_NUM_CH{1'b0}}),
      .dfi_rddata_ph0({`PDC_NUM_CH * `PDC_DFI_DATA_W{1'b0}}),
      .dfi_rddata_valid_ph1({`PDC_NUM_CH{1'b0}}),
      .dfi_rddata_ph1({`PDC_NUM_CH * `PDC_DFI_DATA_W{1'b0}}),
      .dfi_phyupd_req({`PDC_NUM_CH{1'b0}}),
      .dfi_phyupd_ack(dfi_phyupd_ack),
      .dfi_ctrlupd_req(dfi_ctrlupd_req),
      .dfi_ctrlupd_ack({`PDC_NUM_CH{1'b0}}),
      .dfi_init_start(dfi_init_start),
      .dfi_frequency(dfi_frequency),
      .dfi_init_complete({`PDC_NUM_CH{1'b0}}),
      .dfi_lp_req(dfi_lp_req),
      .dfi_lp_wakeup(dfi_lp_wakeup),
      .dfi_lp_ack({`PDC_NUM_CH{1'b0}}),
      .dfi_dram_clk_disable(dfi_dram_clk_disable),
      .dfi_reset_n(dfi_reset_n),
      .irq(irq)
  );

  integer errors = 0;

  task check_known;
    input [8*24-1:0] when;
    begin
      check_one(when, "s_arready", ^s_arready);
      check_one(when, "s_rvalid", ^s_rvalid);
      check_one(when, "s_awready", ^s_awready);
      check_one(when, "s_wready", ^s_wready);
      check_one(when, "s_bvalid", ^s_bvalid);
      check_one(when, "dfi_cmd_valid_ph0", ^dfi_cmd_valid_ph0);
      check_one(when, "dfi_cmd_valid_ph1", ^dfi_cmd_valid_ph1);
      check_one(when, "dfi_wrdata_en_ph0", ^dfi_wrdata_en_ph0);
      check_one(when, "dfi_wrdata_en_ph1", ^dfi_wrdata_en_ph1);
      check_one(when, "dfi_rddata_en_ph0", ^dfi_rddata_en_ph0);
      check_one(when, "dfi_rddata_en_ph1", ^dfi_rddata_en_ph1);
      check_one(when, "dfi_phyupd_ack", ^dfi_phyupd_ack);
      check_one(when, "dfi_ctrlupd_req", ^dfi_ctrlupd_req);
      check_one(when, "dfi_init_start", ^dfi_init_start);
      check_one(when, "dfi_lp_req", ^dfi_lp_req);
      check_one(when, "dfi_dram_clk_disable", ^dfi_dram_clk_disable);
      check_one(when, "dfi_reset_n", ^dfi_reset_n);
      check_one(when, "irq", irq);
      check_one(when, "pready", pready);
    end
  endtask

  // The first 20 failures are printed.
  task check_one;
    input [8*24-1:0] when;
    input [8*24-1:0] name;
    input value;
    begin
      if (value !== 1'b0 && value !== 1'b1) begin
        errors = errors + 1;
        if (errors <= 20) begin
          $display("gate_reset: %0s unknown %0s at %0t ps", name, when, $time);
        end
      end
    end
  endtask

  initial begin
    #100;
    rst_n = 1'b0;
    presetn = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    #200;
    check_known("in reset");
    rst_n = 1'b1;
    presetn = 1'b1;
    repeat (CHECK_CYCLES) begin
      @(posedge clk);
      #200;
      check_known("after reset");
    end
    if (errors == 0) begin
      $display("GATE RESET PASSED, control outputs known for %0d cycles after reset",
               CHECK_CYCLES);
    end else begin
      $display("GATE RESET FAILED, %0d unknown samples", errors);
    end
    $finish;
  end

endmodule
