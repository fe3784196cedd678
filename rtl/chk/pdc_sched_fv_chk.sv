// Progress of the command queues: the cap on every entry and the lead of the oldest promoted one
module pdc_sched_fv_chk #(
    parameter int RDQ_DEPTH = 48,
    parameter int WRQ_DEPTH = 32,
    parameter int COUNT_W   = 16
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           stall,
    input logic [            COUNT_W-1:0] bound,
    input logic [            COUNT_W-1:0] lead,
    input logic [          RDQ_DEPTH-1:0] rdq_vld,
    input logic [          RDQ_DEPTH-1:0] rdq_dep_clr,
    input logic [          RDQ_DEPTH-1:0] rdq_prom,
    input logic [RDQ_DEPTH*RDQ_DEPTH-1:0] rdq_older,
    input logic [          WRQ_DEPTH-1:0] wrq_vld,
    input logic [          WRQ_DEPTH-1:0] wrq_dep_clr,
    input logic [          WRQ_DEPTH-1:0] wrq_prom,
    input logic [WRQ_DEPTH*WRQ_DEPTH-1:0] wrq_older,
    input logic [          RDQ_DEPTH-1:0] sch_rd_issue,
    input logic [          WRQ_DEPTH-1:0] sch_wr_issue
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

  // oldest promoted entry of each queue that is free to go
  logic [RDQ_DEPTH-1:0] rd_ready;
  logic [WRQ_DEPTH-1:0] wr_ready;
  logic [RDQ_DEPTH-1:0] rd_first;
  logic [WRQ_DEPTH-1:0] wr_first;

  always_comb begin
    rd_ready = rdq_vld & rdq_dep_clr & rdq_prom;
    wr_ready = wrq_vld & wrq_dep_clr & wrq_prom;
    for (int r = 0; r < RDQ_DEPTH; r++) begin
      rd_first[r] = rd_ready[r] && ((rd_ready & rdq_older[r*RDQ_DEPTH+:RDQ_DEPTH]) == '0);
    end
    for (int w = 0; w < WRQ_DEPTH; w++) begin
      wr_first[w] = wr_ready[w] && ((wr_ready & wrq_older[w*WRQ_DEPTH+:WRQ_DEPTH]) == '0);
    end
  end

  // Cycles that each entry has spent as the first of its queue without its column command.
  logic [RDQ_DEPTH-1:0][COUNT_W-1:0] rd_lead_q;
  logic [WRQ_DEPTH-1:0][COUNT_W-1:0] wr_lead_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_lead_q <= '0;
      wr_lead_q <= '0;
    end else begin
      for (int r = 0; r < RDQ_DEPTH; r++) begin
        if (!rd_first[r] || sch_rd_issue[r] || stall) rd_lead_q[r] <= '0;
        else if (rd_lead_q[r] != '1) rd_lead_q[r] <= rd_lead_q[r] + 1'b1;
      end
      for (int w = 0; w < WRQ_DEPTH; w++) begin
        if (!wr_first[w] || sch_wr_issue[w] || stall) wr_lead_q[w] <= '0;
        else if (wr_lead_q[w] != '1) wr_lead_q[w] <= wr_lead_q[w] + 1'b1;
      end
    end
  end

  logic ok_rd_wait;
  logic ok_wr_wait;
  logic ok_rd_lead;
  logic ok_wr_lead;

  always_comb begin
    ok_rd_wait = 1'b1;
    ok_rd_lead = 1'b1;
    for (int r = 0; r < RDQ_DEPTH; r++) begin
      if (rdq_vld[r] && (rd_wait_q[r] >= bound)) ok_rd_wait = 1'b0;
      if (rd_first[r] && (rd_lead_q[r] >= lead)) ok_rd_lead = 1'b0;
    end
    ok_wr_wait = 1'b1;
    ok_wr_lead = 1'b1;
    for (int w = 0; w < WRQ_DEPTH; w++) begin
      if (wrq_vld[w] && (wr_wait_q[w] >= bound)) ok_wr_wait = 1'b0;
      if (wr_first[w] && (wr_lead_q[w] >= lead)) ok_wr_lead = 1'b0;
    end
  end

`ifndef FORMAL
  a_fv_rd_wait :
  assert property (@(posedge clk) disable iff (!rst_n) ok_rd_wait)
  else $error("a queued read waited %0d cycles for its RD", bound);

  a_fv_wr_wait :
  assert property (@(posedge clk) disable iff (!rst_n) ok_wr_wait)
  else $error("a queued write waited %0d cycles for its WR", bound);

  a_fv_rd_lead :
  assert property (@(posedge clk) disable iff (!rst_n) ok_rd_lead)
  else $error("the oldest promoted read waited %0d cycles for its RD", lead);

  a_fv_wr_lead :
  assert property (@(posedge clk) disable iff (!rst_n) ok_wr_lead)
  else $error("the oldest promoted write waited %0d cycles for its WR", lead);
`endif

endmodule

// The oldest promoted entry must go within LEAD, because its age was at least CAP - LEAD when
// it was promoted and it must not pass CAP.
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
    .lead        (cfg[PDC_CFG_SCHED_AGE_LEAD_MSB:PDC_CFG_SCHED_AGE_LEAD_LSB]),
    .rdq_vld     (rdq_vld),
    .rdq_dep_clr (rdq_dep_clr),
    .rdq_prom    (rdq_prom),
    .rdq_older   (rdq_older),
    .wrq_vld     (wrq_vld),
    .wrq_dep_clr (wrq_dep_clr),
    .wrq_prom    (wrq_prom),
    .wrq_older   (wrq_older),
    .sch_rd_issue(sch_rd_issue),
    .sch_wr_issue(sch_wr_issue)
);
`endif
