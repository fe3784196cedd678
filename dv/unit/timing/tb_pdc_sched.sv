// Unit testbench of pdc_sched with a queue model and the device rule checker
`include "pdc_widths.vh"

interface sched_if (
  input logic clk
);
  logic                                     rst_n;
  logic [`PDC_CFG_W-1:0]                    cfg;
  logic [`PDC_TV_W-1:0]                     tim;
  logic                                     ch_init_done;
  logic                                     own_traffic;
  logic                                     own_refresh;
  logic                                     gseq_clk_chg;
  logic                                     dfi_inflight;
  logic                                     pwr_clk_stop;
  logic                                     dram_reset_n;
  logic [`PDC_RDQ_DEPTH-1:0]                rdq_vld;
  logic [`PDC_RDQ_DEPTH-1:0]                rdq_dep_clr;
  logic [`PDC_RDQ_DEPTH*`PDC_BANK_W-1:0]    rdq_bank;
  logic [`PDC_RDQ_DEPTH*`PDC_ROW_W-1:0]     rdq_row;
  logic [`PDC_RDQ_DEPTH*`PDC_LINE_COL_W-1:0] rdq_line;
  logic [`PDC_RDQ_DEPTH*`PDC_GMASK_W-1:0]   rdq_gmask;
  logic [`PDC_RDQ_DEPTH*2*(`PDC_TAG_W-1)-1:0] rdq_tag;
  logic [`PDC_RDQ_DEPTH-1:0]                rdq_hit;
  logic [`PDC_RDQ_DEPTH-1:0]                rdq_crit;
  logic [`PDC_RDQ_DEPTH-1:0]                rdq_prom;
  logic [`PDC_RDQ_DEPTH*`PDC_URG_W-1:0]     rdq_urg;
  logic [`PDC_RDQ_DEPTH*`PDC_RDQ_DEPTH-1:0] rdq_older;
  logic [$clog2(`PDC_RDQ_DEPTH+1)-1:0]      rdq_count;
  logic [`PDC_WRQ_DEPTH-1:0]                wrq_vld;
  logic [`PDC_WRQ_DEPTH-1:0]                wrq_dep_clr;
  logic [`PDC_WRQ_DEPTH*`PDC_BANK_W-1:0]    wrq_bank;
  logic [`PDC_WRQ_DEPTH*`PDC_ROW_W-1:0]     wrq_row;
  logic [`PDC_WRQ_DEPTH*`PDC_LINE_COL_W-1:0] wrq_line;
  logic [`PDC_WRQ_DEPTH*`PDC_GMASK_W-1:0]   wrq_gmask;
  logic [`PDC_WRQ_DEPTH-1:0]                wrq_hit;
  logic [`PDC_WRQ_DEPTH-1:0]                wrq_prom;
  logic [`PDC_WRQ_DEPTH*`PDC_URG_W-1:0]     wrq_urg;
  logic [`PDC_WRQ_DEPTH*`PDC_WRQ_DEPTH-1:0] wrq_older;
  logic [$clog2(`PDC_WRQ_DEPTH+1)-1:0]      wrq_count;
  logic [`PDC_WRQ_DEPTH*2-1:0]              wrq_full;
  logic [`PDC_WRQ_DEPTH-1:0]                wrq_flush;
  logic [`PDC_RDQ_DEPTH-1:0]                sch_rd_issue;
  logic [`PDC_WRQ_DEPTH-1:0]                sch_wr_issue;
  logic                                     sch_act_valid;
  logic [`PDC_BANK_W-1:0]                   sch_act_bank;
  logic [`PDC_ROW_W-1:0]                    sch_act_row;
  logic                                     sch_pre_valid;
  logic [`PDC_BANK_W-1:0]                   sch_pre_bank;
  logic                                     sch_pre_all;
  logic                                     v0;
  logic [`PDC_OP_W-1:0]                     op0;
  logic [`PDC_BANK_W-1:0]                   bank0;
  logic [`PDC_ROW_W-1:0]                    row0;
  logic [`PDC_COL_W-1:0]                    col0;
  logic                                     ap0;
  logic [`PDC_TAG_W-1:0]                    tag0;
  logic [`PDC_WIDX_W-1:0]                   widx0;
  logic                                     v1;
  logic [`PDC_OP_W-1:0]                     op1;
  logic [`PDC_BANK_W-1:0]                   bank1;
  logic [`PDC_ROW_W-1:0]                    row1;
  logic [`PDC_COL_W-1:0]                    col1;
  logic                                     ap1;
  logic [`PDC_TAG_W-1:0]                    tag1;
  logic [`PDC_WIDX_W-1:0]                   widx1;
  logic                                     seq_cmd_valid;
  logic [`PDC_OP_W-1:0]                     seq_cmd_op;
  logic [`PDC_BANK_W-1:0]                   seq_cmd_bank;
  logic [`PDC_ROW_W-1:0]                    seq_cmd_arg;
  logic                                     seq_cmd_ap;
  logic [`PDC_TAG_W-1:0]                    seq_cmd_tag;
  logic                                     seq_cmd_ready;
  logic                                     ch_mr4_valid;
  logic [`PDC_MR4_CODE_W-1:0]               ch_mr4_code;
  logic                                     ref_seq_ok;
  logic                                     ref_due;
  logic                                     ref_overflow;
  logic                                     mr4_alarm;
  logic                                     sched_idle;
  logic                                     sch_pipe_busy;
  logic [1:0]                               sch_pwr_state;
  logic                                     sch_wck_on;
  logic                                     sch_banks_idle;
  logic                                     mode_wr;
  logic [`PDC_RDQ_DEPTH-1:0]                gnt_col_rd;
  logic                                     col_drop;
  logic [`PDC_RDQ_DEPTH-1:0]                drop_rd;
endinterface

package pdc_sched_tb_pkg;
  import pdc_timing_pkg::*;

  `include "pdc_dfi.vh"
  `include "pdc_regmap.vh"

  // A queue entry is one access: the granules of one line in gmask. Read tags are 2 * entry +
  // granule, so a tag on the bus names its entry and granule.
  typedef struct {
    bit      vld;
    int      bank;
    int      row;
    int      line;
    int      gmask;
    int      sent;
    longint  first_clock;
    int      urg;
    bit      crit;
    bit      full[2];
    bit      flush;
    longint  born;
    longint  order;
    bit      hit;
    longint  hit_since;
  } entry_t;

  // an entry between its two column commands
  typedef struct {
    bit      wr;
    int      index;
    int      bank;
    longint  clock;
  } pending_t;

  // Refresh rate table of sched_ref_rate: codes 0 to 2 lengthen the interval eight, four and two
  // times, code 3 keeps it and code 4 halves it.
  localparam logic [31:0] REF_RATE_STEPS = 32'h0001_09AB;

  // Rows of the next direction open before its ACTs stop taking the row slot, and the cycles
  // after an ACT1 in which the scheduler does not count its row yet. The queue summaries show a
  // new row in the fourth cycle after its ACT1, and the row grant acts on that count two cycles
  // before its ACT1 goes.
  localparam int AHEAD_ROWS   = 4;
  localparam int AHEAD_UNSEEN = 5;

  function automatic longint rate_interval(int refipb, int code);
    case (code)
      0: return longint'(refipb) * 8;
      1: return longint'(refipb) * 4;
      2: return longint'(refipb) * 2;
      4: return longint'(refipb) / 2;
      default: return longint'(refipb);
    endcase
  endfunction

  // set by the rate test when its next TREFIPB comes behind a frequency handshake
  bit rate_restart = 1'b0;

  // tccdl_5 to tccdl_8: mixed traffic on the fixed set with a longer tCCD_L
  function automatic bit is_tccdl_test(string test);
    return test.len() == 7 && test.substr(0, 5) == "tccdl_" &&
           test.substr(6, 6) inside {"5", "6", "7", "8"};
  endfunction

  // traffic, queue model, sequencer and the checks tied to them
  class sched_env;
    virtual sched_if vif;
    timing_set       timing;
    device_check     dev;
    string           test;
    entry_t          rd[48];
    entry_t          wr[32];
    longint          cyc;
    longint          order_count;
    bit              model_open[16];
    int              model_row[16];
    int              rows_per_bank;
    int              rd_rate;
    int              wr_rate;
    bit              alloc_on;
    int              policy;
    bit              pair;
    longint          rd_issued;
    longint          wr_issued;
    longint          window_cols;
    longint          window_cycles;
    longint          max_age;
    int              stream_banks[$];
    bit              seq_busy;
    int              seq_runs;
    bit              reset_seen;
    int              rate_code;
    int              rate_moves;
    int              miss_count;
    longint          act_clock[$];
    longint          ref_clock[$];
    int              window_prepb;
    bit              mode_history[3];
    int              ahead_worst[2];
    longint          act1_cycle[16];
    int              prom_age;
    bit              trace;
    pending_t        pending[$];
    bit              rd_expect[48];
    bit              wr_expect[32];
    longint          col_count;
    longint          pairs;
    longint          pair_worst;
    longint          ap_count;
    int              guarded;
    int              cfg_early;
    int              cfg_rearm;
    int              cfg_hi;
    int              cfg_lo;
    int              cfg_wr_batch;
    bit              last_mode;
    longint          batch_cols;
    longint          reads_since_early;
    bit              after_early;
    int              early_ends;
    int              rearm_starts;
    longint          crit_worst;
    longint          flush_clock;
    int              col_log_bank[$];
    longint          col_log_clock[$];
    int              col_log_entry[$];
    int              col_log_gran[$];
    timing_set       wide;
    int              timing_loads;
    longint          drop_clock;
    bit              drop_clear;
    int              watch_bank;
    longint          watch_pre;
    bit              alloc_pause;
    longint          last_act2;

    // column ranking
    longint          pend_clock;
    int              rank_checked;
    int              rank_urgent;

    // batches of the critical-read test
    bit              mode_seen;
    longint          mode_since;
    int              batch_own;
    longint          batch_first;
    longint          crit_since;
    bit              watch_on;
    int              filler_bank;
    int              bank_span;
    int              cut_run;
    longint          cut_from;
    longint          cut_due;
    longint          cut_set;
    bit              long_flagged;
    int              cut_ends;
    int              long_ends;
    int              hold_cycles;
    int              cases_run;
    int              cut_cases;

    function new(virtual sched_if vif_in, string test_in);
      vif = vif_in;
      test = test_in;
      timing = new();
      timing.draw(test != "stream" && test != "ref_rate" && test != "act_stream" &&
                  test != "second_col" && test != "drop" && !is_tccdl_test(test));
      if (is_tccdl_test(test)) timing.tccdl = test.substr(6, test.len() - 1).atoi();
      if (test == "drop") timing.tccdl = 8;

      // A tRCD of 16 cycles keeps a critical read on its newly opened row long enough for the
      // watermark, a flush or a promoted write to come first.
      if (test == "crit_batch") begin
        timing.trcd = 32;
        if (timing.tras < 40) timing.tras = 40;
        timing.trc = timing.tras + timing.trppb;
      end

      // Short refreshes, so that the channel can fall quiet between them.
      if (test == "timing_load") begin
        timing.trefipb = 400;
        timing.trfcpb = 80;
        timing.trfcab = 160;
        timing.txsr = 170;
        timing.tpbr2pbr = 40;
      end
      pair = (test == "random") ? $urandom_range(0, 1) : 0;
      dev = new(timing, pair);
      policy = (test == "stream" || test == "second_col" || test == "drop" ||
                test == "col_age" || test == "crit_batch") ? 0 :
               (test == "act_stream" || test == "autopre") ? 1 : $urandom_range(0, 2);
      rows_per_bank = (test == "no_pre") ? 4 : (test == "autopre") ? 1 : $urandom_range(1, 4);
      prom_age = (test == "no_pre") ? 120 : 600;
      trace = $test$plusargs("trace");
      cfg_hi = 24;
      cfg_lo = 8;
      cfg_wr_batch = 16;
      cfg_early = 8;
      cfg_rearm = 16;
      // Low watermarks leave few writes at the end of a batch, so that all of them can miss
      // rows that critical reads hold.
      if (test == "crit_batch") begin
        cfg_hi = 16;
        cfg_lo = 2;
        cfg_wr_batch = 12;
      end
      if (test == "early_wr") begin
        cfg_hi = 20;
        cfg_lo = 4;
        cfg_wr_batch = 6;
        cfg_early = 4;
        cfg_rearm = 12;
      end
      rd_rate = $urandom_range(30, 90);
      wr_rate = $urandom_range(10, 60);
      alloc_on = 1;
      order_count = 0;
      drop_clock = -1;
      drop_clear = 0;
      watch_bank = -1;
      watch_pre = -1;
      max_age = 0;
      alloc_pause = (test == "col_age" || test == "crit_batch");
      pend_clock = -100;
      bank_span = 8;
      mode_since = 0;
      batch_first = -1;
      crit_since = -1;
      cut_from = -1;
      cut_due = -1;
      for (int b = 0; b < 16; b++) begin
        model_open[b] = 0;
        model_row[b] = 0;
      end
      for (int i = 0; i < 48; i++) rd[i].vld = 0;
      for (int i = 0; i < 32; i++) wr[i].vld = 0;
    endfunction

    function logic [`PDC_CFG_W-1:0] make_cfg();
      logic [`PDC_CFG_W-1:0] c;
      c = '0;
      c[PDC_CFG_SCHED_WM_WR_HI_MSB:PDC_CFG_SCHED_WM_WR_HI_LSB] = 6'(cfg_hi);
      c[PDC_CFG_SCHED_WM_WR_LO_MSB:PDC_CFG_SCHED_WM_WR_LO_LSB] = 6'(cfg_lo);
      c[PDC_CFG_SCHED_WM_RD_BATCH_MSB:PDC_CFG_SCHED_WM_RD_BATCH_LSB] = 6'd16;
      c[PDC_CFG_SCHED_WM_WR_BATCH_MSB:PDC_CFG_SCHED_WM_WR_BATCH_LSB] = 6'(cfg_wr_batch);
      c[PDC_CFG_SCHED_WM2_EARLY_READS_MSB:PDC_CFG_SCHED_WM2_EARLY_READS_LSB] = 6'(cfg_early);
      c[PDC_CFG_SCHED_WM2_REARM_READS_MSB:PDC_CFG_SCHED_WM2_REARM_READS_LSB] = 6'(cfg_rearm);
      c[PDC_CFG_SCHED_PAGE_POLICY_MSB:PDC_CFG_SCHED_PAGE_POLICY_LSB] = 2'(policy);
      c[PDC_CFG_SCHED_PAGE_ADAPT_MIN_MSB:PDC_CFG_SCHED_PAGE_ADAPT_MIN_LSB] = 8'd4;
      c[PDC_CFG_SCHED_PAGE_ADAPT_MAX_MSB:PDC_CFG_SCHED_PAGE_ADAPT_MAX_LSB] = 8'd64;
      c[PDC_CFG_SCHED_PAGE_ADAPT_STEP_MSB:PDC_CFG_SCHED_PAGE_ADAPT_STEP_LSB] = 4'd4;
      c[PDC_CFG_REF_CTRL_EN_LSB] = 1'b1;
      c[PDC_CFG_REF_CTRL_PB_EN_LSB] = (test != "allbank");
      c[PDC_CFG_REF_CTRL_PAIR_LSB] = pair;
      // The device allows 8 refreshes per bank either way, so the credits stay well inside it.
      c[PDC_CFG_REF_CTRL_POSTPONE_MSB:PDC_CFG_REF_CTRL_POSTPONE_LSB] = pair ? 8'd40 : 8'd80;
      c[PDC_CFG_REF_CTRL_PULLIN_MSB:PDC_CFG_REF_CTRL_PULLIN_LSB] = pair ? 8'd24 : 8'd48;
      c[PDC_CFG_REF_CTRL_AB_THRESH_MSB:PDC_CFG_REF_CTRL_AB_THRESH_LSB] = pair ? 8'd36 : 8'd72;
      c[PDC_CFG_REF_CTRL2_URGENT_MSB:PDC_CFG_REF_CTRL2_URGENT_LSB] = pair ? 8'd24 : 8'd48;
      c[PDC_CFG_REF_CTRL2_ALARM_CODE_MSB:PDC_CFG_REF_CTRL2_ALARM_CODE_LSB] = 3'd6;
      c[PDC_CFG_REF_CTRL2_SEQ_DEBT_MSB:PDC_CFG_REF_CTRL2_SEQ_DEBT_LSB] = 8'd8;
      c[PDC_CFG_REF_RATE_TABLE_MSB:PDC_CFG_REF_RATE_TABLE_LSB] =
        (test == "ref_rate") ? REF_RATE_STEPS : 32'h0;
      return c;
    endfunction

    function void drive_queues();
      logic [47:0] rv;
      logic [31:0] wv;
      for (int i = 0; i < 48; i++) begin
        vif.rdq_vld[i] = rd[i].vld;
        vif.rdq_dep_clr[i] = 1'b1;
        vif.rdq_bank[i*4 +: 4] = 4'(rd[i].bank);
        vif.rdq_row[i*18 +: 18] = 18'(rd[i].row);
        vif.rdq_line[i*5 +: 5] = 5'(rd[i].line);
        vif.rdq_gmask[i*2 +: 2] = 2'(rd[i].gmask);
        vif.rdq_tag[(i*2)*7 +: 7] = 7'(2 * i);
        vif.rdq_tag[(i*2+1)*7 +: 7] = 7'(2 * i + 1);
        vif.rdq_hit[i] = rd[i].vld && rd[i].hit;
        vif.rdq_crit[i] = rd[i].vld && rd[i].crit;
        vif.rdq_prom[i] = rd[i].vld && (cyc - rd[i].born > prom_age);
        vif.rdq_urg[i*2 +: 2] = 2'(rd[i].urg);
        for (int j = 0; j < 48; j++) begin
          vif.rdq_older[i*48 + j] = rd[i].vld && rd[j].vld && (rd[j].order < rd[i].order);
        end
      end
      for (int i = 0; i < 32; i++) begin
        vif.wrq_vld[i] = wr[i].vld;
        vif.wrq_dep_clr[i] = 1'b1;
        vif.wrq_bank[i*4 +: 4] = 4'(wr[i].bank);
        vif.wrq_row[i*18 +: 18] = 18'(wr[i].row);
        vif.wrq_line[i*5 +: 5] = 5'(wr[i].line);
        vif.wrq_gmask[i*2 +: 2] = 2'(wr[i].gmask);
        vif.wrq_hit[i] = wr[i].vld && wr[i].hit;
        vif.wrq_prom[i] = wr[i].vld && (cyc - wr[i].born > prom_age);
        vif.wrq_urg[i*2 +: 2] = 2'(wr[i].urg);
        vif.wrq_full[i*2] = wr[i].full[0];
        vif.wrq_full[i*2+1] = wr[i].full[1];
        vif.wrq_flush[i] = wr[i].vld && wr[i].flush;
        for (int j = 0; j < 32; j++) begin
          vif.wrq_older[i*32 + j] = wr[i].vld && wr[j].vld && (wr[j].order < wr[i].order);
        end
      end
      if (drop_clear) begin
        vif.drop_rd = '0;
        drop_clear = 0;
      end
      rv = vif.rdq_vld;
      wv = vif.wrq_vld;
      vif.rdq_count = 6'($countones(rv));
      vif.wrq_count = 6'($countones(wv));
    endfunction

    function void pick_address(output int bank, output int row, output int line);
      if (test == "act_stream") begin
        // consecutive misses change bank group, and each bank sees a new row on every visit
        bank = ((miss_count % 4) << 2) | ((miss_count / 4) % 4);
        row = 16'h100 + miss_count / 16;
        miss_count++;
      end else if (test == "turn_rows") begin
        // reads and writes never share a row, so every open row belongs to one direction
        bank = $urandom_range(0, 15);
        row = 2 * $urandom_range(0, rows_per_bank - 1) + 7;
      end else if (test == "stream") begin
        bank = stream_banks[$urandom_range(0, stream_banks.size() - 1)];
        row = 5;
      end else if (test == "agecap_stream") begin
        // a stream of hits to one row of bank 0, and now and then a miss behind it
        bank = ($urandom_range(0, 9) == 0) ? 0 : $urandom_range(0, 1) * 4;
        row = ($urandom_range(0, 19) == 0) ? 9 : 5;
      end else if (test == "no_pre") begin
        bank = $urandom_range(0, 3) * 4 + $urandom_range(0, 1);
        row = $urandom_range(0, rows_per_bank - 1) * 1031 + 7;
      end else if (test == "col_age") begin
        // hits pile up in four banks of four groups, mostly on one row each
        bank = 5 * $urandom_range(0, 3);
        row = ($urandom_range(0, 7) == 0) ? 1038 : 7;
      end else if (test == "crit_batch") begin
        // reads take odd rows and writes the even row above, so writes miss the rows that
        // reads hold open
        bank = $urandom_range(0, bank_span - 1);
        row = 2 * $urandom_range(0, 1) + 7;
      end else if (test == "early_wr") begin
        // writes crowd two banks of one group, so that they are often neither open nor ready
        bank = $urandom_range(0, 1);
        row = $urandom_range(0, 3) * 1031 + 7;
      end else begin
        bank = $urandom_range(0, 15);
        row = $urandom_range(0, rows_per_bank - 1) * 1031 + 7;
      end
      line = $urandom_range(0, 31);
    endfunction

    function int pick_gmask();
      if (test == "act_stream" || test == "agecap_stream" || test == "no_pre") return 3;
      case ($urandom_range(0, 3))
        0: return 1;
        1: return 2;
        default: return 3;
      endcase
    endfunction

    // Other entries that hit a row when its last column goes with auto-precharge. Hits count
    // once they have been on the queue state for four cycles, which covers the summary latency.
    function int hits_left(int bank, int row, bit is_wr, int index);
      int left = 0;
      for (int i = 0; i < 48; i++) begin
        if (rd[i].vld && rd[i].hit && rd[i].bank == bank && rd[i].row == row &&
            cyc - rd[i].hit_since >= 4 && !(!is_wr && i == index)) left++;
      end
      for (int i = 0; i < 32; i++) begin
        if (wr[i].vld && wr[i].hit && wr[i].bank == bank && wr[i].row == row &&
            cyc - wr[i].hit_since >= 4 && !(is_wr && i == index)) left++;
      end
      return left;
    endfunction

    // One column command of an entry, checked against the entry, the pending entries and the
    // two-column rules.
    function void column_seen(longint clock, int op, int bank, int col, bit ap, int tag, int widx);
      bit is_wr = (op != PDC_OP_RD);
      int index;
      int gran = col % 2;
      entry_t e;
      bit last;
      if (is_wr) begin
        index = widx;
        e = wr[index];
        sched_log::check(op == (e.full[gran] ? PDC_OP_WR : PDC_OP_MWR),
                         $sformatf("write entry %0d granule %0d sent as op %0d", index, gran, op));
      end else begin
        sched_log::check(tag < 96, $sformatf("read tag %0d names no entry", tag));
        index = tag / 2;
        sched_log::check(tag % 2 == gran, $sformatf("read tag %0d with column %0d", tag, col));
        e = rd[index];
      end
      sched_log::check(e.vld, $sformatf("%s entry %0d column while empty", is_wr ? "write" : "read",
                                        index));
      sched_log::check(e.bank == bank && col / 2 == e.line,
                       $sformatf("%s entry %0d column to bank %0d line %0d",
                                 is_wr ? "write" : "read", index, bank, col / 2));
      sched_log::check(((e.gmask >> gran) & 1) == 1 && ((e.sent >> gran) & 1) == 0,
                       $sformatf("%s entry %0d granule %0d not owed", is_wr ? "write" : "read",
                                 index, gran));
      sched_log::check(gran == 0 || (e.gmask & 1) == 0 || (e.sent & 1) == 1,
                       $sformatf("%s entry %0d granule 1 before 0", is_wr ? "write" : "read",
                                 index));
      sched_log::check(dev.open_row[bank] == e.row,
                       $sformatf("%s entry %0d served from another row", is_wr ? "write" : "read",
                                 index));

      // pending entries: no column of the other direction or of their bank group between
      foreach (pending[p]) begin
        if (pending[p].wr == is_wr && pending[p].index == index) continue;
        sched_log::check(pending[p].wr == is_wr,
                         $sformatf("other direction between the columns of %s entry %0d",
                                   pending[p].wr ? "write" : "read", pending[p].index));
        sched_log::check(pending[p].bank / 4 != bank / 4,
                         $sformatf("column to bank %0d between the columns of %s entry %0d", bank,
                                   pending[p].wr ? "write" : "read", pending[p].index));
      end

      if (test == "col_age") check_column_rank(is_wr, index, gran);
      if (is_wr == vif.mode_wr) begin
        if (batch_own == 0) batch_first = cyc;
        batch_own++;
      end

      e.sent |= 1 << gran;
      last = (e.sent == e.gmask);
      col_count++;
      window_cols++;
      col_log_bank.push_back(bank);
      col_log_clock.push_back(clock);
      col_log_entry.push_back(is_wr ? 100 + index : index);
      col_log_gran.push_back(gran);
      if (!last) begin
        pending_t n;
        sched_log::check(!ap, $sformatf("auto-precharge on the first column of bank %0d", bank));
        e.first_clock = clock;
        n.wr = is_wr;
        n.index = index;
        n.bank = bank;
        n.clock = clock;
        pending.push_back(n);
      end else if (e.gmask == 3) begin
        foreach (pending[p]) begin
          if (pending[p].wr == is_wr && pending[p].index == index) begin
            pending.delete(p);
            break;
          end
        end
        pairs++;
        if (clock - e.first_clock > pair_worst) pair_worst = clock - e.first_clock;
        sched_log::check(clock - e.first_clock >= timing.tccdl,
                         $sformatf("second column %0d nCK after the first", clock - e.first_clock));
      end
      if (ap) begin
        int left = hits_left(bank, e.row, is_wr, index);
        ap_count++;
        sched_log::check(left == 0, $sformatf("auto-precharge to bank %0d with %0d hits left",
                                              bank, left));
      end
      if (last) begin
        if (is_wr) wr_expect[index] = 1;
        else rd_expect[index] = 1;
      end
      if (is_wr) wr[index] = e;
      else rd[index] = e;
    endfunction

    // While an entry waits for its second column, no other command may take its row, change
    // the direction or hand the channel to a sequence.
    function void row_seen(int op, int bank);
      if (pending.size() == 0) return;
      sched_log::check(op inside {PDC_OP_ACT1, PDC_OP_ACT2, PDC_OP_PREPB, PDC_OP_REFPB},
                       $sformatf("op %0d while an entry waits for its second column", op));
      if (op == PDC_OP_PREPB) begin
        foreach (pending[p]) begin
          sched_log::check(pending[p].bank != bank,
                           $sformatf("PREPB to bank %0d between the columns of an entry", bank));
        end
      end
    endfunction

    function void bus_seen();
      for (int ph = 0; ph < 2; ph++) begin
        bit v = ph ? vif.v1 : vif.v0;
        int op = ph ? vif.op1 : vif.op0;
        int bank = ph ? vif.bank1 : vif.bank0;
        int col = ph ? vif.col1 : vif.col0;
        bit ap = ph ? vif.ap1 : vif.ap0;
        int tag = ph ? vif.tag1 : vif.tag0;
        int widx = ph ? vif.widx1 : vif.widx0;
        if (!v) continue;
        if (op inside {PDC_OP_RD, PDC_OP_WR, PDC_OP_MWR}) begin
          column_seen(2 * cyc + ph, op, bank, col, ap, tag, widx);
        end else begin
          sched_log::check(pending.size() == 0 || op != PDC_OP_MRR && op != PDC_OP_CAS,
                           $sformatf("op %0d while an entry waits for its second column", op));
          if (!(op inside {PDC_OP_MRR, PDC_OP_CAS})) row_seen(op, bank);
          if (op == PDC_OP_PREPB && bank == watch_bank && watch_pre < 0) watch_pre = 2 * cyc + ph;
        end
      end
      foreach (pending[p]) begin
        sched_log::check(vif.mode_wr == pending[p].wr,
                         "direction changed between the columns of an entry");
        sched_log::check(2 * cyc - pending[p].clock < 160,
                         $sformatf("second column of bank %0d late", pending[p].bank));
        // a promoted miss to the row that the second column protects
        if (guarded < 1000) begin
          for (int i = 0; i < 48; i++) begin
            if (rd[i].vld && !rd[i].hit && rd[i].bank == pending[p].bank &&
                cyc - rd[i].born > prom_age) guarded++;
          end
          for (int i = 0; i < 32; i++) begin
            if (wr[i].vld && !wr[i].hit && wr[i].bank == pending[p].bank &&
                cyc - wr[i].born > prom_age) guarded++;
          end
        end
      end
    endfunction

    // The pair flag rides on REFpb only, and only in pair mode.
    function void check_ap(bit v, logic [4:0] op, bit ap);
      if (!v) return;
      if (op == PDC_OP_REFPB) begin
        sched_log::check(ap == pair, $sformatf("REFpb pair flag %0b in pair mode %0b", ap, pair));
      end else if (op != PDC_OP_RD && op != PDC_OP_WR && op != PDC_OP_MWR) begin
        sched_log::check(!ap, $sformatf("flag set on op %0d", op));
      end
    endfunction

    // what the scheduler sent in this cycle
    function void observe();
      bit [15:0] closed;
      if (test == "crit_batch") watch_batches();
      if (trace) begin
        if (vif.v0) $display("[%0t] %0d ph0 op %0d bank %0d row %0d col %0d ap %0b", $time, cyc,
                             vif.op0, vif.bank0, vif.row0, vif.col0, vif.ap0);
        if (vif.v1) $display("[%0t] %0d ph1 op %0d bank %0d row %0d col %0d ap %0b", $time, cyc,
                             vif.op1, vif.bank1, vif.row1, vif.col1, vif.ap1);
      end
      dev.cycle(cyc, vif.v0, vif.op0, vif.bank0, vif.row0, vif.ap0,
                vif.v1, vif.op1, vif.bank1, vif.row1, vif.ap1);
      if (vif.col_drop && (vif.drop_rd & vif.gnt_col_rd) != '0) begin
        drop_clock = cyc;
        drop_clear = 1;
      end
      if ((vif.v0 && vif.op0 == PDC_OP_ACT2) || (vif.v1 && vif.op1 == PDC_OP_ACT2)) last_act2 = cyc;
      if (test == "turn_rows") check_turn_rows();
      if (alloc_on && cyc >= 2000) begin
        if (vif.v0 && vif.op0 == PDC_OP_ACT1) act_clock.push_back(2 * cyc);
        if (vif.v1 && vif.op1 == PDC_OP_ACT1) act_clock.push_back(2 * cyc + 1);
        if (vif.v0 && (vif.op0 == PDC_OP_REFPB || vif.op0 == PDC_OP_REFAB)) ref_clock.push_back(2 * cyc);
        if (vif.v1 && (vif.op1 == PDC_OP_REFPB || vif.op1 == PDC_OP_REFAB)) ref_clock.push_back(2 * cyc + 1);
        if (vif.v0 && vif.op0 == PDC_OP_PREPB) window_prepb++;
        if (vif.v1 && vif.op1 == PDC_OP_PREPB) window_prepb++;
      end
      // The scheduler sees the pin a cycle late, so the model does too.
      sched_log::check(vif.dram_reset_n || (!vif.v0 && !vif.v1),
                       "command while the reset pin is low");
      if (reset_seen) dev.pin_reset();
      reset_seen = !vif.dram_reset_n;
      check_ap(vif.v0, vif.op0, vif.ap0);
      check_ap(vif.v1, vif.op1, vif.ap1);

      for (int i = 0; i < 48; i++) rd_expect[i] = 0;
      for (int i = 0; i < 32; i++) wr_expect[i] = 0;
      bus_seen();
      if (pending.size() > 0) pend_clock = cyc;
      if (test == "early_wr") check_batches();
      for (int i = 0; i < 48; i++) begin
        sched_log::check(vif.sch_rd_issue[i] == rd_expect[i],
                         $sformatf("read entry %0d issue report %0b, last column %0b", i,
                                   vif.sch_rd_issue[i], rd_expect[i]));
        if (rd_expect[i]) begin
          if (cyc - rd[i].born > max_age) max_age = cyc - rd[i].born;
          if (rd[i].crit && cyc - rd[i].born > crit_worst) crit_worst = cyc - rd[i].born;
          rd[i].vld = 0;
          rd_issued++;
          reads_since_early++;
        end
      end
      for (int i = 0; i < 32; i++) begin
        sched_log::check(vif.sch_wr_issue[i] == wr_expect[i],
                         $sformatf("write entry %0d issue report %0b, last column %0b", i,
                                   vif.sch_wr_issue[i], wr_expect[i]));
        if (wr_expect[i]) begin
          if (cyc - wr[i].born > max_age) max_age = cyc - wr[i].born;
          wr[i].vld = 0;
          wr_issued++;
        end
      end

      // row-hit bits: clear the cycle after a close, set two cycles after an ACT
      closed = '0;
      if (vif.sch_pre_valid) begin
        if (vif.sch_pre_all) closed = '1;
        else closed[vif.sch_pre_bank] = 1'b1;
      end
      for (int i = 0; i < 48; i++) begin
        bit hit = model_open[rd[i].bank] && (model_row[rd[i].bank] == rd[i].row) &&
                  !closed[rd[i].bank];
        if (hit && !rd[i].hit) rd[i].hit_since = cyc;
        rd[i].hit = hit;
      end
      for (int i = 0; i < 32; i++) begin
        bit hit = model_open[wr[i].bank] && (model_row[wr[i].bank] == wr[i].row) &&
                  !closed[wr[i].bank];
        if (hit && !wr[i].hit) wr[i].hit_since = cyc;
        wr[i].hit = hit;
      end
      for (int b = 0; b < 16; b++) begin
        if (closed[b]) model_open[b] = 0;
      end
      if (vif.sch_act_valid) begin
        model_open[vif.sch_act_bank] = 1;
        model_row[vif.sch_act_bank] = vif.sch_act_row;
      end

      // the checker's own open-row view must match what the queues are told
      for (int b = 0; b < 16; b++) begin
        sched_log::check(model_open[b] == dev.open[b],
                         $sformatf("bank %0d open state reported wrongly", b));
      end
    endfunction

    function void allocate();
      int slot;
      int bank;
      int row;
      int line;
      if (!alloc_on || alloc_pause || test == "second_col" || test == "drop") return;
      if ($urandom_range(0, 99) < rd_rate) begin
        slot = -1;
        for (int i = 0; i < 48; i++) begin
          if (!rd[i].vld && !vif.sch_rd_issue[i] && slot < 0 && $urandom_range(0, 3) == 0) slot = i;
        end
        if (slot >= 0) begin
          pick_address(bank, row, line);
          if (test == "early_wr") begin
            bank = $urandom_range(4, 15);
            row = 3;
          end
          rd[slot].vld = 1;
          rd[slot].bank = bank;
          rd[slot].row = row;
          rd[slot].line = line;
          rd[slot].gmask = pick_gmask();
          rd[slot].sent = 0;
          rd[slot].urg = (test == "act_stream") ? 0 : $urandom_range(0, 3);
          rd[slot].crit = (test != "act_stream" && test != "col_age") &&
                          ($urandom_range(0, 99) < ((test == "crit_batch") ? 15 : 3));
          rd[slot].full = '{1, 1};
          rd[slot].flush = 0;
          rd[slot].born = cyc;
          rd[slot].order = order_count++;
          rd[slot].hit = 0;
        end
      end
      if (test != "stream" && test != "act_stream" && $urandom_range(0, 99) < wr_rate) begin
        slot = -1;
        for (int i = 0; i < 32; i++) begin
          if (!wr[i].vld && !vif.sch_wr_issue[i] && slot < 0 && $urandom_range(0, 3) == 0) slot = i;
        end
        if (slot >= 0) begin
          pick_address(bank, row, line);
          if (test == "turn_rows" || test == "crit_batch") row++;
          wr[slot].vld = 1;
          wr[slot].bank = bank;
          wr[slot].row = row;
          wr[slot].line = line;
          wr[slot].gmask = pick_gmask();
          wr[slot].sent = 0;
          wr[slot].urg = $urandom_range(0, 3);
          wr[slot].crit = 0;
          wr[slot].full[0] = $urandom_range(0, 3) != 0;
          wr[slot].full[1] = $urandom_range(0, 3) != 0;
          wr[slot].flush = (test == "early_wr") && ($urandom_range(0, 199) == 0);
          if (wr[slot].flush) flush_clock = cyc;
          wr[slot].born = cyc;
          wr[slot].order = order_count++;
          wr[slot].hit = 0;
        end
      end
    endfunction

    // Every ACT1 of the steady state goes at the first clock that tRRD and tFAW allow after the
    // ACT1s before it, and every row is closed by auto-precharge. ACT1s near a refresh are left
    // out, because the refresh holds the row slot and tPBR2ACT for reasons of its own.
    function void check_act_stream();
      int checked = 0;
      int late = 0;
      for (int i = 4; i < act_clock.size(); i++) begin
        longint expected = act_clock[i-1] + timing.trrd;
        bit near_refresh = 0;
        if (act_clock[i-4] + timing.tfaw > expected) expected = act_clock[i-4] + timing.tfaw;
        foreach (ref_clock[r]) begin
          if (ref_clock[r] > act_clock[i-4] - timing.tpbr2act && ref_clock[r] < act_clock[i])
            near_refresh = 1;
        end
        if (near_refresh) continue;
        checked++;
        sched_log::check(act_clock[i] >= expected,
                         $sformatf("ACT1 at clock %0d before %0d", act_clock[i], expected));
        if (act_clock[i] > expected) begin
          late++;
          if (late <= 5) $display("late ACT1 at clock %0d, expected %0d", act_clock[i], expected);
        end
      end
      $display("ACT1 %0d, checked %0d, late %0d, PREPB %0d", act_clock.size(), checked, late,
               window_prepb);
      sched_log::check(checked > act_clock.size() / 2, "too few ACT1s away from refresh");
      sched_log::check(late == 0, $sformatf("%0d ACT1s later than tRRD and tFAW allow", late));
      sched_log::check(window_prepb == 0, $sformatf("%0d rows closed by PREPB", window_prepb));
    endfunction

    // At every ACT1 of the direction that is not being served, fewer than AHEAD_ROWS rows of
    // that direction may be open, not counting those activated too recently for the scheduler
    // to see. Rows count when they are open and a queued entry of that direction hits them.
    // Reads use odd rows and writes even ones, and the mode is taken from the scheduler only
    // where it held for the three cycles from candidacy to the slot.
    function void check_turn_rows();
      bit mode_wr;
      mode_wr = mode_history[0];
      mode_history[2] = mode_history[1];
      mode_history[1] = mode_history[0];
      mode_history[0] = vif.mode_wr;
      if (mode_history[2] == mode_wr && mode_history[1] == mode_wr) begin
        if (vif.v0 && vif.op0 == PDC_OP_ACT1) turn_act(vif.bank0, vif.row0, mode_wr);
        if (vif.v1 && vif.op1 == PDC_OP_ACT1) turn_act(vif.bank1, vif.row1, mode_wr);
      end
      if (vif.v0 && vif.op0 == PDC_OP_ACT1) act1_cycle[vif.bank0] = cyc;
      if (vif.v1 && vif.op1 == PDC_OP_ACT1) act1_cycle[vif.bank1] = cyc;
    endfunction

    function void turn_act(int bank, int row, bit mode_wr);
      bit [15:0] open_rows;
      bit [15:0] seen_rows;
      int next = (row % 2 == 1) ? 0 : 1;
      if (next == (mode_wr ? 1 : 0)) return;
      open_rows = '0;
      if (next == 0) begin
        for (int i = 0; i < 48; i++)
          if (rd[i].vld && dev.open[rd[i].bank] && dev.open_row[rd[i].bank] == rd[i].row)
            open_rows[rd[i].bank] = 1;
      end else begin
        for (int i = 0; i < 32; i++)
          if (wr[i].vld && dev.open[wr[i].bank] && dev.open_row[wr[i].bank] == wr[i].row)
            open_rows[wr[i].bank] = 1;
      end
      open_rows[bank] = 0;
      seen_rows = open_rows;
      foreach (act1_cycle[b])
        if (cyc - act1_cycle[b] <= AHEAD_UNSEEN) seen_rows[b] = 0;
      if ($countones(open_rows) + 1 > ahead_worst[next])
        ahead_worst[next] = $countones(open_rows) + 1;
      sched_log::check($countones(seen_rows) < AHEAD_ROWS,
                       $sformatf("ACT1 to bank %0d with %0d rows open ahead of the %s, limit %0d",
                                 bank, $countones(seen_rows), next == 0 ? "reads" : "writes",
                                 AHEAD_ROWS));
    endfunction

    // Write batches that end early, with the rules around them: the minimum batch, no flush
    // waiting, enough reads queued, and no write batch from the high watermark again before
    // the programmed reads have issued.
    function void check_batches();
      int writes = 0;
      int reads = 0;
      bit flushed = 0;
      bit flush_any = 0;
      bit forced = 0;
      foreach (wr[i]) begin
        if (wr[i].vld) writes++;
        if (wr[i].vld && wr[i].flush && cyc - wr[i].born > 3) flushed = 1;
        if (wr[i].vld && wr[i].flush) flush_any = 1;
        if (wr[i].vld && cyc - wr[i].born > prom_age - 4) forced = 1;
      end
      foreach (rd[i]) begin
        if (rd[i].vld) reads++;
        if (rd[i].vld && (rd[i].crit || cyc - rd[i].born > prom_age - 4)) forced = 1;
      end
      if (last_mode && !vif.mode_wr && writes > cfg_lo + 2 && !forced) begin
        early_ends++;
        sched_log::check(batch_cols + 2 >= cfg_wr_batch,
                         $sformatf("write batch ended early after %0d columns", batch_cols));
        sched_log::check(!flushed, "write batch ended early with a flush waiting");
        sched_log::check(reads + 2 >= cfg_early,
                         $sformatf("write batch ended early with %0d reads queued", reads));
        after_early = 1;
        reads_since_early = 0;
      end
      if (!last_mode && vif.mode_wr && after_early) begin
        if (reads_since_early + 2 < cfg_rearm) begin
          sched_log::check(flush_any || forced || reads == 0,
                           $sformatf("write batch after %0d reads (%0d, %0d queued)",
                                     reads_since_early, reads, writes));
        end else begin
          rearm_starts++;
        end
        after_early = 0;
      end
      if (last_mode != vif.mode_wr) batch_cols = 0;
      else batch_cols += (vif.v0 && vif.op0 inside {PDC_OP_WR, PDC_OP_MWR}) +
                         (vif.v1 && vif.op1 inside {PDC_OP_WR, PDC_OP_MWR});
      last_mode = vif.mode_wr;
    endfunction

    // one read entry of the directed test, with its hit bit set at once as the queue does
    function void put_read(int slot, int bank, int row, int line, int gmask, bit crit = 0);
      rd[slot].vld = 1;
      rd[slot].bank = bank;
      rd[slot].row = row;
      rd[slot].line = line;
      rd[slot].gmask = gmask;
      rd[slot].sent = 0;
      rd[slot].urg = 0;
      rd[slot].crit = crit;
      rd[slot].full = '{1, 1};
      rd[slot].flush = 0;
      rd[slot].born = cyc;
      rd[slot].order = order_count++;
      rd[slot].hit = model_open[bank] && model_row[bank] == row;
      rd[slot].hit_since = cyc - 4;
    endfunction

    // Second column priority. Rows are opened in banks 0 and 1 (group 0) and 4 (group 1). Then
    // A (bank 0, two granules), E (bank 1) and B (bank 4) are queued in one cycle, oldest first.
    // A's first column goes, then B of the other group, then A's second at tCCD_L, then E.
    task run_second_col();
      wait_cycles(20);
      put_read(0, 0, 5, 1, 1);
      put_read(1, 1, 5, 2, 1);
      put_read(2, 4, 5, 3, 1);
      while (rd[0].vld || rd[1].vld || rd[2].vld) wait_cycles(1);
      wait_cycles(10);
      col_log_entry.delete();
      col_log_clock.delete();
      col_log_bank.delete();
      col_log_gran.delete();
      put_read(3, 0, 5, 4, 3);
      put_read(4, 1, 5, 5, 1);
      put_read(5, 4, 5, 6, 1);
      while (!queues_empty()) wait_cycles(1);
      sched_log::check(col_log_entry.size() == 4, $sformatf("%0d columns", col_log_entry.size()));
      if (col_log_entry.size() == 4) begin
        $display("columns: entry %0d.%0d at %0d, %0d.%0d at %0d, %0d.%0d at %0d, %0d.%0d at %0d",
                 col_log_entry[0], col_log_gran[0], col_log_clock[0], col_log_entry[1],
                 col_log_gran[1], col_log_clock[1], col_log_entry[2], col_log_gran[2],
                 col_log_clock[2], col_log_entry[3], col_log_gran[3], col_log_clock[3]);
        sched_log::check(col_log_entry[0] == 3 && col_log_gran[0] == 0, "A's first column first");
        sched_log::check(col_log_entry[1] == 5, "B of the other group between");
        sched_log::check(col_log_entry[2] == 3 && col_log_gran[2] == 1, "A's second column third");
        sched_log::check(col_log_entry[3] == 4, "E of A's group last");
        sched_log::check(col_log_clock[2] - col_log_clock[0] == timing.tccdl,
                         $sformatf("second column %0d nCK after the first, tCCD_L %0d",
                                   col_log_clock[2] - col_log_clock[0], timing.tccdl));
      end
      alloc_on = 0;
    endtask

    // cycle of the column of read entry index in the column log, or -1
    function longint column_cycle(int index);
      foreach (col_log_entry[i]) begin
        if (col_log_entry[i] == index) return col_log_clock[i] / 2;
      end
      return -1;
    endfunction

    function void clear_col_log();
      col_log_entry.delete();
      col_log_clock.delete();
      col_log_bank.delete();
      col_log_gran.delete();
    endfunction

    // Grants dropped at issue. The bench drops the next column grant of one read entry through
    // the column wait of the issue stage, and the drop must hold back nothing but that grant.
    // Rows are open in banks 0 and 1 (group 0) and 8, and tCCD_L is 8 nCK, so that a load or a
    // mask left over from the dropped column would still block its group. The entry itself
    // goes again three cycles after the drop, and a younger entry of its group two cycles after
    // it. Behind a critical miss of bank 8, two critical hits must go before the miss closes
    // the row, although the first hit is dropped once.
    task drop_read(int slot);
      drop_clock = -1;
      vif.drop_rd = '0;
      vif.drop_rd[slot] = 1'b1;
    endtask

    task run_drop();
      longint went;
      int     served;

      // open rows
      wait_cycles(20);
      put_read(0, 0, 5, 1, 1);
      put_read(1, 1, 5, 2, 1);
      put_read(2, 8, 5, 3, 1);
      while (!queues_empty()) wait_cycles(1);
      wait_cycles(20);

      // the dropped entry alone
      clear_col_log();
      drop_read(0);
      put_read(0, 0, 5, 4, 1);
      while (!queues_empty()) wait_cycles(1);
      went = column_cycle(0);
      $display("drop at cycle %0d, the entry again at %0d", drop_clock, went);
      sched_log::check(drop_clock >= 0, "the first grant was not dropped");
      sched_log::check(went >= 0 && went - drop_clock <= 3,
                       $sformatf("dropped entry sent %0d cycles after the drop",
                                 went - drop_clock));
      wait_cycles(20);

      // a younger entry of the same group
      clear_col_log();
      drop_read(1);
      put_read(1, 0, 5, 5, 1);
      put_read(2, 1, 5, 6, 1);
      while (!queues_empty()) wait_cycles(1);
      went = column_cycle(2);
      $display("drop at cycle %0d, the younger entry at %0d", drop_clock, went);
      sched_log::check(drop_clock >= 0, "the older grant was not dropped");
      sched_log::check(went >= 0 && went - drop_clock <= 2,
                       $sformatf("younger entry of the group sent %0d cycles after the drop",
                                 went - drop_clock));
      wait_cycles(20);

      // critical hits behind a critical miss
      clear_col_log();
      watch_bank = 8;
      watch_pre = -1;
      drop_read(3);
      for (int i = 3; i < 7; i++) put_read(i, 8, 5, 4 + i, 1, 1);
      put_read(7, 8, 9, 11, 1, 1);
      while (!queues_empty()) wait_cycles(1);
      served = 0;
      foreach (col_log_entry[i]) begin
        if (col_log_entry[i] inside {[3:6]} && col_log_clock[i] < watch_pre) served++;
      end
      $display("drop at cycle %0d, hits before the close %0d, close at clock %0d", drop_clock,
               served, watch_pre);
      sched_log::check(drop_clock >= 0, "the first hit was not dropped");
      sched_log::check(watch_pre >= 0, "the critical miss never closed the row");
      sched_log::check(served >= 2 && served <= 3,
                       $sformatf("%0d hits went before the critical miss closed the row", served));
      watch_bank = -1;
      alloc_on = 0;
    endtask

    // first cycle in which the queues showed an entry as a row hit
    function longint visible_since(entry_t e);
      return (e.hit_since > e.born) ? e.hit_since : e.born;
    endfunction

    function int first_granule(entry_t e);
      return ((e.gmask & 1) != 0 && (e.sent & 1) == 0) ? 0 : 1;
    endfunction

    // Column ranking among plain hits. Hits of one bank and direction are ready together, so
    // any of them that the queues have shown for at least as long as the granted entry was a
    // live candidate beside it, and the oldest must win whatever the urgencies. A write that
    // sends an MWR may wait for tCCDMW where a WR does not, so it is compared only with MWRs.
    // Decisions within six cycles of a pending entry are left out, because a pending entry
    // holds its group and, with a change of direction wanted, every first column.
    function void check_column_rank(bit is_wr, int index, int gran);
      entry_t granted = is_wr ? wr[index] : rd[index];
      longint shown = visible_since(granted);
      int     size = is_wr ? 32 : 48;
      int     oldest = index;
      int     top_urg = granted.urg;
      bit     mixed = 0;
      string  kind = is_wr ? "write" : "read";
      if (pending.size() > 0 || cyc - pend_clock <= 6 || granted.sent != 0 || granted.crit ||
          cyc - granted.born > prom_age - 4) return;
      for (int i = 0; i < size; i++) begin
        entry_t e = is_wr ? wr[i] : rd[i];
        if (i == index || !e.vld || !e.hit || e.bank != granted.bank || e.row != granted.row)
          continue;
        if (e.sent != 0 || e.crit || cyc - e.born > prom_age - 4 || visible_since(e) > shown)
          continue;
        if (is_wr && !e.full[first_granule(e)] && granted.full[gran]) continue;
        if (e.urg != granted.urg) mixed = 1;
        if (e.urg > top_urg) top_urg = e.urg;
        if (e.order < (is_wr ? wr[oldest].order : rd[oldest].order)) oldest = i;
      end
      if (!mixed) return;

      rank_checked++;
      if (top_urg != (is_wr ? wr[oldest].urg : rd[oldest].urg)) rank_urgent++;
      sched_log::check(oldest == index,
                       $sformatf({"%s entry %0d of urgency %0d went ahead of entry %0d of urgency ",
                                  "%0d, older, in bank %0d"}, kind, index, granted.urg, oldest,
                                 is_wr ? wr[oldest].urg : rd[oldest].urg, granted.bank));
    endfunction

    // Ranking against a known order. Four reads to the open row of bank 0 come in one cycle
    // with urgencies 0 to 3, the oldest lowest, and must go oldest first.
    task run_col_age();
      wait_cycles(20);
      put_read(0, 0, 5, 1, 1);
      while (!queues_empty()) wait_cycles(1);
      wait_cycles(10);
      clear_col_log();
      for (int i = 0; i < 4; i++) begin
        put_read(i + 1, 0, 5, 2 + i, 1);
        rd[i + 1].urg = i;
      end
      while (!queues_empty()) wait_cycles(1);
      sched_log::check(col_log_entry.size() == 4, $sformatf("%0d columns", col_log_entry.size()));
      if (col_log_entry.size() == 4) begin
        $display("columns of urgencies 0 to 3: entries %0d, %0d, %0d, %0d", col_log_entry[0],
                 col_log_entry[1], col_log_entry[2], col_log_entry[3]);
        for (int i = 0; i < 4; i++) begin
          sched_log::check(col_log_entry[i] == i + 1,
                           $sformatf("column %0d went to entry %0d, expected %0d (oldest first)",
                                     i, col_log_entry[i], i + 1));
        end
      end
      alloc_pause = 0;
    endtask

    // A write misses a held row when its bank is open at another row that a queued critical
    // read hits, and the read has been visible long enough for the summary to hold the row.
    function bit misses_held_row(int w);
      if (!model_open[wr[w].bank] || model_row[wr[w].bank] == wr[w].row) return 0;
      foreach (rd[r]) begin
        if (rd[r].vld && rd[r].crit && rd[r].hit && rd[r].bank == wr[w].bank &&
            cyc - visible_since(rd[r]) >= 4) return 1;
      end
      return 0;
    endfunction

    // at least one write queued, and every one of them misses a held row
    function bit writes_all_held();
      int writes = 0;
      foreach (wr[w]) begin
        if (!wr[w].vld) continue;
        if (!misses_held_row(w)) return 0;
        writes++;
      end
      return writes > 0;
    endfunction

    // A write batch must end at once when every queued write misses a held row. Promoted
    // writes count like the others, since their forced close spares the held row too, but a
    // flush keeps the batch going.
    function bit cut_wanted();
      if (pending.size() > 0 || flush_queued()) return 0;
      return writes_all_held();
    endfunction

    function bit write_promoted();
      foreach (wr[w]) if (wr[w].vld && cyc - wr[w].born > prom_age - 4) return 1;
      return 0;
    endfunction

    function bit write_since(longint clock);
      foreach (wr[w]) if (wr[w].vld && wr[w].born >= clock) return 1;
      return 0;
    endfunction

    // a critical read on its open row for four cycles, long enough for the registered hold
    function int held_read();
      foreach (rd[r]) begin
        if (rd[r].vld && rd[r].crit && rd[r].hit && cyc - visible_since(rd[r]) >= 4) return r;
      end
      return -1;
    endfunction

    // A read past tRCD on its open row, in a read batch past tWTR, so the reads are not blocked.
    function bit read_ready();
      if (cyc - mode_since < timing.twtrl / 2 + 4) return 0;
      foreach (rd[r]) begin
        if (rd[r].vld && rd[r].hit && 2 * cyc - dev.act2[rd[r].bank] >= timing.trcd + 8) return 1;
      end
      return 0;
    endfunction

    function int write_count();
      int n = 0;
      foreach (wr[w]) if (wr[w].vld) n++;
      return n;
    endfunction

    function bit flush_queued();
      foreach (wr[w]) if (wr[w].vld && wr[w].flush) return 1;
      return 0;
    endfunction

    // Batch rules of critical reads, on the queue state that the scheduler sees in this cycle.
    // The batch direction is that of the issue stage, so the bounds below count from the
    // queues through the summary registers and the mode register to the slots.
    function void watch_batches();
      bit cut;
      int held = held_read();
      bit hold = !mode_seen && held >= 0 && !write_promoted() && read_ready();

      // batch bookkeeping, and no read batch end while a critical read holds its row
      if (watch_on && hold && (write_count() >= cfg_hi || flush_queued())) hold_cycles++;
      if (vif.mode_wr != mode_seen) begin
        if (vif.mode_wr && hold) begin
          sched_log::check(!watch_on,
                           $sformatf("read batch ended, critical read %0d on bank %0d since %0d",
                                     held, rd[held].bank, visible_since(rd[held])));
        end
        if (watch_on && !vif.mode_wr && crit_since >= 0 && batch_first >= 0 &&
            batch_own < cfg_wr_batch && cyc - mode_since >= 4 * cfg_wr_batch - 1) long_ends++;
        if (trace) $display("%0d mode %0d", cyc, vif.mode_wr);
        mode_seen = vif.mode_wr;
        mode_since = cyc;
        batch_own = 0;
        batch_first = -1;
        long_flagged = 0;
      end

      if (queue_has_crit()) begin
        if (crit_since < 0) crit_since = cyc;
      end else begin
        crit_since = -1;
      end

      // A batch whose writes all miss held rows for three cycles ends within seven cycles of
      // the first: up to three for the queue state to reach the mode unit, then the cut flag,
      // mode and issue registers. A condition that lasts less may never reach the mode unit,
      // and a write that comes in the first three cycles may lift it before the mode unit has
      // seen it, so the batch may then go on.
      cut = vif.mode_wr && cut_wanted();
      if (!cut) cut_run = 0;
      else if (cut_run++ == 0) cut_from = cyc;
      if (cut_due < 0 && cut_run == 3) begin
        cut_due = cut_from + 7;
        cut_set = cut_from;
      end
      if (cut_due >= 0) begin
        if (!vif.mode_wr) begin
          if (watch_on) cut_ends++;
          cut_due = -1;
        end else if (!cut && cyc - cut_set < 3 && write_since(cut_set)) begin
          cut_due = -1;
        end else if (cyc >= cut_due) begin
          sched_log::check(!watch_on,
                           $sformatf("write batch on %0d cycles after all writes missed held rows",
                                     cyc - cut_from));
          cut_due = -1;
        end
      end

      // A batch that has sent a write and run 4 * WR_BATCH cycles ends within four cycles of
      // that, of its first write or of the critical read, and of the last pending entry,
      // because the direction never changes between the two columns of an entry.
      if (vif.mode_wr && !long_flagged && watch_on && batch_first >= 0 && crit_since >= 0) begin
        longint due = mode_since + 4 * cfg_wr_batch;
        if (batch_first + 1 > due) due = batch_first + 1;
        if (crit_since > due) due = crit_since;
        if (pend_clock > due) due = pend_clock;
        if (cyc >= due + 4) begin
          sched_log::check(0, $sformatf("write batch of cycle %0d on, critical read since %0d",
                                        mode_since, crit_since));
          long_flagged = 1;
        end
      end
    endfunction

    function bit queue_has_crit();
      foreach (rd[r]) if (rd[r].vld && rd[r].crit) return 1;
      return 0;
    endfunction

    function int free_read();
      for (int i = 0; i < 48; i++) if (!rd[i].vld && !vif.sch_rd_issue[i]) return i;
      return -1;
    endfunction

    function int free_write();
      for (int i = 0; i < 32; i++) if (!wr[i].vld && !vif.sch_wr_issue[i]) return i;
      return -1;
    endfunction

    // one write entry of the directed cases, age in cycles
    function void put_write(int bank, int row, int line, bit flush = 0, int age = 0);
      int slot = free_write();
      wr[slot].vld = 1;
      wr[slot].bank = bank;
      wr[slot].row = row;
      wr[slot].line = line;
      wr[slot].gmask = 1;
      wr[slot].sent = 0;
      wr[slot].urg = 0;
      wr[slot].crit = 0;
      wr[slot].full = '{1, 1};
      wr[slot].flush = flush;
      wr[slot].born = cyc - age;
      wr[slot].order = order_count++;
      wr[slot].hit = model_open[bank] && model_row[bank] == row;
      wr[slot].hit_since = cyc - 4;
    endfunction

    // Reads to the open rows of banks 4 and 9 keep a read batch going, three of them queued.
    function void top_up_reads();
      int queued = 0;
      foreach (rd[r]) if (rd[r].vld && !rd[r].crit) queued++;
      if (queued < 3) begin
        put_read(free_read(), filler_bank, 5, $urandom_range(0, 31), 1);
        filler_bank = (filler_bank == 4) ? 9 : 4;
      end
    endfunction

    task wait_empty(int limit, string what);
      int n = 0;
      while (!queues_empty() && n++ < limit) wait_cycles(1);
      sched_log::check(queues_empty(),
                       $sformatf("%s: queues not empty after %0d cycles", what, limit));
    endtask

    // A row to miss in bank 0, whatever is open there.
    function int miss_row();
      return model_open[0] ? model_row[0] + 2 : 7;
    endfunction

    // Held row. A read opens the row, and row misses to another bank (the runners) start a write
    // batch. A critical read to the open row and then row misses to its bank come, so once the
    // runners have gone every write misses the held row, and the batch must end within the cut
    // bound of watch_batches (seven cycles from the first cycle of the condition). The first
    // of the misses is promoted from the start when promoted is set, which must not keep the
    // batch going.
    task crit_case_cut(string name, int bank, int row, int runner_bank, int runners, int misses,
                       bit promoted = 0);
      int     runner_row;
      int     crit;
      int     n;
      longint start;
      longint crit_at;
      longint from;
      longint first;
      longint expected;
      longint long_due;
      longint ended;
      put_read(free_read(), bank, row, 1, 1);
      wait_empty(400, name);
      wait_cycles(10);
      // Runners that hit would be gone before the critical read comes, so they miss.
      runner_row = model_open[runner_bank] ? model_row[runner_bank] + 2 : 3;
      for (int i = 0; i < runners; i++) put_write(runner_bank, runner_row, i);
      n = 0;
      while (!mode_seen && n++ < 100) wait_cycles(1);
      sched_log::check(mode_seen, $sformatf("%s: no write batch for the writes to bank %0d", name,
                                            runner_bank));
      start = mode_since;
      crit = free_read();
      put_read(crit, bank, row, 2, 1, 1);
      crit_at = cyc;
      sched_log::check(rd[crit].hit,
                       $sformatf("%s: bank %0d row %0d closed before the critical read", name,
                                 bank, row));

      // The hold reaches the page unit through the summary, so the misses come later.
      wait_cycles(4);
      for (int i = 0; i < misses; i++) begin
        put_write(bank, row + 1, 4 + i, 0, (promoted && i == 0) ? prom_age + 2 : 0);
      end
      from = -1;
      first = -1;
      ended = -1;
      n = 0;
      while (ended < 0 && n++ < 400) begin
        wait_cycles(1);
        if (from < 0 && cut_run > 0 && batch_first >= 0) from = cut_from;
        if (!mode_seen) ended = mode_since;
        else if (first < 0) first = batch_first;
      end

      // A refresh can hold the runners back until the long rule ends the batch first.
      expected = (from >= 0) ? from + 7 : cyc + 1000;
      long_due = start + 4 * cfg_wr_batch;
      if (first + 1 > long_due) long_due = first + 1;
      if (crit_at + 1 > long_due) long_due = crit_at + 1;
      if (first >= 0 && long_due + 4 < expected) expected = long_due + 4;
      if (promoted) name = {name, ", one miss promoted"};
      $display("%s: batch of cycle %0d, writes all miss the held row from cycle %0d, ended at %0d",
               name, start, from, ended);
      sched_log::check(from >= 0 || first >= 0,
                       $sformatf("%s: the writes never all missed the held row", name));
      sched_log::check(ended >= 0 && ended <= expected,
                       $sformatf("%s: write batch end expected by cycle %0d, seen at %0d", name,
                                 expected, ended));
      if (from >= 0 && ended >= 0 && ended <= from + 7) cut_cases++;
      wait_empty(2000, name);
      cases_run++;
    endtask

    // Reads to open rows keep a read batch going past its minimum.
    task read_batch_past_minimum(string name);
      int n = 0;
      while ((mode_seen || batch_own < 20) && n++ < 600) begin
        top_up_reads();
        wait_cycles(1);
      end
      sched_log::check(!mode_seen && batch_own >= 20,
                       $sformatf("%s: read batch at %0d reads", name, batch_own));
    endtask

    // A critical read to bank 0 is activated in the read batch, and four cycles pass after its
    // hit shows, so that the registered hold has seen it.
    task open_critical(string name, int row, output int crit);
      int n = 0;
      crit = free_read();
      put_read(crit, 0, row, 9, 1, 1);
      while (!rd[crit].hit && n++ < 200) begin
        top_up_reads();
        wait_cycles(1);
      end
      repeat (4) begin
        top_up_reads();
        wait_cycles(1);
      end
      sched_log::check(rd[crit].vld && rd[crit].hit && !mode_seen,
                       $sformatf("%s: critical read gone or batch ended before the trigger", name));
    endtask

    // Read batch hold. Reads to open rows keep a read batch going past its minimum while
    // writes wait below the watermark, and a critical read to another row of bank 0 is
    // activated. Four cycles after its hit shows, so that the registered hold has seen it,
    // comes the trigger: the write that reaches WR_HI (kind 0), a flushed write (kind 1) or a
    // promoted write (kind 2). The first two must not end the batch before the critical read's
    // column, and then must end it within eight cycles, which covers the registered hold and
    // the summary, mode and issue registers. The promoted write must end it within six, its
    // flag coming straight from the queue.
    task crit_case_hold(int kind);
      string  name;
      int     crit;
      int     n;
      longint trigger;
      longint went;
      longint ended;
      name = (kind == 0) ? "watermark case" : (kind == 1) ? "flush case" : "promoted write case";
      read_batch_past_minimum(name);
      for (int i = 0; i < ((kind == 0) ? cfg_hi - 1 : cfg_lo); i++) put_write(12, 3, i);
      repeat (4) begin
        top_up_reads();
        wait_cycles(1);
      end
      sched_log::check(!mode_seen, $sformatf("%s: write batch below the watermark", name));
      open_critical(name, miss_row(), crit);
      if (kind == 2) put_write(12, 3, 30, 0, prom_age + 2);
      else put_write(12, 3, 30, kind == 1);
      trigger = cyc;
      went = -1;
      ended = -1;
      n = 0;
      while (ended < 0 && n++ < 300) begin
        if (went < 0) top_up_reads();
        wait_cycles(1);
        if (went < 0 && !rd[crit].vld) went = cyc;
        if (mode_seen) ended = mode_since;
      end
      $display("%s: trigger at cycle %0d, critical read sent at %0d, read batch ended at %0d",
               name, trigger, went, ended);
      if (kind == 2) begin
        sched_log::check(ended >= 0 && ended <= trigger + 6,
                         $sformatf("%s: read batch end expected by cycle %0d, seen at %0d", name,
                                   trigger + 6, ended));
      end else begin
        if (went < 0 || (ended >= 0 && ended < went)) begin
          sched_log::check(0, $sformatf({"%s: read batch ended at cycle %0d with the critical ",
                                         "read on its row, expected no end before its column"},
                                        name, ended));
        end else begin
          sched_log::check(ended >= 0 && ended <= went + 8,
                           $sformatf("%s: read batch end expected by cycle %0d, seen at %0d",
                                     name, went + 8, ended));
        end
      end
      wait_empty(2000, name);
      cases_run++;
    endtask

    // Long batch. Six writes to six rows of bank 2 make a write batch of row misses, and a
    // critical read to bank 10 comes four cycles in. The batch must end 4 * WR_BATCH cycles
    // after it started, once it has sent a write, give or take the counter's start (one cycle
    // early) and the long flag, mode and issue registers (four late).
    task crit_case_long();
      int     n;
      longint start;
      longint arrived;
      longint expected;
      longint first;
      longint ended;
      put_read(free_read(), 4, 5, 3, 1);
      wait_empty(400, "long case");
      wait_cycles(10);
      for (int i = 0; i < 6; i++) put_write(2, 3 + 2 * i, i);
      n = 0;
      while (!mode_seen && n++ < 100) wait_cycles(1);
      sched_log::check(mode_seen, "long case: no write batch");
      start = mode_since;
      wait_cycles(4);
      put_read(free_read(), 10, 3, 1, 1, 1);
      arrived = cyc;
      ended = -1;
      first = -1;
      n = 0;
      while (ended < 0 && n++ < 1000) begin
        wait_cycles(1);
        if (!mode_seen) ended = mode_since;
        else if (first < 0) first = batch_first;
      end
      expected = start + 4 * cfg_wr_batch;
      if (first + 1 > expected) expected = first + 1;
      if (arrived + 1 > expected) expected = arrived + 1;
      $display("long case: batch of cycle %0d, first write at %0d, ended at %0d, expected %0d",
               start, first, ended, expected);
      sched_log::check(first >= 0, "long case: the batch sent no write");
      sched_log::check(ended >= expected - 1 && ended <= expected + 4,
                       $sformatf("long case: batch end expected at cycle %0d to %0d, seen at %0d",
                                 expected - 1, expected + 4, ended));
      wait_empty(2000, "long case");
      cases_run++;
    endtask

    // Stalled write batch. A write batch starts before it has sent a write, and every write
    // misses the row of bank 0 that a critical read holds. For WR_HI (kind 0) and a flush
    // (kind 1) a plain read opens the row, the writes come once its ACT shows and the critical
    // read once the write batch shows, so tRAS keeps the writes off the row meanwhile. For a
    // promoted write (kind 2) the critical read opens the row and the promoted write ends the
    // read batch within tRCD. Neither the cut nor the long rule ends a batch without a write,
    // so only the stall rule can move it on.
    task crit_case_stall(int kind);
      string  name;
      int     row;
      int     plain;
      int     crit;
      int     n;
      longint start;
      longint state;
      longint close;
      longint due;
      longint first;
      longint ended;
      name = (kind == 0) ? "stalled watermark case" :
             (kind == 1) ? "stalled flush case" : "stalled promoted write case";

      read_batch_past_minimum(name);
      row = miss_row();

      if (kind == 2) begin
        open_critical(name, row, crit);
        put_write(0, row + 1, 30, 0, prom_age + 2);
        n = 0;
        while (!mode_seen && n++ < 20) wait_cycles(1);
        state = mode_since;
      end else begin
        plain = free_read();
        put_read(plain, 0, row, 3, 1);
        n = 0;
        while (!rd[plain].hit && n++ < 200) wait_cycles(1);
        sched_log::check(rd[plain].vld && rd[plain].hit && !mode_seen,
                         $sformatf("%s: bank 0 row %0d not opened in a read batch", name, row));
        if (kind == 0) begin
          for (int i = 0; i < cfg_hi; i++) put_write(0, row + 1, i);
        end else begin
          for (int i = 0; i < 3; i++) put_write(0, row + 1, i, i == 0);
        end
        n = 0;
        while (!mode_seen && n++ < 20) wait_cycles(1);
        crit = free_read();
        put_read(crit, 0, row, 9, 1, 1);
        state = cyc;
      end

      // the stalled state, once the queues have shown it for four cycles, unless the cut has
      // already ended the batch
      wait_cycles(4);
      sched_log::check(!mode_seen ||
                       (batch_own == 0 && rd[crit].vld && rd[crit].hit && writes_all_held()),
                       $sformatf("%s: no write batch with every write behind the held row", name));
      start = mode_since;

      // The stall flag takes up to seven cycles, like the cut, and the row closes no earlier
      // than tRAS after its ACT. Then come tRPpb, ACT1 to ACT2 and tRCD, one per-bank refresh
      // of bank 0 that may slip in before the ACT, and two cycles of pick and issue for each of
      // the PRE, the ACT and the write.
      close = (dev.act2[0] + timing.tras + 1) / 2;
      if (state + 7 > close) close = state + 7;
      due = close + (timing.trppb + 2 + timing.trcd + 1) / 2 +
            (timing.trfcpb + timing.tpbr2act + 1) / 2 + 6;
      first = -1;
      ended = -1;
      n = 0;
      if (!mode_seen) ended = mode_since;
      while (first < 0 && ended < 0 && n++ < 1000) begin
        wait_cycles(1);
        if (!mode_seen) ended = mode_since;
        else if (batch_own > 0) first = batch_first;
      end
      $display("%s: batch of cycle %0d, stalled from %0d, first write at %0d, ended at %0d",
               name, start, state, first, ended);
      sched_log::check((first >= 0 && first <= due) || (ended >= 0 && ended <= due),
                       $sformatf("%s: a write or the batch end expected by cycle %0d", name, due));
      wait_empty(2000, name);
      cases_run++;
    endtask

    // directed cases, then random traffic under the watch
    task run_crit_batch();
      filler_bank = 4;
      wait_cycles(20);
      crit_case_cut("cut case", 0, 5, 8, 2, 4);
      crit_case_cut("cut case", 0, 5, 8, 2, 4, 1);
      crit_case_hold(0);
      crit_case_hold(1);
      crit_case_hold(2);
      crit_case_long();
      watch_on = 1;

      // Random traffic rarely leaves a write batch with nothing but misses to held rows, so
      // the cut case is repeated with drawn banks and counts.
      for (int i = 0; i < 16; i++) begin
        int bank = $urandom_range(0, 15);
        crit_case_cut($sformatf("drawn cut case %0d", i), bank, 2 * $urandom_range(2, 7) + 1,
                      (bank + $urandom_range(1, 15)) % 16, $urandom_range(1, 3),
                      $urandom_range(1, 6), $urandom_range(0, 2) == 0);
      end
      crit_case_stall(0);
      crit_case_stall(1);
      crit_case_stall(2);

      // rates and bank spread drawn anew every 1000 cycles
      alloc_pause = 0;
      for (int i = 0; i < 30; i++) begin
        rd_rate = $urandom_range(5, 60);
        wr_rate = $urandom_range(5, 40);
        bank_span = 2 << $urandom_range(0, 2);
        wait_cycles(1000);
      end
      alloc_on = 0;
    endtask

    // Age cap against younger hits, the pattern of the small cap proof. Batches end after one
    // column, WR_HI is 3 and WR_LO 1, and every entry is promoted at an age of 5. A victim
    // goes to row 0 of bank 0, and two younger reads and two younger writes to row 1 of that
    // bank are kept queued. Those of the victim's direction hit row 1 and hold its close, and
    // those of the other direction open row 1 again once the victim's row is open. The victim
    // is a write in even rounds and a read in odd ones. Every entry of the case must go within
    // CAP, which we take from the LEAD rule of the specification for five entries.
    task run_cap_fault();
      logic [`PDC_CFG_W-1:0] c;
      int     cost;
      int     lead;
      int     cap;
      int     line;
      int     victim;
      int     feed_rd;
      int     feed_wr;
      int     n;
      bit     victim_wr;
      string  kind;
      bit     over_rd[48];
      bit     over_wr[32];
      longint went;

      alloc_pause = 1;
      prom_age = 4;
      policy = 0;
      c = vif.cfg;
      c[PDC_CFG_SCHED_WM_WR_HI_MSB:PDC_CFG_SCHED_WM_WR_HI_LSB] = 6'd3;
      c[PDC_CFG_SCHED_WM_WR_LO_MSB:PDC_CFG_SCHED_WM_WR_LO_LSB] = 6'd1;
      c[PDC_CFG_SCHED_WM_RD_BATCH_MSB:PDC_CFG_SCHED_WM_RD_BATCH_LSB] = 6'd1;
      c[PDC_CFG_SCHED_WM_WR_BATCH_MSB:PDC_CFG_SCHED_WM_WR_BATCH_LSB] = 6'd1;
      c[PDC_CFG_SCHED_WM2_EARLY_READS_MSB:PDC_CFG_SCHED_WM2_EARLY_READS_LSB] = 6'd0;
      c[PDC_CFG_SCHED_WM2_REARM_READS_MSB:PDC_CFG_SCHED_WM2_REARM_READS_LSB] = 6'd0;
      c[PDC_CFG_SCHED_PAGE_POLICY_MSB:PDC_CFG_SCHED_PAGE_POLICY_LSB] = 2'd0;
      vif.cfg = c;

      // LEAD = R + W + Q * C with S = 0, d = 0 and Q = 5, promoted at an age of 5
      cost = (max3(timing.trc, timing.trcd + timing.tccdl + timing.trtp + timing.trppb,
                   timing.trcd + ((timing.tccdl > timing.tccdmw) ? timing.tccdl : timing.tccdmw) +
                   timing.twrpre + timing.trppb) + 1) / 2 +
             9 + 2 + (((timing.trtw > timing.twtrl) ? timing.trtw : timing.twtrl) + 1) / 2 + 4;
      lead = (timing.trfcab + 1) / 2 + (timing.trpab + 1) / 2 + 8 + (timing.twcks + 1) / 2 +
             5 * cost;
      cap = prom_age + 1 + lead;
      $display("cap case: C %0d, LEAD %0d, CAP %0d", cost, lead, cap);
      for (int i = 0; i < 48; i++) over_rd[i] = 0;
      for (int i = 0; i < 32; i++) over_wr[i] = 0;
      wait_cycles(20);

      line = 0;
      for (int round = 0; round < 8; round++) begin
        victim_wr = (round % 2 == 0);
        kind = victim_wr ? "write" : "read";
        if (victim_wr) begin
          victim = free_write();
          put_write(0, 0, 31);
        end else begin
          victim = free_read();
          put_read(victim, 0, 0, 31, 1);
        end
        went = -1;
        n = 0;
        while (went < 0 && n++ < 2 * cap) begin
          feed_rd = 0;
          feed_wr = 0;
          foreach (rd[r]) if (rd[r].vld && !(!victim_wr && r == victim)) feed_rd++;
          foreach (wr[w]) if (wr[w].vld && !(victim_wr && w == victim)) feed_wr++;
          if (feed_wr < 2) put_write(0, 1, line++ % 30);
          if (feed_rd < 2) put_read(free_read(), 0, 1, line++ % 30, 3);
          wait_cycles(1);
          if (victim_wr ? !wr[victim].vld : !rd[victim].vld) went = cyc;

          // the cap, from the ages of the bench's own entries
          foreach (rd[r]) over_rd[r] = past_cap("read", r, rd[r], cap, over_rd[r]);
          foreach (wr[w]) over_wr[w] = past_cap("write", w, wr[w], cap, over_wr[w]);
        end
        $display("cap case round %0d: %s victim sent after %0d cycles", round, kind, n);
        sched_log::check(went >= 0, $sformatf("cap case round %0d: %s victim not sent", round,
                                              kind));
        if (went < 0) break;
      end
      wait_empty(4 * cap, "cap case");
      alloc_on = 0;
    endtask

    // reports an entry once, when it first waits past the cap
    function bit past_cap(string kind, int index, entry_t e, int cap, bit over);
      if (!e.vld || over || cyc - e.born <= cap) return over;
      sched_log::check(0, $sformatf("cap case: %s %0d (bank %0d row %0d) waited past %0d", kind,
                                    index, e.bank, e.row, cap));
      return 1;
    endfunction

    function int max3(int a, int b, int x);
      int m = (a > b) ? a : b;
      return (m > x) ? m : x;
    endfunction

    function bit queues_empty();
      for (int i = 0; i < 48; i++) if (rd[i].vld) return 0;
      for (int i = 0; i < 32; i++) if (wr[i].vld) return 0;
      return 1;
    endfunction

    // one command on the sequencer port, waiting for its ready pulse
    task seq_command(int op, int bank, int arg, bit ap);
      int waited = 0;
      vif.seq_cmd_valid = 1;
      vif.seq_cmd_op = 5'(op);
      vif.seq_cmd_bank = 4'(bank);
      vif.seq_cmd_arg = 18'(arg);
      vif.seq_cmd_ap = ap;
      vif.seq_cmd_tag = 8'h80;
      do begin
        @(negedge vif.clk);
        waited++;
      end while (!vif.seq_cmd_ready && waited < 5000);
      sched_log::check(vif.seq_cmd_ready, $sformatf("sequencer op %0d never issued", op));
      @(posedge vif.clk);
      #1;
      vif.seq_cmd_valid = 0;
    endtask

    task wait_cycles(int n);
      repeat (n) @(posedge vif.clk);
      #1;
    endtask

    function longint round_of(int code);
      return (pair ? 8 : 16) * rate_interval(timing.trefipb, code);
    endfunction

    // MR4 codes moved by up to four steps under traffic, and now and then a new TREFIPB, half
    // of them behind a frequency handshake (new interval) and half by a timing load (share kept)
    task run_rates();
      int refipb_set[3] = '{228, 152, 304};
      while (alloc_on) begin
        wait_cycles($urandom_range(100, 1200));
        if (!alloc_on) break;
        if ($urandom_range(0, 3) == 0) begin
          bit handshake = $urandom_range(0, 1);
          if (handshake) begin
            vif.gseq_clk_chg = 1'b1;
            wait_cycles(1);
            vif.gseq_clk_chg = 1'b0;
          end
          rate_restart = handshake;
          timing.trefipb = refipb_set[$urandom_range(0, 2)];
          vif.tim = timing.pack();
          dev.set_round_interval(2 * cyc + 2, round_of(rate_code), handshake);
        end else begin
          int next;
          do next = $urandom_range(0, 4); while (next == rate_code);
          rate_code = next;
          vif.ch_mr4_code = 3'(rate_code);
          vif.ch_mr4_valid = 1'b1;
          dev.set_round_interval(2 * cyc + 2, round_of(rate_code), 0);
          wait_cycles(1);
          vif.ch_mr4_valid = 1'b0;
        end
        rate_moves++;
      end
    endtask

    // Timing loads under traffic: a set with longer spacings, then back to the drawn set while
    // tRAS of the longer set still holds a PREPB. In between, the traffic pauses until every
    // spacing has run out, so that the engine checker watches the waits again. The device rules
    // stay those of the drawn set, which the longer one covers. tRTP and tWRPRE stay, because
    // the device times its auto-precharge by its own values.
    task run_timing_loads();
      int span;
      longint resumed;
      span = timing.tras;
      if (timing.trtp > span) span = timing.trtp;
      if (timing.twrpre > span) span = timing.twrpre;
      wide = timing.copy();
      wide.trcd   = timing.trcd + 6;
      wide.trppb  = timing.trppb + 6;
      wide.trpab  = timing.trpab + 6;
      wide.tras   = timing.tras + 24;
      wide.trc    = wide.tras + wide.trppb;
      wide.trrd   = timing.trrd + 3;
      wide.tfaw   = timing.tfaw + 16;
      wide.tccdmw = timing.tccdmw + 8;
      wide.twtrs  = timing.twtrs + 4;
      wide.twtrl  = timing.twtrl + 6;
      wide.trtw   = timing.trtw + 4;
      while (alloc_on) begin
        wait_cycles($urandom_range(200, 900));
        if (!alloc_on) break;
        vif.tim = wide.pack();
        alloc_pause = 1;
        while (!queues_empty()) wait_cycles(1);
        wait_cycles(200);
        alloc_pause = 0;
        resumed = cyc;
        while (last_act2 <= resumed && alloc_on) wait_cycles(1);
        wait_cycles((span + 1) / 2 + $urandom_range(0, 3));
        vif.tim = timing.pack();
        timing_loads++;
      end
    endtask

    // a sequence that owns the channel
    task run_sequence();
      int kind = (test == "reset_pin") ? $urandom_range(0, 4) : $urandom_range(0, 3);
      int waited = 0;
      seq_busy = 1;
      @(posedge vif.clk);
      #1;
      vif.own_traffic = 0;
      vif.own_refresh = 0;
      do begin
        @(posedge vif.clk);
        #1;
        waited++;
      end while (vif.sch_pipe_busy && waited < 100);
      sched_log::check(!vif.sch_pipe_busy, "pipe still busy after ownership moved");
      case (kind)
        0: begin
          seq_command(PDC_OP_MRW1, 0, 18'h0D05, 0);
          seq_command(PDC_OP_MRW1, 0, 18'h0E06, 0);
          seq_command(PDC_OP_MRR, 0, 18'h0400, 0);
        end
        1: begin
          seq_command(PDC_OP_MPC, 0, PDC_MPC_ZQ_START, 0);
          seq_command(PDC_OP_MPC, 0, PDC_MPC_ZQ_LATCH, 0);
          seq_command(PDC_OP_MRR, 0, 18'h0400, 0);
        end
        2: begin
          seq_command(PDC_OP_PREAB, 0, 0, 0);
          seq_command(PDC_OP_PDE, 0, 0, 0);
          wait_cycles($urandom_range(1, 40));
          seq_command(PDC_OP_PDX, 0, 0, 0);
        end
        3: begin
          seq_command(PDC_OP_PREAB, 0, 0, 0);
          if (!vif.ref_seq_ok) seq_command(PDC_OP_REFAB, 0, 0, 0);
          seq_command(PDC_OP_SRE, 0, 0, 0);
          wait_cycles($urandom_range(1, 400));
          seq_command(PDC_OP_SRX, 0, 0, 0);
        end
        default: begin
          vif.dram_reset_n = 0;
          wait_cycles($urandom_range(2, 40));
          vif.dram_reset_n = 1;
          wait_cycles(2);
          seq_command(PDC_OP_MRR, 0, 18'h0400, 0);
        end
      endcase
      @(posedge vif.clk);
      #1;
      vif.own_traffic = 1;
      vif.own_refresh = 1;
      seq_busy = 0;
      seq_runs++;
    endtask

    task run(int cycles);
      int drain_limit = 20000;
      fork
        begin
          for (cyc = 0; cyc < cycles + drain_limit; cyc++) begin
            @(negedge vif.clk);
            observe();
            if (cyc == cycles) alloc_on = 0;
            if (test == "stream" && cyc == 2000) begin
              window_cols = 0;
              window_cycles = cyc;
            end
            if (test == "stream" && cyc == cycles) begin
              window_cycles = cyc - window_cycles;
            end
            allocate();
            @(posedge vif.clk);
            #1;
            drive_queues();
            if (!alloc_on && queues_empty() && !seq_busy) break;
          end
        end
        begin
          if (test == "ref_rate") run_rates();
          if (test == "second_col") run_second_col();
          if (test == "drop") run_drop();
          if (test == "col_age") run_col_age();
          if (test == "crit_batch") run_crit_batch();
          if (test == "cap_fault") run_cap_fault();
          if (test == "timing_load") run_timing_loads();
        end
        begin
          if (test == "seq" || test == "reset_pin") begin
            while (alloc_on) begin
              wait_cycles($urandom_range(200, 1500));
              if (alloc_on) run_sequence();
            end
          end
        end
      join
      if (!queues_empty()) begin
        for (int i = 0; i < 48; i++) begin
          if (rd[i].vld) begin
            $display("left: read %0d bank %0d row %0d hit %0d born %0d open %0d row %0d", i,
                     rd[i].bank, rd[i].row, rd[i].hit, rd[i].born, dev.open[rd[i].bank],
                     dev.open_row[rd[i].bank]);
          end
        end
        for (int i = 0; i < 32; i++) begin
          if (wr[i].vld) begin
            $display("left: write %0d bank %0d row %0d hit %0d born %0d open %0d row %0d", i,
                     wr[i].bank, wr[i].row, wr[i].hit, wr[i].born, dev.open[wr[i].bank],
                     dev.open_row[wr[i].bank]);
          end
        end
      end
      sched_log::check(queues_empty(), "queues did not drain");
    endtask
  endclass
endpackage

module tb_pdc_sched;
  import pdc_timing_pkg::*;
  import pdc_sched_tb_pkg::*;

  logic clk = 1'b0;
  always #1 clk = !clk;

  sched_if bus (.clk(clk));

  pdc_sched #(
    .RDQ_DEPTH(48),
    .WRQ_DEPTH(32)
  ) dut (
    .clk              (clk),
    .rst_n            (bus.rst_n),
    .cfg              (bus.cfg),
    .tim              (bus.tim),
    .ch_init_done     (bus.ch_init_done),
    .own_traffic      (bus.own_traffic),
    .own_refresh      (bus.own_refresh),
    .gseq_clk_chg     (bus.gseq_clk_chg),
    .dfi_inflight     (bus.dfi_inflight),
    .pwr_clk_stop     (bus.pwr_clk_stop),
    .dram_reset_n     (bus.dram_reset_n),
    .rdq_vld          (bus.rdq_vld),
    .rdq_dep_clr      (bus.rdq_dep_clr),
    .rdq_bank         (bus.rdq_bank),
    .rdq_row          (bus.rdq_row),
    .rdq_line         (bus.rdq_line),
    .rdq_gmask        (bus.rdq_gmask),
    .rdq_tag          (bus.rdq_tag),
    .rdq_hit          (bus.rdq_hit),
    .rdq_crit         (bus.rdq_crit),
    .rdq_prom         (bus.rdq_prom),
    .rdq_urg          (bus.rdq_urg),
    .rdq_older        (bus.rdq_older),
    .rdq_count        (bus.rdq_count),
    .wrq_vld          (bus.wrq_vld),
    .wrq_dep_clr      (bus.wrq_dep_clr),
    .wrq_bank         (bus.wrq_bank),
    .wrq_row          (bus.wrq_row),
    .wrq_line         (bus.wrq_line),
    .wrq_gmask        (bus.wrq_gmask),
    .wrq_hit          (bus.wrq_hit),
    .wrq_prom         (bus.wrq_prom),
    .wrq_urg          (bus.wrq_urg),
    .wrq_older        (bus.wrq_older),
    .wrq_count        (bus.wrq_count),
    .wrq_full         (bus.wrq_full),
    .wrq_flush        (bus.wrq_flush),
    .sch_rd_issue     (bus.sch_rd_issue),
    .sch_wr_issue     (bus.sch_wr_issue),
    .sch_act_valid    (bus.sch_act_valid),
    .sch_act_bank     (bus.sch_act_bank),
    .sch_act_row      (bus.sch_act_row),
    .sch_pre_valid    (bus.sch_pre_valid),
    .sch_pre_bank     (bus.sch_pre_bank),
    .sch_pre_all      (bus.sch_pre_all),
    .sch_cmd_valid_ph0(bus.v0),
    .sch_cmd_op_ph0   (bus.op0),
    .sch_cmd_bank_ph0 (bus.bank0),
    .sch_cmd_row_ph0  (bus.row0),
    .sch_cmd_col_ph0  (bus.col0),
    .sch_cmd_ap_ph0   (bus.ap0),
    .sch_cmd_tag_ph0  (bus.tag0),
    .sch_cmd_widx_ph0 (bus.widx0),
    .sch_cmd_valid_ph1(bus.v1),
    .sch_cmd_op_ph1   (bus.op1),
    .sch_cmd_bank_ph1 (bus.bank1),
    .sch_cmd_row_ph1  (bus.row1),
    .sch_cmd_col_ph1  (bus.col1),
    .sch_cmd_ap_ph1   (bus.ap1),
    .sch_cmd_tag_ph1  (bus.tag1),
    .sch_cmd_widx_ph1 (bus.widx1),
    .seq_cmd_valid    (bus.seq_cmd_valid),
    .seq_cmd_op       (bus.seq_cmd_op),
    .seq_cmd_bank     (bus.seq_cmd_bank),
    .seq_cmd_arg      (bus.seq_cmd_arg),
    .seq_cmd_ap       (bus.seq_cmd_ap),
    .seq_cmd_tag      (bus.seq_cmd_tag),
    .seq_cmd_ready    (bus.seq_cmd_ready),
    .ch_mr4_valid     (bus.ch_mr4_valid),
    .ch_mr4_code      (bus.ch_mr4_code),
    .ref_seq_ok       (bus.ref_seq_ok),
    .ref_due          (bus.ref_due),
    .ref_overflow     (bus.ref_overflow),
    .mr4_alarm        (bus.mr4_alarm),
    .sched_idle       (bus.sched_idle),
    .sch_pipe_busy    (bus.sch_pipe_busy),
    .sch_pwr_state    (bus.sch_pwr_state),
    .sch_wck_on       (bus.sch_wck_on),
    .sch_banks_idle   (bus.sch_banks_idle)
  );

  // Interval reference of sched_ref_rate. It follows the rule of the specification, the share of
  // the interval kept at a new code and a new interval at a new TREFIPB, and its count of
  // per-bank ticks must stay within one of the refresh engine's.
  // A code reported without an MRR of MR4 outstanding counts from the cycle after its data is
  // in, so we hold it for a clock. Taking it a cycle early moves the phase, and a switch that
  // then falls on the tick leaves the count one off for good.
  bit     rate_model_on = 1'b0;
  int     rate_model_code = 0;
  int     rate_model_reported = 0;
  int     rate_model_refipb = 0;
  longint rate_model_acc = 0;
  longint rate_model_ticks = 0;
  longint rate_dut_ticks = 0;
  longint rate_worst = 0;

  always @(posedge clk) begin
    int     code;
    int     refipb;
    longint old_interval;
    longint new_interval;
    if (rate_model_on) begin
      code = rate_model_reported;
      if (bus.ch_mr4_valid) rate_model_reported = int'(bus.ch_mr4_code);
      refipb = int'(bus.tim[303:288]);
      old_interval = rate_interval(rate_model_refipb, rate_model_code);
      new_interval = rate_interval(refipb, code);
      if (refipb != rate_model_refipb && rate_restart) rate_model_acc = 0;
      else if (new_interval != old_interval) rate_model_acc = rate_model_acc * new_interval / old_interval;
      rate_model_code = code;
      rate_model_refipb = refipb;
      if (bus.ch_init_done) begin
        rate_model_acc += 2;
        if (rate_model_acc >= new_interval) begin
          rate_model_acc -= new_interval;
          rate_model_ticks++;
        end
        if (dut.u_refresh.ref_tick) rate_dut_ticks++;
        if (rate_model_ticks - rate_dut_ticks > rate_worst) rate_worst = rate_model_ticks - rate_dut_ticks;
        if (rate_dut_ticks - rate_model_ticks > rate_worst) rate_worst = rate_dut_ticks - rate_model_ticks;
        if (rate_model_ticks > rate_dut_ticks + 1 || rate_dut_ticks > rate_model_ticks + 1) begin
          sched_log::check(0, $sformatf("refresh interval: %0d ticks against %0d of the reference",
                                        rate_dut_ticks, rate_model_ticks));
        end
      end
    end
  end

  // the batch direction, for the rows-ahead check
  assign bus.mode_wr = dut.mode_wr_s2;

  // Column grants and drops, for the drop test. Its entries have one granule each, so the
  // column wait is never set by the design there, and forcing it drops the marked entry.
  assign bus.gnt_col_rd = dut.gnt_col_rd_s2;
  assign bus.col_drop   = dut.iss_col_drop_s2;

  // Batches of each direction, those that reached their last part, and those that a waiting
  // promoted or critical entry of the other direction ended. Only a batch with a last part
  // opens rows ahead.
  int batch_count[2];
  int batch_last_part[2];
  int batch_forced[2];
  bit batch_prep_seen;

  always @(posedge clk) begin
    if (bus.rst_n && bus.ch_init_done) begin
      if (dut.mode_prep_s2) batch_prep_seen = 1'b1;
      if (dut.mode_switch_s1) begin
        batch_count[dut.mode_wr_s2]++;
        if (batch_prep_seen) batch_last_part[dut.mode_wr_s2]++;
        if (dut.mode_wr_s2 ? (dut.sum_crit_wait_s1 || dut.sum_prom_rd_s1) : dut.sum_prom_wr_s1)
          batch_forced[dut.mode_wr_s2]++;
        batch_prep_seen = 1'b0;
      end
    end
  end

  // drops at issue, with +trace
  bit trace_drops;
  initial trace_drops = $test$plusargs("trace");

  always @(negedge clk) begin
    if (trace_drops && bus.rst_n && dut.u_issue.iss_col_drop_s2) begin
      $display("[%0t] drop col kind %0d bank %0d ph %0d", $time, dut.u_issue.gnt_col_kind_s2,
               dut.u_issue.gnt_col_bank_s2, dut.u_issue.gnt_col_phase_s2);
    end
    if (trace_drops && bus.rst_n && dut.u_issue.iss_row_drop_s2) begin
      $display("[%0t] drop row kind %0d bank %0d ph %0d", $time, dut.u_issue.gnt_row_kind_s2,
               dut.u_issue.gnt_row_bank_s2, dut.u_issue.iss_row_phase_s2);
    end
  end

  // refresh overflow is an error in every test here
  always @(posedge clk) begin
    if (bus.rst_n && bus.ref_overflow) begin
      sched_log::check(0, "refresh debt overflow");
    end
  end

  initial begin
    sched_env env;
    string    test;
    int       seed;
    int       cycles;
    real      rate;

    if (!$value$plusargs("test=%s", test)) test = "sched_random";
    if (test.substr(0, 5) == "sched_") test = test.substr(6, test.len() - 1);
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!(test inside {"random", "stream", "seq", "reset_pin", "allbank", "ref_rate", "act_stream",
                       "turn_rows", "second_col", "drop", "no_pre", "autopre", "agecap_stream",
                       "early_wr", "timing_load", "col_age", "crit_batch", "cap_fault"}) &&
        !is_tccdl_test(test)) begin
      $display("unknown test %s", test);
      $display("TEST FAILED");
      $fatal(1, "unknown test");
    end
    cycles = (test == "stream" || test == "act_stream") ? 12000 :
             (test == "second_col" || test == "drop" || test == "crit_batch") ? 100000 : 30000;

    env = new(bus, test);
    if (test == "stream") begin
      env.stream_banks.push_back(0);
      env.stream_banks.push_back(5);
      env.stream_banks.push_back(10);
      env.rd_rate = 100;
    end
    if (test == "act_stream" || test == "agecap_stream") env.rd_rate = 100;
    if (test == "early_wr") begin
      env.rd_rate = 60;
      env.wr_rate = 60;
    end
    $display("test %s seed %0d policy %0d pair %0d", test, seed, env.policy, env.pair);

    bus.rst_n = 1'b0;
    bus.cfg = env.make_cfg();
    bus.tim = env.timing.pack();
    bus.ch_init_done = 1'b0;
    bus.own_traffic = 1'b0;
    bus.own_refresh = 1'b0;
    bus.gseq_clk_chg = 1'b0;
    bus.dfi_inflight = 1'b0;
    bus.pwr_clk_stop = 1'b0;
    bus.dram_reset_n = 1'b1;
    bus.seq_cmd_valid = 1'b0;
    bus.seq_cmd_op = '0;
    bus.seq_cmd_bank = '0;
    bus.seq_cmd_arg = '0;
    bus.seq_cmd_ap = 1'b0;
    bus.seq_cmd_tag = '0;
    bus.ch_mr4_valid = 1'b0;
    bus.ch_mr4_code = '0;
    bus.drop_rd = '0;
    if (test == "drop") force dut.sch_col_wait_s2 = |(bus.drop_rd & dut.gnt_col_rd_s2);
    env.drive_queues();
    repeat (4) @(posedge clk);
    #1;
    sched_log::check(!bus.ref_due && !bus.ref_overflow && !bus.mr4_alarm,
                     "refresh flags set during reset");
    bus.rst_n = 1'b1;
    repeat (4) @(posedge clk);
    #1;

    // The rate test starts from the nominal code, as read by an init list.
    if (test == "ref_rate") begin
      env.rate_code = 3;
      bus.ch_mr4_code = 3'd3;
      bus.ch_mr4_valid = 1'b1;
      rate_model_code = 0;
      rate_model_reported = 0;
      rate_model_refipb = env.timing.trefipb;
      rate_model_on = 1'b1;
      @(posedge clk);
      #1;
      bus.ch_mr4_valid = 1'b0;
      @(posedge clk);
      #1;
    end

    // Accrual starts with init done. The checker is told at the same command clock.
    bus.ch_init_done = 1'b1;
    bus.own_traffic = 1'b1;
    bus.own_refresh = 1'b1;
    env.cyc = 0;
    env.dev.start_accrual(2);
    env.run(cycles);

    $display("reads %0d writes %0d refreshes %0d oldest %0d cycles", env.rd_issued,
             env.wr_issued, env.dev.refresh_count, env.max_age);
    $display("issue-stage drops %0d", dut.u_issue.iss_drop_total_q);
    $display("columns %0d, two-column entries %0d, widest pair %0d nCK, auto-precharges %0d",
             env.col_count, env.pairs, env.pair_worst, env.ap_count);
    if (test != "drop") sched_log::check(env.pairs > 0, "no entry of two granules was served");
    if (test != "second_col") sched_log::check(env.dev.refresh_count > 0, "no refresh was sent");
    if (test == "no_pre") begin
      $display("promoted misses seen behind a second column %0d", env.guarded);
      sched_log::check(env.guarded > 0, "no promoted miss met a protected row");
    end
    if (test == "autopre") sched_log::check(env.ap_count > 100, "too few auto-precharges");
    if (test == "early_wr") begin
      $display("early write ends %0d, watermark starts after re-arm %0d, worst critical read %0d",
               env.early_ends, env.rearm_starts, env.crit_worst);
      sched_log::check(env.early_ends > 0, "no write batch ended early");
      sched_log::check(env.crit_worst < 1500,
                       $sformatf("a critical read waited %0d cycles", env.crit_worst));
    end
    if (test == "ref_rate") begin
      $display("rate moves %0d, interval ticks %0d, reference %0d, widest gap %0d", env.rate_moves,
               rate_dut_ticks, rate_model_ticks, rate_worst);
      sched_log::check(env.rate_moves > 10, "too few rate moves");
    end
    if (test == "col_age") begin
      $display("column decisions among hits of mixed urgency %0d, urgency against age %0d",
               env.rank_checked, env.rank_urgent);
      sched_log::check(env.rank_checked >= 300,
                       $sformatf("only %0d decisions among mixed urgencies", env.rank_checked));
      sched_log::check(env.rank_urgent >= 150,
                       $sformatf("only %0d decisions of urgency against age", env.rank_urgent));
    end
    if (test == "crit_batch") begin
      $display("directed cases %0d, of them ended by the cut %0d", env.cases_run, env.cut_cases);
      $display("under the watch: cut ends %0d, long ends %0d", env.cut_ends, env.long_ends);
      $display("read batch cycles held by a critical read against WR_HI or a flush %0d",
               env.hold_cycles);
      sched_log::check(env.cases_run == 25,
                       $sformatf("%0d of 25 directed cases ran", env.cases_run));
      sched_log::check(env.cut_cases >= 9,
                       $sformatf("only %0d cases ended by the cut", env.cut_cases));
    end
    if (test == "timing_load") begin
      $display("timing loads %0d", env.timing_loads);
      sched_log::check(env.timing_loads > 15, "too few timing loads");
    end
    if (test == "seq" || test == "reset_pin") begin
      $display("sequences %0d", env.seq_runs);
      sched_log::check(env.seq_runs > 4, "too few sequences ran");
    end
    sched_log::check(env.max_age < 3000, $sformatf("an entry waited %0d cycles", env.max_age));
    if (test == "act_stream") env.check_act_stream();
    if (test == "turn_rows") begin
      $display("most rows open ahead: %0d before reads, %0d before writes", env.ahead_worst[0],
               env.ahead_worst[1]);
      $display("read batches %0d, with a last part %0d, ended with a promoted write waiting %0d",
               batch_count[0], batch_last_part[0], batch_forced[0]);
      $display("write batches %0d, with a last part %0d", batch_count[1], batch_last_part[1]);
      $display("write batches ended with a promoted or critical read waiting %0d",
               batch_forced[1]);
      sched_log::check(env.ahead_worst[0] > 0, "no read row was opened ahead of a turnaround");
    end
    if (test == "stream") begin
      rate = real'(env.window_cols) / real'(env.window_cycles);
      $display("column commands per cycle %0.3f", rate);
      sched_log::check(rate >= 0.9, $sformatf("row-hit stream at %0.3f per cycle", rate));
    end
    if (sched_log::finish()) begin
      $finish;
    end else begin
      $fatal(1, "test failed");
    end
  end
endmodule
