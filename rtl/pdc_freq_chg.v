// Set-point switch of both channels as one global sequence. We stop traffic, take both
// channels once they are drained and free, put each device in self-refresh unless the power
// manager already did, let pdc_maint run the target's MR list, do the PHY frequency handshake,
// load the target timing bank and exit self-refresh. The channel arbiter and timing engine keep
// TXSR and put CAS ahead of the first column command, so traffic resumes as soon as we let go.
module pdc_freq_chg (
    input wire          clk,
    input wire          rst_n,
    input wire [1279:0] cfg,

    // request from CTRL
    input  wire       freq_req,
    input  wire [1:0] freq_target,
    input  wire       maint_busy,
    input  wire [1:0] ch_init_done,
    output wire       fc_active,

    // global sequence, channel c in bit c
    output wire [ 1:0] gseq_req,
    output wire [ 1:0] gseq_freq,
    output wire [ 1:0] gseq_stop,
    output wire [ 1:0] gseq_own,
    input  wire [ 1:0] arb_gfree,
    input  wire [ 1:0] ch_drained,
    input  wire [ 7:0] ch_pwr_state,
    output wire [ 1:0] gseq_cmd_valid,
    output wire [ 9:0] gseq_cmd_op,
    output wire [ 7:0] gseq_cmd_bank,
    output wire [35:0] gseq_cmd_arg,
    input  wire [ 1:0] gseq_cmd_ready,

    // MR list run by pdc_maint
    output wire       list_start,
    output wire [1:0] list_sel,
    input  wire       list_done,
    input  wire       list_err,

    // PHY frequency handshake
    output wire [1:0] dfi_init_start,
    output wire [1:0] dfi_frequency,
    input  wire [1:0] dfi_init_complete,
    input  wire [1:0] dfi_reset_n,

    // active timing load
    output wire       tim_load,
    output wire [1:0] tim_bank,

    // status and events
    output wire [1:0] cur_setpoint,
    output wire       freq_busy,
    output wire       ch_blocked,
    output wire       ev_freq_done,
    output wire       ev_freq_err,
    output wire       ev_phy_timeout
);

  `include "pdc_regmap.vh"
  `include "pdc_dfi.vh"

  localparam [3:0] F_IDLE = 4'd0;
  localparam [3:0] F_REQ = 4'd1;
  localparam [3:0] F_PREAB = 4'd2;
  localparam [3:0] F_SRE = 4'd3;
  localparam [3:0] F_LIST = 4'd4;
  localparam [3:0] F_PHY = 4'd5;
  localparam [3:0] F_LOAD = 4'd6;
  localparam [3:0] F_SRX = 4'd7;
  localparam [3:0] F_DONE = 4'd8;
  localparam [3:0] F_BLOCKED = 4'd9;

  wire [23:0] phy_limit = cfg[PDC_CFG_PHY_TIMEOUT_CYCLES_MSB:PDC_CFG_PHY_TIMEOUT_CYCLES_LSB];

  reg  [ 3:0] f_state;
  reg         f_pending;
  reg  [ 1:0] f_target;
  reg  [ 1:0] f_current;
  reg         f_req;
  reg         f_own;
  reg  [ 1:0] f_awake;
  reg  [ 1:0] f_reset_seen;
  reg  [ 1:0] f_cmd_valid;
  reg  [ 4:0] f_cmd_op;
  reg         f_list_start;
  reg  [ 1:0] f_init_start;
  reg  [ 1:0] f_init_seen_low;
  reg  [ 1:0] f_init_done;
  reg  [23:0] f_count;
  reg         f_tim_load;
  reg         f_blocked;
  reg         f_done_q;
  reg         f_err_q;
  reg         f_timeout_q;

  wire        cmd_idle = ((f_cmd_valid & ~gseq_cmd_ready) == 2'b00);
  wire [ 1:0] init_done_next = f_init_done | (f_init_start & f_init_seen_low & dfi_init_complete);
  wire        timed_out = (phy_limit != 24'd0) && (f_count >= phy_limit);

  // request check
  wire        f_accept = (freq_target != 2'd3)
                      && !f_pending
                      && (f_state == F_IDLE)
                      && !maint_busy
                      && (&ch_init_done);

  // A channel that is already in self-refresh skips PREAB and SRE. Its SRX still passes the
  // timing engine, which holds it until TSR has elapsed since the entry.
  function awake;
    input [3:0] state;
    begin
      awake = (state != PDC_PWR_SR) && (state != PDC_PWR_SR_CLKSTOP);
    end
  endfunction

  wire [1:0] ch_awake = {awake(ch_pwr_state[7:4]), awake(ch_pwr_state[3:0])};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f_state         <= F_IDLE;
      f_pending       <= 1'b0;
      f_target        <= 2'd0;
      f_current       <= 2'd0;
      f_req           <= 1'b0;
      f_own           <= 1'b0;
      f_awake         <= 2'b00;
      f_reset_seen    <= 2'b00;
      f_cmd_valid     <= 2'b00;
      f_cmd_op        <= PDC_OP_NOP;
      f_list_start    <= 1'b0;
      f_init_start    <= 2'b00;
      f_init_seen_low <= 2'b00;
      f_init_done     <= 2'b00;
      f_count         <= 24'd0;
      f_tim_load      <= 1'b0;
      f_blocked       <= 1'b0;
      f_done_q        <= 1'b0;
      f_err_q         <= 1'b0;
      f_timeout_q     <= 1'b0;
    end else begin
      f_list_start <= 1'b0;
      f_tim_load   <= 1'b0;
      f_done_q     <= 1'b0;
      f_err_q      <= 1'b0;
      f_timeout_q  <= 1'b0;
      f_cmd_valid  <= f_cmd_valid & ~gseq_cmd_ready;

      // A reset pulse from the MR list leaves that device uninitialized, not in self-refresh
      if (f_own) begin
        f_reset_seen <= f_reset_seen | ~dfi_reset_n;
      end

      if (freq_req && f_accept) begin
        f_pending <= 1'b1;
        f_target  <= freq_target;
      end
      f_err_q <= freq_req && !f_accept;

      case (f_state)
        // A list may have started in the cycle the request was taken
        F_IDLE: begin
          if (f_pending && !maint_busy) begin
            f_pending <= 1'b0;
            f_req     <= 1'b1;
            f_state   <= F_REQ;
          end
        end

        // Refresh near its limit runs here, because the channel keeps arb_gfree low until
        // the debt leaves room for the sequence.
        F_REQ: begin
          if ((&arb_gfree) && (&ch_drained)) begin
            f_own        <= 1'b1;
            f_awake      <= ch_awake;
            f_reset_seen <= 2'b00;
            f_state      <= F_PREAB;
          end
        end

        F_PREAB: begin
          f_cmd_valid <= f_awake;
          f_cmd_op    <= PDC_OP_PREAB;
          f_state     <= F_SRE;
        end

        F_SRE: begin
          if (cmd_idle) begin
            if (f_cmd_op == PDC_OP_PREAB) begin
              f_cmd_valid <= f_awake;
              f_cmd_op    <= PDC_OP_SRE;
            end else begin
              f_list_start <= 1'b1;
              f_state      <= F_LIST;
            end
          end
        end

        F_LIST: begin
          f_count <= 24'd0;
          if (list_done) begin
            f_init_seen_low <= 2'b00;
            f_init_done     <= 2'b00;
            f_state         <= F_PHY;
          end else if (list_err) begin
            f_state <= F_BLOCKED;
          end
        end

        // The target set is loaded as the last handshake completes, two cycles ahead of SRX,
        // because the arbiters compare the SRX spacing against TXSR of the registered set.
        F_PHY: begin
          f_count         <= f_count + 24'd1;
          f_init_start    <= ~f_init_done;
          f_init_seen_low <= f_init_seen_low | (f_init_start & ~dfi_init_complete);
          f_init_done     <= init_done_next;
          f_tim_load      <= (&init_done_next) && !(&f_init_done) && !f_tim_load && !timed_out;
          if (&f_init_done) begin
            f_init_start <= 2'b00;
            f_state      <= F_LOAD;
          end else if (timed_out) begin
            f_init_start <= 2'b00;
            f_timeout_q  <= 1'b1;
            f_state      <= F_BLOCKED;
          end
        end

        F_LOAD: begin
          f_current   <= f_target;
          f_cmd_valid <= ~f_reset_seen;
          f_cmd_op    <= PDC_OP_SRX;
          f_state     <= F_SRX;
        end

        F_SRX: begin
          if (cmd_idle) begin
            f_state <= F_DONE;
          end
        end

        F_DONE: begin
          f_own    <= 1'b0;
          f_req    <= 1'b0;
          f_done_q <= 1'b1;
          f_state  <= F_IDLE;
        end

        // The channels stay owned, so they stay in self-refresh until the next reset.
        F_BLOCKED: begin
          f_blocked <= 1'b1;
        end

        default: begin
          f_state <= F_IDLE;
        end
      endcase
    end
  end

  assign fc_active      = f_pending || (f_state != F_IDLE);
  assign gseq_req       = {2{f_req}};
  assign gseq_freq      = {2{f_req}};
  assign gseq_stop      = {2{f_req}};
  assign gseq_own       = {2{f_own}};
  assign gseq_cmd_valid = f_cmd_valid;
  assign gseq_cmd_op    = {2{f_cmd_op}};
  assign gseq_cmd_bank  = 8'd0;
  assign gseq_cmd_arg   = 36'd0;
  assign list_start     = f_list_start;
  assign list_sel       = f_target;
  assign dfi_init_start = f_init_start;
  assign dfi_frequency  = (f_state == F_PHY || f_state == F_LOAD) ? f_target : f_current;
  assign tim_load       = f_tim_load;
  assign tim_bank       = f_target;
  assign cur_setpoint   = f_current;
  assign freq_busy      = (f_state != F_IDLE) && (f_state != F_BLOCKED);
  assign ch_blocked     = f_blocked;
  assign ev_freq_done   = f_done_q;
  assign ev_freq_err    = f_err_q;
  assign ev_phy_timeout = f_timeout_q;

endmodule
