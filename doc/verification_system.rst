System verification
===================

Register, reset and link tests
------------------------------

These tests drive the product build of ``wc_gptp`` only through its own pins
and check what the interface specification says is seen at the registers, the
streams and the line interfaces. Expected values come from the specification
pages, never from the RTL. The testbench is ``tb_system`` in ``dv/system`` and
the test is picked with ``+TEST=name``.

The testbench contains its own stimulus and checkers:

* an AXI4-Lite master (``wc_axil_master``, shared with the top-level
  harness) with a random delay on every channel and ``aw`` and ``w`` in
  either order. Each access returns the clock edges of its own handshakes.
  The master drops its valids and readies as soon as ``rst_n`` falls, and
  the access then returns ``2'bxx``. An access called while ``rst_n`` is low
  waits for the release;
* a GMII and an XGMII frame source per port, used both for the receive
  interface and for the MAC side of the transmit shim (XGMII frames start in
  lane 0 or 4 at random, and the FCS is computed by the testbench);
* a GMII and an XGMII monitor on every shim output, which counts the bytes
  marked bad (``tx_er``, or a data lane replaced by ``FE`` with its control
  bit);
* an AXI4-Stream sink per port with random ``tready``, a hold input and
  completions a few cycles after ``tlast``. A small MAC model passes every
  frame it takes to the shim of the same port, so the shim reports it;
* a peer-delay responder that answers each Pdelay_Req leaving a shim with a
  Pdelay_Resp and follow-up whose timestamps follow the testbench time, and
  sends a gPTP-capable Signaling message every 2^-12 s of its time in each
  domain number a test gives it. A test can make it silent, answer twice or
  leave out the follow-up;
* an upstream master per port that sends a given Announce every 5 us;
* MAC faults on request: completions marked dropped, a frame held back, a
  Sync sent with another messageLength, and a fixed start lane on XGMII.

Checks that run in every test:

* the shim never changes ``tx_en`` on GMII nor a control lane on XGMII, and
  raises ``tx_er`` or ``/E/`` only inside a frame. It changes no data byte
  either, except on the ports where a test turns on one-step transmit;
* a frame leaves marked bad only while its shim's reset allows it;
* an offered stream beat stays valid and unchanged until ``tready``,
  ``tkeep`` is 0xFF before ``tlast`` and ``tuser`` is constant within a frame;
* ``tvalid`` is low while ``rst_n`` is low (an AXI4-Stream rule);
* no AXI4-Lite ready or response is high while ``rst_n`` is low or at the first
  three edges after it rises, and a response held by the master does not
  change.

Edges of ``clk`` are numbered from one, and a handshake takes the number of
the edge that samples its valid and ready high. A read meets a write in the
same cycle when its ``ar`` edge equals the later of the write's ``aw`` and
``w`` edges. For example, a write with ``aw`` at edge 120 and ``w`` at edge
122 meets a read with ``ar`` at edge 122, and a read with ``ar`` at edge 123
executes after it.

A test passes when every check ran and none failed. A watchdog ends a test that
hangs.

Tests
-----

.. list-table::
   :header-rows: 1
   :widths: 18 58 24

   * - Test
     - What it does and checks
     - Covers
   * - ``sys_regs``
     - Reset value of every register, counter and port-domain setting. Three
       rounds of random writes with random strobes, then all ones and all
       zeros, each read back against the field masks. RO writes are ignored
       with OKAY, WO registers read zero, a write with ``wstrb[0]`` low leaves
       the port-domain window unchanged. 45 unmapped, unaligned and
       out-of-range addresses give SLVERR, zero data and no effect. In each
       unit window, whole-word and empty-strobe writes get OKAY, other strobes
       SLVERR, and reads are answered (the data of the stand-in units is not
       checked). ``CNT_CTRL.BUSY`` after reset and after ``CLEAR``
     - Interface: Register access, Registers, Port-domain settings, Unit
       register windows
   * - ``sys_regs_randinit``
     - The same from a random initial state of ``wc_gptp``
     - Random initial state
   * - ``sys_axil``, ``sys_axil_randinit``
     - 1,000 writes and 1,000 reads at once with back-pressure on every
       channel, on flop registers, the port-domain window, ``LCLK_LOAD`` and
       unmapped addresses. Every read is checked against the writes that
       executed before it, with the same-cycle rule for flop registers and the
       port-domain rule for the window. Response latency is two edges after the
       handshake for a flop register and five for a counter. Same-cycle cases
       must occur at least once for each kind
     - Register access, Requests that meet
   * - ``sys_lclk``
     - Load while every port is disabled and a snapshot across a second
       rollover. Snapshots at four increments advance by the cycle count times
       the increment within 1 ns. ``LCLK_LOAD`` is refused with SLVERR while
       any ``PORT_ENABLE`` bit is set and needs ``wstrb[0]`` and bit 0.
       ``LCLK_SNAP`` against a read of ``LCLK_NS``. A read in the cycle of
       the write returns the previous snapshot and a later one the new
       snapshot, and both cases must occur
     - Registers (LocalClock), Requests that meet
   * - ``sys_counters``
     - A Pdelay_Req on each port is answered with Pdelay_Resp and its
       follow-up and counted. A bad FCS and an unhandled messageType are
       counted with their reason in ``LAST_DISCARD``, and a foreign frame is
       not. All 253 counters are compared. ``COUNTER_CLR`` returns and clears,
       ``CNT_CTRL.CLEAR`` clears every counter and keeps ``LAST_DISCARD``
     - Counters
   * - ``sys_reset_core``
     - Core reset with frames arriving on every port, frames passing every
       shim, AXI4-Lite accesses in flight and one stream frame held by the MAC.
       A read and a write presented in the first cycle after the reset are
       accepted no earlier than the fourth edge (the read at the fourth), with
       the right data. Every register and counter is back at its reset value
       and no frame from before the reset is counted. The held port's next frame
       is a new, complete frame
     - Clocks and resets (``rst_n``), receive and transmit halves
   * - ``sys_reset_gmii_rx``, ``sys_reset_xgmii_rx``
     - Receive reset of one random port with a long frame in progress and
       traffic on the other nine. The port leaves ``PORT_UP`` and the others
       stay. Registers and counters are kept, the frame in progress and a frame
       during the reset are lost. A frame starting in the first cycle after the
       release is taken only if its start is sampled after the sixth edge. The
       held stream frame runs to ``tlast`` and the next one is separate. Each
       of the other ports carries traffic and every count matches it
     - Clocks and resets (receive half), Port units: Resets
   * - ``sys_reset_gmii_tx``, ``sys_reset_xgmii_tx``
     - Transmit reset of one random port with a long frame passing the shim.
       The frame is marked bad from the reset to its end and not before, a
       frame inside the reset is marked whole, a frame starting in the first
       cycle after the release is marked whole or not at all, and the next
       frame is clean. Port, stream and count checks as for the receive reset
     - Clocks and resets (transmit half), Port units: Resets
   * - ``sys_link``
     - ``PORT_UP`` for random ``link_up`` and ``PORT_ENABLE``, and against each
       port half in reset. A read executing up to two cycles after a
       ``link_up`` change sees the old level and one six or more after sees the
       new one. Roles stay disabled without asCapable
     - Clocks and resets (port up), Port roles
   * - ``sys_roles``
     - Two ports (one GMII, one XGMII) become asCapable through the
       peer-delay responder, and the peers send Signaling with the
       gPTP-capable TLV in domain numbers 0 and 1 but not 2. ``ROLE_D``
       follows ``DESIRED_ROLE``, ``EXT_PORT_CFG`` and ``DOMAIN_ENABLE``, a
       BMCA domain has every capable port master, domain 2 stays disabled,
       and every role is disabled after link down or with ``PORT_ENABLE``
       cleared. ``IRQ_STATUS`` causes 1, 2, 10 and 11, W1C of one bit, and
       ``irq`` from ``IRQ_ENABLE``
     - Port roles, Interrupts
   * - ``sys_discards``
     - Domain 0 under external configuration with a slave port and a GMII and
       an XGMII master port. Each rule of the receive dispatch is broken by
       one frame (FCS, receive error, versionPTP, sdoId, messageType,
       messageLength against the frame and against the minimum, path-trace
       length, domain, own clockIdentity, a port that is down), then the
       pairing cases: a Sync from a master port, a Follow_Up early, duplicated
       and late, a replaced Sync, the Follow_Up timeout and the Sync receipt
       timeout. A paired Sync reaches both master ports with its Follow_Up.
       A gPTP frame from the MAC that the engine never built is a report with
       no record. After each, ``LAST_DISCARD`` holds the port, messageType and
       reason and the discard counter has moved by exactly one
     - Receive dispatch: Validation order, Sync relay: Pairing, Timeouts,
       Transmit side: Report matching, Counters
   * - ``sys_pdelay_faults``
     - A Pdelay_Resp and a Pdelay_Resp_Follow_Up that match nothing, a peer
       that answers twice until the initiator stops and asCapable falls, a
       silent peer, a peer without follow-up, a Pdelay_Req dropped by the MAC,
       a link delay above ``MLD_THRESHOLD``, and the gPTP-capable receipt
       timeout of a neighbor that never signals, each read back from
       ``LAST_DISCARD``, the counters and ``IRQ_STATUS``
     - Peer delay: Matching responses, asCapableAcrossDomains, Multiple
       responses, Best master selection: Signaling and neighbor detection
   * - ``sys_bmca``
     - One port walks all twelve changes between the four roles under
       external configuration. Under the BMCA, Announces with a path loop,
       stepsRemoved 255, on a port that is not asCapable, and a Signaling
       without the TLV are discarded. A better grandmaster behind two ports
       makes one slave and one passive, Announce receipt timeouts and a still
       better grandmaster move the roles on, and link down disables a port.
       Master ports send Announce behind a slave port whose Announces
       refresh the path, and as grandmaster
     - Best master selection: Domain update, Announce receive, Info states,
       Announce transmit
   * - ``sys_bmca_burst``
     - 48 Announces back to back on the XGMII port while priority writes keep
       the BMCA unit busy with domain updates. Every frame is counted once,
       as received or discarded, and a receive FIFO overflow, when one
       occurs, shows in ``LAST_DISCARD`` and ``IRQ_STATUS``
     - Receive dispatch: Drain, Counter events, Counters
   * - ``sys_onestep``
     - One-step relay from the slave port to a GMII and an XGMII master port,
       leaving the XGMII port in lane 0 and lane 4, with its correction
       against the residence at the pins, also across a second of LocalClock.
       ``EGRESS_LATENCY`` of a one-step port keeps its value. A two-step
       relay on one-step ports behind a MAC frame, a one-step Sync from the MAC with
       no slot, which falls back, is counted at 240 + p and finds no record,
       and a core reset with a one-step Sync held in both MACs, which then
       leaves with the two-step fallback
     - Sync relay: One-step transmit, Port units: Flags byte, Resets,
       Egress latency of a one-step port
   * - ``sys_onestep_mismatch``
     - A one-step Sync that the MAC sends with messageLength 16 leaves marked
       bad and is counted with ``RSN_ONESTEP_MISMATCH``
     - Port units: Flags byte, Reports
   * - ``sys_windows``
     - Every field of the servo, domain clock and time I/O windows written
       and read back, unused offsets, the strobe rule and an unaligned
       address. A servo command read back as the anchor of its domain, with
       ``STEP_COUNT``, the step counter, ``IRQ_STEP`` and ``LAST_DISCARD``
       unchanged. An event dropped without a domain clock and one stamped in
       domain time. A core reset with a window write in flight and a read in
       the first cycle after it: the servo register file keeps its words and
       every other window register is back at its reset value
     - Unit register windows, Domain clocks: Registers, Time I/O: Registers,
       Event capture
   * - ``sys_relay_next``
     - Domain 0 with slave port 9 and master ports 0 to 8. Fourteen paired
       Syncs, each next Sync ending 70 to 400 ns after the Follow_Up before
       it. Then the relay of a Sync held in port 0's MAC until the next Sync
       has reached that MAC, and until it has paired. Every port sends each
       Sync once, and each Sync that left two-step gets exactly one Follow_Up,
       matched by sequenceId, with its correction against the residence at the
       pins. No Follow_Up is discarded, and ``IRQ_FUP_REFUSED`` and
       ``IRQ_NO_RECORD`` stay clear
     - Sync relay: Consecutive Syncs, Relay records, Interface: Requests that
       meet
   * - ``sys_relay_close``
     - Two Syncs ending 10.5 to 12.5 XGMII words apart, in eight lane and gap
       combinations, then the Follow_Up of the second. Each master port sends
       at most two Syncs, its last one gets exactly one Follow_Up and an
       earlier one none, no Follow_Up is discarded and ``IRQ_FUP_REFUSED``
       stays clear
     - Sync relay: Pairing, Transmit side: Requests
   * - ``sys_relay_timeout``
     - syncReceiptTimeout 2 at 2^-12 s. Each one-step Sync ends around the
       receipt deadline of the one before. Probe rounds measure when
       ``IRQ_SYNC_TIMEOUT`` comes after the tick, and ten test rounds place the
       Sync 38 cycles before to 6 after it. Every Sync is relayed once on every
       master port with its Follow_Up, whichever comes first
     - Sync relay: Timeouts and state changes
   * - ``sys_relay_stress``
     - Domain 0 with a GMII or an XGMII slave port, drawn by the seed, and
       every other port master. Eighty rounds of two to four two-step Syncs,
       back to back or 60 ns to 4 us apart, each Follow_Up 0 to 5 us after
       its Sync and often after the next one. In half of the rounds some
       master ports hold ``tready`` low for up to 8 us or send a 1518-byte
       frame. No master port sends an upstream Sync twice or out of order,
       and each one it does not send is counted as replaced. Each Sync that
       left two-step gets exactly one Follow_Up with its sequenceId, domain,
       TLV, the origin of its own upstream Sync and its correction against
       the residence at the pins, unless its upstream Sync was replaced
       before its Follow_Up. The slave port counts every frame, and each
       replaced Sync and its late Follow_Up as discards. A round with a
       receive overflow on the slave port is judged by what was received
     - Sync relay: Pairing, Consecutive Syncs, Transmit side: Replacement and
       withdrawal, Receive dispatch: Drain, Interface: Counters
   * - ``sys_gm_change``
     - Domain 0 under the BMCA with one-step transmit on every port. A
       one-step Sync from grandmaster A on port 0 while port 1's MAC holds a
       1518-byte frame, and the Announce of a better grandmaster on port 1
       ending 70 to 100 ns after it, then A on XGMII port 9 and the Announce on
       port 7 ending 50 to 140 ns after it (three points each). Every Sync
       that leaves is one-step with its correction against the residence at
       the pins, or two-step with its Follow_Up, and the port that leaves the
       master role sends or counts its Sync at most once
     - Transmit side: Replacement and withdrawal, One-step Sync, Best master
       selection
   * - ``sys_onestep_roles``
     - Domain 0 under the BMCA with one-step transmit on every port and 40
       random rounds. Grandmaster A behind a random port sends a one-step
       Sync, and a better grandmaster on another port, or A again worse than
       this system or better, is announced ending 10 ns to 3 us before or
       after it. Some rounds add a second Sync of A once the roles have
       settled. Random ports get a 1518-byte frame, a held or slowed stream
       or a held MAC queue, and in half of the rounds with a new grandmaster
       its port has both frame-buffer slots held by Pdelay frames. No Sync
       leaves A's port, and none is relayed when A's port left the slave role
       at least 1 us before the Sync ended. Every Sync leaves each port at
       most once, a port that stayed master sends it or counts it withdrawn,
       and the port that left the master role never sends it from full slots
       and counts it once when the Announce came 1.5 us or more after it.
       Two-step Syncs get exactly one Follow_Up and one-step Syncs none, with
       the correction against the residence at the pins. Two GMII ports that
       send one Sync one-step differ in correction by their SFD times within
       two counts. A lone withdrawal shows ``RSN_REPLACED`` in
       ``LAST_DISCARD``
     - Transmit side: Replacement and withdrawal, One-step Sync; Sync relay:
       Pairing; Best master selection
   * - ``sys_path_wait``
     - Announce every 2^-12 s on four ports. Five times a better grandmaster
       with one to four path entries is announced on the other of ports 1 and
       2, its first Announce ending near port 0's Announce tick and its second
       2 us later. Every Announce on every stream carries its grandmaster's
       path and our clockIdentity with the matching messageLength, and every
       master port sends the new path within two intervals
     - Best master selection: Path trace
   * - ``sys_fallback_clear``
     - ``CNT_CTRL.CLEAR``, then 0 to 100 ns later seven back-to-back one-step
       Syncs from port 9's MAC with no slot loaded. All seven leave with the
       fallback and counter 249 reads 7
     - Interface: Counters
   * - ``sys_trigger_write``
     - Domain 0 set by ``COMMAND``, trigger 0 with period 11 us and width
       0.5 us. ``TRIG_START_NS`` moved 3 us later 100 and 130 cycles after a
       falling edge, and ``TRIG_PERIOD`` set to 13 us 90 cycles after one. The
       next edge lies on the new schedule, at or after the domain time of the
       write and within a period of the recompute, and the edge after the last
       write follows one period later
     - Time I/O: Registers, Edge computation
   * - ``sys_fup_stall``
     - Domains 0, 1 and 2 with slave port 0 and master ports 1 to 9,
       neighbors signaling gPTP-capable in domains 1 and 2, and the Follow_Up
       timeout at -11 (``TIMEOUTS[23:16]``). Port 8's MAC holds its frames
       while two Syncs of each domain pair, then sends, and its ``tready``
       falls after the second Sync of domain 0 (B). The second Sync of each
       domain waits for the Follow_Up room until the first one's Follow_Up
       is requested, so A's Follow_Up leaves ahead of B. During the stall
       the slots hold the Follow_Up of domain 1 and the second Sync of
       domain 1 or a Pdelay_Resp, B's Follow_Up and that of domain 2 wait as
       flags, Sync C of domain 0 pairs and waits for a slot, and the second
       Sync of domain 2 is replaced by a newer one.
       Ports 1 to 7 and 9 must send every Follow_Up within 5 us of the
       upstream one, and port 8 each of its own after the stall, all with
       the origin, correction and TLV fields of their upstream Syncs. Five
       rounds stall for 30 us with the Pdelay_Resp due 60 ns before to 60 ns
       after B's ``tlast``, and a last round stalls for 1.5 Follow_Up
       timeouts. A round reaches the case when B's Follow_Up is owed as
       ``tready`` falls, a frame waits on the stream, C pairs during the
       stall after B has left the line, and neither of the first two frames
       after the stall is a Sync or Follow_Up of domain 0. The test fails
       unless the long round and one short round reached it
     - Sync relay: Meeting requests, Transmit side: Replacement and
       withdrawal, Follow_Up room, Interface: Requests that meet
   * - ``sys_relay_late``, ``sys_relay_late_replace``
     - Domain 0, two-step, port 9's MAC holding its frames from Sync A until
       0.5 to 2.5 us after the Follow_Up of Sync C, with Sync B between them
       paired, or lost upstream and replaced by C. Four rounds. Ports 1 to 8
       send A, B and C, each paired one with its Follow_Up. Port 9 sends A
       and C, each with its own Follow_Up and values, and counts B's Sync as
       replaced, since it waited for A's record. No Follow_Up is discarded and no interrupt of a refused
       Follow_Up, a report without record or a receipt timeout is raised
     - Sync relay: Consecutive Syncs, Transmit side: Replacement and
       withdrawal, Interface: Requests that meet
   * - ``sys_relay_tlv``
     - Domain 0, two-step, port 9's MAC holding Sync A until 0.2 to 2.2 us
       after Sync B has paired with a Follow_Up whose gmTimeBaseIndicator,
       lastGmPhaseChange and scaledLastGmFreqChange each differ from A's.
       Four rounds. Port 9's Follow_Up of A must carry A's three fields, and
       every other Follow_Up those of its own upstream Sync
     - Sync relay: Follow_Up computation, Transmit side: Frames
   * - ``sys_late_cpl_fup``
     - Domain 0, two-step. Port 9's MAC takes every frame at once and holds
       the completion of the Follow_Up of Sync A while Syncs B, C and D of the
       domain pair, 4 to 5 us apart, then gives it 3 to 6 us after D paired.
       Four rounds. Every Sync that left port 9 with twoStepFlag set must get
       exactly one Follow_Up after it, with its own values and in Sync order.
       No Follow_Up is refused and ``IRQ_FUP_REFUSED`` stays clear. Ports 1 to
       8 get every Sync within 1.5 us and its Follow_Up promptly
     - Transmit side: Follow_Up room, Interface: Requests that meet
   * - ``sys_late_cpl_domains``
     - Domains 0, 1 and 2, two-step, port 9 holding one Follow_Up completion
       in each domain as above while Syncs A to D of each domain pair, then
       Sync E of domain 0, and the completions given 30 us after E's
       Follow_Up. E must leave ports 1 to 8 within 1.5 us of its SFD and
       their Follow_Ups of E must follow promptly. Port 9 then sends every
       Follow_Up it owes, in order and none refused
     - Transmit side: Follow_Up room, Sync relay: Follow_Ups owed
   * - ``sys_late_cpl_random``
     - One to three domains, completions on port 9 held for 5 to 60 us at
       random, random upstream timing and about one upstream Follow_Up in
       eight lost. Every two-step Sync whose relay was not abandoned must get
       exactly one Follow_Up in order with its values, none refused, and the
       other ports must not wait
     - Transmit side: Follow_Up room

The relay corrections of ``sys_discards`` and ``sys_onestep`` are checked
against the residence measured at the pins within 400 ns of LocalClock. Both
LocalClock and the peer run 7 or 14 times faster than the simulation, so one
line cycle of the testbench's timestamp points is 50 to 120 ns of LocalClock.
The check catches a missing residence, a sign error or a second lost at the
rollover. The per-nanosecond accuracy of the correction is checked in the
sync unit tests and the chain tests.

Coverage of the system list
---------------------------

``TEST_LIST=dv/system/tests.list JOBS=2 make coverage`` measured the system
list alone under Verilator, with the cover points bound in. 32 of its 33 runs
passed (``sys_onestep_mismatch`` is a known issue), and the build and runs
took 3,198 CPU seconds, of which the build took 2,224.

.. list-table::
   :header-rows: 1

   * - System list
     - Lines
     - Branches
     - Cover point bins
   * - before the discard, fault, role, one-step and window tests
     - 5248/6960 (75.4%)
     - 1979/3198 (61.9%)
     - 14 of 52
   * - with them
     - 6523/7298 (89.4%)
     - 2713/3348 (81.0%)
     - 47 of 52

The bins still missing were ``busy``, ``dropped`` and ``fallback`` of
``discard_cg``, which no unit counts as a discard that reaches
``LAST_DISCARD``, ``onestep_mismatch``, whose count the design did not make
yet, and ``rollover``. The rollover relay of ``sys_onestep`` was then changed
so that the relayed Sync carries its received sequenceId, which the cover
point needs to pair the two, and that change was not measured. In the
simulator the seven system tests added here took 132 CPU seconds in ``make
test`` on a machine with a load average near 40, between 4
(``sys_windows``) and 38 (``sys_pdelay_faults``) each. The load moves these
figures by up to half.

Building in Verilator
---------------------

The same file list builds in Verilator, for coverage and as a second
simulator:

.. code-block:: sh

   verilator --binary --timing --assert -Wno-fatal -f dv/system/tb.f \
     --top-module tb_system -Mdir build/vl
   build/vl/Vtb_system +TEST=regs +verilator+seed+1

Verilator inlines every task into its caller and compiles each process as a
C++ coroutine. Three rules keep that build to minutes and the results the same
in both simulators:

* the AXI4-Lite pins are driven only by the master's own write and read
  processes. A test hands a request to them and waits for the result, so no
  nonblocking assignment is copied into the test code. With those copies the
  Verilator front end did not finish;
* every test runs in a fork of its own and is called from one place, so it
  becomes a separate coroutine in C++. One coroutine holding every test
  took about four times as long to compile;
* background traffic and the peer-delay responder run as one process per
  port from a generate loop. Verilator gave the copies of a task forked in a
  loop one shared argument when the task waits on an expression of it or
  forks again, which sent the traffic of every port to the last one.

Note that Verilator stops at the first ``$error``, where the project
simulator runs on and counts the failures.
