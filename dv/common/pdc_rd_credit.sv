// Read-credit account of each AXI port of pdc_top
`ifndef PDC_GATE_NETLIST

// A burst holds its credit from AR accept to its last R beat. Each cycle we place every
// outstanding burst of the port in the state of its least advanced part and add it up over the
// window that pdc_sched_acct_pkg opens and closes. A burst with accesses still to be reserved
// is in the port, and its state there is whatever holds the head of the port pipeline.
module pdc_rd_credit #(
    parameter int PORT = 0
) (
    input logic clk,
    input logic rst_n,

    // port_rd
    input logic       alloc_valid,
    input logic [7:0] alloc_id,
    input logic [1:0] alloc_resp,
    input logic [4:0] alloc_idx,
    input logic       resv_valid,
    input logic       resv_ch,
    input logic       resv_pair,
    input logic [9:0] resv_slot,
    input logic [4:0] resv_burst,
    input logic       resv_last,
    input logic       map_valid,
    input logic       map_slot_ok,
    input logic       map_free_s2,
    input logic       req_valid,
    input logic       req_ready,
    input logic [5:0] count,

    // rd_return
    input logic        load_cur,
    input logic        next_valid,
    input logic [ 4:0] next_idx,
    input logic [31:0] retire_hot,
    input logic [ 1:0] fill,
    input logic [ 4:0] fill_slot0,
    input logic [ 4:0] fill_slot1,

    // admission and column commands of each channel, channel c in [c*W +: W]
    input logic [ 1:0] init_done,
    input logic [ 7:0] hold_valid,
    input logic [ 7:0] hold_cand,
    input logic [ 7:0] hold_grant,
    input logic [ 7:0] fwd_full,
    input logic [ 1:0] cmd_valid_ph0,
    input logic [ 9:0] cmd_op_ph0,
    input logic [15:0] cmd_tag_ph0,
    input logic [ 1:0] cmd_valid_ph1,
    input logic [ 9:0] cmd_op_ph1,
    input logic [15:0] cmd_tag_ph1
);

  localparam logic [4:0] OP_RD = 5'd7;

  typedef enum int {
    ST_SPLIT,
    ST_SLOT,
    ST_PORT_HELD,
    ST_ADMISSION,
    ST_QUEUED,
    ST_DEVICE,
    ST_ORDER,
    ST_READY,
    ST_SEND,
    ST_STATES
  } state_t;

  // granule states, in the order an access moves through them
  localparam int G_FREE = 0;
  localparam int G_ADMISSION = 1;
  localparam int G_QUEUED = 2;
  localparam int G_DEVICE = 3;
  localparam int G_IN = 4;

  typedef enum int {
    ADM_GRANTED,
    ADM_QUEUE_FULL,
    ADM_FORWARD_FULL,
    ADM_ARBITRATION,
    ADM_INIT,
    ADM_REASONS
  } adm_reason_t;

  // bursts and slots
  bit live[32];
  bit err[32];
  bit reserved[32];
  bit started[32];
  longint seq[32];
  logic [7:0] id[32];
  longint next_seq;
  int slot_state[2][32];
  int slot_owner[2][32];
  int admit_q[2][$];

  // window
  int unsigned start_seen;
  int unsigned print_seen;
  bit on;
  longint cycles;
  longint retired;
  longint accepted;
  longint count_sum;
  longint state_sum[ST_STATES];
  longint channel_sum[2][ST_STATES];
  longint adm_cycles[2][ADM_REASONS];
  longint req_held;

  function automatic string state_name(int s);
    case (s)
      ST_SPLIT: return "port_split";
      ST_SLOT: return "port_slot_wait";
      ST_PORT_HELD: return "port_held_by_admission";
      ST_ADMISSION: return "admission";
      ST_QUEUED: return "queued";
      ST_DEVICE: return "issued";
      ST_ORDER: return "behind_older";
      ST_READY: return "return_ready";
      ST_SEND: return "r_send";
      default: return "other";
    endcase
  endfunction

  function automatic string adm_name(int r);
    case (r)
      ADM_GRANTED: return "granted";
      ADM_QUEUE_FULL: return "queue_full";
      ADM_FORWARD_FULL: return "forward_full";
      ADM_ARBITRATION: return "lost_arbitration";
      default: return "not_initialized";
    endcase
  endfunction

  function automatic void clear();
    cycles = 0;
    retired = 0;
    accepted = 0;
    count_sum = 0;
    req_held = 0;
    foreach (state_sum[s]) state_sum[s] = 0;
    foreach (channel_sum[c, s]) channel_sum[c][s] = 0;
    foreach (adm_cycles[c, r]) adm_cycles[c][r] = 0;
  endfunction

  function automatic real mean(longint sum);
    return cycles == 0 ? 0.0 : real'(sum) / real'(cycles);
  endfunction

  // Residence time per state follows from Little's law: mean bursts over bursts per cycle.
  function automatic void report(string what);
    string line;
    real   rate = cycles == 0 ? 0.0 : real'(retired) / real'(cycles);
    real   total = 0.0;
    line = $sformatf("PERF credit %s axi%0d", what, PORT);
    for (int s = 0; s < ST_STATES; s++) begin
      line = {line, $sformatf(" %s %0.2f", state_name(s), mean(state_sum[s]))};
      total += mean(state_sum[s]);
    end
    $display("%s total %0.2f outstanding %0.2f", line, total, mean(count_sum));
    line =
        $sformatf("PERF credit_time %s axi%0d bursts_per_kcycle %0.1f", what, PORT, 1000.0 * rate);
    for (int s = 0; s < ST_STATES; s++) begin
      real time_in_state = rate == 0.0 ? 0.0 : mean(state_sum[s]) / rate;
      line = {line, $sformatf(" %s %0.1f", state_name(s), time_in_state)};
    end
    $display("%s cycles_per_burst %0.1f", line, rate == 0.0 ? 0.0 : total / rate);
    for (int c = 0; c < 2; c++) begin
      line = $sformatf("PERF credit %s axi%0d ch%0d", what, PORT, c);
      for (int s = ST_ADMISSION; s <= ST_DEVICE; s++) begin
        line = {line, $sformatf(" %s %0.2f", state_name(s), mean(channel_sum[c][s]))};
      end
      line = {line, " hold_head_cycles"};
      for (int r = 0; r < ADM_REASONS; r++) begin
        line = {line, $sformatf(" %s %0d", adm_name(r), adm_cycles[c][r])};
      end
      $display("%s", line);
    end
    $display("PERF credit %s axi%0d cycles %0d accepted %0d retired %0d request_held_cycles %0d",
             what, PORT, cycles, accepted, retired, req_held);
  endfunction

  // Counted from the state before this edge's events
  function automatic void count_states();
    int least[32];
    int least_ch[32];
    int port_state;
    int state[32];
    longint oldest_open[logic [7:0]];
    for (int b = 0; b < 32; b++) begin
      least[b] = G_IN + 1;
      least_ch[b] = 0;
    end
    for (int c = 0; c < 2; c++) begin
      for (int s = 0; s < 32; s++) begin
        if (slot_state[c][s] != G_FREE && slot_state[c][s] < least[slot_owner[c][s]]) begin
          least[slot_owner[c][s]] = slot_state[c][s];
          least_ch[slot_owner[c][s]] = c;
        end
      end
    end

    if (map_valid && !map_slot_ok) port_state = ST_SLOT;
    else if (map_valid && !map_free_s2) port_state = ST_PORT_HELD;
    else port_state = ST_SPLIT;

    for (int b = 0; b < 32; b++) begin
      int s;
      if (!live[b]) continue;
      if (started[b]) s = ST_SEND;
      else if (err[b]) s = ST_ORDER;
      else if (!reserved[b]) s = port_state;
      else if (least[b] == G_ADMISSION) s = ST_ADMISSION;
      else if (least[b] == G_QUEUED) s = ST_QUEUED;
      else if (least[b] == G_DEVICE) s = ST_DEVICE;
      else s = ST_ORDER;
      state[b] = s;
      if (s < ST_ORDER && (!oldest_open.exists(id[b]) || seq[b] < oldest_open[id[b]]))
        oldest_open[id[b]] = seq[b];
    end

    // A burst with all its data in waits either for an older one of its ID or for R itself.
    for (int b = 0; b < 32; b++) begin
      int s;
      if (!live[b]) continue;
      s = state[b];
      if (s == ST_ORDER && (!oldest_open.exists(id[b]) || seq[b] < oldest_open[id[b]]))
        s = ST_READY;
      state_sum[s]++;
      if (s >= ST_ADMISSION && s <= ST_DEVICE) channel_sum[least_ch[b]][s]++;
    end

    for (int c = 0; c < 2; c++) begin
      int k = c * 4 + PORT;
      if (!hold_valid[k]) continue;
      if (hold_grant[k]) adm_cycles[c][ADM_GRANTED]++;
      else if (!init_done[c]) adm_cycles[c][ADM_INIT]++;
      else if (fwd_full[k]) adm_cycles[c][ADM_FORWARD_FULL]++;
      else if (!hold_cand[k]) adm_cycles[c][ADM_QUEUE_FULL]++;
      else adm_cycles[c][ADM_ARBITRATION]++;
    end
    if (req_valid && !req_ready) req_held++;
    count_sum += longint'(count);
    cycles++;
  endfunction

  function automatic void take_slots(int c, int packed_slots, int state, int from);
    int lo = packed_slots & 31;
    int hi = (packed_slots >> 5) & 31;
    if (slot_state[c][lo] == from) slot_state[c][lo] = state;
    if (((packed_slots >> 10) & 1) != 0 && slot_state[c][hi] == from) slot_state[c][hi] = state;
  endfunction

  function automatic void column(bit valid, logic [4:0] op, logic [7:0] tag, int c);
    if (valid && op == OP_RD && !tag[7] && int'(tag[6:5]) == PORT)
      if (slot_state[c][tag[4:0]] != G_FREE) slot_state[c][tag[4:0]] = G_DEVICE;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (live[b]) begin
        live[b] = 0;
        started[b] = 0;
      end
      foreach (slot_state[c, s]) slot_state[c][s] = G_FREE;
      admit_q[0].delete();
      admit_q[1].delete();
    end else begin
      if (start_seen != pdc_sched_acct_pkg::window_start_count) begin
        start_seen = pdc_sched_acct_pkg::window_start_count;
        clear();
        on = 1;
      end
      if (on) count_states();

      // admission grants, then commands and data
      for (int c = 0; c < 2; c++) begin
        if (hold_grant[c*4+PORT] && admit_q[c].size() != 0)
          take_slots(c, admit_q[c].pop_front(), G_QUEUED, G_ADMISSION);
      end
      for (int c = 0; c < 2; c++) begin
        column(cmd_valid_ph0[c], cmd_op_ph0[c*5+:5], cmd_tag_ph0[c*8+:8], c);
        column(cmd_valid_ph1[c], cmd_op_ph1[c*5+:5], cmd_tag_ph1[c*8+:8], c);
      end
      if (fill[0] && slot_state[0][fill_slot0] != G_FREE) slot_state[0][fill_slot0] = G_IN;
      if (fill[1] && slot_state[1][fill_slot1] != G_FREE) slot_state[1][fill_slot1] = G_IN;

      // reservations of the port
      if (resv_valid) begin
        int c;
        int packed_slots;
        c = int'(resv_ch);
        packed_slots = int'({resv_pair, resv_slot});
        slot_state[c][resv_slot[4:0]] = G_ADMISSION;
        slot_owner[c][resv_slot[4:0]] = int'(resv_burst);
        if (resv_pair) begin
          slot_state[c][resv_slot[9:5]] = G_ADMISSION;
          slot_owner[c][resv_slot[9:5]] = int'(resv_burst);
        end
        admit_q[c].push_back(packed_slots);
        if (resv_last) reserved[resv_burst] = 1;
      end

      // burst events
      if (load_cur && next_valid) started[next_idx] = 1;
      for (int b = 0; b < 32; b++) begin
        if (!retire_hot[b]) continue;
        live[b] = 0;
        if (on) retired++;
        for (int c = 0; c < 2; c++) begin
          for (int s = 0; s < 32; s++) begin
            if (slot_owner[c][s] == b && slot_state[c][s] != G_FREE) slot_state[c][s] = G_FREE;
          end
        end
      end
      if (alloc_valid) begin
        live[alloc_idx] = 1;
        err[alloc_idx] = alloc_resp != 2'd0;
        reserved[alloc_idx] = alloc_resp != 2'd0;
        started[alloc_idx] = 0;
        seq[alloc_idx] = next_seq++;
        id[alloc_idx] = alloc_id;
        if (on) accepted++;
      end

      if (print_seen != pdc_sched_acct_pkg::window_print_count) begin
        print_seen = pdc_sched_acct_pkg::window_print_count;
        if (on) report(pdc_sched_acct_pkg::window_name);
        on = 0;
      end
    end
  end

endmodule

// one monitor per port, reading the port's own wires and its two admission holds
`define PDC_RD_CREDIT_BIND(p) \
bind pdc_top pdc_rd_credit #( \
  .PORT(p) \
) u_rd_credit_``p ( \
  .clk          (clk), \
  .rst_n        (ctrl_rst_n), \
  .alloc_valid  (g_port[p].rdp_alloc_valid), \
  .alloc_id     (g_port[p].rdp_alloc_id), \
  .alloc_resp   (g_port[p].u_port_rd.rdp_resp_s0), \
  .alloc_idx    (g_port[p].rrt_alloc_idx), \
  .resv_valid   (g_port[p].rdp_resv_valid), \
  .resv_ch      (g_port[p].rdp_resv_ch), \
  .resv_pair    (g_port[p].rdp_resv_pair), \
  .resv_slot    (g_port[p].rdp_resv_slot), \
  .resv_burst   (g_port[p].rdp_resv_burst), \
  .resv_last    (g_port[p].rdp_resv_last), \
  .map_valid    (g_port[p].u_port_rd.rdp_vld_s1), \
  .map_slot_ok  (g_port[p].u_port_rd.rdp_slot_ok_s1), \
  .map_free_s2  (g_port[p].u_port_rd.rdp_free_s2), \
  .req_valid    (prt_rd_valid[p]), \
  .req_ready    (prt_rd_ready[p]), \
  .count        (g_port[p].u_port_rd.rdp_count), \
  .load_cur     (g_port[p].u_rd_return.rrt_load_cur), \
  .next_valid   (g_port[p].u_rd_return.rrt_next_vld), \
  .next_idx     (g_port[p].u_rd_return.rrt_next_idx), \
  .retire_hot   (g_port[p].u_rd_return.rrt_retire_hot), \
  .fill         (g_port[p].u_rd_return.rrt_ram_we), \
  .fill_slot0   (g_port[p].u_rd_return.rrt_ram_waddr[0]), \
  .fill_slot1   (g_port[p].u_rd_return.rrt_ram_waddr[1]), \
  .init_done    ({g_channel[1].u_channel.u_admit.ch_init_done, \
                  g_channel[0].u_channel.u_admit.ch_init_done}), \
  .hold_valid   ({g_channel[1].u_channel.u_admit.rd_hold_valid, \
                  g_channel[0].u_channel.u_admit.rd_hold_valid}), \
  .hold_cand    ({g_channel[1].u_channel.u_admit.rd_cand, \
                  g_channel[0].u_channel.u_admit.rd_cand}), \
  .hold_grant   ({g_channel[1].u_channel.u_admit.rd_grant, \
                  g_channel[0].u_channel.u_admit.rd_grant}), \
  .fwd_full     ({g_channel[1].u_channel.u_admit.wbf_fwd_afull, \
                  g_channel[0].u_channel.u_admit.wbf_fwd_afull}), \
  .cmd_valid_ph0({g_channel[1].u_channel.sch_cmd_valid_ph0, \
                  g_channel[0].u_channel.sch_cmd_valid_ph0}), \
  .cmd_op_ph0   ({g_channel[1].u_channel.sch_cmd_op_ph0, g_channel[0].u_channel.sch_cmd_op_ph0}), \
  .cmd_tag_ph0  ({g_channel[1].u_channel.sch_cmd_tag_ph0, g_channel[0].u_channel.sch_cmd_tag_ph0}), \
  .cmd_valid_ph1({g_channel[1].u_channel.sch_cmd_valid_ph1, \
                  g_channel[0].u_channel.sch_cmd_valid_ph1}), \
  .cmd_op_ph1   ({g_channel[1].u_channel.sch_cmd_op_ph1, g_channel[0].u_channel.sch_cmd_op_ph1}), \
  .cmd_tag_ph1  ({g_channel[1].u_channel.sch_cmd_tag_ph1, g_channel[0].u_channel.sch_cmd_tag_ph1}) \
);

`PDC_RD_CREDIT_BIND(0)
`PDC_RD_CREDIT_BIND(1)
`PDC_RD_CREDIT_BIND(2)
`PDC_RD_CREDIT_BIND(3)
`undef PDC_RD_CREDIT_BIND

`endif
