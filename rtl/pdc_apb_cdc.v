`include "pdc_widths.vh"

// APB slave in pclk that passes one register access at a time to clk with a four-phase
// request and acknowledge. The request and its payload are reset by the controller reset
// brought into pclk, not by presetn, so an access that has crossed always finishes its
// handshake. The payload follows the APB bus while the crossing is idle and holds from the
// edge that raises the request, so the request flop alone decides whether an access starts.
// An APB reset alone only forgets that a response is owed, and the next access waits until
// the crossing is idle again.
module pdc_apb_cdc (
    input  wire                       pclk,
    input  wire                       presetn,
    input  wire                       clk,
    input  wire                       rst_n,

    // APB
    input  wire                       psel,
    input  wire                       penable,
    input  wire                       pwrite,
    input  wire [`PDC_APB_ADDR_W-1:0] paddr,
    input  wire [`PDC_APB_DATA_W-1:0] pwdata,
    output wire [`PDC_APB_DATA_W-1:0] prdata,
    output wire                       pready,
    output wire                       pslverr,

    // register access in clk
    output wire                       reg_req,
    output wire                       reg_write,
    output wire [`PDC_APB_ADDR_W-1:0] reg_addr,
    output wire [`PDC_APB_DATA_W-1:0] reg_wdata,
    input  wire                       reg_ack,
    input  wire [`PDC_APB_DATA_W-1:0] reg_rdata
);

  wire ctrl_rst_p_n;
  wire xfer_ack_p;
  wire xfer_req_c;

  reg                       xfer_req_p;
  reg                       xfer_write_p;
  reg [`PDC_APB_ADDR_W-1:0] xfer_addr_p;
  reg [`PDC_APB_DATA_W-1:0] xfer_wdata_p;

  reg                       apb_pending;
  reg                       apb_ready;
  reg                       apb_slverr;
  reg [`PDC_APB_DATA_W-1:0] apb_rdata;

  reg                       xfer_ack_c;
  reg                       xfer_busy_c;
  reg [`PDC_APB_DATA_W-1:0] xfer_rdata_c;

  // controller reset seen from pclk
  pdc_rst_sync u_ctrl_rst_sync (
      .clk      (pclk),
      .rst_n_in (rst_n),
      .rst_n_out(ctrl_rst_p_n)
  );

  pdc_sync_2ff #(
      .WIDTH(1)
  ) u_ack_sync (
      .clk  (pclk),
      .rst_n(ctrl_rst_p_n),
      .d    (xfer_ack_c),
      .q    (xfer_ack_p)
  );

  pdc_sync_2ff #(
      .WIDTH(1)
  ) u_req_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (xfer_req_p),
      .q    (xfer_req_c)
  );

  // Both sides up, as flops so that no reset net is used as data. The crossing flops do not
  // see presetn, so a start must wait for the APB side as well.
  reg ctrl_up_p;
  reg apb_up_p;

  always @(posedge pclk or negedge ctrl_rst_p_n) begin
    if (!ctrl_rst_p_n) begin
      ctrl_up_p <= 1'b0;
    end else begin
      ctrl_up_p <= 1'b1;
    end
  end

  always @(posedge pclk or negedge presetn) begin
    if (!presetn) begin
      apb_up_p <= 1'b0;
    end else begin
      apb_up_p <= 1'b1;
    end
  end

  // APB side
  wire apb_access = apb_up_p && psel && penable && !apb_ready;
  wire xfer_idle_p = !xfer_req_p && !xfer_ack_p;
  wire xfer_start = apb_access && !apb_pending && ctrl_up_p && xfer_idle_p;
  wire xfer_done_p = xfer_req_p && xfer_ack_p;

  // An access that finds the controller in reset, or loses its crossing to one, ends with an
  // error. The crossing drops its request only after the acknowledge, so a pending access with
  // no request left means the controller side was reset under it.
  wire apb_reset_error = apb_access && !apb_pending && !ctrl_up_p;
  wire apb_lost_error = apb_access && apb_pending && !xfer_req_p;

  always @(posedge pclk or negedge presetn) begin
    if (!presetn) begin
      apb_pending <= 1'b0;
      apb_ready   <= 1'b0;
      apb_slverr  <= 1'b0;
      apb_rdata   <= {`PDC_APB_DATA_W{1'b0}};
    end else begin
      apb_ready  <= 1'b0;
      apb_slverr <= 1'b0;

      // A controller reset that falls at the edge of a response can leave these flops split
      // between the answer and the wait. A pending flag outside an access phase is dropped,
      // so such a split never answers the access twice.
      if (xfer_start) begin
        apb_pending <= 1'b1;
      end else if (!apb_access) begin
        apb_pending <= 1'b0;
      end

      if (apb_pending && xfer_done_p) begin
        apb_pending <= 1'b0;
        apb_ready   <= 1'b1;
        apb_rdata   <= xfer_write_p ? {`PDC_APB_DATA_W{1'b0}} : xfer_rdata_c;
      end else if (apb_lost_error || apb_reset_error) begin
        apb_pending <= 1'b0;
        apb_ready   <= 1'b1;
        apb_slverr  <= 1'b1;
        apb_rdata   <= {`PDC_APB_DATA_W{1'b0}};
      end
    end
  end

  // crossing request
  always @(posedge pclk or negedge ctrl_rst_p_n) begin
    if (!ctrl_rst_p_n) begin
      xfer_req_p <= 1'b0;
    end else if (xfer_start) begin
      xfer_req_p <= 1'b1;
    end else if (xfer_done_p) begin
      xfer_req_p <= 1'b0;
    end
  end

  // The start sees presetn through flops that it clears asynchronously. When presetn falls at
  // the starting edge, each flop loaded by the start could keep or take the new access, so
  // the payload is loaded whenever the crossing is idle instead. It then holds the access
  // whether or not the request rises.
  always @(posedge pclk or negedge ctrl_rst_p_n) begin
    if (!ctrl_rst_p_n) begin
      xfer_write_p <= 1'b0;
      xfer_addr_p  <= {`PDC_APB_ADDR_W{1'b0}};
      xfer_wdata_p <= {`PDC_APB_DATA_W{1'b0}};
    end else if (xfer_idle_p) begin
      xfer_write_p <= pwrite;
      xfer_addr_p  <= paddr;
      xfer_wdata_p <= pwdata;
    end
  end

  // A controller reset can land between the acknowledge and PREADY. The register file has
  // then lost the access, so we turn the response into an error to match every other access
  // during that reset.
  assign prdata  = apb_rdata;
  assign pready  = apb_ready;
  assign pslverr = apb_ready && (apb_slverr || !ctrl_up_p);

  // controller side
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xfer_ack_c   <= 1'b0;
      xfer_busy_c  <= 1'b0;
      xfer_rdata_c <= {`PDC_APB_DATA_W{1'b0}};
    end else begin
      if (xfer_req_c && !xfer_ack_c && !xfer_busy_c) begin
        xfer_busy_c <= 1'b1;
      end

      if (reg_ack) begin
        xfer_busy_c  <= 1'b0;
        xfer_ack_c   <= 1'b1;
        xfer_rdata_c <= reg_rdata;
      end else if (!xfer_req_c && xfer_ack_c) begin
        xfer_ack_c <= 1'b0;
      end
    end
  end

  // The payload flops are in pclk but hold still from the edge that raises the request until
  // after the acknowledge falls, so clk samples them directly.
  assign reg_req   = xfer_req_c && !xfer_ack_c && !xfer_busy_c;
  assign reg_write = xfer_write_p;
  assign reg_addr  = xfer_addr_p;
  assign reg_wdata = xfer_wdata_p;

endmodule
