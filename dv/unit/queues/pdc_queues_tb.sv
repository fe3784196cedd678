// Testbench top of admission and the command queues
module pdc_queues_tb #(
  parameter int RDQ_DEPTH = 48,
  parameter int RDQ_CRIT  = 4,
  parameter int WRQ_DEPTH = 32
);
  import pdc_queues_pkg::*;

  localparam int RDQ_IDX_W = $clog2(RDQ_DEPTH);
  localparam int WRQ_IDX_W = $clog2(WRQ_DEPTH);

  logic clk = 1'b0;

  always #5 clk = ~clk;

  pdc_queues_if #(.RDQ_DEPTH(RDQ_DEPTH), .WRQ_DEPTH(WRQ_DEPTH)) vif (.clk(clk));

  // between admission and the queues
  logic          adm_rd_take_s0;
  logic          adm_wr_take_s0;
  logic [RDQ_IDX_W-1:0] rdq_alloc_idx;
  logic [WRQ_IDX_W-1:0] wrq_alloc_idx;
  logic          adm_rd_valid_s1;
  logic [3:0]    adm_rd_bank_s1;
  logic [17:0]   adm_rd_row_s1;
  logic [4:0]    adm_rd_line_s1;
  logic [1:0]    adm_rd_gmask_s1;
  logic          adm_wr_valid_s1;
  logic [3:0]    adm_wr_bank_s1;
  logic [17:0]   adm_wr_row_s1;
  logic [4:0]    adm_wr_line_s1;
  logic [1:0]    adm_wr_gmask_s1;
  logic [RDQ_DEPTH-1:0]  rdq_lkp_wr_s2;
  logic [WRQ_DEPTH-1:0]  wrq_lkp_rd_s2;
  logic          wrq_lkp_rd_full_s2;
  logic [WRQ_DEPTH-1:0]  wrq_lkp_wr_s2;
  logic [WRQ_DEPTH-1:0]  wrq_lkp_gran_s2;
  logic          adm_rd_valid_s2;
  logic          adm_rd_release_s2;
  logic [RDQ_IDX_W-1:0] adm_rd_idx_s2;
  logic [3:0]    adm_rd_bank_s2;
  logic [17:0]   adm_rd_row_s2;
  logic [4:0]    adm_rd_line_s2;
  logic [1:0]    adm_rd_gmask_s2;
  logic [13:0]   adm_rd_tag_s2;
  logic [1:0]    adm_rd_urg_s2;
  logic          adm_rd_disp_s2;
  logic [15:0]   adm_rd_age_s2;
  logic          adm_rd_dep_vld_s2;
  logic [WRQ_IDX_W-1:0] adm_rd_dep_idx_s2;
  logic          adm_wr_valid_s2;
  logic [WRQ_IDX_W-1:0] adm_wr_idx_s2;
  logic [3:0]    adm_wr_bank_s2;
  logic [17:0]   adm_wr_row_s2;
  logic [4:0]    adm_wr_line_s2;
  logic [1:0]    adm_wr_gmask_s2;
  logic [1:0]    adm_wr_urg_s2;
  logic [1:0]    adm_wr_full_s2;
  logic [15:0]   adm_wr_age_s2;
  logic [RDQ_DEPTH-1:0]  adm_wr_dep_rd_s2;
  logic          adm_wr_dep_vld_s2;
  logic [WRQ_IDX_W-1:0] adm_wr_dep_idx_s2;
  logic [WRQ_DEPTH-1:0]  adm_wr_young_s2;
  logic          adm_flush_valid_s2;
  logic [WRQ_IDX_W-1:0] adm_flush_idx_s2;

  pdc_admit #(
    .RDQ_DEPTH(RDQ_DEPTH),
    .WRQ_DEPTH(WRQ_DEPTH)
  ) u_admit (
    .clk               (clk),
    .rst_n             (vif.rst_n),
    .cfg               (vif.cfg),
    .ch_init_done      (vif.ch_init_done),
    .qos_over          (vif.qos_over),
    .wbf_fwd_afull     ({4{vif.wbf_fwd_afull}}),
    .ch_rd_valid       (vif.ch_rd_valid),
    .ch_rd_ready       (vif.ch_rd_ready),
    .ch_rd_bank        (vif.ch_rd_bank),
    .ch_rd_row         (vif.ch_rd_row),
    .ch_rd_line        (vif.ch_rd_line),
    .ch_rd_gmask       (vif.ch_rd_gmask),
    .ch_rd_slot        (vif.ch_rd_slot),
    .ch_rd_urg         (vif.ch_rd_urg),
    .ch_rd_disp        (vif.ch_rd_disp),
    .ch_rd_done        (vif.ch_rd_done),
    .ch_wr_valid       (vif.ch_wr_valid),
    .ch_wr_ready       (vif.ch_wr_ready),
    .ch_wr_bank        (vif.ch_wr_bank),
    .ch_wr_row         (vif.ch_wr_row),
    .ch_wr_line        (vif.ch_wr_line),
    .ch_wr_gmask       (vif.ch_wr_gmask),
    .ch_wr_data        (vif.ch_wr_data),
    .ch_wr_strb        (vif.ch_wr_strb),
    .ch_wr_urg         (vif.ch_wr_urg),
    .ch_wr_done        (vif.ch_wr_done),
    .adm_pending       (vif.adm_pending),
    .rdq_alloc_vld     (vif.rdq_alloc_vld),
    .rdq_alloc_norm    (vif.rdq_alloc_norm),
    .rdq_alloc_idx     (rdq_alloc_idx),
    .adm_rd_take_s0    (adm_rd_take_s0),
    .wrq_alloc_vld     (vif.wrq_alloc_vld),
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
    .adm_wb_we         (vif.adm_wb_we),
    .adm_wb_idx        (vif.adm_wb_idx),
    .adm_wb_gmask      (vif.adm_wb_gmask),
    .adm_wb_data       (vif.adm_wb_data),
    .adm_wb_strb       (vif.adm_wb_strb),
    .adm_fwd_valid     (vif.adm_fwd_valid),
    .adm_fwd_idx       (vif.adm_fwd_idx),
    .adm_fwd_gmask     (vif.adm_fwd_gmask),
    .adm_fwd_tag       (vif.adm_fwd_tag),
    .sch_rd_issue      (vif.sch_rd_issue),
    .sch_wr_issue      (vif.sch_wr_issue)
  );

  pdc_rd_queue #(
    .RDQ_DEPTH(RDQ_DEPTH),
    .RDQ_CRIT (RDQ_CRIT),
    .WRQ_DEPTH(WRQ_DEPTH)
  ) u_rd_queue (
    .clk              (clk),
    .rst_n            (vif.rst_n),
    .cfg              (vif.cfg),
    .wake_lat         (vif.wake_lat),
    .rdq_alloc_vld    (vif.rdq_alloc_vld),
    .rdq_alloc_norm   (vif.rdq_alloc_norm),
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
    .sch_rd_issue     (vif.sch_rd_issue),
    .sch_wr_issue     (vif.sch_wr_issue),
    .sch_act_valid    (vif.sch_act_valid),
    .sch_act_bank     (vif.sch_act_bank),
    .sch_act_row      (vif.sch_act_row),
    .sch_pre_valid    (vif.sch_pre_valid),
    .sch_pre_bank     (vif.sch_pre_bank),
    .sch_pre_all      (vif.sch_pre_all),
    .rdq_vld          (vif.rdq_vld),
    .rdq_dep_clr      (vif.rdq_dep_clr),
    .rdq_bank         (vif.rdq_bank),
    .rdq_row          (vif.rdq_row),
    .rdq_line         (vif.rdq_line),
    .rdq_gmask        (vif.rdq_gmask),
    .rdq_tag          (vif.rdq_tag),
    .rdq_hit          (vif.rdq_hit),
    .rdq_crit         (vif.rdq_crit),
    .rdq_prom         (vif.rdq_prom),
    .rdq_urg          (vif.rdq_urg),
    .rdq_older        (vif.rdq_older),
    .rdq_count        (vif.rdq_count)
  );

  pdc_wr_queue #(
    .RDQ_DEPTH(RDQ_DEPTH),
    .WRQ_DEPTH(WRQ_DEPTH)
  ) u_wr_queue (
    .clk               (clk),
    .rst_n             (vif.rst_n),
    .cfg               (vif.cfg),
    .wrq_alloc_vld     (vif.wrq_alloc_vld),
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
    .wbf_free          (vif.wbf_free),
    .sch_rd_issue      (vif.sch_rd_issue),
    .sch_wr_issue      (vif.sch_wr_issue),
    .sch_act_valid     (vif.sch_act_valid),
    .sch_act_bank      (vif.sch_act_bank),
    .sch_act_row       (vif.sch_act_row),
    .sch_pre_valid     (vif.sch_pre_valid),
    .sch_pre_bank      (vif.sch_pre_bank),
    .sch_pre_all       (vif.sch_pre_all),
    .wrq_vld           (vif.wrq_vld),
    .wrq_dep_clr       (vif.wrq_dep_clr),
    .wrq_bank          (vif.wrq_bank),
    .wrq_row           (vif.wrq_row),
    .wrq_line          (vif.wrq_line),
    .wrq_gmask         (vif.wrq_gmask),
    .wrq_hit           (vif.wrq_hit),
    .wrq_prom          (vif.wrq_prom),
    .wrq_urg           (vif.wrq_urg),
    .wrq_full          (vif.wrq_full),
    .wrq_flush         (vif.wrq_flush),
    .wrq_older         (vif.wrq_older),
    .wrq_count         (vif.wrq_count)
  );

  // The links between the two queues are checked here, because neither queue sees both sides.
  pdc_queue_link_chk #(
    .RDQ_ENTRIES(RDQ_DEPTH),
    .WRQ_ENTRIES(WRQ_DEPTH),
    .RDQ_IDX_W  (RDQ_IDX_W),
    .WRQ_IDX_W  (WRQ_IDX_W)
  ) u_link_chk (
    .clk              (clk),
    .rst_n            (vif.rst_n),
    .rdq_vld          (vif.rdq_vld),
    .wrq_vld          (vif.wrq_vld),
    .wrq_full         (vif.wrq_full),
    .rdq_dep_clr      (vif.rdq_dep_clr),
    .wrq_dep_clr      (vif.wrq_dep_clr),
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
    .adm_fwd_valid    (vif.adm_fwd_valid),
    .adm_fwd_idx      (vif.adm_fwd_idx),
    .adm_fwd_gmask    (vif.adm_fwd_gmask),
    .sch_wr_issue     (vif.sch_wr_issue)
  );

  initial begin
    queues_test #(RDQ_DEPTH, WRQ_DEPTH) test;
    test = new(vif, RDQ_CRIT);
    test.run();
    $finish;
  end

endmodule

// Small queues, so that full queues and the reserved read entries are reached often
module pdc_queues_small_tb;
  pdc_queues_tb #(
    .RDQ_DEPTH(8),
    .RDQ_CRIT (4),
    .WRQ_DEPTH(4)
  ) u_tb ();
endmodule
