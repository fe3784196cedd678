// Timing sets, configuration vectors and error bookkeeping shared by the testbenches
package pdc_tb_pkg;

  `include "pdc_params.vh"
  `include "pdc_dfi.vh"
  `include "pdc_regmap.vh"

  typedef logic [PDC_TV_W-1:0] tv_t;
  typedef logic [PDC_CFG_W-1:0] cfg_t;

  // One error count for every model and checker of a run. Each message carries the reporter's
  // name, and the count per rule lets a fault test tell which checker fired.
  class pdc_report;
    static int errors;
    static int checks;
    static int max_print = 40;
    static int by_rule[string];

    static function void error(string who, string rule, string detail);
      errors++;
      if (by_rule.exists(rule)) by_rule[rule]++;
      else by_rule[rule] = 1;
      if (errors <= max_print) $display("[%0t] ERROR %s: %s: %s", $time, who, rule, detail);
      if (errors == max_print) $display("[%0t] further errors are counted, not printed", $time);
    endfunction

    static function void check(bit ok, string who, string rule, string detail);
      checks++;
      if (!ok) error(who, rule, detail);
    endfunction

    static function int fired(string rule);
      return by_rule.exists(rule) ? by_rule[rule] : 0;
    endfunction

    static function void summary();
      foreach (by_rule[rule]) $display("  %6d  %s", by_rule[rule], rule);
    endfunction

    static function bit finish();
      $display("%0d checks, %0d errors", checks, errors);
      if (errors == 0 && checks > 0) begin
        $display("TEST PASSED");
        return 1'b1;
      end
      summary();
      $display("TEST FAILED");
      return 1'b0;
    endfunction
  endclass

  // nCK needed for a time in picoseconds
  function automatic int nck(int ps, int tck_ps, int minimum = 1);
    int n = (ps + tck_ps - 1) / tck_ps;
    return (n < minimum) ? minimum : n;
  endfunction

  class pdc_timing;
    string name;
    int tck_ps;
    int trcd, trppb, trpab, tras;
    int trc, trrd, tfaw, taad;
    int tccds, tccdl, tccdmw, trtp;
    int twtrs, twtrl, trtw, twrpre;
    int rlph, wlph, tpbr2pbr, tpbr2act;
    int trfcpb, trfcab;
    int tmrw, tmrd, tmrr, tmpc;
    int twcks, txp, tcke, tsr;
    int txsr, txdsm;
    int trefipb, tzqlat;
    int tzqcal, toscrun;

    // Device times in ps, latencies in nCK. The set points are 7500, 4266 and 1600 MT/s. Deep
    // sleep exit is cut to 3 us, because the real figure does not fit TXDSM.
    static function pdc_timing rate(int mts);
      pdc_timing t = new();
      int rl, wl;
      case (mts)
        7500: begin t.tck_ps = 1067; rl = 20; wl = 11; end
        4266: begin t.tck_ps = 1875; rl = 13; wl = 7; end
        default: begin t.tck_ps = 5000; rl = 6; wl = 4; end
      endcase
      t.name = $sformatf("%0d MT/s", mts);
      t.rlph = rl;
      t.wlph = wl;
      t.trcd = nck(18000, t.tck_ps, 2);
      t.trppb = nck(18000, t.tck_ps, 2);
      t.trpab = nck(21000, t.tck_ps, 2);
      t.tras = nck(42000, t.tck_ps, 3);
      t.trc = t.tras + t.trppb;
      t.trrd = nck(5000, t.tck_ps, 2);
      t.tfaw = nck(20000, t.tck_ps, 4);
      t.taad = 8;
      t.tccds = 2;
      t.tccdl = 4;
      t.tccdmw = 16;
      t.trtp = nck(7500, t.tck_ps, 4) + 2;
      t.twtrs = wl + 2 + nck(6250, t.tck_ps, 2);
      t.twtrl = wl + 2 + nck(12000, t.tck_ps, 4);
      t.trtw = rl + 2 - wl + 4;
      t.twrpre = wl + 2 + nck(34000, t.tck_ps, 3);
      t.tpbr2pbr = nck(90000, t.tck_ps);
      t.tpbr2act = nck(7500, t.tck_ps, 2);
      t.trfcpb = nck(140000, t.tck_ps);
      t.trfcab = nck(280000, t.tck_ps);
      t.tmrw = nck(10000, t.tck_ps, 5);
      t.tmrd = nck(14000, t.tck_ps, 5);
      t.tmrr = 8;
      t.tmpc = nck(14000, t.tck_ps, 5);
      t.twcks = 4;
      t.txp = nck(7500, t.tck_ps, 3);
      t.tcke = nck(7500, t.tck_ps, 3);
      t.tsr = nck(15000, t.tck_ps, 3);
      t.txsr = nck(287500, t.tck_ps);
      t.txdsm = nck(3000000, t.tck_ps);
      t.trefipb = nck(244000, t.tck_ps);
      t.tzqlat = nck(30000, t.tck_ps, 8);
      t.tzqcal = nck(1000000, t.tck_ps);
      t.toscrun = nck(200000, t.tck_ps);
      return t;
    endfunction

    // set points 0, 1 and 2 of the testbenches
    static function pdc_timing set_point(int sp);
      case (sp)
        0: return rate(7500);
        1: return rate(4266);
        default: return rate(1600);
      endcase
    endfunction

    function pdc_timing copy();
      pdc_timing t = new this;
      return t;
    endfunction

    function tv_t to_tv();
      tv_t tv = '0;
      tv[PDC_TV_TRCD_MSB:PDC_TV_TRCD_LSB] = trcd;
      tv[PDC_TV_TRPPB_MSB:PDC_TV_TRPPB_LSB] = trppb;
      tv[PDC_TV_TRPAB_MSB:PDC_TV_TRPAB_LSB] = trpab;
      tv[PDC_TV_TRAS_MSB:PDC_TV_TRAS_LSB] = tras;
      tv[PDC_TV_TRC_MSB:PDC_TV_TRC_LSB] = trc;
      tv[PDC_TV_TRRD_MSB:PDC_TV_TRRD_LSB] = trrd;
      tv[PDC_TV_TFAW_MSB:PDC_TV_TFAW_LSB] = tfaw;
      tv[PDC_TV_TAAD_MSB:PDC_TV_TAAD_LSB] = taad;
      tv[PDC_TV_TCCDS_MSB:PDC_TV_TCCDS_LSB] = tccds;
      tv[PDC_TV_TCCDL_MSB:PDC_TV_TCCDL_LSB] = tccdl;
      tv[PDC_TV_TCCDMW_MSB:PDC_TV_TCCDMW_LSB] = tccdmw;
      tv[PDC_TV_TRTP_MSB:PDC_TV_TRTP_LSB] = trtp;
      tv[PDC_TV_TWTRS_MSB:PDC_TV_TWTRS_LSB] = twtrs;
      tv[PDC_TV_TWTRL_MSB:PDC_TV_TWTRL_LSB] = twtrl;
      tv[PDC_TV_TRTW_MSB:PDC_TV_TRTW_LSB] = trtw;
      tv[PDC_TV_TWRPRE_MSB:PDC_TV_TWRPRE_LSB] = twrpre;
      tv[PDC_TV_RLPH_MSB:PDC_TV_RLPH_LSB] = rlph;
      tv[PDC_TV_WLPH_MSB:PDC_TV_WLPH_LSB] = wlph;
      tv[PDC_TV_TPBR2PBR_MSB:PDC_TV_TPBR2PBR_LSB] = tpbr2pbr;
      tv[PDC_TV_TPBR2ACT_MSB:PDC_TV_TPBR2ACT_LSB] = tpbr2act;
      tv[PDC_TV_TRFCPB_MSB:PDC_TV_TRFCPB_LSB] = trfcpb;
      tv[PDC_TV_TRFCAB_MSB:PDC_TV_TRFCAB_LSB] = trfcab;
      tv[PDC_TV_TMRW_MSB:PDC_TV_TMRW_LSB] = tmrw;
      tv[PDC_TV_TMRD_MSB:PDC_TV_TMRD_LSB] = tmrd;
      tv[PDC_TV_TMRR_MSB:PDC_TV_TMRR_LSB] = tmrr;
      tv[PDC_TV_TMPC_MSB:PDC_TV_TMPC_LSB] = tmpc;
      tv[PDC_TV_TWCKS_MSB:PDC_TV_TWCKS_LSB] = twcks;
      tv[PDC_TV_TXP_MSB:PDC_TV_TXP_LSB] = txp;
      tv[PDC_TV_TCKE_MSB:PDC_TV_TCKE_LSB] = tcke;
      tv[PDC_TV_TSR_MSB:PDC_TV_TSR_LSB] = tsr;
      tv[PDC_TV_TXSR_MSB:PDC_TV_TXSR_LSB] = txsr;
      tv[PDC_TV_TXDSM_MSB:PDC_TV_TXDSM_LSB] = txdsm;
      tv[PDC_TV_TREFIPB_MSB:PDC_TV_TREFIPB_LSB] = trefipb;
      tv[PDC_TV_TZQLAT_MSB:PDC_TV_TZQLAT_LSB] = tzqlat;
      tv[PDC_TV_TZQCAL_MSB:PDC_TV_TZQCAL_LSB] = tzqcal;
      tv[PDC_TV_TOSCRUN_MSB:PDC_TV_TOSCRUN_LSB] = toscrun;
      return tv;
    endfunction

    // TBANKn words T0 to T10, for APB writes at TBANKn + 4 * i
    function logic [31:0] word(int i);
      tv_t tv = to_tv();
      return tv[32*i+:32];
    endfunction

    // scheduler latencies of the age-cap lead formula, in controller cycles
    localparam int ROW_CHANGE_CYCLES = 9;
    localparam int SECOND_COLUMN_CYCLES = 2;
    localparam int TURN_CYCLES = 4;
    localparam int WCK_START_CYCLES = 8;

    // C of the age-cap lead formula, in controller cycles
    function int age_cost();
      int col, turn, write_pair;
      write_pair = (tccdmw > tccdl) ? tccdmw : tccdl;
      col = trc;
      if (trcd + tccdl + trtp + trppb > col) col = trcd + tccdl + trtp + trppb;
      if (trcd + write_pair + twrpre + trppb > col) col = trcd + write_pair + twrpre + trppb;
      turn = (trtw > twtrl) ? trtw : twtrl;
      return (col + 1) / 2 + ROW_CHANGE_CYCLES + SECOND_COLUMN_CYCLES + (turn + 1) / 2 +
             TURN_CYCLES;
    endfunction

    // W of the age-cap lead formula
    function int wck_start();
      return WCK_START_CYCLES + (twcks + 1) / 2;
    endfunction

    // R of the age-cap lead formula
    function int refresh_cost();
      return (trfcab + 1) / 2 + (trpab + 1) / 2;
    endfunction

    function string sprint();
      return $sformatf("%s: RCD %0d RPpb %0d RAS %0d RC %0d RRD %0d FAW %0d CCD %0d/%0d RTW %0d WTR %0d/%0d RLPH %0d WLPH %0d REFIpb %0d",
                       name, trcd, trppb, tras, trc, trrd, tfaw, tccds, tccdl, trtw, twtrs, twtrl,
                       rlph, wlph, trefipb);
    endfunction
  endclass

  // Register words 0x020 to 0x0BC as fields. The defaults are the register reset values with
  // per-bank refresh enabled.
  class pdc_config;
    int ch_bit = 2;
    int bg_hash0, bg_hash1, ba_hash0, ba_hash1;
    int capacity_mib = 16384;
    int urg_thr1 = 4, urg_thr2 = 8, urg_thr3 = 12;
    int disp_ports, disp_crit_age;
    int reg_limit[4], reg_rate[4];
    bit reg_en[4];
    int admit_age = 256;
    int wr_hi = 24, wr_lo = 8, rd_batch = 16, wr_batch = 16;
    int age_cap = 10500, age_lead = 9500;
    int early_reads = 8, rearm_reads = 16;
    int page_policy, adapt_min, adapt_max, adapt_step;
    bit ref_en = 1, ref_pb_en = 1, ref_pair;
    int ref_postpone = 64, ref_pullin = 8, ref_ab_thresh = 120;
    int ref_urgent = 48, ref_alarm_code = 7, ref_seq_debt = 8;
    logic [31:0] ref_rate = 32'h0000_0000;
    int pd_idle, sr_idle;
    bit clk_stop_en;
    int disp_tolerance = 12'hfff;
    int zq_interval, mr4_interval, osc_interval, osc_thresh;
    bit retrain_en;
    int list_init_start, list_init_len;
    int list_sp_start[3], list_sp_len[3];
    int list_retrain_start, list_retrain_len;
    int phy_timeout;

    function pdc_config copy();
      pdc_config c = new this;
      c.reg_limit = reg_limit;
      c.reg_rate = reg_rate;
      c.reg_en = reg_en;
      c.list_sp_start = list_sp_start;
      c.list_sp_len = list_sp_len;
      return c;
    endfunction

    // rounds of 16 per-bank refreshes, or 8 pairs
    function int refresh_round();
      return ref_pair ? 8 : 16;
    endfunction

    // REF_RATE entry of an MR4 code applied to an interval
    function longint scale_interval(longint interval, int code);
      logic [3:0] entry = ref_rate[4*code+:4];
      return entry[3] ? (interval << entry[1:0]) : (interval >> entry[1:0]);
    endfunction

    function cfg_t to_vec();
      cfg_t v = '0;
      v[PDC_CFG_MAP_CTRL_CH_BIT_MSB:PDC_CFG_MAP_CTRL_CH_BIT_LSB] = ch_bit;
      v[PDC_CFG_MAP_BG_HASH0_MASK_MSB:PDC_CFG_MAP_BG_HASH0_MASK_LSB] = bg_hash0;
      v[PDC_CFG_MAP_BG_HASH1_MASK_MSB:PDC_CFG_MAP_BG_HASH1_MASK_LSB] = bg_hash1;
      v[PDC_CFG_MAP_BA_HASH0_MASK_MSB:PDC_CFG_MAP_BA_HASH0_MASK_LSB] = ba_hash0;
      v[PDC_CFG_MAP_BA_HASH1_MASK_MSB:PDC_CFG_MAP_BA_HASH1_MASK_LSB] = ba_hash1;
      v[PDC_CFG_MAP_CAPACITY_MIB_MSB:PDC_CFG_MAP_CAPACITY_MIB_LSB] = capacity_mib;
      v[PDC_CFG_QOS_URGENCY_THR1_MSB:PDC_CFG_QOS_URGENCY_THR1_LSB] = urg_thr1;
      v[PDC_CFG_QOS_URGENCY_THR2_MSB:PDC_CFG_QOS_URGENCY_THR2_LSB] = urg_thr2;
      v[PDC_CFG_QOS_URGENCY_THR3_MSB:PDC_CFG_QOS_URGENCY_THR3_LSB] = urg_thr3;
      v[PDC_CFG_QOS_DISPLAY_PORTS_MSB:PDC_CFG_QOS_DISPLAY_PORTS_LSB] = disp_ports;
      v[PDC_CFG_QOS_DISPLAY_CRIT_AGE_MSB:PDC_CFG_QOS_DISPLAY_CRIT_AGE_LSB] = disp_crit_age;
      v[PDC_CFG_QOS_REG0_LIMIT_MSB:PDC_CFG_QOS_REG0_LIMIT_LSB] = reg_limit[0];
      v[PDC_CFG_QOS_REG0_RATE_MSB:PDC_CFG_QOS_REG0_RATE_LSB] = reg_rate[0];
      v[PDC_CFG_QOS_REG0_EN_MSB] = reg_en[0];
      v[PDC_CFG_QOS_REG1_LIMIT_MSB:PDC_CFG_QOS_REG1_LIMIT_LSB] = reg_limit[1];
      v[PDC_CFG_QOS_REG1_RATE_MSB:PDC_CFG_QOS_REG1_RATE_LSB] = reg_rate[1];
      v[PDC_CFG_QOS_REG1_EN_MSB] = reg_en[1];
      v[PDC_CFG_QOS_REG2_LIMIT_MSB:PDC_CFG_QOS_REG2_LIMIT_LSB] = reg_limit[2];
      v[PDC_CFG_QOS_REG2_RATE_MSB:PDC_CFG_QOS_REG2_RATE_LSB] = reg_rate[2];
      v[PDC_CFG_QOS_REG2_EN_MSB] = reg_en[2];
      v[PDC_CFG_QOS_REG3_LIMIT_MSB:PDC_CFG_QOS_REG3_LIMIT_LSB] = reg_limit[3];
      v[PDC_CFG_QOS_REG3_RATE_MSB:PDC_CFG_QOS_REG3_RATE_LSB] = reg_rate[3];
      v[PDC_CFG_QOS_REG3_EN_MSB] = reg_en[3];
      v[PDC_CFG_QOS_ADMIT_AGE_AGE_MSB:PDC_CFG_QOS_ADMIT_AGE_AGE_LSB] = admit_age;
      v[PDC_CFG_SCHED_WM_WR_HI_MSB:PDC_CFG_SCHED_WM_WR_HI_LSB] = wr_hi;
      v[PDC_CFG_SCHED_WM_WR_LO_MSB:PDC_CFG_SCHED_WM_WR_LO_LSB] = wr_lo;
      v[PDC_CFG_SCHED_WM_RD_BATCH_MSB:PDC_CFG_SCHED_WM_RD_BATCH_LSB] = rd_batch;
      v[PDC_CFG_SCHED_WM_WR_BATCH_MSB:PDC_CFG_SCHED_WM_WR_BATCH_LSB] = wr_batch;
      v[PDC_CFG_SCHED_AGE_CAP_MSB:PDC_CFG_SCHED_AGE_CAP_LSB] = age_cap;
      v[PDC_CFG_SCHED_AGE_LEAD_MSB:PDC_CFG_SCHED_AGE_LEAD_LSB] = age_lead;
      v[PDC_CFG_SCHED_PAGE_POLICY_MSB:PDC_CFG_SCHED_PAGE_POLICY_LSB] = page_policy;
      v[PDC_CFG_SCHED_PAGE_ADAPT_MIN_MSB:PDC_CFG_SCHED_PAGE_ADAPT_MIN_LSB] = adapt_min;
      v[PDC_CFG_SCHED_PAGE_ADAPT_MAX_MSB:PDC_CFG_SCHED_PAGE_ADAPT_MAX_LSB] = adapt_max;
      v[PDC_CFG_SCHED_PAGE_ADAPT_STEP_MSB:PDC_CFG_SCHED_PAGE_ADAPT_STEP_LSB] = adapt_step;
      v[PDC_CFG_SCHED_WM2_EARLY_READS_MSB:PDC_CFG_SCHED_WM2_EARLY_READS_LSB] = early_reads;
      v[PDC_CFG_SCHED_WM2_REARM_READS_MSB:PDC_CFG_SCHED_WM2_REARM_READS_LSB] = rearm_reads;
      v[PDC_CFG_REF_CTRL_EN_MSB] = ref_en;
      v[PDC_CFG_REF_CTRL_PB_EN_MSB] = ref_pb_en;
      v[PDC_CFG_REF_CTRL_PAIR_MSB] = ref_pair;
      v[PDC_CFG_REF_CTRL_POSTPONE_MSB:PDC_CFG_REF_CTRL_POSTPONE_LSB] = ref_postpone;
      v[PDC_CFG_REF_CTRL_PULLIN_MSB:PDC_CFG_REF_CTRL_PULLIN_LSB] = ref_pullin;
      v[PDC_CFG_REF_CTRL_AB_THRESH_MSB:PDC_CFG_REF_CTRL_AB_THRESH_LSB] = ref_ab_thresh;
      v[PDC_CFG_REF_CTRL2_URGENT_MSB:PDC_CFG_REF_CTRL2_URGENT_LSB] = ref_urgent;
      v[PDC_CFG_REF_CTRL2_ALARM_CODE_MSB:PDC_CFG_REF_CTRL2_ALARM_CODE_LSB] = ref_alarm_code;
      v[PDC_CFG_REF_CTRL2_SEQ_DEBT_MSB:PDC_CFG_REF_CTRL2_SEQ_DEBT_LSB] = ref_seq_debt;
      v[PDC_CFG_REF_RATE_TABLE_MSB:PDC_CFG_REF_RATE_TABLE_LSB] = ref_rate;
      v[PDC_CFG_PWR_PD_IDLE_CYCLES_MSB:PDC_CFG_PWR_PD_IDLE_CYCLES_LSB] = pd_idle;
      v[PDC_CFG_PWR_SR_IDLE_CYCLES_MSB:PDC_CFG_PWR_SR_IDLE_CYCLES_LSB] = sr_idle;
      v[PDC_CFG_PWR_CTRL_CLK_STOP_EN_MSB] = clk_stop_en;
      v[PDC_CFG_PWR_CTRL_DISP_TOLERANCE_MSB:PDC_CFG_PWR_CTRL_DISP_TOLERANCE_LSB] = disp_tolerance;
      v[PDC_CFG_MAINT_ZQ_INTERVAL_MSB:PDC_CFG_MAINT_ZQ_INTERVAL_LSB] = zq_interval;
      v[PDC_CFG_MAINT_MR4_INTERVAL_MSB:PDC_CFG_MAINT_MR4_INTERVAL_LSB] = mr4_interval;
      v[PDC_CFG_MAINT_OSC_INTERVAL_MSB:PDC_CFG_MAINT_OSC_INTERVAL_LSB] = osc_interval;
      v[PDC_CFG_MAINT_OSC_CTRL_THRESH_MSB:PDC_CFG_MAINT_OSC_CTRL_THRESH_LSB] = osc_thresh;
      v[PDC_CFG_MAINT_OSC_CTRL_RETRAIN_EN_MSB] = retrain_en;
      v[PDC_CFG_LIST_INIT_START_MSB:PDC_CFG_LIST_INIT_START_LSB] = list_init_start;
      v[PDC_CFG_LIST_INIT_LEN_MSB:PDC_CFG_LIST_INIT_LEN_LSB] = list_init_len;
      v[PDC_CFG_LIST_SP0_START_MSB:PDC_CFG_LIST_SP0_START_LSB] = list_sp_start[0];
      v[PDC_CFG_LIST_SP0_LEN_MSB:PDC_CFG_LIST_SP0_LEN_LSB] = list_sp_len[0];
      v[PDC_CFG_LIST_SP1_START_MSB:PDC_CFG_LIST_SP1_START_LSB] = list_sp_start[1];
      v[PDC_CFG_LIST_SP1_LEN_MSB:PDC_CFG_LIST_SP1_LEN_LSB] = list_sp_len[1];
      v[PDC_CFG_LIST_SP2_START_MSB:PDC_CFG_LIST_SP2_START_LSB] = list_sp_start[2];
      v[PDC_CFG_LIST_SP2_LEN_MSB:PDC_CFG_LIST_SP2_LEN_LSB] = list_sp_len[2];
      v[PDC_CFG_LIST_RETRAIN_START_MSB:PDC_CFG_LIST_RETRAIN_START_LSB] = list_retrain_start;
      v[PDC_CFG_LIST_RETRAIN_LEN_MSB:PDC_CFG_LIST_RETRAIN_LEN_LSB] = list_retrain_len;
      v[PDC_CFG_PHY_TIMEOUT_CYCLES_MSB:PDC_CFG_PHY_TIMEOUT_CYCLES_LSB] = phy_timeout;
      return v;
    endfunction

    // register word at offset 0x020 + 4 * i, for APB writes
    function logic [31:0] word(int i);
      cfg_t v = to_vec();
      return v[32*i+:32];
    endfunction
  endclass

endpackage
