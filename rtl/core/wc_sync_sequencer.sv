// Sequencer decisions of the Sync relay. In each cycle it picks one domain
// event or the offered message, classifies it, and names the queue pushes and
// the job start of that step. Reports and stamped records start port jobs in
// the cycles the sequencer leaves free. The state it acts on is held in
// wc_sync_domains.
module wc_sync_sequencer
  import wc_pkg::*;
  import wc_sync_pkg::*;
#(
    parameter int unsigned NP = 10,
    parameter int unsigned ND = 4
) (
    input logic       running,
    input sequencer_e sequencer,

    // Domain state
    input logic              [   PORT_W-1:0] slave_port          [  ND],
    input logic                              slave_valid         [  ND],
    input logic                              slave_changed       [  ND],
    input logic              [MAX_PORTS-1:0] master_mask         [  ND],
    input logic              [MAX_PORTS-1:0] eligible_mask       [  ND],
    input logic              [         15:0] held_sequence       [  ND],
    input wc_sync_state_e                    sync_state          [  ND],
    input logic              [    GEN_W-1:0] gen                 [  ND],
    input logic              [    GEN_W-1:0] bank_next           [  ND],
    input logic                              bank_found          [  ND],
    input logic                              ingress_ok          [  ND],
    input logic                              relay_ok            [  ND],
    input logic                              stamped_any         [  ND],
    input logic              [       ND-1:0] domain_stamping,
    input logic                              old_match,
    input logic              [    GEN_W-1:0] old_match_bank,
    input logic                              one_step_held       [  ND],
    input logic              [MAX_PORTS-1:0] one_step_enable,
    input logic              [  COUNT_W-1:0] count,
    input logic                              record_waiting      [  NP][ND],
    input logic                              job_prepare         [JOBS],
    input logic                              gm_self             [  ND],
    input logic              [ DOMAIN_W-1:0] job_domain          [JOBS],
    input logic                              gm_pending          [  ND],
    input logic                              sync_timeout_pending[  ND],
    input logic                              fup_timeout_pending [  ND],
    input logic              [       ND-1:0] origin_pending,
    input wc_sync_pd_state_e                 pd_state            [  NP][ND],
    input wc_role_vec_t                      port_role,

    // Room and free slots
    input logic [$clog2(5)-1:0] tmr_free,
    input logic [$clog2(3)-1:0] txq_free,
    input logic [$clog2(3)-1:0] cnt_free,
    input logic                 free_found,
    input logic [    JOB_W-1:0] free_job,
    input logic [       ND-1:0] domain_sending,
    input logic [       ND-1:0] domain_slot_sending,

    // Loaded context and pairing write
    input logic                context_pair_granted,
    input logic                context_ready,
    input logic                context_paired,
    input logic                context_idle,
    input logic [DOMAIN_W-1:0] context_domain,
    input logic [   GEN_W-1:0] context_gen,
    input logic [DOMAIN_W-1:0] pair_domain,
    input logic                pair_write_raised,
    input logic                ctx_ready,

    input  logic       rx_valid,
    // Waiver: header fields that dispatch has already checked are not used
    /* verilator lint_off UNUSEDSIGNAL */
    input  wc_rx_msg_t rx,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic       rx_ready,
    output logic       rx_one_step,

    input  logic       [ND-1:0] request_waiting,
    input  logic                rpt_valid,
    input  wc_tx_rpt_t          rpt,
    output logic                rpt_ready,
    output logic                report_match,
    output logic                report_old,
    output logic                report_ends,

    output action_e                   action,
    output logic       [DOMAIN_W-1:0] action_domain,
    output logic       [      ND-1:0] domain_reset,
    output logic       [      ND-1:0] domain_advance,
    output logic       [      ND-1:0] domain_shift,
    output logic       [      ND-1:0] domain_clear,
    output sequencer_e                sequencer_next,
    output logic                      pair_request,
    output logic                      pair_load,
    output logic                      pair_accept,

    output logic                            record_start,
    output logic                            prepare_start,
    output logic               [PORT_W-1:0] record_port,
    output logic               [    ND-1:0] prepare_any,
    output logic                            job_start     [JOBS],
    output logic               [  JOBS-1:0] job_start_bits,
    output wc_sync_job_start_t              job_start_data,

    output logic              tmr_push_first,
    output logic              tmr_push_second,
    output wc_tmr_evt_t       tmr_first,
    output wc_tmr_evt_t       tmr_second,
    output logic              txq_push,
    output wc_sync_tx_entry_t txq_entry,
    output logic              cnt_push,
    output wc_cnt_evt_t       cnt_entry
);

  wc_cnt_reason_e                 discard_reason;
  logic           [ DOMAIN_W-1:0] rx_domain;
  logic                           pair_write_done;
  logic           [MAX_PORTS-1:0] two_step_mask;
  logic                           prepare_wait         [NP][ND];
  logic           [MAX_PORTS-1:0] origin_two_step_mask;

  assign rx_domain   = rx.domain;
  assign rx_one_step = rx.msg_type == MSG_SYNC && (rx.flags & FLAG_TWO_STEP) == '0;

  // A paired Sync keeps its relays when the next Sync is taken, once its terms
  // and its bank word 0 are written and none of its egress records is
  // stamped, being written or waiting to be read, because the next Sync's
  // records use the same words. An origination writes its bank word 0 after
  // the Sync is taken, so it counts as written with the ingress time.
  logic shift_wait[ND];

  always_comb begin
    for (int d = 0; d < ND; d++) begin
      shift_wait[d] = sync_state[d] == SS_PAIRED &&
          (!relay_ok[d] || !ingress_ok[d] || stamped_any[d] || domain_stamping[d]);
    end
  end

  // A new Sync of the domain also waits while a Sync report of the domain
  // waits on rpt_valid. Its shift would find the reported port's old entry
  // still full and drop the record of that port's next Sync, which is safe
  // only while the report hold below keeps that Sync a flag in wc_msg.
  logic report_wait[ND];

  always_comb begin
    for (int d = 0; d < ND; d++) begin
      report_wait[d] = rpt_valid && rpt.kind == TXK_SYNC && rpt.domain == DOMAIN_W'(d);
    end
  end

  // Ports that send one-step are requested after the prepare, all at once
  assign two_step_mask = eligible_mask[rx_domain] & ~(rx_one_step ? one_step_enable : '0);
  assign origin_two_step_mask = eligible_mask[action_domain] & ~one_step_enable;

  // Decision
  always_comb begin
    logic                  found;
    logic           [15:0] sequence_delta;
    logic                  is_sync;
    logic                  is_fup;
    logic                  rx_from_slave;
    logic                  second_look;
    wc_sync_state_e        fup_state;

    action = ACT_NONE;
    action_domain = '0;
    discard_reason = RSN_NONE;
    found = 1'b0;
    sequence_delta = rx.sequence_id - held_sequence[rx_domain];
    is_sync = rx.msg_type == MSG_SYNC;
    is_fup = rx.msg_type == MSG_FOLLOW_UP;

    // A one-step Sync is looked at twice: first as the Sync, which is not taken,
    // then again as its own Follow_Up once the ingress time is written
    second_look = rx_one_step && one_step_held[rx_domain] && sequence_delta == '0;
    fup_state = (one_step_held[rx_domain] && sync_state[rx_domain] == SS_HELD) ?
        SS_PAIRED : sync_state[rx_domain];
    rx_from_slave = 1'b0;
    for (int p = 0; p < NP; p++) begin
      if (rx.port == PORT_W'(p) && port_role[rx_domain][p] == ROLE_SLAVE) rx_from_slave = 1'b1;
    end

    if (sequencer == SQ_IDLE && running) begin
      for (int d = ND - 1; d >= 0; d--) begin
        if (slave_changed[d] || gm_pending[d]) begin
          found = 1'b1;
          action_domain = DOMAIN_W'(d);
        end
      end
      if (found) begin
        if (tmr_free >= 2 && txq_free >= 1 && bank_found[action_domain]) action = ACT_CLEAR;
      end else begin
        for (int d = ND - 1; d >= 0; d--) begin
          if (sync_timeout_pending[d]) begin
            found = 1'b1;
            action_domain = DOMAIN_W'(d);
          end
        end
        if (found) begin
          if (tmr_free >= 1 && txq_free >= 1 && cnt_free >= 1 && !domain_sending[action_domain] &&
              bank_found[action_domain])
            action = ACT_SYNC_TIMEOUT;
        end else begin
          for (int d = ND - 1; d >= 0; d--) begin
            if (fup_timeout_pending[d]) begin
              found = 1'b1;
              action_domain = DOMAIN_W'(d);
            end
          end
          if (found) begin
            if (cnt_free >= 1) action = ACT_FUP_TIMEOUT;
          end else if (origin_pending != '0) begin
            for (int d = ND - 1; d >= 0; d--) begin
              if (origin_pending[d]) action_domain = DOMAIN_W'(d);
            end
            if (free_found && txq_free >= 1 && !domain_sending[action_domain] &&
                !shift_wait[action_domain] && !report_wait[action_domain] &&
                bank_found[action_domain])
              action = ACT_ORIGIN;
          end else if (rx_valid) begin
            action_domain = rx_domain;
            if (32'(rx_domain) >= ND) begin
              discard_reason = RSN_DOMAIN;
            end else if (!is_sync && !is_fup) begin
              discard_reason = RSN_TYPE;
            end else if (!rx_from_slave) begin
              discard_reason = RSN_NOT_SLAVE;
            end else if (second_look) begin
              unique case (sync_state[rx_domain])
                SS_HELD:   ;
                SS_PAIRED: discard_reason = RSN_FUP_DUPLICATE;
                default:   discard_reason = RSN_FUP_LATE;
              endcase
            end else if (is_fup) begin
              unique case (fup_state)
                SS_NONE: discard_reason = RSN_FUP_EARLY;
                SS_HELD:
                if (sequence_delta != '0)
                  discard_reason = sequence_delta[15] ? RSN_FUP_LATE : RSN_FUP_EARLY;
                SS_PAIRED:
                if (sequence_delta == '0) discard_reason = RSN_FUP_DUPLICATE;
                else discard_reason = sequence_delta[15] ? RSN_FUP_LATE : RSN_FUP_EARLY;
                default:
                discard_reason = (sequence_delta == '0 || sequence_delta[15]) ?
                    RSN_FUP_LATE : RSN_FUP_EARLY;
              endcase
            end

            if (discard_reason != RSN_NONE) begin
              if (cnt_free >= 1) action = ACT_DISCARD;
            end else if (is_sync && !second_look) begin
              // A one-step request of the old relay is taken before its words change
              if (free_found && tmr_free >= 2 && txq_free >= 1 && cnt_free >= 1 &&
                  !domain_slot_sending[rx_domain] && !shift_wait[rx_domain] &&
                  !report_wait[rx_domain] && bank_found[rx_domain])
                action = ACT_SYNC;
            end else begin
              if (free_found && tmr_free >= 1 && ingress_ok[rx_domain]) action = ACT_PAIR;
            end
          end
        end
      end
    end
  end

  // Pairing steps: word 0 of the relay bank, then domain word 0. Dispatch may
  // withdraw the Follow_Up while we wait, so the pairing is abandoned if the
  // offer goes before a write is raised. A raised write is finished from the
  // registers and the pairing is dropped, to be decided again when the
  // Follow_Up comes back. Only the held relay reads its bank, and only once
  // it has paired, so a dropped pairing leaves nothing behind there.
  always_comb begin
    pair_write_done = pair_write_raised && ctx_ready;

    sequencer_next  = sequencer;
    unique case (sequencer)
      SQ_IDLE:
      if (action == ACT_PAIR) begin
        sequencer_next = context_pair_granted ? SQ_PAIR_BANK : SQ_PAIR_WAIT;
      end
      SQ_PAIR_WAIT:
      if (!rx_valid) sequencer_next = SQ_IDLE;
      else if (context_pair_granted) sequencer_next = SQ_PAIR_BANK;
      SQ_PAIR_BANK, SQ_PAIR_WRITE:
      if (pair_write_done) begin
        sequencer_next = (sequencer == SQ_PAIR_BANK && rx_valid) ? SQ_PAIR_WRITE : SQ_IDLE;
      end else if (!rx_valid) begin
        sequencer_next = !pair_write_raised ? SQ_IDLE :
            sequencer == SQ_PAIR_BANK ? SQ_BANK_DROP : SQ_PAIR_DROP;
      end
      default: if (pair_write_done) sequencer_next = SQ_IDLE;
    endcase

    pair_request = sequencer_next != SQ_IDLE;
    pair_load = sequencer_next == SQ_PAIR_BANK && sequencer != SQ_PAIR_BANK;
    pair_accept = sequencer == SQ_PAIR_WRITE && rx_valid && pair_write_done;
  end

  // Report intake
  logic report_start;
  logic sequencer_start;
  logic sequencer_claim;
  logic record_found;
  logic [PORT_W-1:0] rpt_port;
  logic [DOMAIN_W-1:0] rpt_domain;

  assign rpt_port = rpt.port;
  assign rpt_domain = rpt.domain;
  assign sequencer_start = action inside {ACT_SYNC, ACT_ORIGIN} || pair_accept;

  // A pairing keeps its slot from the decision on, so other starts wait
  assign sequencer_claim = sequencer_start || action == ACT_PAIR;

  always_comb begin
    logic current_sent;
    logic request_hold;
    current_sent = 1'b0;
    for (int p = 0; p < NP; p++) begin
      if (rpt_port == PORT_W'(p) && pd_state[p][rpt_domain] == PD_SENT) current_sent = 1'b1;
    end
    current_sent = current_sent && rpt.ref_id == held_sequence[rpt_domain];
    report_match = (current_sent || old_match) && rpt.kind == TXK_SYNC && 32'(rpt_domain) < ND;
    report_old = !current_sent;
    // A Sync that left one-step ends its relay without a Follow_Up. The frame's
    // own flag decides, because ONE_STEP_ENABLE may have changed since the
    // request.
    report_ends = rpt.dropped || !rpt.two_step;
    // A Sync report is taken only once every Sync request and withdrawal of
    // its domain has been taken by wc_msg. wc_msg keeps the reported Sync's
    // record until we take the report, so the port's next Sync stays a flag
    // that such a request can still replace. A port whose old entry was full
    // at the last shift dropped the record of that next Sync for this reason.
    request_hold = 1'b0;
    for (int d = 0; d < ND; d++) begin
      if (rpt_domain == DOMAIN_W'(d) && request_waiting[d]) request_hold = rpt.kind == TXK_SYNC;
    end
    rpt_ready = running && sequencer == SQ_IDLE && !sequencer_claim && !request_hold &&
        (!report_match || report_ends || free_found);
    report_start = rpt_valid && rpt_ready && report_match && !report_ends;
  end

  // One-step ports wait for the prepare of their domain with their records
  // busy and no job on them
  always_comb begin
    for (int d = 0; d < ND; d++) begin
      prepare_any[d] = 1'b0;
      for (int p = 0; p < NP; p++) begin
        prepare_wait[p][d] = record_waiting[p][d] &&
            (one_step_held[d] || (!slave_valid[d] && gm_self[d]));
        if (prepare_wait[p][d]) prepare_any[d] = 1'b1;
      end
      for (int j = 0; j < JOBS; j++) begin
        if (job_prepare[j] && job_domain[j] == DOMAIN_W'(d)) prepare_any[d] = 1'b0;
      end
    end
  end

  // The prepare of the loaded domain comes ahead of its stamped records
  logic record_prepare;
  logic context_current;

  always_comb begin
    context_current = 1'b0;
    for (int d = 0; d < ND; d++) begin
      if (context_domain == DOMAIN_W'(d) && context_gen == gen[d]) context_current = 1'b1;
    end
    record_found = 1'b0;
    record_port = '0;
    record_prepare = 1'b0;
    for (int d = 0; d < ND; d++) begin
      if (context_domain == DOMAIN_W'(d) && prepare_any[d]) record_prepare = 1'b1;
    end
    for (int p = NP - 1; p >= 0; p--) begin
      if (pd_state[p][context_domain] == PD_STAMPED) begin
        record_found = 1'b1;
        record_port  = PORT_W'(p);
      end
    end
    record_start = ((record_found && context_ready) || (record_prepare && context_paired)) &&
        context_current && context_idle &&
        free_found && sequencer == SQ_IDLE && !sequencer_claim && !(rpt_valid && rpt_ready);
    prepare_start = record_start && record_prepare;
  end

  // Job start
  always_comb begin
    job_start_data = '0;
    if (action == ACT_ORIGIN) begin
      job_start_data.kind = JOB_INGRESS;
      job_start_data.domain = action_domain;
      job_start_data.gen = bank_next[action_domain];
      job_start_data.sequence_id = held_sequence[action_domain] + 16'd1;
      job_start_data.origin = 1'b1;
    end else if (sequencer_start) begin
      job_start_data.kind = (action == ACT_SYNC) ? JOB_INGRESS : JOB_FUP;
      job_start_data.port = rx.port;
      job_start_data.domain = rx_domain;
      job_start_data.gen = (action == ACT_SYNC) ? bank_next[rx_domain] : gen[rx_domain];
      job_start_data.sequence_id = rx.sequence_id;
      job_start_data.raw_ts = rx.rx_ts;
    end else if (report_start) begin
      job_start_data.kind = JOB_PORT;
      job_start_data.port = rpt_port;
      job_start_data.domain = rpt_domain;
      job_start_data.gen = report_old ? old_match_bank : gen[rpt_domain];
      job_start_data.sequence_id = rpt.sequence_id;
      job_start_data.raw_ts = rpt.tx_ts;

      // Records of a domain without a slave port belong to its own Syncs
      for (int d = 0; d < ND; d++) begin
        if (rpt_domain == DOMAIN_W'(d) && !slave_valid[d]) job_start_data.origin = 1'b1;
      end
    end else begin
      job_start_data.kind = JOB_RECORD;
      job_start_data.port = record_port;
      job_start_data.domain = context_domain;
      job_start_data.gen = context_gen;
      for (int d = 0; d < ND; d++) begin
        if (context_domain == DOMAIN_W'(d) && !slave_valid[d]) job_start_data.origin = 1'b1;
      end

      if (record_prepare) begin
        job_start_data.kind = JOB_PORT;
        job_start_data.port = '0;
        job_start_data.one_step = 1'b1;
        job_start_data.raw_ts.count = count;
        job_start_data.sequence_id = held_sequence[context_domain];
      end
    end
    for (int j = 0; j < JOBS; j++) begin
      job_start[j] = (sequencer_start || report_start || record_start) && free_job == JOB_W'(j);
      job_start_bits[j] = job_start[j];
    end
  end

  // Sequencer outputs
  always_comb begin
    rx_ready = action == ACT_DISCARD || (action == ACT_SYNC && !rx_one_step) || pair_accept;

    tmr_push_first = 1'b0;
    tmr_push_second = 1'b0;
    tmr_first = '0;
    tmr_second = '0;
    txq_push = 1'b0;
    txq_entry = '0;
    cnt_push = 1'b0;
    cnt_entry = '0;
    cnt_entry.kind = CNT_DISCARD;
    cnt_entry.msg_type = 4'(MSG_SYNC);
    cnt_entry.port = slave_port[action_domain];

    unique case (action)
      ACT_CLEAR: begin
        if (sync_state[action_domain] != SS_NONE && master_mask[action_domain] != '0) begin
          txq_push = 1'b1;
        end
        txq_entry.cancel = 1'b1;
        txq_entry.port_mask = master_mask[action_domain];
        txq_entry.domain = action_domain;
        txq_entry.ref_id = held_sequence[action_domain];
        tmr_push_first = sync_state[action_domain] == SS_HELD;
        tmr_first = '{TMR_FUP_TIMEOUT, slave_port[action_domain], action_domain, 1'b1};
        tmr_push_second = slave_valid[action_domain] && slave_changed[action_domain];
        tmr_second = '{TMR_SYNC_RX_TIMEOUT, slave_port[action_domain], action_domain, 1'b1};
      end
      ACT_SYNC_TIMEOUT: begin
        txq_push = master_mask[action_domain] != '0;
        txq_entry.cancel = 1'b1;
        txq_entry.port_mask = master_mask[action_domain];
        txq_entry.domain = action_domain;
        txq_entry.ref_id = held_sequence[action_domain];
        cnt_push = 1'b1;
        cnt_entry.reason = RSN_SYNC_TIMEOUT;
        tmr_push_first = sync_state[action_domain] == SS_HELD;
        tmr_first = '{TMR_FUP_TIMEOUT, slave_port[action_domain], action_domain, 1'b1};
      end
      ACT_FUP_TIMEOUT: begin
        cnt_push = sync_state[action_domain] == SS_HELD;
        cnt_entry.reason = RSN_FUP_TIMEOUT;
      end
      ACT_DISCARD: begin
        cnt_push = 1'b1;
        cnt_entry.port = rx.port;
        cnt_entry.msg_type = 4'(rx.msg_type);
        cnt_entry.reason = discard_reason;
      end
      ACT_ORIGIN: begin
        txq_push = origin_two_step_mask != '0;
        txq_entry.port_mask = origin_two_step_mask;
        txq_entry.domain = action_domain;
        txq_entry.ref_id = held_sequence[action_domain] + 16'd1;
      end
      ACT_SYNC: begin
        txq_push = two_step_mask != '0;
        txq_entry.port_mask = two_step_mask;
        txq_entry.domain = rx_domain;
        txq_entry.ref_id = rx.sequence_id;
        tmr_push_first = 1'b1;
        tmr_first = '{TMR_SYNC_RX_TIMEOUT, rx.port, rx_domain, 1'b0};
        tmr_push_second = 1'b1;
        tmr_second = '{TMR_FUP_TIMEOUT, rx.port, rx_domain, 1'b0};
        cnt_push = sync_state[rx_domain] == SS_HELD;
        cnt_entry.port = rx.port;
        cnt_entry.reason = RSN_REPLACED;
      end
      default: ;
    endcase

    if (pair_accept) begin
      tmr_push_first = 1'b1;
      tmr_first = '{TMR_FUP_TIMEOUT, rx.port, pair_domain, 1'b1};
    end
  end

  // Domains cleared by this step. A new relay takes a new bank, and the relay
  // before it goes on as an old relay if it was paired. A Follow_Up timeout or
  // a replacement ends only the held relay, and a clearing ends every relay of
  // the domain.
  always_comb begin
    domain_reset   = '0;
    domain_advance = '0;
    domain_shift   = '0;
    domain_clear   = '0;
    domain_clear[action_domain] = action inside {ACT_CLEAR, ACT_SYNC_TIMEOUT};
    if (action inside {ACT_CLEAR, ACT_SYNC_TIMEOUT, ACT_SYNC, ACT_ORIGIN} ||
        (action == ACT_FUP_TIMEOUT && sync_state[action_domain] == SS_HELD)) begin
      domain_reset[action_domain]   = 1'b1;
      domain_advance[action_domain] = action != ACT_FUP_TIMEOUT;
    end
    if (action inside {ACT_SYNC, ACT_ORIGIN} && sync_state[action_domain] == SS_PAIRED) begin
      domain_reset[action_domain] = 1'b0;
      domain_shift[action_domain] = 1'b1;
    end
  end

endmodule
