// Access timing and interrupt rules of pdc_regs
`include "pdc_widths.vh"

module pdc_regs_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        reg_req,
    input logic        reg_write,
    input logic [11:0] reg_addr,
    input logic        reg_ack,
    input logic [31:0] reg_rdata,
    input logic [`PDC_NUM_CH*`PDC_DROP_CNT_W-1:0] sched_drop,
    input logic [13:0] int_status,
    input logic [13:0] int_enable,
    input logic [13:0] int_event,
    input logic        irq,
    input logic        ref_write_refused,
    input logic [63:0] ref_words,
    input logic        load_pending,
    input logic [ 1:0] ch_idle
);

  a_ack_after_two :
  assert property (@(posedge clk) disable iff (!rst_n) reg_req |-> ##2 reg_ack)
  else $error("register access not answered two cycles later");

  a_ack_needs_req :
  assert property (@(posedge clk) disable iff (!rst_n) reg_ack |-> $past(reg_req, 2))
  else $error("register answer without a request");

  `include "pdc_regmap.vh"

  a_drop_read :
  assert property (@(posedge clk) disable iff (!rst_n)
                   reg_req && !reg_write && reg_addr == PDC_REG_SCHED_DROP
                   |-> ##2 reg_rdata == $past(sched_drop, 2))
  else $error("SCHED_DROP does not read the drop counts of its request cycle");

  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(int_status & int_enable))
  else $error("irq does not follow INT_STATUS and INT_ENABLE");

  a_event_kept :
  assert property (@(posedge clk) disable iff (!rst_n) |int_event |=> ((int_status & $past(
      int_event
  )) == $past(
      int_event
  )))
  else $error("interrupt event lost");

  a_refused_write_kept :
  assert property (@(posedge clk) disable iff (!rst_n) ref_write_refused |=> $stable(ref_words))
  else $error("refused refresh setting written");

  a_load_waits_idle :
  assert property (@(posedge clk) disable iff (!rst_n) load_pending && !(&ch_idle) |=> load_pending)
  else $error("TIMING_LOAD done while a channel is busy");

endmodule

bind pdc_regs pdc_regs_chk u_pdc_regs_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .reg_req     (reg_req),
    .reg_write   (reg_write),
    .reg_addr    (reg_addr),
    .reg_ack     (reg_ack),
    .reg_rdata   (reg_rdata),
    .sched_drop  (sched_drop),
    .int_status  (int_status),
    .int_enable  (int_enable),
    .int_event   (int_event_all),
    .irq         (irq),
    .ref_write_refused(ref_write_refused),
    .ref_words   (cfg_q[PDC_CFG_REF_CTRL_EN_LSB+:64]),
    .load_pending(load_pending),
    .ch_idle     (ch_idle)
);
