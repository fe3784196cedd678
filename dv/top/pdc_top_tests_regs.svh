// Status register tests, included in pdc_top_env

    task run_regs_test(string name, output bit found);
      found = 1;
      case (name)
        "top_regs_drop": test_regs_drop();
        "top_regs_wm2": test_regs_wm2();
        default: found = 0;
      endcase
    endtask

    // Commands dropped at issue

    longint drops_seen[2];

    // We add up the bench's per-cycle drop pulses of each channel and start again from zero
    // whenever the controller is in reset, as the register does.
    task count_drops();
      forever begin
        @(negedge sys.clk);
        for (int c = 0; c < 2; c++) begin
          if (sys.rst_n !== 1'b1) drops_seen[c] = 0;
          else drops_seen[c] += issue_drops[c];
        end
      end
    endtask

    function longint drop_limit(longint count);
      return (count > 'hFFFF) ? 'hFFFF : count;
    endfunction

    // The register is sampled somewhere inside the APB access, and refresh can still drop a
    // command while the bus is quiet, so the read must lie between the counts before and after
    // the access.
    task check_drops(string when);
      logic [31:0] data;
      longint low[2];
      longint high[2];
      longint value[2];

      low = drops_seen;
      fw.read(PDC_REG_SCHED_DROP, data);
      high = drops_seen;
      value[0] = data[PDC_SCHED_DROP_CH0_MSB:PDC_SCHED_DROP_CH0_LSB];
      value[1] = data[PDC_SCHED_DROP_CH1_MSB:PDC_SCHED_DROP_CH1_LSB];

      for (int c = 0; c < 2; c++) begin
        $display("SCHED_DROP %s ch%0d reads %0d, bench counted %0d to %0d", when, c, value[c],
                 low[c], high[c]);
        pdc_report::check(!fw.last_slverr && value[c] >= drop_limit(low[c]) &&
                          value[c] <= drop_limit(high[c]), "regs", "SCHED_DROP count",
                          $sformatf("%s ch%0d reads %0d, bench %0d to %0d", when, c, value[c],
                                    low[c], high[c]));
      end
    endtask

    task random_drops(int cycles);
      bit stop = 0;
      fork
        keep_random(stop, 0, 100);
        begin
          wait_cycles(cycles);
          stop = 1;
        end
      join
      wait_idle();
    endtask

    // Random 64-byte traffic with the performance settings, which gives a few drops per
    // thousand cycles. A write must leave the count alone, and a controller reset clears it.
    task test_regs_drop();
      fork
        count_drops();
      join_none
      perf_settings();
      perf_watermarks();
      bring_up();
      set_backpressure(100, 0);
      check_drops("after init");

      random_drops(10000);
      check_drops("after traffic");

      fw.write(PDC_REG_SCHED_DROP, 32'hFFFF_FFFF);
      check_drops("after a write");

      reset_controller();
      init_firmware();
      check_drops("after a controller reset");

      random_drops(10000);
      check_drops("after more traffic");
      if (drops_seen[0] + drops_seen[1] == 0)
        $display("SCHED_DROP: no command was dropped after the reset, so only zero was checked");
    endtask

    // Early end of write batches

    // SCHED_WM2 holds its reset value after a controller reset and reads back as written.
    task test_regs_wm2();
      logic [31:0] value = {18'h0, 6'd12, 2'b0, 6'd5};
      bring_up();
      fw.expect_reg(PDC_REG_SCHED_WM2, PDC_RST_SCHED_WM2, "SCHED_WM2 at its reset value");
      fw.write(PDC_REG_SCHED_WM2, value);
      fw.expect_reg(PDC_REG_SCHED_WM2, value, "SCHED_WM2 as written");
      fw.write(PDC_REG_SCHED_WM2, 32'hffff_ffff);
      fw.expect_reg(PDC_REG_SCHED_WM2, 32'h0000_3f3f, "SCHED_WM2 undefined bits");
      reset_controller(8);
      init_firmware();
      fw.expect_reg(PDC_REG_SCHED_WM2, PDC_RST_SCHED_WM2, "SCHED_WM2 after a controller reset");
      random_traffic(20);
      wait_idle();
    endtask
