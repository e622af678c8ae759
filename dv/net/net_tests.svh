// Tests of the network testbench, included in tb_wc_net

  // Model settings of one instance in one domain
  function automatic void set_external(int i, int d, logic [NP-1:0] masters, logic [NP-1:0] slaves);
    bmca_system s = model.systems[i];
    s.domain_enabled[d] = 1;
    s.external[d] = 1;
    for (int p = 0; p < NP; p++)
      s.desired_role[d][p] = masters[p] ? ROLE_MASTER : slaves[p] ? ROLE_SLAVE : ROLE_DISABLED;
  endfunction

  function automatic void set_bmca(int i, int d);
    model.systems[i].domain_enabled[d] = 1;
    model.systems[i].external[d] = 0;
  endfunction

  function automatic void set_grandmaster(int k, int d, int priority1);
    model.systems[NI+k].identity[d].priority1 = 8'(priority1);
    model.systems[NI+k].domain_enabled[d] = 1;
    node_announces[k][d] = 1;
  endfunction

  function automatic void set_node_signals(int k, int d, bit on);
    node_signals[k][d] = on;
    model.systems[NI+k].signals[d] = on;
  endfunction

  task automatic gm_syncs(int k, int d, int count, real gap_ns);
    repeat (count) begin
      node_sync_queue[k].push_back(d);
      #(gap_ns);
    end
  endtask

  // Every Sync that instance i took on port in_port in domain d left each listed port with
  // its Follow_Up
  task automatic check_relayed(int i, int in_port, int d, logic [NP-1:0] outs, int at_least);
    int upstream = received[i][in_port][d][T_SYNC];
    check(upstream >= at_least, $sformatf("instance %0d took only %0d Syncs of domain %0d on port %0d",
                                          i, upstream, d, in_port));
    for (int p = 0; p < NP; p++) begin
      if (!outs[p]) continue;
      check(sent[i][p][d][T_SYNC] == upstream && sent[i][p][d][T_FOLLOW_UP] == upstream,
            $sformatf("instance %0d domain %0d port %0d sent %0d Syncs and %0d Follow_Ups for %0d received on port %0d",
                      i, d, p, sent[i][p][d][T_SYNC], sent[i][p][d][T_FOLLOW_UP], upstream, in_port));
    end
  endtask

  // Every instance relays its slave port's Syncs to its master ports, and only those
  task automatic check_relayed_model(int d, int at_least);
    for (int i = 0; i < used_instances; i++) begin
      logic [NP-1:0] outs = 0;
      int slave = model.systems[i].slave_port[d];
      for (int p = 0; p < NP; p++) outs[p] = model.systems[i].role[d][p] == ROLE_MASTER;
      if (slave >= 0) check_relayed(i, slave, d, outs, at_least);
    end
  endtask

  // DR-1: four domains' Syncs and Follow_Ups onto one 1G master port, idle and then behind
  // maximum-size frames. Node k is the grandmaster of domain k on port k of A.
  task automatic test_dr1();
    int rounds = syncs > 0 ? syncs : 16;
    int value;
    for (int k = 0; k < 4; k++) begin
      cable_node(k, 0, k);
      set_external(0, k, 10'h010, 10'h001 << k);
      set_external(1, k, 10'h000, 10'h010);
    end
    cable_dut(0, 4, 1, 4);
    bring_up(2);
    wait_as_capable(0, 10'h01F);
    wait_as_capable(1, 10'h010);
    settle_model(500us);
    check_roles();
    for (int r = 0; r < rounds; r++) begin
      if (r == rounds / 2) set_background(0, 4, 1);
      for (int k = 0; k < 4; k++) node_sync_queue[k].push_back(k);
      #(120us);
    end
    #100us;
    for (int d = 0; d < 4; d++) begin
      check_relayed(0, d, d, 10'h010, rounds);
      check(received[1][4][d][T_SYNC] == rounds && received[1][4][d][T_FOLLOW_UP] == rounds,
            $sformatf("B took %0d Syncs and %0d Follow_Ups of domain %0d, %0d sent", received[1][4][d][T_SYNC],
                      received[1][4][d][T_FOLLOW_UP], d, rounds));
    end
    check(fup_missing == 0 && reordered == 0,
          $sformatf("%0d Syncs without a Follow_Up and %0d Follow_Ups out of order", fup_missing, reordered));
    check(inst[0].h.port[4].mac.phy.background_sent > 0, "no maximum-size frame went out on A port 4");
    for (int c = 0; c < 2; c++) begin
      read_counter(0, counter_index(4, 2, c), value);
      check(value == 0, $sformatf("A counted %0d discards of message slot %0d on port 4", value, c));
      read_counter(0, counter_index(4, 1, c), value);
      check(value == 4 * rounds, $sformatf("A counted %0d sent of message slot %0d on port 4, %0d on the wire",
                                           value, c, 4 * rounds));
    end
    finish(20);
  endtask

  // Two grandmasters on different ports of A; the better one wins. With lose = 1 it then
  // falls silent, the other takes over after the announce receipt timeout, and domain 1
  // (external, grandmaster node 1) keeps relaying throughout.
  task automatic test_two_gm(bit lose);
    int count = syncs > 0 ? syncs : 6;
    int change_count = syncs > 0 ? 3 * syncs : 12;
    two_gm_up(lose);
    two_gm_relay(count, lose);
    if (lose) gm_loss_checks(change_count);
    finish(30);
  endtask

  task automatic two_gm_up(bit lose);
    cable_node(0, 0, 0);
    cable_node(1, 0, 1);
    cable_dut(0, 4, 1, 4);
    cable_node(2, 1, 5);
    set_bmca(0, 0);
    set_bmca(1, 0);
    set_grandmaster(0, 0, 100);
    set_grandmaster(1, 0, 120);
    model.systems[NI+2].grandmaster_capable[0] = 0;
    if (lose) begin
      set_external(0, 1, 10'h010, 10'h002);
      set_external(1, 1, 10'h020, 10'h010);
    end
    bring_up(2);
    wait_as_capable(0, 10'h013);
    wait_as_capable(1, 10'h030);
    settle_model(1.5ms);
    check_roles();
  endtask

  task automatic two_gm_relay(int count, bit lose);
    fork
      gm_syncs(0, 0, count, 244us);
      if (lose) gm_syncs(1, 1, count, 244us);
    join
    #50us;
    check_relayed_model(0, count - 1);
  endtask

  task automatic gm_loss_checks(int change_count);
    int count_before;
    begin
      count_before = received[0][1][1][T_SYNC];
      for (int i = 0; i < 2; i++) reg_write(i, R_IRQ_STATUS, '1);
      node_stop[0] = 1;
      model.systems[NI+0].silent = 1;
      settled_at = 1.0e30;
      fork
        gm_syncs(1, 1, change_count, 244us);
        begin
          check(model.settle(), "the BMCA model did not settle after the grandmaster loss");
          model.print(0);
          #2ms;
          settled_at = $realtime;
          check_roles();
        end
      join
      check(received[0][1][1][T_SYNC] - count_before == change_count, "domain 1 Syncs lost during the change");
      check_relayed(0, 1, 1, 10'h010, change_count);
      check(fup_missing == 0, $sformatf("%0d Syncs without a Follow_Up", fup_missing));
      for (int i = 0; i < 2; i++) begin
        logic [31:0] irq;
        reg_read(i, R_IRQ_STATUS, irq);
        check(irq[11], $sformatf("instance %0d raised no grandmaster change (IRQ_STATUS %04h)", i, irq[13:0]));
      end

      // The new grandmaster's Syncs are relayed from the new slave port
      begin
        int taken_before[2];
        int sent_before[2][NP];
        for (int i = 0; i < 2; i++) begin
          taken_before[i] = received[i][model.systems[i].slave_port[0]][0][T_SYNC];
          for (int p = 0; p < NP; p++) sent_before[i][p] = sent[i][p][0][T_FOLLOW_UP];
        end
        gm_syncs(1, 0, 4, 244us);
        #50us;
        for (int i = 0; i < 2; i++) begin
          int taken = received[i][model.systems[i].slave_port[0]][0][T_SYNC] - taken_before[i];
          check(taken == 4, $sformatf("instance %0d took %0d Syncs of the new grandmaster on port %0d, 4 sent",
                                      i, taken, model.systems[i].slave_port[0]));
          for (int p = 0; p < NP; p++)
            if (model.systems[i].role[0][p] == ROLE_MASTER)
              check(sent[i][p][0][T_FOLLOW_UP] - sent_before[i][p] == taken,
                    $sformatf("instance %0d port %0d sent %0d Follow_Ups of the new grandmaster for %0d Syncs taken",
                              i, p, sent[i][p][0][T_FOLLOW_UP] - sent_before[i][p], taken));
        end
        check(fup_missing == 0, $sformatf("%0d Syncs without a Follow_Up", fup_missing));
      end
    end
  endtask

  // Ring of three instances under one grandmaster: one port passive, nothing circulates
  task automatic test_ring();
    int count = syncs > 0 ? syncs : 6;
    cable_node(0, 0, 0);
    cable_dut(0, 4, 1, 4);
    cable_dut(1, 5, 2, 5);
    cable_dut(2, 4, 0, 5);
    for (int i = 0; i < 3; i++) set_bmca(i, 0);
    set_grandmaster(0, 0, 100);
    bring_up(3);
    wait_as_capable(0, 10'h031);
    settle_model(1.5ms);
    check_roles();
    gm_syncs(0, 0, count, 244us);
    #50us;
    check_relayed_model(0, count);
    for (int i = 0; i < 3; i++)
      for (int p = 0; p < NP; p++)
        if (model.systems[i].role[0][p] == ROLE_PASSIVE)
          $display("[tb] passive: instance %0d port %0d", i, p);
    finish(30);
  endtask

  // DR-9: a 100-entry path trace relayed through A and B, and a loop at entry 100
  task automatic test_path_trace();
    path_up(99, 64'hAA00_00FF_FE00_0000);
    path_trace_checks(0, 0);
    finish(30);
  endtask

  task automatic path_trace_checks(int k, int a_port);
    int discards, later;
    int checked_before = announces_checked;
    #1ms;
    check(announces_checked - checked_before >= 4,
          $sformatf("only %0d Announces checked with 100 entries", announces_checked - checked_before));
    check(last_path_length[0][4] == 101 && last_path_length[1][5] == 102,
          $sformatf("path trace leaving A with %0d entries and B with %0d, 101 and 102 expected",
                    last_path_length[0][4], last_path_length[1][5]));

    // Entry 100 is A itself
    read_counter(0, counter_index(a_port, 2, 5), discards);
    model.systems[NI+k].path_prefix[0].push_back(instance_clock(0));
    settled_at = 1.0e30;
    check(model.settle(), "the BMCA model did not settle with the loop");
    model.print(0);
    #2ms;
    settled_at = $realtime;
    check_roles();
    read_counter(0, counter_index(a_port, 2, 5), later);
    check(later > discards, $sformatf("A counted no Announce discard on port %0d for the loop (%0d, then %0d)",
                                      a_port, discards, later));
    #500us;
  endtask

  // DR-9 at the capacity of a bank: 127 entries reach A, which sends 128, and B has no room
  // to add itself; then 128 reach A; then a loop at entry 150 of 160, past the capacity
  task automatic test_path_capacity();
    cycle_limit = 8_000_000;
    path_up(126, 64'hBB00_00FF_FE00_0000);
    path_capacity_checks(0, 0);
    finish(30);
  endtask

  task automatic path_capacity_checks(int k, int a_port);
    int discards, later;
    #750us;
    check(last_path_length[0][4] == 128 && last_path_length[1][5] == -1,
          $sformatf("path trace leaving A with %0d entries and B with %0d, 128 and none expected",
                    last_path_length[0][4], last_path_length[1][5]));

    set_node_path(k, 127, 64'hCC00_00FF_FE00_0000);
    check_path_step("128 entries at A", 1);
    check(last_path_length[0][4] == -1 && last_path_length[1][5] == 1,
          $sformatf("path trace leaving A with %0d entries and B with %0d, none and 1 expected",
                    last_path_length[0][4], last_path_length[1][5]));

    read_counter(0, counter_index(a_port, 2, 5), discards);
    set_node_path(k, 159, 64'hDD00_00FF_FE00_0000);
    model.systems[NI+k].path_prefix[0][149] = instance_clock(0);
    check_path_step("a loop at entry 150 of 160", 0);
    read_counter(0, counter_index(a_port, 2, 5), later);
    check(later > discards, $sformatf("A counted no Announce discard on port %0d for the loop at entry 150 (%0d, then %0d)",
                                      a_port, discards, later));
    check(model.systems[0].slave_port[0] == -1, "the model still has a slave port on A with the loop");
  endtask

  // Grandmaster node 0 on A with a path of count entries before its own, B behind A and an
  // end station on B, settled and roles checked
  task automatic path_up(int count, bit [63:0] base);
    cable_node(0, 0, 0);
    cable_dut(0, 4, 1, 4);
    cable_node(1, 1, 5);
    set_bmca(0, 0);
    set_bmca(1, 0);
    set_grandmaster(0, 0, 100);
    model.systems[NI+1].grandmaster_capable[0] = 0;
    set_node_path(0, count, base);
    bring_up(2);
    wait_as_capable(0, 10'h011);
    settle_model(1.5ms);
    check_roles();
  endtask

  // Node k's path trace: count entries from base, then the node itself
  function automatic void set_node_path(int k, int count, bit [63:0] base);
    model.systems[NI+k].path_prefix[0] = {};
    for (int e = 0; e < count; e++) model.systems[NI+k].path_prefix[0].push_back(base | 64'(e));
  endfunction

  // Settle the model on a new path, then every Announce for 750 us against it. With
  // need_announces set, A (port 4) and B (port 5) must both have sent Announces then.
  task automatic check_path_step(string what, bit need_announces);
    int earlier[2];
    settled_at = 1.0e30;
    check(model.settle(), $sformatf("the BMCA model did not settle with %s", what));
    model.print(0);
    #1.5ms;
    settled_at = $realtime;
    check_roles();
    earlier = '{announces_checked_on[0][4], announces_checked_on[1][5]};
    #750us;
    if (need_announces)
      check(announces_checked_on[0][4] - earlier[0] >= 2 && announces_checked_on[1][5] - earlier[1] >= 2,
            $sformatf("with %s, %0d Announces of A on port 4 and %0d of B on port 5 checked", what,
                      announces_checked_on[0][4] - earlier[0], announces_checked_on[1][5] - earlier[1]));
  endtask

  // A neighbor that runs gPTP in domain 0 only, and a neighbor that sends nothing
  task automatic test_neighbor();
    int signaling_discards[2];
    cable_node(0, 0, 0);
    cable_node(1, 0, 1);
    cable_dut(0, 4, 1, 4);
    for (int d = 0; d < 2; d++) begin
      set_bmca(0, d);
      set_bmca(1, d);
      set_grandmaster(0, d, 100);
    end
    for (int d = 1; d < ND; d++) set_node_signals(0, d, 0);
    node_responder[1] = 0;
    node_initiator[1] = 0;
    for (int d = 0; d < ND; d++) set_node_signals(1, d, 0);
    model.systems[NI+1].silent = 1;
    model.systems[0].port_up[1] = 0;
    bring_up(2);
    wait_as_capable(0, 10'h011);

    // Signaling discards from here on: node 0's Signaling before port 0 was asCapable is
    // already counted as not capable
    for (int n = 0; n < 2; n++) read_counter(0, counter_index(n == 0 ? 0 : 4, 2, 6), signaling_discards[n]);
    settle_model(2ms);
    check_roles(4'h3);

    // Nine of A's own 2^-12 s Signaling intervals after port 0 became asCapable, its
    // gPTP-capable receipt timeout in domain 1 has fired, and only once. B sends the TLV in
    // domain 1, so port 4 counts none.
    #1ms;
    for (int n = 0; n < 2; n++) begin
      int value;
      read_counter(0, counter_index(n == 0 ? 0 : 4, 2, 6), value);
      check(value - signaling_discards[n] == (n == 0),
            $sformatf("A counted %0d Signaling discards on port %0d after asCapable, %0d expected",
                      value - signaling_discards[n], n == 0 ? 0 : 4, n == 0));
    end
    check_roles(4'h3);
    finish(20);
  endtask

  // Four domains at once, each with its own grandmaster on its own port of A, and two
  // cables between A and B so that B has a passive port in every domain
  task automatic test_four_domains();
    int rounds = syncs > 0 ? syncs : 12;
    int value;
    for (int k = 0; k < 4; k++) begin
      cable_node(k, 0, k);
      set_bmca(0, k);
      set_bmca(1, k);
      set_grandmaster(k, k, 100 + k);
      for (int d = 0; d < 4; d++) if (d != k) model.systems[NI+k].grandmaster_capable[d] = 0;
    end
    cable_dut(0, 4, 1, 4);
    cable_dut(0, 8, 1, 8);
    bring_up(2);
    wait_as_capable(0, 10'h11F);
    settle_model(2ms);
    check_roles();

    // DR-1 under the BMCA: the second half of the rounds meets maximum-size frames on A's
    // 1G master port
    for (int r = 0; r < rounds; r++) begin
      if (r == rounds / 2) set_background(0, 4, 1);
      for (int k = 0; k < 4; k++) node_sync_queue[k].push_back(k);
      #(244us);
    end
    #100us;
    for (int d = 0; d < 4; d++) begin
      check_relayed(0, d, d, 10'h110, rounds);
      for (int q = 4; q <= 8; q += 4)
        check(received[1][q][d][T_SYNC] == rounds && received[1][q][d][T_FOLLOW_UP] == rounds,
              $sformatf("B took %0d Syncs and %0d Follow_Ups of domain %0d on port %0d, %0d sent",
                        received[1][q][d][T_SYNC], received[1][q][d][T_FOLLOW_UP], d, q, rounds));
    end
    check(fup_missing == 0 && reordered == 0,
          $sformatf("%0d Syncs without a Follow_Up and %0d Follow_Ups out of order", fup_missing, reordered));
    check(inst[0].h.port[4].mac.phy.background_sent > 0, "no maximum-size frame went out on A port 4");
    for (int c = 0; c < 2; c++) begin
      int on_wire = 0;
      for (int d = 0; d < ND; d++) on_wire += sent[0][4][d][c == 0 ? T_SYNC : T_FOLLOW_UP];
      read_counter(0, counter_index(4, 2, c), value);
      check(value == 0, $sformatf("A counted %0d discards of message slot %0d on port 4", value, c));
      read_counter(0, counter_index(4, 1, c), value);
      check(value == on_wire, $sformatf("A counted %0d sent of message slot %0d on port 4, %0d on the wire",
                                        value, c, on_wire));
    end
    finish(30);
  endtask

  // Domain 0 under the BMCA and domain 1 under external configuration, side by side
  task automatic test_mixed();
    int count = syncs > 0 ? syncs : 5;
    cable_node(0, 0, 0);
    cable_node(1, 0, 1);
    cable_dut(0, 4, 1, 4);
    set_bmca(0, 0);
    set_bmca(1, 0);
    set_grandmaster(0, 0, 100);
    model.systems[NI+1].grandmaster_capable[0] = 0;
    set_external(0, 1, 10'h010, 10'h002);
    set_external(1, 1, 10'h000, 10'h010);
    bring_up(2);
    wait_as_capable(0, 10'h013);
    settle_model(1.5ms);
    check_roles();
    fork
      gm_syncs(0, 0, count, 244us);
      gm_syncs(1, 1, count, 244us);
    join
    check_relayed(0, 0, 0, 10'h010, count);
    check_relayed(0, 1, 1, 10'h010, count);
    finish(20);
  endtask


  // Time tests ------------------------------------------------------------------------------

  real ppm_of[NI];
  bit use_ppm_of = 0;

  task automatic node_jump(int k, longint delta_ns);
    node_origin_offset[k] += delta_ns;
  endtask

  // Grandmaster node 0, then a chain of instances on domain 0 under external configuration,
  // 1G except one 10G hop, every port loaded with maximum-size frames
  task automatic chain_up(int count, bit background, bit tail_node = 0);
    int up_port[NI] = '{0, 0, 8, 0};
    int down_port[NI] = '{1, 8, 1, 1};
    cable_node(0, 0, 0);
    for (int i = 0; i + 1 < count; i++) cable_dut(i, down_port[i], i + 1, up_port[i+1]);
    // Nodes are GMII, so an end station behind the last instance sits on its port 1
    if (tail_node) begin
      down_port[count-1] = 1;
      cable_node(1, count - 1, 1);
    end
    for (int i = 0; i < count; i++)
      set_external(i, 0, i + 1 < count || tail_node ? 10'h001 << down_port[i] : 10'h000,
                   10'h001 << up_port[i]);
    used_instances = count;
    for (int i = 0; i < count; i++) begin
      automatic int index = i;
      automatic real ppm = (i % 2 == 0 ? 50.0 : -50.0) - (i % 2 == 0 ? 1.0 : -1.0) * ($urandom % 500) / 100.0;
      if (use_ppm_of) ppm = ppm_of[i];
      fork
        begin
          start_instance(index, ppm);
          $display("[tb] instance %0d at %0.2f ppm", index, ppm);
        end
      join_none
    end
    wait fork;
    for (int i = 0; i < count; i++) begin
      servo_setup(i, 4'h1);
      pulses_setup(i, 0, 100_000.0, 10_000.0, 50_000.0, 5_000.0);
      enable_instance(i);
      if (background) for (int p = 0; p < NP; p++) if (cabled[i][p]) set_background(i, p, 1);
    end
    if (background) set_node_background(0, 1);
    settle_model(0);
    gm_sync_loop(0, 0);
  endtask

  // Every instance locked, then the error of the time bus and of every edge at the pins
  // against the grandmaster's ideal time
  task automatic test_time_error(int count, real measure_ns, bit background);
    second_at_us = count > 2 ? 14_000 : 3_000;
    void'($value$plusargs("second_at_us=%d", second_at_us));
    node_epoch = (3001 * NS_PER_SEC - longint'(second_at_us) * 1000) * SCALE;
    cycle_limit = longint'((measure_ns + 20.0e6) * 0.45);
    chain_up(count, background);
    for (int i = 0; i < count; i++) wait_locked(i, 4'h1, 10.0e6);
    #500us;
    time_error_window(count, measure_ns);
    time_error_checks(count, measure_ns);
    finish(10);
  endtask

  task automatic time_error_window(int count, real measure_ns);
    measure_from = $realtime;
    for (int i = 0; i < count; i++) bus_sampling[i] = 1;
    while ($realtime < measure_from + measure_ns) begin
      for (int i = 0; i < count; i++) check_trim(i);
      #25us;
    end
    // The window runs on past the grandmaster's second, so that every instance shows its PPS edge
    if ($realtime < second_at_us * 1000.0 + 300_000.0) #(second_at_us * 1000.0 + 300_000.0 - $realtime);
  endtask

  task automatic time_error_checks(int count, real measure_ns);
    real worst_prev = 0.0;
    report_time("time error");
    for (int i = 0; i < count; i++) begin
      real worst = worst_of(i, 0);
      check(stat_n[i][0][SRC_BUS] >= 100 && stat_n[i][0][SRC_PPS] == 1,
            $sformatf("instance %0d: %0d time-bus samples and %0d PPS edges measured", i, stat_n[i][0][SRC_BUS],
                      stat_n[i][0][SRC_PPS]));
      check(stat_n[i][0][SRC_TRIG0] >= int'(measure_ns / 100_000.0) - 1,
            $sformatf("instance %0d: %0d trigger-0 edges in %0.0f us", i, stat_n[i][0][SRC_TRIG0], measure_ns / 1000.0));
      check(worst - worst_prev <= 10.0,
            $sformatf("instance %0d: worst time error %0.2f ns, %0.2f ns more than the hop before", i, worst,
                      worst - worst_prev));
      worst_prev = worst;
    end
    check(worst_of(count - 1, 0) <= 40.0,
          $sformatf("last instance: worst time error %0.2f ns, limit 40 ns", worst_of(count - 1, 0)));
    check(bus_backward == 0, $sformatf("the time bus went backward %0d times", bus_backward));
    check(model_edges_checked >= 10 * count && model_bus_checked >= 100,
          $sformatf("only %0d edges and %0d bus samples checked against the domain-clock model",
                    model_edges_checked, model_bus_checked));
    for (int i = 0; i < count; i++)
      check(wc_model_time_pkg::updates_checked[i] >= 4 && trim_reads[i] >= 10,
            $sformatf("instance %0d: %0d updates of the running copy and %0d trim reads checked", i,
                      wc_model_time_pkg::updates_checked[i], trim_reads[i]));
  endtask

  task automatic read_status(int i, output logic [31:0] value);
    reg_read(i, S_STATUS, value);
  endtask

  // Holdover on grandmaster loss: the domains keep their rate, the pins stay on time, and
  // the first sample after the return takes them out without a step
  task automatic test_holdover();
    node_epoch = (3001 * NS_PER_SEC - 9_000_000) * SCALE;
    chain_up(2, 0);
    holdover_body(window_us > 0 ? window_us * 1000.0 : 2.0e6);
    finish(10);
  endtask

  task automatic holdover_body(real hold_ns);
    logic [31:0] status, irq, steps_before, steps_after;
    int bus_checked_before = model_bus_checked;
    int bus_errors_before = model_bus_errors;
    for (int i = 0; i < 2; i++) wait_locked(i, 4'h1, 8.0e6);
    for (int i = 0; i < 2; i++) reg_write(i, R_IRQ_STATUS, '1);
    reg_read(1, S_STEP_COUNT, steps_before);
    gm_running[0][0] = 0;
    #1ms;
    for (int i = 0; i < 2; i++) begin
      read_status(i, status);
      reg_read(i, R_IRQ_STATUS, irq);
      check(status[4] && !status[0], $sformatf("instance %0d servo STATUS %03h after the grandmaster stopped", i, status[9:0]));
      check(irq[12] && irq[9], $sformatf("instance %0d IRQ_STATUS %04h, holdover and lock change expected", i, irq[13:0]));
      check(!(i == 0 ? inst[0].h.time_valid : inst[1].h.time_valid), $sformatf("instance %0d time_valid high in holdover", i));
    end
    measure_from = $realtime;
    for (int i = 0; i < 2; i++) begin
      bus_sampling[i] = 1;
      bus_check_always[i] = 1;
    end
    while ($realtime < measure_from + hold_ns) begin
      for (int i = 0; i < 2; i++) check_trim(i);
      #50us;
    end
    report_time("holdover");
    check(model_bus_checked - bus_checked_before >= 100 && model_bus_errors == bus_errors_before,
          $sformatf("time bus against the formula: %0d samples, %0d off", model_bus_checked - bus_checked_before,
                    model_bus_errors - bus_errors_before));
    for (int i = 0; i < 2; i++)
      check(stat_n[i][0][SRC_TRIG0] >= int'(hold_ns / 100_000.0) - 5 && worst_of(i, 0) <= 40.0,
            $sformatf("instance %0d in holdover: %0d edges, worst error %0.2f ns", i, stat_n[i][0][SRC_TRIG0], worst_of(i, 0)));
    measure_from = 1.0e30;
    gm_sync_loop(0, 0);
    for (int i = 0; i < 2; i++) wait_locked(i, 4'h1, 4.0e6);
    reg_read(1, S_STEP_COUNT, steps_after);
    check(steps_after == steps_before, $sformatf("instance 1 stepped %0d times on the return", steps_after - steps_before));
    for (int i = 0; i < 2; i++) bus_check_always[i] = 0;
  endtask

  // A grandmaster jump above the step threshold: one step per instance, no edge repeated or
  // lost, lock again
  task automatic test_step();
    node_epoch = (3001 * NS_PER_SEC - 9_000_000) * SCALE;
    chain_up(2, 0);
    step_body(window_us > 0 ? window_us * 1000.0 : 1.5e6);
    finish(10);
  endtask

  task automatic step_body(real window_ns);
    logic [31:0] steps[2], later, irq;
    int step_events[2];
    int count;
    for (int i = 0; i < 2; i++) wait_locked(i, 4'h1, 8.0e6);
    measure_from = $realtime;
    for (int i = 0; i < 2; i++) begin
      reg_read(i, S_STEP_COUNT, steps[i]);
      read_counter(i, COUNTER_STEP, step_events[i]);
      reg_write(i, R_IRQ_STATUS, '1);
    end
    node_jump(0, 4_000);
    #1ms;
    node_jump(0, -4_000);
    #1ms;
    for (int i = 0; i < 2; i++) begin
      reg_read(i, S_STEP_COUNT, later);
      reg_read(i, R_IRQ_STATUS, irq);
      check(later[15:0] - steps[i][15:0] == 2, $sformatf("instance %0d took %0d steps for two jumps", i, later[15:0] - steps[i][15:0]));
      check(irq[7], $sformatf("instance %0d raised no IRQ_STEP", i));
      read_counter(i, COUNTER_STEP, count);
      check(count - step_events[i] == 2, $sformatf("instance %0d counted %0d step events for two steps", i,
                                                   count - step_events[i]));
    end
    clear_stats();
    for (int i = 0; i < 2; i++) wait_locked(i, 4'h1, 4.0e6);
    measure_from = $realtime + 200us;
    repeat (int'(window_ns / 50_000.0)) begin
      for (int i = 0; i < 2; i++) check_trim(i);
      #50us;
    end
    report_time("after the steps");
    check(worst_of(1, 0) <= 40.0, $sformatf("worst error %0.2f ns after relock", worst_of(1, 0)));
  endtask

  // The rate limit: B may not follow its +/-50 ppm offset, so its rate sits at the limit and
  // it steps whenever the offset passes the threshold
  task automatic test_rate_limit();
    use_ppm_of = 1;
    ppm_of = '{0.0, 60.0, 0.0, 0.0};
    node_epoch = (3001 * NS_PER_SEC - 9_000_000) * SCALE;
    chain_up(2, 0);
    wait_locked(0, 4'h1, 8.0e6);
    rate_limit_body(window_us > 0 ? window_us / 122 : 40);
    finish(10);
  endtask

  task automatic rate_limit_body(int reads);
    logic [31:0] rate, steps, steps_before;
    int at_limit = 0;
    rate_limit = 21990232;  // 10 ppm
    step_threshold_ns = 100;
    servo_setup(1, 4'h1);
    reg_write(1, VCLK + 16'h4, 0);
    // The new limit applies from the next update, one Sync interval away at most
    #300us;
    reg_read(1, S_STEP_COUNT, steps_before);
    repeat (reads) begin
      #122us;
      reg_read(1, VCLK + 16'h28, rate);
      check($signed(rate) <= rate_limit && $signed(rate) >= -rate_limit,
            $sformatf("instance 1 rate %0d beyond the limit %0d", $signed(rate), rate_limit), 1);
      if ($signed(rate) == rate_limit || $signed(rate) == -rate_limit) at_limit++;
    end
    reg_read(1, S_STEP_COUNT, steps);
    check(at_limit >= reads / 2, $sformatf("the rate sat at the limit in only %0d of %0d reads", at_limit, reads), 1);
    // 50 ppm of drift carries the offset from the lock threshold across the step threshold
    // within 3 ms, and STEP_COUNT also holds the steps of the first lock, so only the reads count
    check(16'(steps[15:0] - steps_before[15:0]) >= 1,
          $sformatf("instance 1 took %0d steps in %0.1f ms with its rate held at the limit",
                    16'(steps[15:0] - steps_before[15:0]), reads * 0.122), 1);
  endtask

  // PPS and both triggers of all four domains, each locked to its own grandmaster on A,
  // across servo updates, a step forward and back by less than a period and a large step
  task automatic domain_time_set(int i, int d, real delta_ns);
    longint value = node_epoch / SCALE + longint'($realtime + 600.0 + delta_ns);
    reg_write(i, SERVO + 16'h40, 32'((value / NS_PER_SEC) >> 32));
    reg_write(i, SERVO + 16'h44, 32'(value / NS_PER_SEC));
    reg_write(i, SERVO + 16'h48, 32'(value % NS_PER_SEC));
    reg_write(i, S_COMMAND, 32'(d));
  endtask

  task automatic test_pulses();
    real second_ns = second_at_us > 0 ? second_at_us * 1000.0 : 5.0e6;
    real window_ns = window_us > 0 ? window_us * 1000.0 : 2.0e6;
    node_epoch = (3001 * NS_PER_SEC - longint'(second_ns)) * SCALE;
    cycle_limit = 9_000_000;
    for (int k = 0; k < 4; k++) begin
      cable_node(k, 0, k);
      set_external(0, k, 10'h000, 10'h001 << k);
      node_signals[k][k] = 1;
    end
    used_instances = 1;
    start_instance(0, 37.0);
    servo_setup(0, 4'hF);
    for (int d = 0; d < 4; d++) pulses_setup(0, d, 100_000.0, 10_000.0, 50_000.0 + 1000.0 * d, 2_000.0);
    enable_instance(0);
    settle_model(0);
    for (int k = 0; k < 4; k++) gm_sync_loop(k, k, 244140.625 + 1000.0 * k);
    wait_locked(0, 4'hF, 8.0e6);
    measure_from = $realtime + 100us;
    bus_sampling[0] = 1;
    repeat (int'(window_ns / 50_000.0)) begin
      check_trim(0);
      #50us;
    end
    pulses_first_checks(second_ns, window_ns);
    pulses_second(window_ns, 0);
    finish(20);
  endtask

  // The grandmasters reach their second at second_ns of simulated time
  task automatic pulses_first_checks(real second_ns, real window_ns);
    check(measure_from < second_ns, "the domains locked after the PPS second, so no PPS edge was measured");
    if ($realtime < second_ns + 300_000.0) #(second_ns + 300_000.0 - $realtime);
    report_time("four domains");
    for (int d = 0; d < 4; d++)
      check(worst_of(0, d) <= 40.0 && stat_n[0][d][SRC_TRIG1] >= int'(window_ns / 50_000.0) - 10,
            $sformatf("domain %0d: %0d trigger-1 edges, worst error %0.2f ns", d, stat_n[0][d][SRC_TRIG1], worst_of(0, d)));
    check(stat_n[0][0][SRC_PPS] + stat_n[0][1][SRC_PPS] + stat_n[0][2][SRC_PPS] + stat_n[0][3][SRC_PPS] == 4,
          "one PPS edge per domain at the second");
  endtask

  // Instance 0 only: the time bus through the domains, then software steps of domains 2 and 3
  task automatic pulses_second(real window_ns, int bus_errors_before);

    // The time bus follows each domain in turn once it is selected
    for (int d = 1; d < 4; d++) begin
      logic [31:0] value;
      int checked = model_bus_checked;
      reg_write(0, R_TIME_BUS_DOMAIN, d);
      bus_domain[0] = d;
      #300us;
      reg_read(0, T_TIME_STATUS, value);
      check(value[0] && value[2:1] == d, $sformatf("TIME_STATUS %0h with domain %0d selected", value[2:0], d));
      check(model_bus_checked - checked >= 100, $sformatf("only %0d bus samples of domain %0d", model_bus_checked - checked, d));
    end
    check(model_bus_errors == bus_errors_before,
          $sformatf("%0d time-bus samples off the formula", model_bus_errors - bus_errors_before));
    reg_write(0, R_TIME_BUS_DOMAIN, 0);
    bus_domain[0] = 0;

    // Software steps of domain 2 by less than a period, forward then back through the servo
    domain_time_set(0, 2, 3_000.0);
    #1ms;
    // A step of domain 3 larger than both periods realigns its schedule
    allow_skip[0][3] = 1;
    domain_time_set(0, 3, 250_000.0);
    #1.5ms;
    wait_locked(0, 4'hF, 4.0e6);
    allow_skip[0][3] = 0;
    last_k[0][3] = '{-1, -1, -1};
    clear_stats();
    measure_from = $realtime + 100us;
    #(window_ns / 2.0);
    report_time("after the steps");
    for (int d = 0; d < 4; d++)
      check(worst_of(0, d) <= 40.0, $sformatf("domain %0d worst error %0.2f ns after the steps", d, worst_of(0, d)));
  endtask

  // Event capture on all four pins against the time bus, simultaneous events, overflow and
  // the empty read
  typedef struct {
    int pin;
    longint sec;
    longint ns;
  } event_t;
  event_t expected_events[$];

  task automatic fire(int pins);
    @(negedge inst[0].h.core_clk);
    for (int p = 0; p < 4; p++) if (pins[p]) set_event(0, p, 1);
    @(posedge inst[0].h.core_clk);
    #0.01;
    for (int p = 0; p < 4; p++)
      if (pins[p]) begin
        longint sec, ns;
        check(wc_model_time_pkg::ready(0, 0), "no domain-clock model for the event");
        wc_model_time_pkg::event_time(0, 0, sec, ns);
        expected_events.push_back('{p, sec, ns});
      end
    #50;
    for (int p = 0; p < 4; p++) set_event(0, p, 0);
  endtask

  task automatic drain_events(int expect_count);
    logic [31:0] sec, ns;
    int n = 0;
    while (expected_events.size() != 0) begin
      event_t e = expected_events.pop_front();
      reg_read(0, T_EVT_SEC, sec);
      reg_read(0, T_EVT_NS, ns);
      n++;
      check(int'(ns[31:30]) == e.pin && sec == 32'(e.sec) && (longint'(ns[29:0]) - e.ns) inside {[-1 : 1]},
            $sformatf("event %0d: pin %0d %0d s %0d ns, expected pin %0d %0d s %0d ns", n, ns[31:30], sec, ns[29:0],
                      e.pin, 32'(e.sec), e.ns));
    end
    check(n == expect_count, $sformatf("%0d events read, %0d expected", n, expect_count));
  endtask

  task automatic test_events();
    node_epoch = (3001 * NS_PER_SEC - 9_000_000) * SCALE;
    chain_up(1, 0);
    wait_locked(0, 4'h1, 8.0e6);
    events_body();
    finish(20);
  endtask

  task automatic events_body();
    logic [31:0] value, dropped, irq;
    int count_before, count_after;
    reg_write(0, T_EVT_CTRL, 4'hF);
    reg_write(0, R_IRQ_STATUS, '1);
    for (int k = 0; k < 12; k++) begin
      fire(1 << (k % 4));
      #(3000 + $urandom % 5000);
    end
    fire(4'hF);
    #5us;
    reg_read(0, T_EVT_STATUS, value);
    check(value[7:0] == 16 && !value[9], $sformatf("EVT_STATUS %03h with 16 events", value[9:0]));
    reg_read(0, R_IRQ_STATUS, irq);
    check(irq[13], "no IRQ_EVENT for the first entry");
    drain_events(16);
    reg_read(0, T_EVT_NS, value);
    check(value == 32'hFFFF_FFFF, $sformatf("EVT_NS %08h when empty", value));
    reg_read(0, T_EVT_SEC, value);
    check(value == 0, $sformatf("EVT_SEC %08h when empty", value));

    // 68 events into 64 entries
    read_counter(0, COUNTER_EVENT_OVERFLOW, count_before);
    for (int k = 0; k < 68; k++) begin
      fire(1 << (k % 4));
      #3000;
    end
    #5us;
    reg_read(0, T_EVT_STATUS, value);
    reg_read(0, T_EVT_DROPPED, dropped);
    reg_read(0, R_IRQ_STATUS, irq);
    read_counter(0, COUNTER_EVENT_OVERFLOW, count_after);
    check(value[7:0] == 64 && value[8], $sformatf("EVT_STATUS %03h after 68 events", value[9:0]));
    check(dropped[15:0] == 4 && count_after - count_before == 4 && irq[8],
          $sformatf("EVT_DROPPED %0d, counter +%0d, IRQ_EVENT_OVERFLOW %0d for 4 lost events", dropped[15:0],
                    count_after - count_before, irq[8]));
    expected_events = expected_events[0:63];
    drain_events(64);
    reg_write(0, T_EVT_DROPPED, 0);
    reg_read(0, T_EVT_DROPPED, dropped);
    check(dropped[15:0] == 0, "EVT_DROPPED not cleared by a write");
  endtask

  // A locks to the grandmaster node, then becomes grandmaster of domain 0 on its last rate
  // (its slave port is disabled by external configuration) and originates the domain's
  // Syncs. B stays locked through the relay, and its trigger edges follow A's.
  real origin_rise[NI][longint];

  task automatic test_origin(bit one_step);
    node_epoch = (3001 * NS_PER_SEC - 9_000_000) * SCALE;
    chain_up(2, 0, 1);
    origin_body(one_step, window_us > 0 ? window_us : 2000);
    finish(10);
  endtask

  task automatic origin_body(bit one_step, int origin_us);
    logic [31:0] steps_before, steps_after, rate;
    int bus_checked_before = model_bus_checked;
    int bus_errors_before = model_bus_errors;
    int matched = 0;
    int syncs_before, relayed_before, one_step_before;
    int valid_low = 0;
    real worst = 0.0;
    longint edge_index;
    if (one_step) begin
      reg_write(0, R_ONE_STEP_ENABLE, 32'h002);
      reg_write(1, R_ONE_STEP_ENABLE, 32'h002);
    end
    for (int i = 0; i < 2; i++) wait_locked(i, 4'h1, 8.0e6);
    relayed_before = sent[1][1][0][T_SYNC];
    one_step_before = one_step_syncs[0][1] + one_step_syncs[1][1];
    reg_read(1, S_STEP_COUNT, steps_before);
    syncs_before = sent[0][1][0][T_SYNC];
    reg_write(0, r_port_domain(0, 0, 0), ROLE_DISABLED);
    set_external(0, 0, 10'h002, 10'h000);
    check(model.settle(), "the BMCA model did not settle with A as grandmaster");
    gm_running[0][0] = 0;
    #1ms;
    reg_write(0, VCLK + 16'h4, 0);
    reg_read(0, VCLK + 16'h28, rate);
    $display("[tb] A is grandmaster of domain 0 on rate %0d (2^-41)", $signed(rate));
    check(sent[0][1][0][T_SYNC] - syncs_before >= 3 && fup_missing == 0,
          $sformatf("A originated %0d Syncs in 1 ms as grandmaster", sent[0][1][0][T_SYNC] - syncs_before));
    check(sent[1][1][0][T_SYNC] - relayed_before >= 3,
          $sformatf("B relayed %0d Syncs of A's in 1 ms", sent[1][1][0][T_SYNC] - relayed_before));
    if (one_step)
      check(one_step_syncs[0][1] + one_step_syncs[1][1] - one_step_before >= 4,
            $sformatf("%0d one-step Syncs from A and B in 1 ms", one_step_syncs[0][1] + one_step_syncs[1][1] - one_step_before));
    measure_from = $realtime;
    origin_rise[0].delete();
    origin_rise[1].delete();
    bus_sampling[0] = 1;
    repeat (origin_us) begin
      #1us;
      if (!inst[0].h.time_valid) valid_low++;
    end
    if (origin_rise[1].first(edge_index))
      do
        if (origin_rise[0].exists(edge_index)) begin
          real diff = origin_rise[1][edge_index] - origin_rise[0][edge_index];
          if (diff < 0) diff = -diff;
          if (diff > worst) worst = diff;
          matched++;
        end
      while (origin_rise[1].next(edge_index));
    $display("[time] B against A: %0d trigger edges, worst %0.2f ns", matched, worst);
    check(matched >= origin_us / 100 - 5 && worst <= 10.0, $sformatf("B's edges: %0d matched, worst %0.2f ns from A's", matched, worst));
    check(valid_low == 0, $sformatf("A's time_valid was low in %0d of %0d samples as grandmaster", valid_low, origin_us));
    reg_read(1, S_STEP_COUNT, steps_after);
    check(steps_after == steps_before, "B stepped when A became grandmaster");
    check(model_bus_checked - bus_checked_before >= 100 && model_bus_errors == bus_errors_before,
          $sformatf("time bus of A against the formula: %0d samples, %0d off", model_bus_checked - bus_checked_before,
                    model_bus_errors - bus_errors_before));
  endtask

  always @(posedge inst[0].h.trigger_out[0][0])
    if ($realtime >= measure_from) origin_rise[0][longint'($floor(gm_rel_ns($realtime) / 100_000.0 + 0.5))] = $realtime;
  always @(posedge inst[1].h.trigger_out[0][0])
    if ($realtime >= measure_from) origin_rise[1][longint'($floor(gm_rel_ns($realtime) / 100_000.0 + 0.5))] = $realtime;

  // Suites ------------------------------------------------------------------------------

  // Servo suite. One bring-up: grandmaster node 0 on A's port 0 and the A-B chain on domain 0,
  // B's port 1 cabled back to A's port 5 (disabled in domain 0) so that B has a master port
  // with a peer, and nodes 1 to 3 as the grandmasters of domains 1 to 3 on A's ports 2 to 4.
  // The loop is cabled only for net_origin and the three domains only for net_pulses, since
  // every cabled port carries background traffic until the first window ends.
  // The cases then run in an order in which each disturbance ends before the next case:
  // lock2 and the first window of pulses share one window with the grandmaster's second in
  // it, events, then the rest of pulses on A beside the rate limit on B, step, holdover,
  // and origin last because A stays grandmaster.
  int suite_gm_port[ND] = '{0, 2, 3, 4};

  task automatic servo_up(bit domains, bit loop);
    real ppm_a = 50.0 - ($urandom % 500) / 100.0;
    cable_node(0, 0, 0);
    cable_dut(0, 1, 1, 0);
    if (loop) cable_dut(1, 1, 0, 5);
    if (domains) for (int k = 1; k < ND; k++) cable_node(k, 0, suite_gm_port[k]);
    set_external(0, 0, 10'h002, 10'h001);
    set_external(1, 0, loop ? 10'h002 : 10'h000, 10'h001);
    if (domains) for (int d = 1; d < ND; d++) set_external(0, d, 10'h000, 10'h001 << suite_gm_port[d]);
    used_instances = 2;
    // B runs 60 ppm off for the rate limit, as in net_rate_limit
    fork
      start_instance(0, ppm_a);
      start_instance(1, -60.0);
    join
    $display("[tb] instance 0 at %0.2f ppm, instance 1 at -60.00 ppm", ppm_a);
    servo_setup(0, domains ? 4'hF : 4'h1);
    servo_setup(1, 4'h1);
    pulses_setup(0, 0, 100_000.0, 10_000.0, 50_000.0, 5_000.0);
    if (domains)
      for (int d = 1; d < ND; d++) pulses_setup(0, d, 100_000.0, 10_000.0, 50_000.0 + 1000.0 * d, 2_000.0);
    pulses_setup(1, 0, 100_000.0, 10_000.0, 50_000.0, 5_000.0);
    for (int i = 0; i < 2; i++) begin
      enable_instance(i);
      for (int p = 0; p < NP; p++) if (cabled[i][p]) set_background(i, p, 1);
    end
    set_node_background(0, 1);
    settle_model(0);
    gm_sync_loop(0, 0);
    if (domains) for (int k = 1; k < ND; k++) gm_sync_loop(k, k, 244140.625 + 1000.0 * k);
  endtask

  task automatic suite_servo();
    int lock2, pulses, events, rate, step, hold, origin;
    real window_ns = window_us > 0 ? window_us * 1000.0 : 1.0e6;
    real first_window_ns;
    // Without net_pulses the first window and the grandmaster's second are net_lock2_short's
    bit four = wanted("net_pulses");
    first_window_ns = four ? window_ns : window_ns / 2.0;
    second_at_us = four ? 3200 : 2400;
    void'($value$plusargs("second_at_us=%d", second_at_us));
    node_epoch = (3001 * NS_PER_SEC - longint'(second_at_us) * 1000) * SCALE;
    cycle_limit = 14_000_000;

    // Lock under background traffic, then one window for lock2 and the first half of pulses
    lock2 = case_open("net_lock2");
    pulses = case_open("net_pulses");
    servo_up(pulses >= 0, wanted("net_origin"));
    cpu_mark("bring-up started");
    case_index = lock2;
    for (int i = 0; i < 2; i++) wait_locked(i, 4'h1, 10.0e6);
    case_index = pulses;
    if (pulses >= 0) wait_locked(0, 4'hF, 8.0e6);
    cpu_mark("locked");
    case_index = lock2;
    #500us;
    time_error_window(2, first_window_ns);
    if (lock2 >= 0) time_error_checks(2, first_window_ns);
    case_close(lock2, 10);
    case_index = pulses;
    if (pulses >= 0) pulses_first_checks(second_at_us * 1000.0, window_ns);
    for (int i = 0; i < 2; i++) for (int p = 0; p < NP; p++) set_background(i, p, 0);
    set_node_background(0, 0);

    events = case_open("net_events");
    if (events >= 0) begin
      case_index = events;
      events_body();
      case_close(events, 20);
    end

    // The rate limit reconfigures B alone, so it runs beside the rest of pulses on A. B's
    // edges and bus are not held to the pulses' schedule meanwhile, as in net_rate_limit.
    rate = case_open("net_rate_limit");
    if (pulses >= 0 || rate >= 0) begin
      instance_case[1] = rate;
      case_index = pulses;
      bus_sampling[1] = 0;
      allow_skip[1][0] = 1;
      fork
        if (pulses >= 0) pulses_second(window_ns, model_bus_errors);
        if (rate >= 0) rate_limit_body(30);
      join
      case_close(pulses, 20);
      case_close(rate, 10);
      instance_case[1] = -1;
      allow_skip[1][0] = 0;
      last_k[1][0] = '{-1, -1, -1};
      bus_sampling[1] = 1;
      // Only the limits go back: a full set-up would clear B's integral, which the servo
      // model keeps across a new configuration
      if (rate >= 0) begin
        rate_limit = 439804651;
        step_threshold_ns = 1000;
        reg_write(1, SERVO + 16'(4 * 'h0C), 32'(step_threshold_ns));
        reg_write(1, SERVO + 16'(4 * 'h0D), 32'(rate_limit));
        servo_log($sformatf("config 1 %0d %0d %0d %0d %0d %0d", kp, ki, step_threshold_ns, rate_limit,
                            lock_threshold_ns, LCLK_INC_RESET));
      end
    end

    step = case_open("net_step");
    if (step >= 0) begin
      case_index = step;
      step_body(window_ns / 2.0);
      case_close(step, 10);
    end

    hold = case_open("net_holdover");
    if (hold >= 0) begin
      case_index = hold;
      holdover_body(window_ns);
      case_close(hold, 10);
    end

    origin = case_open("net_origin");
    if (origin >= 0) begin
      case_index = origin;
      origin_body(0, int'(window_ns / 1000.0));
      case_close(origin, 10);
    end
    suite_finish();
  endtask

  // BMCA suite on the topology of net_gm_loss: grandmaster nodes 0 and 1 on A's ports 0
  // and 1, A and B on port 4, an end station on B's port 5, domain 0 under the BMCA and
  // domain 1 under external configuration. The loss of node 0 comes after the relay checks
  // of two_gm and mixed, and the path-trace cases follow with node 1 as grandmaster, so
  // they need the loss even when net_gm_loss is not picked.
  task automatic suite_bmca();
    int two_gm, mixed, gm_loss, path_trace, path_capacity;
    int count = syncs > 0 ? syncs : 3;
    bit paths = wanted("net_path_trace") || wanted("net_path_capacity");
    cycle_limit = 12_000_000;
    if (settle_us == 0) settle_us = 1000;

    two_gm = case_open("net_two_gm");
    case_index = two_gm;
    two_gm_up(1);
    cpu_mark("roles settled");
    two_gm_relay(count, 1);
    case_close(two_gm, 30);

    mixed = case_open("net_mixed");
    if (mixed >= 0) begin
      case_index = mixed;
      check_relayed(0, 0, 0, 10'h010, count);
      check_relayed(0, 1, 1, 10'h010, count);
      case_close(mixed, 4);
    end

    gm_loss = case_open("net_gm_loss");
    if (gm_loss >= 0 || paths) begin
      case_index = gm_loss;
      gm_loss_checks(3 * count);
      case_close(gm_loss, 30);
    end

    path_trace = case_open("net_path_trace");
    if (path_trace >= 0) begin
      case_index = path_trace;
      set_node_path(1, 99, 64'hAA00_00FF_FE00_0000);
      path_change("100 entries", settle_us * 1000.0);
      path_trace_checks(1, 1);
      case_close(path_trace, 30);
    end

    path_capacity = case_open("net_path_capacity");
    if (path_capacity >= 0) begin
      case_index = path_capacity;
      set_node_path(1, 126, 64'hBB00_00FF_FE00_0000);
      path_change("127 entries", settle_us * 1000.0);
      path_capacity_checks(1, 1);
      case_close(path_capacity, 30);
    end
    suite_finish();
  endtask

  // A new path at the grandmaster: the model settles on it, and the roles are checked once
  // the network has had wait_ns to follow
  task automatic path_change(string what, real wait_ns);
    settled_at = 1.0e30;
    check(model.settle(), $sformatf("the BMCA model did not settle with %s", what));
    model.print(0);
    #(wait_ns);
    settled_at = $realtime;
    check_roles();
  endtask

  task automatic run_test();
    case (test)
      "dr1": test_dr1();
      "two_gm": test_two_gm(0);
      "gm_loss": test_two_gm(1);
      "ring": test_ring();
      "path_trace": test_path_trace();
      "path_capacity": test_path_capacity();
      "neighbor": test_neighbor();
      "four_domains": test_four_domains();
      "mixed": test_mixed();
      "lock2": test_time_error(2, window_us > 0 ? window_us * 1000.0 : 1.5e6, 1);
      "time_error": test_time_error(4, window_us > 0 ? window_us * 1000.0 : 8.0e6, 1);
      "holdover": test_holdover();
      "step": test_step();
      "rate_limit": test_rate_limit();
      "pulses": test_pulses();
      "events": test_events();
      "origin": test_origin(0);
      "origin_onestep": test_origin(1);
      "servo": suite_servo();
      "bmca": suite_bmca();
      default: $fatal(1, "unknown test %s", test);
    endcase
  endtask
