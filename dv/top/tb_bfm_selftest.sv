// Testbench self-test: nodes, links, MAC BFM and model against each other
`timescale 1ns / 1fs
module tb_bfm_selftest;
  import wc_tb_pkg::*;
  import wc_model_pkg::*;

  int failures = 0;
  int checks = 0;
  longint one_step_origin;

  task automatic check(bit ok, string text);
    checks++;
    if (!ok) begin
      failures++;
      $error("%s", text);
    end
  endtask

  // GMII pair and XGMII pair of nodes over asymmetric cables
  logic [1:0] gm_tx_clk, peer_tx_clk, gm_rx_clk, peer_rx_clk;
  logic [1:0][63:0] gm_txd, peer_txd, gm_rxd, peer_rxd;
  logic [1:0][7:0] gm_txc, peer_txc, gm_rxc, peer_rxc;

  for (genvar k = 0; k < 2; k++) begin : pair
    wc_node #(.XGMII(k)) gm (
        .tx_clk(gm_tx_clk[k]),
        .txd(gm_txd[k]),
        .txc(gm_txc[k]),
        .rx_clk(gm_rx_clk[k]),
        .rxd(gm_rxd[k]),
        .rxc(gm_rxc[k])
    );
    wc_node #(.XGMII(k)) peer (
        .tx_clk(peer_tx_clk[k]),
        .txd(peer_txd[k]),
        .txc(peer_txc[k]),
        .rx_clk(peer_rx_clk[k]),
        .rxd(peer_rxd[k]),
        .rxc(peer_rxc[k])
    );
    wc_link #(.XGMII(k)) down (
        .tx_clk(gm_tx_clk[k]),
        .txd(gm_txd[k]),
        .txc(gm_txc[k]),
        .rx_clk(peer_rx_clk[k]),
        .rxd(peer_rxd[k]),
        .rxc(peer_rxc[k])
    );
    wc_link #(.XGMII(k)) up (
        .tx_clk(peer_tx_clk[k]),
        .txd(peer_txd[k]),
        .txc(peer_txc[k]),
        .rx_clk(gm_rx_clk[k]),
        .rxd(gm_rxd[k]),
        .rxc(gm_rxc[k])
    );
  end

  // One harness around the pass-through stand-in
  logic [9:0] h_tx_clk, h_rx_clk;
  logic [9:0][63:0] h_txd, h_rxd;
  logic [9:0][7:0] h_txc, h_rxc;
  wc_dut_harness #(.INST(0)) harness (
      .phy_tx_clk(h_tx_clk),
      .phy_txd(h_txd),
      .phy_txc(h_txc),
      .phy_rx_clk(h_rx_clk),
      .phy_rxd(h_rxd),
      .phy_rxc(h_rxc)
  );
  assign h_rx_clk = h_tx_clk;
  assign h_rxd = h_txd;
  assign h_rxc = h_txc;

  // Model equations against numbers worked by hand
  task automatic model_equations();
    real n = 0.0001 * RATE_SCALE;
    longint c = longint'(0.00005 * RATE_SCALE);
    longint r = sat32(c + longint'(n));
    real mld = mean_link_delay(0, 1000 * SCALE, 2000 * SCALE, 2100 * SCALE, 1.0);
    real value;
    check(mld == 550.0 * SCALE, $sformatf("meanLinkDelay %f, expected 550 ns", mld / SCALE));
    mld = mean_link_delay(0, 1000 * SCALE, 2000 * SCALE, 2100 * SCALE, 1.0001);
    check(mld > 550.104 * SCALE && mld < 550.106 * SCALE, "meanLinkDelay with a rate ratio");
    // The example of the peer delay section: +50 ppm, d41 3000 ns, d32 2400 ns
    mld = mean_link_delay(0, 0, 2400 * SCALE, 3000 * SCALE, 1.0 + 109951163.0 / RATE_SCALE);
    check(mld > 300.0749 * SCALE && mld < 300.0751 * SCALE, $sformatf("meanLinkDelay %f, expected 300.075", mld / SCALE));
    // -5000 ns in, 500 ns link, 1000 ns residence, n 100 ppm, c 50 ppm
    value = relay_correction(-5000 * SCALE, 500.0 * SCALE, n, r, 1000 * SCALE);
    check(value / SCALE > -3499.8251 && value / SCALE < -3499.8249, $sformatf("relay correction %f", value / SCALE));
    check(sat32(64'sd2147483000 + 64'sd1000) == 64'sd2147483647, "sat32 high");
    check(sat32(-64'sd2147483000 - 64'sd1000) == -64'sd2147483648, "sat32 low");
    value = rate_offset_of(0, 0, 1000100 * SCALE, 1000000 * SCALE);
    check(value > 0.0001 * RATE_SCALE - 1 && value < 0.0001 * RATE_SCALE + 1, "neighborRateRatio offset");
  endtask

  // Timestamp window against a synthetic fixed-latency sampler
  task automatic window_model();
    ts_window w = new();
    real mu = 3.37;
    longint lo, hi;
    int exact = 0;
    for (int i = 0; i < 40; i++) begin
      real kc = 1000.0 + ($urandom % 100000) / 7.3;
      w.add(kc, longint'($floor(kc - mu)));
    end
    for (int i = 0; i < 100; i++) begin
      real kc = 5000.0 + ($urandom % 100000) / 3.1;
      longint truth = longint'($floor(kc - mu));
      w.predict(kc, lo, hi);
      check(lo <= truth && truth <= hi, "window prediction misses the sampler");
      if (lo == hi) exact++;
    end
    check(exact > 80, $sformatf("window prediction exact only %0d of 100 times", exact));
    check(w.jumps == 0, "window saw a jump from a fixed sampler");
    w.add(9000.5, longint'($floor(9000.5 - mu)) + 2);
    check(w.jumps == 1 && w.worst_jump == 2, "window missed a jump of two counts");
  endtask

  // Peer delay between ideal nodes gives the mean cable delay exactly
  task automatic pdelay_between_nodes();
    pair[0].down.delay_ns = 123.4;
    pair[0].up.delay_ns = 140.0;
    pair[1].down.delay_ns = 55.5;
    pair[1].up.delay_ns = 47.1;
    pair[1].gm.phy.start_lane_mode = 2;
    pair[1].peer.phy.start_lane_mode = 2;
    pair[0].peer.pdelay_interval_ns = 20000.0;
    pair[1].peer.pdelay_interval_ns = 20000.0;
    pair[0].peer.initiator = 1;
    pair[1].peer.initiator = 1;
    pair[0].gm.phy.background = 1;
    pair[0].gm.phy.background_size = 300;
    #200000;
    pair[0].peer.initiator = 0;
    pair[1].peer.initiator = 0;
    #20000;
    check(pair[0].peer.pdelay_exchanges >= 5, $sformatf("GMII exchanges %0d", pair[0].peer.pdelay_exchanges));
    check(pair[1].peer.pdelay_exchanges >= 5, $sformatf("XGMII exchanges %0d", pair[1].peer.pdelay_exchanges));
    // The receiver samples half a line period after a byte arrives and the transmitter's point
    // is a full period after it presents the byte, so the measured delay is that much shorter
    check(pair[0].peer.last_link_delay > 127.69 && pair[0].peer.last_link_delay < 127.71,
          $sformatf("GMII link delay %f, expected 131.7 - 4", pair[0].peer.last_link_delay));
    check(pair[1].peer.last_link_delay > 48.09 && pair[1].peer.last_link_delay < 48.11,
          $sformatf("XGMII link delay %f, expected 51.3 - 3.2", pair[1].peer.last_link_delay));
    check(pair[1].peer.mon.errors == 0 && pair[1].gm.mon.errors == 0, "XGMII monitor saw errors");
  endtask

  // Frame loss, Sync and Follow_Up delivery, lost and duplicated Follow_Ups
  task automatic grandmaster_and_loss();
    int syncs_before = pair[0].peer.syncs_received;
    int fups = pair[0].peer.follow_ups_received;
    pair[0].gm.phy.background = 0;
    #20000;
    for (int i = 0; i < 4; i++) begin
      pair[0].gm.send_sync(i == 1 ? 1 : i == 2 ? 2 : 0, i == 3 ? 5000 : 0);
      #2000;
    end
    check(pair[0].peer.syncs_received - syncs_before == 4, "Syncs lost between nodes");
    check(pair[0].peer.follow_ups_received - fups == 4, "Follow_Up count wrong (expected 1 lost, 1 doubled)");
    pair[0].down.drop_next = 1;
    pair[0].gm.send_sync();
    #2000;
    check(pair[0].peer.syncs_received - syncs_before == 4, "a dropped frame arrived");
    check(pair[0].down.dropped >= 1, "link did not count the drop");
  endtask

  // MAC BFM background traffic through the stand-in and the register master
  task automatic harness_traffic();
    logic [31:0] id;
    harness.start_clocks(50.0);
    harness.release_resets();
    harness.read_reg(16'h0000, id);
    check(id == 32'h5743_4750, $sformatf("ID read %08h", id));
    harness.set_background(1);
    harness.set_mac(8, 100, 0, 4);
    harness.set_mac(9, 100, 0, 2);
    #60000;
    check(harness.port[0].tx_mon.count >= 3, $sformatf("GMII background frames %0d", harness.port[0].tx_mon.count));
    check(harness.port[8].tx_mon.count >= 30, $sformatf("XGMII background frames %0d", harness.port[8].tx_mon.count));
    check(harness.port[9].rx_mon.count >= 30, "XGMII loopback frames missing");
    check(harness.port[8].tx_mon.errors == 0 && harness.port[0].tx_mon.errors == 0, "monitor errors on background");
  endtask

  // Register master against the stand-in's register slave. The reset is driven
  // directly, because the harness's own core reset task also checks that the
  // design accepts nothing, and the stand-in's slave does.
  task automatic register_master();
    logic [31:0] id;
    logic [1:0] resp;
    longint unsigned aw_edge, w_edge, b_edge, next_aw_edge, next_w_edge, next_b_edge;
    longint unsigned ar_edge, r_edge, next_ar_edge, next_r_edge;
    bit early = 0;
    int finished = 0;
    int errors_before = harness.axil.errors;

    // Called in reset, presented after the release
    harness.rst_n = 0;
    fork
      harness.axil.read(16'h0000, id, resp);
      begin
        repeat (20) begin
          @(posedge harness.core_clk);
          early |= harness.s_axil_arvalid !== 1'b0;
        end
        @(negedge harness.core_clk);
        harness.rst_n = 1;
      end
    join
    check(!early, "register read presented while rst_n was low");
    check(id == 32'h5743_4750 && resp == 0, $sformatf("register read after the reset: %08h, response %b", id, resp));

    // Cut short by a reset
    fork
      harness.axil.write(16'h0004, 32'h1, 4'hF, resp);
      begin
        wait (harness.s_axil_awvalid || harness.s_axil_wvalid);
        harness.rst_n = 0;
      end
    join
    check(resp === 2'bxx, $sformatf("write cut short by a reset: response %b", resp));
    early = 0;
    repeat (4) begin
      @(posedge harness.core_clk);
      early |= harness.s_axil_awvalid !== 1'b0 || harness.s_axil_wvalid !== 1'b0;
    end
    check(!early, "write valids high in the reset that cut the write short");
    @(negedge harness.core_clk);
    harness.rst_n = 1;

    // Back to back without delays
    harness.axil.max_delay = 0;
    harness.axil.write_timed(16'h0004, 32'h2, 4'hF, resp, aw_edge, w_edge, b_edge);
    harness.axil.write_timed(16'h0004, 32'h3, 4'hF, resp, next_aw_edge, next_w_edge, next_b_edge);
    check(next_aw_edge == b_edge + 1 && next_w_edge == b_edge + 1,
          $sformatf("second write taken %0d and %0d edges after the first response", next_aw_edge - b_edge, next_w_edge - b_edge));
    harness.axil.read_timed(16'h0000, id, resp, ar_edge, r_edge);
    harness.axil.read_timed(16'h0000, id, resp, next_ar_edge, next_r_edge);
    check(next_ar_edge == r_edge + 1, $sformatf("second read taken %0d edges after the first data", next_ar_edge - r_edge));
    harness.axil.max_delay = 2;

    // Callers in several processes take turns
    for (int k = 0; k < 3; k++)
      fork
        automatic int caller = k;
        begin
          for (int n = 0; n < 6; n++) begin
            logic [31:0] data;
            logic [15:0] addr = (n + caller) % 2 ? 16'h0004 : 16'h0000;
            harness.axil.read_ok(addr, data);
            check(data == (addr == 0 ? 32'h5743_4750 : 32'd0), $sformatf("caller %0d read %04h: %08h", caller, addr, data));
            harness.axil.write_ok(16'h0004, 32'(n));
          end
          finished++;
        end
      join_none
    wait (finished == 3);
    check(harness.axil.errors == errors_before, "register accesses with an error response");
    check(harness.axil.timeouts == 0, "register accesses that timed out");
  endtask

  // Dump the grandmaster's frames and run the pcap checker on them
  task automatic pcap_check();
    string path;
    int status;
    int one_step_seen = 0;
    void'($system("mkdir -p build/top/dump"));
    for (int k = 0; k < 1000; k++)
      if ($system($sformatf("mkdir build/top/dump/selftest_%0d 2>/dev/null", k)) == 0) begin
        path = $sformatf("build/top/dump/selftest_%0d/frames.txt", k);
        break;
      end
    void'($value$plusargs("dump=%s", path));
    sb.dump_fd = $fopen(path, "w");
    check(sb.dump_fd != 0, "cannot open the frame dump");
    foreach (pair[0].peer.received[i]) begin
      wire_frame f = pair[0].peer.received[i];
      ptp_msg m = parse_frame(f.data);
      string extra = "";
      if (m != null && m.msg_type == T_FOLLOW_UP)
        extra = $sformatf(" ptp.v2.fu.preciseorigintimestamp.seconds=%0d", m.ts_sec);
      if (m != null && m.msg_type == T_SYNC && !m.two_step()) begin
        one_step_seen++;
        check(m.ts_exact() == one_step_origin && m.tlv_ok && m.correction < 0,
              $sformatf("one-step Sync origin %0d, sent at %0d", m.ts_exact(), one_step_origin));
        extra = $sformatf(" ptp.v2.flags.twostep=0 ptp.v2.sdr.origintimestamp.seconds=%0d ptp.v2.sdr.origintimestamp.nanoseconds=%0d ptp.v2.correction.ns@%0d..%0d ptp.as.fu.cumulativeScaledRateOffset=0",
                          m.ts_sec, m.ts_ns, floor_div(m.correction, SCALE) - 1, floor_div(m.correction, SCALE) + 1);
      end
      sb.dump(9, 0, f.t_pin, f.data, m, extra);
    end
    $fclose(sb.dump_fd);
    sb.dump_fd = 0;
    check(one_step_seen == 1, $sformatf("%0d one-step Syncs in the dump", one_step_seen));
    status = $system($sformatf("python3 dv/model/check_pcap.py %s", path));
    check(status == 0, $sformatf("pcap checker failed with status %0d", status));
  endtask

  initial begin
    sb = new();
    pair[0].gm.start(1.7);
    pair[0].peer.start(3.3);
    pair[1].gm.start(0.9);
    pair[1].peer.start(2.1);
    pair[0].peer.mac = 48'h02_11_22_00_00_02;
    pair[0].peer.clock_id = 64'h0011_22FF_FE00_0002;
    pair[1].peer.mac = 48'h02_11_22_00_00_03;
    pair[1].peer.clock_id = 64'h0011_22FF_FE00_0003;
    pair[0].peer.phy.mac = pair[0].peer.mac;
    pair[1].peer.phy.mac = pair[1].peer.mac;
    pair[0].gm.epoch = 1000 * NS_PER_SEC * SCALE + 999_990_000 * SCALE;
    model_equations();
    window_model();
    pdelay_between_nodes();
    grandmaster_and_loss();
    pair[0].peer.keep = 1;
    pair[0].gm.send_sync();
    // One-step: origin and correction written into the frame as its SFD leaves
    pair[0].gm.one_step = 1;
    pair[0].gm.send_sync(0, 3000);
    one_step_origin = pair[0].gm.last_origin;
    pair[0].gm.one_step = 0;
    pair[0].gm.send_sync(0, 3000);
    #3000;
    pcap_check();
    harness_traffic();
    register_master();
    if (failures == 0 && checks > 20) $display("TEST PASSED (%0d checks)", checks);
    else $fatal(1, "TEST FAILED: %0d of %0d checks", failures, checks);
    $finish;
  end

  initial begin
    #5ms;
    $fatal(1, "watchdog: self-test did not finish");
  end

endmodule
