// Refresh rate against the MR4 code from the PHY commands, included in pdc_top_env

    task run_verify_test(string name, output bit found);
      found = 1;
      case (name)
        "top_verify_refresh_walk": test_verify_refresh_walk(0);
        "top_verify_refresh_walk_sr": test_verify_refresh_walk(1);
        "top_verify_refresh_walk_switch": test_verify_refresh_walk(2);
        default: found = 0;
      endcase
    endtask

    pdc_refresh_ref verify_ref[2];

    // Channel 0 takes these codes in order and channel 1 in reverse, so nearly every step moves
    // by two or three codes, up and down. A quarter interval is left out, because in pair mode it
    // asks for a REFpb more often than TPBR2PBR allows at every set point.
    int verify_codes[8] = '{0, 3, 1, 3, 0, 2, 0, 3};

    function void verify_code(int c, int code);
      dev[c].rate_code = 3'(code);
      verify_ref[c].reported_code = code;
    endfunction

    // The references start at the first interrupt, which is LIST_DONE of the init list, as the
    // device model does.
    task verify_start_monitor();
      foreach (verify_ref[c]) begin
        verify_ref[c] = new($sformatf("refresh%0d", c), dfi[c], cfg, sets);
        verify_ref[c].reported_code = dev[c].rate_code;
      end
      fork
        begin
          bit started = 0;
          forever begin
            @(negedge sys.clk);
            if (!started && sys.irq === 1'b1) begin
              started = 1;
              foreach (verify_ref[c]) verify_ref[c].start(0);
            end
            foreach (verify_ref[c]) verify_ref[c].step();
          end
        end
      join_none
    endtask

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
    endtask
