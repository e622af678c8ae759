// Unit testbench of wc_bmca, checked against a model of the selection written from the specification
`timescale 1ns / 1ps

module tb_bmca
  import wc_pkg::*;
#(
    parameter bit SMALL = 1'b0
);

  localparam wc_cfg_t CFG = SMALL ? WC_CFG_SMALL : WC_CFG_PRODUCT;
  localparam int NP = CFG.num_ports;
  localparam int ND = CFG.num_domains;
  localparam int PT = CFG.path_trace_entries;
  localparam int CAPACITY = 128;
  localparam int WATCHDOG_CYCLES = 3_000_000;
  localparam int SETTLE = 400;
  localparam logic [63:0] OWN_ID = 64'h0011_22FF_FE33_4455;

  typedef enum int {
    M_DISABLED = 0,
    M_RECEIVED = 1,
    M_MINE = 2,
    M_AGED = 3
  } info_t;
  typedef enum int {
    P_OWN  = 0,
    P_BANK = 1,
    P_NONE = 2,
    P_WAIT = 3
  } path_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.111 clk = ~clk;

  // DUT
  wc_regs_t regs;
  logic port_up[NP];
  logic as_capable[NP];
  logic rx_valid = 0;
  wc_rx_msg_t rx = '0;
  logic rx_ready;
  logic pt_valid = 0;
  wc_pt_entry_t pt = '0;
  logic pdcfg_valid = 0;
  wc_pdcfg_req_t pdcfg = '0;
  logic pdcfg_ready, pdcfg_rsp_valid;
  wc_pdcfg_rsp_t pdcfg_rsp;
  logic tmr_valid = 0;
  wc_tmr_evt_t tmr = '0;
  logic tmr_set_valid, tmr_set_ready;
  wc_tmr_evt_t tmr_set;
  logic tx_valid, tx_ready, tx_retry;
  logic tx_room[NP];
  logic tx_hold[ND];
  wc_tx_req_t tx;
  logic sync_timeout[ND];
  logic pt_rd_valid = 0;
  logic [DOMAIN_W-1:0] pt_rd_domain = '0;
  logic [7:0] pt_rd_beat = '0;
  logic pt_rd_ready;
  logic [63:0] pt_rd_data;
  logic [7:0] pt_len[ND];
  logic pt_busy[ND];
  wc_role_vec_t port_role;
  logic gm_change[ND];
  logic gm_self[ND];
  logic cnt_valid, cnt_ready;
  wc_cnt_evt_t cnt;
  logic [NUM_IRQ-1:0] irq_set;

  wc_bmca #(
      .CFG(CFG)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .regs           (regs),
      .port_up        (port_up),
      .as_capable     (as_capable),
      .rx_valid       (rx_valid),
      .rx             (rx),
      .rx_ready       (rx_ready),
      .pt_valid       (pt_valid),
      .pt             (pt),
      .pdcfg_valid    (pdcfg_valid),
      .pdcfg          (pdcfg),
      .pdcfg_ready    (pdcfg_ready),
      .pdcfg_rsp_valid(pdcfg_rsp_valid),
      .pdcfg_rsp      (pdcfg_rsp),
      .tmr_valid      (tmr_valid),
      .tmr            (tmr),
      .tmr_set_valid  (tmr_set_valid),
      .tmr_set        (tmr_set),
      .tmr_set_ready  (tmr_set_ready),
      .tx_valid       (tx_valid),
      .tx             (tx),
      .tx_ready       (tx_ready),
      .tx_retry       (tx_retry),
      .tx_room        (tx_room),
      .tx_hold        (tx_hold),
      .sync_timeout   (sync_timeout),
      .pt_rd_valid    (pt_rd_valid),
      .pt_rd_domain   (pt_rd_domain),
      .pt_rd_beat     (pt_rd_beat),
      .pt_rd_ready    (pt_rd_ready),
      .pt_rd_data     (pt_rd_data),
      .pt_len         (pt_len),
      .pt_busy        (pt_busy),
      .port_role      (port_role),
      .gm_change      (gm_change),
      .gm_self        (gm_self),
      .cnt_valid      (cnt_valid),
      .cnt            (cnt),
      .cnt_ready      (cnt_ready),
      .irq_set        (irq_set)
  );

  int errors = 0;
  longint cycle = 0;

  task automatic fail(input string text);
    errors++;
    $error("%0d: %s", cycle, text);
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: test did not finish");
  end

  // ------------------------------------------------------------------
  // Sinks: counter events, timer restarts and transmit requests
  // ------------------------------------------------------------------
  int cnt_ready_pct = 70;
  int tmr_ready_pct = 70;
  int tx_ready_pct = 50;
  // the message engine hands a request back when its port has no room
  int tx_retry_pct = 0;
  int room_pct = 100;
  bit room_block[NP];
  // and, when asked, an Announce of a domain that holds, as wc_msg does
  bit hold_follow = 0;
  int handed_back = 0;
  wc_cnt_evt_t cnt_log[$];
  wc_tmr_evt_t tmr_log[$];
  wc_tx_req_t tx_log[$];
  int gm_change_seen[ND];
  int neighbor_irqs = 0;
  int gm_irqs = 0;

  always @(negedge clk) begin
    cnt_ready = $urandom_range(99) < cnt_ready_pct;
    tmr_set_ready = $urandom_range(99) < tmr_ready_pct;
    tx_ready = $urandom_range(99) < tx_ready_pct;
    tx_retry = tx_ready && $urandom_range(99) < tx_retry_pct;
    for (int p = 0; p < NP; p++) tx_room[p] = !room_block[p] && $urandom_range(99) < room_pct;
    for (int p = 0; p < NP; p++) begin
      if (tx_valid && tx.port_mask[p] && room_block[p]) begin
        tx_ready = 1;
        tx_retry = 1;
      end
    end
    if (hold_follow && tx_valid && tx.kind == TXK_ANNOUNCE && 32'(tx.domain) < ND &&
        tx_hold[tx.domain]) begin
      tx_ready = 1;
      tx_retry = 1;
    end
  end

  wc_role_vec_t role_before;
  bit role_moved;

  always @(posedge clk) begin
    if (rst_n) begin
      if (cnt_valid && cnt_ready) cnt_log.push_back(cnt);
      if (tmr_set_valid && tmr_set_ready) tmr_log.push_back(tmr_set);
      if (tx_valid && tx_ready && !tx_retry) tx_log.push_back(tx);
      if (tx_valid && tx_ready && tx_retry) handed_back++;
      for (int d = 0; d < ND; d++) if (gm_change[d]) gm_change_seen[d]++;
      if (irq_set[IRQ_NEIGHBOR]) neighbor_irqs++;
      if (irq_set[IRQ_GM_CHANGE]) gm_irqs++;
      // a role change is signalled in the cycle it shows
      role_moved = port_role !== role_before;
      if (irq_set[IRQ_ROLE_CHANGE] !== role_moved)
        fail("IRQ_ROLE_CHANGE does not follow port_role");
      if ((irq_set & ~((NUM_IRQ'(1) << IRQ_ROLE_CHANGE) | (NUM_IRQ'(1) << IRQ_GM_CHANGE) |
                       (NUM_IRQ'(1) << IRQ_NEIGHBOR))) != '0) begin
        fail("interrupt cause outside the BMCA's own");
      end
      role_before = port_role;
      if (rx_ready && !rx_valid) fail("rx_ready without rx_valid");
    end else begin
      role_moved  = 0;
      role_before = port_role;
    end
  end

  // ------------------------------------------------------------------
  // Model of the specification
  // ------------------------------------------------------------------
  typedef struct packed {
    logic [111:0] root;
    logic [15:0]  steps;
    logic [79:0]  source;
    logic [15:0]  utc;
    logic [7:0]   time_source;
    logic [15:0]  flags;
  } ann_t;

  ann_t m_vec[ND][NP];
  info_t m_info[ND][NP];
  bit m_neighbor[ND][NP];
  int m_slave[ND];
  logic [1:0] m_role[ND][NP];
  logic [1:0] m_desired[ND][NP];
  logic [63:0] m_gm_id[ND];
  bit m_record_valid[ND];
  int m_gm_changes[ND];
  int m_neighbor_irqs;
  path_t m_path[ND];
  logic [63:0] m_entries[ND][$];
  bit m_kept;
  int m_kept_port;
  logic [63:0] m_kept_entries[$];
  int m_seq_announce[ND][NP];
  int m_seq_signaling[ND][NP];
  wc_cnt_evt_t exp_cnt[$];
  wc_tmr_evt_t exp_tmr[$];
  wc_tx_req_t exp_tx[$];

  function automatic logic [111:0] system_root(input int d);
    return {
      regs.priority1[d],
      regs.clock_class[d],
      regs.clock_accuracy[d],
      regs.offset_scaled_log_variance[d],
      regs.priority2[d],
      regs.clock_identity
    };
  endfunction

  function automatic logic [223:0] vector(input logic [111:0] root, input logic [15:0] steps,
                                          input logic [79:0] source, input int port_number);
    return {root, steps, source, 16'(port_number)};
  endfunction

  function automatic bit signal_ok(input int d, input int p);
    return port_up[p] && regs.domain_enable[d];
  endfunction

  function automatic bit capable(input int d, input int p);
    return signal_ok(d, p) && as_capable[p] && (regs.domain_number[d] == 0 || m_neighbor[d][p]);
  endfunction

  function automatic int ext_slave(input int d);
    for (int p = 0; p < NP; p++) if (capable(d, p) && m_desired[d][p] == ROLE_SLAVE) return p;
    return -1;
  endfunction

  function automatic logic [1:0] effective_role(input int d, input int p);
    if (!capable(d, p)) return ROLE_DISABLED;
    return regs.external_port_config[d] ? m_desired[d][p] : m_role[d][p];
  endfunction

  // A change of the external slave port: a grandmaster change, and the path
  // waits for the new slave port's Announce
  function automatic void ext_track(input int d, input int prior);
    int after;
    after = ext_slave(d);
    if (regs.external_port_config[d] && after != prior) begin
      m_path[d] = (after < 0) ? P_OWN : P_WAIT;
      if (regs.domain_enable[d]) m_gm_changes[d]++;
    end
  endfunction

  function automatic int slave_of(input int d);
    return regs.external_port_config[d] ? ext_slave(d) : m_slave[d];
  endfunction

  function automatic void add_cnt(input int p, input logic [3:0] t, input wc_cnt_kind_e k,
                                  input wc_cnt_reason_e r);
    wc_cnt_evt_t e;
    e.port = PORT_W'(p);
    e.msg_type = t;
    e.kind = k;
    e.reason = r;
    exp_cnt.push_back(e);
  endfunction

  function automatic void add_tmr(input wc_tmr_kind_e k, input int p, input int d);
    wc_tmr_evt_t e;
    e.kind   = k;
    e.port   = PORT_W'(p);
    e.domain = DOMAIN_W'(d);
    e.stop   = 0;
    exp_tmr.push_back(e);
  endfunction

  // Grandmaster selection and roles of one domain
  function automatic void model_update(input int d);
    logic [223:0] best;
    int slave;
    logic [15:0] gm_steps;
    logic [111:0] gm_root;
    logic [63:0] gm_id;
    bit changed;
    if (regs.external_port_config[d]) return;
    best  = vector(system_root(d), 0, {regs.clock_identity, 16'd0}, 0);
    slave = -1;
    for (int p = 0; p < NP; p++) begin
      logic [223:0] g;
      g = vector(m_vec[d][p].root, m_vec[d][p].steps + 16'd1, m_vec[d][p].source, p + 1);
      if (m_info[d][p] == M_RECEIVED && capable(d, p) && g < best) begin
        best  = g;
        slave = p;
      end
    end
    gm_root  = best[223:112];
    gm_steps = (slave < 0) ? 16'd0 : m_vec[d][slave].steps + 16'd1;
    for (int p = 0; p < NP; p++) begin
      if (!capable(d, p)) begin
        m_role[d][p] = ROLE_DISABLED;
        m_info[d][p] = M_DISABLED;
      end else if (p == slave) begin
        m_role[d][p] = ROLE_SLAVE;
      end else if (m_info[d][p] == M_RECEIVED && vector(
              m_vec[d][p].root, m_vec[d][p].steps, m_vec[d][p].source, p + 1
          ) < vector(
              gm_root, gm_steps, {regs.clock_identity, 16'(p + 1)}, p + 1
          )) begin
        m_role[d][p] = ROLE_PASSIVE;
      end else begin
        m_role[d][p] = ROLE_MASTER;
        m_info[d][p] = M_MINE;
      end
    end
    gm_id   = (slave < 0) ? regs.clock_identity : m_vec[d][slave].root[63:0];
    changed = slave != m_slave[d];
    if (m_record_valid[d] && regs.domain_enable[d] &&
        (changed || (slave >= 0 && gm_id != m_gm_id[d]))) begin
      m_gm_changes[d]++;
    end
    m_record_valid[d] = regs.domain_enable[d];
    m_gm_id[d] = gm_id;
    if (changed) m_path[d] = (slave < 0) ? P_OWN : P_WAIT;
    m_slave[d] = slave;
  endfunction

  function automatic void model_update_all();
    for (int d = 0; d < ND; d++) model_update(d);
  endfunction

  function automatic void model_refresh(input int d, input int p, input int entries,
                                        input bit overflow);
    if (overflow || entries >= CAPACITY) begin
      m_path[d] = P_NONE;
    end else if (entries == 0) begin
      m_path[d] = P_OWN;
    end else if (m_kept && m_kept_port == p && m_kept_entries.size() == entries) begin
      m_path[d] = P_BANK;
      m_entries[d] = m_kept_entries;
      m_kept = 0;
    end
  endfunction

  // An Announce that reaches the unit; returns whether it was superior
  function automatic bit model_announce(input int p, input int d, input ann_t a, input int entries,
                                        input bit overflow, input bit loop);
    logic [223:0] msg, current;
    bit same, equal, superior, repeated;
    int slave;
    if (a.source[79:16] == regs.clock_identity) begin
      add_cnt(p, MSG_ANNOUNCE, CNT_DISCARD, RSN_OWN);
      return 0;
    end
    if (loop) begin
      add_cnt(p, MSG_ANNOUNCE, CNT_DISCARD, RSN_LOOP);
      return 0;
    end
    if (a.steps >= 255) begin
      add_cnt(p, MSG_ANNOUNCE, CNT_DISCARD, RSN_STEPS_REMOVED);
      return 0;
    end
    if (!capable(d, p)) begin
      add_cnt(p, MSG_ANNOUNCE, CNT_DISCARD, RSN_NOT_CAPABLE);
      return 0;
    end
    // Accepted: dispatch counted it, the unit adds no event
    if (regs.external_port_config[d]) begin
      if (ext_slave(d) == p) begin
        m_vec[d][p]  = a;
        m_info[d][p] = M_RECEIVED;
        model_refresh(d, p, entries, overflow);
      end
      return 0;
    end
    msg = vector(a.root, a.steps, a.source, p + 1);
    if (m_info[d][p] == M_RECEIVED) begin
      current = vector(m_vec[d][p].root, m_vec[d][p].steps, m_vec[d][p].source, p + 1);
    end else begin
      slave = m_slave[d];
      if (slave < 0) current = vector(system_root(d), 0, {regs.clock_identity, 16'(p + 1)}, p + 1);
      else
        current = vector(
            m_vec[d][slave].root,
            m_vec[d][slave].steps + 16'd1,
            {
              regs.clock_identity, 16'(p + 1)
            },
            p + 1
        );
    end
    same = m_info[d][p] == M_RECEIVED && m_vec[d][p].source == a.source;
    equal = m_vec[d][p] == a;
    repeated = same && equal;
    superior = same ? !equal : msg < current;
    if (superior || repeated) begin
      add_tmr(TMR_ANNOUNCE_RX_TIMEOUT, p, d);
      if (m_slave[d] == p) model_refresh(d, p, entries, overflow);
    end
    if (superior) begin
      m_vec[d][p]  = a;
      m_info[d][p] = M_RECEIVED;
    end
    return superior;
  endfunction

  // Expected Announce request of a master port
  function automatic void model_announce_tx(input int p, input int d);
    wc_tx_req_t r;
    wc_tx_body_announce_t b;
    int slave;
    if (effective_role(d, p) != ROLE_MASTER || m_path[d] == P_WAIT) return;
    slave = slave_of(d);
    b = '0;
    if (slave >= 0) begin
      b.flags = m_vec[d][slave].flags & 16'h003F;
      b.current_utc_offset = m_vec[d][slave].utc;
      {b.priority1, b.clock_quality, b.priority2, b.gm_identity} = m_vec[d][slave].root;
      b.steps_removed = m_vec[d][slave].steps + 16'd1;
      b.time_source = m_vec[d][slave].time_source;
    end else begin
      b.flags = 16'h0008;
      {b.priority1, b.clock_quality, b.priority2, b.gm_identity} = system_root(d);
      b.time_source = regs.time_source[d];
    end
    r = '0;
    r.port_mask = MAX_PORTS'(1) << p;
    r.domain = DOMAIN_W'(d);
    r.kind = TXK_ANNOUNCE;
    r.ref_id = 16'(m_seq_announce[d][p]);
    r.body = TX_BODY_W'(b);
    m_seq_announce[d][p]++;
    exp_tx.push_back(r);
  endfunction

  function automatic void model_signaling_tx(input int p, input int d);
    wc_tx_req_t r;
    if (!signal_ok(d, p)) return;
    r = '0;
    r.port_mask = MAX_PORTS'(1) << p;
    r.domain = DOMAIN_W'(d);
    r.kind = TXK_SIGNALING;
    r.ref_id = 16'(m_seq_signaling[d][p]);
    m_seq_signaling[d][p]++;
    exp_tx.push_back(r);
  endfunction

  // Expected path of a domain as frame bytes 78 onward (tlvType excluded)
  function automatic int model_path_len(input int d);
    if (!regs.domain_enable[d]) return -1;
    case (m_path[d])
      P_OWN:   return 1;
      P_BANK:  return m_entries[d].size() + 1;
      default: return 0;
    endcase
  endfunction

  function automatic void model_reset();
    for (int d = 0; d < ND; d++) begin
      for (int p = 0; p < NP; p++) begin
        m_vec[d][p] = '0;
        m_info[d][p] = M_DISABLED;
        m_neighbor[d][p] = 0;
        m_role[d][p] = ROLE_DISABLED;
        m_desired[d][p] = ROLE_DISABLED;
        m_seq_announce[d][p] = 0;
        m_seq_signaling[d][p] = 0;
      end
      m_slave[d] = -1;
      m_gm_id[d] = '0;
      m_record_valid[d] = 0;
      m_path[d] = P_OWN;
      m_entries[d] = {};
      m_gm_changes[d] = 0;
      gm_change_seen[d] = 0;
    end
    m_kept = 0;
    m_neighbor_irqs = 0;
    neighbor_irqs = 0;
    exp_cnt = {};
    exp_tmr = {};
    exp_tx = {};
    cnt_log = {};
    tmr_log = {};
    tx_log = {};
  endfunction

  // ------------------------------------------------------------------
  // Drivers
  // ------------------------------------------------------------------
  function automatic ann_t random_ann();
    ann_t a;
    a.root = {
      8'($urandom), 8'($urandom), 8'($urandom), 16'($urandom), 8'($urandom), {$urandom, $urandom}
    };
    a.steps = 16'($urandom_range(20));
    a.source = {{$urandom, $urandom}, 16'($urandom_range(1, 12))};
    a.utc = 16'($urandom);
    a.time_source = 8'($urandom);
    a.flags = 16'($urandom) & 16'h003F;
    return a;
  endfunction

  // A GM with the given priority1, the rest fixed, reached through a neighbor
  function automatic ann_t gm_ann(input logic [7:0] priority1, input logic [63:0] gm,
                                  input int steps, input logic [63:0] neighbor);
    ann_t a;
    a.root = {priority1, 8'd248, 8'hFE, 16'h436A, 8'd248, gm};
    a.steps = 16'(steps);
    a.source = {neighbor, 16'd1};
    a.utc = 16'd37;
    a.time_source = 8'hA0;
    a.flags = 16'h0008;
    return a;
  endfunction

  // The drain's stream: entries before the message, at most PT of them
  task automatic stream_path(input int p, input logic [63:0] entries[$]);
    int n;
    n = (entries.size() < PT) ? entries.size() : PT;
    for (int i = 0; i < n; i++) begin
      @(negedge clk);
      pt_valid = 1;
      pt.port = PORT_W'(p);
      pt.index = 8'(i);
      pt.clock_identity = entries[i];
      pt.last = i == n - 1;
      @(negedge clk);
      pt_valid = 0;
      repeat ($urandom_range(2)) @(negedge clk);
    end
  endtask

  // Offer a message as dispatch does; withdraw = cycles before a withdrawal.
  // After a withdrawal the bus carries junk for 1 to 64 cycles, and messages
  // queued in passing are offered in that gap, as dispatch offers other ports'
  // frames ahead of a refused one.
  wc_rx_msg_t passing[$];
  int withdrawals = 0;

  task automatic offer(input wc_rx_msg_t m, input int withdraw = 0);
    int n;
    @(negedge clk);
    rx = m;
    rx_valid = 1;
    n = 0;
    forever begin
      @(posedge clk);
      if (rx_ready) break;
      n++;
      if (withdraw > 0 && n == withdraw) begin
        withdrawals++;
        @(negedge clk);
        rx_valid = 0;
        for (int w = 0; w < $bits(wc_rx_msg_t) / 32 + 1; w++) rx = {rx, $urandom};
        repeat ($urandom_range(1, 64)) @(negedge clk);

        while (passing.size() != 0) begin
          rx = passing.pop_front();
          rx_valid = 1;
          do @(posedge clk); while (!rx_ready);
          @(negedge clk);
          rx_valid = 0;
        end

        rx = m;
        rx_valid = 1;
        withdraw = 0;
      end
      if (n > 5000) begin
        fail("message never taken");
        break;
      end
    end
    @(negedge clk);
    rx_valid = 0;
  endtask

  task automatic send_announce(input int p, input int d, input ann_t a,
                               input logic [63:0] path[$] = '{}, input bit loop = 0,
                               input int withdraw = 0, input bit streamed = 0);
    wc_rx_msg_t m;
    wc_body_announce_t b;
    int entries;
    bit overflow;
    bit superior;
    entries  = (path.size() < PT) ? path.size() : PT;
    overflow = path.size() > PT;
    // the model keeps a stream of a slave port, whole and under the capacity;
    // a stream sent beforehand has been accounted for by the caller
    if (path.size() > 0 && !streamed) begin
      bit slave_any;
      slave_any = 0;
      for (int dd = 0; dd < ND; dd++) if (slave_of(dd) == p) slave_any = 1;
      if (slave_any) begin
        m_kept = entries < CAPACITY;
        m_kept_port = p;
        m_kept_entries = {};
        for (int i = 0; i < entries; i++) m_kept_entries.push_back(path[i]);
      end
      stream_path(p, path);
    end
    m = '0;
    m.port = PORT_W'(p);
    m.domain = DOMAIN_W'(d);
    m.msg_type = MSG_ANNOUNCE;
    m.major_sdo_id = 4'h1;
    m.domain_number = regs.domain_number[d];
    m.flags = a.flags;
    m.source_port_id = a.source;
    m.sequence_id = 16'($urandom);
    b = '0;
    b.current_utc_offset = a.utc;
    {b.priority1, b.clock_quality, b.priority2, b.gm_identity} = a.root;
    b.steps_removed = a.steps;
    b.time_source = a.time_source;
    b.path_entries = 8'(entries);
    b.path_overflow = overflow;
    b.path_loop = loop;
    m.body = BODY_W'(b);
    superior = model_announce(p, d, a, entries, overflow, loop);
    offer(m, withdraw);
    if (superior) model_update(d);
    // Announces of one port are an interval apart, far longer than an update
    repeat (60) @(negedge clk);
  endtask

  task automatic send_signaling(input int p, input int d, input bit tlv_ok = 1,
                                input int withdraw = 0, input bit hold = 0);
    wc_rx_msg_t m;
    m = '0;
    m.port = PORT_W'(p);
    m.domain = DOMAIN_W'(d);
    m.msg_type = MSG_SIGNALING;
    m.major_sdo_id = 4'h1;
    m.domain_number = regs.domain_number[d];
    m.source_port_id = {64'hAAAA_0000_0000_0000 | 64'(p), 16'd1};
    // bytes 34 to 65: targetPortIdentity, then the TLV
    m.body[287:208] = '1;
    m.body[207:192] = tlv_ok ? 16'h8000 : 16'h0003;
    m.body[191:176] = 16'd12;
    m.body[175:152] = 24'h0080C2;
    m.body[151:128] = 24'h000004;
    m.body[127:120] = 8'h00;
    if (!port_up[p]) begin
      add_cnt(p, MSG_SIGNALING, CNT_DISCARD, RSN_NOT_CAPABLE);
    end else if (!tlv_ok) begin
      add_cnt(p, MSG_SIGNALING, CNT_DISCARD, RSN_TYPE);
    end else begin
      if (signal_ok(d, p)) begin
        int prior;
        prior = ext_slave(d);
        if (!m_neighbor[d][p]) m_neighbor_irqs++;
        m_neighbor[d][p] = 1;
        add_tmr(TMR_SIGNALING_RX_TIMEOUT, p, d);
        ext_track(d, prior);
        model_update(d);
      end
    end
    // A held Signaling passes the next withdrawn offer
    if (hold) passing.push_back(m);
    else offer(m, withdraw);
  endtask

  task automatic fire(input wc_tmr_kind_e kind, input int p, input int d);
    @(negedge clk);
    tmr_valid  = 1;
    tmr.kind   = kind;
    tmr.port   = PORT_W'(p);
    tmr.domain = DOMAIN_W'(d);
    tmr.stop   = 0;
    @(negedge clk);
    tmr_valid = 0;
    case (kind)
      TMR_ANNOUNCE_RX_TIMEOUT: begin
        if (!regs.external_port_config[d] && m_info[d][p] == M_RECEIVED) begin
          m_info[d][p] = M_AGED;
          add_cnt(p, MSG_ANNOUNCE, CNT_DISCARD, RSN_ANNOUNCE_TIMEOUT);
          model_update(d);
        end
      end
      TMR_SIGNALING_RX_TIMEOUT: begin
        int prior;
        prior = ext_slave(d);
        if (signal_ok(d, p)) begin
          add_cnt(p, MSG_SIGNALING, CNT_DISCARD, RSN_NEIGHBOR_TIMEOUT);
          m_neighbor_irqs++;
        end
        m_neighbor[d][p] = 0;
        ext_track(d, prior);
        model_update(d);
      end
      TMR_ANNOUNCE_TX: model_announce_tx(p, d);
      TMR_SIGNALING_TX: model_signaling_tx(p, d);
      default: ;
    endcase
  endtask

  task automatic pulse_sync_timeout(input int d);
    @(negedge clk);
    sync_timeout[d] = 1;
    @(negedge clk);
    sync_timeout[d] = 0;
    if (!regs.external_port_config[d] && m_slave[d] >= 0 &&
        m_info[d][m_slave[d]] == M_RECEIVED) begin
      m_info[d][m_slave[d]] = M_AGED;
      model_update(d);
    end
  endtask

  task automatic write_desired(input int p, input int d, input logic [1:0] role);
    @(negedge clk);
    pdcfg = '0;
    pdcfg.write = 1;
    pdcfg.port = PORT_W'(p);
    pdcfg.domain = DOMAIN_W'(d);
    pdcfg.field = PDF_DESIRED_ROLE;
    pdcfg.wdata = 8'(role);
    pdcfg_valid = 1;
    do @(posedge clk); while (!pdcfg_ready);
    @(negedge clk);
    pdcfg_valid = 0;
    begin
      int prior;
      prior = ext_slave(d);
      m_desired[d][p] = role;
      ext_track(d, prior);
    end
  endtask

  // Port and register changes: the model runs the updates that they queue
  bit ok_before [ND] [NP];

  int ext_before[ND];

  function automatic void note_signal_ok();
    for (int d = 0; d < ND; d++) begin
      for (int p = 0; p < NP; p++) ok_before[d][p] = signal_ok(d, p);
      ext_before[d] = ext_slave(d);
    end
  endfunction

  // A port and domain that becomes able to signal arms its receipt timeout
  function automatic void apply_signal_ok();
    for (int d = 0; d < ND; d++) begin
      for (int p = 0; p < NP; p++) begin
        if (!signal_ok(d, p)) m_neighbor[d][p] = 0;
        else if (!ok_before[d][p]) add_tmr(TMR_SIGNALING_RX_TIMEOUT, p, d);
      end
      ext_track(d, ext_before[d]);
    end
    model_update_all();
  endfunction

  task automatic set_port(input int p, input bit up, input bit capable_across);
    note_signal_ok();
    @(negedge clk);
    port_up[p] = up;
    as_capable[p] = capable_across;
    apply_signal_ok();
  endtask

  // A domain that changes mode starts again without a slave port
  task automatic set_regs(input wc_regs_t value);
    logic [MAX_DOMAINS-1:0] mode_before;
    note_signal_ok();
    mode_before = regs.external_port_config;
    @(negedge clk);
    regs = value;
    for (int d = 0; d < ND; d++) begin
      if (regs.external_port_config[d] != mode_before[d]) begin
        m_slave[d] = -1;
        m_record_valid[d] = 0;
        m_path[d] = (regs.external_port_config[d] && ext_slave(d) >= 0) ? P_WAIT : P_OWN;
        ext_before[d] = ext_slave(d);
      end
    end
    apply_signal_ok();
  endtask

  task automatic settle();
    repeat (SETTLE) @(posedge clk);
  endtask

  // ------------------------------------------------------------------
  // Checks
  // ------------------------------------------------------------------
  function automatic string evt_text(input wc_cnt_evt_t e);
    return $sformatf("port %0d type %0h kind %0d reason %0d", e.port, e.msg_type, e.kind, e.reason);
  endfunction

  task automatic read_beat(input int d, input int beat, output logic [63:0] data);
    @(negedge clk);
    pt_rd_valid  = 1;
    pt_rd_domain = DOMAIN_W'(d);
    pt_rd_beat   = 8'(beat);
    do @(posedge clk); while (!pt_rd_ready);
    @(negedge clk);
    pt_rd_valid = 0;
    data = pt_rd_data;
  endtask

  task automatic check_path(input int d);
    int m;
    logic [7:0] tlv[$];
    m = model_path_len(d);
    if (m < 0) return;
    if (pt_len[d] !== 8'(m)) begin
      fail($sformatf("domain %0d: pt_len %0d, model %0d", d, pt_len[d], m));
      return;
    end
    if (m == 0) return;
    // TLV bytes from frame byte 80: lengthField, entries, our identity
    tlv.push_back(8'((8 * m) >> 8));
    tlv.push_back(8'(8 * m));
    if (m_path[d] == P_BANK)
      foreach (m_entries[d][i]) for (int b = 7; b >= 0; b--) tlv.push_back(m_entries[d][i][8*b+:8]);
    for (int b = 7; b >= 0; b--) tlv.push_back(regs.clock_identity[8*b+:8]);
    for (int j = 0; j <= m; j++) begin
      logic [63:0] data, want;
      read_beat(d, j, data);
      want = '0;
      for (int b = 0; b < 8; b++) if (8 * j + b < tlv.size()) want[63-8*b-:8] = tlv[8*j+b];
      if (data !== want) begin
        fail($sformatf("domain %0d path beat %0d: %h, model %h", d, j, data, want));
        break;
      end
    end
  endtask

  task automatic check_all(input string where);
    wc_cnt_evt_t got[$], want[$];
    settle();
    for (int d = 0; d < ND; d++) begin
      for (int p = 0; p < NP; p++) begin
        logic [1:0] r;
        r = regs.external_port_config[d] ? (capable(d, p) ? m_desired[d][p] : ROLE_DISABLED) :
            m_role[d][p];
        if (!capable(d, p)) r = ROLE_DISABLED;
        if (port_role[d][p] !== r) begin
          fail($sformatf(
               "%s: role of port %0d in domain %0d is %0d, model %0d",
               where,
               p,
               d,
               port_role[d][p],
               r
               ));
        end
      end
      if (gm_self[d] !== (regs.domain_enable[d] && slave_of(d) < 0))
        fail($sformatf("%s: gm_self of domain %0d is %b", where, d, gm_self[d]));
      if (gm_change_seen[d] != m_gm_changes[d]) begin
        fail($sformatf(
             "%s: %0d grandmaster changes in domain %0d, model %0d",
             where,
             gm_change_seen[d],
             d,
             m_gm_changes[d]
             ));
      end
      check_path(d);
    end
    if (neighbor_irqs != m_neighbor_irqs)
      fail($sformatf("%s: %0d neighbor interrupts, model %0d", where, neighbor_irqs, m_neighbor_irqs
           ));
    // events in order of cause, compared as sorted lists
    got  = cnt_log;
    want = exp_cnt;
    got.sort() with (item);
    want.sort() with (item);
    if (got.size() != want.size())
      fail($sformatf("%s: %0d counter events, model %0d", where, got.size(), want.size()));
    else
      foreach (got[i])
        if (got[i] !== want[i])
          fail($sformatf(
               "%s: counter event %s, model %s", where, evt_text(got[i]), evt_text(want[i])));
    if (tmr_log.size() != exp_tmr.size()) begin
      fail($sformatf("%s: %0d timer restarts, model %0d", where, tmr_log.size(), exp_tmr.size()));
    end else begin
      wc_tmr_evt_t g[$], w[$];
      g = tmr_log;
      w = exp_tmr;
      g.sort() with (item);
      w.sort() with (item);
      foreach (g[i])
      if (g[i] !== w[i]) fail($sformatf("%s: timer restart %p, model %p", where, g[i], w[i]));
    end
    if (tx_log.size() != exp_tx.size()) begin
      fail($sformatf("%s: %0d transmit requests, model %0d", where, tx_log.size(), exp_tx.size()));
    end else begin
      wc_tx_req_t g[$], w[$];
      g = tx_log;
      w = exp_tx;
      g.sort() with (item);
      w.sort() with (item);
      foreach (g[i])
      if (g[i] !== w[i]) fail($sformatf("%s: request differs: %p, model %p", where, g[i], w[i]));
    end
    cnt_log = {};
    exp_cnt = {};
    tmr_log = {};
    exp_tmr = {};
    tx_log  = {};
    exp_tx  = {};
  endtask

  // ------------------------------------------------------------------
  // Set-up
  // ------------------------------------------------------------------
  task automatic default_regs();
    regs = '0;
    regs.clock_identity = OWN_ID;
    regs.port_enable = '1;
    regs.domain_enable = '1;
    for (int d = 0; d < MAX_DOMAINS; d++) begin
      regs.domain_number[d] = 8'(d);
      regs.priority1[d] = 8'd246;
      regs.clock_class[d] = 8'd248;
      regs.clock_accuracy[d] = 8'hFE;
      regs.offset_scaled_log_variance[d] = 16'h436A;
      regs.priority2[d] = 8'd248;
      regs.time_source[d] = 8'hA0;
    end
  endtask

  task automatic reset_dut(input int cycles = 5);
    @(negedge clk);
    rst_n = 0;
    rx_valid = 0;
    pt_valid = 0;
    tmr_valid = 0;
    pdcfg_valid = 0;
    pt_rd_valid = 0;
    repeat (cycles) @(negedge clk);
    model_reset();
    rst_n = 1;
    for (int p = 0; p < NP; p++) begin
      for (int d = 0; d < ND; d++) if (signal_ok(d, p)) add_tmr(TMR_SIGNALING_RX_TIMEOUT, p, d);
    end
    model_update_all();
    // the first update of every domain comes before any traffic here
    settle();
  endtask

  task automatic all_up();
    for (int p = 0; p < NP; p++) begin
      port_up[p] = 1;
      as_capable[p] = 1;
    end
  endtask

  // Neighbors gPTP-capable everywhere
  task automatic neighbors_all();
    for (int d = 0; d < ND; d++) for (int p = 0; p < NP; p++) send_signaling(p, d);
    model_update_all();
    settle();
  endtask

  `include "tb_bmca_tests.svh"

  initial begin
    string test;
    default_regs();
    for (int d = 0; d < ND; d++) begin
      sync_timeout[d] = 0;
      pt_busy[d] = 0;
    end
    all_up();
    if (!$value$plusargs("test=%s", test)) test = "roles";
    reset_dut();
    repeat (80) @(negedge clk);
    run_test(test);
    check_all("end");
    if (errors == 0) $display("TEST PASSED (%s)", test);
    else $display("TEST FAILED (%s): %0d errors", test, errors);
    $finish;
  end

endmodule
