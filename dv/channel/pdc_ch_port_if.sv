// Port side, sequence ports and state of one pdc_channel
interface pdc_ch_port_if (
  input logic clk
);

  // controller reset, driven by the testbench
  logic           rst_n;

  // read requests
  logic [3:0]     ch_rd_valid;
  logic [3:0]     ch_rd_ready;
  logic [15:0]    ch_rd_bank;
  logic [71:0]    ch_rd_row;
  logic [19:0]    ch_rd_line;
  logic [7:0]     ch_rd_gmask;
  logic [39:0]    ch_rd_slot;
  logic [7:0]     ch_rd_urg;
  logic [3:0]     ch_rd_disp;

  // write requests
  logic [3:0]     ch_wr_valid;
  logic [3:0]     ch_wr_ready;
  logic [15:0]    ch_wr_bank;
  logic [71:0]    ch_wr_row;
  logic [19:0]    ch_wr_line;
  logic [7:0]     ch_wr_gmask;
  logic [2047:0]  ch_wr_data;
  logic [255:0]   ch_wr_strb;
  logic [7:0]     ch_wr_urg;
  logic [3:0]     ch_wr_done;
  logic [3:0]     ch_rd_done;

  // read data
  logic           ch_rdata_valid;
  logic [1:0]     ch_rdata_port;
  logic [4:0]     ch_rdata_slot;
  logic [255:0]   ch_rdata_data;
  logic           ch_fwd_valid;
  logic [3:0]     ch_fwd_ready;
  logic [1:0]     ch_fwd_port;
  logic [4:0]     ch_fwd_slot;
  logic [255:0]   ch_fwd_data;

  // channel state
  logic [3:0]     qos_over;
  logic           ch_init_done;
  logic           ch_idle;
  logic [3:0]     ch_pwr_state;
  logic [11:0]    ch_wake_lat;
  logic           ch_ref_overflow;
  logic           ch_mr4_alarm;
  logic           ch_deep_sleep_req;
  logic           ch_sr_req;

  // global sequence
  logic           gseq_req;
  logic           gseq_freq;
  logic           arb_gfree;
  logic           gseq_own;
  logic           gseq_cmd_valid;
  logic [4:0]     gseq_cmd_op;
  logic [3:0]     gseq_cmd_bank;
  logic [17:0]    gseq_cmd_arg;
  logic           gseq_cmd_ready;
  logic           gseq_stop;
  logic           ch_drained;

  // periodic maintenance
  logic           pseq_req;
  logic           pseq_gnt;
  logic           pseq_cmd_valid;
  logic [4:0]     pseq_cmd_op;
  logic [3:0]     pseq_cmd_bank;
  logic [17:0]    pseq_cmd_arg;
  logic           pseq_cmd_ready;

  // mode-register reads
  logic           ch_mrr_valid;
  logic [7:0]     ch_mrr_data;
  logic           ch_mr4_valid;
  logic [2:0]     ch_mr4_code;

endinterface
