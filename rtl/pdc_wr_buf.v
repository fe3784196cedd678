`include "pdc_widths.vh"

// Write data buffer of one channel, one line of two granules per write-queue index. Admission
// writes the line with its strobes into the fetch RAMs and its data into a second pair of RAMs
// that only forwards read, so a long write batch never starves a forwarded read. Each granule
// half has its own RAM, and a WR fetches the one granule its column names. Forward requests
// wait in one small FIFO per port and send one granule a cycle, and a round-robin pick among the
// ports that can take data keeps a stalled R channel from holding up the other ports. A line
// goes back to the write queue once every granule of its mask has been fetched and every
// forward from it has left.
module pdc_wr_buf #(
    parameter WRQ_DEPTH = 32,
    parameter FWD_DEPTH = 8
) (
    input  wire                                                 clk,
    input  wire                                                 rst_n,

    // admission
    input  wire                                                 adm_wb_we,
    input  wire [`PDC_IDX_W(WRQ_DEPTH)-1:0]                     adm_wb_idx,
    input  wire [`PDC_GMASK_W-1:0]                              adm_wb_gmask,
    input  wire [`PDC_LINE_W-1:0]                               adm_wb_data,
    input  wire [`PDC_LINE_MASK_W-1:0]                          adm_wb_strb,
    input  wire                                                 adm_fwd_valid,
    input  wire [`PDC_IDX_W(WRQ_DEPTH)-1:0]                     adm_fwd_idx,
    input  wire [`PDC_GMASK_W-1:0]                              adm_fwd_gmask,
    input  wire [`PDC_LINE_GRANS*(`PDC_PORT_W+`PDC_SLOT_W)-1:0] adm_fwd_tag,
    output wire [`PDC_NUM_PORTS-1:0]                            wbf_fwd_afull,
    output wire [WRQ_DEPTH-1:0]                                 wbf_free,

    // fetch for the PHY interface
    input  wire                                                 dfi_wb_rd_en,
    input  wire [`PDC_IDX_W(WRQ_DEPTH)-1:0]                     dfi_wb_rd_idx,
    input  wire                                                 dfi_wb_rd_gran,
    output wire [`PDC_GRAN_W-1:0]                               wbf_rd_data,
    output wire [`PDC_MASK_W-1:0]                               wbf_rd_strb,

    // forwarded data to the ports
    input  wire [`PDC_NUM_PORTS-1:0]                            ch_fwd_ready,
    output wire                                                 ch_fwd_valid,
    output wire [`PDC_PORT_W-1:0]                               ch_fwd_port,
    output wire [`PDC_SLOT_W-1:0]                               ch_fwd_slot,
    output wire [`PDC_GRAN_W-1:0]                               ch_fwd_data
);

  `include "pdc_params.vh"

  localparam NUM_PORTS = PDC_NUM_PORTS;
  localparam GRANS = PDC_LINE_GRANS;
  localparam WRQ_IDX_W = (WRQ_DEPTH > 1) ? $clog2(WRQ_DEPTH) : 1;
  localparam FWD_IDX_W = (FWD_DEPTH > 1) ? $clog2(FWD_DEPTH) : 1;
  localparam FWD_COUNT_W = $clog2(FWD_DEPTH + 1);
  localparam PORT_COUNT_W = $clog2(NUM_PORTS * FWD_DEPTH + 1);
  localparam TAG_W = PDC_PORT_W + PDC_SLOT_W;
  localparam SLOTS_W = GRANS * PDC_SLOT_W;
  localparam FWD_W = WRQ_IDX_W + PDC_GMASK_W + SLOTS_W;
  localparam RAM_W = PDC_GRAN_W + PDC_MASK_W;

  // Three forwards of a port can still arrive after admission sees its flag (pick, lookup,
  // queue write).
  localparam [FWD_COUNT_W-1:0] FWD_AFULL = FWD_DEPTH[FWD_COUNT_W-1:0] - 3'd3;
  localparam [FWD_IDX_W-1:0] FWD_LAST = FWD_DEPTH[FWD_IDX_W-1:0] - 1'b1;

  // forward FIFOs, port p in [p*W +: W]
  wire [NUM_PORTS*FWD_COUNT_W-1:0] wbf_fwd_count;
  wire [NUM_PORTS-1:0]             wbf_fwd_stop;
  wire [NUM_PORTS-1:0]             wbf_fwd_push;
  wire [NUM_PORTS-1:0]             wbf_fwd_pop;
  wire [NUM_PORTS-1:0]             wbf_fwd_request;
  wire [NUM_PORTS*FWD_W-1:0]       wbf_fwd_heads;
  wire [NUM_PORTS-1:0]             wbf_fwd_second;
  reg  [PDC_PORT_W-1:0]            wbf_fwd_last;

  // pick
  wire [NUM_PORTS-1:0]             wbf_fwd_grant;
  wire [PDC_PORT_W-1:0]            wbf_fwd_port;
  wire                             wbf_fwd_go;
  wire [WRQ_IDX_W-1:0]             wbf_head_idx;
  wire [PDC_GMASK_W-1:0]           wbf_head_gmask;
  wire [SLOTS_W-1:0]               wbf_head_slots;
  wire                             wbf_head_gran;
  wire                             wbf_head_last;
  wire [PDC_SLOT_W-1:0]            wbf_head_slot;

  // entry state
  reg  [WRQ_DEPTH-1:0]             wbf_live;
  reg  [WRQ_DEPTH*GRANS-1:0]       wbf_need;
  reg  [WRQ_DEPTH*GRANS-1:0]       wbf_fetched;
  reg  [PORT_COUNT_W-1:0]          wbf_fwd_pend      [0:WRQ_DEPTH-1];
  reg  [WRQ_DEPTH-1:0]             wbf_free_q;
  wire [WRQ_DEPTH-1:0]             wbf_free_now;
  wire [WRQ_DEPTH-1:0]             wbf_write_hit;
  wire [WRQ_DEPTH-1:0]             wbf_fetch_hit;
  wire [WRQ_DEPTH-1:0]             wbf_fwd_add;
  wire [WRQ_DEPTH-1:0]             wbf_fwd_done;
  wire [GRANS-1:0]                 wbf_fetch_gran;

  // data RAMs, one per granule half
  wire [GRANS*RAM_W-1:0]           wbf_ram_rd_data;
  wire [GRANS*PDC_GRAN_W-1:0]      wbf_fwd_ram_rd_data;
  reg                              wbf_rd_gran_q;
  reg                              wbf_fwd_gran_q;

  // forward output
  reg                              wbf_fwd_valid_s1;
  reg  [PDC_PORT_W-1:0]            wbf_fwd_port_s1;
  reg  [PDC_SLOT_W-1:0]            wbf_fwd_slot_s1;

  // both granules of a forward carry the same port
  wire                             unused_fwd_port;

  integer                          entry;
  genvar                           port;
  genvar                           slot;
  genvar                           gran;

  // first requesting port after the last one served
  function [NUM_PORTS-1:0] round_robin;
    input [NUM_PORTS-1:0] request;
    input [PDC_PORT_W-1:0] last;
    reg     [PDC_PORT_W-1:0] candidate;
    integer                  i;
    begin
      round_robin = {NUM_PORTS{1'b0}};
      for (i = NUM_PORTS; i >= 1; i = i - 1) begin
        candidate = last + i[PDC_PORT_W-1:0];
        if (request[candidate]) begin
          round_robin = {{(NUM_PORTS - 1) {1'b0}}, 1'b1} << candidate;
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

  // Per-port forward FIFOs hold one access each. A two-granule access stays at the head for
  // two grants, and the second bit says its first granule has gone.
  generate
    for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_fwd
      reg  [FWD_W-1:0]       wbf_fifo_mem        [0:FWD_DEPTH-1];
      reg  [FWD_IDX_W-1:0]   wbf_fifo_wr_ptr;
      reg  [FWD_IDX_W-1:0]   wbf_fifo_rd_ptr;
      reg  [FWD_COUNT_W-1:0] wbf_fifo_count;
      reg                    wbf_fifo_afull;
      reg                    wbf_fifo_second;
      wire [FWD_COUNT_W-1:0] wbf_fifo_count_next;
      wire [FWD_COUNT_W-1:0] wbf_port_fwd_count;
      wire [FWD_W-1:0]       wbf_fifo_head;
      wire                   wbf_fifo_last;

      assign wbf_fwd_push[port]    = adm_fwd_valid && (adm_fwd_tag[TAG_W-1:PDC_SLOT_W] == port);
      assign wbf_port_fwd_count    = wbf_fwd_count[port*FWD_COUNT_W+:FWD_COUNT_W];
      assign wbf_fwd_request[port] = ch_fwd_ready[port] && (wbf_port_fwd_count != 0);

      assign wbf_fifo_head   = wbf_fifo_mem[wbf_fifo_rd_ptr];
      assign wbf_fifo_last   = wbf_fifo_second || !(&wbf_fifo_head[SLOTS_W+:PDC_GMASK_W]);
      assign wbf_fwd_pop[port] = wbf_fwd_grant[port] && wbf_fifo_last;

      assign wbf_fwd_heads[port*FWD_W+:FWD_W] = wbf_fifo_head;
      assign wbf_fwd_second[port] = wbf_fifo_second;
      assign wbf_fwd_count[port*FWD_COUNT_W+:FWD_COUNT_W] = wbf_fifo_count;
      assign wbf_fwd_stop[port] = wbf_fifo_afull;

      assign wbf_fifo_count_next = wbf_fifo_count
                                 + {{(FWD_COUNT_W - 1) {1'b0}}, wbf_fwd_push[port]}
                                 - {{(FWD_COUNT_W - 1) {1'b0}}, wbf_fwd_pop[port]};

      always @(posedge clk) begin
        if (wbf_fwd_push[port]) begin
          wbf_fifo_mem[wbf_fifo_wr_ptr] <= {
            adm_fwd_idx,
            adm_fwd_gmask,
            adm_fwd_tag[TAG_W+:PDC_SLOT_W],
            adm_fwd_tag[0+:PDC_SLOT_W]
          };
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          wbf_fifo_wr_ptr <= {FWD_IDX_W{1'b0}};
          wbf_fifo_rd_ptr <= {FWD_IDX_W{1'b0}};
          wbf_fifo_count  <= {FWD_COUNT_W{1'b0}};
          wbf_fifo_afull  <= 1'b0;
          wbf_fifo_second <= 1'b0;
        end else begin
          if (wbf_fwd_push[port]) begin
            wbf_fifo_wr_ptr <= (wbf_fifo_wr_ptr == FWD_LAST) ? {FWD_IDX_W{1'b0}}
                                                             : wbf_fifo_wr_ptr + 1'b1;
          end
          if (wbf_fwd_pop[port]) begin
            wbf_fifo_rd_ptr <= (wbf_fifo_rd_ptr == FWD_LAST) ? {FWD_IDX_W{1'b0}}
                                                             : wbf_fifo_rd_ptr + 1'b1;
          end
          if (wbf_fwd_grant[port]) begin
            wbf_fifo_second <= !wbf_fifo_last;
          end
          wbf_fifo_count <= wbf_fifo_count_next;
          wbf_fifo_afull <= wbf_fifo_count_next >= FWD_AFULL;
        end
      end
    end
  endgenerate

  assign wbf_fwd_afull   = wbf_fwd_stop;
  assign unused_fwd_port = ^adm_fwd_tag[TAG_W+PDC_SLOT_W+:PDC_PORT_W];

  // pick a port and the granule of its head access
  assign wbf_fwd_grant  = round_robin(wbf_fwd_request, wbf_fwd_last);
  assign wbf_fwd_go     = |wbf_fwd_grant;
  assign wbf_fwd_port   = port_of(wbf_fwd_grant);
  assign wbf_head_idx   = wbf_fwd_heads[wbf_fwd_port*FWD_W+PDC_GMASK_W+SLOTS_W+:WRQ_IDX_W];
  assign wbf_head_gmask = wbf_fwd_heads[wbf_fwd_port*FWD_W+SLOTS_W+:PDC_GMASK_W];
  assign wbf_head_slots = wbf_fwd_heads[wbf_fwd_port*FWD_W+:SLOTS_W];
  assign wbf_head_gran  = wbf_fwd_second[wbf_fwd_port] || !wbf_head_gmask[0];
  assign wbf_head_last  = wbf_fwd_second[wbf_fwd_port] || !(&wbf_head_gmask);
  assign wbf_head_slot  = wbf_head_gran ? wbf_head_slots[PDC_SLOT_W+:PDC_SLOT_W]
                                        : wbf_head_slots[0+:PDC_SLOT_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wbf_fwd_last <= {PDC_PORT_W{1'b1}};
    end else if (wbf_fwd_go) begin
      wbf_fwd_last <= wbf_fwd_port;
    end
  end

  // entry state
  assign wbf_write_hit = {{(WRQ_DEPTH - 1) {1'b0}}, adm_wb_we} << adm_wb_idx;
  assign wbf_fetch_hit = {{(WRQ_DEPTH - 1) {1'b0}}, dfi_wb_rd_en} << dfi_wb_rd_idx;
  assign wbf_fwd_add   = {{(WRQ_DEPTH - 1) {1'b0}}, adm_fwd_valid} << adm_fwd_idx;
  assign wbf_fwd_done  = {{(WRQ_DEPTH - 1) {1'b0}}, wbf_fwd_go && wbf_head_last} << wbf_head_idx;
  assign wbf_fetch_gran = {dfi_wb_rd_gran, !dfi_wb_rd_gran};

  generate
    for (slot = 0; slot < WRQ_DEPTH; slot = slot + 1) begin : g_free
      assign wbf_free_now[slot] = wbf_live[slot]
                               && ((wbf_need[slot*GRANS+:GRANS] & ~wbf_fetched[slot*GRANS+:GRANS])
                                   == {GRANS{1'b0}})
                               && (wbf_fwd_pend[slot] == {PORT_COUNT_W{1'b0}});
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wbf_live    <= {WRQ_DEPTH{1'b0}};
      wbf_need    <= {(WRQ_DEPTH * GRANS) {1'b0}};
      wbf_fetched <= {(WRQ_DEPTH * GRANS) {1'b0}};
      wbf_free_q  <= {WRQ_DEPTH{1'b0}};
      for (entry = 0; entry < WRQ_DEPTH; entry = entry + 1) begin
        wbf_fwd_pend[entry] <= {PORT_COUNT_W{1'b0}};
      end
    end else begin
      wbf_free_q <= wbf_free_now;
      for (entry = 0; entry < WRQ_DEPTH; entry = entry + 1) begin
        if (wbf_write_hit[entry]) begin
          wbf_live[entry]                  <= 1'b1;
          wbf_need[entry*GRANS+:GRANS]     <= adm_wb_gmask;
          wbf_fetched[entry*GRANS+:GRANS]  <= {GRANS{1'b0}};
        end else if (wbf_free_now[entry]) begin
          wbf_live[entry]                  <= 1'b0;
          wbf_fetched[entry*GRANS+:GRANS]  <= {GRANS{1'b0}};
        end else if (wbf_fetch_hit[entry]) begin
          wbf_fetched[entry*GRANS+:GRANS]  <= wbf_fetched[entry*GRANS+:GRANS] | wbf_fetch_gran;
        end

        case ({
          wbf_fwd_add[entry], wbf_fwd_done[entry]
        })
          2'b10:   wbf_fwd_pend[entry] <= wbf_fwd_pend[entry] + 1'b1;
          2'b01:   wbf_fwd_pend[entry] <= wbf_fwd_pend[entry] - 1'b1;
          default: wbf_fwd_pend[entry] <= wbf_fwd_pend[entry];
        endcase
      end
    end
  end

  assign wbf_free = wbf_free_q;

  // The RAM outputs hold until their next read, so the granule of the last read picks them.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wbf_rd_gran_q  <= 1'b0;
      wbf_fwd_gran_q <= 1'b0;
    end else begin
      if (dfi_wb_rd_en) begin
        wbf_rd_gran_q <= dfi_wb_rd_gran;
      end
      if (wbf_fwd_go) begin
        wbf_fwd_gran_q <= wbf_head_gran;
      end
    end
  end

  generate
    for (gran = 0; gran < GRANS; gran = gran + 1) begin : g_gran
      // fetch RAM, strobes in the upper bits
      pdc_ram_1r1w #(
          .DEPTH(WRQ_DEPTH),
          .WIDTH(RAM_W)
      ) u_ram (
          .clk    (clk),
          .wr_en  (adm_wb_we),
          .wr_addr(adm_wb_idx),
          .wr_data({
            adm_wb_strb[gran*PDC_MASK_W+:PDC_MASK_W], adm_wb_data[gran*PDC_GRAN_W+:PDC_GRAN_W]
          }),
          .rd_en  (dfi_wb_rd_en && (dfi_wb_rd_gran == gran)),
          .rd_addr(dfi_wb_rd_idx),
          .rd_data(wbf_ram_rd_data[gran*RAM_W+:RAM_W])
      );

      // Forwards come only from granules with every strobe set, so their copy has no strobes.
      pdc_ram_1r1w #(
          .DEPTH(WRQ_DEPTH),
          .WIDTH(PDC_GRAN_W)
      ) u_fwd_ram (
          .clk    (clk),
          .wr_en  (adm_wb_we),
          .wr_addr(adm_wb_idx),
          .wr_data(adm_wb_data[gran*PDC_GRAN_W+:PDC_GRAN_W]),
          .rd_en  (wbf_fwd_go && (wbf_head_gran == gran)),
          .rd_addr(wbf_head_idx),
          .rd_data(wbf_fwd_ram_rd_data[gran*PDC_GRAN_W+:PDC_GRAN_W])
      );
    end
  endgenerate

  assign wbf_rd_data = wbf_ram_rd_data[wbf_rd_gran_q*RAM_W+:PDC_GRAN_W];
  assign wbf_rd_strb = wbf_ram_rd_data[wbf_rd_gran_q*RAM_W+PDC_GRAN_W+:PDC_MASK_W];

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
  assign ch_fwd_data  = wbf_fwd_ram_rd_data[wbf_fwd_gran_q*PDC_GRAN_W+:PDC_GRAN_W];

endmodule
