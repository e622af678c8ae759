// Scenarios of the wc_bmca testbench, each checked against the model at every step

  // Neighbor A on port pa and neighbor B on port pb offer a grandmaster each;
  // the two differ only in the field under test, and B's is better
  task automatic compare_case(input string field, input int pa, input int pb);
    ann_t a, b;
    a = gm_ann(8'd100, 64'h00A0_0000_0000_00A0, 2, 64'h0000_0000_0000_0A0A);
    b = a;
    case (field)
      "priority1": b.root[111:104] = a.root[111:104] - 1;
      "clockClass": b.root[103:96] = a.root[103:96] - 1;
      "clockAccuracy": b.root[95:88] = a.root[95:88] - 1;
      "variance": b.root[87:72] = a.root[87:72] - 1;
      "priority2": b.root[71:64] = a.root[71:64] - 1;
      "gmIdentity": b.root[63:0] = a.root[63:0] - 1;
      "stepsRemoved": b.steps = a.steps - 1;
      "sourceClock": b.source[79:16] = a.source[79:16] - 1;
      "sourcePort": begin
        a.source[15:0] = 16'd7;
        b.source[15:0] = 16'd3;
      end
      default: ;  // receiving port only: the same message on both ports
    endcase
    send_announce(pa, 0, a);
    check_all({field, " first"});
    send_announce(pb, 0, b);
    check_all({field, " second"});
    if (field != "receivingPort" && port_role[0][pb] !== ROLE_SLAVE)
      fail($sformatf("%s: the better vector's port is not the slave port", field));
    if (field == "receivingPort" && port_role[0][(pa < pb) ? pa : pb] !== ROLE_SLAVE)
      fail("receiving port: the lower port number is not the slave port");
  endtask

  task automatic test_compare();
    string fields[$];
    fields = '{"priority1", "clockClass", "clockAccuracy", "variance", "priority2", "gmIdentity",
               "stepsRemoved", "sourceClock", "sourcePort", "receivingPort"};
    foreach (fields[i]) begin
      int pa, pb;
      pa = $urandom_range(NP - 1);
      pb = (pa + 1 + $urandom_range(NP - 2)) % NP;
      compare_case(fields[i], pa, pb);
      reset_dut();
      repeat (80) @(negedge clk);
    end
    // a grandmaster worse than ours: we stay grandmaster, its port is master
    send_announce(0, 0, gm_ann(8'd250, 64'h0B, 1, 64'h0C));
    check_all("worse grandmaster");
    if (!gm_self[0]) fail("a worse grandmaster took over");
  endtask

  // Several grandmasters, ports and domains at once, with passive ports
  task automatic test_roles();
    neighbors_all();
    check_all("neighbors");
    for (int d = 0; d < ND; d++) begin
      // domain d: grandmaster G1 on the lowest port, G1 again two hops further on
      // the next (passive), and a worse G2 on a third (master)
      send_announce(d % NP, d, gm_ann(8'(10 + d), 64'h100 + d, 1, 64'h200 + d));
      send_announce((d + 1) % NP, d, gm_ann(8'(10 + d), 64'h100 + d, 3, 64'h300 + d));
      if (NP > 2) send_announce((d + 2) % NP, d, gm_ann(8'd200, 64'h400 + d, 0, 64'h500 + d));
      check_all($sformatf("domain %0d", d));
    end
    // a better grandmaster appears on another port of domain 0
    if (NP > 3) begin
      send_announce(3, 0, gm_ann(8'd5, 64'h600, 4, 64'h700));
      check_all("better grandmaster");
      // the old slave's grandmaster improves (same source, new information)
      send_announce(0, 0, gm_ann(8'd4, 64'h100, 1, 64'h200));
      check_all("slave improves");
    end
    // repeated and inferior Announces change nothing but the timer
    send_announce(0, 0, gm_ann(8'd4, 64'h100, 1, 64'h200));
    send_announce(NP - 1, 0, gm_ann(8'd254, 64'h800, 1, 64'h900));
    check_all("repeated and inferior");
  endtask

  // Announce receipt timeout and Sync receipt timeout age the information
  task automatic test_timeout();
    neighbors_all();
    send_announce(0, 1, gm_ann(8'd10, 64'h100, 1, 64'h200));
    send_announce(1, 1, gm_ann(8'd20, 64'h110, 1, 64'h210));
    check_all("two grandmasters");
    fire(TMR_ANNOUNCE_RX_TIMEOUT, 0, 1);
    check_all("slave port timed out");
    fire(TMR_ANNOUNCE_RX_TIMEOUT, 0, 1);
    fire(TMR_ANNOUNCE_RX_TIMEOUT, NP - 1, 1);
    check_all("timeouts of ports without received information");
    pulse_sync_timeout(1);
    check_all("sync receipt timeout of the slave port");
    pulse_sync_timeout(1);
    check_all("sync receipt timeout with no slave port");
    send_announce(0, 1, gm_ann(8'd10, 64'h100, 1, 64'h200));
    check_all("grandmaster back");
    fire(TMR_ANNOUNCE_RX_TIMEOUT, 0, 1);
    check_all("grandmaster lost again");
  endtask

  // Discard rules and their order
  task automatic test_discard();
    ann_t a;
    logic [63:0] path[$];
    neighbors_all();
    a = gm_ann(8'd10, 64'h100, 1, 64'h200);
    a.source[79:16] = regs.clock_identity;
    send_announce(0, 0, a);
    check_all("own");
    path = '{64'h11, regs.clock_identity, 64'h33};
    send_announce(0, 0, gm_ann(8'd10, 64'h100, 1, 64'h200), path, 1);
    check_all("loop");
    a = gm_ann(8'd10, 64'h100, 255, 64'h200);
    send_announce(0, 0, a);
    a.steps = 16'd300;
    send_announce(0, 0, a);
    check_all("stepsRemoved 255 and more");
    a.steps = 16'd254;
    send_announce(0, 0, a);
    check_all("stepsRemoved 254 taken");
    set_port(1, 1, 0);
    send_announce(1, 0, gm_ann(8'd5, 64'h100, 1, 64'h200));
    set_port(1, 1, 1);
    check_all("port not asCapable");
    fire(TMR_SIGNALING_RX_TIMEOUT, 2, ND - 1);
    send_announce(2, ND - 1, gm_ann(8'd5, 64'h100, 1, 64'h200));
    check_all("neighbor not gPTP-capable");
    // an offer withdrawn in mid-decision is taken again later
    send_announce(3 % NP, 0, gm_ann(8'd3, 64'h900, 1, 64'h910), '{}, 0, 2);
    check_all("withdrawn offer");
  endtask

  // Path traces: refresh rule, slave changes, capacity, deferral while busy
  task automatic test_path();
    logic [63:0] path[$];
    neighbors_all();
    // the first Announce makes port 0 slave; its path waits for the next one
    path = {};
    for (int i = 0; i < 100; i++) path.push_back({32'hC0DE_0000, 32'(i)});
    send_announce(0, 0, gm_ann(8'd10, 64'h100, 99, 64'h200), path);
    check_all("new slave port, path waits");
    fire(TMR_ANNOUNCE_TX, 1, 0);
    check_all("no Announce while the path waits");
    send_announce(0, 0, gm_ann(8'd10, 64'h100, 99, 64'h200), path);
    check_all("100 entries");
    fire(TMR_ANNOUNCE_TX, 1, 0);
    check_all("Announce with the path");
    // 127 entries fill a bank with our identity, 128 cannot be extended
    path.delete();
    for (int i = 0; i < 127; i++) path.push_back({32'hBEEF_0000, 32'(i)});
    send_announce(0, 0, gm_ann(8'd10, 64'h100, 126, 64'h200), path);
    check_all("127 entries");
    path.push_back(64'hBEEF_0000_0000_007F);
    send_announce(0, 0, gm_ann(8'd10, 64'h100, 127, 64'h200), path);
    check_all("128 entries");
    for (int i = 0; i < 52; i++) path.push_back({32'hFACE_0000, 32'(i)});
    send_announce(0, 0, gm_ann(8'd10, 64'h100, 178, 64'h200), path);
    check_all("180 entries");
    send_announce(0, 0, gm_ann(8'd10, 64'h100, 1, 64'h200));
    check_all("no path-trace TLV");
    // a path that changes while an Announce of the domain is in a slot waits
    path = '{64'hAA, 64'hBB, 64'hCC};
    @(negedge clk);
    pt_busy[0] = 1;
    send_announce(0, 0, gm_ann(8'd10, 64'h100, 3, 64'h200), path);
    repeat (100) @(negedge clk);
    if (pt_len[0] !== 8'd1) fail("path changed while pt_busy was high");
    @(negedge clk);
    pt_busy[0] = 0;
    check_all("path applied after pt_busy");
    // the same stream in two domains with the same slave port
    if (ND > 1) begin
      send_announce(0, 1, gm_ann(8'd30, 64'h130, 1, 64'h200), '{64'h1, 64'h2});
      send_announce(0, 1, gm_ann(8'd30, 64'h130, 1, 64'h200), '{64'h1, 64'h2});
      check_all("second domain, same slave port");
    end
    // the slave moves to another port: path waits again, then the new one
    send_announce(NP - 1, 0, gm_ann(8'd2, 64'h150, 5, 64'h250), '{64'h5, 64'h6});
    check_all("slave moved");
    send_announce(NP - 1, 0, gm_ann(8'd2, 64'h150, 5, 64'h250), '{64'h5, 64'h6});
    check_all("new slave's path");
    // losing the grandmaster leaves our own identity alone
    fire(TMR_ANNOUNCE_RX_TIMEOUT, NP - 1, 0);
    fire(TMR_ANNOUNCE_RX_TIMEOUT, 0, 0);
    check_all("grandmaster lost");
  endtask

  // Two slave ports stream at once: the stream that starts first is kept and
  // the other is dropped, so only the first port's domain gets a new path
  task automatic test_streams();
    logic [63:0] first[$], second[$];
    neighbors_all();
    send_announce(0, 0, gm_ann(8'd10, 64'h100, 1, 64'h200));
    send_announce(1, ND - 1, gm_ann(8'd10, 64'h101, 1, 64'h201));
    check_all("two slave ports, paths waiting");
    for (int i = 0; i < 20; i++) begin
      first.push_back({32'hF1F1_0000, 32'(i)});
      second.push_back({32'hF2F2_0000, 32'(i)});
    end
    // one entry a cycle on the drain's single stream, the two ports alternating
    for (int i = 0; i < 2 * first.size(); i++) begin
      int port, index;
      port = i % 2;
      index = i / 2;
      @(negedge clk);
      pt_valid = 1;
      pt.port = PORT_W'(port);
      pt.index = 8'(index);
      pt.clock_identity = (port == 0) ? first[index] : second[index];
      pt.last = index == first.size() - 1;
    end
    @(negedge clk);
    pt_valid = 0;
    m_kept = 1;
    m_kept_port = 0;
    m_kept_entries = first;
    send_announce(1, ND - 1, gm_ann(8'd10, 64'h101, 1, 64'h201), second, 0, 0, 1);
    send_announce(0, 0, gm_ann(8'd10, 64'h100, 1, 64'h200), first, 0, 0, 1);
    check_all("overlapping streams");
    // the dropped port's next Announce brings its path
    send_announce(1, ND - 1, gm_ann(8'd10, 64'h101, 1, 64'h201), second);
    check_all("second path on the next Announce");
  endtask

  // Neighbor detection
  task automatic test_neighbor();
    check_all("start");
    // nothing heard yet: domains other than number 0 keep their ports disabled
    for (int d = 0; d < ND; d++) fire(TMR_SIGNALING_RX_TIMEOUT, 0, d);
    check_all("silent neighbor on port 0");
    if (neighbor_irqs != ND) fail($sformatf("%0d neighbor interrupts, expected %0d", neighbor_irqs, ND));
    send_signaling(1, ND - 1);
    check_all("neighbor heard");
    send_signaling(1, ND - 1, 0);
    check_all("Signaling without the TLV");
    fire(TMR_SIGNALING_RX_TIMEOUT, 1, ND - 1);
    check_all("neighbor timed out");
    set_port(2, 1, 0);
    send_signaling(2, 0);
    check_all("Signaling on a port that is not asCapable");
    set_port(2, 1, 1);
    check_all("port asCapable again");
    for (int p = 0; p < NP; p++) fire(TMR_SIGNALING_TX, p, ND - 1);
    set_port(0, 0, 0);
    fire(TMR_SIGNALING_TX, 0, 0);
    check_all("Signaling requests");
    set_port(0, 1, 1);
    check_all("port up again");
  endtask

  // Announce requests and their contents
  task automatic test_tx();
    neighbors_all();
    for (int d = 0; d < ND; d++) for (int p = 0; p < NP; p++) fire(TMR_ANNOUNCE_TX, p, d);
    check_all("grandmaster Announces");
    send_announce(0, 0, gm_ann(8'd10, 64'h100, 7, 64'h200), '{64'h42});
    send_announce(0, 0, gm_ann(8'd10, 64'h100, 7, 64'h200), '{64'h42});
    for (int p = 0; p < NP; p++) fire(TMR_ANNOUNCE_TX, p, 0);
    check_all("relayed grandmaster Announces");
    // requests of one port and domain are flags, so each is fired once here
    tx_ready_pct = 5;
    for (int d = 0; d < ND; d++) for (int p = NP - 1; p >= 0; p--) fire(TMR_ANNOUNCE_TX, p, d);
    repeat (4000) @(negedge clk);
    tx_ready_pct = 50;
    check_all("back-pressure");
  endtask

  // External port configuration beside BMCA domains
  task automatic test_ext();
    wc_regs_t r;
    neighbors_all();
    r = regs;
    r.external_port_config = '0;
    r.external_port_config[0] = 1'b1;
    set_regs(r);
    check_all("domain 0 external");
    for (int p = 0; p < NP; p++)
      write_desired(p, 0, (p == 1) ? ROLE_SLAVE : ((p % 3 == 2) ? ROLE_PASSIVE : ROLE_MASTER));
    check_all("desired roles");
    send_announce(1, 0, gm_ann(8'd10, 64'h100, 4, 64'h200), '{64'h77, 64'h88});
    send_announce(1, 0, gm_ann(8'd10, 64'h100, 4, 64'h200), '{64'h77, 64'h88});
    send_announce(0, 0, gm_ann(8'd1, 64'h111, 1, 64'h211));
    fire(TMR_ANNOUNCE_RX_TIMEOUT, 1, 0);
    check_all("Announces in the external domain");
    for (int p = 0; p < NP; p++) fire(TMR_ANNOUNCE_TX, p, 0);
    check_all("Announce requests of the external domain");
    if (ND > 1) begin
      send_announce(0, 1, gm_ann(8'd10, 64'h101, 1, 64'h201));
      check_all("BMCA domain beside it");
    end
    set_port(1, 0, 0);
    check_all("external slave port down");
    set_port(1, 1, 1);
    if (ND > 1) begin
      // a domain other than number 0 needs its neighbor in external mode too
      r = regs;
      r.external_port_config[ND-1] = 1'b1;
      set_regs(r);
      write_desired(2, ND - 1, ROLE_MASTER);
      fire(TMR_SIGNALING_RX_TIMEOUT, 2, ND - 1);
      check_all("external domain without its neighbor");
    end
    // back to BMCA mode
    r = regs;
    r.external_port_config = '0;
    set_regs(r);
    check_all("BMCA mode again");
  endtask

  // Configuration writes: priorities, identity, domains on and off at run time
  task automatic test_config();
    wc_regs_t r;
    neighbors_all();
    send_announce(0, 0, gm_ann(8'd100, 64'h100, 1, 64'h200));
    if (ND > 1) send_announce(1, 1, gm_ann(8'd100, 64'h101, 1, 64'h201));
    check_all("grandmasters");
    r = regs;
    r.priority1[0] = 8'd50;
    set_regs(r);
    check_all("our priority1 better");
    r = regs;
    r.priority1[0] = 8'd246;
    r.clock_class[0] = 8'd6;
    set_regs(r);
    check_all("our clockClass better");
    r = regs;
    r.clock_class[0] = 8'd248;
    set_regs(r);
    check_all("grandmaster again");
    if (ND > 1) begin
      r = regs;
      r.domain_enable[1] = 1'b0;
      set_regs(r);
      check_all("domain 1 off");
      r = regs;
      r.domain_enable[1] = 1'b1;
      set_regs(r);
      check_all("domain 1 on");
      neighbors_all();
      send_announce(1, 1, gm_ann(8'd100, 64'h101, 1, 64'h201));
      check_all("domain 1 grandmaster back");
    end
    r = regs;
    r.clock_identity = 64'h0011_22FF_FE33_0000;
    set_regs(r);
    check_all("new identity");
  endtask

  // Resets: in the middle of updates, and an access in the first cycle after
  task automatic test_reset();
    neighbors_all();
    for (int i = 0; i < 6; i++) begin
      fork
        send_announce($urandom_range(NP - 1), $urandom_range(ND - 1), random_ann());
      join_none
      repeat ($urandom_range(30, 1)) @(negedge clk);
      disable fork;
      reset_dut($urandom_range(3, 1));
      check_all($sformatf("reset %0d", i));
      neighbors_all();
    end
    // first cycle after reset: a message, a role write and a read are waiting
    @(negedge clk);
    rst_n = 0;
    rx_valid = 0;
    pt_valid = 0;
    tmr_valid = 0;
    repeat (3) @(negedge clk);
    model_reset();
    for (int p = 0; p < NP; p++)
      for (int d = 0; d < ND; d++) if (signal_ok(d, p)) add_tmr(TMR_SIGNALING_RX_TIMEOUT, p, d);
    // the waiting Announce is taken before the first updates, which then see it
    fork
      send_announce(0, 0, gm_ann(8'd10, 64'h100, 1, 64'h200));
      write_desired(1, 0, ROLE_SLAVE);
      begin
        @(negedge clk);
        rst_n = 1;
      end
    join
    model_update_all();
    check_all("first cycle after reset");
  endtask

  // Random traffic, settled and compared step by step
  task automatic test_random();
    ann_t pool[6];
    foreach (pool[i]) begin
      pool[i] = random_ann();
      pool[i].root[111:104] = 8'($urandom_range(1, 245));
    end
    neighbors_all();
    for (int step = 0; step < 60; step++) begin
      int p, d, what;
      p = $urandom_range(NP - 1);
      d = $urandom_range(ND - 1);
      what = $urandom_range(9);
      case (what)
        0, 1, 2, 3: begin
          logic [63:0] path[$];
          path = {};
          repeat ($urandom_range(5)) path.push_back({$urandom, $urandom});
          send_announce(p, d, pool[$urandom_range(5)], path);
        end
        4: fire(TMR_ANNOUNCE_RX_TIMEOUT, p, d);
        5: fire(TMR_ANNOUNCE_TX, p, d);
        6: send_signaling(p, d);
        7: fire(TMR_SIGNALING_RX_TIMEOUT, p, d);
        8: set_port(p, $urandom_range(3) != 0, $urandom_range(3) != 0);
        default: pulse_sync_timeout(d);
      endcase
      check_all($sformatf("random step %0d", step));
    end
  endtask

  // Domain numbers swapped in one write of their register
  task automatic test_numbers();
    wc_regs_t r;
    check_all("start");
    r = regs;
    r.domain_number[0] = regs.domain_number[1];
    r.domain_number[1] = regs.domain_number[0];
    set_regs(r);
    check_all("numbers of domains 0 and 1 swapped");
    r = regs;
    r.domain_number[0] = regs.domain_number[1];
    r.domain_number[1] = regs.domain_number[0];
    set_regs(r);
    check_all("numbers swapped back");
  endtask

  // Signaling receipt timeouts where the port or the domain cannot signal
  task automatic test_quiet();
    wc_regs_t r;
    check_all("start");
    set_port(1, 0, 0);
    fire(TMR_SIGNALING_RX_TIMEOUT, 1, ND - 1);
    check_all("timeout on a port that is down");
    r = regs;
    r.domain_enable[ND-1] = 1'b0;
    set_regs(r);
    fire(TMR_SIGNALING_RX_TIMEOUT, 2, ND - 1);
    check_all("timeout in a disabled domain");
    set_port(1, 1, 1);
    r = regs;
    r.domain_enable[ND-1] = 1'b1;
    set_regs(r);
    fire(TMR_SIGNALING_RX_TIMEOUT, 1, ND - 1);
    check_all("timeout on a capable port");
  endtask

  // Neighbors that answer no peer delay: a port up but never asCapable still
  // runs neighbor detection, so a silent neighbor is counted and interrupts
  task automatic test_silent();
    check_all("start");
    set_port(3, 1, 0);
    for (int d = 0; d < ND; d++) fire(TMR_SIGNALING_RX_TIMEOUT, 3, d);
    check_all("silent neighbor on a port that lost asCapable");
    set_port(4, 0, 0);
    set_port(4, 1, 0);
    check_all("port up without asCapable");
    for (int d = 0; d < ND; d++) fire(TMR_SIGNALING_RX_TIMEOUT, 4, d);
    for (int d = 0; d < ND; d++) fire(TMR_SIGNALING_TX, 4, d);
    check_all("silent neighbor timed out, Signaling still sent");
    send_signaling(4, ND - 1);
    check_all("TLV before asCapable");
    set_port(4, 1, 1);
    check_all("asCapable after the TLV");
  endtask

  // Requests handed back by the message engine are asked for again with their
  // own sequenceIds, and a port without room holds up no other port
  task automatic test_retry();
    int held;
    neighbors_all();
    tx_retry_pct = 40;
    room_pct = 70;
    for (int round = 0; round < 2; round++) begin
      for (int d = 0; d < ND; d++) begin
        for (int p = 0; p < NP; p++) begin
          fire(TMR_ANNOUNCE_TX, p, d);
          fire(TMR_SIGNALING_TX, p, d);
        end
      end
      repeat (4000) @(negedge clk);
      check_all($sformatf("requests handed back, round %0d", round));
    end
    if (handed_back == 0) fail("no request was handed back");
    tx_retry_pct = 0;
    room_pct = 100;
    room_block[0] = 1;
    for (int d = 0; d < ND; d++) for (int p = 0; p < NP; p++) fire(TMR_ANNOUNCE_TX, p, d);
    repeat (4000) @(negedge clk);
    held = 0;
    foreach (exp_tx[i]) if (exp_tx[i].port_mask[0]) held++;
    foreach (tx_log[i]) if (tx_log[i].port_mask[0]) fail("request sent to a port without room");
    if (held != ND) fail($sformatf("%0d requests for port 0 expected, %0d", ND, held));
    if (tx_log.size() != exp_tx.size() - held) begin
      fail($sformatf("%0d requests sent past port 0, model %0d", tx_log.size(),
                     exp_tx.size() - held));
    end
    room_block[0] = 0;
    check_all("port 0 has room again");
  endtask

  // Offers withdrawn in each step of their decision, or after waiting behind a
  // held counter event, and offered again up to 64 cycles later, some with a
  // Signaling of another port passing them. Each message must act once.
  task automatic flush_passing();
    while (passing.size() != 0) offer(passing.pop_front());
  endtask

  task automatic stall_counters(input int cycles);
    cnt_ready_pct = 0;
    fork
      begin
        repeat (cycles) @(negedge clk);
        cnt_ready_pct = 70;
      end
    join_none
  endtask

  task automatic test_withdraw();
    ann_t a;
    ann_t pool[6];
    logic [63:0] path[$];
    neighbors_all();

    // Slave port with a path, withdrawn in each decision step
    path = '{64'h11, 64'h22, 64'h33};
    send_announce(0, 0, gm_ann(8'd10, 64'h100, 3, 64'h200), path);
    for (int w = 1; w <= 3; w++) begin
      path.push_back(64'(w));
      send_announce(0, 0, gm_ann(8'd10, 64'h100, 3 + w, 64'h200), path, 0, w);
      check_all($sformatf("slave Announce withdrawn after %0d cycles", w));
    end

    // A better grandmaster on another port, with a Signaling passing it
    send_signaling(2 % NP, 0, 1, 0, 1);
    send_announce(1 % NP, 0, gm_ann(8'd5, 64'h300, 1, 64'h400), '{}, 0, 1);
    flush_passing();
    check_all("superior Announce passed by a Signaling");

    // Announce and Signaling refused behind a held counter event
    a = gm_ann(8'd10, 64'h100, 1, 64'h200);
    a.source[79:16] = regs.clock_identity;
    send_announce(3 % NP, 0, a);
    stall_counters(40);
    send_announce(3 % NP, 0, a, '{}, 0, 4);
    check_all("own Announce withdrawn behind a counter event");
    send_announce(3 % NP, 0, a);
    stall_counters(40);
    send_signaling(4 % NP, 0, 1, 6);
    check_all("Signaling withdrawn behind a counter event");

    // Random traffic with withdrawals
    foreach (pool[i]) begin
      pool[i] = random_ann();
      pool[i].root[111:104] = 8'($urandom_range(1, 245));
    end
    for (int step = 0; step < 40; step++) begin
      int p, d;
      p = $urandom_range(NP - 1);
      d = $urandom_range(ND - 1);
      path = {};
      repeat ($urandom_range(5)) path.push_back({$urandom, $urandom});
      if ($urandom_range(3) == 0) send_signaling((p + 1) % NP, d, 1, 0, 1);
      send_announce(p, d, pool[$urandom_range(5)], path, 0, $urandom_range(1, 6));
      flush_passing();
      check_all($sformatf("withdrawal step %0d", step));
    end
    if (withdrawals < 20) fail($sformatf("only %0d offers were withdrawn", withdrawals));
    $display("withdrawals: %0d", withdrawals);
  endtask

  // Slave change against the Announce ticks: a better grandmaster B reaches
  // port pb while every master port ticks, the Announce of B arriving from 68
  // cycles before to 169 after a tick. Some runs lose A instead, and this
  // system becomes grandmaster. The monitor below holds every Announce request
  // of domain 0 to the path of its own grandmaster.
  localparam logic [63:0] SWEEP_GM_A = 64'h00A0_0000_0000_00A0;
  localparam logic [63:0] SWEEP_GM_B = 64'h00B0_0000_0000_00B0;
  localparam int SWEEP_TICK = 110;

  bit sweep_on = 0;
  bit sweep_second;
  bit sweep_refreshed;
  int sweep_port_b;
  int sweep_len_b;
  int sweep_bad;
  int sweep_a_sent;
  int sweep_b_sent;
  int sweep_own_sent;
  string sweep_first;

  always @(posedge clk) begin
    if (rst_n && sweep_on) begin
      if (sweep_second && rx_valid && rx_ready && rx.msg_type == MSG_ANNOUNCE &&
          32'(rx.port) == sweep_port_b) begin
        sweep_refreshed <= 1;
      end
      if (tx_valid && tx.kind == TXK_ANNOUNCE && tx.domain == '0) begin
        wc_tx_body_announce_t b;
        int want;
        b = wc_tx_body_announce_t'(tx.body);
        want = -1;
        if (b.gm_identity == SWEEP_GM_A) want = 3;
        if (b.gm_identity == SWEEP_GM_B && sweep_refreshed) want = sweep_len_b;
        if (b.gm_identity == regs.clock_identity) want = 1;
        if (32'(pt_len[0]) != want) begin
          if (sweep_bad == 0) begin
            sweep_first = $sformatf(
                "port mask %h grandmaster %h stepsRemoved %0d with pt_len %0d%s",
                tx.port_mask,
                b.gm_identity,
                b.steps_removed,
                pt_len[0],
                sweep_refreshed ? "" : " before the path refresh"
            );
          end
          sweep_bad++;
        end
        if (tx_ready && !tx_retry) begin
          if (b.gm_identity == SWEEP_GM_A) sweep_a_sent++;
          if (b.gm_identity == SWEEP_GM_B) sweep_b_sent++;
          if (b.gm_identity == regs.clock_identity) sweep_own_sent++;
        end
      end
    end
  end

  // One Announce tick on every port but the slave port of A
  task automatic tick_masters(input int pa);
    for (int p = 0; p < NP; p++) begin
      if (p == pa) continue;
      @(negedge clk);
      tmr_valid  = 1;
      tmr.kind   = TMR_ANNOUNCE_TX;
      tmr.port   = PORT_W'(p);
      tmr.domain = '0;
      tmr.stop   = 0;
    end
    @(negedge clk);
    tmr_valid = 0;
  endtask

  task automatic path_change_case(input int offset, input int entries, input bit slot_held,
                                  input bit lose);
    ann_t a, b;
    wc_body_announce_t body;
    wc_rx_msg_t m;
    logic [63:0] path_b[$];
    int pa, pb, b_cycle, sent_before;
    bit done;
    pa = 0;
    pb = NP - 1;
    a = gm_ann(8'd100, SWEEP_GM_A, 1, 64'h0000_0000_0000_0A0A);
    b = gm_ann(8'd50, SWEEP_GM_B, entries - 1, 64'h0000_0000_0000_0B0B);
    for (int i = 0; i < entries; i++) path_b.push_back({32'hB0B0_0000, 32'(i)});

    reset_dut();
    send_announce(pa, 0, a, '{64'hA1, 64'hA2});
    send_announce(pa, 0, a, '{64'hA1, 64'hA2});
    sweep_port_b = pb;
    sweep_len_b = entries + 1;
    sweep_second = 0;
    sweep_refreshed = 0;
    sweep_bad = 0;
    sent_before = lose ? sweep_own_sent : sweep_b_sent;
    sweep_on = 1;

    // B's first Announce: port pb is not the slave port, so its stream is not kept
    body = '0;
    {body.priority1, body.clock_quality, body.priority2, body.gm_identity} = b.root;
    body.current_utc_offset = b.utc;
    body.steps_removed = b.steps;
    body.time_source = b.time_source;
    body.path_entries = 8'(entries);
    m = '0;
    m.port = PORT_W'(pb);
    m.domain = '0;
    m.msg_type = MSG_ANNOUNCE;
    m.major_sdo_id = 4'h1;
    m.flags = b.flags;
    m.source_port_id = b.source;
    m.body = BODY_W'(body);

    done = 0;
    b_cycle = 100 + offset;
    fork
      begin
        for (int c = 0; !done; c++) begin
          if (c % SWEEP_TICK == 100 % SWEEP_TICK) begin
            tick_masters(pa);
            c += NP;
          end else begin
            @(negedge clk);
          end
        end
      end
      begin
        // an Announce of A sits in a slot from before B's first Announce
        if (slot_held) begin
          repeat (30) @(negedge clk);
          pt_busy[0] = 1;
          b_cycle -= 30;
        end
        repeat (b_cycle) @(negedge clk);
        if (lose) begin
          pulse_sync_timeout(0);
        end else begin
          void'(model_announce(pb, 0, b, entries, 0, 0));
          offer(m);
          model_update(0);
        end
        // B's next Announce 2 us later refreshes the path
        repeat (900) @(negedge clk);
        sweep_second = 1;
        if (!lose) send_announce(pb, 0, b, path_b);
        if (slot_held) begin
          repeat (200) @(negedge clk);
          pt_busy[0] = 0;
        end
        repeat (4 * SWEEP_TICK) @(negedge clk);
        done = 1;
      end
    join
    repeat (200) @(negedge clk);
    sweep_on = 0;
    if ((lose ? sweep_own_sent : sweep_b_sent) == sent_before)
      fail($sformatf("offset %0d: no Announce of the new grandmaster", offset));
  endtask

  // The same under external port configuration: the slave port moves from pa to
  // pb by a DESIRED_ROLE write from 30 cycles before to 60 after a tick
  task automatic ext_change_case(input int offset, input int entries, input bit lose);
    wc_regs_t r;
    ann_t a, b;
    logic [63:0] path_b[$];
    int pa, pb, sent_before;
    bit done;
    pa = 0;
    pb = NP - 1;
    a = gm_ann(8'd100, SWEEP_GM_A, 1, 64'h0000_0000_0000_0A0A);
    b = gm_ann(8'd50, SWEEP_GM_B, entries - 1, 64'h0000_0000_0000_0B0B);
    for (int i = 0; i < entries; i++) path_b.push_back({32'hB0B0_0000, 32'(i)});

    reset_dut();
    r = regs;
    r.external_port_config[0] = 1'b1;
    set_regs(r);
    for (int p = 0; p < NP; p++)
      write_desired(p, 0, (p == pa || (p == pb && !lose)) ? ROLE_SLAVE : ROLE_MASTER);
    send_announce(pa, 0, a, '{64'hA1, 64'hA2});
    send_announce(pa, 0, a, '{64'hA1, 64'hA2});
    sweep_port_b = pb;
    sweep_len_b = entries + 1;
    sweep_second = 0;
    sweep_refreshed = 0;
    sweep_bad = 0;
    sent_before = lose ? sweep_own_sent : sweep_b_sent;
    sweep_on = 1;

    done = 0;
    fork
      begin
        for (int c = 0; !done; c++) begin
          if (c % SWEEP_TICK == 100 % SWEEP_TICK) begin
            tick_masters(pa);
            c += NP;
          end else begin
            @(negedge clk);
          end
        end
      end
      begin
        repeat (100 + offset) @(negedge clk);
        write_desired(pa, 0, ROLE_MASTER);
        repeat (900) @(negedge clk);
        sweep_second = 1;
        if (!lose) send_announce(pb, 0, b, path_b);
        repeat (4 * SWEEP_TICK) @(negedge clk);
        done = 1;
      end
    join
    repeat (200) @(negedge clk);
    sweep_on = 0;
    if ((lose ? sweep_own_sent : sweep_b_sent) == sent_before)
      fail($sformatf("external, offset %0d: no Announce of the new grandmaster", offset));
  endtask

  task automatic test_path_change();
    int runs, wrong;
    tx_ready_pct = 20;
    tx_retry_pct = 10;
    wrong = 0;
    sweep_a_sent = 0;
    sweep_b_sent = 0;
    sweep_own_sent = 0;
    runs = 0;
    for (int offset = -68; offset <= 169; offset++) begin
      path_change_case(offset, 1 + (offset + 68) % 4, (offset + 68) % 3 == 0,
                       (offset + 68) % 5 == 4);
      runs++;
      if (sweep_bad != 0) begin
        wrong++;
        fail($sformatf("offset %0d, %0d entries: %0d request cycles with a wrong path, first %s",
                       offset, 1 + (offset + 68) % 4, sweep_bad, sweep_first));
      end
    end
    for (int offset = -30; offset <= 60; offset++) begin
      ext_change_case(offset, 1 + (offset + 30) % 4, (offset + 30) % 3 == 2);
      runs++;
      if (sweep_bad != 0) begin
        wrong++;
        fail($sformatf("external, offset %0d: %0d request cycles with a wrong path, first %s",
                       offset, sweep_bad, sweep_first));
      end
    end
    tx_ready_pct = 50;
    tx_retry_pct = 0;
    default_regs();
    $display("path change: %0d runs, %0d with a wrong path, Announces of A %0d, B %0d, own %0d",
             runs, wrong, sweep_a_sent, sweep_b_sent, sweep_own_sent);
    reset_dut();
  endtask

  // Hold of a domain's Announces at a slave change. An Announce request of
  // port HOLD_MASTER with A's vector is held by the message engine when B
  // takes over, on port HOLD_NEW. The hold must rise at most one cycle after
  // the slave port as the sequencer sees it, and stay up until B's next
  // Announce has refreshed the path. The held request is handed back, nothing
  // is asked for meanwhile, and the next Announce carries B's vector and path
  // and the sequenceId taken back.
  localparam int HOLD_OLD = 0;
  localparam int HOLD_MASTER = 1;
  localparam int HOLD_NEW = NP - 1;
  localparam logic [63:0] HOLD_GM_A = 64'h00A0_0000_0000_00A1;
  localparam logic [63:0] HOLD_GM_B = 64'h00B0_0000_0000_00B1;

  bit hold_watch = 0;
  bit hold_external;
  bit hold_refreshed;
  bit hold_was;
  bit hold_tx_was;
  logic [PORT_W:0] hold_slave_last;
  longint hold_moved_at;
  longint hold_rose_at;
  int hold_asked;
  int hold_back;
  wc_tx_req_t hold_sent[$];
  int hold_sent_len[$];

  function automatic logic [PORT_W:0] hold_slave_seen();
    return hold_external ? {dut.ext_slave_valid_q[0], dut.ext_slave_q[0]} :
        {dut.slave_valid[0], dut.slave_port[0]};
  endfunction

  // Started from the test rather than as a process of its own, so that the
  // random streams of the other tests stay as they were
  task automatic hold_monitor();
    forever begin
      bit announce;
      @(posedge clk);
      if (!(rst_n && hold_watch)) continue;
      if (hold_slave_seen() != hold_slave_last && hold_moved_at < 0) hold_moved_at = cycle;
      hold_slave_last = hold_slave_seen();
      if (tx_hold[0] && !hold_was && hold_rose_at < 0) hold_rose_at = cycle;
      if (!tx_hold[0] && hold_was && !hold_refreshed) fail("hold of domain 0 fell before the refresh");
      hold_was = tx_hold[0];
      if (rx_valid && rx_ready && rx.msg_type == MSG_ANNOUNCE && 32'(rx.port) == HOLD_NEW &&
          hold_moved_at >= 0) begin
        hold_refreshed = 1;
      end
      announce = tx_valid && tx.kind == TXK_ANNOUNCE && tx.domain == '0;
      if (announce && !hold_tx_was && hold_rose_at >= 0 && !hold_refreshed) hold_asked++;
      hold_tx_was = announce;
      if (announce && tx_ready && tx_retry) hold_back++;
      if (announce && tx_ready && !tx_retry) begin
        hold_sent.push_back(tx);
        hold_sent_len.push_back(int'(pt_len[0]));
      end
    end
  endtask

  task automatic hold_case(input bit external_mode);
    ann_t a, b;
    logic [63:0] path_b[$];
    wc_tx_body_announce_t body;
    int seq, n;
    a = gm_ann(8'd100, HOLD_GM_A, 1, 64'h0000_0000_0000_0A0A);
    b = gm_ann(8'd50, HOLD_GM_B, 2, 64'h0000_0000_0000_0B0B);
    path_b = '{64'hB0B0_0000_0000_0001, 64'hB0B0_0000_0000_0002, 64'hB0B0_0000_0000_0003};

    default_regs();
    reset_dut();
    neighbors_all();
    if (external_mode) begin
      wc_regs_t r;
      r = regs;
      r.external_port_config[0] = 1'b1;
      set_regs(r);
      for (int p = 0; p < NP; p++) write_desired(p, 0, (p == HOLD_OLD) ? ROLE_SLAVE : ROLE_MASTER);
    end
    send_announce(HOLD_OLD, 0, a, '{64'hA1, 64'hA2});
    send_announce(HOLD_OLD, 0, a, '{64'hA1, 64'hA2});
    check_all("hold: A is grandmaster");
    if (tx_hold[0]) fail("hold: domain 0 holds with its path refreshed");

    // A's Announce, raised and kept waiting by the message engine
    tx_ready_pct = 0;
    hold_follow = 1;
    seq = m_seq_announce[0][HOLD_MASTER];
    fire(TMR_ANNOUNCE_TX, HOLD_MASTER, 0);
    n = 0;
    while (!tx_valid && n < 200) begin
      @(negedge clk);
      n++;
    end
    body = wc_tx_body_announce_t'(tx.body);
    if (!tx_valid || tx.kind != TXK_ANNOUNCE || body.gm_identity != HOLD_GM_A)
      fail("hold: no Announce request with A's vector");

    // B takes over
    hold_external = external_mode;
    hold_refreshed = 0;
    hold_was = 0;
    hold_tx_was = 1;
    hold_slave_last = hold_slave_seen();
    hold_moved_at = -1;
    hold_rose_at = -1;
    hold_asked = 0;
    hold_back = 0;
    hold_sent = {};
    hold_sent_len = {};
    hold_watch = 1;
    if (external_mode) begin
      write_desired(HOLD_NEW, 0, ROLE_SLAVE);
      write_desired(HOLD_OLD, 0, ROLE_MASTER);
      repeat (60) @(negedge clk);
    end else begin
      send_announce(HOLD_NEW, 0, b);
    end

    // The held request goes back with its sequenceId, and a tick meanwhile asks for nothing
    if (hold_moved_at < 0) fail("hold: the slave port did not move");
    if (hold_rose_at < 0) fail("hold: domain 0 did not hold");
    else if (hold_rose_at > hold_moved_at)
      fail($sformatf("hold: rose %0d cycles after the slave port moved", hold_rose_at - hold_moved_at));
    if (hold_back != 1) fail($sformatf("hold: %0d hand-backs of A's Announce, expected 1", hold_back));
    foreach (exp_tx[i]) begin
      if (exp_tx[i].kind == TXK_ANNOUNCE && exp_tx[i].domain == '0) begin
        exp_tx.delete(i);
        m_seq_announce[0][HOLD_MASTER]--;
        break;
      end
    end
    fire(TMR_ANNOUNCE_TX, HOLD_MASTER, 0);
    repeat (200) @(negedge clk);
    if (!tx_hold[0]) fail("hold: domain 0 stopped holding before the refresh");
    if (hold_asked != 0)
      fail($sformatf("hold: %0d Announces of domain 0 asked for before the refresh", hold_asked));

    // B's next Announce refreshes the path; the next tick sends B's vector
    tx_ready_pct = 50;
    send_announce(HOLD_NEW, 0, b, path_b);
    repeat (20) @(negedge clk);
    if (!hold_refreshed) fail("hold: B's Announce was not taken");
    if (tx_hold[0]) fail("hold: domain 0 still holds after the refresh");
    fire(TMR_ANNOUNCE_TX, HOLD_MASTER, 0);
    repeat (200) @(negedge clk);
    hold_watch = 0;
    if (hold_sent.size() != 1) begin
      fail($sformatf("hold: %0d Announces of domain 0 sent, expected 1", hold_sent.size()));
    end else begin
      body = wc_tx_body_announce_t'(hold_sent[0].body);
      if (body.gm_identity != HOLD_GM_B || body.steps_removed != 16'd3)
        fail($sformatf("hold: Announce after the refresh has grandmaster %h stepsRemoved %0d",
                       body.gm_identity, body.steps_removed));
      if (hold_sent_len[0] != path_b.size() + 1)
        fail($sformatf("hold: Announce after the refresh sees a path of %0d entries, expected %0d",
                       hold_sent_len[0], path_b.size() + 1));
      if (hold_sent[0].ref_id != 16'(seq))
        fail($sformatf("hold: Announce after the refresh has sequenceId %0d, expected %0d",
                       hold_sent[0].ref_id, seq));
    end
    $display("hold %s: slave moved at %0d, hold rose at %0d, %0d cycle(s) later",
             external_mode ? "external" : "BMCA", hold_moved_at, hold_rose_at,
             hold_rose_at - hold_moved_at);
    check_all(external_mode ? "hold: external, after the refresh" : "hold: after the refresh");
    hold_follow = 0;
  endtask

  task automatic test_hold();
    fork
      hold_monitor();
    join_none
    hold_case(0);
    hold_case(1);
    default_regs();
    reset_dut();
  endtask

  task automatic run_test(input string name);
    case (name)
      "compare": test_compare();
      "roles": test_roles();
      "timeout": test_timeout();
      "discard": test_discard();
      "path": test_path();
      "neighbor": test_neighbor();
      "streams": test_streams();
      "tx": test_tx();
      "ext": test_ext();
      "config": test_config();
      "reset": test_reset();
      "random": test_random();
      "numbers": test_numbers();
      "quiet": test_quiet();
      "silent": test_silent();
      "retry": test_retry();
      "withdraw": test_withdraw();
      "path_change": test_path_change();
      "hold": test_hold();
      default: fail({"no test named ", name});
    endcase
  endtask
