// Grandmaster change, path wait, fallback count and trigger write tests of tb_system

// End of the last byte of each receive line
realtime rx_end[NP];

for (genvar p = 0; p < NG; p++) begin : g_rx_end_gmii
  always @(negedge gmii_rx_dv[p]) rx_end[p] = $realtime;
end

for (genvar x = 0; x < NX; x++) begin : g_rx_end_xgmii
  always @(posedge xgmii_rx_clk[x]) begin
    for (int lane = 0; lane < 8; lane++)
      if (xgmii_rxc[x][lane] && xgmii_rxd[x][8*lane+:8] == 8'hFD)
        rx_end[NG+x] = $realtime - 6.4 + 0.8 * lane;
  end
end

// Line time of a frame of the given bytes, FCS included, from its request to its last byte
function automatic real line_time(input int p, input int bytes);
  if (p < NG) return 8.0 * (8 + bytes);
  return 6.4 * real'((8 + bytes + 7) / 8);
endfunction

task automatic role_of(input int p, output logic [1:0] role);
  logic [31:0] word;
  reg_read(A_ROLE, word);
  role = word[2*p+:2];
endtask

task automatic expect_role_of(input int p, input logic [1:0] role, input string when);
  logic [1:0] seen;
  role_of(p, seen);
  check(seen == role, $sformatf("port %0d role %0d %s, expected %0d", p, seen, when, role));
endtask

// Stop Pdelay after bring-up, so that no response of the peer delays a timed frame. asCapable
// stays, because no request can be lost meanwhile. The exchange already due still runs.
task automatic quiet_pdelay(input logic [NP-1:0] ports);
  for (int p = 0; p < NP; p++) if (ports[p]) reg_write(16'h0108 + 16'(32 * p), 32'h0);
endtask

// Grandmaster change with a one-step Sync in flight
localparam logic [63:0] GM_OLD = 64'h0000_0C0C_0C0C_0000;
localparam logic [63:0] GM_NEW = 64'h0000_0D0D_0D0D_0000;

// Grandmaster A on port_a sends a one-step Sync, and the Announce of a better grandmaster B on
// port_b ends the given offset after it. Every Sync that leaves after that must be one-step with
// the right correction, or two-step with its Follow_Up.
task automatic gm_change_sweep(input int port_a, input int port_b, input logic [NP-1:0] ports,
                               input int mac_port, input real offset_low, input real offset_high,
                               input int points, input int first_point);
  real bias;
  int checked;
  string offsets;
  bias = 0.0;
  checked = 0;
  offsets = "";
  for (int n = 0; n < points; n++) begin
    int i;
    int wire_mark[NP];
    int frame_mark[NP];
    logic [31:0] discards_before;
    logic [31:0] discards_after;
    real target;
    real actual;
    real duration_a;
    real duration_b;
    real lead;
    realtime rx_time;
    int sent_b;
    logic [7:0] priority_a;
    i = first_point + n;
    priority_a = 8'(200 - 2 * i);

    // Grandmaster A behind port_a
    build_announce(port_a, 8'd0, priority_a, 16'd0, GM_OLD + 64'(i), 0, 0);
    rx_send(port_a, 1'b0, -1, 1'b1);
    wait_cycles(300);
    expect_role_of(port_a, ROLE_SLAVE, $sformatf("behind grandmaster A, point %0d", i));
    expect_role_of(port_b, ROLE_MASTER, $sformatf("behind grandmaster A, point %0d", i));
    for (int p = 0; p < NP; p++) begin
      wire_mark[p] = wire_count[p];
      frame_mark[p] = sink_frames[p];
    end
    counter_read(24 * port_b + 16, discards_before);

    // Sync from A and Announce from B, timed by their ends
    if (mac_port >= 0) begin
      build_other(mac_port, 1514);
      tx_send(mac_port, -1, 1'b0);
    end
    target = offset_low + (offset_high - offset_low) * real'(n) / real'(points - 1);
    duration_a = line_time(port_a, 94);
    duration_b = line_time(port_b, 82);
    lead = duration_b - duration_a - (target - bias);
    if (lead > 0.0) begin
      build_announce(port_b, 8'd0, priority_a - 8'd1, 16'd0, GM_NEW + 64'(i), 0, 0);
      rx_send(port_b, 1'b0, -1, 1'b0);
      #(lead);
      send_sync(port_a, 16'(i), 1'b1, 1'b0);
    end else begin
      send_sync(port_a, 16'(i), 1'b1, 1'b0);
      #(-lead);
      build_announce(port_b, 8'd0, priority_a - 8'd1, 16'd0, GM_NEW + 64'(i), 0, 0);
      rx_send(port_b, 1'b0, -1, 1'b0);
    end
    wait (rx_served[port_a] == rx_request[port_a] && rx_served[port_b] == rx_request[port_b]);
    rx_time = rx_sfd[port_a];
    actual = rx_end[port_b] - rx_end[port_a];
    bias = actual - (target - bias);
    offsets = {offsets, $sformatf(" %.0f", actual)};
    wait_cycles(300);
    expect_role_of(port_b, ROLE_SLAVE, $sformatf("behind grandmaster B, point %0d", i));

    // Every Sync that left, on every port
    if (mac_port >= 0) wait (tx_served[mac_port] == tx_request[mac_port]);
    wait_cycles(2000);
    sent_b = 0;
    for (int p = 0; p < NP; p++) begin
      if (!ports[p]) continue;
      for (int w = wire_mark[p]; w < wire_count[p] && w < WIRE_LOG; w++) begin
        int index;
        if (!wire_gptp[p][w] || wire_type[p][w] != MSG_SYNC) continue;
        checked++;
        if (p == port_b) sent_b++;
        if (wire_flags[p][w][9]) begin
          wait_stream_follow_up(p, frame_mark[p], wire_seq[p][w], 10000, index);
          check(index >= 0, $sformatf(
                "point %0d (B %.0f ns after A): port %0d sent Sync %0d two-step and no Follow_Up",
                i, actual, p, wire_seq[p][w]));
        end else begin
          check(wire_marked[p][w] == 0, $sformatf(
                "point %0d: port %0d sent a one-step Sync marked bad", i, p));
          check_correction(wire_corr[p][w], rx_time, wire_sfd[p][w], $sformatf(
                           "point %0d (B %.0f ns after A): one-step Sync of port %0d", i, actual, p));
        end
      end
    end

    // The Sync of port_b either left or was counted when it was withdrawn, never both
    counter_read(24 * port_b + 16, discards_after);
    check(sent_b + int'(discards_after - discards_before) <= 1, $sformatf(
          "point %0d: port %0d sent %0d Syncs and counted %0d Sync discards", i, port_b, sent_b,
          discards_after - discards_before));
    $display("gm change point %0d: B ended %.0f ns after A, port %0d sent %0d Syncs, %0d discarded",
             i, actual, port_b, sent_b, discards_after - discards_before);
  end
  $display("gm change: Announce of B ended at%s ns after the Sync of A", offsets);
  check(checked > 0, $sformatf("no Sync left any port while B was announced on port %0d", port_b));
endtask

// First A on port 0 and B on port 1, whose MAC holds a maximum-size frame, then A on XGMII port
// 9 and B on port 7. Ports 2, 3, 4 and 6 stay master throughout.
task automatic test_gm_change();
  logic [NP-1:0] ports;
  ports = 10'b10_1101_1111;
  reg_write(16'h0064, 32'h3FF);
  for (int p = 0; p < NP; p++) shim_edits[p] = ports[p];
  flow_bring_up(ports, ports, ONESTEP_INCREMENT);
  quiet_pdelay(ports);
  gm_change_sweep(0, 1, ports, 1, 70.0, 100.0, 3, 0);
  gm_change_sweep(9, 7, ports, -1, 50.0, 140.0, 3, 3);
  foreach (peer_on[p]) peer_on[p] = 1'b0;
endtask

// Announce path trace across slave-port changes
localparam logic [63:0] PATH_GM = 64'h0000_0E0E_0E0E_0000;
localparam int PATH_ROUNDS = 5;
localparam real PATH_OFFSET_LOW = -200.0;
// LocalClock runs at 128 ns a cycle, so a 2^-12 s interval takes 4.2 us of simulation
localparam logic [31:0] PATH_INCREMENT = 32'h0080_0000;
localparam real PATH_OFFSET_STEP = 40.0;

int path_entries[PATH_ROUNDS+1];
logic [63:0] path_last[PATH_ROUNDS+1];
int path_newest = -1;
int path_good[NP];
realtime path_good_time[NP];
bit path_checks = 1'b0;

// Entry e of the path of grandmaster r, as build_announce writes it
function automatic logic [63:0] path_entry(input int r, input int e);
  if (e == path_entries[r] - 1) return path_last[r];
  return 64'h7700_0000_0000_0000 + 64'(e);
endfunction

// An Announce taken from port p's stream carries its grandmaster's path and our clockIdentity
task automatic check_announce_path(input int p);
  logic [63:0] gm;
  logic [15:0] message_length;
  logic [15:0] tlv_type;
  logic [15:0] tlv_length;
  int r;
  int expected_entries;
  bit ok;
  for (int b = 0; b < 8; b++) gm[63-8*b-:8] = sink_frame[p][67+b];
  message_length = {sink_frame[p][16], sink_frame[p][17]};
  tlv_type = {sink_frame[p][78], sink_frame[p][79]};
  tlv_length = {sink_frame[p][80], sink_frame[p][81]};
  r = -1;
  if (gm >= PATH_GM && gm <= PATH_GM + 64'(PATH_ROUNDS)) r = int'(gm - PATH_GM);
  if (gm != OWN_CLOCK_ID && r < 0) begin
    check(1'b0, $sformatf("port %0d: Announce of unknown grandmaster %h", p, gm));
    return;
  end
  expected_entries = (r < 0) ? 1 : path_entries[r] + 1;
  ok = message_length == 16'(68 + 8 * expected_entries) && tlv_type == 16'h0008 &&
       tlv_length == 16'(8 * expected_entries);
  for (int e = 0; ok && e < expected_entries; e++) begin
    logic [63:0] entry;
    logic [63:0] expected;
    for (int b = 0; b < 8; b++) entry[63-8*b-:8] = sink_frame[p][82+8*e+b];
    expected = (e == expected_entries - 1) ? OWN_CLOCK_ID : path_entry(r, e);
    ok = entry == expected;
  end
  check(ok, $sformatf(
        "port %0d: Announce of grandmaster %h with messageLength %0d, expected %0d with the path of %0d entries and our clockIdentity",
        p, gm, message_length, 68 + 8 * expected_entries, expected_entries - 1));
  if (r >= 0 && r == path_newest && ok) begin
    path_good[p]++;
    path_good_time[p] = $realtime;
  end
endtask

for (genvar p = 0; p < NP; p++) begin : g_announce_path
  initial begin
    int seen;
    seen = 0;
    forever begin
      @(posedge clk);
      if (sink_frames[p] == seen) continue;
      seen = sink_frames[p];
      if (path_checks && sink_frame[p][14][3:0] == MSG_ANNOUNCE) check_announce_path(p);
    end
  end
end

// Announce of grandmaster r on port p, sent so that its last byte ends at the given time
task automatic send_path_announce(input int r, input int p, input realtime end_time,
                                  input bit wait_done);
  real duration;
  duration = line_time(p, 14 + 68 + 8 * path_entries[r] + 4);
  if (end_time - duration > $realtime) #(end_time - duration - $realtime);

  // The frame is built only now, because the peer processes build theirs in the same stage
  build_announce(p, 8'd0, 8'(220 - r), 16'd1, PATH_GM + 64'(r), path_entries[r], path_last[r]);
  rx_send(p, 1'b0, -1, wait_done);
endtask

// Every port other than the slave sends the newest path within two intervals, before the
// grandmaster's information ages out
task automatic wait_path_announces(input logic [NP-1:0] ports, input int slave, input real interval,
                                   input string when);
  realtime start;
  bit done;
  start = $realtime;
  do begin
    wait_cycles(100);
    done = 1'b1;
    for (int p = 0; p < NP; p++) if (ports[p] && p != slave && path_good[p] == 0) done = 1'b0;
  end while (!done && $realtime - start < 2.0 * interval);
  for (int p = 0; p < NP; p++)
    if (ports[p] && p != slave)
      check(path_good[p] > 0, $sformatf("port %0d sent no Announce with the path of %s", p, when));
endtask

task automatic test_path_wait();
  logic [NP-1:0] ports;
  real interval;
  realtime tick;
  int slave;
  string offsets;
  ports = 10'h00F;
  offsets = "";
  for (int p = 0; p < NP; p++) reg_write(window(p, 0, 2), 32'hF4);
  flow_bring_up(ports, ports, PATH_INCREMENT);
  quiet_pdelay(ports);
  interval = 1.0e9 * (2.0 ** -12) / peer_scale;
  foreach (path_entries[r]) begin
    path_entries[r] = (r == 0) ? 2 : 1 + (r - 1) % 4;
    path_last[r] = 64'h7800_0000_0000_0000 + 64'(r);
  end
  path_checks = 1'b1;

  // Grandmaster A behind port 1, whose second Announce gives the path
  slave = 1;
  foreach (path_good[p]) path_good[p] = 0;
  path_newest = 0;
  send_path_announce(0, slave, 0, 1'b1);
  send_path_announce(0, slave, $realtime + 2000.0, 1'b1);
  wait_path_announces(ports, slave, interval, "grandmaster A");

  // Each round a better grandmaster on the other port, its first Announce ending at a swept
  // offset from port 0's next Announce tick
  for (int r = 1; r <= PATH_ROUNDS; r++) begin
    int other;
    real offset;
    real seen;
    other = (slave == 1) ? 2 : 1;
    offset = PATH_OFFSET_LOW + PATH_OFFSET_STEP * real'(r - 1);
    tick = path_good_time[0];
    while (tick + interval + offset - 3000.0 < $realtime) tick += interval;
    send_path_announce(r - 1, slave, 0, 1'b1);
    foreach (path_good[p]) path_good[p] = 0;
    path_newest = r;
    send_path_announce(r, other, tick + interval + offset, 1'b1);
    seen = rx_end[other] - tick - interval;
    offsets = {offsets, $sformatf(" %.0f", seen)};
    send_path_announce(r, other, rx_end[other] + 2000.0, 1'b1);
    slave = other;
    wait_path_announces(ports, slave, interval, $sformatf("grandmaster %0d", r));
    expect_role_of(slave, ROLE_SLAVE, $sformatf("behind grandmaster %0d", r));
  end
  $display("path wait: first Announce ended at%s ns from port 0's previous Announce plus one interval",
           offsets);
  path_checks = 1'b0;
  foreach (peer_on[p]) peer_on[p] = 1'b0;
endtask

// One-step fallbacks from port 9's MAC right after a counter clear
task automatic test_fallback_clear();
  logic [NP-1:0] ports;
  int delays[5] = '{20, 0, 10, 40, 100};
  ports = '0;
  ports[9] = 1'b1;
  reg_write(16'h0064, 32'h1 << 9);
  shim_edits[9] = 1'b1;
  wait_counters_idle();
  bring_up(ports);
  wait_cycles(2000);

  foreach (delays[k]) begin
    logic [31:0] fallbacks;
    int wire_mark;
    int sent;
    wire_mark = wire_count[9];
    reg_write(A_CNT_CTRL, 32'h1);
    #(delays[k]);
    for (int n = 0; n < 7; n++) begin
      build_ptp(9, MSG_SYNC, SDO_GPTP, 8'd0, 76, 16'h7800 + 16'(8 * k + n), 16'h0008, 60);
      put_fup_tlv(32'd0);
      tx_send(9, -1, 1'b0);
    end
    wait (tx_served[9] == tx_request[9]);
    wait_cycles(500);
    wait_counters_idle();
    sent = 0;
    for (int w = wire_mark; w < wire_count[9] && w < WIRE_LOG; w++)
      if (wire_gptp[9][w] && wire_type[9][w] == MSG_SYNC && wire_flags[9][w] == 16'h0208) sent++;
    check(sent == 7, $sformatf("%0d of 7 Syncs left port 9 with the fallback", sent));
    counter_read(240 + 9, fallbacks);
    check(fallbacks == 7, $sformatf(
          "fallback counter of port 9 reads %0d after seven fallbacks %0d ns after a clear, expected 7",
          fallbacks, delays[k]));
  end
endtask

// Trigger settings written while the recompute after a falling edge runs
localparam logic [31:0] TRIG_SET_SEC = 32'd100;
localparam real TRIG_TOLERANCE = 30.0;

function automatic logic [31:0] start_ns(input real start);
  return 32'(longint'(start - 1.0e9 * $floor(start / 1.0e9)));
endfunction

longint unsigned trig_rise[$];
longint unsigned trig_fall[$];
logic trig_level = 1'b0;

// Edge numbers as u_axil counts them: the edge at which trigger_out changed
always @(posedge clk) begin
  if (trigger_out[0][0] === 1'b1 && trig_level === 1'b0) trig_rise.push_back(u_axil.edge_count);
  if (trigger_out[0][0] === 1'b0 && trig_level === 1'b1) trig_fall.push_back(u_axil.edge_count);
  trig_level <= trigger_out[0][0];
end

task automatic test_trigger_write();
  logic [31:0] data;
  logic [31:0] hi;
  logic [31:0] lo;
  logic [31:0] ns;
  longint unsigned exec;
  logic [47:0] snap_sec;
  logic [29:0] snap_ns;
  real snap_local;
  real domain_minus_local;
  real start;
  real period;
  int lag;
  int offsets[] = '{100, 130, 90};
  wait_counters_idle();
  u_axil.max_delay = 0;

  // Domain 0 set by software, LocalClock at 2 ns a cycle
  reg_write(A_LCLK_INCREMENT, 32'h0002_0000);
  reg_write(word_at(SERVO, 'h0D), 32'h0);
  reg_write(word_at(SERVO, 'h10), 32'h0);
  reg_write(word_at(SERVO, 'h11), TRIG_SET_SEC);
  reg_write(word_at(SERVO, 'h12), 32'h0);
  reg_write(word_at(SERVO, 'h81), 32'h0);
  begin
    int polls = 0;
    do begin
      reg_read(word_at(SERVO, 'h82), data);
      polls++;
    end while (data[9:8] != 0 && polls < 200);
  end
  reg_write(word_at(VCLK, 'h01), 32'h0);
  reg_read(word_at(VCLK, 'h00), data);
  check(data[0], $sformatf("domain clock STATUS 0x%08h: domain 0 not valid after COMMAND", data));
  reg_expect(word_at(VCLK, 'h0A), 32'h0, "RATE of domain 0 set from invalid");

  // Domain time at an edge, from the anchor and a LocalClock snapshot
  reg_read(word_at(VCLK, 'h02), hi);
  reg_read(word_at(VCLK, 'h03), lo);
  reg_read(word_at(VCLK, 'h04), ns);
  domain_minus_local = -(real'({hi[15:0], lo}) * 1.0e9 + real'(ns[29:0]));
  reg_read(word_at(VCLK, 'h07), lo);
  reg_read(word_at(VCLK, 'h08), ns);
  domain_minus_local += real'(lo) * 1.0e9 + real'(ns[29:0]);
  snap(exec, snap_sec, snap_ns);
  snap_local = real'(snap_sec) * 1.0e9 + real'(snap_ns);

  // Trigger 0 from 3 us ahead, 11 us period, 0.5 us wide
  begin
    real now_domain;
    now_domain = snap_local + domain_minus_local + 2.0 * real'(u_axil.edge_count - exec);
    start = 1000.0 * $floor((now_domain + 3000.0) / 1000.0);
  end
  period = 11000.0;
  reg_write(word_at(TIO, 'h02), 32'(longint'($floor(start / 1.0e9))));
  reg_write(word_at(TIO, 'h03), 32'h0);
  reg_write(word_at(TIO, 'h04), start_ns(start));
  reg_write(word_at(TIO, 'h05), 32'd11000);
  reg_write(word_at(TIO, 'h06), 32'd500);
  reg_write(word_at(TIO, 'h00), 32'h2);

  // Cycles from the call of a write to its handshake
  begin
    logic [1:0] resp;
    longint unsigned called;
    longint unsigned aw_edge;
    longint unsigned w_edge;
    longint unsigned b_edge;
    called = u_axil.edge_count;
    u_axil.write_timed(A_IRQ_ENABLE, 32'h0, 4'hF, resp, aw_edge, w_edge, b_edge);
    lag = int'(((aw_edge > w_edge) ? aw_edge : w_edge) - called);
  end

  // The first edge, on the schedule as written
  begin
    int waited = 0;
    real edge_time;
    real nearest;
    while (trig_rise.size() == 0 && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    check(trig_rise.size() > 0, "trigger 0 never rose");
    if (trig_rise.size() > 0) begin
      edge_time = snap_local + domain_minus_local + 2.0 * (real'(trig_rise[0]) - real'(exec));
      nearest = start + period * $floor((edge_time - start) / period + 0.5);
      check(abs_real(edge_time - nearest) < TRIG_TOLERANCE, $sformatf(
            "trigger 0 rose at domain %.0f ns, %.0f ns off its schedule", edge_time,
            edge_time - nearest));
    end
  end

  // Each write lands a set number of cycles after the fall of the edge before. The edge after
  // the last write is followed by one more, a period later.
  foreach (offsets[i]) begin
    bit period_write;
    longint unsigned fall;
    longint unsigned write_edge;
    real write_domain;
    real late_domain;
    real first;
    real grid;
    int rises;
    int waited;
    logic [1:0] resp;
    longint unsigned aw_edge;
    longint unsigned w_edge;
    longint unsigned b_edge;
    period_write = i >= 2;

    // Fall of the last edge
    waited = 0;
    while (trig_fall.size() < trig_rise.size() && waited < 2000) begin
      @(posedge clk);
      waited++;
    end
    check(trig_fall.size() == trig_rise.size(), "trigger 0 did not fall");
    if (trig_fall.size() != trig_rise.size()) break;
    fall = trig_fall[$];
    while (u_axil.edge_count + longint'(lag) < fall + longint'(offsets[i])) @(posedge clk);

    // A start 3 us later, or the period changed between 11 and 13 us
    rises = trig_rise.size();
    if (period_write) begin
      period = (period == 11000.0) ? 13000.0 : 11000.0;
      u_axil.write_timed(word_at(TIO, 'h05), 32'(longint'(period)), 4'hF, resp, aw_edge, w_edge,
                         b_edge);
    end else begin
      start += 3000.0;
      u_axil.write_timed(word_at(TIO, 'h04), start_ns(start), 4'hF, resp, aw_edge, w_edge, b_edge);
    end
    check(resp === OKAY, "trigger write refused");
    write_edge = (aw_edge > w_edge) ? aw_edge : w_edge;

    // Edges after the write
    waited = 0;
    while (trig_rise.size() < rises + ((i == offsets.size() - 1) ? 2 : 1) && waited < 40000) begin
      @(posedge clk);
      waited++;
    end
    check(trig_rise.size() > rises, $sformatf(
          "trigger 0 stopped after a write %0d cycles after a fall", write_edge - fall));
    if (trig_rise.size() == rises) break;

    // The first edge lies on the new schedule, at or after the domain time of a recompute that
    // starts at the write and ends within two recomputes of 700 cycles
    write_domain = snap_local + domain_minus_local + 2.0 * (real'(write_edge) - real'(exec));
    late_domain = write_domain + 2.0 * 1500.0;
    first = snap_local + domain_minus_local + 2.0 * (real'(trig_rise[rises]) - real'(exec));
    grid = start + period * $floor((first - start) / period + 0.5);
    check(abs_real(first - grid) < TRIG_TOLERANCE && first > write_domain - TRIG_TOLERANCE &&
          first - period < late_domain + TRIG_TOLERANCE, $sformatf(
          "%s written %0d cycles after a fall: next edge at %.0f ns after the write, expected on the grid of start %.0f period %.0f (%.0f ns off), within a period of the recompute",
          period_write ? "TRIG_PERIOD" : "TRIG_START_NS", write_edge - fall, first - write_domain,
          start, period, first - grid));
    if (trig_rise.size() > rises + 1) begin
      real second;
      second = snap_local + domain_minus_local + 2.0 * (real'(trig_rise[rises+1]) - real'(exec));
      check(abs_real(second - first - period) < TRIG_TOLERANCE, $sformatf(
            "edges %.0f ns apart after the last write, expected %.0f", second - first, period));
    end
  end
  reg_write(word_at(TIO, 'h00), 32'h0);
endtask
