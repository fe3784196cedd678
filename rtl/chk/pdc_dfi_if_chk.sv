`include "pdc_widths.vh"

// PHY command, data placement, read tag and PHY update rules of pdc_dfi_if
module pdc_dfi_if_chk #(
  parameter int WRQ_DEPTH   = 32,
  parameter int TAG_DEPTH   = 64,
  parameter int WRQ_COUNT_W = 6,
  parameter int WRQ_IDX_W   = 5,
  parameter int TAG_COUNT_W = 7,
  parameter int CYC_W       = 9
) (
  input logic                   clk,
  input logic                   rst_n,
  input logic [`PDC_TV_W-1:0]   tim,
  input logic                   sch_cmd_valid_ph0,
  input logic                   sch_cmd_valid_ph1,
  input logic [`PDC_OP_W-1:0]   sch_cmd_op_ph0,
  input logic [`PDC_OP_W-1:0]   sch_cmd_op_ph1,
  input logic                   sch_cmd_gran_ph0,
  input logic                   sch_cmd_gran_ph1,
  input logic [WRQ_IDX_W-1:0]   sch_cmd_widx_ph0,
  input logic [WRQ_IDX_W-1:0]   sch_cmd_widx_ph1,
  input logic                   dfi_wb_rd_en,
  input logic [WRQ_IDX_W-1:0]   dfi_wb_rd_idx,
  input logic                   dfi_wb_rd_gran,
  input logic                   sch_pipe_busy,
  input logic                   dfi_cmd_valid_ph0,
  input logic [`PDC_OP_W-1:0]   dfi_cmd_op_ph0,
  input logic                   dfi_cmd_valid_ph1,
  input logic [`PDC_OP_W-1:0]   dfi_cmd_op_ph1,
  input logic                   dfi_wrdata_en_ph0,
  input logic                   dfi_wrdata_en_ph1,
  input logic                   dfi_rddata_en_ph0,
  input logic                   dfi_rddata_en_ph1,
  input logic                   dfi_rddata_valid_ph0,
  input logic                   dfi_rddata_valid_ph1,
  input logic                   ch_rdata_valid,
  input logic                   ch_mrr_valid,
  input logic                   dfi_inflight,
  input logic                   dfi_phyupd_req,
  input logic                   dfi_phyupd_ack,
  input logic                   upd_timeout,
  input logic                   arb_upd_gnt,
  input logic                   pwr_lowpower,
  input logic                   upd_low_power,
  input logic                   rd_push,
  input logic                   rd_fire,
  input logic                   rd_complete,
  input logic [TAG_COUNT_W-1:0] rd_count,
  input logic [TAG_COUNT_W-1:0] rd_en_count,
  input logic [CYC_W-1:0]       dfi_now,
  input logic [CYC_W-1:0]       rd_head_due,
  input logic                   wr_push,
  input logic                   wr_fire,
  input logic [WRQ_COUNT_W-1:0] wr_count,
  input logic [CYC_W-1:0]       wr_head_due
);

  `include "pdc_params.vh"
  `include "pdc_regmap.vh"
  `include "pdc_dfi.vh"

  localparam int WHEEL = 512;
  localparam int LPH_W = PDC_TV_RLPH_MSB - PDC_TV_RLPH_LSB + 1;

  // command classes
  function automatic bit is_column(logic [PDC_OP_W-1:0] op);
    return op inside {PDC_OP_RD, PDC_OP_WR, PDC_OP_MWR, PDC_OP_MRR, PDC_OP_CAS};
  endfunction

  function automatic bit is_write(logic [PDC_OP_W-1:0] op);
    return op inside {PDC_OP_WR, PDC_OP_MWR};
  endfunction

  function automatic bit is_read(logic [PDC_OP_W-1:0] op);
    return op inside {PDC_OP_RD, PDC_OP_MRR};
  endfunction

  // expected data phases, from the commands seen on the PHY
  bit          wheel_wr[WHEEL];
  bit          wheel_rd[WHEEL];
  int unsigned cycle;
  int          phase_credit;

  logic [LPH_W-1:0] rlph;
  logic [LPH_W-1:0] wlph;
  int unsigned now_phase;
  bit          new_wr_ph0;
  bit          new_wr_ph1;
  bit          new_rd_ph0;
  bit          new_rd_ph1;
  int unsigned wr_slot_ph0;
  int unsigned wr_slot_ph1;
  int unsigned rd_slot_ph0;
  int unsigned rd_slot_ph1;
  bit          wr_conflict;
  bit          rd_conflict;
  logic [CYC_W-1:0] rd_slack;
  logic [CYC_W-1:0] wr_slack;
  bit          rd_late;
  bit          wr_late;

  // write-data fetches owed, oldest first, as {line, granule}
  logic [WRQ_IDX_W:0] fetch_expected[$];

  assign rd_slack = rd_head_due - dfi_now;
  assign wr_slack = wr_head_due - dfi_now;
  assign rd_late  = rd_slack[CYC_W-1];
  assign wr_late  = wr_slack[CYC_W-1];

  assign rlph      = tim[PDC_TV_RLPH_MSB:PDC_TV_RLPH_LSB];
  assign wlph      = tim[PDC_TV_WLPH_MSB:PDC_TV_WLPH_LSB];
  assign now_phase = 2 * cycle;

  assign new_wr_ph0 = dfi_cmd_valid_ph0 && is_write(dfi_cmd_op_ph0);
  assign new_wr_ph1 = dfi_cmd_valid_ph1 && is_write(dfi_cmd_op_ph1);
  assign new_rd_ph0 = dfi_cmd_valid_ph0 && is_read(dfi_cmd_op_ph0);
  assign new_rd_ph1 = dfi_cmd_valid_ph1 && is_read(dfi_cmd_op_ph1);

  assign wr_slot_ph0 = (now_phase + 32'(wlph)) % WHEEL;
  assign wr_slot_ph1 = (now_phase + 1 + 32'(wlph)) % WHEEL;
  assign rd_slot_ph0 = (now_phase + 32'(rlph)) % WHEEL;
  assign rd_slot_ph1 = (now_phase + 1 + 32'(rlph)) % WHEEL;

  assign wr_conflict = (new_wr_ph0 && (wheel_wr[wr_slot_ph0] || wheel_wr[(wr_slot_ph0 + 1) % WHEEL]))
                    || (new_wr_ph1 && (wheel_wr[wr_slot_ph1] || wheel_wr[(wr_slot_ph1 + 1) % WHEEL]));
  assign rd_conflict = (new_rd_ph0 && (wheel_rd[rd_slot_ph0] || wheel_rd[(rd_slot_ph0 + 1) % WHEEL]))
                    || (new_rd_ph1 && (wheel_rd[rd_slot_ph1] || wheel_rd[(rd_slot_ph1 + 1) % WHEEL]));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle        <= 0;
      phase_credit <= 0;
      for (int i = 0; i < WHEEL; i++) begin
        wheel_wr[i] <= 1'b0;
        wheel_rd[i] <= 1'b0;
      end
    end else begin
      cycle <= cycle + 1;
      phase_credit <= phase_credit
                    + int'(dfi_rddata_en_ph0) + int'(dfi_rddata_en_ph1)
                    - int'(dfi_rddata_valid_ph0) - int'(dfi_rddata_valid_ph1);
      wheel_wr[now_phase % WHEEL]       <= 1'b0;
      wheel_wr[(now_phase + 1) % WHEEL] <= 1'b0;
      wheel_rd[now_phase % WHEEL]       <= 1'b0;
      wheel_rd[(now_phase + 1) % WHEEL] <= 1'b0;
      if (new_wr_ph0) begin
        wheel_wr[wr_slot_ph0]              <= 1'b1;
        wheel_wr[(wr_slot_ph0 + 1) % WHEEL] <= 1'b1;
      end
      if (new_wr_ph1) begin
        wheel_wr[wr_slot_ph1]              <= 1'b1;
        wheel_wr[(wr_slot_ph1 + 1) % WHEEL] <= 1'b1;
      end
      if (new_rd_ph0) begin
        wheel_rd[rd_slot_ph0]              <= 1'b1;
        wheel_rd[(rd_slot_ph0 + 1) % WHEEL] <= 1'b1;
      end
      if (new_rd_ph1) begin
        wheel_rd[rd_slot_ph1]              <= 1'b1;
        wheel_rd[(rd_slot_ph1 + 1) % WHEEL] <= 1'b1;
      end
    end
  end

  // command slots
  a_slot_classes: assert property (@(posedge clk) disable iff (!rst_n)
    dfi_cmd_valid_ph0 && dfi_cmd_valid_ph1 |-> is_column(dfi_cmd_op_ph0) != is_column(dfi_cmd_op_ph1))
    else $error("two commands of one class in one cycle");

  // data enables exactly where the commands put them
  a_wrdata_en_ph0: assert property (@(posedge clk) disable iff (!rst_n)
    dfi_wrdata_en_ph0 == wheel_wr[now_phase % WHEEL])
    else $error("write data enable phase 0 is %0b, expected %0b", dfi_wrdata_en_ph0, !dfi_wrdata_en_ph0);

  a_wrdata_en_ph1: assert property (@(posedge clk) disable iff (!rst_n)
    dfi_wrdata_en_ph1 == wheel_wr[(now_phase + 1) % WHEEL])
    else $error("write data enable phase 1 is %0b, expected %0b", dfi_wrdata_en_ph1, !dfi_wrdata_en_ph1);

  a_rddata_en_ph0: assert property (@(posedge clk) disable iff (!rst_n)
    dfi_rddata_en_ph0 == wheel_rd[now_phase % WHEEL])
    else $error("read data enable phase 0 is %0b, expected %0b", dfi_rddata_en_ph0, !dfi_rddata_en_ph0);

  a_rddata_en_ph1: assert property (@(posedge clk) disable iff (!rst_n)
    dfi_rddata_en_ph1 == wheel_rd[(now_phase + 1) % WHEEL])
    else $error("read data enable phase 1 is %0b, expected %0b", dfi_rddata_en_ph1, !dfi_rddata_en_ph1);

  a_wrdata_overlap: assert property (@(posedge clk) disable iff (!rst_n) !wr_conflict)
    else $error("write data of two commands in one phase");

  a_rddata_overlap: assert property (@(posedge clk) disable iff (!rst_n) !rd_conflict)
    else $error("read enables of two commands in one phase");

  a_rddata_requested: assert property (@(posedge clk) disable iff (!rst_n)
    phase_credit >= int'(dfi_rddata_valid_ph0) + int'(dfi_rddata_valid_ph1))
    else $error("PHY returned more read phases than were enabled");

  // pending lists
  a_tag_overflow: assert property (@(posedge clk) disable iff (!rst_n)
    rd_push |-> (int'(rd_count) < TAG_DEPTH) || rd_complete)
    else $error("read tag FIFO overflow");

  a_tag_underflow: assert property (@(posedge clk) disable iff (!rst_n)
    rd_complete |-> rd_count != '0)
    else $error("read data returned with no read tag");

  a_wr_list_overflow: assert property (@(posedge clk) disable iff (!rst_n)
    wr_push |-> (int'(wr_count) < WRQ_DEPTH) || wr_fire)
    else $error("pending write list overflow");

  // a due cycle in the past means RLPH or WLPH below its minimum
  a_read_on_time: assert property (@(posedge clk) disable iff (!rst_n)
    rd_en_count != '0 |-> !rd_late)
    else $error("read enable due in the past, RLPH below its minimum");

  a_write_on_time: assert property (@(posedge clk) disable iff (!rst_n)
    wr_count != '0 |-> !wr_late)
    else $error("write data fetch due in the past, WLPH below its minimum");

  a_read_fire_due: assert property (@(posedge clk) disable iff (!rst_n)
    rd_fire |-> rd_en_count != '0 && rd_head_due == dfi_now)
    else $error("read enable raised off its due cycle");

  a_write_fire_due: assert property (@(posedge clk) disable iff (!rst_n)
    wr_fire |-> wr_count != '0 && wr_head_due == dfi_now)
    else $error("write data fetched off its due cycle");

  a_one_return: assert property (@(posedge clk) disable iff (!rst_n)
    !(ch_rdata_valid && ch_mrr_valid))
    else $error("port and sequencer read data in one cycle");

  // PHY update
  a_upd_ack_when_quiet: assert property (@(posedge clk) disable iff (!rst_n)
    $rose(dfi_phyupd_ack) |-> $past(pwr_lowpower
                                    || (arb_upd_gnt && !dfi_inflight && !sch_pipe_busy
                                        && !sch_cmd_valid_ph0 && !sch_cmd_valid_ph1)))
    else $error("PHY update acknowledged with data or commands in flight");

  a_upd_ack_needs_req: assert property (@(posedge clk) disable iff (!rst_n)
    $rose(dfi_phyupd_ack) |-> $past(dfi_phyupd_req))
    else $error("PHY update acknowledged without a request");

  a_upd_ack_hold: assert property (@(posedge clk) disable iff (!rst_n)
    dfi_phyupd_ack && dfi_phyupd_req |=> dfi_phyupd_ack)
    else $error("PHY update acknowledge dropped while the request is high");

  a_upd_ack_release: assert property (@(posedge clk) disable iff (!rst_n)
    dfi_phyupd_ack && !dfi_phyupd_req && !upd_timeout |=> !dfi_phyupd_ack)
    else $error("PHY update acknowledge held after the request fell");

  a_upd_late_kept: assert property (@(posedge clk) disable iff (!rst_n)
    upd_timeout |=> upd_timeout && dfi_phyupd_ack)
    else $error("PHY update timeout released without a reset");

  a_upd_late_needs_ack: assert property (@(posedge clk) disable iff (!rst_n)
    $rose(upd_timeout) |-> $past(dfi_phyupd_ack && dfi_phyupd_req))
    else $error("PHY update timeout without an acknowledged request");

  a_upd_quiet: assert property (@(posedge clk) disable iff (!rst_n)
    dfi_phyupd_ack && !upd_low_power |-> !dfi_cmd_valid_ph0 && !dfi_cmd_valid_ph1
                                        && !dfi_wrdata_en_ph0 && !dfi_wrdata_en_ph1
                                        && !dfi_rddata_en_ph0 && !dfi_rddata_en_ph1)
    else $error("command or data on the PHY during a PHY update");

  // write-data fetch order
  // Each fetch reads the line and granule of the oldest WR or MWR not yet fetched. The granule
  // is bit 0 of the command's column.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_expected.delete();
    end else begin
      if (dfi_wb_rd_en && fetch_expected.size() > 0) void'(fetch_expected.pop_front());
      if (sch_cmd_valid_ph0 && is_write(sch_cmd_op_ph0))
        fetch_expected.push_back({sch_cmd_widx_ph0, sch_cmd_gran_ph0});
      if (sch_cmd_valid_ph1 && is_write(sch_cmd_op_ph1))
        fetch_expected.push_back({sch_cmd_widx_ph1, sch_cmd_gran_ph1});
    end
  end

  a_fetch_granule: assert property (@(posedge clk) disable iff (!rst_n)
    dfi_wb_rd_en |-> (fetch_expected.size() > 0) &&
                     (fetch_expected[0] == {dfi_wb_rd_idx, dfi_wb_rd_gran}))
    else $error("fetch of line %0d granule %0d is not the next WR", dfi_wb_rd_idx, dfi_wb_rd_gran);

endmodule

bind pdc_dfi_if pdc_dfi_if_chk #(
  .WRQ_DEPTH  (WRQ_DEPTH),
  .TAG_DEPTH  (TAG_DEPTH),
  .WRQ_COUNT_W(WRQ_COUNT_W),
  .WRQ_IDX_W  (WRQ_IDX_W),
  .TAG_COUNT_W(TAG_COUNT_W),
  .CYC_W      (CYC_W)
) u_pdc_dfi_if_chk (
  .clk                 (clk),
  .rst_n               (rst_n),
  .tim                 (tim),
  .sch_cmd_valid_ph0   (sch_cmd_valid_ph0),
  .sch_cmd_valid_ph1   (sch_cmd_valid_ph1),
  .sch_cmd_op_ph0      (sch_cmd_op_ph0),
  .sch_cmd_op_ph1      (sch_cmd_op_ph1),
  .sch_cmd_gran_ph0    (sch_cmd_col_ph0[0]),
  .sch_cmd_gran_ph1    (sch_cmd_col_ph1[0]),
  .sch_cmd_widx_ph0    (sch_cmd_widx_ph0),
  .sch_cmd_widx_ph1    (sch_cmd_widx_ph1),
  .dfi_wb_rd_en        (dfi_wb_rd_en),
  .dfi_wb_rd_idx       (dfi_wb_rd_idx),
  .dfi_wb_rd_gran      (dfi_wb_rd_gran),
  .sch_pipe_busy       (sch_pipe_busy),
  .dfi_cmd_valid_ph0   (dfi_cmd_valid_ph0),
  .dfi_cmd_op_ph0      (dfi_cmd_op_ph0),
  .dfi_cmd_valid_ph1   (dfi_cmd_valid_ph1),
  .dfi_cmd_op_ph1      (dfi_cmd_op_ph1),
  .dfi_wrdata_en_ph0   (dfi_wrdata_en_ph0),
  .dfi_wrdata_en_ph1   (dfi_wrdata_en_ph1),
  .dfi_rddata_en_ph0   (dfi_rddata_en_ph0),
  .dfi_rddata_en_ph1   (dfi_rddata_en_ph1),
  .dfi_rddata_valid_ph0(dfi_rddata_valid_ph0),
  .dfi_rddata_valid_ph1(dfi_rddata_valid_ph1),
  .ch_rdata_valid      (ch_rdata_valid),
  .ch_mrr_valid        (ch_mrr_valid),
  .dfi_inflight        (dfi_inflight),
  .dfi_phyupd_req      (dfi_phyupd_req),
  .dfi_phyupd_ack      (dfi_phyupd_ack),
  .upd_timeout         (upd_timeout),
  .arb_upd_gnt         (arb_upd_gnt),
  .pwr_lowpower        (pwr_lowpower),
  .upd_low_power       (upd_low_power),
  .rd_push             (rd_push),
  .rd_fire             (rd_fire),
  .rd_complete         (rd_complete),
  .rd_count            (rd_count),
  .rd_en_count         (rd_en_count),
  .dfi_now             (dfi_now),
  .rd_head_due         (rd_head_due),
  .wr_push             (wr_push),
  .wr_fire             (wr_fire),
  .wr_count            (wr_count),
  .wr_head_due         (wr_head_due)
);
