// Grandmaster, instance A and instance B on domain 0, with link partners on every other port
`timescale 1ns / 1fs
module tb_wc_chain;
  import wc_tb_pkg::*;
  import wc_model_pkg::*;

  localparam int NP = 10;
  localparam int GM_PORT = 0;
  localparam int CHAIN_PORT = 8;

  string test = "e2e";
  int failures = 0;
  int checks = 0;

  // Verdict of the one-step case under way
  string case_name = "";
  string case_reason = "";
  int case_failures_at = 0;
  int case_errors_at = 0;
  int case_relays_at = 0;
  int case_mac_errors_at = 0;
  int case_hops_at = 0;
  int cases_failed = 0;
  int case_serial = 0;
  event case_gave_up;
  bit in_case = 0;
  string dump_path;
  string dump_dir;
  string dump_root = "build/top";
  int dump_count_at_open = 0;
  bit skip_lclk_load = 0;

  // The long form of a test runs more Syncs with the same checks
  bit long_form = 0;
  bit one_step = 0;
  bit [NP-1:0] one_step_a = 10'h3FE;
  bit [NP-1:0] one_step_b = 10'h2FF;
  int cut_ports[2] = '{2, 9};

  // Network settings read by the generate blocks
  real cable_delay[2][NP];
  real cable_asymmetry[2][NP];
  bit cable_up[2][NP];
  int extra_responders[2][NP];
  bit partner_background[2][NP];
  bit partners_ready = 0;
  event burst;
  event signal_capable;

  logic [1:0][9:0] h_tx_clk, h_rx_clk;
  logic [1:0][9:0][63:0] h_txd, h_rxd;
  logic [1:0][9:0][7:0] h_txc, h_rxc;

  wc_dut_harness #(.INST(0)) a (
      .phy_tx_clk(h_tx_clk[0]),
      .phy_txd(h_txd[0]),
      .phy_txc(h_txc[0]),
      .phy_rx_clk(h_rx_clk[0]),
      .phy_rxd(h_rxd[0]),
      .phy_rxc(h_rxc[0])
  );

  wc_dut_harness #(.INST(1)) b (
      .phy_tx_clk(h_tx_clk[1]),
      .phy_txd(h_txd[1]),
      .phy_txc(h_txc[1]),
      .phy_rx_clk(h_rx_clk[1]),
      .phy_rxd(h_rxd[1]),
      .phy_rxc(h_rxc[1])
  );

  // A.8 and B.8 face each other; every other port has an ideal-time partner
  for (genvar i = 0; i < 2; i++) begin : net
    for (genvar p = 0; p < NP; p++) begin : port
      localparam bit X = p >= 8;
      if (p == CHAIN_PORT) begin : chain
        wc_link #(.XGMII(1)) toward (
            .tx_clk(h_tx_clk[i][p]),
            .txd(h_txd[i][p]),
            .txc(h_txc[i][p]),
            .rx_clk(h_rx_clk[1-i][p]),
            .rxd(h_rxd[1-i][p]),
            .rxc(h_rxc[1-i][p])
        );
        always @(cable_up[i][p], cable_delay[i][p], cable_asymmetry[i][p]) begin
          toward.up = cable_up[i][p];
          toward.delay_ns = cable_delay[0][p] + (i == 0 ? 0.5 : -0.5) * cable_asymmetry[0][p];
        end
      end else begin : partner
        logic n_tx_clk, from_dut_clk;
        logic [63:0] n_txd, from_dut_d;
        logic [7:0] n_txc, from_dut_c;
        wc_node #(.XGMII(X)) node (
            .tx_clk(n_tx_clk),
            .txd(n_txd),
            .txc(n_txc),
            .rx_clk(from_dut_clk),
            .rxd(from_dut_d),
            .rxc(from_dut_c)
        );
        wc_link #(.XGMII(X)) to_dut (
            .tx_clk(n_tx_clk),
            .txd(n_txd),
            .txc(n_txc),
            .rx_clk(h_rx_clk[i][p]),
            .rxd(h_rxd[i][p]),
            .rxc(h_rxc[i][p])
        );
        wc_link #(.XGMII(X)) from_dut (
            .tx_clk(h_tx_clk[i][p]),
            .txd(h_txd[i][p]),
            .txc(h_txc[i][p]),
            .rx_clk(from_dut_clk),
            .rxd(from_dut_d),
            .rxc(from_dut_c)
        );
        always @(cable_up[i][p], cable_delay[i][p], cable_asymmetry[i][p], extra_responders[i][p],
                 partner_background[i][p]) begin
          to_dut.up = cable_up[i][p];
          from_dut.up = cable_up[i][p];
          to_dut.delay_ns = cable_delay[i][p] + 0.5 * cable_asymmetry[i][p];
          from_dut.delay_ns = cable_delay[i][p] - 0.5 * cable_asymmetry[i][p];
          node.extra_responders = extra_responders[i][p];
          node.phy.background = partner_background[i][p];
        end
        always @(burst) if (i == 0) fork node.request(); join_none
        // Every partner is gPTP-capable in domains 1 to 3 once told so
        always @(signal_capable)
          fork
            for (int d = 1; d < 4; d++) begin
              real launch;
              node.transmit(gptp_capable_frame(node.clock_id, node.port_number, d, d, node.mac), launch);
            end
          join_none
        final
          $display("[partner %0d.%0d] Pdelay_Req sent %0d, exchanges %0d, requests answered %0d, link delay %0.2f ns",
                   i, p, node.pdelay_seq, node.pdelay_exchanges, node.requests_answered, node.last_link_delay);
        initial begin
          node.clock_id = 64'h0011_22FF_FE00_0000 | (64'(i) << 8) | 64'(p);
          node.mac = 48'h02_11_22_00_00_00 | (48'(i) << 8) | 48'(p);
          node.port_number = 1;
          node.phy.background_size = 1518;
          wait (partners_ready);
          node.start(0.37 * p + 1.3 * i + 0.11);
          node.initiator = 1;
        end
      end
    end
  end

  // Watchdog in nominal 450 MHz core cycles, checked every microsecond rather than every edge
  longint cycle_limit = 4_000_000;
  always #1us
    if ($realtime * 0.45 > real'(cycle_limit))
      $fatal(1, "watchdog: %0d core cycles without an end", longint'($realtime * 0.45));

  task automatic check(bit ok, string text);
    checks++;
    if (!ok) begin
      failures++;
      if (in_case && case_reason == "") case_reason = text;
      $error("%s", text);
    end
  endtask

  `define GM net[0].port[GM_PORT].partner.node

  function automatic real random_delay();
    return 5.0 + ($urandom % 49501) / 100.0;
  endfunction

  task automatic wait_as_capable(real limit_ns);
    logic [31:0] value_a, value_b;
    real start = $realtime;
    do begin
      #20us;
      a.read_reg(16'h0084, value_a);
      b.read_reg(16'h0084, value_b);
    end while ((value_a[9:0] != 10'h3FF || value_b[9:0] != 10'h3FF) && $realtime - start < limit_ns);
    $display("[tb] asCapable at %0.1f us", $realtime / 1000.0);
    $fflush();
    check(value_a[9:0] == 10'h3FF, $sformatf("AS_CAPABLE of A is %03h after %0.0f us", value_a[9:0], limit_ns / 1000));
    check(value_b[9:0] == 10'h3FF, $sformatf("AS_CAPABLE of B is %03h after %0.0f us", value_b[9:0], limit_ns / 1000));
  endtask

  // Bring up both instances: LocalClock loaded near a second boundary, short intervals
  longint lead_a = 1_400_000;
  longint lead_b = 2_100_000;

  // In a shared run the instances are up already, and a test only sets its background traffic
  bit shared_run = 0;
  bit instances_up = 0;

  task automatic bring_up(real ppm_a, real ppm_b, bit background);
    longint load_a = (1000 * NS_PER_SEC + NS_PER_SEC - lead_a - ($urandom % 100_000)) * SCALE;
    longint load_b = (2000 * NS_PER_SEC + NS_PER_SEC - lead_b - ($urandom % 100_000)) * SCALE;
    if (instances_up) begin
      a.set_background(background);
      b.set_background(background);
      return;
    end
    instances_up = shared_run;
    sb.peer_inst[0][CHAIN_PORT] = 1;
    sb.peer_inst[1][CHAIN_PORT] = 0;
    a.start_clocks(ppm_a);
    b.start_clocks(ppm_b);
    partners_ready = 1;
    fork
      a.release_resets();
      b.release_resets();
    join
    fork
      a.configure(load_a, -12, -12, !skip_lclk_load);
      b.configure(load_b, -12, -12, !skip_lclk_load);
    join
    a.set_roles(0, 10'h3FE, 10'h001);
    b.set_roles(0, 10'h2FF, 10'h100);
    a.set_background(background);
    b.set_background(background);
    if (one_step) begin
      a.set_one_step(one_step_a);
      b.set_one_step(one_step_b);
      `GM.one_step = 1;
    end
    a.enable(10'h3FF, 4'h1, 4'h1);
    b.enable(10'h3FF, 4'h1, 4'h1);
    $display("[tb] A %0.2f ppm, B %0.2f ppm, LocalClock loads %0d and %0d s", ppm_a, ppm_b,
             load_a / SCALE / NS_PER_SEC, load_b / SCALE / NS_PER_SEC);
  endtask

  task automatic run_syncs(int count, real gap_ns);
    for (int k = 0; k < count; k++) begin
      `GM.send_sync(0, (k % 3 == 1) ? 2000 + ($urandom % 50000) : 0);
      #(gap_ns);
    end
  endtask

  // End of a test: late checks, the counts that prove the checks ran, the pcap decode
  task automatic finish(int min_relays);
    int status;
    if (shared_run) begin
      case_end(min_relays);
      return;
    end
    #100us;
    sb.drain($realtime + 1.0e9);
    sb.final_response_check($realtime);
    sb.report(test);
    check(a.mac_errors() + b.mac_errors() == 0, "MAC BFM protocol errors");
    check(sb.relay_checked >= min_relays, $sformatf("only %0d relayed Follow_Ups checked, %0d needed", sb.relay_checked, min_relays));
    check(!sb.check_hop_budget || sb.hop_errors_checked >= min_relays,
          $sformatf("only %0d hop errors measured, %0d needed", sb.hop_errors_checked, min_relays));
    $fclose(sb.dump_fd);
    sb.dump_fd = 0;
    status = $system($sformatf("python3 dv/model/check_pcap.py %s", dump_path));
    check(status == 0, $sformatf("pcap check of %s failed", dump_path));
    $display("[tb] end at %0.1f us", $realtime / 1000.0);
    $fflush();
    if (failures == 0 && sb.errors == 0) $display("TEST PASSED (%s, %0d checks)", test, checks + sb.relay_checked);
    else $fatal(1, "TEST FAILED (%s): %0d checks and %0d scoreboard errors", test, failures, sb.errors);
    $finish;
  endtask

  task automatic test_e2e();
    real ppm_a = 50.0 - ($urandom % 3000) / 100.0;
    real ppm_b = -50.0 + ($urandom % 3000) / 100.0;
    sb.check_hop_budget = 1;
    bring_up(ppm_a, ppm_b, 1);
    for (int p = 0; p < NP; p++) begin
      a.set_mac(p, 40 + $urandom % 61, p % 3 == 0, 2);
      b.set_mac(p, 40 + $urandom % 61, p % 3 == 1, 2);
    end
    wait_as_capable(1.5ms);
    wait_calibrated(600us);
    sb.relay_check_from = $realtime;
    run_syncs(scaled(4, 8), 230us);
    finish(scaled(4, 8) * 18);
  endtask

  // Pdelay_Req intervals from the moment the ports are enabled
  task automatic test_pdelay_interval();
    sb.interval_check_from = 0.0;
    bring_up(10.0, -10.0, 0);
    #(long_form ? 1ms : 800us);
    for (int p = 0; p < NP; p++)
      check(sb.req_sent[0][p] >= 3 && sb.req_sent[1][p] >= 3, $sformatf("port %0d sent too few Pdelay_Req", p));
    finish(0);
  endtask

  task automatic test_latency();
    bring_up(20.0, -30.0, 0);
    wait_as_capable(1.5ms);
    wait_calibrated(600us);
    sb.relay_check_from = $realtime;
    sb.check_latency = 1;
    run_syncs(scaled(3, 6), 150us);
    finish(scaled(3, 6) * 18);
  endtask


  // Cable and link state of one port of A (both directions), or of the A-B cable
  task automatic set_cable(int inst, int p, bit up);
    if (!up) begin
      sb.link_down(inst, p);
      if (p == CHAIN_PORT) sb.link_down(1 - inst, p);
    end
    cable_up[inst][p] = up;
    if (inst == 0) a.set_link(p, up);
    else b.set_link(p, up);
    if (p == CHAIN_PORT) begin
      cable_up[1-inst][p] = up;
      if (inst == 0) b.set_link(p, up);
      else a.set_link(p, up);
    end
  endtask

  // Two more intervals after asCapable give the model two timestamps of every port direction
  // The model needs two timestamps of every port direction before it can check a correction
  task automatic wait_calibrated(real limit_ns);
    real start = $realtime;
    while (!sb.calibrated() && $realtime - start < limit_ns) #10us;
    check(sb.calibrated(), $sformatf("model not calibrated %0.0f us after asCapable", limit_ns / 1000));
    $display("[tb] model calibrated at %0.1f us", $realtime / 1000.0);
    $fflush();
  endtask

  task automatic start_syncs();
    wait_as_capable(1.5ms);
    sb.interval_check_from = $realtime;
    wait_calibrated(600us);
    sb.relay_check_from = $realtime;
  endtask

  function automatic int scaled(int short_count, int long_count);
    return long_form ? long_count : short_count;
  endfunction

  task automatic expect_discard(int which, int reason, int msg_type, int port_number);
    logic [31:0] value;
    if (which == 0) a.read_reg(16'h0098, value);
    else b.read_reg(16'h0098, value);
    check(value[4:0] == reason && value[11:8] == msg_type && value[15:12] == port_number,
          $sformatf("LAST_DISCARD %04h, expected reason %0d type %0d port %0d", value[15:0], reason,
                    msg_type, port_number));
  endtask

  // LAST_DISCARD against the last discard the model predicted for the instance
  task automatic expect_model_discard(int which);
    logic [31:0] value;
    if (which == 0) a.read_reg(16'h0098, value);
    else b.read_reg(16'h0098, value);
    check(sb.last_discard_reasons[which][value[4:0]] && value[11:8] == sb.last_discard_type[which]
          && value[15:12] == sb.last_discard_port[which],
          $sformatf("LAST_DISCARD of instance %0d is %04h, the model has reasons %08h type %0d port %0d", which,
                    value[15:0], sb.last_discard_reasons[which], sb.last_discard_type[which],
                    sb.last_discard_port[which]));
  endtask

  function automatic real partner_next_edge(int p);
    case (p)
      1: return net[0].port[1].partner.node.clock.edge_time(net[0].port[1].partner.node.clock.edge_before($realtime) + 1);
      2: return net[0].port[2].partner.node.clock.edge_time(net[0].port[2].partner.node.clock.edge_before($realtime) + 1);
      9: return net[0].port[9].partner.node.clock.edge_time(net[0].port[9].partner.node.clock.edge_before($realtime) + 1);
      default: $fatal(1, "no partner edge helper for port %0d", p);
    endcase
    return 0.0;
  endfunction

  task automatic partner_request(int p);
    case (p)
      1: net[0].port[1].partner.node.request();
      2: net[0].port[2].partner.node.request();
      9: net[0].port[9].partner.node.request();
      default: $fatal(1, "no partner request helper for port %0d", p);
    endcase
  endtask

  task automatic wait_half_taken(int p);
    do @(posedge a.core_clk); while (!a.mac_in_frame(p));
  endtask

  task automatic test_fup_corner();
    bring_up(30.0, -20.0, 0);
    start_syncs();
    run_syncs(scaled(1, 2), 200us);
    `GM.send_sync(1);
    #200us;
    `GM.send_sync(2);
    #5us;
    expect_discard(0, 12, 8, 0);
    #200us;
    `GM.send_sync(3, 0, 3000.0);
    #1us;
    expect_discard(0, 11, 8, 0);
    #200us;
    run_syncs(scaled(1, 2), 200us);
    finish(scaled(3, 5) * 18);
  endtask

  // A Sync whose residence in A spans a second boundary of A's LocalClock
  task automatic test_rollover();
    real roll, launch, call;
    real delay = cable_delay[0][GM_PORT] + 0.5 * cable_asymmetry[0][GM_PORT];
    // The short form keeps the usual lead, so A's second ends about 1.4 ms after the load.
    // The grandmaster's own second then ends 150 us after A's, between the Sync across A's
    // boundary and the next one.
    if (long_form) lead_a = 2_600_000;
    else begin
      sb.gm_epoch = (3000 * NS_PER_SEC + NS_PER_SEC - lead_a - 150_000) * SCALE;
      `GM.epoch = sb.gm_epoch;
    end
    bring_up(45.0, -45.0, 0);
    start_syncs();
    run_syncs(scaled(1, 2), 200us);
    roll = sb.next_second(0, GM_PORT, DIR_RX, $realtime);
    check(roll > $realtime + 20000.0, $sformatf("A's second boundary at %0.1f ns is already past", roll));
    launch = roll - 300.0 - delay - 4.0;
    call = launch - 7 * 8.0 - 8.0;
    if (call > $realtime) #(call - $realtime);
    `GM.send_sync(0, 700);
    #200us;
    run_syncs(scaled(1, 2), 200us);
    check(sb.rollover_residences >= 9, $sformatf("%0d relayed Syncs had a residence across a second", sb.rollover_residences));
    finish(scaled(2, 4) * 18);
  endtask

  task automatic test_two_responders();
    logic [31:0] value;
    bring_up(-60.0, 35.0, 1);
    start_syncs();
    run_syncs(scaled(1, 2), 200us);
    extra_responders[0][GM_PORT] = 1;
    extra_responders[0][5] = 1;
    run_syncs(2, 250us);
    a.read_reg(16'h0084, value);
    check(value[9:0] == 10'h3FF, $sformatf("AS_CAPABLE of A %03h with two responders for two intervals", value[9:0]));
    extra_responders[0][GM_PORT] = 0;
    extra_responders[0][5] = 0;
    run_syncs(scaled(1, 3), 200us);
    finish(scaled(3, 5) * 18);
  endtask

  task automatic test_link_down();
    int sent;
    real down_at;
    bring_up(10.0, -80.0, 1);
    start_syncs();
    run_syncs(scaled(1, 2), 200us);
    // Polled, because Verilator evaluates a wait on a class member before the object exists
    sent = sb.req_sent[0][3];
    do @(posedge a.core_clk); while (sb.req_sent[0][3] == sent);
    #300ns;
    down_at = $realtime;
    sb.exclude(0, 3, down_at - 1000.0, 1.0e30);
    set_cable(0, 3, 0);
    #50us;
    set_cable(0, 3, 1);
    wait_as_capable(1.5ms);
    sb.exclude(0, 3, down_at - 1000.0, $realtime);
    sb.relay_check_from = $realtime;
    check(sb.exchanges_done[0][3] >= 2, "no peer delay exchange on A port 3 after the link came back");
    run_syncs(scaled(2, 3), 200us);
    finish(scaled(2, 4) * 18);
  endtask

  task automatic test_sync_behind_frame();
    bring_up(25.0, -25.0, 0);
    a.set_port_background(2, 1);
    a.set_port_background(9, 1);
    start_syncs();
    run_syncs(scaled(3, 6), 180us);
    check(sb.worst_latency[0][0] > 10000.0, $sformatf("no 1G Sync waited behind a maximum-size frame (worst %0.1f ns)", sb.worst_latency[0][0]));
    finish(scaled(2, 5) * 18);
  endtask

  // DR-8: one master port loses its link between a Sync and its Follow_Up
  task automatic test_master_down();
    real down_at;
    bring_up(-35.0, 40.0, 0);
    start_syncs();
    run_syncs(scaled(1, 2), 200us);
    fork
      `GM.send_sync(0, 0, 20000.0);
      begin
        #4us;
        down_at = $realtime;
        sb.exclude(0, 5, down_at - 1000.0, 1.0e30);
        set_cable(0, 5, 0);
      end
    join
    #30us;
    set_cable(0, 5, 1);
    wait_as_capable(1.5ms);
    sb.exclude(0, 5, down_at - 1000.0, $realtime);
    sb.relay_check_from = $realtime;
    run_syncs(scaled(1, 2), 200us);
    finish(scaled(2, 4) * 18);
  endtask

  // DR-2: every port of A receives a gPTP frame within the same microsecond
  task automatic test_rx_burst();
    logic [31:0] status;
    bring_up(15.0, -15.0, 1);
    start_syncs();
    for (int k = 0; k < scaled(5, 10); k++) begin
      int count = a.port[8].rx_mon.count;
      while (a.port[8].rx_mon.count == count) @(a.port[8].rx_mon.got_frame);
      ->burst;
      `GM.send_sync();
      #15us;
    end
    #200us;
    a.read_reg(16'h0070, status);
    check(status[wc_pkg::IRQ_RX_OVERFLOW] == 0, "receive FIFO overflow in the burst");
    run_syncs(scaled(1, 2), 200us);
    finish(scaled(5, 10) * 18);
  endtask

  // Reset of one clock domain alone in mid-traffic, then an access in its first cycle
  task automatic test_reset_core();
    logic [31:0] id;
    logic [1:0] resp;
    real start;
    bring_up(20.0, -60.0, 1);
    start_syncs();
    run_syncs(scaled(1, 2), 200us);
    start = $realtime;
    for (int p = 0; p < NP; p++) sb.exclude(1, p, start - 1000.0, 1.0e30);
    sb.exclude(0, CHAIN_PORT, start - 1000.0, 1.0e30);
    b.hold_core_reset(1);
    fork
      b.axil.read(16'h0000, id, resp);
      begin
        #2us;
        @(negedge b.core_clk);
        b.hold_core_reset(0);
      end
    join
    check(id == 32'h5743_4750 && resp == 0, $sformatf("first read after the core reset: %08h, response %0d", id, resp));
    check(b.reset_violations == 0, "B accepted a transfer during its core reset");
    sb.reset_instance(1);
    // Loaded 20 us before a boundary of the 2^-12 s timer slots, so B's first Pdelay_Req
    // comes about 20 us after it is enabled instead of one whole interval later
    b.configure((2000 * NS_PER_SEC + 500_000_000 - 20_000) * SCALE, -12, -12);
    b.set_roles(0, 10'h2FF, 10'h100);
    b.enable(10'h3FF, 4'h1, 4'h1);
    wait_as_capable(1.5ms);
    wait_calibrated(600us);
    for (int p = 0; p < NP; p++) sb.exclude(1, p, start - 1000.0, $realtime);
    sb.exclude(0, CHAIN_PORT, start - 1000.0, $realtime);
    sb.relay_check_from = $realtime;
    run_syncs(scaled(2, 3), 200us);
    finish(scaled(2, 4) * 18);
  endtask

  task automatic port_half_reset(int p, bit receive);
    real start, release_at, delay;
    bring_up(-20.0, 55.0, 1);
    start_syncs();
    run_syncs(scaled(1, 2), 200us);
    start = $realtime;
    sb.exclude(0, p, start - 1000.0, 1.0e30);
    if (!receive) begin
      // The line is left idle, so the first frame after the release is the MAC's new one
      a.set_port_enable_tx(p, 0);
      while (a.mac_line_busy(p)) @(posedge a.core_clk);
      #200ns;
    end
    a.hold_port_reset(p, receive, 1);
    $display("[tb] %s half of A port %0d in reset at %0.1f ns", receive ? "receive" : "transmit", p, $realtime);
    sb.link_down(0, p);
    #3us;
    if (receive) begin
      // The partner's next frame reaches the receive pins in the first cycle after the release
      real period = p >= 8 ? 6.4 : 8.0;
      delay = cable_delay[0][p] + 0.5 * cable_asymmetry[0][p];
      release_at = partner_next_edge(p) + delay + period / 2.0 - 0.5;
      fork
        partner_request(p);
      join_none
      #(release_at - $realtime);
      a.hold_port_reset(p, receive, 0);
      // That first frame may be dropped while the port comes up; the next one must be answered
      sb.exclude(0, p, start - 1000.0, $realtime + 2000.0);
      #20us;
      partner_request(p);
    end else begin
      // The MAC starts a frame in the first transmit cycle after the release. The shim's own
      // reset is released two transmit cycles later, so that frame leaves marked bad as a whole,
      // and the frame after it, which starts on an idle line, leaves clean.
      int count, later_bad;
      bit first_bad;
      if (p >= 8) @(negedge a.xgmii_clk);
      else @(negedge a.gmii_clk);
      a.hold_port_reset(p, receive, 0);
      release_at = $realtime;
      a.set_port_enable_tx(p, 1);
      sb.exclude(0, p, start - 1000.0, release_at + 200.0);
      do #1us; while (a.tx_frame_count(p, release_at) < 3 && $realtime - release_at < 100000.0);
      a.tx_frames_after(p, release_at, count, first_bad, later_bad);
      check(count >= 3, $sformatf("%0d frames left port %0d after its transmit reset", count, p));
      check(first_bad, $sformatf("frame started in the first cycle after the transmit reset of port %0d left clean", p));
      check(later_bad == 0, $sformatf("%0d later frames of port %0d left marked bad", later_bad, p));
    end
    #20us;
    wait_as_capable(1.5ms);
    sb.relay_check_from = $realtime;
    run_syncs(scaled(2, 3), 200us);
    finish(scaled(2, 4) * 18);
  endtask

  // Review case 2: link down or a port reset while the MAC holds a frame half taken
  task automatic test_axis_cut();
    bring_up(5.0, -5.0, 0);
    start_syncs();
    for (int k = 0; k < scaled(4, 6); k++) begin
      int p = k % 2 == 0 ? 4 : 9;
      real start;
      a.set_mac(p, 40, 0, 2);
      wait_half_taken(p);
      a.set_mac(p, 0, 0, 2);
      start = $realtime;
      sb.exclude(0, p, start - 1000.0, 1.0e30);
      if (k % 4 < 2) set_cable(0, p, 0);
      else begin
        a.hold_port_reset(p, 0, 1);
        sb.link_down(0, p);
      end
      #2us;
      a.set_mac(p, 100, 0, 2);
      #3us;
      if (k % 4 < 2) set_cable(0, p, 1);
      else a.hold_port_reset(p, 0, 0);
      wait_as_capable(1.5ms);
      sb.exclude(0, p, start - 1000.0, $realtime);
      sb.relay_check_from = $realtime;
      `GM.send_sync();
      #20us;
    end
    run_syncs(scaled(2, 2), 200us);
    finish(scaled(5, 8) * 18);
  endtask

  task automatic test_cpl_early();
    bring_up(70.0, -30.0, 1);
    for (int p = 0; p < NP; p++) begin
      a.set_mac(p, 70, 1, 2);
      b.set_mac(p, 70, 1, 2);
    end
    start_syncs();
    run_syncs(scaled(3, 6), 200us);
    finish(scaled(3, 5) * 18);
  endtask

  // The grandmaster changes gmTimeBaseIndicator, lastGmPhaseChange and scaledLastGmFreqChange
  // at every Sync, while the MAC of one master port of A holds its frames across two or three
  // Syncs, either taking them with its line stopped or with tready low, and then lets them go.
  // The port sends the first Sync it held, and the newest one, each with its own Follow_Up and
  // its own upstream's values. A Sync in between was replaced while its flag waited.
  int time_base_serial = 0;

  task automatic next_time_base();
    time_base_serial++;
    `GM.sync_time_base = 16'h100 + time_base_serial;
    `GM.sync_phase_change = {32'($urandom), 32'($urandom), 32'($urandom)};
    `GM.sync_freq_change = int'($urandom);
  endtask

  task automatic test_held_sync();
    int rounds = scaled(4, 8);
    real delay = cable_delay[0][GM_PORT] + 0.5 * cable_asymmetry[0][GM_PORT];
    int syncs = 0;
    bring_up(15.0, -25.0, 0);
    start_syncs();
    for (int k = 0; k < rounds; k++) begin
      int p = k % 2 == 0 ? 9 : 4;
      int held = (k / 2) % 2 == (k % 2) ? 2 : 3;
      bit line_held = k % 4 < 2;
      real start, release_at;
      next_time_base();
      `GM.send_sync();
      syncs++;
      #20us;
      start = $realtime;
      if (line_held) a.set_port_enable_tx(p, 0);
      else a.set_mac(p, 0, 0, 2);
      for (int j = 0; j < held; j++) begin
        next_time_base();
        `GM.send_sync();
        syncs++;
        if (j + 1 < held) #10us;
      end
      // Released once the last upstream Follow_Up has paired at A
      #(delay + 1500.0);
      release_at = $realtime;
      sb.allow_replace(0, p, start, release_at);
      if (line_held) a.set_port_enable_tx(p, 1);
      else a.set_mac(p, 100, 0, 2);
      $display("[tb] port %0d of A held %s across %0d Syncs from %0.1f to %0.1f us", p,
               line_held ? "its line" : "tready low", held, start / 1000.0, release_at / 1000.0);
      #30us;
      check(domain_syncs_after(p, 0, start) == 2,
            $sformatf("port %0d of A sent %0d Syncs for the %0d it held, the first and the newest expected", p,
                      domain_syncs_after(p, 0, start), held));
      check(domain_syncs_after(p, 0, release_at) == domain_syncs_after(p, 0, start),
            $sformatf("port %0d of A sent a Sync while its MAC held its frames", p));
    end
    `GM.sync_time_base = 0;
    `GM.sync_phase_change = '0;
    `GM.sync_freq_change = 0;
    run_syncs(2, 50us);
    syncs += 2;
    finish(syncs * 18 - rounds * 2);
  endtask

  // Review case 4: peer delay with domain 0 disabled and domains 1 to 3 enabled
  task automatic test_domain0_off();
    bring_up(-40.0, 40.0, 0);
    for (int d = 1; d < 4; d++) begin
      a.set_roles(d, 10'h3FE, 10'h001);
      b.set_roles(d, 10'h2FF, 10'h100);
    end
    sb.master_mask[0][0] = 0;
    sb.master_mask[1][0] = 0;
    a.enable(10'h3FF, 4'hE, 4'hF);
    b.enable(10'h3FF, 4'hE, 4'hF);
    wait_as_capable(1.5ms);
    sb.interval_check_from = $realtime;
    run_syncs(scaled(2, 3), 200us);
    check(sb.responses_checked >= 100, $sformatf("only %0d responder timestamps", sb.responses_checked));
    finish(0);
  endtask

  // One-step cases. One bring-up serves them all: every case ends with its own verdict line
  // (CASE PASS name, or CASE FAIL name and the first failure), and a case that hangs or waits
  // in vain is cut off and failed, so the cases after it still run.
  real rx_sync_end[2][NP];
  real sync_tlast[2][NP];

  // End of the last gPTP frame at the receive pins, and the last Sync beat taken by each MAC
  for (genvar p = 0; p < NP; p++) begin : watch
    always @(a.port[p].rx_mon.got_frame) if (last_is_sync(a.port[p].rx_mon.frames)) rx_sync_end[0][p] = $realtime;
    always @(b.port[p].rx_mon.got_frame) if (last_is_sync(b.port[p].rx_mon.frames)) rx_sync_end[1][p] = $realtime;
    always @(posedge a.core_clk)
      if (a.m_axis_tvalid[p] && a.m_axis_tready[p] && a.m_axis_tlast[p]
          && a.m_axis_tuser[p][7:5] == 3'(wc_pkg::TXK_SYNC))
        sync_tlast[0][p] = $realtime;
  end

  // Domain, sequenceId and first offer of every Sync frame the MACs take, for the model to pair
  // a Sync that a MAC held with the upstream Sync it was built for. The domain is byte 18 of the
  // frame and the sequenceId bytes 44 and 45, in beats 2 and 5 of the stream.
  for (genvar i = 0; i < 2; i++) begin : takes
    for (genvar p = 0; p < NP; p++) begin : port
      int beat = 0;
      int domain = 0;
      int seq = 0;
      bit offering = 0;
      real offered = 0.0;
      logic clk, rst_n, tvalid, tready, tlast;
      logic [63:0] tdata;
      logic [7:0] tuser;
      if (i == 0) begin : from_a
        assign clk = a.core_clk;
        assign rst_n = a.rst_n;
        assign tvalid = a.m_axis_tvalid[p];
        assign tready = a.m_axis_tready[p];
        assign tlast = a.m_axis_tlast[p];
        assign tdata = a.m_axis_tdata[p];
        assign tuser = a.m_axis_tuser[p];
      end else begin : from_b
        assign clk = b.core_clk;
        assign rst_n = b.rst_n;
        assign tvalid = b.m_axis_tvalid[p];
        assign tready = b.m_axis_tready[p];
        assign tlast = b.m_axis_tlast[p];
        assign tdata = b.m_axis_tdata[p];
        assign tuser = b.m_axis_tuser[p];
      end
      always @(posedge clk)
        if (!rst_n) begin
          beat = 0;
          offering = 0;
        end else begin
          if (tvalid && !offering) begin
            offering = 1;
            offered = $realtime;
          end
          if (tvalid && tready) begin
            if (beat == 2) domain = tdata[23:16];
            if (beat == 5) seq = {tdata[39:32], tdata[47:40]};
            if (tlast && beat >= 5 && tuser[7:5] == 3'(wc_pkg::TXK_SYNC) && sb != null)
              sb.sync_taken(i, p, domain, seq, offered);
            beat = tlast ? 0 : beat + 1;
            offering = !tlast;
          end
        end
    end
  end

  function automatic bit last_is_sync(ref wire_frame frames[$]);
    ptp_msg m;
    if (frames.size() == 0) return 0;
    m = parse_frame(frames[$].data);
    return m != null && m.msg_type == T_SYNC;
  endfunction

  task automatic open_dump();
    dump_path = $sformatf("%s/frames_%0d.txt", dump_dir, case_serial);
    sb.dump_fd = $fopen(dump_path, "w");
    if (sb.dump_fd == 0) $fatal(1, "cannot open %s", dump_path);
    dump_count_at_open = sb.dump_count;
  endtask

  task automatic case_begin(string name);
    case_name = name;
    case_reason = "";
    sb.first_error = "";
    sb.error_prints = 0;
    case_failures_at = failures;
    case_errors_at = sb.errors;
    case_relays_at = sb.relay_checked;
    case_mac_errors_at = a.mac_errors() + b.mac_errors();
    case_hops_at = sb.hop_errors_checked + sb.hop_errors_waived;
    sb.phase = name;
    in_case = 1;
    $display("[tb] case %s at %0.1f us", name, $realtime / 1000.0);
    $fflush();
  endtask

  // Late relay checks of the case, its frames through tshark, then the verdict
  // Relays end within 20 us of their Sync on these lines, so older Syncs get their final check
  task automatic case_end(int min_relays);
    #25us;
    sb.drain($realtime + 40000.0);
    sb.final_response_check($realtime);
    check(sb.relay_checked - case_relays_at >= min_relays,
          $sformatf("only %0d relayed corrections checked, %0d needed", sb.relay_checked - case_relays_at, min_relays));
    check(!sb.check_hop_budget || sb.hop_errors_checked + sb.hop_errors_waived - case_hops_at >= min_relays,
          $sformatf("only %0d hop errors measured, %0d needed", sb.hop_errors_checked + sb.hop_errors_waived - case_hops_at,
                    min_relays));
    check(a.mac_errors() + b.mac_errors() == case_mac_errors_at, "MAC BFM protocol errors");
    close_dump();
    case_verdict();
    case_serial++;
    open_dump();
  endtask

  task automatic case_verdict();
    int count = failures - case_failures_at + sb.errors - case_errors_at;
    string reason = case_reason != "" ? case_reason : sb.first_error;
    in_case = 0;
    void'($system("ps -o times= -p $PPID | awk '{ print \"[tb] simulator CPU seconds so far: \" $1 }'"));
    if (count == 0) $display("CASE PASS %s", case_name);
    else begin
      cases_failed++;
      $display("CASE FAIL %s %0d failures, first: %s", case_name, count, reason);
    end
    $fflush();
  endtask

  // A case gets a budget of simulated time; one that overruns it or gives up is failed and cut off
  task automatic run_case(string name, real budget_ns);
    bit cut = 0;
    case_begin(name);
    // The inner fork keeps disable fork away from processes that earlier cases left running
    fork
      begin
        fork
          begin
            run_case_body(name);
          end
          begin
            #(budget_ns);
            check(0, $sformatf("no end within %0.0f us", budget_ns / 1000.0));
            cut = 1;
          end
          begin
            @(case_gave_up);
            cut = 1;
          end
        join_any
        disable fork;
      end
    join
    if (cut) begin
      sb.relay_check_from = 1.0e30;
      #25us;
      sb.drain($realtime + 40000.0);
      close_dump();
      case_verdict();
      case_serial++;
      open_dump();
      sb.relay_check_from = $realtime;
    end
  endtask

  // Frames of the dump since it was opened go through tshark
  task automatic close_dump();
    int status;
    $fclose(sb.dump_fd);
    sb.dump_fd = 0;
    if (sb.dump_count == dump_count_at_open) return;
    status = $system($sformatf("python3 dv/model/check_pcap.py %s", dump_path));
    check(status == 0, $sformatf("pcap check of %s failed", dump_path));
  endtask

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

  // A condition a case waits for did not come: the case ends at once with its reason
  task automatic give_up(string text);
    check(0, text);
    if (case_reason == "") case_reason = text;
    ->case_gave_up;
    #1us;
  endtask

  task automatic wait_tx_sync(int p);
    real limit = $realtime + 20000.0;
    while (!a.tx_in_sync(p, 40) && $realtime < limit) @(posedge a.core_clk);
    if (!a.tx_in_sync(p, 40)) give_up($sformatf("no Sync left A's port %0d within 20 us", p));
  endtask

  // A's port p holds a one-step Sync in its MAC behind a maximum-size frame
  task automatic sync_into_busy_mac(int p);
    real limit = $realtime + 50000.0;
    while (a.mac_backlog(p) < 1200 && $realtime < limit) @(posedge a.core_clk);
    if (a.mac_backlog(p) < 1200) give_up($sformatf("A's port %0d never started a background frame", p));
    `GM.send_sync();
    #2us;
  endtask

  // The grandmaster's Sync has fully arrived at A's port 0; the slot loads start shortly after
  task automatic gm_sync_received(output real end_time);
    real prior = rx_sync_end[0][GM_PORT];
    real limit = $realtime + 20000.0;
    fork
      `GM.send_sync();
    join_none
    while (rx_sync_end[0][GM_PORT] == prior && $realtime < limit) @(posedge a.core_clk);
    if (rx_sync_end[0][GM_PORT] == prior) give_up("no Sync reached A's port 0 within 20 us");
    end_time = rx_sync_end[0][GM_PORT];
  endtask

  // Partner p of A sends a one-step Sync of its own domain
  task automatic partner_sync(int p);
    case (p)
      0: net[0].port[0].partner.node.send_sync();
      1: net[0].port[1].partner.node.send_sync();
      2: net[0].port[2].partner.node.send_sync();
      3: net[0].port[3].partner.node.send_sync();
      default: $fatal(1, "no domain grandmaster on port %0d", p);
    endcase
  endtask

  // The partners on A's ports 0 to 3 send one Sync each, in their own domains, at once
  task automatic partner_sync_all();
    fork
      partner_sync(0);
      partner_sync(1);
      partner_sync(2);
      partner_sync(3);
    join
  endtask

  // Every port of the list sent its first Sync after a given time one-step
  task automatic expect_one_step(int inst, bit [NP-1:0] ports, real after, string what);
    for (int p = 0; p < NP; p++) begin
      int flags;
      if (!ports[p]) continue;
      flags = inst == 0 ? a.tx_sync_flags(p, after) : b.tx_sync_flags(p, after);
      check(flags == 0, $sformatf("%s: port %0d of instance %0d sent %s", what, p, inst,
                                  flags < 0 ? "no Sync" : "its Sync two-step"));
    end
  endtask

  function automatic int one_step_total(int inst);
    int total = 0;
    for (int p = 0; p < NP; p++) total += sb.one_step_sent[inst][p];
    return total;
  endfunction

  function automatic int two_step_total(int inst);
    int total = 0;
    for (int p = 0; p < NP; p++) total += sb.two_step_sent[inst][p];
    return total;
  endfunction

  // Four domains: domain d has its grandmaster on A's port d and is relayed by every other port
  task automatic onestep_bring_up(real ppm_a, real ppm_b);
    one_step = 1;
    one_step_a = 10'h3FF;
    sb.check_hop_budget = 1;
    bring_up(ppm_a, ppm_b, 0);
    for (int d = 1; d < 4; d++) begin
      a.set_roles(d, 10'h3FF & ~(10'h001 << d), 10'h001 << d);
      b.set_roles(d, 10'h2FF, 10'h100);
    end
    // A and B tell each other on port 8 within 1 ms that they are gPTP-capable in domains 1 to 3
    for (int d = 1; d < 4; d++) begin
      a.write_reg(16'h040C + 16'(16 * (4 * CHAIN_PORT + d)), 32'hF6);
      b.write_reg(16'h040C + 16'(16 * (4 * CHAIN_PORT + d)), 32'hF6);
    end
    a.enable(10'h3FF, 4'hF, 4'hF);
    b.enable(10'h3FF, 4'hF, 4'hF);
    #5us;
    ->signal_capable;
    net[0].port[1].partner.node.sync_domain = 1;
    net[0].port[2].partner.node.sync_domain = 2;
    net[0].port[3].partner.node.sync_domain = 3;
    net[0].port[1].partner.node.one_step = 1;
    net[0].port[2].partner.node.one_step = 1;
    net[0].port[3].partner.node.one_step = 1;
    net[0].port[1].partner.node.epoch = sb.gm_epoch;
    net[0].port[2].partner.node.epoch = sb.gm_epoch;
    net[0].port[3].partner.node.epoch = sb.gm_epoch;
  endtask

  // Relay to 1G and 10G ports with the MAC stalling, XGMII frames starting in lane 0 and lane 4,
  // and a negative incoming correction on every third Sync
  task automatic onestep_relay();
    int count = scaled(4, 10);
    int one_step_before = sb.one_step_checked;
    int lanes_before[2] = '{sb.one_step_lanes[0], sb.one_step_lanes[1]};
    int negative_before = sb.negative_corrections;
    sb.check_hop_budget = 1;
    for (int p = 0; p < NP; p++) begin
      a.set_mac(p, 60 + $urandom % 41, p % 2 == 0, 0);
      b.set_mac(p, 60 + $urandom % 41, p % 2 == 1, 0);
    end
    for (int k = 0; k < count; k++) begin
      int lane = k % 2 == 0 ? 0 : 4;
      for (int p = 8; p < NP; p++) begin
        a.set_mac(p, 100, 0, lane);
        b.set_mac(p, 100, 0, lane);
      end
      `GM.send_sync(0, (k % 3 == 1) ? 2000 + ($urandom % 50000) : 0);
      #30us;
    end
    for (int p = 0; p < NP; p++) begin
      a.set_mac(p, 100, 0, 2);
      b.set_mac(p, 100, 0, 2);
    end
    check(sb.one_step_checked - one_step_before >= count * 18,
          $sformatf("%0d one-step Syncs checked, %0d relayed", sb.one_step_checked - one_step_before, count * 18));
    check(sb.one_step_lanes[0] > lanes_before[0] && sb.one_step_lanes[1] > lanes_before[1],
          $sformatf("one-step Syncs in lane 0 %0d, in lane 4 %0d", sb.one_step_lanes[0] - lanes_before[0],
                    sb.one_step_lanes[1] - lanes_before[1]));
    check(sb.negative_corrections > negative_before, "no negative incoming correction checked");
    case_end(count * 18);
  endtask

  // DR-10: ports that missed Syncs number theirs differently, and still every port sends one-step
  task automatic onestep_sequence_ids();
    int first_seq[NP];
    bit differ = 0;
    int count = scaled(3, 6);
    int fallbacks_before = two_step_total(0) + two_step_total(1);
    real start = $realtime;
    // The model drops a port from the masters while its role is off, and forgives the Syncs then
    sb.exclude(0, 3, start, 1.0e30);
    sb.exclude(0, 6, start, 1.0e30);
    for (int k = 0; k < 3; k++) begin
      bit [NP-1:0] masters = 10'h3FE;
      if (k < 1) masters[3] = 0;
      if (k < 2) masters[6] = 0;
      a.set_roles(0, masters, 10'h001);
      #2us;
      `GM.send_sync();
      #25us;
    end
    a.set_roles(0, 10'h3FE, 10'h001);
    #5us;
    sb.exclude(0, 3, start, $realtime);
    sb.exclude(0, 6, start, $realtime);
    start = $realtime;
    for (int k = 0; k < count; k++) begin
      `GM.send_sync();
      #25us;
      if (k == 0) for (int p = 1; p < NP; p++) first_seq[p] = sb.last_sync_seq[0][p];
    end
    for (int p = 2; p < NP; p++) if (first_seq[p] != first_seq[1]) differ = 1;
    check(differ, "every master port of A numbered its Syncs alike, so the case did not arise");
    expect_one_step(0, 10'h3FE, start, "sequenceIds apart");
    check(two_step_total(0) + two_step_total(1) == fallbacks_before,
          $sformatf("%0d Syncs sent two-step on one-step ports", two_step_total(0) + two_step_total(1) - fallbacks_before));
    case_end(count * 18);
  endtask

  // A second boundary of A's LocalClock between the reference count and the SFD out, then one
  // of B's with a 10G ingress. The prepare cannot start before the frame's last byte is in, so
  // the boundary is placed after the end of the received frame and before the Sync leaves.
  task automatic onestep_rollover();
    int prior = sb.rollover_residences;
    real roll_a = sb.next_second(0, GM_PORT, DIR_RX, $realtime);
    real roll_b = sb.next_second(1, CHAIN_PORT, DIR_RX, $realtime);
    real delay = cable_delay[0][GM_PORT] + 0.5 * cable_asymmetry[0][GM_PORT];
    real launch, call, to_b;
    check(roll_a > $realtime + 20000.0 && roll_b > roll_a + 20000.0,
          $sformatf("second boundaries of A at %0.1f us and B at %0.1f us are not ahead in turn",
                    roll_a / 1000.0, roll_b / 1000.0));
    while ($realtime < roll_a - 100000.0) begin
      `GM.send_sync();
      #50us;
    end
    // A's Sync arrives 0.95 us before the boundary and ends 0.2 us before it, so that even
    // its fastest relay, about 0.3 us after its end, leaves after the boundary
    launch = roll_a - 950.0 - delay - 4.0;
    call = launch - 7 * 8.0 - 8.0;
    if (call > $realtime) #(call - $realtime);
    `GM.send_sync(0, 700);
    #50us;
    // B's Sync, timed from the last one, starts 0.3 us before B's boundary
    if (sb.upstream[1].size() == 0) give_up("B received no Sync");
    to_b = sb.upstream[1][$].t_pin - `GM.last_sync_launch;
    while ($realtime < roll_b - 100000.0) begin
      `GM.send_sync();
      #50us;
      to_b = sb.upstream[1][$].t_pin - `GM.last_sync_launch;
    end
    launch = roll_b - 300.0 - to_b;
    call = launch - 7 * 8.0 - 8.0;
    if (call > $realtime) #(call - $realtime);
    `GM.send_sync(0, 900);
    #50us;
    run_syncs(scaled(1, 2), 50us);
    check(sb.rollover_residences - prior >= 18,
          $sformatf("%0d relayed Syncs had a residence across a second, 18 expected",
                    sb.rollover_residences - prior));
    case_end(0);
  endtask

  // DR-14: a 94-byte one-step Sync in at 1G leaves nine idle one-step ports within 1.5 us of its
  // SFD, and the core's share (last FCS byte in to the last tlast of the nine) is at most 0.44 us
  task automatic onestep_latency();
    real worst_share = 0.0;
    int count = scaled(3, 6);
    sb.check_latency = 1;
    for (int k = 0; k < count; k++) begin
      real end_in, last_out = 0.0, first_out = 1.0e30;
      gm_sync_received(end_in);
      #5us;
      for (int p = 1; p < NP; p++) begin
        check(sync_tlast[0][p] > end_in, $sformatf("no Sync tlast on A's port %0d after the Sync in", p));
        if (sync_tlast[0][p] > last_out) last_out = sync_tlast[0][p];
        if (sync_tlast[0][p] < first_out) first_out = sync_tlast[0][p];
      end
      $display("[tb] Sync in ended at %0.1f ns, tlast of the nine Syncs out %0.1f to %0.1f ns later", end_in,
               first_out - end_in, last_out - end_in);
      // The monitor sees the end of the frame one line clock after its last FCS byte
      if (last_out - (end_in - 8.0) > worst_share) worst_share = last_out - (end_in - 8.0);
      #20us;
    end
    sb.check_latency = 0;
    $display("[tb] core share of the relay latency, last FCS byte in to the last tlast of nine ports: worst %0.1f ns",
             worst_share);
    check(worst_share <= 440.0, $sformatf("core share %0.1f ns, limit 440 ns", worst_share));
    check(sb.worst_latency[0][0] > 0.0 && sb.worst_latency[0][1] > 0.0, "no 1G or 10G egress measured");
    case_end(count * 18);
  endtask

  // A 1G and a 10G Sync queued behind maximum-size frames
  task automatic onestep_behind_frame();
    real prior = sb.worst_latency[0][0];
    int one_step_before = sb.one_step_sent[0][2];
    sb.worst_latency[0][0] = 0.0;
    a.set_port_background(2, 1);
    a.set_port_background(9, 1);
    run_syncs(scaled(3, 6), 40us);
    a.set_port_background(2, 0);
    a.set_port_background(9, 0);
    check(sb.worst_latency[0][0] > 10000.0,
          $sformatf("no 1G Sync waited behind a maximum-size frame (worst %0.1f ns)", sb.worst_latency[0][0]));
    check(sb.one_step_sent[0][2] > one_step_before, "no one-step Sync left port 2 behind a background frame");
    if (prior > sb.worst_latency[0][0]) sb.worst_latency[0][0] = prior;
    #30us;
    case_end(scaled(3, 6) * 18);
  endtask

  // Four domains' Syncs arrive on four ports of A at once, each with nine one-step master ports
  task automatic onestep_domains();
    int count = scaled(3, 6);
    int one_step_before;
    wait_chain_domains();
    one_step_before = one_step_total(0);
    // Effective roles of A first: every neighbor has said it is gPTP-capable in each domain
    for (int d = 0; d < 4; d++) begin
      logic [31:0] value, expected = '0;
      for (int p = 0; p < NP; p++)
        expected[2*p+:2] = p == d ? wc_pkg::ROLE_SLAVE : wc_pkg::ROLE_MASTER;
      a.read_reg(16'h0088 + 16'(4 * d), value);
      check(value[2*NP-1:0] == expected[2*NP-1:0],
            $sformatf("ROLE_D%0d of A is %05h, expected %05h", d, value[2*NP-1:0], expected[2*NP-1:0]));
    end
    for (int k = 0; k < count; k++) begin
      partner_sync_all();
      #30us;
    end
    // A port holds one one-step Sync at a time, so the others may go two-step with a Follow_Up
    check(one_step_total(0) - one_step_before >= count * 9,
          $sformatf("%0d one-step Syncs from A for %0d rounds of four domains", one_step_total(0) - one_step_before, count));
    case_end(count * 36);
  endtask

  // Domain 0 and domain 1 Syncs meet at A with the second one later by 0 to 240 ns, so that its
  // prepare and slot loads fall at every point of the first one's loads. A load that reaches its
  // shim after the reference count is one outcome, which the pins do not show.
  task automatic onestep_late_load();
    int rounds = scaled(8, 16);
    real skew = cable_delay[0][0] + 0.5 * cable_asymmetry[0][0] - cable_delay[0][1] - 0.5 * cable_asymmetry[0][1];
    wait_chain_domains();
    for (int k = 0; k < rounds; k++) begin
      real offset = 240.0 * k / (rounds - 1) + skew;
      fork
        begin
          if (offset < 0.0) #(-offset);
          partner_sync(0);
        end
        begin
          if (offset > 0.0) #(offset);
          partner_sync(1);
        end
      join
      #20us;
    end
    case_end(rounds * 18);
  endtask

  // A grandmaster change while one-step Syncs wait in the MACs of ports 2 and 9 behind maximum-size
  // frames: they still leave one-step. Then DR-13: the change comes while the MACs of ports 4 and
  // 9 stall with their slots loaded, and the next Sync on those ports goes one-step.
  task automatic onestep_gm_change();
    real start, resume;
    int checked = sb.one_step_checked;
    a.set_port_background(2, 1);
    a.set_port_background(9, 1);
    sync_into_busy_mac(2);
    start = $realtime;
    sb.exclude(0, 0, start - 1000.0, 1.0e30);
    sb.exclude(0, 1, start - 1000.0, 1.0e30);
    a.write_role(1, 0, wc_pkg::ROLE_SLAVE);
    a.write_role(0, 0, wc_pkg::ROLE_MASTER);
    #5us;
    a.write_role(0, 0, wc_pkg::ROLE_SLAVE);
    a.write_role(1, 0, wc_pkg::ROLE_MASTER);
    a.set_port_background(2, 0);
    a.set_port_background(9, 0);
    #30us;
    check(a.tx_sync_flags(2, start - 2000.0) == 0, "the one-step Sync held on port 2 across the grandmaster change did not leave one-step");
    check(a.tx_sync_flags(9, start - 2000.0) == 0, "the one-step Sync held on port 9 across the grandmaster change did not leave one-step");
    check(sb.one_step_checked > checked, "no one-step Sync checked across the grandmaster change");
    sb.exclude(0, 0, start - 1000.0, $realtime);
    sb.exclude(0, 1, start - 1000.0, $realtime);

    // Stalled MACs
    `GM.send_sync();
    #20us;
    a.set_mac(4, 0, 0, 2);
    a.set_mac(9, 0, 0, 2);
    start = $realtime;
    for (int p = 0; p < NP; p++) sb.exclude(0, p, start, 1.0e30);
    sb.exclude(1, CHAIN_PORT, start, 1.0e30);
    `GM.send_sync();
    #5us;
    a.write_role(1, 0, wc_pkg::ROLE_SLAVE);
    a.write_role(0, 0, wc_pkg::ROLE_MASTER);
    #5us;
    a.write_role(0, 0, wc_pkg::ROLE_SLAVE);
    a.write_role(1, 0, wc_pkg::ROLE_MASTER);
    a.set_mac(4, 100, 0, 2);
    a.set_mac(9, 100, 0, 2);
    #30us;
    for (int p = 0; p < NP; p++) sb.exclude(0, p, start, $realtime);
    sb.exclude(1, CHAIN_PORT, start, $realtime);
    resume = $realtime;
    sb.relay_check_from = resume;
    run_syncs(scaled(2, 3), 30us);
    expect_one_step(0, 10'h3FE, resume, "after the grandmaster change with stalled MACs");
    case_end(scaled(2, 3) * 18);
  endtask

  // Ports of A cut by the cases below until the recovery case
  bit [NP-1:0] cut_a = '0;

  // A port stays excluded from its first cut on, whatever cuts follow
  task automatic cut_exclude(int inst, int p, real from);
    if (sb.excluded_until[inst][p] >= 1.0e29 && sb.excluded_from[inst][p] <= from) return;
    sb.exclude(inst, p, from, 1.0e30);
  endtask

  task automatic wait_until(real t);
    if (t > $realtime) #(t - $realtime);
  endtask

  // Cut port p of A just after the loads of the grandmaster's next Sync start (DR-11): the other
  // ports send that Sync one-step, and the next one too
  task automatic cut_during_loads(int p, real after_end_ns, int how);
    real start = $realtime, end_in;
    gm_sync_received(end_in);
    wait_until(end_in + after_end_ns);
    cut_exclude(0, p, start);
    cut_a[p] = 1;
    case (how)
      0: set_cable(0, p, 0);
      default: begin
        a.hold_port_reset(p, how == 2, 1);
        sb.link_down(0, p);
        #3us;
        a.hold_port_reset(p, how == 2, 0);
      end
    endcase
    #30us;
    expect_one_step(0, 10'h3FE & ~cut_a, start, $sformatf("port %0d cut as the loads start", p));
    start = $realtime;
    `GM.send_sync();
    #30us;
    expect_one_step(0, 10'h3FE & ~cut_a, start, $sformatf("Sync after port %0d was cut", p));
  endtask

  // Link down in the middle of a one-step Sync on port 3, then on ports 4 and 5 as loads start
  task automatic onestep_link_down();
    real start;
    `GM.send_sync();
    wait_tx_sync(3);
    start = $realtime;
    cut_exclude(0, 3, start - 2000.0);
    cut_a[3] = 1;
    set_cable(0, 3, 0);
    #40us;
    cut_during_loads(4, 150.0, 0);
    cut_during_loads(5, 200.0, 0);
    case_end(0);
  endtask

  // Transmit-half reset of ports 2 and 9 in the middle of a one-step Sync, whose frame leaves
  // marked bad, then of port 6 as loads start
  task automatic onestep_reset_tx();
    real start;
    foreach (cut_ports[k]) begin
      int p = cut_ports[k];
      int count, later_bad;
      bit first_bad;
      // The Sync's SFD is 41 bytes back, and the frame before it started at least 84 bytes
      // before that, so the window below holds the cut Sync as its first frame
      real sync_start;
      `GM.send_sync();
      wait_tx_sync(p);
      start = $realtime;
      sync_start = start - (p >= 8 ? 80.0 : 500.0);
      cut_exclude(0, p, start - 2000.0);
      cut_a[p] = 1;
      a.hold_port_reset(p, 0, 1);
      sb.link_down(0, p);
      #3us;
      a.tx_frames_after(p, sync_start, count, first_bad, later_bad);
      check(count >= 1 && first_bad, $sformatf("one-step Sync on port %0d cut by its transmit reset left unmarked (%0d frames from %0.1f ns)",
                                               p, count, sync_start));
      a.hold_port_reset(p, 0, 0);
      #30us;
    end
    cut_during_loads(6, 170.0, 1);
    case_end(0);
  endtask

  // Receive-half reset of port 7 as loads start, then in the middle of a one-step Sync on B's
  // port 8 and on A's port 0, whose cut Syncs are not relayed
  task automatic onestep_reset_rx();
    real start;
    cut_during_loads(7, 180.0, 2);
    for (int k = 0; k < 2; k++) begin
      int inst = k == 0 ? 1 : 0;
      int p = k == 0 ? CHAIN_PORT : GM_PORT;
      int sent_before = sb.emitted[inst][3][T_SYNC];
      real limit = $realtime + 20000.0;
      `GM.send_sync();
      while ((inst == 1 ? !b.rx_in_sync(p, 40) : !a.rx_in_sync(p, 40)) && $realtime < limit)
        @(posedge a.core_clk);
      if ($realtime >= limit) give_up($sformatf("no Sync reached port %0d of instance %0d within 20 us", p, inst));
      start = $realtime;
      for (int q = 0; q < NP; q++) cut_exclude(inst, q, start - 2000.0);
      if (inst == 1) b.hold_port_reset(p, 1, 1);
      else a.hold_port_reset(p, 1, 1);
      sb.link_down(inst, p);
      #3us;
      if (inst == 1) b.hold_port_reset(p, 1, 0);
      else a.hold_port_reset(p, 1, 0);
      #20us;
      check(sb.emitted[inst][3][T_SYNC] == sent_before,
            $sformatf("instance %0d relayed a one-step Sync cut by the receive reset of port %0d", inst, p));
    end
    case_end(0);
  endtask

  // Every port cut above comes back, and the next Syncs go one-step on every port
  task automatic onestep_recovery();
    for (int p = 3; p <= 5; p++) if (!cable_up[0][p]) set_cable(0, p, 1);
    cut_a = '0;
    wait_as_capable(1.5ms);
    for (int i = 0; i < 2; i++) for (int p = 0; p < NP; p++) sb.exclude(i, p, 1.0e30, -1.0);
    wait_calibrated(600us);
    sb.relay_check_from = $realtime;
    begin
      real start = $realtime;
      run_syncs(scaled(2, 3), 30us);
      expect_one_step(0, 10'h3FE, start, "after recovery");
      expect_one_step(1, 10'h2FF, start, "after recovery");
    end
    case_end(scaled(2, 3) * 18);
  endtask

  // The MAC gets the FCS of a one-step Sync wrong on a GMII and an XGMII port; the shim's
  // correction keeps it wrong
  task automatic onestep_bad_fcs();
    foreach (cut_ports[k]) begin
      int p = cut_ports[k] == 2 ? 4 : 9;
      real start = $realtime;
      sb.exclude(0, p, start, start + 30000.0);
      a.set_sync_fcs_error(p, 1);
      `GM.send_sync();
      #30us;
      check(a.tx_sync_bad_fcs(p, start) == 1, $sformatf("Sync sent by the MAC with a bad FCS left port %0d with a good one", p));
    end
    sb.relay_check_from = $realtime;
    run_syncs(scaled(1, 3), 30us);
    case_end(scaled(1, 3) * 18);
  endtask

  // With the port's one-step bit clear, a write is refused only while a slot load is in flight,
  // so it is read back and written again until it takes
  task automatic write_latency(int p, longint value);
    logic [31:0] seen;
    int tries = 0;
    do begin
      a.write_reg(a.r_egress_latency(p), 32'(value));
      a.read_reg(a.r_egress_latency(p), seen);
      tries++;
    end while (seen != 32'(value) && tries < 3);
    check(seen == 32'(value), $sformatf("EGRESS_LATENCY of port %0d with one-step off reads %08h after %0d writes", p, seen, tries));
    sb.latency[0][p][DIR_TX] = value;
  endtask

  // DR-12: EGRESS_LATENCY written over and over during one-step relay is refused while the
  // port's ONE_STEP_ENABLE bit is set. Written with the bit clear, it moves the correction.
  task automatic onestep_latency_writes();
    bit hammer = 1;
    int writes = 0;
    real change;
    longint moved = 40 * SCALE + 12345;
    // A write that was taken would move timestamps, which the model must not learn from
    for (int p = 1; p < NP; p++) begin
      sb.sample_hold_from[0][p] = $realtime;
      sb.sample_hold_until[0][p] = 1.0e30;
    end
    fork
      begin
        while (hammer) begin
          int p = 1 + $urandom % (NP - 1);
          longint path = p >= 8 ? XGMII_PATH_LATENCY : GMII_PATH_LATENCY;
          logic [31:0] value;
          a.write_reg(a.r_egress_latency(p), 32'(path + 1 + $urandom % 2000000));
          a.read_reg(a.r_egress_latency(p), value);
          check(value == 32'(path), $sformatf("EGRESS_LATENCY of one-step port %0d took a write: reads %08h", p, value));
          writes++;
        end
      end
      begin
        run_syncs(scaled(4, 8), 30us);
        hammer = 0;
      end
    join
    $display("[tb] %0d EGRESS_LATENCY writes during one-step relay", writes);
    check(writes >= 20, $sformatf("only %0d latency writes", writes));

    // Every latency back to its value in case a write was taken
    a.set_one_step('0);
    for (int p = 1; p < NP; p++) write_latency(p, p >= 8 ? XGMII_PATH_LATENCY : GMII_PATH_LATENCY);
    a.set_one_step(one_step_a);
    #10us;
    for (int p = 1; p < NP; p++) sb.sample_hold_until[0][p] = $realtime;

    // Port 5 with one-step off takes a new latency, which the next one-step Syncs carry. The
    // register then claims 40.2 ns more than the path has, so port 5's Syncs carry 40.2 ns too
    // much correction until it is restored, and that span is left out of the hop check.
    change = $realtime;
    sb.sample_hold_from[0][5] = change - 3000.0;
    sb.sample_hold_until[0][5] = change + 5000.0;
    sb.hop_waive(0, 5, change, "EGRESS_LATENCY of port 5 moved by 40.2 ns on purpose");
    a.set_one_step(one_step_a & ~10'h020);
    write_latency(5, GMII_PATH_LATENCY + moved);
    a.set_one_step(one_step_a);
    #10us;
    begin
      int prior = sb.one_step_sent[0][5];
      run_syncs(scaled(2, 4), 30us);
      check(sb.one_step_sent[0][5] - prior == scaled(2, 4), "port 5 did not send one-step with its new latency");
    end
    change = $realtime;
    sb.sample_hold_from[0][5] = change - 3000.0;
    sb.sample_hold_until[0][5] = change + 5000.0;
    a.set_one_step(one_step_a & ~10'h020);
    write_latency(5, GMII_PATH_LATENCY);
    a.set_one_step(one_step_a);
    sb.hop_waive_end(0, 5, $realtime + 1000.0);
    #10us;
    case_end(scaled(6, 12) * 18);
  endtask

  // DR-7: A's core reset while a one-step Sync waits in its MAC. The shim sends it with
  // twoStepFlag set, since the core that would send the Follow_Up is gone.
  task automatic onestep_core_reset();
    real start;
    a.set_port_background(2, 1);
    sync_into_busy_mac(2);
    start = $realtime;
    for (int p = 0; p < NP; p++) sb.exclude(0, p, start - 5000.0, 1.0e30);
    sb.exclude(1, CHAIN_PORT, start - 5000.0, 1.0e30);
    a.hold_core_reset(1);
    #20us;
    @(negedge a.core_clk);
    a.hold_core_reset(0);
    a.set_port_background(2, 0);
    check(a.reset_violations == 0, "A accepted a transfer during its core reset");
    check(a.tx_sync_flags(2, start) == 1, "the one-step Sync waiting in the MAC during the core reset did not leave with twoStepFlag set");
    sb.reset_instance(0);
    a.configure((1000 * NS_PER_SEC + 500_000_000) * SCALE, -12, -12);
    a.set_roles(0, 10'h3FE, 10'h001);
    for (int d = 1; d < 4; d++) a.set_roles(d, 10'h3FF & ~(10'h001 << d), 10'h001 << d);
    a.set_one_step(one_step_a);
    a.enable(10'h3FF, 4'hF, 4'hF);
    wait_as_capable(1.5ms);
    wait_calibrated(600us);
    for (int p = 0; p < NP; p++) sb.exclude(0, p, start - 5000.0, $realtime);
    sb.exclude(1, CHAIN_PORT, start - 5000.0, $realtime);
    sb.relay_check_from = $realtime;
    expect_late_restart();
    run_syncs(scaled(2, 3), 30us);
    case_end(scaled(2, 3) * 18);
  endtask

  // A's sequenceIds start again at 0 after its core reset. Run without the earlier cases, B's
  // last Sync from A was a one-step Sync 0, and by the one-step receive rules B discards the next
  // Sync 0 as late once its relay is cleared, so we wait out B's receipt timeout and check that.
  task automatic expect_late_restart();
    sync_record held = sb.held[1][0];
    logic [31:0] discards_before, discards_after;
    int predicted;
    real sent;
    if (held == null || held.port != CHAIN_PORT || !held.one_step || held.seq != 0) return;
    wait_until(sb.receipt_cleared_by(1, held));

    // Sync discards of B's port 8
    b.read_reg(16'h1000 + 16'(4 * (24 * CHAIN_PORT + 16)), discards_before);
    predicted = sb.sync_discards[1][CHAIN_PORT];
    sent = $realtime;
    `GM.send_sync();
    #10us;
    check(sb.sync_discards[1][CHAIN_PORT] == predicted + 1
          && sb.last_discard_reasons[1] == 32'(1) << wc_pkg::RSN_FUP_LATE,
          "the model does not take A's first Sync after the reset as a late second look");
    expect_model_discard(1);
    b.read_reg(16'h1000 + 16'(4 * (24 * CHAIN_PORT + 16)), discards_after);
    check(discards_after - discards_before == sb.sync_discards[1][CHAIN_PORT] - predicted,
          $sformatf("B counted %0d Sync discards on port %0d for A's first Sync after the reset, the model %0d",
                    discards_after - discards_before, CHAIN_PORT, sb.sync_discards[1][CHAIN_PORT] - predicted));
    #20us;
    for (int p = 0; p < NP; p++)
      if (p != CHAIN_PORT)
        check(b.tx_sync_flags(p, sent) < 0, $sformatf("B relayed A's first Sync after the reset on port %0d", p));
  endtask

  // The grandmaster sends a one-step Sync again with the sequenceId A holds, inside the receipt
  // timeout. A takes it as a second look at a paired Sync, discards it as a duplicate and
  // relays it nowhere, and the next Sync is relayed one-step everywhere with its correction.
  task automatic onestep_duplicate();
    int rounds = scaled(1, 3);
    for (int k = 0; k < rounds; k++) begin
      logic [31:0] discards_before, discards_after;
      int predicted;
      real sent, resume;
      `GM.send_sync();
      #25us;

      // Same sequenceId again
      a.read_reg(16'h1000 + 16'(4 * (24 * GM_PORT + 16)), discards_before);
      predicted = sb.sync_discards[0][GM_PORT];
      sent = $realtime;
      `GM.sync_seq--;
      `GM.send_sync();
      #10us;
      check(sb.sync_discards[0][GM_PORT] == predicted + 1
            && sb.last_discard_reasons[0] == 32'(1) << wc_pkg::RSN_FUP_DUPLICATE,
            "the model does not take the repeated Sync as a duplicate second look");
      expect_model_discard(0);
      a.read_reg(16'h1000 + 16'(4 * (24 * GM_PORT + 16)), discards_after);
      check(discards_after - discards_before == sb.sync_discards[0][GM_PORT] - predicted,
            $sformatf("A counted %0d Sync discards on port %0d for the repeated Sync, the model %0d",
                      discards_after - discards_before, GM_PORT, sb.sync_discards[0][GM_PORT] - predicted));
      #10us;
      for (int p = 0; p < NP; p++) begin
        check(domain_syncs_after(p, 0, sent, 0) == 0, $sformatf("A's port %0d sent a Sync for the repeated one", p));
        check(domain_syncs_after(p, 0, sent, 1) == 0, $sformatf("B's port %0d sent a Sync for the repeated one", p));
      end

      // A new sequenceId relays as usual
      resume = $realtime;
      `GM.send_sync();
      #25us;
      expect_one_step(0, 10'h3FE, resume, "Sync after the duplicate");
      expect_one_step(1, 10'h2FF, resume, "Sync after the duplicate");
    end
    case_end(rounds * 2 * 18);
  endtask

  // Domain grandmasters on A's ports 1 to 3 send one-step or two-step Syncs
  task automatic set_partner_one_step(bit on);
    net[0].port[1].partner.node.one_step = on;
    net[0].port[2].partner.node.one_step = on;
    net[0].port[3].partner.node.one_step = on;
  endtask

  // Roles of domains 1 to 3: A's port d is the slave port of domain d, and A's port 8 a master
  // port facing B's slave port. A and B learn on port 8 that the other is gPTP-capable about
  // 1 ms after the bring-up, and a port that went down has forgotten its partner's Signaling,
  // which the partners therefore send again.
  task automatic wait_chain_domains();
    real start = $realtime;
    bit ready, signalled = 0;
    do begin
      ready = 1;
      for (int d = 1; d < 4; d++) begin
        logic [31:0] value_a, value_b;
        a.read_reg(16'h0088 + 16'(4 * d), value_a);
        b.read_reg(16'h0088 + 16'(4 * d), value_b);
        if (value_a[2*d+:2] != wc_pkg::ROLE_SLAVE || value_a[2*CHAIN_PORT+:2] != wc_pkg::ROLE_MASTER
            || value_b[2*CHAIN_PORT+:2] != wc_pkg::ROLE_SLAVE)
          ready = 0;
      end
      if (!ready && !signalled) begin
        ->signal_capable;
        signalled = 1;
      end
      if (!ready) #20us;
    end while (!ready && $realtime - start < 1.5e6);
    if (!ready) give_up("the ports of A and B did not take their roles in domains 1 to 3 within 1.5 ms");
  endtask

  function automatic int domain_syncs_after(int p, int domain, real after, int inst = 0);
    wire_frame seen[$];
    int count = 0;
    if (inst == 0) a.tx_seen(p, seen);
    else b.tx_seen(p, seen);
    foreach (seen[i]) begin
      ptp_msg m;
      if (seen[i].t_pin <= after) continue;
      m = parse_frame(seen[i].data);
      if (m != null && m.msg_type == T_SYNC && m.domain == domain) count++;
    end
    return count;
  endfunction

  // DR-13, receipt-timeout half: the MACs of ports 4 and 9 stall with both frame-buffer slots
  // holding two-step Syncs of domains 1 and 2, so domain 0's one-step Sync is loaded into their
  // shims and waits for a slot. The upstream then stays silent until domain 0's Sync receipt
  // timeout (interval 2^-12 s, syncReceiptTimeout 1) withdraws it.
  task automatic onestep_receipt_timeout();
    int stalled[2] = '{4, 9};
    longint tick = NS_PER_SEC * SCALE / 4096;
    real delay = cable_delay[0][GM_PORT] + 0.5 * cable_asymmetry[0][GM_PORT];
    real start, boundary, arrival, fired = 0.0, resume;
    logic [31:0] value, discards_before[2], discards_after;
    real latency_before[2][2] = sb.worst_latency;
    start = $realtime;
    foreach (stalled[k]) sb.exclude(0, stalled[k], start, 1.0e30);

    // Shortest interval and timeout on domain 0's slave port. The slave ports of domains 1 and
    // 2 get 1 s, so their Syncs held in the stalled MACs keep their Follow_Ups. A
    // syncReceiptTimeout of 0 would put the deadline at the tick of the Sync itself, so 1 is
    // the shortest that times anything.
    a.write_reg(a.r_log_sync(GM_PORT, 0), 32'hF4);
    a.write_reg(a.r_log_sync(1, 1), 32'h00);
    a.write_reg(a.r_log_sync(2, 2), 32'h00);
    a.write_reg(16'h0058, 32'h00FD_0301);
    sb.receipt_settings(0, 1, 0, -12);
    sb.receipt_settings(0, 1, 1, 0);
    sb.receipt_settings(0, 1, 2, 0);
    foreach (stalled[k]) a.read_reg(16'h1000 + 16'(4 * (24 * stalled[k] + 16)), discards_before[k]);

    // Both frame-buffer slots of the stalled ports taken by two-step Syncs
    foreach (stalled[k]) a.set_mac(stalled[k], 0, 0, 2);
    set_partner_one_step(0);
    #2us;
    partner_sync(1);
    #1us;
    partner_sync(2);
    #5us;

    // Domain 0's Sync reaches A at least 15 us before a 2^-12 s boundary of A's LocalClock,
    // which is the timeout's deadline, so the slots are loaded well before it
    boundary = sb.next_boundary(0, GM_PORT, DIR_RX, $realtime + delay + 1000.0, tick);
    if (boundary - $realtime - delay < 15000.0) begin
      wait_until(boundary + 1000.0);
      boundary = sb.next_boundary(0, GM_PORT, DIR_RX, $realtime + delay + 1000.0, tick);
    end
    a.write_reg(16'h0070, 32'(1) << wc_pkg::IRQ_SYNC_TIMEOUT);
    `GM.send_sync();
    arrival = `GM.last_sync_launch + delay;
    while ($realtime < boundary + 244140.625 + 8000.0) begin
      #2us;
      a.read_reg(16'h0070, value);
      if (value[wc_pkg::IRQ_SYNC_TIMEOUT]) begin
        fired = $realtime;
        break;
      end
    end
    if (fired == 0.0) give_up("domain 0's Sync receipt timeout never raised its interrupt");
    $display("[tb] Sync at A %0.1f us before a 2^-12 s boundary, receipt timeout seen %0.1f us after the boundary",
             (boundary - arrival) / 1000.0, (fired - boundary) / 1000.0);
    check(fired > boundary, $sformatf("receipt timeout seen %0.1f us before its deadline", (boundary - fired) / 1000.0));
    foreach (stalled[k])
      check(domain_syncs_after(stalled[k], 0, start) == 0,
            $sformatf("port %0d sent domain 0's Sync through a stalled MAC", stalled[k]));

    // The MACs take their frames again: the Syncs of domains 1 and 2 leave with their
    // Follow_Ups, and domain 0's withdrawn Sync never leaves
    #5us;
    foreach (stalled[k]) a.set_mac(stalled[k], 100, 0, 2);
    #25us;
    for (int p = 0; p < NP; p++)
      check(domain_syncs_after(p, 0, fired) == 0,
            $sformatf("port %0d of A sent a Sync of domain 0 after the receipt timeout", p));
    foreach (stalled[k]) begin
      check(domain_syncs_after(stalled[k], 1, start) == 1 && domain_syncs_after(stalled[k], 2, start) == 1,
            $sformatf("port %0d did not send the Syncs of domains 1 and 2 held in its MAC", stalled[k]));
      a.read_reg(16'h1000 + 16'(4 * (24 * stalled[k] + 16)), discards_after);
      check(discards_after != discards_before[k],
            $sformatf("no Sync discard counted on port %0d at the receipt timeout", stalled[k]));
    end

    // Settings back, then the next Syncs go one-step on the ports whose slot was cleared
    a.write_reg(16'h0058, 32'h00FD_0303);
    a.write_reg(a.r_log_sync(1, 1), 32'hF4);
    a.write_reg(a.r_log_sync(2, 2), 32'hF4);
    for (int d = 0; d < 3; d++) sb.receipt_settings(0, 3, d, -12);
    set_partner_one_step(1);
    #10us;
    foreach (stalled[k]) sb.exclude(0, stalled[k], start, $realtime);
    // Relays held in the stalled MACs say nothing of the relay latency
    sb.worst_latency = latency_before;
    resume = $realtime;
    sb.relay_check_from = resume;
    run_syncs(2, 30us);
    expect_one_step(0, 10'h3FE, resume, "after the receipt timeout with loaded slots");
    case_end(2 * 18);
  endtask

  // One-step Syncs of four domains reach A within the same microsecond while every partner
  // sends a Pdelay_Req, the partners of the relaying ports load A's receive side, and A's MACs
  // send maximum-size frames on alternate ports each round. A Sync of a one-step upstream that
  // leaves a one-step port with twoStepFlag set is a fallback, unless the port sent another
  // domain's Sync of the round one-step, since a port holds one one-step Sync at a time. A
  // fallback on an idle line (more than 32 idle bytes ahead of its preamble) fails the case.
  task automatic onestep_fallback_load();
    int rounds = scaled(6, 12);
    int fallbacks = 0, idle_fallbacks = 0, slot_held = 0, one_step_count = 0, missing_follow_ups = 0;
    int busy_syncs = 0, idle_syncs = 0;
    real start;
    wait_chain_domains();
    start = $realtime;
    sb.log_syncs = 1;
    sb.sync_log.delete();
    for (int p = 4; p < NP; p++) if (p != CHAIN_PORT) partner_background[0][p] = 1;
    for (int k = 0; k < rounds; k++) begin
      for (int p = 0; p < NP; p++) a.set_port_background(p, (p + k) % 2);
      #3us;
      ->burst;
      partner_sync_all();
      #30us;
    end
    for (int p = 0; p < NP; p++) begin
      a.set_port_background(p, 0);
      partner_background[0][p] = 0;
    end
    #20us;

    // Syncs of both instances in the rounds, by port and domain
    foreach (sb.sync_log[i]) begin
      relay_record r = sb.sync_log[i];
      bit other_one_step = 0;
      bit idle;
      if (r.launch < start || r.upstream == null || !r.upstream.one_step) continue;
      if (!r.two_step) begin
        one_step_count++;
        continue;
      end
      foreach (sb.sync_log[j])
        if (sb.sync_log[j].inst == r.inst && sb.sync_log[j].port == r.port && !sb.sync_log[j].two_step
            && sb.sync_log[j].domain != r.domain
            && sb.sync_log[j].launch > r.launch - 10000.0 && sb.sync_log[j].launch < r.launch + 10000.0)
          other_one_step = 1;
      if (other_one_step) begin
        slot_held++;
        continue;
      end
      idle = r.gap_bytes > 32.0;
      fallbacks++;
      if (idle) idle_fallbacks++;
      if (!r.fup_seen) missing_follow_ups++;
      $display("[tb] fallback: instance %0d port %0d domain %0d seq %0d at %0.1f us, messageLength %0d, %0.0f idle bytes ahead (%s line), Follow_Up %s",
               r.inst, r.port, r.domain, r.seq, r.launch / 1000.0, r.length, r.gap_bytes, idle ? "idle" : "busy",
               r.fup_seen ? "sent" : "missing");
    end
    foreach (sb.sync_log[i])
      if (sb.sync_log[i].launch >= start && sb.sync_log[i].upstream != null && sb.sync_log[i].upstream.one_step) begin
        if (sb.sync_log[i].gap_bytes > 32.0) idle_syncs++;
        else busy_syncs++;
      end
    $display("[tb] %0d rounds of four domains: %0d Syncs one-step, %0d two-step behind another domain's one-step Sync, %0d fallbacks (%0d on an idle line); %0d Syncs met an idle line, %0d a busy one",
             rounds, one_step_count, slot_held, fallbacks, idle_fallbacks, idle_syncs, busy_syncs);
    check(idle_syncs >= rounds * 4 && busy_syncs >= rounds * 4,
          $sformatf("%0d Syncs met an idle line and %0d a busy one", idle_syncs, busy_syncs));
    check(missing_follow_ups == 0, $sformatf("%0d fallbacks without a Follow_Up", missing_follow_ups));
    check(idle_fallbacks == 0, $sformatf("%0d one-step Syncs fell back on an idle line", idle_fallbacks));
    sb.log_syncs = 0;
    sb.sync_log.delete();
    case_end(rounds * 36);
  endtask

  // Fixed-seed generator of the write instants, so that they do not depend on the cases before
  int unsigned write_seed = 32'h2545_F491;

  function automatic int unsigned next_random();
    write_seed ^= write_seed << 13;
    write_seed ^= write_seed >> 17;
    write_seed ^= write_seed << 5;
    return write_seed;
  endfunction

  function automatic bit [NP-1:0] one_step_now();
    return sb.one_step_ports[0];
  endfunction

  // ONE_STEP_ENABLE written at random instants while four domains relay one-step Syncs. Every
  // Follow_Up matches a two-step Sync sent before it on its port, every two-step Sync gets its
  // Follow_Up, and every one-step Sync carries the model's correction. A one-step Sync is legal
  // on a port whose bit was set at some time between the Sync's arrival and its departure.
  task automatic onestep_enable_writes();
    int rounds = scaled(6, 12);
    int writes = 0;
    bit writing = 1;
    wait_chain_domains();
    sb.one_step_write(0, one_step_now(), $realtime);
    fork
      while (writing) begin
        bit [NP-1:0] mask = NP'(next_random());
        #(100.0 + real'(next_random() % 3000));
        a.write_reg(16'h0064, 32'(mask));
        sb.one_step_write(0, mask, $realtime);
        writes++;
      end
      begin
        for (int k = 0; k < rounds; k++) begin
          partner_sync_all();
          #20us;
        end
        writing = 0;
      end
    join
    $display("[tb] %0d ONE_STEP_ENABLE writes during %0d rounds of four domains", writes, rounds);
    check(writes >= rounds * 5, $sformatf("only %0d ONE_STEP_ENABLE writes", writes));
    a.write_reg(16'h0064, 32'(one_step_a));
    sb.one_step_write(0, one_step_a, $realtime);
    #30us;
    case_end(rounds * 36);
    sb.one_step_change_time[0].delete();
    sb.one_step_change_mask[0].delete();
  endtask

  // Settings a two-step test leaves behind go back to those of a bring-up
  task automatic chain_case(string name);
    for (int p = 0; p < NP; p++) begin
      a.set_mac(p, 100, 0, 2);
      b.set_mac(p, 100, 0, 2);
      extra_responders[0][p] = 0;
      extra_responders[1][p] = 0;
    end
    a.set_background(0);
    b.set_background(0);
    sb.check_hop_budget = 0;
    sb.check_latency = 0;
    foreach (sb.worst_latency[i, j]) sb.worst_latency[i][j] = 0.0;
    sb.relay_check_from = $realtime;
    case (name)
      "e2e": test_e2e();
      "latency": test_latency();
      "fup_corner": test_fup_corner();
      "two_responders": test_two_responders();
      "link_down": test_link_down();
      "sync_behind_frame": test_sync_behind_frame();
      "master_down": test_master_down();
      "rx_burst": test_rx_burst();
      "reset_gmii_rx": port_half_reset(2, 1);
      "reset_gmii_tx": port_half_reset(2, 0);
      "reset_xgmii_rx": port_half_reset(9, 1);
      "reset_xgmii_tx": port_half_reset(9, 0);
      "axis_cut": test_axis_cut();
      "cpl_early": test_cpl_early();
      "held_sync": test_held_sync();
      "reset_core": test_reset_core();
      default: $fatal(1, "unknown case %s", name);
    endcase
  endtask

  // Two-step chain tests in turn after one bring-up. The core reset of B comes last.
  task automatic test_chain_cases();
    string names[$] = '{"e2e", "latency", "fup_corner", "two_responders", "sync_behind_frame",
                        "master_down", "rx_burst", "cpl_early", "held_sync", "link_down", "axis_cut",
                        "reset_gmii_rx", "reset_gmii_tx", "reset_xgmii_rx", "reset_xgmii_tx",
                        "reset_core"};
    shared_run = 1;
    cycle_limit = 80_000_000;
    case_begin("chain_bring_up");
    bring_up(30.0, -30.0, 0);
    start_syncs();
    case_verdict();
    foreach (names[k]) if (wanted(names[k])) run_case(names[k], 4.0e6);
    closing("chain_closing");
  endtask

  task automatic closing(string name);
    case_begin(name);
    sb.drain($realtime + 1.0e9);
    sb.final_response_check($realtime);
    sb.report(test);
    close_dump();
    case_verdict();
    $display("[tb] end at %0.1f us", $realtime / 1000.0);
    if (failures == 0 && sb.errors == 0 && cases_failed == 0)
      $display("TEST PASSED (%s, %0d checks)", test, checks + sb.relay_checked);
    else
      $fatal(1, "TEST FAILED (%s): %0d cases failed, %0d checks and %0d scoreboard errors", test,
             cases_failed, failures, sb.errors);
    $finish;
  endtask

  task automatic run_case_body(string name);
    if (name.substr(0, 6) != "onestep") begin
      chain_case(name);
      return;
    end
    case (name)
      "onestep_rollover": onestep_rollover();
      "onestep_relay": onestep_relay();
      "onestep_sequence_ids": onestep_sequence_ids();
      "onestep_latency": onestep_latency();
      "onestep_behind_frame": onestep_behind_frame();
      "onestep_domains": onestep_domains();
      "onestep_late_load": onestep_late_load();
      "onestep_gm_change": onestep_gm_change();
      "onestep_latency_writes": onestep_latency_writes();
      "onestep_bad_fcs": onestep_bad_fcs();
      "onestep_link_down": onestep_link_down();
      "onestep_reset_tx": onestep_reset_tx();
      "onestep_reset_rx": onestep_reset_rx();
      "onestep_recovery": onestep_recovery();
      "onestep_core_reset": onestep_core_reset();
      "onestep_receipt_timeout": onestep_receipt_timeout();
      "onestep_fallback_load": onestep_fallback_load();
      "onestep_enable_writes": onestep_enable_writes();
      "onestep_duplicate": onestep_duplicate();
      default: $fatal(1, "unknown case %s", name);
    endcase
  endtask

  // The suite, or one case with the recovery it needs. Cases that cut ports run after those
  // that need every port, and the core reset comes last. The enable-write case goes just before
  // the core reset, because a design that reads the bit live can leave A's relay stuck.
  task automatic test_onestep_cases(string only);
    string names[$] = '{"onestep_rollover", "onestep_relay", "onestep_sequence_ids", "onestep_latency",
                        "onestep_behind_frame", "onestep_domains", "onestep_late_load",
                        "onestep_gm_change", "onestep_latency_writes", "onestep_receipt_timeout",
                        "onestep_fallback_load", "onestep_bad_fcs", "onestep_link_down",
                        "onestep_reset_tx", "onestep_reset_rx", "onestep_recovery",
                        "onestep_duplicate", "onestep_enable_writes", "onestep_core_reset"};
    int budgets[$] = '{1500, 800, 600, 400, 600, 600, 800, 800, 800, 1200, 1200, 500, 500, 500, 600, 2500,
                       500, 1200, 3000};
    // Second boundaries of A and then B soon after calibration, for the rollover case
    if (only == "" || only == "onestep_rollover") begin
      lead_a = 650_000;
      lead_b = 800_000;
    end
    cycle_limit = 60_000_000;
    case_begin("onestep_bring_up");
    onestep_bring_up(35.0, -40.0);
    start_syncs();
    case_verdict();
    foreach (names[k]) begin
      if (!wanted(names[k])) continue;
      if (only != "" && names[k] != only
          && !(names[k] == "onestep_recovery" && only inside {"onestep_link_down", "onestep_reset_tx", "onestep_reset_rx"}))
        continue;
      run_case(names[k], (long_form ? 2.0 : 1.0) * budgets[k] * 1000.0);
    end
    closing("onestep_closing");
  endtask

`ifdef WC_GATE_CHAIN
  `include "wc_gate_chain.svh"
`endif

  initial begin
    void'($value$plusargs("test=%s", test));
    void'($value$plusargs("cases=%s", wanted_cases));
    long_form = $test$plusargs("long");
    one_step = test.substr(0, 6) == "onestep";
    // mkdir is atomic, so runs of the same test in parallel each get a folder of their own
    void'($value$plusargs("dump_root=%s", dump_root));
    void'($system($sformatf("mkdir -p %s/dump", dump_root)));
    for (int k = 0; k < 1000; k++)
      if ($system($sformatf("mkdir %s/dump/%s_%0d 2>/dev/null", dump_root, test, k)) == 0) begin
        dump_dir = $sformatf("%s/dump/%s_%0d", dump_root, test, k);
        dump_path = {dump_dir, "/frames.txt"};
        break;
      end
    void'($value$plusargs("dump=%s", dump_path));
    sb = new();
    sb.dump_fd = $fopen(dump_path, "w");
    if (sb.dump_fd == 0) $fatal(1, "cannot open %s", dump_path);
    sb.pdelay_interval_ns = 244140.625;
    // A bias moved into the model shows that the correction check can fail
    void'($value$plusargs("probe_bias_ns=%f", sb.probe_bias_ns));
    skip_lclk_load = $test$plusargs("skip_lclk_load");
    sb.gm_epoch = (3000 * NS_PER_SEC + NS_PER_SEC - 1_800_000) * SCALE;
    foreach (cable_delay[i, p]) begin
      cable_delay[i][p] = random_delay();
      cable_asymmetry[i][p] = ($urandom % 400) / 100.0;
      cable_up[i][p] = 1;
      extra_responders[i][p] = 0;
      partner_background[i][p] = 0;
    end
    `GM.epoch = sb.gm_epoch;
    case (test)
      "e2e": test_e2e();
      "latency": test_latency();
      "pdelay_interval": test_pdelay_interval();
      "fup_corner": test_fup_corner();
      "rollover": test_rollover();
      "two_responders": test_two_responders();
      "link_down": test_link_down();
      "sync_behind_frame": test_sync_behind_frame();
      "master_down": test_master_down();
      "rx_burst": test_rx_burst();
      "reset_core": test_reset_core();
      "reset_gmii_rx": port_half_reset(2, 1);
      "reset_gmii_tx": port_half_reset(2, 0);
      "reset_xgmii_rx": port_half_reset(9, 1);
      "reset_xgmii_tx": port_half_reset(9, 0);
      "axis_cut": test_axis_cut();
      "cpl_early": test_cpl_early();
      "held_sync": test_held_sync();
      "domain0_off": test_domain0_off();
      "onestep_suite": test_onestep_cases("");
      "chain_suite": test_chain_cases();
      "onestep": test_onestep_cases("onestep_relay");
`ifdef WC_GATE_CHAIN
      "gate_chain": test_gate_chain();
`endif
      default:
        if (one_step) test_onestep_cases(test);
        else $fatal(1, "unknown test %s", test);
    endcase
  end

endmodule
