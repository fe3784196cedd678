// Formal wrapper of admission and the command queues, with ghost admission order
module pdc_queues_fv #(
    parameter int RDQ_DEPTH = 4,
    parameter int RDQ_CRIT  = 1,
    parameter int WRQ_DEPTH = 4,
    parameter int PORTS     = 2
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 ch_init_done,
    input logic [          3:0] qos_over,
    input logic                 wbf_fwd_afull,
    input logic [    PORTS-1:0] rd_valid,
    input logic [  3*PORTS-1:0] rd_addr,
    input logic [  2*PORTS-1:0] rd_gmask,
    input logic [  2*PORTS-1:0] rd_urg,
    input logic [    PORTS-1:0] rd_disp,
    input logic [    PORTS-1:0] wr_valid,
    input logic [  3*PORTS-1:0] wr_addr,
    input logic [  2*PORTS-1:0] wr_gmask,
    input logic [  2*PORTS-1:0] wr_urg,
    input logic [  2*PORTS-1:0] wr_full,
    input logic [RDQ_DEPTH-1:0] sch_rd_issue,
    input logic [WRQ_DEPTH-1:0] sch_wr_issue,
    input logic                 sch_act_valid,
    input logic [          3:0] sch_act_bank,
    input logic [         17:0] sch_act_row,
    input logic                 sch_pre_valid,
    input logic [          3:0] sch_pre_bank,
    input logic                 sch_pre_all,
    input logic [WRQ_DEPTH-1:0] wbf_free
);

`include "pdc_params.vh"
`include "pdc_regmap.vh"

  localparam int N = RDQ_DEPTH;
  localparam int M = WRQ_DEPTH;
  localparam int RI = (N > 1) ? $clog2(N) : 1;
  localparam int WI = (M > 1) ? $clog2(M) : 1;
  // One address bit each in bank, row and line, so that every field of the compare decides a
  // collision somewhere, and a granule mask of one or both granules of the line.
  localparam int ADDR_W = 3;

  logic [PDC_CFG_W-1:0] cfg;

  assign cfg = '0;

`include "pdc_fv_queues.svh"

  // dependency state inside the queues
  logic [  N-1:0] rd_dep_vld;
  logic [N*WI-1:0] rd_dep_idx;
  logic [M*N-1:0] wr_dep_rd;
  logic [  M-1:0] wr_dep_vld;
  logic [M*WI-1:0] wr_dep_idx;

  assign rd_dep_vld = u_rd_queue.rdq_dep_vld_q;
  assign rd_dep_idx = u_rd_queue.rdq_dep_idx_q;
  assign wr_dep_rd  = u_wr_queue.wrq_dep_rd_q;
  assign wr_dep_vld = u_wr_queue.wrq_dep_wr_vld_q;
  assign wr_dep_idx = u_wr_queue.wrq_dep_wr_idx_q;

  // ghost admission state
  pdc_queues_fv_chk #(
      .RDQ_DEPTH(N),
      .WRQ_DEPTH(M)
  ) u_chk (
      .clk              (clk),
      .rst_n            (rst_n),
      .rdq_alloc_idx    (rdq_alloc_idx),
      .adm_rd_take_s0   (adm_rd_take_s0),
      .wrq_alloc_idx    (wrq_alloc_idx),
      .adm_wr_take_s0   (adm_wr_take_s0),
      .adm_rd_valid_s1  (adm_rd_valid_s1),
      .adm_rd_bank_s1   (adm_rd_bank_s1),
      .adm_rd_row_s1    (adm_rd_row_s1),
      .adm_rd_line_s1   (adm_rd_line_s1),
      .adm_rd_gmask_s1  (adm_rd_gmask_s1),
      .adm_wr_valid_s1  (adm_wr_valid_s1),
      .adm_wr_bank_s1   (adm_wr_bank_s1),
      .adm_wr_row_s1    (adm_wr_row_s1),
      .adm_wr_line_s1   (adm_wr_line_s1),
      .adm_wr_gmask_s1  (adm_wr_gmask_s1),
      .adm_wb_we        (adm_wb_we),
      .adm_wb_strb      (adm_wb_strb),
      .adm_rd_valid_s2  (adm_rd_valid_s2),
      .adm_rd_release_s2(adm_rd_release_s2),
      .adm_rd_idx_s2    (adm_rd_idx_s2),
      .adm_wr_valid_s2  (adm_wr_valid_s2),
      .adm_wr_idx_s2    (adm_wr_idx_s2),
      .adm_fwd_valid    (adm_fwd_valid),
      .adm_fwd_idx      (adm_fwd_idx),
      .adm_fwd_gmask    (adm_fwd_gmask),
      .rdq_vld          (rdq_vld),
      .rdq_dep_clr      (rdq_dep_clr),
      .wrq_vld          (wrq_vld),
      .wrq_dep_clr      (wrq_dep_clr),
      .rd_dep_vld       (rd_dep_vld),
      .rd_dep_idx       (rd_dep_idx),
      .wr_dep_rd        (wr_dep_rd),
      .wr_dep_vld       (wr_dep_vld),
      .wr_dep_idx       (wr_dep_idx),
      .sch_rd_issue     (sch_rd_issue),
      .sch_wr_issue     (sch_wr_issue),
      .rdq_alloc_vld    (rdq_alloc_vld),
      .wrq_alloc_vld    (wrq_alloc_vld),
      .rd_busy          (u_rd_queue.rdq_busy_q),
      .wr_busy          (u_wr_queue.wrq_busy_q),
      .rdq_bank         (rdq_bank),
      .rdq_row          (rdq_row),
      .rdq_line         (rdq_line),
      .rdq_gmask        (rdq_gmask),
      .wrq_bank         (wrq_bank),
      .wrq_row          (wrq_row),
      .wrq_line         (wrq_line),
      .wrq_gmask        (wrq_gmask),
      .wrq_full         (wrq_full),
      .wr_young_line    (u_wr_queue.wrq_young_line_q),
      .wr_young_gran    (u_wr_queue.wrq_young_gran_q),
      .wbf_free         (wbf_free)
  );

  // ports, scheduler and write buffer as the interface allows
  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      assume (!rd_valid[p] || (rd_gmask[p*2+:2] != '0));
      assume (!wr_valid[p] || (wr_gmask[p*2+:2] != '0));
    end
    assume ((sch_rd_issue & (sch_rd_issue - 1'b1)) == '0);
    assume ((sch_rd_issue & ~(rdq_vld & rdq_dep_clr)) == '0);
    assume ((sch_wr_issue & (sch_wr_issue - 1'b1)) == '0);
    assume ((sch_wr_issue & ~(wrq_vld & wrq_dep_clr)) == '0);
    assume (u_chk.ok_free);
  end

  // ordering
  always_comb begin
    if (rst_n) begin
      assert (u_chk.ok_pipe);
      assert (u_chk.ok_queued);
      assert (u_chk.ok_rd_dep);
      assert (u_chk.ok_wr_dep);
      assert (u_chk.ok_rd_ready);
      assert (u_chk.ok_wr_ready);
      assert (u_chk.ok_forward);
      assert (u_chk.ok_wr_order);
      assert (u_chk.ok_oldest);
      assert (u_chk.ok_alloc);
      assert (u_chk.ok_ghost);
      assert (u_chk.ok_fields);
      assert (u_chk.ok_youngest);
      assert (u_chk.ok_dep_clr);
    end
  end

  // Lemmas of the induction: the admission pipeline holds what the ghost admitted.
  logic [26:0] rd_addr_s2;
  logic [26:0] wr_addr_s2;

  assign rd_addr_s2 = {adm_rd_bank_s2, adm_rd_row_s2, adm_rd_line_s2};
  assign wr_addr_s2 = {adm_wr_bank_s2, adm_wr_row_s2, adm_wr_line_s2};

  always_comb begin
    if (rst_n) begin
      assert (!u_chk.rd_v_s2_q || ((rd_addr_s2 == u_chk.addr_q[u_chk.rd_idx_s2_q]) &&
                                   (adm_rd_gmask_s2 == u_chk.gmask_q[u_chk.rd_idx_s2_q])));
      assert (!u_chk.wr_v_s2_q || ((wr_addr_s2 == u_chk.addr_q[N+u_chk.wr_idx_s2_q]) &&
                                   (adm_wr_gmask_s2 == u_chk.gmask_q[N+u_chk.wr_idx_s2_q]) &&
                                   (adm_wr_full_s2 == u_chk.full_q[u_chk.wr_idx_s2_q])));
      assert (!u_chk.rd_v_s1_q || (u_admit.rd_idx_s1 == u_chk.rd_idx_s1_q));
      assert (!u_chk.wr_v_s1_q || (u_admit.wr_idx_s1 == u_chk.wr_idx_s1_q));
      for (int w = 0; w < M; w++) begin
        assert (!u_chk.live_q[N+w] || ((u_chk.full_q[w] & ~u_chk.gmask_q[N+w]) == '0));
      end
      for (int x = 0; x < N + M; x++) begin
        assert (!u_chk.live_q[x] || (u_chk.gmask_q[x] != '0));
      end
      assert (!u_admit.rd_valid_s1 || (u_admit.rd_gmask_s1 != '0));
      assert (!u_admit.wr_valid_s1 || (u_admit.wr_gmask_s1 != '0));
    end
  end

  // Every access waiting in a holding register names at least one granule, and the ports
  // left out of the proof never hold one.
  for (genvar p = PORTS; p < 4; p++) begin : g_idle
    always_comb begin
      if (rst_n) begin
        assert (u_admit.g_port[p].u_rd_hold.hold_count_q == 2'd0);
        assert (u_admit.g_port[p].u_wr_hold.hold_count_q == 2'd0);
      end
    end
  end

  for (genvar p = 0; p < PORTS; p++) begin : g_hold
    always_comb begin
      if (rst_n) begin
        assert (u_admit.g_port[p].u_rd_hold.hold_count_q != 2'd3);
        assert (u_admit.g_port[p].u_wr_hold.hold_count_q != 2'd3);
        assert (!(u_admit.g_port[p].u_rd_hold.hold_ready_q &&
                  (u_admit.g_port[p].u_rd_hold.hold_count_q == 2'd2)));
        assert (!(u_admit.g_port[p].u_wr_hold.hold_ready_q &&
                  (u_admit.g_port[p].u_wr_hold.hold_count_q == 2'd2)));
        assert ((u_admit.g_port[p].u_rd_hold.hold_count_q == 2'd0) ||
                (u_admit.g_port[p].u_rd_hold.hold_head_q[27+:2] != '0));
        assert ((u_admit.g_port[p].u_rd_hold.hold_count_q != 2'd2) ||
                (u_admit.g_port[p].u_rd_hold.hold_tail_q[27+:2] != '0));
        assert ((u_admit.g_port[p].u_wr_hold.hold_count_q == 2'd0) ||
                (u_admit.g_port[p].u_wr_hold.hold_head_q[27+:2] != '0));
        assert ((u_admit.g_port[p].u_wr_hold.hold_count_q != 2'd2) ||
                (u_admit.g_port[p].u_wr_hold.hold_tail_q[27+:2] != '0));
      end
    end
  end

  // The entries written in the previous cycle are queued now but were not seen by the lookup,
  // which ran one cycle earlier. Admission compares with them directly.
  logic          rd_v_s3_q;
  logic [RI-1:0] rd_idx_s3_q;
  logic          wr_v_s3_q;
  logic [WI-1:0] wr_idx_s3_q;

  always_ff @(posedge clk) begin
    rd_v_s3_q   <= rst_n && adm_rd_valid_s2;
    rd_idx_s3_q <= adm_rd_idx_s2;
    wr_v_s3_q   <= rst_n && adm_wr_valid_s2;
    wr_idx_s3_q <= adm_wr_idx_s2;
  end

  logic [26:0]       rd_key;
  logic [26:0]       wr_key;
  logic [1:0]        rd_mask;
  logic [1:0]        wr_mask;
  logic [M-1:0]      seen;
  logic [M-1:0]      rd_over;
  logic [M-1:0][1:0] seen_newer_gran;
  logic [M-1:0]      seen_newer_line;
  logic [M-1:0]      lkp_rd_exp;
  logic [M-1:0]      lkp_wr_exp;
  logic [M-1:0]      lkp_gran_exp;
  logic [M-1:0]      lkp_cover;
  logic [N-1:0]      lkp_rdq_exp;
  logic [N-1:0]      near_rd_exp;
  logic [1:0]        s3_mask;

  always_comb begin
    rd_key  = u_chk.addr_q[u_chk.rd_idx_s2_q];
    wr_key  = u_chk.addr_q[N+u_chk.wr_idx_s2_q];
    rd_mask = u_chk.gmask_q[u_chk.rd_idx_s2_q];
    wr_mask = u_chk.gmask_q[N+u_chk.wr_idx_s2_q];
    s3_mask = u_chk.gmask_q[N+wr_idx_s3_q];
    for (int w = 0; w < M; w++) begin
      seen[w] = u_chk.queued_q[N+w] && !(wr_v_s3_q && (wr_idx_s3_q == WI'(w)));
      rd_over[w] = seen[w] && (u_chk.addr_q[N+w] == rd_key) && ((u_chk.gmask_q[N+w] & rd_mask) != '0);
      lkp_cover[w] = (rd_mask & ~u_chk.full_q[w]) == '0;
    end
    for (int w = 0; w < M; w++) begin
      logic rd_newer;
      seen_newer_line[w] = 1'b0;
      seen_newer_gran[w] = '0;
      rd_newer = 1'b0;
      for (int v = 0; v < M; v++) begin
        if (seen[v] && (v != w) && u_chk.older_q[N+v][N+w] &&
            (u_chk.addr_q[N+v] == u_chk.addr_q[N+w])) begin
          seen_newer_line[w] = 1'b1;
          seen_newer_gran[w] = seen_newer_gran[w] | u_chk.gmask_q[N+v];
        end
        if (rd_over[v] && (v != w) && u_chk.older_q[N+v][N+w]) rd_newer = 1'b1;
      end
      lkp_rd_exp[w]   = u_chk.rd_v_s2_q && rd_over[w] && !rd_newer;
      lkp_wr_exp[w]   = u_chk.wr_v_s2_q && seen[w] && !seen_newer_line[w] &&
                        (u_chk.addr_q[N+w] == wr_key);
      lkp_gran_exp[w] = u_chk.wr_v_s2_q && seen[w] && (u_chk.addr_q[N+w] == wr_key) &&
                        ((u_chk.gmask_q[N+w] & ~seen_newer_gran[w] & wr_mask) != '0);
    end
    for (int r = 0; r < N; r++) begin
      lkp_rdq_exp[r] = u_chk.wr_v_s2_q && u_chk.queued_q[r] &&
                       !(rd_v_s3_q && (rd_idx_s3_q == RI'(r))) && (u_chk.addr_q[r] == wr_key) &&
                       ((u_chk.gmask_q[r] & wr_mask) != '0);
      near_rd_exp[r] = u_chk.wr_v_s2_q && rd_v_s3_q && (rd_idx_s3_q == RI'(r)) &&
                       (u_chk.addr_q[r] == wr_key) && ((u_chk.gmask_q[r] & wr_mask) != '0);
    end
  end

  always_comb begin
    if (rst_n) begin
      assert (!wr_v_s3_q || u_chk.queued_q[N+wr_idx_s3_q]);
      assert (!rd_v_s3_q || u_chk.queued_q[rd_idx_s3_q]);
      for (int x = 0; x < N + M; x++) begin
        assert (!(wr_v_s3_q && u_chk.queued_q[x] && u_chk.older_q[x][N+wr_idx_s3_q]));
        assert (!(rd_v_s3_q && u_chk.queued_q[x] && u_chk.older_q[x][rd_idx_s3_q] &&
                  (x != N + wr_idx_s3_q)));
      end
      assert (wrq_lkp_rd_s2 == lkp_rd_exp);
      assert (wrq_lkp_wr_s2 == lkp_wr_exp);
      assert (wrq_lkp_gran_s2 == lkp_gran_exp);
      assert (wrq_lkp_rd_full_s2 == ((lkp_rd_exp & lkp_cover) != '0));
      assert (rdq_lkp_wr_s2 == lkp_rdq_exp);
      assert (u_admit.wr_near_rd_s2 == near_rd_exp);
      assert (u_admit.rd_near_s2 == (u_chk.rd_v_s2_q && wr_v_s3_q &&
                                     (u_chk.addr_q[N+wr_idx_s3_q] == rd_key) &&
                                     ((s3_mask & rd_mask) != '0)));
      assert (!u_admit.rd_near_s2 || ((u_admit.rd_near_idx_s2 == wr_idx_s3_q) &&
                                      (u_admit.rd_near_sel_s2 == (M'(1) << wr_idx_s3_q)) &&
                                      (u_admit.rd_near_full_s2 ==
                                       ((rd_mask & ~u_chk.full_q[wr_idx_s3_q]) == '0))));
      assert (u_admit.wr_near_s2 == (u_chk.wr_v_s2_q && wr_v_s3_q &&
                                     (u_chk.addr_q[N+wr_idx_s3_q] == wr_key)));
      assert (!u_admit.wr_near_s2 || ((u_admit.wr_near_idx_s2 == wr_idx_s3_q) &&
                                      (u_admit.wr_near_sel_s2 == (M'(1) << wr_idx_s3_q))));
      assert (u_admit.wr_pair_s2 == (u_chk.wr_v_s2_q && u_chk.rd_v_s2_q && (rd_key == wr_key) &&
                                     ((rd_mask & wr_mask) != '0)));
    end
  end

endmodule
