// Port agents, ordering reference and age monitor of the channel testbench
package pdc_ch_tb_pkg;

  import pdc_tb_pkg::*;
  import pdc_dev_pkg::*;
  import pdc_phy_pkg::*;

  localparam longint FOREVER_CLOCK = 64'sh3fff_ffff_ffff_ffff;

  typedef enum int {
    ADDR_RANDOM,
    ADDR_HAZARD,
    ADDR_LINEAR,
    ADDR_AGECAP
  } addr_mode_t;

  // One line access: the granules of one aligned 64-byte line, granule g at column {line, g}
  class ch_access;
    int id;
    int port;
    bit is_write;
    int bank;
    int row;
    int line;
    bit [1:0] gmask;
    logic [255:0] data[2];
    logic [31:0] strb[2];
    int slot[2];
    int urg;
    bit barrier;
    int delay;
    longint ready_at;
    longint present = -1;
    longint accept = -1;
    longint admit = -1;
    logic [255:0] expected[2];
    bit age_flagged;
    bit [1:0] done;
    bit [1:0] forwarded;
    bit [1:0] device;
    longint col_cycle[2] = '{-1, -1};
    bit col_exact[2];
    bit col_ambiguous[2];
    ch_access source[2];

    function int col(int g);
      return 2 * line + g;
    endfunction

    function bit [27:0] key(int g);
      return pdc_dev_model::key(bank, row, col(g));
    endfunction

    function bit [27:0] line_key();
      return key(0);
    endfunction

    function int grans();
      return int'(gmask[0]) + int'(gmask[1]);
    endfunction

    function bit finished();
      return (done & gmask) == gmask;
    endfunction

    // column cycle of the last granule at the device, or -1
    function longint last_cycle();
      longint last = -1;
      for (int g = 0; g < 2; g++) begin
        if (!gmask[g]) continue;
        if (col_cycle[g] < 0) return -1;
        if (col_cycle[g] > last) last = col_cycle[g];
      end
      return last;
    endfunction

    function string sprint();
      return $sformatf("#%0d p%0d %s b%0d r%0h line %0d gmask %b present %0d accept %0d admit %0d",
                       id, port, is_write ? "WR" : "RD", bank, row, line, gmask, present, accept,
                       admit);
    endfunction
  endclass

  // one granule of an access
  typedef struct {
    ch_access access;
    int       gran;
  } ch_gran_t;

  typedef struct {
    longint cycle;
    logic [255:0] value;
  } snapshot_t;

  class ch_env;
    virtual pdc_ch_port_if vif;
    virtual pdc_dfi_ch_if dfi;
    pdc_dev_model dev;
    pdc_phy_model phy;
    pdc_timing tm;
    pdc_config cfg;
    string name = "tb";

    // stimulus knobs
    addr_mode_t mode = ADDR_RANDOM;
    int n_granules = 200;
    int rd_pct = 60;
    int gap_pct = 30;
    int fwd_bp_pct = 20;
    int fwd_stall_port = -1;
    longint fwd_stall_from;
    longint fwd_stall_until;
    int full_pct = 70;
    int zero_pct = 2;
    int two_pct = 50;
    int port_mask = 4'hF;
    int rows_per_bank = 4;
    int banks_used = 16;
    int hazard_keys = 4;
    int urg_max = 3;
    int drain_limit = 40000;

    // stimulus state
    ch_access todo[$];
    ch_access rd_q[4][$];
    ch_access wr_q[4][$];
    ch_access rd_cur[4];
    ch_access wr_cur[4];
    ch_access rd_wait[4][$];
    ch_access wr_wait[4][$];
    ch_access rd_slot[4][32];
    int rd_slot_gran[4][32];
    int next_id;
    int linear_col[4];
    int linear_row[4];

    // reference
    logic [255:0] image[bit [27:0]];
    snapshot_t history[bit [27:0]][$];
    ch_gran_t wr_pending[bit [27:0]][$];
    ch_access wr_line[bit [27:0]][$];
    ch_gran_t rd_open[bit [27:0]][$];
    longint rd_cmds[bit [27:0]][$];
    int open_granules;
    int fwd_skid[4];

    // column cycles of every RD and WR at the device, and the accesses admitted
    longint rd_cycles[$];
    longint wr_cycles[$];
    ch_access admitted[$];
    bit keep_admitted;

    // late second columns fail the test, or are only counted
    bit pair_spacing_strict;

    // write accesses admitted and not yet wholly at the device
    int wr_open;
    int wr_open_max;

    // controller reset: cycles still to hold, and the release sequence
    int reset_request;
    int reset_left;
    int reset_phase;
    longint reset_cycle = -1;
    int resets;
    int dropped;

    // statistics
    int n_rd_done, n_wr_done, n_dev_data, n_fwd_data, n_dev_writes, n_zero_writes;
    int n_two_rd, n_two_wr;
    longint max_age_rd, max_age_wr, max_age_fwd;
    int n_fwd_port[4];
    int n_fwd_in_stall;
    int n_fwd_after_write;
    longint max_fwd_wait[4];
    longint busy_until;

    function new(virtual pdc_ch_port_if vif, virtual pdc_dfi_ch_if dfi, pdc_dev_model dev,
                 pdc_phy_model phy, pdc_timing tm, pdc_config cfg);
      this.vif = vif;
      this.dfi = dfi;
      this.dev = dev;
      this.phy = phy;
      this.tm = tm;
      this.cfg = cfg;
      for (int p = 0; p < 4; p++) begin
        linear_row[p] = $urandom_range(1000);
        linear_col[p] = 0;
      end
    endfunction

    function void fail(string rule, string detail);
      pdc_report::error(name, rule, $sformatf("cycle %0d %s", dfi.cycle, detail));
    endfunction

    function logic [255:0] random_data();
      return {$urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(),
              $urandom()};
    endfunction

    function logic [31:0] random_strb();
      int pick = $urandom_range(99);
      if (pick < zero_pct) return 32'h0;
      if (pick < zero_pct + full_pct) return 32'hFFFF_FFFF;
      return $urandom() & $urandom();
    endfunction

    function bit [1:0] random_gmask();
      int pick = $urandom_range(99);
      if (pick < two_pct) return 2'b11;
      return (pick % 2 == 0) ? 2'b01 : 2'b10;
    endfunction

    // access creation, data and strobes of granule g in bits [g*256 +: 256] and [g*32 +: 32]
    function ch_access make(int port, bit is_write, int bank, int row, int line, bit [1:0] gmask,
                            logic [511:0] data = '0, logic [63:0] strb = '1, bit barrier = 0,
                            int delay = 0);
      ch_access a = new();
      a.id = next_id++;
      a.port = port;
      a.is_write = is_write;
      a.bank = bank;
      a.row = row;
      a.line = line;
      a.gmask = gmask;
      // A granule outside the mask carries random data, which the channel must ignore.
      for (int g = 0; g < 2; g++) begin
        a.data[g] = (gmask[g] || !is_write) ? data[256*g+:256] : random_data();
        a.strb[g] = gmask[g] ? strb[32*g+:32] : '0;
      end
      a.urg = $urandom_range(urg_max);
      a.barrier = barrier;
      a.delay = delay;
      todo.push_back(a);
      return a;
    endfunction

    // a one-granule access at a granule column
    function ch_access make_col(int port, bit is_write, int bank, int row, int col,
                                logic [255:0] data = '0, logic [31:0] strb = '1, bit barrier = 0,
                                int delay = 0);
      int g = col % 2;
      return make(port, is_write, bank, row, col / 2, 2'(1) << g, {data, data},
                  {strb, strb}, barrier, delay);
    endfunction

    function logic [511:0] random_line();
      return {random_data(), random_data()};
    endfunction

    function logic [63:0] random_line_strb();
      return {random_strb(), random_strb()};
    endfunction

    function int pick_port();
      int p;
      do p = $urandom_range(3); while (!port_mask[p]);
      return p;
    endfunction

    function void random_access();
      int port = pick_port();
      bit is_write = $urandom_range(99) >= rd_pct;
      bit [1:0] gmask = random_gmask();
      int bank, row, line;
      case (mode)
        ADDR_HAZARD: begin
          int k = $urandom_range(hazard_keys - 1);
          bank = (k * 5) % 16;
          row = 16'h100 + k % 2;
          line = k;
        end
        ADDR_LINEAR: begin
          bank = (linear_col[port] % 2) ? 4 : 0;
          row = linear_row[0];
          line = 8 * port + (linear_col[port] / 2) % 8;
          gmask = 2'b11;
          linear_col[port]++;
        end
        default: begin
          bank = $urandom_range(banks_used - 1);
          row = 18'h200 + $urandom_range(rows_per_bank - 1) * 18'h1111;
          line = $urandom_range(31);
        end
      endcase
      void'(make(port, is_write, bank, row, line, gmask, random_line(),
                 is_write ? random_line_strb() : '1));
    endfunction

    function void add_random(int count);
      repeat (count) random_access();
    endfunction

    // admission image
    function logic [255:0] image_of(bit [27:0] key);
      return image.exists(key) ? image[key] : dev.initial_granule(key);
    endfunction

    // something presented to the channel is not finished
    function bit busy();
      for (int p = 0; p < 4; p++) begin
        if (rd_cur[p] != null || wr_cur[p] != null || wr_wait[p].size() != 0) return 1;
        foreach (rd_slot[p][s]) if (rd_slot[p][s] != null) return 1;
      end
      foreach (wr_pending[k]) if (wr_pending[k].size() != 0) return 1;
      return 0;
    endfunction

    function bit complete();
      return todo.size() == 0 && open_granules == 0;
    endfunction

    // the main step, on the falling edge with the model counter of the cycle just issued
    function void step();
      longint c = dfi.cycle;
      if (reset_phase != 0 || reset_request != 0) begin
        controller_reset(c);
        return;
      end
      watch_outputs(c);
      drain_device(c);
      if (c % 32 == 0) watchdog(c);
      feed(c);
      drive(c);
    endfunction

    // Reset in mid-traffic. Everything presented to the channel is lost, the device is reset
    // one cycle later (as dfi_reset_n follows the controller reset at the top) and keeps what
    // reached its array. After the release the device is initialized again.
    function void controller_reset(longint c);
      case (reset_phase)
        0: begin
          watch_outputs(c);
          drain_device(c);
          reset_cycle = c;
          vif.rst_n = 0;
          dfi.dfi_reset_n <= 0;
          vif.ch_init_done = 0;
          reset_left = reset_request;
          reset_request = 0;
          reset_phase = 1;
          resets++;
          flush(c);
        end
        1: reset_phase = 2;
        2: begin
          reset_quiet(c);
          if (--reset_left <= 0) begin
            vif.rst_n = 1;
            reset_phase = 3;
            reset_left = 2;
          end
        end
        3: if (--reset_left <= 0) begin
          dfi.dfi_reset_n <= 1;
          reset_phase = 4;
          reset_left = 5;
        end
        default: if (--reset_left <= 0) begin
          image.delete();
          foreach (dev.mem[k]) image[k] = dev.mem[k];
          dev.wr_log.delete();
          dev.rd_log.delete();
          dev.set_initialized();
          vif.ch_init_done = 1;
          reset_phase = 0;
        end
      endcase
      for (int p = 0; p < 4; p++) begin
        vif.ch_rd_valid[p] = 0;
        vif.ch_wr_valid[p] = 0;
        fwd_skid[p] = 0;
        vif.ch_fwd_ready[p] = 1;
      end
    endfunction

    function void reset_quiet(longint c);
      pdc_report::checks++;
      if (vif.ch_rd_ready !== 0 || vif.ch_wr_ready !== 0 || vif.ch_rd_done !== 0 || vif.ch_wr_done !== 0 ||
          vif.ch_rdata_valid !== 0 || vif.ch_fwd_valid !== 0)
        fail("port outputs active in reset", $sformatf("ready %b/%b done %b/%b rdata %b fwd %b",
             vif.ch_rd_ready, vif.ch_wr_ready, vif.ch_rd_done, vif.ch_wr_done, vif.ch_rdata_valid, vif.ch_fwd_valid));
      if (dfi.dfi_cmd_valid_ph0 !== 0 || dfi.dfi_cmd_valid_ph1 !== 0 || dfi.dfi_wrdata_en_ph0 !== 0 ||
          dfi.dfi_wrdata_en_ph1 !== 0 || dfi.dfi_rddata_en_ph0 !== 0 || dfi.dfi_rddata_en_ph1 !== 0 ||
          dfi.dfi_phyupd_ack !== 0 || dfi.dfi_lp_req !== 0 || dfi.dfi_dram_clk_disable !== 0)
        fail("PHY outputs active in reset", "");
    endfunction

    // Everything in flight is lost. Granules of writes already at the device stay closed.
    function void flush(longint c);
      for (int p = 0; p < 4; p++) begin
        foreach (rd_slot[p][s]) begin
          if (rd_slot[p][s] != null) begin
            rd_slot[p][s] = null;
            open_granules--;
            dropped++;
          end
        end
        if (wr_cur[p] != null) begin
          open_granules -= wr_cur[p].grans();
          dropped += wr_cur[p].grans();
        end
        foreach (wr_wait[p][i]) begin
          open_granules -= wr_wait[p][i].grans();
          dropped += wr_wait[p][i].grans();
        end
        rd_cur[p] = null;
        wr_cur[p] = null;
        rd_wait[p].delete();
        wr_wait[p].delete();
      end
      foreach (wr_pending[k]) begin
        open_granules -= wr_pending[k].size();
        dropped += wr_pending[k].size();
      end
      wr_pending.delete();
      wr_line.delete();
      rd_open.delete();
      rd_cmds.delete();
      history.delete();
      wr_open = 0;
    endfunction

    function void watch_outputs(longint c);
      int rd_count = 0;
      int wr_count = 0;

      // reads admitted in this cycle are ordered before writes admitted with them
      for (int p = 0; p < 4; p++) begin
        if (vif.ch_rd_done[p] === 1'b1) begin
          rd_count++;
          if (rd_wait[p].size() == 0) fail("ch_rd_done without a waiting read", $sformatf("port %0d", p));
          else begin
            ch_access a = rd_wait[p].pop_front();
            a.admit = c;
            for (int g = 0; g < 2; g++) begin
              bit [27:0] k = a.key(g);
              if (!a.gmask[g]) continue;
              a.expected[g] = image_of(k);
              if (wr_pending.exists(k) && wr_pending[k].size() != 0) a.source[g] = wr_pending[k][$].access;
              rd_open[k].push_back('{a, g});
            end
            if (a.gmask == 2'b11) n_two_rd++;
            if (keep_admitted) admitted.push_back(a);
            n_rd_done++;
          end
        end
      end
      for (int p = 0; p < 4; p++) begin
        if (vif.ch_wr_done[p] === 1'b1) begin
          wr_count++;
          if (wr_wait[p].size() == 0) fail("ch_wr_done without a waiting write", $sformatf("port %0d", p));
          else begin
            ch_access a = wr_wait[p].pop_front();
            a.admit = c;
            for (int g = 0; g < 2; g++) begin
              bit [27:0] k = a.key(g);
              logic [255:0] value;
              if (!a.gmask[g]) continue;
              value = image_of(k);
              for (int i = 0; i < 32; i++) if (a.strb[g][i]) value[8*i+:8] = a.data[g][8*i+:8];
              image[k] = value;
              history[k].push_back('{c, value});
              if (history[k].size() > 16) void'(history[k].pop_front());
              wr_pending[k].push_back('{a, g});
            end
            wr_line[a.line_key()].push_back(a);
            wr_open++;
            if (wr_open > wr_open_max) wr_open_max = wr_open;
            if (a.gmask == 2'b11) n_two_wr++;
            if (keep_admitted) admitted.push_back(a);
            n_wr_done++;
          end
        end
      end
      if (rd_count > 1) fail("more than one read admitted in a cycle", $sformatf("%0d", rd_count));
      if (wr_count > 1) fail("more than one write admitted in a cycle", $sformatf("%0d", wr_count));

      // device read data
      if (vif.ch_rdata_valid === 1'b1) begin
        n_dev_data++;
        read_return(c, vif.ch_rdata_port, vif.ch_rdata_slot, vif.ch_rdata_data, 0);
      end

      // Forwarded data is never stalled. Like the port, we take it into a two-entry skid
      // buffer per channel and show ready only while both entries are free, because a forward
      // can follow one cycle after the ready it saw.
      if (vif.ch_fwd_valid === 1'b1) begin
        n_fwd_data++;
        if (fwd_skid[vif.ch_fwd_port] >= 2)
          fail("forwarded data with the skid buffer full", $sformatf("port %0d", vif.ch_fwd_port));
        else fwd_skid[vif.ch_fwd_port]++;
        read_return(c, vif.ch_fwd_port, vif.ch_fwd_slot, vif.ch_fwd_data, 1);
      end
    endfunction

    // Admission to forwarded data, per port. A forwarded read is admitted when it leaves the
    // holding register, so this is the time spent in the write buffer's forward path.
    function void forward_wait(longint c, int port, ch_access a, int g);
      longint wait_cycles = c - a.admit;
      n_fwd_port[port]++;
      if (wait_cycles > max_fwd_wait[port]) max_fwd_wait[port] = wait_cycles;
      if (fwd_stall_port >= 0 && port != fwd_stall_port && c >= fwd_stall_from &&
          c < fwd_stall_until)
        n_fwd_in_stall++;
      if (a.source[g] != null && a.source[g].done[g]) n_fwd_after_write++;
    endfunction

    function void forget_open_read(ch_access a, int g);
      bit [27:0] k = a.key(g);
      if (!rd_open.exists(k)) return;
      foreach (rd_open[k][i]) begin
        if (rd_open[k][i].access == a && rd_open[k][i].gran == g) begin
          rd_open[k].delete(i);
          return;
        end
      end
    endfunction

    function void read_return(longint c, int port, int slot, logic [255:0] data, bit forwarded);
      ch_access a = rd_slot[port][slot];
      int g = rd_slot_gran[port][slot];
      bit [27:0] k;
      string path = forwarded ? "forwarded" : "device";
      if (a == null) begin
        fail("read data for a free slot", $sformatf("%s port %0d slot %0d", path, port, slot));
        return;
      end
      k = a.key(g);
      rd_slot[port][slot] = null;
      open_granules--;
      if (a.admit < 0) begin
        fail("read data before admission", a.sprint());
        return;
      end
      a.done[g] = 1;
      if (forwarded) begin
        a.forwarded[g] = 1;
        forget_open_read(a, g);
      end else a.device[g] = 1;

      // A forwarded read never enters the read queue, so an access is either forwarded whole
      // or served whole by the device.
      pdc_report::checks++;
      if (a.forwarded != 0 && a.device != 0)
        fail("read access served partly forwarded and partly by the device", a.sprint());

      pdc_report::checks++;
      if (data !== a.expected[g]) begin
        string seen = "matches no admitted state";
        if (data === dev.initial_granule(k)) seen = "matches the initial content";
        foreach (history[k][i]) if (data === history[k][i].value)
          seen = $sformatf("matches the state after the write admitted in cycle %0d", history[k][i].cycle);
        fail("read data", $sformatf("%s %s granule %0d: %s, expected %h seen %h", path,
                                    a.sprint(), g, seen, a.expected[g], data));
      end

      // age up to the RD, or up to admission for a forwarded read
      if (forwarded) begin
        longint age = a.admit - a.present;
        forward_wait(c, port, a, g);
        if (age > max_age_fwd) max_age_fwd = age;
        check_age(a, age);
      end else begin
        longint rd_cycle = -1;
        // The earliest RD after admission bounds the age from below, whichever read it served.
        if (rd_cmds.exists(k)) begin
          foreach (rd_cmds[k][i]) begin
            if (rd_cmds[k][i] >= a.admit) begin
              rd_cycle = rd_cmds[k][i];
              break;
            end
          end
        end
        if (rd_cycle < 0) fail("device read data without an RD after admission", a.sprint());
        else begin
          longint age = rd_cycle - a.present;
          if (age > max_age_rd) max_age_rd = age;
          check_age(a, age);
        end
      end
    endfunction

    function void check_age(ch_access a, longint age);
      pdc_report::checks++;
      if (age > cfg.age_cap && !a.age_flagged) begin
        a.age_flagged = 1;
        fail("age above SCHED_AGE.CAP", $sformatf("%s age %0d cap %0d", a.sprint(), age, cfg.age_cap));
      end
    endfunction

    // Writes at the device, in admission order per granule and exactly once. Two writes to one
    // line are ordered whatever their masks, so an access may only reach the device once every
    // older write to its line is wholly there.
    function void drain_device(longint c);
      while (dev.rd_log.size() != 0) begin
        dev_read_t r = dev.rd_log.pop_front();
        bit [27:0] k = pdc_dev_model::key(r.bank, r.row, r.col);
        rd_cmds[k].push_back(r.cmd_cycle);
        rd_cycles.push_back(r.cmd_cycle);
        if (rd_cmds[k].size() > 64) void'(rd_cmds[k].pop_front());
        // With more than one read of the granule open we cannot tell which one the RD served,
        // so none of them gets an exact column cycle.
        if (rd_open.exists(k) && rd_open[k].size() != 0) begin
          ch_gran_t x;
          if (rd_open[k].size() > 1)
            foreach (rd_open[k][i]) rd_open[k][i].access.col_ambiguous[rd_open[k][i].gran] = 1;
          x = rd_open[k].pop_front();
          x.access.col_cycle[x.gran] = r.cmd_cycle;
          x.access.col_exact[x.gran] = !x.access.col_ambiguous[x.gran];
        end
      end
      while (dev.wr_log.size() != 0) begin
        dev_write_t w = dev.wr_log.pop_front();
        bit [27:0] k = pdc_dev_model::key(w.bank, w.row, w.col);
        n_dev_writes++;
        wr_cycles.push_back(w.cmd_cycle);
        if (wr_pending.exists(k) && wr_pending[k].size() != 0) begin
          ch_gran_t x = wr_pending[k].pop_front();
          ch_access a = x.access;
          int g = x.gran;
          bit same = (w.mask === ~a.strb[g]);
          bit [27:0] lk = a.line_key();
          for (int i = 0; i < 32; i++) if (a.strb[g][i] && w.data[8*i+:8] !== a.data[g][8*i+:8]) same = 0;
          if (a.strb[g] == 0) n_zero_writes++;
          open_granules--;
          a.done[g] = 1;
          a.col_cycle[g] = w.cmd_cycle;
          a.col_exact[g] = 1;
          pdc_report::checks++;
          if (!same)
            fail("device write differs from the oldest admitted write", $sformatf("%s granule %0d mask %h data %h, expected strb %h data %h",
                 a.sprint(), g, w.mask, w.data, a.strb[g], a.data[g]));
          pdc_report::checks++;
          if (wr_line.exists(lk) && wr_line[lk].size() != 0 && wr_line[lk][0] != a)
            fail("write reached the device before an older write to its line had finished",
                 $sformatf("%s granule %0d at cycle %0d, older %s", a.sprint(), g, w.cmd_cycle,
                           wr_line[lk][0].sprint()));
          if (a.finished()) begin
            wr_open--;
            if (wr_line.exists(lk))
              foreach (wr_line[lk][i])
                if (wr_line[lk][i] == a) begin
                  wr_line[lk].delete(i);
                  break;
                end
          end
          if (w.cmd_cycle - a.present > max_age_wr) max_age_wr = w.cmd_cycle - a.present;
          check_age(a, w.cmd_cycle - a.present);
        end else
          fail("device write without an admitted write", $sformatf("b%0d r%0h c%0d at cycle %0d", w.bank, w.row, w.col, w.cmd_cycle));
      end
    endfunction

    // accesses that can no longer meet the cap
    function void watchdog(longint c);
      longint cap = cfg.age_cap;
      longint margin = (tm.rlph + 1) / 2 + phy.lat_max[dev.sp] + 48;
      for (int p = 0; p < 4; p++) begin
        foreach (rd_slot[p][s]) begin
          ch_access a = rd_slot[p][s];
          if (a != null && !a.age_flagged && a.present >= 0 && c - a.present > cap + margin) begin
            a.age_flagged = 1;
            fail("age above SCHED_AGE.CAP", $sformatf("%s still without data after %0d cycles", a.sprint(), c - a.present));
          end
        end
        foreach (wr_wait[p][i]) begin
          ch_access a = wr_wait[p][i];
          if (!a.age_flagged && c - a.present > cap) begin
            a.age_flagged = 1;
            fail("age above SCHED_AGE.CAP", $sformatf("%s not admitted after %0d cycles", a.sprint(), c - a.present));
          end
        end
        if (wr_cur[p] != null && wr_cur[p].present >= 0 && c - wr_cur[p].present > cap && !wr_cur[p].age_flagged) begin
          wr_cur[p].age_flagged = 1;
          fail("age above SCHED_AGE.CAP", $sformatf("%s not accepted after %0d cycles", wr_cur[p].sprint(), c - wr_cur[p].present));
        end
      end
      foreach (wr_pending[k]) begin
        foreach (wr_pending[k][i]) begin
          ch_access a = wr_pending[k][i].access;
          if (!a.age_flagged && c - a.present > cap + (tm.wlph + 1) / 2 + 8) begin
            a.age_flagged = 1;
            fail("age above SCHED_AGE.CAP", $sformatf("%s not at the device after %0d cycles", a.sprint(), c - a.present));
          end
        end
      end
    endfunction

    // move created accesses to the port queues; a barrier waits for everything before it
    function void feed(longint c);
      while (todo.size() != 0) begin
        ch_access a = todo[0];
        if (a.barrier && open_granules != 0) break;
        void'(todo.pop_front());
        a.barrier = 0;
        a.ready_at = c + a.delay;
        open_granules += a.grans();
        if (a.is_write) wr_q[a.port].push_back(a);
        else rd_q[a.port].push_back(a);
      end
    endfunction

    function int free_slot(int port, int taken);
      int start = $urandom_range(31);
      for (int i = 0; i < 32; i++) begin
        int s = (start + i) % 32;
        if (rd_slot[port][s] == null && s != taken) return s;
      end
      return -1;
    endfunction

    function bit stalled(int port, longint c);
      return port == fwd_stall_port && c >= fwd_stall_from && c < fwd_stall_until;
    endfunction

    // Requests are driven here and sampled at the next rising edge together with the ready
    // seen now, so a request with ready high is taken at that edge. A read is presented only
    // once every granule of it holds a slot.
    function void drive(longint c);
      for (int p = 0; p < 4; p++) begin
        // reads
        if (rd_cur[p] == null && rd_q[p].size() != 0 && c >= rd_q[p][0].ready_at &&
            (rd_q[p][0].delay != 0 || $urandom_range(99) >= gap_pct)) begin
          ch_access a = rd_q[p][0];
          int s0 = a.gmask[0] ? free_slot(p, -1) : -2;
          int s1 = a.gmask[1] ? free_slot(p, s0) : -2;
          if (s0 != -1 && s1 != -1) begin
            void'(rd_q[p].pop_front());
            rd_cur[p] = a;
            a.slot[0] = (s0 >= 0) ? s0 : $urandom_range(31);
            a.slot[1] = (s1 >= 0) ? s1 : $urandom_range(31);
            a.present = c + 1;
            for (int g = 0; g < 2; g++) begin
              if (!a.gmask[g]) continue;
              rd_slot[p][a.slot[g]] = a;
              rd_slot_gran[p][a.slot[g]] = g;
            end
          end
        end
        vif.ch_rd_valid[p] = rd_cur[p] != null;
        vif.ch_rd_disp[p] = cfg.disp_ports[p];
        if (rd_cur[p] != null) begin
          vif.ch_rd_bank[4*p+:4] = rd_cur[p].bank;
          vif.ch_rd_row[18*p+:18] = rd_cur[p].row;
          vif.ch_rd_line[5*p+:5] = rd_cur[p].line;
          vif.ch_rd_gmask[2*p+:2] = rd_cur[p].gmask;
          vif.ch_rd_slot[10*p+:10] = {5'(rd_cur[p].slot[1]), 5'(rd_cur[p].slot[0])};
          vif.ch_rd_urg[2*p+:2] = rd_cur[p].urg;
          if (vif.ch_rd_ready[p] === 1'b1) begin
            rd_cur[p].accept = c + 1;
            rd_wait[p].push_back(rd_cur[p]);
            rd_cur[p] = null;
          end
        end else begin
          vif.ch_rd_bank[4*p+:4] = $urandom();
          vif.ch_rd_row[18*p+:18] = $urandom();
          vif.ch_rd_line[5*p+:5] = $urandom();
          vif.ch_rd_gmask[2*p+:2] = $urandom();
          vif.ch_rd_slot[10*p+:10] = $urandom();
        end

        // writes
        if (wr_cur[p] == null && wr_q[p].size() != 0 && c >= wr_q[p][0].ready_at &&
            (wr_q[p][0].delay != 0 || $urandom_range(99) >= gap_pct)) begin
          wr_cur[p] = wr_q[p].pop_front();
          wr_cur[p].present = c + 1;
        end
        vif.ch_wr_valid[p] = wr_cur[p] != null;
        if (wr_cur[p] != null) begin
          vif.ch_wr_bank[4*p+:4] = wr_cur[p].bank;
          vif.ch_wr_row[18*p+:18] = wr_cur[p].row;
          vif.ch_wr_line[5*p+:5] = wr_cur[p].line;
          vif.ch_wr_gmask[2*p+:2] = wr_cur[p].gmask;
          for (int g = 0; g < 2; g++) begin
            vif.ch_wr_data[512*p+256*g+:256] = wr_cur[p].data[g];
            vif.ch_wr_strb[64*p+32*g+:32] = wr_cur[p].strb[g];
          end
          vif.ch_wr_urg[2*p+:2] = wr_cur[p].urg;
          if (vif.ch_wr_ready[p] === 1'b1) begin
            wr_cur[p].accept = c + 1;
            wr_wait[p].push_back(wr_cur[p]);
            wr_cur[p] = null;
          end
        end else begin
          vif.ch_wr_bank[4*p+:4] = $urandom();
          vif.ch_wr_line[5*p+:5] = $urandom();
          vif.ch_wr_gmask[2*p+:2] = $urandom();
          vif.ch_wr_data[512*p+:512] = random_line();
        end

        // skid buffer drains when the port is free, and a stalled port does not drain
        if (fwd_skid[p] != 0 && $urandom_range(99) >= fwd_bp_pct && !stalled(p, c)) fwd_skid[p]--;
        vif.ch_fwd_ready[p] = fwd_skid[p] == 0;
      end
    endfunction

    // idle values of everything the bench drives
    function void drive_idle();
      vif.ch_rd_valid = 0;
      vif.ch_wr_valid = 0;
      vif.ch_rd_bank = '0;
      vif.ch_rd_row = '0;
      vif.ch_rd_line = '0;
      vif.ch_rd_gmask = '0;
      vif.ch_rd_slot = '0;
      vif.ch_rd_urg = '0;
      vif.ch_rd_disp = '0;
      vif.ch_wr_bank = '0;
      vif.ch_wr_row = '0;
      vif.ch_wr_line = '0;
      vif.ch_wr_gmask = '0;
      vif.ch_wr_data = '0;
      vif.ch_wr_strb = '0;
      vif.ch_wr_urg = '0;
      vif.ch_fwd_ready = '1;
      vif.qos_over = '0;
      vif.ch_init_done = 0;
      vif.ch_deep_sleep_req = 0;
      vif.ch_sr_req = 0;
      vif.gseq_req = 0;
      vif.gseq_freq = 0;
      vif.gseq_own = 0;
      vif.gseq_cmd_valid = 0;
      vif.gseq_cmd_op = '0;
      vif.gseq_cmd_bank = '0;
      vif.gseq_cmd_arg = '0;
      vif.gseq_stop = 0;
      vif.pseq_req = 0;
      vif.pseq_cmd_valid = 0;
      vif.pseq_cmd_op = '0;
      vif.pseq_cmd_bank = '0;
      vif.pseq_cmd_arg = '0;
      vif.ch_mr4_valid = 0;
      vif.ch_mr4_code = '0;
      for (int p = 0; p < 4; p++) fwd_skid[p] = 0;
      vif.rst_n = 0;
    endfunction

    task run();
      forever begin
        @(negedge vif.clk);
        step();
      end
    endtask

    // wait until every granule is done, or fail after the limit
    task drain();
      longint start = dfi.cycle;
      while (!complete() && dfi.cycle - start < drain_limit) @(negedge vif.clk);
      if (!complete()) begin
        int reads = 0, writes = 0;
        for (int p = 0; p < 4; p++) foreach (rd_slot[p][s]) if (rd_slot[p][s] != null) reads++;
        foreach (wr_pending[k]) writes += wr_pending[k].size();
        fail("hang", $sformatf("%0d granules open after %0d cycles (%0d accesses to create, %0d read granules without data, %0d admitted write granules not at the device)",
                               open_granules, drain_limit, todo.size(), reads, writes));
        for (int p = 0; p < 4; p++) begin
          if (rd_cur[p] != null) $display("  read waiting for ready: %s", rd_cur[p].sprint());
          if (wr_cur[p] != null) $display("  write waiting for ready: %s", wr_cur[p].sprint());
          foreach (rd_wait[p][i]) $display("  read waiting for admission: %s", rd_wait[p][i].sprint());
          foreach (wr_wait[p][i]) $display("  write waiting for admission: %s", wr_wait[p][i].sprint());
        end
      end
      repeat (50) @(negedge vif.clk);
    endtask

    // first index in a sorted list of cycles at or after a cycle
    static function int lower_bound(ref longint list[$], input longint cycle);
      int lo = 0, hi = list.size();
      while (lo < hi) begin
        int mid = (lo + hi) / 2;
        if (list[mid] < cycle) lo = mid + 1;
        else hi = mid;
      end
      return lo;
    endfunction

    // The two columns of an entry go to one bank with no column of the other direction
    // between them, and the second goes as soon as the device allows it. That is tCCD_L after
    // the first, or tCCD_L or tCCD_S after a column of this direction sent between them, and
    // for an MWR also tCCDMW after the last MWR to the bank, which may belong to another entry
    // and may have gone before the first column. Each spacing is rounded up to whole cycles,
    // and we allow one more cycle for the phase and one for the pick. Reads whose RD could
    // belong to more than one admitted read of the granule are left out.
    function void check_entry_pairs();
      dev_cmd_t cols[$];
      int col_at[longint];
      int checked = 0, late = 0, crossed = 0, held_mwr = 0, same_group = 0;
      if (!dev.log_cmds) begin
        fail("entry pairs not checked", "the device command log is off");
        return;
      end
      foreach (dev.cmd_log[i])
        if (pdc_dev_model::is_column(dev.cmd_log[i].op) && dev.cmd_log[i].op != PDC_OP_CAS &&
            dev.cmd_log[i].op != PDC_OP_MRR) begin
          col_at[dev.cmd_log[i].clock >> 1] = cols.size();
          cols.push_back(dev.cmd_log[i]);
        end
      rd_cycles.sort();
      wr_cycles.sort();
      foreach (admitted[i]) begin
        ch_access a = admitted[i];
        longint first, second, other_at, bound;
        int first_at, second_at, other;
        string reason;
        if (a.gmask != 2'b11 || a.col_cycle[0] < 0 || a.col_cycle[1] < 0) continue;
        if (!a.col_exact[0] || !a.col_exact[1] || a.forwarded != 0) continue;
        first = (a.col_cycle[0] < a.col_cycle[1]) ? a.col_cycle[0] : a.col_cycle[1];
        second = (a.col_cycle[0] < a.col_cycle[1]) ? a.col_cycle[1] : a.col_cycle[0];
        if (!col_at.exists(first) || !col_at.exists(second)) begin
          fail("column of an entry missing from the device command log",
               $sformatf("%s columns at cycles %0d and %0d", a.sprint(), first, second));
          continue;
        end
        first_at = col_at[first];
        second_at = col_at[second];
        checked++;

        // earliest cycle of the second column from the commands sent before it
        bound = first + (tm.tccdl + 1) / 2;
        reason = "tCCD_L after the first column";
        for (int j = first_at + 1; j < second_at; j++) begin
          bit same = cols[j].bank >> 2 == cols[second_at].bank >> 2;
          longint at = (cols[j].clock >> 1) + ((same ? tm.tccdl : tm.tccds) + 1) / 2;
          if ((cols[j].op == PDC_OP_RD) != (cols[second_at].op == PDC_OP_RD)) continue;
          if (same) same_group++;
          if (at > bound) begin
            bound = at;
            reason = $sformatf("%s after the column at cycle %0d", same ? "tCCD_L" : "tCCD_S",
                               cols[j].clock >> 1);
          end
        end
        // The last MWR to the bank counts even when the second column went some clocks after
        // its tCCDMW, so the window reaches back past the limit that the check allows.
        if (cols[second_at].op == PDC_OP_MWR) begin
          for (int j = second_at - 1;
               j >= 0 && cols[j].clock + tm.tccdmw + 8 >= cols[second_at].clock; j--) begin
            longint at = (cols[j].clock >> 1) + (tm.tccdmw + 1) / 2;
            if (cols[j].op != PDC_OP_MWR || cols[j].bank != cols[second_at].bank) continue;
            if (at > bound) begin
              bound = at;
              reason = $sformatf("tCCDMW after the MWR at cycle %0d", cols[j].clock >> 1);
              if (j != first_at) held_mwr++;
            end
            break;
          end
        end

        if (second > bound + 2) begin
          late++;
          if (pair_spacing_strict && late <= 10)
            fail("second column of an entry later than the device timing allows",
                 $sformatf("%s columns at cycles %0d and %0d, legal from cycle %0d (%s), limit %0d%s",
                           a.sprint(), first, second, bound, reason, bound + 2,
                           a.is_write ? $sformatf(", full strobes %b%b", a.strb[1] == '1,
                                                  a.strb[0] == '1) : ""));
        end

        if (a.is_write) begin
          other = lower_bound(rd_cycles, first + 1);
          other_at = (other < rd_cycles.size()) ? rd_cycles[other] : FOREVER_CLOCK;
        end else begin
          other = lower_bound(wr_cycles, first + 1);
          other_at = (other < wr_cycles.size()) ? wr_cycles[other] : FOREVER_CLOCK;
        end
        if (other_at < second) begin
          crossed++;
          if (crossed <= 10)
            fail("column of the other direction between the two columns of an entry",
                 $sformatf("%s columns at cycles %0d and %0d, %s at cycle %0d", a.sprint(),
                           first, second, a.is_write ? "RD" : "WR", other_at));
        end
      end
      $display("two-column entries checked %0d: second column late %0d, other direction between %0d, held by the MWR of another entry %0d, columns of the same bank group between %0d",
               checked, late, crossed, held_mwr, same_group);
      if (!pair_spacing_strict && late != 0)
        $display("late second columns are counted here, not checked");
      pdc_report::check(checked > 0, name, "no two-column entry checked", "");
    endfunction

    function void report();
      $display("%s: reads admitted %0d (%0d of two granules, device data %0d, forwarded %0d), writes admitted %0d (%0d of two granules), device writes %0d (%0d with every byte masked)",
               name, n_rd_done, n_two_rd, n_dev_data, n_fwd_data, n_wr_done, n_two_wr,
               n_dev_writes, n_zero_writes);
      $display("%s: max age read %0d, forwarded %0d, write %0d (cap %0d)", name, max_age_rd,
               max_age_fwd, max_age_wr, cfg.age_cap);
      $display("%s: forwards per port %0d/%0d/%0d/%0d, longest forward wait %0d/%0d/%0d/%0d cycles",
               name, n_fwd_port[0], n_fwd_port[1], n_fwd_port[2], n_fwd_port[3],
               max_fwd_wait[0], max_fwd_wait[1], max_fwd_wait[2], max_fwd_wait[3]);
    endfunction
  endclass

  // one change of direction in the column stream
  typedef struct {
    longint first_old;
    longint last_old;
    longint first_new;
    bit write;
    longint earliest;
    longint row_ready;
  } ch_change_t;

  typedef struct {
    longint clock;
    int bank;
    int row;
  } ch_row_cmd_t;

  typedef struct {
    longint clock;
    int bank;
    bit write;
  } ch_column_t;

  // a PREPB and the last column command to its row before it
  typedef struct {
    longint clock;
    int bank;
    longint last_column;
    int row;
  } ch_close_t;

  // Row-command checks around direction changes, from the device's command log. Clocks are
  // nCK while admission times are controller cycles.
  class ch_turn_check;
    pdc_dev_model dev;
    pdc_timing tm;
    ch_access accesses[$];
    longint window_from;
    longint window_to;
    int max_print = 10;

    longint issued[bit [28:0]];
    longint row_done[bit [22:0]];
    ch_change_t changes[$];
    ch_row_cmd_t acts[$];
    ch_column_t columns[$];
    ch_close_t closes[$];
    ch_row_cmd_t refreshes[$];
    longint others[$];

    // replay state
    bit open[16];
    int open_row[16];
    longint act2_at[16];
    longint ap_at[16];
    longint last_column[16];
    longint rd_bg[4];
    longint wr_bg[4];
    longint rd_any;

    function new(pdc_dev_model dev, pdc_timing tm);
      this.dev = dev;
      this.tm = tm;
    endfunction

    static function bit [28:0] key(bit write, int bank, int row, int col);
      return {write, pdc_dev_model::key(bank, row, col)};
    endfunction

    // clock of the last column of an access
    function longint issue_of(ch_access a);
      longint last = NEVER;
      for (int g = 0; g < 2; g++) begin
        bit [28:0] k = key(a.is_write, a.bank, a.row, a.col(g));
        if (!a.gmask[g]) continue;
        if (!issued.exists(k)) return FOREVER_CLOCK;
        if (issued[k] > last) last = issued[k];
      end
      return last;
    endfunction

    // the last column command of the accesses of one row and direction
    function void index_rows();
      foreach (accesses[i]) begin
        ch_access x = accesses[i];
        bit [22:0] k = {x.is_write, 4'(x.bank), 18'(x.row)};
        longint at = issue_of(x);
        if (!row_done.exists(k) || row_done[k] < at) row_done[k] = at;
      end
    endfunction

    function bit served_from(bit write, int bank, int row, longint clock);
      bit [22:0] k = {write, 4'(bank), 18'(row)};
      return row_done.exists(k) && row_done[k] >= clock;
    endfunction

    // rows to open ahead, the data-bus gap plus tRCD at tRRD spacing
    function int rows_ahead(bit write);
      int gap = write ? tm.trtw + tm.wlph - tm.rlph - 2 : tm.twtrl + tm.rlph - tm.wlph - 2;
      return (gap + tm.trcd + tm.trrd - 1) / tm.trrd;
    endfunction

    function longint column_ready(bit write, int g);
      longint ready = NEVER;
      for (int h = 0; h < 4; h++) begin
        bit same = h == g;
        longint from_rd = write ? rd_any + tm.trtw : rd_bg[h] + (same ? tm.tccdl : tm.tccds);
        longint from_wr = wr_bg[h] + (write ? (same ? tm.tccdl : tm.tccds)
                                            : (same ? tm.twtrl : tm.twtrs));
        if (from_rd > ready) ready = from_rd;
        if (from_wr > ready) ready = from_wr;
      end
      return ready;
    endfunction

    // earliest new-direction column command to a row open past tRCD
    function void first_column(bit write, longint last_old, longint first_new,
                               output longint earliest, output longint row_ready);
      earliest = FOREVER_CLOCK;
      row_ready = FOREVER_CLOCK;
      for (int g = 0; g < 4; g++) begin
        longint ready = column_ready(write, g);
        if (ready <= last_old) ready = last_old + 1;
        if (ready < earliest) earliest = ready;
        foreach (accesses[i]) begin
          ch_access x = accesses[i];
          longint at;
          if (x.is_write != write || x.bank >> 2 != g || x.admit < 0) continue;
          if (2 * x.admit >= ready || issue_of(x) < first_new) continue;
          if (!open[x.bank] || open_row[x.bank] != x.row || ap_at[x.bank] <= ready) continue;
          at = act2_at[x.bank] + tm.trcd;
          if (at < ready) at = ready;
          if (at < row_ready) row_ready = at;
        end
      end
    endfunction

    function void replay();
      int dir = -1;
      longint first_old = 0, last_old = 0, batch_start = 0;
      foreach (open[b]) begin
        open[b] = 0;
        act2_at[b] = NEVER;
        ap_at[b] = FOREVER_CLOCK;
        last_column[b] = NEVER;
      end
      foreach (rd_bg[g]) begin
        rd_bg[g] = NEVER;
        wr_bg[g] = NEVER;
      end
      rd_any = NEVER;

      foreach (dev.cmd_log[i]) begin
        dev_cmd_t cmd = dev.cmd_log[i];
        longint k = cmd.clock;
        int b = cmd.bank;
        foreach (open[a]) begin
          if (ap_at[a] <= k) begin
            open[a] = 0;
            ap_at[a] = FOREVER_CLOCK;
          end
        end
        case (cmd.op)
          PDC_OP_ACT1: acts.push_back('{k, b, cmd.row});
          PDC_OP_ACT2: begin
            open[b] = 1;
            open_row[b] = cmd.row;
            act2_at[b] = k;
          end
          PDC_OP_PREPB: begin
            if (open[b] && last_column[b] > act2_at[b])
              closes.push_back('{k, b, last_column[b], open_row[b]});
            else if (open[b]) closes.push_back('{k, b, NEVER, open_row[b]});
            open[b] = 0;
          end
          PDC_OP_RD, PDC_OP_WR, PDC_OP_MWR: begin
            bit write = cmd.op != PDC_OP_RD;
            if (dir >= 0 && dir != int'(write)) begin
              ch_change_t change;
              change.first_old = batch_start;
              change.last_old = last_old;
              change.first_new = k;
              change.write = write;
              first_column(write, last_old, k, change.earliest, change.row_ready);
              changes.push_back(change);
            end
            if (dir != int'(write)) batch_start = k;
            dir = write;
            last_old = k;
            columns.push_back('{k, b, write});
            last_column[b] = k;
            issued[key(write, b, open_row[b], cmd.col)] = k;
            if (write) wr_bg[b >> 2] = k;
            else begin
              rd_bg[b >> 2] = k;
              rd_any = k;
            end
            if (cmd.ap) ap_at[b] = k + (write ? tm.twrpre : tm.trtp);
          end
          PDC_OP_REFPB: begin
            refreshes.push_back('{k, b, 0});
            if (cmd.ap) refreshes.push_back('{k, b ^ 8, 0});
            others.push_back(k);
          end
          default: if (!pdc_dev_model::is_column(cmd.op)) begin
            others.push_back(k);
            if (cmd.op == PDC_OP_PREAB) foreach (open[a]) open[a] = 0;
          end
        endcase
      end
    endfunction

    function bit disturbed(longint from, longint to);
      foreach (others[i]) if (others[i] >= from && others[i] <= to) return 1;
      return 0;
    endfunction

    // Rows opened ahead and the first column command of each new batch. A bank that the old
    // batch still uses once the first early ACT is due cannot open in time, so we do not
    // expect it.
    function void check_ahead();
      int checked[2] = '{0, 0};
      int short_rows[2] = '{0, 0};
      int late[2] = '{0, 0};
      int no_row[2] = '{0, 0};
      int skipped = 0, printed = 0;
      longint ahead_sum[2] = '{0, 0};
      longint expected_sum[2] = '{0, 0};
      string kind[2] = '{"WR to RD", "RD to WR"};
      foreach (changes[i]) begin
        ch_change_t change = changes[i];
        bit write = change.write;
        int wanted = rows_ahead(write);
        longint start = change.first_new - wanted * tm.trrd - tm.trcd;
        bit banks_queued[16];
        bit banks_opened[16];
        bit banks_busy[16];
        int queued = 0, opened = 0, expected;
        if (change.first_new < 2 * window_from || change.first_new > 2 * window_to) continue;
        if (disturbed(start, change.first_new)) begin
          skipped++;
          continue;
        end
        checked[write]++;
        foreach (banks_queued[b]) begin
          banks_queued[b] = 0;
          banks_opened[b] = 0;
          banks_busy[b] = 0;
        end
        foreach (columns[j])
          if (columns[j].clock >= start && columns[j].clock <= change.last_old &&
              columns[j].write != write)
            banks_busy[columns[j].bank] = 1;

        // banks of the next direction's rows queued in time, and those opened ahead
        foreach (accesses[j]) begin
          ch_access x = accesses[j];
          if (x.is_write != write || x.admit < 0 || 2 * x.admit > start) continue;
          if (issue_of(x) < change.first_new || banks_busy[x.bank]) continue;
          banks_queued[x.bank] = 1;
        end
        foreach (acts[j]) begin
          if (acts[j].clock < change.first_old) continue;
          if (acts[j].clock >= change.first_new) break;
          if (served_from(write, acts[j].bank, acts[j].row, change.first_new))
            banks_opened[acts[j].bank] = 1;
        end
        foreach (banks_queued[b]) begin
          queued += banks_queued[b];
          opened += banks_opened[b];
        end
        expected = queued < wanted ? queued : wanted;
        ahead_sum[write] += opened;
        expected_sum[write] += expected;
        if (opened < expected) begin
          short_rows[write]++;
          if (printed++ < max_print)
            pdc_report::error("tb", "too few next-direction rows opened before the change",
                              $sformatf("%s at cycle %0d: %0d rows opened ahead, expected %0d",
                                        kind[write], change.first_new >> 1, opened, expected));
        end

        // first column command of the new batch
        if (change.row_ready == FOREVER_CLOCK) no_row[write]++;
        else if (change.first_new > change.row_ready) begin
          late[write]++;
          if (printed++ < max_print)
            pdc_report::error("tb", "first column command after the change later than the timing allows",
                              $sformatf("%s: last old column clock %0d, first new clock %0d, expected %0d (protocol minimum %0d nCK)",
                                        kind[write], change.last_old, change.first_new,
                                        change.row_ready, change.earliest - change.last_old));
        end
      end
      for (int d = 0; d < 2; d++)
        $display("%s changes checked %0d: rows opened ahead %0d against %0d expected (wanted %0d per change), too few %0d, first column late %0d, no row ready %0d",
                 kind[d], checked[d], ahead_sum[d], expected_sum[d], rows_ahead(d), short_rows[d],
                 late[d], no_row[d]);
      $display("changes left out near refresh or maintenance %0d", skipped);
      pdc_report::check(checked[0] >= 10 && checked[1] >= 10, "tb", "too few changes checked",
                        $sformatf("%0d and %0d", checked[0], checked[1]));
    endfunction

    // No PREPB where the last hit could have carried the auto-precharge. The miss must be
    // admitted four cycles before that hit, to leave the scheduler its own latency.
    function void check_autoprecharge();
      int failed = 0, no_column = 0, refresh = 0, hits_left = 0, no_miss = 0;
      foreach (closes[i]) begin
        ch_close_t close = closes[i];
        bit refreshed = 0, left = 0, miss = 0;
        longint next_act = FOREVER_CLOCK;
        if (close.clock < 2 * window_from || close.clock > 2 * window_to) continue;
        if (close.last_column == NEVER) begin
          no_column++;
          continue;
        end
        foreach (acts[j]) begin
          if (acts[j].clock > close.clock && acts[j].bank == close.bank) begin
            next_act = acts[j].clock;
            break;
          end
        end
        foreach (refreshes[j])
          if (refreshes[j].bank == close.bank && refreshes[j].clock > close.clock &&
              refreshes[j].clock < next_act)
            refreshed = 1;
        if (refreshed) begin
          refresh++;
          continue;
        end
        foreach (accesses[j]) begin
          ch_access x = accesses[j];
          longint at;
          if (x.bank != close.bank || x.admit < 0) continue;
          at = issue_of(x);
          if (at <= close.last_column || 2 * x.admit > close.last_column) continue;
          if (x.row == close.row) left = 1;
          else if (2 * x.admit + 8 <= close.last_column) miss = 1;
        end
        if (left) begin
          hits_left++;
          continue;
        end
        if (!miss) begin
          no_miss++;
          continue;
        end
        failed++;
        if (failed <= max_print)
          pdc_report::error("tb", "PREPB where the last hit could carry auto-precharge",
                            $sformatf("PREPB bank %0d at cycle %0d phase %0d, last column command to row %h at cycle %0d phase %0d with a miss queued",
                                      close.bank, close.clock >> 1, close.clock & 1, close.row,
                                      close.last_column >> 1, close.last_column & 1));
      end
      $display("PREPB in the window: with a miss queued at the last hit %0d, no miss queued %0d, hits of the row left %0d, before a refresh %0d, no column since the ACT %0d",
               failed, no_miss, hits_left, refresh, no_column);
      $display("auto-precharges %0d, PREPB %0d over the whole run", dev.ap_count,
               dev.op_count[PDC_OP_PREPB]);
    endfunction
  endclass

endpackage
