// Refresh rate against the MR4 code from the PHY commands, included in pdc_top_env

    task run_verify_test(string name, output bit found);
      found = 1;
      case (name)
        "top_verify_refresh_walk": test_verify_refresh_walk(0);
        "top_verify_refresh_walk_sr": test_verify_refresh_walk(1);
        "top_verify_refresh_walk_switch": test_verify_refresh_walk(2);
        "top_verify_mr4_edges": test_verify_mr4_edges();
        "top_verify_switch_mrw": test_verify_switch_mrw();
        "top_verify_trefipb_load": test_verify_trefipb_load();
        "top_ref_pullin_lower": test_ref_pullin_lower();
        default: found = 0;
      endcase
    endtask

    pdc_refresh_ref verify_ref[2];
    int verify_owed_skew[2];

    // debt seen since the last verify_turn_print
    int verify_turn_high[2];
    int verify_turn_low[2];
    int verify_turn_debt[2];

    function void verify_turn_print(string what);
      foreach (dev[c]) begin
        $display("[%0d] %s %s: owed %0d..%0d, worst bank debt %0d", dfi[c].cycle, dev[c].name, what,
                 verify_turn_low[c], verify_turn_high[c], verify_turn_debt[c]);
        verify_turn_high[c] = dev[c].owed();
        verify_turn_low[c] = dev[c].owed();
        verify_turn_debt[c] = dev[c].worst_debt();
      end
    endfunction

    // Channel 0 takes these codes in order and channel 1 in reverse, so nearly every step moves
    // by two or three codes, up and down. A quarter interval is left out, because in pair mode it
    // asks for a REFpb more often than TPBR2PBR allows at every set point.
    int verify_codes[8] = '{0, 3, 1, 3, 0, 2, 0, 3};

    function void verify_code(int c, int code);
      dev[c].rate_code = 3'(code);
      verify_ref[c].reported_code = code;
    endfunction

    // The references start at the first interrupt, which is LIST_DONE of the init list, as the
    // device model does. The device model and the reference count the debt on their own, so
    // they are compared a moment after both have stepped.
    task verify_start_monitor();
      foreach (verify_ref[c]) begin
        verify_ref[c] = new($sformatf("refresh%0d", c), dfi[c], cfg, sets);
        verify_ref[c].reported_code = dev[c].rate_code;
      end
      fork
        begin
          bit started = 0;
          bit flagged[2] = '{0, 0};
          forever begin
            @(negedge sys.clk);
            if (!started && sys.irq === 1'b1) begin
              started = 1;
              foreach (verify_ref[c]) verify_ref[c].start(0);
            end
            foreach (verify_ref[c]) verify_ref[c].step();
            #1;
            if (started && sys.rst_n === 1'b1)
              foreach (verify_ref[c]) begin
                int skew = dev[c].owed() - verify_ref[c].owed();
                if (skew < 0) skew = -skew;
                if (skew > verify_owed_skew[c]) verify_owed_skew[c] = skew;
                if (dev[c].owed() > verify_turn_high[c]) verify_turn_high[c] = dev[c].owed();
                if (dev[c].owed() < verify_turn_low[c]) verify_turn_low[c] = dev[c].owed();
                if (dev[c].worst_debt() > verify_turn_debt[c]) verify_turn_debt[c] = dev[c].worst_debt();
                if (skew > 1 && !flagged[c])
                  pdc_report::error("verify", "device model and reference disagree on the debt",
                                    $sformatf("ch %0d cycle %0d: %0d and %0d per-bank refreshes", c,
                                              dfi[c].cycle, dev[c].owed(), verify_ref[c].owed()));
                flagged[c] = skew > 1;
              end
          end
        end
      join_none
    endtask

    // Both limits of the controller's debt, one refresh wide, on the device model and the
    // reference. With URGENT at or above POSTPONE a tick can still come while the urgent bank
    // closes, which REF_OVERFLOW reports, so that limit is one refresh wider.
    function void verify_limits(bit postpone, bit pullin);
      int overflow = (cfg.ref_urgent >= cfg.ref_postpone) ? 1 : 0;
      foreach (dev[c]) begin
        dev[c].owed_high_limit = postpone ? cfg.ref_postpone + 1 + overflow : -1;
        dev[c].owed_low_limit = pullin ? cfg.ref_pullin + 1 : -1;
        verify_ref[c].owed_high_limit = dev[c].owed_high_limit;
        verify_ref[c].owed_low_limit = dev[c].owed_low_limit;
      end
    endfunction

    function void verify_owed_summary();
      foreach (dev[c])
        $display("%s: owed %0d..%0d per-bank refreshes, limits %0d and -%0d, %0d apart from the reference at most",
                 dev[c].name, dev[c].owed_low, dev[c].owed_high, dev[c].owed_high_limit,
                 dev[c].owed_low_limit, verify_owed_skew[c]);
    endfunction

    // next MR4 read of channel 0
    task verify_wait_read(string what);
      int reads = verify_ref[0].code_reads;
      longint start = dfi[0].cycle;
      while (verify_ref[0].code_reads == reads && dfi[0].cycle < start + 3 * cfg.mr4_interval)
        @(negedge sys.clk);
      pdc_report::check(verify_ref[0].code_reads != reads, "verify", "no periodic MR4 read",
                        $sformatf("%s, from cycle %0d", what, start));
    endtask

    // An idle controller in pair mode with PULLIN 40 holds the debt pulled in, so it sends one
    // REFpb per TREFIPB at the rate of the last MR4 code. The set point is 0, 1 or 2 for seeds
    // 1, 2 and 3. Each code is set half way between two reads and held for three more reads. The
    // second variant puts both channels in self-refresh right after each change, before the read
    // that returns the new code, and the third switches to the next set point there instead.
    task test_verify_refresh_walk(int variant);
      int target = (seed - 1) % 3;
      bit sleep = variant == 1;
      string what = (variant == 1) ? " and self-refresh" : (variant == 2) ? " and a switch" : "";
      cfg.ref_pair = 1;
      cfg.ref_postpone = 48;
      cfg.ref_urgent = 40;
      cfg.ref_pullin = 40;
      cfg.ref_seq_debt = 8;
      cfg.mr4_interval = 1500;
      // codes 0 to 3: four and two times the interval, nominal and half
      cfg.ref_rate = 32'h0000_109A;
      foreach (dev[c]) dev[c].rate_code = 2;
      verify_start_monitor();
      lp_bring_up();
      set_backpressure(100, 0);
      if (target != 0) switch_to(target);

      // pull-in done and the first reads in
      wait_cycles(4 * cfg.mr4_interval);
      verify_limits(1, 1);
      foreach (verify_ref[c]) begin
        verify_ref[c].arm();
        verify_ref[c].mark("settled");
      end

      foreach (verify_codes[i]) begin
        verify_wait_read("before a change");
        wait_cycles(cfg.mr4_interval / 2);
        foreach (dev[c]) verify_code(c, c ? verify_codes[$size(verify_codes) - 1 - i] : verify_codes[i]);
        $display("[%0d] MR4 codes %0d and %0d, device debt %0d and %0d", dfi[0].cycle,
                 verify_ref[0].reported_code, verify_ref[1].reported_code, dev[0].worst_debt(),
                 dev[1].worst_debt());
        if (sleep) begin
          bit reached;
          fw.write(PDC_REG_CTRL, 32'(1 << PDC_CTRL_SR_REQ_LSB));
          soak_wait_power(2, 5000, "self-refresh after SR_REQ", reached);
          wait_cycles(2000);
          fw.write(PDC_REG_CTRL, 32'h0);
        end
        if (variant == 2) switch_to((set_point + 1) % 3);
        repeat (3) verify_wait_read("holding a code");
        foreach (verify_ref[c])
          verify_ref[c].mark($sformatf("after change %0d%s", i, what));
      end
      wait_cycles(cfg.mr4_interval);

      foreach (verify_ref[c]) begin
        verify_ref[c].summary();
        $display("%s: device debt %0d..%0d, %0d rate changes", dev[c].name, dev[c].debt_min,
                 dev[c].debt_max, dev[c].rate_changes);
        pdc_report::check(verify_ref[c].code_changes >= $size(verify_codes) - 1, "verify",
                          "MR4 code changes not read",
                          $sformatf("%s: %0d of %0d", verify_ref[c].name, verify_ref[c].code_changes,
                                    $size(verify_codes)));
        if (sleep)
          pdc_report::check(verify_ref[c].sleeps >= $size(verify_codes), "verify",
                            "self-refresh entries missing",
                            $sformatf("%s: %0d of %0d", verify_ref[c].name, verify_ref[c].sleeps,
                                      $size(verify_codes)));
      end
      verify_owed_summary();
    endtask

    // row hits on every bank of both channels while verify_traffic is set
    bit verify_traffic;
    bit verify_traffic_done;

    task verify_row_hits();
      while (!verify_traffic_done) begin
        if (verify_traffic) queue_row_hits();
        @(negedge sys.clk);
      end
    endtask

    // waits for the next MRR of MR4 on channel 0 and returns its cycle
    task verify_catch_read(string what, output longint cycle);
      int reads = dev[0].mrr_count[PDC_MR_REFRESH_RATE];
      longint start = dfi[0].cycle;
      while (dev[0].mrr_count[PDC_MR_REFRESH_RATE] == reads && dfi[0].cycle < start + 3 * cfg.mr4_interval)
        @(negedge sys.clk);
      cycle = dfi[0].cycle;
      pdc_report::check(dev[0].mrr_count[PDC_MR_REFRESH_RATE] != reads, "verify",
                        "no periodic MR4 read", $sformatf("%s, from cycle %0d", what, start));
    endtask

    // Codes moved up and down by more than one step between two reads, and the read that
    // returns the last of them met by a switch or a self-refresh entry. Channel 0 moves three
    // times and channel 1 twice between the reads. The controller then counts at the old rate
    // while the switch or the entry waits for the MRR data, which is the window the margin of
    // POSTPONE and PULLIN is kept for. Refresh is postponed under row hits in the first pass and
    // pulled in on idle channels in the second, each with its own limit checked. The device starts
    // at code 0, which the controller assumes until its first read.
    task test_verify_mr4_edges();
      int moves0[2][3] = '{'{3, 0, 2}, '{0, 3, 1}};
      int moves1[2][2] = '{'{3, 1}, '{3, 0}};
      int round_count = 0;
      cfg.ref_pair = 1;
      cfg.ref_postpone = 48;
      cfg.ref_urgent = 48;
      cfg.ref_pullin = 40;
      cfg.ref_seq_debt = 8;
      cfg.mr4_interval = 1500;
      cfg.ref_rate = 32'h0000_109A;
      foreach (dev[c]) dev[c].rate_code = 0;
      verify_start_monitor();
      lp_bring_up();
      set_backpressure(100, 0);
      foreach (dev[c]) dev[c].log_cmds = 1;
      fork
        verify_row_hits();
      join_none

      for (int pass = 0; pass < 2; pass++) begin
        string mode = pass ? "pulled in" : "postponed";
        verify_traffic = pass == 0;
        wait_cycles(4 * cfg.mr4_interval);
        verify_limits(pass == 0, pass == 1);
        verify_turn_print({mode, " settled"});
        for (int turn = 0; turn < 9; turn++) begin
          longint read_cycle;
          bit to_sleep = turn >= 6;
          int target = switch_targets[turn % 6];
          int from = set_point;
          int moves = round_count % 2;

          // the moves, a third of an interval apart
          verify_wait_read(mode);
          for (int m = 0; m < 3; m++) begin
            wait_cycles(cfg.mr4_interval / 4);
            verify_code(0, moves0[moves][m]);
            if (m < 2) verify_code(1, moves1[moves][m]);
          end
          round_count++;

          // the read that returns them, then the switch or the entry
          verify_catch_read(mode, read_cycle);
          if (to_sleep) begin
            bit reached;
            fw.write(PDC_REG_CTRL, 32'(1 << PDC_CTRL_SR_REQ_LSB));
            verify_traffic = 0;
            soak_wait_power(2, 8000, "self-refresh after SR_REQ", reached);
          end else begin
            switch_ask(target);
            switch_finish(target, "mr4_edge");
          end
          foreach (dev[c]) begin
            dev_cmd_t sre = switch_first(c, PDC_OP_SRE, 2 * read_cycle);
            $display("%s %s: MR4 codes %0d and %0d read at cycle %0d, SRE %0d cycles later%s",
                     dev[c].name, mode, verify_ref[0].reported_code, verify_ref[1].reported_code,
                     read_cycle, (sre.clock >> 1) - read_cycle,
                     to_sleep ? ", self-refresh" : $sformatf(", switch %0d->%0d", from, target));
            pdc_report::check(sre.op >= 0 && (sre.clock >> 1) - read_cycle < 1000, "verify",
                              "no SRE soon after the MR4 read",
                              $sformatf("ch %0d read at cycle %0d", c, read_cycle));
          end
          if (to_sleep) begin
            wait_cycles(1500);
            fw.write(PDC_REG_CTRL, 32'h0);
            verify_traffic = pass == 0;
            random_traffic(2);
          end
          repeat (2) verify_wait_read("holding a code");
          verify_turn_print($sformatf("%s turn %0d", mode, turn));
        end
        verify_traffic = 0;
        wait_idle();
      end
      verify_traffic_done = 1;

      foreach (dev[c]) begin
        $display("%s: %0d rate changes at %0d MR4 reads, device debt %0d..%0d", dev[c].name,
                 dev[c].rate_changes, dev[c].mrr_count[PDC_MR_REFRESH_RATE], dev[c].debt_min,
                 dev[c].debt_max);
        pdc_report::check(dev[c].rate_changes >= 16, "verify", "MR4 code changes not taken at reads",
                          $sformatf("%s: %0d of 18", dev[c].name, dev[c].rate_changes));
      end
      verify_owed_summary();
      switch_time_summary();
    endtask

    // The MR list of every set point ends with an MRW, so its TMRD runs through the handshake to
    // the final SRX, and the shortest PHY handshake keeps TSR from SRE to SRX as short as it can
    // be. Both are measured in time from the timing table in every transition, first with the
    // MR lists and then with END-only lists, idle and then with row hits queued.
    task test_verify_switch_mrw();
      int across = 0;
      switch_bring_up();
      switch_quick(1);
      fork
        verify_row_hits();
      join_none
      for (int pass = 0; pass < 3; pass++) begin
        if (pass == 1) switch_quick();
        foreach (switch_targets[i]) begin
          int target = switch_targets[i];
          int from = set_point;
          verify_traffic = pass == 2;
          wait_cycles(500);
          switch_ask(target);
          switch_finish(target, "mrw_switch");
          verify_traffic = 0;
          foreach (dev[c]) begin
            longint hs = switch_start_clock(c);
            dev_cmd_t sre = switch_last(c, PDC_OP_SRE, hs);
            dev_cmd_t mrw = switch_last(c, PDC_OP_MRW2, hs);
            dev_cmd_t srx = switch_first(c, PDC_OP_SRX, switch_end_clock(c));
            longint tsr_ps = verify_min(sets[from].tsr * sets[from].tck_ps, sets[target].tsr * sets[target].tck_ps);
            longint tmrd_ps = verify_min(sets[from].tmrd * sets[from].tck_ps, sets[target].tmrd * sets[target].tck_ps);
            $display("switch %0d->%0d ch %0d pass %0d: SRE to SRX %0d nCK (%0d ps, needs %0d), handshake %0d..%0d",
                     from, target, c, pass, srx.clock - sre.clock, srx.ps - sre.ps, tsr_ps, hs,
                     switch_end_clock(c));
            pdc_report::check(sre.op >= 0 && srx.op >= 0 && srx.ps - sre.ps >= tsr_ps, "verify",
                              "TSR short in time across a switch",
                              $sformatf("switch %0d->%0d ch %0d: %0d ps", from, target, c, srx.ps - sre.ps));
            if (pass == 0) begin
              $display("switch %0d->%0d ch %0d: MRW2 %0d nCK before the handshake (TMRD %0d), SRX %0d nCK after it (%0d ps, needs %0d)",
                       from, target, c, hs - mrw.clock, sets[from].tmrd, srx.clock - mrw.clock,
                       srx.ps - mrw.ps, tmrd_ps);
              pdc_report::check(mrw.op >= 0 && mrw.clock > sre.clock && srx.ps - mrw.ps >= tmrd_ps,
                                "verify", "TMRD short in time across a switch",
                                $sformatf("switch %0d->%0d ch %0d: %0d ps", from, target, c, srx.ps - mrw.ps));
              if (mrw.op >= 0 && hs - mrw.clock < sets[from].tmrd) across++;
            end
          end
          wait_idle();
        end
      end
      verify_traffic_done = 1;
      $display("%0d of 12 MR list ends ran TMRD into the handshake", across);
      pdc_report::check(across > 0, "verify", "no MRW within TMRD of a handshake", "");
      switch_time_summary();
    endtask

    static function longint verify_min(longint a, longint b);
      return (a < b) ? a : b;
    endfunction

    // TIMING_LOAD of another TREFIPB at the set point of the seed. Row hits hold the debt at
    // POSTPONE between the loads, with URGENT at POSTPONE, so a controller that drops part of a
    // round at a load holds the device's debt that much higher, past the limit. A load lands
    // only with both channels idle, so the traffic drains before each one and comes back right
    // after it. The loads are asked for at about 0.1, 0.35, 0.6, 0.85 and 0.95 of the device's
    // round and alternate between a longer TREFIPB, the plain set and a shorter one.
    task test_verify_trefipb_load();
      real phases[5] = '{0.1, 0.35, 0.6, 0.85, 0.95};
      pdc_timing longer, shorter;
      int start_sp = (seed - 1) % 3;
      int bank_long, bank_short;
      int landed_count = 0;
      logic [31:0] data;
      cfg.ref_postpone = 64;
      cfg.ref_urgent = 64;
      cfg.ref_pullin = 8;
      cfg.ref_seq_debt = 8;
      verify_start_monitor();
      lp_bring_up();
      set_backpressure(100, 0);
      if (start_sp != 0) switch_to(start_sp);
      bank_long = (set_point + 1) % 3;
      bank_short = (set_point + 2) % 3;
      longer = sets[set_point].copy();
      longer.trefipb = sets[set_point].trefipb * 3 / 2;
      shorter = sets[set_point].copy();
      shorter.trefipb = sets[set_point].trefipb * 3 / 4;
      for (int i = 0; i < PDC_TIMING_WORDS; i++) begin
        fw.write(PDC_REG_TBANK0 + 12'(PDC_TIMING_STRIDE * bank_long + 4 * i), longer.word(i));
        fw.write(PDC_REG_TBANK0 + 12'(PDC_TIMING_STRIDE * bank_short + 4 * i), shorter.word(i));
      end
      fork
        verify_row_hits();
      join_none
      verify_limits(1, 0);

      for (int n = 0; n < 10; n++) begin
        int bank = (n % 4 == 0) ? bank_long : (n % 4 == 2) ? bank_short : set_point;
        pdc_timing set = (n % 4 == 0) ? longer : (n % 4 == 2) ? shorter : null;
        int trefipb = (set != null) ? set.trefipb : sets[set_point].trefipb;
        real asked, landed;
        longint asked_cycle;
        int owed_before[2];

        // debt up to POSTPONE and held there for two rounds
        verify_traffic = 1;
        wait_cycles((cfg.ref_postpone + 32) * verify_ref[0].trefipb() / 2);
        verify_turn_print($sformatf("before load %0d", n));
        verify_traffic = 0;
        wait_idle();

        // the share of the round, then the load
        asked_cycle = dfi[0].cycle;
        while ((verify_ref[0].due - real'(verify_ref[0].whole) < phases[n % 5] - 0.04 ||
                verify_ref[0].due - real'(verify_ref[0].whole) > phases[n % 5]) &&
               dfi[0].cycle < asked_cycle + 40 * trefipb)
          @(negedge sys.clk);
        asked = verify_ref[0].due - real'(verify_ref[0].whole);
        asked_cycle = dfi[0].cycle;
        fw.write(PDC_REG_CTRL, 32'(1 << PDC_CTRL_TIMING_LOAD_LSB) | 32'(bank << PDC_CTRL_LOAD_SEL_LSB));
        fw.wait_status(PDC_STATUS_LOAD_PENDING_LSB, 1, 0, "LOAD_PENDING low");
        fw.read(PDC_REG_TACTIVE + 12'(4 * 9), data);
        landed = verify_ref[0].due - real'(verify_ref[0].whole);
        foreach (dev[c]) owed_before[c] = dev[c].owed();
        if (data[15:0] == trefipb) begin
          landed_count++;
          foreach (dev[c]) begin
            dev[c].load_timing(set);
            verify_ref[c].load(set);
          end
        end
        $display("[%0d] load %0d: TREFIPB %0d in force, asked at %.2f of the round (cycle %0d), landed by %.2f, owed %0d and %0d",
                 dfi[0].cycle, n, data[15:0], asked, asked_cycle, landed, owed_before[0], owed_before[1]);
        pdc_report::check(data[15:0] == trefipb, "verify", "TIMING_LOAD did not put its TREFIPB in force",
                          $sformatf("load %0d, TREFIPB %0d, %0d asked", n, data[15:0], trefipb));
      end
      verify_traffic = 1;
      wait_cycles((cfg.ref_postpone + 32) * verify_ref[0].trefipb() / 2);
      verify_turn_print("after the last load");
      verify_traffic = 0;
      verify_traffic_done = 1;
      wait_idle();

      // the plain set back
      fw.write(PDC_REG_CTRL, 32'(1 << PDC_CTRL_TIMING_LOAD_LSB) | 32'(set_point << PDC_CTRL_LOAD_SEL_LSB));
      fw.wait_status(PDC_STATUS_LOAD_PENDING_LSB, 1, 0, "LOAD_PENDING low");
      foreach (dev[c]) begin
        dev[c].load_timing(null);
        verify_ref[c].load(null);
      end
      for (int i = 0; i < PDC_TIMING_WORDS; i++) begin
        fw.write(PDC_REG_TBANK0 + 12'(PDC_TIMING_STRIDE * bank_long + 4 * i), sets[bank_long].word(i));
        fw.write(PDC_REG_TBANK0 + 12'(PDC_TIMING_STRIDE * bank_short + 4 * i), sets[bank_short].word(i));
      end
      foreach (dev[c])
        $display("%s: device debt %0d..%0d, %0d REFPB %0d REFAB", dev[c].name, dev[c].debt_min,
                 dev[c].debt_max, dev[c].op_count[PDC_OP_REFPB], dev[c].op_count[PDC_OP_REFAB]);
      verify_owed_summary();
      foreach (dev[c])
        pdc_report::check(dev[c].owed_high >= cfg.ref_postpone - 8, "verify", "debt not held at POSTPONE",
                          $sformatf("%s: owed up to %0d", dev[c].name, dev[c].owed_high));
      pdc_report::check(landed_count == 10, "verify", "timing loads missing", $sformatf("%0d of 10", landed_count));
    endtask

    // REF_CTRL writes that lower PULLIN from 40 to 8 on idle channels held pulled in, in pair
    // mode at the set point of the seed. An idle channel pulls in eight REFPBs after each round
    // boundary, and each write starts two cycles later after the first of them than the last, so
    // that some land while the next REFPB is already chosen. Such a REFPB still goes out within a
    // few cycles and ends at or above the old limit, where pdc_refresh_chk judges it, and no REFPB
    // may follow it below the new limit. The cycle in which the write lands cannot be seen at the
    // ports, so a pass counts as a hit when a REFPB below the new limit goes out during the write
    // or just after it. The last write is kept, and the debt must settle at the new limit.
    task test_ref_pullin_lower();
      localparam int PULLIN_OLD = 40;
      localparam int PULLIN_NEW = 8;
      localparam int WINDOW = 40;
      int target = (seed - 1) % 3;
      int passes = 24;
      int hits = 0;
      cfg.ref_pair = 1;
      cfg.ref_postpone = 48;
      cfg.ref_urgent = 40;
      cfg.ref_pullin = PULLIN_OLD;
      cfg.ref_seq_debt = 8;
      verify_start_monitor();
      lp_bring_up();
      set_backpressure(100, 0);
      if (target != 0) switch_to(target);
      verify_limits(1, 1);

      for (int pass = 0; pass < passes; pass++) begin
        bit last = pass == passes - 1;
        int refpbs[2];
        int late[2] = '{0, 0};
        int early[2] = '{0, 0};
        int low[2];
        longint written;
        longint end_cycle;
        longint start = dfi[0].cycle;

        // held pulled in, then the first REFPB after the next round boundary
        while (dev[0].owed() > -PULLIN_OLD + 2 && dfi[0].cycle < start + 40 * verify_ref[0].trefipb())
          @(negedge sys.clk);
        pdc_report::check(dev[0].owed() <= -PULLIN_OLD + 2, "verify", "debt not pulled in",
                          $sformatf("pass %0d from cycle %0d: owed %0d", pass, start, dev[0].owed()));
        refpbs[0] = dev[0].op_count[PDC_OP_REFPB];
        start = dfi[0].cycle;
        while (dev[0].op_count[PDC_OP_REFPB] == refpbs[0] &&
               dfi[0].cycle < start + 10 * verify_ref[0].trefipb())
          @(negedge sys.clk);
        pdc_report::check(dev[0].op_count[PDC_OP_REFPB] != refpbs[0], "verify",
                          "no REFPB while pulled in", $sformatf("pass %0d from cycle %0d", pass, start));
        wait_cycles(2 * pass);
        foreach (dev[c]) begin
          low[c] = dev[c].owed();
          refpbs[c] = dev[c].op_count[PDC_OP_REFPB];
        end
        cfg.ref_pullin = PULLIN_NEW;
        fw.write(PDC_REG_REF_CTRL, cfg.word((int'(PDC_REG_REF_CTRL) - 'h20) / 4));
        written = dfi[0].cycle;

        // REFPBs during the write or just after it, then none below the new limit
        end_cycle = written + (last ? 40 : 4) * verify_ref[0].trefipb();
        while (dfi[0].cycle < end_cycle) begin
          @(negedge sys.clk);
          #2;
          foreach (dev[c]) begin
            if (dev[c].owed() < low[c]) low[c] = dev[c].owed();
            if (dev[c].op_count[PDC_OP_REFPB] != refpbs[c]) begin
              refpbs[c] = dev[c].op_count[PDC_OP_REFPB];
              if (dev[c].owed() < -PULLIN_NEW - 1) begin
                if (dfi[c].cycle <= written + WINDOW) early[c]++;
                else late[c]++;
              end
            end
          end
        end
        foreach (dev[c]) begin
          $display("[%0d] %s pass %0d: PULLIN %0d to %0d by cycle %0d, %0d REFPB during the write, %0d after, owed down to %0d",
                   dfi[c].cycle, dev[c].name, pass, PULLIN_OLD, PULLIN_NEW, written, early[c],
                   late[c], low[c]);
          pdc_report::check(late[c] == 0, "verify", "REFPB below the lowered PULLIN",
                            $sformatf("%s pass %0d: %0d REFPBs more than %0d cycles after the write at cycle %0d",
                                      dev[c].name, pass, late[c], WINDOW, written));
          pdc_report::check(low[c] >= -PULLIN_OLD - 1, "verify", "debt below the old PULLIN",
                            $sformatf("%s pass %0d: owed %0d", dev[c].name, pass, low[c]));
          if (early[c] != 0) hits++;
        end
        if (!last) begin
          cfg.ref_pullin = PULLIN_OLD;
          fw.write(PDC_REG_REF_CTRL, cfg.word((int'(PDC_REG_REF_CTRL) - 'h20) / 4));
        end
      end

      // settled at the new limit
      foreach (dev[c]) begin
        dev[c].owed_low = dev[c].owed();
        verify_ref[c].owed_low = verify_ref[c].owed();
      end
      verify_limits(1, 1);
      wait_cycles(40 * verify_ref[0].trefipb());
      foreach (dev[c])
        pdc_report::check(dev[c].owed() >= -PULLIN_NEW - 1 && dev[c].owed() <= -PULLIN_NEW + 8,
                          "verify", "debt not held at the lowered PULLIN",
                          $sformatf("%s: owed %0d", dev[c].name, dev[c].owed()));
      $display("%0d of %0d channel passes had a REFPB during the write", hits, 2 * passes);
      pdc_report::check(hits > 0, "verify", "no REFPB during any of the writes",
                        $sformatf("%0d passes", passes));
      verify_owed_summary();
    endtask

