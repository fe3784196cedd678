// Debt bounds and request rules of pdc_refresh
module pdc_refresh_chk (
  input logic               clk,
  input logic               rst_n,
  input logic               running,
  input logic               pair,
  input logic signed [10:0] ref_debt,
  input logic               overflow,
  input logic [7:0]         cfg_postpone,
  input logic [7:0]         cfg_pullin,
  input logic               ref_pb_want,
  input logic               ref_ab_want,
  input logic               ref_pb_done,
  input logic               ref_ab_done,
  input logic               ref_list_room,
  input logic               scale_running,
  input logic               new_refipb,
  input logic               handshake,
  input logic [16:0]        lead_wait,
  input logic [15:0]        lead_refi,
  input logic [4:0]         lead_step,
  input logic [7:0]         lead_base,
  input logic               ref_urgent,
  input logic               ref_park
);

  // A REFpb chosen under one PULLIN reaches the debt up to four cycles later, so a write that
  // lowers PULLIN is judged on the highest value of the last eight cycles.
  logic [7:0] pullin_past[8];
  logic [7:0] pullin_high;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (pullin_past[i]) pullin_past[i] <= 8'd0;
    end else begin
      pullin_past[0] <= cfg_pullin;
      for (int i = 1; i < 8; i++) pullin_past[i] <= pullin_past[i-1];
    end
  end

  always_comb begin
    pullin_high = cfg_pullin;
    foreach (pullin_past[i]) if (pullin_past[i] > pullin_high) pullin_high = pullin_past[i];
  end

  // pull-in floor of our own refreshes, one REFab below PULLIN
  logic signed [10:0] pullin_floor;
  assign pullin_floor = -$signed({3'd0, pullin_high}) - 11'sd16;

  // List floor, seven rounds below zero. A switch to another TREFIPB drops the ticks of the
  // round under way, which can take a debt at the floor up to a round less one below it.
  logic signed [10:0] list_floor;
  assign list_floor = pair ? -11'sd63 : -11'sd127;

  // A debt above POSTPONE is kept and flagged in the same cycle.
  a_debt_high: assert property (@(posedge clk) disable iff (!rst_n)
    (ref_debt > $signed({3'd0, $past(cfg_postpone)})) == overflow)
    else $error("refresh debt %0d against postpone %0d, overflow %b", ref_debt, cfg_postpone,
                overflow);

  // Only a list REFab may go below the pull-in floor, and never below the list floor.
  a_debt_low: assert property (@(posedge clk) disable iff (!rst_n)
    (ref_debt >= pullin_floor - 11'sd15) || (ref_debt >= list_floor))
    else $error("refresh debt %0d below pull-in and list floor", ref_debt);
  a_pb_low: assert property (@(posedge clk) disable iff (!rst_n)
    ref_pb_done |=> (ref_debt >= pullin_floor))
    else $error("REFpb took the refresh debt to %0d, below pull-in", ref_debt);
  a_ab_room: assert property (@(posedge clk) disable iff (!rst_n)
    ref_ab_done && running && (ref_debt < pullin_floor + 11'sd16) |-> $past(ref_list_room, 2))
    else $error("REFab at debt %0d without list room", ref_debt);

  // The rescale of a loaded TREFIPB takes about 40 cycles and keeps one correction, so a second
  // load inside it would lose the first one's.
  a_scale_single: assert property (@(posedge clk) disable iff (!rst_n)
    scale_running && new_refipb |-> handshake)
    else $error("TREFIPB loaded again while the last load is rescaled");

  // The REFab lead's serial divide against a plain one, once it has settled
  logic [31:0] lead_dividend;
  logic [31:0] lead_ticks;
  logic [7:0]  lead_expected;

  assign lead_dividend = {12'd0, lead_wait, 3'd0};
  assign lead_ticks    = (lead_dividend + {16'd0, lead_refi} - 32'd1) / {16'd0, lead_refi};
  assign lead_expected = (lead_ticks > 32'd255) ? 8'd255 : lead_ticks[7:0];

  a_lead_base: assert property (@(posedge clk) disable iff (!rst_n)
    (lead_step == 5'd0) && ($past(lead_step) == 5'd0) && (lead_refi != 16'd0) |->
    (lead_base == lead_expected))
    else $error("REFab lead %0d for a wait of %0d nCK and TREFIPB %0d, expected %0d", lead_base,
                lead_wait, lead_refi, lead_expected);

  a_held: assert property (@(posedge clk) disable iff (!rst_n)
    !running |=> (ref_debt == 11'sd0))
    else $error("refresh debt moved while refresh is held");
  a_one_kind: assert property (@(posedge clk) disable iff (!rst_n)
    !(ref_pb_want && ref_ab_want))
    else $error("per-bank and all-bank refresh requested together");
  a_one_done: assert property (@(posedge clk) disable iff (!rst_n)
    !(ref_pb_done && ref_ab_done))
    else $error("REFpb and REFab in one cycle");

  // parking is a stronger form of urgency
  a_park_urgent: assert property (@(posedge clk) disable iff (!rst_n)
    ref_park |-> ref_urgent)
    else $error("banks parked for a refresh that is not urgent");

endmodule

bind pdc_refresh pdc_refresh_chk u_pdc_refresh_chk (
  .clk          (clk),
  .rst_n        (rst_n),
  .running      (ref_running),
  .pair         (cfg_pair),
  .ref_debt     (ref_debt),
  .overflow     (ref_overflow),
  .cfg_postpone (cfg_postpone),
  .cfg_pullin   (cfg_pullin),
  .ref_pb_want  (ref_pb_want),
  .ref_ab_want  (ref_ab_want),
  .ref_pb_done  (ref_pb_done),
  .ref_ab_done  (ref_ab_done),
  .ref_list_room(ref_list_room),
  .scale_running(ref_scale_state != 3'd0),
  .new_refipb   (ref_new_refipb),
  .handshake    (ref_handshake_q),
  .lead_wait    (ref_lead_wait_q),
  .lead_refi    (ref_lead_refi_q),
  .lead_step    (ref_lead_step_q),
  .lead_base    (ref_lead_base_q),
  .ref_urgent   (ref_urgent),
  .ref_park     (ref_park)
);
