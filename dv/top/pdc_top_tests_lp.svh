// Frequency change, power and maintenance tests, included in pdc_top_env

    task run_lp_test(string name, output bit found);
      found = 1;
      case (name)
        "top_lp_switch_postponed": test_lp_switch_postponed();
        "top_lp_switch_meets": test_lp_switch_meets();
        "top_lp_switch_in_list": test_lp_switch_in_list();
        "top_lp_setpoint3": test_lp_setpoint3();
        "top_lp_freq_timeout": test_lp_freq_timeout();
        "top_lp_switch_full": test_lp_switch_full();
        "top_lp_power_wake": test_lp_power_wake();
        "top_lp_wake_qos": test_lp_wake_qos();
        "top_lp_sr_idle": test_lp_sr_idle();
        "top_lp_switch_lowpower": test_lp_switch_lowpower();
        "top_lp_zq_mr4": test_lp_zq_mr4();
        "top_lp_mr4_alarm": test_lp_mr4_alarm();
        "top_lp_osc_retrain": test_lp_osc_retrain();
        "top_lp_reset_list": test_lp_reset_list();
        "top_lp_mrr_timeout": test_lp_mrr_timeout();
        "top_lp_mrr_timeout_list": test_lp_mrr_timeout_list();
        "top_lp_disp_tolerance": test_lp_disp_tolerance();
        "top_lp_phyupd_midburst": test_lp_phyupd_midburst();
        "top_lp_phyupd_lowpower": test_lp_phyupd_lowpower();
        "top_lp_phyupd_stuck": test_lp_phyupd_stuck();
        "top_lp_reset_pin": test_lp_reset_pin();
        "top_lp_arrival": test_lp_arrival();
        "top_lp_dsx_phase": test_lp_dsx_phase();
        default: found = 0;
      endcase
    endtask

    // Interrupt bits and the MRR limit register of the refused-request and MRR-timeout rules.
    // They are not in the generated register header yet, so the positions are kept here.
    localparam int LP_INT_FREQ_ERR = 11;
    localparam int LP_INT_MRR_TIMEOUT = 12;
    localparam logic [11:0] LP_REG_MAINT_MRR = 12'h0B8;
    localparam logic [31:0] LP_INT_ALL = 32'h1fff;

    // A periodic ZQ start waits for its refresh room and for an MR4 read due at the same point.
    // From POSTPONE at set point 0 the room takes at most one catch-up REFAB behind the open
    // banks and two REFPBs (148 + 263 + 217 nCK, about 315 cycles), and the read adds its data.
    localparam int LP_ZQ_LATE = 500;

    // command log
    typedef struct {
      longint cycle;
      int op;
      int bank;
      int arg;
    } lp_cmd_t;

    lp_cmd_t lp_cmds[2][$];
    bit lp_monitor_on;

    // firmware list space after the lists of pdc_firmware
    int lp_list_free;

    task lp_start_monitor();
      if (lp_monitor_on) return;
      lp_monitor_on = 1;
      fork
        forever begin
          @(negedge sys.clk);
          for (int c = 0; c < 2; c++) begin
            if (dfi[c].dfi_cmd_valid_ph0 === 1'b1)
              lp_cmds[c].push_back(lp_cmd_t'{dfi[c].cycle, int'(dfi[c].dfi_cmd_op_ph0),
                                     int'(dfi[c].dfi_cmd_bank_ph0), int'(dfi[c].dfi_cmd_row_ph0)});
            if (dfi[c].dfi_cmd_valid_ph1 === 1'b1)
              lp_cmds[c].push_back(lp_cmd_t'{dfi[c].cycle, int'(dfi[c].dfi_cmd_op_ph1),
                                     int'(dfi[c].dfi_cmd_bank_ph1), int'(dfi[c].dfi_cmd_row_ph1)});
          end
        end
      join_none
    endtask

    static function bit lp_is_data_column(int op);
      return op == PDC_OP_RD || op == PDC_OP_WR || op == PDC_OP_MWR;
    endfunction

    // first logged command of a channel at or after a cycle, -1 if none
    function longint lp_first_cmd(int ch, longint from, bit column_only = 0, int op = -1,
                                  int ma = -1);
      foreach (lp_cmds[ch][i]) begin
        lp_cmd_t e = lp_cmds[ch][i];
        if (e.cycle < from) continue;
        if (column_only && !lp_is_data_column(e.op)) continue;
        if (op >= 0 && e.op != op) continue;
        if (ma >= 0 && ((e.arg >> 8) & 255) != ma) continue;
        return e.cycle;
      end
      return -1;
    endfunction

    function int lp_count_cmds(int ch, longint from, longint to, int op, int ma = -1,
                               int operand = -1);
      int n = 0;
      foreach (lp_cmds[ch][i]) begin
        lp_cmd_t e = lp_cmds[ch][i];
        if (e.cycle < from || e.cycle > to || e.op != op) continue;
        if (ma >= 0 && ((e.arg >> 8) & 255) != ma) continue;
        if (operand >= 0 && (e.arg & 255) != operand) continue;
        n++;
      end
      return n;
    endfunction

    function int lp_count_all(int ch, longint from, longint to);
      int n = 0;
      foreach (lp_cmds[ch][i]) if (lp_cmds[ch][i].cycle >= from && lp_cmds[ch][i].cycle <= to) n++;
      return n;
    endfunction

    // A blocked channel keeps its device in self-refresh and sends nothing from 20 cycles after
    // the error on.
    function void lp_check_blocked(int ch, string who, string rule, longint since, int exits);
      pdc_report::check(dev[ch].state == DEV_SR, who, rule,
                        $sformatf("ch %0d state %s", ch, dev[ch].state.name()));
      pdc_report::check(dev[ch].op_count[PDC_OP_SRX] == exits &&
                        lp_count_all(ch, since + 20, dfi[0].cycle) == 0, who,
                        "commands on a blocked channel", $sformatf("ch %0d", ch));
    endfunction

    // address of a granule in one channel, bank, row and column with the hashes off
    function logic [33:0] lp_address(int ch, int bank, int row, int col);
      int k = 6 + cfg.ch_bit;
      logic [32:0] local_addr = '0;
      logic [33:0] addr;
      dev_addr_t check;
      local_addr[32:15] = 18'(row);
      local_addr[14:13] = 2'(bank);
      local_addr[12:8] = 5'(col >> 1);
      local_addr[7:6] = 2'(bank >> 2);
      local_addr[5] = 1'(col);
      addr = 34'(((local_addr >> k) << (k + 1)) | (34'(ch) << k) | (local_addr & ((33'd1 << k) - 1)));
      check = map.locate(addr);
      pdc_report::check(check.ch == ch && check.bank == bank && check.row == row && check.col == col,
                        "lp", "address construction", $sformatf("%h", addr));
      return addr;
    endfunction

    // status and interrupts
    task lp_status(output logic [31:0] status);
      fw.read(PDC_REG_STATUS, status);
    endtask

    task lp_int_status(output logic [31:0] status);
      fw.read(PDC_REG_INT_STATUS, status);
    endtask

    task lp_clear_int(int bit_index);
      fw.write(PDC_REG_INT_STATUS, 32'(1) << bit_index);
    endtask

    task lp_wait_int(int bit_index, int max_cycles, string what, output bit seen);
      logic [31:0] status;
      longint start = dfi[0].cycle;
      seen = 0;
      while (dfi[0].cycle < start + max_cycles) begin
        lp_int_status(status);
        if (status[bit_index]) begin
          seen = 1;
          break;
        end
      end
      pdc_report::check(seen, "lp", what, $sformatf("INT_STATUS bit %0d not set within %0d cycles, %h",
                                                    bit_index, max_cycles, status));
    endtask

    task lp_wait_power(int ch, int state, int max_cycles, string what, output bit seen);
      logic [31:0] status;
      longint start = dfi[0].cycle;
      seen = 0;
      while (dfi[0].cycle < start + max_cycles) begin
        lp_status(status);
        if (((status >> (ch ? PDC_STATUS_CH1_POWER_LSB : PDC_STATUS_CH0_POWER_LSB)) & 15) == state) begin
          seen = 1;
          break;
        end
      end
      pdc_report::check(seen, "lp", what, $sformatf("ch %0d power state %0d not reached, STATUS %h",
                                                    ch, state, status));
      if (!seen) lp_print_tail(ch, 8);
    endtask

    function void lp_print_tail(int ch, int count);
      int first = lp_cmds[ch].size() - count;
      $display("ch %0d at cycle %0d, device %s, last commands:", ch, dfi[0].cycle, dev[ch].state.name());
      for (int i = (first < 0) ? 0 : first; i < lp_cmds[ch].size(); i++)
        $display("  %0d %s b%0d arg %h", lp_cmds[ch][i].cycle, pdc_dev_model::op_name(lp_cmds[ch][i].op),
                 lp_cmds[ch][i].bank, lp_cmds[ch][i].arg);
    endfunction

    // An update asked for with data in flight is dropped if the data has stopped by then.
    task lp_wait_update(int ch);
      longint start = dfi[0].cycle;
      while (phy[ch].upd_state != pdc_phy_model::UPD_IDLE || phy[ch].upd_force) begin
        if (phy[ch].upd_force && dfi[0].cycle > start + 4000) begin
          phy[ch].upd_force = 0;
          $display("ch %0d: no data in flight for the PHY update", ch);
        end
        @(negedge sys.clk);
      end
    endtask

    task lp_bring_up();
      bring_up();
      fw.write(PDC_REG_INT_ENABLE, LP_INT_ALL);
      lp_list_free = fw.list_len;
      lp_start_monitor();
    endtask

    // A list of the given entries at the free end of the command list, run as retraining.
    task lp_program_retrain(logic [31:0] entries[$]);
      foreach (entries[i])
        fw.write(PDC_REG_CMD_LIST + 12'(4 * (lp_list_free + i)), entries[i]);
      cfg.list_retrain_start = lp_list_free;
      cfg.list_retrain_len = entries.size();
      fw.write(PDC_REG_LIST_RETRAIN, 32'(lp_list_free) | (32'(entries.size()) << 8));
    endtask

    function logic [31:0] lp_end();
      return {PDC_CL_TYPE_END, 28'h0};
    endfunction

    function logic [31:0] lp_train();
      return {PDC_CL_TYPE_TRAIN, 28'h0};
    endfunction

    // a FREQ_REQ that must be refused: FREQ_ERR, no handshake, status unchanged
    task lp_refused_switch(string why);
      logic [31:0] old_status, new_status, status;
      int handshakes = phy[0].init_count + phy[1].init_count;
      lp_clear_int(LP_INT_FREQ_ERR);
      lp_status(old_status);
      fw.freq_request((set_point + 1) % 3);
      wait_cycles(1000);
      lp_status(new_status);
      lp_int_status(status);
      pdc_report::check(status[LP_INT_FREQ_ERR], "lp", {"FREQ_ERR not set for a request refused by ", why},
                        $sformatf("INT_STATUS %h", status));
      pdc_report::check(phy[0].init_count + phy[1].init_count == handshakes &&
                        new_status[PDC_STATUS_CUR_SETPOINT_MSB:PDC_STATUS_CUR_SETPOINT_LSB] ==
                        old_status[PDC_STATUS_CUR_SETPOINT_MSB:PDC_STATUS_CUR_SETPOINT_LSB] &&
                        !new_status[PDC_STATUS_FREQ_BUSY_LSB], "lp", {"switch started though refused by ", why},
                        $sformatf("STATUS %h then %h", old_status, new_status));
      lp_clear_int(LP_INT_FREQ_ERR);
    endtask

    // controller reset and the init list again, as software recovers from a blocked channel
    task lp_recover();
      logic [31:0] status;
      reset_controller(8);
      foreach (phy[c]) begin
        phy[c].init_withhold = 0;
        phy[c].ack_stuck_ok = 0;
        phy[c].quick_check = 1;
      end
      init_firmware();
      fw.write(PDC_REG_INT_ENABLE, LP_INT_ALL);
      lp_list_free = fw.list_len;
      lp_status(status);
      pdc_report::check(status[PDC_STATUS_CH_BLOCKED_LSB] == 0 && status[1:0] == 2'b11, "lp",
                        "channels not free after reset and init list", $sformatf("STATUS %h", status));
    endtask

    // 64-byte reads and writes kept queued on the channels of a mask
    task lp_traffic(ref bit stop, input int ch_mask, input int depth = 4, input int first_port = 0,
                    input int last_port = 3, input int write_pct = 33);
      while (!stop) begin
        for (int p = first_port; p <= last_port; p++) begin
          if (master[p].ar_q.size() + master[p].aw_q.size() < depth) begin
            int ch = (ch_mask == 3) ? $urandom_range(1) : (ch_mask == 2 ? 1 : 0);
            master[p].queue(make($urandom_range(99) < write_pct, channel_address(ch), 1));
          end
        end
        @(negedge sys.clk);
      end
    endtask

    // Reads that hit one open row in each bank of both channels, so no bank is ever idle and
    // refresh is only sent once it is urgent.
    function void queue_row_hits();
      foreach (master[p])
        if (master[p].ar_q.size() < 6)
          master[p].queue(make(0, lp_address($urandom_range(1), $urandom_range(15), 21,
                                              $urandom_range(63)), 0));
    endfunction

    task lp_row_hits(ref bit stop);
      while (!stop) begin
        queue_row_hits();
        @(negedge sys.clk);
      end
    endtask

    // A switch with its span from the request to the first command at the new set point, less
    // the PHY handshake, and to the first column command. Returns the worse channel of each.
    task lp_switch(int target, string what, output longint first_cmd, output longint first_column,
                   input int max_cycles = 20000, input bit report = 1, input int allowance = 0);
      longint request;
      int prior[2];
      foreach (dev[c]) prior[c] = dev[c].switches.size();
      request = dfi[0].cycle;
      fw.freq_request(target);
      lp_switch_wait(target, what, request, prior, first_cmd, first_column, max_cycles, report,
                     allowance);
    endtask

    task lp_switch_wait(int target, string what, longint request, int prior[2],
                        output longint first_cmd, output longint first_column,
                        input int max_cycles = 20000, input bit report = 1,
                        input int allowance = 0);
      logic [31:0] status;
      bit done;
      first_cmd = 0;
      first_column = 0;
      for (int c = 0; c < 2; c++) begin
        longint hs_start, hs_complete, hs_end, cmd, column;
        done = 0;
        while (dfi[0].cycle < request + max_cycles) begin
          if (dev[c].switches.size() > prior[c] && dev[c].switches[prior[c]].end_cycle >= 0) begin
            hs_start = dev[c].switches[prior[c]].start_cycle;
            hs_complete = dev[c].switches[prior[c]].complete_cycle;
            hs_end = dev[c].switches[prior[c]].end_cycle;
            cmd = lp_first_cmd(c, hs_end);
            column = lp_first_cmd(c, hs_end, 1);
            if (column >= 0 || dfi[0].cycle > hs_end + 3000) begin
              done = 1;
              break;
            end
          end
          @(negedge sys.clk);
        end
        if (!done) begin
          pdc_report::error("lp", {what, ": switch did not finish"},
                            $sformatf("ch %0d target %0d request %0d", c, target, request));
          first_cmd = 999999;
          first_column = 999999;
          return;
        end
        $display("%s", dev[c].sprint_switch(prior[c]));
        $display("%s ch %0d: request %0d, handshake %0d..%0d, first command %0d, first column %0d",
                 what, c, request, hs_start, hs_end, cmd, column);
        // The PHY model's own time runs from the rise of init_start to the rise of
        // init_complete. The cycles to the fall of init_start are the controller's.
        if (hs_complete < 0) hs_complete = hs_end;
        cmd = (cmd < 0) ? 999999 : cmd - request - (hs_complete - hs_start);
        column = (column < 0) ? 999999 : column - request - (hs_complete - hs_start);
        if (cmd > first_cmd) first_cmd = cmd;
        if (column > first_column) first_column = column;
      end
      set_point = target;
      lp_status(status);
      pdc_report::check(status[PDC_STATUS_CUR_SETPOINT_MSB:PDC_STATUS_CUR_SETPOINT_LSB] == target &&
                        !status[PDC_STATUS_FREQ_BUSY_LSB], "lp", {what, ": status after the switch"},
                        $sformatf("STATUS %h, target %0d", status, target));
      lp_int_status(status);
      pdc_report::check(status[PDC_INT_STATUS_FREQ_DONE_LSB], "lp", {what, ": FREQ_DONE not set"},
                        $sformatf("INT_STATUS %h", status));
      lp_clear_int(PDC_INT_STATUS_FREQ_DONE_LSB);
      if (report) perf($sformatf("%s_to_%0d_first_cmd", what, target), first_cmd, 1200 + allowance, 1);
      sample_status();
    endtask

    // every granule of the bursts has reached channel 0's device
    function bit lp_written(pdc_burst bursts[$]);
      foreach (bursts[w]) begin
        logic [28:0] granules[$];
        bursts[w].granules(granules);
        foreach (granules[g]) begin
          dev_addr_t d = map.locate({granules[g], 5'b0});
          if (!dev[0].write_count.exists(pdc_dev_model::key(d.bank, d.row, d.col))) return 0;
        end
      end
      return 1;
    endfunction

    // Refresh postponed close to POSTPONE on both channels and more than WR_HI write granules
    // admitted to channel 0 when the switch is requested.
    task test_lp_switch_postponed();
      int targets[3] = '{1, 2, 0};
      bit stop = 0;
      cfg.ref_pullin = 0;
      cfg.ref_postpone = 96;
      cfg.ref_urgent = 88;
      cfg.ref_seq_debt = 16;
      cfg.ref_ab_thresh = 200;
      cfg.wr_hi = 16;
      cfg.wr_lo = 4;
      lp_bring_up();
      set_backpressure(100, 0);
      foreach (targets[i]) begin
        pdc_burst writes[$];
        longint first_cmd, first_column, switch_end, request;
        int prior[2];
        int refresh_before[2];
        int admitted_before = 0;
        int limit_rounds = (cfg.ref_postpone - cfg.ref_seq_debt + 15) / 16 + 1;
        int target = targets[i];
        writes.delete();

        // reads on every bank of both channels until the debt nears the postpone limit
        stop = 0;
        fork
          lp_row_hits(stop);
          begin
            longint start = dfi[0].cycle;
            while (dfi[0].cycle < start + 40000 &&
                   (dev[0].worst_debt() < (cfg.ref_urgent / 16) || dev[1].worst_debt() < (cfg.ref_urgent / 16)))
              @(negedge sys.clk);
            $display("to %0d: device debt %0d and %0d after %0d cycles of reads", target,
                     dev[0].worst_debt(), dev[1].worst_debt(), dfi[0].cycle - start);
            pdc_report::check(dev[0].worst_debt() >= cfg.ref_urgent / 16 - 1 &&
                              dev[1].worst_debt() >= cfg.ref_urgent / 16 - 1, "lp",
                              "refresh not postponed towards its limit under traffic",
                              $sformatf("debt %0d %0d", dev[0].worst_debt(), dev[1].worst_debt()));
            stop = 1;
          end
        join
        foreach (dev[c]) refresh_before[c] = dev[c].op_count[PDC_OP_REFAB] + dev[c].op_count[PDC_OP_REFPB];

        // the request, then writes to channel 0 that queue up behind it
        foreach (dev[c]) prior[c] = dev[c].switches.size();
        request = dfi[0].cycle;
        fw.freq_request(target);
        for (int n = 0; n < 6; n++)
          foreach (master[p]) begin
            pdc_burst b = make(1, lp_address(0, (p * 4 + n) % 16, 40 + 8 * i + n, 2 * p), 1);
            writes.push_back(b);
            master[p].queue(b);
          end
        lp_switch_wait(target, "postponed_switch", request, prior, first_cmd, first_column);
        switch_end = dev[0].switches[$].end_cycle;
        $display("PERF postponed_switch_to_%0d_first_column %0d", target, first_column);

        // refresh caught up before the switch's self-refresh entry
        foreach (dev[c]) begin
          int refreshes = dev[c].op_count[PDC_OP_REFAB] + dev[c].op_count[PDC_OP_REFPB] - refresh_before[c];
          $display("ch %0d: %0d refresh commands between the request and SRE, debt at the switch %0d, allowed %0d",
                   c, refreshes, dev[c].switches[$].debt_in, limit_rounds);
          pdc_report::check(dev[c].switches[$].debt_in <= limit_rounds, "lp",
                            "refresh debt above POSTPONE less SEQ_DEBT at the switch",
                            $sformatf("ch %0d debt %0d rounds, allowed %0d", c,
                                      dev[c].switches[$].debt_in, limit_rounds));
        end

        // the writes admitted before the switch stay queued and reach the device once after it
        wait_idle(60000);
        for (int waited = 0; waited < 20000 && !lp_written(writes); waited++) @(negedge sys.clk);
        foreach (writes[w]) begin
          logic [28:0] granules[$];
          writes[w].granules(granules);
          foreach (granules[g]) begin
            dev_addr_t d = map.locate({granules[g], 5'b0});
            bit [27:0] k = pdc_dev_model::key(d.bank, d.row, d.col);
            if (writes[w].t_done < switch_end) admitted_before++;
            pdc_report::check(dev[0].write_count.exists(k) && dev[0].write_count[k] == 1, "lp",
                              "queued write not written exactly once",
                              $sformatf("bank %0d row %h col %0d", d.bank, d.row, d.col));
            pdc_report::check(dev[0].written_at.exists(k) && dev[0].written_at[k] > switch_end,
                              "lp", "queued write reached the device before the switch ended",
                              $sformatf("bank %0d row %h col %0d", d.bank, d.row, d.col));
          end
        end
        $display("to %0d: %0d write granules admitted before the switch ended, WR_HI %0d", target,
                 admitted_before, cfg.wr_hi);
        pdc_report::check(admitted_before > cfg.wr_hi, "lp", "write queue not above WR_HI at the switch",
                          $sformatf("%0d granules", admitted_before));

        lp_settle();
      end
    endtask

    // traffic at the new set point for two refresh intervals
    task lp_settle();
      bit stop = 0;
      fork
        lp_traffic(stop, 3, 4);
        begin
          wait_cycles(int'(2 * dev[0].refresh_interval()));
          stop = 1;
        end
      join
      wait_idle(60000);
    endtask

    // FREQ_REQ during the init list is refused, after it the list still ends normally
    task test_lp_switch_in_list();
      logic [31:0] status;
      bit seen;
      lp_bring_up();
      set_backpressure(100, 0);
      random_traffic(10);
      wait_idle();
      reset_controller(8);
      for (int attempt = 0; attempt < 16; attempt++) begin
        fw.read(PDC_REG_ID, status);
        if (!fw.last_slverr) break;
      end
      fw.program_all();
      fw.write(PDC_REG_INT_ENABLE, LP_INT_ALL);
      fw.write(PDC_REG_CTRL, 32'h1);
      fw.freq_request(1);
      lp_status(status);
      $display("STATUS %h after FREQ_REQ in the init list", status);
      pdc_report::check(status[PDC_STATUS_LIST_BUSY_LSB] || status[1:0] != 2'b11, "lp",
                        "init list over before the request", $sformatf("STATUS %h", status));
      fw.wait_status(PDC_STATUS_CH_INIT_DONE_LSB, 2, 3, "CH_INIT_DONE");
      age.epoch = dfi[0].cycle;
      age.cap = cfg.age_cap;
      wait_cycles(2000);
      lp_status(status);
      pdc_report::check(status[PDC_STATUS_CUR_SETPOINT_MSB:PDC_STATUS_CUR_SETPOINT_LSB] == 0 &&
                        !status[PDC_STATUS_FREQ_BUSY_LSB], "lp", "FREQ_REQ in the init list started a switch",
                        $sformatf("STATUS %h", status));
      pdc_report::check(dev[0].switches.size() == 0 && dev[1].switches.size() == 0, "lp",
                        "frequency handshake after a refused request", "");
      lp_int_status(status);
      pdc_report::check(status[LP_INT_FREQ_ERR], "lp", "FREQ_ERR not set for a request in the init list",
                        $sformatf("INT_STATUS %h", status));
      fw.clear_interrupts(status);
      random_traffic(20);
      wait_idle();
    endtask

    // retraining, periodic ZQ and MR4, a PHY update and a second request meeting a switch
    task test_lp_switch_meets();
      logic [31:0] status;
      longint first_cmd, first_column, request, end_cycle;
      int count_before;
      bit stop = 0, seen;
      lp_bring_up();
      set_backpressure(100, 0);
      lp_program_retrain('{lp_train(), lp_end()});

      fork
        lp_traffic(stop, 3, 3);
        begin
          // retraining requested while a switch runs waits for it, then runs
          foreach (phy[c]) phy[c].init_time = 400;
          count_before = phy[0].ctrlupd_count;
          request = dfi[0].cycle;
          fw.freq_request(1);
          fw.write(PDC_REG_CTRL, 32'(1 << PDC_CTRL_RETRAIN_REQ_LSB));
          fw.wait_status(PDC_STATUS_CUR_SETPOINT_LSB, 2, 1, "CUR_SETPOINT");
          lp_wait_int(PDC_INT_STATUS_RETRAIN_DONE_LSB, 20000, "retraining after the switch", seen);
          end_cycle = dev[0].switches.size() ? dev[0].switches[$].end_cycle : -1;
          $display("retraining: ctrlupd at %0d, switch handshake end %0d", phy[0].ctrl_since, end_cycle);
          pdc_report::check(phy[0].ctrlupd_count > count_before && phy[0].ctrl_since > end_cycle, "lp",
                            "retraining did not wait for the switch",
                            $sformatf("ctrlupd at %0d, handshake end %0d", phy[0].ctrl_since, end_cycle));
          fw.clear_interrupts(status);
          set_point = 1;

          // a switch requested while retraining runs is refused
          foreach (phy[c]) phy[c].train_time = 3000;
          fw.write(PDC_REG_CTRL, 32'(1 << PDC_CTRL_RETRAIN_REQ_LSB));
          fw.wait_status(PDC_STATUS_LIST_BUSY_LSB, 1, 1, "LIST_BUSY");
          count_before = dev[0].switches.size();
          fw.freq_request(2);
          lp_wait_int(PDC_INT_STATUS_RETRAIN_DONE_LSB, 20000, "retraining done", seen);
          wait_cycles(3000);
          lp_status(status);
          pdc_report::check(status[PDC_STATUS_CUR_SETPOINT_MSB:PDC_STATUS_CUR_SETPOINT_LSB] == 1 &&
                            dev[0].switches.size() == count_before, "lp",
                            "FREQ_REQ during retraining started a switch", $sformatf("STATUS %h", status));
          lp_int_status(status);
          pdc_report::check(status[LP_INT_FREQ_ERR], "lp", "FREQ_ERR not set for a request during retraining",
                            $sformatf("INT_STATUS %h", status));
          fw.clear_interrupts(status);
          foreach (phy[c]) phy[c].train_time = 30;

          // a second request while one runs is refused, the first completes
          count_before = dev[0].switches.size();
          fw.freq_request(2);
          fw.freq_request(0);
          fw.wait_status(PDC_STATUS_FREQ_BUSY_LSB, 1, 0, "FREQ_BUSY low");
          wait_cycles(3000);
          lp_status(status);
          pdc_report::check(status[PDC_STATUS_CUR_SETPOINT_MSB:PDC_STATUS_CUR_SETPOINT_LSB] == 2 &&
                            dev[0].switches.size() == count_before + 1, "lp",
                            "second FREQ_REQ during a switch not ignored",
                            $sformatf("STATUS %h, %0d switches", status, dev[0].switches.size() - count_before));
          lp_int_status(status);
          pdc_report::check(status[LP_INT_FREQ_ERR], "lp", "FREQ_ERR not set for a second request",
                            $sformatf("INT_STATUS %h", status));
          fw.clear_interrupts(status);
          set_point = 2;

          // periodic ZQ and MR4 due during long switches run after them
          fw.write(PDC_REG_MAINT_ZQ, 1500);
          fw.write(PDC_REG_MAINT_MR4, 300);
          cfg.zq_interval = 1500;
          cfg.mr4_interval = 300;
          for (int n = 0; n < 3; n++) begin
            int target = (set_point + 1) % 3;
            longint hs_end;
            lp_switch(target, "maintenance_switch", first_cmd, first_column, 20000, 0);
            hs_end = dev[0].switches[$].end_cycle;
            wait_cycles(2500);
            for (int c = 0; c < 2; c++) begin
              // a ZQ calibration in progress may hold the MR4 read for TZQCAL
              longint zq_busy = (sets[target].tzqcal + 1) / 2 + 100;
              longint zq = lp_first_cmd(c, hs_end, 0, PDC_OP_MPC);
              longint mr4 = lp_first_cmd(c, hs_end, 0, PDC_OP_MRR, PDC_MR_REFRESH_RATE);
              $display("ch %0d after switch to %0d: first MPC %0d, first MR4 read %0d, handshake end %0d",
                       c, target, zq, mr4, hs_end);
              pdc_report::check(mr4 >= 0 && mr4 < hs_end + cfg.mr4_interval + zq_busy, "lp",
                                "MR4 read not resumed after a switch", $sformatf("ch %0d", c));
              pdc_report::check(zq >= 0 && zq < hs_end + cfg.zq_interval + 100, "lp",
                                "ZQ calibration not resumed after a switch", $sformatf("ch %0d", c));
            end
          end
          fw.write(PDC_REG_MAINT_ZQ, 0);
          fw.write(PDC_REG_MAINT_MR4, 0);
          cfg.zq_interval = 0;
          cfg.mr4_interval = 0;
          wait_cycles(1000);

          // a PHY update raised during a switch is acknowledged after the switch lets go
          foreach (phy[c]) phy[c].quick_check = 0;
          count_before = dev[1].switches.size();
          fork
            fw.freq_request((set_point + 1) % 3);
            begin
              while (dev[1].state != DEV_SR) @(negedge sys.clk);
              phy[1].request_update_now();
            end
          join
          fw.wait_status(PDC_STATUS_FREQ_BUSY_LSB, 1, 0, "FREQ_BUSY low");
          wait_cycles(200);
          set_point = (set_point + 1) % 3;
          end_cycle = dev[1].switches.size() > count_before ? dev[1].switches[$].end_cycle : -1;
          $display("PHY update in a switch: req %0d ack %0d, handshake end %0d", phy[1].upd_req_cycle,
                   phy[1].upd_ack_cycle, end_cycle);
          end_cycle = (end_cycle >= 0) ? lp_first_cmd(1, end_cycle, 0, PDC_OP_SRX) : -1;
          $display("PHY update in a switch: SRX after the handshake %0d", end_cycle);
          pdc_report::check(end_cycle >= 0 && phy[1].upd_req_cycle < end_cycle &&
                            phy[1].upd_ack_cycle > end_cycle, "lp",
                            "PHY update in a switch not acknowledged after the switch",
                            $sformatf("req %0d ack %0d end %0d", phy[1].upd_req_cycle,
                                      phy[1].upd_ack_cycle, end_cycle));
          foreach (phy[c]) begin
            phy[c].quick_check = 1;
            phy[c].init_time = 40;
          end
          stop = 1;
        end
      join
      wait_idle();
    endtask

    task test_lp_setpoint3();
      logic [31:0] status;
      longint first_cmd, first_column;
      int handshakes;
      bit stop = 0;
      lp_bring_up();
      set_backpressure(100, 0);
      fork
        lp_traffic(stop, 3, 3);
        begin
          wait_cycles(500);
          handshakes = phy[0].init_count + phy[1].init_count;
          fw.freq_request(3);
          repeat (20) begin
            lp_status(status);
            pdc_report::check(!status[PDC_STATUS_FREQ_BUSY_LSB] &&
                              status[PDC_STATUS_CUR_SETPOINT_MSB:PDC_STATUS_CUR_SETPOINT_LSB] == 0, "lp",
                              "set point 3 request changed the status", $sformatf("STATUS %h", status));
          end
          pdc_report::check(phy[0].init_count + phy[1].init_count == handshakes, "lp",
                            "set point 3 request started a handshake", "");
          lp_int_status(status);
          pdc_report::check(status[LP_INT_FREQ_ERR] && !status[PDC_INT_STATUS_FREQ_DONE_LSB], "lp",
                            "set point 3 request not reported", $sformatf("INT_STATUS %h", status));
          pdc_report::check(sys.irq === 1'b1, "lp", "irq low with FREQ_ERR enabled", "");
          fw.clear_interrupts(status);

          // a legal request still works
          lp_switch(2, "after_setpoint3", first_cmd, first_column);
          stop = 1;
        end
      join
      wait_idle();
    endtask

    // The PHY never completes the frequency handshake.
    task test_lp_freq_timeout();
      logic [31:0] status;
      longint abort_cycle;
      int exits[2];
      bit stop = 0, seen;
      cfg.phy_timeout = 600;
      lp_bring_up();
      set_backpressure(100, 0);
      fork
        lp_traffic(stop, 3, 3);
        begin
          wait_cycles(1500);
          foreach (phy[c]) phy[c].init_withhold = 1;
          fw.freq_request(1);
          lp_wait_int(PDC_INT_STATUS_PHY_TIMEOUT_LSB, 10000, "PHY_TIMEOUT after a withheld handshake", seen);
          abort_cycle = dfi[0].cycle;
          foreach (dev[c]) exits[c] = dev[c].op_count[PDC_OP_SRX];
          stop = 1;
        end
      join
      lp_status(status);
      $display("frequency handshake timeout: STATUS %h at cycle %0d", status, abort_cycle);
      pdc_report::check(status[PDC_STATUS_CH_BLOCKED_LSB] && !status[PDC_STATUS_FREQ_BUSY_LSB], "lp",
                        "status after a handshake timeout", $sformatf("STATUS %h", status));
      pdc_report::check(sys.irq === 1'b1, "lp", "irq low after a handshake timeout", "");
      wait_cycles(3000);
      foreach (dev[c])
        lp_check_blocked(c, "lp", "device not in self-refresh after the timeout", abort_cycle,
                         exits[c]);

      // recovery by controller reset and init list, then traffic again
      lp_recover();
      random_traffic(40);
      wait_idle();
    endtask

    // Every port at its limit and both channels' queues full of one-bank conflicts.
    task test_lp_switch_full();
      int targets[3] = '{1, 2, 0};
      bit stop = 0;
      lp_bring_up();
      set_backpressure(100, 0);
      foreach (master[p]) begin
        master[p].rd_limit = PDC_RD_OUTSTANDING;
        master[p].wr_limit = PDC_WR_OUTSTANDING;
      end
      fork
        while (!stop) begin
          foreach (master[p])
            for (int write = 0; write < 2; write++)
              if ((write ? master[p].aw_q.size() : master[p].ar_q.size()) < 4) begin
                int ch = $urandom_range(1);
                int bank = 4 * $urandom_range(3) + (ch ? 1 : 2);
                logic [33:0] addr = lp_address(ch, bank, $urandom_range(4095), $urandom_range(31) * 2);
                master[p].queue(make(write, addr, 1));
              end
          @(negedge sys.clk);
        end
        begin
          foreach (targets[i]) begin
            longint first_cmd, first_column;
            int at_limit = 0;
            repeat (4000) begin
              at_limit = 0;
              foreach (master[p])
                at_limit += master[p].rd_out == PDC_RD_OUTSTANDING && master[p].wr_out == PDC_WR_OUTSTANDING;
              if (at_limit == 4) break;
              @(negedge sys.clk);
            end
            foreach (master[p])
              $display("switch to %0d: %s has %0d reads and %0d writes outstanding", targets[i],
                       master[p].name, master[p].rd_out, master[p].wr_out);
            pdc_report::check(at_limit == 4, "lp", "ports not at their limits at the request",
                              $sformatf("%0d ports", at_limit));
            lp_switch(targets[i], $sformatf("switch_full_%0d", set_point), first_cmd, first_column);
            $display("PERF switch_full_%0d_to_%0d_first_column %0d", (targets[i] + 2) % 3, targets[i],
                     first_column);
            wait_cycles(3000);
          end
          stop = 1;
        end
      join
      wait_idle();
    endtask

    // Each power state entered on one channel from its idle timer while the other channel
    // carries traffic, then left by one read.
    task test_lp_power_wake();
      string names[4] = '{"powerdown", "selfrefresh", "clockstop", "deepsleep"};
      int states[4] = '{1, 2, 3, 4};
      int exits[4] = '{PDC_OP_PDX, PDC_OP_SRX, PDC_OP_SRX, PDC_OP_DSX};
      lp_bring_up();
      set_backpressure(100, 0);
      for (int sleeper = 0; sleeper < 2; sleeper++) begin
        for (int s = 0; s < 4; s++) begin
          bit stop = 0, seen;
          cfg.pd_idle = (s == 0) ? 60 : 0;
          cfg.sr_idle = (s == 0) ? 0 : 400;
          cfg.clk_stop_en = (s == 2);
          fw.program_config();
          if (s == 3) fw.write(PDC_REG_CTRL, 32'(1 << PDC_CTRL_DEEP_SLEEP_LSB));
          fork
            lp_traffic(stop, sleeper ? 1 : 2, 3, 1, 3);
            begin
              pdc_burst b;
              longint accept, exit_cycle, column, done;
              lp_wait_power(sleeper, states[s], 20000, {names[s], " entered from idle"}, seen);
              sample_status();
              if (s == 2 || s == 0)
                $display("%s: dram_clk_disable %b", names[s], dfi[sleeper].dfi_dram_clk_disable);
              if (s == 2)
                pdc_report::check(dfi[sleeper].dfi_dram_clk_disable === 1'b1, "lp",
                                  "device clock running in clock stop", "");
              wait_cycles(200);
              b = make(0, lp_address(sleeper, 3, 7, 4), 0);
              b.qos = 0;
              b.lock = 0;
              master[0].queue(b);
              while (b.t_done < 0) @(negedge sys.clk);
              accept = b.t_accept;
              exit_cycle = lp_first_cmd(sleeper, accept, 0, exits[s]);
              column = lp_first_cmd(sleeper, accept, 1);
              done = b.t_done;
              $display("%s ch %0d: read accepted %0d, exit %0d, first column %0d, done %0d", names[s],
                       sleeper, accept, exit_cycle, column, done);
              pdc_report::check(exit_cycle >= 0 && column > exit_cycle, "lp",
                                {names[s], " exit not before the column command"}, "");
              $display("PERF wake_%s_ch%0d_exit %0d", names[s], sleeper, exit_cycle - accept);
              $display("PERF wake_%s_ch%0d_column %0d", names[s], sleeper, column - accept);
              $display("PERF wake_%s_ch%0d_read_latency %0d", names[s], sleeper, done - accept);
              stop = 1;
            end
          join
          if (s == 3) fw.write(PDC_REG_CTRL, 32'h0);
          cfg.pd_idle = 0;
          cfg.sr_idle = 0;
          cfg.clk_stop_en = 0;
          fw.program_config();
          wait_idle(50000);
        end
      end
    endtask

    // one display read and a flood of reads from the other ports meet a channel in a state
    task lp_display_round(int state, bit display, output int ahead, output longint latency);
      pdc_burst disp;
      pdc_burst flood[$];
      longint disp_rd;
      bit seen;
      cfg.disp_ports = display ? 1 : 0;
      fw.program_config();
      if (state == 2) begin
        fw.write(PDC_REG_CTRL, 32'(1 << PDC_CTRL_SR_REQ_LSB));
        lp_wait_power(0, 2, 20000, "self-refresh before the display read", seen);
      end else begin
        master[0].queue(make(0, lp_address(0, 1, 3, 0), 0));
        wait_port(0);
        wait_cycles(50);
      end
      disp = make(0, lp_address(0, 2, 9, 0), 0);
      disp.qos = 0;
      disp.lock = 0;
      master[0].queue(disp);
      while (disp.t_accept < 0) @(negedge sys.clk);
      for (int n = 0; n < 8; n++)
        for (int p = 1; p < 4; p++) begin
          pdc_burst b = make(0, lp_address(0, 8 + (n % 4), 100 + n, 2 * p), 0);
          b.qos = 15;
          b.lock = 0;
          flood.push_back(b);
          master[p].queue(b);
        end
      wait_idle(20000);
      latency = disp.t_done - disp.t_accept;
      disp_rd = -1;
      ahead = 0;
      foreach (lp_cmds[0][i]) begin
        lp_cmd_t e = lp_cmds[0][i];
        if (e.cycle < disp.t_accept || e.op != PDC_OP_RD) continue;
        if (e.bank == 2) begin
          disp_rd = e.cycle;
          break;
        end
        ahead++;
      end
      fw.write(PDC_REG_CTRL, 32'h0);
    endtask

    task test_lp_wake_qos();
      int ahead_sleep, ahead_awake, ahead_plain;
      longint lat_sleep, lat_awake, lat_plain;
      cfg.disp_crit_age = 100;
      lp_bring_up();
      set_backpressure(100, 0);
      lp_display_round(2, 1, ahead_sleep, lat_sleep);
      lp_display_round(0, 1, ahead_awake, lat_awake);
      lp_display_round(2, 0, ahead_plain, lat_plain);
      $display("display read: asleep with allowance %0d reads ahead, %0d cycles; awake %0d, %0d; asleep without display class %0d, %0d",
               ahead_sleep, lat_sleep, ahead_awake, lat_awake, ahead_plain, lat_plain);
      $display("PERF display_wake_latency_with_allowance %0d", lat_sleep);
      $display("PERF display_latency_awake %0d", lat_awake);
      $display("PERF display_wake_latency_without_display_class %0d", lat_plain);
      pdc_report::check(ahead_sleep <= 2, "lp",
                        "display read not critical at wake (wake latency not in its age)",
                        $sformatf("%0d flood reads ahead of it", ahead_sleep));
      pdc_report::check(lat_sleep <= lat_plain, "lp", "display read slower with the allowance",
                        $sformatf("%0d against %0d", lat_sleep, lat_plain));
    endtask

    // A switch with channel 1 in power-down, power-down with clock stop, self-refresh with
    // clock stop and deep sleep, channel 0 busy.
    task test_lp_switch_lowpower();
      string names[4] = '{"powerdown", "powerdown_clockstop", "selfrefresh_clockstop", "deepsleep"};
      int states[4] = '{1, 1, 3, 4};
      lp_bring_up();
      set_backpressure(100, 0);
      for (int s = 0; s < 4; s++) begin
        bit stop = 0, seen;
        longint first_cmd, first_column;
        cfg.pd_idle = (s < 2) ? 40 : 0;
        cfg.sr_idle = (s < 2) ? 0 : 300;
        cfg.clk_stop_en = (s == 1 || s == 2);
        fw.program_config();
        if (s == 3) fw.write(PDC_REG_CTRL, 32'(1 << PDC_CTRL_DEEP_SLEEP_LSB));
        fork
          lp_traffic(stop, 1, 3);
          begin
            lp_wait_power(1, states[s], 20000, {names[s], " before the switch"}, seen);
            if (s == 1)
              pdc_report::check(dfi[1].dfi_dram_clk_disable === 1'b1, "lp",
                                "device clock running in power-down with clock stop", "");
            sample_status();
            // A channel in deep sleep cannot be addressed before TXDSM after its DSX, which the
            // interface specification adds to the switch requirement for that case.
            lp_switch((set_point + 1) % 3, {"switch_", names[s]}, first_cmd, first_column, 20000, 1,
                      (s == 3) ? (sets[set_point].txdsm + 1) / 2 : 0);
            wait_cycles(500);
            stop = 1;
          end
        join
        if (s == 3) fw.write(PDC_REG_CTRL, 32'h0);
        cfg.pd_idle = 0;
        cfg.sr_idle = 0;
        cfg.clk_stop_en = 0;
        fw.program_config();
        foreach (master[p]) master[p].queue(make(p % 2, channel_address(1), 1));
        wait_idle(50000);
      end
    endtask

    // Earliest cycle of the init list's END on a channel: the ZQ latch that ends the list as the
    // device saw it, plus the WAIT entries after it. The fetch and decode cycles of those entries
    // are left out, so the grid points lie at or before the true ones.
    function longint lp_init_end(int ch);
      longint tail = 0;
      int last_op = -1, last_operand = -1;
      for (int i = cfg.list_init_start; i < cfg.list_init_start + cfg.list_init_len; i++) begin
        logic [31:0] entry = fw.cmd_list[i];
        if (entry[31:28] == PDC_CL_TYPE_END) break;
        if (entry[31:28] == PDC_CL_TYPE_CMD) begin
          last_op = entry[27:23];
          last_operand = entry[7:0];
          tail = 0;
        end
        if (entry[31:28] == PDC_CL_TYPE_WAIT) tail += entry[23:0];
      end
      pdc_report::check(last_op == PDC_OP_MPC && last_operand == PDC_MPC_ZQ_LATCH &&
                        dev[ch].zq_latch_count == 1, "lp", "init list not ended by its ZQ latch",
                        $sformatf("ch %0d last op %0d operand %h, %0d latches", ch, last_op,
                                  last_operand, dev[ch].zq_latch_count));
      return (dev[ch].last_zq_latch >> 1) + tail;
    endfunction

    // ZQ start and latch counts, ZQ starts on the grid of the init list's END, and MR4 codes
    // that scale the refresh rate of the controller
    task test_lp_zq_mr4();
      longint window = 30000;
      longint start;
      longint list_end[2];
      int zq_starts, zq_latches, refreshes[2][2];
      bit stop = 0;
      cfg.zq_interval = 4000;
      cfg.mr4_interval = 1000;
      // code 1 nominal, code 3 half the interval, code 0 twice the interval
      cfg.ref_rate = 32'h0000_1009;
      foreach (dev[c]) dev[c].rate_code = 1;
      lp_bring_up();
      foreach (list_end[c]) list_end[c] = lp_init_end(c);
      set_backpressure(100, 0);
      fork
        lp_traffic(stop, 3, 3);
        begin
          for (int phase = 0; phase < 2; phase++) begin
            if (phase == 1) begin
              foreach (dev[c]) dev[c].rate_code = 3;
              wait_cycles(3 * cfg.mr4_interval);
            end
            start = dfi[0].cycle;
            wait_cycles(int'(window));
            foreach (dev[c]) begin
              refreshes[phase][c] = lp_count_cmds(c, start, start + window, PDC_OP_REFPB) +
                                    16 * lp_count_cmds(c, start, start + window, PDC_OP_REFAB);
            end
          end
          stop = 1;
        end
      join
      wait_idle();
      for (int c = 0; c < 2; c++) begin
        real expected = real'(window) * 2.0 / real'(sets[0].trefipb);
        zq_starts = lp_count_cmds(c, 0, dfi[0].cycle, PDC_OP_MPC, -1, PDC_MPC_ZQ_START);
        zq_latches = lp_count_cmds(c, 0, dfi[0].cycle, PDC_OP_MPC, -1, PDC_MPC_ZQ_LATCH);
        $display("ch %0d: ZQ starts %0d latches %0d, MR4 reads %0d, per-bank refreshes %0d at code 1 and %0d at code 3, expected %0.1f and %0.1f",
                 c, zq_starts, zq_latches, dev[c].mrr_count[PDC_MR_REFRESH_RATE], refreshes[0][c],
                 refreshes[1][c], expected, 2.0 * expected);
        pdc_report::check(zq_starts >= 10 && zq_latches >= zq_starts - 1 && zq_latches <= zq_starts,
                          "lp", "periodic ZQ start and latch counts", $sformatf("ch %0d", c));
        pdc_report::check(refreshes[0][c] > 0.9 * expected && refreshes[0][c] < 1.1 * expected, "lp",
                          "refresh rate at the nominal MR4 code",
                          $sformatf("ch %0d %0d per-bank refreshes, expected %0.1f", c, refreshes[0][c], expected));
        pdc_report::check(refreshes[1][c] > 1.8 * expected && refreshes[1][c] < 2.2 * expected, "lp",
                          "refresh rate not doubled at MR4 code 3",
                          $sformatf("ch %0d %0d per-bank refreshes, expected %0.1f", c, refreshes[1][c],
                                    2.0 * expected));
      end

      // ZQ starts on the grid
      for (int c = 0; c < 2; c++) begin
        int next_slot = 1;
        longint late_min = cfg.zq_interval, late_max = -1;
        foreach (lp_cmds[c][i]) begin
          lp_cmd_t e = lp_cmds[c][i];
          longint since, grid, late;
          int slot;
          if (e.op != PDC_OP_MPC || (e.arg & 255) != PDC_MPC_ZQ_START) continue;
          since = e.cycle - list_end[c];
          slot = int'(since / cfg.zq_interval);
          grid = list_end[c] + longint'(next_slot) * cfg.zq_interval;
          late = e.cycle - grid;
          $display("ch %0d ZQ start %0d at cycle %0d, grid point %0d, %0d cycles after it", c,
                   next_slot, e.cycle, grid, late);
          pdc_report::check(slot >= next_slot, "lp", "ZQ start before its grid point",
                            $sformatf("seed %0d ch %0d start %0d at cycle %0d, expected at or after %0d",
                                      seed, c, next_slot, e.cycle, grid));
          pdc_report::check(slot <= next_slot, "lp", "ZQ start missing",
                            $sformatf("seed %0d ch %0d no start between %0d and %0d", seed, c, grid,
                                      grid + cfg.zq_interval));
          pdc_report::check(late <= LP_ZQ_LATE, "lp", "ZQ start late",
                            $sformatf("seed %0d ch %0d start %0d at cycle %0d, %0d cycles after %0d",
                                      seed, c, next_slot, e.cycle, late, grid));
          if (late < late_min) late_min = late;
          if (late > late_max) late_max = late;
          next_slot = (slot > next_slot) ? slot + 1 : next_slot + 1;
        end
        pdc_report::check(list_end[c] + longint'(next_slot) * cfg.zq_interval + LP_ZQ_LATE >= dfi[0].cycle,
                          "lp", "ZQ start missing",
                          $sformatf("seed %0d ch %0d %0d starts up to cycle %0d, init list END %0d",
                                    seed, c, next_slot - 1, dfi[0].cycle, list_end[c]));
        $display("ch %0d: %0d ZQ starts from the init list END at %0d, %0d to %0d cycles after their grid points",
                 c, next_slot - 1, list_end[c], late_min, late_max);
      end
    endtask

    task test_lp_mr4_alarm();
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
          lp_int_status(status);
          pdc_report::check(status[PDC_INT_STATUS_MR4_ALARM_MSB:PDC_INT_STATUS_MR4_ALARM_LSB] == 0, "lp",
                            "MR4 alarm at code 1", $sformatf("INT_STATUS %h", status));
          dev[1].rate_code = 6;
          lp_wait_int(PDC_INT_STATUS_MR4_ALARM_LSB + 1, 5000, "MR4_ALARM of channel 1", seen);
          lp_int_status(status);
          pdc_report::check(!status[PDC_INT_STATUS_MR4_ALARM_LSB], "lp", "MR4 alarm on channel 0",
                            $sformatf("INT_STATUS %h", status));
          pdc_report::check(sys.irq === 1'b1, "lp", "irq low with MR4_ALARM", "");
          dev[1].rate_code = 1;
          wait_cycles(3 * cfg.mr4_interval);
          fw.clear_interrupts(status);
          stop = 1;
        end
      join
      wait_idle();
    endtask

    // Oscillator readouts stable on channel 1, drifting past the threshold on channel 0
    task test_lp_osc_retrain();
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
          lp_int_status(status);
          pdc_report::check(status[PDC_INT_STATUS_OSC_DRIFT_MSB:PDC_INT_STATUS_OSC_DRIFT_LSB] == 0 &&
                            !status[PDC_INT_STATUS_RETRAIN_DONE_LSB], "lp",
                            "drift flagged with stable readouts", $sformatf("INT_STATUS %h", status));
          pdc_report::check(dev[0].osc_start_count >= 2, "lp", "no oscillator runs",
                            $sformatf("%0d", dev[0].osc_start_count));
          trainings = phy[0].ctrlupd_count;
          dev[0].osc_count = 16'h0800 + 16'd300;
          lp_wait_int(PDC_INT_STATUS_RETRAIN_DONE_LSB, 8000, "retraining after oscillator drift", seen);
          lp_int_status(status);
          pdc_report::check(status[PDC_INT_STATUS_OSC_DRIFT_LSB] && !status[PDC_INT_STATUS_OSC_DRIFT_LSB + 1],
                            "lp", "OSC_DRIFT bits after drift on channel 0", $sformatf("INT_STATUS %h", status));
          pdc_report::check(phy[0].ctrlupd_count > trainings, "lp", "no training handshake after drift", "");
          fw.clear_interrupts(status);
          stop = 1;
        end
      join
      wait_idle();
    endtask

    // the init list after each controller reset, with traffic in between
    task test_lp_reset_list();
      lp_bring_up();
      set_backpressure(90, 10);
      for (int round = 0; round < 3; round++) begin
        int mrw[2], zq[2], inits[2];
        longint released;
        random_traffic(30);
        if (round != 0) wait_cycles($urandom_range(800, 100));
        foreach (dev[c]) begin
          mrw[c] = dev[c].op_count[PDC_OP_MRW1];
          zq[c] = dev[c].zq_latch_count;
          inits[c] = phy[c].init_count;
        end
        reset_controller(5);
        released = dfi[0].cycle;
        init_firmware();
        fw.write(PDC_REG_INT_ENABLE, LP_INT_ALL);
        foreach (dev[c]) begin
          $display("reset %0d ch %0d: reset pin low %0d high %0d, MRW %0d, ZQ latch %0d, init handshakes %0d",
                   round, c, dev[c].reset_low_cycle, dev[c].reset_high_cycle,
                   dev[c].op_count[PDC_OP_MRW1] - mrw[c], dev[c].zq_latch_count - zq[c],
                   phy[c].init_count - inits[c]);
          pdc_report::check(dev[c].reset_high_cycle > released && dev[c].op_count[PDC_OP_MRW1] - mrw[c] == 4 &&
                            dev[c].zq_latch_count - zq[c] == 1 && phy[c].init_count - inits[c] == 1,
                            "lp", "power-up list after a controller reset", $sformatf("round %0d ch %0d", round, c));
        end
        random_traffic(30);
        wait_idle();
      end
    endtask

    // The PHY loses the data of one periodic MR4 read on channel 0.
    task test_lp_mrr_timeout();
      logic [31:0] status;
      longint blocked_at;
      bit stop = 0, seen;
      cfg.mr4_interval = 600;
      lp_bring_up();
      fw.write(LP_REG_MAINT_MRR, 300);
      set_backpressure(100, 0);
      fork
        lp_traffic(stop, 3, 3);
        begin
          wait_cycles(2000);
          phy[0].mrr_drop = 1;
          lp_wait_int(LP_INT_MRR_TIMEOUT, 5000, "MRR_TIMEOUT after lost MRR data", seen);
          blocked_at = dfi[0].cycle;
          stop = 1;
        end
      join
      lp_status(status);
      pdc_report::check(status[PDC_STATUS_CH_BLOCKED_LSB], "lp", "channel not blocked after an MRR timeout",
                        $sformatf("STATUS %h", status));
      pdc_report::check(phy[0].mrr_dropped == 2, "lp", "MRR data not dropped", "");
      wait_cycles(2000);
      pdc_report::check(lp_count_all(0, blocked_at + 20, dfi[0].cycle) == 0, "lp",
                        "commands on channel 0 after the MRR timeout", "");
      lp_refused_switch("MRR timeout");
      lp_recover();
      random_traffic(40);
      wait_idle();
    endtask

    // An init list whose last entry before END is an MRR, with channel 0's data lost.
    task test_lp_mrr_timeout_list();
      logic [31:0] status, list_status;
      int length = 0;
      longint blocked_at;
      bit seen;
      lp_bring_up();
      set_backpressure(100, 0);
      random_traffic(20);
      wait_idle();

      for (int i = 0; i < cfg.list_init_len - 1; i++)
        fw.write(PDC_REG_CMD_LIST + 12'(4 * (lp_list_free + length++)), fw.cmd_list[cfg.list_init_start + i]);
      fw.write(PDC_REG_CMD_LIST + 12'(4 * (lp_list_free + length++)), fw.cl_cmd(PDC_OP_MRR, 5, 0));
      fw.write(PDC_REG_CMD_LIST + 12'(4 * (lp_list_free + length++)), lp_end());
      fw.write(PDC_REG_LIST_INIT, 32'(lp_list_free) | (32'(length) << 8));
      fw.write(LP_REG_MAINT_MRR, 300);
      fw.clear_interrupts(status);
      phy[0].mrr_drop = 1;
      fw.write(PDC_REG_CTRL, 32'h1);
      lp_wait_int(LP_INT_MRR_TIMEOUT, 8000, "MRR_TIMEOUT for a list MRR", seen);
      blocked_at = dfi[0].cycle;
      fw.read(PDC_REG_LIST_STATUS, list_status);
      lp_int_status(status);
      $display("list MRR timeout: LIST_STATUS %h INT_STATUS %h at cycle %0d", list_status, status, blocked_at);
      pdc_report::check(phy[0].mrr_dropped == 2, "lp", "list MRR data not dropped", "");
      pdc_report::check(list_status[11:8] == 5 && !status[PDC_INT_STATUS_LIST_ERR_LSB], "lp",
                        "list status after an MRR timeout", $sformatf("LIST_STATUS %h INT_STATUS %h",
                                                                      list_status, status));
      lp_status(status);
      pdc_report::check(status[PDC_STATUS_CH_BLOCKED_LSB], "lp", "channels not blocked after a list MRR timeout",
                        $sformatf("STATUS %h", status));
      foreach (master[p]) master[p].queue(make(p % 2, channel_address(p / 2), 1));
      wait_cycles(2000);
      for (int c = 0; c < 2; c++)
        pdc_report::check(lp_count_all(c, blocked_at + 20, dfi[0].cycle) == 0, "lp",
                          "commands after a list MRR timeout", $sformatf("ch %0d", c));
      lp_recover();
      random_traffic(30);
      wait_idle();
    endtask

    // DISP_TOLERANCE against the wake latency of each state at set point 0: power-down
    // ceil(TXP / 2), self-refresh ceil(TXSR / 2), deep sleep that plus ceil(TXDSM / 2) + 4.
    task lp_tolerance_round(int tolerance, int state, bit deep, bit expect_entry, output bit reached);
      logic [31:0] status;
      reached = 0;
      cfg.disp_tolerance = tolerance;
      cfg.pd_idle = (state == 1) ? 60 : 0;
      cfg.sr_idle = (state != 1) ? 300 : 0;
      fw.program_config();
      fw.write(PDC_REG_CTRL, deep ? 32'(1 << PDC_CTRL_DEEP_SLEEP_LSB) : 32'h0);
      random_traffic(6);
      wait_idle();
      repeat (40) begin
        lp_status(status);
        if (status[11:8] == state) reached = 1;
        if (reached) break;
        wait_cycles(50);
      end
      $display("DISP_TOLERANCE %0d, state %0d: %s, STATUS %h", tolerance, state,
               reached ? "entered" : "not entered", status);
      pdc_report::check(reached == expect_entry, "lp",
                        expect_entry ? "state within DISP_TOLERANCE not entered" : "state beyond DISP_TOLERANCE entered",
                        $sformatf("tolerance %0d state %0d STATUS %h", tolerance, state, status));
      fw.write(PDC_REG_CTRL, 32'h0);
      master[0].queue(make(0, channel_address(0), 1));
      wait_idle();
    endtask

    task test_lp_disp_tolerance();
      pdc_timing tm = sets[0];
      int pd_latency = (tm.txp + 1) / 2;
      int sr_latency = (tm.txsr + 1) / 2;
      int ds_latency = sr_latency + (tm.txdsm + 1) / 2 + 4;
      bit reached;
      cfg.disp_ports = 1;
      lp_bring_up();
      set_backpressure(100, 0);
      $display("wake latencies: power-down %0d, self-refresh %0d, deep sleep %0d", pd_latency, sr_latency,
               ds_latency);
      lp_tolerance_round(pd_latency - 1, 1, 0, 0, reached);
      lp_tolerance_round(pd_latency, 1, 0, 1, reached);
      lp_tolerance_round(sr_latency - 1, 2, 0, 0, reached);
      lp_tolerance_round(sr_latency, 2, 0, 1, reached);

      // where the design puts the self-refresh limit, for the report
      for (int extra = 1; extra <= 16 && !reached; extra *= 2) begin
        lp_tolerance_round(sr_latency + extra, 2, 0, 1, reached);
      end

      lp_tolerance_round(ds_latency - 1, 4, 1, 0, reached);
      lp_tolerance_round(ds_latency, 4, 1, 1, reached);
      cfg.disp_tolerance = 12'hfff;
      cfg.sr_idle = 0;
      cfg.pd_idle = 0;
      fw.program_config();
    endtask

    // long bursts on both channels, PHY updates requested while data moves
    task test_lp_phyupd_midburst();
      int updates[2];
      lp_bring_up();
      set_backpressure(100, 0);
      foreach (phy[c]) updates[c] = phy[c].phyupd_count;
      fork
        for (int n = 0; n < 40; n++) begin
          foreach (master[p]) master[p].queue(make(n % 3 == 0, (34'(p) << 22) + (34'(n) << 12), 127));
          while (master[0].pending() > 6) @(negedge sys.clk);
        end
        repeat (16) begin
          int c = $urandom_range(1);
          wait_cycles($urandom_range(600, 200));
          phy[c].request_update();
          lp_wait_update(c);
          $display("ch %0d PHY update: req %0d ack %0d (%0d cycles)", c, phy[c].upd_req_cycle,
                   phy[c].upd_ack_cycle, phy[c].upd_ack_cycle - phy[c].upd_req_cycle);
        end
      join
      wait_idle();
      foreach (phy[c]) begin
        $display("phy%0d: %0d updates, %0d raised with data in flight", c, phy[c].phyupd_count - updates[c],
                 phy[c].phyupd_midburst);
        pdc_report::check(phy[c].phyupd_midburst > 0, "lp", "no update raised mid-burst", $sformatf("ch %0d", c));
      end
    endtask

    // PHY updates in self-refresh and in power-down are acknowledged within 4 cycles
    task test_lp_phyupd_lowpower();
      int states[2] = '{2, 1};
      lp_bring_up();
      set_backpressure(100, 0);
      for (int s = 0; s < 2; s++) begin
        bit stop = 0, seen;
        cfg.pd_idle = (s == 1) ? 40 : 0;
        fw.program_config();
        if (s == 0) fw.write(PDC_REG_CTRL, 32'(1 << PDC_CTRL_SR_REQ_LSB));
        master[0].queue(make(0, channel_address(1), 1));
        wait_port(0);
        fork
          lp_traffic(stop, 1, 3, 1, 3);
          begin
            repeat (3) begin
              lp_wait_power(1, states[s], 20000, "low-power state for the update", seen);
              phy[1].request_update_now();
              lp_wait_update(1);
              $display("state %0d PHY update: req %0d ack %0d, device %s", states[s], phy[1].upd_req_cycle,
                       phy[1].upd_ack_cycle, dev[1].state.name());
              pdc_report::check(phy[1].upd_ack_cycle - phy[1].upd_req_cycle <= 4, "lp",
                                "PHY update in low power not acknowledged at once",
                                $sformatf("%0d cycles", phy[1].upd_ack_cycle - phy[1].upd_req_cycle));
              master[0].queue(make(0, channel_address(1), 1));
              wait_port(0);
            end
            stop = 1;
          end
        join
        cfg.pd_idle = 0;
        fw.program_config();
        fw.write(PDC_REG_CTRL, 32'h0);
        wait_idle();
      end
    endtask

    // Idle timers written while the channels are already idle, then self-refresh from
    // PWR_SR_IDLE after traffic at every set point.
    task test_lp_sr_idle();
      bit seen;
      lp_bring_up();
      set_backpressure(100, 0);

      // no traffic at all since the init list
      cfg.sr_idle = 300;
      fw.program_config();
      for (int c = 0; c < 2; c++)
        lp_wait_power(c, 2, 5000, "self-refresh before any traffic", seen);
      cfg.sr_idle = 0;
      fw.program_config();
      random_traffic(10);
      wait_idle();
      wait_cycles(2000);
      for (int state = 1; state <= 2; state++) begin
        cfg.pd_idle = (state == 1) ? 60 : 0;
        cfg.sr_idle = (state == 2) ? 300 : 0;
        fw.program_config();
        for (int c = 0; c < 2; c++)
          lp_wait_power(c, state, 3000, "idle timer written while the channel is idle", seen);
        master[0].queue(make(0, channel_address(0), 1));
        master[1].queue(make(0, channel_address(1), 1));
        wait_idle();
      end
      cfg.pd_idle = 0;
      cfg.sr_idle = 300;
      fw.program_config();

      // a display port whose tolerance allows self-refresh
      cfg.disp_ports = 1;
      fw.program_config();
      random_traffic(10);
      wait_idle();
      for (int c = 0; c < 2; c++)
        lp_wait_power(c, 2, 5000, "self-refresh with a display port and DISP_TOLERANCE 0xfff", seen);
      cfg.disp_ports = 0;
      fw.program_config();

      for (int round = 0; round < 3; round++) begin
        longint first_cmd, first_column;
        random_traffic(20);
        wait_idle();
        for (int c = 0; c < 2; c++) begin
          longint start = dfi[0].cycle;
          lp_wait_power(c, 2, 20000, "self-refresh from PWR_SR_IDLE with both channels idle", seen);
          if (seen) $display("set point %0d ch %0d: self-refresh %0d cycles after traffic", set_point, c,
                             dfi[0].cycle - start);
        end
        sample_status();
        lp_switch((set_point + 1) % 3, "sr_idle_switch", first_cmd, first_column, 20000, 0);
      end
      cfg.sr_idle = 0;
      fw.program_config();
      random_traffic(20);
      wait_idle();
    endtask

    // The PHY holds its update request past PHY_TIMEOUT.
    task test_lp_phyupd_stuck();
      logic [31:0] status;
      longint blocked_at;
      bit stop = 0, seen;
      cfg.phy_timeout = 500;
      lp_bring_up();
      set_backpressure(100, 0);
      fork
        lp_traffic(stop, 3, 3);
        begin
          wait_cycles(1000);
          phy[0].ack_stuck_ok = 1;
          phy[0].hold_next_update(1500);
          phy[0].request_update_now();
          lp_wait_int(PDC_INT_STATUS_PHY_TIMEOUT_LSB, 5000, "PHY_TIMEOUT for an update held too long", seen);
          blocked_at = dfi[0].cycle;
          $display("update held: req %0d ack %0d, timeout seen %0d", phy[0].upd_req_cycle,
                   phy[0].upd_ack_cycle, blocked_at);
          pdc_report::check(blocked_at >= phy[0].upd_ack_cycle + cfg.phy_timeout, "lp",
                            "PHY_TIMEOUT before the bound", $sformatf("ack %0d", phy[0].upd_ack_cycle));
          stop = 1;
        end
      join
      lp_status(status);
      pdc_report::check(status[PDC_STATUS_CH_BLOCKED_LSB], "lp", "channel not blocked after the update timeout",
                        $sformatf("STATUS %h", status));
      while (phy[0].upd_drop_cycle < 0) @(negedge sys.clk);
      wait_cycles(200);
      pdc_report::check(dfi[0].dfi_phyupd_ack === 1'b1, "lp", "acknowledge not held after the timeout", "");
      pdc_report::check(lp_count_all(0, blocked_at, dfi[0].cycle) == 0, "lp",
                        "commands on channel 0 after the update timeout", "");
      lp_recover();
      random_traffic(40);
      wait_idle();
    endtask

    // A retraining list that leaves dfi_reset_n low while traffic waits, then a good list.
    task test_lp_reset_pin();
      logic [31:0] status, list_status;
      pdc_burst waiting[$];
      int done_before;
      bit seen;
      lp_bring_up();
      set_backpressure(100, 0);
      random_traffic(20);
      wait_idle();

      lp_program_retrain('{fw.cl_pin(0), fw.cl_wait(30), lp_end()});
      fw.write(PDC_REG_CTRL, 32'(1 << PDC_CTRL_RETRAIN_REQ_LSB));
      lp_wait_int(PDC_INT_STATUS_LIST_ERR_LSB, 5000, "LIST_ERR for a list that leaves the pin low", seen);
      fw.read(PDC_REG_LIST_STATUS, list_status);
      $display("list with the pin low: LIST_STATUS %h, ERR_CODE %0d", list_status, list_status[11:8]);
      pdc_report::check(list_status[11:8] == 4, "lp", "list error code for the pin left low is not 4",
                        $sformatf("LIST_STATUS %h", list_status));
      lp_int_status(status);
      pdc_report::check(!status[PDC_INT_STATUS_RETRAIN_DONE_LSB], "lp", "RETRAIN_DONE with the pin left low",
                        $sformatf("INT_STATUS %h", status));
      lp_refused_switch("reset pin low");
      pdc_report::check(dfi[0].dfi_reset_n === 1'b0 && dfi[1].dfi_reset_n === 1'b0, "lp",
                        "reset pin not low after the list", "");

      // traffic waits with the pin low
      foreach (master[p]) begin
        pdc_burst b = make(p % 2, channel_address(p / 2), 1);
        waiting.push_back(b);
        master[p].queue(b);
      end
      wait_cycles(3000);
      foreach (waiting[i])
        pdc_report::check(waiting[i].t_done < 0 || waiting[i].write, "lp",
                          "read completed with the reset pin low", waiting[i].sprint());

      // the init list raises the pin and brings the devices back
      fw.clear_interrupts(status);
      fw.write(PDC_REG_CTRL, 32'h1);
      lp_wait_int(PDC_INT_STATUS_LIST_DONE_LSB, 10000, "init list after the pin was left low", seen);
      foreach (dev[c]) dev[c].set_initialized();
      wait_idle(20000);
      lp_int_status(status);
      pdc_report::check(!status[PDC_INT_STATUS_LIST_ERR_LSB], "lp", "LIST_ERR after the good list",
                        $sformatf("INT_STATUS %h", status));
      fw.clear_interrupts(status);
      random_traffic(30);
      wait_idle();
    endtask

    // every command of channel 0 with its command clock
    limits_cmd_t arrival_log[$];
    bit arrival_monitor_on;

    task arrival_start_monitor();
      if (arrival_monitor_on) return;
      arrival_monitor_on = 1;
      fork
        forever begin
          @(negedge sys.clk);
          if (dfi[0].dfi_cmd_valid_ph0 === 1'b1)
            arrival_log.push_back(limits_cmd_t'{2 * dfi[0].cycle, int'(dfi[0].dfi_cmd_op_ph0)});
          if (dfi[0].dfi_cmd_valid_ph1 === 1'b1)
            arrival_log.push_back(limits_cmd_t'{2 * dfi[0].cycle + 1, int'(dfi[0].dfi_cmd_op_ph1)});
        end
      join_none
    endtask

    // first command of channel 0 after a clock, with its opcode
    function longint arrival_next_any(longint after, output int op);
      op = -1;
      for (int i = arrival_log.size() - 1; i >= 0; i--) begin
        if (arrival_log[i].clock <= after) begin
          if (i + 1 < arrival_log.size()) begin
            op = arrival_log[i + 1].op;
            return arrival_log[i + 1].clock;
          end
          return -1;
        end
      end
      return -1;
    endfunction

    typedef struct {
      longint handshake;
      longint address_handshake;
      longint arrival;
      longint entry;
      longint exit;
      longint after_exit;
      int after_op;
      longint column;
      int early_beats;
    } arrival_round_t;

    // One round on channel 0. A read on port 1 wakes the channel and empties it again, and the
    // probe request follows on port 0 a delay after that read's column command. Kind 0 is a
    // one-beat read, kind 1 a line write whose AW goes before its W beats, kind 2 one whose W
    // beats all go before its AW. A delay below zero sends no probe.
    task arrival_round(int kind, int delay, int entry_op, int exit_op, output longint trigger,
                       output arrival_round_t r);
      pdc_burst first, probe;
      longint from = 2 * dfi[0].cycle;
      int waited = 0;
      r = '{-1, -1, -1, -1, -1, -1, -1, -1, 0};
      first = make(0, lp_address(0, 1, 5, 0), 0);
      first.qos = 0;
      first.lock = 0;
      master[1].queue(first);
      while (limits_next(0, from, PDC_OP_RD) < 0) @(negedge sys.clk);
      trigger = limits_next(0, from, PDC_OP_RD);

      if (delay < 0) begin
        while (limits_next(0, trigger, entry_op) < 0 && waited++ < 4000) @(negedge sys.clk);
        r.entry = limits_next(0, trigger, entry_op);
        wait_idle();
        return;
      end

      wait_cycles(delay);
      probe = make(kind != 0, lp_address(0, 2, 9, 0), kind == 0 ? 0 : 1);
      probe.qos = 0;
      probe.lock = 0;
      if (kind == 1) master[0].w_gap_pct = 100;
      if (kind == 2) master[0].aw_gap_pct = 100;
      master[0].queue(probe);
      if (kind == 1) begin
        while (probe.t_accept < 0) @(negedge sys.clk);
        master[0].w_gap_pct = 0;
      end
      // The port may hold WREADY until the AW, so the AW is let go after 8 cycles at most.
      if (kind == 2) begin
        for (int held = 0; probe.w_sent <= probe.len && held < 8; held++) @(negedge sys.clk);
        r.early_beats = probe.w_sent;
        master[0].aw_gap_pct = 0;
      end
      wait_port(0);
      wait_idle();

      // A write can end its burst before its column command goes, so we wait for the column.
      r.column = (kind == 0) ? limits_next(0, trigger + 1, PDC_OP_RD)
                             : limits_next(0, trigger + 1, PDC_OP_WR, PDC_OP_MWR);
      while (r.column < 0 && waited++ < 4000) begin
        @(negedge sys.clk);
        r.column = limits_next(0, trigger + 1, PDC_OP_WR, PDC_OP_MWR);
      end
      pdc_report::check(r.column >= 0, "lp", "no column command for the request",
                        $sformatf("kind %0d, delay %0d", kind, delay));

      r.address_handshake = probe.t_accept - 1;
      // The testbench stamps a handshake with the cycle after the rising edge that takes it.
      if (kind == 0) begin
        r.handshake = probe.t_accept - 1;
        r.arrival = r.handshake + 5;
      end else begin
        r.handshake = probe.w_time[$] - 1;
        r.arrival = r.handshake + 1;
      end
      r.entry = limits_next(0, trigger, entry_op);
      if (r.entry > r.column) r.entry = -1;
      if (r.entry >= 0) begin
        r.exit = limits_next(0, r.entry, exit_op);
        r.after_exit = arrival_next_any(r.exit, r.after_op);
      end
    endtask

    task arrival_wait_state();
      int waited = 0;
      while (dev[0].state != DEV_PD && waited++ < 4000) @(negedge sys.clk);
      pdc_report::check(dev[0].state == DEV_PD, "lp", "channel 0 not back in power-down",
                        dev[0].state.name());
    endtask

    // One request swept across the PDE at one TCKE, checked against the arrival rule of the
    // specification. Returns the number of rounds that differ from it.
    task arrival_sweep(int kind, int tcke, output int wrong);
      string names[3] = '{"read", "write_aw_first", "write_w_first"};
      int entry_op = PDC_OP_PDE;
      int exit_op = PDC_OP_PDX;
      longint trigger, span;
      arrival_round_t r;
      bit covered[int];
      int hold = (kind == 2) ? 8 : 0;
      wrong = 0;

      // Entry clock without a request, counted from the waking read's column. The first round
      // after a reset starts from another state, so we take the second.
      arrival_round(kind, -1, entry_op, exit_op, trigger, r);
      arrival_wait_state();
      arrival_round(kind, -1, entry_op, exit_op, trigger, r);
      pdc_report::check(r.entry >= 0, "lp", "no low-power entry without a request",
                        $sformatf("%s TCKE %0d", names[kind], tcke));
      if (r.entry < 0) begin
        wrong++;
        return;
      end
      span = r.entry - trigger;
      arrival_wait_state();

      for (int delay = int'(span / 2) - 18 - hold; delay <= int'(span / 2) + 10 - hold; delay++) begin
        longint entry, exit, offset;
        bit abort;
        arrival_round(kind, delay, entry_op, exit_op, trigger, r);
        entry = trigger + span;
        offset = r.arrival - entry / 2;
        abort = r.arrival <= entry / 2 - 4;
        exit = (entry + tcke > 2 * (r.arrival + 4)) ? entry + tcke : 2 * (r.arrival + 4);
        covered[int'(offset)] = 1;
        $display("%s tcke %0d: address %0d handshake %0d, entry due %0d.%0d, arrival rule %0d, seen entry %0d.%0d exit %0d.%0d (%0d nCK) next %s at %0d.%0d column %0d.%0d, W beats before AW %0d",
                 names[kind], tcke, r.address_handshake - entry / 2,
                 r.handshake - entry / 2, entry / 2, entry % 2, offset,
                 r.entry < 0 ? -1 : r.entry / 2 - entry / 2, r.entry % 2,
                 r.exit < 0 ? -1 : r.exit / 2 - entry / 2, r.exit % 2, r.exit - r.entry,
                 r.after_op < 0 ? "none" : pdc_dev_model::op_name(r.after_op),
                 r.after_exit / 2 - entry / 2, r.after_exit % 2, r.column / 2 - entry / 2, r.column % 2, r.early_beats);
        if (abort && r.entry >= 0 || !abort && r.entry != entry || !abort && r.exit != exit) begin
          wrong++;
          pdc_report::error("lp", "power-down entry or PDX against the arrival of a request",
                            $sformatf("%s TCKE %0d: handshake %0d cycles from the PDE, expected %s, seen PDE %0d PDX %0d nCK",
                                      names[kind], tcke, r.handshake - entry / 2,
                                      abort ? "abort" : $sformatf("PDE %0d PDX %0d nCK", entry, exit),
                                      r.entry, r.exit));
        end
        arrival_wait_state();
      end

      // the abort boundary and the PDX boundary, and one arrival on each side of both
      for (int offset = -5; offset <= (tcke + 1) / 2 - 2; offset++)
        pdc_report::check(covered.exists(offset), "lp", "arrival sweep missed an offset",
                          $sformatf("%s TCKE %0d: arrival %0d cycles from the PDE", names[kind],
                                    tcke, offset));
    endtask

    // A read and two line writes swept across the PDE at TCKE 8 and 21, refresh off.
    task test_lp_arrival();
      int tckes[2] = '{8, 21};
      int wrong;
      cfg.ref_en = 0;
      cfg.ref_rate = 32'h0000_000b;
      cfg.pd_idle = 40;
      cfg.sr_idle = 0;
      foreach (tckes[t]) begin
        sets[0].tcke = tckes[t];
        if (t == 0) lp_bring_up();
        else begin
          reset_controller(8);
          init_firmware();
        end
        limits_start_monitor();
        arrival_start_monitor();
        set_backpressure(100, 0);
        for (int kind = 0; kind < 3; kind++) begin
          arrival_sweep(kind, tckes[t], wrong);
          $display("power-down, kind %0d, TCKE %0d: %0d rounds off the rule", kind, tckes[t], wrong);
        end
      end
    endtask

    // A DSE that waits an odd TXDSM after a DSX in phase 0 goes in phase 1, and a read then
    // wakes the channel at once. Every other round a TIMING_LOAD lands in deep sleep with a
    // longer odd TXDSM. That spacing still runs from the earlier DSX, so it binds the wake DSX
    // but not the DSE that went before it, and its end falls in phase 1 of a cycle.
    task test_lp_dsx_phase();
      int txdsm = 2813;
      int rounds = 4;
      int bank, landed_within = 0;
      pdc_timing longer;
      sets[0].txdsm = txdsm;
      lp_bring_up();
      cover_start_monitor();
      set_backpressure(100, 0);
      random_traffic(10);
      wait_idle();

      // spare bank with the longer TXDSM
      bank = (set_point + 1) % 3;
      longer = sets[set_point].copy();
      longer.txdsm = 2 * txdsm + 1;

      for (int round = 0; round < rounds; round++) begin
        bit load = round % 2;
        int dsx_count[2];
        longint dsx_clock[2], dse_clock[2], wake_clock[2];
        longint landed = -1;
        int needed = load ? longer.txdsm : txdsm;
        logic [31:0] data;

        // deep sleep, DSX back to self-refresh, and DSE again at TXDSM
        fw.write(PDC_REG_CTRL, 32'(1 << PDC_CTRL_DEEP_SLEEP_LSB) | 32'(1 << PDC_CTRL_SR_REQ_LSB));
        while (dev[0].state != DEV_DS || dev[1].state != DEV_DS) @(negedge sys.clk);
        fw.write(PDC_REG_CTRL, 32'(1 << PDC_CTRL_SR_REQ_LSB));
        while (dev[0].state != DEV_SR || dev[1].state != DEV_SR) @(negedge sys.clk);
        foreach (dev[c]) dsx_clock[c] = cover_clock[c][PDC_OP_DSX][$];
        fw.write(PDC_REG_CTRL, 32'(1 << PDC_CTRL_DEEP_SLEEP_LSB) | 32'(1 << PDC_CTRL_SR_REQ_LSB));
        while (dev[0].state != DEV_DS || dev[1].state != DEV_DS) @(negedge sys.clk);
        foreach (dev[c]) begin
          dse_clock[c] = cover_clock[c][PDC_OP_DSE][$];
          dsx_count[c] = cover_clock[c][PDC_OP_DSX].size();
          pdc_report::check(dse_clock[c] - dsx_clock[c] == txdsm, "lp", "DSE not at TXDSM after the DSX",
                            $sformatf("ch %0d round %0d: %0d nCK", c, round, dse_clock[c] - dsx_clock[c]));
        end

        // longer TXDSM put in force in deep sleep
        if (load) begin
          for (int i = 0; i < PDC_TIMING_WORDS; i++)
            fw.write(PDC_REG_TBANK0 + 12'(PDC_TIMING_STRIDE * bank + 4 * i), longer.word(i));
          fw.write(PDC_REG_CTRL, 32'(1 << PDC_CTRL_DEEP_SLEEP_LSB) | 32'(1 << PDC_CTRL_SR_REQ_LSB) |
                                 32'(1 << PDC_CTRL_TIMING_LOAD_LSB) | 32'(bank << PDC_CTRL_LOAD_SEL_LSB));
          fw.wait_status(PDC_STATUS_LOAD_PENDING_LSB, 1, 0, "LOAD_PENDING low in deep sleep");
          fw.read(PDC_REG_TACTIVE + 12'(4 * 8), data);
          landed = 2 * dfi[0].cycle;
          pdc_report::check(data[31:16] == longer.txdsm, "lp", "TIMING_LOAD did not put its set in force",
                            $sformatf("TXDSM %0d", data[31:16]));
          foreach (dev[c]) dev[c].load_timing(longer);
          if (landed < dsx_clock[0] + longer.txdsm && landed < dsx_clock[1] + longer.txdsm) landed_within++;
        end

        // wake both channels by a read
        foreach (dev[c]) master[c].queue(make(0, channel_address(c), 1));
        fw.write(PDC_REG_CTRL, 32'h0);
        wait_idle();
        foreach (dev[c]) begin
          pdc_report::check(cover_clock[c][PDC_OP_DSX].size() == dsx_count[c] + 1, "lp",
                            "no DSX for a read in deep sleep", $sformatf("ch %0d round %0d", c, round));
          wake_clock[c] = cover_clock[c][PDC_OP_DSX][$];
          $display("round %0d ch %0d: DSX at nCK %0d, DSE %0d nCK later in phase %0d, wake DSX %0d nCK after the DSX in phase %0d, TXDSM %0d%s",
                   round, c, dsx_clock[c], dse_clock[c] - dsx_clock[c], dse_clock[c] % 2,
                   wake_clock[c] - dsx_clock[c], wake_clock[c] % 2, needed,
                   load ? $sformatf(", load seen %0d nCK after the DSX", landed - dsx_clock[c]) : "");
          pdc_report::check(wake_clock[c] - dsx_clock[c] >= needed, "lp", "wake DSX within TXDSM of the DSX",
                            $sformatf("ch %0d round %0d: %0d nCK, TXDSM %0d", c, round,
                                      wake_clock[c] - dsx_clock[c], needed));
        end

        // plain bank and set back
        if (load) begin
          for (int i = 0; i < PDC_TIMING_WORDS; i++)
            fw.write(PDC_REG_TBANK0 + 12'(PDC_TIMING_STRIDE * bank + 4 * i), sets[bank].word(i));
          fw.write(PDC_REG_CTRL, 32'(1 << PDC_CTRL_TIMING_LOAD_LSB) | 32'(set_point << PDC_CTRL_LOAD_SEL_LSB));
          fw.wait_status(PDC_STATUS_LOAD_PENDING_LSB, 1, 0, "LOAD_PENDING low");
          foreach (dev[c]) dev[c].load_timing(null);
        end
        random_traffic(6);
        wait_idle();
      end

      $display("DSE: %0d in phase 0, %0d in phase 1", cover_count(PDC_OP_DSE, 0), cover_count(PDC_OP_DSE, 1));
      $display("DSX: %0d in phase 0, %0d in phase 1", cover_count(PDC_OP_DSX, 0), cover_count(PDC_OP_DSX, 1));
      pdc_report::check(landed_within == rounds / 2, "lp", "TIMING_LOAD not within the longer TXDSM of the DSX",
                        $sformatf("%0d of %0d loads", landed_within, rounds / 2));
    endtask
