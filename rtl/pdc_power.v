`include "pdc_widths.vh"

// Power manager of one channel. An idle counter runs while the queues are empty and nothing
// waits at admission. Once it passes PWR_PD_IDLE or PWR_SR_IDLE we ask the arbiter for the
// channel and keep it from the entry commands, through the stay in power-down, self-refresh or
// deep sleep, to the end of the exit, so a wake never waits for a new grant. Device commands go
// through the sequencer port and the PHY low-power pair stops the clock or enters deep sleep.
module pdc_power #(
    parameter RDQ_DEPTH = 48,
    parameter WRQ_DEPTH = 32
) (
    input  wire                             clk,
    input  wire                             rst_n,
    input  wire [`PDC_CFG_W-1:0]            cfg,
    input  wire [`PDC_TV_W-1:0]             tim,

    // channel state
    input  wire                             ch_init_done,
    input  wire                             dram_reset_n,
    input  wire                             sched_idle,
    input  wire                             adm_pending,
    input  wire [$clog2(RDQ_DEPTH + 1)-1:0] rdq_count,
    input  wire [$clog2(WRQ_DEPTH + 1)-1:0] wrq_count,
    input  wire                             ref_due,
    input  wire                             ref_seq_ok,
    input  wire                             pseq_req,
    input  wire                             gseq_req,
    input  wire                             gseq_freq,
    input  wire                             gseq_own,
    input  wire                             ch_sr_req,
    input  wire                             ch_deep_sleep_req,
    input  wire                             dfi_phyupd_req,
    input  wire                             dfi_phyupd_ack,

    // issued commands, for the refresh that is still running
    input  wire                             sch_cmd_valid_ph0,
    input  wire [`PDC_OP_W-1:0]             sch_cmd_op_ph0,
    input  wire                             sch_cmd_valid_ph1,
    input  wire [`PDC_OP_W-1:0]             sch_cmd_op_ph1,

    // arbiter
    output wire                             pwr_req,
    input  wire                             arb_pwr_gnt,
    output wire                             pwr_cmd_valid,
    output wire [`PDC_OP_W-1:0]             pwr_cmd_op,
    output wire [`PDC_ROW_W-1:0]            pwr_cmd_arg,
    input  wire                             pwr_cmd_ready,
    output wire                             pwr_lowpower,
    output wire                             pwr_sr_ready,
    output wire                             pwr_awake,

    // status
    output wire [`PDC_PWR_STATE_W-1:0]      ch_pwr_state,
    output wire [`PDC_WAKE_LAT_W-1:0]       wake_lat,
    output wire                             pwr_timeout,

    // PHY low power
    output wire                             dfi_lp_req,
    output wire [`PDC_LP_WAKEUP_W-1:0]      dfi_lp_wakeup,
    input  wire                             dfi_lp_ack,
    output wire                             dfi_dram_clk_disable
);

  `include "pdc_params.vh"
  `include "pdc_dfi.vh"
  `include "pdc_regmap.vh"

  localparam integer RDQ_COUNT_W = $clog2(RDQ_DEPTH + 1);
  localparam integer WRQ_COUNT_W = $clog2(WRQ_DEPTH + 1);

  localparam [3:0] PWR_ACTIVE     = 4'd0;
  localparam [3:0] PWR_PREAB      = 4'd1;
  localparam [3:0] PWR_REFAB      = 4'd2;
  localparam [3:0] PWR_ENTER      = 4'd3;
  localparam [3:0] PWR_SETTLE     = 4'd4;
  localparam [3:0] PWR_RESIDENT   = 4'd5;
  localparam [3:0] PWR_CLK_STOP   = 4'd6;
  localparam [3:0] PWR_LP_RELEASE = 4'd7;
  localparam [3:0] PWR_CLK_START  = 4'd8;
  localparam [3:0] PWR_DSE        = 4'd9;
  localparam [3:0] PWR_DS_LP      = 4'd10;
  localparam [3:0] PWR_DSX        = 4'd11;
  localparam [3:0] PWR_EXIT       = 4'd12;
  localparam [3:0] PWR_BLOCKED    = 4'd13;
  localparam [3:0] PWR_GAP        = 4'd14;

  localparam [1:0] DEV_ACTIVE = 2'd0;
  localparam [1:0] DEV_PD     = 2'd1;
  localparam [1:0] DEV_SR     = 2'd2;
  localparam [1:0] DEV_DS     = 2'd3;

  localparam [3:0] LP_WAKE_DEEP  = 4'hF;
  localparam [3:0] LP_WAKE_CLOCK = 4'h8;

  // Two cycles between a command and the clock stop or lp request that follows it, and between
  // the clock restart and the next command. The wake latency of a stopped clock counts these
  // plus the PHY's lp handshake, which we take as two cycles.
  localparam [1:0]  SETTLE_CYCLES  = 2'd2;
  localparam [17:0] CLK_WAKE       = 18'd4;
  localparam [17:0] ENTRY_LEAD     = 18'd3;
  localparam [2:0]  PDX_LEAD       = 3'd4;
  localparam [7:0]  PDX_QUICK_TCKE = 8'd5;

  // Argument of a PDE whose PDX the scheduler's issue stage sends itself. The fields lie above
  // the operand byte, which the scheduler decodes early for MPC, so our late wake decision only
  // meets its registers.
  localparam integer PDE_ARG_TCKE   = 8;
  localparam integer PDE_ARG_TCKE_W = 3;
  localparam integer PDE_ARG_FOLLOW = 11;

  reg  [3:0]                    pwr_state;
  reg  [1:0]                    pwr_dev;
  reg                           pwr_clk_stopped;
  reg                           pwr_target_sr;
  reg                           pwr_reenter;
  reg  [1:0]                    pwr_timer;
  reg  [23:0]                   pwr_idle_count;
  reg                           pwr_pd_due;
  reg                           pwr_sr_due;
  reg                           pwr_lp_req_q;
  reg  [`PDC_LP_WAKEUP_W-1:0]    pwr_lp_wakeup_q;
  reg                           pwr_clk_disable_q;
  reg                           pwr_fc_hold;
  reg  [23:0]                   pwr_lp_count;
  reg                           pwr_lp_late;

  reg  [17:0]                   pwr_half_txp;
  reg  [17:0]                   pwr_half_txsr;
  reg  [17:0]                   pwr_half_txdsm;
  reg  [17:0]                   pwr_half_tsr;
  reg  [17:0]                   pwr_half_tcke;
  reg  [17:0]                   pwr_half_trpab;
  reg  [17:0]                   pwr_half_trfcab;
  reg  [17:0]                   pwr_half_trfcpb;
  reg  [17:0]                   pwr_ref_busy;
  reg  [17:0]                   pwr_hold;
  reg  [2:0]                    pwr_lead;
  reg  [11:0]                   pwr_lat_pd;
  reg  [11:0]                   pwr_lat_pd_stop;
  reg  [11:0]                   pwr_lat_sr;
  reg  [11:0]                   pwr_lat_sr_stop;
  reg  [11:0]                   pwr_lat_ds;
  reg                           pwr_ok_pd;
  reg                           pwr_ok_pd_stop;
  reg                           pwr_ok_sr;
  reg                           pwr_ok_sr_stop;
  reg                           pwr_ok_ds;

  reg  [PDC_OP_W-1:0]           pwr_op;
  reg  [`PDC_WAKE_LAT_W-1:0]     pwr_wake_lat;
  reg  [`PDC_PWR_STATE_W-1:0]    pwr_status;

  wire [15:0]                   cfg_pd_idle;
  wire [23:0]                   cfg_sr_idle;
  wire                          cfg_clk_stop_en;
  wire [11:0]                   cfg_tolerance;
  wire [23:0]                   cfg_phy_timeout;
  wire                          cfg_display;
  wire [7:0]                    tim_txp;
  wire [15:0]                   tim_txsr;
  wire [15:0]                   tim_txdsm;
  wire [7:0]                    tim_tsr;
  wire [7:0]                    tim_tcke;
  wire [7:0]                    tim_trpab;
  wire [15:0]                   tim_trfcab;
  wire [15:0]                   tim_trfcpb;

  wire [17:0]                   pwr_half_txp_next;
  wire [17:0]                   pwr_half_txsr_next;
  wire [17:0]                   pwr_half_txdsm_next;
  wire [17:0]                   pwr_half_tsr_next;
  wire [17:0]                   pwr_half_tcke_next;
  wire [17:0]                   pwr_half_trpab_next;
  wire [17:0]                   pwr_half_trfcab_next;
  wire [17:0]                   pwr_half_trfcpb_next;
  wire                          pwr_refpb_sent;
  wire                          pwr_refab_sent;
  wire [11:0]                   pwr_lat_pd_next;
  wire [11:0]                   pwr_lat_pd_stop_next;
  wire [11:0]                   pwr_lat_sr_next;
  wire [11:0]                   pwr_lat_sr_stop_next;
  wire [11:0]                   pwr_lat_ds_next;

  wire                          pwr_queues_empty;
  wire                          pwr_idle;
  wire                          pwr_want_sr;
  wire                          pwr_want_pd;
  wire                          pwr_entry_abort;
  wire                          pwr_freq_hold;
  wire                          pwr_upd_hold;
  wire                          pwr_allowed_now;
  wire                          pwr_wake;
  wire                          pwr_exit_needed;
  wire                          pwr_deep_wanted;
  wire                          pwr_stop_wanted;
  wire                          pwr_lp_waiting;
  wire                          pwr_stay_ending;
  wire                          pwr_pd_early_wake;
  wire                          pwr_pd_quick;
  wire                          pwr_pd_wake;
  wire                          pwr_pd_leave;
  wire                          pwr_ds_enter;

  assign cfg_pd_idle     = cfg[PDC_CFG_PWR_PD_IDLE_CYCLES_MSB:PDC_CFG_PWR_PD_IDLE_CYCLES_LSB];
  assign cfg_sr_idle     = cfg[PDC_CFG_PWR_SR_IDLE_CYCLES_MSB:PDC_CFG_PWR_SR_IDLE_CYCLES_LSB];
  assign cfg_clk_stop_en = cfg[PDC_CFG_PWR_CTRL_CLK_STOP_EN_LSB];
  assign cfg_phy_timeout = cfg[PDC_CFG_PHY_TIMEOUT_CYCLES_MSB:PDC_CFG_PHY_TIMEOUT_CYCLES_LSB];
  assign cfg_tolerance   = cfg[PDC_CFG_PWR_CTRL_DISP_TOLERANCE_MSB:
                               PDC_CFG_PWR_CTRL_DISP_TOLERANCE_LSB];
  assign cfg_display     = |cfg[PDC_CFG_QOS_DISPLAY_PORTS_MSB:PDC_CFG_QOS_DISPLAY_PORTS_LSB];
  assign tim_txp         = tim[PDC_TV_TXP_MSB:PDC_TV_TXP_LSB];
  assign tim_txsr        = tim[PDC_TV_TXSR_MSB:PDC_TV_TXSR_LSB];
  assign tim_txdsm       = tim[PDC_TV_TXDSM_MSB:PDC_TV_TXDSM_LSB];
  assign tim_tsr         = tim[PDC_TV_TSR_MSB:PDC_TV_TSR_LSB];
  assign tim_tcke        = tim[PDC_TV_TCKE_MSB:PDC_TV_TCKE_LSB];
  assign tim_trpab       = tim[PDC_TV_TRPAB_MSB:PDC_TV_TRPAB_LSB];
  assign tim_trfcab      = tim[PDC_TV_TRFCAB_MSB:PDC_TV_TRFCAB_LSB];
  assign tim_trfcpb      = tim[PDC_TV_TRFCPB_MSB:PDC_TV_TRFCPB_LSB];

  // wake latencies in cycles, saturated to 12 bits
  function [17:0] half_up;
    input [15:0] value;
    begin
      half_up = {3'd0, value[15:1]} + {17'd0, value[0]};
    end
  endfunction

  function [11:0] saturate;
    input [17:0] value;
    begin
      saturate = (value > 18'd4095) ? 12'd4095 : value[11:0];
    end
  endfunction

  assign pwr_half_txp_next    = half_up({8'd0, tim_txp});
  assign pwr_half_txsr_next   = half_up(tim_txsr);
  assign pwr_half_txdsm_next  = half_up(tim_txdsm);
  assign pwr_half_tsr_next    = half_up({8'd0, tim_tsr});
  assign pwr_half_tcke_next   = half_up({8'd0, tim_tcke});
  assign pwr_half_trpab_next  = half_up({8'd0, tim_trpab});
  assign pwr_half_trfcab_next = half_up(tim_trfcab);
  assign pwr_half_trfcpb_next = half_up(tim_trfcpb);
  assign pwr_lat_pd_next      = saturate(pwr_half_txp);
  assign pwr_lat_pd_stop_next = saturate(pwr_half_txp + CLK_WAKE);
  assign pwr_lat_sr_next      = saturate(pwr_half_txsr);
  assign pwr_lat_sr_stop_next = saturate(pwr_half_txsr + CLK_WAKE);
  assign pwr_lat_ds_next      = saturate(pwr_half_txsr + pwr_half_txdsm + CLK_WAKE);

  // Timing fields are quasi-static, so the latencies take three register stages to keep the
  // adders out of the way.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pwr_half_txp    <= 18'd0;
      pwr_half_txsr   <= 18'd0;
      pwr_half_txdsm  <= 18'd0;
      pwr_half_tsr    <= 18'd0;
      pwr_half_tcke   <= 18'd0;
      pwr_half_trpab  <= 18'd0;
      pwr_half_trfcab <= 18'd0;
      pwr_half_trfcpb <= 18'd0;
      pwr_lat_pd      <= 12'd0;
      pwr_lat_pd_stop <= 12'd0;
      pwr_lat_sr      <= 12'd0;
      pwr_lat_sr_stop <= 12'd0;
      pwr_lat_ds      <= 12'd0;
      pwr_ok_pd       <= 1'b0;
      pwr_ok_pd_stop  <= 1'b0;
      pwr_ok_sr       <= 1'b0;
      pwr_ok_sr_stop  <= 1'b0;
      pwr_ok_ds       <= 1'b0;
    end else begin
      pwr_half_txp    <= pwr_half_txp_next;
      pwr_half_txsr   <= pwr_half_txsr_next;
      pwr_half_txdsm  <= pwr_half_txdsm_next;
      pwr_half_tsr    <= pwr_half_tsr_next;
      pwr_half_tcke   <= pwr_half_tcke_next;
      pwr_half_trpab  <= pwr_half_trpab_next;
      pwr_half_trfcab <= pwr_half_trfcab_next;
      pwr_half_trfcpb <= pwr_half_trfcpb_next;
      pwr_lat_pd      <= pwr_lat_pd_next;
      pwr_lat_pd_stop <= pwr_lat_pd_stop_next;
      pwr_lat_sr      <= pwr_lat_sr_next;
      pwr_lat_sr_stop <= pwr_lat_sr_stop_next;
      pwr_lat_ds      <= pwr_lat_ds_next;
      pwr_ok_pd       <= !cfg_display || (pwr_lat_pd <= cfg_tolerance);
      pwr_ok_pd_stop  <= !cfg_display || (pwr_lat_pd_stop <= cfg_tolerance);
      pwr_ok_sr       <= !cfg_display || (pwr_lat_sr <= cfg_tolerance);
      pwr_ok_sr_stop  <= !cfg_display || (pwr_lat_sr_stop <= cfg_tolerance);
      pwr_ok_ds       <= !cfg_display || (pwr_lat_ds <= cfg_tolerance);
    end
  end

  // Idle time counts cycles with empty queues. Refresh, maintenance and global sequences are
  // left out on purpose, because a REFpb at a slow set point or an MR4 read with a short
  // MAINT_MR4 comes more often than the idle time and would keep the count at zero.
  assign pwr_queues_empty = (rdq_count == {RDQ_COUNT_W{1'b0}})
                         && (wrq_count == {WRQ_COUNT_W{1'b0}})
                         && !adm_pending;
  assign pwr_idle         = ch_init_done && pwr_queues_empty && !pseq_req && !gseq_req;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pwr_idle_count <= 24'd0;
      pwr_pd_due     <= 1'b0;
      pwr_sr_due     <= 1'b0;
    end else begin
      if (!(ch_init_done && pwr_queues_empty)) begin
        pwr_idle_count <= 24'd0;
      end else if (pwr_idle_count != 24'hFFFFFF) begin
        pwr_idle_count <= pwr_idle_count + 1'b1;
      end
      pwr_pd_due <= pwr_idle && (cfg_pd_idle != 16'd0) && (pwr_idle_count >= {8'd0, cfg_pd_idle});
      pwr_sr_due <= pwr_idle && (cfg_sr_idle != 24'd0) && (pwr_idle_count >= cfg_sr_idle);
    end
  end

  assign pwr_want_sr = pwr_idle && sched_idle && pwr_ok_sr && (pwr_sr_due || ch_sr_req);
  assign pwr_want_pd = pwr_idle && sched_idle && pwr_ok_pd && !ref_due && pwr_pd_due;

  // The scheduler is busy with our own commands during entry, so sched_idle cannot tell us
  // about new traffic there. The queue counts can.
  assign pwr_entry_abort = adm_pending
                        || (rdq_count != {RDQ_COUNT_W{1'b0}})
                        || (wrq_count != {WRQ_COUNT_W{1'b0}})
                        || pseq_req
                        || gseq_req;

  // The scheduler holds PDE and SRE while a refresh runs, so the entry gap also waits for
  // TRFCPB or TRFCAB from the last refresh the channel sent.
  assign pwr_refpb_sent = (sch_cmd_valid_ph0 && (sch_cmd_op_ph0 == PDC_OP_REFPB))
                       || (sch_cmd_valid_ph1 && (sch_cmd_op_ph1 == PDC_OP_REFPB));
  assign pwr_refab_sent = (sch_cmd_valid_ph0 && (sch_cmd_op_ph0 == PDC_OP_REFAB))
                       || (sch_cmd_valid_ph1 && (sch_cmd_op_ph1 == PDC_OP_REFAB));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pwr_ref_busy <= 18'd0;
    end else if (pwr_refab_sent) begin
      pwr_ref_busy <= pwr_half_trfcab;
    end else if (pwr_refpb_sent) begin
      pwr_ref_busy <= pwr_half_trfcpb;
    end else if (pwr_ref_busy != 18'd0) begin
      pwr_ref_busy <= pwr_ref_busy - 1'b1;
    end
  end

  // reasons to move while resident
  assign pwr_freq_hold = gseq_req && gseq_freq && (pwr_dev != DEV_PD);

  // A PHY update pins the state only if it is acknowledged here. With a frequency change
  // pending we give no low-power acknowledge, so a waiting update must not hold us in
  // power-down, or the update, the switch and the power manager wait for each other.
  assign pwr_upd_hold = dfi_phyupd_ack || (dfi_phyupd_req && !(gseq_req && gseq_freq));

  assign pwr_allowed_now = (pwr_dev == DEV_PD) ? (pwr_clk_stopped ? pwr_ok_pd_stop : pwr_ok_pd)
                         : (pwr_dev == DEV_SR) ? (pwr_clk_stopped ? pwr_ok_sr_stop : pwr_ok_sr)
                         : pwr_ok_ds;

  // A request leaves admission a cycle before sched_idle sees it in its queue, so the wake also
  // reads the queue counts, which hold from that cycle on.
  assign pwr_wake = !pwr_queues_empty || !sched_idle || pseq_req || gseq_req
                 || ((pwr_dev == DEV_PD) && ref_due);

  assign pwr_exit_needed = !pwr_freq_hold
                        && (pwr_wake || !pwr_allowed_now || ((pwr_dev == DEV_PD) && pwr_want_sr));

  assign pwr_deep_wanted = (pwr_dev == DEV_SR) && ch_deep_sleep_req && pwr_ok_ds
                        && !pwr_freq_hold;

  assign pwr_stop_wanted = ((pwr_dev == DEV_PD) || (pwr_dev == DEV_SR))
                        && !pwr_clk_stopped
                        && cfg_clk_stop_en
                        && ((pwr_dev == DEV_PD) ? pwr_ok_pd_stop : pwr_ok_sr_stop)
                        && !pwr_freq_hold
                        && !pwr_deep_wanted;

  // The stay counts ceil(T / 2) + 1 cycles from the cycle after the command. PDX after TCKE
  // and DSE after TXDSM are decided pwr_lead cycles before it ends (4, or 5 for an odd T), so
  // they reach the pick in the cycle before their first legal clock and the timing engine
  // places them there, in either phase. Everything else still waits for the whole stay.
  assign pwr_stay_ending = (pwr_hold <= {15'd0, pwr_lead});

  // In the cycle of our own PDE and the one after it sched_idle is low because of the PDE, so
  // a wake is read from the queues there, as for an entry abort.
  assign pwr_pd_early_wake = pwr_entry_abort || ref_due || !pwr_ok_pd;

  assign pwr_pd_quick = !pwr_target_sr && (tim_tcke <= PDX_QUICK_TCKE) && dram_reset_n
                     && !pwr_upd_hold && pwr_pd_early_wake;

  assign pwr_pd_wake = ((pwr_state == PWR_SETTLE) && (pwr_timer == SETTLE_CYCLES)) ?
                       pwr_pd_early_wake : pwr_exit_needed;

  assign pwr_pd_leave = (pwr_dev == DEV_PD) && !pwr_clk_stopped && pwr_stay_ending
                     && dram_reset_n && !pwr_upd_hold && pwr_pd_wake;

  assign pwr_ds_enter = (pwr_dev == DEV_SR) && !pwr_clk_stopped && pwr_stay_ending
                     && dram_reset_n && !pwr_upd_hold && !pwr_exit_needed && pwr_deep_wanted;

  // lp handshake limit
  assign pwr_lp_waiting = (pwr_state == PWR_CLK_STOP)
                   || (pwr_state == PWR_LP_RELEASE)
                   || ((pwr_state == PWR_DS_LP) && pwr_lp_req_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pwr_lp_count <= 24'd0;
      pwr_lp_late  <= 1'b0;
    end else begin
      if (!pwr_lp_waiting) begin
        pwr_lp_count <= 24'd0;
      end else if (pwr_lp_count != 24'hFFFFFF) begin
        pwr_lp_count <= pwr_lp_count + 1'b1;
      end
      pwr_lp_late <= pwr_lp_waiting && (cfg_phy_timeout != 24'd0)
                  && (pwr_lp_count >= cfg_phy_timeout);
    end
  end

  // sequence
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pwr_state         <= PWR_ACTIVE;
      pwr_dev           <= DEV_ACTIVE;
      pwr_clk_stopped   <= 1'b0;
      pwr_target_sr     <= 1'b0;
      pwr_reenter       <= 1'b0;
      pwr_timer         <= 2'd0;
      pwr_hold          <= 18'd0;
      pwr_lead          <= 3'd0;
      pwr_lp_req_q      <= 1'b0;
      pwr_lp_wakeup_q   <= 4'd0;
      pwr_clk_disable_q <= 1'b0;
      pwr_fc_hold       <= 1'b0;
    end else begin
      pwr_fc_hold <= gseq_own && gseq_freq;

      if (pwr_timer != 2'd0) begin
        pwr_timer <= pwr_timer - 1'b1;
      end
      if (pwr_hold != 18'd0) begin
        pwr_hold <= pwr_hold - 1'b1;
      end

      case (pwr_state)
        PWR_ACTIVE: begin
          if (arb_pwr_gnt && (pwr_want_sr || pwr_want_pd)) begin
            pwr_state     <= PWR_PREAB;
            pwr_target_sr <= pwr_want_sr;
          end
        end

        // entry
        PWR_PREAB: begin
          if (pwr_cmd_ready) begin
            if (pwr_entry_abort) begin
              pwr_state <= PWR_ACTIVE;
            end else if (pwr_target_sr && !ref_seq_ok) begin
              pwr_state <= PWR_REFAB;
            end else begin
              pwr_state <= PWR_GAP;
              pwr_hold  <= pwr_half_trpab;
            end
          end
        end

        PWR_REFAB: begin
          if (pwr_cmd_ready) begin
            pwr_state <= pwr_entry_abort ? PWR_ACTIVE : PWR_GAP;
            pwr_hold  <= pwr_half_trfcab;
          end
        end

        // We wait out TRPAB or TRFCAB, and any refresh still running, here and offer PDE or
        // SRE only once it can go out. A request that arrives meanwhile still aborts the
        // entry, whereas an offered command cannot be taken back. The offer leads by the
        // cycles from our state change through the scheduler's pick to the issue, so the
        // command leaves at its earliest cycle.
        PWR_GAP: begin
          if (pwr_entry_abort) begin
            pwr_state <= PWR_ACTIVE;
          end else if ((pwr_hold <= ENTRY_LEAD) && (pwr_ref_busy <= ENTRY_LEAD)) begin
            pwr_state <= PWR_ENTER;
          end
        end

        // The minimum stay (TSR, TCKE, TXDSM) is waited out here rather than in the
        // scheduler, so a PHY update arriving meanwhile still finds us resident.
        PWR_ENTER: begin
          if (pwr_cmd_ready) begin
            pwr_state <= PWR_SETTLE;
            pwr_dev   <= pwr_target_sr ? DEV_SR : DEV_PD;
            pwr_timer <= SETTLE_CYCLES;
            pwr_hold  <= (pwr_target_sr ? pwr_half_tsr : pwr_half_tcke) + 18'd1;
            pwr_lead  <= pwr_target_sr ? 3'd0 : PDX_LEAD + {2'd0, tim_tcke[0]};

            // TCKE of 5 nCK or less is over before we could decide in the settle
            if (pwr_pd_quick) begin
              pwr_state   <= PWR_EXIT;
              pwr_reenter <= 1'b0;
            end
          end
        end

        // The settle only guards a clock stop, so a short TCKE may end here already.
        PWR_SETTLE: begin
          if (pwr_pd_leave) begin
            pwr_state   <= PWR_EXIT;
            pwr_reenter <= !pwr_wake && pwr_allowed_now && (pwr_timer != SETTLE_CYCLES);
          end else if (pwr_timer == 2'd0) begin
            pwr_state <= PWR_RESIDENT;
          end
        end

        // A frequency change takes over a settled self-refresh and leaves the device awake.
        // A device under the reset pin is in no low-power state, so we drop ours without an
        // exit command once the clock runs and the lp handshake is released.
        PWR_RESIDENT: begin
          if (gseq_own) begin
            pwr_state <= PWR_ACTIVE;
            pwr_dev   <= DEV_ACTIVE;
          end else if ((pwr_hold != 18'd0) && pwr_pd_leave) begin
            pwr_state   <= PWR_EXIT;
            pwr_reenter <= !pwr_wake && pwr_allowed_now;
          end else if ((pwr_hold != 18'd0) && pwr_ds_enter) begin
            pwr_state <= PWR_DSE;
          end else if (pwr_upd_hold || (pwr_hold != 18'd0)) begin
            pwr_state <= PWR_RESIDENT;
          end else if (!dram_reset_n) begin
            if (pwr_clk_stopped || (pwr_dev == DEV_DS)) begin
              pwr_state    <= PWR_LP_RELEASE;
              pwr_lp_req_q <= 1'b0;
            end else begin
              pwr_state <= PWR_ACTIVE;
              pwr_dev   <= DEV_ACTIVE;
            end
          end else if (pwr_exit_needed) begin
            pwr_reenter <= !pwr_wake && pwr_allowed_now && (pwr_dev == DEV_PD);
            if (pwr_clk_stopped || (pwr_dev == DEV_DS)) begin
              pwr_state    <= PWR_LP_RELEASE;
              pwr_lp_req_q <= 1'b0;
            end else begin
              pwr_state <= PWR_EXIT;
            end
          end else if ((pwr_freq_hold && (pwr_clk_stopped || (pwr_dev == DEV_DS)))
                    || ((pwr_dev == DEV_DS) && !ch_deep_sleep_req)
                    || (pwr_deep_wanted && pwr_clk_stopped)) begin
            pwr_state    <= PWR_LP_RELEASE;
            pwr_lp_req_q <= 1'b0;
          end else if (pwr_deep_wanted) begin
            pwr_state <= PWR_DSE;
          end else if (pwr_stop_wanted) begin
            pwr_state         <= PWR_CLK_STOP;
            pwr_clk_disable_q <= 1'b1;
            pwr_lp_req_q      <= 1'b1;
            pwr_lp_wakeup_q   <= LP_WAKE_CLOCK;
          end
        end

        // clock stop and deep sleep handshakes
        PWR_CLK_STOP: begin
          if (pwr_lp_late) begin
            pwr_state       <= PWR_BLOCKED;
            pwr_clk_stopped <= 1'b1;
            pwr_lp_req_q    <= 1'b0;
          end else if (dfi_lp_ack) begin
            pwr_state       <= PWR_RESIDENT;
            pwr_clk_stopped <= 1'b1;
          end
        end

        PWR_LP_RELEASE: begin
          if (pwr_lp_late) begin
            pwr_state <= PWR_BLOCKED;
          end else if (!dfi_lp_ack) begin
            if (pwr_clk_stopped) begin
              pwr_state         <= PWR_CLK_START;
              pwr_clk_stopped   <= 1'b0;
              pwr_clk_disable_q <= 1'b0;
              pwr_timer         <= SETTLE_CYCLES;
            end else if (!dram_reset_n) begin
              pwr_state <= PWR_RESIDENT;
              pwr_dev   <= DEV_SR;
            end else begin
              pwr_state <= PWR_DSX;
            end
          end
        end

        PWR_CLK_START: begin
          if (pwr_timer == 2'd0) begin
            pwr_state <= PWR_RESIDENT;
          end
        end

        PWR_DSE: begin
          if (pwr_cmd_ready) begin
            pwr_state <= PWR_DS_LP;
            pwr_dev   <= DEV_DS;
            pwr_timer <= SETTLE_CYCLES;
          end
        end

        PWR_DS_LP: begin
          if ((pwr_timer == 2'd0) && !pwr_lp_req_q) begin
            pwr_lp_req_q    <= 1'b1;
            pwr_lp_wakeup_q <= LP_WAKE_DEEP;
          end
          if (pwr_lp_late) begin
            pwr_state    <= PWR_BLOCKED;
            pwr_lp_req_q <= 1'b0;
          end else if (pwr_lp_req_q && dfi_lp_ack) begin
            pwr_state <= PWR_RESIDENT;
          end
        end

        // The device is already in power-down, self-refresh or deep sleep here. We keep the
        // channel from the arbiter until the next controller reset, so nothing reaches a
        // device whose PHY stopped answering.
        PWR_BLOCKED: begin
          pwr_state <= PWR_BLOCKED;
        end

        PWR_DSX: begin
          if (pwr_cmd_ready) begin
            pwr_state <= PWR_RESIDENT;
            pwr_dev   <= DEV_SR;
            pwr_hold  <= pwr_half_txdsm + 18'd1;
            pwr_lead  <= PDX_LEAD + {2'd0, tim_txdsm[0]};
          end
        end

        // exit, or straight on into self-refresh from power-down
        PWR_EXIT: begin
          if (pwr_cmd_ready) begin
            pwr_dev <= DEV_ACTIVE;
            if (pwr_reenter) begin
              pwr_state     <= PWR_PREAB;
              pwr_target_sr <= 1'b1;
            end else begin
              pwr_state <= PWR_ACTIVE;
            end
          end
        end

        default: begin
          pwr_state <= PWR_ACTIVE;
        end
      endcase
    end
  end

  // commands
  always @(*) begin
    case (pwr_state)
      PWR_PREAB: pwr_op = PDC_OP_PREAB;
      PWR_REFAB: pwr_op = PDC_OP_REFAB;
      PWR_ENTER: pwr_op = pwr_target_sr ? PDC_OP_SRE : PDC_OP_PDE;
      PWR_DSE:   pwr_op = PDC_OP_DSE;
      PWR_DSX:   pwr_op = PDC_OP_DSX;
      PWR_EXIT:  pwr_op = (pwr_dev == DEV_PD) ? PDC_OP_PDX : PDC_OP_SRX;
      default: pwr_op = PDC_OP_NOP;
    endcase
  end

  // A PDE that is sent with a request already waiting asks the issue stage to follow it with
  // the PDX at PDE + TCKE, which this port could not reach for TCKE of 5 nCK or less. We still
  // move to the exit and show the PDX, which the issue stage then takes.
  assign pwr_cmd_valid = (pwr_op != PDC_OP_NOP);
  assign pwr_cmd_op    = pwr_op;
  assign pwr_cmd_arg   = {{(`PDC_ROW_W-PDE_ARG_FOLLOW-1){1'b0}},
                          (pwr_state == PWR_ENTER) && pwr_pd_quick,
                          tim_tcke[PDE_ARG_TCKE_W-1:0] & {PDE_ARG_TCKE_W{pwr_op == PDC_OP_PDE}},
                          {PDE_ARG_TCKE{1'b0}}};

  // arbiter side
  assign pwr_req      = (pwr_state != PWR_ACTIVE) || pwr_want_sr || pwr_want_pd;
  assign pwr_lowpower = ((pwr_state == PWR_RESIDENT) && !(gseq_req && gseq_freq))
                     || (pwr_state == PWR_BLOCKED);
  assign pwr_sr_ready = (pwr_state == PWR_RESIDENT)
                     && (pwr_dev == DEV_SR)
                     && !pwr_clk_stopped
                     && !dfi_phyupd_ack;
  assign pwr_awake    = (pwr_state == PWR_ACTIVE);

  // A frequency change keeps the device in self-refresh while it owns the channel, so we show
  // state 2 for the whole switch, including its first PREAB and SRE and its final SRX. The
  // wake latency stays that of our own state, because reads wait for the switch anyway.
  always @(*) begin
    case (pwr_dev)
      DEV_PD: begin
        pwr_status   = PDC_PWR_PD;
        pwr_wake_lat = pwr_clk_stopped ? pwr_lat_pd_stop : pwr_lat_pd;
      end
      DEV_SR: begin
        pwr_status   = pwr_clk_stopped ? PDC_PWR_SR_CLKSTOP : PDC_PWR_SR;
        pwr_wake_lat = pwr_clk_stopped ? pwr_lat_sr_stop : pwr_lat_sr;
      end
      DEV_DS: begin
        pwr_status   = PDC_PWR_DS;
        pwr_wake_lat = pwr_lat_ds;
      end
      default: begin
        pwr_status   = PDC_PWR_ACTIVE;
        pwr_wake_lat = 12'd0;
      end
    endcase
    if (pwr_fc_hold) begin
      pwr_status = PDC_PWR_SR;
    end
  end

  assign ch_pwr_state = pwr_status;
  assign wake_lat     = pwr_wake_lat;
  assign pwr_timeout  = (pwr_state == PWR_BLOCKED);

  assign dfi_lp_req           = pwr_lp_req_q;
  assign dfi_lp_wakeup        = pwr_lp_wakeup_q;
  assign dfi_dram_clk_disable = pwr_clk_disable_q;

endmodule
