`include "pdc_widths.vh"

// Command-list engine and periodic maintenance of both channels. The list engine runs the
// init and retraining lists as global sequences of its own, and a set point's MR list inside a
// frequency change that already owns both channels. Each channel also gets ZQ calibration, MR4
// reads and oscillator readouts on their own intervals through its periodic sequence port, and
// an oscillator count that drifts past the threshold can start retraining.
module pdc_maint (
    input wire                  clk,
    input wire                  rst_n,
    input wire [`PDC_CFG_W-1:0] cfg,
    input wire [ `PDC_TV_W-1:0] tim,

    // command list
    output wire [  `PDC_LIST_IDX_W-1:0] list_addr,
    input  wire [`PDC_LIST_ENTRY_W-1:0] list_data,

    // requests from CTRL
    input  wire init_start,
    input  wire retrain_req,
    output wire tim_load_init,

    // MR list run for the frequency change
    input  wire                   fc_active,
    input  wire                   fc_list_start,
    input  wire [`PDC_FREQ_W-1:0] fc_list_sel,
    output wire                   fc_list_done,
    output wire                   fc_list_err,

    // global sequence, channel c in bit c
    output wire [            `PDC_NUM_CH-1:0] gseq_req,
    output wire [            `PDC_NUM_CH-1:0] gseq_stop,
    output wire [            `PDC_NUM_CH-1:0] gseq_own,
    input  wire [            `PDC_NUM_CH-1:0] arb_gfree,
    input  wire [            `PDC_NUM_CH-1:0] ch_drained,
    output wire [            `PDC_NUM_CH-1:0] gseq_cmd_valid,
    output wire [  `PDC_NUM_CH*`PDC_OP_W-1:0] gseq_cmd_op,
    output wire [`PDC_NUM_CH*`PDC_BANK_W-1:0] gseq_cmd_bank,
    output wire [ `PDC_NUM_CH*`PDC_ROW_W-1:0] gseq_cmd_arg,
    input  wire [            `PDC_NUM_CH-1:0] gseq_cmd_ready,

    // periodic sequence ports
    output wire [            `PDC_NUM_CH-1:0] pseq_req,
    input  wire [            `PDC_NUM_CH-1:0] pseq_gnt,
    output wire [            `PDC_NUM_CH-1:0] pseq_cmd_valid,
    output wire [  `PDC_NUM_CH*`PDC_OP_W-1:0] pseq_cmd_op,
    output wire [`PDC_NUM_CH*`PDC_BANK_W-1:0] pseq_cmd_bank,
    output wire [ `PDC_NUM_CH*`PDC_ROW_W-1:0] pseq_cmd_arg,
    input  wire [            `PDC_NUM_CH-1:0] pseq_cmd_ready,

    // mode-register reads
    input  wire [                `PDC_NUM_CH-1:0] ch_mrr_valid,
    input  wire [`PDC_NUM_CH*`PDC_MRR_DATA_W-1:0] ch_mrr_data,
    output wire [                `PDC_NUM_CH-1:0] ch_mr4_valid,
    output wire [`PDC_NUM_CH*`PDC_MR4_CODE_W-1:0] ch_mr4_code,

    // PHY handshakes of the list
    output wire [`PDC_NUM_CH-1:0] dfi_init_start,
    output wire [`PDC_FREQ_W-1:0] dfi_frequency,
    output wire                   phy_init_busy,
    input  wire [`PDC_NUM_CH-1:0] dfi_init_complete,
    output wire [`PDC_NUM_CH-1:0] dfi_ctrlupd_req,
    input  wire [`PDC_NUM_CH-1:0] dfi_ctrlupd_ack,
    output wire [`PDC_NUM_CH-1:0] dfi_reset_n,

    // status and events
    output wire [                `PDC_NUM_CH-1:0] ch_init_done,
    output wire [                `PDC_NUM_CH-1:0] ch_run,
    output wire                                   list_busy,
    output wire                                   ch_blocked,
    output wire [            `PDC_LIST_IDX_W-1:0] list_pc,
    output wire [            `PDC_LIST_ERR_W-1:0] list_err_code,
    output wire [                `PDC_NUM_CH-1:0] mrr_valid,
    output wire [ `PDC_NUM_CH*`PDC_MR_ADDR_W-1:0] mrr_ma,
    output wire [`PDC_NUM_CH*`PDC_MRR_DATA_W-1:0] mrr_data,
    output wire                                   ev_list_done,
    output wire                                   ev_list_err,
    output wire                                   ev_phy_timeout,
    output wire                                   ev_mrr_timeout,
    output wire                                   ev_retrain_done,
    output wire [                `PDC_NUM_CH-1:0] ev_osc_drift
);

  `include "pdc_regmap.vh"
  `include "pdc_dfi.vh"

  // configuration fields
  wire [`PDC_LIST_IDX_W-1:0] init_first =
      cfg[PDC_CFG_LIST_INIT_START_MSB:PDC_CFG_LIST_INIT_START_LSB];
  wire [6:0] init_len = cfg[PDC_CFG_LIST_INIT_LEN_MSB:PDC_CFG_LIST_INIT_LEN_LSB];
  wire [`PDC_LIST_IDX_W-1:0] retrain_first =
      cfg[PDC_CFG_LIST_RETRAIN_START_MSB:PDC_CFG_LIST_RETRAIN_START_LSB];
  wire [6:0] retrain_len = cfg[PDC_CFG_LIST_RETRAIN_LEN_MSB:PDC_CFG_LIST_RETRAIN_LEN_LSB];
  wire [23:0] phy_limit = cfg[PDC_CFG_PHY_TIMEOUT_CYCLES_MSB:PDC_CFG_PHY_TIMEOUT_CYCLES_LSB];
  wire [15:0] mrr_limit = cfg[PDC_CFG_MAINT_MRR_CYCLES_MSB:PDC_CFG_MAINT_MRR_CYCLES_LSB];
  wire [23:0] zq_interval = cfg[PDC_CFG_MAINT_ZQ_INTERVAL_MSB:PDC_CFG_MAINT_ZQ_INTERVAL_LSB];
  wire [23:0] mr4_interval = cfg[PDC_CFG_MAINT_MR4_INTERVAL_MSB:PDC_CFG_MAINT_MR4_INTERVAL_LSB];
  wire [23:0] osc_interval = cfg[PDC_CFG_MAINT_OSC_INTERVAL_MSB:PDC_CFG_MAINT_OSC_INTERVAL_LSB];

  reg [`PDC_LIST_IDX_W-1:0] sp_first;
  reg [6:0] sp_len;

  always @(*) begin
    case (fc_list_sel)
      2'd0: begin
        sp_first = cfg[PDC_CFG_LIST_SP0_START_MSB:PDC_CFG_LIST_SP0_START_LSB];
        sp_len   = cfg[PDC_CFG_LIST_SP0_LEN_MSB:PDC_CFG_LIST_SP0_LEN_LSB];
      end
      2'd1: begin
        sp_first = cfg[PDC_CFG_LIST_SP1_START_MSB:PDC_CFG_LIST_SP1_START_LSB];
        sp_len   = cfg[PDC_CFG_LIST_SP1_LEN_MSB:PDC_CFG_LIST_SP1_LEN_LSB];
      end
      default: begin
        sp_first = cfg[PDC_CFG_LIST_SP2_START_MSB:PDC_CFG_LIST_SP2_START_LSB];
        sp_len   = cfg[PDC_CFG_LIST_SP2_LEN_MSB:PDC_CFG_LIST_SP2_LEN_LSB];
      end
    endcase
  end

  // list engine states
  localparam [3:0] LST_IDLE = 4'd0;
  localparam [3:0] LST_REQ = 4'd1;
  localparam [3:0] LST_FETCH = 4'd2;
  localparam [3:0] LST_EXEC = 4'd3;
  localparam [3:0] LST_CMD = 4'd4;
  localparam [3:0] LST_MRR = 4'd5;
  localparam [3:0] LST_WAIT = 4'd6;
  localparam [3:0] LST_PHY = 4'd7;
  localparam [3:0] LST_TRAIN = 4'd8;
  localparam [3:0] LST_NEXT = 4'd9;
  localparam [3:0] LST_END = 4'd10;
  localparam [3:0] LST_ERR = 4'd11;
  localparam [3:0] LST_SAFE = 4'd12;
  localparam [3:0] LST_BLOCKED = 4'd13;

  localparam [1:0] MODE_INIT = 2'd0;
  localparam [1:0] MODE_RETRAIN = 2'd1;
  localparam [1:0] MODE_SP = 2'd2;

  localparam [3:0] ERR_TYPE = 4'd1;
  localparam [3:0] ERR_OPCODE = 4'd2;
  localparam [3:0] ERR_TIMEOUT = 4'd3;
  localparam [3:0] ERR_RESET_LOW = 4'd4;
  localparam [3:0] ERR_MRR = 4'd5;

  reg  [                  3:0] lst_state;
  reg  [                  1:0] lst_mode;
  reg  [  `PDC_LIST_IDX_W-1:0] lst_pc;
  reg  [                  6:0] lst_left;
  reg  [`PDC_LIST_ENTRY_W-1:0] lst_entry;
  reg                          lst_own;
  reg                          lst_req;
  reg  [      `PDC_NUM_CH-1:0] lst_cmd_valid;
  reg  [        `PDC_OP_W-1:0] lst_cmd_op;
  reg  [      `PDC_BANK_W-1:0] lst_cmd_bank;
  reg  [       `PDC_ROW_W-1:0] lst_cmd_arg;
  reg  [      `PDC_NUM_CH-1:0] lst_mrr_wait;
  reg  [                 23:0] lst_count;
  reg  [      `PDC_NUM_CH-1:0] lst_init_start;
  reg  [      `PDC_NUM_CH-1:0] lst_init_seen_low;
  reg  [      `PDC_NUM_CH-1:0] lst_init_done;
  reg  [      `PDC_FREQ_W-1:0] lst_freq;
  reg  [      `PDC_NUM_CH-1:0] lst_upd_req;
  reg  [      `PDC_NUM_CH-1:0] lst_upd_done;
  reg                          lst_reset_n;
  reg                          lst_safe_step;
  reg  [      `PDC_NUM_CH-1:0] lst_init_ok;
  reg                          lst_blocked;
  reg                          lst_pin_hold;
  reg                          lst_mrr_late;
  reg  [  `PDC_LIST_IDX_W-1:0] lst_last_pc;
  reg  [  `PDC_LIST_ERR_W-1:0] lst_err_code;
  reg                          init_pending;
  reg                          retrain_pending;
  reg                          tim_load_q;
  reg                          sp_done_q;
  reg                          sp_err_q;
  reg                          ev_done_q;
  reg                          ev_err_q;
  reg                          ev_timeout_q;
  reg                          ev_retrain_q;
  reg  [      `PDC_NUM_CH-1:0] rebase;

  wire                         drift_retrain;
  wire [      `PDC_NUM_CH-1:0] mrr_stuck;
  wire [      `PDC_NUM_CH-1:0] mrr_late;

  // entry decode
  wire [                  3:0] entry_type = lst_entry[PDC_CL_TYPE_MSB:PDC_CL_TYPE_LSB];
  wire [        `PDC_OP_W-1:0] entry_op = lst_entry[PDC_CL_OP_MSB:PDC_CL_OP_LSB];
  wire [                  1:0] entry_ch = lst_entry[PDC_CL_CH_MSB:PDC_CL_CH_LSB];

  reg                          entry_op_ok;

  always @(*) begin
    case (entry_op)
      PDC_OP_PREAB,
      PDC_OP_REFAB,
      PDC_OP_MRW1,
      PDC_OP_MRR,
      PDC_OP_MPC,
      PDC_OP_CAS,
      PDC_OP_SRE,
      PDC_OP_SRX:
      entry_op_ok = 1'b1;
      default: entry_op_ok = 1'b0;
    endcase
  end

  wire timed_out = (phy_limit != 24'd0) && (lst_count >= phy_limit);
  wire mrr_timed_out = (mrr_limit != 16'd0) && (lst_count >= {8'd0, mrr_limit});
  wire list_start = (lst_state == LST_IDLE) && !fc_active && (init_pending || retrain_pending);
  wire [`PDC_NUM_CH-1:0] mrr_to_list = ch_mrr_valid & lst_mrr_wait;
  wire lst_mrr_cmd = (lst_state == LST_CMD) && (lst_cmd_op == PDC_OP_MRR);
  wire [`PDC_NUM_CH-1:0] mrr_issued = lst_mrr_cmd ? (lst_cmd_valid & gseq_cmd_ready) : 2'b00;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lst_state         <= LST_IDLE;
      lst_mode          <= MODE_INIT;
      lst_pc            <= 6'd0;
      lst_left          <= 7'd0;
      lst_entry         <= 32'd0;
      lst_own           <= 1'b0;
      lst_req           <= 1'b0;
      lst_cmd_valid     <= 2'b00;
      lst_cmd_op        <= PDC_OP_NOP;
      lst_cmd_bank      <= 4'd0;
      lst_cmd_arg       <= 18'd0;
      lst_mrr_wait      <= 2'b00;
      lst_count         <= 24'd0;
      lst_init_start    <= 2'b00;
      lst_init_seen_low <= 2'b00;
      lst_init_done     <= 2'b00;
      lst_freq          <= 2'd0;
      lst_upd_req       <= 2'b00;
      lst_upd_done      <= 2'b00;
      lst_reset_n       <= 1'b0;
      lst_safe_step     <= 1'b0;
      lst_init_ok       <= 2'b00;
      lst_blocked       <= 1'b0;
      lst_pin_hold      <= 1'b0;
      lst_mrr_late      <= 1'b0;
      lst_last_pc       <= 6'd0;
      lst_err_code      <= 4'd0;
      init_pending      <= 1'b0;
      retrain_pending   <= 1'b0;
      tim_load_q        <= 1'b0;
      sp_done_q         <= 1'b0;
      sp_err_q          <= 1'b0;
      ev_done_q         <= 1'b0;
      ev_err_q          <= 1'b0;
      ev_timeout_q      <= 1'b0;
      ev_retrain_q      <= 1'b0;
      rebase            <= 2'b00;
    end else begin
      tim_load_q   <= 1'b0;
      sp_done_q    <= 1'b0;
      sp_err_q     <= 1'b0;
      ev_done_q    <= 1'b0;
      ev_err_q     <= 1'b0;
      ev_timeout_q <= 1'b0;
      ev_retrain_q <= 1'b0;
      lst_mrr_late <= 1'b0;
      rebase       <= 2'b00;

      // requests wait here while another global sequence runs
      if (init_start) begin
        init_pending <= 1'b1;
      end
      if (retrain_req || drift_retrain) begin
        retrain_pending <= 1'b1;
      end

      // commands to the channels
      lst_cmd_valid <= lst_cmd_valid & ~gseq_cmd_ready;

      // MRR data of the list, expected from the issue pulse on
      lst_mrr_wait  <= (lst_mrr_wait | mrr_issued) & ~ch_mrr_valid;

      case (lst_state)
        LST_IDLE: begin
          lst_count <= 24'd0;
          if (fc_list_start) begin
            lst_mode     <= MODE_SP;
            lst_pc       <= sp_first;
            lst_left     <= sp_len;
            lst_err_code <= 4'd0;
            lst_state    <= LST_FETCH;
          end else if (list_start) begin
            lst_req      <= 1'b1;
            lst_err_code <= 4'd0;
            if (init_pending) begin
              init_pending <= 1'b0;
              lst_mode     <= MODE_INIT;
              lst_pc       <= init_first;
              lst_left     <= init_len;
              lst_init_ok  <= 2'b00;
              tim_load_q   <= 1'b1;
            end else begin
              retrain_pending <= 1'b0;
              lst_mode        <= MODE_RETRAIN;
              lst_pc          <= retrain_first;
              lst_left        <= retrain_len;
            end
            lst_state <= LST_REQ;
          end
        end

        // take both channels in one cycle once both are free and drained
        LST_REQ: begin
          if ((&arb_gfree) && (&ch_drained)) begin
            lst_own   <= 1'b1;
            lst_state <= LST_FETCH;
          end
        end

        LST_FETCH: begin
          lst_count <= 24'd0;
          if (lst_left == 7'd0) begin
            lst_state <= LST_END;
          end else begin
            lst_entry   <= list_data;
            lst_last_pc <= lst_pc;
            lst_state   <= LST_EXEC;
          end
        end

        LST_EXEC: begin
          case (entry_type)
            PDC_CL_TYPE_END: begin
              lst_state <= LST_END;
            end
            PDC_CL_TYPE_CMD: begin
              if (entry_op_ok) begin
                lst_cmd_valid <= entry_ch;
                lst_cmd_op    <= entry_op;
                lst_cmd_bank  <= lst_entry[PDC_CL_BANK_MSB:PDC_CL_BANK_LSB];
                lst_cmd_arg <= {
                  2'b00,
                  lst_entry[PDC_CL_MA_MSB:PDC_CL_MA_LSB],
                  lst_entry[PDC_CL_DATA_MSB:PDC_CL_DATA_LSB]
                };
                lst_state <= LST_CMD;
              end else begin
                lst_err_code <= ERR_OPCODE;
                lst_state    <= LST_ERR;
              end
            end
            PDC_CL_TYPE_WAIT: begin
              lst_state <= LST_WAIT;
            end
            PDC_CL_TYPE_PHY_INIT: begin
              lst_freq          <= lst_entry[PDC_CL_FREQ_MSB:PDC_CL_FREQ_LSB];
              lst_init_seen_low <= 2'b00;
              lst_init_done     <= 2'b00;
              lst_state         <= LST_PHY;
            end
            PDC_CL_TYPE_TRAIN: begin
              lst_upd_req  <= 2'b11;
              lst_upd_done <= 2'b00;
              lst_state    <= LST_TRAIN;
            end
            PDC_CL_TYPE_RESET_PIN: begin
              lst_reset_n <= lst_entry[PDC_CL_VALUE_LSB];
              if (!lst_entry[PDC_CL_VALUE_LSB]) begin
                lst_pin_hold <= 1'b1;
              end
              lst_state <= LST_NEXT;
            end
            default: begin
              lst_err_code <= ERR_TYPE;
              lst_state    <= LST_ERR;
            end
          endcase
        end

        LST_CMD: begin
          if ((lst_cmd_valid & ~gseq_cmd_ready) == 2'b00) begin
            if (lst_cmd_op == PDC_OP_MRR) begin
              lst_state <= LST_MRR;
            end else begin
              lst_state <= LST_NEXT;
            end
          end
        end

        // Missing MRR data leaves the read tags out of step, so the channels stay held
        // until reset and a late burst still lands here.
        LST_MRR: begin
          lst_count <= lst_count + 24'd1;
          if ((lst_mrr_wait & ~ch_mrr_valid) == 2'b00) begin
            lst_state <= LST_NEXT;
          end else if (mrr_timed_out) begin
            lst_err_code <= ERR_MRR;
            lst_mrr_late <= 1'b1;
            sp_err_q     <= (lst_mode == MODE_SP);
            lst_state    <= LST_BLOCKED;
          end
        end

        LST_WAIT: begin
          lst_count <= lst_count + 24'd1;
          if (lst_count >= lst_entry[PDC_CL_WAIT_MSB:PDC_CL_WAIT_LSB]) begin
            lst_state <= LST_NEXT;
          end
        end

        // PHY init: frequency first, then init_start until init_complete has fallen and risen
        LST_PHY: begin
          lst_count         <= lst_count + 24'd1;
          lst_init_start    <= ~lst_init_done;
          lst_init_seen_low <= lst_init_seen_low | (lst_init_start & ~dfi_init_complete);
          lst_init_done     <= lst_init_done | (lst_init_start & lst_init_seen_low & dfi_init_complete);
          if (&lst_init_done) begin
            lst_init_start <= 2'b00;
            lst_state      <= LST_NEXT;
          end else if (timed_out) begin
            lst_init_start <= 2'b00;
            lst_err_code   <= ERR_TIMEOUT;
            lst_state      <= LST_ERR;
          end
        end

        // four-phase ctrlupd on both channels
        LST_TRAIN: begin
          lst_count    <= lst_count + 24'd1;
          lst_upd_req  <= lst_upd_req & ~dfi_ctrlupd_ack;
          lst_upd_done <= lst_upd_done | (~lst_upd_req & ~dfi_ctrlupd_ack);
          if (&lst_upd_done) begin
            lst_state <= LST_NEXT;
          end else if (timed_out) begin
            lst_upd_req  <= 2'b00;
            lst_err_code <= ERR_TIMEOUT;
            lst_state    <= LST_ERR;
          end
        end

        LST_NEXT: begin
          lst_pc    <= lst_pc + 6'd1;
          lst_left  <= lst_left - 7'd1;
          lst_state <= LST_FETCH;
        end

        // A reset pulse keeps traffic and refresh off the channels until the list that raised
        // the pin again has ended, so the refresh debt restarts at zero from this END. A list
        // that leaves the pin low holds them until a later list ends with it high.
        LST_END: begin
          case (lst_mode)
            MODE_INIT: begin
              lst_init_ok  <= 2'b11;
              lst_pin_hold <= !lst_reset_n;
              ev_done_q    <= lst_reset_n;
              ev_err_q     <= !lst_reset_n;
              lst_err_code <= lst_reset_n ? 4'd0 : ERR_RESET_LOW;
              rebase       <= 2'b11;
            end
            MODE_RETRAIN: begin
              lst_pin_hold <= !lst_reset_n;
              ev_retrain_q <= lst_reset_n;
              ev_err_q     <= !lst_reset_n;
              lst_err_code <= lst_reset_n ? 4'd0 : ERR_RESET_LOW;
              rebase       <= 2'b11;
            end
            default: begin
              lst_pin_hold <= !lst_reset_n;
              sp_done_q    <= 1'b1;
            end
          endcase
          lst_own   <= 1'b0;
          lst_req   <= 1'b0;
          lst_state <= LST_IDLE;
        end

        // Illegal entries release the channels. A timeout keeps them, and an initialized
        // device is first put in self-refresh.
        LST_ERR: begin
          ev_err_q     <= 1'b1;
          ev_timeout_q <= (lst_err_code == ERR_TIMEOUT);
          if (lst_mode == MODE_SP) begin
            sp_err_q  <= 1'b1;
            lst_state <= LST_IDLE;
          end else if (lst_err_code != ERR_TIMEOUT) begin
            lst_own   <= 1'b0;
            lst_req   <= 1'b0;
            lst_state <= LST_IDLE;
          end else if (lst_mode == MODE_RETRAIN) begin
            lst_safe_step <= 1'b0;
            lst_cmd_valid <= 2'b11;
            lst_cmd_op    <= PDC_OP_PREAB;
            lst_cmd_bank  <= 4'd0;
            lst_cmd_arg   <= 18'd0;
            lst_state     <= LST_SAFE;
          end else begin
            lst_state <= LST_BLOCKED;
          end
        end

        LST_SAFE: begin
          if ((lst_cmd_valid & ~gseq_cmd_ready) == 2'b00) begin
            if (!lst_safe_step) begin
              lst_safe_step <= 1'b1;
              lst_cmd_valid <= 2'b11;
              lst_cmd_op    <= PDC_OP_SRE;
            end else begin
              lst_state <= LST_BLOCKED;
            end
          end
        end

        LST_BLOCKED: begin
          lst_blocked <= 1'b1;
        end

        default: begin
          lst_state <= LST_IDLE;
        end
      endcase
    end
  end

  assign list_addr       = lst_pc;
  assign tim_load_init   = tim_load_q;
  assign fc_list_done    = sp_done_q;
  assign fc_list_err     = sp_err_q;
  assign gseq_req        = {`PDC_NUM_CH{lst_req}};
  assign gseq_stop       = {`PDC_NUM_CH{lst_req}};
  assign gseq_own        = {`PDC_NUM_CH{lst_own}};
  assign gseq_cmd_valid  = lst_cmd_valid;
  assign gseq_cmd_op     = {`PDC_NUM_CH{lst_cmd_op}};
  assign gseq_cmd_bank   = {`PDC_NUM_CH{lst_cmd_bank}};
  assign gseq_cmd_arg    = {`PDC_NUM_CH{lst_cmd_arg}};
  assign dfi_init_start  = lst_init_start;
  assign dfi_frequency   = lst_freq;
  assign phy_init_busy   = (lst_state == LST_PHY);
  assign dfi_ctrlupd_req = lst_upd_req;
  assign dfi_reset_n     = {`PDC_NUM_CH{lst_reset_n}};
  assign ch_init_done    = lst_init_ok;
  assign ch_run          = lst_init_ok & ~({`PDC_NUM_CH{lst_pin_hold || !lst_reset_n}} | mrr_stuck);
  assign list_busy       = (lst_state != LST_IDLE) && (lst_mode != MODE_SP);
  assign ch_blocked      = lst_blocked || (|mrr_stuck);
  assign list_pc         = lst_last_pc;
  assign list_err_code   = lst_err_code;
  assign ev_list_done    = ev_done_q;
  assign ev_list_err     = ev_err_q;
  assign ev_phy_timeout  = ev_timeout_q;
  assign ev_mrr_timeout  = lst_mrr_late || (|mrr_late);
  assign ev_retrain_done = ev_retrain_q;

  // MRR results of the list
  reg [`PDC_NUM_CH-1:0] mrr_valid_q;
  reg [`PDC_NUM_CH*`PDC_MRR_DATA_W-1:0] mrr_data_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mrr_valid_q <= 2'b00;
      mrr_data_q  <= 16'd0;
    end else begin
      mrr_valid_q <= mrr_to_list;
      mrr_data_q  <= ch_mrr_data;
    end
  end

  assign mrr_valid = mrr_valid_q;
  assign mrr_ma    = {`PDC_NUM_CH{lst_cmd_arg[15:8]}};
  assign mrr_data  = mrr_data_q;

  // interval timers, shared by both channels
  reg [23:0] zq_timer;
  reg [23:0] mr4_timer;
  reg [23:0] osc_timer;

  wire timers_on = |lst_init_ok;
  wire zq_tick = timers_on && (zq_interval != 24'd0) && (zq_timer >= zq_interval - 24'd1);
  wire mr4_tick = timers_on && (mr4_interval != 24'd0) && (mr4_timer >= mr4_interval - 24'd1);
  wire osc_tick = timers_on && (osc_interval != 24'd0) && (osc_timer >= osc_interval - 24'd1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      zq_timer  <= 24'd0;
      mr4_timer <= 24'd0;
      osc_timer <= 24'd0;
    end else begin
      zq_timer  <= (!timers_on || zq_tick) ? 24'd0 : zq_timer + 24'd1;
      mr4_timer <= (!timers_on || mr4_tick) ? 24'd0 : mr4_timer + 24'd1;
      osc_timer <= (!timers_on || osc_tick) ? 24'd0 : osc_timer + 24'd1;
    end
  end

  // The device refreshes at its own code from the END that starts the channel, while refresh
  // counts at the code it read last (0 after reset). We read MR4 as soon as the channel runs
  // rather than one interval later, so the count is at most one refresh off the device's.
  reg [`PDC_NUM_CH-1:0] ch_run_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ch_run_q <= {`PDC_NUM_CH{1'b0}};
    end else begin
      ch_run_q <= ch_run;
    end
  end

  wire [`PDC_NUM_CH-1:0] mr4_first = ch_run & ~ch_run_q & {`PDC_NUM_CH{mr4_interval != 24'd0}};

  // periodic engine per channel
  wire [`PDC_NUM_CH-1:0] drift_retrain_ch;
  wire [`PDC_NUM_CH-1:0] per_mr4_valid;
  wire [`PDC_NUM_CH*`PDC_MR4_CODE_W-1:0] per_mr4_code;
  wire [`PDC_NUM_CH-1:0] list_mr4_valid;

  genvar gc;
  generate
    for (gc = 0; gc < `PDC_NUM_CH; gc = gc + 1) begin : g_periodic
      pdc_maint_periodic u_periodic (
          .clk           (clk),
          .rst_n         (rst_n),
          .cfg           (cfg),
          .tim           (tim),
          .per_run       (ch_run[gc] && !lst_blocked),
          .zq_tick       (zq_tick),
          .mr4_tick      (mr4_tick || mr4_first[gc]),
          .osc_tick      (osc_tick),
          .rebase        (rebase[gc]),
          .mrr_valid     (ch_mrr_valid[gc] && !lst_mrr_wait[gc]),
          .mrr_data      (ch_mrr_data[gc*`PDC_MRR_DATA_W+:`PDC_MRR_DATA_W]),
          .pseq_req      (pseq_req[gc]),
          .pseq_gnt      (pseq_gnt[gc]),
          .pseq_cmd_valid(pseq_cmd_valid[gc]),
          .pseq_cmd_op   (pseq_cmd_op[gc*`PDC_OP_W+:`PDC_OP_W]),
          .pseq_cmd_arg  (pseq_cmd_arg[gc*`PDC_ROW_W+:`PDC_ROW_W]),
          .pseq_cmd_ready(pseq_cmd_ready[gc]),
          .mr4_valid     (per_mr4_valid[gc]),
          .mr4_code      (per_mr4_code[gc*`PDC_MR4_CODE_W+:`PDC_MR4_CODE_W]),
          .osc_drift     (ev_osc_drift[gc]),
          .drift_retrain (drift_retrain_ch[gc]),
          .mrr_stuck     (mrr_stuck[gc]),
          .mrr_late      (mrr_late[gc])
      );

      assign pseq_cmd_bank[gc*`PDC_BANK_W+:`PDC_BANK_W] = {`PDC_BANK_W{1'b0}};

      // The device takes a new refresh rate at any MRR of MR4, so a list read counts too.
      assign list_mr4_valid[gc] = mrr_valid_q[gc] && (lst_cmd_arg[15:8] == PDC_MR_REFRESH_RATE);
      assign ch_mr4_valid[gc]   = per_mr4_valid[gc] || list_mr4_valid[gc];
      assign ch_mr4_code[gc*`PDC_MR4_CODE_W+:`PDC_MR4_CODE_W] =
        list_mr4_valid[gc] ? mrr_data_q[gc*`PDC_MRR_DATA_W+:`PDC_MR4_CODE_W] :
                             per_mr4_code[gc*`PDC_MR4_CODE_W+:`PDC_MR4_CODE_W];
    end
  endgenerate

  assign drift_retrain = |drift_retrain_ch;

endmodule
