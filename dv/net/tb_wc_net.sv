// Network of up to four wc_gptp instances and four ideal-time nodes, wired at run time
`timescale 1ns / 1fs
module tb_wc_net;
  import wc_tb_pkg::*;
  import wc_model_bmca_pkg::*;
  import wc_net_pkg::*;

  localparam int NI = 4;
  localparam int NN = 4;
  localparam int NP = 10;
  localparam int ND = 4;
  localparam int FIRST_XGMII = 8;
  localparam int SRC_NONE = 0;
  localparam int SRC_DUT = 1;
  localparam int SRC_NODE = 2;

  string test = "dr1";
  int log_interval = -12;

  // Lengths a short form may set; zero keeps the test's own figure
  int syncs = 0;
  int settle_us = 0;
  int window_us = 0;
  int failures = 0;
  int checks = 0;
  string dump_path;
  int dump_fd = 0;
  int dump_count = 0;

  // Register map
  localparam logic [15:0] R_IRQ_STATUS = 16'h0070;
  localparam logic [15:0] R_AS_CAPABLE = 16'h0084;
  localparam logic [15:0] R_ROLE_D0 = 16'h0088;
  localparam logic [15:0] R_LAST_DISCARD = 16'h0098;
  localparam logic [15:0] R_PRIORITY_D0 = 16'h00A0;
  localparam logic [15:0] R_CLOCK_QUALITY_D0 = 16'h00A4;
  localparam logic [15:0] R_ONE_STEP_ENABLE = 16'h0064;
  localparam logic [15:0] R_TIME_BUS_DOMAIN = 16'h006C;
  localparam logic [15:0] R_COUNTER = 16'h1000;
  localparam int COUNTER_STEP = 250;
  localparam int COUNTER_EVENT_OVERFLOW = 251;

  // Unit windows
  localparam logic [15:0] SERVO = 16'h3400;
  localparam logic [15:0] VCLK = 16'h3800;
  localparam logic [15:0] TIO = 16'h3C00;
  localparam logic [15:0] S_CONTROL = SERVO + 16'h200;
  localparam logic [15:0] S_COMMAND = SERVO + 16'h204;
  localparam logic [15:0] S_STATUS = SERVO + 16'h208;
  localparam logic [15:0] S_STEP_COUNT = SERVO + 16'h20C;
  localparam logic [15:0] T_EVT_CTRL = TIO + 16'h100;
  localparam logic [15:0] T_EVT_STATUS = TIO + 16'h104;
  localparam logic [15:0] T_EVT_SEC = TIO + 16'h108;
  localparam logic [15:0] T_EVT_NS = TIO + 16'h10C;
  localparam logic [15:0] T_EVT_DROPPED = TIO + 16'h110;
  localparam logic [15:0] T_TIME_STATUS = TIO + 16'h114;

  bit servo_used[NI];
  int trim_reads[NI];

  function automatic logic [15:0] r_port_domain(int p, int d, int field);
    return 16'h0400 + 16'(16 * (4 * p + d) + 4 * field);
  endfunction

  // Wiring: the receive side of every port and node names its source
  int src_kind[NI][NP];
  int src_a[NI][NP];
  int src_b[NI][NP];
  int node_inst[NN];
  int node_port[NN];
  real dut_delay[NI][NP];
  bit dut_cable_up[NI][NP];
  real node_delay[NN];
  bit node_cable_up[NN];

  logic [NI-1:0][NP-1:0] h_tx_clk, h_rx_clk, lk_clk;
  logic [NI-1:0][NP-1:0][63:0] h_txd, h_rxd, lk_d;
  logic [NI-1:0][NP-1:0][7:0] h_txc, h_rxc, lk_c;
  logic [NN-1:0] n_tx_clk, n_rx_clk, nl_clk;
  logic [NN-1:0][63:0] n_txd, n_rxd, nl_d;
  logic [NN-1:0][7:0] n_txc, n_rxc, nl_c;

  for (genvar i = 0; i < NI; i++) begin : inst
    wc_dut_harness #(.INST(i)) h (
        .phy_tx_clk(h_tx_clk[i]),
        .phy_txd(h_txd[i]),
        .phy_txc(h_txc[i]),
        .phy_rx_clk(h_rx_clk[i]),
        .phy_rxd(h_rxd[i]),
        .phy_rxc(h_rxc[i])
    );

    for (genvar p = 0; p < NP; p++) begin : port
      localparam bit X = p >= FIRST_XGMII;
      wc_link #(.XGMII(X)) cable (
          .tx_clk(h_tx_clk[i][p]),
          .txd(h_txd[i][p]),
          .txc(h_txc[i][p]),
          .rx_clk(lk_clk[i][p]),
          .rxd(lk_d[i][p]),
          .rxc(lk_c[i][p])
      );
      always @(dut_delay[i][p], dut_cable_up[i][p]) begin
        cable.delay_ns = dut_delay[i][p];
        cable.up = dut_cable_up[i][p];
      end

      assign h_rx_clk[i][p] = src_kind[i][p] == SRC_DUT ? lk_clk[src_a[i][p]][src_b[i][p]] :
          src_kind[i][p] == SRC_NODE ? nl_clk[src_a[i][p]] : h_tx_clk[i][p];
      assign h_rxd[i][p] = src_kind[i][p] == SRC_DUT ? lk_d[src_a[i][p]][src_b[i][p]] :
          src_kind[i][p] == SRC_NODE ? nl_d[src_a[i][p]] : (X ? {8{8'h07}} : 64'd0);
      assign h_rxc[i][p] = src_kind[i][p] == SRC_DUT ? lk_c[src_a[i][p]][src_b[i][p]] :
          src_kind[i][p] == SRC_NODE ? nl_c[src_a[i][p]] : (X ? 8'hFF : 8'h00);

      // Every frame on the wire in both directions goes to the checks
      initial
        forever begin
          wire_frame f;
          wait (h.port[p].tx_mon.frames.size() != 0);
          f = h.port[p].tx_mon.frames.pop_front();
          on_frame(i, p, 1, f);
        end
      initial
        forever begin
          wire_frame f;
          wait (h.port[p].rx_mon.frames.size() != 0);
          f = h.port[p].rx_mon.frames.pop_front();
          on_frame(i, p, 0, f);
        end
    end
  end

  // Nodes: GMII end stations with ideal time; frames queued for a node go out in order
  bytes_t node_queue[NN][$];
  int node_sync_queue[NN][$];
  bit node_started[NN];
  bit node_responder[NN];
  bit node_initiator[NN];
  longint node_epoch;
  longint node_origin_offset[NN];

  for (genvar k = 0; k < NN; k++) begin : nodes
    wc_node #(.XGMII(0)) node (
        .tx_clk(n_tx_clk[k]),
        .txd(n_txd[k]),
        .txc(n_txc[k]),
        .rx_clk(n_rx_clk[k]),
        .rxd(n_rxd[k]),
        .rxc(n_rxc[k])
    );
    wc_link #(.XGMII(0)) cable (
        .tx_clk(n_tx_clk[k]),
        .txd(n_txd[k]),
        .txc(n_txc[k]),
        .rx_clk(nl_clk[k]),
        .rxd(nl_d[k]),
        .rxc(nl_c[k])
    );
    always @(node_delay[k], node_cable_up[k]) begin
      cable.delay_ns = node_delay[k];
      cable.up = node_cable_up[k];
    end
    always @(node_responder[k], node_initiator[k]) begin
      node.responder = node_responder[k];
      node.initiator = node_initiator[k];
    end
    assign n_rx_clk[k] = node_inst[k] >= 0 ? lk_clk[node_inst[k]][node_port[k]] : 1'b0;
    assign n_rxd[k] = node_inst[k] >= 0 ? lk_d[node_inst[k]][node_port[k]] : 64'd0;
    assign n_rxc[k] = node_inst[k] >= 0 ? lk_c[node_inst[k]][node_port[k]] : 8'd0;

    initial begin
      node.clock_id = 64'h0011_22FF_FE00_0010 | 64'(k);
      node.mac = 48'h02_11_22_00_10_00 | 48'(k);
      node.port_number = 1;
      node.epoch = node_epoch;
      wait (node_started[k]);
      node.epoch = node_epoch;
      node.start(0.37 * k + 0.11);
    end
    initial
      forever begin
        real launch;
        wait (node_queue[k].size() != 0);
        node.transmit(node_queue[k].pop_front(), launch);
      end
    // Two-step Sync and Follow_Up; the origin may carry an offset from the node's ideal time,
    // which leaves its peer-delay timestamps alone
    initial
      forever begin
        automatic ptp_fields f = new();
        bytes_t frame;
        real launch;
        wait (node_sync_queue[k].size() != 0);
        f.msg_type = T_SYNC;
        f.domain = node_sync_queue[k].pop_front();
        f.flags = FLAG_TWO_STEP;
        f.src_clock = node.clock_id;
        f.src_port = 1;
        f.seq = node.sync_seq++;
        f.log_interval = log_interval & 8'hFF;
        frame = build_frame(f, node.mac);
        node.transmit(frame, launch);
        #200;
        f.msg_type = T_FOLLOW_UP;
        f.flags = 0;
        node.set_timestamp(f, node.time_at(launch) + node_origin_offset[k] * SCALE);
        frame = build_frame(f, node.mac);
        node.transmit(frame, launch);
      end
  end

  // Cycle watchdog on the first instance's core clock
  longint cycles = 0;
  longint cycle_limit = 6_000_000;
  always @(posedge inst[0].h.core_clk) begin
    cycles++;
    if (cycles > cycle_limit) $fatal(1, "watchdog: %0d core cycles without an end", cycles);
  end

  // Cases. A suite run makes the checks of several tests in turn on one bring-up, and each
  // test is a case with its own verdict. A failed check goes to the case of its instance if
  // one is set (two cases on different instances may run side by side), otherwise to the
  // current case, and outside every case to the run.
  localparam int MAX_CASES = 16;
  string case_names[MAX_CASES];
  int case_count = 0;
  int case_index = -1;
  int instance_case[NI] = '{-1, -1, -1, -1};
  int check_inst = -1;
  int case_checks[MAX_CASES];
  int case_failures[MAX_CASES];
  string case_reason[MAX_CASES];
  int run_failures = 0;

  function automatic void check_case(int target, bit ok, string text);
    checks++;
    if (target >= 0) case_checks[target]++;
    if (ok) return;
    failures++;
    if (target < 0) begin
      run_failures++;
      if (failures < 40) $error("[%0.1f ns] %s", $realtime, text);
    end else begin
      case_failures[target]++;
      if (case_failures[target] == 1) case_reason[target] = text;
      if (case_failures[target] < 20)
        $display("[%0.1f ns] %s: check failed: %s", $realtime, case_names[target], text);
    end
  endfunction

  function automatic void check(bit ok, string text, int inst = -1);
    int who = inst >= 0 ? inst : check_inst;
    check_case(who >= 0 && who < NI && instance_case[who] >= 0 ? instance_case[who] : case_index, ok, text);
  endfunction

  // Instance access by run-time index
  task automatic reg_write(int i, logic [15:0] addr, logic [31:0] data);
    case (i)
      0: inst[0].h.write_reg(addr, data);
      1: inst[1].h.write_reg(addr, data);
      2: inst[2].h.write_reg(addr, data);
      3: inst[3].h.write_reg(addr, data);
      default: $fatal(1, "no instance %0d", i);
    endcase
  endtask

  task automatic reg_read(int i, logic [15:0] addr, output logic [31:0] data);
    case (i)
      0: inst[0].h.read_reg(addr, data);
      1: inst[1].h.read_reg(addr, data);
      2: inst[2].h.read_reg(addr, data);
      3: inst[3].h.read_reg(addr, data);
      default: $fatal(1, "no instance %0d", i);
    endcase
  endtask

  task automatic set_link(int i, int p, bit up);
    case (i)
      0: inst[0].h.set_link(p, up);
      1: inst[1].h.set_link(p, up);
      2: inst[2].h.set_link(p, up);
      3: inst[3].h.set_link(p, up);
      default: ;
    endcase
  endtask

  task automatic set_background(int i, int p, bit on);
    case (i)
      0: inst[0].h.set_port_background(p, on);
      1: inst[1].h.set_port_background(p, on);
      2: inst[2].h.set_port_background(p, on);
      3: inst[3].h.set_port_background(p, on);
      default: ;
    endcase
  endtask

  task automatic set_node_background(int k, bit on);
    case (k)
      0: nodes[0].node.phy.background = on;
      1: nodes[1].node.phy.background = on;
      2: nodes[2].node.phy.background = on;
      3: nodes[3].node.phy.background = on;
      default: ;
    endcase
  endtask

  function automatic bit [63:0] instance_clock(int i);
    return 64'h0200_00FF_FE00_0000 | 64'(i + 1);
  endfunction

  function automatic bit [63:0] node_clock(int k);
    return 64'h0011_22FF_FE00_0010 | 64'(k);
  endfunction

  function automatic bit [47:0] node_mac(int k);
    return 48'h02_11_22_00_10_00 | 48'(k);
  endfunction

  function automatic real random_delay();
    return 5.0 + ($urandom % 49501) / 100.0;
  endfunction

  // Topology: cables between two instance ports or an instance port and a node
  bmca_net model;
  int used_instances = 0;
  bit [NP-1:0] cabled[NI];

  task automatic cable_dut(int i, int p, int j, int q, real delay = -1.0);
    if (delay < 0) delay = random_delay();
    if ((p >= FIRST_XGMII) != (q >= FIRST_XGMII)) $fatal(1, "cable between a GMII and an XGMII port");
    src_kind[i][p] = SRC_DUT;
    src_a[i][p] = j;
    src_b[i][p] = q;
    src_kind[j][q] = SRC_DUT;
    src_a[j][q] = i;
    src_b[j][q] = p;
    dut_delay[i][p] = delay + ($urandom % 200) / 100.0;
    dut_delay[j][q] = delay;
    dut_cable_up[i][p] = 1;
    dut_cable_up[j][q] = 1;
    cabled[i][p] = 1;
    cabled[j][q] = 1;
    model.connect(i, p, j, q);
  endtask

  task automatic cable_node(int k, int i, int p, real delay = -1.0);
    if (delay < 0) delay = random_delay();
    if (p >= FIRST_XGMII) $fatal(1, "nodes are GMII");
    src_kind[i][p] = SRC_NODE;
    src_a[i][p] = k;
    node_inst[k] = i;
    node_port[k] = p;
    node_delay[k] = delay;
    dut_delay[i][p] = delay + ($urandom % 200) / 100.0;
    node_cable_up[k] = 1;
    dut_cable_up[i][p] = 1;
    cabled[i][p] = 1;
    node_started[k] = 1;
    model.connect(i, p, NI + k, 0);
  endtask

  // Bring up: clocks, resets, identity, LocalClock, intervals, ports with a cable

  task automatic start_instance(int i, real ppm);
    longint load = (longint'(1000 * (i + 1)) * NS_PER_SEC + NS_PER_SEC - 1_500_000
                    - ($urandom % 100_000)) * SCALE;
    case (i)
      0: begin inst[0].h.start_clocks(ppm); inst[0].h.release_resets(); inst[0].h.configure(load, log_interval, log_interval); end
      1: begin inst[1].h.start_clocks(ppm); inst[1].h.release_resets(); inst[1].h.configure(load, log_interval, log_interval); end
      2: begin inst[2].h.start_clocks(ppm); inst[2].h.release_resets(); inst[2].h.configure(load, log_interval, log_interval); end
      3: begin inst[3].h.start_clocks(ppm); inst[3].h.release_resets(); inst[3].h.configure(load, log_interval, log_interval); end
      default: ;
    endcase
    for (int p = 0; p < NP; p++) begin
      if (!cabled[i][p]) set_link(i, p, 0);
      for (int d = 0; d < ND; d++) begin
        reg_write(i, r_port_domain(p, d, 2), 32'(log_interval & 8'hFF));
        reg_write(i, r_port_domain(p, d, 3), 32'(log_interval & 8'hFF));
      end
    end
    for (int d = 0; d < ND; d++) begin
      system_identity_t id = model.systems[i].identity[d];
      reg_write(i, R_PRIORITY_D0 + 16'(8 * d), {id.priority2, id.clock_accuracy, id.clock_class, id.priority1});
      reg_write(i, R_CLOCK_QUALITY_D0 + 16'(8 * d), {8'd0, 8'hA0, id.variance});
    end
  endtask

  // Domains, external configuration and desired roles, then the ports
  task automatic enable_instance(int i);
    bmca_system s = model.systems[i];
    logic [ND-1:0] domains = 0, external = 0;
    for (int d = 0; d < ND; d++) begin
      domains[d] = s.domain_enabled[d];
      external[d] = s.external[d];
      if (s.external[d])
        for (int p = 0; p < NP; p++) reg_write(i, r_port_domain(p, d, 0), 32'(s.desired_role[d][p]));
    end
    reg_write(i, 16'h0014, 32'(external));
    reg_write(i, 16'h0010, 32'(domains));
    reg_write(i, 16'h000C, 32'(cabled[i]));
  endtask

  task automatic bring_up(int count, real ppm_spread = 60.0);
    used_instances = count;
    for (int i = 0; i < count; i++) begin
      automatic int index = i;
      automatic real ppm = ppm_spread * (($urandom % 2001) / 1000.0 - 1.0);
      fork
        begin
          start_instance(index, ppm);
          $display("[tb] instance %0d at %0.2f ppm", index, ppm);
        end
      join_none
    end
    wait fork;
    for (int i = 0; i < count; i++) enable_instance(i);
  endtask

  task automatic wait_as_capable(int i, logic [NP-1:0] ports, real limit_ns = 1.5e6);
    logic [31:0] value;
    real start = $realtime;
    do begin
      #20us;
      reg_read(i, R_AS_CAPABLE, value);
    end while ((value[NP-1:0] & ports) != ports && $realtime - start < limit_ns);
    check((value[NP-1:0] & ports) == ports,
          $sformatf("AS_CAPABLE of instance %0d is %03h, ports %03h expected", i, value[NP-1:0], ports), i);
  endtask

  // Grandmaster nodes: Announce and Signaling of every capable domain, Syncs on request
  bit node_announces[NN][ND];
  bit node_signals[NN][ND];
  int node_an_seq[NN][ND];
  int node_sig_seq[NN][ND];
  bit node_stop[NN];

  task automatic node_send_announce(int k, int d);
    bmca_system s = model.systems[NI+k];
    path_t path = s.path_prefix[d];
    path.push_back(node_clock(k));
    node_queue[k].push_back(build_announce(d, node_an_seq[k][d]++, node_clock(k), 1, s.identity[d], 0,
                                           path, 1, node_mac(k), log_interval));
  endtask

  initial begin : node_beacons
    wait (test != "");
    forever begin
      #(244140.625 * 0.97);
      for (int k = 0; k < NN; k++) begin
        if (!node_started[k] || node_stop[k]) continue;
        for (int d = 0; d < ND; d++) begin
          if (node_announces[k][d]) node_send_announce(k, d);
          if (node_signals[k][d])
            node_queue[k].push_back(build_signaling(d, node_sig_seq[k][d]++, node_clock(k), 1,
                                                    log_interval, node_mac(k)));
        end
      end
    end
  end

  // Frame checks. Before settled_at only the decode is checked; from then on every Announce,
  // Sync and Signaling must agree with the model.
  real settled_at = 1.0e30;
  int second_at_us = 0;
  int sent[NI][NP][ND][16];
  int received[NI][NP][ND][16];
  int last_sync_seq[NI][NP][ND];
  bit sync_open[NI][NP][ND];
  int fup_missing = 0;
  int one_step_syncs[NI][NP];
  int reordered = 0;
  int announce_seq[NI][NP][ND];
  int announces_checked = 0;
  int announces_checked_on[NI][NP];
  int last_path_length[NI][NP];
  int node_frames_dumped = 0;
  int signaling_checked = 0;
  bit [NP-1:0] bmca_domains_checked = '1;

  function automatic void dump(int i, int p, wire_frame f, ptp_msg m, string extra);
    if (dump_fd == 0) return;
    $fwrite(dump_fd, "frame %0d %0d %0d %0d ", dump_count, longint'(f.t_pin * 1000.0), i, p);
    foreach (f.data[b]) $fwrite(dump_fd, "%02x", f.data[b]);
    $fwrite(dump_fd, "\n");
    $fwrite(dump_fd,
            "expect %0d ptp.v2.messagetype=%0d ptp.v2.sequenceid=%0d ptp.v2.domainnumber=%0d ptp.v2.majorsdoid=%0d ptp.v2.messagelength=%0d%s\n",
            dump_count, m.msg_type, m.seq, m.domain, m.major_sdo, m.length, extra);
    dump_count++;
  endfunction

  // Checks of a frame, an edge or a bus sample belong to the case of their instance
  function automatic void on_frame(int i, int p, bit tx, wire_frame f);
    check_inst = i;
    frame_checks(i, p, tx, f);
    check_inst = -1;
  endfunction

  function automatic void frame_checks(int i, int p, bit tx, wire_frame f);
    ptp_msg m;
    int d;
    if (f.error || !fcs_ok(f.data)) begin
      if (tx && !f.error) check(0, $sformatf("instance %0d port %0d sent a frame with a bad FCS", i, p));
      return;
    end
    m = parse_frame(f.data);
    if (m == null) return;
    d = m.domain;
    if (d >= ND) d = ND - 1;
    if (!tx) begin
      received[i][p][d][m.msg_type]++;
      // The nodes' own Announce and Signaling frames go through the decode check too
      if (src_kind[i][p] == SRC_NODE && node_frames_dumped < 40) begin
        int k = src_a[i][p];
        if (m.msg_type == T_ANNOUNCE) begin
          announce_info a = model.systems[NI+k].announce(d, 0);
          announce_msg got = parse_announce(f.data);
          a.path = got.path;
          dump(i, p, f, m, announce_expect(a, d));
          node_frames_dumped++;
        end else if (m.msg_type == T_SIGNALING) begin
          dump(i, p, f, m, signaling_expect(node_clock(k), 1, log_interval));
          node_frames_dumped++;
        end
      end
      return;
    end
    sent[i][p][d][m.msg_type]++;
    case (m.msg_type)
      T_ANNOUNCE: check_announce(i, p, f, m);
      T_SIGNALING: check_signaling(i, p, f, m);
      T_SYNC: begin
        if (!m.two_step()) begin
          one_step_syncs[i][p]++;
          check(m.length == 76, $sformatf("instance %0d port %0d one-step Sync of %0d bytes", i, p, m.length));
        end
        if (sync_open[i][p][d]) fup_missing++;
        sync_open[i][p][d] = m.two_step();
        last_sync_seq[i][p][d] = m.seq;
        if ($realtime > settled_at && !model.systems[i].external[d])
          check(model.systems[i].role[d][p] == ROLE_MASTER,
                $sformatf("instance %0d port %0d sent Sync seq %0d in domain %0d as %s", i, p, m.seq, d,
                          role_name(model.systems[i].role[d][p])));
        dump(i, p, f, m, "");
      end
      T_FOLLOW_UP: begin
        if (!sync_open[i][p][d] || m.seq != last_sync_seq[i][p][d]) begin
          reordered++;
          check(0, $sformatf("instance %0d port %0d domain %0d Follow_Up seq %0d does not follow its Sync (last Sync %0d)",
                             i, p, d, m.seq, last_sync_seq[i][p][d]));
        end
        sync_open[i][p][d] = 0;
        dump(i, p, f, m, "");
      end
      default: dump(i, p, f, m, "");
    endcase
  endfunction

  function automatic void check_announce(int i, int p, wire_frame f, ptp_msg m);
    announce_msg a = parse_announce(f.data);
    announce_info want;
    string extra = "";
    if (a == null) begin
      check(0, $sformatf("instance %0d port %0d sent an Announce too short to decode", i, p));
      return;
    end
    check(a.length == AN_BASE_LENGTH + (a.path_present ? 4 + a.path_length_field : 0),
          $sformatf("instance %0d port %0d Announce messageLength %0d with a path-trace length of %0d",
                    i, p, a.length, a.path_length_field));
    check(a.src_clock == instance_clock(i) && a.src_port == p + 1,
          $sformatf("instance %0d port %0d Announce from %016h port %0d", i, p, a.src_clock, a.src_port));
    check(a.flags == FLAG_PTP_TIMESCALE && a.utc_offset == 0 && a.time_source == 'hA0,
          $sformatf("instance %0d port %0d Announce flags %04h currentUtcOffset %0d timeSource %02h",
                    i, p, a.flags, a.utc_offset, a.time_source));
    // One sequenceId per request; a request replaced before it was sent leaves a gap
    check(((a.seq - announce_seq[i][p][a.domain % ND]) & 16'hFFFF) < 4,
          $sformatf("instance %0d port %0d domain %0d Announce sequenceId %0d, %0d expected", i, p, a.domain,
                    a.seq, announce_seq[i][p][a.domain % ND]));
    announce_seq[i][p][a.domain % ND] = (a.seq + 1) % 65536;
    if ($realtime > settled_at) begin
      want = model.systems[i].announce(a.domain, p);
      if (!want.valid) begin
        check(0, $sformatf("instance %0d port %0d sent an Announce in domain %0d as %s", i, p, a.domain,
                           role_name(model.systems[i].role[a.domain][p])));
      end else begin
        announces_checked++;
        announces_checked_on[i][p]++;
        last_path_length[i][p] = a.path_present ? a.path.size() : -1;
        check(a.vector.root == want.vector.root && a.vector.steps_removed == want.vector.steps_removed,
              $sformatf("instance %0d port %0d domain %0d Announce gm %016h p1 %0d steps %0d, model gm %016h p1 %0d steps %0d",
                        i, p, a.domain, a.vector.root.clock_identity, a.vector.root.priority1,
                        a.vector.steps_removed, want.vector.root.clock_identity,
                        want.vector.root.priority1, want.vector.steps_removed));
        check(a.path_present == want.path_present && a.path == want.path,
              $sformatf("instance %0d port %0d domain %0d path trace of %0d entries (present %0d), model %0d (present %0d)",
                        i, p, a.domain, a.path.size(), a.path_present, want.path.size(), want.path_present));
        check(a.log_interval == (log_interval & 255),
              $sformatf("instance %0d port %0d Announce logMessageInterval %0d", i, p, a.log_interval));
        extra = announce_expect(want, a.domain);
      end
    end
    dump(i, p, f, m, extra);
  endfunction

  function automatic void check_signaling(int i, int p, wire_frame f, ptp_msg m);
    signaling_msg s = parse_signaling(f.data);
    if (s == null) begin
      check(0, $sformatf("instance %0d port %0d sent a Signaling message too short to decode", i, p));
      return;
    end
    signaling_checked++;
    check(s.length == SIG_LENGTH && s.tlv_type == TLV_GPTP_CAPABLE && s.tlv_length == 12
              && s.org_id == 'h0080C2 && s.org_subtype == SUBTYPE_GPTP_CAPABLE
              && s.target_clock == '1 && s.target_port == 'hFFFF,
          $sformatf("instance %0d port %0d Signaling: length %0d tlv %04h/%0d org %06h/%0d target %016h/%04h",
                    i, p, s.length, s.tlv_type, s.tlv_length, s.org_id, s.org_subtype, s.target_clock,
                    s.target_port));
    dump(i, p, f, m, signaling_expect(instance_clock(i), p + 1, s.log_capable_interval));
  endfunction

  // End of a test: the pcap decode and the verdict
  task automatic finish(int min_checks);
    int status;
    #20us;
    check(inst[0].h.mac_errors() + inst[1].h.mac_errors() + inst[2].h.mac_errors()
              + inst[3].h.mac_errors() == 0, "MAC BFM protocol errors");
    check(inst[0].h.axil.errors + inst[1].h.axil.errors + inst[2].h.axil.errors + inst[3].h.axil.errors == 0,
          "register accesses with an error response");
    check(checks >= min_checks, $sformatf("only %0d checks ran, %0d needed", checks, min_checks));
    $fclose(dump_fd);
    dump_fd = 0;
    if (servo_fd != 0) begin
      for (int i = 0; i < NI; i++)
        if (servo_used[i]) begin
          logic [31:0] servo_status;
          reg_read(i, S_STATUS, servo_status);
          servo_log($sformatf("state %0d %0d %0d %0d", i, servo_cycle[i], servo_status[3:0],
                              servo_status[7:4]));
        end
      $fclose(servo_fd);
      servo_fd = 0;
      status = $system($sformatf("python3 dv/model/servo_model.py check %sservo.txt",
                                 dump_path.substr(0, dump_path.len() - 11)));
      check(status == 0, "servo model check failed");
      check(clock_backward == 0, $sformatf("%0d updates moved a domain clock backward without a step", clock_backward));
      for (int i = 0; i < NI; i++)
        if (servo_used[i]) begin
          $display("[copy] instance %0d: %0d cycles of the time bus against the running copy, %0d off, %0d reloads, %0d updates trimmed +1 %0d -1 %0d, worst distance from the formula %0.1f fs, %0d trim reads",
                   i, wc_model_time_pkg::bus_cycles[i], wc_model_time_pkg::bus_mismatches[i],
                   wc_model_time_pkg::reloads[i], wc_model_time_pkg::updates_checked[i],
                   wc_model_time_pkg::trims_up[i], wc_model_time_pkg::trims_down[i],
                   real'(wc_model_time_pkg::worst_distance[i]) * 1.0e6 / 1099511627776.0, trim_reads[i]);
          check(wc_model_time_pkg::bus_mismatches[i] == 0,
                $sformatf("instance %0d: %0d cycles of the time bus off the running copy", i,
                          wc_model_time_pkg::bus_mismatches[i]));
        end
    end
    if (dump_count != 0) begin
      status = $system($sformatf("python3 dv/model/check_pcap.py %s", dump_path));
      check(status == 0, $sformatf("pcap check of %s failed", dump_path));
    end
    $display("[tb] %s: %0d checks, %0d Announces and %0d Signaling checked against the model, %0d frames decoded",
             test, checks, announces_checked, signaling_checked, dump_count);
    if (failures == 0) $display("TEST PASSED (%s, %0d checks)", test, checks);
    else $fatal(1, "TEST FAILED (%s): %0d of %0d checks failed", test, failures, checks);
    $finish;
  endtask

  // Frames of a suite go to numbered dump files, a new one at every case boundary, so that
  // each case decodes the frames of its own time
  string dump_dir;
  int dump_file = 0;
  int dump_file_frames[$];
  int dump_file_result[$];
  int dump_file_start = 0;

  function automatic string dump_file_name(int n);
    return n == 0 ? dump_path : $sformatf("%sframes_%0d.txt", dump_dir, n);
  endfunction

  function automatic void rotate_dump();
    $fclose(dump_fd);
    dump_file_frames.push_back(dump_count - dump_file_start);
    dump_file_result.push_back(0);
    dump_file_start = dump_count;
    dump_file++;
    dump_fd = $fopen(dump_file_name(dump_file), "w");
    if (dump_fd == 0) $fatal(1, "cannot open %s", dump_file_name(dump_file));
  endfunction

  function automatic int mac_error_total();
    return inst[0].h.mac_errors() + inst[1].h.mac_errors() + inst[2].h.mac_errors() + inst[3].h.mac_errors();
  endfunction

  function automatic int axil_error_total();
    return inst[0].h.axil.errors + inst[1].h.axil.errors + inst[2].h.axil.errors + inst[3].h.axil.errors;
  endfunction

  function automatic int copy_off_total();
    int n = 0;
    for (int i = 0; i < NI; i++) n += wc_model_time_pkg::bus_mismatches[i];
    return n;
  endfunction

  int case_first_file[MAX_CASES];
  int case_mac_errors[MAX_CASES];
  int case_axil_errors[MAX_CASES];
  int case_backward[MAX_CASES];
  int case_copy_off[MAX_CASES];
  real case_start[MAX_CASES];

  // MAC and register errors while no case is open belong to the run
  int open_cases = 0;
  int outside_mac_errors = 0;
  int outside_axil_errors = 0;
  int mark_mac_errors = 0;
  int mark_axil_errors = 0;
  int servo_model_result = 0;

  // CPU seconds of the simulator so far, for the figures of each case
  function automatic void cpu_mark(string what);
    $display("[tb] %s at %0.1f us", what, $realtime / 1000.0);
    void'($system("ps -o times= -p $PPID | awk '{ print \"[tb] simulator CPU seconds so far: \" $1 }'"));
  endfunction

  // +cases=a,b,c picks cases of a suite; without it every case runs
  string wanted_cases = "";

  function automatic bit wanted(string name);
    string list = {",", wanted_cases, ","};
    string key = {",", name, ","};
    if (wanted_cases == "") return 1;
    for (int k = 0; k + key.len() <= list.len(); k++)
      if (list.substr(k, k + key.len() - 1) == key) return 1;
    return 0;
  endfunction

  // A case that is not wanted gets no index, so its checks, if any run, count for the run
  function automatic int case_open(string name);
    int index;
    if (!wanted(name)) return -1;
    index = case_count++;
    if (index >= MAX_CASES) $fatal(1, "more than %0d cases", MAX_CASES);
    if (open_cases++ == 0) begin
      outside_mac_errors += mac_error_total() - mark_mac_errors;
      outside_axil_errors += axil_error_total() - mark_axil_errors;
    end
    case_names[index] = name;
    case_checks[index] = 0;
    case_failures[index] = 0;
    case_reason[index] = "";
    rotate_dump();
    case_first_file[index] = dump_file;
    case_mac_errors[index] = mac_error_total();
    case_axil_errors[index] = axil_error_total();
    case_backward[index] = clock_backward;
    case_copy_off[index] = copy_off_total();
    case_start[index] = $realtime;
    $display("[tb] case %s starts at %0.1f us", name, $realtime / 1000.0);
    return index;
  endfunction

  // Servo state into the log, then the servo model over the whole log so far. A mismatch
  // therefore also fails every later case of the run.
  task automatic servo_model_check(int target);
    int status;
    if (servo_fd == 0) return;
    for (int i = 0; i < NI; i++)
      if (servo_used[i]) begin
        logic [31:0] servo_status;
        reg_read(i, S_STATUS, servo_status);
        servo_log($sformatf("state %0d %0d %0d %0d", i, servo_cycle[i], servo_status[3:0], servo_status[7:4]));
      end
    $fflush(servo_fd);
    status = $system($sformatf("python3 dv/model/servo_model.py check %sservo.txt", dump_dir));
    // At the end of the run a mismatch that a case has already reported is not counted again
    if (target >= 0 || servo_model_result != 2) check_case(target, status == 0, "servo model check failed");
    servo_model_result = status == 0 ? 1 : 2;
  endtask

  // A file that two cases share is decoded once, and its result counts for both
  function automatic void pcap_check(int target, int first, int last);
    for (int n = first; n <= last; n++)
      if (dump_file_frames[n] != 0) begin
        if (dump_file_result[n] == 0)
          dump_file_result[n] = $system($sformatf("python3 dv/model/check_pcap.py %s", dump_file_name(n))) == 0 ? 1 : 2;
        check_case(target, dump_file_result[n] == 1, $sformatf("pcap check of %s failed", dump_file_name(n)));
      end
  endfunction

  // End of a case: the checks that a test's finish makes, over the case's own time
  task automatic case_close(int index, int min_checks);
    int last = dump_file;
    if (index < 0) return;
    rotate_dump();
    check_case(index, mac_error_total() == case_mac_errors[index], "MAC BFM protocol errors");
    check_case(index, axil_error_total() == case_axil_errors[index], "register accesses with an error response");
    check_case(index, clock_backward == case_backward[index],
               $sformatf("%0d updates moved a domain clock backward without a step", clock_backward - case_backward[index]));
    check_case(index, copy_off_total() == case_copy_off[index],
               $sformatf("%0d cycles of the time bus off the running copy", copy_off_total() - case_copy_off[index]));
    servo_model_check(index);
    pcap_check(index, case_first_file[index], last);
    check_case(index, case_checks[index] >= min_checks,
               $sformatf("only %0d checks ran, %0d needed", case_checks[index], min_checks));
    $display("[tb] case %s: %0d checks, %0d failed, %0.1f us of simulated time", case_names[index],
             case_checks[index], case_failures[index], ($realtime - case_start[index]) / 1000.0);
    cpu_mark($sformatf("case %s closed", case_names[index]));
    if (--open_cases == 0) begin
      mark_mac_errors = mac_error_total();
      mark_axil_errors = axil_error_total();
    end
    if (case_failures[index] == 0) $display("CASE PASS %s", case_names[index]);
    else $display("CASE FAIL %s %s", case_names[index], case_reason[index]);
  endtask

  // End of a suite: the frames between cases and the run's own checks
  task automatic suite_finish();
    #20us;
    rotate_dump();
    case_index = -1;
    if (open_cases == 0) begin
      outside_mac_errors += mac_error_total() - mark_mac_errors;
      outside_axil_errors += axil_error_total() - mark_axil_errors;
    end
    check(open_cases == 0, $sformatf("%0d cases still open at the end of the run", open_cases));
    check(outside_mac_errors == 0, "MAC BFM protocol errors outside the cases");
    check(outside_axil_errors == 0, "register accesses with an error response outside the cases");
    for (int n = 0; n < dump_file_frames.size(); n++)
      if (dump_file_result[n] == 0) pcap_check(-1, n, n);
    $fclose(dump_fd);
    dump_fd = 0;
    if (servo_fd != 0) begin
      servo_model_check(-1);
      $fclose(servo_fd);
      servo_fd = 0;
    end
    $display("[tb] %s: %0d cases, %0d checks, %0d failed outside the cases, %0d frames decoded", test,
             case_count, checks, run_failures, dump_count);
    if (run_failures == 0) $display("TEST PASSED (%s, %0d checks; the cases have their own verdicts)", test, checks);
    else $fatal(1, "TEST FAILED (%s): %0d checks outside the cases failed", test, run_failures);
    $finish;
  endtask

  // Roles read from every instance against the model. The checks that follow all depend on
  // the roles, so a test ends at the first wrong one.
  task automatic check_roles(int domain_mask = 'hF);
    int wrong = 0;
    for (int i = 0; i < used_instances; i++)
      for (int d = 0; d < ND; d++) begin
        logic [31:0] value;
        if (!domain_mask[d] || !model.systems[i].domain_enabled[d]) continue;
        reg_read(i, R_ROLE_D0 + 16'(4 * d), value);
        for (int p = 0; p < NP; p++) begin
          if (int'(value[2*p+:2]) != model.systems[i].role[d][p]) wrong++;
          check(int'(value[2*p+:2]) == model.systems[i].role[d][p],
                $sformatf("instance %0d domain %0d port %0d role %s, model %s", i, d, p,
                          role_name(int'(value[2*p+:2])), role_name(model.systems[i].role[d][p])));
        end
      end
    // In a suite only the case fails, and the run goes on to the next case
    if (wrong != 0 && case_index < 0) begin
      $display("[tb] %0d roles differ from the model, the test ends here", wrong);
      finish(0);
    end
  endtask

  task automatic settle_model(real wait_ns);
    if (settle_us > 0 && wait_ns > 0) wait_ns = settle_us * 1000.0;
    check(model.settle(), "the BMCA model did not settle");
    for (int d = 0; d < ND; d++) model.print(d);
    #(wait_ns);
    settled_at = $realtime;
  endtask

  function automatic int counter_index(int p, int kind, int slot);
    return 24 * p + 8 * kind + slot;
  endfunction

  task automatic read_counter(int i, int index, output int value);
    logic [31:0] v;
    reg_read(i, R_COUNTER + 16'(4 * index), v);
    value = int'(v);
  endtask


  function automatic logic [15:0] tio_reg(int d, int offset);
    return TIO + 16'(4 * (16 * d + offset));
  endfunction

  // Time at the pins. Times are ns relative to second base_second of the grandmaster's
  // ideal time, which all nodes share.
  localparam int SRC_BUS = 0;
  localparam int SRC_PPS = 1;
  localparam int SRC_TRIG0 = 2;
  localparam int SRC_TRIG1 = 3;
  longint base_second;
  real measure_from = 1.0e30;
  real pulse_start[NI][ND][3];
  real pulse_period[NI][ND][3];
  real pulse_width[NI][ND][3];
  longint last_k[NI][ND][3];
  real last_rise[NI][ND][3];
  bit allow_skip[NI][ND];
  int edges_seen[NI][ND][3];
  int stat_n[NI][ND][4];
  real stat_worst[NI][ND][4];
  real stat_sum[NI][ND][4];
  real stat_sq[NI][ND][4];
  bit bus_sampling[NI];
  int bus_domain[NI];
  bit bus_check_always[NI];
  int bus_every = 512;
  real bus_last[NI];
  real bus_last_t[NI];
  int bus_backward = 0;

  function automatic real gm_rel_ns(real t);
    return real'(node_epoch / SCALE - base_second * NS_PER_SEC + node_origin_offset[0]) + t;
  endfunction

  function automatic void add_stat(int i, int d, int src, real err);
    real a = err < 0 ? -err : err;
    stat_n[i][d][src]++;
    stat_sum[i][d][src] += err;
    stat_sq[i][d][src] += err * err;
    if (a > stat_worst[i][d][src]) stat_worst[i][d][src] = a;
  endfunction

  function automatic void clear_stats();
    foreach (stat_n[i, d, k]) begin
      stat_n[i][d][k] = 0;
      stat_sum[i][d][k] = 0.0;
      stat_sq[i][d][k] = 0.0;
      stat_worst[i][d][k] = 0.0;
    end
  endfunction

  // A rising edge must be the next point of its schedule S + kP in the domain, in the cycle
  // that the domain-clock model gives, and its instant is measured against the grandmaster
  int model_edges_checked = 0;
  int model_bus_checked = 0;
  int model_bus_errors = 0;

  function automatic void pulse_rise(int i, int d, int out, real t);
    check_inst = i;
    rise_checks(i, d, out, t);
    check_inst = -1;
  endfunction

  function automatic void pulse_fall(int i, int d, int out, real t);
    check_inst = i;
    fall_checks(i, d, out, t);
    check_inst = -1;
  endfunction

  function automatic void rise_checks(int i, int d, int out, real t);
    real g = gm_rel_ns(t);
    real period = pulse_period[i][d][out];
    longint k;
    if (period <= 0.0) return;
    k = longint'($floor((g - pulse_start[i][d][out]) / period + 0.5));
    edges_seen[i][d][out]++;
    if (wc_model_time_pkg::ready(i, d)) begin
      wc_model_time_pkg::wide_t now_d = wc_model_time_pkg::domain_now(i, d);
      real rel = real'(now_d / wc_model_time_pkg::SCALE - base_second * NS_PER_SEC);
      longint km = longint'($floor((rel - pulse_start[i][d][out]) / period + 0.5));
      wc_model_time_pkg::wide_t e = (wc_model_time_pkg::wide_t'(base_second * NS_PER_SEC)
          + wc_model_time_pkg::wide_t'(longint'(pulse_start[i][d][out] + real'(km) * period))) * SCALE;
      if (t > wc_model_time_pkg::clock_of(i, d).stepped_at + 10_000.0 + 2.0 * period) begin
        model_edges_checked++;
        check(wc_model_time_pkg::edge_on_time(i, d, e),
              $sformatf("instance %0d domain %0d output %0d: edge %0d in the wrong cycle, model %0.3f ns after it",
                        i, d, out, km, real'(wc_model_time_pkg::domain_now(i, d) - e) / SCALE));
      end
      k = km;
    end
    if (t >= measure_from && last_k[i][d][out] >= 0 && !allow_skip[i][d])
      check(k == last_k[i][d][out] + 1,
            $sformatf("instance %0d domain %0d output %0d: edge %0d follows edge %0d", i, d, out, k,
                      last_k[i][d][out]));
    last_k[i][d][out] = k;
    last_rise[i][d][out] = t;
    if (t >= measure_from) add_stat(i, d, SRC_PPS + out, g - (pulse_start[i][d][out] + real'(k) * period));
  endfunction

  function automatic void fall_checks(int i, int d, int out, real t);
    real width = t - last_rise[i][d][out];
    if (pulse_period[i][d][out] <= 0.0 || t < measure_from || last_rise[i][d][out] < measure_from) return;
    check(width > pulse_width[i][d][out] - 3.0 && width < pulse_width[i][d][out] + 3.0,
          $sformatf("instance %0d domain %0d output %0d pulse of %0.1f ns, width %0.1f ns", i, d, out, width,
                    pulse_width[i][d][out]));
  endfunction

  for (genvar i = 0; i < NI; i++) begin : timing
    for (genvar d = 0; d < ND; d++) begin : domain
      always @(posedge inst[i].h.pps_out[d]) begin
        #0.01;
        pulse_rise(i, d, 0, $realtime - 0.01);
      end
      always @(negedge inst[i].h.pps_out[d]) pulse_fall(i, d, 0, $realtime);
      for (genvar j = 0; j < 2; j++) begin : trigger
        always @(posedge inst[i].h.trigger_out[d][j]) begin
          #0.01;
          pulse_rise(i, d, 1 + j, $realtime - 0.01);
        end
        always @(negedge inst[i].h.trigger_out[d][j]) pulse_fall(i, d, 1 + j, $realtime);
      end
    end

    // The bus stands for the domain time at the core edge that loaded it
    int count = 0;
    always @(negedge inst[i].h.core_clk)
      if (bus_sampling[i] && ++count % bus_every == 0) begin
        automatic real edge_t = $realtime - inst[i].h.osc.core.period / 2.0;
        automatic real bus = real'(longint'(inst[i].h.time_seconds) - base_second) * 1.0e9
            + real'(inst[i].h.time_nanoseconds);
        if (bus < bus_last[i] && bus_last_t[i] > 0.0) bus_backward++;
        bus_last[i] = bus;
        bus_last_t[i] = edge_t;
        if (edge_t >= measure_from && inst[i].h.time_valid)
          add_stat(i, bus_domain[i], SRC_BUS, bus - gm_rel_ns(edge_t));
        // Against the formula: the bus drops the fraction, so it may read up to 1 ns below.
        // Outside holdover the bus is held to it only while time_valid is high, because it
        // carries the old domain until the reload after a change of TIME_BUS_DOMAIN.
        if (wc_model_time_pkg::ready(i, bus_domain[i]) && (inst[i].h.time_valid || bus_check_always[i])) begin
          automatic longint want = longint'(wc_model_time_pkg::domain_now(i, bus_domain[i]) / SCALE);
          automatic longint seen = longint'(inst[i].h.time_seconds) * NS_PER_SEC
              + longint'(inst[i].h.time_nanoseconds);
          model_bus_checked++;
          if (seen - want > 1 || want - seen > 1) begin
            model_bus_errors++;
            if (model_bus_errors <= 5)
              check(0, $sformatf("instance %0d time bus %0d ns, formula %0d ns", i, seen, want), i);
          end
        end
      end
  end

  function automatic void report_time(string label);
    string names[4] = '{"time bus", "PPS", "trigger 0", "trigger 1"};
    for (int i = 0; i < used_instances; i++)
      for (int d = 0; d < ND; d++)
        for (int k = 0; k < 4; k++)
          if (stat_n[i][d][k] != 0) begin
            real mean = stat_sum[i][d][k] / stat_n[i][d][k];
            real var_ = stat_sq[i][d][k] / stat_n[i][d][k] - mean * mean;
            $display("[time] %s: instance %0d domain %0d %s: %0d samples, worst %0.2f ns, mean %0.2f ns, deviation %0.2f ns",
                     label, i, d, names[k], stat_n[i][d][k], stat_worst[i][d][k], mean,
                     var_ > 0 ? $sqrt(var_) : 0.0);
          end
  endfunction

  function automatic real worst_of(int i, int d);
    real w = 0.0;
    for (int k = 0; k < 4; k++) if (stat_worst[i][d][k] > w) w = stat_worst[i][d][k];
    return w;
  endfunction

  function automatic int samples_of(int i, int d);
    int n = 0;
    for (int k = 0; k < 4; k++) n += stat_n[i][d][k];
    return n;
  endfunction

  // Servo and time I/O set-up of one instance
  // Gains of 0.25 and 0.02 per Sync interval of 2^-12 s, in units of 2^-47 per ns
  int kp = 144115188;
  int ki = 11529215;
  int step_threshold_ns = 1000;
  int rate_limit = 439804651;  // 200 ppm
  int lock_threshold_ns = 50;

  task automatic servo_setup(int i, logic [ND-1:0] enable);
    logic [31:0] value;
    for (int d = 0; d < ND; d++) begin
      reg_write(i, SERVO + 16'(4 * d), 32'(kp));
      reg_write(i, SERVO + 16'(4 * (4 + d)), 32'(ki));
      reg_write(i, SERVO + 16'(4 * (8 + d)), 0);
    end
    reg_write(i, SERVO + 16'(4 * 'h0C), 32'(step_threshold_ns));
    reg_write(i, SERVO + 16'(4 * 'h0D), 32'(rate_limit));
    reg_write(i, SERVO + 16'(4 * 'h0E), 32'(lock_threshold_ns));
    reg_write(i, S_CONTROL, 32'(enable));
    reg_read(i, SERVO, value);
    if (value != 32'(kp)) $fatal(1, "instance %0d: KP_D0 reads %08h after writing %08h, the servo window does not answer", i, value, kp);
    if (servo_fd == 0) begin
      servo_fd = $fopen({dump_path.substr(0, dump_path.len() - 11), "servo.txt"}, "w");
      if (servo_fd == 0) $fatal(1, "cannot open the servo log");
    end
    servo_log($sformatf("config %0d %0d %0d %0d %0d %0d %0d", i, kp, ki, step_threshold_ns, rate_limit,
                        lock_threshold_ns, LCLK_INC_RESET));
    servo_used[i] = 1;
  endtask

  // PPS and both triggers of one domain; starts are whole seconds of the shared base
  task automatic pulses_setup(int i, int d, real trig0_period, real trig0_width, real trig1_period,
                              real trig1_width, real pps_width = 100000.0);
    logic [31:0] value;
    pulse_start[i][d] = '{0.0, 0.0, 0.0};
    pulse_period[i][d] = '{1.0e9, trig0_period, trig1_period};
    pulse_width[i][d] = '{pps_width, trig0_width, trig1_width};
    reg_write(i, tio_reg(d, 1), 32'(longint'(pps_width)));
    for (int j = 0; j < 2; j++) begin
      reg_write(i, tio_reg(d, 2 + 5 * j), 32'(base_second));
      reg_write(i, tio_reg(d, 3 + 5 * j), 32'(base_second >> 32));
      reg_write(i, tio_reg(d, 4 + 5 * j), 0);
      reg_write(i, tio_reg(d, 5 + 5 * j), 32'(longint'(j == 0 ? trig0_period : trig1_period)));
      reg_write(i, tio_reg(d, 6 + 5 * j), 32'(longint'(j == 0 ? trig0_width : trig1_width)));
    end
    reg_write(i, tio_reg(d, 0), 7);
    reg_read(i, tio_reg(d, 5), value);
    if (value != 32'(longint'(trig0_period)))
      $fatal(1, "instance %0d: TRIG_PERIOD of domain %0d reads %08h, the time I/O window does not answer", i, d, value);
  endtask

  // The trim in the domain clock STATUS against the running copy of the model. A read that an
  // update of the copy's domain may overlap is not held to it, nor one after a reload.
  task automatic check_trim(int i);
    logic [31:0] value;
    longint start = wc_model_time_pkg::copy_cycle[i];
    logic [1:0] want;
    reg_read(i, VCLK, value);
    if (!wc_model_time_pkg::copy_trim_known[i] || wc_model_time_pkg::copy_update_cycle[i] + 4 >= start) return;
    want = wc_model_time_pkg::copy_trim[i] > 0 ? 2'd1 : wc_model_time_pkg::copy_trim[i] < 0 ? 2'd3 : 2'd0;
    trim_reads[i]++;
    check(value[9:8] == want, $sformatf("instance %0d: STATUS trim %0d after the update in cycle %0d, model %0d", i,
                                        value[9:8], wc_model_time_pkg::copy_update_cycle[i], want), i);
  endtask

  task automatic wait_locked(int i, logic [ND-1:0] domains, real limit_ns);
    logic [31:0] value;
    real start = $realtime;
    do begin
      #50us;
      reg_read(i, S_STATUS, value);
    end while ((value[3:0] & domains) != domains && $realtime - start < limit_ns);
    check((value[3:0] & domains) == domains,
          $sformatf("instance %0d servo STATUS %03h, domains %h not locked after %0.0f us", i, value[9:0],
                    domains, limit_ns / 1000.0), i);
    $display("[tb] instance %0d locked in domains %h at %0.1f us", i, value[3:0], $realtime / 1000.0);
  endtask

  // Grandmaster node: a Sync and its Follow_Up every interval while running
  bit gm_running[NN][ND];

  task automatic gm_sync_loop(int k, int d, real gap_ns = 244140.625);
    gm_running[k][d] = 1;
    fork
      while (gm_running[k][d]) begin
        node_sync_queue[k].push_back(d);
        #(gap_ns);
      end
    join_none
  endtask

  // Event pins
  task automatic set_event(int i, int pin, bit level);
    case (i)
      0: inst[0].h.event_in[pin] = level;
      1: inst[1].h.event_in[pin] = level;
      2: inst[2].h.event_in[pin] = level;
      3: inst[3].h.event_in[pin] = level;
      default: ;
    endcase
  endtask


  `include "net_tests.svh"

  initial begin
    void'($value$plusargs("test=%s", test));
    void'($value$plusargs("syncs=%d", syncs));
    void'($value$plusargs("settle_us=%d", settle_us));
    void'($value$plusargs("window_us=%d", window_us));
    void'($value$plusargs("cases=%s", wanted_cases));
    void'($system("mkdir -p build/net/dump"));
    for (int k = 0; k < 1000; k++)
      if ($system($sformatf("mkdir build/net/dump/%s_%0d 2>/dev/null", test, k)) == 0) begin
        dump_dir = $sformatf("build/net/dump/%s_%0d/", test, k);
        dump_path = {dump_dir, "frames.txt"};
        break;
      end
    dump_fd = $fopen(dump_path, "w");
    if (dump_fd == 0) $fatal(1, "cannot open %s", dump_path);
    model = new();
    for (int i = 0; i < NI; i++) begin
      automatic bmca_system s = new($sformatf("inst%0d", i), instance_clock(i));
      void'(model.add(s));
      cabled[i] = 0;
      for (int p = 0; p < NP; p++) begin
        src_kind[i][p] = SRC_NONE;
        src_a[i][p] = 0;
        src_b[i][p] = 0;
        dut_delay[i][p] = 5.0;
        dut_cable_up[i][p] = 0;
        for (int d = 0; d < ND; d++) begin
          sync_open[i][p][d] = 0;
          announce_seq[i][p][d] = 0;
        end
      end
    end
    for (int k = 0; k < NN; k++) begin
      automatic bmca_system s = new($sformatf("node%0d", k), node_clock(k), 1);
      s.num_ports = 1;
      void'(model.add(s));
      node_inst[k] = -1;
      node_port[k] = 0;
      node_delay[k] = 5.0;
      node_cable_up[k] = 0;
      node_started[k] = 0;
      node_responder[k] = 1;
      node_initiator[k] = 1;
      node_stop[k] = 0;
      node_origin_offset[k] = 0;
      for (int d = 0; d < ND; d++) begin
        node_announces[k][d] = 0;
        node_signals[k][d] = 1;
        node_an_seq[k][d] = 0;
        node_sig_seq[k][d] = 0;
      end
    end
    node_epoch = (3000 * NS_PER_SEC + NS_PER_SEC - 1_800_000) * SCALE;
    void'($value$plusargs("second_at_us=%d", second_at_us));
    if (second_at_us > 0) node_epoch = (3001 * NS_PER_SEC - longint'(second_at_us) * 1000) * SCALE;
    base_second = 3000;
    clear_stats();
    foreach (last_k[i, d, k]) begin
      last_k[i][d][k] = -1;
      pulse_period[i][d][k] = 0.0;
      edges_seen[i][d][k] = 0;
    end
    foreach (allow_skip[i, d]) allow_skip[i][d] = 0;
    foreach (bus_sampling[i]) begin
      bus_sampling[i] = 0;
      bus_domain[i] = 0;
      bus_check_always[i] = 0;
      bus_last[i] = 0.0;
      bus_last_t[i] = 0.0;
    end
    run_test();
  end

endmodule
