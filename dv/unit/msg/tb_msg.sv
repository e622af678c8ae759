// Unit testbench of the message engine
`timescale 1ns / 1ps

module tb_msg;
  import wc_pkg::*;

  localparam wc_cfg_t CFG = WC_CFG_PRODUCT;
  localparam int NP = 10;
  localparam int ND = 4;
  localparam int WATCHDOG = 2_000_000;
  // The core's 0.44 us from last FCS byte in to last tlast, less 0.07 us of
  // receive crossing and parse and 0.1 us of prepare, at 450 MHz
  localparam int ONE_STEP_LATENCY_LIMIT = 121;
  // Offer to frame built for an Announce or Signaling, as the transmit
  // specification bounds it
  localparam int BMCA_WAIT_BOUND = 64;

  typedef logic [7:0] byte_t;
  typedef byte_t bytes_t[$];

  // Clock, reset and LocalClock
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cyc = 0;
  longint ns_step = 2;
  wc_time_t now;
  longint now_ns = 64'd1_000_000_000;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cyc <= cyc + 1;
    now_ns <= now_ns + ns_step;
    if (cyc > WATCHDOG) $fatal(1, "watchdog: no end after %0d cycles", WATCHDOG);
  end

  always_comb begin
    now.sec  = 48'(now_ns / 1_000_000_000);
    now.ns   = 30'(now_ns % 1_000_000_000);
    now.frac = '0;
  end

  // DUT
  wc_regs_t regs;
  logic port_up[NP];
  wc_role_vec_t port_role;
  logic sync_tx_valid = 0, sync_tx_ready;
  logic sync_tx_retry;
  logic sync_replace_valid;
  logic [NP-1:0] sync_replace_ports;
  // Follow_Ups the Sync relay owes each port and domain, driven by the tests
  logic [NP-1:0][ND-1:0][1:0] fup_owed = '0;
  wc_tx_req_t sync_tx = '0;
  logic pdelay_tx_valid = 0, pdelay_tx_ready;
  wc_tx_req_t pdelay_tx = '0;
  logic bmca_tx_valid = 0, bmca_tx_ready;
  wc_tx_req_t bmca_tx = '0;
  logic bmca_tx_retry;
  logic bmca_tx_room[NP];
  logic bmca_tx_hold[ND];
  logic tmr_valid;
  wc_tmr_evt_t tmr;
  logic sync_tmr_set_valid = 0, sync_tmr_set_ready;
  wc_tmr_evt_t sync_tmr_set = '0;
  logic bmca_tmr_set_valid = 0, bmca_tmr_set_ready;
  wc_tmr_evt_t bmca_tmr_set = '0;
  logic ctx_valid = 0, ctx_ready, ctx_rsp_valid;
  wc_ctx_req_t ctx = '0;
  wc_ctx_rsp_t ctx_rsp;
  wc_tx_rpt_t  rpt;
  logic sync_rpt_valid, sync_rpt_ready, pdelay_rpt_valid, pdelay_rpt_ready;
  logic bmca_rpt_valid, bmca_rpt_ready;
  logic stamp_valid[NP];
  wc_tx_stamp_t stamp[NP];
  logic stamp_ready[NP];
  logic [63:0] m_axis_tdata[NP];
  logic [7:0] m_axis_tkeep[NP];
  logic m_axis_tlast[NP];
  logic [7:0] m_axis_tuser[NP];
  logic m_axis_tvalid[NP];
  logic m_axis_tready[NP];
  logic cpl_valid[NP];
  logic [7:0] cpl_tag[NP];
  logic cpl_dropped[NP];
  logic pdcfg_valid = 0, pdcfg_ready, pdcfg_rsp_valid;
  wc_pdcfg_req_t pdcfg = '0;
  wc_pdcfg_rsp_t pdcfg_rsp;
  logic cnt_valid, cnt_ready;
  wc_cnt_evt_t cnt;
  logic [NUM_IRQ-1:0] irq_set;
  logic pt_rd_valid, pt_rd_ready;
  logic [DOMAIN_W-1:0] pt_rd_domain;
  logic [7:0] pt_rd_beat;
  logic [63:0] pt_rd_data;
  logic [7:0] pt_len[ND];
  logic pt_busy[ND];
  logic [COUNT_W-1:0] lclk_count = '0;
  logic slot_valid[NP];
  wc_onestep_slot_t slot[NP];
  logic slot_ready[NP];
  logic slot_busy[NP];
  logic slot_clear[NP];

  always @(posedge clk) lclk_count <= lclk_count + 1'b1;
  initial for (int p = 0; p < NP; p++) begin
    slot_ready[p] = 1'b0;
    slot_busy[p] = 1'b0;
  end

  wc_msg #(
      .CFG(CFG)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .regs              (regs),
      .port_up           (port_up),
      .port_role         (port_role),
      .now               (now),
      .sync_tx_valid     (sync_tx_valid),
      .sync_tx           (sync_tx),
      .sync_tx_ready     (sync_tx_ready),
      .sync_tx_retry     (sync_tx_retry),
      .sync_replace_valid(sync_replace_valid),
      .sync_replace_ports(sync_replace_ports),
      .fup_owed          (fup_owed),
      .pdelay_tx_valid   (pdelay_tx_valid),
      .pdelay_tx         (pdelay_tx),
      .pdelay_tx_ready   (pdelay_tx_ready),
      .bmca_tx_valid     (bmca_tx_valid),
      .bmca_tx           (bmca_tx),
      .bmca_tx_ready     (bmca_tx_ready),
      .bmca_tx_retry     (bmca_tx_retry),
      .bmca_tx_room      (bmca_tx_room),
      .bmca_tx_hold      (bmca_tx_hold),
      .tmr_valid         (tmr_valid),
      .tmr               (tmr),
      .sync_tmr_set_valid(sync_tmr_set_valid),
      .sync_tmr_set      (sync_tmr_set),
      .sync_tmr_set_ready(sync_tmr_set_ready),
      .bmca_tmr_set_valid(bmca_tmr_set_valid),
      .bmca_tmr_set      (bmca_tmr_set),
      .bmca_tmr_set_ready(bmca_tmr_set_ready),
      .ctx_valid         (ctx_valid),
      .ctx               (ctx),
      .ctx_ready         (ctx_ready),
      .ctx_rsp_valid     (ctx_rsp_valid),
      .ctx_rsp           (ctx_rsp),
      .rpt               (rpt),
      .sync_rpt_valid    (sync_rpt_valid),
      .sync_rpt_ready    (sync_rpt_ready),
      .pdelay_rpt_valid  (pdelay_rpt_valid),
      .pdelay_rpt_ready  (pdelay_rpt_ready),
      .bmca_rpt_valid    (bmca_rpt_valid),
      .bmca_rpt_ready    (bmca_rpt_ready),
      .pt_rd_valid       (pt_rd_valid),
      .pt_rd_domain      (pt_rd_domain),
      .pt_rd_beat        (pt_rd_beat),
      .pt_rd_ready       (pt_rd_ready),
      .pt_rd_data        (pt_rd_data),
      .pt_len            (pt_len),
      .pt_busy           (pt_busy),
      .stamp_valid       (stamp_valid),
      .stamp             (stamp),
      .stamp_ready       (stamp_ready),
      .m_axis_tdata      (m_axis_tdata),
      .m_axis_tkeep      (m_axis_tkeep),
      .m_axis_tlast      (m_axis_tlast),
      .m_axis_tuser      (m_axis_tuser),
      .m_axis_tvalid     (m_axis_tvalid),
      .m_axis_tready     (m_axis_tready),
      .cpl_valid         (cpl_valid),
      .cpl_tag           (cpl_tag),
      .cpl_dropped       (cpl_dropped),
      .pdcfg_valid       (pdcfg_valid),
      .pdcfg             (pdcfg),
      .pdcfg_ready       (pdcfg_ready),
      .pdcfg_rsp_valid   (pdcfg_rsp_valid),
      .pdcfg_rsp         (pdcfg_rsp),
      .cnt_valid         (cnt_valid),
      .cnt               (cnt),
      .cnt_ready         (cnt_ready),
      .irq_set           (irq_set),
      .count             (lclk_count),
      .slot_valid        (slot_valid),
      .slot              (slot),
      .slot_ready        (slot_ready),
      .slot_busy         (slot_busy),
      .slot_clear        (slot_clear)
  );

  // Configuration
  localparam logic [63:0] CLOCK_ID = 64'h0011_22FF_FE33_4455;
  localparam logic [47:0] MAC_BASE = 48'h0200_5E10_20F0;
  logic [7:0] log_sync[NP][ND];
  logic [7:0] log_announce[NP][ND];
  logic [7:0] log_signaling[NP][ND];
  logic [63:0] path_entries[ND][$];
  bit path_tlv[ND];

  initial begin
    regs = '0;
    regs.clock_identity = CLOCK_ID;
    regs.mac_base = MAC_BASE;
    regs.cmlds_enable = 1'b1;
    regs.port_enable = '1;
    regs.domain_enable = 4'hF;
    regs.domain_number = {8'd23, 8'd17, 8'd5, 8'd0};
    for (int p = 0; p < NP; p++) regs.log_pdelay_interval[p] = 8'd0;
    regs.sync_receipt_timeout = 8'd3;
    regs.announce_receipt_timeout = 8'd3;
    regs.gptp_capable_receipt_timeout = 8'd3;
    regs.follow_up_timeout_log = 8'hFD;
    // wc_sync requests Syncs on master ports only
    for (int d = 0; d < MAX_DOMAINS; d++) for (int p = 0; p < MAX_PORTS; p++) port_role[d][p] = ROLE_MASTER;
    for (int p = 0; p < NP; p++) begin
      port_up[p] = 1'b1;
      for (int d = 0; d < ND; d++) begin
        log_sync[p][d] = 8'hFD;
        log_announce[p][d] = 8'h00;
        log_signaling[p][d] = 8'h00;
      end
    end
    for (int d = 0; d < ND; d++) begin
      path_tlv[d] = 0;
      bmca_tx_hold[d] = 0;
    end
  end

  // ------------------------------------------------------------------
  // Reference frame model, written from the field table
  // ------------------------------------------------------------------
  function automatic void push(ref bytes_t q, input logic [127:0] value, input int count);
    for (int i = count - 1; i >= 0; i--) q.push_back(value[8*i+:8]);
  endfunction

  // TLV fields of domain word 0, which one-step Syncs carry; a Follow_Up
  // carries those of its own request
  logic [143:0] gm_fields[ND];

  function automatic bytes_t model_frame(input wc_tx_kind_e kind, input int port, input int dom,
                                         input logic [15:0] seq, input wc_tx_body_fup_t fup,
                                         input wc_tx_body_pdelay_t pd);
    bytes_t q;
    logic pdelay;
    logic [3:0] msg_type;
    logic [15:0] flags;
    logic [63:0] correction;
    logic [7:0] control, interval;
    int length_at;
    pdelay = kind inside {TXK_PDELAY_REQ, TXK_PDELAY_RESP, TXK_PDELAY_RESP_FUP};
    case (kind)
      TXK_SYNC: begin
        msg_type = 4'h0;
        flags = 16'h0208;
        correction = 0;
        control = 8'd0;
        interval = log_sync[port][dom];
      end
      TXK_FOLLOW_UP: begin
        msg_type = 4'h8;
        flags = 16'h0008;
        correction = fup.correction;
        control = 8'd2;
        interval = log_sync[port][dom];
      end
      TXK_PDELAY_REQ: begin
        msg_type = 4'h2;
        flags = 16'h0000;
        correction = 0;
        control = 8'd5;
        interval = regs.log_pdelay_interval[port];
      end
      TXK_PDELAY_RESP: begin
        msg_type = 4'h3;
        flags = 16'h0200;
        correction = {48'b0, pd.correction_frac};
        control = 8'd5;
        interval = 8'h7F;
      end
      default: begin
        msg_type = 4'hA;
        flags = 16'h0000;
        correction = {48'b0, pd.correction_frac};
        control = 8'd5;
        interval = 8'h7F;
      end
    endcase
    // Ethernet header
    push(q, 48'h0180_C200_000E, 6);
    push(q, MAC_BASE + 48'(port), 6);
    push(q, 16'h88F7, 2);
    // PTP header
    q.push_back({(pdelay && regs.cmlds_enable) ? 4'h2 : 4'h1, msg_type});
    q.push_back(8'h12);
    length_at = q.size();
    push(q, 0, 2);
    q.push_back(pdelay ? 8'd0 : regs.domain_number[dom]);
    q.push_back(8'd0);
    push(q, flags, 2);
    push(q, correction, 8);
    push(q, 0, 4);
    push(q, CLOCK_ID, 8);
    push(q, 16'(port + 1), 2);
    push(q, seq, 2);
    q.push_back(control);
    q.push_back(interval);
    // Body
    case (kind)
      TXK_SYNC: push(q, 0, 10);
      TXK_FOLLOW_UP: begin
        push(q, fup.origin, 10);
        push(q, 16'h0003, 2);
        push(q, 16'd28, 2);
        push(q, 24'h0080C2, 3);
        push(q, 24'h000001, 3);
        push(q, fup.rate_offset, 4);
        push(q, fup.tlv[15:0], 2);
        push(q, fup.tlv[111:16], 12);
        push(q, fup.tlv[143:112], 4);
      end
      TXK_PDELAY_REQ: begin
        push(q, 0, 10);
        push(q, 0, 10);
      end
      default: begin
        push(q, pd.timestamp, 10);
        push(q, pd.requesting_port_id, 10);
      end
    endcase
    q[length_at]   = 8'((q.size() - 14) >> 8);
    q[length_at+1] = 8'(q.size() - 14);
    while (q.size() < 60) q.push_back(8'h00);
    return q;
  endfunction

  // Path traces as wc_bmca keeps them: the entries of each domain, or no
  // path-trace TLV at all. The read port answers a beat with frame bytes
  // 80 + 8j to 87 + 8j of the Announce, made from the TLV bytes.
  int pt_ready_pct = 100;

  function automatic bytes_t path_tlv_bytes(input int dom);
    bytes_t q;
    if (!path_tlv[dom]) return q;
    push(q, 16'h0008, 2);
    push(q, 16'(8 * path_entries[dom].size()), 2);
    foreach (path_entries[dom][i]) push(q, path_entries[dom][i], 8);
    return q;
  endfunction

  always_comb begin
    for (int d = 0; d < ND; d++) pt_len[d] = path_tlv[d] ? 8'(path_entries[d].size()) : 8'd0;
  end

  initial pt_rd_data = '0;

  // Drawn only when stalls are asked for, so the other tests keep their streams
  always @(negedge clk) pt_rd_ready = (pt_ready_pct >= 100) || ($urandom_range(99) < pt_ready_pct);

  always @(posedge clk) begin
    if (rst_n && pt_rd_valid && pt_rd_ready) begin
      bytes_t tlv;
      logic [63:0] value;
      tlv   = path_tlv_bytes(pt_rd_domain);
      value = 'x;
      // bytes 78 and 79 of the frame are the tlvType in the slot
      for (int b = 0; b < 8; b++) begin
        int at;
        at = 2 + 8 * pt_rd_beat + b;
        if (at < tlv.size()) value[63-8*b-:8] = tlv[at];
      end
      if (!path_tlv[pt_rd_domain]) fail("path-trace read for a domain without a path trace");
      if (8 * pt_rd_beat + 2 >= tlv.size())
        fail($sformatf("path-trace read past the end, beat %0d", pt_rd_beat));
      pt_rd_data <= value;
    end
  end

  // Announce and Signaling, from the layouts of the two messages
  function automatic bytes_t model_bmca_frame(input wc_tx_kind_e kind, input int port,
                                              input int dom, input logic [15:0] seq,
                                              input wc_tx_body_announce_t body);
    bytes_t q, tlv;
    bit announce;
    announce = kind == TXK_ANNOUNCE;
    push(q, 48'h0180_C200_000E, 6);
    push(q, MAC_BASE + 48'(port), 6);
    push(q, 16'h88F7, 2);
    q.push_back(announce ? 8'h1B : 8'h1C);
    q.push_back(8'h12);
    push(q, 0, 2);
    q.push_back(regs.domain_number[dom]);
    q.push_back(8'd0);
    push(q, announce ? body.flags : 16'h0000, 2);
    push(q, 0, 8);
    push(q, 0, 4);
    push(q, CLOCK_ID, 8);
    push(q, 16'(port + 1), 2);
    push(q, seq, 2);
    q.push_back(8'd5);
    q.push_back(announce ? log_announce[port][dom] : 8'h7F);
    if (announce) begin
      push(q, 0, 10);
      push(q, body.current_utc_offset, 2);
      q.push_back(8'd0);
      q.push_back(body.priority1);
      push(q, body.clock_quality, 4);
      q.push_back(body.priority2);
      push(q, body.gm_identity, 8);
      push(q, body.steps_removed, 2);
      q.push_back(body.time_source);
      tlv = path_tlv_bytes(dom);
      foreach (tlv[i]) q.push_back(tlv[i]);
    end else begin
      push(q, 64'hFFFF_FFFF_FFFF_FFFF, 8);
      push(q, 16'hFFFF, 2);
      push(q, 16'h8000, 2);
      push(q, 16'd12, 2);
      push(q, 24'h0080C2, 3);
      push(q, 24'h000004, 3);
      q.push_back(log_signaling[port][dom]);
      q.push_back(8'h00);
      push(q, 0, 4);
    end
    q[16] = 8'((q.size() - 14) >> 8);
    q[17] = 8'(q.size() - 14);
    while (q.size() < 60) q.push_back(8'h00);
    return q;
  endfunction

  // ------------------------------------------------------------------
  // Scoreboard state
  // ------------------------------------------------------------------
  typedef struct {
    logic [15:0] ref_id;
    logic [15:0] ref_alt;
    logic [15:0] ref_window[$];
    logic [COUNT_W-1:0] ts;
    bit dropped;
    bit two_step;
  } exp_rpt_t;

  exp_rpt_t exp_rpt[int];  // key: port, kind, domain, sequenceId
  int errors = 0;
  int frames_seen[NP];
  int frames_kind[NP][8];
  int cnt_tx[NP];
  int cnt_discard[32][16];
  int irq_norecord = 0, irq_refused = 0;
  int rpt_count = 0, rpt_dropped_count = 0;
  logic [15:0] sync_seq[NP][ND];
  bit sync_resync[NP][ND];
  logic [15:0] pdreq_seq[NP];
  bit pdreq_resync[NP];
  logic [15:0] sync_refs[ND][$];
  logic [15:0] pdreq_refs[NP][$];
  wc_tx_body_fup_t fup_bodies[NP][ND][$];
  wc_tx_body_pdelay_t resp_bodies[NP][$];
  logic [15:0] resp_refs[NP][$];
  wc_tx_body_pdelay_t rfup_bodies[NP][$];
  bytes_t bmca_frames[NP][$];
  int bmca_sent = 0;
  // Announce and Signaling frames also go to a dump that tshark decodes
  int bmca_dump = 0;
  string bmca_dump_path;
  // reported two-step Syncs: last sequenceId and a count
  logic [15:0] reported_seq[NP][ND];
  int reported_count[NP][ND];
  // every Sync report, not dropped: its ref_id and sequenceId
  logic [15:0] sync_rpt_refs[NP][ND][$];
  logic [15:0] sync_rpt_seqs[NP][ND][$];
  int dropped_sync[NP][ND];
  // frame order log: kind and domain per frame
  int order_log[NP][$];
  logic [15:0] fup_seq_log[NP][ND][$];
  // gmTimeBaseIndicator, lastGmPhaseChange and scaledLastGmFreqChange as sent
  logic [143:0] fup_tlv_log[NP][ND][$];
  longint first_beat_cycle[NP][$];
  // tags outstanding at the MAC as seen by the testbench
  bit tag_busy[NP][8][4];
  bit tag_rpt[NP][8][4];
  bit tag_cpl[NP][8][4];
  longint last_tlast_cycle[NP];

  longint sync_ref_cycles[ND][$];
  longint pdreq_ref_cycles[NP][$];

  // The two newest refs accepted before a frame's first beat
  // A frame waiting behind a long frame can be built well before its first
  // beat: its build follows the tlast two frames back on its port, so any ref
  // that was newest from then to the first beat is a right one
  longint tlast_hist[NP][$];

  function automatic void window_refs(input logic [15:0] refs[$], input longint at[$],
                                      input longint from, input longint to,
                                      output logic [15:0] window[$]);
    window = {};
    for (int i = 0; i < refs.size(); i++) begin
      if (at[i] < to && (at[i] >= from || i + 1 >= refs.size() || at[i+1] >= from)) begin
        window.push_back(refs[i]);
      end
    end
  endfunction

  function automatic void newest_refs(input logic [15:0] refs[$], input longint at[$],
                                      input longint first_beat, output logic [15:0] newest,
                                      output logic [15:0] older);
    newest = 0;
    older  = 0;
    for (int i = 0; i < refs.size(); i++) begin
      if (at[i] < first_beat) begin
        older  = newest;
        newest = refs[i];
      end
    end
    if (refs.size() == 1) older = newest;
  endfunction

  function automatic int rpt_key(int port, int kind, int dom, logic [15:0] seq);
    return (port << 24) | (kind << 20) | (dom << 16) | seq;
  endfunction

  task automatic fail(input string msg);
    errors++;
    $error("%0d: %s", cyc, msg);
  endtask

  // ------------------------------------------------------------------
  // MAC model: AXI4-Stream sink, completions and shim reports
  // ------------------------------------------------------------------
  typedef struct {
    longint due;
    logic [7:0] tag;
    bit dropped;
    bit stale;
  } cpl_item_t;

  typedef struct {
    longint due;
    wc_tx_stamp_t st;
    logic [7:0] tag;
  } stamp_item_t;

  int ready_pct[NP];
  int drop_pct [NP];
  int cpl_min[NP], cpl_max[NP];
  int rpt_min[NP], rpt_max[NP];
  int beat_budget[NP];  // beats the MAC still takes, -1 for no limit
  // tready pattern: READY_RANDOM draws ready_pct each cycle, READY_BURST holds
  // runs of ready and stall, READY_EVERY is high one cycle in ready_period
  typedef enum {
    READY_RANDOM,
    READY_BURST,
    READY_EVERY
  } ready_mode_e;
  ready_mode_e ready_mode[NP];
  int ready_period[NP];
  int ready_run[NP];
  bit ready_on[NP];
  bit shuffle_reports = 0;
  int rpt_ready_pct = 80;
  int cnt_ready_pct = 80;

  bytes_t cur_frame[NP];
  logic [7:0] cur_tag[NP];
  int cur_beats[NP];
  bit cur_stall_mid[NP], cur_stall_last[NP];
  bit in_frame[NP];
  cpl_item_t cpl_q[NP][$];
  stamp_item_t stamp_q[NP][$];
  // A completion the MAC keeps back while later ones pass it: that of the
  // port's next frame of hold_kind (-1 for none) and hold_domain
  int hold_kind[NP];
  int hold_domain[NP];
  cpl_item_t held_cpl[NP][$];
  longint last_rpt_due[NP];
  longint last_cpl_due[NP];
  bit stale_frame[NP];
  bit axis_held[NP];

  // Sync frames by step, and an Ethernet dump of the one-step ones for tshark
  int one_step_frames[NP][ND];
  int two_step_frames[NP][ND];
  int two_step_routed[NP];
  int os_dump = 0;

  initial begin
    for (int p = 0; p < NP; p++) begin
      ready_pct[p] = 100;
      drop_pct[p] = 0;
      cpl_min[p] = 5;
      cpl_max[p] = 40;
      rpt_min[p] = 5;
      rpt_max[p] = 40;
      beat_budget[p] = -1;
      ready_mode[p] = READY_RANDOM;
      ready_period[p] = 2;
      ready_run[p] = 0;
      ready_on[p] = 0;
      in_frame[p] = 0;
      cur_beats[p] = 0;
      cur_stall_mid[p] = 0;
      cur_stall_last[p] = 0;
      axis_held[p] = 0;
      last_rpt_due[p] = 0;
      last_cpl_due[p] = 0;
      cnt_tx[p] = 0;
      hold_kind[p] = -1;
      hold_domain[p] = 0;
      frames_seen[p] = 0;
      pdreq_seq[p] = 0;
      pdreq_resync[p] = 0;
      stale_frame[p] = 0;
      for (int k = 0; k < 8; k++) frames_kind[p][k] = 0;
      for (int d = 0; d < ND; d++) begin
        sync_seq[p][d] = 0;
        sync_resync[p][d] = 0;
        reported_count[p][d] = 0;
        dropped_sync[p][d] = 0;
      end
      m_axis_tready[p] = 0;
      cpl_valid[p] = 0;
      cpl_tag[p] = 0;
      cpl_dropped[p] = 0;
      stamp_valid[p] = 0;
      stamp[p] = '0;
    end
    for (int r = 0; r < 32; r++) for (int m = 0; m < 16; m++) cnt_discard[r][m] = 0;
  end

  // Drive side at the falling edge
  always @(negedge clk) begin
    for (int p = 0; p < NP; p++) begin
      m_axis_tready[p] = (beat_budget[p] != 0) && ($urandom_range(99) < ready_pct[p]);
      if (ready_mode[p] == READY_BURST) begin
        if (ready_run[p] == 0) begin
          ready_on[p]  = !ready_on[p];
          ready_run[p] = ready_on[p] ? $urandom_range(6, 1) : $urandom_range(25, 1);
        end
        ready_run[p]--;
        m_axis_tready[p] = (beat_budget[p] != 0) && ready_on[p];
      end else if (ready_mode[p] == READY_EVERY) begin
        m_axis_tready[p] = (beat_budget[p] != 0) && (cyc % ready_period[p] == 0);
      end
      cpl_valid[p] = 0;
      if (cpl_q[p].size() > 0 && cpl_q[p][0].due <= cyc) begin
        cpl_valid[p] = 1;
        cpl_tag[p] = cpl_q[p][0].tag;
        cpl_dropped[p] = cpl_q[p][0].dropped;
      end
      stamp_valid[p] = 0;
      if (stamp_q[p].size() > 0 && stamp_q[p][0].due <= cyc) begin
        stamp_valid[p] = 1;
        stamp[p] = stamp_q[p][0].st;
      end
    end
    sync_rpt_ready = $urandom_range(99) < rpt_ready_pct;
    pdelay_rpt_ready = $urandom_range(99) < rpt_ready_pct;
    bmca_rpt_ready = 1;
    cnt_ready = $urandom_range(99) < cnt_ready_pct;
  end

  // FCS that the MAC appends, in wire order, since tshark checks it
  function automatic string fcs_hex(input bytes_t data);
    bit [31:0] crc = 32'hFFFF_FFFF;
    foreach (data[i]) begin
      crc = crc ^ 32'(data[i]);
      for (int b = 0; b < 8; b++) crc = crc[0] ? (crc >> 1) ^ 32'hEDB8_8320 : crc >> 1;
    end
    crc = ~crc;
    return $sformatf("%02x%02x%02x%02x", crc[7:0], crc[15:8], crc[23:16], crc[31:24]);
  endfunction

  // One frame for tshark, with the fields it must decode
  // Frame line of a dump, the frame in hex with its FCS
  task automatic dump_frame_line(input int file, input int index, input int p, input bytes_t data);
    string hex;
    hex = "";
    foreach (data[i]) hex = {hex, $sformatf("%02x", data[i])};
    $fdisplay(file, "frame %0d %0d 0 %0d %s%s", index, cyc * 2000, p, hex, fcs_hex(data));
  endtask

  task automatic dump_bmca_frame(input int p, input bytes_t data);
    int length;
    dump_frame_line(bmca_dump, bmca_sent, p, data);
    length = {data[16], data[17]};
    if (data[14][3:0] == MSG_ANNOUNCE) begin
      $fdisplay(
          bmca_dump,
          "expect %0d ptp.v2.messagelength=%0d ptp.v2.sequenceid=%0d ptp.v2.an.localstepsremoved=%0d%s",
          bmca_sent, length, {data[44], data[45]}, {data[75], data[76]}, (length > 64) ? $sformatf
          (" ptp.v2.an.lengthField=%0d", length - 68) : "");
    end else begin
      $fdisplay(
          bmca_dump,
          "expect %0d ptp.v2.messagelength=%0d ptp.v2.sequenceid=%0d ptp.as.sig.tlv.gptpcapablemessageinterval=%0d",
          bmca_sent, length, {data[44], data[45]}, $signed(data[68]));
    end
  endtask

  // Checks of the frame just completed
  task automatic check_frame(input int p, input logic [7:0] tag, input bytes_t data);
    wc_tx_kind_e kind;
    int dom;
    bytes_t expect_bytes;
    logic [15:0] seq;
    bit matched;
    wc_tx_body_fup_t fup0;
    wc_tx_body_pdelay_t pd0;
    logic [15:0] ref_id;
    logic [15:0] ref_alt;
    logic [15:0] ref_window[$];
    fup0 = '0;
    pd0 = '0;
    kind = wc_tx_kind_e'(tag[7:5]);
    dom = tag[4:3];
    seq = {data[44], data[45]};
    matched = 0;
    ref_id = '0;
    case (kind)
      TXK_SYNC: begin
        if (sync_resync[p][dom]) begin
          sync_seq[p][dom] = seq;
          sync_resync[p][dom] = 0;
        end
        if (data[20][1]) begin
          expect_bytes = model_frame(kind, p, dom, sync_seq[p][dom], fup0, pd0);
          two_step_frames[p][dom]++;
        end else begin
          expect_bytes = model_one_step_frame(p, dom, sync_seq[p][dom]);
          one_step_frames[p][dom]++;
          if (os_dump != 0) dump_one_step_frame(p, data);
        end
        matched = expect_bytes == data;
        sync_seq[p][dom]++;
        newest_refs(sync_refs[dom], sync_ref_cycles[dom], first_beat_cycle[p][$], ref_id, ref_alt);
        window_refs(sync_refs[dom], sync_ref_cycles[dom],
                    (tlast_hist[p].size() >= 2) ? tlast_hist[p][$-1] : 0, first_beat_cycle[p][$],
                    ref_window);
      end
      TXK_FOLLOW_UP: begin
        fup_seq_log[p][dom].push_back(seq);
        begin
          logic [143:0] tlv;
          for (int i = 0; i < 18; i++) tlv[8*(17-i)+:8] = data[72+i];
          fup_tlv_log[p][dom].push_back(tlv);
        end
        for (int i = 0; i < fup_bodies[p][dom].size() && !matched; i++) begin
          expect_bytes = model_frame(kind, p, dom, fup_bodies[p][dom][i].sequence_id,
                                     fup_bodies[p][dom][i], pd0);
          if (expect_bytes == data) begin
            matched = 1;
            for (int j = 0; j <= i; j++) void'(fup_bodies[p][dom].pop_front());
          end
        end
      end
      TXK_PDELAY_REQ: begin
        if (pdreq_resync[p]) begin
          pdreq_seq[p] = seq;
          pdreq_resync[p] = 0;
        end
        expect_bytes = model_frame(kind, p, 0, pdreq_seq[p], fup0, pd0);
        matched = expect_bytes == data;
        pdreq_seq[p]++;
        newest_refs(pdreq_refs[p], pdreq_ref_cycles[p], first_beat_cycle[p][$], ref_id, ref_alt);
        window_refs(pdreq_refs[p], pdreq_ref_cycles[p],
                    (tlast_hist[p].size() >= 2) ? tlast_hist[p][$-1] : 0, first_beat_cycle[p][$],
                    ref_window);
      end
      TXK_PDELAY_RESP: begin
        for (int i = 0; i < resp_bodies[p].size() && !matched; i++) begin
          expect_bytes =
              model_frame(kind, p, 0, resp_bodies[p][i].sequence_id, fup0, resp_bodies[p][i]);
          if (expect_bytes == data) begin
            matched = 1;
            ref_id  = resp_refs[p][i];
            for (int j = 0; j <= i; j++) begin
              void'(resp_bodies[p].pop_front());
              void'(resp_refs[p].pop_front());
            end
          end
        end
      end
      TXK_PDELAY_RESP_FUP: begin
        for (int i = 0; i < rfup_bodies[p].size() && !matched; i++) begin
          expect_bytes =
              model_frame(kind, p, 0, rfup_bodies[p][i].sequence_id, fup0, rfup_bodies[p][i]);
          if (expect_bytes == data) begin
            matched = 1;
            for (int j = 0; j <= i; j++) void'(rfup_bodies[p].pop_front());
          end
        end
      end
      TXK_ANNOUNCE, TXK_SIGNALING: begin
        if (bmca_frames[p].size() == 0) begin
          fail($sformatf("port %0d: Announce or Signaling frame with no request", p));
        end else begin
          expect_bytes = bmca_frames[p].pop_front();
          matched = expect_bytes == data;
          bmca_sent++;
          if (bmca_dump != 0) dump_bmca_frame(p, data);
        end
      end
      default: fail($sformatf("port %0d: frame of unknown kind %0d", p, kind));
    endcase
    if (!matched) begin
      string s;
      s = "";
      foreach (data[i]) s = {s, $sformatf("%02x", data[i])};
      fail($sformatf(
           "port %0d kind %0d domain %0d: frame differs from the model: %s", p, kind, dom, s));
      s = "";
      foreach (expect_bytes[i]) s = {s, $sformatf("%02x", expect_bytes[i])};
      $display("  expected (last candidate): %s", s);
    end

    // Completion and report of this frame; one cut off by a link down has none
    begin
      cpl_item_t c;
      stamp_item_t s;
      bit drop;
      drop = $urandom_range(99) < drop_pct[p];
      c.tag = tag;
      c.dropped = drop;
      c.stale = 0;
      c.due = cyc + $urandom_range(cpl_max[p], cpl_min[p]);
      if (c.due <= last_cpl_due[p]) c.due = last_cpl_due[p] + 1;
      last_cpl_due[p] = c.due;
      if (hold_kind[p] == int'(kind) && hold_domain[p] == dom) begin
        held_cpl[p].push_back(c);
        hold_kind[p] = -1;
      end else begin
        cpl_q[p].push_back(c);
      end
      if (!drop) begin
        s.tag = tag;
        s.st = '0;
        s.st.ts_count = COUNT_W'($urandom);
        s.st.msg_type = data[14][3:0];
        s.st.major_sdo_id = data[14][7:4];
        s.st.domain_number = data[18];
        s.st.sequence_id = seq;
        s.st.two_step = data[20][1];
        if (kind == TXK_SYNC && !data[20][1]) shim_take(p, data, s.st);
        s.due = cyc + $urandom_range(rpt_max[p], rpt_min[p]);
        if (s.due <= last_rpt_due[p]) s.due = last_rpt_due[p] + 1;
        last_rpt_due[p] = s.due;
        // swap with the report before, unless that one is already presented
        if (shuffle_reports && stamp_q[p].size() > 0 && stamp_q[p][$].due > cyc + 1 &&
            $urandom_range(
                1
            )) begin
          stamp_item_t t;
          t = stamp_q[p][$];
          s.due = t.due;
          t.due = last_rpt_due[p];
          stamp_q[p][$] = s;
          stamp_q[p].push_back(t);
        end else begin
          stamp_q[p].push_back(s);
        end
      end
      if (kind inside {TXK_SYNC, TXK_PDELAY_REQ, TXK_PDELAY_RESP} && !stale_frame[p]) begin
        exp_rpt_t e;
        e.ref_id = ref_id;
        e.ref_alt = (kind == TXK_PDELAY_RESP) ? ref_id : ref_alt;
        e.ref_window = (kind == TXK_PDELAY_RESP) ? '{} : ref_window;
        e.ts = drop ? '0 : s.st.ts_count;
        e.dropped = drop;
        // the report carries the frame's own twoStepFlag, whatever ONE_STEP_ENABLE holds
        e.two_step = !drop && s.st.two_step;
        exp_rpt[rpt_key(p, kind, dom, seq)] = e;
        if (kind == TXK_SYNC && drop) dropped_sync[p][dom]++;
      end
      stale_frame[p] = 0;
    end
  endtask

  // AXI4-Stream rules at every port: a beat once offered stays offered and
  // unchanged until the MAC takes it, and no offered field is unknown
  logic [63:0] held_data[NP];
  logic [7:0] held_keep[NP];
  logic held_last[NP];
  logic [7:0] held_user[NP];
  int axis_stalls = 0;

  always @(posedge clk) begin
    for (int p = 0; p < NP; p++) begin
      if (!rst_n) begin
        axis_held[p] = 0;
      end else begin
        if (axis_held[p] && (m_axis_tvalid[p] !== 1'b1 || m_axis_tdata[p] !== held_data[p] ||
                             m_axis_tkeep[p] !== held_keep[p] || m_axis_tlast[p] !== held_last[p] ||
                             m_axis_tuser[p] !== held_user[p])) begin
          fail($sformatf("port %0d: beat withdrawn or changed before it was taken", p));
        end
        if (m_axis_tvalid[p] === 1'bx) fail($sformatf("port %0d: tvalid unknown", p));
        if (m_axis_tvalid[p] === 1'b1 &&
            $isunknown({m_axis_tdata[p], m_axis_tkeep[p], m_axis_tlast[p], m_axis_tuser[p]})) begin
          fail($sformatf("port %0d: unknown field in an offered beat", p));
        end
        axis_held[p] = m_axis_tvalid[p] && !m_axis_tready[p];
        held_data[p] = m_axis_tdata[p];
        held_keep[p] = m_axis_tkeep[p];
        held_last[p] = m_axis_tlast[p];
        held_user[p] = m_axis_tuser[p];
        if (axis_held[p]) begin
          axis_stalls++;
          if (m_axis_tlast[p]) cur_stall_last[p] = 1;
          else cur_stall_mid[p] = 1;
        end
      end
    end
  end

  // Frame shapes of the transmit specification: beats and the last tkeep of
  // each kind, and of an Announce by its path entries
  typedef enum {
    SHAPE_SYNC,
    SHAPE_ONE_STEP,
    SHAPE_FOLLOW_UP,
    SHAPE_PDELAY_REQ,
    SHAPE_PDELAY_RESP,
    SHAPE_PDELAY_RESP_FUP,
    SHAPE_SIGNALING,
    SHAPE_ANNOUNCE_NO_PATH,
    SHAPE_ANNOUNCE_ONE,
    SHAPE_ANNOUNCE_MAX,
    SHAPE_ANNOUNCE_OTHER,
    NUM_SHAPES
  } shape_e;

  localparam int PATH_MAX_ENTRIES = 128;

  // frames per shape, on GMII (0) and XGMII (1) ports, and those stalled
  int shape_frames[2][NUM_SHAPES];
  int shape_stall_mid[2][NUM_SHAPES];
  int shape_stall_last[2][NUM_SHAPES];

  initial begin
    for (int x = 0; x < 2; x++) begin
      for (int k = 0; k < NUM_SHAPES; k++) begin
        shape_frames[x][k] = 0;
        shape_stall_mid[x][k] = 0;
        shape_stall_last[x][k] = 0;
      end
    end
  end

  task automatic check_shape(input int p, input logic [7:0] tag, input bytes_t data, input int beats,
                             input logic [7:0] keep);
    shape_e shape;
    int entries, want_beats;
    logic [7:0] want_keep;
    wc_tx_kind_e kind;
    kind = wc_tx_kind_e'(tag[7:5]);
    entries = pt_len[tag[4:3]];
    case (kind)
      TXK_SYNC: begin
        shape = (data.size() > 20 && !data[20][1]) ? SHAPE_ONE_STEP : SHAPE_SYNC;
        want_beats = (shape == SHAPE_ONE_STEP) ? 12 : 8;
        want_keep = (shape == SHAPE_ONE_STEP) ? 8'h03 : 8'h0F;
      end
      TXK_FOLLOW_UP: begin
        shape = SHAPE_FOLLOW_UP;
        want_beats = 12;
        want_keep = 8'h03;
      end
      TXK_PDELAY_REQ, TXK_PDELAY_RESP, TXK_PDELAY_RESP_FUP: begin
        shape = (kind == TXK_PDELAY_REQ) ? SHAPE_PDELAY_REQ :
            (kind == TXK_PDELAY_RESP) ? SHAPE_PDELAY_RESP : SHAPE_PDELAY_RESP_FUP;
        want_beats = 9;
        want_keep = 8'h0F;
      end
      TXK_SIGNALING: begin
        shape = SHAPE_SIGNALING;
        want_beats = 10;
        want_keep = 8'h03;
      end
      TXK_ANNOUNCE: begin
        shape = (entries == 0) ? SHAPE_ANNOUNCE_NO_PATH : (entries == 1) ? SHAPE_ANNOUNCE_ONE :
            (entries == PATH_MAX_ENTRIES) ? SHAPE_ANNOUNCE_MAX : SHAPE_ANNOUNCE_OTHER;
        want_beats = (entries == 0) ? 10 : 11 + entries;
        want_keep = (entries == 0) ? 8'h3F : 8'h03;
      end
      default: return;
    endcase
    if (beats != want_beats || keep != want_keep) begin
      fail($sformatf("port %0d: %s frame of %0d beats with last tkeep %02h, expected %0d and %02h",
                     p, shape.name(), beats, keep, want_beats, want_keep));
    end
    shape_frames[p >= 8][shape]++;
    if (cur_stall_mid[p]) shape_stall_mid[p >= 8][shape]++;
    if (cur_stall_last[p]) shape_stall_last[p >= 8][shape]++;
  endtask

  // Sample side at the rising edge
  always @(posedge clk) begin
    for (int p = 0; p < NP; p++) begin
      if (rst_n && m_axis_tvalid[p] && m_axis_tready[p]) begin
        if (beat_budget[p] > 0) beat_budget[p]--;
        if (!in_frame[p]) begin
          wc_tx_kind_e k;
          int dm;
          in_frame[p] = 1;
          cur_frame[p] = {};
          cur_tag[p] = m_axis_tuser[p];
          k = wc_tx_kind_e'(m_axis_tuser[p][7:5]);
          dm = m_axis_tuser[p][4:3];
          // Announce and Signaling keep no record, so their tags may repeat
          if (tag_busy[p][k][dm] && !(k inside {TXK_ANNOUNCE, TXK_SIGNALING})) begin
            fail($sformatf(
                 "port %0d: frame with tag %02x sent before its record was released",
                 p,
                 m_axis_tuser[p]
                 ));
          end
          tag_busy[p][k][dm] = 1;
          tag_rpt[p][k][dm]  = 0;
          tag_cpl[p][k][dm]  = 0;
          first_beat_cycle[p].push_back(cyc);
        end else if (m_axis_tuser[p] != cur_tag[p]) begin
          fail($sformatf("port %0d: tuser changed inside a frame", p));
        end
        for (int b = 0; b < 8; b++) begin
          if (m_axis_tkeep[p][b]) cur_frame[p].push_back(m_axis_tdata[p][8*b+:8]);
        end
        if (!m_axis_tlast[p] && m_axis_tkeep[p] != 8'hFF) fail("tkeep not all ones before tlast");
        cur_beats[p]++;
        if (m_axis_tlast[p]) begin
          check_shape(p, cur_tag[p], cur_frame[p], cur_beats[p], m_axis_tkeep[p]);
          cur_beats[p] = 0;
          cur_stall_mid[p] = 0;
          cur_stall_last[p] = 0;
          in_frame[p] = 0;
          frames_seen[p]++;
          frames_kind[p][cur_tag[p][7:5]]++;
          order_log[p].push_back({cur_tag[p][7:5], 2'b00, cur_tag[p][4:3]});
          last_tlast_cycle[p] = cyc;
          check_frame(p, cur_tag[p], cur_frame[p]);
          tlast_hist[p].push_back(cyc);
        end
      end

      // Completions and reports delivered in this cycle
      if (cpl_valid[p]) begin
        wc_tx_kind_e k;
        int dm;
        k  = wc_tx_kind_e'(cpl_tag[p][7:5]);
        dm = cpl_tag[p][4:3];
        void'(cpl_q[p].pop_front());
        if (cpl_dropped[p]) tag_busy[p][k][dm] = 0;
        else tag_cpl[p][k][dm] = 1;
        if (tag_cpl[p][k][dm] && tag_rpt[p][k][dm]) tag_busy[p][k][dm] = 0;
      end
      if (rst_n && stamp_valid[p] && stamp_ready[p]) begin
        wc_tx_kind_e k;
        int dm;
        k  = wc_tx_kind_e'(stamp_q[p][0].tag[7:5]);
        dm = stamp_q[p][0].tag[4:3];
        void'(stamp_q[p].pop_front());
        tag_rpt[p][k][dm] = 1;
        if (tag_cpl[p][k][dm] && tag_rpt[p][k][dm]) tag_busy[p][k][dm] = 0;
      end
    end

    // Reports routed to owners
    if (rst_n && ((sync_rpt_valid && sync_rpt_ready) || (pdelay_rpt_valid && pdelay_rpt_ready))) begin
      int key;
      key = rpt_key(rpt.port, rpt.kind, rpt.domain, rpt.sequence_id);
      rpt_count++;
      if (sync_rpt_valid != (rpt.kind == TXK_SYNC)) fail("report routed to the wrong owner");
      if (!exp_rpt.exists(key)) begin
        fail($sformatf(
             "unexpected report port %0d kind %0d domain %0d seq %0d dropped %0d",
             rpt.port,
             rpt.kind,
             rpt.domain,
             rpt.sequence_id,
             rpt.dropped
             ));
      end else begin
        if (exp_rpt[key].dropped != rpt.dropped) fail("report dropped flag differs");
        if (exp_rpt[key].two_step != rpt.two_step) begin
          fail($sformatf("report of port %0d kind %0d seq %0d: two_step %0d, expected %0d", rpt.port,
                         rpt.kind, rpt.sequence_id, rpt.two_step, exp_rpt[key].two_step));
        end
        if (rpt.kind == TXK_SYNC && rpt.two_step) two_step_routed[rpt.port]++;
        if (!rpt.dropped && exp_rpt[key].ts != rpt.tx_ts.count) fail("report timestamp differs");
        if (exp_rpt[key].ref_id != rpt.ref_id && exp_rpt[key].ref_alt != rpt.ref_id &&
            !(rpt.ref_id inside {exp_rpt[key].ref_window})) begin
          fail($sformatf(
               "report kind %0d ref_id %04x, expected %04x",
               rpt.kind,
               rpt.ref_id,
               exp_rpt[key].ref_id
               ));
        end
        if (rpt.dropped) rpt_dropped_count++;
        if (rpt.kind == TXK_SYNC && !rpt.dropped) begin
          reported_seq[rpt.port][rpt.domain] = rpt.sequence_id;
          reported_count[rpt.port][rpt.domain]++;
          sync_rpt_refs[rpt.port][rpt.domain].push_back(rpt.ref_id);
          sync_rpt_seqs[rpt.port][rpt.domain].push_back(rpt.sequence_id);
        end
        exp_rpt.delete(key);
      end
    end
    if (rst_n && bmca_rpt_valid) fail("report routed to wc_bmca");

    // Counter events and interrupts; outputs are not looked at in reset
    if (rst_n && cnt_valid && cnt_ready) begin
      if (cnt.kind == CNT_TX) cnt_tx[cnt.port]++;
      else if (cnt.kind == CNT_DISCARD) cnt_discard[cnt.reason][cnt.msg_type]++;
    end
    if (rst_n && irq_set[IRQ_NO_RECORD]) irq_norecord++;
    if (rst_n && irq_set[IRQ_FUP_REFUSED]) irq_refused++;
  end

  // ------------------------------------------------------------------
  // Request drivers; each channel is used by one thread at a time
  // ------------------------------------------------------------------
  bit sync_busy = 0, pdelay_busy = 0;

  // Offer from a falling edge until the DUT takes it, and withdraw at the next falling edge
  `define TB_MSG_OFFER(VALID, READY) \
    VALID = 1; \
    forever begin \
      #0.5; \
      if (READY) break; \
      @(negedge clk); \
    end \
    @(negedge clk); \
    VALID = 0;

  // As wc_sync does, a Follow_Up that is handed back is offered again unchanged,
  // after any other request waiting for the channel has had its turn
  int sync_handed_back = 0;

  task automatic sync_request(input wc_tx_req_t r);
    bit handed_back;
    forever begin
      wait (!sync_busy);
      sync_busy = 1;
      @(negedge clk);
      sync_tx = r;
      sync_tx_valid = 1;
      forever begin
        #0.5;
        if (sync_tx_ready) break;
        @(negedge clk);
      end
      handed_back = sync_tx_retry;
      @(negedge clk);
      sync_tx_valid = 0;
      sync_busy = 0;
      if (!handed_back) break;
      sync_handed_back++;
      @(posedge clk);
    end
  endtask

  task automatic pdelay_request(input wc_tx_req_t r);
    wait (!pdelay_busy);
    pdelay_busy = 1;
    @(negedge clk);
    pdelay_tx = r;
    `TB_MSG_OFFER(pdelay_tx_valid, pdelay_tx_ready)
    pdelay_busy = 0;
  endtask

  // One request of wc_bmca at a time; it is held until its frame is built, or
  // handed back at once when its port has no free slot
  int bmca_handed_back = 0;

  task automatic bmca_offer(input wc_tx_req_t r, output bit handed_back);
    int waited;
    @(negedge clk);
    bmca_tx = r;
    bmca_tx_valid = 1;
    waited = 0;
    handed_back = 0;
    forever begin
      #0.5;
      if (bmca_tx_ready) begin
        handed_back = bmca_tx_retry;
        break;
      end
      @(negedge clk);
      waited++;
      if (waited > 20000) begin
        fail("BMCA request never taken");
        break;
      end
    end
    if (handed_back) bmca_handed_back++;
    @(negedge clk);
    bmca_tx_valid = 0;
  endtask

  // As wc_bmca does: a request handed back is offered again once its port has room
  task automatic bmca_request(input wc_tx_kind_e kind, input int p, input int dom,
                              input logic [15:0] seq, input wc_tx_body_announce_t body,
                              input bit expect_sent);
    wc_tx_req_t r;
    bit handed_back;
    r = '0;
    r.port_mask = MAX_PORTS'(1) << p;
    r.domain = DOMAIN_W'(dom);
    r.kind = kind;
    r.ref_id = seq;
    r.body = (kind == TXK_SIGNALING) ? TX_BODY_W'(0) : TX_BODY_W'(body);
    if (expect_sent) bmca_frames[p].push_back(model_bmca_frame(kind, p, dom, seq, body));
    forever begin
      int waited;
      bmca_offer(r, handed_back);
      if (!handed_back) break;
      waited = 0;
      while (!bmca_tx_room[p] && waited < 40000) begin
        @(negedge clk);
        waited++;
      end
      if (!bmca_tx_room[p]) begin
        fail($sformatf("port %0d never showed room for a handed-back request", p));
        break;
      end
    end
  endtask

  function automatic wc_tx_body_announce_t random_announce();
    wc_tx_body_announce_t b;
    b = '0;
    b.flags = 16'($urandom) & 16'h003F;
    b.current_utc_offset = 16'($urandom);
    b.priority1 = 8'($urandom);
    b.clock_quality = $urandom;
    b.priority2 = 8'($urandom);
    b.gm_identity = {$urandom, $urandom};
    b.steps_removed = 16'($urandom_range(254));
    b.time_source = 8'($urandom);
    return b;
  endfunction

  // Paths change only while no Announce of the domain is in a slot, as
  // wc_bmca guarantees
  task automatic set_path(input int dom, input bit tlv, input int entries);
    int n;
    n = 0;
    while ((pt_busy[dom] || bmca_tx_valid) && n < 20000) begin
      @(posedge clk);
      n++;
    end
    @(negedge clk);
    path_tlv[dom] = tlv;
    path_entries[dom] = {};
    for (int i = 0; i < entries; i++) path_entries[dom].push_back({$urandom, $urandom});
  endtask

  task automatic send_sync(input logic [NP-1:0] mask, input int dom, input logic [15:0] ref_id);
    wc_tx_req_t r;
    r = '0;
    r.port_mask = MAX_PORTS'(mask);
    r.domain = DOMAIN_W'(dom);
    r.kind = TXK_SYNC;
    r.ref_id = ref_id;
    sync_request(r);
    sync_refs[dom].push_back(ref_id);
    sync_ref_cycles[dom].push_back(cyc);
  endtask

  task automatic cancel_sync(input logic [NP-1:0] mask, input int dom);
    wc_tx_req_t r;
    r = '0;
    r.port_mask = MAX_PORTS'(mask);
    r.domain = DOMAIN_W'(dom);
    r.kind = TXK_SYNC;
    r.cancel = 1;
    sync_request(r);
  endtask

  function automatic wc_tx_body_fup_t random_fup(input logic [15:0] seq);
    wc_tx_body_fup_t b;
    b.origin.sec  = {$urandom, $urandom};
    b.origin.ns   = $urandom_range(999_999_999);
    b.correction  = {$urandom, $urandom};
    b.rate_offset = $urandom;
    b.sequence_id = seq;
    b.tlv = {$urandom, $urandom, $urandom, $urandom, 16'($urandom)};
    return b;
  endfunction

  function automatic wc_tx_body_pdelay_t random_pdelay(input logic [15:0] seq);
    wc_tx_body_pdelay_t b;
    b.timestamp.sec = {$urandom, $urandom};
    b.timestamp.ns = $urandom_range(999_999_999);
    b.requesting_port_id = {$urandom, $urandom, $urandom};
    b.sequence_id = seq;
    b.correction_frac = $urandom;
    return b;
  endfunction

  task automatic send_fup(input int p, input int dom, input wc_tx_body_fup_t body,
                          input bit expect_sent = 1, input int ref_id = -1);
    wc_tx_req_t r;
    r = '0;
    r.port_mask = MAX_PORTS'(1) << p;
    r.domain = DOMAIN_W'(dom);
    r.kind = TXK_FOLLOW_UP;
    r.ref_id = (ref_id < 0) ? 16'(p * 16 + dom) : 16'(ref_id);
    r.body = TX_BODY_W'(body);
    if (expect_sent) fup_bodies[p][dom].push_back(body);
    sync_request(r);
  endtask

  task automatic send_pdelay(input wc_tx_kind_e kind, input int p, input logic [15:0] ref_id,
                             input wc_tx_body_pdelay_t body);
    wc_tx_req_t r;
    r = '0;
    r.port_mask = MAX_PORTS'(1) << p;
    r.kind = kind;
    r.ref_id = ref_id;
    r.body = TX_BODY_W'(body);
    case (kind)
      TXK_PDELAY_REQ: ;
      TXK_PDELAY_RESP: begin
        resp_bodies[p].push_back(body);
        resp_refs[p].push_back(ref_id);
      end
      default: rfup_bodies[p].push_back(body);
    endcase
    pdelay_request(r);
    if (kind == TXK_PDELAY_REQ) begin
      pdreq_refs[p].push_back(ref_id);
      pdreq_ref_cycles[p].push_back(cyc);
    end
  endtask

  // wc_sync's context port
  task automatic ctx_access(input bit write, input logic [CTX_ADDR_W-1:0] addr,
                            input logic [CTX_DATA_W-1:0] wdata,
                            output logic [CTX_DATA_W-1:0] rdata);
    @(negedge clk);
    ctx.write = write;
    ctx.addr  = addr;
    ctx.wdata = wdata;
    `TB_MSG_OFFER(ctx_valid, ctx_ready)
    rdata = ctx_rsp.rdata;
    if (!write && !ctx_rsp_valid) fail("context read without a response");
  endtask

  // Both words of every relay bank of a domain rewritten with random data, as
  // wc_sync does when it reuses the banks; returns the TLV fields of word 0
  task automatic rewrite_relay_banks(input int dom, output logic [143:0] fields[RELAY_BANKS]);
    logic [CTX_DATA_W-1:0] word, back;
    for (int b = 0; b < RELAY_BANKS; b++) begin
      for (int w = 0; w < 2; w++) begin
        word = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
        ctx_access(1, ctx_relay_addr(DOMAIN_W'(dom), RELAY_BANK_W'(b), w[0]), word, back);
        if (w == 0) fields[b] = word[143:0];
      end
    end
  endtask

  // Domain word 0: TLV fields that only one-step Syncs may carry
  task automatic load_gm_fields();
    logic [CTX_DATA_W-1:0] word, back;
    for (int d = 0; d < ND; d++) begin
      gm_fields[d] = {$urandom, $urandom, $urandom, $urandom, 16'($urandom)};
      word = {$urandom, $urandom, $urandom, $urandom, 112'h0, gm_fields[d]};
      word[255:144] = {$urandom, $urandom, $urandom, 16'($urandom)};
      ctx_access(1, ctx_domain_addr(DOMAIN_W'(d), 2'd0), word, back);
      ctx_access(0, ctx_domain_addr(DOMAIN_W'(d), 2'd0), '0, back);
      if (back !== word) fail($sformatf("context word of domain %0d read back wrong", d));
    end
  endtask

  task automatic pdcfg_access(input bit write, input int p, input int d, input wc_pd_field_e field,
                              input logic [7:0] value, output logic [7:0] rdata);
    @(negedge clk);
    pdcfg.write  = write;
    pdcfg.port   = PORT_W'(p);
    pdcfg.domain = DOMAIN_W'(d);
    pdcfg.field  = field;
    pdcfg.wdata  = value;
    `TB_MSG_OFFER(pdcfg_valid, pdcfg_ready)
    rdata = '0;
    if (!write) begin
      int waited;
      waited = 0;
      while (!pdcfg_rsp_valid && waited < 100) begin
        @(negedge clk);
        waited++;
      end
      if (!pdcfg_rsp_valid) fail("pdcfg read without a response");
      rdata = pdcfg_rsp.rdata;
    end
    if (write && field == PDF_LOG_SYNC_INTERVAL) log_sync[p][d] = value;
    if (write && field == PDF_LOG_ANNOUNCE_INTERVAL) log_announce[p][d] = value;
    if (write && field == PDF_LOG_SIGNALING_INTERVAL) log_signaling[p][d] = value;
  endtask

  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  // Wait until the MAC, the reports and the routed reports are all drained
  task automatic drain(input int limit = 20000);
    int n;
    int quiet;
    n = 0;
    quiet = 0;
    while (n < limit) begin
      bit busy;
      @(posedge clk);
      busy = exp_rpt.size() != 0;
      for (int p = 0; p < NP; p++) begin
        if (in_frame[p] || cpl_q[p].size() || stamp_q[p].size() || m_axis_tvalid[p]) busy = 1;
      end
      // a flag can wait a few cycles for its record, so one quiet cycle is not enough
      if (!busy) quiet++;
      else quiet = 0;
      if (quiet >= 200) n = limit + 1;
      else n++;
    end
    if (n == limit) begin
      fail($sformatf("not drained: %0d reports missing", exp_rpt.size()));
      foreach (exp_rpt[k]) $display("  missing report key %08x", k);
    end
    wait_cycles(50);
  endtask

  task automatic wait_reported(input int p, input int d, input int count, input int limit = 20000);
    int n;
    n = 0;
    while (reported_count[p][d] < count && n < limit) begin
      @(posedge clk);
      n++;
    end
    if (reported_count[p][d] < count)
      fail($sformatf("Sync of port %0d domain %0d not reported", p, d));
  endtask

  task automatic set_port_up(input int p, input bit up);
    @(negedge clk);
    port_up[p] = up;
    if (!up) begin
      int keys[$];
      stale_frame[p] = in_frame[p] || m_axis_tvalid[p];
      for (int k = 0; k < 8; k++) for (int d = 0; d < 4; d++) tag_busy[p][k][d] = 0;
      for (int d = 0; d < ND; d++) sync_resync[p][d] = 1;
      pdreq_resync[p] = 1;
      foreach (exp_rpt[k]) if ((k >> 24) == p) keys.push_back(k);
      foreach (keys[i]) exp_rpt.delete(keys[i]);
    end
  endtask

  // ------------------------------------------------------------------
  // Tests
  // ------------------------------------------------------------------
  string test_name;

  task automatic reset_dut();
    rst_n = 0;
    wait_cycles(5);
    @(negedge clk);
    rst_n = 1;
    // the context RAM is initialized before any request is taken
    wait_cycles(300);
  endtask

  task automatic expect_count(input string what, input int got, input int want);
    if (got != want) fail($sformatf("%s: %0d, expected %0d", what, got, want));
  endtask

  task automatic check_tx_counts();
    wait_cycles(100);
    for (int p = 0; p < NP; p++) begin
      expect_count($sformatf("CNT_TX events of port %0d", p), cnt_tx[p], frames_seen[p]);
    end
  endtask

  // Random traffic on every port: relay rounds per domain and Pdelay exchanges
  task automatic test_frames();
    int rounds;
    int rounds_done;
    rounds = 6;
    for (int p = 0; p < NP; p++) begin
      ready_pct[p] = 40 + $urandom_range(60);
      drop_pct[p]  = 10;
      cpl_min[p]   = 1;
      cpl_max[p]   = 120;
      rpt_min[p]   = 1;
      rpt_max[p]   = 120;
    end
    load_gm_fields();
    rounds_done = 0;
    fork
      // The relay threads are waited for inside their own branch, since a
      // wait fork here would not see the threads a branch spawned
      begin
        for (int d = 0; d < ND; d++) begin
          fork
            automatic int dom = d;
            begin
              for (int r = 0; r < rounds; r++) begin
              logic [NP-1:0] mask;
              int seen[NP];
              mask = NP'($urandom) | NP'(1 << $urandom_range(NP - 1));
              for (int p = 0; p < NP; p++) seen[p] = reported_count[p][dom] + dropped_sync[p][dom];
              send_sync(mask, dom, 16'($urandom));
              for (int p = 0; p < NP; p++) begin
                if (mask[p]) begin
                  int n;
                  n = 0;
                  while (reported_count[p][dom] + dropped_sync[p][dom] == seen[p] && n < 20000) begin
                    @(posedge clk);
                    n++;
                  end
                  if (reported_count[p][dom] + dropped_sync[p][dom] == seen[p])
                    fail($sformatf("Sync of port %0d domain %0d neither reported nor dropped", p, dom));
                end
              end
              wait_cycles(5);
              for (int p = 0; p < NP; p++) begin
                if (mask[p] && reported_count[p][dom] > 0 &&
                    sync_seq[p][dom] == reported_seq[p][dom] + 1'b1) begin
                  send_fup(p, dom, random_fup(reported_seq[p][dom]));
                end
              end
              wait_cycles($urandom_range(400, 50));
              rounds_done++;
              end
            end
          join_none
        end
        wait fork;
      end
      begin
        for (int i = 0; i < 40; i++) begin
          int p;
          wc_tx_kind_e k;
          p = $urandom_range(NP - 1);
          k = wc_tx_kind_e'($urandom_range(4, 2));
          send_pdelay(k, p, 16'($urandom), random_pdelay(16'($urandom)));
          wait_cycles($urandom_range(60));
        end
      end
    join
    expect_count("relay rounds done", rounds_done, ND * rounds);
    drain(40000);
    check_tx_counts();
    expect_count("reports without a record",
                 cnt_discard[RSN_NO_RECORD][MSG_SYNC] + cnt_discard[RSN_NO_RECORD][MSG_FOLLOW_UP],
                 0);
    expect_count("NO_RECORD interrupts", irq_norecord, 0);
    expect_count("refused Follow_Ups", irq_refused, 0);
    for (int p = 0; p < NP; p++)
      for (int d = 0; d < ND; d++) begin
        if (fup_bodies[p][d].size() != 0)
          fail($sformatf("Follow_Up of port %0d domain %0d not sent", p, d));
      end
    $display("frames test: %0d reports routed, %0d of them dropped frames", rpt_count,
             rpt_dropped_count);
  endtask

  // Service order, replacement and withdrawal on one port
  task automatic test_order();
    int p;
    wc_tx_body_pdelay_t body1, body2;
    p = 2;
    load_gm_fields();
    send_sync(NP'(1 << p), 0, 16'h0A00);
    wait_reported(p, 0, 1);
    drain();
    order_log[p] = {};
    // the MAC stops taking frames, so both slots fill
    ready_pct[p] = 0;
    send_sync(NP'(1 << p), 1, 16'h0A01);
    send_sync(NP'(1 << p), 2, 16'h0A02);
    wait_cycles(60);
    send_sync(NP'(1 << p), 3, 16'h0A03);
    send_pdelay(TXK_PDELAY_REQ, p, 16'h0B00, '0);
    body1 = random_pdelay(16'h1111);
    body2 = random_pdelay(16'h2222);
    send_pdelay(TXK_PDELAY_RESP, p, 16'h0C01, body1);
    send_pdelay(TXK_PDELAY_RESP, p, 16'h0C02, body2);
    send_fup(p, 0, random_fup(reported_seq[p][0]));
    send_sync(NP'(1 << p), 3, 16'h0A04);
    cancel_sync(NP'(1 << p), 3);
    wait_cycles(60);
    ready_pct[p] = 100;
    drain();
    // Sync 1 and Sync 2 were in the slots, then Follow_Up, Pdelay_Resp, Pdelay_Req.
    // Each entry is cast to int, because Verilator reads an inner concatenation
    // as several queue elements.
    begin
      int want[$];
      want = {
        int'({3'(TXK_SYNC), 2'b00, 2'd1}),
        int'({3'(TXK_SYNC), 2'b00, 2'd2}),
        int'({3'(TXK_FOLLOW_UP), 2'b00, 2'd0}),
        int'({3'(TXK_PDELAY_RESP), 2'b00, 2'd0}),
        int'({3'(TXK_PDELAY_REQ), 2'b00, 2'd0})
      };
      if (order_log[p] != want) begin
        string s;
        s = "";
        for (int i = 0; i < order_log[p].size(); i++) s = {s, $sformatf(" %02x", order_log[p][i])};
        fail($sformatf("frame order on port %0d:%s", p, s));
      end
    end
    expect_count("replaced Pdelay_Resp", cnt_discard[RSN_REPLACED][MSG_PDELAY_RESP], 1);
    expect_count("replaced Sync", cnt_discard[RSN_REPLACED][MSG_SYNC], 1);
    expect_count("withdrawn Sync", cnt_discard[RSN_SYNC_TIMEOUT][MSG_SYNC], 1);
    if (resp_bodies[p].size() != 0) fail("the newer Pdelay_Resp was not sent");
    check_tx_counts();
  endtask

  // DR-1: four domains' Syncs back to back onto one 1G port, idle and behind a
  // maximum-size frame (1538 bytes at 8 ns, about 5,540 core cycles)
  task automatic test_dr1();
    int p;
    p = 4;
    load_gm_fields();
    for (int pass = 0; pass < 2; pass++) begin
      int seen_sync, seen_fup;
      seen_sync = frames_kind[p][TXK_SYNC];
      seen_fup  = frames_kind[p][TXK_FOLLOW_UP];
      if (pass == 1) beat_budget[p] = 0;
      for (int d = 0; d < ND; d++) send_sync(NP'(1 << p) | NP'(1 << 5), d, 16'(16 * pass + d));
      if (pass == 1) begin
        wait_cycles(5540);
        beat_budget[p] = -1;
      end
      for (int d = 0; d < ND; d++) begin
        wait_reported(p, d, pass + 1);
        send_fup(p, d, random_fup(reported_seq[p][d]));
      end
      drain();
      expect_count("Syncs sent on the 1G port", frames_kind[p][TXK_SYNC] - seen_sync, ND);
      expect_count("Follow_Ups sent on the 1G port", frames_kind[p][TXK_FOLLOW_UP] - seen_fup, ND);
    end
    for (int r = 0; r < 32; r++)
      for (int m = 0; m < 16; m++)
        expect_count($sformatf("discards reason %0d type %0d", r, m), cnt_discard[r][m], 0);
    check_tx_counts();
  endtask

  // Case 2: a port reset while a frame is half taken by the MAC
  task automatic test_link_down();
    int p;
    logic [63:0] held;
    int frames_before;
    p = 3;
    load_gm_fields();
    send_sync(NP'(1 << p), 0, 16'h0300);
    wait_reported(p, 0, 1);
    drain();
    // a 12-word Follow_Up: the MAC takes words 0 to 4 and stalls on word 5
    beat_budget[p] = 5;
    send_fup(p, 0, random_fup(reported_seq[p][0]));
    send_sync(NP'(1 << p), 1, 16'h0301);
    wait_cycles(100);
    if (!m_axis_tvalid[p] || !in_frame[p]) fail("frame not stalled in the middle");
    held = m_axis_tdata[p];
    frames_before = frames_seen[p];
    set_port_up(p, 0);
    repeat (40) begin
      @(posedge clk);
      if (!m_axis_tvalid[p] || m_axis_tdata[p] !== held)
        fail("tvalid or tdata changed under back-pressure");
    end
    beat_budget[p] = -1;
    wait_cycles(100);
    expect_count("frames finished after the port reset", frames_seen[p] - frames_before, 1);
    if (order_log[p][$] != {3'(TXK_FOLLOW_UP), 2'b00, 2'd0}) fail("the cut frame was not finished");
    // its report and completion now arrive and are dropped without a count
    drain();
    expect_count("reports without a record", irq_norecord, 0);
    // the pending Sync of domain 1 was discarded, and the port works again
    set_port_up(p, 1);
    wait_cycles(20);
    frames_before = frames_seen[p];
    send_sync(NP'(1 << p), 1, 16'h0302);
    wait_reported(p, 1, 1);
    drain();
    expect_count("frames after the port came back", frames_seen[p] - frames_before, 1);

    // the same with an 8-word Sync cut at word 5: its report is not routed
    beat_budget[p] = 5;
    send_sync(NP'(1 << p), 2, 16'h0303);
    wait_cycles(100);
    set_port_up(p, 0);
    wait_cycles(20);
    beat_budget[p] = -1;
    drain();
    expect_count("Sync reports routed for the cut frame", reported_count[p][2], 0);
    expect_count("reports without a record", irq_norecord, 0);
    set_port_up(p, 1);
    wait_cycles(20);
    send_sync(NP'(1 << p), 2, 16'h0304);
    wait_reported(p, 2, 1);
    drain();
    check_tx_counts();
  endtask

  // Case 3: a record is kept until both the report and the completion are in
  task automatic test_records();
    int p;
    p = 6;
    for (int variant = 0; variant < 3; variant++) begin
      longint release_cycle;
      int first;
      // 0: completion first, 1: report first, 2: dropped
      cpl_min[p] = (variant == 1) ? 300 : 2;
      cpl_max[p] = cpl_min[p];
      rpt_min[p] = (variant == 0) ? 300 : 2;
      rpt_max[p] = rpt_min[p];
      drop_pct[p] = (variant == 2) ? 100 : 0;
      first = first_beat_cycle[p].size();
      send_sync(NP'(1 << p), 0, 16'(16'h0600 + variant));
      while (frames_seen[p] == 0 || in_frame[p] || first_beat_cycle[p].size() == first)
      @(posedge clk);
      wait_cycles(20);
      send_sync(NP'(1 << p), 0, 16'(16'h0610 + variant));
      release_cycle = cyc + ((variant == 2) ? 0 : 280);
      drain();
      if (first_beat_cycle[p].size() != first + 2) fail("second Sync not sent");
      else if (variant != 2 && first_beat_cycle[p][first+1] < release_cycle) begin
        fail($sformatf(
             "variant %0d: second Sync at %0d before the record was released at %0d",
             variant,
             first_beat_cycle[p][first+1],
             release_cycle
             ));
      end
    end
    expect_count("dropped Sync reports", rpt_dropped_count, 2);
    check_tx_counts();
  endtask

  // Follow_Up pairing guard
  task automatic test_guard();
    int p;
    p = 7;
    load_gm_fields();
    // no Sync at all
    send_fup(p, 1, random_fup(16'h1234), 0);
    wait_cycles(100);
    expect_count("refused Follow_Up interrupts", irq_refused, 1);
    // Sync sent but its report held back
    rpt_min[p] = 400;
    rpt_max[p] = 400;
    send_sync(NP'(1 << p), 1, 16'h0700);
    while (frames_kind[p][TXK_SYNC] == 0) @(posedge clk);
    send_fup(p, 1, random_fup(sync_seq[p][1] - 1'b1), 0);
    wait_cycles(100);
    expect_count("refused Follow_Up interrupts", irq_refused, 2);
    wait_reported(p, 1, 1);
    // the right one goes out, a wrong sequenceId does not
    send_fup(p, 1, random_fup(reported_seq[p][1] + 1'b1), 0);
    wait_cycles(100);
    send_fup(p, 1, random_fup(reported_seq[p][1]));
    drain();
    expect_count("refused Follow_Up interrupts", irq_refused, 3);
    expect_count("refused Follow_Up counts", cnt_discard[RSN_NO_RECORD][MSG_FOLLOW_UP], 3);
    expect_count("Follow_Ups sent", frames_kind[p][TXK_FOLLOW_UP], 1);
    check_tx_counts();
  endtask

  // Report matching out of order with frames dropped by the MAC
  task automatic test_match();
    shuffle_reports = 1;
    for (int p = 0; p < NP; p++) begin
      drop_pct[p]  = 30;
      ready_pct[p] = 70;
      cpl_min[p]   = 1;
      cpl_max[p]   = 200;
      rpt_min[p]   = 1;
      rpt_max[p]   = 200;
    end
    for (int i = 0; i < 12; i++) begin
      for (int d = 0; d < ND; d++) send_sync(NP'($urandom), d, 16'($urandom));
      send_pdelay(TXK_PDELAY_REQ, $urandom_range(NP - 1), 16'($urandom), '0);
      send_pdelay(TXK_PDELAY_RESP, $urandom_range(NP - 1), 16'($urandom), random_pdelay(
                  16'($urandom)));
      wait_cycles(300);
    end
    drain(40000);
    expect_count("reports without a record", irq_norecord, 0);
    if (rpt_dropped_count == 0) fail("no dropped frame was reported");
    check_tx_counts();
  endtask

  // Interval timers and receipt timeouts against LocalClock
  localparam longint TICK_NS = 244_141;

  typedef struct {
    longint ns;
    wc_tmr_evt_t evt;
  } tmr_log_t;
  tmr_log_t tmr_log[$];

  always @(posedge clk) begin
    if (rst_n && tmr_valid) begin
      tmr_log_t e;
      e.ns  = now_ns;
      e.evt = tmr;
      tmr_log.push_back(e);
    end
  end

  function automatic int count_events(input wc_tmr_kind_e kind, input int p, input int d,
                                      input longint from_ns);
    int n;
    n = 0;
    foreach (tmr_log[i]) begin
      if (tmr_log[i].evt.kind == kind && tmr_log[i].evt.port == p && tmr_log[i].evt.domain == d &&
          tmr_log[i].ns >= from_ns)
        n++;
    end
    return n;
  endfunction

  // With up_ns given, the first event must come one period after the port came up, and
  // with end_ns given, no event may be missing at the end of the run
  task automatic check_period(input wc_tmr_kind_e kind, input int p, input int d,
                              input longint period_ns, input longint tolerance_ns,
                              input longint up_ns = -1, input longint end_ns = -1);
    longint first;
    longint last;
    int n;
    first = -1;
    last = -1;
    n = 0;
    foreach (tmr_log[i]) begin
      if (tmr_log[i].evt.kind == kind && tmr_log[i].evt.port == p && tmr_log[i].evt.domain == d) begin
        // Deadlines stay on the grid of the first one, so lateness never adds up
        if (first >= 0) begin
          longint drift;
          drift = tmr_log[i].ns - first - longint'(n) * period_ns;
          if (drift < -tolerance_ns || drift > tolerance_ns) begin
            fail($sformatf(
                 "timer %0d port %0d domain %0d: event %0d is %0d ns off the period grid",
                 kind,
                 p,
                 d,
                 n,
                 drift
                 ));
          end
        end else begin
          first = tmr_log[i].ns;
        end
        if (last >= 0) begin
          longint gap;
          gap = tmr_log[i].ns - last;
          if (gap < period_ns - tolerance_ns || gap > period_ns + tolerance_ns) begin
            fail($sformatf(
                 "timer %0d port %0d domain %0d: gap %0d ns, expected %0d",
                 kind,
                 p,
                 d,
                 gap,
                 period_ns
                 ));
          end
        end
        last = tmr_log[i].ns;
        n++;
      end
    end
    if (n < 3) fail($sformatf("timer %0d port %0d domain %0d fired %0d times", kind, p, d, n));
    if (up_ns >= 0 && first >= 0 &&
        (first - up_ns < period_ns - TICK_NS || first - up_ns > period_ns + tolerance_ns)) begin
      fail($sformatf(
           "timer %0d port %0d domain %0d: first event %0d ns after the port came up, period %0d",
           kind,
           p,
           d,
           first - up_ns,
           period_ns
           ));
    end
    if (end_ns >= 0 && last >= 0 && end_ns - last > period_ns + tolerance_ns) begin
      fail($sformatf(
           "timer %0d port %0d domain %0d: silent for the last %0d ns", kind, p, d, end_ns - last));
    end
  endtask

  task automatic test_timers();
    logic [7:0] value;
    longint tolerance, t0;
    wc_tmr_evt_t set;
    // 20 us of LocalClock a cycle: a tick is 12 cycles and a sweep pass about 120
    ns_step   = 20_000;
    tolerance = TICK_NS + 400 * ns_step;
    pdcfg_access(0, 1, 2, PDF_LOG_SYNC_INTERVAL, 0, value);
    expect_count("reset log sync interval", value, 8'hFD);
    pdcfg_access(0, 1, 2, PDF_LOG_ANNOUNCE_INTERVAL, 0, value);
    expect_count("reset log announce interval", value, 0);
    pdcfg_access(1, 1, 2, PDF_LOG_SYNC_INTERVAL, 8'hFE, value);
    pdcfg_access(0, 1, 2, PDF_LOG_SYNC_INTERVAL, 0, value);
    expect_count("written log sync interval", value, 8'hFE);
    pdcfg_access(1, 1, 2, PDF_LOG_SIGNALING_INTERVAL, 8'h7F, value);
    pdcfg_access(0, 1, 2, PDF_DESIRED_ROLE, 0, value);
    expect_count("desired role read", value, 0);
    regs.log_pdelay_interval[5] = 8'hFC;
    regs.log_pdelay_interval[6] = 8'h7F;
    // receipt timeouts: Sync of domain 2 on port 1, 3 x 250 ms; announce 3 x 1 s
    t0 = now_ns;
    set = '0;
    set.kind = TMR_SYNC_RX_TIMEOUT;
    set.port = 1;
    set.domain = 2;
    @(negedge clk);
    sync_tmr_set = set;
    sync_tmr_set_valid = 1;
    do @(posedge clk); while (!sync_tmr_set_ready);
    @(negedge clk);
    sync_tmr_set_valid = 0;
    set.kind = TMR_ANNOUNCE_RX_TIMEOUT;
    set.port = 8;
    set.domain = 3;
    bmca_tmr_set = set;
    bmca_tmr_set_valid = 1;
    do @(posedge clk); while (!bmca_tmr_set_ready);
    @(negedge clk);
    bmca_tmr_set_valid = 0;
    // a stopped Follow_Up timeout never fires
    set.kind = TMR_FUP_TIMEOUT;
    set.port = 1;
    set.domain = 0;
    sync_tmr_set = set;
    sync_tmr_set_valid = 1;
    do @(posedge clk); while (!sync_tmr_set_ready);
    @(negedge clk);
    set.stop = 1;
    sync_tmr_set = set;
    do @(posedge clk); while (!sync_tmr_set_ready);
    @(negedge clk);
    sync_tmr_set_valid = 0;
    // run 3.2 s of LocalClock
    wait_cycles(160_000);
    check_period(TMR_SYNC_TX, 1, 2, 250_000_000, tolerance);
    check_period(TMR_SYNC_TX, 0, 0, 125_000_000, tolerance);
    check_period(TMR_SYNC_TX, 9, 3, 125_000_000, tolerance);
    check_period(TMR_ANNOUNCE_TX, 4, 1, 1_000_000_000, tolerance);
    check_period(TMR_PDELAY_TX, 5, 0, 62_500_000, tolerance);
    check_period(TMR_PDELAY_TX, 0, 0, 1_000_000_000, tolerance);
    expect_count("signaling events with interval 127", count_events(TMR_SIGNALING_TX, 1, 2, 0), 0);
    expect_count("Pdelay_Req events with interval 127", count_events(TMR_PDELAY_TX, 6, 0, 0), 0);
    expect_count("stopped Follow_Up timeouts", count_events(TMR_FUP_TIMEOUT, 1, 0, 0), 0);
    expect_count("Sync receipt timeouts", count_events(TMR_SYNC_RX_TIMEOUT, 1, 2, 0), 1);
    expect_count("announce receipt timeouts", count_events(TMR_ANNOUNCE_RX_TIMEOUT, 8, 3, 0), 1);
    foreach (tmr_log[i]) begin
      longint at;
      at = tmr_log[i].ns - t0;
      if (tmr_log[i].evt.kind == TMR_SYNC_RX_TIMEOUT &&
          (at < 750_000_000 - tolerance || at > 750_000_000 + tolerance))
        fail($sformatf("Sync receipt timeout after %0d ns", at));
      if (tmr_log[i].evt.kind == TMR_ANNOUNCE_RX_TIMEOUT &&
          (at < 64'sd3_000_000_000 - tolerance || at > 64'sd3_000_000_000 + tolerance))
        fail($sformatf("announce receipt timeout after %0d ns", at));
    end
    // a port that goes down stops its timers
    set_port_up(9, 0);
    t0 = now_ns + 2 * tolerance;
    wait_cycles(20_000);
    expect_count("Sync interval events of a port that is down", count_events(TMR_SYNC_TX, 9, 3, t0),
                 0);
    ns_step = 2;
  endtask

  // Period of a log interval in ns, to the ns
  function automatic longint interval_ns(input logic [7:0] log_interval);
    return (longint'(1_000_000_000) << (log_interval + 8'd12)) >> 12;
  endfunction

  task automatic timer_set(input bit from_sync, input wc_tmr_evt_t set, output longint at_ns);
    @(negedge clk);
    if (from_sync) begin
      sync_tmr_set = set;
      sync_tmr_set_valid = 1;
    end else begin
      bmca_tmr_set = set;
      bmca_tmr_set_valid = 1;
    end
    forever begin
      #0.5;
      if (from_sync ? sync_tmr_set_ready : bmca_tmr_set_ready) break;
      @(negedge clk);
    end
    at_ns = now_ns;
    @(negedge clk);
    sync_tmr_set_valid = 0;
    bmca_tmr_set_valid = 0;
  endtask

  // One receipt timeout fires once, count intervals after it was restarted
  task automatic check_timeout(input wc_tmr_kind_e kind, input int p, input int d,
                               input longint set_ns, input longint timeout_ns,
                               input longint tolerance_ns);
    longint at;
    string  name;
    name = $sformatf("timeout %0d of port %0d domain %0d", kind, p, d);
    expect_count({name, " events"}, count_events(kind, p, d, 0), 1);
    foreach (tmr_log[i]) begin
      if (tmr_log[i].evt.kind == kind && tmr_log[i].evt.port == p && tmr_log[i].evt.domain == d)
      begin
        at = tmr_log[i].ns - set_ns;
        if (at < timeout_ns - TICK_NS || at > timeout_ns + tolerance_ns)
          fail($sformatf("%s after %0d ns, expected %0d", name, at, timeout_ns));
      end
    end
  endtask

  localparam wc_tmr_kind_e PD_TIMER_KINDS[5] = '{
      TMR_SYNC_TX,
      TMR_ANNOUNCE_TX,
      TMR_SIGNALING_TX,
      TMR_ANNOUNCE_RX_TIMEOUT,
      TMR_SIGNALING_RX_TIMEOUT
  };

  // Every timer of all ten ports and four domains after a LocalClock load late in a second.
  // Intervals differ by port and domain, so a timer that lands on another's word shows.
  task automatic test_timer_grid();
    logic [7:0] value;
    logic [7:0] log_announce [NP][ND];
    logic [7:0] log_signaling[NP][ND];
    longint tolerance, up_ns, end_ns;
    longint rx_set_ns[2][NP][ND];
    longint sync_set_ns[ND];
    longint fup_set_ns[ND];
    int checked;
    wc_tmr_evt_t set;

    // 50 ns of LocalClock a cycle: a tick is 4883 cycles and a busy sweep pass under 600
    ns_step = 50;
    tolerance = 1000 * ns_step;
    checked = 0;
    regs.follow_up_timeout_log = 8'hF6;
    for (int p = 0; p < NP; p++) begin
      regs.log_pdelay_interval[p] = 8'(-12 + p % 4);
      for (int d = 0; d < ND; d++) begin
        log_announce[p][d]  = 8'(-11 + (p + 2 * d) % 3);
        log_signaling[p][d] = 8'(-12 + (2 * p + d) % 4);
        pdcfg_access(1, p, d, PDF_LOG_SYNC_INTERVAL, 8'(-12 + (p + d) % 3), value);
        pdcfg_access(1, p, d, PDF_LOG_ANNOUNCE_INTERVAL, log_announce[p][d], value);
        pdcfg_access(1, p, d, PDF_LOG_SIGNALING_INTERVAL, log_signaling[p][d], value);
      end
    end

    // LocalClock is loaded only while every port is down, here 3 ms before a second ends
    for (int p = 0; p < NP; p++) set_port_up(p, 0);
    wait_cycles(2000);
    @(negedge clk);
    now_ns = 64'd1000_997_000_000;
    tmr_log.delete();
    wait_cycles(20);
    @(negedge clk);
    for (int p = 0; p < NP; p++) port_up[p] = 1'b1;
    up_ns = now_ns;

    // receipt timeouts of every port and domain, then of every domain
    wait_cycles(2000);
    for (int p = 0; p < NP; p++) begin
      for (int d = 0; d < ND; d++) begin
        set = '0;
        set.port = PORT_W'(p);
        set.domain = DOMAIN_W'(d);
        set.kind = TMR_ANNOUNCE_RX_TIMEOUT;
        timer_set(0, set, rx_set_ns[0][p][d]);
        set.kind = TMR_SIGNALING_RX_TIMEOUT;
        timer_set(0, set, rx_set_ns[1][p][d]);
      end
    end
    for (int d = 0; d < ND; d++) begin
      set = '0;
      set.domain = DOMAIN_W'(d);
      set.kind = TMR_SYNC_RX_TIMEOUT;
      set.port = PORT_W'(6 + d);
      timer_set(1, set, sync_set_ns[d]);
      set.kind = TMR_FUP_TIMEOUT;
      set.port = PORT_W'(9 - d);
      timer_set(1, set, fup_set_ns[d]);
    end

    // 36 ticks across the second boundary
    wait_cycles(176_000);
    end_ns = now_ns;
    for (int p = 0; p < NP; p++) begin
      longint period;
      period = interval_ns(regs.log_pdelay_interval[p]);
      check_period(TMR_PDELAY_TX, p, 0, period, tolerance, up_ns, end_ns);
      checked += count_events(TMR_PDELAY_TX, p, 0, 0);
      for (int d = 0; d < ND; d++) begin
        period = interval_ns(log_sync[p][d]);
        check_period(TMR_SYNC_TX, p, d, period, tolerance, up_ns, end_ns);
        period = interval_ns(log_announce[p][d]);
        check_period(TMR_ANNOUNCE_TX, p, d, period, tolerance, up_ns, end_ns);
        check_timeout(TMR_ANNOUNCE_RX_TIMEOUT, p, d, rx_set_ns[0][p][d], 3 * period, tolerance);
        period = interval_ns(log_signaling[p][d]);
        check_period(TMR_SIGNALING_TX, p, d, period, tolerance, up_ns, end_ns);
        check_timeout(TMR_SIGNALING_RX_TIMEOUT, p, d, rx_set_ns[1][p][d], 3 * period, tolerance);
        foreach (PD_TIMER_KINDS[k]) checked += count_events(PD_TIMER_KINDS[k], p, d, 0);
      end
    end
    for (int d = 0; d < ND; d++) begin
      longint period;
      period = interval_ns(log_sync[6+d][d]);
      check_timeout(TMR_SYNC_RX_TIMEOUT, 6 + d, d, sync_set_ns[d], 3 * period, tolerance);
      check_timeout(TMR_FUP_TIMEOUT, 9 - d, d, fup_set_ns[d], interval_ns(8'hF6), tolerance);
      checked += count_events(TMR_SYNC_RX_TIMEOUT, 6 + d, d, 0);
      checked += count_events(TMR_FUP_TIMEOUT, 9 - d, d, 0);
    end
    expect_count("timer events outside the checked timers", tmr_log.size() - checked, 0);
    $display("timer grid: %0d events checked", checked);
    ns_step = 2;
  endtask

  // DR-5: one Sync request to nine idle master ports, cycles to the last tlast
  task automatic test_latency();
    longint start, finish;
    int worst;
    worst = 0;
    for (int rep = 0; rep < 4; rep++) begin
      wc_tx_req_t r;
      logic [NP-1:0] mask;
      mask = NP'(10'h3FE);
      r = '0;
      r.port_mask = MAX_PORTS'(mask);
      r.domain = DOMAIN_W'(rep);
      r.kind = TXK_SYNC;
      r.ref_id = 16'(rep);
      sync_refs[rep].push_back(r.ref_id);
      sync_ref_cycles[rep].push_back(cyc);
      @(negedge clk);
      sync_tx = r;
      sync_tx_valid = 1;
      #0.5;
      if (!sync_tx_ready) fail("Sync request not taken at once");
      @(posedge clk);
      start = cyc;
      @(negedge clk);
      sync_tx_valid = 0;
      finish = 0;
      for (int p = 1; p < NP; p++) last_tlast_cycle[p] = 0;
      wait_cycles(400);
      for (int p = 1; p < NP; p++) begin
        if (last_tlast_cycle[p] < start) fail($sformatf("port %0d sent no Sync", p));
        if (last_tlast_cycle[p] > finish) finish = last_tlast_cycle[p];
      end
      $display("DR-5: request to last tlast on nine ports: %0d cycles (%0d ns at 450 MHz)",
               finish - start, (finish - start) * 20 / 9);
      if (finish - start > worst) worst = int'(finish - start);
      drain();
    end
    // the core's whole share is 135 cycles, receive crossing and parse included
    if (worst > 135) fail($sformatf("relay build and stream takes %0d cycles, over 135", worst));
    $display("DR-5 worst case: %0d cycles of the core's 135", worst);
    check_tx_counts();
    test_onestep_latency();
  endtask

  // Announce and Signaling frames with paths of 0 to 128 entries, mixed with
  // Sync traffic, back-pressure, path-trace read stalls and refusals
  task automatic test_bmca();
    int requests;
    int lengths  [2][ND];
    requests = 0;
    lengths  = '{'{-1, 1, 2 + $urandom_range(18), 100}, '{127, 128, 1, -1}};
    for (int p = 0; p < NP; p++) begin
      ready_pct[p] = 30 + $urandom_range(70);
      drop_pct[p]  = 10;
      cpl_min[p]   = 1;
      cpl_max[p]   = 80;
      rpt_min[p]   = 1;
      rpt_max[p]   = 80;
    end
    pt_ready_pct = 60;
    void'($system("mkdir -p build/msg"));
    bmca_dump_path = $sformatf("build/msg/bmca_%0d.txt", $urandom);
    bmca_dump = $fopen(bmca_dump_path, "w");
    if (bmca_dump == 0) fail({"cannot open ", bmca_dump_path});
    for (int i = 0; i < 16; i++) begin
      logic [7:0] rdata;
      pdcfg_access(1, $urandom_range(NP - 1), $urandom_range(ND - 1), PDF_LOG_ANNOUNCE_INTERVAL,
                   8'($urandom_range(8)) - 8'd3, rdata);
      pdcfg_access(1, $urandom_range(NP - 1), $urandom_range(ND - 1), PDF_LOG_SIGNALING_INTERVAL,
                   8'($urandom_range(8)) - 8'd3, rdata);
    end
    for (int phase = 0; phase < 2; phase++) begin
      for (int d = 0; d < ND; d++)
      set_path(d, lengths[phase][d] >= 0, (lengths[phase][d] >= 0) ? lengths[phase][d] : 0);
      fork
        for (int i = 0; i < 40; i++) begin
          wc_tx_kind_e k;
          k = $urandom_range(1) ? TXK_ANNOUNCE : TXK_SIGNALING;
          bmca_request(k, $urandom_range(NP - 1), $urandom_range(ND - 1), 16'($urandom),
                       random_announce(), 1);
          requests++;
          wait_cycles($urandom_range(30));
        end
        for (int r = 0; r < 8; r++) begin
          send_sync(NP'($urandom) | NP'(1), $urandom_range(ND - 1), 16'($urandom));
          wait_cycles($urandom_range(300, 50));
        end
      join
      drain(40000);
    end

    // Refusals: a port that is down, and a kind that is not wc_bmca's
    set_port_up(3, 0);
    bmca_request(TXK_ANNOUNCE, 3, 1, 16'h1234, random_announce(), 0);
    set_port_up(3, 1);
    bmca_request(TXK_PDELAY_REQ, 5, 0, 16'h4321, random_announce(), 0);
    wait_cycles(100);
    expect_count("Announce refused at link down", cnt_discard[RSN_LINK_DOWN][MSG_ANNOUNCE], 1);
    expect_count("foreign kind refused", cnt_discard[RSN_TYPE][MSG_PDELAY_REQ], 1);

    drain(40000);
    check_tx_counts();
    for (int p = 0; p < NP; p++) begin
      if (bmca_frames[p].size() != 0)
        fail($sformatf("port %0d: %0d requested frames not sent", p, bmca_frames[p].size()));
    end
    expect_count("Announce and Signaling frames sent", bmca_sent, requests);
    expect_count("reports without a record, Announce", cnt_discard[RSN_NO_RECORD][MSG_ANNOUNCE], 0);
    expect_count("reports without a record, Signaling", cnt_discard[RSN_NO_RECORD][MSG_SIGNALING],
                 0);
    expect_count("NO_RECORD interrupts", irq_norecord, 0);
    $display("bmca frames: %0d Announce and Signaling frames matched the model", bmca_sent);
    $fclose(bmca_dump);
    bmca_dump = 0;
    if ($system({"python3 dv/model/check_pcap.py ", bmca_dump_path}) != 0) begin
      fail({"tshark's decode of the Announce and Signaling frames failed: ", bmca_dump_path});
    end
  endtask

  // A MAC that stops taking frames on one port: its Announce is handed back,
  // and the other ports' Announce and Signaling go out in the meantime
  task automatic test_bmca_stall();
    int p;
    bit handed_back;
    wc_tx_req_t r;
    wc_tx_body_announce_t body;
    p = 2;
    load_gm_fields();
    set_path(0, 1'b1, 3);
    ready_pct[p] = 0;
    send_sync(NP'(1 << p), 1, 16'h0A01);
    send_sync(NP'(1 << p), 2, 16'h0A02);
    wait_cycles(60);
    if (bmca_tx_room[p]) fail("a port with both slots busy shows room");
    for (int q = 0; q < NP; q++)
      if (q != p && !bmca_tx_room[q]) fail($sformatf("idle port %0d shows no room", q));
    body = random_announce();
    r = '0;
    r.port_mask = MAX_PORTS'(1) << p;
    r.domain = DOMAIN_W'(0);
    r.kind = TXK_ANNOUNCE;
    r.ref_id = 16'h0100;
    r.body = TX_BODY_W'(body);
    bmca_offer(r, handed_back);
    if (!handed_back) fail("an Announce for a port without a free slot was not handed back");
    bmca_request(TXK_ANNOUNCE, 5, 0, 16'h0200, random_announce(), 1);
    bmca_request(TXK_SIGNALING, 7, 1, 16'h0300, random_announce(), 1);
    bmca_request(TXK_ANNOUNCE, 0, 0, 16'h0400, random_announce(), 1);
    wait_cycles(200);
    for (int q = 0; q < NP; q++)
      if (q != p && bmca_frames[q].size() != 0) fail($sformatf("port %0d: request held up", q));
    ready_pct[p] = 100;
    bmca_request(TXK_ANNOUNCE, p, 0, 16'h0100, body, 1);
    drain();
    for (int q = 0; q < NP; q++) begin
      if (bmca_frames[q].size() != 0)
        fail($sformatf("port %0d: %0d requested frames not sent", q, bmca_frames[q].size()));
    end
    expect_count("Announce and Signaling frames sent", bmca_sent, 4);
    check_tx_counts();
  endtask

  // Shapes seen on both kinds of port, stalled inside the frame and on tlast
  function automatic bit shapes_stalled(input bit one_step);
    for (int x = 0; x < 2; x++) begin
      for (int k = 0; k < NUM_SHAPES; k++) begin
        if (shape_e'(k) == SHAPE_ANNOUNCE_OTHER || (shape_e'(k) == SHAPE_ONE_STEP) != one_step)
          continue;
        if (shape_stall_mid[x][k] == 0 || shape_stall_last[x][k] == 0) return 0;
      end
    end
    return 1;
  endfunction

  // Every frame kind and length on every port, the MAC's tready random,
  // bursty or high one cycle in a few, and the path reads stalled as well.
  // Rounds go on until every shape has been stalled both ways, up to a limit.
  localparam int STREAM_ROUNDS = 12;

  task automatic test_stream();
    int entries[3];
    int requests;
    entries = '{0, 1, PATH_MAX_ENTRIES};
    requests = 0;
    for (int p = 0; p < NP; p++) begin
      drop_pct[p] = 0;
      cpl_min[p]  = 1;
      cpl_max[p]  = 60;
      rpt_min[p]  = 1;
      rpt_max[p]  = 60;
    end
    pt_ready_pct = 60;
    load_gm_fields();
    for (int round = 0; round < STREAM_ROUNDS && (round < 3 || !shapes_stalled(0)); round++) begin
      int dom;
      dom = round % ND;
      for (int p = 0; p < NP; p++) begin
        ready_mode[p] = ready_mode_e'((p + round) % 3);
        ready_pct[p] = 10 + $urandom_range(80);
        ready_period[p] = 2 + $urandom_range(2);
      end

      // Sync and its Follow_Up on every port
      begin
        int seen[NP];
        for (int p = 0; p < NP; p++) seen[p] = reported_count[p][dom];
        send_sync(NP'(10'h3FF), dom, 16'(16'h5000 + round));
        for (int p = 0; p < NP; p++) wait_reported(p, dom, seen[p] + 1);
        for (int p = 0; p < NP; p++) send_fup(p, dom, random_fup(reported_seq[p][dom]));
      end

      // the three Pdelay messages on every port
      for (int p = 0; p < NP; p++) begin
        send_pdelay(TXK_PDELAY_REQ, p, 16'($urandom), random_pdelay(16'($urandom)));
        send_pdelay(TXK_PDELAY_RESP, p, 16'($urandom), random_pdelay(16'($urandom)));
        send_pdelay(TXK_PDELAY_RESP_FUP, p, 16'($urandom), random_pdelay(16'($urandom)));
      end

      // Announce with no path, one entry and the most entries, and Signaling
      set_path(dom, entries[round%3] > 0, entries[round%3]);
      for (int p = 0; p < NP; p++) begin
        bmca_request(TXK_ANNOUNCE, p, dom, 16'($urandom), random_announce(), 1);
        bmca_request(TXK_SIGNALING, p, dom, 16'($urandom), random_announce(), 1);
        requests += 2;
      end
      drain(80000);
    end

    // one-step Syncs on every port
    one_step_setup();
    for (int round = 0; round < STREAM_ROUNDS && (round < 2 || !shapes_stalled(1)); round++) begin
      for (int p = 0; p < NP; p++) begin
        ready_mode[p] = ready_mode_e'((p + round) % 3);
        ready_pct[p]  = 10 + $urandom_range(80);
      end
      load_one_step_words(round % ND, 16'(16'h5100 + round));
      one_step_request(one_step_req(NP'(10'h3FF), round % ND, 16'(16'h5100 + round), 300));
      drain(40000);
    end
    check_slots_released();

    for (int p = 0; p < NP; p++) begin
      if (bmca_frames[p].size() != 0)
        fail($sformatf("port %0d: %0d requested frames not sent", p, bmca_frames[p].size()));
      for (int d = 0; d < ND; d++) begin
        if (fup_bodies[p][d].size() != 0)
          fail($sformatf("Follow_Up of port %0d domain %0d not sent", p, d));
      end
    end
    expect_count("Announce and Signaling frames sent", bmca_sent, requests);
    expect_count("refused Follow_Ups", irq_refused, 0);

    // every shape seen on both kinds of port, stalled inside the frame and on tlast
    for (int x = 0; x < 2; x++) begin
      for (int k = 0; k < NUM_SHAPES; k++) begin
        shape_e shape;
        shape = shape_e'(k);
        if (shape == SHAPE_ANNOUNCE_OTHER) continue;
        $display("stream: %s %s: %0d frames, %0d stalled inside, %0d stalled on tlast",
                 x ? "XGMII" : "GMII", shape.name(), shape_frames[x][k], shape_stall_mid[x][k],
                 shape_stall_last[x][k]);
        if (shape_frames[x][k] == 0 || shape_stall_mid[x][k] == 0 || shape_stall_last[x][k] == 0)
          fail($sformatf("%s %s: not seen with stalls inside and on tlast", x ? "XGMII" : "GMII",
                         shape.name()));
      end
    end
    $display("stream: %0d beats held under back-pressure", axis_stalls);
    check_tx_counts();
    one_step_tshark();
  endtask

  // ------------------------------------------------------------------
  // One-step slots: a model of each transmit shim's slot and handshake
  // ------------------------------------------------------------------
  // domain words 0 and 2 as wc_sync writes them for one-step Syncs
  logic [CTX_DATA_W-1:0] domain_word0[ND];
  logic [CTX_DATA_W-1:0] domain_word2[ND];
  // an Ethernet dump of the one-step frames for tshark
  bit verbose = 0;
  int os_dumped = 0;
  string os_dump_path;

  bit shim_tx_down[NP];  // transmit half in reset: a load in flight is flushed
  bit shim_mark_bad[NP];  // the next one-step Sync is marked bad, as for a length it cannot use
  int shim_answer_min[NP], shim_answer_max[NP];
  bit shim_inflight[NP];
  int shim_countdown[NP];
  bit shim_clearing[NP];
  bit shim_clear_pending[NP];
  bit shim_loaded[NP];
  bit shim_busy[NP];
  int shim_release[NP];
  wc_onestep_slot_t shim_held[NP];  // the slot data seen at the start of a load
  wc_onestep_slot_t shim_slot[NP];  // the slot the shim holds
  bit shim_ready_now[NP];
  bit shim_valid_seen[NP];
  int shim_loads[NP], shim_clears[NP], shim_takes[NP], shim_fallbacks[NP];
  int shim_cleared_loaded[NP];  // clears that dropped a slot no frame took
  longint load_rise[NP];  // cycle slot_valid last rose
  bit slot_valid_q[NP];
  longint slot_ready_cycle[NP];
  int slot_clear_pulses[NP];

  initial begin
    for (int p = 0; p < NP; p++) begin
      shim_tx_down[p] = 0;
      shim_mark_bad[p] = 0;
      shim_answer_min[p] = 6;
      shim_answer_max[p] = 14;
      shim_inflight[p] = 0;
      shim_clearing[p] = 0;
      shim_clear_pending[p] = 0;
      shim_loaded[p] = 0;
      shim_busy[p] = 0;
      shim_release[p] = 0;
      shim_ready_now[p] = 0;
      shim_loads[p] = 0;
      shim_clears[p] = 0;
      shim_takes[p] = 0;
      shim_fallbacks[p] = 0;
      shim_cleared_loaded[p] = 0;
      slot_valid_q[p] = 0;
      load_rise[p] = -1;
      slot_ready_cycle[p] = -1;
      slot_clear_pulses[p] = 0;
      two_step_routed[p] = 0;
      for (int d = 0; d < ND; d++) begin
        one_step_frames[p][d] = 0;
        two_step_frames[p][d] = 0;
      end
    end
    for (int d = 0; d < ND; d++) begin
      domain_word0[d] = '0;
      domain_word2[d] = '0;
    end
  end

  // A slot released by a frame or a clear is seen as slot_busy low four
  // cycles later, as the toggle crosses back
  always @(negedge clk) begin
    for (int p = 0; p < NP; p++) begin
      slot_ready[p] = shim_ready_now[p];
      slot_busy[p]  = shim_busy[p];
    end
  end

  always @(posedge clk) begin
    for (int p = 0; p < NP; p++) begin
      shim_ready_now[p] <= 0;
      if (rst_n && slot_valid[p] && !slot_valid_q[p]) load_rise[p] = cyc;
      slot_valid_q[p] <= rst_n && slot_valid[p];
      if (rst_n && slot_clear[p]) begin
        slot_clear_pulses[p]++;
        shim_clear_pending[p] = 1;
      end
      if (shim_release[p] > 0) begin
        shim_release[p]--;
        if (shim_release[p] == 0) shim_busy[p] <= 0;
      end
      if (shim_tx_down[p]) begin
        shim_inflight[p] = 0;
        shim_clearing[p] = 0;
        shim_clear_pending[p] = 0;
        shim_loaded[p] = 0;
        shim_busy[p] <= 0;
        shim_release[p] = 0;
      end else if (shim_inflight[p]) begin
        // the core must hold every bit of the slot until a load is answered;
        // a clear carries no slot data
        if (!shim_clearing[p] && slot[p] !== shim_held[p])
          fail($sformatf("port %0d: slot changed during its load", p));
        shim_countdown[p]--;
        if (shim_countdown[p] == 0) begin
          shim_inflight[p] = 0;
          if (shim_clearing[p]) begin
            shim_clearing[p] = 0;
            if (shim_loaded[p]) shim_cleared_loaded[p]++;
            if (shim_loaded[p] || shim_busy[p]) shim_release[p] = 4;
            shim_loaded[p] = 0;
          end else begin
            shim_ready_now[p] <= 1;
            slot_ready_cycle[p] = cyc;
            shim_loaded[p] = 1;
            shim_slot[p] = shim_held[p];
            shim_loads[p]++;
            if (slot_valid[p]) shim_busy[p] <= 1;
          end
        end
      end else if (shim_clear_pending[p]) begin
        shim_clear_pending[p] = 0;
        shim_clearing[p] = 1;
        shim_inflight[p] = 1;
        shim_countdown[p] = $urandom_range(shim_answer_max[p], shim_answer_min[p]);
        shim_held[p] = slot[p];
        shim_clears[p]++;
      end else if (rst_n && slot_valid[p] && !shim_busy[p]) begin
        if (shim_loaded[p]) fail($sformatf("port %0d: load over a slot no frame has taken", p));
        shim_inflight[p] = 1;
        shim_countdown[p] = $urandom_range(shim_answer_max[p], shim_answer_min[p]);
        shim_held[p] = slot[p];
      end
    end
  end

  // A one-step Sync passing the shim takes its slot whatever the outcome
  task automatic shim_take(input int p, input bytes_t data, inout wc_tx_stamp_t st);
    logic [15:0] seq;
    seq = {data[44], data[45]};
    if (shim_loaded[p] && shim_slot[p].domain_number == data[18] && shim_mark_bad[p]) begin
      // marked bad: no flag is reported
      shim_mark_bad[p] = 0;
      shim_takes[p]++;
    end else if (shim_loaded[p] && shim_slot[p].domain_number == data[18]) begin
      st.one_step_done = 1;
      shim_takes[p]++;
      if (shim_slot[p].sequence_id != seq) begin
        st.one_step_done = 0;
        fail($sformatf("port %0d: one-step Sync %0d took a slot loaded for %0d", p, seq,
                       shim_slot[p].sequence_id));
      end
    end else begin
      st.two_step = 1;
      st.fallback = 1;
      shim_fallbacks[p]++;
      if (verbose) $display("%0d: port %0d: shim fallback of Sync %0d, loaded %0d", cyc, p, seq, shim_loaded[p]);
    end
    if (shim_loaded[p]) shim_release[p] = 4;
    shim_loaded[p] = 0;
  endtask

  // The one-step Sync of the transmit specification
  function automatic bytes_t model_one_step_frame(input int port, input int dom,
                                                  input logic [15:0] seq);
    bytes_t q;
    push(q, 48'h0180_C200_000E, 6);
    push(q, MAC_BASE + 48'(port), 6);
    push(q, 16'h88F7, 2);
    q.push_back(8'h10);
    q.push_back(8'h12);
    push(q, 16'd76, 2);
    q.push_back(regs.domain_number[dom]);
    q.push_back(8'd0);
    push(q, 16'h0008, 2);
    push(q, 0, 8);
    push(q, 0, 4);
    push(q, CLOCK_ID, 8);
    push(q, 16'(port + 1), 2);
    push(q, seq, 2);
    q.push_back(8'd0);
    q.push_back(log_sync[port][dom]);
    push(q, domain_word0[dom][223:144], 10);
    push(q, 16'h0003, 2);
    push(q, 16'd28, 2);
    push(q, 24'h0080C2, 3);
    push(q, 24'h000001, 3);
    push(q, domain_word2[dom][95:64], 4);
    push(q, domain_word0[dom][15:0], 2);
    push(q, domain_word0[dom][111:16], 12);
    push(q, domain_word0[dom][143:112], 4);
    return q;
  endfunction

  task automatic dump_one_step_frame(input int p, input bytes_t data);
    string line;
    dump_frame_line(os_dump, os_dumped, p, data);
    line = $sformatf("expect %0d ptp.v2.messagetype=0 ptp.v2.messagelength=76", os_dumped);
    line = {line, $sformatf(" ptp.v2.flags.twostep=0 ptp.v2.domainnumber=%0d", data[18])};
    line = {line, $sformatf(" ptp.v2.sequenceid=%0d ptp.v2.correction.ns=0", {data[44], data[45]})};
    line = {line, $sformatf(" ptp.v2.sdr.origintimestamp.seconds=%0d",
                            {data[48], data[49], data[50], data[51], data[52], data[53]})};
    line = {line, $sformatf(" ptp.v2.sdr.origintimestamp.nanoseconds=%0d",
                            {data[54], data[55], data[56], data[57]})};
    line = {line, " ptp.as.fu.tlvType=3 ptp.as.fu.lengthField=28 ptp.as.fu.organizationId=32962"};
    line = {line, " ptp.as.fu.organizationSubType=1"};
    line = {line, $sformatf(" ptp.as.fu.cumulativeScaledRateOffset=%0d",
                            $signed({data[68], data[69], data[70], data[71]}))};
    line = {line, $sformatf(" ptp.as.fu.gmTimeBaseIndicator=%0d", {data[72], data[73]})};
    line = {line, $sformatf(" ptp.as.fu.scaledLastGmFreqChange=%0d",
                            $signed({data[86], data[87], data[88], data[89]}))};
    $fdisplay(os_dump, "%s", line);
    os_dumped++;
  endtask

  // Domain words of a one-step Sync, with the upstream sequenceId the
  // request's ref_id
  task automatic load_one_step_words(input int dom, input logic [15:0] upstream);
    logic [CTX_DATA_W-1:0] back;
    domain_word0[dom] = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom,
                         $urandom};
    domain_word0[dom][175:144] = $urandom_range(999_999_999);
    domain_word0[dom][239:224] = upstream;
    gm_fields[dom] = domain_word0[dom][143:0];
    domain_word2[dom] = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom,
                         $urandom};
    ctx_access(1, ctx_domain_addr(DOMAIN_W'(dom), 2'd0), domain_word0[dom], back);
    ctx_access(1, ctx_domain_addr(DOMAIN_W'(dom), 2'd2), domain_word2[dom], back);
  endtask

  function automatic wc_tx_req_t one_step_req(input logic [NP-1:0] mask, input int dom,
                                              input logic [15:0] ref_id, input int lead);
    wc_tx_req_t r;
    wc_tx_body_onestep_t b;
    r = '0;
    r.port_mask = MAX_PORTS'(mask);
    r.domain = DOMAIN_W'(dom);
    r.kind = TXK_SYNC;
    r.ref_id = ref_id;
    b = '0;
    b.prepared = {$urandom, $urandom};
    b.step = $urandom_range(20'hFFFFF);
    b.one_step = 1;
    b.ref_count = lclk_count + COUNT_W'(lead);
    b.lane_term = $urandom_range(18'h3FFFF);
    r.body = TX_BODY_W'(b);
    return r;
  endfunction

  // A one-step request held until taken; the slots seen at each load are
  // checked against the request and the port's next Sync sequenceId
  longint os_taken_cycle;
  longint os_offered_cycle;

  task automatic one_step_request(input wc_tx_req_t r);
    wc_tx_body_onestep_t b;
    b = wc_tx_body_onestep_t'(r.body);
    wait (!sync_busy);
    sync_busy = 1;
    @(negedge clk);
    for (int p = 0; p < NP; p++) load_rise[p] = -1;
    sync_tx = r;
    sync_tx_valid = 1;
    os_offered_cycle = cyc;
    sync_refs[r.domain].push_back(r.ref_id);
    sync_ref_cycles[r.domain].push_back(cyc);
    forever begin
      #0.5;
      if (sync_tx_ready) break;
      for (int p = 0; p < NP; p++) begin
        if (slot_valid[p]) begin
          wc_onestep_slot_t want;
          want = '0;
          want.domain = r.domain;
          want.domain_number = regs.domain_number[r.domain];
          want.sequence_id = sync_resync[p][r.domain] ? slot[p].sequence_id : sync_seq[p][r.domain];
          want.prepared = b.prepared;
          want.step = b.step;
          want.ref_count = b.ref_count;
          want.lane_term = b.lane_term;
          want.latency = regs.egress_latency[p];
          if (slot[p] !== want) begin
            fail($sformatf("port %0d: slot %h, expected %h", p, slot[p], want));
          end
        end
      end
      @(negedge clk);
      if (cyc - os_offered_cycle > 5000) begin
        fail("one-step request never taken");
        break;
      end
    end
    os_taken_cycle = cyc;
    @(negedge clk);
    sync_tx_valid = 0;
    sync_busy = 0;
    // every load of the request started in the same cycle
    begin
      longint first;
      first = -1;
      for (int p = 0; p < NP; p++) begin
        if (load_rise[p] >= 0) begin
          if (first < 0) first = load_rise[p];
          else if (load_rise[p] != first) fail($sformatf("port %0d: load started apart", p));
        end
      end
    end
  endtask

  task automatic one_step_setup();
    regs.one_step_enable = '1;
    for (int p = 0; p < NP; p++) begin
      regs.egress_latency[p] = $urandom;
      for (int d = 0; d < ND; d++) port_role[d][p] = ROLE_MASTER;
    end
    void'($system("mkdir -p build/msg"));
    os_dump_path = $sformatf("build/msg/%s_%0d.txt", test_name, $urandom);
    os_dump = $fopen(os_dump_path, "w");
    if (os_dump == 0) fail({"cannot open ", os_dump_path});
  endtask

  task automatic one_step_tshark();
    $fclose(os_dump);
    os_dump = 0;
    if (os_dumped == 0) fail("no one-step frame to decode");
    else if ($system({"python3 dv/model/check_pcap.py ", os_dump_path}) != 0)
      fail({"tshark's decode of the one-step Syncs failed: ", os_dump_path});
  endtask

  task automatic expect_modes(input string what, input int dom, input logic [NP-1:0] one,
                              input logic [NP-1:0] two, input int one_before[NP],
                              input int two_before[NP]);
    for (int p = 0; p < NP; p++) begin
      expect_count($sformatf("%s: one-step Syncs on port %0d", what, p),
                   one_step_frames[p][dom] - one_before[p], one[p]);
      expect_count($sformatf("%s: two-step Syncs on port %0d", what, p),
                   two_step_frames[p][dom] - two_before[p], two[p]);
    end
  endtask

  task automatic snapshot(input int dom, output int one[NP], output int two[NP]);
    for (int p = 0; p < NP; p++) begin
      one[p] = one_step_frames[p][dom];
      two[p] = two_step_frames[p][dom];
    end
  endtask

  // Every load released once: by the frame that took it or by one clear
  task automatic check_slots_released();
    wait_cycles(100);
    for (int p = 0; p < NP; p++) begin
      if (shim_loaded[p] || shim_busy[p] || shim_inflight[p])
        fail($sformatf("port %0d: slot still held at the end", p));
      expect_count($sformatf("port %0d: loads released by a frame or a clear", p),
                   shim_takes[p] + shim_cleared_loaded[p], shim_loads[p]);
    end
  endtask

  // Loads to several ports at once with different sequenceIds, frames decoded
  // by tshark, reports routed as one-step, and the Follow_Up guard
  task automatic test_onestep();
    int one[NP], two[NP];
    one_step_setup();
    // the ports reach different sequenceIds
    for (int p = 0; p < NP; p++) begin
      for (int i = 0; i < p; i++) send_sync(NP'(1 << p), 1, 16'(i));
    end
    drain();
    for (int p = 0; p < NP; p++) two_step_routed[p] = 0;
    for (int round = 0; round < 12; round++) begin
      int dom;
      logic [NP-1:0] mask;
      wc_tx_req_t r;
      dom = round % ND;
      mask = (round < 4) ? NP'(10'h3FE) : NP'($urandom) | NP'(1);
      for (int p = 0; p < NP; p++) begin
        shim_answer_min[p] = 2 + $urandom_range(4);
        shim_answer_max[p] = shim_answer_min[p] + $urandom_range(12);
        ready_pct[p] = (round < 4) ? 100 : 50 + $urandom_range(50);
      end
      load_one_step_words(dom, 16'(16'h4000 + round));
      snapshot(dom, one, two);
      r = one_step_req(mask, dom, 16'(16'h4000 + round), 300);
      one_step_request(r);
      for (int p = 0; p < NP; p++) begin
        if (mask[p] && os_taken_cycle < slot_ready_cycle[p])
          fail($sformatf("request taken before port %0d answered", p));
      end
      drain();
      expect_modes("one-step round", dom, mask, '0, one, two);
      // a Follow_Up for a Sync that went out one-step is refused
      if (round == 0) begin
        int refused;
        refused = irq_refused;
        send_fup(3, dom, random_fup(reported_seq[3][dom]), 0);
        drain();
        expect_count("Follow_Up of a one-step Sync refused", irq_refused - refused, 1);
      end
    end
    for (int p = 0; p < NP; p++) expect_count($sformatf("two-step reports of port %0d", p),
                                              two_step_routed[p], 0);
    check_slots_released();
    check_tx_counts();
    one_step_tshark();
  endtask

  // Each cause of a Sync sent two-step at once; its report comes back with
  // two_step set, and the Follow_Up guard takes its Follow_Up
  task automatic test_onestep_refuse();
    int one[NP], two[NP];
    wc_tx_req_t r;
    int dom;
    one_step_setup();
    dom = 2;
    load_one_step_words(dom, 16'h0100);

    // one_step_enable clear on port 2, port 3 down, port 5 not a master port
    regs.one_step_enable[2] = 0;
    set_port_up(3, 0);
    port_role[dom][5] = ROLE_SLAVE;
    snapshot(dom, one, two);
    r = one_step_req(NP'(10'h3FF), dom, 16'h0100, 300);
    one_step_request(r);
    drain();
    expect_modes("refusals", dom, NP'(10'h3D3), NP'(10'h004), one, two);
    expect_count("two-step reports, port 2 (one-step off)", two_step_routed[2], 1);
    expect_count("two-step reports, port 5 (not master)", two_step_routed[5], 0);
    expect_count("Sync withdrawn on port 5 (not master)", cnt_discard[RSN_REPLACED][MSG_SYNC], 1);
    set_port_up(3, 1);
    regs.one_step_enable[2] = 1;
    port_role[dom][5] = ROLE_MASTER;

    // the Follow_Up of a Sync sent two-step at once passes the guard
    begin
      int refused;
      refused = irq_refused;
      send_fup(2, dom, random_fup(reported_seq[2][dom]), 1);
      drain();
      expect_count("Follow_Up of a two-step Sync refused", irq_refused - refused, 0);
    end

    // too late: every port sent two-step at once
    load_one_step_words(dom, 16'h0101);
    snapshot(dom, one, two);
    r = one_step_req(NP'(10'h3FF), dom, 16'h0101, 10);
    one_step_request(r);
    drain();
    expect_modes("too late", dom, '0, NP'(10'h3FF), one, two);
    r = one_step_req(NP'(10'h3FF), dom, 16'h0102, -40);
    load_one_step_words(dom, 16'h0102);
    snapshot(dom, one, two);
    one_step_request(r);
    drain();
    expect_modes("reference passed", dom, '0, NP'(10'h3FF), one, two);

    // slot_busy: port 4's slot holds domain 1 behind a stalled MAC, so
    // domain 2 goes two-step there
    ready_pct[4] = 0;
    load_one_step_words(1, 16'h0200);
    one_step_request(one_step_req(NP'(1 << 4), 1, 16'h0200, 300));
    wait_cycles(30);
    if (!slot_busy[4]) fail("port 4: slot not busy after its load");
    load_one_step_words(dom, 16'h0103);
    snapshot(dom, one, two);
    one_step_request(one_step_req(NP'(10'h3FF), dom, 16'h0103, 300));
    wait_cycles(50);
    ready_pct[4] = 100;
    drain();
    expect_modes("slot busy", dom, NP'(10'h3EF), NP'(10'h010), one, two);
    expect_count("one-step Sync of domain 1 on port 4", one_step_frames[4][1], 1);
    check_slots_released();
    check_tx_counts();
    one_step_tshark();
  endtask

  // A load flushed by a transmit-half reset, and one given up at link down:
  // the request is still taken, no port holds it, and the next Sync loads
  task automatic test_onestep_flush();
    int one[NP], two[NP];
    int dom;
    one_step_setup();
    dom = 0;
    for (int p = 0; p < NP; p++) begin
      shim_answer_min[p] = 10;
      shim_answer_max[p] = 14;
    end
    load_one_step_words(dom, 16'h0300);
    snapshot(dom, one, two);
    fork
      one_step_request(one_step_req(NP'(10'h3FF), dom, 16'h0300, 60));
      begin
        wait (slot_valid[6] === 1'b1);
        @(negedge clk);
        // port 6: transmit half in reset, the handshake is flushed
        shim_tx_down[6] = 1;
        set_port_up(6, 0);
        // port 7: link down, the shim still answers
        set_port_up(7, 0);
      end
    join
    // no port holds the request past the give-up, 31 cycles after the loads start
    if (os_taken_cycle - load_rise[1] > 33)
      fail($sformatf("request held %0d cycles after the loads started",
                     os_taken_cycle - load_rise[1]));
    wait_cycles(20);
    if (slot_clear_pulses[6] != 1) fail("port 6: no slot_clear for its flushed load");
    if (slot_clear_pulses[7] != 1) fail("port 7: no slot_clear for its given-up load");
    drain();
    expect_modes("flushed and given up", dom, NP'(10'h33F), '0, one, two);
    shim_tx_down[6] = 0;
    wait_cycles(20);
    set_port_up(6, 1);
    set_port_up(7, 1);
    wait_cycles(100);
    load_one_step_words(dom, 16'h0301);
    snapshot(dom, one, two);
    one_step_request(one_step_req(NP'(10'h3FF), dom, 16'h0301, 300));
    drain();
    expect_modes("next Sync", dom, NP'(10'h3FF), '0, one, two);
    // the given-up load of port 7 was cleared behind it in the shim
    expect_count("port 7 slot dropped by the clear", shim_cleared_loaded[7], 1);
    check_tx_counts();
  endtask

  // slot_clear on withdrawal, replacement, abandonment, a dropped completion
  // and link down, each with the MAC stalled so the Sync waits after its load
  task automatic stall_port(input int p);
    ready_pct[p] = 0;
    // two frames hold both buffer slots
    send_sync(NP'(1 << p), 3, 16'h0E00);
    send_sync(NP'(1 << p), 0, 16'h0E01);
    wait_cycles(40);
  endtask

  task automatic test_onestep_clear();
    int one[NP], two[NP];
    int clears;
    one_step_setup();
    regs.one_step_enable = NP'(10'h004);

    // withdrawal by cancel
    stall_port(2);
    load_one_step_words(1, 16'h0500);
    one_step_request(one_step_req(NP'(1 << 2), 1, 16'h0500, 300));
    wait_cycles(10);
    clears = slot_clear_pulses[2];
    cancel_sync(NP'(1 << 2), 1);
    wait_cycles(5);
    expect_count("slot_clear at withdrawal", slot_clear_pulses[2] - clears, 1);
    ready_pct[2] = 100;
    drain();
    expect_count("withdrawn one-step Sync sent", one_step_frames[2][1], 0);

    // replacement by a newer Sync of the domain
    stall_port(2);
    one_step_request(one_step_req(NP'(1 << 2), 1, 16'h0501, 300));
    wait_cycles(10);
    clears = slot_clear_pulses[2];
    send_sync(NP'(1 << 2), 1, 16'h0502);
    wait_cycles(5);
    expect_count("slot_clear at replacement", slot_clear_pulses[2] - clears, 1);
    ready_pct[2] = 100;
    drain();
    expect_count("replaced one-step Sync sent", one_step_frames[2][1], 0);

    // abandoned: built two-step because domain word 0 moved on after the load
    stall_port(2);
    load_one_step_words(1, 16'h0503);
    snapshot(1, one, two);
    one_step_request(one_step_req(NP'(1 << 2), 1, 16'h0503, 300));
    load_one_step_words(1, 16'h0504);
    clears = slot_clear_pulses[2];
    ready_pct[2] = 100;
    drain();
    expect_count("slot_clear when built two-step", slot_clear_pulses[2] - clears, 1);
    expect_modes("built two-step", 1, '0, NP'(1 << 2), one, two);

    // abandoned at link down while picked
    stall_port(2);
    load_one_step_words(1, 16'h0505);
    one_step_request(one_step_req(NP'(1 << 2), 1, 16'h0505, 300));
    wait_cycles(10);
    clears = slot_clear_pulses[2];
    set_port_up(2, 0);
    wait_cycles(5);
    expect_count("slot_clear at link down", slot_clear_pulses[2] - clears, 1);
    ready_pct[2] = 100;
    wait_cycles(50);
    set_port_up(2, 1);
    drain();

    // a dropped completion: the frame never reached the shim
    drop_pct[2] = 100;
    load_one_step_words(1, 16'h0506);
    snapshot(1, one, two);
    clears = slot_clear_pulses[2];
    one_step_request(one_step_req(NP'(1 << 2), 1, 16'h0506, 300));
    drain();
    drop_pct[2] = 0;
    expect_count("slot_clear at a dropped completion", slot_clear_pulses[2] - clears, 1);
    expect_modes("dropped", 1, NP'(1 << 2), '0, one, two);

    // the next Sync on the port goes one-step
    load_one_step_words(1, 16'h0507);
    snapshot(1, one, two);
    one_step_request(one_step_req(NP'(1 << 2), 1, 16'h0507, 300));
    drain();
    expect_modes("after the clears", 1, NP'(1 << 2), '0, one, two);
    check_slots_released();
    check_tx_counts();
  endtask

  // A shim fallback: its report is routed with two_step set, the guard records
  // it, and its Follow_Up goes out
  task automatic test_onestep_fallback();
    int one[NP], two[NP];
    int refused;
    one_step_setup();
    load_one_step_words(0, 16'h0600);
    // the frame passes the shim before its slot: the shim falls back
    for (int p = 0; p < NP; p++) begin
      shim_answer_min[p] = 3;
      shim_answer_max[p] = 6;
    end
    fork
      one_step_request(one_step_req(NP'(10'h006), 0, 16'h0600, 300));
      begin
        wait (slot_ready[1] === 1'b1);
        @(posedge clk);
        #0.1;
        shim_loaded[1] = 0;  // lost, as at a core reset of the shim
      end
    join
    drain();
    expect_count("shim fallbacks on port 1", shim_fallbacks[1], 1);
    expect_count("two-step reports on port 1", two_step_routed[1], 1);
    expect_count("two-step reports on port 2", two_step_routed[2], 0);
    refused = irq_refused;
    send_fup(1, 0, random_fup(reported_seq[1][0]), 1);
    send_fup(2, 0, random_fup(reported_seq[2][0]), 0);
    drain();
    expect_count("Follow_Ups refused", irq_refused - refused, 1);
    check_tx_counts();
  endtask

  // Wait until port p has sent one more Sync of domain d, one-step or two-step
  task automatic wait_sync_sent(input int p, input int d, input int count, input int limit = 20000);
    int n;
    n = 0;
    while (one_step_frames[p][d] + two_step_frames[p][d] == count && n < limit) begin
      @(posedge clk);
      n++;
    end
    if (one_step_frames[p][d] + two_step_frames[p][d] == count)
      fail($sformatf("port %0d: no Sync of domain %0d sent", p, d));
  endtask

  // A port's one-step record lasts from its load to its own Sync's report or
  // completion, whichever comes first, and nothing of another port ends it.
  // First the completion is held back past the port's next one-step Sync,
  // then the report and completion both while another port's report returns.
  localparam int HELD_CYCLES = 3000;

  task automatic test_onestep_held();
    int one[NP], two[NP];
    int held, other;
    int reported, held_reported, sent;
    longint first_cpl_due;
    one_step_setup();
    held  = 2;
    other = 5;

    // report back soon, completion held: the next one-step Sync is loaded
    cpl_min[held] = HELD_CYCLES;
    cpl_max[held] = HELD_CYCLES;
    rpt_min[held] = 5;
    rpt_max[held] = 20;
    load_one_step_words(0, 16'h0800);
    snapshot(0, one, two);
    reported = reported_count[held][0];
    one_step_request(one_step_req(NP'(1 << held), 0, 16'h0800, 300));
    wait_reported(held, 0, reported + 1);
    expect_modes("first Sync", 0, NP'(1 << held), '0, one, two);
    if (cpl_q[held].size() == 0) fail("completion of the first Sync not held back");
    else first_cpl_due = cpl_q[held][0].due;
    load_one_step_words(1, 16'h0801);
    snapshot(1, one, two);
    sent = one[held] + two[held];
    one_step_request(one_step_req(NP'(1 << held), 1, 16'h0801, 300));
    wait_sync_sent(held, 1, sent);
    if (cyc >= first_cpl_due) fail("next Sync sent only after the first completion");
    expect_modes("next Sync with the completion held", 1, NP'(1 << held), '0, one, two);
    drain();

    // report and completion held while another port's report returns: the
    // port's next Sync goes two-step at once
    rpt_min[held] = HELD_CYCLES;
    rpt_max[held] = HELD_CYCLES;
    load_one_step_words(2, 16'h0802);
    snapshot(2, one, two);
    reported = reported_count[other][2];
    held_reported = reported_count[held][2];
    one_step_request(one_step_req(NP'((1 << held) | (1 << other)), 2, 16'h0802, 300));
    wait_reported(other, 2, reported + 1);
    expect_modes("Sync of two ports", 2, NP'((1 << held) | (1 << other)), '0, one, two);
    if (reported_count[held][2] != held_reported || cpl_q[held].size() == 0)
      fail("report or completion of the held port not held back");
    load_one_step_words(3, 16'h0803);
    snapshot(3, one, two);
    sent = one[held] + two[held];
    one_step_request(one_step_req(NP'(1 << held), 3, 16'h0803, 300));
    wait_sync_sent(held, 3, sent);
    if (reported_count[held][2] != held_reported) fail("held report returned before the next Sync was sent");
    expect_modes("next Sync with report and completion held", 3, '0, NP'(1 << held), one, two);

    cpl_min[held] = 5;
    cpl_max[held] = 40;
    rpt_min[held] = 5;
    rpt_max[held] = 40;
    drain();
    check_slots_released();
    check_tx_counts();
    one_step_tshark();
  endtask

  // ONE_STEP_ENABLE written while Syncs of its ports are in flight, in both
  // directions. Port 1 is loaded and its bit cleared once the frame has left,
  // port 2 is loaded and its bit cleared as the request is taken, and port 3 is
  // sent two-step at once and its bit set before the report. Ports 4 and 5 keep
  // their bits. Each report must carry the mode its frame left in, and the
  // guard must take the Follow_Ups of ports 3 and 5 only, with the bits toggled
  // again before the Follow_Ups are requested.
  task automatic test_onestep_mode();
    int one[NP], two[NP];
    int reported[NP];
    int refused;
    int dom;
    int reached;
    one_step_setup();
    dom = 1;
    for (int round = 0; round < 4; round++) begin
      load_one_step_words(dom, 16'(16'h0900 + round));
      for (int p = 0; p < NP; p++) begin
        rpt_min[p] = 300;
        rpt_max[p] = 400;
        two_step_routed[p] = 0;
        reported[p] = reported_count[p][dom];
      end
      regs.one_step_enable = '1;
      regs.one_step_enable[3] = 0;
      regs.one_step_enable[5] = 0;
      snapshot(dom, one, two);
      reached = 0;
      fork
        one_step_request(one_step_req(NP'(10'h03E), dom, 16'(16'h0900 + round), 300));
        begin
          int n;
          n = 0;
          while (one_step_frames[1][dom] == one[1] && n < 5000) begin
            @(posedge clk);
            n++;
          end
          @(negedge clk);
          if (one_step_frames[1][dom] != one[1] && reported_count[1][dom] == reported[1]) reached++;
          regs.one_step_enable[1] = 0;
        end
      join
      @(negedge clk);
      if (reported_count[2][dom] == reported[2] && reported_count[3][dom] == reported[3]) reached++;
      regs.one_step_enable[2] = 0;
      regs.one_step_enable[3] = 1;

      // reports come at least 300 cycles after their frames
      for (int p = 1; p <= 5; p++) wait_reported(p, dom, reported[p] + 1);
      drain();
      expect_count("mode changes made between request and report", reached, 2);
      expect_modes("mode changes", dom, NP'(10'h016), NP'(10'h028), one, two);
      expect_count("two-step reports, port 1 (cleared after its frame)", two_step_routed[1], 0);
      expect_count("two-step reports, port 2 (cleared after its load)", two_step_routed[2], 0);
      expect_count("two-step reports, port 3 (set before its report)", two_step_routed[3], 1);
      expect_count("two-step reports, port 4", two_step_routed[4], 0);
      expect_count("two-step reports, port 5", two_step_routed[5], 1);

      // the guard follows the frames, not the register
      regs.one_step_enable = ~regs.one_step_enable;
      refused = irq_refused;
      for (int p = 1; p <= 5; p++) begin
        send_fup(p, dom, random_fup(reported_seq[p][dom]), p == 3 || p == 5);
      end
      drain();
      expect_count("Follow_Ups of one-step Syncs refused", irq_refused - refused, 3);
    end
    check_slots_released();
    check_tx_counts();
    one_step_tshark();
  endtask

  // A one-step Sync that the shim marks bad is reported with no flag set. It is
  // counted as a discarded Sync of its port with reason RSN_ONESTEP_MISMATCH,
  // raises no interrupt, and its Follow_Up is refused like that of any Sync
  // that did not leave two-step.
  task automatic test_onestep_bad();
    int one[NP], two[NP];
    int refused;
    int norecord;
    one_step_setup();
    for (int round = 0; round < 3; round++) begin
      load_one_step_words(2, 16'(16'h0A00 + round));
      snapshot(2, one, two);
      shim_mark_bad[4] = 1;
      norecord = irq_norecord;
      one_step_request(one_step_req(NP'(10'h030), 2, 16'(16'h0A00 + round), 300));
      drain();
      if (shim_mark_bad[4]) fail("the Sync of port 4 did not reach the shim");
      expect_modes("marked bad", 2, NP'(10'h030), '0, one, two);
      expect_count("one-step mismatch counts", cnt_discard[RSN_ONESTEP_MISMATCH][MSG_SYNC],
                   round + 1);
      expect_count("NO_RECORD interrupts", irq_norecord - norecord, 0);
      refused = irq_refused;
      send_fup(4, 2, random_fup(reported_seq[4][2]), 0);
      send_fup(5, 2, random_fup(reported_seq[5][2]), 0);
      drain();
      expect_count("Follow_Ups refused", irq_refused - refused, 2);
    end
    for (int r = 0; r < 32; r++) begin
      if (r != RSN_ONESTEP_MISMATCH && r != RSN_NO_RECORD)
        expect_count($sformatf("discards with reason %0d", r), cnt_discard[r][MSG_SYNC], 0);
    end
    check_slots_released();
    check_tx_counts();
  endtask

  // Announce and Signaling wait a bounded time under full flag load
  int bmca_wait_worst;

  task automatic test_bmca_load();
    bit stop;
    int sent;
    int loaded_offers;
    int held;
    longint waits[$];
    stop = 0;
    sent = 0;
    loaded_offers = 0;
    held = 0;
    load_gm_fields();
    for (int p = 0; p < NP; p++) begin
      ready_pct[p] = 100;
      cpl_min[p] = 1;
      cpl_max[p] = 4;
      rpt_min[p] = 1;
      rpt_max[p] = 4;
    end
    rpt_ready_pct = 100;
    cnt_ready_pct = 100;
    fork
      // Syncs of every domain to every port, back to back
      begin
        int n;
        n = 0;
        while (!stop) begin
          send_sync(NP'(10'h3FF), n % ND, 16'(n));
          n++;
        end
      end
      // Pdelay on every port
      begin
        int n;
        n = 0;
        while (!stop) begin
          send_pdelay(TXK_PDELAY_RESP, n % NP, 16'(n), random_pdelay(16'(n)));
          n++;
        end
      end
      begin
        for (int i = 0; i < 60; i++) begin
          longint offered;
          wc_tx_kind_e k;
          int p;
          int tries;
          k = $urandom_range(1) ? TXK_ANNOUNCE : TXK_SIGNALING;
          p = $urandom_range(NP - 1);
          // The load is full when flags wait on other ports at the offer. The Sync and
          // Pdelay threads leave every flag served now and then, so we hold the offer
          // for up to 200 cycles until some flag waits again. The flags are read at the
          // falling edge, where they are settled in every simulator.
          // wc_msg internals kept: no port shows a waiting flag until its frame streams
          @(negedge clk);
          tries = 0;
          while (!bmca_tx_room[p] || (dut.u_pending.candidate == '0 && tries < 200)) begin
            if (bmca_tx_room[p]) held++;
            @(negedge clk);
            tries++;
          end
          if (dut.u_pending.candidate != '0) loaded_offers++;
          offered = cyc + 1;
          bmca_request(k, p, $urandom_range(ND - 1), 16'(i), random_announce(), 1);
          waits.push_back(cyc - offered);
          sent++;
          wait_cycles($urandom_range(20));
        end
        stop = 1;
      end
    join
    drain(40000);
    bmca_wait_worst = 0;
    foreach (waits[i]) if (waits[i] > bmca_wait_worst) bmca_wait_worst = int'(waits[i]);
    $display("Announce and Signaling under flag load: %0d requests, %0d offered with flags waiting, %0d cycles held for load, longest wait %0d cycles",
             sent, loaded_offers, held, bmca_wait_worst);
    if (loaded_offers < sent * 3 / 4)
      fail($sformatf("only %0d of %0d offers met waiting flags", loaded_offers, sent));
    // offer to built: one flag job ahead at most, then its own build
    if (bmca_wait_worst > BMCA_WAIT_BOUND)
      fail($sformatf("an Announce or Signaling waited %0d cycles, over %0d", bmca_wait_worst,
                     BMCA_WAIT_BOUND));
    expect_count("Announce and Signaling frames sent", bmca_sent, sent);
    check_tx_counts();
  endtask

  // Request to the last tlast for nine one-step ports, with the shims
  // answering in their handshake times
  task automatic test_onestep_latency();
    int worst;
    one_step_setup();
    worst = 0;
    for (int p = 0; p < NP; p++) begin
      // two to three transmit cycles and two to three core cycles
      shim_answer_min[p] = (p < 8) ? 10 : 8;
      shim_answer_max[p] = (p < 8) ? 14 : 12;
    end
    for (int rep = 0; rep < 8; rep++) begin
      int dom;
      longint finish, first, first_answer;
      dom = rep % ND;
      load_one_step_words(dom, 16'(16'h0700 + rep));
      for (int p = 1; p < NP; p++) last_tlast_cycle[p] = 0;
      one_step_request(one_step_req(NP'(10'h3FE), dom, 16'(16'h0700 + rep), 100));
      wait_cycles(300);
      finish = 0;
      first = -1;
      first_answer = -1;
      for (int p = 1; p < NP; p++) begin
        if (first < 0 || last_tlast_cycle[p] < first) first = last_tlast_cycle[p];
        if (first_answer < 0 || slot_ready_cycle[p] < first_answer) first_answer = slot_ready_cycle[p];
        if (last_tlast_cycle[p] < os_offered_cycle) fail($sformatf("port %0d sent no Sync", p));
        if (last_tlast_cycle[p] > finish) finish = last_tlast_cycle[p];
        if (one_step_frames[p][dom] == 0) fail($sformatf("port %0d: no one-step Sync", p));
      end
      $display("one-step: loads start %0d cycles after the request, first answer %0d, taken %0d, first tlast %0d",
               load_rise[1] - os_offered_cycle, first_answer - os_offered_cycle,
               os_taken_cycle - os_offered_cycle, first - os_offered_cycle);
      $display("one-step: request to last tlast on nine ports: %0d cycles (%0d ns at 450 MHz)",
               finish - os_offered_cycle, (finish - os_offered_cycle) * 20 / 9);
      if (finish - os_offered_cycle > worst) worst = int'(finish - os_offered_cycle);
      drain();
    end
    if (worst > ONE_STEP_LATENCY_LIMIT)
      fail($sformatf("one-step relay takes %0d cycles, over %0d", worst, ONE_STEP_LATENCY_LIMIT));
    $display("one-step worst case: %0d cycles of %0d", worst, ONE_STEP_LATENCY_LIMIT);
    check_slots_released();
    check_tx_counts();
  endtask

  // slot_clear when a port leaves the master role with its one-step Sync pending, which is
  // then withdrawn, and at link down after the frame was sent but before its report and
  // completion came back
  task automatic test_onestep_role();
    int one[NP], two[NP];
    int clears;
    int two_steps;
    one_step_setup();
    regs.one_step_enable = NP'(10'h004);

    // role change behind a stalled MAC
    two_steps = two_step_routed[2];
    stall_port(2);
    load_one_step_words(1, 16'h0700);
    snapshot(1, one, two);
    one_step_request(one_step_req(NP'(1 << 2), 1, 16'h0700, 300));
    wait_cycles(10);
    clears = slot_clear_pulses[2];
    port_role[1][2] = ROLE_SLAVE;
    wait_cycles(5);
    expect_count("slot_clear when the port left the master role", slot_clear_pulses[2] - clears,
                 1);
    ready_pct[2] = 100;
    drain();
    expect_modes("left the master role", 1, '0, '0, one, two);
    // only the two Syncs that stalled the port left, two-step
    expect_count("two-step reports of port 2", two_step_routed[2] - two_steps, 2);
    port_role[1][2] = ROLE_MASTER;

    // link down between tlast and the report and completion
    rpt_min[2] = 300;
    rpt_max[2] = 300;
    cpl_min[2] = 300;
    cpl_max[2] = 300;
    load_one_step_words(1, 16'h0701);
    snapshot(1, one, two);
    one_step_request(one_step_req(NP'(1 << 2), 1, 16'h0701, 300));
    begin
      int waited = 0;
      while (one_step_frames[2][1] == one[2] && waited < 2000) begin
        @(posedge clk);
        waited++;
      end
    end
    expect_modes("sent one-step", 1, NP'(1 << 2), '0, one, two);
    wait_cycles(20);
    clears = slot_clear_pulses[2];
    set_port_up(2, 0);
    wait_cycles(5);
    expect_count("slot_clear at link down after tlast", slot_clear_pulses[2] - clears, 1);
    wait_cycles(400);
    rpt_min[2] = 5;
    rpt_max[2] = 40;
    cpl_min[2] = 5;
    cpl_max[2] = 40;
    set_port_up(2, 1);
    drain();

    // the port sends one-step again
    load_one_step_words(1, 16'h0702);
    snapshot(1, one, two);
    one_step_request(one_step_req(NP'(1 << 2), 1, 16'h0702, 300));
    drain();
    expect_modes("after the link came back", 1, NP'(1 << 2), '0, one, two);
    check_slots_released();
    check_tx_counts();
  endtask

  // Two Syncs of a domain a few builds apart, two-step to ports 0 to 8: the
  // second request meets the first at every stage (flag pending, job waiting
  // for the builder, frame being built, frame sent). Every port must relay the
  // newer Sync exactly once and no Sync twice, and the Follow_Up of the newer
  // Sync, requested for the first frame that reported it as wc_sync does, must
  // pass the guard.
  task automatic test_sync_overlap();
    logic [NP-1:0] mask;
    mask = NP'(10'h1FF);
    load_gm_fields();
    for (int gap = 0; gap < 48; gap += 3) begin
      logic [15:0] older, newer;
      int first[NP];
      int refused;
      older = 16'(16'h2000 + 2 * gap);
      newer = older + 16'd1;
      for (int p = 0; p < NP; p++) first[p] = sync_rpt_refs[p][0].size();
      send_sync(mask, 0, older);
      wait_cycles(gap);
      send_sync(mask, 0, newer);
      drain();
      refused = irq_refused;
      for (int p = 0; p < 9; p++) begin
        int newest;
        newest = -1;
        for (int i = first[p]; i < sync_rpt_refs[p][0].size(); i++) begin
          for (int j = first[p]; j < i; j++) begin
            if (sync_rpt_refs[p][0][j] == sync_rpt_refs[p][0][i])
              fail($sformatf("gap %0d: port %0d relayed Sync %04x twice (sequenceIds %0d and %0d)",
                             gap, p, sync_rpt_refs[p][0][i], sync_rpt_seqs[p][0][j],
                             sync_rpt_seqs[p][0][i]));
          end
          if (sync_rpt_refs[p][0][i] == newer && newest < 0) newest = i;
        end
        if (newest < 0) fail($sformatf("gap %0d: port %0d did not relay the newer Sync", gap, p));
        else send_fup(p, 0, random_fup(sync_rpt_seqs[p][0][newest]));
      end
      drain();
      expect_count($sformatf("gap %0d: Follow_Ups refused", gap), irq_refused - refused, 0);
    end
    for (int p = 0; p < NP; p++) begin
      if (fup_bodies[p][0].size() != 0) fail($sformatf("port %0d: a Follow_Up was not sent", p));
    end
    check_tx_counts();
  endtask

  // A two-step Sync of port 3, domain 0, reports while wc_sync takes no Sync
  // report, and the port's next Sync of the domain is already pending. The
  // next Sync must not be picked while the routed report waits, and must leave
  // once it is taken. The second round drops the first Sync, so the waiting
  // report is a drop report. In the third the link goes down and up while the
  // report waits, and a Sync requested after that waits for the report too.
  localparam int SYNC_REPORT_HOLD_CYCLES = 800;

  task automatic wait_bounded_sync_rpt(input int p, input string what);
    int n;
    n = 0;
    while (!(sync_rpt_valid && 32'(rpt.port) == p && rpt.kind == TXK_SYNC) && n < 5000) begin
      @(posedge clk);
      n++;
    end
    if (n == 5000) fail($sformatf("%s: no Sync report routed", what));
  endtask

  task automatic test_sync_report_hold();
    int p;
    p = 3;
    load_gm_fields();
    cpl_min[p] = 150;
    cpl_max[p] = 150;
    rpt_min[p] = 200;
    rpt_max[p] = 200;
    for (int round = 0; round < 3; round++) begin
      string what;
      int sent;
      int n;
      what = round == 0 ? "reported" : round == 1 ? "dropped" : "link down";
      sent = frames_kind[p][TXK_SYNC];
      rpt_ready_pct = 0;
      drop_pct[p] = round == 1 ? 100 : 0;

      // first Sync on the line, then the next one pending behind its record
      send_sync(NP'(1 << p), 0, 16'(16'h0360 + 2 * round));
      n = 0;
      while (frames_kind[p][TXK_SYNC] == sent && n < 5000) begin
        @(posedge clk);
        n++;
      end
      if (frames_kind[p][TXK_SYNC] == sent) fail($sformatf("%s: first Sync not sent", what));
      drop_pct[p] = 0;
      send_sync(NP'(1 << p), 0, 16'(16'h0361 + 2 * round));
      if (sync_rpt_valid) fail($sformatf("%s: report routed before the next Sync was pending", what));

      // the report waits in wc_msg with the completion already in
      wait_bounded_sync_rpt(p, what);
      if (rpt.dropped != (round == 1)) fail($sformatf("%s: routed report has the wrong drop flag", what));
      n = 0;
      while (cpl_q[p].size() != 0 && n < 1000) begin
        @(posedge clk);
        n++;
      end
      if (round == 2) begin
        int key;
        exp_rpt_t held;
        key = rpt_key(rpt.port, rpt.kind, rpt.domain, rpt.sequence_id);
        held = exp_rpt[key];
        set_port_up(p, 0);
        wait_cycles(20);
        set_port_up(p, 1);
        exp_rpt[key] = held;
        wait_cycles(20);
        send_sync(NP'(1 << p), 0, 16'h0366);
      end
      for (int i = 0; i < SYNC_REPORT_HOLD_CYCLES; i++) begin
        @(posedge clk);
        if (!sync_rpt_valid) fail($sformatf("%s: routed report withdrawn", what));
        if (m_axis_tvalid[p] || frames_kind[p][TXK_SYNC] != sent + 1) begin
          fail($sformatf("%s: next Sync picked %0d cycles into the report wait", what, i));
          break;
        end
      end

      // once the report is taken the next Sync leaves
      @(negedge clk);
      rpt_ready_pct = 100;
      n = 0;
      while (frames_kind[p][TXK_SYNC] == sent + 1 && n < 2000) begin
        @(posedge clk);
        n++;
      end
      if (frames_kind[p][TXK_SYNC] != sent + 2)
        fail($sformatf("%s: next Sync not sent after the report was taken", what));
      drain();
    end
    rpt_ready_pct = 80;
    check_tx_counts();
  endtask

  // A port leaves the master role while its Sync waits behind a stalled MAC,
  // as at a grandmaster change: a one-step Sync whose slot has answered, then
  // a two-step Sync. The grandmaster change's withdrawal names only the ports
  // that are still master. Neither Sync may leave the port, and each is counted
  // as a discard.
  task automatic test_onestep_leave();
    int one[NP], two[NP];
    int clears;
    int replaced;
    one_step_setup();
    regs.one_step_enable = NP'(10'h002);

    // one-step, slot answered
    stall_port(1);
    load_one_step_words(1, 16'h0900);
    snapshot(1, one, two);
    replaced = cnt_discard[RSN_REPLACED][MSG_SYNC];
    one_step_request(one_step_req(NP'(10'h003), 1, 16'h0900, 300));
    wait_cycles(10);
    clears = slot_clear_pulses[1];
    port_role[1][1] = ROLE_SLAVE;
    wait_cycles(3);
    cancel_sync(NP'(10'h3FD), 1);
    wait_cycles(5);
    expect_count("slot_clear when port 1 left the master role", slot_clear_pulses[1] - clears, 1);
    ready_pct[1] = 100;
    drain();
    expect_modes("one-step Sync of a port that left the master role", 1, NP'(10'h000),
                 NP'(10'h001), one, two);
    expect_count("Syncs withdrawn from port 1", cnt_discard[RSN_REPLACED][MSG_SYNC] - replaced, 1);
    port_role[1][1] = ROLE_MASTER;

    // two-step
    stall_port(4);
    snapshot(2, one, two);
    replaced = cnt_discard[RSN_REPLACED][MSG_SYNC];
    send_sync(NP'(1 << 4), 2, 16'h0901);
    wait_cycles(10);
    port_role[2][4] = ROLE_PASSIVE;
    wait_cycles(10);
    ready_pct[4] = 100;
    drain();
    expect_modes("two-step Sync of a port that left the master role", 2, '0, '0, one, two);
    expect_count("Syncs withdrawn from port 4", cnt_discard[RSN_REPLACED][MSG_SYNC] - replaced, 1);
    port_role[2][4] = ROLE_MASTER;

    // both ports send their next Sync
    load_one_step_words(1, 16'h0902);
    snapshot(1, one, two);
    one_step_request(one_step_req(NP'(10'h002), 1, 16'h0902, 300));
    drain();
    expect_modes("port 1 master again", 1, NP'(10'h002), '0, one, two);
    check_slots_released();
    check_tx_counts();
    one_step_tshark();
  endtask

  // The withdrawal of a domain arrives k cycles after a port's one-step slot
  // answered, for k around the cycle in which its flag is picked. Whatever k,
  // the Sync is either sent, one-step with its slot, or withdrawn and counted,
  // never both, and the shim never falls back, since a withdrawn Sync gets no
  // Follow_Up.
  task automatic test_onestep_cancel_pick();
    int p;
    one_step_setup();
    p = 6;
    for (int k = 0; k < 6; k++) begin
      int one[NP], two[NP];
      int withdrawn, fallbacks;
      wc_tx_req_t r;
      load_one_step_words(3, 16'(16'h0A00 + k));
      snapshot(3, one, two);
      withdrawn = cnt_discard[RSN_SYNC_TIMEOUT][MSG_SYNC];
      fallbacks = shim_fallbacks[p];
      r = one_step_req(NP'(1 << p), 3, 16'(16'h0A00 + k), 300);
      wait (!sync_busy);
      sync_busy = 1;
      @(negedge clk);
      sync_tx = r;
      `TB_MSG_OFFER(sync_tx_valid, sync_tx_ready)
      sync_refs[3].push_back(r.ref_id);
      sync_ref_cycles[3].push_back(cyc);
      repeat (k) @(negedge clk);
      r = '0;
      r.port_mask = MAX_PORTS'(1 << p);
      r.domain = DOMAIN_W'(3);
      r.kind = TXK_SYNC;
      r.cancel = 1;
      sync_tx = r;
      `TB_MSG_OFFER(sync_tx_valid, sync_tx_ready)
      sync_busy = 0;
      drain();
      expect_count($sformatf("k %0d: Syncs sent or withdrawn", k),
                   one_step_frames[p][3] - one[p] + two_step_frames[p][3] - two[p] +
                   cnt_discard[RSN_SYNC_TIMEOUT][MSG_SYNC] - withdrawn, 1);
      expect_count($sformatf("k %0d: two-step Syncs", k), two_step_frames[p][3] - two[p], 0);
      expect_count($sformatf("k %0d: shim fallbacks", k), shim_fallbacks[p] - fallbacks, 0);
    end
    check_slots_released();
    check_tx_counts();
    one_step_tshark();
  endtask

  // Requests of a kind the channel does not carry or for a port that is down, a Follow_Up
  // that waits behind a pending one when its port goes down, and a DESIRED_ROLE access
  // that reaches this unit
  task automatic test_refusals();
    wc_tx_req_t r;
    logic [7:0] value;
    int p;
    int handed_back;
    bit second_done;
    bit third_done;
    load_gm_fields();

    // port down
    set_port_up(4, 0);
    send_fup(4, 1, random_fup(16'h0100), 0);
    r = '0;
    r.port_mask = MAX_PORTS'(1) << 4;
    r.kind = TXK_PDELAY_RESP;
    r.ref_id = 16'h0D00;
    r.body = TX_BODY_W'(random_pdelay(16'h0D00));
    pdelay_request(r);
    wait_cycles(50);
    expect_count("Follow_Up for a port that is down", cnt_discard[RSN_LINK_DOWN][MSG_FOLLOW_UP],
                 1);
    expect_count("Pdelay_Resp for a port that is down",
                 cnt_discard[RSN_LINK_DOWN][MSG_PDELAY_RESP], 1);
    set_port_up(4, 1);

    // kinds the channels do not carry
    r = '0;
    r.port_mask = MAX_PORTS'(1) << 5;
    r.kind = TXK_ANNOUNCE;
    sync_request(r);
    r.kind = TXK_SYNC;
    pdelay_request(r);
    wait_cycles(50);
    expect_count("Announce on the Sync channel", cnt_discard[RSN_TYPE][MSG_ANNOUNCE], 1);
    expect_count("Sync on the Pdelay channel", cnt_discard[RSN_TYPE][MSG_SYNC], 1);

    // two Pdelay frames hold the port's slots, so the first Follow_Up stays
    // pending, the second waits behind it, and the third is handed back until
    // the port goes down, which drops the first two
    p = 6;
    send_sync(NP'(1 << p), 0, 16'h0E10);
    drain();
    ready_pct[p] = 0;
    send_pdelay(TXK_PDELAY_REQ, p, 16'h0E20, '0);
    send_pdelay(TXK_PDELAY_RESP, p, 16'h0E21, random_pdelay(16'h0E21));
    wait_cycles(40);
    send_fup(p, 0, random_fup(reported_seq[p][0]), 0);
    handed_back = sync_handed_back;
    second_done = 0;
    third_done = 0;
    fork
      begin
        send_fup(p, 0, random_fup(reported_seq[p][0]), 0);
        second_done = 1;
        send_fup(p, 0, random_fup(reported_seq[p][0]), 0);
        third_done = 1;
      end
    join_none
    wait_cycles(100);
    if (!second_done) fail("the second Follow_Up was not taken behind the pending one");
    if (third_done) fail("a Follow_Up was taken while two older ones waited");
    if (sync_handed_back == handed_back) fail("the third Follow_Up was never handed back");
    set_port_up(p, 0);
    // Polled: Verilator evaluates a wait on the locals of a task with forks
    // before the task has run and stops on them
    while (!third_done) @(posedge clk);
    wait_cycles(20);
    expect_count("Follow_Ups for a port that is down", cnt_discard[RSN_LINK_DOWN][MSG_FOLLOW_UP],
                 2);
    expect_count("Follow_Ups replaced", cnt_discard[RSN_REPLACED][MSG_FOLLOW_UP], 0);
    ready_pct[p] = 100;
    drain();
    set_port_up(p, 1);
    expect_count("Follow_Ups sent on port 6", frames_kind[p][TXK_FOLLOW_UP], 0);
    // the Pdelay_Resp, never offered, went with the link
    expect_count("Pdelay_Resps sent on port 6", frames_kind[p][TXK_PDELAY_RESP], 0);
    resp_bodies[p] = {};
    resp_refs[p]   = {};

    // DESIRED_ROLE belongs to the BMCA unit: read as zero, write ignored
    pdcfg_access(1, 3, 1, PDF_DESIRED_ROLE, 8'h02, value);
    pdcfg_access(0, 3, 1, PDF_DESIRED_ROLE, 0, value);
    expect_count("desired role read here", value, 0);
    check_tx_counts();
  endtask

  // Three Follow_Ups of one port and domain, requested while the first is
  // still pending behind a stalled MAC. The second is taken behind it, the
  // third is handed back until the first is built, a Follow_Up and a Sync of
  // other ports are taken meanwhile, and the three Follow_Ups of the port leave
  // in order with their own bodies. The third repeats the second's sequenceId,
  // which the guard still holds.
  task automatic test_fup_wait();
    int p;
    int waited;
    int handed_back;
    logic [15:0] seq_first;
    logic [15:0] seq_second;
    bit second_done;
    bit third_done;
    bit others_done[2];
    logic [15:0] want_seq[$];
    p = 5;
    load_gm_fields();
    send_sync(NP'(1 << p) | NP'(1 << 7), 0, 16'h0510);
    wait_reported(p, 0, 1);
    wait_reported(7, 0, 1);
    seq_first = reported_seq[p][0];
    send_sync(NP'(1 << p), 0, 16'h0511);
    wait_reported(p, 0, 2);
    seq_second = reported_seq[p][0];
    drain();
    order_log[p] = {};

    // Syncs of two other domains fill both slots
    ready_pct[p] = 0;
    send_sync(NP'(1 << p), 1, 16'h0512);
    send_sync(NP'(1 << p), 2, 16'h0513);
    wait_cycles(60);
    send_fup(p, 0, random_fup(seq_first), 1, 16'h0520);
    handed_back = sync_handed_back;
    second_done = 0;
    third_done = 0;
    fork
      begin
        send_fup(p, 0, random_fup(seq_second), 1, 16'h0521);
        second_done = 1;
      end
    join_none
    wait_cycles(50);
    if (!second_done) fail("the second Follow_Up was not taken behind the first");
    if (sync_handed_back != handed_back) fail("the second Follow_Up was handed back");
    fork
      begin
        send_fup(p, 0, random_fup(seq_second), 1, 16'h0523);
        third_done = 1;
      end
    join_none
    wait_cycles(200);
    if (frames_kind[p][TXK_FOLLOW_UP] != 0) fail("a Follow_Up left while the MAC was stalled");
    if (third_done) fail("the third Follow_Up was taken while two waited");
    if (sync_handed_back == handed_back) fail("the third Follow_Up was never handed back");

    // the channel stays free for other ports while the second is handed back
    others_done = '{0, 0};
    fork
      begin
        send_fup(7, 0, random_fup(reported_seq[7][0]), 1, 16'h0522);
        others_done[0] = 1;
      end
      begin
        send_sync(NP'(1 << 8), 3, 16'h0514);
        others_done[1] = 1;
      end
    join_none
    waited = 0;
    while (!(others_done[0] && others_done[1]) && waited < 200) begin
      @(posedge clk);
      waited++;
    end
    if (!others_done[0]) fail("a Follow_Up of port 7 was not taken while port 5 waited");
    if (!others_done[1]) fail("a Sync of port 8 was not taken while port 5 waited");
    if (third_done) fail("the third Follow_Up was taken while two waited");

    ready_pct[p] = 100;
    while (!(second_done && third_done)) @(posedge clk);
    drain();
    begin
      int want[$];
      want = {
        int'({3'(TXK_SYNC), 2'b00, 2'd1}),
        int'({3'(TXK_SYNC), 2'b00, 2'd2}),
        int'({3'(TXK_FOLLOW_UP), 2'b00, 2'd0}),
        int'({3'(TXK_FOLLOW_UP), 2'b00, 2'd0}),
        int'({3'(TXK_FOLLOW_UP), 2'b00, 2'd0})
      };
      if (order_log[p] != want) begin
        string s;
        s = "";
        for (int i = 0; i < order_log[p].size(); i++) s = {s, $sformatf(" %02x", order_log[p][i])};
        fail($sformatf("frame order on port %0d:%s", p, s));
      end
    end
    want_seq = {seq_first, seq_second, seq_second};
    if (fup_seq_log[p][0] != want_seq) begin
      fail($sformatf(
           "Follow_Up sequenceIds on port %0d: %p, expected %04x %04x %04x",
           p,
           fup_seq_log[p][0],
           seq_first,
           seq_second,
           seq_second
           ));
    end
    if (fup_bodies[p][0].size() != 0) fail("a Follow_Up body was not sent");
    if (fup_bodies[7][0].size() != 0) fail("the Follow_Up of port 7 was not sent");
    expect_count("Follow_Ups replaced", cnt_discard[RSN_REPLACED][MSG_FOLLOW_UP], 0);
    expect_count("refused Follow_Ups", irq_refused, 0);
    check_tx_counts();
  endtask

  // Announces held back by wc_bmca after a slave change. A request that waits
  // behind flag jobs and whose domain's hold rises before its pick is handed
  // back with retry and builds no frame. A Signaling of that domain and an
  // Announce picked before the hold are built.
  task automatic fill_builder();
    for (int d = 0; d < ND; d++) send_sync({NP{1'b1}}, d, 16'($urandom));
  endtask

  // Offer while the builder is busy and a job waits, so no pick can follow in
  // the next cycle; the hold of the domain rises at the negedge after that.
  task automatic bmca_offer_held(input wc_tx_req_t r, input bit raise_hold, output bit picked,
                                 output bit handed_back);
    int n;
    n = 0;
    while (!(dut.u_pending.job_valid && !dut.u_pending.job_ready) && n < 2000) begin
      @(negedge clk);
      n++;
    end
    if (n >= 2000) fail("the builder was never busy with a job waiting");
    bmca_tx = r;
    bmca_tx_valid = 1;
    @(negedge clk);
    picked = dut.u_pending.bmca_picked;
    if (bmca_tx_ready) fail("request answered in its first cycle behind a busy builder");
    if (raise_hold) bmca_tx_hold[r.domain] = 1;
    handed_back = 0;
    n = 0;
    forever begin
      #0.5;
      if (bmca_tx_ready) begin
        handed_back = bmca_tx_retry;
        break;
      end
      @(negedge clk);
      if (++n > 20000) begin
        fail("BMCA request never answered");
        break;
      end
    end
    @(negedge clk);
    bmca_tx_valid = 0;
  endtask

  task automatic test_bmca_hold();
    wc_tx_req_t r;
    wc_tx_body_announce_t body;
    bit picked, handed_back;
    int p, frames_before;
    p = 4;
    load_gm_fields();
    set_path(0, 1'b1, 2);
    for (int q = 0; q < NP; q++) ready_pct[q] = 60;

    // Announce kept from its pick by Syncs, then its domain holds
    body = random_announce();
    r = '0;
    r.port_mask = MAX_PORTS'(1) << p;
    r.domain = DOMAIN_W'(0);
    r.kind = TXK_ANNOUNCE;
    r.ref_id = 16'h0501;
    r.body = TX_BODY_W'(body);
    fill_builder();
    frames_before = frames_kind[p][TXK_ANNOUNCE];
    bmca_offer_held(r, 1, picked, handed_back);
    if (picked) fail("the Announce was picked before its hold rose");
    if (!handed_back) fail("an Announce of a holding domain was not handed back with retry");
    drain(40000);
    if (frames_kind[p][TXK_ANNOUNCE] != frames_before)
      fail("a frame was built from an Announce handed back for its hold");

    // A Signaling of the holding domain goes out
    r.kind = TXK_SIGNALING;
    r.ref_id = 16'h0502;
    r.body = '0;
    bmca_frames[p].push_back(model_bmca_frame(TXK_SIGNALING, p, 0, 16'h0502, body));
    fill_builder();
    bmca_offer_held(r, 1, picked, handed_back);
    if (handed_back) fail("a Signaling was handed back for the hold of its domain");
    drain(40000);

    // An Announce of another domain is not held by domain 0
    r.kind = TXK_ANNOUNCE;
    r.domain = DOMAIN_W'(1);
    r.ref_id = 16'h0503;
    r.body = TX_BODY_W'(body);
    bmca_frames[p].push_back(model_bmca_frame(TXK_ANNOUNCE, p, 1, 16'h0503, body));
    fill_builder();
    bmca_offer_held(r, 0, picked, handed_back);
    if (handed_back) fail("an Announce was handed back for the hold of another domain");
    drain(40000);
    bmca_tx_hold[0] = 0;

    // Announce picked before the hold rises is built as requested
    r.domain = DOMAIN_W'(0);
    r.ref_id = 16'h0504;
    bmca_frames[p].push_back(model_bmca_frame(TXK_ANNOUNCE, p, 0, 16'h0504, body));
    wait_cycles(50);
    @(negedge clk);
    bmca_tx = r;
    bmca_tx_valid = 1;
    begin
      int n;
      n = 0;
      while (!dut.u_pending.bmca_picked && !bmca_tx_ready && n < 2000) begin
        @(negedge clk);
        n++;
      end
      if (!dut.u_pending.bmca_picked) fail("an Announce with an idle builder was not picked");
      bmca_tx_hold[0] = 1;
      handed_back = 0;
      n = 0;
      forever begin
        #0.5;
        if (bmca_tx_ready) begin
          handed_back = bmca_tx_retry;
          break;
        end
        @(negedge clk);
        if (++n > 20000) begin
          fail("picked Announce never done");
          break;
        end
      end
      @(negedge clk);
      bmca_tx_valid = 0;
    end
    if (handed_back) fail("a picked Announce was handed back");
    drain(40000);
    bmca_tx_hold[0] = 0;

    for (int q = 0; q < NP; q++) begin
      if (bmca_frames[q].size() != 0)
        fail($sformatf("port %0d: %0d requested frames not sent", q, bmca_frames[q].size()));
    end
    expect_count("Announce and Signaling frames sent", bmca_sent, 3);
    check_tx_counts();
  endtask

  // An Announce in a slot keeps its path, so pt_busy covers it to tlast
  always @(posedge clk) begin
    for (int p = 0; p < NP; p++) begin
      if (rst_n && m_axis_tvalid[p] && m_axis_tuser[p][7:5] == TXK_ANNOUNCE &&
          !pt_busy[m_axis_tuser[p][4:3]]) begin
        fail($sformatf("port %0d: Announce streamed while pt_busy is low", p));
      end
    end
  end

  // ------------------------------------------------------------------
  // Pending Syncs replaced by a newer Sync request
  // ------------------------------------------------------------------
  typedef struct {
    longint cycle;
    logic [NP-1:0] ports;
  } replace_t;
  replace_t replace_log[$];
  longint last_sync_take = -1;

  always @(posedge clk) begin
    if (rst_n && sync_replace_valid) begin
      replace_log.push_back('{cyc, sync_replace_ports});
      if (sync_replace_ports == '0) fail("replacement reported for no port");
    end
    if (rst_n && sync_tx_valid && sync_tx_ready) last_sync_take = cyc;
  end

  // Exactly one replacement logged since entry first, with the given ports
  task automatic one_replacement(input string what, input int first, input logic [NP-1:0] want,
                                 output longint at);
    at = -1;
    if (replace_log.size() - first != 1) begin
      fail($sformatf("%s: %0d replacements reported, expected 1", what,
                     replace_log.size() - first));
    end else begin
      at = replace_log[first].cycle;
      if (replace_log[first].ports != want) begin
        fail($sformatf("%s: ports %b replaced, expected %b", what, replace_log[first].ports, want));
      end
    end
  endtask

  function automatic bit reported_ref(input int p, input int dom, input logic [15:0] ref_id);
    foreach (sync_rpt_refs[p][dom][i]) if (sync_rpt_refs[p][dom][i] == ref_id) return 1;
    return 0;
  endfunction

  // Ports 2 and 5 hold Sync X in their MACs, so Y waits there as a pending
  // flag. Z replaces Y on exactly those ports in the cycle it is taken, a
  // cancel of Z and requests that find no flag report nothing, and a one-step
  // request reports its replacements when its loads start.
  task automatic test_sync_replace();
    logic [NP-1:0] mask;
    logic [NP-1:0] held;
    logic [15:0] sync_x, sync_y, sync_z;
    int first;
    longint at;
    wc_tx_req_t one_step;
    int reports_8;
    mask = NP'(10'h1FF);
    held = NP'((1 << 2) | (1 << 5));
    load_gm_fields();
    for (int round = 0; round < 2; round++) begin
      int dom;
      dom = 1 + round;
      sync_x = 16'(16'h3100 + 16 * round);
      sync_y = sync_x + 16'd1;
      sync_z = sync_x + 16'd2;
      ready_pct[2] = 0;
      ready_pct[5] = 0;

      // X leaves every port but waits in the MACs of ports 2 and 5
      first = replace_log.size();
      send_sync(mask, dom, sync_x);
      wait_cycles(300);
      expect_count("replacements by X", replace_log.size() - first, 0);

      // Y finds no pending flag and waits on ports 2 and 5
      first = replace_log.size();
      send_sync(mask, dom, sync_y);
      wait_cycles(300);
      expect_count("replacements by Y", replace_log.size() - first, 0);

      // Z replaces Y on ports 2 and 5 as it is taken
      first = replace_log.size();
      send_sync(mask, dom, sync_z);
      one_replacement("Z", first, held, at);
      if (at >= 0 && at != last_sync_take) begin
        fail($sformatf("Z's replacement at cycle %0d, taken at %0d", at, last_sync_take));
      end
      wait_cycles(300);

      // a cancel of Z reports nothing
      first = replace_log.size();
      cancel_sync(held, dom);
      wait_cycles(50);
      expect_count("replacements by a cancel", replace_log.size() - first, 0);
      ready_pct[2] = 100;
      ready_pct[5] = 100;
      drain();
      foreach (held[p]) begin
        if (!held[p]) continue;
        if (!reported_ref(p, dom, sync_x)) fail($sformatf("port %0d: X was not sent", p));
        if (reported_ref(p, dom, sync_y)) fail($sformatf("port %0d: replaced Y was sent", p));
        if (reported_ref(p, dom, sync_z)) fail($sformatf("port %0d: withdrawn Z was sent", p));
      end
    end

    // A one-step request replaces Y on ports 2 and 5 of its mask when its
    // loads start, and port 7, with no flag, is loaded too. X has left every
    // port and its reports are held, so Y waits on ports 2, 5 and 8, and
    // port 8, outside the mask, keeps its Y.
    regs.one_step_enable = NP'((1 << 2) | (1 << 5) | (1 << 7));
    sync_x = 16'h3180;
    sync_y = 16'h3181;
    sync_z = 16'h3182;
    rpt_ready_pct = 0;
    reports_8 = sync_rpt_refs[8][3].size();
    begin
      logic [15:0] seq_before[NP];
      int n;
      for (int p = 0; p < NP; p++) seq_before[p] = sync_seq[p][3];
      send_sync(mask, 3, sync_x);
      n = 0;
      while ((sync_seq[2][3] == seq_before[2] || sync_seq[5][3] == seq_before[5] ||
              sync_seq[7][3] == seq_before[7] || sync_seq[8][3] == seq_before[8]) &&
             n < 5000) begin
        @(posedge clk);
        n++;
      end
      if (n >= 5000) fail("X did not leave ports 2, 5, 7 and 8");
    end
    first = replace_log.size();
    send_sync(held | NP'(1 << 8), 3, sync_y);
    wait_cycles(50);
    expect_count("replacements by Y behind reports", replace_log.size() - first, 0);
    load_one_step_words(3, sync_z);
    first = replace_log.size();
    one_step = one_step_req(held | NP'(1 << 7), 3, sync_z, 300);
    one_step_request(one_step);
    one_replacement("one-step Z", first, held, at);
    if (at >= 0) begin
      longint loads;
      loads = -1;
      for (int p = 0; p < NP; p++) begin
        if (load_rise[p] >= 0 && (loads < 0 || load_rise[p] < loads)) loads = load_rise[p];
      end
      $display("one-step replacement at cycle %0d: offered %0d, loads %0d, taken %0d", at,
               os_offered_cycle, loads, os_taken_cycle);
      if (at < os_offered_cycle || loads < 0 || at >= loads || at >= os_taken_cycle) begin
        fail($sformatf("one-step replacement at cycle %0d: offered %0d, loads %0d, taken %0d", at,
                       os_offered_cycle, loads, os_taken_cycle));
      end
    end
    rpt_ready_pct = 80;
    drain();
    foreach (held[p]) begin
      if (held[p] && reported_ref(p, 3, sync_y)) fail($sformatf("port %0d: replaced Y was sent", p));
    end
    // the flag outside the mask still leaves
    if (sync_rpt_refs[8][3].size() - reports_8 != 2) begin
      fail($sformatf("port 8: %0d Syncs of domain 3 sent, expected X and the flag outside the mask",
                     sync_rpt_refs[8][3].size() - reports_8));
    end
    check_tx_counts();
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "frames";
    verbose = $test$plusargs("verbose");
    reset_dut();
    case (test_name)
      "frames": test_frames();
      "order": test_order();
      "dr1": test_dr1();
      "link_down": test_link_down();
      "records": test_records();
      "guard": test_guard();
      "match": test_match();
      "timers": test_timers();
      "timer_grid": test_timer_grid();
      "latency": test_latency();
      "bmca": test_bmca();
      "bmca_stall": test_bmca_stall();
      "stream": test_stream();
      "bmca_load": test_bmca_load();
      "onestep": test_onestep();
      "onestep_refuse": test_onestep_refuse();
      "onestep_flush": test_onestep_flush();
      "onestep_clear": test_onestep_clear();
      "onestep_fallback": test_onestep_fallback();
      "onestep_held": test_onestep_held();
      "onestep_mode": test_onestep_mode();
      "onestep_bad": test_onestep_bad();
      "onestep_role": test_onestep_role();
      "refusals": test_refusals();
      "sync_overlap": test_sync_overlap();
      "sync_report_hold": test_sync_report_hold();
      "sync_replace": test_sync_replace();
      "onestep_leave": test_onestep_leave();
      "onestep_cancel_pick": test_onestep_cancel_pick();
      "fup_wait": test_fup_wait();
      "bmca_hold": test_bmca_hold();
      default: request_race_test(test_name);
    endcase
    wait_cycles(20);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

  // ------------------------------------------------------------------
  // Request and slot races of the Sync and Follow_Up requests
  // ------------------------------------------------------------------
  // The testbench takes Sync reports as wc_sync does. A two-step report takes
  // one of three job slots, and the slot stays busy until its Follow_Up is taken
  // on sync_tx, so with every slot busy such a report is not taken.
  localparam int SYNC_JOB_SLOTS = 3;
  bit job_model = 0;
  int jobs_busy = 0;

  typedef struct {
    int port;
    int domain;
    logic [15:0] sequence_id;
  } job_fup_t;
  job_fup_t job_fups[$];
  int job_fups_sent = 0;

  always @(negedge clk) begin
    #0.2;
    if (job_model && jobs_busy >= SYNC_JOB_SLOTS && sync_rpt_valid && rpt.two_step &&
        !rpt.dropped) begin
      sync_rpt_ready = 0;
    end
  end

  always @(posedge clk) begin
    if (rst_n && job_model && sync_rpt_valid && sync_rpt_ready && rpt.kind == TXK_SYNC &&
        rpt.two_step && !rpt.dropped) begin
      jobs_busy++;
      job_fups.push_back('{int'(rpt.port), int'(rpt.domain), rpt.sequence_id});
    end
  end

  // The Follow_Ups of the jobs, each freeing its slot when taken
  task automatic send_job_fups();
    while (job_model || job_fups.size() != 0) begin
      if (job_fups.size() != 0) begin
        job_fup_t job_fup;
        job_fup = job_fups.pop_front();
        send_fup(job_fup.port, job_fup.domain, random_fup(job_fup.sequence_id));
        jobs_busy--;
        job_fups_sent++;
      end else begin
        @(posedge clk);
      end
    end
  endtask

  // Four Follow_Ups of port 5 and domain 0. The first is sent and its report
  // comes back late, the second waits for the first's record, the third waits
  // behind the second, and the fourth, which repeats the third's sequenceId,
  // is handed back. Syncs on ports 0 to 3 report meanwhile and fill the job
  // slots, whose Follow_Ups take the channel between the offers of the fourth,
  // as at wc_sync. With the MAC taking every frame, the fourth request must
  // still be taken.
  localparam int FUP_REPORT_WAIT_BOUND = 2000;

  task automatic test_fup_report_wait();
    int p;
    int waited;
    int handed_back;
    logic [15:0] seq_a, seq_b, seq_c;
    bit fourth_done;
    bit jobs_done;
    p = 5;
    load_gm_fields();
    send_sync(NP'(1 << p), 0, 16'h0530);
    wait_reported(p, 0, 1);
    seq_a = reported_seq[p][0];
    send_sync(NP'(1 << p), 0, 16'h0531);
    wait_reported(p, 0, 2);
    seq_b = reported_seq[p][0];
    drain();

    // Sync C leaves ahead of the first Follow_Up, whose report alone is late
    fork
      send_sync(NP'(1 << p), 0, 16'h0532);
      begin
        wait (m_axis_tvalid[p] === 1'b1);
        send_fup(p, 0, random_fup(seq_a), 1, 16'h0540);
      end
      begin
        wait (frames_kind[p][TXK_SYNC] == 3);
        rpt_min[p] = 600;
        rpt_max[p] = 600;
        wait (frames_kind[p][TXK_FOLLOW_UP] == 1);
        rpt_min[p] = 5;
        rpt_max[p] = 40;
      end
    join
    wait_reported(p, 0, 3);
    seq_c = reported_seq[p][0];
    expect_count("Follow_Ups sent before the wait", frames_kind[p][TXK_FOLLOW_UP], 1);
    handed_back = sync_handed_back;
    send_fup(p, 0, random_fup(seq_b), 1, 16'h0541);
    send_fup(p, 0, random_fup(seq_c), 1, 16'h0542);
    if (sync_handed_back != handed_back) fail("the second or third Follow_Up was handed back");

    // reports of Syncs on other ports arrive while the fourth request waits
    for (int q = 0; q < 4; q++) begin
      rpt_min[q] = 100;
      rpt_max[q] = 150;
    end
    send_sync(NP'(10'h00F), 1, 16'h0550);
    jobs_busy = 1;
    job_model = 1;
    fourth_done = 0;
    jobs_done = 0;
    fork
      begin
        send_fup(p, 0, random_fup(seq_c), 1, 16'h0543);
        jobs_busy--;
        fourth_done = 1;
      end
      begin
        send_job_fups();
        jobs_done = 1;
      end
    join_none
    waited = 0;
    while (!fourth_done && waited < FUP_REPORT_WAIT_BOUND) begin
      @(posedge clk);
      waited++;
    end
    if (!fourth_done) begin
      fail($sformatf("fourth Follow_Up not taken after %0d cycles, %0d job slots busy",
                     FUP_REPORT_WAIT_BOUND, jobs_busy));
    end

    // let the reports through, so the rest of the run still drains
    job_model = 0;
    while (!fourth_done) @(posedge clk);
    while (!jobs_done) @(posedge clk);
    for (int q = 0; q < 4; q++) begin
      rpt_min[q] = 5;
      rpt_max[q] = 40;
    end
    drain();
    if (sync_handed_back == handed_back) fail("the fourth Follow_Up was never handed back");
    if (job_fups_sent == 0) fail("no Follow_Up of ports 0 to 3 was sent");
    if (fup_bodies[p][0].size() != 0) fail("a Follow_Up body was not sent");
    for (int q = 0; q < 4; q++) begin
      if (fup_bodies[q][1].size() != 0) fail($sformatf("a Follow_Up of port %0d was not sent", q));
    end
    expect_count("refused Follow_Ups", irq_refused, 0);
    check_tx_counts();
  endtask

  // Port 4 holds Syncs of domains 1 and 2 behind a stalled MAC and leaves the
  // master role of domain 2 while its Sync discard event is still held, since
  // no count is taken. The role returns before that event is counted. The Sync
  // of domain 2 was pending when the port left, so it must never be sent and is
  // counted as replaced.
  task automatic role_leave_test(input wc_role_e role, input int off_cycles,
                                 input int settle_cycles, input logic [15:0] seq_base,
                                 input string what);
    int p;
    int replaced;
    int one[NP], two[NP];
    p = 4;
    stall_port(p);
    replaced = cnt_discard[RSN_REPLACED][MSG_SYNC];
    cnt_ready_pct = 0;
    send_sync(NP'(1 << p), 2, seq_base);
    send_sync(NP'(1 << p), 1, seq_base + 16'd1);
    send_sync(NP'(1 << p), 1, seq_base + 16'd2);
    // the first replacement fills the counter output, the second stays held
    send_sync(NP'(1 << p), 1, seq_base + 16'd3);
    wait_cycles(10);
    snapshot(2, one, two);
    port_role[2][p] = role;
    wait_cycles(off_cycles);
    port_role[2][p] = ROLE_MASTER;
    wait_cycles(settle_cycles);
    cnt_ready_pct = 80;
    ready_pct[p] = 100;
    drain();
    expect_count($sformatf("Syncs of domain 2 sent on port 4 after %s", what),
                 one_step_frames[p][2] - one[p] + two_step_frames[p][2] - two[p], 0);
    expect_count("Syncs counted as replaced", cnt_discard[RSN_REPLACED][MSG_SYNC] - replaced, 3);
    check_tx_counts();
  endtask

  task automatic test_role_return();
    role_leave_test(ROLE_PASSIVE, 30, 10, 16'h0B00, "it left the master role");
  endtask

  // The role of domain 2 turns back to master in the cycle after the port left
  // it. One non-master cycle is enough to withdraw the Sync.
  task automatic test_role_blip();
    role_leave_test(ROLE_SLAVE, 1, 30, 16'h0B10, "a one-cycle leave");
  endtask

  // Port 6 holds Syncs of domains 1 and 2 behind a stalled MAC, with counting
  // held, and leaves the master role of both in one cycle. Domain 1 returns to
  // master while both withdrawals wait. Neither Sync may be sent and both are
  // counted as replaced. A later Sync of domain 1 sets a fresh flag and is sent.
  task automatic test_role_pair();
    int p;
    int replaced;
    int one1[NP], two1[NP], one2[NP], two2[NP];
    p = 6;
    stall_port(p);
    replaced = cnt_discard[RSN_REPLACED][MSG_SYNC];
    cnt_ready_pct = 0;
    send_sync(NP'(1 << p), 1, 16'h0B20);
    send_sync(NP'(1 << p), 2, 16'h0B21);
    send_sync(NP'(1 << p), 2, 16'h0B22);
    // the second replacement holds the port's discard event, so both
    // withdrawals wait
    send_sync(NP'(1 << p), 2, 16'h0B23);
    wait_cycles(10);
    snapshot(1, one1, two1);
    snapshot(2, one2, two2);
    port_role[1][p] = ROLE_PASSIVE;
    port_role[2][p] = ROLE_PASSIVE;
    wait_cycles(5);
    port_role[1][p] = ROLE_MASTER;
    wait_cycles(30);
    cnt_ready_pct = 80;
    ready_pct[p] = 100;
    drain();
    expect_count("Syncs of domain 1 sent on port 6 after it left the master role",
                 one_step_frames[p][1] - one1[p] + two_step_frames[p][1] - two1[p], 0);
    expect_count("Syncs of domain 2 sent on port 6 after it left the master role",
                 one_step_frames[p][2] - one2[p] + two_step_frames[p][2] - two2[p], 0);
    expect_count("Syncs counted as replaced", cnt_discard[RSN_REPLACED][MSG_SYNC] - replaced, 4);

    // the port is master of domain 1 again, so a new Sync leaves
    snapshot(1, one1, two1);
    send_sync(NP'(1 << p), 1, 16'h0B24);
    drain();
    expect_count("Syncs of domain 1 sent on port 6 after the return",
                 one_step_frames[p][1] - one1[p] + two_step_frames[p][1] - two1[p], 1);
    port_role[2][p] = ROLE_MASTER;
    check_tx_counts();
  endtask


  // Follow_Ups of one port and domain queue two deep behind a stalled MAC. In
  // each round the first is pending and the second is taken behind it at its
  // first offer, and in the last round a third, which repeats the second's
  // sequenceId, is handed back until the first is built. Every Follow_Up leaves
  // in order with its own body. Each round moves the older body to the other
  // context word, so both words serve as the first place. A port that goes
  // down drops both waiting Follow_Ups, and the next one carries its own body.
  localparam int FUP_QUEUE_ROUNDS = 3;

  task automatic fup_queue_stall(input int p);
    ready_pct[p] = 0;
    send_sync(NP'(1 << p), 0, 16'($urandom));
    send_sync(NP'(1 << p), 1, 16'($urandom));
    wait_cycles(60);
  endtask

  task automatic test_fup_queue();
    int p;
    int dom;
    int handed_back;
    int sent_before;
    logic [15:0] seq_a, seq_b, seq_c;
    logic [15:0] want_seq[$];
    bit second_done;
    bit third_done;
    p = 3;
    dom = 2;
    load_gm_fields();
    send_sync(NP'(1 << p), dom, 16'h0610);
    wait_reported(p, dom, 1);
    seq_a = reported_seq[p][dom];
    send_sync(NP'(1 << p), dom, 16'h0611);
    wait_reported(p, dom, 2);
    seq_b = reported_seq[p][dom];
    drain();

    for (int round = 0; round < FUP_QUEUE_ROUNDS; round++) begin
      bit last;
      last = round == FUP_QUEUE_ROUNDS - 1;
      order_log[p] = {};
      fup_seq_log[p][dom] = {};
      fup_queue_stall(p);
      handed_back = sync_handed_back;
      send_fup(p, dom, random_fup(seq_a), 1, 16'h0620 + 16'(round));
      second_done = 0;
      third_done = 0;
      fork
        begin
          send_fup(p, dom, random_fup(seq_b), 1, 16'h0630 + 16'(round));
          second_done = 1;
        end
      join_none
      wait_cycles(50);
      if (!second_done) fail($sformatf("round %0d: second Follow_Up not taken behind the first",
                                       round));
      if (sync_handed_back != handed_back) begin
        fail($sformatf("round %0d: a Follow_Up was handed back with a place free", round));
      end
      if (last) begin
        fork
          begin
            send_fup(p, dom, random_fup(seq_b), 1, 16'h0640);
            third_done = 1;
          end
        join_none
        wait_cycles(200);
        if (third_done) fail("a third Follow_Up was taken while two waited");
        if (sync_handed_back == handed_back) fail("the third Follow_Up was never handed back");
      end
      if (order_log[p].size() != 0) begin
        fail($sformatf("round %0d: a frame left while the MAC was stalled", round));
      end

      ready_pct[p] = 100;
      while (!(second_done && (third_done || !last))) @(posedge clk);
      drain();
      begin
        int want[$];
        logic [15:0] want_seq[$];
        want = {int'({3'(TXK_SYNC), 2'b00, 2'd0}), int'({3'(TXK_SYNC), 2'b00, 2'd1})};
        want_seq = {seq_a, seq_b};
        if (last) want_seq.push_back(seq_b);
        foreach (want_seq[i]) want.push_back(int'({3'(TXK_FOLLOW_UP), 2'b00, 2'(dom)}));
        if (order_log[p] != want) begin
          string text;
          text = "";
          foreach (order_log[p][i]) text = {text, $sformatf(" %02x", order_log[p][i])};
          fail($sformatf("round %0d: frame order on port %0d:%s", round, p, text));
        end
        if (fup_seq_log[p][dom] != want_seq) begin
          fail($sformatf("round %0d: Follow_Up sequenceIds %p, expected %p", round,
                         fup_seq_log[p][dom], want_seq));
        end
      end
      if (fup_bodies[p][dom].size() != 0) fail($sformatf("round %0d: a body was not sent", round));
    end

    // port down with a pending and a waiting Follow_Up
    sent_before = frames_kind[p][TXK_FOLLOW_UP];
    fup_queue_stall(p);
    send_fup(p, dom, random_fup(seq_a), 0);
    second_done = 0;
    fork
      begin
        send_fup(p, dom, random_fup(seq_b), 0);
        second_done = 1;
      end
    join_none
    wait_cycles(50);
    if (!second_done) fail("second Follow_Up not taken before the port went down");
    set_port_up(p, 0);
    ready_pct[p] = 100;
    while (!second_done) @(posedge clk);
    wait_cycles(20);
    drain();
    set_port_up(p, 1);
    wait_cycles(20);
    expect_count("Follow_Ups sent across the link down", frames_kind[p][TXK_FOLLOW_UP],
                 sent_before);

    send_sync(NP'(1 << p), dom, 16'h0612);
    wait_reported(p, dom, reported_count[p][dom] + 1);
    seq_c = reported_seq[p][dom];
    drain();
    fup_seq_log[p][dom] = {};
    send_fup(p, dom, random_fup(seq_c), 1, 16'h0650);
    drain();
    want_seq = {seq_c};
    if (fup_seq_log[p][dom] != want_seq) begin
      fail($sformatf("Follow_Ups after the link down: %p, expected %04x", fup_seq_log[p][dom],
                     seq_c));
    end
    if (fup_bodies[p][dom].size() != 0) fail("the Follow_Up after the link down was not sent");
    expect_count("Follow_Ups replaced", cnt_discard[RSN_REPLACED][MSG_FOLLOW_UP], 0);
    expect_count("refused Follow_Ups", irq_refused, 0);
    check_tx_counts();
  endtask

  // Two Follow_Ups of one port and domain with different TLV fields wait
  // behind a stalled MAC, while domain word 0 and the relay banks of the
  // domain are rewritten between and after the takes. Each leaves with the
  // fields of its own request. The second round finds the places swapped.
  localparam int FUP_TLV_ROUNDS = 2;

  function automatic logic [143:0] tlv_on_wire(input logic [143:0] fields);
    return {fields[15:0], fields[111:16], fields[143:112]};
  endfunction

  task automatic test_fup_tlv();
    int p;
    int dom;
    logic [15:0] seq[2];
    wc_tx_body_fup_t body[2];
    logic [143:0] bank_fields[2][RELAY_BANKS];
    logic [143:0] word_fields[2];
    bit second_done;
    p = 2;
    dom = 1;
    load_gm_fields();
    for (int i = 0; i < 2; i++) begin
      send_sync(NP'(1 << p), dom, 16'h0710 + 16'(i));
      wait_reported(p, dom, i + 1);
      seq[i] = reported_seq[p][dom];
    end
    drain();

    for (int round = 0; round < FUP_TLV_ROUNDS; round++) begin
      fup_tlv_log[p][dom] = {};
      for (int i = 0; i < 2; i++) begin
        body[i] = random_fup(seq[i]);
        body[i].tlv[15:0] = 16'h1111 * 16'(i + 1);
      end

      // the second request goes behind the first, which waits for the MAC
      // behind Syncs of the other domains
      ready_pct[p] = 0;
      send_sync(NP'(1 << p), 0, 16'h0720 + 16'(round));
      send_sync(NP'(1 << p), 2, 16'h0728 + 16'(round));
      wait_cycles(60);
      send_fup(p, dom, body[0], 1, 16'h0730 + 16'(round));
      load_gm_fields();
      word_fields[0] = gm_fields[dom];
      rewrite_relay_banks(dom, bank_fields[0]);
      second_done = 0;
      fork
        begin
          send_fup(p, dom, body[1], 1, 16'h0740 + 16'(round));
          second_done = 1;
        end
      join_none
      wait_cycles(50);
      if (!second_done) fail($sformatf("round %0d: second Follow_Up not taken", round));
      load_gm_fields();
      word_fields[1] = gm_fields[dom];
      rewrite_relay_banks(dom, bank_fields[1]);
      if (fup_tlv_log[p][dom].size() != 0) fail($sformatf("round %0d: a Follow_Up left early",
                                                          round));
      ready_pct[p] = 100;
      while (!second_done) @(posedge clk);
      drain();

      if (fup_tlv_log[p][dom].size() != 2) begin
        fail($sformatf("round %0d: %0d Follow_Ups sent, expected 2", round,
                       fup_tlv_log[p][dom].size()));
      end else begin
        for (int i = 0; i < 2; i++) begin
          logic [143:0] got;
          got = fup_tlv_log[p][dom][i];
          if (got != tlv_on_wire(body[i].tlv)) begin
            fail($sformatf("round %0d: Follow_Up %0d: TLV fields %036x, expected %036x", round,
                           i, got, tlv_on_wire(body[i].tlv)));
          end
          for (int k = 0; k < 2; k++) begin
            if (got == tlv_on_wire(word_fields[k])) begin
              fail($sformatf("round %0d: Follow_Up %0d carries the TLV fields of domain word 0",
                             round, i));
            end
            for (int b = 0; b < RELAY_BANKS; b++) begin
              if (got == tlv_on_wire(bank_fields[k][b])) begin
                fail($sformatf("round %0d: Follow_Up %0d carries the TLV fields of bank %0d",
                               round, i, b));
              end
            end
          end
        end
      end
      if (fup_bodies[p][dom].size() != 0) begin
        fail($sformatf("round %0d: a Follow_Up body was not sent", round));
      end
    end
    expect_count("Follow_Ups handed back", sync_handed_back, 0);
    expect_count("refused Follow_Ups", irq_refused, 0);
    check_tx_counts();
  endtask

  // ------------------------------------------------------------------
  // Room for the Follow_Ups of a port and domain
  // ------------------------------------------------------------------
  // fup_owed changes at a rising edge, as from a flop of wc_sync. With the
  // model on it counts, per port and domain, the two-step Sync reports taken
  // whose Follow_Up request has not been taken yet, saturating at 2. Otherwise
  // it follows owed_set, which the tests write.
  bit owed_model = 0;
  int owed_count[NP][ND];
  bit [1:0] owed_set[NP][ND];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int p = 0; p < NP; p++) for (int d = 0; d < ND; d++) owed_count[p][d] = 0;
    end else if (owed_model) begin
      if (sync_rpt_valid && sync_rpt_ready && rpt.kind == TXK_SYNC && rpt.two_step &&
          !rpt.dropped) begin
        owed_count[int'(rpt.port)][int'(rpt.domain)]++;
      end
      if (sync_tx_valid && sync_tx_ready && !sync_tx_retry && sync_tx.kind == TXK_FOLLOW_UP) begin
        int p;
        p = 0;
        while (p < NP - 1 && !sync_tx.port_mask[p]) p++;
        if (owed_count[p][int'(sync_tx.domain)] > 0) owed_count[p][int'(sync_tx.domain)]--;
      end
    end
    for (int p = 0; p < NP; p++) begin
      for (int d = 0; d < ND; d++) begin
        fup_owed[p][d] <= owed_model ? 2'((owed_count[p][d] > 2) ? 2 : owed_count[p][d]) :
            owed_set[p][d];
      end
    end
  end

  task automatic hold_completion(input int p, input wc_tx_kind_e kind, input int dom);
    hold_kind[p]   = int'(kind);
    hold_domain[p] = dom;
  endtask

  // Put back just after a rising edge, once the completion driven before it
  // has been consumed
  task automatic release_completion(input int p);
    cpl_item_t item;
    if (held_cpl[p].size() == 0) begin
      fail($sformatf("port %0d: no completion held", p));
      return;
    end
    item = held_cpl[p].pop_front();
    @(posedge clk);
    #0.2;
    item.due = cyc;
    cpl_q[p].push_front(item);
  endtask

  // Syncs A, B and C of port 4, domain 1 are sent and reported, and the MAC
  // holds the completion of A's Follow_Up. B's Follow_Up waits pending behind
  // that record and C's in the queued place. Sync D must then wait: it may
  // leave once B's Follow_Up is built, which frees the pending place. Every
  // Follow_Up then goes out in order, none handed back or refused.
  localparam int LATE_CPL_HOLD = 1000;

  task automatic test_fup_late_cpl();
    int p;
    int dom;
    int sent;
    bit last_done;
    logic [15:0] seq[4];
    logic [15:0] want_seq[$];
    p = 4;
    dom = 1;
    load_gm_fields();
    owed_model = 1;

    // A and its Follow_Up, whose completion stays at the MAC
    send_sync(NP'(1 << p), dom, 16'h0910);
    wait_reported(p, dom, 1);
    seq[0] = reported_seq[p][dom];
    hold_completion(p, TXK_FOLLOW_UP, dom);
    send_fup(p, dom, random_fup(seq[0]), 1, 16'h0920);
    while (frames_kind[p][TXK_FOLLOW_UP] == 0) @(posedge clk);
    order_log[p] = {};

    // B's Follow_Up goes pending, C's into the queued place
    for (int i = 1; i < 3; i++) begin
      send_sync(NP'(1 << p), dom, 16'h0910 + 16'(i));
      wait_reported(p, dom, i + 1);
      seq[i] = reported_seq[p][dom];
      send_fup(p, dom, random_fup(seq[i]), 1, 16'h0920 + 16'(i));
    end
    if (sync_handed_back != 0) fail("the Follow_Up of B or C was handed back");

    // D, whose Follow_Up is requested once it is reported, as wc_sync does
    sent = two_step_frames[p][dom];
    last_done = 0;
    fork
      begin
        wait_reported(p, dom, 4, LATE_CPL_HOLD + 20000);
        seq[3] = reported_seq[p][dom];
        send_fup(p, dom, random_fup(seq[3]), 1, 16'h0923);
        last_done = 1;
      end
    join_none
    send_sync(NP'(1 << p), dom, 16'h0913);
    wait_cycles(LATE_CPL_HOLD);
    if (two_step_frames[p][dom] != sent) fail("Sync D sent while the Follow_Ups of B and C waited");
    if (frames_kind[p][TXK_FOLLOW_UP] != 1) fail("a Follow_Up left while A's completion was held");
    if (sync_handed_back != 0) fail("a Follow_Up was handed back while A's completion was held");

    release_completion(p);
    while (!last_done) @(posedge clk);
    drain();

    // B's Follow_Up, then D's Sync and C's Follow_Up in either order, then D's Follow_Up
    begin
      int sync_frame;
      int fup_frame;
      int want[2][$];
      sync_frame = {3'(TXK_SYNC), 2'b00, 2'(dom)};
      fup_frame = {3'(TXK_FOLLOW_UP), 2'b00, 2'(dom)};
      want[0] = {sync_frame, sync_frame, fup_frame, sync_frame, fup_frame, fup_frame};
      want[1] = {sync_frame, sync_frame, fup_frame, fup_frame, sync_frame, fup_frame};
      if (order_log[p] != want[0] && order_log[p] != want[1]) begin
        string text;
        text = "";
        for (int i = 0; i < order_log[p].size(); i++) begin
          text = {text, $sformatf(" %02x", order_log[p][i])};
        end
        fail($sformatf("frame order on port %0d:%s", p, text));
      end else if (verbose) begin
        $display("D's Sync %s C's Follow_Up", (order_log[p] == want[0]) ? "ahead of" : "after");
      end
    end
    want_seq = {seq[0], seq[1], seq[2], seq[3]};
    if (fup_seq_log[p][dom] != want_seq) begin
      fail($sformatf("Follow_Up sequenceIds %p, expected %p", fup_seq_log[p][dom], want_seq));
    end
    if (seq[3] != seq[2] + 16'd1) begin
      fail($sformatf("Sync D has sequenceId %0d after C's %0d", seq[3], seq[2]));
    end
    if (fup_bodies[p][dom].size() != 0) fail("a Follow_Up body was not sent");
    expect_count("Follow_Ups handed back", sync_handed_back, 0);
    expect_count("refused Follow_Ups", irq_refused, 0);
    expect_count("NO_RECORD interrupts", irq_norecord, 0);
    expect_count("Follow_Ups discarded with no record", cnt_discard[RSN_NO_RECORD][MSG_FOLLOW_UP],
                 0);
    expect_count("Syncs discarded with no record", cnt_discard[RSN_NO_RECORD][MSG_SYNC], 0);
    expect_count("Syncs replaced", cnt_discard[RSN_REPLACED][MSG_SYNC], 0);
    owed_model = 0;
    check_tx_counts();
  endtask

  // The rule itself on port 6, domain 2, with fup_owed set by the test. Port
  // 7 and domain 0 run beside it and are never held by it.
  localparam int ROOM_HOLD = 400;
  // Request or fup_owed change to the Sync's first beat, which takes 7 to 9
  // cycles through the room flop, the pick, the build and the stream
  localparam int ROOM_SYNC_BOUND = 16;

  function automatic int syncs_sent(input int p, input int d);
    return one_step_frames[p][d] + two_step_frames[p][d];
  endfunction

  // The new value drives fup_owed from the rising edge this returns at
  task automatic set_owed(input int p, input int d, input int value);
    @(negedge clk);
    owed_set[p][d] = 2'(value);
    @(posedge clk);
  endtask

  task automatic room_wait(input int p, input int d, input int sent, input string what);
    int n;
    n = 0;
    while (syncs_sent(p, d) == sent && n < 3000) begin
      @(posedge clk);
      n++;
    end
    if (syncs_sent(p, d) == sent) fail($sformatf("%s: Sync of port %0d never sent", what, p));
  endtask

  task automatic room_sent(input int p, input int d, input int sent, input longint start,
                           input string what);
    room_wait(p, d, sent, what);
    if (verbose && syncs_sent(p, d) != sent) begin
      $display("%0d: %s: first beat %0d cycles on", cyc, what, first_beat_cycle[p][$] - start);
    end
    if (syncs_sent(p, d) != sent && first_beat_cycle[p][$] - start > ROOM_SYNC_BOUND) begin
      fail($sformatf("%s: Sync of port %0d began %0d cycles late, bound %0d", what, p,
                     first_beat_cycle[p][$] - start, ROOM_SYNC_BOUND));
    end
  endtask

  task automatic room_go(input int p, input int d, input logic [15:0] ref_id, input string what);
    int sent;
    sent = syncs_sent(p, d);
    send_sync(NP'(1 << p), d, ref_id);
    room_sent(p, d, sent, cyc, what);
  endtask

  task automatic room_held(input int p, input int d, input logic [15:0] ref_id, input string what);
    int sent;
    sent = syncs_sent(p, d);
    send_sync(NP'(1 << p), d, ref_id);
    wait_cycles(ROOM_HOLD);
    if (syncs_sent(p, d) != sent) fail($sformatf("%s: Sync sent without room", what));
  endtask

  task automatic test_sync_room();
    int p;
    int d;
    int q;
    int other;
    int reports;
    int sent;
    int sent_q;
    int fups;
    int mark;
    int fup_frame;
    logic [15:0] seq[$];
    p = 6;
    d = 2;
    q = 7;
    other = 0;
    reports = 0;
    fup_frame = {3'(TXK_FOLLOW_UP), 2'b00, 2'(d)};
    load_gm_fields();
    // completions ahead of the reports, so a Sync record is free once its report is taken
    cpl_min[p] = 2;
    cpl_max[p] = 2;

    // two owed hold the Sync, but not port 7's of the same request
    set_owed(p, d, 2);
    sent = syncs_sent(p, d);
    sent_q = syncs_sent(q, d);
    send_sync(NP'(1 << p) | NP'(1 << q), d, 16'h0A00);
    room_sent(q, d, sent_q, cyc, "port 7 beside a held port 6");
    room_go(p, other, 16'h0A01, "domain 0 of a held port");
    wait_cycles(ROOM_HOLD);
    if (syncs_sent(p, d) != sent) fail("Sync sent with two Follow_Ups owed");

    // back to none owed: the held Sync leaves
    set_owed(p, d, 0);
    room_sent(p, d, sent, cyc, "owed back to 0");
    wait_reported(p, d, ++reports);
    seq.push_back(reported_seq[p][d]);

    // one owed and one report since the last build
    set_owed(p, d, 1);
    room_go(p, d, 16'h0A02, "one owed, one report");
    wait_reported(p, d, ++reports);
    seq.push_back(reported_seq[p][d]);

    // one owed and two reports
    room_held(p, d, 16'h0A03, "one owed, two reports");
    room_go(p, other, 16'h0A04, "domain 0 beside two reports");

    // building the Follow_Up of the older report leaves one report unbuilt
    sent = syncs_sent(p, d);
    mark = order_log[p].size();
    send_fup(p, d, random_fup(seq[0]), 1, 16'h0A10);
    room_wait(p, d, sent, "the older Follow_Up built");
    wait_reported(p, d, ++reports);
    seq.push_back(reported_seq[p][d]);
    if (syncs_sent(p, d) != sent && order_log[p][mark] != fup_frame) begin
      fail("the held Sync left before the older Follow_Up");
    end

    // the latest Follow_Up is built and its completion held
    set_owed(p, d, 0);
    hold_completion(p, TXK_FOLLOW_UP, d);
    fups = frames_kind[p][TXK_FOLLOW_UP];
    send_fup(p, d, random_fup(seq[2]), 1, 16'h0A11);
    while (frames_kind[p][TXK_FOLLOW_UP] == fups) @(posedge clk);
    room_go(p, d, 16'h0A05, "none owed, Follow_Up record busy");
    wait_reported(p, d, ++reports);
    seq.push_back(reported_seq[p][d]);

    // a pending Follow_Up and one owed hold the Sync, as do pending and queued
    send_fup(p, d, random_fup(seq[3]), 1, 16'h0A12);
    set_owed(p, d, 1);
    room_held(p, d, 16'h0A06, "one owed, one pending");
    send_fup(p, d, random_fup(seq[3]), 1, 16'h0A13);
    set_owed(p, d, 0);
    sent = syncs_sent(p, d);
    wait_cycles(ROOM_HOLD);
    if (syncs_sent(p, d) != sent) fail("Sync sent with a pending and a queued Follow_Up");
    mark = order_log[p].size();
    release_completion(p);
    room_wait(p, d, sent, "the pending Follow_Up built");
    wait_reported(p, d, ++reports);
    if (syncs_sent(p, d) != sent && order_log[p][mark] != fup_frame) begin
      fail("the held Sync left before the pending Follow_Up");
    end
    drain();

    // none owed: Syncs go whatever the reports whose Follow_Ups never come
    for (int i = 0; i < 5; i++) begin
      room_go(p, d, 16'h0A20 + 16'(i), $sformatf("none owed, report %0d", i));
      wait_reported(p, d, ++reports);
    end

    // a link down clears the count, so two Syncs go with one owed
    set_port_up(p, 0);
    wait_cycles(50);
    set_port_up(p, 1);
    wait_cycles(50);
    set_owed(p, d, 1);
    for (int i = 0; i < 2; i++) begin
      room_go(p, d, 16'h0A30 + 16'(i), $sformatf("one owed, report %0d after the link down", i));
      wait_reported(p, d, ++reports);
    end
    room_held(p, d, 16'h0A32, "one owed, two reports after the link down");
    sent = syncs_sent(p, d);
    set_owed(p, d, 0);
    room_sent(p, d, sent, cyc, "owed back to 0 after the link down");
    drain();

    if (fup_bodies[p][d].size() != 0) fail("a Follow_Up body was not sent");
    expect_count("Follow_Ups handed back", sync_handed_back, 0);
    expect_count("refused Follow_Ups", irq_refused, 0);
    expect_count("Syncs replaced", cnt_discard[RSN_REPLACED][MSG_SYNC], 0);
    check_tx_counts();
  endtask

  task automatic request_race_test(input string name);
    case (name)
      "fup_report_wait": test_fup_report_wait();
      "fup_queue": test_fup_queue();
      "fup_tlv": test_fup_tlv();
      "role_return": test_role_return();
      "role_blip": test_role_blip();
      "role_pair": test_role_pair();
      "fup_late_cpl": test_fup_late_cpl();
      "sync_room": test_sync_room();
      default: fail($sformatf("no test named %s", name));
    endcase
  endtask

endmodule
