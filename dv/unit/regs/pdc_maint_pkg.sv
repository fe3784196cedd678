// Channel and PHY stand-ins, command-list model and tests of the sequencer bench
package pdc_maint_pkg;

  class mlog;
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

  // opcodes and list encodings from the interface specification
  localparam bit [4:0] OP_PREAB = 5'd4;
  localparam bit [4:0] OP_REFAB = 5'd6;
  localparam bit [4:0] OP_RD = 5'd7;
  localparam bit [4:0] OP_MRW1 = 5'd10;
  localparam bit [4:0] OP_MRR = 5'd12;
  localparam bit [4:0] OP_CAS = 5'd13;
  localparam bit [4:0] OP_MPC = 5'd14;
  localparam bit [4:0] OP_SRE = 5'd15;
  localparam bit [4:0] OP_SRX = 5'd16;

  localparam bit [7:0] MPC_ZQ_START = 8'h4F;
  localparam bit [7:0] MPC_ZQ_LATCH = 8'h51;
  localparam bit [7:0] MPC_OSC_START = 8'h07;
  localparam bit [7:0] MPC_OSC_STOP = 8'h08;

  function automatic bit [31:0] e_end();
    return 32'h0;
  endfunction

  function automatic bit [31:0] e_cmd(bit [4:0] op, bit [1:0] ch, bit [3:0] bank, bit [7:0] ma,
                                      bit [7:0] data);
    return {4'd1, op, ch, 1'b0, bank, ma, data};
  endfunction

  function automatic bit [31:0] e_wait(int cycles);
    return {4'd2, 4'd0, 24'(cycles)};
  endfunction

  function automatic bit [31:0] e_phy_init(bit [1:0] freq);
    return {4'd3, 26'd0, freq};
  endfunction

  function automatic bit [31:0] e_train();
    return {4'd4, 28'd0};
  endfunction

  function automatic bit [31:0] e_reset_pin(bit value);
    return {4'd5, 27'd0, value};
  endfunction

  typedef struct {
    bit        periodic;
    bit [4:0]  op;
    bit [3:0]  bank;
    bit [17:0] arg;
    longint    cycle;
    longint    stamp;
  } cmd_t;

  // Stand-in for one channel: arbiter, scheduler port, MRR return and the PHY handshakes.
  class channel_stub;
    virtual pdc_maint_if vif;
    int c;
    longint cycle;
    bit p_granted;
    bit phy_stuck;
    bit upd_stuck;
    bit mrr_drop;
    cmd_t log[$];
    bit [7:0] mrr_queue[$];
    longint mrr_due[$];
    bit [15:0] osc_count;
    bit [2:0] mr4_code[$];
    int init_handshakes;
    bit [1:0] init_freq[$];
    longint init_stamp[$];
    int trainings;
    bit reset_pin_seen_low;
    bit reset_pin_seen_high;
    int phy_delay;
    int upd_delay;
    bit init_phase;

    function new(virtual pdc_maint_if vif, int c);
      this.vif = vif;
      this.c   = c;
    endfunction

    function bit [7:0] list_mrr_data(bit [7:0] ma);
      return ma ^ 8'hA5 ^ 8'(c);
    endfunction

    // data a device would return for an MRR of register ma
    function bit [7:0] mrr_value(bit [7:0] ma);
      bit [2:0] code;
      case (ma)
        8'd4: begin
          code = 3'($urandom);
          mr4_code.push_back(code);
          return {5'($urandom), code};
        end
        8'd35:   return osc_count[7:0];
        8'd36:   return osc_count[15:8];
        default: return list_mrr_data(ma);
      endcase
    endfunction

    function void accept(bit periodic, bit [4:0] op, bit [3:0] bank, bit [17:0] arg);
      cmd_t cmd;
      cmd.periodic = periodic;
      cmd.op       = op;
      cmd.bank     = bank;
      cmd.arg      = arg;
      cmd.cycle    = cycle;
      cmd.stamp    = $time;
      log.push_back(cmd);
      if (op == OP_MRR && !mrr_drop) begin
        mrr_queue.push_back(mrr_value(arg[15:8]));
        mrr_due.push_back(cycle + $urandom_range(4, 16));
      end
    endfunction

    task run();
      vif.arb_gfree[c]         = 0;
      vif.ch_drained[c]        = 0;
      vif.gseq_cmd_ready[c]    = 0;
      vif.pseq_gnt[c]          = 0;
      vif.pseq_cmd_ready[c]    = 0;
      vif.ch_mrr_valid[c]      = 0;
      vif.ch_mrr_data[c*8+:8]  = 0;
      vif.dfi_init_complete[c] = 1;
      vif.dfi_ctrlupd_ack[c]   = 0;
      forever begin
        @(negedge vif.clk);
        cycle++;
        if (!vif.rst_n) begin
          p_granted = 0;
          vif.pseq_gnt[c] = 0;
          mrr_queue.delete();
          mrr_due.delete();
          continue;
        end

        if (vif.dfi_reset_n[c]) reset_pin_seen_high = 1;
        else if (!reset_pin_seen_high) reset_pin_seen_low = 1;

        // scheduler port: accept a waiting command now and then
        vif.gseq_cmd_ready[c] = 0;
        if (vif.gseq_cmd_valid[c] && !vif.gseq_cmd_ready[c] && $urandom_range(0, 2) == 0) begin
          mlog::check(vif.gseq_own[c], $sformatf("ch%0d global command while not owned", c));
          mlog::check(!vif.dfi_init_start[c] && !vif.dfi_ctrlupd_req[c], $sformatf(
                      "ch%0d command during a PHY handshake", c));
          accept(0, vif.gseq_cmd_op[c*5+:5], vif.gseq_cmd_bank[c*4+:4], vif.gseq_cmd_arg[c*18+:18]);
          vif.gseq_cmd_ready[c] = 1;
        end
        vif.pseq_cmd_ready[c] = 0;
        if (vif.pseq_cmd_valid[c] && $urandom_range(0, 2) == 0) begin
          mlog::check(p_granted, $sformatf("ch%0d periodic command without grant", c));
          accept(1, vif.pseq_cmd_op[c*5+:5], vif.pseq_cmd_bank[c*4+:4], vif.pseq_cmd_arg[c*18+:18]);
          vif.pseq_cmd_ready[c] = 1;
        end

        // arbiter: a pending global request blocks new periodic grants
        if (!vif.pseq_req[c]) begin
          p_granted = 0;
        end else if (!p_granted && !vif.gseq_req[c] && $urandom_range(0, 3) == 0) begin
          p_granted = 1;
        end
        vif.pseq_gnt[c] = p_granted;
        vif.arb_gfree[c] = vif.gseq_req[c] && !p_granted && ($urandom_range(0, 3) != 0);
        vif.ch_drained[c] = vif.gseq_stop[c] && ($urandom_range(0, 3) != 0);

        // MRR data in command order
        vif.ch_mrr_valid[c] = 0;
        if (mrr_due.size() > 0 && mrr_due[0] <= cycle) begin
          vif.ch_mrr_valid[c]     = 1;
          vif.ch_mrr_data[c*8+:8] = mrr_queue.pop_front();
          void'(mrr_due.pop_front());
        end

        // PHY init: complete falls and rises again while init_start is up
        if (vif.dfi_init_start[c] && !phy_stuck) begin
          if (phy_delay > 0) begin
            phy_delay--;
          end else if (!init_phase) begin
            if (vif.dfi_init_complete[c]) begin
              init_freq.push_back(vif.dfi_frequency);
              init_stamp.push_back($time);
              init_handshakes++;
            end
            vif.dfi_init_complete[c] = 0;
            init_phase = 1;
            phy_delay = $urandom_range(2, 12);
          end else begin
            vif.dfi_init_complete[c] = 1;
          end
        end else if (!vif.dfi_init_start[c]) begin
          init_phase = 0;
          phy_delay  = $urandom_range(1, 6);
          if (!phy_stuck) vif.dfi_init_complete[c] = 1;
        end
        if (phy_stuck && vif.dfi_init_start[c]) begin
          vif.dfi_init_complete[c] = 0;
        end

        // controller update, four-phase
        if (upd_delay > 0) begin
          upd_delay--;
        end else if (vif.dfi_ctrlupd_req[c] && !vif.dfi_ctrlupd_ack[c] && !upd_stuck) begin
          vif.dfi_ctrlupd_ack[c] = 1;
          trainings++;
          upd_delay = $urandom_range(1, 5);
        end else if (!vif.dfi_ctrlupd_req[c] && vif.dfi_ctrlupd_ack[c]) begin
          vif.dfi_ctrlupd_ack[c] = 0;
          upd_delay = $urandom_range(1, 5);
        end else if (vif.dfi_ctrlupd_req[c]) begin
          upd_delay = 0;
        end else begin
          upd_delay = $urandom_range(2, 8);
        end
      end
    endtask

    function void take_global(ref cmd_t out[$]);
      out.delete();
      foreach (log[i]) if (!log[i].periodic) out.push_back(log[i]);
    endfunction
  endclass

  // Expected global commands of a list, per channel, as the specification describes them.
  class list_model;
    bit [31:0] mem[64];
    bit pin;

    function void expect_list(int start, int len, ref cmd_t out[2][$], output int last_pc,
                              output int err_code, output bit ended);
      foreach (out[c]) out[c].delete();
      err_code = 0;
      ended    = 0;
      last_pc  = -1;
      for (int i = 0; i < len; i++) begin
        int pc = (start + i) % 64;
        bit [31:0] e = mem[pc];
        last_pc = pc;
        case (e[31:28])
          4'd0: begin
            ended = 1;
            if (!pin) err_code = 4;
            return;
          end
          4'd1: begin
            bit [4:0] op = e[27:23];
            if (!(op inside {OP_PREAB, OP_REFAB, OP_MRW1, OP_MRR, OP_MPC, OP_CAS, OP_SRE, OP_SRX})) begin
              err_code = 2;
              return;
            end
            for (int c = 0; c < 2; c++) begin
              if (e[21+c]) begin
                cmd_t cmd;
                cmd.periodic = 0;
                cmd.op       = op;
                cmd.bank     = e[19:16];
                cmd.arg      = {2'b00, e[15:0]};
                out[c].push_back(cmd);
              end
            end
          end
          4'd5: pin = e[0];
          4'd2, 4'd3, 4'd4: ;
          default: begin
            err_code = 1;
            return;
          end
        endcase
      end
      ended = 1;
      if (!pin) err_code = 4;
    endfunction
  endclass

  class maint_test;
    virtual pdc_maint_if vif;
    string name;
    channel_stub ch[2];
    list_model model;
    int list_done_events;
    int list_err_events;
    int timeout_events;
    int retrain_events;
    int drift_events[2];
    int tim_loads;
    int freq_done_events;
    int freq_err_events;
    int mrr_timeout_events;
    int mr4_valid_cycles[2];
    longint cycle;
    longint fc_load_cycle[$];
    bit [1:0] fc_load_bank[$];
    bit [7:0] mrr_seen_data[2][$];
    bit [7:0] mrr_seen_ma[2][$];
    bit [2:0] mr4_seen[2][$];
    longint list_end_cycle[2];
    longint retrain_end_cycle[2];
    longint osc_start_seen = -1;

    function new(virtual pdc_maint_if vif, string name);
      this.vif = vif;
      this.name = name;
      model = new();
      for (int c = 0; c < 2; c++) ch[c] = new(vif, c);
    endfunction

    // configuration words by their register offsets
    function void set_cfg(bit [11:0] offset, bit [31:0] value);
      vif.cfg[(offset-12'h020)*8+:32] = value;
    endfunction

    function void set_list(bit [11:0] offset, int start, int len);
      set_cfg(offset, {17'd0, 7'(len), 2'b00, 6'(start)});
    endfunction

    task monitor();
      forever begin
        @(negedge vif.clk);
        if (!vif.rst_n) continue;
        if (vif.ev_list_done) begin
          list_done_events++;
          for (int c = 0; c < 2; c++) list_end_cycle[c] = ch[c].cycle;
        end
        if (vif.ev_list_err) list_err_events++;
        if (vif.ev_phy_timeout) timeout_events++;
        if (vif.ev_retrain_done) begin
          retrain_events++;
          for (int c = 0; c < 2; c++) retrain_end_cycle[c] = ch[c].cycle;
        end
        if (vif.tim_load_init) tim_loads++;
        cycle++;
        if (vif.tim_load) begin
          fc_load_cycle.push_back($time);
          fc_load_bank.push_back(vif.tim_bank);
        end
        if (vif.ev_freq_done) freq_done_events++;
        if (vif.ev_freq_err) freq_err_events++;
        if (vif.ev_mrr_timeout) mrr_timeout_events++;
        mlog::check(!((|vif.maint_own) && (|vif.fc_own)), "two global owners");
        for (int c = 0; c < 2; c++) begin
          if (vif.ev_osc_drift[c]) drift_events[c]++;
          if (vif.mrr_valid[c]) begin
            mrr_seen_data[c].push_back(vif.mrr_data[c*8+:8]);
            mrr_seen_ma[c].push_back(vif.mrr_ma[c*8+:8]);
          end
          if (vif.ch_mr4_valid[c]) begin
            mr4_seen[c].push_back(vif.ch_mr4_code[c*3+:3]);
            mr4_valid_cycles[c]++;
          end
        end
      end
    endtask

    task reset();
      vif.rst_n = 1;
      #1;
      vif.rst_n = 0;
      repeat (4) @(negedge vif.clk);
      vif.rst_n = 1;
      @(negedge vif.clk);
    endtask

    task pulse_init();
      @(negedge vif.clk);
      vif.init_start = 1;
      @(negedge vif.clk);
      vif.init_start = 0;
    endtask

    task wait_idle(int limit, output bit ok);
      ok = 0;
      for (int i = 0; i < limit; i++) begin
        @(negedge vif.clk);
        if (!vif.list_busy && vif.gseq_cmd_valid == 0 && vif.gseq_own == 0) begin
          ok = 1;
          return;
        end
      end
    endtask

    // Runs the list at [start, start+len) as LIST_INIT and compares the global commands.
    task run_list(int start, int len, string what);
      cmd_t expected[2][$];
      cmd_t seen[$];
      int last_pc;
      int err_code;
      bit ended;
      bit ok;
      int done_before = list_done_events;
      int err_before = list_err_events;
      int mrr_count[2];

      foreach (model.mem[i]) vif.list_mem[i] = model.mem[i];
      model.expect_list(start, len, expected, last_pc, err_code, ended);
      set_list(12'h0A0, start, len);
      for (int c = 0; c < 2; c++) begin
        ch[c].log.delete();
        mrr_seen_data[c].delete();
        mrr_seen_ma[c].delete();
      end
      pulse_init();
      repeat (3) @(negedge vif.clk);
      wait_idle(20000, ok);
      mlog::check(ok, {what, ": list did not finish"});
      repeat (40) @(negedge vif.clk);

      for (int c = 0; c < 2; c++) begin
        ch[c].take_global(seen);
        mlog::check(seen.size() == expected[c].size(), $sformatf(
                    "%s: ch%0d %0d commands, model %0d", what, c, seen.size(), expected[c].size()));
        mrr_count[c] = 0;
        foreach (expected[c][i]) begin
          if (i < seen.size()) begin
            mlog::check(
                seen[i].op == expected[c][i].op && seen[i].bank == expected[c][i].bank
                        && seen[i].arg == expected[c][i].arg,
                $sformatf(
                "%s: ch%0d command %0d op %0d arg %05x, model op %0d arg %05x",
                what,
                c,
                i,
                seen[i].op,
                seen[i].arg,
                expected[c][i].op,
                expected[c][i].arg
                ));
          end
          if (expected[c][i].op == OP_MRR) begin
            bit [7:0] ma = expected[c][i].arg[15:8];
            mlog::check(mrr_seen_data[c].size() > mrr_count[c], $sformatf(
                        "%s: ch%0d MRR %0d result missing", what, c, mrr_count[c]));
            if (mrr_seen_data[c].size() > mrr_count[c]) begin
              mlog::check(mrr_seen_data[c][mrr_count[c]] == ch[c].list_mrr_data(ma
                          ) && mrr_seen_ma[c][mrr_count[c]] == ma, $sformatf(
                          "%s: ch%0d MRR_DATA %02x/%02x, expected %02x/%02x",
                          what,
                          c,
                          mrr_seen_ma[c][mrr_count[c]],
                          mrr_seen_data[c][mrr_count[c]],
                          ma,
                          ch[c].list_mrr_data(
                              ma
                          )
                          ));
            end
            mrr_count[c]++;
          end
        end
        mlog::check(mrr_seen_data[c].size() == mrr_count[c], $sformatf(
                    "%s: ch%0d extra MRR results", what, c));
      end

      mlog::check(vif.list_pc == last_pc[5:0], $sformatf(
                  "%s: LIST_STATUS.PC %0d, model %0d", what, vif.list_pc, last_pc));
      mlog::check(vif.list_err_code == err_code[3:0], $sformatf(
                  "%s: ERR_CODE %0d, model %0d", what, vif.list_err_code, err_code));
      if (err_code == 0) begin
        mlog::check(list_done_events == done_before + 1, {what, ": no LIST_DONE"});
        mlog::check(vif.ch_init_done == 2'b11, {what, ": channels not initialized"});
        mlog::check(vif.ch_run == 2'b11, {what, ": channels held after a clean list"});
      end else if (err_code == 4) begin
        mlog::check(list_err_events == err_before + 1, {what, ": no LIST_ERR with the pin low"});
        mlog::check(list_done_events == done_before, {what, ": LIST_DONE with the pin low"});
        mlog::check(vif.ch_run == 2'b00, {what, ": channels run with the pin low"});
      end else begin
        mlog::check(list_err_events == err_before + 1, {what, ": no LIST_ERR"});
        mlog::check(list_done_events == done_before, {what, ": LIST_DONE after an error"});
      end
    endtask

    // every entry type
    task test_list();
      int start = $urandom_range(0, 40);
      int i = start;
      model.mem[i++] = e_reset_pin(0);
      model.mem[i++] = e_wait($urandom_range(5, 40));
      model.mem[i++] = e_reset_pin(1);
      model.mem[i++] = e_phy_init(2'd1);
      model.mem[i++] = e_cmd(OP_MRW1, 2'b11, 4'd0, 8'h0D, 8'($urandom));
      model.mem[i++] = e_cmd(OP_MRW1, 2'b01, 4'd0, 8'h02, 8'($urandom));
      model.mem[i++] = e_cmd(OP_MPC, 2'b11, 4'd0, 8'h00, MPC_ZQ_START);
      model.mem[i++] = e_wait($urandom_range(5, 40));
      model.mem[i++] = e_cmd(OP_MPC, 2'b10, 4'd0, 8'h00, MPC_ZQ_LATCH);
      model.mem[i++] = e_cmd(OP_MRR, 2'b11, 4'd0, 8'd5, 8'd0);
      model.mem[i++] = e_cmd(OP_MRR, 2'b10, 4'd0, 8'd8, 8'd0);
      model.mem[i++] = e_train();
      model.mem[i++] = e_cmd(OP_PREAB, 2'b11, 4'd0, 8'd0, 8'd0);
      model.mem[i++] = e_cmd(OP_REFAB, 2'b11, 4'd0, 8'd0, 8'd0);
      model.mem[i++] = e_cmd(OP_CAS, 2'b01, 4'd3, 8'd0, 8'd0);
      model.mem[i++] = e_cmd(OP_SRE, 2'b11, 4'd0, 8'd0, 8'd0);
      model.mem[i++] = e_cmd(OP_SRX, 2'b11, 4'd0, 8'd0, 8'd0);
      model.mem[i++] = e_end();
      model.mem[i++] = e_cmd(OP_MRW1, 2'b11, 4'd0, 8'h01, 8'h01);
      run_list(start, i - start + 4, "init list");
      mlog::check(ch[0].reset_pin_seen_low && ch[0].reset_pin_seen_high, "RESET_PIN not seen");
      for (int c = 0; c < 2; c++) begin
        mlog::check(ch[c].init_handshakes == 1, $sformatf(
                    "ch%0d %0d PHY init handshakes", c, ch[c].init_handshakes));
        if (ch[c].init_freq.size() > 0) begin
          mlog::check(ch[c].init_freq[0] == 2'd1, $sformatf("ch%0d PHY init frequency", c));
        end
        mlog::check(ch[c].trainings == 1, $sformatf("ch%0d %0d trainings", c, ch[c].trainings));
      end
      mlog::check(tim_loads == 1, "bank 0 not loaded at INIT_START");
      mlog::check(vif.dfi_reset_n == 2'b11, "dfi_reset_n not released");

      // a list that runs to its length without END
      model.mem[50] = e_cmd(OP_MRW1, 2'b11, 4'd0, 8'h03, 8'h33);
      model.mem[51] = e_wait(3);
      model.mem[52] = e_cmd(OP_MRR, 2'b01, 4'd0, 8'h03, 8'h00);
      model.mem[53] = e_end();
      run_list(50, 3, "list cut by its length");
    endtask

    // illegal type and illegal opcode stop the list
    task test_illegal();
      model.mem[0] = e_cmd(OP_MRW1, 2'b11, 4'd0, 8'h0D, 8'h11);
      model.mem[1] = e_wait(4);
      model.mem[2] = {4'($urandom_range(6, 15)), 28'($urandom)};
      model.mem[3] = e_cmd(OP_MRW1, 2'b11, 4'd0, 8'h0E, 8'h22);
      model.mem[4] = e_end();
      run_list(0, 8, "illegal type");
      mlog::check(vif.gseq_own == 0 && vif.gseq_req == 0, "channels kept after an illegal type");

      model.mem[10] = e_cmd(OP_MRR, 2'b01, 4'd0, 8'd6, 8'd0);
      model.mem[11] = e_cmd(OP_RD, 2'b11, 4'd0, 8'h0E, 8'h22);
      model.mem[12] = e_cmd(OP_MRW1, 2'b11, 4'd0, 8'h0E, 8'h22);
      model.mem[13] = e_end();
      run_list(10, 4, "illegal opcode");

      // a good list still runs afterwards
      model.mem[20] = e_reset_pin(1);
      model.mem[21] = e_cmd(OP_MRR, 2'b10, 4'd0, 8'd7, 8'd0);
      model.mem[22] = e_end();
      run_list(20, 3, "list after errors");
    endtask

    // A PHY that never completes ends the list with code 3 and keeps the channels.
    task test_timeout();
      bit ok;
      set_cfg(12'h0B4, 60);
      model.mem[0] = e_cmd(OP_MRW1, 2'b11, 4'd0, 8'h0D, 8'h11);
      model.mem[1] = e_phy_init(2'd2);
      model.mem[2] = e_end();
      foreach (model.mem[i]) vif.list_mem[i] = model.mem[i];
      set_list(12'h0A0, 0, 3);
      ch[0].phy_stuck = $urandom_range(0, 1);
      ch[1].phy_stuck = !ch[0].phy_stuck || $urandom_range(0, 1);
      pulse_init();
      repeat (400) @(negedge vif.clk);
      mlog::check(vif.list_err_code == 4'd3, $sformatf(
                  "ERR_CODE %0d after a PHY timeout", vif.list_err_code));
      mlog::check(vif.list_pc == 6'd1, "LIST_STATUS.PC after a PHY timeout");
      mlog::check(timeout_events == 1, "PHY_TIMEOUT event");
      mlog::check(list_err_events == 1, "LIST_ERR event");
      mlog::check(vif.ch_blocked, "CH_BLOCKED after a PHY timeout");
      mlog::check(vif.gseq_own == 2'b11, "channels released after a PHY timeout");
      mlog::check(vif.dfi_init_start == 2'b00, "init_start left up after a PHY timeout");
      mlog::check(vif.ch_init_done == 2'b00, "channels initialized after a PHY timeout");
    endtask

    // ZQ, MR4 and oscillator readouts, drift and retraining. MR4 is read once as the channel
    // starts at the END of the init list and then every MAINT_MR4 cycles from that END.
    task test_periodic();
      cmd_t seen[$];
      int zq_start[2];
      int zq_latch[2];
      int osc_runs[2];
      longint mr4_stop[2];
      bit ok;

      model.mem[0]  = e_reset_pin(1);

      model.mem[1]  = e_cmd(OP_MRW1, 2'b11, 4'd0, 8'h0D, 8'h11);

      model.mem[2]  = e_end();
      model.mem[40] = e_train();
      model.mem[41] = e_end();
      set_list(12'h0B0, 40, 2);
      vif.tim[320+:16] = 16'd40;
      vif.tim[336+:16] = 16'd30;
      set_cfg(12'h090, 700);
      set_cfg(12'h094, 450);
      set_cfg(12'h098, 1100);
      set_cfg(12'h09C, {15'd0, 1'b1, 16'd100});
      ch[0].osc_count = 16'h1234;
      ch[1].osc_count = 16'h0800;
      for (int c = 0; c < 2; c++) begin
        ch[c].mr4_code.delete();
        mr4_seen[c].delete();
      end
      run_list(0, 3, "init before maintenance");

      // first readout sets the baseline, the next ones drift on channel 1 only
      repeat (1600) @(negedge vif.clk);
      ch[0].osc_count = 16'h1234 + 16'd60;
      ch[1].osc_count = 16'h0800 + 16'd300;
      repeat (4000) @(negedge vif.clk);
      set_cfg(12'h090, 0);
      set_cfg(12'h094, 0);
      for (int c = 0; c < 2; c++) mr4_stop[c] = ch[c].cycle;
      set_cfg(12'h098, 0);
      repeat (1500) @(negedge vif.clk);

      for (int c = 0; c < 2; c++) begin
        longint start_cycle;
        longint first_mr4 = -1;
        int mr4_reads = 0;
        int mr4_expected = 1 + int'((mr4_stop[c] - list_end_cycle[c]) / 450);
        foreach (ch[c].log[i]) begin
          cmd_t cmd = ch[c].log[i];
          if (!cmd.periodic) continue;
          if (cmd.op == OP_MPC && cmd.arg[7:0] == MPC_ZQ_START) begin
            zq_start[c]++;
            start_cycle = cmd.cycle;
          end
          if (cmd.op == OP_MPC && cmd.arg[7:0] == MPC_ZQ_LATCH) begin
            zq_latch[c]++;
            mlog::check(cmd.cycle - start_cycle >= 20, $sformatf(
                        "ch%0d ZQ latch %0d cycles after start", c, cmd.cycle - start_cycle));
          end
          if (cmd.op == OP_MPC && cmd.arg[7:0] == MPC_OSC_START) osc_runs[c]++;
          if (cmd.op == OP_MRR && cmd.arg[15:8] == 8'd4) begin
            if (first_mr4 < 0) first_mr4 = cmd.cycle;
            mr4_reads++;
          end
        end
        mlog::check(zq_start[c] >= 2 && zq_start[c] == zq_latch[c], $sformatf(
                    "ch%0d ZQ starts %0d latches %0d", c, zq_start[c], zq_latch[c]));
        mlog::check(osc_runs[c] >= 2, $sformatf("ch%0d %0d oscillator runs", c, osc_runs[c]));

        // The grant and the ready of the stub take a few cycles each.
        mlog::check(first_mr4 >= list_end_cycle[c] && first_mr4 <= list_end_cycle[c] + 60,
                    $sformatf("ch%0d first MR4 read at cycle %0d, END at cycle %0d", c,
                              first_mr4, list_end_cycle[c]));
        mlog::check(mr4_reads == mr4_expected && mr4_seen[c].size() == mr4_reads, $sformatf(
                    "ch%0d MR4 reads %0d, expected %0d over %0d cycles, codes %0d", c, mr4_reads,
                    mr4_expected, mr4_stop[c] - list_end_cycle[c], mr4_seen[c].size()));
        mlog::check(ch[c].mr4_code.size() == mr4_reads, $sformatf(
                    "ch%0d %0d MR4 codes returned for %0d reads", c, ch[c].mr4_code.size(),
                    mr4_reads));
        foreach (mr4_seen[c][i]) begin
          if (i < ch[c].mr4_code.size()) begin
            mlog::check(mr4_seen[c][i] == ch[c].mr4_code[i], $sformatf("ch%0d MR4 code %0d", c, i));
          end
        end
        mlog::check(ch[c].trainings >= 1, $sformatf("ch%0d no retraining after drift", c));
      end
      mlog::check(drift_events[0] == 0, "drift flagged on channel 0 within the threshold");
      mlog::check(drift_events[1] >= 1, "no drift flagged on channel 1");
      mlog::check(retrain_events >= 1, "no RETRAIN_DONE");
      wait_idle(5000, ok);
      mlog::check(ok, "sequencer not idle at the end");
    endtask

    // Expected switch commands of one channel: PREAB and SRE unless it is in self-refresh
    // already, the target's MR list, then SRX.
    task expect_switch(int c, bit awake, int start, int len, ref cmd_t out[$]);
      cmd_t list_cmds[2][$];
      cmd_t cmd;
      int   last_pc;
      int   err_code;
      bit   ended;
      out.delete();
      cmd.periodic = 0;
      cmd.bank     = 0;
      cmd.arg      = 0;
      if (awake) begin
        cmd.op = OP_PREAB;
        out.push_back(cmd);
        cmd.op = OP_SRE;
        out.push_back(cmd);
      end
      model.expect_list(start, len, list_cmds, last_pc, err_code, ended);
      foreach (list_cmds[c][i]) out.push_back(list_cmds[c][i]);
      cmd.op = OP_SRX;
      out.push_back(cmd);
    endtask

    task pulse_freq(bit [1:0] target, bit with_init);
      @(negedge vif.clk);
      vif.freq_req    = 1;
      vif.freq_target = target;
      vif.init_start  = with_init;
      @(negedge vif.clk);
      vif.freq_req   = 0;
      vif.init_start = 0;
    endtask

    task check_switch(bit [1:0] target, bit [1:0] awake, int start, int len, int loads_before,
                      string what);
      cmd_t expected[$];
      cmd_t seen[$];
      for (int c = 0; c < 2; c++) begin
        expect_switch(c, awake[c], start, len, expected);
        ch[c].take_global(seen);
        mlog::check(seen.size() == expected.size(), $sformatf(
                    "%s: ch%0d %0d commands, model %0d", what, c, seen.size(), expected.size()));
        foreach (expected[i]) begin
          if (i < seen.size()) begin
            mlog::check(
                seen[i].op == expected[i].op && seen[i].arg == expected[i].arg, $sformatf(
                "%s: ch%0d command %0d op %0d, model %0d", what, c, i, seen[i].op, expected[i].op));
          end
        end
        mlog::check(ch[c].init_freq.size() > 0 && ch[c].init_freq[$] == target, $sformatf(
                    "%s: ch%0d PHY handshake frequency", what, c));
        if (fc_load_cycle.size() > loads_before && seen.size() > 0 && ch[c].init_stamp.size() > 0) begin
          mlog::check(fc_load_cycle[$] > ch[c].init_stamp[$] && fc_load_cycle[$] <= seen[$].stamp,
                      $sformatf("%s: ch%0d timing load not between the handshake and SRX", what, c
                      ));
        end
      end
      mlog::check(fc_load_cycle.size() == loads_before + 1, {what, ": timing loads"});
      if (fc_load_bank.size() > 0) begin
        mlog::check(fc_load_bank[$] == target, {what, ": loaded bank"});
      end
      mlog::check(vif.cur_setpoint == target, {what, ": CUR_SETPOINT"});
      mlog::check(vif.gseq_own == 0 && vif.gseq_req == 0, {what, ": channels kept"});
    endtask

    task wait_switch(int limit, output bit ok);
      ok = 0;
      repeat (3) @(negedge vif.clk);
      for (int i = 0; i < limit; i++) begin
        @(negedge vif.clk);
        if (!vif.freq_busy && !vif.fc_active && !vif.list_busy && vif.gseq_own == 0) begin
          ok = 1;
          return;
        end
      end
    endtask

    // switches to random set points from random power states
    task test_freq();
      bit ok;
      model.mem[0]  = e_reset_pin(1);
      model.mem[1]  = e_cmd(OP_MRW1, 2'b11, 4'd0, 8'h0D, 8'h11);
      model.mem[2]  = e_end();
      model.mem[8]  = e_cmd(OP_MRW1, 2'b11, 4'd0, 8'h01, 8'h30);
      model.mem[9]  = e_cmd(OP_MRW1, 2'b11, 4'd0, 8'h02, 8'h31);
      model.mem[10] = e_wait(6);
      model.mem[11] = e_cmd(OP_MRR, 2'b10, 4'd0, 8'h08, 8'h00);
      model.mem[12] = e_end();
      model.mem[20] = e_cmd(OP_MRW1, 2'b01, 4'd0, 8'h01, 8'h20);
      model.mem[21] = e_end();
      set_list(12'h0A4, 20, 2);
      set_list(12'h0A8, 8, 6);
      set_list(12'h0AC, 30, 0);
      run_list(0, 3, "init before switches");

      for (int round = 0; round < 8; round++) begin
        bit [1:0] target = 2'($urandom_range(0, 2));
        bit [1:0] awake = 2'($urandom);
        int loads_before = fc_load_cycle.size();
        int done_before = freq_done_events;
        int start = (target == 0) ? 20 : (target == 1) ? 8 : 30;
        int len = (target == 0) ? 2 : (target == 1) ? 6 : 0;
        string what = $sformatf("switch %0d to %0d", round, target);
        for (int c = 0; c < 2; c++) begin
          ch[c].log.delete();
          vif.ch_pwr_state[c*4+:4] = awake[c] ? 4'd0 : 4'(2 + $urandom_range(0, 1));
        end
        pulse_freq(target, 0);
        wait_switch(20000, ok);
        mlog::check(ok, {what, ": did not finish"});
        repeat (30) @(negedge vif.clk);
        check_switch(target, awake, start, len, loads_before, what);
        mlog::check(freq_done_events == done_before + 1, {what, ": FREQ_DONE"});
      end

      // INIT_START and FREQ_REQ in one cycle: both run, one after the other
      for (int c = 0; c < 2; c++) ch[c].log.delete();
      vif.ch_pwr_state = 0;
      set_list(12'h0A0, 0, 3);
      begin
        int done_before = freq_done_events;
        int list_before = list_done_events;
        pulse_freq(2'd1, 1);
        ok = 0;
        for (int i = 0; i < 40000 && !ok; i++) begin
          @(negedge vif.clk);
          ok = (freq_done_events > done_before) && (list_done_events > list_before);
        end
        mlog::check(ok, "switch with INIT_START did not finish");
        mlog::check(freq_done_events == done_before + 1, "switch with INIT_START: FREQ_DONE");
        mlog::check(list_done_events == list_before + 1, "switch with INIT_START: LIST_DONE");
      end

      // FREQ_REQ while a list runs is refused, and the list still ends
      model.mem[40] = e_wait(300);
      model.mem[41] = e_cmd(OP_MRW1, 2'b11, 4'd0, 8'h05, 8'h05);
      model.mem[42] = e_reset_pin(1);
      model.mem[43] = e_end();
      foreach (model.mem[i]) vif.list_mem[i] = model.mem[i];
      set_list(12'h0A0, 40, 4);
      begin
        int done_before = freq_done_events;
        int err_before = freq_err_events;
        int list_before = list_done_events;
        bit [1:0] setpoint = vif.cur_setpoint;
        pulse_init();
        repeat ($urandom_range(5, 100)) @(negedge vif.clk);
        pulse_freq(2'd2, 0);
        repeat (2) @(negedge vif.clk);
        mlog::check(freq_err_events == err_before + 1, "no FREQ_ERR for a request during a list");
        mlog::check(!vif.freq_busy, "FREQ_BUSY after a refused request");
        ok = 0;
        for (int i = 0; i < 40000 && !ok; i++) begin
          @(negedge vif.clk);
          ok = list_done_events > list_before;
        end
        mlog::check(ok, "list with a refused switch did not finish");
        repeat (200) @(negedge vif.clk);
        mlog::check(freq_done_events == done_before, "refused switch ran after the list");
        mlog::check(vif.cur_setpoint == setpoint, "CUR_SETPOINT changed by a refused switch");
      end
    endtask

    // Requests that the switch must refuse: before init, target 3, during a switch
    task test_freq_refuse();
      bit ok;
      bit [1:0] first;
      model.mem[0]  = e_reset_pin(1);
      model.mem[1]  = e_cmd(OP_MRW1, 2'b11, 4'd0, 8'h0D, 8'h11);
      model.mem[2]  = e_end();
      model.mem[8]  = e_cmd(OP_MRW1, 2'b11, 4'd0, 8'h01, 8'h30);
      model.mem[9]  = e_wait(200);
      model.mem[10] = e_end();
      set_list(12'h0A4, 8, 3);
      set_list(12'h0A8, 8, 3);
      set_list(12'h0AC, 8, 3);

      pulse_freq(2'd1, 0);
      repeat (20) @(negedge vif.clk);
      mlog::check(freq_err_events == 1, "no FREQ_ERR before init");
      mlog::check(vif.gseq_req == 2'b00 && !vif.freq_busy, "switch started before init");

      run_list(0, 3, "init before refusals");
      pulse_freq(2'd3, 0);
      repeat (20) @(negedge vif.clk);
      mlog::check(freq_err_events == 2, "no FREQ_ERR for set point 3");
      mlog::check(vif.gseq_req == 2'b00 && !vif.freq_busy, "switch started for set point 3");
      mlog::check(vif.cur_setpoint == 2'd0, "CUR_SETPOINT changed by set point 3");
      mlog::check(fc_load_cycle.size() == 0, "timing loaded for set point 3");

      first = 2'($urandom_range(1, 2));
      pulse_freq(first, 0);
      repeat ($urandom_range(2, 150)) @(negedge vif.clk);
      pulse_freq(2'd3 - first, 0);
      repeat (2) @(negedge vif.clk);
      mlog::check(freq_err_events == 3, "no FREQ_ERR for a request during a switch");
      wait_switch(20000, ok);
      mlog::check(ok, "switch with a refused second request did not finish");
      repeat (50) @(negedge vif.clk);
      mlog::check(freq_done_events == 1, "FREQ_DONE count after a refused second request");
      mlog::check(fc_load_cycle.size() == 1, "timing loads after a refused second request");
      mlog::check(vif.cur_setpoint == first, "CUR_SETPOINT after a refused second request");
    endtask

    // MRR data that never comes back, from a list and from a periodic MR4 read
    task test_mrr_timeout();
      bit ok;
      int c = $urandom_range(0, 1);
      set_cfg(12'h0B8, 50);
      model.mem[0] = e_reset_pin(1);
      model.mem[1] = e_cmd(OP_MRR, 2'b11, 4'd0, 8'd5, 8'd0);
      model.mem[2] = e_end();
      run_list(0, 3, "init with MRR data");
      mlog::check(mrr_timeout_events == 0, "MRR_TIMEOUT with the data back in time");

      // periodic MR4 read on one channel loses its data
      ch[c].mrr_drop = 1;
      set_cfg(12'h094, 300);
      repeat (900) @(negedge vif.clk);
      set_cfg(12'h094, 0);
      mlog::check(mrr_timeout_events == 1, $sformatf(
                  "%0d MRR_TIMEOUT events after a lost MR4 read", mrr_timeout_events));
      mlog::check(vif.ch_blocked, "CH_BLOCKED after a lost MR4 read");
      mlog::check(vif.ch_run[c] == 1'b0 && vif.ch_run[1-c] == 1'b1, $sformatf(
                  "channels running %b after a lost MR4 read on ch%0d", vif.ch_run, c));
      mlog::check(vif.pseq_req[c] == 1'b0, "periodic request left up on the held channel");

      // a list MRR that loses its data stops the list and keeps both channels
      ch[c].mrr_drop = 0;
      ch[1-c].mrr_drop = 1;
      model.mem[20] = e_cmd(OP_MRW1, 2'b11, 4'd0, 8'h0E, 8'h01);
      model.mem[21] = e_cmd(OP_MRR, 2'b11, 4'd0, 8'd6, 8'd0);
      model.mem[22] = e_cmd(OP_MRW1, 2'b11, 4'd0, 8'h0E, 8'h02);
      model.mem[23] = e_end();
      foreach (model.mem[i]) vif.list_mem[i] = model.mem[i];
      set_list(12'h0B0, 20, 4);
      begin
        int err_before = list_err_events;
        @(negedge vif.clk);
        vif.retrain_req = 1;
        @(negedge vif.clk);
        vif.retrain_req = 0;
        repeat (600) @(negedge vif.clk);
        mlog::check(mrr_timeout_events == 2, "no MRR_TIMEOUT for a list MRR");
        mlog::check(vif.list_err_code == 4'd5, $sformatf(
                    "ERR_CODE %0d after a list MRR timeout", vif.list_err_code));
        mlog::check(vif.list_pc == 6'd21, "LIST_STATUS.PC after a list MRR timeout");
        mlog::check(list_err_events == err_before, "LIST_ERR after a list MRR timeout");
        mlog::check(retrain_events == 0, "RETRAIN_DONE after a list MRR timeout");
        mlog::check(vif.gseq_own == 2'b11, "channels released after a list MRR timeout");
        mlog::check(timeout_events == 0, "PHY_TIMEOUT after an MRR timeout");
      end
    endtask

    // Completed oscillator readouts of channel c so far: its periodic MRRs of MR36
    function int osc_readouts(int c);
      int n = 0;
      foreach (ch[c].log[i]) begin
        if (ch[c].log[i].periodic && ch[c].log[i].op == OP_MRR && ch[c].log[i].arg[15:8] == 8'd36)
          n++;
      end
      return n;
    endfunction

    // Waits until both channels have read out n more times and the data is back.
    task wait_readouts(int n, string what);
      int target[2];
      int waited = 0;
      for (int c = 0; c < 2; c++) target[c] = osc_readouts(c) + n;
      while ((osc_readouts(0) < target[0] || osc_readouts(1) < target[1]) && waited < 20000) begin
        @(negedge vif.clk);
        waited++;
      end
      mlog::check(waited < 20000, {what, ": oscillator readouts did not come"});
      repeat (40) @(negedge vif.clk);
    endtask

    // The drift baseline is the first readout after training, and periodic readouts never move
    // it. Channel 1 drifts in steps below the threshold, channel 0 stays put.
    task test_osc_baseline();
      int drift_before[2];
      int retrain_before;
      longint start_cycle;
      longint train_cycle;
      bit ok;

      model.mem[0]  = e_reset_pin(1);
      model.mem[1]  = e_end();
      model.mem[40] = e_train();
      model.mem[41] = e_end();
      set_list(12'h0B0, 40, 2);
      vif.tim[336+:16] = 16'd400;
      set_cfg(12'h09C, {15'd0, 1'b0, 16'd100});
      for (int c = 0; c < 2; c++) ch[c].osc_count = 16'h1000;
      run_list(0, 2, "init before oscillator readouts");
      for (int c = 0; c < 2; c++) ch[c].log.delete();
      set_cfg(12'h098, 900);

      // baseline, then +60 and +120 on channel 1: only the second step passes the threshold
      wait_readouts(1, "baseline");
      ch[1].osc_count = 16'h1000 + 16'd60;
      wait_readouts(1, "first step");
      mlog::check(drift_events[1] == 0, "drift flagged 60 counts from the baseline");
      ch[1].osc_count = 16'h1000 + 16'd120;
      wait_readouts(1, "second step");
      mlog::check(drift_events[1] == 1, $sformatf(
                  "%0d drift events 120 counts from the baseline, 60 from the last readout",
                  drift_events[1]));
      wait_readouts(1, "steady");
      mlog::check(drift_events[1] == 2, "a periodic readout moved the baseline");
      mlog::check(drift_events[0] == 0, "drift flagged on channel 0");

      // Retraining while a run is under way: that run is dropped, and the next one is the new
      // baseline. Its count is far from both the old baseline and the interrupted run.
      drift_before = drift_events;
      retrain_before = retrain_events;
      start_cycle = -1;
      foreach (ch[1].log[i]) begin
        if (ch[1].log[i].periodic && ch[1].log[i].op == OP_MPC &&
            ch[1].log[i].arg[7:0] == MPC_OSC_START)
          osc_start_seen = ch[1].log[i].cycle;
      end
      while (start_cycle < 0) begin
        @(negedge vif.clk);
        foreach (ch[1].log[i]) begin
          if (ch[1].log[i].periodic && ch[1].log[i].op == OP_MPC &&
              ch[1].log[i].arg[7:0] == MPC_OSC_START && ch[1].log[i].cycle > osc_start_seen)
            start_cycle = ch[1].log[i].cycle;
        end
      end
      osc_start_seen = start_cycle;
      for (int c = 0; c < 2; c++) ch[c].osc_count = 16'h2000;
      @(negedge vif.clk);
      vif.retrain_req = 1;
      @(negedge vif.clk);
      vif.retrain_req = 0;
      while (retrain_events == retrain_before) @(negedge vif.clk);
      train_cycle = ch[1].cycle;
      wait_readouts(1, "interrupted run");
      mlog::check(ch[1].trainings >= 1, "no training in the retraining list");
      for (int c = 0; c < 2; c++) ch[c].osc_count = 16'h1000;
      wait_readouts(1, "new baseline");
      for (int c = 0; c < 2; c++) ch[c].osc_count = 16'h1000 + 16'd60;
      wait_readouts(2, "after the new baseline");
      for (int c = 0; c < 2; c++) begin
        mlog::check(drift_events[c] == drift_before[c], $sformatf(
                    "ch%0d %0d drift events after retraining", c, drift_events[c] - drift_before[c]));
      end
      mlog::check(start_cycle < train_cycle, "the retraining did not interrupt a run");
      set_cfg(12'h098, 0);
      wait_idle(5000, ok);
      mlog::check(ok, "sequencer not idle at the end");
    endtask

    // A reset pulse inside a retraining list holds the channels until that list has ended.
    task test_reset_pulse();
      bit held_mid = 1;
      bit ok;
      model.mem[0]  = e_reset_pin(1);
      model.mem[1]  = e_end();
      run_list(0, 2, "init before the pulse");
      model.mem[10] = e_reset_pin(0);
      model.mem[11] = e_wait(20);
      model.mem[12] = e_reset_pin(1);
      model.mem[13] = e_wait(200);
      model.mem[14] = e_end();
      set_list(12'h0B0, 10, 5);
      foreach (model.mem[i]) vif.list_mem[i] = model.mem[i];
      @(negedge vif.clk);
      vif.retrain_req = 1;
      @(negedge vif.clk);
      vif.retrain_req = 0;
      while (vif.dfi_reset_n != 2'b00) @(negedge vif.clk);
      while (vif.dfi_reset_n != 2'b11) @(negedge vif.clk);
      while (vif.list_busy) begin
        if (vif.ch_run != 2'b00) held_mid = 0;
        @(negedge vif.clk);
      end
      mlog::check(held_mid, "channels run between the rise of the pin and the END of its list");
      wait_idle(5000, ok);
      mlog::check(ok && vif.ch_run == 2'b11, "channels not running after the list");
    endtask

    // A list that leaves dfi_reset_n low holds the channels until a clean list
    task test_reset_hold();
      model.mem[0] = e_reset_pin(1);
      model.mem[1] = e_cmd(OP_MRW1, 2'b11, 4'd0, 8'h0D, 8'h11);
      model.mem[2] = e_reset_pin(0);
      model.mem[3] = e_end();
      run_list(0, 4, "init ending with the pin low");
      mlog::check(vif.list_err_code == 4'd4, "ERR_CODE for a list ending with the pin low");
      mlog::check(vif.dfi_reset_n == 2'b00, "dfi_reset_n raised after the list");

      // no periodic work reaches a held channel
      set_cfg(12'h090, 100);
      repeat (400) @(negedge vif.clk);
      mlog::check(vif.pseq_req == 2'b00, "periodic request to a channel held by the pin");
      set_cfg(12'h090, 0);

      model.mem[10] = e_wait(5);
      model.mem[11] = e_end();
      set_list(12'h0B0, 10, 2);
      foreach (model.mem[i]) vif.list_mem[i] = model.mem[i];
      @(negedge vif.clk);
      vif.retrain_req = 1;
      @(negedge vif.clk);
      vif.retrain_req = 0;
      repeat (200) @(negedge vif.clk);
      mlog::check(vif.ch_run == 2'b00, "channels released by a list that left the pin low");

      model.mem[20] = e_reset_pin(1);
      model.mem[21] = e_end();
      run_list(20, 2, "init raising the pin again");
      mlog::check(vif.ch_run == 2'b11, "channels still held after a clean list");
    endtask

    // No list starts after reset without INIT_START
    task test_reset_idle();
      repeat (300) @(negedge vif.clk);
      mlog::check(vif.gseq_req == 2'b00 && !vif.list_busy, "list started without INIT_START");
      mlog::check(tim_loads == 0, "timing loaded without INIT_START");
      mlog::check(list_done_events == 0 && list_err_events == 0, "list event without INIT_START");
      model.mem[0] = e_reset_pin(1);
      model.mem[1] = e_end();
      run_list(0, 2, "first list after reset");
    endtask

    // Every MR4 read gives exactly one ch_mr4_valid pulse
    task test_mr4_pulse();
      cmd_t seen[$];
      model.mem[0] = e_reset_pin(1);
      model.mem[1] = e_end();
      run_list(0, 2, "init before MR4 reads");
      for (int c = 0; c < 2; c++) ch[c].log.delete();
      set_cfg(12'h094, 200);
      repeat (1500) @(negedge vif.clk);
      set_cfg(12'h094, 0);
      repeat (100) @(negedge vif.clk);
      for (int c = 0; c < 2; c++) begin
        int reads = 0;
        foreach (ch[c].log[i]) if (ch[c].log[i].periodic && ch[c].log[i].op == OP_MRR) reads++;
        mlog::check(reads >= 4, $sformatf("ch%0d only %0d MR4 reads", c, reads));
        mlog::check(mr4_valid_cycles[c] == reads, $sformatf(
                    "ch%0d ch_mr4_valid high %0d cycles for %0d MR4 reads", c,
                    mr4_valid_cycles[c], reads));
      end
    endtask

    // Periodic MR4 reads of channel c from cycle `from` on, and the cycle of the first one
    function int mr4_reads_since(int c, longint from, output longint first);
      int reads = 0;
      first = -1;
      foreach (ch[c].log[i]) begin
        cmd_t cmd = ch[c].log[i];
        if (cmd.periodic && cmd.op == OP_MRR && cmd.arg[15:8] == 8'd4 && cmd.cycle >= from) begin
          if (first < 0) first = cmd.cycle;
          reads++;
        end
      end
      return reads;
    endfunction

    task run_retrain(string what);
      int done_before = retrain_events;
      @(negedge vif.clk);
      vif.retrain_req = 1;
      @(negedge vif.clk);
      vif.retrain_req = 0;
      for (int i = 0; i < 5000 && retrain_events == done_before; i++) @(negedge vif.clk);
      mlog::check(retrain_events == done_before + 1, {what, ": no RETRAIN_DONE"});
    endtask

    // A channel that starts running at an END reads MR4 right away, since refresh restarts
    // there from zero: after the init list, and after a retraining list with a reset pulse.
    // A retraining list without a pulse, or MAINT_MR4 at 0, gives no read.
    task test_mr4_first();
      longint first;
      int reads;
      model.mem[0]  = e_reset_pin(1);
      model.mem[1]  = e_end();
      model.mem[10] = e_reset_pin(0);
      model.mem[11] = e_wait(20);
      model.mem[12] = e_reset_pin(1);
      model.mem[13] = e_wait(50);
      model.mem[14] = e_end();
      model.mem[20] = e_wait(30);
      model.mem[21] = e_end();
      set_cfg(12'h094, 0);
      run_list(0, 2, "init with MAINT_MR4 at 0");
      repeat (500) @(negedge vif.clk);
      for (int c = 0; c < 2; c++) begin
        reads = mr4_reads_since(c, 0, first);
        mlog::check(reads == 0, $sformatf("ch%0d %0d MR4 reads with MAINT_MR4 at 0", c, reads));
      end

      set_cfg(12'h094, 4000);
      run_list(0, 2, "init with MAINT_MR4 at 4000");
      repeat (500) @(negedge vif.clk);
      for (int c = 0; c < 2; c++) begin
        reads = mr4_reads_since(c, list_end_cycle[c], first);
        mlog::check(reads == 1 && first <= list_end_cycle[c] + 60, $sformatf(
                    "ch%0d %0d MR4 reads after the init list, first at cycle %0d, END at %0d", c,
                    reads, first, list_end_cycle[c]));
        mlog::check(mr4_seen[c].size() == ch[c].mr4_code.size() && mr4_seen[c].size() != 0 &&
                    mr4_seen[c][$] == ch[c].mr4_code[$], $sformatf(
                    "ch%0d code of the first MR4 read not taken", c));
      end

      set_list(12'h0B0, 20, 2);
      run_retrain("retraining without a pulse");
      repeat (500) @(negedge vif.clk);
      for (int c = 0; c < 2; c++) begin
        reads = mr4_reads_since(c, retrain_end_cycle[c] - 100, first);
        mlog::check(reads == 0, $sformatf(
                    "ch%0d %0d MR4 reads after a retraining list without a pulse", c, reads));
      end

      set_list(12'h0B0, 10, 5);
      run_retrain("retraining with a pulse");
      repeat (500) @(negedge vif.clk);
      for (int c = 0; c < 2; c++) begin
        reads = mr4_reads_since(c, retrain_end_cycle[c], first);
        mlog::check(reads == 1 && first <= retrain_end_cycle[c] + 60, $sformatf(
                    "ch%0d %0d MR4 reads after the pulse, first at cycle %0d, END at %0d", c,
                    reads, first, retrain_end_cycle[c]));
      end
      set_cfg(12'h094, 0);
    endtask

    // The device takes a new refresh rate at any MRR of MR4, so list reads of MR4 reach the
    // refresh engine as periodic ones do. Reads of other registers do not.
    task test_list_mr4();
      bit ok;
      int expected[2] = '{1, 2};
      model.mem[0] = e_reset_pin(1);
      model.mem[1] = e_cmd(OP_MRR, 2'b11, 4'd0, 8'd4, 8'd0);
      model.mem[2] = e_cmd(OP_MRR, 2'b01, 4'd0, 8'd5, 8'd0);
      model.mem[3] = e_cmd(OP_MRR, 2'b10, 4'd0, 8'd4, 8'd0);
      model.mem[4] = e_cmd(OP_MRR, 2'b11, 4'd0, 8'd36, 8'd0);
      model.mem[5] = e_end();
      foreach (model.mem[i]) vif.list_mem[i] = model.mem[i];
      set_list(12'h0A0, 0, 6);
      for (int c = 0; c < 2; c++) begin
        ch[c].mr4_code.delete();
        mr4_seen[c].delete();
      end
      pulse_init();
      repeat (3) @(negedge vif.clk);
      wait_idle(20000, ok);
      mlog::check(ok, "list with MR4 reads did not finish");
      repeat (40) @(negedge vif.clk);
      for (int c = 0; c < 2; c++) begin
        mlog::check(ch[c].mr4_code.size() == expected[c], $sformatf(
                    "ch%0d %0d MR4 reads sent, list has %0d", c, ch[c].mr4_code.size(), expected[c]));
        mlog::check(mr4_seen[c].size() == expected[c], $sformatf(
                    "ch%0d %0d MR4 codes to refresh, list has %0d", c, mr4_seen[c].size(),
                    expected[c]));
        foreach (mr4_seen[c][i]) begin
          if (i < ch[c].mr4_code.size()) begin
            mlog::check(mr4_seen[c][i] == ch[c].mr4_code[i], $sformatf(
                        "ch%0d list MR4 code %0d is %0d, device read %0d", c, i, mr4_seen[c][i],
                        ch[c].mr4_code[i]));
          end
        end
      end
    endtask

    // A PHY that never completes the frequency handshake leaves the channels blocked.
    task test_freq_timeout();
      cmd_t seen[$];
      bit   ok;
      model.mem[0] = e_reset_pin(1);
      model.mem[1] = e_cmd(OP_MRW1, 2'b11, 4'd0, 8'h0D, 8'h11);
      model.mem[2] = e_end();
      model.mem[8] = e_cmd(OP_MRW1, 2'b11, 4'd0, 8'h01, 8'h30);
      model.mem[9] = e_end();
      set_list(12'h0A8, 8, 2);
      run_list(0, 3, "init before the switch");
      set_cfg(12'h0B4, 80);
      for (int c = 0; c < 2; c++) ch[c].log.delete();
      ch[$urandom_range(0, 1)].phy_stuck = 1;
      pulse_freq(2'd1, 0);
      repeat (600) @(negedge vif.clk);
      mlog::check(vif.fc_blocked, "CH_BLOCKED after a switch timeout");
      mlog::check(timeout_events == 1, "PHY_TIMEOUT event of the switch");
      mlog::check(freq_done_events == 0, "FREQ_DONE after a switch timeout");
      mlog::check(vif.gseq_own == 2'b11, "channels released after a switch timeout");
      mlog::check(vif.cur_setpoint == 2'd0, "CUR_SETPOINT changed by a failed switch");
      mlog::check(fc_load_cycle.size() == 0, "timing loaded by a failed switch");
      for (int c = 0; c < 2; c++) begin
        ch[c].take_global(seen);
        foreach (seen[i]) mlog::check(seen[i].op != OP_SRX, "SRX after a switch timeout");
        mlog::check(seen.size() > 0 && seen[$].op == OP_MRW1, "switch stopped before its MR list");
      end
      // nothing else takes the channels afterwards
      pulse_init();
      repeat (200) @(negedge vif.clk);
      mlog::check(!(|vif.maint_own), "list engine took blocked channels");
    endtask

    // A retraining whose ctrlupd never completes puts both devices in self-refresh and keeps
    // the channels.
    task test_retrain_timeout();
      cmd_t seen[$];
      model.mem[0]  = e_reset_pin(1);
      model.mem[1]  = e_cmd(OP_MRW1, 2'b11, 4'd0, 8'h0D, 8'h11);
      model.mem[2]  = e_end();
      model.mem[30] = e_cmd(OP_MRW1, 2'b11, 4'd0, 8'h0E, 8'h01);
      model.mem[31] = e_train();
      model.mem[32] = e_end();
      set_list(12'h0B0, 30, 3);
      run_list(0, 3, "init before retraining");
      set_cfg(12'h0B4, 100);
      for (int c = 0; c < 2; c++) ch[c].log.delete();
      ch[$urandom_range(0, 1)].upd_stuck = 1;
      @(negedge vif.clk);
      vif.retrain_req = 1;
      @(negedge vif.clk);
      vif.retrain_req = 0;
      repeat (800) @(negedge vif.clk);
      mlog::check(vif.list_err_code == 4'd3, $sformatf(
                  "ERR_CODE %0d after a training timeout", vif.list_err_code));
      mlog::check(vif.list_pc == 6'd31, "LIST_STATUS.PC after a training timeout");
      mlog::check(timeout_events == 1, "PHY_TIMEOUT event of the retraining");
      mlog::check(retrain_events == 0, "RETRAIN_DONE after a timeout");
      mlog::check(vif.ch_blocked, "CH_BLOCKED after a training timeout");
      mlog::check(vif.gseq_own == 2'b11, "channels released after a training timeout");
      mlog::check(vif.dfi_ctrlupd_req == 2'b00, "ctrlupd_req left up after a timeout");
      for (int c = 0; c < 2; c++) begin
        ch[c].take_global(seen);
        mlog::check(seen.size() == 3, $sformatf(
                    "ch%0d %0d commands in the retraining", c, seen.size()));
        if (seen.size() == 3) begin
          mlog::check(seen[0].op == OP_MRW1 && seen[1].op == OP_PREAB && seen[2].op == OP_SRE,
                      $sformatf("ch%0d not put in self-refresh after the timeout", c));
        end
      end
    endtask

    task run();
      vif.cfg          = '0;
      vif.tim          = '0;
      vif.init_start   = 0;
      vif.retrain_req  = 0;
      vif.freq_req     = 0;
      vif.freq_target  = 0;
      vif.ch_pwr_state = 0;
      foreach (vif.list_mem[i]) vif.list_mem[i] = 0;
      foreach (model.mem[i]) model.mem[i] = 0;
      reset();
      fork
        ch[0].run();
        ch[1].run();
        monitor();
      join_none
      case (name)
        "maint_list": test_list();
        "maint_illegal": test_illegal();
        "maint_timeout": test_timeout();
        "maint_periodic": test_periodic();
        "maint_freq": test_freq();
        "maint_freq_timeout": test_freq_timeout();
        "maint_retrain_timeout": test_retrain_timeout();
        "maint_freq_refuse": test_freq_refuse();
        "maint_mrr_timeout": test_mrr_timeout();
        "maint_reset_hold": test_reset_hold();
        "maint_reset_idle": test_reset_idle();
        "maint_mr4_pulse": test_mr4_pulse();
        "maint_list_mr4": test_list_mr4();
        "maint_osc_baseline": test_osc_baseline();
        "maint_reset_pulse": test_reset_pulse();
        "maint_mr4_first": test_mr4_first();
        default: mlog::check(0, {"unknown test ", name});
      endcase
      mlog::finish();
    endtask
  endclass

endpackage
