`include "pdc_widths.vh"

// Set-point switch of both channels as one global sequence. We stop traffic, take both
// channels once they are drained and free, put each device in self-refresh unless the power
// manager already did, let pdc_maint run the target's MR list, do the PHY frequency handshake,
// load the target timing bank and exit self-refresh. The channel arbiter and timing engine keep
// TXSR and put CAS ahead of the first column command, so traffic resumes as soon as we let go.
module pdc_freq_chg (
    input  wire                                    clk,
    input  wire                                    rst_n,
    input  wire [`PDC_CFG_W-1:0]                   cfg,

    // request from CTRL
    input  wire                                    freq_req,
    input  wire [`PDC_FREQ_W-1:0]                  freq_target,
    input  wire                                    maint_busy,
    input  wire [`PDC_NUM_CH-1:0]                  ch_init_done,
    output wire                                    fc_active,

    // global sequence, channel c in bit c
    output wire [`PDC_NUM_CH-1:0]                  gseq_req,
    output wire [`PDC_NUM_CH-1:0]                  gseq_freq,
    output wire [`PDC_NUM_CH-1:0]                  gseq_stop,
    output wire [`PDC_NUM_CH-1:0]                  gseq_clk_chg,
    output wire [`PDC_NUM_CH-1:0]                  gseq_own,
    input  wire [`PDC_NUM_CH-1:0]                  arb_gfree,
    input  wire [`PDC_NUM_CH-1:0]                  ch_drained,
    input  wire [`PDC_NUM_CH*`PDC_PWR_STATE_W-1:0] ch_pwr_state,
    output wire [`PDC_NUM_CH-1:0]                  gseq_cmd_valid,
    output wire [`PDC_NUM_CH*`PDC_OP_W-1:0]        gseq_cmd_op,
    output wire [`PDC_NUM_CH*`PDC_BANK_W-1:0]      gseq_cmd_bank,
    output wire [`PDC_NUM_CH*`PDC_ROW_W-1:0]       gseq_cmd_arg,
    input  wire [`PDC_NUM_CH-1:0]                  gseq_cmd_ready,

    // MR list run by pdc_maint
    output wire                                    list_start,
    output wire [`PDC_FREQ_W-1:0]                  list_sel,
    input  wire                                    list_done,
    input  wire                                    list_err,

    // PHY frequency handshake
    output wire [`PDC_NUM_CH-1:0]                  dfi_init_start,
    output wire [`PDC_FREQ_W-1:0]                  dfi_frequency,
    input  wire [`PDC_NUM_CH-1:0]                  dfi_init_complete,
    input  wire [`PDC_NUM_CH-1:0]                  dfi_reset_n,

    // active timing load
    output wire                                    tim_load,
    output wire [`PDC_FREQ_W-1:0]                  tim_bank,

    // status and events
    output wire [`PDC_FREQ_W-1:0]                  cur_setpoint,
    output wire                                    freq_busy,
    output wire                                    ch_blocked,
    output wire                                    ev_freq_done,
    output wire                                    ev_freq_err,
    output wire                                    ev_phy_timeout
);

  `include "pdc_params.vh"
  `include "pdc_regmap.vh"
  `include "pdc_dfi.vh"

  localparam [3:0] FC_IDLE = 4'd0;
  localparam [3:0] FC_REQ = 4'd1;
  localparam [3:0] FC_PREAB = 4'd2;
  localparam [3:0] FC_SRE = 4'd3;
  localparam [3:0] FC_LIST = 4'd4;
  localparam [3:0] FC_PHY = 4'd5;
  localparam [3:0] FC_LOAD = 4'd6;
  localparam [3:0] FC_SRX = 4'd7;
  localparam [3:0] FC_DONE = 4'd8;
  localparam [3:0] FC_BLOCKED = 4'd9;

  localparam integer NUM_CH = PDC_NUM_CH;
  localparam integer FREQ_W = `PDC_FREQ_W;
  localparam integer STATE_W = `PDC_PWR_STATE_W;
  localparam [FREQ_W-1:0] SETPOINT_NONE = {FREQ_W{1'b1}};

  wire [23:0]         fc_phy_limit =
      cfg[PDC_CFG_PHY_TIMEOUT_CYCLES_MSB:PDC_CFG_PHY_TIMEOUT_CYCLES_LSB];

  reg  [3:0]          fc_state;
  reg                 fc_pending;
  reg  [FREQ_W-1:0]   fc_target;
  reg  [FREQ_W-1:0]   fc_current;
  reg                 fc_req;
  reg                 fc_own;
  reg  [NUM_CH-1:0]   fc_awake;
  reg  [NUM_CH-1:0]   fc_reset_seen;
  reg  [NUM_CH-1:0]   fc_cmd_valid;
  reg  [PDC_OP_W-1:0] fc_cmd_op;
  reg                 fc_list_start;
  reg  [NUM_CH-1:0]   fc_init_start;
  reg  [NUM_CH-1:0]   fc_clk_chg;
  reg  [NUM_CH-1:0]   fc_init_seen_low;
  reg  [NUM_CH-1:0]   fc_init_done;
  reg  [23:0]         fc_count;
  reg                 fc_tim_load;
  reg                 fc_blocked;
  reg                 fc_done_q;
  reg                 fc_err_q;
  reg                 fc_timeout_q;

  wire                fc_cmd_idle = ((fc_cmd_valid & ~gseq_cmd_ready) == {NUM_CH{1'b0}});
  wire [NUM_CH-1:0]   fc_init_done_next = fc_init_done
                                        | (fc_init_start & fc_init_seen_low & dfi_init_complete);
  wire                fc_timed_out = (fc_phy_limit != 24'd0) && (fc_count >= fc_phy_limit);

  // request check
  wire                fc_accept = (freq_target != SETPOINT_NONE)
                               && !fc_pending
                               && (fc_state == FC_IDLE)
                               && !maint_busy
                               && (&ch_init_done);

  // A channel that is already in self-refresh skips PREAB and SRE. Its SRX still passes the
  // timing engine, which holds it until TSR has elapsed since the entry.
  function awake;
    input [STATE_W-1:0] state;
    begin
      awake = (state != PDC_PWR_SR) && (state != PDC_PWR_SR_CLKSTOP);
    end
  endfunction

  wire [NUM_CH-1:0]   fc_ch_awake;

  genvar gc;
  generate
    for (gc = 0; gc < NUM_CH; gc = gc + 1) begin : g_awake
      assign fc_ch_awake[gc] = awake(ch_pwr_state[gc*STATE_W+:STATE_W]);
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fc_state         <= FC_IDLE;
      fc_pending       <= 1'b0;
      fc_target        <= {FREQ_W{1'b0}};
      fc_current       <= {FREQ_W{1'b0}};
      fc_req           <= 1'b0;
      fc_own           <= 1'b0;
      fc_awake         <= {NUM_CH{1'b0}};
      fc_reset_seen    <= {NUM_CH{1'b0}};
      fc_cmd_valid     <= {NUM_CH{1'b0}};
      fc_cmd_op        <= PDC_OP_NOP;
      fc_list_start    <= 1'b0;
      fc_init_start    <= {NUM_CH{1'b0}};
      fc_clk_chg       <= {NUM_CH{1'b0}};
      fc_init_seen_low <= {NUM_CH{1'b0}};
      fc_init_done     <= {NUM_CH{1'b0}};
      fc_count         <= 24'd0;
      fc_tim_load      <= 1'b0;
      fc_blocked       <= 1'b0;
      fc_done_q        <= 1'b0;
      fc_err_q         <= 1'b0;
      fc_timeout_q     <= 1'b0;
    end else begin
      fc_list_start <= 1'b0;
      fc_tim_load   <= 1'b0;
      fc_done_q     <= 1'b0;
      fc_err_q      <= 1'b0;
      fc_timeout_q  <= 1'b0;
      fc_clk_chg    <= {NUM_CH{1'b0}};
      fc_cmd_valid  <= fc_cmd_valid & ~gseq_cmd_ready;

      // A reset pulse from the MR list leaves that device uninitialized, not in self-refresh
      if (fc_own) begin
        fc_reset_seen <= fc_reset_seen | ~dfi_reset_n;
      end

      if (freq_req && fc_accept) begin
        fc_pending <= 1'b1;
        fc_target  <= freq_target;
      end
      fc_err_q <= freq_req && !fc_accept;

      case (fc_state)
        // A list may have started in the cycle the request was taken
        FC_IDLE: begin
          if (fc_pending && !maint_busy) begin
            fc_pending <= 1'b0;
            fc_req     <= 1'b1;
            fc_state   <= FC_REQ;
          end
        end

        // Refresh near its limit runs here, because the channel keeps arb_gfree low until
        // the debt leaves room for the sequence.
        FC_REQ: begin
          if ((&arb_gfree) && (&ch_drained)) begin
            fc_own        <= 1'b1;
            fc_awake      <= fc_ch_awake;
            fc_reset_seen <= {NUM_CH{1'b0}};
            fc_state      <= FC_PREAB;
          end
        end

        FC_PREAB: begin
          fc_cmd_valid <= fc_awake;
          fc_cmd_op    <= PDC_OP_PREAB;
          fc_state     <= FC_SRE;
        end

        FC_SRE: begin
          if (fc_cmd_idle) begin
            if (fc_cmd_op == PDC_OP_PREAB) begin
              fc_cmd_valid <= fc_awake;
              fc_cmd_op    <= PDC_OP_SRE;
            end else begin
              fc_list_start <= 1'b1;
              fc_state      <= FC_LIST;
            end
          end
        end

        FC_LIST: begin
          fc_count <= 24'd0;
          if (list_done) begin
            fc_init_seen_low <= {NUM_CH{1'b0}};
            fc_init_done     <= {NUM_CH{1'b0}};
            fc_state         <= FC_PHY;
          end else if (list_err) begin
            fc_state <= FC_BLOCKED;
          end
        end

        // The target set is loaded as the last handshake completes, two cycles ahead of SRX,
        // because the arbiters compare the SRX spacing against TXSR of the registered set.
        // gseq_clk_chg rises with dfi_init_start, while the arbiters still hold the old set.
        FC_PHY: begin
          fc_count         <= fc_count + 24'd1;
          fc_init_start    <= ~fc_init_done;
          fc_clk_chg       <= (fc_count == 24'd0) ? ~fc_init_done : {NUM_CH{1'b0}};
          fc_init_seen_low <= fc_init_seen_low | (fc_init_start & ~dfi_init_complete);
          fc_init_done     <= fc_init_done_next;
          fc_tim_load      <= (&fc_init_done_next) && !(&fc_init_done)
                              && !fc_tim_load && !fc_timed_out;
          if (&fc_init_done) begin
            fc_init_start <= {NUM_CH{1'b0}};
            fc_state      <= FC_LOAD;
          end else if (fc_timed_out) begin
            fc_init_start <= {NUM_CH{1'b0}};
            fc_timeout_q  <= 1'b1;
            fc_state      <= FC_BLOCKED;
          end
        end

        FC_LOAD: begin
          fc_current   <= fc_target;
          fc_cmd_valid <= ~fc_reset_seen;
          fc_cmd_op    <= PDC_OP_SRX;
          fc_state     <= FC_SRX;
        end

        FC_SRX: begin
          if (fc_cmd_idle) begin
            fc_state <= FC_DONE;
          end
        end

        FC_DONE: begin
          fc_own    <= 1'b0;
          fc_req    <= 1'b0;
          fc_done_q <= 1'b1;
          fc_state  <= FC_IDLE;
        end

        // The channels stay owned, so they stay in self-refresh until the next reset.
        FC_BLOCKED: begin
          fc_blocked <= 1'b1;
        end

        default: begin
          fc_state <= FC_IDLE;
        end
      endcase
    end
  end

  assign fc_active      = fc_pending || (fc_state != FC_IDLE);
  assign gseq_req       = {NUM_CH{fc_req}};
  assign gseq_freq      = {NUM_CH{fc_req}};
  assign gseq_stop      = {NUM_CH{fc_req}};
  assign gseq_own       = {NUM_CH{fc_own}};
  assign gseq_clk_chg   = fc_clk_chg;
  assign gseq_cmd_valid = fc_cmd_valid;
  assign gseq_cmd_op    = {NUM_CH{fc_cmd_op}};
  assign gseq_cmd_bank  = {(NUM_CH * PDC_BANK_W) {1'b0}};
  assign gseq_cmd_arg   = {(NUM_CH * PDC_ROW_W) {1'b0}};
  assign list_start     = fc_list_start;
  assign list_sel       = fc_target;
  assign dfi_init_start = fc_init_start;
  assign dfi_frequency  = (fc_state == FC_PHY || fc_state == FC_LOAD) ? fc_target : fc_current;
  assign tim_load       = fc_tim_load;
  assign tim_bank       = fc_target;
  assign cur_setpoint   = fc_current;
  assign freq_busy      = (fc_state != FC_IDLE) && (fc_state != FC_BLOCKED);
  assign ch_blocked     = fc_blocked;
  assign ev_freq_done   = fc_done_q;
  assign ev_freq_err    = fc_err_q;
  assign ev_phy_timeout = fc_timeout_q;

endmodule
