Coverage
========

The simulator that runs the test suite counts no line or branch coverage, so
we measure it by running the unit, formal-simulation and system testbenches a
second time under Verilator 5.052. ``make coverage`` reads the lists
``dv/unit/*/tests.list``, ``dv/formal/tests.list`` and ``dv/system/tests.list``,
so a new test is picked up without any change to the flow. The exceptions
are the ``servo`` and ``bmca`` unit lists and the randomized system tests of
``dv/system/tests_stress.list`` (``SIMULATOR_ONLY_LISTS`` in the Makefile).
A servo run takes over 4.5 CPU minutes under Verilator, the bmca testbench was
not seen to finish compiling there, and a randomized system run took over 12
CPU minutes against under one in the simulator. These lists run in the
simulator only, and ``wc_servo`` and ``wc_bmca`` are counted from the system
list. Every test line
runs on every one of its seeds, but for the ``tio`` list (below), the data of
the passing runs are merged with
``verilator_coverage``, and ``dv/coverage/report.py`` gives the figures over
the files of ``rtl/wc_gptp.f``.

The cover points of the test plan are counted in both tools. The Verilator
runs give the bins of every covergroup, and the simulator's runs of
``chain_suite_short`` and ``onestep_suite_short`` in ``make test`` add their
own samples. The first seeds of the system list under Verilator hit all 49
bins without the suites, the one-step lanes, fallback causes, rollover in
residence and resets included (``sys_onestep`` and the ``sys_reset`` tests). Verilator ran the chain several times
more slowly than the simulator (``e2e`` at 0.31 us of simulated time per CPU
second on an earlier testbench, against 2.45 in the simulator). The report
adds the two together.

The target is met when all three of these hold, and ``make coverage`` fails
otherwise:

- at least 90% of lines are hit;
- at least 90% of branches are hit;
- every bin of every cover point is hit at least once.

How it is measured
------------------

Each testbench is built once for every filelist, top module and parameter set
that the lists name, whichever list a test is in. Verilator takes ``-G`` when
it builds the model, so a test that overrides a parameter (``bmca_small``,
``csr_small``, ``tio_small``) gets a build of its own. Builds and runs share
one make job server (``JOBS``, by default ``nproc``). The largest sources are
built first, and the runs of a build start as soon as it is done.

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
   * - C++ ``-O0`` for cold code (``OPT_SLOW``) and for any file over 4 MB
       (``large_files.mk``), ``-O1 -fno-inline -fno-tree-pta`` for the rest,
       but ``-O2`` for the rest of the system build
     - Verilator gathers every coverage point of the design into one set-up
       function, which took gcc over 14 CPU minutes at ``-O1`` in the system
       build and 18 s at ``-O0``. It also expands every task call of a
       testbench's initial block into one coroutine, 160 MB of C++ in a
       single function for ``bmca``. The coroutine runs once per test, and
       the unit runs take seconds, so little optimization costs little there.
       The system runs take minutes. Built at ``-O2`` (with
       ``-O1 -fno-inline -fno-tree-pta`` for its coroutine file), the system
       model took 1,557 CPU seconds to build against 815, and
       ``sys_reset_core``, ``sys_relay_next`` and ``sys_bmca`` took 26, 104
       and 154 CPU seconds against 59, 211 and 303.
       Note that ``--unroll-count 1`` cut that coroutine to 40 MB but changed
       the outcome of ``formal_slots`` seed 2 (an assertion failed that passes
       without it), so it is not used.
   * - Verilator's runtime compiled once (``wc_cover_runtime.sv``)
     - The runtime is the same for every unit build. Compiled once and copied
       into each build folder, it saves about 25 CPU seconds a build.

A run gets ``+verilator+seed+N`` for its seed and the test's plusargs. A run
with ``randinit=MODULE`` also gets ``+verilator+rand+reset+2``. Note that
Verilator then randomizes every variable of the model that has no initializer,
the testbench included, where the simulator randomizes the named module alone.
The same seed also gives a different state and a different ``$urandom``
stream in the two tools, so a seed that passes in one can fail in the other.

A run passes when it exits with 0 and its output holds ``TEST PASSED``. Only
passing runs add coverage data. A run that fails or passes its time limit
(``RUN_TIMEOUT``, 900 s of wall time) is listed by name with its first error
line, unless ``dv/known_issues.list`` names the test.

In CI the Verilator run of a test of these lists is its only run, unless
Verilator does not check it in full, or the test is named in
``SIMULATOR_TESTS`` (Makefile). Those system tests reach no line, branch or
bin under Verilator that the other runs miss (see Continuous integration
below), so they run in the simulator alone, every seed. Verilator accepts the sequence operators
``or``, ``within`` and ``[->N]`` in a property but does not check them, and
``dv/coverage/simulator_runs.py`` looks for them in every source and include
file of each test. Today no testbench or RTL file has one. A test that fails
under Verilator alone is listed in ``dv/known_issues.list`` as
``NAME@verilator``. ``make test-top`` runs both kinds in the simulator as
well, so their assertions and checks stay in CI.

A ``tio`` run costs several times as much CPU under Verilator as in the
simulator (``tio_step`` about 60 CPU seconds against 3 or 4). So a list named in
``FIRST_SEED_LISTS`` (the Makefile names the ``tio`` and system lists) runs only the
first seed of each test under Verilator, and ``make test-top`` runs the other
seeds in the simulator. A test named in ``ALL_SEED_TESTS`` keeps every seed
under Verilator. That is ``tio_backpressure``. In a run of all 33 ``tio``
runs, one branch arm of ``wc_tio_seq`` and six line and branch points of
``wc_alu`` were reached by later seeds only, and ``tio_backpressure``'s later
seeds reach all seven. With its five seeds and the first seed of every other
test (18 runs), the list reaches every point of the RTL that all 33 runs
reach.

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
at all, so it cannot lower the figures. The report therefore lists every file
of ``rtl/wc_gptp.f`` that no testbench compiles.

The report gives the figures per file and per unit, where a unit is the
files of one unit testbench's name (``wc_sync*.sv`` for ``sync``), and writes
the missed lines and branch arms of each unit to ``missed/UNIT.txt`` in the
coverage folder, one line each with the file, the line number, the kind of
point and the source text.

Cover points
------------

The cover points are covergroups in ``wc_cover_points``, which is bound into
every ``wc_gptp`` of a coverage build and of the simulator runs named by
``COVER_POINT_RUNS`` in the Makefile. They see only what a verifier may see:
the top's ports, frames decoded from the GMII and XGMII pins, and registers as
they are read back over AXI4-Lite. Every instance adds to the same bins.

The simulator writes no covergroup data, so each sample is also counted by
its value in the module, and a ``final`` block prints a ``COVER_POINTS`` line
and one ``COVER_POINT group value count`` line per value. The report maps the
values to the bins of the source. A suite log without the ``COVER_POINTS``
line, or with a line it cannot read, fails the step. The bins are taken from
the source, so a bin that no run reached is still listed with zero hits.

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
     - 26 discard reasons of ``wc_cnt_reason_e`` (codes 1 to 8, 10 to 17, 19
       to 23, 25 to 28 and 30)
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

The suite logs are counted whether or not every case of the suite passed,
because the bins record what was driven and seen at the pins. A failed case
fails ``make test`` on its own.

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
   * - ``discard_cg`` bins ``busy``, ``dropped`` and ``fallback``
       (``ignore_bins``)
     - The interface specification (Counters) never writes these reasons to
       ``LAST_DISCARD``. ``RSN_BUSY`` is a servo block event, and block
       events leave ``LAST_DISCARD`` alone. Frames dropped by the MAC are not
       counted (transmit specification, Counters), and fallbacks have counters
       of their own (240 + p). A sample of one of them fails the target.

The simulation-only regions are found from the preprocessor lines on every
run, so they follow the RTL as it changes. The other exclusions are named in
``dv/coverage/exclusions.list`` with their reason: a function by its name, a
single arm by text that must stand on exactly one line of its file
(``arm:TEXT``, with ``~`` for a space). The report fails when an entry no
longer matches, and prints the number of line and branch points each
exclusion removed.

Results
-------

CI's run of ``.ci/run`` on the final tree, in a clean clone, gave the figures
below: 387 of 387 Verilator runs passed in 27 builds, 96.5% of lines and 93.2%
of branches, and 49 of 49 cover-point bins hit, so the target is met. The
``servo`` and ``bmca`` unit lists and the randomized system tests run in the
simulator in CI, so ``wc_servo`` and ``wc_bmca`` count only what the system
list reaches.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
   * - ``alu``
     - 227/228 (99.6%)
     - 96/97 (99.0%)
   * - ``bmca``
     - 775/798 (97.1%)
     - 306/329 (93.0%)
   * - ``common``
     - 75/75 (100.0%)
     - 38/38 (100.0%)
   * - ``csr``
     - 442/458 (96.5%)
     - 224/238 (94.1%)
   * - ``gptp``
     - 21/21 (100.0%)
     - 2/2 (100.0%)
   * - ``lclk``
     - 35/35 (100.0%)
     - 12/12 (100.0%)
   * - ``msg``
     - 1522/1538 (99.0%)
     - 581/605 (96.0%)
   * - ``pdelay``
     - 863/874 (98.7%)
     - 295/308 (95.8%)
   * - ``port_rx``
     - 204/208 (98.1%)
     - 83/91 (91.2%)
   * - ``port_tx``
     - 425/429 (99.1%)
     - 178/186 (95.7%)
   * - ``rx_dispatch``
     - 436/444 (98.2%)
     - 209/218 (95.9%)
   * - ``servo``
     - 347/515 (67.4%)
     - 145/254 (57.1%)
   * - ``sync``
     - 1164/1170 (99.5%)
     - 585/599 (97.7%)
   * - ``tio``
     - 580/581 (99.8%)
     - 387/393 (98.5%)
   * - ``vclk``
     - 106/108 (98.1%)
     - 41/44 (93.2%)
   * - Total
     - 7222/7482 (96.5%)
     - 3182/3414 (93.2%)

An earlier run is described below, because it shows how the flow was
brought to its target.

The figures below are from ``make coverage``'s flow (``make coverage-runs``,
then ``report.py`` on the merged data) over every unit list, the
formal-simulation list and the system list, 372 runs in 28 builds, on the
design before the one-step enable and one-step mismatch changes. They were
taken in parts on a loaded machine. The ``msg``, ``sync``, ``tio`` and
``servo`` builds and the system build had the older C++ options. The other
builds had the options above and also ``--unroll-count 1``, which was dropped
afterwards (see the options table). 347 of the 353 runs passed and gave data.
The ``servo`` list was started as well, but its runs had not ended after 11
minutes (over 4.5 CPU minutes each) and are not in the figures, which is what
the flow now measures. Six runs failed under Verilator. ``msg_order`` seeds 1
and 2, ``msg_timers`` seed 1, ``msg_bmca_load`` seed 2 and ``pdelay_random``
seed 2 fail under Verilator in builds without that option and pass in the
simulator. They were traced to their testbenches and fixed afterwards (see the
verification page, Coverage). ``formal_slots`` seed 2 failed only
in the build with ``--unroll-count 1``. The chain suites were not run with the cover points bound
in, so the bins that only they reach show no hits here.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
   * - ``alu``
     - 227/228 (99.6%)
     - 96/97 (99.0%)
   * - ``bmca``
     - 793/797 (99.5%)
     - 323/331 (97.6%)
   * - ``common``
     - 67/84 (79.8%)
     - 32/40 (80.0%)
   * - ``csr``
     - 442/458 (96.5%)
     - 224/238 (94.1%)
   * - ``gptp``
     - 21/21 (100.0%)
     - 2/2 (100.0%)
   * - ``lclk``
     - 35/35 (100.0%)
     - 12/12 (100.0%)
   * - ``msg``
     - 1434/1479 (97.0%)
     - 541/580 (93.3%)
   * - ``pdelay``
     - 852/863 (98.7%)
     - 292/305 (95.7%)
   * - ``port_rx``
     - 204/208 (98.1%)
     - 83/91 (91.2%)
   * - ``port_tx``
     - 452/477 (94.8%)
     - 179/188 (95.2%)
   * - ``rx_dispatch``
     - 436/444 (98.2%)
     - 209/218 (95.9%)
   * - ``servo``
     - 218/515 (42.3%)
     - 67/254 (26.4%)
   * - ``sync``
     - 1069/1077 (99.3%)
     - 554/569 (97.4%)
   * - ``tio``
     - 580/581 (99.8%)
     - 384/393 (97.7%)
   * - ``vclk``
     - 106/108 (98.1%)
     - 41/44 (93.2%)
   * - Total
     - 6936/7375 (94.0%)
     - 3039/3362 (90.4%)


The target is not met. Lines (94.0%) and branches (90.4%) are above 90%, but
14 of the 49 cover point bins are hit: eight role changes, the FCS and
message-type discard reasons, and a reset in mid-frame on each of the four
port interfaces. The one-step lanes, the fallback causes, the rollover and the
core reset in mid-frame need the chain suites' runs. Four role changes
(master or slave to passive, passive to disabled or slave) and 24 discard
reasons are never read back by a test.

The simulator's side of the cover points was checked with a system run
(``sys_roles``) with the cover points bound in. Its log held the
``COVER_POINTS`` line and 15 samples of seven role changes, and the report
mapped all of them to bins.

Until the testbenches of ``dv/unit/common`` were fixed, each of their runs
under Verilator passed at time 0. With ``randinit=`` Verilator also
randomizes the testbench, so the envs' ``done`` flags could read set before
the envs cleared them, and the top printed ``TEST PASSED`` at once. Those runs
gave no data, which is why ``wc_afifo`` (instantiated only by its unit test)
shows 0 of 17 lines in the figures above. The other ``common`` files got
their points from the tests of other units. The tops now read the flags only
after time 0. ``wc_afifo`` has since been removed, because no unit uses it.
With the fix, ``dv/coverage/run_coverage.sh runs`` (the step of ``make
coverage-runs``) with ``TEST_LIST`` set to the ``common`` list passed its 15
runs, and ``report.py`` on their data gave 67 of 67 lines and 32 of 32
branches for ``common`` before it stopped at the cover points, which that
list does not bind. ``afifo_fast_writer`` seed 3 first failed there with only
471 words read (the floor is 500), so the FIFO testbench now times its rounds
by the slower of its two clocks. The whole flow was not run again, so the
figures above still hold ``wc_afifo``.

No single arm is excluded yet. Arms that look unreachable, such as the
``else`` of a guard on an index that an assertion holds in range, are listed in
the missed-line files with everything else, and each needs its reason checked
against the specification before it goes into ``exclusions.list``.

Continuous integration
----------------------

CI runs the coverage step on every landing. The Verilator runs of the unit,
formal-simulation and system tests are their CI runs, and the simulator runs
only the short chain suites (``chain_suite_short`` and
``onestep_suite_short``), the network list and the ``servo`` and ``bmca``
lists in CI (``make test-top``), with the tests that Verilator does not check
in full, the tests of ``SIMULATOR_TESTS`` and the later seeds of the ``tio``
and system tests. ``make test`` still runs every list in the simulator. The
short chain suites are the longest serial runs and set the end of CI, so they
run at normal priority, and the proofs, the mutants and
the coverage builds and runs go beside them under ``nice``. The coverage report
comes last, because it reads the suites' logs.

The step fails CI when it is broken: a build that fails, a run that fails or
does not finish (unless the test is a listed known issue), a crash of the
report, a line of the data or a log that it cannot read, or a missing section
such as a suite log without its cover points. A missed target fails CI too,
unless ``dv/known_issues.list`` has its ``coverage`` line. Either way the
report prints every figure and every bin not hit. ``.ci/run`` reads the
verdict and keeps that rule in a few plain lines.

CI must stay under 10,000 CPU seconds and aims at half an hour on eight cores,
and we aim at 9,000 so that a machine with two cores finishes in a
reasonable time. Before the changes below, a clean-clone run of ``.ci/run`` took 17,396 CPU
seconds and 39 minutes (``make test-top`` 6,135, of which ``chain_suite``
about 2,700 and ``onestep_suite`` about 1,740, coverage builds 2,091 and runs
5,572, proofs 2,516, mutants 932). The changes below were measured one step
at a time with the runners' own CPU figures, on the shared 8-core machine at
a load of 7 to 56. Run end to end afterwards in a clean clone with an empty
HOME, ``.ci/run`` passed in 8,668 CPU seconds and 23 minutes 24 seconds
(``make test-top`` 2,016, coverage builds 2,526 and runs 2,686, proofs 540,
mutants 792), under the budget and the 9,000 we aim at.

.. list-table::
   :header-rows: 1

   * - Step
     - Change
     - Before
     - After
   * - ``make test-top``
     - CI runs the short suites, and ``make test-suites`` the full ones
     - 3,338 (``chain_suite`` 2,262, ``onestep_suite`` 1,076)
     - 1,080 (``chain_suite_short`` 538, ``onestep_suite_short`` 542)
   * - ``make formal``
     - the five pairing properties proved in one run, and the pairing faults
       against their proofs in ``make formal-long``
     - about 2,440 (five pairing runs of about 210 and five faulted pairing
       proofs of about 175, measured one at a time)
     - 646, every proof passed and all 17 faults caught (pairing run 196)
   * - ``make coverage-runs``
     - system build at ``-O2``
     - build 815, ``sys_reset_core``, ``sys_relay_next`` and ``sys_bmca``
       573
     - build 1,557, the same runs 284
   * - ``make coverage-runs``
     - the 32 tests of ``SIMULATOR_TESTS`` run in the simulator alone
     - 1,485 in 50 Verilator runs (1,195 for 11 system tests, 290 for 21
       unit and formal-simulation tests), and 159 for the six builds that
       only they need
     - 193 for the 63 runs in the simulator that CI did not make before

The first seeds of the 27 system tests took 3,527 CPU seconds under
Verilator with the unit options, against about 470 in the simulator, and the
373 other Verilator runs 1,531. To find the tests that add nothing to
coverage, every point of ``rtl/`` and every cover-point bin that each
Verilator run reached was compared, with the points of a module's instances
taken together as the report takes them. Going from the most costly test
down, a test could move when the tests still kept reached all of its points,
and 124 of the 187 tests could. We moved the 11 system tests of that set, the
five ``msg`` and ``tio`` tests that cost ten times as much under Verilator,
and the tests of six builds that nothing else needs (``alu``, ``lclk``, the
main ``csr`` build, the peer delay dispatch testbench and the guard and slots
harnesses). Together they reach no point that the kept runs miss, so the
coverage figures and the 49 bins are the same, and they still run in CI,
every seed, in ``make test-top``. Each of the 16 system tests kept under
Verilator needs 1 to 82 points that nothing else reaches (``sys_windows``
the most). The check was made on the tree before these changes, and a test
that comes to reach a point of its own must leave ``SIMULATOR_TESTS``.

Scaled to the last CI run by the ratio of each step's figures after and
before, the changes take about 2,750 CPU seconds off ``make test-top``, 1,850
off the proofs and 2,250 off coverage, which gives an estimate of 10,600 CPU
seconds, over the budget of 10,000. The run end to end, given above, took
8,668 with seed 1 of the randomized system tests alone, so the estimate was
high. In ``make test-top`` the
randomized system tests took 903 CPU seconds for their nine runs, so their
seeds 2 and 3 moved to ``make test-stress``, and the ``servo`` list took 163
for its 19.

The clean-clone run of ``.ci/run`` with an empty HOME on an earlier tree took
9,135 CPU seconds and 23 minutes 2 seconds, with the netlist chain test of
``make pnr`` on the machine for part of it (``make test-top`` 2,504, of which
``chain_suite`` 1,276, the coverage builds 1,109 and runs 4,395, the proofs
643 and the mutants 394). The history below shows how CI was brought under
its budget.

An earlier clean-clone run of ``.ci/run`` with an empty HOME took 10,877 CPU
seconds and 34 minutes (``make test-top`` 4,430, of which ``chain_suite``
2,587 and ``onestep_suite`` about 1,560, the coverage builds and runs 4,214,
the mutants 1,089 and the proofs 1,083). Three changes were made after it,
each measured step by step with the runners' own CPU figures on the shared
8-core machine at a load of 20 to 45. ``.ci/run`` has not been run end to end
since.

.. list-table::
   :header-rows: 1

   * - Step
     - Change
     - Before
     - After
   * - ``make mutants``
     - ``dv/mutants/kills.tsv`` is committed, so a clean clone runs each row's
       killing test first
     - 800 (78 rows, two at a time, no record)
     - 535 (same rows and outcomes)
   * - ``make formal``
     - the five k-induction runs of the pairing use bitwuzla instead of yices
       (``doc/formal.rst``)
     - 702, the 17 proof runs one at a time
     - 272, the same runs
   * - ``make coverage-runs``
     - ``tio`` tests run their first seed under Verilator and their other
       seeds in the simulator (``FIRST_SEED_LISTS``), and
       ``tio_backpressure`` keeps its five seeds under Verilator
     - 697, 33 Verilator runs
     - 353, 17 Verilator runs, and 29 for the 16 simulator runs in
       ``make test-top``

The faults of ``make formal`` were rerun on the new engines (all 17 caught,
508 CPU seconds).
Scaled to the last CI run, the changes take about 360 CPU seconds off the
mutants (a third), 430 off the proofs and 315 off coverage and its simulator
runs, which gives an estimate of 9,800 CPU seconds. That is under the budget
of 10,000 but not under the 9,000 we aim at for a slower machine. The figures
here were taken on a loaded machine, where the same run costs a fifth to two
fifths more CPU than on idle cores, so the savings in CI may be smaller. On
two cores the same work would take at least 80 minutes.

A clean-clone run of ``.ci/run`` with an empty HOME on a later tree, on an
otherwise idle machine, then took 7,765 CPU seconds and 18 minutes 20 seconds
(``make test-top`` 2,710 with ``chain_suite`` 1,567, coverage builds 1,265
and runs 2,214, proofs 790, mutants 706). Its five mutant proofs failed
because the run was started without the variable that names the flow
scripts, where the proofs find the cell libraries; ``make mutants`` run again
in the same clone with it passed (478 CPU seconds). The run before, on the
tree before the last testbench and document changes, passed every step in
8,173 CPU seconds and 35 minutes beside other runs on the machine.

The end of CI is set by ``chain_suite``. A split into two
processes with a bring-up each was run and passed every case (see the chain
tests in ``doc/verification.rst``), and each half would take about 16
minutes, but it was not kept. It adds about 130 CPU seconds, and in that run
with the cover points bound in, ``chain_suite`` sampled two bins
(``fup_early`` and ``fup_duplicate``) and the reset half none, so no
``reset_cg`` bin came from the chain's resets. ``onestep_core_reset`` run
alone after the bring-up sampled no ``reset_cg`` bin either. That run failed
then, because the case relied on the cases ahead of it, and it has passed
alone since (seed 1, 492 CPU seconds without the cover points). Which run gave the core
reset bin in the last verdict is not known, so the split could turn the
verdict to missed.

The same seed split was measured for the ``sync`` list and not taken. Its
runs cost about 3.5 CPU seconds each under Verilator and 1.6 in the
simulator, so its 37 later seeds would save only about 70, and its first
seeds alone miss three branch and line points that the later seeds reach. A list joins
``FIRST_SEED_LISTS`` only after a full Verilator run of it shows that the
first seeds reach every point that all seeds reach, as was done for ``tio``.


Running
-------

``make coverage`` runs the whole flow, and needs the logs of the suite runs
from ``make test`` (or ``make test-top``) in ``build/test``. ``make
coverage-runs`` builds and runs only, and ``make coverage-report`` merges and
reports what is there. ``TESTS="name ..."`` and ``TEST_LIST=file`` select
tests as they do for ``make test``. Everything is written under
``build/coverage``: the report (``report.txt``), the merged data
(``merged.dat``), the missed lines of each unit (``missed/``), the verdict
(``verdict``: met, missed or broken) and a log per build and per run.
``make coverage`` exits with 1 when only a target is missed and with 2 when a
build, a run or the report broke, but make reports both as a failure, so CI
reads the verdict file.

The chain and network testbenches are not run under Verilator. A chain build
alone took 23 minutes of wall time on a loaded machine, and its run speed
there was never measured on this design. The line models of the chain were
made faster for Verilator earlier (``bfm_selftest`` runs about 13% faster
under Verilator), and the profile of what is left is led by Verilator's own
scheduling of the many clock phases that the tests need.
