// Write data buffer of one channel. Admission writes each granule with its strobes at the
// write-queue index, and the single read port serves two users: write-data fetch for the PHY
// interface, which always wins, and copies for reads answered by forwarding, which wait in a
// small FIFO until the port is free and the target port can take them. An entry is handed back
// to the write queue once its data has been fetched and every forward from it has left.
module pdc_wr_buf #(
  parameter WRQ_DEPTH = 32,
  parameter FWD_DEPTH = 8
) (
  clk,
  rst_n,
  adm_wb_we,
  adm_wb_idx,
  adm_wb_data,
  adm_wb_strb,
  adm_fwd_valid,
  adm_fwd_idx,
  adm_fwd_tag,
  wbf_fwd_afull,
  wbf_free,
  dfi_wb_rd_en,
  dfi_wb_rd_idx,
  wbf_rd_data,
  wbf_rd_strb,
  ch_fwd_ready,
  ch_fwd_valid,
  ch_fwd_port,
  ch_fwd_slot,
  ch_fwd_data
);

`include "pdc_params.vh"

  localparam WI    = (WRQ_DEPTH > 1) ? $clog2(WRQ_DEPTH) : 1;
  localparam FI    = (FWD_DEPTH > 1) ? $clog2(FWD_DEPTH) : 1;
  localparam FC    = $clog2(FWD_DEPTH + 1);
  localparam TW    = PDC_PORT_W + PDC_SLOT_W;
  localparam RAM_W = PDC_GRAN_W + PDC_MASK_W;

  // Three forwards can still arrive after admission sees the flag (pick, lookup, queue write).
  localparam [FC-1:0] FWD_AFULL = FWD_DEPTH[FC-1:0] - 3'd3;
  localparam [FI-1:0] FWD_LAST  = FWD_DEPTH[FI-1:0] - 1'b1;

  input                         clk;
  input                         rst_n;

  // admission
  input                         adm_wb_we;
  input  [WI-1:0]               adm_wb_idx;
  input  [PDC_GRAN_W-1:0]       adm_wb_data;
  input  [PDC_MASK_W-1:0]       adm_wb_strb;
  input                         adm_fwd_valid;
  input  [WI-1:0]               adm_fwd_idx;
  input  [TW-1:0]               adm_fwd_tag;
  output                        wbf_fwd_afull;
  output [WRQ_DEPTH-1:0]        wbf_free;

  // fetch for the PHY interface
  input                         dfi_wb_rd_en;
  input  [WI-1:0]               dfi_wb_rd_idx;
  output [PDC_GRAN_W-1:0]       wbf_rd_data;
  output [PDC_MASK_W-1:0]       wbf_rd_strb;

  // forwarded data to the ports
  input  [PDC_NUM_PORTS-1:0]    ch_fwd_ready;
  output                        ch_fwd_valid;
  output [PDC_PORT_W-1:0]       ch_fwd_port;
  output [PDC_SLOT_W-1:0]       ch_fwd_slot;
  output [PDC_GRAN_W-1:0]       ch_fwd_data;

  reg  [WI-1:0]                 wbf_fwd_idx_q[0:FWD_DEPTH-1];
  reg  [TW-1:0]                 wbf_fwd_tag_q[0:FWD_DEPTH-1];
  reg  [FI-1:0]                 wbf_fwd_wr_ptr;
  reg  [FI-1:0]                 wbf_fwd_rd_ptr;
  reg  [FC-1:0]                 wbf_fwd_count;
  reg                           wbf_fwd_afull_q;

  reg  [WRQ_DEPTH-1:0]          wbf_live;
  reg  [WRQ_DEPTH-1:0]          wbf_fetched;
  reg  [FC-1:0]                 wbf_fwd_pend[0:WRQ_DEPTH-1];
  reg  [WRQ_DEPTH-1:0]          wbf_free_q;

  reg                           wbf_fwd_valid_s1;
  reg  [TW-1:0]                 wbf_fwd_tag_s1;

  wire [WI-1:0]                 wbf_head_idx;
  wire [TW-1:0]                 wbf_head_tag;
  wire                          wbf_fwd_go;
  wire [FC-1:0]                 wbf_fwd_count_next;
  wire [WRQ_DEPTH-1:0]          wbf_free_now;
  wire [WRQ_DEPTH-1:0]          wbf_write_hit;
  wire [WRQ_DEPTH-1:0]          wbf_fetch_hit;
  wire [WRQ_DEPTH-1:0]          wbf_fwd_add;
  wire [WRQ_DEPTH-1:0]          wbf_fwd_done;

  wire                          wbf_ram_rd_en;
  wire [WI-1:0]                 wbf_ram_rd_addr;
  wire [RAM_W-1:0]              wbf_ram_rd_data;

  integer                       entry;

  // forward request FIFO
  assign wbf_head_idx = wbf_fwd_idx_q[wbf_fwd_rd_ptr];
  assign wbf_head_tag = wbf_fwd_tag_q[wbf_fwd_rd_ptr];

  assign wbf_fwd_go = !dfi_wb_rd_en
                   && (wbf_fwd_count != {FC{1'b0}})
                   && ch_fwd_ready[wbf_head_tag[TW-1:PDC_SLOT_W]];

  assign wbf_fwd_count_next = wbf_fwd_count
                            + {{(FC-1){1'b0}}, adm_fwd_valid}
                            - {{(FC-1){1'b0}}, wbf_fwd_go};

  always @(posedge clk) begin
    if (adm_fwd_valid) begin
      wbf_fwd_idx_q[wbf_fwd_wr_ptr] <= adm_fwd_idx;
      wbf_fwd_tag_q[wbf_fwd_wr_ptr] <= adm_fwd_tag;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wbf_fwd_wr_ptr  <= {FI{1'b0}};
      wbf_fwd_rd_ptr  <= {FI{1'b0}};
      wbf_fwd_count   <= {FC{1'b0}};
      wbf_fwd_afull_q <= 1'b0;
    end else begin
      if (adm_fwd_valid) begin
        wbf_fwd_wr_ptr <= (wbf_fwd_wr_ptr == FWD_LAST) ? {FI{1'b0}} : wbf_fwd_wr_ptr + 1'b1;
      end
      if (wbf_fwd_go) begin
        wbf_fwd_rd_ptr <= (wbf_fwd_rd_ptr == FWD_LAST) ? {FI{1'b0}} : wbf_fwd_rd_ptr + 1'b1;
      end
      wbf_fwd_count   <= wbf_fwd_count_next;
      wbf_fwd_afull_q <= (wbf_fwd_count_next >= FWD_AFULL);
    end
  end

  // entry state
  assign wbf_write_hit = {{(WRQ_DEPTH-1){1'b0}}, adm_wb_we} << adm_wb_idx;
  assign wbf_fetch_hit = {{(WRQ_DEPTH-1){1'b0}}, dfi_wb_rd_en} << dfi_wb_rd_idx;
  assign wbf_fwd_add   = {{(WRQ_DEPTH-1){1'b0}}, adm_fwd_valid} << adm_fwd_idx;
  assign wbf_fwd_done  = {{(WRQ_DEPTH-1){1'b0}}, wbf_fwd_go} << wbf_head_idx;

  genvar slot;
  generate
    for (slot = 0; slot < WRQ_DEPTH; slot = slot + 1) begin : g_free
      assign wbf_free_now[slot] = wbf_live[slot]
                               && wbf_fetched[slot]
                               && (wbf_fwd_pend[slot] == {FC{1'b0}});
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wbf_live    <= {WRQ_DEPTH{1'b0}};
      wbf_fetched <= {WRQ_DEPTH{1'b0}};
      wbf_free_q  <= {WRQ_DEPTH{1'b0}};
      for (entry = 0; entry < WRQ_DEPTH; entry = entry + 1) begin
        wbf_fwd_pend[entry] <= {FC{1'b0}};
      end
    end else begin
      wbf_free_q <= wbf_free_now;
      for (entry = 0; entry < WRQ_DEPTH; entry = entry + 1) begin
        if (wbf_write_hit[entry]) begin
          wbf_live[entry] <= 1'b1;
        end else if (wbf_free_now[entry]) begin
          wbf_live[entry] <= 1'b0;
        end

        if (wbf_fetch_hit[entry]) begin
          wbf_fetched[entry] <= 1'b1;
        end else if (wbf_free_now[entry]) begin
          wbf_fetched[entry] <= 1'b0;
        end

        case ({wbf_fwd_add[entry], wbf_fwd_done[entry]})
          2'b10:   wbf_fwd_pend[entry] <= wbf_fwd_pend[entry] + 1'b1;
          2'b01:   wbf_fwd_pend[entry] <= wbf_fwd_pend[entry] - 1'b1;
          default: wbf_fwd_pend[entry] <= wbf_fwd_pend[entry];
        endcase
      end
    end
  end

  assign wbf_free      = wbf_free_q;
  assign wbf_fwd_afull = wbf_fwd_afull_q;

  // data RAM, strobes in the upper bits
  assign wbf_ram_rd_en   = dfi_wb_rd_en || wbf_fwd_go;
  assign wbf_ram_rd_addr = dfi_wb_rd_en ? dfi_wb_rd_idx : wbf_head_idx;

  pdc_ram_1r1w #(
    .DEPTH(WRQ_DEPTH),
    .WIDTH(RAM_W)
  ) u_ram (
    .clk    (clk),
    .wr_en  (adm_wb_we),
    .wr_addr(adm_wb_idx),
    .wr_data({adm_wb_strb, adm_wb_data}),
    .rd_en  (wbf_ram_rd_en),
    .rd_addr(wbf_ram_rd_addr),
    .rd_data(wbf_ram_rd_data)
  );

  assign wbf_rd_data = wbf_ram_rd_data[PDC_GRAN_W-1:0];
  assign wbf_rd_strb = wbf_ram_rd_data[RAM_W-1:PDC_GRAN_W];

  // forward output
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wbf_fwd_valid_s1 <= 1'b0;
      wbf_fwd_tag_s1   <= {TW{1'b0}};
    end else begin
      wbf_fwd_valid_s1 <= wbf_fwd_go;
      if (wbf_fwd_go) begin
        wbf_fwd_tag_s1 <= wbf_head_tag;
      end
    end
  end

  assign ch_fwd_valid = wbf_fwd_valid_s1;
  assign ch_fwd_port  = wbf_fwd_tag_s1[TW-1:PDC_SLOT_W];
  assign ch_fwd_slot  = wbf_fwd_tag_s1[PDC_SLOT_W-1:0];
  assign ch_fwd_data  = wbf_ram_rd_data[PDC_GRAN_W-1:0];

endmodule
