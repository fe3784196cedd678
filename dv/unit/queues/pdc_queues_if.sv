// Signals around admission and the two command queues
interface pdc_queues_if #(
  parameter int RDQ_DEPTH = 48,
  parameter int WRQ_DEPTH = 32
) (
  input logic clk
);

  logic            rst_n;
  logic [1279:0]   cfg;
  logic [11:0]     wake_lat;
  logic            ch_init_done;
  logic [3:0]      qos_over;
  logic            wbf_fwd_afull;

  // ports
  logic [3:0]      ch_rd_valid;
  logic [3:0]      ch_rd_ready;
  logic [4*4-1:0]  ch_rd_bank;
  logic [4*18-1:0] ch_rd_row;
  logic [4*5-1:0]  ch_rd_line;
  logic [4*2-1:0]  ch_rd_gmask;
  logic [4*10-1:0] ch_rd_slot;
  logic [4*2-1:0]  ch_rd_urg;
  logic [3:0]      ch_rd_disp;
  logic [3:0]      ch_rd_done;
  logic [3:0]      ch_wr_valid;
  logic [3:0]      ch_wr_ready;
  logic [4*4-1:0]  ch_wr_bank;
  logic [4*18-1:0] ch_wr_row;
  logic [4*5-1:0]  ch_wr_line;
  logic [4*2-1:0]  ch_wr_gmask;
  logic [4*512-1:0] ch_wr_data;
  logic [4*64-1:0] ch_wr_strb;
  logic [4*2-1:0]  ch_wr_urg;
  logic [3:0]      ch_wr_done;
  logic            adm_pending;

  // write buffer side
  logic            adm_wb_we;
  logic [$clog2(WRQ_DEPTH)-1:0] adm_wb_idx;
  logic [1:0]      adm_wb_gmask;
  logic [511:0]    adm_wb_data;
  logic [63:0]     adm_wb_strb;
  logic            adm_fwd_valid;
  logic [$clog2(WRQ_DEPTH)-1:0] adm_fwd_idx;
  logic [1:0]      adm_fwd_gmask;
  logic [13:0]     adm_fwd_tag;
  logic [WRQ_DEPTH-1:0]    wbf_free;

  // scheduler side
  logic [RDQ_DEPTH-1:0]    sch_rd_issue;
  logic [WRQ_DEPTH-1:0]    sch_wr_issue;
  logic            sch_act_valid;
  logic [3:0]      sch_act_bank;
  logic [17:0]     sch_act_row;
  logic            sch_pre_valid;
  logic [3:0]      sch_pre_bank;
  logic            sch_pre_all;

  // queue state
  logic [RDQ_DEPTH-1:0]    rdq_vld;
  logic [RDQ_DEPTH-1:0]    rdq_dep_clr;
  logic [RDQ_DEPTH*4-1:0]  rdq_bank;
  logic [RDQ_DEPTH*18-1:0] rdq_row;
  logic [RDQ_DEPTH*5-1:0]  rdq_line;
  logic [RDQ_DEPTH*2-1:0]  rdq_gmask;
  logic [RDQ_DEPTH*14-1:0] rdq_tag;
  logic [RDQ_DEPTH-1:0]    rdq_hit;
  logic [RDQ_DEPTH-1:0]    rdq_crit;
  logic [RDQ_DEPTH-1:0]    rdq_prom;
  logic [RDQ_DEPTH*2-1:0]  rdq_urg;
  logic [RDQ_DEPTH*RDQ_DEPTH-1:0]  rdq_older;
  logic [$clog2(RDQ_DEPTH+1)-1:0] rdq_count;
  logic [WRQ_DEPTH-1:0]    wrq_vld;
  logic [WRQ_DEPTH-1:0]    wrq_dep_clr;
  logic [WRQ_DEPTH*4-1:0]  wrq_bank;
  logic [WRQ_DEPTH*18-1:0] wrq_row;
  logic [WRQ_DEPTH*5-1:0]  wrq_line;
  logic [WRQ_DEPTH*2-1:0]  wrq_gmask;
  logic [WRQ_DEPTH-1:0]    wrq_hit;
  logic [WRQ_DEPTH-1:0]    wrq_prom;
  logic [WRQ_DEPTH*2-1:0]  wrq_urg;
  logic [WRQ_DEPTH*2-1:0]  wrq_full;
  logic [WRQ_DEPTH-1:0]    wrq_flush;
  logic [WRQ_DEPTH*WRQ_DEPTH-1:0]  wrq_older;
  logic [$clog2(WRQ_DEPTH+1)-1:0] wrq_count;

  // admission view used by the arbitration check
  logic            rdq_alloc_vld;
  logic            rdq_alloc_norm;
  logic            wrq_alloc_vld;

endinterface
