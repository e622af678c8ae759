Domain clocks and servo
=======================

Each of the four gPTP domains has a clock of its own, but no domain keeps a
counter. ``wc_vclk`` holds every domain clock as a straight line over
LocalClock, called its anchor: a LocalClock instant ``Al``, the domain time
``Ad`` at that instant and a rate ``Ar`` as ``(ratio - 1) x 2^41``. The domain
time at LocalClock time ``t`` is

::

   D(t) = Ad + (t - Al) + round((t - Al) x Ar / 2^41)

with times in ns x 2^16. Clients that need a domain time (``wc_servo``,
``wc_tio``) evaluate this through their own ALU channel. ``wc_servo`` is the
only writer of anchors. It runs one PI loop per domain on a shared sequencer,
turns every servo sample into a new anchor, and hands ``wc_vclk`` the new
anchor, rate and time-bus increment as one update. ``wc_vclk`` itself does no
arithmetic except the running copy that drives the time bus.

Anchors and updates
-------------------

A new anchor is always placed on a future core-clock edge. The servo latches
``now`` in some cycle ``c0`` and sets ``T = now(c0) + N x increment``
(``regs.lclk_increment``, so ``T`` is exactly ``now`` of cycle ``c0 + N``).
The lead ``N`` is 128 cycles. It computes the domain time of the new line at
``T`` and raises ``upd_valid`` (straight from flip-flops) in cycle ``c0 + N``
only.
``wc_vclk`` keeps ``upd_ready`` high from the second cycle after reset and
applies the update in that cycle. If the servo has not finished one cycle
before (the ALU channel was held off), or ``regs.lclk_increment`` changed since
``c0`` (so ``now`` will not reach ``T`` in that cycle), it abandons the job and
doubles ``N`` for the next job, up to 4096 cycles. A job that applies
sets ``N`` back to 128. Nothing is changed before the update applies, so an
abandoned job has no effect (``INTEGRAL``, the lock count and ``STEP_COUNT``
change with the update). A re-anchor or a software set that is abandoned stays
pending and runs again, and so does an abandoned sample job, unless a newer
sample of its domain has arrived in the meantime (see Jobs and priorities).

Because the update applies at its own instant, the running copy changes its
increment exactly where the new line starts, and it is never reloaded for a
rate change. For a rate change the new line starts at the old line's value

::

   Ad' = D_old(T),  Al' = T,  Ar' = new rate

so the domain time is continuous. Since ``Ar'`` is bounded by the rate limit
(below 2^31), the domain time never moves backward except by a step.

The servo re-anchors every domain whose anchor is valid at least once in four
slots of 2^26 cycles (0.6 s at 450 MHz), even with no samples, in holdover and
as grandmaster. Anchors are therefore never older than about 0.6 s plus the
time of one update, well inside the operand limits of the ALU (``|b|`` of
``ALU_TSUM`` below 4 s). Clients may rely on an anchor of a valid domain lying
no more than 2 s before ``now`` as long as the servo's ALU channel is not
starved (see Jobs and priorities).

A re-anchor keeps the rate of the old anchor, limited to the ``RATE_LIMIT``
that the job reads. The rate therefore stays within the limit even after
software lowers it, from the next job of each domain on (a re-anchor within
four slots), in holdover and as grandmaster too. A lowered limit thus takes
precedence over the rate held in holdover.

``wc_vclk`` stores only the low eight bits of the anchor's LocalClock seconds
and rebuilds the upper 40 bits from ``now`` at its output: they are those of
``now`` when the stored byte is not above ``now.sec[7:0]``, and one less
otherwise. A valid anchor older than 128 s is an assertion failure. A load of
LocalClock (only allowed while every port is disabled) leaves the domain
clocks meaningless until software sets them again. The increment register is
meant to be set once, before any domain clock is: after a change the running
copy keeps advancing by an increment formed from the old value and leaves the
line until its domain is stepped or set again.

``anchor_changed[d]`` is high for one cycle when the new anchor of domain ``d``
first appears at the output, one cycle after the update cycle.
``anchor_valid[d]`` rises with the first step of the domain (from a sample or
from software) and falls only with reset.

Servo loop
----------

Every paired Sync on a slave port gives one sample (``wc_servo_sample_t``):
the domain ``d``, the grandmaster's origin ``O`` (whole nanoseconds), the correction ``C`` (the
upstream correction with the link delay term), the LocalClock ingress time
``L`` and the cumulative rate ratio ``r`` as ``(ratio - 1) x 2^41``. A sample
is used only if ``CONTROL.ENABLE[d]`` is set and ``gm_self[d]`` is low.

The loop works in integers. Times and durations are ns x 2^16, rates are
units of 2^-41, and ``round(x / 2^k)`` is ``floor((x + 2^(k-1)) / 2^k)``
(the rounding of ``ALU_MUL``). ``clamp(x)`` limits ``x`` to
``[-RATE_LIMIT, +RATE_LIMIT]``. ``KP[d]``, ``KI[d]`` and ``INTEGRAL[d]`` are
the domain's registers, and ``RATE_LIMIT`` is read when the job runs. With the
domain's anchor ``(Al, Ad, Ar)`` the servo computes, in this order:

::

   g  = O + C                                  grandmaster time at ingress
   u  = L - Al
   x  = Ad + u + round(u x Ar / 2^41)          domain time at ingress
   e  = x - g                                  offset, positive when ahead

A step is taken when the anchor is not valid, when ``|e|`` is above
``STEP_THRESHOLD x 2^16`` (strictly), or when ``e`` cannot be formed: the sum
for ``x`` overflows (``u + round(u x Ar / 2^41)`` of 4 s or more), the
seconds of ``x`` and ``g`` differ by 2^31 or more, or ``|e|`` reaches 2^47
ns. Otherwise the PI step
is

::

   P         = round(e x KP / 2^22)
   K         = round(e x KI / 2^22)
   I'        = clamp(INTEGRAL - K)
   rate'     = clamp(r - P + I')
   INTEGRAL := I'

and the new anchor continues the old line at ``T`` (previous section). ``KP``
and ``KI`` are unsigned 31-bit numbers in units of 2^-47 of rate per
nanosecond of offset. For example, with a Sync interval of 125 ms a
proportional gain of 0.5 per interval is ``0.5 / 1.25e8 x 2^47 = 562950``, and
the format reaches a gain of 1 down to an interval of 66 us.

A step sets

::

   rate'     = clamp(r)
   INTEGRAL := 0
   z         = T - L
   Ad'       = g + z + round(z x rate' / 2^41)

so the new line passes through the grandmaster time at ingress with the
grandmaster's rate. ``z`` is formed as ``(T - Al) - u``. ``u`` is taken modulo
the 64-bit duration range, which is exact while ``Al`` lies within 2^47 ns of
``L``, and always true because anchors are rebuilt within 255 s of ``now``.
A step is counted (``STEP_COUNT``, and a counter event of kind
``CNT_DISCARD`` with reason ``RSN_STEP``, port 0 and messageType Sync on
source ``EVT_SRC_SERVO``) and raises ``IRQ_STEP``. The domain unlocks.

The increment of the running copy, in ns x 2^40, is computed for every update
from the increment register ``I0 = regs.lclk_increment`` (ns x 2^16):

::

   increment = I0 x 2^24 + round(I0 x 2^24 x rate' / 2^41)

A sample whose ``C`` is 4 s or more in magnitude (``ALU_TSUM`` overflow), or
whose ``L`` lies 2^47 ns or more from ``Al``, is dropped with no other effect
and no counter event. The relay never produces one.

Lock and holdover
-----------------

A sample that did not step counts toward lock when ``|e|`` is at most
``LOCK_THRESHOLD x 2^16``. Four such samples in a row set ``locked[d]``, and
any sample above the threshold, any step and entry into holdover clear it and
the count. Every change of ``locked[d]`` raises ``IRQ_LOCK``.

A ``gm_change[d]`` or ``sync_timeout[d]`` pulse sets ``holdover[d]`` if the
domain's anchor is valid and ``gm_self[d]`` is low, and raises
``IRQ_HOLDOVER`` when the level rises. In holdover the domain keeps the rate of
its last anchor and is only re-anchored. The pulse also discards the domain's
waiting sample and a sample job of the domain that has not yet applied its
update, with no count, because both came from the grandmaster that was just
lost. A pulse in the update cycle itself comes after the update.
``gm_self[d]`` discards samples in the same way for as long as it is high. The
next sample of the domain clears ``holdover[d]`` and is handled as usual, a step if its offset is above the
threshold. ``gm_self[d]`` clears holdover and lock, and the domain runs on its
last rate until software sets it or a sample arrives after ``gm_self`` falls.

Jobs and priorities
-------------------

Every usable sample is written, in the cycle it arrives, into its domain's
word of a sample RAM (``wc_ram_sp``, 64 x 256, one word per domain) and the
domain is marked as waiting. So no sample is lost while the sequencer is busy,
and four domains' samples can arrive in back-to-back cycles. A sample that
arrives while an older one of the same domain is still waiting replaces it,
and the older one is counted (``RSN_BUSY``, messageType Follow_Up, port 0).
Only the newest sample of a domain matters to the loop, so this is the one
case where a sample is dropped in normal operation. It needs two Follow_Ups of
one domain within one job.

One sequencer serves all domains with one job at a time and keeps one ALU
request in flight, because the servo is not a throughput path. A job starts
only when the sequencer is idle, and the choice is, in priority order: a
waiting sample, a software command, a re-anchor of a new time-bus domain, and
the periodic re-anchor of the next valid domain. Waiting domains are taken in
round-robin order, starting after the domain taken last. The sequencer reads
the sample from the RAM in a cycle with no arrival, because an arrival always
wins the RAM port, and loads it into its work registers one cycle later. A job
takes about 100 cycles before ``c0`` and the 128 cycles of the lead, about
0.5 us in all without back-pressure.

A sample job that is abandoned puts its domain back to waiting, and the sample
still in the RAM runs again with the doubled lead. If a newer sample of the
domain has arrived by then, the abandoned one is counted instead (``RSN_BUSY``)
and the newer one runs. At most two samples are counted in one cycle.

For example, samples of domains 2, 0, 3 and 1 arrive in four consecutive
cycles while the sequencer is idle. The RAM port is busy with their writes for
those four cycles, and the sequencer reads its first sample in the fifth. If
domain 1 was the last one taken before, the jobs run in the order 2, 3, 0 and
1, about 2 us for all four. A second sample of domain 1 arriving in the fifth
cycle would replace the first one, which is counted.

Because the servo has the lowest priority but one on the ALU, a pipeline that
the other clients keep busy most of the time delays it: jobs are abandoned and
retried with a longer lead, and the domains run on their last rates until a
job gets through.

Software set
------------

Software gives a domain its time through ``SET_SEC_HI``, ``SET_SEC_LO`` and
``SET_NS`` followed by a write to ``COMMAND``. The servo then steps the domain
so that it reads exactly the set value at the update instant ``T`` (``Ad' =
{SET, frac 0}``, ``Al' = T``) and keeps its rate limited to ``RATE_LIMIT``
(zero for a domain that was not valid). The command counts as a step.
Software that needs to know ``T`` reads the anchor back from ``wc_vclk``. A write to ``COMMAND`` while an earlier
command is pending waits until that command has been started.

Time bus
--------

The domain selected by ``regs.time_bus_domain`` has a running copy in
``wc_vclk``: 48-bit seconds, 30-bit nanoseconds and a 40-bit fraction,
advanced every cycle by the increment of its last update. ``bus_time`` is the
copy with its fraction cut to 16 bits, and it stands for the domain time at
``now`` of the same cycle. In the update cycle the copy holds the value for
``T``, and from there on it advances by the new increment.

The exact increment ``I0 x (1 + rate)`` needs about 57 fraction bits, so the
rounded one drifts by up to 2^-41 ns a cycle. To keep the copy on the formula
for any length of time, every update of the time-bus domain that is not a
reload is also a check. In the update cycle ``wc_vclk`` compares the copy
(cut to 16 fraction bits) with the update's ``Ad'``, which is ``D_old(T)``,
and sets a trim:

* copy ahead of ``Ad'``: trim = -1,
* copy behind ``Ad'``: trim = +1,
* equal: trim = 0.

Two cycles after the update the increment register becomes ``increment +
trim`` (units of 2^-40 ns), and it stays so until the next update. The copy is
never stepped by the check, so the bus stays continuous. Periodic re-anchoring
makes the check interval at most four slots of 2^26 cycles. A one-unit trim
over-corrects the worst rounding, so the copy stays within a few picoseconds
of the formula indefinitely. An assertion checks at every such update that the
copy is within 1 ns of ``Ad'``.

The copy is reloaded from the update (``{Ad', 24'h0}``) only when the update
has ``step`` set, or when its domain is the time-bus domain and the copy holds
another domain or none. When ``regs.time_bus_domain`` changes, ``bus_valid``
falls in the same cycle, the servo re-anchors the new domain as its next job,
and the reload of that update raises ``bus_valid`` again. ``bus_valid`` rises
in the cycle after the copy first holds ``D(T)``, and it is high only while
the copy holds the selected domain and its anchor is valid.

Model and tolerance
-------------------

The servo is held to a double-precision model of the loop above, driven by the
same sample sequence. The model takes from the RTL only the update instants
``T`` (the ``local_time`` of each update) and which samples were dropped (the
``RSN_BUSY`` events). It must agree with the RTL within these limits:

.. list-table::
   :header-rows: 1

   * - Output
     - Tolerance
   * - step decision
     - identical, except for ``|e|`` within 1 ns of ``STEP_THRESHOLD``
   * - ``rate'`` (every update)
     - 2 units of 2^-41
   * - ``Ad'`` (every update)
     - 1 ns
   * - ``locked``, ``holdover``
     - identical, except next to a threshold as above
   * - time-bus copy against ``D(now)``
     - 1 ns at every cycle

Registers
---------

Both windows are reached through ``wc_csr`` (byte address = window base + 4 x
word offset). Unused offsets read zero and ignore writes.

The servo's coefficients, thresholds and set value are kept in a register file
(``wc_ram_1r1w``, 128 x 64) because the unit's flip-flop allocation cannot hold
them beside a sample. They have no reset value, so software must write them
before it sets ``CONTROL.ENABLE`` or writes ``COMMAND``. A window access that
meets the sequencer's use of the register file waits (``ureg_ready`` low) for
one cycle. A register-file word reads back all 32 bits written, including bits
the servo ignores.

Servo window (base 0x3400):

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x00 + d
     - KP_D
     - RW
     - none
     - [30:0] proportional coefficient, 2^-47 per ns (bit 31 ignored)
   * - 0x04 + d
     - KI_D
     - RW
     - none
     - [30:0] integral coefficient, 2^-47 per ns (bit 31 ignored)
   * - 0x08 + d
     - INTEGRAL_D
     - RW
     - none
     - [31:0] integral term, signed, 2^-41
   * - 0x0C
     - STEP_THRESHOLD
     - RW
     - none
     - [31:0] step threshold in ns
   * - 0x0D
     - RATE_LIMIT
     - RW
     - none
     - [30:0] rate limit, 2^-41 (bit 31 ignored)
   * - 0x0E
     - LOCK_THRESHOLD
     - RW
     - none
     - [31:0] lock threshold in ns
   * - 0x10
     - SET_SEC_HI
     - RW
     - none
     - [15:0] seconds 47:32 of the set value
   * - 0x11
     - SET_SEC_LO
     - RW
     - none
     - [31:0] seconds 31:0 of the set value
   * - 0x12
     - SET_NS
     - RW
     - none
     - [29:0] nanoseconds of the set value, below 10^9
   * - 0x80
     - CONTROL
     - RW
     - 0
     - [3:0] ENABLE, use samples of domain d
   * - 0x81
     - COMMAND
     - WO
     - 0
     - [1:0] domain. A write sets the domain to the set value
   * - 0x82
     - STATUS
     - RO
     - 0
     - [3:0] locked, [7:4] holdover, [8] command pending, [9] sequencer busy
   * - 0x83
     - STEP_COUNT
     - RW
     - 0
     - [15:0] steps taken, wraps; any write clears it

Domain clock window (base 0x3800). The anchor words read the anchor of the
domain in ``ANCHOR_SELECT`` at the time of the read and are not taken
together, so software reads ``RATE`` and the time words twice if it needs a
consistent set.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x00
     - STATUS
     - RO
     - 0
     - [3:0] anchor valid, [4] bus valid, [6:5] domain of the copy, [9:8] trim (1 up, 3 down, 0 none)
   * - 0x01
     - ANCHOR_SELECT
     - RW
     - 0
     - [1:0] domain shown in the anchor words
   * - 0x02
     - LOCAL_SEC_HI
     - RO
     - 0
     - [15:0] seconds 47:32 of ``Al``
   * - 0x03
     - LOCAL_SEC_LO
     - RO
     - 0
     - [31:0] seconds 31:0 of ``Al``
   * - 0x04
     - LOCAL_NS
     - RO
     - 0
     - [29:0] nanoseconds of ``Al``
   * - 0x05
     - LOCAL_FRAC
     - RO
     - 0
     - [15:0] fraction of ``Al``
   * - 0x06
     - DOMAIN_SEC_HI
     - RO
     - 0
     - [15:0] seconds 47:32 of ``Ad``
   * - 0x07
     - DOMAIN_SEC_LO
     - RO
     - 0
     - [31:0] seconds 31:0 of ``Ad``
   * - 0x08
     - DOMAIN_NS
     - RO
     - 0
     - [29:0] nanoseconds of ``Ad``
   * - 0x09
     - DOMAIN_FRAC
     - RO
     - 0
     - [15:0] fraction of ``Ad``
   * - 0x0A
     - RATE
     - RO
     - 0
     - [31:0] ``Ar``, signed

Ports and counters
------------------

The ports are those of the unit interfaces. ``wc_vclk`` raises no counter
events and no interrupts (every step is made and counted by ``wc_servo``), so
its ``cnt_valid`` and ``irq_set`` stay low. The servo's ALU tag is the code of
its sequencer state, and only one request is outstanding at a time. The servo
has one parameter beyond the common ones, ``SLOT_LOG`` (26), the length of a
re-anchor slot as a power of two cycles. The unit testbench shortens it to
2^13 cycles so that periodic re-anchoring is seen in simulation.

.. list-table::
   :header-rows: 1

   * - Event
     - Counter event (kind ``CNT_DISCARD``, port 0)
     - Interrupt
   * - step, from a sample or from ``COMMAND``
     - ``RSN_STEP``, messageType Sync
     - ``IRQ_STEP``
   * - sample replaced by a newer one of its domain before it was used
     - ``RSN_BUSY``, messageType Follow_Up
     -
   * - change of ``locked[d]``
     -
     - ``IRQ_LOCK``
   * - rising edge of ``holdover[d]``
     -
     - ``IRQ_HOLDOVER``

Resets
------

Both units are reset only with the core. Reset clears every anchor, the copy,
the sequencer, the lock and holdover levels, ``CONTROL``, ``STEP_COUNT`` and a
pending command. An update is never half applied, because it is applied in one
cycle. A reset in the middle of a job discards it, and the ALU discards its
operations in flight. The register file keeps its contents through reset.
Neither unit takes an update or a window access during reset or in the first
cycle after it, and the servo starts no job and takes no sample before its
second cycle out of reset.

Unit tests
----------

Both testbenches check against models of their own written from this
specification, with assertions on and the unit under test started from a
random state. The domain-clock bench (``tb_vclk``) plays the servo and keeps
the lines and the running copy (trim rule included) in wide integers. The servo
bench (``tb_servo``) runs ``wc_servo`` with the real ``wc_alu`` and
``wc_vclk``, feeds samples from a grandmaster model with a frequency offset of
up to 100 ppm and noise, loads the other ALU clients at random, and checks
every update (step decision, rate, anchor time and increment), the lock and
holdover levels, the interrupts, the counter events, the window and the time
bus against an integer model of the loop above. The model is told only the
update instants and the number of ``RSN_BUSY`` counts. Because the order of
jobs is free, it matches each update of a domain against the jobs that domain
may have waiting (its given samples in order, a software set, a re-anchor). A
sample may be passed over only if a count pays for it, and at the end of every
test each sample given must have been used, paid for by a count, or discarded
by a holdover pulse or ``gm_self``.

.. list-table::
   :header-rows: 1

   * - Test
     - Cases
   * - ``vclk_random``
     - steps forward and backward, rate changes continued at ``T``, time-bus domain changes and reloads, window reads, bus time against the line every cycle
   * - ``vclk_trim``
     - 1.6 million cycles on one rate chosen for the worst increment rounding, re-anchored every 4,096 cycles, the copy against the exact line
   * - ``vclk_reset``
     - resets at random points and in update cycles, an update and a window read offered in the first cycle after reset
   * - ``servo_loop``, ``servo_loop_load``
     - lock on four domains, a 5 us jump (step) and a 300 ns jump (below the threshold, unlock and relock), with and without ALU load
   * - ``servo_limit``
     - grandmasters 90 ppm off against a 45 ppm limit, rate held at the limit
   * - ``servo_holdover``
     - Sync receipt timeout and grandmaster change, holdover over periodic re-anchors, recovery, a grandmaster domain set twice by software
   * - ``servo_busy``, ``servo_starve``
     - samples of the four domains 0 to 150 cycles apart, time-bus domain changes, ALU load of 30% (no sample lost) and 45% per higher client (late jobs abandoned and retried)
   * - ``servo_abandon_race``
     - as ``servo_starve``, and a new sample of a domain driven in the very cycle its sample job is abandoned, which must count the abandoned one
   * - ``servo_burst``, ``servo_burst_load``
     - four domains' samples in back-to-back cycles in random order, and in every third burst a second sample of the last domain in the next cycle, which must be the only sample counted, with and without ALU load
   * - ``servo_holdover_race``
     - a grandmaster change or Sync receipt timeout 1 to 260 cycles after a sample, mostly while its job runs, the held rate kept and the domain left in holdover
   * - ``servo_limit_drop``
     - the rate limit lowered below the rates of four locked domains, then periodic re-anchors, a software set and samples, every rate within the new limit
   * - ``servo_reset``
     - resets at random points, in the middle of an ALU chain and in the update cycle, a window write in the first cycle after reset

All 25 runs of these lists pass (19 of the servo list, 6 of the domain-clock
list). The ``servo_burst`` runs fail on the servo that took one sample at a
time (three of four samples of every burst lost), ``servo_holdover_race``
fails when a sample job is not discarded at a holdover pulse,
``servo_limit_drop`` fails when re-anchors keep a rate above a lowered limit,
and ``servo_abandon_race`` fails when an abandoned sample overwritten in the
cycle of the abandon goes uncounted. Before the sample store, 21 more runs on
other seeds passed, and both benches built under Verilator 5.052, where one
run of each (``vclk_random`` and ``servo_loop``) passed. The other seeds have
not been run again since. The servo bench as it is now builds under
Verilator 5.052 with line coverage, and ``servo_burst`` (seed 51) and
``servo_abandon_race`` (seed 34) passed there. A run of
``servo_holdover_race`` was stopped unfinished after 900 s of wall time on a
loaded machine.

Six mutant rows of the servo were run. Five were killed (m33, m34, m400, m401
and m403). m402 survives: it widens the loop over the pending flags to
``d <= ND``, and the extra pass only writes a flag outside the array, which
the simulator drops, so no port can change. It is proved equivalent to the
unmutated ``wc_servo_intake``, with the RAM macro kept as a black box.

Flip-flops
----------

.. list-table::
   :header-rows: 1

   * - Storage
     - Bits
   * - ``wc_vclk``: four anchors (8 + 46 + 94 + 32 bits each) and their valid bits
     - 724
   * - ``wc_vclk``: running copy, its domain and valid bit, increment, trim
     - 173
   * - ``wc_servo``: work registers (two times, two durations, rate, register-file word)
     - 380
   * - ``wc_servo``: lock, holdover, control, sequencer, timers, window, events, waiting samples, clamp flags
     - about 156

Waiting samples take no flip-flops beyond their flags, because the sample RAM
is a PDK macro (``fakeram7_64x256``, of which four words are used). A whole
sample has to be written in its arrival cycle, 256 bits as stored (the ingress
seconds keep their low 36 bits and the rest is rebuilt from ``now``), and no
narrower RAM takes that in one write.

Synthesis of each unit alone (``make synth TOP=wc_vclk`` and ``TOP=wc_servo``)
gave 936 flip-flops for ``wc_vclk`` (allocation 1,000) and 536 for
``wc_servo`` (allocation 600, with the register file as the PDK's 128 x 64
register file and the sample RAM as its 64 x 256 macro). Both met the
2,222 ps clock by the synthesis estimate of the layout, ``wc_servo`` with
89 ps to spare on the sample RAM's read into the work registers. A clamp
computed and applied in one cycle had missed it by up to 232 ps in that
estimate, so the clamp takes two cycles. For ``wc_servo`` the unit was
synthesized with a constraint file holding only the core clock, because the
top-level one names ports that a unit does not have. A unit synthesized alone has no multiplier array, so the report's check
of exactly one array fails for it, as expected.
