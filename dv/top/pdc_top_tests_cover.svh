// Tests for the low-power phase points and the refresh overflow, included in pdc_top_env

    task run_cover_test(string name, output bit found);
      found = 1;
      case (name)
        "top_cov_ref_overflow_update": test_cov_ref_overflow_update();
        "top_cov_pdx_phase": test_cov_pdx_phase();
        "top_cov_deep_sleep_phase": test_cov_deep_sleep_phase();
        default: found = 0;
      endcase
    endtask

    // power commands of both channels by command clock, 2 * cycle + phase
    longint cover_clock[2][int][$];
    bit cover_monitor_on;

    task cover_start_monitor();
      if (cover_monitor_on) return;
      cover_monitor_on = 1;
      fork
        forever begin
          @(negedge sys.clk);
          for (int c = 0; c < 2; c++) begin
            if (dfi[c].dfi_cmd_valid_ph0 === 1'b1 && dfi[c].dfi_cmd_op_ph0 >= PDC_OP_SRE)
              cover_clock[c][int'(dfi[c].dfi_cmd_op_ph0)].push_back(2 * dfi[c].cycle);
            if (dfi[c].dfi_cmd_valid_ph1 === 1'b1 && dfi[c].dfi_cmd_op_ph1 >= PDC_OP_SRE)
              cover_clock[c][int'(dfi[c].dfi_cmd_op_ph1)].push_back(2 * dfi[c].cycle + 1);
          end
        end
      join_none
    endtask

    function int cover_count(int op, int phase);
      int count = 0;
      for (int c = 0; c < 2; c++)
        if (cover_clock[c].exists(op))
          foreach (cover_clock[c][op][i]) count += (cover_clock[c][op][i] % 2 == phase);
      return count;
    endfunction

    // A PHY update held on both channels stops refresh while the debt keeps growing, and with
    // PHY_TIMEOUT at 0 nothing bounds the hold. POSTPONE is kept low, so the debt passes it
    // while the device model's own debt is still far from its limit of 8 rounds.
    task test_cov_ref_overflow_update();
      logic [31:0] status;
      longint start, seen_at[2];
      int hold = 6000;
      cfg.phy_timeout = 0;
      cfg.ref_postpone = 32;
      cfg.ref_urgent = 24;
      lp_bring_up();
      set_backpressure(100, 0);
      random_traffic(10);
      wait_idle();
      fw.clear_interrupts(status);

      // both channels held
      foreach (phy[c]) begin
        phy[c].hold_next_update(hold);
        phy[c].request_update_now();
      end
      while (phy[0].upd_state != pdc_phy_model::UPD_HOLD ||
             phy[1].upd_state != pdc_phy_model::UPD_HOLD)
        @(negedge sys.clk);
      start = dfi[0].cycle;

      // INT_STATUS polled over the hold
      seen_at = '{-1, -1};
      while (phy[0].upd_state == pdc_phy_model::UPD_HOLD ||
             phy[1].upd_state == pdc_phy_model::UPD_HOLD) begin
        lp_int_status(status);
        for (int c = 0; c < 2; c++)
          if (seen_at[c] < 0 && status[PDC_INT_STATUS_REF_OVERFLOW_LSB + c])
            seen_at[c] = dfi[0].cycle;
      end
      for (int c = 0; c < 2; c++) begin
        $display("ch %0d: REF_OVERFLOW seen %0d cycles into a hold of %0d, device debt %0d",
                 c, seen_at[c] < 0 ? -1 : seen_at[c] - start, hold, dev[c].worst_debt());
        pdc_report::check(seen_at[c] >= 0, "cov", "REF_OVERFLOW with refresh held by a PHY update",
                          $sformatf("ch %0d, INT_STATUS %h after %0d cycles", c, status,
                                    dfi[0].cycle - start));
        pdc_report::check(lp_count_all(c, phy[c].upd_ack_cycle + 1, phy[c].upd_drop_cycle) == 0,
                          "cov", "commands during a PHY update", $sformatf("ch %0d", c));
      end

      // The debt must come back below POSTPONE, after which no new overflow is flagged.
      wait_cycles(4000);
      fw.clear_interrupts(status);
      random_traffic(20);
      wait_idle();
      wait_cycles(2000);
      lp_int_status(status);
      pdc_report::check(status[PDC_INT_STATUS_REF_OVERFLOW_MSB:PDC_INT_STATUS_REF_OVERFLOW_LSB] ==
                        2'b00, "cov", "REF_OVERFLOW again after the debt was paid",
                        $sformatf("INT_STATUS %h", status));
      foreach (dev[c])
        pdc_report::check(dev[c].worst_debt() <= 2, "cov", "refresh debt not paid after the update",
                          $sformatf("ch %0d: %0d rounds", c, dev[c].worst_debt()));
    endtask

    // TCKE is lengthened to an odd 101 nCK, which any device takes, so a PDE in phase 0 makes
    // phase 1 the first clock for its PDX. A read is sent to the channel at a swept delay after
    // each round finds it in power-down. The channel may have entered it well before, so a round
    // counts as early only when its read was accepted at least 15 cycles before PDE + TCKE, which
    // leaves room for the path from the port to the power manager. The channel must then exit
    // right at TCKE.
    task test_cov_pdx_phase();
      int tcke = 101;
      int rounds = 120;
      int margin = 15;
      int exact = 0, early = 0, late = 0;
      sets[0].tcke = tcke;
      lp_bring_up();
      cover_start_monitor();
      set_backpressure(100, 0);
      cfg.pd_idle = 1;
      cfg.sr_idle = 0;
      fw.program_config();
      wait_idle();

      for (int n = 0; n < rounds; n++) begin
        int c = n % 2;
        int pdx_count;
        int delay = (n / 2) % 12;
        longint pde_clock, pdx_clock;
        pdc_burst b;
        while (dev[c].state != DEV_PD) @(negedge sys.clk);
        pde_clock = cover_clock[c][PDC_OP_PDE][$];
        pdx_count = cover_clock[c].exists(PDC_OP_PDX) ? cover_clock[c][PDC_OP_PDX].size() : 0;
        wait_cycles(delay);
        b = make(0, channel_address(c), 0);
        b.qos = 0;
        b.lock = 0;
        master[n % 4].queue(b);
        while (!cover_clock[c].exists(PDC_OP_PDX) || cover_clock[c][PDC_OP_PDX].size() == pdx_count)
          @(negedge sys.clk);
        pdx_clock = cover_clock[c][PDC_OP_PDX][pdx_count];
        if (pdx_clock - pde_clock == tcke) exact++;
        if (2 * (b.t_accept + margin) <= pde_clock + tcke) begin
          early++;
          if (pdx_clock - pde_clock != tcke) late++;
        end
        if (n < 8 || pdx_clock - pde_clock != tcke)
          $display("ch %0d: PDE at nCK %0d, read accepted at nCK %0d, PDX at nCK %0d (+%0d, phase %0d)",
                   c, pde_clock, 2 * b.t_accept, pdx_clock, pdx_clock - pde_clock, pdx_clock % 2);
        wait_idle();
      end
      $display("PDX: %0d in phase 0, %0d in phase 1, %0d at exactly TCKE, %0d late of %0d early reads",
               cover_count(PDC_OP_PDX, 0), cover_count(PDC_OP_PDX, 1), exact, late, early);
      pdc_report::check(cover_count(PDC_OP_PDX, 1) > 0, "cov", "no PDX in phase 1",
                        $sformatf("%0d PDE in phase 0", cover_count(PDC_OP_PDE, 0)));
      pdc_report::check(early >= 10, "cov", "too few reads waiting at TCKE",
                        $sformatf("%0d of %0d rounds", early, rounds));
      pdc_report::check(late == 0, "cov", "PDX later than TCKE with a read waiting",
                        $sformatf("%0d of %0d early rounds", late, early));
      cfg.pd_idle = 0;
      fw.program_config();
      random_traffic(20);
      wait_idle();
    endtask

    // Deep sleep left for a read right after DSE, with an odd TXDSM (2813 nCK, longer than
    // any device needs) so that the SRX after DSX could land in phase 1. Then DEEP_SLEEP is
    // cleared with SR_REQ held, which takes the channel back to self-refresh by DSX, and set
    // again at once. The new DSE waits TXDSM from that DSX, so its first legal clock is in
    // phase 1 whenever the DSX was in phase 0.
    task test_cov_deep_sleep_phase();
      int txdsm = 2813;
      int rounds = 4;
      int first_clock = 0;
      longint dsx_clock[2], dse_clock[2], set_clock;
      sets[0].txdsm = txdsm;
      lp_bring_up();
      cover_start_monitor();
      set_backpressure(100, 0);
      random_traffic(10);
      wait_idle();

      // wake by a read straight after DSE
      for (int round = 0; round < 6; round++) begin
        int c = round % 2;
        int dsx_count;
        fw.write(PDC_REG_CTRL, 32'(1 << PDC_CTRL_DEEP_SLEEP_LSB) | 32'(1 << PDC_CTRL_SR_REQ_LSB));
        while (dev[c].state != DEV_DS) @(negedge sys.clk);
        dsx_count = cover_clock[c].exists(PDC_OP_DSX) ? cover_clock[c][PDC_OP_DSX].size() : 0;
        fw.write(PDC_REG_CTRL, 32'h0);
        master[round % 4].queue(make(0, channel_address(c), 1));
        wait_idle();
        pdc_report::check(cover_clock[c].exists(PDC_OP_DSX) &&
                          cover_clock[c][PDC_OP_DSX].size() == dsx_count + 1, "cov",
                          "no DSX for a read in deep sleep", $sformatf("ch %0d", c));
        if (cover_clock[c][PDC_OP_DSX].size() == dsx_count + 1)
          $display("ch %0d: DSX at nCK %0d, SRX %0d nCK later", c, cover_clock[c][PDC_OP_DSX][$],
                   cover_clock[c][PDC_OP_SRX][$] - cover_clock[c][PDC_OP_DSX][$]);
        random_traffic(6);
        wait_idle();
      end

      // DSX by clearing DEEP_SLEEP, then DSE again within TXDSM
      for (int round = 0; round < rounds; round++) begin
        fw.write(PDC_REG_CTRL, 32'(1 << PDC_CTRL_DEEP_SLEEP_LSB) | 32'(1 << PDC_CTRL_SR_REQ_LSB));
        while (dev[0].state != DEV_DS || dev[1].state != DEV_DS) @(negedge sys.clk);
        fw.write(PDC_REG_CTRL, 32'(1 << PDC_CTRL_SR_REQ_LSB));
        while (dev[0].state != DEV_SR || dev[1].state != DEV_SR) @(negedge sys.clk);
        foreach (dev[c]) dsx_clock[c] = cover_clock[c][PDC_OP_DSX][$];
        fw.write(PDC_REG_CTRL, 32'(1 << PDC_CTRL_DEEP_SLEEP_LSB) | 32'(1 << PDC_CTRL_SR_REQ_LSB));
        set_clock = 2 * dfi[0].cycle;
        while (dev[0].state != DEV_DS || dev[1].state != DEV_DS) @(negedge sys.clk);
        foreach (dev[c]) begin
          dse_clock[c] = cover_clock[c][PDC_OP_DSE][$];
          first_clock += (dse_clock[c] - dsx_clock[c] == txdsm);
          $display("ch %0d: DSX at nCK %0d, DEEP_SLEEP set again %0d nCK later, DSE %0d nCK later in phase %0d",
                   c, dsx_clock[c], set_clock - dsx_clock[c], dse_clock[c] - dsx_clock[c],
                   dse_clock[c] % 2);
        end
      end
      fw.write(PDC_REG_CTRL, 32'h0);
      random_traffic(10);
      wait_idle();

      $display("DSE: %0d in phase 0, %0d in phase 1, %0d at exactly TXDSM after DSX", cover_count(PDC_OP_DSE, 0),
               cover_count(PDC_OP_DSE, 1), first_clock);
      $display("DSX: %0d in phase 0, %0d in phase 1", cover_count(PDC_OP_DSX, 0), cover_count(PDC_OP_DSX, 1));
      $display("SRE: %0d in phase 1, SRX: %0d in phase 1", cover_count(PDC_OP_SRE, 1),
               cover_count(PDC_OP_SRX, 1));
      pdc_report::check(cover_count(PDC_OP_DSE, 1) > 0, "cov", "no DSE in phase 1",
                        $sformatf("%0d DSE waited for TXDSM after DSX, %0d of them at its first clock",
                                  2 * rounds, first_clock));
    endtask
