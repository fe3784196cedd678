`include "pdc_widths.vh"

// Refresh debt and refresh requests of one channel
//
// The debt counts per-bank refreshes owed. It gains one every TREFIPB nCK, scaled by the
// REF_RATE entry of the last MR4 code, and loses one per REFpb and a round per REFab seen on
// the command bus, whoever sent it. Requests go to the scheduler with a target bank, chosen
// among the banks not yet refreshed in the round, and an urgency, and the debt is carried while
// the device refreshes itself. A REFab of a command list waits for ref_list_room, which keeps
// every bank of the device at or above -8.
module pdc_refresh #(
  parameter integer DEBT_W = 11
) (
  input  wire                          clk,
  input  wire                          rst_n,
  input  wire [`PDC_CFG_W-1:0]         cfg,
  input  wire [`PDC_TV_W-1:0]          tim,
  input  wire                          ch_init_done,
  input  wire [1:0]                    pwr_state,
  input  wire                          ref_hurry,
  input  wire                          ref_seq_wait,
  input  wire                          ref_clk_chg,

  // temperature
  input  wire                          ch_mr4_valid,
  input  wire [`PDC_MR4_CODE_W-1:0]    ch_mr4_code,

  input  wire                          ref_mr4_issue,

  // bank state for the choice of target
  input  wire [`PDC_NUM_BANKS-1:0]     ref_open,
  input  wire [`PDC_NUM_BANKS-1:0]     ref_hit,
  input  wire [`PDC_NUM_BANKS-1:0]     ref_miss,

  // refreshes on the command bus
  input  wire                          ref_pb_done,
  input  wire                          ref_pb_issue,
  input  wire [`PDC_BANK_W-1:0]        ref_pb_bank,
  input  wire                          ref_ab_issue,
  input  wire                          ref_ab_done,

  // requests to the pick
  output reg                           ref_pb_want,
  output reg                           ref_ab_want,
  output reg  [`PDC_BANK_W-1:0]        ref_bank,
  output reg                           ref_pair,
  output reg                           ref_urgent,
  output reg                           ref_park,
  output reg                           ref_positive,
  output reg                           ref_list_room,

  // status
  output reg                           ref_seq_ok,
  output reg                           ref_due,
  output reg                           ref_overflow,
  output reg                           mr4_alarm,
  output reg  signed [DEBT_W-1:0]      ref_debt
);

`include "pdc_params.vh"
`include "pdc_regmap.vh"

  localparam integer CREDIT_W  = PDC_CFG_REF_CTRL_POSTPONE_MSB - PDC_CFG_REF_CTRL_POSTPONE_LSB + 1;
  localparam integer RATE_W    = PDC_CFG_REF_RATE_TABLE_MSB - PDC_CFG_REF_RATE_TABLE_LSB + 1;
  localparam integer REFI_W    = PDC_TV_TREFIPB_MSB - PDC_TV_TREFIPB_LSB + 1;
  localparam integer RATE_SEL_W = 4;
  localparam integer FRAC_W     = 3;
  localparam integer INTERVAL_W = REFI_W + 3 + FRAC_W;
  localparam integer REMAIN_W   = INTERVAL_W + 2;
  localparam integer QUOTIENT_W = INTERVAL_W + 1;
  localparam integer PRODUCT_W  = INTERVAL_W + REFI_W + 1;
  localparam integer MR4_AGE_W  = 7;

  // The MRR report comes a cycle after the MRR, which counts as the first cycle at the new rate.
  localparam [MR4_AGE_W-1:0] MR4_AGE_START = 2;

  // The interval clock counts eighths of an nCK and moves by one cycle, two nCK. The device
  // divides its TREFI exactly, and an odd TREFIPB halved to whole nCK would tick faster than the
  // device and walk a pulled-in debt down.
  localparam signed [REMAIN_W-1:0] CYCLE_NCK = 2 << FRAC_W;
  localparam signed [REMAIN_W-1:0] REMAIN_ZERO = 0;

  // power states in which the device refreshes itself
  localparam [1:0] ST_ACTIVE = 2'd0;
  localparam [1:0] ST_SR     = 2'd2;
  localparam [1:0] ST_DS     = 2'd3;

  wire                      cfg_en       = cfg[PDC_CFG_REF_CTRL_EN_LSB];
  wire                      cfg_pb_en    = cfg[PDC_CFG_REF_CTRL_PB_EN_LSB];
  wire                      cfg_pair     = cfg[PDC_CFG_REF_CTRL_PAIR_LSB];
  wire [CREDIT_W-1:0]       cfg_postpone = cfg[PDC_CFG_REF_CTRL_POSTPONE_MSB:PDC_CFG_REF_CTRL_POSTPONE_LSB];
  wire [CREDIT_W-1:0]       cfg_pullin   = cfg[PDC_CFG_REF_CTRL_PULLIN_MSB:PDC_CFG_REF_CTRL_PULLIN_LSB];
  wire [CREDIT_W-1:0]       cfg_ab_thr   = cfg[PDC_CFG_REF_CTRL_AB_THRESH_MSB:PDC_CFG_REF_CTRL_AB_THRESH_LSB];
  wire [CREDIT_W-1:0]       cfg_urgent   = cfg[PDC_CFG_REF_CTRL2_URGENT_MSB:PDC_CFG_REF_CTRL2_URGENT_LSB];
  wire [`PDC_MR4_CODE_W-1:0] cfg_alarm    =
    cfg[PDC_CFG_REF_CTRL2_ALARM_CODE_MSB:PDC_CFG_REF_CTRL2_ALARM_CODE_LSB];
  wire [CREDIT_W-1:0]       cfg_seq_debt = cfg[PDC_CFG_REF_CTRL2_SEQ_DEBT_MSB:PDC_CFG_REF_CTRL2_SEQ_DEBT_LSB];
  wire [RATE_W-1:0]         cfg_rate     = cfg[PDC_CFG_REF_RATE_TABLE_MSB:PDC_CFG_REF_RATE_TABLE_LSB];
  wire [REFI_W-1:0]         tim_refipb   = tim[PDC_TV_TREFIPB_MSB:PDC_TV_TREFIPB_LSB];

  wire ref_running = cfg_en && ch_init_done;

  // interval for the last MR4 code
  // A new code counts from the cycle after its data arrives. The device took it at the MRR and
  // the channel sends no refresh while the read is out, so the extra cycle costs nothing, and
  // the table entry is registered to keep the MR4 port out of the rescale below. The entry is
  // held while a new TREFIPB is being rescaled, so the correction and the clock share one rate.
  reg  [`PDC_MR4_CODE_W-1:0] ref_code_q;
  reg  [RATE_SEL_W-1:0]     ref_rate_q;
  reg  [2:0]                ref_exp_q;
  reg  [REFI_W-1:0]         ref_refipb_q;
  reg                       ref_handshake_q;
  wire                      ref_scale_busy;
  wire [`PDC_MR4_CODE_W-1:0] ref_code_nxt = ch_mr4_valid ? ch_mr4_code : ref_code_q;
  wire [RATE_SEL_W-1:0]     ref_rate = ref_rate_q;
  wire                      unused_rate = ref_rate[2];

  // power of two of the interval against TREFIPB, biased by 3 so that it stays positive
  wire [2:0]                ref_exp_nxt = ref_rate[3] ? 3'd3 + {1'b0, ref_rate[1:0]} :
                                                        3'd3 - {1'b0, ref_rate[1:0]};
  wire [INTERVAL_W-1:0]     ref_refipb_frac = {3'd0, tim_refipb, {FRAC_W{1'b0}}};
  wire [INTERVAL_W-1:0]     ref_interval = ref_rate[3] ? (ref_refipb_frac << ref_rate[1:0]) :
                                                         (ref_refipb_frac >> ref_rate[1:0]);

  // interval clock, 2 nCK a cycle, stopped while the device refreshes itself
  wire ref_counting = ref_running && (pwr_state != ST_SR) && (pwr_state != ST_DS);

  // The switch's own timing load comes after the frequency handshake has begun, and only
  // there does the device start a new TREFI. Any other load of TREFIPB is rescaled.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_code_q      <= {`PDC_MR4_CODE_W{1'b0}};
      ref_rate_q      <= {RATE_SEL_W{1'b0}};
      ref_exp_q       <= 3'd3;
      ref_refipb_q    <= {REFI_W{1'b0}};
      ref_handshake_q <= 1'b0;
      mr4_alarm       <= 1'b0;
    end else begin
      ref_code_q      <= ref_code_nxt;
      if (!ref_scale_busy) begin
        ref_rate_q    <= cfg_rate[{ref_code_nxt, 2'b00} +: RATE_SEL_W];
      end
      ref_exp_q       <= ref_exp_nxt;
      ref_refipb_q    <= tim_refipb;
      ref_handshake_q <= ref_clk_chg || (ref_handshake_q && !ref_counting);
      mr4_alarm       <= ch_mr4_valid && (ch_mr4_code > cfg_alarm);
    end
  end

  // Rescale what is left of the interval as the device does. A new rate keeps the share of
  // the interval already run, which is a shift because every rate is a power of two of
  // TREFIPB, rounded up when the interval gets shorter. A new TREFIPB in a switch starts a new
  // interval, and we drop the ticks of the round under way from the debt. Any other new
  // TREFIPB keeps the share too, by the correction below.
  reg  signed [REMAIN_W-1:0] ref_remain_q;
  wire                  ref_new_refipb = (tim_refipb != ref_refipb_q);
  wire                  ref_restart    = ref_new_refipb && ref_handshake_q;
  wire                  ref_rescale    = ref_new_refipb && !ref_handshake_q && ref_running;
  wire                  ref_shorter  = ref_exp_nxt < ref_exp_q;
  wire [2:0]            ref_up       = ref_shorter ? 3'd0 : ref_exp_nxt - ref_exp_q;
  wire [2:0]            ref_down     = ref_shorter ? ref_exp_q - ref_exp_nxt : 3'd0;
  wire signed [REMAIN_W-1:0] ref_round_up = $signed(({{(REMAIN_W-1){1'b0}}, 1'b1} << ref_down) -
                                                    {{(REMAIN_W-1){1'b0}}, 1'b1});
  wire signed [REMAIN_W-1:0] ref_remain_scaled =
    ref_shorter ? ((ref_remain_q + ref_round_up) >>> ref_down) : (ref_remain_q <<< ref_up);
  wire signed [REMAIN_W-1:0] ref_interval_s = $signed({2'b00, ref_interval});
  wire signed [REMAIN_W-1:0] ref_remain_now =
    ref_restart                  ? ref_interval_s :
    (ref_exp_nxt != ref_exp_q)   ? ref_remain_scaled : ref_remain_q;
  wire ref_tick = ref_counting && (ref_remain_now <= CYCLE_NCK);

  // correction of a rescaled TREFIPB
  // The clock runs on from the old remainder with the new interval, while the remainder the
  // device keeps (old remainder times new TREFIPB over old, rounded up) is worked out one bit
  // a cycle. The difference is then added in one cycle, so every tick that fell early or late
  // in between is made up, at most one a cycle, and the count is the device's from there on.
  localparam [2:0] SCALE_IDLE  = 3'd0;
  localparam [2:0] SCALE_MUL   = 3'd1;
  localparam [2:0] SCALE_DIV   = 3'd2;
  localparam [2:0] SCALE_SUM   = 3'd3;
  localparam [2:0] SCALE_APPLY = 3'd4;
  localparam integer MUL_STEPS = REFI_W - 1;
  localparam integer DIV_STEPS = QUOTIENT_W - 1;
  localparam [4:0]   MUL_LAST  = MUL_STEPS[4:0];
  localparam [4:0]   DIV_LAST  = DIV_STEPS[4:0];

  reg  [2:0]                ref_scale_state;
  reg  [4:0]                ref_scale_count;
  reg  [INTERVAL_W-1:0]     ref_scale_base;
  reg  [REFI_W-1:0]         ref_scale_new;
  reg  [REFI_W-1:0]         ref_scale_old;
  reg  [PRODUCT_W-1:0]      ref_scale_product;
  reg  [REFI_W:0]           ref_scale_rest;
  reg  signed [REMAIN_W-1:0] ref_scale_delta;

  wire [INTERVAL_W-1:0]     ref_scale_start = ref_remain_now[REMAIN_W-1] ? {INTERVAL_W{1'b0}} :
                                                                           ref_remain_now[INTERVAL_W-1:0];
  wire [PRODUCT_W-1:0]      ref_scale_sum = {ref_scale_product[PRODUCT_W-2:0], 1'b0} +
                                            (ref_scale_new[REFI_W-1] ?
                                             {{(PRODUCT_W-INTERVAL_W){1'b0}}, ref_scale_base} :
                                             {PRODUCT_W{1'b0}});
  wire [REFI_W+1:0]         ref_scale_trial = {ref_scale_rest, ref_scale_product[QUOTIENT_W-1]};
  wire                      ref_scale_fits  = ref_scale_trial >= {2'b00, ref_scale_old};
  wire [QUOTIENT_W-1:0]     ref_scale_quotient = ref_scale_product[QUOTIENT_W-1:0];
  wire                      ref_scale_apply = (ref_scale_state == SCALE_APPLY) && !ref_tick &&
                                              !ref_restart && !ref_rescale;
  wire                      ref_mr4_apply;
  wire signed [REMAIN_W-1:0] ref_mr4_delta;
  wire signed [REMAIN_W-1:0] ref_apply_delta = (ref_scale_state == SCALE_APPLY) ? ref_scale_delta :
                                                                                ref_mr4_delta;

  assign ref_scale_busy = (ref_scale_state != SCALE_IDLE) || ref_rescale;

  // The dividend's upper bits seed the remainder, which is below the old TREFIPB because the
  // quotient fits QUOTIENT_W bits. The quotient bits shift into the low end of the product.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_scale_state   <= SCALE_IDLE;
      ref_scale_count   <= 5'd0;
      ref_scale_base    <= {INTERVAL_W{1'b0}};
      ref_scale_new     <= {REFI_W{1'b0}};
      ref_scale_old     <= {REFI_W{1'b0}};
      ref_scale_product <= {PRODUCT_W{1'b0}};
      ref_scale_rest    <= {(REFI_W+1){1'b0}};
      ref_scale_delta   <= {REMAIN_W{1'b0}};
    end else if (!ref_running || ref_restart) begin
      ref_scale_state   <= SCALE_IDLE;
    end else if (ref_rescale) begin
      ref_scale_state   <= SCALE_MUL;
      ref_scale_count   <= 5'd0;
      ref_scale_base    <= ref_scale_start;
      ref_scale_new     <= tim_refipb;
      ref_scale_old     <= ref_refipb_q;
      ref_scale_product <= {PRODUCT_W{1'b0}};
    end else begin
      case (ref_scale_state)
        SCALE_MUL: begin
          ref_scale_product <= ref_scale_sum;
          ref_scale_new     <= {ref_scale_new[REFI_W-2:0], 1'b0};
          ref_scale_count   <= ref_scale_count + 5'd1;
          if (ref_scale_count == MUL_LAST) begin
            ref_scale_count <= 5'd0;
            ref_scale_rest  <= {1'b0, ref_scale_sum[PRODUCT_W-1:QUOTIENT_W]};
            ref_scale_state <= SCALE_DIV;
          end
        end

        SCALE_DIV: begin
          ref_scale_rest    <= ref_scale_fits ? ref_scale_trial[REFI_W:0] - {1'b0, ref_scale_old} :
                                                ref_scale_trial[REFI_W:0];
          ref_scale_product <= {ref_scale_product[PRODUCT_W-2:0], ref_scale_fits};
          ref_scale_count   <= ref_scale_count + 5'd1;
          if (ref_scale_count == DIV_LAST) begin
            ref_scale_state <= SCALE_SUM;
          end
        end

        SCALE_SUM: begin
          ref_scale_delta <= $signed({1'b0, ref_scale_quotient}) +
                             $signed({{(REMAIN_W-1){1'b0}}, ref_scale_rest != {(REFI_W+1){1'b0}}}) -
                             $signed({2'b00, ref_scale_base});
          ref_scale_state <= SCALE_APPLY;
        end

        SCALE_APPLY: begin
          if (ref_scale_apply) begin
            ref_scale_state <= SCALE_IDLE;
          end
        end

        default: begin
          ref_scale_state <= SCALE_IDLE;
        end
      endcase
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_remain_q <= {REMAIN_W{1'b0}};
    end else if (!ref_running) begin
      ref_remain_q <= ref_interval_s;
    end else if (ref_tick) begin
      ref_remain_q <= ref_remain_now + ref_interval_s - CYCLE_NCK;
    end else if (ref_scale_apply || ref_mr4_apply) begin
      ref_remain_q <= ref_remain_q + ref_apply_delta - (ref_counting ? CYCLE_NCK : REMAIN_ZERO);
    end else if (ref_counting) begin
      ref_remain_q <= ref_remain_now - CYCLE_NCK;
    end else begin
      ref_remain_q <= ref_remain_now;
    end
  end

  // new code from the clock of its MRR
  // The device takes a new rate at the MRR of MR4, and we only learn the code with its data,
  // k cycles later. The scheduler reports the MRR a cycle after it went out. Once the new entry
  // is in force we move the remainder by what those k cycles would have been worth at the new
  // rate, 16k eighths times the change of scale less 16k, as if the rate had changed at the MRR.
  // A read whose data has not come back after 127 cycles was lost, and we drop it.
  reg                         ref_mr4_out_q;
  reg                         ref_mr4_back_q;
  reg  [MR4_AGE_W-1:0]        ref_mr4_age_q;
  reg  [MR4_AGE_W-1:0]        ref_mr4_span_q;
  reg                         ref_mr4_span_ok_q;
  reg                         ref_mr4_fix_q;
  reg  signed [REMAIN_W-1:0]  ref_mr4_delta_q;

  wire ref_mr4_take = ref_mr4_out_q && (ch_mr4_valid || ref_mr4_back_q) && !ref_scale_busy;
  wire [MR4_AGE_W-1:0] ref_mr4_age_inc = (&ref_mr4_age_q) ? ref_mr4_age_q :
                                         ref_mr4_age_q + {{(MR4_AGE_W-1){1'b0}}, 1'b1};
  wire signed [REMAIN_W-1:0] ref_mr4_worth =
    $signed({{(REMAIN_W-MR4_AGE_W-4){1'b0}}, ref_mr4_span_q, 4'b0000});
  wire signed [REMAIN_W-1:0] ref_mr4_scaled = ref_shorter ? (ref_mr4_worth >>> ref_down) :
                                                            (ref_mr4_worth <<< ref_up);

  assign ref_mr4_delta = ref_mr4_delta_q;
  assign ref_mr4_apply = ref_mr4_fix_q && !ref_tick && !ref_restart && !ref_rescale &&
                         !ref_scale_apply && (ref_scale_state == SCALE_IDLE) &&
                         (ref_exp_nxt == ref_exp_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_mr4_out_q     <= 1'b0;
      ref_mr4_back_q    <= 1'b0;
      ref_mr4_age_q     <= {MR4_AGE_W{1'b0}};
      ref_mr4_span_q    <= {MR4_AGE_W{1'b0}};
      ref_mr4_span_ok_q <= 1'b0;
      ref_mr4_fix_q     <= 1'b0;
      ref_mr4_delta_q   <= {REMAIN_W{1'b0}};
    end else if (!ref_running || ref_restart) begin
      ref_mr4_out_q     <= 1'b0;
      ref_mr4_back_q    <= 1'b0;
      ref_mr4_span_ok_q <= 1'b0;
      ref_mr4_fix_q     <= 1'b0;
    end else begin
      // age of the read, counted from its MRR
      if (ref_mr4_issue) begin
        ref_mr4_out_q  <= 1'b1;
        ref_mr4_back_q <= 1'b0;
        ref_mr4_age_q  <= MR4_AGE_START;
      end else if (ref_mr4_take) begin
        ref_mr4_out_q  <= 1'b0;
        ref_mr4_back_q <= 1'b0;
      end else if (ref_mr4_out_q) begin
        ref_mr4_out_q  <= !(&ref_mr4_age_q);
        ref_mr4_back_q <= ref_mr4_back_q || ch_mr4_valid;
        ref_mr4_age_q  <= ref_mr4_age_inc;
      end

      // The entry is loaded in the take cycle and its scale shows a cycle later.
      ref_mr4_span_ok_q <= ref_mr4_take;
      if (ref_mr4_take) begin
        ref_mr4_span_q <= ref_mr4_age_inc;
      end
      if (ref_mr4_span_ok_q) begin
        ref_mr4_delta_q <= ref_mr4_scaled - ref_mr4_worth;
        ref_mr4_fix_q   <= (ref_exp_nxt != ref_exp_q);
      end else if (ref_mr4_apply) begin
        ref_mr4_fix_q   <= 1'b0;
      end
    end
  end

  // The debt takes each tick a cycle after the clock, to keep the rescale above out of the
  // debt's path. The round count moves with it, so a dropped round and the debt agree.
  reg ref_tick_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_tick_q <= 1'b0;
    end else begin
      ref_tick_q <= ref_tick;
    end
  end

  // ticks counted in the current round
  reg  [PDC_BANK_W-1:0] ref_phase_q;
  wire [PDC_BANK_W-1:0] ref_phase_last = cfg_pair ? {1'b0, {(PDC_BANK_W-1){1'b1}}} :
                                                    {PDC_BANK_W{1'b1}};
  reg                   ref_restart_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_restart_q <= 1'b0;
      ref_phase_q   <= {PDC_BANK_W{1'b0}};
    end else if (!ref_running) begin
      ref_restart_q <= 1'b0;
      ref_phase_q   <= {PDC_BANK_W{1'b0}};
    end else begin
      ref_restart_q <= ref_restart;
      if (ref_restart_q) begin
        ref_phase_q <= {PDC_BANK_W{1'b0}};
      end else if (ref_tick_q) begin
        ref_phase_q <= (ref_phase_q >= ref_phase_last) ? {PDC_BANK_W{1'b0}} :
                                                         ref_phase_q + {{(PDC_BANK_W-1){1'b0}}, 1'b1};
      end
    end
  end

  // debt
  localparam signed [DEBT_W-1:0] DEBT_ZERO = 0;
  localparam signed [DEBT_W-1:0] DEBT_ONE = 1;
  localparam signed [DEBT_W-1:0] ROUND_PAIR = DEBT_ONE <<< (PDC_BANK_W - 1);
  localparam signed [DEBT_W-1:0] ROUND_FULL = DEBT_ONE <<< PDC_BANK_W;

  wire signed [DEBT_W-1:0] ref_round    = cfg_pair ? ROUND_PAIR : ROUND_FULL;
  wire signed [DEBT_W-1:0] ref_postpone = $signed({{(DEBT_W-CREDIT_W){1'b0}}, cfg_postpone});
  wire signed [DEBT_W-1:0] ref_pullin   = -$signed({{(DEBT_W-CREDIT_W){1'b0}}, cfg_pullin});
  wire signed [DEBT_W-1:0] ref_urgent_at = $signed({{(DEBT_W-CREDIT_W){1'b0}}, cfg_urgent});
  wire signed [DEBT_W-1:0] ref_ab_at    = $signed({{(DEBT_W-CREDIT_W){1'b0}}, cfg_ab_thr});
  wire signed [DEBT_W-1:0] ref_seq_debt = $signed({{(DEBT_W-CREDIT_W){1'b0}}, cfg_seq_debt});
  wire signed [DEBT_W-1:0] ref_paid     = (ref_ab_done ? ref_round : DEBT_ZERO) +
                                          (ref_pb_done ? DEBT_ONE : DEBT_ZERO);
  wire signed [DEBT_W-1:0] ref_dropped  = ref_restart_q ?
                                          $signed({{(DEBT_W-PDC_BANK_W){1'b0}}, ref_phase_q}) :
                                          DEBT_ZERO;
  wire signed [DEBT_W-1:0] ref_debt_sum = ref_debt + (ref_tick_q ? DEBT_ONE : DEBT_ZERO) -
                                          ref_paid - ref_dropped;

  // A debt past POSTPONE is flagged and kept, not clipped, because the device still owes every
  // interval that passed and a clipped debt would never be paid back.
  localparam signed [DEBT_W-1:0] DEBT_MAX = {1'b0, {(DEBT_W-1){1'b1}}};

  wire                     ref_top      = (ref_debt == DEBT_MAX) && ref_tick_q;
  wire signed [DEBT_W-1:0] ref_debt_nxt = ref_top ? DEBT_MAX - ref_paid - ref_dropped :
                                                    ref_debt_sum;
  wire                     ref_over     = ref_debt_nxt > ref_postpone;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_debt     <= {DEBT_W{1'b0}};
      ref_overflow <= 1'b0;
    end else if (!ref_running) begin
      ref_debt     <= {DEBT_W{1'b0}};
      ref_overflow <= 1'b0;
    end else begin
      ref_debt     <= ref_debt_nxt;
      ref_overflow <= ref_over;
    end
  end

  // banks refreshed in the current round
  // A REFpb may go to any bank (or pair) not yet refreshed in the round, and the round ends
  // when no bank (or pair) is left. A REFab refreshes every bank once and leaves the round as
  // it is, so the banks left still come first and no bank gets two refreshes ahead of another.
  // Banks are marked from the command bus, so a list REFpb counts as well.
  localparam integer BANKS = PDC_NUM_BANKS;
  localparam [PDC_BANK_W-1:0] PAIR_XOR = {1'b1, {(PDC_BANK_W-1){1'b0}}};

  reg  [BANKS-1:0] ref_done_q;
  wire [BANKS-1:0] ref_pb_hot = ({{(BANKS-1){1'b0}}, 1'b1} << ref_pb_bank) |
                                (cfg_pair ? ({{(BANKS-1){1'b0}}, 1'b1} << (ref_pb_bank ^ PAIR_XOR)) :
                                            {BANKS{1'b0}});
  wire [BANKS-1:0] ref_done_nxt = ref_done_q | (ref_pb_done ? ref_pb_hot : {BANKS{1'b0}});

  // per target, a bank or the pair of bank b and b ^ 8
  function automatic [BANKS-1:0] ref_fold(input [BANKS-1:0] banks, input pair);
    ref_fold = pair ? {{(BANKS/2){1'b0}}, banks[BANKS-1:BANKS/2] | banks[BANKS/2-1:0]} : banks;
  endfunction

  // first set bit, bank 0 first
  function automatic [PDC_BANK_W-1:0] ref_first(input [BANKS-1:0] banks);
    integer b;
    begin
      ref_first = {PDC_BANK_W{1'b0}};
      for (b = BANKS - 1; b >= 0; b = b - 1) begin
        if (banks[b]) ref_first = b[PDC_BANK_W-1:0];
      end
    end
  endfunction

  wire [BANKS-1:0] ref_left_nxt = ~ref_fold(ref_done_nxt, cfg_pair) &
                                  (cfg_pair ? {{(BANKS/2){1'b0}}, {(BANKS/2){1'b1}}} : {BANKS{1'b1}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_done_q <= {BANKS{1'b0}};
    end else if (!ref_running || (ref_left_nxt == {BANKS{1'b0}})) begin
      ref_done_q <= {BANKS{1'b0}};
    end else begin
      ref_done_q <= ref_done_nxt;
    end
  end

  // last bank (or pair) refreshed, and the cycle after its report
  reg  [BANKS-1:0] ref_last_q;
  reg              ref_last_new_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_last_q     <= {BANKS{1'b0}};
      ref_last_new_q <= 1'b0;
    end else if (!ref_running) begin
      ref_last_q     <= {BANKS{1'b0}};
      ref_last_new_q <= 1'b0;
    end else begin
      ref_last_new_q <= ref_pb_done;
      if (ref_pb_done) begin
        ref_last_q <= ref_fold(ref_pb_hot, cfg_pair);
      end
    end
  end

  // target
  // Among the banks left we take a closed one with nothing queued, then a closed one, then one
  // without queued hits, so a bank that a stream uses is refreshed last. An urgent target is
  // held until it is refreshed, because the scheduler blocks its activations and closes it.
  // The REFpb that ends a round clears the mask as its report arrives, so its bank still shows
  // as left a cycle later. We release the hold in that cycle, or the next round would start on
  // the same bank and wait for its TRFCPB instead of TPBR2PBR. For the same reason the bank
  // refreshed last comes after the other idle banks.
  wire [BANKS-1:0] ref_left   = ~ref_fold(ref_done_q, cfg_pair) &
                                (cfg_pair ? {{(BANKS/2){1'b0}}, {(BANKS/2){1'b1}}} : {BANKS{1'b1}});
  wire [BANKS-1:0] ref_closed = ref_left & ~ref_fold(ref_open, cfg_pair);
  wire [BANKS-1:0] ref_quiet  = ref_closed & ~ref_fold(ref_hit | ref_miss, cfg_pair);
  wire [BANKS-1:0] ref_rested = ref_quiet & ~ref_last_q;
  wire [BANKS-1:0] ref_no_hit = ref_left & ~ref_fold(ref_hit, cfg_pair);
  wire [BANKS-1:0] ref_choice = (ref_rested != {BANKS{1'b0}}) ? ref_rested :
                                (ref_quiet != {BANKS{1'b0}})  ? ref_quiet :
                                (ref_closed != {BANKS{1'b0}}) ? ref_closed :
                                (ref_no_hit != {BANKS{1'b0}}) ? ref_no_hit : ref_left;
  wire             ref_hold   = ref_urgent && ref_left[ref_bank] &&
                                !(ref_last_new_q && ref_last_q[ref_bank]);

  // room for a list REFab
  // A list REFab may take the debt down to seven rounds below zero. The eighth round covers the
  // spread of the refreshes over the banks and the phase of our interval clock against the
  // device's, so no bank falls below -8. Refreshes still in the pipe close the room until the
  // debt has them.
  localparam signed [DEBT_W-1:0] ROOM_PAIR = -(ROUND_PAIR * 6);
  localparam signed [DEBT_W-1:0] ROOM_FULL = -(ROUND_FULL * 6);

  wire signed [DEBT_W-1:0] ref_room_at = cfg_pair ? ROOM_PAIR : ROOM_FULL;
  wire ref_in_flight = ref_ab_issue || ref_ab_done || ref_pb_issue || ref_pb_done;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_list_room <= 1'b1;
    end else begin
      ref_list_room <= !ref_running || (!ref_in_flight && (ref_debt >= ref_room_at));
    end
  end

  // REFab lead
  // A REFab wanted at the threshold still waits for the REFpb that may have just gone out and
  // for the precharge of the open banks, and the debt must not pass POSTPONE meanwhile. So the
  // REFab also starts a lead below POSTPONE, which is that longest wait in ticks at the current
  // rate, rounded up. The wait is the largest of TRFCPB, TRC, TRAS + TRPAB and
  // TCCDMW + TWRPRE + TRPAB, plus LEAD_PIPE_NCK for the pipe from the debt to the command bus
  // and back. The timing set is quasi-static, so we divide eight times the wait by TREFIPB one
  // bit a cycle, and every rate is a power of two of TREFIPB, so the rate is a shift.
  localparam integer SPACE_W    = PDC_TV_TRAS_MSB - PDC_TV_TRAS_LSB + 1;
  localparam integer RFC_W      = PDC_TV_TRFCPB_MSB - PDC_TV_TRFCPB_LSB + 1;
  localparam integer WAIT_W     = RFC_W + 1;
  localparam integer DIVIDEND_W = WAIT_W + FRAC_W;
  localparam integer STEP_W     = 5;

  localparam [WAIT_W-1:0] LEAD_PIPE_NCK = 16;
  localparam [STEP_W-1:0] LEAD_STEPS    = DIVIDEND_W[STEP_W-1:0];
  localparam [CREDIT_W:0] LEAD_MAX      = {1'b0, {CREDIT_W{1'b1}}};

  wire [SPACE_W-1:0] tim_trc    = tim[PDC_TV_TRC_MSB:PDC_TV_TRC_LSB];
  wire [SPACE_W-1:0] tim_tras   = tim[PDC_TV_TRAS_MSB:PDC_TV_TRAS_LSB];
  wire [SPACE_W-1:0] tim_trpab  = tim[PDC_TV_TRPAB_MSB:PDC_TV_TRPAB_LSB];
  wire [SPACE_W-1:0] tim_tccdmw = tim[PDC_TV_TCCDMW_MSB:PDC_TV_TCCDMW_LSB];
  wire [SPACE_W-1:0] tim_twrpre = tim[PDC_TV_TWRPRE_MSB:PDC_TV_TWRPRE_LSB];
  wire [RFC_W-1:0]   tim_trfcpb = tim[PDC_TV_TRFCPB_MSB:PDC_TV_TRFCPB_LSB];

  // longest wait, three register stages
  reg  [SPACE_W:0]   ref_wait_act_q;
  reg  [SPACE_W+1:0] ref_wait_col_q;
  reg  [RFC_W-1:0]   ref_wait_rfc_q;
  reg  [SPACE_W+1:0] ref_wait_bank_q;
  reg  [WAIT_W-1:0]  ref_wait_q;

  wire [SPACE_W:0]   ref_wait_open = {1'b0, tim_tras} + {1'b0, tim_trpab};
  wire [SPACE_W:0]   ref_wait_row  = ({1'b0, tim_trc} > ref_wait_open) ? {1'b0, tim_trc} :
                                                                         ref_wait_open;
  wire [SPACE_W+1:0] ref_wait_act  = {1'b0, ref_wait_act_q};
  wire [WAIT_W-1:0]  ref_wait_bank = {{(WAIT_W-SPACE_W-2){1'b0}}, ref_wait_bank_q};
  wire [WAIT_W-1:0]  ref_wait_rfc  = {1'b0, ref_wait_rfc_q};
  wire [WAIT_W-1:0]  ref_wait_max  = (ref_wait_rfc > ref_wait_bank) ? ref_wait_rfc : ref_wait_bank;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_wait_act_q  <= {(SPACE_W+1){1'b0}};
      ref_wait_col_q  <= {(SPACE_W+2){1'b0}};
      ref_wait_rfc_q  <= {RFC_W{1'b0}};
      ref_wait_bank_q <= {(SPACE_W+2){1'b0}};
      ref_wait_q      <= {WAIT_W{1'b0}};
    end else begin
      ref_wait_act_q  <= ref_wait_row;
      ref_wait_col_q  <= {2'b00, tim_tccdmw} + {2'b00, tim_twrpre} + {2'b00, tim_trpab};
      ref_wait_rfc_q  <= tim_trfcpb;
      ref_wait_bank_q <= (ref_wait_act > ref_wait_col_q) ? ref_wait_act : ref_wait_col_q;
      ref_wait_q      <= ref_wait_max + LEAD_PIPE_NCK;
    end
  end

  // Ticks in the wait at the shortest interval, ceil(8 * wait / TREFIPB) up to LEAD_MAX. A new
  // wait or TREFIPB restarts the divide, and the last result holds until it ends, 21 cycles on.
  reg  [WAIT_W-1:0]     ref_lead_wait_q;
  reg  [REFI_W-1:0]     ref_lead_refi_q;
  reg  [STEP_W-1:0]     ref_lead_step_q;
  reg  [REFI_W:0]       ref_lead_rest_q;
  reg  [DIVIDEND_W-1:0] ref_lead_quot_q;
  reg  [CREDIT_W-1:0]   ref_lead_base_q;
  reg  [CREDIT_W-1:0]   ref_lead_q;
  reg  signed [DEBT_W-1:0] ref_lead_at_q;

  wire             ref_lead_new   = (ref_wait_q != ref_lead_wait_q) ||
                                    (ref_refipb_q != ref_lead_refi_q);
  wire [REFI_W+1:0] ref_lead_trial = {ref_lead_rest_q, ref_lead_quot_q[DIVIDEND_W-1]};
  wire             ref_lead_fits  = ref_lead_trial >= {2'b00, ref_lead_refi_q};
  wire [DIVIDEND_W:0] ref_lead_ceil = {1'b0, ref_lead_quot_q} +
                                      {{DIVIDEND_W{1'b0}}, ref_lead_rest_q != {(REFI_W+1){1'b0}}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_lead_wait_q <= {WAIT_W{1'b0}};
      ref_lead_refi_q <= {REFI_W{1'b0}};
      ref_lead_step_q <= {STEP_W{1'b0}};
      ref_lead_rest_q <= {(REFI_W+1){1'b0}};
      ref_lead_quot_q <= {DIVIDEND_W{1'b0}};
      ref_lead_base_q <= {CREDIT_W{1'b0}};
    end else if (ref_lead_new) begin
      ref_lead_wait_q <= ref_wait_q;
      ref_lead_refi_q <= ref_refipb_q;
      ref_lead_step_q <= LEAD_STEPS;
      ref_lead_rest_q <= {(REFI_W+1){1'b0}};
      ref_lead_quot_q <= {ref_wait_q, {FRAC_W{1'b0}}};
    end else if (ref_lead_step_q != {STEP_W{1'b0}}) begin
      ref_lead_rest_q <= ref_lead_fits ? ref_lead_trial[REFI_W:0] - {1'b0, ref_lead_refi_q} :
                                         ref_lead_trial[REFI_W:0];
      ref_lead_quot_q <= {ref_lead_quot_q[DIVIDEND_W-2:0], ref_lead_fits};
      ref_lead_step_q <= ref_lead_step_q - {{(STEP_W-1){1'b0}}, 1'b1};
    end else begin
      ref_lead_base_q <= (ref_lead_ceil > {{(DIVIDEND_W-CREDIT_W){1'b0}}, LEAD_MAX}) ?
                         LEAD_MAX[CREDIT_W-1:0] : ref_lead_ceil[CREDIT_W-1:0];
    end
  end

  // Lead at the current rate, and the debt at which it starts a REFab (at least 1).
  wire [CREDIT_W:0] ref_lead_round = {1'b0, ref_lead_base_q} +
                                     (({{CREDIT_W{1'b0}}, 1'b1} << ref_exp_q) -
                                      {{CREDIT_W{1'b0}}, 1'b1});
  wire [CREDIT_W:0] ref_lead_rate  = ref_lead_round >> ref_exp_q;
  wire              unused_lead    = ref_lead_rate[CREDIT_W];
  wire signed [DEBT_W-1:0] ref_lead_from =
    $signed({{(DEBT_W-CREDIT_W){1'b0}}, cfg_postpone}) -
    $signed({{(DEBT_W-CREDIT_W){1'b0}}, ref_lead_q});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_lead_q    <= {CREDIT_W{1'b0}};
      ref_lead_at_q <= {DEBT_W{1'b0}};
    end else begin
      ref_lead_q    <= ref_lead_rate[CREDIT_W-1:0];
      ref_lead_at_q <= (ref_lead_from > DEBT_ONE) ? ref_lead_from : DEBT_ONE;
    end
  end

  // requests
  wire ref_ab_hit  = (cfg_ab_thr != {CREDIT_W{1'b0}}) &&
                     ((ref_debt >= ref_ab_at) || (ref_debt >= ref_lead_at_q));

  // Firmware may set URGENT above POSTPONE, so we also count a debt at POSTPONE as urgent, or
  // an open idle bank could wait for a debt that only a long stop of refresh would reach.
  wire ref_at_urgent = (ref_debt >= ref_urgent_at) || (ref_debt >= ref_postpone);
  wire ref_active  = (pwr_state == ST_ACTIVE);

  // A sequence waiting for room (ref_hurry) makes refresh urgent. With SEQ_DEBT above
  // POSTPONE - URGENT the debt can otherwise rest short of the room under traffic for ever. We
  // test the room on the debt of this cycle to end the urgency with the refresh that makes it.
  wire ref_no_room = ref_debt + ref_seq_debt > ref_postpone;
  wire ref_hurried = ref_hurry && ref_no_room;

  // pull-in floor
  // A switch to another TREFIPB drops the ticks of the round under way, on the device and here,
  // so a pull-in is judged on the debt without them. The debt left after such a switch is then
  // still at or above minus PULLIN. A refresh that leaves the debt at or above zero is no
  // pull-in and is judged on the debt alone.
  wire signed [DEBT_W-1:0] ref_phase_s    = $signed({{(DEBT_W-PDC_BANK_W){1'b0}}, ref_phase_q});
  wire signed [DEBT_W-1:0] ref_above_pull = ref_debt - ref_pullin;
  wire ref_pull_pb = (ref_debt > DEBT_ZERO) || (ref_above_pull > ref_phase_s);
  wire ref_pull_ab = (ref_debt >= ref_round) || (ref_above_pull - ref_round >= ref_phase_s);

  // catch-up for a waiting sequence
  // A REFab pays a whole round in one TRFCAB, while REFpbs pay one per TPBR2PBR, which at
  // MR4 code 3 in pair mode barely outruns the interval and at a fast REF_RATE entry falls
  // behind it. AB_THRESH then holds the debt a round below itself, which may still leave no
  // room. So for every waiting sequence, global (traffic stopped) or per channel (hurried),
  // we use REFab while it is more than two refreshes short of its room, since up to two
  // REFpbs end sooner, and only where the REFab stays above minus PULLIN. The REFpbs still in
  // the pipe are not in the debt yet, so we wait for them.
  localparam signed [DEBT_W-1:0] CATCH_PB = 2;

  wire ref_catch_far = ref_debt + ref_seq_debt > ref_postpone + CATCH_PB;
  wire ref_catch_ab  = (ref_seq_wait || ref_hurry) && cfg_pb_en && ref_catch_far && ref_pull_ab &&
                       !ref_pb_issue && !ref_pb_done;
  wire ref_ab_mode   = !cfg_pb_en || ref_ab_hit || ref_catch_ab;

  // parking ahead of a round boundary
  // Where SEQ_DEBT lies within a round of POSTPONE + PULLIN, the pull-in floor holds every
  // refresh of a hurried request until the next round boundary, and only a REFab that reaches
  // the debt before the first tick of the new round leaves room. Traffic reopens the banks
  // meanwhile, and a REFab that first waits for its PREab lands a tick or two late, which
  // only keeps pace with the rate. So once the boundary is within the REFab lead (the wait
  // above), we ask the scheduler to close every bank and block activations, and the REFab can
  // go as the new round starts. The time to the boundary is registered, a cycle stale.
  localparam integer EDGE_W = REMAIN_W + PDC_BANK_W;

  localparam integer TICKS_W = INTERVAL_W + PDC_BANK_W;

  wire [PDC_BANK_W-1:0]     ref_ticks_left = ref_phase_last - ref_phase_q;
  wire [TICKS_W-1:0]        ref_edge_ticks = {{PDC_BANK_W{1'b0}}, ref_interval} *
                                             {{INTERVAL_W{1'b0}}, ref_ticks_left};
  wire signed [EDGE_W-1:0]  ref_edge_now   =
    $signed({{PDC_BANK_W{ref_remain_q[REMAIN_W-1]}}, ref_remain_q}) +
    $signed({{(EDGE_W-TICKS_W){1'b0}}, ref_edge_ticks});
  wire signed [EDGE_W-1:0]  ref_edge_lead  =
    $signed({{(EDGE_W-WAIT_W-FRAC_W){1'b0}}, ref_wait_q, {FRAC_W{1'b0}}});
  reg                       ref_near_edge;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_near_edge <= 1'b0;
    end else begin
      ref_near_edge <= ref_edge_now <= ref_edge_lead;
    end
  end

  // The due flag is the urgency of the debt alone, without the hurry of a waiting request,
  // because the power manager reads it and a power request is one of those that wait.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_pb_want  <= 1'b0;
      ref_ab_want  <= 1'b0;
      ref_bank     <= {PDC_BANK_W{1'b0}};
      ref_pair     <= 1'b0;
      ref_urgent   <= 1'b0;
      ref_park     <= 1'b0;
      ref_positive <= 1'b0;
      ref_seq_ok   <= 1'b1;
      ref_due      <= 1'b0;
    end else begin
      ref_pb_want  <= ref_running && ref_active && !ref_ab_mode && ref_pull_pb &&
                      !ref_pb_done && !ref_pb_issue;
      ref_ab_want  <= ref_running && ref_active && ref_ab_mode && !ref_ab_done &&
                      (ref_pull_ab || ref_ab_hit || ref_at_urgent);
      ref_bank     <= ref_hold ? ref_bank : ref_first(ref_choice);
      ref_pair     <= cfg_pair;
      ref_urgent   <= ref_running && (ref_at_urgent || ref_ab_hit || ref_hurried || ref_catch_ab);
      ref_park     <= ref_running && ref_active && ref_hurried && !ref_pull_pb && ref_near_edge;
      ref_positive <= ref_debt != DEBT_ZERO;
      ref_seq_ok   <= !ref_running || !ref_no_room;
      ref_due      <= ref_running && (ref_at_urgent || ref_ab_hit);
    end
  end

endmodule
