// Sync relay tests of tb_system at the meeting points of consecutive Syncs, included inside the module

// Slave port 9 at 10 Gb/s, master ports 0 to 8
localparam int RELAY_SLAVE = 9;
localparam int RELAY_SLAVE_X = RELAY_SLAVE - NG;
localparam logic [NP-1:0] RELAY_ALL_PORTS = '1;
localparam logic [NP-1:0] RELAY_MASTERS_0_8 = NP'(10'h1FF);
localparam int RELAY_HELD = 0;
localparam real TICK_NS = 1.0e9 / 4096.0;
localparam real XGMII_WORD_NS = 6.4;

// Upstream Follow_Ups carry their Sync's sequenceId in the origin nanoseconds, so each relayed
// Follow_Up names the upstream Sync it belongs to
function automatic logic [79:0] relay_origin(input logic [15:0] seq);
  return {UPSTREAM_ORIGIN[79:32], UPSTREAM_ORIGIN[31:0] + 32'(seq)};
endfunction

logic [31:0] log_origin_ns[NP][512];

for (genvar p = 0; p < NP; p++) begin : g_origin_log
  initial begin
    int seen;
    seen = 0;
    forever begin
      @(posedge clk);
      if (sink_frames[p] == seen) continue;
      seen = sink_frames[p];
      if (seen > 512) continue;
      log_origin_ns[p][seen-1] = {sink_frame[p][54], sink_frame[p][55], sink_frame[p][56],
                                  sink_frame[p][57]};
    end
  end
end

// Receive SFD of every upstream Sync by sequenceId
realtime upstream_rx[int];

// Core edge of the last /T/ of every frame on the slave port's receive XGMII
localparam int SLAVE_END_LOG = 256;
longint unsigned slave_end_edge[SLAVE_END_LOG];
int slave_ends = 0;

always @(posedge xgmii_rx_clk[RELAY_SLAVE_X]) begin
  for (int lane = 0; lane < 8; lane++)
    if (xgmii_rxc[RELAY_SLAVE_X][lane] && xgmii_rxd[RELAY_SLAVE_X][8*lane+:8] == 8'hFD) begin
      slave_end_edge[slave_ends%SLAVE_END_LOG] = u_axil.edge_count;
      slave_ends = slave_ends + 1;
    end
end

// Rising edges of irq
longint unsigned irq_rise_edge[$];
always @(posedge irq) irq_rise_edge.push_back(u_axil.edge_count);

// Relay bookkeeping from a mark on: what each port took from the stream and sent on the wire
int relay_wire_from[NP];
int relay_frames_from[NP];
int relay_syncs[NP];

task automatic relay_mark();
  for (int p = 0; p < NP; p++) begin
    relay_wire_from[p] = wire_count[p];
    relay_frames_from[p] = sink_frames[p];
  end
endtask

function automatic int stream_follow_ups(input int m, input logic [15:0] seq);
  int count = 0;
  for (int i = relay_frames_from[m]; i < sink_frames[m] && i < 512; i++)
    if (log_type[m][i] == MSG_FOLLOW_UP && log_seq[m][i] == seq) count++;
  return count;
endfunction

function automatic bit two_step_at(input int m, input int i);
  return wire_flags[m][i][9];
endfunction

// Settled: every Sync taken from the stream has left the shim, at least the expected number has,
// and every Sync that needs a Follow_Up has one
function automatic bit relay_settled(input int m, input int expected, input bit last_only);
  int stream_syncs = 0;
  int wire_syncs = 0;
  int last = -1;
  for (int i = relay_frames_from[m]; i < sink_frames[m] && i < 512; i++)
    if (log_type[m][i] == MSG_SYNC) stream_syncs++;
  for (int i = relay_wire_from[m]; i < wire_count[m] && i < WIRE_LOG; i++)
    if (wire_gptp[m][i] && wire_type[m][i] == MSG_SYNC) begin
      wire_syncs++;
      last = i;
      if (!last_only && two_step_at(m, i) && stream_follow_ups(m, wire_seq[m][i]) == 0) return 1'b0;
    end
  if (last_only && last >= 0 && two_step_at(m, last) && stream_follow_ups(m, wire_seq[m][last]) == 0)
    return 1'b0;
  return stream_syncs == wire_syncs && wire_syncs >= expected;
endfunction

// Every master port must have sent the expected number of Syncs (at least that many unless exact),
// and each Sync that left with twoStepFlag set exactly one Follow_Up, matched by sequenceId. With
// last_only only the port's last Sync may have one, because the earlier one was replaced. No
// Follow_Up may name a Sync that never left. With with_correction, each Follow_Up is checked
// against the residence of the upstream Sync its origin names.
task automatic check_relays(input logic [NP-1:0] masters, input int expected, input bit exact,
                            input bit last_only, input bit with_correction,
                            input int timeout_cycles, input string what);
  int waited = 0;
  bit settled;
  do begin
    settled = 1'b1;
    for (int m = 0; m < NP; m++)
      if (masters[m] && !relay_settled(m, expected, last_only)) settled = 1'b0;
    if (!settled) begin
      wait_cycles(100);
      waited += 100;
    end
  end while (!settled && waited < timeout_cycles);

  for (int m = 0; m < NP; m++) begin
    int syncs;
    int matched;
    int follow_ups;
    int last;
    if (!masters[m]) continue;
    syncs = 0;
    matched = 0;
    follow_ups = 0;
    last = -1;
    for (int i = relay_wire_from[m]; i < wire_count[m] && i < WIRE_LOG; i++)
      if (wire_gptp[m][i] && wire_type[m][i] == MSG_SYNC) last = i;
    for (int i = relay_wire_from[m]; i < wire_count[m] && i < WIRE_LOG; i++) begin
      int count;
      int wanted;
      if (!(wire_gptp[m][i] && wire_type[m][i] == MSG_SYNC)) continue;
      syncs++;
      count = stream_follow_ups(m, wire_seq[m][i]);
      wanted = (two_step_at(m, i) && (!last_only || i == last)) ? 1 : 0;
      matched += count;
      check(count == wanted, $sformatf(
            "%s: port %0d Sync %0d left with flags %h and got %0d Follow_Ups, expected %0d", what,
            m, wire_seq[m][i], wire_flags[m][i], count, wanted));
      if (with_correction && count == 1)
        for (int f = relay_frames_from[m]; f < sink_frames[m] && f < 512; f++)
          if (log_type[m][f] == MSG_FOLLOW_UP && log_seq[m][f] == wire_seq[m][i]) begin
            int upstream;
            upstream = int'(log_origin_ns[m][f] - UPSTREAM_ORIGIN[31:0]);
            check(upstream_rx.exists(upstream), $sformatf(
                  "%s: port %0d Follow_Up %0d names upstream Sync %0d, which was never sent", what,
                  m, wire_seq[m][i], upstream));
            if (upstream_rx.exists(upstream))
              check_correction(log_corr[m][f], upstream_rx[upstream], wire_sfd[m][i], $sformatf(
                               "%s: port %0d Follow_Up %0d of upstream Sync %0d", what, m,
                               wire_seq[m][i], upstream));
          end
    end
    for (int f = relay_frames_from[m]; f < sink_frames[m] && f < 512; f++)
      if (log_type[m][f] == MSG_FOLLOW_UP) follow_ups++;
    check(follow_ups == matched, $sformatf(
          "%s: port %0d got %0d Follow_Ups, %0d of them for Syncs that left two-step", what, m,
          follow_ups, matched));
    check(exact ? syncs == expected : syncs >= expected, $sformatf(
          "%s: port %0d sent %0d Syncs, expected %s%0d", what, m, syncs, exact ? "" : "at least ",
          expected));
    relay_syncs[m] = syncs;
  end
endtask

// No Follow_Up refused and no report without a record
task automatic check_no_refusal(input logic [NP-1:0] masters, input int refused_before[NP],
                                input string what);
  logic [31:0] data;
  wait_counters_idle();
  for (int m = 0; m < NP; m++) begin
    if (!masters[m]) continue;
    counter_read(24 * m + 16 + 1, data);
    check(data == 32'(refused_before[m]), $sformatf(
          "%s: %0d Follow_Ups discarded on port %0d", what, data - 32'(refused_before[m]), m));
  end
  reg_read(A_IRQ_STATUS, data);
  check(!data[IRQ_FUP_REFUSED] && !data[IRQ_NO_RECORD], $sformatf(
        "%s: IRQ_STATUS 0x%04h has IRQ_FUP_REFUSED or IRQ_NO_RECORD", what, data));
endtask

task automatic mark_refusals(input logic [NP-1:0] masters, output int refused[NP]);
  logic [31:0] data;
  for (int m = 0; m < NP; m++) begin
    refused[m] = 0;
    if (!masters[m]) continue;
    counter_read(24 * m + 16 + 1, data);
    refused[m] = data;
  end
endtask

// Bring-up of domain 0 with slave port 9 and master ports 0 to 8. Pdelay_Req then stops, which
// keeps asCapable, and the slave port's peer leaves the last request unanswered, so nothing of the
// peer meets the Syncs on the slave port's line. That exchange is never closed, because no tick
// follows. LocalClock may then run at another rate, because the slave port's link delay is not
// measured again.
task automatic relay_bring_up(input logic [31:0] timeouts, input logic [31:0] increment);
  relay_setup(RELAY_ALL_PORTS, RELAY_ALL_PORTS, FAST_INCREMENT, RELAY_SLAVE, RELAY_MASTERS_0_8,
              timeouts);
  peer_mode[RELAY_SLAVE] = 1;
  for (int p = 0; p < NP; p++) reg_write(16'h0108 + 16'(32 * p), 32'h7F);
  if (increment != FAST_INCREMENT) reg_write(A_LCLK_INCREMENT, increment);
  reg_expect(A_AS_CAPABLE, 32'(RELAY_ALL_PORTS), "AS_CAPABLE with Pdelay_Req stopped");
  reg_write(A_IRQ_STATUS, 32'h3FFF);
endtask

task automatic relay_end();
  foreach (peer_on[p]) peer_on[p] = 1'b0;
  peer_mode[RELAY_SLAVE] = 0;
endtask

// A paired Sync followed closely by the next Sync, and a relay held in a MAC across the next Sync
task automatic test_relay_next();
  int refused[NP];
  logic [15:0] seq;
  real gap_min;
  real gap_max;
  int short_gaps;
  relay_bring_up(RELAY_TIMEOUTS, FAST_INCREMENT);
  mark_refusals(RELAY_MASTERS_0_8, refused);
  relay_mark();
  seq = 16'd0;

  // Each Follow_Up pairs 3 us after its Sync, and the next Sync ends right behind it, with one
  // to 53 idle words between them
  gap_min = 1.0e9;
  gap_max = 0.0;
  short_gaps = 0;
  send_sync(RELAY_SLAVE, seq, 1'b0);
  upstream_rx[seq] = rx_sfd[RELAY_SLAVE];
  for (int idle = 0; idle <= 52; idle += 4) begin
    int ends;
    real gap;
    #3000;
    ends = slave_ends;
    g_xgmii[RELAY_SLAVE_X].u_rx.idle_lanes = 8 * idle;
    send_follow_up(RELAY_SLAVE, seq, relay_origin(seq), 1'b0);
    seq++;
    send_sync(RELAY_SLAVE, seq, 1'b0);
    upstream_rx[seq] = rx_sfd[RELAY_SLAVE];
    g_xgmii[RELAY_SLAVE_X].u_rx.idle_lanes = 16;
    gap = real'(slave_end_edge[(ends+1)%SLAVE_END_LOG] - slave_end_edge[ends%SLAVE_END_LOG]) *
        CLK_PERIOD;
    if (gap < gap_min) gap_min = gap;
    if (gap > gap_max) gap_max = gap;
    if (gap <= 270.0) short_gaps++;
  end
  #3000;
  send_follow_up(RELAY_SLAVE, seq, relay_origin(seq));
  $display("relay_next: %0d Syncs, each ending %.0f to %.0f ns after the Follow_Up before it, %0d within 270 ns",
           seq, gap_min, gap_max, short_gaps);
  check(gap_min < 100.0 && gap_max > 400.0 && short_gaps >= 6,
        $sformatf("Sync after Follow_Up: gaps %.0f to %.0f ns, %0d within 270 ns", gap_min, gap_max,
                  short_gaps));
  check_relays(RELAY_MASTERS_0_8, seq + 1, 1'b1, 1'b0, 1'b1, 8000, "Sync after a paired Follow_Up");

  // The relay of Sync A held in port 0's MAC until the next Sync B has reached that MAC, then
  // until B has paired too. A pairs before B arrives in both rounds.
  relay_mark();
  for (int round = 0; round < 2; round++) begin
    int frames;
    int waited;
    bit taken;
    mac_hold[RELAY_HELD] = 1'b1;
    seq++;
    send_sync(RELAY_SLAVE, seq, 1'b0);
    upstream_rx[seq] = rx_sfd[RELAY_SLAVE];
    #1500;
    send_follow_up(RELAY_SLAVE, seq, relay_origin(seq));
    #1500;
    frames = sink_frames[RELAY_HELD];
    seq++;
    send_sync(RELAY_SLAVE, seq, 1'b0);
    upstream_rx[seq] = rx_sfd[RELAY_SLAVE];
    waited = 0;
    taken = 1'b0;
    while (round == 0 && !taken && waited < 3000) begin
      wait_cycles(10);
      waited += 10;
      for (int i = frames; i < sink_frames[RELAY_HELD] && i < 512; i++)
        if (log_type[RELAY_HELD][i] == MSG_SYNC) taken = 1'b1;
    end
    if (round == 0)
      $display("relay_next: the relay of Sync %0d %s the MAC of port %0d while Sync %0d was held",
               seq, taken ? "reached" : "did not reach", RELAY_HELD, seq - 1);
    if (round == 1) begin
      #3000;
      send_follow_up(RELAY_SLAVE, seq, relay_origin(seq));
      wait_cycles(1000);
    end
    check(mac_out[RELAY_HELD] != mac_in[RELAY_HELD], $sformatf(
          "port %0d: no frame held in the MAC", RELAY_HELD));
    mac_hold[RELAY_HELD] = 1'b0;
    if (round == 0) begin
      #3000;
      send_follow_up(RELAY_SLAVE, seq, relay_origin(seq));
    end
    #3000;
  end
  check_relays(RELAY_MASTERS_0_8, 4, 1'b1, 1'b0, 1'b1, 8000, "Sync held in the MAC across the next Sync");
  check_no_refusal(RELAY_MASTERS_0_8, refused, "relay_next");
  relay_end();
endtask

// Two Syncs whose ends are 10.5 to 12.5 XGMII words apart, then the Follow_Up of the second
task automatic test_relay_close();
  int refused[NP];
  logic [15:0] seq;
  int in_range;
  relay_bring_up(RELAY_TIMEOUTS, FAST_INCREMENT);
  mark_refusals(RELAY_MASTERS_0_8, refused);
  seq = 16'd100;
  in_range = 0;

  // Lanes and idle words: the second frame starts one idle word (two with idle 8) after the
  // first, and a start in lane 4 moves its end by half a word
  for (int round = 0; round < 8; round++) begin
    int first_lane;
    int second_lane;
    int ends;
    real spacing;
    first_lane = round[0] ? 4 : 0;
    second_lane = round[1] ? 4 : 0;
    relay_mark();
    wait (rx_served[RELAY_SLAVE] == rx_request[RELAY_SLAVE]);
    ends = slave_ends;
    g_xgmii[RELAY_SLAVE_X].u_rx.idle_lanes = round[2] ? 8 : 0;
    send_sync(RELAY_SLAVE, seq, 1'b0, 1'b0);
    rx_lane[RELAY_SLAVE] = first_lane;
    seq++;
    send_sync(RELAY_SLAVE, seq, 1'b0, 1'b0);
    rx_lane[RELAY_SLAVE] = second_lane;
    wait (rx_served[RELAY_SLAVE] == rx_request[RELAY_SLAVE]);
    upstream_rx[seq] = rx_sfd[RELAY_SLAVE];
    g_xgmii[RELAY_SLAVE_X].u_rx.idle_lanes = 16;
    spacing = real'(slave_end_edge[(ends+1)%SLAVE_END_LOG] - slave_end_edge[ends%SLAVE_END_LOG]) *
        CLK_PERIOD / XGMII_WORD_NS;
    $display("relay_close: Syncs %0d and %0d end %.1f words apart", seq - 1, seq, spacing);
    if (spacing >= 10.0 && spacing <= 12.6) in_range++;
    #4000;
    send_follow_up(RELAY_SLAVE, seq, relay_origin(seq));
    seq++;
    check_relays(RELAY_MASTERS_0_8, 1, 1'b0, 1'b1, 1'b1, 4000, $sformatf(
                 "Syncs %0d and %0d close together", seq - 2, seq - 1));
    for (int m = 0; m < NP; m++)
      if (RELAY_MASTERS_0_8[m])
        check(relay_syncs[m] <= 2, $sformatf("port %0d sent %0d Syncs for Syncs %0d and %0d", m,
                                             relay_syncs[m], seq - 2, seq - 1));
    #2000;
  end
  check(in_range == 8, $sformatf("%0d of 8 Sync pairs ended 10 to 12.5 words apart", in_range));
  check_no_refusal(RELAY_MASTERS_0_8, refused, "relay_close");
  relay_end();
endtask

// One-step Sync B ending around the receipt deadline of the Sync A before it, and each B is the A
// of the next round. The deadline is two 2^-12 s ticks after the tick in which A was taken, and the
// timeout fires when the timer sweep next visits the domain, which is up to one sweep pass after
// the tick. That delay drifts from tick to tick, so probe rounds, where B ends just after the
// expected interrupt, measure it, and each test round places B by the last measurement and its
// drift, taking off a sweep pass once the delay has wrapped. After the bring-up LocalClock runs at
// 240 ns a cycle, so a tick is 1,017 cycles.
localparam logic [31:0] TIMEOUT_INCREMENT = 32'h00F0_0000;
localparam int PROBE_LAG = 12;
localparam int UNKNOWN_DELAY_OFFSET = 200;

task automatic test_relay_timeout();
  int leads[] = '{38, 31, 29, 27, 25, 23, 21, 19, 12, -6};
  longint unsigned snap_edge;
  logic [47:0] snap_sec;
  logic [29:0] snap_ns;
  real snap_local;
  real cycle_ns;
  longint unsigned launch;
  longint unsigned latency;
  longint tick;
  logic [15:0] seq;
  int sent;
  int tests;
  int probes;
  int probes_seen;
  int in_window;
  int near_window;
  bit known;
  int delay;
  int delay_round;
  real drift;
  int pass;
  relay_bring_up(32'h00F5_0302, TIMEOUT_INCREMENT);
  reg_write(A_IRQ_ENABLE, 32'h1 << IRQ_SYNC_TIMEOUT);
  snap(snap_edge, snap_sec, snap_ns);
  snap_local = real'(snap_sec) * 1.0e9 + real'(snap_ns);
  cycle_ns = real'(TIMEOUT_INCREMENT) / 65536.0;
  relay_mark();
  seq = 16'd200;
  sent = 0;

  // Sync A in the middle of a tick, which also gives the latency from launch to its last byte
  tick = longint'((snap_local + real'(u_axil.edge_count - snap_edge) * cycle_ns) / TICK_NS) + 1;
  launch = snap_edge + longint'(((real'(tick) + 0.5) * TICK_NS - snap_local) / cycle_ns);
  while (u_axil.edge_count < launch) @(posedge clk);
  send_sync(RELAY_SLAVE, seq, 1'b1, 1'b0);
  rx_lane[RELAY_SLAVE] = 0;
  wait (rx_served[RELAY_SLAVE] == rx_request[RELAY_SLAVE]);
  latency = slave_end_edge[(slave_ends-1)%SLAVE_END_LOG] - launch;
  seq++;
  sent++;

  tests = 0;
  probes = 0;
  probes_seen = 0;
  in_window = 0;
  near_window = 0;
  known = 1'b0;
  delay = 0;
  delay_round = 0;
  drift = 0.0;
  pass = 0;
  for (int round = 0; tests < leads.size(); round++) begin
    longint unsigned boundary;
    longint unsigned end_edge;
    bit probe;
    int predicted;
    int offset;
    int irq_count;
    tick += 2;
    boundary = snap_edge + longint'((real'(tick) * TICK_NS - snap_local) / cycle_ns);
    probe = round < 2 || round[0];
    predicted = delay + int'(drift * real'(round - delay_round));
    if (pass > 0 && predicted >= pass) predicted -= pass;
    if (!known) offset = UNKNOWN_DELAY_OFFSET;
    else if (probe) offset = predicted + PROBE_LAG;
    else offset = predicted - leads[tests];
    launch = longint'(boundary) + offset - longint'(latency);
    check(u_axil.edge_count + 1000 < launch, $sformatf("timeout round %0d started late", round));
    while (u_axil.edge_count + 1000 < launch) @(posedge clk);
    reg_write(A_IRQ_STATUS, 32'h3FFF);
    irq_count = irq_rise_edge.size();
    while (u_axil.edge_count < launch) @(posedge clk);
    send_sync(RELAY_SLAVE, seq, 1'b1, 1'b0);
    rx_lane[RELAY_SLAVE] = 0;
    wait (rx_served[RELAY_SLAVE] == rx_request[RELAY_SLAVE]);
    end_edge = slave_end_edge[(slave_ends-1)%SLAVE_END_LOG];
    seq++;
    sent++;
    wait_cycles(400);

    // A measured delay from the tick to the interrupt, and its drift per round
    if (irq_rise_edge.size() > irq_count) begin
      int seen;
      int lead;
      seen = int'(longint'(irq_rise_edge[irq_count]) - longint'(boundary));
      lead = int'(longint'(irq_rise_edge[irq_count]) - longint'(end_edge));
      $display("relay_timeout: %s round %0d, B ends %0d cycles after the tick, IRQ_SYNC_TIMEOUT %0d cycles after the tick (%0d after B)",
               probe ? "probe" : "test", round, longint'(end_edge) - longint'(boundary), seen, lead);
      // A delay well below the prediction has wrapped to the next sweep pass, which gives the
      // length of a pass
      if (known && round > delay_round) begin
        int expected;
        expected = delay + int'(drift * real'(round - delay_round));
        if (drift > 0.0 && seen < expected - 40) begin
          if (expected - seen >= 80 && expected - seen <= 300) pass = expected - seen;
        end else begin
          drift = real'(seen - delay) / real'(round - delay_round);
          if (drift > 30.0 || drift < -30.0) drift = 0.0;
        end
      end
      delay = seen;
      delay_round = round;
      known = 1'b1;
      if (probe) probes_seen++;
      if (lead >= -10 && lead <= 40) near_window++;
      if (lead >= 20 && lead <= 37) in_window++;
    end else begin
      $display("relay_timeout: %s round %0d, B ends %0d cycles after the tick, %0d before the expected interrupt, no timeout",
               probe ? "probe" : "test", round, longint'(end_edge) - longint'(boundary),
               predicted - (longint'(end_edge) - longint'(boundary)));
      if (probe) known = 1'b0;
    end
    if (probe) probes++;
    else tests++;
  end
  $display("relay_timeout: %0d of %0d probes saw the timeout, %0d rounds had it 10 cycles before to 40 after the end of B, %0d of them 20 to 37 after",
           probes_seen, probes, near_window, in_window);
  check(2 * probes_seen >= probes, $sformatf("only %0d of %0d probe rounds saw the timeout",
                                             probes_seen, probes));
  check_relays(RELAY_MASTERS_0_8, sent, 1'b1, 1'b0, 1'b0, 8000,
               "one-step Sync at the receipt deadline");
  relay_end();
endtask
