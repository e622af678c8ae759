Known issues and open items
===========================

Tests that fail stay in the suite and are listed in ``dv/known_issues.list``,
a line and a reason each, where they do not fail ``make test``. This page
gives the detail behind that list and the open items that are not test
failures. The README keeps one line for each.

Runs not made
-------------

- The long forms of the one-step chain tests (``make test-long``) have not
  been run since one-step transmit was built, apart from
  ``onestep_enable_writes_long``, ``onestep_fallback_load_long``,
  ``onestep_domains_long``, ``onestep_late_load_long`` and
  ``onestep_core_reset_long`` (all passed on seed 1, the last three with 302,
  391 and 459 CPU seconds). Each needs a bring-up of its own, and together
  they did not fit the CPU time we had. Their short forms are cases of
  ``onestep_suite``.
- The long forms of the network tests (``make test-net``) and the single
  runs of ``make test-long`` were not rerun on the design with one-step
  transmit, for the same reason.

Open items that are not test failures
-------------------------------------

- CI took 10,877 CPU seconds and 34 minutes in a clean clone with an empty
  HOME, against 10,000 CPU seconds and half an hour. ``make test-top`` took
  4,430 (``chain_suite`` 2,587 of them, its 30 minutes setting the end), the
  coverage builds and runs 4,214, the mutants 1,089 and the proofs 1,083.
  Three changes since then (the committed kill record of the mutants,
  bitwuzla for the pairing proofs and the later ``tio`` seeds in the
  simulator) give an estimate of about 9,800 CPU seconds
  (``doc/verification_coverage.rst``). ``.ci/run`` has not been run end to
  end since, the estimate leaves little margin under 10,000, and
  ``chain_suite`` still sets the end of CI at about half an hour.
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
