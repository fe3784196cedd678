// Cover points of the top bench as covergroups, read back from the coverage database

// Several points look into the channels, so the whole module is left out of a netlist build.
`ifndef PDC_GATE_NETLIST

module pdc_top_cov;

  `include "pdc_params.vh"
  `include "pdc_regmap.vh"

  localparam [4:0] OP_ACT1 = 5'd1;
  localparam [4:0] OP_WR = 5'd8;
  localparam [4:0] OP_MWR = 5'd9;
  localparam [4:0] OP_SRE = 5'd15;
  localparam [4:0] OP_SRX = 5'd16;
  localparam [4:0] OP_PDE = 5'd17;
  localparam [4:0] OP_PDX = 5'd18;
  localparam [4:0] OP_DSE = 5'd19;
  localparam [4:0] OP_DSX = 5'd20;

  localparam [1:0] DEV_ACTIVE = 2'd0;
  localparam [1:0] DEV_PD = 2'd1;
  localparam [1:0] DEV_SR = 2'd2;
  localparam [1:0] DEV_DS = 2'd3;

  // granules of a partial write that has left the controller stay interesting this long
  localparam integer GONE_WINDOW = 64;
  // a queue counts as full at a reset when it was full this recently
  localparam integer FULL_WINDOW = 256;
  // a switch requested this soon after an SRX counts as straight out of self-refresh
  localparam integer SRX_WINDOW = 64;

  typedef struct packed {
    logic [27:0] key;
    logic masked;
  } write_t;

  wire clk = tb_top.clk;
  wire rst_n = tb_top.sys.rst_n;
  reg rst_n_q;

  initial rst_n_q = 1'b0;

  always @(posedge clk) rst_n_q <= rst_n;

  // one bin per point, hit in every sampled cycle where the condition holds
  `define PDC_POINT(name, expr) name: coverpoint (expr) {bins hit = {1'b1};}

  // Command kinds per phase, both channels. Sampled only out of reset, because the DFI
  // outputs hold their random start values until the first clock edge of the reset.
  wire [20:0] cmd_ph0;
  wire [20:0] cmd_ph1;

  genvar op;
  generate
    for (op = 0; op <= 20; op = op + 1) begin : g_op
      assign cmd_ph0[op] = rst_n && rst_n_q && ((tb_top.dfi_cmd_valid_ph0[0] && tb_top.dfi_cmd_op_ph0[4:0] == op) ||
                           (tb_top.dfi_cmd_valid_ph0[1] && tb_top.dfi_cmd_op_ph0[9:5] == op));
      assign cmd_ph1[op] = rst_n && rst_n_q && ((tb_top.dfi_cmd_valid_ph1[0] && tb_top.dfi_cmd_op_ph1[4:0] == op) ||
                           (tb_top.dfi_cmd_valid_ph1[1] && tb_top.dfi_cmd_op_ph1[9:5] == op));
    end
  endgenerate

  // one point a line, because points of one source line share a key in the database
  covergroup cg_command @(posedge clk);
    `PDC_POINT(cmd_ACT1_ph0, cmd_ph0[1])
    `PDC_POINT(cmd_ACT1_ph1, cmd_ph1[1])
    `PDC_POINT(cmd_ACT2_ph0, cmd_ph0[2])
    `PDC_POINT(cmd_ACT2_ph1, cmd_ph1[2])
    `PDC_POINT(cmd_PREPB_ph0, cmd_ph0[3])
    `PDC_POINT(cmd_PREPB_ph1, cmd_ph1[3])
    `PDC_POINT(cmd_PREAB_ph0, cmd_ph0[4])
    `PDC_POINT(cmd_PREAB_ph1, cmd_ph1[4])
    `PDC_POINT(cmd_REFPB_ph0, cmd_ph0[5])
    `PDC_POINT(cmd_REFPB_ph1, cmd_ph1[5])
    `PDC_POINT(cmd_REFAB_ph0, cmd_ph0[6])
    `PDC_POINT(cmd_REFAB_ph1, cmd_ph1[6])
    `PDC_POINT(cmd_RD_ph0, cmd_ph0[7])
    `PDC_POINT(cmd_RD_ph1, cmd_ph1[7])
    `PDC_POINT(cmd_WR_ph0, cmd_ph0[8])
    `PDC_POINT(cmd_WR_ph1, cmd_ph1[8])
    `PDC_POINT(cmd_MWR_ph0, cmd_ph0[9])
    `PDC_POINT(cmd_MWR_ph1, cmd_ph1[9])
    `PDC_POINT(cmd_MRW1_ph0, cmd_ph0[10])
    `PDC_POINT(cmd_MRW1_ph1, cmd_ph1[10])
    `PDC_POINT(cmd_MRW2_ph0, cmd_ph0[11])
    `PDC_POINT(cmd_MRW2_ph1, cmd_ph1[11])
    `PDC_POINT(cmd_MRR_ph0, cmd_ph0[12])
    `PDC_POINT(cmd_MRR_ph1, cmd_ph1[12])
    `PDC_POINT(cmd_CAS_ph0, cmd_ph0[13])
    `PDC_POINT(cmd_CAS_ph1, cmd_ph1[13])
    `PDC_POINT(cmd_MPC_ph0, cmd_ph0[14])
    `PDC_POINT(cmd_MPC_ph1, cmd_ph1[14])
    `PDC_POINT(cmd_SRE_ph0, cmd_ph0[15])
    `PDC_POINT(cmd_SRE_ph1, cmd_ph1[15])
    `PDC_POINT(cmd_SRX_ph0, cmd_ph0[16])
    `PDC_POINT(cmd_SRX_ph1, cmd_ph1[16])
    `PDC_POINT(cmd_PDE_ph0, cmd_ph0[17])
    `PDC_POINT(cmd_PDE_ph1, cmd_ph1[17])
    `PDC_POINT(cmd_PDX_ph0, cmd_ph0[18])
    `PDC_POINT(cmd_PDX_ph1, cmd_ph1[18])
    `PDC_POINT(cmd_DSE_ph0, cmd_ph0[19])
    `PDC_POINT(cmd_DSE_ph1, cmd_ph1[19])
    `PDC_POINT(cmd_DSX_ph0, cmd_ph0[20])
    `PDC_POINT(cmd_DSX_ph1, cmd_ph1[20])
  endgroup

  cg_command command_points = new;

  // AXI error responses of every port
  wire [3:0] r_beat = tb_top.s_rvalid & tb_top.s_rready;
  wire [3:0] b_beat = tb_top.s_bvalid & tb_top.s_bready;
  reg [3:0] r_slverr;
  reg [3:0] r_decerr;
  reg [3:0] b_slverr;
  reg [3:0] b_decerr;
  integer port;

  always @(*) begin
    for (port = 0; port < 4; port = port + 1) begin
      r_slverr[port] = r_beat[port] && tb_top.s_rresp[2*port+:2] == PDC_RESP_SLVERR;
      r_decerr[port] = r_beat[port] && tb_top.s_rresp[2*port+:2] == PDC_RESP_DECERR;
      b_slverr[port] = b_beat[port] && tb_top.s_bresp[2*port+:2] == PDC_RESP_SLVERR;
      b_decerr[port] = b_beat[port] && tb_top.s_bresp[2*port+:2] == PDC_RESP_DECERR;
    end
  end

  covergroup cg_axi_error @(posedge clk);
    `PDC_POINT(axi_read_slverr, |r_slverr)
    `PDC_POINT(axi_read_decerr, |r_decerr)
    `PDC_POINT(axi_write_slverr, |b_slverr)
    `PDC_POINT(axi_write_decerr, |b_decerr)
  endgroup

  cg_axi_error axi_error_points = new;

  // interrupt sources as read from INT_STATUS
  wire apb_int_read = tb_top.apb.psel && tb_top.apb.penable && tb_top.apb.pready &&
                      !tb_top.apb.pwrite && tb_top.apb.paddr[11:0] == PDC_REG_INT_STATUS;
  wire [12:0] int_seen = apb_int_read ? tb_top.apb.prdata[12:0] : 13'd0;

  covergroup cg_interrupt @(posedge tb_top.pclk);
    `PDC_POINT(int_list_done, int_seen[0])
    `PDC_POINT(int_list_err, int_seen[1])
    `PDC_POINT(int_freq_done, int_seen[2])
    `PDC_POINT(int_phy_timeout, int_seen[3])
    `PDC_POINT(int_ref_overflow_ch0, int_seen[4])
    `PDC_POINT(int_ref_overflow_ch1, int_seen[5])
    `PDC_POINT(int_mr4_alarm_ch0, int_seen[6])
    `PDC_POINT(int_mr4_alarm_ch1, int_seen[7])
    `PDC_POINT(int_osc_drift_ch0, int_seen[8])
    `PDC_POINT(int_osc_drift_ch1, int_seen[9])
    `PDC_POINT(int_retrain_done, int_seen[10])
    `PDC_POINT(int_freq_err, int_seen[11])
    `PDC_POINT(int_mrr_timeout, int_seen[12])
  endgroup

  cg_interrupt interrupt_points = new;

  // A switch is the only state not visible on the PHY bundle, so we take it from the
  // frequency-change unit.
  wire freq_busy = tb_top.dut.freq_busy;
  reg freq_busy_q;

  always @(posedge clk) freq_busy_q <= freq_busy;

  wire switch_start = freq_busy && !freq_busy_q;

  // per channel: device state from the commands, data in flight, switches, PHY update
  genvar ch;
  generate
    for (ch = 0; ch < 2; ch = ch + 1) begin : g_ch
      wire [4:0] op_ph0 = tb_top.dfi_cmd_op_ph0[ch*5+:5];
      wire [4:0] op_ph1 = tb_top.dfi_cmd_op_ph1[ch*5+:5];
      wire valid_ph0 = tb_top.dfi_cmd_valid_ph0[ch];
      wire valid_ph1 = tb_top.dfi_cmd_valid_ph1[ch];
      wire [27:0] key_ph0 = {tb_top.dfi_cmd_col_ph0[ch*6+:6], tb_top.dfi_cmd_row_ph0[ch*18+:18],
                             tb_top.dfi_cmd_bank_ph0[ch*4+:4]};
      wire [27:0] key_ph1 = {tb_top.dfi_cmd_col_ph1[ch*6+:6], tb_top.dfi_cmd_row_ph1[ch*18+:18],
                             tb_top.dfi_cmd_bank_ph1[ch*4+:4]};
      wire wrdata_ph0 = tb_top.dfi_wrdata_en_ph0[ch];
      wire wrdata_ph1 = tb_top.dfi_wrdata_en_ph1[ch];
      wire rddata_en_ph0 = tb_top.dfi_rddata_en_ph0[ch];
      wire rddata_en_ph1 = tb_top.dfi_rddata_en_ph1[ch];
      wire rddata_valid_ph0 = (ch == 0) ? tb_top.dfi0.dfi_rddata_valid_ph0 :
                                          tb_top.dfi1.dfi_rddata_valid_ph0;
      wire rddata_valid_ph1 = (ch == 0) ? tb_top.dfi0.dfi_rddata_valid_ph1 :
                                          tb_top.dfi1.dfi_rddata_valid_ph1;
      wire phyupd_req = (ch == 0) ? tb_top.dfi0.dfi_phyupd_req : tb_top.dfi1.dfi_phyupd_req;
      wire clk_disable = tb_top.dfi_dram_clk_disable[ch];
      wire init_start = tb_top.dfi_init_start[ch];
      wire [1:0] frequency = tb_top.dfi_frequency[ch*2+:2];
      wire reset_pin = tb_top.dfi_reset_n[ch];

      wire [5:0] op_seen;
      assign op_seen[0] = (valid_ph0 && op_ph0 == OP_SRE) || (valid_ph1 && op_ph1 == OP_SRE);
      assign op_seen[1] = (valid_ph0 && op_ph0 == OP_SRX) || (valid_ph1 && op_ph1 == OP_SRX);
      assign op_seen[2] = (valid_ph0 && op_ph0 == OP_PDE) || (valid_ph1 && op_ph1 == OP_PDE);
      assign op_seen[3] = (valid_ph0 && op_ph0 == OP_PDX) || (valid_ph1 && op_ph1 == OP_PDX);
      assign op_seen[4] = (valid_ph0 && op_ph0 == OP_DSE) || (valid_ph1 && op_ph1 == OP_DSE);
      assign op_seen[5] = (valid_ph0 && op_ph0 == OP_DSX) || (valid_ph1 && op_ph1 == OP_DSX);

      // device power state
      reg [1:0] dev_state;
      reg clk_disable_q;
      reg init_start_q;
      reg phyupd_req_q;
      reg [1:0] last_frequency;
      longint srx_cycle;
      longint cycle;

      always @(posedge clk) begin
        cycle <= cycle + 1;
        clk_disable_q <= clk_disable;
        init_start_q <= init_start;
        phyupd_req_q <= phyupd_req;
        if (init_start && !init_start_q) last_frequency <= frequency;
        if (!rst_n || !reset_pin) begin
          dev_state <= DEV_ACTIVE;
        end else if (op_seen[0] || op_seen[5]) begin
          dev_state <= DEV_SR;
        end else if (op_seen[1] || op_seen[3]) begin
          dev_state <= DEV_ACTIVE;
        end else if (op_seen[2]) begin
          dev_state <= DEV_PD;
        end else if (op_seen[4]) begin
          dev_state <= DEV_DS;
        end
        if (op_seen[1]) srx_cycle <= cycle;
        if (!rst_n) begin
          last_frequency <= 2'd0;
          srx_cycle <= -1;
        end
      end

      initial begin
        cycle = 0;
        dev_state = DEV_ACTIVE;
        last_frequency = 2'd0;
        srx_cycle = -1;
      end

      // set-point switches, a frequency handshake with the device in self-refresh
      wire handshake = init_start && !init_start_q && dev_state == DEV_SR;

      // Data in flight. The PHY drops the read data it owes while the reset pin is low.
      integer read_phases_owed;

      always @(posedge clk) begin
        if (!rst_n || !reset_pin) begin
          read_phases_owed <= 0;
        end else begin
          read_phases_owed <= read_phases_owed + rddata_en_ph0 + rddata_en_ph1 -
                              rddata_valid_ph0 - rddata_valid_ph1;
        end
      end

      // writes sent and not yet through the data path, oldest first
      write_t writes_pending[$];
      write_t writes_gone[$];
      longint gone_cycle[$];
      integer data_phases;

      always @(posedge clk) begin
        if (!rst_n) begin
          writes_pending.delete();
          writes_gone.delete();
          gone_cycle.delete();
          data_phases = 0;
        end else begin
          if (valid_ph0 && (op_ph0 == OP_WR || op_ph0 == OP_MWR))
            writes_pending.push_back('{key: key_ph0, masked: op_ph0 == OP_MWR});
          if (valid_ph1 && (op_ph1 == OP_WR || op_ph1 == OP_MWR))
            writes_pending.push_back('{key: key_ph1, masked: op_ph1 == OP_MWR});
          data_phases = data_phases + wrdata_ph0 + wrdata_ph1;
          while (data_phases >= 2 && writes_pending.size() > 0) begin
            writes_gone.push_back(writes_pending.pop_front());
            gone_cycle.push_back(cycle);
            data_phases = data_phases - 2;
          end
          while (gone_cycle.size() > 0 && gone_cycle[0] + GONE_WINDOW < cycle) begin
            void'(writes_gone.pop_front());
            void'(gone_cycle.pop_front());
          end
        end
      end

      reg in_flight;

      always @(*) in_flight = read_phases_owed > 0 || 2 * writes_pending.size() > data_phases;

      // PHY update in each channel state, and in the middle of a data burst
      wire phyupd_rise = phyupd_req && !phyupd_req_q && rst_n;

      // Queue levels, refresh debt and admission results are not visible on the bundles, so
      // these points look into the channel.
      wire [5:0] rdq_count = tb_top.dut.g_channel[ch].u_channel.rdq_count;
      wire [5:0] wrq_count = tb_top.dut.g_channel[ch].u_channel.wrq_count;
      wire [`PDC_CFG_W-1:0] cfg = tb_top.dut.g_channel[ch].u_channel.cfg;
      wire signed [10:0] ref_debt = tb_top.dut.g_channel[ch].u_channel.u_sched.u_refresh.ref_debt;
      wire signed [10:0] postpone =
          $signed({3'd0, cfg[PDC_CFG_REF_CTRL_POSTPONE_MSB:PDC_CFG_REF_CTRL_POSTPONE_LSB]});
      wire signed [10:0] pullin =
          $signed({3'd0, cfg[PDC_CFG_REF_CTRL_PULLIN_MSB:PDC_CFG_REF_CTRL_PULLIN_LSB]});
      wire signed [10:0] seq_debt =
          $signed({3'd0, cfg[PDC_CFG_REF_CTRL2_SEQ_DEBT_MSB:PDC_CFG_REF_CTRL2_SEQ_DEBT_LSB]});
      wire [5:0] wr_hi = cfg[PDC_CFG_SCHED_WM_WR_HI_MSB:PDC_CFG_SCHED_WM_WR_HI_LSB];
      wire rdq_full = rdq_count == 6'(PDC_RDQ_DEPTH);
      wire wrq_full = wrq_count == 6'(PDC_WRQ_DEPTH);

      // a read access admitted against a partial write of one of its granules
      wire read_admitted = tb_top.dut.g_channel[ch].u_channel.adm_rd_valid_s2;
      wire read_flush = tb_top.dut.g_channel[ch].u_channel.adm_flush_valid_s2;
      wire [PDC_GMASK_W-1:0] read_gmask = tb_top.dut.g_channel[ch].u_channel.adm_rd_gmask_s2;
      wire [21:0] read_line_key = {tb_top.dut.g_channel[ch].u_channel.adm_rd_row_s2,
                                   tb_top.dut.g_channel[ch].u_channel.adm_rd_bank_s2};
      wire [PDC_LINE_COL_W-1:0] read_line = tb_top.dut.g_channel[ch].u_channel.adm_rd_line_s2;
      reg read_hits_issued;
      reg read_hits_gone;
      integer index;

      function automatic bit read_match(logic [27:0] key);
        return key[21:0] == read_line_key && key[27:23] == read_line && read_gmask[key[22]];
      endfunction

      always @(*) begin
        read_hits_issued = 1'b0;
        read_hits_gone = 1'b0;
        for (index = 0; index < writes_pending.size(); index = index + 1)
          if (writes_pending[index].masked && read_match(writes_pending[index].key))
            read_hits_issued = 1'b1;
        for (index = 0; index < writes_gone.size(); index = index + 1)
          if (writes_gone[index].masked && read_match(writes_gone[index].key))
            read_hits_gone = 1'b1;
      end

      // switch requested with refresh postponed past what the switch may carry, and writes
      // above the high watermark before the device is put in self-refresh
      reg switch_in_debt;

      always @(posedge clk) begin
        if (!rst_n || !freq_busy || op_seen[0]) switch_in_debt <= 1'b0;
        else if (switch_start && ref_debt + seq_debt > postpone) switch_in_debt <= 1'b1;
      end

      // switch requested while the channel sleeps in self-refresh or has just left it
      wire sr_exit_into_switch = switch_start &&
                                 (dev_state == DEV_SR ||
                                  (srx_cycle >= 0 && srx_cycle + SRX_WINDOW >= cycle));

      wire [1:0] setpoint_from = last_frequency;
      wire pd_clock_change = dev_state == DEV_PD && clk_disable != clk_disable_q;
      wire sr_clock_change = dev_state == DEV_SR && clk_disable != clk_disable_q;
      wire phyupd_idle = phyupd_rise && !freq_busy;

      // recent fullness for the reset corner
      longint rdq_full_cycle;
      longint wrq_full_cycle;

      always @(posedge clk) begin
        if (rdq_full) rdq_full_cycle <= cycle;
        if (wrq_full) wrq_full_cycle <= cycle;
      end

      initial begin
        rdq_full_cycle = -FULL_WINDOW - 1;
        wrq_full_cycle = -FULL_WINDOW - 1;
      end

      wire all_full_recently = rdq_full_cycle + FULL_WINDOW >= cycle &&
                               wrq_full_cycle + FULL_WINDOW >= cycle;

      // queue levels in the log at every controller reset, and on request every 64 cycles
      bit queue_trace;

      initial queue_trace = $test$plusargs("queue_trace");

      reg [5:0] rdq_peak;
      reg [5:0] wrq_peak;

      initial begin
        rdq_peak = 0;
        wrq_peak = 0;
      end

      always @(posedge clk) begin
        if (!rst_n && rst_n_q) begin
          $display("[%0d] ch%0d reset: peaks %0d reads and %0d writes, full last at %0d and %0d",
                   cycle, ch, rdq_peak, wrq_peak, rdq_full_cycle, wrq_full_cycle);
          rdq_peak <= 0;
          wrq_peak <= 0;
        end else if (queue_trace && rst_n && (cycle & 63) == 0) begin
          $display("[%0d] ch%0d queues: %0d reads, %0d writes, peaks %0d and %0d", cycle, ch,
                   rdq_count, wrq_count, rdq_peak, wrq_peak);
          rdq_peak <= 0;
          wrq_peak <= 0;
        end else if (rst_n) begin
          if (rdq_count > rdq_peak) rdq_peak <= rdq_count;
          if (wrq_count > wrq_peak) wrq_peak <= wrq_count;
        end
      end

      covergroup cg_channel @(posedge clk);
        // power states
        `PDC_POINT(power_pd_entry, op_seen[2])
        `PDC_POINT(power_pd_exit, op_seen[3])
        `PDC_POINT(power_pd_clock_stop_entry, pd_clock_change && clk_disable)
        `PDC_POINT(power_pd_clock_stop_exit, pd_clock_change && !clk_disable)
        `PDC_POINT(power_sr_entry, op_seen[0])
        `PDC_POINT(power_sr_exit, op_seen[1])
        `PDC_POINT(power_sr_clock_stop_entry, sr_clock_change && clk_disable)
        `PDC_POINT(power_sr_clock_stop_exit, sr_clock_change && !clk_disable)
        `PDC_POINT(power_ds_entry, op_seen[4])
        `PDC_POINT(power_ds_exit, op_seen[5])

        // set-point switches
        `PDC_POINT(setpoint_0_to_1, handshake && setpoint_from == 2'd0 && frequency == 2'd1)
        `PDC_POINT(setpoint_0_to_2, handshake && setpoint_from == 2'd0 && frequency == 2'd2)
        `PDC_POINT(setpoint_1_to_0, handshake && setpoint_from == 2'd1 && frequency == 2'd0)
        `PDC_POINT(setpoint_1_to_2, handshake && setpoint_from == 2'd1 && frequency == 2'd2)
        `PDC_POINT(setpoint_2_to_0, handshake && setpoint_from == 2'd2 && frequency == 2'd0)
        `PDC_POINT(setpoint_2_to_1, handshake && setpoint_from == 2'd2 && frequency == 2'd1)

        // PHY update per channel state
        `PDC_POINT(phyupd_active, phyupd_idle && dev_state == DEV_ACTIVE && !clk_disable)
        `PDC_POINT(phyupd_powerdown, phyupd_idle && dev_state == DEV_PD)
        `PDC_POINT(phyupd_selfrefresh, phyupd_idle && dev_state == DEV_SR)
        `PDC_POINT(phyupd_switch, phyupd_rise && freq_busy)

        // queues and refresh debt
        `PDC_POINT(read_queue_full, rst_n && rdq_full)
        `PDC_POINT(write_queue_full, rst_n && wrq_full)
        `PDC_POINT(refresh_debt_at_postpone, rst_n && postpone != 0 && ref_debt == postpone)
        `PDC_POINT(refresh_debt_at_pullin, rst_n && pullin != 0 && ref_debt == -pullin)

        // read against a partial write
        `PDC_POINT(partial_hit_queued, read_admitted && read_flush)
        `PDC_POINT(partial_hit_issued, read_admitted && !read_flush && read_hits_issued)
        `PDC_POINT(partial_hit_gone,
                   read_admitted && !read_flush && !read_hits_issued && read_hits_gone)

        // corner cases
        `PDC_POINT(corner_phyupd_midburst, phyupd_rise && in_flight)
        `PDC_POINT(corner_switch_postponed_writes, switch_in_debt && wrq_count > wr_hi)
        `PDC_POINT(corner_sr_exit_into_switch, sr_exit_into_switch)
        `PDC_POINT(corner_partial_hit_in_buffer, read_admitted && (read_flush || read_hits_issued))
      endgroup

      cg_channel channel_points = new;
    end
  endgenerate

  // controller reset with every queue of both channels full
  covergroup cg_reset @(posedge clk);
    `PDC_POINT(corner_reset_all_full,
               !rst_n && rst_n_q && g_ch[0].all_full_recently && g_ch[1].all_full_recently)
  endgroup

  cg_reset reset_points = new;

  `undef PDC_POINT

endmodule

bind tb_top pdc_top_cov u_pdc_top_cov ();

`endif
