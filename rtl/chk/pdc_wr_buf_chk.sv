`include "pdc_widths.vh"

// Usage rules and invariants of pdc_wr_buf
module pdc_wr_buf_chk #(
  parameter int WRQ_DEPTH   = 32,
  parameter int FWD_DEPTH   = 8,
  parameter int WRQ_IDX_W   = 5,
  parameter int FWD_COUNT_W = 4,
  parameter int NUM_PORTS   = 4
) (
  input logic                              clk,
  input logic                              rst_n,
  input logic                              adm_wb_we,
  input logic [WRQ_IDX_W-1:0]              adm_wb_idx,
  input logic [`PDC_GMASK_W-1:0]           adm_wb_gmask,
  input logic                              adm_fwd_valid,
  input logic [WRQ_IDX_W-1:0]              adm_fwd_idx,
  input logic                              dfi_wb_rd_en,
  input logic [WRQ_IDX_W-1:0]              dfi_wb_rd_idx,
  input logic                              dfi_wb_rd_gran,
  input logic [NUM_PORTS-1:0]              ch_fwd_ready,
  input logic                              ch_fwd_valid,
  input logic [`PDC_PORT_W-1:0]            ch_fwd_port,
  input logic [`PDC_PORT_W-1:0]            adm_fwd_port,
  input logic [NUM_PORTS-1:0]              wbf_fwd_afull,
  input logic [WRQ_DEPTH-1:0]              wbf_free,
  input logic [WRQ_DEPTH-1:0]              wbf_live,
  input logic [WRQ_DEPTH*`PDC_GMASK_W-1:0] wbf_need,
  input logic [WRQ_DEPTH*`PDC_GMASK_W-1:0] wbf_fetched,
  input logic [NUM_PORTS*FWD_COUNT_W-1:0]  wbf_fwd_count,
  input logic                              wbf_fwd_go,
  input logic                              wbf_head_last,
  input logic [`PDC_PORT_W-1:0]            wbf_fwd_port,
  input logic [WRQ_IDX_W-1:0]              wbf_head_idx
);

  localparam int GMASK_W = `PDC_GMASK_W;

  // Reference bookkeeping kept apart from the design's own flags
  logic [WRQ_DEPTH-1:0] ref_written;
  logic [GMASK_W-1:0]   ref_need[WRQ_DEPTH];
  logic [GMASK_W-1:0]   ref_fetched[WRQ_DEPTH];
  int unsigned          ref_forwards[WRQ_DEPTH];
  logic [NUM_PORTS-1:0] ready_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_written <= '0;
      ready_q     <= '0;
      for (int i = 0; i < WRQ_DEPTH; i++) begin
        ref_need[i]     <= '0;
        ref_fetched[i]  <= '0;
        ref_forwards[i] <= 0;
      end
    end else begin
      ready_q <= ch_fwd_ready;
      for (int i = 0; i < WRQ_DEPTH; i++) begin
        if (wbf_free[i]) begin
          ref_written[i] <= 1'b0;
          ref_fetched[i] <= '0;
        end
        if (adm_wb_we && int'(adm_wb_idx) == i) begin
          ref_written[i] <= 1'b1;
          ref_need[i]    <= adm_wb_gmask;
        end
        if (dfi_wb_rd_en && int'(dfi_wb_rd_idx) == i) ref_fetched[i][dfi_wb_rd_gran] <= 1'b1;
        ref_forwards[i] <= ref_forwards[i]
                         + ((adm_fwd_valid && int'(adm_fwd_idx) == i) ? 1 : 0)
                         - ((wbf_fwd_go && wbf_head_last && int'(wbf_head_idx) == i) ? 1 : 0);
      end
    end
  end

  // admission
  a_write_free_entry: assert property (@(posedge clk) disable iff (!rst_n)
    adm_wb_we |-> !wbf_live[adm_wb_idx])
    else $error("write buffer entry %0d written while still in use", adm_wb_idx);

  // The first granule of a two-granule write may be fetched already, never the last.
  a_forward_unfetched: assert property (@(posedge clk) disable iff (!rst_n)
    adm_fwd_valid |-> wbf_live[adm_fwd_idx]
                   && ((wbf_need[adm_fwd_idx*GMASK_W+:GMASK_W]
                        & ~wbf_fetched[adm_fwd_idx*GMASK_W+:GMASK_W]) != '0))
    else $error("forward from entry %0d that is not live or fetched whole", adm_fwd_idx);

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    a_forward_fifo_room: assert property (@(posedge clk) disable iff (!rst_n)
      adm_fwd_valid && adm_fwd_port == p
        |-> (int'(wbf_fwd_count[p*FWD_COUNT_W +: FWD_COUNT_W]) < FWD_DEPTH)
            || (wbf_fwd_go && wbf_fwd_port == p))
      else $error("forward FIFO of port %0d overflows", p);

    // Three reads of the port can be past the admission pick when the flag rises.
    a_forward_stop: assert property (@(posedge clk) disable iff (!rst_n)
      wbf_fwd_afull[p] == (int'(wbf_fwd_count[p*FWD_COUNT_W +: FWD_COUNT_W]) + 3 >= FWD_DEPTH))
      else $error("forward stop of port %0d does not match its FIFO level", p);

    // A port that can take data is held up neither by another port's full skid buffer nor by
    // the fetch.
    a_forward_no_blocking: assert property (@(posedge clk) disable iff (!rst_n)
      ch_fwd_ready[p] && wbf_fwd_count[p*FWD_COUNT_W +: FWD_COUNT_W] != '0 |-> wbf_fwd_go)
      else $error("forward to ready port %0d waits", p);
  end

  // fetch
  a_fetch_live: assert property (@(posedge clk) disable iff (!rst_n)
    dfi_wb_rd_en |-> wbf_live[dfi_wb_rd_idx] && wbf_need[dfi_wb_rd_idx*GMASK_W+dfi_wb_rd_gran]
                  && !wbf_fetched[dfi_wb_rd_idx*GMASK_W+dfi_wb_rd_gran])
    else $error("fetch of granule %0d of entry %0d that is not live, not written or fetched twice",
                dfi_wb_rd_gran, dfi_wb_rd_idx);

  // free
  for (genvar e = 0; e < WRQ_DEPTH; e++) begin : g_entry
    a_free_after_use: assert property (@(posedge clk) disable iff (!rst_n)
      wbf_free[e] |-> ref_written[e]
                   && (ref_need[e] != '0)
                   && ((ref_need[e] & ~ref_fetched[e]) == '0)
                   && (ref_forwards[e] == 0))
      else $error("entry %0d freed before the fetch of every granule and every forward", e);

    a_free_once: assert property (@(posedge clk) disable iff (!rst_n)
      wbf_free[e] |=> !wbf_free[e])
      else $error("entry %0d freed twice", e);
  end

  // forward output
  a_forward_ready: assert property (@(posedge clk) disable iff (!rst_n)
    ch_fwd_valid |-> ready_q[ch_fwd_port])
    else $error("forward to port %0d without ready", ch_fwd_port);

endmodule

bind pdc_wr_buf pdc_wr_buf_chk #(
  .WRQ_DEPTH  (WRQ_DEPTH),
  .FWD_DEPTH  (FWD_DEPTH),
  .WRQ_IDX_W  (WRQ_IDX_W),
  .FWD_COUNT_W(FWD_COUNT_W),
  .NUM_PORTS  (NUM_PORTS)
) u_pdc_wr_buf_chk (
  .clk           (clk),
  .rst_n         (rst_n),
  .adm_wb_we     (adm_wb_we),
  .adm_wb_idx    (adm_wb_idx),
  .adm_wb_gmask  (adm_wb_gmask),
  .adm_fwd_valid (adm_fwd_valid),
  .adm_fwd_idx   (adm_fwd_idx),
  .dfi_wb_rd_en  (dfi_wb_rd_en),
  .dfi_wb_rd_idx (dfi_wb_rd_idx),
  .dfi_wb_rd_gran(dfi_wb_rd_gran),
  .ch_fwd_ready  (ch_fwd_ready),
  .ch_fwd_valid  (ch_fwd_valid),
  .ch_fwd_port   (ch_fwd_port),
  .adm_fwd_port  (adm_fwd_tag[TAG_W-1:PDC_SLOT_W]),
  .wbf_fwd_afull (wbf_fwd_afull),
  .wbf_free      (wbf_free),
  .wbf_live      (wbf_live),
  .wbf_need      (wbf_need),
  .wbf_fetched   (wbf_fetched),
  .wbf_fwd_count (wbf_fwd_count),
  .wbf_fwd_go    (wbf_fwd_go),
  .wbf_head_last (wbf_head_last),
  .wbf_fwd_port  (wbf_fwd_port),
  .wbf_head_idx  (wbf_head_idx)
);
