// Spacings that run across a set-point switch, included in pdc_top_env

    task run_switch_test(string name, output bit found);
      found = 1;
      case (name)
        "top_switch_refab": test_switch_refab();
        "top_switch_refab_2to0": test_switch_refab_2to0();
        "top_switch_refpb": test_switch_refpb();
        "top_switch_zq": test_switch_zq();
        "top_switch_srx": test_switch_srx();
        "top_switch_deep": test_switch_deep();
        "top_switch_mr4": test_switch_mr4();
        "top_switch_mr4_half": test_switch_mr4_half();
        "top_switch_mr4_init": test_switch_mr4_init();
        "top_switch_refipb_load": test_switch_refipb_load();
        default: found = 0;
      endcase
    endtask

    // 0 to 1, 1 to 2, 2 to 0, 0 to 2, 2 to 1, 1 to 0
    int switch_targets[6] = '{1, 2, 0, 2, 1, 0};

    int switch_prior[2];
    longint switch_request_cycle;

    task switch_bring_up();
      lp_bring_up();
      set_backpressure(100, 0);
      foreach (dev[c]) dev[c].log_cmds = 1;
    endtask

    // The shortest PHY handshake, and MR lists of END alone unless asked to keep them, so the
    // cycles of the switch itself cover as little of a spacing as they can.
    task switch_quick(bit keep_lists = 0);
      int empty = lp_list_free;
      foreach (phy[c]) phy[c].init_time = 1;
      if (keep_lists) return;
      fw.write(PDC_REG_CMD_LIST + 12'(4 * empty), lp_end());
      lp_list_free++;
      for (int sp = 0; sp < 3; sp++)
        fw.write(PDC_REG_LIST_SP0 + 12'(4 * sp), 32'(empty) | (32'(1) << 8));
    endtask

    // last logged command of an opcode before a clock, or first at or after it
    function dev_cmd_t switch_last(int ch, int op, longint limit, int mpc = -1);
      dev_cmd_t none = '{NEVER, -1, 0, 0, 0, 0, 0};
      for (int i = dev[ch].cmd_log.size() - 1; i >= 0; i--) begin
        dev_cmd_t entry = dev[ch].cmd_log[i];
        if (entry.clock >= limit || entry.op != op) continue;
        if (mpc >= 0 && entry.row[7:0] != mpc) continue;
        return entry;
      end
      return none;
    endfunction

    function dev_cmd_t switch_first(int ch, int op, longint from, int mpc = -1, int bank = -1);
      dev_cmd_t none = '{NEVER, -1, 0, 0, 0, 0, 0};
      foreach (dev[ch].cmd_log[i]) begin
        dev_cmd_t entry = dev[ch].cmd_log[i];
        if (entry.clock < from || entry.op != op) continue;
        if (mpc >= 0 && entry.row[7:0] != mpc) continue;
        if (bank >= 0 && entry.bank != bank) continue;
        return entry;
      end
      return none;
    endfunction

    task switch_ask(int target);
      foreach (dev[c]) switch_prior[c] = dev[c].switches.size();
      switch_request_cycle = dfi[0].cycle;
      fw.freq_request(target);
    endtask

    task switch_finish(int target, string what);
      longint first_cmd, first_column;
      lp_switch_wait(target, what, switch_request_cycle, switch_prior, first_cmd, first_column,
                     30000, 0);
    endtask

    // handshake of the switch just run, in nCK
    function longint switch_start_clock(int ch);
      if (dev[ch].switches.size() <= switch_prior[ch]) return NEVER;
      return 2 * dev[ch].switches[switch_prior[ch]].start_cycle;
    endfunction

    function longint switch_end_clock(int ch);
      if (dev[ch].switches.size() <= switch_prior[ch]) return NEVER;
      return 2 * dev[ch].switches[switch_prior[ch]].end_cycle;
    endfunction

    function void switch_time_summary();
      foreach (dev[c])
        $display("%s: %0d spacings checked in time across a clock change", dev[c].name,
                 dev[c].time_checks);
    endfunction

    // A spacing placed before the switch and ending after it. The case counts as reached when
    // the first command lies within the window before the switch's SRE.
    function void switch_placed(int ch, string what, int from, int to, dev_cmd_t first,
                                dev_cmd_t sre, longint window, dev_cmd_t last);
      longint lead = sre.clock - first.clock;
      $display("switch %0d->%0d ch %0d %s: at clock %0d, %0d nCK before SRE, handshake %0d..%0d, %s %0d nCK after it (%0d ps)",
               from, to, ch, what, first.clock, lead, switch_start_clock(ch), switch_end_clock(ch),
               pdc_dev_model::op_name(last.op), last.clock - first.clock, last.ps - first.ps);
      pdc_report::check(first.op >= 0 && sre.op >= 0 && lead >= 0 && lead <= window, "switch",
                        $sformatf("%s not placed just before the switch", what),
                        $sformatf("switch %0d->%0d ch %0d, %0d nCK before SRE, window %0d", from,
                                  to, ch, lead, window));
    endfunction

    // REFAB of a retraining list, the switch asked for as soon as the list has ended
    task switch_after_list_refab(int target);
      logic [31:0] status;
      bit seen = 0;
      lp_program_retrain('{pdc_firmware::cl_cmd(PDC_OP_PREAB, 0, 0),
                           pdc_firmware::cl_cmd(PDC_OP_REFAB, 0, 0), lp_end()});
      fw.write(PDC_REG_CTRL, 32'(1 << PDC_CTRL_RETRAIN_REQ_LSB));
      for (int polls = 0; polls < 2000 && !seen; polls++) begin
        fw.read(PDC_REG_INT_STATUS, status);
        seen = status[PDC_INT_STATUS_RETRAIN_DONE_LSB];
      end
      pdc_report::check(seen, "switch", "retraining list with a REFAB did not end",
                        $sformatf("INT_STATUS %h", status));
      switch_ask(target);
      lp_clear_int(PDC_INT_STATUS_RETRAIN_DONE_LSB);
      switch_finish(target, "refab_switch");
    endtask

    task switch_refab_round(int target, bit busy);
      int from = set_point;
      bit stop = 0;
      if (busy)
        fork
          lp_traffic(stop, 3, 4);
          begin
            switch_after_list_refab(target);
            stop = 1;
          end
        join
      else
        switch_after_list_refab(target);
      foreach (dev[c]) begin
        longint hs = switch_start_clock(c);
        dev_cmd_t sre = switch_last(c, PDC_OP_SRE, hs);
        dev_cmd_t refab = switch_last(c, PDC_OP_REFAB, sre.clock);
        dev_cmd_t srx = switch_first(c, PDC_OP_SRX, switch_end_clock(c));
        switch_placed(c, "REFAB", from, target, refab, sre, sets[from].trfcab + 400, srx);
      end
      wait_idle();
    endtask

    // A list REFAB just before the switch's SRE, in every transition, with the channels idle
    // and again with traffic queued and the shortest switch.
    task test_switch_refab();
      switch_bring_up();
      for (int pass = 0; pass < 2; pass++) begin
        if (pass == 1) switch_quick();
        foreach (switch_targets[i]) switch_refab_round(switch_targets[i], pass);
      end
      switch_time_summary();
    endtask

    // The soak case: set point 2, refresh in all-bank mode held at its limit by row hits, so a
    // REFAB goes out just before the switch's SRE, and a switch to set point 0, whose TRFCAB in
    // nCK is far longer than the time the old one took.
    task test_switch_refab_2to0();
      bit stop = 0;
      cfg.ref_pb_en = 0;
      cfg.ref_postpone = 64;
      cfg.ref_urgent = 48;
      cfg.ref_pullin = 0;
      cfg.ref_seq_debt = 16;
      switch_bring_up();
      for (int round = 0; round < 4; round++) begin
        if (set_point != 2) begin
          switch_ask(2);
          switch_finish(2, "to_set_point_2");
        end

        // the switch follows an urgent REFAB within a few cycles
        stop = 0;
        fork
          lp_row_hits(stop);
          begin
            int refabs = dev[0].op_count[PDC_OP_REFAB];
            longint start = dfi[0].cycle;
            while (dev[0].op_count[PDC_OP_REFAB] == refabs && dfi[0].cycle < start + 40000)
              @(negedge sys.clk);
            wait_cycles(round * 8);
            switch_ask(0);
            stop = 1;
          end
        join
        switch_finish(0, "refab_2to0");
        foreach (dev[c]) begin
          longint hs = switch_start_clock(c);
          dev_cmd_t sre = switch_last(c, PDC_OP_SRE, hs);
          dev_cmd_t refab = switch_last(c, PDC_OP_REFAB, sre.clock);
          dev_cmd_t srx = switch_first(c, PDC_OP_SRX, switch_end_clock(c));
          if (c == 0) switch_placed(c, "REFAB", 2, 0, refab, sre, sets[2].trfcab + 200, srx);
          else
            $display("switch 2->0 ch 1 REFAB %0d nCK before SRE, SRX %0d nCK after it",
                     sre.clock - refab.clock, srx.clock - refab.clock);
        end
        wait_idle();
      end
      switch_time_summary();
    endtask

    // Refresh held at URGENT by row hits, and SEQ_DEBT two above POSTPONE - URGENT. The switch is
    // asked for right after an urgent REFpb on both channels, so each is one or two refreshes
    // short and catches up with REFpbs, the last of them TRFCPB before its SRE, which is as late
    // as the controller can place it. A larger shortfall would be paid with a REFab. Reads queued
    // to every bank of both channels follow the SRX, so each refreshed bank sees an ACT after it.
    task test_switch_refpb();
      cfg.ref_pullin = 0;
      cfg.ref_postpone = 64;
      cfg.ref_urgent = 48;
      cfg.ref_seq_debt = 18;
      switch_bring_up();
      switch_quick();
      foreach (switch_targets[i]) begin
        int target = switch_targets[i];
        int from = set_point;
        bit stop = 0;
        fork
          lp_row_hits(stop);
          begin
            int refpbs[2];
            longint start = dfi[0].cycle;
            while (dfi[0].cycle < start + 40000 &&
                   (dev[0].owed() < cfg.ref_urgent - 1 || dev[1].owed() < cfg.ref_urgent - 1))
              @(negedge sys.clk);
            pdc_report::check(dev[0].owed() >= cfg.ref_urgent - 1 && dev[1].owed() >= cfg.ref_urgent - 1,
                              "switch", "refresh debt not held at URGENT",
                              $sformatf("switch %0d->%0d, owed %0d and %0d", from, target,
                                        dev[0].owed(), dev[1].owed()));

            // an urgent REFpb on each channel
            foreach (dev[c]) refpbs[c] = dev[c].op_count[PDC_OP_REFPB];
            start = dfi[0].cycle;
            while (dfi[0].cycle < start + 8 * sets[from].trefipb &&
                   (dev[0].op_count[PDC_OP_REFPB] == refpbs[0] ||
                    dev[1].op_count[PDC_OP_REFPB] == refpbs[1]))
              @(negedge sys.clk);
            switch_ask(target);
            foreach (dev[c])
              for (int n = 0; n < 4; n++)
                foreach (master[p]) master[p].queue(make(0, lp_address(c, p * 4 + n, 60 + n, 0), 0));
            stop = 1;
          end
        join
        switch_finish(target, "refpb_switch");
        wait_idle();
        foreach (dev[c]) begin
          longint hs = switch_start_clock(c);
          dev_cmd_t sre = switch_last(c, PDC_OP_SRE, hs);
          dev_cmd_t refpb = switch_last(c, PDC_OP_REFPB, sre.clock);
          dev_cmd_t refab = switch_last(c, PDC_OP_REFAB, sre.clock);
          dev_cmd_t act = switch_first(c, PDC_OP_ACT1, switch_end_clock(c), -1, refpb.bank);
          switch_placed(c, "REFPB", from, target, refpb, sre, sets[from].trfcpb + 4, act);
          pdc_report::check(refab.op < 0 || refab.clock < refpb.clock, "switch",
                            "REFAB after the last REFPB before the switch",
                            $sformatf("switch %0d->%0d ch %0d, REFAB at clock %0d", from, target,
                                      c, refab.clock));
          pdc_report::check(act.op >= 0, "switch", "no ACT to the refreshed bank after the switch",
                            $sformatf("switch %0d->%0d ch %0d bank %0d", from, target, c,
                                      refpb.bank));
        end
      end
      switch_time_summary();
    endtask

    // A switch asked for as soon as a periodic ZQ start is seen, so the latch falls after it
    task test_switch_zq();
      cfg.zq_interval = 2500;
      switch_bring_up();
      switch_quick();
      foreach (switch_targets[i]) begin
        int target = switch_targets[i];
        int from = set_point;
        longint start = dfi[0].cycle;
        while (!soak_zq_start_seen(0) && dfi[0].cycle < start + 3 * cfg.zq_interval)
          @(negedge sys.clk);
        switch_ask(target);
        switch_finish(target, "zq_switch");
        wait_cycles(sets[target].tzqcal / 2 + 200);
        foreach (dev[c]) begin
          longint hs = switch_start_clock(c);
          dev_cmd_t sre = switch_last(c, PDC_OP_SRE, hs);
          dev_cmd_t zq = switch_last(c, PDC_OP_MPC, sre.clock, PDC_MPC_ZQ_START);
          dev_cmd_t early = switch_last(c, PDC_OP_MPC, sre.clock, PDC_MPC_ZQ_LATCH);
          dev_cmd_t latch = switch_first(c, PDC_OP_MPC, switch_end_clock(c), PDC_MPC_ZQ_LATCH);
          switch_placed(c, "ZQ start", from, target, zq, sre, sets[from].tzqcal, latch);
          pdc_report::check(early.clock < zq.clock, "switch", "ZQ latch before the switch's SRE",
                            $sformatf("ch %0d switch %0d->%0d, latch at clock %0d", c, from,
                                      target, early.clock));
          pdc_report::check(latch.op >= 0, "switch", "no ZQ latch after the switch",
                            $sformatf("ch %0d switch %0d->%0d", c, from, target));
        end
        random_traffic(6);
        wait_idle();
      end
      switch_time_summary();
    endtask

    // Both channels in self-refresh, woken by reads, and the switch asked for at the SRX. The
    // first round keeps the MR lists, whose MRWs then run up to the handshake.
    task test_switch_srx();
      switch_bring_up();
      switch_quick(1);
      for (int pass = 0; pass < 2; pass++) begin
        if (pass == 1) switch_quick();
        foreach (switch_targets[i]) switch_srx_round(switch_targets[i]);
      end
      switch_time_summary();
    endtask

    task switch_srx_round(int target);
      int from = set_point;
      bit reached;
      int exits = dev[0].op_count[PDC_OP_SRX];
      fw.write(PDC_REG_CTRL, 32'(1 << PDC_CTRL_SR_REQ_LSB));
      soak_wait_power(2, 5000, "self-refresh after SR_REQ", reached);
      fw.write(PDC_REG_CTRL, 32'h0);
      foreach (master[p]) master[p].queue(make(0, channel_address(p % 2), 1));
      while (dev[0].op_count[PDC_OP_SRX] == exits) @(negedge sys.clk);
      switch_ask(target);
      switch_finish(target, "srx_switch");
      foreach (dev[c]) begin
        longint hs = switch_start_clock(c);
        dev_cmd_t sre = switch_last(c, PDC_OP_SRE, hs);
        dev_cmd_t srx = switch_last(c, PDC_OP_SRX, sre.clock);
        dev_cmd_t final_srx = switch_first(c, PDC_OP_SRX, switch_end_clock(c));
        switch_placed(c, "SRX", from, target, srx, sre, sets[from].txsr + 400, final_srx);
      end
      wait_idle();
    endtask

    // Deep sleep at every set point, then the shortest switch, so the final SRX follows the
    // DSX as closely as the controller allows.
    task test_switch_deep();
      switch_bring_up();
      switch_quick();
      foreach (switch_targets[i]) begin
        int target = switch_targets[i];
        int from = set_point;
        bit reached;
        soak_levels = 32'(1 << PDC_CTRL_SR_REQ_LSB);
        soak_ctrl('0);
        soak_wait_power(2, 5000, "self-refresh after SR_REQ", reached);
        soak_levels |= 32'(1 << PDC_CTRL_DEEP_SLEEP_LSB);
        soak_ctrl('0);
        soak_wait_power(4, 5000, "deep sleep after DEEP_SLEEP", reached);
        switch_ask(target);
        switch_finish(target, "deep_switch");
        soak_levels = '0;
        soak_ctrl('0);
        foreach (dev[c]) begin
          dev_cmd_t dsx = switch_last(c, PDC_OP_DSX, switch_start_clock(c));
          dev_cmd_t final_srx = switch_first(c, PDC_OP_SRX, switch_end_clock(c));
          $display("switch %0d->%0d ch %0d: DSX at clock %0d, handshake %0d..%0d, SRX %0d nCK after the DSX (%0d ps, TXDSM %0d ps)",
                   from, target, c, dsx.clock, switch_start_clock(c), switch_end_clock(c),
                   final_srx.clock - dsx.clock, final_srx.ps - dsx.ps,
                   sets[from].txdsm * sets[from].tck_ps);
          pdc_report::check(dsx.op >= 0 && final_srx.op >= 0, "switch",
                            "no DSX before or SRX after a switch from deep sleep",
                            $sformatf("ch %0d switch %0d->%0d", c, from, target));
        end
        random_traffic(6);
        wait_idle();
      end
      switch_time_summary();
    endtask

    // waits for the next periodic MR4 read of channel 0
    task switch_wait_mr4(string what);
      int reads = dev[0].mrr_count[PDC_MR_REFRESH_RATE];
      longint start = dfi[0].cycle;
      while (dev[0].mrr_count[PDC_MR_REFRESH_RATE] == reads && dfi[0].cycle < start + 3 * cfg.mr4_interval)
        @(negedge sys.clk);
      pdc_report::check(dev[0].mrr_count[PDC_MR_REFRESH_RATE] != reads, "switch",
                        "no periodic MR4 read", $sformatf("%s, from cycle %0d", what, start));
    endtask

    task switch_code(bit [2:0] code, string what);
      foreach (dev[c]) dev[c].rate_code = code;
      $display("[%0d] MR4 code %0d %s, debt %0d and %0d", dfi[0].cycle, code, what,
               dev[0].worst_debt(), dev[1].worst_debt());
    endtask

    // pair mode, code 0 four times the interval, 1 twice, 2 nominal, 3 half
    function void switch_mr4_config();
      cfg.ref_pair = 1;
      cfg.ref_postpone = 48;
      cfg.ref_urgent = 40;
      cfg.ref_pullin = 40;
      cfg.ref_seq_debt = 8;
      cfg.mr4_interval = 1500;
      cfg.ref_rate = 32'h0000_109A;
    endfunction

    // Code 3 halves TREFIPB, which is odd at set point 2 (49 nCK), while refresh is held
    // pulled in on idle channels. The device starts at code 0, the code refresh assumes before
    // its first read.
    task test_switch_mr4_half();
      switch_mr4_config();
      foreach (dev[c]) dev[c].rate_code = 0;
      switch_bring_up();
      switch_ask(2);
      switch_finish(2, "mr4_half");
      switch_code(3, "at set point 2");
      switch_wait_mr4("half rate");
      foreach (dev[c]) begin
        dev[c].debt_min = dev[c].worst_debt();
        dev[c].debt_max = dev[c].debt_min;
      end
      wait_cycles(30000);
      foreach (dev[c]) begin
        $display("%s: debt %0d..%0d over 30000 cycles at code 3, %0d REFPB", dev[c].name,
                 dev[c].debt_min, dev[c].debt_max, dev[c].op_count[PDC_OP_REFPB]);
        pdc_report::check(dev[c].debt_min >= -8, "switch", "refresh debt below -8 at code 3",
                          $sformatf("%s: %0d", dev[c].name, dev[c].debt_min));
        pdc_report::check(dev[c].debt_max <= -3, "switch", "refresh not held pulled in",
                          $sformatf("%s: debt up to %0d", dev[c].name, dev[c].debt_max));
      end
      switch_time_summary();
    endtask

    // The device starts at the nominal code 2, and refresh does not know it before its first
    // MR4 read. A switch to set point 2 comes before the first periodic interval has run, and
    // row hits then hold the debt postponed. The device's debt must stay at or below 8.
    task test_switch_mr4_init();
      bit stop = 0;
      switch_mr4_config();
      foreach (dev[c]) dev[c].rate_code = 2;
      switch_bring_up();
      switch_ask(2);
      switch_finish(2, "mr4_init");
      fork
        lp_row_hits(stop);
        begin
          wait_cycles(12000);
          stop = 1;
        end
      join
      wait_idle();
      foreach (dev[c]) begin
        $display("%s: debt %0d..%0d, %0d MR4 reads", dev[c].name, dev[c].debt_min,
                 dev[c].debt_max, dev[c].mrr_count[PDC_MR_REFRESH_RATE]);
        pdc_report::check(dev[c].debt_max <= 8, "switch", "refresh debt above 8",
                          $sformatf("%s: %0d", dev[c].name, dev[c].debt_max));
        pdc_report::check(dev[c].debt_max >= 4, "switch", "refresh not held postponed",
                          $sformatf("%s: debt up to %0d", dev[c].name, dev[c].debt_max));
      end
      switch_time_summary();
    endtask

    // Codes moved between two periodic reads, just before a switch and just before a
    // self-refresh entry, in pair mode. Refresh is postponed under row hits in the first pass
    // and pulled in on idle channels in the second.
    task test_switch_mr4();
      bit [2:0] codes[6] = '{0, 3, 1, 3, 0, 2};
      int changes;
      switch_mr4_config();
      foreach (dev[c]) dev[c].rate_code = 2;
      switch_bring_up();
      for (int pass = 0; pass < 2; pass++) begin
        bit stop = 0;
        string mode = pass ? "pulled in" : "postponed";
        fork
          if (pass == 0) lp_row_hits(stop);
          begin
            // between two reads
            foreach (codes[i]) begin
              switch_wait_mr4(mode);
              wait_cycles(cfg.mr4_interval / 2);
              switch_code(codes[i], {"between reads, ", mode});
            end
            switch_wait_mr4(mode);
            wait_cycles(cfg.mr4_interval);

            // just before a switch
            foreach (switch_targets[i]) begin
              int target = switch_targets[i];
              switch_wait_mr4(mode);
              wait_cycles(cfg.mr4_interval / 2);
              switch_code(codes[i], $sformatf("before a switch to %0d, %s", target, mode));
              switch_ask(target);
              switch_finish(target, "mr4_switch");
              wait_cycles(cfg.mr4_interval);
            end

            // just before a self-refresh entry
            for (int i = 0; i < 3; i++) begin
              bit reached;
              switch_wait_mr4(mode);
              wait_cycles(cfg.mr4_interval / 2);
              switch_code(codes[2 * i + 1], {"before self-refresh, ", mode});
              stop = 1;
              fw.write(PDC_REG_CTRL, 32'(1 << PDC_CTRL_SR_REQ_LSB));
              soak_wait_power(2, 5000, "self-refresh after SR_REQ", reached);
              wait_cycles(2000);
              fw.write(PDC_REG_CTRL, 32'h0);
              random_traffic(4);
              wait_idle();
              wait_cycles(2 * cfg.mr4_interval);
            end
            stop = 1;
          end
        join
        wait_idle();
      end

      // every change reached the device at a read
      changes = 2 * ($size(codes) + $size(switch_targets) + 3);
      foreach (dev[c]) begin
        $display("%s: %0d rate changes at MR4 reads, %0d MR4 reads, debt %0d..%0d", dev[c].name,
                 dev[c].rate_changes, dev[c].mrr_count[PDC_MR_REFRESH_RATE], dev[c].debt_min,
                 dev[c].debt_max);
        pdc_report::check(dev[c].rate_changes >= changes - 4, "switch",
                          "MR4 code changes not taken at reads",
                          $sformatf("%s: %0d of %0d", dev[c].name, dev[c].rate_changes, changes));
      end
      switch_time_summary();
    endtask

    // bursts of row hits with short gaps, in which a pending TIMING_LOAD lands
    task switch_hit_bursts(ref bit stop);
      while (!stop) begin
        longint burst_end = dfi[0].cycle + $urandom_range(150, 400);
        while (!stop && dfi[0].cycle < burst_end) begin
          queue_row_hits();
          @(negedge sys.clk);
        end
        wait_cycles($urandom_range(60, 160));
      end
    endtask

    // Loads TREFIPB of the active set point once the device is at a share of its TREFI. The
    // model takes the set when the poll sees the load done, a few dozen cycles late, which is
    // far below a round.
    task switch_refipb_load(int refipb, real share);
      pdc_timing set = sets[set_point].copy();
      longint asked;
      real landed;
      set.trefipb = refipb;
      while (real'(dev[0].refresh_acc) >= share * real'(dev[0].acc_interval)) @(negedge sys.clk);
      while (real'(dev[0].refresh_acc) < share * real'(dev[0].acc_interval)) @(negedge sys.clk);
      asked = dfi[0].cycle;
      fw.write(PDC_REG_TBANK0 + 12'(PDC_TIMING_STRIDE * set_point + 4 * 9), set.word(9));
      fw.write(PDC_REG_CTRL, 32'(1 << PDC_CTRL_TIMING_LOAD_LSB) | 32'(set_point << PDC_CTRL_LOAD_SEL_LSB));
      fw.wait_status(PDC_STATUS_LOAD_PENDING_LSB, 1, 0, "LOAD_PENDING low");
      landed = real'(dev[0].refresh_acc) / real'(dev[0].acc_interval);
      foreach (dev[c]) dev[c].load_timing(set);
      $display("[%0d] TREFIPB %0d loaded, asked at %0d at %.2f of the round, taken at %.2f, debt %0d and %0d",
               dfi[0].cycle, refipb, asked, share, landed, dev[0].worst_debt(), dev[1].worst_debt());
    endtask

    // TREFIPB loaded again without a switch, at eight points of the round each pass, first with
    // refresh postponed under row hits and then pulled in on idle channels, in pair mode at the
    // nominal code. The device keeps the share of its TREFI at every load, so a count that lost
    // the part of the round under way would drift a bank pair up to a refresh per load.
    task test_switch_refipb_load();
      int refipb[2] = '{137, sets[0].trefipb};
      int loads = 0;
      int rest_high;
      int postponed_high;
      switch_mr4_config();
      rest_high = -int'(cfg.ref_pullin) / 8 + 1;
      postponed_high = int'(cfg.ref_postpone) / 8 + 1;
      foreach (dev[c]) dev[c].rate_code = 2;
      switch_bring_up();
      switch_wait_mr4("before the loads");
      for (int pass = 0; pass < 2; pass++) begin
        bit stop = 0;
        string mode = pass ? "pulled in" : "postponed";
        foreach (dev[c]) begin
          dev[c].debt_min = dev[c].worst_debt();
          dev[c].debt_max = dev[c].debt_min;
        end
        fork
          if (pass == 0) switch_hit_bursts(stop);
          begin
            for (int i = 0; i < 8; i++) begin
              switch_refipb_load(refipb[loads % 2], (real'((5 * i) % 8) + 0.5) / 8.0);
              loads++;
              wait_cycles($urandom_range(400, 1200));
            end
            stop = 1;
          end
        join
        wait_idle();

        // three rounds at the pulled-in rest before the last look
        if (pass == 1) wait_cycles(3 * 8 * sets[0].trefipb);
        foreach (dev[c]) begin
          int worst = dev[c].worst_debt();
          $display("%s: %s, debt %0d..%0d over the loads, %0d now", dev[c].name, mode,
                   dev[c].debt_min, dev[c].debt_max, worst);
          pdc_report::check(dev[c].debt_min >= -8 && dev[c].debt_max <= 8, "switch",
                            "refresh debt outside -8 to 8 around TREFIPB loads",
                            $sformatf("%s, %s: %0d..%0d", dev[c].name, mode, dev[c].debt_min, dev[c].debt_max));
          if (pass == 0)
            pdc_report::check(dev[c].debt_max <= postponed_high, "switch",
                              "device debt above POSTPONE plus a round after TREFIPB loads",
                              $sformatf("%s: %0d against %0d", dev[c].name, dev[c].debt_max, postponed_high));
          else
            pdc_report::check(worst <= rest_high, "switch",
                              "pulled-in debt drifted up after TREFIPB loads",
                              $sformatf("%s: %0d against at most %0d", dev[c].name, worst, rest_high));
        end
      end

      // the plain set back in force
      fw.write(PDC_REG_TBANK0 + 12'(PDC_TIMING_STRIDE * set_point + 4 * 9), sets[set_point].word(9));
      fw.write(PDC_REG_CTRL, 32'(1 << PDC_CTRL_TIMING_LOAD_LSB) | 32'(set_point << PDC_CTRL_LOAD_SEL_LSB));
      fw.wait_status(PDC_STATUS_LOAD_PENDING_LSB, 1, 0, "LOAD_PENDING low");
      foreach (dev[c]) dev[c].load_timing(null);
      switch_time_summary();
    endtask
