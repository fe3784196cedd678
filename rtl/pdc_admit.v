`include "pdc_widths.vh"

// Admission of one channel. Each port's read and write accesses wait in holding registers,
// and every cycle we pick at most one read and one write by class and round-robin (_s0). The
// picked accesses are compared on bank, row and line with the queues and with each other at
// _s1, and at _s2 the results become dependencies, a forward from the write buffer or a flush,
// and the queue entries are written. A read and a write picked together are ordered read first.
module pdc_admit #(
    parameter RDQ_DEPTH = 48,
    parameter WRQ_DEPTH = 32
) (
    input  wire                                                    clk,
    input  wire                                                    rst_n,
    input  wire [`PDC_CFG_W-1:0]                                   cfg,
    input  wire                                                    ch_init_done,
    input  wire [`PDC_NUM_PORTS-1:0]                               qos_over,
    input  wire [`PDC_NUM_PORTS-1:0]                               wbf_fwd_afull,

    // read requests
    input  wire [`PDC_NUM_PORTS-1:0]                               ch_rd_valid,
    output wire [`PDC_NUM_PORTS-1:0]                               ch_rd_ready,
    input  wire [`PDC_NUM_PORTS*`PDC_BANK_W-1:0]                   ch_rd_bank,
    input  wire [`PDC_NUM_PORTS*`PDC_ROW_W-1:0]                    ch_rd_row,
    input  wire [`PDC_NUM_PORTS*`PDC_LINE_COL_W-1:0]               ch_rd_line,
    input  wire [`PDC_NUM_PORTS*`PDC_GMASK_W-1:0]                  ch_rd_gmask,
    input  wire [`PDC_NUM_PORTS*`PDC_LINE_GRANS*`PDC_SLOT_W-1:0]   ch_rd_slot,
    input  wire [`PDC_NUM_PORTS*`PDC_URG_W-1:0]                    ch_rd_urg,
    input  wire [`PDC_NUM_PORTS-1:0]                               ch_rd_disp,
    output wire [`PDC_NUM_PORTS-1:0]                               ch_rd_done,

    // write requests
    input  wire [`PDC_NUM_PORTS-1:0]                               ch_wr_valid,
    output wire [`PDC_NUM_PORTS-1:0]                               ch_wr_ready,
    input  wire [`PDC_NUM_PORTS*`PDC_BANK_W-1:0]                   ch_wr_bank,
    input  wire [`PDC_NUM_PORTS*`PDC_ROW_W-1:0]                    ch_wr_row,
    input  wire [`PDC_NUM_PORTS*`PDC_LINE_COL_W-1:0]               ch_wr_line,
    input  wire [`PDC_NUM_PORTS*`PDC_GMASK_W-1:0]                  ch_wr_gmask,
    input  wire [`PDC_NUM_PORTS*`PDC_LINE_W-1:0]                   ch_wr_data,
    input  wire [`PDC_NUM_PORTS*`PDC_LINE_MASK_W-1:0]              ch_wr_strb,
    input  wire [`PDC_NUM_PORTS*`PDC_URG_W-1:0]                    ch_wr_urg,
    output wire [`PDC_NUM_PORTS-1:0]                               ch_wr_done,
    output wire                                                    adm_pending,

    // queue index allocation
    input  wire                                                    rdq_alloc_vld,
    input  wire                                                    rdq_alloc_norm,
    input  wire [`PDC_IDX_W(RDQ_DEPTH)-1:0]                        rdq_alloc_idx,
    output wire                                                    adm_rd_take_s0,
    input  wire                                                    wrq_alloc_vld,
    input  wire [`PDC_IDX_W(WRQ_DEPTH)-1:0]                        wrq_alloc_idx,
    output wire                                                    adm_wr_take_s0,

    // lookup keys
    output wire                                                    adm_rd_valid_s1,
    output wire [`PDC_BANK_W-1:0]                                  adm_rd_bank_s1,
    output wire [`PDC_ROW_W-1:0]                                   adm_rd_row_s1,
    output wire [`PDC_LINE_COL_W-1:0]                              adm_rd_line_s1,
    output wire [`PDC_GMASK_W-1:0]                                 adm_rd_gmask_s1,
    output wire                                                    adm_wr_valid_s1,
    output wire [`PDC_BANK_W-1:0]                                  adm_wr_bank_s1,
    output wire [`PDC_ROW_W-1:0]                                   adm_wr_row_s1,
    output wire [`PDC_LINE_COL_W-1:0]                              adm_wr_line_s1,
    output wire [`PDC_GMASK_W-1:0]                                 adm_wr_gmask_s1,

    // lookup results
    input  wire [RDQ_DEPTH-1:0]                                    rdq_lkp_wr_s2,
    input  wire [WRQ_DEPTH-1:0]                                    wrq_lkp_rd_s2,
    input  wire                                                    wrq_lkp_rd_full_s2,
    input  wire [WRQ_DEPTH-1:0]                                    wrq_lkp_wr_s2,
    input  wire [WRQ_DEPTH-1:0]                                    wrq_lkp_gran_s2,

    // read queue write
    output wire                                                    adm_rd_valid_s2,
    output wire                                                    adm_rd_release_s2,
    output wire [`PDC_IDX_W(RDQ_DEPTH)-1:0]                        adm_rd_idx_s2,
    output wire [`PDC_BANK_W-1:0]                                  adm_rd_bank_s2,
    output wire [`PDC_ROW_W-1:0]                                   adm_rd_row_s2,
    output wire [`PDC_LINE_COL_W-1:0]                              adm_rd_line_s2,
    output wire [`PDC_GMASK_W-1:0]                                 adm_rd_gmask_s2,
    output wire [`PDC_LINE_GRANS*(`PDC_PORT_W+`PDC_SLOT_W)-1:0]    adm_rd_tag_s2,
    output wire [`PDC_URG_W-1:0]                                   adm_rd_urg_s2,
    output wire                                                    adm_rd_disp_s2,
    output wire [`PDC_AGE_W-1:0]                                   adm_rd_age_s2,
    output wire                                                    adm_rd_dep_vld_s2,
    output wire [`PDC_IDX_W(WRQ_DEPTH)-1:0]                        adm_rd_dep_idx_s2,

    // write queue write
    output wire                                                    adm_wr_valid_s2,
    output wire [`PDC_IDX_W(WRQ_DEPTH)-1:0]                        adm_wr_idx_s2,
    output wire [`PDC_BANK_W-1:0]                                  adm_wr_bank_s2,
    output wire [`PDC_ROW_W-1:0]                                   adm_wr_row_s2,
    output wire [`PDC_LINE_COL_W-1:0]                              adm_wr_line_s2,
    output wire [`PDC_GMASK_W-1:0]                                 adm_wr_gmask_s2,
    output wire [`PDC_URG_W-1:0]                                   adm_wr_urg_s2,
    output wire [`PDC_LINE_GRANS-1:0]                              adm_wr_full_s2,
    output wire [`PDC_AGE_W-1:0]                                   adm_wr_age_s2,
    output wire [RDQ_DEPTH-1:0]                                    adm_wr_dep_rd_s2,
    output wire                                                    adm_wr_dep_vld_s2,
    output wire [`PDC_IDX_W(WRQ_DEPTH)-1:0]                        adm_wr_dep_idx_s2,
    output wire [WRQ_DEPTH-1:0]                                    adm_wr_young_s2,
    output wire                                                    adm_flush_valid_s2,
    output wire [`PDC_IDX_W(WRQ_DEPTH)-1:0]                        adm_flush_idx_s2,

    // write buffer
    output wire                                                    adm_wb_we,
    output wire [`PDC_IDX_W(WRQ_DEPTH)-1:0]                        adm_wb_idx,
    output wire [`PDC_GMASK_W-1:0]                                 adm_wb_gmask,
    output wire [`PDC_LINE_W-1:0]                                  adm_wb_data,
    output wire [`PDC_LINE_MASK_W-1:0]                             adm_wb_strb,
    output wire                                                    adm_fwd_valid,
    output wire [`PDC_IDX_W(WRQ_DEPTH)-1:0]                        adm_fwd_idx,
    output wire [`PDC_GMASK_W-1:0]                                 adm_fwd_gmask,
    output wire [`PDC_LINE_GRANS*(`PDC_PORT_W+`PDC_SLOT_W)-1:0]    adm_fwd_tag,

    // issue vectors
    input  wire [RDQ_DEPTH-1:0]                                    sch_rd_issue,
    input  wire [WRQ_DEPTH-1:0]                                    sch_wr_issue
);

  `include "pdc_params.vh"
  `include "pdc_regmap.vh"

  localparam RDQ_IDX_W = (RDQ_DEPTH > 1) ? $clog2(RDQ_DEPTH) : 1;
  localparam WRQ_IDX_W = (WRQ_DEPTH > 1) ? $clog2(WRQ_DEPTH) : 1;
  localparam NUM_PORTS = PDC_NUM_PORTS;
  localparam GRANS = PDC_LINE_GRANS;
  localparam TAG_W = PDC_PORT_W + PDC_SLOT_W;
  localparam SLOTS_W = GRANS * PDC_SLOT_W;
  localparam TAGS_W = GRANS * TAG_W;
  localparam ADDR_W = PDC_BANK_W + PDC_ROW_W + PDC_LINE_COL_W;
  localparam DISP_W = PDC_CFG_QOS_DISPLAY_PORTS_MSB - PDC_CFG_QOS_DISPLAY_PORTS_LSB + 1;

  // holding register fields, address in the low bits
  localparam RPW = 1 + PDC_URG_W + SLOTS_W + PDC_GMASK_W + ADDR_W;
  localparam WPW = PDC_URG_W + PDC_LINE_MASK_W + PDC_LINE_W + PDC_GMASK_W + ADDR_W;
  localparam R_GMASK = ADDR_W;
  localparam R_SLOT = R_GMASK + PDC_GMASK_W;
  localparam R_URG = R_SLOT + SLOTS_W;
  localparam W_GMASK = ADDR_W;
  localparam W_DATA = W_GMASK + PDC_GMASK_W;
  localparam W_STRB = W_DATA + PDC_LINE_W;
  localparam W_URG = W_STRB + PDC_LINE_MASK_W;

  localparam [PDC_AGE_W-1:0] AGE_MAX = {PDC_AGE_W{1'b1}};

  // holding registers
  wire [`PDC_ADMIT_AGE_W-1:0]    admit_age;
  wire [NUM_PORTS-1:0]           rd_hold_valid;
  wire [NUM_PORTS*RPW-1:0]       rd_hold_data;
  wire [NUM_PORTS*PDC_AGE_W-1:0] rd_hold_age;
  wire [NUM_PORTS-1:0]           rd_hold_aged;
  wire [NUM_PORTS-1:0]           wr_hold_valid;
  wire [NUM_PORTS*WPW-1:0]       wr_hold_data;
  wire [NUM_PORTS*PDC_AGE_W-1:0] wr_hold_age;
  wire [NUM_PORTS-1:0]           wr_hold_aged;

  // pick
  reg                            disp_open_q;
  reg  [NUM_PORTS-1:0]           rd_cand;
  reg  [NUM_PORTS-1:0]           wr_cand;
  reg  [NUM_PORTS*4-1:0]         rd_key;
  reg  [NUM_PORTS*4-1:0]         wr_key;
  wire [NUM_PORTS-1:0]           rd_grant;
  wire [NUM_PORTS-1:0]           wr_grant;
  wire                           rd_take;
  wire                           wr_take;
  wire [PDC_PORT_W-1:0]          rd_port;
  wire [PDC_PORT_W-1:0]          wr_port;
  wire [RPW-1:0]                 rd_pick;
  wire [WPW-1:0]                 wr_pick;
  wire [DISP_W-1:0]              disp_ports;
  reg  [PDC_PORT_W-1:0]          rd_last_q;
  reg  [PDC_PORT_W-1:0]          wr_last_q;
  reg  [NUM_PORTS-1:0]           rd_done_q;
  reg  [NUM_PORTS-1:0]           wr_done_q;

  // lookup stage
  reg                            rd_valid_s1;
  reg  [RDQ_IDX_W-1:0]           rd_idx_s1;
  reg  [ADDR_W-1:0]              rd_addr_s1;
  reg  [PDC_GMASK_W-1:0]         rd_gmask_s1;
  reg  [TAGS_W-1:0]              rd_tag_s1;
  reg  [PDC_URG_W-1:0]           rd_urg_s1;
  reg                            rd_disp_s1;
  reg  [PDC_AGE_W-1:0]           rd_age_s1;
  reg                            wr_valid_s1;
  reg  [WRQ_IDX_W-1:0]           wr_idx_s1;
  reg  [ADDR_W-1:0]              wr_addr_s1;
  reg  [PDC_GMASK_W-1:0]         wr_gmask_s1;
  reg  [PDC_LINE_W-1:0]          wr_data_s1;
  reg  [PDC_LINE_MASK_W-1:0]     wr_strb_s1;
  reg  [PDC_URG_W-1:0]           wr_urg_s1;
  reg  [PDC_AGE_W-1:0]           wr_age_s1;
  reg  [GRANS-1:0]               wr_full_s1;

  // queue write stage
  reg                            rd_valid_s2;
  reg  [RDQ_IDX_W-1:0]           rd_idx_s2;
  reg  [ADDR_W-1:0]              rd_addr_s2;
  reg  [PDC_GMASK_W-1:0]         rd_gmask_s2;
  reg  [TAGS_W-1:0]              rd_tag_s2;
  reg  [PDC_URG_W-1:0]           rd_urg_s2;
  reg                            rd_disp_s2;
  reg  [PDC_AGE_W-1:0]           rd_age_s2;
  reg                            rd_near_s2;
  reg  [WRQ_IDX_W-1:0]           rd_near_idx_s2;
  reg  [WRQ_DEPTH-1:0]           rd_near_sel_s2;
  reg                            rd_near_full_s2;
  reg                            wr_valid_s2;
  reg  [WRQ_IDX_W-1:0]           wr_idx_s2;
  reg  [ADDR_W-1:0]              wr_addr_s2;
  reg  [PDC_GMASK_W-1:0]         wr_gmask_s2;
  reg  [GRANS-1:0]               wr_full_s2;
  reg  [PDC_URG_W-1:0]           wr_urg_s2;
  reg  [PDC_AGE_W-1:0]           wr_age_s2;
  reg                            wr_near_s2;
  reg  [WRQ_IDX_W-1:0]           wr_near_idx_s2;
  reg  [WRQ_DEPTH-1:0]           wr_near_sel_s2;
  reg  [RDQ_DEPTH-1:0]           wr_near_rd_s2;
  reg                            wr_pair_s2;

  // near compares of _s1
  wire                           rd_near_line_s1;
  wire                           wr_near_line_s1;
  wire                           wr_pair_line_s1;
  wire                           wr_back_line_s1;

  // hazard results
  wire                           rd_queue_any;
  wire [WRQ_IDX_W-1:0]           rd_queue_idx;
  wire [WRQ_IDX_W-1:0]           rd_cand_idx;
  wire                           rd_cand_full;
  wire                           rd_cand_issued;
  wire                           rd_cand_live;
  wire                           rd_fwd;
  wire                           rd_dep;
  wire                           wr_queue_any;
  wire [WRQ_IDX_W-1:0]           wr_cand_idx;
  wire                           wr_cand_issued;
  wire                           wr_cand_live;
  wire [WRQ_DEPTH-1:0]           wr_s2_sel;
  wire [RDQ_DEPTH-1:0]           wr_pair_sel;
  wire [RDQ_DEPTH-1:0]           rd_s2_sel;

  genvar p;
  genvar g;
  integer k;

  assign admit_age  = cfg[PDC_CFG_QOS_ADMIT_AGE_AGE_MSB:PDC_CFG_QOS_ADMIT_AGE_AGE_LSB];
  assign disp_ports = cfg[PDC_CFG_QOS_DISPLAY_PORTS_MSB:PDC_CFG_QOS_DISPLAY_PORTS_LSB];

  // holding registers
  generate
    for (p = 0; p < NUM_PORTS; p = p + 1) begin : g_port
      pdc_adm_hold #(
          .WIDTH(RPW)
      ) u_rd_hold (
          .clk           (clk),
          .rst_n         (rst_n),
          .hold_in_valid (ch_rd_valid[p]),
          .hold_in_ready (ch_rd_ready[p]),
          .hold_in_data  ({
            ch_rd_disp[p],
            ch_rd_urg[p*PDC_URG_W+:PDC_URG_W],
            ch_rd_slot[p*SLOTS_W+:SLOTS_W],
            ch_rd_gmask[p*PDC_GMASK_W+:PDC_GMASK_W],
            ch_rd_line[p*PDC_LINE_COL_W+:PDC_LINE_COL_W],
            ch_rd_row[p*PDC_ROW_W+:PDC_ROW_W],
            ch_rd_bank[p*PDC_BANK_W+:PDC_BANK_W]
          }),
          .hold_age_limit(admit_age),
          .hold_pop      (rd_grant[p]),
          .hold_valid    (rd_hold_valid[p]),
          .hold_data     (rd_hold_data[p*RPW+:RPW]),
          .hold_age      (rd_hold_age[p*PDC_AGE_W+:PDC_AGE_W]),
          .hold_aged     (rd_hold_aged[p])
      );

      pdc_adm_hold #(
          .WIDTH(WPW)
      ) u_wr_hold (
          .clk           (clk),
          .rst_n         (rst_n),
          .hold_in_valid (ch_wr_valid[p]),
          .hold_in_ready (ch_wr_ready[p]),
          .hold_in_data  ({
            ch_wr_urg[p*PDC_URG_W+:PDC_URG_W],
            ch_wr_strb[p*PDC_LINE_MASK_W+:PDC_LINE_MASK_W],
            ch_wr_data[p*PDC_LINE_W+:PDC_LINE_W],
            ch_wr_gmask[p*PDC_GMASK_W+:PDC_GMASK_W],
            ch_wr_line[p*PDC_LINE_COL_W+:PDC_LINE_COL_W],
            ch_wr_row[p*PDC_ROW_W+:PDC_ROW_W],
            ch_wr_bank[p*PDC_BANK_W+:PDC_BANK_W]
          }),
          .hold_age_limit(admit_age),
          .hold_pop      (wr_grant[p]),
          .hold_valid    (wr_hold_valid[p]),
          .hold_data     (wr_hold_data[p*WPW+:WPW]),
          .hold_age      (wr_hold_age[p*PDC_AGE_W+:PDC_AGE_W]),
          .hold_aged     (wr_hold_aged[p])
      );
    end
  endgenerate

  // The RDQ_CRIT reserved read entries are kept only while a display port is configured.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      disp_open_q <= 1'b0;
    end else begin
      disp_open_q <= (disp_ports != {DISP_W{1'b0}});
    end
  end

  // Class keys, highest first: display read, waited past QOS_ADMIT_AGE, then urgency with
  // ports over their regulator budget at 0.
  always @(*) begin
    for (k = 0; k < NUM_PORTS; k = k + 1) begin
      rd_cand[k] = rd_hold_valid[k] && ch_init_done && !wbf_fwd_afull[k] &&
                   ((rd_hold_data[k*RPW+RPW-1] || !disp_open_q) ? rdq_alloc_vld : rdq_alloc_norm);
      rd_key[k*4+:4] = {
        rd_hold_data[k*RPW+RPW-1],
        rd_hold_aged[k],
        qos_over[k] ? 2'b00 : rd_hold_data[k*RPW+R_URG+:PDC_URG_W]
      };
      wr_cand[k] = wr_hold_valid[k] && ch_init_done && wrq_alloc_vld;
      wr_key[k*4+:4] = {
        1'b0, wr_hold_aged[k], qos_over[k] ? 2'b00 : wr_hold_data[k*WPW+W_URG+:PDC_URG_W]
      };
    end
  end

  assign rd_grant = pick_port(rd_cand, rd_key, rd_last_q);
  assign wr_grant = pick_port(wr_cand, wr_key, wr_last_q);
  assign rd_take  = |rd_grant;
  assign wr_take  = |wr_grant;
  assign rd_port  = port_of(rd_grant);
  assign wr_port  = port_of(wr_grant);
  assign rd_pick  = rd_hold_data[rd_port*RPW+:RPW];
  assign wr_pick  = wr_hold_data[wr_port*WPW+:WPW];

  assign adm_rd_take_s0 = rd_take;
  assign adm_wr_take_s0 = wr_take;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_last_q <= {PDC_PORT_W{1'b1}};
      wr_last_q <= {PDC_PORT_W{1'b1}};
      rd_done_q <= {NUM_PORTS{1'b0}};
      wr_done_q <= {NUM_PORTS{1'b0}};
    end else begin
      if (rd_take) begin
        rd_last_q <= rd_port;
      end
      if (wr_take) begin
        wr_last_q <= wr_port;
      end
      rd_done_q <= rd_grant;
      wr_done_q <= wr_grant;
    end
  end

  assign ch_rd_done = rd_done_q;
  assign ch_wr_done = wr_done_q;

  // lookup stage
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_s1 <= 1'b0;
      wr_valid_s1 <= 1'b0;
    end else begin
      rd_valid_s1 <= rd_take;
      wr_valid_s1 <= wr_take;
    end
  end

  always @(posedge clk) begin
    if (rd_take) begin
      rd_idx_s1   <= rdq_alloc_idx;
      rd_addr_s1  <= rd_pick[ADDR_W-1:0];
      rd_gmask_s1 <= rd_pick[R_GMASK+:PDC_GMASK_W];
      rd_tag_s1   <= tags_of(rd_port, rd_pick[R_SLOT+:SLOTS_W]);
      rd_urg_s1   <= qos_over[rd_port] ? 2'b00 : rd_pick[R_URG+:PDC_URG_W];
      rd_disp_s1  <= rd_pick[RPW-1];
      rd_age_s1   <= age_next(rd_hold_age[rd_port*PDC_AGE_W+:PDC_AGE_W]);
    end
    if (wr_take) begin
      wr_idx_s1   <= wrq_alloc_idx;
      wr_addr_s1  <= wr_pick[ADDR_W-1:0];
      wr_gmask_s1 <= wr_pick[W_GMASK+:PDC_GMASK_W];
      wr_data_s1  <= wr_pick[W_DATA+:PDC_LINE_W];
      wr_strb_s1  <= wr_pick[W_STRB+:PDC_LINE_MASK_W];
      wr_urg_s1   <= qos_over[wr_port] ? 2'b00 : wr_pick[W_URG+:PDC_URG_W];
      wr_age_s1   <= age_next(wr_hold_age[wr_port*PDC_AGE_W+:PDC_AGE_W]);
    end
  end

  // full granules of the write
  generate
    for (g = 0; g < GRANS; g = g + 1) begin : g_full
      always @(*) begin
        wr_full_s1[g] = wr_gmask_s1[g] && (&wr_strb_s1[g*PDC_MASK_W+:PDC_MASK_W]);
      end
    end
  endgenerate

  assign adm_rd_valid_s1 = rd_valid_s1;
  assign adm_rd_bank_s1  = rd_addr_s1[PDC_BANK_W-1:0];
  assign adm_rd_row_s1   = rd_addr_s1[PDC_BANK_W+:PDC_ROW_W];
  assign adm_rd_line_s1  = rd_addr_s1[PDC_BANK_W+PDC_ROW_W+:PDC_LINE_COL_W];
  assign adm_rd_gmask_s1 = rd_gmask_s1;
  assign adm_wr_valid_s1 = wr_valid_s1;
  assign adm_wr_bank_s1  = wr_addr_s1[PDC_BANK_W-1:0];
  assign adm_wr_row_s1   = wr_addr_s1[PDC_BANK_W+:PDC_ROW_W];
  assign adm_wr_line_s1  = wr_addr_s1[PDC_BANK_W+PDC_ROW_W+:PDC_LINE_COL_W];
  assign adm_wr_gmask_s1 = wr_gmask_s1;

  // write data goes to the buffer as soon as the index is known
  assign adm_wb_we    = wr_valid_s1;
  assign adm_wb_idx   = wr_idx_s1;
  assign adm_wb_gmask = wr_gmask_s1;
  assign adm_wb_data  = wr_data_s1;
  assign adm_wb_strb  = wr_strb_s1;

  // Accesses picked one cycle earlier sit in _s2 and are not in the queues yet, so the queue
  // lookup cannot see them. We compare with them here and carry a match on their reserved
  // index. The read picked together with a write is older than it and is compared too. A
  // read and a write meet only where their masks overlap, two writes on any shared line.
  assign rd_s2_sel = {{(RDQ_DEPTH - 1) {1'b0}}, rd_valid_s2 && !rd_fwd} << rd_idx_s2;
  assign wr_s2_sel = {{(WRQ_DEPTH - 1) {1'b0}}, 1'b1} << wr_idx_s2;

  assign rd_near_line_s1 = (rd_addr_s1 == wr_addr_s2) && (|(rd_gmask_s1 & wr_gmask_s2));
  assign wr_near_line_s1 = (wr_addr_s1 == wr_addr_s2);
  assign wr_pair_line_s1 = (wr_addr_s1 == rd_addr_s1) && (|(wr_gmask_s1 & rd_gmask_s1));
  assign wr_back_line_s1 = (wr_addr_s1 == rd_addr_s2) && (|(wr_gmask_s1 & rd_gmask_s2));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_s2 <= 1'b0;
      rd_near_s2  <= 1'b0;
      wr_valid_s2 <= 1'b0;
      wr_near_s2  <= 1'b0;
      wr_pair_s2  <= 1'b0;
    end else begin
      rd_valid_s2 <= rd_valid_s1;
      rd_near_s2  <= rd_valid_s1 && wr_valid_s2 && rd_near_line_s1;
      wr_valid_s2 <= wr_valid_s1;
      wr_near_s2  <= wr_valid_s1 && wr_valid_s2 && wr_near_line_s1;
      wr_pair_s2  <= wr_valid_s1 && rd_valid_s1 && wr_pair_line_s1;
    end
  end

  always @(posedge clk) begin
    rd_idx_s2       <= rd_idx_s1;
    rd_addr_s2      <= rd_addr_s1;
    rd_gmask_s2     <= rd_gmask_s1;
    rd_tag_s2       <= rd_tag_s1;
    rd_urg_s2       <= rd_urg_s1;
    rd_disp_s2      <= rd_disp_s1;
    rd_age_s2       <= age_next(rd_age_s1);
    rd_near_idx_s2  <= wr_idx_s2;
    rd_near_sel_s2  <= wr_s2_sel;
    rd_near_full_s2 <= ((rd_gmask_s1 & ~wr_full_s2) == {PDC_GMASK_W{1'b0}});
    wr_idx_s2       <= wr_idx_s1;
    wr_addr_s2      <= wr_addr_s1;
    wr_gmask_s2     <= wr_gmask_s1;
    wr_full_s2      <= wr_full_s1;
    wr_urg_s2       <= wr_urg_s1;
    wr_age_s2       <= age_next(wr_age_s1);
    wr_near_idx_s2  <= wr_idx_s2;
    wr_near_sel_s2  <= wr_s2_sel;
    wr_near_rd_s2   <= (wr_valid_s1 && wr_back_line_s1) ? rd_s2_sel : {RDQ_DEPTH{1'b0}};
  end

  // A new read follows the youngest unissued write that overlaps its mask: forward from it
  // when it covers every byte of the read's granules, otherwise wait for its last column and
  // flush it. A write that issues in this cycle is dropped, and the read then goes to the
  // device behind it. The issue test works on the one-hot vectors, so it does not wait for the
  // index encoders.
  assign rd_queue_any   = |wrq_lkp_rd_s2;
  assign rd_queue_idx   = index_of(wrq_lkp_rd_s2);
  assign rd_cand_idx    = rd_near_s2 ? rd_near_idx_s2 : rd_queue_idx;
  assign rd_cand_full   = rd_near_s2 ? rd_near_full_s2 : wrq_lkp_rd_full_s2;
  assign rd_cand_issued = |((rd_near_s2 ? rd_near_sel_s2 : wrq_lkp_rd_s2) & sch_wr_issue);
  assign rd_cand_live   = rd_valid_s2 && (rd_near_s2 || rd_queue_any) && !rd_cand_issued;
  assign rd_fwd         = rd_cand_live && rd_cand_full;
  assign rd_dep         = rd_cand_live && !rd_cand_full;

  assign adm_rd_valid_s2   = rd_valid_s2 && !rd_fwd;
  assign adm_rd_release_s2 = rd_fwd;
  assign adm_rd_idx_s2     = rd_idx_s2;
  assign adm_rd_bank_s2    = rd_addr_s2[PDC_BANK_W-1:0];
  assign adm_rd_row_s2     = rd_addr_s2[PDC_BANK_W+:PDC_ROW_W];
  assign adm_rd_line_s2    = rd_addr_s2[PDC_BANK_W+PDC_ROW_W+:PDC_LINE_COL_W];
  assign adm_rd_gmask_s2   = rd_gmask_s2;
  assign adm_rd_tag_s2     = rd_tag_s2;
  assign adm_rd_urg_s2     = rd_urg_s2;
  assign adm_rd_disp_s2    = rd_disp_s2;
  assign adm_rd_age_s2     = rd_age_s2;
  assign adm_rd_dep_vld_s2 = rd_dep;
  assign adm_rd_dep_idx_s2 = rd_cand_idx;

  assign adm_flush_valid_s2 = rd_dep;
  assign adm_flush_idx_s2   = rd_cand_idx;

  assign adm_fwd_valid = rd_fwd;
  assign adm_fwd_idx   = rd_cand_idx;
  assign adm_fwd_gmask = rd_gmask_s2;
  assign adm_fwd_tag   = rd_tag_s2;

  // A new write waits for every older unissued read that overlaps its mask and for the
  // youngest older unissued write of its line. The read picked with it drops out when it
  // forwards. The write takes over the youngest bits of its granules from older writes.
  assign wr_queue_any   = |wrq_lkp_wr_s2;
  assign wr_cand_idx    = wr_near_s2 ? wr_near_idx_s2 : index_of(wrq_lkp_wr_s2);
  assign wr_cand_issued = |((wr_near_s2 ? wr_near_sel_s2 : wrq_lkp_wr_s2) & sch_wr_issue);
  assign wr_cand_live   = wr_valid_s2 && (wr_near_s2 || wr_queue_any) && !wr_cand_issued;
  assign wr_pair_sel    = wr_pair_s2 ? rd_s2_sel : {RDQ_DEPTH{1'b0}};

  assign adm_wr_valid_s2   = wr_valid_s2;
  assign adm_wr_idx_s2     = wr_idx_s2;
  assign adm_wr_bank_s2    = wr_addr_s2[PDC_BANK_W-1:0];
  assign adm_wr_row_s2     = wr_addr_s2[PDC_BANK_W+:PDC_ROW_W];
  assign adm_wr_line_s2    = wr_addr_s2[PDC_BANK_W+PDC_ROW_W+:PDC_LINE_COL_W];
  assign adm_wr_gmask_s2   = wr_gmask_s2;
  assign adm_wr_urg_s2     = wr_urg_s2;
  assign adm_wr_full_s2    = wr_full_s2;
  assign adm_wr_age_s2     = wr_age_s2;
  assign adm_wr_dep_rd_s2  = wr_valid_s2
                           ? (rdq_lkp_wr_s2 | wr_near_rd_s2 | wr_pair_sel) & ~sch_rd_issue
                           : {RDQ_DEPTH{1'b0}};
  assign adm_wr_dep_vld_s2 = wr_cand_live;
  assign adm_wr_dep_idx_s2 = wr_cand_idx;
  assign adm_wr_young_s2   = wrq_lkp_gran_s2 | (wr_near_s2 ? wr_near_sel_s2 : {WRQ_DEPTH{1'b0}});

  assign adm_pending = (|rd_hold_valid) || (|wr_hold_valid)
                     || rd_valid_s1 || wr_valid_s1 || rd_valid_s2 || wr_valid_s2;

  // oldest class first, round-robin after the last grant
  function automatic [NUM_PORTS-1:0] pick_port;
    input [NUM_PORTS-1:0] cand;
    input [NUM_PORTS*4-1:0] key;
    input [PDC_PORT_W-1:0] last;
    reg     [NUM_PORTS-1:0]  best;
    reg     [PDC_PORT_W-1:0] port;
    integer                  a;
    integer                  b;
    integer                  step;
    begin
      for (a = 0; a < NUM_PORTS; a = a + 1) begin
        best[a] = cand[a];
        for (b = 0; b < NUM_PORTS; b = b + 1) begin
          if (cand[b] && (key[b*4+:4] > key[a*4+:4])) begin
            best[a] = 1'b0;
          end
        end
      end
      pick_port = {NUM_PORTS{1'b0}};
      for (step = NUM_PORTS; step >= 1; step = step - 1) begin
        port = last + step[PDC_PORT_W-1:0];
        if (best[port]) begin
          pick_port = {{(NUM_PORTS - 1) {1'b0}}, 1'b1} << port;
        end
      end
    end
  endfunction

  function automatic [PDC_PORT_W-1:0] port_of;
    input [NUM_PORTS-1:0] grant;
    integer a;
    begin
      port_of = {PDC_PORT_W{1'b0}};
      for (a = 0; a < NUM_PORTS; a = a + 1) begin
        if (grant[a]) begin
          port_of = port_of | a[PDC_PORT_W-1:0];
        end
      end
    end
  endfunction

  // one tag {port, slot} per granule
  function automatic [TAGS_W-1:0] tags_of;
    input [PDC_PORT_W-1:0] port;
    input [SLOTS_W-1:0] slots;
    integer a;
    begin
      for (a = 0; a < GRANS; a = a + 1) begin
        tags_of[a*TAG_W+:TAG_W] = {port, slots[a*PDC_SLOT_W+:PDC_SLOT_W]};
      end
    end
  endfunction

  function automatic [PDC_AGE_W-1:0] age_next;
    input [PDC_AGE_W-1:0] age;
    begin
      age_next = (age == AGE_MAX) ? age : age + {{(PDC_AGE_W - 1) {1'b0}}, 1'b1};
    end
  endfunction

  // index of a one-hot vector
  function automatic [WRQ_IDX_W-1:0] index_of;
    input [WRQ_DEPTH-1:0] bits;
    integer a;
    begin
      index_of = {WRQ_IDX_W{1'b0}};
      for (a = 0; a < WRQ_DEPTH; a = a + 1) begin
        if (bits[a]) begin
          index_of = index_of | a[WRQ_IDX_W-1:0];
        end
      end
    end
  endfunction

endmodule
