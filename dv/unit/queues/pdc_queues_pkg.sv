// Stimulus, stand-ins and the ordering reference of the queue testbench
package pdc_queues_pkg;

`include "pdc_regmap.vh"

  // pass and fail bookkeeping
  class q_log;
    static int errors;
    static int checks;

    static function void check(bit ok, string what);
      checks++;
      if (!ok) begin
        errors++;
        if (errors <= 20) $display("[%0t] mismatch: %s", $time, what);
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

  // one granule request of a port
  class gran;
    static int serial;
    int         id;
    bit         write;
    int         port;
    bit [3:0]   bank;
    bit [17:0]  row;
    bit [5:0]   col;
    bit [4:0]   slot;
    bit [1:0]   urg;
    bit [1:0]   urg_eff;
    bit         disp;
    bit [255:0] data;
    bit [31:0]  strb;
    bit [255:0] expected_value;
    longint     presented;
    longint     admitted_at;
    bit         admitted;
    bit         done;

    function new(bit write, int port);
      this.id    = serial++;
      this.write = write;
      this.port  = port;
    endfunction

    function int addr();
      return int'({bank, row, col});
    endfunction

    function string name();
      return $sformatf("%s %0d of port %0d (b%0d r%0d c%0d)", write ? "write" : "read", id, port,
                       bank, row, col);
    endfunction
  endclass

  // Reference contents before any write: a pattern derived from the address.
  function automatic bit [255:0] initial_value(int addr);
    return {8{32'(addr) ^ 32'h5A5A_0000}};
  endfunction

  function automatic bit [255:0] merge(bit [255:0] old, bit [255:0] data, bit [31:0] strb);
    bit [255:0] result = old;
    for (int b = 0; b < 32; b++) begin
      if (strb[b]) result[b*8+:8] = data[b*8+:8];
    end
    return result;
  endfunction

  function automatic bit [255:0] random_data();
    bit [255:0] value;
    for (int w = 0; w < 8; w++) value[w*32+:32] = $urandom;
    return value;
  endfunction

  // Ports, scheduler and write-buffer stand-ins, and the reference, stepped once a cycle
  class queues_test #(
    int RDQ_DEPTH = 48,
    int WRQ_DEPTH = 32
  );
    localparam int ADMIT_AGE = 20;
    localparam int AGE_CAP   = 300;
    localparam int AGE_LEAD  = 260;
    localparam int CRIT_AGE  = 50;
    localparam int WAKE_LAT  = 10;
    localparam int INIT_WAIT = 40;
    localparam int WATCHDOG  = 3000;

    virtual pdc_queues_if #(.RDQ_DEPTH(RDQ_DEPTH), .WRQ_DEPTH(WRQ_DEPTH)) vif;
    int     rdq_crit;
    string  test_name;
    int     row_base;
    int     seed;
    longint cycle;
    longint last_progress;

    // ports
    gran    rd_todo[4][$];
    gran    wr_todo[4][$];
    gran    rd_cur[4];
    gran    wr_cur[4];
    gran    rd_hold[4][$];
    gran    wr_hold[4][$];
    bit     slot_busy[4][32];
    bit [3:0] display_ports;
    int     present_rate;

    // reference
    bit [255:0] image[int];
    bit [255:0] device[int];
    gran    read_by_tag[int];
    gran    write_by_idx[int];
    gran    write_order[int][$];
    int     reads_open;
    int     writes_open;
    int     forwards;
    int     device_reads;

    // write-buffer stand-in
    bit [255:0] wb_data[WRQ_DEPTH];
    bit [31:0]  wb_strb[WRQ_DEPTH];
    bit         wb_busy[WRQ_DEPTH];
    longint     wb_free_at[WRQ_DEPTH];

    // scheduler stand-in
    bit     rd_enable;
    bit     wr_enable;
    int     issue_rate;
    bit     prefer_young;
    bit     bank_open[16];
    bit [17:0] bank_row[16];
    longint bank_event[16];
    longint ref_pre_at[16];
    longint ref_act_at[16];
    bit [17:0] ref_act_row[16];

    // directed issue trigger
    int     trig_kind;
    int     trig_port;
    int     trig_delay;
    int     trig_target;
    gran    trig_gran;
    longint trig_at;

    // misc inputs and the arbitration expectation
    bit [3:0] qos_prev;
    bit       afull_enable;
    bit       exp_valid[2];
    bit [3:0] exp_elig[2];
    int       exp_best[2];

    function new(virtual pdc_queues_if #(.RDQ_DEPTH(RDQ_DEPTH), .WRQ_DEPTH(WRQ_DEPTH)) vif, int rdq_crit);
      this.vif      = vif;
      this.rdq_crit = rdq_crit;
      if (!$value$plusargs("test=%s", test_name)) test_name = "queues_random";
      if (!$value$plusargs("seed=%d", seed)) seed = 1;
      void'($urandom(seed));
      // Row 0 is what the open-row table holds before its first ACT.
      row_base = (test_name == "queues_row_zero") ? 0 : 1;
      for (int i = 0; i < WRQ_DEPTH; i++) wb_free_at[i] = -1;
      for (int b = 0; b < 16; b++) begin
        bank_event[b] = -100;
        ref_pre_at[b] = -100;
        ref_act_at[b] = -200;
      end
      trig_kind    = -1;
      rd_enable    = 1'b1;
      wr_enable    = 1'b1;
      issue_rate   = 70;
      present_rate = 60;
    endfunction

    // configuration vector
    function bit [1279:0] config_vector();
      bit [1279:0] cfg = '0;
      cfg[PDC_CFG_QOS_ADMIT_AGE_AGE_MSB:PDC_CFG_QOS_ADMIT_AGE_AGE_LSB] = ADMIT_AGE;
      cfg[PDC_CFG_SCHED_AGE_CAP_MSB:PDC_CFG_SCHED_AGE_CAP_LSB] = AGE_CAP;
      cfg[PDC_CFG_SCHED_AGE_LEAD_MSB:PDC_CFG_SCHED_AGE_LEAD_LSB] = AGE_LEAD;
      cfg[PDC_CFG_QOS_DISPLAY_CRIT_AGE_MSB:PDC_CFG_QOS_DISPLAY_CRIT_AGE_LSB] = CRIT_AGE;
      cfg[PDC_CFG_QOS_DISPLAY_PORTS_MSB:PDC_CFG_QOS_DISPLAY_PORTS_LSB] = display_ports;
      return cfg;
    endfunction

    // request makers
    function gran make_read(int port, int addr_pick);
      gran g = new(1'b0, port);
      set_addr(g, addr_pick);
      g.urg  = 2'($urandom_range(0, 3));
      g.disp = display_ports[port];
      rd_todo[port].push_back(g);
      return g;
    endfunction

    function gran make_write(int port, int addr_pick, bit full, int urg = -1);
      gran g = new(1'b1, port);
      set_addr(g, addr_pick);
      g.urg  = (urg < 0) ? 2'($urandom_range(0, 3)) : 2'(urg);
      g.data = random_data();
      g.strb = full ? 32'hFFFF_FFFF : $urandom;
      wr_todo[port].push_back(g);
      return g;
    endfunction

    // A few granules on two rows of three banks, so that same-address traffic is common.
    function void set_addr(gran g, int pick);
      bit [3:0] banks[3] = '{4'd0, 4'd1, 4'd5};
      g.bank = banks[pick % 3];
      g.row  = 18'(row_base + (pick / 3) % 2);
      g.col  = 6'(3 + (pick / 6) % 2);
    endfunction

    // one controller cycle
    task step();
      @(negedge vif.clk);
      cycle++;
      observe_admissions();
      check_state();
      drive_misc();
      snapshot_arbitration();
      drive_ports();
      drive_sched();
      drive_wbuf();
      #1;
      observe_forwards();
      apply_issues();
      if (cycle - last_progress > WATCHDOG) begin
        q_log::check(1'b0, $sformatf("no progress for %0d cycles, %0d reads and %0d writes open",
                                     WATCHDOG, reads_open, writes_open));
        last_progress = cycle;
      end
    endtask

    // admissions of this cycle, reads ordered before writes
    function void observe_admissions();
      int wr_ports = 0;
      if (!vif.ch_init_done) begin
        q_log::check(vif.ch_rd_done == 0 && vif.ch_wr_done == 0, "admission before init");
      end
      check_grants(0, vif.ch_rd_done);
      check_grants(1, vif.ch_wr_done);
      for (int p = 0; p < 4; p++) begin
        if (vif.ch_rd_done[p]) begin
          gran g;
          if (rd_hold[p].size() == 0) begin
            q_log::check(1'b0, $sformatf("read of port %0d admitted with nothing waiting", p));
            continue;
          end
          g = rd_hold[p].pop_front();
          g.admitted    = 1'b1;
          g.admitted_at = cycle;
          g.urg_eff  = qos_prev[p] ? 2'd0 : g.urg;
          g.expected_value   = image.exists(g.addr()) ? image[g.addr()] : initial_value(g.addr());
          read_by_tag[p * 32 + int'(g.slot)] = g;
          last_progress = cycle;
          if (trig_kind == 0 && trig_port == p) trig_at = cycle + trig_delay;
        end
      end
      for (int p = 0; p < 4; p++) begin
        if (vif.ch_wr_done[p]) begin
          gran g;
          int idx = int'(vif.adm_wb_idx);
          wr_ports++;
          if (wr_hold[p].size() == 0) begin
            q_log::check(1'b0, $sformatf("write of port %0d admitted with nothing waiting", p));
            continue;
          end
          g = wr_hold[p].pop_front();
          g.admitted    = 1'b1;
          g.admitted_at = cycle;
          g.urg_eff  = qos_prev[p] ? 2'd0 : g.urg;
          image[g.addr()] = merge(image.exists(g.addr()) ? image[g.addr()] : initial_value(g.addr()),
                                  g.data, g.strb);
          q_log::check(vif.adm_wb_we, $sformatf("%s admitted without its data", g.name()));
          q_log::check(vif.adm_wb_data == g.data && vif.adm_wb_strb == g.strb,
                       $sformatf("%s data differs at the write buffer", g.name()));
          q_log::check(!wb_busy[idx], $sformatf("write index %0d reused before it was freed", idx));
          wb_busy[idx]  = 1'b1;
          wb_data[idx]  = vif.adm_wb_data;
          wb_strb[idx]  = vif.adm_wb_strb;
          write_by_idx[idx] = g;
          write_order[g.addr()].push_back(g);
          last_progress = cycle;
          if (trig_kind == 1 && trig_port == p) trig_at = cycle + trig_delay;
        end
      end
      q_log::check(vif.adm_wb_we == (wr_ports == 1), "write buffer write without one admitted write");
    endfunction

    // The grant seen now was picked in the previous cycle. It must be an eligible port of the
    // highest class, and some port must be granted whenever one was eligible.
    function void check_grants(int dir, bit [3:0] done);
      int key_done;
      if (!exp_valid[dir]) return;
      exp_valid[dir] = 1'b0;
      if (exp_elig[dir] == 0) begin
        q_log::check(done == 0, $sformatf("%s granted with no port eligible", dir ? "write" : "read"));
        return;
      end
      q_log::check($onehot(done) && (done & exp_elig[dir]) != 0,
                   $sformatf("%s grant %b, eligible %b", dir ? "write" : "read", done, exp_elig[dir]));
      for (int p = 0; p < 4; p++) begin
        if (done[p]) begin
          key_done = head_key(dir, p, cycle - 1);
          q_log::check(key_done == exp_best[dir],
                       $sformatf("%s grant to port %0d of class %0d, best class %0d",
                                 dir ? "write" : "read", p, key_done, exp_best[dir]));
        end
      end
    endfunction

    function int head_key(int dir, int p, longint at);
      gran g = dir ? wr_hold[p][0] : rd_hold[p][0];
      bit aged = (at - g.presented) >= ADMIT_AGE;
      return (dir ? 0 : 8 * g.disp) + 4 * aged + (qos_prev[p] ? 0 : g.urg);
    endfunction

    function void snapshot_arbitration();
      for (int dir = 0; dir < 2; dir++) begin
        exp_valid[dir] = 1'b1;
        exp_elig[dir]  = '0;
        exp_best[dir]  = -1;
        for (int p = 0; p < 4; p++) begin
          bit ok;
          if (dir == 0) begin
            ok = rd_hold[p].size() > 0 && vif.ch_init_done && !vif.wbf_fwd_afull &&
                 (rd_hold[p][0].disp ? vif.rdq_alloc_vld : vif.rdq_alloc_norm);
          end else begin
            ok = wr_hold[p].size() > 0 && vif.ch_init_done && vif.wrq_alloc_vld;
          end
          if (ok) begin
            int key = head_key(dir, p, cycle);
            exp_elig[dir][p] = 1'b1;
            if (key > exp_best[dir]) exp_best[dir] = key;
          end
        end
      end
    endfunction

    // queue state against the reference
    function void check_state();
      int thr_prom = AGE_CAP - AGE_LEAD;
      int thr_crit = CRIT_AGE - WAKE_LAT;
      for (int e = 0; e < RDQ_DEPTH; e++) begin
        if (vif.rdq_vld[e]) begin
          int  tag = int'(vif.rdq_tag[e*7+:7]);
          gran g;
          longint age;
          if (!read_by_tag.exists(tag)) begin
            q_log::check(1'b0, $sformatf("read entry %0d holds unknown tag %0h", e, tag));
            continue;
          end
          g   = read_by_tag[tag];
          age = cycle - g.presented;
          q_log::check(!g.done, $sformatf("%s still queued after completion", g.name()));
          q_log::check(vif.rdq_bank[e*4+:4] == g.bank && vif.rdq_row[e*18+:18] == g.row &&
                       vif.rdq_col[e*6+:6] == g.col, $sformatf("%s address differs in entry %0d", g.name(), e));
          q_log::check(vif.rdq_urg[e*2+:2] == g.urg_eff, $sformatf("%s urgency differs", g.name()));
          q_log::check(vif.rdq_prom[e] == (age >= thr_prom),
                       $sformatf("%s promotion %0b at age %0d", g.name(), vif.rdq_prom[e], age));
          q_log::check(vif.rdq_crit[e] == (g.disp && age >= thr_crit),
                       $sformatf("%s critical %0b at age %0d", g.name(), vif.rdq_crit[e], age));
          check_hit(vif.rdq_hit[e], g);
        end
      end
      for (int i = 0; i < WRQ_DEPTH; i++) begin
        if (vif.wrq_vld[i]) begin
          gran g;
          longint age;
          if (!write_by_idx.exists(i)) begin
            q_log::check(1'b0, $sformatf("write entry %0d valid without an admitted write", i));
            continue;
          end
          g   = write_by_idx[i];
          age = cycle - g.presented;
          q_log::check(vif.wrq_bank[i*4+:4] == g.bank && vif.wrq_row[i*18+:18] == g.row &&
                       vif.wrq_col[i*6+:6] == g.col, $sformatf("%s address differs in entry %0d", g.name(), i));
          q_log::check(vif.wrq_full[i] == (g.strb == 32'hFFFF_FFFF), $sformatf("%s full flag", g.name()));
          q_log::check(vif.wrq_urg[i*2+:2] == g.urg_eff, $sformatf("%s urgency differs", g.name()));
          q_log::check(vif.wrq_prom[i] == (age >= thr_prom),
                       $sformatf("%s promotion %0b at age %0d", g.name(), vif.wrq_prom[i], age));
          check_hit(vif.wrq_hit[i], g);
        end
      end
      q_log::check(int'(vif.rdq_count) == $countones(vif.rdq_vld), "rdq_count");
      q_log::check(int'(vif.wrq_count) == $countones(vif.wrq_vld), "wrq_count");
    endfunction

    // A close shows in the next cycle and an open row two cycles after its ACT.
    function void check_hit(bit hit, gran g);
      int  b = int'(g.bank);
      bit  expected;
      if (ref_act_at[b] <= cycle - 2 && ref_act_at[b] > ref_pre_at[b]) begin
        expected = (ref_act_row[b] == g.row);
      end else if (ref_pre_at[b] <= cycle - 1 && ref_pre_at[b] >= ref_act_at[b]) begin
        expected = 1'b0;
      end else begin
        return;
      end
      q_log::check(hit == expected, $sformatf("%s row hit %0b, expected %0b", g.name(), hit, expected));
    endfunction

    // ports present requests and hold them until ready
    task drive_ports();
      for (int p = 0; p < 4; p++) begin
        if (rd_cur[p] == null && rd_todo[p].size() > 0 && $urandom_range(0, 99) < present_rate) begin
          int slot = -1;
          for (int s = 0; s < 32; s++) begin
            if (!slot_busy[p][s] && slot < 0) slot = s;
          end
          if (slot >= 0) begin
            rd_cur[p] = rd_todo[p].pop_front();
            rd_cur[p].slot = 5'(slot);
            rd_cur[p].presented = cycle;
            slot_busy[p][slot] = 1'b1;
            reads_open++;
          end
        end
        if (rd_cur[p] != null) begin
          vif.ch_rd_valid[p]          = 1'b1;
          vif.ch_rd_bank[p*4+:4]      = rd_cur[p].bank;
          vif.ch_rd_row[p*18+:18]     = rd_cur[p].row;
          vif.ch_rd_col[p*6+:6]       = rd_cur[p].col;
          vif.ch_rd_slot[p*5+:5]      = rd_cur[p].slot;
          vif.ch_rd_urg[p*2+:2]       = rd_cur[p].urg;
          vif.ch_rd_disp[p]           = rd_cur[p].disp;
          if (vif.ch_rd_ready[p]) begin
            rd_hold[p].push_back(rd_cur[p]);
            rd_cur[p] = null;
          end
        end else begin
          vif.ch_rd_valid[p] = 1'b0;
        end

        if (wr_cur[p] == null && wr_todo[p].size() > 0 && $urandom_range(0, 99) < present_rate) begin
          wr_cur[p] = wr_todo[p].pop_front();
          wr_cur[p].presented = cycle;
          writes_open++;
        end
        if (wr_cur[p] != null) begin
          vif.ch_wr_valid[p]          = 1'b1;
          vif.ch_wr_bank[p*4+:4]      = wr_cur[p].bank;
          vif.ch_wr_row[p*18+:18]     = wr_cur[p].row;
          vif.ch_wr_col[p*6+:6]       = wr_cur[p].col;
          vif.ch_wr_data[p*256+:256]  = wr_cur[p].data;
          vif.ch_wr_strb[p*32+:32]    = wr_cur[p].strb;
          vif.ch_wr_urg[p*2+:2]       = wr_cur[p].urg;
          if (vif.ch_wr_ready[p]) begin
            wr_hold[p].push_back(wr_cur[p]);
            wr_cur[p] = null;
          end
        end else begin
          vif.ch_wr_valid[p] = 1'b0;
        end
      end
    endtask

    // The scheduler stand-in issues at most one column command a cycle, picked at random among
    // entries without dependencies, and sends random ACT and PRE for the row-hit bits.
    task drive_sched();
      bit [RDQ_DEPTH-1:0] rd_issue = '0;
      bit [WRQ_DEPTH-1:0] wr_issue = '0;
      int rd_pick[$];
      int wr_pick[$];
      for (int e = 0; e < RDQ_DEPTH; e++) if (vif.rdq_vld[e] && vif.rdq_dep_clr[e]) rd_pick.push_back(e);
      for (int i = 0; i < WRQ_DEPTH; i++) if (vif.wrq_vld[i] && vif.wrq_dep_clr[i]) wr_pick.push_back(i);
      if (trig_kind >= 0 && trig_at == cycle) begin
        // a target given as a request is looked up when the trigger fires
        if (trig_gran != null) trig_target = trig_kind ? read_entry(trig_gran) : write_entry(trig_gran);
        trig_gran = null;
        if (trig_target < 0) begin
          q_log::check(1'b0, "directed issue target is not queued");
        end else if (trig_kind == 0) begin
          q_log::check(vif.wrq_vld[trig_target] && vif.wrq_dep_clr[trig_target], "directed write issue not possible");
          wr_issue[trig_target] = 1'b1;
        end else begin
          q_log::check(vif.rdq_vld[trig_target] && vif.rdq_dep_clr[trig_target], "directed read issue not possible");
          rd_issue[trig_target] = 1'b1;
        end
        trig_kind = -1;
      end else if ($urandom_range(0, 99) < issue_rate) begin
        bit want_write = (wr_pick.size() > 0 && wr_enable) &&
                         (rd_pick.size() == 0 || !rd_enable || $urandom_range(0, 1));
        if (want_write) begin
          int i = wr_pick[$urandom_range(0, wr_pick.size() - 1)];
          if (prefer_young) i = youngest(wr_pick);
          wr_issue[i] = 1'b1;
        end else if (rd_pick.size() > 0 && rd_enable) begin
          rd_issue[rd_pick[$urandom_range(0, rd_pick.size() - 1)]] = 1'b1;
        end
      end
      vif.sch_rd_issue = rd_issue;
      vif.sch_wr_issue = wr_issue;

      // row events
      vif.sch_act_valid = 1'b0;
      vif.sch_pre_valid = 1'b0;
      vif.sch_pre_all   = 1'b0;
      // The row-zero test leaves the open-row table alone for its first 300 cycles, so the
      // first entries are looked up in the table as it comes out of reset.
      if ($urandom_range(0, 99) < 20 && !(row_base == 0 && cycle < 300)) begin
        bit [3:0] banks[3] = '{4'd0, 4'd1, 4'd5};
        int b = int'(banks[$urandom_range(0, 2)]);
        if (cycle - bank_event[b] >= 3) begin
          if (bank_open[b]) begin
            if ($urandom_range(0, 9) == 0) begin
              vif.sch_pre_valid = 1'b1;
              vif.sch_pre_all   = 1'b1;
              for (int c = 0; c < 16; c++) begin
                bank_open[c]  = 1'b0;
                bank_event[c] = cycle;
                ref_pre_at[c] = cycle;
              end
            end else begin
              vif.sch_pre_valid = 1'b1;
              vif.sch_pre_bank  = 4'(b);
              bank_open[b]  = 1'b0;
              bank_event[b] = cycle;
              ref_pre_at[b] = cycle;
            end
          end else begin
            bit [17:0] row = 18'($urandom_range(row_base, row_base + 1));
            vif.sch_act_valid = 1'b1;
            vif.sch_act_bank  = 4'(b);
            vif.sch_act_row   = row;
            bank_open[b]   = 1'b1;
            bank_event[b]  = cycle;
            ref_act_at[b]  = cycle;
            ref_act_row[b] = row;
          end
        end
      end
    endtask

    function int youngest(int picks[$]);
      int best = picks[0];
      foreach (picks[k]) begin
        if (vif.wrq_older[picks[k]*WRQ_DEPTH+best]) best = picks[k];
      end
      return best;
    endfunction

    // the write-buffer stand-in frees an entry a few cycles after its WR
    task drive_wbuf();
      bit [WRQ_DEPTH-1:0] free = '0;
      for (int i = 0; i < WRQ_DEPTH; i++) begin
        if (wb_free_at[i] == cycle) begin
          free[i]       = 1'b1;
          wb_busy[i]    = 1'b0;
          wb_free_at[i] = -1;
          write_by_idx.delete(i);
        end
      end
      vif.wbf_free = free;
    endtask

    task drive_misc();
      bit [3:0] over = qos_prev;
      vif.ch_init_done = (cycle > INIT_WAIT);
      if ($urandom_range(0, 99) < 5) over[$urandom_range(0, 3)] ^= 1'b1;
      vif.qos_over      = over;
      vif.wbf_fwd_afull = afull_enable && ($urandom_range(0, 99) < 10);
      qos_prev = over;
    endtask

    // forwards of this cycle
    function void observe_forwards();
      // event trace with +trace
      if ($test$plusargs("trace") && (vif.ch_rd_done != 0 || vif.ch_wr_done != 0 ||
                                      vif.sch_rd_issue != 0 || vif.sch_wr_issue != 0 ||
                                      vif.adm_fwd_valid)) begin
        $display("c%0d rd_done %b wr_done %b wb %0d/%0d rd_issue %h wr_issue %h fwd %0d/%0d tag %h",
                 cycle, vif.ch_rd_done, vif.ch_wr_done, vif.adm_wb_we, vif.adm_wb_idx,
                 vif.sch_rd_issue, vif.sch_wr_issue, vif.adm_fwd_valid, vif.adm_fwd_idx,
                 vif.adm_fwd_tag);
      end
      if (vif.adm_fwd_valid) begin
        int  tag = int'(vif.adm_fwd_tag);
        int  idx = int'(vif.adm_fwd_idx);
        gran g;
        if (!read_by_tag.exists(tag)) begin
          q_log::check(1'b0, $sformatf("forward to unknown tag %0h", tag));
          return;
        end
        g = read_by_tag[tag];
        q_log::check(wb_busy[idx] && wb_strb[idx] == 32'hFFFF_FFFF,
                     $sformatf("%s forwarded from write index %0d that is not a full write", g.name(), idx));
        q_log::check(wb_data[idx] == g.expected_value, $sformatf("%s forwarded data differs from admission order", g.name()));
        finish_read(g, tag);
        forwards++;
      end
    endfunction

    // device effects of this cycle's issues
    function void apply_issues();
      for (int e = 0; e < RDQ_DEPTH; e++) begin
        if (vif.sch_rd_issue[e]) begin
          int  tag = int'(vif.rdq_tag[e*7+:7]);
          gran g;
          if (!read_by_tag.exists(tag)) begin
            q_log::check(1'b0, $sformatf("issue of read entry %0d with unknown tag", e));
            continue;
          end
          g = read_by_tag[tag];
          q_log::check((device.exists(g.addr()) ? device[g.addr()] : initial_value(g.addr())) == g.expected_value,
                       $sformatf("%s device data differs from admission order", g.name()));
          finish_read(g, tag);
          device_reads++;
        end
      end
      for (int i = 0; i < WRQ_DEPTH; i++) begin
        if (vif.sch_wr_issue[i]) begin
          gran g;
          int  a;
          if (!write_by_idx.exists(i) || wb_free_at[i] >= 0) begin
            q_log::check(1'b0, $sformatf("issue of write entry %0d without an open write", i));
            continue;
          end
          g = write_by_idx[i];
          a = g.addr();
          q_log::check(!g.done, $sformatf("%s issued twice", g.name()));
          q_log::check(write_order[a].size() > 0 && write_order[a][0] == g,
                       $sformatf("%s issued before an older write to its granule", g.name()));
          foreach (write_order[a][k]) begin
            if (write_order[a][k] == g) begin
              write_order[a].delete(k);
              break;
            end
          end
          device[a]     = merge(device.exists(a) ? device[a] : initial_value(a), wb_data[i], wb_strb[i]);
          g.done        = 1'b1;
          writes_open--;
          wb_free_at[i] = cycle + $urandom_range(1, 6);
          last_progress = cycle;
        end
      end
    endfunction

    function void finish_read(gran g, int tag);
      q_log::check(!g.done, $sformatf("%s answered twice", g.name()));
      g.done = 1'b1;
      slot_busy[g.port][g.slot] = 1'b0;
      read_by_tag.delete(tag);
      reads_open--;
      last_progress = cycle;
    endfunction

    function bit idle();
      for (int p = 0; p < 4; p++) begin
        if (rd_todo[p].size() || wr_todo[p].size() || rd_cur[p] != null || wr_cur[p] != null ||
            rd_hold[p].size() || wr_hold[p].size()) return 1'b0;
      end
      for (int i = 0; i < WRQ_DEPTH; i++) if (wb_busy[i]) return 1'b0;
      return reads_open == 0 && writes_open == 0;
    endfunction

    task wait_cycles(int count);
      repeat (count) step();
    endtask

    task drain(int limit = 20000);
      int spent = 0;
      rd_enable = 1'b1;
      wr_enable = 1'b1;
      while (!idle() && spent < limit) begin
        step();
        spent++;
      end
      q_log::check(idle(), $sformatf("not drained: %0d reads and %0d writes open", reads_open, writes_open));
      step();
      q_log::check(vif.rdq_vld == 0 && vif.wrq_vld == 0,
                   $sformatf("queues not empty after the drain, reads %h writes %h", vif.rdq_vld, vif.wrq_vld));
    endtask

    task wait_admitted(gran g, int limit = 2000);
      int spent = 0;
      while (!g.admitted && spent < limit) begin
        step();
        spent++;
      end
      q_log::check(g.admitted, $sformatf("%s never admitted", g.name()));
    endtask

    function int read_entry(gran g);
      for (int e = 0; e < RDQ_DEPTH; e++) begin
        if (vif.rdq_vld[e] && int'(vif.rdq_tag[e*7+:7]) == int'({g.port[1:0], g.slot})) return e;
      end
      return -1;
    endfunction

    function int write_entry(gran g);
      foreach (write_by_idx[i]) if (write_by_idx[i] == g) return i;
      return -1;
    endfunction

    // tests
    task random_traffic(int per_port);
      display_ports = 4'b1000;
      afull_enable    = 1'b1;
      issue_rate    = $urandom_range(30, 90);
      present_rate  = $urandom_range(30, 100);
      vif.cfg = config_vector();
      for (int p = 0; p < 4; p++) begin
        for (int k = 0; k < per_port; k++) begin
          if ($urandom_range(0, 1)) void'(make_read(p, $urandom_range(0, 11)));
          else void'(make_write(p, $urandom_range(0, 11), $urandom_range(0, 1)));
        end
      end
      drain(200 * per_port + 5000);
      $display("random: %0d device reads, %0d forwards", device_reads, forwards);
      q_log::check(forwards > 0 && device_reads > 0, "random traffic reached neither forwards nor device reads");
    endtask

    // A full and then a partial write to one granule, then a read: the partial write decides.
    task full_partial_read();
      gran w1;
      gran w2;
      gran r;
      int  idx2;
      bit  flushed = 1'b0;
      int  forwards_before;
      wr_enable = 1'b0;
      w1 = make_write(0, 4, 1'b1);
      w2 = make_write(0, 4, 1'b0);
      wait_admitted(w2);
      r = make_read(1, 4);
      wait_admitted(r);
      forwards_before = forwards;
      idx2 = write_entry(w2);
      repeat (5) begin
        step();
        if (idx2 >= 0 && vif.wrq_flush[idx2]) flushed = 1'b1;
      end
      q_log::check(flushed, "partial write not flagged for flush by the waiting read");
      q_log::check(forwards == forwards_before && !r.done, "read forwarded past a younger partial write");
      drain();
    endtask

    // Issue the matching entry in the lookup cycle (_s1) or the queue-write cycle (_s2).
    task same_cycle();
      for (int delay = 0; delay < 2; delay++) begin
        for (int full = 0; full < 2; full++) begin
          gran w;
          gran r;
          // read looked up while its write issues
          wr_enable = 1'b0;
          w = make_write(0, 2, full[0]);
          wait_admitted(w);
          wait_cycles(3);
          trig_kind   = 0;
          trig_port   = 1;
          trig_delay  = delay;
          trig_target = write_entry(w);
          r = make_read(1, 2);
          wait_admitted(r);
          wait_cycles(3);
          q_log::check(trig_kind < 0, "directed write issue did not happen");
          drain();

          // write looked up while its read issues
          rd_enable = 1'b0;
          r = make_read(2, 7);
          wait_admitted(r);
          wait_cycles(3);
          trig_kind   = 1;
          trig_port   = 3;
          trig_delay  = delay;
          trig_target = read_entry(r);
          q_log::check(trig_target >= 0, "read entry not found");
          w = make_write(3, 7, full[0]);
          wait_admitted(w);
          wait_cycles(3);
          q_log::check(trig_kind < 0, "directed read issue did not happen");
          drain();
        end
      end

      // The matching granule is still in _s2 at the lookup and issues in its first queued
      // cycle, which is the queue-write cycle of the new granule.
      present_rate = 100;
      for (int full = 0; full < 2; full++) begin
        gran w;
        gran r;
        rd_enable = 1'b0;
        wr_enable = 1'b0;
        r = make_read(2, 8);
        step();
        trig_kind  = 1;
        trig_port  = 3;
        trig_delay = 1;
        trig_gran  = r;
        w = make_write(3, 8, full[0]);
        wait_admitted(w);
        wait_cycles(3);
        q_log::check(trig_kind < 0, "directed read issue did not happen");
        q_log::check(w.admitted_at == r.admitted_at + 1, "read and write not admitted in consecutive cycles");
        drain();

        rd_enable = 1'b0;
        wr_enable = 1'b0;
        w = make_write(0, 9, full[0]);
        step();
        trig_kind  = 0;
        trig_port  = 1;
        trig_delay = 1;
        trig_gran  = w;
        r = make_read(1, 9);
        wait_admitted(r);
        wait_cycles(3);
        q_log::check(trig_kind < 0, "directed write issue did not happen");
        q_log::check(r.admitted_at == w.admitted_at + 1, "write and read not admitted in consecutive cycles");
        drain();
      end
    endtask

    // Two full writes of one port to one granule in consecutive cycles, urgency 0 then 3,
    // with a scheduler that prefers the youngest ready write.
    task rising_urgency();
      prefer_young = 1'b1;
      for (int round = 0; round < 20; round++) begin
        gran w1;
        gran w2;
        wr_enable = (round % 2 == 0);
        present_rate = 100;
        w1 = make_write(0, 5, 1'b1, 0);
        w2 = make_write(0, 5, 1'b1, 3);
        void'(make_read(1, 5));
        wait_admitted(w2);
        drain();
      end
    endtask

    // A read and a write to one granule admitted in the same cycle: the read is older and
    // returns the bytes from before the write, whichever command goes first.
    task read_write_pair();
      int together = 0;
      present_rate = 100;
      for (int round = 0; round < 40; round++) begin
        gran r;
        gran w;
        rd_enable = round % 3 != 0;
        wr_enable = round % 3 != 1;
        r = make_read(round % 4, round % 12);
        w = make_write((round + 1) % 4, round % 12, round % 2);
        wait_admitted(r);
        wait_admitted(w);
        if (r.admitted_at == w.admitted_at) together++;
        drain();
      end
      q_log::check(together >= 30, $sformatf("only %0d of 40 pairs admitted together", together));
    endtask

    task run();
      vif.rst_n         = 1'b0;
      vif.cfg           = config_vector();
      vif.wake_lat      = 12'(WAKE_LAT);
      vif.ch_init_done  = 1'b0;
      vif.qos_over      = '0;
      vif.wbf_fwd_afull = 1'b0;
      vif.ch_rd_valid   = '0;
      vif.ch_wr_valid   = '0;
      vif.sch_rd_issue  = '0;
      vif.sch_wr_issue  = '0;
      vif.sch_act_valid = 1'b0;
      vif.sch_pre_valid = 1'b0;
      vif.sch_pre_all   = 1'b0;
      vif.wbf_free      = '0;
      repeat (5) @(negedge vif.clk);
      vif.rst_n = 1'b1;
      case (test_name)
        "queues_full_partial": full_partial_read();
        "queues_same_cycle": same_cycle();
        "queues_rising_urgency": rising_urgency();
        "queues_read_write_pair": read_write_pair();
        default: random_traffic(test_name == "queues_small_random" ? 150 : 300);
      endcase
      q_log::finish();
    endtask
  endclass

endpackage
