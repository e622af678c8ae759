Transmit side
=============

``wc_msg`` turns transmit requests from ``wc_sync``, ``wc_pdelay`` and
``wc_bmca`` into gPTP frames on one AXI4-Stream per port, waits for each frame's MAC completion
and transmit timestamp report, and routes the reports back to their owners. It
also runs the interval timers and receipt timeouts. This page describes the
unit as built, for the reference model and the frame checks.

A request sets a pending flag for its port, kind and domain and writes its
body into the context RAM. A scheduler picks one flag a cycle from a port that
has a free slot in the transmit frame buffer, and a builder writes the frame
into that slot from a fixed template, the register image and the context RAM.
The port then streams the frame. From the moment it is picked until its report
and completion are both back, the frame holds an awaiting-completion record.

The unit is split into ``wc_msg_pending`` (requests, flags, scheduler),
``wc_msg_builder``, ``wc_msg_stream`` (frame buffer and streams),
``wc_msg_records``, ``wc_msg_slots`` (one-step slot loading),
``wc_msg_timers``, ``wc_msg_ctx`` (context RAM arbiter) and ``wc_msg_events``
(counter events), under the wrapper ``wc_msg``.

Requests
--------

A request is a ``wc_tx_req_t``. Every channel follows the valid/ready rule of
the unit interfaces, and a request is taken in the cycle where ready is high.
On ``sync_tx`` and ``bmca_tx`` a retry signal may be high with ready, which
hands the request back instead: nothing is written, no flag is set and nothing
is counted, and the source offers it again later.

.. list-table::
   :header-rows: 1

   * - Source and kind
     - Ports
     - Effect when taken
     - Ready
   * - ``wc_sync``, ``TXK_SYNC``, ``cancel`` = 0
     - every port of ``port_mask`` that is up
     - sets the Sync flag of (port, domain) on every masked port and clears it
       on every other port; stores ``ref_id`` as the domain's Sync ref_id
     - same cycle, unless a port that would count a discard still holds its
       previous Sync discard event, a held Sync discard has the other reason
       (the ports share one reason), the ref_id of another domain's Sync
       request still waits for its write, or a Sync of the domain on any port
       waits for the builder or is being built
   * - ``wc_sync``, ``TXK_SYNC``, ``cancel`` = 1
     - ``port_mask``
     - clears the Sync flags of the domain on the masked ports
     - as above, but a Sync of the domain in the builder does not hold it
   * - ``wc_sync``, ``TXK_SYNC``, one-step body
     - every port of ``port_mask``
     - loads the slots of the ports that can take one, sets the Sync flag of
       every other port of the mask that is up, and replaces the domain's
       Sync ref_id (see One-step Sync)
     - once every load has answered or been given up
   * - ``wc_sync``, ``TXK_FOLLOW_UP``
     - lowest set bit of ``port_mask``
     - writes ``body`` without its TLV fields, and ``ref_id``, to port-domain
       word 1 and the body's ``tlv`` to the TLV word beside it, and sets the
       flag. Behind a pending Follow_Up of its port and domain it writes them
       to the second Follow_Up word of the port and domain and its TLV word
       instead. A request that finds both taken is handed back at once
       (``sync_tx_retry``). Inside ``wc_gptp`` none does (see Follow_Up
       room)
     - when the context RAM writes are granted, or in the cycle it arrives if
       it is handed back
   * - ``wc_pdelay``, ``TXK_PDELAY_REQ``
     - lowest set bit, domain index 0
     - stores ``ref_id`` in port word 0 (read-modify-write), sets the flag
     - in the write cycle, two cycles at the earliest
   * - ``wc_pdelay``, ``TXK_PDELAY_RESP``, ``TXK_PDELAY_RESP_FUP``
     - lowest set bit, domain index 0
     - writes ``body`` and ``ref_id`` to port word 1 or 2, sets the flag
     - when the write is granted
   * - ``wc_bmca``, ``TXK_ANNOUNCE``, ``TXK_SIGNALING``
     - lowest set bit
     - becomes a job when its port has a free slot and either no flag can be
       picked or one flag job has been picked since it arrived (see
       Scheduling); the builder reads its body and ``ref_id`` (the
       sequenceId) in place. A request whose port has both slots busy, or an
       Announce of a domain with ``bmca_tx_hold`` high, is handed back
       (``bmca_tx_retry``) instead of picked
     - when its frame is built or abandoned, or in the cycle it is handed back
   * - any other kind
     - lowest set bit
     - nothing is sent, a discard with reason ``RSN_TYPE`` is counted
     - at once

A Follow_Up body (``wc_tx_body_fup_t``, 336 bits) holds ``sequence_id`` in
bits 15:0, ``rate_offset`` in 47:16, ``correction`` in 111:48, ``origin`` in
191:112 and ``tlv`` in 335:192. It does not fit one context word with its
``ref_id``, so bits 191:0 go to the body word and the TLV fields to a word of
their own (see Context RAM).

A Follow_Up, Pdelay, Announce or Signaling request for a port that is down is
refused with reason ``RSN_LINK_DOWN``. ``wc_bmca`` has one request at a time,
so Announce and Signaling need no pending flags. No request is taken during the
256 cycles after reset in which the lower half of the context RAM is written
with its reset values. The upper half needs none, because each of its words is
written before it is read.

Because ``wc_bmca`` has only one request out, a request that waited for a port
whose MAC has stopped taking frames would hold up Announce and Signaling on
every other port. To avoid that, ``bmca_tx_room[p]`` tells ``wc_bmca`` which
ports would take a request now (port down, or a slot free), and ``wc_bmca``
only asks for those. A request that arrives when its port has no free slot
after all (the port's own flags took the last slot in the meantime) is handed
back: ``bmca_tx_ready`` and ``bmca_tx_retry`` are high together, nothing is
counted, and ``wc_bmca`` asks again with the same sequenceId once the port
shows room. For example, with port 2 stalled behind two Syncs, an Announce for
port 2 is handed back in the cycle it arrives, and Announces for ports 0 and 5
offered after it go out at once.

An Announce request can also wait a build or two for its pick while the
builder is busy with flag jobs. If ``bmca_tx_hold`` of its domain rises in
that time, because the domain's slave port has changed, the request is handed
back in the same way instead of picked, since it carries the old grandmaster's
vector. ``wc_bmca`` asks again and drops the request while the domain waits,
so the port's next Announce carries the new vector and path (see the BMCA
specification, Path trace). Signaling requests and requests already picked are
not affected. The ``msg_bmca_hold`` unit test covers the three cases.

The Sync ref_id of a domain is kept in its ref word of the context RAM. A
Sync request puts its ref_id into a one-entry buffer, which is written to the
ref word when the RAM is free (the lowest request priority). A builder that
reads the ref word while the buffer still holds a ref_id of the same domain
takes the buffered one, so a frame always gets the newest ref_id. While the
buffer holds another domain's ref_id, a Sync request waits, which costs at most
a few cycles when two domains' Syncs arrive back to back.

A request for a flag whose frame has been picked but not yet fully built waits,
because the builder is still reading that body. Once the frame is built, a new
request of the same port, kind and domain is taken and simply sets the flag
again. The body of a Sync is its domain's ref_id, which every port reads, so
a Sync request that sets flags waits while a Sync of its domain on any port
waits for the builder or is being built. It waits for one build at most,
because no Sync of the domain is picked while the request is held (see
Scheduling). For example, with two Syncs of domain 0 relayed to ports 0 to 8
about 30 cycles apart, the second request finds port 7's frame of the first
being built and waits for it. Ports 0 to 7 then send both Syncs, each with its
own ref_id, and port 8, whose flag was still pending, sends only the second.

Replacement and withdrawal
~~~~~~~~~~~~~~~~~~~~~~~~~~

A Sync or Pdelay request whose flag is still set replaces the unsent older
one, which is counted as a discard with reason ``RSN_REPLACED`` and the
request's message type. Only the newest body is sent.

A Follow_Up request never replaces a pending one. Follow_Up requests of a
port and domain queue two deep instead. A request that meets a pending
Follow_Up of its port and domain (flag still set, or frame waiting for the
builder or being built) is taken into the second Follow_Up word of the port
and domain (``ctx_fup_queue_addr(p, d)``, see Context RAM). It becomes the
pending one, with its own body, once the one before it has been picked and
built, so the Follow_Ups of a port and domain leave in order, each with its
own body and TLV fields. We need two places because a port may still be owed
the Follow_Up of one Sync when that of the next Sync is requested, and each
Sync sent two-step must get its own Follow_Up. No Sync is sent whose
Follow_Up could need a third place (see Follow_Up room). For example, port 5
holds two Syncs of other domains in its slots while its MAC stalls. The Follow_Up of Sync A (domain 0) is pending when that
of Sync B arrives, and B's request is taken into the second word. Once the MAC
takes a frame, A's Follow_Up is picked first on the port (see Scheduling), and
the port sends A's Follow_Up and then B's. The ``msg_fup_queue`` unit test
runs this case with each of the two words as the first place and a third
request handed back, and takes the port down with two Follow_Ups waiting,
which drops both.

Inside ``wc_gptp`` a Follow_Up request always finds a free place, because of
the Follow_Up room, and the assertion ``a_no_fup_hand_back`` of ``wc_gptp``
checks that ``sync_tx_retry`` never rises there. As a unit, ``wc_msg`` hands
back a request that finds both places taken, in the cycle it arrives
(``sync_tx_ready`` and ``sync_tx_retry`` high together). ``wc_sync`` keeps it
and offers it again, unchanged, after its other requests waiting to be sent
(sync relay specification, Meeting requests). No Follow_Up request therefore
holds ``sync_tx`` while it waits for a place, and the Syncs, withdrawals and
Follow_Ups of other ports are still taken. The ``msg_fup_report_wait`` unit
test offers a third Follow_Up of port 5 (F3) while the report of F0 comes back
late, F1 waits for F0's record and F2 waits in the second word. F3 is handed
back at every offer, Follow_Ups of ports 0 to 3 are taken between its offers,
and F1, F2 and F3 leave in order once F0's report is taken.

A Sync request also withdraws the pending Syncs of its domain on ports outside
its mask, counted as ``RSN_REPLACED``. We do this because the Sync ref_id is
kept once per domain: a pending Sync always belongs to the newest Sync request
of its domain, and a port left out of that request has stopped being a master
port of the domain. A request with ``cancel`` set withdraws the pending Syncs of
its mask, each counted with reason ``RSN_SYNC_TIMEOUT``. ``wc_sync`` sends it at
the Sync receipt timeout, which is how a pending Sync is withdrawn (DR-1). A
picked frame is never withdrawn. No Sync flag is picked while a Sync request
of its domain is held, so a pick never meets a withdrawal or replacement of
the same flag.

In the cycle a Sync request with ``cancel`` = 0 is applied to the flags (at
its take for a two-step request, when the slot loads start for a one-step
one), ``sync_replace_valid`` is high if the request replaces or withdraws any
pending Sync of its domain, and ``sync_replace_ports`` has a bit set for each
such port. These are the ports counted with ``RSN_REPLACED`` for the request.
A withdrawal with ``cancel`` set raises neither signal. ``wc_sync`` uses them to
forget a Sync that will never leave (sync relay specification, Old-relay
entries).

A Sync is only sent on a master port of its domain (``port_role``). A Sync
flag that is pending in a cycle when its port is not ``ROLE_MASTER`` of the
domain is marked as left, and it is never picked after that, even if the role
turns back to master. It is withdrawn and counted once as ``RSN_REPLACED`` as
soon as the port's Sync discard event is free and no Sync request is taken in
that cycle, lowest domain first. This covers a port that leaves the master
role while its Sync waits behind a full MAC, for example at a grandmaster
change, where the withdrawal from ``wc_sync`` names only the ports that are
still master. We keep the mark because ``wc_sync`` drops its record of the
Sync and ``wc_msg_slots`` clears the one-step slot in the first cycle off the
master role, so one such cycle is enough to withdraw the Sync. A Sync request
of the domain that sets the flag again, or a one-step slot that answers for
it, makes a new flag without the mark.

Scheduling
----------

A port is eligible when it is up, one of its two slots is free, and at least
one of its flags is set whose record is free. A Sync flag also needs the port
to be a master port of its domain, no mark of having left that role (see
Replacement and withdrawal) and room for its Follow_Up (see Follow_Up room).
It is skipped while a Sync request of its domain is held on ``sync_tx``. The
one exception is a one-step Sync whose slot has answered after its own
request's loads started. Among eligible ports the
scheduler picks by round robin, one pick a cycle, while the builder can take a
job. Within a port the flags are served in this order:

#. Follow_Up of domain 0, 1, 2, 3
#. Pdelay_Resp_Follow_Up
#. Pdelay_Resp
#. Sync of domain 0, 1, 2, 3
#. Pdelay_Req

A flag whose record is not free stays set and is skipped, so a kind and domain
is never sent twice on a port before its previous frame is released. The pick
clears the flag, reserves the slot and takes the record. Frames of a port leave
in the order they were picked.

The ``wc_bmca`` request (Announce or Signaling) takes turns with the flags.
While it waits with its port up and a slot free there, it is picked whenever
no flag can be picked, and also at the first pick after a flag job has been
picked in its presence. Its port's flags are not picked meanwhile, so the
free slot stays free for it. At most one flag job is therefore picked ahead
of it after it arrives, besides the job already waiting for the builder. Its
frame is then built within 64 cycles (142 ns) of the offer however many flags
wait on the ports. That is three builder jobs of at most seven steps, its own
five-step build, up to four cycles of RAM arbitration at each of three job
starts, and the sequenceId reads of two one-step loads. Under full flag
load (Syncs of four domains to all ten ports back to back, Pdelay_Resp on
every port, and each offer held until a flag waits, which met flags at all
60 offers) the ``msg_bmca_load`` unit test (``make test``, seeds 1 and 2)
measured at most 25 cycles from offer to ``bmca_tx_ready``. Before this turn the request waited for a cycle
with no flag on any port, which steady flag traffic never gives.

Frames
------

Every frame is an Ethernet frame without FCS, padded with zeros to 60 bytes.
The Ethernet header is the same for every kind.

.. list-table::
   :header-rows: 1

   * - Bytes
     - Field
     - Value
   * - 0-5
     - destination
     - 01-80-C2-00-00-0E
   * - 6-11
     - source
     - ``regs.mac_base`` + port number (48-bit sum)
   * - 12-13
     - EtherType
     - 0x88F7

The PTP header follows at byte 14. Offsets below are frame bytes, and every
multi-byte field is big-endian.

.. list-table::
   :header-rows: 1

   * - Bytes
     - Field
     - Sync
     - Follow_Up
     - Pdelay_Req
     - Pdelay_Resp
     - Pdelay_Resp_Follow_Up
   * - 14
     - majorSdoId, messageType
     - 0x10
     - 0x18
     - 0x?2
     - 0x?3
     - 0x?A
   * - 15
     - minorVersionPTP, versionPTP
     - 0x12
     - 0x12
     - 0x12
     - 0x12
     - 0x12
   * - 16-17
     - messageLength
     - 44
     - 76
     - 54
     - 54
     - 54
   * - 18
     - domainNumber
     - ``regs.domain_number[d]``
     - ``regs.domain_number[d]``
     - 0
     - 0
     - 0
   * - 19
     - minorSdoId
     - 0
     - 0
     - 0
     - 0
     - 0
   * - 20-21
     - flags
     - 0x0208
     - 0x0008
     - 0x0000
     - 0x0200
     - 0x0000
   * - 22-29
     - correctionField
     - 0
     - body ``correction``
     - 0
     - ``correction_frac`` zero-extended
     - ``correction_frac`` zero-extended
   * - 30-33
     - messageTypeSpecific
     - 0
     - 0
     - 0
     - 0
     - 0
   * - 34-41
     - sourcePortIdentity.clockIdentity
     - ``regs.clock_identity``
     - same
     - same
     - same
     - same
   * - 42-43
     - sourcePortIdentity.portNumber
     - port + 1
     - port + 1
     - port + 1
     - port + 1
     - port + 1
   * - 44-45
     - sequenceId
     - Sync counter
     - body ``sequence_id``
     - Pdelay_Req counter
     - body ``sequence_id``
     - body ``sequence_id``
   * - 46
     - controlField
     - 0
     - 2
     - 5
     - 5
     - 5
   * - 47
     - logMessageInterval
     - log sync interval of (port, d)
     - log sync interval of (port, d)
     - ``regs.log_pdelay_interval[port]``
     - 0x7F
     - 0x7F

In byte 14 the Pdelay messages carry majorSdoId 2 when ``regs.cmlds_enable``
is set and 1 otherwise (0x22, 0x23, 0x2A or 0x12, 0x13, 0x1A). The flags value
0x0008 is ptpTimescale and 0x0200 is twoStepFlag. A Sync is sent two-step
unless its slot was loaded (see One-step Sync).
The controlField values are those of IEEE 1588 for compatibility (Sync 0,
Follow_Up 2, all others 5).

Bodies start at byte 48.

.. list-table::
   :header-rows: 1

   * - Kind
     - Bytes
     - Field
     - Source
   * - Sync
     - 48-57
     - originTimestamp
     - zero
   * - Sync
     - 58-59
     - padding
     - zero
   * - Follow_Up
     - 48-53, 54-57
     - preciseOriginTimestamp seconds, nanoseconds
     - body ``origin.sec``, ``origin.ns``
   * - Follow_Up
     - 58-59
     - tlvType
     - 0x0003
   * - Follow_Up
     - 60-61
     - lengthField
     - 28
   * - Follow_Up
     - 62-64
     - organizationId
     - 00-80-C2
   * - Follow_Up
     - 65-67
     - organizationSubType
     - 00-00-01
   * - Follow_Up
     - 68-71
     - cumulativeScaledRateOffset
     - body ``rate_offset``
   * - Follow_Up
     - 72-73
     - gmTimeBaseIndicator
     - TLV word of the body, bits 15:0
   * - Follow_Up
     - 74-85
     - lastGmPhaseChange
     - TLV word of the body, bits 111:16
   * - Follow_Up
     - 86-89
     - scaledLastGmFreqChange
     - TLV word of the body, bits 143:112
   * - Pdelay_Req
     - 48-57, 58-67
     - originTimestamp, reserved
     - zero
   * - Pdelay_Resp
     - 48-57
     - requestReceiptTimestamp
     - body ``timestamp``
   * - Pdelay_Resp_Follow_Up
     - 48-57
     - responseOriginTimestamp
     - body ``timestamp``
   * - Pdelay_Resp, Pdelay_Resp_Follow_Up
     - 58-65, 66-67
     - requestingPortIdentity
     - body ``requesting_port_id``

The TLV word of a Follow_Up is the one beside the body word it is built from,
``ctx_fup_tlv_addr(p, d, place)`` (see Context RAM). It is written from the
request's ``tlv`` field when the request is taken, so every Follow_Up carries
the fields that ``wc_sync`` sent with it, whatever pairings of the domain
came in between. Domain word 0 and the relay banks of ``wc_sync`` are not
read for a Follow_Up. The ``msg_fup_tlv`` unit test queues two Follow_Ups of
one port and domain with different TLV fields behind a stalled MAC and
rewrites domain word 0 between the requests, and each must carry its own
fields.
The offsets agree with the PTP dissector of Wireshark (``packet-ptp.c``:
header offsets 0 to 33, bodies at 34, the 802.1AS Follow_Up information TLV at
44 with its fields at 10, 14, 16 and 28). The dissector decodes that TLV only
when majorSdoId is 1, which holds for every Follow_Up sent here.

Announce and Signaling have majorSdoId 1, messageType 0xB and 0xC,
``regs.domain_number[d]``, controlField 5, sourcePortIdentity as above and
the request's ``ref_id`` as sequenceId. Their other header fields and bodies
are:

.. list-table::
   :header-rows: 1

   * - Bytes
     - Announce
     - Signaling
   * - 16-17 (messageLength)
     - 64, or ``68 + 8M`` with a path of ``M`` entries
     - 60
   * - 20-21 (flags)
     - body ``flags``
     - 0
   * - 47 (logMessageInterval)
     - log announce interval of (port, d)
     - 0x7F

The Announce body holds zero in bytes 48-57 and 60, currentUtcOffset
(58-59), grandmasterPriority1 (61), grandmasterClockQuality (62-65),
grandmasterPriority2 (66), grandmasterIdentity (67-74), stepsRemoved (75-76)
and timeSource (77) from the request body, and the path-trace tlvType 0x0008
(78-79). The Signaling body is targetPortIdentity, all ones (48-57), and the
gPTP-capable TLV: tlvType 0x8000 (58-59), lengthField 12 (60-61),
organizationId 00-80-C2 (62-64), organizationSubType 4 (65-67),
logGptpCapableMessageInterval (68, the log signaling interval of the port and
domain), flags 0 (69) and four reserved zero bytes (70-73).

The streamer sends the rest of the path-trace TLV, lengthField and entries,
beat by beat from ``wc_bmca``: beat ``10 + j`` of the frame is beat ``j`` read on ``pt_rd_*``
with its first byte in ``pt_rd_data[63:56]``. With ``pt_len[d]`` = 0 the
Announce ends at byte 77. These layouts agree with the same dissector
(Announce fields at 44 to 63 and the path sequence at TLV offset 4; the
Signaling targetPortIdentity at 34 and the gPTP-capable TLV at 44 with its
interval at 10 and flags at 11, tlvType 0x8000, subtype 4).

.. list-table::
   :header-rows: 1

   * - Kind
     - Frame bytes
     - Beats
     - ``tkeep`` of the last beat
   * - Sync
     - 60 (58 and 2 of padding)
     - 8
     - 0x0F
   * - Follow_Up
     - 90
     - 12
     - 0x03
   * - Pdelay_Req, Pdelay_Resp, Pdelay_Resp_Follow_Up
     - 68
     - 9
     - 0x0F
   * - Signaling
     - 74
     - 10
     - 0x03
   * - Announce without a path trace
     - 78
     - 10
     - 0x3F
   * - Announce with a path of ``M`` entries
     - ``82 + 8M``
     - ``11 + M``
     - 0x03

The path of a domain cannot change while an Announce of that domain holds a
slot, from its pick to its ``tlast`` (``pt_busy[d]``), so the messageLength
written by the builder and the beats read by the streamer agree. The path
reads of all ports share one read port, lowest port first, and an Announce
waits for them between beats.

One-step Sync
-------------

A one-step Sync carries its correctionField from the transmit shim's one-step
slot, so the slot must be loaded before the frame reaches the shim. ``wc_sync``
prepares each one-step Sync of a domain once, whatever the number of one-step
master ports, and offers one request on ``sync_tx``: ``TXK_SYNC`` with every
one-step master port of the Sync in ``port_mask``, the upstream sequenceId as
``ref_id``, and a ``wc_tx_body_onestep_t`` body with ``one_step`` set. The body
holds the terms that every port shares: ``prepared`` (the correction of a frame
stamped at ``ref_count`` in lane 0, egress latency excluded), ``step``,
``ref_count`` and ``lane_term``. The request stays on ``sync_tx`` until
``sync_tx_ready``, and it is the one source register of all the slots it feeds.

``wc_msg_slots`` loads the slots. A port of the mask that can take a slot has
its next Sync sequenceId read from port-domain word 0, one read a cycle, lowest
port first. In the cycle after the last read data arrives, ``slot_valid``
rises on every one of these ports together. Each port's Sync flag is set,
marked one-step, in the cycle its ``slot_ready`` is seen, so its frame is built
and streamed as soon as its own slot has answered and a frame-buffer slot is
free, without waiting for slower ports. The request is taken once every load
has answered or been given up. Other ports of the mask are sent two-step at
once: their flags are set unmarked when the loads start. A one-step request
withdraws nothing outside its mask, because ``wc_sync`` sends the two-step
master ports of the same Sync their own two-step request.

.. list-table:: A port of the mask is not loaded when
   :header-rows: 1

   * - Condition
     - Reason
   * - ``port_up[m]`` is low
     - nothing is sent on the port, as for any request
   * - ``regs.one_step_enable[m]`` is clear
     - one-step transmit is off for the port
   * - ``port_role[domain][m]`` is not ``ROLE_MASTER``
     - the port left the master role after ``wc_sync`` raised the request
   * - ``slot_busy[m]`` is high, or the port's previous one-step Sync has not
       had its report or completion
     - the shim holds the slot of another domain or of an earlier Sync, and a
       port holds one one-step Sync at a time
   * - ``(ref_count - count) mod 2^20`` is below 16 or at least 2^19
     - the reference count is too close or already passed

Every port of the mask that is up and not loaded is sent two-step at once,
except a port that is not a master port of the domain, whose flag is withdrawn
(see Replacement and withdrawal).
``count`` is the binary cycle count of ``wc_lclk``. The loads start only when
no Sync of the request's domain waits for the builder or is being built, on
any port, so the sequenceId read for a port is the one its frame is built
with.

.. list-table:: Slot of port ``m``
   :header-rows: 1

   * - Field
     - Value
   * - ``domain``, ``domain_number``
     - the request's domain and ``regs.domain_number`` of that domain
   * - ``sequence_id``
     - port ``m``'s next Sync sequenceId, held in ``wc_msg_slots``
   * - ``prepared``, ``step``, ``ref_count``, ``lane_term``
     - the request's body
   * - ``latency``
     - ``regs.egress_latency[m]``

Every bit is held until ``slot_ready[m]``, or for a given-up load until the
request is taken (below). The body is held by the request itself, and ``wc_csr`` ignores a write of a port's egress latency while its
one-step transmit is on. The shim adds ``latency`` to ``prepared`` unscaled by
the rate ratio, which leaves an error of the latency times the rate offset
(``L x (rateRatio - 1)``): 20 ps for 100 ns of latency at 200 ppm, and below
0.2 ns for any latency under 1 us. The reference model applies the exact form.

A load that cannot answer must not hold the request. When ``port_up[m]``
falls during a load, because of a link down or a reset of either port half,
the load is given up at once: ``slot_valid[m]`` falls, the port gets no flag,
and ``slot_clear[m]`` is pulsed, which the shim carries out behind a load
still in flight. The request is then held until 31 cycles after the loads
started. A shim whose transmit half is still up has answered by then, so the
slot data it copies never changes under it, and one in reset has flushed the
handshake. A given-up port is not loaded again for the same request, even if
it comes back up meanwhile.

For example, a request to ports 1 to 9 with the context RAM free reads nine
words, one a cycle, raises all nine ``slot_valid`` 12 cycles after it is
offered, and is taken 25 to 27 cycles after it is offered, once the slowest
shim has answered. Each port's frame is picked as soon as its own shim
answers.

Records and clears
~~~~~~~~~~~~~~~~~~

Each port keeps a record of its one-step Sync from the start of its load to
the frame's report or completion, so a port holds at most one one-step Sync.
``slot_clear[m]`` is a one-cycle pulse that drops a slot no frame has taken,
given exactly once for a record whose Sync will never reach the shim:

.. list-table::
   :header-rows: 1

   * - Record state
     - ``slot_clear`` when
   * - loading
     - the port goes down (the load is given up)
   * - answered, flag pending
     - a Sync request of the domain sets or clears the port's Sync flag
       (replacement, withdrawal, ``cancel``), the port leaves the master
       role, or the port goes down
   * - picked, up to the frame's ``tlast``
     - the builder abandons the frame, builds it two-step (below), or the port
       goes down
   * - sent, until its report or completion
     - a ``dropped`` completion of the Sync, or the port goes down

A Sync whose flag is pending when the port leaves the master role is
withdrawn and never sent. A grandmaster change reaches ``wc_msg`` as a
withdrawal or a newer Sync request from ``wc_sync``. A frame already picked is
never withdrawn, and it leaves with the correction it was prepared with.

The record ends on the port's own report or completion, whichever comes
first, and on nothing of another port. The ``msg_onestep_held`` unit test
holds a Sync's completion back past the port's next one-step Sync, which must
be loaded, and then holds both its report and completion while another port's
report returns, so that the port's next Sync must go two-step at once.

Frame
~~~~~

The one-step frame differs from the two-step Sync as follows. Everything else
is as in the Frames tables.

.. list-table::
   :header-rows: 1

   * - Bytes
     - Field
     - One-step Sync
   * - 16-17
     - messageLength
     - 76 (``LEN_SYNC_ONE_STEP``)
   * - 20-21
     - flags
     - 0x0008 (twoStepFlag clear)
   * - 22-29
     - correctionField
     - 0; the shim writes the corrected value
   * - 48-57
     - originTimestamp
     - domain word 0, bits 223:144
   * - 58-67
     - tlvType, lengthField, organizationId, organizationSubType
     - 0x0003, 28, 00-80-C2, 00-00-01
   * - 68-71
     - cumulativeScaledRateOffset
     - domain word 2, bits 95:64
   * - 72-89
     - gmTimeBaseIndicator, lastGmPhaseChange, scaledLastGmFreqChange
     - domain word 0, bits 15:0, 111:16, 143:112
   * -
     - frame, beats, last ``tkeep``
     - 90 bytes, 12 beats, 0x03

``wc_sync`` writes domain word 0 at the pairing of a relayed Sync, or before the
request of an originated one (the domain time at ``ref_count`` as
originTimestamp, with zero TLV fields), and the upstream sequenceId or the
origination's ``ref_id`` in bits 239:224. The builder compares those bits with
the domain's Sync ref_id before it writes the flags. When they differ, a newer
Sync of the domain has been paired since the prepare, and the frame is built as
the two-step Sync of the Frames tables, its slot is cleared and its report
comes back with ``two_step`` set.

The frame takes six builder steps: the ref word, domain word 0 twice, domain
word 2, and the read-modify-write of port-domain word 0 that advances the Sync
sequenceId.

These offsets follow the PTP dissector of Wireshark (``packet-ptp.c``): the
originTimestamp at PTP offset 34 (seconds) and 40 (nanoseconds), and for an
802.1AS Sync with twoStepFlag clear and a messageLength of 76 the Follow_Up
information TLV at 44, with its fields at TLV offsets 0, 2, 4, 7, 10, 14, 16
and 28. The ``msg_onestep`` unit test decodes every one-step frame it sends
with tshark and compares each of these fields.

Reports
~~~~~~~

Every routed report carries ``two_step``, the twoStepFlag with which the frame
left the shim. A Sync that left two-step has it set, whether it was requested
two-step, was sent two-step at once or the shim fell back, and ``wc_sync`` then
sends that port's Follow_Up with the residence from the reported egress
timestamp. A Sync that left one-step has it clear and gets no Follow_Up. The
Follow_Up guard is recorded only by a report with ``two_step`` set, so it takes
the Follow_Up of such a Sync and refuses one for a Sync that went out one-step.

``regs.one_step_enable`` is read once for each port of a one-step request, when
the loads start, and it decides only whether the port is loaded. A write to the
register after that changes neither the frame nor its report, so ``wc_msg``,
the shim and ``wc_sync`` always agree on the mode of a Sync. For example, port 6
is loaded, and its bit is cleared before its frame is built. The frame still
leaves one-step with its prepared correction, the report has ``two_step``
clear, and port 6 gets no Follow_Up. A port of the request whose bit was cleared
before the loads started is sent two-step at once and gets its Follow_Up.
The ``msg_onestep_mode`` unit test clears the bit of a loaded port once its
frame has left and of another once its load has answered, and sets it for a
port sent two-step at once, each before the report. It checks the ``two_step``
of every report and that the guard takes the Follow_Ups of exactly the Syncs
that left two-step.

Latency
~~~~~~~

With nine one-step master ports, the MAC always ready and the shims answering
in ten to fourteen cycles, the ``msg_latency`` unit test (``make test``)
measured 109 to 116 cycles (257 ns at most) from the request to the last
``tlast``. The core's share from the last FCS byte in to the last ``tlast`` is
0.44 us, of which the receive crossing and parse take about 0.07 us and the
prepare about 0.1 us, which leaves 121 cycles here.

Streams and tags
----------------

``tdata[7:0]`` holds the first byte of each beat, and ``tkeep`` is 0xFF on
every beat but the last. ``tuser`` is the frame tag ``{kind, domain, serial}``
(bits 7:5, 4:3, 2:0), where kind is ``wc_tx_kind_e``, domain the domain index
(0 for Pdelay), and serial the port's link epoch, a 3-bit count of the port's
link-down events. The serial is taken when the first beat is offered. A frame
is only offered in the epoch in which it was picked, so this is also the epoch
of its record, and a frame that runs on past a link down keeps its serial to
``tlast``. Completions carry the tag back.

Each port has an output register, and every ``m_axis`` output is wired straight
from it with no logic in between. A beat's ``tlast`` and ``tkeep`` are worked
out one beat ahead, from the beat count and the frame's kind (and for an
Announce, the path length), and are loaded with the beat, as are the kind and
domain of the tag. ``tvalid``, ``tdata``, ``tkeep``, ``tlast`` and ``tuser``
are stable from the cycle ``tvalid`` rises until the beat is taken. Every frame
has an even length, so ``tkeep`` bits 0 and 1 are always set and each higher
pair of bits comes from one flop.

``make synth`` reports the worst path to each group of ``m_axis`` outputs.
Each starts at its flop and passes only the flop's output inverter (the
ASAP7 flops give QN), or for the second bit of a keep pair also a buffer at
the port, and ``tlast`` is the inverted output of the flop that drives
``tkeep[7:6]``. The worst slack with ideal clocks is 1,131 ps, on ``tkeep``.
The ``msg_stream`` unit test sends every frame kind on every port, with
Announce paths of no entry, one entry and 128 entries, under random, bursty
and sparse ``tready``, until each frame shape has been stalled both inside the
frame and on ``tlast`` on GMII and XGMII ports. Every msg test checks the
AXI4-Stream rules and each frame's beats and last ``tkeep`` against the
Frames table.

A port offers at most one beat every two cycles (14.4 Gb/s at 450 MHz), and
``tvalid`` may be low between beats and between frames. Once the MAC takes
``tlast``, the slot holds the frame's kind until its ``CNT_TX`` event is taken,
and is freed in that cycle. The port cannot start its next frame before then in
any case (see Counter events), and with ``cnt_ready`` high the slot is free one
to a few cycles after ``tlast``.

The frame buffer read of a port's next beat never waits on ``tready``, which
arrives late in the cycle. The read is issued when the output register is
empty or ``tready`` was high in the previous cycle. A beat that arrives while
the register still holds the previous one is dropped and read again, so a MAC
that stops taking beats costs at most one wasted read.

Sequence IDs
------------

The Sync counter is kept per port and domain and the Pdelay_Req counter per
port, in the context RAM. Both start at 0 after reset and advance by one, with
wrap, each time a frame of that kind is built. A build abandoned at link down
after its counter was advanced leaves a gap. Follow_Up and the Pdelay responses
send the ``sequence_id`` of their body.

Records
-------

A record exists per port and kind and domain (eleven per port: Sync and
Follow_Up of four domains, Pdelay_Req, Pdelay_Resp, Pdelay_Resp_Follow_Up). It
is taken at the pick and holds the frame's sequenceId and, for Sync,
Pdelay_Req and Pdelay_Resp, the ref_id. For Sync the ref_id is the domain's
Sync ref_id when the frame is built, and for Pdelay_Req the ref_id stored by
the newest Pdelay_Req request.

.. list-table::
   :header-rows: 1

   * - State
     - Report matched
     - 'sent' completion
     - 'dropped' completion
   * - waiting for both
     - waiting for completion
     - waiting for report
     - dropped-to-announce (Sync, Pdelay_Req, Pdelay_Resp), else free
   * - waiting for report
     - free, or held for the report (Sync)
     - no change
     - no change
   * - waiting for completion
     - no change
     - free, or held for the report (Sync)
     - free, or held for the report (Sync)
   * - held for the report (Sync)
     - no change
     - no change
     - no change

A record is released only after both the report and a 'sent' completion have
arrived, in either order, or after 'dropped'. While it is held, no frame with
its tag is sent on the port. A dropped Sync, Pdelay_Req or Pdelay_Resp is sent
to its owner as a ``wc_tx_rpt_t`` with ``dropped`` set, the record's
sequenceId and ref_id and a zero timestamp, and the record is then freed. A
completion whose serial is not the port's current epoch, or whose kind has no
template, is ignored.

A Sync record stays taken one step longer. While the report register holds a
routed Sync report of its port and domain, matched or dropped, the record is
held for the report, and it is free from the cycle after
``sync_rpt_valid && sync_rpt_ready``. So the port's next Sync of the domain
is not picked before ``wc_sync`` has seen the report of the one before, and
until then a newer Sync request can still replace it (sync relay
specification, Old-relay entries). The hold needs no flop of its own,
because the report register keeps the report until it is taken. A link down
or a new epoch clears the record flags as before, and the hold then lasts
only until the waiting report is taken, so a Sync requested after the link
comes back also waits for it. Pdelay records are not held, and the one-step
record of a port (see One-step Sync) is unchanged. The
``msg_sync_report_hold`` unit test holds ``sync_rpt_ready`` low with the
port's next Sync pending and checks that it is not picked for 800 cycles and
leaves once the report is taken. It runs a reported Sync, a dropped one, and
a reported one whose port goes down and up while the report waits.

In flops a record is two flags, report awaited and completion awaited, and the
three routed kinds have a third flag for dropped-to-announce. A free record has
all of them clear. The sequenceId and ref_id stay in the context RAM, and the
report register doubles as the stage of the matching engine, because it is
idle whenever a report or a drop is taken.

Report matching
~~~~~~~~~~~~~~~

A report (``stamp_valid[p]``, ``wc_tx_stamp_t``) is matched by port,
messageType, domain and sequenceId, never by arrival order. The domain index
is the lowest ``d`` with ``regs.domain_number[d]`` equal to the report's
domainNumber for Sync and Follow_Up, and 0 for the Pdelay types. The report
matches when that record is waiting for a report and its sequenceId equals the
report's. A matched report of a Sync, Pdelay_Req or Pdelay_Resp is routed as
``wc_tx_rpt_t`` (port, domain, kind, sequenceId, ref_id, ``tx_ts`` from the
report's count and lane, and ``two_step``, the frame's twoStepFlag from the
report) on ``sync_rpt_*`` for Sync and on
``pdelay_rpt_*`` for the two Pdelay kinds. Follow_Up and
Pdelay_Resp_Follow_Up reports only complete their record. Announce and
Signaling have no record, since they need no timestamp: their reports are
taken and dropped without a count, their completions are ignored, and nothing
is routed on ``bmca_rpt_*``. A report that matches nothing is counted as a discard with
reason ``RSN_NO_RECORD`` and its messageType, and raises
``irq_set[IRQ_NO_RECORD]``. Reports of all ports are taken by round robin, one
at a time, each in two to three cycles.

A matched report moves its record on at once and does not wait for the owner.
The routed report waits in one register until ``sync_rpt_ready`` or
``pdelay_rpt_ready``. A Sync record is held until its routed report is taken
(see Records), so the port's next Sync of the domain never leaves while the
report of the one before waits for ``wc_sync``. ``wc_sync`` holds
``sync_rpt_ready`` low for a Sync report while it still has a Sync request of
that domain to send (sync relay specification, Old-relay entries).

The report flags are set by the transmit shim, which the port units
specification describes with its one-step slot. A Sync reported with
``two_step``, ``one_step_done`` and ``fallback`` all clear left the shim marked
bad after a one-step insertion whose sequenceId did not match the slot, or with
a messageLength the shim could not use. No receiver takes that frame. Its
report is routed with ``two_step`` clear, so the frame gets no Follow_Up, and
the Sync is counted as a discard of its port with reason
``RSN_ONESTEP_MISMATCH``. No interrupt is raised for it. The ``msg_onestep_bad``
unit test checks this count, the report and the refused Follow_Up.

Follow_Up guard
~~~~~~~~~~~~~~~

A matched report of a Sync with ``two_step`` set records the Sync's
sequenceId and the port's epoch as the guard of that port and domain, and the
guard it replaces is kept as the previous guard. The guard thus names the last
two Syncs of the port and domain that left two-step, because a port may still
be owed the Follow_Up of the one before the last. The Follow_Up room below
keeps the Sync of every Follow_Up that ``wc_sync`` requests among those two
until the Follow_Up is built. When a Follow_Up is built, its body
``sequence_id`` must equal one of the two guards, taken in the same epoch.
Otherwise the Follow_Up is refused: its slot and record are freed, nothing is
sent, a discard with reason ``RSN_NO_RECORD`` and messageType Follow_Up is
counted and ``irq_set[IRQ_FUP_REFUSED]`` is raised. The guard is
checked when the Follow_Up is built, so a Follow_Up whose Sync was reported
later than the request, but before the build, is still sent.

Follow_Up room
~~~~~~~~~~~~~~

A port and domain has two places for Follow_Ups, and its guard names two
Syncs. A Sync flag of port ``p`` and domain ``d`` is therefore picked only
while every Follow_Up that ``(p, d)`` may owe after it fits the two places and
will still be named by the guard when it is built. Two counts decide this.

The Follow_Ups still to come for ``(p, d)`` are the sum of:

- ``fup_owed[p][d]`` from ``wc_sync``, which counts its busy port and record
  jobs of ``(p, d)`` and a relay record of ``(p, d)`` that is stamped,
  saturating at 2 (sync relay specification, Follow_Ups owed),
- one if a Follow_Up of ``(p, d)`` is pending or being built,
- one if a Follow_Up of ``(p, d)`` waits in the second place.

``fup_unbuilt[p][d]`` counts the two-step Sync reports of ``(p, d)`` (the
guard writes of ``wc_msg_records``) since the Sync of the last Follow_Up
built, saturating at 2. When the builder reads the guard of a Follow_Up, a
match with the latest entry sets the count to 0 and a match with the previous
entry sets it to 1. A refused Follow_Up leaves it unchanged. The guard is read
under the RAM hold, so no report is written in the same cycle. The count is
cleared while the port is down.

``(p, d)`` has room when no Follow_Up is to come, or when one is to come and
``fup_unbuilt[p][d]`` is at most 1. The room is kept in the flop
``sync_room[p][d]``, written every cycle from these counts and cleared while
the port's Sync record of the domain is not free. We clear it because
``wc_sync`` starts the job of a Sync report in the cycle the record frees,
and that job shows in ``fup_owed`` a cycle later.

With room, the picked Sync adds at most a second Follow_Up, so both fit the
two places. The Follow_Up still to come, if any, belongs to a Sync reported
after the Sync of the last Follow_Up built, and there is at most one such
Sync, so once the picked Sync is reported the guard names both. Every
Follow_Up request of ``wc_sync`` thus finds a free place. This needs the
Follow_Ups of a port and domain to be requested in the order of their Syncs,
which ``wc_sync`` keeps by counting a job of an old relay as two (sync relay
specification, Follow_Ups owed). Two assertions of ``wc_gptp`` check the
outcome: ``a_no_fup_hand_back`` that no request is handed back, and
``a_fup_latest_last`` that once the Follow_Up of the last two-step Sync
reported is built, no Follow_Up of that port and domain is owed or queued.

A Sync without room stays a pending flag, and a newer Sync request replaces
it as usual (``RSN_REPLACED``). Only the Syncs of that port and domain wait.
For example, port 9's MAC holds the completion of the Follow_Up of Sync A of
domain 0, while it still takes frames. Sync B leaves, and its Follow_Up waits
as the pending one because A's Follow_Up record is still taken. Sync C still
has room (one Follow_Up to come, and only B reported after A), so it leaves
and its Follow_Up takes the second place. Sync D then finds two Follow_Ups to
come and waits as a flag, and Sync E replaces it. When A's completion comes,
B's Follow_Up is built and matches the previous guard entry, which leaves one
Follow_Up (C's) to come and ``fup_unbuilt`` at 1, so E leaves. Port 9 sends Syncs A, B, C and E, each with its own Follow_Up, and D
is counted as replaced. The other ports and domains are not held meanwhile.

The ``msg_fup_late_cpl`` unit test runs this case with a model of
``fup_owed`` and checks that D waits, that no request is handed back and that
every Follow_Up leaves in order. ``msg_sync_room`` checks the rule case by
case, and that a Sync whose Follow_Up never comes holds nothing for good.

A Sync whose Follow_Up ``wc_sync`` drops, because its relay ended, stays in
``fup_unbuilt`` until the next Follow_Up of its port and domain is built, and
stops mattering once no Follow_Up is to come, so it never holds the port's
Syncs for good.

Link down and port reset
------------------------

``port_up[p]`` low is the same event whatever its cause (link down, port
disabled, or either half of the port in reset). While it is low:

- the port's pending flags are clear, the Follow_Ups queued behind them are
  dropped, and no request for it sets one,
- the port's records are free,
- a frame whose first beat has been offered (``tvalid`` was high) continues to
  ``tlast`` under the usual AXI4-Stream rules, and its slot is freed after its
  count,
- every other frame in the port's slots is discarded, including one whose
  first beat is being read, and a frame being built or waiting to be built for
  the port is abandoned, even if the port is up again before the builder
  reaches it,
- the port's interval timers stop and its Announce and Signaling receipt
  timeouts are disarmed without an event.

At the falling edge the port's epoch advances, so the completions of older
frames no longer match. Reports that find no record are dropped without a
count until the next report on that port that matches a record, because the
shim reports frames in wire order and the frames from before the link down
come first.

Timers
------

Time is counted in ticks of 2^-12 s. The tick clock is the low 20 bits of
LocalClock seconds with a 12-bit index of the 2^-12 s slot within the second,
derived from ``now``. An interval of log2 value ``L`` seconds is
``2^(L+12)`` ticks, with ``L + 12`` limited to 0..30, and ``L`` = 127 stops the
timer. Deadlines are 32-bit tick counts compared modulo 2^32.

The index steps by one as ``now`` passes each slot boundary. When ``now``
leaves the current slot in any other way (a new second, or a LocalClock load
that moves it forward or back), the index is found again by a binary search,
one bit a cycle, and timer work waits for those 12 cycles. An operation that
is already in flight finishes on the old ticks first. We search rather than
count up because counting would run the ticks thousands of times faster than
time for up to 9 µs after a load, and every short interval timer would then
fire once a sweep pass. For example, a load to 0.99 s of a second followed by
PORT_ENABLE would send Pdelay_Req about every 0.5 µs at an interval of -12.

.. list-table::
   :header-rows: 1

   * - Event
     - Per
     - Period or timeout
     - Runs while
   * - ``TMR_SYNC_TX``
     - port, domain
     - log sync interval
     - port up, domain enabled, interval not 127
   * - ``TMR_ANNOUNCE_TX``
     - port, domain
     - log announce interval
     - same
   * - ``TMR_SIGNALING_TX``
     - port, domain
     - log signaling interval
     - same
   * - ``TMR_PDELAY_TX``
     - port (domain 0)
     - ``regs.log_pdelay_interval[p]``
     - port up, interval not 127
   * - ``TMR_SYNC_RX_TIMEOUT``
     - domain (event port is the slave port)
     - ``regs.sync_receipt_timeout`` x sync interval of the given port and domain
     - from restart until it fires or stops
   * - ``TMR_FUP_TIMEOUT``
     - domain
     - 2^``regs.follow_up_timeout_log`` s
     - same
   * - ``TMR_ANNOUNCE_RX_TIMEOUT``
     - port, domain
     - ``regs.announce_receipt_timeout`` x announce interval
     - same, and only while the port is up
   * - ``TMR_SIGNALING_RX_TIMEOUT``
     - port, domain
     - ``regs.gptp_capable_receipt_timeout`` x signaling interval
     - same

A timeout of ``N`` intervals above 2^23 ticks saturates at 2^31 - 1 ticks.
Interval timers start one period after they start running and then fire every
period, each deadline one period after the last. A timer found more than one
period late restarts one period from now instead, so it never fires in a burst.
Receipt timeouts fire once. ``wc_sync`` restarts and stops the Sync and
Follow_Up timeouts through ``sync_tmr_set`` and ``wc_bmca`` the Announce and
Signaling ones through ``bmca_tmr_set``. A restart sets the deadline from the
current tick. Events are broadcast for one cycle on ``tmr_valid``, ``tmr``
(``stop`` = 0), at most one a cycle. ``TMR_SYNC_TX`` fires whether or not this
system is grandmaster.

A sweep visits the 40 port-domain, 10 port and 4 domain timer words in turn.
Each visit reads the word and, only when a timer fires, starts or stops, reads
it again and writes it back. The sweep has the lowest priority on the context
RAM, and after waiting 4 cycles it is raised above every client but the
builder in mid-frame. A pass takes about 110 cycles when the RAM is free. With
the RAM saturated a visit waits at most 4 cycles plus one builder frame (7
cycles), which bounds a pass without timer actions at about 54 x 13 = 700
cycles (1.6 µs). This bound is computed, not measured. An event comes at most
one tick plus one pass after its deadline.

Interval settings
-----------------

The CSR reaches the per-port-domain intervals through the pdcfg channel. The
reset values are log sync interval -3, announce 0 and signaling 0. A read is
answered one cycle after ``pdcfg_ready``. ``PDF_DESIRED_ROLE`` belongs to
``wc_bmca``: should it arrive here, a read returns 0 and a write is ignored. A
new interval is used from the next deadline.

Context RAM
-----------

One single-port RAM of 512 words of 256 bits, built from two 256 x 256
macros. The address MSB selects the macro, and the read-data select is
registered with the read. Addresses follow ``ctx_pd_addr``,
``ctx_port_addr``, ``ctx_domain_addr``, ``ctx_relay_addr``,
``ctx_fup_queue_addr`` and ``ctx_fup_tlv_addr`` of ``wc_pkg``, and the domain
timer words sit at 224 + d. The lower half holds the port-domain, port and
domain words. The upper half holds the relay banks of ``wc_sync`` (256 to
383), the second Follow_Up bodies (384 + 4p + d) and the TLV words of the
two Follow_Up places of each port and domain (424 + 40 x place + 4p + d,
place 0 beside port-domain word 1 and place 1 beside the second Follow_Up
body). Words 504 to 511 are not used. Fields not listed are zero.

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Contents
   * - port-domain 0
     - 15:0, 31:16, 47:32
     - next Sync sequenceId, Sync record sequenceId, Sync record ref_id
   * - port-domain 0
     - 63:48
     - Follow_Up record sequenceId
   * - port-domain 0
     - 79:64, 80, 83:81
     - guard sequenceId, guard valid, guard epoch
   * - port-domain 0
     - 95:88
     - log sync interval (copy for the header)
   * - port-domain 0
     - 111:96, 112, 115:113
     - previous guard sequenceId, valid and epoch
   * - port-domain 1
     - 191:0, ref_id above
     - Follow_Up request body without its TLV fields (body bits 191:0), and
       its ref_id
   * - port-domain 2
     - all
     - owned by ``wc_sync``
   * - port-domain 3
     - 7:0, 15:8, 23:16
     - log sync, announce and signaling interval
   * - port-domain 3
     - 32 + 40i: deadline (32 bits), then enable
     - timers i = 0 Sync, 1 Announce, 2 Signaling, 3 Announce receipt, 4
       Signaling receipt
   * - port 0
     - 15:0, 31:16, 47:32
     - next Pdelay_Req sequenceId, its record sequenceId and ref_id
   * - port 0
     - 63:48, 79:64, 95:80
     - Pdelay_Resp record sequenceId and ref_id, Pdelay_Resp_Follow_Up record
       sequenceId
   * - port 0
     - 111:96
     - ref_id of the pending Pdelay_Req
   * - port 1, port 2
     - 191:0, 207:192
     - Pdelay_Resp and Pdelay_Resp_Follow_Up request body, ref_id
   * - port 3
     - 32 to 64
     - Pdelay_Req timer
   * - domain 0 to 3
     - all
     - owned by ``wc_sync``. Words 0 and 2 hold the origin, TLV fields and
       rate offset of one-step frames
   * - domain timer (224 + d)
     - 3:0, 7:4
     - slave port of the Sync and the Follow_Up timeout
   * - domain timer (224 + d)
     - 32 to 64, 72 to 104
     - Sync receipt timeout, Follow_Up timeout
   * - Sync ref_id (228 + d)
     - 207:192
     - ref_id of the newest Sync request of domain d
   * - relay bank (256 + {d, bank, w})
     - all
     - owned by ``wc_sync``, never read or written by ``wc_msg``
   * - second Follow_Up (384 + 4p + d)
     - 191:0, ref_id above
     - as port-domain word 1, for the second place
   * - Follow_Up TLV, place 0 (424 + 4p + d) and place 1 (464 + 4p + d)
     - 143:0
     - body ``tlv`` of the Follow_Up in port-domain word 1 or the second
       Follow_Up word (gmTimeBaseIndicator 15:0, lastGmPhaseChange 111:16,
       scaledLastGmFreqChange 143:112)

The arbiter grants one access a cycle, in this order: the write of a
read-modify-write (always the cycle after its read), the builder in mid-frame,
the sweep after its wait, the sequenceId reads of a one-step load, then the
builder starting a frame and ``wc_sync``'s context port taking turns, report
matching, requests, and the timer sequencer.
Among requests, the write of a buffered Sync ref_id comes last.
A read that keeps the next cycle for its write is held back when the builder
needs that cycle. ``ctx_ready`` is the grant, and read data follows one cycle
later with ``ctx_rsp_valid``.

Counter events
--------------

.. list-table::
   :header-rows: 1

   * - Event
     - kind, reason
     - messageType
   * - ``tlast`` taken
     - ``CNT_TX``, ``RSN_NONE``
     - of the frame's kind
   * - Sync or Pdelay request replaced, or Sync withdrawn by a newer Sync or
       because its port left the master role
     - ``CNT_DISCARD``, ``RSN_REPLACED``
     - of the request
   * - Sync withdrawn by ``cancel``
     - ``CNT_DISCARD``, ``RSN_SYNC_TIMEOUT``
     - Sync
   * - report without a record, refused Follow_Up
     - ``CNT_DISCARD``, ``RSN_NO_RECORD``
     - of the report, Follow_Up
   * - matched report of a Sync that the shim marked bad
     - ``CNT_DISCARD``, ``RSN_ONESTEP_MISMATCH``
     - Sync
   * - request of an unsupported kind, or for a port that is down
     - ``CNT_DISCARD``, ``RSN_TYPE`` or ``RSN_LINK_DOWN``
     - of the request

Flags cleared by a link down and frames dropped by the MAC are not counted
here. Every source holds its events until ``cnt_ready``, and a port starts its
next frame only after the count of its previous one has been taken.

Relay latency
-------------

One Sync request to nine idle master ports, with the MAC always ready, gives
the last ``tlast`` 58 cycles (129 ns) after the request is taken, against 135
cycles allowed to the core. The builder makes one Sync every four cycles into
both banks (three of them use the context RAM: the ref word, then the
read-modify-write of port-domain word 0), and each port streams as soon as its
slot is complete. This is measured by the ``msg_latency`` test.
