// Bounded waits of the oldest promoted entries inside the scheduler
module pdc_sched_progress_chk #(
    parameter int RDQ_DEPTH = 48,
    parameter int WRQ_DEPTH = 32,
    parameter int COUNT_W   = 16
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           stall,
    input logic [            COUNT_W-1:0] col_bound,
    input logic [            COUNT_W-1:0] turn_bound,
    input logic [            COUNT_W-1:0] hit_bound,
    input logic                           wck_on,
    input logic                           mode_wr,
    input logic [          RDQ_DEPTH-1:0] rdq_vld,
    input logic [          RDQ_DEPTH-1:0] rdq_dep_clr,
    input logic [          RDQ_DEPTH-1:0] rdq_prom,
    input logic [RDQ_DEPTH*RDQ_DEPTH-1:0] rdq_older,
    input logic [          RDQ_DEPTH-1:0] rdq_hit,
    input logic [          WRQ_DEPTH-1:0] wrq_vld,
    input logic [          WRQ_DEPTH-1:0] wrq_dep_clr,
    input logic [          WRQ_DEPTH-1:0] wrq_prom,
    input logic [WRQ_DEPTH*WRQ_DEPTH-1:0] wrq_older,
    input logic [          WRQ_DEPTH-1:0] wrq_hit,
    input logic [          RDQ_DEPTH-1:0] sch_rd_issue,
    input logic [          WRQ_DEPTH-1:0] sch_wr_issue
);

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

  // Cycles that the first entry of the current direction has waited for its last column.
  // The count restarts when the entry goes, loses its place or the direction changes.
  logic [RDQ_DEPTH-1:0][COUNT_W-1:0] rd_col_q;
  logic [WRQ_DEPTH-1:0][COUNT_W-1:0] wr_col_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_col_q <= '0;
      wr_col_q <= '0;
    end else begin
      for (int r = 0; r < RDQ_DEPTH; r++) begin
        if (!rd_first[r] || mode_wr || sch_rd_issue[r] || stall) rd_col_q[r] <= '0;
        else if (rd_col_q[r] != '1) rd_col_q[r] <= rd_col_q[r] + 1'b1;
      end
      for (int w = 0; w < WRQ_DEPTH; w++) begin
        if (!wr_first[w] || !mode_wr || sch_wr_issue[w] || stall) wr_col_q[w] <= '0;
        else if (wr_col_q[w] != '1) wr_col_q[w] <= wr_col_q[w] + 1'b1;
      end
    end
  end

  // The same wait, counted only while the entry hits an open row and WCK runs.
  logic [RDQ_DEPTH-1:0][COUNT_W-1:0] rd_hit_q;
  logic [WRQ_DEPTH-1:0][COUNT_W-1:0] wr_hit_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_hit_q <= '0;
      wr_hit_q <= '0;
    end else begin
      for (int r = 0; r < RDQ_DEPTH; r++) begin
        if (!rd_first[r] || !rdq_hit[r] || !wck_on || mode_wr || sch_rd_issue[r] || stall) begin
          rd_hit_q[r] <= '0;
        end else if (rd_hit_q[r] != '1) begin
          rd_hit_q[r] <= rd_hit_q[r] + 1'b1;
        end
      end
      for (int w = 0; w < WRQ_DEPTH; w++) begin
        if (!wr_first[w] || !wrq_hit[w] || !wck_on || !mode_wr || sch_wr_issue[w] || stall) begin
          wr_hit_q[w] <= '0;
        end else if (wr_hit_q[w] != '1) begin
          wr_hit_q[w] <= wr_hit_q[w] + 1'b1;
        end
      end
    end
  end

  // Cycles that a promoted entry of the other direction has waited for the turn.
  logic [COUNT_W-1:0] turn_q;
  logic               other_ready;

  assign other_ready = mode_wr ? (rd_ready != '0) : (wr_ready != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) turn_q <= '0;
    else if (!other_ready || stall) turn_q <= '0;
    else if (turn_q != '1) turn_q <= turn_q + 1'b1;
  end

  logic ok_rd_col;
  logic ok_wr_col;
  logic ok_turn;
  logic ok_hit;

  always_comb begin
    ok_rd_col = 1'b1;
    for (int r = 0; r < RDQ_DEPTH; r++) begin
      if (rd_first[r] && !mode_wr && (rd_col_q[r] >= col_bound)) ok_rd_col = 1'b0;
    end
    ok_wr_col = 1'b1;
    for (int w = 0; w < WRQ_DEPTH; w++) begin
      if (wr_first[w] && mode_wr && (wr_col_q[w] >= col_bound)) ok_wr_col = 1'b0;
    end
    ok_turn = !other_ready || (turn_q < turn_bound);
    ok_hit = 1'b1;
    for (int r = 0; r < RDQ_DEPTH; r++) begin
      if (rd_hit_q[r] >= hit_bound) ok_hit = 1'b0;
    end
    for (int w = 0; w < WRQ_DEPTH; w++) begin
      if (wr_hit_q[w] >= hit_bound) ok_hit = 1'b0;
    end
  end

endmodule
