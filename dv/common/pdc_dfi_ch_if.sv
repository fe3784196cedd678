// PHY bundle of one channel
interface pdc_dfi_ch_if (
  input logic clk
);

  // command
  logic         dfi_cmd_valid_ph0;
  logic [4:0]   dfi_cmd_op_ph0;
  logic [3:0]   dfi_cmd_bank_ph0;
  logic [17:0]  dfi_cmd_row_ph0;
  logic [5:0]   dfi_cmd_col_ph0;
  logic         dfi_cmd_ap_ph0;
  logic         dfi_cmd_valid_ph1;
  logic [4:0]   dfi_cmd_op_ph1;
  logic [3:0]   dfi_cmd_bank_ph1;
  logic [17:0]  dfi_cmd_row_ph1;
  logic [5:0]   dfi_cmd_col_ph1;
  logic         dfi_cmd_ap_ph1;

  // write data
  logic         dfi_wrdata_en_ph0;
  logic [127:0] dfi_wrdata_ph0;
  logic [15:0]  dfi_wrdata_mask_ph0;
  logic         dfi_wrdata_en_ph1;
  logic [127:0] dfi_wrdata_ph1;
  logic [15:0]  dfi_wrdata_mask_ph1;

  // read data
  logic         dfi_rddata_en_ph0;
  logic         dfi_rddata_en_ph1;
  logic         dfi_rddata_valid_ph0;
  logic [127:0] dfi_rddata_ph0;
  logic         dfi_rddata_valid_ph1;
  logic [127:0] dfi_rddata_ph1;

  // handshakes
  logic         dfi_phyupd_req;
  logic         dfi_phyupd_ack;
  logic         dfi_ctrlupd_req;
  logic         dfi_ctrlupd_ack;
  logic         dfi_init_start;
  logic [1:0]   dfi_frequency;
  logic         dfi_init_complete;
  logic         dfi_lp_req;
  logic [3:0]   dfi_lp_wakeup;
  logic         dfi_lp_ack;
  logic         dfi_dram_clk_disable;
  logic         dfi_reset_n;

  // Controller cycle count shared by the models and the scoreboards of a bench. Everything is
  // sampled on the falling edge, where the registered outputs of the controller are stable.
  longint cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

endinterface
