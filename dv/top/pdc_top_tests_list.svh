// Command-list errors inside a set-point switch, included in pdc_top_env

    task run_list_test(string name, output bit found);
      found = 1;
      case (name)
        "top_list_sp_timeout": test_list_sp_timeout();
        default: found = 0;
      endcase
    endtask

    // A PHY_INIT entry in the target's MR list whose handshake the PHY withholds. The list stops
    // with code 3 and PHY_TIMEOUT, and the switch ends with both channels blocked in
    // self-refresh and the old set point in force. The seed picks the target and how many MRWs
    // go ahead of the entry, so seeds 1 to 3 cover both targets and three positions.
    task test_list_sp_timeout();
      logic [31:0] status, int_status, list_status;
      logic [31:0] entries[$];
      logic [31:0] word;
      longint start_cycle, stop_cycle;
      int target = 1 + seed % 2;
      int mrws = seed % 3;
      int first, entry;
      int exits[2], inits[2];
      bit stop = 0, seen;
      cfg.phy_timeout = 600;
      lp_bring_up();
      set_backpressure(100, 0);

      // MR list of the target: MRWs, the withheld handshake, one more MRW and END
      for (int i = 0; i < mrws; i++) begin
        word = fw.cl_cmd(PDC_OP_MRW1, 1 + i, 8'h40 + i);
        entries.push_back(word);
      end
      word = fw.cl_phy_init(target);
      entries.push_back(word);
      word = fw.cl_cmd(PDC_OP_MRW1, 3, 8'h51);
      entries.push_back(word);
      entries.push_back(lp_end());
      first = lp_list_free;
      entry = first + mrws;
      foreach (entries[i]) fw.write(PDC_REG_CMD_LIST + 12'(4 * (first + i)), entries[i]);
      fw.write(PDC_REG_LIST_SP0 + 12'(4 * target), 32'(first) | (32'(entries.size()) << 8));
      lp_list_free += entries.size();
      $display("MR list of set point %0d at %0d, PHY_INIT at %0d", target, first, entry);

      fork
        lp_traffic(stop, 3, 3);
        begin
          wait_cycles(1500);
          foreach (phy[c]) begin
            phy[c].init_withhold = 1;
            inits[c] = phy[c].init_count;
          end
          fw.freq_request(target);
          start_cycle = dfi[0].cycle;
          lp_wait_int(PDC_INT_STATUS_LIST_ERR_LSB, 10000, "LIST_ERR after a withheld handshake in an MR list",
                      seen);
          stop_cycle = dfi[0].cycle;
          foreach (dev[c]) exits[c] = dev[c].op_count[PDC_OP_SRX];
          stop = 1;
        end
      join

      // registers right after the error
      lp_int_status(int_status);
      fw.read(PDC_REG_LIST_STATUS, list_status);
      lp_status(status);
      $display("MR list timeout: STATUS %h INT_STATUS %h LIST_STATUS %h at cycle %0d", status,
               int_status, list_status, stop_cycle);
      pdc_report::check(stop_cycle - start_cycle >= cfg.phy_timeout, "list",
                        "LIST_ERR before the handshake limit",
                        $sformatf("%0d cycles after FREQ_REQ, limit %0d", stop_cycle - start_cycle,
                                  cfg.phy_timeout));
      pdc_report::check(list_status[PDC_LIST_STATUS_ERR_CODE_MSB:PDC_LIST_STATUS_ERR_CODE_LSB] == 3
                        && list_status[PDC_LIST_STATUS_PC_MSB:PDC_LIST_STATUS_PC_LSB] == entry,
                        "list",
                        "LIST_STATUS after a handshake timeout in an MR list",
                        $sformatf("LIST_STATUS %h, expected code 3 at %0d", list_status, entry));
      pdc_report::check(int_status[PDC_INT_STATUS_PHY_TIMEOUT_LSB], "list",
                        "PHY_TIMEOUT after a handshake timeout in an MR list",
                        $sformatf("INT_STATUS %h", int_status));
      pdc_report::check(!int_status[PDC_INT_STATUS_FREQ_DONE_LSB] &&
                        !int_status[PDC_INT_STATUS_LIST_DONE_LSB], "list",
                        "FREQ_DONE or LIST_DONE after a handshake timeout in an MR list",
                        $sformatf("INT_STATUS %h", int_status));
      pdc_report::check(status[PDC_STATUS_CH_BLOCKED_LSB] && !status[PDC_STATUS_FREQ_BUSY_LSB] &&
                        status[PDC_STATUS_CUR_SETPOINT_MSB:PDC_STATUS_CUR_SETPOINT_LSB] == 0, "list",
                        "STATUS after a handshake timeout in an MR list", $sformatf("STATUS %h", status));
      pdc_report::check(sys.irq === 1'b1, "list", "irq low after a handshake timeout in an MR list", "");

      // The switch ends at the list, so the list's handshake is the only one.
      wait_cycles(3000);
      foreach (dev[c]) begin
        pdc_report::check(phy[c].init_count == inits[c] + 1, "list",
                          "init handshakes during the switch",
                          $sformatf("ch %0d: %0d, expected 1", c, phy[c].init_count - inits[c]));
        lp_check_blocked(c, "list", "device not in self-refresh after the timeout", stop_cycle,
                         exits[c]);
      end
      lp_status(status);
      pdc_report::check(status[PDC_STATUS_CH_BLOCKED_LSB], "list", "CH_BLOCKED cleared before reset",
                        $sformatf("STATUS %h", status));

      // recovery by controller reset and init list, then traffic again
      lp_recover();
      random_traffic(40);
      wait_idle();
    endtask
