// Testbench top of one port: read and write sides, read return and both address maps
module pdc_port_tb;
  import pdc_port_pkg::*;

  localparam int PORT = 2;

  logic clk = 1'b0;

  always #5 clk = ~clk;

  pdc_port_if port_if (.clk(clk));

  wire [33:0] rd_map_addr;
  wire [33:0] rd_chk_addr;
  wire        rd_map_ch;
  wire [3:0]  rd_map_bank;
  wire [17:0] rd_map_row;
  wire [5:0]  rd_map_col;
  wire        rd_map_decerr;
  wire [33:0] wr_map_addr;
  wire [33:0] wr_chk_addr;
  wire        wr_map_ch;
  wire [3:0]  wr_map_bank;
  wire [17:0] wr_map_row;
  wire [5:0]  wr_map_col;
  wire        wr_map_decerr;

  wire        alloc_valid;
  wire [7:0]  alloc_id;
  wire [7:0]  alloc_len;
  wire [2:0]  alloc_size;
  wire [4:0]  alloc_wmask;
  wire [1:0]  alloc_resp;
  wire [4:0]  alloc_idx;
  wire        resv_valid;
  wire        resv_ch;
  wire        resv_pair;
  wire [9:0]  resv_slot;
  wire [4:0]  resv_burst;
  wire [4:0]  resv_off;
  wire [11:0] resv_beats;
  wire        resv_last;
  wire [1:0]  slot_vld;
  wire [1:0]  slot_pair;
  wire [19:0] slot_idx;
  wire        retire;

  pdc_addr_map u_map_rd (
    .cfg           (port_if.cfg),
    .map_addr      (rd_map_addr),
    .map_chk_addr  (rd_chk_addr),
    .map_ch        (rd_map_ch),
    .map_bank      (rd_map_bank),
    .map_row       (rd_map_row),
    .map_col       (rd_map_col),
    .map_chk_decerr(rd_map_decerr)
  );

  pdc_addr_map u_map_wr (
    .cfg           (port_if.cfg),
    .map_addr      (wr_map_addr),
    .map_chk_addr  (wr_chk_addr),
    .map_ch        (wr_map_ch),
    .map_bank      (wr_map_bank),
    .map_row       (wr_map_row),
    .map_col       (wr_map_col),
    .map_chk_decerr(wr_map_decerr)
  );

  pdc_port_rd #(
    .PORT(PORT)
  ) u_port_rd (
    .clk            (clk),
    .rst_n          (port_if.rst_n),
    .cfg            (port_if.cfg),
    .s_arid         (port_if.arid),
    .s_araddr       (port_if.araddr),
    .s_arlen        (port_if.arlen),
    .s_arsize       (port_if.arsize),
    .s_arburst      (port_if.arburst),
    .s_arlock       (port_if.arlock),
    .s_arqos        (port_if.arqos),
    .s_arvalid      (port_if.arvalid),
    .s_arready      (port_if.arready),
    .rdp_map_addr   (rd_map_addr),
    .rdp_chk_addr   (rd_chk_addr),
    .map_ch         (rd_map_ch),
    .map_bank       (rd_map_bank),
    .map_row        (rd_map_row),
    .map_col        (rd_map_col),
    .map_chk_decerr (rd_map_decerr),
    .prt_rd_valid   (port_if.rd_valid),
    .prt_rd_ready   (port_if.rd_ready_ch[port_if.rd_ch]),
    .prt_rd_ch      (port_if.rd_ch),
    .prt_rd_bank    (port_if.rd_bank),
    .prt_rd_row     (port_if.rd_row),
    .prt_rd_line    (port_if.rd_line),
    .prt_rd_gmask   (port_if.rd_gmask),
    .prt_rd_slot    (port_if.rd_slot),
    .prt_rd_urg     (port_if.rd_urg),
    .prt_rd_disp    (port_if.rd_disp),
    .rdp_alloc_valid(alloc_valid),
    .rdp_alloc_id   (alloc_id),
    .rdp_alloc_len  (alloc_len),
    .rdp_alloc_size (alloc_size),
    .rdp_alloc_wmask(alloc_wmask),
    .rdp_alloc_resp (alloc_resp),
    .rrt_alloc_idx  (alloc_idx),
    .rdp_resv_valid (resv_valid),
    .rdp_resv_ch    (resv_ch),
    .rdp_resv_pair  (resv_pair),
    .rdp_resv_slot  (resv_slot),
    .rdp_resv_burst (resv_burst),
    .rdp_resv_off   (resv_off),
    .rdp_resv_beats (resv_beats),
    .rdp_resv_last  (resv_last),
    .rrt_slot_vld   (slot_vld),
    .rrt_slot_pair  (slot_pair),
    .rrt_slot_idx   (slot_idx),
    .rrt_retire     (retire)
  );

  pdc_rd_return #(
    .PORT(PORT)
  ) u_rd_return (
    .clk            (clk),
    .rst_n          (port_if.rst_n),
    .s_rid          (port_if.rid),
    .s_rdata        (port_if.rdata),
    .s_rresp        (port_if.rresp),
    .s_rlast        (port_if.rlast),
    .s_rvalid       (port_if.rvalid),
    .s_rready       (port_if.rready),
    .rdp_alloc_valid(alloc_valid),
    .rdp_alloc_id   (alloc_id),
    .rdp_alloc_len  (alloc_len),
    .rdp_alloc_size (alloc_size),
    .rdp_alloc_wmask(alloc_wmask),
    .rdp_alloc_resp (alloc_resp),
    .rrt_alloc_idx  (alloc_idx),
    .rdp_resv_valid (resv_valid),
    .rdp_resv_ch    (resv_ch),
    .rdp_resv_pair  (resv_pair),
    .rdp_resv_slot  (resv_slot),
    .rdp_resv_burst (resv_burst),
    .rdp_resv_off   (resv_off),
    .rdp_resv_beats (resv_beats),
    .rdp_resv_last  (resv_last),
    .rrt_slot_vld   (slot_vld),
    .rrt_slot_pair  (slot_pair),
    .rrt_slot_idx   (slot_idx),
    .rrt_retire     (retire),
    .ch_rdata_valid (port_if.rdata_valid),
    .ch_rdata_port  (port_if.rdata_port),
    .ch_rdata_slot  (port_if.rdata_slot),
    .ch_rdata_data  (port_if.rdata_data),
    .ch_fwd_valid   (port_if.fwd_valid),
    .ch_fwd_ready   (port_if.fwd_ready),
    .ch_fwd_port    (port_if.fwd_port),
    .ch_fwd_slot    (port_if.fwd_slot),
    .ch_fwd_data    (port_if.fwd_data)
  );

  pdc_port_wr u_port_wr (
    .clk           (clk),
    .rst_n         (port_if.rst_n),
    .cfg           (port_if.cfg),
    .s_awid        (port_if.awid),
    .s_awaddr      (port_if.awaddr),
    .s_awlen       (port_if.awlen),
    .s_awsize      (port_if.awsize),
    .s_awburst     (port_if.awburst),
    .s_awlock      (port_if.awlock),
    .s_awqos       (port_if.awqos),
    .s_awvalid     (port_if.awvalid),
    .s_awready     (port_if.awready),
    .s_wdata       (port_if.wdata),
    .s_wstrb       (port_if.wstrb),
    .s_wlast       (port_if.wlast),
    .s_wvalid      (port_if.wvalid),
    .s_wready      (port_if.wready),
    .s_bid         (port_if.bid),
    .s_bresp       (port_if.bresp),
    .s_bvalid      (port_if.bvalid),
    .s_bready      (port_if.bready),
    .wrp_map_addr  (wr_map_addr),
    .wrp_chk_addr  (wr_chk_addr),
    .map_ch        (wr_map_ch),
    .map_bank      (wr_map_bank),
    .map_row       (wr_map_row),
    .map_col       (wr_map_col),
    .map_chk_decerr(wr_map_decerr),
    .prt_wr_valid  (port_if.wr_valid),
    .prt_wr_ready  (port_if.wr_ready_ch[port_if.wr_ch]),
    .prt_wr_ch     (port_if.wr_ch),
    .prt_wr_bank   (port_if.wr_bank),
    .prt_wr_row    (port_if.wr_row),
    .prt_wr_line   (port_if.wr_line),
    .prt_wr_gmask  (port_if.wr_gmask),
    .prt_wr_data   (port_if.wr_data),
    .prt_wr_strb   (port_if.wr_strb),
    .prt_wr_urg    (port_if.wr_urg),
    .adm_wr_done   (port_if.adm_wr_done)
  );

  initial begin
    port_env env;
    int seed;
    string name;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", name)) name = "port_random";
    env = new(port_if, PORT, seed, name);
    env.run();
    $finish;
  end

endmodule
