// Two-step Sync receive, pairing and relay for every domain. A sequencer takes
// one received message or timer event a cycle, keeps the pairing state of each
// domain in flops and requests the relayed Syncs at once (wc_sync_control).
// Egress reports and paired Follow_Ups start jobs that run their ALU chains in
// parallel (wc_sync_jobs). The wide per-domain terms of the Follow_Up live in
// the relay banks of the context RAM and in one loaded context register
// (wc_sync_context), which the jobs of one relay share.
module wc_sync
  import wc_pkg::*;
  import wc_sync_pkg::*;
#(
    parameter wc_cfg_t CFG = WC_CFG_PRODUCT,
    parameter type alu_req_t = wc_alu_req_t,
    parameter type alu_rsp_t = wc_alu_rsp_t,
    parameter type lookup_req_t = wc_pd_lookup_req_t,
    parameter type lookup_rsp_t = wc_pd_lookup_rsp_t,
    parameter type ctx_req_t = wc_ctx_req_t,
    parameter type ctx_rsp_t = wc_ctx_rsp_t,
    localparam int unsigned NP = CFG.num_ports,
    localparam int unsigned ND = CFG.num_domains
) (
    input logic clk,
    // Waiver: rst_n also disables the assertions
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */
    // Waiver: only the port latencies are used, inside the jobs
    /* verilator lint_off UNUSEDSIGNAL */
    input wc_regs_t regs,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [NP-1:0] port_up,
    input wc_role_vec_t port_role,
    input logic [NP-1:0] as_capable,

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

    output logic       tx_valid,
    output wc_tx_req_t tx,
    input  logic       tx_ready,
    input  logic       tx_retry,
    input  logic       tx_replace_valid,
    input  logic [NP-1:0] tx_replace_ports,
    // Follow_Ups still owed to each port and domain for Syncs that have left,
    // saturating at 2, so that wc_msg sends no more Syncs than it can follow
    output logic [NP-1:0][ND-1:0][1:0] fup_owed,

    input  logic       rpt_valid,
    input  wc_tx_rpt_t rpt,
    output logic       rpt_ready,

    output logic     alu_req_valid,
    output alu_req_t alu_req,
    input  logic     alu_req_ready,
    input  logic     alu_rsp_valid,
    input  alu_rsp_t alu_rsp,

    output logic                   os_alu_req_valid,
    output alu_req_t               os_alu_req,
    input  logic                   os_alu_req_ready,
    input  logic                   os_alu_rsp_valid,
    input  alu_rsp_t               os_alu_rsp,
    input  logic     [COUNT_W-1:0] count,

    output logic        lookup_valid,
    output lookup_req_t lookup,
    input  logic        lookup_ready,
    input  logic        lookup_rsp_valid,
    input  lookup_rsp_t lookup_rsp,

    output logic     ctx_valid,
    output ctx_req_t ctx,
    input  logic     ctx_ready,
    input  logic     ctx_rsp_valid,
    input  ctx_rsp_t ctx_rsp,

    output logic             servo_valid,
    output wc_servo_sample_t servo,

    input  logic [ND-1:0] gm_change,
    output logic [ND-1:0] sync_timeout,
    input  logic [ND-1:0] gm_self,

    // Waiver: only the three line fields of an anchor are used
    /* verilator lint_off UNUSEDSIGNAL */
    input wc_vclk_anchor_t anchor      [ND],
    /* verilator lint_on UNUSEDSIGNAL */
    input logic            anchor_valid[ND],

    output logic                      cnt_valid,
    output wc_cnt_evt_t               cnt,
    input  logic                      cnt_ready,
    output logic        [NUM_IRQ-1:0] irq_set
);

  // Domain state
  wc_sync_pd_state_e                           pd_state             [NP] [ND];
  wc_sync_state_e                              sync_state           [ND];
  logic                                        ingress_ok           [ND];
  logic              [        15:0]            held_sequence        [ND];
  logic              [      ND-1:0]            domain_reset;
  logic              [      ND-1:0]            domain_advance;
  logic              [      ND-1:0]            domain_clear;
  logic              [      ND-1:0]            domain_stamping;
  logic                                        wait_found;
  logic              [DOMAIN_W-1:0]            wait_domain;
  logic              [   GEN_W-1:0]            wait_gen;
  logic              [      ND-1:0][GEN_W-1:0] domain_gen;
  logic              [      ND-1:0]            domain_relay_ok;
  logic              [      ND-1:0]            domain_stamped;
  logic              [      ND-1:0]            domain_origin;
  logic                                        gm_self_vector       [ND];

  // Loaded context
  logic                                        context_idle;
  logic                                        context_pair_granted;
  logic              [W0_TLV_W-1:0]            context_tlv;
  logic              [DOMAIN_W-1:0]            context_domain;
  logic              [   GEN_W-1:0]            context_gen;
  logic              [DOMAIN_W-1:0]            loader_domain;
  logic              [   GEN_W-1:0]            loader_gen;
  logic                                        context_ready;
  logic                                        context_paired;
  logic                                        context_rate_ok;
  logic                                        context_base_ok;
  logic                                        context_ingress_ok;
  logic              [        15:0]            context_sequence;
  wc_ts80_t                                    context_origin;
  wc_time_t                                    context_ingress;
  wc_dur_t                                     context_base;
  wc_rate_t                                    context_rate;

  // Pairing
  logic                                        pair_request;
  logic                                        pair_load;
  logic                                        pair_accept;
  logic              [DOMAIN_W-1:0]            pair_domain;
  // Waiver: tlv_present and the reserved bits are not needed
  /* verilator lint_off UNUSEDSIGNAL */
  wc_body_sync_t                               rx_body;
  /* verilator lint_on UNUSEDSIGNAL */
  logic              [W0_TLV_W-1:0]            rx_tlv;

  assign rx_body = wc_body_sync_t'(rx.body);
  assign rx_tlv = {
    rx_body.scaled_last_gm_freq_change, rx_body.last_gm_phase_change, rx_body.gm_time_base_indicator
  };

  always_comb begin
    for (int d = 0; d < ND; d++) gm_self_vector[d] = gm_self[d];
  end

  // Job slots and shared ports
  logic                                job_start           [JOBS];
  wc_sync_job_start_t                  job_start_data;
  logic                                job_stale           [JOBS];
  logic                                job_busy            [JOBS];
  logic                                job_old             [JOBS];
  logic                                job_holds_relay     [JOBS];
  logic               [     GEN_W-1:0] job_gen             [JOBS];
  logic               [    PORT_W-1:0] job_port            [JOBS];
  logic               [  DOMAIN_W-1:0] job_domain          [JOBS];
  logic                                job_record_busy     [JOBS];
  logic                                job_ingress_done    [JOBS];
  logic                                job_stamped         [JOBS];
  logic                                job_port_end        [JOBS];
  logic                                job_slot_sent       [JOBS];
  logic                                record_waiting      [  NP] [ND];
  logic                                job_prepare         [JOBS];
  logic               [ MAX_PORTS-1:0] job_prepare_mask    [JOBS];
  logic                                job_fup_done        [JOBS];
  logic                                free_found;
  logic               [     JOB_W-1:0] free_job;
  logic                                any_context_user;
  logic                                fup_job_active;
  logic               [        ND-1:0] domain_sending;
  logic               [        ND-1:0] domain_slot_sending;
  logic                                terms_done;
  logic               [  DOMAIN_W-1:0] terms_domain;
  logic               [     GEN_W-1:0] terms_gen;
  logic                                base_write;
  logic                                base_final;
  wc_dur_t                             base_wdata;
  logic                                rate_write;
  wc_rate_t                            rate_wdata;
  logic                                pair_write_want;
  ctx_req_t                            pair_write_req;
  logic                                pair_write_raised;
  logic                                context_read_want;
  logic               [CTX_ADDR_W-1:0] context_read_addr;
  logic               [           1:0] context_read_word;
  logic                                context_read_grant;
  logic                                context_rsp_valid;
  logic               [           1:0] context_rsp_word;
  logic                                txq_valid;
  wc_sync_tx_entry_t                   txq_head;
  logic                                txq_pop;
  logic               [        ND-1:0] sync_offered;

  // Sync requests offered to wc_msg, queued or one-step
  always_comb begin
    for (int d = 0; d < ND; d++) begin
      sync_offered[d] = tx_valid && tx.kind == TXK_SYNC && tx.domain == DOMAIN_W'(d);
    end
  end

  wc_sync_control #(
      .ctx_req_t(ctx_req_t),
      .NP       (NP),
      .ND       (ND)
  ) control (
      .clk                 (clk),
      .rst_n               (rst_n),
      .port_role           (port_role),
      .port_up             (port_up),
      .as_capable          (as_capable),
      .one_step_enable     (regs.one_step_enable),
      .count               (count),
      .gm_change           (gm_change),
      .gm_self             (gm_self),
      .anchor_valid        (anchor_valid),
      .rx_valid            (rx_valid),
      .rx                  (rx),
      .rx_ready            (rx_ready),
      .tmr_valid           (tmr_valid),
      .tmr                 (tmr),
      .tmr_set_valid       (tmr_set_valid),
      .tmr_set             (tmr_set),
      .tmr_set_ready       (tmr_set_ready),
      .rpt_valid           (rpt_valid),
      .rpt                 (rpt),
      .rpt_ready           (rpt_ready),
      .request_taken       (tx_valid && tx_ready && tx.kind == TXK_SYNC && !tx.cancel),
      .request_domain      (tx.domain),
      .request_ref_id      (tx.ref_id),
      .replace_valid       (tx_replace_valid),
      .replace_ports       (tx_replace_ports),
      .cnt_valid           (cnt_valid),
      .cnt                 (cnt),
      .cnt_ready           (cnt_ready),
      .sync_timeout        (sync_timeout),
      .irq_set             (irq_set),
      .job_start           (job_start),
      .job_start_data      (job_start_data),
      .job_stale           (job_stale),
      .free_found          (free_found),
      .free_job            (free_job),
      .domain_sending      (domain_sending),
      .domain_slot_sending (domain_slot_sending),
      .domain_stamping     (domain_stamping),
      .job_busy            (job_busy),
      .job_old             (job_old),
      .job_holds_relay     (job_holds_relay),
      .job_gen             (job_gen),
      .job_port            (job_port),
      .job_domain          (job_domain),
      .job_record_busy     (job_record_busy),
      .job_ingress_done    (job_ingress_done),
      .job_stamped         (job_stamped),
      .job_port_end        (job_port_end),
      .job_slot_sent       (job_slot_sent),
      .record_waiting      (record_waiting),
      .job_prepare         (job_prepare),
      .job_prepare_mask    (job_prepare_mask),
      .job_fup_done        (job_fup_done),
      .txq_valid           (txq_valid),
      .txq_head            (txq_head),
      .txq_pop             (txq_pop),
      .sync_offered        (sync_offered),
      .pd_state            (pd_state),
      .sync_state          (sync_state),
      .ingress_ok          (ingress_ok),
      .held_sequence       (held_sequence),
      .domain_reset        (domain_reset),
      .domain_advance      (domain_advance),
      .domain_clear        (domain_clear),
      .domain_gen          (domain_gen),
      .domain_relay_ok     (domain_relay_ok),
      .domain_stamped      (domain_stamped),
      .domain_origin       (domain_origin),
      .context_pair_granted(context_pair_granted),
      .context_ready       (context_ready),
      .context_paired      (context_paired),
      .context_idle        (context_idle),
      .context_domain      (context_domain),
      .context_gen         (context_gen),
      .loader_domain       (loader_domain),
      .loader_gen          (loader_gen),
      .context_sequence    (context_sequence),
      .context_origin      (context_origin),
      .context_tlv         (context_tlv),
      .pair_request        (pair_request),
      .pair_load           (pair_load),
      .pair_accept         (pair_accept),
      .pair_domain         (pair_domain),
      .pair_write_want     (pair_write_want),
      .pair_write_req      (pair_write_req),
      .pair_write_raised   (pair_write_raised),
      .ctx_ready           (ctx_ready)
  );

  wc_sync_jobs #(
      .alu_req_t   (alu_req_t),
      .alu_rsp_t   (alu_rsp_t),
      .lookup_req_t(lookup_req_t),
      .lookup_rsp_t(lookup_rsp_t),
      .ctx_req_t   (ctx_req_t),
      .ctx_rsp_t   (ctx_rsp_t),
      .NP          (NP),
      .ND          (ND)
  ) jobs (
      .clk                (clk),
      .rst_n              (rst_n),
      .regs               (regs),
      .job_start          (job_start),
      .job_start_data     (job_start_data),
      .job_stale          (job_stale),
      .pd_state           (pd_state),
      .sync_state         (sync_state),
      .ingress_ok         (ingress_ok),
      .gen                (domain_gen),
      .free_found         (free_found),
      .free_job           (free_job),
      .any_context_user   (any_context_user),
      .fup_job_active     (fup_job_active),
      .domain_sending     (domain_sending),
      .domain_slot_sending(domain_slot_sending),
      .domain_stamping    (domain_stamping),
      .wait_found         (wait_found),
      .wait_domain        (wait_domain),
      .wait_gen           (wait_gen),
      .job_busy           (job_busy),
      .job_old            (job_old),
      .job_holds_relay    (job_holds_relay),
      .job_gen            (job_gen),
      .job_port           (job_port),
      .job_domain         (job_domain),
      .job_record_busy    (job_record_busy),
      .job_ingress_done   (job_ingress_done),
      .job_stamped        (job_stamped),
      .job_port_end       (job_port_end),
      .job_slot_sent      (job_slot_sent),
      .record_waiting     (record_waiting),
      .job_prepare        (job_prepare),
      .job_prepare_mask   (job_prepare_mask),
      .job_fup_done       (job_fup_done),
      .servo_valid        (servo_valid),
      .terms_done         (terms_done),
      .terms_domain       (terms_domain),
      .terms_gen          (terms_gen),
      .base_write         (base_write),
      .base_final         (base_final),
      .base_wdata         (base_wdata),
      .rate_write         (rate_write),
      .rate_wdata         (rate_wdata),
      .context_ready      (context_ready),
      .context_idle       (context_idle),
      .context_domain     (context_domain),
      .context_gen        (context_gen),
      .context_rate_ok    (context_rate_ok),
      .context_base_ok    (context_base_ok),
      .context_ingress_ok (context_ingress_ok),
      .context_sequence   (context_sequence),
      .context_origin     (context_origin),
      .context_tlv        (context_tlv),
      .context_ingress    (context_ingress),
      .context_base       (context_base),
      .context_rate       (context_rate),
      .gm_self            (gm_self_vector),
      .pair_write_want    (pair_write_want),
      .pair_write_req     (pair_write_req),
      .pair_write_raised  (pair_write_raised),
      .loader_read_want   (context_read_want),
      .loader_read_addr   (context_read_addr),
      .loader_read_word   (context_read_word),
      .loader_read_grant  (context_read_grant),
      .loader_rsp_valid   (context_rsp_valid),
      .loader_rsp_word    (context_rsp_word),
      .txq_valid          (txq_valid),
      .txq_head           (txq_head),
      .txq_pop            (txq_pop),
      .alu_req_valid      (alu_req_valid),
      .alu_req            (alu_req),
      .alu_req_ready      (alu_req_ready),
      .alu_rsp_valid      (alu_rsp_valid),
      .alu_rsp            (alu_rsp),
      .os_alu_req_valid   (os_alu_req_valid),
      .os_alu_req         (os_alu_req),
      .os_alu_req_ready   (os_alu_req_ready),
      .os_alu_rsp_valid   (os_alu_rsp_valid),
      .os_alu_rsp         (os_alu_rsp),
      .lookup_valid       (lookup_valid),
      .lookup             (lookup),
      .lookup_ready       (lookup_ready),
      .lookup_rsp_valid   (lookup_rsp_valid),
      .lookup_rsp         (lookup_rsp),
      .ctx_valid          (ctx_valid),
      .ctx                (ctx),
      .ctx_ready          (ctx_ready),
      .ctx_rsp_valid      (ctx_rsp_valid),
      .ctx_rsp            (ctx_rsp),
      .tx_valid           (tx_valid),
      .tx                 (tx),
      .tx_ready           (tx_ready),
      .tx_retry           (tx_retry)
  );

  wc_sync_context #(
      .ND(ND)
  ) loaded (
      .clk               (clk),
      .rst_n             (rst_n),
      .gen               (domain_gen),
      .relay_ok          (domain_relay_ok),
      .stamped_any       (domain_stamped),
      .origin            (domain_origin),
      .anchor            (anchor),
      .domain_reset      (domain_reset),
      .domain_advance    (domain_advance),
      .domain_clear      (domain_clear),
      .held_sequence     (held_sequence),
      .users             (any_context_user),
      .wait_found        (wait_found),
      .wait_domain       (wait_domain),
      .wait_gen          (wait_gen),
      .fup_active        (fup_job_active),
      .pair_request      (pair_request),
      .pair_load         (pair_load),
      .pair_accept       (pair_accept),
      .pair_domain       (pair_domain),
      .pair_sequence     (rx.sequence_id),
      .pair_origin       (rx_body.origin),
      .pair_tlv          (rx_tlv),
      .pair_correction   (rx.correction),
      .pair_rate         (rx_body.rate_offset),
      .read_want         (context_read_want),
      .read_addr         (context_read_addr),
      .read_word         (context_read_word),
      .read_grant        (context_read_grant),
      .rsp_valid         (context_rsp_valid),
      .rsp_word          (context_rsp_word),
      .rsp_data          (ctx_rsp.rdata),
      .terms_done        (terms_done),
      .terms_domain      (terms_domain),
      .terms_gen         (terms_gen),
      .base_write        (base_write),
      .base_final        (base_final),
      .base_wdata        (base_wdata),
      .rate_write        (rate_write),
      .rate_wdata        (rate_wdata),
      .idle              (context_idle),
      .pair_granted      (context_pair_granted),
      .loader_domain     (loader_domain),
      .loader_gen        (loader_gen),
      .context_domain    (context_domain),
      .context_gen       (context_gen),
      .context_ready     (context_ready),
      .context_paired    (context_paired),
      .context_rate_ok   (context_rate_ok),
      .context_base_ok   (context_base_ok),
      .context_ingress_ok(context_ingress_ok),
      .context_sequence  (context_sequence),
      .context_origin    (context_origin),
      .context_ingress   (context_ingress),
      .context_base      (context_base),
      .context_rate      (context_rate),
      .context_tlv       (context_tlv)
  );


  // Servo sample of every paired Sync
  always_comb begin
    servo.domain = context_domain;
    servo.gm_origin = context_origin;
    servo.correction = context_base;
    servo.ingress = context_ingress;
    servo.rate_ratio = context_rate;
  end

  // Assertions
  // Waiver: only the one-step flag of the body is checked
  /* verilator lint_off UNUSEDSIGNAL */
  wc_tx_body_onestep_t tx_onestep_body;
  /* verilator lint_on UNUSEDSIGNAL */
  assign tx_onestep_body = wc_tx_body_onestep_t'(tx.body);

  assert property (@(posedge clk) disable iff (!rst_n) tx_valid && tx.kind == TXK_SYNC &&
      !tx.cancel && tx_onestep_body.one_step |-> tx.port_mask != '0);

`ifndef SYNTHESIS
  // At most one Follow_Up per port for each relayed Sync
  logic        fup_sent[NP][ND];
  logic [15:0] fup_ref [NP][ND];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < NP; p++) for (int d = 0; d < ND; d++) fup_sent[p][d] <= 1'b0;
    end else if (tx_valid && tx_ready && !tx_retry && tx.kind == TXK_FOLLOW_UP) begin
      for (int p = 0; p < NP; p++) begin
        if (tx.port_mask[p]) begin
          fup_sent[p][tx.domain] <= 1'b1;
          fup_ref[p][tx.domain]  <= tx.ref_id;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && tx_valid && tx_ready && !tx_retry && tx.kind == TXK_FOLLOW_UP) begin
      assert ($onehot(tx.port_mask));
      for (int p = 0; p < NP; p++) begin
        if (tx.port_mask[p]) begin
          assert (!(fup_sent[p][tx.domain] && fup_ref[p][tx.domain] == tx.ref_id))
          else $error("second Follow_Up for port %0d domain %0d", p, tx.domain);
        end
      end
    end
  end
`endif

  // Follow_Ups owed: the port jobs of a port and domain, each of which may
  // still request one, and a stamped record waiting for its pairing. A stale
  // job is counted too, since it may already offer its Follow_Up. A job of an
  // old relay counts as two. It may wait for its relay to be loaded while the
  // current relay's jobs run, so no later Sync of the port may leave before
  // its Follow_Up is requested, which keeps the requests in Sync order.
  always_comb begin
    for (int p = 0; p < NP; p++) begin
      for (int d = 0; d < ND; d++) begin
        logic [2:0] owed;
        owed = 3'(pd_state[p][d] == PD_STAMPED);
        for (int j = 0; j < JOBS; j++) begin
          if (job_busy[j] && job_holds_relay[j] && job_port[j] == PORT_W'(p) &&
              job_domain[j] == DOMAIN_W'(d)) begin
            owed = owed + (job_old[j] ? 3'd2 : 3'd1);
          end
        end
        fup_owed[p][d] = (owed >= 3'd2) ? 2'd2 : owed[1:0];
      end
    end
  end

endmodule
