// Timing and refresh settings at the edge of their range, included in pdc_top_env

    task run_limits_test(string name, output bit found);
      found = 1;
      case (name)
        "top_limits_tccdl": test_limits_tccdl();
        "top_limits_mr4_starved": test_limits_mr4_starved();
        "top_limits_phyupd_starved": test_limits_phyupd_starved();
        "top_limits_pdx_wake": test_limits_pdx_wake();
        "top_limits_timing_load": test_limits_timing_load();
        default: found = 0;
      endcase
    endtask

    // entry and exit commands and data columns with their command clocks
    typedef struct {
      longint clock;
      int op;
    } limits_cmd_t;

    limits_cmd_t limits_log[2][$];
    bit limits_monitor_on;
    logic [33:0] limits_lines[$];

    static function bit limits_logged(int op);
      return op == PDC_OP_RD || op == PDC_OP_WR || op == PDC_OP_MWR || op == PDC_OP_PDE ||
             op == PDC_OP_PDX || op == PDC_OP_SRE || op == PDC_OP_SRX || op == PDC_OP_DSE ||
             op == PDC_OP_DSX || op == PDC_OP_PREAB;
    endfunction

    task limits_start_monitor();
      if (limits_monitor_on) return;
      limits_monitor_on = 1;
      fork
        forever begin
          @(negedge sys.clk);
          for (int c = 0; c < 2; c++) begin
            longint clock = 2 * dfi[c].cycle;
            if (dfi[c].dfi_cmd_valid_ph0 === 1'b1 && limits_logged(dfi[c].dfi_cmd_op_ph0))
              limits_log[c].push_back(limits_cmd_t'{clock, int'(dfi[c].dfi_cmd_op_ph0)});
            if (dfi[c].dfi_cmd_valid_ph1 === 1'b1 && limits_logged(dfi[c].dfi_cmd_op_ph1))
              limits_log[c].push_back(limits_cmd_t'{clock + 1, int'(dfi[c].dfi_cmd_op_ph1)});
          end
        end
      join_none
    endtask

    // first logged command of one of two opcodes at or after a clock, -1 if none
    function longint limits_next(int ch, longint from, int op, int other = -1);
      for (int i = limits_log[ch].size() - 1; i >= 0; i--) begin
        if (limits_log[ch][i].clock < from) begin
          for (int j = i + 1; j < limits_log[ch].size(); j++)
            if (limits_log[ch][j].op == op || limits_log[ch][j].op == other)
              return limits_log[ch][j].clock;
          return -1;
        end
      end
      foreach (limits_log[ch][j])
        if (limits_log[ch][j].op == op || limits_log[ch][j].op == other) return limits_log[ch][j].clock;
      return -1;
    endfunction

    // Hot lines of 64 bytes, each with room for 8 beats of 32 bytes before its 4 KB boundary
    function void limits_hot_lines(int count);
      limits_lines.delete();
      repeat (count) begin
        logic [33:0] page = {$urandom(), $urandom()};
        page[11:0] = '0;
        limits_lines.push_back(page | 34'(64 * $urandom_range((4096 - 256) / 64)));
      end
    endfunction

    function pdc_burst limits_line_burst(bit write, int max_len);
      logic [33:0] addr = limits_lines[$urandom_range(limits_lines.size() - 1)];
      return make(write, addr, $urandom_range(max_len), 5, PDC_BURST_INCR, $urandom_range(3));
    endfunction

    // every port keeps up to the given number of reads and of writes outstanding
    task limits_traffic(ref bit stop, input int reads, input int writes, input int max_len);
      while (!stop) begin
        foreach (master[p]) begin
          if (master[p].ar_q.size() + master[p].rd_out < reads)
            master[p].queue(limits_line_burst(0, max_len));
          if (master[p].aw_q.size() + master[p].wr_out < writes)
            master[p].queue(limits_line_burst(1, max_len));
        end
        @(negedge sys.clk);
      end
    endtask

    // Some request must complete within SCHED_AGE.CAP while any is outstanding.
    task limits_progress(ref bit stop, input string what);
      int done_last = -1;
      longint since = dfi[0].cycle;
      bit flagged = 0;
      while (!stop) begin
        int done = 0;
        bit waiting = 0;
        foreach (master[p]) begin
          done += master[p].reads_done + master[p].writes_done;
          waiting |= master[p].busy();
        end
        if (done != done_last || !waiting) begin
          done_last = done;
          since = dfi[0].cycle;
        end else if (dfi[0].cycle - since > cfg.age_cap && !flagged) begin
          flagged = 1;
          pdc_report::error("limits", "no request completed within SCHED_AGE.CAP",
                            $sformatf("%s, cycle %0d, last completion at %0d", what, dfi[0].cycle, since));
          print_state();
        end
        @(negedge sys.clk);
      end
    endtask

    // Every burst answered and every write on the device within the age cap
    task limits_drain(string what);
      wait_idle(cfg.age_cap + 2000);
      wait_writes_written(cfg.age_cap);
      pdc_report::check(sb.dev_expect.size() == 0, "limits", "queued write never reached the device",
                        $sformatf("%s, %0d granules", what, sb.dev_expect.size()));
    endtask

    task limits_load(int bank, pdc_timing set, bit model_load);
      if (model_load) foreach (dev[c]) dev[c].load_request(set);
      fw.write(PDC_REG_CTRL, 32'(1 << PDC_CTRL_TIMING_LOAD_LSB) | 32'(bank << PDC_CTRL_LOAD_SEL_LSB));
      fw.wait_status(PDC_STATUS_LOAD_PENDING_LSB, 1, 0, "LOAD_PENDING low");
      if (model_load) foreach (dev[c]) dev[c].load_timing(set);
    endtask

    // TCCDL of 5 to 8 nCK, one part each, in an order that starts at the seed. The set goes in
    // with the traffic drained, so the device model takes it at once.
    task test_limits_tccdl();
      int values[4] = '{5, 6, 7, 8};
      int first = (seed - 1) % 4;
      int part_cycles = 20000;
      void'($value$plusargs("part_cycles=%d", part_cycles));
      limits_hot_lines(300);
      sets[0].tccdl = values[first];
      bring_up();
      set_backpressure(90, 10);
      for (int n = 0; n < 4; n++) begin
        int tccdl = values[(first + n) % 4];
        string what = $sformatf("TCCDL %0d nCK", tccdl);
        bit stop = 0;
        if (n != 0) begin
          sets[0].tccdl = tccdl;
          fw.write(PDC_REG_TBANK0 + 12'(4 * 2), sets[0].word(2));
          limits_load(0, null, 0);
          fw.expect_reg(PDC_REG_TACTIVE + 12'(4 * 2), sets[0].word(2), "T2 after TIMING_LOAD");
        end
        $display("[%0d] %s", dfi[0].cycle, what);
        fork
          limits_traffic(stop, 3, 3, 7);
          limits_progress(stop, what);
          begin
            wait_cycles(part_cycles);
            stop = 1;
          end
        join
        limits_drain(what);
        $display("[%0d] %s done, worst age %0d", dfi[0].cycle, what, age.worst);
      end
    endtask

    // Refresh that cannot keep up by REFPB alone: set point 0 runs the set of set point 2 at
    // four times the rate, in pair mode. Every value passes the write checks of REF_CTRL.
    task limits_starved_setup(int mr4_interval);
      pdc_timing slow = pdc_timing::set_point(2);
      sets[0] = slow;
      fw.sets[0] = slow;
      foreach (dev[c]) begin
        dev[c].tset[0] = slow;
        dev[c].restart_time();
        dev[c].rate_code = 0;
      end
      cfg.ref_en = 1;
      cfg.ref_pb_en = 1;
      cfg.ref_pair = 1;
      cfg.ref_postpone = 44;
      cfg.ref_pullin = 16;
      cfg.ref_ab_thresh = 43;
      cfg.ref_urgent = 36;
      cfg.ref_seq_debt = 14;
      cfg.ref_rate = 32'h0000_0002;
      cfg.mr4_interval = mr4_interval;
      limits_hot_lines(200);
    endtask

    // The spacing of MR4 reads is checked by the PHY models, one interval late at most, so a
    // read may wait for refresh room but may not drop one.
    task test_limits_mr4_starved();
      int window = 8000;
      longint start;
      bit stop = 0;
      limits_starved_setup(400);
      foreach (phy[c]) phy[c].mr4_gap_limit = 2 * cfg.mr4_interval;
      bring_up();
      set_backpressure(100, 0);
      start = dfi[0].cycle;
      foreach (phy[c]) phy[c].mr4_reads = 0;
      fork
        limits_traffic(stop, 2, 0, 3);
        begin
          wait_cycles(window);
          stop = 1;
        end
      join
      foreach (phy[c]) begin
        int due = window / cfg.mr4_interval;
        $display("%s: %0d MR4 reads in %0d cycles from %0d, longest gap %0d, device debt %0d..%0d",
                 phy[c].name, phy[c].mr4_reads, window, start, phy[c].mr4_gap_worst,
                 dev[c].debt_min, dev[c].debt_max);
        pdc_report::check(phy[c].mr4_reads >= due - 1, "limits", "MR4 reads missing",
                          $sformatf("%s: %0d in %0d cycles, %0d due", phy[c].name, phy[c].mr4_reads,
                                    window, due));
      end
      limits_drain("MR4 reads");
      foreach (phy[c]) phy[c].mr4_gap_limit = 0;
    endtask

    // The specification bounds the acknowledge only in power-down and self-refresh, so the
    // PHY model's own limit (ack_timeout) is the bound here.
    task test_limits_phyupd_starved();
      longint end_of_list;
      longint asked;
      bit stop = 0;
      limits_starved_setup(0);
      bring_up();
      end_of_list = age.epoch;
      set_backpressure(100, 0);
      fork
        limits_traffic(stop, 2, 0, 3);
        begin
          while (dfi[0].cycle < end_of_list + 2000) @(negedge sys.clk);
          asked = dfi[0].cycle;
          phy[0].request_update_now();
          while (phy[0].upd_ack_cycle < 0 && dfi[0].cycle < asked + 7000) @(negedge sys.clk);
          $display("phy0: update asked at %0d, raised at %0d, acknowledged at %0d, device debt %0d..%0d",
                   asked, phy[0].upd_req_cycle, phy[0].upd_ack_cycle, dev[0].debt_min, dev[0].debt_max);
          pdc_report::check(phy[0].upd_ack_cycle >= 0 &&
                            phy[0].upd_ack_cycle - phy[0].upd_req_cycle <= phy[0].ack_timeout,
                            "limits", "PHY update not acknowledged in time",
                            $sformatf("raised at %0d, acknowledged at %0d, limit %0d cycles",
                                      phy[0].upd_req_cycle, phy[0].upd_ack_cycle, phy[0].ack_timeout));
          stop = 1;
        end
      join
      limits_drain("PHY update");
    endtask

    // One round: a read R0 empties the channel, and R1 follows the PREAB of the entry after a
    // delay. Gives the entry and exit clocks (-1 without an entry before R1's column) and R1's
    // acceptance cycle.
    task limits_wake_round(int ch, int entry_op, int exit_op, int delay, output longint entry,
                           output longint exit, output longint accepted);
      pdc_burst first, second;
      longint from = 2 * dfi[0].cycle;
      longint column, precharge, next_column;
      int port = $urandom_range(3);
      first = make(0, channel_address(ch), 0);
      first.qos = 0;
      first.lock = 0;
      master[port].queue(first);
      while (limits_next(ch, from, PDC_OP_RD) < 0) @(negedge sys.clk);
      column = limits_next(ch, from, PDC_OP_RD);
      for (int waited = 0; limits_next(ch, column, PDC_OP_PREAB) < 0 && waited < 4000; waited++)
        @(negedge sys.clk);
      precharge = limits_next(ch, column, PDC_OP_PREAB);
      pdc_report::check(precharge >= 0, "limits", "no PREAB of a low-power entry",
                        $sformatf("ch %0d, read at nCK %0d", ch, column));
      wait_cycles(delay);
      second = make(0, channel_address(ch), 0);
      second.qos = 0;
      second.lock = 0;
      master[port].queue(second);
      wait_port(port);
      accepted = second.t_accept;
      next_column = limits_next(ch, column + 1, PDC_OP_RD);
      entry = limits_next(ch, column, entry_op);
      exit = -1;
      if (entry > next_column) entry = -1;
      if (entry >= 0) exit = limits_next(ch, entry, exit_op);
      if (trace)
        $display("ch %0d: read at nCK %0d, PREAB %0d, entry %0d, exit %0d, next read accepted at nCK %0d",
                 ch, column, precharge, entry, exit, 2 * accepted);
    endtask

    // Requests swept across the entry of one state. R1's acceptance is counted from the entry
    // command, and the earliest acceptance that no longer aborts the entry is the request that
    // reaches the channel as the entry is offered. Every request accepted up to one cycle after
    // that waits from before the entry is sent. With exact set the exit must come rule_nck after
    // the entry, otherwise at the same spacing for every waiting request.
    task limits_wake_sweep(string state, int entry_op, int exit_op, int rule_nck, bit exact,
                           int passes);
      longint entry, exit, accepted;
      int offsets[$];
      int stays[$];
      int aborted = 0;
      int earliest = 1 << 30;
      int expected;
      int waiting = 0, boundary = 0, late = 0;

      for (int n = 0; n < 32 * passes; n++) begin
        limits_wake_round(n % 2, entry_op, exit_op, (n / 2) % 16, entry, exit, accepted);
        wait_idle();
        if (entry < 0) begin
          aborted++;
          continue;
        end
        offsets.push_back(int'(accepted - entry / 2));
        stays.push_back(int'(exit - entry));
        if (int'(accepted - entry / 2) < earliest) earliest = int'(accepted - entry / 2);
      end

      expected = rule_nck;
      if (!exact)
        foreach (offsets[n]) if (offsets[n] <= earliest + 1 && stays[n] < expected) expected = stays[n];
      foreach (offsets[n]) begin
        if (offsets[n] > earliest + 1) continue;
        waiting++;
        if (offsets[n] == earliest) boundary++;
        if (stays[n] != expected) late++;
        $display("%s: read accepted %0d cycles after the entry, exit %0d nCK after it%s", state,
                 offsets[n], stays[n], stays[n] != expected ? ", late" : "");
      end
      $display("%s: %0d of %0d entries aborted, %0d waiting requests, %0d at the first cycle that enters, %0d late",
               state, aborted, aborted + offsets.size(), waiting, boundary, late);
      pdc_report::check(aborted > 0 && boundary > 0, "limits", "sweep missed the entry boundary",
                        $sformatf("%s: %0d aborted, %0d at the boundary", state, aborted, boundary));
      pdc_report::check(late == 0, "limits", "exit late with a request waiting",
                        $sformatf("%s: %0d of %0d waiting requests, expected %0d nCK after the entry",
                                  state, late, waiting, expected));
    endtask

    // PDX must go exactly TCKE after the PDE when a request waits. Self-refresh is left as soon
    // as TSR allows, which has no clock given, so there every waiting request must see one spacing.
    task test_limits_pdx_wake();
      // A REFPB holds PDE and SRE for TRFCPB, so at the nominal rate most entries would wait
      // for refresh. The device refreshes at an eighth of the rate here and nothing is pulled in.
      cfg.ref_rate = 32'h0000_000b;
      cfg.ref_pullin = 0;
      lp_bring_up();
      limits_start_monitor();
      set_backpressure(100, 0);

      cfg.pd_idle = 8;
      cfg.sr_idle = 0;
      fw.program_config();
      wait_idle();
      limits_wake_sweep("power-down", PDC_OP_PDE, PDC_OP_PDX, sets[0].tcke, 1, 4);

      cfg.pd_idle = 0;
      cfg.sr_idle = 24;
      fw.program_config();
      wait_idle();
      limits_wake_sweep("self-refresh", PDC_OP_SRE, PDC_OP_SRX, 1 << 30, 0, 2);

      cfg.clk_stop_en = 1;
      fw.program_config();
      wait_idle();
      limits_wake_sweep("self-refresh, clock stopped", PDC_OP_SRE, PDC_OP_SRX, 1 << 30, 0, 2);

      cfg.sr_idle = 0;
      cfg.clk_stop_en = 0;
      fw.program_config();
    endtask

    // A set with every spacing half as long again, except TCCDL and the latencies
    static function pdc_timing limits_larger(pdc_timing base);
      pdc_timing set = base.copy();
      set.trcd = (3 * base.trcd + 1) / 2;
      set.trppb = (3 * base.trppb + 1) / 2;
      set.trpab = (3 * base.trpab + 1) / 2;
      set.tras = (3 * base.tras + 1) / 2;
      set.trc = (3 * base.trc + 1) / 2;
      set.trrd = (3 * base.trrd + 1) / 2;
      set.tfaw = (3 * base.tfaw + 1) / 2;
      set.tccdmw = (3 * base.tccdmw + 1) / 2;
      set.trtp = (3 * base.trtp + 1) / 2;
      set.twtrs = (3 * base.twtrs + 1) / 2;
      set.twtrl = (3 * base.twtrl + 1) / 2;
      set.trtw = (3 * base.trtw + 1) / 2;
      set.twrpre = (3 * base.twrpre + 1) / 2;
      set.tpbr2act = (3 * base.tpbr2act + 1) / 2;
      set.tmrd = (3 * base.tmrd + 1) / 2;
      set.tmpc = (3 * base.tmpc + 1) / 2;
      return set;
    endfunction

    // Traffic under the larger set, then the testbench set loaded back as soon as the queues
    // drain, while idle-close PREPBs still wait on TWRPRE, TRTP or TRAS of the larger set.
    task test_limits_timing_load();
      pdc_timing larger = limits_larger(sets[0]);
      int rounds = 48;
      // LEAD for the larger set, C = 103 cycles without a display port
      cfg.age_lead = 9600;
      cfg.age_cap = 10600;
      cfg.page_policy = 2;
      cfg.adapt_min = 2;
      cfg.adapt_max = 16;
      cfg.adapt_step = 2;
      limits_hot_lines(64);
      bring_up();
      set_backpressure(100, 0);
      for (int i = 0; i < PDC_TIMING_WORDS; i++)
        fw.write(PDC_REG_TBANK0 + 12'(PDC_TIMING_STRIDE * 2 + 4 * i), larger.word(i));
      for (int n = 0; n < rounds; n++) begin
        bit stop = 0;
        int prepb[2];
        limits_load(2, larger, 1);
        foreach (dev[c]) prepb[c] = dev[c].op_count[PDC_OP_PREPB];
        fork
          limits_traffic(stop, n % 2 ? 1 : 2, 3, 3);
          begin
            wait_cycles($urandom_range(200, 500));
            stop = 1;
          end
        join
        wait_cycles($urandom_range(8));
        limits_load(0, null, 1);
        fw.expect_reg(PDC_REG_TACTIVE + 12'(4 * 3), sets[0].word(3), "T3 after TIMING_LOAD");
        $display("[%0d] round %0d: PREPB %0d and %0d", dfi[0].cycle, n,
                 dev[0].op_count[PDC_OP_PREPB] - prepb[0], dev[1].op_count[PDC_OP_PREPB] - prepb[1]);
        limits_drain($sformatf("round %0d", n));
      end
      foreach (dev[c])
        $display("%s: %0d spacings checked across a TIMING_LOAD", dev[c].name, dev[c].load_checks);
    endtask
