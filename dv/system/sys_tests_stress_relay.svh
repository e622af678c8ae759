// Random relay stress of tb_system: close Syncs, late Follow_Ups and stalled MACs, included inside the module

localparam int RELAY_STRESS_ROUNDS = 80;
localparam int RELAY_STRESS_SYNCS_MAX = 4;
localparam int RELAY_STRESS_SYNC_BYTES = 64;

// Wire log of the gPTP frames of the current round
typedef struct {
  logic [3:0]  msg_type;
  logic [15:0] seq;
  logic [15:0] flags;
  logic [7:0]  domain;
  logic [15:0] length;
  logic [63:0] correction;
  logic [79:0] origin;
  logic [15:0] tlv_type;
  logic [15:0] tlv_length;
  logic [47:0] tlv_org;
  realtime     sfd;
} relay_stress_frame_t;

relay_stress_frame_t relay_stress_wire[NP][$];

for (genvar p = 0; p < NP; p++) begin : g_relay_stress_log
  initial begin
    relay_stress_frame_t frame;
    forever begin
      @(mon_frames[p]);
      if ({mon_frame[p][12], mon_frame[p][13]} != GPTP_ETHERTYPE) continue;
      frame.msg_type = mon_frame[p][14][3:0];
      frame.seq = {mon_frame[p][44], mon_frame[p][45]};
      frame.flags = {mon_frame[p][20], mon_frame[p][21]};
      frame.domain = mon_frame[p][18];
      frame.length = {mon_frame[p][16], mon_frame[p][17]};
      for (int b = 0; b < 8; b++) frame.correction[63-8*b-:8] = mon_frame[p][22+b];
      for (int b = 0; b < 10; b++) frame.origin[79-8*b-:8] = mon_frame[p][48+b];
      frame.tlv_type = {mon_frame[p][58], mon_frame[p][59]};
      frame.tlv_length = {mon_frame[p][60], mon_frame[p][61]};
      for (int b = 0; b < 6; b++) frame.tlv_org[47-8*b-:8] = mon_frame[p][62+b];
      frame.sfd = mon_sfd[p];
      relay_stress_wire[p].push_back(frame);
    end
  end
end

// Upstream Syncs of the round by index: SFD and end on the slave line, and whether the Follow_Up
// came before the next Sync
realtime relay_stress_sfd[RELAY_STRESS_SYNCS_MAX];
realtime relay_stress_end[RELAY_STRESS_SYNCS_MAX];
bit relay_stress_paired[RELAY_STRESS_SYNCS_MAX];

// Tallies over the run
int relay_stress_syncs_sent;
int relay_stress_fups_sent;
int relay_stress_unpaired;
int relay_stress_wire_syncs;
int relay_stress_wire_fups;
int relay_stress_replaced;
int relay_stress_strict;
int relay_stress_excused_unpaired;
int relay_stress_stall_rounds;
int relay_stress_background;
int relay_stress_lossy_rounds;
int relay_stress_cut;
real relay_stress_gap_min;
real relay_stress_gap_max;
real relay_stress_fup_max;
int relay_stress_fup_after_next;

// Background frame of maximum size and a tready stall on master port m
task automatic relay_stress_load(input int m, input int start_ns, input int hold_ns, input bit background);
  #(start_ns * 1ns);
  if (background) begin
    // An IPv4 first byte, so the Pdelay peer never takes the frame for a Pdelay_Req
    build_other(m, 1514);
    stage[14] = 8'h45;
    tx_send(m, -1, 1'b0);
  end
  if (hold_ns > 0) begin
    sink_hold[m] = 1'b1;
    #(hold_ns * 1ns);
    sink_hold[m] = 1'b0;
  end
endtask

task automatic relay_stress_counters(input int slave, input logic [NP-1:0] masters,
                               output int sync_discards[NP], output int fup_discards[NP],
                               output int sync_received, output int fup_received);
  logic [31:0] data;
  wait_counters_idle();
  for (int p = 0; p < NP; p++) begin
    counter_read(24 * p + 16, data);
    sync_discards[p] = data;
    counter_read(24 * p + 17, data);
    fup_discards[p] = data;
  end
  counter_read(24 * slave, data);
  sync_received = data;
  counter_read(24 * slave + 1, data);
  fup_received = data;
endtask

// Quiet: no stream or line of a master port has frames left, then nothing new for a while
task automatic relay_stress_settle(input logic [NP-1:0] masters);
  int total;
  int last_total;
  last_total = -1;
  forever begin
    bit busy;
    busy = 1'b0;
    for (int m = 0; m < NP; m++)
      if (masters[m] && (sink_hold[m] || mac_out[m] != mac_in[m] || tx_served[m] != tx_request[m]))
        busy = 1'b1;
    total = 0;
    for (int m = 0; m < NP; m++) total += relay_stress_wire[m].size();
    if (!busy && total == last_total) break;
    last_total = total;
    #4000;
  end
endtask

// Checks of one master port after a round whose upstream Syncs have indices 0 to count-1 and
// sequenceIds base to base+count-1
task automatic relay_stress_check_port(input int m, input int round, input int count, input int taken,
                                 input logic [15:0] base, input bit stalled, input bit lossy,
                                 input int discards);
  int sync_index[$];
  int mapped[$];
  int fup_count[$];
  int previous;
  string where;
  where = $sformatf("round %0d port %0d", round, m);

  // Follow_Ups against the Syncs that left before them
  for (int i = 0; i < relay_stress_wire[m].size(); i++) begin
    relay_stress_frame_t frame;
    int owner;
    frame = relay_stress_wire[m][i];
    if (frame.msg_type == MSG_SYNC) begin
      check(frame.flags[9] && frame.domain == 8'd0, $sformatf(
            "%s: Sync %0d left with flags %h in domain %0d", where, frame.seq, frame.flags,
            frame.domain));
      sync_index.push_back(i);
      mapped.push_back(-1);
      fup_count.push_back(0);
      continue;
    end
    if (frame.msg_type != MSG_FOLLOW_UP) continue;
    owner = -1;
    foreach (sync_index[s])
      if (relay_stress_wire[m][sync_index[s]].seq == frame.seq) owner = s;
    check(owner >= 0, $sformatf("%s: Follow_Up %0d left without its Sync", where, frame.seq));
    if (owner < 0) continue;
    fup_count[owner]++;
    check(fup_count[owner] == 1, $sformatf("%s: Sync %0d got a second Follow_Up", where, frame.seq));
    check(frame.domain == 8'd0 && frame.length == 16'd76 && frame.tlv_type == 16'h0003 &&
          frame.tlv_length == 16'd28 && frame.tlv_org == 48'h0080_C200_0001, $sformatf(
          "%s: Follow_Up %0d domain %0d length %0d TLV %h/%0d/%h", where, frame.seq,
          frame.domain, frame.length, frame.tlv_type, frame.tlv_length, frame.tlv_org));
    begin
      int upstream;
      upstream = int'(frame.origin[31:0] - UPSTREAM_ORIGIN[31:0]) - int'(base);
      check(frame.origin[79:32] == UPSTREAM_ORIGIN[79:32] && upstream >= 0 && upstream < count,
            $sformatf("%s: Follow_Up %0d carries origin %h, of no upstream Sync of the round",
                      where, frame.seq, frame.origin));
      if (upstream < 0 || upstream >= count) continue;
      mapped[owner] = upstream;
      check(lossy || relay_stress_paired[upstream], $sformatf(
            "%s: Follow_Up %0d relays upstream Sync %0d, whose Follow_Up came after the next Sync",
            where, frame.seq, int'(base) + upstream));
      check(relay_stress_end[upstream] < relay_stress_wire[m][sync_index[owner]].sfd, $sformatf(
            "%s: Sync %0d left at %.0f ns, before its upstream Sync %0d ended at %.0f ns", where,
            frame.seq, relay_stress_wire[m][sync_index[owner]].sfd, int'(base) + upstream,
            relay_stress_end[upstream]));
      check_correction(frame.correction, relay_stress_sfd[upstream], relay_stress_wire[m][sync_index[owner]].sfd,
                       $sformatf("%s: Follow_Up %0d of upstream Sync %0d", where, frame.seq,
                                 int'(base) + upstream));
    end
  end

  // Every upstream Sync taken leaves once or is counted as replaced
  check(sync_index.size() + discards == taken, $sformatf(
        "%s: %0d Syncs sent and %0d counted as discarded for %0d upstream Syncs", where,
        sync_index.size(), discards, taken));

  // Upstream Syncs in wire order, each at most once. A Sync without a Follow_Up lies between its
  // mapped neighbours, after its upstream Sync ended.
  previous = -1;
  foreach (sync_index[s]) begin
    int next;
    int candidates;
    bit excused_unpaired;
    int first;
    realtime sfd;
    sfd = relay_stress_wire[m][sync_index[s]].sfd;
    if (mapped[s] >= 0) begin
      check(mapped[s] > previous, $sformatf("%s: Sync %0d relays upstream Sync %0d after %0d",
                                            where, relay_stress_wire[m][sync_index[s]].seq,
                                            int'(base) + mapped[s], int'(base) + previous));
      previous = mapped[s];
      relay_stress_wire_fups++;
      continue;
    end
    next = count;
    for (int t = s + 1; t < sync_index.size(); t++)
      if (mapped[t] >= 0) begin
        next = mapped[t];
        break;
      end

    // The one exception: an upstream Sync replaced before its Follow_Up, whose relays are
    // abandoned (Pairing)
    candidates = 0;
    excused_unpaired = 1'b0;
    first = -1;
    for (int u = previous + 1; u < next; u++) begin
      if (relay_stress_end[u] >= sfd) continue;
      if (first < 0) first = u;
      candidates++;
      if (lossy || !relay_stress_paired[u]) excused_unpaired = 1'b1;
    end
    check(candidates > 0, $sformatf(
          "%s: Sync %0d at %.0f ns relays no upstream Sync between %0d and %0d", where,
          relay_stress_wire[m][sync_index[s]].seq, sfd, int'(base) + previous, int'(base) + next));
    check(excused_unpaired, $sformatf(
          "%s: Sync %0d at %.0f ns left two-step with no Follow_Up, upstream Sync %0d to %0d",
          where, relay_stress_wire[m][sync_index[s]].seq, sfd, int'(base) + previous + 1,
          int'(base) + next - 1));
    if (excused_unpaired) relay_stress_excused_unpaired++;
    if (first >= 0) previous = first;
  end

  // Follow_Ups owed to Syncs of a round in which every upstream Sync paired
  foreach (sync_index[s])
    if (mapped[s] >= 0 && !lossy) relay_stress_strict++;
  relay_stress_wire_syncs += sync_index.size();
  relay_stress_replaced += discards;
endtask

task automatic test_relay_stress();
  int slave;
  bit slave_xgmii;
  logic [NP-1:0] masters;
  real byte_ns;
  logic [15:0] seq;
  int sync_discards[NP];
  int fup_discards[NP];
  int sync_received;
  int fup_received;
  int gap_class_rounds[3];

  // Slave port and bring-up
  slave_xgmii = $urandom_range(1, 0);
  slave = slave_xgmii ? $urandom_range(NP - 1, NG) : $urandom_range(NG - 1, 0);
  masters = RELAY_ALL_PORTS & ~(NP'(1) << slave);
  byte_ns = slave_xgmii ? 0.8 : 8.0;
  $display("relay_stress: slave port %0d (%s), master ports 0x%03h", slave,
           slave_xgmii ? "XGMII" : "GMII", masters);
  relay_setup(RELAY_ALL_PORTS, RELAY_ALL_PORTS, FAST_INCREMENT, slave, masters, RELAY_TIMEOUTS);
  peer_mode[slave] = 1;
  for (int p = 0; p < NP; p++) reg_write(16'h0108 + 16'(32 * p), 32'h7F);
  reg_expect(A_AS_CAPABLE, 32'(RELAY_ALL_PORTS), "AS_CAPABLE with Pdelay_Req stopped");
  reg_write(A_IRQ_STATUS, 32'h3FFF);
  #20000;

  relay_stress_syncs_sent = 0;
  relay_stress_fups_sent = 0;
  relay_stress_unpaired = 0;
  relay_stress_wire_syncs = 0;
  relay_stress_wire_fups = 0;
  relay_stress_replaced = 0;
  relay_stress_strict = 0;
  relay_stress_excused_unpaired = 0;
  relay_stress_stall_rounds = 0;
  relay_stress_background = 0;
  relay_stress_lossy_rounds = 0;
  relay_stress_cut = 0;
  relay_stress_gap_min = 1.0e9;
  relay_stress_gap_max = 0.0;
  relay_stress_fup_max = 0.0;
  relay_stress_fup_after_next = 0;
  gap_class_rounds = '{0, 0, 0};
  seq = 16'd1000;

  for (int round = 0; round < RELAY_STRESS_ROUNDS; round++) begin
    int count;
    int gap_class;
    int sync_at[RELAY_STRESS_SYNCS_MAX];
    int fup_at[RELAY_STRESS_SYNCS_MAX];
    int order_kind[$];
    int order_index[$];
    int order_at[$];
    bit stalled;
    bit load_round;
    int master_discards;
    bit lossy;
    int taken;
    int errors_before;
    string loads;
    int before_sync[NP];
    int before_fup[NP];
    int before_rx_sync;
    int before_rx_fup;
    int unpaired;
    realtime start;
    logic [31:0] data;

    // Draws: Sync spacing class, Follow_Up delays, MAC stalls and background frames
    count = $urandom_range(RELAY_STRESS_SYNCS_MAX, 2);
    gap_class = $urandom_range(2, 0);
    gap_class_rounds[gap_class]++;
    // A time already past sends the frame right behind the one before it on the line, so a
    // Follow_Up drawn at its Sync's time pairs and the next Sync of class 0 follows it at once
    sync_at[0] = 0;
    for (int u = 1; u < count; u++)
      case (gap_class)
        0: sync_at[u] = sync_at[u-1] + 1;
        1: sync_at[u] = sync_at[u-1] + $urandom_range(600, 60);
        default: sync_at[u] = sync_at[u-1] + $urandom_range(4000, 600);
      endcase
    for (int u = 0; u < count; u++)
      case ($urandom_range(3, 0))
        0: fup_at[u] = sync_at[u];
        1: fup_at[u] = sync_at[u] + $urandom_range(400, 1);
        default: fup_at[u] = sync_at[u] + $urandom_range(5000, 1);
      endcase

    // Merge into line order, a Sync ahead of a Follow_Up drawn for the same time
    for (int u = 0; u < count; u++)
      for (int kind = 0; kind < 2; kind++) begin
        int at;
        int place;
        at = kind == 0 ? sync_at[u] : fup_at[u];
        place = order_at.size();
        for (int i = 0; i < order_at.size(); i++)
          if (order_at[i] > at || (order_at[i] == at && kind == 0 && order_kind[i] == 1)) begin
            place = i;
            break;
          end
        order_at.insert(place, at);
        order_kind.insert(place, kind);
        order_index.insert(place, u);
      end

    // Upstream Sync u is paired when its Follow_Up is ahead of Sync u+1 on the line
    unpaired = 0;
    for (int u = 0; u < count; u++) begin
      relay_stress_paired[u] = 1'b1;
      if (u + 1 < count)
        foreach (order_at[i]) begin
          if (order_kind[i] == 0 && order_index[i] == u + 1) begin
            relay_stress_paired[u] = 1'b0;
            break;
          end
          if (order_kind[i] == 1 && order_index[i] == u) break;
        end
      if (!relay_stress_paired[u]) unpaired++;
      if (u + 1 < count && fup_at[u] > sync_at[u+1]) relay_stress_fup_after_next++;
    end

    relay_stress_counters(slave, masters, before_sync, before_fup, before_rx_sync, before_rx_fup);
    reg_write(A_IRQ_STATUS, 32'h3FFF);
    for (int p = 0; p < NP; p++) relay_stress_wire[p].delete();

    errors_before = errors;
    loads = "";
    stalled = 1'b0;
    load_round = $urandom_range(1, 0);
    for (int m = 0; m < NP; m++) begin
      bit background;
      int hold_ns;
      if (!load_round || !masters[m] || $urandom_range(2, 0) != 0) continue;
      background = $urandom_range(1, 0);
      hold_ns = $urandom_range(1, 0) ? $urandom_range(8000, 200) : 0;
      if (!background && hold_ns == 0) continue;
      stalled = 1'b1;
      if (background) relay_stress_background++;
      fork
        automatic int port = m;
        automatic int offset = $urandom_range(sync_at[count-1] + 1000, 0);
        automatic int hold = hold_ns;
        automatic bit frame = background;
        begin
          loads = {loads, $sformatf(" port %0d at +%0d ns%s hold %0d ns;", port, offset,
                                    frame ? " 1518-byte frame," : "", hold)};
          relay_stress_load(port, offset, hold, frame);
        end
      join_none
    end
    if (stalled) relay_stress_stall_rounds++;

    // Upstream line
    start = $realtime;
    foreach (order_at[i]) begin
      int u;
      u = order_index[i];
      while ($realtime < start + order_at[i] * 1ns) @(posedge clk);
      if (order_kind[i] == 0) begin
        send_sync(slave, seq + 16'(u), 1'b0, 1'b0);
        relay_stress_syncs_sent++;
      end else begin
        send_follow_up(slave, seq + 16'(u), relay_origin(seq + 16'(u)), 1'b0);
        relay_stress_fups_sent++;
      end
      if (i > 0 && order_kind[i-1] == 0) begin
        relay_stress_sfd[order_index[i-1]] = rx_sfd[slave];
        relay_stress_end[order_index[i-1]] = rx_sfd[slave] + RELAY_STRESS_SYNC_BYTES * byte_ns;
      end
    end
    wait (rx_served[slave] == rx_request[slave]);
    for (int u = 1; u < count; u++) begin
      real gap;
      gap = relay_stress_end[u] - relay_stress_end[u-1];
      if (gap < relay_stress_gap_min) relay_stress_gap_min = gap;
      if (gap > relay_stress_gap_max) relay_stress_gap_max = gap;
    end
    for (int u = 0; u < count; u++)
      if (real'(fup_at[u] - sync_at[u]) > relay_stress_fup_max) relay_stress_fup_max = fup_at[u] - sync_at[u];
    relay_stress_unpaired += unpaired;
    #2000;
    relay_stress_settle(masters);

    // A relay held up by a port whose records wait behind a long frame or a stalled MAC stops
    // taking messages, and the slave port's FIFO then cuts frames. Such a round can lose any
    // upstream frame, so we wait out the Follow_Up timeout of a Sync whose Follow_Up was cut and
    // judge the round only by what was received.
    reg_read(A_IRQ_STATUS, data);
    lossy = data[IRQ_RX_OVERFLOW];
    check(!data[IRQ_FUP_REFUSED] && !data[IRQ_NO_RECORD] && !data[IRQ_SYNC_TIMEOUT], $sformatf(
          "round %0d: IRQ_STATUS 0x%04h", round, data));
    if (lossy) begin
      relay_stress_lossy_rounds++;
      #40000;
    end

    // Counters: nothing lost on receive, the replaced Syncs and late Follow_Ups of the slave port,
    // and on the master ports Syncs replaced and no Follow_Up refused
    relay_stress_counters(slave, masters, sync_discards, fup_discards, sync_received, fup_received);
    taken = sync_received - before_rx_sync;
    if (lossy) begin
      check(taken <= count && fup_received - before_rx_fup <= count &&
            taken + fup_received - before_rx_fup < 2 * count, $sformatf(
            "round %0d: receive overflow, yet slave port %0d received %0d Syncs and %0d Follow_Ups of %0d",
            round, slave, taken, fup_received - before_rx_fup, count));
      relay_stress_cut += 2 * count - taken - (fup_received - before_rx_fup);
    end else begin
      check(taken == count && fup_received - before_rx_fup == count, $sformatf(
            "round %0d: slave port %0d received %0d Syncs and %0d Follow_Ups of %0d", round, slave,
            taken, fup_received - before_rx_fup, count));
      check(sync_discards[slave] - before_sync[slave] == unpaired &&
            fup_discards[slave] - before_fup[slave] == unpaired, $sformatf(
            "round %0d: slave port %0d discarded %0d Syncs and %0d Follow_Ups, expected %0d replaced",
            round, slave, sync_discards[slave] - before_sync[slave],
            fup_discards[slave] - before_fup[slave], unpaired));
    end
    master_discards = 0;
    for (int m = 0; m < NP; m++) begin
      if (!masters[m]) continue;
      master_discards += sync_discards[m] - before_sync[m];
      check(fup_discards[m] == before_fup[m], $sformatf(
            "round %0d: %0d Follow_Ups discarded on port %0d", round, fup_discards[m] - before_fup[m],
            m));
      relay_stress_check_port(m, round, count, taken, seq, stalled, lossy,
                        sync_discards[m] - before_sync[m]);
    end
    reg_read(A_LAST_DISCARD, data);
    if (!lossy && (unpaired > 0 || master_discards > 0)) begin
      int port;
      port = int'(data[15:12]);
      check((data[7:0] == 8'(RSN_REPLACED) && data[11:8] == MSG_SYNC) ||
            (port == slave && data[7:0] == 8'(RSN_FUP_LATE) && data[11:8] == MSG_FOLLOW_UP),
            $sformatf("round %0d: LAST_DISCARD 0x%04h", round, data));
    end
    reg_read(A_IRQ_STATUS, data);
    // A failed round is dumped whole: the upstream line, the loads and every master port's wire
    if (errors != errors_before) begin
      $display("relay_stress: round %0d started at %.0f ns, loads:%s", round, start, loads);
      foreach (order_at[i])
        $display("  upstream %s %0d drawn at +%0d ns%s", order_kind[i] == 0 ? "Sync" : "Follow_Up",
                 seq + 16'(order_index[i]), order_at[i], order_kind[i] == 0 ? $sformatf(
                 ", SFD %.0f end %.0f, %s", relay_stress_sfd[order_index[i]], relay_stress_end[order_index[i]],
                 relay_stress_paired[order_index[i]] ? "paired" : "replaced") : "");
      for (int m = 0; m < NP; m++)
        if (masters[m])
          foreach (relay_stress_wire[m][i])
            $display("  port %0d %s %0d at %.0f ns, origin ns %0d", m,
                     relay_stress_wire[m][i].msg_type == MSG_SYNC ? "Sync" : "Follow_Up",
                     relay_stress_wire[m][i].seq, relay_stress_wire[m][i].sfd,
                     relay_stress_wire[m][i].origin[31:0] - UPSTREAM_ORIGIN[31:0]);
      $display("  IRQ_STATUS 0x%04h at %.0f ns", data, $realtime);
    end
    $display("relay_stress: round %0d, %0d Syncs, spacing class %0d, %0d replaced before their Follow_Up%s",
             round, count, gap_class, unpaired, stalled ? ", MACs stalled" : "");
    seq += 16'(count);
  end

  $display("relay_stress: %0d rounds (%0d back to back, %0d at 60 to 600 ns, %0d at 0.6 to 4 us), %0d with stalls, %0d background frames",
           RELAY_STRESS_ROUNDS, gap_class_rounds[0], gap_class_rounds[1], gap_class_rounds[2],
           relay_stress_stall_rounds, relay_stress_background);
  $display("relay_stress: %0d rounds with a receive overflow on the slave port, %0d upstream frames cut",
           relay_stress_lossy_rounds, relay_stress_cut);
  $display("relay_stress: upstream %0d Syncs and %0d Follow_Ups, %0d Follow_Ups after the next Sync, %0d Syncs replaced; Sync ends %.0f to %.0f ns apart, Follow_Ups up to %.0f ns after their Sync",
           relay_stress_syncs_sent, relay_stress_fups_sent, relay_stress_fup_after_next, relay_stress_unpaired,
           relay_stress_gap_min, relay_stress_gap_max, relay_stress_fup_max);
  $display("relay_stress: master ports sent %0d Syncs and %0d Follow_Ups, %0d Syncs counted replaced; %0d Follow_Ups owed in rounds where every upstream Sync paired; no Follow_Up for %0d Syncs of replaced or cut upstream Syncs",
           relay_stress_wire_syncs, relay_stress_wire_fups, relay_stress_replaced, relay_stress_strict,
           relay_stress_excused_unpaired);
  check(relay_stress_unpaired > 0 && relay_stress_fup_after_next > 0 && relay_stress_stall_rounds > 0 &&
        relay_stress_strict > 0 && gap_class_rounds[0] > 0, "relay_stress: a stimulus class was not drawn");
  relay_end();
endtask
