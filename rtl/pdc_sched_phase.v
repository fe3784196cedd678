// Channel spacings and phase choice of the pick
//
// The pick gives every grant its phase, so it has to know the channel-wide spacings exactly.
// We keep tRRD, the four-activate window and tCCD_S as counters in nCK from phase 0 of the
// current cycle, loaded from the registered grants of the issue stage as if they all went,
// and derive from them early in the cycle the phases that an ACT1 or a column command may take
// in the next cycle. Late in the cycle the row and column grants get their phases: a second
// part or an ACT1 keeps its phase, and the column takes the other one or waits.
`include "pdc_widths.vh"

module pdc_sched_phase (
  input  wire                   clk,
  input  wire                   rst_n,
  input  wire [`PDC_TV_W-1:0]   tim,

  // grants in the issue stage, with the phases given to them a cycle ago
  input  wire                   iss_act1_s2,
  input  wire                   iss_two_part_s2,
  input  wire                   iss_row_phase_s2,
  input  wire                   iss_rd_s2,
  input  wire                   iss_wr_s2,
  input  wire [`PDC_BG_W-1:0]   iss_col_bg_s2,
  input  wire                   iss_col_phase_s2,

  // what the next cycle allows, early in the cycle
  output wire                   phs_act_ph0_s1,
  output wire                   phs_act_ph1_s1,
  output wire                   phs_rd_ph0_s1,
  output wire                   phs_rd_ph1_s1,
  output wire                   phs_wr_ph0_s1,
  output wire                   phs_wr_ph1_s1,
  output wire                   phs_ph0_bg_vld_s1,
  output wire [`PDC_BG_W-1:0]   phs_ph0_bg_s1,

  // grants of the pick, late in the cycle
  input  wire                   pck_row_vld_s1,
  input  wire                   pck_row_act_s1,
  input  wire                   pck_row_ph0_s1,
  input  wire                   pck_col_vld_s1,
  input  wire                   pck_col_ph0_s1,
  output reg                    phs_row_phase_s1,
  output reg                    phs_row_kill_s1,
  output reg                    phs_col_phase_s1,
  output reg                    phs_col_kill_s1
);

`include "pdc_regmap.vh"

  localparam integer NCK_W = 8;

  localparam [NCK_W-1:0] NCK_ZERO = {NCK_W{1'b0}};
  localparam [NCK_W-1:0] NCK_TWO = 2;

  function automatic [NCK_W-1:0] count_down;
    input [NCK_W-1:0] count;
    begin
      count_down = (count > NCK_TWO) ? count - NCK_TWO : NCK_ZERO;
    end
  endfunction

  function automatic [NCK_W-1:0] load_of;
    input [NCK_W-1:0] spacing;
    input             phase;
    begin
      load_of = ({1'b0, spacing} + {{NCK_W{1'b0}}, phase} > {1'b0, NCK_TWO}) ?
                spacing + {{(NCK_W-1){1'b0}}, phase} - NCK_TWO : NCK_ZERO;
    end
  endfunction

  wire [NCK_W-1:0] t_rrd  = tim[PDC_TV_TRRD_MSB:PDC_TV_TRRD_LSB];
  wire [NCK_W-1:0] t_faw  = tim[PDC_TV_TFAW_MSB:PDC_TV_TFAW_LSB];
  wire [NCK_W-1:0] t_ccds = tim[PDC_TV_TCCDS_MSB:PDC_TV_TCCDS_LSB];
  wire [NCK_W-1:0] t_ccdl = tim[PDC_TV_TCCDL_MSB:PDC_TV_TCCDL_LSB];

  // load values and short-spacing flags, registered because the fields are quasi-static
  reg [NCK_W-1:0] rrd_ld_ph0;
  reg [NCK_W-1:0] rrd_ld_ph1;
  reg [NCK_W-1:0] faw_ld_ph0;
  reg [NCK_W-1:0] faw_ld_ph1;
  reg [NCK_W-1:0] ccds_ld_ph0;
  reg [NCK_W-1:0] ccds_ld_ph1;
  reg [1:0]       ccds_gap_ph0;
  reg [1:0]       ccds_gap_ph1;
  reg [1:0]       ccdl_late;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rrd_ld_ph0   <= NCK_ZERO;
      rrd_ld_ph1   <= NCK_ZERO;
      faw_ld_ph0   <= NCK_ZERO;
      faw_ld_ph1   <= NCK_ZERO;
      ccds_ld_ph0  <= NCK_ZERO;
      ccds_ld_ph1  <= NCK_ZERO;
      ccds_gap_ph0 <= 2'b00;
      ccds_gap_ph1 <= 2'b00;
      ccdl_late    <= 2'b00;
    end else begin
      rrd_ld_ph0   <= load_of(t_rrd, 1'b0);
      rrd_ld_ph1   <= load_of(t_rrd, 1'b1);
      faw_ld_ph0   <= load_of(t_faw, 1'b0);
      faw_ld_ph1   <= load_of(t_faw, 1'b1);
      ccds_ld_ph0  <= load_of(t_ccds, 1'b0);
      ccds_ld_ph1  <= load_of(t_ccds, 1'b1);
      // A column in phase q of this cycle lets one in phase p of the next go when
      // tCCD_S <= 2 + p - q, shown here per q and p.
      ccds_gap_ph0 <= {t_ccds <= 8'd3, t_ccds <= 8'd2};
      ccds_gap_ph1 <= {t_ccds <= 8'd2, t_ccds <= 8'd1};
      // a column in phase q keeps phase 0 of its bank group two cycles later when tCCD_L > 4 - q
      ccdl_late    <= {t_ccdl > 8'd3, t_ccdl > 8'd4};
    end
  end

  // Counters in nCK from phase 0 of this cycle, for grants up to the last cycle. The grant in
  // the issue stage is added into the next value and, for columns, into this cycle's answer.
  reg [NCK_W-1:0] cnt_rrd;
  reg [NCK_W-1:0] cnt_faw [0:3];
  reg [NCK_W-1:0] cnt_rd;
  reg [NCK_W-1:0] cnt_wr;

  wire [NCK_W-1:0] act_ld = iss_row_phase_s2 ? rrd_ld_ph1 : rrd_ld_ph0;
  wire [NCK_W-1:0] faw_ld = iss_row_phase_s2 ? faw_ld_ph1 : faw_ld_ph0;
  wire [NCK_W-1:0] col_ld = iss_col_phase_s2 ? ccds_ld_ph1 : ccds_ld_ph0;

  wire [NCK_W-1:0] rrd_down = count_down(cnt_rrd);
  wire [NCK_W-1:0] rd_down  = count_down(cnt_rd);
  wire [NCK_W-1:0] wr_down  = count_down(cnt_wr);

  wire [NCK_W-1:0] nxt_rrd  = (iss_act1_s2 && (act_ld > rrd_down)) ? act_ld : rrd_down;
  wire [NCK_W-1:0] nxt_rd   = (iss_rd_s2 && (col_ld > rd_down)) ? col_ld : rd_down;
  wire [NCK_W-1:0] nxt_wr   = (iss_wr_s2 && (col_ld > wr_down)) ? col_ld : wr_down;

  // early answers for the next cycle. An ACT1 now leaves the next row slot to its second
  // part, so only the older ACT1s count for the next one.
  wire [1:0] col_gap = iss_col_phase_s2 ? ccds_gap_ph1 : ccds_gap_ph0;

  assign phs_act_ph0_s1 = (cnt_rrd <= 8'd2) && (cnt_faw[3] <= 8'd2);
  assign phs_act_ph1_s1 = (cnt_rrd <= 8'd3) && (cnt_faw[3] <= 8'd3);
  assign phs_rd_ph0_s1  = (cnt_rd <= 8'd2) && (!iss_rd_s2 || col_gap[0]);
  assign phs_rd_ph1_s1  = (cnt_rd <= 8'd3) && (!iss_rd_s2 || col_gap[1]);
  assign phs_wr_ph0_s1  = (cnt_wr <= 8'd2) && (!iss_wr_s2 || col_gap[0]);
  assign phs_wr_ph1_s1  = (cnt_wr <= 8'd3) && (!iss_wr_s2 || col_gap[1]);

  // the column of the last cycle, for its bank group's phase 0 two cycles later
  reg                 last_col_vld;
  reg [`PDC_BG_W-1:0] last_col_bg;
  reg                 last_col_phase;

  assign phs_ph0_bg_vld_s1 = last_col_vld && ccdl_late[last_col_phase];
  assign phs_ph0_bg_s1     = last_col_bg;

  integer w;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_rrd        <= NCK_ZERO;
      cnt_rd         <= NCK_ZERO;
      cnt_wr         <= NCK_ZERO;
      for (w = 0; w < 4; w = w + 1) begin
        cnt_faw[w] <= NCK_ZERO;
      end
      last_col_vld   <= 1'b0;
      last_col_bg    <= {`PDC_BG_W{1'b0}};
      last_col_phase <= 1'b0;
    end else begin
      cnt_rrd <= nxt_rrd;
      cnt_rd  <= nxt_rd;
      cnt_wr  <= nxt_wr;
      if (iss_act1_s2) begin
        cnt_faw[0] <= faw_ld;
        cnt_faw[1] <= count_down(cnt_faw[0]);
        cnt_faw[2] <= count_down(cnt_faw[1]);
        cnt_faw[3] <= count_down(cnt_faw[2]);
      end else begin
        for (w = 0; w < 4; w = w + 1) begin
          cnt_faw[w] <= count_down(cnt_faw[w]);
        end
      end
      last_col_vld   <= iss_rd_s2 || iss_wr_s2;
      last_col_bg    <= iss_col_bg_s2;
      last_col_phase <= iss_col_phase_s2;
    end
  end

  // Phases of the new grants. A second part of the grant in the issue stage or an ACT1 keeps
  // its phase and the column takes the other one, or waits when that one is not ready. Any
  // other row command yields its phase to the column and waits in the same way.
  always @(*) begin
    phs_row_phase_s1 = !pck_row_ph0_s1;
    phs_row_kill_s1  = 1'b0;
    phs_col_phase_s1 = !pck_col_ph0_s1;
    phs_col_kill_s1  = 1'b0;
    if (iss_two_part_s2) begin
      phs_col_phase_s1 = !iss_row_phase_s2;
      phs_col_kill_s1  = iss_row_phase_s2 && !pck_col_ph0_s1;
    end else if (pck_row_vld_s1 && pck_row_act_s1) begin
      phs_col_phase_s1 = pck_row_ph0_s1;
      phs_col_kill_s1  = !pck_row_ph0_s1 && !pck_col_ph0_s1;
    end else if (pck_row_vld_s1 && pck_col_vld_s1) begin
      phs_row_phase_s1 = pck_col_ph0_s1;
      phs_row_kill_s1  = !pck_col_ph0_s1 && !pck_row_ph0_s1;
    end
  end

endmodule
