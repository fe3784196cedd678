// Refresh, maintenance and power under a random refresh setting, included in pdc_top_env

    task run_probe_ref_test(string name, output bit found);
      found = 1;
      case (name)
        "top_probe_refresh": test_probe_refresh();
        default: found = 0;
      endcase
    endtask

    // drawn setting
    int refresh_probe_sp;
    int refresh_probe_step[4];
    int refresh_probe_device_code[2];

    // bounds in cycles
    int refresh_probe_drain;
    int refresh_probe_room;
    int refresh_probe_update_bound;
    int refresh_probe_room_slack;
    int refresh_probe_mr4_late;

    // run state
    bit refresh_probe_stop;
    bit refresh_probe_running;
    bit refresh_probe_reading;
    longint refresh_probe_list_end = -1;
    longint refresh_probe_mr4_reads[2][$];
    int refresh_probe_updates[2];
    int refresh_probe_update_worst[2];
    int refresh_probe_max_code[2];
    longint refresh_probe_alarm_from[2] = '{-1, -1};

    localparam logic [31:0] REFRESH_PROBE_INT_ERRORS = 32'h0000_383a;

    static function int refresh_probe_max(int a, int b);
      return (a > b) ? a : b;
    endfunction

    // per-bank refresh interval of a code in nCK
    function real refresh_probe_interval(int code);
      real base = real'(sets[0].trefipb);
      int step = refresh_probe_step[code];
      return (step >= 0) ? base * real'(1 << step) : base / real'(1 << -step);
    endfunction

    // The REF_RATE steps run from a quarter of the interval, the shortest an LPDDR5 device
    // reports, to eight times the interval.
    function void refresh_probe_draw();
      pdc_timing set;
      int limit;
      bit starved = 0;

      refresh_probe_sp = $urandom_range(2);
      set = pdc_timing::set_point(refresh_probe_sp);
      sets[0] = set;
      fw.sets[0] = set;
      foreach (dev[c]) begin
        dev[c].tset[0] = set;
        dev[c].restart_time();
      end

      cfg.ref_rate = '0;
      for (int code = 0; code < 4; code++) begin
        refresh_probe_step[code] = $urandom_range(5) - 2;
        if (refresh_probe_step[code] > 0) cfg.ref_rate[4*code+:4] = 4'(8 | refresh_probe_step[code]);
        if (refresh_probe_step[code] < 0) cfg.ref_rate[4*code+:4] = 4'(-refresh_probe_step[code]);
        if (refresh_probe_interval(code) < real'(set.tpbr2pbr)) starved = 1;
      end

      cfg.ref_en = 1;
      cfg.ref_pair = $urandom_range(1);
      cfg.ref_pb_en = $urandom_range(3) != 0;
      limit = cfg.ref_pair ? 56 : 112;
      cfg.ref_postpone = $urandom_range(limit, starved ? 1 : 0);
      cfg.ref_pullin = $urandom_range(limit);

      // write checks of REF_CTRL and REF_CTRL2
      if (cfg.ref_pb_en) begin
        cfg.ref_seq_debt = $urandom_range(cfg.ref_postpone + cfg.ref_pullin);
        cfg.ref_urgent = $urandom_range(1) ? $urandom_range(cfg.ref_postpone) : $urandom_range(255);
      end else begin
        cfg.ref_seq_debt = $urandom_range(cfg.ref_postpone);
        cfg.ref_urgent = $urandom_range(cfg.ref_postpone - cfg.ref_seq_debt);
      end

      // AB_THRESH from 1 to POSTPONE where a code outruns TPBR2PBR
      if (starved) cfg.ref_ab_thresh = $urandom_range(cfg.ref_postpone, 1);
      else
        case ($urandom_range(2))
          0: cfg.ref_ab_thresh = 0;
          1: cfg.ref_ab_thresh = $urandom_range(refresh_probe_max(cfg.ref_postpone, 1), 1);
          default: cfg.ref_ab_thresh = $urandom_range(255);
        endcase
      cfg.ref_alarm_code = $urandom_range(7);

      // power and maintenance
      cfg.pd_idle = $urandom_range(3) == 0 ? 0 : $urandom_range(400, 16);
      cfg.sr_idle = $urandom_range(3) == 0 ? 0 : $urandom_range(3000, 300);
      cfg.clk_stop_en = $urandom_range(1);
      cfg.zq_interval = $urandom_range(1) ? $urandom_range(8000, 2000) : 0;
      cfg.osc_interval = $urandom_range(1) ? $urandom_range(8000, 2000) : 0;
      foreach (dev[c]) begin
        refresh_probe_device_code[c] = $urandom_range(3);
        dev[c].rate_code = 3'(refresh_probe_device_code[c]);
      end

      refresh_probe_bounds();
      cfg.mr4_interval = $urandom_range(2 * refresh_probe_mr4_late + 3000, 2 * refresh_probe_mr4_late + 200);
      void'($value$plusargs("probe_mr4=%d", cfg.mr4_interval));
      foreach (phy[c]) phy[c].ack_timeout = refresh_probe_max(3000, refresh_probe_update_bound + 200);
    endfunction

    // Wait for refresh room in nCK at one interval. The request needs SEQ_DEBT refreshes plus
    // those that fall due meanwhile. Up to a round of them may have to go as REFpb, because a
    // catch-up REFab must leave the debt at or above minus PULLIN. Where REFpb cannot follow
    // the rate the debt first grows into reach of a REFab. A pull-in may not take the debt
    // below minus PULLIN plus the refreshes added since the round boundary, so a room within
    // a round of minus PULLIN can also wait for the next boundary.
    function real refresh_probe_room_nck(real interval);
      pdc_timing t = sets[0];
      real round = real'(cfg.refresh_round());
      real close = real'(refresh_probe_max(refresh_probe_max(t.tras, t.twrpre), t.trtp));
      real per_pb = (real'(t.tpbr2pbr) > close + t.trppb) ? real'(t.tpbr2pbr) : close + t.trppb;
      real per_ab = close + t.trpab + t.trfcab;
      real net_ab = round - per_ab / interval;
      real need = real'(cfg.ref_seq_debt + 2);
      real by_pb = (need < round) ? need : round;
      real by_ab = need - by_pb;
      int boundary = cfg.refresh_round() - 1 - (cfg.ref_postpone + cfg.ref_pullin - cfg.ref_seq_debt);
      real total = per_ab + real'(refresh_probe_max(boundary, 0) + 1) * interval;

      if (cfg.ref_pb_en && interval > per_pb) total += by_pb * per_pb / (1.0 - per_pb / interval);
      else if (cfg.ref_pb_en) total += round / (1.0 / interval - 1.0 / per_pb) + per_ab;
      else total += round * interval + per_ab;
      if (net_ab <= 0.0) return 1.0e9;
      if (by_ab > 0.0) total += ($ceil(by_ab / net_ab) + 1.0) * per_ab;
      return total;
    endfunction

    function void refresh_probe_bounds();
      pdc_timing t = sets[0];
      real worst = 0.0;
      int lat_max = phy[0].lat_max[0];
      for (int code = 0; code < 4; code++)
        if (refresh_probe_room_nck(refresh_probe_interval(code)) > worst) worst = refresh_probe_room_nck(refresh_probe_interval(code));

      // read data back, write data out and a second column still to go
      refresh_probe_drain = (t.rlph + lat_max + 5) / 2 + (t.wlph + 3) / 2 + (t.tccdmw + 1) / 2 + 16;

      // a REFab, low-power entry or readout already under way when the request comes
      refresh_probe_room_slack = refresh_probe_drain +
                         (refresh_probe_max(refresh_probe_max(t.tras, t.twrpre), t.trtp) + t.trpab + t.trfcab + 1) / 2 + 16;
      refresh_probe_room = (worst >= 1.0e8) ? 1 << 30 : int'($ceil(worst / 2.0));
      refresh_probe_update_bound = refresh_probe_room + refresh_probe_room_slack + (t.toscrun + 1) / 2 + 2 * ((t.rlph + 1) / 2 + 8) +
                           (t.txsr + 1) / 2 + 64;
      refresh_probe_mr4_late = refresh_probe_update_bound + phy[0].phyupd_hold_max + 8;
    endfunction

    function void refresh_probe_print();
      $display("probe setting: set point %0d, REF_CTRL PB_EN %0d PAIR %0d POSTPONE %0d PULLIN %0d AB_THRESH %0d, REF_CTRL2 URGENT %0d ALARM_CODE %0d SEQ_DEBT %0d, REF_RATE %h",
               refresh_probe_sp, cfg.ref_pb_en, cfg.ref_pair, cfg.ref_postpone, cfg.ref_pullin,
               cfg.ref_ab_thresh, cfg.ref_urgent, cfg.ref_alarm_code, cfg.ref_seq_debt, cfg.ref_rate);
      $display("probe setting: intervals %0.2f %0.2f %0.2f %0.2f nCK per refresh, TPBR2PBR %0d, device codes %0d and %0d",
               refresh_probe_interval(0), refresh_probe_interval(1), refresh_probe_interval(2), refresh_probe_interval(3),
               sets[0].tpbr2pbr, refresh_probe_device_code[0], refresh_probe_device_code[1]);
      $display("probe setting: MAINT_MR4 %0d ZQ %0d OSC %0d, PWR_PD_IDLE %0d PWR_SR_IDLE %0d CLK_STOP_EN %0d",
               cfg.mr4_interval, cfg.zq_interval, cfg.osc_interval, cfg.pd_idle, cfg.sr_idle,
               cfg.clk_stop_en);
      $display("probe bounds: room %0d, update %0d, room to acknowledge %0d, MR4 read late %0d cycles",
               refresh_probe_room, refresh_probe_update_bound, refresh_probe_room_slack, refresh_probe_mr4_late);
    endfunction

    // Light to medium traffic in phases, each followed by an idle period long enough for the
    // idle timers.
    task refresh_probe_traffic();
      while (!refresh_probe_stop) begin
        longint phase_end = dfi[0].cycle + $urandom_range(4000, 1000);
        int reads = $urandom_range(3, 1);
        int writes = $urandom_range(2);
        while (!refresh_probe_stop && dfi[0].cycle < phase_end) begin
          foreach (master[p]) begin
            if (master[p].ar_q.size() + master[p].rd_out < reads)
              master[p].queue(refresh_probe_burst(0));
            if (master[p].aw_q.size() + master[p].wr_out < writes)
              master[p].queue(refresh_probe_burst(1));
          end
          @(negedge sys.clk);
        end

        phase_end = dfi[0].cycle + refresh_probe_max(cfg.pd_idle, cfg.sr_idle) + $urandom_range(1500, 200);
        while (!refresh_probe_stop && dfi[0].cycle < phase_end) @(negedge sys.clk);
      end
    endtask

    function pdc_burst refresh_probe_burst(bit write);
      logic [33:0] addr = 34'({$urandom()} & 32'h00ff_f000);
      addr[11:0] = 12'(32 * $urandom_range(123));
      return make(write, addr, $urandom_range(3));
    endfunction

    // MR4 code changes and PHY update requests at random times
    task refresh_probe_events();
      while (!refresh_probe_stop) begin
        int c = $urandom_range(1);
        longint next_event = dfi[0].cycle + $urandom_range(2500, 800);
        while (!refresh_probe_stop && dfi[0].cycle < next_event) @(negedge sys.clk);
        if (refresh_probe_stop) break;
        if ($urandom_range(1)) begin
          dev[c].rate_code = 3'($urandom_range(3));
          $display("[%0d] probe: ch %0d MR4 code %0d", dfi[0].cycle, c, dev[c].rate_code);
        end else if (phy[c].upd_state == pdc_phy_model::UPD_IDLE && !phy[c].upd_force) begin
          phy[c].request_update_now();
        end
      end
    endtask

    // Each PHY update of a channel: acknowledged within the bound, and within the slack once the
    // debt leaves its room. The device model's count may be one refresh below the controller's,
    // so the room is taken one refresh lower. An update raised in power-down or self-refresh is
    // left to the PHY model's 4-cycle check.
    task refresh_probe_watch_updates(int c);
      pdc_phy_model::upd_state_t last = pdc_phy_model::UPD_IDLE;
      longint asked = -1;
      longint room = -1;
      int owed_asked;
      int refpb, refab;
      bit quick, flagged;
      forever begin
        pdc_phy_model::upd_state_t state;
        @(negedge sys.clk);
        #2;
        state = phy[c].upd_state;
        if (state == pdc_phy_model::UPD_WAIT_ACK && last == pdc_phy_model::UPD_IDLE) begin
          asked = dfi[c].cycle;
          room = -1;
          owed_asked = dev[c].owed();
          refpb = dev[c].op_count[PDC_OP_REFPB];
          refab = dev[c].op_count[PDC_OP_REFAB];
          quick = phy[c].upd_quick;
          flagged = 0;
        end
        if (asked >= 0 && room < 0 && dev[c].owed() + cfg.ref_seq_debt <= cfg.ref_postpone - 1)
          room = dfi[c].cycle;

        if (state == pdc_phy_model::UPD_WAIT_ACK && asked >= 0 && !flagged &&
            dfi[c].cycle - asked > refresh_probe_update_bound) begin
          flagged = 1;
          pdc_report::error("probe", "PHY update not acknowledged within the refresh room bound",
                            $sformatf("ch %0d requested at cycle %0d, debt %0d, bound %0d cycles, debt now %0d",
                                      c, asked, owed_asked, refresh_probe_update_bound, dev[c].owed()));
        end
        if (state == pdc_phy_model::UPD_WAIT_ACK && asked >= 0 && room >= 0 && !quick && !flagged &&
            dfi[c].cycle - (room > asked ? room : asked) > refresh_probe_room_slack) begin
          flagged = 1;
          pdc_report::error("probe", "PHY update not acknowledged once the debt left its room",
                            $sformatf("ch %0d requested at cycle %0d, room at cycle %0d, %0d cycles allowed",
                                      c, asked, room, refresh_probe_room_slack));
        end

        if (state == pdc_phy_model::UPD_HOLD && last == pdc_phy_model::UPD_WAIT_ACK && asked >= 0) begin
          int waited = int'(dfi[c].cycle - asked);
          refresh_probe_updates[c]++;
          if (waited > refresh_probe_update_worst[c]) refresh_probe_update_worst[c] = waited;
          $display("[%0d] probe: ch %0d PHY update requested at %0d with debt %0d, room at %0d, acknowledged after %0d cycles, REFpb %0d REFab %0d meanwhile%s",
                   dfi[c].cycle, c, asked, owed_asked, room, waited,
                   dev[c].op_count[PDC_OP_REFPB] - refpb, dev[c].op_count[PDC_OP_REFAB] - refab,
                   quick ? ", device asleep" : "");
          asked = -1;
        end
        last = state;
      end
    endtask

    // MRR of MR4 on the bus, and the highest code in force on the device
    task refresh_probe_watch_reads();
      forever begin
        @(negedge sys.clk);
        #2;
        for (int c = 0; c < 2; c++) begin
          if ((dfi[c].dfi_cmd_valid_ph0 === 1'b1 && dfi[c].dfi_cmd_op_ph0 == PDC_OP_MRR &&
               dfi[c].dfi_cmd_row_ph0[15:8] == PDC_MR_REFRESH_RATE) ||
              (dfi[c].dfi_cmd_valid_ph1 === 1'b1 && dfi[c].dfi_cmd_op_ph1 == PDC_OP_MRR &&
               dfi[c].dfi_cmd_row_ph1[15:8] == PDC_MR_REFRESH_RATE))
            refresh_probe_mr4_reads[c].push_back(dfi[c].cycle);
          if (dev[c].initialized && dev[c].rate_in_force > refresh_probe_max_code[c])
            refresh_probe_max_code[c] = dev[c].rate_in_force;
          if (dev[c].initialized && refresh_probe_alarm_from[c] < 0 &&
              dev[c].rate_in_force > cfg.ref_alarm_code)
            refresh_probe_alarm_from[c] = dfi[c].cycle;
        end
        if (refresh_probe_list_end < 0 && dev[0].initialized) refresh_probe_list_end = dfi[0].cycle;
      end
    endtask

    // The first error interrupt, with its cycle
    task refresh_probe_watch_irq();
      forever begin
        @(negedge sys.clk);
        if (refresh_probe_running && sys.irq === 1'b1) begin
          logic [31:0] status;
          longint raised = dfi[0].cycle;
          refresh_probe_reading = 1;
          fw.read(PDC_REG_INT_STATUS, status);
          refresh_probe_reading = 0;
          pdc_report::error("probe", "error interrupt",
                            $sformatf("INT_STATUS %h, irq at cycle %0d", status, raised));
          break;
        end
      end
    endtask

    // Every MAINT_MR4 slot from the end of the init list has exactly one read, at most
    // refresh_probe_mr4_late cycles after it. A few cycles early are allowed because the list end is
    // taken from the interrupt.
    function void refresh_probe_check_reads(int c, longint last_cycle);
      int next_slot = 0;
      int late_worst = 0;
      foreach (refresh_probe_mr4_reads[c][i]) begin
        longint t = refresh_probe_mr4_reads[c][i] - refresh_probe_list_end;
        int slot = int'((t + 8) / cfg.mr4_interval);
        int late = int'(t - longint'(slot) * cfg.mr4_interval);
        if (late > late_worst) late_worst = late;
        pdc_report::check(slot == next_slot, "probe", "MR4 read out of its slot",
                          $sformatf("ch %0d read at cycle %0d in slot %0d, slot %0d expected, list end %0d, interval %0d",
                                    c, refresh_probe_mr4_reads[c][i], slot, next_slot, refresh_probe_list_end,
                                    cfg.mr4_interval));
        pdc_report::check(late <= refresh_probe_mr4_late, "probe", "MR4 read late",
                          $sformatf("ch %0d read at cycle %0d, %0d cycles after its slot, %0d allowed",
                                    c, refresh_probe_mr4_reads[c][i], late, refresh_probe_mr4_late));
        next_slot = slot + 1;
      end
      pdc_report::check(refresh_probe_list_end + longint'(next_slot) * cfg.mr4_interval + refresh_probe_mr4_late >= last_cycle,
                        "probe", "MR4 read missing",
                        $sformatf("ch %0d, %0d reads up to cycle %0d, list end %0d, interval %0d",
                                  c, next_slot, last_cycle, refresh_probe_list_end, cfg.mr4_interval));
      $display("probe: ch %0d %0d MR4 reads, latest %0d cycles after its slot, bound %0d", c,
               next_slot, late_worst, refresh_probe_mr4_late);
    endfunction

    task test_probe_refresh();
      int run_cycles = 30000;
      logic [31:0] status;
      longint last_cycle;
      void'($value$plusargs("probe_cycles=%d", run_cycles));
      refresh_probe_draw();
      refresh_probe_print();
      fork
        refresh_probe_watch_reads();
      join_none
      bring_up();

      // the setting is taken as written
      foreach (dev[c]) dev[c].owed_high_limit = cfg.ref_postpone + 1 +
                                                (cfg.ref_urgent >= cfg.ref_postpone ? 1 : 0);
      fw.expect_reg(PDC_REG_REF_CTRL, cfg.word((PDC_REG_REF_CTRL - 12'h020) / 4), "REF_CTRL");
      fw.expect_reg(PDC_REG_REF_CTRL2, cfg.word((PDC_REG_REF_CTRL2 - 12'h020) / 4), "REF_CTRL2");
      fw.expect_reg(PDC_REG_REF_RATE, cfg.ref_rate, "REF_RATE");
      fw.write(PDC_REG_INT_ENABLE, REFRESH_PROBE_INT_ERRORS);
      fw.read(PDC_REG_INT_STATUS, status);
      pdc_report::check((status & REFRESH_PROBE_INT_ERRORS) == 0, "probe", "error interrupt after the init list",
                        $sformatf("INT_STATUS %h", status));
      set_backpressure(90, 10);

      refresh_probe_running = 1;
      fork
        refresh_probe_watch_irq();
        refresh_probe_watch_updates(0);
        refresh_probe_watch_updates(1);
      join_none
      fork
        refresh_probe_traffic();
        refresh_probe_events();
        begin
          wait_cycles(run_cycles);
          refresh_probe_stop = 1;
        end
      join
      wait_idle();
      last_cycle = dfi[0].cycle + refresh_probe_update_bound + 1000;
      foreach (phy[c])
        while ((phy[c].upd_state != pdc_phy_model::UPD_IDLE || phy[c].upd_force) &&
               dfi[0].cycle < last_cycle)
          @(negedge sys.clk);
      last_cycle = dfi[0].cycle;
      refresh_probe_running = 0;
      while (refresh_probe_reading) @(negedge sys.clk);

      // end of run
      foreach (dev[c]) refresh_probe_check_reads(c, last_cycle);
      fw.read(PDC_REG_INT_STATUS, status);
      pdc_report::check((status & REFRESH_PROBE_INT_ERRORS) == 0, "probe", "error interrupt at the end",
                        $sformatf("INT_STATUS %h", status));
      foreach (dev[c]) begin
        bit alarm = status[PDC_INT_STATUS_MR4_ALARM_LSB + c];
        if (refresh_probe_alarm_from[c] < 0)
          pdc_report::check(!alarm, "probe", "MR4_ALARM without a code above ALARM_CODE",
                            $sformatf("ch %0d, highest code %0d, ALARM_CODE %0d", c, refresh_probe_max_code[c],
                                      cfg.ref_alarm_code));
        else if (dfi[0].cycle - refresh_probe_alarm_from[c] > 64)
          pdc_report::check(alarm, "probe", "MR4_ALARM missing",
                            $sformatf("ch %0d, code %0d read at cycle %0d, ALARM_CODE %0d", c,
                                      refresh_probe_max_code[c], refresh_probe_alarm_from[c], cfg.ref_alarm_code));
        if (cfg.sr_idle != 0)
          pdc_report::check(dev[c].op_count[PDC_OP_SRE] != 0, "probe", "no self-refresh entry",
                            $sformatf("ch %0d, PWR_SR_IDLE %0d", c, cfg.sr_idle));
        else if (cfg.pd_idle != 0)
          pdc_report::check(dev[c].op_count[PDC_OP_PDE] != 0, "probe", "no power-down entry",
                            $sformatf("ch %0d, PWR_PD_IDLE %0d", c, cfg.pd_idle));
        $display("probe: ch %0d %0d PHY updates, longest wait %0d cycles of %0d, device debt %0d..%0d, owed %0d..%0d, PDE %0d SRE %0d REFpb %0d REFab %0d",
                 c, refresh_probe_updates[c], refresh_probe_update_worst[c], refresh_probe_update_bound, dev[c].debt_min,
                 dev[c].debt_max, dev[c].owed_low, dev[c].owed_high, dev[c].op_count[PDC_OP_PDE],
                 dev[c].op_count[PDC_OP_SRE], dev[c].op_count[PDC_OP_REFPB],
                 dev[c].op_count[PDC_OP_REFAB]);
      end
    endtask
