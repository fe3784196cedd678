// Unit testbench of pdc_dfi_if with pdc_wr_buf
module pdc_dfi_tb;
  import pdc_dfi_tb_pkg::*;

  logic clk = 1'b0;

  always #5 clk = ~clk;

  pdc_dfi_tb_if vif (.clk(clk));

  wire unused_upd_timeout;

  pdc_dfi_if #(
    .WRQ_DEPTH(32),
    .TAG_DEPTH(64)
  ) u_dfi (
    .clk                 (clk),
    .rst_n               (vif.rst_n),
    .cfg                 ('0),
    .tim                 (vif.tim),
    .sch_cmd_valid_ph0   (vif.sch_valid[0]),
    .sch_cmd_op_ph0      (vif.sch_op[0]),
    .sch_cmd_bank_ph0    (vif.sch_bank[0]),
    .sch_cmd_row_ph0     (vif.sch_row[0]),
    .sch_cmd_col_ph0     (vif.sch_col[0]),
    .sch_cmd_ap_ph0      (vif.sch_ap[0]),
    .sch_cmd_tag_ph0     (vif.sch_tag[0]),
    .sch_cmd_widx_ph0    (vif.sch_widx[0]),
    .sch_cmd_valid_ph1   (vif.sch_valid[1]),
    .sch_cmd_op_ph1      (vif.sch_op[1]),
    .sch_cmd_bank_ph1    (vif.sch_bank[1]),
    .sch_cmd_row_ph1     (vif.sch_row[1]),
    .sch_cmd_col_ph1     (vif.sch_col[1]),
    .sch_cmd_ap_ph1      (vif.sch_ap[1]),
    .sch_cmd_tag_ph1     (vif.sch_tag[1]),
    .sch_cmd_widx_ph1    (vif.sch_widx[1]),
    .sch_pipe_busy       (vif.sch_pipe_busy),
    .dfi_cmd_valid_ph0   (vif.cmd_valid[0]),
    .dfi_cmd_op_ph0      (vif.cmd_op[0]),
    .dfi_cmd_bank_ph0    (vif.cmd_bank[0]),
    .dfi_cmd_row_ph0     (vif.cmd_row[0]),
    .dfi_cmd_col_ph0     (vif.cmd_col[0]),
    .dfi_cmd_ap_ph0      (vif.cmd_ap[0]),
    .dfi_cmd_valid_ph1   (vif.cmd_valid[1]),
    .dfi_cmd_op_ph1      (vif.cmd_op[1]),
    .dfi_cmd_bank_ph1    (vif.cmd_bank[1]),
    .dfi_cmd_row_ph1     (vif.cmd_row[1]),
    .dfi_cmd_col_ph1     (vif.cmd_col[1]),
    .dfi_cmd_ap_ph1      (vif.cmd_ap[1]),
    .dfi_wb_rd_en        (vif.fetch_en),
    .dfi_wb_rd_idx       (vif.fetch_idx),
    .dfi_wb_rd_gran      (vif.fetch_gran),
    .wbf_rd_data         (vif.fetch_data),
    .wbf_rd_strb         (vif.fetch_strb),
    .dfi_wrdata_en_ph0   (vif.wrdata_en[0]),
    .dfi_wrdata_ph0      (vif.wrdata[0]),
    .dfi_wrdata_mask_ph0 (vif.wrdata_mask[0]),
    .dfi_wrdata_en_ph1   (vif.wrdata_en[1]),
    .dfi_wrdata_ph1      (vif.wrdata[1]),
    .dfi_wrdata_mask_ph1 (vif.wrdata_mask[1]),
    .dfi_rddata_en_ph0   (vif.rddata_en[0]),
    .dfi_rddata_en_ph1   (vif.rddata_en[1]),
    .dfi_rddata_valid_ph0(vif.rddata_valid[0]),
    .dfi_rddata_ph0      (vif.rddata[0]),
    .dfi_rddata_valid_ph1(vif.rddata_valid[1]),
    .dfi_rddata_ph1      (vif.rddata[1]),
    .ch_rdata_valid      (vif.rdata_valid),
    .ch_rdata_port       (vif.rdata_port),
    .ch_rdata_slot       (vif.rdata_slot),
    .ch_rdata_data       (vif.rdata_data),
    .ch_mrr_valid        (vif.mrr_valid),
    .ch_mrr_data         (vif.mrr_data),
    .dfi_inflight        (vif.inflight),
    .dfi_phyupd_req      (vif.phyupd_req),
    .dfi_phyupd_ack      (vif.phyupd_ack),
    .dfi_upd_req         (vif.upd_req),
    .arb_upd_gnt         (vif.upd_gnt),
    .pwr_lowpower        (vif.lowpower),
    .upd_timeout         (unused_upd_timeout)
  );

  pdc_wr_buf #(
    .WRQ_DEPTH(32),
    .FWD_DEPTH(8)
  ) u_wbf (
    .clk          (clk),
    .rst_n        (vif.rst_n),
    .adm_wb_we    (vif.wb_we),
    .adm_wb_idx   (vif.wb_idx),
    .adm_wb_gmask (vif.wb_gmask),
    .adm_wb_data  (vif.wb_data),
    .adm_wb_strb  (vif.wb_strb),
    .adm_fwd_valid(vif.fwd_req),
    .adm_fwd_idx  (vif.fwd_idx),
    .adm_fwd_gmask(vif.fwd_gmask),
    .adm_fwd_tag  (vif.fwd_tag),
    .wbf_fwd_afull(vif.fwd_afull),
    .wbf_free     (vif.wbf_free),
    .dfi_wb_rd_en (vif.fetch_en),
    .dfi_wb_rd_idx(vif.fetch_idx),
    .dfi_wb_rd_gran(vif.fetch_gran),
    .wbf_rd_data  (vif.fetch_data),
    .wbf_rd_strb  (vif.fetch_strb),
    .ch_fwd_ready (vif.fwd_ready),
    .ch_fwd_valid (vif.fwd_valid),
    .ch_fwd_port  (vif.fwd_port),
    .ch_fwd_slot  (vif.fwd_slot),
    .ch_fwd_data  (vif.fwd_data)
  );

  initial begin
    dfi_env env;
    env = new(vif);
    env.run();
    $finish;
  end

endmodule
