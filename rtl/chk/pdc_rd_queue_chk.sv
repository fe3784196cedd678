`include "pdc_widths.vh"

// Invariants of pdc_rd_queue
module pdc_rd_queue_chk #(
    parameter int RDQ_DEPTH   = 48,
    parameter int RDQ_CRIT    = 4,
    parameter int RDQ_IDX_W   = 6,
    parameter int RDQ_COUNT_W = 6
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              rdq_alloc_vld,
    input logic                              rdq_alloc_norm,
    input logic [RDQ_IDX_W-1:0]              rdq_alloc_idx,
    input logic                              adm_rd_take_s0,
    input logic                              adm_rd_valid_s2,
    input logic                              adm_rd_release_s2,
    input logic [RDQ_IDX_W-1:0]              adm_rd_idx_s2,
    input logic [RDQ_DEPTH-1:0]              sch_rd_issue,
    input logic [RDQ_DEPTH-1:0]              rdq_busy_q,
    input logic [RDQ_DEPTH-1:0]              rdq_vld_q,
    input logic [RDQ_DEPTH*`PDC_GMASK_W-1:0] rdq_gmask_q,
    input logic [RDQ_COUNT_W-1:0]            rdq_free_count_q,
    input logic [RDQ_COUNT_W-1:0]            rdq_count_q,
    input logic [RDQ_DEPTH-1:0]              rdq_lkp_wr_s2,
    input logic [RDQ_DEPTH*RDQ_DEPTH-1:0]    rdq_older
);

  localparam int NUM_ENTRIES = RDQ_DEPTH;
  localparam int GMASK_W = `PDC_GMASK_W;

  function automatic bit order_ok(logic [NUM_ENTRIES*NUM_ENTRIES-1:0] older, logic [NUM_ENTRIES-1:0] vld);
    for (int i = 0; i < NUM_ENTRIES; i++) begin
      for (int j = 0; j < NUM_ENTRIES; j++) begin
        if (older[i*NUM_ENTRIES+j] && !(vld[i] && vld[j] && !older[j*NUM_ENTRIES+i])) return 1'b0;
        if ((i != j) && vld[i] && vld[j] && !(older[i*NUM_ENTRIES+j] || older[j*NUM_ENTRIES+i])) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic bit masks_ok(logic [NUM_ENTRIES-1:0] vld,
                                  logic [NUM_ENTRIES*GMASK_W-1:0] gmask);
    for (int i = 0; i < NUM_ENTRIES; i++) begin
      if (vld[i] && (gmask[i*GMASK_W+:GMASK_W] == '0)) return 1'b0;
    end
    return 1'b1;
  endfunction

  // allocation
  a_take_offered :
  assert property (@(posedge clk) disable iff (!rst_n) adm_rd_take_s0 |-> rdq_alloc_vld)
  else $error("read index taken while none is offered");

  a_offer_free :
  assert property (@(posedge clk) disable iff (!rst_n) rdq_alloc_vld |-> !rdq_busy_q[rdq_alloc_idx])
  else $error("offered read index %0d is in use", rdq_alloc_idx);

  a_norm_margin :
  assert property (@(posedge clk) disable iff (!rst_n)
    rdq_alloc_norm |-> (int'(rdq_free_count_q) > RDQ_CRIT))
  else $error("normal read allowed with %0d free entries", rdq_free_count_q);

  a_free_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    int'(rdq_free_count_q) == NUM_ENTRIES - $countones(rdq_busy_q))
  else $error("free count %0d does not match occupancy", rdq_free_count_q);

  // entry write and release
  a_write_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
    adm_rd_valid_s2 |-> (rdq_busy_q[adm_rd_idx_s2] && !rdq_vld_q[adm_rd_idx_s2]))
  else $error("read entry %0d written twice or without reservation", adm_rd_idx_s2);

  a_release_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
    adm_rd_release_s2 |-> (rdq_busy_q[adm_rd_idx_s2] && !rdq_vld_q[adm_rd_idx_s2] &&
                           !adm_rd_valid_s2))
  else $error("released read index %0d was not a reservation", adm_rd_idx_s2);

  a_vld_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) (rdq_vld_q & ~rdq_busy_q) == '0)
  else $error("valid read entry outside the reserved set");

  a_gmask :
  assert property (@(posedge clk) disable iff (!rst_n) masks_ok(rdq_vld_q, rdq_gmask_q))
  else $error("valid read entry without granules");

  a_count :
  assert property (@(posedge clk) disable iff (!rst_n) int'(rdq_count_q) == $countones(rdq_vld_q))
  else $error("rdq_count %0d does not match valid entries", rdq_count_q);

  // issue
  a_issue_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(sch_rd_issue))
  else $error("more than one read issued in a cycle");

  a_issue_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (sch_rd_issue & ~rdq_vld_q) == '0)
  else $error("issue of an empty read entry");

  // Nothing but the issue of its last column takes a read out of the queue.
  for (genvar e = 0; e < NUM_ENTRIES; e++) begin : g_entry
    a_leave_issued :
    assert property (@(posedge clk) disable iff (!rst_n)
      (rdq_vld_q[e] && !sch_rd_issue[e]) |=> rdq_vld_q[e])
    else $error("read entry %0d left the queue without its last column", e);
  end

  // lookup and order
  a_lookup_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (rdq_lkp_wr_s2 & ~rdq_vld_q) == '0)
  else $error("lookup result names an empty read entry");

  a_age_order :
  assert property (@(posedge clk) disable iff (!rst_n) order_ok(rdq_older, rdq_vld_q))
  else $error("read age matrix is not a strict order of the valid entries");

endmodule

bind pdc_rd_queue pdc_rd_queue_chk #(
    .RDQ_DEPTH  (RDQ_DEPTH),
    .RDQ_CRIT   (RDQ_CRIT),
    .RDQ_IDX_W  (RDQ_IDX_W),
    .RDQ_COUNT_W(RDQ_COUNT_W)
) u_chk (.*);
