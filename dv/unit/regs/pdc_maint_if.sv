// Signals of the sequencer bench
interface pdc_maint_if (
    input logic clk
);
  logic          rst_n;
  logic [1279:0] cfg;
  logic [ 351:0] tim;
  logic [  31:0] list_mem          [64];
  logic [   5:0] list_addr;
  logic [  31:0] list_data;
  logic          init_start;
  logic          retrain_req;
  logic          tim_load_init;
  logic          fc_active;
  logic          fc_list_start;
  logic [   1:0] fc_list_sel;
  logic          fc_list_done;
  logic          fc_list_err;
  logic [   1:0] gseq_req;
  logic [   1:0] gseq_stop;
  logic [   1:0] gseq_own;
  logic [   1:0] arb_gfree;
  logic [   1:0] ch_drained;
  logic [   1:0] gseq_cmd_valid;
  logic [   9:0] gseq_cmd_op;
  logic [   7:0] gseq_cmd_bank;
  logic [  35:0] gseq_cmd_arg;
  logic [   1:0] gseq_cmd_ready;
  logic [   1:0] pseq_req;
  logic [   1:0] pseq_gnt;
  logic [   1:0] pseq_cmd_valid;
  logic [   9:0] pseq_cmd_op;
  logic [   7:0] pseq_cmd_bank;
  logic [  35:0] pseq_cmd_arg;
  logic [   1:0] pseq_cmd_ready;
  logic [   1:0] ch_mrr_valid;
  logic [  15:0] ch_mrr_data;
  logic [   1:0] ch_mr4_valid;
  logic [   5:0] ch_mr4_code;
  logic [   1:0] dfi_init_start;
  logic [   1:0] dfi_frequency;
  logic          phy_init_busy;
  logic [   1:0] dfi_init_complete;
  logic [   1:0] dfi_ctrlupd_req;
  logic [   1:0] dfi_ctrlupd_ack;
  logic [   1:0] dfi_reset_n;
  logic [   1:0] ch_init_done;
  logic          list_busy;
  logic          ch_blocked;
  logic [   5:0] list_pc;
  logic [   3:0] list_err_code;
  logic [   1:0] mrr_valid;
  logic [  15:0] mrr_ma;
  logic [  15:0] mrr_data;
  logic          ev_list_done;
  logic          ev_list_err;
  logic          ev_phy_timeout;
  logic          ev_retrain_done;
  logic [   1:0] ev_osc_drift;

  // frequency change
  logic          freq_req;
  logic [   1:0] freq_target;
  logic [   7:0] ch_pwr_state;
  logic [   1:0] gseq_freq;
  logic          tim_load;
  logic [   1:0] tim_bank;
  logic [   1:0] cur_setpoint;
  logic          freq_busy;
  logic          fc_blocked;
  logic          ev_freq_done;
  logic          fc_ev_timeout;
  logic [   1:0] maint_own;
  logic [   1:0] fc_own;

  assign list_data = list_mem[list_addr];
endinterface
