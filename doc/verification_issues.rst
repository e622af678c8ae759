Known issues and open items
===========================

Tests that fail stay in the suite and are listed in ``dv/known_issues.list``,
a line and a reason each, where they do not fail ``make test``. This page
gives the detail behind that list and the open items that are not test
failures. The README keeps one line for each.

Runs not made
-------------

- Every one-step long form of ``make test-long`` has been run on the design
  with one-step transmit (see the verification page, Long forms), and every
  one passed. Three of them (``onestep_domains_long``,
  ``onestep_late_load_long`` and ``onestep_core_reset_long``) first failed
  run alone on testbench faults that the suite's earlier cases hid, and
  passed after those were fixed (302, 391 and 459 CPU seconds).
- The long forms of the network tests (``make test-net``), the single runs
  of ``make test-long``, seeds 2 and 4 of ``e2e_long`` and nine two-step long
  forms (``rollover``, ``link_down``, ``master_down``, ``reset_core``,
  ``reset_gmii_tx``, ``reset_xgmii_tx``, ``axis_cut``, ``cpl_early`` and
  ``domain0_off``) were not run on the design with one-step transmit, because
  they did not fit the CPU time we had. Nine other two-step long forms and
  every network short form but ``net_servo_all`` passed on it (verification
  page, Long forms, and the network page).
- ``make test-time`` was stopped after 4,433 CPU seconds on a loaded machine,
  before the end of its window, so the four-hop time error has no verdict on
  this design.
- The chain and network lists were not run after the top-level harness
  took the system testbench's AXI4-Lite master. Register accesses in those
  tests now wait up to two cycles at random on every channel, where the old
  master delayed only the write address and data. A core reset now cuts
  short an access in flight instead of holding it over the reset.
  ``tb_wc_chain`` and ``tb_wc_net`` were only elaborated.

Open items that are not test failures
-------------------------------------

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
- The receive dispatch may withdraw an offer and make it again later. Two
  effects of that are specified and not tested. A one-step Sync is queued
  for relay at its first look, before it is taken, so if its port goes down
  while the offer is away, the dispatch drops the frame and the two-step
  ports have sent a Sync whose Follow_Up never comes (the downstream
  receipt timeout ends it). A write of the domain number between the two
  looks can move the frame to another domain. In ``wc_bmca``, another slave
  port's Announce can replace the kept path-trace stream while a slave
  Announce is away, and the path refresh then falls to "unchanged" for one
  Announce interval.
- A Pdelay_Req whose offer keeps being withdrawn while the peer delay RAM or
  its transmit register is busy is answered late, and no bound on that delay
  is shown. A job dropped on a withdrawal leaves the words it wrote before
  the take, which no step reads before a later message rewrites them (by
  reading of the unit, no test aims at it).
- A lookup of the peer delay unit can return the new neighborRateRatio with
  the meanLinkDelay of the exchange before (peer delay specification,
  Lookups), so a relay can carry a delay one exchange old. In
  ``onestep_fallback_load`` the two exchanges differed by 1.1 ns. The model
  accepts that pair. Publishing the two values as one word would remove it.
- The receive unit tests written before ``rx_gmii_stamps`` and
  ``rx_xgmii_stamps`` accept a stamp one count off. Only those two hold every
  stamp to the exact count.
- ``mutants.py`` checks that a row builds with a separate elaboration of each
  testbench, without the run's own options (random initial state,
  plusargs), so a build error that only those options raise would still
  count as a kill. Mutant m07 is caught only by the RAM macro build of
  ``tb_ram``, since in a flop build the mutated wrapper behaves alike for
  every size a macro holds.
- ``tb_sync`` and ``tb_msg`` read a few signals inside the RTL to time their
  withdrawal and load cases, and ``tb_msg`` has eight declarations used
  before they are declared, which slang rejects. CI runs slang on the RTL
  only.
- A one-step Sync whose sequenceId equals that of the last Sync the domain
  held is taken as a second look at a withdrawn offer and discarded, even
  after a receipt timeout (sync relay specification, One-step receive). So
  when an upstream bridge restarts its sequenceIds at 0 right after sending
  Sync 0, its first Sync after the restart is lost. ``onestep_core_reset``
  checks that discard (``RSN_FUP_LATE``). The ``RSN_FUP_DUPLICATE`` arm,
  inside the receipt timeout, is not tested at the top level, and the
  reference model does not know the rule.
- The coverage flow takes a Verilator run as passed when it exits with 0
  and prints ``TEST PASSED``, even if it ended at time 0. The testbenches of
  ``dv/unit/common`` did so under a random start state, without any data,
  until they were fixed (coverage page, Results). In the logs of an earlier
  whole coverage flow, no run of another testbench ended at time 0.
- The coverage figures of the coverage page and the README were measured
  with ``wc_afifo`` still in the product file list, at 0 of 17 lines and 0
  of 8 branches. ``make coverage`` has not been run since it was removed.
