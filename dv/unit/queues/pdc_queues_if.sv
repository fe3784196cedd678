// Signals around admission and the two command queues
interface pdc_queues_if #(
  parameter int N = 48,
  parameter int M = 32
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
  logic [4*6-1:0]  ch_rd_col;
  logic [4*5-1:0]  ch_rd_slot;
  logic [4*2-1:0]  ch_rd_urg;
  logic [3:0]      ch_rd_disp;
  logic [3:0]      ch_rd_done;
  logic [3:0]      ch_wr_valid;
  logic [3:0]      ch_wr_ready;
  logic [4*4-1:0]  ch_wr_bank;
  logic [4*18-1:0] ch_wr_row;
  logic [4*6-1:0]  ch_wr_col;
  logic [4*256-1:0] ch_wr_data;
  logic [4*32-1:0] ch_wr_strb;
  logic [4*2-1:0]  ch_wr_urg;
  logic [3:0]      ch_wr_done;
  logic            adm_pending;

  // write buffer side
  logic            adm_wb_we;
  logic [$clog2(M)-1:0] adm_wb_idx;
  logic [255:0]    adm_wb_data;
  logic [31:0]     adm_wb_strb;
  logic            adm_fwd_valid;
  logic [$clog2(M)-1:0] adm_fwd_idx;
  logic [6:0]      adm_fwd_tag;
  logic [M-1:0]    wbf_free;

  // scheduler side
  logic [N-1:0]    sch_rd_issue;
  logic [M-1:0]    sch_wr_issue;
  logic            sch_act_valid;
  logic [3:0]      sch_act_bank;
  logic [17:0]     sch_act_row;
  logic            sch_pre_valid;
  logic [3:0]      sch_pre_bank;
  logic            sch_pre_all;

  // queue state
  logic [N-1:0]    rdq_vld;
  logic [N-1:0]    rdq_dep_clr;
  logic [N*4-1:0]  rdq_bank;
  logic [N*18-1:0] rdq_row;
  logic [N*6-1:0]  rdq_col;
  logic [N*7-1:0]  rdq_tag;
  logic [N-1:0]    rdq_hit;
  logic [N-1:0]    rdq_crit;
  logic [N-1:0]    rdq_prom;
  logic [N*2-1:0]  rdq_urg;
  logic [N*N-1:0]  rdq_older;
  logic [$clog2(N+1)-1:0] rdq_count;
  logic [M-1:0]    wrq_vld;
  logic [M-1:0]    wrq_dep_clr;
  logic [M*4-1:0]  wrq_bank;
  logic [M*18-1:0] wrq_row;
  logic [M*6-1:0]  wrq_col;
  logic [M-1:0]    wrq_hit;
  logic [M-1:0]    wrq_prom;
  logic [M*2-1:0]  wrq_urg;
  logic [M-1:0]    wrq_full;
  logic [M-1:0]    wrq_flush;
  logic [M*M-1:0]  wrq_older;
  logic [$clog2(M+1)-1:0] wrq_count;

  // admission view used by the arbitration check
  logic            rdq_alloc_vld;
  logic            rdq_alloc_norm;
  logic            wrq_alloc_vld;

endinterface
