// Age cap with few queue entries, included in pdc_top_env

    task run_cap_test(string name, output bit found);
      found = 1;
      case (name)
        "top_cap_few": test_cap_few();
        default: found = 0;
      endcase
    endtask

    localparam int CAP_FEW_CHANNEL = 1;
    localparam int CAP_FEW_CYCLES = 40000;

    // The short set of the cap case. Every field not named here keeps its set point 0 value.
    function pdc_timing cap_few_set(int trefipb);
      pdc_timing set = pdc_timing::set_point(0);
      set.trcd = 2;
      set.trppb = 1;
      set.trpab = 2;
      set.tras = 2;
      set.trc = 4;
      set.trrd = 2;
      set.tfaw = 4;
      set.taad = 2;
      set.tccds = 2;
      set.tccdl = 2;
      set.tccdmw = 4;
      set.trtp = 1;
      set.twtrs = 2;
      set.twtrl = 2;
      set.trtw = 2;
      set.twrpre = 1;
      set.rlph = 4;
      set.wlph = 4;
      set.tpbr2pbr = 2;
      set.tpbr2act = 2;
      set.trfcpb = 4;
      set.trfcab = 4;
      set.twcks = 1;
      set.trefipb = trefipb;
      set.name = $sformatf("cap case, TREFIPB %0d", trefipb);
      return set;
    endfunction

    // byte address of one granule, built from its channel-local address
    function logic [33:0] cap_few_address(int ch, int bank, int row, int col);
      int k = 6 + cfg.ch_bit;
      logic [32:0] local_addr;
      logic [33:0] addr;
      dev_addr_t d;
      local_addr = (33'(row) << 15) | (33'(bank & 3) << 13) | (33'(col >> 1) << 8) |
                   (33'(bank >> 2) << 6) | (33'(col & 1) << 5);
      addr = ((34'(local_addr) >> k) << (k + 1)) | (34'(ch) << k) |
             (34'(local_addr) & ((34'd1 << k) - 1));
      d = map.locate(addr);
      pdc_report::check(d.ch == ch && d.bank == bank && d.row == row && d.col == col, "cap",
                        "address off its granule",
                        $sformatf("%h: ch %0d bank %0d row %0d col %0d, wanted %0d %0d %0d %0d",
                                  addr, d.ch, d.bank, d.row, d.col, ch, bank, row, col));
      return addr;
    endfunction

    // One burst of 32 or 64 bytes. Reads go to granules 0-1 and 4-5 of a row, writes to
    // granules 2-3 and 6-7, so no read overlaps a write.
    function pdc_burst cap_few_burst(bit write);
      int bank = $urandom_range(1);
      int row = $urandom_range(1);
      int line = 2 * $urandom_range(1) + int'(write);
      bit whole = $urandom_range(1);
      int col = 2 * line + (whole ? 0 : $urandom_range(1));
      pdc_burst b = make(write, cap_few_address(CAP_FEW_CHANNEL, bank, row, col), whole ? 1 : 0,
                         5, PDC_BURST_INCR, 8'($urandom_range(3)));
      b.lock = 0;
      return b;
    endfunction

    // write bursts of port 0 with a granule still to reach the device
    function int cap_few_writes_open();
      bit open[int];
      foreach (sb.dev_expect[k])
        foreach (sb.dev_expect[k][i]) open[sb.dev_expect[k][i].tag] = 1;
      return open.num() + master[0].aw_q.size();
    endfunction

    // Port 0 keeps at most two reads and two writes in flight, so the channel never holds more
    // than two entries of each queue.
    task cap_few_traffic(ref bit stop, inout int peak[2]);
      while (!stop) begin
        if (master[0].ar_q.size() + master[0].rd_out < 2) master[0].queue(cap_few_burst(0));
        if (cap_few_writes_open() < 2) master[0].queue(cap_few_burst(1));
        @(negedge sys.clk);
        if (queue_level_wired)
          for (int q = 0; q < 2; q++)
            if (queue_level[CAP_FEW_CHANNEL][q] > peak[q]) peak[q] = queue_level[CAP_FEW_CHANNEL][q];
      end
    endtask

    // SCHED_AGE LEAD 92 and CAP 97, the LEAD rule with S 0, d 0 and Q 4. The seed picks the
    // refresh: off, per-bank at TREFIPB 16 or per-bank at TREFIPB 229.
    task test_cap_few();
      int setting = seed % 3;
      pdc_timing set = cap_few_set(setting == 1 ? 16 : 229);
      int lead_rule = set.refresh_cost() + set.wck_start() + 4 * set.age_cost();
      int peak[2] = '{0, 0};
      string refresh;
      bit stop = 0;

      sets[0] = set;
      fw.sets[0] = set;
      foreach (dev[c]) begin
        dev[c].tset[0] = set;
        dev[c].restart_time();
      end

      // scheduler
      cfg.age_cap = 97;
      cfg.age_lead = 92;
      cfg.wr_hi = 3;
      cfg.wr_lo = 1;
      cfg.rd_batch = 1;
      cfg.wr_batch = 1;
      cfg.early_reads = 0;
      cfg.rearm_reads = 0;
      cfg.page_policy = 0;
      cfg.admit_age = 16;
      cfg.disp_ports = 0;
      pdc_report::check(cfg.age_lead >= lead_rule, "cap", "LEAD below the LEAD rule",
                        $sformatf("LEAD %0d, rule %0d", cfg.age_lead, lead_rule));

      // refresh
      cfg.ref_en = setting != 0;
      cfg.ref_pb_en = 1;
      cfg.ref_pair = 0;
      cfg.ref_postpone = 8;
      cfg.ref_pullin = 4;
      cfg.ref_ab_thresh = 12;
      cfg.ref_urgent = 6;
      cfg.ref_seq_debt = 8;

      // With refresh off the device model would pass its debt limit within the run, so its
      // interval is stretched eight times by the REF_RATE entry of code 0. The controller does
      // not refresh, so the entry changes nothing else.
      if (setting == 0) cfg.ref_rate = 32'h0000_000b;

      refresh = cfg.ref_en ? "per bank" : "off";
      $display("cap: %s, LEAD %0d (rule %0d) CAP %0d, refresh %s", set.name, cfg.age_lead,
               lead_rule, cfg.age_cap, refresh);
      bring_up();
      fw.write(PDC_REG_SCHED_WM2, 32'h0);
      fw.expect_reg(PDC_REG_SCHED_WM2, 32'h0, "SCHED_WM2");
      fw.check_config();
      set_backpressure(100, 0);
      master[0].rd_limit = 2;
      master[0].wr_limit = 2;

      fork
        cap_few_traffic(stop, peak);
        begin
          wait_cycles(CAP_FEW_CYCLES);
          stop = 1;
        end
      join
      wait_idle(20000);
      $display("[%0d] cap: worst age %0d (reads %0d, writes %0d) of CAP %0d", dfi[0].cycle,
               age.worst, age.worst_rd, age.worst_wr, cfg.age_cap);
      if (queue_level_wired)
        $display("cap: ch%0d queue peaks, read %0d write %0d", CAP_FEW_CHANNEL, peak[0], peak[1]);
    endtask
