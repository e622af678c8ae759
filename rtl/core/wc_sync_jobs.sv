// Job slots of the Sync relay and the transmit channel they share. Each slot
// runs one ALU chain. Their ALU, lookup and context requests go through
// wc_sync_arbiter, and the transmit channel here serves the queued Sync
// requests ahead of the Follow_Ups of the jobs. A Follow_Up that wc_msg hands
// back stays with its job, and the other jobs get the channel before it again.
// The job leaves the loaded context meanwhile, so other relays go on.
module wc_sync_jobs
  import wc_pkg::*;
  import wc_sync_pkg::*;
#(
    parameter type alu_req_t = wc_alu_req_t,
    parameter type alu_rsp_t = wc_alu_rsp_t,
    parameter type lookup_req_t = wc_pd_lookup_req_t,
    parameter type lookup_rsp_t = wc_pd_lookup_rsp_t,
    parameter type ctx_req_t = wc_ctx_req_t,
    parameter type ctx_rsp_t = wc_ctx_rsp_t,
    parameter int unsigned NP = 10,
    parameter int unsigned ND = 4
) (
    input logic     clk,
    // Waiver: rst_n also disables the assertions
    /* verilator lint_off SYNCASYNCNET */
    input logic     rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input wc_regs_t regs,

    // Job starts and state
    input  logic                                          job_start          [JOBS],
    input  wc_sync_job_start_t                            job_start_data,
    input  logic                                          job_stale          [JOBS],
    input  wc_sync_pd_state_e                             pd_state           [  NP][ND],
    input  wc_sync_state_e                                sync_state         [  ND],
    input  logic                                          ingress_ok         [  ND],
    input  logic               [       ND-1:0][GEN_W-1:0] gen,
    output logic                                          free_found,
    output logic               [    JOB_W-1:0]            free_job,
    output logic                                          any_context_user,
    output logic                                          fup_job_active,
    output logic               [       ND-1:0]            domain_sending,
    output logic               [       ND-1:0]            domain_slot_sending,
    output logic               [       ND-1:0]            domain_stamping,
    output logic                                          wait_found,
    output logic               [     DOMAIN_W-1:0]        wait_domain,
    output logic               [        GEN_W-1:0]        wait_gen,
    output logic                                          job_busy           [JOBS],
    output logic                                          job_old            [JOBS],
    output logic                                          job_holds_relay    [JOBS],
    output logic               [    GEN_W-1:0]            job_gen            [JOBS],
    output logic               [   PORT_W-1:0]            job_port           [JOBS],
    output logic               [ DOMAIN_W-1:0]            job_domain         [JOBS],
    output logic                                          job_record_busy    [JOBS],
    output logic                                          job_ingress_done   [JOBS],
    output logic                                          job_stamped        [JOBS],
    output logic                                          job_port_end       [JOBS],
    output logic                                          job_slot_sent      [JOBS],
    output logic                                          job_prepare        [JOBS],
    output logic               [MAX_PORTS-1:0]            job_prepare_mask   [JOBS],
    output logic                                          job_fup_done       [JOBS],
    output logic                                          record_waiting     [  NP][ND],
    output logic                                          servo_valid,

    // Follow_Up terms of the loaded domain
    output logic                    terms_done,
    output logic     [DOMAIN_W-1:0] terms_domain,
    output logic     [   GEN_W-1:0] terms_gen,
    output logic                    base_write,
    output logic                    base_final,
    output wc_dur_t                 base_wdata,
    output logic                    rate_write,
    output wc_rate_t                rate_wdata,

    // Loaded context
    input logic                    context_ready,
    input logic                    context_idle,
    input logic     [DOMAIN_W-1:0] context_domain,
    input logic     [   GEN_W-1:0] context_gen,
    input logic                    context_rate_ok,
    input logic                    context_base_ok,
    input logic                    context_ingress_ok,
    input logic     [        15:0] context_sequence,
    input wc_ts80_t                context_origin,
    input logic     [W0_TLV_W-1:0] context_tlv,
    input wc_time_t                context_ingress,
    input wc_dur_t                 context_base,
    input wc_rate_t                context_rate,

    input logic gm_self[ND],

    // Pairing write and loader reads
    input  logic                      pair_write_want,
    input  ctx_req_t                  pair_write_req,
    output logic                      pair_write_raised,
    input  logic                      loader_read_want,
    input  logic     [CTX_ADDR_W-1:0] loader_read_addr,
    input  logic     [           1:0] loader_read_word,
    output logic                      loader_read_grant,
    output logic                      loader_rsp_valid,
    output logic     [           1:0] loader_rsp_word,

    // Queued Sync requests and withdrawals
    input  logic              txq_valid,
    input  wc_sync_tx_entry_t txq_head,
    output logic              txq_pop,

    output logic     alu_req_valid,
    output alu_req_t alu_req,
    input  logic     alu_req_ready,
    input  logic     alu_rsp_valid,
    input  alu_rsp_t alu_rsp,

    output logic     os_alu_req_valid,
    output alu_req_t os_alu_req,
    input  logic     os_alu_req_ready,
    input  logic     os_alu_rsp_valid,
    input  alu_rsp_t os_alu_rsp,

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

    output logic       tx_valid,
    output wc_tx_req_t tx,
    input  logic       tx_ready,
    input  logic       tx_retry
);

  localparam int unsigned TX_SOURCES = JOBS + 1;
  localparam int unsigned TX_SOURCE_W = $clog2(TX_SOURCES);

  logic                                job_owner        [JOBS];
  wc_sync_job_kind_e                   job_kind         [JOBS];
  logic                                job_live         [JOBS];
  logic                                job_uses_context [JOBS];
  logic                                job_sending      [JOBS];
  logic                                job_context_ok   [JOBS];
  logic                                job_alu_want     [JOBS];
  logic                                job_alu_onestep  [JOBS];
  alu_rsp_t                            job_alu_rsp      [JOBS];
  logic                                job_tx_one_step  [JOBS];
  logic                                job_tx_origin    [JOBS];
  wc_rate_t                            job_tx_rate      [JOBS];
  logic                                job_context_wait [JOBS];
  logic                                job_handed_back  [JOBS];
  wc_ts80_t                            job_tx_time      [JOBS];
  wc_tx_body_onestep_t                 job_tx_slot      [JOBS];
  alu_req_t                            job_alu_req      [JOBS];
  logic                                job_alu_grant    [JOBS];
  logic                                job_alu_rsp_valid[JOBS];
  logic                                job_ctx_want     [JOBS];
  ctx_req_t                            job_ctx_req      [JOBS];
  logic                                job_ctx_grant    [JOBS];
  logic                                job_ctx_rsp_valid[JOBS];
  logic                                job_lookup_want  [JOBS];
  logic                                job_lookup_grant [JOBS];
  logic                                job_lookup_rsp   [JOBS];
  logic                                job_tx_want      [JOBS];
  wc_dur_t                             job_tx_correction[JOBS];
  logic                [         15:0] job_tx_sequence  [JOBS];
  logic                                job_tx_grant     [JOBS];
  logic                                job_record_access[JOBS];
  logic                                job_ctx_held     [JOBS];
  logic                                job_base_write   [JOBS];
  logic                                job_base_final   [JOBS];
  logic                                job_rate_ok      [JOBS];
  logic                                job_base_ok      [JOBS];
  wc_dur_t                             job_base_wdata   [JOBS];
  logic                                job_rate_write   [JOBS];
  wc_rate_t                            job_rate_wdata   [JOBS];
  logic                                job_servo        [JOBS];
  logic                [MAX_PORTS-1:0] job_slot_mask    [JOBS];
  logic                [MAX_PORTS-1:0] job_tx_mask      [JOBS];
  logic                                job_tx_shown     [JOBS];

  // Free slot and slot views
  always_comb begin
    free_found = 1'b0;
    free_job = '0;
    any_context_user = 1'b0;
    fup_job_active = 1'b0;
    domain_sending = '0;
    domain_slot_sending = '0;
    domain_stamping = '0;
    wait_found = 1'b0;
    wait_domain = '0;
    wait_gen = '0;
    for (int j = JOBS - 1; j >= 0; j--) begin
      if (!job_busy[j]) begin
        free_found = 1'b1;
        free_job   = JOB_W'(j);
      end
      if (job_busy[j] && job_uses_context[j]) any_context_user = 1'b1;
      if (job_busy[j] && job_kind[j] == JOB_FUP) fup_job_active = 1'b1;
      if (job_sending[j]) domain_sending[job_domain[j]] = 1'b1;
      if (job_sending[j] && job_tx_one_step[j]) domain_slot_sending[job_domain[j]] = 1'b1;

      // Jobs of the current relay that write or are about to read a record
      // hold off the next Sync
      if (job_record_access[j] && !job_stale[j] && !job_old[j]) begin
        domain_stamping[job_domain[j]] = 1'b1;
      end

      // A job that waits for its relay to be loaded, the lowest slot first
      if (job_context_wait[j] && !job_stale[j]) begin
        wait_found  = 1'b1;
        wait_domain = job_domain[j];
        wait_gen    = job_gen[j];
      end
    end
  end

  // Jobs that hold a relay record of their port, when not stale. A job of an
  // old relay holds no record, since its port's record belongs to the current
  // relay.
  always_comb begin
    for (int j = 0; j < JOBS; j++) begin
      job_old[j] = job_gen[j] != gen[job_domain[j]];
      job_holds_relay[j] = job_kind[j] inside {JOB_PORT, JOB_RECORD} && !job_tx_one_step[j];
      job_owner[j] = job_busy[j] && !job_stale[j] && job_holds_relay[j] && !job_old[j];
    end
  end

  // A busy record that no port job holds waits for the prepare of its domain.
  // We tell the two apart by the jobs, not by ONE_STEP_ENABLE, which software
  // may change while the relay runs.
  always_comb begin
    for (int p = 0; p < NP; p++) begin
      for (int d = 0; d < ND; d++) begin
        record_waiting[p][d] = pd_state[p][d] == PD_BUSY;
        for (int j = 0; j < JOBS; j++) begin
          if (job_owner[j] && job_port[j] == PORT_W'(p) && job_domain[j] == DOMAIN_W'(d)) begin
            record_waiting[p][d] = 1'b0;
          end
        end
      end
    end
  end

  // Job liveness against the current domain state. A prepare holds no record
  // of its own, and the ports it serves are those still waiting for it.
  always_comb begin
    for (int j = 0; j < JOBS; j++) begin
      job_record_busy[j] = 1'b0;
      job_slot_mask[j]   = '0;
      for (int p = 0; p < NP; p++) begin
        if (job_port[j] == PORT_W'(p) && (pd_state[p][job_domain[j]] == PD_BUSY || job_old[j]) &&
            !job_tx_one_step[j]) begin
          job_record_busy[j] = 1'b1;
        end
        job_slot_mask[j][p] = record_waiting[p][job_domain[j]];
      end
    end
  end

  always_comb begin
    for (int j = 0; j < JOBS; j++) begin
      job_live[j] = !job_stale[j];
      unique case (job_kind[j])
        JOB_PORT, JOB_RECORD:
        job_live[j] = job_live[j] && (job_record_busy[j] || job_tx_one_step[j]) &&
            (!job_tx_origin[j] || gm_self[job_domain[j]]);
        JOB_FUP: job_live[j] = job_live[j] && sync_state[job_domain[j]] == SS_PAIRED;
        default: ;
      endcase
      job_context_ok[j] = context_ready && context_idle &&
          context_domain == job_domain[j] && context_gen == job_gen[j];
      job_rate_ok[j] = context_rate_ok && context_domain == job_domain[j] &&
          context_gen == job_gen[j];
      job_base_ok[j] = context_base_ok && context_domain == job_domain[j] &&
          context_gen == job_gen[j];
    end
  end

  // ALU response routing; a one-step prepare runs on the one-step channel
  always_comb begin
    for (int j = 0; j < JOBS; j++) begin
      job_alu_rsp_valid[j] = (alu_rsp_valid && alu_rsp.tag[3:0] == 4'(j)) ||
          (os_alu_rsp_valid && os_alu_rsp.tag[3:0] == 4'(j));
      job_alu_rsp[j] = job_alu_onestep[j] ? os_alu_rsp : alu_rsp;
    end
  end

  for (genvar j = 0; j < JOBS; j++) begin : g_job
    wc_sync_job #(
        .alu_req_t   (alu_req_t),
        .alu_rsp_t   (alu_rsp_t),
        .ctx_req_t   (ctx_req_t),
        .ctx_rsp_t   (ctx_rsp_t),
        .lookup_rsp_t(lookup_rsp_t),
        .INDEX       (j)
    ) job (
        .clk               (clk),
        .rst_n             (rst_n),
        .regs              (regs),
        .start_valid       (job_start[j]),
        .start             (job_start_data),
        .busy              (job_busy[j]),
        .kind              (job_kind[j]),
        .port              (job_port[j]),
        .domain            (job_domain[j]),
        .gen               (job_gen[j]),
        .old               (job_old[j]),
        .record_access     (job_record_access[j]),
        .context_wait      (job_context_wait[j]),
        .live              (job_live[j]),
        .stale             (job_stale[j]),
        .uses_context      (job_uses_context[j]),
        .sending           (job_sending[j]),
        .context_ok        (job_context_ok[j]),
        .context_rate_ok   (job_rate_ok[j]),
        .context_base_ok   (job_base_ok[j]),
        .context_ingress_ok(context_ingress_ok),
        .context_ingress   (context_ingress),
        .context_base      (context_base),
        .context_rate      (context_rate),
        .context_origin    (context_origin),
        .context_sequence  (context_sequence),
        .origin_word_ok    (ingress_ok[job_domain[j]] || job_old[j]),
        .slot_mask         (job_slot_mask[j]),
        .alu_want          (job_alu_want[j]),
        .alu_onestep       (job_alu_onestep[j]),
        .alu_req           (job_alu_req[j]),
        .alu_grant         (job_alu_grant[j]),
        .alu_rsp_valid     (job_alu_rsp_valid[j]),
        .alu_rsp           (job_alu_rsp[j]),
        .ctx_want          (job_ctx_want[j]),
        .ctx_req           (job_ctx_req[j]),
        .ctx_grant         (job_ctx_grant[j]),
        .ctx_held          (job_ctx_held[j]),
        .ctx_rsp_valid     (job_ctx_rsp_valid[j]),
        .ctx_rsp           (ctx_rsp),
        .lookup_want       (job_lookup_want[j]),
        .lookup_grant      (job_lookup_grant[j]),
        .lookup_rsp_valid  (job_lookup_rsp[j]),
        .lookup_rsp        (lookup_rsp),
        .tx_want           (job_tx_want[j]),
        .tx_correction     (job_tx_correction[j]),
        .tx_sequence_id    (job_tx_sequence[j]),
        .tx_one_step       (job_tx_one_step[j]),
        .tx_origin         (job_tx_origin[j]),
        .tx_origin_time    (job_tx_time[j]),
        .tx_rate           (job_tx_rate[j]),
        .tx_slot           (job_tx_slot[j]),
        .tx_port_mask      (job_tx_mask[j]),
        .tx_grant          (job_tx_grant[j]),
        .tx_shown          (job_tx_shown[j]),
        .tx_handed_back    (job_handed_back[j]),
        .context_base_write(job_base_write[j]),
        .context_base_final(job_base_final[j]),
        .context_base_wdata(job_base_wdata[j]),
        .context_rate_write(job_rate_write[j]),
        .context_rate_wdata(job_rate_wdata[j]),
        .ingress_done      (job_ingress_done[j]),
        .stamped           (job_stamped[j]),
        .port_end          (job_port_end[j]),
        .slot_sent         (job_slot_sent[j]),
        .fup_done          (job_fup_done[j]),
        .servo_valid       (job_servo[j])
    );
  end

  wc_sync_arbiter #(
      .alu_req_t   (alu_req_t),
      .lookup_req_t(lookup_req_t),
      .ctx_req_t   (ctx_req_t)
  ) arbiter (
      .clk              (clk),
      .rst_n            (rst_n),
      .job_busy         (job_busy),
      .job_kind         (job_kind),
      .job_port         (job_port),
      .job_alu_want     (job_alu_want),
      .job_alu_onestep  (job_alu_onestep),
      .job_alu_req      (job_alu_req),
      .job_alu_grant    (job_alu_grant),
      .job_lookup_want  (job_lookup_want),
      .job_lookup_grant (job_lookup_grant),
      .job_lookup_rsp   (job_lookup_rsp),
      .job_ctx_want     (job_ctx_want),
      .job_ctx_req      (job_ctx_req),
      .job_ctx_grant    (job_ctx_grant),
      .job_ctx_held     (job_ctx_held),
      .job_ctx_rsp_valid(job_ctx_rsp_valid),
      .pair_write_want  (pair_write_want),
      .pair_write_req   (pair_write_req),
      .pair_write_raised(pair_write_raised),
      .loader_read_want (loader_read_want),
      .loader_read_addr (loader_read_addr),
      .loader_read_word (loader_read_word),
      .loader_read_grant(loader_read_grant),
      .loader_rsp_valid (loader_rsp_valid),
      .loader_rsp_word  (loader_rsp_word),
      .alu_req_valid    (alu_req_valid),
      .alu_req          (alu_req),
      .alu_req_ready    (alu_req_ready),
      .os_alu_req_valid (os_alu_req_valid),
      .os_alu_req       (os_alu_req),
      .os_alu_req_ready (os_alu_req_ready),
      .lookup_valid     (lookup_valid),
      .lookup           (lookup),
      .lookup_ready     (lookup_ready),
      .lookup_rsp_valid (lookup_rsp_valid),
      .ctx_valid        (ctx_valid),
      .ctx              (ctx),
      .ctx_ready        (ctx_ready),
      .ctx_rsp_valid    (ctx_rsp_valid)
  );

  // Follow_Up terms and servo sample
  always_comb begin
    terms_done = 1'b0;
    terms_domain = '0;
    terms_gen = '0;
    base_write = 1'b0;
    base_final = 1'b0;
    base_wdata = '0;
    rate_write = 1'b0;
    rate_wdata = '0;
    servo_valid = 1'b0;
    for (int j = 0; j < JOBS; j++) begin
      if (job_fup_done[j] && !job_stale[j] && sync_state[job_domain[j]] == SS_PAIRED) begin
        terms_done = 1'b1;
        terms_domain = job_domain[j];
        terms_gen = job_gen[j];
      end
      if (job_base_final[j]) base_final = 1'b1;
      if (job_base_write[j]) begin
        base_write = 1'b1;
        base_wdata = job_base_wdata[j];
      end
      if (job_rate_write[j]) begin
        rate_write = 1'b1;
        rate_wdata = job_rate_wdata[j];
      end
      if (job_servo[j]) servo_valid = 1'b1;
    end
  end

  // Transmit arbitration: queued Syncs and cancels, then Follow_Ups from the
  // turn on, which moves past a job whose request was handed back
  logic                                  tx_locked;
  logic                [      JOB_W-1:0] tx_turn;
  logic                [TX_SOURCE_W-1:0] tx_locked_source;
  logic                [TX_SOURCE_W-1:0] tx_source;
  logic                [      JOB_W-1:0] tx_job;
  wc_tx_body_fup_t                       fup_body;
  logic                [     PORT_W-1:0] tx_port;
  logic                                  tx_one_step;
  logic                                  tx_origin;
  wc_ts80_t                              tx_time;
  wc_rate_t                              tx_rate;
  wc_tx_body_onestep_t                   tx_slot;
  logic                [  MAX_PORTS-1:0] tx_slot_mask;
  logic                [   DOMAIN_W-1:0] tx_domain;

  always_comb begin
    tx_valid  = 1'b0;
    tx_source = '0;
    if (tx_locked) begin
      tx_valid  = 1'b1;
      tx_source = tx_locked_source;
    end else if (txq_valid) begin
      tx_valid = 1'b1;
    end else begin
      for (int j = JOBS - 1; j >= 0; j--) begin
        if (job_tx_want[j]) begin
          tx_valid  = 1'b1;
          tx_source = TX_SOURCE_W'(j + 1);
        end
      end
      for (int j = JOBS - 1; j >= 0; j--) begin
        if (job_tx_want[j] && JOB_W'(j) >= tx_turn) tx_source = TX_SOURCE_W'(j + 1);
      end
    end
    tx_job = JOB_W'(tx_source - TX_SOURCE_W'(1));

    tx_port = job_port[0];
    tx_domain = job_domain[0];
    tx_one_step = job_tx_one_step[0];
    tx_origin = job_tx_origin[0];
    tx_time = job_tx_time[0];
    tx_rate = job_tx_rate[0];
    tx_slot = job_tx_slot[0];
    tx_slot_mask = job_tx_mask[0];
    fup_body.correction = job_tx_correction[0];
    fup_body.sequence_id = job_tx_sequence[0];
    for (int j = 1; j < JOBS; j++) begin
      if (tx_job == JOB_W'(j)) begin
        tx_port = job_port[j];
        tx_domain = job_domain[j];
        tx_one_step = job_tx_one_step[j];
        tx_origin = job_tx_origin[j];
        tx_time = job_tx_time[j];
        tx_rate = job_tx_rate[j];
        tx_slot = job_tx_slot[j];
        tx_slot_mask = job_tx_mask[j];
        fup_body.correction = job_tx_correction[j];
        fup_body.sequence_id = job_tx_sequence[j];
      end
    end
    fup_body.tlv = context_tlv;
    fup_body.origin = context_origin;
    fup_body.rate_offset = context_rate;

    tx = '0;
    if (tx_source == '0) begin
      tx.port_mask = txq_head.port_mask;
      tx.domain = txq_head.domain;
      tx.kind = TXK_SYNC;
      tx.cancel = txq_head.cancel;
      tx.ref_id = txq_head.ref_id;
    end else begin
      tx.port_mask = MAX_PORTS'(1) << tx_port;
      tx.domain = tx_domain;
      tx.kind = TXK_FOLLOW_UP;

      // The loaded context does not change while a job that offers a request
      // uses it, so the ref_id comes from there and not from the domain state
      tx.ref_id = context_sequence;

      // Originated Follow_Up: the domain time at egress, and the domain clock's
      // rate over LocalClock as the job took it from the loaded context
      if (tx_origin) begin
        fup_body.tlv = '0;
        fup_body.origin = tx_time;
        fup_body.rate_offset = tx_rate;
      end
      tx.body = TX_BODY_W'(fup_body);

      // One-step Sync of every port that waits for the prepare
      if (tx_one_step) begin
        tx.port_mask = tx_slot_mask;
        tx.kind = TXK_SYNC;
        tx.body = TX_BODY_W'(tx_slot);
      end
    end
  end

  always_comb begin
    txq_pop = tx_valid && tx_ready && tx_source == '0;
    for (int j = 0; j < JOBS; j++) begin
      job_tx_shown[j] = tx_valid && tx_source == TX_SOURCE_W'(j + 1);
      job_tx_grant[j] = job_tx_shown[j] && tx_ready && !tx_retry;
      job_handed_back[j] = job_tx_shown[j] && tx_ready && tx_retry;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_locked        <= 1'b0;
      tx_locked_source <= '0;
    end else begin
      tx_locked        <= tx_valid && !tx_ready;
      tx_locked_source <= tx_source;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) tx_turn <= '0;
    else if (tx_valid && tx_retry) tx_turn <= (32'(tx_job) == JOBS - 1) ? '0 : tx_job + 1'b1;
  end

  // Assertions
  assert property (@(posedge clk) disable iff (!rst_n) tx_valid && !tx_ready |=> tx_valid && $stable(
      tx
  ));
  assert property (@(posedge clk) disable iff (!rst_n) tx_retry |-> tx_valid && tx_ready &&
      tx.kind == TXK_FOLLOW_UP && tx_source != '0);
  assert property (@(posedge clk) disable iff (!rst_n) lookup_rsp_valid |-> fup_job_active);
  logic [JOBS-1:0] prepare_busy;

  always_comb begin
    for (int j = 0; j < JOBS; j++) begin
      prepare_busy[j] = job_busy[j] && job_tx_one_step[j];
      job_prepare[j] = prepare_busy[j];
      job_prepare_mask[j] = job_tx_mask[j];
    end
  end

  // One prepare at a time, because a prepare holds the loaded context
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(prepare_busy));
  for (genvar j = 0; j < JOBS; j++) begin : g_job_sva
    assert property (@(posedge clk) disable iff (!rst_n) job_ctx_grant[j] && job_stale[j] &&
        job_kind[j] inside {JOB_INGRESS, JOB_PORT} |-> job_ctx_held[j]);
  end

endmodule
