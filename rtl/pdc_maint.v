`include "pdc_widths.vh"

// Command-list engine and periodic maintenance of both channels. The list engine runs the
// init and retraining lists as global sequences of its own, and a set point's MR list inside a
// frequency change that already owns both channels. Each channel also gets ZQ calibration, MR4
// reads and oscillator readouts on their own intervals through its periodic sequence port, and
// an oscillator count that drifts past the threshold can start retraining.
module pdc_maint (
    input  wire                                   clk,
    input  wire                                   rst_n,
    input  wire [`PDC_CFG_W-1:0]                  cfg,
    input  wire [`PDC_TV_W-1:0]                   tim,

    // command list
    output wire [`PDC_LIST_IDX_W-1:0]             list_addr,
    input  wire [`PDC_LIST_ENTRY_W-1:0]           list_data,

    // requests from CTRL
    input  wire                                   init_start,
    input  wire                                   retrain_req,
    output wire                                   tim_load_init,

    // MR list run for the frequency change
    input  wire                                   fc_active,
    input  wire                                   fc_list_start,
    input  wire [`PDC_FREQ_W-1:0]                 fc_list_sel,
    output wire                                   fc_list_done,
    output wire                                   fc_list_err,

    // global sequence, channel c in bit c
    output wire [`PDC_NUM_CH-1:0]                 gseq_req,
    output wire [`PDC_NUM_CH-1:0]                 gseq_stop,
    output wire [`PDC_NUM_CH-1:0]                 gseq_own,
    input  wire [`PDC_NUM_CH-1:0]                 arb_gfree,
    input  wire [`PDC_NUM_CH-1:0]                 ch_drained,
    output wire [`PDC_NUM_CH-1:0]                 gseq_cmd_valid,
    output wire [`PDC_NUM_CH*`PDC_OP_W-1:0]       gseq_cmd_op,
    output wire [`PDC_NUM_CH*`PDC_BANK_W-1:0]     gseq_cmd_bank,
    output wire [`PDC_NUM_CH*`PDC_ROW_W-1:0]      gseq_cmd_arg,
    input  wire [`PDC_NUM_CH-1:0]                 gseq_cmd_ready,

    // periodic sequence ports
    output wire [`PDC_NUM_CH-1:0]                 pseq_req,
    input  wire [`PDC_NUM_CH-1:0]                 pseq_gnt,
    output wire [`PDC_NUM_CH-1:0]                 pseq_cmd_valid,
    output wire [`PDC_NUM_CH*`PDC_OP_W-1:0]       pseq_cmd_op,
    output wire [`PDC_NUM_CH*`PDC_BANK_W-1:0]     pseq_cmd_bank,
    output wire [`PDC_NUM_CH*`PDC_ROW_W-1:0]      pseq_cmd_arg,
    input  wire [`PDC_NUM_CH-1:0]                 pseq_cmd_ready,

    // mode-register reads
    input  wire [`PDC_NUM_CH-1:0]                 ch_mrr_valid,
    input  wire [`PDC_NUM_CH*`PDC_MRR_DATA_W-1:0] ch_mrr_data,
    output wire [`PDC_NUM_CH-1:0]                 ch_mr4_valid,
    output wire [`PDC_NUM_CH*`PDC_MR4_CODE_W-1:0] ch_mr4_code,

    // PHY handshakes of the list
    output wire [`PDC_NUM_CH-1:0]                 dfi_init_start,
    output wire [`PDC_FREQ_W-1:0]                 dfi_frequency,
    output wire                                   phy_init_busy,
    input  wire [`PDC_NUM_CH-1:0]                 dfi_init_complete,
    output wire [`PDC_NUM_CH-1:0]                 dfi_ctrlupd_req,
    input  wire [`PDC_NUM_CH-1:0]                 dfi_ctrlupd_ack,
    output wire [`PDC_NUM_CH-1:0]                 dfi_reset_n,

    // status and events
    output wire [`PDC_NUM_CH-1:0]                 ch_init_done,
    output wire [`PDC_NUM_CH-1:0]                 ch_run,
    output wire                                   list_busy,
    output wire                                   ch_blocked,
    output wire [`PDC_LIST_IDX_W-1:0]             list_pc,
    output wire [`PDC_LIST_ERR_W-1:0]             list_err_code,
    output wire [`PDC_NUM_CH-1:0]                 mrr_valid,
    output wire [`PDC_NUM_CH*`PDC_MR_ADDR_W-1:0]  mrr_ma,
    output wire [`PDC_NUM_CH*`PDC_MRR_DATA_W-1:0] mrr_data,
    output wire                                   ev_list_done,
    output wire                                   ev_list_err,
    output wire                                   ev_phy_timeout,
    output wire                                   ev_mrr_timeout,
    output wire                                   ev_retrain_done,
    output wire [`PDC_NUM_CH-1:0]                 ev_osc_drift
);

  `include "pdc_regmap.vh"
  `include "pdc_dfi.vh"

  // configuration fields
  wire [5:0] init_first = cfg[PDC_CFG_LIST_INIT_START_MSB:PDC_CFG_LIST_INIT_START_LSB];
  wire [6:0] init_len = cfg[PDC_CFG_LIST_INIT_LEN_MSB:PDC_CFG_LIST_INIT_LEN_LSB];
  wire [5:0] retrain_first = cfg[PDC_CFG_LIST_RETRAIN_START_MSB:PDC_CFG_LIST_RETRAIN_START_LSB];
  wire [6:0] retrain_len = cfg[PDC_CFG_LIST_RETRAIN_LEN_MSB:PDC_CFG_LIST_RETRAIN_LEN_LSB];
  wire [23:0] phy_limit = cfg[PDC_CFG_PHY_TIMEOUT_CYCLES_MSB:PDC_CFG_PHY_TIMEOUT_CYCLES_LSB];
  wire [15:0] mrr_limit = cfg[PDC_CFG_MAINT_MRR_CYCLES_MSB:PDC_CFG_MAINT_MRR_CYCLES_LSB];
  wire [23:0] zq_interval = cfg[PDC_CFG_MAINT_ZQ_INTERVAL_MSB:PDC_CFG_MAINT_ZQ_INTERVAL_LSB];
  wire [23:0] mr4_interval = cfg[PDC_CFG_MAINT_MR4_INTERVAL_MSB:PDC_CFG_MAINT_MR4_INTERVAL_LSB];
  wire [23:0] osc_interval = cfg[PDC_CFG_MAINT_OSC_INTERVAL_MSB:PDC_CFG_MAINT_OSC_INTERVAL_LSB];
  wire [15:0] osc_thresh = cfg[PDC_CFG_MAINT_OSC_CTRL_THRESH_MSB:PDC_CFG_MAINT_OSC_CTRL_THRESH_LSB];
  wire retrain_en = cfg[PDC_CFG_MAINT_OSC_CTRL_RETRAIN_EN_LSB];
  wire [15:0] tzqcal = tim[PDC_TV_TZQCAL_MSB:PDC_TV_TZQCAL_LSB];
  wire [15:0] toscrun = tim[PDC_TV_TOSCRUN_MSB:PDC_TV_TOSCRUN_LSB];

  reg [5:0] sp_first;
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
  localparam [3:0] L_IDLE = 4'd0;
  localparam [3:0] L_REQ = 4'd1;
  localparam [3:0] L_FETCH = 4'd2;
  localparam [3:0] L_EXEC = 4'd3;
  localparam [3:0] L_CMD = 4'd4;
  localparam [3:0] L_MRR = 4'd5;
  localparam [3:0] L_WAIT = 4'd6;
  localparam [3:0] L_PHY = 4'd7;
  localparam [3:0] L_TRAIN = 4'd8;
  localparam [3:0] L_NEXT = 4'd9;
  localparam [3:0] L_END = 4'd10;
  localparam [3:0] L_ERR = 4'd11;
  localparam [3:0] L_SAFE = 4'd12;
  localparam [3:0] L_BLOCKED = 4'd13;

  localparam [1:0] MODE_INIT = 2'd0;
  localparam [1:0] MODE_RETRAIN = 2'd1;
  localparam [1:0] MODE_SP = 2'd2;

  localparam [3:0] ERR_TYPE = 4'd1;
  localparam [3:0] ERR_OPCODE = 4'd2;
  localparam [3:0] ERR_TIMEOUT = 4'd3;
  localparam [3:0] ERR_RESET_LOW = 4'd4;
  localparam [3:0] ERR_MRR = 4'd5;

  reg  [ 3:0] l_state;
  reg  [ 1:0] l_mode;
  reg  [ 5:0] l_pc;
  reg  [ 6:0] l_left;
  reg  [31:0] l_entry;
  reg         l_own;
  reg         l_req;
  reg  [ 1:0] l_cmd_valid;
  reg  [ 4:0] l_cmd_op;
  reg  [ 3:0] l_cmd_bank;
  reg  [17:0] l_cmd_arg;
  reg  [ 1:0] l_mrr_wait;
  reg  [23:0] l_count;
  reg  [ 1:0] l_init_start;
  reg  [ 1:0] l_init_seen_low;
  reg  [ 1:0] l_init_done;
  reg  [ 1:0] l_freq;
  reg  [ 1:0] l_upd_req;
  reg  [ 1:0] l_upd_done;
  reg         l_reset_n;
  reg         l_safe_step;
  reg  [ 1:0] l_init_ok;
  reg         l_blocked;
  reg         l_pin_hold;
  reg         l_mrr_late;
  reg  [ 5:0] l_last_pc;
  reg  [ 3:0] l_err_code;
  reg         init_pending;
  reg         retrain_pending;
  reg         tim_load_q;
  reg         sp_done_q;
  reg         sp_err_q;
  reg         ev_done_q;
  reg         ev_err_q;
  reg         ev_timeout_q;
  reg         ev_retrain_q;
  reg  [ 1:0] rebase;

  wire        drift_retrain;
  wire [ 1:0] mrr_stuck;
  wire [ 1:0] mrr_late;

  // entry decode
  wire [ 3:0] e_type = l_entry[PDC_CL_TYPE_MSB:PDC_CL_TYPE_LSB];
  wire [ 4:0] e_op = l_entry[PDC_CL_OP_MSB:PDC_CL_OP_LSB];
  wire [ 1:0] e_ch = l_entry[PDC_CL_CH_MSB:PDC_CL_CH_LSB];

  reg         e_op_ok;

  always @(*) begin
    case (e_op)
      PDC_OP_PREAB,
      PDC_OP_REFAB,
      PDC_OP_MRW1,
      PDC_OP_MRR,
      PDC_OP_MPC,
      PDC_OP_CAS,
      PDC_OP_SRE,
      PDC_OP_SRX:
      e_op_ok = 1'b1;
      default: e_op_ok = 1'b0;
    endcase
  end

  wire timed_out = (phy_limit != 24'd0) && (l_count >= phy_limit);
  wire mrr_timed_out = (mrr_limit != 16'd0) && (l_count >= {8'd0, mrr_limit});
  wire list_start = (l_state == L_IDLE) && !fc_active && (init_pending || retrain_pending);
  wire [1:0] mrr_to_list = ch_mrr_valid & l_mrr_wait;
  wire [1:0]  mrr_issued  = (l_state == L_CMD && l_cmd_op == PDC_OP_MRR) ? (l_cmd_valid & gseq_cmd_ready)
                                                                         : 2'b00;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l_state         <= L_IDLE;
      l_mode          <= MODE_INIT;
      l_pc            <= 6'd0;
      l_left          <= 7'd0;
      l_entry         <= 32'd0;
      l_own           <= 1'b0;
      l_req           <= 1'b0;
      l_cmd_valid     <= 2'b00;
      l_cmd_op        <= PDC_OP_NOP;
      l_cmd_bank      <= 4'd0;
      l_cmd_arg       <= 18'd0;
      l_mrr_wait      <= 2'b00;
      l_count         <= 24'd0;
      l_init_start    <= 2'b00;
      l_init_seen_low <= 2'b00;
      l_init_done     <= 2'b00;
      l_freq          <= 2'd0;
      l_upd_req       <= 2'b00;
      l_upd_done      <= 2'b00;
      l_reset_n       <= 1'b0;
      l_safe_step     <= 1'b0;
      l_init_ok       <= 2'b00;
      l_blocked       <= 1'b0;
      l_pin_hold      <= 1'b0;
      l_mrr_late      <= 1'b0;
      l_last_pc       <= 6'd0;
      l_err_code      <= 4'd0;
      init_pending    <= 1'b0;
      retrain_pending <= 1'b0;
      tim_load_q      <= 1'b0;
      sp_done_q       <= 1'b0;
      sp_err_q        <= 1'b0;
      ev_done_q       <= 1'b0;
      ev_err_q        <= 1'b0;
      ev_timeout_q    <= 1'b0;
      ev_retrain_q    <= 1'b0;
      rebase          <= 2'b00;
    end else begin
      tim_load_q   <= 1'b0;
      sp_done_q    <= 1'b0;
      sp_err_q     <= 1'b0;
      ev_done_q    <= 1'b0;
      ev_err_q     <= 1'b0;
      ev_timeout_q <= 1'b0;
      ev_retrain_q <= 1'b0;
      l_mrr_late   <= 1'b0;
      rebase       <= 2'b00;

      // requests wait here while another global sequence runs
      if (init_start) begin
        init_pending <= 1'b1;
      end
      if (retrain_req || drift_retrain) begin
        retrain_pending <= 1'b1;
      end

      // commands to the channels
      l_cmd_valid <= l_cmd_valid & ~gseq_cmd_ready;

      // MRR data of the list, expected from the issue pulse on
      l_mrr_wait  <= (l_mrr_wait | mrr_issued) & ~ch_mrr_valid;

      case (l_state)
        L_IDLE: begin
          l_count <= 24'd0;
          if (fc_list_start) begin
            l_mode     <= MODE_SP;
            l_pc       <= sp_first;
            l_left     <= sp_len;
            l_err_code <= 4'd0;
            l_state    <= L_FETCH;
          end else if (list_start) begin
            l_req      <= 1'b1;
            l_err_code <= 4'd0;
            if (init_pending) begin
              init_pending <= 1'b0;
              l_mode       <= MODE_INIT;
              l_pc         <= init_first;
              l_left       <= init_len;
              l_init_ok    <= 2'b00;
              tim_load_q   <= 1'b1;
            end else begin
              retrain_pending <= 1'b0;
              l_mode          <= MODE_RETRAIN;
              l_pc            <= retrain_first;
              l_left          <= retrain_len;
            end
            l_state <= L_REQ;
          end
        end

        // take both channels in one cycle once both are free and drained
        L_REQ: begin
          if ((&arb_gfree) && (&ch_drained)) begin
            l_own   <= 1'b1;
            l_state <= L_FETCH;
          end
        end

        L_FETCH: begin
          l_count <= 24'd0;
          if (l_left == 7'd0) begin
            l_state <= L_END;
          end else begin
            l_entry   <= list_data;
            l_last_pc <= l_pc;
            l_state   <= L_EXEC;
          end
        end

        L_EXEC: begin
          case (e_type)
            PDC_CL_TYPE_END: begin
              l_state <= L_END;
            end
            PDC_CL_TYPE_CMD: begin
              if (e_op_ok) begin
                l_cmd_valid <= e_ch;
                l_cmd_op <= e_op;
                l_cmd_bank <= l_entry[PDC_CL_BANK_MSB:PDC_CL_BANK_LSB];
                l_cmd_arg <= {
                  2'b00,
                  l_entry[PDC_CL_MA_MSB:PDC_CL_MA_LSB],
                  l_entry[PDC_CL_DATA_MSB:PDC_CL_DATA_LSB]
                };
                l_state <= L_CMD;
              end else begin
                l_err_code <= ERR_OPCODE;
                l_state    <= L_ERR;
              end
            end
            PDC_CL_TYPE_WAIT: begin
              l_state <= L_WAIT;
            end
            PDC_CL_TYPE_PHY_INIT: begin
              l_freq          <= l_entry[PDC_CL_FREQ_MSB:PDC_CL_FREQ_LSB];
              l_init_seen_low <= 2'b00;
              l_init_done     <= 2'b00;
              l_state         <= L_PHY;
            end
            PDC_CL_TYPE_TRAIN: begin
              l_upd_req  <= 2'b11;
              l_upd_done <= 2'b00;
              l_state    <= L_TRAIN;
            end
            PDC_CL_TYPE_RESET_PIN: begin
              l_reset_n <= l_entry[PDC_CL_VALUE_LSB];
              if (!l_entry[PDC_CL_VALUE_LSB]) begin
                l_pin_hold <= 1'b1;
              end
              l_state <= L_NEXT;
            end
            default: begin
              l_err_code <= ERR_TYPE;
              l_state    <= L_ERR;
            end
          endcase
        end

        L_CMD: begin
          if ((l_cmd_valid & ~gseq_cmd_ready) == 2'b00) begin
            if (l_cmd_op == PDC_OP_MRR) begin
              l_state <= L_MRR;
            end else begin
              l_state <= L_NEXT;
            end
          end
        end

        // Missing MRR data leaves the read tags out of step, so the channels stay held
        // until reset and a late burst still lands here.
        L_MRR: begin
          l_count <= l_count + 24'd1;
          if ((l_mrr_wait & ~ch_mrr_valid) == 2'b00) begin
            l_state <= L_NEXT;
          end else if (mrr_timed_out) begin
            l_err_code <= ERR_MRR;
            l_mrr_late <= 1'b1;
            sp_err_q   <= (l_mode == MODE_SP);
            l_state    <= L_BLOCKED;
          end
        end

        L_WAIT: begin
          l_count <= l_count + 24'd1;
          if (l_count >= l_entry[PDC_CL_WAIT_MSB:PDC_CL_WAIT_LSB]) begin
            l_state <= L_NEXT;
          end
        end

        // PHY init: frequency first, then init_start until init_complete has fallen and risen
        L_PHY: begin
          l_count         <= l_count + 24'd1;
          l_init_start    <= ~l_init_done;
          l_init_seen_low <= l_init_seen_low | (l_init_start & ~dfi_init_complete);
          l_init_done     <= l_init_done | (l_init_start & l_init_seen_low & dfi_init_complete);
          if (&l_init_done) begin
            l_init_start <= 2'b00;
            l_state      <= L_NEXT;
          end else if (timed_out) begin
            l_init_start <= 2'b00;
            l_err_code   <= ERR_TIMEOUT;
            l_state      <= L_ERR;
          end
        end

        // four-phase ctrlupd on both channels
        L_TRAIN: begin
          l_count    <= l_count + 24'd1;
          l_upd_req  <= l_upd_req & ~dfi_ctrlupd_ack;
          l_upd_done <= l_upd_done | (~l_upd_req & ~dfi_ctrlupd_ack);
          if (&l_upd_done) begin
            l_state <= L_NEXT;
          end else if (timed_out) begin
            l_upd_req  <= 2'b00;
            l_err_code <= ERR_TIMEOUT;
            l_state    <= L_ERR;
          end
        end

        L_NEXT: begin
          l_pc    <= l_pc + 6'd1;
          l_left  <= l_left - 7'd1;
          l_state <= L_FETCH;
        end

        // A reset pulse keeps traffic and refresh off the channels until the list that raised
        // the pin again has ended, so the refresh debt restarts at zero from this END. A list
        // that leaves the pin low holds them until a later list ends with it high.
        L_END: begin
          case (l_mode)
            MODE_INIT: begin
              l_init_ok  <= 2'b11;
              l_pin_hold <= !l_reset_n;
              ev_done_q  <= l_reset_n;
              ev_err_q   <= !l_reset_n;
              l_err_code <= l_reset_n ? 4'd0 : ERR_RESET_LOW;
              rebase     <= 2'b11;
            end
            MODE_RETRAIN: begin
              l_pin_hold   <= !l_reset_n;
              ev_retrain_q <= l_reset_n;
              ev_err_q     <= !l_reset_n;
              l_err_code   <= l_reset_n ? 4'd0 : ERR_RESET_LOW;
              rebase       <= 2'b11;
            end
            default: begin
              l_pin_hold <= !l_reset_n;
              sp_done_q  <= 1'b1;
            end
          endcase
          l_own   <= 1'b0;
          l_req   <= 1'b0;
          l_state <= L_IDLE;
        end

        // Illegal entries release the channels. A timeout keeps them, and an initialized
        // device is first put in self-refresh.
        L_ERR: begin
          ev_err_q <= 1'b1;
          if (l_err_code == ERR_TIMEOUT) begin
            ev_timeout_q <= (l_mode != MODE_SP);
          end
          if (l_mode == MODE_SP) begin
            sp_err_q <= 1'b1;
            l_state  <= L_IDLE;
          end else if (l_err_code != ERR_TIMEOUT) begin
            l_own   <= 1'b0;
            l_req   <= 1'b0;
            l_state <= L_IDLE;
          end else if (l_mode == MODE_RETRAIN) begin
            l_safe_step <= 1'b0;
            l_cmd_valid <= 2'b11;
            l_cmd_op    <= PDC_OP_PREAB;
            l_cmd_bank  <= 4'd0;
            l_cmd_arg   <= 18'd0;
            l_state     <= L_SAFE;
          end else begin
            l_state <= L_BLOCKED;
          end
        end

        L_SAFE: begin
          if ((l_cmd_valid & ~gseq_cmd_ready) == 2'b00) begin
            if (!l_safe_step) begin
              l_safe_step <= 1'b1;
              l_cmd_valid <= 2'b11;
              l_cmd_op    <= PDC_OP_SRE;
            end else begin
              l_state <= L_BLOCKED;
            end
          end
        end

        L_BLOCKED: begin
          l_blocked <= 1'b1;
        end

        default: begin
          l_state <= L_IDLE;
        end
      endcase
    end
  end

  assign list_addr       = l_pc;
  assign tim_load_init   = tim_load_q;
  assign fc_list_done    = sp_done_q;
  assign fc_list_err     = sp_err_q;
  assign gseq_req        = {2{l_req}};
  assign gseq_stop       = {2{l_req}};
  assign gseq_own        = {2{l_own}};
  assign gseq_cmd_valid  = l_cmd_valid;
  assign gseq_cmd_op     = {2{l_cmd_op}};
  assign gseq_cmd_bank   = {2{l_cmd_bank}};
  assign gseq_cmd_arg    = {2{l_cmd_arg}};
  assign dfi_init_start  = l_init_start;
  assign dfi_frequency   = l_freq;
  assign phy_init_busy   = (l_state == L_PHY);
  assign dfi_ctrlupd_req = l_upd_req;
  assign dfi_reset_n     = {2{l_reset_n}};
  assign ch_init_done    = l_init_ok;
  assign ch_run          = l_init_ok & ~({2{l_pin_hold || !l_reset_n}} | mrr_stuck);
  assign list_busy       = (l_state != L_IDLE) && (l_mode != MODE_SP);
  assign ch_blocked      = l_blocked || (|mrr_stuck);
  assign list_pc         = l_last_pc;
  assign list_err_code   = l_err_code;
  assign ev_list_done    = ev_done_q;
  assign ev_list_err     = ev_err_q;
  assign ev_phy_timeout  = ev_timeout_q;
  assign ev_mrr_timeout  = l_mrr_late || (|mrr_late);
  assign ev_retrain_done = ev_retrain_q;

  // MRR results of the list
  reg [ 1:0] mrr_valid_q;
  reg [15:0] mrr_data_q;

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
  assign mrr_ma    = {2{l_cmd_arg[15:8]}};
  assign mrr_data  = mrr_data_q;

  // interval timers, shared by both channels
  reg [23:0] zq_timer;
  reg [23:0] mr4_timer;
  reg [23:0] osc_timer;

  wire timers_on = |l_init_ok;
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

  // periodic engine per channel
  localparam [2:0] P_IDLE = 3'd0;
  localparam [2:0] P_REQ = 3'd1;
  localparam [2:0] P_SEND = 3'd2;
  localparam [2:0] P_WAIT = 3'd3;
  localparam [2:0] P_DATA = 3'd4;
  localparam [2:0] P_CHECK = 3'd5;
  localparam [2:0] P_STUCK = 3'd6;

  localparam [1:0] TASK_ZQ = 2'd0;
  localparam [1:0] TASK_MR4 = 2'd1;
  localparam [1:0] TASK_OSC = 2'd2;

  // Waits are counted in cycles from the issue pulse. The nCK value is halved and rounded up,
  // plus one cycle because the pulse comes with the command on the scheduler's outputs.
  wire [15:0] zq_wait = {1'b0, tzqcal[15:1]} + {15'd0, tzqcal[0]} + 16'd1;
  wire [15:0] osc_wait = {1'b0, toscrun[15:1]} + {15'd0, toscrun[0]} + 16'd1;

  wire [ 1:0] drift_retrain_ch;

  genvar gc;
  generate
    for (gc = 0; gc < 2; gc = gc + 1) begin : g_periodic
      reg  [ 2:0] p_state;
      reg  [ 1:0] p_task;
      reg         p_phase;
      reg  [ 1:0] p_step;
      reg         p_req;
      reg         p_valid;
      reg  [ 4:0] p_op;
      reg  [17:0] p_arg;
      reg  [15:0] p_wait;
      reg  [ 1:0] p_expect;
      reg         p_got;
      reg  [15:0] p_osc;
      reg  [15:0] p_base;
      reg         p_base_ok;
      reg         p_run_stale;
      reg         zq_due;
      reg         mr4_due;
      reg         osc_due;
      reg         mr4_valid_q;
      reg  [ 2:0] mr4_code_q;
      reg         drift_q;
      reg         retrain_q;
      reg  [15:0] p_count;
      reg         p_late_q;

      wire        run_ok = ch_run[gc] && !l_blocked;
      wire        mrr_in = ch_mrr_valid[gc] && !l_mrr_wait[gc];
      wire [ 7:0] mrr_byte = ch_mrr_data[gc*8+:8];
      wire [15:0] drift = (p_osc >= p_base) ? (p_osc - p_base) : (p_base - p_osc);
      wire        last_cmd = (p_task != TASK_OSC) || !p_phase || (p_step == 2'd2);
      wire        mrr_sent = p_valid && pseq_cmd_ready[gc] && (p_op == PDC_OP_MRR);
      wire        mrr_take = mrr_in && (p_expect != 2'd0);
      wire [ 1:0] p_expect_next = p_expect + {1'b0, mrr_sent} - {1'b0, mrr_take};

      // command table
      reg  [ 4:0] step_op;
      reg  [17:0] step_arg;

      always @(*) begin
        step_op  = PDC_OP_MPC;
        step_arg = 18'd0;
        case (p_task)
          TASK_ZQ: begin
            step_arg = {10'd0, p_phase ? PDC_MPC_ZQ_LATCH : PDC_MPC_ZQ_START};
          end
          TASK_MR4: begin
            step_op  = PDC_OP_MRR;
            step_arg = {2'b00, PDC_MR_REFRESH_RATE, 8'd0};
          end
          default: begin
            if (!p_phase) begin
              step_arg = {10'd0, PDC_MPC_OSC_START};
            end else if (p_step == 2'd0) begin
              step_arg = {10'd0, PDC_MPC_OSC_STOP};
            end else begin
              step_op  = PDC_OP_MRR;
              step_arg = {2'b00, (p_step == 2'd1) ? PDC_MR_OSC_LSB : PDC_MR_OSC_MSB, 8'd0};
            end
          end
        endcase
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          p_state     <= P_IDLE;
          p_task      <= TASK_ZQ;
          p_phase     <= 1'b0;
          p_step      <= 2'd0;
          p_req       <= 1'b0;
          p_valid     <= 1'b0;
          p_op        <= PDC_OP_NOP;
          p_arg       <= 18'd0;
          p_wait      <= 16'd0;
          p_expect    <= 2'd0;
          p_got       <= 1'b0;
          p_osc       <= 16'd0;
          p_base      <= 16'd0;
          p_base_ok   <= 1'b0;
          p_run_stale <= 1'b0;
          zq_due      <= 1'b0;
          mr4_due     <= 1'b0;
          osc_due     <= 1'b0;
          mr4_valid_q <= 1'b0;
          mr4_code_q  <= 3'd0;
          drift_q     <= 1'b0;
          retrain_q   <= 1'b0;
          p_count     <= 16'd0;
          p_late_q    <= 1'b0;
        end else begin
          mr4_valid_q <= 1'b0;
          drift_q     <= 1'b0;
          retrain_q   <= 1'b0;
          p_late_q    <= 1'b0;

          if (!run_ok) begin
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
          if (rebase[gc]) begin
            p_base_ok   <= 1'b0;
            p_run_stale <= (p_task == TASK_OSC) && ((p_state == P_WAIT) || p_phase);
          end

          // readout bytes come back in command order, MR35 first
          p_expect <= p_expect_next;
          if (mrr_take) begin
            p_got <= 1'b1;
            if (p_task == TASK_MR4) begin
              mr4_valid_q <= 1'b1;
              mr4_code_q  <= mrr_byte[2:0];
            end else if (!p_got) begin
              p_osc[7:0] <= mrr_byte;
            end else begin
              p_osc[15:8] <= mrr_byte;
            end
          end

          case (p_state)
            P_IDLE: begin
              p_phase     <= 1'b0;
              p_step      <= 2'd0;
              p_got       <= 1'b0;
              p_run_stale <= 1'b0;
              if (run_ok && zq_due) begin
                zq_due  <= 1'b0;
                p_task  <= TASK_ZQ;
                p_req   <= 1'b1;
                p_state <= P_REQ;
              end else if (run_ok && mr4_due) begin
                mr4_due <= 1'b0;
                p_task  <= TASK_MR4;
                p_req   <= 1'b1;
                p_state <= P_REQ;
              end else if (run_ok && osc_due) begin
                osc_due <= 1'b0;
                p_task  <= TASK_OSC;
                p_req   <= 1'b1;
                p_state <= P_REQ;
              end
            end

            P_REQ: begin
              if (pseq_gnt[gc]) begin
                p_valid <= 1'b1;
                p_op    <= step_op;
                p_arg   <= step_arg;
                p_state <= P_SEND;
              end
            end

            P_SEND: begin
              if (pseq_cmd_ready[gc]) begin
                p_valid <= 1'b0;
                if (!last_cmd) begin
                  p_step  <= p_step + 2'd1;
                  p_state <= P_REQ;
                end else begin
                  p_wait <= (p_task == TASK_ZQ) ? zq_wait : osc_wait;
                  if ((p_task == TASK_MR4) || (p_task == TASK_OSC && p_phase)) begin
                    p_state <= P_DATA;
                  end else if (p_phase) begin
                    p_req   <= 1'b0;
                    p_state <= P_IDLE;
                  end else begin
                    p_req   <= 1'b0;
                    p_state <= P_WAIT;
                  end
                end
              end
            end

            // Between the two halves of ZQ and of the oscillator run the channel goes back
            // to traffic.
            P_WAIT: begin
              if (p_wait == 16'd0) begin
                p_phase <= 1'b1;
                p_step  <= 2'd0;
                p_req   <= 1'b1;
                p_state <= P_REQ;
              end else begin
                p_wait <= p_wait - 16'd1;
              end
            end

            // Read data is paired with tags in issue order, so a port read behind a lost MRR
            // would take its burst. We keep the grant until the data is in or the limit has
            // passed. After a timeout ch_run holds the channel instead.
            P_DATA: begin
              p_count <= p_count + 16'd1;
              if (p_expect_next == 2'd0) begin
                p_count <= 16'd0;
                p_req   <= 1'b0;
                p_state <= (p_task == TASK_OSC) ? P_CHECK : P_IDLE;
              end else if ((mrr_limit != 16'd0) && (p_count >= mrr_limit)) begin
                p_late_q <= 1'b1;
                p_req    <= 1'b0;
                p_state  <= P_STUCK;
              end
            end

            P_STUCK: begin
              p_state <= P_STUCK;
            end

            P_CHECK: begin
              if (p_run_stale) begin
                p_run_stale <= 1'b0;
              end else if (!p_base_ok) begin
                p_base    <= p_osc;
                p_base_ok <= 1'b1;
              end else if (drift > osc_thresh) begin
                drift_q   <= 1'b1;
                retrain_q <= retrain_en;
              end
              p_state <= P_IDLE;
            end

            default: begin
              p_state <= P_IDLE;
            end
          endcase
        end
      end

      assign pseq_req[gc]            = p_req;
      assign pseq_cmd_valid[gc]      = p_valid;
      assign pseq_cmd_op[gc*5+:5]    = p_op;
      assign pseq_cmd_bank[gc*4+:4]  = 4'd0;
      assign pseq_cmd_arg[gc*18+:18] = p_arg;
      assign ch_mr4_valid[gc]        = mr4_valid_q;
      assign ch_mr4_code[gc*3+:3]    = mr4_code_q;
      assign ev_osc_drift[gc]        = drift_q;
      assign drift_retrain_ch[gc]    = retrain_q;
      assign mrr_stuck[gc]           = (p_state == P_STUCK);
      assign mrr_late[gc]            = p_late_q;
    end
  endgenerate

  assign drift_retrain = |drift_retrain_ch;

endmodule
