Formal proofs
=============

The proofs cover the pairing of Sync and Follow_Up, which is where a relay can
lose, duplicate or misplace a message in ways that random simulation seldom
reaches, the conservation of events in the event FIFO of time I/O, and the
one-step slot protocol between ``wc_msg`` and the transmit shims. They run
on the small build ``WC_CFG_SMALL`` (two ports, two domains, an event FIFO of
four entries), or for the slot on the same sizes with both ports GMII, with
SymbiYosys, and ``make formal`` runs all of them.

We use three harnesses for the pairing and the FIFO. The first holds ``wc_sync`` alone, with its neighbours
(the ALU, the peer-delay lookup and ``wc_msg``) replaced by free inputs under
the interface rules below. The second holds the frame builder of ``wc_msg``
(``wc_msg_builder``), where the Follow_Up guard is checked. Putting the two
units together was not an option, because ``wc_msg`` carries the 256 x 256
context RAM and writes all of it after reset, which leaves far too much state
for a proof. The third holds the event FIFO of ``wc_tio`` (``wc_tio_fifo``)
over its RAM wrapper, read as the register window reads it (see below).

Properties
----------

.. list-table::
   :header-rows: 1

   * - Property
     - Statement
     - Engine
     - Result
   * - ``p_fup_one_port``
     - Every Follow_Up request of ``wc_sync`` names exactly one port, and that
       port exists in the build.
     - k-induction, depth 4 (bitwuzla)
     - proved
   * - ``p_fup_after_report``
     - A Follow_Up request for port p, domain d and sequenceId s comes after
       ``wc_sync`` was given the egress report (``TXK_SYNC``, not dropped,
       ``two_step`` set) of the Sync sent on p in d with sequenceId s. A Sync
       reported as sent one-step therefore never gets a Follow_Up.
     - k-induction, depth 4 (bitwuzla)
     - proved
   * - ``p_fup_ref``
     - That Follow_Up carries the report's ``ref_id`` (the upstream sequenceId).
     - k-induction, depth 4 (bitwuzla)
     - proved
   * - ``p_fup_once``
     - No second Follow_Up is requested for the same relayed Sync on the same
       port.
     - k-induction, depth 4 (bitwuzla)
     - proved
   * - ``p_fup_not_abandoned``
     - Once the sequencer acts on the Sync receipt timeout of a domain, no
       Follow_Up of that domain is requested, in that cycle or later, until the
       sequencer starts a new relay on a Sync from the domain's slave port (a
       two-step Sync is taken in that cycle, a one-step Sync at its first look).
     - k-induction, depth 4 (bitwuzla)
     - proved
   * - ``p_rx_taken_offered``
     - ``rx_ready`` is high only while a message is offered.
     - BMC, depth 24 (yices)
     - passes to depth 24
   * - ``p_fup_guard_read``, ``p_fup_guard_valid``, ``p_fup_guard_sequence``
     - The builder commits a Follow_Up only if, in the same build, it read the
       guard of the frame's own port and domain (port-domain word 0), found its
       current or its previous entry valid and of the port's current epoch,
       and wrote that entry's sequenceId into frame bytes 44 and 45.
     - abc pdr
     - proved

The k-induction and pdr results are unbounded, the FIFO proofs included. Two
runs are bounded, the BMC of the shim harness of the one-step slot (depth 37,
see below) and the BMC of ``p_rx_taken_offered``, which holds to depth 24. The
latter was kept after the pairing was changed to wait for its offer, because
it found the withdrawn Follow_Up that the pairing used to complete without
``rx_valid``.

A Follow_Up is identified by a watched triple. The harness takes a port, a
domain and a sequenceId as free inputs held constant for the whole run, and
tracks only the Follow_Ups and reports of that triple. Because the solver
chooses the triple, a proof holds for every triple. For example, with the
triple (port 1, domain 0, sequenceId 7), ``p_fup_after_report`` fails if a
Follow_Up for port 1 in domain 0 carries sequenceId 7 before a report of port
1, domain 0, sequenceId 7 was taken.

Event FIFO conservation
-----------------------

The harness ``fv_tio_fifo`` offers events to ``wc_tio_fifo`` from a free
producer that holds each offer until it is taken. The RAM write grant and the
pop are free. A pop reads the head word of the RAM in the same cycle, as a read
of ``EVT_NS`` does in ``wc_tio``, and the word appears in the next cycle. The
harness counts the entries stored (offers taken and not dropped) and read, and
follows one watched entry, chosen by a free input when it is stored, with the
number of entries ahead of it.

.. list-table::
   :header-rows: 1

   * - Property
     - Statement
     - Engine
     - Result
   * - ``p_drop_only_full``
     - An offer is dropped only while the FIFO holds four entries.
     - abc pdr
     - proved
   * - ``p_no_drop_with_room``
     - An offer made while the FIFO has room is never dropped.
     - abc pdr
     - proved
   * - ``p_fill``
     - The fill equals the entries stored less the entries read, so no entry
       is lost, made up or read twice.
     - abc pdr
     - proved
   * - ``p_watched_data``
     - The watched entry is read after exactly the entries that were ahead of
       it, and it reads back unchanged.
     - abc pdr
     - proved

Together these say that every event offered is either dropped (which
``wc_tio`` counts in ``EVT_DROPPED``, the counter event and
``IRQ_EVENT_OVERFLOW``) or read once, in order and intact. The step from a pin
to the offer (synchronizer, capture queue and conversion) is not in the proof.
The unit tests check it with the same sequence rule, where every event that is
not read back must be counted as dropped.

Lemmas
------

k-induction needs the properties to be inductive, so the ``wc_sync`` harness
also proves lemmas on the unit's own state, read through the wrapper
``fv_sync_dut``. Each run proves its property together with the lemmas it
needs. Every run but ``taken_offered`` takes ``l_job_state`` together with
``l_records``, ``l_reported``, ``l_owner``, ``l_pair``, ``l_single`` and
``l_context``, because ``l_job_state`` holds only with the context lemmas (see
below), and ``abandoned`` adds ``l_abandoned``.

The lemmas lean on the stale flag of each job. A stale job raises no new
record or ingress write and goes idle, and only a write it already held on the
context port is finished, which always lands before any write of the newer
Sync. A stale job already offering its Follow_Up still sends it. So
``l_single`` counts a stale port job as a holder until it ends, and a stale job
in the Follow_Up chain only once it offers. ``l_context`` ties a relay job,
from its record read to its request, to a loaded context of its own domain
that holds the upstream sequenceId of its relay.

A stale record write that is still on the context port finds no stamped
record of its port. The loaded context of its domain's current relay is not
ready at the same time, unless the job belongs to that relay and went stale
because it lost its port or record. Then the record is idle and no other job
of the same generation holds the port, because every new report or record
job of that port needs a new relay first.

.. list-table::
   :header-rows: 1

   * - Lemma
     - Statement
   * - ``l_job_state``
     - Each job slot is in a state of its kind, and relay jobs hold a port and
       domain of the build. The transmit, context and ALU locks point at a
       slot that is requesting. The context response queue holds exactly the
       one read in flight, and a slot waiting for a record is its owner. The
       Sync request queue is consistent, and a pairing in progress always has
       a free slot. Every *busy* relay record is held by a relay job that is
       not stale. With no one-step port, no record therefore waits for a
       prepare, and no prepare starts. A record job started from a context of
       an old generation would break this, which ``l_context`` rules out.
   * - ``l_records``
     - A stamped relay record, and every record that a job reads, was written
       since reset.
   * - ``l_reported``
     - Until the watched report arrives, no job and no written record holds the
       watched sequenceId for the watched port and domain.
   * - ``l_owner``
     - A job that is not stale carries the current relay bank of its domain,
       or, if it is a two-step relay job, the bank of an old relay, and a job
       of an old relay never writes a record. A relay job of the current relay
       that is not stale finds its record idle or *busy*. No two such relay
       jobs share a port and domain.
   * - ``l_pair``
     - While the sequencer waits for a pairing, the Follow_Up (or one-step
       Sync at its second look) that it decided on is still offered. It belongs
       to the pairing domain, which holds a Sync with the same sequenceId.
   * - ``l_single``
     - At most one holder of the watched relay exists, and none once its
       Follow_Up was requested. A holder is a stamped record with the watched
       sequenceId, a current record job about to read such a record, a port job
       with the watched triple, or a job of the triple in the Follow_Up chain
       that will still send (current, or stale but already offering).
   * - ``l_context``
     - The loaded context, the pairing and the reloads agree with the relay
       banks. Word 0 of the bank of a paired relay holds the held sequenceId,
       and an old-relay entry never names the current bank and finds the
       entry's upstream sequenceId in word 0 of its own bank. A ready context
       holds the held sequenceId if it is of the current bank, and word 0 of
       its bank otherwise. A relay job from its record read to its request,
       and a job of the watched relay before that, use the sequenceId of their
       own relay (the held one, or word 0 of their old bank). The pairing
       writes carry the held sequenceId, and once the pairing moves on to
       domain word 0, word 0 of its bank already holds it.
   * - ``l_abandoned``
     - While a domain is abandoned, it holds no Sync, all its relay records
       are idle, no old-relay entry is left, every job of the domain is stale,
       and none offers a Follow_Up.

Environment
-----------

Every input of a harness is free in every cycle, except for these rules. They
are the interface rules of the unit interfaces and arithmetic specifications
and of the receive and transmit pages.

.. list-table::
   :header-rows: 1

   * - Neighbour
     - Rule in the proof
   * - Reset
     - ``rst_n`` is low in the first cycle and high from then on.
   * - ALU, relay channel
     - Every accepted request is answered exactly 6 cycles later with its tag,
       and nothing else is answered. Results, ``overflow`` and
       ``alu_req_ready`` are free. The relay uses no division.
   * - Peer-delay lookup
     - One lookup at a time, answered three or more cycles after it was taken.
       The values are free.
   * - Context RAM
     - ``ctx_ready`` is free, and read data follows a granted read by one
       cycle. The harness stores the fields that steer the relay (record
       sequenceId and relay bank, and the upstream sequenceId in word 0 of every
       relay bank). All other bits,
       and everything before the first write, read as free data.
   * - Dispatch (``rx``)
     - An offer is held unchanged until taken. It may be withdrawn after four
       cycles without ``rx_ready``, or at once when its port is down.
   * - ``wc_msg`` reports
     - Free, ``two_step`` included, except that the watched report is
       delivered at most once. This stands for one report per frame and for
       sequenceIds that do not wrap within the run. The simulation test
       reports one Sync in ten as sent one-step.
   * - Timer events, roles, links, ``gm_change``, transmit and queue ready
       signals
     - Free.
   * - Builder job and RAM
     - A job is held until taken and names a port and domain of the build. Once
       a build has started, every RAM access it makes is granted. Read data,
       epochs and link state are free.

Findings
--------

Both findings below were fixed in ``wc_sync`` and are kept here with the
unit tests that reproduce them.

1. **Stale record write under a newer relay** (``sync_stale_write``). A port
   job that waited for the context port in its record write state went stale
   when a new Sync of its domain was taken, but its write was still made after
   the new relay had stamped the record, so port 1 got a Follow_Up for the old
   Sync with the ``ref_id`` of the new one and none for the new one. A stale
   job now raises no new write. ``p_fup_ref`` is proved with ``l_context``.

2. **Context marked ready for a cleared generation** (``sync_reload_clear``).
   A reload that finished in the cycle a new Sync cleared its domain set
   ``context_ready`` with the old generation, and the record jobs started from
   it left their record busy, so those ports lost their Follow_Up. The context
   is no longer marked ready in that cycle.

Finding 1 of the earlier runs, the pairing completed from a withdrawn
Follow_Up, is fixed, and ``formal_sync_withdraw`` passes. The earlier finding
on ``p_fup_once`` is closed by the stale flag and the lemmas above.

Fault checks
------------

Each property was checked against a deliberate fault, applied by
``run_formal.py`` to a copy of ``rtl/`` under ``build/formal/faults``. The
product files are never changed. A fault must break the proof of its property,
and the concurrent assertion of the same property must fire in the simulation
test on seeds 2 and 3.

.. list-table::
   :header-rows: 1

   * - Property
     - Fault
     - Proof
     - Simulation
   * - ``p_fup_one_port``
     - ``wc_sync``: Follow_Up ``port_mask`` built from ``3 << port``
     - induction fails
     - ``s_fup_one_port`` fires
   * - ``p_fup_after_report``
     - ``wc_sync``: a port job takes the report's sequenceId plus one
     - induction fails
     - ``s_fup_after_report`` fires
   * - ``p_fup_after_report``
     - ``wc_sync``: a report with ``two_step`` clear starts a Follow_Up as a
       two-step one does
     - induction fails
     - ``s_fup_after_report`` fires
   * - ``p_fup_once``
     - ``wc_sync``: a record returns to *stamped* instead of idle after its
       Follow_Up
     - induction fails
     - ``s_fup_once`` fires
   * - ``p_fup_not_abandoned``
     - ``wc_sync``: the Sync receipt timeout neither resets nor clears the
       domain
     - induction fails
     - ``s_fup_not_abandoned`` fires
   * - ``p_fup_guard_valid``
     - ``wc_msg_builder``: ``commit_valid`` ignores ``guard_fail``
     - counterexample
     - ``s_fup_guard_valid`` fires
   * - ``p_fup_guard_sequence``
     - ``wc_msg_builder``: the guard compares no sequenceId
     - counterexample
     - ``s_fup_guard_sequence`` fires
   * - ``p_fup_guard_read``
     - ``wc_msg_builder``: the transmit word is addressed as word 1
     - counterexample
     - ``s_fup_guard_read`` fires
   * - ``p_watched_data``
     - ``wc_tio_fifo``: a pop of an empty FIFO moves the head
     - counterexample
     - ``s_watched_data`` fires
   * - ``p_fill``
     - ``wc_tio_fifo``: an offer to a full FIFO is written over the oldest
       entry
     - counterexample
     - ``s_fill`` fires
   * - ``p_fill``
     - ``wc_tio_fifo``: an offer counts as stored before its RAM write is
       granted
     - counterexample
     - ``s_fill`` fires

With a fault, the ``wc_sync`` proofs end in a failed induction step rather
than a trace from reset, because a Follow_Up needs about 80 cycles after reset
(the ALU chains of the ingress, Follow_Up and port jobs), which is beyond a
BMC that finishes in minutes. The simulation shows that the fault is a real
violation.

Simulation of the same properties
---------------------------------

``fv_sync_sva.sv``, ``fv_guard_sva.sv`` and ``fv_tio_fifo_sva.sv`` state the same properties as
concurrent assertions with implications, ``always`` and ``until_with``, and
keep their own tracking flags. The testbenches ``tb_fv_sync`` and
``tb_fv_guard`` drive the same harnesses with random stimulus that keeps the
environment rules, whose assumptions are checked as assertions in simulation.
``tb_fv_sync`` watches every port, domain and sequenceId below 32 with one
checker each, which over 200,000 cycles sees about 50 of the 300 Follow_Ups. A
reset is applied in mid-traffic. One egress report in five comes 150 to 750
cycles late, after the next Syncs of its domain, so that 20 to 45 reports of
a run are taken by an old-relay entry (the test fails with fewer than 5). The tests are listed in
``dv/formal/tests.list`` and run with the unit tests.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Result
   * - ``formal_sync_pairing``
     - dispatch holds every offer until taken
     - passes, seeds 1 to 4
   * - ``formal_sync_withdraw``
     - offers withdrawn after four cycles without ready
     - passes, seeds 1 and 2
   * - ``formal_msg_guard``
     - builder jobs of every kind, guard words that match about a quarter of
       the time, link downs
     - passes, seeds 1 to 3
   * - ``formal_tio_fifo``
     - offer and pop rates that change every 5,000 cycles, so the FIFO fills
       and drains, and a reset in mid-traffic
     - passes, seeds 1 to 3

One-step slot protocol
----------------------

The one-step slot is shared by two units on two clocks, so we prove it from
both sides with the other side left free under its interface rules. The
shim harness ``fv_slot`` holds two GMII transmit shims (``wc_port_tx``) on one
clock, each fed by a free frame source, with the core side of the slot given
as free inputs that keep the loading rules of the port units specification.
The loading harness ``fv_slots`` holds the slot loading of ``wc_msg``
(``wc_msg_slots``) for two ports and two domains, with the rest of ``wc_msg``,
the MAC and the shims left free under the rules of the transmit
specification. What ``fv_slots`` assumes of the shims, ``fv_slot`` asserts, so
the two halves meet. In simulation, ``tb_fv_slots`` wires ``wc_msg_slots`` to
the real shims and frame sources, and checks both sets of properties and every
assumption at once.

A frame source sends 7 preamble bytes and the SFD, then a frame with
destination 01-80-C2-00-00-0E and EtherType 0x88F7, whose every other byte is
free, cut at any byte (as by a MAC underrun) and followed by a gap of at least
12 bytes. A one-step Sync is a frame with messageType 0 and twoStepFlag clear
at byte 20.

Both harnesses track a port's slot. In ``fv_slot`` a slot counts as
requested from the first cycle of a load until a one-step Sync passes its
flags byte, which takes the slot whatever the outcome. A frame during whose
stamp-to-flags window a load was open may give the slot back instead, as the
port units specification allows for a slot that lands after the stamp, so
such a frame leaves the slot requested. In ``fv_slots`` a
port's one-step Sync is in flight from the cycle ``wc_msg_slots`` starts its
load (``start`` with ``start_load[m]``) until it is released by the routed
report of a Sync of that port and domain, a 'sent' completion of such a Sync,
or ``slot_clear[m]``. A dropped completion releases nothing by itself and
must be followed by a release.

.. list-table::
   :header-rows: 1

   * - Property
     - Statement
     - Engine
     - Result
   * - ``p_one_in_flight``
     - No load of a port starts while a one-step Sync of that port is in
       flight.
     - abc pdr
     - proved
   * - ``p_load_free``
     - ``slot_valid`` rises only while ``slot_busy`` is low and the port is up.
     - abc pdr
     - proved
   * - ``p_load_held``
     - A load is held, every bit of ``slot`` unchanged, until ``slot_ready``
       while the port and the shim are up.
     - abc pdr
     - proved
   * - ``p_withdrawn_stable``
     - A load withdrawn when its port goes down keeps ``slot`` unchanged until
       the shim answers or the request is taken.
     - abc pdr
     - proved
   * - ``p_clear_in_flight``
     - ``slot_clear`` pulses only while a one-step Sync of the port is in
       flight, so no load is released twice.
     - abc pdr
     - proved
   * - ``p_drop_cleared``
     - A dropped completion of the Sync in flight is followed by its release
       within eight cycles.
     - abc pdr
     - proved
   * - ``p_loads_together``
     - All loads of one request start in the same cycle.
     - abc pdr
     - proved
   * - ``p_empty_slot_falls_back``
     - A one-step Sync whose port has no slot requested for its domainNumber
       since the last one-step Sync took the slot leaves with twoStepFlag set,
       or marked bad.
     - BMC, depth 37 (yices)
     - passes to depth 37
   * - ``p_ready_offered``, ``p_busy_loaded``, ``p_busy_up``
     - The shim gives ``slot_ready`` only for a load on offer or withdrawn,
       raises ``slot_busy`` only in the cycle after ``slot_ready``, and holds
       neither while it is down.
     - BMC, depth 37 (yices)
     - passes to depth 37
   * - ``p_sequence_high_marked``, ``p_sequence_low_marked``
     - A frame that got a correction and carries another sequenceId than the
       slot requested is marked bad from the differing byte (44 or 45).
     - simulation only
     - passes in ``formal_slot``

The three rules of the slot protocol map onto these properties. At most
one one-step Sync in flight per port is ``p_one_in_flight``, with
``p_load_free`` and ``p_loads_together`` for the load itself. Every loaded
slot released exactly once is ``p_clear_in_flight`` and ``p_drop_cleared``
together with the release rule of ``p_one_in_flight``. A Sync whose slot was
not loaded leaving with twoStepFlag set is ``p_empty_slot_falls_back``, and
the sequenceId case of the port units specification (a correction under
another sequenceId is marked bad rather than flagged) is the pair of
sequence properties.

The BMC of ``fv_slot`` is bounded because each step past 37 cost about a
minute of solver time in our runs, and abc pdr had not converged after six
minutes. At depth 37 the first frame after reset reaches its flags byte (step
30 at the earliest) with any load, withdrawal and clear before it, but a
second frame and the sequenceId bytes are out of reach, which is why the
sequence properties are checked in simulation only. The loading proofs are
unbounded, and ``slots_cover`` shows that a load answered, a clear of a Sync
in flight and a routed report of one are reached in the loading harness (by
step 11).

Environment of the loading harness
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Neighbour
     - Rule in the proof
   * - Reset
     - ``rst_n`` is low in the first cycle and high from then on.
   * - Registers
     - Domain numbers 0 and 20, a fixed egress latency, and
       ``ONE_STEP_ENABLE`` free but constant after reset.
   * - One-step request (``sync_tx``)
     - A ``TXK_SYNC`` request with ``one_step`` set, ports and domain of the
       build, held unchanged until ``take``.
   * - Sync requests applied (``req_*``)
     - Free, except none while a load is under way, and in the start cycle
       only the request itself.
   * - Picks and builds
     - A one-step pick names a port whose ``one_step`` is high, in its
       ``one_step_domain``, and no port twice before its build ends. A build
       ends once, by ``build_abort``, ``build_two_step`` or ``sync_tlast``, or
       when the port goes down or is cleared.
   * - Reports and completions
     - Free, except that a report or completion of the Sync in flight comes
       only after its ``sync_tlast``.
   * - Context RAM
     - ``ram_grant`` only for a request, read data one cycle after a granted
       read. The data are free.
   * - Shims
     - ``slot_ready`` only for a load on offer or withdrawn, ``slot_busy``
       rising only in the cycle after ``slot_ready`` (and always after a load
       on offer is answered), ``slot_busy`` falling at any time, neither while
       the shim is down, and ``port_up`` high only after ``tx_up`` was.
   * - Roles
     - ``port_role`` is free.

In ``fv_slot`` a load starts only while ``slot_busy`` is low and the shim is
up, and keeps its data until ``slot_ready`` unless the shim goes down. It may
be withdrawn before then, as ``wc_msg`` does when the port goes down, with a
clear in the same cycle, and the port then gets no new load until 31 cycles
after the withdrawn load started. Other clears and ``stamp_ready`` are free,
and the count advances by 3 or 4 a cycle as seen from a 125 MHz port.

Findings
~~~~~~~~

All four findings below were fixed, and the properties that found them now
pass. They are kept here because each one shows its property failing on the
RTL.

1. **Clear after the take released the slot early** (``s_sequence_low_marked``,
   simulation). A ``slot_clear`` that reached the shim after a frame had taken
   the slot dropped ``slot_busy`` before byte 45, the next load replaced the
   sequenceId that frame compared, and a frame with the correction of
   sequenceId 0x01AC left unmarked with sequenceId 0x01AD. The frame that
   took the slot now keeps it until its sequenceId has been compared.

2. **Second load while the first Sync is sent** (``p_one_in_flight``, abc
   pdr, depth 11). A port was loaded, flagged, picked and streamed to its
   ``sync_tlast``, and its slot was free in the shim, but neither its report
   nor its completion had returned. The next one-step request for the port
   started a load at once, so two one-step Syncs of the port were in flight.
   Such a port is now sent two-step at once.

3. **Load withdrawn at link down** (``p_load_held``, abc pdr, depth 26).
   When ``port_up`` fell during a load, ``slot_valid`` fell before
   ``slot_ready`` while the shim was still up, and the shim completed the
   withdrawn load. The withdrawal is now specified: it comes with a clear,
   and the request, and with it ``slot``, is held until 31 cycles after the
   loads started, by which time a shim that is up has answered.

4. **Load restarted for the same request** (``p_loads_together``, abc pdr,
   depth 13). After such a withdrawal, the port came up again while the
   request was still held, and its load was started a second time. A port
   given up now stays idle until the next request.

A weakness remains outside the interface rules. In one simulation where the
core withdrew loads without a clear, the shim kept the withdrawn slot without
raising ``slot_busy``, took the next load into a full slot (its own assertion
``a_load_when_empty``) and sent one-step Syncs with corrections other than
their slots' (``a_one_step_correction``). The shim depends on the clear that
comes with every withdrawal.

Fault checks of the slot properties
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The slot harnesses are written from the port lists alone, so their faults are
planted at the unit ports, in a copy of the harness wrapper, and not inside
the RTL. ``p_loads_together`` has no planted fault, since finding 4 showed it
failing on the RTL.

.. list-table::
   :header-rows: 1

   * - Property
     - Fault
     - Proof
     - Simulation
   * - ``p_empty_slot_falls_back``
     - the shim's twoStepFlag bit is cleared on its way to the line
     - counterexample
     - ``s_empty_slot_falls_back`` fires
   * - ``p_one_in_flight``
     - ``wc_msg_slots`` sees a routed report in every cycle
     - counterexample
     - ``s_one_in_flight`` fires
   * - ``p_load_held``
     - ``wc_msg_slots`` sees its port down whenever ``start_ok`` is low
     - counterexample
     - ``s_load_held`` fires
   * - ``p_withdrawn_stable``
     - ``slot`` is inverted whenever ``slot_valid`` is low
     - counterexample
     - ``s_withdrawn_stable`` fires
   * - ``p_load_free``
     - ``wc_msg_slots`` sees ``slot_busy`` tied low
     - counterexample
     - ``s_load_free`` fires
   * - ``p_clear_in_flight``
     - every applied Sync request also pulses ``slot_clear`` on every port
     - counterexample
     - ``s_clear_in_flight`` fires
   * - ``p_drop_cleared``
     - ``wc_msg_slots`` sees ``cpl_dropped`` tied low
     - counterexample
     - ``s_drop_cleared`` fires

The sequence properties were shown to fail on the RTL itself (finding 1)
before the shim was fixed.

Simulation of the slot properties
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Result
   * - ``formal_slot``
     - 200,000 cycles of loads on free slots, withdrawals with a clear, other
       clears, and frames that are mostly one-step Syncs of the loaded domain
       and sequenceId, with a core reset and a transmit reset in mid-traffic
     - passes, seeds 1 to 3
   * - ``formal_slots``
     - 200,000 cycles of one-step requests, picks, builds, reports,
       completions (15% dropped), role changes and link flaps into
       ``wc_msg_slots`` and the real shims, with a core reset in mid-traffic
     - passes, seeds 1 and 2

Running
-------

``make formal`` runs ``dv/formal/run_formal.py``. It proves the five pairing
properties together in one run (``sync_pairing_all``), which proves their
shared lemmas once, and runs the simulations of every fault. ``make
formal-long`` proves each pairing property alone and runs the five pairing
faults against those proofs. Both first check that
``sby``, ``yosys``, ``yosys-abc``, ``yices-smt2``, ``bitwuzla`` and the simulator are
installed, then run their proofs (``JOBS`` at a time, by default one per
core), then the fault checks, and print one line per proof and fault and the
CPU seconds of the whole run. Each exits non-zero if a tool is missing, if a
proof ends in anything but a pass (a counterexample, an undecided induction,
a time-out after an hour, a tool error, or a status file or log that does
not say PASS), or if a fault is not applied, leaves its proof passing, or
fails to fire its named assertion on both simulation seeds. A proof that
fails with a counterexample and is listed by name in ``dv/known_issues.list``
is printed as a known issue and does not fail the run. None is listed now.
Every proof script also refuses to run when no assertion is left after the
properties of the other tasks are removed, so a task cannot pass with
nothing to prove.

The table gives the CPU seconds of each proof run, measured one at a time
with ``sby`` on the shared 8-core machine at a load of 20 to 40. The five
k-induction runs of the pairing took 548 CPU seconds with yices and 118 with
bitwuzla before the relay banks, so they use bitwuzla. The two BMC runs stay on yices, because
bitwuzla took 51 CPU seconds against 16 for ``sync_pairing_taken_offered``
and was stopped at 92 CPU seconds on ``slot`` (64 with yices). ``abc pdr`` on
``sync_pairing_ref`` had not finished after 264 CPU seconds. The depths are
unchanged. Work folders are placed under ``build/formal``.

The pairing runs grew from about 25 to 200 to 250 CPU seconds each when the
relay moved to 16 banks a domain, and the harness with it to the word 0
sequenceId of all 32 banks. Their figures in the table were taken by ``make formal`` with all proofs in parallel on a machine at a
load of about 65 on 8 cores, so they are on the high side.

.. list-table::
   :header-rows: 1

   * - Proof run
     - Engine
     - Depth
     - CPU seconds
   * - ``sync_pairing_taken_offered``
     - smtbmc yices, BMC
     - 24
     - 37
   * - ``sync_pairing_one_port``, ``_after_report``, ``_ref``, ``_once``,
       ``_abandoned`` (``make formal-long``)
     - smtbmc bitwuzla, k-induction
     - 4
     - 196, 238, 252, 217, 252
   * - ``sync_pairing_all`` (the five together, ``make formal``)
     - smtbmc bitwuzla, k-induction
     - 4
     - 196
   * - ``msg_guard``
     - abc pdr
     - unbounded
     - 3
   * - ``tio_fifo``
     - abc pdr
     - unbounded
     - 30
   * - ``slot``
     - smtbmc yices, BMC
     - 37
     - 64
   * - ``slots_one_in_flight``, ``_load_free``, ``_load_held``,
       ``_clear_in_flight``, ``_drop_cleared``, ``_loads_together``,
       ``_withdrawn_stable``
     - abc pdr
     - unbounded
     - 2, 2, 2, 4, 8, 2, 14
   * - ``slots_cover``
     - smtbmc yices, cover
     - 40
     - 7

After the engine change the proofs were run by ``make formal`` (one at a
time) and passed, and ``run_formal.py faults`` with ``JOBS=2`` caught all 17
faults: the five pairing faults end in a failed induction step and both
simulations fail, as before, and the other twelve give a counterexample. The
fault checks took 508 CPU seconds and 5 min 49 s on the same loaded machine.

Yosys reads the RTL with ``read_slang --ignore-assertions``, because its
proofs take only immediate assertions and single-expression ``assert
property``. The harnesses state their properties in that form, and the RTL's
own concurrent assertions run in simulation only.

Not covered
-----------

- The capture and conversion ahead of the event FIFO. The unit tests of
  ``wc_tio`` cover them, and they also bind ``fv_tio_fifo_sva`` to the FIFO
  inside the unit.
- The product build (ten ports, four domains). The proofs use two ports and
  two domains.
- Resets after the first cycle in the proofs. The simulation tests apply one
  in mid-traffic.
- The write of the Follow_Up guard by ``wc_msg_records`` (only a matched report
  of a two-step Sync sets it) and the step from a committed frame to the
  stream. The guard proof starts from the word that the builder reads.
- The hand-back of a Follow_Up request (``tx_retry``). The ``wc_sync``
  harness ties it low, so no job reaches its retry state in the proofs or in
  ``tb_fv_sync``. The unit tests of ``wc_sync`` cover the hand-back, with a
  stalled port among them.
- One-step egress in ``wc_sync``. Its harness drives a zero register image,
  so no port has ``one_step_enable`` set and the one-step channel stays idle.
  The Follow_Up decision from a report's ``two_step`` is covered, since that
  flag is free.
  One-step receive is covered, and the slot protocol is covered by its own
  harnesses.
- The slot on XGMII, and the slot with the core and transmit clocks apart.
  The slot harnesses run both shims on GMII and on the core clock, so the
  crossing of the held-register handshake is exercised only for its order,
  not its phase. The unit tests of ``wc_port_tx`` cover both.
- A second one-step Sync after reset in the shim proof, and the sequenceId
  bytes, which lie beyond its depth of 37. The simulation covers both.
- Progress of a load in flight. The proofs show that a release comes only
  from a report, a completion or a clear, and that a dropped Sync is released
  within eight cycles, but not that every load is released, since a lost
  report and a lost completion would leave it in flight.
- The contents of a Follow_Up (correction, origin, rate). These are checked by
  the unit tests against the reference model.
