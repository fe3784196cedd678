// Dependencies and forwards that point from one queue into the other
module pdc_queue_link_chk #(
    parameter int N  = 48,
    parameter int M  = 32,
    parameter int RI = 6,
    parameter int WI = 5
) (
    input logic            clk,
    input logic            rst_n,
    input logic [   N-1:0] rdq_vld,
    input logic [   M-1:0] wrq_vld,
    input logic [   M-1:0] wrq_full,
    input logic [   N-1:0] rdq_dep_clr,
    input logic [   M-1:0] wrq_dep_clr,
    input logic [   N-1:0] rd_dep_vld,
    input logic [N*WI-1:0] rd_dep_idx,
    input logic [ M*N-1:0] wr_dep_rd,
    input logic            adm_rd_valid_s2,
    input logic [  RI-1:0] adm_rd_idx_s2,
    input logic            adm_rd_dep_vld_s2,
    input logic [  WI-1:0] adm_rd_dep_idx_s2,
    input logic            adm_wr_valid_s2,
    input logic [   N-1:0] adm_wr_dep_rd_s2,
    input logic            adm_fwd_valid,
    input logic [  WI-1:0] adm_fwd_idx,
    input logic [   M-1:0] sch_wr_issue
);

  function automatic bit read_deps_ok(logic [N-1:0] vld, logic [N-1:0] dep_vld,
                                      logic [N*WI-1:0] dep_idx, logic [M-1:0] wvld);
    for (int i = 0; i < N; i++) begin
      if (vld[i] && dep_vld[i] && !wvld[dep_idx[i*WI+:WI]]) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit write_deps_ok(logic [M-1:0] wvld, logic [M*N-1:0] dep_rd,
                                       logic [N-1:0] rvld);
    for (int i = 0; i < M; i++) begin
      if (wvld[i] && ((dep_rd[i*N+:N] & ~rvld) != '0)) return 1'b0;
    end
    return 1'b1;
  endfunction

  a_read_dep_queued :
  assert property (@(posedge clk) disable iff (!rst_n) read_deps_ok(
      rdq_vld, rd_dep_vld, rd_dep_idx, wrq_vld
  ))
  else $error("a read waits for a write entry that is not queued");

  a_write_dep_queued :
  assert property (@(posedge clk) disable iff (!rst_n) write_deps_ok(wrq_vld, wr_dep_rd, rdq_vld))
  else $error("a write waits for a read entry that is not queued");

  a_new_read_dep :
  assert property (@(posedge clk) disable iff (!rst_n)
    adm_rd_dep_vld_s2 |-> (wrq_vld[adm_rd_dep_idx_s2] && !wrq_full[adm_rd_dep_idx_s2]))
  else $error("new read waits for write %0d that is not a queued partial write", adm_rd_dep_idx_s2);

  a_new_write_dep :
  assert property (@(posedge clk) disable iff (!rst_n)
    adm_wr_valid_s2 |-> ((adm_wr_dep_rd_s2 & ~rdq_vld &
                          ~(N'(adm_rd_valid_s2) << adm_rd_idx_s2)) == '0))
  else $error("new write waits for a read that is not queued");

  a_forward_source :
  assert property (@(posedge clk) disable iff (!rst_n)
    adm_fwd_valid |-> (wrq_vld[adm_fwd_idx] && wrq_full[adm_fwd_idx] && !sch_wr_issue[adm_fwd_idx]))
  else $error("forward from write %0d that is not a queued full write", adm_fwd_idx);

  // Every dependency points to an older entry, so the oldest queued entry is always free to go.
  a_oldest_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((rdq_vld != '0) || (wrq_vld != '0)) |->
      (((rdq_vld & rdq_dep_clr) != '0) || ((wrq_vld & wrq_dep_clr) != '0)))
  else $error("entries are queued and none of them is free of dependencies");

endmodule

bind pdc_channel pdc_queue_link_chk #(
    .N (RDQ_DEPTH),
    .M (WRQ_DEPTH),
    .RI(RI),
    .WI(WI)
) u_queue_link_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .rdq_vld          (rdq_vld),
    .wrq_vld          (wrq_vld),
    .wrq_full         (wrq_full),
    .rdq_dep_clr      (rdq_dep_clr),
    .wrq_dep_clr      (wrq_dep_clr),
    .rd_dep_vld       (u_rd_queue.dep_vld_q),
    .rd_dep_idx       (u_rd_queue.dep_idx_q),
    .wr_dep_rd        (u_wr_queue.dep_rd_q),
    .adm_rd_valid_s2  (adm_rd_valid_s2),
    .adm_rd_idx_s2    (adm_rd_idx_s2),
    .adm_rd_dep_vld_s2(adm_rd_dep_vld_s2),
    .adm_rd_dep_idx_s2(adm_rd_dep_idx_s2),
    .adm_wr_valid_s2  (adm_wr_valid_s2),
    .adm_wr_dep_rd_s2 (adm_wr_dep_rd_s2),
    .adm_fwd_valid    (adm_fwd_valid),
    .adm_fwd_idx      (adm_fwd_idx),
    .sch_wr_issue     (sch_wr_issue)
);
