`include "pdc_widths.vh"

// Same-line ordering of admission and the command queues against a ghost admission order
module pdc_queues_fv_chk #(
    parameter int RDQ_DEPTH = 48,
    parameter int WRQ_DEPTH = 32,
    parameter int RDQ_IDX_W = (RDQ_DEPTH > 1) ? $clog2(RDQ_DEPTH) : 1,
    parameter int WRQ_IDX_W = (WRQ_DEPTH > 1) ? $clog2(WRQ_DEPTH) : 1
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic [RDQ_IDX_W-1:0]                 rdq_alloc_idx,
    input logic                                 adm_rd_take_s0,
    input logic [WRQ_IDX_W-1:0]                 wrq_alloc_idx,
    input logic                                 adm_wr_take_s0,
    input logic                                 adm_rd_valid_s1,
    input logic [`PDC_BANK_W-1:0]               adm_rd_bank_s1,
    input logic [`PDC_ROW_W-1:0]                adm_rd_row_s1,
    input logic [`PDC_LINE_COL_W-1:0]           adm_rd_line_s1,
    input logic [`PDC_GMASK_W-1:0]              adm_rd_gmask_s1,
    input logic                                 adm_wr_valid_s1,
    input logic [`PDC_BANK_W-1:0]               adm_wr_bank_s1,
    input logic [`PDC_ROW_W-1:0]                adm_wr_row_s1,
    input logic [`PDC_LINE_COL_W-1:0]           adm_wr_line_s1,
    input logic [`PDC_GMASK_W-1:0]              adm_wr_gmask_s1,
    input logic                                 adm_wb_we,
    input logic [`PDC_LINE_MASK_W-1:0]          adm_wb_strb,
    input logic                                 adm_rd_valid_s2,
    input logic                                 adm_rd_release_s2,
    input logic [RDQ_IDX_W-1:0]                 adm_rd_idx_s2,
    input logic                                 adm_wr_valid_s2,
    input logic [WRQ_IDX_W-1:0]                 adm_wr_idx_s2,
    input logic                                 adm_fwd_valid,
    input logic [WRQ_IDX_W-1:0]                 adm_fwd_idx,
    input logic [`PDC_GMASK_W-1:0]              adm_fwd_gmask,
    input logic [RDQ_DEPTH-1:0]                 rdq_vld,
    input logic [RDQ_DEPTH-1:0]                 rdq_dep_clr,
    input logic [WRQ_DEPTH-1:0]                 wrq_vld,
    input logic [WRQ_DEPTH-1:0]                 wrq_dep_clr,
    input logic [RDQ_DEPTH-1:0]                 rd_dep_vld,
    input logic [RDQ_DEPTH*WRQ_IDX_W-1:0]       rd_dep_idx,
    input logic [WRQ_DEPTH*RDQ_DEPTH-1:0]       wr_dep_rd,
    input logic [WRQ_DEPTH-1:0]                 wr_dep_vld,
    input logic [WRQ_DEPTH*WRQ_IDX_W-1:0]       wr_dep_idx,
    input logic [RDQ_DEPTH-1:0]                 sch_rd_issue,
    input logic [WRQ_DEPTH-1:0]                 sch_wr_issue,
    input logic                                 rdq_alloc_vld,
    input logic                                 wrq_alloc_vld,
    input logic [RDQ_DEPTH-1:0]                 rd_busy,
    input logic [WRQ_DEPTH-1:0]                 wr_busy,
    input logic [RDQ_DEPTH*`PDC_BANK_W-1:0]     rdq_bank,
    input logic [RDQ_DEPTH*`PDC_ROW_W-1:0]      rdq_row,
    input logic [RDQ_DEPTH*`PDC_LINE_COL_W-1:0] rdq_line,
    input logic [RDQ_DEPTH*`PDC_GMASK_W-1:0]    rdq_gmask,
    input logic [WRQ_DEPTH*`PDC_BANK_W-1:0]     wrq_bank,
    input logic [WRQ_DEPTH*`PDC_ROW_W-1:0]      wrq_row,
    input logic [WRQ_DEPTH*`PDC_LINE_COL_W-1:0] wrq_line,
    input logic [WRQ_DEPTH*`PDC_GMASK_W-1:0]    wrq_gmask,
    input logic [WRQ_DEPTH*`PDC_GMASK_W-1:0]    wrq_full,
    input logic [WRQ_DEPTH-1:0]                 wr_young_line,
    input logic [WRQ_DEPTH*`PDC_GMASK_W-1:0]    wr_young_gran,
    input logic [WRQ_DEPTH-1:0]                 wbf_free
);

  // Slots 0..RDQ_DEPTH-1 are read entries and RDQ_DEPTH..RDQ_DEPTH+WRQ_DEPTH-1 write entries, each from its _s1 admission
  // until its issue, or until its forward for a read.
  localparam int NUM_SLOTS = RDQ_DEPTH + WRQ_DEPTH;
  localparam int SLOT_IDX_W = $clog2(NUM_SLOTS);
  localparam int BANK_W = `PDC_BANK_W;
  localparam int ROW_W = `PDC_ROW_W;
  localparam int LINE_W = `PDC_LINE_COL_W;
  localparam int GMASK_W = `PDC_GMASK_W;
  localparam int MASK_W = `PDC_MASK_W;
  localparam int AW = BANK_W + ROW_W + LINE_W;

  function automatic logic [SLOT_IDX_W-1:0] rd_slot(input logic [RDQ_IDX_W-1:0] idx);
    return SLOT_IDX_W'(idx);
  endfunction

  function automatic logic [SLOT_IDX_W-1:0] wr_slot(input logic [WRQ_IDX_W-1:0] idx);
    return SLOT_IDX_W'(RDQ_DEPTH) + SLOT_IDX_W'(idx);
  endfunction

  // ghost pipeline
  logic                  rd_v_s1_q;
  logic [          RDQ_IDX_W-1:0] rd_idx_s1_q;
  logic                  rd_v_s2_q;
  logic [          RDQ_IDX_W-1:0] rd_idx_s2_q;
  logic                  wr_v_s1_q;
  logic [          WRQ_IDX_W-1:0] wr_idx_s1_q;
  logic                  wr_v_s2_q;
  logic [          WRQ_IDX_W-1:0] wr_idx_s2_q;

  // ghost entries
  logic [         NUM_SLOTS-1:0] live_q;
  logic [         NUM_SLOTS-1:0] queued_q;
  logic [NUM_SLOTS-1:0][NUM_SLOTS-1:0] older_q;
  logic [NUM_SLOTS-1:0][AW-1:0] addr_q;
  logic [NUM_SLOTS-1:0][GMASK_W-1:0] gmask_q;
  logic [WRQ_DEPTH-1:0][GMASK_W-1:0] full_q;
  logic [         NUM_SLOTS-1:0] live_d;
  logic [         NUM_SLOTS-1:0] queued_d;
  logic [NUM_SLOTS-1:0][NUM_SLOTS-1:0] older_d;
  logic [         NUM_SLOTS-1:0] gone;
  logic [         NUM_SLOTS-1:0] rd_new;
  logic [         NUM_SLOTS-1:0] wr_new;

  always_comb begin
    gone = {sch_wr_issue, sch_rd_issue};
    if (rd_v_s2_q && adm_rd_release_s2) gone[rd_slot(rd_idx_s2_q)] = 1'b1;
    rd_new = '0;
    if (rd_v_s1_q) rd_new[rd_slot(rd_idx_s1_q)] = 1'b1;
    wr_new = '0;
    if (wr_v_s1_q) wr_new[wr_slot(wr_idx_s1_q)] = 1'b1;

    live_d = (live_q & ~gone) | rd_new | wr_new;
    queued_d = queued_q & ~gone;
    if (adm_rd_valid_s2) queued_d[rd_slot(adm_rd_idx_s2)] = 1'b1;
    if (adm_wr_valid_s2) queued_d[wr_slot(adm_wr_idx_s2)] = 1'b1;

    // A new slot is younger than every live one, and the read of the same cycle comes first.
    for (int x = 0; x < NUM_SLOTS; x++) begin
      older_d[x] = older_q[x] & ~(rd_new | wr_new);
      if (rd_new[x]) older_d[x] = live_q;
      if (wr_new[x]) older_d[x] = live_q | rd_new;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_v_s1_q <= 1'b0;
      rd_v_s2_q <= 1'b0;
      wr_v_s1_q <= 1'b0;
      wr_v_s2_q <= 1'b0;
      live_q    <= '0;
      queued_q  <= '0;
      older_q   <= '0;
    end else begin
      rd_v_s1_q <= adm_rd_take_s0;
      rd_v_s2_q <= rd_v_s1_q;
      wr_v_s1_q <= adm_wr_take_s0;
      wr_v_s2_q <= wr_v_s1_q;
      live_q    <= live_d;
      queued_q  <= queued_d;
      older_q   <= older_d;
    end
  end

  always_ff @(posedge clk) begin
    if (adm_rd_take_s0) rd_idx_s1_q <= rdq_alloc_idx;
    if (adm_wr_take_s0) wr_idx_s1_q <= wrq_alloc_idx;
    rd_idx_s2_q <= rd_idx_s1_q;
    wr_idx_s2_q <= wr_idx_s1_q;
    if (rd_v_s1_q) begin
      addr_q[rd_slot(rd_idx_s1_q)]  <= {adm_rd_bank_s1, adm_rd_row_s1, adm_rd_line_s1};
      gmask_q[rd_slot(rd_idx_s1_q)] <= adm_rd_gmask_s1;
    end
    if (wr_v_s1_q) begin
      addr_q[wr_slot(wr_idx_s1_q)]  <= {adm_wr_bank_s1, adm_wr_row_s1, adm_wr_line_s1};
      gmask_q[wr_slot(wr_idx_s1_q)] <= adm_wr_gmask_s1;
      full_q[wr_idx_s1_q] <= {adm_wr_gmask_s1[1] && (&adm_wb_strb[MASK_W+:MASK_W]),
                              adm_wr_gmask_s1[0] && (&adm_wb_strb[0+:MASK_W])};
    end
  end

  // issued writes waiting for their free pulse
  logic [WRQ_DEPTH-1:0] free_due_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) free_due_q <= '0;
    else free_due_q <= (free_due_q & ~wbf_free) | sch_wr_issue;
  end

  // order relations
  logic [NUM_SLOTS-1:0][WRQ_DEPTH-1:0] wr_before;
  logic [NUM_SLOTS-1:0][WRQ_DEPTH-1:0] wr_youngest;
  logic [WRQ_DEPTH-1:0][WRQ_DEPTH-1:0] wr_younger;
  logic [NUM_SLOTS-1:0][NUM_SLOTS-1:0] conflict;
  logic [NUM_SLOTS-1:0]        has_older;
  logic [NUM_SLOTS-1:0]        dep_clr;

  assign dep_clr = {wrq_dep_clr, rdq_dep_clr};

  // Two writes to one line always conflict, a read and a write where their masks overlap.
  always_comb begin
    for (int x = 0; x < NUM_SLOTS; x++) begin
      for (int y = 0; y < NUM_SLOTS; y++) begin
        conflict[x][y] = live_q[y] && older_q[x][y] && (addr_q[x] == addr_q[y]) &&
                         (((x >= RDQ_DEPTH) && (y >= RDQ_DEPTH)) ||
                          (((x >= RDQ_DEPTH) != (y >= RDQ_DEPTH)) && ((gmask_q[x] & gmask_q[y]) != '0)));
      end
      for (int w = 0; w < WRQ_DEPTH; w++) begin
        wr_before[x][w] = conflict[x][RDQ_DEPTH+w];
      end
      has_older[x] = |(older_q[x] & live_q);
    end
    for (int w = 0; w < WRQ_DEPTH; w++) begin
      for (int v = 0; v < WRQ_DEPTH; v++) begin
        wr_younger[w][v] = older_q[RDQ_DEPTH+v][RDQ_DEPTH+w];
      end
    end
    for (int x = 0; x < NUM_SLOTS; x++) begin
      for (int w = 0; w < WRQ_DEPTH; w++) begin
        wr_youngest[x][w] = wr_before[x][w] && ((wr_before[x] & wr_younger[w]) == '0);
      end
    end
  end

  // properties
  logic ok_pipe;
  logic ok_queued;
  logic ok_rd_dep;
  logic ok_wr_dep;
  logic ok_rd_ready;
  logic ok_wr_ready;
  logic ok_forward;
  logic ok_wr_order;
  logic ok_oldest;
  logic ok_free;
  logic ok_alloc;
  logic ok_ghost;
  logic ok_fields;
  logic ok_youngest;
  logic ok_dep_clr;
  logic [WRQ_DEPTH-1:0] wr_newer;
  logic [WRQ_DEPTH-1:0][GMASK_W-1:0] wr_newer_gran;

  always_comb begin
    ok_pipe = (adm_rd_valid_s1 == rd_v_s1_q) && (adm_wr_valid_s1 == wr_v_s1_q) &&
              (adm_wb_we == wr_v_s1_q) &&
              ((adm_rd_valid_s2 || adm_rd_release_s2) == rd_v_s2_q) &&
              !(adm_rd_valid_s2 && adm_rd_release_s2) &&
              (!rd_v_s2_q || (adm_rd_idx_s2 == rd_idx_s2_q)) &&
              (adm_wr_valid_s2 == wr_v_s2_q) &&
              (!wr_v_s2_q || (adm_wr_idx_s2 == wr_idx_s2_q));
    ok_queued = (rdq_vld == queued_q[RDQ_DEPTH-1:0]) && (wrq_vld == queued_q[NUM_SLOTS-1:RDQ_DEPTH]);

    // a queued read waits exactly for the youngest older write that overlaps its mask
    ok_rd_dep = 1'b1;
    ok_rd_ready = 1'b1;
    for (int r = 0; r < RDQ_DEPTH; r++) begin
      if (rdq_vld[r]) begin
        if (rd_dep_vld[r] != (wr_youngest[r] != '0)) ok_rd_dep = 1'b0;
        if (rd_dep_vld[r] && !(wrq_vld[rd_dep_idx[r*WRQ_IDX_W+:WRQ_IDX_W]] &&
                               wr_youngest[r][rd_dep_idx[r*WRQ_IDX_W+:WRQ_IDX_W]])) ok_rd_dep = 1'b0;
        if (rdq_dep_clr[r] && (wr_before[r] != '0)) ok_rd_ready = 1'b0;
      end
    end

    // a queued write waits for every older overlapping read and the youngest older write of its line
    ok_wr_dep = 1'b1;
    ok_wr_ready = 1'b1;
    for (int w = 0; w < WRQ_DEPTH; w++) begin
      if (wrq_vld[w]) begin
        if (wr_dep_rd[w*RDQ_DEPTH+:RDQ_DEPTH] != conflict[RDQ_DEPTH+w][RDQ_DEPTH-1:0]) ok_wr_dep = 1'b0;
        if ((wr_dep_rd[w*RDQ_DEPTH+:RDQ_DEPTH] & ~rdq_vld) != '0) ok_wr_dep = 1'b0;
        if (wr_dep_vld[w] != (wr_youngest[RDQ_DEPTH+w] != '0)) ok_wr_dep = 1'b0;
        if (wr_dep_vld[w] && !(wrq_vld[wr_dep_idx[w*WRQ_IDX_W+:WRQ_IDX_W]] &&
                               wr_youngest[RDQ_DEPTH+w][wr_dep_idx[w*WRQ_IDX_W+:WRQ_IDX_W]])) ok_wr_dep = 1'b0;
        if (wrq_dep_clr[w] && (conflict[RDQ_DEPTH+w] != '0)) ok_wr_ready = 1'b0;
      end
    end

    // Forwards come from the youngest older overlapping write, only when it writes every byte
    // of every granule of the read, and never from a write that issues now.
    ok_forward = !adm_fwd_valid ||
                 (rd_v_s2_q && wr_youngest[rd_idx_s2_q][adm_fwd_idx] &&
                  (adm_fwd_gmask == gmask_q[rd_idx_s2_q]) &&
                  ((gmask_q[rd_idx_s2_q] & ~full_q[adm_fwd_idx]) == '0) &&
                  !sch_wr_issue[adm_fwd_idx]);

    ok_wr_order = 1'b1;
    for (int w = 0; w < WRQ_DEPTH; w++) begin
      if (sch_wr_issue[w] && (wr_before[RDQ_DEPTH+w] != '0)) ok_wr_order = 1'b0;
    end

    // the oldest queued entry is free to go
    ok_oldest = 1'b1;
    for (int x = 0; x < NUM_SLOTS; x++) begin
      if (queued_q[x] && !has_older[x] && !dep_clr[x]) ok_oldest = 1'b0;
    end

    // the write buffer frees only issued writes
    ok_free = (wbf_free & ~free_due_q) == '0;
  end

  // Invariants below tie the queue state to the ghost entries. They make the ordering proof
  // inductive, and in simulation they catch a corrupted entry before it reorders anything.
  always_comb begin
    // an index is busy from its take until it leaves, and the offered index is free
    ok_alloc = !(rd_v_s1_q && live_q[rd_slot(rd_idx_s1_q)]) &&
               !(wr_v_s1_q && live_q[wr_slot(wr_idx_s1_q)]) &&
               !(wr_v_s1_q && free_due_q[wr_idx_s1_q]) &&
               !(rdq_alloc_vld && rd_busy[rdq_alloc_idx]) &&
               !(wrq_alloc_vld && wr_busy[wrq_alloc_idx]) &&
               ((live_q[NUM_SLOTS-1:RDQ_DEPTH] & free_due_q) == '0);
    for (int r = 0; r < RDQ_DEPTH; r++) begin
      if (rd_busy[r] != (live_q[r] || (rd_v_s1_q && (int'(rd_idx_s1_q) == r)))) ok_alloc = 1'b0;
    end
    for (int w = 0; w < WRQ_DEPTH; w++) begin
      if (wr_busy[w] != (live_q[RDQ_DEPTH+w] || free_due_q[w] || (wr_v_s1_q && (int'(wr_idx_s1_q) == w))))
        ok_alloc = 1'b0;
    end

    // queued entries are live, the one in _s2 is live and not queued yet, and live entries
    // are in a strict order
    ok_ghost = ((queued_q & ~live_q) == '0);
    for (int r = 0; r < RDQ_DEPTH; r++) begin
      if ((live_q[r] && !queued_q[r]) != (rd_v_s2_q && (int'(rd_idx_s2_q) == r))) ok_ghost = 1'b0;
    end
    for (int w = 0; w < WRQ_DEPTH; w++) begin
      if ((live_q[RDQ_DEPTH+w] && !queued_q[RDQ_DEPTH+w]) != (wr_v_s2_q && (int'(wr_idx_s2_q) == w)))
        ok_ghost = 1'b0;
    end
    if (rd_v_s2_q && wr_v_s2_q && !older_q[wr_slot(wr_idx_s2_q)][rd_slot(rd_idx_s2_q)])
      ok_ghost = 1'b0;
    for (int x = 0; x < NUM_SLOTS; x++) begin
      if (live_q[x] && !queued_q[x] && ((queued_q & ~older_q[x]) != '0)) ok_ghost = 1'b0;
      if (live_q[x] && older_q[x][x]) ok_ghost = 1'b0;
      for (int y = 0; y < NUM_SLOTS; y++) begin
        if (live_q[x] && live_q[y] && (x != y) && (older_q[x][y] == older_q[y][x])) ok_ghost = 1'b0;
        if (live_q[x] && live_q[y] && older_q[x][y] && ((older_q[y] & live_q & ~older_q[x]) != '0))
          ok_ghost = 1'b0;
      end
    end

    // queued fields match the admitted access
    ok_fields = 1'b1;
    for (int r = 0; r < RDQ_DEPTH; r++) begin
      if (queued_q[r] &&
          (({rdq_bank[r*BANK_W+:BANK_W], rdq_row[r*ROW_W+:ROW_W], rdq_line[r*LINE_W+:LINE_W]}
            != addr_q[r]) ||
           (rdq_gmask[r*GMASK_W+:GMASK_W] != gmask_q[r])))
        ok_fields = 1'b0;
    end
    for (int w = 0; w < WRQ_DEPTH; w++) begin
      if (queued_q[RDQ_DEPTH+w] &&
          (({wrq_bank[w*BANK_W+:BANK_W], wrq_row[w*ROW_W+:ROW_W], wrq_line[w*LINE_W+:LINE_W]}
            != addr_q[RDQ_DEPTH+w]) ||
           (wrq_gmask[w*GMASK_W+:GMASK_W] != gmask_q[RDQ_DEPTH+w]) ||
           (wrq_full[w*GMASK_W+:GMASK_W] != full_q[w])))
        ok_fields = 1'b0;
    end

    // A queued write is the youngest of its line unless a younger one to the line is queued,
    // and the youngest of a granule of its mask unless a younger one with that granule is.
    ok_youngest = 1'b1;
    for (int w = 0; w < WRQ_DEPTH; w++) begin
      wr_newer[w] = 1'b0;
      wr_newer_gran[w] = '0;
      for (int v = 0; v < WRQ_DEPTH; v++) begin
        if (queued_q[RDQ_DEPTH+v] && (v != w) && older_q[RDQ_DEPTH+v][RDQ_DEPTH+w] &&
            (addr_q[RDQ_DEPTH+v] == addr_q[RDQ_DEPTH+w])) begin
          wr_newer[w] = 1'b1;
          wr_newer_gran[w] = wr_newer_gran[w] | gmask_q[RDQ_DEPTH+v];
        end
      end
      if (queued_q[RDQ_DEPTH+w] && ((wr_young_line[w] == wr_newer[w]) ||
                                    (wr_young_gran[w*GMASK_W+:GMASK_W]
                                     != (gmask_q[RDQ_DEPTH+w] & ~wr_newer_gran[w]))))
        ok_youngest = 1'b0;
    end

    // the registered ready bit of a write follows its dependencies
    ok_dep_clr = 1'b1;
    for (int w = 0; w < WRQ_DEPTH; w++) begin
      if (wrq_dep_clr[w] != ((wr_dep_rd[w*RDQ_DEPTH+:RDQ_DEPTH] == '0) && !wr_dep_vld[w])) ok_dep_clr = 1'b0;
    end
  end

`ifndef FORMAL
  a_fv_pipe :
  assert property (@(posedge clk) disable iff (!rst_n) ok_pipe)
  else $error("admission pipeline differs from the ghost _s1/_s2 view");

  a_fv_queued :
  assert property (@(posedge clk) disable iff (!rst_n) ok_queued)
  else $error("queue valid bits differ from the ghost queued entries");

  a_fv_rd_dep :
  assert property (@(posedge clk) disable iff (!rst_n) ok_rd_dep)
  else $error("a read does not wait for exactly the youngest older write that overlaps it");

  a_fv_wr_dep :
  assert property (@(posedge clk) disable iff (!rst_n) ok_wr_dep)
  else $error("a write does not wait for exactly its overlapping older reads and the youngest older write of its line");

  a_fv_rd_ready :
  assert property (@(posedge clk) disable iff (!rst_n) ok_rd_ready)
  else $error("a read is issuable while an older overlapping write is unissued");

  a_fv_wr_ready :
  assert property (@(posedge clk) disable iff (!rst_n) ok_wr_ready)
  else $error("a write is issuable while an older write to its line or overlapping read is unissued");

  a_fv_forward :
  assert property (@(posedge clk) disable iff (!rst_n) ok_forward)
  else $error("forward from write %0d, which is not the youngest older write covering the read", adm_fwd_idx);

  a_fv_wr_order :
  assert property (@(posedge clk) disable iff (!rst_n) ok_wr_order)
  else $error("writes to one line issue out of admission order");

  a_fv_oldest :
  assert property (@(posedge clk) disable iff (!rst_n) ok_oldest)
  else $error("the oldest queued entry has a dependency");

  a_fv_free :
  assert property (@(posedge clk) disable iff (!rst_n) ok_free)
  else $error("write buffer frees an index that has not issued");

  a_fv_alloc :
  assert property (@(posedge clk) disable iff (!rst_n) ok_alloc)
  else $error("queue index allocation differs from the ghost entries");

  a_fv_ghost :
  assert property (@(posedge clk) disable iff (!rst_n) ok_ghost)
  else $error("ghost admission state is inconsistent");

  a_fv_fields :
  assert property (@(posedge clk) disable iff (!rst_n) ok_fields)
  else $error("a queued entry holds another access than the one admitted");

  a_fv_youngest :
  assert property (@(posedge clk) disable iff (!rst_n) ok_youngest)
  else $error("youngest-write bits differ from the ghost order");

  a_fv_dep_clr :
  assert property (@(posedge clk) disable iff (!rst_n) ok_dep_clr)
  else $error("registered write ready bit differs from its dependencies");
`endif

endmodule

`ifndef FORMAL
bind pdc_channel pdc_queues_fv_chk #(
    .RDQ_DEPTH(RDQ_DEPTH),
    .WRQ_DEPTH(WRQ_DEPTH),
    .RDQ_IDX_W(RI),
    .WRQ_IDX_W(WI)
) u_queues_fv_chk (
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
    .rd_dep_vld       (u_rd_queue.rdq_dep_vld_q),
    .rd_dep_idx       (u_rd_queue.rdq_dep_idx_q),
    .wr_dep_rd        (u_wr_queue.wrq_dep_rd_q),
    .wr_dep_vld       (u_wr_queue.wrq_dep_wr_vld_q),
    .wr_dep_idx       (u_wr_queue.wrq_dep_wr_idx_q),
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
`endif
