// Domain clock model and checker of the Syncs that wc_sync originates as
// grandmaster. It drives the anchors of wc_vclk, follows the interval ticks and
// checks every originated Sync request and Follow_Up of the domains it owns.
module tb_sync_gm
  import wc_pkg::*;
  import tb_sync_pkg::*;
#(
    parameter int unsigned NP = 10,
    parameter int unsigned ND = 4
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  wc_time_t                 now,
    input  logic            [ND-1:0] gm_self,
    input  wc_role_vec_t             port_role,
    input  logic            [NP-1:0] port_up,
    input  logic            [NP-1:0] as_capable,
    input  logic                     tmr_valid,
    input  wc_tmr_evt_t              tmr,
    input  logic                     tx_valid,
    input  wc_tx_req_t               tx,
    input  logic                     tx_ready,
    output wc_vclk_anchor_t          anchor      [ND],
    output logic                     anchor_valid[ND]
);

  typedef struct {
    units_t local_time;
    units_t domain_time;
    wc_rate_t rate;
    longint unsigned first_cycle;
    longint unsigned last_cycle;
  } line_t;

  typedef struct {
    longint unsigned cycle;
    logic [MAX_PORTS-1:0] mask;
  } tick_t;

  // Test controls
  bit                              owned               [ND];
  int unsigned                     reanchor_min = 0;
  int unsigned                     reanchor_max = 0;
  bit                              rate_changes = 1'b0;

  // Results
  int                              errors = 0;
  int unsigned                     syncs               [ND];
  int unsigned                     fups                [ND];
  int unsigned                     ticks_ignored       [ND];
  int unsigned                     moved_lines = 0;
  int unsigned                     pinned_fups = 0;
  int unsigned                     late_fups = 0;
  int unsigned                     open_unreported = 0;
  int unsigned                     open_reported = 0;
  int unsigned                     onestep_requests    [ND];
  int unsigned                     onestep_frames = 0;
  real                             onestep_worst = 0.0;

  line_t                           lines               [ND]  [$];
  tick_t                           tick_expect         [ND]  [$];
  logic            [MAX_PORTS-1:0] cancel_expect       [ND]  [$];
  bit                              origin_ref          [int];
  int                              pinned_line         [int];
  bit                              cut_off             [int];
  int unsigned                     followed            [int];
  logic            [         15:0] last_ref            [ND];
  bit                              last_ref_valid      [ND];
  longint unsigned                 next_reanchor       [ND];
  longint unsigned                 fall_cycle          [ND];
  int                              epoch = 0;
  int                              ref_epoch           [int];
  longint unsigned                 ref_cycle           [int];
  longint unsigned                 ref_tick            [int];
  logic            [MAX_PORTS-1:0] onestep_mask_expect [int];
  bit                              onestep_requested   [int];
  int                              onestep_line        [int];
  wc_ts80_t                        onestep_origin      [int];
  int unsigned                     onestep_done = 0;
  int unsigned                     frame_done = 0;
  longint unsigned                 cycle = 0;
  int unsigned                     sync_done = 0;
  int unsigned                     fup_done = 0;
  logic            [       ND-1:0] gm_self_before = '0;
  bit                              offer_open = 1'b0;

  function automatic void fail(input string text);
    errors++;
    $error("%s", text);
  endfunction

  function automatic int ref_key(input int domain, input logic [15:0] ref_id);
    return domain * 65536 + int'(ref_id);
  endfunction

  // Domain time of LocalClock t on a line, from the domain clock equation
  function automatic units_t line_time(input line_t line, input units_t t);
    units_t u;
    units_t scaled;
    u = t - line.local_time;
    scaled = (u * units_t'(signed'(line.rate)) + (units_t'(1) <<< 40)) >>> 41;
    return line.domain_time + u + scaled;
  endfunction

  function automatic bit has_slave(input int domain);
    for (int p = 0; p < NP; p++) if (port_role[domain][p] == ROLE_SLAVE) return 1'b1;
    return 1'b0;
  endfunction

  // A new anchor appears in the next cycle with anchor_changed high
  function automatic void place(input int domain, input units_t domain_time, input wc_rate_t rate);
    line_t line;
    line.local_time = to_units(now);
    line.domain_time = domain_time;
    line.rate = rate;
    line.first_cycle = cycle + 1;
    line.last_cycle = 0;
    if (lines[domain].size() != 0) lines[domain][$].last_cycle = cycle + 1;
    lines[domain].push_back(line);
    anchor[domain].local_time <= from_units(line.local_time);
    anchor[domain].domain_time <= from_units(line.domain_time);
    anchor[domain].rate <= rate;
    anchor_valid[domain] <= 1'b1;
  endfunction

  // First anchor of a domain clock, set as software would set it
  task automatic start_clock(input int domain, input units_t domain_time, input wc_rate_t rate);
    @(posedge clk);
    place(domain, domain_time, rate);
    next_reanchor[domain] = cycle + reanchor_min;
  endtask

  task automatic stop_clock(input int domain);
    @(posedge clk);
    anchor_valid[domain] <= 1'b0;
  endtask

  // The Follow_Ups of an origination must use exactly the line current now
  function automatic void pin_line(input int domain, input logic [15:0] ref_id);
    pinned_line[ref_key(domain, ref_id)] = lines[domain].size() - 1;
  endfunction

  // Bookkeeping at a gm_self fall: the pair in flight may lose its Follow_Up.
  // A tick of the last few cycles may or may not have been served.
  function automatic void note_fall(input int domain, input bit expect_cancel);
    fall_cycle[domain] = cycle;
    if (last_ref_valid[domain]) begin
      cut_off[ref_key(domain, last_ref[domain])] = 1'b1;
      foreach (tb_sync.msg.sent[k]) begin
        if ((k / 65536) % 16 == domain && tb_sync.msg.sent[k].ref_id == last_ref[domain] &&
            !tb_sync.msg.sent[k].dropped && tb_sync.msg.sent[k].followed == 0) begin
          if (tb_sync.msg.sent[k].reported) open_reported++;
          else open_unreported++;
        end
      end
    end
    if (expect_cancel && masters(port_role, domain, NP) != '0)
      cancel_expect[domain].push_back(masters(port_role, domain, NP));
    while (tick_expect[domain].size() != 0) begin
      if (tick_expect[domain][0].cycle + 20 < cycle) begin
        fail($sformatf("domain %0d: a tick was not served before gm_self fell", domain));
      end
      void'(tick_expect[domain].pop_front());
    end
  endfunction

  // After a relay phase the references continue from the relayed sequenceId
  function automatic void note_rise(input int domain);
    last_ref_valid[domain] = 1'b0;
  endfunction

  function automatic void note_reset();
    epoch++;
    for (int d = 0; d < ND; d++) tick_expect[d].delete();
    for (int d = 0; d < ND; d++) last_ref_valid[d] = 1'b0;
  endfunction

  initial begin
    for (int d = 0; d < ND; d++) begin
      owned[d] = 1'b0;
      syncs[d] = 0;
      onestep_requests[d] = 0;
      fups[d] = 0;
      ticks_ignored[d] = 0;
      last_ref_valid[d] = 1'b0;
      fall_cycle[d] = 0;
      anchor[d] = '0;
      anchor_valid[d] = 1'b0;
    end
  end

  // Anchors move along their line
  always @(posedge clk) begin
    cycle++;
    for (int d = 0; d < ND; d++) begin
      if (anchor_valid[d] && reanchor_max != 0 && cycle >= next_reanchor[d] &&
          lines[d].size() != 0) begin
        wc_rate_t rate;
        rate = lines[d][$].rate;
        if (rate_changes && $urandom_range(1) == 1)
          rate = rate + 32'($urandom_range(4000)) - 32'sd2000;
        place(d, line_time(lines[d][$], to_units(now)), rate);
        next_reanchor[d] = cycle + reanchor_min + $urandom_range(reanchor_max - reanchor_min);
      end
    end
  end

  // Qualifying ticks: from the lowest eligible master port of a grandmaster domain
  always @(posedge clk) begin
    if (rst_n && tmr_valid && tmr.kind == TMR_SYNC_TX && owned[tmr.domain]) begin
      logic [MAX_PORTS-1:0] mask;
      int first;
      mask  = eligible(port_role, MAX_PORTS'(port_up), MAX_PORTS'(as_capable), tmr.domain, NP);
      first = -1;
      for (int p = NP - 1; p >= 0; p--) if (mask[p]) first = p;
      if (int'(tmr.port) == first && gm_self[tmr.domain] && anchor_valid[tmr.domain] && !has_slave(
              tmr.domain
          )) begin
        tick_expect[tmr.domain].push_back('{cycle, mask});
      end else begin
        ticks_ignored[tmr.domain]++;
      end
    end
  end

  // Follow_Up offers: a new offer needs gm_self high in the cycle before it
  always @(posedge clk) begin
    if (rst_n && tx_valid && tx.kind == TXK_FOLLOW_UP && owned[tx.domain] && !offer_open &&
        origin_ref.exists(
            ref_key(tx.domain, tx.ref_id)
        ) && !gm_self_before[tx.domain]) begin
      fail($sformatf("Follow_Up of domain %0d offered after gm_self fell", tx.domain));
    end
    offer_open <= rst_n && tx_valid && !tx_ready;
    gm_self_before <= gm_self;
  end

  // Originated Sync requests and withdrawals
  always @(posedge clk) begin
    while (sync_done < tb_sync.msg.sync_log.size()) begin
      wc_tx_req_t req;
      longint unsigned when;
      req  = tb_sync.msg.sync_log[sync_done].req;
      when = tb_sync.msg.sync_log[sync_done].cycle;
      sync_done++;
      if (!owned[req.domain]) continue;
      if (req.cancel) begin
        if (cancel_expect[req.domain].size() == 0) begin
          fail($sformatf("unexpected withdrawal in domain %0d mask %h", req.domain, req.port_mask));
        end else if (cancel_expect[req.domain].pop_front() !== req.port_mask) begin
          fail($sformatf("withdrawal in domain %0d with mask %h", req.domain, req.port_mask));
        end
        continue;
      end
      syncs[req.domain]++;
      if (tick_expect[req.domain].size() == 0) begin
        fail($sformatf("domain %0d: Sync request ref %0d without a tick", req.domain, req.ref_id));
        continue;
      end
      begin
        tick_t tick;
        logic [MAX_PORTS-1:0] one_step;
        tick = tick_expect[req.domain].pop_front();
        one_step = tick.mask & tb_sync.regs.one_step_enable;
        if (req.port_mask !== (tick.mask & ~one_step)) begin
          fail($sformatf(
               "domain %0d: Sync mask %h, expected %h",
               req.domain,
               req.port_mask,
               tick.mask & ~one_step
               ));
        end
        if (when > tick.cycle + 100) begin
          fail($sformatf(
               "domain %0d: Sync request %0d cycles after its tick", req.domain, when - tick.cycle
               ));
        end
        if (one_step != '0) onestep_mask_expect[ref_key(req.domain, req.ref_id)] = one_step;
        ref_tick[ref_key(req.domain, req.ref_id)] = tick.cycle;

        // The domain's anchor may be loaded for the Sync before its request is taken
        take_ref(req.domain, req.ref_id, tick.cycle);
      end
    end
  end

  // Originated Follow_Ups against the domain clock at the egress time
  always @(posedge clk) begin
    while (fup_done < tb_sync.msg.fup_log.size()) begin
      wc_tx_req_t req;
      wc_tx_body_fup_t body;
      longint unsigned when;
      longint unsigned requested;
      int port;
      int domain;
      int sent_key;
      bit matched;
      units_t expected;
      wc_rate_t expected_rate;
      wc_time_t expected_time;
      line_t history[$];
      req  = tb_sync.msg.fup_log[fup_done].req;
      when = tb_sync.msg.fup_log[fup_done].cycle;
      fup_done++;
      domain = req.domain;
      if (!owned[domain]) continue;
      body = wc_tx_body_fup_t'(req.body);
      port = -1;
      for (int p = 0; p < NP; p++) if (req.port_mask[p]) port = p;
      if ($countones(req.port_mask) != 1) begin
        fail($sformatf("Follow_Up request with mask %h", req.port_mask));
        continue;
      end
      if (!origin_ref.exists(ref_key(domain, req.ref_id))) begin
        fail($sformatf(
             "Follow_Up in domain %0d for ref %0d that was not originated", domain, req.ref_id));
        continue;
      end
      fups[domain]++;
      sent_key = tb_sync.msg.key(port, domain, body.sequence_id);
      if (!tb_sync.msg.sent.exists(sent_key)) begin
        fail($sformatf(
             "Follow_Up on port %0d domain %0d for an unsent Sync %0d",
             port,
             domain,
             body.sequence_id
             ));
        continue;
      end
      if (tb_sync.msg.sent[sent_key].ref_id != req.ref_id)
        fail("Follow_Up ref differs from its Sync");
      if (tb_sync.msg.sent[sent_key].dropped) fail("Follow_Up for a dropped Sync");
      if (!tb_sync.msg.sent[sent_key].reported) fail("Follow_Up before the report");
      if (tb_sync.msg.sent[sent_key].followed != 0) begin
        fail($sformatf("second Follow_Up on port %0d domain %0d ref %0d", port, domain, req.ref_id
             ));
      end
      if (tb_sync.msg.sent[sent_key].one_step && !tb_sync.msg.sent[sent_key].fallback) begin
        fail($sformatf("Follow_Up on port %0d domain %0d for a Sync sent one-step", port, domain));
      end
      tb_sync.msg.sent[sent_key].followed++;
      if (ref_epoch[ref_key(domain, req.ref_id)] != epoch)
        fail("Follow_Up after reset for a Sync before it");
      if (fall_cycle[domain] != 0 && when > fall_cycle[domain] &&
          tb_sync.msg.sent[sent_key].report_cycle < fall_cycle[domain]) begin
        late_fups++;
      end

      // The anchor used must be one that was current between the Sync request
      // and now, and only one line may have been used
      requested = ref_cycle[ref_key(domain, req.ref_id)];
      matched   = 1'b0;
      expected  = 0;
      history   = lines[domain];
      if (history.size() != 0 && history[$].first_cycle > requested) moved_lines++;
      foreach (history[i]) begin
        if (history[i].first_cycle <= when &&
            (history[i].last_cycle == 0 || history[i].last_cycle + 2 >= requested)) begin
          units_t   candidate;
          wc_time_t candidate_time;
          candidate = line_time(history[i], tb_sync.msg.sent[sent_key].egress);
          candidate_time = from_units(candidate);
          if (!matched) begin
            expected = candidate;
            expected_rate = history[i].rate;
          end
          if (body.origin.sec == candidate_time.sec && body.origin.ns == 32'(candidate_time.ns) &&
              body.correction == 64'(candidate_time.frac) && body.rate_offset == history[i].rate) begin
            matched = 1'b1;
            expected = candidate;
            expected_rate = history[i].rate;
          end
        end
      end
      expected_time = from_units(expected);
      if (!matched) begin
        fail($sformatf(
             "domain %0d port %0d: origin %0d.%09d + %0d units rate %0d, expected %0d.%09d + %0d units rate %0d",
             domain,
             port,
             body.origin.sec,
             body.origin.ns,
             body.correction,
             signed'(body.rate_offset),
             expected_time.sec,
             expected_time.ns,
             expected_time.frac,
             signed'(expected_rate)
             ));
      end
      if (pinned_line.exists(ref_key(domain, req.ref_id))) begin
        line_t pinned;
        wc_time_t pinned_time;
        pinned = history[pinned_line[ref_key(domain, req.ref_id)]];
        pinned_time = from_units(line_time(pinned, tb_sync.msg.sent[sent_key].egress));
        pinned_fups++;
        if (body.origin.sec != pinned_time.sec || body.origin.ns != 32'(pinned_time.ns) ||
            body.correction != 64'(pinned_time.frac) || body.rate_offset != pinned.rate) begin
          fail($sformatf(
               "domain %0d port %0d: origin %0d.%09d + %0d units rate %0d, the line of the load gives %0d.%09d + %0d units rate %0d",
               domain,
               port,
               body.origin.sec,
               body.origin.ns,
               body.correction,
               signed'(body.rate_offset),
               pinned_time.sec,
               pinned_time.ns,
               pinned_time.frac,
               signed'(pinned.rate)
               ));
        end
      end
      if (body.correction[63:16] != '0 || body.origin.ns >= 32'(NS_PER_SEC)) begin
        fail($sformatf(
             "correction %0d or nanoseconds %0d out of range", body.correction, body.origin.ns));
      end
      if (body.tlv != '0) begin
        fail($sformatf("domain %0d Follow_Up of ref %0d carries TLV fields %h", domain, req.ref_id,
                       body.tlv));
      end
    end
  end

  // Every reported origin Sync of this epoch, not dropped and not cut off by a
  // fall of gm_self, has exactly one Follow_Up
  function automatic void final_checks();
    foreach (tb_sync.msg.sent[k]) begin
      int port;
      int domain;
      int key;
      port = k / 1048576;
      domain = (k / 65536) % 16;
      key = ref_key(domain, tb_sync.msg.sent[k].ref_id);
      if (!owned[domain] || !origin_ref.exists(key) || ref_epoch[key] != epoch) continue;
      if (tb_sync.msg.sent[k].dropped || !tb_sync.msg.sent[k].reported) continue;
      if (tb_sync.msg.sent[k].one_step && !tb_sync.msg.sent[k].fallback) continue;
      if (cut_off.exists(key)) continue;
      if (tb_sync.msg.sent[k].followed != 1) begin
        fail($sformatf(
             "origin Sync ref %0d on port %0d domain %0d has %0d Follow_Ups",
             tb_sync.msg.sent[k].ref_id,
             port,
             domain,
             tb_sync.msg.sent[k].followed
             ));
      end
    end
    for (int d = 0; d < ND; d++) begin
      if (tick_expect[d].size() != 0)
        fail($sformatf("domain %0d: %0d ticks not served", d, tick_expect[d].size()));
      if (cancel_expect[d].size() != 0)
        fail($sformatf("domain %0d: %0d withdrawals missing", d, cancel_expect[d].size()));
    end
    foreach (onestep_mask_expect[k]) begin
      if (!onestep_requested.exists(k) && ref_epoch[k] == epoch && !cut_off.exists(k)) begin
        fail($sformatf("domain %0d: no one-step request for ref %0d", k / 65536, k % 65536));
      end
    end
  endfunction

  // Originated one-step Sync requests: the origin written to domain word 0
  // is the domain time at the reference count with whole nanoseconds, and
  // prepared its fraction, on one line current between tick and request
  function automatic void take_ref(input int domain, input logic [15:0] ref_id,
                                   input longint unsigned when);
    if (last_ref_valid[domain] && ref_id !== last_ref[domain] + 16'd1) begin
      fail($sformatf("domain %0d: originated ref %0d after %0d", domain, ref_id, last_ref[domain]));
    end
    last_ref[domain] = ref_id;
    last_ref_valid[domain] = 1'b1;
    origin_ref[ref_key(domain, ref_id)] = 1'b1;
    ref_epoch[ref_key(domain, ref_id)] = epoch;
    ref_cycle[ref_key(domain, ref_id)] = when;
  endfunction

  always @(posedge clk) begin
    while (onestep_done < tb_sync.msg.onestep_log.size()) begin
      wc_tx_req_t req;
      wc_tx_body_onestep_t body;
      longint unsigned when;
      logic [CTX_DATA_W-1:0] word0;
      logic [CTX_DATA_W-1:0] word2;
      wc_ts80_t origin;
      units_t ref_time;
      int margin;
      int key;
      bit matched;
      longint unsigned tick_cycle;
      line_t history[$];
      req = tb_sync.msg.onestep_log[onestep_done].req;
      when = tb_sync.msg.onestep_log[onestep_done].cycle;
      body = wc_tx_body_onestep_t'(req.body);
      margin = int'(signed'(20'(body.ref_count - tb_sync.msg.onestep_log[onestep_done].count)));
      ref_time = tb_sync.msg.onestep_log[onestep_done].now_units + units_t'(margin) *
          units_t'(tb_sync.INCREMENT);
      onestep_done++;
      if (!owned[req.domain]) continue;
      key = ref_key(req.domain, req.ref_id);
      onestep_requests[req.domain]++;
      if (onestep_requested.exists(key))
        fail($sformatf("second one-step request for ref %0d", req.ref_id));
      onestep_requested[key] = 1'b1;
      if (origin_ref.exists(key) && ref_epoch[key] == epoch) begin
        if (!onestep_mask_expect.exists(key) || req.port_mask !== onestep_mask_expect[key]) begin
          fail($sformatf(
               "domain %0d: one-step mask %h for ref %0d", req.domain, req.port_mask, req.ref_id));
        end
        tick_cycle = ref_tick[key];
      end else begin
        tick_t tick;
        if (tick_expect[req.domain].size() == 0) begin
          fail($sformatf(
               "domain %0d: one-step request ref %0d without a tick", req.domain, req.ref_id));
          continue;
        end
        tick = tick_expect[req.domain].pop_front();
        if (req.port_mask !== tick.mask || (tick.mask & ~tb_sync.regs.one_step_enable) != '0) begin
          fail($sformatf(
               "domain %0d: one-step mask %h, tick mask %h", req.domain, req.port_mask, tick.mask));
        end
        tick_cycle = tick.cycle;
        syncs[req.domain]++;
        take_ref(req.domain, req.ref_id, tick.cycle);
        ref_tick[key] = tick.cycle;
      end
      if (when > tick_cycle + 800) begin
        fail($sformatf(
             "domain %0d: one-step request %0d cycles after its tick", req.domain, when - tick_cycle
             ));
      end

      word0 = tb_sync.msg.mem[ctx_domain_addr(DOMAIN_W'(req.domain), 2'd0)];
      word2 = tb_sync.msg.mem[ctx_domain_addr(DOMAIN_W'(req.domain), 2'd2)];
      origin = word0[223:144];
      onestep_origin[key] = origin;
      if (word0[143:0] != '0 || word0[239:224] != req.ref_id) begin
        fail($sformatf(
             "domain %0d word 0 holds TLV %h and ref %0d at the one-step request",
             req.domain,
             word0[143:0],
             word0[239:224]
             ));
      end
      matched = 1'b0;
      history = lines[req.domain];
      foreach (history[i]) begin
        if (!matched && history[i].first_cycle <= when &&
            (history[i].last_cycle == 0 || history[i].last_cycle + 2 >= tick_cycle)) begin
          wc_time_t candidate;
          candidate = from_units(line_time(history[i], ref_time));
          if (origin.sec == candidate.sec && origin.ns == 32'(candidate.ns) &&
              body.prepared == 64'(candidate.frac) && word2[95:64] == history[i].rate) begin
            real ratio;
            real error;
            matched = 1'b1;
            onestep_line[key] = i;
            ratio = 1.0 + real'(signed'(history[i].rate)) / TWO_41;
            error = real'(body.step) - real'(tb_sync.INCREMENT) * ratio;
            if (error > 2.0 || error < -2.0) begin
              fail($sformatf(
                   "origin one-step step %0d, expected %0.2f",
                   body.step,
                   real'(tb_sync.INCREMENT) * ratio
                   ));
            end
            error = real'(body.lane_term) - 4.0 * real'(LANE_STEP_SCALED) * ratio;
            if (error > 2.0 || error < -2.0) begin
              fail($sformatf("origin one-step lane term %0d", body.lane_term));
            end
          end
        end
      end
      if (!matched) begin
        fail($sformatf(
             "domain %0d ref %0d: one-step origin %0d.%09d + %0d units, rate %0d in word 2, on no line",
             req.domain,
             req.ref_id,
             origin.sec,
             origin.ns,
             body.prepared,
             signed'(word2[95:64])
             ));
      end
    end
  end

  // Originated one-step frames: originTimestamp plus the correction the shim
  // completes is the domain time at the egress instant, within 1 ns
  always @(posedge clk) begin
    while (frame_done < tb_sync.msg.onestep_sent.size()) begin
      int key;
      units_t total;
      units_t expected;
      real error;
      key = ref_key(tb_sync.msg.onestep_sent[frame_done].domain,
                    tb_sync.msg.onestep_sent[frame_done].ref_id);
      frame_done++;
      if (!owned[tb_sync.msg.onestep_sent[frame_done-1].domain]) continue;
      if (!onestep_line.exists(key)) begin
        fail("one-step frame of an origination without a matched request");
        continue;
      end
      onestep_frames++;
      total = to_units(
        {onestep_origin[key].sec, onestep_origin[key].ns[29:0], 16'h0}
      ) + tb_sync.shim_correction(
        tb_sync.msg.onestep_sent[frame_done-1].body,
        tb_sync.msg.onestep_sent[frame_done-1].count,
        tb_sync.msg.onestep_sent[frame_done-1].lane,
        tb_sync.regs.egress_latency[tb_sync.msg.onestep_sent[frame_done-1].port]
      );
      expected = line_time(
        lines[tb_sync.msg.onestep_sent[frame_done-1].domain][onestep_line[key]],
        tb_sync.msg.onestep_sent[frame_done-1].stamp
      );
      error = units_real(total - expected);
      if (error < 0.0) error = -error;
      if (error > onestep_worst) onestep_worst = error;
      if (error > 65536.0) begin
        fail($sformatf(
             "domain %0d port %0d: originTimestamp plus correction off by %0.3f ns",
             tb_sync.msg.onestep_sent[frame_done-1].domain,
             tb_sync.msg.onestep_sent[frame_done-1].port,
             error / 65536.0
             ));
      end
    end
  end

endmodule
