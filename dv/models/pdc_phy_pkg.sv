// PHY model of one channel
package pdc_phy_pkg;

  import pdc_tb_pkg::*;
  import pdc_dev_pkg::*;

  typedef struct {
    logic [127:0] data;
    longint       release_clock;
  } phy_half_t;

  class pdc_phy_model;
    string name;
    virtual pdc_dfi_ch_if vif;
    pdc_dev_model dev;

    // read return latency in phases per set point, picked per granule
    int lat_min[3] = '{6, 6, 4};
    int lat_max[3] = '{14, 12, 8};
    int half_gap_pct = 10;

    // handshake times in cycles
    int init_time = 40;
    int train_time = 30;
    int lp_time = 6;

    // PHY update requests: chance per cycle in 1/65536, hold time after ack
    int phyupd_rate = 0;
    int phyupd_hold_min = 4;
    int phyupd_hold_max = 40;
    int ack_timeout = 3000;
    int ack_quick = 4;
    bit quick_check = 1;
    bit ack_stuck_ok;

    // fault knobs: an init or frequency handshake that never completes, MRRs whose data is lost
    bit init_withhold;
    int mrr_drop;
    int mrr_dropped;

    // periodic MR4 reads: the longest gap allowed between two of them, 0 for no check
    int mr4_gap_limit;
    int mr4_reads;
    longint mr4_last = -1;
    longint mr4_gap_worst;
    bit mr4_gap_flagged;

    // statistics
    longint util_cycles;
    longint util_rd_phases;
    longint util_wr_phases;
    int phyupd_count;
    int phyupd_midburst;
    int ctrlupd_count;
    int init_count;
    int lp_count;
    longint upd_req_cycle = -1;
    longint upd_ack_cycle = -1;
    longint upd_drop_cycle = -1;
    int upd_hold_next;

    // read return
    phy_half_t ret_q[$];
    longint last_release;
    bit gap_next;

    // PHY update
    typedef enum int {
      UPD_IDLE,
      UPD_WAIT_ACK,
      UPD_HOLD,
      UPD_WAIT_DROP
    } upd_state_t;
    upd_state_t upd_state = UPD_IDLE;
    longint upd_since;
    int upd_hold;
    bit upd_quick;
    longint upd_quick_from;
    bit upd_late;
    bit upd_in_switch;
    string upd_late_detail;
    bit upd_force;
    bit upd_now;

    // controller update
    bit ctrl_req_seen;
    longint ctrl_since;

    // init and frequency
    int init_state;
    longint init_since;
    logic [1:0] init_freq;

    // low power
    bit lp_on;
    bit lp_acked;
    longint lp_since;
    logic [3:0] lp_code;

    function new(string name, virtual pdc_dfi_ch_if vif, pdc_dev_model dev);
      this.name = name;
      this.vif = vif;
      this.dev = dev;
    endfunction

    function void fail(string rule, string detail = "");
      pdc_report::error(name, rule, $sformatf("cycle %0d %s", vif.cycle, detail));
    endfunction

    // drive idle values, then run the device and the PHY on every falling edge
    task start();
      vif.dfi_rddata_valid_ph0 = 0;
      vif.dfi_rddata_valid_ph1 = 0;
      vif.dfi_rddata_ph0 = '0;
      vif.dfi_rddata_ph1 = '0;
      vif.dfi_phyupd_req = 0;
      vif.dfi_ctrlupd_ack = 0;
      vif.dfi_init_complete = 1;
      vif.dfi_lp_ack = 0;
      fork
        forever begin
          @(negedge vif.clk);
          dev.step();
          step();
        end
      join_none
    endtask

    // ask for one PHY update at the next cycle with data in flight
    function void request_update();
      upd_force = 1;
    endfunction

    // ask for one PHY update at the next cycle
    function void request_update_now();
      upd_force = 1;
      upd_now = 1;
    endfunction

    // the next update keeps its request this many cycles after the acknowledge
    function void hold_next_update(int cycles);
      upd_hold_next = cycles;
    endfunction

    function void util_reset();
      util_cycles = 0;
      util_rd_phases = 0;
      util_wr_phases = 0;
    endfunction

    // share of command clocks with data on the bus
    function real utilization();
      if (util_cycles == 0) return 0.0;
      return real'(util_rd_phases + util_wr_phases) / real'(2 * util_cycles);
    endfunction

    function int data_in_flight();
      return dev.data_in_flight() + ret_q.size() + dev.rd_out.size();
    endfunction

    function bit command_seen();
      return vif.dfi_cmd_valid_ph0 === 1'b1 || vif.dfi_cmd_valid_ph1 === 1'b1;
    endfunction

    function void step();
      longint cy = vif.cycle;
      longint next_clock = 2 * (cy + 1);

      // utilization
      util_cycles++;
      util_rd_phases += (vif.dfi_rddata_en_ph0 === 1'b1) + (vif.dfi_rddata_en_ph1 === 1'b1);
      util_wr_phases += (vif.dfi_wrdata_en_ph0 === 1'b1) + (vif.dfi_wrdata_en_ph1 === 1'b1);

      // take the halves the device produced for this cycle's read enables
      while (dev.rd_out.size() != 0) begin
        phy_half_t half;
        int sp = dev.sp;
        int latency = $urandom_range(lat_max[sp], lat_min[sp]);
        bit mrr = dev.rd_out_mrr.size() != 0 ? dev.rd_out_mrr.pop_front() : 1'b0;
        half.data = dev.rd_out.pop_front();
        if (mrr && mrr_drop != 0) begin
          if (++mrr_dropped % 2 == 0) mrr_drop--;
          continue;
        end
        half.release_clock = 2 * cy + latency;
        if (gap_next) half.release_clock += 1 + $urandom_range(2);
        gap_next = (half_gap_pct != 0) && ($urandom_range(99) < half_gap_pct) && !gap_next;
        if (half.release_clock <= last_release) half.release_clock = last_release + 1;
        last_release = half.release_clock;
        ret_q.push_back(half);
      end

      // read data for the next cycle, in order
      vif.dfi_rddata_valid_ph0 <= 0;
      vif.dfi_rddata_valid_ph1 <= 0;
      vif.dfi_rddata_ph0 <= {4{$urandom()}};
      vif.dfi_rddata_ph1 <= {4{$urandom()}};
      if (ret_q.size() != 0 && ret_q[0].release_clock <= next_clock) begin
        vif.dfi_rddata_valid_ph0 <= 1;
        vif.dfi_rddata_ph0 <= ret_q[0].data;
        void'(ret_q.pop_front());
      end
      if (ret_q.size() != 0 && ret_q[0].release_clock <= next_clock + 1) begin
        vif.dfi_rddata_valid_ph1 <= 1;
        vif.dfi_rddata_ph1 <= ret_q[0].data;
        void'(ret_q.pop_front());
      end

      // a device reset also resets the PHY
      if (vif.dfi_reset_n !== 1'b1) begin
        ret_q.delete();
        upd_state = UPD_IDLE;
        upd_force = 0;
        vif.dfi_phyupd_req <= 0;
        ctrl_req_seen = 0;
        vif.dfi_ctrlupd_ack <= 0;
        lp_on = 0;
        vif.dfi_lp_ack <= 0;
        init_handshake(cy);
        return;
      end

      mr4_reads_seen(cy);
      phy_update(cy);
      controller_update(cy);
      init_handshake(cy);
      low_power(cy);
    endfunction

    function void mr4_reads_seen(longint cy);
      bit read = (vif.dfi_cmd_valid_ph0 === 1'b1 && vif.dfi_cmd_op_ph0 == PDC_OP_MRR &&
                  vif.dfi_cmd_row_ph0[15:8] == PDC_MR_REFRESH_RATE) ||
                 (vif.dfi_cmd_valid_ph1 === 1'b1 && vif.dfi_cmd_op_ph1 == PDC_OP_MRR &&
                  vif.dfi_cmd_row_ph1[15:8] == PDC_MR_REFRESH_RATE);
      if (read) begin
        if (mr4_last >= 0 && cy - mr4_last > mr4_gap_worst) mr4_gap_worst = cy - mr4_last;
        mr4_reads++;
        mr4_last = cy;
        mr4_gap_flagged = 0;
      end else if (mr4_gap_limit != 0 && mr4_last >= 0 && cy - mr4_last > mr4_gap_limit &&
                   !mr4_gap_flagged) begin
        mr4_gap_flagged = 1;
        fail("MR4 read overdue", $sformatf("%0d cycles since the last one at %0d, limit %0d",
                                           cy - mr4_last, mr4_last, mr4_gap_limit));
      end
    endfunction

    function void phy_update(longint cy);
      bit ack = vif.dfi_phyupd_ack === 1'b1;
      case (upd_state)
        UPD_IDLE: begin
          if (ack) fail("phyupd_ack without req");
          // No update request while the PHY itself is in low power or in another handshake.
          // The handshakes are stepped after this one, so a request that rose in this cycle
          // is read from the bundle.
          if (!lp_on && !ctrl_req_seen && init_state == 0 && vif.dfi_lp_req !== 1'b1 &&
              vif.dfi_ctrlupd_req !== 1'b1 && vif.dfi_init_start !== 1'b1 &&
              ((upd_force && (upd_now || data_in_flight() != 0)) ||
               (phyupd_rate != 0 && $urandom_range(65535) < phyupd_rate))) begin
            if (data_in_flight() != 0) phyupd_midburst++;
            upd_force = 0;
            upd_now = 0;
            vif.dfi_phyupd_req <= 1;
            upd_state = UPD_WAIT_ACK;
            upd_since = cy;
            upd_quick = quick_check && dev.busy_state();
            upd_quick_from = cy;
            upd_late = 0;
            upd_in_switch = 0;
            upd_req_cycle = cy;
            upd_ack_cycle = -1;
            upd_drop_cycle = -1;
            phyupd_count++;
          end
        end

        // During a frequency change the acknowledge waits until the switch has let the channel
        // go, so a late one is only an error when no init handshake came before it.
        UPD_WAIT_ACK: begin
          if (init_state != 0) upd_in_switch = 1;
          if (ack) begin
            if (data_in_flight() != 0)
              fail("phyupd_ack with data in flight", $sformatf("%0d phases", data_in_flight()));
            if (upd_late && !upd_in_switch)
              fail("phyupd_ack late in power-down or self-refresh", upd_late_detail);
            upd_state = UPD_HOLD;
            upd_hold = $urandom_range(phyupd_hold_max, phyupd_hold_min);
            if (upd_hold_next != 0) upd_hold = upd_hold_next;
            upd_hold_next = 0;
            upd_since = cy;
            upd_ack_cycle = cy;
          end else begin
            // A power sequence already under way (PDX, PREAB and SRE when power-down deepens
            // into self-refresh) runs to its end, and the quick bound starts again there.
            if (upd_quick && !dev.busy_state()) begin
              upd_quick_from = -1;
            end else if (upd_quick && upd_quick_from < 0) begin
              upd_quick_from = cy;
            end else if (upd_quick && cy - upd_quick_from > ack_quick) begin
              upd_late = 1;
              upd_late_detail = $sformatf("%0d cycles after req, %0d in the state, device %s, dram_clk_disable %b, lp_req %b lp_ack %b",
                                          cy - upd_since, cy - upd_quick_from, dev.state.name(),
                                          vif.dfi_dram_clk_disable, vif.dfi_lp_req, vif.dfi_lp_ack);
              upd_quick = 0;
            end
            if (cy - upd_since == ack_timeout)
              fail("phyupd_ack timeout", $sformatf("%0d cycles", ack_timeout));
          end
        end

        UPD_HOLD: begin
          if (!ack) fail("phyupd_ack fell while req high");
          if (command_seen()) fail("command while phyupd_ack is high");
          if (cy - upd_since >= upd_hold) begin
            vif.dfi_phyupd_req <= 0;
            upd_state = UPD_WAIT_DROP;
            upd_since = cy;
            upd_drop_cycle = cy;
          end
        end

        UPD_WAIT_DROP: begin
          if (ack) begin
            if (command_seen()) fail("command while phyupd_ack is high");
            if (cy - upd_since > ack_quick && !ack_stuck_ok) fail("phyupd_ack held after req fell");
          end else begin
            upd_state = UPD_IDLE;
          end
        end

        default: ;
      endcase
    endfunction

    function void controller_update(longint cy);
      bit req = vif.dfi_ctrlupd_req === 1'b1;
      bit ack = vif.dfi_ctrlupd_ack === 1'b1;
      if ((req || ack) && command_seen()) fail("command during a controller update");
      if (req && !ctrl_req_seen) begin
        ctrl_req_seen = 1;
        ctrl_since = cy;
        ctrlupd_count++;
        if (ack) fail("ctrlupd_req raised while ack high");
        if (data_in_flight() != 0) fail("ctrlupd_req with data in flight");
      end
      if (ctrl_req_seen && req && !ack && cy - ctrl_since >= train_time) vif.dfi_ctrlupd_ack <= 1;
      if (!req && ctrl_req_seen) begin
        if (!ack) fail("ctrlupd_req fell before ack");
        ctrl_req_seen = 0;
        vif.dfi_ctrlupd_ack <= 0;
      end
    endfunction

    // init_complete falls, the frequency changes, init_complete rises, init_start falls
    function void init_handshake(longint cy);
      bit started = vif.dfi_init_start === 1'b1;
      case (init_state)
        0: if (started) begin
          init_state = 1;
          init_since = cy;
          init_freq = vif.dfi_frequency;
          init_count++;
          if (vif.dfi_frequency > 2) fail("dfi_frequency above 2");
          vif.dfi_init_complete <= 0;
        end
        1: begin
          if (started && vif.dfi_frequency !== init_freq) fail("dfi_frequency changed during the handshake");
          if (!started && init_withhold) begin
            // an aborted handshake: the PHY comes back ready for the next one
            vif.dfi_init_complete <= 1;
            init_state = 0;
          end else if (!started) begin
            fail("init_start fell before init_complete");
            vif.dfi_init_complete <= 1;
            init_state = 0;
          end else if (cy - init_since >= init_time && !init_withhold) begin
            vif.dfi_init_complete <= 1;
            init_state = 2;
          end
        end
        2: begin
          if (started && vif.dfi_frequency !== init_freq) fail("dfi_frequency changed during the handshake");
          if (!started) init_state = 0;
          else if (cy - init_since == init_time + ack_timeout) fail("init_start held after init_complete");
        end
        default: init_state = 0;
      endcase
    endfunction

    function void low_power(longint cy);
      bit req = vif.dfi_lp_req === 1'b1;
      bit ack = vif.dfi_lp_ack === 1'b1;
      if (req && !lp_on) begin
        lp_on = 1;
        lp_acked = 0;
        lp_since = cy;
        lp_code = vif.dfi_lp_wakeup;
        lp_count++;
        if (!(lp_code == 4'hF || lp_code == 4'h8))
          fail("lp_wakeup code neither 0xF nor 0x8", $sformatf("%h", lp_code));
        if (lp_code == 4'hF && dev.state != DEV_DS && dev.state != DEV_SR)
          fail("deep-sleep request outside self-refresh");
        if (lp_code == 4'h8 && !dev.busy_state()) fail("clock-stop request with the device active");
      end
      if (!lp_on) return;

      if (command_seen()) fail("command during a low-power handshake");
      if (ack) lp_acked = 1;
      if (req) begin
        if (vif.dfi_lp_wakeup !== lp_code) fail("lp_wakeup changed while req high");
        if (!ack && cy - lp_since >= lp_time) vif.dfi_lp_ack <= 1;
      end else begin
        if (!lp_acked) fail("lp_req fell before ack");
        if (ack) vif.dfi_lp_ack <= 0;
        else lp_on = 0;
      end
    endfunction

    function void final_check();
      if (ret_q.size() != 0) fail("read data not returned", $sformatf("%0d halves", ret_q.size()));
      if (upd_state != UPD_IDLE && !ack_stuck_ok) fail("PHY update open at the end", upd_state.name());
    endfunction
  endclass

endpackage
