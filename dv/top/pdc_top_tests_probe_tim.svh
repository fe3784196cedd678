// Random timing sets loaded under traffic, included in pdc_top_env

    task run_probe_test(string name, output bit found);
      found = 1;
      case (name)
        "top_probe_timing": test_probe_timing();
        default: found = 0;
      endcase
    endtask

    localparam int PROBE_FIELDS = 36;

    // INT_STATUS bits that this test never sets on purpose: LIST_ERR, PHY_TIMEOUT, REF_OVERFLOW,
    // MR4_ALARM, OSC_DRIFT, FREQ_ERR, MRR_TIMEOUT and CFG_ERR
    localparam logic [31:0] PROBE_INT_ERRORS = 32'h3bfa;

    // timing fields in register order, T0 to T10
    string probe_names[PROBE_FIELDS] = '{
      "TRCD", "TRPPB", "TRPAB", "TRAS", "TRC", "TRRD", "TFAW", "TAAD", "TCCDS", "TCCDL", "TCCDMW",
      "TRTP", "TWTRS", "TWTRL", "TRTW", "TWRPRE", "RLPH", "WLPH", "TPBR2PBR", "TPBR2ACT", "TRFCPB",
      "TRFCAB", "TMRW", "TMRD", "TMRR", "TMPC", "TWCKS", "TXP", "TCKE", "TSR", "TXSR", "TXDSM",
      "TREFIPB", "TZQLAT", "TZQCAL", "TOSCRUN"
    };

    // Spacings that a switch or the drain in front of it waits on, counted once for each part
    // of the two MRWs of a set point's MR list
    string probe_switch_fields[$] = '{
      "TRC", "TRAS", "TRTP", "TWRPRE", "TRPAB", "TRFCAB", "TSR", "TXSR", "TMRW", "TMRW", "TMRD",
      "TMRD", "TWCKS", "TMRR", "TMPC", "TZQLAT", "RLPH", "WLPH"
    };

    // TXSR must be longer than each of these, because the switch holds nothing else after its SRX
    string probe_below_txsr[$] = '{
      "TRCD", "TRPPB", "TRPAB", "TRAS", "TRC", "TRRD", "TFAW", "TCCDS", "TCCDL", "TCCDMW", "TRTP",
      "TWTRS", "TWTRL", "TRTW", "TWRPRE", "TPBR2PBR", "TPBR2ACT", "TRFCPB", "TMRW", "TWCKS", "TCKE"
    };

    typedef enum int {
      PROBE_LOAD,
      PROBE_SWITCH
    } probe_kind_t;

    typedef struct {
      probe_kind_t kind;
      int sp;
      pdc_timing set;
    } probe_step_t;

    probe_step_t probe_plan[$];
    bit probe_pause;

    static function int probe_get(pdc_timing t, int i);
      case (i)
        0: return t.trcd;
        1: return t.trppb;
        2: return t.trpab;
        3: return t.tras;
        4: return t.trc;
        5: return t.trrd;
        6: return t.tfaw;
        7: return t.taad;
        8: return t.tccds;
        9: return t.tccdl;
        10: return t.tccdmw;
        11: return t.trtp;
        12: return t.twtrs;
        13: return t.twtrl;
        14: return t.trtw;
        15: return t.twrpre;
        16: return t.rlph;
        17: return t.wlph;
        18: return t.tpbr2pbr;
        19: return t.tpbr2act;
        20: return t.trfcpb;
        21: return t.trfcab;
        22: return t.tmrw;
        23: return t.tmrd;
        24: return t.tmrr;
        25: return t.tmpc;
        26: return t.twcks;
        27: return t.txp;
        28: return t.tcke;
        29: return t.tsr;
        30: return t.txsr;
        31: return t.txdsm;
        32: return t.trefipb;
        33: return t.tzqlat;
        34: return t.tzqcal;
        default: return t.toscrun;
      endcase
    endfunction

    static function void probe_put(pdc_timing t, int i, int value);
      case (i)
        0: t.trcd = value;
        1: t.trppb = value;
        2: t.trpab = value;
        3: t.tras = value;
        4: t.trc = value;
        5: t.trrd = value;
        6: t.tfaw = value;
        7: t.taad = value;
        8: t.tccds = value;
        9: t.tccdl = value;
        10: t.tccdmw = value;
        11: t.trtp = value;
        12: t.twtrs = value;
        13: t.twtrl = value;
        14: t.trtw = value;
        15: t.twrpre = value;
        16: t.rlph = value;
        17: t.wlph = value;
        18: t.tpbr2pbr = value;
        19: t.tpbr2act = value;
        20: t.trfcpb = value;
        21: t.trfcab = value;
        22: t.tmrw = value;
        23: t.tmrd = value;
        24: t.tmrr = value;
        25: t.tmpc = value;
        26: t.twcks = value;
        27: t.txp = value;
        28: t.tcke = value;
        29: t.tsr = value;
        30: t.txsr = value;
        31: t.txdsm = value;
        32: t.trefipb = value;
        33: t.tzqlat = value;
        34: t.tzqcal = value;
        default: t.toscrun = value;
      endcase
    endfunction

    function int probe_index(string name);
      foreach (probe_names[i]) if (probe_names[i] == name) return i;
      pdc_report::error("probe", "no such timing field", name);
      return 0;
    endfunction

    function int probe_field(pdc_timing t, string name);
      return probe_get(t, probe_index(name));
    endfunction

    // register maximum of a field, T5, T8 and the first halves of T9 and T10 are 16 bits wide
    static function int probe_field_max(int i);
      return (i == 20 || i == 21 || i == 30 || i == 31 || i == 32 || i == 34 || i == 35) ? 65535 : 255;
    endfunction

    static function int probe_half(int value);
      return (value + 1) / 2;
    endfunction

    // Every field starts from the testbench value of its set point, which the device model holds
    // as the device's minimum. One field in twelve may go up to its register maximum, the others
    // go up to three times that value. TREFIPB is an upper limit for the device, so it only goes
    // down, by up to an eighth. TRFCAB, and TXSR with it, stay within a quarter of a refresh
    // round, because no refresh can go out during either and the device's debt must stay below 8.
    function pdc_timing probe_draw(int sp, bit excursions);
      pdc_timing base = pdc_timing::set_point(sp);
      pdc_timing set = base.copy();
      for (int i = 0; i < PROBE_FIELDS; i++) begin
        int low = probe_get(base, i);
        int high = probe_field_max(i);
        int value;
        if (probe_names[i] == "TRFCAB") high = 4 * base.trefipb;
        if (probe_names[i] == "TXSR") high = 4 * base.trefipb + base.txsr - base.trfcab;
        if (probe_names[i] == "TREFIPB") value = $urandom_range(low, (7 * low + 7) / 8);
        else if (excursions && $urandom_range(11) == 0) value = $urandom_range(high, low);
        else value = $urandom_range((3 * low < high) ? 3 * low : high, low);
        probe_put(set, i, value);
      end
      set.name = $sformatf("draw at set point %0d", sp);
      return set;
    endfunction

    // Orderings that every device has and the specification relies on. TXSR is tRFCab plus a
    // fixed time, and it must exceed every spacing that a switch does not hold after its SRX.
    function void probe_legalize(pdc_timing set, pdc_timing base);
      int txsr_min = set.trfcab + base.txsr - base.trfcab;
      if (set.tccdl < set.tccds) set.tccdl = set.tccds;
      if (set.twtrl < set.twtrs) set.twtrl = set.twtrs;
      if (set.trfcpb > set.trfcab) set.trfcpb = set.trfcab;
      foreach (probe_below_txsr[i]) begin
        int value = probe_field(set, probe_below_txsr[i]);
        if (value + 1 > txsr_min) txsr_min = value + 1;
      end
      if (set.txsr < txsr_min) set.txsr = txsr_min;
    endfunction

    // the draw with every field but one back at the testbench value
    function pdc_timing probe_isolate(pdc_timing set, pdc_timing base, string only);
      pdc_timing single = base.copy();
      probe_put(single, probe_index(only), probe_field(set, only));
      single.name = $sformatf("%s alone", only);
      probe_legalize(single, base);
      return single;
    endfunction

    // cycles that a set adds to a switch over the testbench set
    function int probe_switch_extra(pdc_timing set, int sp);
      pdc_timing base = pdc_timing::set_point(sp);
      int extra = 0;
      foreach (probe_switch_fields[i]) begin
        int more = probe_field(set, probe_switch_fields[i]) - probe_field(base, probe_switch_fields[i]);
        if (more > 0) extra += probe_half(more);
      end
      return extra;
    endfunction

    // a ZQ calibration and an oscillator readout, should either hold the channel throughout
    static function int probe_maintenance(pdc_timing set);
      return probe_half(set.tzqcal) + probe_half(set.tzqlat) + probe_half(set.toscrun) +
             2 * probe_half(set.tmpc) + 2 * probe_half(set.tmrr) + probe_half(set.rlph) + 24;
    endfunction

    // SCHED_AGE.LEAD from the rule of the specification over every set of the run, without a
    // display port (d = 0) and with Q = 80. S is the switch of 1,200 cycles, the PHY model's
    // handshake, and what the two largest sets add to it.
    function int probe_lead(probe_step_t plan[$]);
      int worst_extra[2] = '{0, 0};
      int maintenance = 0;
      int refresh = 0;
      int wck = 0;
      int cost = 0;
      int longest;
      for (int i = -3; i < plan.size(); i++) begin
        pdc_timing set = (i < 0) ? pdc_timing::set_point(i + 3) : plan[i].set;
        int sp = (i < 0) ? i + 3 : plan[i].sp;
        int extra = probe_switch_extra(set, sp);
        if (extra > worst_extra[0]) begin
          worst_extra[1] = worst_extra[0];
          worst_extra[0] = extra;
        end else if (extra > worst_extra[1]) worst_extra[1] = extra;
        if (probe_maintenance(set) > maintenance) maintenance = probe_maintenance(set);
        if (set.refresh_cost() > refresh) refresh = set.refresh_cost();
        if (set.wck_start() > wck) wck = set.wck_start();
        if (set.age_cost() > cost) cost = set.age_cost();
      end
      longest = 1200 + phy[0].init_time + worst_extra[0] + worst_extra[1];
      if (maintenance > longest) longest = maintenance;
      return longest + refresh + wck + 80 * cost;
    endfunction

    function string probe_sprint(pdc_timing set);
      string text = set.name;
      for (int i = 0; i < PROBE_FIELDS; i++) begin
        if (i % 12 == 0) text = {text, "\n   "};
        text = {text, $sformatf(" %s %0d", probe_names[i], probe_get(set, i))};
      end
      return text;
    endfunction

    // the last set of the plan so far for a set point
    function pdc_timing probe_in_force(int sp);
      for (int k = probe_plan.size() - 1; k >= 0; k--)
        if (probe_plan[k].sp == sp) return probe_plan[k].set;
      return pdc_timing::set_point(sp);
    endfunction

    // Steps of the run: a TIMING_LOAD first, then loads and switches. Each set is drawn again
    // while the lead it needs would not fit SCHED_AGE, and without excursions after ten tries.
    // A load keeps RLPH and WLPH, because the device model cannot tell the cycle of the copy and
    // would expect the data of a read or write sent around it at the wrong latency. A switch
    // draws them like every other field.
    function void probe_make_plan(int steps, string only);
      int sp = 0;
      probe_plan.delete();
      for (int k = 0; k < steps; k++) begin
        probe_step_t step;
        if (k == 0) step.kind = PROBE_LOAD;
        else if (k == 1) step.kind = (seed % 2) ? PROBE_SWITCH : PROBE_LOAD;
        else step.kind = $urandom_range(1) ? PROBE_SWITCH : PROBE_LOAD;
        step.sp = (step.kind == PROBE_LOAD) ? sp : (sp + 1 + $urandom_range(1)) % 3;
        for (int attempt = 0; attempt < 100; attempt++) begin
          probe_step_t trial[$] = probe_plan;
          step.set = probe_draw(step.sp, attempt < 10);
          if (step.kind == PROBE_LOAD) begin
            pdc_timing running = probe_in_force(step.sp);
            step.set.rlph = running.rlph;
            step.set.wlph = running.wlph;
          end
          probe_legalize(step.set, pdc_timing::set_point(step.sp));
          trial.push_back(step);
          if (probe_lead(trial) + 1000 <= 65535) break;
        end
        if (only != "") step.set = probe_isolate(step.set, pdc_timing::set_point(step.sp), only);
        probe_plan.push_back(step);
        sp = step.sp;
      end
    endfunction

    // Every port keeps up to depth reads and depth writes of 1 to 8 beats outstanding.
    task probe_traffic(ref bit stop, input int depth);
      while (!stop) begin
        if (!probe_pause)
          foreach (master[p]) begin
            if (master[p].ar_q.size() + master[p].rd_out < depth)
              master[p].queue(limits_line_burst(0, 7));
            if (master[p].aw_q.size() + master[p].wr_out < depth)
              master[p].queue(limits_line_burst(1, 7));
          end
        @(negedge sys.clk);
      end
    endtask

    task probe_write_bank(int sp, pdc_timing set);
      for (int i = 0; i < PDC_TIMING_WORDS; i++)
        fw.write(PDC_REG_TBANK0 + 12'(PDC_TIMING_STRIDE * sp + 4 * i), set.word(i));
    endtask

    task probe_expect_active(pdc_timing set, string what);
      for (int i = 0; i < PDC_TIMING_WORDS; i++)
        fw.expect_reg(PDC_REG_TACTIVE + 12'(4 * i), set.word(i), what);
    endtask

    // The copy waits for both channels to be idle. We give it load_wait cycles under traffic and
    // then pause the traffic, so a load that waits for empty queues still lands.
    task probe_load(int sp, pdc_timing set, int load_wait, output bit landed);
      logic [31:0] status;
      longint asked;
      landed = 0;
      foreach (dev[c]) dev[c].load_request(set);
      fw.write(PDC_REG_CTRL, 32'(1 << PDC_CTRL_TIMING_LOAD_LSB) | 32'(sp << PDC_CTRL_LOAD_SEL_LSB));
      asked = dfi[0].cycle;
      forever begin
        fw.read(PDC_REG_STATUS, status);
        if (!status[PDC_STATUS_LOAD_PENDING_LSB]) begin
          landed = 1;
          break;
        end
        if (!probe_pause && dfi[0].cycle - asked > load_wait) begin
          $display("[%0d] TIMING_LOAD pending for %0d cycles of traffic, traffic paused",
                   dfi[0].cycle, dfi[0].cycle - asked);
          probe_pause = 1;
        end
        if (dfi[0].cycle - asked > load_wait + cfg.age_cap + 2000) begin
          pdc_report::error("probe", "TIMING_LOAD never landed",
                            $sformatf("asked at cycle %0d, STATUS %h", asked, status));
          probe_pause = 0;
          return;
        end
      end
      foreach (dev[c]) dev[c].load_timing(set);
      $display("[%0d] TIMING_LOAD landed within %0d cycles", dfi[0].cycle, dfi[0].cycle - asked);
      probe_pause = 0;
    endtask

    task probe_check_interrupts(string what);
      logic [31:0] status;
      fw.read(PDC_REG_INT_STATUS, status);
      pdc_report::check((status & PROBE_INT_ERRORS) == 0, "probe", "error interrupt",
                        $sformatf("%s, INT_STATUS %h", what, status));
    endtask

    // A load that never lands ends the plan, because the models would no longer match.
    task probe_step(int k, output bit ok);
      probe_step_t step = probe_plan[k];
      string what = $sformatf("step %0d", k);
      ok = 1;
      if (step.kind == PROBE_LOAD) begin
        $display("[%0d] %s: TIMING_LOAD at set point %0d, %s", dfi[0].cycle, what, step.sp,
                 probe_sprint(step.set));
        probe_write_bank(step.sp, step.set);
        probe_load(step.sp, step.set, 4000, ok);
        if (!ok) return;
        sets[step.sp] = step.set;
        fw.sets[step.sp] = step.set;
        foreach (dev[c]) dev[c].tset[step.sp] = step.set;
        probe_expect_active(step.set, {what, ", TACTIVE after TIMING_LOAD"});
      end else begin
        $display("[%0d] %s: switch from set point %0d to %0d, %s", dfi[0].cycle, what, set_point,
                 step.sp, probe_sprint(step.set));
        probe_write_bank(step.sp, step.set);
        sets[step.sp] = step.set;
        fw.sets[step.sp] = step.set;
        foreach (dev[c]) dev[c].tset[step.sp] = step.set;
        switch_to(step.sp);
        $display("[%0d] %s: set point %0d running", dfi[0].cycle, what, step.sp);
        probe_expect_active(step.set, {what, ", TACTIVE after the switch"});
      end
      probe_check_interrupts(what);
    endtask

    // Random timing sets at or above the testbench sets, loaded by TIMING_LOAD and by switches
    // under mixed traffic to a few hundred hot lines. +probe_field=<field> keeps the draws of
    // the seed but moves that field alone.
    task test_probe_timing();
      string only = "";
      int steps = 4;
      int depth;
      bit stop = 0;
      void'($value$plusargs("probe_field=%s", only));
      void'($value$plusargs("probe_steps=%d", steps));
      if (only != "") void'(probe_index(only));

      probe_make_plan(steps, only);
      cfg.age_lead = probe_lead(probe_plan);
      cfg.age_cap = cfg.age_lead + 1000;
      $display("SCHED_AGE LEAD %0d CAP %0d for %0d steps%s", cfg.age_lead, cfg.age_cap, steps,
               only != "" ? {", ", only, " alone"} : "");

      // refresh with room for a REFAB that waits on long spacings before POSTPONE
      cfg.ref_postpone = 96;
      cfg.ref_urgent = 64;
      cfg.ref_ab_thresh = 80;
      cfg.zq_interval = $urandom_range(6000, 3000);
      cfg.mr4_interval = $urandom_range(2000, 800);
      cfg.osc_interval = $urandom_range(5000, 2500);
      cfg.osc_thresh = 200;
      cfg.page_policy = seed % 3;
      cfg.adapt_min = 2;
      cfg.adapt_max = 16;
      cfg.adapt_step = 2;
      depth = $urandom_range(6, 2);
      limits_hot_lines($urandom_range(400, 200));

      bring_up();
      set_backpressure(90, 10);
      fork
        probe_traffic(stop, depth);
        limits_progress(stop, "random timing sets");
        begin
          foreach (probe_plan[k]) begin
            bit ok;
            wait_cycles($urandom_range(4000, 2000));
            probe_step(k, ok);
            if (!ok) break;
            wait_cycles($urandom_range(6000, 3000));
          end
          stop = 1;
        end
      join
      limits_drain("random timing sets");
      probe_check_interrupts("end of traffic");
      $display("[%0d] worst age %0d of CAP %0d", dfi[0].cycle, age.worst, cfg.age_cap);
    endtask
