`include "pdc_widths.vh"

// Write data buffer of one channel. Admission writes each granule with its strobes at the
// write-queue index into the fetch RAM, and its data into a second RAM that only forwards read,
// so a long write batch never starves a forwarded read. Forward requests wait in one small FIFO
// per port, and a round-robin pick among the ports that can take data keeps a stalled R channel
// from holding up the other ports. An entry goes back to the write queue once its data has
// been fetched and every forward from it has left.
module pdc_wr_buf #(
  parameter WRQ_DEPTH = 32,
  parameter FWD_DEPTH = 8
) (
  input  wire                               clk,
  input  wire                               rst_n,

  // admission
  input  wire                               adm_wb_we,
  input  wire [`PDC_IDX_W(WRQ_DEPTH)-1:0]   adm_wb_idx,
  input  wire [`PDC_GRAN_W-1:0]             adm_wb_data,
  input  wire [`PDC_MASK_W-1:0]             adm_wb_strb,
  input  wire                               adm_fwd_valid,
  input  wire [`PDC_IDX_W(WRQ_DEPTH)-1:0]   adm_fwd_idx,
  input  wire [`PDC_PORT_W+`PDC_SLOT_W-1:0] adm_fwd_tag,
  output wire [`PDC_NUM_PORTS-1:0]          wbf_fwd_afull,
  output wire [WRQ_DEPTH-1:0]               wbf_free,

  // fetch for the PHY interface
  input  wire                               dfi_wb_rd_en,
  input  wire [`PDC_IDX_W(WRQ_DEPTH)-1:0]   dfi_wb_rd_idx,
  output wire [`PDC_GRAN_W-1:0]             wbf_rd_data,
  output wire [`PDC_MASK_W-1:0]             wbf_rd_strb,

  // forwarded data to the ports
  input  wire [`PDC_NUM_PORTS-1:0]          ch_fwd_ready,
  output wire                               ch_fwd_valid,
  output wire [`PDC_PORT_W-1:0]             ch_fwd_port,
  output wire [`PDC_SLOT_W-1:0]             ch_fwd_slot,
  output wire [`PDC_GRAN_W-1:0]             ch_fwd_data
);

`include "pdc_params.vh"

  localparam NUM_PORTS    = PDC_NUM_PORTS;
  localparam WRQ_IDX_W    = (WRQ_DEPTH > 1) ? $clog2(WRQ_DEPTH) : 1;
  localparam FWD_IDX_W    = (FWD_DEPTH > 1) ? $clog2(FWD_DEPTH) : 1;
  localparam FWD_COUNT_W  = $clog2(FWD_DEPTH + 1);
  localparam PORT_COUNT_W = $clog2(NUM_PORTS * FWD_DEPTH + 1);
  localparam TAG_W        = PDC_PORT_W + PDC_SLOT_W;
  localparam FWD_W        = WRQ_IDX_W + PDC_SLOT_W;
  localparam RAM_W        = PDC_GRAN_W + PDC_MASK_W;

  // Three forwards of a port can still arrive after admission sees its flag (pick, lookup,
  // queue write).
  localparam [FWD_COUNT_W-1:0] FWD_AFULL = FWD_DEPTH[FWD_COUNT_W-1:0] - 3'd3;
  localparam [FWD_IDX_W-1:0] FWD_LAST  = FWD_DEPTH[FWD_IDX_W-1:0] - 1'b1;

  // forward FIFOs, port p in [p*W +: W]
  wire [NUM_PORTS*FWD_COUNT_W-1:0]               wbf_fwd_count;
  wire [NUM_PORTS-1:0]                  wbf_fwd_stop;
  wire [NUM_PORTS-1:0]                  wbf_fwd_push;
  wire [NUM_PORTS-1:0]                  wbf_fwd_pop;
  wire [NUM_PORTS-1:0]                  wbf_fwd_request;
  wire [NUM_PORTS*FWD_W-1:0]               wbf_fwd_heads;
  reg  [PDC_PORT_W-1:0]         wbf_fwd_last;

  // pick
  wire [NUM_PORTS-1:0]                  wbf_fwd_grant;
  wire [PDC_PORT_W-1:0]         wbf_fwd_port;
  wire                          wbf_fwd_go;
  wire [WRQ_IDX_W-1:0]                 wbf_head_idx;
  wire [PDC_SLOT_W-1:0]         wbf_head_slot;

  // entry state
  reg  [WRQ_DEPTH-1:0]          wbf_live;
  reg  [WRQ_DEPTH-1:0]          wbf_fetched;
  reg  [PORT_COUNT_W-1:0]                 wbf_fwd_pend[0:WRQ_DEPTH-1];
  reg  [WRQ_DEPTH-1:0]          wbf_free_q;
  wire [WRQ_DEPTH-1:0]          wbf_free_now;
  wire [WRQ_DEPTH-1:0]          wbf_write_hit;
  wire [WRQ_DEPTH-1:0]          wbf_fetch_hit;
  wire [WRQ_DEPTH-1:0]          wbf_fwd_add;
  wire [WRQ_DEPTH-1:0]          wbf_fwd_done;

  // data RAMs
  wire [RAM_W-1:0]              wbf_ram_rd_data;
  wire [PDC_GRAN_W-1:0]         wbf_fwd_ram_rd_data;

  // forward output
  reg                           wbf_fwd_valid_s1;
  reg  [PDC_PORT_W-1:0]         wbf_fwd_port_s1;
  reg  [PDC_SLOT_W-1:0]         wbf_fwd_slot_s1;

  integer                       entry;
  genvar                        port;
  genvar                        slot;

  // first requesting port after the last one served
  function [NUM_PORTS-1:0] round_robin;
    input [NUM_PORTS-1:0]          request;
    input [PDC_PORT_W-1:0] last;
    reg   [PDC_PORT_W-1:0] candidate;
    integer i;
    begin
      round_robin = {NUM_PORTS{1'b0}};
      for (i = NUM_PORTS; i >= 1; i = i - 1) begin
        candidate = last + i[PDC_PORT_W-1:0];
        if (request[candidate]) begin
          round_robin = {{(NUM_PORTS-1){1'b0}}, 1'b1} << candidate;
        end
      end
    end
  endfunction

  function [PDC_PORT_W-1:0] port_of;
    input [NUM_PORTS-1:0] hot;
    integer i;
    begin
      port_of = {PDC_PORT_W{1'b0}};
      for (i = 0; i < NUM_PORTS; i = i + 1) begin
        if (hot[i]) begin
          port_of = port_of | i[PDC_PORT_W-1:0];
        end
      end
    end
  endfunction

  // per-port forward FIFOs
  generate
    for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_fwd
      reg  [      FWD_W-1:0] wbf_fifo_mem       [0:FWD_DEPTH-1];
      reg  [  FWD_IDX_W-1:0] wbf_fifo_wr_ptr;
      reg  [  FWD_IDX_W-1:0] wbf_fifo_rd_ptr;
      reg  [FWD_COUNT_W-1:0] wbf_fifo_count;
      reg                    wbf_fifo_afull;
      wire [FWD_COUNT_W-1:0] wbf_fifo_count_next;
      wire [FWD_COUNT_W-1:0] wbf_port_fwd_count;

      assign wbf_fwd_push[port]    = adm_fwd_valid && adm_fwd_tag[TAG_W-1:PDC_SLOT_W] == port;
      assign wbf_fwd_pop[port]     = wbf_fwd_grant[port];
      assign wbf_port_fwd_count    = wbf_fwd_count[port*FWD_COUNT_W+:FWD_COUNT_W];
      assign wbf_fwd_request[port] = ch_fwd_ready[port] && (wbf_port_fwd_count != 0);

      assign wbf_fwd_heads[port*FWD_W +: FWD_W] = wbf_fifo_mem[wbf_fifo_rd_ptr];
      assign wbf_fwd_count[port*FWD_COUNT_W +: FWD_COUNT_W] = wbf_fifo_count;
      assign wbf_fwd_stop[port]           = wbf_fifo_afull;

      assign wbf_fifo_count_next = wbf_fifo_count
                                 + {{(FWD_COUNT_W-1){1'b0}}, wbf_fwd_push[port]}
                                 - {{(FWD_COUNT_W-1){1'b0}}, wbf_fwd_pop[port]};

      always @(posedge clk) begin
        if (wbf_fwd_push[port]) begin
          wbf_fifo_mem[wbf_fifo_wr_ptr] <= {adm_fwd_idx, adm_fwd_tag[PDC_SLOT_W-1:0]};
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          wbf_fifo_wr_ptr <= {FWD_IDX_W{1'b0}};
          wbf_fifo_rd_ptr <= {FWD_IDX_W{1'b0}};
          wbf_fifo_count  <= {FWD_COUNT_W{1'b0}};
          wbf_fifo_afull  <= 1'b0;
        end else begin
          if (wbf_fwd_push[port]) begin
            wbf_fifo_wr_ptr <= (wbf_fifo_wr_ptr == FWD_LAST) ? {FWD_IDX_W{1'b0}}
                                                             : wbf_fifo_wr_ptr + 1'b1;
          end
          if (wbf_fwd_pop[port]) begin
            wbf_fifo_rd_ptr <= (wbf_fifo_rd_ptr == FWD_LAST) ? {FWD_IDX_W{1'b0}}
                                                             : wbf_fifo_rd_ptr + 1'b1;
          end
          wbf_fifo_count <= wbf_fifo_count_next;
          wbf_fifo_afull <= wbf_fifo_count_next >= FWD_AFULL;
        end
      end
    end
  endgenerate

  assign wbf_fwd_afull = wbf_fwd_stop;

  // pick a port
  assign wbf_fwd_grant = round_robin(wbf_fwd_request, wbf_fwd_last);
  assign wbf_fwd_go    = |wbf_fwd_grant;
  assign wbf_fwd_port  = port_of(wbf_fwd_grant);
  assign wbf_head_idx  = wbf_fwd_heads[wbf_fwd_port*FWD_W + PDC_SLOT_W +: WRQ_IDX_W];
  assign wbf_head_slot = wbf_fwd_heads[wbf_fwd_port*FWD_W +: PDC_SLOT_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wbf_fwd_last <= {PDC_PORT_W{1'b1}};
    end else if (wbf_fwd_go) begin
      wbf_fwd_last <= wbf_fwd_port;
    end
  end

  // entry state
  assign wbf_write_hit = {{(WRQ_DEPTH-1){1'b0}}, adm_wb_we} << adm_wb_idx;
  assign wbf_fetch_hit = {{(WRQ_DEPTH-1){1'b0}}, dfi_wb_rd_en} << dfi_wb_rd_idx;
  assign wbf_fwd_add   = {{(WRQ_DEPTH-1){1'b0}}, adm_fwd_valid} << adm_fwd_idx;
  assign wbf_fwd_done  = {{(WRQ_DEPTH-1){1'b0}}, wbf_fwd_go} << wbf_head_idx;

  generate
    for (slot = 0; slot < WRQ_DEPTH; slot = slot + 1) begin : g_free
      assign wbf_free_now[slot] = wbf_live[slot]
                               && wbf_fetched[slot]
                               && (wbf_fwd_pend[slot] == {PORT_COUNT_W{1'b0}});
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wbf_live    <= {WRQ_DEPTH{1'b0}};
      wbf_fetched <= {WRQ_DEPTH{1'b0}};
      wbf_free_q  <= {WRQ_DEPTH{1'b0}};
      for (entry = 0; entry < WRQ_DEPTH; entry = entry + 1) begin
        wbf_fwd_pend[entry] <= {PORT_COUNT_W{1'b0}};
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

  assign wbf_free = wbf_free_q;

  // fetch RAM, strobes in the upper bits
  pdc_ram_1r1w #(
    .DEPTH(WRQ_DEPTH),
    .WIDTH(RAM_W)
  ) u_ram (
    .clk    (clk),
    .wr_en  (adm_wb_we),
    .wr_addr(adm_wb_idx),
    .wr_data({adm_wb_strb, adm_wb_data}),
    .rd_en  (dfi_wb_rd_en),
    .rd_addr(dfi_wb_rd_idx),
    .rd_data(wbf_ram_rd_data)
  );

  assign wbf_rd_data = wbf_ram_rd_data[PDC_GRAN_W-1:0];
  assign wbf_rd_strb = wbf_ram_rd_data[RAM_W-1:PDC_GRAN_W];

  // Forwards come only from writes with every strobe set, so their copy has no strobes.
  pdc_ram_1r1w #(
    .DEPTH(WRQ_DEPTH),
    .WIDTH(PDC_GRAN_W)
  ) u_fwd_ram (
    .clk    (clk),
    .wr_en  (adm_wb_we),
    .wr_addr(adm_wb_idx),
    .wr_data(adm_wb_data),
    .rd_en  (wbf_fwd_go),
    .rd_addr(wbf_head_idx),
    .rd_data(wbf_fwd_ram_rd_data)
  );

  // forward output
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wbf_fwd_valid_s1 <= 1'b0;
      wbf_fwd_port_s1  <= {PDC_PORT_W{1'b0}};
      wbf_fwd_slot_s1  <= {PDC_SLOT_W{1'b0}};
    end else begin
      wbf_fwd_valid_s1 <= wbf_fwd_go;
      if (wbf_fwd_go) begin
        wbf_fwd_port_s1 <= wbf_fwd_port;
        wbf_fwd_slot_s1 <= wbf_head_slot;
      end
    end
  end

  assign ch_fwd_valid = wbf_fwd_valid_s1;
  assign ch_fwd_port  = wbf_fwd_port_s1;
  assign ch_fwd_slot  = wbf_fwd_slot_s1;
  assign ch_fwd_data  = wbf_fwd_ram_rd_data;

endmodule
