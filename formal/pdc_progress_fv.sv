// Formal wrapper of admission and the command queues, for promotion and the entries ahead
module pdc_progress_fv #(
    parameter int RDQ_DEPTH = 4,
    parameter int RDQ_CRIT  = 1,
    parameter int WRQ_DEPTH = 4,
    parameter int PORTS     = 2,
    parameter int ADDR_W    = 3
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    ch_init_done,
    input logic [             3:0] qos_over,
    input logic                    wbf_fwd_afull,
    input logic [       PORTS-1:0] rd_valid,
    input logic [ADDR_W*PORTS-1:0] rd_addr,
    input logic [     2*PORTS-1:0] rd_gmask,
    input logic [     2*PORTS-1:0] rd_urg,
    input logic [       PORTS-1:0] rd_disp,
    input logic [       PORTS-1:0] wr_valid,
    input logic [ADDR_W*PORTS-1:0] wr_addr,
    input logic [     2*PORTS-1:0] wr_gmask,
    input logic [     2*PORTS-1:0] wr_urg,
    input logic [     2*PORTS-1:0] wr_full,
    input logic [   RDQ_DEPTH-1:0] sch_rd_issue,
    input logic [   WRQ_DEPTH-1:0] sch_wr_issue,
    input logic                    sch_act_valid,
    input logic [             3:0] sch_act_bank,
    input logic [            17:0] sch_act_row,
    input logic                    sch_pre_valid,
    input logic [             3:0] sch_pre_bank,
    input logic                    sch_pre_all,
    input logic [   WRQ_DEPTH-1:0] wbf_free,
    input logic [            15:0] cap_in,
    input logic [            15:0] lead_in
);

  `include "pdc_params.vh"
  `include "pdc_regmap.vh"

  localparam int N = RDQ_DEPTH;
  localparam int M = WRQ_DEPTH;
  localparam int RI = (N > 1) ? $clog2(N) : 1;
  localparam int WI = (M > 1) ? $clog2(M) : 1;
  localparam int AGE_W = PDC_AGE_W;

  // CAP and LEAD are any constant pair, LEAD at most CAP.
  logic [PDC_CFG_W-1:0] cfg;
  logic [         15:0] cap_q;
  logic [         15:0] lead_q;

  always_comb begin
    cfg = '0;
    cfg[PDC_CFG_SCHED_AGE_CAP_MSB:PDC_CFG_SCHED_AGE_CAP_LSB] = cap_in;
    cfg[PDC_CFG_SCHED_AGE_LEAD_MSB:PDC_CFG_SCHED_AGE_LEAD_LSB] = lead_in;
  end

  `include "pdc_fv_queues.svh"

  // every request names at least one granule of its line
  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      assume (!rd_valid[p] || (rd_gmask[p*2+:2] != '0));
      assume (!wr_valid[p] || (wr_gmask[p*2+:2] != '0));
    end
  end

  always_ff @(posedge clk) begin
    cap_q  <= cap_in;
    lead_q <= lead_in;
  end

  always_comb begin
    assume (lead_in <= cap_in);
    if (!first_q) begin
      assume (cap_in == cap_q);
      assume (lead_in == lead_q);
    end
  end

  // scheduler and write buffer as the interface allows
  logic [M-1:0] free_due_q;

  always_ff @(posedge clk) begin
    if (!rst_n) free_due_q <= '0;
    else free_due_q <= (free_due_q & ~wbf_free) | sch_wr_issue;
  end

  always_comb begin
    assume ((sch_rd_issue & (sch_rd_issue - 1'b1)) == '0);
    assume ((sch_rd_issue & ~(rdq_vld & rdq_dep_clr)) == '0);
    assume ((sch_wr_issue & (sch_wr_issue - 1'b1)) == '0);
    assume ((sch_wr_issue & ~(wrq_vld & wrq_dep_clr)) == '0);
    assume ((wbf_free & ~free_due_q) == '0);
  end

  // Ghost ages. Each entry takes the age that admission gives it and counts every cycle after,
  // saturating like the queue's own count.
  logic [N-1:0][AGE_W-1:0] rd_age_q;
  logic [M-1:0][AGE_W-1:0] wr_age_q;

  function automatic logic [AGE_W-1:0] step(input logic [AGE_W-1:0] age);
    step = (age == '1) ? age : age + 1'b1;
  endfunction

  always_ff @(posedge clk) begin
    for (int r = 0; r < N; r++) begin
      if (adm_rd_valid_s2 && (adm_rd_idx_s2 == RI'(r))) rd_age_q[r] <= step(adm_rd_age_s2);
      else rd_age_q[r] <= step(rd_age_q[r]);
    end
    for (int w = 0; w < M; w++) begin
      if (adm_wr_valid_s2 && (adm_wr_idx_s2 == WI'(w))) wr_age_q[w] <= step(adm_wr_age_s2);
      else wr_age_q[w] <= step(wr_age_q[w]);
    end
  end

  logic [AGE_W-1:0] threshold;
  logic             warm_q;

  always_ff @(posedge clk) warm_q <= rst_n;

  assign threshold = cap_in - lead_in;

  // Every queued entry is promoted exactly from the cycle its age reaches CAP - LEAD, and no
  // more than the other three entries of its queue and the four of the other queue are ahead
  // of it.
  always_comb begin
    if (rst_n && !first_q) begin
      for (int r = 0; r < N; r++) begin
        if (rdq_vld[r]) begin
          assert (rdq_prom[r] == (rd_age_q[r] >= threshold));
          assert ($countones(rdq_older[r*N+:N] & rdq_vld) <= N - 1);
          assert ($countones(wrq_vld) <= M);
          assert (u_rd_queue.rdq_age_q[r*AGE_W+:AGE_W] == rd_age_q[r]);
        end
      end
      for (int w = 0; w < M; w++) begin
        if (wrq_vld[w]) begin
          assert (wrq_prom[w] == (wr_age_q[w] >= threshold));
          assert ($countones(wrq_older[w*M+:M] & wrq_vld) <= M - 1);
          assert ($countones(rdq_vld) <= N);
          assert (u_wr_queue.wrq_age_q[w*AGE_W+:AGE_W] == wr_age_q[w]);
        end
      end
      if (warm_q) begin
        assert (u_rd_queue.rdq_prom_thr_zero_q == (threshold == '0));
        assert (u_rd_queue.rdq_prom_thr_m1_q == threshold - 1'b1);
        assert (u_wr_queue.wrq_prom_thr_zero_q == (threshold == '0));
        assert (u_wr_queue.wrq_prom_thr_m1_q == threshold - 1'b1);
      end
    end
  end

`ifdef COVER
  // a read and a write entry promoted by their age, with a nonzero threshold
  always_comb begin
    if (rst_n && (threshold != '0)) begin
      cover (rdq_vld[0] && rdq_prom[0] && (rd_age_q[0] == threshold));
      cover (wrq_vld[0] && wrq_prom[0] && (wr_age_q[0] == threshold));
    end
  end
`endif

endmodule
