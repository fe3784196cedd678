`include "pdc_widths.vh"

// Channel ownership. The channel belongs to traffic until one sequence is granted: a PHY
// update, a power transition, periodic maintenance, or the global sequence that owns both
// channels. A granted sequence keeps the channel until it drops its request, and its commands
// reach the scheduler through the sequencer port. New per-channel grants wait while a global
// request is pending and while the refresh debt leaves no room for a sequence. A global request
// that finds no room closes the banks early so refresh can catch up, and refresh then stops at
// the room the sequence needs. A channel request that finds no room makes refresh urgent.
module pdc_chan_arb (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire [`PDC_TV_W-1:0]   tim,
    input  wire                   ch_init_done,
    input  wire                   ref_seq_ok,
    input  wire                   ref_list_room,
    output reg                    arb_ref_hurry,
    input  wire                   dfi_inflight,
    input  wire                   sch_pipe_busy,
    input  wire                   sch_refab,

    // PHY update
    input  wire                   dfi_upd_req,
    output wire                   arb_upd_gnt,

    // power manager
    input  wire                   pwr_req,
    output wire                   arb_pwr_gnt,
    input  wire                   pwr_cmd_valid,
    input  wire [`PDC_OP_W-1:0]   pwr_cmd_op,
    input  wire [`PDC_ROW_W-1:0]  pwr_cmd_arg,
    output wire                   pwr_cmd_ready,
    input  wire                   pwr_awake,
    input  wire                   pwr_sr_ready,

    // periodic maintenance
    input  wire                   pseq_req,
    output wire                   pseq_gnt,
    input  wire                   pseq_cmd_valid,
    input  wire [`PDC_OP_W-1:0]   pseq_cmd_op,
    input  wire [`PDC_BANK_W-1:0] pseq_cmd_bank,
    input  wire [`PDC_ROW_W-1:0]  pseq_cmd_arg,
    output wire                   pseq_cmd_ready,

    // global sequence
    input  wire                   gseq_req,
    input  wire                   gseq_freq,
    output wire                   arb_gfree,
    input  wire                   gseq_own,
    input  wire                   gseq_cmd_valid,
    input  wire [`PDC_OP_W-1:0]   gseq_cmd_op,
    input  wire [`PDC_BANK_W-1:0] gseq_cmd_bank,
    input  wire [`PDC_ROW_W-1:0]  gseq_cmd_arg,
    output wire                   gseq_cmd_ready,
    input  wire                   gseq_stop,
    input  wire                   gseq_clk_chg,
    output wire                   ch_drained,

    // scheduler sequencer port
    output wire                   seq_cmd_valid,
    output wire [`PDC_OP_W-1:0]   seq_cmd_op,
    output wire [`PDC_BANK_W-1:0] seq_cmd_bank,
    output wire [`PDC_ROW_W-1:0]  seq_cmd_arg,
    output wire                   seq_cmd_ap,
    output wire [`PDC_TAG_W-1:0]  seq_cmd_tag,
    input  wire                   seq_cmd_ready,
    output wire                   own_traffic,
    output wire                   own_refresh
);

`include "pdc_params.vh"
`include "pdc_dfi.vh"
`include "pdc_regmap.vh"

  localparam [2:0] OWN_TRAFFIC = 3'd0;
  localparam [2:0] OWN_UPDATE  = 3'd1;
  localparam [2:0] OWN_POWER   = 3'd2;
  localparam [2:0] OWN_MAINT   = 3'd3;
  localparam [2:0] OWN_GLOBAL  = 3'd4;
  localparam [2:0] OWN_CLOSE   = 3'd5;

  // MRR results of any sequencer come back tagged as sequencer data
  localparam [PDC_TAG_W-1:0] SEQ_TAG = {1'b1, {(PDC_TAG_W-1){1'b0}}};

  reg  [2:0]                    arb_owner;
  reg  [2:0]                    arb_owner_next;
  reg                           arb_gfree_q;
  reg                           arb_closed;

  reg                           arb_cmd_valid;
  reg  [PDC_OP_W-1:0]           arb_cmd_op;
  reg  [PDC_BANK_W-1:0]         arb_cmd_bank;
  reg  [PDC_ROW_W-1:0]          arb_cmd_arg;

  reg                           arb_xsr_ok;
  reg                           arb_exit_ok;

  wire                          arb_may_grant;
  wire                          arb_need_close;
  wire                          arb_close_sent;
  wire                          arb_gfree_next;
  wire                          arb_srx_sent;
  wire                          arb_dsx_sent;
  wire [15:0]                   arb_txsr;
  wire [15:0]                   arb_txdsm;
  wire [15:0]                   arb_trfcab;
  wire [7:0]                    arb_tsr;
  wire [7:0]                    arb_tmrd;
  wire [7:0]                    arb_tshort;
  wire                          arb_sre_sent;
  wire                          arb_mrw_sent;
  wire                          arb_short_sent;
  wire                          arb_srx_met;
  wire                          arb_dsx_met;
  wire                          arb_refab_met;
  wire                          arb_sre_met;
  wire                          arb_mrw_met;
  wire                          arb_short_met;

  // owner
  assign arb_may_grant = ch_init_done && ref_seq_ok && !gseq_req;

  // MR4 reads
  // An MRR of MR4 is granted without refresh room. It holds the channel only for the read and
  // its data, while a wait for room can take thousands of cycles where REFpb cannot follow the
  // rate, and refresh keeps counting at the old code until the read.
  wire arb_mr4_read = pseq_req && ch_init_done && !gseq_req && (pseq_cmd_op == PDC_OP_MRR)
                   && (pseq_cmd_arg[PDC_CL_MA_MSB:PDC_CL_MA_LSB] == PDC_MR_REFRESH_RATE);

  // A non-urgent REFpb waits for its bank to close, and with traffic stopped for the global
  // sequence nothing closes it. We send the sequence's PREAB as soon as the channel is drained,
  // once per request, so the debt falls at the REFpb rate instead of one per tREFIpb.
  // arb_gfree is registered, so the global owner can take the channel in the cycle after the
  // room runs out. No close starts while it is shown, or the PREAB would reach the device
  // under the owner's ctrlupd or init handshake.
  assign arb_need_close = gseq_req && !gseq_own && !arb_closed && !ref_seq_ok && ch_init_done
                       && pwr_awake && ch_drained && !arb_gfree_q;

  // A channel request waiting for room hurries refresh until the debt leaves it. A single
  // PREAB as for a global request would not help, because traffic goes on and reopens banks.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_ref_hurry <= 1'b0;
    end else begin
      arb_ref_hurry <= (arb_owner == OWN_TRAFFIC) && ch_init_done && !ref_seq_ok
                    && (dfi_upd_req || (pseq_req && !arb_mr4_read)
                        || (pwr_req && arb_xsr_ok));
    end
  end

  always @(*) begin
    arb_owner_next = arb_owner;
    case (arb_owner)
      OWN_TRAFFIC: begin
        if (gseq_own) begin
          arb_owner_next = OWN_GLOBAL;
        end else if (arb_need_close) begin
          arb_owner_next = OWN_CLOSE;
        end else if (arb_may_grant && dfi_upd_req) begin
          arb_owner_next = OWN_UPDATE;
        end else if ((arb_may_grant && pseq_req) || arb_mr4_read) begin
          arb_owner_next = OWN_MAINT;
        end else if (arb_may_grant && pwr_req && arb_xsr_ok) begin
          arb_owner_next = OWN_POWER;
        end
      end
      OWN_UPDATE: begin
        if (!dfi_upd_req) begin
          arb_owner_next = OWN_TRAFFIC;
        end
      end
      OWN_MAINT: begin
        if (!pseq_req) begin
          arb_owner_next = OWN_TRAFFIC;
        end
      end
      OWN_CLOSE: begin
        if (arb_close_sent) begin
          arb_owner_next = OWN_TRAFFIC;
        end
      end
      // The power manager hands a self-refresh over to a frequency change, which exits it.
      OWN_POWER: begin
        if (gseq_own) begin
          arb_owner_next = OWN_GLOBAL;
        end else if (!pwr_req) begin
          arb_owner_next = OWN_TRAFFIC;
        end
      end
      default: begin
        if (!gseq_own) begin
          arb_owner_next = OWN_TRAFFIC;
        end
      end
    endcase
  end

  // An awake channel is handed over only with room in the refresh debt, because the global
  // sequence sends no REFAB of its own. In self-refresh the debt does not grow.
  assign arb_gfree_next = ((arb_owner_next == OWN_TRAFFIC) && pwr_awake && ref_seq_ok)
                       || ((arb_owner_next == OWN_POWER) && pwr_sr_ready && gseq_freq);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_owner   <= OWN_TRAFFIC;
      arb_gfree_q <= 1'b0;
      arb_closed  <= 1'b0;
    end else begin
      arb_owner   <= arb_owner_next;
      arb_gfree_q <= arb_gfree_next;
      arb_closed  <= gseq_req && (arb_closed || arb_close_sent);
    end
  end

  assign arb_gfree      = arb_gfree_q;
  assign arb_upd_gnt    = (arb_owner == OWN_UPDATE);
  assign arb_pwr_gnt    = (arb_owner == OWN_POWER);
  assign pseq_gnt       = (arb_owner == OWN_MAINT);
  assign arb_close_sent = seq_cmd_ready && (arb_owner == OWN_CLOSE);

  // Traffic and refresh wait for the exit spacing below as well. The timing engine counts TXSR
  // with the set in force at the SRX, so a TIMING_LOAD that lands inside that window and
  // lengthens TXSR would otherwise let the first access out early.
  assign own_traffic    = (arb_owner == OWN_TRAFFIC) && ch_init_done && !gseq_stop && arb_xsr_ok;

  // Refresh stops while the channel is ready for a pending global sequence, because catching
  // up further only delays the handover. It resumes if the debt outgrows the room again.
  assign own_refresh    = (arb_owner == OWN_TRAFFIC) && ch_init_done && !(gseq_req && arb_gfree_q)
                       && arb_xsr_ok;
  assign ch_drained     = !dfi_inflight && !sch_pipe_busy;

  // Exit spacing across a timing load. The timing engine times TXSR with the set that was
  // active at the SRX, so a switch that loads a set with a longer TXSR soon after an SRX would
  // send its own SRX too early. We hold every sequencer command until the TXSR of the set in
  // force has passed since the last SRX. The command is picked at the earliest in the cycle it
  // is shown and placed a cycle later, hence 2 * age + 1 nCK. A power entry is granted only
  // after this spacing too, so the power manager decides on the queues as they are when its
  // PREAB can go out, rather than sending a PREAB it then aborts. TXDSM after a DSX is kept
  // the same way, for a switch that takes over a channel just out of deep sleep.
  assign arb_srx_sent = seq_cmd_ready && (arb_cmd_op == PDC_OP_SRX);
  assign arb_dsx_sent = seq_cmd_ready && (arb_cmd_op == PDC_OP_DSX);
  assign arb_txsr     = tim[PDC_TV_TXSR_MSB:PDC_TV_TXSR_LSB];
  assign arb_txdsm    = tim[PDC_TV_TXDSM_MSB:PDC_TV_TXDSM_LSB];

  // A spacing that has passed at the old clock is met for good. On gseq_clk_chg, while tim is
  // still the old set, we saturate every age that meets it, so only a spacing still running
  // across the clock change holds the SRX at the new set's value.
  pdc_sat_count #(
    .WIDTH(16)
  ) u_srx_age (
    .clk    (clk),
    .rst_n  (rst_n),
    .start  (arb_srx_sent),
    .clk_chg(gseq_clk_chg),
    .limit  (arb_txsr),
    .met    (arb_srx_met)
  );

  pdc_sat_count #(
    .WIDTH(16)
  ) u_dsx_age (
    .clk    (clk),
    .rst_n  (rst_n),
    .start  (arb_dsx_sent),
    .clk_chg(gseq_clk_chg),
    .limit  (arb_txdsm),
    .met    (arb_dsx_met)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_xsr_ok <= 1'b1;
    end else begin
      arb_xsr_ok <= !arb_srx_sent && !arb_dsx_sent && arb_srx_met && arb_dsx_met;
    end
  end

  // A DSE is held by the TXDSM age only when TXDSM has grown since the DSX. Otherwise the timing
  // engine's own count is exact, while the age rule, which does not know the DSX phase, would
  // put the DSE 2 to 4 nCK late and never in the phase-1 clock after a DSX in phase 0.
  reg  [15:0]                   arb_dsx_txdsm;
  reg                           arb_dse_ok;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_dsx_txdsm <= 16'd0;
      arb_dse_ok    <= 1'b1;
    end else begin
      if (arb_dsx_sent) begin
        arb_dsx_txdsm <= arb_txdsm;
      end
      arb_dse_ok <= !arb_srx_sent && !arb_dsx_sent && arb_srx_met
                 && ((arb_txdsm <= arb_dsx_txdsm) || arb_dsx_met);
    end
  end

  // SRX after a switch
  // The timing engine keeps each spacing at the value of the set that was active at its first
  // command, which the SRE of a switch has already waited for. The final SRX also has to meet
  // the new set's value of every spacing that blocks any command, so we count the cycles since
  // the last command that starts each of them and hold an SRX until the set in force is met.
  // The short ones (TMRR, TMPC, TZQLAT, TXP) share one count against the largest of them.
  // These ages are saturated at gseq_clk_chg in the same way as the TXSR and TXDSM ones.
  // Only the SRX of a switch is held. A list or power exit SRX has the set of its SRE, so the
  // timing engine's count is exact and places it at its first legal clock, phase 1 included,
  // where the age rule would put it 2 to 4 nCK later.
  assign arb_sre_sent   = seq_cmd_ready && (arb_cmd_op == PDC_OP_SRE);
  assign arb_mrw_sent   = seq_cmd_ready && (arb_cmd_op == PDC_OP_MRW1);
  assign arb_short_sent = seq_cmd_ready && ((arb_cmd_op == PDC_OP_MRR) || (arb_cmd_op == PDC_OP_MPC)
                                        || (arb_cmd_op == PDC_OP_PDX));
  assign arb_trfcab     = tim[PDC_TV_TRFCAB_MSB:PDC_TV_TRFCAB_LSB];
  assign arb_tsr        = tim[PDC_TV_TSR_MSB:PDC_TV_TSR_LSB];
  assign arb_tmrd       = tim[PDC_TV_TMRD_MSB:PDC_TV_TMRD_LSB];
  assign arb_tshort     = max_byte(max_byte(tim[PDC_TV_TMRR_MSB:PDC_TV_TMRR_LSB],
                                            tim[PDC_TV_TMPC_MSB:PDC_TV_TMPC_LSB]),
                                   max_byte(tim[PDC_TV_TZQLAT_MSB:PDC_TV_TZQLAT_LSB],
                                            tim[PDC_TV_TXP_MSB:PDC_TV_TXP_LSB]));

  function automatic [7:0] max_byte;
    input [7:0] a;
    input [7:0] b;
    begin
      max_byte = (a > b) ? a : b;
    end
  endfunction

  // A REFAB is taken from the scheduler's outputs, whichever source sent it. They are the
  // issue stage, like seq_cmd_ready, so its count runs the same way.
  pdc_sat_count #(
    .WIDTH(16)
  ) u_refab_age (
    .clk    (clk),
    .rst_n  (rst_n),
    .start  (sch_refab),
    .clk_chg(gseq_clk_chg),
    .limit  (arb_trfcab),
    .met    (arb_refab_met)
  );

  pdc_sat_count #(
    .WIDTH(8)
  ) u_sre_age (
    .clk    (clk),
    .rst_n  (rst_n),
    .start  (arb_sre_sent),
    .clk_chg(gseq_clk_chg),
    .limit  (arb_tsr),
    .met    (arb_sre_met)
  );

  pdc_sat_count #(
    .WIDTH(8)
  ) u_mrw_age (
    .clk    (clk),
    .rst_n  (rst_n),
    .start  (arb_mrw_sent),
    .clk_chg(gseq_clk_chg),
    .limit  (arb_tmrd),
    .met    (arb_mrw_met)
  );

  pdc_sat_count #(
    .WIDTH(8)
  ) u_short_age (
    .clk    (clk),
    .rst_n  (rst_n),
    .start  (arb_short_sent),
    .clk_chg(gseq_clk_chg),
    .limit  (arb_tshort),
    .met    (arb_short_met)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_exit_ok <= 1'b1;
    end else begin
      arb_exit_ok <= !sch_refab && !arb_sre_sent && !arb_mrw_sent && !arb_short_sent
                  && arb_refab_met && arb_sre_met && arb_mrw_met && arb_short_met;
    end
  end

  // A PDE may ask the issue stage to send its PDX in the next two cycles, without a pick. The
  // issue stage takes that PDX off the port in the cycle after the PDE, so it is shown then
  // whatever the exit spacings say, as the PDE before it has passed them.
  localparam integer PDE_ARG_FOLLOW = 11;

  reg  arb_follow_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_follow_q <= 1'b0;
    end else begin
      arb_follow_q <= seq_cmd_ready && (arb_cmd_op == PDC_OP_PDE) && arb_cmd_arg[PDE_ARG_FOLLOW];
    end
  end

  wire arb_switch = (arb_owner == OWN_GLOBAL) && gseq_freq;

  // sequencer port mux
  always @(*) begin
    arb_cmd_valid = 1'b0;
    arb_cmd_op    = PDC_OP_NOP;
    arb_cmd_bank  = {PDC_BANK_W{1'b0}};
    arb_cmd_arg   = {PDC_ROW_W{1'b0}};
    case (arb_owner)
      OWN_POWER: begin
        arb_cmd_valid = pwr_cmd_valid;
        arb_cmd_op    = pwr_cmd_op;
        arb_cmd_arg   = pwr_cmd_arg;
      end
      OWN_MAINT: begin
        arb_cmd_valid = pseq_cmd_valid;
        arb_cmd_op    = pseq_cmd_op;
        arb_cmd_bank  = pseq_cmd_bank;
        arb_cmd_arg   = pseq_cmd_arg;
      end
      OWN_CLOSE: begin
        arb_cmd_valid = 1'b1;
        arb_cmd_op    = PDC_OP_PREAB;
      end
      OWN_GLOBAL: begin
        // a list REFab waits for refresh room
        arb_cmd_valid = gseq_cmd_valid && ((gseq_cmd_op != PDC_OP_REFAB) || ref_list_room);
        arb_cmd_op    = gseq_cmd_op;
        arb_cmd_bank  = gseq_cmd_bank;
        arb_cmd_arg   = gseq_cmd_arg;
      end
      default: begin
        arb_cmd_valid = 1'b0;
      end
    endcase
  end

  assign seq_cmd_valid  = arb_cmd_valid
                       && (arb_follow_q || ((arb_cmd_op == PDC_OP_DSE) ? arb_dse_ok : arb_xsr_ok))
                       && ((arb_cmd_op != PDC_OP_SRX) || arb_exit_ok || !arb_switch);
  assign seq_cmd_op     = arb_cmd_op;
  assign seq_cmd_bank   = arb_cmd_bank;
  assign seq_cmd_arg    = arb_cmd_arg;
  assign seq_cmd_ap     = 1'b0;
  assign seq_cmd_tag    = SEQ_TAG;

  assign pwr_cmd_ready  = seq_cmd_ready && (arb_owner == OWN_POWER);
  assign pseq_cmd_ready = seq_cmd_ready && (arb_owner == OWN_MAINT);
  assign gseq_cmd_ready = seq_cmd_ready && (arb_owner == OWN_GLOBAL);

endmodule
