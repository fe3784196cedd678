// Signals around pdc_dfi_if and pdc_wr_buf in the unit testbench
interface pdc_dfi_tb_if (
  input logic clk
);

  logic         rst_n;
  logic [351:0] tim;

  // scheduler slots, index is the phase
  logic         sch_valid[2];
  logic [4:0]   sch_op[2];
  logic [3:0]   sch_bank[2];
  logic [17:0]  sch_row[2];
  logic [5:0]   sch_col[2];
  logic         sch_ap[2];
  logic [7:0]   sch_tag[2];
  logic [4:0]   sch_widx[2];
  logic         sch_pipe_busy;

  // PHY commands and data
  logic         cmd_valid[2];
  logic [4:0]   cmd_op[2];
  logic [3:0]   cmd_bank[2];
  logic [17:0]  cmd_row[2];
  logic [5:0]   cmd_col[2];
  logic         cmd_ap[2];
  logic         wrdata_en[2];
  logic [127:0] wrdata[2];
  logic [15:0]  wrdata_mask[2];
  logic         rddata_en[2];
  logic         rddata_valid[2];
  logic [127:0] rddata[2];

  // read data out
  logic         rdata_valid;
  logic [1:0]   rdata_port;
  logic [4:0]   rdata_slot;
  logic [255:0] rdata_data;
  logic         mrr_valid;
  logic [7:0]   mrr_data;

  // PHY update and its neighbours
  logic         inflight;
  logic         phyupd_req;
  logic         phyupd_ack;
  logic         upd_req;
  logic         upd_gnt;
  logic         lowpower;

  // admission and write buffer
  logic         wb_we;
  logic [4:0]   wb_idx;
  logic [1:0]   wb_gmask;
  logic [511:0] wb_data;
  logic [63:0]  wb_strb;
  logic         fwd_req;
  logic [4:0]   fwd_idx;
  logic [1:0]   fwd_gmask;
  logic [13:0]  fwd_tag;
  logic [3:0]   fwd_afull;
  logic [31:0]  wbf_free;
  logic         fetch_en;
  logic [4:0]   fetch_idx;
  logic         fetch_gran;
  logic [255:0] fetch_data;
  logic [31:0]  fetch_strb;
  logic [3:0]   fwd_ready;
  logic         fwd_valid;
  logic [1:0]   fwd_port;
  logic [4:0]   fwd_slot;
  logic [255:0] fwd_data;

endinterface
