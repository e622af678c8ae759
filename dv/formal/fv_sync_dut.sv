// wc_sync in the small build, with views of its state for the proofs
module fv_sync_dut
  import wc_pkg::*;
#(
    localparam wc_cfg_t CFG = WC_CFG_SMALL,
    localparam int unsigned NP = CFG.num_ports,
    localparam int unsigned ND = CFG.num_domains,
    localparam int unsigned JOBS = 3,
    localparam int unsigned GEN_W = RELAY_BANK_W
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  wc_regs_t                         regs,
    input  logic              [      NP-1:0] port_up,
    input  wc_role_vec_t                     port_role,
    input  logic              [      NP-1:0] as_capable,
    input  logic                             rx_valid,
    input  wc_rx_msg_t                       rx,
    output logic                             rx_ready,
    input  logic                             tmr_valid,
    input  wc_tmr_evt_t                      tmr,
    output logic                             tmr_set_valid,
    output wc_tmr_evt_t                      tmr_set,
    input  logic                             tmr_set_ready,
    output logic                             tx_valid,
    output wc_tx_req_t                       tx,
    input  logic                             tx_ready,
    input  logic                             rpt_valid,
    input  wc_tx_rpt_t                       rpt,
    output logic                             rpt_ready,
    output logic                             alu_req_valid,
    output wc_alu_req_t                      alu_req,
    input  logic                             alu_req_ready,
    input  logic                             alu_rsp_valid,
    input  wc_alu_rsp_t                      alu_rsp,
    output logic                             lookup_valid,
    output wc_pd_lookup_req_t                lookup,
    input  logic                             lookup_ready,
    input  logic                             lookup_rsp_valid,
    input  wc_pd_lookup_rsp_t                lookup_rsp,
    output logic                             ctx_valid,
    output wc_ctx_req_t                      ctx,
    input  logic                             ctx_ready,
    input  logic                             ctx_rsp_valid,
    input  wc_ctx_rsp_t                      ctx_rsp,
    output logic                             servo_valid,
    output wc_servo_sample_t                 servo,
    input  logic              [      ND-1:0] gm_change,
    output logic                             cnt_valid,
    output wc_cnt_evt_t                      cnt,
    input  logic                             cnt_ready,
    output logic              [ NUM_IRQ-1:0] irq_set,
    output logic                             timeout_taken,
    output logic              [DOMAIN_W-1:0] timeout_domain,
    output logic                             relay_start,
    output logic              [DOMAIN_W-1:0] relay_domain,

    // Internal state for the proof lemmas
    output logic [    JOBS-1:0][         5:0]      job_state,
    output logic [    JOBS-1:0][         1:0]      job_kind,
    output logic [    JOBS-1:0][  PORT_W-1:0]      job_port,
    output logic [    JOBS-1:0][DOMAIN_W-1:0]      job_domain,
    output logic [    JOBS-1:0][        15:0]      job_sequence,
    output logic [    JOBS-1:0]                    job_stale,
    output logic [    JOBS-1:0][   GEN_W-1:0]      job_gen,
    output logic [    JOBS-1:0]                    job_one_step,
    output logic [    JOBS-1:0]                    job_origin,
    output logic [      ND-1:0]                    origin_pending,
    output logic [      ND-1:0]                    slave_valid,
    output logic [      ND-1:0][   GEN_W-1:0]      gen,
    output logic [      ND-1:0][        15:0]      held_sequence,
    output logic [      ND-1:0][         1:0]      sync_state,
    output logic [      NP-1:0][      ND-1:0][1:0] pd_state,
    output logic                                   tx_locked,
    output logic [         1:0]                    tx_locked_source,
    output logic                                   txq_valid,
    output logic [         2:0]                    dest_count,
    output logic [         1:0]                    dest_kind,
    output logic [         1:0]                    dest_job,
    output logic                                   ctx_locked,
    output logic [         2:0]                    ctx_locked_source,
    output logic                                   alu_locked,
    output logic [         1:0]                    alu_locked_job,
    output logic [DOMAIN_W-1:0]                    context_domain,
    output logic [DOMAIN_W-1:0]                    pair_domain,
    output logic [DOMAIN_W-1:0]                    loader_domain,
    output logic [        15:0]                    context_sequence,
    output logic                                   context_ready,
    output logic                                   context_idle,
    output logic                                   context_ingress_ok,
    output logic [   GEN_W-1:0]                    context_gen,
    output logic [         2:0]                    loader_state,
    output logic [   GEN_W-1:0]                    loader_gen,
    output logic [         1:0]                    loader_got,
    output logic [      NP-1:0][      ND-1:0]      old_valid,
    output logic [      NP-1:0][      ND-1:0][GEN_W-1:0] old_bank,
    output logic [      NP-1:0][      ND-1:0][15:0] old_sequence,
    output logic [      ND-1:0]                    relay_ok,
    output logic [         1:0]                    dest_read_ptr,
    output logic [         1:0]                    dest_write_ptr,
    output logic [         1:0]                    txq_count,
    output logic                                   txq_read_ptr,
    output logic                                   txq_write_ptr,
    output logic [         2:0]                    sequencer
);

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
      // The proofs take every Follow_Up offered with tx_ready as sent
      .tx_retry        (1'b0),
      // and no Sync request replaces a pending Sync in wc_msg
      .tx_replace_valid(1'b0),
      .tx_replace_ports('0),
      .rpt_valid       (rpt_valid),
      .rpt             (rpt),
      .rpt_ready       (rpt_ready),
      .alu_req_valid   (alu_req_valid),
      .alu_req         (alu_req),
      .alu_req_ready   (alu_req_ready),
      .alu_rsp_valid   (alu_rsp_valid),
      .alu_rsp         (alu_rsp),
      // No port sends one-step: the harness's register image is zero
      .os_alu_req_valid(),
      .os_alu_req      (),
      .os_alu_req_ready(1'b0),
      .os_alu_rsp_valid(1'b0),
      .os_alu_rsp      ('0),
      .count           ('0),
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
      .sync_timeout    (),
      .gm_self         ('0),
      .anchor          ('{default: '0}),
      .anchor_valid    ('{default: 1'b0}),
      .cnt_valid       (cnt_valid),
      .cnt             (cnt),
      .cnt_ready       (cnt_ready),
      .irq_set         (irq_set)
  );

  // Sequencer acts on a Sync receipt timeout
  assign timeout_taken  = dut.control.action == wc_sync_pkg::ACT_SYNC_TIMEOUT;
  assign timeout_domain = dut.control.action_domain;

  // gm_self is low, so the harness never originates
  assign origin_pending = dut.control.origin_pending;
  for (genvar d = 0; d < ND; d++) begin : g_slave_valid
    assign slave_valid[d] = dut.control.slave_valid[d];
  end

  // Sequencer starts a relay
  assign relay_start  = dut.control.action == wc_sync_pkg::ACT_SYNC;
  assign relay_domain = dut.control.action_domain;

  // Job slots
  for (genvar j = 0; j < JOBS; j++) begin : g_job
    assign job_state[j] = dut.jobs.g_job[j].job.state;
    assign job_kind[j] = dut.jobs.g_job[j].job.kind;
    assign job_port[j] = dut.jobs.g_job[j].job.port;
    assign job_domain[j] = dut.jobs.g_job[j].job.domain;
    assign job_sequence[j] = dut.jobs.g_job[j].job.sequence_id;
    assign job_stale[j] = dut.job_stale[j];
    assign job_gen[j] = dut.jobs.g_job[j].job.gen;
    assign job_one_step[j] = dut.jobs.g_job[j].job.one_step;
    assign job_origin[j] = dut.jobs.g_job[j].job.origin;
  end

  // Domain state
  for (genvar d = 0; d < ND; d++) begin : g_state
    assign gen[d] = dut.control.gen[d];
    assign held_sequence[d] = dut.held_sequence[d];
    assign sync_state[d] = dut.sync_state[d];
  end

  // Relay records and old-relay entries
  for (genvar p = 0; p < NP; p++) begin : g_port
    for (genvar d = 0; d < ND; d++) begin : g_domain
      assign pd_state[p][d] = dut.pd_state[p][d];
      assign old_valid[p][d] = dut.control.domains.old_valid[p][d];
      assign old_bank[p][d] = dut.control.domains.old_bank[p][d];
      assign old_sequence[p][d] = dut.control.domains.old_sequence[p][d];
    end
  end

  // Arbiters, queues and the loaded context
  assign tx_locked = dut.jobs.tx_locked;
  assign tx_locked_source = dut.jobs.tx_locked_source;
  assign txq_valid = dut.txq_valid;
  assign dest_count = dut.jobs.arbiter.dest_queue.count;
  assign dest_kind = dut.jobs.arbiter.dest_head.kind;
  assign dest_job = dut.jobs.arbiter.dest_head.job;
  assign ctx_locked = dut.jobs.arbiter.ctx_locked;
  assign ctx_locked_source = dut.jobs.arbiter.ctx_locked_source;
  assign alu_locked = dut.jobs.arbiter.alu_locked;
  assign alu_locked_job = dut.jobs.arbiter.alu_locked_job;
  assign context_domain = dut.context_domain;
  assign pair_domain = dut.pair_domain;
  assign loader_domain = dut.loaded.loader_domain;
  assign context_sequence = dut.context_sequence;
  assign context_ready = dut.context_ready;
  assign context_idle = dut.context_idle;
  assign context_ingress_ok = dut.context_ingress_ok;
  assign context_gen = dut.context_gen;
  assign loader_state = dut.loaded.loader;
  assign loader_gen = dut.loaded.loader_gen;
  assign loader_got = dut.loaded.loader_got;
  for (genvar d = 0; d < ND; d++) begin : g_relay
    assign relay_ok[d] = dut.control.relay_ok[d];
  end
  assign dest_read_ptr = dut.jobs.arbiter.dest_queue.read_ptr;
  assign dest_write_ptr = dut.jobs.arbiter.dest_queue.write_ptr;
  assign txq_count = dut.control.tx_queue.count;
  assign txq_read_ptr = dut.control.tx_queue.read_ptr;
  assign txq_write_ptr = dut.control.tx_queue.write_ptr;
  assign sequencer = dut.control.sequencer;

endmodule
