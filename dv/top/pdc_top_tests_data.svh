// Data path, reset and throughput tests, included in pdc_top_env

    task run_data_test(string name, output bit found);
      found = 1;
      case (name)
        "top_fwd_isolation": test_fwd_isolation();
        "top_partial_hit": test_partial_hit();
        "top_reset_full": test_reset_full();
        "top_display_stream": test_display_stream();
        "top_random_hot": test_random_hot();
        default: found = 0;
      endcase
    endtask

    // byte address of a device granule, the inverse of the address map
    function logic [33:0] device_address(int ch, int bank, int row, int col);
      int k = 6 + cfg.ch_bit;
      logic [17:0] r = 18'(row);
      logic [32:0] l = '0;
      logic [33:0] a;
      dev_addr_t back;
      l[32:15] = r;
      l[14:13] = 2'(bank) ^ {^(r & 18'(cfg.ba_hash1)), ^(r & 18'(cfg.ba_hash0))};
      l[12:8] = 5'(col >> 1);
      l[7:6] = 2'(bank >> 2) ^ {^(r & 18'(cfg.bg_hash1)), ^(r & 18'(cfg.bg_hash0))};
      l[5] = col[0];
      a = ((34'(l) >> k) << (k + 1)) | (34'(ch) << k) | (34'(l) & ((34'd1 << k) - 1));
      back = map.locate(a);
      pdc_report::check(back.ch == ch && back.bank == bank && back.row == row && back.col == col,
                        "env", "device address", $sformatf("%h", a));
      return a;
    endfunction

    // Forward isolation

    pdc_burst fwd_reads[4][$];
    bit fwd_stop;

    // Port p writes 64 bytes with every strobe set and reads them back as soon as the B is in,
    // keeping up to in_flight such pairs. Reads are collected with their times.
    task forward_stream(int p, int pairs, int in_flight);
      pdc_burst writes[$];
      logic [33:0] next = (34'(p) << 24) + 34'h0080_0000 + (34'($urandom_range(255)) << 12);
      int sent = 0;
      while ((!fwd_stop && sent < pairs) || writes.size() != 0) begin
        while (writes.size() != 0 && writes[0].t_done >= 0) begin
          pdc_burst w = writes.pop_front();
          pdc_burst r = make(0, w.addr, 1, 5, PDC_BURST_INCR, w.id);
          master[p].queue(r);
          fwd_reads[p].push_back(r);
        end
        if (!fwd_stop && sent < pairs && writes.size() < in_flight) begin
          pdc_burst w = make(1, next, 1, 5, PDC_BURST_INCR, 8'(sent));
          master[p].queue(w);
          writes.push_back(w);
          sent++;
          next += 34'h40;
        end
        @(negedge sys.clk);
      end
    endtask

    // worst AR-to-RLAST latency of the forwarded reads in the list, and their number
    function void forward_latency(pdc_burst reads[$], output longint worst, output int forwarded,
                                  output int total);
      pdc_burst slowest;
      worst = 0;
      forwarded = 0;
      total = 0;
      foreach (reads[i]) begin
        if (reads[i].t_done < 0) continue;
        total++;
        if (!reads[i].forwarded) continue;
        forwarded++;
        if (reads[i].t_done - reads[i].t_accept > worst) begin
          worst = reads[i].t_done - reads[i].t_accept;
          slowest = reads[i];
        end
      end
      if (slowest != null)
        $display("  slowest forwarded read %s: AR %0d, RLAST %0d", slowest.sprint(),
                 slowest.t_accept, slowest.t_done);
    endfunction

    // In one phase of forwarding traffic port 0 runs 48 write and read pairs and ports 1 to 3
    // run theirs for the whole phase. With stall set, port 0 keeps RREADY low until the end.
    task forward_phase(bit stall, int cycles, output longint worst[4], output int forwarded[4],
                       output int total[4]);
      longint phase_end;
      string phase_name = "control";
      if (stall) phase_name = "stall";
      foreach (fwd_reads[p]) fwd_reads[p].delete();
      fwd_stop = 0;
      master[0].hold_rready = stall;
      fork
        forward_stream(0, 48, 8);
        forward_stream(1, 100000, 4);
        forward_stream(2, 100000, 4);
        forward_stream(3, 100000, 4);
        begin
          wait_cycles(cycles);
          $display("%s: port 0 has %0d reads outstanding", phase_name, master[0].rd_out);
          if (stall)
            pdc_report::check(master[0].rd_out >= 16, "fwd", "port 0 stalled with few reads",
                              $sformatf("%0d outstanding", master[0].rd_out));
          phase_end = dfi[0].cycle;
          master[0].hold_rready = 0;
          fwd_stop = 1;
        end
      join
      wait_idle();
      for (int p = 0; p < 4; p++) begin
        pdc_burst during[$];
        foreach (fwd_reads[p][i])
          if (fwd_reads[p][i].t_accept < phase_end) during.push_back(fwd_reads[p][i]);
        forward_latency(during, worst[p], forwarded[p], total[p]);
        $display("%s port %0d: %0d reads, %0d forwarded, worst forwarded latency %0d",
                 phase_name, p, total[p], forwarded[p], worst[p]);
      end
    endtask

    // Ports 1 to 3 read forwarded data while port 0 holds RREADY low with its own forwards
    // pending. Their usual latency is measured in a control phase of the same traffic with
    // port 0 taking its data, and the stalled phase may exceed it by half plus 32 cycles.
    task test_fwd_isolation();
      longint worst[4], control_worst = 0;
      int forwarded[4], total[4];

      // Writes stay queued longer, so more reads find them. With 30 and 20 the pipelined
      // scheduler drained the writes so early that port 1 saw 16 forwards in 570 reads.
      cfg.wr_hi = 31;
      cfg.wr_lo = 28;
      void'($value$plusargs("wr_hi=%d", cfg.wr_hi));
      void'($value$plusargs("wr_lo=%d", cfg.wr_lo));
      bring_up();
      set_backpressure(100, 0);

      forward_phase(0, 4000, worst, forwarded, total);
      for (int p = 1; p < 4; p++) if (worst[p] > control_worst) control_worst = worst[p];
      pdc_report::check(control_worst > 0, "fwd", "no forwarded read in the control phase", "");

      forward_phase(1, 5000, worst, forwarded, total);
      for (int p = 1; p < 4; p++) begin
        pdc_report::check(forwarded[p] >= 20, "fwd", "too few forwarded reads during the stall",
                          $sformatf("port %0d: %0d of %0d", p, forwarded[p], total[p]));
        perf($sformatf("fwd_isolation_port%0d_worst_latency", p), worst[p],
             control_worst * 3 / 2 + 32, 1);
      end
    endtask

    // Read hitting a partial write still in the buffer

    function logic [31:0] strobe_pattern(int kind);
      logic [31:0] m;
      case (kind)
        0: m = '0;
        1: m = '1;
        2: m = $urandom();
        3: m = 32'(1) << $urandom_range(31);
        4: m = ~(32'(1) << $urandom_range(31));
        5: for (int lane = 0; lane < 4; lane++) m[8*lane+:8] = $urandom_range(1) ? 8'hff : 8'h00;
        default: m = $urandom_range(1) ? 32'hffff_0000 : 32'h0000_ffff;
      endcase
      return m;
    endfunction

    // ports 2 and 3 keep the channels busy away from the test granules
    task background(ref bit stop);
      while (!stop) begin
        for (int p = 2; p < 4; p++)
          if (master[p].pending() < 6)
            master[p].queue(random_burst($urandom_range(1), 34'(p) << 20, 64 * 1024));
        @(negedge sys.clk);
      end
    endtask

    function int device_writes(int ch, bit [27:0] key);
      return dev[ch].write_count.exists(key) ? dev[ch].write_count[key] : 0;
    endfunction

    function bit device_writes_pending(int ch, bit [27:0] key);
      return dev[ch].pending_write.exists(key) && dev[ch].pending_write[key] > 0;
    endfunction

    task test_partial_hit();
      int rounds = 240;
      int window[3];
      string window_name[3] = '{"write queued", "write issued, data not yet at the device",
                                "write at the device"};
      bit stop = 0;
      bring_up();
      set_backpressure(100, 0);
      for (int p = 0; p < 2; p++) master[p].w_lead = 0;
      fork
        background(stop);
        begin
          for (int round = 0; round < rounds; round++) begin
            int writer = round % 2;
            int other = 1 - writer;
            int mode = (round / 2) % 3;
            int delay = $urandom_range(6);
            int granules = ($urandom_range(3) == 0) ? 2 : 1;
            logic [33:0] addr = 34'h2000_0000 + (34'($urandom_range(32767)) << 6);
            dev_addr_t d = map.locate(addr);
            bit [27:0] key = pdc_dev_model::key(d.bank, d.row, d.col);
            int writes_before = device_writes(d.ch, key);
            longint t_b = -1, t_cmd = -1, t_data = -1, started = dfi[0].cycle;
            pdc_burst w = make(1, addr, granules - 1, 5, PDC_BURST_INCR, 8'(round));
            pdc_burst reads[$];
            int stage = 0;

            for (int i = 0; i < granules; i++) w.wstrb[i] = strobe_pattern($urandom_range(6));
            w.lock = 0;
            master[writer].queue(w);

            // reads go out at once after the B, after the WR command, or just after the data
            // reached the device
            while (stage < 2 || t_data < 0 || reads[0].t_done < 0 || reads[1].t_done < 0 ||
                   reads[2].t_done < 0) begin
              @(negedge sys.clk);
              if (t_data < 0 && device_writes(d.ch, key) > writes_before) t_data = dfi[0].cycle;
              if (t_cmd < 0 && (t_data >= 0 || device_writes_pending(d.ch, key)))
                t_cmd = dfi[0].cycle;
              if (stage == 0 && w.t_done >= 0) begin
                t_b = dfi[0].cycle;
                stage = 1;
              end
              if (stage == 1 &&
                  (mode == 0 || (mode == 1 && t_cmd >= 0) ||
                   (mode == 2 && t_data >= 0 && dfi[0].cycle >= t_data + delay))) begin
                reads.push_back(make(0, addr, 0, 5, PDC_BURST_INCR, 8'(round)));
                if ($urandom_range(1))
                  reads.push_back(make(0, addr + 34'(4 * $urandom_range(3)), 3, 2,
                                       PDC_BURST_INCR, 8'(round)));
                else
                  reads.push_back(make(0, addr, granules - 1, 5, PDC_BURST_INCR, 8'(round)));
                reads.push_back(make(0, addr, 2 * granules - 1, 4, PDC_BURST_INCR, 8'(round + 1)));
                master[writer].queue(reads[0]);
                master[other].queue(reads[1]);
                master[other].queue(reads[2]);
                stage = 2;
              end
              if (dfi[0].cycle > started + 5000) begin
                pdc_report::error("hit", "round did not finish",
                                  $sformatf("round %0d addr %h stage %0d cmd %0d data %0d", round,
                                            addr, stage, t_cmd, t_data));
                break;
              end
            end

            // where the write was when each read was accepted
            foreach (reads[i]) begin
              int where = (t_cmd < 0 || reads[i].t_accept < t_cmd) ? 0 :
                          (reads[i].t_accept <= t_data) ? 1 : 2;
              window[where]++;
            end
          end
          stop = 1;
        end
      join
      wait_idle();
      foreach (window[i]) begin
        $display("reads accepted with the %s: %0d", window_name[i], window[i]);
        pdc_report::check(window[i] >= 10, "hit", "window not covered",
                          $sformatf("%s: %0d reads", window_name[i], window[i]));
      end
    endtask

    // Reset with every queue full

    // Responses are held, the return RAMs take their data, then a PHY update stops both
    // channels and every port queues more reads and writes than the channels hold.
    task fill_everything();
      int waiting_rd[2], waiting_wr[2];
      hold_responses();
      foreach (master[p]) master[p].w_lead = 2;

      // return RAM data
      foreach (master[p])
        for (int i = 0; i < 10; i++) master[p].queue(make(0, (34'(p) << 20) + 34'(i * 128), 3));
      wait_cycles(800);

      // both channels stopped
      stop_channels();

      // more than every queue holds
      foreach (master[p]) begin
        for (int i = 10; i < 32; i++) master[p].queue(make(0, (34'(p) << 20) + 34'(i * 128), 3));
        for (int i = 0; i < 16; i++)
          master[p].queue(make(1, (34'(p) << 20) + 34'h8_0000 + 34'(i * 64), 1));
      end
      wait_cycles(600);

      count_waiting(waiting_rd, waiting_wr);
      foreach (master[p])
        $display("fill: %s %0d reads, %0d writes outstanding, %0d AR and %0d AW not accepted",
                 master[p].name, master[p].rd_out, master[p].wr_out, master[p].ar_q.size(),
                 master[p].aw_q.size());
      check_queues_full(waiting_rd, waiting_wr);
      foreach (master[p])
        pdc_report::check(master[p].rd_out == PDC_RD_OUTSTANDING &&
                          master[p].wr_out == PDC_WR_OUTSTANDING, "reset",
                          "port not at its outstanding limits", master[p].name);
    endtask

    // the PHY ends its update, so traffic resumes
    task release_everything();
      for (int c = 0; c < 2; c++) begin
        phy[c].phyupd_hold_min = 4;
        phy[c].phyupd_hold_max = 40;
        phy[c].upd_hold = 0;
      end
      release_hold();
      set_backpressure(100, 0);
    endtask

    task read_after_apb_window(logic [11:0] addr, output logic [31:0] data);
      for (int attempt = 0; attempt < 16; attempt++) begin
        fw.read(PDC_REG_ID, data);
        if (!fw.last_slverr) break;
      end
      fw.read(addr, data);
    endtask

    task test_reset_full();
      logic [31:0] data, status_before, status_after;
      logic [33:0] first_read = 34'h0300_0000;
      logic [33:0] first_write = 34'h0300_1000;
      bit admit_slverr;
      longint accepted_rd, accepted_wr;
      bit irq_before;

      apb_watch_on = 1;
      bring_up();
      set_backpressure(100, 0);

      // controller reset alone, in mid-traffic
      fill_everything();
      release_everything();
      wait_cycles($urandom_range(40, 10));
      assert_controller_reset();
      check_apb_in_reset();
      master[2].queue(make(0, first_read, 1));
      master[3].queue(make(1, first_write, 1));
      wait_cycles(4);

      // first cycle after the release: AXI requests are waiting, an APB write starts
      fork
        begin
          sys.rst_n = 1;
          reset_release = dfi[0].cycle;
          while ((master[2].rd_out == 0 || master[3].wr_out == 0) &&
                 dfi[0].cycle < reset_release + 50)
            @(negedge sys.clk);
        end
        begin
          fw.write(PDC_REG_QOS_ADMIT_AGE, 32'd123);
          admit_slverr = fw.last_slverr;
        end
      join
      accepted_rd = master[2].rd_out ? master[2].rd_id_q[0][0].t_accept : -1;
      accepted_wr = master[3].wr_out ? master[3].b_q[0].t_accept : -1;
      $display("controller reset released at %0d: AR accepted at %0d, AW at %0d, APB write %s",
               reset_release, accepted_rd, accepted_wr, admit_slverr ? "PSLVERR" : "OKAY");
      check_first_accepts(accepted_rd, accepted_wr);

      // what the controller reset did: registers at reset values, channels uninitialized
      read_after_apb_window(PDC_REG_STATUS, data);
      pdc_report::check(data[PDC_STATUS_CH_INIT_DONE_MSB:PDC_STATUS_CH_INIT_DONE_LSB] == 0,
                        "reset", "channel initialized after controller reset",
                        $sformatf("STATUS %h", data));
      fw.expect_reg(PDC_REG_INT_STATUS, 32'h0, "INT_STATUS after controller reset");
      fw.expect_reg(PDC_REG_MAP_CTRL, 32'd2, "MAP_CTRL after controller reset");
      fw.expect_reg(PDC_REG_SCHED_AGE, {16'd9500, 16'd10500}, "SCHED_AGE after controller reset");
      fw.expect_reg(PDC_REG_QOS_ADMIT_AGE, admit_slverr ? 32'd256 : 32'd123,
                    "QOS_ADMIT_AGE written in the first cycle");
      pdc_report::check(sys.irq !== 1'b1, "reset", "irq after controller reset", "");
      for (int c = 0; c < 2; c++)
        pdc_report::check(dfi[c].dfi_reset_n !== 1'b1, "reset", "dfi_reset_n high after reset",
                          $sformatf("ch %0d", c));
      init_firmware();
      wait_idle();

      // APB reset alone, in mid-traffic, with a write crossing
      fill_everything();
      fw.read(PDC_REG_INT_STATUS, status_before);
      irq_before = sys.irq;
      release_everything();
      wait_cycles($urandom_range(40, 10));
      fork
        fw.write(PDC_REG_QOS_ADMIT_AGE, 32'd77);
        begin
          repeat ($urandom_range(3, 1)) @(negedge apb.pclk);
          apb.presetn = 0;
          repeat (4) @(negedge apb.pclk);
          @(posedge apb.pclk);
          #1;
          apb.presetn = 1;
        end
      join
      fw.read(PDC_REG_ID, data);
      pdc_report::check(data == PDC_ID_VALUE && !fw.last_slverr, "apb",
                        "first access after APB reset", $sformatf("ID %h slverr %0b", data,
                                                                  fw.last_slverr));
      fw.read(PDC_REG_QOS_ADMIT_AGE, data);
      pdc_report::check(data == cfg.admit_age || data == 77, "apb", "write cut by APB reset",
                        $sformatf("%h", data));
      cfg.admit_age = data;
      fw.check_config();
      fw.read(PDC_REG_INT_STATUS, status_after);
      pdc_report::check((status_after & status_before) == status_before, "apb",
                        "interrupt cleared by APB reset",
                        $sformatf("before %h after %h", status_before, status_after));
      pdc_report::check(irq_before !== 1'b1 || sys.irq === 1'b1, "apb", "irq dropped by APB reset",
                        "");
      wait_idle();
      foreach (master[p])
        pdc_report::check(master[p].reads_done >= 32 && master[p].writes_done >= 16, "apb",
                          "traffic lost over the APB reset", master[p].sprint_stats());
      $display("PREADY checks in APB reset: %0d errors", apb_quiet_errors);
    endtask

    // Display read against a streamed bank

    task stream_row(ref bit stop, input int p, input int ch, input int bank, input int row);
      while (!stop) begin
        if (master[p].ar_q.size() < 4) begin
          int col = 2 * $urandom_range(31);
          pdc_burst b = make(0, device_address(ch, bank, row, col), 1, 5, PDC_BURST_INCR, 8'(p));
          master[p].queue(b);
        end
        @(negedge sys.clk);
      end
    endtask

    task test_display_stream();
      int ch = 0, bank = 6, row = 'h123, display_row = 'h456;
      int reads = 24;
      longint worst = 0;
      int late_hits = 0;
      int streamed = 0;
      bit stop = 0;
      pdc_timing t = sets[0];
      int spec_bound;

      cfg.disp_ports = 1;
      cfg.disp_crit_age = 150;
      bring_up();
      set_backpressure(100, 0);
      foreach (master[p]) master[p].rd_limit = 16;

      // critical age, close and reopen of the bank, read latency and one per-bank refresh
      spec_bound = cfg.disp_crit_age + (t.trtp + t.trppb + 2 + t.trcd + t.rlph + 1) / 2 +
                   (phy[0].lat_max[0] + 1) / 2 + (t.trfcpb + 1) / 2 + 16;
      fork
        stream_row(stop, 1, ch, bank, row);
        stream_row(stop, 2, ch, bank, row);
        stream_row(stop, 3, ch, bank, row);
        begin
          wait_cycles(1500);
          for (int n = 0; n < reads; n++) begin
            pdc_burst b = make(0, device_address(ch, bank, display_row, $urandom_range(63)), 0, 5,
                               PDC_BURST_INCR, 8'h0);
            longint display_rd = -1, latency;
            int stream_rd = 0;
            bit open_seen = 0;
            b.lock = 0;
            master[0].queue(b);
            while (b.t_done < 0) begin
              @(negedge sys.clk);
              if (b.t_accept >= 0 && !open_seen) begin
                open_seen = 1;
                if (dev[ch].open[bank] && dev[ch].open_row[bank] == row) streamed++;
              end
              for (int phase = 0; phase < 2; phase++) begin
                logic valid = phase ? dfi[ch].dfi_cmd_valid_ph1 : dfi[ch].dfi_cmd_valid_ph0;
                int op = phase ? dfi[ch].dfi_cmd_op_ph1 : dfi[ch].dfi_cmd_op_ph0;
                int cmd_bank = phase ? dfi[ch].dfi_cmd_bank_ph1 : dfi[ch].dfi_cmd_bank_ph0;
                if (valid === 1'b1 && op == PDC_OP_RD && cmd_bank == bank) begin
                  if (dev[ch].open_row[bank] == display_row) display_rd = dfi[ch].cycle;
                  else if (b.t_valid >= 0 && display_rd < 0 &&
                           dfi[ch].cycle > b.t_valid + cfg.disp_crit_age + 16)
                    stream_rd++;
                end
              end
            end
            latency = b.t_done - b.t_valid;
            if (latency > worst) worst = latency;
            late_hits += stream_rd;
            if (stream_rd != 0)
              pdc_report::error("display", "stream read to the bank of a critical display read",
                                $sformatf("%0d RD after cycle %0d, display RD at %0d", stream_rd,
                                          b.t_valid + cfg.disp_crit_age + 16, display_rd));
            wait_cycles($urandom_range(200, 60));
          end
          stop = 1;
        end
      join
      wait_idle();
      $display("display stream: %0d of %0d reads met the streamed row open, %0d stream reads after the critical age",
               streamed, reads, late_hits);
      $display("display stream: bound from the timing set %0d cycles", spec_bound);
      pdc_report::check(streamed >= reads * 3 / 4, "display", "stream not running",
                        $sformatf("%0d of %0d display reads met the open stream row", streamed,
                                  reads));
      foreach (master[p]) $display("%s", master[p].sprint_stats());
      perf("display_stream_worst_latency", worst, 400, 1);
    endtask

    // Random mix on one hot 4 KB window: narrow, partial and full accesses of every port racing
    // for the same granules, with uneven backpressure.
    task test_random_hot();
      bring_up();
      foreach (master[p]) begin
        master[p].rready_pct = 40 + 20 * p;
        master[p].bready_pct = 100 - 15 * p;
        master[p].ar_gap_pct = 10 * p;
        master[p].aw_gap_pct = 30 - 10 * p;
        master[p].w_gap_pct = 20;
        master[p].w_lead = $urandom_range(3);
      end
      for (int n = 0; n < 250; n++) begin
        foreach (master[p]) begin
          bit write = $urandom_range(99) < 55;
          pdc_burst b = random_burst(write, 34'h0100_0000, 4096, 7);
          if (write && $urandom_range(1))
            foreach (b.wstrb[i]) b.wstrb[i] &= strobe_pattern($urandom_range(6));
          master[p].queue(b);
        end
        forever begin
          bit full = 0;
          foreach (master[p]) full |= master[p].pending() > 40;
          if (!full) break;
          @(negedge sys.clk);
        end
      end
      wait_idle();
    endtask
