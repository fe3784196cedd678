`include "pdc_widths.vh"

// Dependencies and forwards that point from one queue into the other
module pdc_queue_link_chk #(
    parameter int RDQ_ENTRIES = 48,
    parameter int WRQ_ENTRIES = 32,
    parameter int RDQ_IDX_W   = 6,
    parameter int WRQ_IDX_W   = 5
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic [RDQ_ENTRIES-1:0]              rdq_vld,
    input logic [WRQ_ENTRIES-1:0]              wrq_vld,
    input logic [WRQ_ENTRIES*`PDC_GMASK_W-1:0] wrq_full,
    input logic [RDQ_ENTRIES-1:0]              rdq_dep_clr,
    input logic [WRQ_ENTRIES-1:0]              wrq_dep_clr,
    input logic [RDQ_ENTRIES-1:0]              rd_dep_vld,
    input logic [RDQ_ENTRIES*WRQ_IDX_W-1:0]    rd_dep_idx,
    input logic [WRQ_ENTRIES*RDQ_ENTRIES-1:0]  wr_dep_rd,
    input logic                                adm_rd_valid_s2,
    input logic [RDQ_IDX_W-1:0]                adm_rd_idx_s2,
    input logic [`PDC_GMASK_W-1:0]             adm_rd_gmask_s2,
    input logic                                adm_rd_dep_vld_s2,
    input logic [WRQ_IDX_W-1:0]                adm_rd_dep_idx_s2,
    input logic                                adm_wr_valid_s2,
    input logic [RDQ_ENTRIES-1:0]              adm_wr_dep_rd_s2,
    input logic                                adm_fwd_valid,
    input logic [WRQ_IDX_W-1:0]                adm_fwd_idx,
    input logic [`PDC_GMASK_W-1:0]             adm_fwd_gmask,
    input logic [WRQ_ENTRIES-1:0]              sch_wr_issue
);

  localparam int GMASK_W = `PDC_GMASK_W;

  function automatic bit read_deps_ok(logic [RDQ_ENTRIES-1:0] vld, logic [RDQ_ENTRIES-1:0] dep_vld,
                                      logic [RDQ_ENTRIES*WRQ_IDX_W-1:0] dep_idx, logic [WRQ_ENTRIES-1:0] wvld);
    for (int i = 0; i < RDQ_ENTRIES; i++) begin
      if (vld[i] && dep_vld[i] && !wvld[dep_idx[i*WRQ_IDX_W+:WRQ_IDX_W]]) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit write_deps_ok(logic [WRQ_ENTRIES-1:0] wvld, logic [WRQ_ENTRIES*RDQ_ENTRIES-1:0] dep_rd,
                                       logic [RDQ_ENTRIES-1:0] rvld);
    for (int i = 0; i < WRQ_ENTRIES; i++) begin
      if (wvld[i] && ((dep_rd[i*RDQ_ENTRIES+:RDQ_ENTRIES] & ~rvld) != '0)) return 1'b0;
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

  // A read waits only for a write that leaves some byte of its granules unwritten.
  a_new_read_dep :
  assert property (@(posedge clk) disable iff (!rst_n)
    adm_rd_dep_vld_s2 |-> (wrq_vld[adm_rd_dep_idx_s2] &&
                           ((adm_rd_gmask_s2 & ~wrq_full[adm_rd_dep_idx_s2*GMASK_W+:GMASK_W]) != '0)))
  else $error("new read waits for write %0d that is not queued or covers it", adm_rd_dep_idx_s2);

  a_new_write_dep :
  assert property (@(posedge clk) disable iff (!rst_n)
    adm_wr_valid_s2 |-> ((adm_wr_dep_rd_s2 & ~rdq_vld &
                          ~(RDQ_ENTRIES'(adm_rd_valid_s2) << adm_rd_idx_s2)) == '0))
  else $error("new write waits for a read that is not queued");

  // no forward unless every byte of every granule of the read is written
  a_forward_source :
  assert property (@(posedge clk) disable iff (!rst_n)
    adm_fwd_valid |-> (wrq_vld[adm_fwd_idx] &&
                       !sch_wr_issue[adm_fwd_idx] &&
                       (adm_fwd_gmask != '0) &&
                       ((adm_fwd_gmask & ~wrq_full[adm_fwd_idx*GMASK_W+:GMASK_W]) == '0)))
  else $error("forward from write %0d that is not queued or does not cover the read", adm_fwd_idx);

  // Every dependency points to an older entry, so the oldest queued entry is always free to go.
  a_oldest_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((rdq_vld != '0) || (wrq_vld != '0)) |->
      (((rdq_vld & rdq_dep_clr) != '0) || ((wrq_vld & wrq_dep_clr) != '0)))
  else $error("entries are queued and none of them is free of dependencies");

endmodule

bind pdc_channel pdc_queue_link_chk #(
    .RDQ_ENTRIES(RDQ_DEPTH),
    .WRQ_ENTRIES(WRQ_DEPTH),
    .RDQ_IDX_W  (RI),
    .WRQ_IDX_W  (WI)
) u_queue_link_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .rdq_vld          (rdq_vld),
    .wrq_vld          (wrq_vld),
    .wrq_full         (wrq_full),
    .rdq_dep_clr      (rdq_dep_clr),
    .wrq_dep_clr      (wrq_dep_clr),
    .rd_dep_vld       (u_rd_queue.rdq_dep_vld_q),
    .rd_dep_idx       (u_rd_queue.rdq_dep_idx_q),
    .wr_dep_rd        (u_wr_queue.wrq_dep_rd_q),
    .adm_rd_valid_s2  (adm_rd_valid_s2),
    .adm_rd_idx_s2    (adm_rd_idx_s2),
    .adm_rd_gmask_s2  (adm_rd_gmask_s2),
    .adm_rd_dep_vld_s2(adm_rd_dep_vld_s2),
    .adm_rd_dep_idx_s2(adm_rd_dep_idx_s2),
    .adm_wr_valid_s2  (adm_wr_valid_s2),
    .adm_wr_dep_rd_s2 (adm_wr_dep_rd_s2),
    .adm_fwd_valid    (adm_fwd_valid),
    .adm_fwd_idx      (adm_fwd_idx),
    .adm_fwd_gmask    (adm_fwd_gmask),
    .sch_wr_issue     (sch_wr_issue)
);
