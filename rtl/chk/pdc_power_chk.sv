`include "pdc_widths.vh"

// Command, clock stop and low-power handshake rules of pdc_power
module pdc_power_chk (
  input logic                        clk,
  input logic                        rst_n,
  input logic                        dram_reset_n,
  input logic [`PDC_TV_W-1:0]        tim,
  input logic                        sch_cmd_valid_ph0,
  input logic [`PDC_OP_W-1:0]        sch_cmd_op_ph0,
  input logic                        sch_cmd_valid_ph1,
  input logic [`PDC_OP_W-1:0]        sch_cmd_op_ph1,
  input logic [`PDC_ROW_W-1:0]       pwr_cmd_arg,
  input logic                        arb_pwr_gnt,
  input logic                        pwr_cmd_valid,
  input logic [`PDC_OP_W-1:0]        pwr_cmd_op,
  input logic                        pwr_cmd_ready,
  input logic                        gseq_own,
  input logic [`PDC_PWR_STATE_W-1:0] ch_pwr_state,
  input logic                        dfi_lp_req,
  input logic                        dfi_lp_ack,
  input logic                        dfi_dram_clk_disable,
  input logic [3:0]                  pwr_state,
  input logic [1:0]                  pwr_dev,
  input logic                        pwr_clk_stopped
);

  `include "pdc_regmap.vh"

  localparam logic [4:0] OP_SRX = 5'd16;
  localparam logic [4:0] OP_PDE = 5'd17;
  localparam logic [4:0] OP_PDX = 5'd18;
  localparam logic [4:0] OP_DSE = 5'd19;
  localparam logic [3:0] PWR_RESIDENT = 4'd5;
  localparam logic [3:0] PWR_BLOCKED = 4'd13;
  localparam logic [1:0] DEV_PD = 2'd1;
  localparam logic [1:0] DEV_SR = 2'd2;

  // commands
  a_cmd_granted: assert property (@(posedge clk) disable iff (!rst_n)
    pwr_cmd_valid |-> arb_pwr_gnt)
    else $error("power command without the channel");

  a_cmd_held: assert property (@(posedge clk) disable iff (!rst_n)
    pwr_cmd_valid && !pwr_cmd_ready |=> pwr_cmd_valid && $stable(pwr_cmd_op))
    else $error("power command withdrawn before it was issued");

  a_no_exit_under_reset: assert property (@(posedge clk) disable iff (!rst_n)
    pwr_cmd_valid && (pwr_cmd_op inside {OP_SRX, OP_PDX}) |-> dram_reset_n)
    else $error("exit command to a device under the reset pin");

  a_cmd_clock_running: assert property (@(posedge clk) disable iff (!rst_n)
    pwr_cmd_valid |-> !dfi_dram_clk_disable)
    else $error("power command with the device clock stopped");

  a_exit_after_clock: assert property (@(posedge clk) disable iff (!rst_n)
    pwr_cmd_valid && (pwr_cmd_op inside {OP_SRX, OP_PDX})
      |-> !$past(dfi_dram_clk_disable, 1) && !$past(dfi_dram_clk_disable, 2))
    else $error("PDX or SRX less than 2 cycles after the clock restart");

  // PDX and DSE may be offered before the stay ends, but only from their own state
  a_pdx_from_power_down: assert property (@(posedge clk) disable iff (!rst_n)
    pwr_cmd_valid && (pwr_cmd_op == OP_PDX) |-> (pwr_dev == DEV_PD) && !pwr_clk_stopped)
    else $error("PDX offered outside power-down or with the clock stopped");

  a_dse_from_self_refresh: assert property (@(posedge clk) disable iff (!rst_n)
    pwr_cmd_valid && (pwr_cmd_op == OP_DSE) |-> (pwr_dev == DEV_SR) && !pwr_clk_stopped)
    else $error("DSE offered outside self-refresh or with the clock stopped");

  // A PDE marked for the issue stage whose PDX is taken in the next cycle has that PDX, in that
  // cycle or the one after, at exactly PDE + TCKE (clocks count 2 * cycle + phase).
  localparam int PDE_ARG_FOLLOW = 11;

  logic [31:0] cycle_count;
  logic        pde_sent;
  logic        pdx_sent;
  logic [32:0] pde_clock;
  logic [32:0] pdx_clock;
  logic        pde_sent_q;
  logic        pde_marked_q;
  logic [32:0] pde_clock_q;
  logic        follow_taken;
  logic [32:0] follow_clock;

  assign pde_sent     = (sch_cmd_valid_ph0 && (sch_cmd_op_ph0 == OP_PDE))
                     || (sch_cmd_valid_ph1 && (sch_cmd_op_ph1 == OP_PDE));
  assign pdx_sent     = (sch_cmd_valid_ph0 && (sch_cmd_op_ph0 == OP_PDX))
                     || (sch_cmd_valid_ph1 && (sch_cmd_op_ph1 == OP_PDX));
  assign pde_clock    = {cycle_count, 1'b0} + 33'(!(sch_cmd_valid_ph0 && (sch_cmd_op_ph0 == OP_PDE)));
  assign pdx_clock    = {cycle_count, 1'b0} + 33'(!(sch_cmd_valid_ph0 && (sch_cmd_op_ph0 == OP_PDX)));
  assign follow_taken = pde_sent_q && pde_marked_q && pwr_cmd_ready;
  assign follow_clock = pde_clock_q + 33'(tim[PDC_TV_TCKE_MSB:PDC_TV_TCKE_LSB]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_count  <= '0;
      pde_sent_q   <= 1'b0;
      pde_marked_q <= 1'b0;
      pde_clock_q  <= '0;
    end else begin
      cycle_count  <= cycle_count + 32'd1;
      pde_sent_q   <= pde_sent;
      pde_marked_q <= pwr_cmd_arg[PDE_ARG_FOLLOW];
      pde_clock_q  <= pde_clock;
    end
  end

  a_follow_now: assert property (@(posedge clk) disable iff (!rst_n)
    follow_taken && pdx_sent |-> (pdx_clock == follow_clock))
    else $error("PDX that follows its PDE at nCK %0d, expected %0d", pdx_clock, follow_clock);

  a_follow_next: assert property (@(posedge clk) disable iff (!rst_n)
    follow_taken && !pdx_sent |=> pdx_sent && (pdx_clock == $past(follow_clock)))
    else $error("PDX that follows its PDE missing or not at PDE + TCKE");

  // low-power handshake
  a_lp_release_after_ack: assert property (@(posedge clk) disable iff (!rst_n)
    $fell(dfi_lp_req) && (pwr_state != PWR_BLOCKED) |-> $past(dfi_lp_ack))
    else $error("lp request dropped before the PHY acknowledged it");

  a_lp_raise_after_release: assert property (@(posedge clk) disable iff (!rst_n)
    $rose(dfi_lp_req) |-> $past(!dfi_lp_ack))
    else $error("lp request raised while the previous acknowledge is still high");

  // A PHY_TIMEOUT abort is the one place where lp_req falls without an acknowledge.
  a_blocked_sticky: assert property (@(posedge clk) disable iff (!rst_n)
    pwr_state == PWR_BLOCKED |=> pwr_state == PWR_BLOCKED)
    else $error("power manager left the blocked state without a reset");

  a_blocked_quiet: assert property (@(posedge clk) disable iff (!rst_n)
    pwr_state == PWR_BLOCKED |-> !pwr_cmd_valid && !dfi_lp_req)
    else $error("command or lp request after a PHY timeout");

  // states
  a_state_range: assert property (@(posedge clk) disable iff (!rst_n)
    ch_pwr_state <= 4'd4)
    else $error("power state %0d out of range", ch_pwr_state);

  a_deep_from_sr: assert property (@(posedge clk) disable iff (!rst_n)
    $rose(ch_pwr_state == 4'd4) |-> $past(ch_pwr_state == 4'd2))
    else $error("deep sleep entered from a state other than self-refresh");

  a_handover_in_sr: assert property (@(posedge clk) disable iff (!rst_n)
    gseq_own && (pwr_state == PWR_RESIDENT) |-> (pwr_dev == DEV_SR) && !pwr_clk_stopped)
    else $error("global sequence took over a low-power state other than self-refresh");

endmodule

bind pdc_power pdc_power_chk u_pdc_power_chk (
  .clk                 (clk),
  .rst_n               (rst_n),
  .dram_reset_n        (dram_reset_n),
  .tim                 (tim),
  .sch_cmd_valid_ph0   (sch_cmd_valid_ph0),
  .sch_cmd_op_ph0      (sch_cmd_op_ph0),
  .sch_cmd_valid_ph1   (sch_cmd_valid_ph1),
  .sch_cmd_op_ph1      (sch_cmd_op_ph1),
  .pwr_cmd_arg         (pwr_cmd_arg),
  .arb_pwr_gnt         (arb_pwr_gnt),
  .pwr_cmd_valid       (pwr_cmd_valid),
  .pwr_cmd_op          (pwr_cmd_op),
  .pwr_cmd_ready       (pwr_cmd_ready),
  .gseq_own            (gseq_own),
  .ch_pwr_state        (ch_pwr_state),
  .dfi_lp_req          (dfi_lp_req),
  .dfi_lp_ack          (dfi_lp_ack),
  .dfi_dram_clk_disable(dfi_dram_clk_disable),
  .pwr_state           (pwr_state),
  .pwr_dev             (pwr_dev),
  .pwr_clk_stopped     (pwr_clk_stopped)
);
