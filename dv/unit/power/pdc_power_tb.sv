// Unit testbench of pdc_power and pdc_chan_arb, with pdc_dfi_if for the PHY update handshake
module pdc_power_tb;
  import pdc_power_tb_pkg::*;

  logic clk = 1'b0;

  always #5 clk = ~clk;

  pdc_power_tb_if vif (.clk(clk));

  wire         pwr_req;
  wire         arb_pwr_gnt;
  wire         pwr_cmd_valid;
  wire [4:0]   pwr_cmd_op;
  wire [17:0]  pwr_cmd_arg;
  wire         pwr_cmd_ready;
  wire         pwr_lowpower;
  wire         pwr_sr_ready;
  wire         pwr_awake;
  wire         dfi_upd_req;
  wire         arb_upd_gnt;
  wire         dfi_inflight;
  wire [3:0]   seq_bank;
  wire         seq_ap;
  wire [7:0]   seq_tag;

  wire         unused_cmd_valid_ph0;
  wire [4:0]   unused_cmd_op_ph0;
  wire [3:0]   unused_cmd_bank_ph0;
  wire [17:0]  unused_cmd_row_ph0;
  wire [5:0]   unused_cmd_col_ph0;
  wire         unused_cmd_ap_ph0;
  wire         unused_cmd_valid_ph1;
  wire [4:0]   unused_cmd_op_ph1;
  wire [3:0]   unused_cmd_bank_ph1;
  wire [17:0]  unused_cmd_row_ph1;
  wire [5:0]   unused_cmd_col_ph1;
  wire         unused_cmd_ap_ph1;
  wire         unused_wb_rd_en;
  wire [4:0]   unused_wb_rd_idx;
  wire         unused_wrdata_en_ph0;
  wire [127:0] unused_wrdata_ph0;
  wire [15:0]  unused_wrdata_mask_ph0;
  wire         unused_wrdata_en_ph1;
  wire [127:0] unused_wrdata_ph1;
  wire [15:0]  unused_wrdata_mask_ph1;
  wire         unused_rddata_en_ph0;
  wire         unused_rddata_en_ph1;
  wire         unused_rdata_valid;
  wire [1:0]   unused_rdata_port;
  wire [4:0]   unused_rdata_slot;
  wire [255:0] unused_rdata_data;
  wire         unused_mrr_valid;
  wire [7:0]   unused_mrr_data;

  // Command slots of the stand-in. A command taken with seq_ready goes in phase seq_phase of
  // that cycle, unless the stand-in sends it a cycle later (seq_later, then late_valid).
  wire         seq_taken = vif.seq_valid && vif.seq_ready && !vif.seq_later;
  wire         slot_valid_ph0 = (seq_taken && !vif.seq_phase) || (vif.late_valid && !vif.late_phase);
  wire [4:0]   slot_op_ph0 = (vif.late_valid && !vif.late_phase) ? OP_PDX : vif.seq_op;
  wire         slot_valid_ph1 = (seq_taken && vif.seq_phase) || (vif.late_valid && vif.late_phase)
                             || vif.refpb_sent;
  wire [4:0]   slot_op_ph1 = vif.refpb_sent ? OP_REFPB :
                             (vif.late_valid && vif.late_phase) ? OP_PDX : vif.seq_op;

  pdc_power u_power (
    .clk                 (clk),
    .rst_n               (vif.rst_n),
    .cfg                 (vif.cfg),
    .tim                 (vif.tim),
    .ch_init_done        (vif.init_done),
    .dram_reset_n        (vif.dram_reset_n),
    .sched_idle          (vif.sched_idle),
    .adm_pending         (vif.adm_pending),
    .rdq_count           (vif.rdq_count),
    .wrq_count           (vif.wrq_count),
    .ref_due             (vif.ref_due),
    .ref_seq_ok          (vif.ref_seq_ok),
    .pseq_req            (vif.pseq_req),
    .gseq_req            (vif.gseq_req),
    .gseq_freq           (vif.gseq_freq),
    .gseq_own            (vif.gseq_own),
    .ch_sr_req           (vif.sr_req),
    .ch_deep_sleep_req   (vif.deep_req),
    .dfi_phyupd_req      (vif.phyupd_req),
    .dfi_phyupd_ack      (vif.phyupd_ack),
    .sch_cmd_valid_ph0   (slot_valid_ph0),
    .sch_cmd_op_ph0      (slot_op_ph0),
    .sch_cmd_valid_ph1   (slot_valid_ph1),
    .sch_cmd_op_ph1      (slot_op_ph1),
    .pwr_req             (pwr_req),
    .arb_pwr_gnt         (arb_pwr_gnt),
    .pwr_cmd_valid       (pwr_cmd_valid),
    .pwr_cmd_op          (pwr_cmd_op),
    .pwr_cmd_arg         (pwr_cmd_arg),
    .pwr_cmd_ready       (pwr_cmd_ready),
    .pwr_lowpower        (pwr_lowpower),
    .pwr_sr_ready        (pwr_sr_ready),
    .pwr_awake           (pwr_awake),
    .ch_pwr_state        (vif.pwr_state),
    .wake_lat            (vif.wake_lat),
    .pwr_timeout         (vif.pwr_timeout),
    .dfi_lp_req          (vif.lp_req),
    .dfi_lp_wakeup       (vif.lp_wakeup),
    .dfi_lp_ack          (vif.lp_ack),
    .dfi_dram_clk_disable(vif.clk_disable)
  );

  pdc_chan_arb u_arb (
    .clk           (clk),
    .rst_n         (vif.rst_n),
    .tim           (vif.tim),
    .ch_init_done  (vif.init_done),
    .ref_seq_ok    (vif.ref_seq_ok),
    .dfi_inflight  (dfi_inflight),
    .sch_pipe_busy (vif.pipe_busy),
    .sch_refab     (vif.seq_ready && (vif.seq_op == OP_REFAB)),
    .dfi_upd_req   (dfi_upd_req),
    .arb_upd_gnt   (arb_upd_gnt),
    .pwr_req       (pwr_req),
    .arb_pwr_gnt   (arb_pwr_gnt),
    .pwr_cmd_valid (pwr_cmd_valid),
    .pwr_cmd_op    (pwr_cmd_op),
    .pwr_cmd_arg   (pwr_cmd_arg),
    .pwr_cmd_ready (pwr_cmd_ready),
    .pwr_awake     (pwr_awake),
    .pwr_sr_ready  (pwr_sr_ready),
    .pseq_req      (vif.pseq_req),
    .pseq_gnt      (vif.pseq_gnt),
    .pseq_cmd_valid(vif.pseq_valid),
    .pseq_cmd_op   (vif.pseq_op),
    .pseq_cmd_bank (4'd0),
    .pseq_cmd_arg  (vif.pseq_arg),
    .pseq_cmd_ready(vif.pseq_ready),
    .gseq_req      (vif.gseq_req),
    .gseq_freq     (vif.gseq_freq),
    .arb_gfree     (vif.gfree),
    .gseq_own      (vif.gseq_own),
    .gseq_cmd_valid(vif.gseq_valid),
    .gseq_cmd_op   (vif.gseq_op),
    .gseq_cmd_bank (4'd0),
    .gseq_cmd_arg  (18'd0),
    .gseq_cmd_ready(vif.gseq_ready),
    .gseq_stop     (vif.gseq_stop),
    .gseq_clk_chg  (1'b0),
    .ch_drained    (vif.drained),
    .seq_cmd_valid (vif.seq_valid),
    .seq_cmd_op    (vif.seq_op),
    .seq_cmd_bank  (seq_bank),
    .seq_cmd_arg   (vif.seq_arg),
    .seq_cmd_ap    (seq_ap),
    .seq_cmd_tag   (seq_tag),
    .seq_cmd_ready (vif.seq_ready),
    .own_traffic   (vif.own_traffic),
    .own_refresh   (vif.own_refresh)
  );

  pdc_dfi_if u_dfi (
    .clk                 (clk),
    .rst_n               (vif.rst_n),
    .cfg                 (vif.cfg),
    .tim                 (vif.tim),
    .sch_cmd_valid_ph0   (1'b0),
    .sch_cmd_op_ph0      (5'd0),
    .sch_cmd_bank_ph0    (4'd0),
    .sch_cmd_row_ph0     (18'd0),
    .sch_cmd_col_ph0     (6'd0),
    .sch_cmd_ap_ph0      (1'b0),
    .sch_cmd_tag_ph0     (8'd0),
    .sch_cmd_widx_ph0    (5'd0),
    .sch_cmd_valid_ph1   (1'b0),
    .sch_cmd_op_ph1      (5'd0),
    .sch_cmd_bank_ph1    (4'd0),
    .sch_cmd_row_ph1     (18'd0),
    .sch_cmd_col_ph1     (6'd0),
    .sch_cmd_ap_ph1      (1'b0),
    .sch_cmd_tag_ph1     (8'd0),
    .sch_cmd_widx_ph1    (5'd0),
    .sch_pipe_busy       (vif.pipe_busy),
    .dfi_cmd_valid_ph0   (unused_cmd_valid_ph0),
    .dfi_cmd_op_ph0      (unused_cmd_op_ph0),
    .dfi_cmd_bank_ph0    (unused_cmd_bank_ph0),
    .dfi_cmd_row_ph0     (unused_cmd_row_ph0),
    .dfi_cmd_col_ph0     (unused_cmd_col_ph0),
    .dfi_cmd_ap_ph0      (unused_cmd_ap_ph0),
    .dfi_cmd_valid_ph1   (unused_cmd_valid_ph1),
    .dfi_cmd_op_ph1      (unused_cmd_op_ph1),
    .dfi_cmd_bank_ph1    (unused_cmd_bank_ph1),
    .dfi_cmd_row_ph1     (unused_cmd_row_ph1),
    .dfi_cmd_col_ph1     (unused_cmd_col_ph1),
    .dfi_cmd_ap_ph1      (unused_cmd_ap_ph1),
    .dfi_wb_rd_en        (unused_wb_rd_en),
    .dfi_wb_rd_idx       (unused_wb_rd_idx),
    .wbf_rd_data         (256'd0),
    .wbf_rd_strb         (32'd0),
    .dfi_wrdata_en_ph0   (unused_wrdata_en_ph0),
    .dfi_wrdata_ph0      (unused_wrdata_ph0),
    .dfi_wrdata_mask_ph0 (unused_wrdata_mask_ph0),
    .dfi_wrdata_en_ph1   (unused_wrdata_en_ph1),
    .dfi_wrdata_ph1      (unused_wrdata_ph1),
    .dfi_wrdata_mask_ph1 (unused_wrdata_mask_ph1),
    .dfi_rddata_en_ph0   (unused_rddata_en_ph0),
    .dfi_rddata_en_ph1   (unused_rddata_en_ph1),
    .dfi_rddata_valid_ph0(1'b0),
    .dfi_rddata_ph0      (128'd0),
    .dfi_rddata_valid_ph1(1'b0),
    .dfi_rddata_ph1      (128'd0),
    .ch_rdata_valid      (unused_rdata_valid),
    .ch_rdata_port       (unused_rdata_port),
    .ch_rdata_slot       (unused_rdata_slot),
    .ch_rdata_data       (unused_rdata_data),
    .ch_mrr_valid        (unused_mrr_valid),
    .ch_mrr_data         (unused_mrr_data),
    .dfi_inflight        (dfi_inflight),
    .dfi_phyupd_req      (vif.phyupd_req),
    .dfi_phyupd_ack      (vif.phyupd_ack),
    .dfi_upd_req         (dfi_upd_req),
    .arb_upd_gnt         (arb_upd_gnt),
    .pwr_lowpower        (pwr_lowpower),
    .upd_timeout         (vif.upd_timeout)
  );

  assign vif.pwr_gnt = arb_pwr_gnt;

  initial begin
    power_env env;
    env = new(vif);
    env.run();
    $finish;
  end

endmodule
