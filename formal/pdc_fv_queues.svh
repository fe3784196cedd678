// Admission and the two command queues, included by the formal wrappers
//
// The wrapper declares the port requests (rd_addr, rd_gmask, wr_addr, wr_gmask and wr_full of two
// bits per port), cfg, ch_init_done, wbf_fwd_afull, wbf_free and the sch_* signals of the
// scheduler, with N, M, RI and WI, before it includes this file.

  // reset in the first cycle only
  logic first_q = 1'b1;

  always_ff @(posedge clk) first_q <= 1'b0;

  always_comb begin
    assume (rst_n == !first_q);
  end

  // port requests
  logic [      3:0] ch_rd_valid;
  logic [      3:0] ch_rd_ready;
  logic [   4*4-1:0] ch_rd_bank;
  logic [  4*18-1:0] ch_rd_row;
  logic [   4*5-1:0] ch_rd_line;
  logic [   4*2-1:0] ch_rd_gmask;
  logic [   4*2-1:0] ch_rd_urg;
  logic [      3:0] ch_rd_disp;
  logic [      3:0] ch_rd_done;
  logic [      3:0] ch_wr_valid;
  logic [      3:0] ch_wr_ready;
  logic [   4*4-1:0] ch_wr_bank;
  logic [  4*18-1:0] ch_wr_row;
  logic [   4*5-1:0] ch_wr_line;
  logic [   4*2-1:0] ch_wr_gmask;
  logic [  4*64-1:0] ch_wr_strb;
  logic [   4*2-1:0] ch_wr_urg;
  logic [      3:0] ch_wr_done;

  // The address set is ADDR_W bits per request: bank bit 0, with four bits also bank bit 3
  // (so banks 0, 1, 8 and 9 in two bank groups), then one row and one line bit. Each request
  // also names one or both granules of its line, and a write granule has every strobe or only
  // the lower half.
  always_comb begin
    ch_rd_valid = '0;
    ch_rd_bank  = '0;
    ch_rd_row   = '0;
    ch_rd_line  = '0;
    ch_rd_gmask = '0;
    ch_rd_urg   = '0;
    ch_rd_disp  = '0;
    ch_wr_valid = '0;
    ch_wr_bank  = '0;
    ch_wr_row   = '0;
    ch_wr_line  = '0;
    ch_wr_gmask = '0;
    ch_wr_strb  = '0;
    ch_wr_urg   = '0;
    for (int p = 0; p < PORTS; p++) begin
      ch_rd_valid[p]       = rd_valid[p];
      ch_rd_bank[p*4]      = rd_addr[p*ADDR_W];
      ch_rd_row[p*18]      = rd_addr[p*ADDR_W+ADDR_W-2];
      ch_rd_line[p*5]      = rd_addr[p*ADDR_W+ADDR_W-1];
      ch_rd_gmask[p*2+:2]  = rd_gmask[p*2+:2];
      ch_rd_urg[p*2+:2]    = rd_urg[p*2+:2];
      ch_rd_disp[p]        = rd_disp[p];
      ch_wr_valid[p]       = wr_valid[p];
      ch_wr_bank[p*4]      = wr_addr[p*ADDR_W];
      ch_wr_row[p*18]      = wr_addr[p*ADDR_W+ADDR_W-2];
      ch_wr_line[p*5]      = wr_addr[p*ADDR_W+ADDR_W-1];
      ch_wr_gmask[p*2+:2]  = wr_gmask[p*2+:2];
      for (int g = 0; g < 2; g++) begin
        if (wr_gmask[p*2+g]) ch_wr_strb[p*64+g*32+:32] = wr_full[p*2+g] ? 32'hffff_ffff : 32'h0000_ffff;
      end
      ch_wr_urg[p*2+:2]    = wr_urg[p*2+:2];
      if (ADDR_W > 3) begin
        ch_rd_bank[p*4+3] = rd_addr[p*ADDR_W+1];
        ch_wr_bank[p*4+3] = wr_addr[p*ADDR_W+1];
      end
    end
  end

  // between admission and the queues
  logic                 rdq_alloc_vld;
  logic                 rdq_alloc_norm;
  logic [       RI-1:0] rdq_alloc_idx;
  logic                 adm_rd_take_s0;
  logic                 wrq_alloc_vld;
  logic [       WI-1:0] wrq_alloc_idx;
  logic                 adm_wr_take_s0;
  logic                 adm_rd_valid_s1;
  logic [          3:0] adm_rd_bank_s1;
  logic [         17:0] adm_rd_row_s1;
  logic [          4:0] adm_rd_line_s1;
  logic [          1:0] adm_rd_gmask_s1;
  logic                 adm_wr_valid_s1;
  logic [          3:0] adm_wr_bank_s1;
  logic [         17:0] adm_wr_row_s1;
  logic [          4:0] adm_wr_line_s1;
  logic [          1:0] adm_wr_gmask_s1;
  logic [        N-1:0] rdq_lkp_wr_s2;
  logic [        M-1:0] wrq_lkp_rd_s2;
  logic                 wrq_lkp_rd_full_s2;
  logic [        M-1:0] wrq_lkp_wr_s2;
  logic [        M-1:0] wrq_lkp_gran_s2;
  logic                 adm_rd_valid_s2;
  logic                 adm_rd_release_s2;
  logic [       RI-1:0] adm_rd_idx_s2;
  logic [          3:0] adm_rd_bank_s2;
  logic [         17:0] adm_rd_row_s2;
  logic [          4:0] adm_rd_line_s2;
  logic [          1:0] adm_rd_gmask_s2;
  logic [         13:0] adm_rd_tag_s2;
  logic [          1:0] adm_rd_urg_s2;
  logic                 adm_rd_disp_s2;
  logic [         15:0] adm_rd_age_s2;
  logic                 adm_rd_dep_vld_s2;
  logic [       WI-1:0] adm_rd_dep_idx_s2;
  logic                 adm_wr_valid_s2;
  logic [       WI-1:0] adm_wr_idx_s2;
  logic [          3:0] adm_wr_bank_s2;
  logic [         17:0] adm_wr_row_s2;
  logic [          4:0] adm_wr_line_s2;
  logic [          1:0] adm_wr_gmask_s2;
  logic [          1:0] adm_wr_urg_s2;
  logic [          1:0] adm_wr_full_s2;
  logic [         15:0] adm_wr_age_s2;
  logic [        N-1:0] adm_wr_dep_rd_s2;
  logic                 adm_wr_dep_vld_s2;
  logic [       WI-1:0] adm_wr_dep_idx_s2;
  logic [        M-1:0] adm_wr_young_s2;
  logic                 adm_flush_valid_s2;
  logic [       WI-1:0] adm_flush_idx_s2;
  logic                 adm_wb_we;
  logic [       WI-1:0] adm_wb_idx;
  logic [          1:0] adm_wb_gmask;
  logic [        511:0] adm_wb_data;
  logic [         63:0] adm_wb_strb;
  logic                 adm_fwd_valid;
  logic [       WI-1:0] adm_fwd_idx;
  logic [          1:0] adm_fwd_gmask;
  logic [         13:0] adm_fwd_tag;
  logic                 adm_pending;

  // queue state seen by the scheduler
  logic [        N-1:0] rdq_vld;
  logic [        N-1:0] rdq_dep_clr;
  logic [      N*4-1:0] rdq_bank;
  logic [     N*18-1:0] rdq_row;
  logic [      N*5-1:0] rdq_line;
  logic [      N*2-1:0] rdq_gmask;
  logic [     N*14-1:0] rdq_tag;
  logic [        N-1:0] rdq_hit;
  logic [        N-1:0] rdq_crit;
  logic [        N-1:0] rdq_prom;
  logic [      N*2-1:0] rdq_urg;
  logic [      N*N-1:0] rdq_older;
  logic [$clog2(N+1)-1:0] rdq_count;
  logic [        M-1:0] wrq_vld;
  logic [        M-1:0] wrq_dep_clr;
  logic [      M*4-1:0] wrq_bank;
  logic [     M*18-1:0] wrq_row;
  logic [      M*5-1:0] wrq_line;
  logic [      M*2-1:0] wrq_gmask;
  logic [        M-1:0] wrq_hit;
  logic [        M-1:0] wrq_prom;
  logic [      M*2-1:0] wrq_urg;
  logic [      M*2-1:0] wrq_full;
  logic [        M-1:0] wrq_flush;
  logic [      M*M-1:0] wrq_older;
  logic [$clog2(M+1)-1:0] wrq_count;

  pdc_admit #(
      .RDQ_DEPTH(N),
      .WRQ_DEPTH(M)
  ) u_admit (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg               (cfg),
      .ch_init_done      (ch_init_done),
      .qos_over          (qos_over),
      .wbf_fwd_afull     ({4{wbf_fwd_afull}}),
      .ch_rd_valid       (ch_rd_valid),
      .ch_rd_ready       (ch_rd_ready),
      .ch_rd_bank        (ch_rd_bank),
      .ch_rd_row         (ch_rd_row),
      .ch_rd_line        (ch_rd_line),
      .ch_rd_gmask       (ch_rd_gmask),
      .ch_rd_slot        ('0),
      .ch_rd_urg         (ch_rd_urg),
      .ch_rd_disp        (ch_rd_disp),
      .ch_rd_done        (ch_rd_done),
      .ch_wr_valid       (ch_wr_valid),
      .ch_wr_ready       (ch_wr_ready),
      .ch_wr_bank        (ch_wr_bank),
      .ch_wr_row         (ch_wr_row),
      .ch_wr_line        (ch_wr_line),
      .ch_wr_gmask       (ch_wr_gmask),
      .ch_wr_data        ('0),
      .ch_wr_strb        (ch_wr_strb),
      .ch_wr_urg         (ch_wr_urg),
      .ch_wr_done        (ch_wr_done),
      .adm_pending       (adm_pending),
      .rdq_alloc_vld     (rdq_alloc_vld),
      .rdq_alloc_norm    (rdq_alloc_norm),
      .rdq_alloc_idx     (rdq_alloc_idx),
      .adm_rd_take_s0    (adm_rd_take_s0),
      .wrq_alloc_vld     (wrq_alloc_vld),
      .wrq_alloc_idx     (wrq_alloc_idx),
      .adm_wr_take_s0    (adm_wr_take_s0),
      .adm_rd_valid_s1   (adm_rd_valid_s1),
      .adm_rd_bank_s1    (adm_rd_bank_s1),
      .adm_rd_row_s1     (adm_rd_row_s1),
      .adm_rd_line_s1    (adm_rd_line_s1),
      .adm_rd_gmask_s1   (adm_rd_gmask_s1),
      .adm_wr_valid_s1   (adm_wr_valid_s1),
      .adm_wr_bank_s1    (adm_wr_bank_s1),
      .adm_wr_row_s1     (adm_wr_row_s1),
      .adm_wr_line_s1    (adm_wr_line_s1),
      .adm_wr_gmask_s1   (adm_wr_gmask_s1),
      .rdq_lkp_wr_s2     (rdq_lkp_wr_s2),
      .wrq_lkp_rd_s2     (wrq_lkp_rd_s2),
      .wrq_lkp_rd_full_s2(wrq_lkp_rd_full_s2),
      .wrq_lkp_wr_s2     (wrq_lkp_wr_s2),
      .wrq_lkp_gran_s2   (wrq_lkp_gran_s2),
      .adm_rd_valid_s2   (adm_rd_valid_s2),
      .adm_rd_release_s2 (adm_rd_release_s2),
      .adm_rd_idx_s2     (adm_rd_idx_s2),
      .adm_rd_bank_s2    (adm_rd_bank_s2),
      .adm_rd_row_s2     (adm_rd_row_s2),
      .adm_rd_line_s2    (adm_rd_line_s2),
      .adm_rd_gmask_s2   (adm_rd_gmask_s2),
      .adm_rd_tag_s2     (adm_rd_tag_s2),
      .adm_rd_urg_s2     (adm_rd_urg_s2),
      .adm_rd_disp_s2    (adm_rd_disp_s2),
      .adm_rd_age_s2     (adm_rd_age_s2),
      .adm_rd_dep_vld_s2 (adm_rd_dep_vld_s2),
      .adm_rd_dep_idx_s2 (adm_rd_dep_idx_s2),
      .adm_wr_valid_s2   (adm_wr_valid_s2),
      .adm_wr_idx_s2     (adm_wr_idx_s2),
      .adm_wr_bank_s2    (adm_wr_bank_s2),
      .adm_wr_row_s2     (adm_wr_row_s2),
      .adm_wr_line_s2    (adm_wr_line_s2),
      .adm_wr_gmask_s2   (adm_wr_gmask_s2),
      .adm_wr_urg_s2     (adm_wr_urg_s2),
      .adm_wr_full_s2    (adm_wr_full_s2),
      .adm_wr_age_s2     (adm_wr_age_s2),
      .adm_wr_dep_rd_s2  (adm_wr_dep_rd_s2),
      .adm_wr_dep_vld_s2 (adm_wr_dep_vld_s2),
      .adm_wr_dep_idx_s2 (adm_wr_dep_idx_s2),
      .adm_wr_young_s2   (adm_wr_young_s2),
      .adm_flush_valid_s2(adm_flush_valid_s2),
      .adm_flush_idx_s2  (adm_flush_idx_s2),
      .adm_wb_we         (adm_wb_we),
      .adm_wb_idx        (adm_wb_idx),
      .adm_wb_gmask      (adm_wb_gmask),
      .adm_wb_data       (adm_wb_data),
      .adm_wb_strb       (adm_wb_strb),
      .adm_fwd_valid     (adm_fwd_valid),
      .adm_fwd_idx       (adm_fwd_idx),
      .adm_fwd_gmask     (adm_fwd_gmask),
      .adm_fwd_tag       (adm_fwd_tag),
      .sch_rd_issue      (sch_rd_issue),
      .sch_wr_issue      (sch_wr_issue)
  );

  pdc_rd_queue #(
      .RDQ_DEPTH(N),
      .RDQ_CRIT (RDQ_CRIT),
      .WRQ_DEPTH(M)
  ) u_rd_queue (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg              (cfg),
      .wake_lat         ('0),
      .rdq_alloc_vld    (rdq_alloc_vld),
      .rdq_alloc_norm   (rdq_alloc_norm),
      .rdq_alloc_idx    (rdq_alloc_idx),
      .adm_rd_take_s0   (adm_rd_take_s0),
      .adm_rd_valid_s1  (adm_rd_valid_s1),
      .adm_rd_bank_s1   (adm_rd_bank_s1),
      .adm_rd_row_s1    (adm_rd_row_s1),
      .adm_wr_valid_s1  (adm_wr_valid_s1),
      .adm_wr_bank_s1   (adm_wr_bank_s1),
      .adm_wr_row_s1    (adm_wr_row_s1),
      .adm_wr_line_s1   (adm_wr_line_s1),
      .adm_wr_gmask_s1  (adm_wr_gmask_s1),
      .rdq_lkp_wr_s2    (rdq_lkp_wr_s2),
      .adm_rd_valid_s2  (adm_rd_valid_s2),
      .adm_rd_release_s2(adm_rd_release_s2),
      .adm_rd_idx_s2    (adm_rd_idx_s2),
      .adm_rd_bank_s2   (adm_rd_bank_s2),
      .adm_rd_row_s2    (adm_rd_row_s2),
      .adm_rd_line_s2   (adm_rd_line_s2),
      .adm_rd_gmask_s2  (adm_rd_gmask_s2),
      .adm_rd_tag_s2    (adm_rd_tag_s2),
      .adm_rd_urg_s2    (adm_rd_urg_s2),
      .adm_rd_disp_s2   (adm_rd_disp_s2),
      .adm_rd_age_s2    (adm_rd_age_s2),
      .adm_rd_dep_vld_s2(adm_rd_dep_vld_s2),
      .adm_rd_dep_idx_s2(adm_rd_dep_idx_s2),
      .sch_rd_issue     (sch_rd_issue),
      .sch_wr_issue     (sch_wr_issue),
      .sch_act_valid    (sch_act_valid),
      .sch_act_bank     (sch_act_bank),
      .sch_act_row      (sch_act_row),
      .sch_pre_valid    (sch_pre_valid),
      .sch_pre_bank     (sch_pre_bank),
      .sch_pre_all      (sch_pre_all),
      .rdq_vld          (rdq_vld),
      .rdq_dep_clr      (rdq_dep_clr),
      .rdq_bank         (rdq_bank),
      .rdq_row          (rdq_row),
      .rdq_line         (rdq_line),
      .rdq_gmask        (rdq_gmask),
      .rdq_tag          (rdq_tag),
      .rdq_hit          (rdq_hit),
      .rdq_crit         (rdq_crit),
      .rdq_prom         (rdq_prom),
      .rdq_urg          (rdq_urg),
      .rdq_older        (rdq_older),
      .rdq_count        (rdq_count)
  );

  pdc_wr_queue #(
      .RDQ_DEPTH(N),
      .WRQ_DEPTH(M)
  ) u_wr_queue (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg               (cfg),
      .wrq_alloc_vld     (wrq_alloc_vld),
      .wrq_alloc_idx     (wrq_alloc_idx),
      .adm_wr_take_s0    (adm_wr_take_s0),
      .adm_rd_valid_s1   (adm_rd_valid_s1),
      .adm_rd_bank_s1    (adm_rd_bank_s1),
      .adm_rd_row_s1     (adm_rd_row_s1),
      .adm_rd_line_s1    (adm_rd_line_s1),
      .adm_rd_gmask_s1   (adm_rd_gmask_s1),
      .adm_wr_valid_s1   (adm_wr_valid_s1),
      .adm_wr_bank_s1    (adm_wr_bank_s1),
      .adm_wr_row_s1     (adm_wr_row_s1),
      .adm_wr_line_s1    (adm_wr_line_s1),
      .adm_wr_gmask_s1   (adm_wr_gmask_s1),
      .wrq_lkp_rd_s2     (wrq_lkp_rd_s2),
      .wrq_lkp_rd_full_s2(wrq_lkp_rd_full_s2),
      .wrq_lkp_wr_s2     (wrq_lkp_wr_s2),
      .wrq_lkp_gran_s2   (wrq_lkp_gran_s2),
      .adm_wr_valid_s2   (adm_wr_valid_s2),
      .adm_wr_idx_s2     (adm_wr_idx_s2),
      .adm_wr_bank_s2    (adm_wr_bank_s2),
      .adm_wr_row_s2     (adm_wr_row_s2),
      .adm_wr_line_s2    (adm_wr_line_s2),
      .adm_wr_gmask_s2   (adm_wr_gmask_s2),
      .adm_wr_urg_s2     (adm_wr_urg_s2),
      .adm_wr_full_s2    (adm_wr_full_s2),
      .adm_wr_age_s2     (adm_wr_age_s2),
      .adm_wr_dep_rd_s2  (adm_wr_dep_rd_s2),
      .adm_wr_dep_vld_s2 (adm_wr_dep_vld_s2),
      .adm_wr_dep_idx_s2 (adm_wr_dep_idx_s2),
      .adm_wr_young_s2   (adm_wr_young_s2),
      .adm_flush_valid_s2(adm_flush_valid_s2),
      .adm_flush_idx_s2  (adm_flush_idx_s2),
      .wbf_free          (wbf_free),
      .sch_rd_issue      (sch_rd_issue),
      .sch_wr_issue      (sch_wr_issue),
      .sch_act_valid     (sch_act_valid),
      .sch_act_bank      (sch_act_bank),
      .sch_act_row       (sch_act_row),
      .sch_pre_valid     (sch_pre_valid),
      .sch_pre_bank      (sch_pre_bank),
      .sch_pre_all       (sch_pre_all),
      .wrq_vld           (wrq_vld),
      .wrq_dep_clr       (wrq_dep_clr),
      .wrq_bank          (wrq_bank),
      .wrq_row           (wrq_row),
      .wrq_line          (wrq_line),
      .wrq_gmask         (wrq_gmask),
      .wrq_hit           (wrq_hit),
      .wrq_prom          (wrq_prom),
      .wrq_urg           (wrq_urg),
      .wrq_full          (wrq_full),
      .wrq_flush         (wrq_flush),
      .wrq_older         (wrq_older),
      .wrq_count         (wrq_count)
  );

