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
    input logic [  2*PORTS-1:0] rd_urg,
    input logic [    PORTS-1:0] rd_disp,
    input logic [    PORTS-1:0] wr_valid,
    input logic [  3*PORTS-1:0] wr_addr,
    input logic [  2*PORTS-1:0] wr_urg,
    input logic [    PORTS-1:0] wr_full,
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

  localparam int N = RDQ_DEPTH;
  localparam int M = WRQ_DEPTH;
  localparam int S = N + M;
  localparam int RI = (N > 1) ? $clog2(N) : 1;
  localparam int WI = (M > 1) ? $clog2(M) : 1;

  // port requests
  logic [      3:0] ch_rd_valid;
  logic [      3:0] ch_rd_ready;
  logic [   4*4-1:0] ch_rd_bank;
  logic [  4*18-1:0] ch_rd_row;
  logic [   4*6-1:0] ch_rd_col;
  logic [   4*2-1:0] ch_rd_urg;
  logic [      3:0] ch_rd_disp;
  logic [      3:0] ch_rd_done;
  logic [      3:0] ch_wr_valid;
  logic [      3:0] ch_wr_ready;
  logic [   4*4-1:0] ch_wr_bank;
  logic [  4*18-1:0] ch_wr_row;
  logic [   4*6-1:0] ch_wr_col;
  logic [  4*32-1:0] ch_wr_strb;
  logic [   4*2-1:0] ch_wr_urg;
  logic [      3:0] ch_wr_done;

  // The address set is three bits, one each in bank, row and column, so that every field of
  // the compare decides a collision somewhere.
  always_comb begin
    ch_rd_valid = '0;
    ch_rd_bank  = '0;
    ch_rd_row   = '0;
    ch_rd_col   = '0;
    ch_rd_urg   = '0;
    ch_rd_disp  = '0;
    ch_wr_valid = '0;
    ch_wr_bank  = '0;
    ch_wr_row   = '0;
    ch_wr_col   = '0;
    ch_wr_strb  = '0;
    ch_wr_urg   = '0;
    for (int p = 0; p < PORTS; p++) begin
      ch_rd_valid[p]       = rd_valid[p];
      ch_rd_bank[p*4]      = rd_addr[p*3];
      ch_rd_row[p*18]      = rd_addr[p*3+1];
      ch_rd_col[p*6]       = rd_addr[p*3+2];
      ch_rd_urg[p*2+:2]    = rd_urg[p*2+:2];
      ch_rd_disp[p]        = rd_disp[p];
      ch_wr_valid[p]       = wr_valid[p];
      ch_wr_bank[p*4]      = wr_addr[p*3];
      ch_wr_row[p*18]      = wr_addr[p*3+1];
      ch_wr_col[p*6]       = wr_addr[p*3+2];
      ch_wr_strb[p*32+:32] = wr_full[p] ? 32'hffff_ffff : 32'h0000_ffff;
      ch_wr_urg[p*2+:2]    = wr_urg[p*2+:2];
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
  logic [          5:0] adm_rd_col_s1;
  logic                 adm_wr_valid_s1;
  logic [          3:0] adm_wr_bank_s1;
  logic [         17:0] adm_wr_row_s1;
  logic [          5:0] adm_wr_col_s1;
  logic [        N-1:0] rdq_lkp_wr_s2;
  logic [        M-1:0] wrq_lkp_rd_s2;
  logic                 wrq_lkp_rd_full_s2;
  logic [        M-1:0] wrq_lkp_wr_s2;
  logic                 adm_rd_valid_s2;
  logic                 adm_rd_release_s2;
  logic [       RI-1:0] adm_rd_idx_s2;
  logic [          3:0] adm_rd_bank_s2;
  logic [         17:0] adm_rd_row_s2;
  logic [          5:0] adm_rd_col_s2;
  logic [          6:0] adm_rd_tag_s2;
  logic [          1:0] adm_rd_urg_s2;
  logic                 adm_rd_disp_s2;
  logic [         15:0] adm_rd_age_s2;
  logic                 adm_rd_dep_vld_s2;
  logic [       WI-1:0] adm_rd_dep_idx_s2;
  logic                 adm_wr_valid_s2;
  logic [       WI-1:0] adm_wr_idx_s2;
  logic [          3:0] adm_wr_bank_s2;
  logic [         17:0] adm_wr_row_s2;
  logic [          5:0] adm_wr_col_s2;
  logic [          1:0] adm_wr_urg_s2;
  logic                 adm_wr_full_s2;
  logic [         15:0] adm_wr_age_s2;
  logic [        N-1:0] adm_wr_dep_rd_s2;
  logic                 adm_wr_dep_vld_s2;
  logic [       WI-1:0] adm_wr_dep_idx_s2;
  logic                 adm_flush_valid_s2;
  logic [       WI-1:0] adm_flush_idx_s2;
  logic                 adm_wb_we;
  logic [       WI-1:0] adm_wb_idx;
  logic [        255:0] adm_wb_data;
  logic [         31:0] adm_wb_strb;
  logic                 adm_fwd_valid;
  logic [       WI-1:0] adm_fwd_idx;
  logic [          6:0] adm_fwd_tag;
  logic                 adm_pending;

  // queue state seen by the scheduler
  logic [        N-1:0] rdq_vld;
  logic [        N-1:0] rdq_dep_clr;
  logic [      N*4-1:0] rdq_bank;
  logic [     N*18-1:0] rdq_row;
  logic [      N*6-1:0] rdq_col;
  logic [      N*7-1:0] rdq_tag;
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
  logic [      M*6-1:0] wrq_col;
  logic [        M-1:0] wrq_hit;
  logic [        M-1:0] wrq_prom;
  logic [      M*2-1:0] wrq_urg;
  logic [        M-1:0] wrq_full;
  logic [        M-1:0] wrq_flush;
  logic [      M*M-1:0] wrq_older;
  logic [$clog2(M+1)-1:0] wrq_count;

  pdc_admit #(
      .RDQ_DEPTH(N),
      .WRQ_DEPTH(M)
  ) u_admit (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg               ('0),
      .ch_init_done      (ch_init_done),
      .qos_over          (qos_over),
      .wbf_fwd_afull     ({4{wbf_fwd_afull}}),
      .ch_rd_valid       (ch_rd_valid),
      .ch_rd_ready       (ch_rd_ready),
      .ch_rd_bank        (ch_rd_bank),
      .ch_rd_row         (ch_rd_row),
      .ch_rd_col         (ch_rd_col),
      .ch_rd_slot        ('0),
      .ch_rd_urg         (ch_rd_urg),
      .ch_rd_disp        (ch_rd_disp),
      .ch_rd_done        (ch_rd_done),
      .ch_wr_valid       (ch_wr_valid),
      .ch_wr_ready       (ch_wr_ready),
      .ch_wr_bank        (ch_wr_bank),
      .ch_wr_row         (ch_wr_row),
      .ch_wr_col         (ch_wr_col),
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
      .adm_rd_col_s1     (adm_rd_col_s1),
      .adm_wr_valid_s1   (adm_wr_valid_s1),
      .adm_wr_bank_s1    (adm_wr_bank_s1),
      .adm_wr_row_s1     (adm_wr_row_s1),
      .adm_wr_col_s1     (adm_wr_col_s1),
      .rdq_lkp_wr_s2     (rdq_lkp_wr_s2),
      .wrq_lkp_rd_s2     (wrq_lkp_rd_s2),
      .wrq_lkp_rd_full_s2(wrq_lkp_rd_full_s2),
      .wrq_lkp_wr_s2     (wrq_lkp_wr_s2),
      .adm_rd_valid_s2   (adm_rd_valid_s2),
      .adm_rd_release_s2 (adm_rd_release_s2),
      .adm_rd_idx_s2     (adm_rd_idx_s2),
      .adm_rd_bank_s2    (adm_rd_bank_s2),
      .adm_rd_row_s2     (adm_rd_row_s2),
      .adm_rd_col_s2     (adm_rd_col_s2),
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
      .adm_wr_col_s2     (adm_wr_col_s2),
      .adm_wr_urg_s2     (adm_wr_urg_s2),
      .adm_wr_full_s2    (adm_wr_full_s2),
      .adm_wr_age_s2     (adm_wr_age_s2),
      .adm_wr_dep_rd_s2  (adm_wr_dep_rd_s2),
      .adm_wr_dep_vld_s2 (adm_wr_dep_vld_s2),
      .adm_wr_dep_idx_s2 (adm_wr_dep_idx_s2),
      .adm_flush_valid_s2(adm_flush_valid_s2),
      .adm_flush_idx_s2  (adm_flush_idx_s2),
      .adm_wb_we         (adm_wb_we),
      .adm_wb_idx        (adm_wb_idx),
      .adm_wb_data       (adm_wb_data),
      .adm_wb_strb       (adm_wb_strb),
      .adm_fwd_valid     (adm_fwd_valid),
      .adm_fwd_idx       (adm_fwd_idx),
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
      .cfg              ('0),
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
      .adm_wr_col_s1    (adm_wr_col_s1),
      .rdq_lkp_wr_s2    (rdq_lkp_wr_s2),
      .adm_rd_valid_s2  (adm_rd_valid_s2),
      .adm_rd_release_s2(adm_rd_release_s2),
      .adm_rd_idx_s2    (adm_rd_idx_s2),
      .adm_rd_bank_s2   (adm_rd_bank_s2),
      .adm_rd_row_s2    (adm_rd_row_s2),
      .adm_rd_col_s2    (adm_rd_col_s2),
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
      .rdq_col          (rdq_col),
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
      .cfg               ('0),
      .wrq_alloc_vld     (wrq_alloc_vld),
      .wrq_alloc_idx     (wrq_alloc_idx),
      .adm_wr_take_s0    (adm_wr_take_s0),
      .adm_rd_valid_s1   (adm_rd_valid_s1),
      .adm_rd_bank_s1    (adm_rd_bank_s1),
      .adm_rd_row_s1     (adm_rd_row_s1),
      .adm_rd_col_s1     (adm_rd_col_s1),
      .adm_wr_valid_s1   (adm_wr_valid_s1),
      .adm_wr_bank_s1    (adm_wr_bank_s1),
      .adm_wr_row_s1     (adm_wr_row_s1),
      .adm_wr_col_s1     (adm_wr_col_s1),
      .wrq_lkp_rd_s2     (wrq_lkp_rd_s2),
      .wrq_lkp_rd_full_s2(wrq_lkp_rd_full_s2),
      .wrq_lkp_wr_s2     (wrq_lkp_wr_s2),
      .adm_wr_valid_s2   (adm_wr_valid_s2),
      .adm_wr_idx_s2     (adm_wr_idx_s2),
      .adm_wr_bank_s2    (adm_wr_bank_s2),
      .adm_wr_row_s2     (adm_wr_row_s2),
      .adm_wr_col_s2     (adm_wr_col_s2),
      .adm_wr_urg_s2     (adm_wr_urg_s2),
      .adm_wr_full_s2    (adm_wr_full_s2),
      .adm_wr_age_s2     (adm_wr_age_s2),
      .adm_wr_dep_rd_s2  (adm_wr_dep_rd_s2),
      .adm_wr_dep_vld_s2 (adm_wr_dep_vld_s2),
      .adm_wr_dep_idx_s2 (adm_wr_dep_idx_s2),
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
      .wrq_col           (wrq_col),
      .wrq_hit           (wrq_hit),
      .wrq_prom          (wrq_prom),
      .wrq_urg           (wrq_urg),
      .wrq_full          (wrq_full),
      .wrq_flush         (wrq_flush),
      .wrq_older         (wrq_older),
      .wrq_count         (wrq_count)
  );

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
      .adm_rd_col_s1    (adm_rd_col_s1),
      .adm_wr_valid_s1  (adm_wr_valid_s1),
      .adm_wr_bank_s1   (adm_wr_bank_s1),
      .adm_wr_row_s1    (adm_wr_row_s1),
      .adm_wr_col_s1    (adm_wr_col_s1),
      .adm_wb_we        (adm_wb_we),
      .adm_wb_strb      (adm_wb_strb),
      .adm_rd_valid_s2  (adm_rd_valid_s2),
      .adm_rd_release_s2(adm_rd_release_s2),
      .adm_rd_idx_s2    (adm_rd_idx_s2),
      .adm_wr_valid_s2  (adm_wr_valid_s2),
      .adm_wr_idx_s2    (adm_wr_idx_s2),
      .adm_fwd_valid    (adm_fwd_valid),
      .adm_fwd_idx      (adm_fwd_idx),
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
      .rdq_col          (rdq_col),
      .wrq_bank         (wrq_bank),
      .wrq_row          (wrq_row),
      .wrq_col          (wrq_col),
      .wrq_full         (wrq_full),
      .wr_young_bit     (u_wr_queue.wrq_youngest_q),
      .wbf_free         (wbf_free)
  );

  // reset in the first cycle only
  logic first_q = 1'b1;

  always_ff @(posedge clk) first_q <= 1'b0;

  always_comb begin
    assume (rst_n == !first_q);
  end

  // scheduler and write buffer as the interface allows
  always_comb begin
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
  logic [27:0] rd_addr_s2;
  logic [27:0] wr_addr_s2;

  assign rd_addr_s2 = {adm_rd_bank_s2, adm_rd_row_s2, adm_rd_col_s2};
  assign wr_addr_s2 = {adm_wr_bank_s2, adm_wr_row_s2, adm_wr_col_s2};

  always_comb begin
    if (rst_n) begin
      assert (!u_chk.rd_v_s2_q || (rd_addr_s2 == u_chk.addr_q[u_chk.rd_idx_s2_q]));
      assert (!u_chk.wr_v_s2_q || ((wr_addr_s2 == u_chk.addr_q[N+u_chk.wr_idx_s2_q]) &&
                                   (adm_wr_full_s2 == u_chk.full_q[u_chk.wr_idx_s2_q])));
      assert (!u_chk.rd_v_s1_q || (u_admit.rd_idx_s1 == u_chk.rd_idx_s1_q));
      assert (!u_chk.wr_v_s1_q || (u_admit.wr_idx_s1 == u_chk.wr_idx_s1_q));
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

  logic [27:0]  rd_key;
  logic [27:0]  wr_key;
  logic [M-1:0] lkp_rd_exp;
  logic [M-1:0] lkp_wr_exp;
  logic [N-1:0] lkp_rdq_exp;
  logic [N-1:0] near_rd_exp;

  always_comb begin
    rd_key = u_chk.addr_q[u_chk.rd_idx_s2_q];
    wr_key = u_chk.addr_q[N+u_chk.wr_idx_s2_q];
    for (int w = 0; w < M; w++) begin
      logic seen;
      logic newer;
      seen  = u_chk.queued_q[N+w] && !(wr_v_s3_q && (wr_idx_s3_q == WI'(w)));
      newer = 1'b0;
      for (int v = 0; v < M; v++) begin
        if (u_chk.queued_q[N+v] && !(wr_v_s3_q && (wr_idx_s3_q == WI'(v))) && (v != w) &&
            u_chk.older_q[N+v][N+w] && (u_chk.addr_q[N+v] == u_chk.addr_q[N+w]))
          newer = 1'b1;
      end
      lkp_rd_exp[w] = u_chk.rd_v_s2_q && seen && !newer && (u_chk.addr_q[N+w] == rd_key);
      lkp_wr_exp[w] = u_chk.wr_v_s2_q && seen && !newer && (u_chk.addr_q[N+w] == wr_key);
    end
    for (int r = 0; r < N; r++) begin
      lkp_rdq_exp[r] = u_chk.wr_v_s2_q && u_chk.queued_q[r] &&
                       !(rd_v_s3_q && (rd_idx_s3_q == RI'(r))) && (u_chk.addr_q[r] == wr_key);
      near_rd_exp[r] = u_chk.wr_v_s2_q && rd_v_s3_q && (rd_idx_s3_q == RI'(r)) &&
                       (u_chk.addr_q[r] == wr_key);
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
      assert (wrq_lkp_rd_full_s2 == ((lkp_rd_exp & u_chk.full_q) != '0));
      assert (rdq_lkp_wr_s2 == lkp_rdq_exp);
      assert (u_admit.wr_near_rd_s2 == near_rd_exp);
      assert (u_admit.rd_near_s2 == (u_chk.rd_v_s2_q && wr_v_s3_q &&
                                     (u_chk.addr_q[N+wr_idx_s3_q] == rd_key)));
      assert (!u_admit.rd_near_s2 || ((u_admit.rd_near_idx_s2 == wr_idx_s3_q) &&
                                      (u_admit.rd_near_sel_s2 == (M'(1) << wr_idx_s3_q)) &&
                                      (u_admit.rd_near_full_s2 == u_chk.full_q[wr_idx_s3_q])));
      assert (u_admit.wr_near_s2 == (u_chk.wr_v_s2_q && wr_v_s3_q &&
                                     (u_chk.addr_q[N+wr_idx_s3_q] == wr_key)));
      assert (!u_admit.wr_near_s2 || ((u_admit.wr_near_idx_s2 == wr_idx_s3_q) &&
                                      (u_admit.wr_near_sel_s2 == (M'(1) << wr_idx_s3_q))));
      assert (u_admit.wr_pair_s2 == (u_chk.wr_v_s2_q && u_chk.rd_v_s2_q && (rd_key == wr_key)));
    end
  end


endmodule
