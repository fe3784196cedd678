`include "pdc_widths.vh"

// Invariants of pdc_wr_queue
module pdc_wr_queue_chk #(
    parameter int RDQ_DEPTH   = 48,
    parameter int WRQ_DEPTH   = 32,
    parameter int WRQ_IDX_W   = 5,
    parameter int WRQ_COUNT_W = 6
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 wrq_alloc_vld,
    input logic [WRQ_IDX_W-1:0]                 wrq_alloc_idx,
    input logic                                 adm_wr_take_s0,
    input logic                                 adm_wr_valid_s2,
    input logic [WRQ_IDX_W-1:0]                 adm_wr_idx_s2,
    input logic                                 adm_wr_dep_vld_s2,
    input logic [WRQ_IDX_W-1:0]                 adm_wr_dep_idx_s2,
    input logic                                 adm_flush_valid_s2,
    input logic [WRQ_IDX_W-1:0]                 adm_flush_idx_s2,
    input logic [WRQ_DEPTH-1:0]                 wbf_free,
    input logic [WRQ_DEPTH-1:0]                 sch_wr_issue,
    input logic [WRQ_DEPTH-1:0]                 wrq_busy_q,
    input logic [WRQ_DEPTH-1:0]                 wrq_vld_q,
    input logic [WRQ_DEPTH-1:0]                 wrq_young_line_q,
    input logic [WRQ_DEPTH*`PDC_GMASK_W-1:0]    wrq_young_gran_q,
    input logic [WRQ_DEPTH*`PDC_GMASK_W-1:0]    wrq_gmask_q,
    input logic [WRQ_DEPTH*`PDC_GMASK_W-1:0]    wrq_full_q,
    input logic [WRQ_DEPTH-1:0]                 wrq_flush_q,
    input logic [WRQ_DEPTH-1:0]                 wrq_dep_wr_vld_q,
    input logic [WRQ_DEPTH*WRQ_IDX_W-1:0]       wrq_dep_wr_idx_q,
    input logic [WRQ_DEPTH*RDQ_DEPTH-1:0]       wrq_dep_rd_q,
    input logic [WRQ_DEPTH-1:0]                 wrq_dep_clr_q,
    input logic [WRQ_DEPTH*`PDC_BANK_W-1:0]     wrq_bank_q,
    input logic [WRQ_DEPTH*`PDC_ROW_W-1:0]      wrq_row_q,
    input logic [WRQ_DEPTH*`PDC_LINE_COL_W-1:0] wrq_line_q,
    input logic [WRQ_COUNT_W-1:0]               wrq_count_q,
    input logic [WRQ_DEPTH-1:0]                 wrq_lkp_rd_s2,
    input logic [WRQ_DEPTH-1:0]                 wrq_lkp_wr_s2,
    input logic [WRQ_DEPTH*WRQ_DEPTH-1:0]       wrq_older
);

  localparam int NUM_ENTRIES = WRQ_DEPTH;
  localparam int RDQ_ENTRIES = RDQ_DEPTH;

  localparam int BANK_W = `PDC_BANK_W;
  localparam int ROW_W = `PDC_ROW_W;
  localparam int LINE_W = `PDC_LINE_COL_W;
  localparam int GMASK_W = `PDC_GMASK_W;

  // At most one valid youngest write per line and per granule, and the granule bits of an
  // entry stay inside its mask.
  function automatic bit youngest_unique(
      logic [NUM_ENTRIES-1:0] vld, logic [NUM_ENTRIES-1:0] young_line,
      logic [NUM_ENTRIES*GMASK_W-1:0] young_gran, logic [NUM_ENTRIES*GMASK_W-1:0] gmask,
      logic [NUM_ENTRIES*BANK_W-1:0] bank, logic [NUM_ENTRIES*ROW_W-1:0] row,
      logic [NUM_ENTRIES*LINE_W-1:0] line);
    for (int i = 0; i < NUM_ENTRIES; i++) begin
      if (vld[i] && ((young_gran[i*GMASK_W+:GMASK_W] & ~gmask[i*GMASK_W+:GMASK_W]) != '0))
        return 1'b0;
      if (vld[i] && young_line[i] && (young_gran[i*GMASK_W+:GMASK_W] != gmask[i*GMASK_W+:GMASK_W]))
        return 1'b0;
      for (int j = i + 1; j < NUM_ENTRIES; j++) begin
        if (vld[i] && vld[j] &&
            (bank[i*BANK_W+:BANK_W] == bank[j*BANK_W+:BANK_W]) &&
            (row[i*ROW_W+:ROW_W] == row[j*ROW_W+:ROW_W]) &&
            (line[i*LINE_W+:LINE_W] == line[j*LINE_W+:LINE_W]) &&
            ((young_line[i] && young_line[j]) ||
             ((young_gran[i*GMASK_W+:GMASK_W] & young_gran[j*GMASK_W+:GMASK_W]) != '0)))
          return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic bit write_deps_ok(logic [NUM_ENTRIES-1:0] vld, logic [NUM_ENTRIES-1:0] dep_vld,
                                       logic [NUM_ENTRIES*WRQ_IDX_W-1:0] dep_idx,
                                       logic [NUM_ENTRIES*NUM_ENTRIES-1:0] older);
    for (int i = 0; i < NUM_ENTRIES; i++) begin
      if (vld[i] && dep_vld[i]) begin
        int d = int'(dep_idx[i*WRQ_IDX_W+:WRQ_IDX_W]);
        if (!vld[d] || !older[i*NUM_ENTRIES+d]) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic bit dep_clr_ok(logic [NUM_ENTRIES-1:0] clr,
                                    logic [NUM_ENTRIES*RDQ_ENTRIES-1:0] dep_rd,
                                    logic [NUM_ENTRIES-1:0] dep_vld);
    for (int i = 0; i < NUM_ENTRIES; i++) begin
      if (clr[i] != ((dep_rd[i*RDQ_ENTRIES+:RDQ_ENTRIES] == '0) && !dep_vld[i])) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit fields_ok(logic [NUM_ENTRIES-1:0] vld,
                                   logic [NUM_ENTRIES*GMASK_W-1:0] gmask,
                                   logic [NUM_ENTRIES*GMASK_W-1:0] full);
    for (int i = 0; i < NUM_ENTRIES; i++) begin
      if (vld[i] && (gmask[i*GMASK_W+:GMASK_W] == '0)) return 1'b0;
      if (vld[i] && ((full[i*GMASK_W+:GMASK_W] & ~gmask[i*GMASK_W+:GMASK_W]) != '0)) return 1'b0;
    end
    return 1'b1;
  endfunction

  // allocation and reuse
  a_take_offered :
  assert property (@(posedge clk) disable iff (!rst_n) adm_wr_take_s0 |-> wrq_alloc_vld)
  else $error("write index taken while none is offered");

  a_offer_free :
  assert property (@(posedge clk) disable iff (!rst_n) wrq_alloc_vld |-> !wrq_busy_q[wrq_alloc_idx])
  else $error("offered write index %0d is in use", wrq_alloc_idx);

  a_write_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
    adm_wr_valid_s2 |-> (wrq_busy_q[adm_wr_idx_s2] && !wrq_vld_q[adm_wr_idx_s2]))
  else $error("write entry %0d written twice or without reservation", adm_wr_idx_s2);

  a_free_issued :
  assert property (@(posedge clk) disable iff (!rst_n)
    (wbf_free & ~(wrq_busy_q & ~wrq_vld_q)) == '0)
  else $error("write buffer freed an entry that has not sent its last column");

  // An index leaves the busy set only with the free pulse of the write buffer.
  for (genvar e = 0; e < NUM_ENTRIES; e++) begin : g_entry
    a_busy_until_free :
    assert property (@(posedge clk) disable iff (!rst_n)
      (wrq_busy_q[e] && !wbf_free[e]) |=> wrq_busy_q[e])
    else $error("write index %0d returned to the free list without its free pulse", e);

    // Nothing but the issue of its last column takes a write out of the queue.
    a_leave_issued :
    assert property (@(posedge clk) disable iff (!rst_n)
      (wrq_vld_q[e] && !sch_wr_issue[e]) |=> wrq_vld_q[e])
    else $error("write entry %0d left the queue without its last column", e);
  end

  a_vld_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) (wrq_vld_q & ~wrq_busy_q) == '0)
  else $error("valid write entry outside the reserved set");

  a_count :
  assert property (@(posedge clk) disable iff (!rst_n) int'(wrq_count_q) == $countones(wrq_vld_q))
  else $error("wrq_count %0d does not match valid entries", wrq_count_q);

  a_fields :
  assert property (@(posedge clk) disable iff (!rst_n) fields_ok(wrq_vld_q, wrq_gmask_q, wrq_full_q))
  else $error("valid write entry without granules or with a full flag outside its mask");

  // issue
  a_issue_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(sch_wr_issue))
  else $error("more than one write issued in a cycle");

  a_issue_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (sch_wr_issue & ~wrq_vld_q) == '0)
  else $error("issue of an empty write entry");

  // hazard state
  a_youngest_unique :
  assert property (@(posedge clk) disable iff (!rst_n) youngest_unique(
      wrq_vld_q, wrq_young_line_q, wrq_young_gran_q, wrq_gmask_q, wrq_bank_q, wrq_row_q, wrq_line_q
  ))
  else $error("two unissued youngest writes to one line or granule");

  a_lookup_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(wrq_lkp_rd_s2) && $onehot0(wrq_lkp_wr_s2))
  else $error("write lookup found more than one youngest write");

  a_dep_older :
  assert property (@(posedge clk) disable iff (!rst_n) write_deps_ok(
      wrq_vld_q, wrq_dep_wr_vld_q, wrq_dep_wr_idx_q, wrq_older
  ))
  else $error("write waits for an entry that is empty or not older");

  a_dep_clr :
  assert property (@(posedge clk) disable iff (!rst_n) dep_clr_ok(
      wrq_dep_clr_q, wrq_dep_rd_q, wrq_dep_wr_vld_q
  ))
  else $error("wrq_dep_clr does not match the dependencies");

  a_new_dep_live :
  assert property (@(posedge clk) disable iff (!rst_n)
    (adm_wr_valid_s2 && adm_wr_dep_vld_s2) |->
      (wrq_vld_q[adm_wr_dep_idx_s2] && !sch_wr_issue[adm_wr_dep_idx_s2]))
  else $error("new write waits for write %0d that is not queued", adm_wr_dep_idx_s2);

  a_flush_queued :
  assert property (@(posedge clk) disable iff (!rst_n)
    adm_flush_valid_s2 |-> (wrq_vld_q[adm_flush_idx_s2] && !sch_wr_issue[adm_flush_idx_s2]))
  else $error("flush of write %0d that is not queued", adm_flush_idx_s2);

  a_flush_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (wrq_flush_q & ~wrq_vld_q) == '0)
  else $error("flush flag on an entry that is not waiting");

endmodule

bind pdc_wr_queue pdc_wr_queue_chk #(
    .RDQ_DEPTH  (RDQ_DEPTH),
    .WRQ_DEPTH  (WRQ_DEPTH),
    .WRQ_IDX_W  (WRQ_IDX_W),
    .WRQ_COUNT_W(WRQ_COUNT_W)
) u_chk (.*);
