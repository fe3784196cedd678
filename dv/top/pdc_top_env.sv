// Top-level environment and tests of pdc_top
package pdc_top_env_pkg;

  import pdc_tb_pkg::*;
  import pdc_dev_pkg::*;
  import pdc_phy_pkg::*;
  import pdc_top_pkg::*;

  class pdc_top_env;
    virtual pdc_top_sys_if sys;
    virtual pdc_apb_if apb;
    virtual pdc_axi_if axi[4];
    virtual pdc_dfi_ch_if dfi[2];

    pdc_config cfg;
    pdc_timing sets[3];
    pdc_map map;
    pdc_dev_model dev[2];
    pdc_phy_model phy[2];
    pdc_scoreboard sb;
    pdc_age_monitor age;
    pdc_axi_master master[4];
    pdc_firmware fw;
    pdc_coverage cov;
    pdc_cycle_account account;

    string test_name;
    int seed;
    longint now;
    bit trace;
    bit dev_initialized;
    int set_point;

    // frequency switch measurement
    longint switch_request = -1;
    longint switch_hs_start[2];
    longint switch_hs_done[2];
    longint switch_first_cmd[2];
    bit init_start_last[2];
    bit init_low_seen[2];
    longint switch_worst;

    // reset output check
    longint reset_release = -1;
    bit check_quiet;
    bit apb_watch_on;
    longint apb_quiet_errors;

    function new(virtual pdc_top_sys_if sys, virtual pdc_apb_if apb, virtual pdc_axi_if axi[4],
                 virtual pdc_dfi_ch_if dfi0, virtual pdc_dfi_ch_if dfi1);
      this.sys = sys;
      this.apb = apb;
      this.axi = axi;
      dfi[0] = dfi0;
      dfi[1] = dfi1;
    endfunction

    function void build();
      cfg = new();
      for (int sp = 0; sp < 3; sp++) sets[sp] = pdc_timing::set_point(sp);
      map = new(cfg);
      for (int c = 0; c < 2; c++) begin
        dev[c] = new($sformatf("dev%0d", c), dfi[c], seed * 2 + c);
        dev[c].configure(sets, cfg);
        phy[c] = new($sformatf("phy%0d", c), dfi[c], dev[c]);
      end
      sb = new(map, dev[0], dev[1]);
      age = new(map, dfi[0], dfi[1]);
      for (int p = 0; p < 4; p++) master[p] = new($sformatf("axi%0d", p), p, axi[p], sb, age);
      fw = new(apb, cfg, sets);
      cov = new();
      account = new(dev[0], dev[1], dfi[0], dfi[1], age);
    endfunction

    task run();
      int timeout_cycles;
      if (!$value$plusargs("seed=%d", seed)) seed = 1;
      if (!$value$plusargs("test=%s", test_name)) test_name = "top_smoke";
      if (!$value$plusargs("timeout=%d", timeout_cycles)) timeout_cycles = 400000;
      trace = $test$plusargs("trace");
      void'($urandom(seed));
      build();
      void'($value$plusargs("trace_from=%d", dev[0].trace_from));
      void'($value$plusargs("trace_to=%d", dev[0].trace_to));
      dev[1].trace_from = dev[0].trace_from;
      dev[1].trace_to = dev[0].trace_to;
      if ($value$plusargs("watch=%h", sb.watch_granule)) sb.watching = 1;
      $display("test %s seed %0d", test_name, seed);

      // Both resets start high and fall before the first clock edge, so the asynchronous
      // resets see an edge whatever the random initial state.
      sys.rst_n = 1;
      apb.presetn = 1;
      #100;
      sys.rst_n = 0;
      apb.presetn = 0;
      fw.idle();
      foreach (master[p]) master[p].idle();
      phy[0].start();
      phy[1].start();
      fork
        cycle_loop();
        watchdog(timeout_cycles);
        apb_watch();
      join_none

      case (test_name)
        "top_smoke": test_smoke();
        "top_random": test_random();
        "top_hazard": test_hazard();
        "top_rr_lock": test_rr_lock();
        "top_errors": test_errors();
        "top_reset_ctrl": test_reset_ctrl();
        "top_reset_apb": test_reset_apb();
        "top_reset_first_cycle": test_reset_first_cycle();
        "top_freq": test_freq();
        "top_phyupd": test_phyupd();
        "top_perf_linear": test_perf_linear(0);
        "top_perf_linear_qos": test_perf_linear(1);
        "top_perf_linear_qos_set1": test_perf_linear(1, 1, 20);
        "top_perf_linear_qos_set2": test_perf_linear(1, 2, 20);
        "top_perf_random": test_perf_random();
        "top_perf_display": test_perf_display();
        "top_perf_switch": test_perf_switch();
        "top_sr_switch": test_sr_switch();
        "top_freq_powerdown": test_freq_powerdown();
        "top_apb_reset": test_apb_reset();
        "top_starve_admit": test_starve_admit();
        default: begin
          bit found = 0;
          run_lp_test(test_name, found);
          if (!found) run_data_test(test_name, found);
          if (!found) run_weak_test(test_name, found);
          if (!found) run_cov_test(test_name, found);
          if (!found) run_cover_test(test_name, found);
          if (!found) run_soak_test(test_name, found);
          if (!found) run_switch_test(test_name, found);
          if (!found) run_regs_test(test_name, found);
          if (!found) run_verify_test(test_name, found);
          if (!found) run_line_test(test_name, found);
          if (!found) run_limits_test(test_name, found);
          if (!found) run_list_test(test_name, found);
          if (!found) run_probe_ref_test(test_name, found);
          if (!found) run_probe_test(test_name, found);
          if (!found) run_cap_test(test_name, found);
          if (!found) pdc_report::error("env", "unknown test", test_name);
        end
      endcase
      finish();
    endtask

    task watchdog(int cycles);
      repeat (cycles) @(posedge sys.clk);
      pdc_report::error("env", "watchdog", $sformatf("%0d cycles", cycles));
      print_state();
      $display("TEST FAILED");
      $finish;
    endtask

    function void print_state();
      foreach (master[p])
        $display("  %s: queued AR %0d AW %0d W %0d, outstanding %0d/%0d", master[p].name,
                 master[p].ar_q.size(), master[p].aw_q.size(), master[p].w_q.size(),
                 master[p].rd_out, master[p].wr_out);
    endfunction

    // per-cycle work on the falling edge, handshake sampling just before the rising edge
    task cycle_loop();
      forever begin
        @(negedge sys.clk);
        now = dfi[0].cycle;
        if (sys.rst_n === 1'b1) begin
          longint oldest = FOREVER;
          bit any_b = 0;
          foreach (master[p]) any_b |= master[p].s_b;
          if (any_b)
            foreach (master[p]) begin
              longint o = master[p].oldest_read();
              if (o < oldest) oldest = o;
            end
          if (oldest == FOREVER) oldest = now;
          foreach (master[p]) master[p].take(now, oldest);
          drain_device_logs();
          age.sample(now);
          if ((now & 1023) == 0) age.scan(now);
          watch_switch();
          if (!dev_initialized && sys.irq === 1'b1) begin
            dev_initialized = 1;
            dev[0].set_initialized();
            dev[1].set_initialized();
          end
          foreach (master[p]) master[p].drive();
        end
        #200;
        foreach (master[p]) master[p].sample();
        if (sys.rst_n === 1'b1) account.step(now);
        if (sys.rst_n !== 1'b1 || (check_quiet && now <= reset_release + 2)) quiet_check();
      end
    endtask

    function void drain_device_logs();
      for (int c = 0; c < 2; c++) begin
        while (dev[c].wr_log.size() != 0) sb.device_write(c, dev[c].wr_log.pop_front(), now);
        while (dev[c].rd_log.size() != 0) sb.device_read(c, dev[c].rd_log.pop_front());
      end
    endfunction

    // outputs held low during a controller reset and two cycles after it
    function void quiet_check();
      for (int p = 0; p < 4; p++) begin
        pdc_report::check(axi[p].arready !== 1'b1 && axi[p].awready !== 1'b1 &&
                          axi[p].wready !== 1'b1 && axi[p].rvalid !== 1'b1 &&
                          axi[p].bvalid !== 1'b1, "reset", "AXI output high in reset",
                          $sformatf("port %0d cycle %0d", p, now));
      end
      for (int c = 0; c < 2; c++) begin
        pdc_report::check(dfi[c].dfi_cmd_valid_ph0 !== 1'b1 && dfi[c].dfi_cmd_valid_ph1 !== 1'b1 &&
                          dfi[c].dfi_wrdata_en_ph0 !== 1'b1 && dfi[c].dfi_wrdata_en_ph1 !== 1'b1 &&
                          dfi[c].dfi_rddata_en_ph0 !== 1'b1 && dfi[c].dfi_rddata_en_ph1 !== 1'b1 &&
                          dfi[c].dfi_ctrlupd_req !== 1'b1 && dfi[c].dfi_init_start !== 1'b1 &&
                          dfi[c].dfi_lp_req !== 1'b1 && dfi[c].dfi_reset_n !== 1'b1,
                          "reset", "PHY output high in reset", $sformatf("ch %0d cycle %0d", c, now));
      end
      pdc_report::check(sys.irq !== 1'b1, "reset", "irq high in reset", $sformatf("cycle %0d", now));
    endfunction

    // PREADY and PSLVERR stay low in an APB reset, and an access ending in a controller reset
    // gets PSLVERR
    task apb_watch();
      // A flop with an asynchronous reset that is already low at time zero sees no reset edge
      // in simulation and keeps its random start value until the first pclk edge, so we
      // start one edge later.
      @(posedge apb.pclk);
      forever begin
        @(posedge apb.pclk);
        if (!apb_watch_on) continue;
        if (apb.presetn !== 1'b1) begin
          if (apb.pready === 1'b1 || apb.pslverr === 1'b1) begin
            apb_quiet_errors++;
            pdc_report::error("apb", "PREADY or PSLVERR high in APB reset",
                              $sformatf("pready %b pslverr %b cycle %0d", apb.pready, apb.pslverr,
                                        dfi[0].cycle));
          end
        end else if (sys.rst_n !== 1'b1 && apb.psel === 1'b1 && apb.penable === 1'b1 &&
                     apb.pready === 1'b1 && apb.pslverr !== 1'b1) begin
          apb_quiet_errors++;
          pdc_report::error("apb", "APB access completed without PSLVERR in controller reset",
                            $sformatf("addr %h cycle %0d", apb.paddr, dfi[0].cycle));
        end
      end
    endtask

    // request to the first command after the PHY handshake, per channel
    function void watch_switch();
      for (int c = 0; c < 2; c++) begin
        bit start = dfi[c].dfi_init_start === 1'b1;
        if (trace && start != init_start_last[c])
          $display("[%0d] ch %0d init_start %0b init_complete %0b dfi_frequency %0d", now, c, start,
                   dfi[c].dfi_init_complete, dfi[c].dfi_frequency);
        if (start && !init_start_last[c]) switch_hs_start[c] = now;
        if (start && dfi[c].dfi_init_complete === 1'b0) init_low_seen[c] = 1;
        if (start && dfi[c].dfi_init_complete === 1'b1 && init_low_seen[c]) begin
          init_low_seen[c] = 0;
          switch_hs_done[c] = now;
        end
        init_start_last[c] = start;
        if (switch_request >= 0 && switch_first_cmd[c] < 0 && switch_hs_done[c] > switch_request &&
            !start && (dfi[c].dfi_cmd_valid_ph0 === 1'b1 || dfi[c].dfi_cmd_valid_ph1 === 1'b1))
          switch_first_cmd[c] = now;
      end
    endfunction

    // bring-up
    task reset_controller(int cycles = 8, bit apb_probe = 0);
      assert_controller_reset();
      if (apb_probe) check_apb_in_reset();
      repeat (cycles) @(negedge sys.clk);
      sys.rst_n = 1;
      reset_release = dfi[0].cycle;
    endtask

    // The models and the scoreboard drop what was in flight two cycles into the reset.
    task assert_controller_reset();
      @(negedge sys.clk);
      sys.rst_n = 0;
      check_quiet = 1;
      foreach (master[p]) master[p].reset();
      repeat (2) @(negedge sys.clk);
      drain_device_logs();
      sb.controller_reset();
      age.clear();
      dev_initialized = 0;
    endtask

    task check_apb_in_reset();
      logic [31:0] data;
      fw.read(PDC_REG_ID, data);
      pdc_report::check(fw.last_slverr, "reset", "APB access in controller reset without PSLVERR",
                        $sformatf("ID %h", data));
    endtask

    // first AR and AW after a controller reset, both within four cycles of the release
    function void check_first_accepts(longint accepted_rd, longint accepted_wr);
      pdc_report::check(accepted_rd >= 0 && accepted_rd <= reset_release + 4 &&
                        accepted_wr >= 0 && accepted_wr <= reset_release + 4, "reset",
                        "request not accepted in the first cycle after reset",
                        $sformatf("release %0d AR %0d AW %0d", reset_release, accepted_rd,
                                  accepted_wr));
    endfunction

    task bring_up();
      repeat (5) @(negedge sys.clk);
      apb.presetn = 1;
      sys.rst_n = 1;
      check_quiet = 1;
      reset_release = dfi[0].cycle;
      repeat (10) @(negedge sys.clk);
      init_firmware();
    endtask

    task init_firmware();
      logic [31:0] status;
      logic [31:0] data;

      // APB accesses fail with PSLVERR until a controller reset release has crossed into pclk,
      // so we poll ID before programming anything.
      for (int attempt = 0; attempt < 16; attempt++) begin
        fw.read(PDC_REG_ID, data);
        if (!fw.last_slverr) break;
      end
      pdc_report::check(!fw.last_slverr && data == PDC_ID_VALUE, "env", "ID after reset",
                        $sformatf("ID %h", data));
      fw.build_lists();
      fw.program_all();
      fw.init();
      fw.clear_interrupts(status);
      age.epoch = dfi[0].cycle;
      age.cap = cfg.age_cap;
      set_point = 0;
      sample_status();
    endtask

    task sample_status();
      logic [31:0] status;
      fw.read(PDC_REG_STATUS, status);
      cov.state(status[11:8], status[3:2]);
      cov.state(status[15:12], status[3:2]);
    endtask

    // stimulus
    function pdc_burst make(bit write, logic [33:0] addr, int len, int size = 5,
                            int burst = PDC_BURST_INCR, logic [7:0] id = 0, int strb_pct = 100);
      pdc_burst b = new();
      b.write = write;
      b.addr = addr;
      b.len = len;
      b.size = size;
      b.burst = burst;
      b.id = id;
      b.qos = $urandom_range(15);
      b.lock = ($urandom_range(31) == 0);
      if (write) begin
        b.wdata = new[len + 1];
        b.wstrb = new[len + 1];
        for (int i = 0; i <= len; i++) begin
          int lo, hi;
          logic [31:0] lanes_mask = '0;
          b.lanes(i, lo, hi);
          for (int lane = lo; lane <= hi; lane++) lanes_mask[lane] = 1'b1;
          b.wdata[i] = {$urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(),
                        $urandom(), $urandom()};
          b.wstrb[i] = lanes_mask;
          if ($urandom_range(99) >= strb_pct) b.wstrb[i] = lanes_mask & $urandom();
        end
      end
      b.resp = b.expected_resp(cfg.capacity_mib);
      cov.burst(b);
      return b;
    endfunction

    // a random legal burst inside [base, base + span)
    function pdc_burst random_burst(bit write, logic [33:0] base, longint span, int id_max = 3);
      int kind = $urandom_range(99);
      int size = ($urandom_range(99) < 65) ? 5 : $urandom_range(4);
      int nbytes = 1 << size;
      int burst, len;
      longint offset;
      logic [33:0] addr;
      if (kind < 60) begin
        burst = PDC_BURST_INCR;
        len = ($urandom_range(9) == 0) ? $urandom_range(255) : $urandom_range(15);
      end else if (kind < 80) begin
        burst = PDC_BURST_WRAP;
        len = (2 << $urandom_range(3)) - 1;
      end else begin
        burst = PDC_BURST_FIXED;
        len = $urandom_range(15);
      end
      offset = ({$urandom(), $urandom()} % span);
      addr = base + 34'(offset);
      if (burst == PDC_BURST_WRAP || $urandom_range(99) < 60) addr &= ~34'(nbytes - 1);
      if (burst == PDC_BURST_INCR) begin
        // keep inside its 4 KB page
        longint room = 4096 - longint'(addr & 34'hfff);
        longint aligned_room = (room + (addr & 34'(nbytes - 1))) / nbytes;
        if (len + 1 > aligned_room) len = aligned_room - 1;
        if (len < 0) len = 0;
      end
      return make(write, addr, len, size, burst, $urandom_range(id_max), 85);
    endfunction

    function pdc_burst error_burst(bit write, logic [33:0] base, int kind, logic [7:0] id);
      pdc_burst b;
      // no address lies beyond a full 16 GB capacity
      if (cfg.capacity_mib >= 16384 && kind == 4) kind = 0;
      case (kind)
        0: b = make(write, base + 34'hfe0, 3, 5, PDC_BURST_INCR, id);
        1: b = make(write, base + 34'h40, 2, 5, PDC_BURST_WRAP, id);
        2: b = make(write, base + 34'h44, 3, 4, PDC_BURST_WRAP, id);
        3: b = make(write, base + 34'h80, 19, 5, PDC_BURST_FIXED, id);
        5: b = make(write, base + 34'h100, 1, 6, PDC_BURST_INCR, id);
        6: b = make(write, base + 34'h100, 1, 5, 2'd3, id);
        default: b = make(write, (34'(cfg.capacity_mib) << 20) + 34'(base & 34'hfffff), 1, 5,
                          PDC_BURST_INCR, id);
      endcase
      pdc_report::check(b.resp != PDC_RESP_OKAY, "env", "error burst kind", b.sprint());
      return b;
    endfunction

    // granules that wait for the device on each channel, from the age monitor
    function void count_waiting(output int reads[2], output int writes[2]);
      reads = '{0, 0};
      writes = '{0, 0};
      foreach (age.rd_wait[key]) reads[key >> 28] += age.rd_wait[key].size();
      foreach (age.wr_wait[key]) writes[key >> 28] += age.wr_wait[key].size();
    endfunction

    function void check_queues_full(int reads[2], int writes[2]);
      for (int c = 0; c < 2; c++) begin
        $display("fill: ch%0d %0d read and %0d write granules wait for the device", c, reads[c],
                 writes[c]);
        pdc_report::check(reads[c] >= PDC_RDQ_DEPTH && writes[c] >= PDC_WRQ_DEPTH, "reset",
                          "fill left room in the queues",
                          $sformatf("ch%0d reads %0d writes %0d", c, reads[c], writes[c]));
      end
    endfunction

    task wait_cycles(int n);
      repeat (n) @(negedge sys.clk);
    endtask

    task wait_idle(int max_cycles = 200000);
      int waited = 0;
      forever begin
        bit any = 0;
        foreach (master[p]) any |= master[p].busy();
        if (!any) break;
        @(negedge sys.clk);
        if (++waited > max_cycles) begin
          pdc_report::error("env", "traffic did not drain", $sformatf("%0d cycles", max_cycles));
          print_state();
          break;
        end
      end
    endtask

    task wait_port(int p);
      while (master[p].busy()) @(negedge sys.clk);
    endtask

    function void set_backpressure(int ready_pct, int gap_pct);
      foreach (master[p]) begin
        master[p].rready_pct = ready_pct;
        master[p].bready_pct = ready_pct;
        master[p].ar_gap_pct = gap_pct;
        master[p].aw_gap_pct = gap_pct;
        master[p].w_gap_pct = gap_pct;
      end
    endfunction

    // random traffic on every port, some of it into a shared window for hazards
    task random_traffic(int bursts_per_port, int error_pct = 0, longint span = 64 * 1024);
      for (int n = 0; n < bursts_per_port; n++) begin
        foreach (master[p]) begin
          bit write = $urandom_range(1);
          logic [33:0] base = ($urandom_range(3) == 0) ? 34'h0 : 34'(p) << 20;
          pdc_burst b;
          if ($urandom_range(99) < error_pct)
            b = error_burst(write, base, $urandom_range(6), $urandom_range(3));
          else
            b = random_burst(write, base, span);
          master[p].queue(b);
        end
        forever begin
          bit full = 0;
          foreach (master[p]) full |= master[p].pending() > 60;
          if (!full) break;
          @(negedge sys.clk);
        end
      end
    endtask

    // tests
    task test_smoke();
      bring_up();
      set_backpressure(100, 0);
      for (int p = 0; p < 4; p++) begin
        for (int c = 0; c < 2; c++) begin
          logic [33:0] addr = (34'(p) << 16) | (34'(c) << (6 + cfg.ch_bit));
          master[p].queue(make(1, addr, 1));
          wait_port(p);
          master[p].queue(make(0, addr, 1));
          master[p].queue(make(1, addr + 34'h43, 5, 2, PDC_BURST_INCR, 1, 60));
          wait_port(p);
          master[p].queue(make(0, addr + 34'h40, 1));
          wait_port(p);
        end
      end
      wait_idle();
    endtask

    // Settings a firmware would pick for streaming traffic. Each hash mask folds in one of the
    // row bits 12 and 13 that tell the four ports' linear streams apart.
    function void perf_settings();
      cfg.page_policy = 2;
      cfg.adapt_min = 0;
      cfg.adapt_max = 64;
      cfg.adapt_step = 4;
      cfg.ba_hash0 = 'h11111;
      cfg.ba_hash1 = 'h22222;
      cfg.bg_hash0 = 'h04444;
      cfg.bg_hash1 = 'h08888;
    endfunction

    // recommended write watermarks for mixed traffic, in entries of the write queue
    function void perf_watermarks();
      cfg.wr_hi = 30;
      cfg.wr_lo = 16;
    endfunction

    task test_random();
      case (seed % 3)
        1: ;
        2: begin
          cfg.page_policy = 1;
          cfg.ba_hash0 = 'h00101;
          cfg.bg_hash1 = 'h00022;
        end
        default: perf_settings();
      endcase
      bring_up();
      set_backpressure(70, 25);
      foreach (master[p]) master[p].w_lead = $urandom_range(3);
      random_traffic(300, 2);
      wait_idle();
    endtask

    task test_hazard();
      logic [33:0] addr;
      bring_up();
      set_backpressure(90, 10);
      for (int round = 0; round < 16; round++) begin
        addr = (34'(round) << 12) | (34'(round & 1) << (6 + cfg.ch_bit));

        // read after full write
        master[0].queue(make(1, addr, 1));
        wait_port(0);
        master[1].queue(make(0, addr, 1));
        wait_port(1);
        cov.hazard_hit(0, "read after full write");

        // read after partial write
        master[0].queue(make(1, addr, 1, 5, PDC_BURST_INCR, 2, 30));
        wait_port(0);
        master[0].queue(make(0, addr, 1, 5, PDC_BURST_INCR, 3));
        wait_port(0);
        cov.hazard_hit(1, "read after partial write");

        // full write, partial write, read after both
        master[2].queue(make(1, addr + 34'h40, 1));
        master[2].queue(make(1, addr + 34'h40, 1, 5, PDC_BURST_INCR, 1, 20));
        wait_port(2);
        master[3].queue(make(0, addr + 34'h40, 1));
        wait_port(3);
        cov.hazard_hit(2, "full then partial write then read");

        // write after read
        master[1].queue(make(0, addr + 34'h80, 3));
        wait_port(1);
        master[1].queue(make(1, addr + 34'h80, 3, 5, PDC_BURST_INCR, 0, 50));
        master[1].queue(make(0, addr + 34'h80, 3));
        wait_port(1);
        cov.hazard_hit(3, "write after read");

        // two writes from two ports, then reads; and reads racing writes
        master[0].queue(make(1, addr + 34'hc0, 1));
        master[3].queue(make(1, addr + 34'hc0, 1));
        master[2].queue(make(0, addr + 34'hc0, 1));
        wait_port(0);
        wait_port(3);
        wait_port(2);
        master[1].queue(make(0, addr + 34'hc0, 1));
        wait_port(1);
        cov.hazard_hit(4, "two writes from two ports");

        // same port, write and read outstanding together, partial overlaps
        for (int i = 0; i < 4; i++) begin
          master[2].queue(make(1, addr + 34'(32 * i), 0, 5, PDC_BURST_INCR, i, 50));
          master[2].queue(make(0, addr + 34'(16 * i), 1, 4, PDC_BURST_INCR, i));
        end
        wait_port(2);
        cov.hazard_hit(5, "read and write outstanding together");
      end
      wait_idle();
    endtask

    task test_rr_lock();
      bring_up();
      set_backpressure(40, 0);
      for (int round = 0; round < 12; round++) begin
        logic [33:0] base = 34'(round) << 14;
        // ID 1: 4 KB, 64 granules per channel; ID 2: two granules across both channels
        master[0].queue(make(0, base, 127, 5, PDC_BURST_INCR, 1));
        master[0].queue(make(0, base + 34'h20e0, 1, 5, PDC_BURST_INCR, 2));
        master[0].queue(make(0, base + 34'h30e0, 1, 5, PDC_BURST_INCR, 2));
        master[1].queue(make(1, base + 34'h20e0, 1, 5, PDC_BURST_INCR, 3));
        master[0].queue(make(0, base + 34'h1000, 127, 5, PDC_BURST_INCR, 1));
        master[0].queue(make(0, base + 34'h20e0, 1, 5, PDC_BURST_INCR, 2));
        wait_idle(100000);
      end
    endtask

    task test_errors();
      bring_up();
      cfg.capacity_mib = 4096;
      fw.write(PDC_REG_MAP_CAPACITY, 32'd4096);
      set_backpressure(60, 20);
      for (int n = 0; n < 200; n++) begin
        bit write = $urandom_range(1);
        logic [33:0] base = 34'($urandom_range(255)) << 12;
        pdc_burst b;
        if ($urandom_range(99) < 45) b = error_burst(write, base, $urandom_range(6), 8'h5);
        else b = make(write, base + 34'($urandom_range(63) * 32), $urandom_range(7), 5,
                      PDC_BURST_INCR, 8'h5, 70);
        master[0].queue(b);
        if ($urandom_range(3) == 0) master[1 + $urandom_range(2)].queue(
            $urandom_range(1) ? error_burst(write, base, $urandom_range(6), 8'(n))
                              : random_burst(write, base, 4096, 7));
      end
      wait_idle();
    endtask

    // responses held back and requests sent without gaps
    function void hold_responses();
      foreach (master[p]) begin
        master[p].hold_rready = 1;
        master[p].hold_bready = 1;
        master[p].ar_gap_pct = 0;
        master[p].aw_gap_pct = 0;
        master[p].w_gap_pct = 0;
      end
    endfunction

    // A PHY update that is never released stops both channels.
    task stop_channels();
      for (int c = 0; c < 2; c++) begin
        phy[c].phyupd_hold_min = 1000000;
        phy[c].phyupd_hold_max = 1000000;
        phy[c].request_update_now();
      end
      for (int n = 0; n < 3000; n++) begin
        if (phy[0].upd_state == pdc_phy_model::UPD_HOLD &&
            phy[1].upd_state == pdc_phy_model::UPD_HOLD)
          break;
        @(negedge sys.clk);
      end
      pdc_report::check(phy[0].upd_state == pdc_phy_model::UPD_HOLD &&
                        phy[1].upd_state == pdc_phy_model::UPD_HOLD, "reset",
                        "PHY update not acknowledged", "");
    endtask

    // fill every queue, holding the responses back
    task fill_queues();
      hold_responses();
      foreach (master[p]) begin
        for (int i = 0; i < 40; i++) begin
          master[p].queue(make(0, (34'(p) << 20) + 34'(i * 128), 3));
          master[p].queue(make(1, (34'(p) << 20) + 34'(i * 128 + 64), 1));
        end
      end
      repeat (3000) begin
        bit full = 1;
        foreach (master[p]) full &= master[p].rd_out == 32 && master[p].wr_out == 16;
        if (full) break;
        @(negedge sys.clk);
      end
      foreach (master[p])
        $display("fill: %s %0d reads, %0d writes outstanding", master[p].name, master[p].rd_out,
                 master[p].wr_out);
    endtask

    task release_hold();
      foreach (master[p]) begin
        master[p].hold_rready = 0;
        master[p].hold_bready = 0;
      end
    endtask

    task test_reset_ctrl();
      logic [31:0] data;
      bring_up();
      fill_queues();
      reset_controller(8, 1);
      release_hold();
      wait_cycles(4);
      fw.read(PDC_REG_ID, data);
      init_firmware();
      set_backpressure(80, 20);
      random_traffic(60);
      wait_cycles($urandom_range(2000, 500));
      reset_controller(3);
      init_firmware();
      random_traffic(120);
      wait_idle();
    endtask

    task test_reset_apb();
      logic [31:0] data, old_value, new_value;
      bring_up();
      set_backpressure(80, 20);
      fork
        random_traffic(200);
        begin
          for (int round = 0; round < 4; round++) begin
            wait_cycles($urandom_range(400, 100));
            old_value = cfg.admit_age;
            new_value = 100 + round;
            fork
              fw.write(PDC_REG_QOS_ADMIT_AGE, new_value);
              begin
                repeat (round + 1) @(negedge apb.pclk);
                apb.presetn = 0;
                repeat (3) begin
                  @(negedge apb.pclk);
                  pdc_report::check(apb.pready !== 1'b1 && apb.pslverr !== 1'b1, "apb",
                                    "PREADY or PSLVERR high in APB reset", "");
                end
                apb.presetn = 1;
              end
            join
            // the first access after the release completes normally
            fw.read(PDC_REG_ID, data);
            pdc_report::check(data == PDC_ID_VALUE && !fw.last_slverr, "apb",
                              "first access after APB reset", $sformatf("ID %h", data));
            fw.read(PDC_REG_QOS_ADMIT_AGE, data);
            pdc_report::check(data == old_value || data == new_value, "apb",
                              "write cut by APB reset", $sformatf("%h", data));
            cfg.admit_age = data;
            fw.check_config();
          end
        end
      join
      wait_idle();
    endtask

    task test_reset_first_cycle();
      logic [31:0] data;
      longint accepted;
      bring_up();
      set_backpressure(100, 0);
      for (int round = 0; round < 2; round++) begin
        logic [33:0] addr = 34'h4_0000 + (34'(round) << 8);
        master[0].queue(make(1, addr, 1));
        master[1].queue(make(0, addr + 34'h1000, 1));
        wait_idle();
        @(negedge sys.clk);
        sys.rst_n = 0;
        check_quiet = 1;
        foreach (master[p]) master[p].reset();
        sb.controller_reset();
        age.clear();
        dev_initialized = 0;
        wait_cycles(2);
        master[2].queue(make(0, addr, 1));
        master[3].queue(make(1, addr + 34'h2000, 1));
        wait_cycles(4);
        sys.rst_n = 1;
        reset_release = dfi[0].cycle;
        while (master[2].rd_out == 0 && dfi[0].cycle < reset_release + 50) @(negedge sys.clk);
        accepted = master[2].rd_out ? master[2].rd_id_q[0][0].t_accept : -1;
        $display("reset released at cycle %0d, first AR accepted at %0d", reset_release, accepted);
        pdc_report::check(accepted >= 0 && accepted <= reset_release + 4, "reset",
                          "request not accepted in the first cycle after reset",
                          $sformatf("release %0d accept %0d", reset_release, accepted));
        init_firmware();
        wait_idle();
        master[0].queue(make(0, addr + 34'h2000, 1));
        wait_idle();
      end

      // APB reset, then an access in the first APB cycle
      @(negedge apb.pclk);
      apb.presetn = 0;
      repeat (4) @(negedge apb.pclk);
      apb.presetn = 1;
      fw.read(PDC_REG_ID, data);
      pdc_report::check(data == PDC_ID_VALUE && !fw.last_slverr, "apb",
                        "first access after APB reset", $sformatf("ID %h", data));
      fw.check_config();
    endtask

    task switch_to(int target);
      fw.freq_switch(target);
      set_point = target;
      sample_status();
    endtask

    task test_freq();
      logic [31:0] status;
      int order[5] = '{1, 2, 0, 2, 1};
      bring_up();
      set_backpressure(80, 20);
      fork
        random_traffic(250);
        foreach (order[i]) begin
          wait_cycles($urandom_range(1500, 300));
          switch_to(order[i]);
        end
      join
      wait_idle();

      // self-refresh when idle, then a switch straight out of it
      cfg.sr_idle = 300;
      fw.write(PDC_REG_PWR_SR_IDLE, 300);
      fw.wait_status(PDC_STATUS_CH0_POWER_LSB, 4, 2, "channel 0 in self-refresh");
      sample_status();
      switch_to(0);
      random_traffic(40);
      wait_idle();
      fw.wait_status(PDC_STATUS_CH0_POWER_LSB, 4, 2, "channel 0 in self-refresh");
      switch_to(2);
      master[0].queue(make(0, 34'h0, 3));
      wait_idle();
      cfg.sr_idle = 0;
      fw.write(PDC_REG_PWR_SR_IDLE, 0);
      switch_to(0);
      random_traffic(40);
      wait_idle();
      fw.clear_interrupts(status);
      pdc_report::check(status[PDC_INT_STATUS_FREQ_DONE_LSB], "env", "FREQ_DONE not set",
                        $sformatf("INT_STATUS %h", status));
    endtask

    task test_phyupd();
      bring_up();
      set_backpressure(85, 10);
      phy[0].phyupd_rate = 8;
      phy[1].phyupd_rate = 8;
      fork
        random_traffic(250);
        repeat (12) begin
          wait_cycles($urandom_range(800, 200));
          phy[$urandom_range(1)].request_update();
        end
      join
      wait_idle();
      for (int c = 0; c < 2; c++) begin
        $display("phy%0d: %0d updates, %0d with data in flight", c, phy[c].phyupd_count,
                 phy[c].phyupd_midburst);
        pdc_report::check(phy[c].phyupd_midburst > 0, "env", "no PHY update with data in flight",
                          $sformatf("ch %0d", c));
      end
    endtask

    function void perf(string what, real value, real target, bit at_most);
      bit ok = at_most ? value <= target : value >= target;
      $display("PERF %s %0.3f %0.3f", what, value, target);
      if (!ok) pdc_report::error("perf", what, $sformatf("%0.3f against %0.3f", value, target));
      else pdc_report::check(1, "perf", what, "");
    endfunction

    function real utilization();
      return (phy[0].utilization() + phy[1].utilization()) / 2.0;
    endfunction

    // measurement window of the perf tests
    function void window_start();
      phy[0].util_reset();
      phy[1].util_reset();
      account.reset();
`ifndef PDC_GATE_NETLIST
      pdc_sched_acct_pkg::start();
`endif
    endfunction

    function void window_end(string what);
      account.enabled = 0;
      account.print(what);
`ifndef PDC_GATE_NETLIST
      pdc_sched_acct_pkg::print(what);
`endif
    endfunction

    // Open pages and a plain map, so each port's stream runs down the rows of both channels,
    // with per-bank refresh.
    function void linear_settings();
      cfg.page_policy = 0;
      cfg.ch_bit = 2;
      cfg.ba_hash0 = 0;
      cfg.ba_hash1 = 0;
      cfg.bg_hash0 = 0;
      cfg.bg_hash1 = 0;
      cfg.wr_hi = 30;
      cfg.wr_lo = 16;
      cfg.rd_batch = 16;
      cfg.wr_batch = 16;
      cfg.ref_en = 1;
      cfg.ref_pb_en = 1;
      cfg.ref_pair = 0;
      cfg.ref_postpone = 64;
      cfg.ref_pullin = 32;
      cfg.ref_urgent = 48;
      cfg.ref_ab_thresh = 200;
      cfg.ref_seq_debt = 16;
    endfunction

    // Port p starts at p GiB plus a 4 KB page below 4 MiB, from the seed, from a fixed start
    // set or from +linear_start<p>=<hex>. The seed's draw is taken even when a set or a
    // plusarg replaces it, so the later draws stay the same.
    function void linear_starts(output logic [33:0] start[4], input int start_set = 0);
      logic [33:0] fixed[2][4] = '{
        '{34'h0_0008_b000, 34'h0_4037_8000, 34'h0_8015_e000, 34'h0_c03c_e000},
        '{34'h0_0027_c000, 34'h0_4015_0000, 34'h0_8031_d000, 34'h0_c029_b000}};
      foreach (start[p]) begin
        logic [33:0] given;
        start[p] = (34'(p) << 30) + (34'($urandom_range(1023)) << 12);
        if (start_set > 0) start[p] = fixed[start_set - 1][p];
        if ($value$plusargs($sformatf("linear_start%0d=%%h", p), given)) start[p] = given;
        pdc_report::check((start[p] & 34'hfff) == 0, "env", "linear start not 4 KB aligned",
                          $sformatf("port %0d start %h", p, start[p]));
        $display("linear: %s starts at %h", master[p].name, start[p]);
      end
    endfunction

    // 4 KB reads, one after the other on each port, with IDs 0 to 3 or all on ID 0. With mixed
    // QoS each burst keeps the random QoS of make(), and its lock too unless lock_in gives one
    // lock in lock_in bursts. An ID is drawn only with random_ids, so a stream on ID 0 takes no
    // random number for it.
    task linear_reads(ref bit stop, input logic [33:0] start[4], input bit mixed_qos,
                      input bit random_ids = 1, input int lock_in = 0);
      logic [33:0] next[4] = start;
      int bursts = 0;
      int locked = 0;
      while (!stop) begin
        foreach (master[p]) begin
          if (master[p].ar_q.size() < 4) begin
            logic [7:0] id = 0;
            pdc_burst b;
            if (random_ids) id = 8'($urandom_range(3));
            b = make(0, next[p], 127, 5, PDC_BURST_INCR, id);
            if (!mixed_qos) begin
              b.qos = 0;
              b.lock = 0;
            end
            else if (lock_in > 0) b.lock = ($urandom_range(lock_in - 1) == 0);
            bursts++;
            locked += b.lock;
            master[p].queue(b);
            next[p] += 34'h1000;
          end
        end
        @(negedge sys.clk);
      end
      $display("linear: %0d bursts queued, %0d exclusive", bursts, locked);
    endtask

    task test_perf_linear(bit mixed_qos, int start_set = 0, int lock_in = 0);
      bit stop = 0;
      logic [33:0] start[4];
      longint outstanding[4];
      linear_settings();
      linear_starts(start, start_set);
      bring_up();
      set_backpressure(100, 0);
      foreach (master[p]) master[p].rd_limit = PDC_RD_OUTSTANDING;
      fork
        linear_reads(stop, start, mixed_qos, 1, lock_in);
        begin
          wait_cycles(3000);
          window_start();
          repeat (20000) begin
            @(negedge sys.clk);
            foreach (master[p]) outstanding[p] += master[p].rd_out;
          end
          window_end("linear");
          foreach (master[p])
            $display("linear: %s %0.1f reads outstanding on average", master[p].name,
                     real'(outstanding[p]) / 20000.0);
          perf("linear_read_utilization", utilization(), 0.90, 0);
          stop = 1;
        end
      join
      wait_idle();
    endtask

    // 64-byte bursts over 1 GB, two reads per write
    task keep_random(ref bit stop, input int first_port, input int ready_pct);
      while (!stop) begin
        for (int p = first_port; p < 4; p++) begin
          if (master[p].ar_q.size() + master[p].aw_q.size() < 6) begin
            logic [33:0] addr = 34'({$urandom()} & 32'h3fff_ffc0);
            master[p].queue(make($urandom_range(2) == 0, addr, 1));
          end
        end
        @(negedge sys.clk);
      end
    endtask

    task test_perf_random();
      bit stop = 0;
      perf_settings();
      perf_watermarks();
      bring_up();
      set_backpressure(100, 0);
      fork
        keep_random(stop, 0, 100);
        begin
          wait_cycles(3000);
          window_start();
          wait_cycles(20000);
          window_end("random");
          perf("random_64b_utilization", utilization(), 0.65, 0);

          // Without a display port all 48 read entries are open to the ports.
          if (queue_level_wired)
            for (int c = 0; c < 2; c++)
              perf($sformatf("random_ch%0d_read_queue_peak", c), account.level_peak[c][0],
                   PDC_RDQ_DEPTH, 0);
          stop = 1;
        end
      join
      wait_idle();
    endtask

    task test_perf_display();
      bit stop = 0;
      perf_settings();
      perf_watermarks();
      bring_up();
      cfg.disp_ports = 1;
      cfg.disp_crit_age = 150;
      cfg.reg_en[0] = 1;
      cfg.reg_rate[0] = 64;
      cfg.reg_limit[0] = 64;
      fw.program_config();
      set_backpressure(100, 0);
      master[0].rd_limit = 8;
      fork
        begin
          bit stop_other = 0;
          fork
            keep_random(stop_other, 1, 100);
            begin
              while (!stop) @(negedge sys.clk);
              stop_other = 1;
            end
          join
        end
        begin
          wait_cycles(2000);
          master[0].lat_worst = 0;
          master[0].lat_valid_worst = 0;
          window_start();
          repeat (600) begin
            master[0].queue(make(0, 34'({$urandom()} & 32'h3fff_ffc0), 1, 5, PDC_BURST_INCR, 0));
            wait_cycles($urandom_range(40, 10));
          end
          wait_port(0);
          window_end("display");
          $display("display run utilization %0.3f", utilization());
          // The latency runs from ARVALID, so a read held off by ARREADY counts in full.
          $display("display worst latency from AR accept %0d", master[0].lat_worst);
          perf("display_worst_read_latency", master[0].lat_valid_worst, 400, 1);
          stop = 1;
        end
      join
      wait_idle();
    endtask

    task test_perf_switch();
      bit stop = 0;
      int targets[3] = '{1, 2, 0};
      perf_settings();
      perf_watermarks();
      bring_up();
      set_backpressure(100, 0);
      fork
        keep_random(stop, 0, 100);
        begin
          foreach (targets[i]) begin
            longint result;
            wait_cycles(3000);
            switch_first_cmd = '{-1, -1};
            switch_hs_done = '{-1, -1};
            foreach (master[p])
              $display("switch to %0d: %s has %0d reads and %0d writes outstanding", targets[i],
                       master[p].name, master[p].rd_out, master[p].wr_out);
            switch_request = dfi[0].cycle;
            fw.freq_switch(targets[i]);
            wait_cycles(200);
            result = 0;
            for (int c = 0; c < 2; c++) begin
              longint phy_time = switch_hs_done[c] - switch_hs_start[c];
              longint span = switch_first_cmd[c] - switch_request - phy_time;
              if (switch_first_cmd[c] < 0) span = 999999;
              $display("switch to %0d ch %0d: request %0d, PHY handshake %0d cycles, first command %0d",
                       targets[i], c, switch_request, phy_time, switch_first_cmd[c]);
              if (span > result) result = span;
            end
            perf($sformatf("switch_to_%0d_cycles", targets[i]), result, 1200, 1);
            set_point = targets[i];
            switch_request = -1;
          end
          stop = 1;
        end
      join
      wait_idle();
    endtask

    // switch span of the last request, PHY handshake excluded, worst of the two channels
    function longint switch_span();
      longint result = 0;
      for (int c = 0; c < 2; c++) begin
        longint phy_time = switch_hs_done[c] - switch_hs_start[c];
        longint span = switch_first_cmd[c] - switch_request - phy_time;
        if (switch_first_cmd[c] < 0 || switch_hs_done[c] < switch_request) span = 999999;
        $display("switch ch %0d: request %0d, PHY handshake %0d cycles, first command %0d", c,
                 switch_request, phy_time, switch_first_cmd[c]);
        if (span > result) result = span;
      end
      return result;
    endfunction

    task measured_switch(int target, string what);
      logic [31:0] status;
      switch_first_cmd = '{-1, -1};
      switch_hs_done = '{-1, -1};
      switch_request = dfi[0].cycle;
      fw.freq_switch(target);
      set_point = target;
      while (dfi[0].cycle < switch_request + 1300 &&
             (switch_first_cmd[0] < 0 || switch_first_cmd[1] < 0))
        @(negedge sys.clk);
      perf($sformatf("%s_to_%0d_cycles", what, target), switch_span(), 1200, 1);
      switch_request = -1;
      fw.clear_interrupts(status);
      pdc_report::check(status[PDC_INT_STATUS_FREQ_DONE_LSB], "env", "FREQ_DONE not set",
                        $sformatf("INT_STATUS %h", status));
      sample_status();
    endtask

    // reads and writes of 64 bytes to one channel only
    function logic [33:0] channel_address(int ch);
      logic [33:0] addr = 34'({$urandom()} & 32'h000f_ffc0);
      addr[6 + cfg.ch_bit] = 1'(ch);
      return addr;
    endfunction

    task test_sr_switch();
      bring_up();
      set_backpressure(100, 0);
      for (int round = 0; round < 3; round++) begin
        int target = (set_point + 1) % 3;
        fw.write(PDC_REG_CTRL, 32'(1 << PDC_CTRL_SR_REQ_LSB));
        fw.wait_status(PDC_STATUS_CH0_POWER_LSB, 4, 2, "channel 0 in self-refresh");
        fw.wait_status(PDC_STATUS_CH1_POWER_LSB, 4, 2, "channel 1 in self-refresh");
        sample_status();

        // traffic wakes both channels as the switch is requested
        foreach (master[p]) begin
          master[p].queue(make(0, channel_address(p % 2), 1));
          master[p].queue(make(1, channel_address((p + 1) % 2), 1));
        end
        measured_switch(target, "sr_switch");
        random_traffic(30);
        wait_idle();
      end
    endtask

    task test_freq_powerdown();
      bit stop = 0;
      bring_up();
      set_backpressure(100, 0);
      cfg.pd_idle = 40;
      fw.write(PDC_REG_PWR_PD_IDLE, 40);
      fork
        while (!stop) begin
          foreach (master[p])
            if (master[p].ar_q.size() + master[p].aw_q.size() < 2)
              master[p].queue(make($urandom_range(2) == 0, channel_address(0), 1));
          @(negedge sys.clk);
        end
        begin
          int order[3] = '{1, 2, 0};
          foreach (order[i]) begin
            fw.wait_status(PDC_STATUS_CH1_POWER_LSB, 4, 1, "channel 1 in power-down");
            sample_status();
            measured_switch(order[i], "powerdown_switch");
            wait_cycles(500);
          end
          stop = 1;
        end
      join
      wait_idle();
    endtask

    // presetn pulse inside an APB write to a timing word, under traffic
    task test_apb_reset();
      logic [31:0] data, old_value, new_value;
      bring_up();
      set_backpressure(80, 20);
      fork
        random_traffic(200);
        begin
          for (int round = 0; round < 6; round++) begin
            // every bit of T3 belongs to a field, so any value reads back as written
            int n = round % 3;
            int word = 3;
            logic [11:0] addr = PDC_REG_TBANK0 + 12'(PDC_TIMING_STRIDE * n + 4 * word);
            wait_cycles($urandom_range(400, 100));
            old_value = sets[n].word(word);
            new_value = old_value + 32'h0101_0101;
            fork
              fw.write(addr, new_value);
              begin
                repeat (round % 4 + 1) @(negedge apb.pclk);
                apb.presetn = 0;
                repeat (3) @(negedge apb.pclk);
                apb.presetn = 1;
              end
            join
            fw.read(addr, data);
            $display("round %0d: TBANK%0d word %0d reads %h (old %h, new %h)", round, n, word,
                     data, old_value, new_value);
            pdc_report::check(data == old_value || data == new_value, "apb",
                              "timing word neither old nor new after APB reset",
                              $sformatf("TBANK%0d word %0d %h", n, word, data));

            // put the set back and check the rest of the bank
            fw.write(addr, old_value);
            for (int i = 0; i < PDC_TIMING_WORDS; i++)
              fw.expect_reg(PDC_REG_TBANK0 + 12'(PDC_TIMING_STRIDE * n + 4 * i), sets[n].word(i),
                            "timing word");
            fw.check_config();
          end
        end
      join
      wait_idle();
    endtask

    // Ports 1 to 3 keep channel 0 full at QoS 15 while port 0 sends single reads at QoS 0.
    // QOS_ADMIT_AGE must get each of them admitted, so none may wait longer than the age cap.
    task test_starve_admit();
      bit stop = 0;
      longint worst = 0;
      bring_up();
      set_backpressure(100, 0);
      fork
        while (!stop) begin
          for (int p = 1; p < 4; p++)
            if (master[p].ar_q.size() + master[p].aw_q.size() < 6) begin
              pdc_burst b = make($urandom_range(2) == 0, channel_address(0), 1);
              b.qos = 15;
              b.lock = 0;
              master[p].queue(b);
            end
          @(negedge sys.clk);
        end
        begin
          wait_cycles(2000);
          repeat (8) begin
            pdc_burst b = make(0, channel_address(0), 0);
            b.qos = 0;
            b.lock = 0;
            master[0].lat_valid_worst = 0;
            master[0].queue(b);
            wait_port(0);
            $display("QoS 0 read: %0d cycles from ARVALID", master[0].lat_valid_worst);
            if (master[0].lat_valid_worst > worst) worst = master[0].lat_valid_worst;
            wait_cycles($urandom_range(300, 50));
          end
          stop = 1;
        end
      join
      perf("starved_read_latency", worst, cfg.age_cap, 1);
      wait_idle();
    endtask

    // Periodic MR4 and oscillator reads and PHY updates keep coming on their own intervals
    // after the traffic is done, so one can still be open when the test ends. We stop at the
    // first cycle in which none is, sampled after the models have stepped. A channel that
    // never gets there is left to the final checks, which report what is still open.
    task wait_maintenance_idle(int max_cycles = 20000);
      for (int waited = 0; waited < max_cycles; waited++) begin
        bit open = 0;
        @(negedge sys.clk);
        #100;
        foreach (phy[c])
          open |= phy[c].data_in_flight() != 0 ||
                  (phy[c].upd_state != pdc_phy_model::UPD_IDLE && !phy[c].ack_stuck_ok);
        if (!open) return;
      end
    endtask

    // A write gets its B once it is queued, so the last writes of a test can still be queued
    // when the traffic ends, for example behind a queue of one-bank conflicts that drains at one
    // row cycle an entry. We give them up to the age cap to reach the device.
    task wait_writes_written(int max_cycles);
      for (int waited = 0; waited < max_cycles && sb.dev_expect.size() != 0; waited++)
        @(negedge sys.clk);
    endtask

    // end of test
    task finish();
      logic [31:0] status;
      wait_cycles(500);
      if (sys.rst_n === 1'b1) wait_writes_written(age.cap);
      if (sys.rst_n === 1'b1 && apb.presetn === 1'b1) begin
        fw.read(PDC_REG_INT_STATUS, status);
        pdc_report::check(status[PDC_INT_STATUS_LIST_ERR_LSB] == 0 &&
                          status[PDC_INT_STATUS_PHY_TIMEOUT_LSB] == 0 &&
                          status[PDC_INT_STATUS_REF_OVERFLOW_MSB:PDC_INT_STATUS_REF_OVERFLOW_LSB] == 0,
                          "env", "error interrupt at the end", $sformatf("INT_STATUS %h", status));
      end
      wait_maintenance_idle();
      drain_device_logs();
      age.scan(dfi[0].cycle);
      sb.end_check();
      for (int c = 0; c < 2; c++) begin
        dev[c].final_check();
        phy[c].final_check();
        $display("%s", dev[c].sprint_stats());
        cov.refresh(dev[c].op_count[PDC_OP_REFAB] != 0 ? 1 : 0);
        if (dev[c].op_count[PDC_OP_REFPB] != 0) cov.refresh(cfg.ref_pair ? 2 : 0);
      end
      foreach (master[p]) $display("%s", master[p].sprint_stats());
      $display("scoreboard: %0d read beats, %0d write granules, %0d device writes, choices %0d, new %0d, old %0d",
               sb.read_beats, sb.write_granules, sb.device_writes, sb.hit_choice, sb.hit_new_value,
               sb.hit_old_value);
      $display("PERF worst_age %0d %0d", age.worst, age.cap);
      if (age.matched == 0 && sb.write_granules + sb.read_beats > 0)
        pdc_report::error("age", "no column command matched", "the age check saw nothing");
      cov.print();
      void'(pdc_report::finish());
      $finish;
    endtask

    // frequency change, power and maintenance tests
    `include "pdc_top_tests_lp.svh"
    `include "pdc_top_tests_weak.svh"

    // data path, reset and throughput tests
    `include "pdc_top_tests_data.svh"

    // coverage closure tests
    `include "pdc_top_tests_cov.svh"
    `include "pdc_top_tests_cover.svh"

    // long mixed-traffic soak tests
    `include "pdc_top_tests_soak.svh"

    // spacings across a set-point switch
    `include "pdc_top_tests_switch.svh"

    // status register tests
    `include "pdc_top_tests_regs.svh"

    // refresh rate checks from the PHY commands
    `include "pdc_top_tests_verify.svh"

    // line accesses, forwarding and refresh order
    `include "pdc_top_tests_line.svh"

    // timing and refresh settings at the edge of their range
    `include "pdc_top_tests_limits.svh"

    // command-list errors inside a switch
    `include "pdc_top_tests_list.svh"
    `include "pdc_top_tests_probe_ref.svh"
    `include "pdc_top_tests_probe_tim.svh"

    // age cap with few queue entries
    `include "pdc_top_tests_cap.svh"
  endclass

endpackage
