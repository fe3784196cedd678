// Reference, channel stand-in and AXI masters of the port testbench
package pdc_port_pkg;

`include "pdc_regmap.vh"

  typedef logic [255:0] gran_t;
  typedef class axi_burst;

  // one line access: the address of the line's granule 0 and the granules it holds
  typedef struct {
    longint     line;
    logic [1:0] gmask;
  } access_t;

  localparam int RD_LIMIT = 32;
  localparam int WR_LIMIT = 16;
  localparam int RD_SLOTS = 32;
  localparam byte unsigned FILL = 8'hEE;

  // pass and fail bookkeeping
  class port_log;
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

    static function bit finish();
      if (errors == 0 && checks > 0) begin
        $display("%0d checks", checks);
        $display("TEST PASSED");
        return 1'b1;
      end
      $display("%0d checks, %0d errors", checks, errors);
      $display("TEST FAILED");
      return 1'b0;
    endfunction
  endclass

  // Address map, error rules and beat addresses as the interface specification and AXI state
  // them. Nothing here is taken from the RTL.
  class port_ref;
    int unsigned   ch_bit;
    logic [17:0]   bg_hash0;
    logic [17:0]   bg_hash1;
    logic [17:0]   ba_hash0;
    logic [17:0]   ba_hash1;
    int unsigned   capacity_mib;

    function void to_local(longint addr, output bit ch, output longint local_addr);
      int k = 6 + ch_bit;
      longint low = (64'd1 << k) - 1;
      ch = addr[k];
      local_addr = ((addr >> (k + 1)) << k) | (addr & low);
    endfunction

    // the channel side rebuilds the local address from the device fields
    function longint from_fields(logic [3:0] bank, logic [17:0] row, logic [5:0] col);
      logic [32:0] local_addr = '0;
      local_addr[32:15] = row;
      local_addr[12:8]  = col[5:1];
      local_addr[5]     = col[0];
      local_addr[7:6]   = bank[3:2] ^ {^(row & bg_hash1), ^(row & bg_hash0)};
      local_addr[14:13] = bank[1:0] ^ {^(row & ba_hash1), ^(row & ba_hash0)};
      return longint'(local_addr);
    endfunction

    function logic [1:0] response(longint addr, int len, int size, int burst);
      longint nbytes = 64'd1 << size;
      longint last_byte;
      bit slverr = 0;
      if (size > 5 || burst == 3) begin
        slverr = 1;
      end else if (burst == 1) begin
        last_byte = (addr / nbytes) * nbytes + (len + 1) * nbytes - 1;
        slverr = (last_byte >> 12) != (addr >> 12);
      end else if (burst == 0) begin
        slverr = len > 15;
      end else begin
        slverr = !(len inside {1, 3, 7, 15}) || (addr % nbytes) != 0;
      end
      if (slverr) return 2'd2;
      if ((addr >> 20) >= capacity_mib) return 2'd3;
      return 2'd0;
    endfunction

    function void beat_addrs(input longint addr, input int len, input int size, input int burst, ref longint addrs[$]);
      longint nbytes = 64'd1 << size;
      longint aligned = (addr / nbytes) * nbytes;
      longint window = (len + 1) * nbytes;
      longint lower = (addr / window) * window;
      addrs.delete();
      for (int n = 0; n <= len; n++) begin
        case (burst)
          0: addrs.push_back(addr);
          1: addrs.push_back(n == 0 ? addr : aligned + n * nbytes);
          default: addrs.push_back(lower + (addr - lower + n * nbytes) % window);
        endcase
      end
    endfunction

    // Consecutive beats in one granule make one granule, except that a FIXED read reads its
    // granule once per beat.
    function void granules(axi_burst b, bit is_write, ref longint list[$]);
      longint addrs[$];
      beat_addrs(b.addr, b.len, b.size, b.burst, addrs);
      list.delete();
      foreach (addrs[n]) begin
        if (n == 0 || (b.burst == 0 && !is_write) || addrs[n] / 32 != addrs[n-1] / 32) begin
          list.push_back((addrs[n] / 32) * 32);
        end
      end
    endfunction

    // A granule joins the access before it when that access holds only granule 0 of the same
    // 64-byte line and this granule is granule 1, so an access is ascending within its line.
    function void accesses(axi_burst b, bit is_write, ref access_t list[$]);
      longint grans[$];
      granules(b, is_write, grans);
      list.delete();
      foreach (grans[n]) begin
        longint line = (grans[n] / 64) * 64;
        int g = int'((grans[n] / 32) % 2);
        if (list.size() != 0 && g == 1 && list[$].line == line && list[$].gmask == 2'b01) begin
          list[$].gmask = 2'b11;
        end else begin
          access_t a;
          a.line  = line;
          a.gmask = g == 1 ? 2'b10 : 2'b01;
          list.push_back(a);
        end
      end
    endfunction

    function int urgency(int qos);
      return int'(qos >= 4) + int'(qos >= 8) + int'(qos >= 12);
    endfunction

    // bytes of a beat run from its address to the end of its beat
    function int beat_bytes(longint addr, int size);
      longint nbytes = 64'd1 << size;
      return int'(nbytes - addr % nbytes);
    endfunction
  endclass

  // one AXI burst with its expected read data or its write data
  class axi_burst;
    int          id;
    longint      addr;
    int          len;
    int          size;
    int          burst;
    int          qos;
    bit          lock;
    logic [1:0]  resp;
    int          accesses;
    longint      accesses_before;
    gran_t       data[$];
    logic [31:0] strb[$];

    // the fields of its AR or AW
    function void address(output logic [7:0] out_id, output logic [33:0] out_addr,
                          output logic [7:0] out_len, output logic [2:0] out_size,
                          output logic [1:0] out_burst, output logic out_lock,
                          output logic [3:0] out_qos);
      out_id    = 8'(id);
      out_addr  = 34'(addr);
      out_len   = 8'(len);
      out_size  = 3'(size);
      out_burst = 2'(burst);
      out_lock  = lock;
      out_qos   = 4'(qos);
    endfunction
  endclass

  // The stand-in for both channels. It takes requests with random ready, answers reads after
  // a random delay from its own memory, indexed by the channel-local address that it rebuilds
  // from bank, row and column, and sometimes forwards. Writes land in its memory when they are
  // taken, and their admission pulses follow at random.
  class chan_standin;
    typedef struct {
      longint due;
      int     slot;
      gran_t  data;
    } read_item;

    virtual pdc_port_if vif;
    port_ref            rf;
    int                 port;
    byte unsigned       mem[2][longint];
    read_item           device_q[2][$];
    read_item           forward_q[2][$];
    bit                 forward_go[2];
    read_item           forward_next[2];
    int                 admit_pending[2];
    longint             admitted;
    access_t            expect_rd[$];
    int                 expect_rd_urg[$];
    access_t            expect_wr[$];
    int                 expect_wr_urg[$];
    bit                 expect_disp;
    int                 rd_ready_pct = 70;
    int                 wr_ready_pct = 70;
    int                 forward_pct = 10;
    int                 admit_pct = 40;
    int                 noise_pct = 10;
    int                 delay_min[2] = '{2, 2};
    int                 delay_max[2] = '{40, 40};
    longint             cycle;
    int                 reads;
    int                 writes;
    int                 forwards;
    int                 pairs;
    int                 max_in_flight[2];

    function new(virtual pdc_port_if vif, port_ref rf, int port);
      this.vif  = vif;
      this.rf   = rf;
      this.port = port;
    endfunction

    function byte unsigned peek(bit ch, longint local_addr);
      return mem[ch].exists(local_addr) ? mem[ch][local_addr] : FILL;
    endfunction

    function gran_t read_granule(bit ch, longint local_addr);
      gran_t data;
      for (int i = 0; i < 32; i++) data[i*8 +: 8] = peek(ch, local_addr + i);
      return data;
    endfunction

    function gran_t noise();
      gran_t data;
      for (int i = 0; i < 8; i++) data[i*32 +: 32] = $urandom();
      return data;
    endfunction

    function int other_port();
      return (port + $urandom_range(3, 1)) % 4;
    endfunction

    // One return on the data or forward bus of a channel, the item when there is one and
    // otherwise now and then noise for another port. The fields keep their values while valid
    // is low.
    function void put_return(bit have, read_item item, output logic valid,
                             inout logic [1:0] to_port, inout logic [4:0] slot, inout gran_t data);
      valid = 1'b0;
      if (have) begin
        valid   = 1'b1;
        to_port = 2'(port);
        slot    = 5'(item.slot);
        data    = item.data;
      end else if ($urandom_range(99, 0) < noise_pct) begin
        valid   = 1'b1;
        to_port = 2'(other_port());
        slot    = 5'($urandom());
        data    = noise();
      end
    endfunction

    function bit outstanding();
      return device_q[0].size() + device_q[1].size() + forward_q[0].size() + forward_q[1].size()
           + admit_pending[0] + admit_pending[1] != 0 || forward_go[0] || forward_go[1];
    endfunction

    // requests leave in split order, so each one must be the next access of the reference
    function void check_access(string what, ref access_t list[$], ref int urgs[$], input bit ch,
                               input longint local_line, input logic [1:0] gmask,
                               input logic [1:0] urg);
      bit expect_ch;
      longint expect_local;
      if (list.size() == 0) begin
        port_log::check(0, $sformatf("%s request without an access due", what));
        return;
      end
      rf.to_local(list[0].line, expect_ch, expect_local);
      port_log::check(ch == expect_ch && local_line == expect_local && gmask == list[0].gmask
                      && urg == 2'(urgs[0]),
                      $sformatf("%s line %h: channel %0d local %h mask %b urgency %0d, %s %0d %h %b %0d",
                                what, list[0].line, ch, local_line, gmask, urg, "expected",
                                expect_ch, expect_local, list[0].gmask, urgs[0]));
      void'(list.pop_front());
      void'(urgs.pop_front());
    endfunction

    // slots handed out whose data has not come back yet
    function int in_flight(bit ch);
      return device_q[ch].size() + forward_q[ch].size() + int'(forward_go[ch]);
    endfunction

    function bit slot_in_flight(bit ch, int slot);
      foreach (device_q[ch][i]) if (device_q[ch][i].slot == slot) return 1'b1;
      foreach (forward_q[ch][i]) if (forward_q[ch][i].slot == slot) return 1'b1;
      return forward_go[ch] && forward_next[ch].slot == slot;
    endfunction

    function void flush();
      foreach (device_q[ch]) device_q[ch].delete();
      foreach (forward_q[ch]) forward_q[ch].delete();
      forward_go    = '{0, 0};
      admit_pending = '{0, 0};
      admitted      = 0;
      expect_rd.delete();
      expect_rd_urg.delete();
      expect_wr.delete();
      expect_wr_urg.delete();
    endfunction

    function void reset_drive();
      vif.rd_ready_ch = '0;
      vif.wr_ready_ch = '0;
      vif.rdata_valid = '0;
      vif.fwd_valid   = '0;
      vif.adm_wr_done = '0;
      vif.rdata_port  = '0;
      vif.rdata_slot  = '0;
      vif.rdata_data  = '0;
      vif.fwd_port    = '0;
      vif.fwd_slot    = '0;
      vif.fwd_data    = '0;
    endfunction

    function void drive();
      for (int ch = 0; ch < 2; ch++) begin
        int pick = -1;

        vif.rd_ready_ch[ch] = $urandom_range(99, 0) < rd_ready_pct;
        vif.wr_ready_ch[ch] = $urandom_range(99, 0) < wr_ready_pct;

        // device data, earliest due first
        foreach (device_q[ch][i]) begin
          if (device_q[ch][i].due <= cycle && (pick < 0 || device_q[ch][i].due < device_q[ch][pick].due)) begin
            pick = i;
          end
        end
        put_return(pick >= 0, (pick >= 0) ? device_q[ch][pick] : forward_next[ch],
                   vif.rdata_valid[ch], vif.rdata_port[ch*2+:2], vif.rdata_slot[ch*5+:5],
                   vif.rdata_data[ch*256+:256]);
        if (pick >= 0) device_q[ch].delete(pick);

        // forwarded data, one cycle after ready was seen
        put_return(forward_go[ch], forward_next[ch], vif.fwd_valid[ch], vif.fwd_port[ch*2+:2],
                   vif.fwd_slot[ch*5+:5], vif.fwd_data[ch*256+:256]);
        forward_go[ch] = 1'b0;

        // admission pulses
        vif.adm_wr_done[ch] = 1'b0;
        if (admit_pending[ch] > 0 && $urandom_range(99, 0) < admit_pct) begin
          vif.adm_wr_done[ch] = 1'b1;
          admit_pending[ch]--;
          admitted++;
        end
      end
    endfunction

    function void sample();
      // read request, one device read per granule of the mask
      if (vif.rd_valid && vif.rd_ready_ch[vif.rd_ch]) begin
        bit ch = vif.rd_ch;
        longint local_line = rf.from_fields(vif.rd_bank, vif.rd_row, {vif.rd_line, 1'b0});
        check_access("read", expect_rd, expect_rd_urg, ch, local_line, vif.rd_gmask, vif.rd_urg);
        port_log::check(vif.rd_disp == expect_disp, "display bit of a read request");
        port_log::check(vif.rd_gmask != 2'b11 || vif.rd_slot[4:0] != vif.rd_slot[9:5],
                        $sformatf("both granules of a read access on slot %0d", vif.rd_slot[4:0]));
        port_log::check(in_flight(ch) + $countones(vif.rd_gmask) <= RD_SLOTS,
                        $sformatf("read access with %0d slots of channel %0d in flight",
                                  in_flight(ch), ch));
        if (vif.rd_gmask == 2'b11) pairs++;
        for (int g = 0; g < 2; g++) begin
          if (vif.rd_gmask[g]) begin
            read_item item;
            item.slot = vif.rd_slot[g*5 +: 5];
            port_log::check(!slot_in_flight(ch, item.slot),
                            $sformatf("slot %0d of channel %0d handed out again before its data",
                                      item.slot, ch));
            item.data = read_granule(ch, local_line + 32 * g);
            item.due  = cycle + $urandom_range(delay_max[ch], delay_min[ch]);
            reads++;
            if ($urandom_range(99, 0) < forward_pct) begin
              forward_q[ch].push_back(item);
              forwards++;
            end else begin
              device_q[ch].push_back(item);
            end
          end
        end
        if (in_flight(ch) > max_in_flight[ch]) max_in_flight[ch] = in_flight(ch);
      end

      // write request, one admission per access
      if (vif.wr_valid && vif.wr_ready_ch[vif.wr_ch]) begin
        bit ch = vif.wr_ch;
        longint local_line = rf.from_fields(vif.wr_bank, vif.wr_row, {vif.wr_line, 1'b0});
        check_access("write", expect_wr, expect_wr_urg, ch, local_line, vif.wr_gmask, vif.wr_urg);
        for (int g = 0; g < 2; g++) begin
          port_log::check(vif.wr_gmask[g] || vif.wr_strb[g*32 +: 32] == '0,
                          $sformatf("write strobes %h outside the mask %b", vif.wr_strb,
                                    vif.wr_gmask));
        end
        for (int i = 0; i < 64; i++) begin
          if (vif.wr_strb[i]) mem[ch][local_line + i] = vif.wr_data[i*8 +: 8];
        end
        admit_pending[ch]++;
        writes++;
      end

      // forwards start where the port shows room
      for (int ch = 0; ch < 2; ch++) begin
        if (vif.fwd_ready[ch] && !forward_go[ch] && forward_q[ch].size() > 0
            && forward_q[ch][0].due <= cycle) begin
          forward_next[ch] = forward_q[ch].pop_front();
          forward_go[ch]   = 1'b1;
        end
      end
      cycle++;
    endfunction

    // the accesses of the reference split of an accepted burst, in order
    function void expect_burst(axi_burst b, bit is_write);
      access_t list[$];
      if (b.resp != 2'd0) return;
      rf.accesses(b, is_write, list);
      foreach (list[i]) begin
        if (is_write) begin
          expect_wr.push_back(list[i]);
          expect_wr_urg.push_back(rf.urgency(b.qos));
        end else begin
          expect_rd.push_back(list[i]);
          expect_rd_urg.push_back(rf.urgency(b.qos));
        end
      end
    endfunction
  endclass

  // the stand-in, beat counts and outstanding limit of the read and the write side
  class axi_side;
    virtual pdc_port_if vif;
    chan_standin        chans;
    int                 gap_pct = 30;
    int                 outstanding;
    int                 max_outstanding;
    int                 stall;
    int                 error_bursts;
    int                 done;
    int                 beats;
    longint             cycle;
    longint             first_beat = -1;
    longint             last_beat;

    function new(virtual pdc_port_if vif, chan_standin chans);
      this.vif   = vif;
      this.chans = chans;
    endfunction

    // the next burst to present, unless this cycle is a gap
    function void take_next(ref axi_burst queue[$], ref axi_burst cur, ref bit pending);
      if (!pending && queue.size() != 0 && $urandom_range(99, 0) >= gap_pct) begin
        cur     = queue.pop_front();
        pending = 1'b1;
      end
    endfunction

    function void accepted(axi_burst b, int limit, string what);
      outstanding++;
      if (b.resp != 2'd0) error_bursts++;
      if (outstanding > max_outstanding) max_outstanding = outstanding;
      port_log::check(outstanding <= limit, $sformatf("%0d %s bursts outstanding", outstanding, what));
    endfunction

    // READY may be low for three cycles at most while the limit is not reached
    function void ready_wait(bit valid, bit ready, int limit, string name);
      if (valid && !ready && outstanding < limit) begin
        stall++;
        port_log::check(stall < 4, $sformatf("%s low with %0d bursts outstanding", name, outstanding));
      end else begin
        stall = 0;
      end
    endfunction
  endclass

  // AR and R: drives read bursts, checks every beat against the reference, per-ID order,
  // bursts never interleaved and the outstanding limit
  class axi_reader extends axi_side;
    axi_burst           to_send[$];
    axi_burst           expect_q[256][$];
    axi_burst           ar_cur;
    bit                 ar_pending;
    axi_burst           open;
    int                 open_beat;
    int                 rready_pct = 80;

    function new(virtual pdc_port_if vif, chan_standin chans);
      super.new(vif, chans);
    endfunction

    function bit busy();
      return to_send.size() != 0 || ar_pending || outstanding != 0;
    endfunction

    function void flush();
      to_send.delete();
      foreach (expect_q[id]) expect_q[id].delete();
      ar_pending  = 1'b0;
      open        = null;
      outstanding = 0;
      stall       = 0;
    endfunction

    function void drive();
      take_next(to_send, ar_cur, ar_pending);
      vif.arvalid = ar_pending;
      if (ar_pending)
        ar_cur.address(vif.arid, vif.araddr, vif.arlen, vif.arsize, vif.arburst, vif.arlock,
                       vif.arqos);
      vif.rready = $urandom_range(99, 0) < rready_pct;
    endfunction

    function void sample();
      // AR and its limit
      if (vif.arvalid && vif.arready) begin
        expect_q[ar_cur.id].push_back(ar_cur);
        chans.expect_burst(ar_cur, 1'b0);
        ar_pending = 1'b0;
        accepted(ar_cur, RD_LIMIT, "read");
      end
      ready_wait(vif.arvalid, vif.arready, RD_LIMIT, "ARREADY");

      // R beat
      if (vif.rvalid && vif.rready) begin
        int id = vif.rid;
        if (open == null) begin
          if (expect_q[id].size() == 0) begin
            port_log::check(0, $sformatf("R beat of ID %0d without an outstanding burst", id));
            return;
          end
          open      = expect_q[id][0];
          open_beat = 0;
        end else begin
          port_log::check(id == open.id, $sformatf("R of ID %0d inside a burst of ID %0d", id, open.id));
        end
        port_log::check(vif.rdata === open.data[open_beat],
                        $sformatf("RDATA ID %0d addr %h len %0d size %0d burst %0d beat %0d: %h, expected %h",
                                  open.id, open.addr, open.len, open.size, open.burst, open_beat,
                                  vif.rdata, open.data[open_beat]));
        port_log::check(vif.rresp === open.resp,
                        $sformatf("RRESP ID %0d addr %h beat %0d: %0d, expected %0d",
                                  open.id, open.addr, open_beat, vif.rresp, open.resp));
        port_log::check(vif.rlast === (open_beat == open.len),
                        $sformatf("RLAST ID %0d addr %h beat %0d of %0d", open.id, open.addr, open_beat, open.len));
        beats++;
        if (first_beat < 0) first_beat = cycle;
        last_beat = cycle;
        open_beat++;
        if (vif.rlast || open_beat > open.len) begin
          void'(expect_q[open.id].pop_front());
          open = null;
          outstanding--;
          done++;
        end
      end
      cycle++;
    endfunction
  endclass

  // AW, W and B: drives write bursts with W free to run ahead of AW, checks every B against
  // the AW order and the outstanding limit
  class axi_writer extends axi_side;
    axi_burst           aw_q[$];
    axi_burst           w_q[$];
    axi_burst           b_expect[$];
    axi_burst           aw_cur;
    bit                 aw_pending;
    axi_burst           w_cur;
    int                 w_beat;
    bit                 w_pending;
    int                 bready_pct = 80;
    longint             accesses_queued;

    function new(virtual pdc_port_if vif, chan_standin chans);
      super.new(vif, chans);
    endfunction

    function void flush();
      aw_q.delete();
      w_q.delete();
      b_expect.delete();
      aw_pending      = 1'b0;
      w_cur           = null;
      w_pending       = 1'b0;
      outstanding     = 0;
      stall           = 0;
      accesses_queued = 0;
    endfunction

    function bit busy();
      return aw_q.size() != 0 || aw_pending || w_q.size() != 0 || w_cur != null || outstanding != 0;
    endfunction

    function void drive();
      take_next(aw_q, aw_cur, aw_pending);
      vif.awvalid = aw_pending;
      if (aw_pending)
        aw_cur.address(vif.awid, vif.awaddr, vif.awlen, vif.awsize, vif.awburst, vif.awlock,
                       vif.awqos);

      if (w_cur == null && w_q.size() != 0) begin
        w_cur  = w_q.pop_front();
        w_beat = 0;
      end
      if (!w_pending && w_cur != null && $urandom_range(99, 0) >= gap_pct) begin
        w_pending = 1'b1;
      end
      vif.wvalid = w_pending;
      if (w_pending) begin
        vif.wdata = w_cur.data[w_beat];
        vif.wstrb = w_cur.strb[w_beat];
        vif.wlast = w_beat == w_cur.len;
      end
      vif.bready = $urandom_range(99, 0) < bready_pct;
    endfunction

    function void sample();
      if (vif.awvalid && vif.awready) begin
        b_expect.push_back(aw_cur);
        chans.expect_burst(aw_cur, 1'b1);
        aw_pending = 1'b0;
        accepted(aw_cur, WR_LIMIT, "write");
      end
      ready_wait(vif.awvalid, vif.awready, WR_LIMIT, "AWREADY");

      if (vif.wvalid && vif.wready) begin
        if (first_beat < 0) first_beat = cycle;
        last_beat = cycle;
        beats++;
        w_pending = 1'b0;
        w_beat++;
        if (w_beat > w_cur.len) w_cur = null;
      end

      if (vif.bvalid && vif.bready) begin
        if (b_expect.size() == 0) begin
          port_log::check(0, "B without an outstanding burst");
        end else begin
          axi_burst head = b_expect.pop_front();
          port_log::check(vif.bid === 8'(head.id) && vif.bresp === head.resp,
                          $sformatf("B ID %0d resp %0d, expected ID %0d resp %0d (AW order, addr %h)",
                                    vif.bid, vif.bresp, head.id, head.resp, head.addr));
          port_log::check(chans.admitted >= head.accesses_before + head.accesses,
                          $sformatf("B of ID %0d addr %h with %0d accesses admitted, %0d needed",
                                    head.id, head.addr, chans.admitted,
                                    head.accesses_before + head.accesses));
          outstanding--;
          done++;
        end
      end
      cycle++;
    endfunction
  endclass

  // Test sequences and end checks
  class port_env;
    virtual pdc_port_if vif;
    int                 port;
    int                 seed;
    string              name;
    port_ref            rf;
    chan_standin        chans;
    axi_reader          rd;
    axi_writer          wr;
    byte unsigned       image[longint];
    longint             read_pages[$];
    longint             write_pages[$];
    longint             decerr_page;
    int                 id_max = 3;
    int                 error_pct = 10;
    int                 narrow_pct = 60;
    longint             cycle_limit = 400000;
    longint             cycles;
    int                 kinds[string];

    function new(virtual pdc_port_if vif, int port, int seed, string name);
      this.vif  = vif;
      this.port = port;
      this.seed = seed;
      this.name = name;
      rf    = new();
      chans = new(vif, rf, port);
      rd    = new(vif, chans);
      wr    = new(vif, chans);
    endfunction

    function byte unsigned peek(longint addr);
      return image.exists(addr) ? image[addr] : FILL;
    endfunction

    function void poke(longint addr, byte unsigned value);
      bit ch;
      longint local_addr;
      image[addr] = value;
      rf.to_local(addr, ch, local_addr);
      chans.mem[ch][local_addr] = value;
    endfunction

    function logic [1279:0] make_cfg();
      logic [1279:0] cfg = '0;
      cfg[PDC_CFG_MAP_CTRL_CH_BIT_MSB:PDC_CFG_MAP_CTRL_CH_BIT_LSB]           = 4'(rf.ch_bit);
      cfg[PDC_CFG_MAP_BG_HASH0_MASK_MSB:PDC_CFG_MAP_BG_HASH0_MASK_LSB]       = rf.bg_hash0;
      cfg[PDC_CFG_MAP_BG_HASH1_MASK_MSB:PDC_CFG_MAP_BG_HASH1_MASK_LSB]       = rf.bg_hash1;
      cfg[PDC_CFG_MAP_BA_HASH0_MASK_MSB:PDC_CFG_MAP_BA_HASH0_MASK_LSB]       = rf.ba_hash0;
      cfg[PDC_CFG_MAP_BA_HASH1_MASK_MSB:PDC_CFG_MAP_BA_HASH1_MASK_LSB]       = rf.ba_hash1;
      cfg[PDC_CFG_MAP_CAPACITY_MIB_MSB:PDC_CFG_MAP_CAPACITY_MIB_LSB]         = 15'(rf.capacity_mib);
      cfg[PDC_CFG_QOS_URGENCY_THR1_MSB:PDC_CFG_QOS_URGENCY_THR1_LSB]         = 4'd4;
      cfg[PDC_CFG_QOS_URGENCY_THR2_MSB:PDC_CFG_QOS_URGENCY_THR2_LSB]         = 4'd8;
      cfg[PDC_CFG_QOS_URGENCY_THR3_MSB:PDC_CFG_QOS_URGENCY_THR3_LSB]         = 4'd12;
      cfg[PDC_CFG_QOS_DISPLAY_PORTS_LSB + port]                              = chans.expect_disp;
      return cfg;
    endfunction

    function longint random_page(longint below);
      return longint'($urandom_range(int'((below >> 12) - 1), 0)) << 12;
    endfunction

    function void setup_map(int unsigned ch_bit);
      rf.ch_bit       = ch_bit;
      rf.bg_hash0     = 18'($urandom());
      rf.bg_hash1     = 18'($urandom());
      rf.ba_hash0     = 18'($urandom());
      rf.ba_hash1     = 18'($urandom());
      rf.capacity_mib = $urandom_range(12000, 256);
      decerr_page     = ((longint'(rf.capacity_mib) << 20) + random_page(64'd1 << 30)) & ~64'hFFF;
      if (decerr_page >= (64'd1 << 34)) decerr_page = (64'd1 << 34) - 4096;
    endfunction

    // pages of known random bytes
    function void fill_pages(ref longint pages[$], input int count);
      longint limit = longint'(rf.capacity_mib) << 20;
      for (int i = 0; i < count; i++) begin
        longint page = random_page(limit);
        pages.push_back(page);
        for (int b = 0; b < 4096; b++) poke(page + b, byte'($urandom()));
      end
    endfunction

    // a legal burst in the page, or one of the error cases
    function axi_burst make_burst(longint page, bit allow_error);
      axi_burst b = new();
      int pick = $urandom_range(99, 0);
      longint offset;
      longint nbytes;
      int most;

      b.id    = $urandom_range(id_max, 0);
      b.qos   = $urandom_range(15, 0);
      b.lock  = $urandom_range(9, 0) == 0;
      b.burst = pick < 55 ? 1 : (pick < 80 ? 2 : 0);
      b.size  = $urandom_range(99, 0) < narrow_pct ? $urandom_range(4, 0) : 5;
      nbytes  = 64'd1 << b.size;
      offset  = $urandom_range(4095, 0);
      case (b.burst)
        1: begin
          if ($urandom_range(1, 0)) offset = (offset / nbytes) * nbytes;
          b.len = $urandom_range(99, 0) < 80 ? $urandom_range(15, 0) : $urandom_range(255, 0);
          most  = int'((4096 - (offset / nbytes) * nbytes) / nbytes) - 1;
          if (b.len > most) b.len = most;
        end
        2: begin
          b.len  = (2 << $urandom_range(3, 0)) - 1;
          offset = (offset / nbytes) * nbytes;
        end
        default: b.len = $urandom_range(15, 0);
      endcase
      b.addr = page + offset;

      if (allow_error && $urandom_range(99, 0) < error_pct) begin
        case ($urandom_range(4, 0))
          0: begin
            b.addr = decerr_page + offset;
            kinds["decerr"]++;
          end
          1: begin
            b.burst = 1;
            b.addr  = page + 4096 - nbytes * $urandom_range(4, 1);
            b.len   = $urandom_range(20, 4);
            kinds["cross"]++;
          end
          2: begin
            b.burst = 2;
            b.len   = $urandom_range(1, 0) ? $urandom_range(30, 16) : 2 * $urandom_range(7, 0);
            kinds["wrap_len"]++;
          end
          3: begin
            b.burst = 2;
            b.size  = $urandom_range(5, 1);
            b.len   = 3;
            b.addr  = page + ($urandom_range(4095, 0) | 1);
            kinds["wrap_align"]++;
          end
          default: begin
            b.burst = 0;
            b.len   = $urandom_range(31, 16);
            kinds["fixed_len"]++;
          end
        endcase
      end
      b.resp = rf.response(b.addr, b.len, b.size, b.burst);
      return b;
    endfunction

    // expected R beats: each beat on its own lanes, other lanes zero
    function void expect_read(axi_burst b);
      longint addrs[$];
      rf.beat_addrs(b.addr, b.len, b.size, b.burst, addrs);
      foreach (addrs[n]) begin
        gran_t data = '0;
        if (b.resp == 2'd0) begin
          for (int i = 0; i < rf.beat_bytes(addrs[n], b.size); i++) begin
            longint a = addrs[n] + i;
            data[(a % 32) * 8 +: 8] = peek(a);
          end
        end
        b.data.push_back(data);
      end
    endfunction

    // W beats with strobes inside the beat's lanes, applied to the image in AW order
    function void make_write(axi_burst b);
      longint addrs[$];
      rf.beat_addrs(b.addr, b.len, b.size, b.burst, addrs);
      b.accesses = 0;
      if (b.resp == 2'd0) begin
        access_t list[$];
        rf.accesses(b, 1'b1, list);
        b.accesses = list.size();
      end
      b.accesses_before = wr.accesses_queued;
      wr.accesses_queued += b.accesses;
      foreach (addrs[n]) begin
        gran_t data = chans.noise();
        logic [31:0] lanes = '0;
        int mode = $urandom_range(99, 0);
        for (int i = 0; i < rf.beat_bytes(addrs[n], b.size); i++) lanes[(addrs[n] + i) % 32] = 1'b1;
        if (mode < 20) lanes = lanes & $urandom();
        else if (mode < 23) lanes = '0;
        b.data.push_back(data);
        b.strb.push_back(lanes);
        if (b.resp == 2'd0) begin
          for (int i = 0; i < 32; i++) begin
            if (lanes[i]) begin
              longint a = (addrs[n] / 32) * 32 + i;
              poke_image_only(a, data[i*8 +: 8]);
            end
          end
        end
      end
    endfunction

    function void poke_image_only(longint addr, byte unsigned value);
      image[addr] = value;
    endfunction

    function void queue_read(axi_burst b);
      expect_read(b);
      rd.to_send.push_back(b);
    endfunction

    function void queue_write(axi_burst b);
      make_write(b);
      wr.aw_q.push_back(b);
      wr.w_q.push_back(b);
    endfunction

    // one cycle: drive after the falling edge, look at the handshakes once things settle
    task automatic step();
      @(negedge vif.clk);
      chans.drive();
      rd.drive();
      wr.drive();
      #1;
      chans.sample();
      rd.sample();
      wr.sample();
      cycles++;
    endtask

    task automatic wait_idle();
      while ((rd.busy() || wr.busy() || chans.outstanding()) && cycles < cycle_limit) step();
      port_log::check(cycles < cycle_limit,
                      $sformatf("timeout: %0d reads and %0d writes outstanding", rd.outstanding, wr.outstanding));
    endtask

    task automatic reset();
      vif.rst_n   = 1'b1;
      vif.cfg     = make_cfg();
      #1;
      vif.rst_n   = 1'b0;
      vif.arvalid = 1'b0;
      vif.awvalid = 1'b0;
      vif.wvalid  = 1'b0;
      vif.rready  = 1'b0;
      vif.bready  = 1'b0;
      chans.reset_drive();
      repeat (5) begin
        @(negedge vif.clk);
        vif.arvalid = 1'b1;
        vif.awvalid = 1'b1;
        vif.wvalid  = 1'b1;
        #1;
        port_log::check(!vif.arready && !vif.awready && !vif.wready && !vif.rvalid && !vif.bvalid
                        && !vif.rd_valid && !vif.wr_valid, "READY or VALID high in reset");
      end
      @(negedge vif.clk);
      vif.arvalid = 1'b0;
      vif.awvalid = 1'b0;
      vif.wvalid  = 1'b0;
      vif.rst_n   = 1'b1;
    endtask

    // the whole image of the written pages must be in the channel memories
    function void check_memory();
      int bad = 0;
      foreach (write_pages[p]) begin
        for (longint a = write_pages[p]; a < write_pages[p] + 4096; a++) begin
          bit ch;
          longint local_addr;
          rf.to_local(a, ch, local_addr);
          if (chans.peek(ch, local_addr) != peek(a)) begin
            bad++;
            if (bad <= 5) $display("memory at %h: %h, expected %h", a, chans.peek(ch, local_addr), peek(a));
          end
        end
      end
      port_log::check(bad == 0, $sformatf("%0d bytes of the written pages differ", bad));
    endfunction

    task automatic traffic(int reads, int writes, int readback);
      for (int i = 0; i < reads; i++) queue_read(make_burst(read_pages[$urandom_range(read_pages.size() - 1, 0)], 1));
      for (int i = 0; i < writes; i++) queue_write(make_burst(write_pages[$urandom_range(write_pages.size() - 1, 0)], 1));
      wait_idle();
      for (int i = 0; i < readback; i++) queue_read(make_burst(write_pages[$urandom_range(write_pages.size() - 1, 0)], 0));
      wait_idle();
      check_memory();
    endtask

    // An older burst holds every slot of channel 0, and a younger burst of another ID gets its
    // channel 1 granule back first. The younger one must not start before the older one.
    task automatic lock_case(int rounds);
      chans.delay_min   = '{150, 1};
      chans.delay_max   = '{300, 4};
      chans.forward_pct = 0;
      rd.rready_pct     = 50;
      rd.gap_pct        = 0;
      for (int r = 0; r < rounds; r++) begin
        longint page = read_pages[r % read_pages.size()];
        axi_burst older = new();
        axi_burst younger = new();
        older.id    = 1;
        older.addr  = page;
        older.len   = 31;
        older.size  = 5;
        older.burst = 1;
        older.resp  = rf.response(older.addr, older.len, older.size, older.burst);
        younger.id    = 2;
        younger.addr  = page + 'h7E0;
        younger.len   = 1 + 2 * (r % 2);
        younger.size  = 5 - (r % 2);
        younger.burst = 1;
        younger.resp  = rf.response(younger.addr, younger.len, younger.size, younger.burst);
        queue_read(older);
        queue_read(younger);
        wait_idle();
      end
    endtask

    // Full-width INCR streams with no backpressure must move one beat a cycle each way.
    task automatic stream();
      real read_rate;
      real write_rate;
      chans.rd_ready_pct = 100;
      chans.wr_ready_pct = 100;
      chans.forward_pct  = 0;
      chans.noise_pct    = 0;
      chans.admit_pct    = 100;
      chans.delay_min    = '{6, 6};
      chans.delay_max    = '{6, 6};
      rd.rready_pct      = 100;
      rd.gap_pct         = 0;
      wr.bready_pct      = 100;
      wr.gap_pct         = 0;
      // 16 reads, then 16 writes
      for (int i = 0; i < 32; i++) begin
        axi_burst b = new();
        bit write = i >= 16;
        int n = i % 16;
        b.id    = n % 4;
        b.addr  = write ? write_pages[n % write_pages.size()] : read_pages[n % read_pages.size()];
        b.len   = 127;
        b.size  = 5;
        b.burst = 1;
        b.resp  = rf.response(b.addr, b.len, b.size, b.burst);
        if (write) queue_write(b);
        else queue_read(b);
      end
      wait_idle();
      check_memory();
      read_rate  = real'(rd.beats) / real'(rd.last_beat - rd.first_beat + 1);
      write_rate = real'(wr.beats) / real'(wr.last_beat - wr.first_beat + 1);
      $display("R %0.3f beats a cycle, W %0.3f beats a cycle", read_rate, write_rate);
      port_log::check(read_rate > 0.95, $sformatf("R stream at %0.3f beats a cycle", read_rate));
      port_log::check(write_rate > 0.95, $sformatf("W stream at %0.3f beats a cycle", write_rate));
    endtask

    // A controller reset in the middle of traffic drops every request, and the port must
    // come back clean with READY low while the reset lasts.
    task automatic reset_in_traffic(int rounds);
      for (int r = 0; r < rounds; r++) begin
        for (int i = 0; i < 60; i++) queue_read(make_burst(read_pages[$urandom_range(read_pages.size() - 1, 0)], 1));
        for (int i = 0; i < 40; i++) queue_write(make_burst(write_pages[$urandom_range(write_pages.size() - 1, 0)], 1));
        repeat ($urandom_range(600, 50)) step();
        rd.flush();
        wr.flush();
        chans.flush();
        reset();
      end
      foreach (write_pages[p]) begin
        for (int b = 0; b < 4096; b++) poke(write_pages[p] + b, byte'($urandom()));
      end
      traffic(200, 150, 100);
    endtask

    function axi_burst directed(int id, longint addr, int len, int size, int burst);
      axi_burst b = new();
      b.id    = id;
      b.addr  = addr;
      b.len   = len;
      b.size  = size;
      b.burst = burst;
      b.qos   = $urandom_range(15, 0);
      b.resp  = rf.response(b.addr, b.len, b.size, b.burst);
      return b;
    endfunction

    // the reference split of one burst against a hand-written list of {line, mask}
    function void check_split(axi_burst b, bit is_write, longint lines[$], logic [1:0] masks[$]);
      access_t list[$];
      string got = "";
      bit ok;
      rf.accesses(b, is_write, list);
      ok = list.size() == lines.size();
      foreach (list[i]) begin
        got = {got, $sformatf(" %h/%b", list[i].line, list[i].gmask)};
        if (ok) ok = list[i].line == lines[i] && list[i].gmask == masks[i];
      end
      port_log::check(ok, $sformatf("reference split of addr %h len %0d size %0d burst %0d:%s",
                                    b.addr, b.len, b.size, b.burst, got));
    endfunction

    // random reads of the written pages, then the memory image
    task automatic read_back(int reads);
      wait_idle();
      for (int i = 0; i < reads; i++) begin
        queue_read(make_burst(write_pages[$urandom_range(write_pages.size() - 1, 0)], 0));
      end
      wait_idle();
      check_memory();
    endtask

    // WRAP bursts of two and four beats from every start granule, and narrow ones from every
    // start beat of a one-line window
    task automatic wrap_case(int rounds);
      // every start beat of the two- and four-beat windows, as read and as write
      for (int write = 0; write < 2; write++) begin
        check_split(directed(0, 'h00, 3, 5, 2), 1'(write), '{'h00, 'h40}, '{2'b11, 2'b11});
        check_split(directed(0, 'h20, 3, 5, 2), 1'(write), '{'h00, 'h40, 'h00},
                    '{2'b10, 2'b11, 2'b01});
        check_split(directed(0, 'h40, 3, 5, 2), 1'(write), '{'h40, 'h00}, '{2'b11, 2'b11});
        check_split(directed(0, 'h60, 3, 5, 2), 1'(write), '{'h40, 'h00, 'h40},
                    '{2'b10, 2'b11, 2'b01});
        check_split(directed(0, 'h00, 1, 5, 2), 1'(write), '{'h00}, '{2'b11});
        check_split(directed(0, 'h20, 1, 5, 2), 1'(write), '{'h00, 'h00}, '{2'b10, 2'b01});
        check_split(directed(0, 'h00, 3, 4, 2), 1'(write), '{'h00}, '{2'b11});
        check_split(directed(0, 'h10, 3, 4, 2), 1'(write), '{'h00, 'h00}, '{2'b11, 2'b01});
        check_split(directed(0, 'h20, 3, 4, 2), 1'(write), '{'h00, 'h00}, '{2'b10, 2'b01});
        check_split(directed(0, 'h30, 3, 4, 2), 1'(write), '{'h00, 'h00}, '{2'b10, 2'b11});
        check_split(directed(0, 'h10, 1, 4, 2), 1'(write), '{'h00}, '{2'b01});
        check_split(directed(0, 'h30, 1, 4, 2), 1'(write), '{'h00}, '{2'b10});
      end
      for (int r = 0; r < rounds; r++) begin
        longint rpage = read_pages[$urandom_range(read_pages.size() - 1, 0)];
        longint wpage = write_pages[$urandom_range(write_pages.size() - 1, 0)];
        longint base = longint'($urandom_range(31, 0)) * 128;
        for (int len = 1; len <= 3; len += 2) begin
          for (int start = 0; start <= len; start++) begin
            queue_read(directed($urandom_range(3, 0), rpage + base + start * 32, len, 5, 2));
            queue_write(directed($urandom_range(3, 0), wpage + base + start * 32, len, 5, 2));
          end
        end
        for (int start = 0; start < 4; start++) begin
          queue_read(directed($urandom_range(3, 0), rpage + base + start * 16, 3, 4, 2));
          queue_write(directed($urandom_range(3, 0), wpage + base + start * 16, 3, 4, 2));
        end
        if (r % 4 == 3) wait_idle();
      end
      read_back(100);
    endtask

    // INCR bursts that start in granule 1 and end in granule 0 of a later line
    task automatic unaligned_case(int rounds);
      check_split(directed(0, 'h1020, 3, 5, 1), 1'b0, '{'h1000, 'h1040, 'h1080},
                  '{2'b10, 2'b11, 2'b01});
      check_split(directed(0, 'h1030, 2, 4, 1), 1'b1, '{'h1000, 'h1040}, '{2'b10, 2'b01});
      for (int r = 0; r < rounds; r++) begin
        longint rpage = read_pages[$urandom_range(read_pages.size() - 1, 0)];
        longint wpage = write_pages[$urandom_range(write_pages.size() - 1, 0)];
        longint line = longint'($urandom_range(55, 0)) * 64;
        int size = $urandom_range(1, 0) ? 5 : $urandom_range(4, 2);
        int per = 32 >> size;
        int lines = $urandom_range(3, 0);
        int first = $urandom_range(per - 1, 0);
        int len = (per - first) + lines * 2 * per + $urandom_range(per, 1) - 1;
        longint offset = 32 + longint'(first) * (32 / per);
        if (r % 3 == 0) offset += $urandom_range((32 / per) - 1, 0);
        queue_read(directed($urandom_range(3, 0), rpage + line + offset, len, size, 1));
        queue_write(directed($urandom_range(3, 0), wpage + line + offset, len, size, 1));
        if (r % 8 == 7) wait_idle();
      end
      read_back(100);
    endtask

    // narrow INCR and FIXED writes that fill one line or one granule make one access each
    task automatic narrow_line_case(int rounds);
      int bursts = 0;
      int writes_before;
      wait_idle();
      writes_before = chans.writes;
      for (int r = 0; r < rounds; r++) begin
        longint wpage = write_pages[$urandom_range(write_pages.size() - 1, 0)];
        longint line = longint'($urandom_range(63, 0)) * 64;
        int size = $urandom_range(4, 0);
        int kind = $urandom_range(2, 0);
        axi_burst b;
        access_t list[$];
        logic [1:0] expect_mask;
        case (kind)
          0: b = directed($urandom_range(3, 0), wpage + line, (64 >> size) - 1, size, 1);
          1: b = directed($urandom_range(3, 0), wpage + line + 32, (32 >> size) - 1, size, 1);
          default: begin
            b = directed($urandom_range(3, 0), wpage + line + 32 * $urandom_range(1, 0), 15, size, 0);
          end
        endcase
        rf.accesses(b, 1'b1, list);
        expect_mask = kind == 0 ? 2'b11 : 2'b01 << ((b.addr / 32) % 2);
        port_log::check(list.size() == 1 && list[0].gmask == expect_mask,
                        $sformatf("reference split of a narrow write at %h: %0d accesses",
                                  b.addr, list.size()));
        queue_write(b);
        bursts++;
      end
      wait_idle();
      port_log::check(chans.writes - writes_before == bursts,
                      $sformatf("%0d narrow writes gave %0d accesses", bursts,
                                chans.writes - writes_before));
      read_back(100);
    endtask

    // An older burst holds all but one or two slots of the slow channel 0, and a younger burst
    // of another ID then needs two slots of it for each access.
    task automatic slots_case(int rounds);
      int near_full = 0;
      chans.delay_min   = '{120, 1};
      chans.delay_max   = '{250, 4};
      chans.forward_pct = 0;
      rd.rready_pct     = 60;
      rd.gap_pct        = 0;
      for (int r = 0; r < rounds; r++) begin
        longint page = read_pages[r % read_pages.size()];
        int pairs_before;
        queue_read(directed(1, page, 29 + (r % 2), 5, 1));
        case ((r / 2) % 3)
          0: queue_read(directed(2, page + 'h800, 1, 5, 1));
          1: queue_read(directed(2, page + 'h800, 5, 5, 1));
          default: queue_read(directed(2, page + 'h820, 4, 5, 1));
        endcase
        pairs_before = chans.pairs;
        while (rd.busy() && cycles < cycle_limit) begin
          if (vif.rd_valid && vif.rd_ready_ch[0] && vif.rd_gmask == 2'b11 && !vif.rd_ch
              && chans.in_flight(0) >= 29) begin
            near_full++;
          end
          step();
        end
        wait_idle();
      end
      $display("%0d two-granule accesses into the last free slots", near_full);
      port_log::check(near_full > 0, "no two-granule access with the read buffer nearly full");
      port_log::check(chans.max_in_flight[0] >= 30,
                      $sformatf("at most %0d slots of channel 0 in flight",
                                chans.max_in_flight[0]));
    endtask

    task automatic run();
      void'($urandom(seed));
      chans.expect_disp = $urandom_range(1, 0);
      $display("test %s seed %0d", name, seed);
      case (name)
        "port_lock", "port_slots": setup_map(4);
        default:     setup_map($urandom_range(9, 0));
      endcase
      if (name inside {"port_lock", "port_slots"}) begin
        rf.capacity_mib = 4096;
        for (int i = 0; i < 4; i++) begin
          longint page = longint'($urandom_range(1000, 1)) << 12;
          read_pages.push_back(page);
          for (int b = 0; b < 4096; b++) poke(page + b, byte'($urandom()));
        end
      end else begin
        fill_pages(read_pages, 6);
        fill_pages(write_pages, 6);
      end
      reset();

      case (name)
        "port_random": begin
          traffic(400, 300, 200);
        end
        "port_narrow": begin
          narrow_pct = 95;
          error_pct  = 0;
          traffic(400, 300, 300);
        end
        "port_errors": begin
          id_max    = 0;
          error_pct = 50;
          traffic(200, 200, 100);
          port_log::check(rd.error_bursts > 20 && wr.error_bursts > 20, "too few error bursts");
          port_log::check(kinds.size() == 5, $sformatf("only %0d error kinds made", kinds.size()));
        end
        "port_limits": begin
          rd.rready_pct      = 3;
          wr.bready_pct      = 3;
          rd.gap_pct         = 0;
          wr.gap_pct         = 0;
          chans.forward_pct  = 30;
          traffic(200, 120, 50);
          port_log::check(rd.max_outstanding == RD_LIMIT,
                          $sformatf("read limit not reached (%0d)", rd.max_outstanding));
          port_log::check(wr.max_outstanding == WR_LIMIT,
                          $sformatf("write limit not reached (%0d)", wr.max_outstanding));
        end
        "port_lock": begin
          lock_case(12);
        end
        "port_wrap": begin
          wrap_case(24);
        end
        "port_unaligned": begin
          unaligned_case(80);
        end
        "port_narrow_line": begin
          narrow_line_case(150);
        end
        "port_slots": begin
          slots_case(12);
        end
        "port_stream": begin
          stream();
        end
        "port_reset": begin
          reset_in_traffic(6);
        end
        default: begin
          port_log::check(0, $sformatf("unknown test %s", name));
        end
      endcase

      $display("%0d cycles, %0d R bursts, %0d R beats, %0d B", cycles, rd.done, rd.beats, wr.done);
      $display("%0d granules read (%0d forwarded, %0d two-granule accesses), %0d write accesses",
               chans.reads, chans.forwards, chans.pairs, chans.writes);
      port_log::check(rd.done > 0, "no read burst completed");
      port_log::check(chans.expect_rd.size() == 0 && chans.expect_wr.size() == 0,
                      $sformatf("%0d read and %0d write accesses never requested",
                                chans.expect_rd.size(), chans.expect_wr.size()));
      if (port_log::finish()) begin
      end
    endtask
  endclass

endpackage
