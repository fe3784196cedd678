// Signals around pdc_power, pdc_chan_arb and the PHY update part of pdc_dfi_if
interface pdc_power_tb_if (
  input logic clk
);

  logic          rst_n;
  logic [1279:0] cfg;
  logic [351:0]  tim;
  logic          init_done;
  logic          dram_reset_n;

  // scheduler and admission stand-in
  logic          sched_idle;
  logic          adm_pending;
  logic [5:0]    rdq_count;
  logic [5:0]    wrq_count;
  logic          ref_due;
  logic          ref_seq_ok;
  logic          pipe_busy;
  logic          seq_valid;
  logic [4:0]    seq_op;
  logic [17:0]   seq_arg;
  logic [17:0]   seq_arg_q;
  logic          seq_ready;
  logic          seq_phase = 1'b0;
  logic          seq_later = 1'b0;
  logic          late_valid = 1'b0;
  logic          late_phase = 1'b0;
  logic          refpb_sent;
  logic          own_traffic;
  logic          own_refresh;

  // requesters
  logic          sr_req;
  logic          deep_req;
  logic          pseq_req;
  logic          pseq_gnt;
  logic          pseq_valid;
  logic [4:0]    pseq_op;
  logic [17:0]   pseq_arg;
  logic          pseq_ready;
  logic          gseq_req;
  logic          gseq_freq;
  logic          gseq_stop;
  logic          gseq_own;
  logic          gfree;
  logic          drained;
  logic          gseq_valid;
  logic [4:0]    gseq_op;
  logic          gseq_ready;

  // power and PHY
  logic [3:0]    pwr_state;
  logic [11:0]   wake_lat;
  logic          pwr_timeout;
  logic          upd_timeout;
  logic          lp_req;
  logic [3:0]    lp_wakeup;
  logic          lp_ack;
  logic          clk_disable;
  logic          phyupd_req;
  logic          phyupd_ack;
  logic          pwr_gnt;

  // the issue stage registers the port's argument every cycle
  always_ff @(posedge clk) seq_arg_q <= seq_arg;

endinterface
