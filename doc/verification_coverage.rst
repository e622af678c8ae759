Coverage
========

The simulator that runs the test suite counts no coverage, so we measure line
and branch coverage by running the same testbenches a second time under
Verilator 5.052. ``make coverage`` reads the same test lists as ``make test``
(``dv/unit/*/tests.list`` and ``dv/*/tests.list``) and the short forms of the
network tests (``dv/net/tests_short.list``), so a new list is picked up without
any change to the flow. Every test line is run on every one of its
seeds, the coverage data of the passing runs is merged with
``verilator_coverage``, and ``dv/coverage/report.py`` gives the figures for the
files under ``rtl/`` and the hits of the test plan's cover points.

The target is met when all three of these hold over the files of
``rtl/wc_gptp.f``, and ``make coverage`` fails otherwise:

- at least 90% of lines are hit;
- at least 90% of branches are hit;
- every bin of every cover point is hit at least once.

A bin that is never hit is listed by name in the report, and the target fails.

How it is measured
------------------

Each testbench is built once for every filelist, top module and parameter set
that the lists name. Verilator takes ``-G`` when it builds the model, so a test
that overrides a parameter (``bmca_small``, ``csr_small``) gets a build of its
own. The builds share one make job server (``JOBS``, by default ``nproc``) and
start with the largest sources, so the top-level testbenches are never left
until last.

.. list-table::
   :header-rows: 1

   * - Option
     - Why
   * - ``--timing --assert``
     - The testbenches use delays and events, and the RTL assertions stay on.
   * - ``--coverage-line``
     - Line points on every procedural block and branch points on every
       decision arm.
   * - ``--coverage-user``
     - Covergroup bins of the cover points (below).
   * - ``dv/coverage/cover_points.f``
     - Added to every build that compiles ``rtl/wc_gptp.sv``. It binds
       ``wc_cover_points`` into each ``wc_gptp``.
   * - ``--x-assign unique --x-initial unique``
     - Lets a run start from a random state (see below).
   * - ``dv/coverage/coverage.vlt``
     - Turns line coverage off for ``dv/``, which makes the models smaller and
       keeps testbench points out of the data. Covergroups are still counted.
   * - C++ ``-O1 -fno-inline -fno-tree-pta``
     - Some testbenches expand their tasks into one coroutine of several
       megabytes. On the largest (``rx_dispatch``) gcc took about 440 s of CPU
       at plain ``-O1`` and about 310 s without inlining and points-to
       analysis. The unit test runs take seconds, so the slower code costs
       little there.
   * - C++ ``-O2`` for the chain and network testbenches (``dv/top``,
       ``dv/net``)
     - Their runs take many CPU minutes. The one generated source over 8 MB,
       the test coroutine, keeps the unit options (``large_files.mk``),
       because it runs once per test and gcc is far slower on it at ``-O2``.

A run gets ``+verilator+seed+N`` for its seed and the test's plusargs. A run
with ``randinit=MODULE`` also gets ``+verilator+rand+reset+2``. Note that
Verilator then randomizes every variable of the model that has no initializer,
the testbench included, where the simulator randomizes the named module alone.
The same seed also gives a different state and a different ``$urandom``
stream in the two tools, so a seed that passes in one can fail in the other.

A run passes when it exits with 0 and its output holds ``TEST PASSED``. Only
passing runs add coverage data. A testbench that does not build, and a run
that fails or passes its time limit, are listed by name with the first error
line, and ``make coverage`` then exits with 1 after the report. A run of a test
named in ``dv/known_issues.list`` is listed as a known issue and does not fail
the target, as in ``make test``. The limit is ``RUN_TIMEOUT`` (900 s of wall
time) for the unit, formal and system testbenches and ``TOP_RUN_TIMEOUT``
(7,200 s) for the chain and network testbenches. The report ends with the wall
time and the CPU seconds of the whole flow, builds included.

What is counted
---------------

A line counts when a coverage point covers it, and it is hit when any of those
points was reached in any passing run. Every instance of a module adds to the
same points, so a line of ``wc_sync2`` is hit when any synchronizer reached it.
A branch is one arm of a decision: ``if``, ``else if`` and ``else``, each
``case`` item and each side of ``?:``. Verilator files some of these arms as
line points, and we count them as branches all the same. Block points count
only toward lines.

Continuous assignments have no line points in Verilator, and only their ``?:``
arms are counted. A generate branch that no testbench elaborates has no points
at all, so it can not lower the figures. The report therefore lists every file
of ``rtl/wc_gptp.f`` that no testbench compiles.

Cover points
------------

The cover points are covergroups in ``wc_cover_points``, which the coverage
builds bind into every ``wc_gptp``. They see only what a verifier may see: the
top's ports, frames decoded from the GMII and XGMII pins, and registers as
they are read back over AXI4-Lite. Every instance adds to the same bins, and
the report takes the bins from the source, so a bin that no run reached is
still listed with zero hits.

.. list-table::
   :header-rows: 1

   * - Covergroup
     - Bins
     - Sampled when
   * - ``onestep_lane_cg``
     - lane 0, lane 4
     - A Sync with twoStepFlag clear leaves an XGMII transmit port, by the
       lane of its Start character.
   * - ``fallback_cg``
     - core reset, behind a frame, idle line
     - A Sync leaves with twoStepFlag set on a port whose ``ONE_STEP_ENABLE``
       bit was written. The cause is what the ports showed between the Sync's
       last stream beat and its SFD: a core reset, or else a MAC line that was
       busy with another frame when that beat was taken, or else neither.
   * - ``role_cg``
     - the twelve changes between disabled, master, slave and passive
     - A read of ``ROLE_D`` returns a role for a port and domain that differs
       from the previous read.
   * - ``discard_cg``
     - the 29 discard reasons of ``wc_cnt_reason_e`` (codes 1 to 28 and 30)
     - A read of ``LAST_DISCARD`` returns a reason other than none.
   * - ``reset_cg``
     - core, GMII receive, GMII transmit, XGMII receive, XGMII transmit
     - A reset is asserted while a frame is under way on what it resets: a
       stream frame half taken for the core, a frame on the pins of that port
       and direction for a port reset.
   * - ``rollover_cg``
     - rollover
     - A Sync received on one port leaves another with the same domain and
       sequenceId, and the two SFDs fall in different seconds of LocalClock.
       LocalClock is followed from the value of the last ``LCLK_LOAD`` and the
       increment register, at the core period measured over 256 cycles after
       the load.

Role changes and discard reasons are seen only when a test reads the
register, so these bins measure what the tests check as well as what the
design did. The rollover bin places LocalClock within a few core cycles of
the design's own count, so a residence that ends within about 10 ns of the
second can be put in the wrong second.

Exclusions
----------

.. list-table::
   :header-rows: 1

   * - Code
     - Reason
   * - Everything between ```ifndef SYNTHESIS`` and its ```endif``, and the
       ```else`` arms of ```ifdef SYNTHESIS``
     - Assertion checkers and elaboration checks that synthesis never sees.
       Their failure arms are never reached in a passing run.
   * - Functions listed in ``dv/coverage/exclusions.list``
     - Constant functions that only size or fill a ``localparam``
       (``wc_alu`` and ``wc_alu_mul``). They run at elaboration, never in
       simulation.
   * - ``rtl/common/macro/*.sv``
     - Simulation models of the PDK's RAM macros. The macros are hard blocks,
       so this code is never taped out.

The simulation-only regions are found from the preprocessor lines on every
run, so they follow the RTL as it changes. The functions are named in the list
with their reason, and the report fails when a listed function is gone. The
report prints the number of points each exclusion removed.

Speed of the chain testbench
----------------------------

A chain run simulates two instances, the grandmaster and 18 link partners with
their own clock phases, and 38 cable directions. The simulator's profile
(``--profile``) counts signal activity, not CPU time, and its binary has no
symbols for ``perf``, so we read the line models for work done per byte or per
idle cycle, profiled them with ``perf`` under Verilator in ``bfm_selftest``,
and changed them as follows, after the AXI4-Lite master had been changed to
drive its outputs from one process:

- ``wc_phy_tx`` queued a symbol structure for every byte of every frame, 1,530
  of them for each background frame, and popped one per byte time. It now
  holds the frame on the line as one byte array and reads each symbol by its
  position.
- The XGMII monitors skip an idle word with one test instead of eight lane
  checks.
- A cable triggers its delay line's event only when the line waits on an
  empty queue.
- A link partner checks the FCS only of frames that can be gPTP, so the
  background frames of the design's MACs are no longer run through the
  bit-serial CRC at every partner.
- The harness checks that nothing is accepted during a core reset from a
  process that sleeps outside the reset, instead of at every core edge.
- The MAC model writes its completion outputs only when they change.

Two costs were kept on purpose. The clock models compute each edge from its
index with real arithmetic, and the time precision is 1 fs, because both keep
a ppm offset exact and free of accumulated rounding. A coarser step would move
edges and timestamps that the tests measure. The MAC model's random
``tready`` still draws once per core cycle, because a process that slept
through idle cycles would shift the random stream of every later test phase.

None of these changes a time, a value or a random draw that a test sees. The
``e2e`` run (seed 1) draws the same offsets (24.21 and -31.12 ppm), reaches
asCapable at 403.8 us and calibrates the model at 503.8 us as before, and ends
with the time errors of the last full run (3.08 ns at A, 2.02 ns for B's hop
alone). ``latency`` ends with the figures of the last full run (relay
latencies of 0.80, 0.74, 0.34 and 0.27 us, time errors of 3.27 ns at A and
2.79 ns for B's hop). ``bfm_selftest`` passes its 128 checks in both tools,
with the same output as before under Verilator, and ``net_lock2_short`` passes
(1,195 CPU s).

.. list-table::
   :header-rows: 1

   * - Run
     - Before
     - After
   * - ``e2e`` in the simulator, 0 to 400 us (bring-up and asCapable), the
       two trees run side by side
     - 237.5 CPU s, 1.68 us per CPU second
     - 237.4 CPU s, 1.68 us per CPU second
   * - ``e2e`` in the simulator, whole run (1,530.1 us)
     - not measured
     - 625 CPU s, 2.45 us per CPU second
   * - ``bfm_selftest`` under Verilator, coverage build (326 us), three
       runs of each side by side
     - 2.24 to 2.64 CPU s, about 135 us per CPU second
     - 1.74 to 2.38 CPU s, about 156 us per CPU second
   * - ``e2e`` under Verilator, coverage build
     - 0.31 us per CPU second, before the AXI4-Lite change
     - not measured

The figures are CPU seconds of the simulation process on a machine whose load
average stayed between 35 and 55 on 8 cores. The load moves them a lot: two
runs of the same ``e2e`` tree reached the same point at 261 and 328 CPU
seconds when run at different times. That is why the before and after runs
above were made side by side.

In the simulator the changes make no measurable difference to the chain, so
the line models are not what limits it. The two instances of the design at
450 MHz and the simulator's handling of the many clock phases take the time,
and the testbench cannot remove either. Under Verilator the line models alone
(``bfm_selftest``, which runs them around a stub of the design) run about 13%
faster, and their profile is now led by Verilator's own scheduling: resuming
processes that wait on triggers and computing the triggers of each time step
take about 40% of the model's time. Every instance, partner and cable has its
own clock phase, so almost every clock edge is a time step of its own, and
these costs grow with the number of phases, which the tests need.

We could not rebuild the chain under Verilator in the time we had, so its speed
after the AXI4-Lite change and after these changes is not measured, and the
claim that the chain's speed under Verilator is a testbench fault is neither
shown nor ruled out. On the loaded machine, Verilator alone took 8 minutes of
CPU and 23 minutes of wall time on the chain, before the C++ compilation.

Continuous integration
----------------------

All of CI must stay under 10,000 CPU seconds, and ``make test`` alone took
about 16,000 on the final tree, most of it in the chain and network runs. A
chain run under Verilator is slower still, so the chain and network lists
cannot join a coverage run in CI. The smaller form is ``make
coverage-units``: the unit lists, the formal-simulation list and the system
list, 26 builds and 343 runs, with the same 90% thresholds and the same cover
points. The chain and network runs stay in ``make test`` under the simulator.
Even this form does not fit. CI's other steps took 11,839 CPU seconds on the
final design (lint, elaboration, proofs, mutants and ``make test``), and
about 9,300 once four chain tests moved out of ``make test``, while the 26
Verilator builds alone take several thousand more. So neither form runs
in CI, and coverage is measured by ``make coverage`` and ``make
coverage-units`` outside it.

The system testbench compiles every file of ``rtl/wc_gptp.f``, so the smaller
form counts the whole design. It can not hit the cover points that need the chain
(the one-step lanes and fallbacks, the rollover in residence and the resets in
mid-frame of the chain's reset tests), so it fails its target on them, as
``make coverage`` does while one-step relay is not built.

Only its system part has been measured. With the cover points bound in, the
system list (one build, 27 runs, all passing under Verilator) took about 2,200
CPU seconds, of which the build took about 1,420, on one job of the loaded
machine. It reaches 75.4% of lines and 61.9% of branches and hits 14 of the 52
cover point bins, so it fails its target. The unit and formal lists were not
run together in that form, so the CPU seconds and the figure of the whole
form are not measured. The last full run on an older design needed about 727 s
of wall time on 8 cores for 23 builds, which suggests that its 26 builds
alone take several thousand CPU seconds.

Results
-------

The whole set of lists has not been run on the current design, so the target
is not shown to be met, and on what was run it is missed. Before the cover
points were added, the best figure was 80.0% of lines and 70.3% of branches,
from the system list with the time I/O and domain clock unit lists.

The latest figures come from ``run_coverage.sh`` with its options and the
cover points bound in, on the system list (27 of 27 runs pass under Verilator)
and on the 47 runs of the sync unit list, which all pass. The sync list's
build was made by the same flow, and its runs were started one by one with the
same arguments when the flow was stopped to save time. Their data were merged
with ``verilator_coverage`` and reported by ``report.py``:

.. list-table::
   :header-rows: 1

   * - Lists
     - Lines
     - Branches
     - Cover point bins
   * - ``dv/system/tests.list``
     - 5248/6960 (75.4%)
     - 1979/3198 (61.9%)
     - 14 of 52
   * - ``dv/system/tests.list``, ``dv/unit/sync/tests.list``
     - 5703/6960 (81.9%)
     - 2299/3198 (71.9%)
     - 14 of 52

Summed per unit over both lists:

.. list-table::
   :header-rows: 1

   * - Unit (files)
     - Lines
     - Branches
   * - ``rtl/common``
     - 49/50 (98.0%)
     - 25/26 (96.2%)
   * - ``wc_alu*``
     - 225/228 (98.7%)
     - 93/97 (95.9%)
   * - ``wc_bmca*``
     - 561/796 (70.5%)
     - 206/329 (62.6%)
   * - ``wc_csr*``
     - 436/457 (95.4%)
     - 220/238 (92.4%)
   * - ``wc_lclk``
     - 35/35 (100.0%)
     - 12/12 (100.0%)
   * - ``wc_msg*``
     - 1049/1218 (86.1%)
     - 377/489 (77.1%)
   * - ``wc_pdelay*``
     - 799/863 (92.6%)
     - 261/305 (85.6%)
   * - ``wc_rx_dispatch*``
     - 403/444 (90.8%)
     - 179/218 (82.1%)
   * - ``wc_servo*``
     - 218/515 (42.3%)
     - 67/254 (26.4%)
   * - ``wc_sync*``
     - 990/1006 (98.4%)
     - 493/514 (95.9%)
   * - ``wc_tio*``
     - 283/581 (48.7%)
     - 129/393 (32.8%)
   * - ``wc_vclk``
     - 85/108 (78.7%)
     - 32/44 (72.7%)
   * - ``wc_port_rx*``
     - 196/208 (94.2%)
     - 74/91 (81.3%)
   * - ``wc_port_tx*``
     - 350/427 (82.0%)
     - 129/186 (69.4%)
   * - ``wc_gptp``
     - 24/24 (100.0%)
     - 2/2 (100.0%)

Every unit below 90% has a unit list of its own that was not run in this
measurement (time I/O and domain clock reached 99.8% and 98.1% of lines on
their lists in an earlier run). The bins hit were eight of the twelve role
changes, the FCS and message-type discard reasons, and a reset in mid-frame on
all four port interfaces. The one-step lanes and fallbacks need one-step
relay, which is not built. The rollover and the core reset in mid-frame are
exercised only by the chain tests, and most discard reasons are never read
back from ``LAST_DISCARD`` by any system test. The chain, network, formal and
other unit lists were not run under Verilator on this design.

Running
-------

``make coverage`` runs the whole flow. ``TESTS="name ..."`` and
``TEST_LIST=file`` select tests as they do for ``make test``. Everything is
written under ``build/coverage``: the report (``report.txt``), the merged data
(``merged.dat``), annotated sources (``annotated/``), and a log per build and
per run.
