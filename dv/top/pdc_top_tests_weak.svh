// Tests of reset, refresh, power and maintenance corner cases, included in pdc_top_env

    task run_weak_test(string name, output bit found);
      found = 1;
      case (name)
        "top_weak_apb_ready_reset": test_weak_apb_ready_reset();
        "top_weak_pin_selfrefresh": test_weak_pin_selfrefresh(0, 2);
        "top_weak_pin_init": test_weak_pin_selfrefresh(1, 1);
        "top_weak_pin_switch": test_weak_pin_selfrefresh(2, 2);
        "top_weak_switch_urgent": test_weak_switch_urgent();
        "top_weak_switch_preab": test_weak_switch_preab();
        "top_weak_entry_abort": test_weak_entry_abort();
        "top_weak_txsr_load": test_weak_txsr_load();
        "top_weak_osc_baseline": test_weak_osc_baseline();
        default: found = 0;
      endcase
    endtask

    // one configuration register from cfg
    task weak_write_cfg(logic [11:0] addr);
      fw.write(addr, cfg.word((int'(addr) - 'h20) / 4));
    endtask

    function int weak_power(logic [31:0] status, int ch);
      return int'((status >> (ch ? PDC_STATUS_CH1_POWER_LSB : PDC_STATUS_CH0_POWER_LSB)) & 15);
    endfunction

    // per-bank refreshes sent on a channel in a window, a REFAB counting as one round
    function int weak_refreshes(int ch, longint from, longint to);
      return lp_count_cmds(ch, from, to, PDC_OP_REFPB) +
             cfg.refresh_round() * lp_count_cmds(ch, from, to, PDC_OP_REFAB);
    endfunction

    // The stalled controller would only run into the global watchdog, so we end the test here.
    task weak_abort(string what);
      pdc_report::error("weak", what, $sformatf("cycle %0d", dfi[0].cycle));
      print_state();
      foreach (dev[c]) lp_print_tail(c, 12);
      finish();
    endtask

    // Controller reset
    // rst_n falls while PREADY is already high for an APB access, at several points of that pclk
    // cycle, with traffic on both channels. Every access must end with PSLVERR and no effect,
    // and an AXI request and an APB write wait for the first cycle after the release.
    task test_weak_apb_ready_reset();
      int delays_ps[6] = '{150, 800, 1500, 2200, 2900, 3150};
      int hits = 0;
      apb_watch_on = 1;
      lp_bring_up();
      set_backpressure(90, 10);
      foreach (delays_ps[round]) begin
        bit stop = 0, write = (round % 2 == 0), slverr, window, first_slverr;
        logic [31:0] data;
        longint asserted, accepted_rd, accepted_wr;
        logic [33:0] first_read = 34'h0280_0000 + (34'(round) << 12);
        logic [33:0] first_write = 34'h0290_0000 + (34'(round) << 12);

        fork
          lp_traffic(stop, 3, 4);
          begin
            wait_cycles($urandom_range(600, 300));
            fork
              begin
                if (write) fw.write(PDC_REG_QOS_ADMIT_AGE, 32'd77 + 32'(round));
                else fw.read(PDC_REG_ID, data);
                slverr = fw.last_slverr;
              end
              begin
                @(posedge apb.pready);
                // in steps of 50 ps, which every delay of the list is a multiple of
                repeat (delays_ps[round] / 50) #50;
                window = apb.pready === 1'b1;
                stop = 1;
                sys.rst_n = 0;
                asserted = dfi[0].cycle;
                check_quiet = 1;
              end
            join
          end
        join

        // bookkeeping of the reset, as reset_controller does
        @(negedge sys.clk);
        foreach (master[p]) master[p].reset();
        wait_cycles(2);
        drain_device_logs();
        sb.controller_reset();
        age.clear();
        dev_initialized = 0;
        if (window) hits++;
        $display("round %0d: %s, rst_n fell %0d ps after PREADY rose (PREADY %s then), cycle %0d, response %s",
                 round, write ? "write" : "read", delays_ps[round], window ? "high" : "low", asserted,
                 slverr ? "PSLVERR" : "OKAY");
        pdc_report::check(slverr, "weak", "APB access cut by a controller reset completed without PSLVERR",
                          $sformatf("round %0d delay %0d ps", round, delays_ps[round]));

        // first cycle after the release: AXI requests wait, an APB write starts with it
        master[2].queue(make(0, first_read, 1));
        master[3].queue(make(1, first_write, 1));
        wait_cycles(6);
        fork
          begin
            sys.rst_n = 1;
            reset_release = dfi[0].cycle;
            while ((master[2].rd_out == 0 || master[3].wr_out == 0) && dfi[0].cycle < reset_release + 50)
              @(negedge sys.clk);
          end
          begin
            fw.write(PDC_REG_MAP_CAPACITY, 32'd8192);
            first_slverr = fw.last_slverr;
          end
        join
        accepted_rd = master[2].rd_out ? master[2].rd_id_q[0][0].t_accept : -1;
        accepted_wr = master[3].wr_out ? master[3].b_q[0].t_accept : -1;
        $display("round %0d: released %0d, AR accepted %0d, AW accepted %0d, first APB write %s", round,
                 reset_release, accepted_rd, accepted_wr, first_slverr ? "PSLVERR" : "OKAY");
        pdc_report::check(accepted_rd >= 0 && accepted_rd <= reset_release + 4 && accepted_wr >= 0 &&
                          accepted_wr <= reset_release + 4, "weak",
                          "request not accepted in the first cycle after the reset",
                          $sformatf("release %0d AR %0d AW %0d", reset_release, accepted_rd, accepted_wr));

        // the cut access left nothing behind, the first one did what its response says
        read_after_apb_window(PDC_REG_QOS_ADMIT_AGE, data);
        pdc_report::check(data == 32'd256, "weak", "write cut by a controller reset took effect",
                          $sformatf("QOS_ADMIT_AGE %h", data));
        fw.expect_reg(PDC_REG_MAP_CAPACITY, first_slverr ? 32'd16384 : 32'd8192,
                      "MAP_CAPACITY written in the first cycle after the reset");
        init_firmware();
        fw.write(PDC_REG_INT_ENABLE, LP_INT_ALL);
        wait_idle();
        random_traffic(20);
        wait_idle();
      end
      $display("controller reset with PREADY high: %0d of %0d rounds", hits, $size(delays_ps));
      pdc_report::check(hits >= 4, "weak", "reset did not land while PREADY was high",
                        $sformatf("%0d rounds", hits));
    endtask

    // DRAM reset pulse from self-refresh
    // A list puts both devices in self-refresh and pulses dfi_reset_n, with traffic queued on
    // both channels: a retraining list (round 0), the init list (round 1) and a switch whose
    // MR list pulses the pin (round 2). The pin stays low for a long wait and refresh has
    // fallen behind before, so a controller that kept its debt, or kept counting under the
    // pin, pays it off after the list. One that still takes the channel for self-refresh sends
    // an SRX or lets the device debt run past 8. The init and switch rounds also run alone, so
    // a stall in an earlier round does not hide them.
    task test_weak_pin_selfrefresh(int first, int last);
      int low_cycles = 4000;
      int window = 2500;
      cfg.ref_pullin = 0;
      lp_bring_up();

      // The age bound does not hold inside a firmware list, and these lists run for thousands
      // of cycles with traffic queued, so the cap is raised by their length.
      age.cap = cfg.age_cap + low_cycles + 8000;
      set_backpressure(100, 0);
      for (int round = first; round <= last; round++) begin
        string what = (round == 0) ? "retraining" : (round == 1) ? "init" : "switch";
        int target = (set_point + 1) % 3;
        int zq_wait = (sets[set_point].tzqcal + 1) / 2 + 8;
        int zq_lat = (sets[set_point].tzqlat + 1) / 2 + 4;
        logic [31:0] entries[$];
        logic [31:0] status;
        dev_state_t before_pin[2];
        pdc_burst queued[$];
        longint pin_low, list_end;
        bit stop = 0, seen, pin_seen;

        weak_build_debt(2, what);
        fork
          lp_traffic(stop, 3, 3);
          begin
            wait_cycles(200);
            if (round < 2)
              entries = '{fw.cl_cmd(PDC_OP_PREAB, 0, 0), fw.cl_cmd(PDC_OP_SRE, 0, 0), fw.cl_pin(0),
                          fw.cl_wait(low_cycles), fw.cl_pin(1), fw.cl_wait(40), fw.cl_phy_init(set_point),
                          fw.cl_cmd(PDC_OP_MRW1, 1, 8'h30), fw.cl_cmd(PDC_OP_MRW1, 2, 8'h2d),
                          fw.cl_cmd(PDC_OP_MPC, 0, PDC_MPC_ZQ_START), fw.cl_wait(zq_wait),
                          fw.cl_cmd(PDC_OP_MPC, 0, PDC_MPC_ZQ_LATCH), fw.cl_wait(zq_lat), lp_end()};
            else
              entries = '{fw.cl_pin(0), fw.cl_wait(low_cycles), fw.cl_pin(1), fw.cl_wait(40), lp_end()};
            lp_program_retrain(entries);
            fw.clear_interrupts(status);
            case (round)
              0: fw.write(PDC_REG_CTRL, 32'(1 << PDC_CTRL_RETRAIN_REQ_LSB));
              1: begin
                fw.write(PDC_REG_LIST_INIT, 32'(cfg.list_retrain_start) | (32'(entries.size()) << 8));
                fw.write(PDC_REG_CTRL, 32'h1);
              end
              default: begin
                fw.write(PDC_REG_LIST_SP0 + 12'(4 * target), 32'(cfg.list_retrain_start) |
                                                             (32'(entries.size()) << 8));
                fw.freq_request(target);
              end
            endcase

            // device states just before the pin falls
            pin_seen = 0;
            for (int waited = 0; waited < 5000; waited++) begin
              if (dfi[0].dfi_reset_n === 1'b0) begin
                pin_seen = 1;
                break;
              end
              foreach (dev[c]) before_pin[c] = dev[c].state;
              @(negedge sys.clk);
            end
            pin_low = dfi[0].cycle;
            $display("%s: pin low at %0d with ch 0 %s (debt %0d at SRE) and ch 1 %s (debt %0d at SRE)", what,
                     pin_low, before_pin[0].name(), dev[0].sre_debt, before_pin[1].name(), dev[1].sre_debt);
            pdc_report::check(pin_seen && before_pin[0] == DEV_SR && before_pin[1] == DEV_SR, "weak",
                              {what, ": pin pulse not taken from self-refresh"}, "");

            // requests that wait under the pin and go first after the list
            for (int n = 0; n < 4; n++) begin
              logic [33:0] addr = lp_address(n % 2, 4 * n, 60 + round, 2 * n);
              pdc_burst r = make(0, addr, 1);
              master[0].queue(make(1, addr, 1));
              master[0].queue(r);
              queued.push_back(r);
            end

            // the end of the list that raised the pin
            if (round < 2) begin
              lp_wait_int(round ? PDC_INT_STATUS_LIST_DONE_LSB : PDC_INT_STATUS_RETRAIN_DONE_LSB, low_cycles + 8000,
                          {what, ": list with the pin pulse done"}, seen);
              if (!seen) begin
                fw.read(PDC_REG_LIST_STATUS, status);
                weak_abort($sformatf("%s: list with the pin pulse did not end, LIST_STATUS %h, pin %b, ch 0 %s, ch 1 %s",
                                     what, status, dfi[0].dfi_reset_n, dev[0].state.name(), dev[1].state.name()));
              end
              list_end = dfi[0].cycle;
              foreach (dev[c]) dev[c].set_initialized();
            end else begin
              // the MR list ends just before the PHY handshake starts
              while (dfi[0].cycle < pin_low + low_cycles + 4000 &&
                     !(dfi[0].dfi_reset_n === 1'b1 && dfi[0].dfi_init_start === 1'b1))
                @(negedge sys.clk);
              list_end = dfi[0].cycle;
              foreach (dev[c]) dev[c].set_initialized();
              for (int polls = 0; polls < 400; polls++) begin
                lp_status(status);
                if (!status[PDC_STATUS_FREQ_BUSY_LSB]) break;
              end
              if (status[PDC_STATUS_FREQ_BUSY_LSB]) weak_abort({what, ": switch with a reset pulse stalled"});
              pdc_report::check(status[PDC_STATUS_CUR_SETPOINT_MSB:PDC_STATUS_CUR_SETPOINT_LSB] == target, "weak",
                                {what, ": set point after the switch"}, $sformatf("STATUS %h", status));
              set_point = target;
            end
            lp_status(status);
            $display("%s: list done at %0d, STATUS %h", what, list_end, status);
            pdc_report::check(weak_power(status, 0) == 0 && weak_power(status, 1) == 0, "weak",
                              {what, ": channel still in a power state after the pin pulse"},
                              $sformatf("STATUS %h", status));
            lp_int_status(status);
            pdc_report::check(!status[PDC_INT_STATUS_LIST_ERR_LSB], "weak", {what, ": LIST_ERR for a list that raised the pin"},
                              $sformatf("INT_STATUS %h", status));

            // refresh from zero at the list end
            wait_cycles(window);
            foreach (dev[c]) begin
              int sent = weak_refreshes(c, list_end, list_end + window);
              int allowed = (2 * (window + 40)) / sets[set_point].trefipb + cfg.refresh_round();
              $display("%s ch %0d: %0d per-bank refreshes in %0d cycles after the list, at most %0d, device debt %0d..%0d",
                       what, c, sent, window, allowed, dev[c].debt_min, dev[c].debt_max);
              pdc_report::check(sent <= allowed, "weak", {what, ": refresh debt carried over the reset pin"},
                                $sformatf("ch %0d %0d refreshes, at most %0d", c, sent, allowed));
              pdc_report::check(dev[c].debt_min >= -2, "weak", {what, ": refresh paid ahead after the reset pin"},
                                $sformatf("ch %0d device debt %0d", c, dev[c].debt_min));
              pdc_report::check(lp_count_cmds(c, pin_low, dfi[0].cycle, PDC_OP_SRX) == 0, "weak",
                                {what, ": SRX to a device reset in self-refresh"}, $sformatf("ch %0d", c));
            end
            foreach (queued[i])
              if (queued[i].t_done < 0) begin
                lp_status(status);
                weak_abort($sformatf("%s: traffic did not resume after the list that raised the pin, STATUS %h",
                                     what, status));
              end
            foreach (queued[i])
              pdc_report::check(queued[i].t_done > list_end - 40, "weak", {what, ": read served before the list ended"},
                                queued[i].sprint());

            // long enough for a device debt that nobody pays to pass 8
            wait_cycles(int'(9 * dev[0].refresh_interval() / 2));
            stop = 1;
          end
        join
        fw.program_config();
        wait_idle();
      end
      age.cap = cfg.age_cap;
    endtask

    // Row hits on every bank of both channels until the device debt of both reaches a level.
    task weak_build_debt(int level, string what);
      bit stop = 0;
      fork
        lp_row_hits(stop);
        begin
          longint start = dfi[0].cycle;
          while (dfi[0].cycle < start + 60000 && (dev[0].worst_debt() < level || dev[1].worst_debt() < level))
            @(negedge sys.clk);
          $display("%s: device debt %0d and %0d after %0d cycles of row hits", what, dev[0].worst_debt(),
                   dev[1].worst_debt(), dfi[0].cycle - start);
          pdc_report::check(dev[0].worst_debt() >= level && dev[1].worst_debt() >= level, "weak",
                            {what, ": refresh not postponed under row hits"},
                            $sformatf("debt %0d %0d, level %0d", dev[0].worst_debt(), dev[1].worst_debt(), level));
          stop = 1;
        end
      join
    endtask

    int weak_row = 40;
    longint weak_request;

    // A switch requested with the debt built up, writes to channel 0 queued behind it. Checks
    // that it ends, the device debt it starts with, and the queued writes.
    task weak_postponed_switch(int target, string what, bit report);
      pdc_burst writes[$];
      longint first_cmd, first_column, request, switch_end;
      int prior[2];
      int refresh_before[2];
      int limit_rounds = (cfg.ref_postpone - cfg.ref_seq_debt + cfg.refresh_round() - 1) / cfg.refresh_round() + 1;

      foreach (dev[c]) begin
        prior[c] = dev[c].switches.size();
        refresh_before[c] = weak_refreshes(c, 0, dfi[0].cycle);
      end
      request = dfi[0].cycle;
      weak_request = request;
      fw.freq_request(target);
      for (int n = 0; n < 6; n++)
        foreach (master[p]) begin
          pdc_burst b = make(1, lp_address(0, (p * 4 + n) % 16, weak_row + n, 2 * p), 1);
          writes.push_back(b);
          master[p].queue(b);
        end
      weak_row += 8;
      lp_switch_wait(target, what, request, prior, first_cmd, first_column, 20000, report);
      if (first_cmd >= 999999) weak_abort({what, ": switch stalled"});
      switch_end = dev[0].switches[$].end_cycle;
      $display("PERF %s_to_%0d_first_column %0d", what, target, first_column);

      foreach (dev[c]) begin
        int refreshes = weak_refreshes(c, request, dev[c].switches[$].start_cycle);
        $display("%s ch %0d: %0d per-bank refreshes and %0d PREAB between the request and the handshake, debt %0d at the switch, allowed %0d",
                 what, c, refreshes, lp_count_cmds(c, request, dev[c].switches[$].start_cycle, PDC_OP_PREAB),
                 dev[c].switches[$].debt_in, limit_rounds);
        pdc_report::check(dev[c].switches[$].debt_in <= limit_rounds, "weak",
                          {what, ": refresh debt above POSTPONE less SEQ_DEBT at the switch"},
                          $sformatf("ch %0d debt %0d rounds, allowed %0d", c, dev[c].switches[$].debt_in,
                                    limit_rounds));
      end

      // queued writes reach the device once, after the switch
      wait_idle(60000);
      for (int waited = 0; waited < 20000 && !lp_written(writes); waited++) @(negedge sys.clk);
      foreach (writes[w]) begin
        logic [28:0] granules[$];
        writes[w].granules(granules);
        foreach (granules[g]) begin
          dev_addr_t d = map.locate({granules[g], 5'b0});
          bit [27:0] k = pdc_dev_model::key(d.bank, d.row, d.col);
          pdc_report::check(dev[0].write_count.exists(k) && dev[0].write_count[k] == 1, "weak",
                            {what, ": queued write not written exactly once"},
                            $sformatf("bank %0d row %h col %0d", d.bank, d.row, d.col));
          pdc_report::check(dev[0].written_at.exists(k) && dev[0].written_at[k] > switch_end, "weak",
                            {what, ": queued write reached the device before the switch ended"},
                            $sformatf("bank %0d row %h col %0d", d.bank, d.row, d.col));
        end
      end
    endtask

    // REF_CTRL2.URGENT above POSTPONE less SEQ_DEBT
    // Each case starts from a legal setting and makes its case with the last write, to
    // REF_CTRL2 or to REF_CTRL. Either that write is refused (the old value stays and
    // INT_STATUS.CFG_ERR is set) or a switch requested with the debt inside the gap completes.
    // A switch is requested in both outcomes.
    localparam int WEAK_INT_CFG_ERR = 13;

    task weak_urgent_case(string name, bit pb_en, int postpone, int urgent, int seq_debt, bit ctrl_last,
                          int target);
      logic [11:0] last = ctrl_last ? PDC_REG_REF_CTRL : PDC_REG_REF_CTRL2;
      logic [31:0] data, status;
      logic [1:0] overflow;
      bit held_pb_en;
      int held_postpone, held_urgent, held_seq_debt, limit, level;
      bit refused;

      // A legal start with pull-in, and idle banks, so the debt of the last case is paid off
      // before a lower POSTPONE goes in.
      cfg.ref_pb_en = 1;
      cfg.ref_urgent = 48;
      cfg.ref_seq_debt = 8;
      weak_write_cfg(PDC_REG_REF_CTRL2);
      cfg.ref_postpone = 96;
      cfg.ref_pullin = 8;
      weak_write_cfg(PDC_REG_REF_CTRL);
      wait_idle();
      for (int waited = 0; waited < 200 && (dev[0].worst_debt() > 0 || dev[1].worst_debt() > 0); waited++)
        wait_cycles(100);
      wait_cycles(int'(dev[0].refresh_interval() / 2));
      cfg.ref_pullin = 0;
      weak_write_cfg(PDC_REG_REF_CTRL);
      if (ctrl_last) begin
        cfg.ref_urgent = urgent;
        cfg.ref_seq_debt = seq_debt;
        weak_write_cfg(PDC_REG_REF_CTRL2);
      end else begin
        cfg.ref_pb_en = pb_en;
        cfg.ref_postpone = postpone;
        weak_write_cfg(PDC_REG_REF_CTRL);
      end
      fw.check_config();
      lp_clear_int(WEAK_INT_CFG_ERR);

      // the write that makes the case
      held_pb_en = cfg.ref_pb_en;
      held_postpone = cfg.ref_postpone;
      held_urgent = cfg.ref_urgent;
      held_seq_debt = cfg.ref_seq_debt;
      cfg.ref_pb_en = pb_en;
      cfg.ref_postpone = postpone;
      cfg.ref_urgent = urgent;
      cfg.ref_seq_debt = seq_debt;
      weak_write_cfg(last);
      fw.read(last, data);
      lp_int_status(status);
      refused = data != cfg.word((int'(last) - 'h20) / 4);
      $display("%s: PB_EN %0d POSTPONE %0d PULLIN %0d URGENT %0d SEQ_DEBT %0d, %s written last: %s, reads %h, INT_STATUS %h",
               name, pb_en, postpone, cfg.ref_pullin, urgent, seq_debt, ctrl_last ? "REF_CTRL" : "REF_CTRL2",
               refused ? "refused" : "taken", data, status);
      if (refused) begin
        cfg.ref_pb_en = held_pb_en;
        cfg.ref_postpone = held_postpone;
        cfg.ref_urgent = held_urgent;
        cfg.ref_seq_debt = held_seq_debt;
        pdc_report::check(data == cfg.word((int'(last) - 'h20) / 4) && status[WEAK_INT_CFG_ERR], "weak",
                          {name, ": refused write without CFG_ERR or with a changed value"},
                          $sformatf("reads %h, INT_STATUS %h", data, status));
        lp_clear_int(WEAK_INT_CFG_ERR);
      end else begin
        pdc_report::check(!status[WEAK_INT_CFG_ERR], "weak", {name, ": CFG_ERR for a write that was taken"},
                          $sformatf("INT_STATUS %h", status));
      end
      fw.check_config();

      // debt inside the gap of the setting in force when the request arrives
      limit = cfg.ref_postpone - cfg.ref_seq_debt;
      level = limit / cfg.refresh_round() + 1;
      if (level > cfg.ref_urgent / cfg.refresh_round()) level = cfg.ref_urgent / cfg.refresh_round();
      if (level < 1) level = 1;
      weak_build_debt(level, name);
      begin
        bit stop = 0;
        fork
          lp_row_hits(stop);
          begin
            wait_cycles(3 * sets[set_point].trefipb / 4);
            stop = 1;
          end
        join
      end
      $display("%s: device debt %0d and %0d at the request, gap above %0d per-bank refreshes", name,
               dev[0].worst_debt(), dev[1].worst_debt(), limit);
      weak_postponed_switch(target, name, 0);
      lp_settle();

      // overflow of the round
      // With PB_EN set a URGENT above POSTPONE is taken, and below URGENT refresh is only
      // opportunistic, so under traffic the debt may pass POSTPONE and REF_OVERFLOW is then
      // correct. Such a round pays its debt off while idle and clears the flag, so that the
      // end of the test still checks the others.
      lp_int_status(status);
      overflow = status[PDC_INT_STATUS_REF_OVERFLOW_MSB:PDC_INT_STATUS_REF_OVERFLOW_LSB];
      if (cfg.ref_urgent <= cfg.ref_postpone) begin
        pdc_report::check(overflow == 0, "weak", {name, ": REF_OVERFLOW with URGENT at or below POSTPONE"},
                          $sformatf("INT_STATUS %h", status));
      end else begin
        $display("%s: URGENT %0d above POSTPONE %0d in force, REF_OVERFLOW %b allowed", name, cfg.ref_urgent,
                 cfg.ref_postpone, overflow);
        wait_idle();
        for (int waited = 0; waited < 200 && (dev[0].worst_debt() > 0 || dev[1].worst_debt() > 0); waited++)
          wait_cycles(100);
        pdc_report::check(dev[0].worst_debt() <= 0 && dev[1].worst_debt() <= 0, "weak",
                          {name, ": refresh debt not paid off with idle banks after REF_OVERFLOW"},
                          $sformatf("device debt %0d %0d, cycle %0d", dev[0].worst_debt(), dev[1].worst_debt(),
                                    dfi[0].cycle));
        fw.write(PDC_REG_INT_STATUS, 32'(overflow) << PDC_INT_STATUS_REF_OVERFLOW_LSB);
      end
    endtask

    task test_weak_switch_urgent();
      cfg.ref_pullin = 0;
      cfg.ref_ab_thresh = 200;
      cfg.wr_hi = 16;
      cfg.wr_lo = 4;
      lp_bring_up();
      set_backpressure(100, 0);
      weak_urgent_case("urgent_perbank", 1, 64, 56, 24, 0, 1);
      weak_urgent_case("urgent_allbank_ctrl2", 0, 96, 88, 16, 0, 2);
      weak_urgent_case("urgent_allbank_ctrl", 0, 96, 88, 16, 1, 0);
      weak_urgent_case("seq_above_postpone", 1, 32, 16, 40, 0, 1);
      cfg.ref_urgent = 48;
      cfg.ref_seq_debt = 8;
      weak_write_cfg(PDC_REG_REF_CTRL2);
      cfg.ref_pb_en = 1;
      cfg.ref_postpone = 64;
      weak_write_cfg(PDC_REG_REF_CTRL);
      fw.check_config();
    endtask

    // Switch PREAB under the closed and adaptive page policies
    // Refresh falls behind under row hits with the open policy until the debt is above
    // POSTPONE less SEQ_DEBT, which URGENT 92 allows. The policy changes, traffic runs on under
    // it for a while, and the switch is requested with column commands carrying auto-precharge
    // in flight, so its PREAB and the refreshes after it meet them.
    task test_weak_switch_preab();
      int policies[4] = '{1, 1, 2, 2};
      int targets[4] = '{1, 2, 0, 1};
      cfg.ref_pullin = 0;
      cfg.ref_postpone = 96;
      cfg.ref_urgent = 92;
      cfg.ref_seq_debt = 16;
      cfg.ref_ab_thresh = 200;
      cfg.wr_hi = 16;
      cfg.wr_lo = 4;
      cfg.adapt_min = 0;
      cfg.adapt_max = 64;
      cfg.adapt_step = 4;
      lp_bring_up();
      set_backpressure(100, 0);
      foreach (targets[i]) begin
        string what = (policies[i] == 1) ? "preab_closed" : "preab_adaptive";
        int level = (cfg.ref_postpone - cfg.ref_seq_debt) / cfg.refresh_round() + 1;
        int debt[2];
        bit stop = 0;
        cfg.page_policy = 0;
        weak_write_cfg(PDC_REG_SCHED_PAGE);
        weak_build_debt(level, what);
        // Under the new policy the debt is held until it is above the gap again, which a
        // device debt of level per bank guarantees.
        fork
          lp_row_hits(stop);
          begin
            longint start;
            cfg.page_policy = policies[i];
            weak_write_cfg(PDC_REG_SCHED_PAGE);
            wait_cycles(120);
            start = dfi[0].cycle;
            while (dfi[0].cycle < start + 8000 && (dev[0].worst_debt() < level || dev[1].worst_debt() < level))
              @(negedge sys.clk);
            stop = 1;
          end
        join
        foreach (dev[c]) debt[c] = dev[c].worst_debt();
        $display("%s: device debt %0d and %0d at the request, %0d per bank is above the gap", what, debt[0], debt[1],
                 level);
        weak_postponed_switch(targets[i], what, 1);
        foreach (dev[c])
          if (debt[c] >= level)
            pdc_report::check(weak_refreshes(c, weak_request, dev[c].switches[$].start_cycle) > 0,
                              "weak", {what, ": switch sent no refresh to pay the debt down"}, $sformatf("ch %0d", c));
          else
            $display("%s ch %0d: debt not above the gap at the request, refresh before the switch not checked",
                     what, c);
        lp_settle();
      end
    endtask

    // Power-entry abort
    // One channel goes idle into power-down or self-refresh while the other carries traffic.
    // A single read to the sleeper is presented at a sweep of offsets around the entry's PREAB,
    // so it lands before the PREAB, between PREAB and PDE or SRE, and after the entry.
    task test_weak_entry_abort();
      string names[2] = '{"powerdown", "selfrefresh"};
      int entries[2] = '{PDC_OP_PDE, PDC_OP_SRE};
      int exits[2] = '{PDC_OP_PDX, PDC_OP_SRX};
      pdc_timing tm = sets[0];
      lp_bring_up();
      set_backpressure(100, 0);
      for (int s = 0; s < 2; s++) begin
        int sleeper = s;
        int idle = s ? 160 : 60;
        int aborted = 0, completed = 0, early = 0;
        int delta, reach;
        longint base_latency, bound;
        bit stop = 0;
        cfg.pd_idle = s ? 0 : idle;
        cfg.sr_idle = s ? idle : 0;
        fw.program_config();
        fork
          lp_traffic(stop, sleeper ? 1 : 2, 3, 1, 3);
          begin
            pdc_burst b;
            longint entry_cmd, preab;

            // awake latency from reads after the first one woke the channel, then where the
            // entry starts after the last read
            weak_probe(sleeper, 0, b);
            base_latency = 1 << 20;
            reach = 1 << 20;
            for (int n = 1; n <= 3; n++) begin
              weak_probe(sleeper, n, b);
              if (b.t_done - b.t_accept < base_latency) base_latency = b.t_done - b.t_accept;
              if (weak_reach(sleeper, b.t_accept) < reach) reach = weak_reach(sleeper, b.t_accept);
            end
            while (dfi[0].cycle < b.t_done + idle + 400 &&
                   lp_first_cmd(sleeper, b.t_done, 0, entries[s]) < 0)
              @(negedge sys.clk);
            entry_cmd = lp_first_cmd(sleeper, b.t_done, 0, entries[s]);
            preab = lp_first_cmd(sleeper, b.t_done, 0, PDC_OP_PREAB);
            delta = int'(preab - b.t_done);
            $display("%s: awake read latency %0d, first command %0d cycles after AR, PREAB %0d and %s %0d cycles after the last read",
                     names[s], base_latency, reach, delta, pdc_dev_model::op_name(entries[s]),
                     entry_cmd - b.t_done);
            pdc_report::check(entry_cmd >= 0 && preab >= 0 && preab <= entry_cmd, "weak",
                              {names[s], ": no entry after the idle time"}, "");
            bound = base_latency + 16 + (s ? (tm.trpab + 1) / 2 + (tm.trfcab + 1) / 2 + (tm.tsr + 1) / 2 +
                                             (tm.txsr + 1) / 2
                                           : (tm.trpab + 1) / 2 + (tm.tcke + 1) / 2 + (tm.txp + 1) / 2);

            for (int offset = -12; offset <= 24; offset++) begin
              pdc_burst first, probe;
              longint pre, entered, exited, column;
              weak_probe(sleeper, 1, first);
              while (dfi[0].cycle < first.t_done + delta + offset) @(negedge sys.clk);
              probe = make(offset % 3 == 0, lp_address(sleeper, (offset + 12) % 16, 30 + offset + 12, 6), 0);
              probe.qos = 0;
              probe.lock = 0;
              master[0].queue(probe);
              wait_port(0);
              for (int waited = 0; waited < 2000 && lp_first_cmd(sleeper, probe.t_accept, 1) < 0; waited++)
                @(negedge sys.clk);
              pre = lp_first_cmd(sleeper, first.t_done, 0, PDC_OP_PREAB);
              entered = lp_first_cmd(sleeper, first.t_done, 0, entries[s]);
              column = lp_first_cmd(sleeper, probe.t_accept, 1);
              if (entered >= 0 && entered > column) entered = -1;
              exited = (entered >= 0) ? lp_first_cmd(sleeper, entered, 0, exits[s]) : -1;
              if (pre >= 0 && pre > column) pre = -1;
              if (entered >= 0) completed++;
              else if (pre >= 0) aborted++;
              else early++;
              if (trace || entered < 0 && pre >= 0)
                $display("%s offset %0d: accept %0d, PREAB %0d, entry %0d, exit %0d, column %0d, done %0d", names[s],
                         offset, probe.t_accept, pre, entered, exited, column, probe.t_done);

              // An entry that went out ends at once. The margin covers the way from AXI to the
              // channel's admission, which the awake read showed, and a few cycles of command
              // pipeline.
              if (entered >= 0) begin
                int margin = (reach + 4 > 16) ? reach + 4 : 16;
                longint earliest = entered + (s ? (tm.tsr + 1) / 2 : (tm.tcke + 1) / 2);
                if (probe.t_accept > earliest) earliest = probe.t_accept;
                pdc_report::check(entered <= probe.t_accept + margin, "weak",
                                  {names[s], ": entry command sent after a request had arrived"},
                                  $sformatf("offset %0d accept %0d entry %0d margin %0d", offset, probe.t_accept,
                                            entered, margin));
                if (entered > probe.t_accept + margin) weak_print_window(sleeper, first.t_done, column);
                pdc_report::check(exited >= 0 && exited <= earliest + 24, "weak",
                                  {names[s], ": exit not as soon as the spacing allows"},
                                  $sformatf("offset %0d entry %0d exit %0d accept %0d", offset, entered, exited,
                                            probe.t_accept));
              end
              pdc_report::check(probe.t_done - probe.t_accept <= bound, "weak",
                                {names[s], ": access latency around the entry"},
                                $sformatf("offset %0d: %0d cycles, bound %0d", offset, probe.t_done - probe.t_accept,
                                          bound));
            end
            $display("%s: %0d aborted entries, %0d completed, %0d requests before the entry", names[s], aborted,
                     completed, early);
            pdc_report::check(aborted > 0 && completed > 0, "weak", {names[s], ": sweep missed the entry window"},
                              $sformatf("%0d aborted, %0d completed", aborted, completed));
            stop = 1;
          end
        join
        cfg.pd_idle = 0;
        cfg.sr_idle = 0;
        fw.program_config();
        wait_idle(50000);
      end
    endtask

    function void weak_print_window(int ch, longint from, longint to);
      foreach (lp_cmds[ch][i])
        if (lp_cmds[ch][i].cycle >= from && lp_cmds[ch][i].cycle <= to)
          $display("  ch %0d %0d %s b%0d arg %h", ch, lp_cmds[ch][i].cycle, pdc_dev_model::op_name(lp_cmds[ch][i].op),
                   lp_cmds[ch][i].bank, lp_cmds[ch][i].arg);
    endfunction

    // cycles from an AR to the first ACT or column command of an awake channel
    function int weak_reach(int ch, longint accept);
      longint act = lp_first_cmd(ch, accept, 0, PDC_OP_ACT1);
      longint column = lp_first_cmd(ch, accept, 1);
      if (act < 0 || column >= 0 && column < act) act = column;
      return (act < 0) ? 1 << 20 : int'(act - accept);
    endfunction

    // one 32-byte read from port 0 to a channel, waited for
    task weak_probe(int ch, int n, output pdc_burst b);
      b = make(0, lp_address(ch, n % 16, 12 + n, 3), 0);
      b.qos = 0;
      b.lock = 0;
      master[0].queue(b);
      wait_port(0);
    endtask

    // TIMING_LOAD within TXSR of a power exit
    // The model check is tried first on a spare device model, then the load is made to land
    // right after the SRX of a switch, and right after the SRX of a short retraining list that
    // woke both channels from self-refresh. Traffic is queued as soon as the load is seen.
    task test_weak_txsr_load();
      pdc_timing longer;
      int hit = 0;
      weak_model_txsr_check();
      lp_bring_up();
      set_backpressure(100, 0);
      for (int round = 0; round < 4; round++) begin
        logic [31:0] status, data;
        longint landed, srx, pending_seen, cleared;
        bit by_switch = (round % 2 == 0);
        int target = by_switch ? (set_point + 1) % 3 : set_point;
        int bank = by_switch ? 3 - set_point - target : (set_point + 1) % 3;
        logic [31:0] load = 32'(1 << PDC_CTRL_TIMING_LOAD_LSB) | 32'(bank << PDC_CTRL_LOAD_SEL_LSB);
        bit seen;

        // a spare bank holds the set that the next SRX runs under, with a longer TXSR
        longer = sets[target].copy();
        longer.txsr = 3 * sets[target].txsr;
        for (int i = 0; i < PDC_TIMING_WORDS; i++)
          fw.write(PDC_REG_TBANK0 + 12'(PDC_TIMING_STRIDE * bank + 4 * i), longer.word(i));
        random_traffic(10);
        wait_idle();

        // The load waits for idle channels, so it lands right after the switch lets go, or
        // after the short list that woke both channels ends.
        if (by_switch) begin
          int prior = dev[0].switches.size();
          fw.freq_request(target);
          while (dev[0].switches.size() == prior || dev[0].switches[$].end_cycle < 0) @(negedge sys.clk);
          fw.write(PDC_REG_CTRL, load);
          set_point = target;
        end else begin
          lp_program_retrain('{fw.cl_wait((sets[set_point].txsr + 3) / 4), lp_end()});
          fw.write(PDC_REG_CTRL, 32'(1 << PDC_CTRL_SR_REQ_LSB));
          for (int c = 0; c < 2; c++) lp_wait_power(c, 2, 20000, "self-refresh before the retraining", seen);
          fw.write(PDC_REG_CTRL, 32'(1 << PDC_CTRL_RETRAIN_REQ_LSB));
          fw.write(PDC_REG_CTRL, load);
        end
        // The model takes the set only once a read shows it, so the load is also placed
        // between the last poll that saw it pending and the end of the first that did not.
        pending_seen = -1;
        cleared = -1;
        for (int polls = 0; polls < 4000; polls++) begin
          longint asked = dfi[0].cycle;
          lp_status(status);
          if (status[PDC_STATUS_LOAD_PENDING_LSB]) pending_seen = asked;
          else if (cleared < 0) cleared = dfi[0].cycle;
          if (!status[PDC_STATUS_LOAD_PENDING_LSB] && !status[PDC_STATUS_FREQ_BUSY_LSB] &&
              !status[PDC_STATUS_LIST_BUSY_LSB])
            break;
        end
        fw.read(PDC_REG_TACTIVE + 12'(4 * 8), data);
        landed = dfi[0].cycle;
        if (data[15:0] == longer.txsr) foreach (dev[c]) dev[c].load_timing(longer);
        foreach (master[p])
          for (int n = 0; n < 3; n++) master[p].queue(make(n == 1, channel_address((p + n) % 2), 1));
        srx = dev[0].last_srx >> 1;
        $display("round %0d: load from bank %0d seen at %0d, TXSR in force %0d (longer %0d, set point %0d), last SRX at %0d",
                 round, bank, landed, data[15:0], longer.txsr, target, srx);
        pdc_report::check(data[15:0] == longer.txsr, "weak", "TIMING_LOAD did not put its set in force",
                          $sformatf("TXSR %0d", data[15:0]));
        if (2 * (landed - srx) < longer.txsr) hit++;
        wait_idle();
        foreach (dev[c]) begin
          longint first = lp_first_cmd(c, srx + 1);
          longint hold_end = srx + (longer.txsr + 1) / 2;
          int early = (cleared >= 0) ? lp_count_all(c, cleared, hold_end - 1) : 0;
          $display("round %0d ch %0d: first command %0d cycles after the SRX, TXSR %0d nCK in force, load between %0d and %0d",
                   round, c, first - srx, longer.txsr, pending_seen, cleared);
          pdc_report::check(early == 0, "weak", "command within TXSR of the loaded set after the load had landed",
                            $sformatf("ch %0d SRX %0d load by %0d, %0d commands before %0d", c, srx, cleared, early,
                                      hold_end));
        end

        // the plain bank and set back
        for (int i = 0; i < PDC_TIMING_WORDS; i++)
          fw.write(PDC_REG_TBANK0 + 12'(PDC_TIMING_STRIDE * bank + 4 * i), sets[bank].word(i));
        fw.write(PDC_REG_CTRL, 32'(1 << PDC_CTRL_TIMING_LOAD_LSB) | 32'(set_point << PDC_CTRL_LOAD_SEL_LSB));
        fw.wait_status(PDC_STATUS_LOAD_PENDING_LSB, 1, 0, "LOAD_PENDING low");
        foreach (dev[c]) dev[c].load_timing(null);
        fw.read(PDC_REG_TACTIVE + 12'(4 * 8), data);
        pdc_report::check(data[15:0] == sets[set_point].txsr, "weak", "plain set not back in force",
                          $sformatf("TXSR %0d", data[15:0]));
        random_traffic(10);
        wait_idle();
      end
      pdc_report::check(hit >= 2, "weak", "no TIMING_LOAD landed within TXSR of an SRX", $sformatf("%0d rounds", hit));
    endtask

    // A spare device model must flag a command inside the TXSR of a loaded set.
    function void weak_model_txsr_check();
      pdc_dev_model probe = new("txsr_probe", dfi[0], seed);
      pdc_timing longer = sets[0].copy();
      int errors_before = pdc_report::errors;
      int fired_before = pdc_report::fired("TXSR");
      int print_limit = pdc_report::max_print;
      int flagged, clean;
      longint k = 1000;
      probe.configure(sets, cfg);
      longer.txsr = 3 * sets[0].txsr;
      pdc_report::max_print = -1;
      probe.command(k, PDC_OP_SRE, 0, 0, 0, 0);
      k += sets[0].tsr;
      probe.command(k, PDC_OP_SRX, 0, 0, 0, 0);
      probe.load_timing(longer);
      probe.command(k + sets[0].txsr + 2, PDC_OP_PREAB, 0, 0, 0, 0);
      flagged = pdc_report::fired("TXSR") - fired_before;
      probe.command(k + longer.txsr + 2, PDC_OP_PREAB, 0, 0, 0, 0);
      clean = pdc_report::fired("TXSR") - fired_before - flagged;
      pdc_report::max_print = print_limit;
      pdc_report::errors = errors_before;
      if (fired_before == 0) pdc_report::by_rule.delete("TXSR");
      else pdc_report::by_rule["TXSR"] = fired_before;
      $display("device model: a command %0d nCK after SRX is flagged %0d times, one after %0d nCK %0d times",
               sets[0].txsr + 2, flagged, longer.txsr + 2, clean);
      pdc_report::check(flagged == 1 && clean == 0, "weak", "device model misses TXSR of a loaded set",
                        $sformatf("%0d and %0d", flagged, clean));
    endfunction

    // Oscillator drift baseline
    // The test hands the device a value per oscillator run, set when the run starts. Channel 0
    // drifts by 40 a run against THRESH 100, so it passes the threshold only against the
    // baseline. Channel 1 swings by 180 between runs while staying within 90 of its baseline.
    // A training restarts both sequences far from the old values, so a run that started
    // before the list ended reads a value that is flagged if it is used as the baseline or
    // compared with it.
    int weak_osc_index[2];
    int weak_osc_epoch[2];
    int weak_osc_first[2];

    function logic [15:0] weak_osc_value(int ch, int n);
      int base = ch ? 'h0900 : 'h0800;
      if (weak_osc_epoch[ch] == 0) begin
        if (ch == 0) return 16'(base + 40 * n);
        return 16'(base + ((n == 0) ? 0 : (n % 2) ? 90 : -90));
      end
      base += weak_osc_epoch[ch] * (ch ? -600 : 1000);
      if (ch == 0) return 16'(base + 30 * ((n > 3) ? 3 : n));
      return 16'(base + ((n == 0) ? 0 : (n % 2) ? 90 : -90));
    endfunction

    // weak_osc_index counts the readouts completed since the last training
    task weak_osc_feed(ref bit stop);
      int readouts[2], trainings[2], starts[2];
      foreach (dev[c]) begin
        readouts[c] = (dev[c].mrr_count[PDC_MR_OSC_MSB] < dev[c].mrr_count[PDC_MR_OSC_LSB]) ?
                      dev[c].mrr_count[PDC_MR_OSC_MSB] : dev[c].mrr_count[PDC_MR_OSC_LSB];
        trainings[c] = phy[c].ctrlupd_count;
        starts[c] = dev[c].osc_start_count;
      end
      while (!stop) begin
        @(negedge sys.clk);
        foreach (dev[c]) begin
          int done = (dev[c].mrr_count[PDC_MR_OSC_MSB] < dev[c].mrr_count[PDC_MR_OSC_LSB]) ?
                     dev[c].mrr_count[PDC_MR_OSC_MSB] : dev[c].mrr_count[PDC_MR_OSC_LSB];
          if (phy[c].ctrlupd_count != trainings[c]) begin
            trainings[c] = phy[c].ctrlupd_count;
            readouts[c] = done;
            weak_osc_index[c] = 0;
            weak_osc_epoch[c]++;
            weak_osc_first[c] = dev[c].osc_start_count;
          end
          if (dev[c].osc_start_count != starts[c]) begin
            starts[c] = dev[c].osc_start_count;
            dev[c].osc_count = weak_osc_value(c, starts[c] - 1 - weak_osc_first[c]);
            if (trace) $display("ch %0d oscillator run %0d of epoch %0d at %0d reads %h", c,
                                starts[c] - 1 - weak_osc_first[c], weak_osc_epoch[c], dfi[0].cycle,
                                dev[c].osc_count);
          end
          if (done != readouts[c]) begin
            readouts[c] = done;
            weak_osc_index[c]++;
          end
        end
      end
    endtask

    task test_weak_osc_baseline();
      logic [31:0] status;
      int interval = 1500;
      int trainings;
      bit stop_feed = 0, stop = 0, seen;
      cfg.osc_interval = interval;
      cfg.osc_thresh = 100;
      cfg.retrain_en = 0;
      foreach (dev[c]) begin
        weak_osc_index[c] = 0;
        weak_osc_epoch[c] = 0;
        weak_osc_first[c] = dev[c].osc_start_count;
        dev[c].osc_step = 0;
        dev[c].osc_count = weak_osc_value(c, 0);
      end
      lp_bring_up();
      lp_program_retrain('{lp_train(), lp_end()});
      set_backpressure(100, 0);
      fork
        weak_osc_feed(stop_feed);
        lp_traffic(stop, 3, 3);
        begin
          // no retraining: channel 0 is flagged once it is 120 from its baseline, never before
          trainings = phy[0].ctrlupd_count;
          while (weak_osc_index[0] < 8) begin
            lp_int_status(status);
            if (status[PDC_INT_STATUS_OSC_DRIFT_LSB] && weak_osc_index[0] < 4)
              pdc_report::error("weak", "OSC_DRIFT within the threshold of the baseline",
                                $sformatf("ch 0 after %0d readouts", weak_osc_index[0]));
            if (status[PDC_INT_STATUS_OSC_DRIFT_LSB + 1])
              pdc_report::error("weak", "OSC_DRIFT for readouts within the threshold of the baseline",
                                $sformatf("ch 1 after %0d readouts", weak_osc_index[1]));
            if (status[PDC_INT_STATUS_OSC_DRIFT_LSB + 1]) break;
            wait_cycles(100);
          end
          lp_int_status(status);
          $display("slow drift: INT_STATUS %h after %0d and %0d readouts", status, weak_osc_index[0],
                   weak_osc_index[1]);
          pdc_report::check(status[PDC_INT_STATUS_OSC_DRIFT_LSB], "weak",
                            "no OSC_DRIFT for a drift that passes the threshold against the baseline",
                            $sformatf("INT_STATUS %h", status));
          pdc_report::check(phy[0].ctrlupd_count == trainings && !status[PDC_INT_STATUS_RETRAIN_DONE_LSB], "weak",
                            "retraining with RETRAIN_EN clear", "");
          fw.clear_interrupts(status);

          // with retraining: the next readout of channel 0 retrains, then both start again
          cfg.retrain_en = 1;
          weak_write_cfg(PDC_REG_MAINT_OSC_CTRL);
          lp_wait_int(PDC_INT_STATUS_RETRAIN_DONE_LSB, 3 * interval, "retraining after the drift", seen);
          lp_int_status(status);
          pdc_report::check(status[PDC_INT_STATUS_OSC_DRIFT_LSB] && phy[0].ctrlupd_count == trainings + 1, "weak",
                            "drift retraining", $sformatf("INT_STATUS %h, %0d trainings", status,
                                                          phy[0].ctrlupd_count - trainings));
          fw.clear_interrupts(status);
          trainings = phy[0].ctrlupd_count;
          while (weak_osc_index[0] < 6 || weak_osc_index[1] < 6) wait_cycles(100);
          lp_int_status(status);
          $display("after retraining: INT_STATUS %h after %0d and %0d readouts, %0d more trainings", status,
                   weak_osc_index[0], weak_osc_index[1], phy[0].ctrlupd_count - trainings);
          pdc_report::check(status[PDC_INT_STATUS_OSC_DRIFT_MSB:PDC_INT_STATUS_OSC_DRIFT_LSB] == 0 &&
                            phy[0].ctrlupd_count == trainings, "weak",
                            "drift measured from a baseline before the retraining",
                            $sformatf("INT_STATUS %h", status));
          fw.clear_interrupts(status);

          // a retraining requested as a run of channel 0 starts, so the list can cut that run
          begin
            int started = dev[0].osc_start_count;
            int read = dev[0].mrr_count[PDC_MR_OSC_MSB];
            bit cut;
            while (dev[0].osc_start_count == started) @(negedge sys.clk);
            fw.write(PDC_REG_CTRL, 32'(1 << PDC_CTRL_RETRAIN_REQ_LSB));
            while (phy[0].ctrlupd_count == trainings) @(negedge sys.clk);
            cut = dev[0].mrr_count[PDC_MR_OSC_MSB] == read;
            lp_wait_int(PDC_INT_STATUS_RETRAIN_DONE_LSB, 4000, "requested retraining", seen);
            fw.clear_interrupts(status);
            trainings = phy[0].ctrlupd_count;
            while (weak_osc_index[0] < 6 || weak_osc_index[1] < 6) wait_cycles(100);
            lp_int_status(status);
            $display("retraining during a run (%s): INT_STATUS %h after %0d and %0d readouts, %0d more trainings",
                     cut ? "run cut by the list" : "run ended before the list", status, weak_osc_index[0],
                     weak_osc_index[1], phy[0].ctrlupd_count - trainings);
            pdc_report::check(status[PDC_INT_STATUS_OSC_DRIFT_MSB:PDC_INT_STATUS_OSC_DRIFT_LSB] == 0 &&
                              phy[0].ctrlupd_count == trainings, "weak",
                              "drift measured from a run that started before the retraining ended",
                              $sformatf("INT_STATUS %h", status));
            fw.clear_interrupts(status);
          end
          stop = 1;
          stop_feed = 1;
        end
      join
      cfg.osc_interval = 0;
      weak_write_cfg(PDC_REG_MAINT_OSC);
      wait_idle();
    endtask
