// Channel testbench: one pdc_channel with the device and PHY models
`include "pdc_widths.vh"
module tb_channel;
  import pdc_tb_pkg::*;
  import pdc_dev_pkg::*;
  import pdc_phy_pkg::*;
  import pdc_ch_tb_pkg::*;
  `include "pdc_dfi.vh"
  `include "pdc_sched_kinds.vh"

  logic clk = 0;
  logic [PDC_CFG_W-1:0] cfg_vec;
  logic [PDC_TV_W-1:0] tim_vec;

  always #1 clk = ~clk;

  pdc_dfi_ch_if dfi (.clk(clk));
  pdc_ch_port_if prt (.clk(clk));

  pdc_channel dut (
    .clk(clk),
    .rst_n(prt.rst_n),
    .cfg(cfg_vec),
    .tim(tim_vec),
    .ch_rd_valid(prt.ch_rd_valid),
    .ch_rd_ready(prt.ch_rd_ready),
    .ch_rd_bank(prt.ch_rd_bank),
    .ch_rd_row(prt.ch_rd_row),
    .ch_rd_line(prt.ch_rd_line),
    .ch_rd_gmask(prt.ch_rd_gmask),
    .ch_rd_slot(prt.ch_rd_slot),
    .ch_rd_urg(prt.ch_rd_urg),
    .ch_rd_disp(prt.ch_rd_disp),
    .ch_wr_valid(prt.ch_wr_valid),
    .ch_wr_ready(prt.ch_wr_ready),
    .ch_wr_bank(prt.ch_wr_bank),
    .ch_wr_row(prt.ch_wr_row),
    .ch_wr_line(prt.ch_wr_line),
    .ch_wr_gmask(prt.ch_wr_gmask),
    .ch_wr_data(prt.ch_wr_data),
    .ch_wr_strb(prt.ch_wr_strb),
    .ch_wr_urg(prt.ch_wr_urg),
    .ch_wr_done(prt.ch_wr_done),
    .ch_rd_done(prt.ch_rd_done),
    .ch_rdata_valid(prt.ch_rdata_valid),
    .ch_rdata_port(prt.ch_rdata_port),
    .ch_rdata_slot(prt.ch_rdata_slot),
    .ch_rdata_data(prt.ch_rdata_data),
    .ch_fwd_valid(prt.ch_fwd_valid),
    .ch_fwd_ready(prt.ch_fwd_ready),
    .ch_fwd_port(prt.ch_fwd_port),
    .ch_fwd_slot(prt.ch_fwd_slot),
    .ch_fwd_data(prt.ch_fwd_data),
    .qos_over(prt.qos_over),
    .ch_init_done(prt.ch_init_done),
    .ch_dram_reset_n(dfi.dfi_reset_n),
    .ch_idle(prt.ch_idle),
    .ch_pwr_state(prt.ch_pwr_state),
    .ch_wake_lat(prt.ch_wake_lat),
    .ch_ref_overflow(prt.ch_ref_overflow),
    .ch_mr4_alarm(prt.ch_mr4_alarm),
    .ch_deep_sleep_req(prt.ch_deep_sleep_req),
    .ch_sr_req(prt.ch_sr_req),
    .gseq_req(prt.gseq_req),
    .gseq_freq(prt.gseq_freq),
    .arb_gfree(prt.arb_gfree),
    .gseq_own(prt.gseq_own),
    .gseq_cmd_valid(prt.gseq_cmd_valid),
    .gseq_cmd_op(prt.gseq_cmd_op),
    .gseq_cmd_bank(prt.gseq_cmd_bank),
    .gseq_cmd_arg(prt.gseq_cmd_arg),
    .gseq_cmd_ready(prt.gseq_cmd_ready),
    .gseq_stop(prt.gseq_stop),
    .gseq_clk_chg(1'b0),
    .ch_drained(prt.ch_drained),
    .pseq_req(prt.pseq_req),
    .pseq_gnt(prt.pseq_gnt),
    .pseq_cmd_valid(prt.pseq_cmd_valid),
    .pseq_cmd_op(prt.pseq_cmd_op),
    .pseq_cmd_bank(prt.pseq_cmd_bank),
    .pseq_cmd_arg(prt.pseq_cmd_arg),
    .pseq_cmd_ready(prt.pseq_cmd_ready),
    .ch_mrr_valid(prt.ch_mrr_valid),
    .ch_mrr_data(prt.ch_mrr_data),
    .ch_mr4_valid(prt.ch_mr4_valid),
    .ch_mr4_code(prt.ch_mr4_code),
    .dfi_cmd_valid_ph0(dfi.dfi_cmd_valid_ph0),
    .dfi_cmd_op_ph0(dfi.dfi_cmd_op_ph0),
    .dfi_cmd_bank_ph0(dfi.dfi_cmd_bank_ph0),
    .dfi_cmd_row_ph0(dfi.dfi_cmd_row_ph0),
    .dfi_cmd_col_ph0(dfi.dfi_cmd_col_ph0),
    .dfi_cmd_ap_ph0(dfi.dfi_cmd_ap_ph0),
    .dfi_cmd_valid_ph1(dfi.dfi_cmd_valid_ph1),
    .dfi_cmd_op_ph1(dfi.dfi_cmd_op_ph1),
    .dfi_cmd_bank_ph1(dfi.dfi_cmd_bank_ph1),
    .dfi_cmd_row_ph1(dfi.dfi_cmd_row_ph1),
    .dfi_cmd_col_ph1(dfi.dfi_cmd_col_ph1),
    .dfi_cmd_ap_ph1(dfi.dfi_cmd_ap_ph1),
    .dfi_wrdata_en_ph0(dfi.dfi_wrdata_en_ph0),
    .dfi_wrdata_ph0(dfi.dfi_wrdata_ph0),
    .dfi_wrdata_mask_ph0(dfi.dfi_wrdata_mask_ph0),
    .dfi_wrdata_en_ph1(dfi.dfi_wrdata_en_ph1),
    .dfi_wrdata_ph1(dfi.dfi_wrdata_ph1),
    .dfi_wrdata_mask_ph1(dfi.dfi_wrdata_mask_ph1),
    .dfi_rddata_en_ph0(dfi.dfi_rddata_en_ph0),
    .dfi_rddata_en_ph1(dfi.dfi_rddata_en_ph1),
    .dfi_rddata_valid_ph0(dfi.dfi_rddata_valid_ph0),
    .dfi_rddata_ph0(dfi.dfi_rddata_ph0),
    .dfi_rddata_valid_ph1(dfi.dfi_rddata_valid_ph1),
    .dfi_rddata_ph1(dfi.dfi_rddata_ph1),
    .dfi_phyupd_req(dfi.dfi_phyupd_req),
    .dfi_phyupd_ack(dfi.dfi_phyupd_ack),
    .dfi_lp_req(dfi.dfi_lp_req),
    .dfi_lp_wakeup(dfi.dfi_lp_wakeup),
    .dfi_lp_ack(dfi.dfi_lp_ack),
    .dfi_dram_clk_disable(dfi.dfi_dram_clk_disable)
  );

  // PHY pins that pdc_channel does not have
  initial begin
    dfi.dfi_ctrlupd_req = 0;
    dfi.dfi_init_start = 0;
    dfi.dfi_frequency = 0;
    dfi.dfi_reset_n = 1;
  end

  pdc_dev_model dev;
  pdc_phy_model phy;
  pdc_timing tm;
  pdc_config cfg;
  ch_env env;
  string test;
  int seed;
  int scale;
  int set_point;

  function automatic int scaled(int count);
    return (count * scale + 99) / 100;
  endfunction

  // hazard cases on a few granules, each round separated by a barrier
  task automatic hazard_directed();
    int b = 3, r = 18'h55;

    // read after full write, after partial write, full then partial then read
    void'(env.make_col(0, 1, b, r, 7, env.random_data(), '1, 1));
    void'(env.make_col(1, 0, b, r, 7, '0, '1, 1));
    void'(env.make_col(2, 1, b, r, 7, env.random_data(), 32'h0000_FFFF, 1));
    void'(env.make_col(0, 0, b, r, 7, '0, '1, 1));
    void'(env.make_col(1, 1, b, r, 8, env.random_data(), '1, 1));
    void'(env.make_col(1, 1, b, r, 8, env.random_data(), 32'hF0F0_0F0F));
    void'(env.make_col(3, 0, b, r, 8, '0, '1, 1));

    // the same without waiting, so the read meets the writes in the queue
    void'(env.make_col(1, 1, b, r, 9, env.random_data(), '1, 1));
    void'(env.make_col(1, 1, b, r, 9, env.random_data(), 32'h00FF_FF00));
    void'(env.make_col(3, 0, b, r, 9));
    void'(env.make_col(2, 1, b, r, 10, env.random_data(), '1, 1));
    void'(env.make_col(2, 0, b, r, 10));

    // write after read, two ports writing one granule
    void'(env.make_col(0, 0, b, r, 11, '0, '1, 1));
    void'(env.make_col(1, 1, b, r, 11, env.random_data(), '1, 1));
    void'(env.make_col(0, 1, b, r, 12, env.random_data(), '1, 1));
    void'(env.make_col(1, 1, b, r, 12, env.random_data(), 32'hFFFF_0000));
    void'(env.make_col(2, 0, b, r, 12, '0, '1, 1));

    // a read and a write presented together, both ways round
    void'(env.make_col(0, 0, b, r, 13, '0, '1, 1));
    void'(env.make_col(1, 1, b, r, 13, env.random_data(), '1));
    void'(env.make_col(0, 1, b, r, 14, env.random_data(), '1, 1));
    void'(env.make_col(1, 0, b, r, 14));

    // Sweep the distance between a write and a read of one granule, and the other way round,
    // so that some round puts the issue of one in the cycle of the lookup of the other.
    for (int gap = 0; gap < 48; gap++) begin
      void'(env.make_col(0, 1, b, r, 20, env.random_data(), (gap % 3 == 0) ? 32'h0FF0_FFFF : '1, 1));
      void'(env.make_col(1, 0, b, r, 20, '0, '1, 0, gap + 1));
      void'(env.make_col(2, 0, b, r, 21, '0, '1, 1));
      void'(env.make_col(3, 1, b, r, 21, env.random_data(), (gap % 3 == 1) ? 32'hFFFF_00FF : '1, 0, gap + 1));
    end

    // the same sweep with whole lines against one granule of them
    for (int gap = 0; gap < 48; gap++) begin
      logic [63:0] strb = (gap % 3 == 0) ? 64'hFFFF_FFFF_0FF0_FFFF : '1;
      void'(env.make(0, 1, b, r, 12, 2'b11, env.random_line(), strb, 1));
      void'(env.make(1, 0, b, r, 12, (gap % 2 == 0) ? 2'b01 : 2'b10, '0, '1, 0, gap + 1));
      void'(env.make(2, 0, b, r, 13, 2'b11, '0, '1, 1));
      void'(env.make(3, 1, b, r, 13, (gap % 2 == 0) ? 2'b10 : 2'b01, env.random_line(),
                     (gap % 3 == 1) ? 64'hFFFF_00FF_FFFF_00FF : '1, 0, gap + 1));
    end
  endtask

  // Bursts of traffic with idle gaps long enough for power-down, self-refresh and deep sleep.
  // Every granule of a burst waits for the previous burst to finish and then for the gap.
  task automatic power_bursts(int bursts);
    for (int i = 0; i < bursts; i++) begin
      int gap = (i % 4 == 0) ? 60 : (i % 4 == 1) ? 900 : $urandom_range(3000, 1500);
      for (int j = 0; j < 24; j++) begin
        ch_access a;
        env.random_access();
        a = env.todo[$];
        a.barrier = (j == 0);
        a.delay = gap;
      end
    end
  endtask

  // PHY updates 30 cycles into power-down and into self-refresh, twice each
  task automatic updates_in_power_states();
    for (int i = 0; i < 4; i++) begin
      dev_state_t target;
      int settled;
      target = (i % 2 == 0) ? DEV_PD : DEV_SR;
      settled = 0;
      while (settled < 30) begin
        @(negedge clk);
        if (dev.state == target) settled++;
        else settled = 0;
      end
      phy.request_update_now();
      power_updates++;
      while (dev.state == target) @(negedge clk);
    end
  endtask

  int power_updates;

  // Row misses over all sixteen banks, one granule per row. Consecutive requests change bank
  // group, and each bank sees a new row on every visit.
  task automatic row_miss_traffic(int count);
    for (int i = 0; i < count; i++) begin
      int bank = ((i % 4) << 2) | ((i / 4) % 4);
      void'(env.make_col(i % 4, 0, bank, 18'h100 + i / 16, i % 64));
    end
  endtask

  // ACT1 clocks from the device log. In steady state every ACT1 must come at the earliest clock
  // that tRRD and tFAW allow after the ACT1s before it, so the gaps between ACT1s alternate
  // 2 and 3 cycles when tRRD is 5 nCK. An ACT1 with a refresh, PREAB or mode-register command
  // near its four-activate window is left out, because that command holds the row slot or
  // delays activations for reasons of its own. A PREPB is traffic and is never left out.
  function automatic void check_act_cadence();
    longint act[$];
    longint other[$];
    int checked = 0, late = 0, early = 0, skipped = 0, prepb = 0, autopre = 0;
    int gap_cycles[int];
    int phase_count[2];
    foreach (dev.cmd_log[i]) begin
      int op = dev.cmd_log[i].op;
      if (op == PDC_OP_ACT1) act.push_back(dev.cmd_log[i].clock);
      else if (op == PDC_OP_PREPB) prepb++;
      else if (op != PDC_OP_ACT2 && !pdc_dev_model::is_column(op)) other.push_back(dev.cmd_log[i].clock);
      if (dev.cmd_log[i].ap && (op == PDC_OP_RD || op == PDC_OP_WR || op == PDC_OP_MWR)) autopre++;
    end
    phase_count = '{0, 0};
    for (int i = 32; i < act.size() - 32; i++) begin
      longint expected = act[i-1] + tm.trrd;
      bit disturbed = 0;
      if (act[i-4] + tm.tfaw > expected) expected = act[i-4] + tm.tfaw;
      foreach (other[j]) if (other[j] > act[i-4] - tm.tpbr2act && other[j] < act[i]) disturbed = 1;
      if (disturbed) begin
        skipped++;
        continue;
      end
      checked++;
      phase_count[act[i] & 1]++;
      gap_cycles[int'((act[i] >> 1) - (act[i-1] >> 1))]++;
      if (act[i] > expected) begin
        late++;
        if (late <= 10)
          pdc_report::error("tb", "ACT1 later than tRRD and tFAW allow",
                            $sformatf("cycle %0d phase %0d, expected clock %0d, seen %0d (previous ACT1 at cycle %0d phase %0d)",
                                      act[i] >> 1, act[i] & 1, expected, act[i], act[i-1] >> 1,
                                      act[i-1] & 1));
      end else if (act[i] < expected) begin
        early++;
        pdc_report::error("tb", "ACT1 earlier than tRRD and tFAW allow",
                          $sformatf("cycle %0d, expected clock %0d, seen %0d", act[i] >> 1, expected, act[i]));
      end
    end
    $display("ACT1 %0d, checked %0d, at the limit %0d, late %0d, early %0d, left out near refresh or maintenance %0d",
             act.size(), checked, checked - late - early, late, early, skipped);
    $display("ACT1 in phase 0 %0d, phase 1 %0d, PREPB %0d, auto-precharge %0d", phase_count[0],
             phase_count[1], prepb, autopre);
    foreach (gap_cycles[g]) $display("ACT1 to ACT1 %0d cycles: %0d", g, gap_cycles[g]);
    pdc_report::check(checked >= act.size() / 2, "tb", "too few ACT1s in steady state",
                      $sformatf("%0d of %0d", checked, act.size()));
    pdc_report::check(late == 0, "tb", "ACT1s later than tRRD and tFAW allow",
                      $sformatf("%0d of %0d checked", late, checked));
  endfunction

  // A masked write of both granules of a line to bank 0 (bank group 0) in every 24 granules,
  // between whole-line full writes that alternate banks 4 and 8 (bank groups 1 and 2), all row
  // hits once the rows are open. The second masked write of the line waits tCCDMW (8 cycles)
  // for the first, and the full writes can fill those cycles, because consecutive column
  // commands change bank group and tCCDS is one cycle. A column command therefore fits in
  // every cycle.
  ch_access mwr_mix[$];

  task automatic mwr_mix_traffic(int count);
    int line[2] = '{0, 0};
    for (int block = 0; block < count / 24; block++) begin
      mwr_mix.push_back(env.make(block % 4, 1, 0, 18'h2A5, block % 32, 2'b11, env.random_line(),
                                 64'h00FF_FF00_00FF_FF00));
      for (int i = 0; i < 11; i++) begin
        int side = (block * 11 + i) % 2;
        mwr_mix.push_back(env.make((block + i + 1) % 4, 1, side ? 4 : 8, 18'h2A5, line[side] % 32,
                                   2'b11, env.random_line(), '1));
        line[side]++;
      end
    end
  endtask

  // Column commands per cycle over the steady state of the run, from the device log. The
  // traffic allows one in every cycle, and the check leaves 5% for refresh and pick losses.
  function automatic void check_column_rate();
    longint col[$];
    int mwr = 0, first, last;
    int gap_cycles[int];
    int admitted = 0;
    real rate;
    foreach (dev.cmd_log[i]) begin
      int op = dev.cmd_log[i].op;
      if (op == PDC_OP_WR || op == PDC_OP_MWR) col.push_back(dev.cmd_log[i].clock >> 1);
      if (op == PDC_OP_MWR) mwr++;
    end
    if (col.size() < 400) begin
      pdc_report::error("tb", "too few column commands", $sformatf("%0d", col.size()));
      return;
    end
    first = 100;
    last = col.size() - 100;
    rate = real'(last - first) / real'(col[last] - col[first]);
    for (int i = first + 1; i <= last; i++) gap_cycles[int'(col[i] - col[i-1])]++;
    foreach (gap_cycles[g]) $display("column to column %0d cycles: %0d", g, gap_cycles[g]);
    foreach (mwr_mix[i])
      if (mwr_mix[i].accept >= col[first] && mwr_mix[i].accept < col[last]) admitted++;
    $display("writes admitted in the window %0d", admitted);
    $display("WR and MWR %0d, MWR %0d, column commands per cycle %0.3f over cycles %0d to %0d",
             col.size(), mwr, rate, col[first], col[last]);
    pdc_report::check(rate >= 0.95, "tb",
                      "column commands per cycle below 0.95 with masked writes queued",
                      $sformatf("%0.3f", rate));
  endfunction

  // Reads stream as row hits over banks 0 to 7 while whole-line writes to banks 8 to 15
  // arrive one every six cycles, so a write batch should start only at the high watermark.
  ch_access watermark_reads[$];
  ch_access watermark_writes[$];
  longint watermark_reads_end;
  longint watermark_writes_end = FOREVER_CLOCK;
  bit watermark_latency = 1;
  int watermark_admit_slack;

  task automatic watermark_traffic(int reads, int writes);
    for (int i = 0; i < reads / 2; i++)
      watermark_reads.push_back(env.make(i % 3, 0, i % 8, 18'h300 + i % 8, $urandom_range(31),
                                         2'b11));
    for (int i = 0; i < writes / 2; i++)
      watermark_writes.push_back(env.make(3, 1, 8 + i % 8, 18'h380 + i % 8, $urandom_range(31),
                                          2'b11, env.random_line(), '1, 0, 100 + 6 * i));
  endtask

  // The write count is the number of admitted write entries less the entries whose last
  // column command has gone. The count seen by a column command takes the admissions and
  // last columns up to the cycle before it.
  function automatic void check_watermarks();
    localparam int START_LATENCY = 20;
    longint admits[$];
    longint ends[$];
    longint col_cycle[$];
    bit col_write[$];
    int count_before[$];
    int ended_before[$];
    longint all_bank[$];
    longint read_granules[$];
    int batches = 0, checked = 0, skipped = 0, reads_empty = 0;
    int latency_worst = 0, end_low = 99, end_high = -99;

    foreach (watermark_writes[i]) begin
      if (watermark_writes[i].admit >= 0) admits.push_back(watermark_writes[i].admit);
      if (watermark_writes[i].last_cycle() >= 0) ends.push_back(watermark_writes[i].last_cycle());
    end
    admits.sort();
    ends.sort();
    // read granules admitted up to each cycle, for the empty test below
    foreach (watermark_reads[i])
      if (watermark_reads[i].admit >= 0)
        for (int g = 0; g < watermark_reads[i].grans(); g++)
          read_granules.push_back(watermark_reads[i].admit);
    read_granules.sort();
    foreach (dev.cmd_log[i]) begin
      int op = dev.cmd_log[i].op;
      if (op == PDC_OP_RD || op == PDC_OP_WR || op == PDC_OP_MWR) begin
        col_cycle.push_back(dev.cmd_log[i].clock >> 1);
        col_write.push_back(op != PDC_OP_RD);
      end
      if (op == PDC_OP_REFAB || op == PDC_OP_PREAB) all_bank.push_back(dev.cmd_log[i].clock >> 1);
    end
    foreach (col_cycle[i]) begin
      int admitted = ch_env::lower_bound(admits, col_cycle[i]);
      int ended = ch_env::lower_bound(ends, col_cycle[i]);
      count_before.push_back(admitted - ended);
      ended_before.push_back(ended);
    end

    for (int first = 0; first < col_cycle.size(); first++) begin
      int last = first, after, needed;
      longint reached = -1, run_start = 0;
      bit quiet = 1;
      if (!col_write[first] || (first > 0 && col_write[first-1])) continue;
      while (last + 1 < col_cycle.size() && col_write[last+1]) last++;
      batches++;
      if (col_cycle[first] < 400 || col_cycle[last] > watermark_reads_end - 100) continue;
      foreach (all_bank[j])
        if (all_bank[j] > col_cycle[first] - 64 && all_bank[j] <= col_cycle[last]) quiet = 0;
      if (!quiet) begin
        skipped++;
        continue;
      end

      // A write batch may start early when the read queue runs empty, so such a batch is left
      // out when reads were empty at any cycle of the start window.
      begin
        int issued_reads = 0, column = 0;
        bit empty = 0;
        for (longint c = col_cycle[first] - START_LATENCY; c < col_cycle[first]; c++) begin
          int admitted_reads = ch_env::lower_bound(read_granules, c);
          while (column < col_cycle.size() && col_cycle[column] < c) begin
            if (!col_write[column]) issued_reads++;
            column++;
          end
          if (admitted_reads == issued_reads) empty = 1;
        end
        if (empty) begin
          reads_empty++;
          continue;
        end
      end
      checked++;

      // start: at or above WR_HI, and soon after the count got there
      for (int j = first - 1; j >= 0; j--) begin
        if (col_write[j]) begin
          run_start = col_cycle[j] + 1;
          break;
        end
      end
      needed = cfg.wr_hi + ended_before[first];
      if (needed <= admits.size()) begin
        reached = admits[needed-1] + 1;
        if (reached < run_start) reached = run_start;
      end
      if (count_before[first] < cfg.wr_hi)
        pdc_report::error("tb", "write batch started below WR_HI",
                          $sformatf("cycle %0d, write count %0d, WR_HI %0d", col_cycle[first],
                                    count_before[first], cfg.wr_hi));
      else if (watermark_latency && col_cycle[first] - reached > START_LATENCY)
        pdc_report::error("tb", "write batch started late",
                          $sformatf("count at WR_HI %0d from cycle %0d, first WR at cycle %0d",
                                    cfg.wr_hi, reached, col_cycle[first]));
      if (reached >= 0 && col_cycle[first] - reached > latency_worst)
        latency_worst = int'(col_cycle[first] - reached);

      // end: the last write leaves WR_LO, or up to two fewer for writes already granted
      after = ch_env::lower_bound(admits, col_cycle[last]) -
              ch_env::lower_bound(ends, col_cycle[last] + 1);
      if (watermark_admit_slack != 0) begin
        int late_admits = 0;
        foreach (admits[j])
          if (admits[j] >= col_cycle[last] - watermark_admit_slack && admits[j] < col_cycle[last])
            late_admits++;
        after -= late_admits;
      end
      if (after < end_low) end_low = after;
      if (after > end_high) end_high = after;
      if (after > cfg.wr_lo || after < cfg.wr_lo - 2)
        pdc_report::error("tb", "write batch did not end at WR_LO",
                          $sformatf("last WR of the batch at cycle %0d leaves %0d writes, WR_LO %0d",
                                    col_cycle[last], after, cfg.wr_lo));
    end
    $display("write batches %0d, checked %0d, left out near an all-bank command %0d, started with reads empty %0d",
             batches, checked, skipped, reads_empty);
    $display("worst start after WR_HI %0d cycles, writes left after a batch %0d..%0d",
             latency_worst, end_low, end_high);
    pdc_report::check(checked >= 20, "tb", "too few write batches checked", $sformatf("%0d", checked));
  endfunction

  // Random 64-byte misses over all sixteen banks, one whole-line access per row and a new row
  // for every request. Reads queue up on ports 0 to 2, and writes come on port 3 at a fixed
  // rate, so each read batch refills the write queue as in the top-level random traffic.
  task automatic turn_traffic(int reads, int writes);
    localparam int WRITE_SPACING = 12;
    int row = 18'h1000;
    for (int i = 0; i < reads / 2; i++) begin
      watermark_reads.push_back(env.make(i % 3, 0, $urandom_range(15), row, $urandom_range(31),
                                         2'b11));
      row++;
    end
    for (int i = 0; i < writes / 2; i++) begin
      watermark_writes.push_back(env.make(3, 1, $urandom_range(15), row, $urandom_range(31),
                                          2'b11, env.random_line(), '1, 0,
                                          100 + WRITE_SPACING * i));
      row++;
    end
    watermark_writes_end = dfi.cycle + 100 + WRITE_SPACING * (writes / 2);
  endtask

  function automatic ch_turn_check turn_check();
    ch_turn_check check = new(dev, tm);
    foreach (watermark_reads[i]) check.accesses.push_back(watermark_reads[i]);
    foreach (watermark_writes[i]) check.accesses.push_back(watermark_writes[i]);
    check.window_from = 400;
    check.window_to = watermark_reads_end - 100;
    check.replay();
    check.index_rows();
    return check;
  endfunction

  // Whole-line hits on one row with two requests to other rows of the same bank queued
  // behind them. The blocked requests are one granule each, or whole lines with two.
  task automatic agecap_traffic(bit lines);
    int row_hit = 18'h321;
    for (int i = 0; i < scaled(1500); i++) begin
      void'(env.make(0, 0, 0, row_hit, i % 32, 2'b11));
      void'(env.make(2, 0, 0, row_hit, (i + 16) % 32, 2'b11));
      if (i == 20 && !lines) begin
        void'(env.make_col(1, 0, 0, row_hit + 1, 5));
        void'(env.make_col(1, 0, 0, row_hit + 2, 6));
        void'(env.make_col(3, 1, 0, row_hit + 3, 7, env.random_data(), '1));
      end
      if ((i == 20 || i == 400) && lines) begin
        void'(env.make(1, 0, 0, row_hit + 1, 2, 2'b11));
        void'(env.make(1, 0, 0, row_hit + 2, 3, 2'b11));
        void'(env.make(3, 1, 0, row_hit + 3, 3, 2'b11, env.random_line(),
                       (i == 20) ? '1 : 64'h0F0F_FFFF_FFFF_F0F0));
        void'(env.make(3, 1, 0, row_hit + 1, 2, 2'b10, env.random_line(), '1));
      end
    end
  endtask

  // Requests of the progress proof's counterexample at cycle 38, presented at the same cycles
  // after init on ports 0 and 1. Banks 0, 1, 8 and 9 with rows 0 and 1 of each, as in the proof.
  // Writes of the proof without full strobes write the lower half.
  typedef struct {
    int cycle;
    int port;
    bit is_write;
    int bank;
    int row;
    int col;
    bit full;
  } start_request_t;

  localparam int START_REQUESTS = 21;

  task automatic agecap_start_traffic();
    start_request_t requests[START_REQUESTS] = '{
      '{2, 0, 0, 1, 0, 1, 1}, '{2, 1, 0, 0, 0, 1, 1}, '{2, 1, 1, 0, 0, 1, 1},
      '{5, 0, 0, 0, 0, 1, 1}, '{5, 1, 1, 9, 0, 0, 0}, '{6, 1, 0, 0, 1, 0, 1},
      '{7, 1, 1, 1, 0, 0, 1}, '{10, 0, 0, 9, 0, 0, 1}, '{10, 1, 0, 0, 0, 1, 1},
      '{11, 1, 1, 0, 0, 1, 1}, '{12, 0, 1, 1, 1, 1, 1}, '{13, 1, 1, 0, 0, 0, 1},
      '{14, 0, 0, 1, 0, 0, 1}, '{14, 0, 1, 1, 1, 1, 0}, '{14, 1, 1, 8, 1, 0, 1},
      '{16, 0, 0, 0, 0, 1, 1}, '{19, 1, 0, 0, 0, 1, 1}, '{24, 0, 0, 8, 0, 0, 1},
      '{26, 1, 0, 1, 0, 0, 1}, '{28, 0, 0, 0, 0, 0, 1}, '{29, 1, 0, 1, 0, 0, 1}
    };
    foreach (requests[i]) make_start_request(requests[i]);
  endtask

  task automatic make_start_request(start_request_t r);
    void'(env.make_col(r.port, r.is_write, r.bank, 18'h40 + r.row, r.col,
                   r.is_write ? env.random_data() : '0, r.full ? '1 : 32'h0000_FFFF, 0, r.cycle));
  endtask

  // Requests of a lead run's counterexample at step 50, with registers without reset at zero.
  // Write 0 of bank 9, row 0, waited 44 cycles as the oldest promoted write while two younger
  // write hits and a read miss went first.
  localparam int LEAD_REQUESTS = 20;

  task automatic agecap_lead_traffic();
    start_request_t requests[LEAD_REQUESTS] = '{
      '{2, 1, 0, 9, 1, 0, 1}, '{2, 1, 1, 9, 0, 0, 0}, '{4, 0, 1, 9, 1, 1, 1},
      '{6, 0, 0, 8, 0, 1, 1}, '{6, 1, 1, 8, 0, 1, 0}, '{7, 1, 1, 0, 0, 0, 0},
      '{8, 0, 0, 0, 0, 0, 1}, '{9, 0, 0, 9, 1, 1, 1}, '{13, 0, 0, 0, 0, 0, 1},
      '{19, 1, 0, 0, 1, 1, 1}, '{20, 1, 0, 9, 0, 0, 1}, '{24, 1, 0, 9, 1, 1, 1},
      '{25, 0, 1, 0, 1, 1, 0}, '{26, 0, 1, 0, 0, 0, 0}, '{27, 0, 0, 9, 1, 1, 1},
      '{30, 1, 1, 8, 1, 1, 0}, '{31, 1, 1, 0, 0, 0, 0}, '{37, 1, 0, 9, 1, 1, 1},
      '{44, 0, 1, 9, 1, 1, 0}, '{44, 1, 1, 0, 0, 0, 0}
    };
    foreach (requests[i]) make_start_request(requests[i]);
  endtask

  // Requests of the lead task's own counterexample. Write 0 of bank 9, row 0, hits its row
  // from cycle 32, and a PREpb closes that row again at cycle 40.
  task automatic agecap_reopen_traffic();
    start_request_t requests[LEAD_REQUESTS] = '{
      '{2, 0, 0, 9, 1, 1, 1}, '{2, 1, 0, 9, 0, 1, 1}, '{2, 1, 1, 9, 0, 1, 0},
      '{6, 1, 0, 9, 0, 0, 1}, '{9, 1, 0, 1, 1, 0, 1}, '{13, 1, 0, 9, 1, 1, 1},
      '{16, 0, 1, 8, 0, 0, 0}, '{16, 1, 1, 1, 0, 1, 1}, '{18, 0, 0, 9, 0, 1, 1},
      '{21, 0, 0, 0, 0, 0, 1}, '{22, 0, 0, 9, 1, 1, 1}, '{22, 1, 1, 0, 0, 1, 1},
      '{33, 0, 1, 8, 1, 1, 1}, '{33, 1, 1, 9, 1, 1, 1}, '{34, 0, 1, 9, 1, 0, 1},
      '{34, 1, 1, 9, 1, 1, 1}, '{35, 0, 1, 9, 1, 1, 1}, '{36, 0, 1, 9, 1, 1, 1},
      '{41, 1, 0, 9, 1, 1, 1}, '{45, 1, 1, 0, 0, 0, 1}
    };
    foreach (requests[i]) make_start_request(requests[i]);
  endtask

  // Queue PREpbs against promoted hits. A PREpb that the queue of one direction sends may not
  // close a row that a promoted or critical entry of that direction hits, unless the two
  // directions together have sent four column commands to the bank since its ACT (the streak
  // of a forced close against promoted hits, which counts both). The
  // hit must have stood for the three cycles before the PREpb, so that a hit the one-cycle-old
  // summary could not yet see is not counted.
  bit       protect_on;
  int       protect_checked;
  bit [15:0] protect_q [2][3];
  int       protect_cols [2][16];

  always @(negedge clk) begin
    bit [15:0] protect_now [2];
    int        dir;
    int        bank;
    if (protect_on && prt.rst_n === 1'b1) begin
      protect_now[0] = '0;
      protect_now[1] = '0;
      for (int i = 0; i < `PDC_RDQ_DEPTH; i++)
        if (dut.u_sched.rdq_vld[i] && dut.u_sched.rdq_dep_clr[i] && dut.u_sched.rdq_hit[i] &&
            (dut.u_sched.rdq_prom[i] || dut.u_sched.rdq_crit[i]))
          protect_now[0][dut.u_sched.rdq_bank[i*4 +: 4]] = 1'b1;
      for (int i = 0; i < `PDC_WRQ_DEPTH; i++)
        if (dut.u_sched.wrq_vld[i] && dut.u_sched.wrq_dep_clr[i] && dut.u_sched.wrq_hit[i] &&
            dut.u_sched.wrq_prom[i])
          protect_now[1][dut.u_sched.wrq_bank[i*4 +: 4]] = 1'b1;

      if (dut.u_sched.iss_row_go_s2 && dut.u_sched.iss_row_op_s2 == PDC_OP_PREPB &&
          (dut.u_sched.gnt_row_kind_s2 == PDC_SCH_ROW_RDQ ||
           dut.u_sched.gnt_row_kind_s2 == PDC_SCH_ROW_WRQ)) begin
        dir = (dut.u_sched.gnt_row_kind_s2 == PDC_SCH_ROW_WRQ) ? 1 : 0;
        bank = dut.u_sched.iss_row_bank_s2;
        protect_checked++;
        if (protect_q[dir][0][bank] && protect_q[dir][1][bank] && protect_q[dir][2][bank] &&
            protect_cols[0][bank] + protect_cols[1][bank] < 4)
          pdc_report::error("tb", "queue PREpb closed a row with a promoted hit of its direction",
                            $sformatf("cycle %0d bank %0d %s, %0d column commands since the ACT",
                                      dfi.cycle, bank, dir ? "writes" : "reads",
                                      protect_cols[0][bank] + protect_cols[1][bank]));
      end

      // column commands of each direction since the bank's last ACT
      if (dut.u_sched.sch_act_valid) begin
        protect_cols[0][dut.u_sched.sch_act_bank] = 0;
        protect_cols[1][dut.u_sched.sch_act_bank] = 0;
      end
      if (dut.u_sched.iss_col_go_s2 && dut.u_sched.iss_col_traffic_s2) begin
        dir = (dut.u_sched.gnt_col_kind_s2 == PDC_SCH_COL_WR) ? 1 : 0;
        protect_cols[dir][dut.u_sched.iss_col_bank_s2]++;
      end

      for (int d = 0; d < 2; d++) begin
        protect_q[d][2] = protect_q[d][1];
        protect_q[d][1] = protect_q[d][0];
        protect_q[d][0] = protect_now[d];
      end
    end
  end

  // Whole-line writes that fill a write batch, one whole-line target write to bank 3, and a
  // display-critical read that arrives a little later in each round, so that in some round the
  // batch is asked to end just after the target's first WR. A read of the target's second
  // granule follows the critical read. Every other target leaves bytes of that granule
  // unwritten, so the read cannot be forwarded and must wait for the second WR. Odd seeds
  // shift the critical reads by a cycle.
  ch_access second_targets[$];
  ch_access second_reads[$];
  ch_access second_critical[$];

  task automatic second_col_traffic(int rounds);
    for (int round = 0; round < rounds; round++) begin
      int row = 18'h600 + round;
      int delay = 12 + 2 * (round % 45) + seed % 2;
      for (int i = 0; i < 24; i++)
        void'(env.make(1, 1, 8 + i % 8, row, i / 8, 2'b11, env.random_line(), '1, i == 0));
      second_targets.push_back(env.make(3, 1, 3, row, 5, 2'b11, env.random_line(),
                                        (round % 2 == 1) ? 64'hFFF0_FFFF_FFFF_FFFF : '1, 0,
                                        8 + round % 5));
      second_critical.push_back(env.make(2, 0, 1, row, 7, 2'b11, '0, '1, 0, delay));
      second_reads.push_back(env.make(0, 0, 3, row, 5, 2'b10, '0, '1, 0, delay + 1));
    end
  endtask

  // The read of the second granule comes after that granule's WR, and the critical read must
  // have met the target between its two WRs in some round.
  function automatic void check_second_col();
    int between = 0, device = 0;
    foreach (second_targets[i]) begin
      ch_access target = second_targets[i];
      ch_access read = second_reads[i];
      ch_access critical = second_critical[i];
      longint first_wr = target.col_cycle[0];
      if (critical.admit >= 0 && first_wr >= 0 && critical.admit >= first_wr - 4 &&
          critical.admit <= first_wr + 1)
        between++;
      if (read.device[1] && read.admit > target.admit) begin
        device++;
        pdc_report::check(read.col_cycle[1] > target.col_cycle[1], "tb",
                          "read of the second granule before that granule's WR",
                          $sformatf("%s RD at cycle %0d, WR of %s at cycle %0d", read.sprint(),
                                    read.col_cycle[1], target.sprint(), target.col_cycle[1]));
      end
    end
    $display("rounds %0d, critical read admitted at the target's first WR %0d, second-granule reads from the device %0d",
             second_targets.size(), between, device);
    pdc_report::check(between > 0, "tb", "no round put the critical read at the target's first WR",
                      "");
  endfunction

  // Whole-line writes to one bank, a new row each, keep the write queue full. Reads on port 0
  // copy lines that are still queued, so they are forwarded, and port 0 takes no forwarded
  // data for a while, so the forwards wait while their writes issue and the queue reuses the
  // freed indices.
  localparam int FREE_WRITES = 300;

  task automatic free_index_traffic(int writes);
    for (int i = 0; i < writes; i++)
      void'(env.make(1 + i % 3, 1, 6, 18'h700 + i, i % 32, 2'b11, env.random_line(), '1));
  endtask

  int free_open_at_stall;

  task automatic free_index_reads();
    while (!env.complete()) begin
      ch_access queued[$];
      repeat (7 + seed % 3) @(negedge clk);
      if (dfi.cycle >= env.fwd_stall_from && dfi.cycle < env.fwd_stall_until &&
          env.wr_open > free_open_at_stall)
        free_open_at_stall = env.wr_open;
      foreach (env.wr_line[k])
        foreach (env.wr_line[k][i])
          if (env.wr_line[k][i].admit >= 0 && env.wr_line[k][i].done == 0)
            queued.push_back(env.wr_line[k][i]);
      if (queued.size() != 0 && env.rd_q[0].size() < 2) begin
        ch_access w = queued[$urandom_range(queued.size() - 1)];
        void'(env.make(0, 0, w.bank, w.row, w.line, w.gmask));
      end
    end
  endtask

  // Two writes to one line and a read of both granules, in variants of masks and strobes,
  // with the read presented at a sweep of distances behind the writes.
  typedef struct {
    bit [1:0] first_mask;
    logic [63:0] first_strb;
    bit [1:0] second_mask;
    logic [63:0] second_strb;
    bit [1:0] read_mask;
  } two_writes_t;

  task automatic two_writes_directed();
    int b = 9, r = 18'h66;
    two_writes_t variants[6] = '{
      '{2'b01, '1, 2'b10, 64'h0FF0_FFFF_FFFF_FFFF, 2'b11},
      '{2'b11, '1, 2'b10, 64'hFFFF_00FF_FFFF_FFFF, 2'b11},
      '{2'b01, 64'hFFFF_FFFF_F0F0_FFFF, 2'b10, '1, 2'b11},
      '{2'b01, '1, 2'b10, '1, 2'b11},
      '{2'b11, '1, 2'b01, '1, 2'b10},
      '{2'b10, 64'h00FF_FFFF_FFFF_FFFF, 2'b01, '1, 2'b01}
    };
    for (int gap = 0; gap < 24; gap++) begin
      foreach (variants[v]) begin
        two_writes_t t = variants[v];
        int line = 4 + v;
        void'(env.make(0, 1, b, r, line, t.first_mask, env.random_line(), t.first_strb, v == 0));
        void'(env.make(gap % 2, 1, b, r, line, t.second_mask, env.random_line(), t.second_strb,
                       0, 1));
        void'(env.make(2 + v % 2, 0, b, r, line, t.read_mask, '0, '1, 0, 2 + gap));
      end
    end
  endtask

  // Write batches that often find no write ready: whole-line writes to banks 0 to 3 with a new
  // row each, reads to the other banks, display-critical reads on port 2, and partial writes
  // with a read of the same line after each, which flags the write for flush. Half of the
  // partial writes go to the busy banks, where the flag stands for hundreds of cycles.
  ch_access early_critical[$];
  ch_access early_flush_writes[$];
  ch_access early_flush_reads[$];
  ch_access early_writes[$];

  task automatic early_end_traffic(int reads);
    int row = 18'h2000;
    for (int i = 0; i < reads; i++) begin
      void'(env.make(i % 2, 0, 4 + $urandom_range(11), row++, $urandom_range(31), 2'b11));
      if (i % 9 == 0)
        early_writes.push_back(env.make(3, 1, $urandom_range(3), row++, $urandom_range(31), 2'b11,
                                        env.random_line(), '1, 0, 2 * i));
      if (i % 40 == 17)
        early_critical.push_back(env.make(2, 0, 4 + $urandom_range(11), row++, $urandom_range(31),
                                          2'b11, '0, '1, 0, 2 * i));
      if (i % 150 == 29)
        early_flush_writes.push_back(env.make(3, 1, (i % 300 == 29) ? $urandom_range(3) :
                                              4 + $urandom_range(11), row++, $urandom_range(31),
                                              2'b01, env.random_line(), 64'h0000_0000_00FF_FF00,
                                              0, 2 * i));
    end
  endtask

  // the read of each partial write, presented once the write is admitted
  task automatic early_flush_follow();
    foreach (early_flush_writes[i]) begin
      ch_access write = early_flush_writes[i];
      while (write.admit < 0) @(negedge clk);
      early_flush_reads.push_back(env.make(3, 0, write.bank, write.row, write.line, 2'b11));
    end
  endtask

  // Write batches from the column commands in the device log
  longint early_col[$];
  bit early_col_write[$];
  int early_first[$];
  int early_last[$];

  function automatic void find_batches();
    foreach (dev.cmd_log[i]) begin
      int op = dev.cmd_log[i].op;
      if (op == PDC_OP_RD || op == PDC_OP_WR || op == PDC_OP_MWR) begin
        early_col.push_back(dev.cmd_log[i].clock >> 1);
        early_col_write.push_back(op != PDC_OP_RD);
      end
    end
    for (int first = 0; first < early_col.size(); first++) begin
      int last = first;
      if (!early_col_write[first] || (first > 0 && early_col_write[first-1])) continue;
      while (last + 1 < early_col.size() && early_col_write[last+1]) last++;
      early_first.push_back(first);
      early_last.push_back(last);
    end
  endfunction

  // Rows of each bank from the device log, in clocks. A row takes hits from its ACT2 until its
  // PREPB or the column that carries its auto-precharge. A closed bank is ready for an ACT from
  // the clock that tRC, tRPpb after its precharge, and refresh allow.
  typedef struct {
    longint from;
    longint to;
    bit open;
    int row;
    longint ready;
    longint refresh;
  } early_span_t;

  early_span_t early_spans[16][$];
  early_span_t early_now[16];
  longint early_act2[16];

  function automatic void span_change(int bank, longint clock, bit open, int row, longint ready);
    early_span_t span = early_now[bank];
    span.to = clock;
    early_spans[bank].push_back(span);
    early_now[bank] = '{clock, FOREVER_CLOCK, open, row, ready, FOREVER_CLOCK};
  endfunction

  function automatic longint closed_ready(int bank, longint ready);
    return (early_act2[bank] + tm.trc > ready) ? early_act2[bank] + tm.trc : ready;
  endfunction

  function automatic void bank_refreshed(int bank, longint clock, int spacing);
    if (early_now[bank].open) return;
    if (early_now[bank].ready < clock + spacing) early_now[bank].ready = clock + spacing;
    if (early_now[bank].refresh == FOREVER_CLOCK) early_now[bank].refresh = clock;
  endfunction

  function automatic void find_spans();
    foreach (early_now[b]) begin
      early_now[b] = '{0, FOREVER_CLOCK, 0, 0, 0, FOREVER_CLOCK};
      early_act2[b] = -FOREVER_CLOCK;
    end
    foreach (dev.cmd_log[i]) begin
      dev_cmd_t cmd = dev.cmd_log[i];
      int b = cmd.bank;
      case (cmd.op)
        PDC_OP_ACT1: span_change(b, cmd.clock, 0, 0, FOREVER_CLOCK);
        PDC_OP_ACT2: begin
          span_change(b, cmd.clock, 1, cmd.row, FOREVER_CLOCK);
          early_act2[b] = cmd.clock;
        end
        PDC_OP_PREPB:
          if (early_now[b].open) span_change(b, cmd.clock, 0, 0,
                                             closed_ready(b, cmd.clock + tm.trppb));
        PDC_OP_RD, PDC_OP_WR, PDC_OP_MWR:
          if (cmd.ap && early_now[b].open)
            span_change(b, cmd.clock, 0, 0,
                        closed_ready(b, cmd.clock + tm.trppb +
                                        (cmd.op == PDC_OP_RD ? tm.trtp : tm.twrpre)));
        PDC_OP_REFPB: begin
          bank_refreshed(b, cmd.clock, tm.trfcpb);
          if (cmd.ap) bank_refreshed(b ^ 8, cmd.clock, tm.trfcpb);
        end
        PDC_OP_REFAB: for (int a = 0; a < 16; a++) bank_refreshed(a, cmd.clock, tm.trfcab);
        PDC_OP_PREAB:
          for (int a = 0; a < 16; a++) begin
            if (early_now[a].open) span_change(a, cmd.clock, 0, 0,
                                               closed_ready(a, cmd.clock + tm.trpab));
            else if (early_now[a].ready < cmd.clock + tm.trpab)
              early_now[a].ready = cmd.clock + tm.trpab;
          end
        default: ;
      endcase
    end
    foreach (early_now[b]) early_spans[b].push_back(early_now[b]);
  endfunction

  // index of the span of a bank that holds a clock
  function automatic int span_at(int bank, longint clock);
    int lo = 0, hi = early_spans[bank].size();
    while (lo < hi) begin
      int mid = (lo + hi) / 2;
      if (early_spans[bank][mid].from <= clock) lo = mid + 1;
      else hi = mid;
    end
    return lo - 1;
  endfunction

  // A queued write can go in a cycle when its row has been open, or its bank closed and ready
  // for an ACT, since the cycle before. A bank that is refreshed later in the same closed span
  // may have been the target of an urgent refresh, which blocks its ACTs, so it does not count.
  function automatic bit write_can_go(ch_access write, longint cycle);
    longint from = 2 * cycle - 2, to = 2 * cycle + 1;
    int i = span_at(write.bank, from);
    early_span_t span;
    if (i < 0) return 0;
    span = early_spans[write.bank][i];
    if (span.to <= to) return 0;
    if (span.open) return span.row == write.row;
    return span.ready <= from && (span.refresh == FOREVER_CLOCK || span.refresh < from);
  endfunction

  // first column cycle of an access, or -1
  function automatic longint first_cycle(ch_access a);
    longint first = -1;
    for (int g = 0; g < 2; g++)
      if (a.gmask[g] && a.col_cycle[g] >= 0 && (first < 0 || a.col_cycle[g] < first))
        first = a.col_cycle[g];
    return first;
  endfunction

  // Cycles in which the mode unit flags a claim cut, and cycles in which a batch end waits for
  // the batch's own claimed rows. A write batch whose writes all miss rows opened for promoted
  // or critical reads ends at a cut short of its minimum, and a read batch holding such a row
  // sends reads while a flush waits. Both rules are checked by the scheduler's bound
  // assertions, so here they only explain the batch.
  bit claim_cut_at [longint];
  bit claim_hold_at [longint];

  always @(negedge clk) begin
    if (dut.u_sched.u_mode.mode_claim_cut_s2) claim_cut_at[dfi.cycle] = 1'b1;
    if (dut.u_sched.u_mode.mode_closing_s2) claim_hold_at[dfi.cycle] = 1'b1;
  end

  // A critical read waits from the cycle its age reaches CRIT_AGE (the channel is active, so
  // the wake latency is 0) until its last RD. We give it a cycle either side.
  function automatic bit critical_waits(longint cycle);
    foreach (early_critical[i]) begin
      ch_access read = early_critical[i];
      longint from = read.present + cfg.disp_crit_age;
      longint sent = read.last_cycle();
      if (read.admit + 1 > from) from = read.admit + 1;
      if (read.admit >= 0 && from - 1 <= cycle && (sent < 0 || sent >= cycle - 1)) return 1;
    end
    return 0;
  endfunction

  // an admitted entry that has reached CAP - LEAD and not sent its last column
  function automatic bit promoted_waits(longint cycle);
    foreach (env.admitted[i]) begin
      ch_access a = env.admitted[i];
      longint last = a.last_cycle();
      if (a.forwarded != 0 || a.admit < 0 || a.admit > cycle) continue;
      if ((last < 0 || last >= cycle) && cycle - a.present >= cfg.age_cap - cfg.age_lead - 2)
        return 1;
    end
    return 0;
  endfunction

  // A partial write is flagged for flush from the lookup of the read behind it until its WR.
  // With strict set we count only the cycles in which the flag is certain to stand, three
  // after the read's admission to three before the WR, otherwise we count a cycle either side.
  int flush_index;

  function automatic bit flush_waits(longint cycle, bit strict);
    foreach (early_flush_reads[i]) begin
      ch_access write = early_flush_writes[i];
      longint from = early_flush_reads[i].admit + (strict ? 4 : 1);
      longint to = (write.col_cycle[0] < 0) ? FOREVER_CLOCK : write.col_cycle[0] - (strict ? 4 : -1);
      if (early_flush_reads[i].admit >= 0 && from <= cycle && cycle <= to) begin
        flush_index = i;
        return 1;
      end
    end
    return 0;
  endfunction

  // Batch ends from the column stream. A write batch may end at WR_LO, for a critical or
  // promoted read once the minimum batch is done, or early, so each end that neither WR_LO nor
  // a critical or promoted read can explain is an early end. The decision falls between two
  // cycles before the batch's last WR and two cycles before the first RD after it, and the
  // early-end rule must hold in one cycle of that window: no write can be hit or activated, no
  // write is flagged for flush, and at least EARLY_READS reads are queued. A critical read in
  // a write batch ends it once the minimum batch is done, so the batch sends at most the rest
  // of WR_BATCH after the read waits. After an early end WR_HI starts no write batch before
  // REARM_READS reads have been sent. We allow six columns for the pipeline and the second
  // column of an entry under way, three for the reads of the previous batch that count towards
  // the minimum, and one read entry in the rearm count.
  function automatic void check_early_end();
    localparam int SLACK = 6;
    localparam int PIPELINE_READS = 3;
    localparam int FLUSH_LATENCY = 6;
    longint admits[$];
    longint ends[$];
    longint read_admits[$];
    longint read_ends[$];
    longint read_granules[$];
    longint rd_cols[$];
    ch_access writes[$];
    int critical_checked = 0, early = 0, early_min = 999, early_max = 0, flushed = 0;
    int rearm_checked = 0, by_low = 0, by_read = 0, by_claim = 0, refused = 0, flush_reads = 0;
    int batch_cycles = 0, ready_cycles = 0;
    find_batches();
    find_spans();
    foreach (env.admitted[i]) begin
      ch_access a = env.admitted[i];
      if (a.is_write) begin
        writes.push_back(a);
        admits.push_back(a.admit);
        if (a.last_cycle() >= 0) ends.push_back(a.last_cycle());
      end else if (a.forwarded == 0) begin
        read_admits.push_back(a.admit);
        if (a.last_cycle() >= 0) read_ends.push_back(a.last_cycle());
        for (int g = 0; g < a.grans(); g++) read_granules.push_back(a.admit);
      end
    end
    admits.sort();
    ends.sort();
    read_admits.sort();
    read_ends.sort();
    read_granules.sort();
    foreach (early_col[i]) if (!early_col_write[i]) rd_cols.push_back(early_col[i]);

    // critical reads
    foreach (early_critical[i]) begin
      ch_access read = early_critical[i];
      longint from;
      if (read.admit < 0) continue;
      from = read.admit + 2;
      if (read.present + cfg.disp_crit_age > from) from = read.present + cfg.disp_crit_age;
      if (read.col_cycle[0] >= 0 && read.col_cycle[0] <= from) continue;
      foreach (early_first[j]) begin
        int earlier = 0, later = 0;
        if (early_col[early_first[j]] >= from || early_col[early_last[j]] < from) continue;
        for (int c = early_first[j]; c <= early_last[j]; c++)
          if (early_col[c] < from) earlier++;
          else later++;
        critical_checked++;
        if (later > ((cfg.wr_batch > earlier) ? cfg.wr_batch - earlier : 0) + SLACK)
          pdc_report::error("tb", "write batch went on past the minimum batch with a critical read waiting",
                            $sformatf("%s waits from cycle %0d, batch of cycles %0d..%0d sent %0d WR before and %0d after, WR_BATCH %0d",
                                      read.sprint(), from, early_col[early_first[j]],
                                      early_col[early_last[j]], earlier, later, cfg.wr_batch));
      end
    end

    foreach (early_first[j]) begin
      longint end_cycle = early_col[early_last[j]];
      longint first_read, rule_at = -1;
      int sent = early_last[j] - early_first[j] + 1;
      int left = ch_env::lower_bound(admits, end_cycle + 1) - ch_env::lower_bound(ends, end_cycle + 1);
      int flagged = 0, few_reads = 0, can_go = 0, reads_min = 999;
      bit explained = 0;
      ch_access ready_write;
      if (early_last[j] + 1 >= early_col.size() || end_cycle > dfi.cycle - 200) continue;
      first_read = early_col[early_last[j] + 1];

      // ends that WR_LO or a critical or promoted read explain
      for (longint c = end_cycle - 2; c <= first_read - 2 && !explained; c++) begin
        int count = ch_env::lower_bound(admits, c + 1) - ch_env::lower_bound(ends, c + 4);
        if (count <= cfg.wr_lo) begin
          by_low++;
          explained = 1;
        end else if (claim_cut_at.exists(c)) begin
          by_claim++;
          explained = 1;
        end else if (critical_waits(c) || promoted_waits(c)) begin
          by_read++;
          explained = 1;
          if (sent + PIPELINE_READS < cfg.wr_batch)
            pdc_report::error("tb", "write batch ended for a critical or promoted read before WR_BATCH column commands",
                              $sformatf("batch of cycles %0d..%0d sent %0d WR, read waiting at cycle %0d, WR_BATCH %0d",
                                        early_col[early_first[j]], end_cycle, sent, c,
                                        cfg.wr_batch));
        end
      end
      if (explained) continue;

      early++;
      if (sent < early_min) early_min = sent;
      if (sent > early_max) early_max = sent;
      if (sent + PIPELINE_READS < cfg.wr_batch)
        pdc_report::error("tb", "write batch ended early before WR_BATCH column commands",
                          $sformatf("batch of cycles %0d..%0d sent %0d WR and left %0d writes, WR_BATCH %0d WR_LO %0d",
                                    early_col[early_first[j]], end_cycle, sent, left,
                                    cfg.wr_batch, cfg.wr_lo));

      // the early-end rule in one cycle of the window
      for (longint c = end_cycle - 2; c <= first_read - 2 && rule_at < 0; c++) begin
        int reads = ch_env::lower_bound(read_admits, c + 1) - ch_env::lower_bound(read_ends, c);
        bit flush = flush_waits(c, 1);
        bit ready = 0;
        foreach (writes[w]) begin
          longint sent_at = first_cycle(writes[w]);
          if (writes[w].admit < 0 || writes[w].admit + 3 > c || (sent_at >= 0 && sent_at <= c))
            continue;
          if (write_can_go(writes[w], c)) begin
            ready = 1;
            ready_write = writes[w];
            break;
          end
        end
        if (reads < reads_min) reads_min = reads;
        flagged += flush;
        few_reads += reads < cfg.early_reads;
        can_go += ready;
        if (cfg.early_reads != 0 && !flush && reads >= cfg.early_reads && !ready) rule_at = c;
      end
      if (rule_at < 0) begin
        string why = "";
        refused++;
        if (cfg.early_reads == 0) why = " (the early end is off)";
        if (flagged != 0)
          why = {why, $sformatf(", a write flagged for flush in %0d cycles (%s admitted at cycle %0d waits for the WR of %s at cycle %0d)",
                                flagged, early_flush_reads[flush_index].sprint(),
                                early_flush_reads[flush_index].admit,
                                early_flush_writes[flush_index].sprint(),
                                early_flush_writes[flush_index].col_cycle[0])};
        if (few_reads != 0)
          why = {why, $sformatf(", fewer than EARLY_READS %0d reads queued in %0d cycles (fewest %0d)",
                                cfg.early_reads, few_reads, reads_min)};
        if (can_go != 0)
          why = {why, $sformatf(", a write could be hit or activated in %0d cycles (last %s)",
                                can_go, ready_write.sprint())};
        pdc_report::error("tb", "write batch ended early against the early-end rule",
                          $sformatf("batch of cycles %0d..%0d sent %0d WR and left %0d writes (WR_LO %0d), next RD at cycle %0d, decision cycles %0d..%0d%s",
                                    early_col[early_first[j]], end_cycle, sent, left, cfg.wr_lo,
                                    first_read, end_cycle - 2, first_read - 2, why));
      end

      if (j + 1 < early_first.size()) begin
        longint next = early_col[early_first[j+1]];
        int reads_sent = (ch_env::lower_bound(rd_cols, next) -
                          ch_env::lower_bound(rd_cols, end_cycle + 1)) / 2;
        bit skip = 0;
        for (longint c = next - 20; c < next; c++)
          if (ch_env::lower_bound(read_granules, c) <= ch_env::lower_bound(rd_cols, c) ||
              flush_waits(c, 0) || promoted_waits(c))
            skip = 1;
        if (skip) continue;
        rearm_checked++;
        if (reads_sent + 1 < cfg.rearm_reads)
          pdc_report::error("tb", "write batch started within REARM_READS reads of an early end",
                            $sformatf("early end at cycle %0d, next write batch at cycle %0d after %0d reads, REARM_READS %0d",
                                      end_cycle, next, reads_sent, cfg.rearm_reads));
      end
    end

    // A flush starts a write batch unless a critical or promoted read waits, so reads stop a
    // few cycles after the flag is raised.
    foreach (rd_cols[i]) begin
      bit held = 1;
      for (longint c = rd_cols[i] - FLUSH_LATENCY; c < rd_cols[i] && held; c++)
        if (!flush_waits(c, 1) || critical_waits(c) || promoted_waits(c) || claim_hold_at.exists(c))
          held = 0;
      if (!held) continue;
      flush_reads++;
      if (flush_reads <= 10)
        pdc_report::error("tb", "read sent while a write flagged for flush waited",
                          $sformatf("RD at cycle %0d, %s admitted at cycle %0d waits for the WR of %s at cycle %0d, no critical or promoted read waited from cycle %0d",
                                    rd_cols[i], early_flush_reads[flush_index].sprint(),
                                    early_flush_reads[flush_index].admit,
                                    early_flush_writes[flush_index].sprint(),
                                    early_flush_writes[flush_index].col_cycle[0],
                                    rd_cols[i] - FLUSH_LATENCY));
    end

    // reads behind a partial write see it and follow its WR
    foreach (early_flush_reads[i]) begin
      ch_access read = early_flush_reads[i];
      ch_access write = early_flush_writes[i];
      if (!read.device[0] || read.admit <= write.admit || write.col_cycle[0] < 0) continue;
      flushed++;
      pdc_report::check(read.col_cycle[0] > write.col_cycle[0], "tb",
                        "read of a partly written granule before its WR",
                        $sformatf("%s RD at cycle %0d, WR at cycle %0d", read.sprint(),
                                  read.col_cycle[0], write.col_cycle[0]));
    end
    // The writes that a batch sends could go, so the test of the rule sees them.
    foreach (early_first[j])
      for (longint c = early_col[early_first[j]]; c < early_col[early_last[j]]; c++) begin
        batch_cycles++;
        foreach (writes[w]) begin
          longint sent_at = first_cycle(writes[w]);
          if (writes[w].admit < 0 || writes[w].admit + 3 > c || (sent_at >= 0 && sent_at <= c))
            continue;
          if (write_can_go(writes[w], c)) begin
            ready_cycles++;
            break;
          end
        end
      end

    $display("write batches %0d, critical reads in a write batch %0d, ends at WR_LO %0d, by a claim cut %0d, for a critical or promoted read %0d, early ends %0d (%0d..%0d WR), against the rule %0d, rearm checked %0d, reads behind partial writes from the device %0d",
             early_first.size(), critical_checked, by_low, by_claim, by_read, early, early_min, early_max,
             refused, rearm_checked, flushed);
    $display("cycles inside write batches with a write that can go %0d of %0d, reads sent against a flush %0d",
             ready_cycles, batch_cycles, flush_reads);
    pdc_report::check(4 * ready_cycles > batch_cycles, "tb",
                      "writes that can go not seen inside write batches",
                      $sformatf("%0d of %0d cycles", ready_cycles, batch_cycles));
    pdc_report::check(critical_checked > 0, "tb", "no critical read met a write batch", "");
    pdc_report::check(early > 0, "tb", "no write batch ended early", "");
    pdc_report::check(rearm_checked > 0, "tb", "no write batch after an early end checked", "");
    pdc_report::check(flushed > 0, "tb", "no read waited behind a partial write", "");
  endfunction

  // Whole-line reads streaming on one row of one bank from all ports
  localparam int STREAM_BANK = 5;

  task automatic stream_traffic(int count);
    for (int i = 0; i < count; i++)
      void'(env.make(i % 4, 0, STREAM_BANK, 18'h77, (i + seed) % 32, 2'b11));
  endtask

  // Linear whole-line traffic over all sixteen banks, one row in each, so no row ever closes
  // for a conflict and every close comes from refresh
  task automatic linear_all_banks(int count);
    for (int i = 7 * seed; i < count + 7 * seed; i++) begin
      int bank = ((i % 4) << 2) | ((i / 4) % 4);
      bit write = i % 4 == 3;
      void'(env.make(write ? 3 : i % 3, write, bank, 18'h90 + bank, (i / 16) % 32, 2'b11,
                     env.random_line(), '1));
    end
  endtask

  // Per-bank refresh rounds from the device log. A REFPB may go to any bank that the round
  // has not refreshed, and a round ends when every bank has had one (a REFAB leaves the round
  // as it is). With stream_bank set, a round that lies inside the stream must refresh that
  // bank last.
  function automatic void check_refresh_rounds(int stream_bank, longint stream_from,
                                               longint stream_to);
    bit [15:0] done = '0;
    int position = 0, stream_at = -1, rounds = 0, stream_rounds = 0, twice = 0;
    longint round_start = -1;
    foreach (dev.cmd_log[i]) begin
      dev_cmd_t cmd = dev.cmd_log[i];
      if (cmd.op != PDC_OP_REFPB) continue;
      begin
        bit [15:0] mask = 16'(1) << cmd.bank;
        if (cmd.ap) mask |= 16'(1) << (cmd.bank ^ 8);
        if (position == 0) round_start = cmd.clock >> 1;
        if ((done & mask) != 0) begin
          twice++;
          pdc_report::error("tb", "bank refreshed twice in one round",
                            $sformatf("REFPB bank %0d at cycle %0d, round so far %h", cmd.bank,
                                      cmd.clock >> 1, done));
        end
        done |= mask;
        position++;
        if ((mask >> stream_bank) & 1) stream_at = position;
        if (done == '1) begin
          rounds++;
          if (stream_bank >= 0 && round_start > stream_from && (cmd.clock >> 1) < stream_to) begin
            stream_rounds++;
            if (stream_at != position)
              pdc_report::error("tb", "streamed bank not refreshed last in its round",
                                $sformatf("round of cycles %0d..%0d refreshed bank %0d at %0d of %0d",
                                          round_start, cmd.clock >> 1, stream_bank, stream_at,
                                          position));
          end
          done = '0;
          position = 0;
          stream_at = -1;
        end
      end
    end
    $display("refresh rounds %0d, inside the stream %0d, banks refreshed twice in a round %0d",
             rounds, stream_rounds, twice);
    pdc_report::check(rounds >= 3, "tb", "too few refresh rounds", $sformatf("%0d", rounds));
    if (stream_bank >= 0)
      pdc_report::check(stream_rounds >= 2, "tb", "too few refresh rounds inside the stream",
                        $sformatf("%0d", stream_rounds));
  endfunction

  // With every bank open and no conflicts, each PREPB comes from an urgent refresh. Between
  // two REFPBs only the target of the second is closed, and no ACT reopens it before its REFPB.
  function automatic void check_urgent_open();
    bit [15:0] closed = '0;
    int urgent = 0;
    foreach (dev.cmd_log[i]) begin
      dev_cmd_t cmd = dev.cmd_log[i];
      case (cmd.op)
        PDC_OP_PREPB: closed[cmd.bank] = 1'b1;
        PDC_OP_ACT1:
          if (closed[cmd.bank])
            pdc_report::error("tb", "ACT to the urgent refresh target before its REFPB",
                              $sformatf("bank %0d at cycle %0d", cmd.bank, cmd.clock >> 1));
        PDC_OP_REFPB: begin
          bit [15:0] target = 16'(1) << cmd.bank;
          if (cmd.ap) target |= 16'(1) << (cmd.bank ^ 8);
          if (closed != 0) urgent++;
          if ((closed & ~target) != 0)
            pdc_report::error("tb", "urgent refresh closed banks other than its target",
                              $sformatf("REFPB bank %0d at cycle %0d, banks closed since the last REFPB %h",
                                        cmd.bank, cmd.clock >> 1, closed));
          closed = '0;
        end
        PDC_OP_PREAB, PDC_OP_REFAB: closed = '0;
        default: ;
      endcase
    end
    $display("REFPB after a close of its bank %0d, REFPB %0d, PREPB %0d", urgent,
             dev.op_count[PDC_OP_REFPB], dev.op_count[PDC_OP_PREPB]);
    pdc_report::check(urgent >= 10, "tb", "too few urgent refreshes of open banks",
                      $sformatf("%0d", urgent));
  endfunction

  longint stream_from;
  longint stream_to;

  // LEAD of the rule for full queues, the longest switch and a display share of a quarter,
  // rounded up to a hundred cycles
  function automatic int rule_lead();
    int lead = 1200 + tm.refresh_cost() + tm.wck_start() + (80 * tm.age_cost() * 4 + 2) / 3;
    return (lead + 99) / 100 * 100;
  endfunction

  initial begin
    real util;
    longint window_start;
    if (!$value$plusargs("test=%s", test)) test = "ch_smoke";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("scale=%d", scale)) scale = 100;
    void'($urandom(seed));
    $display("test %s seed %0d", test, seed);

    // configuration per test
    set_point = 0;
    if (test == "ch_random_sp1") set_point = 1;
    if (test == "ch_random_sp2" || test == "ch_agecap_start" || test == "ch_agecap_lead" ||
        test == "ch_agecap_reopen" || test == "ch_prepb_protect" ||
        test.substr(0, 14) == "ch_refresh_room")
      set_point = 2;
    tm = pdc_timing::set_point(set_point);
    cfg = new();
    case (test)
      "ch_phase": begin
        tm.rlph = 19;
        tm.wlph = 11;
        tm.trcd = 17;
        tm.trrd = 5;
        tm.tccdl = 5;
        tm.tccds = 3;
        tm.trtw = 15;
        tm.twtrs = 19;
        tm.twtrl = 25;
        tm.trtp = 9;
        tm.tras = 41;
        tm.trc = 59;
      end
      "ch_openpage": cfg.page_policy = 0;
      "ch_act_cadence": cfg.page_policy = 1;
      "ch_turn_ahead", "ch_turn_autopre", "ch_turn_batch_end": begin
        // the batch ends are checked against the watermarks
        if (test == "ch_turn_batch_end") cfg.early_reads = 0;
        cfg.page_policy = 2;
        cfg.adapt_min = 0;
        cfg.adapt_max = 64;
        cfg.adapt_step = 4;
        cfg.wr_hi = 28;
        cfg.wr_lo = 8;
        cfg.age_cap = 30000;
        cfg.age_lead = 22000;
      end
      "ch_mwr_rate": cfg.page_policy = 0;
      "ch_wr_watermark": begin
        // These batches are checked against the watermarks, so the early end is off.
        cfg.early_reads = 0;
        cfg.page_policy = 0;
        cfg.wr_hi = 28;
        cfg.wr_lo = 8;
        // A promoted write may start a batch below WR_HI. Promotion is moved past the run so
        // that every batch start is decided by the watermarks.
        cfg.age_cap = 30000;
        cfg.age_lead = 22000;
      end
      "ch_power": begin
        cfg.pd_idle = 40;
        cfg.sr_idle = 500;
        cfg.clk_stop_en = 1;
      end
      "ch_agecap_start": begin
        // the proof's batches and watermarks, and a cap from the rule with Q = 21 granules
        cfg.page_policy = 0;
        cfg.wr_hi = 3;
        cfg.wr_lo = 1;
        cfg.rd_batch = 1;
        cfg.wr_batch = 1;
        cfg.age_lead = tm.refresh_cost() + tm.wck_start() + START_REQUESTS * tm.age_cost();
        cfg.age_cap = cfg.age_lead + 5;
      end
      "ch_agecap_lead", "ch_agecap_reopen", "ch_prepb_protect": begin
        cfg.page_policy = 0;
        cfg.wr_hi = 3;
        cfg.wr_lo = 1;
        cfg.rd_batch = 1;
        cfg.wr_batch = 1;
        cfg.age_lead = tm.refresh_cost() + tm.wck_start() + LEAD_REQUESTS * tm.age_cost();
        cfg.age_cap = cfg.age_lead + 5;
      end
      "ch_agecap": begin
        cfg.page_policy = 0;
        cfg.age_lead = tm.refresh_cost() + tm.wck_start() + 50 * tm.age_cost();
        cfg.age_cap = cfg.age_lead + 600;
      end
      "ch_line_second_col": begin
        cfg.wr_hi = 20;
        cfg.wr_lo = 4;
        cfg.wr_batch = 4;
        cfg.rd_batch = 4;
        cfg.disp_ports = 4'b0100;
        cfg.disp_crit_age = 1;
      end
      "ch_line_free_index": begin
        cfg.wr_hi = 30;
        cfg.wr_lo = 16;
      end
      "ch_line_agecap": begin
        cfg.page_policy = 0;
        cfg.age_lead = tm.refresh_cost() + tm.wck_start() + 50 * tm.age_cost();
        cfg.age_cap = cfg.age_lead + 600;
      end
      "ch_wr_early_end": begin
        cfg.page_policy = 1;
        cfg.wr_hi = 30;
        cfg.wr_lo = 16;
        cfg.wr_batch = 8;
        cfg.rd_batch = 8;
        cfg.disp_ports = 4'b0100;
        cfg.disp_crit_age = 100;
        // no promoted entries, so that batches end only by the rules under test
        cfg.age_cap = 30000;
        cfg.age_lead = 22000;
      end
      "ch_ref_order_stream", "ch_ref_urgent_open": begin
        cfg.page_policy = 0;
        cfg.age_cap = 30000;
        cfg.age_lead = 22000;
      end
      "ch_refresh_room", "ch_refresh_room_sr": begin
        // four times the rate at code 0, a tick every 12.25 nCK against a REFpb every 18 nCK
        cfg.ref_pair = 1;
        cfg.ref_postpone = 44;
        cfg.ref_pullin = 16;
        cfg.ref_ab_thresh = 43;
        cfg.ref_urgent = 36;
        cfg.ref_seq_debt = 14;
        cfg.ref_rate = 32'h0000_0002;
      end
      "ch_refresh_pair": begin
        cfg.ref_pair = 1;
        tm.trefipb = 2 * tm.trefipb;
        cfg.ref_postpone = 48;
        cfg.ref_urgent = 44;
        cfg.ref_ab_thresh = 255;
        cfg.ref_pullin = 4;
        cfg.age_cap = 30000;
        cfg.age_lead = 22000;
      end
      default: ;
    endcase

    // reset LEAD against the rule
    if (cfg.age_lead == PDC_RST_SCHED_AGE[PDC_SCHED_AGE_LEAD_MSB:PDC_SCHED_AGE_LEAD_LSB])
      pdc_report::check(rule_lead() <= cfg.age_lead, "tb", "reset LEAD below the rule",
                        $sformatf("rule %0d LEAD %0d", rule_lead(), cfg.age_lead));

    void'($value$plusargs("early_reads=%d", cfg.early_reads));
    void'($value$plusargs("rearm_reads=%d", cfg.rearm_reads));
    cfg_vec = cfg.to_vec();
    tim_vec = tm.to_tv();
    $display("%s", tm.sprint());

    dev = new("dev", dfi, seed);
    void'($value$plusargs("trace_from=%d", dev.trace_from));
    void'($value$plusargs("trace_to=%d", dev.trace_to));
    phy = new("phy", dfi, dev);
    begin
      pdc_timing sets[3];
      for (int i = 0; i < 3; i++) sets[i] = pdc_timing::set_point(i);
      sets[set_point] = tm;
      dev.configure(sets, cfg);
      dev.set_point(set_point);
    end
    env = new(prt, dfi, dev, phy, tm, cfg);
    env.drive_idle();
    prt.rst_n = 0;

    // reset, then initialized
    repeat (10) @(negedge clk);
    prt.rst_n = 1;
    phy.start();
    fork
      env.run();
    join_none
    repeat (5) @(negedge clk);
    dev.set_initialized();
    prt.ch_init_done = 1;

    // stimulus
    case (test)
      "ch_smoke": begin
        env.n_granules = 27;
        env.port_mask = 4'b0011;
        env.fwd_bp_pct = 0;
        env.add_random(scaled(27));
      end
      "ch_random", "ch_random_sp1", "ch_random_sp2": begin
        env.keep_admitted = 1;
        dev.log_cmds = 1;
        env.add_random(scaled(2000));
      end
      "ch_hazard": begin
        env.keep_admitted = 1;
        dev.log_cmds = 1;
        env.mode = ADDR_HAZARD;
        env.full_pct = 40;
        env.zero_pct = 5;
        hazard_directed();
        env.add_random(scaled(1400));
      end
      "ch_fwd_stall": begin
        // Port 0 takes no forwarded data for a long time while every port reads granules that
        // sit in the write queue.
        env.mode = ADDR_HAZARD;
        env.full_pct = 90;
        env.zero_pct = 0;
        env.fwd_bp_pct = 0;
        env.fwd_stall_port = 0;
        env.fwd_stall_from = 0;
        env.fwd_stall_until = dfi.cycle + 4000;
        env.add_random(scaled(2000));
      end
      "ch_openpage": begin
        env.rows_per_bank = 3;
        env.banks_used = 6;
        env.add_random(scaled(1700));
      end
      "ch_phase": begin
        env.add_random(scaled(1000));
      end
      "ch_agecap": begin
        env.gap_pct = 0;
        env.fwd_bp_pct = 0;
        agecap_traffic(0);
      end
      "ch_agecap_start": begin
        env.gap_pct = 0;
        env.fwd_bp_pct = 0;
        env.urg_max = 0;
        agecap_start_traffic();
      end
      "ch_agecap_lead": begin
        env.gap_pct = 0;
        env.fwd_bp_pct = 0;
        env.urg_max = 0;
        agecap_lead_traffic();
      end
      "ch_agecap_reopen": begin
        env.gap_pct = 0;
        env.fwd_bp_pct = 0;
        env.urg_max = 0;
        agecap_reopen_traffic();
      end
      "ch_prepb_protect": begin
        env.gap_pct = 0;
        env.fwd_bp_pct = 0;
        env.urg_max = 0;
        protect_on = 1;
        agecap_reopen_traffic();
      end
      "ch_refresh_pair": begin
        env.gap_pct = 5;
        env.add_random(scaled(9400));

        // A PHY update held long enough for 46 refreshes to fall due pushes the debt up to
        // URGENT and close to POSTPONE, so the catch-up runs at the device's limit.
        phy.phyupd_hold_min = 46 * tm.trefipb / 2;
        phy.phyupd_hold_max = phy.phyupd_hold_min;
        phy.ack_timeout = 20000;
        fork
          begin
            repeat (2000) @(negedge clk);
            phy.request_update_now();
          end
        join_none
      end
      "ch_refresh_room", "ch_refresh_room_sr": begin
        env.gap_pct = 85;
        env.add_random(scaled(1600));
        phy.ack_timeout = 20000;
        fork
          room_requests();
        join_none
      end
      "ch_phyupd": begin
        phy.phyupd_rate = 30;
        env.add_random(scaled(2700));
        fork
          repeat (8) begin
            repeat (1000 + $urandom_range(500)) @(negedge clk);
            phy.request_update();
          end
        join_none
      end
      "ch_power": begin
        phy.phyupd_rate = 20;
        power_bursts(scaled(16));

        fork
          updates_in_power_states();
        join_none
      end
      "ch_reset": begin
        env.add_random(scaled(2700));
        fork
          repeat (3) begin
            repeat ($urandom_range(2500, 800)) @(negedge clk);
            env.reset_request = $urandom_range(20, 3);
          end
        join_none
      end
      "ch_act_cadence": begin
        dev.log_cmds = 1;
        env.gap_pct = 0;
        env.fwd_bp_pct = 0;
        env.urg_max = 0;
        row_miss_traffic(scaled(2000));
      end
      "ch_mwr_rate": begin
        dev.log_cmds = 1;
        env.gap_pct = 0;
        env.fwd_bp_pct = 0;
        env.urg_max = 0;
        mwr_mix_traffic(scaled(4000));
      end
      "ch_wr_watermark": begin
        dev.log_cmds = 1;
        env.gap_pct = 0;
        env.fwd_bp_pct = 0;
        env.urg_max = 0;
        watermark_traffic(scaled(9000), scaled(3000));
      end
      "ch_turn_ahead", "ch_turn_autopre", "ch_turn_batch_end": begin
        dev.log_cmds = 1;
        env.gap_pct = 0;
        env.fwd_bp_pct = 0;
        env.urg_max = 0;
        turn_traffic(scaled(4000), scaled(2000));
      end
      "ch_line_second_col": begin
        dev.log_cmds = 1;
        env.keep_admitted = 1;
        env.pair_spacing_strict = 1;
        env.gap_pct = 0;
        env.fwd_bp_pct = 0;
        env.urg_max = 0;
        second_col_traffic(scaled(90));
      end
      "ch_line_free_index": begin
        env.keep_admitted = 1;
        dev.log_cmds = 1;
        env.pair_spacing_strict = 1;
        env.gap_pct = 0;
        env.fwd_bp_pct = 0;
        env.urg_max = 0;
        env.fwd_stall_port = 0;
        env.fwd_stall_from = dfi.cycle + 400;
        env.fwd_stall_until = dfi.cycle + 3400;
        free_index_traffic(scaled(FREE_WRITES));
        fork
          free_index_reads();
        join_none
      end
      "ch_line_two_writes": begin
        env.keep_admitted = 1;
        dev.log_cmds = 1;
        env.pair_spacing_strict = 1;
        env.mode = ADDR_HAZARD;
        env.hazard_keys = 2;
        env.full_pct = 50;
        env.zero_pct = 5;
        two_writes_directed();
        env.add_random(scaled(1400));
      end
      "ch_line_agecap": begin
        env.keep_admitted = 1;
        dev.log_cmds = 1;
        env.pair_spacing_strict = 1;
        env.gap_pct = 0;
        env.fwd_bp_pct = 0;
        agecap_traffic(1);
      end
      "ch_wr_early_end": begin
        dev.log_cmds = 1;
        env.keep_admitted = 1;
        env.pair_spacing_strict = 1;
        env.gap_pct = 0;
        env.fwd_bp_pct = 0;
        env.urg_max = 0;
        early_end_traffic(scaled(3000));
        fork
          early_flush_follow();
        join_none
      end
      "ch_ref_order_stream": begin
        dev.log_cmds = 1;
        env.gap_pct = 0;
        env.fwd_bp_pct = 0;
        env.urg_max = 0;
        stream_from = dfi.cycle + 300;
        stream_traffic(scaled(3600));
      end
      "ch_ref_urgent_open": begin
        dev.log_cmds = 1;
        env.gap_pct = 0;
        env.fwd_bp_pct = 0;
        env.urg_max = 0;
        linear_all_banks(scaled(6000));
      end
      "ch_linear_util": begin
        env.mode = ADDR_LINEAR;
        env.rd_pct = 100;
        env.gap_pct = 0;
        env.fwd_bp_pct = 0;
        env.add_random(scaled(4000));
      end
      default: $fatal(1, "unknown test %s", test);
    endcase

    // utilization window after warm-up
    if (test == "ch_linear_util") begin
      repeat (1000) @(negedge clk);
      phy.util_reset();
      window_start = dfi.cycle;
      while (env.todo.size() != 0 || env.rd_q[0].size() > 8) @(negedge clk);
      util = phy.utilization();
      $display("data-bus utilization %0.1f%% over %0d cycles", 100.0 * util, dfi.cycle - window_start);
      pdc_report::check(util >= 0.90, "tb", "linear read utilization below 90%",
                        $sformatf("%0.3f", util));
    end

    // the cycle the last read was presented, the end of the watermark window
    if (test == "ch_wr_watermark" || test.substr(0, 7) == "ch_turn_") begin
      while (env.todo.size() != 0 || env.rd_q[0].size() + env.rd_q[1].size() + env.rd_q[2].size() != 0)
        @(negedge clk);
      watermark_reads_end = dfi.cycle;
      if (watermark_writes_end < watermark_reads_end) watermark_reads_end = watermark_writes_end;
    end

    // the cycle the stream's last read was presented
    if (test == "ch_ref_order_stream") begin
      while (env.todo.size() != 0 || env.rd_q[0].size() + env.rd_q[1].size() + env.rd_q[2].size() +
             env.rd_q[3].size() != 0)
        @(negedge clk);
      stream_to = dfi.cycle;
    end

    if (test.substr(0, 14) == "ch_refresh_room") wait (room_done);
    env.drain_limit = 20000 + 40 * env.next_id + (test == "ch_power" ? 60000 : 0);
    env.drain();
    dev.final_check();
    phy.final_check();

    // per-test checks
    case (test)
      "ch_fwd_stall": begin
        $display("forwards to the other ports during the stall %0d", env.n_fwd_in_stall);
        pdc_report::check(env.n_fwd_in_stall >= 100, "tb",
                          "other ports got few forwards while port 0 was stalled",
                          $sformatf("%0d", env.n_fwd_in_stall));
        // The other ports drain their skid buffers every cycle here, so their forwards leave
        // within a few cycles of admission. The forward path moves one granule a cycle and an
        // access brings up to two, so the bound is twice that of one-granule reads.
        for (int p = 1; p < 4; p++) begin
          pdc_report::check(env.max_fwd_wait[p] <= 32, "tb",
                            "forward of a ready port waited on the stalled port",
                            $sformatf("port %0d waited %0d cycles", p, env.max_fwd_wait[p]));
        end
      end
      "ch_phase": begin
        $display("row commands per phase %0d/%0d, column commands per phase %0d/%0d",
                 dev.row_phase[0], dev.row_phase[1], dev.col_phase[0], dev.col_phase[1]);
        pdc_report::check(dev.row_phase[1] > 0 && dev.col_phase[1] > 0 && dev.row_phase[0] > 0 &&
                          dev.col_phase[0] > 0, "tb", "commands in both phases", "");
      end
      "ch_power": begin
        $display("PDE %0d SRE %0d DSE %0d, PHY updates %0d", dev.op_count[PDC_OP_PDE],
                 dev.op_count[PDC_OP_SRE], dev.op_count[PDC_OP_DSE], phy.phyupd_count);
        pdc_report::check(dev.op_count[PDC_OP_PDE] > 0 && dev.op_count[PDC_OP_SRE] > 0 &&
                          dev.op_count[PDC_OP_DSE] > 0, "tb", "power states entered", "");
        pdc_report::check(power_updates == 4, "tb", "PHY updates in power-down and self-refresh",
                          $sformatf("%0d of 4", power_updates));
      end
      "ch_act_cadence": check_act_cadence();
      "ch_mwr_rate": check_column_rate();
      "ch_wr_watermark": check_watermarks();
      "ch_turn_ahead": begin
        ch_turn_check check;
        check = turn_check();
        check.check_ahead();
      end
      "ch_turn_autopre": begin
        ch_turn_check check;
        check = turn_check();
        check.check_autoprecharge();
      end
      "ch_turn_batch_end": begin
        // Writes keep arriving during the batch, so a write admitted while the scheduler
        // already ends the batch is not counted (candidacy, pick, issue and the registered
        // count).
        watermark_latency = 0;
        watermark_admit_slack = 4;
        check_watermarks();
      end
      "ch_line_second_col": begin
        check_second_col();
        env.check_entry_pairs();
      end
      "ch_line_free_index": begin
        $display("write accesses open at most %0d, %0d while port 0 was stalled, forwards after their write reached the device %0d",
                 env.wr_open_max, free_open_at_stall, env.n_fwd_after_write);
        pdc_report::check(free_open_at_stall >= 30, "tb",
                          "write queue not full while the forwards were held",
                          $sformatf("%0d write accesses open", free_open_at_stall));
        pdc_report::check(env.n_fwd_after_write > 0, "tb",
                          "no forward completed after its write reached the device", "");
        env.check_entry_pairs();
      end
      "ch_line_two_writes", "ch_line_agecap", "ch_random", "ch_random_sp1", "ch_random_sp2",
          "ch_hazard":
        env.check_entry_pairs();
      "ch_wr_early_end": begin
        check_early_end();
        env.check_entry_pairs();
      end
      "ch_ref_order_stream": check_refresh_rounds(STREAM_BANK, stream_from, stream_to);
      "ch_ref_urgent_open": begin
        check_refresh_rounds(-1, 0, 0);
        check_urgent_open();
      end
      "ch_openpage": begin
        $display("PREPB within a phase of its bank's last column command spacing: %0d", dev.pre_after_column);
        pdc_report::check(dev.pre_after_column > 0, "tb", "PRE meeting a column command", "");
      end
      "ch_phyupd": begin
        $display("PHY updates %0d, %0d with data in flight", phy.phyupd_count, phy.phyupd_midburst);
        pdc_report::check(phy.phyupd_count >= 4 && phy.phyupd_midburst >= 2, "tb", "PHY updates mid-burst",
                          $sformatf("%0d/%0d", phy.phyupd_count, phy.phyupd_midburst));
      end
      "ch_refresh_room", "ch_refresh_room_sr": begin
        int expected;
        expected = (test == "ch_refresh_room") ? 6 : 1;
        $display("device refresh debt %0d..%0d, REFPB %0d REFAB %0d", dev.debt_min, dev.debt_max,
                 dev.op_count[PDC_OP_REFPB], dev.op_count[PDC_OP_REFAB]);
        pdc_report::check(room_waits == expected, "tb", "every request for refresh room granted",
                          $sformatf("%0d of %0d", room_waits, expected));
      end
      "ch_prepb_protect": begin
        $display("queue PREpbs checked against promoted hits: %0d", protect_checked);
        pdc_report::check(protect_checked >= 4, "tb", "too few queue PREpbs checked",
                          $sformatf("%0d", protect_checked));
      end
      "ch_refresh_pair": begin
        $display("device refresh debt %0d..%0d, REFPB %0d REFAB %0d, REF_OVERFLOW pulses %0d",
                 dev.debt_min, dev.debt_max, dev.op_count[PDC_OP_REFPB], dev.op_count[PDC_OP_REFAB],
                 ref_overflows);
        pdc_report::check(dev.op_count[PDC_OP_REFPB] > 0, "tb", "per-bank refresh seen", "");
        pdc_report::check(dev.debt_max >= 5, "tb", "refresh postponed to the limit",
                          $sformatf("device debt reached %0d", dev.debt_max));
      end
      default: ;
    endcase
    pdc_report::check(env.n_rd_done + env.n_wr_done > 0, "tb", "traffic admitted", "");
    if (test == "ch_reset")
      pdc_report::check(env.resets == 3 && env.dropped > 0, "tb", "resets under traffic",
                        $sformatf("%0d resets, %0d granules dropped", env.resets, env.dropped));

    env.report();
    $display("%s", dev.sprint_stats());
    void'(pdc_report::finish());
    $finish;
  end

  // ask for deep sleep while the channel is in self-refresh with nothing to do
  always @(negedge clk) begin
    if (test == "ch_power" && env != null && prt.rst_n === 1'b1)
      prt.ch_deep_sleep_req <= !env.busy() && (dev.op_count[PDC_OP_SRE] % 2 == 1);
  end

  // handshake pins in the trace window
  logic [4:0] pins_last;
  always @(negedge clk) begin
    logic [4:0] pins;
    pins = {dfi.dfi_phyupd_req, dfi.dfi_phyupd_ack, dfi.dfi_lp_req, dfi.dfi_lp_ack, dfi.dfi_dram_clk_disable};
    if (dev != null && dfi.cycle >= dev.trace_from && dfi.cycle <= dev.trace_to && pins !== pins_last)
      $display("pins: cycle %0d phyupd req/ack %b%b lp req/ack %b%b clk_disable %b", dfi.cycle, pins[4],
               pins[3], pins[2], pins[1], pins[0]);
    pins_last = pins;
  end

  // Requests that wait for refresh room with the debt held near AB_THRESH by REFpbs that fall
  // behind the rate: three PHY updates and three maintenance grants, or a self-refresh entry. The catch-up needs at
  // most SEQ_DEBT refreshes plus those due meanwhile. A REFAB pays 8 in TRFCAB (56 nCK) while
  // about 5 fall due, so 1,000 cycles leave room for traffic that reopens the banks.
  localparam int ROOM_LIMIT = 1000;

  int room_waits;
  bit room_done;

  task automatic room_requests();
    repeat (2000) @(negedge clk);
    for (int i = 0; i < (test == "ch_refresh_room" ? 6 : 0); i++) begin
      longint since = dfi.cycle;
      bit     update = (i % 2 == 0);
      string  what = update ? "PHY update" : "maintenance";
      if (update) phy.request_update_now();
      else prt.pseq_req <= 1'b1;
      if (update) while (dfi.dfi_phyupd_ack !== 1'b1 && dfi.cycle - since < 10000) @(negedge clk);
      else while (prt.pseq_gnt !== 1'b1 && dfi.cycle - since < 10000) @(negedge clk);
      prt.pseq_req <= 1'b0;
      $display("cycle %0d: %s waited %0d cycles", dfi.cycle, what, dfi.cycle - since);
      if (dfi.cycle - since <= ROOM_LIMIT) room_waits++;
      else pdc_report::error("tb", "request for refresh room waited too long",
                             $sformatf("%s %0d cycles from cycle %0d, limit %0d", what,
                                       dfi.cycle - since, since, ROOM_LIMIT));
      repeat (1200) @(negedge clk);
    end

    // self-refresh on request once the channel is idle
    if (test == "ch_refresh_room_sr") begin
      longint since;
      int     count = dev.op_count[PDC_OP_SRE];
      int     idle_cycles = 0;
      int     request_cycles = 0;
      int     debt_low = 1023;
      while (env.todo.size() != 0 || env.busy()) @(negedge clk);
      since = dfi.cycle;
      prt.ch_sr_req <= 1'b1;
      while (dev.op_count[PDC_OP_SRE] == count && dfi.cycle - since < 10000) begin
        @(negedge clk);
        if (dut.u_power.sched_idle) idle_cycles++;
        if (dut.u_power.pwr_req) request_cycles++;
        if (dut.u_sched.ref_debt < debt_low) debt_low = dut.u_sched.ref_debt;
      end
      prt.ch_sr_req <= 1'b0;
      $display("cycle %0d: self-refresh request waited %0d cycles, scheduler idle %0d cycles, power request %0d cycles, debt at least %0d",
               dfi.cycle, dfi.cycle - since, idle_cycles, request_cycles, debt_low);
      if (dfi.cycle - since <= ROOM_LIMIT) room_waits++;
      else pdc_report::error("tb", "request for refresh room waited too long",
                             $sformatf("self-refresh %0d cycles from cycle %0d, limit %0d",
                                       dfi.cycle - since, since, ROOM_LIMIT));
    end
    room_done = 1;
  endtask

  int ref_overflows;
  always @(negedge clk) if (prt.ch_ref_overflow === 1'b1) ref_overflows++;

  // watchdog on the whole run
  initial begin
    #4000000;
    pdc_report::error("tb", "run time limit", "");
    void'(pdc_report::finish());
    $finish;
  end
endmodule
