Time I/O
========

``wc_tio`` turns the domain clocks of ``wc_vclk`` into pins. Each domain
drives a PPS output and two periodic triggers, four event pins are timestamped
into a FIFO that software reads, and the time bus carries the running time of
one selected domain. There are no per-domain counters. Every edge and every
timestamp is computed through the time I/O channel of the ALU
(``ALU_CLIENT_TIO``, lowest priority) from the domain's anchor, and the outputs
compare the result with LocalClock (``now``) every cycle.

A domain clock is valid while ``anchor_valid[d]`` is high. Its time at
LocalClock ``t`` is given by the anchor ``(L, D, r)``::

   D(t) = D + (t - L) x (1 + rate / 2^41)

Pulse outputs
-------------

Each domain ``d`` has three outputs: ``pps_out[d]`` and ``trigger_out[d][i]``
for ``i`` = 0, 1. Each output follows a schedule of rising edges at domain
times ``E_k = S + k x P`` for whole ``k``, each followed by a falling edge at
``E_k + W``. For a trigger, the start ``S``, period ``P`` and width ``W`` are
registers. The PPS output uses ``S`` = 0, ``P`` = 1 s and its own width
register, so it rises at every whole second of domain time. No edge comes
before ``S``.

An edge at domain time ``E`` is output in the first ``clk`` cycle whose
``now`` is at or after ``t(E)``, the LocalClock time at which the domain clock
reaches ``E``. The output is registered and changes in that cycle. For example,
with ``L`` = 100 s, ``D`` = 5000 s, a rate of zero and an increment of exactly
2 ns, the PPS edge of domain second 5001 has ``t`` = 101 s, and ``pps_out``
rises in the first cycle in which ``now`` reads 101.000000000 s or later.

An output runs while its enable bit in ``D_CTRL`` is set, the domain clock is
valid and its settings are valid: ``1 <= W < P`` and a start nanoseconds value
below 10^9 for a trigger, ``1 <= W < 10^9`` for PPS. In every other case the
output is low, and a pulse in progress ends at once.

Edge computation
~~~~~~~~~~~~~~~~

A recompute of domain ``d`` latches ``T0 = now`` and evaluates ``D(T0)`` with
the current anchor. For each running output it then picks the next rising edge
``E`` and loads its LocalClock time ``t(E)`` and that of ``E + W`` into the
output. ``t(E)`` is formed as ``T0 + (E - D(T0)) / (1 + r)``. Every output
keeps the domain time of its next edge, so a recompute moves an edge only in
LocalClock and never changes which edge comes next, except by the rules below.

The next edge is chosen as follows. ``C`` is the kept edge, or the kept edge
plus ``P`` once its pulse has been output:

.. list-table::
   :header-rows: 1

   * - Case
     - Next edge
   * - No kept edge (output just enabled, settings written, clock just valid)
     - the first ``E_k`` at or after ``D(T0)``
   * - ``-P < C - D(T0) <= P``
     - ``C``
   * - otherwise (the domain clock was stepped by more than a period)
     - the first ``E_k`` at or after ``D(T0)``

So a servo update, which keeps the domain time continuous, only moves the
LocalClock time of the next edge. A step forward by less than a period keeps
the next edge, which is then output at once, late. A step back by less than a
period that lands after the last edge does not repeat it. One that lands
before it outputs that edge again. A larger step in either direction
realigns the schedule to the new domain time. A start more than 2^30 ns ahead
of ``D(T0)`` is not loaded. The output waits, and a recompute runs again
100 µs later.

A recompute of a domain runs after every anchor change of that domain
(``anchor_changed[d]``, which covers servo updates and steps), when its clock
becomes valid, when an enable or setting of the domain is written, and after
every falling edge of one of its outputs. Pending recomputes are served round
robin over the domains, alternating with event conversions.

A pulse that has started keeps the falling edge it was given, even if the
anchor changes during the pulse. The change applies from the next pulse on.
Until a recompute has loaded new times, an output keeps its old ones. If an
edge is output from the old times while a recompute of its domain runs, that
output's result is dropped and it is recomputed after its pulse, so no edge is
ever output twice, except after a step back past it. For the same reason a
recompute leaves an output alone when its loaded rising edge is due within 63
increments of LocalClock (140 ns), and that edge goes out from the old times.

Accuracy and timing
~~~~~~~~~~~~~~~~~~~

The LocalClock time of an edge is computed within 0.02 ns of ``t(E)``, so an
edge whose ``t(E)`` lies within 0.02 ns of a cycle's ``now`` may come one
cycle late or early. Rates up to 2^31 / 2^41 (977 ppm) in magnitude are
handled. Domain times and trigger starts must lie within 2^31 s (68 years) of
each other.

With the ALU's other channels idle, a recompute of one domain takes at most
700 cycles (the longest, with an anchor 4 s or more old and all three outputs
realigned), and all four domains with an event conversion between each take
under 3,300 cycles. Edges are therefore on time when ``P - W`` is at least
10 µs and ``W`` at least 100 ns. Under heavy load from higher-priority ALU
clients, or with shorter settings, edges can come late. They are never output
twice, except after a step back past them. A kept edge more than a period in
the past is skipped by the realignment rule.

The unit tests measured at most 487 cycles per recompute with the ALU idle, and
1,578 cycles with each of the four other channels requesting in 20% of cycles.
An event conversion took 50 to 105 cycles.

Event capture
-------------

Each event pin passes through a two-flop synchronizer (``wc_sync2``). A rising
edge on a pin whose bit is set in ``EVT_CTRL`` is an event. Its timestamp is
the value that ``now`` takes at the ``clk`` edge at which the synchronizer's
first flop first captured the high level, so the two cycles of synchronizer
latency are removed. The timestamp is converted to domain time with the anchor
of the domain selected by ``regs.time_bus_domain`` when the conversion starts,
which is normally within a microsecond of the event. The conversion must start
within 2^20 cycles (2.3 ms) of the event, because the unit keeps the capture
cycle as a 20-bit count.

Events that occur in the same cycle on several pins share one timestamp and
are written into the FIFO in pin order, lowest pin first. Events of different
cycles are written in the order of their timestamps. A FIFO entry holds the
pin, the nanoseconds and bits 31:0 of the seconds of the domain time. The
fraction is dropped (the timestamp is resolved to one cycle anyway), and the
upper seconds are those of the time bus.

The FIFO holds ``CFG.event_fifo_depth`` entries (64 in the product build). An
event is dropped, and counted, when the FIFO is full at the time it is
written, when the capture queue ahead of the converter is full (it holds four
capture cycles), or when the selected domain has no valid clock. A drop
increments ``EVT_DROPPED``, sends a counter event (source ``EVT_SRC_TIO``, kind
``CNT_DISCARD``, reason ``RSN_EVENT_OVERFLOW``, port 0, messageType 0xF) and
raises ``IRQ_EVENT_OVERFLOW``. ``IRQ_EVENT`` is raised when an entry is
written into an empty FIFO.

Software reads an entry with ``EVT_SEC`` and then ``EVT_NS``. The read of
``EVT_NS`` removes the entry. A read of ``EVT_NS`` when the FIFO is empty
returns 0xFFFFFFFF and removes nothing, and ``EVT_SEC`` then returns zero.
Reads may follow each other in back-to-back cycles, and a write into the FIFO
in the cycle of a read does not change the entry read.

Time bus
--------

``time_seconds`` and ``time_nanoseconds`` are the seconds and nanoseconds of
``bus_time``, the running copy that ``wc_vclk`` keeps of domain
``regs.time_bus_domain``, in the same cycle. ``time_valid`` is high when
``bus_valid`` is high, the selected domain's clock is valid, and either its
servo is locked (``locked``) or this system is its grandmaster (``gm_self``).
The bus is not registered in ``wc_tio``.

Registers
---------

The registers sit in the unit's window at byte address ``0x3C00 + 4 x
offset``. Offsets ``0x00`` to ``0x3F`` hold sixteen words per domain (base
``0x10 x d``). Accesses to a domain at or above ``ND``, and to offsets not
listed, read zero and ignore writes. Bits outside the fields read zero. The
settings marked RAM are held in the event FIFO RAM and are cleared to zero
after reset. They answer in the cycle after the access like the flop
registers, but a read of them, or of ``EVT_SEC`` and ``EVT_NS``, waits
while an output reads its falling time from the RAM.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x00 + 0x10d
     - D_CTRL
     - RW
     - 0
     - [0] PPS enable, [1] trigger 0 enable, [2] trigger 1 enable
   * - 0x01 + 0x10d
     - PPS_WIDTH
     - RW, RAM
     - 0
     - [29:0] PPS pulse width in ns
   * - 0x02 + 0x10d, 0x07 + 0x10d
     - TRIG_START_SEC_LO
     - RW, RAM
     - 0
     - start seconds 31:0 of trigger 0, trigger 1
   * - 0x03 + 0x10d, 0x08 + 0x10d
     - TRIG_START_SEC_HI
     - RW, RAM
     - 0
     - [15:0] start seconds 47:32
   * - 0x04 + 0x10d, 0x09 + 0x10d
     - TRIG_START_NS
     - RW, RAM
     - 0
     - [29:0] start nanoseconds
   * - 0x05 + 0x10d, 0x0A + 0x10d
     - TRIG_PERIOD
     - RW, RAM
     - 0
     - [29:0] period in ns
   * - 0x06 + 0x10d, 0x0B + 0x10d
     - TRIG_WIDTH
     - RW, RAM
     - 0
     - [29:0] pulse width in ns
   * - 0x0C + 0x10d
     - D_STATUS
     - RO
     - 0
     - [2:0] level of PPS, trigger 0, trigger 1; [5:3] the same outputs
       have a rising edge loaded; [8] domain clock valid
   * - 0x40
     - EVT_CTRL
     - RW
     - 0
     - [3:0] capture enable per pin
   * - 0x41
     - EVT_STATUS
     - RO
     - 0x200
     - [7:0] entries in the FIFO, [8] full, [9] empty
   * - 0x42
     - EVT_SEC
     - RO
     - 0
     - seconds 31:0 of the oldest entry
   * - 0x43
     - EVT_NS
     - RO, read removes the entry
     - 
     - [29:0] nanoseconds, [31:30] pin of the oldest entry
   * - 0x44
     - EVT_DROPPED
     - RW
     - 0
     - [15:0] events dropped, saturating at 0xFFFF; any write clears it
   * - 0x45
     - TIME_STATUS
     - RO
     - 0
     - [0] ``time_valid``, [2:1] selected domain

Settings written while an output runs take effect at the recompute that the
write starts. Because the schedule is then realigned, a new start or period
applies from the first edge at or after the domain time of that recompute.

Reset
-----

The core reset clears every register, empties the FIFO and stops every
output. After reset the unit writes zero to the ``16 x ND`` setting words of
the RAM, one per cycle, and does not accept a register access until that is
done. The access offered in the first cycle after reset is therefore taken
after ``16 x ND`` cycles and reads the cleared value. Event pins are ignored
until the clear is done.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - A register read and a FIFO write in one cycle
     - ``EVT_STATUS`` counts a new entry from the cycle after its write.
       ``EVT_SEC`` and ``EVT_NS`` always return the oldest entry present when
       the read is taken.
   * - A setting write and a recompute of the same domain in progress
     - The recompute may still load times from the old value, but it keeps
       no edge for that output. A second recompute follows with the new value
       and realigns the schedule, as for a write while no recompute runs.
   * - ``anchor_changed`` during a recompute of that domain
     - The results not yet loaded are dropped and the recompute runs again
       with the new anchor.
   * - ``anchor_changed`` during an event conversion
     - The conversion finishes with the anchor it started with.
   * - A rising edge of an output while its recompute runs
     - The edge is output from the old times and that output is recomputed
       after its pulse.
   * - Events on several pins in one cycle
     - All are kept, in pin order, with one timestamp.

ALU use
-------

Every product and time sum goes through the ALU channel, which holds each
request until it is taken and has one request in flight. ``D(T0)`` is
evaluated as ``D + X + X x rate / 2^41`` with ``X = T0 - L``. When ``X`` is
2^31 ns (2.1 s) or more, ``X`` is first split into whole seconds by a division
by 10^9 x 2^16, because ``ALU_TSUM`` takes durations below 4 s only. A
recompute then divides once for ``r / (1 + r)`` and, per output, forms the edge
time, one time difference, two products, two sums and two time sums, and
divides by the period when the schedule is realigned by more than one period.
The seconds of a kept edge, which the RAM holds only in part, are also rebuilt
with an ALU addition.
An event is taken back from the conversion cycle to its capture cycle with one
product of the cycle count and the increment and one time sum, and then
evaluated in the same way as ``D(T0)``.

Verification
------------

The unit testbench (``dv/unit/tio``) runs ``wc_tio`` with the real ``wc_alu``
and ``wc_lclk`` and models the domain clocks. The expected pulse levels and
event timestamps come from a model in the testbench that evaluates ``D(t)``
exactly with 128-bit integers. Pulse levels are checked every cycle. After a
servo update the level may match either the old or the new anchor for 31,000
cycles. After a step, a setting write or an enable change the check pauses for
6,000 cycles and resumes at the next expected rising edge once the output has
been low. Cycles within 0.02 ns of an edge are not checked. In every cycle,
paused or not, each rising edge of an output must answer an edge of the model
that has not been answered yet, and a step or setting change may leave one
edge from the old times. Under the overload test (each other ALU channel
requesting in half the cycles) only this rule is checked, and once the load
ends the level check resumes. Events read back
must be the expected events in order, and every expected event that is missing
must be counted in ``EVT_DROPPED``, in counter events and by
``IRQ_EVENT_OVERFLOW``. The FIFO itself is also covered by the conservation
proof on the formal page. The ``tio_setting_sweep`` test runs one trigger with
rate 0 and writes its start, and then its period, at every cycle offset from 3
cycles before a falling edge to 48 cycles past the last ALU request of the
recompute that the edge starts. Each write puts the first edge of the new
schedule 3.3 µs after the fall, which leaves room for two recomputes of the
longest length, and the level is checked in every cycle against the written
schedule. The
``tio_saturate`` test drops 65,540 events while
the selected domain has no clock and reads ``EVT_DROPPED`` as 0xFFFF, with one
counter event for every drop.
