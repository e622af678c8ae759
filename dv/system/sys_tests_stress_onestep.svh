// One-step Syncs across grandmaster and role changes, a randomized stress of tb_system

localparam logic [63:0] OS_STRESS_GM_A = 64'h0000_0A0A_5151_0000;
localparam logic [63:0] OS_STRESS_GM_B = 64'h0000_0B0B_5252_0000;
localparam int OS_STRESS_ROUNDS = 40;
localparam logic [7:0] OS_STRESS_A_WORSE = 8'd250;

// A role change counts as done before a Sync ends when the Announce that causes it ended at
// least this long before. The roles settle within 200 cycles of the accepted Announce, and the
// rest covers the receive crossing and parse.
localparam real ROLE_WINDOW_NS = 1000.0;
// A Sync is requested within the relay latency of 1.5 us from its SFD, so an Announce that ends
// later than this after the Sync finds the port in the request
localparam real RELAY_WINDOW_NS = 1500.0;

typedef enum int {
  PERTURB_B,
  PERTURB_A_WORSE,
  PERTURB_A_BETTER
} perturb_e;

typedef struct {
  logic [15:0] seq;
  logic [15:0] flags;
  logic [15:0] length;
  logic [63:0] corr;
  logic [79:0] origin;
  int marked;
  realtime sfd;
} os_stress_sync_t;

typedef struct {
  logic [15:0] seq;
  logic [79:0] origin;
} os_stress_fup_t;

os_stress_sync_t os_stress_syncs[NP][$];
os_stress_fup_t os_stress_fups[NP][$];

// Syncs at the transmit pins and Follow_Ups taken from the stream
for (genvar p = 0; p < NP; p++) begin : g_os_stress_log
  initial begin
    forever begin
      os_stress_sync_t s;
      @(mon_frames[p]);
      if ({mon_frame[p][12], mon_frame[p][13]} != GPTP_ETHERTYPE) continue;
      if (mon_frame[p][14][3:0] != MSG_SYNC) continue;
      s.seq = {mon_frame[p][44], mon_frame[p][45]};
      s.flags = {mon_frame[p][20], mon_frame[p][21]};
      s.length = {mon_frame[p][16], mon_frame[p][17]};
      for (int b = 0; b < 8; b++) s.corr[63-8*b-:8] = mon_frame[p][22+b];
      for (int b = 0; b < 10; b++) s.origin[79-8*b-:8] = mon_frame[p][48+b];
      s.marked = mon_marked[p];
      s.sfd = mon_sfd[p];
      os_stress_syncs[p].push_back(s);
    end
  end

  initial begin
    int seen;
    seen = 0;
    forever begin
      os_stress_fup_t f;
      @(posedge clk);
      if (sink_frames[p] == seen) continue;
      seen = sink_frames[p];
      if (sink_frame[p][14][3:0] != MSG_FOLLOW_UP) continue;
      f.seq = {sink_frame[p][44], sink_frame[p][45]};
      for (int b = 0; b < 10; b++) f.origin[79-8*b-:8] = sink_frame[p][48+b];
      os_stress_fups[p].push_back(f);
    end
  end
end

// One-step Sync of A whose origin nanoseconds carry its sequenceId, so that every relay names
// the upstream Sync it came from
function automatic logic [79:0] os_stress_origin(input logic [15:0] seq);
  return {UPSTREAM_ORIGIN[79:32], UPSTREAM_ORIGIN[31:0] + 32'(seq)};
endfunction

task automatic os_stress_send_sync(input int p, input logic [15:0] seq, input bit wait_done);
  logic [79:0] origin;
  origin = os_stress_origin(seq);
  build_ptp(p, MSG_SYNC, SDO_GPTP, 8'd0, 76, seq, 16'h0008, 60);
  put48(48, origin[79:32]);
  put32(54, origin[31:0]);
  put64(22, UPSTREAM_CORRECTION);
  put_fup_tlv(32'd0);
  rx_send(p, 1'b0, -1, wait_done);
endtask

// Offset of a perturbing Announce from the Sync, in ns: either sign, 10 ns to 3 us
function automatic real os_stress_offset();
  real magnitude;
  magnitude = 10.0 ** (1.0 + 2.5 * real'($urandom_range(1000, 0)) / 1000.0);
  return ($urandom_range(1, 0) == 1) ? magnitude : -magnitude;
endfunction

// MAC trouble for one round: a maximum-size frame in some MACs, and on others a stream held
// or slowed, or the MAC queue held, for a random time
task automatic os_stress_mac_load(input int port_a, input int port_full, output string what);
  what = "";
  for (int p = 0; p < NP; p++) begin
    int pick;
    if (p == port_a || p == port_full) continue;
    pick = $urandom_range(7, 0);
    if (pick == 0) begin
      build_other(p, 1514);
      tx_send(p, -1, 1'b0);
      what = {what, $sformatf(" frame@%0d", p)};
    end else if (pick == 1 || pick == 2) begin
      int hold_ns;
      int kind;
      hold_ns = $urandom_range(8000, 300);
      kind = $urandom_range(2, 0);
      what = {what, $sformatf(" %s@%0d:%0dns", (kind == 0) ? "tready-low" :
                              (kind == 1) ? "tready-30%" : "mac-hold", p, hold_ns)};
      fork
        automatic int port = p;
        automatic int duration = hold_ns;
        automatic int how = kind;
        begin
          if (how == 0) sink_hold[port] = 1'b1;
          else if (how == 1) sink_ready_pct[port] = 30;
          else mac_hold[port] = 1'b1;
          #(duration);
          sink_hold[port] = 1'b0;
          sink_ready_pct[port] = 100;
          mac_hold[port] = 1'b0;
        end
      join_none
    end
  end
endtask

// Both frame-buffer slots of port p taken by Pdelay frames stuck on a stream held low: the
// Pdelay_Resp_Follow_Up of a first request, and the Pdelay_Resp of a second
task automatic os_stress_fill_slots(input int p, input int round);
  int frames;
  int waited;
  frames = sink_frames[p];
  send_pdelay_req(p, 16'(2 * round), 60, 1'b1);
  waited = 0;
  while (!(sink_frames[p] > frames && sink_frame[p][14][3:0] == MSG_PDELAY_RESP) && waited < 4000)
  begin
    @(posedge clk);
    waited++;
  end
  sink_hold[p] = 1'b1;
  check(waited < 4000, $sformatf("port %0d sent no Pdelay_Resp to fill its slots", p));
  send_pdelay_req(p, 16'(2 * round + 1), 60, 1'b1);
  wait_cycles(1000);
endtask

task automatic os_stress_roles_expect(input int slave, input string when);
  logic [31:0] expected;
  expected = 0;
  for (int p = 0; p < NP; p++) expected[2*p+:2] = (p == slave) ? ROLE_SLAVE : ROLE_MASTER;
  reg_expect(A_ROLE, expected, $sformatf("ROLE_0 %s", when));
endtask

task automatic test_onestep_roles();
  logic [NP-1:0] ports;
  int port_a;
  logic [7:0] priority_a;
  real bias;
  string offsets;
  int role_changes;
  int one_step_seen;
  int two_step_seen;
  int fallback_seen;
  int follow_ups_seen;
  int withdrawn_seen;
  int rounds_relayed;
  int rounds_early;
  int full_rounds;
  int reasons_read;
  int pairs_checked;
  real worst_pair;
  real count_ns;
  ports = '1;
  port_a = $urandom_range(NP - 1, 0);
  priority_a = 8'd200;
  bias = 0.0;
  offsets = "";
  role_changes = 0;
  one_step_seen = 0;
  two_step_seen = 0;
  fallback_seen = 0;
  follow_ups_seen = 0;
  withdrawn_seen = 0;
  rounds_relayed = 0;
  rounds_early = 0;
  full_rounds = 0;
  reasons_read = 0;
  pairs_checked = 0;
  worst_pair = 0.0;
  count_ns = real'(ONESTEP_INCREMENT) / 65536.0;

  // Domain 0 under the BMCA, one-step on every port
  reg_write(A_EXT_PORT_CFG, 32'h0);
  reg_write(16'h0064, 32'h3FF);
  for (int p = 0; p < NP; p++) shim_edits[p] = 1'b1;
  flow_bring_up(ports, ports, ONESTEP_INCREMENT);
  quiet_pdelay(ports);
  $display("onestep roles: grandmaster A behind port %0d", port_a);

  for (int round = 0; round < OS_STRESS_ROUNDS; round++) begin
    perturb_e kind;
    int port_b;
    int perturb_port;
    logic [7:0] perturb_priority;
    logic [63:0] perturb_gm;
    int sync_mark[NP];
    int fup_mark[NP];
    logic [31:0] discards_before[NP];
    logic [31:0] discards_after[NP];
    logic [31:0] other_before[NP][8];
    logic [31:0] other_after[NP][8];
    int discard_events;
    logic [31:0] roles_before;
    logic [31:0] roles_after;
    real target;
    real actual;
    realtime sync_end;
    realtime announce_end;
    realtime rx_time[2];
    int syncs;
    string load;
    string tag;
    int relayed;
    bit leaving[NP];
    int sent[NP][2];
    int reference_port[2];
    logic [63:0] reference_corr[2];
    realtime reference_sfd[2];
    bit full;

    // Grandmaster A, better than every earlier one, behind port_a
    priority_a = priority_a - 8'd3;
    build_announce(port_a, 8'd0, priority_a, 16'd0, OS_STRESS_GM_A, 0, 0);
    rx_send(port_a, 1'b0, -1, 1'b1);
    wait_cycles(300);
    os_stress_roles_expect(port_a, $sformatf("behind grandmaster A, round %0d", round));
    reg_read(A_ROLE, roles_before);

    // The perturbation of this round
    kind = perturb_e'($urandom_range(2, 0));
    port_b = port_a;
    while (port_b == port_a) port_b = $urandom_range(NP - 1, 0);
    case (kind)
      PERTURB_B: begin
        perturb_port = port_b;
        perturb_priority = priority_a - 8'd1;
        perturb_gm = OS_STRESS_GM_B + 64'(round);
      end
      PERTURB_A_WORSE: begin
        perturb_port = port_a;
        perturb_priority = OS_STRESS_A_WORSE;
        perturb_gm = OS_STRESS_GM_A;
      end
      default: begin
        perturb_port = port_a;
        perturb_priority = priority_a - 8'd1;
        perturb_gm = OS_STRESS_GM_A;
      end
    endcase
    target = os_stress_offset();

    for (int p = 0; p < NP; p++) begin
      sync_mark[p] = os_stress_syncs[p].size();
      fup_mark[p] = os_stress_fups[p].size();
      for (int slot = 0; slot < 8; slot++) counter_read(24 * p + 16 + slot, other_before[p][slot]);
      discards_before[p] = other_before[p][0];
    end
    full = kind == PERTURB_B && $urandom_range(1, 0) == 1;
    if (full) os_stress_fill_slots(port_b, round);
    os_stress_mac_load(port_a, full ? port_b : -1, load);
    if (full) begin
      load = {load, $sformatf(" slots-full@%0d", port_b)};
      full_rounds++;
    end

    // Sync of A and the perturbing Announce, timed by the ends of their last bytes. On the
    // same line the two frames follow each other, so the offset cannot be shorter than the
    // later frame.
    if (perturb_port != port_a) begin
      real lead;
      lead = line_time(perturb_port, 82) - line_time(port_a, 94) - (target - bias);
      if (lead > 0.0) begin
        build_announce(perturb_port, 8'd0, perturb_priority, 16'd0, perturb_gm, 0, 0);
        rx_send(perturb_port, 1'b0, -1, 1'b0);
        #(lead);
        os_stress_send_sync(port_a, 16'(2 * round), 1'b0);
      end else begin
        os_stress_send_sync(port_a, 16'(2 * round), 1'b0);
        #(-lead);
        build_announce(perturb_port, 8'd0, perturb_priority, 16'd0, perturb_gm, 0, 0);
        rx_send(perturb_port, 1'b0, -1, 1'b0);
      end
      wait (rx_served[port_a] == rx_request[port_a] &&
            rx_served[perturb_port] == rx_request[perturb_port]);
      sync_end = rx_end[port_a];
      announce_end = rx_end[perturb_port];
      rx_time[0] = rx_sfd[port_a];
      actual = announce_end - sync_end;
      bias = actual - (target - bias);
    end else if (target < 0.0) begin
      build_announce(port_a, 8'd0, perturb_priority, 16'd0, perturb_gm, 0, 0);
      rx_send(port_a, 1'b0, -1, 1'b1);
      announce_end = rx_end[port_a];
      if (-target > line_time(port_a, 94)) #(-target - line_time(port_a, 94));
      os_stress_send_sync(port_a, 16'(2 * round), 1'b1);
      sync_end = rx_end[port_a];
      rx_time[0] = rx_sfd[port_a];
      actual = announce_end - sync_end;
    end else begin
      os_stress_send_sync(port_a, 16'(2 * round), 1'b1);
      sync_end = rx_end[port_a];
      rx_time[0] = rx_sfd[port_a];
      if (target > line_time(port_a, 82)) #(target - line_time(port_a, 82));
      build_announce(port_a, 8'd0, perturb_priority, 16'd0, perturb_gm, 0, 0);
      rx_send(port_a, 1'b0, -1, 1'b1);
      announce_end = rx_end[port_a];
      actual = announce_end - sync_end;
    end
    if (full) begin
      #2000;
      sink_hold[port_b] = 1'b0;
    end

    // A second Sync of A once the roles have settled, relayed only if port_a is still slave
    syncs = 1;
    if ($urandom_range(1, 0) == 1) begin
      realtime settled;
      settled = ((announce_end > sync_end) ? announce_end : sync_end) + ROLE_WINDOW_NS +
          real'($urandom_range(4000, 0));
      if (settled - line_time(port_a, 94) > $realtime) #(settled - line_time(port_a, 94) - $realtime);
      os_stress_send_sync(port_a, 16'(2 * round + 1), 1'b1);
      rx_time[1] = rx_sfd[port_a];
      syncs = 2;
    end
    if (kind == PERTURB_A_BETTER) priority_a = perturb_priority;
    tag = $sformatf("round %0d (%s on port %0d ending %.0f ns after the Sync of A, %0d Syncs)",
                    round, kind.name(), perturb_port, actual, syncs);
    offsets = {offsets, $sformatf(" %.0f", actual)};

    // Everything sent: MACs drained, stalls over, Follow_Ups given time
    wait_cycles(300);
    reg_read(A_ROLE, roles_after);
    if (roles_after != roles_before) role_changes++;
    begin
      bit busy;
      int waited;
      waited = 0;
      do begin
        wait_cycles(100);
        waited += 100;
        busy = 1'b0;
        for (int p = 0; p < NP; p++)
          if (sink_hold[p] || mac_hold[p] || sink_ready_pct[p] != 100 || mac_out[p] != mac_in[p] ||
              tx_served[p] != tx_request[p])
            busy = 1'b1;
      end while (busy && waited < 40000);
      check(!busy, $sformatf("%s: MACs still busy after %0d cycles", tag, waited));
    end
    wait_cycles(3000);
    wait_counters_idle();
    discard_events = 0;
    for (int p = 0; p < NP; p++) begin
      for (int slot = 0; slot < 8; slot++) begin
        counter_read(24 * p + 16 + slot, other_after[p][slot]);
        discard_events += int'(other_after[p][slot] - other_before[p][slot]);
      end
      discards_after[p] = other_after[p][0];
    end

    // Each Sync on the wire names its upstream Sync by its origin, or by its Follow_Up's
    foreach (reference_port[u]) reference_port[u] = -1;
    for (int p = 0; p < NP; p++) begin
      sent[p][0] = 0;
      sent[p][1] = 0;
      leaving[p] = p != port_a && roles_after[2*p+:2] != ROLE_MASTER;
      for (int i = sync_mark[p]; i < os_stress_syncs[p].size(); i++) begin
        os_stress_sync_t s;
        int count;
        logic [79:0] origin;
        int upstream;
        s = os_stress_syncs[p][i];
        count = 0;
        origin = s.origin;
        for (int f = fup_mark[p]; f < os_stress_fups[p].size(); f++)
          if (os_stress_fups[p][f].seq == s.seq) begin
            count++;
            origin = os_stress_fups[p][f].origin;
          end
        upstream = -1;
        for (int u = 0; u < syncs; u++) if (origin == os_stress_origin(16'(2 * round + u))) upstream = u;
        check(upstream >= 0, $sformatf(
              "%s: port %0d Sync %0d (flags %h) names origin %h, which no Sync of this round had",
              tag, p, s.seq, s.flags, origin));
        if (upstream >= 0) sent[p][upstream]++;
        if (s.flags[9]) begin
          two_step_seen++;
          if (s.length == 16'd76) fallback_seen++;
          check(count == 1, $sformatf("%s: port %0d Sync %0d left two-step with %0d Follow_Ups",
                                      tag, p, s.seq, count));
        end else begin
          one_step_seen++;
          check(count == 0, $sformatf("%s: port %0d Sync %0d left one-step and got %0d Follow_Ups",
                                      tag, p, s.seq, count));
          check(s.marked == 0 && s.length == 16'd76, $sformatf(
                "%s: port %0d one-step Sync %0d marked %0d, messageLength %0d", tag, p, s.seq,
                s.marked, s.length));
          if (upstream >= 0)
            check_correction(s.corr, rx_time[upstream], s.sfd, $sformatf(
                             "%s: one-step Sync %0d of port %0d", tag, s.seq, p));

          // Two GMII ports relaying one Sync differ by their egress times, each sampled within
          // one count, so by two counts at most beyond the pins
          if (upstream >= 0 && p < NG && reference_port[upstream] < 0) begin
            reference_port[upstream] = p;
            reference_corr[upstream] = s.corr;
            reference_sfd[upstream] = s.sfd;
          end else if (upstream >= 0 && p < NG) begin
            real expected;
            real seen;
            real bound;
            expected = (s.sfd - reference_sfd[upstream]) * peer_scale;
            seen = real'($signed(s.corr - reference_corr[upstream])) / 65536.0;
            bound = 2.0 * count_ns + 1.0 + 1.0e-4 * abs_real(expected);
            check(abs_real(seen - expected) <= bound, $sformatf(
                  "%s: one-step Syncs of ports %0d and %0d differ by %.1f ns of correction and %.1f ns at the pins, beyond %.1f",
                  tag, p, reference_port[upstream], seen, expected, bound));
            if (abs_real(seen - expected) > worst_pair) worst_pair = abs_real(seen - expected);
            pairs_checked++;
          end
        end
      end

      // Every Follow_Up belongs to a Sync of its port that left two-step
      for (int f = fup_mark[p]; f < os_stress_fups[p].size(); f++) begin
        bit found;
        found = 1'b0;
        for (int i = sync_mark[p]; i < os_stress_syncs[p].size(); i++)
          if (os_stress_syncs[p][i].seq == os_stress_fups[p][f].seq && os_stress_syncs[p][i].flags[9])
            found = 1'b1;
        check(found, $sformatf("%s: port %0d sent Follow_Up %0d with no two-step Sync of that sequenceId",
                               tag, p, os_stress_fups[p][f].seq));
        follow_ups_seen++;
      end
    end

    // The first Sync was relayed when some port other than A's sent it or counted it withdrawn
    relayed = 0;
    for (int p = 0; p < NP; p++)
      if (p != port_a) relayed += sent[p][0] + int'(discards_after[p] - discards_before[p]);
    if (relayed > 0) rounds_relayed++;

    // Where a Sync may leave, and what a port that left the master role counts
    for (int p = 0; p < NP; p++) begin
      int withdrawn;
      withdrawn = int'(discards_after[p] - discards_before[p]);
      check(sent[p][0] <= 1 && sent[p][1] <= 1, $sformatf(
            "%s: port %0d sent the first Sync %0d times and the second %0d times", tag, p,
            sent[p][0], sent[p][1]));
      if (p == port_a) begin
        check(sent[p][0] + sent[p][1] == 0, $sformatf(
              "%s: port %0d, the slave port, sent %0d Syncs", tag, p, sent[p][0] + sent[p][1]));
        continue;
      end
      if (kind == PERTURB_A_BETTER) begin
        if (syncs == 2)
          check(sent[p][1] == 1 && sent[p][0] + withdrawn == 1, $sformatf(
                "%s: master port %0d sent the first Sync %0d times, the second %0d times, and counted %0d Sync discards",
                tag, p, sent[p][0], sent[p][1], withdrawn));
        else
          check(sent[p][0] == 1 && withdrawn == 0, $sformatf(
                "%s: master port %0d sent %0d Syncs and counted %0d Sync discards, expected one Sync",
                tag, p, sent[p][0], withdrawn));
        continue;
      end
      check(sent[p][1] == 0, $sformatf(
            "%s: port %0d sent the second Sync, received after port %0d had left the slave role",
            tag, p, port_a));
      if (actual < -ROLE_WINDOW_NS)
        check(sent[p][0] == 0, $sformatf(
              "%s: port %0d sent the first Sync, though port %0d had left the slave role %.0f ns before it ended",
              tag, p, port_a, -actual));
      else if (leaving[p] && full && p == port_b)
        check(sent[p][0] == 0 && withdrawn <= 1 &&
              (actual < RELAY_WINDOW_NS || relayed == 0 || withdrawn == 1), $sformatf(
              "%s: port %0d, which left the master role while its slots were full, sent %0d Syncs and counted %0d Sync discards",
              tag, p, sent[p][0], withdrawn));
      else if (leaving[p])
        check(sent[p][0] + withdrawn <= 1 &&
              (actual < RELAY_WINDOW_NS || relayed == 0 || sent[p][0] + withdrawn == 1), $sformatf(
              "%s: port %0d, which left the master role, sent %0d Syncs and counted %0d Sync discards",
              tag, p, sent[p][0], withdrawn));
      else
        check(relayed == 0 ? sent[p][0] + withdrawn == 0 : sent[p][0] + withdrawn == 1, $sformatf(
              "%s: master port %0d sent %0d Syncs and counted %0d Sync discards, expected %s", tag,
              p, sent[p][0], withdrawn, relayed == 0 ? "neither" : "one of them"));
      if (leaving[p] && withdrawn != 0) withdrawn_seen++;
    end

    // A Sync withdrawn from the port that left the master role is counted RSN_REPLACED. The
    // register holds the last discard only, so it is read when no other discard was counted.
    for (int p = 0; p < NP; p++)
      if (leaving[p] && discards_after[p] != discards_before[p] && discard_events == 1) begin
        reasons_read++;
        reg_expect(A_LAST_DISCARD, 32'((p << 12) | (int'(MSG_SYNC) << 8) | int'(RSN_REPLACED)),
                   $sformatf("LAST_DISCARD after %s", tag));
      end
    if (kind != PERTURB_A_BETTER && actual < -ROLE_WINDOW_NS) rounds_early++;
    $display("onestep roles %s: roles %05h to %05h, load%s, %0d relays or discards", tag,
             roles_before[19:0], roles_after[19:0], (load == "") ? " none" : load, relayed);
  end

  $display("onestep roles: %0d rounds, %0d role changes, %0d relayed, %0d with the change before the Sync, %0d with the slots of B's port full",
           OS_STRESS_ROUNDS, role_changes, rounds_relayed, rounds_early, full_rounds);
  $display("onestep roles: Syncs seen %0d one-step, %0d two-step (%0d fallbacks), %0d Follow_Ups, %0d withdrawn from the old master port, %0d of them with LAST_DISCARD read",
           one_step_seen, two_step_seen, fallback_seen, follow_ups_seen, withdrawn_seen,
           reasons_read);
  $display("onestep roles: %0d pairs of GMII one-step Syncs compared, worst %.1f ns off the pins",
           pairs_checked, worst_pair);
  $display("onestep roles: perturbing Announce ended at%s ns after the Sync of A", offsets);
  check(one_step_seen > 0, "no one-step Sync left any port");
  foreach (peer_on[p]) peer_on[p] = 1'b0;
endtask
