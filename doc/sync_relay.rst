Sync relay
==========

``wc_sync`` receives Sync and Follow_Up messages on the slave port of each
domain, pairs them, and relays them on the domain's master ports. Each relayed
Sync gets its own Follow_Up whose correction and cumulative rate ratio follow
the equations below. A one-step Sync carries its own Follow_Up fields and is
paired with itself. The unit also hands the servo one sample for every paired
Sync. When this system is grandmaster of a domain, the unit originates the
domain's Syncs itself (see Origination as grandmaster).

The unit has three parts. A sequencer (``wc_sync_sequencer``, with its state
in ``wc_sync_domains``) takes one received message, timer event or domain
event per cycle and keeps the pairing state of every domain in flops. Both
sit in ``wc_sync_control`` with the timer, transmit and counter queues that
the sequencer fills. Job slots (three of them) each run one chain of ALU
operations: the ingress conversion of a Sync, one port's Follow_Up, the
per-domain terms of a paired Follow_Up, or the one-step prepare of a domain's
Sync. They sit in ``wc_sync_jobs`` with the
transmit channel, and ``wc_sync_arbiter`` shares the ALU channels, the
peer-delay lookup and the context port among them. The wide per-domain values live in the context RAM of
``wc_msg``, and one *loaded context* register holds them for the relay whose
Follow_Ups are being computed. Jobs of that relay share the loaded context,
so a job carries only its own port, sequenceId and two operands.

Ports
-----

The port list is the one given for ``wc_sync`` in the unit interfaces. The
request and response structs are type parameters (``alu_req_t``,
``alu_rsp_t``, ``lookup_req_t``, ``lookup_rsp_t``, ``ctx_req_t``,
``ctx_rsp_t``) with the ``wc_pkg`` types as defaults.

.. list-table::
   :header-rows: 1

   * - Port
     - Use
   * - ``rx_valid``, ``rx``, ``rx_ready``
     - Sync and Follow_Up of domain index ``rx.domain``. ``rx_ready`` is low while the
       message waits for a free job slot, queue space, the ingress conversion of its
       Sync, the context loader, the hand-over of a paired Sync, a Sync report of
       its domain on ``rpt_valid``, a Sync request of its domain that ``wc_msg``
       has not yet taken, or a free relay bank (see Consecutive Syncs), and
       when a one-step Sync is looked at the first time. It is high only in
       a cycle where ``rx_valid`` is high.
   * - ``tmr_valid``, ``tmr``
     - ``TMR_SYNC_RX_TIMEOUT`` and ``TMR_FUP_TIMEOUT`` events, matched by domain,
       and ``TMR_SYNC_TX`` events, matched by port and domain.
   * - ``tmr_set_*``
     - Starts and stops of those two timers, one event per transfer.
   * - ``tx_*``
     - Two-step and one-step Sync requests, Sync withdrawals (``cancel`` = 1) and
       Follow_Up requests. A request is held unchanged until ``tx_ready``.
   * - ``tx_retry``
     - High with ``tx_ready`` when ``wc_msg`` hands a Follow_Up back. The job
       keeps it and offers it again unchanged (see Meeting requests). Inside
       ``wc_gptp`` it stays low (see Follow_Ups owed).
   * - ``fup_owed``
     - To ``wc_msg``, per port and domain, the Follow_Ups that may still be
       requested there, saturating at 2 (see Follow_Ups owed).
   * - ``tx_replace_valid``, ``tx_replace_ports``
     - From ``wc_msg``, high for one cycle when a Sync request (``cancel`` = 0)
       is applied there, with a bit set for every port whose pending Sync of the
       request's domain it replaces or withdraws. A two-step request is applied
       when it is taken, a one-step request when its slot loads start. Used to
       end old-relay entries (see Old-relay entries).
   * - ``rpt_*``
     - Egress reports of relayed Syncs, each with ``two_step``, the twoStepFlag
       with which the frame left. Reports of other kinds are taken and ignored.
       ``rpt_ready`` is low for a Sync report while a Sync request of its
       domain waits to be taken (see Old-relay entries).
   * - ``alu_*``
     - The Sync relay channel of ``wc_alu``. The tag is ``{operation[3:0], job[3:0]}``.
   * - ``os_alu_*``
     - The one-step channel of ``wc_alu``, used by the one-step prepare only, with the same tag.
   * - ``count``
     - Cycle count of ``wc_lclk``, read when a prepare starts.
   * - ``lookup_*``
     - meanLinkDelay and neighborRateRatio of the slave port. Responses return in order.
   * - ``ctx_*``
     - Whole-word reads and writes of the context RAM. Read responses return in order.
   * - ``servo_valid``, ``servo``
     - One cycle per paired Sync on a slave port.
   * - ``gm_change``
     - Per-domain pulse from ``wc_bmca``.
   * - ``sync_timeout``
     - Per-domain pulse, one cycle, in the cycle ``irq_set[IRQ_SYNC_TIMEOUT]`` is
       raised for that domain (the Sync receipt timeout of its slave port).
   * - ``gm_self``
     - Per-domain level from ``wc_bmca``, high while this system is grandmaster.
   * - ``anchor``, ``anchor_valid``
     - Domain clock anchors of ``wc_vclk``, read when a grandmaster domain's
       context is loaded.
   * - ``cnt_*``, ``irq_set``
     - Discard counter events and ``IRQ_SYNC_TIMEOUT``.

Normal operation
----------------

A two-step Sync from the slave port is taken in one cycle. In that cycle the
sequencer

- queues one Sync request with ``port_mask`` set for every port whose role in
  the domain is ``ROLE_MASTER`` and which is ``port_up`` and ``as_capable``,
  and ``ref_id`` set to the received sequenceId. It does not wait for the ALU.
  No request is made when the mask is empty;
- restarts ``TMR_SYNC_RX_TIMEOUT`` and starts ``TMR_FUP_TIMEOUT`` for the
  domain (both with the slave port in ``tmr_set.port``);
- starts an ingress job, which converts ``rx.rx_ts`` with ``ALU_CONV`` and
  ``b`` = ``regs.ingress_latency[port]`` sign-extended, and writes the result
  to word 1 of the relay's bank (see Relay banks);
- marks every port of the mask *sent* in the relay records of the domain.

``wc_msg`` gives each port its own sequenceId and returns a report for each
Sync sent. A report whose port record is *sent* and whose ``ref_id`` equals
the held sequenceId starts a port job, which converts the egress timestamp with
``b`` = ``regs.egress_latency[port]``. If the domain's Follow_Up terms are
ready in the loaded context, the job goes on to compute the Follow_Up at once.
Otherwise it writes the egress time and the port's sequenceId into the port's
relay record (``ctx_pd_addr(p, d, 2)``) and marks the record *stamped*. A
report with ``dropped`` set clears the record, so that port gets no
Follow_Up. So does a report with ``two_step`` clear, because that frame left
one-step and carries its own correction (see One-step transmit).

A Follow_Up from the slave port whose sequenceId equals the held Sync's pairs
with it. The sequencer waits until the ingress job of that Sync has written
its result, then has the context loader drain the loaded context, copies word 0
of the message into the loaded context and writes it from there to word 0 of
the relay's bank and then to domain word 0. When both writes are taken, the
message is taken too, the rest of the context is loaded from it, ``TMR_FUP_TIMEOUT`` is
stopped and a Follow_Up job starts. That job looks up the slave port, forms the
per-domain terms and writes them to domain word 2, then to word 1 of the
relay's bank. The servo sample is given one cycle before the first write is
requested, and the terms count as ready when the second is taken. From then on, stamped records
of the domain are read back one per cycle into port jobs, and later reports go
straight to the computation. A port therefore gets its Follow_Up whether its
report came before or after the upstream Follow_Up.

For example, with master ports 2, 5 and 7, a report for port 5 may arrive
first and be stamped, the Follow_Up then pairs, the stamped record of port 5
is read back, and the reports of ports 2 and 7 that come later are computed
directly. Each of the three ports gets exactly one Follow_Up.

Consecutive Syncs
-----------------

A domain takes the next Sync while Follow_Ups of the paired Syncs before it
are still owed. Each relay keeps its own context words in a relay bank, so a
port whose report returns late, or whose Follow_Up is still being computed,
gets that Follow_Up with the values of its own Sync, however many Syncs have
been taken since. For example, port 9 holds Sync A in its MAC while Syncs B
and C are taken and paired. When A's report returns, port 9 gets A's
Follow_Up with A's ``ref_id``, origin and Follow_Up information TLV, and
then C and C's Follow_Up. B never leaves port 9, because B's Sync waited in
``wc_msg`` behind A and C's request replaced it (transmit specification,
Replacement and withdrawal), so port 9 owes no Follow_Up for B.

Relay banks
~~~~~~~~~~~

Each domain has 16 relay banks of two words at ``ctx_relay_addr(d, b, w)``
(256 + {d, b, w}). The bank is the identity of a relay. The domain's
generation is the bank of its current relay, and every job and relay record
carries it. The banks belong to ``wc_sync`` alone. ``wc_msg`` never reads
them, because a Follow_Up request carries everything its frame needs from the
relay, the Follow_Up information TLV fields included (see Follow_Up
computation). A bank can therefore be given to a new relay while ``wc_msg``
still holds a Follow_Up of the relay that had it before, queued behind a
stalled port for any length of time.

At each new relay and at each clearing of a domain, the new generation is the
next bank, counting up from the current one and wrapping, that nothing of the
domain refers to: no old-relay entry, no job, not the loaded context and not
the bank that the loader is loading. In the worst case sixteen different
banks are named at once: ten old-relay entries (a grandmaster domain can have
ten master ports), three jobs, the loaded context, the loader's bank and the
current relay. The sequencer then starts no new relay or clearing of the
domain until a bank is free, and waits as it does for a full queue. This
needs every one of those references to name a different bank, so we do not
expect the wait to occur.

Old-relay entries
~~~~~~~~~~~~~~~~~

Besides its record of the current relay (see Relay records), each port and
domain has one *old-relay entry*: a valid bit, the bank of the relay and its
upstream sequenceId. When a Sync is taken while the held Sync is paired, and
at each origination, a port whose current record is *sent* moves it into its
entry if the entry is empty. We call this the shift. If the entry already
holds an older relay, that relay's Sync is still in flight in ``wc_msg``,
which keeps one Sync of a port and domain in flight, and the Sync of the
current record still waits behind it there as a pending flag. The new Sync
request replaces that flag, so the entry is kept and the current record is
dropped. A *busy* record is held by a running port job, which simply goes on
under its own bank.

A report whose port record is *sent* and whose ``ref_id`` equals the held
sequenceId goes to the current relay, as under Normal operation, and also
empties the port's entry. The Syncs of a port and domain leave in order, so
once a newer Sync has reported, the entry's Sync has either reported already
or never left. Otherwise, if the port's entry is valid and its sequenceId
equals the ``ref_id``, the report starts a port job of the entry's bank and
the entry is emptied. Any other report is ignored.

A record is *sent* from the cycle its Sync request is queued, so the Sync that
a shift moves into an empty entry may still be a pending flag in ``wc_msg``,
for example behind the record of the Sync before it, which still waits for
its completion. If the next Sync request replaces that flag, the Sync never
leaves and its entry would wait for a report forever. ``wc_msg`` therefore
names, on ``tx_replace_ports``, every port whose pending Sync a request
replaces or withdraws. A pending Sync of a domain always belongs to the last
Sync request of the domain before the replacing one, so the entry of a named
port ends when its sequenceId equals the ``ref_id`` of the domain's last Sync
request that ``wc_msg`` took before the replacing one.

For example, port 4's entry holds Sync A and its record holds the paired
Sync B, which waits in ``wc_msg`` behind A. A's report is taken and the entry
empties, but A's record in ``wc_msg`` still waits for a slow completion, so B
stays a flag. Sync C is taken and the shift moves port 4's record of B into
the empty entry. C's request replaces B's flag (counted ``RSN_REPLACED``) and
names port 4, and B's entry ends. When Sync D is taken, port 4's entry is
empty, C's record moves into it, and C, which did leave, gets its Follow_Up
when its report returns. Had B's entry stayed, D's shift would have found it
full and dropped the record of C.

Dropping the current record at a full entry is correct only if the entry's
Sync is in flight and the current record's Sync is still a flag when the new
request reaches ``wc_msg``. These rules make it so:

- The shift waits while a Sync request or withdrawal of the domain is still
  to be taken by ``wc_msg``, the request of a one-step prepare of the domain
  that waits or runs included. The replacements of those requests have then
  ended the entries of Syncs that never left, so an entry that the shift
  finds full belongs to a Sync in flight.
- ``wc_msg`` keeps a Sync record taken until we take its routed report,
  matched or dropped (transmit specification, Records), so the port's next
  Sync of the domain cannot be picked before we have that report.
- We take no Sync report of a domain, dropped ones included, while a Sync
  request or withdrawal of the domain waits in the transmit queue or is
  offered on ``tx_*``, or while a one-step prepare of the domain waits or
  runs. The request of the new Sync therefore reaches ``wc_msg`` while the
  entry's Sync still holds its record there.
- The shift also waits while a Sync report of the domain waits on
  ``rpt_valid``. The two holds above would keep that case safe on their own.

None of these waits can close a loop, because ``wc_msg`` takes a Sync
request, and a prepare runs, without waiting for any report. For example, port 9's entry
holds Sync A and its record holds Sync B, a flag behind A in ``wc_msg``. Sync
C is taken, and the shift drops port 9's record of B. Had we taken A's report
before C's request reached ``wc_msg``, A's record would have been freed, B
picked and sent, and B would have had no Follow_Up. Instead A's report waits
until C's request is taken, which replaces B, and then starts A's Follow_Up
job.

An entry ends when its report is taken, when a report of the port's current
relay is taken, and when ``wc_msg`` replaces or withdraws its pending Sync. A
clearing of the domain (Sync receipt timeout, slave-port or grandmaster
change, ``gm_self`` falling) ends every relay of the domain and empties all
its entries, and a port that stops being an eligible master empties its own.
Otherwise an entry survives the replacement or abandonment of the held Sync
and a Follow_Up timeout. Only a paired Sync or an origination leaves entries
behind. A held Sync that a new one replaces is abandoned as before (see
Pairing).

No relay other than the current one ever has a stamped record, because every
relay stamps into the same egress record word of a port. The sequencer
therefore takes a Sync after a paired one only once the paired Sync's terms
are written and none of its egress records is stamped, being written or
waiting to be read back, which is at most a few tens of cycles after the
terms. From then on, a port job whose relay is not the loaded one waits in
its slot without stamping, and the loader reloads the two words of that
relay's bank for it (see Meeting requests).

Because the shift waits for the domain's one-step prepare and its request, a
prepare ends while its relay is current, with its request or at a clearing
(see One-step transmit). The Follow_Up guard of ``wc_msg`` takes the
Follow_Up of either of the last two Syncs that a port sent two-step in a
domain (see the transmit specification, Follow_Up guard), and ``wc_msg``
sends a port no Sync of a domain whose Follow_Up could fall outside those two
(see Follow_Ups owed).

Follow_Up computation
---------------------

The relay follows IEEE Std 802.1AS-2020. The MDSyncReceiveSM sets
upstreamTxTime to the Sync's ingress time less meanLinkDelay divided by
neighborRateRatio (11.2.14.2.1, setMDSyncReceiveMDSR()). The
PortSyncSyncReceive state machine adds neighborRateRatio − 1 to the rateRatio
received in the Follow_Up information TLV. The MDSyncSendSM forms the relayed
correction as followUpCorrectionField plus rateRatio times the difference of
egress time and upstreamTxTime (11.2.15.2.3, setFollowUp()). With the names
below, this is the statement that the reference model implements.

.. list-table::
   :header-rows: 1

   * - Name
     - Meaning
   * - ``F``
     - correctionField of the upstream Follow_Up, ns x 2^16, signed
   * - ``c``
     - cumulativeScaledRateOffset of the upstream Follow_Up, signed 32 bits
   * - ``n``
     - neighborRateRatio of the slave port from the lookup, as (ratio − 1) x 2^41, signed 32 bits
   * - ``D``
     - meanLinkDelay of the slave port from the lookup, ns x 2^16
   * - ``i``
     - ingress time: ``ALU_CONV`` of the Sync's timestamp with the ingress latency of the slave port
   * - ``e(m)``
     - egress time of the Sync sent on port m: ``ALU_CONV`` of the report's timestamp with the egress latency of port m

::

   r            = sat32(c + n)
   rateRatio    = 1 + r / 2^41
   correction_m = F + rateRatio x ( (e(m) - i) + D / (1 + n / 2^41) )

``sat32`` clamps to the range of a signed 32-bit integer. ``r`` is the
cumulativeScaledRateOffset sent in every relayed Follow_Up of the Sync. The
time difference ``e(m) − i`` is taken across the nanosecond wrap, so ingress
and egress may lie in different seconds, and ``F`` may be negative.

The correction must match this statement within 1 ns. The hardware evaluates
it as follows, with ``MUL`` as defined in the arithmetic section (rounded, shift
41)::

   q        = r - n
   base     = F + D + MUL(D, q)
   R        = TDIFF(e(m), i)
   correction_m = base + R + MUL(R, r)

``D x rateRatio / neighborRateRatio`` is formed as ``D x (1 + q / 2^41)``.
The two differ by ``D x q x n / 2^82`` divided by the neighbor rate ratio,
which is below ``D x 2^-20`` for any 32-bit ``q`` and ``n``: under 1 ps for a
1 µs link and under 1 ns up to 1 ms. Each ``MUL`` rounds to half a unit of
2^-16 ns. No reciprocal is formed. ``q`` always fits in 32 bits, because ``r``
saturates towards the sign of ``c + n``.

The standard's rateRatio is additive. Multiplying ``(1 + c/2^41)`` by the
neighbor rate ratio instead differs by ``c x n / 2^82``, below 2^-20 relative.
The additive form needs no multiply and makes ``r`` exact.

The Follow_Up request carries ``origin`` = preciseOriginTimestamp of the
upstream Follow_Up, ``correction`` = ``correction_m``, ``rate_offset`` = ``r``,
``sequence_id`` = the sequenceId of the Sync sent on port m, ``tlv`` = the
gmTimeBaseIndicator, lastGmPhaseChange and scaledLastGmFreqChange of the
upstream Follow_Up (in the layout of domain word 0, bits 143:0), ``ref_id`` =
the upstream sequenceId and ``port_mask`` = port m only. The origin, the TLV
fields and the ``ref_id`` come from the loaded context of the relay, which
the pairing fills from the Follow_Up and a reload from word 0 of the relay's
bank. The correctionField of a received two-step Sync is not used.

Servo sample
------------

Every paired Sync gives one sample with ``domain``, ``gm_origin`` = the
upstream preciseOriginTimestamp, ``correction`` = ``base`` (the upstream
correction plus the link delay term, as in the ClockSlaveSync state machine,
10.2.13), ``ingress`` = ``i`` and ``rate_ratio`` = ``r``.

One-step receive
----------------

A Sync with twoStepFlag clear from the slave port carries the origin, the
correction and the Follow_Up information TLV that a Follow_Up would carry. It
is relayed as a two-step Sync with its own Follow_Up on every eligible master
port that does not relay one-step (see One-step transmit), and it gives the
servo one sample, exactly as a two-step Sync with its Follow_Up would. In the equations above, ``F`` is the correctionField of the
one-step Sync, ``c`` its cumulativeScaledRateOffset and the
preciseOriginTimestamp of the relayed Follow_Ups is its originTimestamp.
A one-step Sync without the TLV is taken with ``c`` = 0 and zero TLV fields,
as dispatch delivers them.

The sequencer looks at a one-step Sync twice, because the pairing needs the
ingress time in its relay bank and the message must stay on offer until its
fields are written to both copies of word 0.

#. The first look is a Sync: the same queue pushes, timer starts, ingress job
   and relay records as for a two-step Sync, and the domain is marked as
   holding a one-step Sync. The message is not taken (``rx_ready`` stays low).
#. The second look comes when the message is offered again, or is still
   offered, with the domain marked, the Sync held and the same sequenceId. It
   is the pairing of that Sync, with every rule of a pairing Follow_Up: it
   waits for the ingress job, it may be withdrawn by dispatch, and the message
   is taken when both writes of word 0 are taken. The Follow_Up timer is stopped
   there.

A one-step Sync whose sequenceId equals the held one of a one-step relay is
always a second look. It is discarded with ``RSN_FUP_DUPLICATE`` when that
Sync is already paired, and with ``RSN_FUP_LATE`` when the relay was abandoned
or cleared. A two-step Follow_Up while the held Sync is one-step is classified
as if that Sync were paired. For example, a one-step Sync 17 is looked at, its
ingress conversion takes eight cycles and dispatch withdraws the offer after
four. A Follow_Up 17 offered meanwhile is discarded as a duplicate, and Sync
17, offered again, pairs and is taken.

One-step transmit
-----------------

A master port ``m`` is requested one-step when ``regs.one_step_enable[m]`` is
set as the Sync is taken and everything the correction needs is present when
the frame is committed. That
is the case for the relay of a one-step Sync and for every Sync originated as
grandmaster (see One-step origination). The relay of a two-step Sync is sent
two-step on every port.

Of the correction of a one-step frame, only the egress latency and the
sequenceId belong to the port. The shim adds the latency as it takes its slot,
and ``wc_msg`` supplies each port's own sequenceId. Everything else is shared,
so we run one prepare per one-step Sync and domain, whatever the number of
one-step ports, and make one request for all of them.

At the first look of a one-step Sync, the Sync request queued for the domain
leaves out the eligible ports with ``one_step_enable`` set. Their relay
records are set *busy* with no job on them, which means that they wait for the
prepare. The unit reads ``one_step_enable`` only here and at the tick of an
origination. From then on, a record waits for the prepare when it is *busy*
and no port job holds it, whatever the register holds. A two-step port whose
report starts a job during the prepare therefore never joins the one-step
request, and a port whose bit is cleared after the first look stays in it.

The prepare runs beside the Follow_Up job of the pairing rather than after
it. The sequencer starts it as soon as the pairing has read the
ingress time ``i`` into the loaded context (or, for a context that is already
ready, in any cycle where it could start a record job), ahead of the domain's
stamped records. It takes a job slot, runs on the one-step channel of
``wc_alu`` (``ALU_CLIENT_ONESTEP``), reads the cycle count ``c0`` when it
starts, and holds the loaded context until it ends. With the names of the
Follow_Up computation and ``T(k)`` the LocalClock time of count ``k``, it
computes::

   ref  = c0 + 64
   R    = TDIFF(CONV(c0, lane 0, b = 64 x increment), i)      = T(ref) - i
   P    = (R + MUL(R, r)) + base
   step = MUL(increment, 2^30 + (r >>> 11), 30)               = increment x (1 + r / 2^41)
   lane = MUL(4 x LANE_STEP_SCALED, 2^30 + (r >>> 11), 30)    = 3.2 ns x (1 + r / 2^41)

``64 x increment`` is a shift of the increment register, not a product. The
chain takes seven ALU operations. The conversion and ``R`` need only ``i``, so
they run while the Follow_Up job looks up the slave port and forms ``r``. The
prepare then waits for ``r``, which the loaded context flags in the cycle its
result is written, and issues ``MUL(R, r)``. When that product returns, the
sum with ``R`` and the ``step`` and ``lane`` products are issued in three
consecutive cycles. The last addition waits for ``base``, which is flagged the
same way when the Follow_Up job's last addition returns, three cycles before
the Follow_Up terms are written to domain word 2. The sums are taken modulo
2^64, so the order of the additions does not change ``P``. The ``step`` and
``lane`` products are issued only after the sum with ``R``
has taken its operand, because their results overwrite the product in the
prepare's result register.

``P`` is the correction of a frame whose SFD is stamped at count ``ref`` in
lane 0, without egress latency, which is the relay equation with ``e(m) =
T(ref)``. A frame of port ``m`` stamped at count ``c`` in lane ``l`` carries

::

   P + L(m) + (c - ref) x step      (+ lane when l is 4)

where ``L(m)`` is the port's egress latency register. The shim adds ``L(m)`` at
the load and the rest at SFD. ``L(m)`` is not scaled by the rate ratio, which
leaves an error of ``L(m) x r / 2^41`` (20 ps for 100 ns at 200 ppm). ``step``
and ``lane`` drop the low eleven bits of ``r``, which changes them by under
2^-29 of their value. Every value is final before the request is made, so a
frame never carries a partly updated correction.

The prepare then offers one request:

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``kind``, ``cancel``
     - ``TXK_SYNC``, 0
   * - ``port_mask``
     - every port of the domain whose record still waits for the prepare, taken
       when the request is raised
   * - ``ref_id``
     - the upstream sequenceId (the ref_id of the origination as grandmaster)
   * - ``body``
     - ``wc_tx_body_onestep_t`` with ``one_step`` = 1, ``prepared`` = ``P``,
       ``step``, ``ref_count`` = ``ref`` and ``lane_term`` = ``lane``

The request is held unchanged until ``tx_ready``, however long ``wc_msg``
takes to load the slots, and it is the one source register of those loads. The
body sits in the prepare's result register and the mask in its sequenceId
register, which a prepare does not need by then, so no state is kept per port.
When the request is taken, every port of the mask whose record still waits
becomes *sent*. Two-step master ports of the same Sync have their own
two-step request, queued at the first look as before.

For example, domain 0 relays a one-step Sync to master ports 0 to 8, of which
only port 3 has ``one_step_enable`` clear. The first look queues a two-step
request for port 3, and ports 0 to 2 and 4 to 8 wait. A few cycles after the
pairing the prepare starts, and about 40 cycles later, seven to ten cycles
after the Follow_Up terms are done, it offers one request with
``port_mask`` = 0x1F7. If port 5 goes down while that request waits for
``tx_ready``, the request stays as it is, port 5's record is cleared at once,
and when the request is taken the other seven records become *sent*.

A prepare ends without a request in these cases, and the records still
waiting for it become idle, so those ports get neither a one-step Sync nor a
Follow_Up:

- its domain is cleared (Sync receipt timeout, slave-port or grandmaster
  change, ``gm_self`` falling) before the request is shown on ``tx``. A prepare that
  waits for ``r`` or ``base`` leaves at once, and one with products in the ALU
  leaves when they have returned. This includes a request that waits behind a
  queued Sync request or withdrawal, so no slot is loaded after the withdrawal
  of its Sync;
- no port waits any more when the request would be raised;
- the TDIFF or, as grandmaster, the TSUM overflows.

A clearing after the request was shown does not change it. It is taken first,
the withdrawal queued by the clearing follows, and ``wc_msg`` clears the
slots it loaded. The records are not set *sent*, so later reports of that
Sync are ignored.

A new Sync of the domain is not taken while its one-step request is offered,
so the words that the frame is built from (origin and TLV in domain word 0,
``r`` in domain word 2) are still those of its relay when the request is
taken. ``wc_msg`` checks them again when it builds the frame.

The report of every Sync says how its frame left. A report with ``two_step``
set means that the frame left with twoStepFlag set, because it was requested
two-step, the shim fell back, or ``wc_msg`` sent it two-step at once. The port
then gets its Follow_Up with ``correction_m`` from the egress timestamp. A
report with ``two_step`` clear ends the relay of that port with no Follow_Up,
and a ``dropped`` report ends it as for two-step. The unit decides from the
report alone and never from ``one_step_enable``, which software may write at
any time. For example, port 4 is requested one-step and its bit is cleared
while the request waits for ``tx_ready``. ``wc_msg`` then sends port 4
two-step at once, its report has ``two_step`` set, and port 4 gets its
Follow_Up. Had the bit been cleared after the slot was loaded, the frame would
have left one-step and port 4 would get none.

The reference count lies 64 counts (142 ns) after the prepare starts. With the
ALU free the chain ends 38 to 42 counts later, so the request heads
``sync_tx`` 22 to 26 counts before ``ref``. That leaves room for the minimum
lead that ``wc_msg`` checks there and for its sequenceId reads, and a slot that
answers after ``ref`` is caught up by the shim. A longer lead would let a frame
on an idle 10 Gb/s port reach its SFD before ``ref``, where the shim cannot
apply a negative advance and falls back. A port whose lead has run out when
the request heads ``sync_tx`` is sent two-step at once and gets its
Follow_Up. The prepare starts when the ingress time is in, not at the pairing
a few cycles earlier, because the lead is a shift of the increment and cannot
be raised by those few counts, and an earlier ``c0`` would take them from the
room after the request.

.. list-table::
   :header-rows: 1

   * - Measured with nine one-step master ports, ALU, context port and transmit channel free
     - Cycles (at 450 MHz)
     - Run
   * - offer of the one-step Sync to its request
     - 54 to 57 (120 to 127 ns)
     - ``sync_onestep_tx``, seeds 1 to 3
   * - start of the prepare to the request
     - 38 to 42 (84 to 93 ns)
     - ``sync_onestep_tx``, seeds 1 to 3
   * - Follow_Up terms ready to the request
     - 7 to 10
     - ``sync_onestep_tx``, seeds 1 to 3

These figures come from ``make test``. Before the prepare ran beside the
Follow_Up terms, the same runs gave 89 to 95 cycles from the offer to the
request.

Origination as grandmaster
--------------------------

A domain whose ``gm_self`` is high has no slave port, so nothing is relayed in
it, and the unit sends the domain's own Syncs instead. A two-step master port
gets each Sync two-step with a Follow_Up whose preciseOriginTimestamp is the
domain time at the Sync's egress. A one-step master port gets it one-step, as
described under One-step origination. The relay machinery is reused: the
relay records, the port jobs and the loaded context work as for a relayed
Sync, and only the Follow_Up chain differs.

The pace is the ``TMR_SYNC_TX`` timer of ``wc_msg``. We take the event of the
lowest eligible master port of the domain as the domain's tick and ignore the
events of the other ports, so one Sync request covers all master ports. A
tick is latched for the sequencer when ``gm_self[d]`` and
``anchor_valid[d]`` are high and the sequencer has no slave port on record
for the domain. The latch is dropped as soon as any of the three conditions
fails. The sequencer takes a latched tick after the Follow_Up timeouts and
before received messages, when a job slot is free, the request queue has
room, no Follow_Up of the domain is being offered and the last origination can
be handed over as a paired Sync can. In that step it

- starts a new relay as a new Sync does (bank, records, old-relay entries),
- counts the domain's held sequenceId up by one and uses it as the ``ref_id``
  of the origination,
- queues one Sync request with ``port_mask`` set for every eligible master
  port with ``one_step_enable`` clear and marks those records *sent*, and sets
  the records of the eligible one-step ports *busy* to wait for the prepare,
- starts a job that writes word 0 of the new relay's bank with the
  Follow_Up information TLV of a grandmaster and the ``ref_id`` in bits
  239:224. In a grandmaster domain, domain word 0 is written only by the
  one-step prepare, for the one-step frames that read it (see One-step
  origination).

The TLV fields are zero. The standard's grandmaster takes gmTimeBaseIndicator,
lastGmPhaseChange and scaledLastGmFreqChange from its ClockSource entity,
and this engine has no such interface, so the values stay at their initial
zero. cumulativeScaledRateOffset is not zero in general. The ClockMasterSyncSend
state machine sends gmRateRatio, the frequency of the grandmaster's time over
that of its LocalClock, and here the grandmaster's time is the domain clock,
which runs at ``1 + Ar / 2^41`` of LocalClock. We therefore send ``Ar``.
The neighbor measures the rate of our LocalClock, so with zero it would follow
LocalClock instead of the domain clock. For example, a domain that was slave
of a grandmaster 50 ppm slower than our oscillator keeps running 50 ppm below
LocalClock as grandmaster, and a neighbor given zero drifts 50 ppm away from it
between Syncs.

Reports of the originated Sync start port jobs as for a relay. A port job
converts the egress timestamp with ``ALU_CONV`` and the port's egress
latency. If the domain's context is not loaded, it stamps the record and the
loader takes the domain. For a domain without a slave port the loader reads
no context words. In the cycle the jobs of the old context have drained, it
copies ``anchor[d]`` into the loaded context: ``Al`` into the ingress
register, ``Ar`` into the rate register, and ``Ad`` into the origin register
with its fraction in the base register. In the same cycle it sets the
sequenceId register to the ref_id of the origination it loads, whether that
is the current relay or an older one. All three anchor fields come from one
cycle, so they always describe one line, even when ``wc_vclk`` moves the anchor while
the Follow_Ups are computed. With the names of the domain clocks
specification, the job then computes

::

   u = TDIFF(e(m), Al)
   m = MUL(u, Ar)                 rounded, shift 41
   z = u + m
   D = TSUM(Ad, z)                domain time of the egress, D(e(m))

and requests the Follow_Up with ``origin`` = the seconds and nanoseconds of
``D``, ``correction`` = the fraction of ``D`` (0 to 65535, in ns x 2^16),
``rate_offset`` = ``Ar`` of the loaded context, ``sequence_id`` = the
sequenceId of the Sync sent on port
m, ``ref_id`` = the ref_id of the origination and ``tlv`` = zero, the TLV
fields of a grandmaster. A TDIFF or TSUM that overflows
ends the job with no Follow_Up. This happens only when the anchor lies seconds away from the
egress time, which the periodic re-anchoring of the servo rules out.

For example, with ``Al`` = 100.000000000 s, ``Ad`` = 5000.000000000 s,
``Ar`` = 2^30 (about 488 ppm) and an egress at 100.001000000 s, ``u`` is 1 ms
and ``m`` is 488.28125 ns. The Follow_Up carries 5000.001000488 s as
preciseOriginTimestamp and 0.28125 ns (18432) as correctionField.

Origination stops at once when ``gm_self[d]`` falls. The latched tick is
dropped, and a port job that has not yet offered its Follow_Up ends without
one. A Follow_Up request that is already offered is held until taken, as the
transmit channel requires. Its ``ref_id`` comes from the loaded context, so
the clearing, and any Sync or origination that follows while the request
waits, leave it unchanged. ``gm_self`` falls when a slave port appears, so
the sequencer then clears the domain as for any slave-port change and
withdraws the pending Syncs of the master ports (``cancel`` = 1). Reports of
the last originated Sync that come later find idle records and are ignored.
A domain that is disabled also drops ``gm_self``, and its ports leave the
master role, which clears their records. A Sync already sent when its domain
is disabled gets no Follow_Up.

The sequenceIds of the Syncs are those that ``wc_msg`` gives each port and
domain, so they continue across relay and origination.

One-step origination
--------------------

As grandmaster, the one-step ports of the domain are left out of the
origination's Sync request and wait for a prepare, as in a relay. The loader
takes the domain's anchor (``Al``, ``Ar``, ``Ad``) as described under
Origination as grandmaster, and the prepare computes, with the same ``ref``
and ``c0``::

   u    = TDIFF(CONV(c0, lane 0, b = 64 x increment), Al)
   z    = u + MUL(u, Ar)
   D    = TSUM(Ad, z)                               domain time at T(ref)
   step = MUL(increment, 2^30 + (Ar >>> 11), 30)
   lane = MUL(4 x LANE_STEP_SCALED, 2^30 + (Ar >>> 11), 30)

Once the origination's own write of bank word 0 has been taken, it writes
the two words that ``wc_msg`` builds the frame from, each as a whole word:

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Contents
   * - ``ctx_domain_addr(d, 0)``
     - [143:0]
     - zero (the Follow_Up information TLV fields of a grandmaster)
   * -
     - [223:144]
     - originTimestamp, the seconds (223:176) and whole nanoseconds (175:144) of ``D``
   * -
     - [239:224]
     - the ref_id of the origination
   * - ``ctx_domain_addr(d, 2)``
     - [95:64]
     - ``Ar``, the cumulativeScaledRateOffset of the frame's TLV
   * -
     - [63:0]
     - zero

The request then carries ``prepared`` = the fraction of ``D`` (0 to 65535, in
ns x 2^16) and the step and lane term of the domain clock's rate. A frame
stamped at count ``c`` thus carries an originTimestamp and a correctionField
whose sum is ``D(T(ref)) + L(m) + (c - ref) x step``, the domain time at its
SFD plus the egress latency, to within the latency times ``Ar / 2^41``. A
report with ``two_step`` set gets the originated Follow_Up of a two-step port.

Context words
-------------

All writes are whole 256-bit words. Unlisted bits are written as zero. Word 0
of a relay bank has the layout of domain word 0.

.. list-table::
   :header-rows: 1

   * - Address
     - Bits
     - Contents
     - Written
   * - ``ctx_domain_addr(d, 0)``, ``ctx_relay_addr(d, b, 0)``
     - [15:0]
     - gmTimeBaseIndicator
     - both on pairing with the same data, bank word 0 first. Bank word 0
       with the TLV fields zero at each origination, and domain word 0 by
       the one-step prepare of an origination. ``wc_msg`` reads domain word
       0 for one-step frames, and the loader reads bank word 0
   * -
     - [111:16]
     - lastGmPhaseChange
     -
   * -
     - [143:112]
     - scaledLastGmFreqChange
     -
   * -
     - [223:144]
     - preciseOriginTimestamp (seconds 79:32, nanoseconds 31:0)
     -
   * -
     - [239:224]
     - upstream sequenceId, or the ref_id of an origination
     -
   * - ``ctx_domain_addr(d, 2)``
     - [63:0], [95:64]
     - ``base``, ``r``
     - by the Follow_Up job, read by ``wc_msg`` for one-step frames
   * - ``ctx_relay_addr(d, b, 1)``
     - all
     - ingress time ``i`` (``wc_time_t``) and Sync sequenceId, then also
       ``base`` and ``r``
     - by the ingress job, then again by the Follow_Up job after domain word
       2, read by the loader
   * - ``ctx_pd_addr(p, d, 2)``
     - [93:0], [109:94], [113:110]
     - egress time, sequenceId of the Sync sent on p, record generation
     - by a port job before the current relay's terms are ready

The relay banks belong to ``wc_sync`` alone, and the layout of word 1 is the
unit's own. A reload reads the two words of the relay's bank, so domain words
0 and 2, which every pairing rewrites for ``wc_msg``, are never read back. Domain
words 1 and 3 and words 232 to 239 are not used. As grandmaster, the one-step
prepare also writes domain words 0 and 2 as listed under One-step
origination. Each word is written by one step of one domain's processing,
which is ordered by the sequencer and the loader, so no word is ever read and
written back.

Pairing
-------

Only Sync and Follow_Up messages from the slave port of their domain are used.
The held state of a domain is *none*, *held* (Sync without Follow_Up),
*paired* or *abandoned* (Follow_Up timed out), together with the held
sequenceId. A Follow_Up is classified by ``delta = sequenceId − held`` taken
modulo 2^16, where a delta with bit 15 set means older.

.. list-table::
   :header-rows: 1

   * - State
     - delta = 0
     - older
     - newer
   * - none
     - ``RSN_FUP_EARLY``
     - ``RSN_FUP_EARLY``
     - ``RSN_FUP_EARLY``
   * - held
     - paired
     - ``RSN_FUP_LATE``
     - ``RSN_FUP_EARLY``
   * - paired
     - ``RSN_FUP_DUPLICATE``
     - ``RSN_FUP_LATE``
     - ``RSN_FUP_EARLY``
   * - abandoned
     - ``RSN_FUP_LATE``
     - ``RSN_FUP_LATE``
     - ``RSN_FUP_EARLY``

A new Sync replaces a held one that has no Follow_Up yet. The older Sync is
counted with ``RSN_REPLACED`` and its relays are abandoned. A paired Sync is
not replaced: its relays go on as older relays (see Consecutive Syncs).

Timeouts and state changes
--------------------------

The sequencer takes events in this order: slave-port or grandmaster change,
Sync receipt timeout, Follow_Up timeout, origination tick, received message.
Lower domains come first within each kind.

.. list-table::
   :header-rows: 1

   * - Event
     - Effect
   * - ``TMR_FUP_TIMEOUT`` while held
     - The Sync is abandoned: no Follow_Up for any of its relays, counted as
       ``RSN_FUP_TIMEOUT`` on the Sync. Syncs already requested are not withdrawn.
       Older relays go on. The event is ignored in any other state.
   * - ``TMR_SYNC_RX_TIMEOUT``
     - Held state cleared, every relay of the domain ended, one withdrawal
       (``cancel`` = 1, ``TXK_SYNC``, ``port_mask`` = every port whose role is
       ``ROLE_MASTER``) when that mask is not empty, ``RSN_SYNC_TIMEOUT`` counted,
       ``irq_set[IRQ_SYNC_TIMEOUT]`` and ``sync_timeout[d]`` pulsed. If a Sync was held, its
       Follow_Up timer is stopped with one ``tmr_set`` stop. In the other states
       no stop is sent, because the pairing or the Follow_Up timeout has already
       ended that timer. It waits while a Follow_Up of the domain is being
       offered, so nothing of the old Sync is requested after it.
   * - slave port of the domain changes, or ``gm_change[d]``
     - The same clearing, with the same withdrawal when the domain had a Sync
       (held, paired or abandoned), but no count and no interrupt. The Follow_Up timer is stopped if
       a Sync was held, and the receipt timer of the old slave port is stopped
       when the slave port changed.
   * - a port stops being an eligible master (link down, not asCapable, other role)
     - Only that port's record and old-relay entry in each domain are
       cleared. Its pending Follow_Up is not sent, even when the port is
       eligible again before its port job would have requested it, and the
       other master ports are not affected.

A timer start or stop from the sequencer waits in the timer queue until
``wc_msg`` takes it, and a timer event of the old deadline can come in that
time. So a receipt or Follow_Up timeout event is dropped while a start or stop
of the same timer and domain is in the queue, and also in the cycle of a Sync
of its domain, whose restart is only being queued. The event then belongs to
the Sync before, and the Sync just taken is neither withdrawn nor abandoned by
it. For example, Sync B is taken 30 cycles before the receipt deadline of Sync
A while ``tmr_set_ready`` is low. The timeout event of A that follows is
dropped, and B's restart sets the next deadline once it is taken. This holds
because ``wc_msg`` raises no event of a deadline after it has taken the start
or stop that replaces it.

A relay ends when its domain is cleared. Reports and jobs of an ended relay
are then stale. Each job has a stale flag, set when the relay of its bank ends
after the job started, when its port stops being an eligible master, or, while
its relay is current, when its port's record is no longer *busy*. A stale
job is dropped at its next check of the flag and its record state. The flag
keeps a port's loss for a job whose relay then stops being current, because
the port's record belongs to the new relay from then on. For example, Sync B's port job for port 2 waits for the ALU when
port 2 goes down for four cycles, which clears the record. Sync C is then
taken and B becomes an older relay, but the job is already stale, so port 2
gets no Follow_Up for B.

A stale job also raises no new context write. An ingress or port job that
waits for the context port when its domain is cleared leaves without writing,
because the jobs of the new Sync may write the same word first and must not be
overwritten. For example, Sync A's port job for port 1 waits in slot 2 while
slots 0 and 1 keep the port. Sync B is taken, and B's port job for port 1, in
a lower slot, stamps the record. If A's job wrote after that, the record job
would read A's sequenceId and egress time and send a Follow_Up for A with the
``ref_id`` of B, and port 1 would get none for B. Only a write that is already
on the port (raised, and held until ``ctx_ready``) is finished. That write was
raised before the clearing, and the port takes nothing else until it is taken,
so it always lands before any write of the new Sync.

The generation of the domain (the bank of its current relay) changes with
each new relay and each clearing, but not at a Follow_Up timeout. It is
written into relay records. Staleness is decided by the stale flag, and the
bank choice adds to it: a new relay never takes the bank of a job of its
domain, so a port job held on the context port across any number of
clearings never finds its own bank current again. Otherwise its record write
could mark *stamped* a record that a record job had just taken, a second
record job would start on it, and both would read the same egress record and
send two Follow_Ups for one relayed Sync.

Withdrawn offers
----------------

Dispatch may withdraw a Follow_Up that has waited four cycles and put another
message on the bus. A pairing therefore needs its Follow_Up offered in every
cycle from the decision until both writes of word 0 are taken, and nothing of
the pairing happens before that cycle. Word 0 is copied into the loaded context
when the loader has drained, and both writes are made from there, so a raised
write never depends on ``rx``.

.. list-table::
   :header-rows: 1

   * - Offer withdrawn
     - Effect
   * - while the loader drains, or before the first write of word 0 is raised
     - The pairing is abandoned with no effect.
   * - after a write of word 0 is raised
     - That write is held unchanged until ``ctx_ready``, then the pairing is
       dropped. The word written holds the fields of this Follow_Up, which
       the next pairing of the domain writes again.

The Follow_Up is classified again when it comes back. The loader stays drained
after an abandoned pairing until a reload needs it, so the returning Follow_Up
is taken in the second cycle of its offer when ``ctx_ready`` is high. For
example, a Follow_Up offered while the Follow_Up job of another domain waits
for the ALU is withdrawn during the drain. Another message is taken meanwhile,
and once that job has finished the Follow_Up pairs in two cycles.

Relay records
-------------

Each port and domain has a two-bit record state of the current relay in flops,
and an old-relay entry (see Consecutive Syncs).

.. list-table::
   :header-rows: 1

   * - State
     - Meaning
   * - idle
     - no relay, relay done, or relay abandoned
   * - sent
     - Sync requested, report awaited
   * - busy
     - a job holds the relay, or, with no job on it, the record waits for the
       one-step prepare
   * - stamped
     - egress time written to the record, Follow_Up terms awaited

A report is used only when it finds its record *sent* with the held
sequenceId as ``ref_id``, or the port's old-relay entry valid with its
sequenceId as ``ref_id``. A report that matches neither is ignored, so a
second report for the same Sync and port makes no Follow_Up.
A record leaves *busy* for idle when its Follow_Up request is taken, which is
the only way a Follow_Up is sent.

Syncs without a Follow_Up
-------------------------

A port gets a Follow_Up for a Sync whose frame left with twoStepFlag set only
while the relay of that Sync lives. It gets none when one of these ends the
relay before the port's Follow_Up request is raised:

- a Sync receipt timeout or a slave-port or grandmaster change, which clear
  the domain, or, for an originated Sync, ``gm_self`` falling;
- the Follow_Up timeout of the Sync, or a newer Sync that replaces it while
  it is held;
- the port stops being an eligible master, even for a few cycles;
- the TDIFF or TSUM of the port's Follow_Up overflows.

A request that was raised before the relay ended is still sent (see Limits).

Meeting requests
----------------

Transmit requests of all domains leave in this order: queued Sync requests and
withdrawals first, in the order of their events (a two-entry queue), then
Follow_Ups of the job slots in slot order from a turn. A request is held until
``tx_ready`` and nothing is dropped. The ``ref_id`` of a job's request, and
the upstream fields of a relayed Follow_Up (origin and TLV fields), come from
the loaded context of the job's relay, which the loader does not change while
a job offers a request. When the queue is full, the sequencer stops taking messages and
events until it drains. A Sync report of a domain waits while a Sync request
or withdrawal of the domain is queued or offered, or a one-step prepare of the
domain waits or runs (see Old-relay entries). Timer events and ``gm_change`` pulses are latched per
domain while the sequencer waits.

``wc_msg`` hands a Follow_Up back when two Follow_Ups of the same port and
domain already wait there (transmit specification, Replacement and
withdrawal). Inside ``wc_gptp`` that never happens, because ``wc_msg`` sends
no Sync whose Follow_Up would not find a place (see Follow_Ups owed), but the
unit handles a hand-back as follows, and its unit tests drive one. The job
keeps its Follow_Up and the channel is free again in the next cycle. The turn
moves to the slot after that job, so every other job that wants to send is offered before it offers again, and one waiting
port does not hold the others. For example, with slot 0 waiting for port 5
and slots 1 and 2 holding Follow_Ups of ports 2 and 7, the channel offers
slot 1, then slot 2, and only then slot 0 again. The turn starts at slot 0
after reset and moves only at a hand-back. A port that goes down has the next
offer refused by ``wc_msg``, which ends the job as a take does.

A job whose Follow_Up was handed back moves to a retry state that does not
use the loaded context, so the loader may pair a Follow_Up of any domain or
reload another relay meanwhile. Before it offers again, the job needs its own
relay loaded and ready. Otherwise it waits in its slot, as any job of a relay
that is not loaded does, until the loader reloads its bank. The reloaded words
give the same ``ref_id`` and upstream fields, so the request is offered again
unchanged. An originated Follow_Up keeps the rate offset of its first offer,
because a reload takes the domain's anchor afresh and ``Ar`` may have moved
since. For example, ``wc_msg`` hands back the Follow_Up of Sync B of domain 0
for port 8, because two Follow_Ups of domain 0 already wait there. Sync C of
domain 1 then pairs, and its Follow_Ups go out on every other master port
while B's job waits. Once a place is free on port 8, B's job offers again,
after a reload of B's bank if C's context is still loaded.

Counter events wait in a two-entry queue and timer starts and stops in a
four-entry queue. A sequencer step is taken only when the queues have room for all that
the step pushes. Context requests are served in this order: the pairing
writes of word 0, loader reads, then job slots. The loader switches the
loaded context to another relay only after every job that uses the context
has finished. While it loads, port jobs of the current relay stamp their
records instead of computing, and those of other relays wait.
A reload whose last word returns in the cycle where its relay ends (a
clearing of its domain) leaves the context not ready. The relay's end has not
yet moved the domain's generation in that cycle, so the context would
otherwise be marked ready for a relay that is gone. Jobs started from it
would be stale at once, and record jobs would leave their records *busy*. For
example, the loader reloads Sync A's bank for a late report of A while Sync C
is current, and its last word returns in the cycle where a grandmaster change
clears the domain. A's relay ends there, so the context stays not ready, and
A's waiting port job leaves as stale.

Follow_Ups owed
---------------

``fup_owed[p][d]`` tells ``wc_msg`` how many Follow_Ups we may still request
for port ``p`` in domain ``d``, saturating at 2. It counts every busy port or
record job of ``(p, d)``, because each may still request a Follow_Up, and one
more when the relay record of ``(p, d)`` is *stamped*. A job of an old relay
counts as two. Such a job may wait for its relay to be loaded while the jobs
of the current relay run, so without it the port's next Sync of the domain
could leave, and its Follow_Up be requested, before the old one. With it the
next Sync waits until the old job's Follow_Up is requested, and the
Follow_Ups of a port and domain are requested in the order of their Syncs. A
one-step prepare is not counted. A stale job is counted too, because it may
already be offering its request. The count is combinational from the job
slots and record states.

``wc_msg`` adds the Follow_Ups it holds for ``(p, d)`` and picks a Sync of
``(p, d)`` only while the Follow_Up of that Sync would find a place and be
named by the guard (transmit specification, Follow_Up room). So every
Follow_Up request we make is taken into a place, and no job reaches the retry
state inside ``wc_gptp``. A held port then delays only its own Syncs of the
domain, and the three job slots keep serving the other ports and domains.

A *sent* record and an old-relay entry need no count. Their Sync is either
still a flag in ``wc_msg``, or it holds its Sync record there until we take
its report, and no other Sync of the port and domain is picked meanwhile. We
start a port job in the cycle where ``wc_msg`` frees that record, and
``wc_msg`` keeps the port's next Sync of the domain back in that cycle, so the
job is counted before that Sync can be picked.

Reset
-----

Every control flop has the asynchronous reset. No message or report is taken
until the first clock edge after reset ends, and no request is offered during
reset. A reset abandons all held Syncs and relays. The context RAM keeps its
contents, and nothing is read from it before it has been written after reset.

Counter events
--------------

All events are ``CNT_DISCARD``.

.. list-table::
   :header-rows: 1

   * - Reason
     - Port, messageType
     - Cause
   * - ``RSN_NOT_SLAVE``
     - receiving port, its type
     - Sync or Follow_Up from a port that is not the domain's slave port
   * - ``RSN_TYPE``
     - receiving port, its type
     - any type other than Sync and Follow_Up
   * - ``RSN_DOMAIN``
     - receiving port, its type
     - domain index not below ``CFG.num_domains``
   * - ``RSN_FUP_EARLY``, ``RSN_FUP_LATE``, ``RSN_FUP_DUPLICATE``
     - receiving port, Follow_Up
     - see the pairing table
   * - ``RSN_FUP_LATE``, ``RSN_FUP_DUPLICATE``
     - receiving port, Sync
     - second look at a one-step Sync whose relay was abandoned or cleared, or is
       already paired
   * - ``RSN_REPLACED``
     - slave port, Sync
     - held Sync replaced before its Follow_Up
   * - ``RSN_FUP_TIMEOUT``
     - slave port, Sync
     - Sync abandoned at the Follow_Up timeout
   * - ``RSN_SYNC_TIMEOUT``
     - slave port, Sync
     - Sync receipt timeout

Limits
------

- The egress latency is added to the prepared correction without the rate
  ratio, which leaves ``L(m) x r / 2^41``. With latencies up to 600 ns and rate
  offsets up to about 1,100 ppm, the worst error of a completed one-step
  correction in the unit tests was 0.57 ns (``make test``,
  ``sync_onestep_rollover``).
- Of the 54 to 57 cycles from the offer of a one-step Sync to its request
  (see One-step transmit, ``make test``), about 10 go to the first look with
  the ingress conversion and the pairing, and about 35 to the Follow_Up
  terms, whose lookup and four dependent ALU operations now set the pace. The
  prepare runs beside them and adds its last addition and the request, 7 to
  10 cycles. The relay latency from the last FCS byte in to the last master
  port's ``tlast`` is not measured in the unit test.
- The one-step lead of 64 counts assumes that the prepare is not held up on
  the ALU. With both ALU channels made ready 30 % of the time, the unit test
  saw requests made up to 20 counts after ``ref`` (``sync_onestep_tx``, seeds
  1 to 7). Those ports are sent two-step at once by ``wc_msg`` and get their
  Follow_Ups. A slow ALU costs more lead than when the prepare started after
  the Follow_Up terms (up to 15 counts late on the same seeds), because ``c0``
  is now read before the terms, whose operations run on the Sync relay
  channel.
- A Follow_Up of a two-step port whose job already waits for the transmit
  channel when its domain is cleared still leaves after the withdrawal. It
  matches a Sync that was sent, so the Follow_Up guard of ``wc_msg`` accepts
  it.
- A grandmaster domain sends at the sync interval of its lowest eligible
  master port. A master port whose own log sync interval differs still gets
  every Sync of the domain, at that pace.
- The lookup's ``valid`` bit is not checked, because a port without a
  measurement is not asCapable and so is never a slave port.
- The relay assumes ``|c|``, ``|n|`` below 2^31. Outside ±976 ppm the
  outgoing offset saturates as stated.

Verification
------------

The unit testbench (``dv/unit/sync``) has its own models of the ALU, of the
peer-delay lookup and of ``wc_msg`` (random back-pressure, its own
sequenceIds, reports after a random delay, a context RAM of 512 words, the two
receipt timers and the Sync interval timer of every port). Like ``wc_msg``,
the model keeps one Sync of a port and domain in flight, so a newer request
replaces a Sync that waits behind it, and it frees the Sync's record only when
its report is taken (a test may have it freed when the report is raised). It
queues the Follow_Ups of a port and domain two deep, hands a request back
only when both places are taken, and builds each Follow_Up with the TLV
fields of its own request. A grandmaster model drives
the anchors and checks every originated Sync request against the ticks (one
request per tick of the lowest eligible master port, mask, consecutive
``ref_id``) and every originated Follow_Up against the domain clock equation
evaluated in 128-bit integers at the egress time that the ``wc_msg`` model
recorded. The origin, correction and rate offset must match exactly on one of
the anchors that were current between the Sync request and the Follow_Up, so
a chain that mixed two anchors fails. It also checks the zero TLV fields in
the origination's bank word 0 and in every originated Follow_Up, that
no Follow_Up is offered after ``gm_self`` has fallen, the withdrawal at the
fall, and that every reported Sync not cut off by a fall has exactly one
Follow_Up. It checks every Follow_Up against the statement above in
double-precision arithmetic within 1 ns, every Sync request and withdrawal,
every servo sample, the Follow_Up information TLV fields and ``ref_id`` of
every Follow_Up as it is built (those of its own upstream Follow_Up), all
counter events and interrupts, and that every expected Follow_Up was sent exactly once. It also
checks that ``rx_ready`` is high only with ``rx_valid`` and that a context
request stays unchanged until ``ctx_ready``. The model of dispatch can withdraw
an offer after four cycles and then drives random data on ``rx``, and the
context model can hold one chosen write without ready for a number of cycles.

For one-step transmit the ``wc_msg`` model logs each one-step request and,
for each port it sends one-step, the count and lane of the stamp. The
testbench checks that each one-step Sync gives exactly one request, whose mask
is every eligible one-step master port of the Sync (a port taken down or out
of the master role during the relay may be left out), ``prepared`` against the
relay equation at ``T(ref)`` within 1 ns, and ``step`` and ``lane_term``
within 2 units. It completes the correction of every one-step frame as the
shim does (``prepared``, the port's egress latency, the count advance times
``step`` and the lane term) and checks it against the relay equation at the
egress time within 1 ns. For originations the grandmaster model checks the
origin in domain word 0, ``prepared`` and the rate in domain word 2 exactly
against the domain clock at ``T(ref)`` on one anchor line, and the origin plus
the completed correction against the domain time at the egress within 1 ns.
Every transmit request must stay unchanged until ``tx_ready``, and a Follow_Up
that is handed back must be offered again unchanged. The ``wc_msg`` model can
stall the Follow_Ups of one port with both places of a domain taken, so that
every further Follow_Up of that port and domain is handed back. These
hand-backs are the unit's own case, which ``fup_owed`` rules out inside
``wc_gptp``. It sends a port of a one-step request two-step at once when its ``one_step_enable`` is clear as it takes the
request, as ``wc_msg`` does, and reports each frame's twoStepFlag. A port must
get a Follow_Up for every reported Sync that left two-step and none for one
that left one-step. The ``wc_msg`` model can hold ``tx_ready`` low for a set number of cycles on every
one-step request.

The two directed tests below stall the context port by hand, give it one
grant at a time and keep read responses back, so that the jobs meet in the
slots and cycles named. Each test fails if its case was not reached.

.. list-table::
   :header-rows: 1

   * - Test
     - Cases
   * - ``sync_relay``
     - 1 to 9 master ports, Follow_Up before some reports and after others, residence up to 9 µs
   * - ``sync_fup_faults``
     - early, duplicated, late, replaced and lost Follow_Ups
   * - ``sync_rollover``
     - ingress and egress in different seconds, negative corrections, ±900 ppm, link delays up to 50 µs
   * - ``sync_timeout``
     - receipt timeout with a Sync still pending and a report that arrives after it,
       and with a Sync held (Follow_Up timer stops counted per domain in both)
   * - ``sync_dr8``
     - master port link down and role change between Sync and Follow_Up, slave-port change, grandmaster change
   * - ``sync_nonslave``
     - messages from master and disabled ports, one-step Syncs
   * - ``sync_dropped``, ``sync_reports``
     - dropped, duplicated and stale reports, one port whose reports return
       after the next Sync is taken
   * - ``sync_next_sync``
     - the next Sync taken 0 to 150 cycles after the Follow_Up of the one
       before, with nine master ports, while its Follow_Ups are computed. The
       test fails unless some of them were sent after the next Sync was taken
   * - ``sync_late_report``
     - one port's report of a Sync returning after the next Sync is taken,
       before that Sync pairs in half of the rounds and after it in the others.
       The test fails unless both cases were seen
   * - ``sync_timeout_window``
     - a Sync taken just before the receipt deadline of a paired Sync, and one
       taken just before the Follow_Up deadline of a held Sync that it
       replaces, with ``tmr_set_ready`` low so that the old deadline fires while
       the restart waits. The test fails unless such an event was seen
   * - ``sync_domains``
     - four domains interleaved under heavy back-pressure on every port
   * - ``sync_reset``
     - reset in mid-traffic, a Sync offered in the first cycle after reset
   * - ``sync_withdraw``
     - Follow_Ups withdrawn while the loader drains, while another write holds the
       context port, and with the write of bank word 0 or of domain word 0
       pending or raised and held, a one-step Sync
       withdrawn before its second look whose domain is cleared by a grandmaster
       change before it is offered again (its relay is withdrawn and the Sync is
       then discarded with ``RSN_FUP_LATE``), then relay rounds with withdrawals
       still on
   * - ``sync_stale_write``
     - a port job of Sync A waiting in slot 2 on its record write when Sync B
       replaces A, and B's port job of the same port stamping the record first
   * - ``sync_onestep_rx``
     - one-step Syncs from the slave port among two-step ones, offers withdrawn
       before the second look, stray Follow_Ups, one-step Syncs from a master
       port, reset while a one-step Sync waits for its ingress time and one offered
       in the first cycle after reset
   * - ``sync_onestep_tx``
     - one-step relays with a random set of one-step ports, one request per
       Sync with its mask and values, reports with and without fallback,
       dropped reports, two-step relays on one-step ports, link down on a
       one-step port, a slow ALU and transmit channel, a reset in mid-operation,
       and the time from the offer to the request with nine one-step ports
   * - ``sync_onestep_hold``
     - one-step requests held 20 to 200 cycles by ``tx_ready``, with a port of the
       request taken down or out of the master role, or a grandmaster change,
       while it is offered, a grandmaster change during the prepare before and
       after the servo sample of its pairing, and one
       while the request waits behind another domain's Sync request, then
       relays with every port one-step again
   * - ``sync_onestep_rollover``
     - one-step relays whose reference count and egress stamp lie in different
       seconds, negative and positive corrections, rate offsets up to 900 ppm
   * - ``sync_onestep_origin``
     - two grandmaster domains with one-step ports beside a relaying domain
       with one-step relays, one-step ports changed with the ticks stopped,
       fallback and dropped reports, anchors moved with rate changes, slow ALU
       and transmit channel
   * - ``sync_onestep_mode``
     - ``one_step_enable`` of master ports written in both directions during
       one-step relays: a few cycles after the first look, while the one-step
       request is held, after it is taken with the reports held back, and late
       in the relay. Every round flips at least one port each way. The test
       fails unless it saw a port cleared before the request and one cleared
       while the request was held, both sent two-step, one cleared after the
       request was taken and sent one-step, and one set after the first look
       and sent two-step
   * - ``sync_reload_clear``
     - a reload of Sync A's bank for a late report of A while Sync C is
       current, whose last word returns in the cycle where a grandmaster change
       clears the domain. The port of the late report must get no Follow_Up for
       A or C, and the test fails unless the reload ended in the cycle of the
       clearing
   * - ``sync_prev_port_flap``
     - a port job of Sync B held in the ALU queue while its port goes down for
       four cycles and comes back, then Sync C taken while the job still
       waits. The port must get no Follow_Up for B, and the test fails unless
       the job was waiting when C was taken
   * - ``sync_origin_prev_clear``
     - an originated Follow_Up of an older relay held by ``tx_ready`` while
       ``gm_self`` falls and a slave port clears the domain. The request must
       stay unchanged with its own ``ref_id``, and the test fails unless the
       clearing came while it was offered
   * - ``sync_origin``
     - two grandmaster domains at different intervals beside a relaying
       domain, 1 to 9 master ports, anchors moved every 40 to 400 cycles with
       and without a rate change, a domain clock crossing a second, dropped
       and duplicated reports, slow ALU and transmit channel
   * - ``sync_origin_edges``
     - ticks without ``gm_self`` and without a valid anchor, ``gm_self`` rising,
       falling with an originated Sync sent and not reported, and falling with
       reports taken and their Follow_Ups in the ALU, relay rounds in between,
       a reset during origination
   * - ``sync_origin_anchor``
     - a grandmaster domain loaded after a relaying domain, the context port
       stalled from the first record stamp, the anchor moved to a new line 20
       to 60 cycles into the stall or before the stamp. Every Follow_Up must
       carry the line in effect at the load, and no word of the grandmaster
       domain may be read
   * - ``sync_fup_hand_back``
     - the Follow_Up of one of nine master ports handed back for 3,000 cycles
       behind two Follow_Ups of its port and domain that wait in the
       ``wc_msg`` model, its port reporting first and the others 400 cycles
       later. The other eight Follow_Ups and a Sync request of another domain
       must be taken during the hand-backs, and the held Follow_Up exactly once
       afterwards, equal to its first offer
   * - ``sync_stall_others``
     - port 8's Follow_Ups stalled with two of domain 0 waiting, so the
       Follow_Up of Sync C for port 8 is handed back at every offer for longer
       than the Follow_Up timeout. A relay of domain 1 and Sync D of domain 0
       pair meanwhile, and every other master port must get their Follow_Ups
       within 3,000 cycles. Port 8 must get C's and D's once its Follow_Ups
       move again, each as it was handed back. Two rounds
   * - ``sync_old_relay``
     - port 9's report of Sync A held until after Syncs B and C have been
       taken, with B paired in half of the rounds and replaced by C while held
       in the others. Port 9's Sync B must wait in the ``wc_msg`` model and be
       replaced, and port 9 must get exactly one Follow_Up of A, with A's
       values, and one of C. Four rounds
   * - ``sync_old_tlv``
     - port 9's report of Sync A held until after Sync B has paired with other
       Follow_Up information TLV fields. A's Follow_Up for port 9, built after
       B's pairing, must carry A's fields, and the test fails unless at least
       four of six rounds built it after that pairing
   * - ``sync_report_wait``
     - a Sync report held on ``rpt_valid`` while the job slots are busy, with
       the ``wc_msg`` model set to free its record when the report is raised
       and let the port's next Sync of the domain leave, and the domain's next
       upstream Sync offered meanwhile. That Sync must not be taken while the
       report waits, and the port must get a Follow_Up for every Sync it sent
       two-step
   * - ``sync_fup_owed``
     - reports before and after the upstream Follow_Up, an old relay's report
       after the next Sync paired with the ALU held so that two are owed,
       Follow_Up timeouts with reports taken, a replaced Sync, ports leaving
       the master role, a link down and grandmaster changes. In every sync
       test a checker holds ``fup_owed`` to at least the Follow_Ups that the
       testbench's reports have left owed, to 0 where nothing was reported,
       and back to 0 within 200 cycles once nothing is owed
   * - ``sync_report_race``
     - port 9's entry holding Sync A and its Sync B waiting behind A in the
       ``wc_msg`` model, Sync C taken, then ``tx_ready`` held low for 60
       cycles while A's report is raised. B must either leave with its
       Follow_Up or be replaced by C, and A and C must get theirs. Four
       rounds

Every test starts from random flop contents (two-state random start of
``wc_sync``). All tests pass on their listed seeds (``make test``). Before
one-step was added the two-step tests also passed on twelve more seeds each,
and the worst correction error seen was 0.026 ns, in the rollover test with
50 µs link delays. The five one-step tests were also run on seeds 4 to 7.
The test of a request waiting behind another request was checked against a
copy of the RTL with the drop of such a request removed, which it failed, as
were copies with the egress latency put back into ``prepared``, one port left
out of the mask, and the grandmaster's fraction, rate word and report routing
broken.
The test ``sync_onestep_mode`` failed on all three seeds against a copy of the
unit that chose the ports of the one-step request, and the Follow_Up of a
report, by the value of ``one_step_enable`` in the cycle it handled them.
The test ``sync_fup_hand_back`` failed on all three seeds against a copy that
ignored ``tx_retry`` (the Follow_Up was never sent) and against one that took
the hand-back but kept the fixed slot order (the other Follow_Ups waited).
