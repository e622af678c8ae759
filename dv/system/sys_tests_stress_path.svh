// Announce path trace under random slave-port changes, included inside tb_system

localparam int PATH_STRESS_ROUNDS = 48;
localparam int PATH_STRESS_GMS = PATH_STRESS_ROUNDS + 1;
localparam logic [63:0] PATH_STRESS_GM = 64'h0000_0F0F_0F0F_0000;
localparam real PATH_STRESS_OFFSET_SPAN = 300.0;
localparam real PATH_STRESS_NEVER = 1.0e18;

// The specification gives no time from a slave change to the wire, because a frame picked
// before it waits behind whatever its MAC holds. We bound the stream side instead: receive
// crossing and parse (0.07 us), the role change within 200 cycles, the build within 64 cycles
// of the offer, then up to 300 ns of streaming behind the other slot and the shared path reads.
localparam real PATH_STRESS_OLD_STREAM_NS = 70.0 + 200.0 * CLK_PERIOD + 64.0 * CLK_PERIOD + 300.0;

// After the refresh the next deadline comes within one interval. Its event comes at most one
// tick plus one timer pass (1.6 us) later, and each of the ten requests is built within 64
// cycles. The receive and the decision of the refreshing Announce take 0.6 us at most.
localparam real PATH_STRESS_RESUME_FIXED_NS = 1600.0 + 10.0 * 64.0 * CLK_PERIOD + 600.0;

// Upstream Announce of each grandmaster
int path_stress_entries[PATH_STRESS_GMS];
logic [15:0] path_stress_steps[PATH_STRESS_GMS];
logic [7:0] path_stress_class[PATH_STRESS_GMS];
logic [7:0] path_stress_priority2[PATH_STRESS_GMS];
logic [7:0] path_stress_time_source[PATH_STRESS_GMS];
logic [5:0] path_stress_flags[PATH_STRESS_GMS];
logic [15:0] path_stress_utc[PATH_STRESS_GMS];

// Grandmaster g takes over from g - 1 with its first Announce, and its second refreshes the path
realtime path_stress_first_end[PATH_STRESS_GMS];
realtime path_stress_refresh_end[PATH_STRESS_GMS];
int path_stress_port[PATH_STRESS_GMS];
real path_stress_offset[PATH_STRESS_GMS];
int path_stress_current = -1;
bit path_stress_on = 1'b0;

// Results
realtime path_stress_resume[NP][PATH_STRESS_GMS];
realtime path_stress_tick_seen[NP];
realtime path_stress_stream_time[NP][int];
real path_stress_old_late[$];
real path_stress_old_late_max = -1.0;
string path_stress_old_late_case = "none";
real path_stress_stream_late_max = 0.0;
int path_stress_stream_late_count = 0;
real path_stress_resume_max = 0.0;
int path_stress_wire_checked = 0;

function automatic logic [7:0] path_stress_priority1(input int g);
  return 8'(200 - g);
endfunction

function automatic logic [63:0] path_stress_entry(input int g, input int e);
  return 64'h7700_0000_0000_0000 | (64'(g) << 16) | 64'(e);
endfunction

// Grandmaster index, -1 for this system and -2 for an unknown one
function automatic int path_stress_gm_of(input logic [63:0] gm);
  if (gm >= PATH_STRESS_GM && gm < PATH_STRESS_GM + 64'(PATH_STRESS_GMS)) return int'(gm - PATH_STRESS_GM);
  if (gm == OWN_CLOCK_ID) return -1;
  return -2;
endfunction

// Announce on the wire: one upstream vector, its path and our clockIdentity
task automatic path_stress_wire_announce(input int p, inout int last_seq);
  logic [63:0] gm;
  logic [15:0] seq;
  logic [15:0] message_length;
  logic [15:0] steps;
  logic [15:0] flags;
  logic [15:0] utc;
  logic [15:0] tlv_type;
  logic [15:0] tlv_length;
  realtime sfd;
  int g;
  int entries;
  bit ok;
  string what;
  for (int b = 0; b < 8; b++) gm[63-8*b-:8] = mon_frame[p][67+b];
  seq = {mon_frame[p][44], mon_frame[p][45]};
  message_length = {mon_frame[p][16], mon_frame[p][17]};
  flags = {mon_frame[p][20], mon_frame[p][21]};
  utc = {mon_frame[p][58], mon_frame[p][59]};
  steps = {mon_frame[p][75], mon_frame[p][76]};
  tlv_type = {mon_frame[p][78], mon_frame[p][79]};
  tlv_length = {mon_frame[p][80], mon_frame[p][81]};
  sfd = mon_sfd[p];

  // sequenceIds run on by one, also across a wait
  if (last_seq >= 0)
    check(seq == 16'(last_seq + 1), $sformatf(
          "port %0d: Announce sequenceId %0d after %0d", p, seq, last_seq));
  last_seq = seq;

  g = path_stress_gm_of(gm);
  if (g < -1 || g > path_stress_current) begin
    check(1'b0, $sformatf("port %0d: Announce of grandmaster %h at %.0f ns, newest is %0d", p,
                          gm, sfd, path_stress_current));
    return;
  end
  path_stress_wire_checked++;

  // Vector and body of grandmaster g, or our own path alone
  entries = (g < 0) ? 1 : path_stress_entries[g] + 1;
  if (g < 0)
    check(steps == 16'd0 && flags == 16'h0008 && utc == 16'd0, $sformatf(
          "port %0d: Announce %0d as grandmaster with stepsRemoved %0d flags %h utc %0d", p, seq,
          steps, flags, utc));
  else begin
    ok = mon_frame[p][61] == path_stress_priority1(g) && mon_frame[p][62] == path_stress_class[g] &&
         mon_frame[p][63] == 8'hFE && {mon_frame[p][64], mon_frame[p][65]} == 16'h4000 &&
         mon_frame[p][66] == path_stress_priority2[g] && steps == path_stress_steps[g] + 16'd1 &&
         mon_frame[p][77] == path_stress_time_source[g] && flags == 16'(path_stress_flags[g]) &&
         utc == path_stress_utc[g];
    check(ok, $sformatf(
          "port %0d: Announce %0d of grandmaster %0d: priority1 %0d class %0d priority2 %0d stepsRemoved %0d timeSource %h flags %h utc %0d, expected %0d %0d %0d %0d %h %h %0d",
          p, seq, g, mon_frame[p][61], mon_frame[p][62], mon_frame[p][66], steps, mon_frame[p][77],
          flags, utc, path_stress_priority1(g), path_stress_class[g], path_stress_priority2[g], path_stress_steps[g] + 1,
          path_stress_time_source[g], path_stress_flags[g], path_stress_utc[g]));
  end

  // Path of grandmaster g, then our clockIdentity
  ok = message_length == 16'(68 + 8 * entries) && tlv_type == 16'h0008 &&
       tlv_length == 16'(8 * entries);
  for (int e = 0; ok && e < entries; e++) begin
    logic [63:0] entry;
    for (int b = 0; b < 8; b++) entry[63-8*b-:8] = mon_frame[p][82+8*e+b];
    ok = entry == ((e == entries - 1) ? OWN_CLOCK_ID : path_stress_entry(g, e));
  end
  check(ok, $sformatf(
        "port %0d: Announce %0d of grandmaster %0d with messageLength %0d and path lengthField %0d, expected %0d and %0d with its %0d entries and our clockIdentity",
        p, seq, g, message_length, tlv_length, 68 + 8 * entries, 8 * entries, entries - 1));

  // Start of an old vector after the change
  if (g < path_stress_current && sfd > path_stress_first_end[g+1]) begin
    real late;
    late = sfd - path_stress_first_end[g+1];
    path_stress_old_late.push_back(late);
    if (late > path_stress_old_late_max) begin
      path_stress_old_late_max = late;
      path_stress_old_late_case = $sformatf(
          "port %0d, Announce %0d of grandmaster %0d, %0d entries, change %0d on port %0d with offset %.0f ns, taken from the stream %.0f ns after the change",
          p, seq, g, entries - 1, g + 1, path_stress_port[g+1], path_stress_offset[g+1],
          path_stress_stream_time[p].exists(int'(seq)) ?
          path_stress_stream_time[p][int'(seq)] - path_stress_first_end[g+1] : -1.0e9);
    end
  end

  // A new vector only after its refresh
  if (g == path_stress_current && g >= 0)
    check(sfd > path_stress_refresh_end[g], $sformatf(
          "port %0d: Announce %0d of grandmaster %0d started at %.0f ns, %.0f ns after its first Announce ended and before the refreshing one ended",
          p, seq, g, sfd, sfd - path_stress_first_end[g]));
endtask

for (genvar p = 0; p < NP; p++) begin : g_path_stress_wire
  initial begin
    int last_seq;
    last_seq = -1;
    forever begin
      @(mon_frames[p]);
      if ({mon_frame[p][12], mon_frame[p][13]} != GPTP_ETHERTYPE ||
          mon_frame[p][14][3:0] != MSG_ANNOUNCE)
        continue;
      if (path_stress_on) path_stress_wire_announce(p, last_seq);
      else last_seq = {mon_frame[p][44], mon_frame[p][45]};
    end
  end
end

// Announce on the stream: when it was taken
for (genvar p = 0; p < NP; p++) begin : g_path_stress_stream
  initial begin
    int seen;
    seen = 0;
    forever begin
      logic [63:0] gm;
      int g;
      @(posedge clk);
      if (sink_frames[p] == seen) continue;
      seen = sink_frames[p];
      if (sink_frame[p][14][3:0] != MSG_ANNOUNCE) continue;
      path_stress_tick_seen[p] = $realtime;
      path_stress_stream_time[p][{sink_frame[p][44], sink_frame[p][45]}] = $realtime;
      if (!path_stress_on) continue;
      for (int b = 0; b < 8; b++) gm[63-8*b-:8] = sink_frame[p][67+b];
      g = path_stress_gm_of(gm);
      if (g < -1 || g > path_stress_current) continue;
      if (g < path_stress_current && $realtime > path_stress_first_end[g+1]) begin
        path_stress_stream_late_count++;
        if ($realtime - path_stress_first_end[g+1] > path_stress_stream_late_max)
          path_stress_stream_late_max = $realtime - path_stress_first_end[g+1];
      end
      if (g < path_stress_current)
        check($realtime <= path_stress_first_end[g+1] + PATH_STRESS_OLD_STREAM_NS, $sformatf(
              "port %0d: Announce of grandmaster %0d taken from the stream %.0f ns after the first Announce of %0d ended, allowed %.0f",
              p, g, $realtime - path_stress_first_end[g+1], g + 1, PATH_STRESS_OLD_STREAM_NS));
      if (g == path_stress_current && path_stress_resume[p][g] == PATH_STRESS_NEVER) path_stress_resume[p][g] = $realtime;
    end
  end
end

// Announce of grandmaster g on port p, sent so that its last byte ends at the given time
task automatic path_stress_announce(input int g, input int p, input realtime end_time);
  int length;
  length = 64 + ((path_stress_entries[g] > 0) ? 4 + 8 * path_stress_entries[g] : 0);
  if (end_time - line_time(p, 14 + length + 4) > $realtime)
    #(end_time - line_time(p, 14 + length + 4) - $realtime);
  build_announce(p, 8'd0, path_stress_priority1(g), path_stress_steps[g], PATH_STRESS_GM + 64'(g),
                 path_stress_entries[g], path_stress_entry(g, path_stress_entries[g] - 1));
  for (int e = 0; e < path_stress_entries[g]; e++) put64(82 + 8 * e, path_stress_entry(g, e));
  stage[62] = path_stress_class[g];
  stage[66] = path_stress_priority2[g];
  stage[77] = path_stress_time_source[g];
  stage[20] = 8'h00;
  stage[21] = {2'b00, path_stress_flags[g]};
  put16(58, path_stress_utc[g]);
  rx_send(p, 1'b0, -1, 1'b1);
endtask

// Every port but the slave resumes with the new vector after the refresh
task automatic path_stress_wait_resume(input int g, input int slave, input real interval);
  realtime limit;
  bit done;
  limit = path_stress_refresh_end[g] + interval + interval + PATH_STRESS_RESUME_FIXED_NS;
  do begin
    wait_cycles(50);
    done = 1'b1;
    for (int p = 0; p < NP; p++) if (p != slave && path_stress_resume[p][g] == PATH_STRESS_NEVER) done = 1'b0;
  end while (!done && $realtime < limit + 2.0 * interval);
  for (int p = 0; p < NP; p++) begin
    if (p == slave) continue;
    check(path_stress_resume[p][g] <= limit, $sformatf(
          "port %0d: first Announce of grandmaster %0d %.0f ns after the refresh ended, allowed %.0f",
          p, g, path_stress_resume[p][g] - path_stress_refresh_end[g], limit - path_stress_refresh_end[g]));
    if (path_stress_resume[p][g] != PATH_STRESS_NEVER &&
        path_stress_resume[p][g] - path_stress_refresh_end[g] > path_stress_resume_max)
      path_stress_resume_max = path_stress_resume[p][g] - path_stress_refresh_end[g];
  end
endtask

task automatic test_path_stress();
  logic [NP-1:0] ports;
  real interval;
  int slave;
  int changes;
  string offsets;
  ports = '1;
  changes = 0;
  offsets = "";

  // Announce every 2^-12 s on every port, received information kept for ten intervals
  reg_write(16'h0058, 32'h00FD_0A03);
  for (int p = 0; p < NP; p++) reg_write(window(p, 0, 2), 32'hF4);
  flow_bring_up(ports, ports, PATH_INCREMENT);
  quiet_pdelay(ports);
  interval = 1.0e9 * (2.0 ** -12) / peer_scale;

  // Grandmasters, each better than the one before
  for (int g = 0; g < PATH_STRESS_GMS; g++) begin
    path_stress_entries[g] = $urandom_range(8, 0);
    path_stress_steps[g] = 16'($urandom_range(20, 0));
    path_stress_class[g] = 8'($urandom_range(254, 6));
    path_stress_priority2[g] = 8'($urandom);
    path_stress_time_source[g] = 8'($urandom);
    path_stress_flags[g] = 6'($urandom);
    path_stress_utc[g] = 16'($urandom);
    path_stress_first_end[g] = PATH_STRESS_NEVER;
    path_stress_refresh_end[g] = PATH_STRESS_NEVER;
    for (int p = 0; p < NP; p++) path_stress_resume[p][g] = PATH_STRESS_NEVER;
  end

  // Grandmaster 0 behind a random port, its second Announce gives the path
  slave = $urandom_range(NP - 1, 0);
  path_stress_port[0] = slave;
  path_stress_current = 0;
  path_stress_on = 1'b1;
  path_stress_announce(0, slave, 0);
  path_stress_first_end[0] = rx_end[slave];
  path_stress_announce(0, slave, $realtime + 2000.0);
  path_stress_refresh_end[0] = rx_end[slave];
  path_stress_wait_resume(0, slave, interval);

  for (int g = 1; g < PATH_STRESS_GMS; g++) begin
    int next;
    int reference;
    int sync_port;
    realtime tick;
    real sync_lead;
    real gap;
    do next = $urandom_range(NP - 1, 0); while (next == slave);
    reference = 0;
    while (reference == slave || reference == next) reference++;

    // The old grandmaster stays fresh up to the change
    path_stress_announce(g - 1, slave, 0);

    // Our next Announce tick at least 4 us ahead
    tick = path_stress_tick_seen[reference];
    while (tick < $realtime + 4000.0) tick += interval;
    path_stress_offset[g] = real'($urandom_range(2 * int'(PATH_STRESS_OFFSET_SPAN), 0)) - PATH_STRESS_OFFSET_SPAN;
    path_stress_port[g] = next;
    sync_port = slave;
    sync_lead = real'($urandom_range(400, 30));
    offsets = {offsets, $sformatf(" %.0f", path_stress_offset[g])};

    fork
      // Two-step Sync relay to every master port just before the tick
      begin
        if (tick - sync_lead - line_time(sync_port, 64) > $realtime)
          #(tick - sync_lead - line_time(sync_port, 64) - $realtime);
        send_sync(sync_port, 16'(g), 1'b0, 1'b1);
        send_follow_up(sync_port, 16'(g));
      end

      // Background frames in random MACs
      begin
        int count;
        count = $urandom_range(3, 1);
        for (int k = 0; k < count; k++) begin
          automatic int mac = $urandom_range(NP - 1, 0);
          automatic int length = $urandom_range(700, 64);
          automatic real start = tick - real'($urandom_range(2000, 0));
          fork
            begin
              if (start > $realtime) #(start - $realtime);
              build_other(mac, length);
              tx_send(mac, -1, 1'b0);
            end
          join_none
        end
      end

      // The better grandmaster's first Announce, ending at the drawn offset
      begin
        path_stress_current = g;
        path_stress_announce(g, next, tick + path_stress_offset[g]);
        path_stress_first_end[g] = rx_end[next];
      end
    join
    changes++;

    // The refreshing Announce
    gap = real'($urandom_range(4000, 1500));
    path_stress_announce(g, next, path_stress_first_end[g] + gap);
    path_stress_refresh_end[g] = rx_end[next];
    slave = next;
    $display("path stress change %0d: port %0d, %0d entries, offset %.0f ns, ended %.0f ns from the tick, refresh %.0f ns later",
             g, next, path_stress_entries[g], path_stress_offset[g], path_stress_first_end[g] - tick, gap);
    path_stress_wait_resume(g, slave, interval);
    expect_role_of(slave, ROLE_SLAVE, $sformatf("behind grandmaster %0d", g));
  end
  wait_cycles(2000);
  path_stress_on = 1'b0;

  // Report
  begin
    int spread_counts[5];
    string spread;
    foreach (spread_counts[i]) spread_counts[i] = 0;
    foreach (path_stress_old_late[i]) spread_counts[(path_stress_old_late[i] >= 2000.0) ? 4 : int'(path_stress_old_late[i]) / 500]++;
    spread = $sformatf("%0d below 0.5 us, %0d to 1 us, %0d to 1.5 us, %0d to 2 us, %0d above",
                       spread_counts[0], spread_counts[1], spread_counts[2], spread_counts[3], spread_counts[4]);
    $display("path stress: %0d rounds, %0d changes, %0d Announces checked on the wire",
             PATH_STRESS_ROUNDS, changes, path_stress_wire_checked);
    $display("path stress: offsets drawn%s ns", offsets);
    $display("path stress: %0d old-vector Announces started after a change (%s), latest %.0f ns: %s",
             path_stress_old_late.size(), spread, path_stress_old_late_max, path_stress_old_late_case);
    $display("path stress: %0d old-vector Announces taken from the stream after a change, latest %.0f ns",
             path_stress_stream_late_count, path_stress_stream_late_max);
    $display("path stress: latest resume %.0f ns after a refresh", path_stress_resume_max);
  end
  check(path_stress_wire_checked > 0, "no Announce left a master port");
  foreach (peer_on[p]) peer_on[p] = 1'b0;
endtask
