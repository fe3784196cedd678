`include "pdc_widths.vh"

// Handshake and hazard rules of pdc_admit
module pdc_admit_chk #(
    parameter int RDQ_DEPTH = 48,
    parameter int WRQ_DEPTH = 32,
    parameter int WRQ_IDX_W = 5,
    parameter int RPW       = 46
) (
    input logic                                                  clk,
    input logic                                                  rst_n,
    input logic                                                  ch_init_done,
    input logic [`PDC_NUM_PORTS-1:0]                             wbf_fwd_afull,
    input logic [`PDC_NUM_PORTS-1:0]                             ch_rd_valid,
    input logic [`PDC_NUM_PORTS-1:0]                             ch_rd_ready,
    input logic [`PDC_NUM_PORTS*`PDC_BANK_W-1:0]                 ch_rd_bank,
    input logic [`PDC_NUM_PORTS*`PDC_ROW_W-1:0]                  ch_rd_row,
    input logic [`PDC_NUM_PORTS*`PDC_LINE_COL_W-1:0]             ch_rd_line,
    input logic [`PDC_NUM_PORTS*`PDC_GMASK_W-1:0]                ch_rd_gmask,
    input logic [`PDC_NUM_PORTS*`PDC_LINE_GRANS*`PDC_SLOT_W-1:0] ch_rd_slot,
    input logic [`PDC_NUM_PORTS-1:0]                             ch_wr_valid,
    input logic [`PDC_NUM_PORTS-1:0]                             ch_wr_ready,
    input logic [`PDC_NUM_PORTS*`PDC_BANK_W-1:0]                 ch_wr_bank,
    input logic [`PDC_NUM_PORTS*`PDC_ROW_W-1:0]                  ch_wr_row,
    input logic [`PDC_NUM_PORTS*`PDC_LINE_COL_W-1:0]             ch_wr_line,
    input logic [`PDC_NUM_PORTS*`PDC_GMASK_W-1:0]                ch_wr_gmask,
    input logic [`PDC_NUM_PORTS*`PDC_LINE_W-1:0]                 ch_wr_data,
    input logic [`PDC_NUM_PORTS*`PDC_LINE_MASK_W-1:0]            ch_wr_strb,
    input logic [`PDC_NUM_PORTS-1:0]                             ch_rd_done,
    input logic [`PDC_NUM_PORTS-1:0]                             ch_wr_done,
    input logic [`PDC_NUM_PORTS-1:0]                             rd_grant,
    input logic [`PDC_NUM_PORTS-1:0]                             wr_grant,
    input logic [`PDC_NUM_PORTS-1:0]                             rd_hold_valid,
    input logic [`PDC_NUM_PORTS-1:0]                             wr_hold_valid,
    input logic [`PDC_NUM_PORTS*RPW-1:0]                         rd_hold_data,
    input logic                                                  disp_open_q,
    input logic                                                  rdq_alloc_vld,
    input logic                                                  rdq_alloc_norm,
    input logic                                                  wrq_alloc_vld,
    input logic                                                  adm_wb_we,
    input logic [WRQ_IDX_W-1:0]                                  adm_wb_idx,
    input logic                                                  adm_rd_valid_s2,
    input logic                                                  adm_rd_release_s2,
    input logic [`PDC_GMASK_W-1:0]                               adm_rd_gmask_s2,
    input logic                                                  adm_rd_dep_vld_s2,
    input logic [WRQ_IDX_W-1:0]                                  adm_rd_dep_idx_s2,
    input logic                                                  adm_wr_valid_s2,
    input logic [WRQ_IDX_W-1:0]                                  adm_wr_idx_s2,
    input logic [RDQ_DEPTH-1:0]                                  adm_wr_dep_rd_s2,
    input logic                                                  adm_wr_dep_vld_s2,
    input logic [WRQ_IDX_W-1:0]                                  adm_wr_dep_idx_s2,
    input logic                                                  adm_fwd_valid,
    input logic [WRQ_IDX_W-1:0]                                  adm_fwd_idx,
    input logic [`PDC_GMASK_W-1:0]                               adm_fwd_gmask,
    input logic                                                  wr_near_s2,
    input logic [WRQ_DEPTH-1:0]                                  wr_near_sel_s2,
    input logic [WRQ_DEPTH-1:0]                                  wrq_lkp_wr_s2,
    input logic [RDQ_DEPTH-1:0]                                  sch_rd_issue,
    input logic [WRQ_DEPTH-1:0]                                  sch_wr_issue
);

  `include "pdc_params.vh"

  localparam int SLOTS_W = PDC_LINE_GRANS * PDC_SLOT_W;

  logic [PDC_NUM_PORTS-1:0] hold_disp;

  for (genvar p = 0; p < PDC_NUM_PORTS; p++) begin : g_disp
    assign hold_disp[p] = rd_hold_data[p*RPW+RPW-1];
  end

  // requests hold while they wait for ready, and name at least one granule
  for (genvar p = 0; p < PDC_NUM_PORTS; p++) begin : g_port
    a_rd_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
      (ch_rd_valid[p] && !ch_rd_ready[p]) |=>
        (ch_rd_valid[p] &&
         $stable(ch_rd_bank[p*PDC_BANK_W+:PDC_BANK_W]) &&
         $stable(ch_rd_row[p*PDC_ROW_W+:PDC_ROW_W]) &&
         $stable(ch_rd_line[p*PDC_LINE_COL_W+:PDC_LINE_COL_W]) &&
         $stable(ch_rd_gmask[p*PDC_GMASK_W+:PDC_GMASK_W]) &&
         $stable(ch_rd_slot[p*SLOTS_W+:SLOTS_W])))
    else $error("port %0d changed a waiting read request", p);

    a_wr_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
      (ch_wr_valid[p] && !ch_wr_ready[p]) |=>
        (ch_wr_valid[p] &&
         $stable(ch_wr_bank[p*PDC_BANK_W+:PDC_BANK_W]) &&
         $stable(ch_wr_row[p*PDC_ROW_W+:PDC_ROW_W]) &&
         $stable(ch_wr_line[p*PDC_LINE_COL_W+:PDC_LINE_COL_W]) &&
         $stable(ch_wr_gmask[p*PDC_GMASK_W+:PDC_GMASK_W]) &&
         $stable(ch_wr_data[p*PDC_LINE_W+:PDC_LINE_W]) &&
         $stable(ch_wr_strb[p*PDC_LINE_MASK_W+:PDC_LINE_MASK_W])))
    else $error("port %0d changed a waiting write request", p);

    a_rd_gmask :
    assert property (@(posedge clk) disable iff (!rst_n)
      ch_rd_valid[p] |-> (ch_rd_gmask[p*PDC_GMASK_W+:PDC_GMASK_W] != '0))
    else $error("port %0d sent a read access without granules", p);

    a_wr_gmask :
    assert property (@(posedge clk) disable iff (!rst_n)
      ch_wr_valid[p] |-> ((ch_wr_gmask[p*PDC_GMASK_W+:PDC_GMASK_W] != '0) &&
                          (ch_wr_gmask[p*PDC_GMASK_W] ||
                           (ch_wr_strb[p*PDC_LINE_MASK_W+:PDC_MASK_W] == '0)) &&
                          (ch_wr_gmask[p*PDC_GMASK_W+1] ||
                           (ch_wr_strb[p*PDC_LINE_MASK_W+PDC_MASK_W+:PDC_MASK_W] == '0))))
    else $error("port %0d sent a write access without granules or with strobes outside its mask", p);
  end

  // one admission per direction and cycle
  a_rd_one :
  assert property (@(posedge clk) disable iff (!rst_n)
    $onehot0(rd_grant) && ((rd_grant & ~rd_hold_valid) == '0))
  else $error("read grant %b is not one waiting port", rd_grant);

  a_wr_one :
  assert property (@(posedge clk) disable iff (!rst_n)
    $onehot0(wr_grant) && ((wr_grant & ~wr_hold_valid) == '0))
  else $error("write grant %b is not one waiting port", wr_grant);

  a_done :
  assert property (@(posedge clk) disable iff (!rst_n)
    $past(rst_n) |-> ((ch_rd_done == $past(rd_grant)) && (ch_wr_done == $past(wr_grant))))
  else $error("done pulses do not follow the grants");

  // admission conditions
  a_init :
  assert property (@(posedge clk) disable iff (!rst_n)
    !ch_init_done |-> ((rd_grant == '0) && (wr_grant == '0)))
  else $error("admission before the channel is initialized");

  a_fwd_room :
  assert property (@(posedge clk) disable iff (!rst_n) (rd_grant & wbf_fwd_afull) == '0)
  else $error("read admitted while the forward buffer is almost full");

  a_rd_entry :
  assert property (@(posedge clk) disable iff (!rst_n) (rd_grant != '0) |-> rdq_alloc_vld)
  else $error("read admitted without a free entry");

  a_rd_reserve :
  assert property (@(posedge clk) disable iff (!rst_n)
    (disp_open_q && ((rd_grant & ~hold_disp) != '0)) |-> rdq_alloc_norm)
  else $error("normal read took one of the reserved entries");

  a_wr_entry :
  assert property (@(posedge clk) disable iff (!rst_n) (wr_grant != '0) |-> wrq_alloc_vld)
  else $error("write admitted without a free entry");

  // pipeline
  a_wb_then_queue :
  assert property (@(posedge clk) disable iff (!rst_n)
    adm_wb_we |=> (adm_wr_valid_s2 && (adm_wr_idx_s2 == $past(adm_wb_idx))))
  else $error("write data without its queue entry");

  a_fwd_instead :
  assert property (@(posedge clk) disable iff (!rst_n)
    adm_fwd_valid |-> (adm_rd_release_s2 && !adm_rd_valid_s2 && !adm_rd_dep_vld_s2 &&
                       (adm_fwd_gmask == adm_rd_gmask_s2)))
  else $error("forwarded read also enters the read queue or forwards other granules");

  a_fwd_unissued :
  assert property (@(posedge clk) disable iff (!rst_n) adm_fwd_valid |-> !sch_wr_issue[adm_fwd_idx])
  else $error("forward from write %0d in its issue cycle", adm_fwd_idx);

  a_release_fwd :
  assert property (@(posedge clk) disable iff (!rst_n) adm_rd_release_s2 |-> adm_fwd_valid)
  else $error("read index released without a forward");

  // dependencies never name an entry that issues now
  a_rd_dep_live :
  assert property (@(posedge clk) disable iff (!rst_n)
    adm_rd_dep_vld_s2 |-> (adm_rd_valid_s2 && !sch_wr_issue[adm_rd_dep_idx_s2]))
  else $error("read waits for write %0d that issues now", adm_rd_dep_idx_s2);

  a_wr_dep_rd_live :
  assert property (@(posedge clk) disable iff (!rst_n) (adm_wr_dep_rd_s2 & sch_rd_issue) == '0)
  else $error("write waits for a read that issues now");

  a_wr_dep_wr_live :
  assert property (@(posedge clk) disable iff (!rst_n)
    adm_wr_dep_vld_s2 |-> (adm_wr_valid_s2 && !sch_wr_issue[adm_wr_dep_idx_s2]))
  else $error("write waits for write %0d that issues now", adm_wr_dep_idx_s2);

  // A write to a line with an unissued older write waits for it, whatever the masks.
  a_wr_line_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    (adm_wr_valid_s2 && (((wr_near_s2 ? wr_near_sel_s2 : wrq_lkp_wr_s2) & ~sch_wr_issue) != '0))
      |-> adm_wr_dep_vld_s2)
  else $error("write admitted behind an unissued write to its line without waiting");

endmodule

bind pdc_admit pdc_admit_chk #(
    .RDQ_DEPTH(RDQ_DEPTH),
    .WRQ_DEPTH(WRQ_DEPTH),
    .WRQ_IDX_W(WRQ_IDX_W),
    .RPW      (RPW)
) u_chk (.*);
