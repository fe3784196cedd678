// Signals of the register block bench
interface pdc_regs_if (
    input logic pclk,
    input logic clk
);
  logic          presetn;
  logic          rst_n;

  // APB
  logic          psel;
  logic          penable;
  logic          pwrite;
  logic [  11:0] paddr;
  logic [  31:0] pwdata;
  logic [  31:0] prdata;
  logic          pready;
  logic          pslverr;
  logic          xfer_busy;

  // controller side of pdc_regs
  logic [1279:0] cfg;
  logic [ 351:0] tim;
  logic [   5:0] list_addr;
  logic [  31:0] list_data;
  logic          ctrl_init_start;
  logic          ctrl_freq_req;
  logic [   1:0] ctrl_freq_target;
  logic          ctrl_retrain_req;
  logic          ctrl_deep_sleep;
  logic          ctrl_sr_req;
  logic          maint_tim_load;
  logic          fc_tim_load;
  logic [   1:0] fc_tim_bank;
  logic [   1:0] ch_idle;
  logic [   1:0] ch_init_done;
  logic [   1:0] cur_setpoint;
  logic          list_busy;
  logic          freq_busy;
  logic          ch_blocked;
  logic [   7:0] ch_pwr_state;
  logic [   5:0] list_pc;
  logic [   3:0] list_err_code;
  logic [  12:0] int_event;
  logic          irq;
  logic [   1:0] mrr_valid;
  logic [  15:0] mrr_ma;
  logic [  15:0] mrr_data;
endinterface
