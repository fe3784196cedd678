// Progress of the command queues: every queued entry sends its column command in time
module pdc_sched_fv_chk #(
    parameter int RDQ_DEPTH = 48,
    parameter int WRQ_DEPTH = 32,
    parameter int COUNT_W   = 16
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 stall,
    input logic [  COUNT_W-1:0] bound,
    input logic [RDQ_DEPTH-1:0] rdq_vld,
    input logic [WRQ_DEPTH-1:0] wrq_vld,
    input logic [RDQ_DEPTH-1:0] sch_rd_issue,
    input logic [WRQ_DEPTH-1:0] sch_wr_issue
);

  // Each entry counts the cycles from its write into the queue to its RD or WR. A cycle in
  // which the channel does not own its traffic (a sequence, a PHY update) restarts the count.
  logic [RDQ_DEPTH-1:0][COUNT_W-1:0] rd_wait_q;
  logic [WRQ_DEPTH-1:0][COUNT_W-1:0] wr_wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_wait_q <= '0;
      wr_wait_q <= '0;
    end else begin
      for (int r = 0; r < RDQ_DEPTH; r++) begin
        if (!rdq_vld[r] || sch_rd_issue[r] || stall) rd_wait_q[r] <= '0;
        else if (rd_wait_q[r] != '1) rd_wait_q[r] <= rd_wait_q[r] + 1'b1;
      end
      for (int w = 0; w < WRQ_DEPTH; w++) begin
        if (!wrq_vld[w] || sch_wr_issue[w] || stall) wr_wait_q[w] <= '0;
        else if (wr_wait_q[w] != '1) wr_wait_q[w] <= wr_wait_q[w] + 1'b1;
      end
    end
  end

  logic ok_rd_wait;
  logic ok_wr_wait;

  always_comb begin
    ok_rd_wait = 1'b1;
    for (int r = 0; r < RDQ_DEPTH; r++) begin
      if (rdq_vld[r] && (rd_wait_q[r] >= bound)) ok_rd_wait = 1'b0;
    end
    ok_wr_wait = 1'b1;
    for (int w = 0; w < WRQ_DEPTH; w++) begin
      if (wrq_vld[w] && (wr_wait_q[w] >= bound)) ok_wr_wait = 1'b0;
    end
  end

`ifndef FORMAL
  a_fv_rd_wait :
  assert property (@(posedge clk) disable iff (!rst_n) ok_rd_wait)
  else $error("a queued read waited %0d cycles for its RD", bound);

  a_fv_wr_wait :
  assert property (@(posedge clk) disable iff (!rst_n) ok_wr_wait)
  else $error("a queued write waited %0d cycles for its WR", bound);
`endif

endmodule

`ifndef FORMAL
bind pdc_channel pdc_sched_fv_chk #(
    .RDQ_DEPTH(RDQ_DEPTH),
    .WRQ_DEPTH(WRQ_DEPTH),
    .COUNT_W  (16)
) u_sched_fv_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .stall       (!own_traffic || seq_cmd_valid || !ch_init_done),
    .bound       (cfg[PDC_CFG_SCHED_AGE_CAP_MSB:PDC_CFG_SCHED_AGE_CAP_LSB]),
    .rdq_vld     (rdq_vld),
    .wrq_vld     (wrq_vld),
    .sch_rd_issue(sch_rd_issue),
    .sch_wr_issue(sch_wr_issue)
);
`endif
