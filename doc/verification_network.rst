Network verification
====================

The network testbench (``dv/net``) checks what only shows between several
systems: the best master selection, the path trace, neighbor detection, four
domains at once, and the time that reaches the pins after a chain of hops. It
builds up to four ``wc_gptp`` instances, each in the ``wc_dut_harness`` of the
top-level testbench with its own oscillator, ten MACs and register master, and
up to four ideal-time nodes (``wc_node``, GMII). A test wires them at run time:
every port of an instance is cabled to a port of another instance, to a node,
or left with its link down. Cables are ``wc_link`` instances with a delay of
5 to 500 ns drawn per test, and up to 2 ns more in one direction. No
link-delay measurement can see that asymmetry, so it offsets the time of each
hop by up to 1 ns, which the per-hop figures include.

As in the top-level testbench, nothing inside the design is read, with one
exception for the servo model described below. Expected values come from the
models in ``dv/model``.

Models
------

``wc_model_bmca_pkg`` is the BMCA of IEEE 802.1AS-2020 clause 10 for a whole
network, as the BMCA page of this specification restates it: priority vectors
compared as one number, the system, port, path, grandmaster and master vectors,
role selection, stepsRemoved, the path trace with its capacity of 128 entries,
the capability of a port in a domain (up and asCapable, domain enabled, and the
gPTP-capable TLV from the neighbor for a domain number other than 0), and
external port configuration. Each instance and node is a system. The model
passes Announces from every master port to its neighbor, qualifies them
(own clock, path-trace loop, stepsRemoved), and reselects every domain of every
system until nothing changes. The settled state gives the role of every port,
the Announce each master port must send and the path trace in it.

``servo_model.py`` is the PI loop of the domain-clock page in NumPy float64,
with times taken relative to the first sample so that they keep picosecond
resolution. It reads a log of samples and updates and compares every update
with the tolerances that page gives (step decision, rate within 2 units of
2^-41, ``Ad'`` within 1 ns, the time-bus increment, and the lock level read
from ``STATUS``, with lock cleared while the servo's ``gm_self`` input is
high). Updates that follow no sample are checked as re-anchors that
continue the line, or adopted when they are software sets. ``servo_model.py
selftest`` runs the model against a simulated clock 40 ppm fast, checks that it
steps once and locks, computes the closed-loop poles of the gains the tests use
with SciPy, and shows that a flipped proportional sign is caught.

The samples and updates are internal to the design, so the time tests bind
``wc_net_servo_probe`` to ``wc_servo`` (file list ``dv/net/tb_servo.f``). The
probe connects only to unit ports listed in the unit interfaces page (``regs``,
``now``, the sample, the update, the counter events and ``gm_self``) and writes
each sample, each applied update, each ``RSN_BUSY`` event and each change of
``gm_self`` to the log. It also asserts
that every applied update without ``step`` starts its new line at or above the
old line at ``T``, so that no domain clock moves backward except by a step.
A copy of the testbench that forced the domain time of one such update 2 ns
low, run on ``net_events``, fired it with a reported step back of 2.000 ns.

``wc_model_time_pkg`` holds the domain clocks as the domain-clock page defines
them, ``D(t) = Ad + (t - Al) + round((t - Al) x Ar / 2^41)`` in 128-bit
integers, with the anchors and LocalClock that the probe passes it in every
cycle. From them it gives the cycle in which a pulse edge must appear (the first
whose ``now`` reaches the edge, with 0.02 ns of slack), the time-bus value of
every cycle and the timestamp of an event. Edges within 10 us plus two periods
after a step are not held to their cycle, as the time I/O page allows.

``wc_net_vclk_probe``, bound to ``wc_vclk`` in the same file list, keeps the
running copy of the time-bus domain as the domain-clock page defines it, with
40 fraction bits. A step or a change of domain reloads it with ``{Ad',
24'h0}``. Every other update of its domain gives it the increment of the new
rate, computed from ``regs.lclk_increment`` and the update's rate, and a trim
from the copy cut to 16 bits against ``Ad'``, added from the second cycle
after the update. In every cycle in which ``bus_valid`` is high, ``bus_time``
must equal this copy cut to 16 bits within one unit of 2^-16 ns, which only
leaves room for the cycle in which the trim joins the increment. ``bus_valid``
must be high exactly while the copy holds the selected domain, except in the
three cycles after a reload. The time tests read the trim back from the
domain-clock ``STATUS`` every 25 us (every 50 us in holdover) and compare it
with the model's trim for the last update. A read within four cycles of an
update is not compared, and neither is one after a reload, for which the page
gives no trim.

Time at the pins is also measured against the grandmaster's ideal time, which
every node shares. Each rising edge of ``pps_out`` and ``trigger_out`` must be the
next point of its schedule ``S + kP``, its pulse must be ``W`` wide within
3 ns, and its instant against the ideal time is the time error. The time bus is
sampled every 512 core cycles while ``time_valid`` is high and compared with
the ideal time at the core edge that loaded it. Every port's latency registers
hold the path latencies of the ports page (25.111 ns on GMII and 13.911 ns on
XGMII), as in the top-level testbench, and the nodes take their timestamps at
the same point as the ports.

Frame checks
------------

Every frame an instance sends is decoded. After the model has settled, every
Announce must come from a port the model makes master and carry the model's
grandmaster, stepsRemoved and path trace, flags 0x0008, currentUtcOffset 0,
timeSource 0xA0 and a sequenceId one to four above the last on that port and
domain (a request replaced before it was sent leaves a gap).
Every Signaling message must carry the gPTP-capable TLV with a target of all
ones. A Sync may leave only a master port of a BMCA domain, and every Follow_Up
must follow the Sync of its sequenceId on the same port and domain. Every
emitted gPTP frame, and the first 40 Announce and Signaling frames of the
nodes, go to ``check_pcap.py``, which checks tshark's decode and, for Announce,
the grandmaster fields, stepsRemoved, the path-trace length and its last entry
(tshark's JSON keeps the last of the repeated entries).

Tests
-----

Log intervals are -12 (244 us) for Sync, Announce, Signaling and Pdelay_Req.
A millisecond of a two-instance network costs 150 to 650 CPU seconds, the
most while the instances come up and lock. Every test has a long form in
``dv/net/tests_long.list`` (``make test-net``) and a short form, which makes
the same checks over fewer Syncs or a shorter window. The short forms run in
the suites described below, and those of the tests without a suite run one
test a run, named with ``_short``. The lengths are plusargs whose defaults are
the long form's figures:

.. list-table::
   :header-rows: 1
   :widths: 16 50 17 17

   * - Plusarg
     - Sets
     - Long form
     - Short form
   * - ``+syncs``
     - Syncs of the grandmaster before the checks in ``net_two_gm``,
       ``net_gm_loss``, ``net_ring`` and ``net_mixed``, and rounds of four
       Syncs in ``net_dr1`` and ``net_four_domains`` (half of them behind
       maximum-size frames). In ``net_gm_loss`` the domain-1 Syncs sent
       during the change are three times ``+syncs`` (12 in the long form).
       The relay checks count what was sent.
     - 6, 6, 6, 5, 16, 12
     - 3, 3, 3, 3, 4, 4
   * - ``+settle_us``
     - Wait from the model's settling to the first role check, in the BMCA
       tests. The waits after a change in the middle of a test stay.
     - 0.5 ms (``net_dr1``), 2 ms (``net_neighbor``, ``net_four_domains``),
       1.5 ms (the others)
     - 1 ms in ``net_two_gm``, ``net_gm_loss``, ``net_mixed``,
       ``net_neighbor``, ``net_path_trace`` and ``net_path_capacity``
   * - ``+window_us``
     - Measuring window: time error in ``net_lock2``, holdover in
       ``net_holdover``, relock in ``net_step``, origination in
       ``net_origin``, the first window of ``net_pulses`` (its last is half
       as long), and the rate reads of ``net_rate_limit`` (one per 122 us).
       The floors on trigger edges follow the window: W/100 - 5 edges of
       100 us in a window of W us, W/50 - 10 edges of 50 us in
       ``net_pulses``, and half of the rate reads at the limit.
     - 1.5, 2, 1.5, 2, 2 and 4.9 ms
     - 0.5, 1, 0.5, 1, 1 and 3.7 ms
   * - ``+second_at_us``
     - Grandmaster second, whose PPS edge every instance must show, in
       ``net_lock2`` and ``net_pulses``
     - 3 ms, 5 ms
     - 2.4 ms, 2.7 ms

``net_events`` has only one form, because its lock is nearly all of it. The
short form of ``net_time_error`` is ``net_lock2_short``, the same test with two
instances; ``make test-time`` runs the four. ``net_origin_onestep`` runs in
``make test-net`` only. It passed on an earlier design with one-step transmit
(seed 1, 761 checks, B's trigger edges within 2.30 ns of A's, 408 frames
decoded by tshark, 1,787 CPU seconds).

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Test
     - Stimulus and checks
   * - ``net_bmca_model``
     - The BMCA model alone against cases worked by hand: a line with its
       stepsRemoved and path trace, two grandmasters and the loss of the better
       one, a ring with its passive port and without a grandmaster, loop and
       stepsRemoved rejection, the 128-entry capacity, domain 1 without the
       gPTP-capable TLV, and external configuration.
   * - ``net_dr1``
     - DR-1. Four nodes are the grandmasters of domains 0 to 3 on ports 0 to 3
       of A, every domain under external configuration with A's port 4 (1G) as
       master towards B. Sixteen rounds of four Syncs sent together, the second
       half behind maximum-size frames on A's port 4. Every Sync and Follow_Up
       of every domain leaves A and reaches B in order, and A counts no discard
       and exactly the sent frames. Also run from random initial state.
   * - ``net_two_gm``
     - Two grandmaster nodes (priority1 100 and 120) on A, B behind A, a plain
       end station on B. Roles of A and B against the model, every Announce
       with its path trace, Syncs relayed.
   * - ``net_gm_loss``
     - As ``net_two_gm``, then the better grandmaster falls silent. After the
       announce receipt timeout the other one wins, the roles follow the model,
       both instances raise the grandmaster change cause, and domain 1, under
       external configuration with its own grandmaster, loses no Sync during
       the change. The new grandmaster's domain-0 Syncs are then relayed with
       their Follow_Ups on every master port.
   * - ``net_ring``
     - Three instances in a ring under one grandmaster. One port is passive,
       and no Sync or Announce leaves a port that is not master.
   * - ``net_path_trace``
     - DR-9. A node's Announce with 100 entries reaches B with 101 and leaves B
       with 102. Entry 100 set to A's clockIdentity is rejected (counted
       discard, roles without that grandmaster).
   * - ``net_path_capacity``
     - DR-9 at the bank capacity. A path of 127 entries leaves A with 128 and
       B without the path-trace TLV. A path of 128 entries leaves A without the
       TLV and B with itself alone. A loop at entry 150 of a 160-entry path,
       past the capacity, is still rejected.
   * - ``net_neighbor``
     - A neighbor that sends the gPTP-capable TLV in domain 0 only, and a
       neighbor that sends nothing. Roles of domains 0 and 1 against the model,
       and the gPTP-capable receipt timeout of domain 1 counted once on the
       first neighbor's port and never on the port to B.
   * - ``net_four_domains``
     - Four grandmasters, one per domain, on ports 0 to 3 of A, and two cables
       from A to B (1G and 10G). Roles of all four domains, and twelve rounds
       of every domain's Syncs relayed with their Follow_Ups in order, the
       last six behind maximum-size frames on A's 1G port (DR-1 under the
       BMCA). B takes every one on both cables and A counts no discard.
   * - ``net_mixed``
     - Domain 0 under the BMCA and domain 1 under external configuration, side
       by side.
   * - ``net_lock2``
     - Grandmaster node, A and B on domain 0 with background traffic on every
       port. Both lock, then 1.5 ms of time bus, PPS and trigger edges at the
       pins against the grandmaster, and the servo model on every update. The
       window runs on past the grandmaster's second if it ends before, and
       every instance must show its PPS edge and 100 time-bus samples. The
       trim is read every 25 us, and every instance must show four trim
       checks and ten trim reads.
   * - ``net_time_error``
     - The same with four instances (one 10G hop), oscillators alternating near
       +50 and -50 ppm, for 8 ms. The last instance stays within 40 ns and no
       hop adds more than 10 ns to the worst error of the one before.
   * - ``net_holdover``
     - The grandmaster stops. Holdover and the lock change are raised,
       ``time_valid`` falls, the pulse edges stay within 40 ns for 2 ms, and
       the time bus follows the formula and the running copy throughout, and
       the trim of the last update holds. When it returns, the instances lock again without a step.
   * - ``net_step``
     - The grandmaster jumps 4 us forward and back. Each instance steps twice,
       counts both in block counter 250, raises ``IRQ_STEP``, loses and
       repeats no edge, and locks again within 40 ns.
   * - ``net_rate_limit``
     - B is 60 ppm off with a rate limit of 10 ppm and a step threshold of
       100 ns. Its anchor rate never exceeds the limit and sits at it, and B
       steps at least once during the 4.9 ms of reads.
   * - ``net_pulses``
     - One instance locked to four grandmasters, one per domain, with PPS and
       two triggers in every domain across servo updates, and the time bus
       moved to each domain in turn with ``TIME_BUS_DOMAIN``. A software step of
       domain 2 forward by less than a period (then back through the servo)
       loses and repeats no edge, and a step of domain 3 larger than the periods
       realigns its schedule.
   * - ``net_events``
     - Events on each pin and on all four in one cycle, against the time bus at
       the capturing edge, by the domain-clock model; 68 events into the
       64-entry FIFO (four dropped, ``EVT_DROPPED``, block counter 251,
       ``IRQ_EVENT_OVERFLOW``); the empty read.
   * - ``net_origin``
     - A and B lock to the grandmaster node, with an end station behind B.
       Then A's slave port is disabled by external configuration, so A becomes
       grandmaster of domain 0 on its last rate and originates the domain's
       Syncs, which B relays. B stays locked without a step and its trigger
       edges follow A's within 10 ns, A's ``time_valid`` stays high, and A's
       time bus follows the formula.
   * - ``net_origin_onestep``
     - The same with ``ONE_STEP_ENABLE`` set on the master ports of A and B:
       one-step Syncs (76 bytes, no Follow_Up) from A and B.

Suites
------

A short form run alone spends most of its CPU time on bring-up: asCapable at
the second Pdelay exchange, the model's settling and the servo lock take 1 to
2 ms of network time and 700 to 1,000 CPU seconds. The short forms' checks
therefore run as suites.
A suite run brings one topology up once and then makes the checks of several
tests in turn, each test as a case of the run. A failed check counts only
against its own case, and the log gives each verdict on a line of its own:

::

   CASE PASS net_events
   CASE FAIL net_step instance 1 took 1 steps for two jumps

The first failed check of the case is its reason. ``dv/run_tests.sh`` counts
every such line as an entry of its own, beside the run, and matches a failed
case against ``dv/known_issues.list`` by the case's name or the run's. The
CPU seconds stay on the run's line. The run itself passes only when the
simulator exits 0 and the log says ``TEST PASSED``, which takes the bring-up,
the checks made between cases and the decode of the frames sent between cases.
The test list names every case of a run (``cases=``), and a named case that
has no verdict in the log has failed, so a run that crashes or hits the cycle
watchdog never shows fewer cases. The runner passes the names on as
``+cases=``, which also picks a part of a suite for a run of its own.

At its end, a case makes the checks that a test's end makes, over the case's
own time: no MAC BFM protocol error and no register access with an error
response, tshark's decode of every frame sent during the case, no domain clock
moved backward without a step, the time bus on the running copy, and the servo
model over the log so far. The servo model reads the whole log, so a mismatch
also fails every later case of the run.

The cases run in an order in which the disturbance of one case (a step, a
grandmaster loss) has ended before the next case starts, and a case that needs
a locked network waits for the lock as its first check. Two cases that touch
different instances can run side by side. Each failed check then goes to the
case of its instance.

``net_servo`` has grandmaster node 0 on A's port 0, A's port 1 cabled to B's
port 0 (domain 0, external configuration) and B's port 1 cabled back to A's
port 5, which external configuration keeps disabled in domain 0. B therefore
has a master port with a peer, as the end station gives it in the short form
of ``net_origin``. Nodes 1 to 3 are the grandmasters of domains 1 to 3 on A's
ports 2 to 4. A runs near +50 ppm and B at -60 ppm. The loop is cabled only
when ``net_origin`` is picked, and nodes 1 to 3 only when ``net_pulses`` is,
because every cabled port carries background traffic during the first window.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Case
     - In the suite
   * - ``net_lock2``
     - Background traffic on every cabled port. A and B lock in domain 0,
       then a window with the grandmaster's second inside it: 1 ms with the
       second at 3.2 ms when ``net_pulses`` shares it, otherwise 0.5 ms with
       the second at 2.4 ms, as in the short form.
   * - ``net_pulses``
     - A's four domains lock in the same bring-up, and the first window is
       that of ``net_lock2``, so its PPS, trigger and time-bus figures are
       taken under background traffic, which the short form does not have,
       and its trim reads are those of ``net_lock2`` (both instances every
       25 us). Then, as in the short form, the time bus goes through domains 1
       to 3, domains 2 and 3 are stepped, and a window of 0.5 ms follows the
       relock.
   * - ``net_events``
     - As the short form, on A, with the background traffic off again.
   * - ``net_rate_limit``
     - As the short form (30 rate reads over 3.7 ms), with B at -60 ppm
       instead of +60 ppm. It reconfigures only B, so it runs beside the
       second part of ``net_pulses``, which checks only A. B's edges are not
       held to their sequence and its time bus is not sampled meanwhile, as in
       the short form. Afterwards B gets its limits back and locks again at
       the start of ``net_step``.
   * - ``net_step``
     - As the short form, with a window of 0.5 ms.
   * - ``net_holdover``
     - As the short form, with 1 ms of holdover.
   * - ``net_origin``
     - As the short form, with 1 ms of origination. It comes last, because
       A stays grandmaster.

``net_bmca`` has the topology of ``net_gm_loss``: grandmaster nodes 0 and 1
on A's ports 0 and 1, A and B on port 4, an end station on B's port 5, domain
0 under the BMCA and domain 1 under external configuration with node 1 as its
grandmaster. Settling waits are 1 ms, as in the short forms.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Case
     - In the suite
   * - ``net_two_gm``
     - Roles, Announces and three Syncs relayed in domain 0, as in the short
       form, with domain 1 configured as in ``net_gm_loss``.
   * - ``net_mixed``
     - The relay checks of the short form on the same Syncs: domain 0 under
       the BMCA and domain 1 under external configuration side by side. Node
       1 also offers itself as grandmaster of domain 0 here (priority1 120,
       not in the short form), which does not change the roles.
   * - ``net_gm_loss``
     - As the short form: node 0 falls silent, nine domain-1 Syncs during the
       change, then the new grandmaster's Syncs.
   * - ``net_path_trace``
     - As the short form, with node 1 on A's port 1 as the grandmaster whose
       path trace is lengthened and then looped, since node 0 is silent after
       ``net_gm_loss``.
   * - ``net_path_capacity``
     - As the short form, with node 1 as in ``net_path_trace``.

Where the runs go
~~~~~~~~~~~~~~~~~

``make test``, which CI runs, has room for about 1,100 CPU seconds of network
runs once the chain suites and the mutants are counted, and the suites in full
need several times that (see Results). It therefore runs the first two cases
of the servo suite, and ``make test-net-short`` runs both suites in full with
the short forms that have no suite.

.. list-table::
   :header-rows: 1
   :widths: 22 44 34

   * - Target
     - Runs
     - Tests whose checks it makes
   * - ``make test``
     - ``net_servo`` (cases ``net_lock2`` and ``net_events``),
       ``net_bmca_model``
     - ``net_lock2``, ``net_events`` and the BMCA model
   * - ``make test-net-short``
     - ``net_servo_all`` and ``net_bmca_all`` (every case), and the short
       forms of ``net_four_domains``, ``net_ring``, ``net_dr1`` (also from
       random initial state) and ``net_neighbor``
     - every short form
   * - ``make test-net``
     - the long form of every test
     - every test, ``net_origin_onestep`` included
   * - ``make test-time``
     - ``net_time_error``
     - four chained instances

The checks of ``net_two_gm``, ``net_mixed``, ``net_gm_loss``,
``net_pulses``, ``net_rate_limit``, ``net_step``,
``net_holdover``, ``net_origin``, ``net_path_trace``,
``net_path_capacity``, ``net_four_domains``, ``net_ring``, ``net_dr1`` and
``net_neighbor`` are therefore made outside CI, in ``make test-net-short`` and
``make test-net``.

Limits
------

The BMCA model gives the settled state only. Transients (the order in which
roles change, Announces sent while the network settles) are not predicted, so
Announce and Sync contents are checked only after a settling time of 1.5 to
2 ms.

Every servo update of the time-bus domain that is not a step is a trim check,
so a locked run checks one trim per Sync interval and instance. What no run
reaches is a span in which the trim shows at the pins. The rounded increment
leaves the exact line by at most 2^-41 ns a cycle, which is 5 x 10^-8 ns over
a Sync interval of 2^-12 s and 1 ns only after 2^41 cycles (81 minutes at
450 MHz). In holdover the periodic re-anchor, which is then the only check,
comes after one to four slots of 2^26 cycles (0.15 to 0.6 s), and these runs
advance 2.2 to 3.1 us of simulated time per CPU second, so a single slot would
take 13 to 19 CPU hours. The trim decisions and the copy are therefore checked
exactly by the running copy above, and the long span only by the domain-clock
unit test ``vclk_trim``. Holdover is not modeled by the servo
model, which has no view of ``gm_change`` and ``sync_timeout``. A PPS edge
comes once a simulated second, so a run shows at most one per domain, and no
test has one after a step. The triggers cover the schedule rules across
updates and steps.

Results
-------

Suites
~~~~~~

The suites were run on seed 1 on the present design, one run at a time beside
other work, with the machine's load between 25 and 45 on its eight cores. CPU
time is the simulator's as the test script reports it, and the figures after
a case are the simulator's own CPU seconds, which the suite prints as each
case closes. A loaded machine raises the CPU seconds of the same run by up to
a third, so figures taken on different days compare only roughly. Before the
suites, ``make test`` ran ``net_lock2_short`` alone (1,646 CPU seconds), and
the sixteen short forms took about 15,000 CPU seconds together.

.. list-table::
   :header-rows: 1
   :widths: 22 14 64

   * - Run
     - CPU s
     - Result
   * - ``net_servo`` (``make test``)
     - 1,090
     - passed, 530 checks. ``net_lock2`` passed (295 checks): both
       instances locked at 1.51 and 1.56 ms under background traffic, worst
       time error over 0.5 ms 1.78 ns on A's time bus and 1.85 ns on B's,
       PPS edges 0.90 and 1.38 ns off, triggers within 2.21 and 2.94 ns,
       servo model exact on 18 updates, 188 frames decoded. ``net_events``
       passed (229 checks). The lock took 721 CPU seconds, the window to the
       grandmaster's second 234 and ``net_events`` 95.
   * - ``net_bmca_all`` (``make test-net-short``)
     - 2,998
     - passed, 2,045 checks, every case passed. ``net_two_gm`` (260 checks,
       309 frames decoded) took 1,046 CPU seconds with the bring-up.
       ``net_mixed`` (9 checks) ran on the same Syncs. ``net_gm_loss`` (390
       checks, 427 frames) took 540 more, ``net_path_trace`` (589 checks, 525
       frames) 641 and ``net_path_capacity`` (794 checks) 755, over 16.2 ms of
       network time. The five short forms took 4,840 CPU seconds one test a
       run in their last runs.
   * - ``net_servo_all`` (``make test-net-short``)
     - 3,803 after six cases
     - ``net_lock2`` passed (1,259 checks): A locked in its four domains at
       1.61 ms under background traffic, and over the 1 ms window the worst
       time error was 2.88 ns at A's pins and 2.76 ns on its bus, 5.93 ns at
       B's pins and 5.36 ns on its bus, PPS edges 0.70 and 2.60 ns off,
       servo model exact on 65 updates, 790 frames decoded. ``net_events``
       passed (353 checks). ``net_pulses`` passed (1,764 checks): in the
       shared window trigger 1 of the four domains within 3.09, 1.64, 2.29
       and 1.83 ns and one PPS edge each, 0.70 ns off, and after the steps
       within 2.51 ns. ``net_rate_limit`` passed beside it (302 checks),
       servo model exact on 150 updates in all. The lock took 939 CPU
       seconds, the window 804, ``net_events`` 50, and ``net_pulses`` with
       ``net_rate_limit`` 661 over 3.96 ms. ``net_step`` failed (2,162
       checks, one failed, 3,803 CPU seconds at its close): its steps, relock
       (within 4.16 ns at B) and trim checks held, but the servo model was
       off on B's rate by the old 10 ppm limit from the first update after
       ``net_rate_limit``. The suite had set B up afresh there, which clears
       its integral, while the model keeps the integral across a new
       configuration. The suite now writes back only the two limits, which
       has not been run. The run was stopped in ``net_holdover``, so
       ``net_holdover`` and ``net_origin`` have no verdict from a suite yet.

``make test``'s network share is therefore ``net_servo`` (1,090 CPU seconds)
and ``net_bmca_model`` (under one second). ``net_bmca`` with its first three
cases (1,586 CPU seconds, the figure of the full run when ``net_gm_loss``
closed) was in ``make test`` at first, but it did not fit the CI budget beside
the chain suites, so its cases now run only in ``net_bmca_all`` of ``make
test-net-short``.

Short forms on the design with one-step transmit
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The runs of ``make test-net-short`` were made again on the design with
one-step transmit, one test a run and two runs at a time, on a machine whose
load average went from 6 to 48 on its eight cores. ``net_servo_all`` was not
run again. CPU time is as the test script reports it, and the wall time is
that of the run.

.. list-table::
   :header-rows: 1
   :widths: 28 10 10 52

   * - Run
     - CPU s
     - Wall s
     - Result
   * - ``net_bmca_all``
     - 1,793
     - 2,975
     - passed, 2,049 checks, every case passed, 1,973 frames decoded.
       ``net_two_gm`` (260 checks) closed at 495 CPU seconds with the
       bring-up, ``net_mixed`` (9 checks) on the same Syncs, ``net_gm_loss``
       (394 checks) at 952, ``net_path_trace`` (589 checks) at 1,340 and
       ``net_path_capacity`` (794 checks) at 1,782
   * - ``net_four_domains_short``
     - 560
     - 1,044
     - passed, 1,824 checks, 1,220 frames decoded
   * - ``net_ring_short``
     - 805
     - 873
     - passed, 271 checks, 393 frames decoded
   * - ``net_dr1_short``
     - 280
     - 183
     - passed, 249 checks, 324 frames decoded
   * - ``net_dr1_randinit_short`` (seed 2)
     - 345
     - 398
     - passed, 249 checks, 324 frames decoded
   * - ``net_neighbor_short``
     - 409
     - 346
     - passed, 256 checks, 221 frames decoded

The simulator ran more than one thread at times, so a run's CPU seconds can
exceed its wall time when the machine is lightly loaded.

Long forms
~~~~~~~~~~

``make test-net`` was run once on the design with one-step transmit, before
the offer hold of the peer delay unit (receive specification), three runs at a
time beside the long chain runs and a layout, with the machine's load average
between 10 and 40 on its eight cores. All 17 runs passed, in 14,322 CPU
seconds. Every frame of every run was decoded by tshark with the expected
fields. ``net_step`` ran with the set-up that writes back only the two
limits.

.. list-table::
   :header-rows: 1
   :widths: 26 9 9 56

   * - Run
     - CPU s
     - Wall s
     - Result
   * - ``net_dr1``
     - 630
     - 1,428
     - passed, 393 checks, 288 Signaling against the model, 664 frames
   * - ``net_dr1_randinit`` (seed 2)
     - 477
     - 1,267
     - passed, 393 checks, 672 frames
   * - ``net_two_gm``
     - 569
     - 1,574
     - passed, 314 checks, 18 Announces and 70 Signaling against the model, 391 frames
   * - ``net_gm_loss``
     - 1,196
     - 3,096
     - passed, 885 checks, 42 Announces, 1,003 frames
   * - ``net_ring``
     - 836
     - 485
     - passed, 364 checks, 18 Announces, 504 frames
   * - ``net_path_trace``
     - 753
     - 509
     - passed, 371 checks, 15 Announces, 436 frames
   * - ``net_path_capacity``
     - 947
     - 971
     - passed, 491 checks, 22 Announces, 559 frames
   * - ``net_neighbor``
     - 387
     - 441
     - passed, 320 checks, 112 Signaling, 314 frames
   * - ``net_four_domains``
     - 832
     - 971
     - passed, 3,360 checks, 240 Announces and 704 Signaling, 2,148 frames
   * - ``net_mixed``
     - 592
     - 568
     - passed, 278 checks, 10 Announces, 347 frames
   * - ``net_lock2``
     - 698
     - 625
     - passed, 543 checks, servo model exact on 26 updates, 244 frames
   * - ``net_holdover``
     - 949
     - 610
     - passed, 691 checks, servo model exact on 18 updates, 322 frames
   * - ``net_step``
     - 1,005
     - 697
     - passed, 824 checks, servo model exact on 40 updates, 342 frames
   * - ``net_rate_limit``
     - 1,316
     - 938
     - passed, 492 checks, servo model exact on 52 updates, 426 frames
   * - ``net_pulses``
     - 1,130
     - 706
     - passed, 3,611 checks, servo model exact on 152 updates, 1,152 frames
   * - ``net_origin``
     - 1,141
     - 693
     - passed, 736 checks, servo model exact on 22 updates, 432 frames
   * - ``net_origin_onestep``
     - 864
     - 729
     - passed, 761 checks, servo model exact on 22 updates, 408 frames

On the same design, ``net_servo_all`` of
``make test-net-short`` passed every one of its seven cases, ``net_step``
with the set-up that writes back only the two limits among them: 8,229
checks, the servo model exact on all 311 updates, 3,732 frames decoded, in
2,566 CPU seconds and 62 minutes of wall time.

On the design with the offer hold, before the fixes found at the ports, the
runs of ``make test-net-short`` other than ``net_servo_all`` were made again,
two at a time beside other runs, with the testbench from before the shared
AXI4-Lite master. All passed, in 4,179 CPU seconds: ``net_bmca_all`` with every case (2,049 checks, 1,973
frames, 1,801 CPU seconds), ``net_four_domains_short`` (1,824 checks, 614),
``net_ring_short`` (271 checks, 851), ``net_dr1_short`` (249 checks, 255),
``net_dr1_randinit_short`` (249 checks, 317) and ``net_neighbor_short`` (256
checks, 341).

Earlier runs
~~~~~~~~~~~~

These runs were made one test a run, before the suites. Run on the design before and after the domain clocks, servo and time I/O were
merged, with the BMCA proper not yet merged. Each test ran once on seed 1.

.. list-table::
   :header-rows: 1

   * - Test
     - Result
   * - ``net_bmca_model``
     - passed, 40 checks
   * - ``net_dr1``
     - passed: 16 rounds of four domains, 64 Syncs and 64 Follow_Ups relayed
       in order, no discard counted
   * - ``net_lock2``
     - passed before the merge of the domain clocks (worst 7.7 ns), then
       failed on a mean of +9.0 ns at A once the top-level harness programmed
       the ports page's latencies and these tests still wrote 16 ns over them.
       With that fixed it passed, 413 checks: worst time error over 1.5 ms
       2.28 ns at A and 2.74 ns at B, so B adds 0.46 ns (limit 10 ns per hop).
       The time bus averaged -0.19 and -0.34 ns, the trigger edges +0.92 to
       +1.02 ns (the edge comes in the first cycle at or after its instant, so
       half a core period late on average), and the PPS edge was 0.17 ns off at
       A and 1.21 ns at B. The servo model agreed exactly on all 26 updates.
   * - ``net_events``
     - passed: every event timestamp equal to the model's, overflow counted.
       Passed again on the integrated design, 221 checks
   * - ``net_pulses``
     - passed again on the integrated design, 3,538 checks (PPS within
       1.94 ns, triggers within 2.71 ns, servo model exact on 152 updates).
       Before, passed with 2,929 checks: PPS and both triggers of the four domains within
       8.3 ns of the grandmasters (one PPS edge per domain), every edge in the
       model's cycle, the time bus of each domain on the formula, no edge lost
       or repeated across the steps; the servo model agreed on all 152 updates
   * - ``net_step``
     - passed: two steps per instance counted, relock within 7.5 ns, servo
       model exact on 40 updates. Passed again on the integrated design with
       the ports' latencies, 756 checks, relock within 2.8 ns at A and 4.4 ns
       at B
   * - ``net_holdover``
     - failed before the Sync receipt timeout reached the servo. Passed since,
       603 checks: holdover, the lock change and a low ``time_valid`` on both
       instances, trigger edges within 6.4 ns at A and 23.3 ns at B over 2 ms
       of holdover, the time bus on the formula, both locked again at 5.3 ms
       after the grandmaster's return with no step, servo model exact on 18
       updates
   * - ``net_origin``, ``net_origin_onestep``
     - failed: A sends no Sync as grandmaster, Sync origination is not built
   * - ``net_origin`` after two-step origination
     - passed, 734 checks: B's trigger edges within 3.04 ns of A's, servo
       model exact on 22 updates, 432 frames decoded. A first run failed only
       because the servo model kept A locked after ``gm_self`` rose
   * - BMCA tests
     - failed at the first role check until the BMCA proper was merged (see
       below for the runs since)
   * - ``net_dr1`` after the merge
     - passed again on the integrated design
   * - ``net_rate_limit``
     - failed on two errors of the test itself. The corrected test passed,
       488 checks, with the servo model exact on all 52 updates, rate
       clamping included. Its step check then counted the steps of the first
       lock too, and the form that counts only steps during the reads has not
       been run to its end

``net_time_error`` (``make test-time``, seed 1) ran to its end on the present
design in 5,603 CPU seconds and passed, 5,003 checks. The oscillators were at
+49.10, -48.63, +46.03 and -47.56 ppm, and the four instances locked between
1.51 and 1.66 ms. Over the 8 ms window the worst time error of each instance,
over its time bus, PPS edge and both triggers, was:

.. list-table::
   :header-rows: 1

   * - Instance
     - Time bus (worst, mean)
     - PPS edge
     - Triggers (worst, mean)
     - Worst
     - Added by the hop
   * - 0
     - 2.24 ns, +0.03 ns
     - 0.27 ns
     - 2.83 ns, +0.61 ns
     - 2.83 ns
     - 2.83 ns
   * - 1
     - 3.98 ns, -0.71 ns
     - 1.15 ns
     - 4.83 ns, +1.35 ns
     - 4.83 ns
     - 2.00 ns
   * - 2
     - 5.09 ns, -1.41 ns
     - 1.33 ns
     - 5.99 ns, +2.03 ns
     - 5.99 ns
     - 1.16 ns
   * - 3
     - 7.45 ns, -2.10 ns
     - 1.57 ns
     - 8.27 ns, +2.74 ns
     - 8.27 ns
     - 2.28 ns

So the last instance stays within 8.27 ns of the grandmaster (limit 40 ns)
and no hop adds more than 2.28 ns (limit 10 ns). The servo model agreed
exactly on all 228 updates and tshark decoded all 2,028 frames. The mean moves
by about 0.7 ns a hop, the bus below and the edges after the grandmaster,
which is the cable asymmetry: the master-to-slave direction of each chain
cable is up to 2 ns longer, and no link-delay measurement sees that. This run
used the test body from before the trim reads, which ``net_lock2`` runs with
the same task.

A later run of ``make test-time`` (seed 1), on the design before the
one-step mode was carried with each Sync, passed in 7,431 CPU seconds. Its
instances stayed within 2.83, 4.83, 6.88 and 7.46 ns of the grandmaster at
their trigger pins, the last one within 7.28 ns on its time bus. On that
design ``net_servo_all`` of ``make test-net-short`` also passed every one of
its seven cases (5,461 CPU seconds), ``net_step`` with the suite's corrected
set-up among them, and the servo model was exact on all 311 updates.

On the design with one-step transmit, before the offer hold of the peer
delay unit, ``make test-time`` (seed 1) ran to its end and passed, 6,291
checks, in 4,417 CPU seconds and 1 h 53 min of wall time beside other runs.
The oscillators and lock times were those of the run above, and over the 8 ms
window:

.. list-table::
   :header-rows: 1

   * - Instance
     - Time bus (worst, mean)
     - PPS edge
     - Triggers (worst, mean)
     - Worst
   * - 0
     - 2.13 ns, +0.01 ns
     - 0.27 ns
     - 2.83 ns, +0.59 ns
     - 2.83 ns
   * - 1
     - 3.98 ns, -0.71 ns
     - 1.15 ns
     - 4.83 ns, +1.35 ns
     - 4.83 ns
   * - 2
     - 5.82 ns, -1.50 ns
     - 1.33 ns
     - 6.88 ns, +2.11 ns
     - 6.88 ns
   * - 3
     - 7.28 ns, -2.13 ns
     - 1.57 ns
     - 7.46 ns, +2.75 ns
     - 7.46 ns

The last instance stayed within 7.46 ns of the grandmaster (limit 40 ns), and
the worst figure grew by at most 2.05 ns from one instance to the next (limit
10 ns a hop). The servo model was exact on all 228 updates, the running copy
of each time bus matched in all of its 6.2 million cycles, and tshark decoded
all 2,028 frames.

On the first step of the fixes found at the ports (design review page),
``make test-time`` (seed 1) passed again, 6,290 checks in 2,491 CPU seconds,
with the same oscillators and lock times:

.. list-table::
   :header-rows: 1

   * - Instance
     - Time bus (worst, mean)
     - PPS edge
     - Triggers (worst, mean)
     - Worst
   * - 0
     - 2.20 ns, +0.08 ns
     - 0.27 ns
     - 2.83 ns, +0.54 ns
     - 2.83 ns
   * - 1
     - 4.63 ns, -0.74 ns
     - 1.15 ns
     - 4.72 ns, +1.32 ns
     - 4.72 ns
   * - 2
     - 5.66 ns, -1.52 ns
     - 3.55 ns
     - 6.33 ns, +2.11 ns
     - 6.33 ns
   * - 3
     - 7.85 ns, -2.10 ns
     - 3.80 ns
     - 8.68 ns, +2.79 ns
     - 8.68 ns

The last instance stayed within 8.68 ns of the grandmaster, and the worst
figure grew by at most 2.35 ns from one instance to the next. The servo model
was exact on all 228 updates, the running copies matched in every cycle, and
tshark decoded all 2,028 frames. On the same step with the Announce
hand-back, ``make test-net-short`` passed whole, 19 of 19 runs and cases in
4,240 CPU seconds, ``net_servo_all`` with every case and the servo model exact
on all 306 updates (1,439 CPU seconds), and ``net_bmca_all`` with every case
(1,081 CPU seconds). Neither target was run on the final design.

The BMCA tests were then run once each on seed 1 on the integrated design.
``net_two_gm``, ``net_four_domains`` and ``net_path_capacity`` ran before the
latest BMCA fixes were merged, the others after. CPU time is as the test
script reports it.

.. list-table::
   :header-rows: 1

   * - Test
     - CPU s
     - Result
   * - ``net_two_gm``
     - 835
     - passed, 304 checks: roles as the model's, 18 Announces against the
       model, 381 frames decoded by tshark
   * - ``net_four_domains``
     - 1,373
     - passed, 3,260 checks: 240 Announces and 640 Signaling messages
       checked, twelve rounds of four domains relayed on both cables with
       none lost or reordered, the last six behind maximum-size frames, no
       discard counted
   * - ``net_path_trace``
     - 1,184
     - passed, 371 checks: 101 and 102 entries leave A and B, the loop at
       entry 100 is counted and rejected
   * - ``net_path_capacity``
     - 1,303
     - passed, 483 checks: 128 entries leave A and none B, then none A and one
       B, and the loop at entry 150 of 160 is rejected
   * - ``net_mixed``
     - 781
     - passed, 278 checks
   * - ``net_neighbor``
     - 930
     - passed, 320 checks: roles of domains 0 and 1 as the model's, the
       domain-1 receipt timeout counted once on A's port 0 and never on the
       port to B. A first run failed on a wrong expectation of the test (the
       node also signaled in the disabled domains 2 and 3)
   * - ``net_gm_loss``
     - 1,352
     - passed, 885 checks: new roles after the loss, the grandmaster change
       cause on both instances, the twelve domain-1 Syncs of the change all
       relayed, then the new grandmaster's domain-0 Syncs relayed with their
       Follow_Ups
   * - ``net_ring``
     - 1,001
     - passed, 364 checks: C's port towards B passive as in the model, no
       Sync or Announce from a port that is not master, every Sync relayed
       once

The time tests were then run again on the present design (servo with its
sample store, the BMCA proper and two-step origination), one seed each.
The first ``net_holdover`` run and ``net_rate_limit`` ran before the
running-copy probe was added, the others with it. The copy figures count every cycle in which the
time bus was held against the running copy, and the worst distance is that of
the copy from the formula.

.. list-table::
   :header-rows: 1

   * - Test
     - CPU s
     - Result
   * - ``net_holdover``
     - 1,339
     - passed, 609 checks: trigger edges within 12.70 ns at A and 23.29 ns
       at B over 2 ms of holdover, both locked again at 5.3 ms with no step,
       servo model exact on 18 updates
   * - ``net_holdover`` with the probe
     - 1,301
     - passed, 691 checks, the same edges and relock. Copy: 2.2 million
       cycles per instance, none off, 8 trim checks each (+1 at 0 of them at
       A and 5 at B), worst distance 22.4 fs, and 40 trim reads each, all
       through the holdover, where the trim of the last update holds
   * - ``net_rate_limit``
     - 1,725
     - passed, 490 checks, with the step check that counts only the steps
       during the reads: B's rate within the limit on every read and at it
       on at least 20 of 40, at least one step during the reads, servo model
       exact on 52 updates
   * - ``net_step``
     - 1,051
     - passed, 824 checks: two steps counted per instance, relock within
       2.69 ns at A and 3.01 ns at B. Copy: 2.15 million cycles per instance,
       none off, 3 reloads, 17 trim checks (a trim of +1 at 10 of them at A
       and 14 at B, 0 at the others), worst distance 28.7 fs, 30 trim reads
       each. Servo model exact on 40 updates
   * - ``net_pulses``
     - 1,289
     - passed, 3,611 checks: PPS within 1.94 ns and triggers within 2.94 ns
       of the four grandmasters, 3.26 ns after the steps, servo model exact
       on 152 updates. Copy: 4.17 million cycles, none off, 5 reloads (the
       first lock and the four changes of ``TIME_BUS_DOMAIN``), 37 trim
       checks (-1 at 11, 0 at the others), worst distance 32.5 fs, 40 trim
       reads
   * - ``net_lock2``
     - 1,088
     - passed, 543 checks, with the trim reads: time bus worst 1.90 ns at A
       and 3.25 ns at B, PPS edge 0.17 and 3.43 ns, triggers 2.17 and
       3.57 ns, as before. Copy: 1.38 million cycles per instance, none off,
       12 trim checks each (+1 at 7 at A and 12 at B), worst distance 37.1 fs,
       60 trim reads each
   * - ``net_rate_limit`` with the probe
     - 1,678
     - passed, 492 checks. Copy: 2.8 million cycles per instance, none off,
       B reloaded at each of its three steps (the first lock and those that its
       held rate forces), 23 trim checks at B and 25 at A, worst distance 40.5 fs
   * - ``net_origin``
     - 1,109
     - passed, 736 checks, with the probe: B's trigger edges within 3.04 ns
       of A's, servo model exact on 22 updates. Copy: 1.8 million cycles per
       instance, none off, A's bus running on through its time as
       grandmaster with no update (4 trim checks before), B's 16
   * - ``net_events``
     - 316
     - passed, 224 checks: 16 and then 64 event timestamps equal to the
       model's, four events dropped and counted, the empty read. Copy:
       594,404 cycles, none off, 5 trim checks, worst distance 19.8 fs

The short forms were run once each on seed 1 on the present design, with a
load of 4 to 40 on the eight cores. CPU time is as the test script reports
it. ``net_events`` has one form, so it is listed here too.

.. list-table::
   :header-rows: 1

   * - Test
     - CPU s
     - Result
   * - ``net_lock2_short``
     - 869
     - passed, 257 checks: both instances locked at 1.56 ms, worst time
       error over 0.5 ms 1.90 ns at A and 2.46 ns at B, the PPS edge 0.70 ns
       and 1.77 ns off, servo model exact on 19 updates
   * - ``net_holdover_short``
     - 1,028
     - passed, 417 checks: trigger edges within 8.5 ns at A and 16.1 ns at B
       over 1 ms of holdover, then locked again with no step, servo model
       exact on 18 updates
   * - ``net_pulses_short``
     - 907
     - passed, 2,414 checks: PPS within 0.38 ns and triggers within 2.94 ns
       in the four domains, 2.10 ns after the steps
   * - ``net_gm_loss_short``
     - 1,010
     - passed, 642 checks, 24 Announces against the model
   * - ``net_dr1_short``
     - 709
     - passed, 249 checks: four rounds of four domains relayed in order
   * - ``net_two_gm_short``
     - 670
     - passed, 193 checks, 9 Announces against the model
   * - ``net_mixed_short``
     - 635
     - passed, 196 checks
   * - ``net_step_short``
     - 1,045
     - passed, 570 checks: two steps counted per instance, relock within
       2.46 ns over 0.5 ms, servo model exact on 32 updates
   * - ``net_neighbor_short``
     - 584
     - passed, 256 checks: the domain-1 receipt timeout counted once on A's
       port 0 and never on the port to B
   * - ``net_origin_short``
     - 1,311
     - passed, 482 checks: B's trigger edges within 1.52 ns of A's over 1 ms
       of origination, servo model exact on 18 updates
   * - ``net_ring_short``
     - 1,069
     - passed, 271 checks: the passive port of the model, three Syncs relayed
       once each
   * - ``net_path_trace_short``
     - 1,025
     - passed, 344 checks: 101 and 102 entries leave A and B, the loop at
       entry 100 is counted and rejected
   * - ``net_four_domains_short``
     - 1,094
     - passed, 1,824 checks: roles of the four domains, four rounds relayed
       on both cables in order, 80 Announces against the model
   * - ``net_dr1_randinit_short``
     - 464
     - passed, 249 checks, from random initial state (seed 2), with the
       load down to about 4
   * - ``net_events``
     - 516
     - passed, 223 checks

On an earlier design, with every module split and the time I/O compare fix in,
``net_lock2_short`` passed in ``make test`` (301 checks, with the trim reads,
1,262 CPU s), and these short forms passed too, one seed each:

.. list-table::
   :header-rows: 1

   * - Test
     - CPU s
     - Result
   * - ``net_rate_limit_short``
     - 1,786
     - passed, 395 checks, servo model exact on 42 updates
   * - ``net_path_capacity_short``
     - 1,500
     - passed, 464 checks, 21 Announces against the model
   * - ``net_four_domains_short``
     - 1,306
     - passed, 1,824 checks, 80 Announces against the model
