// Peer delay unit testbench
`timescale 1ps / 1ps
module tb_pdelay;
  import wc_pkg::*;

  localparam int unsigned CLK_PS = 2222;
  localparam wc_cfg_t CFG = WC_CFG_PRODUCT;
  localparam int NP = CFG.num_ports;
  localparam longint INC = 64'h238E4;
  localparam longint LANE_STEP = 52429;
  localparam longint NS = 65536;
  localparam longint COUNT_MOD = 1 << COUNT_W;
  localparam int TICK_CYCLES = 6000;
  localparam longint ONE_NS_SCALED = NS;
  localparam real RATE_TOLERANCE = 0.1e-6;

  // Worst-case environment of the bound scenarios. OFFER_CYCLES and HOLD_CYCLES
  // are the receive dispatch's shortest offer (withdrawal at offer age 4) and
  // longest refusal (its 64-cycle retry timer). Neither wc_msg nor wc_alu
  // specifies how long it may keep a peer delay request waiting, so TX_WAIT and
  // ALU_WAIT are the waits we assume and drive.
  localparam int OFFER_CYCLES = 5;
  localparam int HOLD_CYCLES = 64;
  localparam int TX_WAIT = 64;
  localparam int ALU_WAIT = 8;
  localparam int DIV_CYCLES = 36;
  localparam int ALU_CYCLES = 6;

  typedef logic signed [127:0] big_t;
  localparam big_t SEC_SCALED = 128'sd1_000_000_000 * 128'sd65536;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #(CLK_PS / 2) clk = ~clk;

  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  int errors = 0;
  string scenario;

  // Design under test
  wc_regs_t regs;
  logic port_up[NP];
  logic rx_valid;
  wc_rx_msg_t rx;
  logic rx_ready;
  logic rx_hold;
  logic tmr_valid;
  wc_tmr_evt_t tmr;
  logic tx_valid;
  wc_tx_req_t tx;
  logic tx_ready;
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
  logic as_capable[NP];
  logic cnt_valid;
  wc_cnt_evt_t cnt;
  logic cnt_ready;
  logic [NUM_IRQ-1:0] irq_set;

  wc_pdelay #(
      .CFG(CFG)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .regs            (regs),
      .port_up         (port_up),
      .rx_valid        (rx_valid),
      .rx              (rx),
      .rx_ready        (rx_ready),
      .rx_hold         (rx_hold),
      .tmr_valid       (tmr_valid),
      .tmr             (tmr),
      .tx_valid        (tx_valid),
      .tx              (tx),
      .tx_ready        (tx_ready),
      .rpt_valid       (rpt_valid),
      .rpt             (rpt),
      .rpt_ready       (rpt_ready),
      .alu_req_valid   (alu_req_valid),
      .alu_req         (alu_req),
      .alu_req_ready   (alu_req_ready),
      .alu_rsp_valid   (alu_rsp_valid),
      .alu_rsp         (alu_rsp),
      .lookup_valid    (lookup_valid),
      .lookup          (lookup),
      .lookup_ready    (lookup_ready),
      .lookup_rsp_valid(lookup_rsp_valid),
      .lookup_rsp      (lookup_rsp),
      .as_capable      (as_capable),
      .cnt_valid       (cnt_valid),
      .cnt             (cnt),
      .cnt_ready       (cnt_ready),
      .irq_set         (irq_set)
  );

  // LocalClock seen by the ALU model, exact multiples of the increment
  big_t lclk_base;

  function automatic big_t local_at(longint c);
    return lclk_base + big_t'(c) * big_t'(INC);
  endfunction

  function automatic big_t time_total(logic [95:0] v);
    wc_time_t t;
    t = v[93:0];
    return big_t'({80'h0, t.sec}) * SEC_SCALED + big_t'({98'h0, t.ns}) * big_t'(NS) +
        big_t'({112'h0, t.frac});
  endfunction

  function automatic wc_time_t time_of(big_t total);
    big_t sec;
    big_t rem;
    wc_time_t t;
    sec = total / SEC_SCALED;
    rem = total - sec * SEC_SCALED;
    if (rem < 0) begin
      rem += SEC_SCALED;
      sec -= 1;
    end
    t.sec  = sec[47:0];
    t.ns   = 30'(rem / big_t'(NS));
    t.frac = 16'(rem % big_t'(NS));
    return t;
  endfunction

  function automatic big_t sext96(logic [95:0] v);
    return big_t'($signed(v));
  endfunction

  // Behavioural ALU: the arithmetic of the specification, in-order responses
  typedef struct {
    longint due;
    wc_alu_rsp_t rsp;
  } alu_job_t;

  alu_job_t alu_queue[$];
  longint alu_last_due = 0;
  int alu_ready_pct = 70;
  int alu_ops = 0;
  // With alu_wait set, every request is granted in its alu_wait-th cycle, and
  // none while a division is in flight, as wc_alu treats the divider's client
  int alu_wait = 0;
  int alu_age = 0;
  longint div_due = 0;

  function automatic wc_alu_rsp_t alu_compute(wc_alu_req_t r, longint now_cycle);
    wc_alu_rsp_t o;
    big_t x;
    big_t q;
    o = '0;
    o.tag = r.tag;
    case (r.op)
      ALU_CONV: begin
        wc_raw_ts_t raw;
        longint back;
        raw  = r.a[22:0];
        back = (now_cycle - longint'(raw.count)) % COUNT_MOD;
        if (back < 0) back += COUNT_MOD;
        x = local_at(now_cycle) - big_t'(back) * big_t'(INC) +
            big_t'(raw.lane) * big_t'(LANE_STEP) + sext96(r.b);
        o.result = 96'(time_of(x));
      end
      ALU_TDIFF: begin
        x = time_total(r.a) - time_total(r.b);
        o.result = 96'(x);
      end
      ALU_TSUM: begin
        x = time_total(r.a) + sext96(r.b);
        o.result = 96'(time_of(x));
        o.overflow = sext96(r.b) >= 4 * SEC_SCALED || sext96(r.b) <= -4 * SEC_SCALED;
      end
      ALU_ADD: o.result = r.a + r.b;
      ALU_SUB: o.result = r.a - r.b;
      ALU_MUL: begin
        x = big_t'($signed(r.a[63:0])) * big_t'($signed(r.b[31:0]));
        if (r.shift != 0) x += big_t'(1) <<< (r.shift - 1);
        x = x >>> r.shift;
        o.result = 96'(x);
      end
      default: begin
        big_t b;
        b = big_t'($signed(r.b[63:0]));
        if (b == 0) begin
          o.overflow = 1'b1;
          o.result   = sext96(r.a) < 0 ? 96'(-(big_t'(1) <<< 63)) : 96'((big_t'(1) <<< 63) - 1);
        end else begin
          q = sext96(r.a) / b;
          if (q >= (big_t'(1) <<< 63) || q < -(big_t'(1) <<< 63)) begin
            o.overflow = 1'b1;
            q = q < 0 ? -(big_t'(1) <<< 63) : (big_t'(1) <<< 63) - 1;
          end
          o.result = 96'(q);
        end
      end
    endcase
    return o;
  endfunction

  always @(posedge clk) begin
    alu_rsp_valid <= 1'b0;
    if (alu_req_valid && alu_req_ready) begin
      alu_job_t j;
      longint   latency;
      latency = (alu_req.op == ALU_DIV) ? 32 : 6 + $urandom_range(0, 4);
      if (alu_wait != 0) latency = (alu_req.op == ALU_DIV) ? DIV_CYCLES : ALU_CYCLES;
      j.due   = cycle + latency;
      if (alu_req.op == ALU_DIV) div_due = j.due;
      if (j.due <= alu_last_due) j.due = alu_last_due + 1;
      alu_last_due = j.due;
      j.rsp = alu_compute(alu_req, cycle);
      alu_queue.push_back(j);
      alu_ops++;
    end
    if (alu_queue.size() > 0 && alu_queue[0].due <= cycle) begin
      alu_rsp_valid <= 1'b1;
      alu_rsp <= alu_queue[0].rsp;
      void'(alu_queue.pop_front());
    end
    if (alu_wait == 0) begin
      alu_req_ready <= ($urandom_range(0, 99) < alu_ready_pct);
    end else begin
      if (alu_req_valid && alu_req_ready) alu_age = 0;
      else if (alu_req_valid) alu_age++;
      alu_req_ready <= alu_req_valid && !alu_req_ready && alu_age + 1 >= alu_wait &&
          cycle + 1 > div_due;
    end
  end

  // Peers: clock offset and rate, link delay, identities
  big_t peer_offset[NP];
  longint peer_ppb[NP];
  big_t link_delay[NP];
  wc_port_id_t peer_id[NP];
  wc_port_id_t other_id[NP];
  logic [7:0] peer_lane[NP];

  function automatic big_t peer_time(int p, big_t local_time);
    return peer_offset[p] + local_time + (local_time * big_t'(peer_ppb[p])) / big_t'(1_000_000_000);
  endfunction

  function automatic wc_port_id_t our_id(int p);
    wc_port_id_t id;
    id.clock_identity = regs.clock_identity;
    id.port_number = 16'(p + 1);
    return id;
  endfunction

  // Split a time into a message timestamp and a correction holding the rest
  function automatic void split_time(big_t t, big_t extra, output wc_ts80_t ts,
                                     output wc_dur_t correction);
    wc_time_t whole;
    big_t carried;
    whole = time_of(t - extra);
    ts.sec = whole.sec;
    ts.ns = {2'b00, whole.ns};
    carried = t - (big_t'({80'h0, ts.sec}) * SEC_SCALED + big_t'({96'h0, ts.ns}) * big_t'(NS));
    correction = 64'(carried);
  endfunction

  function automatic big_t ts_total(wc_ts80_t ts);
    return big_t'({80'h0, ts.sec}) * SEC_SCALED + big_t'({96'h0, ts.ns}) * big_t'(NS);
  endfunction

  // Scheduled inputs to the design
  typedef struct {
    longint due;
    longint order;
    longint hold;
    int withdrawn;
    wc_rx_msg_t msg;
    big_t stamp;
    int down_epoch;
  } rx_item_t;

  typedef struct {
    longint due;
    longint order;
    wc_tx_rpt_t rpt;
    big_t stamp;
    int generation;
    int down_epoch;
  } rpt_item_t;

  rx_item_t rx_items[$];
  rpt_item_t rpt_items[$];
  longint order_count = 0;
  int down_epoch[NP];

  task automatic schedule_rx(longint due, wc_rx_msg_t msg, big_t stamp);
    rx_item_t item;
    int at;
    item.due = due;
    item.order = order_count++;
    item.hold = 0;
    item.withdrawn = 0;
    item.msg = msg;
    item.stamp = stamp;
    item.down_epoch = down_epoch[msg.port];
    at = rx_items.size();
    for (int i = 0; i < rx_items.size(); i++) begin
      if (rx_items[i].due > due) begin
        at = i;
        break;
      end
    end
    rx_items.insert(at, item);
  endtask

  task automatic schedule_rpt(longint due, wc_tx_rpt_t r, big_t stamp, int generation);
    rpt_item_t item;
    int at;
    item.due = due;
    item.order = order_count++;
    item.rpt = r;
    item.stamp = stamp;
    item.generation = generation;
    item.down_epoch = down_epoch[r.port];
    at = rpt_items.size();
    for (int i = 0; i < rpt_items.size(); i++) begin
      if (rpt_items[i].due > due) begin
        at = i;
        break;
      end
    end
    rpt_items.insert(at, item);
  endtask

  function automatic wc_rx_msg_t make_msg(int p, wc_msg_type_e kind, wc_port_id_t source,
                                          logic [15:0] sequence_id, longint stamp_cycle,
                                          logic [2:0] lane);
    wc_rx_msg_t m;
    m = '0;
    m.port = PORT_W'(p);
    m.msg_type = kind;
    m.major_sdo_id = SDO_CMLDS;
    m.source_port_id = source;
    m.sequence_id = sequence_id;
    m.rx_ts.count = COUNT_W'(stamp_cycle % COUNT_MOD);
    m.rx_ts.lane = lane;
    return m;
  endfunction

  // Reference model of the specification, one record per port
  typedef enum {
    M_IDLE,
    M_WAIT_T1,
    M_WAIT_RESP,
    M_WAIT_FUP,
    M_DONE,
    M_MULTI,
    M_LOST
  } mstate_e;

  typedef struct {
    mstate_e state;
    int generation;
    logic [15:0] sequence_id;
    wc_port_id_t responder;
    big_t t1;
    big_t t4;
    big_t t2c;
    big_t prev_t3c;
    big_t prev_t4;
    bit window;
    real rate;
    bit rate_valid;
    real mld;
    bit measured;
    bit capable;
    int lost;
    int faults;
    int multiple;
    int holdoff;
    bit expect_req;
  } model_t;

  model_t model[NP];
  int expected_count[NP][32];
  int seen_count[NP][32];
  int expected_stops = 0;
  int seen_stops = 0;
  int exchanges_done[NP];
  int checks_done = 0;

  task automatic model_reset_port(int p);
    model[p].state = M_IDLE;
    model[p].window = 1'b0;
    model[p].rate = 0.0;
    model[p].rate_valid = 1'b0;
    model[p].capable = 1'b0;
    model[p].lost = 0;
    model[p].faults = 0;
    model[p].multiple = 0;
    model[p].holdoff = 0;
    model[p].expect_req = 1'b0;
    model[p].measured = 1'b0;
  endtask

  function automatic bit model_sends_on_tick(int p);
    model_t m;
    bit counts_lost;
    bit stop;
    bit send;
    m = model[p];
    counts_lost = m.state inside {M_WAIT_T1, M_WAIT_RESP, M_WAIT_FUP, M_LOST, M_MULTI};
    if (counts_lost) begin
      if (m.lost < 255) m.lost++;
      if (m.lost > int'(regs.allowed_lost_responses)) begin
        m.capable = 1'b0;
        m.window  = 1'b0;
      end
      if (m.state != M_MULTI) expected_count[p][RSN_PDELAY_LOST]++;
    end
    if (m.state == M_MULTI) m.multiple++;
    else if (m.state != M_IDLE) m.multiple = 0;
    stop = m.state == M_MULTI && m.multiple == 3;
    send = 1'b0;
    if (stop) begin
      m.multiple = 0;
      m.capable  = 1'b0;
      m.window   = 1'b0;
      expected_stops++;
      if (regs.pdelay_holdoff_intervals != 0) m.holdoff = int'(regs.pdelay_holdoff_intervals) - 1;
      else send = 1'b1;
    end else if (m.holdoff != 0) begin
      m.holdoff--;
    end else begin
      send = 1'b1;
    end
    m.state = send ? M_WAIT_T1 : M_IDLE;
    m.expect_req = send;
    model[p] = m;
    return send;
  endfunction

  task automatic model_report(int p, wc_tx_rpt_t r, big_t t1, int generation);
    if (generation != model[p].generation || model[p].state != M_WAIT_T1) return;
    if (r.dropped) begin
      model[p].state = M_LOST;
      return;
    end
    model[p].sequence_id = r.sequence_id;
    model[p].t1 = t1;
    model[p].state = M_WAIT_RESP;
  endtask

  task automatic model_resp(int p, wc_rx_msg_t m, big_t t4);
    wc_body_pdelay_t body;
    bit match;
    body = m.body;
    match = body.requesting_port_id == our_id(p) && m.sequence_id == model[p].sequence_id &&
        model[p].state != M_IDLE && model[p].state != M_WAIT_T1 && model[p].state != M_LOST;
    if (match && model[p].state == M_WAIT_RESP) begin
      model[p].t4 = t4;
      model[p].t2c = ts_total(body.timestamp) + big_t'($signed(m.correction));
      model[p].responder = m.source_port_id;
      model[p].state = M_WAIT_FUP;
    end else if (match) begin
      model[p].state = M_MULTI;
      expected_count[p][RSN_PDELAY_MULTIPLE]++;
    end else begin
      expected_count[p][RSN_PDELAY_MISMATCH]++;
    end
  endtask

  task automatic model_fup(int p, wc_rx_msg_t m);
    wc_body_pdelay_t body;
    bit ok;
    big_t t3c;
    real d41;
    real d32;
    body = m.body;
    ok   = body.requesting_port_id == our_id(p) && m.sequence_id == model[p].sequence_id;
    if (model[p].state == M_WAIT_FUP && ok && m.source_port_id == model[p].responder) begin
      bit good;
      t3c = ts_total(body.timestamp) + big_t'($signed(m.correction));
      if (model[p].window) begin
        real nrr;
        nrr = real'(t3c - model[p].prev_t3c) / real'(model[p].t4 - model[p].prev_t4);
        if (nrr - 1.0 < 0.00097 && nrr - 1.0 > -0.00097) begin
          model[p].rate = nrr - 1.0;
          model[p].rate_valid = 1'b1;
        end else begin
          model[p].rate_valid = 1'b0;
        end
      end
      d41 = real'(model[p].t4 - model[p].t1);
      d32 = real'(t3c - model[p].t2c);
      model[p].mld = (d41 * (1.0 + model[p].rate) - d32) / 2.0;
      model[p].measured = 1'b1;
      good = model[p].mld <= real'(regs.mean_link_delay_threshold) * real'(NS) &&
          model[p].rate_valid;
      if (good) begin
        model[p].capable = 1'b1;
        model[p].faults  = 0;
      end else begin
        if (model[p].faults < 255) model[p].faults++;
        if (model[p].faults > int'(regs.allowed_faults)) begin
          model[p].capable = 1'b0;
          model[p].faults  = 0;
        end
      end
      model[p].lost = 0;
      model[p].window = 1'b1;
      model[p].prev_t3c = t3c;
      model[p].prev_t4 = model[p].t4;
      model[p].state = M_DONE;
      exchanges_done[p]++;
    end else if (model[p].state == M_MULTI && ok) begin
      expected_count[p][RSN_PDELAY_MULTIPLE]++;
    end else begin
      expected_count[p][RSN_PDELAY_MISMATCH]++;
    end
  endtask

  // Receive and report drivers. Like wc_rx_dispatch, the receive driver may
  // withdraw an offer after four cycles without ready and offer it again later,
  // with messages of other ports allowed to pass it meanwhile. The bound
  // scenarios withdraw at the dispatch's own earliest cycle (withdraw_age 5)
  // and may spare responses after a number of withdrawals (response_cap, -1
  // for never), as when the traffic for the other consumers has stopped.
  // A held offer is kept, as the dispatch does while the link is up. With
  // honour_hold clear the driver also withdraws held offers, to check that a
  // job whose offer goes mid-way leaves nothing behind.
  int pct_withdraw = 0;
  bit honour_hold = 1'b1;
  int withdraw_age = 4;
  int hold_min = 1;
  int hold_max = 64;
  int response_cap = -1;
  int withdrawals = 0;
  int request_withdrawals = 0;
  int response_withdrawals = 0;
  int held_keeps = 0;
  int hold_length = 0;
  int hold_longest = 0;

  always @(posedge clk) begin
    hold_length = rx_hold ? hold_length + 1 : 0;
    if (hold_length > hold_longest) hold_longest = hold_length;
  end
  int responses_taken = 0;
  int response_shortest = 0;
  longint offer_order;
  int offer_age;

  // Longest wait of a peer's Pdelay_Req, from the cycle it could first be
  // offered to its take and to the acceptance of its Pdelay_Resp
  longint take_longest = 0;
  longint answer_longest = 0;

  function automatic bit may_withdraw(int index);
    if (rx_items[index].msg.msg_type == MSG_PDELAY_REQ || response_cap < 0) return 1'b1;
    return rx_items[index].withdrawn < response_cap;
  endfunction

  function automatic int offered_index();
    for (int i = 0; i < rx_items.size(); i++) if (rx_items[i].order == offer_order) return i;
    return -1;
  endfunction

  function automatic int next_offer();
    bit [NP-1:0] blocked;
    blocked = '0;
    for (int i = 0; i < rx_items.size(); i++) begin
      int p;
      p = rx_items[i].msg.port;
      if (rx_items[i].due > cycle) break;
      if (!blocked[p] && rx_items[i].hold <= cycle) return i;
      blocked[p] = 1'b1;
    end
    return -1;
  endfunction

  always @(posedge clk) begin
    if (rx_valid && rx_ready) begin
      rx_item_t item;
      int p;
      item = rx_items[offered_index()];
      rx_items.delete(offered_index());
      p = item.msg.port;
      if (item.msg.msg_type == MSG_PDELAY_REQ && cycle - item.due > take_longest)
        take_longest = cycle - item.due;
      if (item.msg.msg_type == MSG_PDELAY_RESP) begin
        responses_taken++;
        if (response_shortest == 0 || offer_age < response_shortest) response_shortest = offer_age;
      end
      if (port_up[p]) begin
        case (item.msg.msg_type)
          MSG_PDELAY_RESP: model_resp(p, item.msg, item.stamp);
          MSG_PDELAY_RESP_FUP: model_fup(p, item.msg);
          default: ;
        endcase
      end
      rx_valid <= 1'b0;
    end else if (rx_valid && pct_withdraw != 0 && offer_age >= withdraw_age &&
                 (!rx_hold || !honour_hold) && may_withdraw(offered_index()) &&
                 chance(pct_withdraw)) begin
      rx_items[offered_index()].hold = cycle + $urandom_range(hold_min, hold_max);
      rx_items[offered_index()].withdrawn++;
      withdrawals++;
      if (rx.msg_type == MSG_PDELAY_REQ) request_withdrawals++;
      if (rx.msg_type == MSG_PDELAY_RESP) response_withdrawals++;
      rx_valid <= 1'b0;
    end else if (rx_valid) begin
      if (pct_withdraw != 0 && offer_age >= withdraw_age && rx_hold && honour_hold) held_keeps++;
      offer_age++;
    end else if (next_offer() >= 0) begin
      int next;
      next = next_offer();
      // A frame that was on the link when it went down is lost once the link is up
      // again. While the port is still down it is offered, and must be ignored.
      if (port_up[rx_items[next].msg.port] &&
          rx_items[next].down_epoch != down_epoch[rx_items[next].msg.port]) begin
        rx_items.delete(next);
      end else begin
        offer_order = rx_items[next].order;
        offer_age   = 1;
        rx_valid <= 1'b1;
        rx <= rx_items[next].msg;
      end
    end

    if (rpt_valid && rpt_ready) begin
      rpt_item_t item;
      int p;
      item = rpt_items[0];
      void'(rpt_items.pop_front());
      p = item.rpt.port;
      if (port_up[p] && item.rpt.kind == TXK_PDELAY_REQ)
        model_report(p, item.rpt, item.stamp, item.generation);
      if (port_up[p] && item.rpt.kind == TXK_PDELAY_RESP) responder_report(p, item);
      rpt_valid <= 1'b0;
    end else if (!rpt_valid && rpt_items.size() > 0 && rpt_items[0].due <= cycle) begin
      rpt_valid <= 1'b1;
      rpt <= rpt_items[0].rpt;
    end
  end

  // Exchange behaviour of the peer, chosen per Pdelay_Req
  typedef struct {
    bit silent;
    bit lose_fup;
    bit report_drop;
    bit second_early;
    bit second_late;
    bit wrong_seq;
    bit wrong_requester;
    bit fup_other;
  } knobs_t;

  int pct_silent = 0;
  int pct_lose_fup = 0;
  int pct_report_drop = 0;
  int pct_second_early = 0;
  int pct_second_late = 0;
  int pct_wrong_seq = 0;
  int pct_wrong_requester = 0;
  int pct_fup_other = 0;
  bit force_silent[NP];
  bit force_second[NP];

  function automatic bit chance(int pct);
    return $urandom_range(0, 99) < pct;
  endfunction

  logic [15:0] msg_sequence[NP];

  // The initiator's Pdelay_Req reached the wire: report it and play the peer
  task automatic peer_exchange(int p, wc_tx_req_t req);
    knobs_t k;
    longint c1;
    longint c4;
    longint c_fup;
    logic [2:0] lane1;
    logic [2:0] lane4;
    big_t t1;
    big_t t4;
    big_t t2;
    big_t t3;
    wc_tx_rpt_t r;
    wc_rx_msg_t m;
    wc_body_pdelay_t body;
    wc_ts80_t ts;
    wc_dur_t correction;
    logic [15:0] sequence_id;

    k.silent = chance(pct_silent) || force_silent[p];
    k.lose_fup = chance(pct_lose_fup);
    k.report_drop = chance(pct_report_drop);
    k.second_early = chance(pct_second_early) || force_second[p];
    k.second_late = !k.second_early && chance(pct_second_late);
    k.wrong_seq = chance(pct_wrong_seq);
    k.wrong_requester = chance(pct_wrong_requester);
    k.fup_other = chance(pct_fup_other);

    sequence_id = msg_sequence[p];
    msg_sequence[p] = msg_sequence[p] + 16'd1;
    lane1 = (p >= 8) ? 3'($urandom_range(0, 1) * 4) : 3'd0;
    lane4 = (p >= 8) ? 3'($urandom_range(0, 1) * 4) : 3'd0;
    c1 = cycle + $urandom_range(10, 120);
    t1 = local_at(c1) + big_t'(lane1) * big_t'(LANE_STEP) + big_t'($signed(regs.egress_latency[p]));
    r = '0;
    r.port = PORT_W'(p);
    r.kind = TXK_PDELAY_REQ;
    r.sequence_id = sequence_id;
    r.ref_id = req.ref_id;
    r.tx_ts.count = COUNT_W'(c1 % COUNT_MOD);
    r.tx_ts.lane = lane1;
    r.dropped = k.report_drop;
    schedule_rpt(c1 + $urandom_range(5, 60), r, t1, model[p].generation);
    if (k.report_drop || k.silent) return;

    // Pdelay_Resp: t2 at the peer, t4 here, with a turnaround of about 2 us
    t2 = peer_time(p, t1 + link_delay[p]);
    c4 = c1 + 1 + longint'((2 * link_delay[p] + big_t'(2000) * NS) / big_t'(INC));
    t4 = local_at(c4) + big_t'(lane4) * big_t'(LANE_STEP) +
        big_t'($signed(regs.ingress_latency[p]));
    t3 = peer_time(p, t4 - link_delay[p]);

    if (k.wrong_seq) begin
      m = make_msg(p, MSG_PDELAY_RESP, peer_id[p], sequence_id + 16'd7, c4 - 50, 3'd0);
      body = '0;
      body.requesting_port_id = our_id(p);
      m.body = body;
      schedule_rx(c4 - 50 + 20, m, local_at(c4 - 50));
    end
    if (k.wrong_requester) begin
      m = make_msg(p, MSG_PDELAY_RESP, peer_id[p], sequence_id, c4 - 40, 3'd0);
      body = '0;
      body.requesting_port_id = our_id(p);
      body.requesting_port_id.port_number = 16'(p + 3);
      m.body = body;
      schedule_rx(c4 - 40 + 20, m, local_at(c4 - 40));
    end

    m = make_msg(p, MSG_PDELAY_RESP, peer_id[p], sequence_id, c4, lane4);
    split_time(t2, big_t'($urandom_range(0, 3)) * big_t'(NS), ts, correction);
    body = '0;
    body.timestamp = ts;
    body.requesting_port_id = our_id(p);
    m.body = body;
    m.correction = correction;
    schedule_rx(c4 + $urandom_range(10, 40), m, t4);

    if (k.second_early) begin
      m = make_msg(p, MSG_PDELAY_RESP, other_id[p], sequence_id, c4 + 60, 3'd0);
      m.body = body;
      schedule_rx(c4 + 100, m, local_at(c4 + 60));
    end

    c_fup = c4 + $urandom_range(250, 700);
    if (k.fup_other) begin
      wc_port_id_t impostor;
      impostor = peer_id[p];
      if (chance(50)) impostor.clock_identity = other_id[p].clock_identity;
      else impostor.port_number = peer_id[p].port_number + 16'd1;
      m = make_msg(p, MSG_PDELAY_RESP_FUP, impostor, sequence_id, c_fup - 100, 3'd0);
      body.timestamp = ts;
      m.body = body;
      schedule_rx(c_fup - 100, m, 0);
    end
    if (!k.lose_fup) begin
      m = make_msg(p, MSG_PDELAY_RESP_FUP, peer_id[p], sequence_id, c_fup, 3'd0);
      split_time(t3, big_t'($urandom_range(0, 1000)) * big_t'(NS), ts, correction);
      body.timestamp = ts;
      m.body = body;
      m.correction = correction;
      schedule_rx(c_fup, m, 0);
    end
    if (k.second_late) begin
      m = make_msg(p, MSG_PDELAY_RESP, other_id[p], sequence_id, c_fup + 1500, 3'd0);
      m.body = body;
      schedule_rx(c_fup + 1500, m, local_at(c_fup + 1500));
    end
  endtask

  // Responder checks: every Pdelay_Req we send gets one Pdelay_Resp and one
  // Pdelay_Resp_Follow_Up with the right timestamps
  typedef struct {
    bit active;
    logic [15:0] sequence_id;
    wc_port_id_t requester;
    big_t t2;
    bit resp_seen;
    big_t t3;
    bit report_seen;
    bit fup_expected;
    bit fup_seen;
    bit report_drop;
    longint due;
  } answer_t;

  answer_t answer[NP];
  int answers_checked = 0;

  task automatic send_request_to_dut(int p, longint at, bit same_sequence = 1'b0,
                                     int frame_cycles = -1);
    wc_rx_msg_t m;
    logic [2:0] lane;
    lane = (p >= 8) ? 3'($urandom_range(0, 1) * 4) : 3'd0;
    answer[p].active = 1'b1;
    if (!same_sequence) answer[p].sequence_id = 16'($urandom);
    answer[p].requester = peer_id[p];
    answer[p].t2 = local_at(at) + big_t'(lane) * big_t'(LANE_STEP) +
        big_t'($signed(regs.ingress_latency[p]));
    answer[p].resp_seen = 1'b0;
    answer[p].report_seen = 1'b0;
    answer[p].fup_expected = 1'b0;
    answer[p].fup_seen = 1'b0;
    answer[p].report_drop = chance(pct_report_drop);
    m = make_msg(p, MSG_PDELAY_REQ, peer_id[p], answer[p].sequence_id, at, lane);
    if (frame_cycles < 0) frame_cycles = $urandom_range(10, 40);
    answer[p].due = at + frame_cycles;
    schedule_rx(answer[p].due, m, answer[p].t2);
  endtask

  function automatic bit same_time(wc_tx_body_pdelay_t body, big_t expected);
    return ts_total(body.timestamp) + big_t'({112'h0, body.correction_frac}) == expected;
  endfunction

  // Only the first report with the request's sequenceId gets a follow-up
  task automatic responder_report(int p, rpt_item_t item);
    if (!answer[p].active || item.down_epoch != down_epoch[p]) return;
    if (item.rpt.sequence_id != answer[p].sequence_id || answer[p].report_seen) return;
    answer[p].report_seen = 1'b1;
    answer[p].fup_expected = !item.rpt.dropped;
    answer[p].t3 = item.stamp;
  endtask

  // Stand-in for wc_msg: takes requests, assigns sequenceIds, reports egress
  int req_generation[NP];
  int tx_ready_pct = 60;
  int cnt_ready_pct = 70;
  // With tx_wait set, every request is taken in its tx_wait-th cycle
  int tx_wait = 0;
  int tx_age = 0;
  int resp_report_delay = 0;
  longint last_resp_report[NP];

  always @(posedge clk) begin
    if (tx_valid && tx_ready) begin
      int p;
      wc_tx_body_pdelay_t body;
      p = -1;
      for (int i = 0; i < NP; i++) if (tx.port_mask[i]) p = i;
      body = tx.body;
      if (tx.domain != 0 || p < 0) begin
        $error("bad request: mask %h domain %0d", tx.port_mask, tx.domain);
        errors++;
      end else if (!port_up[p]) begin
        // A request for a port that went down is dropped, as wc_msg does
      end else if (tx.kind == TXK_PDELAY_REQ) begin
        if (!model[p].expect_req) begin
          $error("port %0d: Pdelay_Req not expected", p);
          errors++;
        end
        model[p].expect_req = 1'b0;
        req_generation[p]++;
        model[p].generation = req_generation[p];
        peer_exchange(p, tx);
      end else if (tx.kind == TXK_PDELAY_RESP) begin
        if (!answer[p].active || answer[p].resp_seen) begin
          $error("port %0d: unexpected Pdelay_Resp", p);
          errors++;
        end else begin
          longint c3;
          longint due;
          logic [2:0] lane;
          wc_tx_rpt_t r;
          big_t t3;
          answer[p].resp_seen = 1'b1;
          if (cycle - answer[p].due > answer_longest) answer_longest = cycle - answer[p].due;
          if (body.sequence_id != answer[p].sequence_id ||
              body.requesting_port_id != answer[p].requester || !same_time(
                  body, answer[p].t2
              )) begin
            $error("port %0d: Pdelay_Resp seq %h id %h t %0d+%0d, expected seq %h t %0d", p,
                   body.sequence_id, body.requesting_port_id, ts_total(body.timestamp),
                   body.correction_frac, answer[p].sequence_id, answer[p].t2);
            errors++;
          end
          lane = (p >= 8) ? 3'($urandom_range(0, 1) * 4) : 3'd0;
          c3 = cycle + $urandom_range(10, 150);
          t3 = local_at(c3) + big_t'(lane) * big_t'(LANE_STEP) +
              big_t'($signed(regs.egress_latency[p]));
          r = '0;
          r.port = PORT_W'(p);
          r.kind = TXK_PDELAY_RESP;
          r.sequence_id = body.sequence_id;
          r.ref_id = tx.ref_id;
          r.tx_ts.count = COUNT_W'(c3 % COUNT_MOD);
          r.tx_ts.lane = lane;
          r.dropped = answer[p].report_drop;
          // Reports of one port come in wire order
          due = c3 + $urandom_range(5, 60) + resp_report_delay;
          if (due <= last_resp_report[p]) due = last_resp_report[p] + 1;
          last_resp_report[p] = due;
          schedule_rpt(due, r, t3, 0);
        end
      end else if (tx.kind == TXK_PDELAY_RESP_FUP) begin
        if (!answer[p].active || !answer[p].fup_expected || answer[p].fup_seen) begin
          $error("port %0d: unexpected Pdelay_Resp_Follow_Up", p);
          errors++;
        end else begin
          answer[p].fup_seen = 1'b1;
          answers_checked++;
          if (body.sequence_id != answer[p].sequence_id ||
              body.requesting_port_id != answer[p].requester || !same_time(
                  body, answer[p].t3
              )) begin
            $error("port %0d: Pdelay_Resp_Follow_Up seq %h t %0d+%0d, expected t %0d", p,
                   body.sequence_id, ts_total(body.timestamp), body.correction_frac, answer[p].t3);
            errors++;
          end
        end
      end else begin
        $error("unexpected kind %0d", tx.kind);
        errors++;
      end
    end
    if (tx_wait == 0) begin
      tx_ready <= chance(tx_ready_pct);
    end else begin
      if (tx_valid && tx_ready) tx_age = 0;
      else if (tx_valid) tx_age++;
      tx_ready <= tx_valid && !tx_ready && tx_age + 1 >= tx_wait;
    end
    cnt_ready <= chance(cnt_ready_pct);
  end

  // Counter events and interrupts
  logic as_capable_prev[NP];
  int   rises = 0;
  int   falls = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      bit changed;
      if (cnt_valid && cnt_ready) begin
        if (cnt.kind != CNT_DISCARD) begin
          $error("counter event of kind %0d", cnt.kind);
          errors++;
        end
        if (cnt.reason == RSN_PDELAY_LOST && cnt.msg_type != MSG_PDELAY_RESP) begin
          $error("lost response counted with type %0d", cnt.msg_type);
          errors++;
        end
        seen_count[cnt.port][cnt.reason]++;
      end
      changed = 1'b0;
      for (int p = 0; p < NP; p++) changed |= as_capable[p] != as_capable_prev[p];
      if (changed != irq_set[IRQ_AS_CAPABLE]) begin
        $error("asCapable interrupt %0b with change %0b", irq_set[IRQ_AS_CAPABLE], changed);
        errors++;
      end
      if (irq_set[IRQ_PDELAY_MULTIPLE]) seen_stops++;
      for (int p = 0; p < NP; p++) begin
        if (as_capable[p] && !as_capable_prev[p]) rises++;
        if (!as_capable[p] && as_capable_prev[p]) falls++;
      end
    end
    for (int p = 0; p < NP; p++) as_capable_prev[p] = as_capable[p];
  end

  // A job whose offer is withdrawn before it takes its message may have written
  // W_STAT (responder portNumber), W_RSP_CLK and, through the ALU, t4. No step
  // may read those words before a job that took its message has rewritten them.
  // Every RAM write is tagged with the serial number of the job that made it,
  // and the reads that use the three words check their writer. This looks
  // inside the design, which the ports alone cannot show.
  int job_serial = 0;
  bit job_took = 1'b0;
  bit job_wrote = 1'b0;
  int word_writer[wc_pdelay_pkg::RAM_WORDS];
  int responder_writer[NP];
  bit serial_dropped[int];
  int alu_serials[$];
  int dropped_writers = 0;
  int writer_checks = 0;

  function automatic int port_word(int p, wc_pdelay_pkg::word_e word);
    return 12 * p + int'(word);
  endfunction

  function automatic void check_writer(int serial, int word, string reader);
    writer_checks++;
    if (serial_dropped.exists(serial)) begin
      $error("%s: word %0d was last written by withdrawn job %0d", reader, word, serial);
      errors++;
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      alu_serials.delete();
    end else begin
      wc_pdelay_pkg::op_e op;
      int p;
      int address;
      op = dut.job_op;
      p = int'(dut.job_port);
      address = int'(dut.ram_addr);
      if (dut.alu_rsp_valid) begin
        int serial;
        serial = alu_serials.pop_front();
        if (dut.result_write) word_writer[dut.result_addr] = serial;
      end
      if (op != wc_pdelay_pkg::OP_IDLE) begin
        if (dut.fire && dut.seq_ram_en && dut.seq_ram_we) begin
          word_writer[address] = job_serial;
          job_wrote = 1'b1;
          if (address == port_word(p, wc_pdelay_pkg::W_STAT) &&
              op inside {wc_pdelay_pkg::OP_RX_RESP, wc_pdelay_pkg::OP_INIT})
            responder_writer[p] = job_serial;
        end
        if (dut.fire && dut.seq_ram_en && !dut.seq_ram_we) begin
          if (op == wc_pdelay_pkg::OP_RX_FUP && dut.job.state == wc_pdelay_pkg::X_WAIT_FUP &&
              address == port_word(p, wc_pdelay_pkg::W_RSP_CLK)) begin
            check_writer(word_writer[address], address, "follow-up source clockIdentity");
            check_writer(responder_writer[p], port_word(p, wc_pdelay_pkg::W_STAT),
                         "follow-up source portNumber");
          end
          if (op >= wc_pdelay_pkg::OP_C_START &&
              (address == port_word(p, wc_pdelay_pkg::W_T4A) ||
               address == port_word(p, wc_pdelay_pkg::W_T4B)))
            check_writer(word_writer[address], address, "t4 of the computation");
        end
        if (dut.seq_alu_load) begin
          alu_serials.push_back(job_serial);
          job_wrote = 1'b1;
        end
        if (dut.rx_ready) job_took = 1'b1;
        if (dut.fx.finish && !job_took && op inside {wc_pdelay_pkg::OP_RX_REQ,
            wc_pdelay_pkg::OP_RX_RESP, wc_pdelay_pkg::OP_RX_FUP, wc_pdelay_pkg::OP_RX_DISCARD}) begin
          serial_dropped[job_serial] = 1'b1;
          if (job_wrote) dropped_writers++;
        end
      end else if (dut.start_op != wc_pdelay_pkg::OP_IDLE) begin
        job_serial++;
        job_took  = 1'b0;
        job_wrote = 1'b0;
      end
    end
  end

  // Lookups back to back keep the RAM busy two cycles in three
  bit lookup_hammer = 1'b0;
  int hammer_lookups = 0;

  task automatic hammer();
    int p;
    p = 0;
    while (lookup_hammer) begin
      @(posedge clk);
      if (lookup_valid && lookup_ready) begin
        p = (p + 1) % NP;
        hammer_lookups++;
      end
      lookup_valid <= 1'b1;
      lookup.port  <= PORT_W'(p);
    end
    do @(posedge clk); while (!(lookup_valid && lookup_ready));
    lookup_valid <= 1'b0;
  endtask

  // Lookups for the relay, checked against the model
  task automatic check_port(int p);
    longint wait_cycles;
    wc_pd_lookup_rsp_t got;
    @(posedge clk);
    lookup_valid <= 1'b1;
    lookup.port  <= PORT_W'(p);
    do @(posedge clk); while (!(lookup_valid && lookup_ready));
    lookup_valid <= 1'b0;
    wait_cycles = 0;
    do begin
      @(posedge clk);
      wait_cycles++;
    end while (!lookup_rsp_valid && wait_cycles < 50);
    got = lookup_rsp;
    checks_done++;
    if (!lookup_rsp_valid) begin
      $error("port %0d: no lookup response", p);
      errors++;
      return;
    end
    if (as_capable[p] !== model[p].capable || got.valid !== model[p].capable) begin
      $error(
          "port %0d: asCapable %0b lookup valid %0b, model %0b (lost %0d faults %0d rate %0b mld %0.2f ns)",
          p, as_capable[p], got.valid, model[p].capable, model[p].lost, model[p].faults,
          model[p].rate_valid, model[p].mld / real'(NS));
      errors++;
    end
    if (got.valid) begin
      real mld_err;
      real rate_err;
      real true_rate;
      mld_err   = (real'($signed(got.mean_link_delay)) - model[p].mld) / real'(NS);
      rate_err  = real'($signed(got.neighbor_rate_ratio)) / (2.0 ** 41) - model[p].rate;
      true_rate = real'(peer_ppb[p]) * 1.0e-9;
      if (mld_err > 1.0 || mld_err < -1.0) begin
        $error("port %0d: meanLinkDelay %0.3f ns, model %0.3f ns", p, real'($signed
               (got.mean_link_delay)) / real'(NS), model[p].mld / real'(NS));
        errors++;
      end
      if (rate_err > RATE_TOLERANCE || rate_err < -RATE_TOLERANCE) begin
        $error("port %0d: neighborRateRatio-1 %e, model %e", p, real'($signed
               (got.neighbor_rate_ratio)) / (2.0 ** 41), model[p].rate);
        errors++;
      end
      if (model[p].rate - true_rate > RATE_TOLERANCE || model[p].rate - true_rate < -RATE_TOLERANCE ||
          model[p].mld / real'(NS) - real'(link_delay[p]) * (1.0 + true_rate) / real'(NS) > 1.0 ||
          model[p].mld / real'(NS) - real'(link_delay[p]) * (1.0 + true_rate) / real'(NS) < -1.0) begin
        $error("port %0d: model drifted from the link (rate %e vs %e, delay %0.2f vs %0.2f)", p,
               model[p].rate, true_rate, model[p].mld / real'(NS),
               real'(link_delay[p]) / real'(NS));
        errors++;
      end
    end
  endtask

  // Interval ticks from wc_msg: one event a cycle at most
  task automatic tick(int p);
    @(posedge clk);
    tmr_valid  <= 1'b1;
    tmr.kind   <= TMR_PDELAY_TX;
    tmr.port   <= PORT_W'(p);
    tmr.domain <= '0;
    tmr.stop   <= 1'b0;
    if (model[p].expect_req) begin
      $error("port %0d: no Pdelay_Req since the last tick", p);
      errors++;
    end
    void'(model_sends_on_tick(p));
    @(posedge clk);
    tmr_valid <= 1'b0;
  endtask

  // One interval on every port: check, then tick
  task automatic interval(bit check);
    for (int p = 0; p < NP; p++) begin
      if (!port_up[p]) continue;
      if (check) check_port(p);
      tick(p);
      repeat (TICK_CYCLES / NP / 2) @(posedge clk);
    end
    repeat (TICK_CYCLES / 2) @(posedge clk);
  endtask

  task automatic port_down(int p, int cycles);
    @(posedge clk);
    port_up[p] <= 1'b0;
    down_epoch[p]++;
    model_reset_port(p);
    answer[p].active = 1'b0;
    repeat (2) @(posedge clk);
    if (as_capable[p] !== 1'b0) begin
      $error("port %0d: asCapable still set after link down", p);
      errors++;
    end
    repeat (cycles) @(posedge clk);
    port_up[p] <= 1'b1;
  endtask

  // Watchdog
  initial begin
    #(64'(CLK_PS) * 64'd6_000_000);
    $fatal(1, "watchdog");
  end

  // Seconds near the wraps that matter: stored times keep 17 bits
  function automatic big_t pick_seconds();
    case ($urandom_range(
        0, 3
    ))
      0: return big_t'((1 << 17) - 1);
      1: return big_t'((64'd1 << 32) - 1);
      2: return big_t'((64'd1 << 46) + 64'($urandom));
      default: return big_t'($urandom_range(0, 100_000));
    endcase
  endfunction

  task automatic setup();
    regs = '0;
    regs.clock_identity = 64'h0011_22FF_FE33_4455;
    regs.lclk_increment = 24'h238E4;
    regs.cmlds_enable = 1'b1;
    regs.port_enable = '1;
    regs.mean_link_delay_threshold = 32'd800;
    regs.allowed_lost_responses = 8'd3;
    regs.allowed_faults = 8'd1;
    regs.pdelay_holdoff_intervals = 16'd4;
    lclk_base = pick_seconds() * SEC_SCALED + SEC_SCALED -
        big_t'($urandom_range(0, 40_000)) * big_t'(NS);
    for (int p = 0; p < NP; p++) begin
      regs.ingress_latency[p] = 32'($signed($urandom_range(0, 200_000)) - 100_000);
      regs.egress_latency[p] = 32'($urandom_range(0, 300_000));
      peer_offset[p] = pick_seconds() * SEC_SCALED - lclk_base + SEC_SCALED -
          big_t'($urandom_range(0, 10_000)) * big_t'(NS);
      peer_ppb[p] = longint'($urandom_range(0, 200_000)) - 100_000;
      link_delay[p] = big_t'($urandom_range(5, 500)) * big_t'(NS) +
          big_t'($urandom_range(0, 65535));
      peer_id[p].clock_identity = {32'hA0B0C0FF, 32'(p)};
      peer_id[p].port_number = 16'($urandom_range(1, 40));
      other_id[p].clock_identity = {32'hD0E0F0FF, 32'(p)};
      other_id[p].port_number = 16'd1;
      msg_sequence[p] = 16'($urandom);
      port_up[p] = 1'b1;
      down_epoch[p] = 0;
      req_generation[p] = 0;
      force_silent[p] = 1'b0;
      force_second[p] = 1'b0;
      answer[p].active = 1'b0;
      exchanges_done[p] = 0;
      model_reset_port(p);
      model[p].generation = 0;
      for (int r = 0; r < 32; r++) begin
        expected_count[p][r] = 0;
        seen_count[p][r] = 0;
      end
    end
    rx_valid = 1'b0;
    rx = '0;
    rpt_valid = 1'b0;
    rpt = '0;
    tmr_valid = 1'b0;
    tmr = '0;
    tx_ready = 1'b0;
    cnt_ready = 1'b0;
    alu_req_ready = 1'b0;
    alu_rsp_valid = 1'b0;
    alu_rsp = '0;
    lookup_valid = 1'b0;
    lookup = '0;
  endtask

  // Drains every outstanding item and checks the totals
  task automatic finish_checks();
    repeat (TICK_CYCLES) @(posedge clk);
    for (int p = 0; p < NP; p++) begin
      for (int r = 0; r < 32; r++) begin
        if (seen_count[p][r] != expected_count[p][r]) begin
          $error("port %0d: %0d discards with reason %0d, expected %0d", p, seen_count[p][r], r,
                 expected_count[p][r]);
          errors++;
        end
      end
      if (answer[p].active && (!answer[p].resp_seen ||
                               answer[p].fup_expected != answer[p].fup_seen)) begin
        $error("port %0d: responder left Pdelay_Req seq %h unanswered (resp %0b fup %0b/%0b)", p,
               answer[p].sequence_id, answer[p].resp_seen, answer[p].fup_seen,
               answer[p].fup_expected);
        errors++;
      end
    end
    if (seen_stops != expected_stops) begin
      $error("%0d stops signalled, expected %0d", seen_stops, expected_stops);
      errors++;
    end
    if (rx_items.size() != 0 || rpt_items.size() != 0 || alu_queue.size() != 0) begin
      $error("inputs left over: %0d messages, %0d reports, %0d ALU", rx_items.size(),
             rpt_items.size(), alu_queue.size());
      errors++;
    end
  endtask

  // Scenarios
  task automatic run_basic(int intervals);
    for (int i = 0; i < intervals; i++) interval(i >= 3);
    for (int p = 0; p < NP; p++) begin
      if (!model[p].capable) begin
        $error("port %0d never became asCapable", p);
        errors++;
      end
    end
  endtask

  task automatic run_threshold();
    for (int i = 0; i < 4; i++) interval(i >= 3);
    regs.mean_link_delay_threshold = 32'd250;
    for (int i = 0; i < 5; i++) interval(1'b1);
    regs.mean_link_delay_threshold = 32'd3;
    for (int i = 0; i < 3; i++) interval(1'b1);
    regs.mean_link_delay_threshold = 32'd800;
    for (int i = 0; i < 3; i++) interval(1'b1);
  endtask

  task automatic run_lost();
    for (int i = 0; i < 4; i++) interval(i >= 3);
    for (int p = 0; p < NP; p += 2) force_silent[p] = 1'b1;
    for (int i = 0; i < 3; i++) interval(1'b1);
    for (int p = 0; p < NP; p++) force_silent[p] = 1'b0;
    for (int i = 0; i < 3; i++) interval(1'b1);
    for (int p = 1; p < NP; p += 2) force_silent[p] = 1'b1;
    for (int i = 0; i < 6; i++) interval(1'b1);
    for (int p = 0; p < NP; p++) force_silent[p] = 1'b0;
    pct_report_drop = 20;
    pct_lose_fup = 10;
    for (int i = 0; i < 8; i++) interval(1'b1);
  endtask

  task automatic run_multiple();
    for (int i = 0; i < 4; i++) interval(i >= 3);
    for (int p = 0; p < 4; p++) force_second[p] = 1'b1;
    pct_second_late = 60;
    for (int i = 0; i < 4; i++) interval(1'b1);
    for (int p = 0; p < 4; p++) force_second[p] = 1'b0;
    pct_second_late = 0;
    for (int i = 0; i < 10; i++) interval(1'b1);
    if (expected_stops < 4) begin
      $error("only %0d stops provoked", expected_stops);
      errors++;
    end
  endtask

  task automatic run_mismatch();
    pct_wrong_seq = 40;
    pct_wrong_requester = 40;
    pct_fup_other = 40;
    for (int i = 0; i < 10; i++) interval(i >= 3);
  endtask

  task automatic run_linkdown();
    for (int i = 0; i < 4; i++) interval(i >= 3);
    for (int round = 0; round < 6; round++) begin
      int p;
      p = $urandom_range(0, NP - 1);
      fork
        begin
          repeat ($urandom_range(100, 2500)) @(posedge clk);
          port_down(p, $urandom_range(1, 300));
        end
      join_none
      interval(1'b1);
      interval(1'b1);
      interval(1'b1);
    end
    wait fork;
  endtask

  task automatic run_responder();
    pct_report_drop = 20;
    for (int round = 0; round < 8; round++) begin
      longint at;
      at = cycle + 20;
      for (int p = 0; p < NP; p++) send_request_to_dut(p, at + p);
      for (int p = 0; p < NP; p++) tick(p);
      repeat (TICK_CYCLES) @(posedge clk);
      for (int p = 0; p < NP; p++) begin
        if (!answer[p].resp_seen || answer[p].fup_seen != answer[p].fup_expected) begin
          $error("port %0d round %0d: responder incomplete", p, round);
          errors++;
        end
        answer[p].active = 1'b0;
      end
    end
    pct_report_drop = 0;
  endtask

  // A second Pdelay_Req on each port before the report of the first Pdelay_Resp.
  // Round 1 drops the first report, and in round 2 the second request repeats
  // the sequenceId, so the first report answers it and the second must not.
  task automatic run_overlap();
    resp_report_delay = 600;
    for (int round = 0; round < 3; round++) begin
      for (int p = 0; p < NP; p++) begin
        int waited;
        send_request_to_dut(p, cycle + 20);
        answer[p].report_drop = round == 1;
        waited = 0;
        while (!answer[p].resp_seen && waited < 2000) begin
          @(posedge clk);
          waited++;
        end
        if (!answer[p].resp_seen) begin
          $error("port %0d round %0d: first Pdelay_Req not answered", p, round);
          errors++;
        end
        send_request_to_dut(p, cycle + 20, round == 2);
      end
      repeat (TICK_CYCLES) @(posedge clk);
      for (int p = 0; p < NP; p++) begin
        if (!answer[p].resp_seen || !answer[p].fup_seen) begin
          $error("port %0d round %0d: second Pdelay_Req got resp %0b fup %0b", p, round,
                 answer[p].resp_seen, answer[p].fup_seen);
          errors++;
        end
        answer[p].active = 1'b0;
      end
    end
    resp_report_delay = 0;
  endtask

  // A requester that was reset starts its sequenceIds over at zero, so the
  // second pass repeats the sequenceIds of requests already answered. Each
  // request must get exactly one Pdelay_Resp and one follow-up.
  task automatic run_restart();
    for (int pass = 0; pass < 2; pass++) begin
      for (int number = 0; number < 3; number++) begin
        for (int p = 0; p < NP; p++) begin
          answer[p].sequence_id = 16'(number);
          send_request_to_dut(p, cycle + 20 + p, 1'b1);
        end
        repeat (TICK_CYCLES) @(posedge clk);
        for (int p = 0; p < NP; p++) begin
          if (!answer[p].resp_seen || answer[p].fup_seen != answer[p].fup_expected) begin
            $error("port %0d pass %0d seq %0d: resp %0b fup %0b/%0b", p, pass, number,
                   answer[p].resp_seen, answer[p].fup_seen, answer[p].fup_expected);
            errors++;
          end
          answer[p].active = 1'b0;
        end
      end
    end
  endtask

  // Offers withdrawn after four or more cycles without ready, as the receive
  // dispatch may do, while requests and responses of every port are in flight
  // and the MAC is slow to take requests. Every Pdelay_Req gets one Pdelay_Resp
  // and one follow-up, and a response taken after a withdrawal counts once.
  task automatic run_withdraw();
    pct_withdraw = 25;
    honour_hold = 1'b0;
    tx_ready_pct = 20;
    for (int round = 0; round < 10; round++) begin
      for (int p = 0; p < NP; p++) send_request_to_dut(p, cycle + 20 + 3 * p);
      interval(round >= 3);
      for (int p = 0; p < NP; p++) begin
        if (!answer[p].resp_seen || answer[p].fup_seen != answer[p].fup_expected) begin
          $error("port %0d round %0d: resp %0b fup %0b/%0b", p, round, answer[p].resp_seen,
                 answer[p].fup_seen, answer[p].fup_expected);
          errors++;
        end
        answer[p].active = 1'b0;
      end
    end
    pct_withdraw = 0;
    honour_hold = 1'b1;
    tx_ready_pct = 60;
    if (withdrawals < 50) begin
      $error("only %0d offers withdrawn", withdrawals);
      errors++;
    end
    if (dropped_writers == 0 || writer_checks == 0) begin
      $error("%0d withdrawn jobs wrote words, %0d reads checked", dropped_writers, writer_checks);
      errors++;
    end
  endtask

  // Bound on the wait of a peer's Pdelay_Req in the bound scenarios, derived
  // from the RTL. A request offered while the unit is ready (sequencer free
  // with nothing of higher priority, transmit register free, ALU request
  // register empty) is taken by the offer's fourth cycle, lookups taking at
  // most two of its RAM cycles. So it waits only while the unit is busy, plus
  // at most one retry period after each busy stretch. Busy time comes from
  // finite work, one exchange and one answer per port (port_busy: each job
  // with its longest ALU and RAM waits, every ALU operation from load to
  // result, the transmit register from load to acceptance). A busy stretch
  // starts only at an input (tick, two reports, three arrivals and the offers
  // of three messages per port). The bound is the first offer's wait, the
  // busy time of all ports, one retry period per input and one more, and
  // eight cycles for each taken offer of another message. The peers'
  // responses are not withdrawn here (response_cap 0), because the bound does
  // not count their retries. run_resp_starve withdraws them.
  localparam int RETRY_CYCLES = OFFER_CYCLES + HOLD_CYCLES + 1 + (NP - 1) * (OFFER_CYCLES + 1);
  localparam int INPUTS_PER_PORT = 9;

  function automatic longint job_cycles(int steps, int alu_steps, int ram_steps);
    return longint'(steps + 1 + alu_steps * (ALU_WAIT + DIV_CYCLES) + 3 * ram_steps + 8);
  endfunction

  function automatic longint port_busy();
    longint busy;
    // tick, Pdelay_Req report, Pdelay_Resp, Pdelay_Resp_Follow_Up
    busy = job_cycles(2, 0, 2) + job_cycles(3, 1, 2) + job_cycles(5, 2, 3) + job_cycles(3, 1, 2);
    // start, rate, division, meanLinkDelay, sum, threshold and commit steps
    busy += job_cycles(12, 4, 8) + 3 * job_cycles(3, 1, 2) + job_cycles(6, 2, 5) +
        job_cycles(3, 1, 2) + job_cycles(3, 0, 3);
    // a peer's request taken, then the report of its Pdelay_Resp
    busy += job_cycles(2, 1, 2) + job_cycles(3, 1, 2);
    // sixteen ALU operations
    busy += 16 * longint'(ALU_WAIT + 2 * DIV_CYCLES + 1);
    // transmit register: Pdelay_Req, then Pdelay_Resp and follow-up from their conversions
    busy += longint'(TX_WAIT + 1) + 2 * longint'(ALU_WAIT + 2 * DIV_CYCLES + ALU_CYCLES + TX_WAIT + 2);
    return busy;
  endfunction

  function automatic longint take_bound();
    return longint'((NP - 1) * (OFFER_CYCLES + 1)) + longint'(NP) * port_busy() +
        longint'(NP * INPUTS_PER_PORT + 1) * RETRY_CYCLES + longint'(NP * 3 * 8);
  endfunction

  // After the take: the conversion of t2, then the wait for wc_msg
  function automatic longint answer_bound();
    return take_bound() + longint'(ALU_WAIT + 2 * DIV_CYCLES + ALU_CYCLES + TX_WAIT + 2);
  endfunction

  task automatic bound_environment(bit on, int cap);
    if (on) begin
      pct_withdraw = 100;
      withdraw_age = OFFER_CYCLES;
      hold_min = 1;
      hold_max = HOLD_CYCLES;
      response_cap = cap;
      tx_wait = TX_WAIT;
      alu_wait = ALU_WAIT;
      cnt_ready_pct = 100;
      lookup_hammer = 1'b1;
      fork
        hammer();
      join_none
    end else begin
      pct_withdraw = 0;
      withdraw_age = 4;
      response_cap = -1;
      tx_wait = 0;
      alu_wait = 0;
      cnt_ready_pct = 70;
      lookup_hammer = 1'b0;
      repeat (20) @(posedge clk);
    end
  endtask

  function automatic bit all_answered();
    for (int p = 0; p < NP; p++) if (answer[p].active && !answer[p].resp_seen) return 1'b0;
    return 1'b1;
  endfunction

  // Ten peers' Pdelay_Reqs due in the same cycle, at a random point of the
  // exchanges that every port starts with a tick, while each offer not taken
  // is withdrawn at its fifth cycle, wc_msg and the ALU keep every request
  // waiting and lookups keep the RAM busy
  task automatic run_req_bound();
    for (int i = 0; i < 4; i++) interval(i >= 3);
    bound_environment(1'b1, 0);
    for (int round = 0; round < 16; round++) begin
      longint at;
      longint waited;
      for (int p = 0; p < NP; p++) tick(p);
      repeat ($urandom_range(0, 2600)) @(posedge clk);
      at = cycle;
      for (int p = 0; p < NP; p++) send_request_to_dut(p, at, 1'b0, 10);
      waited = 0;
      while (!all_answered() && waited < answer_bound() + 1000) begin
        @(posedge clk);
        waited++;
      end
      repeat (TICK_CYCLES) @(posedge clk);
      for (int p = 0; p < NP; p++) begin
        if (!answer[p].resp_seen || answer[p].fup_seen != answer[p].fup_expected) begin
          $error("port %0d round %0d: resp %0b fup %0b/%0b", p, round, answer[p].resp_seen,
                 answer[p].fup_seen, answer[p].fup_expected);
          errors++;
        end
        answer[p].active = 1'b0;
      end
    end
    bound_environment(1'b0, -1);
    for (int i = 0; i < 3; i++) interval(1'b1);
    $display("Pdelay_Req waits: take %0d cycles (bound %0d), answer %0d cycles (bound %0d)",
             take_longest, take_bound(), answer_longest, answer_bound());
    if (take_longest > take_bound() || answer_longest > answer_bound()) begin
      $error("a Pdelay_Req waited longer than the bound");
      errors++;
    end
    if (request_withdrawals < 100) begin
      $error("only %0d Pdelay_Req offers withdrawn", request_withdrawals);
      errors++;
    end
  endtask

  // The same environment, but every offer not taken is withdrawn at its fifth
  // cycle, as the dispatch does while frames for other consumers keep coming.
  // A matching Pdelay_Resp is taken in its step 4, which is the seventh cycle
  // of an offer at the earliest, so it is never taken. The peers' requests come
  // after the responses of the ports' own exchanges and wait behind them.
  task automatic run_resp_starve();
    longint at;
    for (int i = 0; i < 4; i++) interval(i >= 3);
    bound_environment(1'b1, -1);
    for (int p = 0; p < NP; p++) tick(p);
    repeat (3000) @(posedge clk);
    at = cycle;
    for (int p = 0; p < NP; p++) send_request_to_dut(p, at, 1'b0, 10);
    repeat (answer_bound() + 1000) @(posedge clk);
    $display("after %0d cycles: %0d Pdelay_Resp offers withdrawn, %0d taken",
             answer_bound() + 1000, response_withdrawals, responses_taken);
    for (int p = 0; p < NP; p++) begin
      if (!answer[p].resp_seen) begin
        $error("port %0d: Pdelay_Req not answered within the bound of %0d cycles", p,
               answer_bound());
        errors++;
      end
    end
    $display("%0d offer cycles kept by the hold", held_keeps);
    if (held_keeps == 0 || dropped_writers != 0) begin
      $error("%0d offer cycles kept by the hold, %0d withdrawn jobs wrote words", held_keeps,
             dropped_writers);
      errors++;
    end
    bound_environment(1'b0, -1);
    repeat (TICK_CYCLES) @(posedge clk);
    for (int p = 0; p < NP; p++) begin
      if (!answer[p].resp_seen || answer[p].fup_seen != answer[p].fup_expected) begin
        $error("port %0d: resp %0b fup %0b/%0b after the traffic stopped", p,
               answer[p].resp_seen, answer[p].fup_seen, answer[p].fup_expected);
        errors++;
      end
      answer[p].active = 1'b0;
    end
    for (int i = 0; i < 3; i++) interval(1'b1);
  endtask

  task automatic run_random();
    pct_silent = 5;
    pct_lose_fup = 5;
    pct_report_drop = 5;
    pct_second_early = 4;
    pct_second_late = 3;
    pct_wrong_seq = 10;
    pct_wrong_requester = 10;
    pct_fup_other = 10;
    for (int i = 0; i < 24; i++) begin
      if (i % 3 == 1) begin
        int p;
        p = $urandom_range(0, NP - 1);
        if (!answer[p].active || answer[p].fup_seen) send_request_to_dut(p, cycle + 300);
      end
      if (i == 10) begin
        fork
          begin
            int p;
            p = $urandom_range(0, NP - 1);
            repeat ($urandom_range(100, 4000)) @(posedge clk);
            port_down(p, 200);
          end
        join_none
      end
      interval(i >= 3);
    end
    wait fork;
  endtask

  initial begin
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "basic";
    setup();
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (20) @(posedge clk);

    case (scenario)
      "basic": run_basic(10);
      "threshold": run_threshold();
      "lost": run_lost();
      "multiple": run_multiple();
      "mismatch": run_mismatch();
      "linkdown": run_linkdown();
      "responder": run_responder();
      "overlap": run_overlap();
      "random": run_random();
      "restart": run_restart();
      "withdraw": run_withdraw();
      "req_bound": run_req_bound();
      "resp_starve": run_resp_starve();
      default: begin
        $error("unknown scenario %s", scenario);
        errors++;
      end
    endcase

    finish_checks();
    $display(
        "scenario %s: %0d checks, %0d responder exchanges, %0d ALU operations, %0d withdrawals",
        scenario, checks_done, answers_checked, alu_ops, withdrawals);
    $display(
        "withdrawn: %0d Pdelay_Req, %0d Pdelay_Resp; Pdelay_Resp taken %0d times, at offer cycle %0d at the earliest; %0d withdrawn jobs wrote words, %0d reads checked; %0d background lookups",
        request_withdrawals, response_withdrawals, responses_taken, response_shortest,
        dropped_writers, writer_checks, hammer_lookups);
    begin
      int lost;
      int multiple;
      int mismatch;
      lost = 0;
      multiple = 0;
      mismatch = 0;
      for (int p = 0; p < NP; p++) begin
        lost += seen_count[p][RSN_PDELAY_LOST];
        multiple += seen_count[p][RSN_PDELAY_MULTIPLE];
        mismatch += seen_count[p][RSN_PDELAY_MISMATCH];
      end
      $display(
          "discards: %0d lost, %0d multiple, %0d mismatch; %0d stops; asCapable %0d rises, %0d falls",
          lost, multiple, mismatch, seen_stops, rises, falls);
    end
    for (int p = 0; p < NP; p++)
    $display(
        "port %0d: %0d exchanges, delay %0.2f ns, rate %0d ppb, asCapable %0b",
        p,
        exchanges_done[p],
        real'(link_delay[p]) / real'(NS),
        peer_ppb[p],
        as_capable[p]
    );
    $display("longest offer hold %0d cycles", hold_longest);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
