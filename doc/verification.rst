Top-level verification
======================

The top-level testbench builds a small network around two ``wc_gptp``
instances. A grandmaster with ideal time feeds instance A on port 0 (1G). A
relays domain 0 on its other nine ports, and its port 8 (10G) is the slave port
of instance B, which relays on its other nine ports. Every other port has an
ideal-time link partner that answers and sends Pdelay_Req. So every Follow_Up
that leaves A or B has passed through one of the four relay paths 1G to 1G,
1G to 10G, 10G to 1G and 10G to 10G, and every link runs peer delay.

Everything is module-based SystemVerilog. The testbench never reads a signal
inside the design: it sees the pins, and its expected values come from the
reference model in ``dv/model``.

Testbench
---------

.. list-table::
   :header-rows: 1

   * - Module or file
     - Job
   * - ``wc_osc``, ``wc_clock_gen``
     - One oscillator per instance. The core (450 MHz), GMII (125 MHz) and
       XGMII (156.25 MHz) clocks of an instance share its ppm offset. Edges are
       placed at absolute times with a 1 fs step, so a 100 ppm offset on the
       2.222 ns period is exact and never accumulates rounding.
   * - ``wc_link``
     - One direction of a cable: a transport delay (5 to 500 ns in the tests),
       whole-frame loss at a given rate or on demand, and link state. The
       receive clock is the delayed transmit clock of the sender, inverted so
       that it samples mid-bit, as a PHY's recovered clock would. Asymmetry is
       a different delay per direction.
   * - ``wc_phy_tx``, ``wc_phy_mon``
     - Frame serializer and monitor for GMII and XGMII. XGMII frames start in
       lane 0, lane 4 or either at random. The monitor records the edge and lane
       of the SFD and, on XGMII, of the Start character.
   * - ``wc_mac_bfm``
     - MAC of one port: an AXI4-Stream sink with random ``tready``, completions
       (``sent`` early when ``tlast`` is taken, or late after the frame has
       left, and ``dropped`` on demand), and a transmit queue that fills the
       line with 1518-byte background frames. Engine frames take priority at
       the next frame boundary and leave no earlier than 40 ns after their
       ``tlast``, so on an idle 1G line the SFD follows ``tlast`` by 40 ns plus
       the preamble (56 ns) and up to one line cycle.
   * - ``wc_node``
     - Ideal-time end station. As grandmaster it sends two-step Sync and
       Follow_Up from tasks (a Follow_Up may be lost, doubled or sent early,
       and its correction may be negative), or one-step Syncs with the Follow_Up
       information TLV, whose originTimestamp and correctionField the line model
       writes, with a new FCS, as the SFD leaves. As a link partner it answers
       every Pdelay_Req, with a second responder on demand, and sends its own.
       Timestamps are exact, sub-nanoseconds in correctionField, and are taken
       at the same point as the design's ports (see below).
   * - ``wc_axil_master``
     - AXI4-Lite master, the same model as in the system testbench. In the
       harness every channel (address, data and response) waits up to two
       cycles at random. Accesses from several processes go out one at a time
       in call order, and ``write_reg`` and ``read_reg`` count every response
       other than OKAY. An access called while ``rst_n`` is low is presented
       once it is high, and one that a reset cuts short returns no response.
   * - ``wc_dut_harness``
     - One instance with its oscillator, ten MACs, the register master, a
       monitor on every receive and transmit interface, and tasks for
       configuration, resets and link state.
   * - ``wc_model_pkg``
     - Reference model and scoreboard.
   * - ``check_pcap.py``
     - Writes the dumped frames to pcap with Scapy and checks tshark's decode.

Reference model
---------------

The model states the equations once, as the peer delay and sync relay sections
give them (IEEE 802.1AS-2020 11.2.19.3, 11.2.14.2.1 and 11.2.15.2.3):

::

   meanLinkDelay = ((t4 - t1) x (1 + n/2^41) - (t3c - t2c)) / 2
   n             = ((t3c(k) - t3c(k-1)) - (t4(k) - t4(k-1))) x 2^41 / (t4(k) - t4(k-1))
   r             = sat32(c + n)
   correction_m  = F + (1 + r/2^41) x ((e(m) - i) + meanLinkDelay / (1 + n/2^41))

The model also says which frames must appear on which port: one Sync and one
Follow_Up on every master port that is up for every Sync received on the slave
port, nothing of domain 0 on a slave or disabled port, one Pdelay_Resp and one
Pdelay_Resp_Follow_Up for every Pdelay_Req received, and no Follow_Up without a
two-step Sync of the same sequenceId sent before it on that port.

In every test, each two-step Sync at the pins must get its own Follow_Up.
The only exceptions are those of the sync relay specification (Syncs without
a Follow_Up): an upstream Sync that never paired (its Follow_Up lost, or the
Sync replaced while held), an upstream Follow_Up that came within one timer
tick of the Follow_Up timeout, and a port that a case leaves out for a
clearing, a role change or a reset. A port whose MAC holds a Sync may leave
out the upstream Syncs that arrive meanwhile, because a newer Sync replaces
one that waits there, and a case names that span. An upstream Follow_Up pairs
only while its Sync is the newest of its domain from that port. A relayed
Sync is matched to the newest upstream Sync of its domain received before it
was first offered to its MAC, which the testbench reads from the stream
beats, so a Sync that a MAC held while newer ones arrived keeps its own
upstream. Every relayed Follow_Up and one-step Sync must carry the
gmTimeBaseIndicator, lastGmPhaseChange and scaledLastGmFreqChange of that
upstream Sync, and the grandmaster node can change them at every Sync.

The model follows the one-step receive rule of the sync relay specification
(One-step receive). A one-step Sync from the slave port whose sequenceId equals
that of the domain's held one-step Sync is a second look at that Sync, so it
must be relayed nowhere, and the model predicts one Sync discard on the
receiving port. The reason is ``RSN_FUP_DUPLICATE`` while the held Sync is
paired, and ``RSN_FUP_LATE`` once its relay has been cleared by the Sync
receipt timeout or by a new slave port. Any other Sync from the slave port
becomes the held one. The receipt timeout fires between one 2^-12 s tick before
its nominal time and one tick plus a timer sweep after it, so for a repeat
inside that span the model accepts either reason. ``onestep_duplicate`` and
``onestep_core_reset`` compare ``LAST_DISCARD`` and the port's Sync discard
counter with the model's prediction.

One-step relay uses the same statement. A one-step Sync received carries the
origin, correction and cumulativeScaledRateOffset that a Follow_Up would, so
for a one-step Sync leaving master port m, ``F`` is the correctionField of the
received Sync, ``c`` its TLV's offset and ``e(m)`` the egress timestamp of that
Sync's own SFD. The scoreboard checks every one-step Sync at the pins against
that range within 1 ns, with the upstream originTimestamp and the new offset
in its TLV. A Sync that leaves a one-step port with twoStepFlag set is a
fallback, and must be followed by its Follow_Up, which is checked like any
other. A two-step upstream Sync must leave every port two-step.

Timestamps and the time error
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The ports specification puts a timestamp at the end of the SFD, taken at the
line-clock edge that samples the first destination address byte (plus 0.8 ns
per lane on XGMII). A transmitter presents a byte at one edge and the next edge
samples it, while a receiver's clock samples in the middle of the byte, half a
line period after it arrives. The nodes stamp by the same rule, so every link,
node or instance, measures its cable delay less half a line period and all
stations agree on time. Every test programs ``INGRESS_LATENCY`` and
``EGRESS_LATENCY`` of every port with the fixed path latencies of that
specification (25.1111 ns on GMII, 13.9111 ns on XGMII), which ``wc_tb_pkg``
holds once.

The scoreboard measures, for every checked correction, preciseOriginTimestamp
(or originTimestamp) plus correction against the grandmaster's time at the
timestamp point of the frame at the egress pins. The error of one hop is that
error less the error of the same Sync as it left the upstream instance (zero
for the grandmaster). ``e2e``, ``e2e_randinit``, ``onestep`` and every case of
``onestep_suite`` fail when any hop exceeds the 10 ns budget, and every test
prints the worst hop with the case and Sync that gave it. The scoreboard
splits that hop's error into the terms that carry it:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Term
     - Error against the grandmaster
   * - link delay
     - incoming origin and correction plus the mean link delay the model
       expects the design to apply (scaled by the rate ratios), against the
       grandmaster's time at the ingress timestamp point, less the upstream
       hop's own error
   * - timestamps
     - the residence from the model's ingress and egress timestamps, against
       LocalClock's advance between the two timestamp points at the pins
   * - rate ratio
     - the cumulative rate ratio the model expects, against the true ratio of
       grandmaster time to LocalClock, over the residence
   * - correction against the model
     - the correction sent, against the middle of the model's range

A case that moves an instance's time on purpose leaves a stated span of
one port out of the hop check, and the scoreboard counts and prints the
relays it left out. Only ``onestep_latency_writes`` does so. It sets
``EGRESS_LATENCY`` of A's port 5 40.2 ns above the port's path latency for two
Syncs, which then carry 40.2 ns too much correction, since the register
claims a longer path than the pins have. Without that span those two Syncs
give a hop error of 39.7 ns at A, of which the timestamps term is 40.8 ns
and the link delay -1.0 ns. The cases with grandmaster changes, resets and
link downs leave nothing out, and their relays stay within the budget.

Timestamps inside an instance (t1, t4, ingress and egress) are not visible at
the pins, so the model predicts them. A port stamps a frame with LocalClock at
a core cycle that lies a fixed latency before the edge that carried the start
of frame (the SFD on GMII, the first destination byte on XGMII), adds the start
lane times 0.8 ns on XGMII and adds its latency register. Which core cycle the
synchronizer gives is a matter of phase, so the model learns it.
Every Pdelay_Resp and Pdelay_Resp_Follow_Up an instance sends carries its own
receive and transmit timestamps of that port. Each one narrows a window of
possible latencies, and once a port direction has two samples the model
predicts every timestamp of it as one value, or two neighbouring counts when
the edge falls close to a count boundary. A reported timestamp that is not
LocalClock plus the lane term, or that falls outside the window, is an error,
which also holds the design to the one-count rule of the port units. The
receive unit tests ``rx_gmii_stamps``, ``rx_xgmii_stamps`` and
``rx_xgmii_stamps_phase`` are stricter. Their clocks never share an edge, so
every stamp must be exactly the count that the first synchronizer flop took,
over both start lanes, idle gaps of 0 to 40 bytes, two start phases of the
receive clock and a core that reads at 40 percent.

The scoreboard checks every relayed Follow_Up against the range the model gives
over those predictions and over the last two peer-delay exchanges (the lookup
may see either), with 1 ns of tolerance. While the last exchange is being
published, a lookup can return its new rate with the meanLinkDelay of the one
before (peer delay specification, Lookups), so the model takes that pair as
well. For neighborRateRatio the model also
pairs an exchange with the two before its predecessor, because the design
compares with the last exchange it found valid and an exchange it lost can look
valid from the pins. A bias of 1.2 ns moved into the model makes ``fup_corner``
fail on most relayed Follow_Ups, which shows that the check bites at that
level. The widest range in ``onestep_suite`` (``make test-suites``) is 8.9 ns,
and most are far narrower. It also measures the time error of every hop, as described above.

Frame checks
------------

Every frame an instance sends is checked for an FCS and symbol errors, and
every gPTP frame for versionPTP, messageLength, sourcePortIdentity, majorSdoId
(1 for Sync and Follow_Up, 2 for the Pdelay messages while the common mean
link delay service is on) and domainNumber. The MAC checks that each
AXI4-Stream frame is exactly its message padded to 60 bytes, that a stalled
beat stays unchanged until ``tready``, and that ``tkeep`` and ``tuser`` follow
the transmit section.

Every emitted gPTP frame is also dumped with the fields the testbench expects.
``check_pcap.py`` writes the pcap with Scapy, runs ``tshark -T json`` and fails
when tshark is missing, a frame is not decoded as PTP, is malformed or has an
expert error, or a field differs. Relayed Follow_Ups carry the model's range
for ``ptp.v2.correction.ns`` and ``ptp.as.fu.cumulativeScaledRateOffset``,
and their upstream Sync's ``ptp.as.fu.gmTimeBaseIndicator`` and
``ptp.as.fu.scaledLastGmFreqChange``.
Each test runs the checker at its end and prints ``TEST PASSED`` only when it
passed.

Tests
-----

All tests run with the log sync and Pdelay intervals at -12 (244 us).
Cable delays are drawn from 5 to 500 ns with up to 4 ns of asymmetry, and both
LocalClocks are loaded a few milliseconds before a second boundary. Relays are
checked from the moment the model has two timestamps of every port direction.

Each chain test has a short form and a long form. The short forms run as
cases of two suites, which bring the chain up once and then run their cases in
turn, each with its own verdict: ``chain_suite`` for the two-step tests and
``onestep_suite`` for the one-step tests. ``make test-suites`` runs both
suites with every case. They took about 4,400 of CI's 10,000 CPU seconds, so
``make test`` and CI run a part of each, ``chain_suite_short`` and
``onestep_suite_short`` (``dv/top/tests.list``), beside ``bfm_selftest``.
The short forms keep the cases that measure the relay latency (``latency``,
``onestep_latency``), the correction across a second rollover
(``onestep_rollover``) and the hop error under background traffic (``e2e``),
with ``onestep_relay`` and two corner cases of the requirements, a one-step
Sync behind a maximum-size frame and a grandmaster change with a Sync in the
shim. The system list, which runs the whole design in CI, reaches every
cover-point bin without the suites, and it tests two responders, Follow_Ups
lost, duplicated, early and late, link down, and each reset alone in
mid-traffic (``sys_pdelay_faults``, ``sys_discards``, ``sys_link`` and the
``sys_reset`` tests). The other cases run in ``make test-suites`` and
``make test-long`` only.

``axis_cut``, ``rollover``, ``domain0_off`` and ``pdelay_interval`` need a
bring-up of their own, so they run in ``make test-long`` with the full suites,
the single short runs of the suite cases and the long forms
(``dv/top/tests_long.list``, plusarg ``+long``). ``e2e_randinit`` runs there
too, since the system list runs the whole design from random initial state in
CI. A split of ``chain_suite`` into two processes with a bring-up each (the
cases that need every port, then ``link_down``, the four port resets and
``reset_core``) passed every case, with 1,491 and 1,457 CPU seconds on a
machine at a load of about 40. The split was not kept. The second bring-up
costs about 130 CPU seconds, and the reset half sampled no cover point of a
reset in mid-frame. ``axis_cut`` also failed once as a case of
``chain_suite`` (see the README's known issues).

The short and long forms of a test make the same checks. The long form sends
two to three times as many Syncs (every test's count is given as short and
long in ``tb_wc_chain``) and runs ``e2e`` on three seeds, so it measures the
relay invariant, latency and hop error over more samples. A few tests save
simulated time in their short form:

* ``rollover`` meets A's second boundary 1.4 ms after the load instead of
  2.6 ms, and the grandmaster's own second is moved to end 150 us after A's;
* ``pdelay_interval`` runs for 0.8 ms instead of 1 ms, which still holds three
  Pdelay_Req of every port.

In both forms ``reset_core`` loads B's LocalClock 20 us before a boundary of
the 2^-12 s timer slots after the reset, so B's ports send their first
Pdelay_Req soon after they are enabled rather than up to an interval later.

The tests whose names begin with ``onestep`` run with every master port of A
and B set in ``ONE_STEP_ENABLE`` and a one-step grandmaster. In
``onestep_suite`` they are cases, with eight more: ``onestep_sequence_ids``
(DR-10: nine one-step ports brought up at different times, every Sync
one-step and no fallback), ``onestep_late_load`` (the second of two Syncs
swept from 0 to 240 ns behind the first, so that its loads may come after the
reference count; every Sync leaves correct or two-step with its Follow_Up),
``onestep_latency_writes`` (DR-12: ``EGRESS_LATENCY`` written over and over
during one-step relay, every write refused, and the new value taken once the
port's one-step bit is cleared), ``onestep_recovery`` (DR-11: one-step
resumes on every port after the link-down and reset cases) and the four
cases at the end of the table below.

Port 8 of A and B is capable in domains 1 to 3 only once the neighbor's
gPTP-capable Signaling has arrived, about one signaling interval (2^-10 s)
after the domains are enabled. The bring-up ends before that, so the cases
that use those domains (``onestep_domains``, ``onestep_late_load``,
``onestep_fallback_load`` and ``onestep_enable_writes``) first wait for the
roles of port 8, and each of them can run alone.

.. list-table::
   :header-rows: 1
   :widths: 16 44 40

   * - Test
     - Stimulus and checks
     - Covers
   * - ``bfm_selftest``
     - Nodes against each other over asymmetric GMII and XGMII cables: the
       measured link delay equals the mean cable delay within 10 ps. Model
       equations against worked numbers, including the peer delay section's
       example. The latency window against a synthetic sampler. Lost and
       doubled Follow_Ups, frame loss, MAC background traffic through a
       pass-through stand-in, and the pcap checker.
     - the testbench itself
   * - ``e2e``, ``e2e_randinit``
     - A and B 50 to 100 ppm apart, every MAC port loaded with background
       frames, random back-pressure, early and late completions, every third
       Follow_Up with a negative correction. Four Syncs (eight in the long
       form), every relayed Follow_Up checked. ``e2e_randinit`` starts the
       design from random state.
     - relay invariant, pairing invariant, Pdelay on every link
   * - ``pdelay_interval``
     - Both instances brought up and left running for 0.8 ms (1 ms in the long
       form). No port may send two Pdelay_Req less than half an interval apart,
       from the moment the ports are enabled. The other tests apply the same check from the time
       every port is asCapable.
     - interval timers, transmit section
   * - ``latency``
     - Idle lines, the MAC always ready. Every relayed Sync must leave within
       1.5 us of its SFD in, at both instances (1G and 10G ingress).
     - DR-5, two-step part
   * - ``fup_corner``
     - A Follow_Up lost, then doubled, then early. No Follow_Up may follow the
       lost one, the duplicate and the early one are discarded
       (``LAST_DISCARD`` shows ``RSN_FUP_DUPLICATE`` and ``RSN_FUP_EARLY``),
       and relaying goes on.
     - corner cases
   * - ``rollover``
     - A Sync timed so that A's LocalClock passes a second boundary between its
       ingress and egress. The grandmaster's own time also rolls over.
     - second rollover during residence
   * - ``two_responders``
     - Two responders answer A's requests on ports 0 and 5 for two intervals.
       asCapable stays set and the invalid exchanges are not used.
     - two responders to one Pdelay_Req
   * - ``link_down``
     - Master port 3 goes down 300 ns after its Pdelay_Req, for 50 us. Peer
       delay and relaying resume on it.
     - link down in mid-exchange
   * - ``sync_behind_frame``
     - Background on ports 2 and 9 only. A 1G Sync must wait behind a
       maximum-size frame (latency above 10 us seen) and still be exact.
     - 1G Sync behind a maximum-size frame
   * - ``master_down``
     - Master port 5 goes down between a Sync and its Follow_Up, sent 20 us
       apart. Every other port sends its Follow_Up.
     - DR-8
   * - ``rx_burst``
     - Ten times, right after a frame on A's port 8, all other partners of A
       send Pdelay_Req and the grandmaster a Sync. Every request is answered
       and ``IRQ_RX_OVERFLOW`` stays clear.
     - DR-2
   * - ``reset_core``
     - B's core reset alone in mid-traffic. No AXI4-Lite or AXI4-Stream
       transfer is accepted meanwhile, a read held at the reset's release
       completes in its first cycle with the ID, and B relays again after it is
       configured.
     - reset of one clock domain
   * - ``reset_gmii_rx``, ``reset_xgmii_rx``
     - Receive half of port 2 or 9 reset in mid-traffic, a partner's frame
       reaching the pins in the first cycle after the release.
     - reset of one clock domain
   * - ``reset_gmii_tx``, ``reset_xgmii_tx``
     - Transmit half of port 2 or 9 reset in mid-traffic, the MAC starting a
       frame in the first cycle after the release. The shim's own reset is
       released two cycles later, so that frame must leave marked bad as a
       whole, and the next frames, which start on an idle line, clean.
     - reset of one clock domain
   * - ``axis_cut``
     - The MAC stops taking a frame in its middle, then the link goes down or
       the transmit half is reset. The frame must end with ``tlast`` and
       unchanged beats, and the next frame must be separate.
     - R2-2
   * - ``cpl_early``
     - Every MAC completes ``sent`` when it takes ``tlast``, before the
       timestamp report. No Follow_Up or t1 may be lost.
     - R2-3
   * - ``held_sync``
     - The grandmaster changes its Follow_Up information TLV fields at every
       Sync while the MAC of A's port 9 or 4 holds its frames across two or
       three Syncs, with its line stopped or ``tready`` low, and then lets them
       go once the last upstream Follow_Up has paired at A. The port must send
       exactly two Syncs for the ones it held, the first and the newest, each
       with its own Follow_Up carrying its own upstream Sync's values and TLV
       fields. Four rounds (eight in the long form)
     - DR-29, DR-30
   * - ``domain0_off``
     - Domain 0 disabled, domains 1 to 3 enabled. Peer delay must reach
       asCapable on every port and the grandmaster's domain-0 Syncs must not be
       relayed.
     - R2-4
   * - ``onestep``
     - One-step relay GM to A (1G in) to B (10G in) on idle lines, every third
       incoming correction negative. XGMII frames start in lane 0 and lane 4
       in turn. Every one-step Sync is checked, both lanes are hit, every
       fallback has its Follow_Up, and every hop stays within 10 ns. Since a
       late slot may send its Sync two-step, only two one-step Syncs per
       grandmaster Sync are required, and the count of fallbacks is reported.
     - DR-4, one-step relay
   * - ``onestep_rollover``, ``onestep_behind_frame``, ``onestep_latency``
     - ``rollover``, ``sync_behind_frame`` and ``latency`` with one-step ports
       and grandmaster: a residence across a second, a 1G one-step Sync behind
       a maximum-size frame, and every one-step relay within 1.5 us.
     - DR-5, corner cases
   * - ``onestep_domains``
     - Domains 0 and 1, a domain-1 Sync ahead of each domain-0 Sync while
       ports 2 and 9 carry background. The domain-0 Sync that finds the slot
       taken leaves with twoStepFlag set and its Follow_Up.
     - one-step fallback, slot busy
   * - ``onestep_core_reset``
     - A's core reset while a one-step Sync waits in the MAC of port 2 behind a
       maximum-size frame. It must leave with twoStepFlag set (no Follow_Up can
       follow, since the core is in reset). A relays again after it is
       configured. Run without the earlier cases, B's last Sync from A is a
       one-step Sync 0, the sequenceId A starts from again, so B must discard
       A's first Sync after the reset as late and relay it nowhere, as the
       model predicts. The case waits until B's receipt timeout is past by the
       model's bound and checks ``LAST_DISCARD`` and the Sync discard count of
       B's port 8 against the model.
     - DR-7, core part
   * - ``onestep_gm_change``
     - A's slave port moves to port 1 and back while a one-step Sync waits in
       the MAC of port 2. That Sync must leave one-step with its correction.
     - grandmaster change with a one-step Sync in the shim
   * - ``onestep_link_down``, ``onestep_reset_tx``, ``onestep_reset_rx``
     - Link down (port 3), transmit-half reset (ports 2 and 9) and
       receive-half reset (B's port 8, then A's port 0) in the middle of a
       one-step Sync. A cut transmit frame leaves marked bad, a cut received
       Sync is not relayed, and relaying resumes.
     - DR-7, transmit-half part; link down in mid-frame
   * - ``onestep_bad_fcs``
     - The MAC sends a one-step Sync with a wrong FCS on ports 4 and 9. It
       must leave the shim with a wrong FCS.
     - CRC fold
   * - ``onestep_receipt_timeout``
     - A's log sync interval of domain 0's slave port at -12 and
       syncReceiptTimeout at 1, the shortest that give a timeout (0 would put
       the deadline at the tick of the Sync itself). The MACs of ports 4 and 9 stop taking frames
       and two-step Syncs of domains 1 and 2 fill both of their frame-buffer
       slots, so domain 0's next one-step Sync is loaded into their shims and
       waits. The grandmaster then stays silent. The timeout must raise
       ``IRQ_SYNC_TIMEOUT`` no earlier than its deadline and count a Sync
       discard on both ports, and once the MACs run again no port of A may
       send a Sync of domain 0, while the Syncs of domains 1 and 2 leave with
       their Follow_Ups. The next grandmaster Syncs must leave one-step on
       every port.
     - DR-13, receipt-timeout half
   * - ``onestep_fallback_load``
     - One-step Syncs of the four domains reach A within the same
       microsecond, while all nine partners of A send a Pdelay_Req at once,
       the partners of ports 4 to 9 send maximum-size frames into A and A's
       MACs send maximum-size frames on alternate ports each round (six
       rounds). A Sync of a one-step upstream that leaves a one-step port
       with twoStepFlag set is a fallback unless the port sent another
       domain's Sync of that round one-step. The case prints each fallback
       with its instance, port, domain, messageLength and the idle bytes
       ahead of it on the line, and fails on a fallback ahead of which the
       line had more than 32 idle bytes or that lacks its Follow_Up.
     - one-step fallback under load
   * - ``onestep_enable_writes``
     - ``ONE_STEP_ENABLE`` of A written with a random mask every 0.1 to
       3.1 us (fixed seed) during six rounds of the four domains' one-step
       Syncs. Every Follow_Up must match a two-step Sync sent before it on its
       port, every two-step Sync (twoStepFlag set, fallbacks included) must
       get its Follow_Up, and every one-step Sync must carry the model's
       correction. A one-step Sync is accepted on a port whose bit was set at
       some time between the Sync's arrival and its departure.
     - ``ONE_STEP_ENABLE`` changes during relay
   * - ``onestep_duplicate``
     - The grandmaster sends a one-step Sync again with the sequenceId that A
       holds, 25 us after the first, well inside A's receipt timeout of three
       244 us intervals. Neither A nor B may send a Sync of domain 0 for it.
       ``LAST_DISCARD`` of A must show ``RSN_FUP_DUPLICATE`` for a Sync on port
       0 and A's port 0 Sync discard counter must rise by one, both as the
       model predicts. The next grandmaster Sync must leave every master port
       of A and B one-step with the model's correction. The short form sends
       one repeat and the long form three.
     - one-step receive, duplicate arm

Planned tests for parts not built yet
-------------------------------------

- Time bus in long holdover: the selected domain holds a rate of 100 ppm with
  no servo update for a simulated span long enough for the 40-bit copy to
  drift by more than 1 ns without trimming, in holdover and with this system
  as grandmaster. The time bus must stay within 1 ns of the offset-and-rate
  formula and never move backward.

Cover points
------------

The scoreboard counts these and prints them at the end of every test. A test
that depends on one fails when it is not hit.

.. list-table::
   :header-rows: 1

   * - Point
     - Hit by
   * - relayed Follow_Up checked, per ingress and egress speed
     - ``e2e`` and every relay test (minimum counts per test)
   * - negative incoming correction
     - ``e2e``, ``fup_corner``
   * - residence across a second of LocalClock
     - ``rollover`` (at least nine)
   * - Sync waiting behind a maximum-size frame
     - ``sync_behind_frame`` (latency above 10 us)
   * - XGMII frames starting in lane 0 and in lane 4
     - every test (random start lane)
   * - early and late completion, back-pressure
     - ``e2e``, ``cpl_early``, ``axis_cut``
   * - exchange with two responses
     - ``two_responders``

Results
-------

Measured with the simulator on the short forms, with the latency registers set
from the port path latencies:

.. list-table::
   :header-rows: 1

   * - Item
     - Result
   * - relay latency, idle ports (``latency``)
     - 1G to 1G 0.80 us, 1G to 10G 0.74 us, 10G to 1G 0.34 us, 10G to 10G
       0.27 us, against 1.5 us
   * - relay latency behind a 1518-byte frame
     - up to 13.2 us at 1G, 1.9 us at 10G (earlier run, same test)
   * - relayed correction against the model
     - no error beyond the model's range in any passing test, widest range
       6.9 ns
   * - time error of one hop at the egress pins (``e2e``, ``latency``)
     - worst 3.3 ns at A and 2.8 ns for B's hop alone (4.8 ns at B against the
       grandmaster), against 10 ns. With the latency registers at zero it was
       9 to 12.8 ns.
   * - one-step relay (``onestep_suite``)
     - 1,126 one-step Syncs checked at the pins, worst 0.002 ns outside the
       model's range, 110 frames starting in lane 0 and 89 in lane 4, one
       fallback with its Follow_Up, 144 negative incoming corrections, every
       frame decoded by tshark with a good FCS (seed 1, on the design before the
       fixes found at the ports)
   * - one-step relay latency to nine ports (``onestep_latency``)
     - every port within 1.5 us of the SFD in; the core's share from the last
       FCS byte in to the last ``tlast`` at most 419.3 ns, against 0.44 us
   * - time error of one hop in every case of ``onestep_suite`` (``make test-suites``)
     - worst 4.37 ns at A (``onestep_domains``, link delay -2.23 ns and
       correction against the model -2.22 ns) and 3.39 ns for B's hop alone,
       against 10 ns, outside the one span left out (two Syncs of
       ``onestep_latency_writes``, 39.71 ns)
   * - receipt timeout with loaded slots (``onestep_receipt_timeout``)
     - timeout seen 2.5 us after its deadline, no Sync of domain 0 sent after
       it, the next Syncs one-step on ports 4 and 9
   * - one-step fallback under load (``onestep_fallback_load``)
     - in six rounds 124 Syncs one-step, 173 two-step behind another
       domain's one-step Sync on the same port, no fallback (54 Syncs met an
       idle line, 243 a busy one). The case passes in the suite since the
       model takes the torn peer delay lookup that the specification allows.
       The long form (12 rounds, run alone, ``make test-long``) had 244 one-step,
       350 behind another domain's one-step Sync and no fallback, and passed
       (419 CPU seconds)
   * - ``ONE_STEP_ENABLE`` written during relay (``onestep_enable_writes``)
     - 74 writes in six rounds (157 in twelve in the long form), every
       Follow_Up with its two-step Sync, every two-step Sync with its
       Follow_Up, every one-step correction within the model
   * - repeated one-step Sync (``onestep_duplicate``)
     - discarded by A and counted once on port 0 with ``RSN_FUP_DUPLICATE``,
       as the model predicted, no Sync of domain 0 sent for it by A or B, and
       the next Sync one-step on all 18 master ports within the model's range.
       On a copy of the RTL whose sequencer takes a repeat of a paired Sync
       as a new one (a deliberate test bug), the case failed with 66 errors,
       first on ``LAST_DISCARD``, then on every port of A relaying the
       repeat
   * - CPU time of ``onestep_suite`` (``make test-suites``)
     - 1,564 s with ``onestep_receipt_timeout``, ``onestep_fallback_load``
       and ``onestep_enable_writes`` (1,220 s without them), seed 1, on a
       loaded machine. With ``onestep_duplicate`` added, the same run took
       1,235 s and 1,119 s of wall time at a load average of about 30, and
       the new case about 5 s of it

The tests that fail are listed in ``dv/known_issues.list`` with their reason.

Long forms
~~~~~~~~~~

The one-step long forms of ``make test-long`` were run on the design with
one-step transmit, one test a run on seed 1 and two runs at a time, beside
other work that kept the machine's load average between 21 and 41 on its eight
cores. CPU time is as the test script reports it, and the wall time is that
of the run. ``onestep_fallback_load_long`` was run apart, after the fix of
the peer delay responder, and passed.

.. list-table::
   :header-rows: 1
   :widths: 34 10 10 46

   * - Run
     - CPU s
     - Wall s
     - Result
   * - ``onestep_long``
     - 244
     - 351
     - passed, 190 checks
   * - ``onestep_rollover_long``
     - 322
     - 427
     - passed, 153 checks, 18 residences across a second
   * - ``onestep_behind_frame_long``
     - 214
     - 395
     - passed, 117 checks
   * - ``onestep_latency_long``
     - 189
     - 311
     - passed, 171 checks, core share at most 419.6 ns
   * - ``onestep_domains_long``
     - 194
     - 265
     - failed, first check: ROLE_D1 of A is 45559, expected 55559; passed
       after the testbench fix below (302 CPU seconds)
   * - ``onestep_core_reset_long``
     - 271
     - 425
     - failed, first check: inst 1 port 0 never relayed upstream Sync seq 0
       of domain 0 received at 1016930.9 ns; passed after the testbench fix
       below (459 CPU seconds)
   * - ``onestep_gm_change_long``
     - 207
     - 256
     - passed, 127 checks
   * - ``onestep_link_down_long``
     - 306
     - 373
     - passed, 192 checks
   * - ``onestep_reset_tx_long``
     - 285
     - 389
     - passed, 163 checks
   * - ``onestep_reset_rx_long``
     - 370
     - 551
     - passed, 146 checks
   * - ``onestep_bad_fcs_long``
     - 227
     - 389
     - passed, 97 checks
   * - ``onestep_sequence_ids_long``
     - 350
     - 553
     - passed, 177 checks
   * - ``onestep_late_load_long``
     - 339
     - 600
     - failed, first check: inst 0 port 8 never relayed upstream Sync seq 0
       of domain 1 received at 490102.4 ns; passed after the testbench fix
       below (391 CPU seconds)
   * - ``onestep_latency_writes_long``
     - 328
     - 444
     - passed, 11,990 checks
   * - ``onestep_enable_writes_long``
     - 434
     - 436
     - passed, 872 checks

The fifteen runs took 4,280 CPU seconds and 52 minutes. In the twelve that
passed, 1,629 one-step Syncs were checked at the pins with no fallback, every
relayed correction was within the model's range (widest 8.904 ns), the worst
hop error was 3.88 ns at A and 3.74 ns for B's hop alone, and tshark decoded
every frame.

The three failures were testbench faults that the suite's earlier cases
hid. In ``onestep_domains_long`` and ``onestep_late_load_long`` the case
began before the neighbor's Signaling had made port 8 a port of domains 1 to
3, which takes one signaling interval after the domains are enabled (BMCA
specification, Signaling and neighbor detection), so both now wait for the
roles first. In ``onestep_core_reset_long`` A restarts its sequenceIds at 0,
and B had last held A's one-step Sync 0, so B must discard the first Sync
after the restart (sync relay specification, One-step receive). The case now
checks that discard and its count. After those changes the three passed run
alone (302, 391 and 459 CPU seconds), and ``onestep_suite`` passed every
case.

``onestep_duplicate_long`` came later and was run alone on a machine at a
load average of about 28. It passed with 238 checks in 264 CPU seconds and
151 s, with three repeats discarded, 108 hop errors measured, and a worst hop
of 2.69 ns at A and 2.51 ns for B's hop alone. ``onestep_core_reset_long``
was then run alone again, since B's late discard is now predicted by the
model. It passed with 104 checks in 303 CPU seconds, and B relayed four of
the five Syncs A sent on port 8, leaving out A's first Sync after the reset.

The two-step long forms were then run in the same way, as CPU time allowed
before the end of our window. Every one that ran passed.

.. list-table::
   :header-rows: 1
   :widths: 34 10 10 46

   * - Run
     - CPU s
     - Wall s
     - Result
   * - ``e2e_long`` (seed 1)
     - 790
     - 764
     - passed, 151 checks
   * - ``e2e_randinit_long`` (seed 3)
     - 453
     - 301
     - passed, 151 checks
   * - ``latency_long``
     - 448
     - 291
     - passed, 115 checks, idle relay latency at most 0.80 us (1G to 1G)
   * - ``fup_corner_long``
     - 467
     - 235
     - passed, 117 checks
   * - ``two_responders_long``
     - 481
     - 170
     - passed, 134 checks
   * - ``sync_behind_frame_long``
     - 231
     - 150
     - passed, 116 checks
   * - ``rx_burst_long``
     - 506
     - 405
     - passed, 224 checks
   * - ``reset_gmii_rx_long``
     - 560
     - 573
     - passed, 99 checks
   * - ``reset_xgmii_rx_long``
     - 534
     - 508
     - passed, 99 checks

In these runs every relayed correction was within the model's range (widest
7.819 ns), the worst hop error was 3.49 ns at A and 3.62 ns for B's hop alone,
and tshark decoded every frame.

The rest of ``make test-long`` was then run on the same design (before the
offer hold of the peer delay unit, see the receive specification), three runs
at a time beside the network runs, with the machine's load average between 24
and 40. All 30 runs passed in 12,267 CPU seconds and 67 minutes of wall time.

.. list-table::
   :header-rows: 1
   :widths: 34 10 10 46

   * - Run
     - CPU s
     - Wall s
     - Result
   * - ``e2e_long`` (seeds 2 and 4)
     - 592, 632
     - 394, 355
     - passed, 151 checks each
   * - ``rollover_long``
     - 672
     - 1,056
     - passed, 99 checks
   * - ``link_down_long``
     - 546
     - 901
     - passed, 100 checks
   * - ``master_down_long``
     - 410
     - 496
     - passed, 98 checks
   * - ``reset_core_long``
     - 489
     - 1,046
     - passed, 102 checks
   * - ``reset_gmii_tx_long``
     - 524
     - 1,179
     - passed, 102 checks
   * - ``reset_xgmii_tx_long``
     - 455
     - 1,192
     - passed, 102 checks
   * - ``axis_cut_long``
     - 800
     - 425
     - passed, 163 checks
   * - ``cpl_early_long``
     - 369
     - 240
     - passed, 115 checks
   * - ``domain0_off_long``
     - 229
     - 125
     - passed, 7 checks
   * - the 14 single runs of ``chain_suite``'s cases
     - 4,870 (sum)
     - 3,158 (sum)
     - every one passed, 61 to 116 checks each
   * - ``axis_cut``, ``rollover``, ``domain0_off``, ``pdelay_interval``
     - 630, 401, 220, 210
     - 464, 236, 124, 126
     - passed, 123, 63, 7 and 14 checks
   * - ``gate_chain_rtl``
     - 218
     - 106
     - passed, 200 checks

Over these 30 runs every relayed correction was within the model's range
(widest 8.898 ns), the worst hop error was 3.81 ns at A and 3.73 ns for B's
hop alone, and tshark decoded all 17,296 frames.

After the offer hold of the peer delay unit, ``make test-long`` was run again
whole on the design before the fixes found at the ports, with the testbench
from before the shared AXI4-Lite master, four runs at a time beside CI and the network runs. All 57
runs passed, in 22,496 CPU seconds and 87 minutes of wall time, of which
about 15 minutes were a pause while CI ran. Every relayed correction was
within 0.002 ns of the model's range (widest 8.898 ns), the worst hop error
was 4.18 ns at A and 3.73 ns for B's hop alone, 2,561 one-step Syncs were
checked at the pins with one fallback (``onestep_core_reset_long``, whose core
reset makes the shim fall back), and tshark
decoded all 34,538 frames. ``onestep_fallback_load_long`` saw no fallback in
594 Syncs, and ``onestep_duplicate_long`` passed (237 CPU seconds). The simulator
ran more than one thread at times, so a run's CPU seconds can exceed its wall
time.

Coverage
--------

The testbench also runs under Verilator 5.052 for line and branch coverage
(see the coverage page). Three things had to change for it. Verilator takes the
right-hand side of an intra-assignment delay (``q <= #d x``) when the delay
ends, so the cable model now queues every change with its value and plays it
out at its due time. A clock with a random start value gave the design a rising
edge at time 0, before any reset, so every testbench clock now starts low with
no event. The nodes wait on events of the line models instead of on queue
sizes.

Five tests failed under Verilator alone and passed in the simulator. Each was
traced to its testbench, and none to the design. Note that the two simulators
draw different random streams from one seed, so a seed does not give the same
stimulus in both, and a testbench hole can show in one of them only.

.. list-table::
   :header-rows: 1

   * - Test (seed)
     - Cause
     - Change
   * - ``msg_order`` (1, 2)
     - Verilator reads a concatenation inside a queue literal as several
       elements, so the expected order had nine entries instead of five.
     - Each entry is cast to ``int``.
   * - ``msg_timers`` (1)
     - Verilator sign-extends the unsized literal 3,000,000,000 in a 64-bit
       comparison, so the window for the announce receipt timeout lay below
       zero.
     - The literal is sized.
   * - ``msg_bmca_load`` (2)
     - The Sync and Pdelay threads leave every flag served now and then, so
       the offers that met waiting flags went from 41 to 53 of 60 with the
       build (the floor is 45). The simulator's stream met 48.
     - An offer is held for up to 200 cycles until a flag waits, and the flags
       are read at the falling edge.
   * - ``pdelay_random`` (2)
     - A Pdelay_Req queued before port 1 went down reached the design after
       the port came up again, and the design answered it, as the peer delay
       specification (Responder) requires.
     - A frame queued before its link went down is dropped once the link is up.
   * - ``formal_slot`` (2)
     - At a transmit reset alone the driver withdrew a waiting load without
       the clear that ``a_withdraw_clear`` assumes.
     - The withdrawal comes with a clear, as at link down.

With these changes the 96 runs of the message, peer delay and
formal-simulation lists pass under Verilator and in the simulator. They were
run by ``dv/coverage/run_coverage.sh runs`` (the step of ``make
coverage-runs``) and by ``dv/run_tests.sh`` (the runner of ``make test``), each
with ``TEST_LIST`` set to those three lists. The other lists were not rerun.

Running
-------

``TEST_LIST=dv/top/tests.list BUILD_DIR=build/top dv/run_tests.sh`` runs the
short suites of ``make test``, ``make test-suites`` the full suites, and
``make test-long`` the full suites, the long forms and the single short runs. A list line may name a suite's cases
(``cases=a,b,c``). The runner passes them on as ``+cases=``, counts each
``CASE PASS`` or ``CASE FAIL`` line of the log as an entry of its own, and
fails a named case that has no verdict, so a run that stops early never shows
fewer cases. The pcap checker needs
tshark (Debian) and Scapy (PyPI). Each run dumps its frames and pcap into a
folder of its own under ``build/top/dump``.

The runner starts runs in list order, so ``make test`` takes the network and
chain lists first and ``dv/top/tests.list`` keeps its longest runs at the top.
A test that becomes one of the longest should move up, or it may start last
and set the end of the whole run.

Mutants
-------

We check that the testbenches find faults with one-line faults planted in a
copy of the tree, the rows of ``dv/mutants/mutants.tsv``. ``mutants.py draw``
picks lines of a unit and gives each a fault from a fixed list of operators,
and ``mutants.py run`` applies each row to its own copy and runs the first seed
of every test in the unit's list (``make mutants`` runs them all). A row is
killed when a test fails. A build error or a wall-clock time-out kills nothing.
The tests of a row run one at a time, and the first failure ends the row. The
test that killed each row is kept in ``dv/mutants/kills.tsv``, which ``make
mutants`` rewrites, and it runs first the next time, so a row that is still
killed by it costs one test run. The file is committed as generated, so a
clean clone runs the killers first too. With it the 78 rows took 535 CPU
seconds instead of 800 (two at a time, on a loaded machine).

Before a test of a row runs, its testbench is elaborated with the options of
that run, which are the random start module, parameters, defines and
plusargs of its list line. A test that does not build that way is reported
as "does not build in" that test and skipped, and the row goes on to its next
test. The simulator wrapper also writes ``BUILD FAILED`` into the log of a run
whose design the simulator refused, and such a run is skipped in the same way,
so a build error never counts as a kill. A row that builds in none
of its tests fails as not building, and it is then one of the two kinds of row
that may leave the table. The record only changes the order of the runs, so it
cannot change a row's outcome.

For example, ``m07`` makes the single-port RAM wrapper pick the 256 x 32 macro
model for every geometry that takes no larger macro. The flop build of the RAM
testbench (``ram_flops``) compiles the macro models, as the product build
does, and runs the 256 x 32 RAM on that model, which behaves as the flops do.
The macro build (``ram_macro_models``) also holds two flop geometries that no
macro holds, 32 x 64 and 512 x 8, and the mutant loses the upper half of every
32 x 64 word there.

With the build check on every testbench, ``make mutants`` passed all 78 rows
(73 killed, 5 proved) in 497 CPU seconds and under four minutes, two at a
time at low priority on a machine at a load of about 12.
That run used the earlier check, which elaborated each testbench once without
the options of its runs. With the check per run, ``mutants.py run`` was
repeated for m07 and the 27 rows of ``wc_msg`` and ``wc_sync`` that a test
kills, and each was killed by the same test as before (316 CPU seconds, two
at a time). The three proved rows of those units and the other units' rows
were not rerun.

A survivor is accepted in one of two ways:

- It is proved. The row is listed in ``dv/mutants/proofs.tsv`` with the module
  that holds the line, and every run repeats the equivalence proof of that
  module of the mutated copy against the tree (``tools/README.rst`` names the
  tool). The row passes only when the proof passes. A difference, no answer,
  a refused input or a search over 300 seconds fails the row. An equivalent
  copy cannot fail a test, so such a row runs its proof first and its tests
  only when the proof does not pass.
- It is waived. The row is listed in ``dv/mutants/waivers.tsv`` with a reason
  and no proof. At most two rows may be waived, and a row may not be both
  waived and proved.

Five survivors widen a loop by one pass whose extra pass only writes one
element past the end of an array, which is dropped, or reads one there under a
condition that never holds, and they are proved. A
RAM macro in the proved module is kept as a black box in both designs and
compared at its pins. No row is waived.

.. list-table::
   :header-rows: 1

   * - Row
     - Line
     - Module proved
     - Claim
     - Run time
   * - m20
     - job-start loop in ``wc_sync_sequencer.sv``
     - ``wc_sync_sequencer``
     - equal for every input (the module has no registers)
     - 5 to 11 s
   * - m52
     - loop over the context sources in ``wc_sync_arbiter.sv``
     - ``wc_sync_arbiter`` with its FIFO
     - equal in every cycle after a reset of two clock edges, with no bound on
       the depth
     - 6 s
   * - m502
     - loop over the 32 result bits in ``crc32_zeros`` of
       ``wc_port_tx_pkg.sv``
     - ``wc_port_tx_xgmii``, the only user of the function
     - equal in every cycle after a reset of two clock edges, with no bound on
       the depth
     - 14 to 15 s
   * - m402
     - loop over the pending flags in ``wc_servo_intake.sv``
     - ``wc_servo_intake``, its RAM macro compared at its pins
     - equal in every cycle after a reset of two clock edges, with no bound on
       the depth
     - 3 s in each of two runs
   * - m608
     - loop over the records of the chosen stamp in ``wc_msg_records.sv``
     - ``wc_msg_records``
     - equal in every cycle after a reset of two clock edges, with no bound on
       the depth (the extra pass reads past the record row, but only for a
       record index that the stamp decode never gives)
     - 11 s

The run times are the range over the runs made on a loaded machine, and
include the synthesis of the mutated module, so the five proofs add one to two
minutes to ``make mutants``. A row with a proof runs the proof before its
tests, because a copy that is proved equivalent cannot fail a test. Rows with
a proof, which run a proof or a whole list, start first, and the rows that the
first test kills fill the cores behind them.

