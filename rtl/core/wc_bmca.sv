// Best master clock selection, Announce and Signaling, and neighbor detection.
// The sequencer keeps the port priority vectors and runs the selection of each
// domain, the path unit keeps the path traces, and this level holds the
// neighbor state, the external port configuration, the effective roles and the
// counter and timer channels that the two share.
module wc_bmca
  import wc_pkg::*;
  import wc_bmca_pkg::*;
#(
    parameter wc_cfg_t CFG = WC_CFG_PRODUCT,
    parameter type rx_msg_t = wc_rx_msg_t,
    parameter type tx_req_t = wc_tx_req_t,
    parameter type pdcfg_req_t = wc_pdcfg_req_t,
    parameter type pdcfg_rsp_t = wc_pdcfg_rsp_t,
    parameter type cnt_evt_t = wc_cnt_evt_t,
    localparam int unsigned NP = CFG.num_ports,
    localparam int unsigned ND = CFG.num_domains
) (
    input logic     clk,
    input logic     rst_n,
    input wc_regs_t regs,
    input logic     port_up   [NP],
    input logic     as_capable[NP],

    input  logic    rx_valid,
    input  rx_msg_t rx,
    output logic    rx_ready,

    input logic         pt_valid,
    input wc_pt_entry_t pt,

    input  logic       pdcfg_valid,
    input  pdcfg_req_t pdcfg,
    output logic       pdcfg_ready,
    output logic       pdcfg_rsp_valid,
    output pdcfg_rsp_t pdcfg_rsp,

    input  logic        tmr_valid,
    input  wc_tmr_evt_t tmr,
    output logic        tmr_set_valid,
    output wc_tmr_evt_t tmr_set,
    input  logic        tmr_set_ready,

    output logic    tx_valid,
    output tx_req_t tx,
    input  logic    tx_ready,
    input  logic    tx_retry,
    input  logic    tx_room [NP],
    output logic    tx_hold [ND],

    input logic sync_timeout[ND],

    input  logic                    pt_rd_valid,
    input  logic [    DOMAIN_W-1:0] pt_rd_domain,
    input  logic [BEAT_INDEX_W-1:0] pt_rd_beat,
    output logic                    pt_rd_ready,
    output logic [            63:0] pt_rd_data,
    output logic [             7:0] pt_len      [ND],
    input  logic                    pt_busy     [ND],

    output wc_role_vec_t port_role,
    output logic         gm_change[ND],
    output logic         gm_self  [ND],

    output logic     cnt_valid,
    output cnt_evt_t cnt,
    input  logic     cnt_ready,

    output logic [NUM_IRQ-1:0] irq_set
);

  // Per-port and per-domain views of the inputs
  logic [NP-1:0] capable_across;
  logic [NP-1:0] room;
  logic [ND-1:0] sync_timeout_vec;
  logic [ND-1:0] busy;
  logic [ND-1:0] enabled;
  logic [ND-1:0] external;

  logic init_done;

  // Desired roles
  logic [ND-1:0][NP-1:0][1:0] desired;
  logic pdcfg_take;
  logic pdcfg_hit;

  assign pdcfg_ready = init_done;
  assign pdcfg_take = pdcfg_valid && pdcfg_ready;
  assign pdcfg_hit   = pdcfg.field == PDF_DESIRED_ROLE && 32'(pdcfg.port) < NP &&
      32'(pdcfg.domain) < ND;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desired <= '0;
      pdcfg_rsp_valid <= 1'b0;
      pdcfg_rsp <= '0;
    end else begin
      if (pdcfg_take && pdcfg.write && pdcfg_hit)
        desired[pdcfg.domain][pdcfg.port] <= pdcfg.wdata[1:0];
      pdcfg_rsp_valid <= pdcfg_take && !pdcfg.write;
      if (pdcfg_take && !pdcfg.write) begin
        pdcfg_rsp <= '0;
        if (32'(pdcfg.port) < NP) begin
          if (pdcfg_hit) pdcfg_rsp.rdata <= {6'b0, desired[pdcfg.domain][pdcfg.port]};
        end
      end
    end
  end

  // Neighbor state and capability
  logic [ND-1:0][NP-1:0] neighbor;
  logic [ND-1:0][NP-1:0] neighbor_next;
  logic [ND-1:0][NP-1:0] signal_ok;
  logic [ND-1:0][NP-1:0] signal_rise;
  logic [ND-1:0][NP-1:0] capable;
  logic [NP-1:0]         capable_across_q;
  logic [NP-1:0]         port_up_q;
  logic [ND-1:0]         enabled_q;

  always_comb begin
    for (int p = 0; p < NP; p++) begin
      capable_across[p] = port_up[p] && as_capable[p];
      room[p] = tx_room[p];
    end
    for (int d = 0; d < ND; d++) begin
      sync_timeout_vec[d] = sync_timeout[d];
      enabled[d] = regs.domain_enable[d];
      external[d] = regs.external_port_config[d];
      for (int p = 0; p < NP; p++) begin
        // Neighbor detection runs on every port that is up, asCapable or not,
        // so a silent neighbor times out and is counted too
        signal_ok[d][p] = port_up[p] && enabled[d];
        signal_rise[d][p] = signal_ok[d][p] && !(port_up_q[p] && enabled_q[d]);
        capable[d][p] = signal_ok[d][p] && capable_across[p] &&
            (regs.domain_number[d] == 8'd0 || neighbor[d][p]);
      end
    end
  end

  // External port configuration
  logic [ND-1:0][    NP-1:0][1:0] ext_role;
  logic [ND-1:0]                  ext_slave_valid;
  logic [ND-1:0][PORT_W-1:0]      ext_slave;

  always_comb begin
    for (int d = 0; d < ND; d++) begin
      ext_slave_valid[d] = 1'b0;
      ext_slave[d] = '0;
      for (int p = NP - 1; p >= 0; p--) begin
        ext_role[d][p] = capable[d][p] ? desired[d][p] : ROLE_DISABLED;
        if (ext_role[d][p] == ROLE_SLAVE) begin
          ext_slave_valid[d] = 1'b1;
          ext_slave[d] = PORT_W'(p);
        end
      end
    end
  end

  // Update triggers: changes of capability, found from their causes, and
  // register writes. Every register that matters is folded in with its fields
  // at their bit positions in that register, so one register write always
  // changes the fold.
  logic [  31:0] fold;
  logic [  31:0] fold_q;
  logic [ND-1:0] update_request;

  always_comb begin
    fold = regs.clock_identity[31:0] ^ regs.clock_identity[63:32] ^
        32'(regs.domain_enable) ^ 32'(regs.external_port_config);
    for (int d = 0; d < ND; d++) begin
      fold = fold ^ {regs.priority2[d], regs.clock_accuracy[d], regs.clock_class[d],
                     regs.priority1[d]};
      fold = fold ^ {8'h00, regs.time_source[d], regs.offset_scaled_log_variance[d]};
      fold[8*d+:8] = fold[8*d+:8] ^ regs.domain_number[d];
    end
    for (int d = 0; d < ND; d++) begin
      update_request[d] = capable_across != capable_across_q || fold != fold_q ||
          neighbor_next[d] != neighbor[d];
    end
  end

  // Sequencer
  logic                                        role_commit;
  logic             [DOMAIN_W-1:0]             role_domain;
  logic             [      NP-1:0][       1:0] role_value;
  logic             [      ND-1:0]             slave_valid;
  logic             [      ND-1:0][PORT_W-1:0] slave_port;
  logic             [      ND-1:0]             seq_gm_change;
  logic                                        seq_slave_event;
  logic             [DOMAIN_W-1:0]             seq_slave_domain;
  logic                                        seq_slave_self;
  logic                                        refresh_valid;
  wc_bmca_refresh_t                            refresh;
  logic             [      ND-1:0]             path_wait;
  logic                                        restart_valid;
  wc_tmr_evt_t                                 restart;
  logic                                        restart_ready;
  logic                                        seq_rx_ready;
  logic                                        seq_evt_valid;
  cnt_evt_t                                    seq_evt;
  logic                                        seq_evt_ready;
  logic             [      ND-1:0]             forget;

  // Slave ports of external domains as port_role shows them, one cycle after
  // their inputs, and their path events
  logic             [      ND-1:0]             external_q;
  logic             [      ND-1:0]             ext_slave_valid_q;
  logic             [      ND-1:0][PORT_W-1:0] ext_slave_q;
  logic             [      ND-1:0]             ext_event_pending;
  logic             [      ND-1:0]             seq_path_wait;

  // An external slave change shows in the sequencer with its pending event
  assign seq_path_wait = path_wait | ext_event_pending;

  // Announces of a waiting domain, a domain changing mode included, are held
  // back here and in the message engine. The slave event joins in, because the
  // path shows it one cycle after the new slave port.
  always_comb begin
    for (int d = 0; d < ND; d++) begin
      tx_hold[d] = seq_path_wait[d] || forget[d] ||
          (seq_slave_event && seq_slave_domain == DOMAIN_W'(d));
    end
  end

  wc_bmca_seq #(
      .CFG(CFG),
      .rx_msg_t(rx_msg_t),
      .tx_req_t(tx_req_t),
      .cnt_evt_t(cnt_evt_t)
  ) u_seq (
      .clk               (clk),
      .rst_n             (rst_n),
      .regs              (regs),
      .capable           (capable),
      .signal_ok         (signal_ok),
      .external          (external),
      .forget            (forget),
      .ext_slave_valid   (ext_slave_valid_q),
      .ext_slave         (ext_slave_q),
      .port_role         (port_role),
      .path_wait         (seq_path_wait),
      .update_request    (update_request),
      .sync_timeout      (sync_timeout_vec),
      .rx_valid          (rx_valid),
      .rx                (rx),
      .rx_ready          (seq_rx_ready),
      .tmr_valid         (tmr_valid),
      .tmr               (tmr),
      .restart_valid     (restart_valid),
      .restart           (restart),
      .restart_ready     (restart_ready),
      .tx_valid          (tx_valid),
      .tx                (tx),
      .tx_ready          (tx_ready),
      .tx_retry          (tx_retry),
      .tx_room           (room),
      .role_commit       (role_commit),
      .role_domain       (role_domain),
      .role_value        (role_value),
      .slave_valid       (slave_valid),
      .slave_port        (slave_port),
      .gm_change         (seq_gm_change),
      .slave_event       (seq_slave_event),
      .slave_event_domain(seq_slave_domain),
      .slave_event_self  (seq_slave_self),
      .refresh_valid     (refresh_valid),
      .refresh           (refresh),
      .init_done         (init_done),
      .evt_valid         (seq_evt_valid),
      .evt               (seq_evt),
      .evt_ready         (seq_evt_ready)
  );

  // Slave ports and path events of external domains
  logic [      ND-1:0] ext_gm_change;
  logic                path_event;
  logic [DOMAIN_W-1:0] path_event_domain;
  logic                path_event_self;
  logic                ext_event_take;
  logic [DOMAIN_W-1:0] ext_event_domain;

  always_comb begin
    for (int d = 0; d < ND; d++) begin
      ext_gm_change[d] = external[d] && external_q[d] && enabled[d] &&
          (ext_slave_valid[d] != ext_slave_valid_q[d] ||
           (ext_slave_valid[d] && ext_slave[d] != ext_slave_q[d]));
      forget[d] = external[d] != external_q[d];
    end
    ext_event_domain = '0;
    for (int d = ND - 1; d >= 0; d--) if (ext_event_pending[d]) ext_event_domain = DOMAIN_W'(d);
    ext_event_take = ext_event_pending != '0 && !seq_slave_event;
    path_event = seq_slave_event || ext_event_take;
    path_event_domain = seq_slave_event ? seq_slave_domain : ext_event_domain;
    path_event_self = seq_slave_event ? seq_slave_self :
        !(external[ext_event_domain] && ext_slave_valid[ext_event_domain]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      external_q <= '0;
      ext_slave_valid_q <= '0;
      ext_slave_q <= '0;
      ext_event_pending <= '0;
    end else begin
      external_q <= external;
      ext_slave_valid_q <= ext_slave_valid;
      ext_slave_q <= ext_slave;
      if (ext_event_take) ext_event_pending[ext_event_domain] <= 1'b0;
      for (int d = 0; d < ND; d++) begin
        if (forget[d] || (external[d] && (ext_slave_valid[d] != ext_slave_valid_q[d] ||
                                           ext_slave[d] != ext_slave_q[d]))) begin
          ext_event_pending[d] <= 1'b1;
        end
      end
    end
  end

  // Path trace
  logic [ND-1:0][7:0] path_len;
  logic [NP-1:0]      slave_any;

  always_comb begin
    slave_any = '0;
    for (int d = 0; d < ND; d++) begin
      busy[d] = pt_busy[d] || (tx_valid && tx.kind == TXK_ANNOUNCE && tx.domain == DOMAIN_W'(d));
      if (external[d] ? ext_slave_valid[d] : slave_valid[d]) begin
        slave_any[external[d]?ext_slave[d] : slave_port[d]] = 1'b1;
      end
      pt_len[d] = path_len[d];
    end
  end

  wc_bmca_path #(
      .CFG(CFG)
  ) u_path (
      .clk               (clk),
      .rst_n             (rst_n),
      .clock_identity    (regs.clock_identity),
      .pt_valid          (pt_valid),
      .pt                (pt),
      .slave_any         (slave_any),
      .refresh_valid     (refresh_valid),
      .refresh           (refresh),
      .slave_event       (path_event),
      .slave_event_domain(path_event_domain),
      .slave_event_self  (path_event_self),
      .busy              (busy),
      .rd_valid          (pt_rd_valid),
      .rd_domain         (pt_rd_domain),
      .rd_beat           (pt_rd_beat),
      .rd_ready          (pt_rd_ready),
      .rd_data           (pt_rd_data),
      .path_len          (path_len),
      .path_wait         (path_wait)
  );

  // Signaling receive
  logic                    rx_signaling;
  logic                    sig_take;
  logic                    tlv_ok;
  logic     [DOMAIN_W-1:0] rx_domain;
  logic     [  PORT_W-1:0] rx_port;
  logic                    top_evt_valid;
  cnt_evt_t                top_evt;
  logic                    top_evt_ready;

  assign rx_domain = rx.domain;
  assign rx_port = rx.port;
  assign rx_signaling = rx.msg_type == MSG_SIGNALING;
  // Bytes 44 to 53 of the message sit in body bits 207:128
  assign tlv_ok = rx.body[207:192] == TLV_ORG_DO_NOT_PROPAGATE &&
      rx.body[191:176] == GPTP_CAPABLE_LENGTH && rx.body[175:152] == ORG_ID_IEEE_802_1 &&
      rx.body[151:128] == GPTP_CAPABLE_SUBTYPE;
  assign sig_take = rx_valid && rx_signaling && init_done && !top_evt_valid;
  assign rx_ready = sig_take || seq_rx_ready;

  // Neighbor flags, Signaling receipt restarts and timeout counts
  logic [      ND-1:0][NP-1:0] restart_pending;
  logic [      ND-1:0][NP-1:0] timeout_pending;
  logic [      ND-1:0][NP-1:0] tmr_hit;
  logic                        neighbor_irq;
  logic                        timeout_found;
  logic [DOMAIN_W-1:0]         timeout_domain;
  logic [  PORT_W-1:0]         timeout_port;

  always_comb begin
    tmr_hit = '0;
    if (tmr_valid && tmr.kind == TMR_SIGNALING_RX_TIMEOUT && 32'(tmr.domain) < ND &&
        32'(tmr.port) < NP) begin
      tmr_hit[tmr.domain][tmr.port] = 1'b1;
    end
    timeout_found  = timeout_pending != '0;
    timeout_domain = '0;
    timeout_port   = '0;
    for (int d = ND - 1; d >= 0; d--) begin
      for (int p = NP - 1; p >= 0; p--) begin
        if (timeout_pending[d][p]) begin
          timeout_domain = DOMAIN_W'(d);
          timeout_port   = PORT_W'(p);
        end
      end
    end
  end

  // Timer restarts: the sequencer's Announce restart first, then the flags
  logic                restart_found;
  logic [DOMAIN_W-1:0] restart_domain;
  logic [  PORT_W-1:0] restart_port;
  logic                tmr_set_load;
  logic                restart_take_flag;

  always_comb begin
    restart_found  = restart_pending != '0;
    restart_domain = '0;
    restart_port   = '0;
    for (int d = ND - 1; d >= 0; d--) begin
      for (int p = NP - 1; p >= 0; p--) begin
        if (restart_pending[d][p]) begin
          restart_domain = DOMAIN_W'(d);
          restart_port   = PORT_W'(p);
        end
      end
    end
    tmr_set_load = !tmr_set_valid || tmr_set_ready;
    restart_ready = tmr_set_load && restart_valid;
    restart_take_flag = tmr_set_load && !restart_valid && restart_found;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tmr_set_valid <= 1'b0;
      tmr_set <= '0;
    end else if (tmr_set_load) begin
      tmr_set_valid <= restart_valid || restart_found;
      if (restart_valid) begin
        tmr_set <= restart;
      end else begin
        tmr_set.kind   <= TMR_SIGNALING_RX_TIMEOUT;
        tmr_set.port   <= restart_port;
        tmr_set.domain <= restart_domain;
        tmr_set.stop   <= 1'b0;
      end
    end
  end

  // Received port's flags. Each read is guarded by the port range, so that a
  // port index past the tables reads as zero.
  logic rx_port_up;
  logic rx_signal_ok;
  logic rx_neighbor;

  assign rx_port_up   = 32'(rx_port) < NP && port_up[rx_port];
  assign rx_signal_ok = 32'(rx_port) < NP && signal_ok[rx_domain][rx_port];
  assign rx_neighbor  = 32'(rx_port) < NP && neighbor[rx_domain][rx_port];

  // Neighbor flags: set by a gPTP-capable TLV, cleared by its timeout and by a
  // loss of the port or domain
  always_comb begin
    neighbor_next = neighbor & ~tmr_hit & signal_ok;
    if (sig_take && rx_port_up && tlv_ok) begin
      neighbor_next[rx_domain][rx_port] = rx_signal_ok;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      neighbor <= '0;
      capable_across_q <= '0;
      port_up_q <= '0;
      enabled_q <= '0;
      fold_q <= '0;
      restart_pending <= '0;
      timeout_pending <= '0;
      neighbor_irq <= 1'b0;
      top_evt_valid <= 1'b0;
      top_evt <= '0;
    end else begin
      neighbor <= neighbor_next;
      capable_across_q <= capable_across;
      for (int p = 0; p < NP; p++) port_up_q[p] <= port_up[p];
      enabled_q <= enabled;
      fold_q <= fold;
      neighbor_irq <= (tmr_hit & signal_ok) != '0;

      timeout_pending <= (timeout_pending | tmr_hit) & signal_ok;
      restart_pending <= (restart_pending | signal_rise) & signal_ok;
      if (restart_take_flag) restart_pending[restart_domain][restart_port] <= 1'b0;

      if (top_evt_valid && top_evt_ready) top_evt_valid <= 1'b0;
      // Dispatch has counted the message as received, so only a discard gives an event
      if (sig_take) begin
        top_evt.port <= rx_port;
        top_evt.msg_type <= MSG_SIGNALING;
        top_evt.kind <= CNT_DISCARD;
        if (!rx_port_up) begin
          top_evt_valid  <= 1'b1;
          top_evt.reason <= RSN_NOT_CAPABLE;
        end else if (!tlv_ok) begin
          top_evt_valid  <= 1'b1;
          top_evt.reason <= RSN_TYPE;
        end else begin
          restart_pending[rx_domain][rx_port] <= rx_signal_ok;
          if (!rx_neighbor && rx_signal_ok) begin
            neighbor_irq <= 1'b1;
          end
        end
      end else if (!top_evt_valid || top_evt_ready) begin
        if (timeout_found) begin
          top_evt_valid <= 1'b1;
          top_evt.port <= timeout_port;
          top_evt.msg_type <= MSG_SIGNALING;
          top_evt.kind <= CNT_DISCARD;
          top_evt.reason <= RSN_NEIGHBOR_TIMEOUT;
          timeout_pending[timeout_domain][timeout_port] <= 1'b0;
        end
      end
    end
  end

  // Counter events: the sequencer's and this level's, an offer held until taken
  logic evt_hold_seq;
  logic evt_offer_seq;

  always_comb begin
    evt_offer_seq = seq_evt_valid && (evt_hold_seq || !top_evt_valid);
    cnt_valid = seq_evt_valid || top_evt_valid;
    cnt = evt_offer_seq ? seq_evt : top_evt;
    seq_evt_ready = evt_offer_seq && cnt_ready;
    top_evt_ready = !evt_offer_seq && top_evt_valid && cnt_ready;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) evt_hold_seq <= 1'b0;
    else evt_hold_seq <= cnt_valid && !cnt_ready && evt_offer_seq;
  end

  // Effective roles and grandmaster state. A BMCA domain keeps the roles of
  // its last update here, and a port that stops being capable is disabled at
  // once; the update that this queues gives it its role again.
  wc_role_vec_t role_next;
  logic         role_changed;

  always_comb begin
    role_next = '0;
    for (int d = 0; d < ND; d++) begin
      for (int p = 0; p < NP; p++) begin
        if (!capable[d][p]) role_next[d][p] = ROLE_DISABLED;
        else if (external[d]) role_next[d][p] = ext_role[d][p];
        else if (role_commit && role_domain == DOMAIN_W'(d)) role_next[d][p] = role_value[p];
        else role_next[d][p] = port_role[d][p];
      end
      gm_change[d] = seq_gm_change[d] || ext_gm_change[d];
      gm_self[d]   = enabled[d] && !(external[d] ? ext_slave_valid[d] : slave_valid[d]);
    end
  end

  logic gm_irq;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_role <= '0;
      gm_irq <= 1'b0;
    end else begin
      port_role <= role_next;
      gm_irq <= seq_gm_change != '0 || ext_gm_change != '0;
    end
  end

  always_comb begin
    irq_set = '0;
    irq_set[IRQ_ROLE_CHANGE] = role_changed;
    irq_set[IRQ_GM_CHANGE] = gm_irq;
    irq_set[IRQ_NEIGHBOR] = neighbor_irq;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) role_changed <= 1'b0;
    else role_changed <= role_next != port_role;
  end

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  a_cnt_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      cnt_valid && !cnt_ready |=> cnt_valid && $stable(
      cnt
  ));
  a_tmr_set_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      tmr_set_valid && !tmr_set_ready |=> tmr_set_valid && $stable(
      tmr_set
  ));
  a_rx_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_valid |-> rx.msg_type inside {MSG_ANNOUNCE, MSG_SIGNALING});
  a_ready_with_valid :
  assert property (@(posedge clk) disable iff (!rst_n) rx_ready |-> rx_valid);
  a_rx_port :
  assert property (@(posedge clk) disable iff (!rst_n) rx_valid |-> 32'(rx.port) < NP);
  for (genvar p = 0; p < NP; p++) begin : g_port_assert
    logic [ND-1:0] enabled_somewhere;
    for (genvar d = 0; d < ND; d++) begin : g_domain
      assign enabled_somewhere[d] = port_role[d][p] != ROLE_DISABLED;
    end
    a_down_disabled :
    assert property (@(posedge clk) disable iff (!rst_n)
        !port_up[p] || !as_capable[p] |=> enabled_somewhere == '0);
  end
  for (genvar d = 0; d < ND; d++) begin : g_domain_assert
    logic [NP-1:0] is_slave;
    for (genvar p = 0; p < NP; p++) begin : g_port
      assign is_slave[p] = port_role[d][p] == ROLE_SLAVE;
    end
    a_one_slave :
    assert property (@(posedge clk) disable iff (!rst_n) !external[d] |-> $countones(
        is_slave
    ) <= 1);
    a_gm_self :
    assert property (@(posedge clk) disable iff (!rst_n) gm_self[d] |-> enabled[d]);
  end
  for (genvar d = 0; d < MAX_DOMAINS; d++) begin : g_unused_assert
    for (genvar p = 0; p < MAX_PORTS; p++) begin : g_port
      if (d >= ND || p >= NP) begin : g_outside
        a_outside_disabled :
        assert property (@(posedge clk) disable iff (!rst_n) port_role[d][p] == ROLE_DISABLED);
      end
    end
  end
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
