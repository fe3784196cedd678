// Register model, APB master and tests of the register block bench
package pdc_regs_pkg;

  // pass and fail bookkeeping
  class regs_log;
    static int errors;
    static int checks;

    static function void check(bit ok, string what);
      checks++;
      if (!ok) begin
        errors++;
        if (errors <= 20) begin
          $display("[%0t] mismatch: %s", $time, what);
        end
      end
    endfunction

    static function void finish();
      if (errors == 0 && checks > 0) begin
        $display("%0d checks", checks);
        $display("TEST PASSED");
      end else begin
        $display("%0d checks, %0d errors", checks, errors);
        $display("TEST FAILED");
      end
    endfunction
  endclass

  typedef enum {
    K_NONE,
    K_ID,
    K_CTRL,
    K_STATUS,
    K_INT_STATUS,
    K_INT_ENABLE,
    K_MRR,
    K_LIST_STATUS,
    K_CFG,
    K_TBANK,
    K_TACTIVE,
    K_LIST
  } kind_e;

  // Register model typed in from the register table of the interface specification.
  class reg_model;
    bit [31:0] cfg_mask[bit         [11:0]];
    bit [31:0] cfg_reset[bit        [11:0]];
    bit [31:0] cfg_value[bit        [11:0]];
    bit [31:0] tbank          [ 3]          [11];
    bit [31:0] active         [11];
    bit [31:0] cmd_list       [64];
    bit [ 1:0] load_sel;
    bit [ 1:0] freq_target;
    bit        deep_sleep;
    bit        sr_req;
    bit [13:0] int_status;
    bit [13:0] int_enable;
    bit [31:0] mrr            [ 2];
    bit        load_pending;
    bit [ 1:0] load_bank;
    int        init_pulses;
    int        freq_pulses;
    int        retrain_pulses;

    // status inputs as driven by the bench
    bit [ 1:0] ch_init_done;
    bit [ 1:0] cur_setpoint;
    bit        list_busy;
    bit        freq_busy;
    bit        ch_blocked;
    bit [ 7:0] ch_pwr_state;
    bit [ 5:0] list_pc;
    bit [ 3:0] list_err_code;
    bit [ 1:0] ch_idle;

    function new();
      // configuration words 0x020 to 0x0BC: writable bits and reset value
      add(12'h020, 32'h0000_000F, 2);
      add(12'h024, 32'h0003_FFFF, 0);
      add(12'h028, 32'h0003_FFFF, 0);
      add(12'h02C, 32'h0003_FFFF, 0);
      add(12'h030, 32'h0003_FFFF, 0);
      add(12'h034, 32'h0000_7FFF, 16384);
      add(12'h040, 32'h0000_0FFF, 4 | (8 << 4) | (12 << 8));
      add(12'h044, 32'h0000_FFFF, 0);
      add(12'h048, 32'h80FF_0FFF, 0);
      add(12'h04C, 32'h80FF_0FFF, 0);
      add(12'h050, 32'h80FF_0FFF, 0);
      add(12'h054, 32'h80FF_0FFF, 0);
      add(12'h058, 32'h0000_0FFF, 256);
      add(12'h060, 32'h3F3F_3F3F, 24 | (8 << 8) | (16 << 16) | (16 << 24));
      add(12'h064, 32'hFFFF_FFFF, 10500 | (9500 << 16));
      add(12'h068, 32'h0FFF_FF03, 0);
      add(12'h06C, 32'h0000_3F3F, 8 | (16 << 8));
      add(12'h070, 32'hFFFF_FF07, 0);
      add(12'h074, 32'h00FF_07FF, 0);
      add(12'h078, 32'hFFFF_FFFF, 0);
      add(12'h080, 32'h0000_FFFF, 0);
      add(12'h084, 32'h00FF_FFFF, 0);
      add(12'h088, 32'h0FFF_0001, 0);
      add(12'h090, 32'h00FF_FFFF, 0);
      add(12'h094, 32'h00FF_FFFF, 0);
      add(12'h098, 32'h00FF_FFFF, 0);
      add(12'h09C, 32'h0001_FFFF, 0);
      add(12'h0A0, 32'h0000_7F3F, 0);
      add(12'h0A4, 32'h0000_7F3F, 0);
      add(12'h0A8, 32'h0000_7F3F, 0);
      add(12'h0AC, 32'h0000_7F3F, 0);
      add(12'h0B0, 32'h0000_7F3F, 0);
      add(12'h0B4, 32'h00FF_FFFF, 0);
      add(12'h0B8, 32'h0000_FFFF, 0);
      reset();
    endfunction

    function void add(bit [11:0] addr, bit [31:0] mask, bit [31:0] value);
      cfg_mask[addr]  = mask;
      cfg_reset[addr] = value;
    endfunction

    function void reset();
      foreach (cfg_mask[a]) cfg_value[a] = cfg_reset[a];
      foreach (tbank[b, w]) tbank[b][w] = 0;
      foreach (active[w]) active[w] = 0;
      foreach (cmd_list[i]) cmd_list[i] = 0;
      load_sel     = 0;
      freq_target  = 0;
      deep_sleep   = 0;
      sr_req       = 0;
      int_status   = 0;
      int_enable   = 0;
      mrr[0]       = 0;
      mrr[1]       = 0;
      load_pending = 0;
      load_bank    = 0;
    endfunction

    // T9 has no field above TZQLAT
    static function bit [31:0] tim_mask(int word);
      return (word == 9) ? 32'h00FF_FFFF : 32'hFFFF_FFFF;
    endfunction

    function kind_e kind(bit [11:0] addr);
      if (addr[1:0] != 0) return K_NONE;
      if (addr == 12'h000) return K_ID;
      if (addr == 12'h004) return K_CTRL;
      if (addr == 12'h008) return K_STATUS;
      if (addr == 12'h00C) return K_INT_STATUS;
      if (addr == 12'h010) return K_INT_ENABLE;
      if (addr == 12'h014 || addr == 12'h018) return K_MRR;
      if (addr == 12'h01C) return K_LIST_STATUS;
      if (cfg_mask.exists(addr)) return K_CFG;
      if (addr >= 12'h100 && addr < 12'h1C0 && addr[5:2] < 11) return K_TBANK;
      if (addr >= 12'h1C0 && addr < 12'h200 && addr[5:2] < 11) return K_TACTIVE;
      if (addr >= 12'h200 && addr < 12'h300) return K_LIST;
      return K_NONE;
    endfunction

    function bit [31:0] read(bit [11:0] addr);
      case (kind(
          addr
      ))
        K_ID: return 32'h5044_4D43;
        K_CTRL: return {22'd0, sr_req, deep_sleep, 1'b0, freq_target, 1'b0, load_sel, 2'b00};
        K_STATUS:
        return {
          16'd0,
          ch_pwr_state[7:4],
          ch_pwr_state[3:0],
          ch_blocked,
          load_pending,
          freq_busy,
          list_busy,
          cur_setpoint,
          ch_init_done
        };
        K_INT_STATUS: return {18'd0, int_status};
        K_INT_ENABLE: return {18'd0, int_enable};
        K_MRR: return mrr[addr[3]];
        K_LIST_STATUS: return {20'd0, list_err_code, 2'b00, list_pc};
        K_CFG: return cfg_value[addr];
        K_TBANK: return tbank[addr[7:6]][addr[5:2]];
        K_TACTIVE: return active[addr[5:2]];
        K_LIST: return cmd_list[addr[7:2]];
        default: return 0;
      endcase
    endfunction

    function void write(bit [11:0] addr, bit [31:0] data);
      case (kind(
          addr
      ))
        K_CTRL: begin
          load_sel    = data[3:2];
          freq_target = data[6:5];
          deep_sleep  = data[8];
          sr_req      = data[9];
          if (data[0]) begin
            init_pulses++;
          end
          if (data[4]) begin
            freq_pulses++;
          end
          if (data[7]) begin
            retrain_pulses++;
          end
          if (data[1]) begin
            load_pending = 1;
            load_bank    = data[3:2];
          end
        end
        K_INT_STATUS: int_status &= ~data[13:0];
        K_INT_ENABLE: int_enable = data[13:0];
        K_CFG: begin
          if (refresh_refused(addr, data)) int_status[13] = 1'b1;
          else cfg_value[addr] = data & cfg_mask[addr];
        end
        K_TBANK:      tbank[addr[7:6]][addr[5:2]] = data & tim_mask(addr[5:2]);
        K_LIST:       cmd_list[addr[7:2]] = data;
        default:      ;
      endcase
    endfunction

    // With refresh enabled, a REF_CTRL or REF_CTRL2 write is refused when the sequence room
    // SEQ_DEBT exceeds POSTPONE + PULLIN, or, in all-bank mode, URGENT + SEQ_DEBT exceeds POSTPONE.
    function bit refresh_refused(bit [11:0] addr, bit [31:0] data);
      bit [31:0] ctrl = (addr == 12'h070) ? data : cfg_value[12'h070];
      bit [31:0] ctrl2 = (addr == 12'h074) ? data : cfg_value[12'h074];
      int postpone = ctrl[15:8];
      int pullin = ctrl[23:16];
      int urgent = ctrl2[7:0];
      int seq_debt = ctrl2[23:16];
      if (addr != 12'h070 && addr != 12'h074) return 0;
      if (!ctrl[0]) return 0;
      if (seq_debt > postpone + pullin) return 1;
      return !ctrl[1] && (urgent + seq_debt > postpone);
    endfunction

    // TIMING_LOAD copies once both channels are idle
    function void settle();
      if (load_pending && ch_idle == 2'b11) begin
        load_bank_into_active(load_bank);
        load_pending = 0;
      end
    endfunction

    function void load_bank_into_active(bit [1:0] bank);
      if (bank < 3) begin
        foreach (active[w]) active[w] = tbank[bank][w];
      end
    endfunction

    function bit irq();
      return |(int_status & int_enable);
    endfunction

    function bit [1279:0] cfg_bus();
      bit [1279:0] bus = '0;
      foreach (cfg_value[a]) bus[(a-12'h020)*8+:32] = cfg_value[a];
      return bus;
    endfunction

    function bit [351:0] tim_bus();
      bit [351:0] bus = '0;
      foreach (active[w]) bus[w*32+:32] = active[w];
      return bus;
    endfunction

    // addresses that the random test draws from
    function void addresses(ref bit [11:0] list[$]);
      list.delete();
      for (int a = 0; a < 12'h0C0; a += 4) list.push_back(a[11:0]);
      for (int a = 12'h100; a < 12'h200; a += 4) list.push_back(a[11:0]);
      for (int i = 0; i < 24; i++) list.push_back(12'h200 + 4 * $urandom_range(0, 63));
      list.push_back(12'h300);
      list.push_back(12'h0FC);
      list.push_back(12'hFFC);
      list.push_back(12'h5A0);
      list.push_back(12'h021);
      list.push_back(12'h102);
    endfunction
  endclass

  // APB master, driving on the falling edge of pclk
  class apb_master;
    virtual pdc_regs_if vif;
    int wait_cycles;

    function new(virtual pdc_regs_if vif);
      this.vif = vif;
    endfunction

    task idle();
      vif.psel    = 0;
      vif.penable = 0;
      vif.pwrite  = 0;
      vif.paddr   = 0;
      vif.pwdata  = 0;
    endtask

    task setup(bit write, bit [11:0] addr, bit [31:0] data);
      vif.psel    = 1;
      vif.penable = 0;
      vif.pwrite  = write;
      vif.paddr   = addr;
      vif.pwdata  = data;
    endtask

    // An access from its setup phase on; the task starts on a falling edge and ends on one.
    task access (bit write, bit [11:0] addr, bit [31:0] data, output bit [31:0] rdata,
                 output bit slverr, output bit ok);
      setup(write, addr, data);
      @(negedge vif.pclk);
      vif.penable = 1;
      wait_cycles = 0;
      ok = 0;
      while (wait_cycles < 2000) begin
        @(negedge vif.pclk);
        if (vif.pready) begin
          rdata  = vif.prdata;
          slverr = vif.pslverr;
          ok     = 1;
          break;
        end
        wait_cycles++;
      end
      @(negedge vif.pclk);
      idle();
      regs_log::check(ok, $sformatf("APB access to 0x%03x never completed", addr));
    endtask

    task write(bit [11:0] addr, bit [31:0] data, output bit slverr);
      bit [31:0] unused;
      bit ok;
      access (1, addr, data, unused, slverr, ok);
    endtask

    task read(bit [11:0] addr, output bit [31:0] data, output bit slverr);
      bit ok;
      access (0, addr, 0, data, slverr, ok);
    endtask
  endclass

  class regs_test;
    virtual pdc_regs_if vif;
    string name;
    reg_model model;
    apb_master apb;
    bit [11:0] addr_pool[$];
    int init_seen;
    int freq_seen;
    int retrain_seen;

    function new(virtual pdc_regs_if vif, string name);
      this.vif = vif;
      this.name = name;
      model = new();
      apb = new(vif);
    endfunction

    // controller-side inputs change on the falling edge of clk
    task drive_status();
      @(negedge vif.clk);
      model.ch_init_done  = $urandom;
      model.cur_setpoint  = $urandom;
      model.list_busy     = $urandom;
      model.freq_busy     = $urandom;
      model.ch_blocked    = $urandom;
      model.ch_pwr_state  = $urandom;
      model.list_pc       = $urandom;
      model.list_err_code = $urandom;
      model.ch_idle       = ($urandom_range(0, 3) == 0) ? 2'($urandom) : 2'b11;
      vif.ch_init_done    = model.ch_init_done;
      vif.cur_setpoint    = model.cur_setpoint;
      vif.list_busy       = model.list_busy;
      vif.freq_busy       = model.freq_busy;
      vif.ch_blocked      = model.ch_blocked;
      vif.ch_pwr_state    = model.ch_pwr_state;
      vif.list_pc         = model.list_pc;
      vif.list_err_code   = model.list_err_code;
      vif.ch_idle         = model.ch_idle;
      @(negedge vif.clk);
      model.settle();
    endtask

    task pulse_events();
      bit [12:0] events = 13'($urandom) & 13'($urandom);
      bit [ 1:0] mrr_ch = 2'($urandom);
      bit [15:0] ma = 16'($urandom);
      bit [15:0] data = 16'($urandom);
      @(negedge vif.clk);
      vif.int_event = events;
      vif.mrr_valid = mrr_ch;
      vif.mrr_ma    = ma;
      vif.mrr_data  = data;
      @(negedge vif.clk);
      vif.int_event = 0;
      vif.mrr_valid = 0;
      model.int_status |= events;
      for (int c = 0; c < 2; c++) begin
        if (mrr_ch[c]) model.mrr[c] = {1'b1, 15'd0, ma[c*8+:8], data[c*8+:8]};
      end
    endtask

    task pulse_load();
      bit which = $urandom;
      bit [1:0] bank = 2'($urandom_range(0, 2));
      @(negedge vif.clk);
      if (which) begin
        vif.fc_tim_load = 1;
        vif.fc_tim_bank = bank;
      end else begin
        vif.maint_tim_load = 1;
      end
      @(negedge vif.clk);
      vif.fc_tim_load    = 0;
      vif.maint_tim_load = 0;
      model.load_bank_into_active(which ? bank : 2'd0);
      model.settle();
    endtask

    task init_signals();
      apb.idle();
      vif.maint_tim_load = 0;
      vif.fc_tim_load    = 0;
      vif.fc_tim_bank    = 0;
      vif.int_event      = 0;
      vif.mrr_valid      = 0;
      vif.mrr_ma         = 0;
      vif.mrr_data       = 0;
      vif.list_addr      = 0;
      vif.ch_idle        = 2'b11;
      vif.ch_init_done   = 0;
      vif.cur_setpoint   = 0;
      vif.list_busy      = 0;
      vif.freq_busy      = 0;
      vif.ch_blocked     = 0;
      vif.ch_pwr_state   = 0;
      vif.list_pc        = 0;
      vif.list_err_code  = 0;
      model.ch_idle      = 2'b11;
    endtask

    task check_read(bit [11:0] addr);
      bit [31:0] data;
      bit slverr;
      apb.read(addr, data, slverr);
      regs_log::check(!slverr, $sformatf("read of 0x%03x gave PSLVERR", addr));
      regs_log::check(data == model.read(addr), $sformatf(
                      "read 0x%03x: got 0x%08x, model 0x%08x", addr, data, model.read(addr)));
    endtask

    task do_write(bit [11:0] addr, bit [31:0] data);
      bit slverr;
      apb.write(addr, data, slverr);
      regs_log::check(!slverr, $sformatf("write of 0x%03x gave PSLVERR", addr));
      model.write(addr, data);
      repeat (2) @(negedge vif.clk);
      model.settle();
    endtask

    // buses, irq and the list port against the model
    task check_outputs();
      repeat (2) @(negedge vif.clk);
      regs_log::check(vif.cfg == model.cfg_bus(), "cfg bus differs from the register words");
      regs_log::check(vif.tim == model.tim_bus(), "tim bus differs from the active set");
      regs_log::check(vif.irq == model.irq(), $sformatf("irq %0b, model %0b", vif.irq, model.irq()
                      ));
      regs_log::check(vif.ctrl_freq_target == model.freq_target, "ctrl_freq_target");
      regs_log::check(vif.ctrl_deep_sleep == model.deep_sleep, "ctrl_deep_sleep");
      regs_log::check(vif.ctrl_sr_req == model.sr_req, "ctrl_sr_req");
      vif.list_addr = 6'($urandom);
      #1;
      regs_log::check(vif.list_data == model.cmd_list[vif.list_addr], $sformatf(
                      "list entry %0d", vif.list_addr));
    endtask

    task check_all();
      foreach (addr_pool[i]) check_read(addr_pool[i]);
    endtask

    // CTRL request pulses are counted
    task count_pulses();
      forever begin
        @(posedge vif.clk);
        if (vif.ctrl_init_start) init_seen++;
        if (vif.ctrl_freq_req) freq_seen++;
        if (vif.ctrl_retrain_req) retrain_seen++;
      end
    endtask

    // The resets start high for a moment so that their falling edge resets every flop.
    task reset_both();
      vif.rst_n   = 1;
      vif.presetn = 1;
      #1;
      vif.rst_n   = 0;
      vif.presetn = 0;
      repeat (5) @(negedge vif.pclk);
      vif.rst_n   = 1;
      vif.presetn = 1;
      repeat (4) @(negedge vif.pclk);
      model.reset();
    endtask

    function bit [31:0] random_data();
      case ($urandom_range(
          0, 3
      ))
        0: return 32'hFFFF_FFFF;
        1: return 32'h0;
        default: return $urandom;
      endcase
    endfunction

    task random_accesses(int count);
      for (int i = 0; i < count; i++) begin
        bit [11:0] addr = addr_pool[$urandom_range(0, addr_pool.size()-1)];
        bit [31:0] data = random_data();
        case ($urandom_range(
            0, 9
        ))
          0: drive_status();
          1: pulse_events();
          2: pulse_load();
          default: ;
        endcase
        // keep W1 request bits rare so that pulses stay countable
        if (addr == 12'h004 && $urandom_range(0, 3) != 0) data &= ~32'h93;
        if ($urandom_range(0, 1)) begin
          do_write(addr, data);
          if ($urandom_range(0, 1)) check_read(addr);
        end else begin
          check_read(addr);
        end
        if (i % 16 == 0) check_outputs();
      end
    endtask

    task test_random();
      // reset values
      check_all();
      check_outputs();
      random_accesses(1500);
      drive_status();
      check_all();
      check_outputs();
    endtask

    // W1C and read-only rules on their own
    task test_w1c();
      @(negedge vif.clk);
      vif.int_event = 13'h1FFF;
      @(negedge vif.clk);
      vif.int_event = 0;
      model.int_status = 13'h1FFF;
      check_read(12'h00C);
      do_write(12'h010, 32'h0000_0505);
      check_outputs();
      do_write(12'h00C, 32'h0000_0101);
      check_read(12'h00C);
      check_outputs();
      do_write(12'h00C, 32'hFFFF_FFFF);
      check_read(12'h00C);
      check_outputs();
      foreach (addr_pool[i]) begin
        kind_e k = model.kind(addr_pool[i]);
        if (k == K_ID || k == K_STATUS || k == K_MRR || k == K_LIST_STATUS || k == K_TACTIVE) begin
          do_write(addr_pool[i], 32'hFFFF_FFFF);
          check_read(addr_pool[i]);
        end
      end
    endtask

    // Accesses while the controller side is in reset end with PSLVERR and leave nothing behind.
    task test_ctrl_reset();
      bit [31:0] data;
      bit slverr;
      bit ok;

      random_accesses(100);

      // reset in the middle of a write
      fork
        apb.access(1, 12'h064, 32'h1234_5678, data, slverr, ok);
        begin
          repeat ($urandom_range(1, 6)) @(negedge vif.pclk);
          #($urandom_range(0, 9000));
          vif.rst_n = 0;
        end
      join
      model.reset();

      // accesses during the reset
      for (int i = 0; i < 6; i++) begin
        apb.write(12'h020 + 4 * i, $urandom, slverr);
        regs_log::check(slverr, "write during controller reset without PSLVERR");
        apb.read(12'h000, data, slverr);
        regs_log::check(slverr, "read during controller reset without PSLVERR");
        regs_log::check(data == 0, "read during controller reset returned data");
      end

      // release and access in the very next pclk cycle
      @(negedge vif.pclk);
      vif.rst_n = 1;
      apb.access(1, 12'h044, 32'h0000_ABCD, data, slverr, ok);
      if (!slverr) begin
        model.write(12'h044, 32'h0000_ABCD);
      end
      $display("first access after controller reset: %s", slverr ? "PSLVERR" : "OKAY");
      check_read(12'h044);
      check_all();
      check_outputs();
    endtask

    // A presetn pulse in the middle of a write leaves the register old or new, never mixed,
    // and the next access completes.
    task test_apb_reset();
      bit [31:0] data;
      bit [31:0] old_value;
      bit [31:0] new_value;
      bit [11:0] addr;
      bit slverr;
      reg_model probe;
      int landed = 0;
      int orphans = 0;

      for (int round = 0; round < 40; round++) begin
        addr = (round % 2) ? 12'h064 : 12'h100 + 4 * $urandom_range(0, 10);
        old_value = model.read(addr);
        probe = new model;
        probe.write(addr, ~old_value);
        new_value = probe.read(addr);
        apb.setup(1, addr, ~old_value);
        @(negedge vif.pclk);
        vif.penable = 1;
        // half of the pulses come before the access phase reaches the slave
        if (round % 2 == 0) begin
          #($urandom_range(0, 4900));
        end else begin
          repeat ($urandom_range(0, 8)) @(negedge vif.pclk);
          #($urandom_range(0, 9000));
        end
        vif.presetn = 0;
        #($urandom_range(1, 30000));
        apb.idle();
        @(negedge vif.pclk);
        vif.presetn = 1;

        // first access right after the release
        if (vif.xfer_busy) begin
          orphans++;
        end
        apb.read(addr, data, slverr);
        regs_log::check(!slverr, "read after presetn gave PSLVERR");
        regs_log::check(data == old_value || data == new_value, $sformatf(
                        "0x%03x corrupted by presetn: 0x%08x (old 0x%08x, new 0x%08x)",
                        addr,
                        data,
                        old_value,
                        new_value
                        ));
        if (data == new_value && data != old_value) begin
          model.write(addr, ~old_value);
          landed++;
        end
        random_accesses(5);
      end
      $display("writes cut by presetn: %0d landed, %0d dropped, %0d still crossing at the release",
               landed, 40 - landed, orphans);
      regs_log::check(landed > 0 && landed < 40,
                      "presetn never cut a write on both sides of the crossing");
      regs_log::check(orphans > 0, "no access found the crossing busy after presetn");
      check_all();
      check_outputs();
    endtask

    task run();
      init_signals();
      model.addresses(addr_pool);
      reset_both();
      fork
        count_pulses();
      join_none
      case (name)
        "regs_random": test_random();
        "regs_w1c": test_w1c();
        "regs_ctrl_reset": test_ctrl_reset();
        "regs_apb_reset": test_apb_reset();
        default: begin
          $display("unknown test %s", name);
          regs_log::check(0, "unknown test");
        end
      endcase
      repeat (4) @(negedge vif.clk);
      if (name != "regs_ctrl_reset") begin
        regs_log::check(init_seen == model.init_pulses, $sformatf(
                        "INIT_START pulses %0d, model %0d", init_seen, model.init_pulses));
        regs_log::check(freq_seen == model.freq_pulses, $sformatf(
                        "FREQ_REQ pulses %0d, model %0d", freq_seen, model.freq_pulses));
        regs_log::check(retrain_seen == model.retrain_pulses, $sformatf(
                        "RETRAIN_REQ pulses %0d, model %0d", retrain_seen, model.retrain_pulses));
      end
      regs_log::finish();
    endtask
  endclass

endpackage
