// Top-level agents, reference model and monitors of pdc_top
package pdc_top_pkg;

  import pdc_tb_pkg::*;
  import pdc_dev_pkg::*;
  import pdc_phy_pkg::*;

  localparam longint FOREVER = 64'sh3fff_ffff_ffff_ffff;

  // Consecutive beats in one granule make one granule access, the later beat winning per byte.
  // A WRAP burst that comes back into its first granule accesses it again, a FIXED write is one
  // granule write, and a FIXED read reads its granule once per beat.
  typedef struct {
    logic [28:0] g;
    logic [255:0] data;
    logic [31:0] strb;
  } piece_t;

  // beat and lane arithmetic of one burst
  class pdc_burst;
    int port;
    bit write;
    logic [7:0] id;
    logic [33:0] addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    logic lock;
    logic [3:0] qos;
    logic [255:0] wdata[];
    logic [31:0] wstrb[];
    logic [1:0] resp;

    longint t_valid = -1;
    longint t_accept = -1;
    longint t_done = -1;
    int beats_done;
    int w_sent;
    longint w_time[$];
    int seq;
    int tag;
    bit display;
    bit forwarded;

    function int nbytes();
      return 1 << size;
    endfunction

    function logic [33:0] beat_addr(int i);
      logic [33:0] aligned = addr & ~34'(nbytes() - 1);
      case (burst)
        PDC_BURST_FIXED: return addr;
        PDC_BURST_WRAP: begin
          longint wrap = longint'(nbytes()) * (len + 1);
          longint lower = (longint'(addr) / wrap) * wrap;
          return 34'(lower + (longint'(addr) - lower + longint'(i) * nbytes()) % wrap);
        end
        default: return (i == 0) ? addr : 34'(aligned + longint'(i) * nbytes());
      endcase
    endfunction

    // byte lanes of beat i on the 32-byte bus
    function void lanes(int i, output int lo, output int hi);
      logic [33:0] a = beat_addr(i);
      lo = a[4:0];
      hi = int'((a | 34'(nbytes() - 1)) & 34'd31);
    endfunction

    function logic [1:0] expected_resp(int capacity_mib);
      longint last;
      if (size > 5 || burst == 2'd3) return PDC_RESP_SLVERR;
      if (burst == PDC_BURST_WRAP) begin
        if (!(len == 1 || len == 3 || len == 7 || len == 15)) return PDC_RESP_SLVERR;
        if ((addr & 34'(nbytes() - 1)) != 0) return PDC_RESP_SLVERR;
      end
      if (burst == PDC_BURST_FIXED && len > 15) return PDC_RESP_SLVERR;
      if (burst == PDC_BURST_INCR) begin
        last = longint'(addr & ~34'(nbytes() - 1)) + longint'(len + 1) * nbytes() - 1;
        if ((longint'(addr) >> 12) != (last >> 12)) return PDC_RESP_SLVERR;
      end
      if (longint'(addr) >= (longint'(capacity_mib) << 20)) return PDC_RESP_DECERR;
      return PDC_RESP_OKAY;
    endfunction

    // granules touched, in first-touch order
    function void granules(ref logic [28:0] list[$]);
      bit seen[logic [28:0]];
      list.delete();
      for (int i = 0; i <= len; i++) begin
        logic [28:0] g = beat_addr(i) >> 5;
        if (!seen.exists(g)) begin
          seen[g] = 1;
          list.push_back(g);
        end
      end
    endfunction

    function void pieces(ref piece_t list[$]);
      list.delete();
      for (int i = 0; i <= len; i++) begin
        int lo, hi;
        logic [28:0] g = beat_addr(i) >> 5;
        lanes(i, lo, hi);
        if (i == 0 || g != list[$].g || (!write && burst == PDC_BURST_FIXED)) begin
          piece_t piece;
          piece.g = g;
          piece.data = '0;
          piece.strb = '0;
          list.push_back(piece);
        end
        if (write) begin
          for (int lane = lo; lane <= hi; lane++) begin
            if (wstrb[i][lane]) begin
              list[$].data[8*lane+:8] = wdata[i][8*lane+:8];
              list[$].strb[lane] = 1'b1;
            end
          end
        end
      end
    endfunction

    function string sprint();
      return $sformatf("p%0d %s id %0h addr %h len %0d size %0d burst %0d resp %0d", port,
                       write ? "W" : "R", id, addr, len, size, burst, resp);
    endfunction
  endclass

  // one write granule as the reference model keeps it
  typedef struct {
    int port;
    longint order;
    longint aw_time;
    longint b_time;
    logic [255:0] data;
    logic [31:0] strb;
    int tag;
  } wrec_t;

  typedef struct {
    logic [255:0] data;
    logic [31:0] strb;
    longint b_time;
    int tag;
  } dev_expect_t;

  typedef struct {
    longint start;
    int tag;
    bit flagged;
    int port;
    longint seq;
    longint split;
    longint key;
    pdc_burst burst;
    int last_beat;
  } age_entry_t;

  typedef struct {
    int ch;
    int bank;
    int row;
    int col;
  } dev_addr_t;

  // address map of the specification
  class pdc_map;
    pdc_config cfg;

    function new(pdc_config cfg);
      this.cfg = cfg;
    endfunction

    function dev_addr_t locate(logic [33:0] a);
      dev_addr_t d;
      int k = 6 + cfg.ch_bit;
      logic [32:0] local_addr;
      logic [17:0] row;
      logic [1:0] bg, ba;
      d.ch = a[k];
      local_addr = 33'(((a >> (k + 1)) << k) | (a & ((34'd1 << k) - 1)));
      row = local_addr[32:15];
      bg = local_addr[7:6] ^ {^(row & 18'(cfg.bg_hash1)), ^(row & 18'(cfg.bg_hash0))};
      ba = local_addr[14:13] ^ {^(row & 18'(cfg.ba_hash1)), ^(row & 18'(cfg.ba_hash0))};
      d.row = row;
      d.col = {local_addr[12:8], local_addr[5]};
      d.bank = {bg, ba};
      return d;
    endfunction

    function longint dev_key(dev_addr_t d);
      return (longint'(d.ch) << 28) | longint'(pdc_dev_model::key(d.bank, d.row, d.col));
    endfunction
  endclass

  // Reference model and scoreboard. Each byte of a read may return the last value completed
  // before its AR or any value of a write that was outstanding in its window.
  class pdc_scoreboard;
    pdc_map map;
    pdc_dev_model dev[2];
    string name = "scoreboard";

    wrec_t recs[logic [28:0]][$];
    logic [255:0] base[logic [28:0]];
    logic [28:0] dkey_granule[longint];
    dev_expect_t dev_expect[longint][$];
    longint rd_cover[logic [28:0]][$];
    longint last_device_read[longint];
    longint order_count;
    bit watching;
    logic [28:0] watch_granule;
    string burst_text[int];

    // statistics for coverage
    int read_beats, write_granules, reads_checked;
    int hit_new_value, hit_old_value, hit_choice;
    int hit_merge;
    int device_writes;

    function new(pdc_map map, pdc_dev_model dev0, pdc_dev_model dev1);
      this.map = map;
      dev[0] = dev0;
      dev[1] = dev1;
    endfunction

    function logic [255:0] base_value(logic [28:0] g);
      dev_addr_t d;
      if (base.exists(g)) return base[g];
      d = map.locate({g, 5'b0});
      return dev[d.ch].initial_granule(pdc_dev_model::key(d.bank, d.row, d.col));
    endfunction

    function void remember(logic [28:0] g);
      longint k = map.dev_key(map.locate({g, 5'b0}));
      dkey_granule[k] = g;
    endfunction

    // b definitely follows a in admission order
    static function bit after(wrec_t a, wrec_t b);
      return a.b_time < b.aw_time || (a.port == b.port && a.order < b.order);
    endfunction

    // write burst accepted: granule records and device expectations
    function void write_accepted(pdc_burst b, longint now);
      piece_t list[$];
      if (b.resp != PDC_RESP_OKAY) return;
      b.pieces(list);
      burst_text[b.tag] = $sformatf("%s accepted %0d", b.sprint(), now);
      foreach (list[i]) begin
        wrec_t r;
        dev_expect_t e;
        logic [28:0] g = list[i].g;
        longint k = map.dev_key(map.locate({g, 5'b0}));
        r.port = b.port;
        r.order = order_count++;
        r.aw_time = now;
        r.b_time = FOREVER;
        r.data = list[i].data;
        r.strb = list[i].strb;
        r.tag = b.tag;
        if (watching && g == watch_granule)
          $display("[%0d] watch: AW %s strobes %h", now, b.sprint(), r.strb);
        remember(g);
        recs[g].push_back(r);
        e.data = r.data;
        e.strb = r.strb;
        e.b_time = FOREVER;
        e.tag = b.tag;
        dev_expect[k].push_back(e);
        write_granules++;
      end
    endfunction

    function void write_done(pdc_burst b, longint now, longint oldest_read);
      logic [28:0] list[$];
      if (b.resp != PDC_RESP_OKAY) return;
      b.granules(list);
      foreach (list[i]) begin
        logic [28:0] g = list[i];
        longint k = map.dev_key(map.locate({g, 5'b0}));
        foreach (recs[g][j]) if (recs[g][j].tag == b.tag) recs[g][j].b_time = now;
        if (watching && g == watch_granule) $display("[%0d] watch: B %s", now, b.sprint());
        foreach (dev_expect[k][j]) if (dev_expect[k][j].tag == b.tag) dev_expect[k][j].b_time = now;
        prune(g, oldest_read);
      end
    endfunction

    // Drop records that no read, present or future, can return any more.
    function void prune(logic [28:0] g, longint oldest_read);
      wrec_t keep[$];
      foreach (recs[g][i]) begin
        logic [31:0] covered = '0;
        foreach (recs[g][j])
          if (recs[g][j].b_time < oldest_read && after(recs[g][i], recs[g][j]))
            covered |= recs[g][j].strb;
        if ((recs[g][i].strb & ~covered) != 0) keep.push_back(recs[g][i]);
      end
      recs[g] = keep;
    endfunction

    function void read_accepted(pdc_burst b, longint now);
      logic [28:0] list[$];
      if (b.resp != PDC_RESP_OKAY) return;
      b.granules(list);
      foreach (list[i]) begin
        remember(list[i]);
        if (watching && list[i] == watch_granule) $display("[%0d] watch: AR %s", now, b.sprint());
        rd_cover[list[i]].push_back(now);
      end
    endfunction

    function void read_done(pdc_burst b);
      logic [28:0] list[$];
      if (b.resp != PDC_RESP_OKAY) return;
      b.granules(list);
      foreach (list[i]) begin
        foreach (rd_cover[list[i]][j]) begin
          if (rd_cover[list[i]][j] == b.t_accept) begin
            rd_cover[list[i]].delete(j);
            break;
          end
        end
        if (rd_cover[list[i]].size() == 0) rd_cover.delete(list[i]);
      end
    endfunction

    // One R beat. Lanes of the beat carry allowed bytes, other lanes are zero.
    function void check_beat(pdc_burst b, int beat, logic [255:0] rdata, logic [1:0] rresp,
                             longint now);
      int lo, hi;
      logic [28:0] g;
      logic [255:0] old;
      read_beats++;
      pdc_report::check(rresp == b.resp, name, "R response",
                        $sformatf("%s beat %0d: resp %0d", b.sprint(), beat, rresp));
      if (b.resp != PDC_RESP_OKAY) begin
        pdc_report::check(rdata == '0, name, "error data not zero",
                          $sformatf("%s beat %0d", b.sprint(), beat));
        return;
      end
      b.lanes(beat, lo, hi);
      g = b.beat_addr(beat) >> 5;
      old = base_value(g);
      for (int lane = 0; lane < 32; lane++) begin
        logic [7:0] seen = rdata[8*lane+:8];
        if (lane < lo || lane > hi) begin
          if (seen !== 8'h00) begin
            pdc_report::error(name, "R lane outside the beat not zero",
                              $sformatf("%s beat %0d lane %0d = %h", b.sprint(), beat, lane, seen));
          end
          continue;
        end
        check_byte(b, beat, g, lane, seen, old[8*lane+:8], now);
      end
      reads_checked++;
    endfunction

    function void check_byte(pdc_burst b, int beat, logic [28:0] g, int lane, logic [7:0] seen,
                             logic [7:0] old, longint now);
      bit any_definite = 0;
      bit ok = 0;
      int choices = 0;
      bit newer = 0;
      string allowed = "";
      if (recs.exists(g)) begin
        foreach (recs[g][i]) begin
          wrec_t r = recs[g][i];
          bit excluded = 0;
          if (!r.strb[lane] || r.aw_time >= now) continue;
          if (r.b_time < b.t_accept) any_definite = 1;
          foreach (recs[g][j]) begin
            if (recs[g][j].strb[lane] && recs[g][j].b_time < b.t_accept && after(r, recs[g][j]))
              excluded = 1;
          end
          if (excluded) continue;
          choices++;
          allowed = {allowed, $sformatf(" %h", r.data[8*lane+:8])};
          if (r.data[8*lane+:8] === seen) begin
            ok = 1;
            if (r.b_time >= b.t_accept) newer = 1;
          end
        end
      end
      if (!any_definite) begin
        choices++;
        allowed = {allowed, $sformatf(" %h(old)", old)};
        if (old === seen) ok = 1;
      end
      if (choices > 1) hit_choice++;
      if (newer) hit_new_value++;
      else if (ok) hit_old_value++;
      if (!ok)
        pdc_report::error(name, "read data",
                          $sformatf("%s beat %0d byte %h: seen %h, allowed%s", b.sprint(), beat,
                                    {g, 5'(lane)}, seen, allowed));
    endfunction

    // device write log: every write granule exactly once
    function void device_write(int ch, dev_write_t w, longint now);
      longint k = (longint'(ch) << 28) | longint'(pdc_dev_model::key(w.bank, w.row, w.col));
      logic [31:0] strb = ~w.mask;
      device_writes++;
      if (watching && dkey_granule.exists(k) && dkey_granule[k] == watch_granule)
        $display("[%0d] watch: device write command %0d data %0d mask %h", now, w.cmd_cycle,
                 w.data_cycle, w.mask);
      // Several pending granules can look the same (two all-zero strobes, say). The one whose
      // B left first is taken, because a write without its B yet may still be in its port.
      if (dev_expect.exists(k)) begin
        int best = -1;
        foreach (dev_expect[k][i]) begin
          dev_expect_t e = dev_expect[k][i];
          bit match = (e.strb == strb);
          for (int lane = 0; lane < 32; lane++)
            if (strb[lane] && e.data[8*lane+:8] !== w.data[8*lane+:8]) match = 0;
          if (match && (best < 0 || e.b_time < dev_expect[k][best].b_time)) best = i;
        end
        if (best >= 0) begin
          dev_expect[k].delete(best);
          if (dev_expect[k].size() == 0) dev_expect.delete(k);
          return;
        end
      end
      begin
        string pending = "";
        if (dev_expect.exists(k))
          foreach (dev_expect[k][i])
            pending = {pending, $sformatf(" %h (%s)", ~dev_expect[k][i].strb,
                                          burst_text[dev_expect[k][i].tag])};
        pdc_report::error(name, "device write matches no pending write granule",
                          $sformatf("ch %0d bank %0d row %h col %0d mask %h at cycle %0d, granule %h, pending masks:%s",
                                    ch, w.bank, w.row, w.col, w.mask, w.cmd_cycle,
                                    dkey_granule.exists(k) ? {dkey_granule[k], 5'b0} : 34'h0, pending));
      end
    endfunction

    // a device read must come after every write that completed before all reads of the granule
    function void device_read(int ch, dev_read_t r);
      longint k = (longint'(ch) << 28) | longint'(pdc_dev_model::key(r.bank, r.row, r.col));
      logic [28:0] g;
      longint oldest = FOREVER;
      last_device_read[k] = r.cmd_cycle;
      if (watching && dkey_granule.exists(k) && dkey_granule[k] == watch_granule)
        $display("watch: device read command %0d", r.cmd_cycle);
      if (!dkey_granule.exists(k)) begin
        pdc_report::error(name, "device read of a granule never requested",
                          $sformatf("ch %0d bank %0d row %h col %0d", ch, r.bank, r.row, r.col));
        return;
      end
      g = dkey_granule[k];
      if (!rd_cover.exists(g)) begin
        pdc_report::error(name, "device read with no AXI read outstanding",
                          $sformatf("ch %0d bank %0d row %h col %0d cycle %0d", ch, r.bank,
                                    r.row, r.col, r.cmd_cycle));
        return;
      end
      foreach (rd_cover[g][i]) if (rd_cover[g][i] < oldest) oldest = rd_cover[g][i];
      if (!dev_expect.exists(k)) return;
      foreach (dev_expect[k][i]) begin
        if (dev_expect[k][i].b_time < oldest)
          pdc_report::error(name, "device read before an earlier write reached the device",
                            $sformatf("ch %0d bank %0d row %h col %0d cycle %0d", ch, r.bank,
                                      r.row, r.col, r.cmd_cycle));
      end
    endfunction

    // no granule of the burst was read from the device after its AR
    function bit forwarded(pdc_burst b);
      logic [28:0] list[$];
      b.granules(list);
      foreach (list[i]) begin
        longint k = map.dev_key(map.locate({list[i], 5'b0}));
        if (last_device_read.exists(k) && last_device_read[k] >= b.t_accept) return 0;
      end
      return 1;
    endfunction

    function void end_check();
      foreach (dev_expect[k]) begin
        foreach (dev_expect[k][i])
          pdc_report::error(name, "write granule never reached the device",
                            $sformatf("ch %0d key %h strobes %h, %s", k >> 28, k & 64'hfff_ffff,
                                      dev_expect[k][i].strb, burst_text[dev_expect[k][i].tag]));
      end
    endfunction

    // After a controller reset the device keeps what it has, so that becomes the old value.
    function void controller_reset();
      foreach (recs[g]) begin
        dev_addr_t d = map.locate({g, 5'b0});
        base[g] = dev[d.ch].peek(d.bank, d.row, d.col);
      end
      recs.delete();
      dev_expect.delete();
      rd_cover.delete();
    endfunction
  endclass

  // Age of every granule from AXI acceptance to its column command, oldest first per address
  class pdc_age_monitor;
    pdc_map map;
    virtual pdc_dfi_ch_if vif[2];
    age_entry_t rd_wait[longint][$];
    age_entry_t wr_wait[longint][$];
    int cap = 8000;
    longint epoch;
    longint worst;
    longint worst_rd, worst_wr;
    int matched;
    string name = "age";

    // A port splits one granule a cycle per direction and holds 32 read slots per channel, so
    // a read granule can reach its queue only once the granule 32 places before it on that
    // port and channel has left on R.
    longint split_free[4][2];
    longint rd_seq[4][2];
    longint rd_returned[4][2];
    int split_lag = 6;

    // R handshake cycle of every returned read granule, per port and channel
    longint rd_freed_at[4][2][$];

    // A read slot can be freed as its data moves into the R output queue, ahead of the R
    // handshake that we see. We look this many granules further back for the slot, which
    // covers the three queue entries and the register behind them.
    int slot_lead = 4;

    // Keys whose head may be presented, per channel. They are filled in split order as the
    // granules become presented and emptied lazily, so the per-cycle accounts look at a few
    // hundred keys instead of every waiting granule.
    bit rd_live[2][longint];
    bit wr_live[2][longint];
    age_entry_t rd_pending[4][2][$];
    age_entry_t wr_pending[4][$];
    longint live_at = -1;

    function new(pdc_map map, virtual pdc_dfi_ch_if vif0, virtual pdc_dfi_ch_if vif1);
      this.map = map;
      vif[0] = vif0;
      vif[1] = vif1;
    endfunction

    function void add(pdc_burst b, longint now);
      piece_t list[$];
      age_entry_t e;
      if (b.resp != PDC_RESP_OKAY) return;
      b.pieces(list);
      e.start = (now > epoch) ? now : epoch;
      e.tag = b.tag;
      e.flagged = 0;
      e.port = b.port;
      e.burst = b;
      foreach (list[i]) begin
        dev_addr_t d = map.locate({list[i].g, 5'b0});
        longint k = map.dev_key(d);
        e.split = (now + split_lag > split_free[b.port][b.write]) ? now + split_lag
                                                                  : split_free[b.port][b.write];
        split_free[b.port][b.write] = e.split + 1;
        e.key = k;
        if (b.write) begin
          e.last_beat = last_beat(b, i);
          wr_wait[k].push_back(e);
          wr_pending[b.port].push_back(e);
        end else begin
          e.seq = rd_seq[b.port][d.ch]++;
          rd_wait[k].push_back(e);
          rd_pending[b.port][d.ch].push_back(e);
        end
      end
    endfunction

    // last beat of write granule n, merged as pieces() merges them
    static function int last_beat(pdc_burst b, int n);
      int piece = 0;
      int last = 0;
      for (int i = 0; i <= b.len; i++) begin
        if (i > 0 && (b.beat_addr(i) >> 5) != (b.beat_addr(i - 1) >> 5)) piece++;
        if (piece > n) break;
        if (piece == n) last = i;
      end
      return last;
    endfunction

    // The first cycle in which the granule may be presented to its channel, or FOREVER while
    // its data or its read slot is still missing. A read comes five cycles after its AR, and
    // only once a slot has been freed for it, and a write one cycle after its last W beat. We
    // take the granule's own last beat instead of the one ending its line, and the slot
    // slot_lead granules early, so the start can only come early and the age only too high.
    function longint present_at(age_entry_t e, int ch, bit write);
      longint at = e.start;
      if (write) begin
        if (e.burst.w_time.size() <= e.last_beat) return FOREVER;
        if (e.burst.w_time[e.last_beat] + 1 > at) at = e.burst.w_time[e.last_beat] + 1;
      end else begin
        longint slot = e.seq - PDC_RDB_SLOTS - slot_lead;
        if (e.burst.t_accept + 5 > at) at = e.burst.t_accept + 5;
        if (slot >= 0) begin
          if (slot >= rd_freed_at[e.port][ch].size()) return FOREVER;
          if (rd_freed_at[e.port][ch][slot] > at) at = rd_freed_at[e.port][ch][slot];
        end
      end
      return at;
    endfunction

    // live keys of every granule presented by now
    function void update_live(longint now);
      if (now == live_at) return;
      live_at = now;
      for (int p = 0; p < 4; p++) begin
        for (int c = 0; c < 2; c++)
          while (rd_pending[p][c].size() != 0 && presented(rd_pending[p][c][0], c, 0, now))
            rd_live[c][rd_pending[p][c].pop_front().key] = 1;
        while (wr_pending[p].size() != 0 && presented(wr_pending[p][0], 0, 1, now)) begin
          longint k = wr_pending[p].pop_front().key;
          wr_live[k >> 28][k] = 1;
        end
      end
    endfunction

    // a read granule of the port has left on R
    function void slot_returned(pdc_burst b, int beat, longint now);
      logic [28:0] g = b.beat_addr(beat) >> 5;
      dev_addr_t d;
      if (beat != b.len && b.burst != PDC_BURST_FIXED && (b.beat_addr(beat + 1) >> 5) == g) return;
      d = map.locate({g, 5'b0});
      rd_returned[b.port][d.ch]++;
      rd_freed_at[b.port][d.ch].push_back(now);
    endfunction

    // waiting keys of channel c whose head may be presented, in key order
    function void live_keys(int c, bit write, longint now, ref longint keys[$]);
      longint gone[$];
      update_live(now);
      keys.delete();
      if (write) begin
        foreach (wr_live[c][k])
          if (wr_wait.exists(k)) keys.push_back(k);
          else gone.push_back(k);
        foreach (gone[i]) wr_live[c].delete(gone[i]);
      end else begin
        foreach (rd_live[c][k])
          if (rd_wait.exists(k)) keys.push_back(k);
          else gone.push_back(k);
        foreach (gone[i]) rd_live[c].delete(gone[i]);
      end
    endfunction

    // the granule can be in its channel's queue
    function bit presented(age_entry_t e, int ch, bit write, longint now);
      if (now < e.split) return 0;
      return write || e.seq < rd_returned[e.port][ch] + PDC_RDB_SLOTS;
    endfunction

    // a read answered by forwarding leaves when its data returns
    function void read_returned(pdc_burst b, logic [28:0] g);
      longint k = map.dev_key(map.locate({g, 5'b0}));
      if (!rd_wait.exists(k)) return;
      foreach (rd_wait[k][i]) begin
        if (rd_wait[k][i].tag == b.tag) begin
          rd_wait[k].delete(i);
          break;
        end
      end
      if (rd_wait[k].size() == 0) begin
        rd_wait.delete(k);
        rd_live[k >> 28].delete(k);
      end
    endfunction

    function void column(int ch, int op, int bank, int row, int col, longint now);
      longint k = (longint'(ch) << 28) | longint'(pdc_dev_model::key(bank, row, col));
      longint age;
      age_entry_t e;
      if (op == PDC_OP_RD) begin
        if (!rd_wait.exists(k)) return;
        e = rd_wait[k].pop_front();
        if (rd_wait[k].size() == 0) begin
          rd_wait.delete(k);
          rd_live[ch].delete(k);
        end
      end else begin
        if (!wr_wait.exists(k)) return;
        e = wr_wait[k].pop_front();
        if (wr_wait[k].size() == 0) begin
          wr_wait.delete(k);
          wr_live[ch].delete(k);
        end
      end
      begin
        longint start = present_at(e, ch, op != PDC_OP_RD);
        // A column command ahead of the data or the slot is wrong anyway, so we fall back to
        // the acceptance there and keep the age on the high side.
        age = now - (start == FOREVER ? e.start : start);
      end
      matched++;
      if (age > worst) worst = age;
      if (op == PDC_OP_RD && age > worst_rd) worst_rd = age;
      if (op != PDC_OP_RD && age > worst_wr) worst_wr = age;
      if (age > cap && !e.flagged)
        pdc_report::error(name, "age above SCHED_AGE.CAP",
                          $sformatf("ch %0d %s bank %0d row %h col %0d age %0d cap %0d cycle %0d",
                                    ch, op == PDC_OP_RD ? "RD" : "WR", bank, row, col, age, cap,
                                    now));
      else pdc_report::check(1, name, "age", "");
    endfunction

    // Column commands carry no row, so the row comes from the last ACT of the bank.
    int open_row[2][16];

    function void sample(longint now);
      update_live(now);
      for (int c = 0; c < 2; c++) begin
        if (vif[c].dfi_cmd_valid_ph0 === 1'b1)
          command(c, vif[c].dfi_cmd_op_ph0, vif[c].dfi_cmd_bank_ph0, vif[c].dfi_cmd_row_ph0,
                  vif[c].dfi_cmd_col_ph0, now);
        if (vif[c].dfi_cmd_valid_ph1 === 1'b1)
          command(c, vif[c].dfi_cmd_op_ph1, vif[c].dfi_cmd_bank_ph1, vif[c].dfi_cmd_row_ph1,
                  vif[c].dfi_cmd_col_ph1, now);
      end
    endfunction

    function void command(int ch, int op, int bank, int row, int col, longint now);
      if (op == PDC_OP_ACT1) open_row[ch][bank] = row;
      if (is_col(op)) column(ch, op, bank, open_row[ch][bank], col, now);
    endfunction

    static function bit is_col(int op);
      return op == PDC_OP_RD || op == PDC_OP_WR || op == PDC_OP_MWR;
    endfunction

    // waiting entries past the cap are reported once
    function void scan(longint now);
      foreach (rd_wait[k]) foreach (rd_wait[k][i]) flag(rd_wait[k][i], k, now, "RD");
      foreach (wr_wait[k]) foreach (wr_wait[k][i]) flag(wr_wait[k][i], k, now, "WR");
    endfunction

    function void flag(ref age_entry_t e, input longint k, input longint now, input string kind);
      longint start;
      if (e.flagged) return;
      start = present_at(e, int'(k >> 28), kind == "WR");
      if (start != FOREVER && now - start > cap) begin
        e.flagged = 1;
        pdc_report::error(name, "age above SCHED_AGE.CAP",
                          $sformatf("%s waiting, ch %0d bank %0d row %h col %0d age %0d cap %0d cycle %0d",
                                    kind, k >> 28, (k >> 24) & 15, (k >> 6) & 18'h3ffff, k & 63,
                                    now - start, cap, now));
      end
    endfunction

    function void clear();
      rd_wait.delete();
      wr_wait.delete();
      for (int p = 0; p < 4; p++)
        for (int c = 0; c < 2; c++) begin
          split_free[p][c] = 0;
          rd_seq[p][c] = 0;
          rd_returned[p][c] = 0;
          rd_freed_at[p][c].delete();
          rd_pending[p][c].delete();
        end
      for (int p = 0; p < 4; p++) wr_pending[p].delete();
      for (int c = 0; c < 2; c++) begin
        rd_live[c].delete();
        wr_live[c].delete();
      end
      live_at = -1;
    endfunction
  endclass

  // Command clocks without data on a channel, each given the reason the device model shows for
  // the requests still waiting for their column command
  typedef enum int {
    ACC_NO_CANDIDATE,
    ACC_TRRD_TFAW,
    ACC_TURNAROUND,
    ACC_REFRESH,
    ACC_ROW_SLOT,
    ACC_POWER,
    ACC_BANK_BUSY,
    ACC_TCCD,
    ACC_NOT_PICKED,
    ACC_DROPPED,
    ACC_OTHER,
    ACC_REASONS
  } acc_reason_t;

  // Commands dropped by the issue stage of each channel in this cycle, driven from the bench.
  // Until the bench sets issue_drop_wired the account prints no figure for drops.
  bit issue_drop_wired;
  int issue_drops[2];

  // Entries held by the read (index 0) and write (index 1) queue of each channel, driven from
  // the bench the same way.
  bit queue_level_wired;
  int queue_level[2][2];

  // device command counts at the start of a window
  typedef struct {
    int act;
    int prepb;
    int preab;
    int ap;
    int runs[2];
    int columns[2];
  } dev_counts_t;

  // Bank and spacing state of one channel, rebuilt from the commands on the PHY bus clock by
  // clock, so the accounts below see the state before each command of a cycle.
  class pdc_bank_track;
    bit open[16];
    int open_row[16];
    bit ap_pending[16];
    longint ap_at[16];
    longint act2_at[16];
    longint pre_at[16];
    longint refpb_at[16];
    longint rd_bg[4];
    longint wr_bg[4];
    longint rd_any;
    longint act1_at[$];
    longint refpb_last;
    logic [15:0] refpb_mask;
    longint preab_at, refab_at;
    bit act_pending;
    int act_bank, act_row;

    function new();
      clear();
    endfunction

    function void clear();
      foreach (open[b]) begin
        open[b] = 0;
        ap_pending[b] = 0;
        act2_at[b] = NEVER;
        pre_at[b] = NEVER;
        refpb_at[b] = NEVER;
      end
      foreach (rd_bg[g]) begin
        rd_bg[g] = NEVER;
        wr_bg[g] = NEVER;
      end
      rd_any = NEVER;
      act1_at.delete();
      refpb_last = NEVER;
      refpb_mask = '0;
      preab_at = NEVER;
      refab_at = NEVER;
      act_pending = 0;
    endfunction

    // auto-precharges that have taken effect by clock k
    function void settle(longint k);
      foreach (ap_pending[b]) begin
        if (ap_pending[b] && ap_at[b] <= k) begin
          ap_pending[b] = 0;
          open[b] = 0;
          pre_at[b] = ap_at[b];
        end
      end
    endfunction

    function bit hit(int bank, int row);
      return open[bank] && open_row[bank] == row && !ap_pending[bank];
    endfunction

    // the row is open or its ACT2 is the next row command
    function bit covered(int bank, int row);
      return hit(bank, row) || (act_pending && act_bank == bank && act_row == row);
    endfunction

    function bit act_spacing_met(longint k, pdc_timing t);
      if (act1_at.size() != 0 && k - act1_at[$] < t.trrd) return 0;
      if (act1_at.size() == 4 && k - act1_at[0] < t.tfaw) return 0;
      return 1;
    endfunction

    // every rule but tRRD and tFAW that keeps an ACT1 from a bank at clock k
    function bit bank_ready(int bank, longint k, pdc_timing t);
      if (open[bank] || ap_pending[bank] || (act_pending && act_bank == bank)) return 0;
      if (k - pre_at[bank] < t.trppb || k - act2_at[bank] < t.trc) return 0;
      if (k - refpb_at[bank] < t.trfcpb || k - refab_at < t.trfcab || k - preab_at < t.trpab)
        return 0;
      if (!refpb_mask[bank] && k - refpb_last < t.tpbr2act) return 0;
      return 1;
    endfunction

    // earliest clock for a column command of one direction in bank group g
    function longint column_ready(bit write, int g, pdc_timing t);
      longint ready = NEVER;
      for (int h = 0; h < 4; h++) begin
        longint same = (h == g);
        longint from_rd = write ? rd_any + t.trtw : rd_bg[h] + (same ? t.tccdl : t.tccds);
        longint from_wr = wr_bg[h] + (write ? (same ? t.tccdl : t.tccds) : (same ? t.twtrl : t.twtrs));
        if (from_rd > ready) ready = from_rd;
        if (from_wr > ready) ready = from_wr;
      end
      return ready;
    endfunction

    function void command(longint k, int op, int bank, int row, bit ap, pdc_timing t);
      int bg = bank >> 2;
      case (op)
        PDC_OP_ACT1: begin
          act_pending = 1;
          act_bank = bank;
          act_row = row;
          act1_at.push_back(k);
          if (act1_at.size() > 4) void'(act1_at.pop_front());
        end
        PDC_OP_ACT2: begin
          act_pending = 0;
          open[bank] = 1;
          open_row[bank] = row;
          act2_at[bank] = k;
        end
        PDC_OP_PREPB: if (open[bank] && !ap_pending[bank]) begin
          open[bank] = 0;
          pre_at[bank] = k;
        end
        PDC_OP_PREAB: begin
          foreach (open[b]) if (!ap_pending[b]) open[b] = 0;
          preab_at = k;
        end
        PDC_OP_REFPB: begin
          refpb_mask = 16'(1) << bank;
          if (ap) refpb_mask |= 16'(1) << (bank ^ 8);
          foreach (refpb_at[b]) if (refpb_mask[b]) refpb_at[b] = k;
          refpb_last = k;
        end
        PDC_OP_REFAB: refab_at = k;
        PDC_OP_RD: begin
          rd_bg[bg] = k;
          rd_any = k;
          if (ap) begin
            ap_pending[bank] = 1;
            ap_at[bank] = k + t.trtp;
          end
        end
        PDC_OP_WR, PDC_OP_MWR: begin
          wr_bg[bg] = k;
          if (ap) begin
            ap_pending[bank] = 1;
            ap_at[bank] = k + t.twrpre;
          end
        end
        default: ;
      endcase
    endfunction
  endclass

  // direction changes of the column stream
  class pdc_turn_account;
    int dir = -1;
    longint tail[$];
    longint changes[2];
    longint gap[2];
    longint protocol[2];
    longint row_wait[2];
    longint rest[2];
    longint batch_end[2];

    function void reset();
      for (int d = 0; d < 2; d++) begin
        changes[d] = 0;
        gap[d] = 0;
        protocol[d] = 0;
        row_wait[d] = 0;
        rest[d] = 0;
        batch_end[d] = 0;
      end
    endfunction

    // index 0 counts changes to reads, index 1 changes to writes
    function void column(longint k, bit write, int bank, pdc_bank_track track, pdc_timing t,
                         bit counting);
      if (dir >= 0 && dir != int'(write) && counting) begin
        longint last = tail[$];
        longint earliest = FOREVER;
        longint allowed, row_ready, waited;
        for (int g = 0; g < 4; g++) begin
          longint ready = track.column_ready(write, g, t);
          if (ready < earliest) earliest = ready;
        end
        if (earliest < last + 1) earliest = last + 1;
        allowed = earliest - last;
        row_ready = track.act2_at[bank] + t.trcd;
        if (row_ready > k) row_ready = k;
        waited = row_ready - earliest;
        if (waited < 0) waited = 0;
        changes[write]++;
        gap[write] += k - last;
        protocol[write] += allowed;
        row_wait[write] += waited;
        rest[write] += k - last - allowed - waited;
        if (tail.size() == 4) batch_end[write] += tail[$] - tail[0] - 2 * (tail.size() - 1);
      end
      if (dir != int'(write)) tail.delete();
      tail.push_back(k);
      if (tail.size() > 4) void'(tail.pop_front());
      dir = write;
    endfunction

    function void print(string what, int c);
      string kind[2] = '{"wr_to_rd", "rd_to_wr"};
      for (int d = 0; d < 2; d++) begin
        real n = changes[d] == 0 ? 1.0 : real'(changes[d]);
        $display("PERF turnaround %s ch%0d %s changes %0d gap %0d protocol %0d row_wait %0d other %0d batch_end %0d",
                 what, c, kind[d], changes[d], gap[d], protocol[d], row_wait[d], rest[d],
                 batch_end[d]);
        $display("PERF turnaround %s ch%0d %s per_change gap %0.1f protocol %0.1f row_wait %0.1f other %0.1f batch_end %0.1f",
                 what, c, kind[d], gap[d] / n, protocol[d] / n, row_wait[d] / n, rest[d] / n,
                 batch_end[d] / n);
      end
    endfunction
  endclass

  typedef enum int {
    ACT_DEVICE,
    ACT_NO_REQUEST,
    ACT_ROW_SLOT,
    ACT_BANK_BLOCKED,
    ACT_NOT_SENT_CURRENT,
    ACT_NOT_SENT_NEXT,
    ACT_REASONS
  } act_reason_t;

  // a row that an outstanding granule needs, kept per bank
  typedef struct {
    int row;
    bit write;
  } act_need_t;

  // clocks in which tRRD and tFAW allowed an ACT1 and none went
  class pdc_act_account;
    longint clocks;
    longint act1;
    longint spaced;
    longint count[ACT_REASONS];
    act_need_t needs[16][$];

    function void reset();
      clocks = 0;
      act1 = 0;
      spaced = 0;
      foreach (count[r]) count[r] = 0;
    endfunction

    static function string reason_name(int r);
      case (r)
        ACT_DEVICE: return "device";
        ACT_NO_REQUEST: return "no_request";
        ACT_ROW_SLOT: return "row_slot";
        ACT_BANK_BLOCKED: return "bank_blocked";
        ACT_NOT_SENT_CURRENT: return "not_sent_current";
        default: return "not_sent_next";
      endcase
    endfunction

    // one clock, before its command
    function void clock(longint k, bit act1_sent, bit row_taken, bit device_busy,
                        pdc_bank_track track, pdc_timing t, int dir);
      bit needed = 0, ready_current = 0, ready_next = 0;
      clocks++;
      if (act1_sent) begin
        act1++;
        return;
      end
      if (!track.act_spacing_met(k, t)) begin
        spaced++;
        return;
      end
      if (device_busy) begin
        count[ACT_DEVICE]++;
        return;
      end
      for (int b = 0; b < 16; b++) begin
        bit ready;
        if (needs[b].size() == 0) continue;
        ready = track.bank_ready(b, k, t);
        foreach (needs[b][i]) begin
          if (track.covered(b, needs[b][i].row)) continue;
          needed = 1;
          if (ready && int'(needs[b][i].write) == dir) ready_current = 1;
          else if (ready) ready_next = 1;
        end
      end
      if (!needed) count[ACT_NO_REQUEST]++;
      else if (row_taken) count[ACT_ROW_SLOT]++;
      else if (ready_current) count[ACT_NOT_SENT_CURRENT]++;
      else if (ready_next) count[ACT_NOT_SENT_NEXT]++;
      else count[ACT_BANK_BLOCKED]++;
    endfunction

    function void print(string what, int c);
      string line;
      longint idle = 0;
      foreach (count[r]) idle += count[r];
      line = $sformatf("PERF activation %s ch%0d clocks %0d act1 %0d spaced %0d without_act %0d",
                       what, c, clocks, act1, spaced, idle);
      for (int r = 0; r < ACT_REASONS; r++)
        line = {line, $sformatf(" %s %0d", reason_name(r), count[r])};
      $display("%s", line);
    endfunction
  endclass

  class pdc_cycle_account;
    pdc_dev_model dev[2];
    virtual pdc_dfi_ch_if vif[2];
    pdc_age_monitor age;

    bit enabled;
    longint cycles[2];
    longint data_cycles[2];
    longint count[2][ACC_REASONS];
    longint drops[2];
    longint level_sum[2][2];
    int level_peak[2][2];
    dev_counts_t start[2];
    pdc_bank_track track[2];
    pdc_turn_account turn[2];
    pdc_act_account act[2];

    function new(pdc_dev_model dev0, pdc_dev_model dev1, virtual pdc_dfi_ch_if vif0,
                 virtual pdc_dfi_ch_if vif1, pdc_age_monitor age);
      dev[0] = dev0;
      dev[1] = dev1;
      vif[0] = vif0;
      vif[1] = vif1;
      this.age = age;
      for (int c = 0; c < 2; c++) begin
        track[c] = new();
        turn[c] = new();
        act[c] = new();
      end
    endfunction

    function dev_counts_t counts(int c);
      dev_counts_t now;
      now.act = dev[c].op_count[PDC_OP_ACT1];
      now.prepb = dev[c].op_count[PDC_OP_PREPB];
      now.preab = dev[c].op_count[PDC_OP_PREAB];
      now.ap = dev[c].ap_count;
      now.runs = dev[c].run_count;
      now.columns = dev[c].run_columns;
      return now;
    endfunction

    function void reset();
      for (int c = 0; c < 2; c++) begin
        cycles[c] = 0;
        data_cycles[c] = 0;
        for (int r = 0; r < ACC_REASONS; r++) count[c][r] = 0;
        drops[c] = 0;
        for (int q = 0; q < 2; q++) begin
          level_sum[c][q] = 0;
          level_peak[c][q] = 0;
        end
        start[c] = counts(c);
        turn[c].reset();
        act[c].reset();
      end
      enabled = 1;
    endfunction

    static function string reason_name(int r);
      case (r)
        ACC_NO_CANDIDATE: return "no_candidate";
        ACC_TRRD_TFAW: return "trrd_tfaw";
        ACC_TURNAROUND: return "turnaround";
        ACC_REFRESH: return "refresh";
        ACC_ROW_SLOT: return "row_slot";
        ACC_POWER: return "power";
        ACC_BANK_BUSY: return "bank_busy";
        ACC_TCCD: return "tccd";
        ACC_NOT_PICKED: return "not_picked";
        ACC_DROPPED: return "dropped";
        default: return "other";
      endcase
    endfunction

    // once per cycle, after the device model has taken this cycle's commands
    function void step(longint now);
      for (int c = 0; c < 2; c++) begin
        bit column = 0, row = 0;
        track_cycle(c, now);
        if (!enabled) continue;
        op_seen(c, 0, column, row);
        op_seen(c, 1, column, row);
        cycles[c]++;
        drops[c] += issue_drops[c];
        for (int q = 0; q < 2; q++) begin
          level_sum[c][q] += queue_level[c][q];
          if (queue_level[c][q] > level_peak[c][q]) level_peak[c][q] = queue_level[c][q];
        end
        if (column) data_cycles[c]++;
        else if (issue_drops[c] != 0) count[c][ACC_DROPPED] += 2;
        else begin
          acc_reason_t reason = classify(c, now, row);
          count[c][reason] += 2;
        end
      end
    endfunction

    // both phases in order, each clock seen before its command
    function void track_cycle(int c, longint now);
      pdc_dev_model d = dev[c];
      pdc_timing t = d.t();
      bit busy;
      if (d.reset_low) begin
        track[c].clear();
        return;
      end
      busy = d.state != DEV_ACTIVE || d.in_handshake || vif[c].dfi_dram_clk_disable === 1'b1 ||
             vif[c].dfi_phyupd_ack === 1'b1 || 2 * now - d.last_pdx < t.txp ||
             2 * now - d.last_srx < t.txsr || 2 * now - d.last_dsx < t.txdsm;
      if (enabled) outstanding_rows(c, now);

      for (int p = 0; p < 2; p++) begin
        longint k = 2 * now + p;
        bit valid = (p ? vif[c].dfi_cmd_valid_ph1 : vif[c].dfi_cmd_valid_ph0) === 1'b1;
        int op = p ? vif[c].dfi_cmd_op_ph1 : vif[c].dfi_cmd_op_ph0;
        int bank = p ? vif[c].dfi_cmd_bank_ph1 : vif[c].dfi_cmd_bank_ph0;
        int row = p ? vif[c].dfi_cmd_row_ph1 : vif[c].dfi_cmd_row_ph0;
        bit ap = (p ? vif[c].dfi_cmd_ap_ph1 : vif[c].dfi_cmd_ap_ph0) === 1'b1;
        bit is_row = valid && !pdc_dev_model::is_column(op);
        track[c].settle(k);
        if (enabled)
          act[c].clock(k, is_row && op == PDC_OP_ACT1, is_row && op != PDC_OP_ACT1, busy, track[c],
                       t, turn[c].dir);
        if (valid && (op == PDC_OP_RD || op == PDC_OP_WR || op == PDC_OP_MWR))
          turn[c].column(k, op != PDC_OP_RD, bank, track[c], t, enabled);
        if (valid) track[c].command(k, op, bank, row, ap, t);
      end
    endfunction

    // Rows of the granules that can be in the queues of channel c. Admission is not seen from
    // outside, so we take the oldest presented granules up to the queue depths, which is the
    // order admission keeps when nothing is promoted.
    function void outstanding_rows(int c, longint now);
      longint limit[2];
      longint rd_keys[$], wr_keys[$];
      for (int b = 0; b < 16; b++) act[c].needs[b].delete();
      age.live_keys(c, 0, now, rd_keys);
      age.live_keys(c, 1, now, wr_keys);
      limit[0] = oldest_split(c, 0, now, PDC_RDQ_DEPTH, rd_keys);
      limit[1] = oldest_split(c, 1, now, PDC_WRQ_DEPTH, wr_keys);
      foreach (rd_keys[i]) need_row(c, rd_keys[i], 0, now, limit[0]);
      foreach (wr_keys[i]) need_row(c, wr_keys[i], 1, now, limit[1]);
    endfunction

    // the split cycle of the last granule that fits in the queue
    function longint oldest_split(int c, bit write, longint now, int entries, ref longint keys[$]);
      longint splits[$];
      if (write) begin
        foreach (keys[i])
          if (age.wr_wait[keys[i]].size() != 0 &&
              age.presented(age.wr_wait[keys[i]][0], c, 1, now))
            splits.push_back(age.wr_wait[keys[i]][0].split);
      end else begin
        foreach (keys[i])
          if (age.rd_wait[keys[i]].size() != 0 &&
              age.presented(age.rd_wait[keys[i]][0], c, 0, now))
            splits.push_back(age.rd_wait[keys[i]][0].split);
      end
      if (splits.size() <= entries) return FOREVER;
      splits.sort();
      return splits[entries-1];
    endfunction

    function void need_row(int c, longint key, bit write, longint now, longint limit);
      int bank = int'((key >> 24) & 15);
      int row = int'((key >> 6) & 18'h3ffff);
      age_entry_t e;
      if ((key >> 28) != c) return;
      if (write ? age.wr_wait[key].size() == 0 : age.rd_wait[key].size() == 0) return;
      e = write ? age.wr_wait[key][0] : age.rd_wait[key][0];
      if (!age.presented(e, c, write, now) || e.split > limit) return;
      foreach (act[c].needs[bank][i])
        if (act[c].needs[bank][i].row == row && act[c].needs[bank][i].write == write) return;
      act[c].needs[bank].push_back('{row, write});
    endfunction

    function void op_seen(int c, int phase, inout bit column, inout bit row);
      logic valid = phase ? vif[c].dfi_cmd_valid_ph1 : vif[c].dfi_cmd_valid_ph0;
      int op = phase ? vif[c].dfi_cmd_op_ph1 : vif[c].dfi_cmd_op_ph0;
      if (valid !== 1'b1) return;
      if (op == PDC_OP_RD || op == PDC_OP_WR || op == PDC_OP_MWR) column = 1;
      else if (!pdc_dev_model::is_column(op)) row = 1;
    endfunction

    // The first reason that applies is taken. After the device states, a legal hit that was not
    // issued ranks first, because nothing but the controller's own choice kept it back.
    function acc_reason_t classify(int c, longint now, bit row_used);
      pdc_dev_model d = dev[c];
      pdc_timing t = d.t();
      longint k = 2 * now + 1;
      bit any = 0, ready = 0, turn = 0, ccd = 0, activating = 0;
      bit act_legal = 0, act_spaced = 0, bank_busy = 0, refreshing = 0;
      longint rd_keys[$], wr_keys[$];

      // device state
      if (d.state != DEV_ACTIVE || d.in_handshake || d.reset_low ||
          vif[c].dfi_dram_clk_disable === 1'b1 || k - d.last_pdx < t.txp ||
          k - d.last_srx < t.txsr || k - d.last_dsx < t.txdsm)
        return ACC_POWER;
      if (k - d.last_refab < t.trfcab || k - d.last_preab < t.trpab) return ACC_REFRESH;
      if (vif[c].dfi_phyupd_ack === 1'b1) return ACC_OTHER;

      // every presented granule of this channel
      age.live_keys(c, 0, now, rd_keys);
      age.live_keys(c, 1, now, wr_keys);
      foreach (rd_keys[i]) candidate(c, rd_keys[i], 0, now, any, ready, turn, ccd, activating,
                                     act_legal, act_spaced, bank_busy, refreshing);
      foreach (wr_keys[i]) candidate(c, wr_keys[i], 1, now, any, ready, turn, ccd, activating,
                                     act_legal, act_spaced, bank_busy, refreshing);

      if (!any) return ACC_NO_CANDIDATE;
      if (ready) return ACC_NOT_PICKED;
      if (turn) return ACC_TURNAROUND;
      if (ccd) return ACC_TCCD;
      if (activating) return ACC_BANK_BUSY;
      if (act_legal) return row_used || d.act_pending ? ACC_ROW_SLOT : ACC_NOT_PICKED;
      if (act_spaced) return ACC_TRRD_TFAW;
      if (bank_busy) return ACC_BANK_BUSY;
      if (refreshing) return ACC_REFRESH;
      return ACC_OTHER;
    endfunction

    function void candidate(int c, longint key, bit write, longint now, inout bit any,
                            inout bit ready, inout bit turn, inout bit ccd, inout bit activating,
                            inout bit act_legal, inout bit act_spaced, inout bit bank_busy,
                            inout bit refreshing);
      pdc_dev_model d = dev[c];
      pdc_timing t = d.t();
      longint k = 2 * now + 1;
      int bank, row, bg;
      age_entry_t e;
      if ((key >> 28) != c) return;
      if (write ? age.wr_wait[key].size() == 0 : age.rd_wait[key].size() == 0) return;
      e = write ? age.wr_wait[key][0] : age.rd_wait[key][0];
      if (!age.presented(e, c, write, now)) return;
      any = 1;
      bank = int'((key >> 24) & 15);
      row = int'((key >> 6) & 18'h3ffff);
      bg = bank >> 2;

      if (k - d.last_refpb_bank[bank] < t.trfcpb) begin
        refreshing = 1;
        return;
      end

      // row hit: column timing only
      if (d.open[bank] && d.open_row[bank] == row && !d.ap_pending[bank]) begin
        bit turn_blocked = 0, ccd_blocked = 0;
        if (k - d.act_end[bank] < t.trcd) begin
          activating = 1;
          return;
        end
        if (write) begin
          if (k - d.last_rd_any < t.trtw) turn_blocked = 1;
          foreach (d.last_wr_bg[g])
            if (k - d.last_wr_bg[g] < (g == bg ? t.tccdl : t.tccds)) ccd_blocked = 1;
        end else begin
          foreach (d.last_wr_bg[g])
            if (k - d.last_wr_bg[g] < (g == bg ? t.twtrl : t.twtrs)) turn_blocked = 1;
          foreach (d.last_rd_bg[g])
            if (k - d.last_rd_bg[g] < (g == bg ? t.tccdl : t.tccds)) ccd_blocked = 1;
        end
        if (turn_blocked) turn = 1;
        else if (ccd_blocked) ccd = 1;
        else ready = 1;
        return;
      end

      // the activation of this row is under way
      if (d.act_pending && d.act_bank == bank) begin
        activating = 1;
        return;
      end

      // other row open: its precharge must wait for the bank
      if (d.open[bank] || d.ap_pending[bank]) begin
        if (d.ap_pending[bank] || k - d.act_end[bank] < t.tras || k - d.last_rd[bank] < t.trtp ||
            k - d.last_wr[bank] < t.twrpre)
          bank_busy = 1;
        else act_legal = 1;
        return;
      end

      // closed bank: its own spacing, then the spacing between activations
      if (k - d.act_end[bank] < t.trc || k - d.last_pre[bank] < t.trppb ||
          k - d.last_preab < t.trpab) begin
        bank_busy = 1;
        return;
      end
      begin
        bit spaced = 0;
        foreach (d.act1_at[b]) if (b != bank && k - d.act1_at[b] < t.trrd) spaced = 1;
        if (d.faw_act1.size() == 4 && k - d.faw_act1[0] < t.tfaw) spaced = 1;
        foreach (d.refpb_clock[i])
          if (!d.refpb_mask[i][bank] && k - d.refpb_clock[i] < t.tpbr2act) spaced = 1;
        if (spaced) act_spaced = 1;
        else act_legal = 1;
      end
    endfunction

    // mean entries of one queue over the window
    function real mean_level(int c, int q);
      return cycles[c] == 0 ? 0.0 : real'(level_sum[c][q]) / real'(cycles[c]);
    endfunction

    // The mean batch length counts column commands per run of one direction.
    function void print(string what);
      for (int c = 0; c < 2; c++) begin
        string line = $sformatf("PERF account %s ch%0d", what, c);
        longint idle = 0;
        dev_counts_t now = counts(c);
        real mean[2];
        for (int r = 0; r < ACC_REASONS; r++) begin
          if (r == ACC_DROPPED && !issue_drop_wired) line = {line, " dropped n/a"};
          else line = {line, $sformatf(" %s %0d", reason_name(r), count[c][r])};
          idle += count[c][r];
        end
        $display("%s", line);
        $display("PERF account %s ch%0d clocks %0d with_data %0d without %0d", what, c,
                 2 * cycles[c], 2 * data_cycles[c], idle);
        if (issue_drop_wired)
          $display("PERF drops %s ch%0d commands_dropped %0d", what, c, drops[c]);
        if (queue_level_wired)
          $display("PERF occupancy %s ch%0d read_mean %0.1f read_peak %0d of %0d write_mean %0.1f write_peak %0d of %0d",
                   what, c, mean_level(c, 0), level_peak[c][0], PDC_RDQ_DEPTH, mean_level(c, 1),
                   level_peak[c][1], PDC_WRQ_DEPTH);
        else
          $display("PERF occupancy %s ch%0d n/a, the queue levels are not connected", what, c);
        for (int dir = 0; dir < 2; dir++) begin
          int runs = now.runs[dir] - start[c].runs[dir];
          mean[dir] = runs == 0 ? 0.0 : real'(now.columns[dir] - start[c].columns[dir]) / runs;
        end
        $display("PERF commands %s ch%0d ACT %0d PREPB %0d PREAB %0d auto_precharge %0d", what, c,
                 now.act - start[c].act, now.prepb - start[c].prepb, now.preab - start[c].preab,
                 now.ap - start[c].ap);
        $display("PERF batches %s ch%0d read_runs %0d mean_read %0.1f write_runs %0d mean_write %0.1f",
                 what, c, now.runs[0] - start[c].runs[0], mean[0], now.runs[1] - start[c].runs[1],
                 mean[1]);
        turn[c].print(what, c);
        act[c].print(what, c);
      end
      if (!issue_drop_wired)
        $display("PERF account %s: the issue-drop pulse is not connected, drops are not counted",
                 what);
    endfunction
  endclass

  // AXI master of one port. Stepped once per cycle: handshakes of the last rising edge are
  // taken first, then the next values are driven.
  class pdc_axi_master;
    string name;
    int port;
    virtual pdc_axi_if vif;
    pdc_scoreboard sb;
    pdc_age_monitor age;

    // knobs
    int ar_gap_pct = 20;
    int aw_gap_pct = 20;
    int w_gap_pct = 20;
    int rready_pct = 80;
    int bready_pct = 80;
    int w_lead = 2;
    int rd_limit = 40;
    int wr_limit = 24;
    bit hold_rready;
    bit hold_bready;
    bit keep_done;

    // stimulus and outstanding bursts
    pdc_burst ar_q[$];
    pdc_burst aw_q[$];
    pdc_burst w_q[$];
    pdc_burst rd_id_q[logic [7:0]][$];
    pdc_burst b_q[$];
    pdc_burst r_active;
    pdc_burst done_q[$];
    int rd_out, wr_out;
    int aw_accepted;
    int w_burst;
    int w_beat;
    int tag_count;

    // sampled at the end of each cycle, before the rising edge
    bit s_ar, s_aw, s_w, s_r, s_b;
    logic [7:0] s_rid, s_bid;
    logic [255:0] s_rdata;
    logic [1:0] s_rresp, s_bresp;
    logic s_rlast;

    // statistics
    longint lat_worst, lat_sum;
    longint lat_valid_worst;
    int lat_count;
    longint last_now;
    int max_rd_out, max_wr_out;
    int reads_done, writes_done;
    int ar_blocked, aw_blocked;

    function new(string name, int port, virtual pdc_axi_if vif, pdc_scoreboard sb,
                 pdc_age_monitor age);
      this.name = name;
      this.port = port;
      this.vif = vif;
      this.sb = sb;
      this.age = age;
    endfunction

    function void idle();
      vif.arvalid = 0;
      vif.awvalid = 0;
      vif.wvalid = 0;
      vif.rready = 0;
      vif.bready = 0;
      vif.arid = '0;
      vif.araddr = '0;
      vif.arlen = '0;
      vif.arsize = '0;
      vif.arburst = '0;
      vif.arlock = 0;
      vif.arqos = '0;
      vif.awid = '0;
      vif.awaddr = '0;
      vif.awlen = '0;
      vif.awsize = '0;
      vif.awburst = '0;
      vif.awlock = 0;
      vif.awqos = '0;
      vif.wdata = '0;
      vif.wstrb = '0;
      vif.wlast = 0;
    endfunction

    function void queue(pdc_burst b);
      b.port = port;
      b.tag = (port << 24) | tag_count++;
      if (b.write) begin
        aw_q.push_back(b);
        w_q.push_back(b);
      end else begin
        ar_q.push_back(b);
      end
    endfunction

    function bit busy();
      return ar_q.size() != 0 || aw_q.size() != 0 || w_q.size() != 0 || rd_out != 0 ||
             wr_out != 0;
    endfunction

    function int pending();
      return ar_q.size() + aw_q.size() + rd_out + wr_out;
    endfunction

    // drop everything at a controller reset
    function void reset();
      ar_q.delete();
      aw_q.delete();
      w_q.delete();
      rd_id_q.delete();
      b_q.delete();
      r_active = null;
      rd_out = 0;
      wr_out = 0;
      aw_accepted = 0;
      w_burst = 0;
      w_beat = 0;
      s_ar = 0;
      s_aw = 0;
      s_w = 0;
      s_r = 0;
      s_b = 0;
      idle();
    endfunction

    function void sample();
      s_ar = vif.arvalid === 1'b1 && vif.arready === 1'b1;
      s_aw = vif.awvalid === 1'b1 && vif.awready === 1'b1;
      s_w = vif.wvalid === 1'b1 && vif.wready === 1'b1;
      s_r = vif.rvalid === 1'b1 && vif.rready === 1'b1;
      s_b = vif.bvalid === 1'b1 && vif.bready === 1'b1;
      s_rid = vif.rid;
      s_rdata = vif.rdata;
      s_rresp = vif.rresp;
      s_rlast = vif.rlast;
      s_bid = vif.bid;
      s_bresp = vif.bresp;
      if (vif.arvalid === 1'b1 && vif.arready !== 1'b1) ar_blocked++;
      if (vif.awvalid === 1'b1 && vif.awready !== 1'b1) aw_blocked++;
    endfunction

    function longint oldest_read();
      longint oldest = FOREVER;
      foreach (rd_id_q[id]) foreach (rd_id_q[id][i])
        if (rd_id_q[id][i].t_accept < oldest) oldest = rd_id_q[id][i].t_accept;
      return oldest;
    endfunction

    // handshakes of the last rising edge
    function void take(longint now, longint oldest_read);
      last_now = now;
      if (s_r) take_r(now);
      if (s_b) take_b(now, oldest_read);
      if (s_ar) begin
        pdc_burst b = ar_q.pop_front();
        pdc_report::check(rd_out < PDC_RD_OUTSTANDING, name, "AR accepted beyond 32 outstanding",
                          $sformatf("%0d outstanding", rd_out));
        b.t_accept = now;
        rd_out++;
        if (rd_out > max_rd_out) max_rd_out = rd_out;
        rd_id_q[b.id].push_back(b);
        sb.read_accepted(b, now);
        age.add(b, now);
      end
      if (s_aw) begin
        pdc_burst b = aw_q.pop_front();
        pdc_report::check(wr_out < PDC_WR_OUTSTANDING, name, "AW accepted beyond 16 outstanding",
                          $sformatf("%0d outstanding", wr_out));
        b.t_accept = now;
        wr_out++;
        aw_accepted++;
        if (wr_out > max_wr_out) max_wr_out = wr_out;
        b_q.push_back(b);
        sb.write_accepted(b, now);
        age.add(b, now);
      end
      if (s_w) begin
        pdc_burst b = w_q[w_burst];
        b.w_sent++;
        b.w_time.push_back(now);
        w_beat++;
        if (w_beat > b.len) begin
          w_burst++;
          w_beat = 0;
        end
      end
      while (w_burst > 0 && w_q[0].w_sent > w_q[0].len && w_q[0].t_accept >= 0) begin
        void'(w_q.pop_front());
        w_burst--;
      end
    endfunction

    function void take_r(longint now);
      pdc_burst b;
      if (r_active != null) begin
        if (s_rid != r_active.id)
          pdc_report::error(name, "R interleaved",
                            $sformatf("rid %0h inside %s at beat %0d", s_rid, r_active.sprint(),
                                      r_active.beats_done));
        b = r_active;
      end else begin
        if (!rd_id_q.exists(s_rid) || rd_id_q[s_rid].size() == 0) begin
          pdc_report::error(name, "R with no outstanding read", $sformatf("rid %0h", s_rid));
          return;
        end
        b = rd_id_q[s_rid][0];
        r_active = b;
      end
      pdc_report::check(s_rlast == (b.beats_done == b.len), name, "RLAST",
                        $sformatf("%s beat %0d rlast %0b", b.sprint(), b.beats_done, s_rlast));
      sb.check_beat(b, b.beats_done, s_rdata, s_rresp, now);
      if (b.resp == PDC_RESP_OKAY) begin
        age.read_returned(b, b.beat_addr(b.beats_done) >> 5);
        age.slot_returned(b, b.beats_done, now);
      end
      b.beats_done++;
      if (b.beats_done > b.len || s_rlast) begin
        longint latency = now - b.t_accept;
        b.t_done = now;
        if (b.resp == PDC_RESP_OKAY) b.forwarded = sb.forwarded(b);
        if (keep_done) done_q.push_back(b);
        r_active = null;
        if (rd_id_q.exists(b.id) && rd_id_q[b.id].size() != 0 && rd_id_q[b.id][0] == b)
          void'(rd_id_q[b.id].pop_front());
        else
          pdc_report::error(name, "R order within an ID", b.sprint());
        rd_out--;
        reads_done++;
        sb.read_done(b);
        lat_sum += latency;
        lat_count++;
        if (latency > lat_worst) lat_worst = latency;
        if (b.t_valid >= 0 && now - b.t_valid > lat_valid_worst) lat_valid_worst = now - b.t_valid;
      end
    endfunction

    function void take_b(longint now, longint oldest_read);
      pdc_burst b;
      if (b_q.size() == 0) begin
        pdc_report::error(name, "B with no outstanding write", $sformatf("bid %0h", s_bid));
        return;
      end
      b = b_q.pop_front();
      pdc_report::check(s_bid == b.id, name, "B order",
                        $sformatf("bid %0h, expected %s", s_bid, b.sprint()));
      pdc_report::check(s_bresp == b.resp, name, "B response",
                        $sformatf("bresp %0d for %s", s_bresp, b.sprint()));
      pdc_report::check(b.w_sent > b.len, name, "B before the last W beat", b.sprint());
      b.t_done = now;
      if (keep_done) done_q.push_back(b);
      wr_out--;
      writes_done++;
      sb.write_done(b, now, oldest_read);
    endfunction

    // next values, holding whatever is valid and not yet taken
    function void drive();
      if (!(vif.arvalid === 1'b1 && !s_ar)) begin
        vif.arvalid = 0;
        if (ar_q.size() != 0 && rd_out < rd_limit && $urandom_range(99) >= ar_gap_pct) begin
          pdc_burst b = ar_q[0];
          // ARVALID is seen at the next rising edge, which take() counts as last_now + 1
          if (b.t_valid < 0) b.t_valid = last_now + 1;
          vif.arvalid = 1;
          vif.arid = b.id;
          vif.araddr = b.addr;
          vif.arlen = b.len;
          vif.arsize = b.size;
          vif.arburst = b.burst;
          vif.arlock = b.lock;
          vif.arqos = b.qos;
        end
      end
      if (!(vif.awvalid === 1'b1 && !s_aw)) begin
        vif.awvalid = 0;
        if (aw_q.size() != 0 && wr_out < wr_limit && $urandom_range(99) >= aw_gap_pct) begin
          pdc_burst b = aw_q[0];
          vif.awvalid = 1;
          vif.awid = b.id;
          vif.awaddr = b.addr;
          vif.awlen = b.len;
          vif.awsize = b.size;
          vif.awburst = b.burst;
          vif.awlock = b.lock;
          vif.awqos = b.qos;
        end
      end
      if (!(vif.wvalid === 1'b1 && !s_w)) begin
        vif.wvalid = 0;
        if (w_burst < w_q.size() && $urandom_range(99) >= w_gap_pct) begin
          pdc_burst b = w_q[w_burst];
          // W may lead its AW by at most w_lead bursts
          if (w_burst < aw_accepted_in_q() + w_lead) begin
            vif.wvalid = 1;
            vif.wdata = b.wdata[w_beat];
            vif.wstrb = b.wstrb[w_beat];
            vif.wlast = (w_beat == b.len);
          end
        end
      end
      vif.rready = hold_rready ? 1'b0 : ($urandom_range(99) < rready_pct);
      vif.bready = hold_bready ? 1'b0 : ($urandom_range(99) < bready_pct);
    endfunction

    function int aw_accepted_in_q();
      int n = 0;
      foreach (w_q[i]) if (w_q[i].t_accept >= 0) n++;
      return n;
    endfunction

    function string sprint_stats();
      return $sformatf("%s: reads %0d writes %0d max outstanding %0d/%0d, read latency worst %0d mean %0d",
                       name, reads_done, writes_done, max_rd_out, max_wr_out, lat_worst,
                       lat_count ? lat_sum / lat_count : 0);
    endfunction
  endclass

  // APB master and the firmware steps
  class pdc_firmware;
    virtual pdc_apb_if vif;
    pdc_config cfg;
    pdc_timing sets[3];
    string name = "firmware";
    logic [31:0] cmd_list[64];
    int list_len;
    bit last_slverr;
    bit aborted;
    int timeout_cycles = 200000;

    function new(virtual pdc_apb_if vif, pdc_config cfg, pdc_timing sets[3]);
      this.vif = vif;
      this.cfg = cfg;
      this.sets = sets;
    endfunction

    function void idle();
      vif.psel = 0;
      vif.penable = 0;
      vif.pwrite = 0;
      vif.paddr = '0;
      vif.pwdata = '0;
    endfunction

    // One access. An APB reset in its middle ends it without a response.
    task access(bit write, logic [11:0] addr, logic [31:0] wdata, output logic [31:0] rdata);
      int waited = 0;
      aborted = 0;
      @(negedge vif.pclk);
      vif.psel = 1;
      vif.penable = 0;
      vif.pwrite = write;
      vif.paddr = addr;
      vif.pwdata = wdata;
      @(negedge vif.pclk);
      vif.penable = 1;
      forever begin
        @(posedge vif.pclk);
        if (vif.presetn !== 1'b1) begin
          aborted = 1;
          break;
        end
        if (vif.pready === 1'b1) break;
        if (++waited > 5000) begin
          pdc_report::error(name, "PREADY timeout", $sformatf("addr %h", addr));
          break;
        end
      end
      rdata = vif.prdata;
      last_slverr = vif.pslverr === 1'b1;
      @(negedge vif.pclk);
      idle();
    endtask

    task write(logic [11:0] addr, logic [31:0] data);
      logic [31:0] unused;
      access(1, addr, data, unused);
    endtask

    task read(logic [11:0] addr, output logic [31:0] data);
      access(0, addr, '0, data);
    endtask

    task expect_reg(logic [11:0] addr, logic [31:0] value, string what);
      logic [31:0] data;
      read(addr, data);
      pdc_report::check(data === value, name, "register readback",
                        $sformatf("%s at %h: %h, expected %h", what, addr, data, value));
    endtask

    // command list entries
    static function logic [31:0] cl_cmd(int op, int ma, int data, int bank = 0, int ch_mask = 3);
      logic [31:0] e = '0;
      e[31:28] = PDC_CL_TYPE_CMD;
      e[27:23] = op;
      e[22:21] = ch_mask;
      e[19:16] = bank;
      e[15:8] = ma;
      e[7:0] = data;
      return e;
    endfunction

    static function logic [31:0] cl_wait(int cycles);
      return {PDC_CL_TYPE_WAIT, 4'h0, 24'(cycles)};
    endfunction

    static function logic [31:0] cl_pin(bit value);
      return {PDC_CL_TYPE_RESET_PIN, 27'h0, value};
    endfunction

    static function logic [31:0] cl_phy_init(int freq);
      return {PDC_CL_TYPE_PHY_INIT, 26'h0, 2'(freq)};
    endfunction

    function void add(logic [31:0] entry);
      cmd_list[list_len++] = entry;
    endfunction

    // Init list at 0, then one MR list per set point. The MR values only have to differ per
    // set point, the device model does not interpret them.
    function void build_lists();
      int zq_wait = (sets[0].tzqcal + 1) / 2 + 8;
      int zq_lat = (sets[0].tzqlat + 1) / 2 + 4;
      list_len = 0;
      cfg.list_init_start = 0;
      add(cl_pin(0));
      add(cl_wait(20));
      add(cl_pin(1));
      add(cl_wait(40));
      add(cl_phy_init(0));
      add(cl_cmd(PDC_OP_MRW1, 1, 8'h30));
      add(cl_cmd(PDC_OP_MRW1, 2, 8'h2d));
      add(cl_cmd(PDC_OP_MRW1, 3, 8'h31));
      add(cl_cmd(PDC_OP_MRW1, 13, 8'h00));
      add(cl_cmd(PDC_OP_MPC, 0, PDC_MPC_ZQ_START));
      add(cl_wait(zq_wait));
      add(cl_cmd(PDC_OP_MPC, 0, PDC_MPC_ZQ_LATCH));
      add(cl_wait(zq_lat));
      add({PDC_CL_TYPE_END, 28'h0});
      cfg.list_init_len = list_len;
      for (int sp = 0; sp < 3; sp++) begin
        cfg.list_sp_start[sp] = list_len;
        add(cl_cmd(PDC_OP_MRW1, 1, 8'h30 - 8'(16 * sp)));
        add(cl_cmd(PDC_OP_MRW1, 2, 8'h2d - 8'(16 * sp)));
        add({PDC_CL_TYPE_END, 28'h0});
        cfg.list_sp_len[sp] = 3;
      end
    endfunction

    task program_all();
      logic [31:0] unused;
      for (int i = 0; i < list_len; i++) write(PDC_REG_CMD_LIST + 12'(4 * i), cmd_list[i]);
      for (int n = 0; n < 3; n++)
        for (int i = 0; i < PDC_TIMING_WORDS; i++)
          write(PDC_REG_TBANK0 + 12'(PDC_TIMING_STRIDE * n + 4 * i), sets[n].word(i));
      program_config();
    endtask

    // SCHED_WM2 is left at its reset value, which the tests use for the early end of a write
    // batch, and top_regs_wm2 checks it on its own.
    function bit config_kept(int i);
      return 12'h020 + 12'(4 * i) == PDC_REG_SCHED_WM2;
    endfunction

    task program_config();
      for (int i = 0; i < PDC_CFG_WORDS; i++)
        if (!config_kept(i)) write(12'h020 + 12'(4 * i), cfg.word(i));
    endtask

    // every config word reads back as written, undefined bits as zero
    task check_config();
      for (int i = 0; i < PDC_CFG_WORDS; i++)
        if (!config_kept(i)) expect_reg(12'h020 + 12'(4 * i), cfg.word(i), "config word");
    endtask

    task wait_status(int lsb, int width, int value, string what);
      logic [31:0] data;
      int polls = 0;
      forever begin
        read(PDC_REG_STATUS, data);
        if (((data >> lsb) & ((1 << width) - 1)) == value) break;
        if (++polls > timeout_cycles / 16) begin
          pdc_report::error(name, "status timeout", $sformatf("%s, STATUS %h", what, data));
          break;
        end
      end
    endtask

    task init();
      write(PDC_REG_INT_ENABLE, 32'h7ff);
      write(PDC_REG_CTRL, 32'h1);
      wait_status(PDC_STATUS_CH_INIT_DONE_LSB, 2, 3, "CH_INIT_DONE");
    endtask

    task clear_interrupts(output logic [31:0] status);
      read(PDC_REG_INT_STATUS, status);
      write(PDC_REG_INT_STATUS, status);
    endtask

    task freq_request(int target);
      write(PDC_REG_CTRL, 32'(1 << PDC_CTRL_FREQ_REQ_LSB) | 32'(target << PDC_CTRL_FREQ_TARGET_LSB));
    endtask

    task freq_switch(int target);
      freq_request(target);
      wait_status(PDC_STATUS_CUR_SETPOINT_LSB, 2, target, "CUR_SETPOINT");
      wait_status(PDC_STATUS_FREQ_BUSY_LSB, 1, 0, "FREQ_BUSY low");
    endtask
  endclass

  // Refresh deadline of one channel as the specification gives it, rebuilt from the PHY commands
  // alone. Each bank is owed one refresh per TREFI, scaled by the REF_RATE entry of the code the
  // last MRR of MR4 returned, nothing is owed in self-refresh or deep sleep, and a switch to
  // another TREFIPB drops the share of the interval under way. A TIMING_LOAD keeps that share,
  // as a new code does. We compare the refreshes each bank got over whole intervals with the
  // intervals that passed.
  class pdc_refresh_ref;
    string name;
    virtual pdc_dfi_ch_if vif;
    pdc_config cfg;
    pdc_timing sets[3];
    int tolerance = 1;

    // the code the device reports, kept by the test
    int reported_code;

    // a set put in force by TIMING_LOAD, until the next handshake
    pdc_timing loaded;

    // channel state seen on the bus
    int sp;
    int sp_pending;
    int code_in_force;
    bit handshake;
    bit asleep;
    bit counting;
    real due;
    int whole;
    int paid[16];
    int code_reads;
    int code_changes;
    int sleeps;
    int loads;

    // debt in per-bank refreshes as the controller counts it, against the limits a test sets
    int paid_units;
    int owed_high_limit = -1;
    int owed_low_limit = -1;
    int owed_high;
    int owed_low;
    longint owed_high_cycle;
    longint owed_low_cycle;
    bit owed_flagged;

    // cumulative window from arming, and the window since the last mark
    bit arm_wanted;
    bit armed;
    longint arm_cycle;
    int arm_due;
    int arm_paid[16];
    bit mark_wanted;
    string mark_label;
    int mark_due;
    int mark_paid[16];
    int drift_low;
    int drift_high;
    int boundaries;

    // longest stretch without a refresh while awake
    longint awake_gap;
    longint longest_gap;
    longint longest_gap_end;

    function new(string name, virtual pdc_dfi_ch_if vif, pdc_config cfg, pdc_timing sets[3]);
      this.name = name;
      this.vif = vif;
      this.cfg = cfg;
      this.sets = sets;
    endfunction

    // at the END of the init list
    function void start(int sp);
      this.sp = sp;
      code_in_force = reported_code;
      counting = 1;
      due = 0.0;
      whole = 0;
      foreach (paid[b]) paid[b] = 0;
      paid_units = 0;
      owed_high = 0;
      owed_low = 0;
    endfunction

    function void load(pdc_timing set);
      loaded = set;
      loads++;
    endfunction

    function int trefipb();
      return (loaded != null) ? loaded.trefipb : sets[sp].trefipb;
    endfunction

    function int round();
      return cfg.ref_pair ? 8 : 16;
    endfunction

    function int owed();
      return $floor(due * real'(round()) + 1.0e-9) - paid_units;
    endfunction

    function void arm();
      arm_wanted = 1;
    endfunction

    function void mark(string label);
      mark_wanted = 1;
      mark_label = label;
    endfunction

    // one round in nCK. A round of 8 or 16 TREFIPB shifts by up to 3 without a remainder.
    function real interval();
      logic [3:0] entry = cfg.ref_rate[4*code_in_force+:4];
      real base = real'(trefipb()) * real'(round());
      real factor = real'(1 << entry[1:0]);
      return entry[3] ? base * factor : base / factor;
    endfunction

    function void command(int op, int bank, int row, bit ap);
      case (op)
        PDC_OP_MRR:
        if (row[15:8] == PDC_MR_REFRESH_RATE) begin
          code_reads++;
          if (reported_code != code_in_force) code_changes++;
          code_in_force = reported_code;
        end
        PDC_OP_REFPB: begin
          paid[bank]++;
          if (ap) paid[bank^8]++;
          if (counting) paid_units++;
          awake_gap = 0;
        end
        PDC_OP_REFAB: begin
          foreach (paid[b]) paid[b]++;
          if (counting) paid_units += round();
          awake_gap = 0;
        end
        PDC_OP_SRE: begin
          asleep = 1;
          sleeps++;
        end
        PDC_OP_SRX: asleep = 0;
        default: ;
      endcase
    endfunction

    // once per cycle on the falling edge
    function void step();
      if (vif.dfi_reset_n !== 1'b1) begin
        counting = 0;
        armed = 0;
        asleep = 0;
      end

      // set point from the frequency handshake
      if (vif.dfi_init_start === 1'b1 && !handshake) begin
        handshake = 1;
        sp_pending = vif.dfi_frequency;
      end else if (vif.dfi_init_start !== 1'b1 && handshake) begin
        handshake = 0;
        if (sp_pending <= 2) begin
          if (sets[sp_pending].trefipb != trefipb()) due = real'(whole);
          sp = sp_pending;
        end
        loaded = null;
      end

      if (vif.dfi_cmd_valid_ph0 === 1'b1)
        command(vif.dfi_cmd_op_ph0, vif.dfi_cmd_bank_ph0, vif.dfi_cmd_row_ph0, vif.dfi_cmd_ap_ph0);
      if (vif.dfi_cmd_valid_ph1 === 1'b1)
        command(vif.dfi_cmd_op_ph1, vif.dfi_cmd_bank_ph1, vif.dfi_cmd_row_ph1, vif.dfi_cmd_ap_ph1);
      if (!counting || asleep || handshake) return;

      due += 2.0 / interval();
      awake_gap++;
      if (awake_gap > longest_gap) begin
        longest_gap = awake_gap;
        longest_gap_end = vif.cycle;
      end
      while (real'(whole + 1) <= due) begin
        whole++;
        boundary();
      end
      owed_check();
    endfunction

    function void owed_check();
      int value = owed();
      bit high = owed_high_limit >= 0 && value > owed_high_limit;
      bit low = owed_low_limit >= 0 && value < -owed_low_limit;
      if (value > owed_high) begin
        owed_high = value;
        owed_high_cycle = vif.cycle;
      end
      if (value < owed_low) begin
        owed_low = value;
        owed_low_cycle = vif.cycle;
      end
      if ((high || low) && !owed_flagged)
        pdc_report::error(name, high ? "refresh debt past POSTPONE" : "refresh debt past PULLIN",
                          $sformatf("cycle %0d: %0d per-bank refreshes owed, limits %0d and -%0d",
                                    vif.cycle, value, owed_high_limit, owed_low_limit));
      owed_flagged = high || low;
    endfunction

    // a whole interval has passed
    function void boundary();
      if (arm_wanted) begin
        arm_wanted = 0;
        armed = 1;
        arm_cycle = vif.cycle;
        arm_due = whole;
        arm_paid = paid;
        mark_due = whole;
        mark_paid = paid;
        return;
      end
      if (!armed) return;
      boundaries++;
      foreach (paid[b]) begin
        int drift = (paid[b] - arm_paid[b]) - (whole - arm_due);
        if (drift < drift_low) begin
          drift_low = drift;
          if (drift < -tolerance)
            pdc_report::error(name, "fewer refreshes than the MR4 rate gives",
                              $sformatf("cycle %0d bank %0d: %0d refreshes over %0d intervals since cycle %0d",
                                        vif.cycle, b, paid[b] - arm_paid[b], whole - arm_due, arm_cycle));
        end
        if (drift > drift_high) begin
          drift_high = drift;
          if (drift > tolerance)
            pdc_report::error(name, "more refreshes than the MR4 rate gives",
                              $sformatf("cycle %0d bank %0d: %0d refreshes over %0d intervals since cycle %0d",
                                        vif.cycle, b, paid[b] - arm_paid[b], whole - arm_due, arm_cycle));
        end
      end
      if (mark_wanted) begin
        int low = 1 << 30;
        int high = -(1 << 30);
        foreach (paid[b]) begin
          if (paid[b] - mark_paid[b] < low) low = paid[b] - mark_paid[b];
          if (paid[b] - mark_paid[b] > high) high = paid[b] - mark_paid[b];
        end
        $display("[%0d] %s: %s, code %0d, %0d intervals, %0d..%0d refreshes per bank, drift %0d..%0d since cycle %0d",
                 vif.cycle, name, mark_label, code_in_force, whole - mark_due, low, high, drift_low,
                 drift_high, arm_cycle);
        mark_wanted = 0;
        mark_due = whole;
        mark_paid = paid;
      end
    endfunction

    function void summary();
      $display("%s: %0d intervals checked from cycle %0d, drift %0d..%0d per bank, %0d MR4 reads, %0d code changes, %0d self-refresh entries, longest gap %0d cycles awake to cycle %0d",
               name, boundaries, arm_cycle, drift_low, drift_high, code_reads, code_changes, sleeps,
               longest_gap, longest_gap_end);
      $display("%s: owed %0d (cycle %0d) to %0d (cycle %0d) per-bank refreshes, %0d timing loads",
               name, owed_low, owed_low_cycle, owed_high, owed_high_cycle, loads);
      pdc_report::check(armed && boundaries > 0, name, "no whole interval checked",
                        $sformatf("%0d intervals", boundaries));
    endfunction
  endclass

  // cover points of the test plan
  class pdc_coverage;
    int burst_type, size, len_class, resp, write;
    int pwr_state, set_point, ref_mode, hazard;

    covergroup cg_burst;
      cp_type: coverpoint burst_type { bins fixed = {0}; bins incr = {1}; bins wrap = {2}; }
      cp_size: coverpoint size { bins sz[] = {[0:5]}; }
      cp_len: coverpoint len_class { bins one = {0}; bins short_len = {1}; bins mid = {2}; bins long_len = {3}; }
      cp_dir: coverpoint write;
      x_type_size_len: cross cp_type, cp_size, cp_len;
    endgroup

    covergroup cg_resp;
      cp_resp: coverpoint resp { bins okay = {0}; bins slverr = {2}; bins decerr = {3}; }
      cp_dir: coverpoint write;
      x_resp_dir: cross cp_resp, cp_dir;
    endgroup

    covergroup cg_state;
      cp_pwr: coverpoint pwr_state { bins st[] = {[0:4]}; }
      cp_sp: coverpoint set_point { bins sp[] = {[0:2]}; }
      cp_ref: coverpoint ref_mode { bins refpb = {0}; bins refab = {1}; bins pair = {2}; }
    endgroup

    covergroup cg_hazard;
      cp_hazard: coverpoint hazard { bins kinds[] = {[0:5]}; }
    endgroup

    // the same points as plain counts for the log
    int hits[string];

    function new();
      cg_burst = new();
      cg_resp = new();
      cg_state = new();
      cg_hazard = new();
    endfunction

    function void hit(string what);
      if (hits.exists(what)) hits[what]++;
      else hits[what] = 1;
    endfunction

    function void burst(pdc_burst b);
      int beats = b.len + 1;
      burst_type = b.burst;
      size = b.size;
      len_class = (beats == 1) ? 0 : (beats <= 4) ? 1 : (beats <= 16) ? 2 : 3;
      write = b.write;
      resp = b.resp;
      cg_burst.sample();
      cg_resp.sample();
      hit($sformatf("burst %s type %0d size %0d len class %0d", write ? "W" : "R", burst_type, size,
                    len_class));
      hit($sformatf("resp %s %0d", write ? "W" : "R", resp));
    endfunction

    function void state(int pwr, int sp);
      pwr_state = pwr;
      set_point = sp;
      cg_state.sample();
      hit($sformatf("power state %0d", pwr));
      hit($sformatf("set point %0d", sp));
    endfunction

    function void refresh(int mode);
      ref_mode = mode;
      cg_state.sample();
      hit($sformatf("refresh mode %0d", mode));
    endfunction

    function void hazard_hit(int kind, string what);
      hazard = kind;
      cg_hazard.sample();
      hit($sformatf("hazard %0d %s", kind, what));
    endfunction

    function void print();
      foreach (hits[what]) $display("COVER %6d  %s", hits[what], what);
    endfunction
  endclass

endpackage
