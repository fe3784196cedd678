// LPDDR5X-class device model of one channel
package pdc_dev_pkg;

  import pdc_tb_pkg::*;
  `include "pdc_dfi.vh"

  localparam longint NEVER = -(64'sd1 << 40);

  typedef enum int {
    DEV_RESET,
    DEV_ACTIVE,
    DEV_PD,
    DEV_SR,
    DEV_DS
  } dev_state_t;

  // one granule reaching the array
  typedef struct {
    longint      cmd_cycle;
    longint      data_cycle;
    int          bank;
    int          row;
    int          col;
    logic [255:0] data;
    logic [31:0] mask;
    bit          masked;
  } dev_write_t;

  typedef struct {
    longint       cmd_cycle;
    int           bank;
    int           row;
    int           col;
    logic [255:0] data;
  } dev_read_t;

  // one set-point switch as the device saw it
  typedef struct {
    longint start_cycle;
    longint complete_cycle;
    longint end_cycle;
    int     sp_from;
    int     sp_to;
    longint interval_from;
    longint interval_to;
    int     debt_in;
    int     debt_out;
  } dev_switch_t;

  typedef struct {
    longint cmd_clock;
    int     bank;
    int     row;
    int     col;
    int     half;
    bit     masked;
  } wr_slot_t;

  // one command as the device saw it, for directed tests
  typedef struct {
    longint clock;
    int     op;
    int     bank;
    int     row;
    int     col;
    bit     ap;
    longint ps;
  } dev_cmd_t;

  // a stretch of device clocks at one tCK, from its first clock on
  typedef struct {
    longint    clock;
    longint    ps;
    int        tck_ps;
    pdc_timing set;
  } dev_epoch_t;

  class pdc_dev_model;
    string name;
    virtual pdc_dfi_ch_if vif;
    int seed;

    // configuration
    pdc_timing tset[3];
    pdc_config cfg;
    int sp;
    int sp_pending;
    pdc_timing loaded;

    // test knobs
    bit [2:0] rate_code;
    logic [15:0] osc_count = 16'h0400;
    int osc_step;
    bit log_writes = 1;
    bit log_reads = 1;
    longint trace_from = -1;
    longint trace_to = -1;
    bit log_cmds;
    // statistics and logs for the scoreboards
    int op_count[32];
    int row_phase[2];
    int pre_after_column;
    int col_phase[2];
    int ap_count;
    int run_count[2];
    int run_columns[2];
    int run_dir = -1;
    dev_cmd_t cmd_log[$];
    dev_write_t wr_log[$];
    dev_read_t rd_log[$];
    int debt_max;
    int debt_min;
    dev_switch_t switches[$];
    int sre_debt = -99;
    int mrr_count[256];
    int zq_start_count;
    int zq_latch_count;
    int osc_start_count;
    longint reset_low_cycle = NEVER;
    longint reset_high_cycle = NEVER;

    // state
    dev_state_t state = DEV_RESET;
    bit initialized;
    bit open[16];
    int open_row[16];
    bit ap_pending[16];
    longint ap_clock[16];
    longint ap_column[16];
    logic [7:0] mr[256];
    bit wck_synced;
    bit in_handshake;
    bit init_complete_q;
    bit reset_low;
    longint clk_disable_last = NEVER;

    // device time across clock changes
    dev_epoch_t epochs[$];
    longint clock_change = NEVER;
    int time_checks;

    // A TIMING_LOAD copies its set once both channels are idle, in a cycle the test cannot see,
    // so a test marks the request and the copy may fall anywhere from there to load_timing().
    longint load_asked = NEVER;
    pdc_timing load_next;
    int load_checks;

    // array and write bookkeeping
    logic [255:0] mem[bit [27:0]];
    longint written_at[bit [27:0]];
    int write_count[bit [27:0]];
    int pending_write[bit [27:0]];
    wr_slot_t wr_expect[longint];
    logic [127:0] wr_half0[longint];
    logic [15:0] wr_mask0[longint];
    logic [127:0] rd_expect[longint];
    logic [127:0] rd_out[$];
    bit rd_out_mrr[$];
    bit rd_mrr[longint];

    // The refresh rate follows the MR4 code only at the MRR of MR4 that returns it.
    bit [2:0] rate_in_force;
    int rate_changes;

    // refresh debt, with the interval of the last step so a change rescales the progress
    int debt[16];
    longint refresh_acc;
    longint acc_interval;

    // The controller may hold its debt at POSTPONE and at minus PULLIN, and its count is at most
    // one refresh off ours. A test that keeps both limits sets them here to POSTPONE + 1 and
    // PULLIN + 1, in per-bank refreshes, and leaves them negative where list REFABs or a
    // stopped refresh would pass them by design.
    int owed_high_limit = -1;
    int owed_low_limit = -1;
    int owed_high;
    int owed_low;
    bit owed_high_flagged;
    bit owed_low_flagged;

    // last command clocks
    longint act_start, act1_at[16], act_end[16], last_pre[16], last_rd[16], last_wr[16], last_mwr[16];
    // An auto-precharge counts its TRPPB in the set of its column command, so each bank keeps
    // the clock whose set its last precharge follows.
    longint pre_origin[16];
    longint last_refpb_bank[16];
    longint last_rd_bg[4], last_wr_bg[4];
    longint last_rd_any, last_refpb_any, last_preab, last_refab;
    longint last_mrw_end, mrw_start, last_mrr, last_mpc, last_zq_start, last_zq_latch;
    longint last_sre, last_srx, last_pde, last_pdx, last_dsx, last_cas, last_wck_stop;
    longint faw_act1[$];
    longint faw_act2[$];
    longint refpb_clock[$];
    logic [15:0] refpb_mask[$];

    // Banks refreshed by REFPB in the current round. A bank may be refreshed once per round, in
    // any order, and the round ends when every bank has had its refresh. A REFAB leaves it as is.
    logic [15:0] refpb_round;
    bit act_pending;
    int act_bank, act_row;
    bit mrw_pending;
    int mrw_arg;

    // current command, for messages
    longint now_cycle;
    int now_phase;
    string now_op;

    function new(string name, virtual pdc_dfi_ch_if vif, int seed = 1);
      this.name = name;
      this.vif = vif;
      this.seed = seed;
      for (int i = 0; i < 3; i++) tset[i] = pdc_timing::set_point(i);
      cfg = new();
      clear_history();
      restart_time();
    endfunction

    function void configure(pdc_timing sets[3], pdc_config cfg);
      for (int i = 0; i < 3; i++) tset[i] = sets[i];
      this.cfg = cfg;
      restart_time();
    endfunction

    // the set point in use, for a bench that drives the timing directly
    function void set_point(int sp);
      this.sp = sp;
      restart_time();
    endfunction

    // device time
    function void restart_time();
      epochs.delete();
      epochs.push_back('{0, 0, tset[sp].tck_ps, tset[sp]});
      clock_change = NEVER;
    endfunction

    function longint time_ps(longint clock);
      for (int i = epochs.size() - 1; i > 0; i--)
        if (clock >= epochs[i].clock) return epochs[i].ps + (clock - epochs[i].clock) * epochs[i].tck_ps;
      return epochs[0].ps + (clock - epochs[0].clock) * epochs[0].tck_ps;
    endfunction

    function dev_epoch_t epoch_at(longint clock);
      for (int i = epochs.size() - 1; i > 0; i--) if (clock >= epochs[i].clock) return epochs[i];
      return epochs[0];
    endfunction

    // The cycles of the handshake count at the shorter tCK of the two set points.
    function void handshake_time(longint clock, int tck_to);
      int tck = (tck_to < epochs[$].tck_ps) ? tck_to : epochs[$].tck_ps;
      open_epoch(clock, tck, t());
      clock_change = clock;
    endfunction

    function void open_epoch(longint clock, int tck_ps, pdc_timing set);
      dev_epoch_t entry = '{clock, time_ps(clock), tck_ps, set};
      if (epochs[$].clock == clock) void'(epochs.pop_back());
      epochs.push_back(entry);
      if (epochs.size() > 64) void'(epochs.pop_front());
    endfunction

    // Call at the END entry of the init list. Debt accrual starts from zero here.
    function void set_initialized();
      initialized = 1;
      rate_in_force = rate_code;
      refresh_acc = 0;
      acc_interval = 0;
      foreach (debt[b]) debt[b] = 0;
      debt_max = 0;
      debt_min = 0;
      refpb_round = '0;
      owed_high = 0;
      owed_low = 0;
      owed_high_flagged = 0;
      owed_low_flagged = 0;
    endfunction

    function pdc_timing t();
      return (loaded != null) ? loaded : tset[sp];
    endfunction

    // A TIMING_LOAD puts a set in force without a handshake. The next handshake ends it.
    function void load_timing(pdc_timing set);
      loaded = set;
      load_next = null;
      open_epoch(2 * vif.cycle, epochs[$].tck_ps, t());
    endfunction

    // TIMING_LOAD written, the set to come
    function void load_request(pdc_timing set);
      load_asked = 2 * vif.cycle;
      load_next = (set != null) ? set : tset[sp];
    endfunction

    // A spacing keeps the value it started with across a TIMING_LOAD. One that started between
    // the request and the copy may have either value, so it needs the smaller.
    function int started_value(longint since, int spacing, string rule);
      int old_value, new_value;
      if (load_asked == NEVER || since == NEVER || since < clock_change) return spacing;
      if (load_next != null) begin
        if (since < load_asked) return field(epoch_at(since).set, rule);
        new_value = field(load_next, rule);
        return (new_value < spacing) ? new_value : spacing;
      end
      if (since >= epochs[$].clock) return spacing;
      old_value = field(epoch_at(since).set, rule);
      load_checks++;
      if (since < load_asked || epochs[$].clock < load_asked) return old_value;
      return (old_value < spacing) ? old_value : spacing;
    endfunction

    // one refresh round in nCK at the set point and rate code in force
    function longint refresh_interval();
      longint interval = cfg.scale_interval(longint'(t().trefipb) * cfg.refresh_round(), rate_in_force);
      return (interval < 1) ? 1 : interval;
    endfunction

    // Debt in per-bank refreshes as the controller counts it: the banks' debts in rounds plus
    // the share of the round under way. A REFpb of a pair pays two banks and one refresh.
    function int owed();
      longint banks = 0;
      longint round = cfg.refresh_round();
      longint share = (acc_interval > 0) ? refresh_acc * round / acc_interval : 0;
      foreach (debt[b]) banks += debt[b];
      return int'((banks * round) / 16 + share);
    endfunction

    function void owed_check();
      int value = owed();
      if (value > owed_high) owed_high = value;
      if (value < owed_low) owed_low = value;
      if (owed_high_limit >= 0 && value > owed_high_limit) begin
        if (!owed_high_flagged) begin
          now_op = "refresh interval";
          fail("refresh debt past POSTPONE", $sformatf("%0d per-bank refreshes owed, limit %0d",
                                                       value, owed_high_limit));
        end
        owed_high_flagged = 1;
      end else owed_high_flagged = 0;
      if (owed_low_limit >= 0 && value < -owed_low_limit) begin
        if (!owed_low_flagged) begin
          now_op = "refresh interval";
          fail("refresh debt past PULLIN", $sformatf("%0d per-bank refreshes owed, limit -%0d",
                                                     value, owed_low_limit));
        end
        owed_low_flagged = 1;
      end else owed_low_flagged = 0;
    endfunction

    function void clear_history();
      act_start = NEVER;
      foreach (act_end[b]) begin
        act1_at[b] = NEVER;
        act_end[b] = NEVER;
        last_pre[b] = NEVER;
        pre_origin[b] = NEVER;
        last_rd[b] = NEVER;
        last_wr[b] = NEVER;
        last_mwr[b] = NEVER;
        last_refpb_bank[b] = NEVER;
        open[b] = 0;
        ap_pending[b] = 0;
      end
      foreach (last_rd_bg[g]) begin
        last_rd_bg[g] = NEVER;
        last_wr_bg[g] = NEVER;
      end
      last_rd_any = NEVER;
      last_refpb_any = NEVER;
      last_preab = NEVER;
      last_refab = NEVER;
      last_mrw_end = NEVER;
      mrw_start = NEVER;
      last_mrr = NEVER;
      last_mpc = NEVER;
      last_zq_start = NEVER;
      last_zq_latch = NEVER;
      last_sre = NEVER;
      last_srx = NEVER;
      last_pde = NEVER;
      last_pdx = NEVER;
      last_dsx = NEVER;
      last_cas = NEVER;
      last_wck_stop = NEVER;
      faw_act1.delete();
      faw_act2.delete();
      refpb_clock.delete();
      refpb_mask.delete();
      refpb_round = '0;
      act_pending = 0;
      mrw_pending = 0;
      wck_synced = 0;
    endfunction

    // array access
    static function bit [27:0] key(int bank, int row, int col);
      return {bank[3:0], row[17:0], col[5:0]};
    endfunction

    // Content of a granule never written. It is a hash of the address and the seed, so the
    // scoreboards can compute it too.
    function logic [255:0] initial_granule(bit [27:0] addr);
      logic [255:0] value;
      logic [63:0] x = {4'h0, addr, 32'(seed)} ^ 64'h9E37_79B9_7F4A_7C15;
      for (int i = 0; i < 4; i++) begin
        x = x + 64'h9E37_79B9_7F4A_7C15;
        x = (x ^ (x >> 30)) * 64'hBF58_476D_1CE4_E5B9;
        x = (x ^ (x >> 27)) * 64'h94D0_49BB_1331_11EB;
        x = x ^ (x >> 31);
        value[64*i+:64] = x;
      end
      return value;
    endfunction

    function logic [255:0] peek(int bank, int row, int col);
      bit [27:0] addr = key(bank, row, col);
      return mem.exists(addr) ? mem[addr] : initial_granule(addr);
    endfunction

    function void poke(int bank, int row, int col, logic [255:0] data);
      mem[key(bank, row, col)] = data;
    endfunction

    function longint last_written(int bank, int row, int col);
      bit [27:0] addr = key(bank, row, col);
      return written_at.exists(addr) ? written_at[addr] : NEVER;
    endfunction

    function int data_in_flight();
      return wr_expect.size() + rd_expect.size();
    endfunction

    function bit busy_state();
      return state == DEV_PD || state == DEV_SR || state == DEV_DS;
    endfunction

    function int worst_debt();
      int worst = -99;
      foreach (debt[b]) if (debt[b] > worst) worst = debt[b];
      return worst;
    endfunction

    // messages
    function void fail(string rule, string detail = "");
      pdc_report::error(name, rule, $sformatf("cycle %0d phase %0d %s %s", now_cycle, now_phase,
                                              now_op, detail));
    endfunction

    // A spacing that started before the last frequency handshake is checked in time. It needs
    // the smaller of its value at the old set point and at the new one, each times its own tCK,
    // because both are rounded up from one device time. A count of nCK that suits one clock
    // therefore cannot pass a spacing that is short in time at the other. A spacing that follows
    // the set of an earlier clock than its own start names that clock as origin.
    function void need(longint clock, longint since, int spacing, string rule,
                       longint origin = NEVER, int bank = -1);
      longint set_clock = (origin > NEVER) ? origin : since;
      string scope = (bank >= 0) ? $sformatf("bank %0d, ", bank) : "";
      pdc_report::checks++;
      if (since > NEVER && since < clock_change) begin
        dev_epoch_t start = epoch_at(set_clock);
        dev_epoch_t current = epoch_at(clock);
        longint old_ps = longint'(field(start.set, rule)) * start.tck_ps;
        longint new_ps = longint'(field(t(), rule)) * current.tck_ps;
        longint needed = (old_ps < new_ps) ? old_ps : new_ps;
        longint elapsed = time_ps(clock) - time_ps(since);
        time_checks++;
        if (elapsed < needed)
          fail(rule, $sformatf("%s%0d ps over %0d nCK across a switch, needs %0d ps (%0d nCK at %0d ps, %0d nCK at %0d ps)",
                               scope, elapsed, clock - since, needed, field(start.set, rule),
                               start.tck_ps, field(t(), rule), current.tck_ps));
      end else begin
        int value = started_value(set_clock, spacing, rule);
        if (clock - since < value)
          fail(rule, $sformatf("%sspacing %0d nCK, needs %0d", scope, clock - since, value));
      end
    endfunction

    // field of a set by the rule name, which starts with it
    static function int field(pdc_timing set, string rule);
      string name = rule;
      for (int i = 0; i < rule.len(); i++)
        if (rule[i] == " ") begin
          name = rule.substr(0, i - 1);
          break;
        end
      case (name)
        "TRCD": return set.trcd;
        "TRPPB": return set.trppb;
        "TRPAB": return set.trpab;
        "TRAS": return set.tras;
        "TRC": return set.trc;
        "TRRD": return set.trrd;
        "TFAW": return set.tfaw;
        "TCCDS": return set.tccds;
        "TCCDL": return set.tccdl;
        "TCCDMW": return set.tccdmw;
        "TRTP": return set.trtp;
        "TWTRS": return set.twtrs;
        "TWTRL": return set.twtrl;
        "TRTW": return set.trtw;
        "TWRPRE": return set.twrpre;
        "TPBR2PBR": return set.tpbr2pbr;
        "TPBR2ACT": return set.tpbr2act;
        "TRFCPB": return set.trfcpb;
        "TRFCAB": return set.trfcab;
        "TMRW": return set.tmrw;
        "TMRD": return set.tmrd;
        "TMRR": return set.tmrr;
        "TMPC": return set.tmpc;
        "TWCKS": return set.twcks;
        "TXP": return set.txp;
        "TCKE": return set.tcke;
        "TSR": return set.tsr;
        "TXSR": return set.txsr;
        "TXDSM": return set.txdsm;
        "TZQLAT": return set.tzqlat;
        "TZQCAL": return set.tzqcal;
        default: begin
          pdc_report::error("dev", "no timing field for a rule", rule);
          return 0;
        end
      endcase
    endfunction

    static function string op_name(int op);
      case (op)
        PDC_OP_ACT1: return "ACT1";
        PDC_OP_ACT2: return "ACT2";
        PDC_OP_PREPB: return "PREPB";
        PDC_OP_PREAB: return "PREAB";
        PDC_OP_REFPB: return "REFPB";
        PDC_OP_REFAB: return "REFAB";
        PDC_OP_RD: return "RD";
        PDC_OP_WR: return "WR";
        PDC_OP_MWR: return "MWR";
        PDC_OP_MRW1: return "MRW1";
        PDC_OP_MRW2: return "MRW2";
        PDC_OP_MRR: return "MRR";
        PDC_OP_CAS: return "CAS";
        PDC_OP_MPC: return "MPC";
        PDC_OP_SRE: return "SRE";
        PDC_OP_SRX: return "SRX";
        PDC_OP_PDE: return "PDE";
        PDC_OP_PDX: return "PDX";
        PDC_OP_DSE: return "DSE";
        PDC_OP_DSX: return "DSX";
        default: return $sformatf("op%0d", op);
      endcase
    endfunction

    static function bit is_column(int op);
      return op == PDC_OP_RD || op == PDC_OP_WR || op == PDC_OP_MWR || op == PDC_OP_MRR ||
             op == PDC_OP_CAS;
    endfunction

    static function bit has_bank(int op);
      return op == PDC_OP_ACT1 || op == PDC_OP_ACT2 || op == PDC_OP_PREPB ||
             op == PDC_OP_REFPB || op == PDC_OP_RD || op == PDC_OP_WR || op == PDC_OP_MWR;
    endfunction

    function logic [15:0] bank_mask(int op, int bank, bit ap);
      logic [15:0] mask = 16'(1) << bank;
      if (op == PDC_OP_REFPB && ap) mask |= 16'(1) << (bank ^ 8);
      return has_bank(op) ? mask : 16'h0;
    endfunction

    function void wck_stop(longint clock);
      wck_synced = 0;
      last_wck_stop = clock;
    endfunction

    function bit all_idle();
      foreach (open[b]) if (open[b]) return 0;
      return 1;
    endfunction

    // An auto-precharge becomes a PREPB at its own clock.
    function void settle_precharges(longint clock);
      foreach (ap_pending[b]) begin
        if (ap_pending[b] && ap_clock[b] <= clock) begin
          ap_pending[b] = 0;
          open[b] = 0;
          last_pre[b] = ap_clock[b];
          pre_origin[b] = ap_column[b];
        end
      end
    endfunction

    // spacings of one bank before its refresh
    function void refresh_spacings(longint k, int b);
      pdc_timing tm = t();
      need(k, act_end[b], tm.trc, "TRC", NEVER, b);
      need(k, last_pre[b], tm.trppb, "TRPPB", pre_origin[b], b);
      need(k, last_refpb_bank[b], tm.trfcpb, "TRFCPB", NEVER, b);
    endfunction

    // the main step, called once per cycle on the falling edge
    function void step();
      longint cy = vif.cycle;
      bit valid[2];
      int op[2], bank[2];
      logic [15:0] mask[2];

      now_cycle = cy;
      now_phase = 0;
      now_op = "";

      // reset pin
      if (vif.dfi_reset_n !== 1'b1) begin
        if (!reset_low) begin
          reset_low = 1;
          reset_low_cycle = cy;
          state = DEV_RESET;
          initialized = 0;
          clear_history();
          wck_stop(2 * cy);
          wr_expect.delete();
          wr_half0.delete();
          wr_mask0.delete();
          rd_expect.delete();
          rd_out.delete();
          rd_out_mrr.delete();
          rd_mrr.delete();
          pending_write.delete();
        end
      end else begin
        if (reset_low) reset_high_cycle = cy;
        reset_low = 0;
      end

      // last rise of init_complete inside a switch's handshake
      if (in_handshake && vif.dfi_init_complete === 1'b1 && !init_complete_q &&
          switches.size() != 0 && switches[$].end_cycle < 0)
        switches[$].complete_cycle = cy;
      init_complete_q = (vif.dfi_init_complete === 1'b1);

      // init and frequency handshake
      if (vif.dfi_init_start === 1'b1 && !in_handshake) begin
        in_handshake = 1;
        sp_pending = vif.dfi_frequency;
        now_op = "init_start";
        if (!(reset_low || state == DEV_RESET || state == DEV_SR))
          fail("handshake outside self-refresh or reset", $sformatf("state %s", state.name()));
        if (act_pending || mrw_pending) fail("handshake inside a two-part command");
        wck_stop(2 * cy);
        if (sp_pending <= 2) handshake_time(2 * cy, tset[sp_pending].tck_ps);
        if (initialized && state == DEV_SR) begin
          dev_switch_t entry;
          entry.start_cycle = cy;
          entry.complete_cycle = -1;
          entry.end_cycle = -1;
          entry.sp_from = sp;
          entry.sp_to = sp_pending;
          entry.interval_from = refresh_interval();
          entry.interval_to = 0;
          entry.debt_in = worst_debt();
          entry.debt_out = -99;
          switches.push_back(entry);
        end
      end else if (vif.dfi_init_start !== 1'b1 && in_handshake) begin
        in_handshake = 0;
        if (sp_pending <= 2) sp = sp_pending;
        loaded = null;

        // a new TREFIPB starts a new interval, which runs from the final SRX
        if (t().trefipb != epochs[$].set.trefipb) begin
          refresh_acc = 0;
          acc_interval = 0;
        end
        wck_stop(2 * cy);
        open_epoch(2 * cy, tset[sp].tck_ps, tset[sp]);
        if (switches.size() != 0 && switches[$].end_cycle < 0) begin
          switches[$].end_cycle = cy;
          switches[$].interval_to = refresh_interval();
          switches[$].debt_out = worst_debt();
          now_op = "frequency handshake";
          if (switches[$].debt_out != switches[$].debt_in)
            fail("refresh debt changed across the frequency handshake",
                 $sformatf("%0d before, %0d after", switches[$].debt_in, switches[$].debt_out));
        end
      end

      // per-cycle command rules
      valid[0] = vif.dfi_cmd_valid_ph0 === 1'b1;
      valid[1] = vif.dfi_cmd_valid_ph1 === 1'b1;
      op[0] = vif.dfi_cmd_op_ph0;
      op[1] = vif.dfi_cmd_op_ph1;
      bank[0] = vif.dfi_cmd_bank_ph0;
      bank[1] = vif.dfi_cmd_bank_ph1;
      mask[0] = bank_mask(op[0], bank[0], vif.dfi_cmd_ap_ph0);
      mask[1] = bank_mask(op[1], bank[1], vif.dfi_cmd_ap_ph1);
      if (valid[0] && valid[1]) begin
        now_op = $sformatf("%s+%s", op_name(op[0]), op_name(op[1]));
        if (is_column(op[0]) == is_column(op[1])) fail("two commands of one class in a cycle");
        if ((mask[0] & mask[1]) != 0) fail("row and column command to one bank in a cycle");
      end

      for (int p = 0; p < 2; p++) begin
        longint clock = 2 * cy + p;
        now_phase = p;
        settle_precharges(clock);
        if (valid[p]) begin
          if (p == 0)
            command(clock, vif.dfi_cmd_op_ph0, vif.dfi_cmd_bank_ph0, vif.dfi_cmd_row_ph0,
                    vif.dfi_cmd_col_ph0, vif.dfi_cmd_ap_ph0);
          else
            command(clock, vif.dfi_cmd_op_ph1, vif.dfi_cmd_bank_ph1, vif.dfi_cmd_row_ph1,
                    vif.dfi_cmd_col_ph1, vif.dfi_cmd_ap_ph1);
        end
        if (p == 0)
          write_phase(clock, vif.dfi_wrdata_en_ph0 === 1'b1, vif.dfi_wrdata_ph0,
                      vif.dfi_wrdata_mask_ph0);
        else
          write_phase(clock, vif.dfi_wrdata_en_ph1 === 1'b1, vif.dfi_wrdata_ph1,
                      vif.dfi_wrdata_mask_ph1);
        read_phase(clock, p == 0 ? vif.dfi_rddata_en_ph0 === 1'b1 : vif.dfi_rddata_en_ph1 === 1'b1);
      end

      // device clock stop
      now_phase = 0;
      if (vif.dfi_dram_clk_disable === 1'b1) begin
        now_op = "dram_clk_disable";
        if (!(state == DEV_PD || state == DEV_SR || state == DEV_DS))
          fail("clock stopped outside power-down or self-refresh", $sformatf("state %s", state.name()));
        clk_disable_last = cy;
      end

      // refresh debt accrues on the device clock outside self-refresh
      if (initialized && !reset_low && state != DEV_SR && state != DEV_DS) begin
        longint interval = refresh_interval();
        // A new set point or rate code keeps the share of the interval already run, so the
        // deadline after a switch is the new interval less the time served under the old one.
        if (acc_interval != 0 && interval != acc_interval)
          refresh_acc = refresh_acc * interval / acc_interval;
        acc_interval = interval;
        refresh_acc += 2;
        while (refresh_acc >= interval) begin
          refresh_acc -= interval;
          foreach (debt[b]) begin
            debt[b]++;
            if (debt[b] > debt_max) debt_max = debt[b];
          end
          foreach (debt[b]) begin
            if (debt[b] > 8) begin
              now_op = "refresh interval";
              fail("refresh debt above 8", $sformatf("bank %0d debt %0d", b, debt[b]));
            end
          end
        end
      end
      if (initialized && !reset_low) owed_check();
    endfunction

    function void command(longint k, int op, int bank, int row, int col, bit ap);
      pdc_timing tm = t();
      int bg = bank >> 2;
      bit [27:0] addr;

      now_op = $sformatf("%s b%0d r%0h c%0d%s", op_name(op), bank, row, col, ap ? " ap" : "");
      op_count[op[4:0]]++;
      if (is_column(op)) col_phase[now_phase]++;
      else row_phase[now_phase]++;
      if (log_cmds) cmd_log.push_back('{k, op, bank, row, col, ap, time_ps(k)});
      count_run(op, ap);
      if (now_cycle >= trace_from && now_cycle <= trace_to)
        $display("%s: cycle %0d phase %0d %s", name, now_cycle, now_phase, now_op);
      pdc_report::checks++;

      // gates
      if (op < PDC_OP_ACT1 || op > PDC_OP_DSX) begin
        fail("illegal opcode");
        return;
      end
      if (reset_low) fail("command while dfi_reset_n is low");
      if (in_handshake) fail("command during an init or frequency handshake");
      if (vif.dfi_dram_clk_disable === 1'b1) fail("command with the device clock stopped");
      if (clk_disable_last >= now_cycle - 2 && (op == PDC_OP_PDX || op == PDC_OP_SRX))
        fail("PDX or SRX within 2 cycles of the clock restart");
      case (state)
        DEV_PD: if (op != PDC_OP_PDX) fail("command in power-down");
        DEV_SR:
        if (!(op == PDC_OP_SRX || op == PDC_OP_DSE || op == PDC_OP_MRW1 || op == PDC_OP_MRW2))
          fail("command in self-refresh");
        DEV_DS: if (op != PDC_OP_DSX) fail("command in deep sleep");
        default: ;
      endcase
      if (state != DEV_SR && (op == PDC_OP_SRX || op == PDC_OP_DSE)) fail("SRX or DSE outside self-refresh");
      if (state != DEV_PD && op == PDC_OP_PDX) fail("PDX outside power-down");
      if (state != DEV_DS && op == PDC_OP_DSX) fail("DSX outside deep sleep");
      if (state == DEV_RESET) state = DEV_ACTIVE;

      // two-part commands
      if (!is_column(op)) begin
        if (act_pending && op != PDC_OP_ACT2) begin
          fail("row command between ACT1 and ACT2");
          act_pending = 0;
        end
        if (mrw_pending && op != PDC_OP_MRW2) begin
          fail("row command between MRW1 and MRW2");
          mrw_pending = 0;
        end
      end

      // spacing from commands that block every command
      if (op != PDC_OP_ACT2 && op != PDC_OP_MRW2) begin
        need(k, last_refab, tm.trfcab, "TRFCAB");
        need(k, last_mrr, tm.tmrr, "TMRR");
        need(k, last_mpc, tm.tmpc, "TMPC");
        need(k, last_zq_latch, tm.tzqlat, "TZQLAT");
        need(k, last_srx, tm.txsr, "TXSR");
        need(k, last_pdx, tm.txp, "TXP");
        need(k, last_dsx, tm.txdsm, "TXDSM");
        if (op == PDC_OP_MRW1) need(k, last_mrw_end, tm.tmrw, "TMRW");
        else need(k, last_mrw_end, tm.tmrd, "TMRD");
      end

      case (op)
        PDC_OP_ACT1: begin
          if (open[bank]) fail("ACT to an open bank");
          need(k, act_end[bank], tm.trc, "TRC");
          foreach (act1_at[b]) if (b != bank) need(k, act1_at[b], tm.trrd, "TRRD between ACT1s");
          if (faw_act1.size() == 4) need(k, faw_act1[0], tm.tfaw, "TFAW between ACT1s");
          need(k, last_pre[bank], tm.trppb, "TRPPB", pre_origin[bank]);
          need(k, last_preab, tm.trpab, "TRPAB");
          need(k, last_refpb_bank[bank], tm.trfcpb, "TRFCPB");
          foreach (refpb_clock[i])
            if (!refpb_mask[i][bank]) need(k, refpb_clock[i], tm.tpbr2act, "TPBR2ACT");
          act_pending = 1;
          act_bank = bank;
          act_row = row;
          act_start = k;
          act1_at[bank] = k;
          faw_act1.push_back(k);
          if (faw_act1.size() > 4) void'(faw_act1.pop_front());
        end

        PDC_OP_ACT2: begin
          if (!act_pending) fail("ACT2 without ACT1");
          else begin
            if (bank != act_bank || row != act_row) fail("ACT2 bank or row differs from ACT1");
            if (k - act_start > tm.taad) fail("TAAD", $sformatf("ACT2 %0d nCK after ACT1", k - act_start));
            else if (k - act_start != 2)
              fail("ACT2 not one cycle after ACT1", $sformatf("%0d nCK after it", k - act_start));
            foreach (act_end[b]) if (b != bank) need(k, act_end[b], tm.trrd, "TRRD between ACT2s");
            if (faw_act2.size() == 4) need(k, faw_act2[0], tm.tfaw, "TFAW between ACT2s");
            act_pending = 0;
            open[bank] = 1;
            open_row[bank] = row;
            act_end[bank] = k;
            faw_act2.push_back(k);
            if (faw_act2.size() > 4) void'(faw_act2.pop_front());
          end
        end

        PDC_OP_PREPB: begin
          if (open[bank] && !ap_pending[bank]) begin
            if (k - last_rd[bank] <= tm.trtp + 1 || k - last_wr[bank] <= tm.twrpre + 1) pre_after_column++;
            need(k, act_end[bank], tm.tras, "TRAS");
            need(k, last_rd[bank], tm.trtp, "TRTP");
            need(k, last_wr[bank], tm.twrpre, "TWRPRE");
            open[bank] = 0;
            last_pre[bank] = k;
            pre_origin[bank] = k;
          end else if (ap_pending[bank]) begin
            fail("PREPB to a bank with auto-precharge pending");
          end
        end

        PDC_OP_PREAB: begin
          foreach (open[b]) begin
            if (ap_pending[b]) fail("PREAB with auto-precharge pending", $sformatf("bank %0d", b));
            if (open[b]) begin
              need(k, act_end[b], tm.tras, "TRAS");
              need(k, last_rd[b], tm.trtp, "TRTP");
              need(k, last_wr[b], tm.twrpre, "TWRPRE");
              open[b] = 0;
            end
          end
          last_preab = k;
        end

        PDC_OP_REFPB: begin
          logic [15:0] covered = bank_mask(op, bank, ap);
          need(k, last_refpb_any, tm.tpbr2pbr, "TPBR2PBR");
          need(k, last_preab, tm.trpab, "TRPAB");
          foreach (open[b]) begin
            if (covered[b]) begin
              if (open[b]) fail("REFPB to an open bank", $sformatf("bank %0d", b));
              refresh_spacings(k, b);
              last_refpb_bank[b] = k;
              pay_refresh(b);
            end
          end
          if (initialized) begin
            if ((refpb_round & covered) != '0)
              fail("REFPB to a bank refreshed in this round",
                   $sformatf("banks %h, refreshed %h", covered, refpb_round));
            refpb_round |= covered;
            if (refpb_round == '1) refpb_round = '0;
          end
          last_refpb_any = k;
          refpb_clock.push_back(k);
          refpb_mask.push_back(covered);
          if (refpb_clock.size() > 8) begin
            void'(refpb_clock.pop_front());
            void'(refpb_mask.pop_front());
          end
        end

        PDC_OP_REFAB: begin
          if (!all_idle()) fail("REFAB with a bank open");
          need(k, last_preab, tm.trpab, "TRPAB");
          foreach (open[b]) refresh_spacings(k, b);
          foreach (debt[b]) pay_refresh(b);
          last_refab = k;
        end

        PDC_OP_RD, PDC_OP_WR, PDC_OP_MWR: begin
          if (!open[bank]) fail("column command to a closed bank");
          else if (ap_pending[bank]) fail("column command after an auto-precharge to its bank");
          need(k, act_end[bank], tm.trcd, "TRCD");
          wck_column(k);
          if (op == PDC_OP_RD) begin
            foreach (last_rd_bg[g])
              need(k, last_rd_bg[g], g == bg ? tm.tccdl : tm.tccds, g == bg ? "TCCDL" : "TCCDS");
            foreach (last_wr_bg[g])
              need(k, last_wr_bg[g], g == bg ? tm.twtrl : tm.twtrs, g == bg ? "TWTRL" : "TWTRS");
          end else begin
            foreach (last_wr_bg[g])
              need(k, last_wr_bg[g], g == bg ? tm.tccdl : tm.tccds, g == bg ? "TCCDL" : "TCCDS");
            need(k, last_rd_any, tm.trtw, "TRTW");
            if (op == PDC_OP_MWR) need(k, last_mwr[bank], tm.tccdmw, "TCCDMW");
          end
          addr = key(bank, open_row[bank], col);
          if (op == PDC_OP_RD) begin
            logic [255:0] data = peek(bank, open_row[bank], col);
            if (pending_write.exists(addr) && pending_write[addr] > 0)
              fail("RD before the write data of its granule has arrived");
            last_rd[bank] = k;
            last_rd_bg[bg] = k;
            last_rd_any = k;
            expect_read(k, data);
            if (log_reads) rd_log.push_back('{k >> 1, bank, open_row[bank], col, data});
            if (ap) schedule_ap(k, bank, k + tm.trtp);
          end else begin
            wr_slot_t slot = '{k, bank, open_row[bank], col, 0, op == PDC_OP_MWR};
            last_wr[bank] = k;
            last_wr_bg[bg] = k;
            if (op == PDC_OP_MWR) last_mwr[bank] = k;
            if (wr_expect.exists(k + tm.wlph) || wr_expect.exists(k + tm.wlph + 1))
              fail("write data phases overlap");
            wr_expect[k + tm.wlph] = slot;
            slot.half = 1;
            wr_expect[k + tm.wlph + 1] = slot;
            if (pending_write.exists(addr)) pending_write[addr]++;
            else pending_write[addr] = 1;
            if (ap) schedule_ap(k, bank, k + tm.twrpre);
          end
        end

        PDC_OP_MRW1: begin
          mrw_pending = 1;
          mrw_arg = row;
          mrw_start = k;
        end

        PDC_OP_MRW2: begin
          if (!mrw_pending) fail("MRW2 without MRW1");
          else begin
            if (row[15:0] != mrw_arg[15:0]) fail("MRW2 register or operand differs from MRW1");
            if (k - mrw_start > tm.taad) fail("TAAD", $sformatf("MRW2 %0d nCK after MRW1", k - mrw_start));
            else if (k - mrw_start != 2)
              fail("MRW2 not one cycle after MRW1", $sformatf("%0d nCK after it", k - mrw_start));
            mrw_pending = 0;
            mr[row[15:8]] = row[7:0];
            last_mrw_end = k;
          end
        end

        PDC_OP_MRR: begin
          logic [255:0] data = '0;
          wck_column(k);
          data[7:0] = mode_register(row[15:8]);
          expect_read(k, data, 1);
          mrr_count[row[15:8]]++;
          if (row[15:8] == PDC_MR_REFRESH_RATE && rate_code != rate_in_force) begin
            rate_in_force = rate_code;
            rate_changes++;
          end
          if (row[15:8] == PDC_MR_OSC_MSB) osc_count += 16'(osc_step);
          last_mrr = k;
        end

        PDC_OP_CAS: last_cas = k;

        PDC_OP_MPC: begin
          if (row[7:0] == PDC_MPC_ZQ_START) begin
            last_zq_start = k;
            zq_start_count++;
          end
          if (row[7:0] == PDC_MPC_ZQ_LATCH) begin
            need(k, last_zq_start, tm.tzqcal, "TZQCAL");
            last_zq_latch = k;
            zq_latch_count++;
          end
          if (row[7:0] == PDC_MPC_OSC_START) osc_start_count++;
          last_mpc = k;
        end

        PDC_OP_SRE: begin
          if (!all_idle()) fail("SRE with a bank open");
          if (state == DEV_ACTIVE) state = DEV_SR;
          else fail("SRE outside the active state");
          sre_debt = worst_debt();
          last_sre = k;
          wck_stop(k);
        end

        PDC_OP_SRX: begin
          need(k, last_sre, tm.tsr, "TSR");
          state = DEV_ACTIVE;
          last_srx = k;
        end

        PDC_OP_PDE: begin
          if (!all_idle()) fail("PDE with a bank open");
          if (state == DEV_ACTIVE) state = DEV_PD;
          else fail("PDE outside the active state");
          last_pde = k;
          wck_stop(k);
        end

        PDC_OP_PDX: begin
          need(k, last_pde, tm.tcke, "TCKE");
          state = DEV_ACTIVE;
          last_pdx = k;
        end

        PDC_OP_DSE: begin
          state = DEV_DS;
          wck_stop(k);
        end

        PDC_OP_DSX: begin
          state = DEV_SR;
          last_dsx = k;
        end

        default: ;
      endcase
    endfunction

    // Runs of reads and of writes in the column stream. A run is counted when it starts.
    function void count_run(int op, bit ap);
      int dir;
      if (ap && (op == PDC_OP_RD || op == PDC_OP_WR || op == PDC_OP_MWR)) ap_count++;
      if (op == PDC_OP_RD) dir = 0;
      else if (op == PDC_OP_WR || op == PDC_OP_MWR) dir = 1;
      else return;
      if (dir != run_dir) run_count[dir]++;
      run_columns[dir]++;
      run_dir = dir;
    endfunction

    function void wck_column(longint k);
      if (wck_synced) return;
      if (last_cas <= last_wck_stop) fail("column command after a WCK stop without CAS");
      else need(k, last_cas, t().twcks, "TWCKS");
      wck_synced = 1;
    endfunction

    function void schedule_ap(longint k, int bank, longint clock);
      int tras = started_value(act_end[bank], t().tras, "TRAS");
      ap_pending[bank] = 1;
      ap_clock[bank] = clock;
      ap_column[bank] = k;
      if (clock - act_end[bank] < tras)
        fail("TRAS", $sformatf("auto-precharge %0d nCK after ACT, needs %0d", clock - act_end[bank], tras));
    endfunction

    function logic [7:0] mode_register(int ma);
      if (ma == PDC_MR_REFRESH_RATE) return {mr[ma][7:3], rate_code};
      if (ma == PDC_MR_OSC_LSB) return osc_count[7:0];
      if (ma == PDC_MR_OSC_MSB) return osc_count[15:8];
      return mr[ma];
    endfunction

    function void pay_refresh(int b);
      if (!initialized) return;
      debt[b]--;
      if (debt[b] < debt_min) debt_min = debt[b];
      if (debt[b] < -8) fail("refresh debt below -8", $sformatf("bank %0d debt %0d", b, debt[b]));
    endfunction

    function void expect_read(longint k, logic [255:0] data, bit mrr = 0);
      longint first = k + t().rlph;
      if (rd_expect.exists(first) || rd_expect.exists(first + 1)) fail("read data phases overlap");
      rd_expect[first] = data[127:0];
      rd_expect[first+1] = data[255:128];
      rd_mrr[first] = mrr;
      rd_mrr[first+1] = mrr;
    endfunction

    function void write_phase(longint k, bit en, logic [127:0] data, logic [15:0] mask);
      if (!wr_expect.exists(k)) begin
        if (en) begin
          now_op = "wrdata_en";
          fail("write data in a phase without a write");
        end
        return;
      end
      begin
        wr_slot_t slot = wr_expect[k];
        wr_expect.delete(k);
        now_op = $sformatf("write data of b%0d c%0d", slot.bank, slot.col);
        if (!en) begin
          fail("write data missing", $sformatf("half %0d, WLPH %0d", slot.half, t().wlph));
          data = 'x;
          mask = slot.masked ? '1 : '0;
        end
        if (!slot.masked && mask != 0) fail("mask bit set on WR data");
        if (slot.half == 0) begin
          wr_half0[slot.cmd_clock] = data;
          wr_mask0[slot.cmd_clock] = mask;
        end else begin
          bit [27:0] addr = key(slot.bank, slot.row, slot.col);
          logic [255:0] value = peek(slot.bank, slot.row, slot.col);
          logic [255:0] full = {data, wr_half0[slot.cmd_clock]};
          logic [31:0] full_mask = {mask, wr_mask0[slot.cmd_clock]};
          wr_half0.delete(slot.cmd_clock);
          wr_mask0.delete(slot.cmd_clock);
          for (int i = 0; i < 32; i++) if (!full_mask[i]) value[8*i+:8] = full[8*i+:8];
          mem[addr] = value;
          written_at[addr] = now_cycle;
          if (write_count.exists(addr)) write_count[addr]++;
          else write_count[addr] = 1;
          pending_write[addr]--;
          if (log_writes)
            wr_log.push_back('{slot.cmd_clock >> 1, now_cycle, slot.bank, slot.row, slot.col, full,
                               full_mask, slot.masked});
        end
      end
    endfunction

    // Every enabled read phase yields one half for the PHY, so the PHY stays in step even after
    // an error.
    function void read_phase(longint k, bit en);
      if (rd_expect.exists(k)) begin
        if (!en) begin
          now_op = "rddata_en";
          fail("read enable missing", $sformatf("RLPH %0d", t().rlph));
        end else begin
          rd_out.push_back(rd_expect[k]);
          rd_out_mrr.push_back(rd_mrr[k]);
        end
        rd_expect.delete(k);
        rd_mrr.delete(k);
      end else if (en) begin
        now_op = "rddata_en";
        fail("read enable in a phase without a read");
        rd_out.push_back('0);
        rd_out_mrr.push_back(0);
      end
    endfunction

    // end-of-test checks
    function void final_check();
      now_op = "end of test";
      if (wr_expect.size() != 0) fail("write data still expected", $sformatf("%0d phases", wr_expect.size()));
      if (rd_expect.size() != 0) fail("read enables still expected", $sformatf("%0d phases", rd_expect.size()));
    endfunction

    function string sprint_stats();
      return $sformatf("%s: ACT %0d RD %0d WR %0d MWR %0d PREPB %0d PREAB %0d AP %0d REFPB %0d REFAB %0d CAS %0d debt %0d..%0d",
                       name, op_count[PDC_OP_ACT1], op_count[PDC_OP_RD], op_count[PDC_OP_WR],
                       op_count[PDC_OP_MWR], op_count[PDC_OP_PREPB], op_count[PDC_OP_PREAB], ap_count,
                       op_count[PDC_OP_REFPB], op_count[PDC_OP_REFAB], op_count[PDC_OP_CAS],
                       debt_min, debt_max);
    endfunction

    function string sprint_switch(int i);
      dev_switch_t entry = switches[i];
      return $sformatf("%s: switch %0d->%0d at cycle %0d..%0d, round %0d->%0d nCK, debt %0d->%0d",
                       name, entry.sp_from, entry.sp_to, entry.start_cycle, entry.end_cycle,
                       entry.interval_from, entry.interval_to, entry.debt_in, entry.debt_out);
    endfunction
  endclass

endpackage
