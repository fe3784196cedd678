// Scheduler, PHY and scoreboard stand-ins of the pdc_dfi_if and pdc_wr_buf testbench
package pdc_dfi_tb_pkg;

  // opcodes as numbered in the interface specification
  localparam bit [4:0] OP_ACT1  = 5'd1;
  localparam bit [4:0] OP_ACT2  = 5'd2;
  localparam bit [4:0] OP_PREPB = 5'd3;
  localparam bit [4:0] OP_PREAB = 5'd4;
  localparam bit [4:0] OP_REFPB = 5'd5;
  localparam bit [4:0] OP_REFAB = 5'd6;
  localparam bit [4:0] OP_RD    = 5'd7;
  localparam bit [4:0] OP_WR    = 5'd8;
  localparam bit [4:0] OP_MWR   = 5'd9;
  localparam bit [4:0] OP_MRW1  = 5'd10;
  localparam bit [4:0] OP_MRW2  = 5'd11;
  localparam bit [4:0] OP_MRR   = 5'd12;
  localparam bit [4:0] OP_CAS   = 5'd13;
  localparam bit [4:0] OP_MPC   = 5'd14;

  // timing word T4 holds RLPH in bits 7:0 and WLPH in bits 15:8
  localparam int TIM_RLPH = 128;
  localparam int TIM_WLPH = 136;

  localparam int ENTRIES = 32;

  typedef enum {
    ENTRY_FREE,
    ENTRY_WRITTEN,
    ENTRY_ISSUED
  } entry_state_e;

  typedef struct {
    bit [4:0]   idx;
    bit         masked;
    bit [255:0] data;
    bit [31:0]  strb;
  } write_t;

  typedef struct {
    bit [127:0] data;
    bit [15:0]  mask;
  } half_t;

  typedef struct {
    longint     ready;
    bit [127:0] data;
    bit         second;
  } phase_t;

  // one granule of a forward, last set on the final granule of its access
  typedef struct {
    bit [1:0]   port;
    bit [4:0]   slot;
    bit [255:0] data;
    bit [4:0]   idx;
    bit         last;
  } forward_t;

  typedef struct {
    bit        valid;
    bit [4:0]  op;
    bit [3:0]  bank;
    bit [17:0] row;
    bit [5:0]  col;
    bit        ap;
  } slot_t;

  function automatic bit [255:0] random_granule();
    bit [255:0] value;
    for (int i = 0; i < 8; i++) value[i*32+:32] = $urandom;
    return value;
  endfunction

  function automatic bit [511:0] random_line();
    return {random_granule(), random_granule()};
  endfunction

  // true with a probability given in parts per thousand
  function automatic bit chance(int unsigned per_mille);
    return $urandom_range(999, 0) < per_mille;
  endfunction

  class dfi_log;
    static int unsigned errors;

    static function void error(longint cycle, string message);
      errors++;
      if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, message);
    endfunction
  endclass

  // Scheduler and admission stand-in: fills write buffer lines of one or two granules, asks
  // for forwards and drives random command slots with column commands at least two phases
  // apart, one WR or MWR per granule. An entry is ENTRY_ISSUED once every granule of its mask
  // has its column. The directed fields, when set, replace one random choice each.
  class dfi_sched;
    virtual pdc_dfi_tb_if vif;

    entry_state_e state[ENTRIES];
    bit [511:0]   data[ENTRIES];
    bit [63:0]    strb[ENTRIES];
    bit [1:0]     gmask[ENTRIES];
    bit [1:0]     issued[ENTRIES];
    longint       written_at[ENTRIES];
    int           forwards[ENTRIES];
    bit [1:0]     fetched[ENTRIES];

    int           next_admit;
    bit [1:0]     next_admit_gmask;
    int           next_column;
    int           next_column_gran;
    int           next_forward;
    int           next_forward_port;
    bit [1:0]     next_forward_gmask;
    bit [3:0]     ready_low;

    write_t       issued_wr[$];
    bit [7:0]     issued_rd[$];
    forward_t     expected_fwd[4][$];
    slot_t        sent[2];
    bit [3:0]     ready_sent;
    longint       last_column;

    int unsigned  column_pm;
    int unsigned  row_pm;
    int unsigned  admit_pm;
    int unsigned  forward_pm;

    function new(virtual pdc_dfi_tb_if vif);
      this.vif = vif;
      for (int e = 0; e < ENTRIES; e++) begin
        state[e]    = ENTRY_FREE;
        forwards[e] = 0;
        fetched[e]  = '0;
        issued[e]   = '0;
      end
      next_admit   = -1;
      next_column  = -1;
      next_forward = -1;
      ready_low    = '0;
      last_column = -10;
      ready_sent  = 4'hF;
      column_pm   = 700;
      row_pm      = 400;
      admit_pm    = 500;
      forward_pm  = 150;
    endfunction

    function void idle_inputs();
      for (int p = 0; p < 2; p++) begin
        vif.sch_valid[p] = 1'b0;
        vif.sch_op[p]    = '0;
        vif.sch_bank[p]  = '0;
        vif.sch_row[p]   = '0;
        vif.sch_col[p]   = '0;
        vif.sch_ap[p]    = 1'b0;
        vif.sch_tag[p]   = '0;
        vif.sch_widx[p]  = '0;
        sent[p].valid    = 1'b0;
      end
      vif.sch_pipe_busy = 1'b0;
      vif.wb_we         = 1'b0;
      vif.wb_idx        = '0;
      vif.wb_gmask      = '0;
      vif.wb_data       = '0;
      vif.wb_strb       = '0;
      vif.fwd_req       = 1'b0;
      vif.fwd_idx       = '0;
      vif.fwd_gmask     = '0;
      vif.fwd_tag       = '0;
      vif.fwd_ready     = 4'hF;
    endfunction

    function int pick(entry_state_e wanted, longint cycle);
      int candidates[$];
      for (int e = 0; e < ENTRIES; e++) begin
        if (state[e] == wanted && (wanted == ENTRY_FREE || written_at[e] < cycle)) begin
          candidates.push_back(e);
        end
      end
      if (candidates.size() == 0) return -1;
      return candidates[$urandom_range(candidates.size() - 1, 0)];
    endfunction

    function int forwards_left();
      int left = 0;
      foreach (expected_fwd[p]) left += expected_fwd[p].size();
      return left;
    endfunction

    function bit busy();
      return issued_wr.size() != 0 || issued_rd.size() != 0;
    endfunction

    function bit settled();
      foreach (state[e]) if (state[e] == ENTRY_ISSUED) return 1'b0;
      return forwards_left() == 0;
    endfunction

    function void drive(longint cycle, bit allow, bit pipe_busy);
      int    entry;
      int    port;
      int    column_phase;
      int    row_phase;
      int    kind;
      bit    phase_ok[2];

      // admission write of a line, strobes zero outside the mask
      vif.wb_we = 1'b0;
      vif.wb_data = random_line();
      vif.wb_gmask = 2'($urandom);
      entry = -1;
      if (next_admit >= 0) begin
        entry = next_admit;
        next_admit = -1;
        vif.wb_gmask = next_admit_gmask;
      end else if (chance(admit_pm)) begin
        entry = pick(ENTRY_FREE, cycle);
        vif.wb_gmask = 2'($urandom_range(3, 1));
      end
      if (entry >= 0) begin
        data[entry]  = vif.wb_data;
        gmask[entry] = vif.wb_gmask;
        strb[entry]  = '0;
        for (int g = 0; g < 2; g++) begin
          kind = $urandom_range(9, 0);
          if (gmask[entry][g]) begin
            strb[entry][g*32+:32] = (kind < 4) ? 32'hFFFF_FFFF : (kind == 4) ? 32'h0 : $urandom;
          end
        end
        issued[entry]     = '0;
        fetched[entry]    = '0;
        written_at[entry] = cycle;
        state[entry]      = ENTRY_WRITTEN;
        vif.wb_we   = 1'b1;
        vif.wb_idx  = 5'(entry);
        vif.wb_strb = strb[entry];
      end

      // random slot contents, valid decided below
      for (int p = 0; p < 2; p++) begin
        sent[p].valid = 1'b0;
        sent[p].op    = 5'($urandom_range(20, 0));
        sent[p].bank  = 4'($urandom);
        sent[p].row   = 18'($urandom);
        sent[p].col   = 6'($urandom);
        sent[p].ap    = 1'($urandom);
        vif.sch_tag[p]  = 8'($urandom);
        vif.sch_widx[p] = 5'($urandom);
      end

      // column command
      column_phase = -1;
      if (allow && (chance(column_pm) || next_column >= 0)) begin
        for (int p = 0; p < 2; p++) phase_ok[p] = (2 * cycle + p >= last_column + 2);
        if (phase_ok[0] && phase_ok[1]) column_phase = $urandom_range(1, 0);
        else if (phase_ok[1]) column_phase = 1;
        else if (phase_ok[0]) column_phase = 0;
      end
      if (column_phase >= 0) begin
        int gran;
        kind = $urandom_range(99, 0);
        entry = (kind >= 40 && kind < 80) ? pick(ENTRY_WRITTEN, cycle) : -1;
        gran = -1;
        if (next_column >= 0) begin
          entry = next_column;
          gran  = next_column_gran;
          next_column = -1;
        end else if (entry >= 0) begin
          bit [1:0] left = gmask[entry] & ~issued[entry];
          gran = (left == 2'b11) ? $urandom_range(1, 0) : (left[1] ? 1 : 0);
        end
        sent[column_phase].valid = 1'b1;
        if (entry >= 0) begin
          write_t w;
          w.idx    = 5'(entry);
          w.masked = (strb[entry][gran*32+:32] != 32'hFFFF_FFFF);
          w.data   = data[entry][gran*256+:256];
          w.strb   = strb[entry][gran*32+:32];
          issued_wr.push_back(w);
          issued[entry][gran] = 1'b1;
          if (issued[entry] == gmask[entry]) state[entry] = ENTRY_ISSUED;
          sent[column_phase].op = w.masked ? OP_MWR : OP_WR;
          sent[column_phase].col[0] = 1'(gran);
          vif.sch_widx[column_phase] = 5'(entry);
        end else if (kind >= 80 && kind < 88) begin
          sent[column_phase].op = OP_MRR;
          vif.sch_tag[column_phase] = {1'b1, 7'($urandom)};
          issued_rd.push_back(vif.sch_tag[column_phase]);
        end else if (kind >= 88 && kind < 93) begin
          sent[column_phase].op = OP_CAS;
        end else begin
          sent[column_phase].op = OP_RD;
          vif.sch_tag[column_phase] = {1'b0, 7'($urandom)};
          issued_rd.push_back(vif.sch_tag[column_phase]);
        end
        last_column = 2 * cycle + column_phase;
      end

      // row command
      if (allow && chance(row_pm)) begin
        row_phase = (column_phase >= 0) ? 1 - column_phase : $urandom_range(1, 0);
        sent[row_phase].valid = 1'b1;
        case ($urandom_range(8, 0))
          0: sent[row_phase].op = OP_ACT1;
          1: sent[row_phase].op = OP_ACT2;
          2: sent[row_phase].op = OP_PREPB;
          3: sent[row_phase].op = OP_PREAB;
          4: sent[row_phase].op = OP_REFPB;
          5: sent[row_phase].op = OP_REFAB;
          6: sent[row_phase].op = OP_MRW1;
          7: sent[row_phase].op = OP_MRW2;
          default: sent[row_phase].op = OP_MPC;
        endcase
      end

      // Column ops on an invalid slot must not count, so we keep them out of idle slots.
      for (int p = 0; p < 2; p++) begin
        if (!sent[p].valid && sent[p].op inside {OP_RD, OP_WR, OP_MWR, OP_MRR}) begin
          sent[p].op = OP_CAS;
        end
        vif.sch_valid[p] = sent[p].valid;
        vif.sch_op[p]    = sent[p].op;
        vif.sch_bank[p]  = sent[p].bank;
        vif.sch_row[p]   = sent[p].row;
        vif.sch_col[p]   = sent[p].col;
        vif.sch_ap[p]    = sent[p].ap;
      end
      vif.sch_pipe_busy = pipe_busy;

      // Forward request of some granules of a line whose last column has not issued, never
      // from a write that issues in this cycle. Granule 0 leaves first.
      vif.fwd_req   = 1'b0;
      vif.fwd_idx   = 5'($urandom);
      vif.fwd_gmask = 2'($urandom);
      vif.fwd_tag   = 14'($urandom);
      port = $urandom_range(3, 0);
      entry = -1;
      if (next_forward >= 0) begin
        entry = next_forward;
        port  = next_forward_port;
        next_forward = -1;
      end else if (!vif.fwd_afull[port] && chance(forward_pm)) begin
        entry = pick(ENTRY_WRITTEN, cycle);
        next_forward_gmask = '0;
      end
      if (entry >= 0) begin
        bit [1:0] fmask = gmask[entry] & 2'($urandom_range(3, 1));
        if (fmask == '0) fmask = gmask[entry];
        if (next_forward_gmask != '0) fmask = next_forward_gmask;
        vif.fwd_req   = 1'b1;
        vif.fwd_idx   = 5'(entry);
        vif.fwd_gmask = fmask;
        for (int g = 0; g < 2; g++) begin
          forward_t f;
          f.idx  = 5'(entry);
          f.port = 2'(port);
          f.slot = 5'($urandom);
          f.data = data[entry][g*256+:256];
          f.last = (g == 1) || !fmask[1];
          vif.fwd_tag[g*7+:7] = {f.port, f.slot};
          if (fmask[g]) expected_fwd[port].push_back(f);
        end
        forwards[entry]++;
      end

      // ports hold their ready for a while
      for (int p = 0; p < 4; p++) begin
        if (chance(80)) ready_sent[p] = chance(650);
      end
      vif.fwd_ready = ready_sent & ~ready_low;
      ready_sent    = vif.fwd_ready;
    endfunction
  endclass

  // PHY stand-in: returns every enabled read phase in order after a random latency, sometimes
  // with gaps, and raises PHY update requests.
  class dfi_phy;
    virtual pdc_dfi_tb_if vif;

    phase_t       pending[$];
    bit [255:0]   expected_granule[$];
    bit           second_half;
    bit [255:0]   granule;
    longint       last_ready;
    longint       first_half_cycle;
    int unsigned  base_latency;
    int unsigned  hold_pm;
    int unsigned  update_pm;
    bit           update_allowed;
    int           update_state;
    int           update_hold;
    int unsigned  split_returns;

    function new(virtual pdc_dfi_tb_if vif);
      this.vif       = vif;
      second_half    = 1'b0;
      last_ready     = 0;
      base_latency   = 8;
      hold_pm        = 100;
      update_pm      = 3;
      update_allowed = 1'b1;
      update_state   = 0;
      split_returns  = 0;
    endfunction

    function void idle_inputs();
      for (int p = 0; p < 2; p++) begin
        vif.rddata_valid[p] = 1'b0;
        vif.rddata[p]       = '0;
      end
      vif.phyupd_req = 1'b0;
    endfunction

    function bit update_idle();
      return update_state == 0 && !vif.phyupd_ack;
    endfunction

    function void sample(longint cycle);
      phase_t item;
      longint at;
      for (int p = 0; p < 2; p++) begin
        if (vif.rddata_en[p]) begin
          at = 2 * cycle + p;
          if (!second_half) begin
            granule = random_granule();
            expected_granule.push_back(granule);
            item.data = granule[127:0];
          end else begin
            item.data = granule[255:128];
          end
          item.second = second_half;
          item.ready  = at + base_latency + $urandom_range(6, 0);
          if (item.ready <= last_ready) item.ready = last_ready + 1;
          last_ready = item.ready;
          pending.push_back(item);
          second_half = !second_half;
        end
      end
    endfunction

    function void drive(longint cycle);
      phase_t item;
      for (int p = 0; p < 2; p++) begin
        vif.rddata_valid[p] = 1'b0;
        vif.rddata[p] = 128'($urandom);
        if (pending.size() != 0 && pending[0].ready <= 2 * cycle + p && !chance(hold_pm)) begin
          item = pending.pop_front();
          vif.rddata_valid[p] = 1'b1;
          vif.rddata[p] = item.data;
          if (!item.second) first_half_cycle = cycle;
          else if (first_half_cycle != cycle) split_returns++;
        end
      end

      // update request: raise, hold until acknowledged and a little longer, drop
      case (update_state)
        0: begin
          if (update_allowed && !vif.phyupd_ack && chance(update_pm)) begin
            vif.phyupd_req = 1'b1;
            update_state = 1;
          end
        end
        1: begin
          if (vif.phyupd_ack) begin
            update_hold = $urandom_range(6, 0);
            update_state = 2;
          end
        end
        default: begin
          if (update_hold == 0) begin
            vif.phyupd_req = 1'b0;
            update_state = 0;
          end else begin
            update_hold--;
          end
        end
      endcase
    endfunction
  endclass

  // Expected PHY traffic from the specification: a command seen in cycle n on phase p puts its
  // write data, or its read enables, on phases 2n+p+WLPH (or RLPH) and the one after.
  class dfi_board;
    virtual pdc_dfi_tb_if vif;
    dfi_sched     sched;
    dfi_phy       phy;

    half_t        expected_wr[longint];
    bit           expected_rd[longint];
    bit [7:0]     expected_tag[$];

    int unsigned  wlph;
    int unsigned  rlph;

    bit           history_req[3];
    bit           history_ack[3];
    bit           history_lowpower[3];
    bit           history_grant[3];
    bit           history_busy[3];
    bit           ack_in_lowpower;

    int unsigned  count_wr;
    int unsigned  count_mwr;
    int unsigned  count_rd;
    int unsigned  count_mrr;
    int unsigned  count_wr_odd;
    int unsigned  count_rd_odd;
    int unsigned  count_forward;
    int unsigned  count_free;
    int unsigned  count_update;
    int unsigned  count_update_lowpower;

    function new(virtual pdc_dfi_tb_if vif, dfi_sched sched, dfi_phy phy);
      this.vif   = vif;
      this.sched = sched;
      this.phy   = phy;
      for (int i = 0; i < 3; i++) begin
        history_req[i]      = 1'b0;
        history_ack[i]      = 1'b0;
        history_lowpower[i] = 1'b0;
        history_grant[i]    = 1'b0;
        history_busy[i]     = 1'b0;
      end
      ack_in_lowpower = 1'b0;
    endfunction

    function bit busy();
      return sched.busy() || expected_wr.num() != 0 || expected_tag.size() != 0;
    endfunction

    function void check_commands(longint cycle);
      longint at;
      write_t w;
      half_t  low;
      half_t  high;
      bit [31:0] mask;

      for (int p = 0; p < 2; p++) begin
        if (vif.cmd_valid[p] !== sched.sent[p].valid) begin
          dfi_log::error(cycle, $sformatf("phase %0d valid %0b, scheduler sent %0b", p,
                                          vif.cmd_valid[p], sched.sent[p].valid));
          continue;
        end
        if (!vif.cmd_valid[p]) continue;
        if (vif.cmd_op[p] !== sched.sent[p].op || vif.cmd_bank[p] !== sched.sent[p].bank
            || vif.cmd_row[p] !== sched.sent[p].row || vif.cmd_col[p] !== sched.sent[p].col
            || vif.cmd_ap[p] !== sched.sent[p].ap) begin
          dfi_log::error(cycle, $sformatf("phase %0d command fields differ from the slot", p));
        end

        at = 2 * cycle + p;
        if (vif.cmd_op[p] inside {OP_WR, OP_MWR}) begin
          if (sched.issued_wr.size() == 0) begin
            dfi_log::error(cycle, "write on the PHY that was never issued");
            continue;
          end
          w = sched.issued_wr.pop_front();
          if ((vif.cmd_op[p] == OP_MWR) != w.masked) begin
            dfi_log::error(cycle, "WR and MWR swapped");
          end
          mask = w.masked ? ~w.strb : 32'h0;
          low.data  = w.data[127:0];
          low.mask  = mask[15:0];
          high.data = w.data[255:128];
          high.mask = mask[31:16];
          if (expected_wr.exists(at + wlph) || expected_wr.exists(at + wlph + 1)) begin
            dfi_log::error(cycle, "two writes expected in one data phase");
          end
          expected_wr[at + wlph]     = low;
          expected_wr[at + wlph + 1] = high;
          if (w.masked) count_mwr++;
          else count_wr++;
          if ((at + wlph) % 2 == 1) count_wr_odd++;
        end
        if (vif.cmd_op[p] inside {OP_RD, OP_MRR}) begin
          if (sched.issued_rd.size() == 0) begin
            dfi_log::error(cycle, "read on the PHY that was never issued");
            continue;
          end
          expected_tag.push_back(sched.issued_rd.pop_front());
          expected_rd[at + rlph]     = 1'b1;
          expected_rd[at + rlph + 1] = 1'b1;
          if (vif.cmd_op[p] == OP_MRR) count_mrr++;
          else count_rd++;
          if ((at + rlph) % 2 == 1) count_rd_odd++;
        end
      end
    endfunction

    function void check_data_phases(longint cycle);
      longint at;
      for (int p = 0; p < 2; p++) begin
        at = 2 * cycle + p;
        if (expected_wr.exists(at)) begin
          if (vif.wrdata_en[p] !== 1'b1) begin
            dfi_log::error(cycle, $sformatf("write data enable missing in phase %0d", p));
          end else if (vif.wrdata[p] !== expected_wr[at].data
                       || vif.wrdata_mask[p] !== expected_wr[at].mask) begin
            dfi_log::error(cycle, $sformatf("write data or mask wrong in phase %0d: %h/%h, expected %h/%h",
                                            p, vif.wrdata[p], vif.wrdata_mask[p],
                                            expected_wr[at].data, expected_wr[at].mask));
          end
          expected_wr.delete(at);
        end else if (vif.wrdata_en[p] !== 1'b0) begin
          dfi_log::error(cycle, $sformatf("write data enable in phase %0d with no write due", p));
        end

        if (expected_rd.exists(at)) begin
          if (vif.rddata_en[p] !== 1'b1) begin
            dfi_log::error(cycle, $sformatf("read enable missing in phase %0d", p));
          end
          expected_rd.delete(at);
        end else if (vif.rddata_en[p] !== 1'b0) begin
          dfi_log::error(cycle, $sformatf("read enable in phase %0d with no read due", p));
        end
      end
    endfunction

    function void check_read_data(longint cycle);
      bit [7:0]   tag;
      bit [255:0] granule;
      if (vif.rdata_valid && vif.mrr_valid) begin
        dfi_log::error(cycle, "port and sequencer read data in one cycle");
      end
      if (!vif.rdata_valid && !vif.mrr_valid) return;
      if (expected_tag.size() == 0 || phy.expected_granule.size() == 0) begin
        dfi_log::error(cycle, "read data with no read outstanding");
        return;
      end
      tag = expected_tag.pop_front();
      granule = phy.expected_granule.pop_front();
      if (vif.rdata_valid) begin
        if (tag[7]) dfi_log::error(cycle, "sequencer read returned to a port");
        if (vif.rdata_port !== tag[6:5] || vif.rdata_slot !== tag[4:0]) begin
          dfi_log::error(cycle, $sformatf("read tag %h, expected %h", {vif.rdata_port, vif.rdata_slot},
                                          tag[6:0]));
        end
        if (vif.rdata_data !== granule) begin
          dfi_log::error(cycle, $sformatf("read data %h, expected %h", vif.rdata_data, granule));
        end
      end else begin
        if (!tag[7]) dfi_log::error(cycle, "port read returned to the sequencer");
        if (vif.mrr_data !== granule[7:0]) begin
          dfi_log::error(cycle, $sformatf("MRR data %h, expected %h", vif.mrr_data, granule[7:0]));
        end
      end
    endfunction

    function void check_write_buffer(longint cycle);
      forward_t f;
      int       entry;

      if (vif.fwd_valid) begin
        if (sched.expected_fwd[vif.fwd_port].size() == 0) begin
          dfi_log::error(cycle, $sformatf("forward to port %0d with none requested", vif.fwd_port));
        end else begin
          f = sched.expected_fwd[vif.fwd_port].pop_front();
          if (vif.fwd_port !== f.port || vif.fwd_slot !== f.slot || vif.fwd_data !== f.data) begin
            dfi_log::error(cycle, $sformatf("forward to %0d/%0d, expected %0d/%0d from entry %0d",
                                            vif.fwd_port, vif.fwd_slot, f.port, f.slot, f.idx));
          end
          if (!sched.ready_sent[f.port]) begin
            dfi_log::error(cycle, $sformatf("forward to port %0d without ready", f.port));
          end
          if (f.last) sched.forwards[f.idx]--;
          count_forward++;
        end
      end

      // the fetch reads the granule that the WR names
      if (vif.fetch_en) begin
        entry = int'(vif.fetch_idx);
        if (sched.state[entry] == ENTRY_FREE || !sched.issued[entry][vif.fetch_gran]
            || sched.fetched[entry][vif.fetch_gran]) begin
          dfi_log::error(cycle, $sformatf("fetch of granule %0d of entry %0d that has no write waiting",
                                          vif.fetch_gran, entry));
        end
        sched.fetched[entry][vif.fetch_gran] = 1'b1;
      end

      for (int e = 0; e < ENTRIES; e++) begin
        if (!vif.wbf_free[e]) continue;
        if (sched.state[e] != ENTRY_ISSUED || sched.fetched[e] != sched.gmask[e]
            || sched.forwards[e] != 0) begin
          dfi_log::error(cycle, $sformatf("entry %0d freed too early (state %s, fetched %0b, forwards %0d)",
                                          e, sched.state[e].name(), sched.fetched[e], sched.forwards[e]));
        end
        sched.state[e]   = ENTRY_FREE;
        sched.fetched[e] = '0;
        sched.issued[e]  = '0;
        count_free++;
      end
    endfunction

    // History index 0 is the previous cycle, 1 the one before.
    function void check_update(longint cycle);
      bit rose;
      rose = vif.phyupd_ack && !history_ack[0];
      if (rose) begin
        if (!history_req[0]) dfi_log::error(cycle, "PHY update acknowledged without a request");
        if (history_lowpower[0]) begin
          ack_in_lowpower = 1'b1;
          count_update_lowpower++;
        end else begin
          ack_in_lowpower = 1'b0;
          count_update++;
          if (!history_grant[0] || history_busy[0]) begin
            dfi_log::error(cycle, "PHY update acknowledged before the channel was stopped and drained");
          end
        end
      end
      if (history_ack[0] && history_req[0] && !vif.phyupd_ack) begin
        dfi_log::error(cycle, "PHY update acknowledge dropped while the request is high");
      end
      if (history_ack[0] && !history_req[0] && vif.phyupd_ack) begin
        dfi_log::error(cycle, "PHY update acknowledge held after the request fell");
      end
      if (!vif.phyupd_ack && history_req[0] && history_req[1] && history_req[2]
          && history_lowpower[0] && history_lowpower[1]) begin
        dfi_log::error(cycle, "PHY update not acknowledged at once in low power");
      end
      if (!vif.phyupd_ack && history_req[0] && history_req[1] && history_req[2]
          && history_grant[0] && history_grant[1] && history_grant[2]
          && !history_busy[0] && !history_busy[1] && !history_busy[2]) begin
        dfi_log::error(cycle, "PHY update not acknowledged although stopped and drained");
      end
      if (vif.phyupd_ack && !ack_in_lowpower
          && (vif.cmd_valid[0] || vif.cmd_valid[1] || vif.wrdata_en[0] || vif.wrdata_en[1]
              || vif.rddata_en[0] || vif.rddata_en[1])) begin
        dfi_log::error(cycle, "command or data on the PHY during a PHY update");
      end
      if (vif.lowpower && vif.upd_req) begin
        dfi_log::error(cycle, "arbiter request raised in low power");
      end
    endfunction

    function void sample(longint cycle);
      check_commands(cycle);
      check_data_phases(cycle);
      check_read_data(cycle);
      check_write_buffer(cycle);
      check_update(cycle);
    endfunction

    // called once the inputs of the cycle are driven
    function void close_cycle(bit commands_sent);
      for (int i = 2; i > 0; i--) begin
        history_req[i]      = history_req[i-1];
        history_ack[i]      = history_ack[i-1];
        history_lowpower[i] = history_lowpower[i-1];
        history_grant[i]    = history_grant[i-1];
        history_busy[i]     = history_busy[i-1];
      end
      history_req[0]      = vif.phyupd_req;
      history_ack[0]      = vif.phyupd_ack;
      history_lowpower[0] = vif.lowpower;
      history_grant[0]    = vif.upd_gnt;
      history_busy[0]     = busy() || commands_sent || vif.sch_pipe_busy;
    endfunction
  endclass

  // Runs the stand-ins cycle by cycle. Outputs are read and inputs driven at the falling edge.
  // Epochs change WLPH and RLPH after a drain, and low-power periods stop the traffic.
  class dfi_env;
    virtual pdc_dfi_tb_if vif;
    dfi_sched     sched;
    dfi_phy       phy;
    dfi_board     board;

    longint       cycles;
    int unsigned  seed;
    int unsigned  epoch;
    longint       epoch_end;
    bit           draining;
    bit           finishing;
    longint       drain_start;
    int           lowpower_state;
    int           lowpower_left;
    int           grant_delay;
    int           pipe_left;
    bit [1:0]     parities_wlph;
    bit [1:0]     parities_rlph;

    function new(virtual pdc_dfi_tb_if vif);
      this.vif = vif;
      sched    = new(vif);
      phy      = new(vif);
      board    = new(vif, sched, phy);
      cycles   = 40000;
      void'($value$plusargs("cycles=%d", cycles));
      if (!$value$plusargs("seed=%d", seed)) seed = 1;
      void'($urandom(seed));
      epoch          = 0;
      draining       = 1'b0;
      finishing      = 1'b0;
      lowpower_state = 0;
      grant_delay    = 0;
      pipe_left      = 0;
      parities_wlph  = 2'b00;
      parities_rlph  = 2'b00;
    endfunction

    // Each epoch takes the next parity pair, so every seed sees odd and even latencies.
    function void new_epoch(longint cycle);
      int unsigned w;
      int unsigned r;
      w = $urandom_range(20, 2) * 2 + (epoch % 2);
      r = $urandom_range(30, 1) * 2 + ((epoch / 2) % 2);
      // the first epochs run at the smallest latencies the interface takes
      if (epoch < 3) begin
        w = 4 + (epoch % 2);
        r = 2 + ((epoch / 2) % 2);
      end
      board.wlph = w;
      board.rlph = r;
      parities_wlph[w % 2] = 1'b1;
      parities_rlph[r % 2] = 1'b1;
      vif.tim = '0;
      vif.tim[TIM_RLPH+:8] = 8'(r);
      vif.tim[TIM_WLPH+:8] = 8'(w);
      phy.base_latency = $urandom_range(20, 4);
      epoch_end = cycle + $urandom_range(4000, 2000);
      epoch++;
      $display("cycle %0d: epoch %0d WLPH %0d RLPH %0d PHY latency %0d", cycle, epoch, w, r,
               phy.base_latency);
    endfunction

    function void drive_reset_noise();
      for (int p = 0; p < 2; p++) begin
        vif.sch_valid[p] = 1'($urandom);
        vif.sch_op[p]    = 5'($urandom_range(20, 0));
        vif.sch_bank[p]  = 4'($urandom);
        vif.sch_row[p]   = 18'($urandom);
        vif.sch_col[p]   = 6'($urandom);
        vif.sch_ap[p]    = 1'($urandom);
        vif.sch_tag[p]   = 8'($urandom);
        vif.sch_widx[p]  = 5'($urandom);
      end
      vif.sch_pipe_busy = 1'($urandom);
      vif.fwd_ready     = 4'($urandom);
      vif.wb_we         = 1'($urandom);
      vif.wb_idx        = 5'($urandom);
      vif.wb_gmask      = 2'($urandom);
      vif.fwd_req       = 1'($urandom);
      vif.fwd_idx       = 5'($urandom);
      vif.fwd_gmask     = 2'($urandom);
    endfunction

    // Every PHY output and every valid towards the channel sits at its reset value.
    function void check_reset_outputs(longint cycle);
      for (int p = 0; p < 2; p++) begin
        if (vif.cmd_valid[p] !== 1'b0 || vif.cmd_op[p] !== 5'd0 || vif.cmd_bank[p] !== 4'd0
            || vif.cmd_row[p] !== 18'd0 || vif.cmd_col[p] !== 6'd0 || vif.cmd_ap[p] !== 1'b0) begin
          dfi_log::error(cycle, $sformatf("phase %0d command %0b %0d bank %0d row %0d col %0d ap %0b in reset",
                                          p, vif.cmd_valid[p], vif.cmd_op[p], vif.cmd_bank[p],
                                          vif.cmd_row[p], vif.cmd_col[p], vif.cmd_ap[p]));
        end
        if (vif.wrdata_en[p] !== 1'b0 || vif.wrdata[p] !== '0 || vif.wrdata_mask[p] !== '0
            || vif.rddata_en[p] !== 1'b0) begin
          dfi_log::error(cycle, $sformatf("phase %0d data outputs active in reset", p));
        end
      end
      if (vif.phyupd_ack !== 1'b0 || vif.upd_req !== 1'b0 || vif.inflight !== 1'b0) begin
        dfi_log::error(cycle, "PHY update or in-flight flag active in reset");
      end
      if (vif.rdata_valid !== 1'b0 || vif.mrr_valid !== 1'b0 || vif.fetch_en !== 1'b0
          || vif.fwd_valid !== 1'b0 || vif.wbf_free !== '0 || vif.fwd_afull !== '0) begin
        dfi_log::error(cycle, "read data, fetch, forward or free active in reset");
      end
    endfunction

    function bit quiet();
      return !board.busy() && !vif.inflight && !vif.upd_gnt && phy.update_idle();
    endfunction

    function void control(longint cycle);
      // arbiter: grant after a short delay, release when the request falls
      if (!vif.upd_gnt) begin
        if (vif.upd_req) begin
          if (grant_delay == 0) begin
            vif.upd_gnt = 1'b1;
            pipe_left = $urandom_range(2, 0);
          end else begin
            grant_delay--;
          end
        end else begin
          grant_delay = $urandom_range(4, 0);
        end
      end else if (!vif.upd_req) begin
        vif.upd_gnt = 1'b0;
      end

      // epochs
      if (!draining && cycle >= epoch_end && lowpower_state == 0) begin
        draining = 1'b1;
        drain_start = cycle;
        phy.update_allowed = 1'b0;
      end
      if (draining && !finishing && quiet()) begin
        draining = 1'b0;
        phy.update_allowed = 1'b1;
        new_epoch(cycle);
      end else if (draining && cycle - drain_start == 3000) begin
        dfi_log::error(cycle, "channel did not drain");
      end

      // low-power periods: stop, wait until quiet, hold, leave once no update runs
      case (lowpower_state)
        0: begin
          if (!draining && chance(1) && !vif.upd_gnt) lowpower_state = 1;
        end
        1: begin
          if (quiet()) begin
            vif.lowpower = 1'b1;
            lowpower_left = $urandom_range(200, 40);
            phy.update_pm = 60;
            lowpower_state = 2;
          end
        end
        2: begin
          if (lowpower_left == 0) begin
            phy.update_allowed = 1'b0;
            lowpower_state = 3;
          end else begin
            lowpower_left--;
          end
        end
        default: begin
          if (phy.update_idle() && !vif.phyupd_req) begin
            vif.lowpower = 1'b0;
            phy.update_pm = 3;
            phy.update_allowed = 1'b1;
            lowpower_state = 0;
          end
        end
      endcase
    endfunction

    // one cycle of the directed test, no epochs, updates or low-power periods
    task directed_cycle(longint cycle);
      @(negedge vif.clk);
      board.sample(cycle);
      phy.sample(cycle);
      phy.drive(cycle);
      sched.drive(cycle, 1'b1, 1'b0);
      board.close_cycle(sched.sent[0].valid || sched.sent[1].valid);
    endtask

    // Every line of the buffer is written, and one two-granule line is forwarded to port 0 while
    // the port holds its ready low. Both granules of that line get their WR and are fetched, and
    // the line must stay taken until the forward has gone. Then a new line is written into it.
    task forward_held();
      longint cycle = 0;
      int     line = $urandom_range(ENTRIES - 1, 0);
      bit [511:0] old_data;

      sched.admit_pm   = 0;
      sched.forward_pm = 0;
      sched.column_pm  = 0;
      sched.row_pm     = 0;
      phy.update_allowed = 1'b0;
      for (int e = 0; e < ENTRIES; e++) begin
        sched.next_admit = e;
        sched.next_admit_gmask = (e == line) ? 2'b11 : 2'($urandom_range(3, 1));
        directed_cycle(cycle++);
      end
      if (sched.pick(ENTRY_FREE, cycle) >= 0) dfi_log::error(cycle, "a write buffer line is still free");
      old_data = sched.data[line];

      sched.ready_low = 4'b0001;
      sched.next_forward = line;
      sched.next_forward_port = 0;
      sched.next_forward_gmask = 2'b11;
      directed_cycle(cycle++);
      for (int g = 1; g >= 0; g--) begin
        sched.next_column = line;
        sched.next_column_gran = g;
        while (sched.next_column >= 0) directed_cycle(cycle++);
        repeat (2) directed_cycle(cycle++);
      end
      repeat (40) directed_cycle(cycle++);
      if (sched.fetched[line] != 2'b11) dfi_log::error(cycle, "line not fetched while its forward waits");
      if (sched.state[line] != ENTRY_ISSUED) dfi_log::error(cycle, "line freed before its forward went");
      if (board.count_forward != 0) dfi_log::error(cycle, "forward went while the port held ready low");

      sched.ready_low = 4'b0000;
      for (int k = 0; k < 60 && sched.state[line] != ENTRY_FREE; k++) directed_cycle(cycle++);
      if (board.count_forward != 2) dfi_log::error(cycle, $sformatf("%0d forward granules, expected 2", board.count_forward));
      if (sched.state[line] != ENTRY_FREE) dfi_log::error(cycle, "line not freed after its forward went");
      if (board.count_free != 1) dfi_log::error(cycle, $sformatf("%0d lines freed, expected 1", board.count_free));

      // a new write into the freed line, then every line is written out
      sched.next_admit = line;
      sched.next_admit_gmask = 2'($urandom_range(3, 1));
      directed_cycle(cycle++);
      if (sched.data[line] == old_data) dfi_log::error(cycle, "new line data equals the old data");
      directed_cycle(cycle++);
      for (int e = 0; e < ENTRIES; e++) begin
        for (int g = 0; g < 2; g++) begin
          if (sched.gmask[e][g] && !sched.issued[e][g]) begin
            sched.next_column = e;
            sched.next_column_gran = g;
            while (sched.next_column >= 0) directed_cycle(cycle++);
          end
        end
      end
      for (int k = 0; k < 200 && !(quiet() && sched.settled()); k++) directed_cycle(cycle++);
      if (board.busy()) dfi_log::error(-1, "traffic still outstanding at the end");
      if (!sched.settled()) dfi_log::error(-1, "lines still waiting for their free at the end");
      if (board.count_free != ENTRIES + 1) dfi_log::error(-1, $sformatf("%0d lines freed, expected %0d",
                                                                       board.count_free, ENTRIES + 1));
      $display("forwards %0d frees %0d writes %0d masked %0d", board.count_forward, board.count_free,
               board.count_wr, board.count_mwr);
      if (dfi_log::errors == 0) $display("TEST PASSED");
      else $display("TEST FAILED with %0d errors", dfi_log::errors);
    endtask

    task run();
      bit allow;
      bit pipe_busy;
      bit sent_any;
      string test_name;

      vif.rst_n = 1'b0;
      vif.upd_gnt = 1'b0;
      vif.lowpower = 1'b0;
      sched.idle_inputs();
      phy.idle_inputs();
      new_epoch(0);

      // Random requests during reset must not reach the PHY or the ports. The flops take their
      // reset values at the first rising edge, because a reset that starts low has no edge.
      @(posedge vif.clk);
      for (int c = 0; c < 8; c++) begin
        @(negedge vif.clk);
        check_reset_outputs(-8 + c);
        if (c < 7) drive_reset_noise();
        else sched.idle_inputs();
      end
      @(negedge vif.clk);
      check_reset_outputs(0);
      vif.rst_n = 1'b1;

      if (!$value$plusargs("test=%s", test_name)) test_name = "dfi_random";
      if (test_name == "dfi_forward_held") begin
        forward_held();
        return;
      end

      for (longint cycle = 0; cycle < cycles + 5000; cycle++) begin
        @(negedge vif.clk);
        board.sample(cycle);
        phy.sample(cycle);
        control(cycle);
        if (cycle >= cycles && !finishing && lowpower_state == 0) begin
          draining = 1'b1;
          finishing = 1'b1;
          drain_start = cycle;
          phy.update_allowed = 1'b0;
          sched.admit_pm = 0;
          sched.forward_pm = 0;
          epoch_end = cycle + 100000;
        end
        if (finishing && quiet() && sched.settled()) break;

        if (vif.upd_gnt && pipe_left > 0) begin
          allow = 1'b1;
          pipe_busy = 1'b1;
          pipe_left--;
        end else begin
          allow = !vif.upd_gnt;
          pipe_busy = allow && chance(100);
        end
        allow = allow && !draining && lowpower_state == 0;
        phy.drive(cycle);
        sched.drive(cycle, allow, pipe_busy);
        sent_any = sched.sent[0].valid || sched.sent[1].valid;
        board.close_cycle(sent_any);
      end

      report();
    endtask

    function void report();
      int unsigned left_issued;
      left_issued = 0;
      for (int e = 0; e < ENTRIES; e++) if (sched.state[e] == ENTRY_ISSUED) left_issued++;
      if (board.busy()) dfi_log::error(-1, "traffic still outstanding at the end");
      if (sched.forwards_left() != 0) dfi_log::error(-1, "forwards still outstanding at the end");
      if (left_issued != 0) dfi_log::error(-1, $sformatf("%0d issued entries never freed", left_issued));

      // every part of the test must have run
      if (board.count_wr < 300 || board.count_mwr < 300) dfi_log::error(-1, "too few writes");
      if (board.count_rd < 500 || board.count_mrr < 50) dfi_log::error(-1, "too few reads");
      if (board.count_wr_odd < 100 || board.count_rd_odd < 100) dfi_log::error(-1, "too few odd starts");
      if (phy.split_returns < 100) dfi_log::error(-1, "too few granules returned across a cycle boundary");
      if (board.count_forward < 200) dfi_log::error(-1, "too few forwards");
      if (board.count_free < 500) dfi_log::error(-1, "too few entries freed");
      if (board.count_update < 5 || board.count_update_lowpower < 2) dfi_log::error(-1, "too few PHY updates");
      if (parities_wlph != 2'b11 || parities_rlph != 2'b11) dfi_log::error(-1, "latency parities not covered");

      $display("writes %0d masked %0d reads %0d MRR %0d odd starts %0d/%0d split returns %0d",
               board.count_wr, board.count_mwr, board.count_rd, board.count_mrr, board.count_wr_odd,
               board.count_rd_odd, phy.split_returns);
      $display("forwards %0d frees %0d PHY updates %0d (low power %0d) epochs %0d",
               board.count_forward, board.count_free, board.count_update,
               board.count_update_lowpower, epoch);
      if (dfi_log::errors == 0) $display("TEST PASSED");
      else $display("TEST FAILED with %0d errors", dfi_log::errors);
    endfunction
  endclass

endpackage
