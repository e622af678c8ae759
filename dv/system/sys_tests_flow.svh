// Discard, relay, peer-delay fault, role and one-step tests of tb_system, included inside the module

// Wire log of every port's transmit pins
localparam int WIRE_LOG = 256;
int wire_count[NP];
logic [3:0] wire_type[NP][WIRE_LOG];
logic [15:0] wire_seq[NP][WIRE_LOG];
logic [15:0] wire_flags[NP][WIRE_LOG];
logic [15:0] wire_length[NP][WIRE_LOG];
logic [63:0] wire_corr[NP][WIRE_LOG];
int wire_marked[NP][WIRE_LOG];
bit wire_gptp[NP][WIRE_LOG];
realtime wire_sfd[NP][WIRE_LOG];

for (genvar p = 0; p < NP; p++) begin : g_wire_log
  initial begin
    int i;
    wire_count[p] = 0;
    forever begin
      @(mon_frames[p]);
      i = wire_count[p];
      if (i < WIRE_LOG) begin
        wire_type[p][i] = mon_frame[p][14][3:0];
        wire_seq[p][i] = {mon_frame[p][44], mon_frame[p][45]};
        wire_flags[p][i] = {mon_frame[p][20], mon_frame[p][21]};
        wire_length[p][i] = {mon_frame[p][16], mon_frame[p][17]};
        for (int b = 0; b < 8; b++) wire_corr[p][i][63-8*b-:8] = mon_frame[p][22+b];
        wire_marked[p][i] = mon_marked[p];
        wire_gptp[p][i] = {mon_frame[p][12], mon_frame[p][13]} == GPTP_ETHERTYPE;
        wire_sfd[p][i] = mon_sfd[p];
      end
      wire_count[p] = i + 1;
    end
  end
end

// Discard counter slot of a messageType
function automatic int message_slot(input logic [3:0] msg_type);
  case (msg_type)
    MSG_SYNC: return 0;
    MSG_FOLLOW_UP: return 1;
    MSG_PDELAY_REQ: return 2;
    MSG_PDELAY_RESP: return 3;
    MSG_PDELAY_RESP_FUP: return 4;
    MSG_ANNOUNCE: return 5;
    MSG_SIGNALING: return 6;
    default: return 7;
  endcase
endfunction

int discard_before;

task automatic discard_mark(input int p, input logic [3:0] msg_type);
  logic [31:0] value;
  counter_read(24 * p + 16 + message_slot(msg_type), value);
  discard_before = value;
endtask

// The discard counter is polled until it moves, then LAST_DISCARD must show the event and the
// count must have gone up by exactly one
task automatic expect_discard(input int p, input logic [3:0] msg_type, input wc_cnt_reason_e reason,
                              input int timeout_cycles, input string what);
  logic [31:0] expected;
  logic [31:0] data;
  logic [31:0] value;
  int waited = 0;
  expected = 32'((p << 12) | (int'(msg_type) << 8) | int'(reason));
  forever begin
    counter_read(24 * p + 16 + message_slot(msg_type), value);
    if (value != 32'(discard_before) || waited >= timeout_cycles) break;
    wait_cycles(100);
    waited += 100;
  end
  reg_read(A_LAST_DISCARD, data);
  check(data == expected, $sformatf(
        "%s: LAST_DISCARD 0x%04h, expected 0x%04h (port %0d, type %h, reason %s)", what, data,
        expected, p, msg_type, reason.name()));
  check(value == 32'(discard_before + 1), $sformatf(
        "%s: discard count of port %0d slot %0d is %0d, expected %0d", what, p,
        message_slot(msg_type), value, discard_before + 1));
endtask

// Frame to port p, then the discard it must give
task automatic send_discard(input int p, input wc_cnt_reason_e reason, input string what,
                            input bit bad_fcs = 1'b0, input int error_at = -1);
  logic [3:0] msg_type;
  logic [7:0] bytes[FRAME_MAX];
  int length;
  msg_type = stage[14][3:0];
  bytes = stage;
  length = stage_length;
  discard_mark(p, msg_type);
  stage = bytes;
  stage_length = length;
  rx_send(p, bad_fcs, error_at, 1'b1);
  expect_discard(p, msg_type, reason, 3000, what);
endtask

// Upstream messages
localparam logic [79:0] UPSTREAM_ORIGIN = {48'd1000, 32'd250_000_000};
localparam logic [63:0] UPSTREAM_CORRECTION = 64'h0000_3039_0000_0000;  // 809,041,920 ns (12345 x 2^16)

function automatic void put_fup_tlv(input logic [31:0] rate_offset);
  put16(58, 16'h0003);
  put16(60, 16'd28);
  put48(62, 48'h0080_C200_0001);
  put32(68, rate_offset);
endfunction

task automatic send_sync(input int p, input logic [15:0] seq, input bit one_step,
                         input bit wait_done = 1'b1);
  if (one_step) begin
    build_ptp(p, MSG_SYNC, SDO_GPTP, 8'd0, 76, seq, 16'h0008, 60);
    put48(48, UPSTREAM_ORIGIN[79:32]);
    put32(54, UPSTREAM_ORIGIN[31:0]);
    put64(22, UPSTREAM_CORRECTION);
    put_fup_tlv(32'd0);
  end else begin
    build_ptp(p, MSG_SYNC, SDO_GPTP, 8'd0, 44, seq, 16'h0208, 60);
  end
  rx_send(p, 1'b0, -1, wait_done);
endtask

task automatic build_follow_up(input int p, input logic [15:0] seq,
                               input logic [79:0] origin = UPSTREAM_ORIGIN);
  build_ptp(p, MSG_FOLLOW_UP, SDO_GPTP, 8'd0, 76, seq, 16'h0008, 60);
  put48(48, origin[79:32]);
  put32(54, origin[31:0]);
  put64(22, UPSTREAM_CORRECTION);
  put_fup_tlv(32'd0);
endtask

task automatic send_follow_up(input int p, input logic [15:0] seq,
                              input logic [79:0] origin = UPSTREAM_ORIGIN, input bit wait_done = 1'b1);
  build_follow_up(p, seq, origin);
  rx_send(p, 1'b0, -1, wait_done);
endtask

// Announce from the peer on port p: grandmaster priority1, stepsRemoved and an optional path trace
task automatic build_announce(input int p, input logic [7:0] domain_number,
                              input logic [7:0] priority1, input logic [15:0] steps,
                              input logic [63:0] gm_identity, input int path_entries,
                              input logic [63:0] last_entry);
  int length;
  length = 64 + ((path_entries > 0) ? 4 + 8 * path_entries : 0);
  build_ptp(p, MSG_ANNOUNCE, SDO_GPTP, domain_number, length, 16'(p), 16'h0008, 60);
  stage[61] = priority1;
  stage[62] = 8'd248;
  stage[63] = 8'hFE;
  put16(64, 16'h4000);
  stage[66] = 8'd128;
  put64(67, gm_identity);
  put16(75, steps);
  stage[77] = 8'hA0;
  if (path_entries > 0) begin
    put16(78, 16'h0008);
    put16(80, 16'(8 * path_entries));
    for (int e = 0; e < path_entries; e++)
      put64(82 + 8 * e, (e == path_entries - 1) ? last_entry : 64'h7700_0000_0000_0000 + 64'(e));
  end
endtask

// Relayed frames: the first wire Sync of port m from index from_index on, and its Follow_Up on
// the stream
task automatic wait_wire_sync(input int m, input int from_index, input int timeout_cycles,
                              output int index);
  int waited = 0;
  index = -1;
  while (index < 0 && waited < timeout_cycles) begin
    for (int i = from_index; i < wire_count[m] && i < WIRE_LOG; i++)
      if (wire_gptp[m][i] && wire_type[m][i] == MSG_SYNC) begin
        index = i;
        break;
      end
    if (index < 0) begin
      @(posedge clk);
      waited++;
    end
  end
  check(index >= 0, $sformatf("port %0d: no Sync on the transmit pins", m));
endtask

task automatic wait_stream_follow_up(input int m, input int from_frame, input logic [15:0] seq,
                                     input int timeout_cycles, output int index);
  int waited = 0;
  index = -1;
  while (index < 0 && waited < timeout_cycles) begin
    for (int i = from_frame; i < sink_frames[m] && i < 512; i++)
      if (log_type[m][i] == MSG_FOLLOW_UP && log_seq[m][i] == seq) begin
        index = i;
        break;
      end
    if (index < 0) begin
      @(posedge clk);
      waited++;
    end
  end
endtask

// Residence of a relayed Sync in LocalClock ns. Both clocks run peer_scale times the
// simulation, and the peer answers with 300 ns less turnaround than it took, so the link delay
// is 150 ns. Timestamp points of the testbench and the ports differ by up to two line cycles,
// which LocalClock stretches to about 230 ns, so the check is coarse. It catches a missing
// residence, a sign error or a second lost at a rollover.
localparam real LINK_DELAY_NS = 150.0;
localparam real CORRECTION_SLACK_NS = 400.0;

task automatic check_correction(input logic [63:0] correction, input realtime rx_time,
                                input realtime tx_time, input string what);
  real expected;
  real seen;
  expected = real'(UPSTREAM_CORRECTION[63:16]) + (tx_time - rx_time) * peer_scale + LINK_DELAY_NS;
  seen = real'($signed(correction)) / 65536.0;
  check(abs_real(seen - expected) < CORRECTION_SLACK_NS, $sformatf(
        "%s: correction %.1f ns, expected %.1f within %.0f", what, seen, expected,
        CORRECTION_SLACK_NS));
endtask

// Bring-up with LocalClock 14 times faster than the simulation and Pdelay every 2^-12 s on the
// peers' ports. Ports without a peer send no Pdelay_Req, so they count no lost response. A
// one-step slot takes a step below 16 ns per count, so one-step tests run LocalClock at 15 ns a
// cycle.
localparam logic [31:0] FAST_INCREMENT = 32'h0020_0000;
localparam logic [31:0] ONESTEP_INCREMENT = 32'h000F_0000;

task automatic flow_bring_up(input logic [NP-1:0] ports, input logic [NP-1:0] peers,
                             input logic [31:0] increment = FAST_INCREMENT);
  wait_counters_idle();
  reg_write(A_LCLK_INCREMENT, increment);
  peer_scale = (real'(increment) / 65536.0) / CLK_PERIOD;
  for (int p = 0; p < NP; p++) reg_write(16'h0108 + 16'(32 * p), peers[p] ? 32'hF4 : 32'h7F);
  foreach (peer_on[p]) peer_on[p] = peers[p];
  bring_up(ports);
  wait_as_capable(peers, 400);
endtask

function automatic logic [15:0] window(input int p, input int d, input int field);
  return A_WINDOW + 16'(16 * (4 * p + d) + 4 * field);
endfunction

// Domain 0 under external configuration: port 2 slave, ports 4 and 8 master
localparam int SLAVE = 2;
localparam int MASTER_G = 4;
localparam int MASTER_X = 8;
localparam int QUIET = 5;
localparam int DOWN = 6;

// The Follow_Up timeout is 2^-11 s, two timer ticks, so it never fires between a Sync and the
// Follow_Up that follows it on the line. A test may pick another slave port, other master ports
// and other timeouts.
localparam logic [NP-1:0] RELAY_MASTERS = NP'((1 << MASTER_G) | (1 << MASTER_X));
localparam logic [31:0] RELAY_TIMEOUTS = 32'h00F5_0303;

task automatic relay_setup(input logic [NP-1:0] ports, input logic [NP-1:0] peers,
                           input logic [31:0] increment = FAST_INCREMENT, input int slave = SLAVE,
                           input logic [NP-1:0] masters = RELAY_MASTERS,
                           input logic [31:0] timeouts = RELAY_TIMEOUTS);
  logic [31:0] roles;
  reg_write(16'h0058, timeouts);
  reg_write(A_EXT_PORT_CFG, 32'h1);
  reg_write(window(slave, 0, 0), 32'(ROLE_SLAVE));
  for (int p = 0; p < NP; p++) if (masters[p]) reg_write(window(p, 0, 0), 32'(ROLE_MASTER));
  reg_write(window(slave, 0, 1), 32'hF4);
  flow_bring_up(ports, peers, increment);
  roles = 32'(ROLE_SLAVE) << (2 * slave);
  for (int p = 0; p < NP; p++) if (masters[p] && ports[p]) roles |= 32'(ROLE_MASTER) << (2 * p);
  reg_expect(A_ROLE, roles, "ROLE_0 of the relay set-up");
endtask

task automatic test_discards();
  logic [NP-1:0] ports;
  logic [NP-1:0] peers;
  logic [31:0] data;
  int index;
  int frames_g;
  int frames_x;
  int wire_g;
  int wire_x;
  realtime rx_time;
  ports = '0;
  peers = '0;
  ports[SLAVE] = 1'b1;
  ports[MASTER_G] = 1'b1;
  ports[MASTER_X] = 1'b1;
  ports[QUIET] = 1'b1;
  peers = ports;
  peers[QUIET] = 1'b0;
  relay_setup(ports, peers);

  // Receive dispatch, in the order of its rules
  build_ptp(QUIET, MSG_SYNC, SDO_GPTP, 8'd0, 44, 16'd1, 16'h0208, 60);
  send_discard(QUIET, RSN_FCS, "bad FCS", 1'b1);
  build_ptp(MASTER_G, MSG_SYNC, SDO_GPTP, 8'd0, 44, 16'd2, 16'h0208, 60);
  send_discard(MASTER_G, RSN_FCS, "receive error in the frame", 1'b0, 30);
  build_ptp(QUIET, MSG_SYNC, SDO_GPTP, 8'd0, 44, 16'd3, 16'h0208, 60);
  stage[15] = 8'h11;
  send_discard(QUIET, RSN_HEADER, "versionPTP 1");
  build_ptp(QUIET, MSG_MANAGEMENT, SDO_GPTP, 8'd0, 48, 16'd4, 16'h0000, 60);
  send_discard(QUIET, RSN_TYPE, "Management message");
  build_ptp(QUIET, MSG_SYNC, SDO_CMLDS, 8'd0, 44, 16'd5, 16'h0208, 60);
  send_discard(QUIET, RSN_HEADER, "Sync with majorSdoId 2");
  build_ptp(QUIET, MSG_SYNC, SDO_GPTP, 8'd0, 44, 16'd6, 16'h0208, 60);
  stage[19] = 8'h01;
  send_discard(QUIET, RSN_HEADER, "Sync with minorSdoId 1");
  build_ptp(QUIET, MSG_PDELAY_REQ, SDO_GPTP, 8'd0, 54, 16'd7, 16'h0000, 60);
  send_discard(QUIET, RSN_HEADER, "Pdelay_Req with sdoId 0x100 under CMLDS");
  build_ptp(QUIET, MSG_SYNC, SDO_GPTP, 8'd0, 100, 16'd8, 16'h0208, 60);
  stage_length = 60;
  send_discard(QUIET, RSN_TRUNCATED, "frame shorter than messageLength");
  build_ptp(QUIET, MSG_SYNC, SDO_GPTP, 8'd0, 40, 16'd9, 16'h0208, 60);
  send_discard(QUIET, RSN_LENGTH, "Sync messageLength 40");
  build_follow_up(QUIET, 16'd10);
  put16(16, 16'd60);
  send_discard(QUIET, RSN_LENGTH, "Follow_Up messageLength 60");
  build_announce(QUIET, 8'd0, 8'd10, 16'd0, PEER_CLOCK_ID, 1, PEER_CLOCK_ID);
  put16(80, 16'd12);
  send_discard(QUIET, RSN_LENGTH, "path-trace lengthField 12");
  build_ptp(QUIET, MSG_SYNC, SDO_GPTP, 8'd9, 44, 16'd11, 16'h0208, 60);
  send_discard(QUIET, RSN_DOMAIN, "domainNumber 9");
  build_ptp(QUIET, MSG_SYNC, SDO_GPTP, 8'd1, 44, 16'd12, 16'h0208, 60);
  send_discard(QUIET, RSN_DOMAIN, "domainNumber 1 with domain 1 disabled");
  build_ptp(QUIET, MSG_SYNC, SDO_GPTP, 8'd0, 44, 16'd13, 16'h0208, 60);
  put64(34, OWN_CLOCK_ID);
  send_discard(QUIET, RSN_OWN, "own clockIdentity");

  // A port that is down drops the frame at the drain, type unknown
  build_ptp(DOWN, MSG_SYNC, SDO_GPTP, 8'd0, 44, 16'd14, 16'h0208, 60);
  discard_mark(DOWN, 4'hF);
  rx_send(DOWN, 1'b0, -1, 1'b1);
  expect_discard(DOWN, 4'hF, RSN_LINK_DOWN, 3000, "frame on a port that is down");

  // Sync receive and pairing
  build_ptp(MASTER_G, MSG_SYNC, SDO_GPTP, 8'd0, 44, 16'd20, 16'h0208, 60);
  send_discard(MASTER_G, RSN_NOT_SLAVE, "Sync from a master port");
  build_follow_up(SLAVE, 16'd100);
  send_discard(SLAVE, RSN_FUP_EARLY, "Follow_Up with no Sync held");

  // A paired Sync is relayed to both master ports with its Follow_Up
  frames_g = sink_frames[MASTER_G];
  frames_x = sink_frames[MASTER_X];
  wire_g = wire_count[MASTER_G];
  wire_x = wire_count[MASTER_X];
  send_sync(SLAVE, 16'd101, 1'b0);
  rx_time = rx_sfd[SLAVE];
  send_follow_up(SLAVE, 16'd101);
  for (int k = 0; k < 2; k++) begin
    int m;
    int wire_index;
    m = (k == 0) ? MASTER_G : MASTER_X;
    wait_wire_sync(m, (k == 0) ? wire_g : wire_x, 20000, wire_index);
    if (wire_index < 0) continue;
    check(wire_flags[m][wire_index] == 16'h0208 && wire_length[m][wire_index] == 44, $sformatf(
          "port %0d relayed Sync: flags %h, messageLength %0d", m, wire_flags[m][wire_index],
          wire_length[m][wire_index]));
    wait_stream_follow_up(m, (k == 0) ? frames_g : frames_x, wire_seq[m][wire_index], 20000, index);
    check(index >= 0, $sformatf("port %0d: no Follow_Up for relayed Sync %0d", m,
                                wire_seq[m][wire_index]));
    if (index >= 0)
      check_correction(log_corr[m][index], rx_time, wire_sfd[m][wire_index],
                       $sformatf("port %0d Follow_Up", m));
  end
  build_follow_up(SLAVE, 16'd101);
  send_discard(SLAVE, RSN_FUP_DUPLICATE, "second Follow_Up of a paired Sync");

  // A newer Sync replaces one without its Follow_Up, whose Follow_Up is then late
  send_sync(SLAVE, 16'd102, 1'b0);
  build_ptp(SLAVE, MSG_SYNC, SDO_GPTP, 8'd0, 44, 16'd103, 16'h0208, 60);
  send_discard(SLAVE, RSN_REPLACED, "Sync replaced before its Follow_Up");
  build_follow_up(SLAVE, 16'd102);
  send_discard(SLAVE, RSN_FUP_LATE, "Follow_Up of a replaced Sync");

  // Sync 103 gets no Follow_Up: abandoned after 2^-11 s, then the receipt timeout of three
  // 2^-12 s intervals
  discard_mark(SLAVE, MSG_SYNC);
  expect_discard(SLAVE, MSG_SYNC, RSN_FUP_TIMEOUT, 20000, "Follow_Up timeout");
  reg_write(A_IRQ_STATUS, 32'h1 << IRQ_SYNC_TIMEOUT);
  discard_mark(SLAVE, MSG_SYNC);
  expect_discard(SLAVE, MSG_SYNC, RSN_SYNC_TIMEOUT, 40000, "Sync receipt timeout");
  reg_read(A_IRQ_STATUS, data);
  check(data[IRQ_SYNC_TIMEOUT], $sformatf("IRQ_STATUS 0x%04h after the Sync receipt timeout", data));

  // A gPTP frame from the MAC that the engine never built has no record
  reg_write(A_IRQ_STATUS, 32'h1 << IRQ_NO_RECORD);
  build_ptp(MASTER_X, MSG_SYNC, SDO_GPTP, 8'd0, 44, 16'h7777, 16'h0208, 60);
  discard_mark(MASTER_X, MSG_SYNC);
  tx_send(MASTER_X, -1, 1'b1);
  expect_discard(MASTER_X, MSG_SYNC, RSN_NO_RECORD, 3000, "report with no record");
  reg_read(A_IRQ_STATUS, data);
  check(data[IRQ_NO_RECORD], $sformatf("IRQ_STATUS 0x%04h after a report with no record", data));
  foreach (peer_on[p]) peer_on[p] = 1'b0;
endtask

// Peer-delay faults on port 3 and a silent neighbor on port 5
localparam int PEER = 3;

task automatic test_pdelay_faults();
  logic [NP-1:0] ports;
  logic [NP-1:0] peers;
  logic [31:0] data;
  ports = '0;
  ports[PEER] = 1'b1;
  ports[QUIET] = 1'b1;
  peers = '0;
  peers[PEER] = 1'b1;

  // One lost response is allowed, the initiator stops for two intervals after the third
  // multiple-response exchange
  reg_write(16'h0054, 32'h0002_0901);
  flow_bring_up(ports, peers);

  // Responses that match nothing
  build_ptp(PEER, MSG_PDELAY_RESP, SDO_CMLDS, 8'd0, 54, 16'h5555, 16'h0200, 60);
  put64(58, OWN_CLOCK_ID ^ 64'h1);
  put16(66, 16'(PEER + 1));
  send_discard(PEER, RSN_PDELAY_MISMATCH, "Pdelay_Resp for another port");
  build_ptp(PEER, MSG_PDELAY_RESP_FUP, SDO_CMLDS, 8'd0, 54, 16'h5556, 16'h0000, 60);
  put64(58, OWN_CLOCK_ID);
  put16(66, 16'(PEER + 1));
  send_discard(PEER, RSN_PDELAY_MISMATCH, "Pdelay_Resp_Follow_Up with no exchange");

  // Two responses to one request
  reg_write(A_IRQ_STATUS, 32'h3FFF);
  discard_mark(PEER, MSG_PDELAY_RESP);
  peer_mode[PEER] = 2;
  expect_discard(PEER, MSG_PDELAY_RESP, RSN_PDELAY_MULTIPLE, 20000, "second Pdelay_Resp");

  // The third such exchange stops the initiator and takes asCapable away
  begin
    int waited = 0;
    do begin
      wait_cycles(500);
      waited += 500;
      reg_read(A_IRQ_STATUS, data);
    end while (!data[IRQ_PDELAY_MULTIPLE] && waited < 60000);
    check(data[IRQ_PDELAY_MULTIPLE], "no interrupt after repeated multiple responses");
    reg_expect(A_AS_CAPABLE, 32'h0, "AS_CAPABLE after repeated multiple responses");
  end

  // A silent peer: lost responses, and asCapable lost after the second
  reg_write(A_IRQ_STATUS, 32'h3FFF);
  discard_mark(PEER, MSG_PDELAY_RESP);
  peer_mode[PEER] = 1;
  expect_discard(PEER, MSG_PDELAY_RESP, RSN_PDELAY_LOST, 60000, "no response");
  peer_mode[PEER] = 3;
  discard_mark(PEER, MSG_PDELAY_RESP);
  expect_discard(PEER, MSG_PDELAY_RESP, RSN_PDELAY_LOST, 20000, "response without follow-up");
  peer_mode[PEER] = 0;

  // A Pdelay_Req that the MAC drops, and so never sends, ends its exchange as lost
  sink_drop[PEER] = 1'b1;
  forward[PEER] = 1'b0;
  discard_mark(PEER, MSG_PDELAY_RESP);
  expect_discard(PEER, MSG_PDELAY_RESP, RSN_PDELAY_LOST, 20000, "dropped Pdelay_Req");
  sink_drop[PEER] = 1'b0;
  forward[PEER] = 1'b1;
  reg_expect(A_AS_CAPABLE, 32'h0, "AS_CAPABLE after lost responses");
  wait_as_capable(peers, 400);

  // A link delay above the threshold is a fault, and with no fault allowed asCapable goes
  reg_write(A_IRQ_STATUS, 32'h3FFF);
  reg_write(16'h0054, 32'h0002_0001);
  reg_write(16'h0050, 32'd10);
  wait_as_capable('0, 200);
  reg_read(A_IRQ_STATUS, data);
  check(data[IRQ_AS_CAPABLE], $sformatf("IRQ_STATUS 0x%04h after asCapable was lost", data));
  reg_write(16'h0050, 32'd800);
  wait_as_capable(peers, 400);

  // Domain 1 on a port whose neighbor never signals: the gPTP-capable receipt timeout fires
  // after two of our 2^-12 s signaling intervals
  reg_write(16'h0068, 32'd2);
  reg_write(window(QUIET, 1, 3), 32'hF4);
  reg_write(A_IRQ_STATUS, 32'h3FFF);
  discard_mark(QUIET, MSG_SIGNALING);
  reg_write(A_DOMAIN_ENABLE, 32'h3);
  expect_discard(QUIET, MSG_SIGNALING, RSN_NEIGHBOR_TIMEOUT, 20000, "gPTP-capable receipt timeout");
  reg_read(A_IRQ_STATUS, data);
  check(data[IRQ_NEIGHBOR], $sformatf("IRQ_STATUS 0x%04h after the neighbor timeout", data));
  foreach (peer_on[p]) peer_on[p] = 1'b0;
endtask

// Roles by external configuration and by the BMCA, and Announce discards
localparam logic [63:0] GM_A = 64'h0000_0A0A_0A0A_0001;
localparam int OTHER = 4;

// An upstream master that sends Announce on port p every 5 us while announce_feed[p] is set
bit announce_feed[NP];
logic [7:0] feed_priority[NP];
logic [63:0] feed_gm[NP];

for (genvar p = 0; p < NP; p++) begin : g_announce_feed
  initial begin
    forever begin
      wait (announce_feed[p]);
      while (announce_feed[p]) begin
        build_announce(p, 8'd0, feed_priority[p], 16'd0, feed_gm[p], 0, 0);
        rx_send(p, 1'b0, -1, 1'b1);
        #5000;
      end
    end
  end
end
logic [1:0] role_model[NP];

task automatic expect_role_word(input int d, input string when);
  logic [31:0] word;
  word = 0;
  for (int p = 0; p < NP; p++) word[2*p+:2] = role_model[p];
  reg_expect(A_ROLE + 16'(4 * d), word, $sformatf("ROLE_%0d %s", d, when));
endtask

task automatic test_bmca_flow();
  logic [NP-1:0] ports;
  logic [NP-1:0] peers;
  logic [31:0] data;
  logic [1:0] walk[] = '{
      ROLE_DISABLED, ROLE_MASTER, ROLE_SLAVE, ROLE_PASSIVE, ROLE_DISABLED, ROLE_SLAVE,
      ROLE_MASTER, ROLE_PASSIVE, ROLE_MASTER, ROLE_DISABLED, ROLE_PASSIVE, ROLE_SLAVE,
      ROLE_DISABLED
  };
  ports = '0;
  ports[PEER] = 1'b1;
  ports[OTHER] = 1'b1;
  ports[MASTER_X] = 1'b1;
  ports[QUIET] = 1'b1;
  peers = ports;
  peers[QUIET] = 1'b0;
  foreach (role_model[p]) role_model[p] = ROLE_DISABLED;

  // External configuration: port 8 walks every change between the four roles. Master ports
  // send Announce every 2^-12 s, set before the ports come up because a new interval only
  // applies from the next deadline.
  reg_write(A_EXT_PORT_CFG, 32'h1);
  for (int p = 0; p < NP; p++) reg_write(window(p, 0, 2), 32'hF4);
  flow_bring_up(ports, peers);
  foreach (walk[i]) begin
    reg_write(window(MASTER_X, 0, 0), 32'(walk[i]));
    role_model[MASTER_X] = walk[i];
    expect_role_word(0, $sformatf("with DESIRED_ROLE %0d on port %0d", walk[i], MASTER_X));
  end

  // The BMCA: every capable port is master while this system is the best clock. Announce
  // information ages out after two 2^-12 s intervals. Timers count whole 2^-12 s ticks from the
  // restart, so a timeout of one interval can fire at once.
  reg_write(16'h0058, 32'h00F5_0203);
  reg_write(A_EXT_PORT_CFG, 32'h0);
  wait_cycles(200);
  foreach (role_model[p]) role_model[p] = peers[p] ? ROLE_MASTER : ROLE_DISABLED;
  expect_role_word(0, "under the BMCA as grandmaster");

  // Announce discards before any role moves
  build_announce(PEER, 8'd0, 8'd10, 16'd0, GM_A, 3, OWN_CLOCK_ID);
  send_discard(PEER, RSN_LOOP, "own clockIdentity in the path trace");
  build_announce(PEER, 8'd0, 8'd10, 16'd255, GM_A, 0, 0);
  send_discard(PEER, RSN_STEPS_REMOVED, "stepsRemoved 255");
  build_announce(QUIET, 8'd0, 8'd10, 16'd0, GM_A, 0, 0);
  send_discard(QUIET, RSN_NOT_CAPABLE, "Announce on a port that is not asCapable");
  build_ptp(PEER, MSG_SIGNALING, SDO_GPTP, 8'd0, 60, 16'd1, 16'h0000, 60);
  put16(58, 16'h8001);
  send_discard(PEER, RSN_TYPE, "Signaling without the gPTP-capable TLV");
  expect_role_word(0, "after the discarded Announces");

  // A better grandmaster on ports 3 and 4: port 3 has the lower sourcePortIdentity and becomes
  // slave, port 4's own vector is better than what it would send, so it is passive
  build_announce(PEER, 8'd0, 8'd10, 16'd0, GM_A, 0, 0);
  rx_send(PEER, 1'b0, -1, 1'b1);
  build_announce(OTHER, 8'd0, 8'd10, 16'd0, GM_A, 0, 0);
  rx_send(OTHER, 1'b0, -1, 1'b1);
  wait_cycles(200);
  role_model[PEER] = ROLE_SLAVE;
  role_model[OTHER] = ROLE_PASSIVE;
  expect_role_word(0, "with a better grandmaster behind ports 3 and 4");

  // Port 3's information ages out while port 4 keeps its own fresh: 4 becomes slave, 3 master
  feed_priority[OTHER] = 8'd10;
  feed_gm[OTHER] = GM_A;
  announce_feed[OTHER] = 1'b1;
  discard_mark(PEER, MSG_ANNOUNCE);
  expect_discard(PEER, MSG_ANNOUNCE, RSN_ANNOUNCE_TIMEOUT, 20000, "Announce receipt timeout");
  wait_cycles(200);
  role_model[PEER] = ROLE_MASTER;
  role_model[OTHER] = ROLE_SLAVE;
  expect_role_word(0, "after port 3's Announce timed out");

  // Port 4's Announces refresh the path, so master port 3 sends Announce behind the slave port
  begin
    logic [31:0] sent_before;
    counter_read(24 * PEER + 8 + 5, sent_before);
    wait_cycles(20000);
    counter_read(24 * PEER + 8 + 5, data);
    check(data > sent_before, "master port 3 sent no Announce behind slave port 4");
    expect_role_word(0, "while port 4 stays slave");
  end

  // The same grandmaster behind port 8 with a higher sourcePortIdentity: passive
  build_announce(MASTER_X, 8'd0, 8'd10, 16'd0, GM_A, 0, 0);
  rx_send(MASTER_X, 1'b0, -1, 1'b1);
  wait_cycles(200);
  role_model[MASTER_X] = ROLE_PASSIVE;
  expect_role_word(0, "with the grandmaster also behind port 8");

  // A still better grandmaster behind port 8: port 8 slave, and port 4 master because the
  // vector it would send now beats the one it received. Its info becomes mine.
  build_announce(MASTER_X, 8'd0, 8'd5, 16'd0, GM_A + 1, 0, 0);
  rx_send(MASTER_X, 1'b0, -1, 1'b1);
  wait_cycles(200);
  role_model[MASTER_X] = ROLE_SLAVE;
  role_model[OTHER] = ROLE_MASTER;
  expect_role_word(0, "with a better grandmaster behind port 8");
  announce_feed[OTHER] = 1'b0;

  // Port 8 down: disabled, and this system is the best clock again
  link_up[MASTER_X] = 1'b0;
  wait_cycles(200);
  role_model[MASTER_X] = ROLE_DISABLED;
  expect_role_word(0, "with port 8 down");

  // Grandmaster again: Announce on both master ports
  begin
    logic [31:0] sent_before[2];
    counter_read(24 * PEER + 8 + 5, sent_before[0]);
    counter_read(24 * OTHER + 8 + 5, sent_before[1]);
    wait_cycles(20000);
    counter_read(24 * PEER + 8 + 5, data);
    check(data > sent_before[0], "port 3 sent no Announce as grandmaster");
    counter_read(24 * OTHER + 8 + 5, data);
    check(data > sent_before[1], "port 4 sent no Announce as grandmaster");
  end

  foreach (peer_on[p]) peer_on[p] = 1'b0;
endtask

// One-step relay: lanes, a second rollover in residence, a MAC that changes the sequenceId, a
// two-step relay behind a frame, and a core reset with a one-step Sync held in the MAC
task automatic test_onestep_flow();
  logic [NP-1:0] ports;
  logic [NP-1:0] peers;
  logic [31:0] data;
  logic [31:0] fallbacks_before;
  logic [31:0] fallbacks;
  longint unsigned load_exec;
  int wire_index;
  int seq;
  ports = '0;
  ports[SLAVE] = 1'b1;
  ports[MASTER_G] = 1'b1;
  ports[MASTER_X] = 1'b1;
  peers = ports;

  // LocalClock 1 ms before a second, which falls after the bring-up. The increment is set first
  // so that LocalClock runs at one rate from the load on.
  reg_write(A_LCLK_INCREMENT, ONESTEP_INCREMENT);
  load_time(48'd9, 30'd999_000_000, OKAY, load_exec);
  reg_write(16'h0104 + 16'(32 * MASTER_X), 32'h0010_0000);
  reg_write(16'h0064, 32'((1 << MASTER_G) | (1 << MASTER_X)));
  reg_expect(16'h0104 + 16'(32 * MASTER_X), 32'h0010_0000, "EGRESS_LATENCY written before one-step");
  reg_write(16'h0104 + 16'(32 * MASTER_X), 32'h0020_0000);
  reg_expect(16'h0104 + 16'(32 * MASTER_X), 32'h0010_0000, "EGRESS_LATENCY of a one-step port");
  shim_edits[MASTER_G] = 1'b1;
  shim_edits[MASTER_X] = 1'b1;
  relay_setup(ports, peers, ONESTEP_INCREMENT);
  reg_write(window(SLAVE, 0, 1), 32'hFD);
  counter_read(240 + MASTER_X, fallbacks_before);

  // One-step relays leaving port 8 in lane 0 and lane 4. The upstream sequenceIds start at 0,
  // like the master ports' own Sync counters, so each relayed Sync carries the sequenceId it
  // was received with.
  seq = 0;
  for (int lane = 0; lane <= 4; lane += 4) begin
    int wire_x;
    int wire_g;
    realtime rx_time;
    tx_lane_force[MASTER_X] = lane;
    wire_x = wire_count[MASTER_X];
    wire_g = wire_count[MASTER_G];
    send_sync(SLAVE, 16'(seq), 1'b1);
    rx_time = rx_sfd[SLAVE];
    seq++;
    wait_wire_sync(MASTER_X, wire_x, 20000, wire_index);
    if (wire_index >= 0) begin
      check(wire_flags[MASTER_X][wire_index] == 16'h0008 && wire_length[MASTER_X][wire_index] == 76
            && wire_marked[MASTER_X][wire_index] == 0, $sformatf(
            "port %0d lane %0d: Sync flags %h messageLength %0d marked %0d, expected one-step",
            MASTER_X, lane, wire_flags[MASTER_X][wire_index], wire_length[MASTER_X][wire_index],
            wire_marked[MASTER_X][wire_index]));
      // The egress latency of 16 ns is part of the one-step correction
      check_correction(wire_corr[MASTER_X][wire_index] - 64'h0010_0000, rx_time,
                       wire_sfd[MASTER_X][wire_index], $sformatf("one-step Sync in lane %0d", lane));
    end
    wait_wire_sync(MASTER_G, wire_g, 20000, wire_index);
    if (wire_index >= 0)
      check(wire_flags[MASTER_G][wire_index] == 16'h0008 && wire_marked[MASTER_G][wire_index] == 0,
            $sformatf("port %0d: Sync flags %h marked %0d, expected one-step", MASTER_G,
                      wire_flags[MASTER_G][wire_index], wire_marked[MASTER_G][wire_index]));
    wait_cycles(2000);
  end
  tx_lane_force[MASTER_X] = -1;
  counter_read(240 + MASTER_X, fallbacks);
  check(fallbacks == fallbacks_before, $sformatf("%0d one-step fallbacks on port %0d",
                                                 fallbacks - fallbacks_before, MASTER_X));

  // A Sync received 3 us of LocalClock before the second and relayed after it
  begin
    longint unsigned exec;
    logic [47:0] sec;
    logic [29:0] ns;
    real to_second;
    realtime second_time;
    int wire_x;
    realtime rx_time;
    snap(exec, sec, ns);
    check(sec == 48'd9, $sformatf("LocalClock passed the second before the rollover relay (%0d s)",
                                  sec));
    to_second = (1.0e9 - real'(ns)) / peer_scale;
    second_time = $realtime + to_second;
    if (sec == 48'd9 && to_second > 3000.0) begin
      #(to_second - 3000.0 / peer_scale);
      wire_x = wire_count[MASTER_X];
      send_sync(SLAVE, 16'(seq), 1'b1);
      rx_time = rx_sfd[SLAVE];
      seq++;
      wait_wire_sync(MASTER_X, wire_x, 20000, wire_index);
      if (wire_index >= 0) begin
        $display("rollover relay: received %.0f ns and sent %.0f ns of LocalClock after the second",
                 (rx_time - second_time) * peer_scale,
                 (wire_sfd[MASTER_X][wire_index] - second_time) * peer_scale);
        check(wire_flags[MASTER_X][wire_index] == 16'h0008, "rollover relay left two-step");
        check_correction(wire_corr[MASTER_X][wire_index] - 64'h0010_0000, rx_time,
                         wire_sfd[MASTER_X][wire_index], "one-step Sync across the second");
      end
    end
    snap(exec, sec, ns);
    check(sec == 48'd10, $sformatf("LocalClock at %0d s after the rollover relay", sec));
  end

  // A two-step relay on one-step ports, port 4 behind a long frame of the MAC
  begin
    int wire_g;
    int frames_g;
    int index;
    realtime rx_time;
    wait_cycles(2000);
    wire_g = wire_count[MASTER_G];
    frames_g = sink_frames[MASTER_G];
    build_other(MASTER_G, 1500);
    tx_send(MASTER_G, -1, 1'b0);
    send_sync(SLAVE, 16'(seq), 1'b0);
    rx_time = rx_sfd[SLAVE];
    send_follow_up(SLAVE, 16'(seq));
    seq++;
    wait_wire_sync(MASTER_G, wire_g, 40000, wire_index);
    if (wire_index >= 0) begin
      check(wire_flags[MASTER_G][wire_index] == 16'h0208, $sformatf(
            "two-step relay on one-step port %0d: flags %h", MASTER_G,
            wire_flags[MASTER_G][wire_index]));
      wait_stream_follow_up(MASTER_G, frames_g, wire_seq[MASTER_G][wire_index], 20000, index);
      check(index >= 0, "no Follow_Up for the two-step relay behind a frame");
      if (index >= 0)
        check_correction(log_corr[MASTER_G][index], rx_time, wire_sfd[MASTER_G][wire_index],
                         "Follow_Up of the Sync sent behind a frame");
    end
  end

  // A one-step Sync that the MAC sends with no slot loaded: the shim falls back, counts the
  // fallback, and the report finds no record
  begin
    int wire_x;
    logic [31:0] fallbacks_now;
    wait_cycles(2000);
    counter_read(240 + MASTER_X, fallbacks_before);
    wire_x = wire_count[MASTER_X];
    build_ptp(MASTER_X, MSG_SYNC, SDO_GPTP, 8'd0, 76, 16'h7700, 16'h0008, 60);
    put_fup_tlv(32'd0);
    discard_mark(MASTER_X, MSG_SYNC);
    tx_send(MASTER_X, -1, 1'b1);
    wait_wire_sync(MASTER_X, wire_x, 20000, wire_index);
    if (wire_index >= 0)
      check(wire_flags[MASTER_X][wire_index] == 16'h0208 && wire_marked[MASTER_X][wire_index] == 0
            && wire_corr[MASTER_X][wire_index] == 0, $sformatf(
            "one-step Sync with no slot: flags %h marked %0d correction %h, expected the fallback",
            wire_flags[MASTER_X][wire_index], wire_marked[MASTER_X][wire_index],
            wire_corr[MASTER_X][wire_index]));
    expect_discard(MASTER_X, MSG_SYNC, RSN_NO_RECORD, 3000, "report of a Sync the engine never built");
    counter_read(240 + MASTER_X, fallbacks_now);
    check(fallbacks_now == fallbacks_before + 1, $sformatf(
          "fallback counter of port %0d moved from %0d to %0d, expected one more", MASTER_X,
          fallbacks_before, fallbacks_now));
  end

  // Core reset while both MACs hold a one-step Sync and the slave port's stream is mid-frame
  begin
    int frames[2];
    int wires[2];
    int masters[2];
    masters[0] = MASTER_G;
    masters[1] = MASTER_X;
    wait_cycles(2000);
    foreach (masters[k]) begin
      frames[k] = sink_frames[masters[k]];
      mac_hold[masters[k]] = 1'b1;
    end
    send_sync(SLAVE, 16'(seq), 1'b1);
    seq++;
    foreach (masters[k]) begin
      int waited = 0;
      while (sink_frames[masters[k]] == frames[k] && waited < 20000) begin
        @(posedge clk);
        waited++;
      end
      check(sink_frames[masters[k]] > frames[k] && sink_frame[masters[k]][14][3:0] == MSG_SYNC &&
            sink_frame[masters[k]][20] == 8'h00, $sformatf(
            "no one-step Sync reached the MAC of port %0d", masters[k]));
    end
    sink_ready_pct[SLAVE] = 3;
    begin
      int waited = 0;
      while (!(sink_in_frame[SLAVE]) && waited < 40000) begin
        @(posedge clk);
        waited++;
      end
      if (!sink_in_frame[SLAVE]) $display("note: no stream frame of port 2 was mid-transfer");
    end
    core_reset(40);
    sink_ready_pct[SLAVE] = 100;
    foreach (masters[k]) begin
      wires[k] = wire_count[masters[k]];
      mac_hold[masters[k]] = 1'b0;
    end
    foreach (masters[k]) begin
      int m;
      int wire_index;
      m = masters[k];
      wait_wire_sync(m, wires[k], 20000, wire_index);
      if (wire_index >= 0)
        check(wire_flags[m][wire_index] == 16'h0208 && wire_marked[m][wire_index] == 0 &&
              wire_corr[m][wire_index] == 0, $sformatf(
              "port %0d, one-step Sync held across a core reset: flags %h marked %0d correction %h, expected the two-step fallback",
              m, wire_flags[m][wire_index], wire_marked[m][wire_index], wire_corr[m][wire_index]));
    end
  end
  foreach (peer_on[p]) peer_on[p] = 1'b0;
endtask

// Unit register windows: every field written and read back, unused offsets, the strobe rule,
// a servo command read back through the domain clock window, event capture and a core reset
localparam logic [15:0] SERVO = 16'h3400;
localparam logic [15:0] VCLK = 16'h3800;
localparam logic [15:0] TIO = 16'h3C00;
localparam logic [15:0] SET_SEC_HI = 16'h0001;
localparam logic [31:0] SET_SEC_LO = 32'h2345_6789;
localparam logic [29:0] SET_NS = 30'd123_456_789;

function automatic logic [15:0] word_at(input logic [15:0] base, input int offset);
  return base + 16'(4 * offset);
endfunction

task automatic window_fields(input logic [15:0] base, input int offset, input logic [31:0] mask,
                             input string name);
  logic [31:0] value;
  for (int n = 0; n < 3; n++) begin
    value = (n == 0) ? 32'hFFFF_FFFF : (n == 1) ? 32'h0 : $urandom;
    reg_write(word_at(base, offset), value);
    reg_expect(word_at(base, offset), value & mask, $sformatf("%s written with 0x%08h", name, value));
  end
endtask

task automatic window_unused(input logic [15:0] base, input int offset, input string unit);
  reg_write(word_at(base, offset), $urandom);
  reg_expect(word_at(base, offset), 32'h0, $sformatf("unused offset 0x%02h of the %s window",
                                                      offset, unit));
endtask

task automatic test_windows();
  logic [31:0] data;
  logic [31:0] servo_words[int];
  logic [1:0] resp;
  logic [31:0] last_before;
  longint unsigned exec0;
  longint unsigned exec1;
  logic [47:0] sec0;
  logic [47:0] sec1;
  logic [29:0] ns0;
  logic [29:0] ns1;
  wait_counters_idle();

  // Reset values
  reg_expect(word_at(SERVO, 'h80), 32'h0, "servo CONTROL after reset");
  reg_expect(word_at(SERVO, 'h82), 32'h0, "servo STATUS after reset");
  reg_expect(word_at(SERVO, 'h83), 32'h0, "servo STEP_COUNT after reset");
  reg_expect(word_at(SERVO, 'h81), 32'h0, "servo COMMAND read");
  for (int offset = 0; offset <= 'h0A; offset++)
    reg_expect(word_at(VCLK, offset), 32'h0, $sformatf("domain clock word 0x%02h after reset", offset));
  for (int d = 0; d < ND; d++)
    for (int offset = 0; offset <= 'h0C; offset++)
      reg_expect(word_at(TIO, 'h10 * d + offset), 32'h0, $sformatf(
                 "time I/O word 0x%02h of domain %0d after reset", offset, d));
  reg_expect(word_at(TIO, 'h40), 32'h0, "EVT_CTRL after reset");
  reg_expect(word_at(TIO, 'h41), 32'h200, "EVT_STATUS after reset");
  reg_expect(word_at(TIO, 'h44), 32'h0, "EVT_DROPPED after reset");
  reg_expect(word_at(TIO, 'h45), 32'h0, "TIME_STATUS after reset");
  reg_expect(word_at(TIO, 'h43), 32'hFFFF_FFFF, "EVT_NS of an empty FIFO");
  reg_expect(word_at(TIO, 'h42), 32'h0, "EVT_SEC of an empty FIFO");

  // Servo register file: all 32 bits read back
  for (int offset = 0; offset <= 'h12; offset++) begin
    if (offset == 'h0F) continue;
    servo_words[offset] = $urandom;
    reg_write(word_at(SERVO, offset), servo_words[offset]);
  end
  foreach (servo_words[offset])
    reg_expect(word_at(SERVO, offset), servo_words[offset], $sformatf("servo word 0x%02h", offset));
  window_fields(SERVO, 'h80, 32'h0000_000F, "servo CONTROL");
  reg_write(word_at(SERVO, 'h80), 32'h0);
  reg_write(word_at(SERVO, 'h82), 32'hFFFF_FFFF);
  reg_expect(word_at(SERVO, 'h82), 32'h0, "servo STATUS after a write");
  foreach (servo_words[offset])
    reg_expect(word_at(SERVO, offset), servo_words[offset], $sformatf("servo word 0x%02h", offset));
  window_unused(SERVO, 'h0F, "servo");
  window_unused(SERVO, 'h13, "servo");
  window_unused(SERVO, 'h7F, "servo");
  window_unused(SERVO, 'h84, "servo");
  window_unused(SERVO, 'hFF, "servo");

  // Strobes other than all or none are refused and change nothing
  u_axil.write(word_at(SERVO, 'h0C), 32'h1234_5678, 4'h3, resp);
  check(resp === SLVERR, $sformatf("servo window write with strobes 0011: resp %b", resp));
  u_axil.write(word_at(SERVO, 'h0C), 32'h1234_5678, 4'h0, resp);
  check(resp === OKAY, $sformatf("servo window write without strobes: resp %b", resp));
  reg_expect(word_at(SERVO, 'h0C), servo_words['h0C], "STEP_THRESHOLD after refused writes");
  u_axil.read(word_at(SERVO, 'h0C) + 16'h2, data, resp);
  check(resp === SLVERR && data === 0, $sformatf("unaligned window read: resp %b data 0x%08h",
                                                 resp, data));

  // Domain clock window
  window_fields(VCLK, 'h01, 32'h3, "ANCHOR_SELECT");
  for (int offset = 0; offset <= 'h0A; offset++) begin
    if (offset == 1) continue;
    reg_write(word_at(VCLK, offset), 32'hFFFF_FFFF);
  end
  for (int offset = 0; offset <= 'h0A; offset++)
    if (offset != 1)
      reg_expect(word_at(VCLK, offset), 32'h0, $sformatf("domain clock word 0x%02h after a write",
                                                        offset));
  window_unused(VCLK, 'h0B, "domain clock");
  window_unused(VCLK, 'hFF, "domain clock");

  // COMMAND sets domain 2 to the set value: one step, read back as the domain's anchor
  servo_words['h0D] = 32'd1000;
  servo_words['h10] = 32'(SET_SEC_HI);
  servo_words['h11] = SET_SEC_LO;
  servo_words['h12] = 32'(SET_NS);
  foreach (servo_words[offset])
    if (offset >= 'h0D) reg_write(word_at(SERVO, offset), servo_words[offset]);
  reg_read(A_LAST_DISCARD, last_before);
  snap(exec0, sec0, ns0);
  reg_write(word_at(SERVO, 'h81), 32'h2);
  begin
    int polls = 0;
    do begin
      reg_read(word_at(SERVO, 'h82), data);
      polls++;
    end while (data[9:8] != 0 && polls < 200);
    check(data[9:8] == 0, $sformatf("servo STATUS 0x%08h: command still pending", data));
  end
  snap(exec1, sec1, ns1);
  reg_expect(word_at(SERVO, 'h83), 32'h1, "STEP_COUNT after COMMAND");
  wait_counters_idle();
  counter_read(250, data);
  check(data == 1, $sformatf("step counter %0d after COMMAND, expected 1", data));
  reg_expect(A_LAST_DISCARD, last_before, "LAST_DISCARD after a block event");
  reg_read(A_IRQ_STATUS, data);
  check(data[IRQ_STEP], $sformatf("IRQ_STATUS 0x%04h after COMMAND", data));
  reg_write(word_at(VCLK, 'h01), 32'h2);
  reg_read(word_at(VCLK, 'h00), data);
  check(data[3:0] == 4'b0100, $sformatf("domain clock STATUS 0x%08h: anchor valid bits", data));
  reg_expect(word_at(VCLK, 'h06), 32'(SET_SEC_HI), "DOMAIN_SEC_HI of the set anchor");
  reg_expect(word_at(VCLK, 'h07), SET_SEC_LO, "DOMAIN_SEC_LO of the set anchor");
  reg_expect(word_at(VCLK, 'h08), 32'(SET_NS), "DOMAIN_NS of the set anchor");
  reg_expect(word_at(VCLK, 'h09), 32'h0, "DOMAIN_FRAC of the set anchor");
  reg_expect(word_at(VCLK, 'h0A), 32'h0, "RATE of a domain set from invalid");
  begin
    logic [31:0] hi;
    logic [31:0] lo;
    logic [31:0] ns;
    real t0;
    real t;
    real t1;
    reg_read(word_at(VCLK, 'h02), hi);
    reg_read(word_at(VCLK, 'h03), lo);
    reg_read(word_at(VCLK, 'h04), ns);
    t0 = real'(sec0) * 1.0e9 + real'(ns0);
    t1 = real'(sec1) * 1.0e9 + real'(ns1);
    t  = real'({hi[15:0], lo}) * 1.0e9 + real'(ns[29:0]);
    check(t >= t0 && t <= t1, $sformatf(
          "anchor LocalClock %.0f ns outside the snapshots %.0f and %.0f around COMMAND", t, t0,
          t1));
  end
  reg_write(word_at(SERVO, 'h83), 32'h0);
  reg_expect(word_at(SERVO, 'h83), 32'h0, "STEP_COUNT after a write");

  // Time I/O settings of every domain
  for (int d = 0; d < ND; d++) begin
    window_fields(TIO, 'h10 * d, 32'h7, $sformatf("D_CTRL_%0d", d));
    reg_write(word_at(TIO, 'h10 * d), 32'h0);
    window_fields(TIO, 'h10 * d + 1, 32'h3FFF_FFFF, $sformatf("PPS_WIDTH_%0d", d));
    for (int trig = 0; trig < 2; trig++) begin
      int base;
      base = 'h10 * d + 2 + 5 * trig;
      window_fields(TIO, base, 32'hFFFF_FFFF, $sformatf("TRIG_START_SEC_LO_%0d_%0d", d, trig));
      window_fields(TIO, base + 1, 32'h0000_FFFF, $sformatf("TRIG_START_SEC_HI_%0d_%0d", d, trig));
      window_fields(TIO, base + 2, 32'h3FFF_FFFF, $sformatf("TRIG_START_NS_%0d_%0d", d, trig));
      window_fields(TIO, base + 3, 32'h3FFF_FFFF, $sformatf("TRIG_PERIOD_%0d_%0d", d, trig));
      window_fields(TIO, base + 4, 32'h3FFF_FFFF, $sformatf("TRIG_WIDTH_%0d_%0d", d, trig));
    end
    window_unused(TIO, 'h10 * d + 'h0D, "time I/O");
    window_unused(TIO, 'h10 * d + 'h0F, "time I/O");
  end
  window_fields(TIO, 'h40, 32'hF, "EVT_CTRL");
  window_unused(TIO, 'h46, "time I/O");
  window_unused(TIO, 'hFF, "time I/O");

  // An event while the time-bus domain has no valid clock is dropped
  reg_write(A_IRQ_STATUS, 32'h3FFF);
  reg_write(word_at(TIO, 'h40), 32'h1);
  event_in[0] = 1'b1;
  wait_cycles(20);
  event_in[0] = 1'b0;
  wait_cycles(200);
  reg_expect(word_at(TIO, 'h44), 32'h1, "EVT_DROPPED after an event without a domain clock");
  reg_expect(word_at(TIO, 'h41), 32'h200, "EVT_STATUS after a dropped event");
  reg_read(A_IRQ_STATUS, data);
  check(data[IRQ_EVENT_OVERFLOW], $sformatf("IRQ_STATUS 0x%04h after a dropped event", data));
  wait_counters_idle();
  counter_read(251, data);
  check(data == 1, $sformatf("event overflow counter %0d, expected 1", data));
  reg_write(word_at(TIO, 'h44), 32'h0);
  reg_expect(word_at(TIO, 'h44), 32'h0, "EVT_DROPPED after a write");

  // With domain 2 on the time bus, an event is stamped in its time
  reg_write(16'h006C, 32'h2);
  reg_expect(word_at(TIO, 'h45), 32'h4, "TIME_STATUS with domain 2 selected, not locked");
  reg_write(word_at(TIO, 'h40), 32'h4);
  snap(exec0, sec0, ns0);
  event_in[2] = 1'b1;
  wait_cycles(20);
  event_in[2] = 1'b0;
  snap(exec1, sec1, ns1);
  wait_cycles(200);
  reg_expect(word_at(TIO, 'h41), 32'h1, "EVT_STATUS with one entry");
  reg_read(A_IRQ_STATUS, data);
  check(data[IRQ_EVENT], $sformatf("IRQ_STATUS 0x%04h after the first entry", data));
  begin
    logic [31:0] evt_sec;
    logic [31:0] evt_ns;
    logic [31:0] hi;
    logic [31:0] lo;
    logic [31:0] ns;
    logic [31:0] anchor_sec;
    logic [31:0] anchor_ns;
    real anchor_local;
    real earliest;
    real latest;
    real seen;
    reg_read(word_at(VCLK, 'h02), hi);
    reg_read(word_at(VCLK, 'h03), lo);
    reg_read(word_at(VCLK, 'h04), ns);
    reg_read(word_at(VCLK, 'h07), anchor_sec);
    reg_read(word_at(VCLK, 'h08), anchor_ns);
    anchor_local = real'({hi[15:0], lo}) * 1.0e9 + real'(ns[29:0]);
    earliest = real'(anchor_ns) + real'(sec0) * 1.0e9 + real'(ns0) - anchor_local;
    latest = real'(anchor_ns) + real'(sec1) * 1.0e9 + real'(ns1) - anchor_local;
    reg_read(word_at(TIO, 'h42), evt_sec);
    reg_read(word_at(TIO, 'h43), evt_ns);
    seen = real'(evt_sec - anchor_sec) * 1.0e9 + real'(evt_ns[29:0]);
    check(evt_ns[31:30] == 2'd2, $sformatf("event pin %0d, expected 2", evt_ns[31:30]));
    check(seen >= earliest - 5.0 && seen <= latest + 5.0, $sformatf(
          "event at domain time %0d s %0d ns, expected between %.0f and %.0f ns past the anchor second",
          evt_sec, evt_ns[29:0], earliest, latest));
  end
  reg_expect(word_at(TIO, 'h41), 32'h200, "EVT_STATUS after the entry was read");
  reg_write(word_at(TIO, 'h40), 32'h0);

  // Core reset with a window write in flight, then a read in the first cycle after it: the
  // servo register file keeps its words, every other window register is back at reset
  fork
    u_axil.write(word_at(TIO, 'h11), 32'h0ABC_DEF0, 4'hF, resp);
    begin
      wait (s_axil_awvalid);
      core_reset(20);
    end
  join
  u_axil.max_delay = 0;
  begin
    longint unsigned release_edge;
    longint unsigned ar_edge;
    longint unsigned r_edge;
    release_edge = u_axil.edge_count;
    u_axil.read_timed(word_at(TIO, 'h11), data, resp, ar_edge, r_edge);
    check(resp === OKAY && data === 32'h0, $sformatf(
          "time I/O read in the first cycle after the core reset: resp %b data 0x%08h", resp, data));
    check(r_edge >= release_edge + 16 * ND, $sformatf(
          "time I/O read answered %0d edges after the core reset, expected at least %0d",
          r_edge - release_edge, 16 * ND));
    u_axil.read_timed(word_at(SERVO, 'h0C), data, resp, ar_edge, r_edge);
    check(resp === OKAY && data === servo_words['h0C], $sformatf(
          "servo STEP_THRESHOLD after the core reset: resp %b data 0x%08h, expected 0x%08h", resp,
          data, servo_words['h0C]));
  end
  reg_expect(word_at(SERVO, 'h83), 32'h0, "STEP_COUNT after the core reset");
  reg_expect(word_at(VCLK, 'h00), 32'h0, "domain clock STATUS after the core reset");
  reg_expect(word_at(VCLK, 'h07), 32'h0, "DOMAIN_SEC_LO after the core reset");
  reg_expect(word_at(TIO, 'h41), 32'h200, "EVT_STATUS after the core reset");
  foreach (servo_words[offset])
    reg_expect(word_at(SERVO, offset), servo_words[offset], $sformatf(
               "servo word 0x%02h after the core reset", offset));
endtask

// A one-step Sync that the MAC sends with a messageLength the shim cannot use
task automatic test_onestep_mismatch();
  logic [NP-1:0] ports;
  int wire_index;
  int seq;
  ports = '0;
  ports[SLAVE] = 1'b1;
  ports[MASTER_X] = 1'b1;
  reg_write(16'h0064, 32'(1 << MASTER_X));
  shim_edits[MASTER_X] = 1'b1;
  relay_setup(ports, ports, ONESTEP_INCREMENT);
  reg_write(window(SLAVE, 0, 1), 32'hFD);
  seq = 300;

  // A MAC that writes a messageLength the shim cannot use: the frame leaves marked bad from the
  // flags byte on, its report has no flag set, and it is counted as a mismatch
  discard_mark(MASTER_X, MSG_SYNC);
  begin
    int wire_x;
    wire_x = wire_count[MASTER_X];
    mac_corrupt_length[MASTER_X] = 1'b1;
    marking_allowed[MASTER_X] = 1'b1;
    send_sync(SLAVE, 16'(seq), 1'b1);
    seq++;
    wait_wire_sync(MASTER_X, wire_x, 20000, wire_index);
    if (wire_index >= 0)
      check(wire_marked[MASTER_X][wire_index] > 0, "Sync with messageLength 16 left unmarked");
  end
  marking_allowed[MASTER_X] = 1'b0;
  expect_discard(MASTER_X, MSG_SYNC, RSN_ONESTEP_MISMATCH, 3000, "Sync with messageLength 16");
  foreach (peer_on[p]) peer_on[p] = 1'b0;
endtask

// Back-to-back Announces on the XGMII port, the only capable port of a BMCA domain 0
task automatic test_bmca_burst();
  logic [NP-1:0] ports;
  logic [31:0] data;
  ports = '0;
  ports[MASTER_X] = 1'b1;
  reg_write(16'h0058, 32'h00F5_0203);
  flow_bring_up(ports, ports);
  build_announce(MASTER_X, 8'd0, 8'd5, 16'd0, GM_A + 1, 0, 0);
  rx_send(MASTER_X, 1'b0, -1, 1'b1);
  wait_cycles(200);
  reg_expect(A_ROLE, 32'(ROLE_SLAVE << (2 * MASTER_X)), "ROLE_0 with a grandmaster behind port 8");

  // Back-to-back superior Announces on the XGMII port while priority writes keep the BMCA unit
  // busy with domain updates: every frame ends in exactly one count
  begin
    logic [31:0] received;
    logic [31:0] discarded;
    logic [31:0] received_after;
    logic [31:0] discarded_after;
    int sent;
    bit seen_overflow;
    counter_read(24 * MASTER_X + 5, received);
    counter_read(24 * MASTER_X + 16 + 5, discarded);
    reg_write(A_IRQ_STATUS, 32'h3FFF);
    sent = 0;
    reg_write(A_DOMAIN_ENABLE, 32'hF);
    seen_overflow = 1'b0;
    fork
      for (int n = 0; n < 48; n++) begin
        build_announce(MASTER_X, 8'd0, 8'(20 + n % 2), 16'd0, GM_A + 64'(n % 2), 0, 0);
        rx_send(MASTER_X, 1'b0, -1, 1'b0);
        sent++;
      end
      for (int n = 0; n < 60; n++) reg_write(16'h00A8, 32'hF8FE_F800 + 32'(n % 2));
      while (sent < 48 || rx_served[MASTER_X] != rx_request[MASTER_X]) begin
        reg_read(A_LAST_DISCARD, data);
        if (data == 32'((MASTER_X << 12) | (MSG_ANNOUNCE << 8) | RSN_OVERFLOW)) seen_overflow = 1'b1;
      end
    join
    wait (rx_served[MASTER_X] == rx_request[MASTER_X]);
    reg_write(A_DOMAIN_ENABLE, 32'h1);
    wait_cycles(2000);
    counter_read(24 * MASTER_X + 5, received_after);
    counter_read(24 * MASTER_X + 16 + 5, discarded_after);
    reg_read(A_IRQ_STATUS, data);
    $display("burst of %0d Announces: %0d received, %0d discarded, overflow interrupt %0d", sent,
             received_after - received, discarded_after - discarded, data[IRQ_RX_OVERFLOW]);
    // A received counter counts messages, so an accepted Announce counts once
    check(received_after - received == 32'(sent) - (discarded_after - discarded), $sformatf(
          "%0d Announces sent, %0d received and %0d discarded", sent, received_after - received,
          discarded_after - discarded));
    if (data[IRQ_RX_OVERFLOW]) begin
      check(discarded_after != discarded, "overflow interrupt with no Announce discarded");
      check(seen_overflow, "LAST_DISCARD never showed the overflow of the Announce burst");
    end
  end

  foreach (peer_on[p]) peer_on[p] = 1'b0;
endtask
