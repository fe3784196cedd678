// Tests that reach the cover points and design lines the other tests leave out, included in
// pdc_top_env

    task run_cov_test(string name, output bit found);
      found = 1;
      case (name)
        "top_cov_sp_list_err": test_cov_sp_list_err();
        "top_cov_mr4_alarm_ch0": test_cov_mr4_alarm_ch0();
        "top_cov_osc_drift_ch1": test_cov_osc_drift_ch1();
        "top_cov_ref_overflow": test_cov_ref_overflow();
        "top_cov_list_phases": test_cov_list_phases();
        "top_cov_list_one_refab": test_cov_list_one_refab();
        "top_cov_list_refabs": test_cov_list_refabs();
        "top_cov_list_mpc": test_cov_list_mpc();
        "top_cov_pd_churn": test_cov_pd_churn();
        "top_cov_reset_all_full": test_cov_reset_all_full();
        "top_cov_reset_queues_full": test_cov_reset_queues_full(0);
        "top_cov_reset_queues_full_display": test_cov_reset_queues_full(1);
        default: found = 0;
      endcase
    endtask

    // An illegal entry in the target's MR list stops the switch with both channels blocked in
    // self-refresh until the next controller reset.
    task test_cov_sp_list_err();
      logic [31:0] status, list_status;
      longint stop_cycle;
      int entry;
      int exits[2];
      bit stop = 0, seen;
      lp_bring_up();
      set_backpressure(100, 0);
      entry = cfg.list_sp_start[1] + 1;
      fw.write(PDC_REG_CMD_LIST + 12'(4 * entry), {4'd6, 28'h0});
      fork
        lp_traffic(stop, 3, 3);
        begin
          wait_cycles(1500);
          fw.freq_request(1);
          lp_wait_int(PDC_INT_STATUS_LIST_ERR_LSB, 10000, "LIST_ERR after an illegal MR list entry",
                      seen);
          stop_cycle = dfi[0].cycle;
          foreach (dev[c]) exits[c] = dev[c].op_count[PDC_OP_SRX];
          stop = 1;
        end
      join
      fw.read(PDC_REG_LIST_STATUS, list_status);
      lp_status(status);
      $display("illegal MR list entry: STATUS %h LIST_STATUS %h at cycle %0d", status, list_status,
               stop_cycle);
      pdc_report::check(list_status[PDC_LIST_STATUS_ERR_CODE_MSB:PDC_LIST_STATUS_ERR_CODE_LSB] == 1
                        && list_status[PDC_LIST_STATUS_PC_MSB:PDC_LIST_STATUS_PC_LSB] == entry,
                        "cov",
                        "LIST_STATUS after an illegal MR list entry",
                        $sformatf("LIST_STATUS %h, expected code 1 at %0d", list_status, entry));
      pdc_report::check(status[PDC_STATUS_CH_BLOCKED_LSB] &&
                        status[PDC_STATUS_CUR_SETPOINT_MSB:PDC_STATUS_CUR_SETPOINT_LSB] == 0, "cov",
                        "STATUS after an illegal MR list entry", $sformatf("STATUS %h", status));
      wait_cycles(3000);
      foreach (dev[c])
        lp_check_blocked(c, "cov", "device not in self-refresh after the error", stop_cycle,
                         exits[c]);

      // recovery by controller reset and init list, then traffic again
      lp_recover();
      random_traffic(40);
      wait_idle();
    endtask

    // MR4 alarm of channel 0 alone, with channel 1 at a code below the alarm
    task test_cov_mr4_alarm_ch0();
      logic [31:0] status;
      bit stop = 0, seen;
      cfg.mr4_interval = 800;
      cfg.ref_alarm_code = 5;
      cfg.ref_rate = 32'h0222_1000;
      foreach (dev[c]) dev[c].rate_code = 1;
      lp_bring_up();
      set_backpressure(100, 0);
      fork
        lp_traffic(stop, 3, 3);
        begin
          wait_cycles(4000);
          dev[0].rate_code = 6;
          lp_wait_int(PDC_INT_STATUS_MR4_ALARM_LSB, 5000, "MR4_ALARM of channel 0", seen);
          lp_int_status(status);
          pdc_report::check(!status[PDC_INT_STATUS_MR4_ALARM_LSB + 1], "cov",
                            "MR4 alarm on channel 1",
                            $sformatf("INT_STATUS %h", status));
          pdc_report::check(sys.irq === 1'b1, "cov", "irq low with MR4_ALARM", "");
          dev[0].rate_code = 1;
          wait_cycles(3 * cfg.mr4_interval);
          fw.clear_interrupts(status);
          stop = 1;
        end
      join
      wait_idle();
    endtask

    // oscillator readouts drifting past the threshold on channel 1 and stable on channel 0
    task test_cov_osc_drift_ch1();
      logic [31:0] status;
      int trainings;
      bit stop = 0, seen;
      cfg.osc_interval = 2000;
      cfg.osc_thresh = 100;
      cfg.retrain_en = 1;
      lp_bring_up();
      lp_program_retrain('{lp_train(), lp_end()});
      set_backpressure(100, 0);
      dev[0].osc_count = 16'h0800;
      dev[1].osc_count = 16'h0900;
      fork
        lp_traffic(stop, 3, 3);
        begin
          wait_cycles(7000);
          trainings = phy[1].ctrlupd_count;
          dev[1].osc_count = 16'h0900 + 16'd300;
          lp_wait_int(PDC_INT_STATUS_RETRAIN_DONE_LSB, 8000, "retraining after oscillator drift",
                      seen);
          lp_int_status(status);
          pdc_report::check(status[PDC_INT_STATUS_OSC_DRIFT_LSB + 1] &&
                            !status[PDC_INT_STATUS_OSC_DRIFT_LSB], "cov",
                            "OSC_DRIFT bits after drift on channel 1",
                            $sformatf("INT_STATUS %h", status));
          pdc_report::check(phy[1].ctrlupd_count > trainings, "cov",
                            "no training handshake after drift", "");
          fw.clear_interrupts(status);
          stop = 1;
        end
      join
      wait_idle();
    endtask

    // Row hits on every bank keep refresh from going out while the debt is below a low
    // POSTPONE. URGENT is above POSTPONE, so the specification makes the debt urgent at POSTPONE
    // and the controller closes the bank and refreshes it. The debt never passes POSTPONE and
    // REF_OVERFLOW stays clear. Then URGENT goes below POSTPONE and nothing changes either.
    task test_cov_ref_overflow();
      logic [31:0] status;
      bit stop = 0;
      longint start;
      cfg.ref_pullin = 0;
      cfg.ref_postpone = 24;
      cfg.ref_urgent = 200;
      cfg.ref_ab_thresh = 0;
      lp_bring_up();
      set_backpressure(100, 0);
      fork
        lp_row_hits(stop);
        begin
          start = dfi[0].cycle;
          status = '0;
          while (dfi[0].cycle < start + 20000) lp_int_status(status);
          $display("REF_OVERFLOW %b after %0d cycles of row hits, device debt %0d and %0d",
                   status[PDC_INT_STATUS_REF_OVERFLOW_MSB:PDC_INT_STATUS_REF_OVERFLOW_LSB],
                   dfi[0].cycle - start, dev[0].worst_debt(), dev[1].worst_debt());
          pdc_report::check(status[PDC_INT_STATUS_REF_OVERFLOW_MSB:PDC_INT_STATUS_REF_OVERFLOW_LSB]
                            == 2'b00,
                            "cov", "REF_OVERFLOW with URGENT above POSTPONE",
                            $sformatf("INT_STATUS %h", status));
          pdc_report::check(dev[0].worst_debt() <= 2 && dev[1].worst_debt() <= 2, "cov",
                            "device debt above POSTPONE with URGENT above it",
                            $sformatf("%0d and %0d rounds", dev[0].worst_debt(),
                                      dev[1].worst_debt()));
          stop = 1;
        end
      join
      wait_idle();
      fw.write(PDC_REG_REF_CTRL2,
               {8'd0, 8'(cfg.ref_seq_debt), 5'd0, 3'(cfg.ref_alarm_code), 8'd16});
      wait_cycles(2000);
      fw.clear_interrupts(status);
      wait_cycles(2000);
      lp_int_status(status);
      pdc_report::check(status[PDC_INT_STATUS_REF_OVERFLOW_MSB:PDC_INT_STATUS_REF_OVERFLOW_LSB]
                        == 2'b00,
                        "cov", "REF_OVERFLOW with URGENT below POSTPONE",
                        $sformatf("INT_STATUS %h", status));
    endtask

    // retraining list after a little traffic, started and checked by the tests below
    task cov_list_start(logic [31:0] entries[$]);
      lp_bring_up();
      set_backpressure(100, 0);
      random_traffic(10);
      wait_idle();
      lp_program_retrain(entries);
    endtask

    task cov_list_retrain(string what);
      bit seen;
      fw.write(PDC_REG_CTRL, 32'(1 << PDC_CTRL_RETRAIN_REQ_LSB));
      lp_wait_int(PDC_INT_STATUS_RETRAIN_DONE_LSB, 20000, what, seen);
    endtask

    task cov_list_status();
      logic [31:0] status, list_status;
      fw.read(PDC_REG_LIST_STATUS, list_status);
      lp_int_status(status);
      pdc_report::check(!status[PDC_INT_STATUS_LIST_ERR_LSB] &&
                        list_status[PDC_LIST_STATUS_ERR_CODE_MSB:PDC_LIST_STATUS_ERR_CODE_LSB] == 0,
                        "cov", "list error in the retraining list",
                        $sformatf("INT_STATUS %h LIST_STATUS %h", status, list_status));
    endtask

    task cov_list_end();
      logic [31:0] status;
      fw.clear_interrupts(status);
      random_traffic(20);
      wait_idle();
    endtask

    // A REFAB holds every command for TRFCAB, which is odd at set point 0, so the command after
    // it goes in the other phase. The retraining list puts an MRW, an MPC and an SRE and SRX
    // pair (TSR is odd too) in phase 1, and the REFABs after a PREAB or a wait in phase 0.
    task test_cov_list_phases();
      int zq_wait = (sets[0].tzqcal + 1) / 2 + 8;
      int zq_lat = (sets[0].tzqlat + 1) / 2 + 4;
      int refabs[2], sres[2], srxs[2];
      longint start;
      cov_list_start('{fw.cl_cmd(PDC_OP_PREAB, 0, 0), fw.cl_cmd(PDC_OP_REFAB, 0, 0),
                       fw.cl_cmd(PDC_OP_MRW1, 13, 8'h00), fw.cl_wait(40),
                       fw.cl_cmd(PDC_OP_REFAB, 0, 0),
                       fw.cl_cmd(PDC_OP_MPC, 0, PDC_MPC_ZQ_START), fw.cl_wait(zq_wait),
                       fw.cl_cmd(PDC_OP_MPC, 0, PDC_MPC_ZQ_LATCH), fw.cl_wait(zq_lat),
                       fw.cl_cmd(PDC_OP_SRE, 0, 0), fw.cl_cmd(PDC_OP_SRX, 0, 0), lp_end()});
      foreach (dev[c]) begin
        refabs[c] = dev[c].op_count[PDC_OP_REFAB];
        sres[c] = dev[c].op_count[PDC_OP_SRE];
        srxs[c] = dev[c].op_count[PDC_OP_SRX];
      end
      start = dfi[0].cycle;
      cov_list_retrain("RETRAIN_DONE after the list");
      cov_list_status();
      foreach (dev[c]) begin
        $display("ch %0d: list from cycle %0d, %0d REFAB, %0d SRE, %0d SRX", c, start,
                 dev[c].op_count[PDC_OP_REFAB] - refabs[c], dev[c].op_count[PDC_OP_SRE] - sres[c],
                 dev[c].op_count[PDC_OP_SRX] - srxs[c]);
        pdc_report::check(dev[c].op_count[PDC_OP_REFAB] - refabs[c] >= 2 &&
                          dev[c].op_count[PDC_OP_SRE] - sres[c] == 1 &&
                          dev[c].op_count[PDC_OP_SRX] - srxs[c] == 1, "cov",
                          "list commands missing on the device", $sformatf("ch %0d", c));
      end
      cov_list_end();
    endtask

    // Nine REFABs in a retraining list. The first seven take the debt to seven rounds below
    // zero, and the last two each wait about one TREFI for room, so every bank of the device
    // stays at or above -8 (the device model fails below it) and the list still completes.
    task test_cov_list_refabs();
      logic [31:0] refab = fw.cl_cmd(PDC_OP_REFAB, 0, 0);
      int refabs[2];
      cov_list_start('{fw.cl_cmd(PDC_OP_PREAB, 0, 0), refab, refab, refab, refab, refab, refab,
                       refab, refab, refab, lp_end()});
      foreach (dev[c]) refabs[c] = dev[c].op_count[PDC_OP_REFAB];
      cov_list_retrain("RETRAIN_DONE after nine REFABs");
      cov_list_status();
      foreach (dev[c]) begin
        $display("ch %0d: %0d REFAB, device debt %0d..%0d", c,
                 dev[c].op_count[PDC_OP_REFAB] - refabs[c], dev[c].debt_min, dev[c].debt_max);
        pdc_report::check(dev[c].op_count[PDC_OP_REFAB] - refabs[c] == 9, "cov",
                          "list REFABs missing on the device", $sformatf("ch %0d", c));
        pdc_report::check(dev[c].debt_min >= -8 && dev[c].debt_min <= -6, "cov",
                          "list REFABs did not reach the floor of -8 per bank",
                          $sformatf("ch %0d device debt down to %0d", c, dev[c].debt_min));
      end
      cov_list_end();
    endtask

    // The same phases with one REFAB. MRW and MPC keep the phase after it because TMRW and
    // TMRD are even, and a wait puts SRE back in phase 0, so SRX follows TSR into phase 1.
    task test_cov_list_one_refab();
      longint mrw1_clock[2][$], mrw2_clock[2][$];
      bit list_done = 0;
      int zq_wait = (sets[0].tzqcal + 1) / 2 + 8;
      int zq_lat = (sets[0].tzqlat + 1) / 2 + 4;
      int refabs[2], mpcs[2], srxs[2];
      cov_list_start('{fw.cl_cmd(PDC_OP_PREAB, 0, 0), fw.cl_cmd(PDC_OP_REFAB, 0, 0),
                       fw.cl_cmd(PDC_OP_MRW1, 13, 8'h00), fw.cl_cmd(PDC_OP_MRW1, 13, 8'h00),
                       fw.cl_cmd(PDC_OP_MPC, 0, PDC_MPC_ZQ_START), fw.cl_wait(zq_wait),
                       fw.cl_cmd(PDC_OP_MPC, 0, PDC_MPC_ZQ_LATCH), fw.cl_wait(zq_lat),
                       fw.cl_cmd(PDC_OP_SRE, 0, 0), fw.cl_cmd(PDC_OP_SRX, 0, 0), lp_end()});
      foreach (dev[c]) begin
        refabs[c] = dev[c].op_count[PDC_OP_REFAB];
        mpcs[c] = dev[c].op_count[PDC_OP_MPC];
        srxs[c] = dev[c].op_count[PDC_OP_SRX];
      end

      // both parts of every MRW by clock, cycle * 2 + phase
      fork
        while (!list_done) begin
          @(negedge sys.clk);
          for (int c = 0; c < 2; c++) begin
            if (dfi[c].dfi_cmd_valid_ph0 === 1'b1 && dfi[c].dfi_cmd_op_ph0 == PDC_OP_MRW1)
              mrw1_clock[c].push_back(2 * dfi[c].cycle);
            if (dfi[c].dfi_cmd_valid_ph1 === 1'b1 && dfi[c].dfi_cmd_op_ph1 == PDC_OP_MRW1)
              mrw1_clock[c].push_back(2 * dfi[c].cycle + 1);
            if (dfi[c].dfi_cmd_valid_ph0 === 1'b1 && dfi[c].dfi_cmd_op_ph0 == PDC_OP_MRW2)
              mrw2_clock[c].push_back(2 * dfi[c].cycle);
            if (dfi[c].dfi_cmd_valid_ph1 === 1'b1 && dfi[c].dfi_cmd_op_ph1 == PDC_OP_MRW2)
              mrw2_clock[c].push_back(2 * dfi[c].cycle + 1);
          end
        end
      join_none

      cov_list_retrain("RETRAIN_DONE after the list");
      list_done = 1;

      // The second part goes exactly two nCK after the first.
      foreach (dev[c]) begin
        pdc_report::check(mrw1_clock[c].size() == 2 && mrw2_clock[c].size() == 2, "cov",
                          "MRW parts of the list", $sformatf("ch %0d: %0d MRW1 and %0d MRW2", c,
                                                             mrw1_clock[c].size(),
                                                             mrw2_clock[c].size()));
        foreach (mrw1_clock[c][i]) begin
          $display("ch %0d: MRW1 at cycle %0d phase %0d, MRW2 at cycle %0d phase %0d", c,
                   mrw1_clock[c][i] / 2, mrw1_clock[c][i] % 2,
                   (i < mrw2_clock[c].size()) ? mrw2_clock[c][i] / 2 : -1,
                   (i < mrw2_clock[c].size()) ? mrw2_clock[c][i] % 2 : -1);
          if (i < mrw2_clock[c].size())
            pdc_report::check(mrw2_clock[c][i] - mrw1_clock[c][i] == 2, "cov",
                              "MRW2 not two nCK after MRW1",
                              $sformatf("ch %0d: MRW1 at nCK %0d, MRW2 at nCK %0d", c,
                                        mrw1_clock[c][i], mrw2_clock[c][i]));
        end
      end
      cov_list_status();
      foreach (dev[c])
        pdc_report::check(dev[c].op_count[PDC_OP_REFAB] - refabs[c] >= 1 &&
                          dev[c].op_count[PDC_OP_MPC] - mpcs[c] >= 2 &&
                          dev[c].op_count[PDC_OP_SRX] - srxs[c] == 1, "cov",
                          "list commands missing on the device", $sformatf("ch %0d", c));
      cov_list_end();
    endtask

    // A ZQ start right after a REFAB, so TRFCAB puts it in phase 1
    task test_cov_list_mpc();
      int zq_wait = (sets[0].tzqcal + 1) / 2 + 8;
      int zq_lat = (sets[0].tzqlat + 1) / 2 + 4;
      cov_list_start('{fw.cl_cmd(PDC_OP_PREAB, 0, 0), fw.cl_cmd(PDC_OP_REFAB, 0, 0),
                       fw.cl_cmd(PDC_OP_MPC, 0, PDC_MPC_ZQ_START), fw.cl_wait(zq_wait),
                       fw.cl_cmd(PDC_OP_MPC, 0, PDC_MPC_ZQ_LATCH), fw.cl_wait(zq_lat),
                       lp_end()});
      cov_list_retrain("RETRAIN_DONE after the list");
      cov_list_status();
      cov_list_end();
    endtask

    // Power-down after a single idle cycle, with single reads arriving at random gaps, so
    // that PDE and PDX meet the spacing of the commands before them at every set point.
    task test_cov_pd_churn();
      longint first_cmd, first_column;
      lp_bring_up();
      set_backpressure(100, 0);
      cfg.pd_idle = 1;
      cfg.sr_idle = 0;
      fw.program_config();
      for (int sp = 0; sp < 3; sp++) begin
        if (sp > 0) begin
          wait_idle();
          lp_switch(sp, $sformatf("switch to set point %0d", sp), first_cmd, first_column);
        end
        for (int n = 0; n < 120; n++) begin
          int p = $urandom_range(3);
          pdc_burst b = make(0, channel_address($urandom_range(1)), 0);
          b.qos = 0;
          b.lock = 0;
          master[p].queue(b);
          wait_cycles($urandom_range(24));
        end
        wait_idle();
        $display("set point %0d: PDE %0d and %0d, PDX %0d and %0d", sp,
                 dev[0].op_count[PDC_OP_PDE], dev[1].op_count[PDC_OP_PDE],
                 dev[0].op_count[PDC_OP_PDX], dev[1].op_count[PDC_OP_PDX]);
      end
      cfg.pd_idle = 0;
      fw.program_config();
      wait_idle();
    endtask

    // Both channels stopped by a held PHY update, single-beat reads and one-granule writes
    // until every queue is full, then a controller reset and the init list. The reads stop
    // short of a full read queue there, so a second round fills the queues while both
    // channels wake from deep sleep, which takes TXDSM.
    task test_cov_reset_all_full();
      int waiting_rd[2], waiting_wr[2];
      bit seen;
      lp_bring_up();
      set_backpressure(100, 0);
      hold_responses();
      stop_channels();
      foreach (master[p]) begin
        for (int i = 0; i < 32; i++)
          master[p].queue(make(0, lp_address(i % 2, i / 2, 40 + p, 2 * (i % 8)), 0));
        for (int i = 0; i < 16; i++)
          master[p].queue(make(1, lp_address(i % 2, i / 2, 80 + p, 2 * (i % 8)), 1));
      end
      wait_cycles(800);
      count_waiting(waiting_rd, waiting_wr);
      for (int c = 0; c < 2; c++)
        $display("fill: ch%0d %0d reads and %0d writes wait for the device", c, waiting_rd[c],
                 waiting_wr[c]);

      // the update ends and the reset follows while the queues are still full
      for (int c = 0; c < 2; c++) begin
        phy[c].phyupd_hold_min = 4;
        phy[c].phyupd_hold_max = 40;
        phy[c].upd_hold = 0;
      end
      wait_cycles($urandom_range(40, 10));
      lp_recover();
      release_hold();
      random_traffic(30);
      wait_idle();

      // deep sleep on both channels, then traffic and a reset in the middle of the wake
      cfg.sr_idle = 300;
      fw.program_config();
      fw.write(PDC_REG_CTRL, 32'(1 << PDC_CTRL_DEEP_SLEEP_LSB));
      for (int c = 0; c < 2; c++) lp_wait_power(c, 4, 20000, "deep sleep before the fill", seen);
      fw.write(PDC_REG_CTRL, 32'h0);
      foreach (master[p]) begin
        master[p].hold_rready = 1;
        master[p].hold_bready = 1;
      end
      random_traffic(40);
      wait_cycles(300);
      count_waiting(waiting_rd, waiting_wr);
      for (int c = 0; c < 2; c++)
        $display("wake: ch%0d %0d reads and %0d writes wait for the device", c, waiting_rd[c],
                 waiting_wr[c]);
      cfg.sr_idle = 0;
      lp_recover();
      release_hold();
      random_traffic(30);
      wait_idle();
    endtask

    // Both channels held by a PHY update while every port keeps 32 two-granule reads and 16
    // two-granule writes outstanding over both channels, which is more than the queues hold.
    // The update ends, and the controller reset comes while the queues drain. Without a
    // display port the read queues stop four entries short of full, so the display variant
    // puts every port in the display class to fill them.
    task test_cov_reset_queues_full(bit display);
      longint accepted_rd, accepted_wr;
      int release_gap;
      int waiting_rd[2], waiting_wr[2];

      apb_watch_on = 1;
      lp_bring_up();
      if (display) begin
        cfg.disp_ports = 4'hf;
        fw.program_config();
      end
      set_backpressure(100, 0);
      hold_responses();
      foreach (master[p]) begin
        master[p].rd_limit = PDC_RD_OUTSTANDING;
        master[p].wr_limit = PDC_WR_OUTSTANDING;
      end

      // both channels stopped
      stop_channels();

      // granule i of a port goes to channel i % 2, in its own row of bank i / 2 % 16
      foreach (master[p]) begin
        for (int i = 0; i < 40; i++)
          master[p].queue(make(0, lp_address(i % 2, (i / 2) % 16, 200 + 4 * p + i / 32, 0), 1));
        for (int i = 0; i < 24; i++)
          master[p].queue(make(1, lp_address(i % 2, (i / 2) % 16, 300 + 4 * p + i / 32, 4), 1));
      end
      for (int n = 0; n < 3000; n++) begin
        bit limits = 1;
        foreach (master[p])
          limits &= master[p].rd_out == PDC_RD_OUTSTANDING &&
                    master[p].wr_out == PDC_WR_OUTSTANDING;
        if (limits) break;
        @(negedge sys.clk);
      end
      wait_cycles(200);

      count_waiting(waiting_rd, waiting_wr);
      foreach (master[p]) begin
        $display("fill: %s %0d reads, %0d writes outstanding", master[p].name, master[p].rd_out,
                 master[p].wr_out);
        pdc_report::check(master[p].rd_out == PDC_RD_OUTSTANDING &&
                          master[p].wr_out == PDC_WR_OUTSTANDING, "reset",
                          "port not at its outstanding limits", master[p].name);
      end
      check_queues_full(waiting_rd, waiting_wr);

      // the update ends, traffic resumes and the reset follows
      for (int c = 0; c < 2; c++) begin
        phy[c].phyupd_hold_min = 4;
        phy[c].phyupd_hold_max = 40;
        phy[c].upd_hold = 0;
      end
      release_gap = $urandom_range(40, 10);
      wait_cycles(release_gap);
      $display("controller reset %0d cycles after the update ended", release_gap);
      assert_controller_reset();
      check_apb_in_reset();
      release_hold();
      foreach (master[p]) begin
        master[p].rd_limit = 40;
        master[p].wr_limit = 24;
      end
      master[0].queue(make(0, lp_address(0, 3, 500, 2), 1));
      master[1].queue(make(1, lp_address(1, 5, 501, 6), 1));
      wait_cycles(4);

      // first cycle after the release
      sys.rst_n = 1;
      reset_release = dfi[0].cycle;
      while ((master[0].rd_out == 0 || master[1].wr_out == 0) &&
             dfi[0].cycle < reset_release + 50)
        @(negedge sys.clk);
      accepted_rd = master[0].rd_out ? master[0].rd_id_q[0][0].t_accept : -1;
      accepted_wr = master[1].wr_out ? master[1].b_q[0].t_accept : -1;
      $display("controller reset released at %0d: AR accepted at %0d, AW at %0d", reset_release,
               accepted_rd, accepted_wr);
      check_first_accepts(accepted_rd, accepted_wr);
      for (int c = 0; c < 2; c++)
        pdc_report::check(dfi[c].dfi_reset_n !== 1'b1, "reset", "dfi_reset_n high after reset",
                          $sformatf("ch %0d", c));

      // init list, then the two requests and fresh traffic complete
      init_firmware();
      fw.write(PDC_REG_INT_ENABLE, LP_INT_ALL);
      lp_list_free = fw.list_len;
      random_traffic(30);
      wait_idle();
      foreach (master[p])
        pdc_report::check(master[p].rd_out == 0 && master[p].wr_out == 0, "reset",
                          "requests left after the reset", master[p].sprint_stats());
    endtask

