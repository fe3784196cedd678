// Timing set, device rule checker and bookkeeping for the scheduler unit tests
`include "pdc_widths.vh"

package pdc_timing_pkg;

  `include "pdc_dfi.vh"

  // pass and fail bookkeeping
  class sched_log;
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

  // one timing set in nCK, drawn around the 7500 MT/s set
  class timing_set;
    int trcd, trppb, trpab, tras, trc, trrd, tfaw, taad;
    int tccds, tccdl, tccdmw, trtp, twtrs, twtrl, trtw, twrpre;
    int rlph, wlph, tpbr2pbr, tpbr2act, trfcpb, trfcab;
    int tmrw, tmrd, tmrr, tmpc, twcks, txp, tcke, tsr, txsr, txdsm;
    int trefipb, tzqlat, tzqcal, toscrun;

    function void draw(bit vary);
      trcd     = vary ? $urandom_range(6, 18) : 15;
      trppb    = vary ? $urandom_range(6, 18) : 17;
      trpab    = trppb + (vary ? $urandom_range(0, 4) : 2);
      tras     = vary ? $urandom_range(12, 40) : 40;
      trc      = tras + trppb + (vary ? $urandom_range(0, 3) : 0);
      trrd     = vary ? $urandom_range(2, 8) : 5;
      tfaw     = vary ? $urandom_range(4 * trrd, 4 * trrd + 12) : 19;
      taad     = vary ? $urandom_range(3, 10) : 8;
      tccds    = 2;
      tccdl    = vary ? $urandom_range(2, 4) : 4;
      tccdmw   = vary ? $urandom_range(8, 32) : 16;
      trtp     = vary ? $urandom_range(2, 8) : 7;
      twtrs    = vary ? $urandom_range(6, 20) : 12;
      twtrl    = twtrs + (vary ? $urandom_range(0, 8) : 6);
      trtw     = vary ? $urandom_range(6, 20) : 14;
      twrpre   = vary ? $urandom_range(10, 30) : 26;
      rlph     = 20;
      wlph     = 10;
      tpbr2pbr = vary ? $urandom_range(20, 90) : 84;
      tpbr2act = vary ? $urandom_range(4, 9) : 7;
      trfcpb   = vary ? $urandom_range(60, 280) : 263;
      trfcab   = trfcpb + (vary ? $urandom_range(0, 200) : 263);
      tmrw     = vary ? $urandom_range(4, 12) : 10;
      tmrd     = vary ? $urandom_range(4, 16) : 14;
      tmrr     = vary ? $urandom_range(4, 10) : 8;
      tmpc     = vary ? $urandom_range(4, 10) : 8;
      twcks    = vary ? $urandom_range(1, 8) : 4;
      txp      = vary ? $urandom_range(4, 10) : 7;
      tcke     = vary ? $urandom_range(4, 10) : 7;
      tsr      = vary ? $urandom_range(8, 20) : 14;
      txsr     = trfcab + (vary ? $urandom_range(4, 20) : 7);
      txdsm    = vary ? $urandom_range(100, 400) : 300;
      trefipb  = vary ? $urandom_range(150, 400) : 228;
      tzqlat   = vary ? $urandom_range(10, 40) : 28;
      tzqcal   = vary ? $urandom_range(200, 1000) : 938;
      toscrun  = 100;
    endfunction

    function timing_set copy();
      timing_set c = new();
      c.trcd = trcd;
      c.trppb = trppb;
      c.trpab = trpab;
      c.tras = tras;
      c.trc = trc;
      c.trrd = trrd;
      c.tfaw = tfaw;
      c.taad = taad;
      c.tccds = tccds;
      c.tccdl = tccdl;
      c.tccdmw = tccdmw;
      c.trtp = trtp;
      c.twtrs = twtrs;
      c.twtrl = twtrl;
      c.trtw = trtw;
      c.twrpre = twrpre;
      c.rlph = rlph;
      c.wlph = wlph;
      c.tpbr2pbr = tpbr2pbr;
      c.tpbr2act = tpbr2act;
      c.trfcpb = trfcpb;
      c.trfcab = trfcab;
      c.tmrw = tmrw;
      c.tmrd = tmrd;
      c.tmrr = tmrr;
      c.tmpc = tmpc;
      c.twcks = twcks;
      c.txp = txp;
      c.tcke = tcke;
      c.tsr = tsr;
      c.txsr = txsr;
      c.txdsm = txdsm;
      c.trefipb = trefipb;
      c.tzqlat = tzqlat;
      c.tzqcal = tzqcal;
      c.toscrun = toscrun;
      return c;
    endfunction

    function logic [`PDC_TV_W-1:0] pack();
      logic [`PDC_TV_W-1:0] v;
      v = '0;
      v[31:0]    = {8'(tras), 8'(trpab), 8'(trppb), 8'(trcd)};
      v[63:32]   = {8'(taad), 8'(tfaw), 8'(trrd), 8'(trc)};
      v[95:64]   = {8'(trtp), 8'(tccdmw), 8'(tccdl), 8'(tccds)};
      v[127:96]  = {8'(twrpre), 8'(trtw), 8'(twtrl), 8'(twtrs)};
      v[159:128] = {8'(tpbr2act), 8'(tpbr2pbr), 8'(wlph), 8'(rlph)};
      v[191:160] = {16'(trfcab), 16'(trfcpb)};
      v[223:192] = {8'(tmpc), 8'(tmrr), 8'(tmrd), 8'(tmrw)};
      v[255:224] = {8'(tsr), 8'(tcke), 8'(txp), 8'(twcks)};
      v[287:256] = {16'(txdsm), 16'(txsr)};
      v[319:288] = {8'd0, 8'(tzqlat), 16'(trefipb)};
      v[351:320] = {16'(toscrun), 16'(tzqcal)};
      return v;
    endfunction
  endclass

  // Device rules from the interface specification, checked per command clock. No state is
  // shared with the design.
  class device_check;
    timing_set t;
    bit        pair_mode;
    longint    never = -1000000;

    // banks
    bit        open[16];
    int        open_row[16];
    longint    act1[16];
    longint    act2[16];
    longint    pre_at[16];
    longint    rd_at[16];
    longint    wr_at[16];
    longint    mwr_at[16];
    longint    refpb_at[16];
    longint    close_at[16];

    // channel
    longint    act1_hist[$];
    longint    act2_hist[$];
    longint    last_act1;
    longint    last_act2;
    longint    last_rd[4];
    longint    last_wr[4];
    longint    last_rd_any;
    longint    last_wr_any;
    longint    last_refpb;
    longint    last_refab;
    longint    last_preab;
    longint    last_mrw_end;
    longint    last_mrr;
    longint    last_mpc;
    longint    last_zq_start;
    longint    last_zq_latch;
    longint    last_cas;
    longint    last_sre;
    longint    last_srx;
    longint    last_pde;
    longint    last_pdx;
    longint    last_dsx;
    bit        wck_stopped;
    bit        cas_since_stop;
    int        state;

    // two-part commands
    bit        first_open;
    int        first_op;
    int        first_bank;
    int        first_row;
    longint    first_clock;

    // refresh debt per bank
    int        debt[16];
    longint    accrual_next;
    longint    round_interval;
    longint    refresh_count;

    function new(timing_set timing, bit pair);
      t = timing;
      pair_mode = pair;
      for (int b = 0; b < 16; b++) begin
        open[b] = 0;
        act1[b] = never;
        act2[b] = never;
        pre_at[b] = never;
        rd_at[b] = never;
        wr_at[b] = never;
        mwr_at[b] = never;
        refpb_at[b] = never;
        close_at[b] = never;
        debt[b] = 0;
      end
      for (int g = 0; g < 4; g++) begin
        last_rd[g] = never;
        last_wr[g] = never;
      end
      last_act1 = never;
      last_act2 = never;
      last_rd_any = never;
      last_wr_any = never;
      last_refpb = never;
      last_refab = never;
      last_preab = never;
      last_mrw_end = never;
      last_mrr = never;
      last_mpc = never;
      last_zq_start = never;
      last_zq_latch = never;
      last_cas = never;
      last_sre = never;
      last_srx = never;
      last_pde = never;
      last_pdx = never;
      last_dsx = never;
      wck_stopped = 1;
      cas_since_stop = 0;
      state = 0;
      first_open = 0;
      refresh_count = 0;
      accrual_next = 0;
    endfunction

    function void start_accrual(longint clock);
      round_interval = (pair_mode ? 8 : 16) * t.trefipb;
      accrual_next = clock + round_interval;
    endfunction

    // A new rate keeps the share of the interval already run, and a new TREFIPB starts a new
    // interval (specification, "Refresh deadline").
    function void set_round_interval(longint clock, longint interval, bit restart);
      if (accrual_next != 0) begin
        if (restart) accrual_next = clock + interval;
        else accrual_next = clock + ((accrual_next - clock) * interval + round_interval - 1) /
                                    round_interval;
      end
      round_interval = interval;
    endfunction

    function void spacing(longint now, longint from, int need, string what);
      sched_log::check(now - from >= need,
        $sformatf("%s: %0d nCK, need %0d (at clock %0d)", what, now - from, need, now));
    endfunction

    function bit bank_idle(int b, longint now);
      return !open[b] && (close_at[b] <= now);
    endfunction

    // accrual clock, stopped in self-refresh and deep sleep
    function void advance(longint clock);
      while (accrual_next != 0 && clock >= accrual_next) begin
        if (state != 2 && state != 3) begin
          for (int b = 0; b < 16; b++) begin
            debt[b]++;
            sched_log::check(debt[b] <= 8, $sformatf("bank %0d refresh debt %0d", b, debt[b]));
          end
        end
        accrual_next += round_interval;
      end
    endfunction

    function void pay(int b);
      debt[b]--;
      sched_log::check(debt[b] >= -8, $sformatf("bank %0d refresh debt %0d", b, debt[b]));
    endfunction

    function void any_command(longint now, int op);
      spacing(now, last_refab, t.trfcab, "REFAB to any");
      spacing(now, last_mrr, t.tmrr, "MRR to any");
      spacing(now, last_mpc, t.tmpc, "MPC to any");
      spacing(now, last_zq_latch, t.tzqlat, "ZQ latch to any");
      spacing(now, last_srx, t.txsr, "SRX to any");
      spacing(now, last_pdx, t.txp, "PDX to any");
      spacing(now, last_dsx, t.txdsm, "DSX to any");
      if (op == PDC_OP_MRW1) begin
        spacing(now, last_mrw_end, t.tmrw, "MRW to MRW");
      end else if (op != PDC_OP_MRW2) begin
        spacing(now, last_mrw_end, t.tmrd, "MRW to other");
      end
      case (state)
        1: sched_log::check(op == PDC_OP_PDX, $sformatf("op %0d in power-down", op));
        2: sched_log::check(op == PDC_OP_SRX || op == PDC_OP_DSE || op == PDC_OP_MRW1 ||
                            op == PDC_OP_MRW2, $sformatf("op %0d in self-refresh", op));
        3: sched_log::check(op == PDC_OP_DSX, $sformatf("op %0d in deep sleep", op));
        default: sched_log::check(!(op inside {PDC_OP_PDX, PDC_OP_SRX, PDC_OP_DSE, PDC_OP_DSX}),
                                  $sformatf("op %0d while active", op));
      endcase
    endfunction

    function void column(longint now, int op, int b, bit ap);
      int g = b / 4;
      sched_log::check(open[b], $sformatf("op %0d to closed bank %0d", op, b));
      spacing(now, act2[b], t.trcd, "ACT to column");
      sched_log::check(!wck_stopped && cas_since_stop, $sformatf("op %0d without CAS", op));
      spacing(now, last_cas, t.twcks, "CAS to column");
      if (op == PDC_OP_RD) begin
        for (int k = 0; k < 4; k++) begin
          spacing(now, last_rd[k], (k == g) ? t.tccdl : t.tccds, "RD to RD");
          spacing(now, last_wr[k], (k == g) ? t.twtrl : t.twtrs, "WR to RD");
        end
        last_rd[g] = now;
        last_rd_any = now;
        rd_at[b] = now;
      end else begin
        for (int k = 0; k < 4; k++) begin
          spacing(now, last_wr[k], (k == g) ? t.tccdl : t.tccds, "WR to WR");
        end
        spacing(now, last_rd_any, t.trtw, "RD to WR");
        if (op == PDC_OP_MWR) begin
          spacing(now, mwr_at[b], t.tccdmw, "MWR to MWR");
          mwr_at[b] = now;
        end
        last_wr[g] = now;
        last_wr_any = now;
        wr_at[b] = now;
      end
      if (ap) begin
        close_at[b] = now + ((op == PDC_OP_RD) ? t.trtp : t.twrpre);
        spacing(close_at[b], act2[b], t.tras, "ACT to auto-precharge");
        pre_at[b] = close_at[b];
        open[b] = 0;
      end
    endfunction

    function void precharge(longint now, int b);
      if (open[b]) begin
        spacing(now, act2[b], t.tras, "ACT to PRE");
        spacing(now, rd_at[b], t.trtp, "RD to PRE");
        spacing(now, wr_at[b], t.twrpre, "WR to PRE");
        pre_at[b] = now;
        close_at[b] = now;
        open[b] = 0;
      end else begin
        sched_log::check(close_at[b] <= now, $sformatf("PRE before auto-precharge, bank %0d", b));
      end
    endfunction

    function void command(longint now, int op, int b, int row, bit ap);
      advance(now);
      any_command(now, op);

      // the second part comes right after the first, nothing of the row class between
      if (first_open) begin
        sched_log::check(op == first_op + 1 || op inside {PDC_OP_RD, PDC_OP_WR, PDC_OP_MWR,
                         PDC_OP_MRR, PDC_OP_CAS},
                         $sformatf("op %0d between the parts of op %0d", op, first_op));
      end

      case (op)
        PDC_OP_ACT1: begin
          sched_log::check(bank_idle(b, now), $sformatf("ACT to busy bank %0d", b));
          spacing(now, act2[b], t.trc, "ACT to ACT same bank");
          spacing(now, last_act1, t.trrd, "ACT1 to ACT1");
          if (act1_hist.size() >= 4) begin
            spacing(now, act1_hist[act1_hist.size() - 4], t.tfaw, "four-activate window of ACT1");
          end
          spacing(now, pre_at[b], t.trppb, "PREPB to ACT");
          spacing(now, last_preab, t.trpab, "PREAB to ACT");
          spacing(now, refpb_at[b], t.trfcpb, "REFPB to ACT same bank");
          spacing(now, last_refpb, t.tpbr2act, "REFPB to ACT");
          first_open = 1;
          first_op = op;
          first_bank = b;
          first_row = row;
          first_clock = now;
          last_act1 = now;
          act1_hist.push_back(now);
          if (act1_hist.size() > 4) begin
            void'(act1_hist.pop_front());
          end
        end
        PDC_OP_ACT2, PDC_OP_MRW2: begin
          sched_log::check(first_open && (op == first_op + 1) && (b == first_bank || op ==
                           PDC_OP_MRW2) && (row == first_row),
                           $sformatf("op %0d without its first part", op));
          sched_log::check(now - first_clock <= t.taad, "second part later than TAAD");
          first_open = 0;
          if (op == PDC_OP_ACT2) begin
            spacing(now, last_act2, t.trrd, "ACT2 to ACT2");
            if (act2_hist.size() >= 4) begin
              spacing(now, act2_hist[act2_hist.size() - 4], t.tfaw, "four-activate window of ACT2");
            end
            act2[b] = now;
            last_act2 = now;
            act2_hist.push_back(now);
            if (act2_hist.size() > 4) begin
              void'(act2_hist.pop_front());
            end
            open[b] = 1;
            open_row[b] = row;
          end else begin
            last_mrw_end = now;
          end
        end
        PDC_OP_MRW1: begin
          first_open = 1;
          first_op = op;
          first_bank = b;
          first_row = row;
          first_clock = now;
        end
        PDC_OP_RD, PDC_OP_WR, PDC_OP_MWR: column(now, op, b, ap);
        PDC_OP_PREPB: precharge(now, b);
        PDC_OP_PREAB: begin
          for (int k = 0; k < 16; k++) begin
            precharge(now, k);
          end
          last_preab = now;
        end
        PDC_OP_REFPB: begin
          for (int k = 0; k < 16; k++) begin
            if (k == b || (ap && k == (b ^ 8))) begin
              sched_log::check(bank_idle(k, now), $sformatf("REFPB to busy bank %0d", k));
              spacing(now, pre_at[k], t.trppb, "PREPB to REFPB");
              refpb_at[k] = now;
              pay(k);
            end
          end
          spacing(now, last_preab, t.trpab, "PREAB to REF");
          spacing(now, last_refpb, t.tpbr2pbr, "REFPB to REFPB");
          last_refpb = now;
          refresh_count++;
        end
        PDC_OP_REFAB: begin
          for (int k = 0; k < 16; k++) begin
            sched_log::check(bank_idle(k, now), $sformatf("REFAB with bank %0d busy", k));
            spacing(now, pre_at[k], t.trppb, "PREPB to REFAB");
            pay(k);
          end
          spacing(now, last_preab, t.trpab, "PREAB to REF");
          last_refab = now;
          refresh_count++;
        end
        PDC_OP_MRR: begin
          sched_log::check(!wck_stopped && cas_since_stop, "MRR without CAS");
          spacing(now, last_cas, t.twcks, "CAS to MRR");
          last_mrr = now;
        end
        PDC_OP_CAS: begin
          last_cas = now;
          wck_stopped = 0;
          cas_since_stop = 1;
        end
        PDC_OP_MPC: begin
          if (row[7:0] == PDC_MPC_ZQ_LATCH) begin
            spacing(now, last_zq_start, t.tzqcal, "ZQ start to latch");
            last_zq_latch = now;
          end
          if (row[7:0] == PDC_MPC_ZQ_START) begin
            last_zq_start = now;
          end
          last_mpc = now;
        end
        PDC_OP_SRE, PDC_OP_PDE: begin
          for (int k = 0; k < 16; k++) begin
            sched_log::check(bank_idle(k, now), $sformatf("op %0d with bank %0d busy", op, k));
          end
          state = (op == PDC_OP_SRE) ? 2 : 1;
          wck_stopped = 1;
          cas_since_stop = 0;
          if (op == PDC_OP_SRE) last_sre = now;
          else last_pde = now;
        end
        PDC_OP_SRX: begin
          spacing(now, last_sre, t.tsr, "SRE to SRX");
          state = 0;
          last_srx = now;
        end
        PDC_OP_PDX: begin
          spacing(now, last_pde, t.tcke, "PDE to PDX");
          state = 0;
          last_pdx = now;
        end
        PDC_OP_DSE: begin
          state = 3;
        end
        PDC_OP_DSX: begin
          state = 2;
          last_dsx = now;
        end
        default: begin
          sched_log::check(0, $sformatf("unknown op %0d", op));
        end
      endcase
    endfunction

    // reset pin low
    function void pin_reset();
      for (int b = 0; b < 16; b++) open[b] = 0;
      wck_stopped = 1;
      cas_since_stop = 0;
      first_open = 0;
    endfunction

    // both slots of one cycle
    function void cycle(longint cyc, bit v0, int op0, int b0, int row0, bit ap0,
                        bit v1, int op1, int b1, int row1, bit ap1);
      bit col0 = op0 inside {PDC_OP_RD, PDC_OP_WR, PDC_OP_MWR, PDC_OP_MRR, PDC_OP_CAS};
      bit col1 = op1 inside {PDC_OP_RD, PDC_OP_WR, PDC_OP_MWR, PDC_OP_MRR, PDC_OP_CAS};
      if (v0 && v1) begin
        sched_log::check(col0 != col1, $sformatf("ops %0d and %0d share a cycle", op0, op1));
        sched_log::check(!(b0 == b1 && (op0 inside {PDC_OP_RD, PDC_OP_WR, PDC_OP_MWR} ||
                                        op1 inside {PDC_OP_RD, PDC_OP_WR, PDC_OP_MWR}) &&
                           (op0 inside {PDC_OP_ACT1, PDC_OP_ACT2, PDC_OP_PREPB} ||
                            op1 inside {PDC_OP_ACT1, PDC_OP_ACT2, PDC_OP_PREPB})),
                         $sformatf("row and column command to bank %0d in one cycle", b0));
      end
      if (v0) command(2 * cyc, op0, b0, row0, ap0);
      if (v1) command(2 * cyc + 1, op1, b1, row1, ap1);
      if (first_open && (2 * cyc + 1 - first_clock > t.taad)) begin
        sched_log::check(0, "second part missing");
        first_open = 0;
      end
      advance(2 * cyc + 1);
    endfunction
  endclass

endpackage
