`include "pdc_widths.vh"

module pdc_top (
  input  wire                                       clk,
  input  wire                                       rst_n,
  input  wire                                       pclk,
  input  wire                                       presetn,

  // APB
  input  wire                                       psel,
  input  wire                                       penable,
  input  wire                                       pwrite,
  input  wire [`PDC_APB_ADDR_W-1:0]                 paddr,
  input  wire [`PDC_APB_DATA_W-1:0]                 pwdata,
  output wire [`PDC_APB_DATA_W-1:0]                 prdata,
  output wire                                       pready,
  output wire                                       pslverr,

  // AXI read address, port p in bits [p*W +: W]
  input  wire [`PDC_NUM_PORTS*`PDC_AXI_ID_W-1:0]    s_arid,
  input  wire [`PDC_NUM_PORTS*`PDC_AXI_ADDR_W-1:0]  s_araddr,
  input  wire [`PDC_NUM_PORTS*`PDC_AXI_LEN_W-1:0]   s_arlen,
  input  wire [`PDC_NUM_PORTS*`PDC_AXI_SIZE_W-1:0]  s_arsize,
  input  wire [`PDC_NUM_PORTS*`PDC_AXI_BURST_W-1:0] s_arburst,
  input  wire [`PDC_NUM_PORTS-1:0]                  s_arlock,
  input  wire [`PDC_NUM_PORTS*`PDC_AXI_QOS_W-1:0]   s_arqos,
  input  wire [`PDC_NUM_PORTS-1:0]                  s_arvalid,
  output wire [`PDC_NUM_PORTS-1:0]                  s_arready,

  // AXI read data
  output wire [`PDC_NUM_PORTS*`PDC_AXI_ID_W-1:0]    s_rid,
  output wire [`PDC_NUM_PORTS*`PDC_AXI_DATA_W-1:0]  s_rdata,
  output wire [`PDC_NUM_PORTS*`PDC_AXI_RESP_W-1:0]  s_rresp,
  output wire [`PDC_NUM_PORTS-1:0]                  s_rlast,
  output wire [`PDC_NUM_PORTS-1:0]                  s_rvalid,
  input  wire [`PDC_NUM_PORTS-1:0]                  s_rready,

  // AXI write address
  input  wire [`PDC_NUM_PORTS*`PDC_AXI_ID_W-1:0]    s_awid,
  input  wire [`PDC_NUM_PORTS*`PDC_AXI_ADDR_W-1:0]  s_awaddr,
  input  wire [`PDC_NUM_PORTS*`PDC_AXI_LEN_W-1:0]   s_awlen,
  input  wire [`PDC_NUM_PORTS*`PDC_AXI_SIZE_W-1:0]  s_awsize,
  input  wire [`PDC_NUM_PORTS*`PDC_AXI_BURST_W-1:0] s_awburst,
  input  wire [`PDC_NUM_PORTS-1:0]                  s_awlock,
  input  wire [`PDC_NUM_PORTS*`PDC_AXI_QOS_W-1:0]   s_awqos,
  input  wire [`PDC_NUM_PORTS-1:0]                  s_awvalid,
  output wire [`PDC_NUM_PORTS-1:0]                  s_awready,

  // AXI write data
  input  wire [`PDC_NUM_PORTS*`PDC_AXI_DATA_W-1:0]  s_wdata,
  input  wire [`PDC_NUM_PORTS*`PDC_AXI_STRB_W-1:0]  s_wstrb,
  input  wire [`PDC_NUM_PORTS-1:0]                  s_wlast,
  input  wire [`PDC_NUM_PORTS-1:0]                  s_wvalid,
  output wire [`PDC_NUM_PORTS-1:0]                  s_wready,

  // AXI write response
  output wire [`PDC_NUM_PORTS*`PDC_AXI_ID_W-1:0]    s_bid,
  output wire [`PDC_NUM_PORTS*`PDC_AXI_RESP_W-1:0]  s_bresp,
  output wire [`PDC_NUM_PORTS-1:0]                  s_bvalid,
  input  wire [`PDC_NUM_PORTS-1:0]                  s_bready,

  // PHY commands, channel c in bits [c*W +: W]
  output wire [`PDC_NUM_CH-1:0]                     dfi_cmd_valid_ph0,
  output wire [`PDC_NUM_CH*`PDC_OP_W-1:0]           dfi_cmd_op_ph0,
  output wire [`PDC_NUM_CH*`PDC_BANK_W-1:0]         dfi_cmd_bank_ph0,
  output wire [`PDC_NUM_CH*`PDC_ROW_W-1:0]          dfi_cmd_row_ph0,
  output wire [`PDC_NUM_CH*`PDC_COL_W-1:0]          dfi_cmd_col_ph0,
  output wire [`PDC_NUM_CH-1:0]                     dfi_cmd_ap_ph0,
  output wire [`PDC_NUM_CH-1:0]                     dfi_cmd_valid_ph1,
  output wire [`PDC_NUM_CH*`PDC_OP_W-1:0]           dfi_cmd_op_ph1,
  output wire [`PDC_NUM_CH*`PDC_BANK_W-1:0]         dfi_cmd_bank_ph1,
  output wire [`PDC_NUM_CH*`PDC_ROW_W-1:0]          dfi_cmd_row_ph1,
  output wire [`PDC_NUM_CH*`PDC_COL_W-1:0]          dfi_cmd_col_ph1,
  output wire [`PDC_NUM_CH-1:0]                     dfi_cmd_ap_ph1,

  // PHY write data
  output wire [`PDC_NUM_CH-1:0]                     dfi_wrdata_en_ph0,
  output wire [`PDC_NUM_CH*`PDC_DFI_DATA_W-1:0]     dfi_wrdata_ph0,
  output wire [`PDC_NUM_CH*`PDC_DFI_MASK_W-1:0]     dfi_wrdata_mask_ph0,
  output wire [`PDC_NUM_CH-1:0]                     dfi_wrdata_en_ph1,
  output wire [`PDC_NUM_CH*`PDC_DFI_DATA_W-1:0]     dfi_wrdata_ph1,
  output wire [`PDC_NUM_CH*`PDC_DFI_MASK_W-1:0]     dfi_wrdata_mask_ph1,

  // PHY read data
  output wire [`PDC_NUM_CH-1:0]                     dfi_rddata_en_ph0,
  output wire [`PDC_NUM_CH-1:0]                     dfi_rddata_en_ph1,
  input  wire [`PDC_NUM_CH-1:0]                     dfi_rddata_valid_ph0,
  input  wire [`PDC_NUM_CH*`PDC_DFI_DATA_W-1:0]     dfi_rddata_ph0,
  input  wire [`PDC_NUM_CH-1:0]                     dfi_rddata_valid_ph1,
  input  wire [`PDC_NUM_CH*`PDC_DFI_DATA_W-1:0]     dfi_rddata_ph1,

  // PHY update and controller update
  input  wire [`PDC_NUM_CH-1:0]                     dfi_phyupd_req,
  output wire [`PDC_NUM_CH-1:0]                     dfi_phyupd_ack,
  output wire [`PDC_NUM_CH-1:0]                     dfi_ctrlupd_req,
  input  wire [`PDC_NUM_CH-1:0]                     dfi_ctrlupd_ack,

  // init and frequency
  output wire [`PDC_NUM_CH-1:0]                     dfi_init_start,
  output wire [`PDC_NUM_CH*`PDC_FREQ_W-1:0]         dfi_frequency,
  input  wire [`PDC_NUM_CH-1:0]                     dfi_init_complete,

  // low power, clock and reset
  output wire [`PDC_NUM_CH-1:0]                     dfi_lp_req,
  output wire [`PDC_NUM_CH*`PDC_LP_WAKEUP_W-1:0]    dfi_lp_wakeup,
  input  wire [`PDC_NUM_CH-1:0]                     dfi_lp_ack,
  output wire [`PDC_NUM_CH-1:0]                     dfi_dram_clk_disable,
  output wire [`PDC_NUM_CH-1:0]                     dfi_reset_n,

  output wire                                       irq
);

  `include "pdc_params.vh"
  `include "pdc_regmap.vh"

  // resets
  wire ctrl_rst_n;
  wire apb_rst_n;

  pdc_rst_sync u_ctrl_rst_sync (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(ctrl_rst_n)
  );

  pdc_rst_sync u_apb_rst_sync (
      .clk      (pclk),
      .rst_n_in (presetn),
      .rst_n_out(apb_rst_n)
  );

  // register block
  wire [PDC_CFG_W-1:0]         cfg;
  wire [ PDC_TV_W-1:0]         tim;
  wire                         reg_req;
  wire                         reg_write;
  wire [`PDC_APB_ADDR_W-1:0]   reg_addr;
  wire [`PDC_APB_DATA_W-1:0]   reg_wdata;
  wire                         reg_ack;
  wire [`PDC_APB_DATA_W-1:0]   reg_rdata;
  wire [`PDC_LIST_IDX_W-1:0]   list_addr;
  wire [`PDC_LIST_ENTRY_W-1:0] list_data;
  wire                         ctrl_init_start;
  wire                         ctrl_freq_req;
  wire [`PDC_FREQ_W-1:0]       ctrl_freq_target;
  wire                         ctrl_retrain_req;
  wire                         ctrl_deep_sleep;
  wire                         ctrl_sr_req;
  wire [`PDC_INT_EVENT_W-1:0]  int_event;

  pdc_apb_cdc u_apb_cdc (
      .pclk     (pclk),
      .presetn  (apb_rst_n),
      .clk      (clk),
      .rst_n    (ctrl_rst_n),
      .psel     (psel),
      .penable  (penable),
      .pwrite   (pwrite),
      .paddr    (paddr),
      .pwdata   (pwdata),
      .prdata   (prdata),
      .pready   (pready),
      .pslverr  (pslverr),
      .reg_req  (reg_req),
      .reg_write(reg_write),
      .reg_addr (reg_addr),
      .reg_wdata(reg_wdata),
      .reg_ack  (reg_ack),
      .reg_rdata(reg_rdata)
  );

  // channel state
  wire [`PDC_NUM_CH-1:0]                  ch_idle;
  wire [`PDC_NUM_CH*`PDC_WAKE_LAT_W-1:0]  unused_wake_lat;
  wire [`PDC_NUM_CH*`PDC_PWR_STATE_W-1:0] ch_pwr_state;
  wire [`PDC_NUM_CH-1:0]                  ch_ref_overflow;
  wire [`PDC_NUM_CH-1:0]                  ch_mr4_alarm;
  wire [`PDC_NUM_CH-1:0]                  ch_phy_timeout;
  wire [`PDC_NUM_CH*`PDC_DROP_CNT_W-1:0]  ch_drop_total;
  reg  [`PDC_NUM_CH-1:0]                  ch_phy_timeout_seen;
  wire                                    ch_lp_timeout_event;
  wire [`PDC_NUM_CH-1:0]                  ch_init_done;
  wire [`PDC_NUM_CH-1:0]                  ch_run;
  wire [`PDC_NUM_CH-1:0]                  arb_gfree;
  wire [`PDC_NUM_CH-1:0]                  ch_drained;
  wire [`PDC_NUM_CH-1:0]                  gseq_cmd_ready;
  wire [`PDC_NUM_CH-1:0]                  ch_mrr_valid;
  wire [`PDC_NUM_CH*`PDC_MRR_DATA_W-1:0]  ch_mrr_data;
  wire [`PDC_NUM_CH-1:0]                  ch_mr4_valid;
  wire [`PDC_NUM_CH*`PDC_MR4_CODE_W-1:0]  ch_mr4_code;

  // sequencers
  wire                                   maint_tim_load;
  wire                                   fc_active;
  wire                                   fc_list_start;
  wire [`PDC_FREQ_W-1:0]                 fc_list_sel;
  wire                                   fc_list_done;
  wire                                   fc_list_err;
  wire [`PDC_NUM_CH-1:0]                 maint_gseq_req;
  wire [`PDC_NUM_CH-1:0]                 maint_gseq_stop;
  wire [`PDC_NUM_CH-1:0]                 maint_gseq_own;
  wire [`PDC_NUM_CH-1:0]                 maint_cmd_valid;
  wire [`PDC_NUM_CH*`PDC_OP_W-1:0]       maint_cmd_op;
  wire [`PDC_NUM_CH*`PDC_BANK_W-1:0]     maint_cmd_bank;
  wire [`PDC_NUM_CH*`PDC_ROW_W-1:0]      maint_cmd_arg;
  wire [`PDC_NUM_CH-1:0]                 pseq_req;
  wire [`PDC_NUM_CH-1:0]                 pseq_gnt;
  wire [`PDC_NUM_CH-1:0]                 pseq_cmd_valid;
  wire [`PDC_NUM_CH*`PDC_OP_W-1:0]       pseq_cmd_op;
  wire [`PDC_NUM_CH*`PDC_BANK_W-1:0]     pseq_cmd_bank;
  wire [`PDC_NUM_CH*`PDC_ROW_W-1:0]      pseq_cmd_arg;
  wire [`PDC_NUM_CH-1:0]                 pseq_cmd_ready;
  wire [`PDC_NUM_CH-1:0]                 maint_init_start;
  wire [`PDC_FREQ_W-1:0]                 maint_frequency;
  wire                                   maint_phy_busy;
  wire                                   list_busy;
  wire                                   maint_blocked;
  wire [`PDC_LIST_IDX_W-1:0]             list_pc;
  wire [`PDC_LIST_ERR_W-1:0]             list_err_code;
  wire [`PDC_NUM_CH-1:0]                 mrr_valid;
  wire [`PDC_NUM_CH*`PDC_MR_ADDR_W-1:0]  mrr_ma;
  wire [`PDC_NUM_CH*`PDC_MRR_DATA_W-1:0] mrr_data;
  wire                                   ev_list_done;
  wire                                   ev_list_err;
  wire                                   maint_ev_timeout;
  wire                                   maint_ev_mrr_timeout;
  wire                                   ev_retrain_done;
  wire [`PDC_NUM_CH-1:0]                 ev_osc_drift;

  wire [`PDC_NUM_CH-1:0]             fc_gseq_req;
  wire [`PDC_NUM_CH-1:0]             fc_gseq_freq;
  wire [`PDC_NUM_CH-1:0]             fc_gseq_stop;
  wire [`PDC_NUM_CH-1:0]             fc_gseq_clk_chg;
  wire [`PDC_NUM_CH-1:0]             fc_gseq_own;
  wire [`PDC_NUM_CH-1:0]             fc_cmd_valid;
  wire [`PDC_NUM_CH*`PDC_OP_W-1:0]   fc_cmd_op;
  wire [`PDC_NUM_CH*`PDC_BANK_W-1:0] fc_cmd_bank;
  wire [`PDC_NUM_CH*`PDC_ROW_W-1:0]  fc_cmd_arg;
  wire [`PDC_NUM_CH-1:0]             fc_init_start;
  wire [`PDC_FREQ_W-1:0]             fc_frequency;
  wire                               fc_tim_load;
  wire [`PDC_FREQ_W-1:0]             fc_tim_bank;
  wire [`PDC_FREQ_W-1:0]             cur_setpoint;
  wire                               freq_busy;
  wire                               fc_blocked;
  wire                               ev_freq_done;
  wire                               ev_freq_err;
  wire                               fc_ev_timeout;

  // low-power handshake timeouts of the channels
  always @(posedge clk or negedge ctrl_rst_n) begin
    if (!ctrl_rst_n) ch_phy_timeout_seen <= {PDC_NUM_CH{1'b0}};
    else ch_phy_timeout_seen <= ch_phy_timeout;
  end

  assign ch_lp_timeout_event = |(ch_phy_timeout & ~ch_phy_timeout_seen);

  assign int_event = {
    maint_ev_mrr_timeout,
    ev_freq_err,
    ev_retrain_done,
    ev_osc_drift,
    ch_mr4_alarm,
    ch_ref_overflow,
    maint_ev_timeout || fc_ev_timeout || ch_lp_timeout_event,
    ev_freq_done,
    ev_list_err,
    ev_list_done
  };

  pdc_regs u_regs (
      .clk             (clk),
      .rst_n           (ctrl_rst_n),
      .reg_req         (reg_req),
      .reg_write       (reg_write),
      .reg_addr        (reg_addr),
      .reg_wdata       (reg_wdata),
      .reg_ack         (reg_ack),
      .reg_rdata       (reg_rdata),
      .cfg             (cfg),
      .tim             (tim),
      .list_addr       (list_addr),
      .list_data       (list_data),
      .ctrl_init_start (ctrl_init_start),
      .ctrl_freq_req   (ctrl_freq_req),
      .ctrl_freq_target(ctrl_freq_target),
      .ctrl_retrain_req(ctrl_retrain_req),
      .ctrl_deep_sleep (ctrl_deep_sleep),
      .ctrl_sr_req     (ctrl_sr_req),
      .maint_tim_load  (maint_tim_load),
      .fc_tim_load     (fc_tim_load),
      .fc_tim_bank     (fc_tim_bank),
      .ch_idle         (ch_idle),
      .ch_init_done    (ch_init_done),
      .cur_setpoint    (cur_setpoint),
      .list_busy       (list_busy),
      .freq_busy       (freq_busy),
      .ch_blocked      (maint_blocked || fc_blocked || (|ch_phy_timeout)),
      .ch_pwr_state    (ch_pwr_state),
      .list_pc         (list_pc),
      .list_err_code   (list_err_code),
      .sched_drop      (ch_drop_total),
      .int_event       (int_event),
      .irq             (irq),
      .mrr_valid       (mrr_valid),
      .mrr_ma          (mrr_ma),
      .mrr_data        (mrr_data)
  );

  pdc_maint u_maint (
      .clk              (clk),
      .rst_n            (ctrl_rst_n),
      .cfg              (cfg),
      .tim              (tim),
      .list_addr        (list_addr),
      .list_data        (list_data),
      .init_start       (ctrl_init_start),
      .retrain_req      (ctrl_retrain_req),
      .tim_load_init    (maint_tim_load),
      .fc_active        (fc_active),
      .fc_list_start    (fc_list_start),
      .fc_list_sel      (fc_list_sel),
      .fc_list_done     (fc_list_done),
      .fc_list_err      (fc_list_err),
      .gseq_req         (maint_gseq_req),
      .gseq_stop        (maint_gseq_stop),
      .gseq_own         (maint_gseq_own),
      .arb_gfree        (arb_gfree),
      .ch_drained       (ch_drained),
      .gseq_cmd_valid   (maint_cmd_valid),
      .gseq_cmd_op      (maint_cmd_op),
      .gseq_cmd_bank    (maint_cmd_bank),
      .gseq_cmd_arg     (maint_cmd_arg),
      .gseq_cmd_ready   (gseq_cmd_ready),
      .pseq_req         (pseq_req),
      .pseq_gnt         (pseq_gnt),
      .pseq_cmd_valid   (pseq_cmd_valid),
      .pseq_cmd_op      (pseq_cmd_op),
      .pseq_cmd_bank    (pseq_cmd_bank),
      .pseq_cmd_arg     (pseq_cmd_arg),
      .pseq_cmd_ready   (pseq_cmd_ready),
      .ch_mrr_valid     (ch_mrr_valid),
      .ch_mrr_data      (ch_mrr_data),
      .ch_mr4_valid     (ch_mr4_valid),
      .ch_mr4_code      (ch_mr4_code),
      .dfi_init_start   (maint_init_start),
      .dfi_frequency    (maint_frequency),
      .phy_init_busy    (maint_phy_busy),
      .dfi_init_complete(dfi_init_complete),
      .dfi_reset_n      (dfi_reset_n),
      .dfi_ctrlupd_req  (dfi_ctrlupd_req),
      .dfi_ctrlupd_ack  (dfi_ctrlupd_ack),
      .ch_init_done     (ch_init_done),
      .ch_run           (ch_run),
      .list_busy        (list_busy),
      .ch_blocked       (maint_blocked),
      .list_pc          (list_pc),
      .list_err_code    (list_err_code),
      .mrr_valid        (mrr_valid),
      .mrr_ma           (mrr_ma),
      .mrr_data         (mrr_data),
      .ev_list_done     (ev_list_done),
      .ev_list_err      (ev_list_err),
      .ev_phy_timeout   (maint_ev_timeout),
      .ev_mrr_timeout   (maint_ev_mrr_timeout),
      .ev_retrain_done  (ev_retrain_done),
      .ev_osc_drift     (ev_osc_drift)
  );

  pdc_freq_chg u_freq_chg (
      .clk              (clk),
      .rst_n            (ctrl_rst_n),
      .cfg              (cfg),
      .freq_req         (ctrl_freq_req),
      .freq_target      (ctrl_freq_target),
      .maint_busy       (list_busy),
      .ch_init_done     (ch_run),
      .fc_active        (fc_active),
      .gseq_req         (fc_gseq_req),
      .gseq_freq        (fc_gseq_freq),
      .gseq_stop        (fc_gseq_stop),
      .gseq_clk_chg     (fc_gseq_clk_chg),
      .gseq_own         (fc_gseq_own),
      .arb_gfree        (arb_gfree),
      .ch_drained       (ch_drained),
      .ch_pwr_state     (ch_pwr_state),
      .gseq_cmd_valid   (fc_cmd_valid),
      .gseq_cmd_op      (fc_cmd_op),
      .gseq_cmd_bank    (fc_cmd_bank),
      .gseq_cmd_arg     (fc_cmd_arg),
      .gseq_cmd_ready   (gseq_cmd_ready),
      .list_start       (fc_list_start),
      .list_sel         (fc_list_sel),
      .list_done        (fc_list_done),
      .list_err         (fc_list_err),
      .dfi_init_start   (fc_init_start),
      .dfi_frequency    (fc_frequency),
      .dfi_init_complete(dfi_init_complete),
      .dfi_reset_n      (dfi_reset_n),
      .tim_load         (fc_tim_load),
      .tim_bank         (fc_tim_bank),
      .cur_setpoint     (cur_setpoint),
      .freq_busy        (freq_busy),
      .ch_blocked       (fc_blocked),
      .ev_freq_done     (ev_freq_done),
      .ev_freq_err      (ev_freq_err),
      .ev_phy_timeout   (fc_ev_timeout)
  );

  // One global owner at a time, so the two sequencers share the channel ports by OR, and the
  // frequency change wins the command fields while its own valid is up.
  wire [`PDC_NUM_CH-1:0] gseq_req = maint_gseq_req | fc_gseq_req;
  wire [`PDC_NUM_CH-1:0] gseq_freq = fc_gseq_freq;
  wire [`PDC_NUM_CH-1:0] gseq_stop = maint_gseq_stop | fc_gseq_stop;
  wire [`PDC_NUM_CH-1:0] gseq_own = maint_gseq_own | fc_gseq_own;
  wire [`PDC_NUM_CH-1:0] gseq_cmd_valid = maint_cmd_valid | fc_cmd_valid;
  wire [`PDC_NUM_CH*`PDC_OP_W-1:0]   gseq_cmd_op;
  wire [`PDC_NUM_CH*`PDC_BANK_W-1:0] gseq_cmd_bank;
  wire [`PDC_NUM_CH*`PDC_ROW_W-1:0]  gseq_cmd_arg;

  genvar gc;
  generate
    for (gc = 0; gc < PDC_NUM_CH; gc = gc + 1) begin : g_gseq_mux
      assign gseq_cmd_op[gc*`PDC_OP_W+:`PDC_OP_W] =
          fc_cmd_valid[gc] ? fc_cmd_op[gc*`PDC_OP_W+:`PDC_OP_W]
                           : maint_cmd_op[gc*`PDC_OP_W+:`PDC_OP_W];
      assign gseq_cmd_bank[gc*PDC_BANK_W+:PDC_BANK_W] =
          fc_cmd_valid[gc] ? fc_cmd_bank[gc*PDC_BANK_W+:PDC_BANK_W]
                           : maint_cmd_bank[gc*PDC_BANK_W+:PDC_BANK_W];
      assign gseq_cmd_arg[gc*PDC_ROW_W+:PDC_ROW_W] =
          fc_cmd_valid[gc] ? fc_cmd_arg[gc*PDC_ROW_W+:PDC_ROW_W]
                           : maint_cmd_arg[gc*PDC_ROW_W+:PDC_ROW_W];
    end
  endgenerate

  // PHY init and frequency handshakes
  assign dfi_init_start = maint_init_start | fc_init_start;
  assign dfi_frequency  = maint_phy_busy ? {PDC_NUM_CH{maint_frequency}}
                                         : {PDC_NUM_CH{fc_frequency}};

  // port side
  wire [PDC_NUM_PORTS-1:0]                           prt_rd_valid;
  wire [PDC_NUM_PORTS-1:0]                           prt_rd_ready;
  wire [PDC_NUM_PORTS-1:0]                           prt_rd_ch;
  wire [PDC_NUM_PORTS*PDC_BANK_W-1:0]                prt_rd_bank;
  wire [PDC_NUM_PORTS*PDC_ROW_W-1:0]                 prt_rd_row;
  wire [PDC_NUM_PORTS*PDC_LINE_COL_W-1:0]            prt_rd_line;
  wire [PDC_NUM_PORTS*PDC_GMASK_W-1:0]               prt_rd_gmask;
  wire [PDC_NUM_PORTS*PDC_LINE_GRANS*PDC_SLOT_W-1:0] prt_rd_slot;
  wire [PDC_NUM_PORTS*PDC_URG_W-1:0]                 prt_rd_urg;
  wire [PDC_NUM_PORTS-1:0]                           prt_rd_disp;
  wire [PDC_NUM_PORTS-1:0]                           prt_wr_valid;
  wire [PDC_NUM_PORTS-1:0]                           prt_wr_ready;
  wire [PDC_NUM_PORTS-1:0]                           prt_wr_ch;
  wire [PDC_NUM_PORTS*PDC_BANK_W-1:0]                prt_wr_bank;
  wire [PDC_NUM_PORTS*PDC_ROW_W-1:0]                 prt_wr_row;
  wire [PDC_NUM_PORTS*PDC_LINE_COL_W-1:0]            prt_wr_line;
  wire [PDC_NUM_PORTS*PDC_GMASK_W-1:0]               prt_wr_gmask;
  wire [PDC_NUM_PORTS*PDC_LINE_W-1:0]                prt_wr_data;
  wire [PDC_NUM_PORTS*PDC_LINE_MASK_W-1:0]           prt_wr_strb;
  wire [PDC_NUM_PORTS*PDC_URG_W-1:0]                 prt_wr_urg;

  // channel side, channel c in [c*W +: W]
  wire [PDC_NUM_CH*PDC_NUM_PORTS-1:0] ch_rd_valid;
  wire [PDC_NUM_CH*PDC_NUM_PORTS-1:0] ch_rd_ready;
  wire [PDC_NUM_CH*PDC_NUM_PORTS-1:0] ch_wr_valid;
  wire [PDC_NUM_CH*PDC_NUM_PORTS-1:0] ch_wr_ready;
  wire [PDC_NUM_CH*PDC_NUM_PORTS-1:0] ch_wr_done;
  wire [PDC_NUM_CH*PDC_NUM_PORTS-1:0] ch_rd_done;
  wire [PDC_NUM_CH*PDC_NUM_PORTS-1:0] ch_fwd_ready;
  wire [PDC_NUM_CH-1:0]               ch_rdata_valid;
  wire [PDC_NUM_CH*PDC_PORT_W-1:0]    ch_rdata_port;
  wire [PDC_NUM_CH*PDC_SLOT_W-1:0]    ch_rdata_slot;
  wire [PDC_NUM_CH*PDC_GRAN_W-1:0]    ch_rdata_data;
  wire [PDC_NUM_CH-1:0]               ch_fwd_valid;
  wire [PDC_NUM_CH*PDC_PORT_W-1:0]    ch_fwd_port;
  wire [PDC_NUM_CH*PDC_SLOT_W-1:0]    ch_fwd_slot;
  wire [PDC_NUM_CH*PDC_GRAN_W-1:0]    ch_fwd_data;
  wire [PDC_NUM_PORTS-1:0]            qos_over;

  genvar gp;
  generate
    for (gp = 0; gp < PDC_NUM_PORTS; gp = gp + 1) begin : g_port
      wire [PDC_AXI_ADDR_W-1:0]                       rdp_map_addr;
      wire [PDC_AXI_ADDR_W-1:0]                       rdp_chk_addr;
      wire                                            rd_map_ch;
      wire [PDC_BANK_W-1:0]                           rd_map_bank;
      wire [PDC_ROW_W-1:0]                            rd_map_row;
      wire [PDC_COL_W-1:0]                            rd_map_col;
      wire                                            rd_map_decerr;
      wire [PDC_AXI_ADDR_W-1:0]                       wrp_map_addr;
      wire [PDC_AXI_ADDR_W-1:0]                       wrp_chk_addr;
      wire                                            wr_map_ch;
      wire [PDC_BANK_W-1:0]                           wr_map_bank;
      wire [PDC_ROW_W-1:0]                            wr_map_row;
      wire [PDC_COL_W-1:0]                            wr_map_col;
      wire                                            wr_map_decerr;
      wire                                            rdp_alloc_valid;
      wire [PDC_AXI_ID_W-1:0]                         rdp_alloc_id;
      wire [PDC_AXI_LEN_W-1:0]                        rdp_alloc_len;
      wire [2:0]                                      rdp_alloc_size;
      wire [4:0]                                      rdp_alloc_wmask;
      wire [`PDC_NUM_CH-1:0]                          rdp_alloc_resp;
      wire [4:0]                                      rrt_alloc_idx;
      wire                                            rdp_resv_valid;
      wire                                            rdp_resv_ch;
      wire                                            rdp_resv_pair;
      wire [PDC_LINE_GRANS*PDC_SLOT_W-1:0]            rdp_resv_slot;
      wire [4:0]                                      rdp_resv_burst;
      wire [4:0]                                      rdp_resv_off;
      wire [PDC_LINE_GRANS*(PDC_GRAN_SHIFT+1)-1:0]    rdp_resv_beats;
      wire                                            rdp_resv_last;
      wire [PDC_NUM_CH-1:0]                           rrt_slot_vld;
      wire [PDC_NUM_CH-1:0]                           rrt_slot_pair;
      wire [PDC_NUM_CH*PDC_LINE_GRANS*PDC_SLOT_W-1:0] rrt_slot_idx;
      wire                                            rrt_retire;
      wire [PDC_NUM_CH-1:0]                           port_fwd_ready;

      pdc_addr_map u_rd_map (
          .cfg           (cfg),
          .map_addr      (rdp_map_addr),
          .map_chk_addr  (rdp_chk_addr),
          .map_ch        (rd_map_ch),
          .map_bank      (rd_map_bank),
          .map_row       (rd_map_row),
          .map_col       (rd_map_col),
          .map_chk_decerr(rd_map_decerr)
      );

      pdc_addr_map u_wr_map (
          .cfg           (cfg),
          .map_addr      (wrp_map_addr),
          .map_chk_addr  (wrp_chk_addr),
          .map_ch        (wr_map_ch),
          .map_bank      (wr_map_bank),
          .map_row       (wr_map_row),
          .map_col       (wr_map_col),
          .map_chk_decerr(wr_map_decerr)
      );

      pdc_port_rd #(
          .PORT(gp)
      ) u_port_rd (
          .clk            (clk),
          .rst_n          (ctrl_rst_n),
          .cfg            (cfg),
          .s_arid         (s_arid[gp*PDC_AXI_ID_W +: PDC_AXI_ID_W]),
          .s_araddr       (s_araddr[gp*PDC_AXI_ADDR_W +: PDC_AXI_ADDR_W]),
          .s_arlen        (s_arlen[gp*PDC_AXI_LEN_W +: PDC_AXI_LEN_W]),
          .s_arsize       (s_arsize[gp*3+:3]),
          .s_arburst      (s_arburst[gp*2+:2]),
          .s_arlock       (s_arlock[gp]),
          .s_arqos        (s_arqos[gp*4+:4]),
          .s_arvalid      (s_arvalid[gp]),
          .s_arready      (s_arready[gp]),
          .rdp_map_addr   (rdp_map_addr),
          .rdp_chk_addr   (rdp_chk_addr),
          .map_ch         (rd_map_ch),
          .map_bank       (rd_map_bank),
          .map_row        (rd_map_row),
          .map_col        (rd_map_col),
          .map_chk_decerr (rd_map_decerr),
          .prt_rd_valid   (prt_rd_valid[gp]),
          .prt_rd_ready   (prt_rd_ready[gp]),
          .prt_rd_ch      (prt_rd_ch[gp]),
          .prt_rd_bank    (prt_rd_bank[gp*PDC_BANK_W +: PDC_BANK_W]),
          .prt_rd_row     (prt_rd_row[gp*PDC_ROW_W +: PDC_ROW_W]),
          .prt_rd_line    (prt_rd_line[gp*PDC_LINE_COL_W +: PDC_LINE_COL_W]),
          .prt_rd_gmask   (prt_rd_gmask[gp*PDC_GMASK_W +: PDC_GMASK_W]),
          .prt_rd_slot    (prt_rd_slot[gp*PDC_LINE_GRANS*PDC_SLOT_W +: PDC_LINE_GRANS*PDC_SLOT_W]),
          .prt_rd_urg     (prt_rd_urg[gp*PDC_URG_W +: PDC_URG_W]),
          .prt_rd_disp    (prt_rd_disp[gp]),
          .rdp_alloc_valid(rdp_alloc_valid),
          .rdp_alloc_id   (rdp_alloc_id),
          .rdp_alloc_len  (rdp_alloc_len),
          .rdp_alloc_size (rdp_alloc_size),
          .rdp_alloc_wmask(rdp_alloc_wmask),
          .rdp_alloc_resp (rdp_alloc_resp),
          .rrt_alloc_idx  (rrt_alloc_idx),
          .rdp_resv_valid (rdp_resv_valid),
          .rdp_resv_ch    (rdp_resv_ch),
          .rdp_resv_pair  (rdp_resv_pair),
          .rdp_resv_slot  (rdp_resv_slot),
          .rdp_resv_burst (rdp_resv_burst),
          .rdp_resv_off   (rdp_resv_off),
          .rdp_resv_beats (rdp_resv_beats),
          .rdp_resv_last  (rdp_resv_last),
          .rrt_slot_vld   (rrt_slot_vld),
          .rrt_slot_pair  (rrt_slot_pair),
          .rrt_slot_idx   (rrt_slot_idx),
          .rrt_retire     (rrt_retire)
      );

      pdc_port_wr u_port_wr (
          .clk           (clk),
          .rst_n         (ctrl_rst_n),
          .cfg           (cfg),
          .s_awid        (s_awid[gp*PDC_AXI_ID_W +: PDC_AXI_ID_W]),
          .s_awaddr      (s_awaddr[gp*PDC_AXI_ADDR_W +: PDC_AXI_ADDR_W]),
          .s_awlen       (s_awlen[gp*PDC_AXI_LEN_W +: PDC_AXI_LEN_W]),
          .s_awsize      (s_awsize[gp*3+:3]),
          .s_awburst     (s_awburst[gp*2+:2]),
          .s_awlock      (s_awlock[gp]),
          .s_awqos       (s_awqos[gp*4+:4]),
          .s_awvalid     (s_awvalid[gp]),
          .s_awready     (s_awready[gp]),
          .s_wdata       (s_wdata[gp*PDC_AXI_DATA_W +: PDC_AXI_DATA_W]),
          .s_wstrb       (s_wstrb[gp*PDC_AXI_STRB_W +: PDC_AXI_STRB_W]),
          .s_wlast       (s_wlast[gp]),
          .s_wvalid      (s_wvalid[gp]),
          .s_wready      (s_wready[gp]),
          .s_bid         (s_bid[gp*PDC_AXI_ID_W +: PDC_AXI_ID_W]),
          .s_bresp       (s_bresp[gp*2+:2]),
          .s_bvalid      (s_bvalid[gp]),
          .s_bready      (s_bready[gp]),
          .wrp_map_addr  (wrp_map_addr),
          .wrp_chk_addr  (wrp_chk_addr),
          .map_ch        (wr_map_ch),
          .map_bank      (wr_map_bank),
          .map_row       (wr_map_row),
          .map_col       (wr_map_col),
          .map_chk_decerr(wr_map_decerr),
          .prt_wr_valid  (prt_wr_valid[gp]),
          .prt_wr_ch     (prt_wr_ch[gp]),
          .prt_wr_bank   (prt_wr_bank[gp*PDC_BANK_W +: PDC_BANK_W]),
          .prt_wr_row    (prt_wr_row[gp*PDC_ROW_W +: PDC_ROW_W]),
          .prt_wr_line   (prt_wr_line[gp*PDC_LINE_COL_W +: PDC_LINE_COL_W]),
          .prt_wr_gmask  (prt_wr_gmask[gp*PDC_GMASK_W +: PDC_GMASK_W]),
          .prt_wr_data   (prt_wr_data[gp*PDC_LINE_W +: PDC_LINE_W]),
          .prt_wr_strb   (prt_wr_strb[gp*PDC_LINE_MASK_W +: PDC_LINE_MASK_W]),
          .prt_wr_urg    (prt_wr_urg[gp*PDC_URG_W +: PDC_URG_W]),
          .prt_wr_ready  (prt_wr_ready[gp]),
          .adm_wr_done   ({ch_wr_done[PDC_NUM_PORTS+gp], ch_wr_done[gp]})
      );

      pdc_rd_return #(
          .PORT(gp)
      ) u_rd_return (
          .clk            (clk),
          .rst_n          (ctrl_rst_n),
          .s_rid          (s_rid[gp*PDC_AXI_ID_W +: PDC_AXI_ID_W]),
          .s_rdata        (s_rdata[gp*PDC_AXI_DATA_W +: PDC_AXI_DATA_W]),
          .s_rresp        (s_rresp[gp*2+:2]),
          .s_rlast        (s_rlast[gp]),
          .s_rvalid       (s_rvalid[gp]),
          .s_rready       (s_rready[gp]),
          .rdp_alloc_valid(rdp_alloc_valid),
          .rdp_alloc_id   (rdp_alloc_id),
          .rdp_alloc_len  (rdp_alloc_len),
          .rdp_alloc_size (rdp_alloc_size),
          .rdp_alloc_wmask(rdp_alloc_wmask),
          .rdp_alloc_resp (rdp_alloc_resp),
          .rrt_alloc_idx  (rrt_alloc_idx),
          .rdp_resv_valid (rdp_resv_valid),
          .rdp_resv_ch    (rdp_resv_ch),
          .rdp_resv_pair  (rdp_resv_pair),
          .rdp_resv_slot  (rdp_resv_slot),
          .rdp_resv_burst (rdp_resv_burst),
          .rdp_resv_off   (rdp_resv_off),
          .rdp_resv_beats (rdp_resv_beats),
          .rdp_resv_last  (rdp_resv_last),
          .rrt_slot_vld   (rrt_slot_vld),
          .rrt_slot_pair  (rrt_slot_pair),
          .rrt_slot_idx   (rrt_slot_idx),
          .rrt_retire     (rrt_retire),
          .ch_rdata_valid (ch_rdata_valid),
          .ch_rdata_port  (ch_rdata_port),
          .ch_rdata_slot  (ch_rdata_slot),
          .ch_rdata_data  (ch_rdata_data),
          .ch_fwd_valid   (ch_fwd_valid),
          .ch_fwd_port    (ch_fwd_port),
          .ch_fwd_slot    (ch_fwd_slot),
          .ch_fwd_data    (ch_fwd_data),
          .ch_fwd_ready   (port_fwd_ready)
      );

      // requests go to the channel named by ch, ready comes back from it
      assign ch_rd_valid[gp]                = prt_rd_valid[gp] && !prt_rd_ch[gp];
      assign ch_rd_valid[PDC_NUM_PORTS+gp]  = prt_rd_valid[gp] && prt_rd_ch[gp];
      assign ch_wr_valid[gp]                = prt_wr_valid[gp] && !prt_wr_ch[gp];
      assign ch_wr_valid[PDC_NUM_PORTS+gp]  = prt_wr_valid[gp] && prt_wr_ch[gp];
      assign prt_rd_ready[gp] = prt_rd_ch[gp] ? ch_rd_ready[PDC_NUM_PORTS+gp] : ch_rd_ready[gp];
      assign prt_wr_ready[gp] = prt_wr_ch[gp] ? ch_wr_ready[PDC_NUM_PORTS+gp] : ch_wr_ready[gp];
      assign ch_fwd_ready[gp]               = port_fwd_ready[0];
      assign ch_fwd_ready[PDC_NUM_PORTS+gp] = port_fwd_ready[1];
    end
  endgenerate

  pdc_qos u_qos (
      .clk        (clk),
      .rst_n      (ctrl_rst_n),
      .cfg        (cfg),
      .adm_rd_done(ch_rd_done),
      .adm_wr_done(ch_wr_done),
      .qos_over   (qos_over)
  );

  // channels
  generate
    for (gc = 0; gc < 2; gc = gc + 1) begin : g_channel
      pdc_channel u_channel (
          .clk                 (clk),
          .rst_n               (ctrl_rst_n),
          .cfg                 (cfg),
          .tim                 (tim),
          .ch_rd_valid         (ch_rd_valid[gc*PDC_NUM_PORTS+:PDC_NUM_PORTS]),
          .ch_rd_ready         (ch_rd_ready[gc*PDC_NUM_PORTS+:PDC_NUM_PORTS]),
          .ch_rd_bank          (prt_rd_bank),
          .ch_rd_row           (prt_rd_row),
          .ch_rd_line          (prt_rd_line),
          .ch_rd_gmask         (prt_rd_gmask),
          .ch_rd_slot          (prt_rd_slot),
          .ch_rd_urg           (prt_rd_urg),
          .ch_rd_disp          (prt_rd_disp),
          .ch_wr_valid         (ch_wr_valid[gc*PDC_NUM_PORTS+:PDC_NUM_PORTS]),
          .ch_wr_ready         (ch_wr_ready[gc*PDC_NUM_PORTS+:PDC_NUM_PORTS]),
          .ch_wr_bank          (prt_wr_bank),
          .ch_wr_row           (prt_wr_row),
          .ch_wr_line          (prt_wr_line),
          .ch_wr_gmask         (prt_wr_gmask),
          .ch_wr_data          (prt_wr_data),
          .ch_wr_strb          (prt_wr_strb),
          .ch_wr_urg           (prt_wr_urg),
          .ch_wr_done          (ch_wr_done[gc*PDC_NUM_PORTS+:PDC_NUM_PORTS]),
          .ch_rd_done          (ch_rd_done[gc*PDC_NUM_PORTS+:PDC_NUM_PORTS]),
          .ch_rdata_valid      (ch_rdata_valid[gc]),
          .ch_rdata_port       (ch_rdata_port[gc*2+:2]),
          .ch_rdata_slot       (ch_rdata_slot[gc*5+:5]),
          .ch_rdata_data       (ch_rdata_data[gc*256+:256]),
          .ch_fwd_valid        (ch_fwd_valid[gc]),
          .ch_fwd_ready        (ch_fwd_ready[gc*PDC_NUM_PORTS+:PDC_NUM_PORTS]),
          .ch_fwd_port         (ch_fwd_port[gc*2+:2]),
          .ch_fwd_slot         (ch_fwd_slot[gc*5+:5]),
          .ch_fwd_data         (ch_fwd_data[gc*256+:256]),
          .qos_over            (qos_over),
          .ch_init_done        (ch_run[gc]),
          .ch_dram_reset_n     (dfi_reset_n[gc]),
          .ch_idle             (ch_idle[gc]),
          .ch_pwr_state        (ch_pwr_state[gc*4+:4]),
          .ch_wake_lat         (unused_wake_lat[gc*12+:12]),
          .ch_ref_overflow     (ch_ref_overflow[gc]),
          .ch_mr4_alarm        (ch_mr4_alarm[gc]),
          .ch_phy_timeout      (ch_phy_timeout[gc]),
          .ch_drop_total       (ch_drop_total[gc*`PDC_DROP_CNT_W+:`PDC_DROP_CNT_W]),
          .ch_deep_sleep_req   (ctrl_deep_sleep),
          .ch_sr_req           (ctrl_sr_req),
          .gseq_req            (gseq_req[gc]),
          .gseq_freq           (gseq_freq[gc]),
          .arb_gfree           (arb_gfree[gc]),
          .gseq_own            (gseq_own[gc]),
          .gseq_cmd_valid      (gseq_cmd_valid[gc]),
          .gseq_cmd_op         (gseq_cmd_op[gc*5+:5]),
          .gseq_cmd_bank       (gseq_cmd_bank[gc*4+:4]),
          .gseq_cmd_arg        (gseq_cmd_arg[gc*18+:18]),
          .gseq_cmd_ready      (gseq_cmd_ready[gc]),
          .gseq_stop           (gseq_stop[gc]),
          .gseq_clk_chg        (fc_gseq_clk_chg[gc]),
          .ch_drained          (ch_drained[gc]),
          .pseq_req            (pseq_req[gc]),
          .pseq_gnt            (pseq_gnt[gc]),
          .pseq_cmd_valid      (pseq_cmd_valid[gc]),
          .pseq_cmd_op         (pseq_cmd_op[gc*5+:5]),
          .pseq_cmd_bank       (pseq_cmd_bank[gc*4+:4]),
          .pseq_cmd_arg        (pseq_cmd_arg[gc*18+:18]),
          .pseq_cmd_ready      (pseq_cmd_ready[gc]),
          .ch_mrr_valid        (ch_mrr_valid[gc]),
          .ch_mrr_data         (ch_mrr_data[gc*8+:8]),
          .ch_mr4_valid        (ch_mr4_valid[gc]),
          .ch_mr4_code         (ch_mr4_code[gc*3+:3]),
          .dfi_cmd_valid_ph0   (dfi_cmd_valid_ph0[gc]),
          .dfi_cmd_op_ph0      (dfi_cmd_op_ph0[gc*5+:5]),
          .dfi_cmd_bank_ph0    (dfi_cmd_bank_ph0[gc*4+:4]),
          .dfi_cmd_row_ph0     (dfi_cmd_row_ph0[gc*18+:18]),
          .dfi_cmd_col_ph0     (dfi_cmd_col_ph0[gc*6+:6]),
          .dfi_cmd_ap_ph0      (dfi_cmd_ap_ph0[gc]),
          .dfi_cmd_valid_ph1   (dfi_cmd_valid_ph1[gc]),
          .dfi_cmd_op_ph1      (dfi_cmd_op_ph1[gc*5+:5]),
          .dfi_cmd_bank_ph1    (dfi_cmd_bank_ph1[gc*4+:4]),
          .dfi_cmd_row_ph1     (dfi_cmd_row_ph1[gc*18+:18]),
          .dfi_cmd_col_ph1     (dfi_cmd_col_ph1[gc*6+:6]),
          .dfi_cmd_ap_ph1      (dfi_cmd_ap_ph1[gc]),
          .dfi_wrdata_en_ph0   (dfi_wrdata_en_ph0[gc]),
          .dfi_wrdata_ph0      (dfi_wrdata_ph0[gc*128+:128]),
          .dfi_wrdata_mask_ph0 (dfi_wrdata_mask_ph0[gc*16+:16]),
          .dfi_wrdata_en_ph1   (dfi_wrdata_en_ph1[gc]),
          .dfi_wrdata_ph1      (dfi_wrdata_ph1[gc*128+:128]),
          .dfi_wrdata_mask_ph1 (dfi_wrdata_mask_ph1[gc*16+:16]),
          .dfi_rddata_en_ph0   (dfi_rddata_en_ph0[gc]),
          .dfi_rddata_en_ph1   (dfi_rddata_en_ph1[gc]),
          .dfi_rddata_valid_ph0(dfi_rddata_valid_ph0[gc]),
          .dfi_rddata_ph0      (dfi_rddata_ph0[gc*128+:128]),
          .dfi_rddata_valid_ph1(dfi_rddata_valid_ph1[gc]),
          .dfi_rddata_ph1      (dfi_rddata_ph1[gc*128+:128]),
          .dfi_phyupd_req      (dfi_phyupd_req[gc]),
          .dfi_phyupd_ack      (dfi_phyupd_ack[gc]),
          .dfi_lp_req          (dfi_lp_req[gc]),
          .dfi_lp_wakeup       (dfi_lp_wakeup[gc*4+:4]),
          .dfi_lp_ack          (dfi_lp_ack[gc]),
          .dfi_dram_clk_disable(dfi_dram_clk_disable[gc])
      );
    end
  endgenerate

endmodule
