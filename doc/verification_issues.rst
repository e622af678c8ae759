Known issues and open items
===========================

Tests that fail stay in the suite and are listed in ``dv/known_issues.list``,
a line and a reason each, where they do not fail ``make test``. This page
gives the detail behind that list and the open items that are not test
failures. The README keeps one line for each.

Tests that fail
---------------

No test fails. ``pdelay_resp_starve`` and ``pdelay_dispatch_wire`` failed
until ``wc_pdelay`` held its offers. A matching Pdelay_Resp is taken in the
seventh cycle of its offer at the earliest, and the receive dispatch could
withdraw it in the fifth whenever a frame for another consumer waited, so a
steady stream of such frames kept it, and the Pdelay messages behind it, from
being taken. Now ``wc_pdelay`` raises ``rx_hold`` from the cycle after it
starts a job on a Pdelay_Resp or Pdelay_Resp_Follow_Up to the cycle after the
job ends, and the dispatch does not withdraw a held offer while the port is up
(peer delay specification, Answer delay). With it, ``pdelay_resp_starve``
answered every request within its bound of 38,210 cycles, and
``pdelay_dispatch_wire`` took the response on its first offer, 33 cycles after
its frame, with Syncs at the line rate on the other nine ports. The whole peer
delay list (30 runs) took 26 CPU seconds, and the receive dispatch list with
the new ``dispatch_hold`` (21 runs) took 12.

Runs not made
-------------

On the final design (with the Follow_Up room of DR-36 on the design review
page), which ``make pnr`` laid out and signed off, ``make test-time``
(``net_time_error``, the fourth instance within 8.83 ns at its trigger pins),
``make test-net-short`` (19 of 19 runs and cases) and ``make test-suites``
(both chain suites and their 38 cases) passed, on a machine that ran the
layout and other simulations at the same time. ``make test-long``,
``make test-net`` and ``make test-stress`` were not run on it, for lack of
time beside the layout and CI. The last full passes of the first two were on
earlier designs: ``make test-long`` 57 of 57 on the design before the fixes
found at the ports, and ``make test-net`` 17 of 17 on the design before the
offer hold of the peer delay unit.

Open items that are not test failures
-------------------------------------

- CI runs short forms of the two chain suites, one run of the Sync pairing
  proofs and seed 1 of the randomized system tests. Their full forms run in
  ``make test-suites``, ``make formal-long`` and ``make test-stress``, outside
  CI (coverage page, CI time).
- A Sync that follows a paired one waits with ``rx_ready`` low until the
  paired Sync's terms are written and none of its egress records is stamped,
  and any Sync waits while a Sync report of its domain waits on ``rpt_valid``
  for a job slot (sync relay specification, Consecutive Syncs). Neither wait
  has been measured.
- The sequencer's wait for a free relay bank is reached by no test. It needs
  sixteen different banks named at once (sync relay specification, Relay
  banks).
- ``wc_sync`` drops a port's records in the cycle asCapable falls, and the
  role register follows a cycle later, so a Sync picked in that cycle gets no
  Follow_Up, like a frame picked just before a role change.
- A port job whose relay stops being current while its record write is
  raised drops the write request. The write still completes, because the
  context arbiter keeps a raised request of the port.
- The Sync pairing proof (``fv_sync``) ties ``gm_self`` low, holds the
  register image at zero and ties ``tx_retry`` and ``tx_replace_valid`` low,
  so origination, one-step, the Follow_Up hand-back and the end of an
  old-relay entry at a replacement in ``wc_msg`` are outside it. With two
  ports and two domains it never names more than a few relay banks. It has no property that every
  two-step Sync gets its Follow_Up, none that a port whose record was cleared
  gets none, and none that a request stays unchanged until ``tx_ready``. A
  property of the last kind was tried and was undecided by induction, so it
  was left out, and the simulation assertion in ``wc_sync_jobs`` checks it.
  The guard proof (``msg_guard``) takes the guard word as free input, so the
  move of the current entry to the previous one is not proved.
- A stamped record of a relay that a Follow_Up timeout abandoned stays
  counted in ``fup_owed`` until the domain's next relay starts. By reading
  it holds no Sync, since a later Sync of that port and domain belongs to a
  later relay, whose start clears the record. Not tested.
- A port job whose Sync report is taken in the cycle its domain is cleared
  is not marked stale. It runs on as a job of an old relay, counted in
  ``fup_owed``, and may still request its Follow_Up. Found by reading while a
  testbench check was examined, not tested.
- A one-step Sync request leaves the pending two-step Syncs outside its mask,
  which are then built with its ``ref_id``. Such a Sync is no longer matched
  by ``wc_sync``'s check of the replaced Syncs against the domain's last
  request. By reading this needs a relay with one-step ports only while a
  two-step Sync of the previous relay still waits on a port that is neither
  one-step nor ineligible, which the two-step request of the previous relay
  rules out. Found by reading, not tested.
- ``wc_msg_pending``'s Follow_Up queue and its TLV words are checked by
  simulation (``msg_fup_queue``, ``msg_fup_tlv``) and assertions only, not
  by a proof. So is the Follow_Up room, by its unit and system tests and the
  assertions ``a_no_fup_hand_back`` and ``a_fup_latest_last``. No test makes
  the older Follow_Up leave between the TLV write and the body write of a
  take.
- The system tests of Follow_Ups held in a MAC take many times their
  simulator CPU under Verilator and run in the simulator only, so their
  lines do not count for coverage.
- ``sys_fup_stall`` reached its case (B's Follow_Up owed behind port 8's
  taken slots while C pairs) in all six rounds on seeds 1, 2 and 3. The
  Follow_Up room sends A's Follow_Up ahead of B, so at most one Follow_Up of
  domain 0 waits for port 8 during the stall and the second Follow_Up place
  is not reached there. ``msg_fup_queue`` covers that place. Rounds that miss
  the case are not counted as passes.
- ``sys_relay_stress`` judges a round by what was received when the slave
  port's receive FIFO overflows (receive specification, Drain). On a draft of
  the test, before the Follow_Up hand-back, one round overflowed behind two
  1518-byte frames on 1 Gb/s master ports, and its last Sync got no Follow_Up
  on any port. It was not traced, and it has not been seen on the listed seeds
  or four more.
- The specification gives no bound from a slave-port change to the wire for
  an Announce of the old grandmaster that was picked before it.
  ``sys_path_stress`` bounds the output stream at 0.96 us from the change and
  saw old-vector Announces start on the wire up to 8.8 us after it, behind
  the frames in the testbench's MAC.
- ``sys_onestep_roles`` checks one-step corrections against a model with
  400 ns of slack and GMII port pairs against each other within 31 ns. The
  1 ns check of the one-step correction is made by ``onestep_suite``.
- An Announce that ``wc_msg`` picked before a slave-port change is built with
  the old grandmaster's vector and path and leaves after the change, because a
  picked frame is never withdrawn. After a slave-port change a domain sends no
  Announce until every Announce of the domain already in a slot has left, so
  one stalled MAC delays the domain's Announces.
- A trigger or PPS setting written between a recompute's commit decision and
  its arm step can still let one edge of the old schedule out, if that edge
  falls due before the recompute that the write queued. The time I/O
  specification allows it. ``tio_setting_sweep`` leaves no room for it.
- A one-step Sync picked while its port is master gets no Follow_Up if
  ``wc_sync`` drops the port's record before its report (a receipt timeout, a
  slave-port or grandmaster change, ``gm_self`` falling, the domain disabled or
  the port no longer an eligible master) and the shim then falls back (the
  slot landed after the stamp, is still catching up, the stamp is before the
  reference count, or a shim reset dropped the slot). Keeping such a port's
  relay in its old-relay entry at a clearing would give it its Follow_Up.
  Found by reading.
- The pending count of one-step fallbacks (15 per port) covers the nine that a
  10 Gb/s port can pass during a counter clear. Fallbacks at the line rate on
  every port for a long time, with every other counter source busy, could
  still fill it. The assertion ``a_fallback_no_loss`` would fire.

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
- ``wc_sync`` and ``wc_msg`` are over their flip-flop allocations of 1,200
  and 2,000. ``wc_sync`` keeps an old-relay entry per port and domain in
  flops (a valid bit, a four-bit bank and a 16-bit upstream sequenceId, 840
  flip-flops in the product build), the Follow_Up information TLV fields in
  its loaded context (144) and the transmit turn, and ``wc_msg`` the leave
  mark, the second Follow_Up place and the Follow_Up room of each port and
  domain. Neither has been restructured to its allocation. The whole design
  stays under the limit of 25,000 (counts of ``make synth`` in the README's
  measured results).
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
- A Pdelay_Req whose offer keeps being withdrawn waits for its take only
  while the peer delay unit is busy with a bounded amount of work. In the
  environment of ``pdelay_req_bound`` the bound is 38,058 cycles, and the
  longest wait measured was 2,708 cycles on its seeds and 3,199 on six more
  (peer delay specification, Answer delay). The bound takes 64 cycles for
  ``wc_msg`` to accept a request and 8 for an ALU grant, and neither unit
  specifies a limit for those waits. A job dropped on a withdrawal leaves the
  words it wrote before the take. In every test of ``tb_pdelay`` the
  testbench checks that no read which uses them finds a word last written by
  such a job. That check looks inside the unit. It caught a planted fault of
  two lines on a copy of the unit, and we found no one-line fault that it
  catches (peer delay specification, Verification).
- The offer hold leaves three weaker points. A Pdelay_Resp job that starts
  after the fourth cycle of its offer, because the sequencer is busy with
  computations or reports, can still lose the offer, so the response is not
  guaranteed to be taken under a steady stream, only very likely. A held offer
  stops the dispatch for up to 512 cycles (an assertion in ``wc_pdelay``,
  which takes an ALU grant within 64 cycles), and the Sync relay latency at
  the top level has not been measured with it. ``wc_sync`` takes a Follow_Up
  when its context write is granted, and ``wc_msg`` may give the context port
  to the frame builder first. If that grant came after the fourth offer cycle
  on every offer while frames for the other consumers kept coming, the
  Follow_Up would not be taken. We have not seen it and have not bounded it.
- A lookup of the peer delay unit can return the new neighborRateRatio with
  the meanLinkDelay of the exchange before (peer delay specification,
  Lookups), so a relay can carry a delay one exchange old. In
  ``onestep_fallback_load`` the two exchanges differed by 1.1 ns. The model
  accepts that pair. Publishing the two values as one word would remove it.
- The receive unit tests written before ``rx_gmii_stamps`` and
  ``rx_xgmii_stamps`` accept a stamp one count off. Only those two hold every
  stamp to the exact count.
- Mutant m07 is caught only by the RAM macro build of ``tb_ram``
  (``ram_macro_models``), since in a flop build the mutated wrapper behaves
  alike for every size a macro holds.
- The simulator takes a random start module (``randinit``) that names no
  module of the build without a warning, and the run then has no random
  start at all. Every ``randinit`` name in the test lists was checked
  against its file list once, by hand, and all exist. Nothing checks a new
  one.
- ``tb_sync`` and ``tb_msg`` still read signals inside the RTL where a case
  needs a state that no port shows. These are the sequencer state and
  one-step hold of ``wc_sync``, which label each withdrawal in
  ``sync_withdraw`` and ``sync_onestep_rx``, the job slot states in
  ``sync_stale_write``, the loader state in ``sync_reload_clear``, and the
  scheduler's candidates in ``msg_bmca_load``. The prepare start, the
  one-step request waiting behind another request and the reset during an
  ingress conversion are timed from the ports of ``wc_sync``. Each was
  checked once against the internal signals it replaces, in seeds 1 to 3 of
  its test. The prepare and terms cycles of ``sync_onestep_tx`` matched
  exactly, the prepare start shows on the one-step ALU channel one cycle
  after it, and the internal condition of the other two held wherever the
  port condition was met. Run alone on each of the 15 test-killed rows of
  ``wc_sync`` (``mutants.py run`` with a one-test list), the three changed
  tests kill the rows they killed before, and ``sync_onestep_hold`` now also
  kills m607.
- ``make lint`` runs slang on the product build and on every testbench of
  the unit, system, chain and network lists, with ``--timescale 1ns/1ns``.
  The option gives the RTL, which sets no time unit, the simulator's default
  of 1ns/1ns. Without it, slang rejects every testbench that sets a time
  unit. slang warns of four integer literals past 32 bits in ``tb_tio``,
  which are now sized, and of one expression in ``tb_sync`` that reads and
  modifies ``stop_port``, which is left as it is.
- A one-step Sync whose sequenceId equals that of the last Sync the domain
  held is taken as a second look at a withdrawn offer and discarded, even
  after a receipt timeout (sync relay specification, One-step receive). So
  when an upstream bridge restarts its sequenceIds at 0 right after sending
  Sync 0, its first Sync after the restart is lost. The reference model
  follows the rule and predicts the discard with its reason.
  ``onestep_core_reset`` checks the ``RSN_FUP_LATE`` arm at the top level and
  ``onestep_duplicate`` the ``RSN_FUP_DUPLICATE`` arm, both against the model.
- The model takes the held Sync as cleared only past its receipt timeout or
  when the testbench gives the domain a new slave port. It does not see a
  grandmaster change, a role written without telling it (as in
  ``onestep_gm_change``) or a Follow_Up timeout of a one-step Sync whose
  second look never came, so after one of those it would expect
  ``RSN_FUP_DUPLICATE`` where the design gives ``RSN_FUP_LATE``. The discard
  itself is predicted in each of those cases. The specification does not say whether
  a core reset leaves a one-step Sync held with the reset sequenceId. The
  model holds nothing after a reset, and no test sends a one-step Sync with
  that sequenceId to an instance just reset.
- ``onestep_duplicate`` repeats a Sync whose relays have all left. A repeat
  that arrives while the held Sync still waits in a MAC, or while its
  Follow_Up terms are being computed, is not tested at the top level. The
  model predicts only the discards of the one-step receive rule, so the case
  compares the Sync discard counter with it over a 10 us span in which no
  other Sync discard is due on that port.
- A write of ``CNT_CTRL.CLEAR`` under traffic holds reception and every
  port's next frame for up to about 260 cycles (0.58 us), because no counter
  event is taken while the 256 words are cleared (interface specification,
  Counters). A Sync that arrives then can miss the 1.5 us relay latency. Two
  servo steps during one clear are also counted as one event in counter 250,
  while ``STEP_COUNT`` counts both. Found by reading, not simulated.
- The servo's gains, limits and thresholds sit in a register file without a
  reset, so software must write them before it enables a domain's servo
  (domain clocks and servo specification). A servo enabled without them would run on
  the RAM's power-up contents. No test enables a servo that way.
- As grandmaster, every master port of a domain sends its Syncs at the
  interval of the lowest eligible port's timer, not at each port's own
  interval (sync relay specification, Origination as grandmaster).
- The synthesis estimate meets the core clock with 63 ps (``make pnr``,
  synthesis step), on a path from the state register of the ``wc_alu``
  divider into ``wc_tio_seq``. The design before met it with 34 ps. No path was registered for it, so the margin rests on the
  synthesis run. The routed layout meets the core clock with 114.3 ps at WC.
- Elaboration warns that ``wc_sync_control`` indexes ``eligible_mask`` with a
  job's port number, whose width reaches past the ten ports. Relay jobs only
  ever hold a port of the build (``l_job_state`` of the formal page), so the
  read stays in range, but the index is not narrowed in the RTL.
- The testbenches of ``dv/unit/common`` printed ``TEST PASSED`` at time 0
  under Verilator's random start state, without any data, until they were
  fixed (coverage page, Results). The coverage flow now fails every run that
  ends at time 0. In the logs of an earlier whole coverage flow, no run of
  another testbench ended at time 0.
