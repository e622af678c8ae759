Unit interfaces
===============

Every unit takes the build configuration ``CFG`` (``wc_pkg::wc_cfg_t``) as a
parameter and the register image ``regs`` (``wc_pkg::wc_regs_t``) as an input.
Modules that carry a request or response struct take it as a type parameter
whose default is the ``wc_pkg`` type. Port counts below are ``NP =
CFG.num_ports`` and ``ND = CFG.num_domains``. The core clock is ``clk`` with
its active-low asynchronous reset ``rst_n``.

Handshakes
----------

A ``*_valid``/``*_ready`` pair transfers one item in every cycle where both are
high. The sender holds the item and ``valid`` until it is taken. Responses
named ``*_rsp_valid`` have no ready and must be taken in the cycle they appear.
Per-port vectors are indexed by port number. There are two exceptions to the
holding rule. The output of ``wc_rx_dispatch`` may withdraw an offer that was
not taken, to serve another consumer first, so a consumer must never rely on
``valid`` staying high (see the receive path specification). The FIFOs that a
port hands to the core (``stamp_valid`` of ``wc_port_tx``, ``word_valid`` of
``wc_port_rx``) are flushed when the port half that writes them is reset, so
an item on offer can vanish untaken. ``tx_up`` or ``rx_up`` falls in the same
cycle, and the core takes that as link down.

Common signals
--------------

``port_up[NP]``
   Core-domain level per port. High when ``link_up`` is high, the port is
   enabled in ``regs.port_enable`` and both halves of the port are out of
   reset. A falling edge is a link-down event for every unit.

``port_role``
   ``wc_role_vec_t``, ``port_role[d][p]`` is the effective role of port ``p``
   in domain index ``d``. Driven by ``wc_bmca``.

``as_capable[NP]``
   asCapableAcrossDomains per port, driven by ``wc_pdelay``.

``tmr_valid``, ``tmr`` (``wc_tmr_evt_t``)
   Timer events broadcast by ``wc_msg``, one per cycle. Every unit takes the
   kinds it owns and ignores the rest. ``stop`` is unused in events.

``tmr_set_valid``, ``tmr_set`` (``wc_tmr_evt_t``), ``tmr_set_ready``
   A unit restarts (``stop`` = 0) or stops (``stop`` = 1) one of its receipt
   timers in ``wc_msg``.

``cnt_valid``, ``cnt`` (``wc_cnt_evt_t``), ``cnt_ready``
   Counter events from a unit to ``wc_csr``. A unit holds one event until it is
   taken and must not lose events while ``cnt_ready`` is low for up to 16
   cycles (a small queue is enough).

``irq_set[NUM_IRQ]``
   One-cycle pulses of interrupt causes to ``wc_csr``.

Unit register windows
---------------------

Units that keep their own settings are reached from ``wc_csr`` through a
register window of 256 words: ``wc_servo`` at ``0x3400``, ``wc_vclk`` at
``0x3800`` and ``wc_tio`` at ``0x3C00``. The window channel is
``ureg_valid``, ``ureg`` (``wc_ureg_req_t``), ``ureg_ready``,
``ureg_rsp_valid``, ``ureg_rsp`` (``wc_ureg_rsp_t``), with the rules of the
port-domain channel: ``addr`` is the word offset in the window, a write is
done when the unit accepts it, and a read is done when the unit returns
``ureg_rsp`` for exactly one cycle. The unit answers every read, with zero
for an offset it does not use, and a read may have side effects (a FIFO pop).

Unit ports
----------

``wc_lclk``::

   clk, rst_n, regs
   load_valid, load_time (wc_time_t)      software load, only while every port is disabled
   now (wc_time_t)                        LocalClock
   count [19:0], count_gray [19:0]        cycle count and its Gray code, same cycle as now

``wc_port_rx #(CFG, XGMII)``::

   rx_clk, rx_rst_n
   rxd [63:0], rxc [7:0]                  XGMII (XGMII = 1)
   rx_dv, rx_er                           GMII (XGMII = 0), data in rxd[7:0]
   count_gray [19:0]                      from wc_lclk, synchronized inside
   clk, rst_n
   word_valid, word (wc_rx_word_t), word_ready
   rx_up                                  core-domain level: the receive half is out of reset

``wc_port_tx #(CFG, XGMII)``::

   tx_clk, tx_rst_n
   txd_in [63:0], txc_in [7:0], tx_en_in, tx_er_in        from the MAC
   txd_out [63:0], txc_out [7:0], tx_en_out, tx_er_out    to the PHY
   count_gray [19:0]
   clk, rst_n
   stamp_valid, stamp (wc_tx_stamp_t), stamp_ready        report FIFO read side
   slot_valid, slot (wc_onestep_slot_t), slot_ready       one-step slot load, started while slot_busy is low,
                                                          slot held until slot_ready
   slot_clear                                             core-domain pulse: drop the slot unless a frame took it
   slot_busy                                              core-domain level, from the load until the slot is released
   tx_up                                                  the transmit half is out of reset
   fallback_count_pulse                                   core-domain pulse per fallback

``wc_alu #(CFG, req_t, rsp_t)``::

   clk, rst_n, regs, now (wc_time_t), count [19:0]
   req_valid [NUM_ALU_CLIENTS], req [NUM_ALU_CLIENTS] (req_t), req_ready [NUM_ALU_CLIENTS]
   rsp_valid [NUM_ALU_CLIENTS], rsp [NUM_ALU_CLIENTS] (rsp_t)

Client index is ``wc_alu_client_e``. Operations are defined in the
arithmetic section of the specification.

``wc_rx_dispatch #(CFG)``::

   clk, rst_n, regs, port_up [NP]
   in_valid [NP], in_word [NP] (wc_rx_word_t), in_ready [NP]
   msg (wc_rx_msg_t)
   sync_valid, sync_ready          Sync, Follow_Up
   pdelay_valid, pdelay_ready      Pdelay_Req, Pdelay_Resp, Pdelay_Resp_Follow_Up
   pdelay_hold                     offer kept while wc_pdelay works on it
   bmca_valid, bmca_ready          Announce, Signaling
   pt_valid, pt (wc_pt_entry_t)    path-trace stream, no back-pressure
   cnt_valid, cnt, cnt_ready
   irq_set

``wc_pdelay #(CFG)``::

   clk, rst_n, regs, port_up [NP]
   rx_valid, rx (wc_rx_msg_t), rx_ready, rx_hold
   tmr_valid, tmr
   tx_valid, tx (wc_tx_req_t), tx_ready
   rpt_valid, rpt (wc_tx_rpt_t), rpt_ready
   alu_req_valid, alu_req, alu_req_ready, alu_rsp_valid, alu_rsp
   lookup_valid, lookup (wc_pd_lookup_req_t), lookup_ready
   lookup_rsp_valid, lookup_rsp (wc_pd_lookup_rsp_t)
   as_capable [NP]
   cnt_valid, cnt, cnt_ready, irq_set

``wc_sync #(CFG)``::

   clk, rst_n, regs, port_up [NP], port_role, as_capable [NP]
   rx_valid, rx (wc_rx_msg_t), rx_ready
   tmr_valid, tmr, tmr_set_valid, tmr_set, tmr_set_ready
   tx_valid, tx (wc_tx_req_t), tx_ready
   tx_retry                                                              Follow_Up handed back
   tx_replace_valid, tx_replace_ports [NP]                               from wc_msg, pending Syncs a request replaces or withdraws
   fup_owed [NP][ND][1:0]                                                to wc_msg, Follow_Ups still owed per port and domain, up to 2
   rpt_valid, rpt (wc_tx_rpt_t), rpt_ready
   alu_req_valid, alu_req, alu_req_ready, alu_rsp_valid, alu_rsp       relay channel
   os_alu_req_valid, os_alu_req, os_alu_req_ready, os_alu_rsp_valid, os_alu_rsp    one-step channel
   count [19:0]                                                          from wc_lclk
   lookup_valid, lookup, lookup_ready, lookup_rsp_valid, lookup_rsp     to wc_pdelay
   ctx_valid, ctx (wc_ctx_req_t), ctx_ready, ctx_rsp_valid, ctx_rsp     context RAM
   servo_valid, servo (wc_servo_sample_t)
   gm_change [ND]                                                        from wc_bmca, pulse
   sync_timeout [ND]                                                     pulse, to wc_servo and wc_bmca
   gm_self [ND]                                                          from wc_bmca, level
   anchor [ND], anchor_valid [ND]                                        from wc_vclk
   cnt_valid, cnt, cnt_ready, irq_set

``wc_msg #(CFG, slot_t)``::

   clk, rst_n, regs, port_up [NP], port_role, now (wc_time_t)
   count [19:0]                                    from wc_lclk
   sync_tx_valid, sync_tx, sync_tx_ready           requests from wc_sync
   sync_tx_retry                                   Follow_Up handed back
   sync_replace_valid, sync_replace_ports [NP]     to wc_sync, pending Syncs a request replaces or withdraws
   fup_owed [NP][ND][1:0]                          from wc_sync, Follow_Ups still owed per port and domain
   pdelay_tx_valid, pdelay_tx, pdelay_tx_ready     requests from wc_pdelay
   bmca_tx_valid, bmca_tx, bmca_tx_ready           requests from wc_bmca
   bmca_tx_retry, bmca_tx_room [NP]                request handed back, ports with room
   bmca_tx_hold [ND]                               from wc_bmca, the domain's Announces wait
   tmr_valid, tmr
   sync_tmr_set_valid, sync_tmr_set, sync_tmr_set_ready
   bmca_tmr_set_valid, bmca_tmr_set, bmca_tmr_set_ready
   ctx_valid, ctx, ctx_ready, ctx_rsp_valid, ctx_rsp    wc_sync's context port
   rpt (wc_tx_rpt_t), sync_rpt_valid, sync_rpt_ready, pdelay_rpt_valid, pdelay_rpt_ready,
       bmca_rpt_valid, bmca_rpt_ready
   stamp_valid [NP], stamp [NP] (wc_tx_stamp_t), stamp_ready [NP]
   slot_valid [NP], slot [NP] (slot_t), slot_ready [NP]    one-step slot loads
   slot_busy [NP], slot_clear [NP]                 slot state, and a pulse that drops a slot
   pt_rd_valid, pt_rd_domain, pt_rd_beat [7:0], pt_rd_ready, pt_rd_data [63:0]   path-trace beats
   pt_len [ND][7:0], pt_busy [ND]                  path length per domain, Announce held in a slot
   m_axis_tdata [NP][63:0], m_axis_tkeep [NP][7:0], m_axis_tlast [NP],
       m_axis_tuser [NP][7:0], m_axis_tvalid [NP], m_axis_tready [NP]
   cpl_valid [NP], cpl_tag [NP][7:0], cpl_dropped [NP]
   pdcfg_valid, pdcfg (wc_pdcfg_req_t), pdcfg_ready, pdcfg_rsp_valid, pdcfg_rsp
   cnt_valid, cnt, cnt_ready, irq_set

``wc_bmca #(CFG)``::

   clk, rst_n, regs, port_up [NP], as_capable [NP]
   rx_valid, rx (wc_rx_msg_t), rx_ready            Announce and Signaling
   pt_valid, pt
   pdcfg_valid, pdcfg, pdcfg_ready, pdcfg_rsp_valid, pdcfg_rsp
   tmr_valid, tmr, tmr_set_valid, tmr_set, tmr_set_ready
   tx_valid, tx (wc_tx_req_t), tx_ready            Announce and Signaling requests to wc_msg
   tx_retry, tx_room [NP]                          request handed back, ports with room
   tx_hold [ND]                                    the domain's Announces wait for its path
   sync_timeout [ND]                               from wc_sync, pulse
   pt_rd_valid, pt_rd_domain, pt_rd_beat, pt_rd_ready, pt_rd_data
   pt_len [ND], pt_busy [ND]
   port_role (wc_role_vec_t), gm_change [ND], gm_self [ND]
   cnt_valid, cnt, cnt_ready, irq_set

The BMCA specification gives the behaviour of these ports. A request on
``tx`` is held until ``wc_msg`` has built its frame, and ``wc_msg`` reads its
body in place. ``wc_msg`` hands a request back, with ``tx_ready`` and
``tx_retry`` high together, when its port has no free slot, and ``wc_bmca``
then asks again once ``tx_room`` of the port is high. It also hands back an
Announce that it has not picked while ``tx_hold`` of its domain is high.

``wc_csr #(CFG)``::

   clk, rst_n
   s_axil_* (AXI4-Lite slave, 32-bit data, 16-bit address)
   regs (wc_regs_t)
   lclk_load_valid, lclk_load_time, now
   cnt_valid [NUM_CNT_SRC], cnt [NUM_CNT_SRC], cnt_ready [NUM_CNT_SRC]
   irq_set [NUM_IRQ_SRC][NUM_IRQ]
   msg_pdcfg_*, bmca_pdcfg_*                       per-port-domain window
   servo_ureg_*, vclk_ureg_*, tio_ureg_*           unit register windows
   port_up [NP], as_capable [NP], port_role        status registers
   slot_loading [NP]                               a one-step slot load of the port is in flight
   irq

``wc_vclk #(CFG)``::

   clk, rst_n, regs, now (wc_time_t)
   upd_valid, upd (wc_vclk_update_t), upd_ready     one update from wc_servo
   anchor [ND] (wc_vclk_anchor_t)                   current anchor of every domain
   anchor_valid [ND]                                the domain clock has been set
   anchor_changed [ND]                              pulse in the cycle a new anchor applies
   bus_time (wc_time_t), bus_valid                  running copy of regs.time_bus_domain
   ureg_*                                           register window
   cnt_valid, cnt, cnt_ready, irq_set

``wc_servo #(CFG)``::

   clk, rst_n, regs, now (wc_time_t)
   sample_valid, sample (wc_servo_sample_t)         paired Sync on the slave port, from wc_sync
   gm_change [ND], sync_timeout [ND]                pulses: grandmaster lost or changed
   gm_self [ND]                                     this system is grandmaster of the domain
   anchor [ND], anchor_valid [ND]                   from wc_vclk
   alu_req_valid, alu_req, alu_req_ready, alu_rsp_valid, alu_rsp       servo channel
   upd_valid, upd (wc_vclk_update_t), upd_ready     to wc_vclk
   locked [ND], holdover [ND]                       levels
   ureg_*                                           register window
   cnt_valid, cnt, cnt_ready, irq_set

``wc_vclk`` raises no counter events or interrupts, so its ``cnt_valid`` and
``irq_set`` stay low. It takes an update only in the cycle where ``now`` equals
the update's ``anchor.local_time``, and ``upd_ready`` is high from the second
cycle after reset. ``wc_servo`` takes one more parameter, ``SLOT_LOG``, the
length of its re-anchor slot (2^26 cycles in the product). The servo
re-anchors every valid domain at least every 0.6 s unless the other ALU
clients starve its channel. Both units are specified in :doc:`clocks`.

``wc_tio #(CFG)``::

   clk, rst_n, regs, now (wc_time_t)
   event_in [4]                                     asynchronous pins, synchronized inside
   anchor [ND], anchor_valid [ND], anchor_changed [ND]    from wc_vclk
   bus_time, bus_valid                              from wc_vclk
   locked [ND], gm_self [ND]
   alu_req_valid, alu_req, alu_req_ready, alu_rsp_valid, alu_rsp       time I/O channel
   pps_out [ND], trigger_out [ND][2]
   time_seconds [47:0], time_nanoseconds [29:0], time_valid
   ureg_*                                           register window
   cnt_valid, cnt, cnt_ready, irq_set

``wc_tio`` is specified in :doc:`time_io`. ``event_in`` is taken straight from
the pins, so the top must not synchronize it again.

``wc_sync`` gains ``sync_timeout [ND]`` (pulse at a Sync receipt timeout of
the domain's slave port) and ``gm_self [ND]``. ``gm_self [ND]`` of
``wc_bmca`` is a level that is high while this system is grandmaster of the
domain, by the BMCA or by external configuration with no slave port.

Top-level connections
---------------------

``wc_gptp`` connects the units by name. Besides the core reset synchronizer,
the ``link_up`` synchronizer and the port-state register it holds no logic of
its own. The one-step path is wired as follows, with no constant on any slot
input.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Signal
     - Connection
   * - ``slot_valid[p]``, ``slot[p]``, ``slot_clear[p]``
     - from ``wc_msg`` to the transmit shim of port p
   * - ``slot_ready[p]``, ``slot_busy[p]``
     - from the transmit shim of port p to ``wc_msg``
   * - ``count``
     - binary cycle count of ``wc_lclk`` to ``wc_msg``, ``wc_sync`` and
       ``wc_alu``
   * - ``regs``
     - the register image of ``wc_csr``, unchanged, to every unit, so
       ``ONE_STEP_ENABLE`` reaches ``wc_sync`` and ``wc_msg`` as written
   * - ``os_alu_req_*``, ``os_alu_rsp_*``
     - the one-step prepare of ``wc_sync`` on the ALU's ``ALU_CLIENT_ONESTEP``
       channel
   * - ``slot_loading[p]`` of ``wc_csr``
     - ``slot_valid[p]``, so that ``EGRESS_LATENCY`` of the port holds while
       a load that may read it is in flight
   * - ``fallback_count_pulse[p]``
     - to the fallback counter of port p in ``wc_csr``

``slot[p].latency`` is ``EGRESS_LATENCY`` of port p as the register image
holds it, and the shim adds it to ``prepared`` as it takes the load. The
message engine starts a load only while ``port_up[p]`` is high, and gives it
up when ``port_up[p]`` falls, which it does whenever ``tx_up[p]`` falls,
because ``port_up`` is a register of ``tx_up`` among others.
