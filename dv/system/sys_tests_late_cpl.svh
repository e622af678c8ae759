// Relayed Follow_Ups behind a MAC completion that port 9 gives late, included inside the module

localparam real LATE_RELAY_NS = 1500.0;
localparam real LATE_SERIES_FUP_NS = 5000.0;
localparam real LATE_DOMAINS_FUP_NS = 10000.0;
localparam int LATE_ROUNDS = 4;

realtime late_start;
logic [31:0] late_last_discard;

// Start of a round: interrupts cleared, discards and the wire log marked
task automatic late_mark(output int syncs_before[NP], output int fups_before[NP]);
  reg_write(A_IRQ_STATUS, 32'h3FFF);
  fup_discards(syncs_before, fups_before);
  reg_read(A_LAST_DISCARD, late_last_discard);
  fup_mark();
  late_start = $realtime;
endtask

task automatic late_wait_until(input realtime at);
  if (at > $realtime) #(at - $realtime);
endtask

function automatic bit late_holding(input int d);
  return g_mac[FUP_HELD].u_sink.held[TXK_FOLLOW_UP][d];
endfunction

// Upstream Sync of a relayed Follow_Up, named by its origin, or -1
function automatic int late_owner(input fup_frame_t frame);
  int key;
  key = int'(frame.origin[31:0] - UPSTREAM_ORIGIN[31:0]);
  if (frame.origin[79:32] != UPSTREAM_ORIGIN[79:32] || !fup_up_fup_sfd.exists(key)) return -1;
  return key;
endfunction

// Upstream Sync of domain d, paired at a random time, with Follow_Up information TLV fields of
// its own
task automatic late_relay(input int d, input int earliest_ns, input int latest_ns, output int key);
  fup_sync(d, key);
  late_wait_until(fup_up_sfd[key] + real'($urandom_range(latest_ns, earliest_ns)));
  fup_follow_up(key, 16'($urandom), fup_random96(), $urandom);
endtask

// Syncs A to D of domain d, each paired 0.5 to 4 us after its SFD and the next one 4 to 5 us after
// that. Port 9 holds back the completion of A's Follow_Up.
task automatic late_series(input int d, input string what, output int keys[4]);
  int sync_a;
  g_mac[FUP_HELD].u_sink.hold_next(TXK_FOLLOW_UP, d);
  late_relay(d, 500, 4000, keys[0]);
  for (int i = 1; i < 4; i++) begin
    late_wait_until(fup_up_fup_sfd[keys[i-1]] + real'($urandom_range(5000, 4000)));
    if (i == 1) begin
      check(late_holding(d), $sformatf(
            "%s: port %0d: no Follow_Up of domain %0d held in its MAC before Sync B", what,
            FUP_HELD, fup_number(d)));

      // The held frame must be A's Follow_Up
      sync_a = -1;
      foreach (fup_wire[FUP_HELD][f])
        if (fup_wire[FUP_HELD][f].msg_type == MSG_SYNC &&
            fup_wire[FUP_HELD][f].domain == fup_number(d))
          sync_a = f;
      check(sync_a >= 0 && fup_wire[FUP_HELD][sync_a].seq ==
            g_mac[FUP_HELD].u_sink.held_sequence[TXK_FOLLOW_UP][d], $sformatf(
            "%s: port %0d: the held Follow_Up %0d of domain %0d is not that of Sync A", what,
            FUP_HELD, g_mac[FUP_HELD].u_sink.held_sequence[TXK_FOLLOW_UP][d], fup_number(d)));
    end
    late_relay(d, 500, 4000, keys[i]);
  end
  for (int i = 0; i < 4; i++) fup_expect(FUP_MASTERS, keys[i], 1'b1);
endtask

// Wait until port 9 has sent the Follow_Up of each given upstream Sync and every other master port
// has settled
task automatic late_wait_done(input int last_keys[$], input real timeout_ns);
  realtime start;
  bit done;
  start = $realtime;
  do begin
    done = 1'b1;
    for (int m = 0; m < NP; m++)
      if (FUP_MASTERS[m] && m != FUP_HELD && !fup_port_settled(m)) done = 1'b0;
    foreach (last_keys[k]) begin
      bit sent = 1'b0;
      foreach (fup_wire[FUP_HELD][f])
        if (fup_wire[FUP_HELD][f].msg_type == MSG_FOLLOW_UP && late_owner(fup_wire[FUP_HELD][f]) ==
            last_keys[k])
          sent = 1'b1;
      if (!sent) done = 1'b0;
    end
    if (!done) wait_cycles(100);
  end while (!done && $realtime - start < timeout_ns);

  // Room for a frame that should not come
  #3000;
endtask

// Port m: each Sync within the relay latency of its upstream SFD and each Follow_Up within
// fup_limit of the upstream Follow_Up. Syncs are matched to the expected relays in order, as
// fup_check_port does.
task automatic late_check_prompt(input int m, input real fup_limit, input string what);
  for (int d = 0; d < ND; d++) begin
    int s = 0;
    foreach (fup_wire[m][f]) begin
      fup_frame_t frame;
      int key;
      frame = fup_wire[m][f];
      if (frame.domain != fup_number(d)) continue;
      if (frame.msg_type == MSG_SYNC && s < fup_expect_key[m][d].size()) begin
        key = fup_expect_key[m][d][s];
        s++;
        check(frame.sfd - fup_up_sfd[key] <= LATE_RELAY_NS, $sformatf(
              "%s: port %0d Sync %0d of domain %0d (upstream Sync %0d) left %.0f ns after the upstream SFD, expected within %.0f",
              what, m, frame.seq, frame.domain, key, frame.sfd - fup_up_sfd[key], LATE_RELAY_NS));
      end else if (frame.msg_type == MSG_FOLLOW_UP) begin
        key = late_owner(frame);
        if (key < 0) continue;
        check(frame.sfd - fup_up_fup_sfd[key] <= fup_limit, $sformatf(
              "%s: port %0d Follow_Up %0d of domain %0d (upstream Sync %0d) left %.0f ns after the upstream Follow_Up, expected within %.0f",
              what, m, frame.seq, frame.domain, key, frame.sfd - fup_up_fup_sfd[key], fup_limit));
      end
    end
  end
endtask

// Port 9's gPTP frames of the round, for the log
task automatic late_show(input string what);
  foreach (fup_wire[FUP_HELD][f]) begin
    fup_frame_t frame;
    frame = fup_wire[FUP_HELD][f];
    if (frame.msg_type == MSG_SYNC)
      $display("%s: port %0d at %.3f us: Sync %0d of domain %0d", what, FUP_HELD,
               (frame.sfd - late_start) / 1000.0, frame.seq, frame.domain);
    else if (frame.msg_type == MSG_FOLLOW_UP)
      $display("%s: port %0d at %.3f us: Follow_Up %0d of domain %0d, of upstream Sync %0d", what,
               FUP_HELD, (frame.sfd - late_start) / 1000.0, frame.seq, frame.domain,
               late_owner(frame));
  end
endtask

// A refused Follow_Up by its own name, then the interrupts that no round may raise
task automatic late_check_refusal(input string what);
  logic [31:0] data;
  reg_read(A_LAST_DISCARD, data);
  check(data == late_last_discard || data[11:8] != MSG_FOLLOW_UP || data[4:0] != RSN_NO_RECORD,
        $sformatf("%s: port %0d refused a Follow_Up (LAST_DISCARD 0x%04h, RSN_NO_RECORD)", what,
                  data[15:12], data[15:0]));
  reg_read(A_IRQ_STATUS, data);
  check(!data[IRQ_FUP_REFUSED], $sformatf("%s: IRQ_FUP_REFUSED is set (IRQ_STATUS 0x%04h)", what,
                                          data[15:0]));
  fup_check_irq(what);
endtask

// Every master port after a round: ports 1 to 8 in full and on time, port 9 with each Sync it
// sent followed by its own Follow_Up in order, the Syncs it never sent counted as replaced, and
// no Follow_Up refused anywhere
task automatic late_check_round(input int syncs_before[NP], input int fups_before[NP],
                                input real fup_limit, input string what);
  int sync_expected[NP];
  late_show(what);
  foreach (sync_expected[p]) sync_expected[p] = 0;
  for (int m = 0; m < NP; m++) begin
    if (!FUP_MASTERS[m]) continue;
    if (m == FUP_HELD) begin
      fup_check_stalled(m, what, sync_expected[m]);
    end else begin
      fup_check_port(m, 1'b0, what);
      late_check_prompt(m, fup_limit, what);
    end
  end
  fup_check_discards(syncs_before, fups_before, sync_expected, what);
  late_check_refusal(what);
endtask

// Domain 0 with A's Follow_Up completion held on port 9 until 3 to 6 us after D has paired
task automatic test_late_cpl_fup();
  fup_bring_up(4'b0001, FAST_INCREMENT);
  g_mac[FUP_HELD].u_sink.spread = 1'b1;
  for (int round = 0; round < LATE_ROUNDS; round++) begin
    int syncs_before[NP];
    int fups_before[NP];
    int keys[4];
    int last_keys[$];
    string what;
    what = $sformatf("late_cpl_fup round %0d", round);
    late_mark(syncs_before, fups_before);

    late_series(0, what, keys);
    late_wait_until(fup_up_fup_sfd[keys[3]] + real'($urandom_range(6000, 3000)));
    check(late_holding(0), $sformatf("%s: port %0d: A's Follow_Up completion was not held until D paired",
                                     what, FUP_HELD));
    $display("%s: completion of Follow_Up %0d released on port %0d at %.3f us", what,
             g_mac[FUP_HELD].u_sink.held_sequence[TXK_FOLLOW_UP][0], FUP_HELD,
             ($realtime - late_start) / 1000.0);
    g_mac[FUP_HELD].u_sink.release_held(TXK_FOLLOW_UP, 0);

    last_keys.push_back(keys[3]);
    late_wait_done(last_keys, 40000.0);
    late_check_round(syncs_before, fups_before, LATE_SERIES_FUP_NS, what);
    #5000;
  end
  g_mac[FUP_HELD].u_sink.spread = 1'b0;
  fup_end();
endtask

// Domains 0, 1 and 2 each with one Follow_Up completion held on port 9, then Sync E of domain 0,
// which must leave the other ports at once
task automatic test_late_cpl_domains();
  int syncs_before[NP];
  int fups_before[NP];
  int keys[3][4];
  int sync_e;
  int last_keys[$];
  string what;
  what = "late_cpl_domains";
  fup_bring_up(4'b0111, FAST_INCREMENT);
  g_mac[FUP_HELD].u_sink.spread = 1'b1;
  late_mark(syncs_before, fups_before);

  for (int d = 0; d < 3; d++) begin
    if (d > 0) late_wait_until(fup_up_fup_sfd[keys[d-1][3]] + real'($urandom_range(5000, 4000)));
    late_series(d, what, keys[d]);
  end
  late_wait_until(fup_up_fup_sfd[keys[2][3]] + real'($urandom_range(5000, 4000)));
  late_relay(0, 2000, 4000, sync_e);
  fup_expect(FUP_MASTERS, sync_e, 1'b1);

  late_wait_until(fup_up_fup_sfd[sync_e] + 30000.0);
  for (int d = 0; d < 3; d++) begin
    check(late_holding(d), $sformatf("%s: port %0d: the Follow_Up completion of domain %0d was not held",
                                     what, FUP_HELD, fup_number(d)));
    $display("%s: completion of Follow_Up %0d of domain %0d released on port %0d at %.3f us", what,
             g_mac[FUP_HELD].u_sink.held_sequence[TXK_FOLLOW_UP][d], fup_number(d), FUP_HELD,
             ($realtime - late_start) / 1000.0);
    g_mac[FUP_HELD].u_sink.release_held(TXK_FOLLOW_UP, d);
  end

  last_keys = '{sync_e, keys[1][3], keys[2][3]};
  late_wait_done(last_keys, 60000.0);
  late_check_round(syncs_before, fups_before, LATE_DOMAINS_FUP_NS, what);
  g_mac[FUP_HELD].u_sink.spread = 1'b0;
  fup_end();
endtask

// Randomized: 1 to 3 domains relayed at once while port 9 holds back the completions of some of
// its Syncs and Follow_Ups for 5 to 60 us. Some upstream Follow_Ups never come.
localparam int LATE_RANDOM_ROUNDS = 2;
localparam int LATE_RANDOM_SYNCS = 8;

bit late_random_busy;
int late_random_holds;
int late_random_lost[ND];

// Upstream Syncs of domain d. A lost Follow_Up is never the last of the round, so the next Sync
// abandons its relay well before the Follow_Up timeout.
task automatic late_random_upstream(input int d);
  int key;
  bit lost;
  realtime last;
  for (int i = 0; i < LATE_RANDOM_SYNCS; i++) begin
    if (i > 0) late_wait_until(last + real'($urandom_range(8000, 2000)));
    lost = i < LATE_RANDOM_SYNCS - 1 && $urandom_range(7, 0) == 0;
    if (lost) begin
      fup_sync(d, key);
      last = fup_up_sfd[key] + real'($urandom_range(4000, 500));
      late_random_lost[d]++;
    end else begin
      late_relay(d, 500, 4000, key);
      last = fup_up_fup_sfd[key];
    end
    fup_expect(FUP_MASTERS, key, !lost);
  end
endtask

// Holds of port 9's completions in domain d, a Sync's or a Follow_Up's, one at a time
task automatic late_random_hold(input int d);
  int kind;
  realtime armed;
  while (late_random_busy) begin
    #($urandom_range(15000, 2000));
    if (!late_random_busy) break;
    kind = ($urandom_range(1, 0) == 1) ? int'(TXK_FOLLOW_UP) : int'(TXK_SYNC);
    g_mac[FUP_HELD].u_sink.hold_next(kind, d);
    armed = $realtime;
    while (!g_mac[FUP_HELD].u_sink.held[kind][d] && late_random_busy && $realtime - armed < 15000.0)
      wait_cycles(20);
    if (!g_mac[FUP_HELD].u_sink.held[kind][d]) begin
      g_mac[FUP_HELD].u_sink.release_held(kind, d);
      continue;
    end
    #($urandom_range(60000, 5000));
    g_mac[FUP_HELD].u_sink.release_held(kind, d);
    late_random_holds++;
  end
endtask

// Port m, whose Syncs may wait or be replaced and whose relays may be abandoned upstream. Each
// Sync it sent gets at most one Follow_Up, which follows it with the values of its own upstream
// Sync, in order. A Sync without one must have an abandoned relay in its place, and the last
// relay of each domain must leave with its Follow_Up. The Syncs that never left are returned in
// missing.
task automatic late_check_held_port(input int m, input string what, output int missing);
  bit used[$];
  missing = 0;
  for (int i = 0; i < fup_wire[m].size(); i++) used.push_back(1'b0);

  for (int d = 0; d < ND; d++) begin
    bit relayed[$];
    int last;
    int bare;
    int sent;
    foreach (fup_expect_key[m][d][k]) relayed.push_back(1'b0);
    last = -1;
    bare = 0;
    sent = 0;

    foreach (fup_wire[m][s]) begin
      fup_frame_t sync;
      int count;
      int index;
      int lost;
      if (fup_wire[m][s].msg_type != MSG_SYNC || fup_wire[m][s].domain != fup_number(d)) continue;
      sync = fup_wire[m][s];
      sent++;
      check(sync.flags[9], $sformatf("%s: port %0d Sync %0d of domain %0d left with flags %h", what,
                                     m, sync.seq, sync.domain, sync.flags));
      count = 0;
      index = -1;
      for (int f = s + 1; f < fup_wire[m].size(); f++) begin
        fup_frame_t frame;
        int key;
        frame = fup_wire[m][f];
        if (frame.msg_type != MSG_FOLLOW_UP || frame.domain != sync.domain || frame.seq != sync.seq)
          continue;
        used[f] = 1'b1;
        count++;
        if (count > 1) continue;

        key = late_owner(frame);
        foreach (fup_expect_key[m][d][k]) if (fup_expect_key[m][d][k] == key) index = k;
        if (index < 0) begin
          check(1'b0, $sformatf(
                "%s: port %0d Follow_Up %0d of domain %0d carries origin %h, which names no upstream Sync of the domain in this round",
                what, m, frame.seq, frame.domain, frame.origin));
          continue;
        end
        check(fup_expect_fup[m][d][index], $sformatf(
              "%s: port %0d Follow_Up %0d of domain %0d names upstream Sync %0d, whose Follow_Up never came",
              what, m, frame.seq, frame.domain, key));
        check(index > last, $sformatf(
              "%s: port %0d Follow_Up %0d of domain %0d names upstream Sync %0d, not later than that of the Sync before",
              what, m, frame.seq, frame.domain, key));
        check(sync.sfd > fup_up_sfd[key], $sformatf(
              "%s: port %0d Sync %0d of domain %0d left before upstream Sync %0d, which its Follow_Up names",
              what, m, sync.seq, sync.domain, key));
        check(frame.length == 16'd76 && frame.tlv_type == 16'h0003 && frame.tlv_length == 16'd28 &&
              frame.tlv_org == 48'h0080_C200_0001, $sformatf(
              "%s: port %0d Follow_Up %0d length %0d TLV %h/%0d/%h", what, m, frame.seq,
              frame.length, frame.tlv_type, frame.tlv_length, frame.tlv_org));
        check(frame.base_indicator == fup_up_base[key] && frame.phase_change == fup_up_phase[key] &&
              frame.freq_change == fup_up_freq[key], $sformatf(
              "%s: port %0d Follow_Up %0d of upstream Sync %0d carries the TLV fields of upstream Sync %0d",
              what, m, frame.seq, key,
              fup_values_owner(frame.base_indicator, frame.phase_change, frame.freq_change)));
        check(real'($signed(frame.rate_offset)) < FUP_RATE_LIMIT &&
              real'($signed(frame.rate_offset)) > -FUP_RATE_LIMIT, $sformatf(
              "%s: port %0d Follow_Up %0d cumulativeScaledRateOffset %0d", what, m, frame.seq,
              $signed(frame.rate_offset)));
        check_correction(frame.correction, fup_up_sfd[key], sync.sfd, $sformatf(
                         "%s: port %0d Follow_Up %0d of upstream Sync %0d", what, m, frame.seq, key));
      end
      check(count <= 1, $sformatf("%s: port %0d Sync %0d of domain %0d got %0d Follow_Ups", what, m,
                                  sync.seq, sync.domain, count));
      if (count == 0) begin
        bare++;
        continue;
      end
      if (index < 0 || index <= last) continue;

      // The Syncs without a Follow_Up since the one before
      lost = 0;
      for (int k = last + 1; k < index; k++) lost += !fup_expect_fup[m][d][k];
      check(bare <= lost, $sformatf(
            "%s: port %0d sent %0d Syncs of domain %0d without a Follow_Up before Sync %0d, with %0d relays abandoned upstream in that place",
            what, m, bare, fup_number(d), sync.seq, lost));
      relayed[index] = 1'b1;
      last = index;
      bare = 0;
    end
    if (bare > 0) begin
      int lost = 0;
      for (int k = last + 1; k < fup_expect_key[m][d].size(); k++) lost += !fup_expect_fup[m][d][k];
      check(bare <= lost, $sformatf(
            "%s: port %0d sent %0d Syncs of domain %0d without a Follow_Up after its last Follow_Up, with %0d relays abandoned upstream",
            what, m, bare, fup_number(d), lost));
    end
    if (relayed.size() > 0)
      check(relayed[relayed.size()-1], $sformatf(
            "%s: port %0d: upstream Sync %0d, the last of domain %0d, was never relayed with a Follow_Up",
            what, m, fup_expect_key[m][d][relayed.size()-1], fup_number(d)));
    check(sent <= fup_expect_key[m][d].size(), $sformatf(
          "%s: port %0d sent %0d Syncs of domain %0d for %0d upstream Syncs", what, m, sent,
          fup_number(d), fup_expect_key[m][d].size()));
    if (sent < fup_expect_key[m][d].size()) missing += fup_expect_key[m][d].size() - sent;
  end

  foreach (fup_wire[m][f])
    if (fup_wire[m][f].msg_type == MSG_FOLLOW_UP)
      check(used[f], $sformatf("%s: port %0d Follow_Up %0d of domain %0d follows no Sync it names",
                               what, m, fup_wire[m][f].seq, fup_wire[m][f].domain));
endtask

task automatic test_late_cpl_random();
  int domains;
  domains = $urandom_range(3, 1);
  fup_bring_up(4'((1 << domains) - 1), FAST_INCREMENT);
  g_mac[FUP_HELD].u_sink.spread = 1'b1;
  late_random_holds = 0;
  for (int round = 0; round < LATE_RANDOM_ROUNDS; round++) begin
    int syncs_before[NP];
    int fups_before[NP];
    int sync_expected[NP];
    int last_keys[$];
    int errors_before;
    string what;
    what = $sformatf("late_cpl_random round %0d", round);
    errors_before = errors;
    late_mark(syncs_before, fups_before);
    foreach (late_random_lost[d]) late_random_lost[d] = 0;

    late_random_busy = 1'b1;
    fork
      begin
        fork
          late_random_upstream(0);
          if (domains > 1) late_random_upstream(1);
          if (domains > 2) late_random_upstream(2);
        join
        late_random_busy = 1'b0;
      end
      late_random_hold(0);
      if (domains > 1) late_random_hold(1);
      if (domains > 2) late_random_hold(2);
    join

    for (int d = 0; d < domains; d++)
      last_keys.push_back(fup_expect_key[FUP_HELD][d][fup_expect_key[FUP_HELD][d].size()-1]);
    late_wait_done(last_keys, 60000.0);

    foreach (sync_expected[p]) sync_expected[p] = 0;
    for (int m = 0; m < NP; m++) begin
      if (!FUP_MASTERS[m]) continue;
      if (m == FUP_HELD) begin
        late_check_held_port(m, what, sync_expected[m]);
      end else begin
        fup_check_port(m, 1'b0, what);
        late_check_prompt(m, LATE_DOMAINS_FUP_NS, what);
      end
    end
    for (int d = 0; d < domains; d++) sync_expected[FUP_SLAVE] += late_random_lost[d];
    fup_check_discards(syncs_before, fups_before, sync_expected, what);
    late_check_refusal(what);
    $display("%s: %0d domains, %0d relays abandoned upstream, %0d Syncs replaced on port %0d, %0d completions held so far",
             what, domains, sync_expected[FUP_SLAVE], sync_expected[FUP_HELD], FUP_HELD,
             late_random_holds);
    if (errors != errors_before) late_show(what);
    #5000;
  end
  check(late_random_holds > 0, "late_cpl_random: no completion was held");
  g_mac[FUP_HELD].u_sink.spread = 1'b0;
  fup_end();
endtask
