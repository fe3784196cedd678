`include "pdc_widths.vh"

// Register file in clk. It holds the configuration words, three timing banks with the active
// copy that the channels use, and the 64-entry command list, and it collects status and
// interrupts from the sequencers and channels. Reads are answered two cycles after the request
// so that the wide read multiplexers get a cycle of their own.
module pdc_regs (
    input  wire                                    clk,
    input  wire                                    rst_n,

    // access from the APB crossing
    input  wire                                    reg_req,
    input  wire                                    reg_write,
    input  wire [`PDC_APB_ADDR_W-1:0]              reg_addr,
    input  wire [`PDC_APB_DATA_W-1:0]              reg_wdata,
    output wire                                    reg_ack,
    output wire [`PDC_APB_DATA_W-1:0]              reg_rdata,

    // configuration to the units
    output wire [`PDC_CFG_W-1:0]                   cfg,
    output wire [`PDC_TV_W-1:0]                    tim,

    // command list read port
    input  wire [`PDC_LIST_IDX_W-1:0]              list_addr,
    output wire [`PDC_LIST_ENTRY_W-1:0]            list_data,

    // CTRL requests
    output wire                                    ctrl_init_start,
    output wire                                    ctrl_freq_req,
    output wire [`PDC_FREQ_W-1:0]                  ctrl_freq_target,
    output wire                                    ctrl_retrain_req,
    output wire                                    ctrl_deep_sleep,
    output wire                                    ctrl_sr_req,

    // active timing loads
    input  wire                                    maint_tim_load,
    input  wire                                    fc_tim_load,
    input  wire [`PDC_FREQ_W-1:0]                  fc_tim_bank,

    // status
    input  wire [`PDC_NUM_CH-1:0]                  ch_idle,
    input  wire [`PDC_NUM_CH-1:0]                  ch_init_done,
    input  wire [`PDC_FREQ_W-1:0]                  cur_setpoint,
    input  wire                                    list_busy,
    input  wire                                    freq_busy,
    input  wire                                    ch_blocked,
    input  wire [`PDC_NUM_CH*`PDC_PWR_STATE_W-1:0] ch_pwr_state,
    input  wire [`PDC_LIST_IDX_W-1:0]              list_pc,
    input  wire [`PDC_LIST_ERR_W-1:0]              list_err_code,
    input  wire [`PDC_NUM_CH*`PDC_DROP_CNT_W-1:0]  sched_drop,

    // interrupt events, one pulse per INT_STATUS bit below CFG_ERR
    input  wire [`PDC_INT_EVENT_W-1:0]             int_event,
    output wire                                    irq,

    // mode-register reads of the command list
    input  wire [`PDC_NUM_CH-1:0]                  mrr_valid,
    input  wire [`PDC_NUM_CH*`PDC_MR_ADDR_W-1:0]   mrr_ma,
    input  wire [`PDC_NUM_CH*`PDC_MRR_DATA_W-1:0]  mrr_data
);

  `include "pdc_regmap.vh"

  localparam integer TIM_W = PDC_TV_W;
  localparam integer INT_W = PDC_INT_ENABLE_MASK_MSB + 1;
  localparam [9:0] CFG_FIRST_WORD = PDC_REG_MAP_CTRL[11:2];
  localparam [9:0] CFG_WORDS = PDC_CFG_WORDS[9:0];
  localparam [3:0] TIM_WORDS = PDC_TIMING_WORDS[3:0];
  localparam integer T9_WORD = {20'd0, PDC_TIM_T9} / 4;

  function [31:0] field_bits;
    input integer msb;
    input integer lsb;
    integer i;
    begin
      field_bits = 32'd0;
      for (i = lsb; i <= msb; i = i + 1) begin
        field_bits[i] = 1'b1;
      end
    end
  endfunction

  function [PDC_CFG_W-1:0] cfg_field;
    input integer msb;
    input integer lsb;
    integer i;
    begin
      cfg_field = {PDC_CFG_W{1'b0}};
      for (i = lsb; i <= msb; i = i + 1) begin
        cfg_field[i] = 1'b1;
      end
    end
  endfunction

  function [PDC_CFG_W-1:0] cfg_word;
    input [11:0] offset;
    input [31:0] value;
    begin
      cfg_word = {{(PDC_CFG_W - 32) {1'b0}}, value} << (8 * (offset - PDC_REG_MAP_CTRL));
    end
  endfunction

  // writable bits and reset values of the configuration words
  // verilog_format: off
  localparam [PDC_CFG_W-1:0] CFG_MASK =
      cfg_field(PDC_CFG_MAP_CTRL_CH_BIT_MSB, PDC_CFG_MAP_CTRL_CH_BIT_LSB)
    | cfg_field(PDC_CFG_MAP_BG_HASH0_MASK_MSB, PDC_CFG_MAP_BG_HASH0_MASK_LSB)
    | cfg_field(PDC_CFG_MAP_BG_HASH1_MASK_MSB, PDC_CFG_MAP_BG_HASH1_MASK_LSB)
    | cfg_field(PDC_CFG_MAP_BA_HASH0_MASK_MSB, PDC_CFG_MAP_BA_HASH0_MASK_LSB)
    | cfg_field(PDC_CFG_MAP_BA_HASH1_MASK_MSB, PDC_CFG_MAP_BA_HASH1_MASK_LSB)
    | cfg_field(PDC_CFG_MAP_CAPACITY_MIB_MSB, PDC_CFG_MAP_CAPACITY_MIB_LSB)
    | cfg_field(PDC_CFG_QOS_URGENCY_THR1_MSB, PDC_CFG_QOS_URGENCY_THR1_LSB)
    | cfg_field(PDC_CFG_QOS_URGENCY_THR2_MSB, PDC_CFG_QOS_URGENCY_THR2_LSB)
    | cfg_field(PDC_CFG_QOS_URGENCY_THR3_MSB, PDC_CFG_QOS_URGENCY_THR3_LSB)
    | cfg_field(PDC_CFG_QOS_DISPLAY_PORTS_MSB, PDC_CFG_QOS_DISPLAY_PORTS_LSB)
    | cfg_field(PDC_CFG_QOS_DISPLAY_CRIT_AGE_MSB, PDC_CFG_QOS_DISPLAY_CRIT_AGE_LSB)
    | cfg_field(PDC_CFG_QOS_REG0_LIMIT_MSB, PDC_CFG_QOS_REG0_LIMIT_LSB)
    | cfg_field(PDC_CFG_QOS_REG0_RATE_MSB, PDC_CFG_QOS_REG0_RATE_LSB)
    | cfg_field(PDC_CFG_QOS_REG0_EN_MSB, PDC_CFG_QOS_REG0_EN_LSB)
    | cfg_field(PDC_CFG_QOS_REG1_LIMIT_MSB, PDC_CFG_QOS_REG1_LIMIT_LSB)
    | cfg_field(PDC_CFG_QOS_REG1_RATE_MSB, PDC_CFG_QOS_REG1_RATE_LSB)
    | cfg_field(PDC_CFG_QOS_REG1_EN_MSB, PDC_CFG_QOS_REG1_EN_LSB)
    | cfg_field(PDC_CFG_QOS_REG2_LIMIT_MSB, PDC_CFG_QOS_REG2_LIMIT_LSB)
    | cfg_field(PDC_CFG_QOS_REG2_RATE_MSB, PDC_CFG_QOS_REG2_RATE_LSB)
    | cfg_field(PDC_CFG_QOS_REG2_EN_MSB, PDC_CFG_QOS_REG2_EN_LSB)
    | cfg_field(PDC_CFG_QOS_REG3_LIMIT_MSB, PDC_CFG_QOS_REG3_LIMIT_LSB)
    | cfg_field(PDC_CFG_QOS_REG3_RATE_MSB, PDC_CFG_QOS_REG3_RATE_LSB)
    | cfg_field(PDC_CFG_QOS_REG3_EN_MSB, PDC_CFG_QOS_REG3_EN_LSB)
    | cfg_field(PDC_CFG_QOS_ADMIT_AGE_AGE_MSB, PDC_CFG_QOS_ADMIT_AGE_AGE_LSB)
    | cfg_field(PDC_CFG_SCHED_WM_WR_HI_MSB, PDC_CFG_SCHED_WM_WR_HI_LSB)
    | cfg_field(PDC_CFG_SCHED_WM_WR_LO_MSB, PDC_CFG_SCHED_WM_WR_LO_LSB)
    | cfg_field(PDC_CFG_SCHED_WM_RD_BATCH_MSB, PDC_CFG_SCHED_WM_RD_BATCH_LSB)
    | cfg_field(PDC_CFG_SCHED_WM_WR_BATCH_MSB, PDC_CFG_SCHED_WM_WR_BATCH_LSB)
    | cfg_field(PDC_CFG_SCHED_AGE_CAP_MSB, PDC_CFG_SCHED_AGE_CAP_LSB)
    | cfg_field(PDC_CFG_SCHED_AGE_LEAD_MSB, PDC_CFG_SCHED_AGE_LEAD_LSB)
    | cfg_field(PDC_CFG_SCHED_PAGE_POLICY_MSB, PDC_CFG_SCHED_PAGE_POLICY_LSB)
    | cfg_field(PDC_CFG_SCHED_PAGE_ADAPT_MIN_MSB, PDC_CFG_SCHED_PAGE_ADAPT_MIN_LSB)
    | cfg_field(PDC_CFG_SCHED_PAGE_ADAPT_MAX_MSB, PDC_CFG_SCHED_PAGE_ADAPT_MAX_LSB)
    | cfg_field(PDC_CFG_SCHED_PAGE_ADAPT_STEP_MSB, PDC_CFG_SCHED_PAGE_ADAPT_STEP_LSB)
    | cfg_field(PDC_CFG_SCHED_WM2_EARLY_READS_MSB, PDC_CFG_SCHED_WM2_EARLY_READS_LSB)
    | cfg_field(PDC_CFG_SCHED_WM2_REARM_READS_MSB, PDC_CFG_SCHED_WM2_REARM_READS_LSB)
    | cfg_field(PDC_CFG_REF_CTRL_EN_MSB, PDC_CFG_REF_CTRL_EN_LSB)
    | cfg_field(PDC_CFG_REF_CTRL_PB_EN_MSB, PDC_CFG_REF_CTRL_PB_EN_LSB)
    | cfg_field(PDC_CFG_REF_CTRL_PAIR_MSB, PDC_CFG_REF_CTRL_PAIR_LSB)
    | cfg_field(PDC_CFG_REF_CTRL_POSTPONE_MSB, PDC_CFG_REF_CTRL_POSTPONE_LSB)
    | cfg_field(PDC_CFG_REF_CTRL_PULLIN_MSB, PDC_CFG_REF_CTRL_PULLIN_LSB)
    | cfg_field(PDC_CFG_REF_CTRL_AB_THRESH_MSB, PDC_CFG_REF_CTRL_AB_THRESH_LSB)
    | cfg_field(PDC_CFG_REF_CTRL2_URGENT_MSB, PDC_CFG_REF_CTRL2_URGENT_LSB)
    | cfg_field(PDC_CFG_REF_CTRL2_ALARM_CODE_MSB, PDC_CFG_REF_CTRL2_ALARM_CODE_LSB)
    | cfg_field(PDC_CFG_REF_CTRL2_SEQ_DEBT_MSB, PDC_CFG_REF_CTRL2_SEQ_DEBT_LSB)
    | cfg_field(PDC_CFG_REF_RATE_TABLE_MSB, PDC_CFG_REF_RATE_TABLE_LSB)
    | cfg_field(PDC_CFG_PWR_PD_IDLE_CYCLES_MSB, PDC_CFG_PWR_PD_IDLE_CYCLES_LSB)
    | cfg_field(PDC_CFG_PWR_SR_IDLE_CYCLES_MSB, PDC_CFG_PWR_SR_IDLE_CYCLES_LSB)
    | cfg_field(PDC_CFG_PWR_CTRL_CLK_STOP_EN_MSB, PDC_CFG_PWR_CTRL_CLK_STOP_EN_LSB)
    | cfg_field(PDC_CFG_PWR_CTRL_DISP_TOLERANCE_MSB, PDC_CFG_PWR_CTRL_DISP_TOLERANCE_LSB)
    | cfg_field(PDC_CFG_MAINT_ZQ_INTERVAL_MSB, PDC_CFG_MAINT_ZQ_INTERVAL_LSB)
    | cfg_field(PDC_CFG_MAINT_MR4_INTERVAL_MSB, PDC_CFG_MAINT_MR4_INTERVAL_LSB)
    | cfg_field(PDC_CFG_MAINT_OSC_INTERVAL_MSB, PDC_CFG_MAINT_OSC_INTERVAL_LSB)
    | cfg_field(PDC_CFG_MAINT_OSC_CTRL_THRESH_MSB, PDC_CFG_MAINT_OSC_CTRL_THRESH_LSB)
    | cfg_field(PDC_CFG_MAINT_OSC_CTRL_RETRAIN_EN_MSB, PDC_CFG_MAINT_OSC_CTRL_RETRAIN_EN_LSB)
    | cfg_field(PDC_CFG_LIST_INIT_START_MSB, PDC_CFG_LIST_INIT_START_LSB)
    | cfg_field(PDC_CFG_LIST_INIT_LEN_MSB, PDC_CFG_LIST_INIT_LEN_LSB)
    | cfg_field(PDC_CFG_LIST_SP0_START_MSB, PDC_CFG_LIST_SP0_START_LSB)
    | cfg_field(PDC_CFG_LIST_SP0_LEN_MSB, PDC_CFG_LIST_SP0_LEN_LSB)
    | cfg_field(PDC_CFG_LIST_SP1_START_MSB, PDC_CFG_LIST_SP1_START_LSB)
    | cfg_field(PDC_CFG_LIST_SP1_LEN_MSB, PDC_CFG_LIST_SP1_LEN_LSB)
    | cfg_field(PDC_CFG_LIST_SP2_START_MSB, PDC_CFG_LIST_SP2_START_LSB)
    | cfg_field(PDC_CFG_LIST_SP2_LEN_MSB, PDC_CFG_LIST_SP2_LEN_LSB)
    | cfg_field(PDC_CFG_LIST_RETRAIN_START_MSB, PDC_CFG_LIST_RETRAIN_START_LSB)
    | cfg_field(PDC_CFG_LIST_RETRAIN_LEN_MSB, PDC_CFG_LIST_RETRAIN_LEN_LSB)
    | cfg_field(PDC_CFG_PHY_TIMEOUT_CYCLES_MSB, PDC_CFG_PHY_TIMEOUT_CYCLES_LSB)
    | cfg_field(PDC_CFG_MAINT_MRR_CYCLES_MSB, PDC_CFG_MAINT_MRR_CYCLES_LSB);

  localparam [PDC_CFG_W-1:0] CFG_RESET =
      cfg_word(PDC_REG_MAP_CTRL, PDC_RST_MAP_CTRL)
    | cfg_word(PDC_REG_MAP_CAPACITY, PDC_RST_MAP_CAPACITY)
    | cfg_word(PDC_REG_QOS_URGENCY, PDC_RST_QOS_URGENCY)
    | cfg_word(PDC_REG_QOS_ADMIT_AGE, PDC_RST_QOS_ADMIT_AGE)
    | cfg_word(PDC_REG_SCHED_WM, PDC_RST_SCHED_WM)
    | cfg_word(PDC_REG_SCHED_AGE, PDC_RST_SCHED_AGE)
    | cfg_word(PDC_REG_SCHED_WM2, PDC_RST_SCHED_WM2);
  // verilog_format: on

  function [31:0] tim_mask;
    input integer w;
    begin
      if (w == T9_WORD) begin
        tim_mask = field_bits(PDC_TIM_T9_TZQLAT_MSB, PDC_TIM_T9_TREFIPB_LSB);
      end else begin
        tim_mask = 32'hFFFF_FFFF;
      end
    end
  endfunction

  // address decode, an unaligned address has no register
  wire [   9:0] word_idx = reg_addr[11:2];
  wire          aligned = (reg_addr[1:0] == 2'b00);
  wire          wr_en = reg_req && reg_write && aligned;
  wire          hit_misc = (word_idx[9:3] == 7'd0);
  wire          hit_drop = (word_idx == PDC_REG_SCHED_DROP[11:2]);
  wire [   5:0] cfg_idx = word_idx[5:0] - 6'd8;
  wire          hit_cfg = (word_idx >= CFG_FIRST_WORD) && (word_idx < CFG_FIRST_WORD + CFG_WORDS);
  wire          hit_tim = (word_idx[9:6] == 4'b0001) && (word_idx[3:0] < TIM_WORDS);
  wire [   1:0] tim_bank = word_idx[5:4];
  wire [   3:0] tim_word = word_idx[3:0];
  wire          hit_list = (word_idx[9:6] == 4'b0010);
  wire [   5:0] list_idx = word_idx[5:0];

  wire          wr_ctrl = wr_en && (reg_addr[11:2] == PDC_REG_CTRL[11:2]);
  wire          wr_int = wr_en && (reg_addr[11:2] == PDC_REG_INT_STATUS[11:2]);
  wire          wr_int_en = wr_en && (reg_addr[11:2] == PDC_REG_INT_ENABLE[11:2]);

  // configuration words
  reg  [PDC_CFG_W-1:0] cfg_q;

  // Refresh settings that could leave a global sequence waiting for refresh room forever are
  // refused as a whole write. Each of the two words is checked against the other as it is held.
  wire          wr_ref_ctrl = wr_en && (reg_addr[11:2] == PDC_REG_REF_CTRL[11:2]);
  wire          wr_ref_ctrl2 = wr_en && (reg_addr[11:2] == PDC_REG_REF_CTRL2[11:2]);
  wire          ref_en_new = wr_ref_ctrl ? reg_wdata[PDC_REF_CTRL_EN_LSB]
                                         : cfg_q[PDC_CFG_REF_CTRL_EN_LSB];
  wire          ref_pb_en_new = wr_ref_ctrl ? reg_wdata[PDC_REF_CTRL_PB_EN_LSB]
                                            : cfg_q[PDC_CFG_REF_CTRL_PB_EN_LSB];
  wire [7:0]    ref_postpone_new =
      wr_ref_ctrl ? reg_wdata[PDC_REF_CTRL_POSTPONE_MSB:PDC_REF_CTRL_POSTPONE_LSB]
                  : cfg_q[PDC_CFG_REF_CTRL_POSTPONE_MSB:PDC_CFG_REF_CTRL_POSTPONE_LSB];
  wire [7:0]    ref_pullin_new =
      wr_ref_ctrl ? reg_wdata[PDC_REF_CTRL_PULLIN_MSB:PDC_REF_CTRL_PULLIN_LSB]
                  : cfg_q[PDC_CFG_REF_CTRL_PULLIN_MSB:PDC_CFG_REF_CTRL_PULLIN_LSB];
  wire [7:0]    ref_urgent_new =
      wr_ref_ctrl2 ? reg_wdata[PDC_REF_CTRL2_URGENT_MSB:PDC_REF_CTRL2_URGENT_LSB]
                   : cfg_q[PDC_CFG_REF_CTRL2_URGENT_MSB:PDC_CFG_REF_CTRL2_URGENT_LSB];
  wire [7:0]    ref_seq_debt_new =
      wr_ref_ctrl2 ? reg_wdata[PDC_REF_CTRL2_SEQ_DEBT_MSB:PDC_REF_CTRL2_SEQ_DEBT_LSB]
                   : cfg_q[PDC_CFG_REF_CTRL2_SEQ_DEBT_MSB:PDC_CFG_REF_CTRL2_SEQ_DEBT_LSB];
  wire          ref_room_short = {1'b0, ref_seq_debt_new}
                               > {1'b0, ref_postpone_new} + {1'b0, ref_pullin_new};
  wire          ref_ab_stall = !ref_pb_en_new
                            && ({1'b0, ref_urgent_new} + {1'b0, ref_seq_debt_new}
                                > {1'b0, ref_postpone_new});
  wire          ref_cfg_bad = ref_en_new && (ref_room_short || ref_ab_stall);
  wire          ref_write_refused = (wr_ref_ctrl || wr_ref_ctrl2) && ref_cfg_bad;

  genvar gw;
  generate
    for (gw = 0; gw < PDC_CFG_WORDS; gw = gw + 1) begin : g_cfg
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          cfg_q[gw*32+:32] <= CFG_RESET[gw*32+:32];
        end else if (wr_en && hit_cfg && (cfg_idx == gw) && !ref_write_refused) begin
          cfg_q[gw*32+:32] <= reg_wdata & CFG_MASK[gw*32+:32];
        end
      end
    end
  endgenerate

  assign cfg = cfg_q;

  // timing banks
  reg [3*TIM_W-1:0] tbank_q;
  reg [  TIM_W-1:0] tactive_q;
  reg            load_pending;
  reg [     1:0] load_bank;

  genvar gb;
  generate
    for (gb = 0; gb < 3; gb = gb + 1) begin : g_bank
      for (gw = 0; gw < PDC_TIMING_WORDS; gw = gw + 1) begin : g_word
        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            tbank_q[gb*TIM_W+gw*32+:32] <= 32'd0;
          end else if (wr_en && hit_tim && (tim_bank == gb) && (tim_word == gw)) begin
            tbank_q[gb*TIM_W+gw*32+:32] <= reg_wdata & tim_mask(gw);
          end
        end
      end
    end
  endgenerate

  // Bank 3 is TACTIVE itself, so a load from it leaves the active set unchanged.
  function [TIM_W-1:0] bank_select;
    input [1:0] bank;
    input [3*TIM_W-1:0] banks;
    input [TIM_W-1:0] active;
    begin
      case (bank)
        2'd0:    bank_select = banks[0 +: TIM_W];
        2'd1:    bank_select = banks[TIM_W +: TIM_W];
        2'd2:    bank_select = banks[2*TIM_W +: TIM_W];
        default: bank_select = active;
      endcase
    end
  endfunction

  wire          both_idle = &ch_idle;
  wire [TIM_W-1:0] fc_set = bank_select(fc_tim_bank, tbank_q, tactive_q);
  wire [TIM_W-1:0] selected_set = bank_select(load_bank, tbank_q, tactive_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tactive_q    <= {TIM_W{1'b0}};
      load_pending <= 1'b0;
      load_bank    <= 2'd0;
    end else begin
      if (fc_tim_load) begin
        tactive_q <= fc_set;
      end else if (maint_tim_load) begin
        tactive_q <= tbank_q[0+:TIM_W];
      end else if (load_pending && both_idle) begin
        tactive_q <= selected_set;
      end

      if (wr_ctrl && reg_wdata[PDC_CTRL_TIMING_LOAD_LSB]) begin
        load_pending <= 1'b1;
        load_bank    <= reg_wdata[PDC_CTRL_LOAD_SEL_MSB:PDC_CTRL_LOAD_SEL_LSB];
      end else if (load_pending && both_idle && !fc_tim_load && !maint_tim_load) begin
        load_pending <= 1'b0;
      end
    end
  end

  assign tim = tactive_q;

  // command list
  reg [PDC_CMD_LIST_DEPTH*32-1:0] list_q;

  genvar ge;
  generate
    for (ge = 0; ge < PDC_CMD_LIST_DEPTH; ge = ge + 1) begin : g_list
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          list_q[ge*32+:32] <= 32'd0;
        end else if (wr_en && hit_list && (list_idx == ge)) begin
          list_q[ge*32+:32] <= reg_wdata;
        end
      end
    end
  endgenerate

  assign list_data = list_q[list_addr*32+:32];

  // CTRL
  reg       ctrl_init_q;
  reg       ctrl_freq_q;
  reg       ctrl_retrain_q;
  reg [1:0] ctrl_load_sel;
  reg [1:0] ctrl_target;
  reg       ctrl_deep_sleep_q;
  reg       ctrl_sr_req_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_init_q       <= 1'b0;
      ctrl_freq_q       <= 1'b0;
      ctrl_retrain_q    <= 1'b0;
      ctrl_load_sel     <= 2'd0;
      ctrl_target       <= 2'd0;
      ctrl_deep_sleep_q <= 1'b0;
      ctrl_sr_req_q     <= 1'b0;
    end else begin
      ctrl_init_q    <= wr_ctrl && reg_wdata[PDC_CTRL_INIT_START_LSB];
      ctrl_freq_q    <= wr_ctrl && reg_wdata[PDC_CTRL_FREQ_REQ_LSB];
      ctrl_retrain_q <= wr_ctrl && reg_wdata[PDC_CTRL_RETRAIN_REQ_LSB];
      if (wr_ctrl) begin
        ctrl_load_sel     <= reg_wdata[PDC_CTRL_LOAD_SEL_MSB:PDC_CTRL_LOAD_SEL_LSB];
        ctrl_target       <= reg_wdata[PDC_CTRL_FREQ_TARGET_MSB:PDC_CTRL_FREQ_TARGET_LSB];
        ctrl_deep_sleep_q <= reg_wdata[PDC_CTRL_DEEP_SLEEP_LSB];
        ctrl_sr_req_q     <= reg_wdata[PDC_CTRL_SR_REQ_LSB];
      end
    end
  end

  assign ctrl_init_start  = ctrl_init_q;
  assign ctrl_freq_req    = ctrl_freq_q;
  assign ctrl_freq_target = ctrl_target;
  assign ctrl_retrain_req = ctrl_retrain_q;
  assign ctrl_deep_sleep  = ctrl_deep_sleep_q;
  assign ctrl_sr_req      = ctrl_sr_req_q;

  wire [31:0] ctrl_word = ({30'd0, ctrl_load_sel} << PDC_CTRL_LOAD_SEL_LSB)
                        | ({30'd0, ctrl_target} << PDC_CTRL_FREQ_TARGET_LSB)
                        | ({31'd0, ctrl_deep_sleep_q} << PDC_CTRL_DEEP_SLEEP_LSB)
                        | ({31'd0, ctrl_sr_req_q} << PDC_CTRL_SR_REQ_LSB);

  // interrupts
  reg             cfg_err_q;
  reg [INT_W-1:0] int_status;
  reg [INT_W-1:0] int_enable;
  reg irq_q;

  // An event in the cycle of a clearing write wins, so no event is lost.
  wire [INT_W-1:0] int_clear = wr_int ? reg_wdata[INT_W-1:0] : {INT_W{1'b0}};
  wire [INT_W-1:0] int_event_all = {cfg_err_q, int_event};
  wire [INT_W-1:0] int_status_next = (int_status & ~int_clear) | int_event_all;
  wire [INT_W-1:0] int_enable_next = wr_int_en ? reg_wdata[INT_W-1:0] : int_enable;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_err_q  <= 1'b0;
      int_status <= {INT_W{1'b0}};
      int_enable <= {INT_W{1'b0}};
      irq_q      <= 1'b0;
    end else begin
      cfg_err_q  <= ref_write_refused;
      int_status <= int_status_next;
      int_enable <= int_enable_next;
      irq_q      <= |(int_status_next & int_enable_next);
    end
  end

  assign irq = irq_q;

  // MRR results
  reg [31:0] mrr_word[0:1];

  genvar gc;
  generate
    for (gc = 0; gc < 2; gc = gc + 1) begin : g_mrr
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          mrr_word[gc] <= 32'd0;
        end else if (mrr_valid[gc]) begin
          mrr_word[gc] <= {1'b1, 15'd0, mrr_ma[gc*8+:8], mrr_data[gc*8+:8]};
        end
      end
    end
  endgenerate

  // status words
  wire [31:0] status_word = {
    16'd0,
    ch_pwr_state[7:4],
    ch_pwr_state[3:0],
    ch_blocked,
    load_pending,
    freq_busy,
    list_busy,
    cur_setpoint,
    ch_init_done
  };

  wire [31:0] list_status_word = {20'd0, list_err_code, 2'd0, list_pc};

  wire [31:0] drop_word;

  assign drop_word[PDC_SCHED_DROP_CH0_MSB:PDC_SCHED_DROP_CH0_LSB] = sched_drop[0+:`PDC_DROP_CNT_W];
  assign drop_word[PDC_SCHED_DROP_CH1_MSB:PDC_SCHED_DROP_CH1_LSB] =
      sched_drop[`PDC_DROP_CNT_W+:`PDC_DROP_CNT_W];

  // read stage 1: one word per region
  reg rd_valid_s1;
  reg [1:0] rd_region_s1;
  reg [31:0] rd_misc_s1;
  reg [31:0] rd_cfg_s1;
  reg [31:0] rd_tim_s1;
  reg [31:0] rd_list_s1;
  reg [31:0] misc_word;

  localparam [1:0] REGION_MISC = 2'd0;
  localparam [1:0] REGION_CFG = 2'd1;
  localparam [1:0] REGION_TIM = 2'd2;
  localparam [1:0] REGION_LIST = 2'd3;

  always @(*) begin
    case (word_idx[2:0])
      3'd0:    misc_word = PDC_ID_VALUE;
      3'd1:    misc_word = ctrl_word;
      3'd2:    misc_word = status_word;
      3'd3:    misc_word = {{(32 - INT_W){1'b0}}, int_status};
      3'd4:    misc_word = {{(32 - INT_W){1'b0}}, int_enable};
      3'd5:    misc_word = mrr_word[0];
      3'd6:    misc_word = mrr_word[1];
      default: misc_word = list_status_word;
    endcase
  end

  wire [TIM_W-1:0] tim_set = (tim_bank == 2'd3) ? tactive_q : tbank_q[tim_bank*TIM_W+:TIM_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_s1  <= 1'b0;
      rd_region_s1 <= REGION_MISC;
      rd_misc_s1   <= 32'd0;
      rd_cfg_s1    <= 32'd0;
      rd_tim_s1    <= 32'd0;
      rd_list_s1   <= 32'd0;
    end else begin
      rd_valid_s1 <= reg_req;
      if (reg_req && !aligned) begin
        rd_region_s1 <= REGION_MISC;
        rd_misc_s1   <= 32'd0;
      end else if (reg_req) begin
        rd_region_s1 <= hit_cfg ? REGION_CFG : hit_tim ? REGION_TIM : hit_list ? REGION_LIST
                                                                              : REGION_MISC;
        rd_misc_s1 <= hit_misc ? misc_word : hit_drop ? drop_word : 32'd0;
        rd_cfg_s1 <= hit_cfg ? cfg_q[cfg_idx*32+:32] : 32'd0;
        rd_tim_s1 <= hit_tim ? tim_set[tim_word*32+:32] : 32'd0;
        rd_list_s1 <= list_q[list_idx*32+:32];
      end
    end
  end

  // read stage 2
  reg        rd_valid_s2;
  reg [31:0] rd_data_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_s2 <= 1'b0;
      rd_data_s2  <= 32'd0;
    end else begin
      rd_valid_s2 <= rd_valid_s1;
      if (rd_valid_s1) begin
        case (rd_region_s1)
          REGION_CFG:  rd_data_s2 <= rd_cfg_s1;
          REGION_TIM:  rd_data_s2 <= rd_tim_s1;
          REGION_LIST: rd_data_s2 <= rd_list_s1;
          default:     rd_data_s2 <= rd_misc_s1;
        endcase
      end
    end
  end

  assign reg_ack   = rd_valid_s2;
  assign reg_rdata = rd_data_s2;

endmodule
