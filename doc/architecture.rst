Architecture
============

Whitecap-gPTP sits beside the MACs of a ten-port TSN bridge and runs IEEE
802.1AS-2020 in hardware. It snoops every receive interface, sits in line on
every transmit interface, and hands its own gPTP frames to each MAC's
highest-priority queue over AXI4-Stream. Software only configures it and reads
its counters.

Per-port logic is kept to what must run at line rate: timestamping, address
and EtherType match, the FCS check and, on transmit, the one-step correction.
Everything else runs in the 450 MHz core clock on shared engines: one parser,
one arithmetic unit and one frame builder. Per-port and per-domain state lives
in single-port RAMs wherever it is not needed every cycle, because forty copies
of anything wide would not fit the flip-flop budget.

.. code-block:: text

    GMII/XGMII rx -> wc_port_rx x10 -> FIFO -> wc_rx_dispatch -+-> wc_pdelay -+
                                                               +-> wc_sync ---+-> wc_alu
                                                               +-> wc_bmca ---+
    MAC tx -> wc_port_tx x10 -> PHY tx                                        |
               |  tx timestamps                                               |
               v                                                              |
    MAC queue <- AXI4-Stream <- wc_msg (timers, sequenceIds, builder) <-------+
    completions ------------->
    wc_lclk  -> cycle count (Gray) to every port, LocalClock to the core
    wc_csr   -> register image to every unit, counters, interrupts (AXI4-Lite)

Clocks and resets
-----------------

The core runs on ``clk``. Each port has a receive and a transmit clock of its
own (125 MHz GMII, 156.25 MHz XGMII), and every clock has its own active-low
asynchronous reset. Crossings use three wrappers only: a two-flop synchronizer
for Gray counts and levels, an asynchronous FIFO with Gray pointers, and a
request/acknowledge handshake for a held register. The FIFO flushes both sides
while either side is in reset and accepts nothing until both are out, so a
port half in reset looks to the core like a link that is down.

Time bases
----------

LocalClock (``wc_lclk``) is free running: 48-bit seconds, 30-bit nanoseconds
and a 16-bit fraction, advanced by an increment register every core cycle and
never adjusted after it starts. Alongside it runs a 20-bit count of core cycles,
Gray coded and synchronized into every port half. A port samples this count at
the start of frame, so a raw timestamp is 20 bits plus the byte lane on XGMII.
The arithmetic unit turns it into LocalClock time within a few microseconds,
well inside the 2.33 ms wrap of the count.

Durations (residence time, link delay, corrections) are signed 64-bit counts of
ns x 2^16, the correctionField format. Rate ratios travel as ``(ratio - 1) x
2^41`` in 32 bits, the format of cumulativeScaledRateOffset.

Receive path
------------

``wc_port_rx`` matches the gPTP destination address and EtherType, drops every
other frame at once, checks the FCS and packs the PTP message into 64-bit words
followed by a trailer word with the timestamp and status. Its FIFO is four
words deep on GMII and eight on XGMII, where a word arrives every 6.4 ns.
``wc_rx_dispatch`` drains the FIFOs into two receive slots per port, parses and
validates the header, and presents one message at a time to the unit that owns
its type. The receive path is specified in :doc:`receive`.

Peer delay and Sync relay
-------------------------

``wc_pdelay`` runs the requester and responder of every port and serves all
domains with one measurement per link (the common mean link delay service). It
gives each port its meanLinkDelay, neighborRateRatio and asCapable state
(:doc:`peer_delay`). ``wc_sync`` pairs Sync and Follow_Up from each domain's
slave port, asks for a Sync on every master port as soon as the Sync arrives,
and computes each master port's Follow_Up correction once its egress timestamp
and the upstream Follow_Up are both known (:doc:`sync_relay`). Each relay
keeps its values in a bank of its own in the context RAM, and each Follow_Up
request carries all that its frame needs, the Follow_Up information TLV
fields included. A Follow_Up whose Sync was reported late, or that waits
behind a stalled MAC, thus carries its own Sync's values however many Syncs
have followed it. ``wc_sync`` also tells ``wc_msg`` how many Follow_Ups each
port and domain may still be owed, so that ``wc_msg`` sends no Sync whose
Follow_Up it could not keep (see Transmit path). One stalled port therefore
holds up only its own frames. In a domain where this system is grandmaster it
originates the Syncs itself, with the domain time at egress in each
Follow_Up.

Transmit path
-------------

A transmit request is a pending flag per port, domain and message kind, with
the data the frame needs written beforehand into the context RAM. Requests
therefore never wait on a busy port. ``wc_msg`` serves the flags of each port,
builds the frame from its template into the port's transmit slot and streams it
to the MAC. ``wc_port_tx`` timestamps every gPTP frame at the start of frame and
reports the raw timestamp with the frame's messageType, domain and sequenceId,
which ``wc_msg`` matches to its records and hands to the owning unit
(:doc:`transmit`). The context RAM has 512 words of 256 bits in two 256 x 256
macros. The lower macro holds the 40 port-domain contexts with the port and
domain words. The upper one holds the relay banks, which only ``wc_sync``
uses, a second Follow_Up body per port and domain, and a word of TLV fields
beside each of the two Follow_Up bodies.

A port and domain thus has two places for Follow_Ups, and the Follow_Up guard
of ``wc_msg`` names the last two Syncs it sent two-step. ``wc_msg`` picks a
Sync of a port and domain only while every Follow_Up it may then owe fits the
two places and is still named by the guard when it is built. A Follow_Up
request of ``wc_sync`` therefore always finds a place, and a port whose MAC
holds its completions delays only its own Syncs of the domain.

A one-step Sync needs its correctionField final when its last byte passes the
shim, which is under 30 byte times after the start of frame. So the correction
is prepared before the frame is committed and the shim finishes it with one
add. The prepare runs once per one-step Sync and domain, however many master
ports send it one-step. ``wc_sync`` computes, on the ALU's one-step channel, the
correction P of a frame stamped at a reference count a little ahead of the
present one, the correction gained per count (the step) and the extra for a
start in lane 4. The request that carries them stays on the relay's transmit
channel until ``wc_msg`` has loaded every slot it feeds, so that request is the
one source register. ``wc_msg`` starts the slot handshakes of all one-step
master ports in the same cycle. Each port's slot also gets the port's own
sequenceId and egress latency, and the shim adds the latency to P as it takes
the slot. From the reference count on, the shim adds the count advance times
the step, and at the start of frame it inserts the sum and corrects the FCS. A
port whose slot cannot be loaded in time sends the Sync with twoStepFlag set,
and a Follow_Up follows it. The shim's report carries the twoStepFlag with which
each frame left, and ``wc_sync`` sends a Follow_Up exactly for the Syncs whose
report has it set. The Follow_Up therefore never depends on the one-step
register, which software may write while Syncs are in flight.

Adding the egress latency unscaled by the rate ratio leaves an error of the
latency times the rate offset, 20 ps for 100 ns of latency at 200 ppm, which
is far inside the 1 ns that a relayed correction is allowed.

Arithmetic
----------

``wc_alu`` is the only arithmetic block for time products. It holds the one
multiplier array of the design, a pipelined 96-bit adder and a radix-4 divider,
and serves its clients in a fixed priority (:doc:`arithmetic`).

Domain clocks and the time bus
------------------------------

No domain keeps a counter. ``wc_vclk`` holds each domain clock as a line over
LocalClock (an anchor instant, the domain time there and a rate), and
``wc_servo`` is its only writer. The servo runs one PI loop per domain on a
shared sequencer through its ALU channel and writes each new anchor, rate and
time-bus increment as one update, which applies in the cycle where LocalClock
reaches the new anchor instant. The domain time is continuous across a rate
change, and only an explicit step moves it backward.

The time-bus copy of the selected domain is advanced by a per-cycle increment
held with a 40-bit nanosecond fraction, while the exact increment ``increment
x (1 + rate)`` needs about 57 fraction bits. With a non-zero rate held for long
(holdover, or this system as grandmaster), the rounding drifts up to 2^-41 ns a
cycle in one direction, which is 17.7 ns a day at 450 MHz. So the copy is
compared with the offset-and-rate formula at every update of its domain, which
the servo re-anchors at least every 0.6 s in every state, holdover and
grandmaster included, and the increment is trimmed by one least significant bit
until the difference is gone. The copy is never stepped by that comparison, so
the time bus stays continuous.

The servo keeps its coefficients, thresholds and set value in a small register
file, because its flip-flop allocation cannot hold them beside a sample. For
the same reason each domain's latest sample waits in a word of a small RAM
until the sequencer takes it, so samples of all four domains may arrive
together. The design is specified in :doc:`clocks`.

Roles
-----

``wc_bmca`` drives the role of every port in every domain, by the best master
clock algorithm or, in a domain with external configuration enabled, from the
desired role registers. A port that is down, not asCapable, or whose neighbor
is not gPTP-capable in a domain other than number 0 is disabled there. The
unit also keeps each domain's path trace and asks ``wc_msg`` for Announce and
Signaling frames (:doc:`bmca`).

Interfaces between the units are listed in :doc:`units`, and everything seen at
the block's own ports and registers in :doc:`interface`.

Flip-flop budget
----------------

The whole block must stay under 25,000 flip-flops. Each unit has a share, and
a unit that grows past its share is restructured rather than the budget
changed. The counts that synthesis gives for each unit are in the README
beside ``make synth``.

.. list-table::
   :header-rows: 1

   * - Unit
     - Allocation
   * - ``wc_port_rx``
     - 400 per GMII port, 800 per XGMII port (4,800 in all)
   * - ``wc_port_tx``
     - 550 per port (5,500 in all)
   * - ``wc_csr``
     - 2,500
   * - ``wc_msg``
     - 2,000. Synthesis (``make synth``) puts it over its share, because each
       port's output register holds ``tkeep`` and the frame tag beside
       ``tdata`` (80 flip-flops) so that every ``m_axis`` output comes
       straight from a flop, and every port and domain keeps its Follow_Up
       room in three flip-flops
   * - ``wc_alu``
     - 1,500
   * - ``wc_bmca``
     - 1,500
   * - ``wc_tio``
     - 1,500
   * - ``wc_sync``
     - 1,200. Synthesis (``make synth``) puts it over its share, mostly for
       the old-relay entries of every port and domain (840 flip-flops)
   * - ``wc_rx_dispatch``
     - 1,000
   * - ``wc_vclk``
     - 1,000
   * - ``wc_pdelay``
     - 800
   * - ``wc_servo``
     - 600
   * - ``wc_lclk``
     - 300
   * - Margin
     - 800

Relay latency budget
--------------------

A Sync must leave every idle master port within 1.5 us of its start of frame
on the slave port. The worst case is a one-step Sync with its Follow_Up
information TLV received at 1G. Its 94 bytes from the end of the SFD to the
end of the FCS take 0.752 us to arrive. The rest is split as below.

.. list-table::
   :header-rows: 1

   * - Share
     - Budget
   * - Reception of a 94-byte frame at 1G
     - 0.752 us
   * - Core, from the last FCS byte in to the last master port's ``tlast``
     - 0.44 us: receive crossing and parse about 0.07 us, the one shared
       prepare about 0.1 us, the slot handshakes of all ports at once about
       0.03 us, and nine frames of twelve words built and streamed from both
       buffer banks
   * - MAC queue and transmit latency, preamble included
     - 0.3 us
   * - Margin
     - 8 ns

A prepare per port does not fit. Nine prepares in turn took 0.39 to 0.47 us
alone in the unit test of the earlier design.
