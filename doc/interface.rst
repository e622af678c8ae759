Interface
=========

This page specifies what is seen at the ports and registers of ``wc_gptp``.

Ports
-----

``NP = CFG.num_ports`` and ``ND = CFG.num_domains``. Ports ``0`` to ``NG-1``
are GMII and ports ``NG`` to ``NP-1`` are XGMII, where ``NX`` is the number of
bits set in ``CFG.xgmii_ports`` and ``NG = NP - NX``. The XGMII ports are
always the highest-numbered ones. The product build has ``NP = 10``,
``NG = 8`` and ``ND = 4``. GMII arrays are indexed by port number and XGMII
arrays by ``port - NG``. Per-port signals are packed arrays with the port as
the outer dimension (``logic [NG-1:0][7:0] gmii_rxd``), so in a flattened
netlist port ``p`` of ``gmii_rxd`` is bits ``8p+7`` to ``8p``. In the table a
count in brackets is that outer dimension and a plain number is a vector
width. The
same RTL builds with ``WC_CFG_SMALL``, where port 0 is GMII, port 1 is XGMII
and there are two domains, with an event FIFO of four entries and a
path-trace capacity of 8 entries.

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Clock
     - Description
   * - ``clk``, ``rst_n``
     - in
     - 1
     - 
     - core clock (450 MHz) and its active-low asynchronous reset
   * - ``gmii_rx_clk``, ``gmii_rx_rst_n``
     - in
     - [NG]
     - 
     - receive clock (125 MHz) and reset per GMII port
   * - ``gmii_rxd``, ``gmii_rx_dv``, ``gmii_rx_er``
     - in
     - [NG][8], [NG], [NG]
     - gmii_rx_clk
     - snooped receive interface
   * - ``gmii_tx_clk``, ``gmii_tx_rst_n``
     - in
     - [NG]
     - 
     - transmit clock (125 MHz) and reset per GMII port
   * - ``gmii_txd_in``, ``gmii_tx_en_in``, ``gmii_tx_er_in``
     - in
     - [NG][8], [NG], [NG]
     - gmii_tx_clk
     - from the MAC
   * - ``gmii_txd_out``, ``gmii_tx_en_out``, ``gmii_tx_er_out``
     - out
     - [NG][8], [NG], [NG]
     - gmii_tx_clk
     - to the PHY
   * - ``xgmii_rx_clk``, ``xgmii_rx_rst_n``
     - in
     - [NX]
     - 
     - receive clock (156.25 MHz) and reset per XGMII port
   * - ``xgmii_rxd``, ``xgmii_rxc``
     - in
     - [NX][64], [NX][8]
     - xgmii_rx_clk
     - snooped receive interface (single data rate, 64 bits a cycle)
   * - ``xgmii_tx_clk``, ``xgmii_tx_rst_n``
     - in
     - [NX]
     - 
     - transmit clock and reset per XGMII port
   * - ``xgmii_txd_in``, ``xgmii_txc_in``
     - in
     - [NX][64], [NX][8]
     - xgmii_tx_clk
     - from the MAC
   * - ``xgmii_txd_out``, ``xgmii_txc_out``
     - out
     - [NX][64], [NX][8]
     - xgmii_tx_clk
     - to the PHY
   * - ``link_up``
     - in
     - [NP]
     - async
     - MAC link state
   * - ``m_axis_tdata``, ``m_axis_tkeep``, ``m_axis_tlast``, ``m_axis_tuser``, ``m_axis_tvalid``
     - out
     - [NP][64], [NP][8], [NP], [NP][8], [NP]
     - clk
     - generated frames, first byte in ``tdata[7:0]``; ``tuser`` is the frame tag
   * - ``m_axis_tready``
     - in
     - [NP]
     - clk
     - 
   * - ``cpl_valid``, ``cpl_tag``, ``cpl_dropped``
     - in
     - [NP], [NP][8], [NP]
     - clk
     - completion of a frame handed to the MAC
   * - ``s_axil_*``
     - 
     - addr 16, data 32
     - clk
     - AXI4-Lite slave (aw, w, b, ar, r channels, ``awprot``/``arprot`` ignored)
   * - ``event_in``
     - in
     - [4]
     - async
     - event-capture pins
   * - ``pps_out``, ``trigger_out``
     - out
     - [ND], [ND][2]
     - clk
     - per-domain pulse outputs
   * - ``time_seconds``, ``time_nanoseconds``, ``time_valid``
     - out
     - 48, 30, 1
     - clk
     - time bus of the selected domain
   * - ``irq``
     - out
     - 1
     - clk
     - level interrupt

Every ``m_axis`` output is driven directly by a flip-flop clocked by ``clk``,
so the MAC's inputs see no logic of the engine. ``tkeep`` bits 0 and 1 are
tied high, because every generated frame has an even length.

Frame tag
---------

``tuser`` and ``cpl_tag`` carry a ``wc_tag_t``: message kind (bits 7:5),
domain index (bits 4:3) and a serial number (bits 2:0).

Clocks and resets
-----------------

Every clock has its own active-low asynchronous reset. A reset is asserted at
once and released through ``wc_rst_sync`` in its own clock domain. The core
reset is synchronized once in ``wc_gptp`` and fans out to every core unit.
Each port half synchronizes its own reset inside ``wc_port_rx`` or
``wc_port_tx``. ``link_up`` is synchronized into ``clk`` with ``wc_sync2``
in ``wc_gptp``, and ``event_in`` inside ``wc_tio``, which takes the
synchronizer latency off the event timestamps.

A reset of one clock domain alone has the effects below. Nothing else changes.

.. list-table::
   :header-rows: 1

   * - Reset
     - Effect
   * - ``rst_n`` (core)
     - Every register, interrupt status, pending request and port role
       returns to its reset value. AXI4-Lite transactions in progress are
       dropped without a response, so the master must be reset with the core
       as AXI requires. No ready is high while ``rst_n`` is low or in the
       first three rising edges of ``clk`` after it rises, so the first
       transfer can be accepted at the fourth edge. The counter RAM is then
       cleared in 256 cycles. Counter reads issued during the clear wait for
       it, and counter events are queued or held back by ``cnt_ready``. The
       receive halves drop frames and the transmit shims keep passing MAC
       traffic with their one-step fallback. LocalClock restarts from
       1.000000000 s in the second cycle after the reset. The tag serial of
       every port restarts at 0. Reports of frames built before the reset
       find no record and are counted with ``RSN_NO_RECORD`` and
       ``IRQ_NO_RECORD``. A frame in progress on ``m_axis`` is cut without
       ``tlast``, so the MAC's stream input and completions must be reset
       with the core, as AXI4-Stream requires.
   * - ``gmii_rx_rst_n[p]``, ``xgmii_rx_rst_n[x]``
     - The receive half of that port drops frames and is seen by the core as
       link down. A frame in progress is not delivered. Registers and
       counters are kept. Other ports are unaffected.
   * - ``gmii_tx_rst_n[p]``, ``xgmii_tx_rst_n[x]``
     - The transmit half of that port passes MAC traffic with every frame
       marked bad (``tx_er`` on GMII, error characters on XGMII) and is seen
       by the core as link down. Registers and counters are kept.
   * - ``link_up[p]`` low
     - The same for the core as a port half in reset.

A port is up (``PORT_UP`` bit p) when its synchronized ``link_up`` is high,
its ``PORT_ENABLE`` bit is set and both of its halves are out of reset. The
level is registered once more after the synchronizer, so it follows
``link_up`` by three to four ``clk`` cycles. A port that goes down is
disabled in every domain and its peer-delay state and asCapable are cleared.

Register access
---------------

The AXI4-Lite slave has a 16-bit byte address and 32-bit data. The read and
write paths are independent, and each has one transaction in flight. A write
address and its data can arrive in either order or together, and every
channel can be back-pressured by either side. ``awprot`` and ``arprot`` are
ignored.

A write executes in the cycle after the later of its ``aw`` and ``w``
handshakes, and a read in the cycle after its ``ar`` handshake. For a flop
register the response is valid in the cycle after execution. A counter read
takes three cycles more, and a port-domain or unit-window access waits for the
unit that holds the setting (see below).

.. list-table::
   :header-rows: 1

   * - Access
     - Outcome
   * - Write to a RW register
     - Bytes with their ``wstrb`` bit set are written, bits outside the
       fields stay zero.
   * - Write to a RO register
     - Ignored, OKAY.
   * - Read of a WO register
     - Returns zero, OKAY.
   * - Write to ``IRQ_STATUS``
     - Clears the bits that are one in the written bytes.
   * - Command bit (``LCLK_LOAD``, ``LCLK_SNAP``, ``CNT_CTRL.CLEAR``)
     - Acts when ``wstrb[0]`` and data bit 0 are both set.
   * - Address not in the map, not 4-byte aligned, or a per-port or
       per-domain register beyond ``NP`` or ``ND``
     - SLVERR, no effect, read data zero.
   * - Write to ``LCLK_LOAD`` while any ``PORT_ENABLE`` bit is set
     - SLVERR, LocalClock is not loaded.
   * - Write to a unit window with ``wstrb`` other than ``0xF`` or ``0x0``
     - SLVERR, nothing is sent to the unit.
   * - Write to ``EGRESS_LATENCY`` of port p while ``ONE_STEP_ENABLE`` bit p
       is set or a one-step slot load of port p is in flight
     - Ignored, OKAY. The register keeps and reads back its old value.

Requests that meet
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - A read and a write of one register execute in the same cycle
     - The read returns the value from before the write. This is the case
       when the ``ar`` handshake falls in the same cycle as the later of
       ``aw`` and ``w``. A read that executes later returns the new value.
   * - A read and a write of port-domain settings or of a unit window, held
       by the same unit
     - The read goes first and the write waits for its data, so the
       same-cycle rule above holds there too. A write that was already
       presented to the unit goes before a later read. Accesses to different
       units are independent.
   * - ``IRQ_STATUS`` clear and a new cause of the same bit in one cycle
     - The bit stays set.
   * - ``ONE_STEP_ENABLE`` and ``EGRESS_LATENCY`` of one port written close
       together
     - They are separate addresses, so no access writes both, and writes
       execute one at a time. The latency write is judged by the
       ``ONE_STEP_ENABLE`` value that every earlier write has left and by the
       slot loads in flight in its own execution cycle.
   * - ``ONE_STEP_ENABLE`` bit p written while a Sync of port p is in flight
     - No Sync is withdrawn or sent twice. The relay reads the bit when it
       takes the Sync (the first look of a one-step Sync, or the tick of an
       originated one), and the message engine reads it again when it starts
       the port's slot load, where a clear bit sends the port two-step at once.
       A loaded frame leaves one-step whatever the bit holds later. Port p gets
       no Follow_Up for a Sync whose frame left one-step, and one Follow_Up for
       each Sync whose frame left with twoStepFlag set, unless the relay of
       that Sync ended first (the cases are listed in the sync relay
       specification, Syncs without a Follow_Up).
   * - The MAC of one port holds the frames it has taken (its line stopped),
       or holds ``tready`` low, while Syncs of one or more domains are relayed
     - Only that port's frames wait. The other ports get their Syncs and
       Follow_Ups without waiting for it, and the stall keeps no Sync of any
       domain from pairing. On the held port a domain has at most one Sync
       between the engine and the line, so a newer Sync replaces one that
       waits behind it, counted as a Sync discard of the port with reason
       ``RSN_REPLACED``. A Sync of the held port also waits while its
       Follow_Up could not follow, that is while two Follow_Ups of its domain
       are still to come on the port, or one is and two Syncs have left
       two-step after the Sync of the last Follow_Up built (transmit
       specification, Follow_Up room). For example, when the MAC holds the
       completion of the Follow_Up of Sync A, Syncs B and C still leave, and
       Sync D waits until B's Follow_Up has followed A's. Each Sync that leaves the port with
       twoStepFlag set gets exactly one Follow_Up after it, with that Sync's
       preciseOriginTimestamp, correction and Follow_Up information TLV
       fields, however many Syncs arrived upstream meanwhile, unless the
       relay of that Sync ended first (as above). The Follow_Ups of a port
       and domain leave in the order of their Syncs.
   * - ``LCLK_SNAP`` write and a read of ``LCLK_SEC_*`` in one cycle
     - The read returns the previous snapshot.
   * - Two increments of one counter in flight
     - Both are counted.
   * - A counter read and an increment of the same counter
     - They are ordered by entry into the counter pipeline, and a read that
       is ready in the same cycle as an event enters first. The read returns
       every increment that entered before it.
   * - ``COUNTER_CLR`` read and increments of that counter
     - The read returns the count and clears it in one step, so an increment
       is either in the returned value or in the next one, never lost.
   * - Counter events from several units in one cycle
     - One is taken per cycle, round robin. A unit holds its event until
       ``cnt_ready``.

Port-domain settings
~~~~~~~~~~~~~~~~~~~~

The registers in the ``0x0400`` window are not CSR flops. Each access goes
over a pdcfg channel to the unit that keeps the setting: ``DESIRED_ROLE`` to
``wc_bmca`` and the three interval fields to ``wc_msg``. A write completes
when the unit accepts it, and a read when the unit returns the data. Only bits
7:0 are carried, so a write with ``wstrb[0]`` low changes nothing (OKAY).
These settings are reset by the core reset inside their owners.

Unit register windows
~~~~~~~~~~~~~~~~~~~~~

``wc_servo``, ``wc_vclk`` and ``wc_tio`` keep their own settings and status
and are reached through windows of 256 words. The word offset within the
window is passed to the unit over its ureg channel (``servo_ureg_*``,
``vclk_ureg_*``, ``tio_ureg_*`` on ``wc_csr``), and the unit defines the
registers inside.

.. list-table::
   :header-rows: 1

   * - Window
     - Addresses
     - Unit
   * - SERVO_WINDOW
     - 0x3400 to 0x37FC
     - ``wc_servo``
   * - VCLK_WINDOW
     - 0x3800 to 0x3BFC
     - ``wc_vclk``
   * - TIO_WINDOW
     - 0x3C00 to 0x3FFC
     - ``wc_tio``

The channel carries whole words and no strobes. A write with all four
``wstrb`` bits set is sent to the unit and completes (OKAY) when the unit
accepts it. A write with ``wstrb`` zero is not sent and completes with OKAY.
Any other strobe pattern gets SLVERR and is not sent. A read is sent to the
unit and completes when the unit returns its data, which is passed on as it
is. Every word of a window is mapped here: the unit answers a read of an
offset it does not use with zero and ignores a write to it. A read can have a
side effect in the unit (a FIFO pop, for example), and it reaches the unit
exactly once. An unaligned address in a window gets SLVERR. Window registers
are reset by the core reset inside their units, and a transaction in flight
at a core reset is dropped with the rest of the AXI4-Lite state.

Registers
---------

Registers are 32 bits wide at byte addresses. Reads of reserved bits return
zero. Masks and reset values below are for the product build; fields sized by
``NP`` or ``ND`` are narrower in a smaller build. ``sw/wc_gptp_regs.h`` gives
the same map to software. It is generated by ``sw/gen_regs.py`` from
``sw/wc_gptp_regs.csv``.

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x0000
     - ID
     - RO
     - 0x57434750
     - block identifier
   * - 0x0004
     - VERSION
     - RO
     - 0x00010000
     -
   * - 0x0008
     - CTRL
     - RW
     - 0x1
     - [0] cmlds_enable
   * - 0x000C
     - PORT_ENABLE
     - RW
     - 0x0
     - [NP-1:0] one bit per port
   * - 0x0010
     - DOMAIN_ENABLE
     - RW
     - 0x1
     - [ND-1:0]
   * - 0x0014
     - EXT_PORT_CFG
     - RW
     - 0x0
     - [ND-1:0] external port configuration per domain
   * - 0x0018, 0x001C
     - CLOCK_ID_LO, CLOCK_ID_HI
     - RW
     - 0
     - clockIdentity bits 31:0 and 63:32
   * - 0x0020, 0x0024
     - MAC_BASE_LO, MAC_BASE_HI
     - RW
     - 0
     - source MAC of port 0, port p uses base + p. HI holds bits 47:32
   * - 0x0028
     - LCLK_INCREMENT
     - RW
     - 0x238E4
     - [23:0] LocalClock increment per cycle, ns x 2^16. At most 0x0FFC00
       (about 16 ns) while any bit of ``ONE_STEP_ENABLE`` is set
   * - 0x002C, 0x0030, 0x0034
     - LCLK_LOAD_SEC_LO, LCLK_LOAD_SEC_HI, LCLK_LOAD_NS
     - RW
     - 0
     - value for a LocalClock load (seconds 31:0, 47:32 in [15:0],
       nanoseconds in [29:0])
   * - 0x0038
     - LCLK_LOAD
     - WO
     -
     - [0] writing 1 loads LocalClock from the three registers above, with a
       zero fraction
   * - 0x003C
     - LCLK_SNAP
     - WO
     -
     - [0] writing 1 copies LocalClock into the three registers below
   * - 0x0040, 0x0044, 0x0048
     - LCLK_SEC_LO, LCLK_SEC_HI, LCLK_NS
     - RO
     - 0
     - snapshot (seconds 31:0, 47:32 in [15:0], nanoseconds in [29:0])
   * - 0x0050
     - MLD_THRESHOLD
     - RW
     - 800
     - meanLinkDelay threshold in ns
   * - 0x0054
     - PDELAY_CFG
     - RW
     - 0x012C0909
     - [7:0] allowedLostResponses, [15:8] allowedFaults, [31:16] Pdelay_Req
       intervals to stop after repeated multiple responses
   * - 0x0058
     - TIMEOUTS
     - RW
     - 0x00FD0303
     - [7:0] syncReceiptTimeout, [15:8] announceReceiptTimeout, [23:16]
       Follow_Up timeout as signed log2 seconds
   * - 0x0060
     - DOMAIN_NUMBER
     - RW
     - 0x03020100
     - domainNumber of domain index d in bits 8d+7:8d
   * - 0x0064
     - ONE_STEP_ENABLE
     - RW
     - 0
     - [NP-1:0] port p sends Sync one-step where it can, and its
       ``EGRESS_LATENCY`` is held (see Egress latency of a one-step port)
   * - 0x0068
     - GPTP_CAPABLE_TIMEOUT
     - RW
     - 9
     - [7:0] gPtpCapableReceiptTimeout, in gPTP-capable message intervals
   * - 0x006C
     - TIME_BUS_DOMAIN
     - RW
     - 0
     - [1:0] domain index whose clock drives the time bus, [0] in a build of
       two domains
   * - 0x0070
     - IRQ_STATUS
     - W1C
     - 0
     - [13:0] one bit per ``wc_irq_e`` cause
   * - 0x0074
     - IRQ_ENABLE
     - RW
     - 0
     - [13:0]
   * - 0x0080
     - PORT_UP
     - RO
     -
     - [NP-1:0]
   * - 0x0084
     - AS_CAPABLE
     - RO
     -
     - [NP-1:0] asCapableAcrossDomains
   * - 0x0088 + 4d
     - ROLE_D
     - RO
     - 0
     - effective role of port p in bits 2p+1:2p (``wc_role_e``)
   * - 0x0098
     - LAST_DISCARD
     - RO
     - 0
     - [4:0] reason, [11:8] messageType, [15:12] port of the last discard
   * - 0x009C
     - CNT_CTRL
     - RW
     - 0x2
     - [0] CLEAR, writing 1 clears every counter (reads 0), [1] BUSY, RO,
       set while a clear is pending or running
   * - 0x00A0 + 8d
     - PRIORITY_D
     - RW
     - 0xF8FEF8F6
     - [7:0] priority1, [15:8] clockClass, [23:16] clockAccuracy, [31:24]
       priority2 of domain d
   * - 0x00A4 + 8d
     - CLOCK_QUALITY_D
     - RW
     - 0x00A0436A
     - [15:0] offsetScaledLogVariance, [23:16] timeSource of domain d
   * - 0x0100 + 0x20p
     - INGRESS_LATENCY
     - RW
     - 0
     - signed, ns x 2^16, added to every receive timestamp of port p
   * - 0x0104 + 0x20p
     - EGRESS_LATENCY
     - RW
     - 0
     - signed, ns x 2^16, added to every transmit timestamp of port p and
       to the correction of every one-step Sync it sends
   * - 0x0108 + 0x20p
     - LOG_PDELAY_INTERVAL
     - RW
     - 0
     - [7:0] signed log2 of the Pdelay_Req interval in seconds
   * - 0x0400 + 0x10(4p+d)
     - DESIRED_ROLE
     - RW
     - 0
     - [1:0] role of port p in domain d under external port configuration
   * - 0x0404 + 0x10(4p+d)
     - LOG_SYNC_INTERVAL
     - RW
     - 0xFD
     - [7:0] signed log2 seconds
   * - 0x0408 + 0x10(4p+d)
     - LOG_ANNOUNCE_INTERVAL
     - RW
     - 0x00
     - [7:0]
   * - 0x040C + 0x10(4p+d)
     - LOG_SIGNALING_INTERVAL
     - RW
     - 0x00
     - [7:0]
   * - 0x1000 + 4i
     - COUNTER
     - RO
     - 0
     - counter i, 32 bits, wrapping (see Counters)
   * - 0x2000 + 4i
     - COUNTER_CLR
     - RO
     - 0
     - counter i, cleared by the read
   * - 0x3400 + 4w
     - SERVO_WINDOW
     - unit
     - unit
     - word w of the ``wc_servo`` window (see Unit register windows)
   * - 0x3800 + 4w
     - VCLK_WINDOW
     - unit
     - unit
     - word w of the ``wc_vclk`` window
   * - 0x3C00 + 4w
     - TIO_WINDOW
     - unit
     - unit
     - word w of the ``wc_tio`` window

``PRIORITY_D`` and ``CLOCK_QUALITY_D`` give the system's own priority vector
in domain d to ``wc_bmca`` through the register image (``priority1``,
``clock_class``, ``clock_accuracy``, ``priority2``,
``offset_scaled_log_variance`` and ``time_source``). A change takes effect in
the cycle after the write executes, like every other image field.
A write that changes ``PRIORITY_D``, ``CLOCK_QUALITY_D``, ``CLOCK_ID_*``,
``DOMAIN_ENABLE``, ``EXT_PORT_CFG`` or ``DOMAIN_NUMBER`` makes ``wc_bmca``
select the roles of every domain again. A write of the value already held
starts nothing.

Egress latency of a one-step port
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``EGRESS_LATENCY`` of a port reaches the wire in two ways. It is added to the
converted transmit timestamp of every frame the port reports, and the
port's transmit shim adds it to the shared prepared correction of each
one-step Sync as the one-step slot is loaded. The slot reads the register's
value across its clock crossing without keeping a copy, so a change during a
load could be taken half old and half new and give a wrong correctionField.

To avoid that, a write of ``EGRESS_LATENCY`` of port p is ignored while
``ONE_STEP_ENABLE`` bit p is set, and also while a slot load of port p is in
flight, that is from the message engine's slot request to the shim's answer.
The write gets OKAY and the register reads back its old value. A load is only
started while the bit is set, but one started just before the bit is
cleared runs on until the shim answers. That takes at most two handshakes
across the port's clock crossing (a slot clear ahead of the load, then the
load), so under 100 ns on GMII.

The hold ends early when the port goes down during the load, because the
message engine then gives the load up at once (``slot_valid`` falls). A write
taken after that can change the latency while the shim still copies the
slot, but the give-up also sends a slot clear behind the load, and no frame
of the port can take that slot in between, so a torn value is never sent.

To change the latency of a one-step port, software clears its bit in
``ONE_STEP_ENABLE``, writes ``EGRESS_LATENCY``, reads it back, writes it again
if it did not take, and then sets the bit again. The port's Syncs go
two-step in the meantime. For example, with port 3 in one-step, a write of
0x0064_0000 (100 ns) to 0x0164 leaves the register at its old value. After
``ONE_STEP_ENABLE`` bit 3 is cleared and any load of port 3 has been
answered, the same write takes effect.

Counters
--------

The counters sit in one 256 x 32 RAM. Counter ``i = 24p + 8k + c`` counts
messages of port ``p`` by kind ``k`` (0 received, 1 sent, 2 discarded) and
message slot ``c``: 0 Sync, 1 Follow_Up, 2 Pdelay_Req, 3 Pdelay_Resp, 4
Pdelay_Resp_Follow_Up, 5 Announce, 6 Signaling and 7 any other messageType.
Counter ``240 + p`` counts the one-step fallbacks of the transmit shim of
port ``p`` (a one-step Sync sent with twoStepFlag set).

Events of ``wc_servo`` and ``wc_tio`` belong to no port and no message, so
they count by reason in three block counters, whatever their port, kind and
messageType fields hold:

.. list-table::
   :header-rows: 1

   * - Counter
     - Counts
   * - 250
     - domain clock steps (``RSN_STEP``)
   * - 251
     - event FIFO overflows (``RSN_EVENT_OVERFLOW``)
   * - 252
     - servo and time I/O events with any other reason

Block events never change ``LAST_DISCARD``. Any other counter number is
unmapped. For example, Follow_Up messages discarded on port 3 are
counter 3 x 24 + 16 + 1 = 89, at address 0x1164.

The receive dispatch gives one event for every frame, received or discarded,
except a frame that the port unit drops whole while its FIFO is backed up,
which is not counted. ``wc_msg`` gives one for every frame whose ``tlast``
the MAC takes, and each unit one for every message or request it discards. A message that
dispatch hands on and its consumer then discards is therefore counted as
received and as discarded. ``wc_csr`` adds one to the counter an event
names. Events are taken round robin into
a four-entry queue and counted by a read, an increment and a write back, so
the pipeline counts one event every two cycles. A fallback pulse is held as a
pending count of up to 15 per port until its turn, more than the nine frames
that a 10 Gb/s port can pass during a clear.

``LAST_DISCARD`` holds the last discard event to enter the counter pipeline.
Its reason field is the ``wc_cnt_reason_e`` code of the unit that discarded
the message:

.. list-table::
   :header-rows: 1

   * - Code
     - Reason
     - Code
     - Reason
   * - 0
     - none
     - 13
     - Follow_Up late
   * - 1
     - FCS error
     - 14
     - Follow_Up timeout
   * - 2
     - receive FIFO overflow
     - 15
     - Sync receipt timeout
   * - 3
     - truncated
     - 16
     - replaced by a newer request
   * - 4
     - bad header
     - 17
     - report with no record
   * - 5
     - bad length
     - 18
     - dropped by the MAC
   * - 6
     - type not handled
     - 19
     - Pdelay response mismatch
   * - 7
     - domain not enabled
     - 20
     - multiple Pdelay responses
   * - 8
     - own frame
     - 21
     - Pdelay response lost
   * - 9
     - consumer busy
     - 22
     - link down
   * - 10
     - not from the slave port
     - 23
     - path-trace loop
   * - 11
     - Follow_Up early
     - 24
     - one-step fallback
   * - 12
     - Follow_Up duplicate
     - 25
     - stepsRemoved 255 or more
   * -
     -
     - 26
     - port not capable in the domain
   * -
     -
     - 27
     - Announce receipt timeout
   * -
     -
     - 28
     - gPTP-capable receipt timeout of the neighbor
   * -
     -
     - 30
     - one-step Sync marked bad by the transmit shim

No discard carries code 9 or 24. The servo is the only unit that uses code 9,
and its events go to block counter 252, while a one-step fallback is counted
in counter ``240 + p`` with no reason.

After a core reset, and after ``CNT_CTRL.CLEAR``, the block waits until the
counter pipeline is empty and then writes zero to all 256 words, one per
cycle. ``CNT_CTRL.BUSY`` is set until the last word is written. Events that
are still queued when the clear starts are counted after it, so software that
needs a clean start should clear while traffic is stopped or use
``COUNTER_CLR``.

No event is counted during the clear. Once four events wait in the queue,
``cnt_ready`` stays low until the clear ends, for up to about 260 cycles
(0.58 us). Every unit then holds its next event, which stops the receive
parser, and a port does not start its next frame until the count of its last
one is taken. So a clear under traffic delays reception and transmission by up
to that time.

Interrupts
----------

``IRQ_STATUS`` has one bit per cause. A unit sets a bit with a one-cycle
pulse, software clears it by writing one, and a set in the same cycle as the
clear wins. ``irq`` is a registered level, high when any bit is set in both
``IRQ_STATUS`` and ``IRQ_ENABLE``. It follows a set or a clear by one cycle.

.. list-table::
   :header-rows: 1

   * - Bit
     - Cause
     - Raised by
   * - 0
     - transmit report with no matching record
     - ``wc_msg``
   * - 1
     - asCapable of a port changed
     - ``wc_pdelay``
   * - 2
     - an effective port role changed
     - ``wc_bmca``
   * - 3
     - Sync receipt timeout
     - ``wc_sync``
   * - 4
     - Follow_Up request refused
     - ``wc_msg``
   * - 5
     - Pdelay initiator stopped after repeated multiple responses
     - ``wc_pdelay``
   * - 6
     - receive FIFO overflow
     - ``wc_rx_dispatch``
   * - 7
     - domain clock stepped
     - ``wc_servo``
   * - 8
     - event FIFO overflow
     - ``wc_tio``
   * - 9
     - servo lock state of a domain changed
     - ``wc_servo``
   * - 10
     - a neighbor stopped or started being gPTP-capable in a domain
     - ``wc_bmca``
   * - 11
     - grandmaster or slave port of a domain changed
     - ``wc_bmca``
   * - 12
     - a domain entered holdover
     - ``wc_servo``
   * - 13
     - event FIFO went from empty to not empty
     - ``wc_tio``

Port roles
----------

Roles are decided per domain by the best master clock algorithm, or by
external port configuration where ``EXT_PORT_CFG`` is set for the domain. The
BMCA specification gives the rules, the timing and the Announce and Signaling
messages involved. In short:

- A port is *capable* in domain ``d`` when it is up and asCapable
  (``PORT_UP`` and ``AS_CAPABLE``), ``DOMAIN_ENABLE`` is set for ``d`` and,
  unless the domain's number is 0, its neighbor has sent a Signaling message
  with the gPTP-capable TLV in that domain within the gPTP-capable receipt
  timeout. A port that is not capable is disabled in the domain.
- In a BMCA domain the roles follow from the received Announce messages and
  the ``PRIORITY_D`` and ``CLOCK_QUALITY_D`` registers with ``CLOCK_ID``. A
  role change shows in ``ROLE_D`` within 200 cycles of its cause once no other
  event intervenes.
- In an externally configured domain the role of a capable port is its
  ``DESIRED_ROLE``. ``ROLE_D`` follows a change of any input by one cycle.

Announce and Signaling frames are never starved by other traffic. Once the
BMCA unit asks for one on a port that is up and has a free transmit slot, the
frame is built within 64 core cycles (142 ns), however many Sync, Follow_Up
and Pdelay requests wait on the ports, and then streamed as the port's MAC
takes it (transmit specification, Scheduling).

Interrupt cause 2 is raised in the cycle ``ROLE_D`` changes. Cause 11 is raised
when the grandmaster or the slave port of an enabled domain changes, and cause
10 when a neighbor becomes gPTP-capable in a domain or its gPTP-capable
receipt timeout fires. Neighbor detection runs on every port that is up, in
every enabled domain, asCapable or not, so a neighbor that sends nothing also
raises cause 10 once per domain.

Pins, time bus and unit windows
-------------------------------

``pps_out``, ``trigger_out`` and the event FIFO are specified in the time I/O
specification, with the registers of the ``0x3C00`` window. ``time_seconds``
and ``time_nanoseconds`` carry the running copy of the domain in
``TIME_BUS_DOMAIN``, and ``time_valid`` is high while that copy holds the
selected domain, the domain clock is valid and its servo is locked or this
system is its grandmaster. The ``0x3400`` and ``0x3800`` windows are
specified in the domain clock and servo specification.
