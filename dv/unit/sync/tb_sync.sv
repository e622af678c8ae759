// Unit testbench of wc_sync
module tb_sync;
  timeunit 1ns; timeprecision 1ps;

  import wc_pkg::*;
  import tb_sync_pkg::*;

  localparam wc_cfg_t CFG = WC_CFG_PRODUCT;
  localparam int unsigned NP = CFG.num_ports;
  localparam int unsigned ND = CFG.num_domains;
  localparam longint unsigned WATCHDOG = 3_000_000;
  localparam logic [INCREMENT_W-1:0] INCREMENT = 24'h238E4;

  typedef enum int {
    EXPECT_NONE,
    EXPECT_ALL,
    EXPECT_ANY
  } expect_e;

  typedef struct {
    units_t ingress;
    int port;
    expect_e relay;
    units_t correction;
    wc_rate_t rate;
    wc_ts80_t origin;
    logic [143:0] tlv;
    wc_dur_t mean_link_delay;
    wc_rate_t neighbor_rate;
    int epoch;
  } info_t;

  typedef struct {
    logic [MAX_PORTS-1:0] mask;
    logic [15:0] sequence_id;
    logic cancel;
  } sync_expect_t;

  // DUT signals
  wc_regs_t regs;
  logic [NP-1:0] port_up;
  wc_role_vec_t port_role;
  logic [NP-1:0] as_capable;
  logic rx_valid;
  wc_rx_msg_t rx;
  logic rx_ready;
  logic tmr_valid;
  wc_tmr_evt_t tmr;
  logic tmr_set_valid;
  wc_tmr_evt_t tmr_set;
  logic tmr_set_ready;
  logic tx_valid;
  wc_tx_req_t tx;
  logic tx_ready;
  logic tx_retry;
  logic tx_replace_valid;
  logic [NP-1:0] tx_replace_ports;
  logic [NP-1:0][ND-1:0][1:0] fup_owed;
  logic rpt_valid;
  wc_tx_rpt_t rpt;
  logic rpt_ready;
  logic alu_req_valid;
  wc_alu_req_t alu_req;
  logic alu_req_ready;
  logic alu_rsp_valid;
  wc_alu_rsp_t alu_rsp;
  logic lookup_valid;
  wc_pd_lookup_req_t lookup;
  logic lookup_ready;
  logic lookup_rsp_valid;
  wc_pd_lookup_rsp_t lookup_rsp;
  logic ctx_valid;
  wc_ctx_req_t ctx;
  logic ctx_ready;
  logic ctx_rsp_valid;
  wc_ctx_rsp_t ctx_rsp;
  logic servo_valid;
  wc_servo_sample_t servo;
  logic [ND-1:0] gm_change;
  logic [ND-1:0] sync_timeout;
  logic os_alu_req_valid;
  wc_alu_req_t os_alu_req;
  logic os_alu_req_ready;
  logic os_alu_rsp_valid;
  wc_alu_rsp_t os_alu_rsp;
  logic [ND-1:0] gm_self;
  wc_vclk_anchor_t anchor[ND];
  logic anchor_valid[ND];
  logic cnt_valid;
  wc_cnt_evt_t cnt;
  logic cnt_ready;
  logic [NUM_IRQ-1:0] irq_set;
  int unsigned alu_ready_percent = 70;

  // Clock, reset and LocalClock
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  units_t now_units;
  wc_time_t now;
  logic [COUNT_W-1:0] count;
  longint unsigned cycle = 0;

  always #1.111 clk = ~clk;

  logic   clock_jump = 1'b0;
  units_t clock_jump_value;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    now_units <= clock_jump ? clock_jump_value : now_units + units_t'(INCREMENT);
    clock_jump <= 1'b0;
    count <= count + 1'b1;
    if (cycle > WATCHDOG) begin
      $display("valid and ready: rx %b%b, tx %b%b, ctx %b%b, alu %b%b, one-step alu %b%b", rx_valid,
               rx_ready, tx_valid, tx_ready, ctx_valid, ctx_ready, alu_req_valid, alu_req_ready,
               os_alu_req_valid, os_alu_req_ready);
      $fatal(1, "watchdog: no end after %0d cycles", WATCHDOG);
    end
  end

  assign now = from_units(now_units);

  wc_sync #(
      .CFG(CFG)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .regs            (regs),
      .port_up         (port_up),
      .port_role       (port_role),
      .as_capable      (as_capable),
      .rx_valid        (rx_valid),
      .rx              (rx),
      .rx_ready        (rx_ready),
      .tmr_valid       (tmr_valid),
      .tmr             (tmr),
      .tmr_set_valid   (tmr_set_valid),
      .tmr_set         (tmr_set),
      .tmr_set_ready   (tmr_set_ready),
      .tx_valid        (tx_valid),
      .tx              (tx),
      .tx_ready        (tx_ready),
      .tx_retry        (tx_retry),
      .tx_replace_valid(tx_replace_valid),
      .tx_replace_ports(tx_replace_ports),
      .fup_owed        (fup_owed),
      .rpt_valid       (rpt_valid),
      .rpt             (rpt),
      .rpt_ready       (rpt_ready),
      .alu_req_valid   (alu_req_valid),
      .alu_req         (alu_req),
      .alu_req_ready   (alu_req_ready),
      .alu_rsp_valid   (alu_rsp_valid),
      .alu_rsp         (alu_rsp),
      .os_alu_req_valid(os_alu_req_valid),
      .os_alu_req      (os_alu_req),
      .os_alu_req_ready(os_alu_req_ready),
      .os_alu_rsp_valid(os_alu_rsp_valid),
      .os_alu_rsp      (os_alu_rsp),
      .count           (count),
      .lookup_valid    (lookup_valid),
      .lookup          (lookup),
      .lookup_ready    (lookup_ready),
      .lookup_rsp_valid(lookup_rsp_valid),
      .lookup_rsp      (lookup_rsp),
      .ctx_valid       (ctx_valid),
      .ctx             (ctx),
      .ctx_ready       (ctx_ready),
      .ctx_rsp_valid   (ctx_rsp_valid),
      .ctx_rsp         (ctx_rsp),
      .servo_valid     (servo_valid),
      .servo           (servo),
      .gm_change       (gm_change),
      .sync_timeout    (sync_timeout),
      .gm_self         (gm_self),
      .anchor          (anchor),
      .anchor_valid    (anchor_valid),
      .cnt_valid       (cnt_valid),
      .cnt             (cnt),
      .cnt_ready       (cnt_ready),
      .irq_set         (irq_set)
  );

  tb_sync_alu alu (
      .clk          (clk),
      .rst_n        (rst_n),
      .now          (now),
      .count        (count),
      .increment    (INCREMENT),
      .ready_percent(alu_ready_percent),
      .req_valid    (alu_req_valid),
      .req          (alu_req),
      .req_ready    (alu_req_ready),
      .rsp_valid    (alu_rsp_valid),
      .rsp          (alu_rsp)
  );

  tb_sync_alu os_alu (
      .clk          (clk),
      .rst_n        (rst_n),
      .now          (now),
      .count        (count),
      .increment    (INCREMENT),
      .ready_percent(alu_ready_percent),
      .req_valid    (os_alu_req_valid),
      .req          (os_alu_req),
      .req_ready    (os_alu_req_ready),
      .rsp_valid    (os_alu_rsp_valid),
      .rsp          (os_alu_rsp)
  );

  tb_sync_pdelay #(
      .NP(NP)
  ) pdelay (
      .clk             (clk),
      .rst_n           (rst_n),
      .lookup_valid    (lookup_valid),
      .lookup          (lookup),
      .lookup_ready    (lookup_ready),
      .lookup_rsp_valid(lookup_rsp_valid),
      .lookup_rsp      (lookup_rsp)
  );

  tb_sync_msg #(
      .NP(NP),
      .ND(ND)
  ) msg (
      .clk             (clk),
      .rst_n           (rst_n),
      .now             (now),
      .count           (count),
      .regs            (regs),
      .port_up         (port_up),
      .tx_valid        (tx_valid),
      .tx              (tx),
      .tx_ready        (tx_ready),
      .tx_retry        (tx_retry),
      .tx_replace_valid(tx_replace_valid),
      .tx_replace_ports(tx_replace_ports),
      .rpt_valid       (rpt_valid),
      .rpt             (rpt),
      .rpt_ready       (rpt_ready),
      .ctx_valid       (ctx_valid),
      .ctx             (ctx),
      .ctx_ready       (ctx_ready),
      .ctx_rsp_valid   (ctx_rsp_valid),
      .ctx_rsp         (ctx_rsp),
      .tmr_valid       (tmr_valid),
      .tmr             (tmr),
      .tmr_set_valid   (tmr_set_valid),
      .tmr_set         (tmr_set),
      .tmr_set_ready   (tmr_set_ready),
      .cnt_valid       (cnt_valid),
      .cnt             (cnt),
      .cnt_ready       (cnt_ready)
  );

  tb_sync_gm #(
      .NP(NP),
      .ND(ND)
  ) gm (
      .clk         (clk),
      .rst_n       (rst_n),
      .now         (now),
      .gm_self     (gm_self),
      .port_role   (port_role),
      .port_up     (port_up),
      .as_capable  (as_capable),
      .tmr_valid   (tmr_valid),
      .tmr         (tmr),
      .tx_valid    (tx_valid),
      .tx          (tx),
      .tx_ready    (tx_ready),
      .anchor      (anchor),
      .anchor_valid(anchor_valid)
  );

  // Scoreboard state
  int                     errors = 0;
  int                     checks = 0;
  int                     epoch = 0;
  longint unsigned        reset_cycle = 0;
  info_t                  info              [int];
  bit                     forbid_port       [int];
  sync_expect_t           sync_expect       [ND]  [$];
  int                     servo_expect      [ND]  [$];
  int unsigned            expected_reason   [32];
  int unsigned            irq_count = 0;
  int unsigned            timeouts_given    [ND];
  int unsigned            irq_expected = 0;
  int unsigned            fups_seen = 0;
  int unsigned            servo_seen = 0;
  real                    worst_error = 0.0;
  int unsigned            fup_log_done = 0;
  int unsigned            sync_log_done = 0;
  logic            [15:0] next_sequence     [ND];

  // Pending Syncs of each port that wc_msg reported replaced
  int unsigned            replace_pulses    [NP];

  always @(posedge clk) begin
    if (rst_n && tx_replace_valid) begin
      for (int p = 0; p < NP; p++) if (tx_replace_ports[p]) replace_pulses[p]++;
    end
  end

  function automatic int info_key(input int domain, input logic [15:0] sequence_id);
    return domain * 65536 + int'(sequence_id);
  endfunction

  function automatic int port_key(input int domain, input logic [15:0] sequence_id, input int port);
    return (domain * 65536 + int'(sequence_id)) * 16 + port;
  endfunction

  function automatic void fail(input string text);
    errors++;
    $error("%s", text);
  endfunction

  // Follow_Up checks
  always @(posedge clk) begin
    while (fup_log_done < msg.fup_log.size()) begin
      wc_tx_req_t req;
      wc_tx_body_fup_t body;
      int port;
      int domain;
      int sent_key;
      int key;
      real expected;
      real error;
      longint unsigned when;

      req  = msg.fup_log[fup_log_done].req;
      when = msg.fup_log[fup_log_done].cycle;
      fup_log_done++;
      if (gm.owned[req.domain]) continue;
      fups_seen++;
      checks++;
      body   = wc_tx_body_fup_t'(req.body);
      domain = req.domain;
      port   = -1;
      for (int p = 0; p < NP; p++) if (req.port_mask[p]) port = p;
      if ($countones(req.port_mask) != 1 || req.cancel) begin
        fail($sformatf("Follow_Up request with mask %h cancel %0d", req.port_mask, req.cancel));
        continue;
      end
      sent_key = msg.key(port, domain, body.sequence_id);
      key = info_key(domain, req.ref_id);
      if (!msg.sent.exists(sent_key)) begin
        fail($sformatf(
             "Follow_Up on port %0d domain %0d for sequenceId %0d that was never sent",
             port,
             domain,
             body.sequence_id
             ));
        continue;
      end
      if (msg.sent[sent_key].ref_id != req.ref_id) begin
        fail($sformatf(
             "Follow_Up ref %0d does not match the Sync sent (ref %0d)",
             req.ref_id,
             msg.sent[sent_key].ref_id
             ));
      end
      if (msg.sent[sent_key].dropped) fail("Follow_Up for a dropped Sync");
      if (!msg.sent[sent_key].reported) fail("Follow_Up before the report");
      if (msg.sent[sent_key].one_step && !msg.sent[sent_key].fallback) begin
        fail($sformatf("Follow_Up on port %0d domain %0d for a Sync sent one-step", port, domain));
      end
      if (msg.sent[sent_key].followed != 0) begin
        fail($sformatf("second Follow_Up on port %0d domain %0d ref %0d", port, domain, req.ref_id
             ));
      end
      msg.sent[sent_key].followed++;
      if (!info.exists(key)) begin
        fail($sformatf("Follow_Up for unknown upstream Sync %0d domain %0d", req.ref_id, domain));
        continue;
      end
      if (info[key].relay == EXPECT_NONE) begin
        fail($sformatf(
             "Follow_Up on port %0d for domain %0d Sync %0d that must not be relayed",
             port,
             domain,
             req.ref_id
             ));
      end
      if (forbid_port.exists(port_key(domain, req.ref_id, port))) begin
        fail($sformatf(
             "Follow_Up on abandoned port %0d domain %0d Sync %0d", port, domain, req.ref_id));
      end
      if (info[key].epoch != epoch && when > reset_cycle) begin
        fail("Follow_Up after reset for a Sync received before it");
      end
      expected = relay_correction(
        info[key].correction,
        msg.sent[sent_key].egress - info[key].ingress,
        extend64(
          info[key].mean_link_delay
        ),
        info[key].rate,
        info[key].neighbor_rate
      );
      error = units_real(extend64(body.correction)) - expected;
      if (error < 0.0) error = -error;
      if (error > worst_error) worst_error = error;
      if (error > 100.0) begin
        $display("large error %0.1f: F %0d residence %0d mld %0d c %0d n %0d corr %0d exp %0.1f",
                 error, info[key].correction, msg.sent[sent_key].egress - info[key].ingress,
                 signed'(info[key].mean_link_delay), signed'(info[key].rate),
                 signed'(info[key].neighbor_rate), signed'(body.correction), expected);
      end
      if (error > 65536.0) begin
        fail($sformatf(
             "correction %0d off by %0.3f ns (expected %0.1f units)",
             signed'(body.correction),
             error / 65536.0,
             expected
             ));
      end
      if (body.rate_offset !== saturate_rate(
              longint'(signed'(info[key].rate)) + longint'(signed'(info[key].neighbor_rate))
          )) begin
        fail($sformatf(
             "rate offset %0d, expected %0d + %0d",
             signed'(body.rate_offset),
             signed'(info[key].rate),
             signed'(info[key].neighbor_rate)
             ));
      end
      if (body.origin !== info[key].origin) fail("preciseOriginTimestamp not copied");
      if (msg.mem[ctx_domain_addr(DOMAIN_W'(domain), 2'd0)][239:224] == req.ref_id) begin
        if (msg.mem[ctx_domain_addr(DOMAIN_W'(domain), 2'd0)][143:0] !== info[key].tlv) begin
          fail("Follow_Up information TLV fields in context word 0 differ");
        end
      end
    end
  end

  // Follow_Up information TLV as the builder reads it back from the words
  // stored with the request, which must be the upstream fields of its own Sync
  int unsigned fup_built_done = 0;
  int unsigned tlv_checks = 0;

  always @(posedge clk) begin
    while (fup_built_done < msg.fup_built.size()) begin
      wc_tx_req_t req;
      logic [FUP_TLV_W-1:0] built_tlv;
      int key;
      req = msg.fup_built[fup_built_done].req;
      built_tlv = msg.fup_built[fup_built_done].tlv;
      fup_built_done++;
      if (gm.owned[req.domain]) continue;
      key = info_key(req.domain, req.ref_id);
      if (!info.exists(key)) continue;
      tlv_checks++;
      if (built_tlv !== info[key].tlv) begin
        fail($sformatf("Follow_Up of domain %0d Sync %0d built with TLV fields %h, expected %h",
                       req.domain, req.ref_id, built_tlv, info[key].tlv));
      end
    end
  end

  // Sync request checks
  always @(posedge clk) begin
    while (sync_log_done < msg.sync_log.size()) begin
      wc_tx_req_t   req;
      sync_expect_t expected;
      req = msg.sync_log[sync_log_done].req;
      sync_log_done++;
      if (gm.owned[req.domain]) continue;
      checks++;
      if (req.kind != TXK_SYNC) begin
        fail($sformatf("unexpected request kind %0d", req.kind));
        continue;
      end
      if (sync_expect[req.domain].size() == 0) begin
        fail($sformatf(
             "unexpected Sync request domain %0d mask %h cancel %0d",
             req.domain,
             req.port_mask,
             req.cancel
             ));
        continue;
      end
      expected = sync_expect[req.domain].pop_front();
      if (req.cancel !== expected.cancel || req.port_mask !== expected.mask ||
          (!req.cancel && req.ref_id !== expected.sequence_id)) begin
        fail($sformatf(
             "Sync request domain %0d mask %h cancel %0d ref %0d, expected %h %0d %0d",
             req.domain,
             req.port_mask,
             req.cancel,
             req.ref_id,
             expected.mask,
             expected.cancel,
             expected.sequence_id
             ));
      end
    end
  end

  // One-step Sync requests: one for each one-step Sync of a domain, naming
  // every one-step master port of the Sync, with the slot values against the
  // relay equation with the egress time taken at the reference count and no
  // egress latency
  int unsigned onestep_seen = 0;
  int unsigned onestep_ports_seen = 0;
  int unsigned onestep_log_done = 0;
  int onestep_margin_min = 1 << 20;
  bit onestep_expect[int];
  logic [MAX_PORTS-1:0] onestep_mask_expect[int];
  logic [MAX_PORTS-1:0] onestep_mask_optional[int];
  bit onestep_requested[int];
  units_t onestep_ref_time[int];
  logic [COUNT_W-1:0] onestep_ref_count[int];

  always @(posedge clk) begin
    while (onestep_log_done < msg.onestep_log.size()) begin
      wc_tx_req_t req;
      wc_tx_body_onestep_t body;
      logic [MAX_PORTS-1:0] optional;
      int key;
      int margin;
      units_t ref_time;
      real expected;
      real error;
      real ratio;
      wc_rate_t rate;
      req  = msg.onestep_log[onestep_log_done].req;
      body = wc_tx_body_onestep_t'(req.body);
      onestep_log_done++;
      if (gm.owned[req.domain]) continue;
      onestep_seen++;
      onestep_ports_seen += $countones(req.port_mask);
      checks++;
      key = info_key(req.domain, req.ref_id);
      if (req.kind != TXK_SYNC || req.port_mask == '0) begin
        fail($sformatf("one-step request with mask %h kind %0d", req.port_mask, req.kind));
        continue;
      end
      if (!onestep_mask_expect.exists(key)) begin
        fail($sformatf("unexpected one-step request domain %0d ref %0d", req.domain, req.ref_id));
        continue;
      end
      if (onestep_requested.exists(key)) begin
        fail($sformatf("second one-step request for domain %0d Sync %0d", req.domain, req.ref_id));
      end
      onestep_requested[key] = 1'b1;
      optional = onestep_mask_optional.exists(key) ? onestep_mask_optional[key] : '0;
      if ((req.port_mask & ~onestep_mask_expect[key]) != '0 ||
          (onestep_mask_expect[key] & ~optional & ~req.port_mask) != '0) begin
        fail($sformatf(
             "one-step request domain %0d ref %0d with mask %h, expected %h (%h optional)",
             req.domain,
             req.ref_id,
             req.port_mask,
             onestep_mask_expect[key],
             optional
             ));
      end
      for (int p = 0; p < NP; p++) begin
        if (req.port_mask[p]) onestep_expect.delete(port_key(req.domain, req.ref_id, p));
      end

      // Reference count and its LocalClock time, from this testbench's own clock
      margin = int'(signed'(20'(body.ref_count - msg.onestep_log[onestep_log_done-1].count)));
      if (margin < onestep_margin_min) onestep_margin_min = margin;
      ref_time = msg.onestep_log[onestep_log_done-1].now_units + units_t'(margin) *
          units_t'(INCREMENT);
      onestep_ref_time[key] = ref_time;
      onestep_ref_count[key] = body.ref_count;
      expected = relay_correction(
        info[key].correction,
        ref_time - info[key].ingress,
        extend64(
          info[key].mean_link_delay
        ),
        info[key].rate,
        info[key].neighbor_rate
      );
      error = units_real(extend64(body.prepared)) - expected;
      if (error < 0.0) error = -error;
      if (error > worst_error) worst_error = error;
      if (error > 65536.0) begin
        fail($sformatf(
             "one-step prepared correction %0d off by %0.3f ns",
             signed'(body.prepared),
             error / 65536.0
             ));
      end
      rate = saturate_rate(
          longint'(signed'(info[key].rate)) + longint'(signed'(info[key].neighbor_rate)));
      ratio = 1.0 + real'(signed'(rate)) / TWO_41;
      error = real'(body.step) - real'(INCREMENT) * ratio;
      if (error > 2.0 || error < -2.0) begin
        fail($sformatf("one-step step %0d, expected %0.2f", body.step, real'(INCREMENT) * ratio));
      end
      error = real'(body.lane_term) - 4.0 * real'(LANE_STEP_SCALED) * ratio;
      if (error > 2.0 || error < -2.0) begin
        fail($sformatf(
             "one-step lane term %0d, expected %0.2f",
             body.lane_term,
             4.0 * real'(LANE_STEP_SCALED) * ratio
             ));
      end
    end
  end

  // One-step frames as the shim completes them: the slot values carried to the
  // stamped count and lane, plus the port's egress latency, against the relay
  // equation at the egress time
  int unsigned onestep_frames = 0;
  int unsigned onestep_frames_rollover = 0;
  int unsigned onestep_frame_done = 0;
  real onestep_frame_worst = 0.0;

  function automatic units_t shim_correction(
      input wc_tx_body_onestep_t body, input logic [COUNT_W-1:0] stamp_count,
      input logic [LANE_W-1:0] lane, input logic [31:0] latency);
    units_t advance;
    advance = units_t'(signed'(20'(stamp_count - body.ref_count)));
    return extend64(
        body.prepared
    ) + advance * units_t'(body.step) + ((lane == 3'd4) ? units_t'(body.lane_term) : 0) + extend32(
        latency
    );
  endfunction

  always @(posedge clk) begin
    while (onestep_frame_done < msg.onestep_sent.size()) begin
      int key;
      real expected;
      real error;
      units_t carried;
      key = info_key(msg.onestep_sent[onestep_frame_done].domain,
                     msg.onestep_sent[onestep_frame_done].ref_id);
      onestep_frame_done++;
      if (gm.owned[msg.onestep_sent[onestep_frame_done-1].domain] || !info.exists(key)) continue;
      onestep_frames++;
      checks++;
      carried = shim_correction(
        msg.onestep_sent[onestep_frame_done-1].body,
        msg.onestep_sent[onestep_frame_done-1].count,
        msg.onestep_sent[onestep_frame_done-1].lane,
        regs.egress_latency[msg.onestep_sent[onestep_frame_done-1].port]
      );
      expected = relay_correction(
        info[key].correction,
        msg.onestep_sent[onestep_frame_done-1].stamp - info[key].ingress,
        extend64(
          info[key].mean_link_delay
        ),
        info[key].rate,
        info[key].neighbor_rate
      );
      error = units_real(carried) - expected;
      if (error < 0.0) error = -error;
      if (error > onestep_frame_worst) onestep_frame_worst = error;
      if (error > 65536.0) begin
        fail($sformatf(
             "one-step frame on port %0d domain %0d ref %0d: correction off by %0.3f ns",
             msg.onestep_sent[onestep_frame_done-1].port,
             msg.onestep_sent[onestep_frame_done-1].domain,
             msg.onestep_sent[onestep_frame_done-1].ref_id,
             error / 65536.0
             ));
      end
      if (onestep_ref_time.exists(
              key
          ) && onestep_ref_time[key] / SECOND_UNITS !=
              msg.onestep_sent[onestep_frame_done-1].stamp / SECOND_UNITS) begin
        onestep_frames_rollover++;
      end
    end
  end

  // A request is held unchanged until it is taken
  logic       tx_waiting = 1'b0;
  wc_tx_req_t tx_last;

  always @(posedge clk) begin
    if (rst_n && tx_waiting && !(tx_valid && tx == tx_last)) begin
      fail("transmit request changed or dropped before tx_ready");
    end
    tx_waiting <= rst_n && tx_valid && !tx_ready;
    tx_last <= tx;
  end

  // Servo samples
  always @(posedge clk) begin
    if (rst_n && servo_valid) begin
      int  key;
      real expected;
      real error;
      servo_seen++;
      checks++;
      if (servo_expect[servo.domain].size() == 0) begin
        fail($sformatf("unexpected servo sample for domain %0d", servo.domain));
      end else begin
        key = servo_expect[servo.domain].pop_front();
        if (servo.gm_origin !== info[key].origin) fail("servo origin");
        if (to_units(servo.ingress) != info[key].ingress) begin
          fail($sformatf(
               "servo ingress %0d, expected %0d", to_units(servo.ingress), info[key].ingress));
        end
        if (servo.rate_ratio !== saturate_rate(
                longint'(signed'(info[key].rate)) + longint'(signed'(info[key].neighbor_rate))
            )) begin
          fail("servo rate ratio");
        end
        expected = ingress_correction(
          info[key].correction,
          extend64(
            info[key].mean_link_delay
          ),
          info[key].rate,
          info[key].neighbor_rate
        );
        error = units_real(extend64(servo.correction)) - expected;
        if (error < 0.0) error = -error;
        if (error > 65536.0) fail($sformatf("servo correction off by %0.3f ns", error / 65536.0));
      end
    end
    if (rst_n && irq_set[IRQ_SYNC_TIMEOUT]) irq_count++;
    if (rst_n && tmr_valid && tmr.kind == TMR_SYNC_RX_TIMEOUT) timeouts_given[tmr.domain]++;
    if (rst_n && (sync_timeout != '0) != irq_set[IRQ_SYNC_TIMEOUT]) begin
      fail("sync_timeout and the Sync timeout interrupt differ");
    end
    if (rst_n && !$onehot0(sync_timeout)) fail("sync_timeout of two domains at once");
    for (int d = 0; d < ND; d++) begin
      if (rst_n && sync_timeout[d]) begin
        if (timeouts_given[d] == 0)
          fail($sformatf("sync_timeout of domain %0d without its timer event", d));
        else timeouts_given[d]--;
      end
    end
    if (rst_n && (irq_set & ~(NUM_IRQ'(1) << IRQ_SYNC_TIMEOUT)) != '0) fail("unexpected interrupt");
  end

  // Follow_Ups owed. Each Sync report taken gets an entry, open while its
  // relay lives as far as the testbench can tell from what it drove and saw.
  // From the cycle after the report until its Follow_Up is taken the count
  // must be at least 1, and 2 while two reports overlap. Open entries set that
  // floor at once. Each Follow_Up take checks it again over the history of
  // the count, since a request raised before its relay ended is still sent.
  // With nothing open or offered for a port and domain and the transmit
  // channel free, the count must be back to 0 within OWED_SETTLE cycles.
  localparam int OWED_SETTLE = 200;
  localparam longint unsigned OWED_HISTORY = 100_000;

  typedef enum int {
    RELAY_HELD,
    RELAY_PAIRED,
    RELAY_ENDED
  } relay_state_e;

  typedef struct {
    relay_state_e state;
    longint unsigned start;
  } relay_t;

  typedef struct {
    int port;
    int domain;
    int relay;
    longint unsigned reported;
    longint unsigned expires;
    bit open;
    bit followed;
    bit before_pairing;
  } owed_entry_t;

  typedef struct {
    longint unsigned cycle;
    int value;
  } owed_change_t;

  typedef struct {
    longint unsigned reported;
    longint unsigned followed;
  } owed_span_t;

  relay_t owed_relay[int];
  int newest_relay[ND];
  int held_relay[ND];
  bit held_one_step[ND];
  bit held_timer[ND];
  owed_entry_t owed_entry[int];
  int owed_open[NP][ND];
  bit reported_any[NP][ND];
  longint last_ineligible[NP][ND];
  longint unsigned owed_quiet[NP][ND];
  bit owed_stuck_flagged[NP][ND];
  bit owed_low_flagged[NP][ND];
  // A relay that a Follow_Up timeout abandons keeps its stamped records, and
  // their count, until the domain's next relay starts
  bit owed_linger[NP][ND];
  owed_change_t owed_history[NP][ND][$];
  owed_span_t owed_spans[NP][ND][$];
  int owed_slave[ND];
  logic [ND-1:0] owed_gm_self = '0;

  // Coverage of the rule
  int unsigned owed_closed[string];
  int unsigned owed_pair_cycles = 0;
  int unsigned owed_spans_checked = 0;
  int unsigned owed_old_reports = 0;
  int unsigned owed_before_pairing = 0;
  int unsigned owed_after_pairing = 0;
  int unsigned owed_late_reports = 0;

  initial begin
    for (int d = 0; d < ND; d++) begin
      newest_relay[d] = -1;
      held_relay[d] = -1;
      held_one_step[d] = 1'b0;
      held_timer[d] = 1'b0;
      owed_slave[d] = -1;
      for (int p = 0; p < NP; p++) begin
        owed_open[p][d] = 0;
        reported_any[p][d] = 1'b0;
        last_ineligible[p][d] = -1;
        owed_quiet[p][d] = 0;
        owed_stuck_flagged[p][d] = 1'b0;
        owed_low_flagged[p][d] = 1'b0;
        owed_linger[p][d] = 1'b0;
      end
    end
  end

  function automatic bit owed_eligible(input int port, input int domain);
    return port_role[domain][port] == ROLE_MASTER && port_up[port] && as_capable[port];
  endfunction

  // Smallest count over the cycles after `after` up to `through`
  function automatic int owed_min(input int port, input int domain, input longint unsigned after,
                                  input longint unsigned through);
    int low;
    low = 3;
    for (int i = owed_history[port][domain].size() - 1; i >= 0; i--) begin
      if (owed_history[port][domain][i].cycle > through) continue;
      if (owed_history[port][domain][i].value < low) low = owed_history[port][domain][i].value;
      if (owed_history[port][domain][i].cycle <= after + 1) break;
    end
    return low;
  endfunction

  function automatic void close_entry(input int key, input string reason);
    int port;
    int domain;
    if (!owed_entry[key].open) return;
    port = owed_entry[key].port;
    domain = owed_entry[key].domain;
    owed_entry[key].open = 1'b0;
    owed_open[port][domain]--;
    // The return to 0 is timed from the close, which may come in the cycle
    // the report opened the entry
    owed_quiet[port][domain] = cycle;
    if (reason != "" && fup_owed[port][domain] != 0) owed_closed[reason]++;
  endfunction

  function automatic void close_port(input int port, input int domain, input string reason);
    foreach (owed_entry[k]) begin
      if (owed_entry[k].open && owed_entry[k].port == port && owed_entry[k].domain == domain) begin
        close_entry(k, reason);
      end
    end
  endfunction

  function automatic void end_relay(input int relay, input string reason);
    if (!owed_relay.exists(relay)) return;
    owed_relay[relay].state = RELAY_ENDED;
    foreach (owed_entry[k]) begin
      if (owed_entry[k].open && owed_entry[k].relay == relay) close_entry(k, reason);
    end
  endfunction

  function automatic void end_held(input int domain, input string reason);
    if (held_relay[domain] >= 0 && reason == "Follow_Up timeout") begin
      foreach (owed_entry[k]) begin
        if (owed_entry[k].open && owed_entry[k].relay == held_relay[domain]) begin
          owed_linger[owed_entry[k].port][domain] = 1'b1;
        end
      end
    end
    if (held_relay[domain] >= 0) end_relay(held_relay[domain], reason);
    held_relay[domain] = -1;
  endfunction

  function automatic void clear_domain(input int domain, input string reason);
    for (int p = 0; p < NP; p++) owed_linger[p][domain] = 1'b0;
    foreach (owed_relay[r]) if (r / 65536 == domain) owed_relay[r].state = RELAY_ENDED;
    foreach (owed_entry[k]) begin
      if (owed_entry[k].open && owed_entry[k].domain == domain) close_entry(k, reason);
    end
    held_relay[domain] = -1;
  endfunction

  function automatic void start_relay(input int domain, input int relay, input relay_state_e state);
    owed_relay[relay] = '{state, cycle};
    newest_relay[domain] = relay;
    for (int p = 0; p < NP; p++) owed_linger[p][domain] = 1'b0;
    if (state == RELAY_HELD) begin
      held_relay[domain] = relay;
      held_timer[domain] = 1'b0;
      held_one_step[domain] = 1'b0;
    end
  endfunction

  function automatic void pair_relay(input int domain);
    owed_relay[held_relay[domain]].state = RELAY_PAIRED;
    held_relay[domain] = -1;
  endfunction

  // A relay the testbench has not seen start is taken to live
  function automatic bit relay_live(input int relay, input int port, input int domain);
    if (!owed_relay.exists(relay)) return 1'b1;
    return owed_relay[relay].state != RELAY_ENDED &&
        longint'(owed_relay[relay].start) > last_ineligible[port][domain];
  endfunction

  // Span of one Follow_Up, and its overlap with each earlier one of the port and domain
  function automatic void check_span(input int port, input int domain,
                                     input longint unsigned reported);
    owed_spans_checked++;
    if (owed_min(port, domain, reported, cycle) < 1) begin
      fail($sformatf("fup_owed of port %0d domain %0d fell to 0 after the report at cycle %0d",
                     port, domain, reported));
    end
    for (int i = 0; i < owed_spans[port][domain].size(); i++) begin
      longint unsigned from;
      from = (reported > owed_spans[port][domain][i].reported) ? reported :
          owed_spans[port][domain][i].reported;
      if (owed_spans[port][domain][i].followed > from &&
          owed_min(port, domain, from, owed_spans[port][domain][i].followed) < 2) begin
        fail($sformatf("fup_owed of port %0d domain %0d below 2 with two owed, cycles %0d to %0d",
                       port, domain, from + 1, owed_spans[port][domain][i].followed));
      end
    end
    while (owed_spans[port][domain].size() != 0 &&
           owed_spans[port][domain][0].followed + OWED_HISTORY < cycle) begin
      void'(owed_spans[port][domain].pop_front());
    end
    owed_spans[port][domain].push_back('{reported, cycle});
  endfunction

  // Role, link and grandmaster changes as the scenario drives them, and once a
  // cycle for ports that stay out of the master role
  always @(negedge clk or port_role or port_up or as_capable or gm_change or gm_self) begin
    if (rst_n) begin
      for (int d = 0; d < ND; d++) begin
        if (gm_change[d] || slave_of(d) != owed_slave[d] || (owed_gm_self[d] && !gm_self[d])) begin
          clear_domain(d, "cleared");
        end
        for (int p = 0; p < NP; p++) begin
          if (!owed_eligible(p, d)) begin
            last_ineligible[p][d] = longint'(cycle);
            if (owed_open[p][d] != 0) close_port(p, d, "not an eligible master");
            owed_linger[p][d] = 1'b0;
          end
        end
      end
    end
    for (int d = 0; d < ND; d++) owed_slave[d] = slave_of(d);
    owed_gm_self = gm_self;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      owed_entry.delete();
      owed_relay.delete();
      for (int d = 0; d < ND; d++) begin
        newest_relay[d] = -1;
        held_relay[d] = -1;
        for (int p = 0; p < NP; p++) begin
          owed_open[p][d] = 0;
          reported_any[p][d] = 1'b0;
          owed_quiet[p][d] = cycle;
          owed_stuck_flagged[p][d] = 1'b0;
          owed_low_flagged[p][d] = 1'b0;
          owed_linger[p][d] = 1'b0;
          owed_history[p][d].delete();
          owed_spans[p][d].delete();
        end
      end
    end else begin
      // History of the count
      for (int p = 0; p < NP; p++) begin
        for (int d = 0; d < ND; d++) begin
          if (owed_history[p][d].size() == 0 ||
              owed_history[p][d][$].value != int'(fup_owed[p][d])) begin
            owed_history[p][d].push_back('{cycle, int'(fup_owed[p][d])});
          end
          while (owed_history[p][d].size() > 1 &&
                 owed_history[p][d][1].cycle + OWED_HISTORY < cycle) begin
            void'(owed_history[p][d].pop_front());
          end
        end
      end

      // A receipt timeout has already ended the domain's relays when it is shown
      for (int d = 0; d < ND; d++) if (sync_timeout[d]) clear_domain(d, "receipt timeout");

      // Floor of the open entries, and the return to 0
      for (int p = 0; p < NP; p++) begin
        for (int d = 0; d < ND; d++) begin
          int floor;
          bit offered;
          floor = (owed_open[p][d] > 2) ? 2 : owed_open[p][d];
          if (int'(fup_owed[p][d]) < floor) begin
            if (!owed_low_flagged[p][d]) begin
              fail($sformatf("fup_owed of port %0d domain %0d is %0d with %0d reports owed",
                             p, d, fup_owed[p][d], owed_open[p][d]));
            end
            owed_low_flagged[p][d] = 1'b1;
          end else begin
            owed_low_flagged[p][d] = 1'b0;
          end
          if (floor == 2) owed_pair_cycles++;

          // A job that waits for the transmit channel keeps its request after
          // its relay ends, so the count may wait for as long as the channel
          offered = tx_valid && (!tx_ready || (tx.kind == TXK_FOLLOW_UP && tx.port_mask[p] &&
                                               tx.domain == DOMAIN_W'(d)));
          if (owed_open[p][d] != 0 || offered || owed_linger[p][d]) owed_quiet[p][d] = cycle;
          if (fup_owed[p][d] == 0) begin
            owed_stuck_flagged[p][d] = 1'b0;
          end else if (!owed_stuck_flagged[p][d] && !reported_any[p][d]) begin
            fail($sformatf("fup_owed of port %0d domain %0d is %0d with no Sync of it reported",
                           p, d, fup_owed[p][d]));
            owed_stuck_flagged[p][d] = 1'b1;
          end else if (!owed_stuck_flagged[p][d] && cycle > owed_quiet[p][d] + OWED_SETTLE) begin
            fail($sformatf("fup_owed of port %0d domain %0d is %0d, nothing owed for %0d cycles",
                           p, d, fup_owed[p][d], cycle - owed_quiet[p][d]));
            owed_stuck_flagged[p][d] = 1'b1;
          end
        end
      end

      // An entry the testbench cannot place ends by the longest life of a relay
      if (cycle % 64 == 0) begin
        foreach (owed_entry[k]) begin
          if (owed_entry[k].open && cycle > owed_entry[k].expires) close_entry(k, "expired");
          if (!owed_entry[k].open && cycle > owed_entry[k].reported + OWED_HISTORY) begin
            owed_entry.delete(k);
          end
        end
      end

      // Follow_Up timer starts, then the timeout of the held relay
      for (int d = 0; d < ND; d++) begin
        if (tmr_set_valid && tmr_set_ready && tmr_set.kind == TMR_FUP_TIMEOUT && !tmr_set.stop &&
            tmr_set.domain == DOMAIN_W'(d) && held_relay[d] >= 0) begin
          held_timer[d] = 1'b1;
        end
        if (tmr_valid && tmr.kind == TMR_FUP_TIMEOUT && tmr.domain == DOMAIN_W'(d) &&
            held_relay[d] >= 0 && held_timer[d]) begin
          end_held(d, "Follow_Up timeout");
        end
      end

      // Syncs and Follow_Ups taken from the slave port
      if (rx_valid && rx_ready && 32'(rx.domain) < ND && 32'(rx.port) < NP &&
          port_role[rx.domain][rx.port] == ROLE_SLAVE) begin
        int d;
        int relay;
        d = rx.domain;
        relay = info_key(d, rx.sequence_id);
        if (rx.msg_type == MSG_SYNC && (rx.flags & FLAG_TWO_STEP) != 0) begin
          end_held(d, "replaced");
          start_relay(d, relay, RELAY_HELD);
        end else if (rx.msg_type == MSG_SYNC) begin
          // A one-step Sync is taken at its second look, its pairing
          if (held_relay[d] == relay) begin
            pair_relay(d);
          end else if (!owed_relay.exists(relay)) begin
            end_held(d, "replaced");
            start_relay(d, relay, RELAY_PAIRED);
          end
        end else if (rx.msg_type == MSG_FOLLOW_UP && held_relay[d] == relay &&
                     !held_one_step[d]) begin
          pair_relay(d);
        end
      end

      // Sync requests: the first sign of a one-step Sync and of an origination.
      // Originations count on from the last relayed Sync, so their ref_id may
      // name an earlier relay that has ended.
      if (tx_valid && tx_ready && tx.kind == TXK_SYNC && !tx.cancel) begin
        int d;
        int relay;
        d = tx.domain;
        relay = info_key(d, tx.ref_id);
        if (!owed_relay.exists(relay) ||
            (gm_self[d] && owed_relay[relay].state == RELAY_ENDED)) begin
          if (gm_self[d]) begin
            start_relay(d, relay, RELAY_PAIRED);
          end else begin
            end_held(d, "replaced");
            start_relay(d, relay, RELAY_HELD);
            held_one_step[d] = 1'b1;
          end
        end
      end

      // Follow_Ups taken
      if (tx_valid && tx_ready && !tx_retry && tx.kind == TXK_FOLLOW_UP &&
          $onehot(tx.port_mask)) begin
        wc_tx_body_fup_t body;
        int port;
        int key;
        body = wc_tx_body_fup_t'(tx.body);
        port = $clog2(tx.port_mask);
        key  = msg.key(port, tx.domain, body.sequence_id);
        if (port < NP && owed_entry.exists(key) && !owed_entry[key].followed) begin
          owed_entry[key].followed = 1'b1;
          if (owed_entry[key].open) begin
            if (owed_entry[key].before_pairing) owed_before_pairing++;
            else owed_after_pairing++;
          end
          close_entry(key, "");
          check_span(port, tx.domain, owed_entry[key].reported);
        end
      end

      // Sync reports taken
      if (rpt_valid && rpt_ready && rpt.kind == TXK_SYNC && 32'(rpt.port) < NP &&
          32'(rpt.domain) < ND) begin
        int port;
        int d;
        int key;
        owed_entry_t entry;
        port = rpt.port;
        d = rpt.domain;
        key = msg.key(port, d, rpt.sequence_id);
        reported_any[port][d] = 1'b1;
        if (!owed_entry.exists(key)) begin
          entry.port = port;
          entry.domain = d;
          entry.relay = info_key(d, rpt.ref_id);
          entry.reported = cycle;
          entry.expires = cycle + msg.fup_timeout_cycles + 2000;
          entry.followed = 1'b0;
          entry.before_pairing = owed_relay.exists(entry.relay) &&
              owed_relay[entry.relay].state == RELAY_HELD;
          entry.open = rpt.two_step && !rpt.dropped;
          if (entry.open && !relay_live(entry.relay, port, d)) begin
            entry.open = 1'b0;
            owed_late_reports++;
          end
          if (entry.open) begin
            owed_open[port][d]++;
            if (newest_relay[d] != entry.relay && newest_relay[d] >= 0 &&
                owed_relay[newest_relay[d]].state == RELAY_PAIRED) begin
              owed_old_reports++;
            end
          end
          owed_entry[key] = entry;
        end
      end
    end
  end

  // Nothing is offered or accepted while the DUT is in reset
  always @(posedge clk) begin
    if (!rst_n && (rx_ready || rpt_ready || tx_valid || alu_req_valid || ctx_valid ||
                   lookup_valid || cnt_valid || tmr_set_valid || servo_valid || irq_set != '0 ||
                   sync_timeout != '0)) begin
      fail("handshake active during reset");
    end
  end

  // Taken only while offered, and a context request held until taken
  logic        ctx_waiting = 1'b0;
  wc_ctx_req_t ctx_last;

  always @(posedge clk) begin
    if (rst_n && rx_ready && !rx_valid) fail("rx_ready while no message is offered");
    if (rst_n && ctx_waiting && !(ctx_valid && ctx == ctx_last)) begin
      fail("context request changed or dropped before ctx_ready");
    end
    ctx_waiting <= rst_n && ctx_valid && !ctx_ready;
    ctx_last <= ctx;
  end

  // Received message driver. With rx_withdraw_after set, it withdraws an offer
  // that waited that many cycles, as dispatch may, and drives junk on the bus.
  // A waiting message of another port is offered first after a withdrawal.
  wc_rx_msg_t  rx_queue                [$];
  int unsigned rx_withdraw_after = 0;
  bit          rx_offer_at_once = 1'b0;
  int unsigned rx_waited = 0;
  int unsigned withdrawals             [string];
  bit          rx_hold = 1'b0;
  bit          rx_hold_at_withdrawal = 1'b0;

  // Addresses of relay bank words of a domain, whatever the bank
  localparam logic [CTX_ADDR_W-1:0] BANK_WORD_MASK = ~CTX_ADDR_W'({RELAY_BANK_W{1'b1}} << 1);

  function automatic bit is_bank_word(input logic [CTX_ADDR_W-1:0] addr,
                                      input logic [DOMAIN_W-1:0] domain, input logic word);
    return (addr & BANK_WORD_MASK) == ctx_relay_addr(domain, '0, word);
  endfunction

  task automatic withdraw_rx();
    logic [$bits(wc_rx_msg_t)-1:0] junk;
    string where;
    // wc_sync internals kept: no port shows the pairing phase each withdrawal must cover
    where = dut.control.sequencer.name();
    if (ctx_valid && ctx.write && ctx.addr == ctx_domain_addr(rx.domain, 2'd0)) begin
      where = "word 0 write raised";
    end
    if (ctx_valid && ctx.write && is_bank_word(ctx.addr, rx.domain, 1'b0)) begin
      where = "bank word 0 write raised";
    end
    if (rx.msg_type == MSG_SYNC && rx.flags == 16'h0 && dut.control.one_step_held[rx.domain]) begin
      where = "one-step Sync before its second look";
    end
    withdrawals[where]++;
    if (rx_hold_at_withdrawal) begin
      rx_hold = 1'b1;
      rx_hold_at_withdrawal = 1'b0;
    end
    for (int w = 0; w < $bits(junk) / 32 + 1; w++) junk = {junk, $urandom()};
    rx_valid <= 1'b0;
    rx <= junk;
    if (rx_queue.size() > 1 && rx_queue[1].port != rx_queue[0].port) begin
      wc_rx_msg_t passed;
      passed = rx_queue.pop_front();
      rx_queue.insert(1, passed);
    end
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_valid <= rx_queue.size() != 0;
      if (rx_queue.size() != 0) rx <= rx_queue[0];
      rx_waited = 0;
    end else if (rx_valid && rx_ready) begin
      void'(rx_queue.pop_front());
      rx_valid <= 1'b0;
      rx_waited = 0;
    end else if (rx_valid) begin
      rx_waited++;
      if (rx_withdraw_after != 0 && rx_waited >= rx_withdraw_after) begin
        withdraw_rx();
        rx_waited = 0;
      end
    end else if (rx_queue.size() != 0 && !rx_hold && (rx_offer_at_once || $urandom_range(3) != 0)) begin
      rx_valid <= 1'b1;
      rx <= rx_queue[0];
    end
  end

  // Scenario helpers
  // A one-cycle grandmaster change of a domain, after which its master ports
  // expect a fresh relay
  task automatic grandmaster_change(input int domain);
    gm_change[domain] = 1'b1;
    @(posedge clk);
    gm_change[domain] = 1'b0;
    sync_expect[domain].push_back('{masters(port_role, domain, NP), 16'd0, 1'b1});
  endtask

  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  function automatic int slave_of(input int domain);
    for (int p = 0; p < NP; p++) if (port_role[domain][p] == ROLE_SLAVE) return p;
    return -1;
  endfunction

  // Roles of one domain: a slave port and a random set of master ports
  task automatic set_roles(input int domain, input int slave, input int master_count);
    int order[$];
    for (int p = 0; p < NP; p++) begin
      port_role[domain][p] = ROLE_DISABLED;
      if (p != slave) order.push_back(p);
    end
    order.shuffle();
    if (slave >= 0) port_role[domain][slave] = ROLE_SLAVE;
    for (int i = 0; i < master_count && i < order.size(); i++)
      port_role[domain][order[i]] = ROLE_MASTER;
  endtask

  task automatic send_sync(input int domain, input int port, input logic [15:0] sequence_id,
                           input bit two_step = 1, input bit expect_relay = 1);
    wc_rx_msg_t message;
    info_t entry;
    logic [LANE_W-1:0] lane;
    logic [MAX_PORTS-1:0] mask;
    lane = (port >= 8 && $urandom_range(1) == 1) ? 3'd4 : 3'd0;
    message = '0;
    message.port = PORT_W'(port);
    message.domain = DOMAIN_W'(domain);
    message.msg_type = MSG_SYNC;
    message.major_sdo_id = SDO_GPTP;
    message.flags = two_step ? FLAG_TWO_STEP : 16'h0;
    message.correction = 64'($urandom());
    message.sequence_id = sequence_id;
    message.rx_ts.count = count;
    message.rx_ts.lane = lane;
    entry.ingress = to_units(now) + units_t'(lane) * units_t'(LANE_STEP_SCALED) +
        extend32(regs.ingress_latency[port]);
    entry.port = port;
    entry.relay = EXPECT_NONE;
    entry.epoch = epoch;
    if (expect_relay) begin
      info[info_key(domain, sequence_id)] = entry;
      mask = eligible(port_role, MAX_PORTS'(port_up), MAX_PORTS'(as_capable), domain, NP);
      if (mask != '0) sync_expect[domain].push_back('{mask, sequence_id, 1'b0});
    end
    rx_queue.push_back(message);
  endtask

  function automatic wc_rx_msg_t fup_message(
      input int domain, input int port, input logic [15:0] sequence_id, input units_t correction,
      input wc_rate_t rate, input wc_ts80_t origin, input logic [143:0] tlv);
    wc_rx_msg_t message;
    wc_body_sync_t body;
    message = '0;
    message.port = PORT_W'(port);
    message.domain = DOMAIN_W'(domain);
    message.msg_type = MSG_FOLLOW_UP;
    message.major_sdo_id = SDO_GPTP;
    message.correction = 64'(correction);
    message.sequence_id = sequence_id;
    body = '0;
    body.origin = origin;
    body.tlv_present = 1'b1;
    body.rate_offset = rate;
    body.gm_time_base_indicator = tlv[15:0];
    body.last_gm_phase_change = tlv[111:16];
    body.scaled_last_gm_freq_change = tlv[143:112];
    message.body = BODY_W'(body);
    return message;
  endfunction

  function automatic units_t random_correction(input bit negative);
    units_t value;
    value = units_t'({$urandom_range(3), $urandom()});
    if (negative) value = -value;
    return value;
  endfunction

  function automatic wc_rate_t random_rate(input int ppm);
    longint span;
    span = longint'(ppm) * 2199023;
    return wc_rate_t'(longint'($urandom_range(2 * span)) - span);
  endfunction

  // A Follow_Up that the DUT pairs; rate is cumulativeScaledRateOffset
  task automatic send_fup(input int domain, input int port, input logic [15:0] sequence_id,
                          input bit negative = 0, input int ppm = 200, input bit expect_pair = 1);
    units_t correction;
    wc_rate_t rate;
    wc_ts80_t origin;
    logic [143:0] tlv;
    int key;
    correction = random_correction(negative || $urandom_range(1) == 1);
    rate = random_rate(ppm);
    origin.sec = {16'($urandom()), $urandom()};
    origin.ns = $urandom_range(999_999_999);
    for (int w = 0; w < 5; w++) tlv[w*32+:32] = $urandom();
    key = info_key(domain, sequence_id);
    if (expect_pair) begin
      info[key].relay = EXPECT_ALL;
      info[key].correction = correction;
      info[key].rate = rate;
      info[key].origin = origin;
      info[key].tlv = tlv;
      info[key].mean_link_delay = pdelay.mean_link_delay[port];
      info[key].neighbor_rate = pdelay.neighbor_rate[port];
      servo_expect[domain].push_back(key);
    end
    rx_queue.push_back(fup_message(domain, port, sequence_id, correction, rate, origin, tlv));
  endtask

  // A message that the DUT discards with the given reason
  task automatic send_discarded_fup(input int domain, input int port,
                                    input logic [15:0] sequence_id, input wc_cnt_reason_e reason);
    wc_ts80_t origin;
    origin = '0;
    expected_reason[reason]++;
    rx_queue.push_back(fup_message(domain, port, sequence_id, 0, 0, origin, '0));
  endtask

  // A one-step Sync: the Sync carries origin, correction and the Follow_Up
  // information TLV, and its relays are paired with the Sync's own fields
  task automatic send_onestep(input int domain, input int port, input logic [15:0] sequence_id,
                              input bit negative = 0, input int ppm = 200,
                              input bit expect_relay = 1);
    wc_rx_msg_t message;
    info_t entry;
    units_t correction;
    wc_rate_t rate;
    wc_ts80_t origin;
    logic [143:0] tlv;
    logic [LANE_W-1:0] lane;
    logic [MAX_PORTS-1:0] mask;
    int key;
    lane = (port >= 8 && $urandom_range(1) == 1) ? 3'd4 : 3'd0;
    correction = random_correction(negative || $urandom_range(1) == 1);
    rate = random_rate(ppm);
    origin.sec = {16'($urandom()), $urandom()};
    origin.ns = $urandom_range(999_999_999);
    for (int w = 0; w < 5; w++) tlv[w*32+:32] = $urandom();
    message = fup_message(domain, port, sequence_id, correction, rate, origin, tlv);
    message.msg_type = MSG_SYNC;
    message.rx_ts.count = count;
    message.rx_ts.lane = lane;
    if (expect_relay) begin
      key = info_key(domain, sequence_id);
      entry.ingress = to_units(now) + units_t'(lane) * units_t'(LANE_STEP_SCALED) +
          extend32(regs.ingress_latency[port]);
      entry.port = port;
      entry.relay = EXPECT_ALL;
      entry.epoch = epoch;
      entry.correction = correction;
      entry.rate = rate;
      entry.origin = origin;
      entry.tlv = tlv;
      entry.mean_link_delay = pdelay.mean_link_delay[port];
      entry.neighbor_rate = pdelay.neighbor_rate[port];
      info[key] = entry;
      servo_expect[domain].push_back(key);
      mask = eligible(port_role, MAX_PORTS'(port_up), MAX_PORTS'(as_capable), domain, NP);
      if ((mask & ~regs.one_step_enable) != '0) begin
        sync_expect[domain].push_back('{mask & ~regs.one_step_enable, sequence_id, 1'b0});
      end
      mask = mask & regs.one_step_enable;
      if (mask != '0) onestep_mask_expect[key] = mask;
      for (int p = 0; p < NP; p++) begin
        if (mask[p]) onestep_expect[port_key(domain, sequence_id, p)] = 1'b1;
      end
    end
    rx_queue.push_back(message);
  endtask

  task automatic wait_rx_idle();
    while (rx_queue.size() != 0) @(posedge clk);
    wait_cycles(4);
  endtask

  // One relay round on a domain: Sync, then its Follow_Up after a random gap
  task automatic relay_round(input int domain, input int gap_max = 400, input bit negative = 0,
                             input int ppm = 200);
    int slave;
    logic [15:0] sequence_id;
    slave = slave_of(domain);
    sequence_id = next_sequence[domain]++;
    send_sync(domain, slave, sequence_id);
    wait_cycles($urandom_range(gap_max));
    send_fup(domain, slave, sequence_id, negative, ppm);
  endtask

  task automatic randomize_setup();
    regs = '0;
    regs.lclk_increment = INCREMENT;
    for (int p = 0; p < NP; p++) begin
      regs.ingress_latency[p] = 32'($urandom_range(800 * 65536)) - 32'(200 * 65536);
      regs.egress_latency[p] = 32'($urandom_range(800 * 65536)) - 32'(200 * 65536);
      pdelay.mean_link_delay[p] = 64'($urandom_range(495 * 65536) + 5 * 65536);
      pdelay.neighbor_rate[p] = random_rate(200);
    end
    port_up = '1;
    as_capable = '1;
    port_role = '0;
    gm_change = '0;
    gm_self = '0;
    for (int d = 0; d < ND; d++) timeouts_given[d] = 0;
    for (int d = 0; d < ND; d++) next_sequence[d] = 16'($urandom());
  endtask

  // Starts LocalClock so that a second boundary falls the given time ahead
  task automatic set_clock_before_rollover(input int ns_before);
    clock_jump_value = units_t'($urandom_range(100000) + 1000) * SECOND_UNITS + SECOND_UNITS -
        units_t'(ns_before) * NS_UNITS;
    clock_jump = 1'b1;
    @(posedge clk);
  endtask

  task automatic apply_reset(input int cycles);
    rst_n <= 1'b0;
    wait_cycles(cycles);
    rst_n <= 1'b1;
  endtask

  // Every expected Follow_Up was sent and every counter and queue matches
  task automatic final_checks();
    foreach (msg.sent[k]) begin
      int port;
      int domain;
      logic [15:0] ref_id;
      int key;
      port = k / 1048576;
      domain = (k / 65536) % 16;
      ref_id = msg.sent[k].ref_id;
      key = info_key(domain, ref_id);
      if (!msg.sent[k].dropped && msg.sent[k].reported && info.exists(
              key
          ) && info[key].relay == EXPECT_ALL && info[key].epoch == epoch && !forbid_port.exists(
              port_key(domain, ref_id, port)
          ) && msg.sent[k].followed == 0 && !(msg.sent[k].one_step && !msg.sent[k].fallback)) begin
        fail($sformatf("no Follow_Up on port %0d domain %0d for Sync %0d", port, domain, ref_id));
      end
    end
    for (int d = 0; d < ND; d++) begin
      if (sync_expect[d].size() != 0) begin
        fail($sformatf("%0d expected Sync requests of domain %0d missing", sync_expect[d].size(), d
             ));
      end
      if (servo_expect[d].size() != 0) begin
        fail($sformatf("%0d servo samples of domain %0d missing", servo_expect[d].size(), d));
      end
    end
    for (int r = 0; r < 32; r++) begin
      if (msg.reason_count[r] != expected_reason[r]) begin
        wc_cnt_reason_e reason;
        reason = wc_cnt_reason_e'(r);
        fail($sformatf(
             "reason %s counted %0d times, expected %0d",
             reason.name(),
             msg.reason_count[r],
             expected_reason[r]
             ));
      end
    end
    if (irq_count != irq_expected) begin
      fail($sformatf("%0d sync timeout interrupts, expected %0d", irq_count, irq_expected));
    end
    if (fups_seen == 0) fail("no Follow_Up was relayed");
    gm.final_checks();
    foreach (onestep_expect[k]) begin
      int domain;
      logic [15:0] ref_id;
      int key;
      domain = (k / 16) / 65536;
      ref_id = 16'((k / 16) % 65536);
      key = info_key(domain, ref_id);
      if (info.exists(
              key
          ) && info[key].relay == EXPECT_ALL && info[key].epoch == epoch && !forbid_port.exists(
              k
          )) begin
        fail($sformatf(
             "no one-step Sync on port %0d domain %0d for Sync %0d", k % 16, domain, ref_id));
      end
    end
  endtask

  // Scenarios
  int unsigned rollover_relays = 0;

  task automatic pause_round();
    wait_cycles(2500 + $urandom_range(500));
  endtask

  task automatic test_relay();
    int slave0;
    int slave1;
    slave0 = $urandom_range(NP - 1);
    slave1 = $urandom_range(NP - 1);
    set_roles(0, slave0, 4);
    set_roles(1, slave1, 9);
    for (int p = 0; p < NP; p++) pdelay.neighbor_rate[p] = random_rate(450);
    wait_cycles(20);
    for (int round = 0; round < 12; round++) begin
      set_roles(0, slave0, (round % 9) + 1);
      set_roles(1, slave1, 9 - (round % 9));

      // Every third round keeps the Syncs in the ports for up to 9 us
      msg.send_delay_max = (round % 3 == 2) ? 4000 : 60;
      wait_cycles(2);
      relay_round(0, 400, 0, 450);
      wait_cycles($urandom_range(200));
      relay_round(1, 400, 0, 450);
      pause_round();
      if (round % 3 == 2) wait_cycles(4000);
    end
  endtask

  // One-step Syncs from the slave port among two-step ones, with withdrawn
  // offers, stray Follow_Ups, one-step Syncs from other ports and a reset
  // while a one-step Sync waits for its second look
  task automatic test_onestep_rx();
    int slave0;
    int slave1;
    int master;
    logic [15:0] sequence_id;
    slave0 = $urandom_range(NP - 1);
    slave1 = $urandom_range(NP - 1);
    set_roles(0, slave0, 5);
    set_roles(1, slave1, 9);
    wait_cycles(20);
    for (int round = 0; round < 12; round++) begin
      set_roles(0, slave0, (round % 9) + 1);
      rx_withdraw_after  = (round % 4 == 1) ? 4 : 0;
      msg.send_delay_max = (round % 3 == 2) ? 3000 : 60;
      wait_cycles(2);
      sequence_id = next_sequence[0]++;
      send_onestep(0, slave0, sequence_id, round % 2 == 1, 300);
      if (round % 3 == 0) begin
        // The Follow_Up of a one-step Sync finds its Sync already paired
        send_discarded_fup(0, slave0, sequence_id, RSN_FUP_DUPLICATE);
      end
      master = -1;
      for (int p = 0; p < NP; p++) if (port_role[0][p] == ROLE_MASTER && master < 0) master = p;
      if (round % 4 == 3) begin
        send_onestep(0, master, next_sequence[0] + 16'd7, 0, 200, 0);
        expected_reason[RSN_NOT_SLAVE]++;
      end
      wait_cycles($urandom_range(200));
      if (round % 2 == 0) begin
        relay_round(1, 300);
      end else begin
        send_onestep(1, slave1, next_sequence[1]++, 1, 300);
      end
      pause_round();
      if (round % 3 == 2) wait_cycles(3000);

      if (round == 6) begin
        // Reset while a one-step Sync waits for its ingress conversion
        send_onestep(0, slave0, next_sequence[0]++, 0, 300);
        // The first look has started the ingress conversion of the offered Sync
        while (!(rx_valid && rx.msg_type == MSG_SYNC && rx.flags == 16'h0 && alu_req_valid &&
                 alu_req.op == ALU_CONV && alu_req.a[$bits(wc_raw_ts_t)-1:0] == rx.rx_ts))
        @(posedge clk);
        rst_n <= 1'b0;

        // Requests taken before the reset are checked before their expectations go
        wait_cycles(2);
        epoch++;
        reset_cycle = cycle;
        foreach (info[k]) info[k].relay = EXPECT_ANY;
        for (int d = 0; d < ND; d++) begin
          sync_expect[d].delete();
          servo_expect[d].delete();
        end
        rx_queue.delete();
        wait_cycles(2);

        // A one-step Sync is offered in the first cycle after reset
        rx_offer_at_once = 1'b1;
        send_onestep(0, slave0, next_sequence[0]++, 0, 300);
        @(posedge clk);
        rst_n <= 1'b1;
        wait_cycles(2);
        rx_offer_at_once = 1'b0;
        pause_round();
      end
    end
    rx_withdraw_after = 0;
    if (!withdrawals.exists("one-step Sync before its second look")) begin
      fail("no one-step Sync was withdrawn before its second look");
    end
  endtask

  // Time from the offer of a one-step Sync to its one request for nine
  // one-step ports, and from the start of the prepare to that request, with the
  // ALU, the context port and the transmit channel free
  function automatic bit onestep_request(input wc_tx_req_t req);
    wc_tx_body_onestep_t body;
    body = wc_tx_body_onestep_t'(req.body);
    return req.kind == TXK_SYNC && !req.cancel && body.one_step;
  endfunction

  longint unsigned onestep_offer_cycles  [$];
  longint unsigned onestep_prepare_cycles[$];

  task automatic onestep_timing(input int slave);
    int unsigned seen;
    longint unsigned start;
    longint unsigned prepared;
    longint unsigned terms;
    wc_tx_body_onestep_t body;
    logic [COUNT_W-1:0] since_start;
    set_roles(0, slave, 9);
    regs.one_step_enable = '1;
    msg.tx_ready_percent = 100;
    msg.ctx_ready_percent = 100;
    msg.onestep_ready_delay = 0;
    alu_ready_percent = 100;
    rx_offer_at_once = 1'b1;
    wait_cycles(20);
    seen = onestep_seen;
    prepared = 0;
    terms = 0;
    send_onestep(0, slave, next_sequence[0]++, 0, 200);
    @(posedge clk);
    while (!rx_valid) @(posedge clk);
    start = cycle;
    while (!(tx_valid && onestep_request(
        tx
    )) && cycle < start + 5000) begin
      if (terms == 0 && ctx_valid && ctx.write && ctx.addr == ctx_domain_addr(0, 2'd2)) terms = cycle;
      @(posedge clk);
    end
    if (cycle >= start + 5000) begin
      fail("no one-step request within 5000 cycles");
    end else begin
      // The prepare started when count was ref_count - 64
      body = wc_tx_body_onestep_t'(tx.body);
      since_start = count - body.ref_count + COUNT_W'(64);
      prepared = cycle - longint'(since_start);
      if (prepared < start) prepared = 0;
      if ($countones(tx.port_mask) != 9) begin
        fail($sformatf("one-step request for %0d ports, expected 9", $countones(tx.port_mask)));
      end
      if (prepared == 0 || terms == 0) fail("no prepare start or terms seen before the request");
      onestep_offer_cycles.push_back(cycle - start);
      onestep_prepare_cycles.push_back(cycle - prepared);
      $display(
          "one-step timing: request for 9 ports %0d cycles after the offer, %0d after the prepare started, %0d after the Follow_Up terms",
          cycle - start, cycle - prepared, cycle - terms);
    end
    wait_cycles(20);
    if (onestep_seen != seen + 1) fail("the one-step Sync gave more than one request");
    rx_offer_at_once = 1'b0;
    msg.ctx_ready_percent = 80;
    pause_round();
  endtask

  // A port leaves the relays of a domain: it may miss their one-step requests
  // and gets none of their Follow_Ups
  function automatic void disturb_port(input int domain, input int port);
    foreach (info[k]) begin
      if (k / 65536 == domain) begin
        forbid_port[port_key(domain, 16'(k%65536), port)] = 1'b1;
        if (!onestep_mask_optional.exists(k)) onestep_mask_optional[k] = '0;
        onestep_mask_optional[k][port] = 1'b1;
      end
    end
  endfunction

  // One-step egress: one-step master ports get a one-step Sync request with its
  // slot values once the Follow_Up terms are ready, two-step ports at once.
  // Reports with and without fallback, dropped reports, a link down on a
  // one-step port, a slow transmit channel and a reset in mid-operation.
  task automatic test_onestep_tx();
    int slave0;
    int slave1;
    int down;
    slave0 = $urandom_range(NP - 1);
    slave1 = $urandom_range(NP - 1);
    set_roles(0, slave0, 7);
    set_roles(1, slave1, 9);
    msg.fallback_percent = 40;
    msg.drop_percent = 10;
    wait_cycles(20);
    for (int round = 0; round < 14; round++) begin
      regs.one_step_enable = MAX_PORTS'($urandom());
      if (round == 0) regs.one_step_enable = '1;
      set_roles(0, slave0, (round % 9) + 1);
      msg.tx_ready_percent = (round % 4 == 3) ? 20 : 80;
      alu_ready_percent = (round % 3 == 1) ? 30 : 70;
      wait_cycles(2);
      send_onestep(0, slave0, next_sequence[0]++, round % 2 == 1, 400);
      wait_cycles($urandom_range(150));

      // The relay of a two-step Sync stays two-step on one-step ports
      if (round % 3 == 0) relay_round(1, 300);
      else send_onestep(1, slave1, next_sequence[1]++, 1, 400);

      if (round == 5) begin
        // Link down on a one-step master port while its prepare may run
        down = -1;
        for (int p = 0; p < NP; p++) begin
          if (port_role[0][p] == ROLE_MASTER && regs.one_step_enable[p] && down < 0) down = p;
        end
        if (down >= 0) begin
          wait_cycles($urandom_range(60));
          port_up[down] = 1'b0;
          for (int d = 0; d < ND; d++) disturb_port(d, down);
          wait_cycles(200);
          port_up[down] = 1'b1;
        end
      end
      if (round == 9) begin
        // Reset while prepares and one-step requests are under way
        wait_cycles(40 + $urandom_range(60));
        rst_n <= 1'b0;
        wait_cycles(2);
        epoch++;
        reset_cycle = cycle;
        foreach (info[k]) info[k].relay = EXPECT_ANY;
        for (int d = 0; d < ND; d++) begin
          sync_expect[d].delete();
          servo_expect[d].delete();
        end
        rx_queue.delete();
        wait_cycles(2);
        rst_n <= 1'b1;
      end
      pause_round();
    end
    msg.tx_ready_percent = 80;
    alu_ready_percent = 70;
    if (onestep_seen == 0) fail("no one-step Sync was requested");
    onestep_timing(slave0);
    $display("one-step requests %0d, smallest reference count margin %0d", onestep_seen,
             onestep_margin_min);
  endtask

  // One-step requests held by a slow transmit channel. While a request is
  // offered, a port of it goes down, leaves the master role, or the domain's
  // grandmaster changes. Once a grandmaster change comes during the prepare,
  // before any request is shown.
  task automatic wait_onestep_offer(input int limit, output bit seen);
    longint unsigned start;
    start = cycle;
    seen  = 1'b0;
    while (cycle < start + limit && !seen) begin
      @(posedge clk);
      seen = tx_valid && onestep_request(tx);
    end
  endtask

  // A grandmaster change abandons the relay. Its one-step ports get no
  // Follow_Up, while a Follow_Up of a two-step port that already waits for the
  // transmit channel may still leave.
  function automatic void abandon_onestep(input int domain, input logic [15:0] sequence_id);
    info[info_key(domain, sequence_id)].relay = EXPECT_ANY;
    for (int p = 0; p < NP; p++) begin
      if (regs.one_step_enable[p]) forbid_port[port_key(domain, sequence_id, p)] = 1'b1;
    end
  endfunction

  task automatic test_onestep_hold();
    int slave;
    int victim;
    int cases[string];
    bit seen;
    logic [15:0] sequence_id;
    logic [MAX_PORTS-1:0] offered_mask;
    wc_tx_req_t offered;
    slave = $urandom_range(NP - 1);
    msg.fallback_percent = 30;
    msg.drop_percent = 5;
    wait_cycles(20);
    for (int round = 0; round < 16; round++) begin
      port_up = '1;
      set_roles(0, slave, 9);
      regs.one_step_enable = (round % 4 == 3) ? MAX_PORTS'($urandom()) | MAX_PORTS'(3) : '1;
      msg.onestep_ready_delay = 20 + $urandom_range(180);
      wait_cycles(2);
      sequence_id = next_sequence[0]++;
      send_onestep(0, slave, sequence_id, round % 2 == 1, 400);

      if (round % 5 == 4) begin
        // Grandmaster change while the prepare runs: no request may follow. The
        // prepare runs beside the Follow_Up terms, so the first change also
        // cuts off the servo sample of the pairing, and the others come after it.
        while (!os_alu_req_valid) @(posedge clk);
        if (round == 4) begin
          wait_cycles(1 + $urandom_range(4));
          if (servo_expect[0].size() != 0) cases["gm change during prepare and terms"]++;
        end else begin
          while (servo_expect[0].size() != 0) @(posedge clk);
          wait_cycles(1 + $urandom_range(2));
          cases["gm change during prepare"]++;
        end
        if (tx_valid && onestep_request(tx)) fail("prepare ended sooner than expected");
        grandmaster_change(0);
        abandon_onestep(0, sequence_id);
        wait_cycles(400);
        servo_expect[0].delete();
        if (onestep_requested.exists(info_key(0, sequence_id))) begin
          fail("one-step request after a grandmaster change during its prepare");
        end
        pause_round();
        continue;
      end

      wait_onestep_offer(3000, seen);
      if (!seen) begin
        fail("no one-step request offered");
        continue;
      end
      offered = tx;
      offered_mask = tx.port_mask;
      victim = -1;
      for (int p = 0; p < NP; p++) begin
        if (offered_mask[p] && (victim < 0 || $urandom_range(2) == 0)) victim = p;
      end
      wait_cycles(1 + $urandom_range(10));
      if (!(tx_valid && tx == offered)) fail("one-step request not held while tx_ready is low");
      unique case (round % 5)
        0: begin
          port_up[victim] = 1'b0;
          for (int d = 0; d < ND; d++) disturb_port(d, victim);
          cases["link down while offered"]++;
        end
        1: begin
          port_role[0][victim] = ROLE_DISABLED;
          disturb_port(0, victim);
          cases["role change while offered"]++;
        end
        2: begin
          grandmaster_change(0);
          abandon_onestep(0, sequence_id);
          cases["gm change while offered"]++;
        end
        default: cases["slow transmit channel"]++;
      endcase

      // The request stays as it was until taken
      while (tx_valid && onestep_request(
          tx
      )) begin
        if (tx != offered) fail("one-step request changed while offered");
        @(posedge clk);
      end
      wait_cycles(300);
      port_up = '1;
      pause_round();
    end
    msg.onestep_ready_delay = 0;
    foreach (cases[name]) $display("hold case %s: %0d", name, cases[name]);
    if (cases.size() != 6) fail("a hold case was not reached");

    // A grandmaster change while the request waits behind a Sync request of
    // another domain: the withdrawal goes first, so the request must be dropped
    begin
      int slave1;
      logic [15:0] waiting_sequence;
      bit waiting;
      int returns;
      int settled;
      slave1 = (slave + 1) % NP;
      set_roles(1, slave1, 3);
      port_up = '1;
      set_roles(0, slave, 9);
      regs.one_step_enable = '1;
      wait_cycles(20);
      waiting_sequence = next_sequence[0]++;
      send_onestep(0, slave, waiting_sequence, 0, 400);
      while (!os_alu_req_valid) @(posedge clk);
      msg.tx_ready_percent = 0;
      sequence_id = next_sequence[1]++;
      send_sync(1, slave1, sequence_id);

      // The prepare has its request once all seven of its ALU results are back. We give
      // it eight more cycles, with the Sync request of domain 1 still holding the channel.
      waiting = 1'b0;
      returns = 0;
      settled = 0;
      for (int c = 0; c < 300 && !waiting; c++) begin
        @(posedge clk);
        if (os_alu_rsp_valid) returns++;
        if (returns >= 7) settled++;
        waiting = settled > 8 && tx_valid && tx.kind == TXK_SYNC && !onestep_request(tx) &&
            tx.ref_id == sequence_id;
      end
      if (!waiting) fail("the one-step request never waited behind another request");
      grandmaster_change(0);
      abandon_onestep(0, waiting_sequence);
      wait_cycles(30);
      msg.tx_ready_percent = 80;
      wait_cycles(400);
      if (onestep_requested.exists(info_key(0, waiting_sequence))) begin
        fail("one-step request sent after the withdrawal of its Sync");
      end
      send_fup(1, slave1, sequence_id);
      pause_round();
    end

    // Every port sends one-step again
    port_up = '1;
    set_roles(0, slave, 9);
    regs.one_step_enable = '1;
    for (int round = 0; round < 3; round++) begin
      send_onestep(0, slave, next_sequence[0]++, round % 2 == 1, 400);
      pause_round();
    end
  endtask

  // ONE_STEP_ENABLE of master ports written while a one-step relay runs, in
  // both directions within each round: soon after the first look (before the
  // one-step request), while the request is offered, after it is taken with
  // the reports held back, and late in the relay. Whatever the register holds
  // when the reports come, a port must get a Follow_Up exactly for a Sync
  // that left two-step, which the Follow_Up checks and final_checks enforce.
  task automatic wait_first_look(input int from, output bit seen);
    longint unsigned start;
    start = cycle;
    seen  = 1'b0;
    while (!seen && cycle < start + 2000) begin
      @(posedge clk);
      for (int i = from; i < msg.tmr_set_log.size(); i++) begin
        if (msg.tmr_set_log[i].kind == TMR_FUP_TIMEOUT && !msg.tmr_set_log[i].stop &&
            msg.tmr_set_log[i].domain == 0)
          seen = 1'b1;
      end
    end
  endtask

  task automatic test_onestep_mode();
    int slave;
    int cases[string];
    int followed[string];
    slave = $urandom_range(NP - 1);
    msg.fallback_percent = 15;
    msg.drop_percent = 3;
    wait_cycles(20);
    for (int round = 0; round < 24; round++) begin
      logic [15:0] sequence_id;
      logic [MAX_PORTS-1:0] master;
      logic [MAX_PORTS-1:0] first_enable;
      logic [MAX_PORTS-1:0] flip;
      int ports[$];
      int stage;
      int from;
      bit seen;
      bit offered;
      stage = round % 4;
      set_roles(0, slave, 9);
      master = masters(port_role, 0, NP);
      for (int p = 0; p < NP; p++) if (master[p]) ports.push_back(p);
      ports.shuffle();

      // at least two one-step and one two-step master ports, one of each flipped
      first_enable = MAX_PORTS'($urandom());
      first_enable[ports[0]] = 1'b1;
      first_enable[ports[1]] = 1'b1;
      first_enable[ports[2]] = 1'b0;
      flip = MAX_PORTS'($urandom()) & master;
      flip[ports[0]] = 1'b1;
      flip[ports[1]] = 1'b0;
      flip[ports[2]] = 1'b1;
      regs.one_step_enable = first_enable;

      msg.onestep_ready_delay = (stage == 1) ? 150 : 0;
      msg.send_delay_max = (stage == 0) ? 10 : 60;
      msg.report_delay_max = (stage == 0) ? 20 : 120;
      for (int p = 0; p < NP; p++) msg.report_hold[p] = (stage == 2) ? 300 : 0;
      wait_cycles(2);
      from = msg.tmr_set_log.size();
      sequence_id = next_sequence[0]++;
      send_onestep(0, slave, sequence_id, round % 2 == 1, 400);
      wait_first_look(from, seen);
      if (!seen) begin
        fail("first look of a one-step Sync not seen");
        continue;
      end

      offered = 1'b0;
      unique case (stage)
        0: wait_cycles($urandom_range(12));
        1: begin
          wait_onestep_offer(3000, seen);
          wait_cycles(1 + $urandom_range(20));
          offered = seen && tx_valid && onestep_request(tx);
        end
        2: begin
          while (!onestep_requested.exists(info_key(0, sequence_id)) && cycle < 1_000_000_000)
            @(posedge clk);
          wait_cycles($urandom_range(40));
        end
        default: begin
          while (!onestep_requested.exists(info_key(0, sequence_id))) @(posedge clk);
          wait_cycles(300 + $urandom_range(600));
        end
      endcase
      if (stage == 0 && onestep_requested.exists(info_key(0, sequence_id))) begin
        fail("the one-step request was taken before the early change");
      end
      regs.one_step_enable = first_enable ^ flip;
      pause_round();

      // What each flipped port sent, by the register at the first look and after
      foreach (msg.sent[k]) begin
        int port;
        string name;
        port = k / 1048576;
        if ((k / 65536) % 16 != 0 || msg.sent[k].ref_id != sequence_id || !flip[port]) continue;
        if (msg.sent[k].dropped || !msg.sent[k].reported) continue;
        name = "";
        if (!first_enable[port]) begin
          if (!msg.sent[k].one_step) name = "set after the first look, sent two-step";
        end else if (!msg.sent[k].one_step) begin
          if (offered) name = "cleared while the request was offered, sent two-step";
          else if (stage == 0) name = "cleared before the request, sent two-step";
        end else if (!msg.sent[k].fallback && stage >= 2) begin
          name = "cleared after the request was taken, sent one-step";
        end
        if (name != "") begin
          cases[name]++;
          followed[name] += msg.sent[k].followed;
        end
      end
    end
    msg.onestep_ready_delay = 0;
    msg.send_delay_max = 60;
    msg.report_delay_max = 120;
    for (int p = 0; p < NP; p++) msg.report_hold[p] = 0;
    foreach (cases[name]) begin
      $display("mode case %s: %0d Syncs, %0d Follow_Ups", name, cases[name], followed[name]);
    end
    if (cases.size() != 4) fail("a mode change case was not reached");
  endtask

  // One-step relays whose reference count and stamp lie in different seconds,
  // with negative and positive incoming corrections and large rate offsets
  task automatic test_onestep_rollover();
    int slave;
    slave = $urandom_range(NP - 1);
    set_roles(0, slave, 9);
    msg.fallback_percent = 20;
    msg.send_delay_max   = 300;
    wait_cycles(20);
    for (int round = 0; round < 24; round++) begin
      regs.one_step_enable = (round % 3 == 2) ? MAX_PORTS'($urandom()) : '1;
      set_clock_before_rollover(250 + $urandom_range(600));
      send_onestep(0, slave, next_sequence[0]++, round % 2 == 0, 900);
      pause_round();
    end
    $display("one-step frames %0d, %0d with a second boundary between reference and stamp",
             onestep_frames, onestep_frames_rollover);
    if (onestep_frames_rollover == 0) begin
      fail("no one-step frame had a second boundary between its reference count and its stamp");
    end
  endtask

  // One-step origination: two grandmaster domains with one-step ports beside a
  // relaying domain, fallback and dropped reports, anchors moved, a slow ALU
  task automatic test_onestep_origin();
    int slave1;
    units_t start;
    gm.owned[0] = 1'b1;
    gm.owned[2] = 1'b1;
    gm.reanchor_min = 40;
    gm.reanchor_max = 400;
    gm.rate_changes = 1'b1;
    set_roles(0, -1, 4);
    set_roles(2, -1, 9);
    slave1 = $urandom_range(NP - 1);
    set_roles(1, slave1, 6);
    regs.one_step_enable = '1;
    msg.drop_percent = 5;
    msg.fallback_percent = 30;
    msg.send_delay_max = 200;
    start = units_t'($urandom_range(100000) + 1000) * SECOND_UNITS + SECOND_UNITS -
        units_t'(3000 + $urandom_range(2000)) * NS_UNITS + units_t'($urandom_range(65535));
    gm.start_clock(0, start, random_rate(200));
    gm.start_clock(2, units_t'({$urandom(), $urandom()}) & 128'hFFFF_FFFF_FFFF, random_rate(300));
    gm_self[0] = 1'b1;
    gm_self[2] = 1'b1;
    msg.sync_interval_cycles[0] = 2000;
    msg.sync_interval_cycles[2] = 1500;
    for (int round = 0; round < 16; round++) begin
      wait_origin(0);
      alu_ready_percent = (round % 3 == 1) ? 30 : 70;
      msg.tx_ready_percent = (round % 5 == 4) ? 20 : 80;
      if (round % 2 == 0) relay_round(1, 300);
      else send_onestep(1, slave1, next_sequence[1]++, 1, 400);
      wait_cycles(900);

      // Roles change only between a Follow_Up and the next tick. The one-step
      // ports change with the ticks of both domains stopped and their relays done.
      set_roles(0, -1, (round % 9) + 1);
      if (round % 4 == 3) begin
        msg.sync_interval_cycles[0] = 0;
        msg.sync_interval_cycles[2] = 0;
        wait_cycles(3000);
        regs.one_step_enable = (round % 8 == 3) ? MAX_PORTS'($urandom()) : '1;
        msg.sync_interval_cycles[0] = 2000;
        msg.sync_interval_cycles[2] = 1500;
      end
      pause_round();
    end
    msg.sync_interval_cycles[0] = 0;
    msg.sync_interval_cycles[2] = 0;
    wait_cycles(3000);
    $display(
        "one-step origin: %0d and %0d Syncs, %0d and %0d one-step requests, %0d frames, worst %0.3f units",
        gm.syncs[0], gm.syncs[2], gm.onestep_requests[0], gm.onestep_requests[2],
        gm.onestep_frames, gm.onestep_worst);
    if (gm.onestep_requests[0] == 0 || gm.onestep_requests[2] == 0) fail("no one-step origination");
    if (gm.onestep_frames == 0) fail("no originated one-step frame was checked");
    if (gm.fups[0] == 0 || gm.fups[2] == 0)
      fail("no originated Follow_Up of a fallback or two-step port");
  endtask

  task automatic test_fup_faults();
    int slave;
    logic [15:0] first;
    slave = $urandom_range(NP - 1);
    set_roles(0, slave, 5);
    msg.fup_timeout_cycles = 3000;
    wait_cycles(20);
    first = next_sequence[0];

    // Early, nothing held
    send_discarded_fup(0, slave, first, RSN_FUP_EARLY);
    wait_rx_idle();

    // Paired, then duplicated
    send_sync(0, slave, first);
    wait_cycles(100);
    send_fup(0, slave, first);
    wait_cycles(300);
    send_discarded_fup(0, slave, first, RSN_FUP_DUPLICATE);
    pause_round();

    // Replaced Sync and its late Follow_Up
    send_sync(0, slave, first + 16'd1);
    wait_cycles(300);
    send_sync(0, slave, first + 16'd2);
    expected_reason[RSN_REPLACED]++;
    wait_cycles(100);
    send_discarded_fup(0, slave, first + 16'd1, RSN_FUP_LATE);
    send_fup(0, slave, first + 16'd2);
    pause_round();

    // Early, newer than the paired Sync
    send_discarded_fup(0, slave, first + 16'd5, RSN_FUP_EARLY);
    wait_rx_idle();

    // Lost Follow_Up, then late after the timeout, then an old one
    send_sync(0, slave, first + 16'd3);
    wait_cycles(3600);
    expected_reason[RSN_FUP_TIMEOUT]++;
    send_discarded_fup(0, slave, first + 16'd3, RSN_FUP_LATE);
    send_discarded_fup(0, slave, first, RSN_FUP_LATE);
    wait_rx_idle();

    // Older Follow_Up while a Sync is held, then the right one
    send_sync(0, slave, first + 16'd6);
    send_discarded_fup(0, slave, first + 16'd4, RSN_FUP_LATE);
    wait_cycles(50);
    send_fup(0, slave, first + 16'd6);
    pause_round();
    next_sequence[0] = first + 16'd7;
    relay_round(0);
    pause_round();
  endtask

  task automatic test_rollover();
    int slave;
    regs.ingress_latency = '0;
    regs.egress_latency = '0;
    msg.send_delay_max = 8;
    slave = $urandom_range(NP - 1);
    set_roles(0, slave, 6);
    for (int p = 0; p < NP; p++) begin
      pdelay.neighbor_rate[p]   = random_rate(900);
      pdelay.mean_link_delay[p] = 64'($urandom_range(50_000 * 65536));
    end
    wait_cycles(20);
    for (int round = 0; round < 10; round++) begin
      set_clock_before_rollover(2 + $urandom_range(25));
      @(posedge clk);
      relay_round(0, 300, 1, 900);
      pause_round();
    end
    foreach (msg.sent[k]) begin
      int key;
      key = info_key(0, msg.sent[k].ref_id);
      if (info.exists(
              key
          ) && msg.sent[k].followed != 0 &&
              info[key].ingress / SECOND_UNITS != msg.sent[k].egress / SECOND_UNITS) begin
        rollover_relays++;
      end
    end
    if (rollover_relays == 0) fail("no relay had ingress and egress in different seconds");
    $display("relays across a second boundary: %0d", rollover_relays);
  endtask

  // Follow_Up timer stops of a domain since the given log entry
  function automatic int fup_timer_stops(input int domain, input int from);
    int n;
    n = 0;
    for (int i = from; i < msg.tmr_set_log.size(); i++) begin
      wc_tmr_evt_t set;
      set = msg.tmr_set_log[i];
      if (set.kind == TMR_FUP_TIMEOUT && set.domain == DOMAIN_W'(domain) && set.stop) n++;
    end
    return n;
  endfunction

  // Sync receipt timer stops of a domain since from, and the port of the last one
  function automatic int rx_timer_stops(input int domain, input int from, output int port);
    int n;
    n = 0;
    port = -1;
    for (int i = from; i < msg.tmr_set_log.size(); i++) begin
      wc_tmr_evt_t set;
      set = msg.tmr_set_log[i];
      if (set.kind == TMR_SYNC_RX_TIMEOUT && set.domain == DOMAIN_W'(domain) && set.stop) begin
        n++;
        port = set.port;
      end
    end
    return n;
  endfunction

  // Follow_Up timer stops per domain since from, against the expected count
  task automatic check_fup_stops(input string what, input int from, input int domain,
                                 input int expected);
    for (int d = 0; d < ND; d++) begin
      int want;
      want = (d == domain) ? expected : 0;
      if (fup_timer_stops(d, from) != want) begin
        fail($sformatf(
             "%s: %0d Follow_Up timer stops in domain %0d, expected %0d",
             what,
             fup_timer_stops(
                 d, from
             ),
             d,
             want
             ));
      end
    end
  endtask

  task automatic test_timeout();
    int stops_from;
    int slave;
    int held;
    int late;
    logic [15:0] sequence_id;
    logic [MAX_PORTS-1:0] mask;
    slave = $urandom_range(NP - 1);
    set_roles(1, slave, 5);
    msg.sync_timeout_cycles = 8000;
    wait_cycles(20);
    relay_round(1);
    pause_round();
    relay_round(1);
    pause_round();

    // One master port keeps its Sync pending, another reports after the timeout
    mask = masters(port_role, 1, NP);
    held = -1;
    late = -1;
    for (int p = 0; p < NP; p++) begin
      if (mask[p] && held < 0) held = p;
      else if (mask[p] && late < 0) late = p;
    end
    msg.send_hold[held] = 1_000_000;
    msg.report_hold[late] = 9000;
    sequence_id = next_sequence[1];
    forbid_port[port_key(1, sequence_id, held)] = 1'b1;
    forbid_port[port_key(1, sequence_id, late)] = 1'b1;
    relay_round(1);
    sync_expect[1].push_back('{mask, 16'd0, 1'b1});
    expected_reason[RSN_SYNC_TIMEOUT]++;
    irq_expected++;

    // The pairing already stopped the Follow_Up timer, so the timeout stops none
    wait_rx_idle();
    wait_cycles(100);
    stops_from = msg.tmr_set_log.size();
    wait_cycles(12000);
    check_fup_stops("receipt timeout after pairing", stops_from, 1, 0);
    if (!msg.sent.exists(
            msg.key(late, 1, msg.next_sequence[late][1] - 16'd1)
        ) || !msg.sent[msg.key(
            late, 1, msg.next_sequence[late][1]-16'd1
        )].reported) begin
      fail("late report was not delivered");
    end
    msg.send_hold[held]   = 0;
    msg.report_hold[late] = 0;
    for (int round = 0; round < 3; round++) begin
      relay_round(1);
      pause_round();
    end

    // Receipt timeout with the Sync still held. The Follow_Up timer runs longer
    // than the receipt timer here, so only the timeout can stop it.
    msg.fup_timeout_cycles = 20000;
    sequence_id = next_sequence[1]++;
    send_sync(1, slave_of(1), sequence_id);
    wait_rx_idle();
    wait_cycles(100);
    stops_from = msg.tmr_set_log.size();
    sync_expect[1].push_back('{masters(port_role, 1, NP), 16'd0, 1'b1});
    expected_reason[RSN_SYNC_TIMEOUT]++;
    irq_expected++;
    wait_cycles(9000);
    check_fup_stops("receipt timeout with a Sync held", stops_from, 1, 1);
    msg.fup_timeout_cycles = 6000;
    wait_cycles(12000);
    for (int round = 0; round < 2; round++) begin
      relay_round(1);
      pause_round();
    end
  endtask

  task automatic test_dr8();
    int stops_from;
    int stop_port;
    int slave;
    int other;
    int dropped_port;
    int passive_port;
    logic [15:0] sequence_id;
    logic [MAX_PORTS-1:0] mask;
    slave = $urandom_range(NP - 1);
    set_roles(0, slave, 5);
    wait_cycles(20);
    relay_round(0);
    pause_round();

    // One master port loses its link and another leaves the master role
    mask = masters(port_role, 0, NP);
    dropped_port = -1;
    passive_port = -1;
    for (int p = 0; p < NP; p++) begin
      if (mask[p] && dropped_port < 0) dropped_port = p;
      else if (mask[p] && passive_port < 0) passive_port = p;
    end
    sequence_id = next_sequence[0]++;
    send_sync(0, slave, sequence_id);
    wait_cycles(20 + $urandom_range(100));
    port_up[dropped_port] = 1'b0;
    port_role[0][passive_port] = ROLE_PASSIVE;
    forbid_port[port_key(0, sequence_id, dropped_port)] = 1'b1;
    forbid_port[port_key(0, sequence_id, passive_port)] = 1'b1;
    wait_cycles($urandom_range(100));
    send_fup(0, slave, sequence_id);
    pause_round();
    port_up[dropped_port] = 1'b1;
    port_role[0][passive_port] = ROLE_MASTER;
    wait_cycles(10);
    relay_round(0);
    pause_round();

    // Slave port change between Sync and Follow_Up
    sequence_id = next_sequence[0]++;
    send_sync(0, slave, sequence_id);
    wait_cycles(60);
    mask  = masters(port_role, 0, NP);
    other = -1;
    for (int p = 0; p < NP; p++) if (mask[p] && other < 0) other = p;
    stops_from = msg.tmr_set_log.size();
    port_role[0][other] = ROLE_SLAVE;
    port_role[0][slave] = ROLE_MASTER;
    sync_expect[0].push_back('{masters(port_role, 0, NP), 16'd0, 1'b1});
    wait_cycles(20);
    send_discarded_fup(0, slave, sequence_id, RSN_NOT_SLAVE);
    wait_rx_idle();
    if (fup_timer_stops(0, stops_from) != 1) begin
      fail($sformatf(
           "slave change with a Sync held: %0d Follow_Up timer stops, expected 1",
           fup_timer_stops(
               0, stops_from
           )
           ));
    end
    if (rx_timer_stops(0, stops_from, stop_port) != 1 || stop_port != slave) begin
      fail($sformatf(
           "slave change: %0d receipt timer stops (port %0d), expected 1 on port %0d",
           rx_timer_stops(
               0, stops_from, stop_port
           ),
           stop_port,
           slave
           ));
    end
    slave = other;
    relay_round(0);
    pause_round();

    // Grandmaster change between Sync and Follow_Up
    sequence_id = next_sequence[0]++;
    send_sync(0, slave, sequence_id);
    wait_cycles(60);
    stops_from   = msg.tmr_set_log.size();
    grandmaster_change(0);
    wait_cycles(20);
    send_discarded_fup(0, slave, sequence_id, RSN_FUP_EARLY);
    wait_rx_idle();
    if (fup_timer_stops(0, stops_from) != 1) begin
      fail($sformatf(
           "grandmaster change with a Sync held: %0d Follow_Up timer stops, expected 1",
           fup_timer_stops(
               0, stops_from
           )
           ));
    end

    // The slave port is unchanged, so its receipt timer runs on
    if (rx_timer_stops(0, stops_from, stop_port) != 0) begin
      fail("grandmaster change stopped the receipt timer of the slave port");
    end
    relay_round(0);
    pause_round();
  endtask

  task automatic test_nonslave();
    int slave;
    int master;
    int disabled;
    logic [MAX_PORTS-1:0] mask;
    slave = $urandom_range(NP - 1);
    set_roles(0, slave, 4);
    set_roles(3, (slave + 3) % NP, 3);
    wait_cycles(20);
    mask = masters(port_role, 0, NP);
    master = -1;
    disabled = -1;
    for (int p = 0; p < NP; p++) begin
      if (mask[p] && master < 0) master = p;
      if (port_role[0][p] == ROLE_DISABLED && disabled < 0) disabled = p;
    end
    for (int round = 0; round < 4; round++) begin
      send_sync(0, master, next_sequence[0] + 16'd100, 1, 0);
      expected_reason[RSN_NOT_SLAVE]++;
      send_sync(0, disabled, next_sequence[0] + 16'd101, 1, 0);
      expected_reason[RSN_NOT_SLAVE]++;
      send_discarded_fup(0, master, next_sequence[0], RSN_NOT_SLAVE);
      send_onestep(0, master, next_sequence[0] + 16'd102, 0, 200, 0);
      expected_reason[RSN_NOT_SLAVE]++;
      relay_round(0);
      relay_round(3);
      send_discarded_fup(3, slave, next_sequence[3], RSN_NOT_SLAVE);
      pause_round();
    end
  endtask

  task automatic test_dropped();
    set_roles(0, $urandom_range(NP - 1), 7);
    set_roles(2, $urandom_range(NP - 1), 5);
    msg.drop_percent = 30;
    wait_cycles(20);
    for (int round = 0; round < 10; round++) begin
      relay_round(0);
      relay_round(2);
      pause_round();
    end
  endtask

  // Duplicated reports, and one port whose reports come after the next Sync is
  // taken. That port still gets every Follow_Up.
  task automatic test_reports();
    int slave;
    int slow;
    logic [MAX_PORTS-1:0] mask;
    slave = $urandom_range(NP - 1);
    set_roles(0, slave, 6);
    msg.duplicate_percent = 40;
    msg.drop_percent = 10;
    mask = masters(port_role, 0, NP);
    slow = -1;
    for (int p = 0; p < NP; p++) if (mask[p] && slow < 0) slow = p;
    msg.report_hold[slow] = 3600;
    wait_cycles(20);
    for (int round = 0; round < 10; round++) begin
      relay_round(0);
      wait_cycles(3000);
    end
    msg.report_hold[slow] = 0;
    wait_cycles(4000);
  endtask

  task automatic test_domains();
    set_roles(0, $urandom_range(NP - 1), 9);
    for (int d = 1; d < ND; d++) set_roles(d, $urandom_range(NP - 1), 3 + $urandom_range(6));
    msg.tx_ready_percent = 30;
    msg.ctx_ready_percent = 40;
    msg.cnt_ready_percent = 30;
    msg.tmr_ready_percent = 30;
    alu_ready_percent = 40;
    wait_cycles(20);
    fork
      for (int round = 0; round < 10; round++) begin
        relay_round(0, 500);
        pause_round();
      end
      begin
        wait_cycles($urandom_range(60));
        for (int round = 0; round < 10; round++) begin
          relay_round(1, 500);
          pause_round();
        end
      end
      begin
        wait_cycles($urandom_range(60));
        for (int round = 0; round < 10; round++) begin
          relay_round(2, 500);
          pause_round();
        end
      end
      begin
        wait_cycles($urandom_range(60));
        for (int round = 0; round < 10; round++) begin
          relay_round(3, 500);
          pause_round();
        end
      end
    join
  endtask

  task automatic test_reset();
    int slave0;
    int slave1;
    slave0 = $urandom_range(NP - 1);
    slave1 = $urandom_range(NP - 1);
    set_roles(0, slave0, 6);
    set_roles(1, slave1, 8);
    wait_cycles(20);
    for (int round = 0; round < 8; round++) begin
      relay_round(0, 300);
      relay_round(1, 300);
      if (round == 3 || round == 5) begin
        wait_cycles($urandom_range(300));
        rst_n <= 1'b0;
        @(posedge clk);
        epoch++;
        reset_cycle = cycle;
        foreach (info[k]) info[k].relay = EXPECT_ANY;
        for (int d = 0; d < ND; d++) begin
          sync_expect[d].delete();
          servo_expect[d].delete();
        end
        rx_queue.delete();
        wait_cycles(2 + $urandom_range(5));

        // This Sync is presented in the first cycle after reset
        relay_round(0, 0);
        @(posedge clk);
        rst_n <= 1'b1;
      end
      pause_round();
    end
  endtask

  // Follow_Ups withdrawn by dispatch while their pairing waits: for the loader
  // to drain, for the context port, and with the write of word 0 raised
  task automatic test_withdraw();
    int slave0;
    int slave1;
    int master0;
    logic [15:0] sequence0;
    logic [15:0] sequence1;
    logic [MAX_PORTS-1:0] mask;
    string cases[4] = '{"SQ_PAIR_WAIT", "SQ_PAIR_BANK", "word 0 write raised",
                        "bank word 0 write raised"};
    slave0 = $urandom_range(NP - 1);
    slave1 = (slave0 + 1 + $urandom_range(NP - 2)) % NP;
    set_roles(0, slave0, 4);
    set_roles(1, slave1, 4);
    mask = masters(port_role, 0, NP);
    master0 = -1;
    for (int p = 0; p < NP; p++) if (mask[p] && master0 < 0) master0 = p;
    rx_withdraw_after = 4;
    wait_cycles(20);
    relay_round(0);
    relay_round(1);
    pause_round();

    // Drain held by the Follow_Up job of domain 1, stalled on the ALU
    sequence0 = next_sequence[0]++;
    sequence1 = next_sequence[1]++;
    send_sync(0, slave0, sequence0);
    send_sync(1, slave1, sequence1);
    wait_cycles(600);
    send_fup(1, slave1, sequence1);
    while (rx_queue.size() != 0) @(posedge clk);
    alu_ready_percent = 0;
    send_fup(0, slave0, sequence0);
    send_discarded_fup(0, master0, sequence0, RSN_NOT_SLAVE);
    wait_cycles(80);
    alu_ready_percent = 70;
    pause_round();

    // Context port held by the ingress write of domain 1
    sequence0 = next_sequence[0]++;
    sequence1 = next_sequence[1]++;
    send_sync(0, slave0, sequence0);
    wait_cycles(600);
    msg.hold_ctx_write(ctx_relay_addr(1, '0, 1'b1), 40, BANK_WORD_MASK);
    send_sync(1, slave1, sequence1);
    do @(posedge clk); while (!(ctx_valid && ctx.write && is_bank_word(ctx.addr, 1, 1'b1)));
    send_fup(0, slave0, sequence0);
    send_discarded_fup(0, master0, sequence0, RSN_NOT_SLAVE);
    pause_round();
    send_fup(1, slave1, sequence1);
    pause_round();

    // Write of domain word 0 raised and held, then the write of bank word 0
    sequence0 = next_sequence[0]++;
    send_sync(0, slave0, sequence0);
    wait_cycles(600);
    msg.hold_ctx_write(ctx_domain_addr(0, 2'd0), 12);
    send_fup(0, slave0, sequence0);
    send_discarded_fup(0, master0, sequence0, RSN_NOT_SLAVE);
    pause_round();
    sequence0 = next_sequence[0]++;
    send_sync(0, slave0, sequence0);
    wait_cycles(600);
    msg.hold_ctx_write(ctx_relay_addr(0, '0, 1'b0), 12, BANK_WORD_MASK);
    send_fup(0, slave0, sequence0);
    send_discarded_fup(0, master0, sequence0, RSN_NOT_SLAVE);
    pause_round();

    // One-step Sync withdrawn before its second look and its domain cleared by
    // a grandmaster change before it is offered again. Its relay is withdrawn
    // and the Sync, back on offer, is discarded as a late Follow_Up.
    alu_ready_percent = 0;
    rx_hold_at_withdrawal = 1'b1;
    sequence0 = next_sequence[0]++;
    send_onestep(0, slave0, sequence0);
    for (int wait_count = 0; wait_count < 200 && !rx_hold; wait_count++) @(posedge clk);
    if (!rx_hold) fail("one-step Sync not withdrawn while its ingress job waits");
    wait_cycles(4);
    grandmaster_change(0);
    abandon_onestep(0, sequence0);
    void'(servo_expect[0].pop_back());
    expected_reason[RSN_FUP_LATE]++;
    wait_cycles(40);
    alu_ready_percent = 70;
    rx_hold = 1'b0;
    rx_hold_at_withdrawal = 1'b0;
    pause_round();

    // Plain rounds with withdrawals still on
    for (int round = 0; round < 4; round++) begin
      relay_round(0);
      relay_round(1);
      pause_round();
    end

    foreach (withdrawals[where]) $display("withdrawals in %s: %0d", where, withdrawals[where]);
    foreach (cases[i]) if (!withdrawals.exists(cases[i])) fail({"no withdrawal in ", cases[i]});
  endtask

  // Directed slot timing: fixed latencies, and the context port stalled by hand
  // wc_sync internals kept: no port shows a job that waits behind the context port
  function automatic string job_state(input int slot);
    case (slot)
      0: return dut.jobs.g_job[0].job.state.name();
      1: return dut.jobs.g_job[1].job.state.name();
      default: return dut.jobs.g_job[2].job.state.name();
    endcase
  endfunction

  task automatic quiet_models();
    alu_ready_percent = 100;
    msg.tx_ready_percent = 100;
    msg.ctx_ready_percent = 100;
    msg.send_delay_max = 0;
    msg.report_delay_max = 0;
    for (int p = 0; p < NP; p++) port_role[0][p] = ROLE_DISABLED;
  endtask

  // Ready for one cycle, so the request on the port is taken and the next
  // one is chosen and held
  task automatic ctx_grant_one();
    msg.ctx_stall <= 1'b0;
    @(posedge clk);
    msg.ctx_stall <= 1'b1;
    @(posedge clk);
  endtask

  task automatic wait_for(input string what, input int limit, ref bit done);
    for (int c = 0; c < limit && !done; c++) @(posedge clk);
    if (!done) fail({"scenario step not reached: ", what});
  endtask

  // Stale record write. Sync A's port job for port_b waits in slot 2 on its
  // record write while slots 0 and 1 hold the context port. Sync B replaces A,
  // and B's port job for port_b must be the only one to write the record.
  bit stale_wait_seen = 1'b0;
  bit step_done = 1'b0;

  always @(posedge clk) begin
    for (int j = 0; j < 3; j++) begin
      string state;
      logic  held;
      state = job_state(j);
      held  = dut.jobs.arbiter.ctx_locked && dut.jobs.arbiter.ctx_locked_source == 3'(2 + j);
      if (rst_n && state == "JS_RECORD_WRITE" && dut.job_stale[j] && !held) stale_wait_seen = 1'b1;
    end
  end

  task automatic test_stale_write();
    int slave;
    int port_a;
    int port_b;
    logic [15:0] sequence_a;
    logic [15:0] sequence_b;
    quiet_models();
    slave = 0;
    port_a = 3;
    port_b = 6;
    port_role[0][slave] = ROLE_SLAVE;
    port_role[0][port_a] = ROLE_MASTER;
    port_role[0][port_b] = ROLE_MASTER;
    wait_cycles(20);
    relay_round(0);
    pause_round();

    // A's ingress write holds the port, its port jobs take slots 1 and 2
    msg.ctx_stall <= 1'b1;
    sequence_a = next_sequence[0]++;
    send_sync(0, slave, sequence_a);
    step_done = 1'b0;
    fork
      begin
        string states;
        do begin
          @(posedge clk);
          states = {job_state(0), job_state(1), job_state(2)};
        end while (states != "JS_INGRESS_WRITEJS_RECORD_WRITEJS_RECORD_WRITE");
        step_done = 1'b1;
      end
    join_none
    wait_for("A's jobs on the context port", 400, step_done);
    if (dut.jobs.job_port[2] != PORT_W'(port_b)) fail("A's job for port_b is not in slot 2");
    ctx_grant_one();

    // B replaces A while A's record write of port_a holds the port
    msg.report_hold[port_a] = 600;
    sequence_b = next_sequence[0]++;
    expected_reason[RSN_REPLACED]++;
    send_sync(0, slave, sequence_b);
    step_done = 1'b0;
    fork
      begin
        string state;
        do begin
          @(posedge clk);
          state = job_state(0);
        end while (!(state == "JS_INGRESS_WRITE" && dut.jobs.job_gen[0] == dut.control.gen[0]));
        step_done = 1'b1;
      end
    join_none
    wait_for("B's ingress write", 400, step_done);
    msg.report_hold[port_a] = 0;
    ctx_grant_one();

    // B's port job for port_b reaches its record write
    step_done = 1'b0;
    fork
      begin
        bit found;
        found = 1'b0;
        while (!found) begin
          @(posedge clk);
          for (int j = 0; j < 3; j++) begin
            string state;
            state = job_state(j);
            if (state == "JS_RECORD_WRITE" && !dut.job_stale[j] && dut.jobs.job_port[j] == PORT_W'(port_b))
              found = 1'b1;
          end
        end
        step_done = 1'b1;
      end
    join_none
    wait_for("B's record write of port_b", 400, step_done);
    repeat (4) ctx_grant_one();
    msg.ctx_stall <= 1'b0;
    if (!stale_wait_seen) fail("no stale job waited on a record write");

    wait_cycles(100);
    send_fup(0, slave, sequence_b);
    pause_round();
    relay_round(0);
    pause_round();
  endtask

  // Reload that meets a clearing. Sync A's report of port_a comes after Sync C
  // has paired, while domain 1 is loaded, so the loader brings A's context back
  // from its bank for it. The last word of that reload returns in the cycle
  // where a grandmaster change clears domain 0 and ends A's relays. Port_a then
  // gets no Follow_Up for A or C, and every port gets its Follow_Ups for D.
  bit reload_clear_seen = 1'b0;

  // wc_sync internals kept: no port shows which relay is loaded or that a reload waits
  always @(posedge clk) begin
    if (rst_n && dut.loaded.loader.name() == "LD_WAIT" && dut.loaded.loader_got == 2'b11 &&
        dut.domain_clear[dut.loaded.loader_domain] &&
        dut.loaded.loader_gen != dut.domain_gen[dut.loaded.loader_domain] &&
        dut.context_domain != dut.loaded.loader_domain) begin
      reload_clear_seen = 1'b1;
    end
  end

  task automatic test_reload_clear();
    int slave0;
    int slave1;
    int port_a;
    int port_b;
    logic [15:0] sequence_a;
    logic [15:0] sequence_b;
    logic [15:0] sequence_c;
    logic [15:0] sequence_d;
    quiet_models();
    slave0 = 0;
    slave1 = 1;
    port_a = 4;
    port_b = 7;
    for (int p = 0; p < NP; p++) port_role[1][p] = ROLE_DISABLED;
    port_role[0][slave0] = ROLE_SLAVE;
    port_role[0][port_a] = ROLE_MASTER;
    port_role[1][slave1] = ROLE_SLAVE;
    port_role[1][port_b] = ROLE_MASTER;
    wait_cycles(20);
    relay_round(0);
    relay_round(1);
    pause_round();

    // A pairs while its report of port_a is held back, then C pairs
    msg.report_hold[port_a] = 3000;
    sequence_a = next_sequence[0]++;
    send_sync(0, slave0, sequence_a);
    wait_cycles(40);
    msg.report_hold[port_a] = 0;
    send_fup(0, slave0, sequence_a);
    wait_rx_idle();
    wait_cycles(200);
    sequence_c = next_sequence[0]++;
    send_sync(0, slave0, sequence_c);
    wait_cycles(100);
    send_fup(0, slave0, sequence_c);
    wait_rx_idle();
    wait_cycles(300);

    // Domain 1 pairs and stays loaded
    sequence_b = next_sequence[1]++;
    send_sync(1, slave1, sequence_b);
    wait_cycles(100);
    send_fup(1, slave1, sequence_b);
    wait_rx_idle();
    wait_cycles(300);
    if (dut.context_domain != DOMAIN_W'(1)) fail("domain 1 is not loaded");

    // A's late report waits for A's context, and the reload waits for data
    msg.ctx_rsp_hold <= 1'b1;
    step_done = 1'b0;
    fork
      begin
        while (dut.loaded.loader.name() != "LD_WAIT") @(posedge clk);
        step_done = 1'b1;
      end
    join_none
    wait_for("reload of A's context", 4000, step_done);
    wait_cycles(8);

    // The two words return in the cycles after the release, and the clearing
    // follows the grandmaster change by one cycle
    forbid_port[port_key(0, sequence_a, port_a)] = 1'b1;
    forbid_port[port_key(0, sequence_c, port_a)] = 1'b1;
    sync_expect[0].push_back('{masters(port_role, 0, NP), 16'd0, 1'b1});
    @(negedge clk);
    msg.ctx_rsp_hold = 1'b0;
    @(negedge clk);
    @(negedge clk);
    gm_change[0] = 1'b1;
    @(negedge clk);
    gm_change[0] = 1'b0;
    wait_cycles(20);
    if (!reload_clear_seen) fail("reload did not end in the cycle of the clearing");

    wait_cycles(300);
    sequence_d = next_sequence[0]++;
    send_sync(0, slave0, sequence_d);
    wait_cycles(300);
    send_fup(0, slave0, sequence_d);
    pause_round();
    relay_round(0);
    relay_round(1);
    pause_round();
  endtask

  // Grandmaster domains 0 and 2 originate at their intervals while domain 1
  // relays. Anchors move along their lines (rate changes included) so that
  // egress conversions meet new anchors, domain 0 crosses a second boundary,
  // and reports are dropped and duplicated.
  task automatic wait_origin(input int domain);
    int unsigned seen;
    seen = gm.syncs[domain];
    while (gm.syncs[domain] == seen) @(posedge clk);
  endtask

  task automatic test_origin();
    int slave1;
    units_t start;
    gm.owned[0] = 1'b1;
    gm.owned[2] = 1'b1;
    gm.reanchor_min = 40;
    gm.reanchor_max = 400;
    gm.rate_changes = 1'b1;
    set_roles(0, -1, 4);
    set_roles(2, -1, 9);
    slave1 = $urandom_range(NP - 1);
    set_roles(1, slave1, 6);
    msg.drop_percent = 5;
    msg.duplicate_percent = 5;
    start = units_t'($urandom_range(100000) + 1000) * SECOND_UNITS + SECOND_UNITS -
        units_t'(3000 + $urandom_range(2000)) * NS_UNITS + units_t'($urandom_range(65535));
    gm.start_clock(0, start, random_rate(200));
    gm.start_clock(2, units_t'({$urandom(), $urandom()}) & 128'hFFFF_FFFF_FFFF, random_rate(300));
    gm_self[0] = 1'b1;
    gm_self[2] = 1'b1;
    msg.sync_interval_cycles[0] = 2000;
    msg.sync_interval_cycles[2] = 1500;
    for (int round = 0; round < 16; round++) begin
      wait_origin(0);
      msg.send_delay_max = (round % 4 == 3) ? 400 : 60;
      msg.tx_ready_percent = (round % 5 == 4) ? 20 : 80;
      alu_ready_percent = (round % 3 == 1) ? 30 : 70;
      relay_round(1, 300);
      wait_cycles(900);

      // Roles change only between a Follow_Up and the next tick
      set_roles(0, -1, (round % 9) + 1);
      pause_round();
    end
    msg.sync_interval_cycles[0] = 0;
    msg.sync_interval_cycles[2] = 0;
    wait_cycles(3000);
    $display(
        "origin: %0d and %0d Syncs, %0d and %0d Follow_Ups, %0d ticks ignored, %0d after a new anchor",
        gm.syncs[0], gm.syncs[2], gm.fups[0], gm.fups[2], gm.ticks_ignored[0], gm.moved_lines);
    if (gm.syncs[0] < 16 || gm.syncs[2] < 16) fail("too few originated Syncs");
    if (gm.fups[0] == 0 || gm.fups[2] == 0) fail("no originated Follow_Up");
    if (gm.ticks_ignored[0] == 0) fail("no tick of a higher master port was ignored");
    if (gm.moved_lines == 0) fail("no Follow_Up came after a new anchor of its domain");
  endtask

  // Both edges of gm_self. Ticks are ignored without gm_self and without a
  // valid anchor. gm_self falls with an origin Sync sent and not yet reported,
  // and again with reports taken and their conversions in the ALU. The domain
  // relays in between, and a reset comes in mid-origination.
  // Origination of domain 0 stops, and the domain relays again
  task automatic back_to_relay();
    msg.sync_interval_cycles[0] = 0;
    wait_cycles(100);
    gm.owned[0] = 1'b0;
    relay_round(0);
    pause_round();
  endtask

  task automatic grandmaster_edge(input bit rise, input int slave);
    if (rise) begin
      msg.sync_interval_cycles[0] = 0;
      wait_cycles(50);
    end
    if (rise) begin
      set_roles(0, -1, 5);
      sync_expect[0].push_back('{masters(port_role, 0, NP), 16'd0, 1'b1});
      gm_self[0] = 1'b1;
    end else begin
      gm.note_fall(0, 1'b1);
      for (int p = 0; p < NP; p++) if (port_role[0][p] != ROLE_MASTER && p != slave) slave = p;
      port_role[0][slave] = ROLE_SLAVE;
      gm_self[0] = 1'b0;
    end
    gm_change[0] = 1'b1;
    @(posedge clk);
    gm_change[0] = 1'b0;
    wait_cycles(50);
    if (rise) begin
      gm.note_rise(0);
      gm.owned[0] = 1'b1;
    end
    msg.sync_interval_cycles[0] = 2500;
  endtask

  task automatic test_origin_edges();
    int unsigned fups_before;
    int unsigned syncs;
    bit in_flight;
    gm.owned[0] = 1'b1;
    set_roles(0, -1, 5);
    msg.sync_interval_cycles[0] = 2500;

    // A tick seen while gm_self is low must not start an origination when it
    // rises, and ticks are ignored while the domain clock is not set
    gm.start_clock(0, units_t'({$urandom(), $urandom()}) & 128'hFFFF_FFFF_FFFF, random_rate(100));
    wait_cycles(6000);
    if (gm.syncs[0] != 0) fail("Syncs originated without gm_self");
    if (gm.ticks_ignored[0] < 4) fail("too few ticks before gm_self rose");
    gm_self[0] = 1'b1;
    repeat (3) wait_origin(0);
    syncs = gm.syncs[0];
    gm.stop_clock(0);
    wait_cycles(6000);
    if (gm.syncs[0] != syncs) fail("Syncs originated without a valid anchor");
    gm.start_clock(0, units_t'({$urandom(), $urandom()}) & 128'hFFFF_FFFF_FFFF, random_rate(100));
    repeat (3) wait_origin(0);
    wait_cycles(1000);

    // Fall with the Sync sent and its reports held back
    for (int p = 0; p < NP; p++) msg.report_hold[p] = 3000;
    wait_origin(0);
    wait_cycles(200);
    grandmaster_edge(0, -1);
    if (gm.open_unreported == 0) fail("no origin Sync was sent and unreported at the fall");
    wait_cycles(4000);
    for (int p = 0; p < NP; p++) msg.report_hold[p] = 0;
    if (gm.cancel_expect[0].size() != 0) fail("no withdrawal at the fall of gm_self");
    back_to_relay();
    relay_round(0);
    pause_round();

    // Rise again, then fall with reports taken and the ALU slow
    grandmaster_edge(1, -1);
    repeat (2) wait_origin(0);
    alu_ready_percent = 10;
    msg.report_delay_max = 10;
    in_flight = 1'b0;
    wait_origin(0);
    fups_before = gm.fups[0];
    for (int i = 0; i < 400 && !in_flight; i++) begin
      @(posedge clk);
      foreach (msg.sent[k]) begin
        if ((k / 65536) % 16 == 0 && msg.sent[k].ref_id == gm.last_ref[0] &&
            msg.sent[k].reported && msg.sent[k].followed == 0 && !msg.sent[k].dropped) begin
          in_flight = 1'b1;
        end
      end
    end
    grandmaster_edge(0, -1);
    if (!in_flight || gm.open_reported == 0) begin
      fail("no reported origin Sync was waiting for its Follow_Up at the fall");
    end
    alu_ready_percent = 70;
    msg.report_delay_max = 120;
    wait_cycles(3000);
    back_to_relay();

    // Rise, then a reset while Syncs are originated
    grandmaster_edge(1, -1);
    repeat (2) wait_origin(0);
    wait_cycles($urandom_range(300));
    rst_n <= 1'b0;
    @(posedge clk);
    epoch++;
    reset_cycle = cycle;
    gm.note_reset();
    wait_cycles(3);
    rst_n <= 1'b1;
    repeat (3) wait_origin(0);
    msg.sync_interval_cycles[0] = 0;
    wait_cycles(3000);
    $display(
        "origin edges: %0d Syncs, %0d Follow_Ups, %0d ticks ignored, %0d Follow_Ups after a fall",
        gm.syncs[0], gm.fups[0], gm.ticks_ignored[0], gm.late_fups);
  endtask

  // Origination anchor. Grandmaster domain 0 originates between relays of
  // domain 1, so its context is loaded after domain 1's, which was read from
  // the context RAM, and domain 0's own words there hold unrelated values. At
  // the first record stamp of domain 0 the context port stalls. The loader
  // drains within a few cycles of that stamp, because no job holds the
  // context, and takes the anchor with no context read. In most rounds the
  // anchor moves to a new line (phase step and new rate) 20 to 60 cycles into
  // the stall, and the Follow_Ups must still carry the line of the load. In
  // the other rounds the line moves before the stamp and the new line must be
  // used.
  bit gm_reads_checked = 1'b0;
  longint unsigned gm_stamp_cycle = 0;
  int unsigned gm_stamps = 0;

  always @(posedge clk) begin
    if (rst_n && ctx_valid && ctx_ready) begin
      for (int p = 0; p < NP; p++) begin
        if (ctx.write && ctx.addr == ctx_pd_addr(PORT_W'(p), DOMAIN_W'(0), 2'd2)) begin
          gm_stamps++;
          gm_stamp_cycle = cycle;
        end
      end
      for (int w = 0; w < 3; w++) begin
        if (gm_reads_checked && !ctx.write && ctx.addr == ctx_domain_addr(
                DOMAIN_W'(0), 2'(w)
            )) begin
          fail($sformatf("context word %0d of grandmaster domain 0 read", w));
        end
      end
    end
  end

  // New line of a domain clock: a phase step of up to 1.5 ms and a new rate
  function automatic void step_line(input int domain);
    units_t step;
    step = units_t'($urandom_range(200000000)) - 100000000;
    gm.place(domain, gm.line_time(gm.lines[domain][$], to_units(now)) + step, random_rate(300));
  endfunction

  task automatic test_origin_anchor();
    int slave1;
    int unsigned late_rounds;
    int unsigned early_rounds;
    int unsigned skipped;
    late_rounds     = 0;
    early_rounds    = 0;
    skipped         = 0;
    gm.owned[0]     = 1'b1;
    gm.reanchor_max = 0;
    set_roles(0, -1, 1 + $urandom_range(5));
    slave1 = $urandom_range(NP - 1);
    set_roles(1, slave1, 4);
    gm.start_clock(0, units_t'({$urandom(), $urandom()}) & 128'hFFFF_FFFF_FFFF, random_rate(300));
    gm_self[0] = 1'b1;
    gm_reads_checked = 1'b1;
    msg.sync_interval_cycles[0] = 6000;
    for (int round = 0; round < 12; round++) begin
      bit late;
      int unsigned stamps;
      int unsigned fups;
      longint unsigned moved;
      logic [15:0] ref_id;
      relay_round(1, 300);
      pause_round();

      late   = round % 3 != 2;
      stamps = gm_stamps;
      wait_origin(0);
      ref_id = gm.last_ref[0];
      fups   = gm.fups[0];
      moved  = 0;
      if (!late) begin
        step_line(0);
        moved = cycle;
      end
      while (gm_stamps == stamps) @(posedge clk);

      // A line placed within a few cycles of the stamp may or may not be loaded
      if (!late && gm_stamp_cycle < moved + 10) begin
        skipped++;
      end else begin
        gm.pin_line(0, ref_id);
        if (late) late_rounds++;
        else early_rounds++;
      end
      msg.ctx_stall <= 1'b1;
      wait_cycles(20 + $urandom_range(40));
      if (late) begin
        step_line(0);
      end
      wait_cycles(60 + $urandom_range(100));
      msg.ctx_stall <= 1'b0;
      for (int c = 0; c < 3000 && gm.fups[0] == fups; c++) @(posedge clk);
      wait_cycles(400);
    end
    msg.sync_interval_cycles[0] = 0;
    wait_cycles(3000);
    $display(
        "origin anchor: %0d Follow_Ups against the line of the load, %0d late and %0d early moves, %0d skipped",
        gm.pinned_fups, late_rounds, early_rounds, skipped);
    if (late_rounds < 6 || early_rounds < 2) fail("too few rounds with a pinned line");
    if (gm.pinned_fups < late_rounds + early_rounds)
      fail("too few Follow_Ups against a pinned line");
  endtask

  // The next Sync is taken while the Follow_Ups of the paired one are still
  // being computed, 0 to 150 cycles after its Follow_Up. Every master port
  // that reported the paired Sync must get its Follow_Up.
  int unsigned followups_after_next = 0;

  function automatic int followups_since(input int domain, input logic [15:0] ref_id,
                                         input longint unsigned since);
    int found;
    found = 0;
    foreach (msg.fup_log[i]) begin
      if (msg.fup_log[i].req.domain == DOMAIN_W'(domain) && msg.fup_log[i].req.ref_id == ref_id &&
          msg.fup_log[i].cycle > since)
        found++;
    end
    return found;
  endfunction

  task automatic test_next_sync();
    int slave;
    logic [15:0] sequence_b;
    logic [15:0] sequence_c;
    longint unsigned taken;
    slave = 0;
    set_roles(0, slave, 9);
    rx_offer_at_once = 1'b1;
    wait_cycles(20);
    for (int round = 0; round < 16; round++) begin
      sequence_b = next_sequence[0]++;
      send_sync(0, slave, sequence_b);
      wait_cycles(1350);
      send_fup(0, slave, sequence_b);
      while (rx_queue.size() != 0) @(posedge clk);
      wait_cycles(round * 10);
      sequence_c = next_sequence[0]++;
      send_sync(0, slave, sequence_c);
      while (rx_queue.size() != 0) @(posedge clk);
      taken = msg.cycle;
      wait_cycles(1350);
      send_fup(0, slave, sequence_c);
      pause_round();
      followups_after_next += followups_since(0, sequence_b, taken);
    end
    rx_offer_at_once = 1'b0;
    $display("Follow_Ups of a paired Sync sent after the next Sync was taken: %0d",
             followups_after_next);
    if (followups_after_next == 0) fail("no Follow_Up was left to send when the next Sync came");
  endtask

  // One master port reports Sync A only after Sync B has been taken, before B
  // pairs in some rounds and after it in others. The port must get A's
  // Follow_Up with A's values.
  task automatic test_late_report();
    int slave;
    int late;
    int before_pairing;
    int after_pairing;
    logic [15:0] sequence_a;
    logic [15:0] sequence_b;
    longint unsigned taken;
    longint unsigned paired;
    slave = 0;
    late = 9;
    set_roles(0, slave, 9);
    rx_offer_at_once = 1'b1;
    before_pairing = 0;
    after_pairing = 0;
    wait_cycles(20);
    relay_round(0);
    pause_round();
    for (int round = 0; round < 8; round++) begin
      msg.report_hold[late] = (round % 2 == 0) ? 1500 : 2600;
      sequence_a = next_sequence[0]++;
      send_sync(0, slave, sequence_a);
      wait_cycles(300);
      send_fup(0, slave, sequence_a);
      wait_cycles(150);
      msg.report_hold[late] = 0;
      wait_cycles(900);
      sequence_b = next_sequence[0]++;
      send_sync(0, slave, sequence_b);
      while (rx_queue.size() != 0) @(posedge clk);
      taken = msg.cycle;
      wait_cycles(300);
      send_fup(0, slave, sequence_b);
      while (rx_queue.size() != 0) @(posedge clk);
      paired = msg.cycle;
      pause_round();
      foreach (msg.fup_log[i]) begin
        if (msg.fup_log[i].req.domain == '0 && msg.fup_log[i].req.ref_id == sequence_a &&
            msg.fup_log[i].req.port_mask[late]) begin
          if (msg.fup_log[i].cycle > paired) after_pairing++;
          else if (msg.fup_log[i].cycle > taken) before_pairing++;
        end
      end
    end
    rx_offer_at_once = 1'b0;
    $display("late Follow_Ups: %0d before the next pairing, %0d after it", before_pairing,
             after_pairing);
    if (before_pairing == 0 || after_pairing == 0) fail("a late report case was not reached");
  endtask

  // A receipt or Follow_Up timeout of the Sync before fires while the timer
  // restart of the Sync just taken waits for tmr_set_ready. The event belongs
  // to the old deadline, so the new Sync is neither withdrawn nor abandoned.
  bit window_open = 1'b0;
  wc_tmr_kind_e window_kind;
  int unsigned window_events = 0;

  always @(posedge clk) begin
    if (rst_n && window_open) begin
      if (tmr_valid && tmr.domain == '0 && tmr.kind == window_kind) window_events++;
      if (tmr_set_valid && tmr_set_ready && tmr_set.domain == '0 && tmr_set.kind == window_kind)
        window_open = 1'b0;
    end
  end

  task automatic take_in_window(input int timer, input logic [15:0] sequence_id);
    longint unsigned deadline;
    // The start of the Sync before may still wait in the timer queue
    for (int i = 0; i < 100 && !msg.timer_armed[timer][0]; i++) @(posedge clk);
    if (!msg.timer_armed[timer][0]) fail("timer of the Sync before is not running");
    deadline = msg.timer_due[timer][0];
    while (msg.cycle + 40 < deadline) @(posedge clk);
    msg.tmr_ready_percent = 0;
    wait_cycles(20);
    send_sync(0, slave_of(0), sequence_id);
    while (rx_queue.size() != 0) @(posedge clk);
    if (msg.cycle >= deadline) fail("the new Sync was taken after the old deadline");
    window_kind = (timer == 1) ? TMR_FUP_TIMEOUT : TMR_SYNC_RX_TIMEOUT;
    window_open = 1'b1;
    wait_cycles(60);
    msg.sync_timeout_cycles = 40000;
    msg.fup_timeout_cycles = 6000;
    msg.tmr_ready_percent = 70;
    wait_cycles(20);
    if (window_open) fail("timer restart of the new Sync was not taken");
  endtask

  task automatic test_timeout_window();
    int slave;
    logic [15:0] sequence_id;
    slave = 0;
    set_roles(0, slave, 6);
    rx_offer_at_once = 1'b1;
    wait_cycles(20);
    for (int round = 0; round < 3; round++) begin
      // Receipt timeout of a paired Sync
      msg.sync_timeout_cycles = 3000;
      relay_round(0, 200);
      wait_rx_idle();
      sequence_id = next_sequence[0]++;
      take_in_window(0, sequence_id);
      wait_cycles(200);
      send_fup(0, slave, sequence_id);
      pause_round();

      // Follow_Up timeout of a held Sync, replaced by the next one
      msg.fup_timeout_cycles = 2000;
      send_sync(0, slave, next_sequence[0]++);
      expected_reason[RSN_REPLACED]++;
      wait_rx_idle();
      sequence_id = next_sequence[0]++;
      take_in_window(1, sequence_id);
      wait_cycles(200);
      send_fup(0, slave, sequence_id);
      pause_round();
    end
    rx_offer_at_once = 1'b0;
    $display("timer events of an old deadline after a new Sync was taken: %0d", window_events);
    if (window_events == 0) fail("no timer event came while the restart waited");
  endtask

  // Grandmaster domain 0 originates B and C, and one master port reports B
  // only after C is taken, so B's Follow_Up comes from the previous relay.
  // It is offered with tx_ready low when gm_self falls and a slave port
  // appears. The offered request must stay as it is, with B's ref_id.
  bit prev_clear_armed = 1'b0;
  bit prev_clear_seen = 1'b0;
  logic [15:0] prev_clear_ref;

  // The offered request comes from a job of the previous relay
  function automatic bit tx_from_previous();
    for (int j = 0; j < 3; j++) begin
      if (dut.jobs.tx_job == j && dut.jobs.job_old[j]) return 1'b1;
    end
    return 1'b0;
  endfunction

  always @(posedge clk) begin
    if (rst_n && prev_clear_armed && tx_valid && !tx_ready && tx.kind == TXK_FOLLOW_UP &&
        tx.domain == '0 && tx_from_previous() && dut.control.action == wc_sync_pkg::ACT_CLEAR &&
        dut.control.action_domain == '0) begin
      prev_clear_seen = 1'b1;
    end
  end

  task automatic test_origin_prev_clear();
    int late;
    bit offered;
    gm.owned[0] = 1'b1;
    set_roles(0, -1, 3);
    late = -1;
    for (int p = 0; p < NP; p++) if (late < 0 && port_role[0][p] == ROLE_MASTER) late = p;
    gm.start_clock(0, units_t'({$urandom(), $urandom()}) & 128'hFFFF_FFFF_FFFF, random_rate(100));
    gm_self[0] = 1'b1;
    msg.sync_interval_cycles[0] = 2500;
    repeat (3) wait_origin(0);
    wait_cycles(1000);

    // B's Sync leaves the late port and its report is held past C
    msg.report_hold[late] = 3000;
    wait_origin(0);
    prev_clear_ref = gm.last_ref[0];
    wait_cycles(150);
    msg.report_hold[late] = 0;
    wait_origin(0);
    if (gm.last_ref[0] == prev_clear_ref) fail("C was not originated");
    wait_cycles(400);

    // B's Follow_Up is offered and held
    msg.tx_ready_percent = 0;
    offered = 1'b0;
    for (int i = 0; i < 3000 && !offered; i++) begin
      @(posedge clk);
      if (tx_valid && tx.kind == TXK_FOLLOW_UP && tx.domain == '0 &&
          tx.port_mask[late] && tx_from_previous()) begin
        offered = 1'b1;
      end
    end
    if (!offered) fail("B's Follow_Up was not offered after C was taken");
    if (tx.ref_id != prev_clear_ref) begin
      fail($sformatf("B's Follow_Up offered with ref %0d, expected %0d", tx.ref_id, prev_clear_ref));
    end
    wait_cycles(10);

    // gm_self falls with a slave port, which clears the domain
    prev_clear_armed = 1'b1;
    grandmaster_edge(0, -1);
    prev_clear_armed = 1'b0;
    if (!prev_clear_seen) fail("the domain was not cleared while B's Follow_Up was offered");
    msg.tx_ready_percent = 80;
    wait_cycles(3000);
    back_to_relay();
  endtask

  // A port job of Sync B waits for the ALU when its port goes down and comes
  // back up a few cycles later, so its record is cleared and B's Follow_Up on
  // that port must not be sent. Sync C is then taken while the job still
  // waits, and B becomes the previous relay.
  bit flap_report_seen = 1'b0;
  int flap_port = -1;

  always @(posedge clk) begin
    if (rst_n && flap_port >= 0 && rpt_valid && rpt_ready && rpt.domain == '0 &&
        rpt.port == PORT_W'(flap_port)) begin
      flap_report_seen = 1'b1;
    end
  end

  task automatic test_prev_port_flap();
    int slave;
    int port;
    bit waiting;
    logic [15:0] sequence_b;
    logic [15:0] sequence_c;
    logic [MAX_PORTS-1:0] mask;
    slave = 0;
    set_roles(0, slave, 4);
    rx_offer_at_once = 1'b1;
    wait_cycles(20);
    relay_round(0);
    pause_round();
    mask = masters(port_role, 0, NP);
    port = -1;
    for (int p = 0; p < NP; p++) if (mask[p] && port < 0) port = p;

    for (int round = 0; round < 3; round++) begin
      // B pairs and its other ports get their Follow_Ups, the report of port comes late
      msg.report_hold[port] = 2000;
      sequence_b = next_sequence[0]++;
      send_sync(0, slave, sequence_b);
      wait_cycles(150);
      msg.report_hold[port] = 0;
      wait_cycles(150);
      send_fup(0, slave, sequence_b);
      wait_rx_idle();
      wait_cycles(700);

      // The port job of B holds in the ALU queue
      alu_ready_percent = 0;
      flap_report_seen = 1'b0;
      flap_port = port;
      for (int i = 0; i < 3000 && !flap_report_seen; i++) @(posedge clk);
      flap_port = -1;
      if (!flap_report_seen) fail("B's report of the port was not taken");
      wait_cycles(5);

      // Link down and up again, then C
      forbid_port[port_key(0, sequence_b, port)] = 1'b1;
      port_up[port] = 1'b0;
      wait_cycles(4);
      port_up[port] = 1'b1;
      wait_cycles(4);
      sequence_c = next_sequence[0]++;
      send_sync(0, slave, sequence_c);
      while (rx_queue.size() != 0) @(posedge clk);
      wait_cycles(2);
      waiting = 1'b0;
      for (int j = 0; j < 3; j++) begin
        if (job_state(j) != "JS_IDLE" && dut.jobs.job_port[j] == PORT_W'(port) &&
            dut.jobs.job_gen[j] != dut.control.gen[0]) begin
          waiting = 1'b1;
        end
      end
      if (!waiting) fail("B's port job was not waiting when C was taken");
      alu_ready_percent = 70;
      wait_cycles(300);
      send_fup(0, slave, sequence_c);
      pause_round();
    end
    rx_offer_at_once = 1'b0;
  endtask

  // wc_msg hands back the Follow_Up of one master port of domain 0 again and
  // again, because two Follow_Ups of that port and domain wait in front of it
  // while its MAC stalls. Its port reports first, so its job offers first. The
  // Follow_Ups of the other master ports and a Sync request of domain 1 must
  // be taken meanwhile, and the held port's Follow_Up must be taken exactly
  // once after the stall ends, as it was first offered.
  localparam int HAND_BACK_CYCLES = 3000;

  task automatic test_fup_hand_back();
    int slave;
    int held;
    int waited;
    int others;
    int held_taken;
    bit sync_taken;
    logic [15:0] sequence_id;
    logic [15:0] sequence_other;
    wc_tx_req_t held_req;
    slave = 0;
    held = 5;
    set_roles(0, slave, 9);
    set_roles(1, 9, 4);
    msg.tx_ready_percent = 100;
    for (int p = 0; p < NP; p++) msg.report_hold[p] = (p == held) ? 0 : 400;
    wait_cycles(20);
    @(negedge clk);
    msg.hand_back_port = held;
    msg.hand_back_domain = 0;
    msg.fup_stall[held] = 1'b1;
    msg.fill_fup_queue(held, 0);
    sequence_id = next_sequence[0]++;
    send_sync(0, slave, sequence_id);
    wait_cycles(50);
    send_fup(0, slave, sequence_id);
    waited = 0;
    while (msg.hand_back_count == 0 && waited < 2000) begin
      @(posedge clk);
      waited++;
    end
    if (msg.hand_back_count == 0) fail("the held port's Follow_Up was never offered");
    sequence_other = next_sequence[1]++;
    send_sync(1, 9, sequence_other);
    wait_cycles(HAND_BACK_CYCLES);

    // what was taken while the held port was handed back
    others = 0;
    held_taken = 0;
    foreach (msg.fup_log[i]) begin
      if (msg.fup_log[i].req.domain == '0 && msg.fup_log[i].req.ref_id == sequence_id) begin
        if (msg.fup_log[i].req.port_mask[held]) held_taken++;
        else if (msg.fup_log[i].cycle > msg.hand_back_first) others++;
      end
    end
    sync_taken = 1'b0;
    foreach (msg.sync_log[i]) begin
      if (msg.sync_log[i].req.domain == 1 && !msg.sync_log[i].req.cancel &&
          msg.sync_log[i].req.ref_id == sequence_other && msg.sync_log[i].cycle > msg.hand_back_first)
        sync_taken = 1'b1;
    end
    $display("hand-backs %0d, other Follow_Ups taken meanwhile %0d", msg.hand_back_count, others);
    if (msg.hand_back_count < 100) fail("the held port's Follow_Up was not offered again");
    if (others != 8) fail($sformatf("%0d of 8 other Follow_Ups taken during the hand-backs", others));
    if (!sync_taken) fail("the Sync request of domain 1 was not taken during the hand-backs");
    if (held_taken != 0) fail("the held port's Follow_Up was taken while it was handed back");

    // the held Follow_Up leaves once, as first offered
    @(negedge clk);
    msg.fup_stall[held] = 1'b0;
    wait_cycles(200);
    held_taken = 0;
    foreach (msg.fup_log[i]) begin
      if (msg.fup_log[i].req.domain == '0 && msg.fup_log[i].req.port_mask[held]) begin
        held_taken++;
        held_req = msg.fup_log[i].req;
      end
    end
    if (held_taken != 1) fail($sformatf("the held port's Follow_Up was taken %0d times", held_taken));
    else if (held_req != msg.hand_back_req) fail("the held port's Follow_Up changed between offers");
    if (msg.hand_back_changed != 0)
      fail($sformatf("the held port's Follow_Up changed in %0d offers", msg.hand_back_changed));
    for (int p = 0; p < NP; p++) msg.report_hold[p] = 0;
    send_fup(1, 9, sequence_other);
  endtask

  // Follow_Ups of a domain and relay taken so far, on every port but one
  function automatic int followups_taken(input int domain, input logic [15:0] ref_id,
                                         input int skip_port);
    int found;
    found = 0;
    foreach (msg.fup_log[i]) begin
      if (msg.fup_log[i].req.domain == DOMAIN_W'(domain) && msg.fup_log[i].req.ref_id == ref_id &&
          !msg.fup_log[i].req.port_mask[skip_port])
        found++;
    end
    return found;
  endfunction

  // Follow_Ups of a domain and relay taken for one port
  function automatic int followups_of_port(input int domain, input logic [15:0] ref_id,
                                           input int port);
    int found;
    found = 0;
    foreach (msg.fup_log[i]) begin
      if (msg.fup_log[i].req.domain == DOMAIN_W'(domain) && msg.fup_log[i].req.ref_id == ref_id &&
          msg.fup_log[i].req.port_mask[port])
        found++;
    end
    return found;
  endfunction

  // One port's MAC stops taking Follow_Ups with two of domain 0 waiting, so
  // the Follow_Up of Sync C for that port is handed back at every offer. A
  // relay of domain 1 and Sync D of domain 0 then pair, and every other port
  // must get their Follow_Ups within a few microseconds while the hand-backs
  // go on for longer than the Follow_Up timeout. The stalled port gets C's and
  // D's Follow_Ups once its MAC takes frames again.
  task automatic test_stall_others();
    int slave;
    int stalled;
    int unsigned hand_backs;
    logic [15:0] sequence_c;
    logic [15:0] sequence_d;
    logic [15:0] sequence_other;
    longint unsigned offered;
    slave = 0;
    stalled = 8;
    for (int d = 0; d < 2; d++) begin
      for (int p = 0; p < NP; p++) port_role[d][p] = (p == slave) ? ROLE_SLAVE : ROLE_MASTER;
    end
    msg.hand_back_port = stalled;
    msg.hand_back_domain = 0;
    wait_cycles(20);
    relay_round(0);
    relay_round(1);
    pause_round();
    for (int round = 0; round < 2; round++) begin
      // C's Follow_Up for the stalled port meets two waiting ones
      @(negedge clk);
      msg.fup_stall[stalled] = 1'b1;
      msg.fill_fup_queue(stalled, 0);
      hand_backs = msg.hand_backs;
      sequence_c = next_sequence[0]++;
      send_sync(0, slave, sequence_c);
      wait_cycles(400);
      send_fup(0, slave, sequence_c);
      wait_rx_idle();
      for (int c = 0; c < 3000 && msg.hand_backs == hand_backs; c++) @(posedge clk);
      if (msg.hand_backs == hand_backs) fail("C's Follow_Up for the stalled port was not handed back");

      // Domain 1 and then Sync D of domain 0 pair during the hand-backs
      sequence_other = next_sequence[1]++;
      send_sync(1, slave, sequence_other);
      wait_cycles(400);
      send_fup(1, slave, sequence_other);
      wait_cycles(600);
      sequence_d = next_sequence[0]++;
      send_sync(0, slave, sequence_d);
      wait_cycles(400);
      send_fup(0, slave, sequence_d);
      offered = msg.cycle;
      wait_cycles(3000);
      $display("round %0d: Follow_Ups of other ports within 3000 cycles: domain 1 %0d, D %0d, hand-backs %0d",
               round, followups_taken(1, sequence_other, stalled),
               followups_taken(0, sequence_d, stalled), msg.hand_backs - hand_backs);
      if (followups_taken(1, sequence_other, stalled) != NP - 2) begin
        fail($sformatf("%0d of %0d Follow_Ups of domain 1 taken while the stalled port waits",
                       followups_taken(1, sequence_other, stalled), NP - 2));
      end
      if (followups_taken(0, sequence_d, stalled) != NP - 2) begin
        fail($sformatf("%0d of %0d Follow_Ups of D taken while the stalled port waits",
                       followups_taken(0, sequence_d, stalled), NP - 2));
      end
      // Longer than the Follow_Up timeout, then the MAC takes frames again
      wait_cycles(int'(msg.fup_timeout_cycles));
      @(negedge clk);
      msg.fup_stall[stalled] = 1'b0;
      wait_cycles(2000);
      if (followups_of_port(0, sequence_c, stalled) != 1 ||
          followups_of_port(0, sequence_d, stalled) != 1) begin
        fail("the stalled port did not get C's and D's Follow_Ups after the stall");
      end
      pause_round();
    end
    // Every request handed back was taken later exactly as it was handed back
    if (msg.handed_back.size() != 0) begin
      fail($sformatf("%0d handed-back Follow_Ups were never taken as handed back",
                     msg.handed_back.size()));
    end
  endtask

  // Port 9's MAC holds Sync A while Syncs B and C pair, or while B is held
  // and replaced by C. The report of A returns 0.5 to 2.5 us after C's
  // Follow_Up, after B and C have each become the current relay, and port 9
  // must get A's Follow_Up with A's values. Its Sync B waited for A's report
  // and was replaced by C, so port 9 gets C's Follow_Up and none for B.
  task automatic test_old_relay();
    int slave;
    int late;
    int unsigned replaced;
    bit lose_b;
    logic [15:0] sequence_a;
    logic [15:0] sequence_b;
    logic [15:0] sequence_c;
    slave = 0;
    late = 9;
    set_roles(0, slave, 9);
    rx_offer_at_once = 1'b1;
    wait_cycles(20);
    relay_round(0);
    pause_round();
    for (int round = 0; round < 4; round++) begin
      lose_b = round % 2 == 1;
      replaced = msg.replaced;
      msg.report_hold[late] = 3500 + $urandom_range(900);
      sequence_a = next_sequence[0]++;
      send_sync(0, slave, sequence_a);
      wait_cycles(200);
      msg.report_hold[late] = 0;
      wait_cycles(100 + $urandom_range(800));
      send_fup(0, slave, sequence_a);
      wait_cycles(900);
      sequence_b = next_sequence[0]++;
      send_sync(0, slave, sequence_b);
      wait_cycles(300);
      if (lose_b) expected_reason[RSN_REPLACED]++;
      else send_fup(0, slave, sequence_b);
      wait_cycles(900);
      sequence_c = next_sequence[0]++;
      send_sync(0, slave, sequence_c);
      wait_cycles(300);
      send_fup(0, slave, sequence_c);
      pause_round();
      wait_cycles(2000);
      $display("round %0d: A's Follow_Ups on port %0d: %0d, B %0s, Syncs replaced in wc_msg %0d",
               round, late, followups_of_port(0, sequence_a, late), lose_b ? "replaced" : "paired",
               msg.replaced - replaced);
      if (msg.replaced == replaced) fail("Sync B did not wait for A's report on the late port");
      if (followups_of_port(0, sequence_a, late) != 1) fail("no Follow_Up of A on the late port");
      if (followups_of_port(0, sequence_c, late) != 1) fail("no Follow_Up of C on the late port");
    end
    rx_offer_at_once = 1'b0;
  endtask

  // Port 9's MAC holds Sync A until 0.2 to 2.2 us after Sync B has paired,
  // and B's Follow_Up carries other Follow_Up information TLV fields. A's
  // Follow_Up on port 9 is built after B's pairing and must carry A's fields,
  // which the TLV check at the build compares.
  task automatic test_old_tlv();
    int slave;
    int late;
    int unsigned built_late;
    logic [15:0] sequence_a;
    logic [15:0] sequence_b;
    longint unsigned paired;
    slave = 0;
    late = 9;
    built_late = 0;
    set_roles(0, slave, 9);
    rx_offer_at_once = 1'b1;
    wait_cycles(20);
    relay_round(0);
    pause_round();
    for (int round = 0; round < 6; round++) begin
      msg.report_hold[late] = 2300 + $urandom_range(900);
      sequence_a = next_sequence[0]++;
      send_sync(0, slave, sequence_a);
      wait_cycles(200);
      msg.report_hold[late] = 0;
      wait_cycles(100 + $urandom_range(800));
      send_fup(0, slave, sequence_a);
      wait_cycles(900);
      sequence_b = next_sequence[0]++;
      send_sync(0, slave, sequence_b);
      wait_cycles(300);
      send_fup(0, slave, sequence_b);
      wait_rx_idle();
      paired = msg.cycle;
      pause_round();
      foreach (msg.fup_built[i]) begin
        if (msg.fup_built[i].req.domain == '0 && msg.fup_built[i].req.ref_id == sequence_a &&
            msg.fup_built[i].req.port_mask[late] && msg.fup_built[i].cycle > paired)
          built_late++;
      end
    end
    rx_offer_at_once = 1'b0;
    $display("Follow_Ups of A built after B paired: %0d, TLV checks %0d", built_late, tlv_checks);
    if (built_late < 4) fail("too few Follow_Ups of A were built after B paired");
  endtask

  // The wc_msg model frees a port's Sync as soon as its report is raised. The
  // late port holds Sync A's report until B's Follow_Ups for ports 1 to 3 are
  // handed back and hold every job slot, so A's report waits on rpt_valid
  // while B's Sync leaves the late port, and Sync C is offered meanwhile. When
  // one slot frees, C must not be taken ahead of A's report, because B's
  // record on the late port can only become an old relay once A's entry is
  // empty. The late port must get the Follow_Ups of A, B and C.
  task automatic test_report_wait();
    int slave;
    int late;
    int stalled[3];
    int unsigned waited;
    logic [15:0] sequence_a;
    logic [15:0] sequence_b;
    logic [15:0] sequence_c;
    slave = 0;
    late = 9;
    stalled = '{1, 2, 3};
    for (int p = 0; p < NP; p++) begin
      port_role[0][p] = (p == slave) ? ROLE_SLAVE :
          (p inside {stalled, late}) ? ROLE_MASTER : ROLE_DISABLED;
    end
    msg.free_at_match = 1'b1;
    rx_offer_at_once = 1'b1;
    wait_cycles(20);
    relay_round(0);
    pause_round();
    for (int round = 0; round < 4; round++) begin
      msg.report_hold[late] = 5000 + $urandom_range(500);
      sequence_a = next_sequence[0]++;
      send_sync(0, slave, sequence_a);
      wait_cycles(200);
      msg.report_hold[late] = 0;
      wait_cycles(100 + $urandom_range(400));
      send_fup(0, slave, sequence_a);
      wait_cycles(900);

      // B's Follow_Ups for ports 1 to 3 meet full queues
      @(negedge clk);
      foreach (stalled[i]) begin
        msg.fup_stall[stalled[i]] = 1'b1;
        msg.fill_fup_queue(stalled[i], 0);
      end
      sequence_b = next_sequence[0]++;
      send_sync(0, slave, sequence_b);
      wait_cycles(300);
      send_fup(0, slave, sequence_b);
      wait_rx_idle();

      // A's report is raised and B's Sync leaves the late port
      waited = 0;
      while (!(msg.rpt_valid && msg.rpt.port == PORT_W'(late) && msg.rpt.ref_id == sequence_a) &&
             waited < 8000) begin
        @(posedge clk);
        waited++;
      end
      if (waited >= 8000) fail("A's report on the late port was not raised");
      while (!(msg.in_flight[late][0] && !msg.pending[late][0].valid) && waited < 8000) begin
        @(posedge clk);
        waited++;
      end
      sequence_c = next_sequence[0]++;
      send_sync(0, slave, sequence_c);
      wait_cycles(300);
      if (!(msg.rpt_valid && msg.rpt.ref_id == sequence_a) || rx_queue.size() == 0) begin
        fail("A's report and Sync C did not both wait for a job slot");
      end

      // One slot frees, then the others
      @(negedge clk);
      msg.fup_stall[stalled[0]] = 1'b0;
      wait_cycles(300);
      @(negedge clk);
      foreach (stalled[i]) msg.fup_stall[stalled[i]] = 1'b0;
      wait_rx_idle();
      wait_cycles(300);
      send_fup(0, slave, sequence_c);
      pause_round();
      $display("round %0d: Follow_Ups on the late port: A %0d, B %0d, C %0d", round,
               followups_of_port(0, sequence_a, late), followups_of_port(0, sequence_b, late),
               followups_of_port(0, sequence_c, late));
      if (followups_of_port(0, sequence_a, late) != 1) fail("no Follow_Up of A on the late port");
      if (followups_of_port(0, sequence_b, late) != 1) fail("no Follow_Up of B on the late port");
      if (followups_of_port(0, sequence_c, late) != 1) fail("no Follow_Up of C on the late port");
    end
    rx_offer_at_once = 1'b0;
  endtask

  // Relays of a port and domain taken for one port by wc_msg's MAC model
  function automatic int sent_on_port(input int domain, input logic [15:0] ref_id,
                                      input int port);
    int found;
    found = 0;
    foreach (msg.sent[k]) begin
      if (k / 1048576 == port && (k / 65536) % 16 == domain && msg.sent[k].ref_id == ref_id)
        found++;
    end
    return found;
  endfunction

  // The late port keeps A's report back, so B waits there as a flag while A
  // is the port's old relay. Sync C is taken, and wc_msg takes no request for
  // about 60 cycles while A's report is raised. A's report must not be taken
  // before C's request, because C's shift dropped B's record on the late port
  // and only C replacing B's flag keeps B from leaving without a Follow_Up.
  task automatic test_report_race();
    int slave;
    int late;
    int unsigned waited;
    int unsigned replaced;
    bit report_seen;
    logic [15:0] sequence_a;
    logic [15:0] sequence_b;
    logic [15:0] sequence_c;
    slave = 0;
    late  = 9;
    set_roles(0, slave, NP - 1);
    rx_offer_at_once = 1'b1;
    wait_cycles(20);
    relay_round(0);
    pause_round();
    for (int round = 0; round < 4; round++) begin
      replaced = msg.replaced;
      msg.report_block[late] = 1'b1;
      sequence_a = next_sequence[0]++;
      send_sync(0, slave, sequence_a);
      wait_cycles(100 + $urandom_range(300));
      send_fup(0, slave, sequence_a);
      wait_cycles(900);

      // B pairs and waits on the late port behind A
      sequence_b = next_sequence[0]++;
      send_sync(0, slave, sequence_b);
      wait_cycles(100 + $urandom_range(300));
      send_fup(0, slave, sequence_b);
      wait_rx_idle();
      wait_cycles(900);
      if (!(msg.pending[late][0].valid && msg.pending[late][0].ref_id == sequence_b)) begin
        fail("B does not wait on the late port");
      end

      // C is taken, then wc_msg stalls its requests while A's report is raised
      sequence_c = next_sequence[0]++;
      send_sync(0, slave, sequence_c);
      waited = 0;
      do begin
        @(negedge clk);
        waited++;
      end while (!(rx_valid && rx_ready && rx.msg_type == MSG_SYNC &&
                   rx.sequence_id == sequence_c) && waited < 4000);
      if (waited >= 4000) fail("Sync C was not taken");
      msg.tx_stall = 1'b1;
      report_seen = 1'b0;
      for (int c = 0; c < 60; c++) begin
        @(negedge clk);
        if (c == 3 + round) msg.report_block[late] = 1'b0;
        if (msg.rpt_valid && msg.rpt.port == PORT_W'(late) && msg.rpt.ref_id == sequence_a) begin
          report_seen = 1'b1;
        end
      end
      msg.tx_stall = 1'b0;
      if (!report_seen) fail("A's report was not raised while C's request waited");

      wait_cycles(200 + $urandom_range(300));
      send_fup(0, slave, sequence_c);
      pause_round();
      $display("round %0d: late port Follow_Ups A %0d, C %0d, B sent %0d with %0d Follow_Ups, replaced %0d",
               round, followups_of_port(0, sequence_a, late),
               followups_of_port(0, sequence_c, late), sent_on_port(0, sequence_b, late),
               followups_of_port(0, sequence_b, late), msg.replaced - replaced);
      if (followups_of_port(0, sequence_a, late) != 1) fail("no Follow_Up of A on the late port");
      if (followups_of_port(0, sequence_c, late) != 1) fail("no Follow_Up of C on the late port");
      if (sent_on_port(0, sequence_b, late) != 0) begin
        if (followups_of_port(0, sequence_b, late) != 1) fail("B left the late port without its Follow_Up");
      end else if (msg.replaced == replaced) begin
        fail("B neither left the late port nor was replaced");
      end
    end
    rx_offer_at_once = 1'b0;
  endtask

  // The late port's slots hold its Syncs, so B, C and D of domain 0 each
  // stay a pending flag there and the next request replaces it. B's record
  // on the late port becomes an old entry at C's shift while B never leaves,
  // and C's request must end that entry. Then the slots let E go, the MAC
  // holds E across F's shift, and E's record must find the entry empty and
  // get E its Follow_Up when the report comes.
  task automatic test_stale_entry();
    int slave;
    int late;
    int unsigned replaced;
    int unsigned pulses;
    logic [15:0] sequence_b;
    logic [15:0] sequence_e;
    logic [15:0] sequence_f;
    logic [15:0] held[3];
    longint unsigned e_report;
    longint unsigned f_taken;
    slave = 0;
    late  = 1 + $urandom_range(NP - 2);
    set_roles(0, slave, NP - 1);
    rx_offer_at_once = 1'b1;
    wait_cycles(20);
    relay_round(0);
    pause_round();
    for (int round = 0; round < 4; round++) begin
      replaced = msg.replaced;
      pulses = replace_pulses[late];

      // B, C and D wait on the late port, each replaced by the next
      msg.send_hold[late] = 6000;
      for (int i = 0; i < 3; i++) begin
        held[i] = next_sequence[0]++;
        send_sync(0, slave, held[i]);
        wait_cycles(100 + $urandom_range(300));
        send_fup(0, slave, held[i]);
        wait_rx_idle();
        wait_cycles(600 + $urandom_range(300));
        if (!(msg.pending[late][0].valid && msg.pending[late][0].ref_id == held[i])) begin
          fail($sformatf("Sync %0d does not wait on the late port", held[i]));
        end
      end
      sequence_b = held[0];

      // E leaves the late port and its MAC keeps the report across F's shift
      msg.send_hold[late] = 0;
      msg.report_hold[late] = 4000 + $urandom_range(1000);
      sequence_e = next_sequence[0]++;
      send_sync(0, slave, sequence_e);
      wait_cycles(100 + $urandom_range(300));
      send_fup(0, slave, sequence_e);
      wait_rx_idle();
      wait_cycles(600 + $urandom_range(300));
      if (sent_on_port(0, sequence_e, late) != 1) fail("E did not leave the late port");
      msg.report_hold[late] = 0;
      sequence_f = next_sequence[0]++;
      send_sync(0, slave, sequence_f);
      wait_cycles(100 + $urandom_range(300));
      send_fup(0, slave, sequence_f);
      pause_round();
      wait_cycles(4000);

      // E's report must come after wc_msg took F's request
      e_report = 0;
      f_taken  = 0;
      foreach (msg.sent[k]) begin
        if (k / 1048576 == late && (k / 65536) % 16 == 0 && msg.sent[k].ref_id == sequence_e &&
            msg.sent[k].reported)
          e_report = msg.sent[k].report_cycle;
      end
      foreach (msg.sync_log[i]) begin
        if (msg.sync_log[i].req.domain == '0 && msg.sync_log[i].req.ref_id == sequence_f &&
            !msg.sync_log[i].req.cancel)
          f_taken = msg.sync_log[i].cycle;
      end
      if (e_report == 0 || f_taken == 0 || e_report < f_taken) begin
        fail($sformatf("E's report at cycle %0d did not follow F's request at cycle %0d", e_report,
                       f_taken));
      end

      $display("round %0d port %0d: replaced %0d, replacement pulses %0d, B..D sent %0d, Follow_Ups E %0d, F %0d",
               round, late, msg.replaced - replaced, replace_pulses[late] - pulses,
               sent_on_port(0, held[0], late) + sent_on_port(0, held[1], late) +
               sent_on_port(0, held[2], late), followups_of_port(0, sequence_e, late),
               followups_of_port(0, sequence_f, late));
      for (int i = 0; i < 3; i++) begin
        if (sent_on_port(0, held[i], late) != 0) begin
          fail($sformatf("Sync %0d left the late port although it was replaced", held[i]));
        end
      end
      if (replace_pulses[late] - pulses != 3) begin
        fail($sformatf("%0d replacements of the late port reported, expected 3",
                       replace_pulses[late] - pulses));
      end
      if (followups_of_port(0, sequence_e, late) != 1) fail("no Follow_Up of E on the late port");
      if (followups_of_port(0, sequence_f, late) != 1) fail("no Follow_Up of F on the late port");
      if (followups_of_port(0, sequence_b, late) != 0) fail("a Follow_Up of B on the late port");
    end
    rx_offer_at_once = 1'b0;
  endtask

  // Follow_Ups owed, checked every cycle by the block at the scoreboard.
  // Domain 0 relays to five ports, with reports before and after its
  // Follow_Up and domain 1 pairing in between. The late port then reports an
  // old relay after the next Sync was taken, and the ALU is held from that
  // report until the next Sync's report there, so both are owed at once.
  // Relays with reports taken end by a Follow_Up timeout, a replacement,
  // ports leaving the master role and grandmaster changes.
  task automatic wait_report(input int port, input int domain, input logic [15:0] ref_id,
                             input int limit, output bit seen);
    seen = 1'b0;
    for (int c = 0; c < limit && !seen; c++) begin
      @(posedge clk);
      seen = rpt_valid && rpt_ready && rpt.kind == TXK_SYNC && rpt.port == PORT_W'(port) &&
          rpt.domain == DOMAIN_W'(domain) && rpt.ref_id == ref_id;
    end
  endtask

  task automatic wait_fup_timeout(input int domain, input int limit, output bit seen);
    seen = 1'b0;
    for (int c = 0; c < limit && !seen; c++) begin
      @(posedge clk);
      seen = tmr_valid && tmr.kind == TMR_FUP_TIMEOUT && tmr.domain == DOMAIN_W'(domain);
    end
  endtask

  task automatic test_fup_owed();
    int late;
    int busy;
    int masters0[$];
    int masters1[$];
    bit seen;
    bit paired_first;
    logic [15:0] sequence_a;
    logic [15:0] sequence_b;
    logic [15:0] sequence_other;
    string reasons[4] = '{"Follow_Up timeout", "replaced", "not an eligible master", "cleared"};
    late = 9;
    busy = 5;
    masters0 = '{2, 3, 5, 7, 9};
    masters1 = '{2, 3, 6, 8};
    for (int p = 0; p < NP; p++) begin
      port_role[0][p] = (p == 0) ? ROLE_SLAVE : (p inside {masters0}) ? ROLE_MASTER : ROLE_DISABLED;
      port_role[1][p] = (p == 4) ? ROLE_SLAVE : (p inside {masters1}) ? ROLE_MASTER : ROLE_DISABLED;
    end
    wait_cycles(20);
    relay_round(0);
    relay_round(1);
    pause_round();

    // Reports before and after the upstream Follow_Up, domain 1 paired in between
    for (int round = 0; round < 6; round++) begin
      foreach (masters0[i]) msg.report_hold[masters0[i]] = $urandom_range(1) ? 900 : 0;
      msg.report_hold[2] = 0;
      msg.report_hold[3] = 900;
      alu_ready_percent = (round % 3 == 1) ? 30 : 70;
      msg.ctx_ready_percent = (round % 2 == 1) ? 40 : 80;
      sequence_a = next_sequence[0]++;
      send_sync(0, 0, sequence_a);
      wait_cycles(150);
      sequence_other = next_sequence[1]++;
      send_sync(1, 4, sequence_other);
      wait_cycles(200 + $urandom_range(100));
      foreach (masters0[i]) msg.report_hold[masters0[i]] = 0;
      send_fup(1, 4, sequence_other);
      wait_cycles(100 + $urandom_range(200));
      send_fup(0, 0, sequence_a);
      pause_round();
    end
    alu_ready_percent = 70;
    msg.ctx_ready_percent = 80;

    // The late port reports A after B was taken, and B paired before that in
    // even rounds and after it in odd ones
    for (int round = 0; round < 4; round++) begin
      paired_first = round % 2 == 0;
      relay_round(1, 300);
      pause_round();
      msg.report_hold[late] = 2600 + $urandom_range(400);
      sequence_a = next_sequence[0]++;
      send_sync(0, 0, sequence_a);
      wait_cycles(200);
      msg.report_hold[late] = 0;
      wait_cycles(100 + $urandom_range(300));
      send_fup(0, 0, sequence_a);
      wait_cycles(900);
      sequence_b = next_sequence[0]++;
      send_sync(0, 0, sequence_b);
      if (paired_first) begin
        wait_cycles(300);
        send_fup(0, 0, sequence_b);
      end
      wait_report(late, 0, sequence_a, 4000, seen);
      if (!seen) fail("A's report on the late port was not taken");
      alu_ready_percent = 0;
      wait_report(late, 0, sequence_b, 1000, seen);
      if (!seen) fail("B's report on the late port was not taken while A's job waited");
      wait_cycles(20);
      alu_ready_percent = 70;
      if (!paired_first) begin
        wait_cycles(200);
        send_fup(0, 0, sequence_b);
      end
      pause_round();
      if (followups_of_port(0, sequence_a, late) != 1) fail("no Follow_Up of A on the late port");
      if (followups_of_port(0, sequence_b, late) != 1) fail("no Follow_Up of B on the late port");
    end

    // Follow_Up timeouts. The busy port reports just before the timeout and
    // its port job waits for the ALU when the relay ends. The late port
    // reports after it, and in the second round the lost Follow_Up comes late.
    msg.fup_timeout_cycles = 3000;
    for (int round = 0; round < 2; round++) begin
      relay_round(1, 300);
      pause_round();
      msg.report_hold[busy] = 2700;
      msg.report_hold[late] = 3400;
      sequence_a = next_sequence[0]++;
      send_sync(0, 0, sequence_a);
      expected_reason[RSN_FUP_TIMEOUT]++;
      wait_cycles(200);
      msg.report_hold[busy] = 0;
      msg.report_hold[late] = 0;
      wait_report(busy, 0, sequence_a, 3500, seen);
      if (!seen) fail("the busy port's report was not taken before the timeout");
      alu_ready_percent = 0;
      wait_fup_timeout(0, 1000, seen);
      if (!seen) fail("no Follow_Up timeout");
      wait_cycles(20);
      alu_ready_percent = 70;
      if (round == 1) send_discarded_fup(0, 0, sequence_a, RSN_FUP_LATE);
      pause_round();
    end
    msg.fup_timeout_cycles = 6000;

    // A held Sync with its reports taken, replaced by the next one
    for (int round = 0; round < 2; round++) begin
      relay_round(1, 300);
      sequence_a = next_sequence[0]++;
      send_sync(0, 0, sequence_a);
      wait_rx_idle();
      wait_cycles(300);
      sequence_b = next_sequence[0]++;
      expected_reason[RSN_REPLACED]++;
      send_sync(0, 0, sequence_b);
      wait_cycles(300);
      send_fup(0, 0, sequence_b);
      pause_round();
    end

    // Master ports leave with reports taken: two with their records stamped,
    // port 3 with its port job held in the ALU. In the second round port 7
    // loses its link instead of the late port leaving the master role.
    for (int round = 0; round < 2; round++) begin
      int gone[$];
      relay_round(1, 300);
      pause_round();
      msg.report_hold[3] = 400;
      sequence_a = next_sequence[0]++;
      send_sync(0, 0, sequence_a);
      wait_cycles(200);
      msg.report_hold[3] = 0;
      wait_report(3, 0, sequence_a, 1000, seen);
      if (!seen) fail("port 3's report was not taken");
      alu_ready_percent = 0;
      wait_cycles(5);
      gone = (round == 0) ? '{3, 5, late} : '{3, 5, 7};
      port_role[0][3] = ROLE_DISABLED;
      port_role[0][5] = ROLE_PASSIVE;
      if (round == 0) port_role[0][late] = ROLE_PASSIVE;
      else port_up[7] = 1'b0;
      foreach (gone[i]) forbid_port[port_key(0, sequence_a, gone[i])] = 1'b1;
      wait_cycles(30);
      alu_ready_percent = 70;
      wait_cycles(200);
      send_fup(0, 0, sequence_a);
      pause_round();
      foreach (masters0[i]) port_role[0][masters0[i]] = ROLE_MASTER;
      port_up = '1;
      wait_cycles(20);
    end

    // Grandmaster changes: one with a held Sync whose records are stamped,
    // one after the pairing with the late port's report still to come
    for (int round = 0; round < 2; round++) begin
      relay_round(1, 300);
      pause_round();
      msg.report_hold[late] = (round == 1) ? 900 : 0;
      sequence_a = next_sequence[0]++;
      send_sync(0, 0, sequence_a);
      wait_cycles(200);
      msg.report_hold[late] = 0;
      if (round == 1) begin
        wait_cycles(100);
        send_fup(0, 0, sequence_a);
        forbid_port[port_key(0, sequence_a, late)] = 1'b1;
      end
      wait_rx_idle();
      wait_cycles(300);
      grandmaster_change(0);
      wait_cycles(20);
      if (round == 0) send_discarded_fup(0, 0, sequence_a, RSN_FUP_EARLY);
      pause_round();
    end

    // A grandmaster change while a Follow_Up waits for tx_ready. That request,
    // and those of jobs already waiting for the channel, leave after the
    // clearing. The others are not checked here.
    begin
      int offered_port;
      relay_round(1, 300);
      pause_round();
      sequence_a = next_sequence[0]++;
      send_sync(0, 0, sequence_a);
      wait_rx_idle();
      wait_cycles(300);
      @(negedge clk);
      msg.tx_stall = 1'b1;
      send_fup(0, 0, sequence_a);
      info[info_key(0, sequence_a)].relay = EXPECT_ANY;
      seen = 1'b0;
      for (int c = 0; c < 2000 && !seen; c++) begin
        @(posedge clk);
        seen = tx_valid && tx.kind == TXK_FOLLOW_UP && tx.domain == '0 && tx.ref_id == sequence_a;
      end
      if (!seen) fail("no Follow_Up offered while tx_ready was held low");
      offered_port = $clog2(tx.port_mask);
      wait_cycles(20);
      grandmaster_change(0);
      wait_cycles(300);
      @(negedge clk);
      msg.tx_stall = 1'b0;
      pause_round();
      if (followups_of_port(0, sequence_a, offered_port) != 1) begin
        fail("the Follow_Up offered at the clearing was not taken after it");
      end
    end

    relay_round(0);
    relay_round(1);
    pause_round();

    foreach (owed_closed[reason]) begin
      $display("fup_owed: %0d reports closed by %s with a count shown", owed_closed[reason],
               reason);
    end
    if (owed_pair_cycles == 0) fail("no port and domain owed two Follow_Ups at once");
    if (owed_old_reports == 0) fail("no old relay reported after the next Sync paired");
    if (owed_before_pairing == 0 || owed_after_pairing == 0) begin
      fail("no Follow_Up of a report before the pairing or none of one after it");
    end
    if (owed_late_reports == 0) fail("no report came after its relay had ended");
    foreach (reasons[i]) begin
      if (!owed_closed.exists(reasons[i])) begin
        fail({"no report with a count shown closed by ", reasons[i]});
      end
    end
  endtask

  task automatic run_test(input string name);
    $display("test %s", name);
    case (name)
      "relay": test_relay();
      "onestep_rx": test_onestep_rx();
      "onestep_tx": test_onestep_tx();
      "onestep_hold": test_onestep_hold();
      "onestep_rollover": test_onestep_rollover();
      "onestep_origin": test_onestep_origin();
      "onestep_mode": test_onestep_mode();
      "fup_faults": test_fup_faults();
      "rollover": test_rollover();
      "timeout": test_timeout();
      "dr8": test_dr8();
      "nonslave": test_nonslave();
      "dropped": test_dropped();
      "reports": test_reports();
      "domains": test_domains();
      "reset": test_reset();
      "withdraw": test_withdraw();
      "stale_write": test_stale_write();
      "reload_clear": test_reload_clear();
      "origin": test_origin();
      "origin_edges": test_origin_edges();
      "origin_anchor": test_origin_anchor();
      "next_sync": test_next_sync();
      "late_report": test_late_report();
      "timeout_window": test_timeout_window();
      "origin_prev_clear": test_origin_prev_clear();
      "prev_port_flap": test_prev_port_flap();
      "fup_hand_back": test_fup_hand_back();
      "stall_others": test_stall_others();
      "old_relay": test_old_relay();
      "old_tlv": test_old_tlv();
      "report_wait": test_report_wait();
      "report_race": test_report_race();
      "stale_entry": test_stale_entry();
      "fup_owed": test_fup_owed();
      default: fail($sformatf("unknown test %s", name));
    endcase
  endtask

  initial begin
    string name;
    if (!$value$plusargs("TEST=%s", name)) name = "relay";
    #0.2 rst_n = 1'b0;
    randomize_setup();
    now_units = units_t'($urandom_range(100000) + 1000) * SECOND_UNITS + SECOND_UNITS -
        units_t'($urandom_range(20000)) * NS_UNITS;
    count = COUNT_W'($urandom());
    wait_cycles(5);
    rst_n <= 1'b1;
    wait_cycles(5);
    run_test(name);
    wait_rx_idle();
    wait_cycles(4000);
    final_checks();
    $display(
        "checks %0d, Follow_Ups %0d, servo samples %0d, worst correction error %0.3f units of 2^-16 ns",
        checks, fups_seen, servo_seen, worst_error);
    $display("one-step requests %0d for %0d ports, frames %0d, worst frame error %0.3f units",
             onestep_seen, onestep_ports_seen, onestep_frames, onestep_frame_worst);
    $display("fup_owed: %0d Follow_Ups checked, %0d cycles with two owed, %0d old relay reports",
             owed_spans_checked, owed_pair_cycles, owed_old_reports);
    errors += gm.errors;
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
