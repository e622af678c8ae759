Port units
==========

Every port has a receive half (``wc_port_rx``) and a transmit half
(``wc_port_tx``), each running on its own line clock with its own reset. The
receive half snoops the PHY receive interface, timestamps each frame at its
start, keeps only gPTP frames and writes their bytes into an asynchronous FIFO
that the core drains. The transmit half sits in line between MAC and PHY,
passes every byte through without adding a cycle, reports a timestamp for each
gPTP frame it sees, and inserts the correction of a one-step Sync. Ports 0 to 7 are GMII (8 bits at 125 MHz) and ports 8
and 9 are XGMII (64 bits at 156.25 MHz). The unit ports are listed in
:doc:`units`.

Both halves read the 20-bit Gray cycle count of ``wc_lclk`` through a two-flop
synchronizer and convert it to binary locally. A sampled count is therefore
the core count from about two line-clock edges earlier, within one count. That
fixed latency is given under `Port latencies`_ and taken out by the per-port
latency registers.

Receive half
------------

Timestamps
~~~~~~~~~~

On GMII the count is sampled at the receive clock edge where ``rxd`` holds the
SFD byte (``D5`` after a preamble of ``55`` bytes). On XGMII it is sampled at
the edge where ``rxd`` holds the first byte after the SFD, that is, the first
destination address byte. A start character in lane 0 puts that byte in lane
0 of the next word, and a start in lane 4 puts it in lane 4 of the word after
the start word. The lane (0 or 4) is reported as ``ts_lane``. On GMII
``ts_lane`` is always 0.

Recognition
~~~~~~~~~~~

A frame is kept when its destination address is 01-80-C2-00-00-0E and its
EtherType is 0x88F7. Any other frame is dropped as soon as a header byte
differs, and nothing of it reaches the core. A frame that ends before its
fourteenth byte is dropped the same way.

Packing
~~~~~~~

We write every byte from frame byte 14 (the first PTP byte) onward, FCS
included, straight into the FIFO row it belongs to, big-endian (message byte 0
in ``data[63:56]``). A row is published to the core when its eighth byte is
written. There is no separate assembly register and no delay window to hold
back the FCS. After the last byte the front end decides what to do with the
last, partly filled row:

* if it holds more than four bytes, at least one of them is a message byte, and
  the row is published;
* if it holds four bytes or fewer, they are all FCS bytes, and the row is
  discarded.

So a frame always gives ``ceil(byte_count / 8)`` data words followed by one
trailer word, just as if the FCS had been stripped. The difference is the
content of the last data word past ``byte_count``. Those bytes are not
defined. They can hold FCS bytes or bytes left in the row by an earlier frame,
and they are not zero. The parser in ``wc_rx_dispatch`` takes the message
length from ``messageLength`` and checks it against ``byte_count``, so it must
never read past either.

For example, a padded Sync at 64 bytes on the wire has ``byte_count`` 46. It
gives six data words. The sixth word carries message bytes 40 to 45 and then
the first two FCS bytes.

On XGMII the PTP bytes of a word sit at a fixed rotation that depends only on
the start lane. With a lane-0 start, row byte *k* comes from lane
(*k* + 6) mod 8, and with a lane-4 start from lane (*k* + 2) mod 8. The low
lanes of each word complete the open row and the high lanes begin the next
row in the same cycle, so two rows can be written at once and one is
published.

Bytes past frame byte 1517 are not written, so an oversize frame gives at most
188 data words.

Trailer
~~~~~~~

The trailer (``wc_rx_trailer_t``) closes every frame that was recognized. It
is the word with ``trailer`` set.

.. list-table::
   :header-rows: 1
   :widths: 18 8 74

   * - Field
     - Bits
     - Meaning
   * - ``ts_count``
     - 20
     - Cycle count sampled at the start of frame, as above
   * - ``ts_lane``
     - 3
     - Lane of the first destination address byte, 0 or 4 (always 0 on GMII)
   * - ``byte_count``
     - 16
     - PTP bytes without the FCS: frame bytes from the destination address to the
       end of the FCS, less 18, limited to 0 to 1504. Padding counts.
   * - ``fcs_ok``
     - 1
     - The CRC-32 over every frame byte, FCS included, gives the residue
       0xDEBB20E3
   * - ``truncated``
     - 1
     - The frame was shorter than 64 or longer than 1522 bytes
   * - ``overflow``
     - 1
     - The frame was cut because the FIFO was full (see below)
   * - ``rx_error``
     - 1
     - GMII ``rx_er`` was seen during the frame, or on XGMII an error character
       (``FE`` with its control bit) was in the frame or the frame ended on a
       control character other than terminate (``FD``)
   * - ``reserved``
     - 21
     - Zero

On XGMII an error character inside the frame is taken as the data byte 0xFE
for the CRC, so such a frame will normally also have ``fcs_ok`` clear. Runt,
oversize and errored frames are still delivered with their flags, and the
dispatch unit discards and counts them.

Cut and dropped frames
~~~~~~~~~~~~~~~~~~~~~~

A frame is cut when a new row must begin and the FIFO has no free row (on
XGMII the row after the open one must be free). The rows already published
stay, nothing more of the frame is written, and the trailer is written with
``overflow`` set as soon as a row frees. With the core not reading at all, a
cut frame delivers exactly four data words on GMII and eight on XGMII.

A trailer that waits for a free row holds up the next frame:

* on GMII, a frame whose preamble starts while the trailer still waits is
  dropped whole;
* on XGMII, the last row and the trailer are handed to a small tail stage so
  the next frame can start, but a frame that would write a row while the tail
  still waits is dropped whole.

Both cases only happen while the FIFO is already backed up.

Resets
~~~~~~

Either reset flushes the FIFO, and a frame in progress is dropped with no
trailer, but the two resets reach the FIFO in different ways. The core reset
clears both sides at once. It is asserted asynchronously into the receive
clock and released there by a synchronizer of its own. A receive-half reset
stays in the receive clock. It clears the half's "up" level and nothing that
the core samples, so the write pointer and the rows keep their values. The
core sees the level through a two-flop synchronizer, drops ``rx_up`` and
``word_valid`` together at a ``clk`` edge, and flushes by taking over the
synchronized write pointer for as long as the level is low. Words that the
core took before then were written and come in order, and the rest are lost.
Every core-side output of the FIFO (``word_valid``, ``word``, ``rx_up``)
therefore changes only at a ``clk`` edge.

We chose this over a synchronous reset of the core side because a Gray pointer
that is cleared changes several bits at once, and the core's pointer
synchronizer could catch it half cleared before the down level arrives. Note
that a receive clock may stop while its half is in reset (a PHY without
link). The core still sees the half go down, because the level was cleared
asynchronously and needs no receive clock to cross.

The half comes back in four steps. The core echoes the level it sees, and the
half raises its level only after it has seen the echo low, so the core always
sees a reset, even one shorter than a receive clock cycle, before it sees the
half up again. The core stops flushing when it sees the level high, and the
front end may write once the echo is high again. The FIFO therefore accepts
nothing until both sides are out of reset and each has seen the other. A frame
is only started when the FIFO is up at its SFD (GMII) or at its first
destination address byte (XGMII), so a frame that begins earlier is dropped
whole. This is what keeps a frame with a timestamp from a synchronizer still
filling, or with a missing header, from ever reaching the core.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Reset
     - Effect on the receive half
   * - Receive half alone
     - Front end and count synchronizer are cleared, and ``rx_up`` falls at
       the second or third ``clk`` edge after ``rx_rst_n`` asserts, which the
       core takes as link down. The half raises its level at the fifth
       receive clock edge after ``rx_rst_n`` is released (two each for the
       local reset synchronizer and the FIFO's own reset synchronizer, one for
       the level), or later if the echo has not yet fallen. The core sees it
       two to three ``clk`` cycles later, and frames are accepted two receive
       clock edges after that.
   * - Core alone
     - The FIFO is flushed and the front end sees it down, so every frame is
       dropped while the core is in reset. The front end itself keeps running.
       Frames are accepted again about four ``clk`` edges and two receive
       clock edges after ``rst_n`` is released (two ``clk`` edges each for the
       FIFO's core-side reset synchronizer and its synchronizer of the half's
       level, two receive clock edges for the echo).
   * - Transmit half
     - No effect on the receive half.

Transmit half
-------------

The shim passes the MAC's bytes to the PHY through combinational logic only,
so it adds no cycle, and it changes a byte only where this section says so. It
recognizes gPTP frames by the same address and EtherType, samples the count by
the same rule as the receive half (SFD on GMII, first destination address byte
and its lane on XGMII), and reports every gPTP frame to the core. A one-step
Sync gets its correctionField from the one-step slot, or leaves as a two-step
Sync when the slot cannot serve it. On XGMII a start in lane 4 is recognized
even in the word that ends the previous frame, a gap below the minimum that a
MAC should never leave, so no Sync passes unseen.

Frame positions below are frame bytes counted from the first destination
address byte, so the PTP header starts at byte 14. The offsets follow the PTP
dissector of Wireshark (``packet-ptp.c``: messageLength at 2, domainNumber at
4, flags at 6 with twoStepFlag 0x0200, correctionField at 8 to 15, sequenceId
at 30, all from the PTP header).

.. list-table::
   :header-rows: 1
   :widths: 16 30 54

   * - Frame bytes
     - Field
     - Use in the shim
   * - 14
     - majorSdoId, messageType
     - reported; messageType 0 is a Sync
   * - 16, 17
     - messageLength
     - places the FCS of a changed frame
   * - 18
     - domainNumber
     - reported, compared with the slot
   * - 20
     - flags, first byte
     - twoStepFlag (bit 1) read, and set by the fallback
   * - 22 to 29
     - correctionField
     - replaced by an insertion
   * - 44, 45
     - sequenceId
     - reported, compared with the slot after an insertion

Reports
~~~~~~~

The report fields are written straight into the open row of a four-entry
asynchronous FIFO as they pass, and the row is published with the second
sequenceId byte. A frame is only reported when the row is free and the core is
up at its SFD (GMII) or at its first destination address word (XGMII), and when
it reaches byte 45. Reports therefore come in wire order, and a frame that finds
the FIFO full is not reported. ``wc_msg`` matches reports by port, type, domain
and sequenceId, never by order, so a lost report only loses that timestamp.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Report field
     - Meaning
   * - ``ts_count``, ``ts_lane``
     - Egress timestamp, as on receive
   * - ``msg_type``, ``major_sdo_id``
     - Byte 14
   * - ``domain_number``
     - Byte 18
   * - ``sequence_id``
     - Bytes 44 and 45
   * - ``two_step``
     - twoStepFlag of the frame as it left the shim
   * - ``one_step_done``
     - The correction was inserted and the sequenceId matched the slot
   * - ``fallback``
     - The shim set twoStepFlag

A Sync reported with ``two_step``, ``one_step_done`` and ``fallback`` all clear
left the shim marked bad (see below). No receiver takes it, so the core sends
no Follow_Up for it and counts it with reason ``RSN_ONESTEP_MISMATCH``.

One-step slot
~~~~~~~~~~~~~

The message engine loads the slot of every one-step port of a Sync from one
shared prepare, so most of the slot is the same for every port. Only
``sequence_id`` and ``latency`` are the port's own. The core loads the slot
with ``slot_valid``, ``slot`` and ``slot_ready``. The slot crosses into the
transmit clock through the held-register handshake, which keeps no copy, and
the core must hold every bit of ``slot`` until ``slot_ready``. That comes once
the shim holds the slot, two to three transmit and two to three core cycles
after the request. ``slot_busy`` rises in the cycle after the load and falls
three to four core cycles after the slot is released. A load is only started
while ``slot_busy`` is low and the transmit half is up. The shim uses these
fields:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Field
     - Use
   * - ``domain_number``
     - compared with byte 18 of the Sync
   * - ``sequence_id``
     - compared with bytes 44 and 45 after an insertion
   * - ``prepared``
     - shared correction (ns x 2^16) for an SFD stamped at ``ref_count`` in
       lane 0, without the port's egress latency
   * - ``latency``
     - the port's ``EGRESS_LATENCY`` (signed ns x 2^16), sign-extended and
       added to ``prepared`` as the slot takes the load
   * - ``step``
     - correction per count, bits 19:0, so below 16 ns per count
   * - ``ref_count``
     - count from which the slot accumulates
   * - ``lane_term``
     - added for a frame that starts in lane 4 (XGMII), bits 17:0, so below
       4 ns
   * - ``domain``
     - not used

The add of ``latency`` sits in the transmit clock, between the core's held
slot register and the slot's accumulator, so it costs no flip-flop. Its path
is timed as a crossing of one transmit period (see Slot crossing below).
The latency is not scaled by the rate ratio, which leaves an error of the
latency times the rate offset, 20 ps for 100 ns at 200 ppm. For example, a
slot with ``prepared`` 0x0000_0012_3400_0000 and ``latency`` 0xFFEC_0000
(-20 ns) starts at 0x0000_0012_33EC_0000.

A loaded slot carries its prepared value forward in place. From
``ref_count`` on, every transmit cycle adds the count advance of that cycle
times ``step`` (three shift-add terms, as the advance is at most 7) and moves
the reference to the current count. The advance is 3 or 4 counts a cycle on
GMII and 2 or 3 on XGMII, so a slot that arrives after its reference count has
passed catches up by at least 3 counts a cycle. For example, a GMII slot that
lands 40 counts after its reference is current again about ten cycles later.

At each frame's stamp the slot freezes if it is current, that is, within 7
counts of the stamped count, and it then holds ``prepared + (stamped count -
ref_count) x step`` exactly. At byte 20 (the flags byte) the frame either takes
the slot or gives it back, and a slot given back catches up the counts it
missed, which on GMII takes about 22 cycles, well before the next SFD.

Flags byte
~~~~~~~~~~

A one-step Sync is a gPTP frame with messageType 0 and twoStepFlag clear. At
its flags byte the shim decides, in the cycle that byte passes, and the first
one-step Sync after a load takes the slot whatever the outcome.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - At the flags byte
     - The frame leaves with
   * - messageLength below 44 or above 1500
     - every byte from byte 20 on marked bad, since its FCS cannot be placed
   * - the slot froze at this frame's stamp and its ``domain_number`` equals
       byte 18
     - bytes 22 to 29 replaced by the frozen value, plus ``lane_term`` for a
       start in lane 4, and the FCS corrected
   * - anything else: no slot, another domain, a slot that landed after the
       stamp, a stamp before ``ref_count``, a slot still catching up
     - twoStepFlag set, correctionField as the MAC built it, and the FCS
       corrected. ``fallback_count_pulse`` gives one core-domain pulse.

Every other frame passes unchanged.

sequenceId
~~~~~~~~~~

The sequenceId follows correctionField, so the shim can only compare it with
the slot once the correction has gone out. After an insertion, a byte 44 or 45
that differs from the slot's ``sequence_id`` marks the frame bad from that byte
to its end, and the report has all flags clear. A wrong correction therefore
never reaches a receiver in a good frame. The core keeps at most one one-step
Sync in flight per port and loads the slot for it, so this happens only when a
slot is left over, for example a Sync dropped by the MAC whose ``slot_clear``
has not yet arrived.

Marking bad is ``tx_er`` with ``tx_en`` on GMII and the error character (``FE``
with its control bit) in every data lane on XGMII.

FCS
~~~

A changed frame has its FCS corrected by the CRC of the difference. CRC-32 is
linear, so the shim runs the XOR of the old and new bytes through a CRC
register that starts at zero at the SFD, up to the FCS, and XORs the result
into the four FCS bytes as they pass, lowest byte first. An FCS that the MAC
got wrong stays wrong by the same error.

On XGMII we keep the CRC off the path from ``txd_in`` to ``txd_out``. The
difference is nonzero only in the flags byte and the correction field (bytes 20
to 29), and the FCS starts at byte 60 or later, so the first seven words of a
frame hold every changed byte and no FCS byte. In those words the register
takes the CRC of the whole word of differences, one XOR per result bit. In
later words the difference is zero, so the register only advances over as many
zero bytes as the word has before the FCS, and the FCS correction is taken from
that value, which depends on registers alone.

The FCS must be found as it passes, without a cycle of delay. gPTP frames are
untagged, so we place it at frame byte ``max(14 + messageLength, 60)``. A frame
that is longer than that has every byte after the FCS marked bad. A frame that
ends early on XGMII has its terminate replaced by the error character. On GMII
the end of such a frame has already passed when ``tx_en`` falls, so it leaves
with the MAC's FCS over changed bytes, and a receiver drops it unless the CRC of
the difference happens to be zero, one case in 2^32.

Slot release and clear
~~~~~~~~~~~~~~~~~~~~~~

The slot is released when the frame that took it reaches byte 45 or ends, and
``slot_busy`` falls. ``slot_clear`` (one core-domain pulse) drops a slot that no
frame has taken, and also releases it. The clear goes through the same
handshake after any load in flight, so the shim sees loads and clears in the
order the core gave them. A clear does not affect a slot that a frame has
already taken: that frame finishes with the correction it holds. This
includes a frame that takes the slot at its flags byte in the very cycle the
clear, or a core reset, arrives. It keeps the slot until its sequenceId has
been compared, so the slot is not freed for the next load under it.

Slot crossing
~~~~~~~~~~~~~

The slot handshake runs over the report FIFO's reset link, so loads and
reports see the transmit half go down and come up together. While ``tx_up`` is
low the core drops a load in flight and takes over the acknowledge, and the
shim takes no load until the link is up again. A transmit-half reset therefore
reaches the core side of the handshake only through ``tx_up``.

The request and acknowledge toggles of the slot handshake each pass a
two-flop synchronizer, and the constraints give them one core period. The
slot data has no synchronizer. The core holds it stable from the request
until the answer, and the request toggle passes the transmit half's
synchronizer before the slot takes the data, so at least one transmit period
lies between the request reaching the synchronizer and the edge that takes
the data. The constraints therefore limit every path from a core register into
the slot's flops, the latency add included, to one transmit period (8 ns on
GMII, 6.4 ns on XGMII), with no hold check.

Resets
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Reset
     - Effect on the transmit half
   * - Transmit half alone
     - Every frame that passes is marked bad, from the reset until the line is
       next idle after the reset ends, and none is reported. On GMII ``tx_er``
       is raised with ``tx_en``. On XGMII a frame that starts while marking
       keeps its start, preamble and SFD, so it is still delimited as a frame,
       and every byte after the SFD is the error character. A reset in
       mid-frame replaces every data lane from the reset on. The shim's own
       reset is released through a two-flop synchronizer, so the line must be
       idle in a cycle at least two transmit clock cycles after the reset
       input rises. A frame that starts earlier, even on a line that was idle
       through the reset, is marked bad as a whole. The slot is lost, a frame
       marked this way never takes a slot, the report FIFO is flushed, and
       ``tx_up`` and ``slot_busy`` fall.
   * - Core alone
     - Traffic passes. A slot that no frame has taken is dropped, so every
       one-step Sync falls back from the shim's own state, and a frame that
       has already taken the slot finishes its insertion. The report FIFO is
       flushed, a frame that finishes while the core is in reset is not
       reported, and no fallback pulse is given.
   * - Receive half
     - No effect on the transmit half.

After either reset a load waits until ``tx_up`` is high, and the first
one-step Sync after it is served normally.

Port latencies
--------------

A timestamp stands for the instant at which the end of the SFD is at the pins
of the port, which is the start of the first destination address byte (the
message timestamp point of IEEE 1588). On GMII that is the rising line-clock
edge that samples the first destination address byte, one cycle after the edge
that samples the SFD. On XGMII it is the rising edge that samples the word
holding that byte, plus 0.8 ns times its lane. The PHY's own latency is not
included. The transmit shim passes the MAC's data combinationally, so its PHY
side carries each byte in the cycle in which the MAC presents it.

Every path stamps the same way. The Gray count of ``wc_lclk`` passes the two
flops of the port's synchronizer, and the front end registers the synchronized
value at the edge that samples the SFD (GMII) or the word with the first
destination address byte (XGMII). ``wc_lclk`` changes ``now`` and the count at
the same core edge, and ``ALU_CONV`` returns the ``now`` that went with the
stamped count, plus 0.8 ns per lane. The converted value is therefore the core
edge at which the count last changed before the first synchronizer flop
sampled it, two line-clock cycles before the stamping edge. It lies between 0
and one core period before that sampling instant, at a phase that drifts from
frame to frame.

The latency of a path is the time from the converted value to the pin instant.
We program the middle of its range, that is two line-clock periods plus half
the nominal core period (LCLK_INCREMENT 0x238E4, 2.2222 ns), plus the cycle
from the SFD to the first destination address byte on GMII. The figure goes
into INGRESS_LATENCY for receive and EGRESS_LATENCY for transmit, both added to
the converted timestamp, rounded to the nearest 2^-16 ns.

.. list-table::
   :header-rows: 1
   :widths: 26 22 22 30

   * - Path
     - Range (ns)
     - Programmed (ns)
     - Register value (ns x 2^16)
   * - GMII receive, GMII transmit
     - 24.000 to 26.222
     - 25.1111
     - 1645682 (0x00191C72)
   * - XGMII receive and transmit, lane 0 and lane 4
     - 12.800 to 15.022
     - 13.9111
     - 911679 (0x000DE93F)

For example, a GMII receive frame whose SFD is sampled at edge *E* has its
first destination address byte at *E* + 8 ns. The count it carries was taken by
the first synchronizer flop at *E* - 16 ns and changed at a core edge up to
2.22 ns before that, so the pin instant is 24 to 26.2 ns after the converted
value. On XGMII a start in lane 4 puts the first destination address byte 3.2 ns
after the sampling edge, and the ALU's lane term adds the same 3.2 ns to the
converted value, so both lanes share one figure.

With these figures the remaining error of a timestamp is the phase of the core
edge against the line clock less half a core period, within plus or minus
1.11 ns. A synchronizer flop that resolves to the older count does so only when
a core edge falls on its sampling instant, which is the end of the range, so
the error stays within half a count either way and within the one count that
the port units are allowed. A different LocalClock increment changes the
figures by half the change of the period.

Flip-flops
----------

Counts are read from the synthesis report of a wrapper holding one GMII and
one XGMII receive half (ASAP7, core clock 2222 ps, receive clocks 8000 and
6400 ps). We meet the allocation by writing bytes into the FIFO rows in place
(``wc_afifo_fill``, which also keeps its pointers in Gray code only), packing
the FCS instead of delaying it, and on XGMII dropping the held input word.

.. list-table::
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - Part
     - GMII before
     - GMII now
     - XGMII before
     - XGMII now
   * - Front end
     - 159
     - 68
     - 226
     - 105
   * - FIFO with pointers and synchronizers
     - 294
     - 286
     - 562
     - 552
   * - Count synchronizer and local reset
     - 42
     - 42
     - 42
     - 42
   * - Receive half
     - 495
     - 396
     - 830
     - 699
   * - Allocation
     - 400
     - 400
     - 800
     - 800

The rows of the FIFO (4 and 8 words of 65 bits) are most of each half and are
fixed by the architecture.

In-place writing needs the next row free one word earlier than an assembly
register did, so the XGMII half tolerates a shorter stall of the reader. In the
receive unit test, with a 200-byte frame and the reader held from the SFD, a
hold of 19 core cycles no longer cuts the frame and 20 does, against 24 and 25
before. The design review asks for 8.

The transmit half is counted from a wrapper holding one GMII and one XGMII
shim with the unit as synthesized (ASAP7 slow corner, core clock 2222 ps,
transmit clocks 8000 and 6400 ps), by ``make synth TOP=wc_port_tx_pair
FILELIST=syn/wc_port_tx_pair.f SDC=syn/wc_port_tx_pair.sdc``. The slot keeps
``prepared`` as its accumulator and ``ref_count`` as its moving reference,
holds ``step`` and ``lane_term`` at 20 and 18 bits, and the handshake keeps no
copy of its own. The egress latency is added on the way in from the core's
held slot, so it adds no flip-flop.
Report rows are filled in place and hold the lane as one bit.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20

   * - Part
     - GMII
     - XGMII
   * - Report FIFO with pointers and synchronizers
     - 253
     - 253
   * - One-step slot and accumulator
     - 131
     - 150
   * - Front end
     - 65
     - 63
   * - Slot handshake, toggles and core side
     - 24
     - 25
   * - Count synchronizer and local reset
     - 42
     - 42
   * - Transmit half
     - 515
     - 533
   * - Before one-step insertion
     - 355
     - 354
   * - Allocation
     - 550
     - 550

In the product build (``make synth``) the ten transmit halves count 5,186
flip-flops, the stand-alone figures above for eight GMII and two XGMII halves.
