// Line accesses, forwarding and refresh order tests, included in pdc_top_env

    task run_line_test(string name, output bit found);
      found = 1;
      case (name)
        "top_line_second_col": test_line_second_col();
        "top_line_free_index": test_line_free_index();
        "top_line_wrap": test_line_wrap();
        "top_line_two_writes": test_line_two_writes();
        "top_line_half": test_line_half();
        "top_line_narrow_merge": test_line_narrow_merge();
        "top_line_unaligned_ends": test_line_unaligned_ends();
        "top_line_reset_full": test_line_reset_full();
        "top_ref_urgent_open": test_ref_urgent_open();
        "top_ref_order_stream": test_ref_order_stream();
        default: found = 0;
      endcase
    endtask

    // byte address of granule 0 of a line in a device row
    function logic [33:0] line_address(int ch, int bank, int row, int line);
      return device_address(ch, bank, row, 2 * line);
    endfunction

    function bit [27:0] granule_key(logic [33:0] addr);
      dev_addr_t d = map.locate(addr);
      return pdc_dev_model::key(d.bank, d.row, d.col);
    endfunction

    task wait_burst(pdc_burst b, int max_cycles, string what);
      int waited = 0;
      while (b.t_done < 0 && waited < max_cycles) begin
        @(negedge sys.clk);
        waited++;
      end
      if (b.t_done < 0) pdc_report::error("line", "burst did not complete", {what, ": ", b.sprint()});
    endtask

    task wait_bursts(pdc_burst list[$], int max_cycles, string what);
      foreach (list[i]) wait_burst(list[i], max_cycles, what);
    endtask

    // ports 2 and 3 keep both channels busy away from the test lines
    task line_background(ref bit stop, input int first_port = 2);
      while (!stop) begin
        for (int p = first_port; p < 4; p++)
          if (master[p].pending() < 6)
            master[p].queue(random_burst($urandom_range(1), 34'(p) << 20, 64 * 1024));
        @(negedge sys.clk);
      end
    endtask

    // Pairs of column commands of one access

    // Every whole-line write of the test is one access. Once its first WR is on the bus, its
    // second WR must follow with at most one column command of another bank group between and
    // no change of direction.
    typedef struct {
      int bank;
      int row;
      int line;
      int first_col;
      int between;
      bit read_between;
      longint first_cycle;
    } line_pair_t;

    bit [27:0] pair_lines[int][$];
    line_pair_t pair_open[int][$];
    int pair_open_row[2][16];
    int pairs_checked;
    int pairs_bad;
    int pairs_then_read;
    bit pair_just_closed[2];
    bit pair_monitor_on;

    function void pair_expect(int ch, logic [33:0] addr);
      dev_addr_t d = map.locate(addr);
      pair_lines[ch].push_back(pdc_dev_model::key(d.bank, d.row, d.col & ~1));
    endfunction

    function void pair_column(int ch, int op, int bank, int col, longint cycle);
      int row = pair_open_row[ch][bank];
      bit [27:0] key0 = pdc_dev_model::key(bank, row, col & ~1);
      bit paired = 0;

      // a RD right after a pair shows the batch end that waited for its second WR
      if (pair_just_closed[ch] && op == PDC_OP_RD) pairs_then_read++;
      pair_just_closed[ch] = 0;

      for (int i = 0; i < pair_open[ch].size(); i++) begin
        line_pair_t p = pair_open[ch][i];
        if (op != PDC_OP_RD && p.bank == bank && p.row == row && p.line == col >> 1 &&
            p.first_col != col) begin
          pairs_checked++;
          if (p.between > 1 || p.read_between) begin
            pairs_bad++;
            pdc_report::error("line", "second column of a whole-line write not next",
                              $sformatf("ch %0d bank %0d row %h col %0d: first WR at cycle %0d, second at %0d, %0d column commands between%s",
                                        ch, bank, row, col, p.first_cycle, cycle, p.between,
                                        p.read_between ? ", a RD among them" : ""));
          end
          pair_open[ch].delete(i);
          pair_just_closed[ch] = 1;
          paired = 1;
          break;
        end
      end
      if (paired) return;
      foreach (pair_open[ch][i]) begin
        pair_open[ch][i].between++;
        if (op == PDC_OP_RD) pair_open[ch][i].read_between = 1;
      end
      if (op == PDC_OP_RD || !pair_lines.exists(ch)) return;
      foreach (pair_lines[ch][i]) begin
        if (pair_lines[ch][i] == key0) begin
          line_pair_t p = '{bank, row, col >> 1, col, 0, 0, cycle};
          pair_open[ch].push_back(p);
          pair_lines[ch].delete(i);
          break;
        end
      end
    endfunction

    task pair_monitor();
      if (pair_monitor_on) return;
      pair_monitor_on = 1;
      fork
        forever begin
          @(negedge sys.clk);
          for (int c = 0; c < 2; c++)
            for (int phase = 0; phase < 2; phase++) begin
              logic valid = phase ? dfi[c].dfi_cmd_valid_ph1 : dfi[c].dfi_cmd_valid_ph0;
              int op = phase ? dfi[c].dfi_cmd_op_ph1 : dfi[c].dfi_cmd_op_ph0;
              int bank = phase ? dfi[c].dfi_cmd_bank_ph1 : dfi[c].dfi_cmd_bank_ph0;
              int row = phase ? dfi[c].dfi_cmd_row_ph1 : dfi[c].dfi_cmd_row_ph0;
              int col = phase ? dfi[c].dfi_cmd_col_ph1 : dfi[c].dfi_cmd_col_ph0;
              if (valid !== 1'b1) continue;
              if (op == PDC_OP_ACT1) pair_open_row[c][bank] = row;
              if (op == PDC_OP_RD || op == PDC_OP_WR || op == PDC_OP_MWR)
                pair_column(c, op, bank, col, dfi[c].cycle);
            end
        end
      join_none
    endtask

    // Second column of a line write

    // display reads on port 0, two lines at a time, which turn critical while a write batch runs
    task line_display_reads(ref bit stop, input int ch);
      while (!stop) begin
        if (master[0].ar_q.size() < 2) begin
          pdc_burst b = make(0, channel_address(ch), 1, 5, PDC_BURST_INCR, 8'h0);
          b.lock = 0;
          master[0].queue(b);
        end
        @(negedge sys.clk);
      end
    endtask

    // Port 0 is a display port whose reads turn critical after 24 cycles, and a batch may end
    // after one column command, so write batches end all the time. Ports 1 and 2 write whole
    // lines of full strobes, and port 3 reads the second granule of each line once the line's B
    // is in and its first WR is on the bus.
    task test_line_second_col();
      int ch = 0;
      int lines = 240;
      int in_window = 0, reads = 0;
      bit stop = 0;
      pdc_burst jobs[$];
      pdc_burst pending_reads[$];
      longint first_wr[$];
      int sent = 0;
      cfg.disp_ports = 1;
      cfg.disp_crit_age = 24;
      cfg.rd_batch = 1;
      cfg.wr_batch = 1;
      cfg.wr_hi = 10;
      cfg.wr_lo = 2;
      bring_up();
      set_backpressure(100, 0);
      pair_monitor();
      fork
        line_display_reads(stop, ch);
        begin
          while (sent < lines || jobs.size() != 0) begin
            // up to eight lines in flight on ports 1 and 2, rows 0x40 to 0x43 of every bank
            if (sent < lines && jobs.size() < 8) begin
              int p = 1 + sent % 2;
              logic [33:0] addr = line_address(ch, $urandom_range(15), 'h40 + $urandom_range(3),
                                               $urandom_range(31));
              pdc_burst w = make(1, addr, 1, 5, PDC_BURST_INCR, 8'(sent));
              bit busy = 0;
              foreach (jobs[i]) if ((jobs[i].addr >> 6) == (addr >> 6)) busy = 1;
              if (!busy) begin
                w.lock = 0;
                master[p].queue(w);
                pair_expect(ch, addr);
                jobs.push_back(w);
                first_wr.push_back(-1);
                sent++;
              end
            end
            for (int i = 0; i < jobs.size(); i++) begin
              bit [27:0] key0 = granule_key(jobs[i].addr);
              bit [27:0] key1 = granule_key(jobs[i].addr + 34'h20);
              if (first_wr[i] < 0 && (device_writes_pending(ch, key0) || device_writes(ch, key0) > 0))
                first_wr[i] = dfi[ch].cycle;
              if (jobs[i].t_done >= 0 && first_wr[i] >= 0) begin
                pdc_burst r = make(0, jobs[i].addr + 34'h20, 0, 5, PDC_BURST_INCR, 8'h3);
                r.lock = 0;
                master[3].queue(r);
                pending_reads.push_back(r);
                reads++;
                if (!device_writes_pending(ch, key1) && device_writes(ch, key1) == 0) in_window++;
                jobs.delete(i);
                first_wr.delete(i);
                break;
              end
            end
            @(negedge sys.clk);
          end
          wait_bursts(pending_reads, 5000, "second granule read");
          stop = 1;
        end
      join
      wait_idle();
      $display("second column: %0d reads of a second granule, %0d sent before its WR, %0d write pairs checked, %0d followed by a RD",
               reads, in_window, pairs_checked, pairs_then_read);
      pdc_report::check(pairs_checked >= lines / 2, "line", "too few whole-line writes checked",
                        $sformatf("%0d of %0d", pairs_checked, lines));

      // The race needs a batch end that waits on an open pair and a second-granule read in
      // flight before the second WR, so we require enough of both.
      pdc_report::check(pairs_then_read >= pairs_checked / 4, "line",
                        "too few write batches ended right after a pair",
                        $sformatf("%0d of %0d pairs", pairs_then_read, pairs_checked));
      pdc_report::check(in_window >= reads / 2, "line",
                        "too few second-granule reads sent before the second WR",
                        $sformatf("%0d of %0d reads", in_window, reads));
    endtask

    // Write-queue index reuse against forwards

    // Whole-line writes on ports 1 and 2 keep the write queue at 30 to 32 entries, and each
    // write batch keeps the write buffer busy with fetches. Port 0 reads every line back as soon
    // as its B is in, so each read forwards from a write that is about to issue and free its
    // index, and it holds RREADY low in stretches to back up its forwards. Port 3 reads other
    // lines.
    pdc_burst free_done[$];
    int free_writers_done;

    task line_free_writer(int p, int count, int stride);
      logic [33:0] next = 34'h1000_0000 + (34'(p) << 24);
      pdc_burst live[$];
      int sent = 0;
      while (sent < count || live.size() != 0) begin
        // no faster than port 0 reads the lines back, so each read follows its B closely
        if (sent < count && live.size() < 16 && master[0].ar_q.size() < 4) begin
          pdc_burst w = make(1, next, 1, 5, PDC_BURST_INCR, 8'(sent));
          w.lock = 0;
          master[p].queue(w);
          live.push_back(w);
          sent++;
          next += 34'(stride);
        end
        while (live.size() != 0 && live[0].t_done >= 0) free_done.push_back(live.pop_front());
        @(negedge sys.clk);
      end
      free_writers_done++;
    endtask

    task test_line_free_index();
      pdc_burst reads[$];
      bit stop = 0;
      int forwarded = 0, total = 0, full_cycles = 0, full_seen = 0, cycles = 0;
      cfg.wr_hi = 31;
      cfg.wr_lo = 24;
      bring_up();
      set_backpressure(100, 0);
      fork
        line_free_writer(1, 1200, 64);
        line_free_writer(2, 1200, 192);
        begin
          while (!stop) begin
            if (free_done.size() != 0) begin
              pdc_burst w = free_done.pop_front();
              int p = 0;
              int kind = $urandom_range(2);
              pdc_burst r = (kind == 0) ? make(0, w.addr, 1, 5, PDC_BURST_INCR, 8'(p)) :
                            make(0, w.addr + 34'(32 * (kind - 1)), 0, 5, PDC_BURST_INCR, 8'(p));
              r.lock = 0;
              master[p].queue(r);
              reads.push_back(r);
            end
            @(negedge sys.clk);
          end
        end
        begin
          // reads elsewhere keep the channels in read batches until the writes reach WR_HI
          while (!stop) begin
            if (master[3].pending() < 8)
              master[3].queue(make(0, 34'h3000_0000 + (34'($urandom_range(65535)) << 6), 1));
            @(negedge sys.clk);
          end
        end
        begin
          while (!stop) begin
            master[0].hold_rready = ($urandom_range(3) == 0);
            repeat ($urandom_range(60, 10)) begin
              @(negedge sys.clk);
              cycles++;
              if (queue_level_wired && (queue_level[0][1] >= 30 || queue_level[1][1] >= 30))
                full_cycles++;
              if (queue_level_wired && (queue_level[0][1] == PDC_WRQ_DEPTH ||
                                        queue_level[1][1] == PDC_WRQ_DEPTH))
                full_seen++;
            end
          end
          master[0].hold_rready = 0;
        end
        begin
          while (free_writers_done < 2 || free_done.size() != 0) @(negedge sys.clk);
          stop = 1;
        end
      join
      wait_idle();
      foreach (reads[i]) begin
        total++;
        if (reads[i].forwarded) forwarded++;
      end
      $display("free index: %0d reads, %0d forwarded, write queue at 30 or more in %0d of %0d cycles and full in %0d",
               total, forwarded, full_cycles, cycles, full_seen);
      pdc_report::check(forwarded >= 100, "line", "too few forwarded reads",
                        $sformatf("%0d of %0d", forwarded, total));
      if (queue_level_wired)
        pdc_report::check(full_seen != 0, "line", "write queue never full",
                          $sformatf("%0d of %0d cycles at 30 or more", full_cycles, cycles));
    endtask

    // WRAP bursts

    // WRAP writes and reads of two and four beats at every start beat, 32 and 16 bytes a beat,
    // each written, read back as WRAP and as INCR of its window, and raced by another port.
    task test_line_wrap();
      int sizes[2] = '{5, 4};
      int lens[2] = '{1, 3};
      bit stop = 0;
      int bursts = 0;
      bring_up();
      set_backpressure(90, 10);
      fork
        line_background(stop, 3);
        begin
          for (int round = 0; round < 6; round++)
            foreach (sizes[s])
              foreach (lens[l]) begin
                int nbytes = 1 << sizes[s];
                int window = nbytes * (lens[l] + 1);
                for (int start = 0; start <= lens[l]; start++) begin
                  logic [33:0] base = 34'h0400_0000 + (34'($urandom_range(4095)) << 8) +
                                      34'(window * $urandom_range(256 / window - 1));
                  logic [33:0] addr = base + 34'(start * nbytes);
                  pdc_burst w = make(1, addr, lens[l], sizes[s], PDC_BURST_WRAP, 8'(start),
                                     $urandom_range(1) ? 100 : 60);
                  pdc_burst r_wrap, r_incr, race_w, race_r;
                  pdc_burst list[$];
                  w.lock = 0;
                  master[0].queue(w);
                  wait_burst(w, 5000, "WRAP write");
                  r_wrap = make(0, addr, lens[l], sizes[s], PDC_BURST_WRAP, 8'(start));
                  r_incr = make(0, base, lens[l], sizes[s], PDC_BURST_INCR, 8'(start));
                  master[1].queue(r_wrap);
                  master[2].queue(r_incr);
                  list.push_back(r_wrap);
                  list.push_back(r_incr);

                  // a WRAP write and a WRAP read of the window outstanding together
                  race_w = make(1, base + 34'(nbytes * $urandom_range(lens[l])), lens[l], sizes[s],
                                PDC_BURST_WRAP, 8'h7);
                  race_r = make(0, base + 34'(nbytes * $urandom_range(lens[l])), lens[l],
                                sizes[s], PDC_BURST_WRAP, 8'h6);
                  master[0].queue(race_w);
                  master[1].queue(race_r);
                  list.push_back(race_w);
                  list.push_back(race_r);
                  wait_bursts(list, 5000, "WRAP read back");
                  bursts += 5;
                end
              end
          stop = 1;
        end
      join
      wait_idle();
      $display("wrap: %0d WRAP and INCR bursts checked", bursts);
    endtask

    // Two writes matching one read

    // A read of a whole line whose granules were written by two different bursts, one of them
    // partial, with the read sent as soon as the second B is in and again later. Ports 2 and 3
    // keep the channels busy so the writes stay queued.
    task test_line_two_writes();
      bit stop = 0;
      cfg.wr_hi = 31;
      cfg.wr_lo = 24;
      bring_up();
      set_backpressure(100, 0);
      foreach (master[p]) master[p].w_lead = 0;
      fork
        line_background(stop);
        begin
          for (int round = 0; round < 160; round++) begin
            logic [33:0] line = 34'h0800_0000 + (34'($urandom_range(65535)) << 6);
            int partial_granule = $urandom_range(1);
            bit partial_first = $urandom_range(1);
            bit whole_first = ($urandom_range(3) == 0);
            int writer[2] = '{round % 2, $urandom_range(1)};
            pdc_burst first, second, reads[$];
            pdc_burst full_write, partial_write;

            // full strobes on one granule, or on the whole line, and partial ones on the other
            full_write = whole_first ? make(1, line, 1, 5) :
                         make(1, line + 34'(32 * (1 - partial_granule)), 0, 5);
            partial_write = make(1, line + 34'(32 * partial_granule), 0, 5);
            partial_write.wstrb[0] = strobe_pattern(2 + $urandom_range(4));
            full_write.lock = 0;
            partial_write.lock = 0;
            first = partial_first ? partial_write : full_write;
            second = partial_first ? full_write : partial_write;
            master[writer[0]].queue(first);
            master[writer[1]].queue(second);
            wait_burst(second, 5000, "second write");
            reads.push_back(make(0, line, 1, 5, PDC_BURST_INCR, 8'(round)));
            master[1 - writer[1]].queue(reads[0]);
            wait_burst(first, 5000, "first write");
            reads.push_back(make(0, line, 1, 5, PDC_BURST_INCR, 8'(round)));
            reads.push_back(make(0, line + 34'h10, 3, 4, PDC_BURST_INCR, 8'(round)));
            master[writer[1]].queue(reads[1]);
            master[1 - writer[1]].queue(reads[2]);
            wait_bursts(reads, 5000, "read of two writes");
          end
          stop = 1;
        end
      join
      wait_idle();
    endtask

    // Half a line against a whole line

    // A write of one granule then a read of the whole line, and a write of the whole line then
    // a read of one granule, each read sent as soon as the B is in.
    task test_line_half();
      bit stop = 0;
      int forwarded[2] = '{0, 0};
      int rounds = 200;
      cfg.wr_hi = 31;
      cfg.wr_lo = 24;
      bring_up();
      set_backpressure(100, 0);
      foreach (master[p]) master[p].w_lead = 0;
      fork
        line_background(stop);
        begin
          for (int round = 0; round < rounds; round++) begin
            logic [33:0] line = 34'h0c00_0000 + (34'($urandom_range(65535)) << 6);
            int granule = $urandom_range(1);
            bit mirror = round % 2;
            int strb_pct = ($urandom_range(3) == 0) ? 50 : 100;
            pdc_burst w = mirror ? make(1, line, 1, 5, PDC_BURST_INCR, 8'(round), strb_pct) :
                          make(1, line + 34'(32 * granule), 0, 5, PDC_BURST_INCR, 8'(round),
                               strb_pct);
            pdc_burst r = mirror ? make(0, line + 34'(32 * granule), 0, 5, PDC_BURST_INCR, 8'(round)) :
                          make(0, line, 1, 5, PDC_BURST_INCR, 8'(round));
            w.lock = 0;
            r.lock = 0;
            master[round % 2].queue(w);
            wait_burst(w, 5000, "half-line test write");
            master[1 - round % 2].queue(r);
            wait_burst(r, 5000, "half-line test read");
            if (r.forwarded) forwarded[mirror]++;
          end
          stop = 1;
        end
      join
      wait_idle();
      $display("half line: %0d whole-line reads after a granule write and %0d granule reads after a whole-line write answered without a device read",
               forwarded[0], forwarded[1]);
    endtask

    // Narrow writes into one line

    // INCR and FIXED bursts of 1 to 16 bytes a beat that fill parts of a line, from aligned and
    // unaligned starts, some crossing into the next line, read back whole and narrow.
    task test_line_narrow_merge();
      bit stop = 0;
      bring_up();
      set_backpressure(90, 10);
      fork
        line_background(stop, 3);
        begin
          for (int round = 0; round < 200; round++) begin
            logic [33:0] line = 34'h1400_0000 + (34'($urandom_range(16383)) << 12) +
                                (34'($urandom_range(61)) << 6);
            int size = $urandom_range(4);
            int nbytes = 1 << size;
            int offset = $urandom_range(63);
            int beats = $urandom_range(64 / nbytes, 1);
            bit fixed = ($urandom_range(5) == 0);
            pdc_burst w, r_line, r_narrow, race;
            pdc_burst list[$];
            if (fixed) beats = $urandom_range(16, 1);
            if ($urandom_range(1)) offset &= ~(nbytes - 1);
            w = make(1, line + 34'(offset), beats - 1, size,
                     fixed ? PDC_BURST_FIXED : PDC_BURST_INCR, 8'(round), 70);
            w.lock = 0;
            master[round % 3].queue(w);
            if ($urandom_range(1)) begin
              race = make(0, line, 3, 5, PDC_BURST_INCR, 8'(round));
              master[(round + 1) % 3].queue(race);
              list.push_back(race);
            end
            wait_burst(w, 5000, "narrow write");
            r_line = make(0, line, 1, 5, PDC_BURST_INCR, 8'(round));
            r_narrow = make(0, line + 34'(offset), beats - 1, size,
                            fixed ? PDC_BURST_FIXED : PDC_BURST_INCR, 8'(round));
            master[(round + 1) % 3].queue(r_line);
            master[(round + 2) % 3].queue(r_narrow);
            list.push_back(r_line);
            list.push_back(r_narrow);
            wait_bursts(list, 5000, "narrow read back");
          end
          stop = 1;
        end
      join
      wait_idle();
    endtask

    // Unaligned burst ends

    // INCR bursts that start in granule 1 of a line and end in granule 0 of another, so both
    // ends are one-granule accesses, over line, bank-group and channel boundaries.
    task test_line_unaligned_ends();
      bit stop = 0;
      bring_up();
      set_backpressure(90, 10);
      fork
        line_background(stop, 3);
        begin
          for (int round = 0; round < 200; round++) begin
            int size = ($urandom_range(3) == 0) ? $urandom_range(4) : 5;
            int nbytes = 1 << size;
            int lines = $urandom_range(9, 1);
            logic [33:0] start = 34'h1800_0000 + (34'($urandom_range(16383)) << 8) + 34'h20 +
                                 34'($urandom_range(31));
            logic [33:0] last = (start & ~34'h3f) + 34'(64 * lines) + 34'($urandom_range(31));
            logic [33:0] aligned = start & ~34'(nbytes - 1);
            int len = int'((last - aligned) / nbytes);
            pdc_burst w, r, r_narrow;
            pdc_burst list[$];
            if ((start >> 12) != (last >> 12)) continue;
            if (len > 255) len = 255;
            if ($urandom_range(1)) start = aligned;
            w = make(1, start, len, size, PDC_BURST_INCR, 8'(round), 80);
            w.lock = 0;
            master[round % 3].queue(w);
            wait_burst(w, 5000, "unaligned write");
            r = make(0, start, len, size, PDC_BURST_INCR, 8'(round));
            r_narrow = make(0, start & ~34'h1f, 0, 5, PDC_BURST_INCR, 8'(round));
            master[(round + 1) % 3].queue(r);
            master[(round + 2) % 3].queue(r_narrow);
            list.push_back(r);
            list.push_back(r_narrow);

            // and the last granule of the burst alone
            begin
              pdc_burst tail = make(0, last & ~34'h1f, 0, 5, PDC_BURST_INCR, 8'(round));
              master[(round + 2) % 3].queue(tail);
              list.push_back(tail);
            end
            wait_bursts(list, 5000, "unaligned read back");
          end
          stop = 1;
        end
      join
      wait_idle();
    endtask

    // Reset with queues full of lines

    // Like fill_everything, with every request one whole 64-byte line, alternating channels.
    task fill_lines();
      int waiting_rd[2], waiting_wr[2];
      hold_responses();
      foreach (master[p]) master[p].w_lead = 2;
      foreach (master[p])
        for (int i = 0; i < 8; i++)
          master[p].queue(make(0, line_address(i % 2, i % 16, 'h100 + p, i / 2), 1));
      wait_cycles(800);

      stop_channels();

      // more lines than every queue holds
      foreach (master[p]) begin
        for (int i = 8; i < 32; i++)
          master[p].queue(make(0, line_address(i % 2, i % 16, 'h100 + p, i / 2), 1));
        for (int i = 0; i < 16; i++) begin
          pdc_burst w = make(1, line_address(i % 2, (i + 5) % 16, 'h200 + p, i / 2), 1);
          master[p].queue(w);
        end
      end
      wait_cycles(600);

      // whole lines waiting per channel, each one access of two granules
      count_waiting(waiting_rd, waiting_wr);
      waiting_rd[0] /= 2;
      waiting_rd[1] /= 2;
      waiting_wr[0] /= 2;
      waiting_wr[1] /= 2;
      for (int c = 0; c < 2; c++) begin
        $display("fill: ch%0d %0d line reads and %0d line writes outstanding, queues hold %0d and %0d",
                 c, waiting_rd[c], waiting_wr[c], queue_level[c][0], queue_level[c][1]);
        pdc_report::check(waiting_rd[c] >= PDC_RDQ_DEPTH && waiting_wr[c] >= PDC_WRQ_DEPTH,
                          "reset", "fill left room in the queues",
                          $sformatf("ch%0d reads %0d writes %0d", c, waiting_rd[c], waiting_wr[c]));
      end
    endtask

    task test_line_reset_full();
      logic [31:0] data;
      longint accepted_rd, accepted_wr;
      logic [33:0] first_read = line_address(1, 3, 'h300, 7);
      logic [33:0] first_write = line_address(0, 9, 'h300, 11);
      apb_watch_on = 1;
      bring_up();
      set_backpressure(100, 0);

      for (int round = 0; round < 2; round++) begin
        // at once after the PHY update ends, or in mid-traffic
        fill_lines();
        release_everything();
        wait_cycles((round == 0) ? $urandom_range(4, 2) : $urandom_range(40, 10));
        assert_controller_reset();
        master[2].queue(make(0, first_read, 1));
        master[3].queue(make(1, first_write, 1));
        wait_cycles(4);
        sys.rst_n = 1;
        reset_release = dfi[0].cycle;
        while ((master[2].rd_out == 0 || master[3].wr_out == 0) &&
               dfi[0].cycle < reset_release + 50)
          @(negedge sys.clk);
        accepted_rd = master[2].rd_out ? master[2].rd_id_q[0][0].t_accept : -1;
        accepted_wr = master[3].wr_out ? master[3].b_q[0].t_accept : -1;
        $display("round %0d: reset released at %0d, AR accepted at %0d, AW at %0d", round,
                 reset_release, accepted_rd, accepted_wr);
        check_first_accepts(accepted_rd, accepted_wr);
        read_after_apb_window(PDC_REG_STATUS, data);
        pdc_report::check(data[PDC_STATUS_CH_INIT_DONE_MSB:PDC_STATUS_CH_INIT_DONE_LSB] == 0,
                          "reset", "channel initialized after controller reset",
                          $sformatf("STATUS %h", data));
        for (int c = 0; c < 2; c++)
          pdc_report::check(queue_level[c][0] == 0 && queue_level[c][1] == 0, "reset",
                            "queue not empty after controller reset",
                            $sformatf("ch%0d %0d reads %0d writes", c, queue_level[c][0],
                                      queue_level[c][1]));
        init_firmware();
        wait_idle();

        // the lines written after the reset read back, the queued ones are gone
        master[0].queue(make(0, first_write, 1));
        master[1].queue(make(0, first_read, 1));
        random_traffic(40);
        wait_idle();
      end
    endtask

    // Urgent refresh with every bank open

    // Open page policy and linear reads open a row in every bank, so no bank is idle and
    // refresh waits until it is urgent. It may then block only its target bank, so the other
    // banks keep the data bus going. We take the longest gap between column commands while the
    // debt is at the urgent level, and a gap longer than one bank's close and refresh would
    // mean that more than one bank was held.
    task test_ref_urgent_open();
      bit stop = 0;
      logic [33:0] read_start[4] = '{34'h0, 34'h1000_0000, 34'h2000_0000, 34'h3000_0000};
      longint start, urgent_start[2], last_col[2], gap[2];
      int open_at_start[2], refpb[2], refab[2], columns[2];
      int bound;
      pdc_timing t = sets[0];
      perf_settings();
      cfg.page_policy = 0;
      cfg.ref_pullin = 0;
      cfg.ref_postpone = 96;
      cfg.ref_urgent = 88;
      cfg.ref_seq_debt = 16;
      cfg.ref_ab_thresh = 200;
      bring_up();
      set_backpressure(100, 0);
      foreach (master[p]) master[p].rd_limit = 4;
      bound = (t.trppb + t.trfcpb + t.trcd + 1) / 2;
      urgent_start = '{-1, -1};
      last_col = '{-1, -1};
      gap = '{0, 0};
      refpb = '{0, 0};
      refab = '{0, 0};
      columns = '{0, 0};
      fork
        linear_reads(stop, read_start, 1, 0);
        begin
          start = dfi[0].cycle;
          while (dfi[0].cycle < start + 60000 && (urgent_start[0] < 0 || urgent_start[1] < 0 ||
                 dfi[0].cycle < urgent_start[0] + 12000 || dfi[0].cycle < urgent_start[1] + 12000)) begin
            @(negedge sys.clk);
            for (int c = 0; c < 2; c++) begin
              if (urgent_start[c] < 0) begin
                if (dev[c].owed() >= cfg.ref_urgent - 2) begin
                  urgent_start[c] = dfi[c].cycle;
                  open_at_start[c] = 0;
                  foreach (dev[c].open[b]) if (dev[c].open[b]) open_at_start[c]++;
                  last_col[c] = dfi[c].cycle;
                end
                continue;
              end
              if (dfi[c].cycle > urgent_start[c] + 12000) continue;
              for (int phase = 0; phase < 2; phase++) begin
                logic valid = phase ? dfi[c].dfi_cmd_valid_ph1 : dfi[c].dfi_cmd_valid_ph0;
                int op = phase ? dfi[c].dfi_cmd_op_ph1 : dfi[c].dfi_cmd_op_ph0;
                if (valid !== 1'b1) continue;
                if (op == PDC_OP_REFPB) refpb[c]++;
                if (op == PDC_OP_REFAB) refab[c]++;
                if (op == PDC_OP_RD) begin
                  columns[c]++;
                  if (dfi[c].cycle - last_col[c] > gap[c]) gap[c] = dfi[c].cycle - last_col[c];
                  last_col[c] = dfi[c].cycle;
                end
              end
            end
          end
          stop = 1;
        end
      join
      wait_idle();
      for (int c = 0; c < 2; c++) begin
        $display("urgent ch%0d: debt at %0d from cycle %0d with %0d banks open, then %0d REFPB %0d REFAB %0d RD in 12000 cycles, longest gap %0d cycles, bound %0d",
                 c, cfg.ref_urgent - 2, urgent_start[c], open_at_start[c], refpb[c], refab[c],
                 columns[c], gap[c], bound);
        pdc_report::check(urgent_start[c] >= 0, "refresh", "debt never reached the urgent level",
                          $sformatf("ch%0d", c));
        if (urgent_start[c] < 0) continue;
        // A row change or a refresh that has just gone may leave a bank or two closed.
        pdc_report::check(open_at_start[c] >= 14, "refresh",
                          "banks closed as the debt reached the urgent level",
                          $sformatf("ch%0d %0d banks open", c, open_at_start[c]));
        pdc_report::check(refpb[c] >= 16 && refab[c] == 0, "refresh",
                          "urgent phase not paid with per-bank refreshes",
                          $sformatf("ch%0d %0d REFPB %0d REFAB", c, refpb[c], refab[c]));
        perf($sformatf("urgent_open_ch%0d_longest_column_gap", c), gap[c], bound, 1);
      end
    endtask

    // Refresh order with a stream on one bank

    // Ports 1 to 3 read one open row of bank 6 in channel 0 without a break, and no other bank
    // of the channel has traffic. Every other bank is closed and idle, so each round of 16
    // REFpb must leave the streamed bank for last.
    task test_ref_order_stream();
      int ch = 0, bank = 6, row = 'h321;
      int checked = 0, position;
      int order[$];
      longint stream_start;
      bit stop = 0;
      cfg.page_policy = 0;

      // Rounds count from the end of the init list, so the log starts before it.
      lp_start_monitor();
      bring_up();
      set_backpressure(100, 0);
      foreach (master[p]) master[p].rd_limit = 16;
      fork
        stream_row(stop, 1, ch, bank, row);
        stream_row(stop, 2, ch, bank, row);
        stream_row(stop, 3, ch, bank, row);
        begin
          stream_start = dfi[ch].cycle;
          while (checked < 4 && dfi[ch].cycle < stream_start + 40000) begin
            @(negedge sys.clk);
            while (lp_cmds[ch].size() != 0) begin
              lp_cmd_t cmd = lp_cmds[ch].pop_front();
              if (cmd.op == PDC_OP_REFAB) begin
                pdc_report::error("refresh", "REFAB in the stream test", $sformatf("cycle %0d", cmd.cycle));
                order.delete();
              end
              if (cmd.op != PDC_OP_REFPB) continue;
              foreach (order[i])
                if (order[i] == cmd.bank)
                  pdc_report::error("refresh", "bank refreshed twice in one round",
                                    $sformatf("bank %0d at cycle %0d", cmd.bank, cmd.cycle));
              if (order.size() == 0 && cmd.cycle < stream_start + 400) position = -1;
              else if (order.size() == 0) position = 0;
              order.push_back(cmd.bank);
              if (order.size() == 16) begin
                if (position >= 0) begin
                  int where = -1;
                  foreach (order[i]) if (order[i] == bank) where = i;
                  checked++;
                  $display("round ending at cycle %0d: streamed bank %0d refreshed at place %0d of 16",
                           cmd.cycle, bank, where + 1);
                  if (where != 15)
                    pdc_report::error("refresh", "streamed bank not refreshed last in its round",
                                      $sformatf("bank %0d at place %0d of 16, round ending at cycle %0d",
                                                bank, where + 1, cmd.cycle));
                end
                order.delete();
              end
            end
          end
          stop = 1;
        end
      join
      wait_idle();
      pdc_report::check(checked >= 4, "refresh", "too few rounds with the stream running",
                        $sformatf("%0d", checked));
    endtask
