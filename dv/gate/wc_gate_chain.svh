// Chain test for a synthesized netlist in place of instance B, included in tb_wc_chain

  // B's one-step ports: half of its 1G master ports and its 10G master port 9
  localparam bit [NP-1:0] GATE_ONE_STEP_B = 10'h2AA;
  localparam bit [NP-1:0] GATE_MASTERS_B = 10'h2FF;
  localparam real GATE_SYNC_GAP_NS = 30000.0;

  // LocalClock is loaded 20 us before a boundary of the 2^-12 s timer slots, so the first
  // Pdelay_Req of each port follows the port enable by about 20 us instead of up to a whole
  // interval, and asCapable comes at the second exchange, one interval later
  task automatic gate_bring_up(real ppm_a, real ppm_b);
    longint load_a = (1000 * NS_PER_SEC + 500_000_000 - 20_000) * SCALE;
    longint load_b = (2000 * NS_PER_SEC + 500_000_000 - 20_000) * SCALE;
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
      a.configure(load_a, -12, -12);
      b.configure(load_b, -12, -12);
    join
    a.set_roles(0, 10'h3FE, 10'h001);
    b.set_roles(0, GATE_MASTERS_B, 10'h100);
    a.set_one_step(10'h3FE);
    b.set_one_step(GATE_ONE_STEP_B);
    fork
      a.enable(10'h3FF, 4'h1, 4'h1);
      b.enable(10'h3FF, 4'h1, 4'h1);
    join
    $display("[tb] ports enabled at %0.1f us, A %0.2f ppm, B %0.2f ppm", $realtime / 1000.0, ppm_a,
             ppm_b);
  endtask

  // Peer delay of B: asCapable on every port, and the exchanges behind it
  task automatic gate_wait_capable(real limit_ns);
    logic [31:0] value_a, value_b;
    real start = $realtime;
    do begin
      #10us;
      a.read_reg(16'h0084, value_a);
      b.read_reg(16'h0084, value_b);
    end while ((value_a[9:0] != 10'h3FF || value_b[9:0] != 10'h3FF) && $realtime - start < limit_ns);
    $display("[tb] asCapable of A %03h and B %03h at %0.1f us", value_a[9:0], value_b[9:0],
             $realtime / 1000.0);
    check(value_b[9:0] == 10'h3FF, $sformatf("AS_CAPABLE of B is %03h", value_b[9:0]));
    check(value_a[9:0] == 10'h3FF, $sformatf("AS_CAPABLE of A is %03h", value_a[9:0]));
    for (int p = 0; p < NP; p++)
      check(sb.exchanges_done[1][p] >= 2,
            $sformatf("B port %0d completed %0d peer delay exchanges as initiator", p,
                      sb.exchanges_done[1][p]));
  endtask

  // Syncs, Follow_Ups and one-step Syncs that B sent from each port
  task automatic gate_tally(output int syncs[NP], output int follow_ups[NP],
                            output int one_step[NP]);
    for (int p = 0; p < NP; p++) begin
      syncs[p] = sb.emitted[1][p][T_SYNC];
      follow_ups[p] = sb.emitted[1][p][T_FOLLOW_UP];
      one_step[p] = sb.one_step_sent[1][p];
    end
  endtask

  // Every master port of B sent each Sync of a phase in the form its settings call for
  task automatic gate_expect(string phase, int count, bit upstream_one_step, int syncs_at[NP],
                             int follow_ups_at[NP], int one_step_at[NP]);
    int syncs[NP], follow_ups[NP], one_step[NP];
    gate_tally(syncs, follow_ups, one_step);
    for (int p = 0; p < NP; p++) begin
      bit one_step_port = upstream_one_step && GATE_ONE_STEP_B[p];
      if (!GATE_MASTERS_B[p]) continue;
      $display("[tb] %s: B port %0d (%s) sent %0d Syncs, %0d Follow_Ups, %0d one-step", phase, p,
               p >= 8 ? "10G" : "1G", syncs[p] - syncs_at[p], follow_ups[p] - follow_ups_at[p],
               one_step[p] - one_step_at[p]);
      check(syncs[p] - syncs_at[p] >= count, $sformatf("%s: B port %0d sent %0d Syncs for %0d", phase,
                                                      p, syncs[p] - syncs_at[p], count));
      if (one_step_port)
        check(one_step[p] - one_step_at[p] >= count && follow_ups[p] == follow_ups_at[p],
              $sformatf("%s: B port %0d sent %0d one-step Syncs and %0d Follow_Ups for %0d Syncs",
                        phase, p, one_step[p] - one_step_at[p], follow_ups[p] - follow_ups_at[p],
                        count));
      else
        check(follow_ups[p] - follow_ups_at[p] >= count,
              $sformatf("%s: B port %0d sent %0d Follow_Ups for %0d two-step Syncs", phase, p,
                        follow_ups[p] - follow_ups_at[p], count));
    end
  endtask

  // Two-step Syncs from the grandmaster are relayed two-step by every port of B. One-step Syncs
  // leave B's one-step ports one-step and its other ports with a Follow_Up.
  task automatic test_gate_chain();
    int count = 4;
    int syncs[NP], follow_ups[NP], one_step[NP];
    int unchecked;
    void'($value$plusargs("gate_syncs=%d", count));
    cycle_limit = 450 * (1200 + 2 * count * 30);
    sb.check_hop_budget = 1;
    // A progress line now and then, since a netlist run takes an hour
    fork
      forever begin
        #50us;
        $display("[tb] at %0.0f us", $realtime / 1000.0);
        $fflush();
      end
    join_none
    gate_bring_up(30.0, -45.0);
    gate_wait_capable(600us);
    wait_calibrated(600us);
    sb.relay_check_from = $realtime;
    unchecked = sb.relay_unchecked + sb.one_step_unchecked;

    `GM.one_step = 0;
    gate_tally(syncs, follow_ups, one_step);
    run_syncs(count, GATE_SYNC_GAP_NS);
    gate_expect("two-step upstream", count, 0, syncs, follow_ups, one_step);

    `GM.one_step = 1;
    gate_tally(syncs, follow_ups, one_step);
    run_syncs(count, GATE_SYNC_GAP_NS);
    gate_expect("one-step upstream", count, 1, syncs, follow_ups, one_step);

    check(sb.relay_unchecked + sb.one_step_unchecked == unchecked,
          $sformatf("%0d relayed corrections left unchecked by the model",
                    sb.relay_unchecked + sb.one_step_unchecked - unchecked));
    check(b.xcheck.check.core_cycles > 0 && b.xcheck.check.phy_cycles > 0,
          "no cycle of B checked for unknown outputs");
    check(b.xcheck.check.total_unknown() == 0,
          $sformatf("%0d sampled cycles with an unknown output of B",
                    b.xcheck.check.total_unknown()));
    finish(2 * count * 18);
  endtask
