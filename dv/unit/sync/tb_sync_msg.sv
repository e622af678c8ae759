// Model of wc_msg as the Sync relay sees it: transmit requests with their own
// sequenceIds, one Sync of a port and domain in flight, Follow_Ups queued two
// deep with the TLV fields of their request, egress reports, the context RAM,
// receipt timers and the counter and timer queues
module tb_sync_msg
  import wc_pkg::*;
  import tb_sync_pkg::*;
#(
    parameter int unsigned NP = 10,
    parameter int unsigned ND = 4
) (
    input logic                   clk,
    input logic                   rst_n,
    input wc_time_t               now,
    input logic     [COUNT_W-1:0] count,
    input wc_regs_t               regs,
    input logic     [     NP-1:0] port_up,

    input  logic       tx_valid,
    input  wc_tx_req_t tx,
    output logic       tx_ready,
    output logic       tx_retry,

    output logic       rpt_valid,
    output wc_tx_rpt_t rpt,
    input  logic       rpt_ready,

    input  logic        ctx_valid,
    input  wc_ctx_req_t ctx,
    output logic        ctx_ready,
    output logic        ctx_rsp_valid,
    output wc_ctx_rsp_t ctx_rsp,

    output logic        tmr_valid,
    output wc_tmr_evt_t tmr,
    input  logic        tmr_set_valid,
    input  wc_tmr_evt_t tmr_set,
    output logic        tmr_set_ready,

    input  logic        cnt_valid,
    input  wc_cnt_evt_t cnt,
    output logic        cnt_ready
);

  typedef struct {
    logic [15:0] ref_id;
    units_t egress;
    logic dropped;
    logic reported;
    int followed;
    longint unsigned report_cycle;
    logic one_step;
    logic fallback;
  } sent_t;

  typedef struct {
    wc_tx_rpt_t rpt;
    longint unsigned due;
  } report_t;

  typedef struct {
    logic valid;
    logic [15:0] ref_id;
    longint unsigned due;
    logic one_step;
    wc_tx_body_onestep_t body;
  } pending_sync_t;

  typedef struct {
    wc_tx_req_t req;
    longint unsigned cycle;
    units_t now_units;
    logic [COUNT_W-1:0] count;
  } tx_log_t;

  // A Follow_Up taken and waiting to be built, with the TLV fields stored
  // apart from its body, and one built with the TLV fields read back
  typedef struct {
    wc_tx_req_t req;
    logic [FUP_TLV_W-1:0] tlv;
    longint unsigned due;
    logic filler;
  } fup_wait_t;

  typedef struct {
    wc_tx_req_t req;
    longint unsigned cycle;
    logic [FUP_TLV_W-1:0] tlv;
  } fup_built_t;

  // A one-step Sync that left one-step: its slot values and the stamp of its SFD
  typedef struct {
    int port;
    int domain;
    logic [15:0] ref_id;
    wc_tx_body_onestep_t body;
    logic [COUNT_W-1:0] count;
    logic [LANE_W-1:0] lane;
    units_t stamp;
  } onestep_sent_t;

  // Knobs
  int unsigned                      tx_ready_percent = 80;
  int unsigned                      onestep_ready_delay = 0;
  int unsigned                      ctx_ready_percent = 80;
  int unsigned                      rpt_ready_hold = 0;
  bit                               free_at_match = 1'b0;
  bit                               tx_stall = 1'b0;
  int unsigned                      drop_percent = 0;
  int unsigned                      fallback_percent = 0;
  int unsigned                      duplicate_percent = 0;
  int unsigned                      send_delay_max = 60;
  int unsigned                      report_delay_max = 120;
  int unsigned                      cnt_ready_percent = 70;
  int unsigned                      tmr_ready_percent = 70;
  longint unsigned                  send_hold                   [ NP];
  longint unsigned                  report_hold                 [ NP];
  bit                               report_block                [ NP];
  longint unsigned                  fup_timeout_cycles = 6000;
  longint unsigned                  sync_interval_cycles        [ ND];
  longint unsigned                  sync_timeout_cycles = 40000;

  // One context write held without ready, see hold_ctx_write
  logic                             ctx_hold_armed = 1'b0;
  logic            [CTX_ADDR_W-1:0] ctx_hold_addr = '0;
  logic            [CTX_ADDR_W-1:0] ctx_hold_mask = '1;
  int unsigned                      ctx_hold_cycles = 0;
  int unsigned                      ctx_hold_count = 0;
  int unsigned                      ctx_holds = 0;
  logic                             ctx_ready_random;
  logic                             ctx_hold;

  // Follow_Ups of a port are not built while its fup_stall is set. A request
  // that finds two Follow_Ups of its port and domain waiting is handed back.
  // The hand-backs of one port and domain are watched: the first request
  // handed back, and every later offer that differs from it.
  bit                               fup_stall                   [ NP];
  fup_wait_t                        fup_waiting                 [ NP] [ND] [$];
  int unsigned                      fup_queued                  [ NP] [ND];
  fup_built_t                       fup_built                   [  $];
  wc_tx_req_t                       handed_back                 [  $];
  int unsigned                      hand_backs = 0;
  int                               hand_back_port = 0;
  int                               hand_back_domain = 0;
  int unsigned                      hand_back_count = 0;
  int unsigned                      hand_back_changed = 0;
  longint unsigned                  hand_back_first;
  wc_tx_req_t                       hand_back_req;

  // Directed tests: ready low for every request, read responses kept back
  logic                             ctx_stall = 1'b0;
  logic                             ctx_rsp_hold = 1'b0;

  // Logs read by the scoreboard
  sent_t                            sent                        [int];
  tx_log_t                          fup_log                     [  $];
  tx_log_t                          sync_log                    [  $];
  tx_log_t                          onestep_log                 [  $];
  onestep_sent_t                    onestep_sent                [  $];
  int unsigned                      reason_count                [ 32];
  int unsigned                      tmr_set_count;
  wc_tmr_evt_t                      tmr_set_log                 [  $];
  int unsigned                      replaced;
  logic            [CTX_DATA_W-1:0] mem                         [512];

  pending_sync_t                    pending                     [ NP] [ND];
  bit                               in_flight                   [ NP] [ND];
  logic            [          15:0] next_sequence               [ NP] [ND];
  report_t                          reports                     [  $];
  logic            [CTX_DATA_W-1:0] read_data                   [  $];
  longint unsigned                  read_due                    [  $];
  logic                             timer_armed                 [  2] [ND];
  longint unsigned                  tick_due                    [ NP] [ND];
  longint unsigned                  timer_due                   [  2] [ND];
  wc_tmr_evt_t                      fired                       [  $];
  longint unsigned                  cycle;

  // The next write to addr, compared in the bits of mask, sees ctx_ready low
  // for its first cycles offered
  task automatic hold_ctx_write(input logic [CTX_ADDR_W-1:0] addr, input int unsigned cycles,
                                input logic [CTX_ADDR_W-1:0] mask = '1);
    ctx_hold_addr   <= addr;
    ctx_hold_mask   <= mask;
    ctx_hold_cycles <= cycles;
    ctx_hold_count  <= 0;
    ctx_hold_armed  <= 1'b1;
  endtask

  // A one-step request waits for its slot loads, here a set number of cycles
  wc_tx_body_fup_t     body_view_fup;
  logic                tx_ready_random;
  logic                onestep_offer;
  int unsigned         onestep_offered;
  wc_tx_body_onestep_t offered_body;

  assign offered_body = wc_tx_body_onestep_t'(tx.body);
  assign onestep_offer = tx_valid && !tx.cancel && tx.kind == TXK_SYNC && offered_body.one_step;
  assign tx_ready = tx_ready_random && !tx_stall &&
      !(onestep_offer && onestep_ready_delay != 0 && onestep_offered < onestep_ready_delay);

  always_comb begin
    tx_retry = 1'b0;
    for (int p = 0; p < NP; p++) begin
      if (tx_valid && tx_ready && tx.kind == TXK_FOLLOW_UP && tx.port_mask[p] &&
          fup_queued[p][tx.domain] >= 2) begin
        tx_retry = 1'b1;
      end
    end
  end

  // Two Follow_Ups of a port and domain that wait, as if left by earlier relays
  task automatic fill_fup_queue(input int port, input int domain);
    fup_wait_t filler;
    filler.req = '0;
    filler.tlv = '0;
    filler.due = 0;
    filler.filler = 1'b1;
    while (fup_waiting[port][domain].size() < 2) fup_waiting[port][domain].push_back(filler);
    fup_queued[port][domain] <= fup_waiting[port][domain].size();
  endtask

  assign ctx_hold = ctx_hold_armed && ctx_valid && ctx.write &&
      (ctx.addr & ctx_hold_mask) == (ctx_hold_addr & ctx_hold_mask);
  assign ctx_ready = ctx_ready_random && !ctx_hold && !ctx_stall;

  function automatic int key(input int port, input int domain, input logic [15:0] sequence_id);
    return port * 1048576 + domain * 65536 + int'(sequence_id);
  endfunction

  initial begin
    for (int a = 0; a < 512; a++) begin
      for (int w = 0; w < CTX_DATA_W / 32; w++) mem[a][w*32+:32] = $urandom();
    end
    for (int p = 0; p < NP; p++) begin
      send_hold[p]   = 0;
      report_hold[p] = 0;
      report_block[p] = 1'b0;
      fup_stall[p]   = 1'b0;
      for (int d = 0; d < ND; d++) fup_queued[p][d] = 0;
      for (int d = 0; d < ND; d++) begin
        next_sequence[p][d] = 16'($urandom());
        tick_due[p][d] = 0;
      end
    end
    for (int d = 0; d < ND; d++) sync_interval_cycles[d] = 0;
  end

  function automatic void insert_report(input report_t entry);
    int i;
    i = reports.size();
    while (i > 0 && reports[i-1].due > entry.due) i--;
    reports.insert(i, entry);
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < NP; p++) begin
        for (int d = 0; d < ND; d++) begin
          pending[p][d].valid = 1'b0;
          in_flight[p][d] = 1'b0;
          fup_waiting[p][d].delete();
          fup_queued[p][d] <= 0;
        end
      end
      reports.delete();
      read_data.delete();
      read_due.delete();
      fired.delete();
      for (int k = 0; k < 2; k++) for (int d = 0; d < ND; d++) timer_armed[k][d] = 1'b0;
      tx_ready_random <= 1'b0;
      onestep_offered <= 0;
      rpt_valid <= 1'b0;
      ctx_ready_random <= 1'b0;
      ctx_hold_armed <= 1'b0;
      ctx_rsp_valid <= 1'b0;
      tmr_valid <= 1'b0;
      tmr_set_ready <= 1'b0;
      cnt_ready <= 1'b0;
      cycle = 0;
    end else begin
      cycle++;

      // Transmit requests; a request handed back is offered again unchanged
      if (tx_retry) begin
        bit known;
        hand_backs++;
        known = 1'b0;
        foreach (handed_back[i]) if (handed_back[i] == tx) known = 1'b1;
        if (!known) handed_back.push_back(tx);
        if (tx.port_mask[hand_back_port] && tx.domain == DOMAIN_W'(hand_back_domain)) begin
          if (hand_back_count == 0) begin
            hand_back_req   = tx;
            hand_back_first = cycle;
          end else if (tx != hand_back_req) begin
            hand_back_changed++;
          end
          hand_back_count++;
        end
      end else if (tx_valid && tx_ready) begin
        tx_log_t entry;
        wc_tx_body_onestep_t body_view;
        body_view = wc_tx_body_onestep_t'(tx.body);
        entry.req = tx;
        entry.cycle = cycle;
        entry.now_units = to_units(now);
        entry.count = count;
        if (tx.kind == TXK_FOLLOW_UP) begin
          body_view_fup = wc_tx_body_fup_t'(tx.body);
          fup_log.push_back(entry);
          for (int i = handed_back.size() - 1; i >= 0; i--) begin
            if (handed_back[i] == tx) handed_back.delete(i);
          end
          for (int p = 0; p < NP; p++) begin
            if (tx.port_mask[p]) begin
              fup_wait_t waiting;
              waiting.req = tx;
              waiting.tlv = body_view_fup.tlv;
              waiting.due = cycle + 2 + $urandom_range(20);
              waiting.filler = 1'b0;
              fup_waiting[p][tx.domain].push_back(waiting);
            end
          end
        end else begin
          if (body_view.one_step && !tx.cancel) onestep_log.push_back(entry);
          else sync_log.push_back(entry);
          for (int p = 0; p < NP; p++) begin
            if (tx.port_mask[p]) begin
              if (tx.cancel) begin
                pending[p][tx.domain].valid = 1'b0;
              end else begin
                if (pending[p][tx.domain].valid) replaced++;
                pending[p][tx.domain].valid = 1'b1;
                pending[p][tx.domain].ref_id = tx.ref_id;
                // A port whose one-step transmit is off when the request is
                // taken is not loaded and is sent two-step at once
                pending[p][tx.domain].one_step = body_view.one_step && regs.one_step_enable[p];
                pending[p][tx.domain].body = body_view;
                pending[p][tx.domain].due = cycle + 2 + $urandom_range(send_delay_max) +
                    send_hold[p];
              end
            end
          end
        end
      end

      // Follow_Ups are built in order, with the TLV fields stored at the take
      for (int p = 0; p < NP; p++) begin
        for (int d = 0; d < ND; d++) begin
          if (!port_up[p]) fup_waiting[p][d].delete();
          if (fup_waiting[p][d].size() != 0 && !fup_stall[p] &&
              fup_waiting[p][d][0].due <= cycle) begin
            fup_wait_t  waiting;
            fup_built_t built;
            waiting = fup_waiting[p][d].pop_front();
            if (!waiting.filler) begin
              built.req = waiting.req;
              built.cycle = cycle;
              built.tlv = waiting.tlv;
              fup_built.push_back(built);
            end
            if (fup_waiting[p][d].size() != 0 && fup_waiting[p][d][0].due < cycle + 2) begin
              fup_waiting[p][d][0].due = cycle + 2;
            end
          end
          fup_queued[p][d] <= fup_waiting[p][d].size();
        end
      end

      // Syncs leave their ports, one of a port and domain in flight. As in
      // wc_msg, the next waits until the report of the one before has been
      // taken by the relay. With free_at_match set it may leave once that
      // report is raised, as an earlier wc_msg allowed.
      for (int p = 0; p < NP; p++) begin
        for (int d = 0; d < ND; d++) begin
          if (!port_up[p]) in_flight[p][d] = 1'b0;
          if (pending[p][d].valid && !port_up[p]) pending[p][d].valid = 1'b0;
          if (pending[p][d].valid && pending[p][d].due <= cycle && !in_flight[p][d]) begin
            sent_t record;
            report_t report;
            logic [LANE_W-1:0] lane;
            lane = (p >= 8 && $urandom_range(1) == 1) ? 3'd4 : 3'd0;
            record.ref_id = pending[p][d].ref_id;
            record.egress = to_units(now) + units_t'(lane) * units_t'(LANE_STEP_SCALED) +
                extend32(regs.egress_latency[p]);
            record.dropped = $urandom_range(99) < drop_percent;
            record.reported = 1'b0;
            record.followed = 0;
            record.one_step = pending[p][d].one_step;
            record.fallback = pending[p][d].one_step && $urandom_range(99) < fallback_percent;
            if (pending[p][d].one_step && !record.fallback && !record.dropped) begin
              onestep_sent_t frame;
              frame.port   = p;
              frame.domain = d;
              frame.ref_id = pending[p][d].ref_id;
              frame.body   = pending[p][d].body;
              frame.count  = count;
              frame.lane   = lane;
              frame.stamp  = record.egress;
              onestep_sent.push_back(frame);
            end
            report.rpt = '0;
            report.rpt.port = PORT_W'(p);
            report.rpt.domain = DOMAIN_W'(d);
            report.rpt.kind = TXK_SYNC;
            report.rpt.sequence_id = next_sequence[p][d];
            report.rpt.ref_id = pending[p][d].ref_id;
            report.rpt.tx_ts.count = count;
            report.rpt.tx_ts.lane = lane;
            report.rpt.dropped = record.dropped;
            report.rpt.two_step = !record.dropped && (!record.one_step || record.fallback);
            report.due = cycle + 4 + $urandom_range(report_delay_max) + report_hold[p];
            sent[key(p, d, next_sequence[p][d])] = record;
            insert_report(report);
            next_sequence[p][d]++;
            pending[p][d].valid = 1'b0;
            in_flight[p][d] = 1'b1;
          end
        end
      end

      // Reports
      if (rpt_valid && rpt_ready) begin
        int k;
        k = key(rpt.port, rpt.domain, rpt.sequence_id);
        sent[k].reported = 1'b1;
        sent[k].report_cycle = cycle;
        if (next_sequence[rpt.port][rpt.domain] == rpt.sequence_id + 16'd1) begin
          in_flight[rpt.port][rpt.domain] = 1'b0;
        end
        if ($urandom_range(99) < duplicate_percent) begin
          report_t copy;
          copy = reports[0];
          copy.due = cycle + 1 + $urandom_range(300);
          insert_report(copy);
        end
        void'(reports.pop_front());
        rpt_valid <= 1'b0;
      end else if (!rpt_valid && reports.size() != 0) begin
        // The first report due whose port is not blocked is raised
        for (int i = 0; i < reports.size(); i++) begin
          if (reports[i].due > cycle) break;
          if (!report_block[reports[i].rpt.port]) begin
            report_t chosen;
            chosen = reports[i];
            reports.delete(i);
            reports.push_front(chosen);
            break;
          end
        end
      end
      if (!rpt_valid && reports.size() != 0 && reports[0].due <= cycle &&
          !report_block[reports[0].rpt.port]) begin
        rpt_valid <= 1'b1;
        rpt <= reports[0].rpt;
        if (free_at_match && next_sequence[reports[0].rpt.port][reports[0].rpt.domain] ==
                                 reports[0].rpt.sequence_id + 16'd1) begin
          in_flight[reports[0].rpt.port][reports[0].rpt.domain] = 1'b0;
        end
      end

      // Context RAM
      ctx_rsp_valid <= 1'b0;
      if (read_data.size() != 0 && read_due[0] <= cycle && !ctx_rsp_hold) begin
        ctx_rsp_valid <= 1'b1;
        ctx_rsp.rdata <= read_data.pop_front();
        void'(read_due.pop_front());
      end
      if (ctx_valid && ctx_ready) begin
        if (ctx.write) begin
          mem[ctx.addr] = ctx.wdata;
        end else begin
          read_data.push_back(mem[ctx.addr]);
          read_due.push_back(cycle + 1 + $urandom_range(2));
        end
      end
      if (ctx_hold) begin
        ctx_hold_count <= ctx_hold_count + 1;
        if (ctx_hold_count + 1 >= ctx_hold_cycles) begin
          ctx_hold_armed <= 1'b0;
          ctx_holds++;
        end
      end
      ctx_ready_random <= $urandom_range(99) < ctx_ready_percent;
      if (onestep_offer && !tx_ready) onestep_offered <= onestep_offered + 1;
      else onestep_offered <= 0;
      tx_ready_random <= $urandom_range(99) < tx_ready_percent;

      // Receipt timers
      if (tmr_set_valid && tmr_set_ready) begin
        int k;
        tmr_set_count++;
        tmr_set_log.push_back(tmr_set);
        k = (tmr_set.kind == TMR_FUP_TIMEOUT) ? 1 : 0;
        if (tmr_set.kind inside {TMR_FUP_TIMEOUT, TMR_SYNC_RX_TIMEOUT}) begin
          timer_armed[k][tmr_set.domain] = !tmr_set.stop;
          timer_due[k][tmr_set.domain] = cycle +
              ((k == 1) ? fup_timeout_cycles : sync_timeout_cycles);
        end
      end
      for (int k = 0; k < 2; k++) begin
        for (int d = 0; d < ND; d++) begin
          if (timer_armed[k][d] && timer_due[k][d] <= cycle) begin
            wc_tmr_evt_t event_out;
            timer_armed[k][d] = 1'b0;
            event_out.kind = (k == 1) ? TMR_FUP_TIMEOUT : TMR_SYNC_RX_TIMEOUT;
            event_out.port = '0;
            event_out.domain = DOMAIN_W'(d);
            event_out.stop = 1'b0;
            fired.push_back(event_out);
          end
        end
      end
      // Sync interval timers of every port that is up, each with its own phase
      for (int d = 0; d < ND; d++) begin
        for (int p = 0; p < NP; p++) begin
          if (sync_interval_cycles[d] == 0 || !port_up[p]) begin
            tick_due[p][d] = 0;
          end else if (tick_due[p][d] == 0) begin
            tick_due[p][d] = cycle + 1 + $urandom_range(int'(sync_interval_cycles[d]) - 1);
          end else if (tick_due[p][d] <= cycle) begin
            wc_tmr_evt_t event_out;
            event_out.kind   = TMR_SYNC_TX;
            event_out.port   = PORT_W'(p);
            event_out.domain = DOMAIN_W'(d);
            event_out.stop   = 1'b0;
            fired.push_back(event_out);
            tick_due[p][d] += sync_interval_cycles[d];
          end
        end
      end

      tmr_valid <= 1'b0;
      if (fired.size() != 0) begin
        tmr_valid <= 1'b1;
        tmr <= fired.pop_front();
      end
      tmr_set_ready <= $urandom_range(99) < tmr_ready_percent;

      // Counter events
      if (cnt_valid && cnt_ready) reason_count[cnt.reason]++;
      cnt_ready <= $urandom_range(99) < cnt_ready_percent;
    end
  end

endmodule
