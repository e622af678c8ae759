Receive dispatch
================

``wc_rx_dispatch`` takes the gPTP frames that the ten ``wc_port_rx`` units
deliver, holds each one in the receive frame buffer, validates it and hands the
message to the unit that consumes it. It has three parts. The drain moves one
word per cycle from the port FIFOs into the buffer. The parser takes one
complete frame at a time, reads it back and builds the message in a single
output register. A small counter path reports what happened to every frame.
Path-trace entries of an Announce are streamed to ``wc_bmca`` by the drain as
they pass.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Description
   * - ``clk``, ``rst_n``
     - in
     - core clock and its asynchronous reset
   * - ``regs``
     - in
     - register image (``clock_identity``, ``cmlds_enable``, ``domain_enable``, ``domain_number``)
   * - ``port_up[NP]``
     - in
     - port is usable (see Unit interfaces, common signals)
   * - ``in_valid[NP]``, ``in_word[NP]``, ``in_ready[NP]``
     - in, in, out
     - read side of each port's receive FIFO (``wc_rx_word_t``)
   * - ``msg``
     - out
     - the output register (``wc_rx_msg_t``), shared by the three consumers
   * - ``sync_valid``, ``sync_ready``
     - out, in
     - Sync and Follow_Up to ``wc_sync``
   * - ``pdelay_valid``, ``pdelay_ready``
     - out, in
     - Pdelay_Req, Pdelay_Resp and Pdelay_Resp_Follow_Up to ``wc_pdelay``
   * - ``pdelay_hold``
     - in
     - ``wc_pdelay`` has started on the offered message, so the offer is kept
   * - ``bmca_valid``, ``bmca_ready``
     - out, in
     - Announce and Signaling to ``wc_bmca``
   * - ``pt_valid``, ``pt``
     - out
     - path-trace entries (``wc_pt_entry_t``), one per cycle at most, no back-pressure
   * - ``cnt_valid``, ``cnt``, ``cnt_ready``
     - out, out, in
     - counter events (``wc_cnt_evt_t``)
   * - ``irq_set``
     - out
     - one-cycle pulse on ``IRQ_RX_OVERFLOW``, the other causes stay low

Receive frame buffer
--------------------

Each port has two slots of twelve words. Slot ``s = 2p + h`` (port ``p``, half
``h``) keeps its even words in bank 0 and its odd words in bank 1, both at
address ``6s + w/2``. The banks are two ``wc_ram_1r1w`` of 128 words by 64
bits, and addresses 120 to 127 are unused. The parser reads one row of both
banks per cycle, so a whole slot takes six reads.

Words 0 to 10 of a message are stored in place, which keeps PTP messages of up
to 88 bytes whole. Word 11 is the trailer's place. Words 11 and later of a long
message are written there one after the other, so the drain can read back the
previous word when it realigns path-trace entries, and the trailer overwrites
the last of them. The parser uses no message byte past 79.

The trailer is stored as ``wc_rx_slot_trailer_t``. It is the trailer from
``wc_port_rx`` with three of the reserved bits filled in by the drain:

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - ``words_ok``
     - the number of data words equals ``ceil(byte_count / 8)``
   * - ``no_data``
     - the trailer came with no data word before it
   * - ``path_loop``
     - a path-trace entry of this Announce equals ``regs.clock_identity``

Drain
-----

Every cycle the drain grants one port whose FIFO has a word and whose word can
be taken. XGMII ports (``CFG.xgmii_ports``) are served before GMII ports, and
each group is served round-robin. The granted word is registered and written to
the buffer in the next cycle.

The first word of a frame needs a free slot. When both slots of a port are
occupied, the port is not granted and its FIFO fills. If that lasts,
``wc_port_rx`` cuts the frames that meet a full FIFO and marks them as
overflowed, and they are counted here as ``RSN_OVERFLOW``. The other words of a
frame are always taken. A slot becomes waiting when its trailer is written, and
is free again when its message is accepted or discarded.

The first word of an Announce also waits while the other slot of the same port
holds an Announce or Signaling frame that has not been accepted or discarded.
We do this because the path-trace stream carries no slot or domain tag, so
``wc_bmca`` can only pair a stream with the next Announce it gets from that
port. With this rule, the entries most recently streamed for a port always
belong to the Announce that ``wc_bmca`` is offered next from that port.

Path-trace stream
~~~~~~~~~~~~~~~~~

For a frame whose byte 0 holds messageType Announce and whose word 8 starts
with tlvType 0x0008 (byte 64), the drain takes ``N = lengthField / 8`` from
bytes 66 and 67, limited to 255. Entry ``e`` occupies bytes ``68 + 8e`` to
``75 + 8e``, so it is the low half of word ``8 + e`` followed by the high half
of word ``9 + e``. When word ``9 + e`` passes, the drain reads word ``8 + e``
back from the slot, forms the entry and compares it with
``regs.clock_identity``. Entries with ``e < N`` are handled as long as the frame
has the words, whether or not the frame is later discarded.

.. list-table::
   :header-rows: 1

   * - ``pt`` field
     - Value
   * - ``port``
     - receiving port
   * - ``index``
     - ``e``, from 0
   * - ``clock_identity``
     - the entry, byte 68 + 8e in bits 63:56
   * - ``last``
     - set on entry ``min(N, PT) - 1``, with ``PT = CFG.path_trace_entries``

Entries with ``e >= PT`` are compared but not streamed. Every entry of a port
is streamed before that frame's trailer is written, so the whole stream comes
before the message. A stream whose frame is then discarded is left without a
message, and the next stream of that port starts again at index 0. Note that
``pt`` is driven from the RAM read data through one 2:1 bank select, to stay
within the flip-flop allocation, so ``wc_bmca`` must register it before using
it.

Example: an Announce with 100 entries from a 1G port streams indices 0 to 99,
``last`` on 99, one entry about every 29 cycles as its words arrive. If entry 99
is our clockIdentity, the message carries ``path_loop = 1``.

Link down
~~~~~~~~~

While ``port_up[p]`` is low, the drain takes every word of port ``p`` and
drops it, and a slot being filled is freed at once. A frame whose trailer is
taken while the port is down, or whose first word was dropped, is counted as a
discard with ``RSN_LINK_DOWN`` and messageType 0xF, because its type may never
have been seen. Waiting and offered frames of the port are discarded by the
parser with ``RSN_LINK_DOWN`` and their own messageType (see below).

While the port is down and its FIFO is empty, the drain assumes a frame
boundary, which is correct after a reset of the receive half because its FIFO
is flushed. If the port comes back up in the middle of a frame after such a
gap, the rest of that frame is stored as a frame of its own. Its word count then
disagrees with its trailer, so it is discarded as ``RSN_TRUNCATED`` with
whatever type its first stored byte shows.

Parser
------

The parser picks a waiting slot, reads its six rows, builds the message in the
output register as the rows return, and validates it in the cycle after the
trailer row. Then it either discards the frame or offers the message. A frame
takes about nine cycles from pick to offer when no drain read is in the way (the
drain's path-trace reads have priority on the read ports).

Consumers
~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - messageType
     - Consumer
     - Minimum messageLength
   * - Sync (0x0)
     - ``wc_sync``
     - 44
   * - Follow_Up (0x8)
     - ``wc_sync``
     - 76
   * - Pdelay_Req (0x2), Pdelay_Resp (0x3), Pdelay_Resp_Follow_Up (0xA)
     - ``wc_pdelay``
     - 54
   * - Announce (0xB)
     - ``wc_bmca``
     - 64
   * - Signaling (0xC)
     - ``wc_bmca``
     - 44
   * - any other (Delay_Req, Delay_Resp, Management, unknown)
     - none
     - 

Validation order
~~~~~~~~~~~~~~~~

The rules are applied in this order and the first that fails gives the reason.
A frame that passes all of them is offered to its consumer.

.. list-table::
   :header-rows: 1

   * - Rule
     - Reason
   * - ``port_up`` of the receiving port is high when the parser decides
     - ``RSN_LINK_DOWN``
   * - trailer ``overflow`` is clear
     - ``RSN_OVERFLOW``
   * - trailer ``fcs_ok`` is set and ``rx_error`` is clear
     - ``RSN_FCS``
   * - trailer ``truncated`` is clear, the frame has at least one data word and ``words_ok`` holds
     - ``RSN_TRUNCATED``
   * - versionPTP (byte 1, bits 3:0) is 2. minorVersionPTP is not checked
     - ``RSN_HEADER``
   * - messageType has a consumer
     - ``RSN_TYPE``
   * - sdoId matches (see below)
     - ``RSN_HEADER``
   * - ``byte_count`` is at least messageLength
     - ``RSN_TRUNCATED``
   * - messageLength is at least the type's minimum, and an Announce path-trace TLV fits (see below)
     - ``RSN_LENGTH``
   * - the domain is accepted (see below)
     - ``RSN_DOMAIN``
   * - sourcePortIdentity.clockIdentity differs from ``regs.clock_identity``
     - ``RSN_OWN``

A frame shorter than its messageLength is refused before the length rules,
because those rules read words that a short frame may not have.

The path-trace TLV of an Announce is present when messageLength is at least
68 and bytes 64 and 65 hold 0x0008. It fits when its lengthField is a multiple
of 8 and ``68 + lengthField`` is at most messageLength.

sdoId and domain
~~~~~~~~~~~~~~~~

Peer delay is common to all domains, so the three Pdelay messages are never
checked against domain enable. Without this, a bridge with domain 0 disabled
and domains 1 to 3 enabled would discard every Pdelay message (they carry
domainNumber 0) and lose asCapable on every port, and with it every domain.
Pdelay messages are checked against the service chosen by ``regs.cmlds_enable``
instead:

.. list-table::
   :header-rows: 1

   * - Messages
     - majorSdoId
     - minorSdoId
     - domainNumber
     - ``msg.domain``
   * - Pdelay, ``cmlds_enable = 1`` (common mean link delay service, sdoId 0x200)
     - 0x2
     - 0
     - 0
     - 0
   * - Pdelay, ``cmlds_enable = 0`` (instance-specific peer delay)
     - 0x1
     - 0
     - 0
     - 0
   * - Sync, Follow_Up, Announce, Signaling
     - 0x1
     - 0
     - ``regs.domain_number[d]`` with ``regs.domain_enable[d]`` set
     - lowest such ``d < CFG.num_domains``

A wrong majorSdoId or minorSdoId gives ``RSN_HEADER``, and a wrong or unmapped
domainNumber gives ``RSN_DOMAIN``. As a consequence, Signaling sent under the
common mean link delay service (sdoId 0x200) is discarded.

Field offsets
~~~~~~~~~~~~~

Offsets are PTP message bytes, big-endian, and agree with the PTP dissector of
Wireshark.

.. list-table::
   :header-rows: 1

   * - Bytes
     - Field
     - ``msg`` field
   * - 0
     - majorSdoId (7:4), messageType (3:0)
     - ``major_sdo_id``, ``msg_type``
   * - 1
     - versionPTP (3:0)
     - checked only
   * - 2-3
     - messageLength
     - checked only
   * - 4
     - domainNumber
     - ``domain_number``, and ``domain`` from the map above
   * - 5
     - minorSdoId
     - checked only
   * - 6-7
     - flags
     - ``flags``
   * - 8-15
     - correctionField
     - ``correction``
   * - 20-29
     - sourcePortIdentity
     - ``source_port_id``
   * - 30-31
     - sequenceId
     - ``sequence_id``
   * - 33
     - logMessageInterval
     - ``log_interval``
   * -
     - trailer ``ts_count``, ``ts_lane``
     - ``rx_ts``, raw, converted by the consumer through the ALU

``msg.port`` is the receiving port. The body is read through one view per
consumer. Fields of a view that the message does not carry are zero, and so are
the view's reserved bits.

.. list-table::
   :header-rows: 1

   * - Message
     - View
     - Body fields
   * - Sync, Follow_Up
     - ``wc_body_sync_t``
     - ``origin`` 34-43. When messageLength is at least 76 and bytes 44-53 hold tlvType 0x0003, lengthField 28, organizationId 00-80-C2 and organizationSubType 1, ``tlv_present`` is set and ``rate_offset`` 54-57, ``gm_time_base_indicator`` 58-59, ``last_gm_phase_change`` 60-71 and ``scaled_last_gm_freq_change`` 72-75 are filled. Otherwise all four are zero
   * - Pdelay_Req, Pdelay_Resp, Pdelay_Resp_Follow_Up
     - ``wc_body_pdelay_t``
     - ``timestamp`` 34-43, ``requesting_port_id`` 44-53 (both reserved in Pdelay_Req and passed as received)
   * - Announce
     - ``wc_body_announce_t``
     - ``current_utc_offset`` 44-45, ``priority1`` 47, ``clock_quality`` 48-51, ``priority2`` 52, ``gm_identity`` 53-60, ``steps_removed`` 61-62, ``time_source`` 63. With a path-trace TLV, ``path_entries = min(lengthField / 8, PT)``, ``path_overflow`` when ``lengthField / 8 > PT``, and ``path_loop`` from the drain. Without one, all three are zero
   * - Signaling
     - raw
     - ``body[287:32]`` holds bytes 34 to 65 as received (targetPortIdentity and the first TLV), byte 34 in bits 287:280. Bytes past the frame's last word are undefined

Offer, withdrawal and order
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A valid message is offered by raising exactly one of ``sync_valid``,
``pdelay_valid`` and ``bmca_valid``, and ``msg`` stays unchanged while it is
offered. The slot is freed in the cycle the consumer's ready is seen high.

Unlike the rule in Unit interfaces, Handshakes, an offer can be withdrawn. After
at least four cycles without ready, the parser withdraws the offer when a frame
for another consumer is waiting (or a frame of a port that is down), unless the
consumer holds the offer. The frame stays in its slot, and that consumer is
marked as refusing. Its frames are passed over while other work waits, until
its ready is seen high or 64 cycles have passed, and then they are offered
again from the start. An offer is also withdrawn, at once, when ``port_up`` of
its port goes low, held or not. A consumer must therefore accept only in a
cycle where its valid is high, and must not count on a valid staying up unless
it holds the offer. Each frame is read and validated again whenever it is
offered again, so a register change in between applies to it.

Only ``wc_pdelay`` holds offers, with ``pdelay_hold``. It raises the hold in the
cycle after it starts a job on an offered Pdelay_Resp or Pdelay_Resp_Follow_Up
and lowers it in the cycle after the job ends, so the hold comes from a flop.
These jobs take their message only after RAM and ALU steps (a Pdelay_Resp in
the seventh offer cycle at the earliest), and would otherwise lose the offer in
the fifth whenever frames for the other consumers keep coming (peer delay
specification, Answer delay, which also gives the bound of a hold). While an
offer is held nothing else is offered, so frames for ``wc_sync`` and
``wc_bmca`` wait that much longer.

``wc_sync`` and ``wc_bmca`` hold nothing. The work that delays their take past
the fifth cycle (an ingress conversion, a context load, a busy BMCA sequencer)
goes on without the offer, and the frame is taken when it is offered again, in
the second offer cycle by ``wc_sync`` when the context port grants at once and
by the fourth by an idle ``wc_bmca``. The context port grant is the one wait of
``wc_sync`` that needs the offer (Known issues and open items).

The newer frame of a port is not taken while the older frame of the same port
waits for, or is offered to, the same consumer. Messages of one port to one
consumer are therefore never reordered. Messages of different ports, or to
different consumers, may pass each other.

Counter events
--------------

Every frame ends in exactly one counter event, except a frame that the port
unit drops whole while its FIFO is backed up, which is not counted:

.. list-table::
   :header-rows: 1

   * - Outcome
     - ``kind``
     - ``reason``
     - ``msg_type``
   * - accepted by its consumer
     - ``CNT_RX``
     - ``RSN_NONE``
     - messageType
   * - discarded by the parser
     - ``CNT_DISCARD``
     - from the validation order
     - messageType, or 0xF for a frame with no data word
   * - dropped by the drain while the port is down
     - ``CNT_DISCARD``
     - ``RSN_LINK_DOWN``
     - 0xF

Events wait in a one-entry register for ``cnt_ready``. While it is low the
parser holds its next event and stops, and a drain event waits in its own
register, so no event is lost however long ``cnt_ready`` stays low. Each
``RSN_OVERFLOW`` event also pulses ``irq_set[IRQ_RX_OVERFLOW]`` when it enters
the register.

Reset
-----

A core reset frees every slot and clears the drain, the parser and the counter
register. Frames in the buffer are lost without counter events. No word is
taken from a FIFO in the first cycle after reset, so a word offered then is
taken in the second cycle. Words already queued in the FIFOs are flushed by the
FIFOs themselves.

Verification
------------

The unit testbench (``dv/unit/rx_dispatch``) builds frames byte by byte,
predicts every message, counter event and path-trace entry from this page, and
drives the ten FIFO inputs at GMII and XGMII word rates or back to back. The
consumers and ``cnt_ready`` are throttled at random, and ``cnt_ready`` also
drops for bursts of up to 24 cycles. Assertions in the RTL check one valid at a
time, messages and counter events held while not taken, slot transitions and
address ranges.

.. list-table::
   :header-rows: 1

   * - Test
     - Covers
   * - ``dispatch_random``, ``dispatch_random_init``
     - all message types on all ports, every discard rule at random, random back-pressure, the second from random initial state
   * - ``dispatch_stall``
     - ``wc_sync`` stalled for 60,000 cycles while Pdelay and Announce of the other ports are all delivered
   * - ``dispatch_refusal``
     - a Sync offer held while nothing else waits, then withdrawn for a
       Pdelay frame of another port, with at most one Sync offer in between
   * - ``dispatch_discards``
     - every discard rule on every port, frames with no data word, overflow interrupts
   * - ``dispatch_domains``
     - domain numbers mapped to indices, with duplicates and disabled domains
   * - ``dispatch_pdelay_domain0_off``
     - domain 0 disabled and domains 1 to 3 enabled, Pdelay still delivered with domain 0
   * - ``dispatch_cmlds``
     - sdoId 0x200 and 0x100 under both settings of ``cmlds_enable``
   * - ``dispatch_path_trace``
     - 100 entries with a loop at entry 100, 128, 130 and 179 entries, back-to-back Announces while ``wc_bmca`` stalls
   * - ``dispatch_link_down``
     - held frames discarded at link down, frames dropped while down, link lost in mid-frame
   * - ``dispatch_reset``
     - core reset in mid-traffic, a frame in the first cycle after reset, random initial state
   * - ``dispatch_hold``
     - Syncs of ports 1 to 9 at the line rate with Pdelay frames of port 0. A
       Pdelay consumer that never takes sees its offer withdrawn, and one that
       holds every offer for 5 to 60 cycles sees none withdrawn and gets all 31

All twelve tests pass on the seeds in ``tests.list``. The random, reset, stall,
link-down, path-trace and discard tests also passed on 40 further seeds each,
and the testbench built and passed under Verilator, on the design before the
offer hold. Line and branch coverage
of the unit is measured by ``make coverage`` and given on the coverage page. In
``make synth``, which keeps every module's ports, the unit has 975 flip-flops
against its allocation of 1,000, with the RAM banks as macros.
