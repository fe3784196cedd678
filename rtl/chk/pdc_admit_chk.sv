// Handshake and hazard rules of pdc_admit
module pdc_admit_chk #(
    parameter int RDQ_DEPTH = 48,
    parameter int WRQ_DEPTH = 32,
    parameter int WRQ_IDX_W = 5,
    parameter int RPW       = 46
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 ch_init_done,
    input logic [          3:0] wbf_fwd_afull,
    input logic [          3:0] ch_rd_valid,
    input logic [          3:0] ch_rd_ready,
    input logic [      4*4-1:0] ch_rd_bank,
    input logic [     4*18-1:0] ch_rd_row,
    input logic [      4*5-1:0] ch_rd_line,
    input logic [      4*2-1:0] ch_rd_gmask,
    input logic [     4*10-1:0] ch_rd_slot,
    input logic [          3:0] ch_wr_valid,
    input logic [          3:0] ch_wr_ready,
    input logic [      4*4-1:0] ch_wr_bank,
    input logic [     4*18-1:0] ch_wr_row,
    input logic [      4*5-1:0] ch_wr_line,
    input logic [      4*2-1:0] ch_wr_gmask,
    input logic [    4*512-1:0] ch_wr_data,
    input logic [     4*64-1:0] ch_wr_strb,
    input logic [          3:0] ch_rd_done,
    input logic [          3:0] ch_wr_done,
    input logic [          3:0] rd_grant,
    input logic [          3:0] wr_grant,
    input logic [          3:0] rd_hold_valid,
    input logic [          3:0] wr_hold_valid,
    input logic [    4*RPW-1:0] rd_hold_data,
    input logic                 disp_open_q,
    input logic                 rdq_alloc_vld,
    input logic                 rdq_alloc_norm,
    input logic                 wrq_alloc_vld,
    input logic                 adm_wb_we,
    input logic [WRQ_IDX_W-1:0] adm_wb_idx,
    input logic                 adm_rd_valid_s2,
    input logic                 adm_rd_release_s2,
    input logic [          1:0] adm_rd_gmask_s2,
    input logic                 adm_rd_dep_vld_s2,
    input logic [WRQ_IDX_W-1:0] adm_rd_dep_idx_s2,
    input logic                 adm_wr_valid_s2,
    input logic [WRQ_IDX_W-1:0] adm_wr_idx_s2,
    input logic [RDQ_DEPTH-1:0] adm_wr_dep_rd_s2,
    input logic                 adm_wr_dep_vld_s2,
    input logic [WRQ_IDX_W-1:0] adm_wr_dep_idx_s2,
    input logic                 adm_fwd_valid,
    input logic [WRQ_IDX_W-1:0] adm_fwd_idx,
    input logic [          1:0] adm_fwd_gmask,
    input logic                 wr_near_s2,
    input logic [WRQ_DEPTH-1:0] wr_near_sel_s2,
    input logic [WRQ_DEPTH-1:0] wrq_lkp_wr_s2,
    input logic [RDQ_DEPTH-1:0] sch_rd_issue,
    input logic [WRQ_DEPTH-1:0] sch_wr_issue
);

  logic [3:0] hold_disp;

  for (genvar p = 0; p < 4; p++) begin : g_disp
    assign hold_disp[p] = rd_hold_data[p*RPW+RPW-1];
  end

  // requests hold while they wait for ready, and name at least one granule
  for (genvar p = 0; p < 4; p++) begin : g_port
    a_rd_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
      (ch_rd_valid[p] && !ch_rd_ready[p]) |=>
        (ch_rd_valid[p] && $stable(ch_rd_bank[p*4+:4]) && $stable(ch_rd_row[p*18+:18]) &&
         $stable(ch_rd_line[p*5+:5]) && $stable(ch_rd_gmask[p*2+:2]) &&
         $stable(ch_rd_slot[p*10+:10])))
    else $error("port %0d changed a waiting read request", p);

    a_wr_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
      (ch_wr_valid[p] && !ch_wr_ready[p]) |=>
        (ch_wr_valid[p] && $stable(ch_wr_bank[p*4+:4]) && $stable(ch_wr_row[p*18+:18]) &&
         $stable(ch_wr_line[p*5+:5]) && $stable(ch_wr_gmask[p*2+:2]) &&
         $stable(ch_wr_data[p*512+:512]) && $stable(ch_wr_strb[p*64+:64])))
    else $error("port %0d changed a waiting write request", p);

    a_rd_gmask :
    assert property (@(posedge clk) disable iff (!rst_n) ch_rd_valid[p] |-> (ch_rd_gmask[p*2+:2] != '0))
    else $error("port %0d sent a read access without granules", p);

    a_wr_gmask :
    assert property (@(posedge clk) disable iff (!rst_n)
      ch_wr_valid[p] |-> ((ch_wr_gmask[p*2+:2] != '0) &&
                          (ch_wr_gmask[p*2] || (ch_wr_strb[p*64+:32] == '0)) &&
                          (ch_wr_gmask[p*2+1] || (ch_wr_strb[p*64+32+:32] == '0))))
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
