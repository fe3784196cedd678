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

  // one line access of a port: one or two granules of an aligned 64-byte line
  class access;
    static int serial;
    int         id;
    bit         write;
    int         port;
    bit [3:0]   bank;
    bit [17:0]  row;
    bit [4:0]   line;
    bit [1:0]   gmask;
    bit [4:0]   slot[2];
    bit [1:0]   urg;
    bit [1:0]   urg_eff;
    bit         disp;
    bit [511:0] data;
    bit [63:0]  strb;
    bit [255:0] expected_value[2];
    longint     presented;
    longint     admitted_at;
    bit         admitted;
    bit         done;

    function new(bit write, int port);
      this.id    = serial++;
      this.write = write;
      this.port  = port;
    endfunction

    function int line_addr();
      return int'({bank, row, line});
    endfunction

    function int gran_addr(int g);
      return int'({bank, row, line, g[0]});
    endfunction

    function int first_gran();
      return gmask[0] ? 0 : 1;
    endfunction

    // a read is known by the port and the slot of its first granule
    function int key();
      return port * 32 + int'(slot[first_gran()]);
    endfunction

    function bit full(int g);
      return gmask[g] && (strb[g*32+:32] == 32'hFFFF_FFFF);
    endfunction

    function string name();
      return $sformatf("%s %0d of port %0d (b%0d r%0d l%0d m%b)", write ? "write" : "read", id,
                       port, bank, row, line, gmask);
    endfunction
  endclass

  // Reference contents before any write: a pattern derived from the granule address.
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

  function automatic bit [511:0] random_data();
    bit [511:0] value;
    for (int w = 0; w < 16; w++) value[w*32+:32] = $urandom;
    return value;
  endfunction

  function automatic bit [1:0] random_gmask();
    return 2'($urandom_range(1, 3));
  endfunction

  // Ports, scheduler and write-buffer stand-ins, and the ordering reference, stepped once a
  // cycle. The reference keeps one value per granule address in admission order (image) and in
  // device order (device), so every read must see the image from its admission.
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
    access  rd_todo[4][$];
    access  wr_todo[4][$];
    access  rd_cur[4];
    access  wr_cur[4];
    access  rd_hold[4][$];
    access  wr_hold[4][$];
    bit     slot_busy[4][32];
    bit [3:0] display_ports;
    int     present_rate;

    // reference
    bit [255:0] image[int];
    bit [255:0] device[int];
    access  read_by_tag[int];
    access  write_by_idx[int];
    access  write_order[int][$];
    int     reads_open;
    int     writes_open;
    int     forwards;
    int     device_reads;

    // write-buffer stand-in
    bit [511:0] wb_data[WRQ_DEPTH];
    bit [63:0]  wb_strb[WRQ_DEPTH];
    bit [1:0]   wb_gmask[WRQ_DEPTH];
    bit         wb_busy[WRQ_DEPTH];
    longint     wb_free_at[WRQ_DEPTH];
    longint     wb_fwd_until[WRQ_DEPTH];
    int         fwd_delay;

    // scheduler stand-in
    bit     rd_enable;
    bit     wr_enable;
    int     issue_rate;
    bit     prefer_young;
    int     force_wr_issue;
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
    access  trig_gran;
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
      clear_model();
    endfunction

    // Everything the reference and the stand-ins hold, as after a reset.
    function void clear_model();
      for (int p = 0; p < 4; p++) begin
        rd_todo[p].delete();
        wr_todo[p].delete();
        rd_cur[p] = null;
        wr_cur[p] = null;
        rd_hold[p].delete();
        wr_hold[p].delete();
        for (int s = 0; s < 32; s++) slot_busy[p][s] = 1'b0;
      end
      image.delete();
      device.delete();
      read_by_tag.delete();
      write_by_idx.delete();
      write_order.delete();
      reads_open  = 0;
      writes_open = 0;
      for (int i = 0; i < WRQ_DEPTH; i++) begin
        wb_busy[i]      = 1'b0;
        wb_free_at[i]   = -1;
        wb_fwd_until[i] = -1;
      end
      for (int b = 0; b < 16; b++) begin
        bank_open[b]  = 1'b0;
        bank_event[b] = -100;
        ref_pre_at[b] = -100;
        ref_act_at[b] = -200;
      end
      trig_kind      = -1;
      trig_gran      = null;
      force_wr_issue = -1;
      fwd_delay      = 0;
      rd_enable      = 1'b1;
      wr_enable      = 1'b1;
      issue_rate     = 70;
      present_rate   = 60;
      exp_valid[0]   = 1'b0;
      exp_valid[1]   = 1'b0;
      qos_prev       = '0;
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

    // request makers, a negative mask picks one at random
    function access make_read(int port, int addr_pick, int gmask = -1);
      access g = new(1'b0, port);
      set_addr(g, addr_pick, gmask);
      g.urg  = 2'($urandom_range(0, 3));
      g.disp = display_ports[port];
      rd_todo[port].push_back(g);
      return g;
    endfunction

    // full: 1 every strobe of the mask, 0 random strobes, -1 either per granule
    function access make_write(int port, int addr_pick, int full, int gmask = -1, int urg = -1);
      access g = new(1'b1, port);
      set_addr(g, addr_pick, gmask);
      g.urg  = (urg < 0) ? 2'($urandom_range(0, 3)) : 2'(urg);
      g.data = random_data();
      g.strb = '0;
      for (int k = 0; k < 2; k++) begin
        if (g.gmask[k]) begin
          bit all = (full < 0) ? bit'($urandom_range(0, 1)) : bit'(full);
          g.strb[k*32+:32] = all ? 32'hFFFF_FFFF : $urandom;
        end
      end
      wr_todo[port].push_back(g);
      return g;
    endfunction

    // A few lines on two rows of three banks, so that same-line traffic is common.
    function void set_addr(access g, int pick, int gmask);
      bit [3:0] banks[3] = '{4'd0, 4'd1, 4'd5};
      g.bank  = banks[pick % 3];
      g.row   = 18'(row_base + (pick / 3) % 2);
      g.line  = 5'(3 + (pick / 6) % 2 + 2 * (pick / 12));
      g.gmask = (gmask < 0) ? random_gmask() : 2'(gmask);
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
          access g;
          if (rd_hold[p].size() == 0) begin
            q_log::check(1'b0, $sformatf("read of port %0d admitted with nothing waiting", p));
            continue;
          end
          g = rd_hold[p].pop_front();
          g.admitted    = 1'b1;
          g.admitted_at = cycle;
          g.urg_eff     = qos_prev[p] ? 2'd0 : g.urg;
          for (int k = 0; k < 2; k++) begin
            if (g.gmask[k]) g.expected_value[k] = image_of(g.gran_addr(k));
          end
          read_by_tag[g.key()] = g;
          last_progress = cycle;
          if (trig_kind == 0 && trig_port == p) trig_at = cycle + trig_delay;
        end
      end
      for (int p = 0; p < 4; p++) begin
        if (vif.ch_wr_done[p]) begin
          access g;
          int idx = int'(vif.adm_wb_idx);
          wr_ports++;
          if (wr_hold[p].size() == 0) begin
            q_log::check(1'b0, $sformatf("write of port %0d admitted with nothing waiting", p));
            continue;
          end
          g = wr_hold[p].pop_front();
          g.admitted    = 1'b1;
          g.admitted_at = cycle;
          g.urg_eff     = qos_prev[p] ? 2'd0 : g.urg;
          for (int k = 0; k < 2; k++) begin
            if (g.gmask[k]) begin
              image[g.gran_addr(k)] = merge(image_of(g.gran_addr(k)), g.data[k*256+:256],
                                            g.strb[k*32+:32]);
            end
          end
          q_log::check(vif.adm_wb_we, $sformatf("%s admitted without its data", g.name()));
          q_log::check(vif.adm_wb_gmask == g.gmask && vif.adm_wb_data == g.data &&
                       vif.adm_wb_strb == g.strb,
                       $sformatf("%s line differs at the write buffer", g.name()));
          q_log::check(!wb_busy[idx], $sformatf("write index %0d reused before it was freed", idx));
          wb_busy[idx]      = 1'b1;
          wb_data[idx]      = vif.adm_wb_data;
          wb_strb[idx]      = vif.adm_wb_strb;
          wb_gmask[idx]     = vif.adm_wb_gmask;
          wb_fwd_until[idx] = -1;
          write_by_idx[idx] = g;
          write_order[g.line_addr()].push_back(g);
          last_progress = cycle;
          if (trig_kind == 1 && trig_port == p) trig_at = cycle + trig_delay;
        end
      end
      q_log::check(vif.adm_wb_we == (wr_ports == 1), "write buffer write without one admitted write");
    endfunction

    function bit [255:0] image_of(int addr);
      return image.exists(addr) ? image[addr] : initial_value(addr);
    endfunction

    function bit [255:0] device_of(int addr);
      return device.exists(addr) ? device[addr] : initial_value(addr);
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
      access g = dir ? wr_hold[p][0] : rd_hold[p][0];
      bit aged = (at - g.presented) >= ADMIT_AGE;
      return (dir ? 0 : 8 * g.disp) + 4 * aged + (qos_prev[p] ? 0 : g.urg);
    endfunction

    // The reserved read entries count only while a display port is configured.
    function void snapshot_arbitration();
      for (int dir = 0; dir < 2; dir++) begin
        exp_valid[dir] = 1'b1;
        exp_elig[dir]  = '0;
        exp_best[dir]  = -1;
        for (int p = 0; p < 4; p++) begin
          bit ok;
          if (dir == 0) begin
            ok = rd_hold[p].size() > 0 && vif.ch_init_done && !vif.wbf_fwd_afull &&
                 ((rd_hold[p][0].disp || display_ports == 0) ? vif.rdq_alloc_vld : vif.rdq_alloc_norm);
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

    function int entry_key(int e);
      bit [1:0] m = vif.rdq_gmask[e*2+:2];
      int g = m[0] ? 0 : 1;
      bit [6:0] tag = vif.rdq_tag[(e*2+g)*7+:7];
      return int'(tag);
    endfunction

    // queue state against the reference
    function void check_state();
      int thr_prom = AGE_CAP - AGE_LEAD;
      int thr_crit = CRIT_AGE - WAKE_LAT;
      for (int e = 0; e < RDQ_DEPTH; e++) begin
        if (vif.rdq_vld[e]) begin
          int     tag = entry_key(e);
          access  g;
          longint age;
          if (!read_by_tag.exists(tag)) begin
            q_log::check(1'b0, $sformatf("read entry %0d holds unknown tag %0h", e, tag));
            continue;
          end
          g   = read_by_tag[tag];
          age = cycle - g.presented;
          q_log::check(!g.done, $sformatf("%s still queued after completion", g.name()));
          q_log::check(vif.rdq_bank[e*4+:4] == g.bank && vif.rdq_row[e*18+:18] == g.row &&
                       vif.rdq_line[e*5+:5] == g.line && vif.rdq_gmask[e*2+:2] == g.gmask,
                       $sformatf("%s access differs in entry %0d", g.name(), e));
          for (int k = 0; k < 2; k++) begin
            if (g.gmask[k]) begin
              q_log::check(vif.rdq_tag[(e*2+k)*7+:7] == {2'(g.port), g.slot[k]},
                           $sformatf("%s tag of granule %0d differs in entry %0d", g.name(), k, e));
            end
          end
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
          access  g;
          longint age;
          if (!write_by_idx.exists(i)) begin
            q_log::check(1'b0, $sformatf("write entry %0d valid without an admitted write", i));
            continue;
          end
          g   = write_by_idx[i];
          age = cycle - g.presented;
          q_log::check(vif.wrq_bank[i*4+:4] == g.bank && vif.wrq_row[i*18+:18] == g.row &&
                       vif.wrq_line[i*5+:5] == g.line && vif.wrq_gmask[i*2+:2] == g.gmask,
                       $sformatf("%s access differs in entry %0d", g.name(), i));
          q_log::check(vif.wrq_full[i*2+:2] == {g.full(1), g.full(0)},
                       $sformatf("%s full flags %b", g.name(), vif.wrq_full[i*2+:2]));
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
    function void check_hit(bit hit, access g);
      int b = int'(g.bank);
      bit expected;
      if (ref_act_at[b] <= cycle - 2 && ref_act_at[b] > ref_pre_at[b]) begin
        expected = (ref_act_row[b] == g.row);
      end else if (ref_pre_at[b] <= cycle - 1 && ref_pre_at[b] >= ref_act_at[b]) begin
        expected = 1'b0;
      end else begin
        return;
      end
      q_log::check(hit == expected, $sformatf("%s row hit %0b, expected %0b", g.name(), hit, expected));
    endfunction

    // Ports present requests and hold them until ready. A read takes a slot per granule.
    task drive_ports();
      for (int p = 0; p < 4; p++) begin
        if (rd_cur[p] == null && rd_todo[p].size() > 0 && $urandom_range(0, 99) < present_rate) begin
          access g = rd_todo[p][0];
          int    got[2] = '{-1, -1};
          int    k = 0;
          for (int s = 0; s < 32 && k < 2; s++) begin
            if (!slot_busy[p][s]) begin
              got[k] = s;
              k++;
            end
          end
          if (k == 2) begin
            void'(rd_todo[p].pop_front());
            rd_cur[p] = g;
            for (int n = 0; n < 2; n++) begin
              if (g.gmask[n]) begin
                g.slot[n] = 5'(got[n]);
                slot_busy[p][got[n]] = 1'b1;
              end else begin
                g.slot[n] = 5'($urandom);
              end
            end
            g.presented = cycle;
            reads_open++;
          end
        end
        if (rd_cur[p] != null) begin
          vif.ch_rd_valid[p]        = 1'b1;
          vif.ch_rd_bank[p*4+:4]    = rd_cur[p].bank;
          vif.ch_rd_row[p*18+:18]   = rd_cur[p].row;
          vif.ch_rd_line[p*5+:5]    = rd_cur[p].line;
          vif.ch_rd_gmask[p*2+:2]   = rd_cur[p].gmask;
          vif.ch_rd_slot[p*10+:10]  = {rd_cur[p].slot[1], rd_cur[p].slot[0]};
          vif.ch_rd_urg[p*2+:2]     = rd_cur[p].urg;
          vif.ch_rd_disp[p]         = rd_cur[p].disp;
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
          vif.ch_wr_valid[p]         = 1'b1;
          vif.ch_wr_bank[p*4+:4]     = wr_cur[p].bank;
          vif.ch_wr_row[p*18+:18]    = wr_cur[p].row;
          vif.ch_wr_line[p*5+:5]     = wr_cur[p].line;
          vif.ch_wr_gmask[p*2+:2]    = wr_cur[p].gmask;
          vif.ch_wr_data[p*512+:512] = wr_cur[p].data;
          vif.ch_wr_strb[p*64+:64]   = wr_cur[p].strb;
          vif.ch_wr_urg[p*2+:2]      = wr_cur[p].urg;
          if (vif.ch_wr_ready[p]) begin
            wr_hold[p].push_back(wr_cur[p]);
            wr_cur[p] = null;
          end
        end else begin
          vif.ch_wr_valid[p] = 1'b0;
        end
      end
    endtask

    // The scheduler stand-in reports at most one entry a cycle as issued (its last column),
    // picked at random among entries without dependencies, and sends random ACT and PRE for the
    // row-hit bits.
    task drive_sched();
      bit [RDQ_DEPTH-1:0] rd_issue = '0;
      bit [WRQ_DEPTH-1:0] wr_issue = '0;
      int rd_pick[$];
      int wr_pick[$];
      for (int e = 0; e < RDQ_DEPTH; e++) if (vif.rdq_vld[e] && vif.rdq_dep_clr[e]) rd_pick.push_back(e);
      for (int i = 0; i < WRQ_DEPTH; i++) if (vif.wrq_vld[i] && vif.wrq_dep_clr[i]) wr_pick.push_back(i);
      if (force_wr_issue >= 0) begin
        q_log::check(vif.wrq_vld[force_wr_issue] && vif.wrq_dep_clr[force_wr_issue],
                     "directed write issue not possible");
        wr_issue[force_wr_issue] = 1'b1;
        force_wr_issue = -1;
      end else if (trig_kind >= 0 && trig_at == cycle) begin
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

    // The write-buffer stand-in frees a line a few cycles after its last column, once every
    // forward copy from it has gone. A forward copy takes fwd_delay cycles.
    task drive_wbuf();
      bit [WRQ_DEPTH-1:0] free = '0;
      for (int i = 0; i < WRQ_DEPTH; i++) begin
        if (wb_free_at[i] >= 0 && wb_free_at[i] <= cycle && wb_fwd_until[i] <= cycle) begin
          free[i]         = 1'b1;
          wb_busy[i]      = 1'b0;
          wb_free_at[i]   = -1;
          wb_fwd_until[i] = -1;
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

    // Forwards of this cycle. A forward must come from a write line that holds every byte of
    // every granule of the read, and the data must be the image from the read's admission.
    function void observe_forwards();
      // event trace with +trace
      if ($test$plusargs("trace") && (vif.ch_rd_done != 0 || vif.ch_wr_done != 0 ||
                                      vif.sch_rd_issue != 0 || vif.sch_wr_issue != 0 ||
                                      vif.adm_fwd_valid)) begin
        $display("c%0d rd_done %b wr_done %b wb %0d/%0d rd_issue %h wr_issue %h fwd %0d/%0d m%b tag %h",
                 cycle, vif.ch_rd_done, vif.ch_wr_done, vif.adm_wb_we, vif.adm_wb_idx,
                 vif.sch_rd_issue, vif.sch_wr_issue, vif.adm_fwd_valid, vif.adm_fwd_idx,
                 vif.adm_fwd_gmask, vif.adm_fwd_tag);
      end
      if (vif.adm_fwd_valid) begin
        bit [1:0] m   = vif.adm_fwd_gmask;
        int       idx = int'(vif.adm_fwd_idx);
        int       tag = int'(vif.adm_fwd_tag[(m[0] ? 0 : 1)*7+:7]);
        access    g;
        if (!read_by_tag.exists(tag)) begin
          q_log::check(1'b0, $sformatf("forward to unknown tag %0h", tag));
          return;
        end
        g = read_by_tag[tag];
        q_log::check(m == g.gmask, $sformatf("%s forwarded with mask %b", g.name(), m));
        for (int k = 0; k < 2; k++) begin
          if (g.gmask[k]) begin
            q_log::check(vif.adm_fwd_tag[k*7+:7] == {2'(g.port), g.slot[k]},
                         $sformatf("%s forward tag of granule %0d differs", g.name(), k));
            q_log::check(wb_busy[idx] && wb_gmask[idx][k] && wb_strb[idx][k*32+:32] == 32'hFFFF_FFFF,
                         $sformatf("%s forwarded from write index %0d, which does not write every byte of granule %0d",
                                   g.name(), idx, k));
            q_log::check(wb_data[idx][k*256+:256] == g.expected_value[k],
                         $sformatf("%s forwarded granule %0d differs from admission order", g.name(), k));
          end
        end
        wb_fwd_until[idx] = cycle + fwd_delay;
        finish_read(g, tag);
        forwards++;
      end
    endfunction

    // device effects of this cycle's issues
    function void apply_issues();
      for (int e = 0; e < RDQ_DEPTH; e++) begin
        if (vif.sch_rd_issue[e]) begin
          int    tag = entry_key(e);
          access g;
          if (!read_by_tag.exists(tag)) begin
            q_log::check(1'b0, $sformatf("issue of read entry %0d with unknown tag", e));
            continue;
          end
          g = read_by_tag[tag];
          for (int k = 0; k < 2; k++) begin
            if (g.gmask[k]) begin
              q_log::check(device_of(g.gran_addr(k)) == g.expected_value[k],
                           $sformatf("%s granule %0d device data differs from admission order", g.name(), k));
            end
          end
          finish_read(g, tag);
          device_reads++;
        end
      end
      for (int i = 0; i < WRQ_DEPTH; i++) begin
        if (vif.sch_wr_issue[i]) begin
          access g;
          int    a;
          if (!write_by_idx.exists(i) || wb_free_at[i] >= 0) begin
            q_log::check(1'b0, $sformatf("issue of write entry %0d without an open write", i));
            continue;
          end
          g = write_by_idx[i];
          a = g.line_addr();
          q_log::check(!g.done, $sformatf("%s issued twice", g.name()));
          q_log::check(write_order[a].size() > 0 && write_order[a][0] == g,
                       $sformatf("%s issued before an older write to its line", g.name()));
          foreach (write_order[a][k]) begin
            if (write_order[a][k] == g) begin
              write_order[a].delete(k);
              break;
            end
          end
          for (int k = 0; k < 2; k++) begin
            if (g.gmask[k]) begin
              device[g.gran_addr(k)] = merge(device_of(g.gran_addr(k)), wb_data[i][k*256+:256],
                                             wb_strb[i][k*32+:32]);
            end
          end
          g.done        = 1'b1;
          writes_open--;
          wb_free_at[i] = cycle + $urandom_range(1, 6);
          last_progress = cycle;
        end
      end
    endfunction

    function void finish_read(access g, int tag);
      q_log::check(!g.done, $sformatf("%s answered twice", g.name()));
      g.done = 1'b1;
      for (int k = 0; k < 2; k++) begin
        if (g.gmask[k]) slot_busy[g.port][g.slot[k]] = 1'b0;
      end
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

    task wait_admitted(access g, int limit = 2000);
      int spent = 0;
      while (!g.admitted && spent < limit) begin
        step();
        spent++;
      end
      q_log::check(g.admitted, $sformatf("%s never admitted", g.name()));
    endtask

    function int read_entry(access g);
      for (int e = 0; e < RDQ_DEPTH; e++) begin
        if (vif.rdq_vld[e] && entry_key(e) == g.key()) return e;
      end
      return -1;
    endfunction

    function int write_entry(access g);
      foreach (write_by_idx[i]) if (write_by_idx[i] == g) return i;
      return -1;
    endfunction

    // tests
    task random_traffic(int per_port);
      display_ports = 4'b1000;
      afull_enable  = 1'b1;
      issue_rate    = $urandom_range(30, 90);
      present_rate  = $urandom_range(30, 100);
      vif.cfg = config_vector();
      for (int p = 0; p < 4; p++) begin
        for (int k = 0; k < per_port; k++) begin
          if ($urandom_range(0, 1)) void'(make_read(p, $urandom_range(0, 11)));
          else void'(make_write(p, $urandom_range(0, 11), -1));
        end
      end
      drain(200 * per_port + 5000);
      $display("random: %0d device reads, %0d forwards", device_reads, forwards);
      q_log::check(forwards > 0 && device_reads > 0, "random traffic reached neither forwards nor device reads");
    endtask

    // A full and then a partial write to one line, then a read: the partial write decides.
    task full_partial_read();
      for (int m = 1; m < 4; m++) begin
        access w1;
        access w2;
        access r;
        int    idx2;
        bit    flushed = 1'b0;
        int    forwards_before;
        wr_enable = 1'b0;
        w1 = make_write(0, 4, 1, m);
        w2 = make_write(0, 4, 0, m);
        wait_admitted(w2);
        r = make_read(1, 4, m);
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
      end
    endtask

    // A whole-line read finds an older write on one granule and a younger write on the other,
    // one of them partial, then both full. It forwards from neither, waits for the younger one
    // and flushes only that one.
    task two_writes_read();
      for (int round = 0; round < 6; round++) begin
        access w1;
        access w2;
        access r;
        int    i1;
        int    i2;
        int    e;
        bit    first  = round[0];
        int    full1  = (round < 2) ? 1 : (round < 4) ? 0 : 1;
        int    full2  = (round < 2) ? 0 : 1;
        int    forwards_before;
        wr_enable = 1'b0;
        rd_enable = 1'b0;
        w1 = make_write(0, 7, full1, first ? 2'b10 : 2'b01);
        w2 = make_write(1, 7, full2, first ? 2'b01 : 2'b10);
        wait_admitted(w1);
        wait_admitted(w2);
        r = make_read(2, 7, 2'b11);
        wait_admitted(r);
        forwards_before = forwards;
        wait_cycles(4);
        // the younger write is whichever was admitted later
        if (w1.admitted_at > w2.admitted_at) begin
          access t = w1;
          w1 = w2;
          w2 = t;
        end
        i1 = write_entry(w1);
        i2 = write_entry(w2);
        e  = read_entry(r);
        q_log::check(forwards == forwards_before && !r.done && e >= 0,
                     "whole-line read forwarded from a write that covers one granule");
        q_log::check(i1 >= 0 && i2 >= 0 && vif.wrq_flush[i2] && !vif.wrq_flush[i1],
                     "only the younger overlapping write is flagged for flush");
        q_log::check(e >= 0 && !vif.rdq_dep_clr[e], "read free to go before its writes");
        q_log::check(i2 >= 0 && !vif.wrq_dep_clr[i2], "younger write to the line free before the older one");
        // The older write alone does not release the read.
        if (i1 >= 0 && vif.wrq_dep_clr[i1]) force_wr_issue = i1;
        wait_cycles(3);
        q_log::check(e >= 0 && vif.rdq_vld[e] && !vif.rdq_dep_clr[e], "read released by the older write");
        q_log::check(i2 >= 0 && vif.wrq_dep_clr[i2], "younger write still waits after the older issued");
        if (i2 >= 0) force_wr_issue = i2;
        wait_cycles(3);
        q_log::check(e >= 0 && vif.rdq_dep_clr[e], "read still waits after the younger write issued");
        drain();
      end
    endtask

    // A write to half a line, then a read of the whole line: the read waits and flushes. The
    // mirror, a whole-line write and then a read of one half, forwards when that half is full,
    // whatever the other half holds.
    task half_and_whole();
      for (int g = 0; g < 2; g++) begin
        access w;
        access r;
        int    idx;
        int    forwards_before;
        wr_enable = 1'b0;
        w = make_write(0, 10, 1, g ? 2'b10 : 2'b01);
        wait_admitted(w);
        r = make_read(1, 10, 2'b11);
        forwards_before = forwards;
        wait_admitted(r);
        wait_cycles(4);
        idx = write_entry(w);
        q_log::check(forwards == forwards_before && !r.done, "whole-line read forwarded from a half-line write");
        q_log::check(idx >= 0 && vif.wrq_flush[idx], "half-line write not flushed by the whole-line read");
        drain();

        for (int other_full = 0; other_full < 2; other_full++) begin
          wr_enable = 1'b0;
          rd_enable = 1'b0;
          w = make_write(2, 10, 0, 2'b11);
          w.strb[g*32+:32] = 32'hFFFF_FFFF;
          if (other_full) w.strb[(1-g)*32+:32] = 32'hFFFF_FFFF;
          wait_admitted(w);
          r = make_read(3, 10, g ? 2'b10 : 2'b01);
          forwards_before = forwards;
          wait_admitted(r);
          wait_cycles(4);
          q_log::check(forwards == forwards_before + 1 && r.done,
                       "half-line read not forwarded from a whole-line write that covers it");
          q_log::check(read_entry(r) < 0, "forwarded read entered the read queue");
          drain();
        end

        // a read of the other half does not meet the half-line write at all
        wr_enable = 1'b0;
        rd_enable = 1'b1;
        w = make_write(0, 10, 1, g ? 2'b10 : 2'b01);
        wait_admitted(w);
        r = make_read(1, 10, g ? 2'b01 : 2'b10);
        forwards_before = forwards;
        wait_admitted(r);
        for (int k = 0; k < 40 && !r.done; k++) step();
        q_log::check(r.done && forwards == forwards_before, "read of the other half waited for the write");
        drain();
      end
    endtask

    // Issue the matching entry in the lookup cycle (_s1) or the queue-write cycle (_s2).
    task same_cycle();
      for (int delay = 0; delay < 2; delay++) begin
        for (int full = 0; full < 2; full++) begin
          access w;
          access r;
          // read looked up while its write issues
          wr_enable = 1'b0;
          w = make_write(0, 2, full, 2'b11);
          wait_admitted(w);
          wait_cycles(3);
          trig_kind   = 0;
          trig_port   = 1;
          trig_delay  = delay;
          trig_target = write_entry(w);
          r = make_read(1, 2, random_gmask());
          wait_admitted(r);
          wait_cycles(3);
          q_log::check(trig_kind < 0, "directed write issue did not happen");
          drain();

          // write looked up while its read issues
          rd_enable = 1'b0;
          r = make_read(2, 7, 2'b11);
          wait_admitted(r);
          wait_cycles(3);
          trig_kind   = 1;
          trig_port   = 3;
          trig_delay  = delay;
          trig_target = read_entry(r);
          q_log::check(trig_target >= 0, "read entry not found");
          w = make_write(3, 7, full, random_gmask());
          wait_admitted(w);
          wait_cycles(3);
          q_log::check(trig_kind < 0, "directed read issue did not happen");
          drain();
        end
      end

      // The matching access is still in _s2 at the lookup and issues in its first queued
      // cycle, which is the queue-write cycle of the new access.
      present_rate = 100;
      for (int full = 0; full < 2; full++) begin
        access w;
        access r;
        rd_enable = 1'b0;
        wr_enable = 1'b0;
        r = make_read(2, 8, 2'b11);
        step();
        trig_kind  = 1;
        trig_port  = 3;
        trig_delay = 1;
        trig_gran  = r;
        w = make_write(3, 8, full, random_gmask());
        wait_admitted(w);
        wait_cycles(3);
        q_log::check(trig_kind < 0, "directed read issue did not happen");
        q_log::check(w.admitted_at == r.admitted_at + 1, "read and write not admitted in consecutive cycles");
        drain();

        rd_enable = 1'b0;
        wr_enable = 1'b0;
        w = make_write(0, 9, full, 2'b11);
        step();
        trig_kind  = 0;
        trig_port  = 1;
        trig_delay = 1;
        trig_gran  = w;
        r = make_read(1, 9, random_gmask());
        wait_admitted(r);
        wait_cycles(3);
        q_log::check(trig_kind < 0, "directed write issue did not happen");
        q_log::check(r.admitted_at == w.admitted_at + 1, "write and read not admitted in consecutive cycles");
        drain();
      end
    endtask

    // Two full writes of one port to one line in consecutive cycles, urgency 0 then 3, with a
    // scheduler that prefers the youngest ready write. The masks differ, and the second write
    // still waits for the first.
    task rising_urgency();
      prefer_young = 1'b1;
      for (int round = 0; round < 20; round++) begin
        access w1;
        access w2;
        wr_enable = (round % 2 == 0);
        present_rate = 100;
        w1 = make_write(0, 5, 1, (round % 3) + 1, 0);
        w2 = make_write(0, 5, 1, ((round / 3) % 3) + 1, 3);
        void'(make_read(1, 5));
        wait_admitted(w2);
        drain();
      end
    endtask

    // A read and a write to one line admitted in the same cycle: the read is older and
    // returns the bytes from before the write, whichever command goes first.
    task read_write_pair();
      int together = 0;
      present_rate = 100;
      for (int round = 0; round < 40; round++) begin
        access r;
        access w;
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

    // Fill both queues and the holding registers with two-granule accesses, reset in the
    // middle of it and run traffic again. Without a display port every read entry is open to
    // normal reads.
    task reset_full();
      for (int round = 0; round < 2; round++) begin
        int spent = 0;
        display_ports = 4'b0000;
        vif.cfg = config_vector();
        rd_enable = 1'b0;
        wr_enable = 1'b0;
        present_rate = 100;
        for (int p = 0; p < 4; p++) begin
          for (int k = 0; k < (RDQ_DEPTH + 8) / 4 + 2; k++) void'(make_read(p, $urandom_range(0, 23), 2'b11));
          // partial writes, so no read is forwarded past the queue
          for (int k = 0; k < WRQ_DEPTH / 4 + 3; k++) void'(make_write(p, $urandom_range(0, 23), 0, 2'b11));
        end
        while ((vif.rdq_count != RDQ_DEPTH || vif.wrq_count != WRQ_DEPTH) && spent < 3000) begin
          step();
          spent++;
        end
        q_log::check(vif.rdq_count == RDQ_DEPTH && vif.wrq_count == WRQ_DEPTH,
                     $sformatf("queues not full before the reset, %0d reads and %0d writes",
                               vif.rdq_count, vif.wrq_count));
        q_log::check(vif.rdq_vld == '1 && vif.wrq_vld == '1, "queue valid bits not all set");
        wait_cycles(round * 7 + 3);

        // reset with everything full
        @(negedge vif.clk);
        vif.rst_n = 1'b0;
        #1;
        q_log::check(vif.rdq_vld == 0 && vif.wrq_vld == 0 && vif.rdq_count == 0 && vif.wrq_count == 0,
                     "queues not empty in reset");
        q_log::check(vif.ch_rd_ready == 0 && vif.ch_wr_ready == 0 && vif.rdq_alloc_vld == 0 &&
                     vif.wrq_alloc_vld == 0 && !vif.adm_wb_we && !vif.adm_fwd_valid &&
                     !vif.adm_pending, "admission outputs active in reset");
        q_log::check(vif.ch_rd_done == 0 && vif.ch_wr_done == 0, "done pulses in reset");
        repeat (3) @(negedge vif.clk);
        clear_model();
        cycle = 0;
        last_progress = 0;
        vif.ch_rd_valid   = '0;
        vif.ch_wr_valid   = '0;
        vif.sch_rd_issue  = '0;
        vif.sch_wr_issue  = '0;
        vif.sch_act_valid = 1'b0;
        vif.sch_pre_valid = 1'b0;
        vif.sch_pre_all   = 1'b0;
        vif.wbf_free      = '0;
        vif.ch_init_done  = 1'b0;
        vif.rst_n         = 1'b1;
        q_log::check(vif.rdq_vld == 0 && vif.wrq_vld == 0, "queues not empty after the reset");

        // traffic after the reset, with a display port on the second round
        display_ports = round ? 4'b0001 : 4'b0000;
        vif.cfg = config_vector();
        for (int p = 0; p < 4; p++) begin
          for (int k = 0; k < 30; k++) begin
            if ($urandom_range(0, 1)) void'(make_read(p, $urandom_range(0, 11)));
            else void'(make_write(p, $urandom_range(0, 11), -1));
          end
        end
        drain();
      end
    endtask

    // The write queue is full and one of its lines is forwarded to a read. The copy is held
    // off, the write issues, and its index stays taken until the copy has gone. Then a waiting
    // write is admitted into that index.
    task forward_held();
      for (int round = 0; round < 3; round++) begin
        access src;
        access r;
        access late;
        int    idx;
        int    spent = 0;
        longint free_seen = -1;
        longint copy_gone = -1;
        wr_enable = 1'b0;
        rd_enable = 1'b1;
        present_rate = 100;
        src = make_write(0, 13, 1, 2'b11);
        wait_admitted(src);
        for (int k = 1; k < WRQ_DEPTH; k++) void'(make_write(k % 4, 14 + 2 * (k % 5), -1, random_gmask()));
        while (vif.wrq_count != WRQ_DEPTH && spent < 2000) begin
          step();
          spent++;
        end
        q_log::check(vif.wrq_count == WRQ_DEPTH && !vif.wrq_alloc_vld, "write queue not full");
        idx = write_entry(src);

        // forward from the full line, with the copy held for a while
        fwd_delay = 40 + 10 * round;
        r = make_read(1, 13, 1 + round % 3);
        wait_admitted(r);
        wait_cycles(3);
        q_log::check(r.done && wb_fwd_until[idx] > cycle, "read not forwarded from the full write line");
        copy_gone = wb_fwd_until[idx];

        // the source issues, and a new write waits for an index
        late = make_write(2, 12, -1, random_gmask());
        force_wr_issue = idx;
        while (!late.admitted && spent < 4000) begin
          step();
          spent++;
          if (vif.wbf_free[idx] && free_seen < 0) free_seen = cycle;
        end
        q_log::check(late.admitted, "write never admitted into the freed index");
        q_log::check(free_seen >= copy_gone, $sformatf("index %0d freed in cycle %0d, before its forward copy had gone in cycle %0d",
                                                       idx, free_seen, copy_gone));
        q_log::check(write_entry(late) == idx, $sformatf("late write not admitted into freed index %0d", idx));
        fwd_delay = 0;
        drain();
      end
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
        "queues_two_writes": two_writes_read();
        "queues_half_line": half_and_whole();
        "queues_same_cycle": same_cycle();
        "queues_rising_urgency": rising_urgency();
        "queues_read_write_pair": read_write_pair();
        "queues_reset_full": reset_full();
        "queues_small_reset_full": reset_full();
        "queues_forward_held": forward_held();
        "queues_small_forward_held": forward_held();
        default: random_traffic(test_name == "queues_small_random" ? 150 : 300);
      endcase
      q_log::finish();
    endtask
  endclass

endpackage
