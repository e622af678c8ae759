// Message engine: transmit requests become pending flags with their data in the
// context RAM, the scheduler and builder turn them into frames in the transmit
// frame buffer, and each port streams its frames to the MAC. Records wait for
// the shim's report and the MAC's completion of each frame, and route reports to
// their owners. The same context RAM holds the interval timers and receipt
// timeouts, swept against LocalClock.
module wc_msg
  import wc_pkg::*;
  import wc_msg_pkg::*;
#(
    parameter wc_cfg_t CFG = WC_CFG_PRODUCT,
    parameter type tx_req_t = wc_tx_req_t,
    parameter type rpt_t = wc_tx_rpt_t,
    parameter type stamp_t = wc_tx_stamp_t,
    parameter type tmr_t = wc_tmr_evt_t,
    parameter type ctx_req_t = wc_ctx_req_t,
    parameter type ctx_rsp_t = wc_ctx_rsp_t,
    parameter type pdcfg_req_t = wc_pdcfg_req_t,
    parameter type pdcfg_rsp_t = wc_pdcfg_rsp_t,
    parameter type cnt_evt_t = wc_cnt_evt_t,
    parameter type slot_t = wc_onestep_slot_t,
    localparam int unsigned NP = CFG.num_ports,
    localparam int unsigned ND = CFG.num_domains
) (
    input logic         clk,
    // Waiver: rst_n also disables the assertions
    /* verilator lint_off SYNCASYNCNET */
    input logic         rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input wc_regs_t     regs,
    input logic         port_up  [NP],
    // Waiver: roles of the ports beyond NP are not used
    /* verilator lint_off UNUSEDSIGNAL */
    input wc_role_vec_t port_role,
    /* verilator lint_on UNUSEDSIGNAL */
    input wc_time_t     now,

    input  logic    sync_tx_valid,
    input  tx_req_t sync_tx,
    output logic    sync_tx_ready,
    output logic    sync_tx_retry,
    output logic    sync_replace_valid,
    output logic [NP-1:0] sync_replace_ports,
    // Follow_Ups that wc_sync still owes each port and domain, saturating at 2
    input  logic [NP-1:0][ND-1:0][1:0] fup_owed,
    input  logic    pdelay_tx_valid,
    input  tx_req_t pdelay_tx,
    output logic    pdelay_tx_ready,
    input  logic    bmca_tx_valid,
    input  tx_req_t bmca_tx,
    output logic    bmca_tx_ready,
    output logic    bmca_tx_retry,
    output logic    bmca_tx_room   [NP],
    input  logic    bmca_tx_hold   [ND],

    output logic tmr_valid,
    output tmr_t tmr,
    input  logic sync_tmr_set_valid,
    input  tmr_t sync_tmr_set,
    output logic sync_tmr_set_ready,
    input  logic bmca_tmr_set_valid,
    input  tmr_t bmca_tmr_set,
    output logic bmca_tmr_set_ready,

    input  logic     ctx_valid,
    input  ctx_req_t ctx,
    output logic     ctx_ready,
    output logic     ctx_rsp_valid,
    output ctx_rsp_t ctx_rsp,

    output rpt_t rpt,
    output logic sync_rpt_valid,
    input  logic sync_rpt_ready,
    output logic pdelay_rpt_valid,
    input  logic pdelay_rpt_ready,
    output logic bmca_rpt_valid,
    // Waiver: Announce and Signaling need no timestamp, so no report is routed
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic bmca_rpt_ready,
    /* verilator lint_on UNUSEDSIGNAL */

    // Announce path traces, kept by wc_bmca
    output logic                pt_rd_valid,
    output logic [DOMAIN_W-1:0] pt_rd_domain,
    output logic [         7:0] pt_rd_beat,
    input  logic                pt_rd_ready,
    input  logic [        63:0] pt_rd_data,
    input  logic [         7:0] pt_len      [ND],
    output logic                pt_busy     [ND],

    input  logic   stamp_valid[NP],
    input  stamp_t stamp      [NP],
    output logic   stamp_ready[NP],

    output logic [63:0] m_axis_tdata [NP],
    output logic [ 7:0] m_axis_tkeep [NP],
    output logic        m_axis_tlast [NP],
    output logic [ 7:0] m_axis_tuser [NP],
    output logic        m_axis_tvalid[NP],
    input  logic        m_axis_tready[NP],
    input  logic        cpl_valid    [NP],
    input  logic [ 7:0] cpl_tag      [NP],
    input  logic        cpl_dropped  [NP],

    input  logic       pdcfg_valid,
    input  pdcfg_req_t pdcfg,
    output logic       pdcfg_ready,
    output logic       pdcfg_rsp_valid,
    output pdcfg_rsp_t pdcfg_rsp,

    output logic                   cnt_valid,
    output cnt_evt_t               cnt,
    input  logic                   cnt_ready,
    output logic     [NUM_IRQ-1:0] irq_set,

    // One-step slots of the transmit shims, and the cycle count of wc_lclk
    input  logic [COUNT_W-1:0] count,
    output logic               slot_valid[NP],
    output slot_t              slot      [NP],
    input  logic               slot_ready[NP],
    input  logic               slot_busy [NP],
    output logic               slot_clear[NP]
);

  localparam int unsigned NUM_EVT_SRC = 2 * NP + 5;

  // Per-port vectors
  logic   [NP-1:0]       up;
  logic   [NP-1:0]       stamp_valid_vec;
  stamp_t [NP-1:0]       stamp_vec;
  logic   [NP-1:0]       stamp_ready_vec;
  logic   [NP-1:0][63:0] tdata;
  logic   [NP-1:0][ 7:0] tkeep;
  logic   [NP-1:0]       tlast;
  logic   [NP-1:0][ 7:0] tuser;
  logic   [NP-1:0]       tvalid;
  logic   [NP-1:0]       tready;
  logic   [NP-1:0]       cpl_valid_vec;
  logic   [NP-1:0][ 7:0] cpl_tag_vec;
  logic   [NP-1:0]       cpl_dropped_vec;
  logic   [NP-1:0]       room;

  logic   [ND-1:0][ 7:0] path_len;
  logic   [ND-1:0]       path_busy;
  logic   [ND-1:0]       announce_hold;

  always_comb begin
    for (int d = 0; d < ND; d++) begin
      path_len[d] = pt_len[d];
      pt_busy[d]  = path_busy[d];
      announce_hold[d] = bmca_tx_hold[d];
    end
    for (int p = 0; p < NP; p++) begin
      up[p] = port_up[p];
      stamp_valid_vec[p] = stamp_valid[p];
      stamp_vec[p] = stamp[p];
      stamp_ready[p] = stamp_ready_vec[p];
      m_axis_tdata[p] = tdata[p];
      m_axis_tkeep[p] = tkeep[p];
      m_axis_tlast[p] = tlast[p];
      m_axis_tuser[p] = tuser[p];
      m_axis_tvalid[p] = tvalid[p];
      tready[p] = m_axis_tready[p];
      cpl_valid_vec[p] = cpl_valid[p];
      cpl_tag_vec[p] = cpl_tag[p];
      cpl_dropped_vec[p] = cpl_dropped[p];
      bmca_tx_room[p] = room[p];
    end
  end

  // Context RAM
  ram_op_t [NUM_CLIENTS-1:0] ram_op;
  logic    [NUM_CLIENTS-1:0] ram_grant;
  // Waiver: the builder and the request path use read data at fixed cycles
  /* verilator lint_off UNUSEDSIGNAL */
  logic    [NUM_CLIENTS-1:0] ram_rsp_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic    [ CTX_DATA_W-1:0] ram_rdata;
  logic                      build_start;
  logic                      build_need_next;
  logic                      timer_boost;
  logic                      init_done;

  always_comb begin
    ram_op[CLIENT_SYNC] = '0;
    ram_op[CLIENT_SYNC].valid = ctx_valid;
    ram_op[CLIENT_SYNC].write = ctx.write;
    ram_op[CLIENT_SYNC].addr = ctx.addr;
    ram_op[CLIENT_SYNC].wdata = ctx.wdata;
  end

  assign ctx_ready = ram_grant[CLIENT_SYNC];
  assign ctx_rsp_valid = ram_rsp_valid[CLIENT_SYNC];
  assign ctx_rsp.rdata = ram_rdata;

  wc_msg_ctx u_ctx (
      .clk            (clk),
      .rst_n          (rst_n),
      .op             (ram_op),
      .grant          (ram_grant),
      .rsp_valid      (ram_rsp_valid),
      .rdata          (ram_rdata),
      .build_start    (build_start),
      .build_need_next(build_need_next),
      .timer_boost    (timer_boost),
      .init_done      (init_done)
  );

  // Requests and scheduling
  logic     [         NP-1:0][ NUM_REC-1:0] record_free;
  logic     [         NP-1:0]               slot_free;
  logic     [         NP-1:0]               free_slot;
  logic     [         NP-1:0][SERIAL_W-1:0] epoch;
  logic                                     job_valid;
  job_t                                     job;
  logic                                     job_lost;
  logic                                     job_ready;
  logic                                     build_active;
  job_t                                     build_job;
  logic                                     pick_valid;
  job_t                                     pick_job;
  logic                                     sync_ref_valid;
  logic                                     bmca_done;
  logic     [   DOMAIN_W-1:0]               sync_ref_domain;
  logic     [           15:0]               sync_ref_id;
  logic     [         NP-1:0][      ND-1:0] fup_head;

  // One-step loads
  logic                                     os_start_ok;
  logic                                     os_start;
  logic     [         NP-1:0]               os_start_load;
  logic                                     os_take;
  logic     [         NP-1:0]               os_flag_set;
  logic     [   DOMAIN_W-1:0]               os_load_domain;
  logic     [         NP-1:0]               os_one_step;
  logic     [         NP-1:0][DOMAIN_W-1:0] os_one_step_domain;
  logic                                     os_req_valid;
  logic     [   DOMAIN_W-1:0]               os_req_domain;
  logic     [         NP-1:0]               os_req_ports;
  logic     [         NP-1:0]               sync_tlast;

  logic     [NUM_EVT_SRC-1:0]               evt_valid;
  cnt_evt_t [NUM_EVT_SRC-1:0]               evt;
  logic     [NUM_EVT_SRC-1:0]               evt_ack;
  cnt_evt_t [         NP-1:0]               tx_cnt_evt;
  logic     [         NP-1:0]               tx_evt_ack;
  logic     [         NP-1:0]               sync_evt_valid;
  cnt_evt_t [         NP-1:0]               sync_evt;
  logic     [         NP-1:0]               sync_evt_ack;
  logic     [            2:0]               req_evt_valid;
  cnt_evt_t [            2:0]               req_evt;
  logic     [            2:0]               req_evt_ack;
  logic                                     nrec_evt_valid;
  cnt_evt_t                                 nrec_evt;
  logic                                     nrec_evt_ack;
  logic                                     refuse_evt_valid;
  cnt_evt_t                                 refuse_evt;
  logic                                     refuse_evt_ack;

  // Two-step Sync reports and Follow_Up guard reads, for the Follow_Up room
  logic                sync_stamped_valid;
  logic [  PORT_W-1:0] sync_stamped_port;
  logic [DOMAIN_W-1:0] sync_stamped_domain;
  logic                fup_guard_valid;
  logic                fup_guard_latest;
  logic                fup_guard_prev;

  wc_msg_pending #(
      .CFG(CFG),
      .tx_req_t(tx_req_t),
      .cnt_evt_t(cnt_evt_t)
  ) u_pending (
      .clk            (clk),
      .rst_n          (rst_n),
      .port_up        (up),
      .port_role      (port_role),
      .init_done      (init_done),
      .sync_tx_valid  (sync_tx_valid),
      .sync_tx        (sync_tx),
      .sync_tx_ready  (sync_tx_ready),
      .sync_tx_retry  (sync_tx_retry),
      .sync_replace_valid(sync_replace_valid),
      .sync_replace_ports(sync_replace_ports),
      .pdelay_tx_valid(pdelay_tx_valid),
      .pdelay_tx      (pdelay_tx),
      .pdelay_tx_ready(pdelay_tx_ready),
      .bmca_tx_valid  (bmca_tx_valid),
      .bmca_tx        (bmca_tx),
      .bmca_tx_ready  (bmca_tx_ready),
      .bmca_tx_retry  (bmca_tx_retry),
      .bmca_tx_room   (room),
      .bmca_tx_hold   (announce_hold),
      .bmca_done      (bmca_done),
      .ram_op         (ram_op[CLIENT_REQUEST]),
      .ram_grant      (ram_grant[CLIENT_REQUEST]),
      .ram_rdata      (ram_rdata),
      .record_free    (record_free),
      .slot_free      (slot_free),
      .free_slot      (free_slot),
      .job_valid      (job_valid),
      .job            (job),
      .job_lost       (job_lost),
      .job_ready      (job_ready),
      .build_active   (build_active),
      .build_job      (build_job),
      .pick_valid     (pick_valid),
      .pick_job       (pick_job),
      .sync_ref_valid (sync_ref_valid),
      .sync_ref_domain(sync_ref_domain),
      .sync_ref_id    (sync_ref_id),
      .fup_head       (fup_head),
      .fup_owed           (fup_owed),
      .sync_stamped_valid (sync_stamped_valid),
      .sync_stamped_port  (sync_stamped_port),
      .sync_stamped_domain(sync_stamped_domain),
      .fup_guard_valid    (fup_guard_valid),
      .fup_guard_port     (build_job.port),
      .fup_guard_domain   (build_job.domain),
      .fup_guard_latest   (fup_guard_latest),
      .fup_guard_prev     (fup_guard_prev),
      .os_start_ok       (os_start_ok),
      .os_start          (os_start),
      .os_start_load     (os_start_load),
      .os_take           (os_take),
      .os_flag_set       (os_flag_set),
      .os_load_domain    (os_load_domain),
      .os_one_step       (os_one_step),
      .os_one_step_domain(os_one_step_domain),
      .req_valid         (os_req_valid),
      .req_domain        (os_req_domain),
      .req_ports         (os_req_ports),
      .sync_evt_valid (sync_evt_valid),
      .sync_evt       (sync_evt),
      .sync_evt_ack   (sync_evt_ack),
      .req_evt_valid  (req_evt_valid),
      .req_evt        (req_evt),
      .req_evt_ack    (req_evt_ack)
  );

  // Builder
  logic     [       1:0]                  bank_we;
  logic     [       1:0][BANK_ADDR_W-1:0] bank_waddr;
  logic     [       1:0][           63:0] bank_wdata;
  logic                                   commit_valid;
  logic                                   abort_valid;
  logic     [PORT_W-1:0]                  done_port;
  logic                                   done_slot;
  rec_idx_t                               done_rec;
  logic                                   refuse_irq;
  logic                                   nrec_irq;
  logic                                   done_one_step;
  logic                                   done_two_step;

  wc_msg_builder #(
      .CFG(CFG),
      .cnt_evt_t(cnt_evt_t)
  ) u_builder (
      .clk             (clk),
      .rst_n           (rst_n),
      .regs            (regs),
      .port_up         (up),
      .epoch           (epoch),
      .job_valid       (job_valid),
      .job             (job),
      .job_lost        (job_lost),
      .job_ready       (job_ready),
      .bmca_body       (bmca_tx.body),
      .bmca_sequence_id(bmca_tx.ref_id),
      .path_len        (path_len),
      .sync_ref_valid  (sync_ref_valid),
      .sync_ref_domain (sync_ref_domain),
      .sync_ref_id     (sync_ref_id),
      .fup_head        (fup_head),
      .ram_op          (ram_op[CLIENT_BUILD]),
      .ram_grant       (ram_grant[CLIENT_BUILD]),
      .ram_rdata       (ram_rdata),
      .build_start     (build_start),
      .build_need_next (build_need_next),
      .bank_we         (bank_we),
      .bank_waddr      (bank_waddr),
      .bank_wdata      (bank_wdata),
      .commit_valid    (commit_valid),
      .abort_valid     (abort_valid),
      .done_port       (done_port),
      .done_slot       (done_slot),
      .done_rec        (done_rec),
      .build_active    (build_active),
      .build_job       (build_job),
      .done_one_step   (done_one_step),
      .done_two_step   (done_two_step),
      .refuse_evt_valid(refuse_evt_valid),
      .refuse_evt      (refuse_evt),
      .refuse_evt_ack  (refuse_evt_ack),
      .guard_valid     (fup_guard_valid),
      .guard_latest    (fup_guard_latest),
      .guard_prev      (fup_guard_prev),
      .refuse_irq      (refuse_irq)
  );

  // A BMCA request is held until its frame is built or abandoned
  assign bmca_done = (commit_valid || abort_valid) && kind_from_bmca(rec_kind(done_rec));

  // Frame buffer and streams
  logic        [NP-1:0] tx_evt_valid;
  wc_tx_kind_e [NP-1:0] tx_evt_kind;

  wc_msg_stream #(
      .CFG(CFG)
  ) u_stream (
      .clk          (clk),
      .rst_n        (rst_n),
      .port_up      (up),
      .epoch        (epoch),
      .reserve_valid(pick_valid),
      .reserve_job  (pick_job),
      .commit_valid (commit_valid),
      .abort_valid  (abort_valid),
      .done_port    (done_port),
      .done_slot    (done_slot),
      .done_two_step(done_one_step && done_two_step),
      .done_rec     (done_rec),
      .sync_tlast   (sync_tlast),
      .slot_free    (slot_free),
      .free_slot    (free_slot),
      .bank_we      (bank_we),
      .bank_waddr   (bank_waddr),
      .bank_wdata   (bank_wdata),
      .m_axis_tdata (tdata),
      .m_axis_tkeep (tkeep),
      .m_axis_tlast (tlast),
      .m_axis_tuser (tuser),
      .m_axis_tvalid(tvalid),
      .m_axis_tready(tready),
      .path_len     (path_len),
      .pt_rd_valid  (pt_rd_valid),
      .pt_rd_domain (pt_rd_domain),
      .pt_rd_beat   (pt_rd_beat),
      .pt_rd_ready  (pt_rd_ready),
      .pt_rd_data   (pt_rd_data),
      .pt_busy      (path_busy),
      .tx_evt_valid (tx_evt_valid),
      .tx_evt_kind  (tx_evt_kind),
      .tx_evt_ack   (tx_evt_ack)
  );

  always_comb begin
    for (int p = 0; p < NP; p++) begin
      tx_cnt_evt[p].port = PORT_W'(p);
      tx_cnt_evt[p].msg_type = kind_msg_type(tx_evt_kind[p]);
      tx_cnt_evt[p].kind = CNT_TX;
      tx_cnt_evt[p].reason = RSN_NONE;
    end
  end

  assign evt_valid = {
    refuse_evt_valid, nrec_evt_valid, req_evt_valid, sync_evt_valid, tx_evt_valid
  };
  assign evt = {refuse_evt, nrec_evt, req_evt, sync_evt, tx_cnt_evt};
  assign {refuse_evt_ack, nrec_evt_ack, req_evt_ack, sync_evt_ack, tx_evt_ack} = evt_ack;

  // Records and reports
  wc_msg_records #(
      .CFG(CFG),
      .stamp_t(stamp_t),
      .rpt_t(rpt_t),
      .cnt_evt_t(cnt_evt_t)
  ) u_records (
      .clk             (clk),
      .rst_n           (rst_n),
      .regs            (regs),
      .port_up         (up),
      .alloc_valid     (pick_valid),
      .alloc_job       (pick_job),
      .release_valid   (abort_valid),
      .release_port    (done_port),
      .release_rec     (done_rec),
      .record_free     (record_free),
      .epoch           (epoch),
      .cpl_valid       (cpl_valid_vec),
      .cpl_tag         (cpl_tag_vec),
      .cpl_dropped     (cpl_dropped_vec),
      .stamp_valid     (stamp_valid_vec),
      .stamp           (stamp_vec),
      .stamp_ready     (stamp_ready_vec),
      .ram_op          (ram_op[CLIENT_RECORD]),
      .ram_grant       (ram_grant[CLIENT_RECORD]),
      .ram_rsp_valid   (ram_rsp_valid[CLIENT_RECORD]),
      .ram_rdata       (ram_rdata),
      .rpt             (rpt),
      .sync_rpt_valid  (sync_rpt_valid),
      .sync_rpt_ready  (sync_rpt_ready),
      .pdelay_rpt_valid(pdelay_rpt_valid),
      .pdelay_rpt_ready(pdelay_rpt_ready),
      .nrec_evt_valid  (nrec_evt_valid),
      .nrec_evt        (nrec_evt),
      .nrec_evt_ack    (nrec_evt_ack),
      .nrec_irq        (nrec_irq),
      .sync_stamped_valid (sync_stamped_valid),
      .sync_stamped_port  (sync_stamped_port),
      .sync_stamped_domain(sync_stamped_domain)
  );

  assign bmca_rpt_valid = 1'b0;

  // One-step slots
  logic  [NP-1:0] slot_valid_vec;
  slot_t [NP-1:0] slot_vec;
  logic  [NP-1:0] slot_ready_vec;
  logic  [NP-1:0] slot_busy_vec;
  logic  [NP-1:0] slot_clear_vec;

  always_comb begin
    for (int p = 0; p < NP; p++) begin
      slot_valid[p] = slot_valid_vec[p];
      slot[p] = slot_vec[p];
      slot_clear[p] = slot_clear_vec[p];
      slot_ready_vec[p] = slot_ready[p];
      slot_busy_vec[p] = slot_busy[p];
    end
  end

  wc_msg_slots #(
      .CFG     (CFG),
      .tx_req_t(tx_req_t),
      .rpt_t   (rpt_t),
      .slot_t  (slot_t)
  ) u_slots (
      .clk            (clk),
      .rst_n          (rst_n),
      .regs           (regs),
      .port_up        (up),
      .port_role      (port_role),
      .count          (count),
      .sync_tx_valid  (sync_tx_valid),
      .sync_tx        (sync_tx),
      .start_ok       (os_start_ok),
      .start          (os_start),
      .start_load     (os_start_load),
      .take           (os_take),
      .flag_set       (os_flag_set),
      .load_domain    (os_load_domain),
      .req_valid      (os_req_valid),
      .req_domain     (os_req_domain),
      .req_ports      (os_req_ports),
      .pick_valid     (pick_valid),
      .pick_job       (pick_job),
      .build_abort    (abort_valid && done_one_step),
      .build_two_step (commit_valid && done_one_step && done_two_step),
      .done_port      (done_port),
      .sync_tlast     (sync_tlast),
      .cpl_valid      (cpl_valid_vec),
      .cpl_tag        (cpl_tag_vec),
      .cpl_dropped    (cpl_dropped_vec),
      .rpt            (rpt),
      .sync_rpt_valid (sync_rpt_valid),
      .sync_rpt_ready (sync_rpt_ready),
      .one_step       (os_one_step),
      .one_step_domain(os_one_step_domain),
      .ram_op         (ram_op[CLIENT_SLOTS]),
      .ram_grant      (ram_grant[CLIENT_SLOTS]),
      .ram_rsp_valid  (ram_rsp_valid[CLIENT_SLOTS]),
      .ram_rdata      (ram_rdata),
      .slot_valid     (slot_valid_vec),
      .slot           (slot_vec),
      .slot_ready     (slot_ready_vec),
      .slot_busy      (slot_busy_vec),
      .slot_clear     (slot_clear_vec)
  );

  // Timers and interval settings
  wc_msg_timers #(
      .CFG(CFG),
      .tmr_t(tmr_t),
      .pdcfg_req_t(pdcfg_req_t),
      .pdcfg_rsp_t(pdcfg_rsp_t)
  ) u_timers (
      .clk               (clk),
      .rst_n             (rst_n),
      .regs              (regs),
      .port_up           (up),
      .now               (now),
      .init_done         (init_done),
      .tmr_valid         (tmr_valid),
      .tmr               (tmr),
      .sync_tmr_set_valid(sync_tmr_set_valid),
      .sync_tmr_set      (sync_tmr_set),
      .sync_tmr_set_ready(sync_tmr_set_ready),
      .bmca_tmr_set_valid(bmca_tmr_set_valid),
      .bmca_tmr_set      (bmca_tmr_set),
      .bmca_tmr_set_ready(bmca_tmr_set_ready),
      .pdcfg_valid       (pdcfg_valid),
      .pdcfg             (pdcfg),
      .pdcfg_ready       (pdcfg_ready),
      .pdcfg_rsp_valid   (pdcfg_rsp_valid),
      .pdcfg_rsp         (pdcfg_rsp),
      .ram_op            (ram_op[CLIENT_TIMER]),
      .ram_grant         (ram_grant[CLIENT_TIMER]),
      .ram_rsp_valid     (ram_rsp_valid[CLIENT_TIMER]),
      .ram_rdata         (ram_rdata),
      .boost             (timer_boost)
  );

  // Counter events and interrupts
  wc_msg_events #(
      .NUM_SRC  (NUM_EVT_SRC),
      .cnt_evt_t(cnt_evt_t)
  ) u_events (
      .clk      (clk),
      .rst_n    (rst_n),
      .src_valid(evt_valid),
      .src_evt  (evt),
      .src_ack  (evt_ack),
      .cnt_valid(cnt_valid),
      .cnt      (cnt),
      .cnt_ready(cnt_ready)
  );

  always_comb begin
    irq_set = '0;
    irq_set[IRQ_NO_RECORD] = nrec_irq;
    irq_set[IRQ_FUP_REFUSED] = refuse_irq;
  end

`ifndef SYNTHESIS
  a_ctx_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctx_valid && !ctx_ready |=> ctx_valid && $stable(
      ctx
  ));

  // A one-step Sync is never picked in the cycle its slot is cleared
  a_pick_keeps_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      pick_valid && pick_job.one_step |-> !slot_clear_vec[pick_job.port]);

  a_one_report_target :
  assert property (@(posedge clk) disable iff (!rst_n) !(sync_rpt_valid && pdelay_rpt_valid));
`endif

endmodule
