Peer delay
==========

``wc_pdelay`` measures the link on every port with the peer delay mechanism of
IEEE Std 802.1AS-2020, Timing and Synchronization for Time-Sensitive
Applications. Each port runs an initiator (the MDPdelayReq state machine,
clause 11.2.19) and a responder (the MDPdelayResp state machine). The unit
implements the common mean link delay service, so one measurement per port
serves all four domains. Its messages use domain 0, and ``wc_msg`` gives them
majorSdoId 0x2 while ``regs.cmlds_enable`` is set and 0x1 otherwise.

The results of a port are its meanLinkDelay, its neighborRateRatio and
asCapableAcrossDomains. The relay reads the first two through the lookup port,
and ``as_capable[p]`` carries the third to the other units.

How it works
------------

All per-port state that is wider than a few bits sits in the pdelay RAM
(128 x 64, twelve words per port). Flops hold, per port, the exchange state,
``as_capable``, the rate and window valid bits and a few flags.

One sequencer serves all ports. It runs short jobs: a received message, a
transmit report, an interval tick, the reset of a port's counters, or one step
of a computation. A job reads and writes its port's words and hands operations
to the ALU, but it never waits for a result. Every ALU operation carries its
port and step in the tag. The response is written back to the port's words,
and the last response of a group queues the next computation step of that
port. The arithmetic of ten ports can therefore be in flight together, and a
burst of messages on all ports is absorbed by the held input of
``wc_rx_dispatch`` and by the per-port tick and step flags.

The RAM has one port. ALU results are written first, then lookups read, then
the sequencer runs. A job step that needs the RAM waits for a free cycle.

A received message stays on ``rx`` while its job runs, and the job reads it
there. The receive dispatch can withdraw an offer that has waited four cycles
(Receive dispatch, Offer, withdrawal and order), and a job can easily wait that
long for the RAM or the transmit register. So a job takes its message (raises
``rx_ready``) in the step whose effects must not happen twice. The steps
before it only read the RAM or write words that nothing uses until the message
has been taken, and a second run writes them again. When ``rx_valid`` falls before that step, the job ends at once
without effect, and the message runs as a new job when it is offered again. For
example, a Pdelay_Req is taken in the step that asks for its Pdelay_Resp, so it
is answered once however often it is offered. Jobs on a Pdelay_Resp or
Pdelay_Resp_Follow_Up also hold their offer, and what the withdrawals cost in
time is described under Answer delay.

Stored times keep the low 17 bits of the seconds. Every difference we take is
between two times of the same clock less than 2^15 s apart. When the two
operands straddle a wrap of the stored seconds (one in the top quarter of the
range and one in the bottom quarter), the later one is given bit 17 before it
goes to the ALU.

Timestamps
----------

Raw timestamps are converted with ``ALU_CONV``. The conversion adds the port's
latency register, so every value below is already corrected for it.

.. list-table::
   :header-rows: 1

   * - Name
     - Source
     - Value used
   * - t1
     - report of our Pdelay_Req (``rpt.tx_ts``)
     - LocalClock time plus ``regs.egress_latency[p]``
   * - t2
     - requestReceiptTimestamp of the Pdelay_Resp
     - t2c = requestReceiptTimestamp + correctionField of the Pdelay_Resp
   * - t3
     - responseOriginTimestamp of the Pdelay_Resp_Follow_Up
     - t3c = responseOriginTimestamp + correctionField of the Pdelay_Resp_Follow_Up
   * - t4
     - receive timestamp of the Pdelay_Resp (``rx.rx_ts``)
     - LocalClock time plus ``regs.ingress_latency[p]``

The corrections are added with ``ALU_TSUM`` as full durations, so a responder
that carries the fractional nanoseconds in correctionField (as 802.1AS
two-step responders do) and one that carries a larger correction are both
handled. A correction of 4 s or more is not checked for.

Equations
---------

All durations are signed nanoseconds x 2^16. Rates are (ratio - 1) x 2^41 in
32 bits (``wc_rate_t``).

neighborRateRatio uses a window of one exchange. Exchange n is compared with
the last valid exchange before it, k, whose t3c and t4 are kept in the RAM:

.. code-block:: none

   num   = t3c(n) - t3c(k)
   den   = t4(n)  - t4(k)
   rate  = ((num - den) x 2^41) / den          truncated toward zero

The division is ``ALU_DIV``. The result is valid when the divider reports no
overflow and the quotient fits in 32 signed bits, which is a ratio within
2^-10 (976 ppm) of one. A difference ``num - den`` too wide to be shifted
(more than 54 bits) also gives an invalid rate. When there is no earlier
exchange in the window, no rate is computed.

The rate used below is the new rate if it is valid, and otherwise the last
published rate (zero, that is a ratio of one, after the port comes up). The
published rate (the lookup's ``neighbor_rate_ratio``) changes only to a valid
new rate. The rate valid bit takes the validity of every newly computed rate
and is kept when no rate was computed.

meanLinkDelay follows computePropTime of the MDPdelayReq state machine:

.. code-block:: none

   d41  = t4 - t1
   d32  = t3c - t2c
   prod = (d41 x rate + 2^40) >> 41            ALU_MUL, shift 41
   meanLinkDelay = floor((d41 - d32 + prod) / 2)

The halving is an arithmetic shift, which rounds toward minus infinity by at
most 2^-16 ns. meanLinkDelay is published for every completed exchange,
whether or not it passes the threshold.

For example, with a rate of +50 ppm (rate = 109,951,163), d41 = 3,000 ns and
d32 = 2,400 ns, prod is 0.15 ns and meanLinkDelay is 300.075 ns.

Matching responses
------------------

A port has at most one outstanding Pdelay_Req. Its sequenceId is the one
``wc_msg`` reports for it, and the exchange waits for that report before it
takes a response. This port's portIdentity is ``regs.clock_identity`` with
portNumber p + 1.

.. list-table::
   :header-rows: 1

   * - Input
     - Taken when
     - Otherwise
   * - report of our Pdelay_Req
     - its ``ref_id`` names this port's latest request and the exchange waits
       for it. ``dropped`` makes the exchange lost
     - ignored
   * - Pdelay_Resp
     - requestingPortIdentity is this port, the sequenceId is the outstanding
       one, and the exchange waits for its first response. The responder's
       sourcePortIdentity is kept
     - a second such response is a multiple response (below). Anything else is
       discarded with ``RSN_PDELAY_MISMATCH``
   * - Pdelay_Resp_Follow_Up
     - as for Pdelay_Resp, after the first response, and sourcePortIdentity
       equal to that of the response taken
     - discarded with ``RSN_PDELAY_MULTIPLE`` if it matches an invalidated
       exchange, else ``RSN_PDELAY_MISMATCH``. The exchange keeps waiting

A discarded message does not end the exchange. An exchange is valid once its
Pdelay_Resp_Follow_Up is taken, and its computation then runs. Messages and
reports that arrive while their port is down are dropped without a count.

asCapableAcrossDomains
----------------------

The unit follows the MDPdelayReq state machine with two counters of
consecutive events, lost responses and faults. A register value is the number
of events above which the port stops being asCapable, as the standard defines
allowedLostResponses and allowedFaults. With ``allowed_faults`` = 0 a single
fault clears it.

At the end of each valid exchange:

* the lost response count is cleared;
* the exchange is good when meanLinkDelay <= ``regs.mean_link_delay_threshold``
  x 2^16 and the rate valid bit is set. A good exchange sets ``as_capable`` and
  clears the fault count;
* any other exchange is a fault. The fault count is incremented, and when it
  exceeds ``regs.allowed_faults`` the port's ``as_capable`` is cleared and the
  count starts again from zero. Until then ``as_capable`` is unchanged.

At each ``TMR_PDELAY_TX`` tick the previous exchange is closed. It is lost when
its Pdelay_Req was sent but it is not valid, which includes a dropped
Pdelay_Req, a missing or mismatched response and an invalidated exchange. A
lost exchange increments the lost count (saturating at 255) and is counted with
``RSN_PDELAY_LOST`` and messageType Pdelay_Resp, except an invalidated exchange,
which was counted when its second response arrived. When the lost count exceeds
``regs.allowed_lost_responses``, ``as_capable`` is cleared and the rate window
restarts, so two valid exchanges are needed before a new rate.

The first valid exchange after the port comes up has no rate, so
``as_capable`` rises at the second. A tick that arrives while the computation
of its port runs waits for it, and ticks of a port that is down are ignored.

Multiple responses
------------------

A second Pdelay_Resp that matches the outstanding request, from the same or a
different sourcePortIdentity, invalidates the exchange and is counted with
``RSN_PDELAY_MULTIPLE``. It does so until the next tick, whatever state the
exchange is in. If the computation is still running, it is abandoned and the
rate window restarts. If it has already finished, its published results stand,
but the exchange still counts as lost and as a multiple-response exchange at
the next tick.

Consecutive multiple-response exchanges are counted at the ticks, and a lost
or valid exchange clears the count. At the third, the port clears
``as_capable`` and its rate window, pulses ``irq_set[IRQ_PDELAY_MULTIPLE]``,
and sends no Pdelay_Req for ``regs.pdelay_holdoff_intervals`` intervals,
counting the tick at which it stops. With a value H it sends again at the
H-th tick after the stop. With H = 0 it does not stop.

Link down
---------

When ``port_up[p]`` falls, the exchange, ``as_capable``, the rate valid bit,
the rate window and a pending responder answer are cleared in the next cycle.
A job of that port that is running ends without effect, and ALU results of that
port that are still in flight are dropped. While such results are in flight the
sequencer issues no new ALU operation, which takes at most one division. The
port's counters, holdoff and published rate are reset before it takes its
next tick. Reports and messages of the old exchange are ignored or counted as
mismatches, because the exchange state no longer matches them.

Responder
---------

Every Pdelay_Req on a port that is up is answered, two-step. The receive
timestamp is converted (t2, with ``regs.ingress_latency[p]``) and a
``TXK_PDELAY_RESP`` is requested with t2 as seconds and nanoseconds, the
fractional nanoseconds of t2 in ``correction_frac``, and the requester's
sourcePortIdentity and sequenceId. The report of that Pdelay_Resp gives t3,
converted with ``regs.egress_latency[p]``, and a ``TXK_PDELAY_RESP_FUP`` follows
with t3 in the same form. A report with ``dropped`` set gets no follow-up.

Only the latest Pdelay_Req of a port is remembered, with its sequenceId. The
responder then waits for a report of a Pdelay_Resp with that sequenceId, and
reports with any other sequenceId are ignored, whether ``dropped`` is set or
not. The first matching report ends the wait.

If a second Pdelay_Req arrives before the report of the first Pdelay_Resp, the
first request is replaced and gets no follow-up. For example, with requests of
sequenceId 7 and 8 back to back, the report of Pdelay_Resp 7 is ignored and the
report of Pdelay_Resp 8 brings its Pdelay_Resp_Follow_Up. When the second
request repeats sequenceId 7, the two reports cannot be told apart. The first
one then answers the second request with its t3, and the later one is ignored.

The request is taken in the cycle its Pdelay_Resp is asked for, in which its
requestingPortIdentity port number and sequenceId are also stored. The next
step stores the requester's clockIdentity from the held Pdelay_Resp body.

The transmit request register is shared by both sides. While a responder
message waits for its conversion, the register is reserved and other requests
wait.

Transmit requests have ``port_mask`` with one bit set, ``domain`` 0 and
``ref_id`` = {11'b0, request parity, port}.

Answer delay
------------

A Pdelay_Req that is offered while the unit is free is taken within the first
four cycles of the offer, and its Pdelay_Resp is asked for in that cycle.
Otherwise it waits while the sequencer, the transmit register or the ALU
request register holds other work. Each port brings a fixed amount of such
work in an interval (one exchange and one answer), so the wait is bounded. The
testbench derives the bound for the environment of ``pdelay_req_bound``. There
every offer that is not taken is withdrawn in its fifth cycle and offered again
up to 64 cycles later, ``wc_msg`` takes each request in its 64th cycle, the ALU
grants each request in its eighth cycle and none while our division runs, and
lookups keep the RAM busy two cycles in three. The bound is then 38,058 cycles
from the first cycle the frame could be offered to its take, and 38,210 cycles
to the acceptance of its Pdelay_Resp. We charge every piece of work with its
longest waits and one retry period, so the bound is loose. Ten requests that
arrive together at random points of the ports' own exchanges waited at most
2,708 cycles for the take and 2,787 for the answer (seeds 1 and 2), and at most
3,199 cycles for the take on six further seeds run outside the list. Most of
that is the transmit register, through which some thirty requests pass one at a
time. Both figures are far below the 2^20 cycles within which a timestamp must
be converted. Note that neither ``wc_msg`` nor the ALU specifies how long a
request of ours may wait, so the 64 and 8 cycles are our assumptions. In the
chip the dispatch can also take longer than the testbench to offer a withdrawn
frame again, because frames of other ports that wait are offered first, and
that lengthens the retry period of the bound.

The bound assumes that the responses of the port are taken. A matching
Pdelay_Resp is taken in step 4 of its job, because steps 1 and 2 write the RAM
and step 4 waits until the ALU has taken the t4 conversion of step 3. That is
the seventh cycle of an offer at the earliest, and about the twentieth with the
waits above, while the receive dispatch may withdraw an offer in its fifth
cycle whenever a frame for another consumer waits. Without more, a steady
stream of such frames kept the response from being taken, and the Pdelay
messages of its port behind it waited too.

We therefore hold the offer. ``rx_hold`` is a flop that is high from the cycle
after a Pdelay_Resp or Pdelay_Resp_Follow_Up job starts to the cycle after it
ends, and the dispatch does not withdraw a held offer while the port is up
(Receive dispatch, Offer, withdrawal and order). A job that starts in the first
four cycles of its offer therefore reaches its take or its discard. One that
starts later, because the sequencer was busy, can still lose its offer, and it
runs again when the message comes back. A Pdelay_Req job holds nothing,
because its take waits for the transmit register and so for ``wc_msg``.

An assertion checks that a hold lasts at most 512 cycles. The three RAM steps
wait behind at most 15 result writes and the lookups (24 cycles), and the two
ALU loads behind a fence and up to three divisions (108 cycles) and two grants,
which makes 260 cycles with a grant within 64. The dispatch offers nothing else
while an offer is held, so a hold delays the messages of ``wc_sync`` and
``wc_bmca`` by its length.

.. list-table::
   :header-rows: 1

   * - Test
     - Other traffic
     - Pdelay_Resp offers
     - Resp taken
     - Req taken
     - Req answered
   * - ``pdelay_dispatch_burst``
     - twelve Syncs per port on ports 1 to 9 at the line rate
     - 1
     - 114
     - 157
     - 166
   * - ``pdelay_dispatch_wire``
     - minimum Syncs on ports 1 to 9 at the line rate, 40,000 cycles
     - 1
     - 33
     - 118
     - 127

Times are in cycles from the end of each frame, from ``make test``. The bound
for the burst is 3,745 cycles. Before the hold the burst kept the response for
380 cycles, and the steady stream kept it for as long as the stream lasted.
The longest hold seen in the unit tests was 70 cycles (``pdelay_req_bound``,
seed 1). In ``pdelay_resp_starve`` the hold kept offers in 202 cycles in which
the testbench would have withdrawn them, and 7 response offers were still
withdrawn before their job started.

Lookups
-------

A lookup takes the port number and returns, three or more cycles later and for
one cycle, the published meanLinkDelay and rate of that port, with ``valid``
equal to ``as_capable[p]``. One lookup is served at a time. The values read are
those in the RAM at that moment, so a lookup made while a computation runs can
see the new rate with the old meanLinkDelay.

Registers
---------

.. list-table::
   :header-rows: 1

   * - Field
     - Use
   * - ``clock_identity``
     - this port's requestingPortIdentity check
   * - ``ingress_latency[p]``, ``egress_latency[p]``
     - added to receive and transmit timestamps
   * - ``mean_link_delay_threshold``
     - meanLinkDelay threshold, in ns
   * - ``allowed_lost_responses``
     - lost exchanges tolerated
   * - ``allowed_faults``
     - faults tolerated
   * - ``pdelay_holdoff_intervals``
     - intervals without Pdelay_Req after three multiple-response exchanges

Registers are read when they are used, so a change applies to the next
exchange.

Counters and interrupts
-----------------------

.. list-table::
   :header-rows: 1

   * - Event
     - Counter event (kind ``CNT_DISCARD``)
     - Interrupt
   * - response or follow-up that does not match
     - ``RSN_PDELAY_MISMATCH``, type of the message
     - 
   * - second matching response, or follow-up of an invalidated exchange
     - ``RSN_PDELAY_MULTIPLE``, type of the message
     - 
   * - exchange lost
     - ``RSN_PDELAY_LOST``, type Pdelay_Resp
     - 
   * - third multiple-response exchange
     - 
     - ``IRQ_PDELAY_MULTIPLE``
   * - any change of ``as_capable``
     - 
     - ``IRQ_AS_CAPABLE``, in the cycle the change is visible

RAM layout
----------

Port p uses words 12p to 12p + 11.

.. list-table::
   :header-rows: 1

   * - Word
     - Contents
   * - 0
     - t1, later scratch for the computation
   * - 1
     - t2c, later scratch
   * - 2, 3
     - t4 of the current and of the last valid exchange (two banks)
   * - 4, 5
     - t3c, in the same two banks
   * - 6
     - published meanLinkDelay
   * - 7
     - published rate [63:32], sequenceId of the request [31:16], responder portNumber [15:0]
   * - 8
     - multiple-response count [33:32], fault count [31:24], lost count [23:16], holdoff [15:0]
   * - 9
     - responder clockIdentity
   * - 10, 11
     - responder side: requester clockIdentity, then its portNumber [31:16] and sequenceId [15:0]

A valid exchange swaps the banks of words 2 to 5. The computation uses the
bank of the older exchange as scratch once its values have been read.

Limits
------

* The rate window spans the time since the last valid exchange, which must stay
  below 2^15 s. With ``allowed_lost_responses`` at its maximum of 255 this holds
  for a Pdelay_Req interval up to 2^7 s.
* A Pdelay_Resp that arrives before the report of its Pdelay_Req is discarded
  as a mismatch, because the sequenceId is not yet known.
* The ALU's seconds arithmetic is taken to wrap modulo 2^48.

Verification
------------

The unit testbench has its own model of the ALU operations and of this page,
a peer per port with its own clock offset, rate (up to 100 ppm) and link delay
(5 ns to 500 ns), and a stand-in for ``wc_msg``. Peer times are exact to
2^-16 ns, so the checks hold the design to the equations above within 1 ns
and 0.1 ppm, and the model to the true link within the same bounds. Each of
its tests starts from random initial state in the design. The last two tests
below use a second testbench, ``tb_pdelay_dispatch``, in which the unit takes
its messages from ``wc_rx_dispatch``. It starts from reset, and its ALU and
``wc_msg`` stand-ins take every request at once.

.. list-table::
   :header-rows: 1

   * - Test
     - Case
   * - ``pdelay_basic``
     - ten ports, asCapable rising at the second exchange, results checked at
       every interval
   * - ``pdelay_threshold``
     - threshold lowered below the link delay and raised again, with faults
   * - ``pdelay_lost``
     - silent peers for fewer and more intervals than allowed, dropped
       Pdelay_Req reports, lost follow-ups
   * - ``pdelay_multiple``
     - two responders to one request, before and after the follow-up, three in
       a row stopping the initiator for the register's intervals
   * - ``pdelay_mismatch``
     - responses with a wrong sequenceId or requestingPortIdentity, follow-ups
       from another responder
   * - ``pdelay_linkdown``
     - port down at random points of an exchange, asCapable cleared at once
   * - ``pdelay_responder``
     - Pdelay_Req on all ten ports back to back, with dropped reports
   * - ``pdelay_overlap``
     - a second Pdelay_Req before the report of the first Pdelay_Resp, with that
       report normal, dropped, or carrying the same sequenceId as the second
   * - ``pdelay_random``
     - all of the above at random, with responder traffic
   * - ``pdelay_restart``
     - a requester that starts its sequenceIds over, as after its own reset,
       so requests repeat the sequenceIds of requests already answered. Each
       gets exactly one Pdelay_Resp and one follow-up
   * - ``pdelay_withdraw``
     - offers withdrawn after four or more cycles without ready, held or not,
       and offered again up to 64 cycles later, with other ports' messages
       passing them, while every port answers requests and measures its link.
       Each request gets one Pdelay_Resp and one follow-up, and no response
       counts twice
   * - ``pdelay_req_bound``
     - ten Pdelay_Reqs in the same cycle at random points of the ports' own
       exchanges, sixteen times, in the environment of Answer delay. The
       longest take and answer must stay within its bound
   * - ``pdelay_resp_starve``
     - the same, with every offer that is not held also withdrawn in its fifth
       cycle, responses included. Every request must be answered within the
       bound, the hold must keep offers, and no job whose offer was withdrawn
       may have written a word
   * - ``pdelay_dispatch_burst``
     - ``wc_rx_dispatch`` and this unit together. A Pdelay_Resp and then a
       Pdelay_Req on port 0 among twelve Syncs on each other port at the line
       rate. The request must be answered within 3,745 cycles of its frame, and
       the response's offer must be held past its fifth cycle
   * - ``pdelay_dispatch_wire``
     - the same with a steady stream of Syncs at the line rate. Both messages
       must be taken and the request answered while the stream lasts, and the
       response's offer must be held past its fifth cycle

In every test of ``tb_pdelay`` the testbench also tags each RAM write with the
job that made it. A read that uses the responder portNumber of W_STAT,
W_RSP_CLK or t4 must not find a word last written by a job whose offer was
withdrawn before its take. In ``pdelay_withdraw``, whose testbench also
withdraws held offers, 193 and 119 such jobs wrote words on its two seeds and
some 750 reads were checked on each. The check looks inside the
unit. On a copy of the unit with a planted fault of two lines (the response's
job moves the exchange on to the follow-up before its take, and its second run
keeps that state) it failed on both seeds of ``pdelay_withdraw``. A withdrawn
message is offered again before any later message of its port, and its second
run writes the same words, so we found no one-line fault that it catches.

All tests pass on their seeds (one to four each). In ``make synth``, which
keeps every module's ports, the unit had 739 flip-flops of its allocation of
800 before the hold, which adds one. Synthesis has not been run since.
