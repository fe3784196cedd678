// Stand-ins and device-state model of the pdc_power and pdc_chan_arb testbench
package pdc_power_tb_pkg;

  // opcodes as numbered in the interface specification
  localparam bit [4:0] OP_PREAB = 5'd4;
  localparam bit [4:0] OP_REFPB = 5'd5;
  localparam bit [4:0] OP_REFAB = 5'd6;
  localparam bit [4:0] OP_MRW1  = 5'd10;
  localparam bit [4:0] OP_MRR   = 5'd12;
  localparam bit [4:0] OP_CAS   = 5'd13;
  localparam bit [4:0] OP_MPC   = 5'd14;
  localparam bit [4:0] OP_SRE   = 5'd15;
  localparam bit [4:0] OP_SRX   = 5'd16;
  localparam bit [4:0] OP_PDE   = 5'd17;
  localparam bit [4:0] OP_PDX   = 5'd18;
  localparam bit [4:0] OP_DSE   = 5'd19;
  localparam bit [4:0] OP_DSX   = 5'd20;

  // cfg holds register words 0x020 to 0x0BC, tim the timing words T0 to T10
  localparam int CFG_DISPLAY_PORTS = (8'h44 - 8'h20) * 8 + 0;
  localparam int CFG_PD_IDLE       = (8'h80 - 8'h20) * 8;
  localparam int CFG_SR_IDLE       = (8'h84 - 8'h20) * 8;
  localparam int CFG_CLK_STOP      = (8'h88 - 8'h20) * 8;
  localparam int CFG_TOLERANCE     = (8'h88 - 8'h20) * 8 + 16;
  localparam int CFG_PHY_TIMEOUT   = (8'hB4 - 8'h20) * 8;
  localparam int TIM_TXP           = 7 * 32 + 8;
  localparam int TIM_TXSR          = 8 * 32;
  localparam int TIM_TXDSM         = 8 * 32 + 16;
  localparam int TIM_TCKE          = 7 * 32 + 16;
  localparam int TIM_TSR           = 7 * 32 + 24;
  localparam int TIM_TRPAB         = 0 * 32 + 16;
  localparam int TIM_TRFCPB        = 5 * 32;

  // wake latency added for a stopped clock (restart, 2 cycles, and the lp handshake)
  localparam int CLOCK_WAKE = 4;

  typedef enum {
    DEV_ACTIVE,
    DEV_PD,
    DEV_SR,
    DEV_DS
  } dev_state_e;

  function automatic bit chance(int unsigned per_mille);
    return $urandom_range(999, 0) < per_mille;
  endfunction

  class power_env;
    virtual pdc_power_tb_if vif;

    longint       cycles;
    int unsigned  seed;
    int unsigned  errors;
    bit           trace;

    // configuration in force
    int unsigned  config_count;
    bit           reconfigure;
    int unsigned  pd_idle;
    int unsigned  sr_idle;
    bit           clock_stop;
    bit [3:0]     display;
    int unsigned  tolerance;
    int unsigned  txp;
    int unsigned  txsr;
    int unsigned  txdsm;

    // device model
    dev_state_e   dev;
    bit           banks_open;
    longint       dev_since;
    longint       clock_since;
    bit           clock_prev;
    bit           clock_prev2;
    longint       idle_count;
    longint       idle_recent[8];
    bit [7:0]     sr_req_recent;
    bit [7:0]     deep_recent;

    // stand-in state
    int           queued;
    longint       waiting_since;
    int           seq_delay;
    bit           seq_pulsed;
    int           pseq_step;
    longint       pseq_since;
    int           gseq_step;
    longint       gseq_since;
    bit           gseq_skip_sre;
    int           lp_delay;
    int           upd_state;
    int           upd_hold;
    longint       upd_since;
    bit           upd_low_power;
    int           idle_left;
    int           ref_due_left;
    int           ref_hold_left;
    int           ref_due_in_pd;
    int           freq_own_cycles;

    int unsigned  count_pd;
    int unsigned  count_sr;
    int unsigned  count_ds;
    int unsigned  count_clock_stop;
    int unsigned  count_global;
    int unsigned  count_freq_in_sr;
    int unsigned  count_maint;
    int unsigned  count_update_low_power;
    int unsigned  count_wake;

    // PHY that stops answering the lp handshake
    bit           lp_stuck_test;
    bit           lp_stuck;
    bit           blocked;
    longint       stuck_since;
    int unsigned  phy_timeout;

    function new(virtual pdc_power_tb_if vif);
      this.vif = vif;
      cycles = 60000;
      void'($value$plusargs("cycles=%d", cycles));
      if (!$value$plusargs("seed=%d", seed)) seed = 1;
      void'($urandom(seed));
      errors = 0;
      config_count = $urandom_range(5, 0);
      trace = $test$plusargs("trace");
      lp_stuck_test = $test$plusargs("lp_stuck");
      lp_stuck = 1'b0;
      blocked = 1'b0;
      stuck_since = -1;
      dev = DEV_ACTIVE;
      banks_open = 1'b1;
      dev_since = 0;
      clock_since = 0;
      clock_prev = 1'b0;
      clock_prev2 = 1'b0;
      idle_count = 0;
      foreach (idle_recent[i]) idle_recent[i] = 0;
      sr_req_recent = 8'h0;
      deep_recent = 8'h0;
      queued = 0;
      seq_delay = 0;
      seq_pulsed = 1'b0;
      pseq_step = 0;
      gseq_step = 0;
      lp_delay = 0;
      upd_state = 0;
      idle_left = 0;
      ref_due_left = 0;
      ref_hold_left = 0;
      ref_due_in_pd = 0;
    endfunction

    function void error(longint cycle, string message);
      errors++;
      if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, message);
    endfunction

    function void configure(longint cycle);
      reconfigure = 1'b0;
      pd_idle    = chance(200) ? 0 : $urandom_range(80, 16);
      sr_idle    = chance(300) ? 0 : $urandom_range(500, 120);
      clock_stop = (config_count % 2 == 1);
      display    = (config_count % 3 == 2) ? 4'($urandom_range(15, 1)) : 4'h0;
      config_count++;
      txp        = $urandom_range(24, 3);
      txsr       = $urandom_range(320, 40);
      txdsm      = $urandom_range(900, 60);
      phy_timeout = $urandom_range(40, 12);

      // tolerances on the boundaries of the power-down and self-refresh latencies
      case ($urandom_range(5, 0))
        0: tolerance = (txp + 1) / 2 - 1;
        1: tolerance = (txp + 1) / 2;
        2: tolerance = (txp + 1) / 2 + CLOCK_WAKE - 1;
        3: tolerance = (txsr + 1) / 2 - 1;
        4: tolerance = (txsr + 1) / 2 + CLOCK_WAKE;
        default: tolerance = $urandom_range(4000, 2);
      endcase
      vif.cfg = '0;
      vif.cfg[CFG_DISPLAY_PORTS+:4] = display;
      vif.cfg[CFG_PD_IDLE+:16]      = 16'(pd_idle);
      vif.cfg[CFG_SR_IDLE+:24]      = 24'(sr_idle);
      vif.cfg[CFG_CLK_STOP]         = clock_stop;
      vif.cfg[CFG_TOLERANCE+:12]    = 12'(tolerance);
      vif.cfg[CFG_PHY_TIMEOUT+:24]  = 24'(phy_timeout);
      vif.tim = '0;
      vif.tim[TIM_TXP+:8]    = 8'(txp);
      vif.tim[TIM_TXSR+:16]  = 16'(txsr);
      vif.tim[TIM_TXDSM+:16] = 16'(txdsm);
      $display("cycle %0d: PD %0d SR %0d clock stop %0b display %h tolerance %0d TXP %0d TXSR %0d TXDSM %0d",
               cycle, pd_idle, sr_idle, clock_stop, display, tolerance, txp, txsr, txdsm);
    endfunction

    // wake latency of a state as the design publishes it
    function int unsigned latency(dev_state_e state, bit stopped);
      case (state)
        DEV_PD: return (txp + 1) / 2 + (stopped ? CLOCK_WAKE : 0);
        DEV_SR: return (txsr + 1) / 2 + (stopped ? CLOCK_WAKE : 0);
        DEV_DS: return (txdsm + 1) / 2 + (txsr + 1) / 2 + CLOCK_WAKE;
        default: return 0;
      endcase
    endfunction

    function bit allowed(dev_state_e state, bit stopped);
      return display == 0 || latency(state, stopped) <= tolerance;
    endfunction

    // Device command legality and state, as the interface specification states it.
    function void apply(longint cycle, bit [4:0] op, bit from_power);
      if (vif.clk_disable) error(cycle, $sformatf("command %0d with the device clock stopped", op));
      case (dev)
        DEV_PD: if (op != OP_PDX) error(cycle, $sformatf("command %0d in power-down", op));
        DEV_SR: if (!(op inside {OP_SRX, OP_DSE, OP_MRW1})) error(cycle, $sformatf("command %0d in self-refresh", op));
        DEV_DS: if (op != OP_DSX) error(cycle, $sformatf("command %0d in deep sleep", op));
        default: if (op inside {OP_PDX, OP_SRX, OP_DSX, OP_DSE}) error(cycle, $sformatf("exit command %0d while active", op));
      endcase
      if ((op inside {OP_PDX, OP_SRX}) && (clock_prev || clock_prev2)) begin
        error(cycle, "PDX or SRX less than 2 cycles after the clock restart");
      end
      if ((op inside {OP_PDE, OP_SRE, OP_REFAB}) && banks_open) error(cycle, "PDE, SRE or REFAB with banks open");

      // The entry is decided a few cycles before its PREAB reaches the device.
      if (from_power && op == OP_PREAB && dev == DEV_ACTIVE) begin
        longint longest;
        longest = idle_count;
        foreach (idle_recent[i]) if (idle_recent[i] > longest) longest = idle_recent[i];
        if (!vif.sr_req && sr_req_recent == 8'h0 && (pd_idle == 0 || longest < pd_idle) && (sr_idle == 0 || longest < sr_idle)) begin
          error(cycle, $sformatf("power entry after only %0d idle cycles", longest));
        end
      end
      if (op == OP_PDE && !allowed(DEV_PD, 1'b0)) error(cycle, "power-down entered beyond the display tolerance");
      if (op == OP_SRE && from_power && !allowed(DEV_SR, 1'b0)) error(cycle, "self-refresh entered beyond the display tolerance");
      if (op == OP_DSE) begin
        if (!vif.deep_req && deep_recent == 8'h0) error(cycle, "deep sleep without a request");
        if (!allowed(DEV_DS, 1'b0)) error(cycle, "deep sleep entered beyond the display tolerance");
      end

      case (op)
        OP_PREAB: banks_open = 1'b0;
        OP_PDE: begin dev = DEV_PD; dev_since = cycle; count_pd++; end
        OP_SRE: begin dev = DEV_SR; dev_since = cycle; count_sr++; end
        OP_DSE: begin dev = DEV_DS; dev_since = cycle; count_ds++; end
        OP_DSX: begin dev = DEV_SR; dev_since = cycle; end
        OP_PDX, OP_SRX: begin dev = DEV_ACTIVE; dev_since = cycle; count_wake++; end
        default: ;
      endcase
    endfunction

    function void check(longint cycle);
      int unsigned expected_state;
      int unsigned expected_latency;
      bit          settled;

      // traffic only to an awake device with its clock running
      if (vif.own_traffic && (dev != DEV_ACTIVE || vif.clk_disable)) error(cycle, "traffic allowed while the device sleeps");
      if (vif.clk_disable && !(dev inside {DEV_PD, DEV_SR})) error(cycle, "clock stopped outside power-down and self-refresh");
      if (vif.clk_disable && !clock_prev && !allowed(dev, 1'b1)) error(cycle, "clock stopped beyond the display tolerance");
      if (vif.lp_req && vif.lp_wakeup == 4'hF && dev != DEV_DS) error(cycle, "deep-sleep lp request outside deep sleep");
      if (vif.lp_req && vif.lp_wakeup == 4'h8 && !vif.clk_disable) error(cycle, "clock-stop lp request with the clock running");

      // published state and wake latency once things are steady, and not while a global
      // sequence holds the device in self-refresh of its own
      settled = !vif.gseq_own && (cycle - dev_since > 8) && (cycle - clock_since > 8) && !vif.lp_req == !vif.lp_ack;
      expected_state = (dev == DEV_PD) ? 1 : (dev == DEV_SR) ? (vif.clk_disable ? 3 : 2) : (dev == DEV_DS) ? 4 : 0;
      expected_latency = latency(dev, vif.clk_disable);
      if (expected_latency > 4095) expected_latency = 4095;
      if (settled && vif.pwr_state != 4'(expected_state)) begin
        error(cycle, $sformatf("power state %0d, expected %0d", vif.pwr_state, expected_state));
      end
      if (settled && vif.wake_lat != 12'(expected_latency)) begin
        error(cycle, $sformatf("wake latency %0d, expected %0d", vif.wake_lat, expected_latency));
      end

      // a frequency change shows self-refresh from the cycle after it owns the channel
      freq_own_cycles = (vif.gseq_own && vif.gseq_freq) ? freq_own_cycles + 1 : 0;
      if (freq_own_cycles > 1 && vif.pwr_state != 4'd2) begin
        error(cycle, $sformatf("power state %0d during a frequency change, expected 2", vif.pwr_state));
      end

      // PHY_TIMEOUT of the lp handshake, counted from the first cycle the PHY owes an answer
      if (lp_stuck && stuck_since < 0 && vif.lp_req != vif.lp_ack) stuck_since = cycle;
      if (vif.pwr_timeout && !blocked) begin
        blocked = 1'b1;
        if (stuck_since < 0) error(cycle, "PHY_TIMEOUT without a late lp handshake");
        else if (cycle - stuck_since < phy_timeout) error(cycle, $sformatf("PHY_TIMEOUT after %0d cycles, limit %0d", cycle - stuck_since, phy_timeout));
        $display("cycle %0d: PHY_TIMEOUT %0d cycles after the lp handshake stalled", cycle, cycle - stuck_since);
      end
      if (stuck_since >= 0 && !blocked && cycle - stuck_since > phy_timeout + 4) begin
        error(cycle, "lp handshake stalled beyond PHY_TIMEOUT without an abort");
        stuck_since = cycle;
      end
      if (blocked) begin
        if (!vif.pwr_timeout) error(cycle, "PHY_TIMEOUT fell without a reset");
        if (vif.own_traffic) error(cycle, "traffic allowed after a PHY timeout");
        if (vif.lp_req) error(cycle, "lp request held after a PHY timeout");
        return;
      end

      // progress
      ref_due_in_pd = (dev == DEV_PD && vif.ref_due && !vif.phyupd_req && !vif.phyupd_ack) ? ref_due_in_pd + 1 : 0;
      if (ref_due_in_pd > 40) begin
        error(cycle, "due refresh did not wake the channel from power-down");
        ref_due_in_pd = 0;
      end
      if (queued != 0 && !vif.own_traffic && !vif.gseq_req && upd_state == 0 && cycle - waiting_since > 1200) begin
        error(cycle, "waiting traffic did not wake the channel");
        waiting_since = cycle;
      end
      if (pseq_step != 0 && cycle - pseq_since > 3000) begin
        error(cycle, "maintenance request not served");
        pseq_since = cycle;
      end
      if (gseq_step != 0 && cycle - gseq_since > 4000) begin
        error(cycle, "global request not served");
        gseq_since = cycle;
      end
    endfunction

    // sequencer port of the scheduler: accept after a short delay, never with the clock stopped
    function void drive_seq(longint cycle);
      vif.seq_ready = 1'b0;
      if (seq_pulsed) begin
        seq_pulsed = 1'b0;
        seq_delay = $urandom_range(3, 0);
        return;
      end
      if (!vif.seq_valid) begin
        seq_delay = $urandom_range(3, 0);
        return;
      end
      if (seq_delay > 0) begin
        seq_delay--;
        return;
      end
      if (vif.clk_disable) return;
      if (vif.phyupd_ack) error(cycle, "sequencer command during a PHY update");
      if (trace) $display("TRACE %0d op %0d power %0b dev %s idle %0d queued %0d pending %0b sr_req %0b", cycle, vif.seq_op, vif.pwr_gnt, dev.name(), idle_count, queued, vif.adm_pending, vif.sr_req);
      apply(cycle, vif.seq_op, vif.pwr_gnt);
      vif.seq_ready = 1'b1;
      seq_pulsed = 1'b1;
    endfunction

    function void drive_traffic(longint cycle);
      // bursts separated by idle periods long enough for power-down and self-refresh
      vif.adm_pending = 1'b0;
      if (idle_left > 0) begin
        idle_left--;
      end else if (chance(250)) begin
        if (queued == 0) waiting_since = cycle;
        vif.adm_pending = 1'b1;
        queued++;
        if (chance(20)) idle_left = $urandom_range(2500, 100);
      end
      if (queued > 0 && vif.own_traffic && chance(400)) begin
        queued--;
        banks_open = 1'b1;
        if (queued == 0) waiting_since = cycle;
      end
      vif.sched_idle = (queued == 0);
      vif.rdq_count = 6'(queued > 40 ? 40 : queued);
      vif.wrq_count = '0;
      vif.pipe_busy = vif.own_traffic && queued > 0 && chance(300);

      if (ref_due_left > 0) ref_due_left--;
      else if (chance(1)) ref_due_left = $urandom_range(60, 10);
      vif.ref_due = (ref_due_left > 0);
      if (ref_hold_left > 0) ref_hold_left--;
      else if (chance(2)) ref_hold_left = $urandom_range(120, 10);
      vif.ref_seq_ok = (ref_hold_left == 0);

      if (chance(1)) vif.sr_req = chance(300);
      if (chance(1)) vif.deep_req = chance(400);
    endfunction

    function void drive_maint(longint cycle);
      vif.pseq_valid = 1'b0;
      case (pseq_step)
        0: begin
          if (chance(1) && chance(400)) begin
            vif.pseq_req = 1'b1;
            pseq_step = 1;
            pseq_since = cycle;
          end
        end
        1, 2: begin
          if (vif.pseq_ready) pseq_step++;
          if (vif.pseq_gnt && pseq_step < 3) begin
            vif.pseq_valid = 1'b1;
            vif.pseq_op = (pseq_step == 1) ? OP_MPC : OP_MRR;
          end
        end
        default: begin
          vif.pseq_req = 1'b0;
          pseq_step = 0;
          count_maint++;
        end
      endcase
    endfunction

    // global owner: stop, wait for both flags, own, send the sequence, release
    function void drive_global(longint cycle);
      vif.gseq_valid = 1'b0;
      case (gseq_step)
        0: begin
          if (chance(1) && chance(250)) begin
            vif.gseq_req = 1'b1;
            vif.gseq_stop = 1'b1;
            vif.gseq_freq = chance(600);
            gseq_step = 1;
            gseq_since = cycle;
          end
        end
        1: begin
          if (vif.gfree && vif.drained) gseq_step = 9;
        end
        9: begin
          vif.gseq_own = 1'b1;
          gseq_skip_sre = vif.pwr_state inside {4'd2, 4'd3};
          if (vif.clk_disable || dev == DEV_DS || dev == DEV_PD) error(cycle, "channel handed over asleep");
          if (gseq_skip_sre) count_freq_in_sr++;
          gseq_step = vif.gseq_freq ? (gseq_skip_sre ? 4 : 2) : 6;
        end
        default: begin
          if (vif.gseq_ready) gseq_step++;
          case (gseq_step)
            2: vif.gseq_op = OP_PREAB;
            3: vif.gseq_op = OP_SRE;
            4: vif.gseq_op = OP_MRW1;
            5: vif.gseq_op = OP_SRX;
            6: vif.gseq_op = OP_MRW1;
            7: vif.gseq_op = OP_MPC;
            default: ;
          endcase
          if (gseq_step == 6 && vif.gseq_freq) gseq_step = 8;
          if (gseq_step == 8) begin
            vif.gseq_req = 1'b0;
            vif.gseq_stop = 1'b0;
            vif.gseq_own = 1'b0;
            vif.gseq_freq = 1'b0;
            gseq_step = 0;
            count_global++;
          end else begin
            vif.gseq_valid = !vif.gseq_ready;
          end
        end
      endcase
    endfunction

    function void drive_phy(longint cycle);
      // low-power handshake
      if (lp_stuck_test && !lp_stuck && cycle > cycles * 3 / 4 && vif.lp_req != vif.lp_ack) lp_stuck = 1'b1;
      if (vif.lp_req != vif.lp_ack) begin
        if (lp_delay > 0) lp_delay--;
        else if (!lp_stuck) vif.lp_ack = vif.lp_req;
      end else begin
        lp_delay = $urandom_range(8, 1);
      end

      // PHY update
      case (upd_state)
        0: begin
          if (chance(2) && !vif.phyupd_ack && (!lp_stuck || blocked)) begin
            vif.phyupd_req = 1'b1;
            upd_state = 1;
            upd_since = cycle;
            upd_low_power = (dev != DEV_ACTIVE) && !vif.gseq_req;
          end
        end
        1: begin
          if (upd_low_power && dev == DEV_ACTIVE) upd_low_power = 1'b0;
          if (vif.phyupd_ack) begin
            if (upd_low_power) begin
              count_update_low_power++;
              if (cycle - upd_since > 16) error(cycle, "PHY update in low power not acknowledged at once");
            end
            upd_hold = $urandom_range(10, 1);
            upd_state = 2;
          end else if (cycle - upd_since > 6000) begin
            error(cycle, "PHY update never acknowledged");
            upd_since = cycle;
          end
        end
        default: begin
          if (upd_hold == 0) begin
            vif.phyupd_req = 1'b0;
            upd_state = 0;
          end else begin
            upd_hold--;
          end
        end
      endcase
    endfunction

    // Directed cases. The sequencer stand-in takes every command in the cycle it is shown, so
    // command spacing in cycles is that of the design.
    longint       d_cycle;
    bit [4:0]     d_op[$];
    longint       d_at[$];

    task d_step();
      @(negedge vif.clk);
      d_cycle++;
      vif.seq_ready = 1'b0;
      vif.seq_phase = 1'b0;
      vif.seq_later = 1'b0;
      vif.late_valid = 1'b0;
      vif.lp_ack = vif.lp_req;
      if (vif.seq_valid && !vif.clk_disable) begin
        d_op.push_back(vif.seq_op);
        d_at.push_back(d_cycle);
        if (trace) $display("TRACE %0d op %0d power %0b", d_cycle, vif.seq_op, vif.pwr_gnt);
        vif.seq_ready = 1'b1;
      end
    endtask

    task d_steps(int n);
      repeat (n) d_step();
    endtask

    function int d_find(bit [4:0] op, int from);
      for (int i = from; i < d_op.size(); i++) if (d_op[i] == op) return i;
      return -1;
    endfunction

    task d_setup(int pd, int sr, int xsr);
      vif.rst_n = 1'b0;
      vif.init_done = 1'b0;
      vif.dram_reset_n = 1'b1;
      vif.sched_idle = 1'b1;
      vif.adm_pending = 1'b0;
      vif.rdq_count = '0;
      vif.wrq_count = '0;
      vif.ref_due = 1'b0;
      vif.ref_seq_ok = 1'b1;
      vif.pipe_busy = 1'b0;
      vif.seq_ready = 1'b0;
      vif.refpb_sent = 1'b0;
      vif.sr_req = 1'b0;
      vif.deep_req = 1'b0;
      vif.pseq_req = 1'b0;
      vif.pseq_valid = 1'b0;
      vif.pseq_op = '0;
      vif.pseq_arg = '0;
      vif.gseq_req = 1'b0;
      vif.gseq_freq = 1'b0;
      vif.gseq_stop = 1'b0;
      vif.gseq_own = 1'b0;
      vif.gseq_valid = 1'b0;
      vif.gseq_op = '0;
      vif.lp_ack = 1'b0;
      vif.phyupd_req = 1'b0;
      vif.cfg = '0;
      vif.cfg[CFG_PD_IDLE+:16] = 16'(pd);
      vif.cfg[CFG_SR_IDLE+:24] = 24'(sr);
      vif.cfg[CFG_PHY_TIMEOUT+:24] = 24'd30;
      vif.tim = '0;
      vif.tim[TIM_TXP+:8] = 8'd6;
      vif.tim[TIM_TXSR+:16] = 16'(xsr);
      vif.tim[TIM_TXDSM+:16] = 16'd40;
      vif.tim[TIM_TCKE+:8] = 8'd6;
      vif.tim[TIM_TSR+:8] = 8'd10;
      repeat (5) @(negedge vif.clk);
      vif.rst_n = 1'b1;
      repeat (3) @(negedge vif.clk);
      vif.init_done = 1'b1;
      d_cycle = 0;
      d_op.delete();
      d_at.delete();
    endtask

    // Power-down that runs into the self-refresh idle time goes on from PDX to PREAB in the
    // next cycle, with the grant kept.
    task d_pd_to_sr();
      int pdx;
      d_setup(20, 150, 60);
      d_steps(400);
      pdx = d_find(OP_PDX, 0);
      if (d_find(OP_PDE, 0) < 0) error(d_cycle, "no power-down entry");
      if (pdx < 0 || pdx + 2 >= d_op.size()) begin
        error(d_cycle, "no exit from power-down into self-refresh");
      end else begin
        if (d_op[pdx+1] != OP_PREAB || d_op[pdx+2] != OP_SRE) error(d_cycle, $sformatf(
            "after PDX ops %0d %0d, expected PREAB SRE", d_op[pdx+1], d_op[pdx+2]));
        if (d_at[pdx+1] != d_at[pdx] + 1) error(d_cycle, $sformatf(
            "PREAB %0d cycles after PDX, expected the next cycle", d_at[pdx+1] - d_at[pdx]));
      end
      if (vif.pwr_state != 4'd2) error(d_cycle, $sformatf("power state %0d, expected 2", vif.pwr_state));
    endtask

    // A new request while PREAB is out cancels the entry, after PDE the exit follows TCKE.
    task d_entry_abort();
      int pde;
      int pdx;
      d_setup(20, 0, 60);
      while (d_find(OP_PREAB, 0) < 0 && d_cycle < 200) d_step();
      vif.adm_pending = 1'b1;
      vif.rdq_count = 6'd1;
      vif.sched_idle = 1'b0;
      d_steps(20);
      if (d_find(OP_PDE, 0) >= 0) error(d_cycle, "PDE sent after a request met the PREAB");
      if (!vif.own_traffic) error(d_cycle, "traffic not resumed after an aborted entry");
      vif.adm_pending = 1'b0;
      vif.rdq_count = 6'd0;
      vif.sched_idle = 1'b1;
      while (d_find(OP_PDE, 0) < 0 && d_cycle < 400) d_step();
      pde = d_find(OP_PDE, 0);
      vif.adm_pending = 1'b1;
      vif.rdq_count = 6'd1;
      vif.sched_idle = 1'b0;
      d_steps(40);
      pdx = d_find(OP_PDX, 0);
      if (pde < 0 || pdx < 0) begin
        error(d_cycle, "no PDE and PDX around a request after the entry");
      end else if (d_at[pdx] - d_at[pde] > 3 + 2 + 3 + 4) begin
        error(d_cycle, $sformatf("PDX %0d cycles after PDE with a request waiting", d_at[pdx] - d_at[pde]));
      end
    endtask

    // An acknowledged PHY update held past PHY_TIMEOUT blocks the channel until reset.
    task d_upd_timeout();
      longint acked;
      d_setup(0, 0, 60);
      vif.adm_pending = 1'b1;
      vif.rdq_count = 6'd1;
      vif.sched_idle = 1'b0;
      d_steps(10);
      vif.phyupd_req = 1'b1;
      while (!vif.phyupd_ack && d_cycle < 100) d_step();
      acked = d_cycle;
      while (!vif.upd_timeout && d_cycle < 200) d_step();
      if (!vif.upd_timeout) error(d_cycle, "no timeout for a PHY update held too long");
      else if (d_cycle - acked < 30) error(d_cycle, $sformatf("update timeout after %0d cycles, limit 30", d_cycle - acked));
      vif.phyupd_req = 1'b0;
      d_steps(50);
      if (!vif.phyupd_ack) error(d_cycle, "acknowledge dropped after an update timeout");
      if (!vif.upd_timeout) error(d_cycle, "update timeout fell without a reset");
      if (vif.own_traffic) error(d_cycle, "traffic allowed after an update timeout");
    endtask

    // A global sequence after a power SRX keeps TXSR of a set loaded after that SRX.
    task d_txsr_load();
      int srx;
      int first;
      d_setup(0, 30, 40);
      d_steps(200);
      if (vif.pwr_state != 4'd2) error(d_cycle, "no self-refresh entry");
      vif.adm_pending = 1'b1;
      vif.rdq_count = 6'd1;
      vif.sched_idle = 1'b0;
      while (d_find(OP_SRX, 0) < 0 && d_cycle < 400) d_step();
      srx = d_find(OP_SRX, 0);
      vif.tim[TIM_TXSR+:16] = 16'd200;
      vif.gseq_req = 1'b1;
      vif.gseq_stop = 1'b1;
      vif.gseq_freq = 1'b1;
      vif.adm_pending = 1'b0;
      vif.rdq_count = 6'd0;
      vif.sched_idle = 1'b1;
      while (!(vif.gfree && vif.drained) && d_cycle < 600) d_step();
      d_step();
      vif.gseq_own = 1'b1;
      vif.gseq_op = OP_PREAB;
      vif.gseq_valid = 1'b1;
      while (!vif.gseq_ready && d_cycle < 900) d_step();
      vif.gseq_valid = 1'b0;
      first = d_op.size() - 1;
      if (srx < 0 || first <= srx) begin
        error(d_cycle, "no SRX and global command");
      end else if (2 * (d_at[first] - d_at[srx]) < 200) begin
        error(d_cycle, $sformatf("global command %0d nCK after SRX, TXSR 200", 2 * (d_at[first] - d_at[srx])));
      end
      d_step();
      vif.gseq_own = 1'b0;
      vif.gseq_req = 1'b0;
      vif.gseq_stop = 1'b0;
      vif.gseq_freq = 1'b0;
    endtask

    // A reset pin that falls in self-refresh takes the state back to active without an SRX,
    // and nothing is sent to the device after the pin rises again.
    task d_reset_pin();
      int ops_before;
      d_setup(0, 40, 60);
      while (vif.pwr_state != 4'd2 && d_cycle < 400) d_step();
      if (vif.pwr_state != 4'd2) error(d_cycle, "no self-refresh entry");
      d_steps(20);
      ops_before = d_op.size();
      vif.dram_reset_n = 1'b0;
      vif.init_done = 1'b0;
      d_steps(60);
      if (vif.pwr_state != 4'd0) error(d_cycle, $sformatf("power state %0d under the reset pin", vif.pwr_state));
      vif.dram_reset_n = 1'b1;
      d_steps(10);
      vif.init_done = 1'b1;
      vif.cfg[CFG_SR_IDLE+:24] = 24'd0;
      d_steps(100);
      if (d_op.size() != ops_before) error(d_cycle, $sformatf("%0d commands after the reset pin fell, first op %0d",
                                                          d_op.size() - ops_before, d_op[ops_before]));
    endtask

    // TXSR loaded longer just after an SRX holds traffic to the new value.
    task d_txsr_traffic();
      int srx;
      int first = -1;
      d_setup(0, 40, 60);
      while (vif.pwr_state != 4'd2 && d_cycle < 400) d_step();
      if (vif.pwr_state != 4'd2) error(d_cycle, "no self-refresh entry");
      d_steps(20);
      vif.adm_pending = 1'b1;
      vif.rdq_count = 6'd1;
      vif.sched_idle = 1'b0;
      while (d_find(OP_SRX, 0) < 0 && d_cycle < 600) d_step();
      srx = d_find(OP_SRX, 0);
      vif.tim[TIM_TXSR+:16] = 16'd200;
      while (d_cycle < d_at[srx] + 150) begin
        d_step();
        if (vif.own_traffic && first < 0) first = d_cycle;
      end
      if (srx < 0) error(d_cycle, "no SRX");
      else if (first < 0) error(d_cycle, "traffic never owned the channel after the SRX");
      else if (2 * (first - d_at[srx]) + 2 < 200) error(d_cycle, $sformatf(
          "traffic owns the channel %0d nCK after SRX, TXSR 200", 2 * (first - d_at[srx])));
    endtask

    // With TRPAB of 20 nCK, PDE is offered no earlier than 10 cycles after the PREAB less the
    // 3-cycle lead for the scheduler, and a request in that gap sends the channel back to
    // traffic without PDE. The stand-in scheduler takes every command at once.
    task d_entry_gap();
      int preab;
      int pde;
      d_setup(20, 0, 60);
      vif.tim[TIM_TRPAB+:8] = 8'd20;
      while (d_find(OP_PDE, 0) < 0 && d_cycle < 300) d_step();
      preab = d_find(OP_PREAB, 0);
      pde = d_find(OP_PDE, 0);
      if (preab < 0 || pde < 0) error(d_cycle, "no PREAB and PDE after the idle time");
      else if (d_at[pde] - d_at[preab] < 7) error(d_cycle, $sformatf(
          "PDE %0d cycles after PREAB, TRPAB 20 nCK", d_at[pde] - d_at[preab]));
      vif.adm_pending = 1'b1;
      vif.rdq_count = 6'd1;
      vif.sched_idle = 1'b0;
      while (d_find(OP_PDX, 0) < 0 && d_cycle < 400) d_step();
      vif.adm_pending = 1'b0;
      vif.rdq_count = 6'd0;
      vif.sched_idle = 1'b1;
      d_op.delete();
      d_at.delete();
      while (d_find(OP_PREAB, 0) < 0 && d_cycle < 700) d_step();
      d_steps(4);
      vif.adm_pending = 1'b1;
      vif.rdq_count = 6'd1;
      vif.sched_idle = 1'b0;
      d_steps(30);
      if (d_find(OP_PREAB, 0) < 0) error(d_cycle, "no second entry");
      if (d_find(OP_PDE, 0) >= 0) error(d_cycle, "PDE sent after a request arrived in the TRPAB gap");
      if (!vif.own_traffic) error(d_cycle, "traffic not resumed after an entry aborted in the gap");
    endtask

    // A REFpb sent just before the entry holds PDE for TRFCPB (60 nCK) from that REFpb, less
    // the 3-cycle lead, and a request in that time still aborts the entry.
    task d_entry_refresh();
      int ref_at;
      int pde;
      d_setup(20, 0, 60);
      vif.tim[TIM_TRFCPB+:16] = 16'd60;
      d_steps(15);
      vif.refpb_sent = 1'b1;
      d_step();
      vif.refpb_sent = 1'b0;
      ref_at = d_cycle;
      while (d_find(OP_PDE, 0) < 0 && d_cycle < 300) d_step();
      pde = d_find(OP_PDE, 0);
      if (d_find(OP_PREAB, 0) < 0 || pde < 0) error(d_cycle, "no PREAB and PDE after the idle time");
      else if (d_at[pde] - ref_at < 26) error(d_cycle, $sformatf(
          "PDE %0d cycles after a REFpb, TRFCPB 60 nCK", d_at[pde] - ref_at));
      vif.adm_pending = 1'b1;
      vif.rdq_count = 6'd1;
      vif.sched_idle = 1'b0;
      while (d_find(OP_PDX, 0) < 0 && d_cycle < 400) d_step();
      vif.adm_pending = 1'b0;
      vif.rdq_count = 6'd0;
      vif.sched_idle = 1'b1;
      d_op.delete();
      d_at.delete();
      d_steps(10);
      vif.refpb_sent = 1'b1;
      d_step();
      vif.refpb_sent = 1'b0;
      while (d_find(OP_PREAB, 0) < 0 && d_cycle < 700) d_step();
      d_steps(2);
      vif.adm_pending = 1'b1;
      vif.rdq_count = 6'd1;
      vif.sched_idle = 1'b0;
      d_steps(40);
      if (d_find(OP_PREAB, 0) < 0) error(d_cycle, "no second entry");
      if (d_find(OP_PDE, 0) >= 0) error(d_cycle, "PDE sent after a request arrived during a REFpb");
      if (!vif.own_traffic) error(d_cycle, "traffic not resumed after an entry aborted during a REFpb");
    endtask

    // Phase cases. This stand-in follows the scheduler's sequencer port more closely: a command
    // shown in cycle n is picked then and issued in cycle n + 1 at the earliest, at the first
    // clock (2 * cycle + phase) that the interface specification allows. No command is picked in
    // the cycle after one was issued. PDE and DSX are put in the phase the case asks for. A PDE
    // whose argument asks for its PDX has it taken in the next cycle and sent at PDE + TCKE, as
    // the issue stage does, when that clock lies within two cycles of the PDE's cycle. The
    // limits below are the bench's own, from the programmed TCKE and TXDSM, and the timing engine
    // is modelled with the TXDSM in force at the DSX.
    localparam int PDE_ARG_FOLLOW = 11;

    longint       ph_shown;
    bit           ph_first;
    bit           ph_waiting;
    longint       ph_arrive;
    int           ph_admit;
    bit           ph_queued;
    bit           ph_issued;
    bit           ph_hold;
    bit           ph_follow;
    longint       ph_pde_cycle;
    longint       ph_late;
    longint       ph_pde_clock;
    longint       ph_dsx_clock;
    int           ph_dsx_txdsm;
    bit [4:0]     ph_op[$];
    longint       ph_clock[$];

    function longint ph_legal(bit [4:0] op);
      case (op)
        OP_PDX: return ph_pde_clock + longint'(vif.tim[TIM_TCKE+:8]);
        OP_DSE: return (ph_dsx_clock < 0) ? 0 : ph_dsx_clock + ph_dsx_txdsm;
        default: return 0;
      endcase
    endfunction

    task ph_step();
      longint legal;
      longint clock;
      @(negedge vif.clk);
      d_cycle++;

      // The scheduler is not idle in the cycle after it issued a command. A request that
      // arrives at ph_arrive waits ph_admit cycles at admission, then shows in the queue count,
      // and the scheduler's registered idle flag falls a cycle after that.
      if (ph_arrive >= 0) begin
        vif.adm_pending = (d_cycle >= ph_arrive) && (d_cycle < ph_arrive + ph_admit);
        vif.rdq_count = (d_cycle >= ph_arrive + ph_admit) ? 6'd1 : 6'd0;
        vif.sched_idle = !ph_queued && !ph_issued;
        ph_queued = (vif.rdq_count != 6'd0);
      end else begin
        vif.adm_pending = ph_waiting;
        vif.rdq_count = ph_waiting ? 6'd1 : 6'd0;
        vif.sched_idle = !ph_waiting && !ph_issued;
      end
      ph_issued = 1'b0;

      vif.seq_ready = 1'b0;
      vif.seq_phase = 1'b0;
      vif.seq_later = 1'b0;
      vif.late_valid = ph_late >= 0;
      vif.late_phase = ph_late[0];
      ph_late = -1;
      vif.lp_ack = vif.lp_req;
      if (!vif.seq_valid || vif.clk_disable) begin
        ph_shown = -1;
        ph_hold = 1'b0;
        return;
      end

      // PDX taken by the issue stage straight after its PDE
      if (ph_follow && (d_cycle == ph_pde_cycle + 1) && vif.seq_arg_q[PDE_ARG_FOLLOW] &&
          (vif.seq_op == OP_PDX)) begin
        longint gap = ph_pde_clock - 2 * ph_pde_cycle + longint'(vif.tim[TIM_TCKE+:8]);
        ph_follow = 1'b0;
        if (gap <= 5) begin
          clock = 2 * ph_pde_cycle + ((gap < 2) ? 2 : gap);
          if (trace) $display("TRACE %0d op %0d clock %0d, after the PDE", d_cycle, vif.seq_op, clock);
          ph_op.push_back(vif.seq_op);
          ph_clock.push_back(clock);
          vif.seq_ready = 1'b1;
          vif.seq_phase = clock[0];
          vif.seq_later = (clock >= 2 * d_cycle + 2);
          if (vif.seq_later) ph_late = clock;
          ph_shown = -1;
          ph_issued = 1'b1;
          ph_hold = 1'b1;
          return;
        end
      end
      ph_follow = 1'b0;

      if (ph_hold) begin
        ph_hold = 1'b0;
        ph_shown = -1;
        return;
      end
      if (ph_shown < 0) begin
        ph_shown = d_cycle;
        return;
      end
      legal = ph_legal(vif.seq_op);
      if (vif.seq_op inside {OP_PDE, OP_DSX}) clock = 2 * d_cycle + ph_first;
      else if (2 * d_cycle >= legal) clock = 2 * d_cycle;
      else if (2 * d_cycle + 1 >= legal) clock = 2 * d_cycle + 1;
      else return;
      if (vif.seq_op == OP_PDE) begin
        ph_pde_clock = clock;
        ph_pde_cycle = d_cycle;
        ph_follow = 1'b1;
      end
      if (vif.seq_op == OP_DSX) begin
        ph_dsx_clock = clock;
        ph_dsx_txdsm = int'(vif.tim[TIM_TXDSM+:16]);
      end
      if (trace) $display("TRACE %0d op %0d clock %0d", d_cycle, vif.seq_op, clock);
      ph_op.push_back(vif.seq_op);
      ph_clock.push_back(clock);
      vif.seq_ready = 1'b1;
      vif.seq_phase = clock[0];
      ph_shown = -1;
      ph_issued = 1'b1;
      ph_hold = 1'b1;
    endtask

    function longint ph_last(bit [4:0] op);
      for (int i = ph_op.size() - 1; i >= 0; i--) if (ph_op[i] == op) return ph_clock[i];
      return -1;
    endfunction

    task ph_setup(int pd, int sr, bit first_phase);
      d_setup(pd, sr, 60);
      ph_shown = -1;
      ph_first = first_phase;
      ph_waiting = 1'b0;
      ph_arrive = -1;
      ph_admit = 1;
      ph_queued = 1'b0;
      ph_issued = 1'b0;
      ph_hold = 1'b0;
      ph_follow = 1'b0;
      ph_pde_cycle = -1;
      ph_late = -1;
      ph_pde_clock = -1;
      ph_dsx_clock = -1;
      ph_dsx_txdsm = 0;
      ph_op.delete();
      ph_clock.delete();
    endtask

    // A read that arrives while the PDE is being sent must see PDX at exactly PDE + TCKE,
    // whichever phase that falls in.
    task d_pdx_phase(int tcke_list[$], int first_list[$]);
      int seen[2] = '{0, 0};
      foreach (tcke_list[t]) begin
        foreach (first_list[f]) begin
          longint pde;
          longint pdx;
          ph_setup(20, 0, first_list[f][0]);
          vif.tim[TIM_TCKE+:8] = 8'(tcke_list[t]);
          while (!(vif.seq_valid && vif.seq_op == OP_PDE) && d_cycle < 300) ph_step();
          ph_waiting = 1'b1;
          while (ph_last(OP_PDE) < 0 && d_cycle < 300) ph_step();
          while (ph_last(OP_PDX) < 0 && d_cycle < 600) ph_step();
          pde = ph_last(OP_PDE);
          pdx = ph_last(OP_PDX);
          $display("TCKE %0d: PDE at nCK %0d, PDX at nCK %0d (+%0d, phase %0d)", tcke_list[t], pde,
                   pdx, pdx - pde, pdx % 2);
          if (pde < 0 || pdx < 0) error(d_cycle, $sformatf("no PDE and PDX with TCKE %0d", tcke_list[t]));
          else if (pdx - pde != tcke_list[t]) error(d_cycle, $sformatf(
              "PDX %0d nCK after PDE with a read waiting, TCKE %0d", pdx - pde, tcke_list[t]));
          else seen[pdx % 2]++;
          repeat (4) ph_step();
          if (!vif.own_traffic) error(d_cycle, "traffic not resumed after PDX");
          ph_waiting = 1'b0;
          ph_step();
        end
      end
      if (tcke_list.size() > 1 && (seen[0] == 0 || seen[1] == 0)) error(d_cycle, $sformatf(
          "PDX at TCKE in phase 0 %0d times and in phase 1 %0d times", seen[0], seen[1]));
    endtask

    // A read that reaches admission while the PDE is offered or sent moves on to its queue
    // before the scheduler reports it, so for a cycle only the queue count shows it. The PDX
    // must still go at exactly PDE + TCKE, for every admission time of one to three cycles.
    task d_pdx_queue();
      int tcke_list[9] = '{3, 4, 5, 6, 7, 8, 9, 10, 101};
      for (int t = 0; t < 9; t++) begin
        for (int first = 0; first < 2; first++) begin
          for (int admit = 1; admit <= 3; admit++) begin
            for (int late = 0; late < 2; late++) begin
              longint pde;
              longint pdx;
              ph_setup(20, 0, first[0]);
              vif.tim[TIM_TCKE+:8] = 8'(tcke_list[t]);
              while (!(vif.seq_valid && vif.seq_op == OP_PDE) && d_cycle < 300) ph_step();
              ph_arrive = d_cycle + late;
              ph_admit = admit;
              vif.adm_pending = (late == 0);
              while (ph_last(OP_PDX) < 0 && d_cycle < 600) ph_step();
              pde = ph_last(OP_PDE);
              pdx = ph_last(OP_PDX);
              if (trace) $display("TCKE %0d phase %0d admission %0d late %0d: PDE at nCK %0d, PDX at nCK %0d",
                                  tcke_list[t], first, admit, late, pde, pdx);
              if (pde < 0 || pdx < 0) error(d_cycle, $sformatf("no PDE and PDX with TCKE %0d", tcke_list[t]));
              else if (pdx - pde != tcke_list[t]) error(d_cycle, $sformatf(
                  "PDX %0d nCK after PDE, TCKE %0d, PDE phase %0d, read at admission %0d cycles from %0s",
                  pdx - pde, tcke_list[t], first, admit, late ? "the PDE" : "its offer"));
              repeat (4) ph_step();
              if (!vif.own_traffic) error(d_cycle, "traffic not resumed after PDX");
            end
          end
        end
      end
    endtask

    // The other exits share the wake. Once a request has reached admission, the channel must
    // not go deeper (clock stop, DSE), whichever cycle the request moves to its queue. Each
    // case lets a request arrive in turn at every cycle of a window after the entry command.
    task d_wake_queue_one(string name, int pd, int sr, bit stop, bit deep);
      for (int offset = 0; offset < 16; offset++) begin
        for (int admit = 1; admit <= 3; admit++) begin
          longint arrive;
          longint deeper;
          string  what;
          bit     lp_prev;
          bit     dse_prev;
          ph_setup(pd, sr, offset[0]);
          vif.cfg[CFG_CLK_STOP] = stop;
          vif.tim[TIM_TCKE+:8] = 8'd8;
          vif.tim[TIM_TSR+:8] = 8'd12;
          vif.tim[TIM_TXDSM+:16] = 16'd20;
          vif.deep_req = deep;

          // deep sleep, then DSX and a new DSE that the request meets
          if (deep) begin
            while (vif.pwr_state != 4'd4 && d_cycle < 600) ph_step();
            if (vif.pwr_state != 4'd4) error(d_cycle, $sformatf("%s: no deep sleep", name));
            repeat (10) ph_step();
            vif.deep_req = 1'b0;
            while (ph_last(OP_DSX) < 0 && d_cycle < 800) ph_step();
            vif.deep_req = 1'b1;
          end else begin
            while (ph_last(sr != 0 ? OP_SRE : OP_PDE) < 0 && d_cycle < 600) ph_step();
          end

          arrive = d_cycle + offset;
          ph_arrive = arrive;
          ph_admit = admit;
          vif.adm_pending = (offset == 0);
          deeper = -1;
          lp_prev = vif.lp_req;
          dse_prev = vif.seq_valid && (vif.seq_op == OP_DSE);
          while (!(vif.own_traffic && d_cycle >= arrive + admit) && d_cycle < arrive + 3000) begin
            bit dse_shown;
            ph_step();
            dse_shown = vif.seq_valid && (vif.seq_op == OP_DSE);
            if (deeper < 0 && d_cycle > arrive && vif.lp_req && !lp_prev && vif.clk_disable) begin
              deeper = d_cycle;
              what = "clock stop";
            end
            if (deeper < 0 && d_cycle > arrive && dse_shown && !dse_prev) begin
              deeper = d_cycle;
              what = "DSE";
            end
            lp_prev = vif.lp_req;
            dse_prev = dse_shown;
          end
          if (deeper >= 0) error(deeper, $sformatf(
              "%s: %s %0d cycles after a request reached admission, %0d cycles there", name, what,
              deeper - arrive, admit));
          if (!vif.own_traffic) error(d_cycle, $sformatf("%s: request not served", name));
          ph_arrive = -1;
          vif.deep_req = 1'b0;
          repeat (4) ph_step();
        end
      end
    endtask

    task d_wake_queue();
      d_wake_queue_one("power-down, clock stop", 20, 0, 1'b1, 1'b0);
      d_wake_queue_one("self-refresh, clock stop", 0, 20, 1'b1, 1'b0);
      d_wake_queue_one("deep sleep", 0, 20, 1'b0, 1'b1);
    endtask

    // DEEP_SLEEP dropped in deep sleep gives DSX, and set again at once the next DSE must come at
    // exactly DSX + TXDSM. With grow set, TXDSM is lengthened in the cycle after the DSX, which
    // the timing engine does not see, so the arbiter must hold the DSE to the new value.
    task d_dse_phase(bit grow);
      int txdsm_list[3] = '{40, 41, 2813};
      int seen[2] = '{0, 0};
      foreach (txdsm_list[t]) begin
        for (int first = 0; first < 2; first++) begin
          longint dsx;
          longint dse;
          int wanted;
          ph_setup(0, 40, first[0]);
          vif.tim[TIM_TXDSM+:16] = 16'(txdsm_list[t]);
          vif.deep_req = 1'b1;
          while (vif.pwr_state != 4'd4 && d_cycle < 600) ph_step();
          if (vif.pwr_state != 4'd4) error(d_cycle, "no deep sleep");
          repeat (10) ph_step();
          vif.deep_req = 1'b0;
          while (ph_last(OP_DSX) < 0 && d_cycle < 800) ph_step();
          vif.deep_req = 1'b1;
          wanted = txdsm_list[t];
          if (grow) begin
            ph_step();
            wanted = txdsm_list[t] + 21;
            vif.tim[TIM_TXDSM+:16] = 16'(wanted);
          end
          while ((ph_op.size() == 0 || ph_op[$] != OP_DSE) && d_cycle < 4000) ph_step();
          dsx = ph_last(OP_DSX);
          dse = ph_op[$] == OP_DSE ? ph_clock[$] : -1;
          $display("TXDSM %0d%s: DSX at nCK %0d, DSE at nCK %0d (+%0d, phase %0d)", txdsm_list[t],
                   grow ? $sformatf(" then %0d", wanted) : "", dsx, dse, dse - dsx, dse % 2);
          if (dsx < 0 || dse < 0) error(d_cycle, $sformatf("no DSX and DSE with TXDSM %0d", wanted));
          else if (grow ? (dse - dsx < wanted) : (dse - dsx != wanted)) error(d_cycle, $sformatf(
              "DSE %0d nCK after DSX, TXDSM %0d", dse - dsx, wanted));
          else seen[dse % 2]++;
          vif.deep_req = 1'b0;
          repeat (10) ph_step();
        end
      end
      if (!grow && (seen[0] == 0 || seen[1] == 0)) error(d_cycle, $sformatf(
          "DSE at TXDSM in phase 0 %0d times and in phase 1 %0d times", seen[0], seen[1]));
    endtask

    // The global owner takes the channel in the cycle after it sees gfree and drained. When
    // refresh room runs out in between, the arbiter must not start its closing PREAB, because
    // the owner already drives the channel and its PHY handshakes from then on. With the owner
    // still waiting for the other channel, the PREAB must still go out.
    task d_gfree_close();
      int ops_before;
      for (int round = 0; round < 2; round++) begin
        bit take = (round == 0);
        d_setup(0, 0, 4);
        d_steps(20);
        vif.gseq_req = 1'b1;
        vif.gseq_stop = 1'b1;
        while (!(vif.gfree && vif.drained) && d_cycle < 200) d_step();
        if (!vif.gfree) error(d_cycle, "no gfree for a global request");
        vif.ref_seq_ok = 1'b0;
        ops_before = d_op.size();
        d_step();
        if (take) begin
          vif.gseq_own = 1'b1;
          vif.gseq_op = OP_MRW1;
          vif.gseq_valid = 1'b1;
          for (int i = 0; i < 20 && !vif.gseq_ready; i++) d_step();
          vif.gseq_valid = 1'b0;
          d_steps(10);
          for (int i = ops_before; i < d_op.size(); i++)
            if (d_op[i] != OP_MRW1) error(d_at[i], $sformatf(
                "op %0d on the port after the owner took the channel on gfree", d_op[i]));
          if (d_find(OP_MRW1, ops_before) < 0) error(d_cycle, "global command not sent");
          vif.gseq_own = 1'b0;
        end else begin
          d_steps(20);
          if (d_find(OP_PREAB, ops_before) < 0) error(d_cycle,
              "no closing PREAB for a global request waiting on refresh room");
        end
        vif.gseq_req = 1'b0;
        vif.gseq_stop = 1'b0;
        vif.ref_seq_ok = 1'b1;
        d_steps(10);
      end
    endtask

    // An MRR of MR4 is granted without refresh room, and any other maintenance request waits
    // for the room. A pending global request keeps both back.
    task d_mr4_ask(bit [4:0] op, bit [7:0] ma, int cycles, output bit granted);
      vif.pseq_req = 1'b1;
      vif.pseq_op = op;
      vif.pseq_arg = {2'b00, ma, 8'd0};
      granted = 0;
      for (int i = 0; i < cycles && !granted; i++) begin
        d_step();
        granted = vif.pseq_gnt;
      end
      if (granted) begin
        int sent = d_op.size();
        vif.pseq_valid = 1'b1;
        for (int i = 0; i < 20 && d_op.size() == sent; i++) d_step();
        if (d_op.size() == sent) error(d_cycle, "maintenance command not taken");
        vif.pseq_valid = 1'b0;
        d_steps(4);
      end
      vif.pseq_req = 1'b0;
      d_steps(4);
    endtask

    task d_mr4_room();
      bit granted;
      d_setup(0, 0, 4);
      vif.ref_seq_ok = 1'b0;

      d_mr4_ask(OP_MPC, 8'h4F, 50, granted);
      if (granted) error(d_cycle, "MPC granted without refresh room");
      d_mr4_ask(OP_MRR, 8'd35, 50, granted);
      if (granted) error(d_cycle, "MRR of MR35 granted without refresh room");
      for (int i = 0; i < 2; i++) begin
        d_mr4_ask(OP_MRR, 8'd4, 4, granted);
        if (!granted) error(d_cycle, $sformatf("MR4 read %0d not granted without refresh room", i));
      end

      vif.gseq_req = 1'b1;
      d_mr4_ask(OP_MRR, 8'd4, 30, granted);
      if (granted) error(d_cycle, "MR4 read granted with a global request pending");
      vif.gseq_req = 1'b0;
      d_steps(4);

      vif.ref_seq_ok = 1'b1;
      d_mr4_ask(OP_MPC, 8'h4F, 4, granted);
      if (!granted) error(d_cycle, "MPC not granted with refresh room");
    endtask

    task run_directed(string which);
      case (which)
        "pd_to_sr": d_pd_to_sr();
        "entry_abort": d_entry_abort();
        "upd_timeout": d_upd_timeout();
        "txsr_load": d_txsr_load();
        "reset_pin": d_reset_pin();
        "txsr_traffic": d_txsr_traffic();
        "entry_gap": d_entry_gap();
        "entry_refresh": d_entry_refresh();
        "pdx_phase": d_pdx_phase('{4, 5, 6, 7, 8, 9, 101}, '{0, 1});
        "pdx_tcke3": d_pdx_phase('{3}, '{0, 1});
        "pdx_queue": d_pdx_queue();
        "wake_queue": d_wake_queue();
        "gfree_close": d_gfree_close();
        "mr4_room": d_mr4_room();
        "dse_phase": d_dse_phase(1'b0);
        "dse_txdsm_load": d_dse_phase(1'b1);
        default: error(-1, {"unknown directed case ", which});
      endcase
      if (errors == 0) $display("TEST PASSED");
      else $display("TEST FAILED with %0d errors", errors);
    endtask

    task run();
      string which;
      if ($value$plusargs("directed=%s", which)) begin
        run_directed(which);
        return;
      end
      vif.rst_n = 1'b0;
      vif.init_done = 1'b0;
      vif.dram_reset_n = 1'b1;
      vif.sched_idle = 1'b1;
      vif.adm_pending = 1'b0;
      vif.rdq_count = '0;
      vif.wrq_count = '0;
      vif.ref_due = 1'b0;
      vif.ref_seq_ok = 1'b1;
      vif.pipe_busy = 1'b0;
      vif.seq_ready = 1'b0;
      vif.refpb_sent = 1'b0;
      vif.sr_req = 1'b0;
      vif.deep_req = 1'b0;
      vif.pseq_req = 1'b0;
      vif.pseq_valid = 1'b0;
      vif.pseq_op = '0;
      vif.pseq_arg = '0;
      vif.gseq_req = 1'b0;
      vif.gseq_freq = 1'b0;
      vif.gseq_stop = 1'b0;
      vif.gseq_own = 1'b0;
      vif.gseq_valid = 1'b0;
      vif.gseq_op = '0;
      vif.lp_ack = 1'b0;
      vif.phyupd_req = 1'b0;
      configure(0);
      repeat (5) @(negedge vif.clk);
      vif.rst_n = 1'b1;
      repeat (3) @(negedge vif.clk);
      vif.init_done = 1'b1;

      for (longint cycle = 0; cycle < cycles; cycle++) begin
        @(negedge vif.clk);
        if (vif.clk_disable != clock_prev) begin
          clock_since = cycle;
          if (vif.clk_disable) count_clock_stop++;
        end
        for (int i = 7; i > 0; i--) idle_recent[i] = idle_recent[i-1];
        idle_recent[0] = idle_count;
        sr_req_recent = {sr_req_recent[6:0], vif.sr_req};
        deep_recent = {deep_recent[6:0], vif.deep_req};
        idle_count = (vif.sched_idle && !vif.adm_pending) ? idle_count + 1 : 0;
        check(cycle);
        if (cycle % 4000 == 3999) reconfigure = 1'b1;
        // configuration is quasi-static, so it changes only with the channel awake and busy
        if (reconfigure && dev == DEV_ACTIVE && !vif.pwr_gnt && queued > 0 && !vif.gseq_req) configure(cycle);
        drive_seq(cycle);
        drive_traffic(cycle);
        drive_maint(cycle);
        drive_global(cycle);
        drive_phy(cycle);
        clock_prev2 = clock_prev;
        clock_prev = vif.clk_disable;
      end

      if (lp_stuck_test && !blocked) error(-1, "no PHY_TIMEOUT in an lp_stuck run");
      if (count_pd < 5 || count_sr < 5) error(-1, "too few power-down or self-refresh entries");
      if (count_ds < 1 || count_clock_stop < 3) error(-1, "too few deep sleep or clock stop periods");
      if (count_global < 3 || count_maint < 3) error(-1, "too few global or maintenance sequences");
      if (count_update_low_power < 2) error(-1, "too few PHY updates in low power");
      $display("power-down %0d self-refresh %0d deep sleep %0d clock stops %0d wakes %0d",
               count_pd, count_sr, count_ds, count_clock_stop, count_wake);
      $display("global %0d (frequency change in self-refresh %0d) maintenance %0d PHY updates in low power %0d",
               count_global, count_freq_in_sr, count_maint, count_update_low_power);
      if (errors == 0) $display("TEST PASSED");
      else $display("TEST FAILED with %0d errors", errors);
    endtask
  endclass

endpackage
