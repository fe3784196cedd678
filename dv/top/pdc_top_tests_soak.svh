// Long mixed-traffic soak tests, included in pdc_top_env

    typedef enum int {
      SOAK_MIXED,
      SOAK_POWER,
      SOAK_REFRESH
    } soak_profile_t;

    typedef enum int {
      SOAK_SWITCH,
      SOAK_IDLE,
      SOAK_SELF_REFRESH,
      SOAK_DEEP_SLEEP,
      SOAK_LIST,
      SOAK_CONFIG,
      SOAK_PHY_UPDATE,
      SOAK_RATE_CODE,
      SOAK_OSC_DRIFT,
      SOAK_APB_RESET,
      SOAK_CONTROLLER_RESET,
      SOAK_REF_CONFIG
    } soak_op_t;

    task run_soak_test(string name, output bit found);
      found = 1;
      case (name)
        "top_soak_mixed": test_soak(SOAK_MIXED);
        "top_soak_power": test_soak(SOAK_POWER);
        "top_soak_refresh": test_soak(SOAK_REFRESH);
        "top_soak_zq_switch": test_soak_zq_switch();
        "top_soak_pd_to_sr": test_soak_pd_to_sr();
        "top_soak_deep_switch": test_soak_deep_switch();
        "top_soak_seq_debt": test_soak_seq_debt();
        "top_soak_seq_room": test_soak_seq_room();
        "top_soak_ref_config": test_soak_ref_config();
        "top_soak_phyupd_wake": test_soak_phyupd_wake();
        default: found = 0;
      endcase
    endtask

    // INT_STATUS bits that no soak step sets on purpose: LIST_ERR, PHY_TIMEOUT, REF_OVERFLOW,
    // MR4_ALARM, OSC_DRIFT, FREQ_ERR, MRR_TIMEOUT and CFG_ERR
    localparam logic [31:0] SOAK_INT_ERRORS = 32'h3bfa;
    localparam logic [31:0] SOAK_INT_ALL = 32'h3fff;

    soak_profile_t soak_profile;
    soak_op_t soak_current;
    bit soak_traffic_on;
    bit soak_done;
    bit soak_stopped;
    logic [31:0] soak_levels;
    int soak_ops[string];
    int soak_visits[3];
    longint soak_cycles = 80000;
    longint soak_switch_worst;
    int soak_hang_cycles = 20000;

    // traffic mix
    int soak_display_port = -1;
    int soak_depth = 12;
    int soak_error_pct = 3;
    int soak_write_pct = 45;
    int soak_pause_per_mille;
    int soak_pause_max;
    int soak_gap_min = 800;
    int soak_gap_max = 3000;
    int soak_rate_codes;
    bit soak_ref_writes;

    // settings of the run
    task soak_setup(soak_profile_t profile);
      soak_profile = profile;
      case (seed % 3)
        0: perf_settings();
        1: ;
        default: begin
          cfg.page_policy = 1;
          cfg.ba_hash0 = 'h00101;
          cfg.bg_hash1 = 'h00022;
        end
      endcase
      cfg.ch_bit = (seed % 2 == 0) ? 2 : 3 + $urandom_range(4);
      cfg.capacity_mib = (seed % 2 == 0) ? 4096 : 8192;
      cfg.zq_interval = $urandom_range(6000, 3000);
      cfg.mr4_interval = $urandom_range(2000, 800);
      cfg.phy_timeout = 6000;
      soak_depth = $urandom_range(36, 8);
      soak_write_pct = $urandom_range(60, 30);

      case (profile)
        SOAK_MIXED: begin
          cfg.pd_idle = $urandom_range(300, 60);
          cfg.sr_idle = $urandom_range(2000, 600);
          cfg.clk_stop_en = seed % 2;
          cfg.ref_pair = (seed % 3 == 2);
          cfg.osc_interval = $urandom_range(5000, 2500);
          cfg.osc_thresh = 200;
          foreach (phy[c]) phy[c].phyupd_rate = 4;
        end
        SOAK_POWER: begin
          // display reads on port 0 at a quarter of the cycles, so the lead of the age cap holds
          soak_display_port = 0;
          cfg.disp_ports = 1;
          cfg.disp_crit_age = $urandom_range(400, 150);
          cfg.reg_en[0] = 1;
          cfg.reg_rate[0] = 64;
          cfg.reg_limit[0] = 64;
          cfg.pd_idle = $urandom_range(60, 8);
          cfg.sr_idle = $urandom_range(900, 300);
          cfg.clk_stop_en = (seed % 3 != 1);
          cfg.ref_pair = (seed % 2 == 1);
          soak_pause_per_mille = 4;
          soak_pause_max = 1500;
          soak_gap_min = 500;
          soak_gap_max = 2000;
        end
        default: begin
          // code 1 nominal, code 3 half the interval, code 0 twice the interval
          cfg.ref_rate = 32'h0000_1009;
          soak_rate_codes = 1;
          foreach (dev[c]) dev[c].rate_code = 1;
          cfg.osc_interval = $urandom_range(4000, 2000);
          cfg.osc_thresh = 150;
          cfg.pd_idle = $urandom_range(200, 40);
          cfg.sr_idle = (seed % 2 == 0) ? $urandom_range(1500, 500) : 0;
          case (seed % 3)
            0: begin
              cfg.ref_postpone = 96;
              cfg.ref_urgent = 80;
              cfg.ref_pullin = 16;
            end
            1: cfg.ref_pair = 1;
            default: begin
              cfg.ref_pb_en = 0;
              cfg.ref_urgent = 40;
            end
          endcase
          foreach (phy[c]) phy[c].phyupd_rate = 2;
        end
      endcase
      // A pair round is 8 refreshes, so POSTPONE 64 would let a bank pair owe 8 refreshes, the
      // device limit, and one more while the round is under way. We keep two in hand.
      if (cfg.ref_pair) begin
        cfg.ref_postpone = 48;
        cfg.ref_urgent = 40;
      end

      // SEQ_DEBT covers the longest retraining list of the soak, about 14 refreshes at set
      // point 1 with MR4 code 3, so no list takes the debt past POSTPONE.
      cfg.ref_seq_debt = 24;
      void'($value$plusargs("soak_cycles=%d", soak_cycles));
      void'($value$plusargs("max_print=%d", pdc_report::max_print));
      $display("soak: profile %s, page policy %0d, CH_BIT %0d, capacity %0d MiB, PD %0d SR %0d clock stop %0d, refresh PB_EN %0d PAIR %0d POSTPONE %0d URGENT %0d, depth %0d, writes %0d%%",
               profile.name(), cfg.page_policy, cfg.ch_bit, cfg.capacity_mib, cfg.pd_idle,
               cfg.sr_idle, cfg.clk_stop_en, cfg.ref_pb_en, cfg.ref_pair, cfg.ref_postpone,
               cfg.ref_urgent, soak_depth, soak_write_pct);
    endtask

    task soak_after_init();
      fw.write(PDC_REG_INT_ENABLE, SOAK_INT_ALL);
      lp_list_free = fw.list_len;
      soak_levels = '0;
      set_point = 0;
    endtask

    // CTRL keeps DEEP_SLEEP and SR_REQ as levels, so every write carries them along
    task soak_ctrl(logic [31:0] pulse);
      fw.write(PDC_REG_CTRL, soak_levels | pulse);
    endtask

    function void soak_count(string what);
      if (soak_ops.exists(what)) soak_ops[what]++;
      else soak_ops[what] = 1;
    endfunction

    // stimulus
    function pdc_burst soak_burst(int p);
      bit write = $urandom_range(99) < soak_write_pct;
      int kind = $urandom_range(99);
      logic [33:0] page;
      if (kind < soak_error_pct)
        return error_burst(write, 34'(p + 1) << 20, $urandom_range(6), 8'($urandom_range(3)));
      if (kind < 12) return random_burst(write, 34'h0, 1024);
      if (kind < 35) return random_burst(write, 34'h0, 16 * 1024);
      if (kind < 80) return random_burst(write, 34'(p + 1) << 20, 256 * 1024);
      page = 34'({$urandom()} % (32'(cfg.capacity_mib) << 8)) << 12;
      return random_burst(write, page, 4096);
    endfunction

    function pdc_burst soak_display_burst(ref logic [33:0] stream);
      pdc_burst b = make(0, stream, $urandom_range(1) ? 1 : 3, 5, PDC_BURST_INCR,
                         8'($urandom_range(1)));
      stream += 34'h80;
      if (stream >= (34'(cfg.capacity_mib) << 20)) stream = 34'h1000_0000;
      return b;
    endfunction

    task soak_traffic();
      logic [33:0] stream = 34'h1000_0000;
      int pause = 0;
      while (!soak_done) begin
        @(negedge sys.clk);
        if (!soak_traffic_on) continue;
        if (pause > 0) begin
          pause--;
          continue;
        end
        if (soak_pause_per_mille != 0 && $urandom_range(999) < soak_pause_per_mille)
          pause = $urandom_range(soak_pause_max);
        foreach (master[p]) begin
          if (master[p].pending() >= soak_depth) continue;
          if (p == soak_display_port) master[p].queue(soak_display_burst(stream));
          else master[p].queue(soak_burst(p));
        end
      end
    endtask

    // A hang shows as requests outstanding with no AXI response for soak_hang_cycles.
    task soak_watch();
      int last_total = -1;
      longint last_change = dfi[0].cycle;
      while (!soak_done) begin
        int total = 0;
        bit busy = 0;
        wait_cycles(256);
        foreach (master[p]) begin
          total += master[p].reads_done + master[p].writes_done;
          busy |= master[p].busy();
        end
        if (total != last_total || !busy) begin
          last_total = total;
          last_change = dfi[0].cycle;
        end else if (dfi[0].cycle - last_change > soak_hang_cycles) begin
          pdc_report::error("soak", "hang",
                            $sformatf("no AXI response for %0d cycles at cycle %0d, during %s",
                                      soak_hang_cycles, dfi[0].cycle, soak_current.name()));
          print_state();
          foreach (dev[c]) begin
            $display("  %s state %s, %s", dev[c].name, dev[c].state.name(), dev[c].sprint_stats());
            $display("  phy%0d update state %s", c, phy[c].upd_state.name());
          end
          void'(pdc_report::finish());
          $finish;
        end
      end
    endtask

    // PHY handshake edges inside the trace window, with +trace
    task soak_trace_handshakes();
      logic [4:0] last[2] = '{5'b0, 5'b0};
      forever begin
        @(negedge sys.clk);
        foreach (dfi[c]) begin
          logic [4:0] now = {dfi[c].dfi_phyupd_req === 1'b1, dfi[c].dfi_phyupd_ack === 1'b1,
                             dfi[c].dfi_lp_req === 1'b1, dfi[c].dfi_lp_ack === 1'b1,
                             dfi[c].dfi_dram_clk_disable === 1'b1};
          if (now != last[c] && dfi[c].cycle >= dev[c].trace_from && dfi[c].cycle <= dev[c].trace_to)
            $display("[%0d] ch %0d phyupd req %0b ack %0b, lp req %0b ack %0b wakeup %h, clk_disable %0b",
                     dfi[c].cycle, c, now[4], now[3], now[2], now[1], dfi[c].dfi_lp_wakeup, now[0]);
          last[c] = now;
        end
      end
    endtask

    // status after every step
    task soak_check_state();
      logic [31:0] status, events;
      fw.read(PDC_REG_STATUS, status);
      pdc_report::check(status[PDC_STATUS_CH_INIT_DONE_LSB+:2] == 2'b11 &&
                        !status[PDC_STATUS_CH_BLOCKED_LSB], "soak",
                        "channels not initialized or blocked",
                        $sformatf("STATUS %h at cycle %0d after %s", status, dfi[0].cycle,
                                  soak_current.name()));
      cov.state(status[11:8], status[3:2]);
      cov.state(status[15:12], status[3:2]);
      fw.read(PDC_REG_INT_STATUS, events);
      if ((events & SOAK_INT_ERRORS) != 0) begin
        pdc_report::error("soak", "error interrupt",
                          $sformatf("INT_STATUS %h at cycle %0d after %s", events, dfi[0].cycle,
                                    soak_current.name()));
        fw.write(PDC_REG_INT_STATUS, events & SOAK_INT_ERRORS);
      end
    endtask

    function bit soak_command_seen(int ch);
      return dfi[ch].dfi_cmd_valid_ph0 === 1'b1 || dfi[ch].dfi_cmd_valid_ph1 === 1'b1;
    endfunction

    function int soak_power_state(logic [31:0] status, int ch);
      return int'((status >> (ch ? PDC_STATUS_CH1_POWER_LSB : PDC_STATUS_CH0_POWER_LSB)) & 15);
    endfunction

    // polls STATUS until both channels are at least in the given power state
    task soak_wait_power(int state, int max_cycles, string what, output bit reached);
      logic [31:0] status;
      longint start = dfi[0].cycle;
      bit seen[2] = '{0, 0};
      reached = 0;
      while (dfi[0].cycle < start + max_cycles) begin
        fw.read(PDC_REG_STATUS, status);
        for (int c = 0; c < 2; c++) if (soak_power_state(status, c) >= state) seen[c] = 1;
        if (seen[0] && seen[1]) begin
          reached = 1;
          break;
        end
      end
      cov.state(status[11:8], status[3:2]);
      cov.state(status[15:12], status[3:2]);
      pdc_report::check(reached, "soak", what,
                        $sformatf("power state %0d not reached within %0d cycles from cycle %0d, STATUS %h",
                                  state, max_cycles, start, status));
    endtask

    // traffic off and every request answered
    task soak_drain();
      soak_traffic_on = 0;
      wait_idle(soak_hang_cycles);
      foreach (master[p]) if (master[p].busy()) soak_stopped = 1;
    endtask

    task soak_wait_update(int ch);
      longint start = dfi[0].cycle;
      while ((phy[ch].upd_state != pdc_phy_model::UPD_IDLE || phy[ch].upd_force) &&
             dfi[0].cycle < start + 6000)
        @(negedge sys.clk);
      phy[ch].upd_force = 0;
    endtask

    function void soak_hold(bit hold);
      foreach (master[p]) begin
        master[p].hold_rready = hold;
        master[p].hold_bready = hold;
      end
    endfunction

    // steps
    function int soak_next_target();
      for (int sp = 0; sp < 3; sp++) if (sp != set_point && soak_visits[sp] == 0) return sp;
      return (set_point + 1 + $urandom_range(1)) % 3;
    endfunction

    // A switch, its span from the request to the first command after the PHY handshake, and
    // FREQ_DONE. A channel in deep sleep may add its wake latency (TXDSM after the DSX).
    task soak_switch(int target = -1, bit may_hold = 1);
      int prior[2];
      longint request, first[2], span[2], allowance = 0;
      logic [31:0] status;
      if (target < 0) target = soak_next_target();
      foreach (dev[c]) begin
        prior[c] = dev[c].switches.size();
        first[c] = -1;
        if (dev[c].state == DEV_DS)
          allowance = (sets[set_point].txsr + 1) / 2 + (sets[set_point].txdsm + 1) / 2 + 4;
      end
      // sometimes the responses are held first, so the switch meets full queues
      if (may_hold && soak_traffic_on && $urandom_range(2) == 0) begin
        soak_hold(1);
        wait_cycles($urandom_range(800, 200));
        soak_count("switch with full queues");
      end
      // A PHY update raised while the switch owns the channel is acknowledged only after the
      // switch, although the device is in self-refresh, so the 4-cycle acknowledge check of
      // the PHY model is off for updates raised in that window.
      foreach (phy[c]) phy[c].quick_check = 0;
      request = dfi[0].cycle;
      soak_ctrl(32'(1 << PDC_CTRL_FREQ_REQ_LSB) | 32'(target << PDC_CTRL_FREQ_TARGET_LSB));
      soak_hold(0);
      while (dfi[0].cycle < request + 20000 && (first[0] < 0 || first[1] < 0)) begin
        @(negedge sys.clk);
        foreach (dev[c])
          if (first[c] < 0 && dev[c].switches.size() > prior[c] &&
              dev[c].switches[prior[c]].end_cycle >= 0 && soak_command_seen(c))
            first[c] = dfi[c].cycle;
      end
      foreach (phy[c]) phy[c].quick_check = 1;
      if (first[0] < 0 || first[1] < 0) begin
        fw.read(PDC_REG_STATUS, status);
        pdc_report::error("soak", "switch did not finish",
                          $sformatf("target %0d requested at cycle %0d, STATUS %h, first commands %0d %0d",
                                    target, request, status, first[0], first[1]));
        soak_stopped = 1;
        return;
      end
      foreach (dev[c]) begin
        dev_switch_t entry = dev[c].switches[prior[c]];
        longint phy_time = (entry.complete_cycle < 0 ? entry.end_cycle : entry.complete_cycle) -
                           entry.start_cycle;
        span[c] = first[c] - request - phy_time;
        $display("[%0d] soak: switch %0d->%0d ch %0d, handshake %0d..%0d, first command %0d, span %0d (allowance %0d)",
                 dfi[0].cycle, set_point, target, c, entry.start_cycle, entry.end_cycle, first[c],
                 span[c], allowance);
        if (span[c] > soak_switch_worst) soak_switch_worst = span[c];
        pdc_report::check(span[c] <= 1200 + allowance, "soak", "switch above 1200 cycles",
                          $sformatf("ch %0d to set point %0d requested at cycle %0d: %0d cycles",
                                    c, target, request, span[c]));
      end
      fw.wait_status(PDC_STATUS_FREQ_BUSY_LSB, 1, 0, "FREQ_BUSY low after a switch");
      fw.read(PDC_REG_STATUS, status);
      pdc_report::check(status[PDC_STATUS_CUR_SETPOINT_LSB+:2] == target, "soak",
                        "CUR_SETPOINT after a switch",
                        $sformatf("STATUS %h, target %0d, cycle %0d", status, target, dfi[0].cycle));
      fw.read(PDC_REG_INT_STATUS, status);
      pdc_report::check(status[PDC_INT_STATUS_FREQ_DONE_LSB], "soak", "FREQ_DONE not set",
                        $sformatf("INT_STATUS %h, cycle %0d", status, dfi[0].cycle));
      fw.write(PDC_REG_INT_STATUS, 32'(1) << PDC_INT_STATUS_FREQ_DONE_LSB);
      set_point = target;
      soak_visits[target]++;
    endtask

    // Scheduler fields and TIMING_LOAD are only changed with the traffic drained.
    task soak_idle_config();
      logic [31:0] data;
      case ($urandom_range(2))
        0: begin
          cfg.wr_hi = $urandom_range(30, 16);
          cfg.wr_lo = $urandom_range(cfg.wr_hi - 8, 2);
          soak_write_config(PDC_REG_SCHED_WM);
        end
        1: begin
          cfg.page_policy = $urandom_range(2);
          cfg.adapt_min = 0;
          cfg.adapt_max = 64;
          cfg.adapt_step = 4;
          soak_write_config(PDC_REG_SCHED_PAGE);
        end
        default: begin
          soak_ctrl(32'(1 << PDC_CTRL_TIMING_LOAD_LSB) | 32'(set_point << PDC_CTRL_LOAD_SEL_LSB));
          fw.wait_status(PDC_STATUS_LOAD_PENDING_LSB, 1, 0, "LOAD_PENDING low");
          for (int i = 0; i < PDC_TIMING_WORDS; i++)
            fw.expect_reg(PDC_REG_TACTIVE + 12'(4 * i), sets[set_point].word(i),
                          "active timing word after TIMING_LOAD");
          soak_count("timing load");
        end
      endcase
    endtask

    // Traffic drained, then the idle timers, a PHY update or a switch in the low-power state.
    task soak_idle();
      bit reached;
      soak_drain();
      if (soak_stopped) return;
      if ($urandom_range(2) == 0) soak_idle_config();
      if (cfg.sr_idle != 0 && $urandom_range(1)) begin
        soak_wait_power(2, cfg.sr_idle + 3000, "self-refresh after PWR_SR_IDLE", reached);
        soak_count("idle to self-refresh");
      end else if (cfg.pd_idle != 0) begin
        wait_cycles(cfg.pd_idle + $urandom_range(200));
        sample_status();
        soak_count("idle to power-down");
      end else begin
        wait_cycles($urandom_range(500));
      end
      soak_low_power_extra();
      soak_traffic_on = 1;
    endtask

    task soak_low_power_extra();
      case ($urandom_range(3))
        0: begin
          // the PHY raises no update during its own low-power handshake (clock stop, deep sleep)
          int c = $urandom_range(1);
          if (!phy[c].lp_on) begin
            phy[c].request_update_now();
            soak_wait_update(c);
            soak_count("PHY update in low power");
          end
        end
        1: begin
          soak_switch();
          soak_count("switch from low power");
        end
        default: ;
      endcase
    endtask

    task soak_self_refresh(bit deep);
      bit reached;
      soak_drain();
      if (soak_stopped) return;
      soak_levels = 32'(1 << PDC_CTRL_SR_REQ_LSB);
      soak_ctrl('0);
      soak_wait_power(2, 5000, "self-refresh after SR_REQ", reached);
      if (deep && reached) begin
        soak_levels |= 32'(1 << PDC_CTRL_DEEP_SLEEP_LSB);
        soak_ctrl('0);
        soak_wait_power(4, 5000, "deep sleep after DEEP_SLEEP", reached);
      end
      wait_cycles($urandom_range(1500, 100));
      soak_low_power_extra();

      // traffic wakes the channels with the levels still set, then they are cleared
      soak_traffic_on = 1;
      wait_cycles($urandom_range(300));
      soak_levels = '0;
      soak_ctrl('0);
    endtask

    // a retraining list of random entries, with an MRR that must read back the MRW before it
    task soak_list();
      logic [31:0] entries[$];
      logic [31:0] status, data;
      logic [7:0] value = 8'($urandom());
      bit mrr = $urandom_range(1);
      int zq_wait = (sets[set_point].tzqcal + 1) / 2 + 8;
      int zq_latch = (sets[set_point].tzqlat + 1) / 2 + 4;
      longint start;
      bit ended = 0;
      if ($urandom_range(1)) entries.push_back(lp_train());
      if ($urandom_range(3) == 0) begin
        entries.push_back(pdc_firmware::cl_cmd(PDC_OP_PREAB, 0, 0));
        entries.push_back(pdc_firmware::cl_cmd(PDC_OP_SRE, 0, 0));
        entries.push_back(pdc_firmware::cl_wait($urandom_range(40, 10)));
        entries.push_back(pdc_firmware::cl_cmd(PDC_OP_SRX, 0, 0));
      end
      entries.push_back(pdc_firmware::cl_cmd(PDC_OP_MRW1, 13, value));
      if (mrr) entries.push_back(pdc_firmware::cl_cmd(PDC_OP_MRR, 13, 0));
      // ZQ only where refresh is slow enough for SEQ_DEBT
      if (set_point != 2 && $urandom_range(1)) begin
        entries.push_back(pdc_firmware::cl_cmd(PDC_OP_MPC, 0, PDC_MPC_ZQ_START));
        entries.push_back(pdc_firmware::cl_wait(zq_wait));
        entries.push_back(pdc_firmware::cl_cmd(PDC_OP_MPC, 0, PDC_MPC_ZQ_LATCH));
        entries.push_back(pdc_firmware::cl_wait(zq_latch));
      end
      if ($urandom_range(1)) entries.push_back(pdc_firmware::cl_wait($urandom_range(40)));
      entries.push_back(lp_end());
      lp_program_retrain(entries);

      start = dfi[0].cycle;
      soak_ctrl(32'(1 << PDC_CTRL_RETRAIN_REQ_LSB));
      while (dfi[0].cycle < start + 20000) begin
        fw.read(PDC_REG_INT_STATUS, status);
        if (status[PDC_INT_STATUS_RETRAIN_DONE_LSB] || status[PDC_INT_STATUS_LIST_ERR_LSB]) begin
          ended = 1;
          break;
        end
      end
      pdc_report::check(ended && status[PDC_INT_STATUS_RETRAIN_DONE_LSB] &&
                        !status[PDC_INT_STATUS_LIST_ERR_LSB], "soak", "retraining list",
                        $sformatf("%0d entries requested at cycle %0d, INT_STATUS %h at cycle %0d",
                                  entries.size(), start, status, dfi[0].cycle));
      if (!ended) begin
        soak_stopped = 1;
        return;
      end
      fw.write(PDC_REG_INT_STATUS, 32'(1) << PDC_INT_STATUS_RETRAIN_DONE_LSB);
      if (mrr) begin
        for (int c = 0; c < 2; c++) begin
          fw.read(PDC_REG_MRR_DATA0 + 12'(4 * c), data);
          pdc_report::check(data[31] && data[15:8] == 8'd13 && data[7:0] == value, "soak",
                            "MRR_DATA after a list MRR",
                            $sformatf("ch %0d MRR_DATA %h, expected MR13 = %h, list at cycle %0d",
                                      c, data, value, start));
        end
      end
    endtask

    task soak_write_config(logic [11:0] addr);
      int index = int'((addr - 12'h020) >> 2);
      fw.write(addr, cfg.word(index));
      fw.expect_reg(addr, cfg.word(index), "configuration word written under traffic");
    endtask

    // A register write allowed with traffic running, read back
    task soak_config();
      logic [31:0] status, data, old_value;
      int port;
      case ($urandom_range(8))
        0: begin
          cfg.urg_thr1 = $urandom_range(5, 1);
          cfg.urg_thr2 = cfg.urg_thr1 + $urandom_range(5, 1);
          cfg.urg_thr3 = cfg.urg_thr2 + $urandom_range(15 - cfg.urg_thr2, 1);
          soak_write_config(PDC_REG_QOS_URGENCY);
          soak_count("config QOS_URGENCY");
        end
        1: begin
          cfg.admit_age = $urandom_range(1024, 64);
          soak_write_config(PDC_REG_QOS_ADMIT_AGE);
          soak_count("config QOS_ADMIT_AGE");
        end
        2: begin
          port = $urandom_range(3);
          if (port == soak_display_port) port = (port + 1) % 4;
          cfg.reg_en[port] = $urandom_range(1);
          cfg.reg_rate[port] = $urandom_range(128, 16);
          cfg.reg_limit[port] = $urandom_range(256, 16);
          soak_write_config(PDC_REG_QOS_REG0 + 12'(4 * port));
          soak_count("config QOS_REG");
        end
        3: begin
          if (soak_profile == SOAK_POWER) begin
            cfg.pd_idle = $urandom_range(3) == 0 ? 0 : $urandom_range(60, 4);
            cfg.sr_idle = $urandom_range(900, 300);
          end else begin
            cfg.pd_idle = $urandom_range(3) == 0 ? 0 : $urandom_range(300, 40);
            cfg.sr_idle = $urandom_range(2) == 0 ? 0 : $urandom_range(2000, 500);
          end
          cfg.clk_stop_en = $urandom_range(1);
          soak_write_config(PDC_REG_PWR_PD_IDLE);
          soak_write_config(PDC_REG_PWR_SR_IDLE);
          soak_write_config(PDC_REG_PWR_CTRL);
          soak_count("config power timers");
        end
        4: begin
          cfg.zq_interval = $urandom_range(8000, 2500);
          cfg.mr4_interval = $urandom_range(2000, 600);
          soak_write_config(PDC_REG_MAINT_ZQ);
          soak_write_config(PDC_REG_MAINT_MR4);
          soak_count("config maintenance intervals");
        end
        5: begin
          cfg.ref_alarm_code = $urandom_range(7, 4);
          soak_write_config(PDC_REG_REF_CTRL2);
          soak_count("config REF_CTRL2");
        end
        6: begin
          // SEQ_DEBT above POSTPONE + PULLIN is refused in either refresh mode
          old_value = cfg.word((PDC_REG_REF_CTRL2 - 12'h020) >> 2);
          data = old_value;
          data[23:16] = 8'(cfg.ref_postpone + cfg.ref_pullin + 1 + $urandom_range(20));
          fw.write(PDC_REG_REF_CTRL2, data);
          fw.expect_reg(PDC_REG_REF_CTRL2, old_value, "REF_CTRL2 after a refused write");
          fw.read(PDC_REG_INT_STATUS, status);
          pdc_report::check(status[PDC_INT_STATUS_CFG_ERR_LSB], "soak",
                            "CFG_ERR not set by a refused REF_CTRL2 write",
                            $sformatf("wrote %h, INT_STATUS %h, cycle %0d", data, status,
                                      dfi[0].cycle));
          fw.write(PDC_REG_INT_STATUS, 32'(1) << PDC_INT_STATUS_CFG_ERR_LSB);
          soak_count("refused REF_CTRL2");
        end
        7: begin
          // a timing bank written again with its own values
          int bank = $urandom_range(2);
          for (int i = 0; i < PDC_TIMING_WORDS; i++)
            fw.write(PDC_REG_TBANK0 + 12'(PDC_TIMING_STRIDE * bank + 4 * i), sets[bank].word(i));
          for (int i = 0; i < PDC_TIMING_WORDS; i++)
            fw.expect_reg(PDC_REG_TBANK0 + 12'(PDC_TIMING_STRIDE * bank + 4 * i),
                          sets[bank].word(i), "timing word");
          soak_count("config TBANK");
        end
        default: begin
          fw.check_config();
          fw.expect_reg(PDC_REG_INT_ENABLE, SOAK_INT_ALL, "INT_ENABLE");
          soak_count("config read-back");
        end
      endcase
    endtask

    task soak_phy_update();
      foreach (phy[c]) phy[c].request_update();
      foreach (phy[c]) soak_wait_update(c);
    endtask

    // The code moves one step of the table at a time (twice or half the interval). Larger steps
    // and codes moved just before a switch or a self-refresh entry are in top_switch_mr4.
    task soak_rate_code();
      foreach (dev[c]) begin
        if (dev[c].rate_code != 1) dev[c].rate_code = 1;
        else dev[c].rate_code = $urandom_range(1) ? 3'd3 : 3'd0;
      end
      $display("[%0d] soak: MR4 codes %0d and %0d", dfi[0].cycle, dev[0].rate_code,
               dev[1].rate_code);
    endtask

    // One channel's oscillator count moves past the threshold, so a later readout is flagged.
    task soak_osc_drift();
      logic [31:0] status;
      int c = $urandom_range(1);
      int saved;
      longint start;
      bit seen = 0;

      // The first readout after a list sets the baseline, so a step taken before it would
      // become the baseline. We let one readout run before the step.
      wait_cycles(cfg.osc_interval + (sets[set_point].toscrun + 1) / 2 + 1000);
      saved = dev[c].osc_count;
      start = dfi[0].cycle;
      dev[c].osc_count = 16'(saved + cfg.osc_thresh + 64);
      while (dfi[0].cycle < start + 3 * cfg.osc_interval + 4000) begin
        fw.read(PDC_REG_INT_STATUS, status);
        if (status[PDC_INT_STATUS_OSC_DRIFT_LSB + c]) begin
          seen = 1;
          break;
        end
        wait_cycles(50);
      end
      pdc_report::check(seen && !status[PDC_INT_STATUS_OSC_DRIFT_LSB + 1 - c], "soak",
                        "OSC_DRIFT after an oscillator step",
                        $sformatf("ch %0d stepped at cycle %0d, INT_STATUS %h at cycle %0d", c,
                                  start, status, dfi[0].cycle));
      dev[c].osc_count = 16'(saved);

      // a readout already running may still see the step
      wait_cycles(cfg.osc_interval + (sets[set_point].toscrun + 1) / 2 + 200);
      fw.write(PDC_REG_INT_STATUS, 32'(3) << PDC_INT_STATUS_OSC_DRIFT_LSB);
    endtask

    // presetn pulse in the middle of a write, with traffic running
    task soak_apb_reset();
      logic [31:0] data;
      int old_value = cfg.admit_age;
      int new_value = $urandom_range(1024, 64);
      int delay = $urandom_range(5, 1);
      fork
        fw.write(PDC_REG_QOS_ADMIT_AGE, new_value);
        begin
          repeat (delay) @(negedge apb.pclk);
          apb.presetn = 0;
          repeat ($urandom_range(5, 2)) @(negedge apb.pclk);
          apb.presetn = 1;
        end
      join
      fw.read(PDC_REG_ID, data);
      pdc_report::check(data == PDC_ID_VALUE && !fw.last_slverr, "soak",
                        "first access after an APB reset",
                        $sformatf("ID %h, cycle %0d", data, dfi[0].cycle));
      fw.read(PDC_REG_QOS_ADMIT_AGE, data);
      pdc_report::check(data == old_value || data == new_value, "soak",
                        "write cut by an APB reset neither old nor new",
                        $sformatf("QOS_ADMIT_AGE %h, old %h new %h", data, old_value, new_value));
      cfg.admit_age = data;
    endtask

    // refresh modes allowed under traffic, each with SEQ_DEBT 24
    typedef struct {
      bit pb_en;
      int postpone;
      int pullin;
      int urgent;
      int ab_thresh;
    } soak_ref_mode_t;

    bit soak_ref_pb_seen[2];

    // POSTPONE and PULLIN go up to one round short of the device limit (112, or 56 in pair
    // mode), and with PB_EN clear URGENT + SEQ_DEBT is at most POSTPONE.
    function soak_ref_mode_t soak_ref_mode(int index);
      if (cfg.ref_pair)
        case (index % 5)
          0: return '{1, 48, 8, 40, 120};
          1: return '{1, 56, 32, 32, 40};
          2: return '{1, 56, 56, 48, 120};
          3: return '{0, 56, 8, 32, 120};
          default: return '{0, 48, 16, 24, 120};
        endcase
      case (index % 6)
        0: return '{1, 64, 8, 48, 120};
        1: return '{1, 96, 16, 80, 120};
        2: return '{1, 80, 48, 56, 60};
        3: return '{1, 112, 96, 88, 120};
        4: return '{0, 64, 8, 40, 120};
        default: return '{0, 96, 0, 64, 120};
      endcase
    endfunction

    // the device model's debt of one channel in the controller's units, less the part of a
    // round that the controller has counted and the device has not
    function int soak_device_debt(int ch);
      int sum = 0;
      for (int b = 0; b < 16; b++) sum += dev[ch].debt[b];
      return sum * cfg.refresh_round() / 16;
    endfunction

    // A new refresh mode written with traffic running, the first one with PB_EN clear. A lower
    // URGENT goes in first, and REF_CTRL waits until the device debt is more than a round below
    // the new POSTPONE, because a debt left above a lowered POSTPONE would overflow. A higher
    // URGENT goes in last, so URGENT + SEQ_DEBT never passes POSTPONE between the writes.
    task soak_ref_config();
      soak_ref_mode_t mode;
      int round = cfg.refresh_round();
      int modes = cfg.ref_pair ? 5 : 6;
      int bound;
      longint start;
      bit settled;
      do mode = soak_ref_mode($urandom_range(modes - 1));
      while ((mode.pb_en == cfg.ref_pb_en && mode.postpone == cfg.ref_postpone &&
              mode.pullin == cfg.ref_pullin && mode.urgent == cfg.ref_urgent) ||
             (mode.pb_en && !soak_ref_pb_seen[0]));
      $display("[%0d] soak: refresh PB_EN %0d POSTPONE %0d PULLIN %0d URGENT %0d AB_THRESH %0d to %0d %0d %0d %0d %0d",
               dfi[0].cycle, cfg.ref_pb_en, cfg.ref_postpone, cfg.ref_pullin, cfg.ref_urgent,
               cfg.ref_ab_thresh, mode.pb_en, mode.postpone, mode.pullin, mode.urgent,
               mode.ab_thresh);

      if (mode.urgent < cfg.ref_urgent) begin
        cfg.ref_urgent = mode.urgent;
        soak_write_config(PDC_REG_REF_CTRL2);
        bound = mode.postpone - round - 1;
        start = dfi[0].cycle;
        settled = 0;
        while (!settled && dfi[0].cycle < start + soak_hang_cycles) begin
          wait_cycles(16);
          settled = soak_device_debt(0) <= bound && soak_device_debt(1) <= bound;
        end
        $display("[%0d] soak: device debt %0d and %0d, %0d cycles after URGENT %0d", dfi[0].cycle,
                 soak_device_debt(0), soak_device_debt(1), dfi[0].cycle - start, mode.urgent);
        pdc_report::check(settled, "soak", "refresh did not catch up to a lower URGENT",
                          $sformatf("URGENT %0d written at cycle %0d, device debt %0d and %0d after %0d cycles, bound %0d",
                                    mode.urgent, start, soak_device_debt(0), soak_device_debt(1),
                                    soak_hang_cycles, bound));
      end

      cfg.ref_pb_en = mode.pb_en;
      cfg.ref_postpone = mode.postpone;
      cfg.ref_pullin = mode.pullin;
      cfg.ref_ab_thresh = mode.ab_thresh;
      soak_write_config(PDC_REG_REF_CTRL);
      if (mode.urgent != cfg.ref_urgent) begin
        cfg.ref_urgent = mode.urgent;
        soak_write_config(PDC_REG_REF_CTRL2);
      end
      soak_ref_pb_seen[mode.pb_en] = 1;
      soak_count(mode.pb_en ? "refresh mode per bank" : "refresh mode all bank");
    endtask

    // Requests in flight are lost, then the init list runs again with the current settings.
    // The reset falls in plain traffic, in a switch, in a retraining list or in deep sleep.
    task soak_controller_reset();
      int where = $urandom_range(3);
      case (where)
        1: begin
          foreach (phy[c]) phy[c].quick_check = 0;
          soak_ctrl(32'(1 << PDC_CTRL_FREQ_REQ_LSB) | 32'(soak_next_target() << PDC_CTRL_FREQ_TARGET_LSB));
          wait_cycles($urandom_range(600));
        end
        2: begin
          int zq_wait = (sets[set_point].tzqcal + 1) / 2 + 8;
          lp_program_retrain('{lp_train(), pdc_firmware::cl_cmd(PDC_OP_MPC, 0, PDC_MPC_ZQ_START),
                               pdc_firmware::cl_wait(zq_wait),
                               pdc_firmware::cl_cmd(PDC_OP_MPC, 0, PDC_MPC_ZQ_LATCH), lp_end()});
          soak_ctrl(32'(1 << PDC_CTRL_RETRAIN_REQ_LSB));
          wait_cycles($urandom_range(600));
        end
        3: begin
          bit reached;
          soak_drain();
          if (soak_stopped) return;
          soak_levels = 32'(1 << PDC_CTRL_SR_REQ_LSB);
          soak_ctrl('0);
          soak_wait_power(2, 5000, "self-refresh after SR_REQ", reached);
          soak_levels |= 32'(1 << PDC_CTRL_DEEP_SLEEP_LSB);
          soak_ctrl('0);
          soak_wait_power(4, 5000, "deep sleep after DEEP_SLEEP", reached);
          soak_traffic_on = 1;
          wait_cycles($urandom_range(100));
        end
        default: wait_cycles($urandom_range(40));
      endcase
      soak_traffic_on = 0;
      case (where)
        1: soak_count("controller reset in a switch");
        2: soak_count("controller reset in a list");
        3: soak_count("controller reset after deep sleep");
        default: soak_count("controller reset in traffic");
      endcase
      $display("[%0d] soak: controller reset with %0d reads and %0d writes outstanding",
               dfi[0].cycle, master[0].rd_out + master[1].rd_out + master[2].rd_out +
               master[3].rd_out, master[0].wr_out + master[1].wr_out + master[2].wr_out +
               master[3].wr_out);

      // The PHY model flags an init handshake cut short, which a reset may do.
      foreach (phy[c]) phy[c].init_withhold = 1;
      reset_controller($urandom_range(20, 3));
      foreach (phy[c]) phy[c].init_withhold = 0;
      init_firmware();
      foreach (phy[c]) phy[c].quick_check = 1;
      soak_after_init();
      soak_traffic_on = 1;
    endtask

    task soak_run(soak_op_t op);
      soak_current = op;
      soak_count(op.name());
      case (op)
        SOAK_SWITCH: soak_switch();
        SOAK_IDLE: soak_idle();
        SOAK_SELF_REFRESH: soak_self_refresh(0);
        SOAK_DEEP_SLEEP: soak_self_refresh(1);
        SOAK_LIST: soak_list();
        SOAK_CONFIG: soak_config();
        SOAK_PHY_UPDATE: soak_phy_update();
        SOAK_RATE_CODE: soak_rate_code();
        SOAK_OSC_DRIFT: soak_osc_drift();
        SOAK_APB_RESET: soak_apb_reset();
        SOAK_REF_CONFIG: soak_ref_config();
        default: soak_controller_reset();
      endcase
    endtask

    function void soak_shuffle(ref soak_op_t list[$]);
      for (int i = list.size() - 1; i > 0; i--) begin
        int j = $urandom_range(i);
        soak_op_t held = list[i];
        list[i] = list[j];
        list[j] = held;
      end
    endfunction

    // Every kind of step at least once or twice in random order, the controller reset away
    // from both ends of the run, then random steps until the run length is reached.
    function void soak_plan(ref soak_op_t plan[$]);
      soak_op_t steps[$];
      repeat (4) steps.push_back(SOAK_SWITCH);
      repeat (2) steps.push_back(SOAK_IDLE);
      steps.push_back(SOAK_SELF_REFRESH);
      repeat (2) steps.push_back(SOAK_LIST);
      repeat (4) steps.push_back(SOAK_CONFIG);
      repeat (2) steps.push_back(SOAK_PHY_UPDATE);
      steps.push_back(SOAK_APB_RESET);
      if (soak_profile == SOAK_POWER) begin
        repeat (2) steps.push_back(SOAK_DEEP_SLEEP);
        repeat (2) steps.push_back(SOAK_IDLE);
      end
      if (soak_rate_codes) repeat (3) steps.push_back(SOAK_RATE_CODE);
      if (cfg.osc_interval != 0) steps.push_back(SOAK_OSC_DRIFT);
      if (soak_ref_writes) repeat (4) steps.push_back(SOAK_REF_CONFIG);
      soak_shuffle(steps);
      plan.delete();
      foreach (steps[i]) begin
        if (i == steps.size() / 2) plan.push_back(SOAK_CONTROLLER_RESET);
        plan.push_back(steps[i]);
      end
      plan.push_back(SOAK_SWITCH);
    endfunction

    function soak_op_t soak_pick();
      int roll = $urandom_range(99);
      if (soak_ref_writes && $urandom_range(5) == 0) return SOAK_REF_CONFIG;
      if (roll < 20) return SOAK_SWITCH;
      if (roll < 35) return SOAK_CONFIG;
      if (roll < 45) return SOAK_PHY_UPDATE;
      if (roll < 55) return SOAK_LIST;
      if (roll < 65) return soak_profile == SOAK_POWER ? SOAK_DEEP_SLEEP : SOAK_SELF_REFRESH;
      if (roll < 80) return SOAK_IDLE;
      if (roll < 88 && soak_rate_codes) return SOAK_RATE_CODE;
      if (roll < 92) return SOAK_APB_RESET;
      if (roll < 95) return SOAK_CONTROLLER_RESET;
      return SOAK_CONFIG;
    endfunction

    task soak_operations();
      soak_op_t plan[$];
      longint end_cycle = dfi[0].cycle + soak_cycles;
      soak_plan(plan);
      while (!soak_stopped && (plan.size() != 0 || dfi[0].cycle < end_cycle)) begin
        soak_op_t op;
        wait_cycles($urandom_range(soak_gap_max, soak_gap_min));
        op = (plan.size() != 0) ? plan.pop_front() : soak_pick();
        $display("[%0d] soak: %s", dfi[0].cycle, op.name());
        soak_run(op);
        soak_check_state();
      end
    endtask

    task test_soak(soak_profile_t profile);
      soak_setup(profile);
      bring_up();
      soak_after_init();
      apb_watch_on = 1;
      set_backpressure($urandom_range(100, 40), $urandom_range(25));
      foreach (master[p]) master[p].w_lead = $urandom_range(3);
      soak_traffic_on = 1;
      if (trace) fork
        soak_trace_handshakes();
      join_none
      fork
        soak_traffic();
        soak_watch();
        begin
          soak_operations();
          soak_done = 1;
        end
      join
      soak_final();
    endtask

    // every response in, the scoreboard empty and every kind of step exercised
    task soak_final();
      int resets = 0;
      wait_idle(soak_hang_cycles);

      // An update raised just before the end may wait for sequence room for many refreshes,
      // so random updates stop here and the open ones are seen through.
      foreach (phy[c]) phy[c].phyupd_rate = 0;
      foreach (phy[c]) soak_wait_update(c);
      soak_check_state();
      foreach (master[p]) begin
        pdc_report::check(master[p].b_q.size() == 0 && master[p].rd_out == 0 &&
                          master[p].wr_out == 0, "soak", "responses missing at the end",
                          master[p].sprint_stats());
      end
      pdc_report::check(sb.rd_cover.size() == 0, "soak", "reads left in the scoreboard",
                        $sformatf("%0d granules", sb.rd_cover.size()));
      foreach (soak_ops[what]) $display("soak: %6d  %s", soak_ops[what], what);
      $display("soak: %0d cycles, switches into set points %0d %0d %0d, worst switch %0d cycles",
               dfi[0].cycle, soak_visits[0], soak_visits[1], soak_visits[2], soak_switch_worst);
      if (soak_stopped) return;
      for (int sp = 0; sp < 3; sp++)
        pdc_report::check(soak_visits[sp] != 0, "soak", "set point never reached",
                          $sformatf("set point %0d", sp));
      pdc_report::check(soak_ops.exists("SOAK_CONTROLLER_RESET"), "soak", "no controller reset", "");
      foreach (dev[c]) begin
        string name = dev[c].name;
        pdc_report::check(dev[c].op_count[PDC_OP_SRE] != 0, "soak", "no self-refresh entry", name);
        pdc_report::check(dev[c].op_count[PDC_OP_PDE] != 0 || cfg.pd_idle == 0, "soak",
                          "no power-down entry", name);
        pdc_report::check(dev[c].op_count[PDC_OP_REFPB] + dev[c].op_count[PDC_OP_REFAB] != 0,
                          "soak", "no refresh", name);
        pdc_report::check(dev[c].zq_start_count != 0, "soak", "no ZQ calibration", name);
        pdc_report::check(dev[c].mrr_count[PDC_MR_REFRESH_RATE] != 0, "soak", "no MR4 read", name);
        pdc_report::check(phy[c].phyupd_count != 0, "soak", "no PHY update", name);
        if (soak_profile == SOAK_POWER)
          pdc_report::check(dev[c].op_count[PDC_OP_DSE] != 0, "soak", "no deep-sleep entry", name);
      end
    endtask

    // An idle channel in pair mode at MR4 code 3 stays in power-down until its debt reaches
    // URGENT, and a PHY update is raised on channel 0 as the first REFpb after such a sleep goes
    // out. With SEQ_DEBT 24 the update waits for 16 refreshes, which urgent REFpbs pay only a
    // quarter of a refresh faster than the interval, and the PHY model fails an acknowledge
    // that takes 3000 cycles.
    task test_soak_phyupd_wake();
      int wakes = 6;
      longint worst = 0;
      cfg.ref_rate = 32'h0000_1009;
      foreach (dev[c]) dev[c].rate_code = 3;
      cfg.ref_pair = 1;
      cfg.ref_postpone = 48;
      cfg.ref_urgent = 40;
      cfg.ref_seq_debt = 24;
      cfg.pd_idle = 151;
      cfg.sr_idle = 0;
      cfg.mr4_interval = 1500;
      cfg.zq_interval = 4000;
      bring_up();
      soak_after_init();
      set_backpressure(100, 0);
      for (int i = 0; i < wakes; i++) begin
        int count = dev[0].op_count[PDC_OP_REFPB];
        longint last = dfi[0].cycle;
        longint start = dfi[0].cycle;
        longint latency;

        // a REFpb after 600 cycles without one ends a sleep
        while (dfi[0].cycle < start + 20000) begin
          @(negedge sys.clk);
          if (dev[0].op_count[PDC_OP_REFPB] != count) begin
            if (dfi[0].cycle - last > 600) break;
            count = dev[0].op_count[PDC_OP_REFPB];
            last = dfi[0].cycle;
          end
        end
        pdc_report::check(dfi[0].cycle < start + 20000, "soak", "no wake for refresh",
                          $sformatf("from cycle %0d", start));

        phy[0].request_update_now();
        soak_wait_update(0);
        latency = phy[0].upd_ack_cycle - phy[0].upd_req_cycle;
        $display("[%0d] soak: wake %0d, PHY update requested at %0d, acknowledged at %0d, %0d cycles",
                 dfi[0].cycle, i, phy[0].upd_req_cycle, phy[0].upd_ack_cycle, latency);
        pdc_report::check(phy[0].upd_ack_cycle > phy[0].upd_req_cycle, "soak",
                          "PHY update after a wake not acknowledged",
                          $sformatf("requested at cycle %0d", phy[0].upd_req_cycle));
        if (latency > worst) worst = latency;
        wait_cycles(200);
      end
      $display("soak: worst PHY update acknowledge after a wake %0d cycles", worst);
    endtask

    // The mixed soak with its refresh mode moved under traffic, between per-bank and all-bank
    // refresh and up to the limits of POSTPONE and PULLIN.
    task test_soak_ref_config();
      soak_ref_writes = 1;
      soak_ref_pb_seen[cfg.ref_pb_en] = 1;
      test_soak(SOAK_MIXED);
      if (soak_stopped) return;
      pdc_report::check(soak_ref_pb_seen[0] && soak_ref_pb_seen[1], "soak",
                        "refresh mode not run with PB_EN both set and clear",
                        $sformatf("PB_EN clear %0d, set %0d", soak_ref_pb_seen[0],
                                  soak_ref_pb_seen[1]));
    endtask

    function bit soak_zq_start_seen(int ch);
      return (dfi[ch].dfi_cmd_valid_ph0 === 1'b1 && dfi[ch].dfi_cmd_op_ph0 == PDC_OP_MPC &&
              dfi[ch].dfi_cmd_row_ph0[7:0] == PDC_MPC_ZQ_START) ||
             (dfi[ch].dfi_cmd_valid_ph1 === 1'b1 && dfi[ch].dfi_cmd_op_ph1 == PDC_OP_MPC &&
              dfi[ch].dfi_cmd_row_ph1[7:0] == PDC_MPC_ZQ_START);
    endfunction

    // Switches requested as soon as a periodic ZQ calibration has started, so the latch falls
    // after the switch. Set point 0 has the longest TZQCAL, so every target comes in turn.
    task test_soak_zq_switch();
      int targets[6] = '{2, 0, 1, 0, 2, 1};
      cfg.zq_interval = 2500;
      cfg.mr4_interval = 0;
      bring_up();
      soak_after_init();
      set_backpressure(100, 0);
      soak_depth = 6;
      soak_traffic_on = 1;
      fork
        soak_traffic();
        begin
          foreach (targets[i]) begin
            longint start = dfi[0].cycle;
            while (!soak_zq_start_seen(0) && dfi[0].cycle < start + 3 * cfg.zq_interval)
              @(negedge sys.clk);
            $display("[%0d] soak: ZQ start on channel 0, switch to set point %0d", dfi[0].cycle,
                     targets[i]);
            soak_switch(targets[i], 0);
            soak_check_state();
            if (soak_stopped) break;
          end
          soak_done = 1;
        end
      join
      wait_idle(soak_hang_cycles);
      pdc_report::check(dev[0].zq_start_count >= $size(targets), "soak", "too few ZQ calibrations",
                        $sformatf("%0d", dev[0].zq_start_count));
    endtask

    // Self-refresh from the idle timer, with power-down on the way, periodic MR4 reads more
    // often than PWR_SR_IDLE and the device clock stopped, each alone and together.
    task test_soak_pd_to_sr();
      int pd_idle[7] = '{40, 160, 0, 100, 100, 0, 300};
      int sr_idle[7] = '{600, 1200, 900, 900, 900, 900, 1600};
      int mr4[7] = '{0, 0, 0, 0, 700, 700, 1000};
      bit clock_stop[7] = '{0, 1, 0, 0, 0, 0, 1};
      bring_up();
      soak_after_init();
      set_backpressure(100, 0);
      foreach (pd_idle[i]) begin
        longint start;
        bit reached;
        int entries[2];
        cfg.pd_idle = pd_idle[i];
        cfg.sr_idle = sr_idle[i];
        cfg.mr4_interval = mr4[i];
        cfg.clk_stop_en = clock_stop[i];
        soak_write_config(PDC_REG_PWR_PD_IDLE);
        soak_write_config(PDC_REG_PWR_SR_IDLE);
        soak_write_config(PDC_REG_PWR_CTRL);
        soak_write_config(PDC_REG_MAINT_MR4);
        random_traffic(10);
        wait_idle();
        start = dfi[0].cycle;
        foreach (dev[c]) entries[c] = dev[c].op_count[PDC_OP_PDE];
        soak_wait_power(2, cfg.sr_idle + 3000, "self-refresh after PWR_SR_IDLE", reached);
        $display("[%0d] soak: PD %0d SR %0d MR4 %0d clock stop %0d, idle from %0d, self-refresh %s, PDE %0d and %0d since",
                 dfi[0].cycle, cfg.pd_idle, cfg.sr_idle, cfg.mr4_interval, cfg.clk_stop_en, start,
                 reached ? "reached" : "not reached", dev[0].op_count[PDC_OP_PDE] - entries[0],
                 dev[1].op_count[PDC_OP_PDE] - entries[1]);
      end
      random_traffic(10);
      wait_idle();
    endtask

    // Switches out of deep sleep into a set point with a longer TXDSM, with SR_REQ and
    // DEEP_SLEEP still set as the soak leaves them.
    task test_soak_deep_switch();
      int sources[3] = '{2, 2, 1};
      int targets[3] = '{0, 1, 0};
      bring_up();
      soak_after_init();
      set_backpressure(100, 0);
      foreach (sources[i]) begin
        bit reached;
        if (set_point != sources[i]) soak_switch(sources[i], 0);
        random_traffic(10);
        wait_idle();
        soak_levels = 32'(1 << PDC_CTRL_SR_REQ_LSB);
        soak_ctrl('0);
        soak_wait_power(2, 5000, "self-refresh after SR_REQ", reached);
        soak_levels |= 32'(1 << PDC_CTRL_DEEP_SLEEP_LSB);
        soak_ctrl('0);
        soak_wait_power(4, 5000, "deep sleep after DEEP_SLEEP", reached);
        $display("[%0d] soak: deep sleep at set point %0d, switch to %0d", dfi[0].cycle, set_point,
                 targets[i]);
        soak_switch(targets[i], 0);
        soak_levels = '0;
        soak_ctrl('0);
        soak_check_state();
        if (soak_stopped) break;
        random_traffic(10);
        wait_idle();
      end
    endtask

    // Sequence requests against the refresh room, one open request per kind and channel. The
    // device model's count may be one refresh off the controller's, so a request meets the wait
    // only when the model owes at least two refreshes more than the room allows.
    typedef struct {
      longint asked;
      longint room;
      int owed;
      int reference;
      int bank_debt;
      int refpb;
      int refab;
      int bound;
      int slack;
      bit quick;
    } soak_room_t;

    soak_room_t soak_room_open[2][string];
    bit soak_room_sleep[2];
    bit soak_room_slots = 1;
    int soak_room_asked[2];
    int soak_room_met[2];
    int soak_room_kinds[2][string];
    int soak_room_high[2] = '{-999, -999};
    int soak_room_low[2] = '{999, 999};
    int soak_room_worst[2];
    int soak_room_worst_bound[2];

    static function int soak_room_max(int a, int b);
      return (a > b) ? a : b;
    endfunction

    function int soak_room_level();
      return cfg.ref_postpone - cfg.ref_seq_debt;
    endfunction

    // Cycles for SEQ_DEBT refreshes and those that fall due meanwhile at the set point in force,
    // each as an urgent REFpb that first closes its bank, plus the slack of a drain and of a
    // REFab or power entry already under way.
    function void soak_room_limits(output int bound, output int slack);
      pdc_timing t = sets[set_point];
      int round = cfg.refresh_round();
      int close = soak_room_max(soak_room_max(t.tras, t.twrpre), t.trtp);
      real interval = real'(cfg.scale_interval(longint'(t.trefipb) * round, dev[0].rate_code)) /
                      real'(round);
      real per_pb = real'(soak_room_max(t.tpbr2pbr, close + t.trppb));
      int drain = (t.rlph + phy[0].lat_max[set_point] + 5) / 2 + (t.wlph + 3) / 2 +
                  (t.tccdmw + 1) / 2 + 16;
      slack = drain + (close + t.trpab + t.trfcab + 1) / 2 + 16;
      bound = int'($ceil(real'(cfg.ref_seq_debt) * per_pb / (1.0 - per_pb / interval) / 2.0)) + slack;
    endfunction

    function void soak_room_ask(int c, string kind, longint asked, bit quick = 0);
      soak_room_t entry;
      entry.asked = asked;
      entry.room = -1;
      entry.owed = dev[c].owed();
      entry.reference = verify_ref[c].owed();
      entry.bank_debt = dev[c].worst_debt();
      entry.refpb = dev[c].op_count[PDC_OP_REFPB];
      entry.refab = dev[c].op_count[PDC_OP_REFAB];
      entry.quick = quick;
      soak_room_limits(entry.bound, entry.slack);
      soak_room_open[c][kind] = entry;
    endfunction

    // The sequence has started: its first command, or the acknowledge of a PHY update. A
    // waiting request pays at most SEQ_DEBT refreshes net, starts within the bound, and a PHY
    // update is acknowledged within the slack once the room is there. Where a REFab would keep
    // the debt at or above minus PULLIN even with a whole round added since the boundary, the
    // catch-up must send one.
    function void soak_room_start(int c, string kind);
      soak_room_t entry;
      int round = cfg.refresh_round();
      int waited, paid, refpb, refab, since_room;
      bit met;
      if (!soak_room_open[c].exists(kind)) return;
      entry = soak_room_open[c][kind];
      soak_room_open[c].delete(kind);
      waited = int'(dfi[c].cycle - entry.asked);
      paid = entry.owed - dev[c].owed();
      refpb = dev[c].op_count[PDC_OP_REFPB] - entry.refpb;
      refab = dev[c].op_count[PDC_OP_REFAB] - entry.refab;
      met = entry.owed >= soak_room_level() + 2 && !entry.quick;
      $display("[%0d] soak: ch %0d %s asked at %0d, owed %0d (reference %0d, worst bank %0d), room at %0d, started after %0d cycles of %0d, REFpb %0d REFab %0d, owed %0d at the start%s",
               dfi[c].cycle, c, kind, entry.asked, entry.owed, entry.reference, entry.bank_debt,
               entry.room, waited, entry.bound, refpb, refab, dev[c].owed(),
               met ? ", waited for room" : "");
      soak_room_asked[c]++;
      if (entry.owed > soak_room_high[c]) soak_room_high[c] = entry.owed;
      if (entry.owed < soak_room_low[c]) soak_room_low[c] = entry.owed;
      if (!met) return;

      soak_room_met[c]++;
      if (soak_room_kinds[c].exists(kind)) soak_room_kinds[c][kind]++;
      else soak_room_kinds[c][kind] = 1;
      if (waited > soak_room_worst[c]) begin
        soak_room_worst[c] = waited;
        soak_room_worst_bound[c] = entry.bound;
      end
      pdc_report::check(waited <= entry.bound, "soak", "sequence not started within its refresh room bound",
                        $sformatf("ch %0d %s asked at cycle %0d with %0d owed, expected within %0d cycles, started after %0d",
                                  c, kind, entry.asked, entry.owed, entry.bound, waited));
      pdc_report::check(paid <= cfg.ref_seq_debt + 1, "soak", "more than SEQ_DEBT refreshes paid for the room",
                        $sformatf("ch %0d %s asked at cycle %0d: owed %0d to %0d, SEQ_DEBT %0d", c, kind,
                                  entry.asked, entry.owed, dev[c].owed(), cfg.ref_seq_debt));
      if (entry.owed >= 2 * round - cfg.ref_pullin + 2 && entry.owed >= soak_room_level() + 4)
        pdc_report::check(refab != 0, "soak", "no REFab to catch up for the room",
                          $sformatf("ch %0d %s asked at cycle %0d with %0d owed, %0d REFpb", c, kind,
                                    entry.asked, entry.owed, refpb));
      since_room = int'(dfi[c].cycle - ((entry.room > entry.asked) ? entry.room : entry.asked));
      if (kind == "PHY update" && entry.room >= 0)
        pdc_report::check(since_room <= entry.slack, "soak", "PHY update not acknowledged once the debt left its room",
                          $sformatf("ch %0d asked at cycle %0d, room at cycle %0d, expected within %0d cycles, acknowledged after %0d",
                                    c, entry.asked, entry.room, entry.slack, since_room));
    endfunction

    function bit soak_room_op_seen(int c, int op, int mpc = -1);
      return (dfi[c].dfi_cmd_valid_ph0 === 1'b1 && dfi[c].dfi_cmd_op_ph0 == op &&
              (mpc < 0 || dfi[c].dfi_cmd_row_ph0[7:0] == mpc)) ||
             (dfi[c].dfi_cmd_valid_ph1 === 1'b1 && dfi[c].dfi_cmd_op_ph1 == op &&
              (mpc < 0 || dfi[c].dfi_cmd_row_ph1[7:0] == mpc));
    endfunction

    function bit soak_room_column_seen(int c);
      return soak_room_op_seen(c, PDC_OP_RD) || soak_room_op_seen(c, PDC_OP_WR) ||
             soak_room_op_seen(c, PDC_OP_MWR);
    endfunction

    // Requests and starts of one channel, sampled after the models have stepped. Periodic
    // requests fall on their intervals from the end of the init list, which the interrupt shows
    // a few cycles late, so they are opened 8 cycles early. A self-refresh request is the last
    // column command once SR_REQ is set.
    task soak_room_watch(int c);
      pdc_phy_model::upd_state_t last = pdc_phy_model::UPD_IDLE;
      bit ctrlupd_last = 0;
      longint list_end = -1;
      forever begin
        @(negedge sys.clk);
        #3;
        if (list_end < 0 && dev[c].initialized) list_end = dfi[c].cycle;

        if (phy[c].upd_state == pdc_phy_model::UPD_WAIT_ACK && last == pdc_phy_model::UPD_IDLE)
          soak_room_ask(c, "PHY update", phy[c].upd_req_cycle, phy[c].upd_quick);
        if (phy[c].upd_state == pdc_phy_model::UPD_HOLD && last == pdc_phy_model::UPD_WAIT_ACK)
          soak_room_start(c, "PHY update");
        last = phy[c].upd_state;

        if (soak_room_slots && list_end >= 0 && dfi[c].cycle > list_end) begin
          longint since = dfi[c].cycle + 8 - list_end;
          if (cfg.zq_interval != 0 && since % cfg.zq_interval == 0 &&
              !soak_room_open[c].exists("ZQ calibration"))
            soak_room_ask(c, "ZQ calibration", dfi[c].cycle + 8);
          if (cfg.osc_interval != 0 && since % cfg.osc_interval == 0 &&
              !soak_room_open[c].exists("oscillator readout"))
            soak_room_ask(c, "oscillator readout", dfi[c].cycle + 8);
        end
        if (soak_room_op_seen(c, PDC_OP_MPC, PDC_MPC_ZQ_START)) soak_room_start(c, "ZQ calibration");
        if (soak_room_op_seen(c, PDC_OP_MPC, PDC_MPC_OSC_START)) soak_room_start(c, "oscillator readout");
        if (dfi[c].dfi_ctrlupd_req === 1'b1 && !ctrlupd_last) soak_room_start(c, "retraining");
        ctrlupd_last = dfi[c].dfi_ctrlupd_req === 1'b1;
        if (soak_room_op_seen(c, PDC_OP_SRE)) begin
          soak_room_start(c, "switch");
          soak_room_start(c, "self-refresh");
        end
        if (soak_room_sleep[c] && soak_room_column_seen(c)) soak_room_ask(c, "self-refresh", dfi[c].cycle);

        foreach (soak_room_open[c][kind])
          if (soak_room_open[c][kind].room < 0 &&
              dev[c].owed() + cfg.ref_seq_debt <= cfg.ref_postpone - 1)
            soak_room_open[c][kind].room = dfi[c].cycle;
      end
    endtask

    // The reference monitor starts before the init list and the watchers after it. The refresh
    // words are read back, because a value that the write checks refuse would leave the reset
    // value in place. The PHY model's acknowledge limit covers the bound.
    task soak_room_begin();
      int bound, slack;
      verify_start_monitor();
      bring_up();
      soak_after_init();
      fw.expect_reg(PDC_REG_REF_CTRL, cfg.word((PDC_REG_REF_CTRL - 12'h020) / 4), "REF_CTRL");
      fw.expect_reg(PDC_REG_REF_CTRL2, cfg.word((PDC_REG_REF_CTRL2 - 12'h020) / 4), "REF_CTRL2");
      verify_limits(1, 1);
      soak_room_limits(bound, slack);
      foreach (phy[c]) phy[c].ack_timeout = soak_room_max(3000, bound + 200);
      $display("soak: REF_CTRL PAIR %0d POSTPONE %0d PULLIN %0d, REF_CTRL2 URGENT %0d SEQ_DEBT %0d, room at %0d owed, bound %0d cycles, slack %0d",
               cfg.ref_pair, cfg.ref_postpone, cfg.ref_pullin, cfg.ref_urgent, cfg.ref_seq_debt,
               soak_room_level(), bound, slack);
      fork
        soak_room_watch(0);
        soak_room_watch(1);
      join_none
    endtask

    // at least this many requests of each channel met the wait
    function void soak_room_summary(int needed);
      foreach (dev[c]) begin
        string kinds = "";
        foreach (soak_room_kinds[c][kind]) kinds = {kinds, $sformatf(", %s %0d", kind, soak_room_kinds[c][kind])};
        $display("soak: ch %0d %0d requests, owed %0d..%0d at a request, room at %0d, %0d waited for room%s, longest wait %0d cycles of %0d, device debt %0d..%0d, owed %0d..%0d",
                 c, soak_room_asked[c], soak_room_low[c], soak_room_high[c], soak_room_level(),
                 soak_room_met[c], kinds, soak_room_worst[c], soak_room_worst_bound[c], dev[c].debt_min,
                 dev[c].debt_max, dev[c].owed_low, dev[c].owed_high);
        pdc_report::check(soak_room_met[c] >= needed, "soak", "too few sequences waited for refresh room",
                          $sformatf("ch %0d: %0d of %0d requests, %0d needed, room at %0d owed", c,
                                    soak_room_met[c], soak_room_asked[c], needed, soak_room_level()));
      end
      verify_owed_summary();
    endfunction

    // Reads and writes that hit one row in every bank of both channels. Each bank stays open
    // with hits queued, so no REFpb finds an idle bank and refresh goes only once it is urgent.
    task soak_room_traffic();
      int row = 21 + seed;
      while (!soak_done) begin
        @(negedge sys.clk);
        if (!soak_traffic_on) continue;
        foreach (master[p]) begin
          int len = $urandom_range(1);
          int col = $urandom_range(63) & ~len;
          if (master[p].pending() >= soak_depth) continue;
          master[p].queue(make($urandom_range(99) < soak_write_pct,
                               lp_address($urandom_range(1), $urandom_range(15), row, col), len));
        end
      end
    endtask

    // until both channels owe a drawn debt between the room and URGENT
    task soak_room_climb();
      int level = $urandom_range(cfg.ref_urgent - 2, soak_room_level() + 4);
      longint start = dfi[0].cycle;
      while ((dev[0].owed() < level || dev[1].owed() < level) && dfi[0].cycle < start + 20000)
        @(negedge sys.clk);
    endtask

    task soak_room_update(int c);
      int level = $urandom_range(cfg.ref_urgent - 2, soak_room_level() + 4);
      longint start = dfi[c].cycle;
      while (dev[c].owed() < level && dfi[c].cycle < start + 20000) @(negedge sys.clk);
      phy[c].request_update_now();
      soak_wait_update(c);
      pdc_report::check(phy[c].upd_ack_cycle > phy[c].upd_req_cycle, "soak",
                        "PHY update under traffic not acknowledged",
                        $sformatf("ch %0d requested at cycle %0d", c, phy[c].upd_req_cycle));
      wait_cycles($urandom_range(400, 100));
    endtask

    task soak_room_updates(int count);
      fork
        repeat (count) soak_room_update(0);
        repeat (count) soak_room_update(1);
      join
    endtask

    // a retraining list of one ctrlupd handshake, asked for on both channels at once
    task soak_room_retrain();
      logic [31:0] status;
      longint start = dfi[0].cycle;
      bit ended = 0;
      lp_program_retrain('{lp_train(), lp_end()});
      foreach (dev[c]) soak_room_ask(c, "retraining", dfi[c].cycle);
      soak_ctrl(32'(1 << PDC_CTRL_RETRAIN_REQ_LSB));
      while (dfi[0].cycle < start + 10000) begin
        fw.read(PDC_REG_INT_STATUS, status);
        if (status[PDC_INT_STATUS_RETRAIN_DONE_LSB]) begin
          ended = 1;
          break;
        end
      end
      pdc_report::check(ended, "soak", "retraining list under traffic",
                        $sformatf("requested at cycle %0d, INT_STATUS %h at cycle %0d", start,
                                  status, dfi[0].cycle));
      fw.write(PDC_REG_INT_STATUS, 32'(1) << PDC_INT_STATUS_RETRAIN_DONE_LSB);
    endtask

    // A periodic request left open at a switch runs after it, so the slots stop here.
    task soak_room_switch(int target);
      soak_room_slots = 0;
      foreach (dev[c]) begin
        soak_room_open[c].delete("ZQ calibration");
        soak_room_open[c].delete("oscillator readout");
        soak_room_ask(c, "switch", dfi[c].cycle);
      end
      soak_switch(target, 0);
    endtask

    // SR_REQ under traffic, then the traffic stops, so each channel asks for self-refresh once
    // its queues have run empty
    task soak_room_self_refresh();
      bit reached;
      soak_room_sleep = '{1, 1};
      soak_levels = 32'(1 << PDC_CTRL_SR_REQ_LSB);
      soak_ctrl('0);
      soak_traffic_on = 0;
      soak_wait_power(2, 8000, "self-refresh after SR_REQ with refresh postponed", reached);
      soak_room_sleep = '{0, 0};
      soak_levels = '0;
      soak_ctrl('0);
    endtask

    // Pair mode with POSTPONE 48, URGENT 40, PULLIN 0 and SEQ_DEBT 32, so under row hits the
    // debt rests near 40 and a sequence waits until it is down to 16. ZQ calibration and
    // oscillator readouts come on their intervals whatever the debt. PHY updates, a retraining
    // list, a switch and a self-refresh entry are each asked for once both channels owe a drawn
    // debt above the room.
    task test_soak_seq_debt();
      cfg.ref_pair = 1;
      cfg.ref_postpone = 48;
      cfg.ref_urgent = 40;
      cfg.ref_pullin = 0;
      cfg.ref_seq_debt = 32;
      cfg.zq_interval = $urandom_range(4000, 2500);
      cfg.osc_interval = $urandom_range(5000, 3000);
      cfg.osc_thresh = 200;
      soak_room_begin();
      set_backpressure(100, 0);
      soak_depth = 8;
      soak_write_pct = 30;
      soak_traffic_on = 1;
      fork
        soak_room_traffic();
        begin
          soak_room_updates(2);
          soak_room_climb();
          soak_room_retrain();
          soak_room_climb();
          soak_room_switch(1);
          soak_room_updates(1);
          soak_room_climb();
          soak_room_self_refresh();
          soak_check_state();
          soak_done = 1;
        end
      join
      wait_idle(soak_hang_cycles);
      soak_room_summary(5);
    endtask

    // POSTPONE 64, URGENT 48 and PULLIN 0 under deep queues of row hits, with SEQ_DEBT 40, 32
    // or 48 by seed, so the room lies at 24, 32 or 16. Each channel gets eight PHY updates,
    // each raised once the debt has climbed to a drawn level between the room and URGENT.
    task test_soak_seq_room();
      int seq_debt[3] = '{40, 32, 48};
      cfg.ref_postpone = 64;
      cfg.ref_urgent = 48;
      cfg.ref_pullin = 0;
      cfg.ref_seq_debt = seq_debt[(seed - 1) % 3];
      soak_room_begin();
      set_backpressure(100, 0);
      soak_depth = 24;
      soak_write_pct = 30;
      soak_traffic_on = 1;
      fork
        soak_room_traffic();
        begin
          soak_room_updates(8);
          soak_check_state();
          soak_done = 1;
        end
      join
      wait_idle(soak_hang_cycles);
      soak_room_summary(6);
    endtask
