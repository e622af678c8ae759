Synthesis and sign-off
======================

Synthesis takes the whole design at the ASAP7 slow corner with
``syn/wc_gptp.sdc``, and place and route takes the synthesized netlist in one
piece with ``syn/config.mk`` and the same SDC, although it is past 40,000
cells. The tools that run each step are listed in ``tools/README.rst``.

Timing figures of synthesis
---------------------------

Synthesis gives two timing figures, and we count the first. Its estimate of
the layout adds the wires, the clock tree and the buffers that layout will put
on nets of high fan-out, and it is the figure synthesis builds the netlist to.
A clock is met when no path of it has negative slack by the estimate. The
second figure times the same netlist with ideal clocks and wires by fan-out,
before repair. It leaves out the buffer trees that synthesis hands to layout,
so a small cell can drive 14 to 40 pins, and it is negative on most paths
that the estimate calls just met. We give it beside the counted figure as a
measure of how much the netlist relies on layout's buffering. The routed
layouts so far bore the estimate out: paths that missed by up to 1 ns with
ideal clocks met setup after routing.

The shims' slot accumulators and the XGMII receive front end miss by up to
0.87 ns with ideal clocks before repair. They meet by the estimate, and the
routed layout meets setup on every clock at both corners, so they were not
pipelined.

Layout
------

Repair works at the slow corner (WC), and the sign-off report
(``syn/pnr_report.tcl``, read by ``syn/pnr_check.py``, which fails on a missing
or unparsed section) times the routed layout at the slow and the fast corner
(WC and BC). Every port has a minimum and a maximum delay, each with its
reason in the SDC, and the crossings keep their one-period limits with no
hold check. The RAM macros are shifted so that their pins sit between two M5
tracks and no power stripe runs along a pin edge, which removed the router
faults at the register-file pins of earlier layouts, and hold is repaired
with an 80 ps margin. Detailed routing runs with seed 7 (``OR_SEED`` in
``syn/config.mk``), because the default seed left two end-of-line spacing
faults on M5 on an earlier netlist. The flow took about 6 minutes on four
threads.

Netlist chain test
------------------

``make gate-chain`` runs the chain testbench of the top-level verification
page with instance B as the synthesized netlist and A as RTL (test
``gate_chain``, file list ``dv/gate/chain_netlist.f``). B relays what A sends
it, so every relay path the test shows runs through the netlist. ``make pnr``
runs the same test on the netlist of the layout, which keeps every module's
ports. The netlist's modules are renamed with a suffix, so its top
``wc_gptp_netlist`` sits beside the RTL ``wc_gptp``, and the harness puts it in
place of the instance that ``WC_GATE_INST`` names. The RTL is unchanged. Every
register of the netlist starts unknown, and the cells have no delays.

The intervals are the shortest the registers take, -12 (244 us) for Sync and
Pdelay_Req on every port. The neighborRateRatio window is a single exchange
by the peer delay specification, and the default meanLinkDelay threshold of
800 ns lies above every cable delay, so asCapable rises at the second
exchange, which is as early as that specification allows. Both LocalClocks
are loaded 20 us before a boundary of the 2^-12 s timer slots, so each port
sends its first Pdelay_Req about 20 us after it is enabled. Announce and Signaling keep their reset intervals,
because domain 0 runs with external port configuration and needs neither.

B's master ports are 0 to 7 (1G) and 9 (10G), and ports 1, 3, 5, 7 and 9 are
set in ``ONE_STEP_ENABLE``. The test goes through these steps:

#. Both instances come up. ``AS_CAPABLE`` of A and B must read 0x3FF, and the
   model must have seen two exchanges of every port of B as initiator.
#. Once the model is calibrated, the grandmaster sends four two-step Syncs
   30 us apart, every third with a negative correction. Every master port of B
   must send each of them two-step with its Follow_Up, at 1G and at 10G.
#. The grandmaster sends four one-step Syncs, which A relays one-step on port
   8. B's one-step ports must send each one-step with no Follow_Up, and its
   other ports two-step with a Follow_Up.
#. No relayed correction of either instance may be left unchecked by the
   model, and each must lie within 1 ns of the model's range. Every frame goes
   through tshark, as in the other chain tests.

From the end of its first reset, every output of B is checked for unknown and
high-impedance bits on every edge of its clock (``wc_gate_xcheck``). The
AXI4-Stream, AXI4-Lite, time bus, pulse and interrupt outputs are sampled on
the core clock, and the transmit pins of each port on its transmit clock. A
single unknown bit fails the test. So does the chain's watchdog, which is set
to 1.44 ms of core cycles. In the RTL form, ``irq`` forced to X for 20 ns in
one run and port 3's ``gmii_txd_out`` forced to Z for 20 ns in another each
raised the check's errors, and the second run, which went to its end, failed
with two unknown cycles counted.

The same test with both instances as RTL is ``gate_chain_rtl`` of
``make test-long`` (file list ``dv/gate/chain_rtl.f``).

.. list-table::
   :header-rows: 1

   * - Item
     - Result
   * - run on a netlist of 165,169 cells from ``make synth`` (``make gate-chain``, seed 1)
     - passed. 833.4 us of simulated time, 1,455 CPU seconds and 37 minutes
       of wall time at 64% of one core on a loaded machine. An earlier run of
       the same script call took 1,388 CPU seconds and 25 minutes at 92%, with
       the same results
   * - run on the netlist of ``make pnr``, 180,289 cells with every
       module's ports kept (seed 1)
     - passed, 200 checks. 574 CPU seconds and 7 minutes of wall time
       on a loaded machine. Before the job slots of ``wc_sync_job`` reset
       their control fields, B's ``m_axis`` outputs went unknown at 486.4 us
       on such a netlist, because an unreset field of a job slot that was
       never started made the slot's stale and record-busy flags unknown
   * - the same test with both instances as RTL (``gate_chain_rtl``, run
       alone from the ``make test-long`` list)
     - passed, 218 CPU seconds (design before the offer hold)
   * - asCapable of every port of B
     - at 273.8 us, 270 us after the ports were enabled
   * - relays of B
     - 72 relayed Syncs: 36 two-step of a two-step upstream on the nine master
       ports, 16 two-step of a one-step upstream on ports 0, 2, 4 and 6, and 20
       one-step on ports 1, 3, 5, 7 and 9. With those of A, 144 relayed
       corrections were checked (88 Follow_Ups and 56 one-step Syncs), none
       beyond the model's range
   * - time error of B's hop alone
     - worst 2.58 ns against 10 ns
   * - frames decoded by tshark
     - 436 of 436

Netlist sign-off
----------------

The layout takes the synthesized netlist as it is, and synthesis keeps every
module with the ports of its RTL and optimises nothing across them. So one
netlist stands between the RTL and the layout, and ``make pnr`` links the two
with two kinds of equivalence proof (``tools/README.rst`` names the tools):

- the routed netlist against the synthesized netlist, whole
- the RTL against the synthesized netlist, one unit at a time

A unit proof takes the whole top with every instance of one unit as built and
every other unit as a black box, compared at its pins in both designs. The
top's own logic and wiring, and the small modules that several units share
(the synchronizers and the reset synchronizer), are part of every proof.
``wc_rx_dispatch`` is the exception. In its place its proof gave no answer in
569 s, so it is proved apart, as a top of its own against its RTL with every
input free, which claims more. It stays a box in the twelve other proofs, and
they cover its wiring. Its parser and drain cannot be boxed in a proof of the
wrapper, because the wrapper hands them type parameters, which a black box
does not take.

Every proof starts from a reset of every clock domain and matches registers by
their function, not by name. A pass therefore says that the two designs give
the same outputs in every cycle after such a reset. The proofs leave out:

- the contents of the RAM macros. Each macro is a black box compared at its
  pins in both designs, so the wrappers' wiring to the pins is proved. The
  tests run the project's own models of the macros.
- pulses on clocks and resets and the crossings between clocks. The design has
  21 clocks, so the checker's pulse rule is off in every proof that sees more
  than one clock, and the synchronizers are proved as logic only. The proof of
  ``wc_rx_dispatch`` apart has one clock and keeps the rule.
- whatever happens before the first reset ends.
- unknown values. The proofs are two-valued, so they say nothing of how an
  unknown from an unreset register or an unwritten RAM word travels through
  either design in simulation.

Keeping the ports costs some area. On the design before the one-step mode
per Sync, the netlist with kept ports had 184,454 cells against 165,169,
22,407 flip-flops against 22,157 and 4.1% more area (31,486.6 against
30,243.5 by the synthesis estimate), and it met the core clock by the estimate
with 126 ps to spare against 19 ps. Its layout met every clock at both
corners (core setup slack 135 ps at WC). We accept the cost, because the
netlist without kept ports could be proved neither against the RTL nor
against the netlist with kept ports (no answer in 3,000 s and 1,684 s).

A proof has to fail on a real difference, and we checked that on copies of
the netlists of the design before the one-step mode per Sync, each with one
inverted gate:

.. list-table::
   :header-rows: 1

   * - Copy
     - Proof
     - Result
   * - synthesized netlist, the NAND2 into the D pin of ``cnt_valid`` in
       ``wc_rx_dispatch`` made an AND2
     - ``wc_rx_dispatch`` apart
     - not equivalent in 25 s (403 s for the unaltered netlist)
   * - routed netlist, the same gate
     - routed against synthesized
     - no answer after 20 minutes, when it was stopped. From reset the
       difference shows only after a frame has come in through a receive
       port. An undecided proof fails ``make pnr`` as well.
   * - routed netlist, the NOR2 that drives ``xgmii_txd_out[56]`` made an OR2
     - routed against synthesized
     - not equivalent in 33 s, with the changed cell named (45 s for the
       unaltered netlist)

Results
~~~~~~~

From one run of ``make pnr`` on the final design (with the Follow_Up room of
DR-36 on the design review page), from an empty build folder, with four
threads for layout on a machine that ran simulations and other work at the
same time, so the wall times are longer than on an idle machine:

.. list-table::
   :header-rows: 1

   * - Step
     - Result
     - Wall time
   * - synthesis
     - 190,481 cells, 23,889 flip-flops, estimated area 35,188.6. The core
       clock is met by the estimate with 63 ps, on a path from the state
       register of the ``wc_alu`` divider to a register of ``wc_tio_seq``
     - 3 minutes
   * - layout
     - every net routed, no router DRC violation, no wiring fault; 265,256
       standard cells and 13 RAM macros, cell area 28,268 um2 in a die of
       90,435 um2
     - 20 minutes
   * - setup and hold, WC and BC
     - no negative slack on any of the 21 clocks (table below), core setup
       114.3 ps at WC
     - with the layout
   * - routed netlist against the synthesized netlist
     - equivalent
     - 24 s
   * - RTL against the synthesized netlist, 13 proofs
     - every unit equivalent: ``wc_alu`` 25 s, ``wc_bmca`` 48 s, ``wc_csr``
       24 s, ``wc_lclk`` 7 s, ``wc_msg`` 71 s, ``wc_pdelay`` 26 s,
       ``wc_port_rx`` 46 s, ``wc_port_tx`` 40 s, ``wc_rx_dispatch`` apart
       89 s, ``wc_servo`` 22 s, ``wc_sync`` 125 s, ``wc_tio`` 49 s,
       ``wc_vclk`` 9 s
     - 10 minutes
   * - netlist from unknown state (``tb_gate_reset``)
     - every control and data output known in each of 2,000 core cycles
       after reset
     - 19 CPU seconds
   * - chain test with instance B as the netlist (``gate_chain``)
     - passed, 200 checks: asCapable of every port of A and B at 273.7 us,
       144 relayed Follow_Ups and 56 one-step Syncs checked (two-step and
       one-step at 1G and 10G), none beyond the model's range, B's hop
       within 3.54 ns, 436 frames decoded by tshark, no unknown bit on a
       checked output
     - 29 minutes (979 CPU seconds)
   * - whole run
     - passed
     - 1 hour 2 minutes

The design before this one (the relay banks and the Follow_Up queue of DR-28
to DR-35) passed every step in 1 hour 51 minutes on a more loaded machine:
23,769 flip-flops, met by the estimate with 34 ps, core setup slack 115.6 ps
at WC.

Worst slack in picoseconds by clock group, at the slow (WC) and fast (BC)
corners:

.. list-table::
   :header-rows: 1

   * - Clocks
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
   * - ``clk`` (2.222 ns)
     - 114.3
     - 130.0
     - 745.0
     - 65.5
   * - ``gmii_rx_clk_0`` to ``_7`` (8 ns)
     - 1,673.5
     - 151.2
     - 1,959.2
     - 74.5
   * - ``gmii_tx_clk_0`` to ``_7`` (8 ns)
     - 1,834.0
     - 155.7
     - 2,037.7
     - 76.9
   * - ``xgmii_rx_clk_0``, ``_1`` (6.4 ns)
     - 1,751.6
     - 164.7
     - 2,000.4
     - 76.7
   * - ``xgmii_tx_clk_0``, ``_1`` (6.4 ns)
     - 1,523.3
     - 163.6
     - 2,057.5
     - 70.3
