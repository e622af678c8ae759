Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan, and again later from the plan alone. Each finding
below gives the case that broke the plan, how serious it was, the change made
and the test or run that covers it. Findings marked R2 come from the second
reading.

.. list-table::
   :header-rows: 1
   :widths: 6 30 7 30 27

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - Four domains' Syncs meet on one 1G master port. With two transmit slots
       held until the MAC completion and a request for a busy port dropped,
       domains 2 and 3 lost their Syncs and domain 0 its Follow_Up on every
       interval.
     - high
     - A request is a pending flag per port, domain and kind, its data in the
       context RAM. The slot is freed when the MAC takes ``tlast`` and a small
       record waits for the completion. Follow_Ups go first, and a pending Sync
       is withdrawn only at its receipt timeout.
     - ``msg_dr1`` (four domains' Syncs and Follow_Ups onto one 1G port, idle and behind a long frame), top-level ``net_dr1`` (external configuration) and ``net_four_domains`` (the same under the BMCA, twelve rounds with a 10G cable beside the 1G one)
   * - DR-2
     - Both XGMII ports and several GMII ports receive gPTP frames together. A
       four-word FIFO at 10G only just covers the Gray-pointer round trip, so
       any delay in the drain cut a frame.
     - high
     - Eight-word FIFOs on XGMII ports, and the drain serves them first.
     - ``rx_gmii_fifo_hold`` and ``rx_xgmii_fifo_hold`` (reader held off for a set number of cycles), top-level ``rx_burst`` (all ten ports in one microsecond)
   * - DR-3
     - The time-bus copy was advanced by an increment rounded to 2^-16 ns
       (3.4 ppm), drifting 430 ns per 125 ms and jumping at each reload.
     - high
     - Increment held with a 40-bit fraction, changed at the anchor instant
       without a reload. The servo computes offset, anchor, rate and increment
       through its ALU channel as one update.
     - ``vclk_trim`` (1.6 million cycles at the rate of worst increment rounding, re-anchored every 4,096 cycles: bus time equal to the trim-rule model at every cycle, that model within 1 ns of the exact line at every 64th cycle, and at least one trim), ``vclk_random`` (bus time within 1 ns of the line at every cycle and never backward except at a step, across rate changes continued at ``T``, domain changes and reloads), ``servo_holdover`` (every update's increment against the formula for its rate, and the time bus within 1 ns of the model line at every cycle, with the servo and ALU in the loop, through holdover re-anchors and recovery), and at the pins of two chained instances ``net_lock2`` (the time bus within 1 ns of the domain-clock model at every 512th cycle and within 1.9 ns of the grandmaster)
   * - DR-4
     - A one-step Sync at 10G starting in lane 4: the correction was prepared
       before the lane was known and was off by 3.2 ns times the rate ratio.
     - medium
     - The one-step slot carries a lane term that the shim adds at the start
       of frame.
     - shim part: ``tx_xgmii_onestep`` (one-step Syncs starting in lane 0 and
       lane 4, correction against the testbench's model); top-level
       ``onestep_relay`` in ``onestep_suite`` (10G frames starting in lane 0
       and lane 4, every one-step correction against the reference model)
   * - DR-5
     - A Sync relayed to nine master ports. Nine frames written and read
       through one single-port buffer took 144 to 216 cycles, and reception of
       a one-step Sync with its TLV at 1G alone takes 0.75 us.
     - medium
     - Transmit buffer in two 1R1W banks so building and streaming overlap.
       Budget split into 0.75 us reception, 0.3 us core and 0.45 us MAC,
       later changed by DR-14.
     - ``msg_latency`` (core share for nine ports), top-level ``latency`` (SFD in to SFD out on every idle master port)
   * - DR-6
     - A recount of the flip-flops from the plan's choices gave 27,200 to
       28,500, over the 25,000 limit.
     - high
     - Wide per-port-domain state moved into RAM, one dispatch output
       register, compact report FIFOs, one shared one-step source register, and
       a per-unit allocation.
     - ``make synth`` flip-flop report per unit
   * - DR-7
     - A core reset, or a reset of one transmit half, while a one-step Sync
       waits in the MAC: the shim passed it with twoStepFlag clear and a
       correction missing the residence time.
     - high
     - During a core reset the shim applies the twoStepFlag fallback from its
       own state. While a transmit half is in reset its frames leave marked
       bad.
     - transmit-half part: ``tx_gmii_resets``, ``tx_xgmii_resets``, ``sys_reset_gmii_tx``, ``sys_reset_xgmii_tx``; core-reset fallback in the shim: ``tx_gmii_onestep_resets``, ``tx_xgmii_onestep_resets`` (a core reset while a one-step Sync waits in the MAC); top-level ``onestep_core_reset`` in ``onestep_suite``
   * - DR-8
     - One master port loses link between a Sync and its Follow_Up. The role
       change rule abandoned every domain's relays and put every servo into
       holdover.
     - medium
     - Sync state and holdover change only with the domain's slave port or
       grandmaster. A port that leaves the master role abandons only its own
       records.
     - ``sync_dr8``, top-level ``master_down``
   * - DR-9
     - A chain of more than 32 systems: the path trace was cut at 32 entries
       although the frame holds 179, so loop rejection lost sight of systems
       upstream.
     - medium
     - 128 entries per bank, four to a word, in a 256 x 256 RAM.
     - receive part: ``dispatch_path_trace`` (100 entries, loop at entry 100, overflow past the capacity); storage and relay: ``bmca_path`` (100, 127, 128 and 180 entries, loop rejected) and ``msg_bmca`` (Announce frames with 100 and 128 entries, byte for byte); top-level ``net_path_trace`` (100 entries leave A with 101 and B with 102, a loop at entry 100 rejected) and ``net_path_capacity`` (127 entries leave A with 128 and B without the TLV, 128 entries leave A without it, a loop at entry 150 of 160 rejected)
   * - R2-1
     - The selected domain holds its last non-zero rate with no servo update
       (holdover, or this system is grandmaster). The time-bus copy keeps a
       40-bit fraction while the exact increment needs about 57 bits, so it
       drifts up to 2^-41 ns per cycle in one direction: 17.7 ns a day, 40 ns
       after 2.3 days. No update runs, so the check at each update never fires.
     - medium
     - The rule is now part of the time-bus specification: the copy is compared
       with the formula at a fixed interval in every state, holdover and
       grandmaster included, and the increment is trimmed until the difference
       is gone, never stepped.
     - ``vclk_trim`` and ``vclk_random`` (see DR-3), and at the pins
       ``net_holdover`` (two chained instances, the time bus within 1 ns of
       the domain-clock model at every 512th cycle through 2 ms of holdover).
       The servo re-anchors every valid domain at least every four slots of
       2^26 cycles, holdover and grandmaster included, and each re-anchor is a
       trim check. A holdover of hours at the pins has not been simulated, and
       no network run reaches a periodic re-anchor. Every sample update of the
       time-bus domain is a trim check too, and the network time tests hold
       each trim, read back from ``STATUS``, and the bus in every cycle
       against a model of the running copy (``net_lock2``, ``net_step``,
       ``net_pulses``, and ``net_holdover`` through 2 ms of holdover).
   * - R2-2
     - Link down or a port reset while the MAC holds ``tready`` low in the
       middle of a frame. The slots were released at once, ``tvalid`` fell
       without a handshake, and the MAC joined the next frame to the five words
       it already had.
     - high
     - A frame whose first beat was offered runs to ``tlast``. Its slot is
       released then, and its report and completion are discarded.
     - ``msg_link_down``, top-level ``axis_cut``
   * - R2-3
     - A ``sent`` completion arrives before the shim's timestamp report (a MAC
       that completes when it reads the last word). The record was released by
       the completion, so the report found none and the Sync got no Follow_Up.
     - high
     - A record is released only when both the report and the ``sent``
       completion have arrived, in either order, or on ``dropped``. No second
       frame with the same tag is sent before that.
     - ``msg_records`` (report and completion in either order), top-level ``cpl_early``
   * - R2-4
     - Domain 0 disabled, domains 1 to 3 enabled. Peer-delay messages carry
       domainNumber 0, so the domain-enable check discarded all of them and
       every port lost asCapable in every domain.
     - high
     - The three Pdelay messages are exempt from the domain-enable check and
       are validated against the peer-delay service's own sdoId and
       domainNumber.
     - ``dispatch_pdelay_domain0_off``, top-level ``domain0_off``

Review of the one-step prepare change
-------------------------------------

The one-step prepare was first planned per egress port, and nine prepares in
turn took 0.39 to 0.47 us, more than the core's share of the relay latency.
The plan now prepares once per one-step Sync and domain and loads every slot
from that one result. One reviewer, with the requirements and the changed
plan only, worked cases through it.

.. list-table::
   :header-rows: 1
   :widths: 6 30 7 30 27

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-10
     - One-step relay to nine ports whose sequenceIds differ, because one port
       became asCapable later. A single shared sequenceId matches only one
       port's frame, so the others fall back to two-step on every Sync.
     - high
     - Each port's slot carries the port's own sequenceId, read from its
       context before the loads start, beside its egress latency. Only P, the
       step, the reference count and the lane term are shared.
     - ``msg_onestep`` (several ports loaded at once with different
       sequenceIds), top-level ``onestep_sequence_ids`` in ``onestep_suite``
       (nine ports brought up at different times, every Sync one-step, no
       fallback)
   * - DR-11
     - A port-half reset in the cycle after the slot loads start. The flushed
       handshake never answers, the shared source register stays held, and
       one-step Sync stops on every port and domain.
     - high
     - A load whose port goes down is given up at once and its slot cleared,
       and the request is taken once every other load has answered. The
       request is held until the handshake time has passed, so a shim never
       sees its slot data change mid-handshake.
     - ``msg_onestep_flush``, proofs ``p_load_held`` and
       ``p_withdrawn_stable`` (``make formal``), top-level
       ``onestep_link_down``, ``onestep_reset_tx``, ``onestep_reset_rx`` and
       ``onestep_recovery`` in ``onestep_suite``
   * - DR-12
     - Software rewrites a port's egress latency while its slot load is in
       flight, and the shim takes a torn value.
     - high
     - A write of ``EGRESS_LATENCY`` is ignored while the port's
       ``ONE_STEP_ENABLE`` bit is set or a load of the port is in flight (the
       interface specification, Egress latency of a one-step port).
     - ``csr_latency_hold``, ``sys_regs``, top-level ``onestep_latency_writes`` in
       ``onestep_suite`` (writes hammered during one-step relay, every one
       refused, every correction within 1 ns of the model)
   * - DR-13
     - A slot loaded while the MAC holds the port's buffer slots full, then
       its Sync is withdrawn. No frame reaches the shim, no report or
       completion returns, and the port sends two-step for good.
     - medium
     - The slot is cleared whenever its Sync is withdrawn, replaced or
       abandoned before the frame's ``tlast``, on a dropped completion, on
       link down and when the port leaves the master role.
     - ``msg_onestep_clear``, proofs ``p_clear_in_flight`` and
       ``p_drop_cleared``, top-level ``onestep_gm_change`` (grandmaster change
       with loaded slots) and ``onestep_receipt_timeout`` (domain 0's Sync
       receipt timeout at 2^-12 s with slots loaded behind stalled MACs) in
       ``onestep_suite``
   * - DR-14
     - The latency budget summed to 0.752 + 0.45 + 0.3 = 1.502 us for a
       94-byte one-step Sync at 1G.
     - low
     - Core share 0.44 us and MAC 0.3 us, frames streamed from both banks.
     - ``msg_latency`` (nine one-step ports) and top-level
       ``onestep_latency`` in ``onestep_suite`` (1G ingress, 1G and 10G
       egress, against 1.5 us and the core's 0.44 us)

Findings of verification at the ports
-------------------------------------

These faults were found by verification at the ports of ``wc_gptp``, after
layout, not by a review of the plan. The relay of two consecutive Syncs
(DR-17) changed the architecture of ``wc_sync``. A review of that change and
of the transmit request changes (DR-18, DR-19, DR-24) found DR-25 to DR-27 and
the role return of DR-19. The relay banks and the two-deep Follow_Up queue of
DR-28 to DR-30 changed the architecture of ``wc_sync`` and ``wc_msg`` again,
and a review of that change found DR-31 to DR-33. DR-34 and DR-35 close what
DR-32 left open at the old-relay entries. DR-36 came from completions that a
MAC returned late, and it bounds the Syncs that ``wc_msg`` sends a port by the
Follow_Ups it can keep.

.. list-table::
   :header-rows: 1
   :widths: 6 30 7 30 27

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-15
     - A trigger start or period written while a recompute of its domain
       runs is never applied, because the recompute's arm step keeps the old
       edge.
     - high
     - A setting write marks the output stale, and the arm keeps no edge for
       a stale output.
     - ``tio_setting_sweep``, ``sys_trigger_write``
   * - DR-16
     - A port-half reset cleared core-side FIFO and handshake flops
       asynchronously, under arbiters shared with other ports.
     - high
     - A port-half reset reaches the core only as a synchronized level, and
       the core flushes by taking over the synchronized write pointer.
     - ``afifo_port_resets``, ``afifo_port_resets_fast_writer``,
       ``hs_reg_dst_resets``, edge checks in the port unit tests
   * - DR-17
     - The next Sync taken soon after a paired one ends the paired Sync's
       relays, so ports lose its Follow_Up.
     - high
     - Two relays per domain, the current and the previous one, with banked
       context words, and a Follow_Up guard of two entries, later changed by
       DR-29.
     - ``sync_next_sync``, ``sync_late_report``, ``sys_relay_next``
   * - DR-18
     - Two Syncs about 70 ns apart: one port sends the newer one twice and
       gets no Follow_Up.
     - medium
     - A Sync request waits while a Sync of its domain is in the builder.
     - ``msg_sync_overlap``, ``sys_relay_close``, ``sys_relay_stress``
   * - DR-19
     - A grandmaster change with a Sync pending on a port that leaves the
       master role, or picked in the cycle of its withdrawal, sends a Sync
       with no Follow_Up.
     - high
     - A Sync flag is picked only on a master port and withdrawn when the
       port leaves that role, even if the role returns before the withdrawal
       is counted, and no Sync of a domain is picked while a request of that
       domain is held.
     - ``msg_onestep_leave``, ``msg_onestep_cancel_pick``, ``msg_role_return``,
       ``msg_role_blip``, ``msg_role_pair``, ``sys_gm_change``,
       ``sys_onestep_roles``
   * - DR-20
     - An Announce right after a slave-port change leaves with the new
       grandmaster's vector and no path-trace TLV.
     - medium
     - The path counts as waiting from the slave event until the streamer's
       view has taken it, a last check drops the request, and ``wc_msg`` hands
       back an Announce request of a waiting domain that it has not picked.
     - ``bmca_path_change``, ``bmca_hold``, ``msg_bmca_hold``,
       ``sys_path_wait``, ``sys_path_stress``
   * - DR-21
     - The previous Sync's receipt timeout withdraws the next Sync.
     - high
     - A timeout event is dropped while a start or stop of its timer waits in
       the timer queue.
     - ``sync_timeout_window``, ``sys_relay_timeout``
   * - DR-22
     - One-step fallbacks during a counter clear overflow their pending count.
     - medium
     - The pending count holds 15 per port.
     - ``csr_fallback_clear``, ``sys_fallback_clear``
   * - DR-23
     - The FIFO rows had one port period, longer than the core's read allows.
     - medium
     - The rows are limited to two core periods less 100 ps.
     - ``make pnr``
   * - DR-24
     - A second Follow_Up request of one port and domain replaced the pending
       one, so the previous Sync's Follow_Up was lost behind a stalled MAC.
     - medium
     - The request is handed back until the pending Follow_Up has been built,
       later changed by DR-28.
     - ``msg_fup_wait``
   * - DR-27
     - A Follow_Up request held on ``sync_tx`` while the Follow_Up before it
       waited for its record kept ``wc_sync`` from taking the report that
       record needed, so no request of ``wc_sync`` was taken again while the
       port stayed up.
     - high
     - ``wc_msg`` hands such a request back (``sync_tx_retry``), and the
       transmit channel of ``wc_sync`` offers the other jobs before that one
       again.
     - ``msg_fup_report_wait``, ``sync_fup_hand_back``, ``sys_relay_stress``
   * - DR-25
     - An originated Follow_Up of an older relay, held by ``tx_ready``
       across a grandmaster change, switched to the ``ref_id`` of the next
       origination while it was offered.
     - medium
     - The loader copies the origination's ``ref_id`` into the loaded context,
       and every job request takes its ``ref_id`` from there.
     - ``sync_origin_prev_clear``
   * - DR-26
     - A port that went down and up while its port job waited got a Follow_Up
       once the next Sync made that job's relay an older one.
     - medium
     - A port job goes stale when its port stops being an eligible master or
       its current record leaves *busy*.
     - ``sync_prev_port_flap``
   * - DR-28
     - One port's MAC stops with two Follow_Ups of domain 0 waiting for it.
       The next Follow_Up for that port is handed back at every offer, and
       the job offering it kept the loaded context, so no Sync of any domain
       paired and the other ports got no Follow_Ups until the stall ended, or
       none at all once the Follow_Up timeout abandoned the Sync.
     - high
     - ``wc_msg`` queues the Follow_Ups of a port and domain two deep and
       hands back only a third. A handed-back job moves to a retry state
       that does not use the loaded context, waits in its slot until its
       relay is loaded again and then offers again, later completed by
       DR-36.
     - ``sync_stall_others``, ``sync_fup_hand_back``, ``msg_fup_queue``,
       ``sys_fup_stall``
   * - DR-29
     - A port's MAC holds Sync A while Syncs B and C are taken. The previous
       relay of A ended when C was taken, so A's late report found no relay
       and the port never got A's Follow_Up.
     - high
     - Each relay has a relay bank of its own, 16 per domain, and each port
       and domain an old-relay entry that keeps the bank and upstream
       sequenceId of a Sync whose report is still owed, until the report
       comes or the domain is cleared.
     - ``sync_old_relay``, ``sys_relay_late``, ``sys_relay_late_replace``,
       ``held_sync`` in ``chain_suite``
   * - DR-30
     - A Follow_Up of the Sync before, built after the next Sync paired,
       took the Follow_Up information TLV fields from domain word 0, which
       by then held those of the next Sync.
     - medium
     - The TLV fields travel in the Follow_Up request, from the loaded
       context of the request's relay, and ``wc_msg`` keeps them beside the
       request's body until the frame is built.
     - ``sync_old_tlv``, ``msg_fup_tlv``, ``sys_relay_tlv``, ``held_sync`` in
       ``chain_suite``
   * - DR-31
     - With the TLV fields read from word 0 of the request's relay bank when
       the frame is built, a Follow_Up queued behind a stalled port can
       outlive every reference of ``wc_sync`` to its bank. The bank then goes
       to a new relay, and the Follow_Up leaves with that relay's fields.
     - medium
     - The fix of DR-30 as stated: the request carries the fields and
       ``wc_msg`` reads no relay bank.
     - ``msg_fup_tlv``, and the TLV check of every Follow_Up in the
       ``wc_sync`` unit tests
   * - DR-32
     - ``wc_msg`` frees a Sync record when its report matches and then holds
       the report until ``wc_sync`` takes it, so the port's next Sync can
       leave meanwhile. A new Sync taken in that time drops the record of the
       Sync that left, because the port's old-relay entry is still occupied,
       and that Sync gets no Follow_Up.
     - high
     - ``wc_sync`` takes no new Sync of a domain while a Sync report of that
       domain waits on ``rpt_valid``, later completed by DR-34.
     - ``sync_report_wait``
   * - DR-33
     - Ten old-relay entries of a grandmaster domain, three jobs, the loaded
       context, the bank being loaded and the current relay can name all 16
       banks, and the bank choice then finds none free.
     - low
     - The sequencer starts no new relay or clearing of the domain until a
       bank is free, as for its other waits.
     - none, the wait needs sixteen different banks named at once
   * - DR-34
     - Port 9's old-relay entry holds Sync A and its record holds Sync B,
       which waits in ``wc_msg`` behind A. Sync C is taken and drops the
       record of B. ``wc_sync`` takes A's report before ``wc_msg`` has taken
       C's request, so A's record is freed, B is picked instead of replaced,
       and B leaves with no Follow_Up.
     - high
     - ``wc_msg`` keeps a Sync record taken until ``wc_sync`` takes its
       routed report, a drop report included. ``wc_sync`` takes no Sync report
       of a domain while a Sync request or withdrawal of the domain is queued
       or offered, or a one-step prepare of the domain waits or runs.
     - ``sync_report_race``, ``msg_sync_report_hold``
   * - DR-35
     - A new Sync taken after a paired one moves a port's *sent* record into
       its empty old-relay entry while that Sync is still a pending flag in
       ``wc_msg``, behind the record of the Sync before, which waits for its
       completion. The next Sync request replaces the flag, but the entry
       stays valid. A later such Sync finds the entry full and drops the
       record of a Sync that did leave, which then gets no Follow_Up.
     - high
     - ``wc_msg`` names the ports whose pending Sync a request replaces or
       withdraws (``sync_replace_valid``, ``sync_replace_ports``), and
       ``wc_sync`` ends a named port's entry whose sequenceId is the
       ``ref_id`` of the domain's last Sync request before the replacing one. An entry also ends when a report
       of the port's current relay is taken, and a shift waits until
       ``wc_msg`` has taken every Sync request of the domain.
     - ``sys_fup_stall`` (replacements on the stalled port in each domain),
       no unit test isolates the case
   * - DR-36
     - Completions carry the frame's tag and may come late. Port 9's MAC
       holds the completion of the Follow_Up of Sync A while Syncs B, C and D
       of the same domain leave the port. B's Follow_Up waits for A's record,
       C's takes the second place and D's is handed back. When A's completion
       comes, the guard names only C and D, so B's Follow_Up is refused
       (``RSN_NO_RECORD``, ``IRQ_FUP_REFUSED``) and B never gets one. With
       handed-back Follow_Ups of three domains of one port, all three job
       slots of ``wc_sync`` wait in their retry state, and no Sync of any
       domain is relayed until that MAC returns its completions.
     - high
     - ``wc_sync`` gives ``wc_msg`` the Follow_Ups it still owes each port
       and domain (``fup_owed``), and ``wc_msg`` counts the two-step Syncs
       reported after the Sync of the last Follow_Up built. A Sync of a port and domain
       is picked only while every Follow_Up it may then owe fits the two
       places and is named by the guard when built, so a Follow_Up request
       always finds a place (``a_no_fup_hand_back``). A job of an old relay
       counts as two Follow_Ups owed, so the next Sync of its port waits
       until the old job has requested its Follow_Up, and the requests of a
       port and domain come in Sync order (``a_fup_latest_last``). A Sync without room
       waits as a flag and can be replaced. The hand-back of ``wc_msg`` and
       the retry state of ``wc_sync`` remain for a request that finds both
       places taken, which only their unit tests give.
     - ``sys_late_cpl_fup``, ``sys_late_cpl_domains``, ``sys_late_cpl_random``,
       ``msg_fup_late_cpl``, ``msg_sync_room``, ``sync_fup_owed``
