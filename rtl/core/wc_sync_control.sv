// Sequencer of the Sync relay with the per-domain state it keeps, and the
// timer, transmit and counter queues it fills. One step a cycle decides what
// the offered message, report or domain event does, and the domain state
// applies it. The jobs and the loaded context are outside and are seen here
// through their status.
module wc_sync_control
  import wc_pkg::*;
  import wc_sync_pkg::*;
#(
    parameter type ctx_req_t = wc_ctx_req_t,
    parameter int unsigned NP = 10,
    parameter int unsigned ND = 4
) (
    input logic clk,
    // Waiver: rst_n also disables the assertions
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    input wc_role_vec_t                 port_role,
    input logic         [       NP-1:0] port_up,
    input logic         [       NP-1:0] as_capable,
    input logic         [MAX_PORTS-1:0] one_step_enable,
    input logic         [  COUNT_W-1:0] count,
    input logic         [       ND-1:0] gm_change,
    input logic         [       ND-1:0] gm_self,
    input logic                         anchor_valid   [ND],

    input  logic       rx_valid,
    // Waiver: header fields that dispatch has already checked are not used
    /* verilator lint_off UNUSEDSIGNAL */
    input  wc_rx_msg_t rx,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic       rx_ready,

    input  logic        tmr_valid,
    // Waiver: stop is unused in events
    /* verilator lint_off UNUSEDSIGNAL */
    input  wc_tmr_evt_t tmr,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic        tmr_set_valid,
    output wc_tmr_evt_t tmr_set,
    input  logic        tmr_set_ready,

    input  logic       rpt_valid,
    input  wc_tx_rpt_t rpt,
    output logic       rpt_ready,

    output logic        cnt_valid,
    output wc_cnt_evt_t cnt,
    input  logic        cnt_ready,

    output logic [ND-1:0] sync_timeout,
    output logic [NUM_IRQ-1:0] irq_set,

    // Jobs
    output logic                               job_start          [JOBS],
    output wc_sync_job_start_t                 job_start_data,
    output logic                               job_stale          [JOBS],
    input  logic                               free_found,
    input  logic               [    JOB_W-1:0] free_job,
    input  logic               [       ND-1:0] domain_sending,
    input  logic               [       ND-1:0] domain_slot_sending,
    input  logic               [       ND-1:0] domain_stamping,
    input  logic                               job_busy           [JOBS],
    input  logic                               job_old            [JOBS],
    input  logic                               job_holds_relay    [JOBS],
    input  logic               [    GEN_W-1:0] job_gen            [JOBS],
    input  logic               [   PORT_W-1:0] job_port           [JOBS],
    input  logic               [ DOMAIN_W-1:0] job_domain         [JOBS],
    input  logic                               job_record_busy    [JOBS],
    input  logic                               job_ingress_done   [JOBS],
    input  logic                               job_stamped        [JOBS],
    input  logic                               job_port_end       [JOBS],
    input  logic                               job_slot_sent      [JOBS],
    input  logic                               job_prepare        [JOBS],
    input  logic               [MAX_PORTS-1:0] job_prepare_mask   [JOBS],
    input  logic                               job_fup_done       [JOBS],
    input  logic                               record_waiting     [  NP][ND],
    output logic                               txq_valid,
    output wc_sync_tx_entry_t                  txq_head,
    input  logic                               txq_pop,
    input  logic               [       ND-1:0] sync_offered,

    // Domain state
    output wc_sync_pd_state_e                     pd_state       [NP][ND],
    output wc_sync_state_e                        sync_state     [ND],
    output logic                                  ingress_ok     [ND],
    output logic              [  15:0]            held_sequence  [ND],
    output logic              [ND-1:0]            domain_reset,
    output logic              [ND-1:0]            domain_advance,
    output logic              [ND-1:0]            domain_clear,
    output logic              [ND-1:0][GEN_W-1:0] domain_gen,
    output logic              [ND-1:0]            domain_relay_ok,
    output logic              [ND-1:0]            domain_stamped,
    output logic              [ND-1:0]            domain_origin,

    // Loaded context and pairing
    input  logic                    context_pair_granted,
    input  logic                    context_ready,
    input  logic                    context_paired,
    input  logic                    context_idle,
    input  logic     [DOMAIN_W-1:0] context_domain,
    input  logic     [   GEN_W-1:0] context_gen,
    input  logic     [DOMAIN_W-1:0] loader_domain,
    input  logic     [   GEN_W-1:0] loader_gen,
    input  logic     [        15:0] context_sequence,
    input  wc_ts80_t                context_origin,
    input  logic     [W0_TLV_W-1:0] context_tlv,
    output logic                    pair_request,
    output logic                    pair_load,
    output logic                    pair_accept,
    output logic     [DOMAIN_W-1:0] pair_domain,
    output logic                    pair_write_want,
    output ctx_req_t                pair_write_req,
    input  logic                    pair_write_raised,
    input  logic                    ctx_ready
);

  // Domain state
  logic [   PORT_W-1:0] slave_port          [ND];
  logic                 slave_valid         [ND];
  logic [    GEN_W-1:0] gen                 [ND];
  logic                 relay_ok            [ND];
  logic                 one_step_held       [ND];
  logic                 gm_pending          [ND];
  logic                 sync_timeout_pending[ND];
  logic                 fup_timeout_pending [ND];
  logic [       ND-1:0] origin_pending;
  logic [MAX_PORTS-1:0] master_mask         [ND];
  logic [MAX_PORTS-1:0] eligible_mask       [ND];
  logic                 slave_changed       [ND];
  logic                 stamped_any         [ND];
  logic [       ND-1:0] prepare_any;
  logic [     JOBS-1:0] job_start_bits;
  logic [    GEN_W-1:0] bank_next           [ND];
  logic                 bank_found          [ND];
  logic                 old_match;
  logic [    GEN_W-1:0] old_match_bank;
  logic                 report_old;
  logic [       ND-1:0] domain_shift;
  logic                 gm_self_vector      [ND];
  logic                 prepare_start;

  always_comb begin
    for (int d = 0; d < ND; d++) gm_self_vector[d] = gm_self[d];
  end

  // Queues
  logic              [$clog2(5)-1:0] tmr_free;
  logic              [$clog2(3)-1:0] txq_free;
  logic              [$clog2(3)-1:0] cnt_free;
  logic                              tmr_push_first;
  logic                              tmr_push_second;
  wc_tmr_evt_t                       tmr_first;
  wc_tmr_evt_t                       tmr_second;
  logic                              txq_push;
  wc_sync_tx_entry_t                 txq_entry;
  logic                              cnt_push;
  wc_cnt_evt_t                       cnt_entry;
  wc_tmr_evt_t                       tmr_held        [4];
  logic              [          3:0] tmr_held_valid;

  wc_sync_fifo #(
      .T    (wc_tmr_evt_t),
      .DEPTH(4)
  ) tmr_queue (
      .clk        (clk),
      .rst_n      (rst_n),
      .push_first (tmr_push_first),
      .data_first (tmr_first),
      .push_second(tmr_push_second),
      .data_second(tmr_second),
      .free       (tmr_free),
      .out_valid  (tmr_set_valid),
      .out_data   (tmr_set),
      .out_ready  (tmr_set_ready),
      .held       (tmr_held),
      .held_valid (tmr_held_valid)
  );

  // Receipt timer starts and stops not yet taken by wc_msg
  logic [ND-1:0] rx_timer_queued;
  logic [ND-1:0] fup_timer_queued;

  always_comb begin
    rx_timer_queued  = '0;
    fup_timer_queued = '0;
    for (int i = 0; i < 4; i++) begin
      if (tmr_held_valid[i] && tmr_held[i].kind == TMR_SYNC_RX_TIMEOUT) begin
        rx_timer_queued[tmr_held[i].domain] = 1'b1;
      end
      if (tmr_held_valid[i] && tmr_held[i].kind == TMR_FUP_TIMEOUT) begin
        fup_timer_queued[tmr_held[i].domain] = 1'b1;
      end
    end
  end

  wc_sync_tx_entry_t          txq_held        [2];
  logic              [   1:0] txq_held_valid;
  logic              [ND-1:0] request_waiting;

  // A Sync request or withdrawal of the domain not yet taken by wc_msg
  always_comb begin
    for (int d = 0; d < ND; d++) begin
      request_waiting[d] = sync_offered[d];
      for (int i = 0; i < 2; i++) begin
        if (txq_held_valid[i] && txq_held[i].domain == DOMAIN_W'(d)) request_waiting[d] = 1'b1;
      end
    end
  end

  // Waiver: only the head of the counter queue is needed
  /* verilator lint_off PINCONNECTEMPTY */
  wc_sync_fifo #(
      .T    (wc_sync_tx_entry_t),
      .DEPTH(2)
  ) tx_queue (
      .clk        (clk),
      .rst_n      (rst_n),
      .push_first (txq_push),
      .data_first (txq_entry),
      .push_second(1'b0),
      .data_second(txq_entry),
      .free       (txq_free),
      .out_valid  (txq_valid),
      .out_data   (txq_head),
      .out_ready  (txq_pop),
      .held       (txq_held),
      .held_valid (txq_held_valid)
  );

  wc_sync_fifo #(
      .T    (wc_cnt_evt_t),
      .DEPTH(2)
  ) cnt_queue (
      .clk        (clk),
      .rst_n      (rst_n),
      .push_first (cnt_push),
      .data_first (cnt_entry),
      .push_second(1'b0),
      .data_second(cnt_entry),
      .free       (cnt_free),
      .out_valid  (cnt_valid),
      .out_data   (cnt),
      .out_ready  (cnt_ready),
      .held       (),
      .held_valid ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Inputs are refused until the first cycle after reset
  logic running;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) running <= 1'b0;
    else running <= 1'b1;
  end

  // Sequencer
  sequencer_e                sequencer;
  sequencer_e                sequencer_next;
  action_e                   action;
  logic       [DOMAIN_W-1:0] action_domain;
  logic       [DOMAIN_W-1:0] rx_domain;
  logic                      rx_one_step;
  logic                      report_match;
  logic                      report_ends;
  logic                      record_start;
  logic       [  PORT_W-1:0] record_port;
  logic       [  PORT_W-1:0] rpt_port;
  logic       [DOMAIN_W-1:0] rpt_domain;

  assign rx_domain  = rx.domain;
  assign rpt_port   = rpt.port;
  assign rpt_domain = rpt.domain;

  wc_sync_sequencer #(
      .NP(NP),
      .ND(ND)
  ) steps (
      .running             (running),
      .sequencer           (sequencer),
      .slave_port          (slave_port),
      .slave_valid         (slave_valid),
      .slave_changed       (slave_changed),
      .master_mask         (master_mask),
      .eligible_mask       (eligible_mask),
      .held_sequence       (held_sequence),
      .sync_state          (sync_state),
      .gen                 (gen),
      .bank_next           (bank_next),
      .bank_found          (bank_found),
      .ingress_ok          (ingress_ok),
      .relay_ok            (relay_ok),
      .stamped_any         (stamped_any),
      .domain_stamping     (domain_stamping),
      .old_match           (old_match),
      .old_match_bank      (old_match_bank),
      .one_step_held       (one_step_held),
      .one_step_enable     (one_step_enable),
      .count               (count),
      .record_waiting      (record_waiting),
      .job_prepare         (job_prepare),
      .gm_self             (gm_self_vector),
      .job_domain          (job_domain),
      .gm_pending          (gm_pending),
      .sync_timeout_pending(sync_timeout_pending),
      .fup_timeout_pending (fup_timeout_pending),
      .origin_pending      (origin_pending & gm_self),
      .pd_state            (pd_state),
      .port_role           (port_role),
      .tmr_free            (tmr_free),
      .txq_free            (txq_free),
      .cnt_free            (cnt_free),
      .free_found          (free_found),
      .free_job            (free_job),
      .domain_sending      (domain_sending),
      .domain_slot_sending (domain_slot_sending),
      .context_pair_granted(context_pair_granted),
      .context_ready       (context_ready),
      .context_paired      (context_paired),
      .context_idle        (context_idle),
      .context_domain      (context_domain),
      .context_gen         (context_gen),
      .pair_domain         (pair_domain),
      .pair_write_raised   (pair_write_raised),
      .ctx_ready           (ctx_ready),
      .rx_valid            (rx_valid),
      .rx                  (rx),
      .rx_ready            (rx_ready),
      .rx_one_step         (rx_one_step),
      .request_waiting     (request_waiting),
      .rpt_valid           (rpt_valid),
      .rpt                 (rpt),
      .rpt_ready           (rpt_ready),
      .report_match        (report_match),
      .report_old          (report_old),
      .report_ends         (report_ends),
      .action              (action),
      .action_domain       (action_domain),
      .domain_reset        (domain_reset),
      .domain_advance      (domain_advance),
      .domain_shift        (domain_shift),
      .domain_clear        (domain_clear),
      .sequencer_next      (sequencer_next),
      .pair_request        (pair_request),
      .pair_load           (pair_load),
      .pair_accept         (pair_accept),
      .record_start        (record_start),
      .record_port         (record_port),
      .prepare_start       (prepare_start),
      .prepare_any         (prepare_any),
      .job_start           (job_start),
      .job_start_bits      (job_start_bits),
      .job_start_data      (job_start_data),
      .tmr_push_first      (tmr_push_first),
      .tmr_push_second     (tmr_push_second),
      .tmr_first           (tmr_first),
      .tmr_second          (tmr_second),
      .txq_push            (txq_push),
      .txq_entry           (txq_entry),
      .cnt_push            (cnt_push),
      .cnt_entry           (cnt_entry)
  );

  // Pairing writes of bank word 0 and domain word 0, from the loaded context
  always_comb begin
    pair_write_want = sequencer inside {SQ_PAIR_BANK, SQ_PAIR_WRITE} && free_found;
    pair_write_req = '0;
    pair_write_req.write = 1'b1;
    pair_write_req.addr = ctx_domain_addr(pair_domain, 2'd0);
    if (sequencer inside {SQ_PAIR_BANK, SQ_BANK_DROP}) begin
      pair_write_req.addr = ctx_relay_addr(pair_domain, gen[pair_domain], 1'b0);
    end
    pair_write_req.wdata[W0_TLV_W-1:0] = context_tlv;
    pair_write_req.wdata[W0_ORIGIN_LSB+:80] = context_origin;
    pair_write_req.wdata[W0_SEQUENCE_LSB+:16] = context_sequence;
  end

  // A job goes stale when its relay ends, and stays stale. The held relay ends
  // at a replacement or a Follow_Up timeout, and every relay of the domain at
  // a clearing. Of a relay that becomes an old one only the jobs that hold a
  // port's relay go on.
  //
  // A job that holds a port's relay also goes stale when the port stops being
  // an eligible master or, while the relay is current, its record leaves busy.
  // The flag keeps that loss once the relay is old, where the port's record
  // belongs to the next relay and no longer shows it.
  function automatic logic relay_ends(input logic [DOMAIN_W-1:0] domain,
                                      input logic [GEN_W-1:0] relay_gen);
    return domain_clear[domain] || (relay_gen == gen[domain] && domain_reset[domain]);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int j = 0; j < JOBS; j++) job_stale[j] <= 1'b0;
    end else begin
      for (int j = 0; j < JOBS; j++) begin
        if (job_start[j]) begin
          job_stale[j] <= relay_ends(job_start_data.domain, job_start_data.gen);
        end else if (relay_ends(job_domain[j], job_gen[j]) ||
                     (domain_shift[job_domain[j]] && !job_old[j] && !job_holds_relay[j]) ||
                     (job_holds_relay[j] && !eligible_mask[job_domain[j]][job_port[j]]) ||
                     (job_holds_relay[j] && !job_old[j] && !job_record_busy[j])) begin
          job_stale[j] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sequencer   <= SQ_IDLE;
      pair_domain <= '0;
    end else begin
      sequencer <= sequencer_next;
      if (action == ACT_PAIR) pair_domain <= rx_domain;
    end
  end

  wc_sync_domains #(
      .NP(NP),
      .ND(ND)
  ) domains (
      .clk                 (clk),
      .rst_n               (rst_n),
      .port_role           (port_role),
      .port_up             (port_up),
      .as_capable          (as_capable),
      .one_step_enable     (one_step_enable),
      .gm_change           (gm_change),
      .gm_self             (gm_self),
      .anchor_valid        (anchor_valid),
      .tmr_valid           (tmr_valid),
      .tmr                 (tmr),
      .action              (action),
      .action_domain       (action_domain),
      .domain_reset        (domain_reset),
      .domain_advance      (domain_advance),
      .domain_shift        (domain_shift),
      .domain_clear        (domain_clear),
      .rx_timer_queued     (rx_timer_queued),
      .fup_timer_queued    (fup_timer_queued),
      .rx_domain           (rx_domain),
      .rx_sequence_id      (rx.sequence_id),
      .rx_one_step         (rx_one_step),
      .pair_accept         (pair_accept),
      .pair_domain         (pair_domain),
      .report_taken        (rpt_valid && rpt_ready && report_match),
      .report_ends         (report_ends),
      .report_old          (report_old),
      .rpt_port            (rpt_port),
      .rpt_domain          (rpt_domain),
      .rpt_ref_id          (rpt.ref_id),
      .record_start        (record_start),
      .record_port         (record_port),
      .prepare_start       (prepare_start),
      .context_domain      (context_domain),
      .context_gen         (context_gen),
      .loader_domain       (loader_domain),
      .loader_gen          (loader_gen),
      .job_busy            (job_busy),
      .job_gen             (job_gen),
      .job_stale           (job_stale),
      .job_old             (job_old),
      .job_port            (job_port),
      .job_domain          (job_domain),
      .job_record_busy     (job_record_busy),
      .job_ingress_done    (job_ingress_done),
      .job_stamped         (job_stamped),
      .job_port_end        (job_port_end),
      .job_slot_sent       (job_slot_sent),
      .job_prepare         (job_prepare),
      .job_slot_mask       (job_prepare_mask),
      .job_fup_done        (job_fup_done),
      .record_waiting      (record_waiting),
      .slave_port          (slave_port),
      .slave_valid         (slave_valid),
      .held_sequence       (held_sequence),
      .sync_state          (sync_state),
      .gen                 (gen),
      .ingress_ok          (ingress_ok),
      .relay_ok            (relay_ok),
      .one_step_held       (one_step_held),
      .gm_pending          (gm_pending),
      .sync_timeout_pending(sync_timeout_pending),
      .fup_timeout_pending (fup_timeout_pending),
      .origin_pending      (origin_pending),
      .pd_state            (pd_state),
      .bank_next           (bank_next),
      .bank_found          (bank_found),
      .old_match           (old_match),
      .old_match_bank      (old_match_bank),
      .master_mask         (master_mask),
      .eligible_mask       (eligible_mask),
      .slave_changed       (slave_changed),
      .stamped_any         (stamped_any),
      .sync_timeout        (sync_timeout),
      .irq_set             (irq_set)
  );

  // Status toward the loaded context
  always_comb begin
    for (int d = 0; d < ND; d++) begin
      domain_gen[d] = gen[d];
      domain_relay_ok[d] = relay_ok[d];
      domain_stamped[d] = stamped_any[d] || prepare_any[d];
      domain_origin[d] = !slave_valid[d];
    end
  end

  // Assertions
  assert property (@(posedge clk) disable iff (!rst_n) rx_valid && rx_ready |-> sequencer != SQ_PAIR_WAIT);
  assert property (@(posedge clk) disable iff (!rst_n) rx_ready |-> rx_valid);
  assert property (@(posedge clk) disable iff (!rst_n) sequencer inside {SQ_BANK_DROP, SQ_PAIR_DROP}
      |-> pair_write_raised);
  assert property (@(posedge clk) disable iff (!rst_n) pair_write_raised |-> sequencer inside {
      SQ_PAIR_BANK, SQ_PAIR_WRITE, SQ_BANK_DROP, SQ_PAIR_DROP});
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(job_start_bits));
  assert property (@(posedge clk) disable iff (!rst_n) job_start_bits != '0 |-> free_found);
  assert property (@(posedge clk) disable iff (!rst_n) sequencer != SQ_IDLE |-> free_found);

endmodule
