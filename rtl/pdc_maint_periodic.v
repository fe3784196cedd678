`include "pdc_widths.vh"

// Periodic maintenance of one channel. ZQ calibration, MR4 reads and oscillator readouts are
// started by the shared interval ticks and sent through the channel's periodic sequence port,
// one grant per half so that traffic goes on during TZQCAL and TOSCRUN. An oscillator count
// that drifts past the threshold from its baseline raises an event and can request retraining.
module pdc_maint_periodic (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire [     `PDC_CFG_W-1:0] cfg,
    input  wire [      `PDC_TV_W-1:0] tim,
    input  wire                       per_run,
    input  wire                       zq_tick,
    input  wire                       mr4_tick,
    input  wire                       osc_tick,
    input  wire                       rebase,
    input  wire                       mrr_valid,
    input  wire [`PDC_MRR_DATA_W-1:0] mrr_data,
    output wire                       pseq_req,
    input  wire                       pseq_gnt,
    output wire                       pseq_cmd_valid,
    output wire [      `PDC_OP_W-1:0] pseq_cmd_op,
    output wire [     `PDC_ROW_W-1:0] pseq_cmd_arg,
    input  wire                       pseq_cmd_ready,
    output wire                       mr4_valid,
    output wire [`PDC_MR4_CODE_W-1:0] mr4_code,
    output wire                       osc_drift,
    output wire                       drift_retrain,
    output wire                       mrr_stuck,
    output wire                       mrr_late
);

  `include "pdc_regmap.vh"
  `include "pdc_dfi.vh"

  wire [15:0] mrr_limit = cfg[PDC_CFG_MAINT_MRR_CYCLES_MSB:PDC_CFG_MAINT_MRR_CYCLES_LSB];
  wire [15:0] osc_thresh = cfg[PDC_CFG_MAINT_OSC_CTRL_THRESH_MSB:PDC_CFG_MAINT_OSC_CTRL_THRESH_LSB];
  wire retrain_en = cfg[PDC_CFG_MAINT_OSC_CTRL_RETRAIN_EN_LSB];
  wire [15:0] tzqcal = tim[PDC_TV_TZQCAL_MSB:PDC_TV_TZQCAL_LSB];
  wire [15:0] toscrun = tim[PDC_TV_TOSCRUN_MSB:PDC_TV_TOSCRUN_LSB];

  // engine states
  localparam [2:0] PER_IDLE = 3'd0;
  localparam [2:0] PER_REQ = 3'd1;
  localparam [2:0] PER_SEND = 3'd2;
  localparam [2:0] PER_WAIT = 3'd3;
  localparam [2:0] PER_DATA = 3'd4;
  localparam [2:0] PER_CHECK = 3'd5;
  localparam [2:0] PER_STUCK = 3'd6;

  localparam [1:0] TASK_ZQ = 2'd0;
  localparam [1:0] TASK_MR4 = 2'd1;
  localparam [1:0] TASK_OSC = 2'd2;

  // Waits are counted in cycles from the issue pulse. The nCK value is halved and rounded up,
  // plus one cycle because the pulse comes with the command on the scheduler's outputs.
  wire [15:0] zq_wait = {1'b0, tzqcal[15:1]} + {15'd0, tzqcal[0]} + 16'd1;
  wire [15:0] osc_wait = {1'b0, toscrun[15:1]} + {15'd0, toscrun[0]} + 16'd1;

  reg [2:0] per_state;
  reg [1:0] per_task;
  reg per_phase;
  reg [1:0] per_step;
  reg per_req;
  reg per_valid;
  reg [`PDC_OP_W-1:0] per_op;
  reg [`PDC_ROW_W-1:0] per_arg;
  reg [15:0] per_elapsed;
  reg [1:0] per_expect;
  reg per_got;
  reg [15:0] per_osc;
  reg [15:0] per_base;
  reg per_base_ok;
  reg per_run_stale;
  reg zq_due;
  reg mr4_due;
  reg osc_due;
  reg mr4_valid_q;
  reg [`PDC_MR4_CODE_W-1:0] mr4_code_q;
  reg drift_q;
  reg retrain_q;
  reg [15:0] per_count;
  reg per_late_q;

  // A switch or a timing load can fall between the two halves. The timing engine counts the
  // wait of the set at the first half, so we ask for the channel again only when both that
  // wait and the wait of the set in force have run. Asking earlier would hold the channel,
  // refresh included, with nothing to send.
  reg  [15:0] per_wait_q;
  wire [15:0] per_wait = (per_task == TASK_ZQ) ? zq_wait : osc_wait;
  wire per_waited = (per_elapsed >= per_wait) && (per_elapsed >= per_wait_q);

  wire [15:0] drift = (per_osc >= per_base) ? (per_osc - per_base) : (per_base - per_osc);
  wire last_cmd = (per_task != TASK_OSC) || !per_phase || (per_step == 2'd2);
  wire mrr_sent = per_valid && pseq_cmd_ready && (per_op == PDC_OP_MRR);
  wire mrr_take = mrr_valid && (per_expect != 2'd0);
  wire [1:0] per_expect_next = per_expect + {1'b0, mrr_sent} - {1'b0, mrr_take};

  // command table
  reg [`PDC_OP_W-1:0] step_op;
  reg [`PDC_ROW_W-1:0] step_arg;

  always @(*) begin
    step_op  = PDC_OP_MPC;
    step_arg = {`PDC_ROW_W{1'b0}};
    case (per_task)
      TASK_ZQ: begin
        step_arg = {10'd0, per_phase ? PDC_MPC_ZQ_LATCH : PDC_MPC_ZQ_START};
      end
      TASK_MR4: begin
        step_op  = PDC_OP_MRR;
        step_arg = {2'b00, PDC_MR_REFRESH_RATE, 8'd0};
      end
      default: begin
        if (!per_phase) begin
          step_arg = {10'd0, PDC_MPC_OSC_START};
        end else if (per_step == 2'd0) begin
          step_arg = {10'd0, PDC_MPC_OSC_STOP};
        end else begin
          step_op  = PDC_OP_MRR;
          step_arg = {2'b00, (per_step == 2'd1) ? PDC_MR_OSC_LSB : PDC_MR_OSC_MSB, 8'd0};
        end
      end
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      per_state     <= PER_IDLE;
      per_task      <= TASK_ZQ;
      per_phase     <= 1'b0;
      per_step      <= 2'd0;
      per_req       <= 1'b0;
      per_valid     <= 1'b0;
      per_op        <= PDC_OP_NOP;
      per_arg       <= {`PDC_ROW_W{1'b0}};
      per_elapsed   <= 16'd0;
      per_wait_q    <= 16'd0;
      per_expect    <= 2'd0;
      per_got       <= 1'b0;
      per_osc       <= 16'd0;
      per_base      <= 16'd0;
      per_base_ok   <= 1'b0;
      per_run_stale <= 1'b0;
      zq_due        <= 1'b0;
      mr4_due       <= 1'b0;
      osc_due       <= 1'b0;
      mr4_valid_q   <= 1'b0;
      mr4_code_q    <= {`PDC_MR4_CODE_W{1'b0}};
      drift_q       <= 1'b0;
      retrain_q     <= 1'b0;
      per_count     <= 16'd0;
      per_late_q    <= 1'b0;
    end else begin
      mr4_valid_q <= 1'b0;
      drift_q     <= 1'b0;
      retrain_q   <= 1'b0;
      per_late_q  <= 1'b0;

      if (per_elapsed != 16'hFFFF) begin
        per_elapsed <= per_elapsed + 16'd1;
      end

      if (!per_run) begin
        zq_due  <= 1'b0;
        mr4_due <= 1'b0;
        osc_due <= 1'b0;
      end else begin
        zq_due  <= zq_due || zq_tick;
        mr4_due <= mr4_due || mr4_tick;
        osc_due <= osc_due || osc_tick;
      end

      // A run that a list interrupts counted partly before the training, so it is
      // dropped, and the first run that starts afterwards sets the new baseline.
      if (rebase) begin
        per_base_ok   <= 1'b0;
        per_run_stale <= (per_task == TASK_OSC) && ((per_state == PER_WAIT) || per_phase);
      end

      // readout bytes come back in command order, MR35 first
      per_expect <= per_expect_next;
      if (mrr_take) begin
        per_got <= 1'b1;
        if (per_task == TASK_MR4) begin
          mr4_valid_q <= 1'b1;
          mr4_code_q  <= mrr_data[`PDC_MR4_CODE_W-1:0];
        end else if (!per_got) begin
          per_osc[7:0] <= mrr_data;
        end else begin
          per_osc[15:8] <= mrr_data;
        end
      end

      case (per_state)
        PER_IDLE: begin
          per_phase     <= 1'b0;
          per_step      <= 2'd0;
          per_got       <= 1'b0;
          per_run_stale <= 1'b0;

          // The first command is shown while we ask, because the arbiter grants an MR4 read
          // without refresh room.
          if (per_run && zq_due) begin
            zq_due    <= 1'b0;
            per_task  <= TASK_ZQ;
            per_op    <= PDC_OP_MPC;
            per_arg   <= {10'd0, PDC_MPC_ZQ_START};
            per_req   <= 1'b1;
            per_state <= PER_REQ;
          end else if (per_run && mr4_due) begin
            mr4_due   <= 1'b0;
            per_task  <= TASK_MR4;
            per_op    <= PDC_OP_MRR;
            per_arg   <= {2'b00, PDC_MR_REFRESH_RATE, 8'd0};
            per_req   <= 1'b1;
            per_state <= PER_REQ;
          end else if (per_run && osc_due) begin
            osc_due   <= 1'b0;
            per_task  <= TASK_OSC;
            per_op    <= PDC_OP_MPC;
            per_arg   <= {10'd0, PDC_MPC_OSC_START};
            per_req   <= 1'b1;
            per_state <= PER_REQ;
          end
        end

        // A timing load while we wait for the grant can lengthen the wait again
        PER_REQ: begin
          if (per_phase && (per_step == 2'd0) && !per_waited) begin
            per_req   <= 1'b0;
            per_state <= PER_WAIT;
          end else if (pseq_gnt) begin
            per_valid <= 1'b1;
            per_op    <= step_op;
            per_arg   <= step_arg;
            per_state <= PER_SEND;
          end
        end

        PER_SEND: begin
          if (pseq_cmd_ready) begin
            per_valid <= 1'b0;
            if (!last_cmd) begin
              per_step  <= per_step + 2'd1;
              per_state <= PER_REQ;
            end else begin
              per_elapsed <= 16'd0;
              if ((per_task == TASK_MR4) || (per_task == TASK_OSC && per_phase)) begin
                per_state <= PER_DATA;
              end else if (per_phase) begin
                per_req   <= 1'b0;
                per_state <= PER_IDLE;
              end else begin
                per_req    <= 1'b0;
                per_wait_q <= per_wait;
                per_state  <= PER_WAIT;
              end
            end
          end
        end

        // Between the two halves of ZQ and of the oscillator run the channel goes back
        // to traffic.
        PER_WAIT: begin
          if (per_waited) begin
            per_phase <= 1'b1;
            per_step  <= 2'd0;
            per_req   <= 1'b1;
            per_state <= PER_REQ;
          end
        end

        // Read data is paired with tags in issue order, so a port read behind a lost MRR
        // would take its burst. We keep the grant until the data is in or the limit has
        // passed. After a timeout ch_run holds the channel instead.
        PER_DATA: begin
          per_count <= per_count + 16'd1;
          if (per_expect_next == 2'd0) begin
            per_count <= 16'd0;
            per_req   <= 1'b0;
            per_state <= (per_task == TASK_OSC) ? PER_CHECK : PER_IDLE;
          end else if ((mrr_limit != 16'd0) && (per_count >= mrr_limit)) begin
            per_late_q <= 1'b1;
            per_req    <= 1'b0;
            per_state  <= PER_STUCK;
          end
        end

        PER_STUCK: begin
          per_state <= PER_STUCK;
        end

        PER_CHECK: begin
          if (per_run_stale) begin
            per_run_stale <= 1'b0;
          end else if (!per_base_ok) begin
            per_base    <= per_osc;
            per_base_ok <= 1'b1;
          end else if (drift > osc_thresh) begin
            drift_q   <= 1'b1;
            retrain_q <= retrain_en;
          end
          per_state <= PER_IDLE;
        end

        default: begin
          per_state <= PER_IDLE;
        end
      endcase
    end
  end

  assign pseq_req       = per_req;
  assign pseq_cmd_valid = per_valid;
  assign pseq_cmd_op    = per_op;
  assign pseq_cmd_arg   = per_arg;
  assign mr4_valid      = mr4_valid_q;
  assign mr4_code       = mr4_code_q;
  assign osc_drift      = drift_q;
  assign drift_retrain  = retrain_q;
  assign mrr_stuck      = (per_state == PER_STUCK);
  assign mrr_late       = per_late_q;

endmodule
