Known issues and open items
===========================

Tests that fail stay in the suite and are listed in ``dv/known_issues.list``,
a line and a reason each, where they do not fail ``make test``. This page
gives the detail behind that list and the open items that are not test
failures. The README keeps one line for each.

Design faults found and not yet fixed
-------------------------------------

Both were found by top-level cases after the design was frozen for the
sign-off run, so they are listed and not fixed.

.. list-table::
   :header-rows: 1

   * - Case
     - Stimulus
     - Expected
     - Seen
   * - ``onestep_fallback_load`` (``onestep_suite``)
     - One-step Syncs of four domains reach A within 1 us, Pdelay on every
       port and maximum-size frames on every port. B receives A's two-step
       Sync of domain 1 on XGMII port 8, starting in lane 4 after 24 idle
       bytes.
     - Every relayed correction within 1 ns of the reference model, and a
       receive timestamp within half a count of its fixed latency (ports
       specification, Port latencies).
     - B's Follow_Ups of that one Sync carry a correction 1.13 ns below the
       model's range on six ports. The other domains of the round and every
       later relay are within the model, so the ingress timestamp of that
       frame looks about one count late. Run alone after the bring-up, the
       case passes. Not traced further.
   * - ``onestep_fallback_load_long``
     - B relays one-step and two-step Syncs of four domains to its port 7
       while the partner on that port sends Pdelay_Req.
     - One Pdelay_Resp and one Pdelay_Resp_Follow_Up for each Pdelay_Req
       (peer delay specification, Responder).
     - A second Pdelay_Resp with the same sequenceId and
       requestingPortIdentity leaves 0.7 us after the first follow-up, with no
       second follow-up. One of twelve rounds showed it.

One-step long forms run alone
-----------------------------

These three long forms fail when the case follows the bring-up directly (seed
1, design with one-step transmit). Their cases pass in ``onestep_suite``,
where other cases come first. None of them has been traced, so a testbench
cause (a settling time that the single run lacks) is not ruled out.

.. list-table::
   :header-rows: 1

   * - Case
     - Stimulus
     - Expected
     - Seen
   * - ``onestep_domains_long``
     - Right after the bring-up (489.9 us), Syncs of domains 0 to 3 reach A
       on ports 0 to 3 at once, six rounds.
     - A's port 8 is master in all four domains (the slave port of domain d
       is port d), and each Sync is relayed on A's nine master ports.
     - ``ROLE_D1`` to ``ROLE_D3`` of A read port 8 as disabled (``45559``
       where ``55559`` is expected), and no Sync of domains 1 to 3 leaves
       A's port 8 during the case.
   * - ``onestep_late_load_long``
     - Right after the bring-up, domain 0 and domain 1 Syncs meet at A with
       the second later by 0 to 240 ns, 16 rounds.
     - Every Sync relayed on A's master ports.
     - None of the 16 domain-1 Syncs leaves A's port 8 (the port to B).
       Every other relay matches the model.
   * - ``onestep_core_reset_long``
     - B's core is reset in mid-traffic, and B is recalibrated at 1015.6 us.
     - The next domain-0 Sync that B receives is relayed on its nine master
       ports.
     - The Sync received at 1016.9 us leaves none of them. Later Syncs are
       relayed.

Unknown values in the netlist chain test
----------------------------------------

``gate_chain`` fails on the netlist that keeps module ports, which is the one
``make pnr`` lays out. B's ``m_axis`` outputs of the GMII ports go unknown at
486.4 us. We traced it to a job slot of ``wc_sync_job`` that has never been
started. Its ``port``, ``domain`` and generation fields have no reset, which
breaks the rule that control state is reset. In the RTL the ``if`` conditions
built from them fall to their false branch, so nothing happens. In the netlist
they make ``job_stale`` and ``job_record_busy`` unknown, and the reset flop
``pd_state`` of port 9, domain 0 takes the unknown at 484.99 us and keeps it.
From there it reaches ``wc_msg`` when the relay burst starts. With every
netlist flop started at 0, or at random values (one seed), the same netlist
passes the test, so this is not a synthesis fault. The fix is to reset the
job's control fields (about 20 flip-flops a job) and run ``gate_chain`` again
without set start values. It was not made, because the RTL was frozen for the
sign-off run.

Runs not made
-------------

- Every one-step long form of ``make test-long`` has been run on the design
  with one-step transmit (see the verification page, Long forms). Twelve
  passed and the three above failed. ``onestep_fallback_load_long`` was not
  run again, because its failure is being traced.
- Of the rest of ``make test-long``, ``e2e_long`` on seed 1 and eight other
  two-step long forms passed on this design. Seeds 2 and 4 of ``e2e_long``, nine other
  two-step long forms and the single short runs were not run for lack of CPU
  time, and neither were the long forms of the network tests (``make
  test-net``).
- ``make test-time`` was started on this design and stopped before its
  measuring window ended, so ``net_time_error`` has no verdict on it (see the
  network verification page, Results).

Open items that are not test failures
-------------------------------------

- CI took 10,877 CPU seconds and 34 minutes in a clean clone with an empty
  HOME, against 10,000 CPU seconds and half an hour. ``make test-top`` took
  4,430 (``chain_suite`` 2,587 of them, its 30 minutes setting the end), the
  coverage builds and runs 4,214, the mutants 1,089 and the proofs 1,083.
- In that run the coverage step first stopped on ``formal_slot`` seed 2, which
  fails under Verilator only (assertion ``a_withdraw_clear`` of the slot
  harness) and passes in the simulator. It is listed, CI runs it in the
  simulator as well, and the report step run again on the same data gave the
  verdict met. The cause is not traced.

- The egress latency is added to the shared one-step correction unscaled by
  the rate ratio. The error is the latency times the rate offset (20 ps for
  100 ns at 200 ppm; the unit test saw 0.57 ns with 600 ns at about
  1,100 ppm).
- The one-step prepare's reference count leads by 64 counts. With the ALU
  busy, the unit test saw requests up to 20 counts late, whose ports then go
  two-step with a Follow_Up. At the top level (``onestep_fallback_load``, four
  domains within a microsecond, Pdelay and background frames on every port)
  no one-step Sync fell back, on an idle line or a busy one.
- The formal proof that a Sync whose slot was not loaded leaves with
  twoStepFlag set is bounded (depth 37, the first frame after reset). It is
  not proved that every load is released in the end, and the slot proofs
  cover GMII shims with one clock for core and transmit.
- Mutant m40 lies in the shim's simulation-only invariant checker. It was
  drawn before the draw script skipped such code, and it stays in the table.
- The unit test ``sync_origin_anchor`` does not catch a fault that takes the
  anchor one cycle before the drain step, because that cycle is not seen at
  the ports of ``wc_sync``.
- A span in which the time-bus trim shows at the pins (1 ns of drift takes
  2^41 cycles, about 81 minutes) is checked only by the unit test. A holdover
  of hours, or one re-anchor slot of 2^26 cycles, has not been simulated at
  the pins.
- ``axis_cut`` runs alone in ``make test-long``. As a case of ``chain_suite``,
  on an earlier model, it failed on a Pdelay follow-up lost at its cut, which
  looks like the testbench's 1 us exclusion margin and is not traced.
- With every module keeping its ports for the unit proofs, ``wc_msg`` has
  2,069 flip-flops against its allocation of 2,000 and ``wc_sync`` 1,204
  against 1,200 (``make synth``). The reasons are in the allocation table of
  the architecture page.
