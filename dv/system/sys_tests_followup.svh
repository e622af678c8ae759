// Follow_Ups of relayed Syncs held up in a MAC, included inside the module

// Slave port 0 at 1 Gb/s, master ports 1 to 9
localparam int FUP_SLAVE = 0;
localparam logic [NP-1:0] FUP_MASTERS = NP'(10'h3FE);
localparam int FUP_STALLED = 8;
localparam int FUP_HELD = 9;
localparam logic [31:0] FUP_DOMAIN_NUMBERS = 32'h0322_1B00;
localparam logic [31:0] FUP_TIMEOUTS = 32'h00F5_0303;
localparam logic [31:0] FUP_STALL_INCREMENT = 32'h0008_E390;
localparam real FUP_TIMEOUT_S = 1.0 / 2048.0;
localparam int FUP_ROUNDS = 4;

// A relayed Follow_Up of an idle port leaves within this time of the upstream Follow_Up's SFD
localparam real FUP_PROMPT_NS = 5000.0;
localparam real FUP_RATE_LIMIT = 2.0 ** 41 * 1.0e-4;

function automatic logic [7:0] fup_number(input int d);
  return FUP_DOMAIN_NUMBERS[8*d+:8];
endfunction

// Wire log of the gPTP frames of every port
typedef struct {
  logic [3:0]  msg_type;
  logic [7:0]  domain;
  logic [15:0] seq;
  logic [15:0] flags;
  logic [15:0] length;
  logic [63:0] correction;
  logic [79:0] origin;
  logic [15:0] tlv_type;
  logic [15:0] tlv_length;
  logic [47:0] tlv_org;
  logic [31:0] rate_offset;
  logic [15:0] base_indicator;
  logic [95:0] phase_change;
  logic [31:0] freq_change;
  realtime     sfd;
} fup_frame_t;

fup_frame_t fup_wire[NP][$];

for (genvar p = 0; p < NP; p++) begin : g_fup_wire
  initial begin
    fup_frame_t frame;
    forever begin
      @(mon_frames[p]);
      if ({mon_frame[p][12], mon_frame[p][13]} != GPTP_ETHERTYPE) continue;
      frame.msg_type = mon_frame[p][14][3:0];
      frame.domain = mon_frame[p][18];
      frame.seq = {mon_frame[p][44], mon_frame[p][45]};
      frame.flags = {mon_frame[p][20], mon_frame[p][21]};
      frame.length = {mon_frame[p][16], mon_frame[p][17]};
      for (int b = 0; b < 8; b++) frame.correction[63-8*b-:8] = mon_frame[p][22+b];
      for (int b = 0; b < 10; b++) frame.origin[79-8*b-:8] = mon_frame[p][48+b];
      frame.tlv_type = {mon_frame[p][58], mon_frame[p][59]};
      frame.tlv_length = {mon_frame[p][60], mon_frame[p][61]};
      for (int b = 0; b < 6; b++) frame.tlv_org[47-8*b-:8] = mon_frame[p][62+b];
      for (int b = 0; b < 4; b++) frame.rate_offset[31-8*b-:8] = mon_frame[p][68+b];
      frame.base_indicator = {mon_frame[p][72], mon_frame[p][73]};
      for (int b = 0; b < 12; b++) frame.phase_change[95-8*b-:8] = mon_frame[p][74+b];
      for (int b = 0; b < 4; b++) frame.freq_change[31-8*b-:8] = mon_frame[p][86+b];
      frame.sfd = mon_sfd[p];
      fup_wire[p].push_back(frame);
    end
  end
end

// gPTP-capable Signaling from every peer in the domain numbers of fup_signal_domains
logic [3:0] fup_signal_domains = 4'b0000;
bit fup_signal_quiet[NP];

task automatic fup_signaling(input int p);
  logic [15:0] seq = 16'd0;
  while (fup_signal_domains != 0) begin
    wait (!fup_signal_quiet[p]);
    for (int d = 0; d < ND; d++) begin
      if (!fup_signal_domains[d]) continue;
      build_ptp(p, MSG_SIGNALING, SDO_GPTP, fup_number(d), 60, seq, 16'h0000, 60);
      put64(48, '1);
      put16(56, 16'hFFFF);
      put16(58, 16'h8000);
      put16(60, 16'd12);
      put16(62, 16'h0080);
      stage[64] = 8'hC2;
      put16(65, 16'h0000);
      stage[67] = 8'h04;
      stage[68] = 8'(PEER_LOG_SIGNALING_INTERVAL);
      rx_send(p, 1'b0, -1, 1'b0);
    end
    seq++;
    #(peer_signaling_period());
  end
endtask

for (genvar p = 0; p < NP; p++) begin : g_fup_signal
  initial begin
    forever begin
      wait (fup_signal_domains != 0);
      fup_signaling(p);
    end
  end
end

// Upstream Syncs by key. The key is the sequenceId of the Sync and of its Follow_Up, and the
// Follow_Up's origin nanoseconds are the key added to UPSTREAM_ORIGIN (relay_origin).
int fup_key = 0;
logic [7:0] fup_up_domain[int];
realtime fup_up_sfd[int];
realtime fup_up_fup_sfd[int];
logic [15:0] fup_up_base[int];
logic [95:0] fup_up_phase[int];
logic [31:0] fup_up_freq[int];

// Queue the staged frame on port p and return its SFD. Signaling of the peer may share the line,
// so the SFD is taken when this frame has been served.
task automatic fup_send(input int p, output realtime sfd);
  int mine;
  rx_send(p, 1'b0, -1, 1'b0);
  mine = rx_request[p];
  wait (rx_served[p] >= mine);
  sfd = rx_sfd[p];
endtask

task automatic fup_sync(input int d, output int key);
  realtime sfd;
  fup_key++;
  key = fup_key;
  build_ptp(FUP_SLAVE, MSG_SYNC, SDO_GPTP, fup_number(d), 44, 16'(key), 16'h0208, 60);
  fup_send(FUP_SLAVE, sfd);
  fup_up_domain[key] = fup_number(d);
  fup_up_sfd[key] = sfd;
endtask

// Follow_Up of Sync key with its information TLV fields
task automatic fup_follow_up(input int key, input logic [15:0] base_indicator,
                             input logic [95:0] phase_change, input logic [31:0] freq_change);
  logic [79:0] origin;
  realtime sfd;
  origin = relay_origin(16'(key));
  build_ptp(FUP_SLAVE, MSG_FOLLOW_UP, SDO_GPTP, fup_up_domain[key], 76, 16'(key), 16'h0008, 60);
  put48(48, origin[79:32]);
  put32(54, origin[31:0]);
  put64(22, UPSTREAM_CORRECTION);
  put_fup_tlv(32'd0);
  put16(72, base_indicator);
  for (int b = 0; b < 12; b++) stage[74+b] = phase_change[95-8*b-:8];
  put32(86, freq_change);
  fup_up_base[key] = base_indicator;
  fup_up_phase[key] = phase_change;
  fup_up_freq[key] = freq_change;
  fup_send(FUP_SLAVE, sfd);
  fup_up_fup_sfd[key] = sfd;
endtask

// Upstream Sync whose Follow_Up carried the given TLV fields, or -1
function automatic int fup_values_owner(input logic [15:0] base_indicator,
                                        input logic [95:0] phase_change,
                                        input logic [31:0] freq_change);
  int owner = -1;
  foreach (fup_up_base[key])
    if (fup_up_base[key] == base_indicator && fup_up_phase[key] == phase_change &&
        fup_up_freq[key] == freq_change)
      owner = key;
  return owner;
endfunction

function automatic logic [95:0] fup_random96();
  return {$urandom, $urandom, $urandom};
endfunction

// Expected relays: per port and domain index, the upstream Syncs in wire order and whether each
// must get a Follow_Up
int fup_expect_key[NP][ND][$];
bit fup_expect_fup[NP][ND][$];

task automatic fup_expect(input logic [NP-1:0] ports, input int key, input bit with_fup);
  int d;
  d = -1;
  for (int i = 0; i < ND; i++) if (fup_number(i) == fup_up_domain[key] && d < 0) d = i;
  for (int m = 0; m < NP; m++) begin
    if (!ports[m]) continue;
    fup_expect_key[m][d].push_back(key);
    fup_expect_fup[m][d].push_back(with_fup);
  end
endtask

task automatic fup_mark();
  for (int m = 0; m < NP; m++) begin
    fup_wire[m].delete();
    for (int d = 0; d < ND; d++) begin
      fup_expect_key[m][d].delete();
      fup_expect_fup[m][d].delete();
    end
  end
endtask

function automatic int fup_wire_count(input int m, input logic [3:0] msg_type, input int d);
  int count = 0;
  foreach (fup_wire[m][i])
    if (fup_wire[m][i].msg_type == msg_type && (d < 0 || fup_wire[m][i].domain == fup_number(d)))
      count++;
  return count;
endfunction

// Wire log index of the n-th frame of port m with the given kind and domain index, or -1
function automatic int fup_wire_index(input int m, input logic [3:0] msg_type, input int d,
                                      input int n);
  int index = -1;
  int count = 0;
  foreach (fup_wire[m][i])
    if (fup_wire[m][i].msg_type == msg_type && fup_wire[m][i].domain == fup_number(d)) begin
      if (count == n && index < 0) index = i;
      count++;
    end
  return index;
endfunction

function automatic bit fup_port_settled(input int m);
  int syncs = 0;
  int follow_ups = 0;
  for (int d = 0; d < ND; d++) begin
    syncs += fup_expect_key[m][d].size();
    foreach (fup_expect_fup[m][d][i]) follow_ups += fup_expect_fup[m][d][i];
  end
  return fup_wire_count(m, MSG_SYNC, -1) >= syncs && fup_wire_count(m, MSG_FOLLOW_UP, -1) >= follow_ups;
endfunction

task automatic fup_wait_settled(input logic [NP-1:0] ports, input real timeout_ns);
  realtime start;
  bit settled;
  start = $realtime;
  do begin
    settled = 1'b1;
    for (int m = 0; m < NP; m++) if (ports[m] && !fup_port_settled(m)) settled = 1'b0;
    if (!settled) wait_cycles(100);
  end while (!settled && $realtime - start < timeout_ns);

  // Room for a frame that should not come
  #3000;
endtask

// Port m against its expected relays: each Sync two-step in its place, exactly one Follow_Up for
// each Sync that needs one and none for the others, every Follow_Up with the origin, correction
// and TLV of its own upstream Sync. With prompt, each Follow_Up also leaves soon after the upstream
// one.
task automatic fup_check_port(input int m, input bit prompt, input string what);
  bit used[$];
  for (int i = 0; i < fup_wire[m].size(); i++) used.push_back(1'b0);

  for (int d = 0; d < ND; d++) begin
    int syncs[$];
    foreach (fup_wire[m][i])
      if (fup_wire[m][i].msg_type == MSG_SYNC && fup_wire[m][i].domain == fup_number(d))
        syncs.push_back(i);
    check(syncs.size() == fup_expect_key[m][d].size(), $sformatf(
          "%s: port %0d sent %0d Syncs in domain %0d, expected %0d", what, m, syncs.size(),
          fup_number(d), fup_expect_key[m][d].size()));

    foreach (syncs[s]) begin
      fup_frame_t sync;
      int key;
      int count;
      sync = fup_wire[m][syncs[s]];
      key = (s < fup_expect_key[m][d].size()) ? fup_expect_key[m][d][s] : -1;
      check(sync.flags[9], $sformatf("%s: port %0d Sync %0d of domain %0d left with flags %h",
                                     what, m, sync.seq, sync.domain, sync.flags));
      count = 0;
      for (int f = syncs[s] + 1; f < fup_wire[m].size(); f++) begin
        fup_frame_t frame;
        logic [79:0] origin;
        frame = fup_wire[m][f];
        if (frame.msg_type != MSG_FOLLOW_UP || frame.domain != sync.domain || frame.seq != sync.seq)
          continue;
        used[f] = 1'b1;
        count++;
        if (key < 0 || count > 1) continue;
        origin = relay_origin(16'(key));
        check(frame.origin == origin, $sformatf(
              "%s: port %0d Follow_Up %0d of domain %0d carries origin ns %0d, expected that of upstream Sync %0d",
              what, m, frame.seq, frame.domain, frame.origin[31:0] - UPSTREAM_ORIGIN[31:0], key));
        check(frame.length == 16'd76 && frame.tlv_type == 16'h0003 && frame.tlv_length == 16'd28 &&
              frame.tlv_org == 48'h0080_C200_0001, $sformatf(
              "%s: port %0d Follow_Up %0d length %0d TLV %h/%0d/%h", what, m, frame.seq,
              frame.length, frame.tlv_type, frame.tlv_length, frame.tlv_org));
        check(frame.base_indicator == fup_up_base[key] && frame.phase_change == fup_up_phase[key] &&
              frame.freq_change == fup_up_freq[key], $sformatf(
              "%s: port %0d Follow_Up %0d of upstream Sync %0d carries gmTimeBaseIndicator %h, lastGmPhaseChange %h, scaledLastGmFreqChange %h (those of upstream Sync %0d), expected %h, %h, %h",
              what, m, frame.seq, key, frame.base_indicator, frame.phase_change, frame.freq_change,
              fup_values_owner(frame.base_indicator, frame.phase_change, frame.freq_change),
              fup_up_base[key], fup_up_phase[key], fup_up_freq[key]));
        check(real'($signed(frame.rate_offset)) < FUP_RATE_LIMIT &&
              real'($signed(frame.rate_offset)) > -FUP_RATE_LIMIT, $sformatf(
              "%s: port %0d Follow_Up %0d cumulativeScaledRateOffset %0d", what, m, frame.seq,
              $signed(frame.rate_offset)));
        check_correction(frame.correction, fup_up_sfd[key], sync.sfd, $sformatf(
                         "%s: port %0d Follow_Up %0d of upstream Sync %0d", what, m, frame.seq, key));
        if (prompt)
          check(frame.sfd - fup_up_fup_sfd[key] <= FUP_PROMPT_NS, $sformatf(
                "%s: port %0d Follow_Up %0d of upstream Sync %0d left %.0f ns after the upstream Follow_Up, expected within %.0f",
                what, m, frame.seq, key, frame.sfd - fup_up_fup_sfd[key], FUP_PROMPT_NS));
      end
      if (key >= 0)
        check(count == (fup_expect_fup[m][d][s] ? 1 : 0), $sformatf(
              "%s: port %0d Sync %0d of domain %0d (upstream Sync %0d) got %0d Follow_Ups, expected %0d",
              what, m, sync.seq, sync.domain, key, count, fup_expect_fup[m][d][s] ? 1 : 0));
    end
  end

  foreach (fup_wire[m][f])
    if (fup_wire[m][f].msg_type == MSG_FOLLOW_UP)
      check(used[f], $sformatf("%s: port %0d Follow_Up %0d of domain %0d follows no Sync it names",
                               what, m, fup_wire[m][f].seq, fup_wire[m][f].domain));
endtask

// Port m after its MAC stalled. A pending Sync there may be replaced by the next Sync request of
// its domain, so each Sync on the wire is matched to the upstream Sync that its Follow_Up's origin
// names. Every expected relay must get a Follow_Up, and the relays that never left are returned
// in missing for the port's discard counter.
task automatic fup_check_stalled(input int m, input string what, output int missing);
  bit used[$];
  missing = 0;
  for (int i = 0; i < fup_wire[m].size(); i++) used.push_back(1'b0);

  for (int d = 0; d < ND; d++) begin
    bit relayed[$];
    int last;
    foreach (fup_expect_key[m][d][k]) begin
      relayed.push_back(1'b0);
      check(fup_expect_fup[m][d][k], $sformatf(
            "%s: port %0d: upstream Sync %0d expects no Follow_Up, which the stalled port check cannot match",
            what, m, fup_expect_key[m][d][k]));
    end
    last = -1;

    foreach (fup_wire[m][s]) begin
      fup_frame_t sync;
      int count;
      if (fup_wire[m][s].msg_type != MSG_SYNC || fup_wire[m][s].domain != fup_number(d)) continue;
      sync = fup_wire[m][s];
      check(sync.flags[9], $sformatf("%s: port %0d Sync %0d of domain %0d left with flags %h",
                                     what, m, sync.seq, sync.domain, sync.flags));
      count = 0;
      for (int f = s + 1; f < fup_wire[m].size(); f++) begin
        fup_frame_t frame;
        int key;
        int index;
        frame = fup_wire[m][f];
        if (frame.msg_type != MSG_FOLLOW_UP || frame.domain != sync.domain || frame.seq != sync.seq)
          continue;
        used[f] = 1'b1;
        count++;
        if (count > 1) continue;

        // Upstream Sync named by the origin
        key = int'(frame.origin[31:0] - UPSTREAM_ORIGIN[31:0]);
        index = -1;
        foreach (fup_expect_key[m][d][k]) if (fup_expect_key[m][d][k] == key) index = k;
        if (frame.origin[79:32] != UPSTREAM_ORIGIN[79:32] || index < 0) begin
          check(1'b0, $sformatf(
                "%s: port %0d Follow_Up %0d of domain %0d carries origin %h, which names no upstream Sync of the domain in this round",
                what, m, frame.seq, frame.domain, frame.origin));
          continue;
        end
        check(index > last, $sformatf(
              "%s: port %0d Follow_Up %0d of domain %0d names upstream Sync %0d, not later than that of the Sync before",
              what, m, frame.seq, frame.domain, key));
        if (index > last) last = index;
        relayed[index] = 1'b1;

        check(frame.length == 16'd76 && frame.tlv_type == 16'h0003 && frame.tlv_length == 16'd28 &&
              frame.tlv_org == 48'h0080_C200_0001, $sformatf(
              "%s: port %0d Follow_Up %0d length %0d TLV %h/%0d/%h", what, m, frame.seq,
              frame.length, frame.tlv_type, frame.tlv_length, frame.tlv_org));
        check(frame.base_indicator == fup_up_base[key] && frame.phase_change == fup_up_phase[key] &&
              frame.freq_change == fup_up_freq[key], $sformatf(
              "%s: port %0d Follow_Up %0d of upstream Sync %0d carries gmTimeBaseIndicator %h, lastGmPhaseChange %h, scaledLastGmFreqChange %h (those of upstream Sync %0d), expected %h, %h, %h",
              what, m, frame.seq, key, frame.base_indicator, frame.phase_change, frame.freq_change,
              fup_values_owner(frame.base_indicator, frame.phase_change, frame.freq_change),
              fup_up_base[key], fup_up_phase[key], fup_up_freq[key]));
        check(real'($signed(frame.rate_offset)) < FUP_RATE_LIMIT &&
              real'($signed(frame.rate_offset)) > -FUP_RATE_LIMIT, $sformatf(
              "%s: port %0d Follow_Up %0d cumulativeScaledRateOffset %0d", what, m, frame.seq,
              $signed(frame.rate_offset)));
        check_correction(frame.correction, fup_up_sfd[key], sync.sfd, $sformatf(
                         "%s: port %0d Follow_Up %0d of upstream Sync %0d", what, m, frame.seq, key));
      end
      check(count == 1, $sformatf("%s: port %0d Sync %0d of domain %0d got %0d Follow_Ups, expected 1",
                                  what, m, sync.seq, sync.domain, count));
    end

    // A Sync is replaced only by a later request of its domain, so the last one must leave
    foreach (relayed[k]) begin
      if (relayed[k]) continue;
      missing++;
      check(k + 1 < relayed.size(), $sformatf(
            "%s: port %0d: upstream Sync %0d, the last of domain %0d, was never relayed with a Follow_Up",
            what, m, fup_expect_key[m][d][k], fup_number(d)));
    end
  end

  foreach (fup_wire[m][f])
    if (fup_wire[m][f].msg_type == MSG_FOLLOW_UP)
      check(used[f], $sformatf("%s: port %0d Follow_Up %0d of domain %0d follows no Sync it names",
                               what, m, fup_wire[m][f].seq, fup_wire[m][f].domain));
endtask

// Sync and Follow_Up discard counters of every port
task automatic fup_discards(output int syncs[NP], output int follow_ups[NP]);
  logic [31:0] data;
  wait_counters_idle();
  for (int p = 0; p < NP; p++) begin
    counter_read(24 * p + 16, data);
    syncs[p] = data;
    counter_read(24 * p + 17, data);
    follow_ups[p] = data;
  end
endtask

task automatic fup_check_discards(input int syncs_before[NP], input int fups_before[NP],
                                  input int sync_expected[NP], input string what);
  int syncs[NP];
  int follow_ups[NP];
  fup_discards(syncs, follow_ups);
  for (int p = 0; p < NP; p++) begin
    check(syncs[p] - syncs_before[p] == sync_expected[p], $sformatf(
          "%s: port %0d counted %0d Sync discards, expected %0d", what, p,
          syncs[p] - syncs_before[p], sync_expected[p]));
    check(follow_ups[p] == fups_before[p], $sformatf(
          "%s: port %0d counted %0d Follow_Up discards", what, p, follow_ups[p] - fups_before[p]));
  end
endtask

task automatic fup_check_irq(input string what);
  logic [31:0] data;
  reg_read(A_IRQ_STATUS, data);
  check(!data[IRQ_FUP_REFUSED] && !data[IRQ_NO_RECORD] && !data[IRQ_RX_OVERFLOW] &&
        !data[IRQ_SYNC_TIMEOUT], $sformatf(
        "%s: IRQ_STATUS 0x%04h has a refused Follow_Up, a report without record, a receive overflow or a Sync receipt timeout",
        what, data));
endtask

// Bring-up of the given domains under external port configuration, port 0 slave and ports 1 to 9
// master in each. The slave port keeps its default log sync interval, so no Sync receipt timeout
// falls inside a test. Pdelay_Req then stops as in relay_bring_up, and LocalClock takes the given
// increment, whose rate the residence checks follow.
task automatic fup_bring_up(input logic [3:0] domains, input logic [31:0] increment);
  logic [31:0] roles;
  reg_write(16'h0060, FUP_DOMAIN_NUMBERS);
  reg_write(A_DOMAIN_ENABLE, 32'(domains));
  reg_write(16'h0058, FUP_TIMEOUTS);
  for (int d = 0; d < ND; d++) begin
    if (!domains[d]) continue;
    reg_write(window(FUP_SLAVE, d, 0), 32'(ROLE_SLAVE));
    for (int p = 0; p < NP; p++) if (FUP_MASTERS[p]) reg_write(window(p, d, 0), 32'(ROLE_MASTER));
  end
  reg_write(A_EXT_PORT_CFG, 32'(domains));
  flow_bring_up(RELAY_ALL_PORTS, RELAY_ALL_PORTS, FAST_INCREMENT);
  peer_mode[FUP_SLAVE] = 1;
  for (int p = 0; p < NP; p++) reg_write(16'h0108 + 16'(32 * p), 32'h7F);

  // Signaling starts once peer_scale gives its period
  fup_signal_domains = domains & 4'b1110;
  if (fup_signal_domains != 0) #(2.5 * peer_signaling_period());

  roles = 32'(ROLE_SLAVE) << (2 * FUP_SLAVE);
  for (int p = 0; p < NP; p++) if (FUP_MASTERS[p]) roles |= 32'(ROLE_MASTER) << (2 * p);
  for (int d = 0; d < ND; d++)
    reg_expect(A_ROLE + 16'(4 * d), domains[d] ? roles : 32'h0, $sformatf("ROLE_%0d of the set-up", d));

  if (increment != FAST_INCREMENT) begin
    reg_write(A_LCLK_INCREMENT, increment);
    peer_scale = (real'(increment) / 65536.0) / CLK_PERIOD;
  end
  reg_expect(A_AS_CAPABLE, 32'(RELAY_ALL_PORTS), "AS_CAPABLE with Pdelay_Req stopped");
  reg_write(A_IRQ_STATUS, 32'h3FFF);
endtask

task automatic fup_end();
  foreach (peer_on[p]) peer_on[p] = 1'b0;
  peer_mode[FUP_SLAVE] = 0;
  fup_signal_domains = 4'b0000;
endtask

// Stall trap: port 8's tready falls after the tlast of the first domain-0 Sync it takes once
// armed. Every tlast of the port is logged with its tag, and so is the first frame offered while
// tready is low.
bit fup_trap_armed = 1'b0;
realtime fup_trap_time;
realtime fup_tlast_time[$];
logic [7:0] fup_tlast_tag[$];
bit fup_offered = 1'b0;
logic [7:0] fup_offered_tag;

always @(posedge clk) begin
  if (m_axis_tvalid[FUP_STALLED] && m_axis_tready[FUP_STALLED] && m_axis_tlast[FUP_STALLED]) begin
    fup_tlast_time.push_back($realtime);
    fup_tlast_tag.push_back(m_axis_tuser[FUP_STALLED]);
  end
  if (fup_trap_armed && m_axis_tvalid[FUP_STALLED] && m_axis_tready[FUP_STALLED] &&
      m_axis_tlast[FUP_STALLED] && m_axis_tuser[FUP_STALLED][7:5] == 3'(TXK_SYNC) &&
      m_axis_tuser[FUP_STALLED][4:3] == 2'd0) begin
    sink_hold[FUP_STALLED] = 1'b1;
    fup_trap_armed = 1'b0;
    fup_trap_time = $realtime;
  end
  if (sink_hold[FUP_STALLED] && m_axis_tvalid[FUP_STALLED] && !m_axis_tready[FUP_STALLED] &&
      !fup_offered) begin
    fup_offered = 1'b1;
    fup_offered_tag = m_axis_tuser[FUP_STALLED];
  end
end

// Stream frames of port m from index from on with the given kind and domain index
function automatic int fup_stream_count(input int m, input int from, input logic [3:0] msg_type,
                                        input int d);
  int count = 0;
  for (int i = from; i < sink_frames[m] && i < 512; i++)
    if (log_type[m][i] == msg_type && int'(log_tag[m][i][4:3]) == d) count++;
  return count;
endfunction

function automatic bit fup_domain0_relay(input logic [7:0] tag);
  return (tag[7:5] == 3'(TXK_SYNC) || tag[7:5] == 3'(TXK_FOLLOW_UP)) && tag[4:3] == 2'd0;
endfunction

// Pdelay_Req from the neighbor of port 8
task automatic fup_pdelay_req(input logic [15:0] seq);
  build_ptp(FUP_STALLED, MSG_PDELAY_REQ, SDO_CMLDS, 8'd0, 54, seq, 16'h0000, 60);
  rx_send(FUP_STALLED, 1'b0, -1, 1'b0);
endtask

// Time from a Pdelay_Req's SFD on port 8 to the tlast of its Pdelay_Resp, with the port idle
task automatic fup_resp_latency(input logic [15:0] seq, output real latency);
  int from;
  int found;
  realtime sfd;
  from = fup_tlast_tag.size();
  wait (rx_served[FUP_STALLED] == rx_request[FUP_STALLED]);
  fup_pdelay_req(seq);
  @(rx_sfd[FUP_STALLED]);
  sfd = rx_sfd[FUP_STALLED];
  found = -1;
  for (int waited = 0; found < 0 && waited < 2000; waited++) begin
    wait_cycles(1);
    for (int i = from; i < fup_tlast_tag.size(); i++)
      if (fup_tlast_tag[i][7:5] == 3'(TXK_PDELAY_RESP) && found < 0) found = i;
  end
  check(found >= 0, $sformatf("port %0d: no Pdelay_Resp for a Pdelay_Req", FUP_STALLED));
  latency = (found >= 0) ? fup_tlast_time[found] - sfd : 0.0;
  #3000;
endtask

// Port 8's frames after the release. The relays of A and of the first Syncs of domains 1 and 2
// are old once the second Syncs pair, so their jobs count two Follow_Ups owed and the second Sync
// of each domain waits until the first one's Follow_Up is requested. A's Follow_Up, first in the
// port's order, leaves ahead of B. When tready falls after B's tlast, the Follow_Up of domain 1
// and the second Sync of domain 1 (or a Pdelay_Resp) hold the slots. B's Follow_Up and that of
// domain 2 then wait as flags, C's Sync has room for its Follow_Up but no slot, and the second
// Sync of domain 2 is replaced by the one of the stall. The Pdelay_Req is timed so that
// its response would leave fill ns after B's tlast on an idle port, which puts the response in a
// slot in some rounds. The time from the release of the MAC to B's tlast was measured with this
// testbench's MAC and XGMII source.
localparam real FUP_RELEASE_TO_B_TLAST = 265.0;
localparam real FUP_FILL_AFTER_B = 0.0;
localparam real FUP_REQ_START_NS = 13.0;

// One round of a stall of port 8's MAC with B's Follow_Up owed, in which the other ports and
// domains must go on. The Pdelay_Resp is placed fill ns after B's tlast, and the round tells
// whether the case was reached.
task automatic fup_stall_round(input int round, input real resp_latency, input real fill,
                               input real stall_ns, output bit reached);
  int syncs_before[NP];
  int fups_before[NP];
  int sync_expected[NP];
  int first[3];
  int second[3];
  int sync_c;
  int later[3];
  int frames_at_stall;
  int seen;
  int tlasts_at_release;
  int stream_from;
  int held[$];
  int owed;
  real lead;
  realtime stall_end;
  realtime waited;
  realtime release_time;
  realtime request_sfd;
  logic [15:0] base_indicator;
  logic [95:0] phase_change;
  logic [31:0] freq_change;
  string what;
  what = $sformatf("fup_stall round %0d", round);
  base_indicator = 16'(16'h0102 + round);
  phase_change = 96'h0000_0011_2233_4455_6677_8899 + 96'(round);
  freq_change = 32'(32'h0000_0ABC + round);
  reg_write(A_IRQ_STATUS, 32'h3FFF);
  fup_discards(syncs_before, fups_before);
  fup_mark();
  stream_from = sink_frames[FUP_STALLED];
  mac_hold[FUP_STALLED] = 1'b1;

  // Domains 0, 1, 2, then 2, 1, 0, each Sync paired 1 us later
  for (int d = 0; d < 3; d++) begin
    fup_sync(d, first[d]);
    #1000;
    fup_follow_up(first[d], base_indicator, phase_change, freq_change);
    #1000;
  end
  for (int d = 2; d >= 0; d--) begin
    fup_sync(d, second[d]);
    #1000;
    fup_follow_up(second[d], base_indicator, phase_change, freq_change);
    #1000;
  end
  for (int d = 0; d < 3; d++) begin
    fup_expect(FUP_MASTERS, first[d], 1'b1);
    fup_expect(FUP_MASTERS, second[d], 1'b1);
  end
  fup_wait_settled(FUP_MASTERS & ~(NP'(1) << FUP_STALLED), 20000.0);
  check(fup_wire[FUP_STALLED].size() == 0, $sformatf(
        "%s: port %0d: %0d gPTP frames left while its MAC held them", what, FUP_STALLED,
        fup_wire[FUP_STALLED].size()));
  seen = 0;
  for (int d = 0; d < 3; d++)
    seen += fup_stream_count(FUP_STALLED, stream_from, MSG_SYNC, d);
  check(seen == 3, $sformatf("%s: port %0d: its MAC took %0d Syncs while holding, expected 3",
                             what, FUP_STALLED, seen));

  // The MAC sends, and tready falls after the tlast of Sync B
  fup_signal_quiet[FUP_STALLED] = 1'b1;
  wait (rx_served[FUP_STALLED] == rx_request[FUP_STALLED]);
  lead = FUP_RELEASE_TO_B_TLAST + fill - resp_latency;
  tlasts_at_release = fup_tlast_tag.size();
  fup_offered = 1'b0;
  fup_trap_armed = 1'b1;
  if (lead >= FUP_REQ_START_NS) begin
    mac_hold[FUP_STALLED] = 1'b0;
    release_time = $realtime;
    #(lead - FUP_REQ_START_NS);
    fup_pdelay_req(16'(16'h7100 + round));
    @(rx_sfd[FUP_STALLED]);
    request_sfd = rx_sfd[FUP_STALLED];
  end else begin
    fup_pdelay_req(16'(16'h7100 + round));
    @(rx_sfd[FUP_STALLED]);
    request_sfd = rx_sfd[FUP_STALLED];
    if (request_sfd - lead > $realtime) #(request_sfd - lead - $realtime);
    mac_hold[FUP_STALLED] = 1'b0;
    release_time = $realtime;
  end
  waited = $realtime;
  while (fup_trap_armed && $realtime - waited < 20000.0) wait_cycles(10);
  check(!fup_trap_armed, $sformatf("%s: port %0d: no domain-0 Sync taken after its MAC resumed",
                                   what, FUP_STALLED));
  fup_trap_armed = 1'b0;
  wait_cycles(4);
  frames_at_stall = sink_frames[FUP_STALLED];
  owed = fup_stream_count(FUP_STALLED, stream_from, MSG_SYNC, 0) -
      fup_stream_count(FUP_STALLED, stream_from, MSG_FOLLOW_UP, 0);
  fup_signal_quiet[FUP_STALLED] = 1'b0;

  // B on the line, then Sync C about 4 us later and its Follow_Up 2 to 4 us after it
  waited = $realtime;
  while (fup_wire_count(FUP_STALLED, MSG_SYNC, 0) < 2 && $realtime - waited < 10000.0) wait_cycles(10);
  check(fup_wire_count(FUP_STALLED, MSG_SYNC, 0) == 2, $sformatf(
        "%s: port %0d: Sync B did not leave the line after the stall began", what, FUP_STALLED));
  #4000;
  fup_sync(0, sync_c);
  #($urandom_range(4000, 2000));
  fup_follow_up(sync_c, base_indicator, phase_change, freq_change);
  fup_expect(FUP_MASTERS, sync_c, 1'b1);

  // Syncs of domains 1 and 2 during the stall
  #5000;
  for (int d = 1; d < 3; d++) begin
    fup_sync(d, later[d]);
    #1000;
    fup_follow_up(later[d], base_indicator, phase_change, freq_change);
    fup_expect(FUP_MASTERS, later[d], 1'b1);
    #1000;
  end

  // tready low for the whole stall
  stall_end = fup_trap_time + stall_ns;
  check($realtime < stall_end, $sformatf("%s: the stall ended before the Syncs of the round were sent",
                                         what));
  if ($realtime < stall_end) #(stall_end - $realtime);
  check(sink_frames[FUP_STALLED] == frames_at_stall, $sformatf(
        "%s: port %0d: %0d frames taken while tready was held low", what, FUP_STALLED,
        sink_frames[FUP_STALLED] - frames_at_stall));
  sink_hold[FUP_STALLED] = 1'b0;
  fup_wait_settled(FUP_MASTERS, 40000.0);

  // The case: B's Follow_Up was owed when tready fell, a frame waited on the stream, and C paired
  // after B had left the line and before the stall ended. Neither of the first two frames after
  // the stall may be a Sync or Follow_Up of domain 0. B's Follow_Up comes first in the port's
  // order, so it would have taken any slot that freed after its request, and C's Sync had room.
  for (int i = tlasts_at_release; i < fup_tlast_tag.size(); i++)
    if (fup_tlast_time[i] > fup_trap_time + 10.0 && held.size() < 2) held.push_back(i);
  reached = owed > 0 && fup_offered && held.size() == 2 &&
      fup_tlast_tag[held[0]] == fup_offered_tag &&
      !fup_domain0_relay(fup_tlast_tag[held[0]]) && !fup_domain0_relay(fup_tlast_tag[held[1]]) &&
      fup_wire_count(FUP_STALLED, MSG_SYNC, 0) >= 2 &&
      fup_wire[FUP_STALLED][fup_wire_index(FUP_STALLED, MSG_SYNC, 0, 1)].sfd < fup_up_sfd[sync_c] &&
      fup_up_fup_sfd[sync_c] < stall_end;
  $display("fup_stall: round %0d, stall %.0f ns, Pdelay_Req SFD %.0f ns after the release, B's tlast %.0f ns after it, %0d domain-0 Follow_Up owed, slots held tags %h and %h, C paired %.0f ns into the stall, case %s",
           round, stall_ns, request_sfd - release_time, fup_trap_time - release_time, owed,
           held.size() > 0 ? fup_tlast_tag[held[0]] : 8'hXX,
           held.size() > 1 ? fup_tlast_tag[held[1]] : 8'hXX, fup_up_fup_sfd[sync_c] - fup_trap_time,
           reached ? "reached" : "not reached");

  // Port 8's relays that never left must each be counted as replaced
  foreach (sync_expected[p]) sync_expected[p] = 0;
  for (int m = 0; m < NP; m++) begin
    if (!FUP_MASTERS[m]) continue;
    if (m == FUP_STALLED) fup_check_stalled(m, what, sync_expected[m]);
    else fup_check_port(m, 1'b1, what);
  end
  fup_check_discards(syncs_before, fups_before, sync_expected, what);
  fup_check_irq(what);
  #5000;
endtask

// Sweep rounds with a stall shorter than the Follow_Up timeout place the Pdelay_Resp from before
// B's tlast to after the slots have filled, and a last round stalls for 1.5 Follow_Up timeouts at
// the middle of the points that reached the case
localparam real FUP_SHORT_STALL_NS = 30000.0;

task automatic test_fup_stall();
  real fills[] = '{-60.0, -30.0, 0.0, 30.0, 60.0};
  real resp_latency;
  real sample;
  real fill_sum;
  int fill_count;
  bit reached;

  fup_bring_up(4'b0111, FUP_STALL_INCREMENT);
  fup_signal_quiet[FUP_STALLED] = 1'b1;
  resp_latency = 0.0;
  for (int i = 0; i < 3; i++) begin
    fup_resp_latency(16'(16'h7000 + i), sample);
    resp_latency += sample / 3.0;
  end
  fup_signal_quiet[FUP_STALLED] = 1'b0;
  $display("fup_stall: Pdelay_Resp latency %.0f ns", resp_latency);

  fill_sum = 0.0;
  fill_count = 0;
  foreach (fills[i]) begin
    fup_stall_round(i, resp_latency, fills[i], FUP_SHORT_STALL_NS, reached);
    if (reached) begin
      fill_sum += fills[i];
      fill_count++;
    end
  end
  check(fill_count > 0, "fup_stall: no sweep round reached the case");
  fup_stall_round(fills.size(), resp_latency, fill_count > 0 ? fill_sum / fill_count : FUP_FILL_AFTER_B,
                  1.5e9 * FUP_TIMEOUT_S / peer_scale, reached);
  check(reached, "fup_stall: the round with the long stall did not reach the case");
  fup_end();
endtask

// A relay whose report on port 9 returns after the next two Syncs. With replace, the Sync after
// the paired one gets no Follow_Up and the third replaces it upstream.
task automatic test_relay_late(input bit replace);
  string name;
  logic [15:0] base_indicator;
  logic [95:0] phase_change;
  logic [31:0] freq_change;
  name = replace ? "relay_late_replace" : "relay_late";
  fup_bring_up(4'b0001, FAST_INCREMENT);
  base_indicator = 16'h0304;
  phase_change = 96'h0000_0000_0000_0001_2345_6789;
  freq_change = 32'hFFFF_FE00;

  for (int round = 0; round < FUP_ROUNDS; round++) begin
    int syncs_before[NP];
    int fups_before[NP];
    int sync_expected[NP];
    int sync_a;
    int sync_b;
    int sync_c;
    string what;
    what = $sformatf("%s round %0d", name, round);
    fup_discards(syncs_before, fups_before);
    fup_mark();
    mac_hold[FUP_HELD] = 1'b1;

    fup_sync(0, sync_a);
    #($urandom_range(4000, 500));
    fup_follow_up(sync_a, base_indicator, phase_change, freq_change);
    #2000;
    fup_sync(0, sync_b);
    if (!replace) begin
      #($urandom_range(4000, 500));
      fup_follow_up(sync_b, base_indicator, phase_change, freq_change);
    end
    #2000;
    fup_sync(0, sync_c);
    #($urandom_range(4000, 500));
    fup_follow_up(sync_c, base_indicator, phase_change, freq_change);
    #($urandom_range(2500, 500));
    check(mac_out[FUP_HELD] != mac_in[FUP_HELD], $sformatf("%s: port %0d: no frame held in the MAC",
                                                           what, FUP_HELD));
    mac_hold[FUP_HELD] = 1'b0;

    // Ports 1 to 8 send A, B and C. Port 9 sends A and C, because C's request replaced B's flag,
    // which waited for A's record.
    fup_expect(FUP_MASTERS, sync_a, 1'b1);
    fup_expect(FUP_MASTERS & ~(NP'(1) << FUP_HELD), sync_b, !replace);
    fup_expect(FUP_MASTERS, sync_c, 1'b1);
    fup_wait_settled(FUP_MASTERS, 30000.0);
    for (int m = 0; m < NP; m++) if (FUP_MASTERS[m]) fup_check_port(m, m != FUP_HELD, what);
    foreach (sync_expected[p]) sync_expected[p] = 0;
    sync_expected[FUP_HELD] = 1;
    sync_expected[FUP_SLAVE] = replace ? 1 : 0;
    fup_check_discards(syncs_before, fups_before, sync_expected, what);
    #5000;
  end
  fup_check_irq(name);
  fup_end();
endtask

// A previous-relay Follow_Up built on port 9 after the next Sync has paired with other TLV values
task automatic test_relay_tlv();
  fup_bring_up(4'b0001, FAST_INCREMENT);
  for (int round = 0; round < FUP_ROUNDS; round++) begin
    int syncs_before[NP];
    int fups_before[NP];
    int sync_expected[NP];
    int sync_a;
    int sync_b;
    logic [15:0] base_a;
    logic [95:0] phase_a;
    logic [31:0] freq_a;
    string what;
    what = $sformatf("relay_tlv round %0d", round);
    fup_discards(syncs_before, fups_before);
    fup_mark();
    mac_hold[FUP_HELD] = 1'b1;

    // B's three fields each differ from A's
    base_a = 16'($urandom);
    phase_a = fup_random96();
    freq_a = $urandom;
    fup_sync(0, sync_a);
    #($urandom_range(4000, 500));
    fup_follow_up(sync_a, base_a, phase_a, freq_a);
    #2000;
    fup_sync(0, sync_b);
    #($urandom_range(4000, 500));
    fup_follow_up(sync_b, base_a ^ 16'($urandom_range(16'hFFFF, 1)),
                  phase_a ^ {fup_random96() | 96'h1}, freq_a ^ 32'($urandom_range(32'h7FFF_FFFF, 1)));
    #($urandom_range(2200, 200));
    check(mac_out[FUP_HELD] != mac_in[FUP_HELD], $sformatf("%s: port %0d: no frame held in the MAC",
                                                           what, FUP_HELD));
    mac_hold[FUP_HELD] = 1'b0;

    fup_expect(FUP_MASTERS, sync_a, 1'b1);
    fup_expect(FUP_MASTERS, sync_b, 1'b1);
    fup_wait_settled(FUP_MASTERS, 30000.0);
    for (int m = 0; m < NP; m++) if (FUP_MASTERS[m]) fup_check_port(m, m != FUP_HELD, what);
    foreach (sync_expected[p]) sync_expected[p] = 0;
    fup_check_discards(syncs_before, fups_before, sync_expected, what);
    #5000;
  end
  fup_check_irq("relay_tlv");
  fup_end();
endtask
