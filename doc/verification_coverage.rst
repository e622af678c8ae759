Line and branch coverage
========================

The simulator that runs the test suite has no coverage, so we measure line and
branch coverage by running the same testbenches a second time under Verilator
5.052. ``make coverage`` reads the same test lists as ``make test``
(``dv/unit/*/tests.list`` and ``dv/*/tests.list``), so a new list is picked up
without any change to the flow. Every test line is run on every one of its
seeds, the coverage data of the passing runs is merged with
``verilator_coverage``, and the figures are given for the files under ``rtl/``
only.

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
   * - ``--x-assign unique --x-initial unique``
     - Lets a run start from a random state (see below).
   * - ``dv/coverage/coverage.vlt``
     - Turns coverage off for ``dv/``, which makes the models smaller and
       keeps testbench points out of the data.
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
that fails or passes its time limit, are listed by name
with the first error line, and ``make coverage`` then exits with 1 after the
report. A run of a test named in ``dv/known_issues.list`` is listed as a known
issue and does not fail the target, as in ``make test``. The limit is
``RUN_TIMEOUT`` (900 s of wall time) for the unit, formal and system
testbenches and ``TOP_RUN_TIMEOUT`` (7,200 s) for the chain and network
testbenches. The second is set from the speed measured below. No chain run has
yet ended within it, so it is not a measured bound.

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

Results
-------

The coverage target is 90% of lines and 90% of branches over the files of
``rtl/wc_gptp.f``.

Last full run
~~~~~~~~~~~~~

The last complete ``make coverage`` ran on 23 builds and 225 runs, of which
194 passed. It was made before the servo, domain clock and time I/O units and
the one-step transmit slot were added, so it counts 4,652 lines and 2,017
branches, where the design now has 6,795 and 3,098. Its figures, summed per
unit, are kept here for comparison.

.. list-table::
   :header-rows: 1

   * - Unit (files)
     - Lines
     - Branches
   * - ``rtl/common``
     - 105/105 (100.0%)
     - 42/42 (100.0%)
   * - ``wc_alu*``
     - 227/228 (99.6%)
     - 96/97 (99.0%)
   * - ``wc_bmca``
     - 54/54 (100.0%)
     - 23/23 (100.0%)
   * - ``wc_csr*``
     - 473/486 (97.3%)
     - 274/286 (95.8%)
   * - ``wc_lclk``
     - 35/35 (100.0%)
     - 12/12 (100.0%)
   * - ``wc_msg*``
     - 1074/1127 (95.3%)
     - 416/461 (90.2%)
   * - ``wc_pdelay*``
     - 1003/1014 (98.9%)
     - 292/305 (95.7%)
   * - ``wc_rx_dispatch*``
     - 436/444 (98.2%)
     - 209/218 (95.9%)
   * - ``wc_sync``, ``wc_sync_*``
     - 801/802 (99.9%)
     - 406/414 (98.1%)
   * - ``wc_port_rx*``
     - 204/208 (98.1%)
     - 82/91 (90.1%)
   * - ``wc_port_tx*``
     - 126/131 (96.2%)
     - 61/66 (92.4%)
   * - ``wc_gptp``
     - 18/18 (100.0%)
     - 2/2 (100.0%)
   * - Total
     - 4556/4652 (97.9%)
     - 1915/2017 (94.9%)

The run took 3,429 s on 8 cores, of which the builds took 727 s. Nearly
all of the rest was the 20 runs of ``tb_wc_chain``, which ran eight at a time
until the 900 s limit stopped them.

Current design
~~~~~~~~~~~~~~

The whole set has not been run on the current design, and the target is not
shown to be met. The machine was shared with several other build and
simulation jobs (load average 30 to 50 on 8 cores). A build of the system
testbench took 22 minutes of wall time and one of the chain about 80, so the
lists below are what finished. They were run by ``run_coverage.sh`` with its options, one list set
per call, and the data of the calls were merged with ``verilator_coverage``
and reported by ``report.py``.

.. list-table::
   :header-rows: 1

   * - List
     - Runs
     - Passed under Verilator
   * - ``dv/system/tests.list``
     - 27
     - 27
   * - ``dv/unit/tio/tests.list``, ``dv/unit/vclk/tests.list``
     - 38
     - 38
   * - ``dv/top/tests.list``
     - 20
     - ``bfm_selftest`` only. No chain test was run to its end (below).
   * - ``dv/net/tests.list``
     - 2
     - Not run. ``net_bmca_model`` holds no RTL, and ``net_lock2`` simulates
       four instances, so it is slower than the chain.
   * - Other unit lists and ``dv/formal/tests.list``
     - 275
     - Not run on this design. A run of them was started and stopped after
       six of its 26 builds, to keep within the memory of the shared machine.

The passing runs of these lists give 5,567 of 6,959 lines (80.0%) and 2,248
of 3,198 branches (70.3%), so the target is missed on this measurement. The
system runs compile every file of ``rtl/wc_gptp.f``. Summed per unit:

.. list-table::
   :header-rows: 1

   * - Unit (files)
     - Lines
     - Branches
   * - ``rtl/common``
     - 56/57 (98.2%)
     - 27/28 (96.4%)
   * - ``wc_alu*``
     - 227/228 (99.6%)
     - 96/97 (99.0%)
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
   * - ``wc_sync``, ``wc_sync_*``
     - 527/998 (52.8%)
     - 173/512 (33.8%)
   * - ``wc_tio*``
     - 580/581 (99.8%)
     - 384/393 (97.7%)
   * - ``wc_vclk``
     - 106/108 (98.1%)
     - 41/44 (93.2%)
   * - ``wc_port_rx*``
     - 196/208 (94.2%)
     - 74/91 (81.3%)
   * - ``wc_port_tx*``
     - 350/427 (82.0%)
     - 129/186 (69.4%)
   * - ``wc_gptp``
     - 24/24 (100.0%)
     - 2/2 (100.0%)
   * - Total
     - 5567/6959 (80.0%)
     - 2248/3198 (70.3%)

Every unit below 90% in either figure has a unit list of its own that was not
run on this design (``wc_bmca``, ``wc_msg``, ``wc_pdelay``, ``wc_rx_dispatch``,
``wc_servo``, ``wc_sync``, ``wc_port_rx`` and ``wc_port_tx``). The last full
run measured those that existed then at 90 to 100%, through those lists. We have not reviewed their missing
points region by region, because that needs a run over every list first, and
no exclusion was added. The time I/O and domain clock units, whose lists were
run, reach 99.8% and 98.1% of lines and 97.7% and 93.2% of branches.

``sys_regs_randinit``, ``sys_axil_randinit`` and ``e2e_randinit`` stopped
earlier at the Gray-step assertions of ``wc_afifo_fill``, in the first clock
edge after a reset from a random state. That was a fault of the design's
checkers, which were enabled by a side reset that kept its random level until
its first clock edge. They are now disabled while either reset input is low.
With that fix ``sys_regs_randinit`` (seeds 3 and 4) and
``sys_axil_randinit`` (seed 4) pass under Verilator. ``e2e_randinit`` has not
been rerun under Verilator, because no chain run ends in the time we had.

``tio_time_bus`` failed under Verilator only, on a race in its testbench. The
time bus is combinational, and the test changes its inputs at the falling
edge, where the checker also sampled it. The simulator settled the bus before
the checker ran and Verilator did not. The checker now samples at the rising
edge, where the inputs have been steady for half a cycle, and the test passes
in both tools. ``tio_corners`` (seed 1) failed under Verilator only because
Verilator draws a different ``$urandom`` stream, and with it a LocalClock load
at which a trigger with a period over one second output its next edge at
once. The simulator fails the same way with that load. This was a fault of the
time I/O unit and it is fixed.

Top-level testbench under Verilator
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Three testbench faults stopped ``bfm_selftest`` and the chain runs earlier,
and all three are fixed:

- Verilator 5.052 takes the right-hand side of an intra-assignment delay
  (``q <= #d x``) when the delay ends, not when it starts, as a small test
  showed. The cable model used it for data and clock, so at the far end the
  data had no delay while the clock had, and no frame crossed a cable intact.
  The cable model now queues every change with its value and plays it out at
  its due time.
- Every testbench clock starts low from its declaration with no event at
  time 0, so the first edge comes after the reset pulse of the harness.
- The nodes waited on the size of a queue in another module. They now wait on
  an event of the line models.

``bfm_selftest`` passes under Verilator. The chain runs work but are slow.
``e2e`` (seed 1) on the earlier build (C++ ``-O1 -fno-inline``) reached
asCapable on every port at 443.8 us with no error, after 1,414 s of CPU,
about 0.31 us of simulated time per CPU second. ``e2e`` needs about 1.5 ms.

We then built the chain at ``-O2`` and sampled a run with ``perf`` for 90 s of
CPU during bring-up. The ``-O2`` build was no faster: after 603 s of CPU it
had not yet reached the 180 us at which the test enables the ports. The
profile shows where the time goes:

.. list-table::
   :header-rows: 1

   * - Share of CPU
     - Where
   * - 40%
     - Committing the nonblocking assignments of the AXI4-Lite master's tasks.
       Verilator copies such an assignment to every call site of the task,
       and the chain tests hold about 600 calls per instance, so the clock
       edges of the harness checked about 9,800 pending-assignment flags.
   * - 9%
     - Sampling values for the design's concurrent assertions, once per time
       step.
   * - 9%
     - Computing the triggers of the time step and the active region.
   * - 6%
     - Resuming the processes of the clocks, cables and line models. Each
       instance, partner and cable has its own clock phase, so almost every
       edge is a time step of its own.
   * - about 30%
     - The logic of the two instances.

``--x-assign unique`` costs nothing at run time here, because the evaluated
code holds no random assignments, and the coverage counters are single
increments inside the blocks above. Threads were not tried on the shared
machine.

The AXI4-Lite master now drives its outputs from one process, and its tasks
set the values to drive with blocking assignments, so there is one
nonblocking assignment per output. The outputs change in the same time step
as before. ``e2e`` and ``bfm_selftest`` pass with it in the simulator, and
``bfm_selftest``, built with the top-level options, passes under Verilator. The effect on the chain's speed has not been measured,
because a rebuild of the chain takes longer than the time we had. Even with
that share gone, a chain run needs more than 15 minutes of CPU, so
``TOP_RUN_TIMEOUT`` is 7,200 s. The remaining costs per time step are fixed by
the many clock phases and the two designs, which the tests need.

Running
-------

``make coverage`` runs the whole flow. ``TESTS="name ..."`` and
``TEST_LIST=file`` select tests as they do for ``make test``. Everything is
written under ``build/coverage``: the report (``report.txt``), the merged data
(``merged.dat``), annotated sources (``annotated/``), and a log per build and
per run.
