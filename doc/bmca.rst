Best master selection and neighbor detection
============================================

``wc_bmca`` decides the role of every port in every domain. It keeps one
priority vector per port and domain in the vector RAM, runs the best master
clock algorithm of IEEE 802.1AS-2020 (clause 10.3) for a domain whenever
something that could change its outcome happens, and asks ``wc_msg`` to send
Announce on master ports and Signaling with the gPTP-capable TLV on every
capable port. It also keeps the path trace of each domain and serves it to the
transmit streamer, and it decides per port and domain whether the neighbor runs
802.1AS in that domain.

Work is done by one sequencer that owns the vector RAM and does one job at a
time: a received message, a domain update, a receipt timeout or the
preparation of one transmit request. A domain update is one pipelined sweep
over the ports to select the grandmaster, then a second sweep that sets the
roles and writes back the info states. Flags that arrive faster than the
sequencer can take them (timer events, configuration changes) are held as
per-port-domain flags until their turn.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Use
   * - ``regs``
     - in
     - ``clock_identity``, ``domain_enable``, ``domain_number``, ``external_port_config``,
       the per-domain priority fields and ``time_source``
   * - ``port_up[NP]``, ``as_capable[NP]``
     - in
     - port usable, asCapableAcrossDomains from ``wc_pdelay``
   * - ``rx_valid``, ``rx``, ``rx_ready``
     - in, in, out
     - Announce and Signaling from ``wc_rx_dispatch``
   * - ``pt_valid``, ``pt``
     - in
     - path-trace entries from the drain
   * - ``pdcfg_*``
     - 
     - ``PDF_DESIRED_ROLE`` reads and writes
   * - ``tmr_valid``, ``tmr``
     - in
     - ``TMR_ANNOUNCE_TX``, ``TMR_SIGNALING_TX``, ``TMR_ANNOUNCE_RX_TIMEOUT`` and
       ``TMR_SIGNALING_RX_TIMEOUT`` events, the other kinds are ignored
   * - ``tmr_set_valid``, ``tmr_set``, ``tmr_set_ready``
     - out, out, in
     - restarts of the two receipt timeouts
   * - ``tx_valid``, ``tx``, ``tx_ready``
     - out, out, in
     - Announce and Signaling requests to ``wc_msg``
   * - ``tx_retry``, ``tx_room[NP]``
     - in
     - request handed back (with ``tx_ready``), ports that would take a request
   * - ``tx_hold[ND]``
     - out
     - the domain's Announces wait for its path (see Path trace), so ``wc_msg``
       hands back an Announce request of the domain that it has not picked
   * - ``sync_timeout[ND]``
     - in
     - pulse from ``wc_sync`` at a Sync receipt timeout of the domain's slave port
   * - ``pt_rd_valid``, ``pt_rd_domain``, ``pt_rd_beat``, ``pt_rd_ready``, ``pt_rd_data``
     - in, in, in, out, out
     - path-trace beats for the streamer, data one cycle after the transfer
   * - ``pt_len[ND]``, ``pt_busy[ND]``
     - out, in
     - path length advertised per domain, and an Announce of the domain held in
       a transmit slot
   * - ``port_role``, ``gm_change[ND]``, ``gm_self[ND]``
     - out
     - effective roles, grandmaster change pulse, this system is grandmaster
   * - ``cnt_*``, ``irq_set``
     - 
     - counter events, ``IRQ_ROLE_CHANGE``, ``IRQ_GM_CHANGE``, ``IRQ_NEIGHBOR``

Capability
----------

Port ``p`` is *capable* in domain ``d`` when all of these hold:

- ``port_up[p]`` and ``as_capable[p]`` are high,
- ``regs.domain_enable[d]`` is set,
- ``regs.domain_number[d]`` is 0, or the neighbor is gPTP-capable in ``d``
  (see Neighbor detection).

A port that is not capable in a domain has the disabled role there, whatever
the mode of the domain. Domain number 0 needs no gPTP-capable TLV, so a
domain-0 neighbor built to the 2011 edition of the standard, which never sends
one, keeps working. IEEE 802.1AS-2020 clause 11.2.2 makes asCapable of a port
in a domain true when asCapableAcrossDomains is true and either the neighbor is
gPTP-capable in that domain or the domain is domain 0 (sdoId 0x100). The
clause puts no condition on the version of the neighbor's peer delay messages,
so we apply the exemption in domain 0 whatever they look like. The standard's
own text was not available to us. The clause was read as two independent
implementations of the 2020 edition quote and apply it, and the rule here
agrees with both.

Priority vectors
----------------

A priority vector is compared as one unsigned number, made of these fields
from the most significant down, and the smaller vector is the better one:

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
   * - grandmaster priority1
     - 8
   * - grandmaster clockClass
     - 8
   * - grandmaster clockAccuracy
     - 8
   * - grandmaster offsetScaledLogVariance
     - 16
   * - grandmaster priority2
     - 8
   * - grandmasterIdentity
     - 64
   * - stepsRemoved
     - 16
   * - sourcePortIdentity (clockIdentity, then portNumber)
     - 80
   * - portNumber of the port that received it
     - 16

The first six fields are the root system identity. Port numbers are the port
index plus one. The vectors of a domain ``d`` are:

.. list-table::
   :header-rows: 1

   * - Vector
     - Value
   * - system ``S``
     - root from ``regs.priority1[d]``, ``clock_class[d]``, ``clock_accuracy[d]``,
       ``offset_scaled_log_variance[d]``, ``priority2[d]`` and ``regs.clock_identity``,
       stepsRemoved 0, sourcePortIdentity ``{clock_identity, 0}``, portNumber 0
   * - port ``R[p]``
     - the fields of the Announce stored for port ``p``, with portNumber ``p + 1``
   * - path ``G[p]``
     - ``R[p]`` with stepsRemoved plus one
   * - grandmaster ``GM``
     - the smallest of ``S`` and ``G[p]`` over the ports whose info is received and
       which are capable in ``d``
   * - master ``M[p]``
     - the root of ``GM``, stepsRemoved of ``GM``, sourcePortIdentity
       ``{clock_identity, p + 1}``, portNumber ``p + 1``

The slave port is the ``p`` whose ``G[p]`` is ``GM``. When ``GM`` is ``S``
there is no slave port and this system is the grandmaster. The stepsRemoved of
the system is that of ``GM``, so 0 as grandmaster and the slave's received
stepsRemoved plus one otherwise.

Info states
-----------

Each port and domain has one info state: *disabled*, *received* (``R[p]``
holds a vector from an Announce), *mine* (the port sends our own vector) or
*aged* (the received vector timed out). Only received vectors take part in the
selection. The state changes as follows.

.. list-table::
   :header-rows: 1

   * - Event
     - New state
   * - Announce accepted as superior (see below)
     - received
   * - Announce receipt timeout of a received port
     - aged, and the domain is updated
   * - ``sync_timeout[d]`` while the domain has a slave port
     - the slave port's info becomes aged, and the domain is updated
   * - domain update, port not capable
     - disabled
   * - domain update, port becomes master
     - mine

Domain update
-------------

An update of domain ``d`` in BMCA mode (``external_port_config[d]`` clear)
computes ``GM`` and then assigns:

.. list-table::
   :header-rows: 1

   * - Condition, first that holds
     - Role
   * - port not capable in ``d``
     - disabled
   * - the slave port
     - slave
   * - info received and ``R[p]`` better than ``M[p]``
     - passive
   * - otherwise
     - master

An update is queued for a domain by:

- an Announce accepted as superior,
- an Announce receipt timeout of a port whose info is received,
- ``sync_timeout[d]`` while the domain has a slave port,
- a change of capability of any port in the domain,
- any change of the register image fields listed under Ports, and a write of
  ``DESIRED_ROLE``.

Queued updates run one domain at a time, the domains taking turns. One update
takes at most 40 cycles at ten ports, and a change of roles shows on
``port_role`` at its end. After the last event that queues updates, the roles
of all four domains are settled within 200 cycles. Note that the port's own
capability is also applied combinationally: a port that stops being capable is
disabled in the cycle after, before its update runs.

At the end of an update, ``gm_change[d]`` and ``irq_set[IRQ_GM_CHANGE]`` pulse
for one cycle when the slave port (or the absence of one) differs from the
previous update of the domain, or when the slave port is the same and the
grandmasterIdentity behind it differs. A new clockIdentity of this system,
while it is grandmaster, gives no pulse, so configuring ``CLOCK_ID`` raises no
interrupt. The first update of a domain after reset, after it is enabled and
after a change of mode gives no pulse.
``irq_set[IRQ_ROLE_CHANGE]`` pulses in the cycle in which any bit of
``port_role`` changes. ``gm_self[d]`` is high while the domain is enabled and
has no slave port.

External port configuration
---------------------------

With ``external_port_config[d]`` set, the role of port ``p`` is its
``DESIRED_ROLE`` when the port is capable in ``d`` and disabled otherwise, one
cycle after any input changes. No selection runs. The slave port is the port
whose effective role is slave (the lowest one if several are set), and
``gm_change[d]`` pulses when it changes. Announces from the slave port are
stored without comparison and refresh the path trace, and Announces from other
ports are ignored, with no counter event beyond the received count of
dispatch. Announce receipt timeouts have no effect in
this mode.

Announce receive
----------------

An Announce from port ``p`` in domain ``d`` is checked in this order, and the
first rule that fails discards it with the reason given:

.. list-table::
   :header-rows: 1

   * - Rule
     - Reason
   * - sourcePortIdentity.clockIdentity is not ``regs.clock_identity``
     - ``RSN_OWN``
   * - ``path_loop`` is clear (no path-trace entry equals ``regs.clock_identity``)
     - ``RSN_LOOP``
   * - stepsRemoved is below 255
     - ``RSN_STEPS_REMOVED``
   * - port ``p`` is capable in ``d``
     - ``RSN_NOT_CAPABLE``

Dispatch already drops our own frames with ``RSN_OWN``, so the first rule only
catches a frame that reaches the unit some other way. An Announce that passes
is compared with the port's current
vector, which is ``R[p]`` when the info is received and ``M[p]`` otherwise.

.. list-table::
   :header-rows: 1

   * - Outcome
     - Condition
     - Action
   * - superior
     - the sourcePortIdentity equals that of the stored ``R[p]`` and any stored field
       differs, or the message vector is better than the current vector
     - store the vector, currentUtcOffset, timeSource and flags, info received,
       restart the Announce receipt timeout, queue an update
   * - repeated
     - the sourcePortIdentity and every stored field equal those stored
     - restart the Announce receipt timeout
   * - inferior
     - otherwise
     - none

A discarded Announce, and every Announce in a domain under external port
configuration, is taken in the cycle it is looked at. Any other Announce is
read against the stored vectors for two or three cycles and then taken in the
cycle whose outcome acts (store, timer restart, update, path refresh). Dispatch
may withdraw the offer meanwhile (Receive dispatch, Offer, withdrawal and
order). The steps before only read the vector RAM, so the decision then ends
without effect and the Announce is decided afresh when it is offered again.
A Signaling is likewise taken in the cycle its flags and timer are updated.

The Announce receipt timeout is ``TMR_ANNOUNCE_RX_TIMEOUT`` of the port and
domain in ``wc_msg``, ``regs.announce_receipt_timeout`` announce intervals.
When it fires on a port with received info, the info becomes aged, a discard
with reason ``RSN_ANNOUNCE_TIMEOUT`` and messageType Announce is counted and
the domain is updated.

Path trace
----------

The path-trace RAM is 256 words of 256 bits, in eight banks of 32 words. Four
banks are current (one per domain) and the others are free for incoming paths.
A bank holds the path in *beats*, the 64-bit words in which the streamer sends
it. Beat ``j`` of a path of ``M`` entries ``e[0..M-1]`` covers frame bytes
``80 + 8j`` to ``87 + 8j`` of the Announce:

.. list-table::
   :header-rows: 1

   * - Beat
     - Bits 63:48
     - Bits 47:0
   * - 0
     - lengthField ``8M``
     - ``e[0]`` bits 63:16
   * - ``0 < j < M``
     - ``e[j-1]`` bits 15:0
     - ``e[j]`` bits 63:16
   * - ``M`` (2 bytes sent)
     - ``e[M-1]`` bits 15:0
     - zero

Beat ``j`` sits in lane ``j mod 4`` (bits ``64(j mod 4) + 63`` down to
``64(j mod 4)``) of word ``32b + j / 4`` for bank ``b``. Beat ``M`` and the
lengthField are made at read time, so a bank holds up to 128 beats.

The drain's stream of a port is kept only when the port is the slave port of
some domain at the time the first entry (index 0) arrives, and only one stream
is kept at a time: a stream that starts while another is being written is
dropped. A kept stream is written into a free bank, and the unit appends
``regs.clock_identity`` after its last entry. When that port's Announce is then
accepted in a domain where the port is still the slave port (superior or
repeated), it refreshes the domain's path:

.. list-table::
   :header-rows: 1

   * - Received path (``path_entries``, ``path_overflow``)
     - New path of the domain
   * - no path-trace TLV (0)
     - ``regs.clock_identity`` alone
   * - 1 to 127 entries, and the kept stream came from this port with exactly that many entries
     - the received entries followed by ``regs.clock_identity`` (``M`` up to 128)
   * - 128 entries or more (more than 8 in the small build)
     - none: Announce is sent without the path-trace TLV
   * - otherwise (stream dropped or cut)
     - unchanged

A path of 128 entries or more cannot be extended within the 128 entries of a
bank. This capacity limit lies below the frame limit of 179 entries, and the
domain then sends Announce without the path-trace TLV, as IEEE 1588-2019 does
for a path-trace TLV that would not fit. Loop detection still covers every
received entry, because the drain compares all of them.

Note that the stream carries no domain, so a kept stream is matched to its
Announce by port and entry count only. When one port is the slave port of two
domains and the second domain's Announce is streamed before the first one is
taken (back to back at 10G while the sequencer is busy with an update), the
second stream replaces the first. If both paths have the same length, the
first domain then takes the second domain's path for one Announce interval,
and the second domain keeps its old path until its next Announce. A domain
tag in the drain's stream would remove this case.

As grandmaster the path is ``regs.clock_identity`` alone. When the slave port
of a domain changes to another port, the domain's path waits: master ports
send no Announce until an Announce from the new slave port has refreshed the
path. A change of path is applied only while no Announce of the domain is in a
transmit slot (``pt_busy[d]`` low) or held as a request for ``wc_msg``, so a
frame is built and sent with one path and one length. A frame that ``wc_msg``
had already picked before the slave change goes out with the vector and path
from before it, because a picked frame is never withdrawn.

After any change of the slave port, to another port or to none, the domain also
waits until the streamer's view has taken the new path. ``tx_hold[d]`` is high
while the domain waits or changes mode, as the sequencer sees it. It also takes
in the slave event, so it rises in the cycle in which the sequencer's slave
port of the domain changes, in a BMCA domain one cycle before ``port_role``
shows the change. In an external domain that is the cycle after the
``DESIRED_ROLE`` write or capability change that moves the slave port, the same
cycle in which ``port_role`` changes. An Announce request that is being
prepared when the domain starts to wait is not handed to ``wc_msg``. One that
``wc_msg`` holds but has not picked is handed back (``tx_ready`` with
``tx_retry``), and the flag that this sets again is dropped while the domain
waits. In both cases the sequenceId is taken back, so the port's next Announce
carries it with the new vector and path. For example, when B's Announce moves
the slave port from port 0 to port 9 while an Announce of A waits in ``wc_msg``
for port 3, that request is handed back, and no Announce of the domain is
requested until B's next Announce has refreshed the path. An Announce of A
already in a slot of port 3 leaves first, and the path changes after it.

``pt_len[d]`` is ``M`` of the applied path, or 0 for an Announce without the
TLV. ``wc_msg`` reads beat ``j`` of domain ``d`` with ``pt_rd_*``, and the data
is on ``pt_rd_data`` in the next cycle. Writes of kept streams go first, so a
read waits at most one cycle in four while a stream is written.

Announce transmit
-----------------

A ``TMR_ANNOUNCE_TX`` event of port ``p`` and domain ``d`` asks for an
Announce when the port's role is master and the domain's path is not waiting.
Requests are held as one flag per port and domain, so a second event before the
first request is sent gives one request. They are sent lowest domain first,
then lowest port, one at a time, a port's Signaling before its Announce. A
flag waits while ``tx_room`` of its port is low, and the flags of other ports
go ahead of it. A request that ``wc_msg`` hands back (``tx_retry``) sets its
flag again, and its sequenceId is taken back before any other request is
prepared, so the frame that finally leaves carries the sequenceId it was given
first. A second event of the same port, domain and kind that arrives while the
request is out merges with the handed-back one. The request has ``port_mask`` with bit ``p``, ``kind`` =
``TXK_ANNOUNCE``, ``ref_id`` = the sequenceId (one counter per port and
domain, from 0, plus one per request) and a ``wc_tx_body_announce_t``:

.. list-table::
   :header-rows: 1

   * - Field
     - Grandmaster
     - With a slave port
   * - ``flags``
     - 0x0008 (ptpTimescale)
     - received flags, bits 5:0 only
   * - ``current_utc_offset``
     - 0
     - received
   * - ``priority1`` to ``gm_identity``
     - from ``S``
     - received
   * - ``steps_removed``
     - 0
     - received plus one
   * - ``time_source``
     - ``regs.time_source[d]``
     - received

Signaling and neighbor detection
--------------------------------

Neighbor detection runs on every port that is up, in every enabled domain,
whether or not the port is asCapableAcrossDomains. This follows the
gPTP-capable transmit and receive state machines of IEEE 802.1AS-2020 (clause
10.4), which are enabled by the port being operational and enabled, not by
asCapable. As with clause 11.2.2, that reading comes from an independent
implementation of the 2020 edition, not from the standard's text. It means that a
neighbor that sends nothing at all is detected and counted like one that
answers peer delay without the TLV. We say below that port ``p`` *can signal*
in domain ``d`` when ``port_up[p]`` and ``domain_enable[d]`` hold.

A ``TMR_SIGNALING_TX`` event of port ``p`` and domain ``d`` asks for a
Signaling message when the port can signal in the domain, whatever its role,
and it is held as a flag in the same way. The request has ``kind`` =
``TXK_SIGNALING``, ``ref_id`` = the Signaling sequenceId of the port and
domain, and a zero body.

A received Signaling message carries the gPTP-capable TLV when bytes 44 to 53
hold tlvType 0x8000, lengthField 12, organizationId 00-80-C2 and
organizationSubType 4. It is then accepted with no counter event of its own
(dispatch has counted it as received), the neighbor of port
``p`` becomes gPTP-capable in ``d``, and the Signaling receipt timeout of the
port and domain is restarted. Any other Signaling message is discarded with
``RSN_TYPE``, and a Signaling message on a port without ``port_up`` is
discarded with ``RSN_NOT_CAPABLE``.

The receipt timeout is ``TMR_SIGNALING_RX_TIMEOUT`` in ``wc_msg``,
``regs.gptp_capable_receipt_timeout`` of our own signaling intervals of the
port and domain. It is also started when a port and domain start being able to
signal (the port comes up, or the domain is enabled). When it fires, the
neighbor stops being gPTP-capable in the domain, a discard with reason
``RSN_NEIGHBOR_TIMEOUT`` and messageType Signaling is counted, and
``IRQ_NEIGHBOR`` is raised. A timeout that fires while the port and domain
cannot signal is ignored, with no count and no interrupt. ``IRQ_NEIGHBOR`` is
also raised when a neighbor becomes gPTP-capable. The flag is cleared without
an event when the port goes down or the domain is disabled.

Two kinds of neighbor keep a port disabled in a domain other than number 0,
and each is counted once per domain and interrupts once, one receipt timeout
after the port comes up:

.. list-table::
   :header-rows: 1

   * - Neighbor
     - asCapableAcrossDomains
     - Role in domain number 0
     - Role in other domains
   * - answers peer delay, sends no gPTP-capable TLV
     - true
     - by the BMCA
     - disabled
   * - sends nothing
     - false
     - disabled
     - disabled

Counter events
--------------

Dispatch has already counted every Announce and Signaling message it hands
over as received, so the unit gives a ``CNT_DISCARD`` event (with the reasons
above) only for a message it discards, and one event per receipt timeout. An
accepted message gives no event here, to avoid counting it twice. Timeout events wait as flags, so none is lost while
``cnt_ready`` is low.

Reset and start-up
------------------

After reset the unit writes every word of the vector RAM with zero (info
disabled, sequenceIds 0) in 64 cycles, and takes no message, request or
register access until it is done. Every role is disabled, no domain has a slave
port, the neighbor flags are clear and every path is ``regs.clock_identity``
alone. Every domain is then updated once.

Vector RAM
----------

.. list-table::
   :header-rows: 1

   * - Word
     - Contents
   * - ``16d + p``, ``p < NP``
     - ``R[p]`` of domain ``d`` (root 111:0, stepsRemoved 127:112,
       sourcePortIdentity 207:128), currentUtcOffset 223:208, timeSource 231:224,
       flags 247:232, info state 249:248 (0 disabled, 1 received, 2 mine, 3 aged)
   * - ``16d + 12``
     - Announce sequenceIds, port ``p`` in bits ``16p + 15`` to ``16p``
   * - ``16d + 13``
     - Signaling sequenceIds, same layout
   * - ``16d + 15``
     - grandmasterIdentity of the last update (63:0)

Verification
------------

The unit testbench (``dv/unit/bmca``) holds a model of this page written
from the standard's rules: the vectors, the comparison, the selection and role
assignment, the info states, the path-trace refresh rule and the neighbor
flags. It drives Announce and Signaling offers as dispatch does (some of them
withdrawn and offered again), the drain's path-trace stream, timer events,
``sync_timeout`` and register changes, throttles ``cnt_ready``,
``tmr_set_ready`` and ``tx_ready`` at random, and after each step lets the unit
settle and compares roles, ``gm_self``, grandmaster change pulses,
``IRQ_NEIGHBOR`` pulses, the path of
every domain read beat by beat through ``pt_rd_*``, counter events, timer
restarts and transmit requests with the model. A monitor checks
``IRQ_ROLE_CHANGE`` against ``port_role`` in every cycle. The model assumes the
spacing of a real network: Announces of one port are far apart compared to a
domain update, and the first update of each domain after reset comes before
traffic, except in the test that offers a message in the first cycle after
reset.

.. list-table::
   :header-rows: 1

   * - Test
     - Covers
   * - ``bmca_compare``
     - each vector field deciding between two grandmasters, the receiving port
       number as the last tie-break, a grandmaster worse than this system
   * - ``bmca_roles``
     - several grandmasters, slave, passive and master ports in four domains,
       superior information from the slave port, repeated and inferior Announces
   * - ``bmca_timeout``
     - Announce receipt timeout of the slave port and of ports without received
       information, Sync receipt timeout with and without a slave port
   * - ``bmca_discard``
     - own Announce, path loop, stepsRemoved 254, 255 and 300, port not asCapable,
       neighbor not gPTP-capable, an offer withdrawn in mid-decision
   * - ``bmca_path``
     - refresh rule after a slave change, 100, 127, 128 and 180 entries, no TLV,
       a change held off by ``pt_busy``, one slave port in two domains
   * - ``bmca_path_change``
     - a better grandmaster's first Announce from 68 cycles before to 169 after
       the Announce ticks of every master port, some runs with an Announce held
       in a slot across the change or with the grandmaster lost instead, and the
       same with the slave port moved by ``DESIRED_ROLE``. Every Announce request
       carries the path of its own grandmaster, and none of the new grandmaster
       comes before the refresh
   * - ``bmca_streams``
     - path-trace streams of two slave ports interleaved entry by entry: the
       first is kept and the second port's domain waits for its next Announce
   * - ``bmca_neighbor``
     - silent neighbors, gPTP-capable TLV received and timed out, a Signaling
       without the TLV, a port that is not asCapable, Signaling requests
   * - ``bmca_tx``
     - Announce requests as grandmaster and behind a slave port, with
       back-pressure on ``tx_ready``
   * - ``bmca_hold``
     - an Announce request of the old grandmaster held by the message engine
       while a better grandmaster's Announce moves the slave port, and the same
       with the slave port moved by ``DESIRED_ROLE``. ``tx_hold`` rises in the
       cycle in which the slave port changes, stays high until the refresh, the
       request is handed back and not asked for again, and the next Announce
       has the new vector, the new path and the sequenceId taken back
   * - ``bmca_retry``, ``bmca_retry_small``
     - requests handed back at random and ports without room at random, twice
       over every port and domain so that the sequenceIds are checked, then one
       port without room for 4,000 cycles while the others are served
   * - ``bmca_ext_roles``
     - external port configuration beside BMCA domains, Announces of the
       external slave port, mode changes both ways
   * - ``bmca_config``
     - priority and clockClass writes, a domain disabled and enabled at run
       time, a new clockIdentity
   * - ``bmca_numbers``, ``bmca_numbers_small``
     - the domain numbers of domains 0 and 1 swapped in one register write,
       and swapped back
   * - ``bmca_quiet``
     - Signaling receipt timeouts on a port that is down and in a disabled
       domain, then on a capable port
   * - ``bmca_silent``
     - silent neighbors on a port that lost asCapable and on a port that came
       up without it, Signaling requests there, and a gPTP-capable TLV that
       arrives before asCapable
   * - ``bmca_reset``
     - core reset in mid-update six times, a message and a role write waiting
       in the first cycle after reset
   * - ``bmca_withdraw``
     - Announces withdrawn in each step of their decision and after waiting
       behind a held counter event, a Signaling withdrawn the same way, and
       random Announces withdrawn after one to six cycles, each offered again 1
       to 64 cycles later, some with a Signaling of another port taken in
       between. Each message acts once: one timer restart, one path refresh,
       and one counter event for a message that is discarded
   * - ``bmca_random``, ``bmca_small``, ``bmca_small_path``
     - random steps against the model, and the two-port, two-domain build

Every test runs from random initial state. The Announce and Signaling frames
themselves are checked byte for byte in the message engine's testbench
(``msg_bmca``), against a model of the layouts above with paths of 0 to 128
entries, and every one of those frames is also decoded by tshark with its
messageLength, sequenceId, stepsRemoved, path-trace lengthField and
gPTP-capable interval checked. A synthesis of the unit alone gives 1,464 flip-flops against its
allocation of 1,500. The synthesis estimate meets the 2.222 ns clock with 0 to
48 ps to spare across the runs made (14 ps in the last one); the longest paths
are the 224-bit vector comparisons from the vector RAM's read data into the
decision registers and the sequenceId increment into the vector RAM's write
data. No layout has been run.
