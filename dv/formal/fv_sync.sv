// Pairing harness of wc_sync: neighbour models, tracking and properties
module fv_sync
  import wc_pkg::*;
  import wc_sync_pkg::*;
#(
    localparam wc_cfg_t CFG = WC_CFG_SMALL,
    localparam int unsigned NP = CFG.num_ports,
    localparam int unsigned ND = CFG.num_domains
) (
    input logic clk,
    input logic rst_n,

    // Free environment
    input logic              [        NP-1:0] port_up,
    input wc_role_vec_t                       port_role,
    input logic              [        NP-1:0] as_capable,
    input logic              [        ND-1:0] gm_change,
    input logic                               rx_valid,
    input wc_rx_msg_t                         rx,
    input logic                               tmr_valid,
    input wc_tmr_evt_t                        tmr,
    input logic                               tmr_set_ready,
    input logic                               tx_ready,
    input logic                               rpt_valid,
    input wc_tx_rpt_t                         rpt,
    input logic                               cnt_ready,
    input logic                               alu_req_ready,
    input logic              [     ALU_W-1:0] alu_result,
    input logic                               alu_overflow,
    input logic                               lookup_free,
    input logic                               lookup_answer,
    input wc_pd_lookup_rsp_t                  lookup_data,
    input logic                               ctx_ready,
    input logic              [CTX_DATA_W-1:0] ctx_fill,

    // Watched relay, held constant
    input logic [  PORT_W-1:0] watch_port,
    input logic [DOMAIN_W-1:0] watch_domain,
    input logic [        15:0] watch_sequence
);

  localparam int unsigned JOBS = 3;
  localparam int unsigned ALU_LATENCY = 6;
  localparam int unsigned LOOKUP_LATENCY = 3;
  localparam int unsigned GEN_W = RELAY_BANK_W;
  localparam int unsigned REC_SEQUENCE_LSB = 94;
  localparam int unsigned REC_GEN_LSB = 110;
  localparam int unsigned W0_SEQUENCE_LSB = 224;

  wc_regs_t regs;
  assign regs = '0;

  // Unit under proof
  logic                                                rx_ready;
  logic                                                tmr_set_valid;
  wc_tmr_evt_t                                         tmr_set;
  logic                                                tx_valid;
  wc_tx_req_t                                          tx;
  logic                                                rpt_ready;
  logic                                                alu_req_valid;
  wc_alu_req_t                                         alu_req;
  logic                                                alu_rsp_valid;
  wc_alu_rsp_t                                         alu_rsp;
  logic                                                lookup_valid;
  wc_pd_lookup_req_t                                   lookup;
  logic                                                lookup_ready;
  logic                                                lookup_rsp_valid;
  logic                                                ctx_valid;
  wc_ctx_req_t                                         ctx;
  logic                                                ctx_rsp_valid;
  wc_ctx_rsp_t                                         ctx_rsp;
  logic                                                servo_valid;
  wc_servo_sample_t                                    servo;
  logic                                                cnt_valid;
  wc_cnt_evt_t                                         cnt;
  logic              [ NUM_IRQ-1:0]                    irq_set;
  logic                                                timeout_taken;
  logic              [DOMAIN_W-1:0]                    timeout_domain;
  logic                                                relay_start;
  logic              [DOMAIN_W-1:0]                    relay_domain;
  logic              [    JOBS-1:0][         5:0]      job_state;
  logic              [    JOBS-1:0][         1:0]      job_kind;
  logic              [    JOBS-1:0][  PORT_W-1:0]      job_port;
  logic              [    JOBS-1:0][DOMAIN_W-1:0]      job_domain;
  logic              [    JOBS-1:0][        15:0]      job_sequence;
  logic              [    JOBS-1:0]                    job_stale;
  logic              [    JOBS-1:0][   GEN_W-1:0]      job_gen;
  logic              [    JOBS-1:0]                    job_one_step;
  logic              [    JOBS-1:0]                    job_origin;
  logic              [      ND-1:0]                    origin_pending;
  logic              [      ND-1:0]                    slave_valid;
  logic              [      ND-1:0][   GEN_W-1:0]      gen;
  logic              [      ND-1:0][        15:0]      held_sequence;
  logic              [      ND-1:0][         1:0]      sync_state;
  logic              [      NP-1:0][      ND-1:0][1:0] pd_state;
  logic                                                tx_locked;
  logic              [         1:0]                    tx_locked_source;
  logic                                                txq_valid;
  logic              [         2:0]                    dest_count;
  logic              [         1:0]                    dest_kind;
  logic              [         1:0]                    dest_job;
  logic                                                ctx_locked;
  logic              [         2:0]                    ctx_locked_source;
  logic                                                alu_locked;
  logic              [         1:0]                    alu_locked_job;
  logic              [DOMAIN_W-1:0]                    context_domain;
  logic              [DOMAIN_W-1:0]                    pair_domain;
  logic              [DOMAIN_W-1:0]                    loader_domain;
  logic [15:0] context_sequence;
  logic context_ready;
  logic context_idle;
  logic context_ingress_ok;
  logic [GEN_W-1:0] context_gen;
  logic [2:0] loader_state;
  logic [GEN_W-1:0] loader_gen;
  logic [1:0] loader_got;
  logic [NP-1:0][ND-1:0] old_valid;
  logic [NP-1:0][ND-1:0][GEN_W-1:0] old_bank;
  logic [NP-1:0][ND-1:0][15:0] old_sequence;
  logic [ND-1:0] relay_ok;
  logic              [         1:0]                    dest_read_ptr;
  logic              [         1:0]                    dest_write_ptr;
  logic              [         1:0]                    txq_count;
  logic                                                txq_read_ptr;
  logic                                                txq_write_ptr;
  logic              [         2:0]                    sequencer;

  fv_sync_dut dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .regs             (regs),
      .port_up          (port_up),
      .port_role        (port_role),
      .as_capable       (as_capable),
      .rx_valid         (rx_valid),
      .rx               (rx),
      .rx_ready         (rx_ready),
      .tmr_valid        (tmr_valid),
      .tmr              (tmr),
      .tmr_set_valid    (tmr_set_valid),
      .tmr_set          (tmr_set),
      .tmr_set_ready    (tmr_set_ready),
      .tx_valid         (tx_valid),
      .tx               (tx),
      .tx_ready         (tx_ready),
      .rpt_valid        (rpt_valid),
      .rpt              (rpt),
      .rpt_ready        (rpt_ready),
      .alu_req_valid    (alu_req_valid),
      .alu_req          (alu_req),
      .alu_req_ready    (alu_req_ready),
      .alu_rsp_valid    (alu_rsp_valid),
      .alu_rsp          (alu_rsp),
      .lookup_valid     (lookup_valid),
      .lookup           (lookup),
      .lookup_ready     (lookup_ready),
      .lookup_rsp_valid (lookup_rsp_valid),
      .lookup_rsp       (lookup_data),
      .ctx_valid        (ctx_valid),
      .ctx              (ctx),
      .ctx_ready        (ctx_ready),
      .ctx_rsp_valid    (ctx_rsp_valid),
      .ctx_rsp          (ctx_rsp),
      .servo_valid      (servo_valid),
      .servo            (servo),
      .gm_change        (gm_change),
      .cnt_valid        (cnt_valid),
      .cnt              (cnt),
      .cnt_ready        (cnt_ready),
      .irq_set          (irq_set),
      .timeout_taken    (timeout_taken),
      .timeout_domain   (timeout_domain),
      .relay_start      (relay_start),
      .relay_domain     (relay_domain),
      .job_state        (job_state),
      .job_kind         (job_kind),
      .job_port         (job_port),
      .job_domain       (job_domain),
      .job_sequence     (job_sequence),
      .job_stale        (job_stale),
      .job_gen          (job_gen),
      .job_one_step     (job_one_step),
      .job_origin       (job_origin),
      .origin_pending   (origin_pending),
      .slave_valid      (slave_valid),
      .gen              (gen),
      .held_sequence    (held_sequence),
      .sync_state       (sync_state),
      .pd_state         (pd_state),
      .tx_locked        (tx_locked),
      .tx_locked_source (tx_locked_source),
      .txq_valid        (txq_valid),
      .dest_count       (dest_count),
      .dest_kind        (dest_kind),
      .dest_job         (dest_job),
      .ctx_locked       (ctx_locked),
      .ctx_locked_source(ctx_locked_source),
      .alu_locked       (alu_locked),
      .alu_locked_job   (alu_locked_job),
      .context_domain   (context_domain),
      .pair_domain      (pair_domain),
      .loader_domain    (loader_domain),
      .context_sequence (context_sequence),
      .context_ready    (context_ready),
      .context_idle     (context_idle),
      .context_ingress_ok(context_ingress_ok),
      .context_gen      (context_gen),
      .loader_state     (loader_state),
      .loader_gen       (loader_gen),
      .loader_got       (loader_got),
      .old_valid        (old_valid),
      .old_bank         (old_bank),
      .old_sequence     (old_sequence),
      .relay_ok         (relay_ok),
      .dest_read_ptr    (dest_read_ptr),
      .dest_write_ptr   (dest_write_ptr),
      .txq_count        (txq_count),
      .txq_read_ptr     (txq_read_ptr),
      .txq_write_ptr    (txq_write_ptr),
      .sequencer        (sequencer)
  );

  // ALU relay channel: in order, tag returned, fixed latency
  logic [ALU_LATENCY-1:0] alu_stage_valid;
  logic [ALU_LATENCY-1:0][TAG_W-1:0] alu_stage_tag;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alu_stage_valid <= '0;
      alu_stage_tag   <= '0;
    end else begin
      alu_stage_valid <= {alu_stage_valid[ALU_LATENCY-2:0], alu_req_valid && alu_req_ready};
      alu_stage_tag   <= {alu_stage_tag[ALU_LATENCY-2:0], alu_req.tag};
    end
  end

  assign alu_rsp_valid    = alu_stage_valid[ALU_LATENCY-1];
  assign alu_rsp.tag      = alu_stage_tag[ALU_LATENCY-1];
  assign alu_rsp.result   = alu_result;
  assign alu_rsp.overflow = alu_overflow;

  // Peer-delay lookup: one at a time, answered three or more cycles later
  logic       lookup_busy;
  logic [1:0] lookup_age;

  assign lookup_ready = !lookup_busy && lookup_free;
  assign lookup_rsp_valid = lookup_busy && lookup_age == 2'(LOOKUP_LATENCY - 1) && lookup_answer;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_busy <= 1'b0;
      lookup_age  <= '0;
    end else if (lookup_valid && lookup_ready) begin
      lookup_busy <= 1'b1;
      lookup_age  <= '0;
    end else if (lookup_rsp_valid) begin
      lookup_busy <= 1'b0;
    end else if (lookup_busy && lookup_age != 2'(LOOKUP_LATENCY - 1)) begin
      lookup_age <= lookup_age + 2'd1;
    end
  end

  // Context RAM: read data one cycle after the grant. Only the fields that
  // steer the relay are stored; every other bit reads as free data.
  logic [15:0] record_sequence[NP][ND];
  logic [GEN_W-1:0] record_gen[NP][ND];
  logic [15:0] bank_sequence[ND][RELAY_BANKS];
  logic record_written[NP][ND];
  logic read_pending;
  logic [CTX_ADDR_W-1:0] read_addr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pending <= 1'b0;
      read_addr    <= '0;
      for (int p = 0; p < NP; p++) for (int d = 0; d < ND; d++) record_written[p][d] <= 1'b0;
    end else begin
      read_pending <= ctx_valid && ctx_ready && !ctx.write;
      read_addr    <= ctx.addr;
      for (int p = 0; p < NP; p++) begin
        for (int d = 0; d < ND; d++) begin
          if (ctx_valid && ctx_ready && ctx.write && ctx.addr == ctx_pd_addr(
                  PORT_W'(p), DOMAIN_W'(d), 2'd2
              )) begin
            record_written[p][d] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ctx_valid && ctx_ready && ctx.write) begin
      for (int d = 0; d < ND; d++) begin
        for (int p = 0; p < NP; p++) begin
          if (ctx.addr == ctx_pd_addr(PORT_W'(p), DOMAIN_W'(d), 2'd2)) begin
            record_sequence[p][d] <= ctx.wdata[REC_SEQUENCE_LSB+:16];
            record_gen[p][d] <= ctx.wdata[REC_GEN_LSB+:GEN_W];
          end
        end
        for (int b = 0; b < RELAY_BANKS; b++) begin
          if (ctx.addr == ctx_relay_addr(DOMAIN_W'(d), GEN_W'(b), 1'b0)) begin
            bank_sequence[d][b] <= ctx.wdata[W0_SEQUENCE_LSB+:16];
          end
        end
      end
    end
  end

  always_comb begin
    ctx_rsp.rdata = ctx_fill;
    for (int d = 0; d < ND; d++) begin
      for (int p = 0; p < NP; p++) begin
        if (read_addr == ctx_pd_addr(PORT_W'(p), DOMAIN_W'(d), 2'd2)) begin
          ctx_rsp.rdata[REC_SEQUENCE_LSB+:16] = record_sequence[p][d];
          ctx_rsp.rdata[REC_GEN_LSB+:GEN_W] = record_gen[p][d];
        end
      end
      for (int b = 0; b < RELAY_BANKS; b++) begin
        if (read_addr == ctx_relay_addr(DOMAIN_W'(d), GEN_W'(b), 1'b0)) begin
          ctx_rsp.rdata[W0_SEQUENCE_LSB+:16] = bank_sequence[d][b];
        end
      end
    end
  end

  assign ctx_rsp_valid = read_pending;

  // Transfers seen at the ports
  wc_tx_body_fup_t fup_body;
  logic            fup_taken;
  logic            fup_watched;
  logic            report_watched;
  logic            sync_taken     [ND];

  assign fup_body = wc_tx_body_fup_t'(tx.body[$bits(wc_tx_body_fup_t)-1:0]);
  assign fup_taken = tx_valid && tx_ready && tx.kind == TXK_FOLLOW_UP;
  assign fup_watched = fup_taken && tx.port_mask[watch_port] && tx.domain == watch_domain &&
      fup_body.sequence_id == watch_sequence;
  assign report_watched = rpt.kind == TXK_SYNC && rpt.port == watch_port &&
      rpt.domain == watch_domain && rpt.sequence_id == watch_sequence;

  // The sequencer starts a new relay on a Sync from the slave port of its
  // domain. A two-step Sync is taken in that cycle, a one-step Sync only at its
  // second look.
  always_comb begin
    for (int d = 0; d < ND; d++) begin
      sync_taken[d] = relay_start && relay_domain == DOMAIN_W'(d);
    end
  end

  // Tracking of the watched relay
  logic        watch_offered;
  logic        watch_reported;
  logic [15:0] watch_ref;
  logic        watch_answered;
  logic        abandoned      [ND];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_offered  <= 1'b0;
      watch_reported <= 1'b0;
      watch_ref      <= '0;
      watch_answered <= 1'b0;
      for (int d = 0; d < ND; d++) abandoned[d] <= 1'b0;
    end else begin
      if (rpt_valid && rpt_ready && report_watched) begin
        watch_offered <= 1'b1;
        if (!rpt.dropped && rpt.two_step) begin
          watch_reported <= 1'b1;
          watch_ref <= rpt.ref_id;
        end
      end
      if (fup_watched) watch_answered <= 1'b1;
      for (int d = 0; d < ND; d++) begin
        if (timeout_taken && timeout_domain == DOMAIN_W'(d)) abandoned[d] <= 1'b1;
        else if (sync_taken[d]) abandoned[d] <= 1'b0;
      end
    end
  end

  // Environment rules
`ifdef FORMAL
  logic first_cycle = 1'b1;
  always_ff @(posedge clk) first_cycle <= 1'b0;
  always_comb
    if (first_cycle)
      assume (!rst_n);
      else assume (rst_n);
`endif

  logic [PORT_W+DOMAIN_W+15:0] watch_last;

  always_ff @(posedge clk) watch_last <= {watch_port, watch_domain, watch_sequence};

  a_watch_stable :
  assume property (@(posedge clk)
      !rst_n || watch_last == {watch_port, watch_domain, watch_sequence});
  a_watch_range :
  assume property (@(posedge clk) 32'(watch_port) < NP && 32'(watch_domain) < ND);
  // wc_msg reports each Sync frame once. We also take it that the watched
  // sequenceId is not reused on its port and domain, which wrap would allow.
  a_report_once :
  assume property (@(posedge clk) !rst_n || !(rpt_valid && report_watched && watch_offered));

  // Dispatch holds an offer unchanged until it is taken. It may withdraw it after
  // four cycles without ready, or at once when the message's port goes down.
  typedef struct packed {
    logic [PORT_W-1:0] port;
    logic [DOMAIN_W-1:0] domain;
    wc_msg_type_e msg_type;
    logic two_step;
    logic [15:0] sequence_id;
  } rx_key_t;

  rx_key_t rx_key;
  rx_key_t rx_key_last;
  logic rx_waiting;
  logic [2:0] rx_wait;

  assign rx_key = '{
          rx.port,
          rx.domain,
          rx.msg_type,
          (rx.flags & FLAG_TWO_STEP) != '0,
          rx.sequence_id
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_waiting  <= 1'b0;
      rx_wait     <= '0;
      rx_key_last <= '0;
    end else begin
      rx_waiting  <= rx_valid && !rx_ready;
      rx_wait     <= (rx_valid && !rx_ready) ? rx_wait + 3'(rx_wait != 3'd4) : '0;
      rx_key_last <= rx_key;
    end
  end

  a_rx_held :
  assume property (@(posedge clk) !rst_n || !rx_waiting || (rx_valid && rx_key == rx_key_last) ||
      (!rx_valid && (rx_wait == 3'd4 || 32'(rx_key_last.port) >= NP ||
                     !port_up[rx_key_last.port])));

  // Properties
  p_rx_taken_offered :
  assert property (@(posedge clk) !rst_n || !rx_ready || rx_valid);
  p_fup_one_port :
  assert property (@(posedge clk) !rst_n || !fup_taken ||
      (tx.port_mask != '0 && (tx.port_mask & (tx.port_mask - 1'b1)) == '0 &&
       tx.port_mask[MAX_PORTS-1:NP] == '0));
  p_fup_after_report :
  assert property (@(posedge clk) !rst_n || !fup_watched || watch_reported);
  p_fup_ref :
  assert property (@(posedge clk) !rst_n || !fup_watched || tx.ref_id == watch_ref);
  p_fup_once :
  assert property (@(posedge clk) !rst_n || !fup_watched || !watch_answered);
  p_fup_not_abandoned :
  assert property (@(posedge clk) !rst_n || !fup_taken || !(abandoned[tx.domain] ||
      (timeout_taken && timeout_domain == tx.domain)));

  // Lemmas on the unit's own state, proved with the properties. They make the
  // properties inductive; job states use the encoding of wc_sync_job.
  localparam logic [5:0] JS_IDLE = 6'd0;
  localparam logic [5:0] JS_INGRESS_WRITE = 6'd3;
  localparam logic [5:0] JS_RECORD_WRITE = 6'd4;
  localparam logic [5:0] JS_RECORD_READ = 6'd5;
  localparam logic [5:0] JS_RECORD_WAIT = 6'd6;
  localparam logic [5:0] JS_TDIFF = 6'd7;
  localparam logic [5:0] JS_TX_CHECK = 6'd14;
  localparam logic [5:0] JS_TX = 6'd15;
  localparam logic [5:0] JS_LOOKUP = 6'd17;
  localparam logic [5:0] JS_SERVO = 6'd28;
  localparam logic [5:0] JS_BASE_WRITE = 6'd29;

  function automatic logic state_fits(input logic [1:0] kind, input logic [5:0] state);
    logic chain;
    chain = state >= JS_TDIFF && state <= JS_TX;
    unique case (kind)
      2'(JOB_INGRESS): return state <= JS_INGRESS_WRITE;
      2'(JOB_PORT): return state < JS_INGRESS_WRITE || state == JS_RECORD_WRITE || chain;
      2'(JOB_RECORD):
      return state == JS_IDLE || state == JS_RECORD_READ || state == JS_RECORD_WAIT || chain;
      default:
      return state == JS_IDLE || state == JS_INGRESS_WRITE ||
          (state >= JS_LOOKUP && state <= JS_BASE_WRITE);
    endcase
  endfunction

  logic [JOBS-1:0] owner;
  logic [JOBS-1:0] old;
  logic [JOBS-1:0] dropping;
  logic [JOBS-1:0] owner_ok;
  logic owners_apart;
  logic [JOBS-1:0] carrier;
  logic [JOBS-1:0] reading;
  logic stored;
  logic [JOBS-1:0] state_ok;
  logic [JOBS-1:0] port_ok;
  logic [JOBS-1:0] wait_ok;
  logic [ND-1:0] records_idle;
  logic [ND-1:0] none_sending;
  logic [ND-1:0] domain_quiet;
  logic [JOBS-1:0] record_ok;
  logic lock_ok;
  logic dest_ok;
  logic [2:0] holders;
  logic watch_record;
  logic port_carrier;
  logic stamped_ok;

  always_comb begin
    stored = pd_state[watch_port][watch_domain] == PD_STAMPED &&
        record_sequence[watch_port][watch_domain] == watch_sequence;
    watch_record = record_written[watch_port][watch_domain] &&
        record_sequence[watch_port][watch_domain] == watch_sequence;
    stamped_ok = 1'b1;
    for (int p = 0; p < NP; p++) begin
      for (int d = 0; d < ND; d++) begin
        if (pd_state[p][d] == PD_STAMPED && !record_written[p][d]) stamped_ok = 1'b0;
      end
    end
    for (int j = 0; j < JOBS; j++) begin
      logic relay_job;
      relay_job = job_kind[j] == 2'(JOB_PORT) || job_kind[j] == 2'(JOB_RECORD);
      state_ok[j] = state_fits(job_kind[j], job_state[j]);
      port_ok[j] = job_state[j] == JS_IDLE || !relay_job ||
          (32'(job_port[j]) < NP && 32'(job_domain[j]) < ND);
      old[j] = job_gen[j] != gen[job_domain[j]];
      owner[j] = relay_job && job_state[j] != JS_IDLE && !job_stale[j] && !old[j];
      dropping[j] = job_stale[j] && job_state[j] >= JS_TDIFF && job_state[j] <= JS_TX_CHECK;
      carrier[j] = relay_job && job_port[j] == watch_port && job_domain[j] == watch_domain &&
          job_sequence[j] == watch_sequence && !dropping[j] &&
          (job_kind[j] == 2'(JOB_PORT) ? job_state[j] != JS_IDLE :
           job_state[j] >= JS_TDIFF && job_state[j] <= JS_TX);
      reading[j] = job_kind[j] == 2'(JOB_RECORD) && !job_stale[j] && job_port[j] == watch_port &&
          job_domain[j] == watch_domain &&
          (job_state[j] == JS_RECORD_READ || job_state[j] == JS_RECORD_WAIT) &&
          record_sequence[watch_port][watch_domain] == watch_sequence &&
          pd_state[watch_port][watch_domain] == PD_BUSY;
      owner_ok[j] = (!owner[j] || pd_state[job_port[j]][job_domain[j]] inside {PD_IDLE, PD_BUSY}) &&
          (job_state[j] == JS_IDLE || (32'(job_domain[j]) < ND &&
                                       (job_stale[j] || job_gen[j] == gen[job_domain[j]] ||
                                        (relay_job && !job_one_step[j])))) &&
          // a job of an old relay never writes a record and holds no other state
          (job_stale[j] || !old[j] || job_state[j] == JS_IDLE ||
           (relay_job && job_state[j] != JS_RECORD_READ &&
            !(ctx_locked && ctx_locked_source == 3'(j + 2) && job_state[j] == JS_RECORD_WRITE)));
      record_ok[j] = !(job_kind[j] == 2'(JOB_RECORD) &&
          (job_state[j] == JS_RECORD_READ || job_state[j] == JS_RECORD_WAIT)) ||
          record_written[job_port[j]][job_domain[j]];
      wait_ok[j] = job_state[j] != JS_RECORD_WAIT ||
          (read_pending && dest_kind == 2'd0 && dest_job == 2'(j) &&
           read_addr == ctx_pd_addr(job_port[j], job_domain[j], 2'd2));
    end
    for (int d = 0; d < ND; d++) begin
      records_idle[d] = 1'b1;
      none_sending[d] = 1'b1;
      for (int p = 0; p < NP; p++) begin
        if (pd_state[p][d] != PD_IDLE || old_valid[p][d]) records_idle[d] = 1'b0;
      end
      domain_quiet[d] = sync_state[d] == 2'(SS_NONE);
      for (int j = 0; j < JOBS; j++) begin
        if (job_state[j] == JS_TX && job_domain[j] == DOMAIN_W'(d)) none_sending[d] = 1'b0;
        if (job_state[j] != JS_IDLE && !job_stale[j] && job_domain[j] == DOMAIN_W'(d))
          domain_quiet[d] = 1'b0;
      end
    end
    owners_apart = 1'b1;
    for (int j = 0; j < JOBS; j++) begin
      for (int k = j + 1; k < JOBS; k++) begin
        if (owner[j] && owner[k] && job_port[j] == job_port[k] && job_domain[j] == job_domain[k])
          owners_apart = 1'b0;
      end
    end
    holders = 3'(stored);
    port_carrier = 1'b0;
    for (int j = 0; j < JOBS; j++) begin
      if (carrier[j] && job_kind[j] == 2'(JOB_PORT)) port_carrier = 1'b1;
    end
    for (int j = 0; j < JOBS; j++) holders = holders + 3'(carrier[j]) + 3'(reading[j]);
    lock_ok = !tx_locked || (tx_locked_source == 2'd0 ? txq_valid :
                             job_state[tx_locked_source-2'd1] == JS_TX);
    dest_ok = dest_count == {2'b00, read_pending} &&
        dest_write_ptr == dest_read_ptr + 2'(read_pending) &&
        (!read_pending || dest_kind != 2'd0 ||
         (32'(dest_job) < JOBS && job_state[dest_job] == JS_RECORD_WAIT));
    lock_ok = lock_ok && (!ctx_locked || ctx_locked_source < 3'(JOBS + 2)) &&
        (!ctx_locked || ctx_locked_source < 3'd2 ||
         job_state[ctx_locked_source-3'd2] inside {JS_INGRESS_WRITE, JS_RECORD_WRITE,
                                                    JS_RECORD_READ, JS_BASE_WRITE}) &&
        (!alu_locked || 32'(alu_locked_job) < JOBS) && tx_locked_source <= 2'(JOBS) &&
        32'(context_domain) < ND && 32'(pair_domain) < ND && 32'(loader_domain) < ND &&
        txq_count <= 2'd2 && txq_write_ptr == txq_read_ptr + txq_count[0] &&
        (sequencer == 2'd0 || job_state[0] == JS_IDLE || job_state[1] == JS_IDLE ||
         job_state[2] == JS_IDLE);
  end

  // With the zero register image and gm_self low no running job is a one-step
  // prepare or an originated Follow_Up
  logic [JOBS-1:0] two_step_only;
  always_comb begin
    for (int j = 0; j < JOBS; j++) begin
      two_step_only[j] = (job_state[j] == JS_IDLE || !job_one_step[j]) &&
          (job_state[j] == JS_IDLE || !job_origin[j]) && origin_pending == '0;
    end

    // Relay records exist only while the domain has a slave port
    for (int d = 0; d < ND; d++) begin
      if (!records_idle[d] && !slave_valid[d]) two_step_only[0] = 1'b0;
    end
  end

  // With no one-step port, every busy record is held by a relay job, so no
  // record waits for a prepare. This needs the context lemmas, because a record
  // job started from a context of an old generation would leave its record busy.
  logic busy_held;
  always_comb begin
    busy_held = 1'b1;
    for (int p = 0; p < NP; p++) begin
      for (int d = 0; d < ND; d++) begin
        logic held;
        held = 1'b0;
        for (int j = 0; j < JOBS; j++) begin
          if (owner[j] && job_port[j] == PORT_W'(p) && job_domain[j] == DOMAIN_W'(d)) held = 1'b1;
        end
        if (pd_state[p][d] == PD_BUSY && !held) busy_held = 1'b0;
      end
    end
  end

  l_job_state :
  assert property (@(posedge clk) !rst_n || (&state_ok && &port_ok && &wait_ok && lock_ok &&
      dest_ok && &two_step_only && busy_held));
  l_records :
  assert property (@(posedge clk) !rst_n || (stamped_ok && &record_ok));
  l_abandoned :
  assert property (@(posedge clk) !rst_n || !((abandoned[0] && !(records_idle[0] &&
      none_sending[0] && domain_quiet[0])) || (abandoned[1] && !(records_idle[1] &&
      none_sending[1] && domain_quiet[1]))));
  l_reported :
  assert property (@(posedge clk) !rst_n || watch_reported || (carrier == '0 && !watch_record));
  l_owner :
  assert property (@(posedge clk) !rst_n || (&owner_ok && owners_apart));
  l_pair :
  assert property (@(posedge clk) !rst_n || !(sequencer inside {3'd1, 3'd2, 3'd3}) ||
      (rx_waiting && rx_key_last.domain == pair_domain && 32'(pair_domain) < ND &&
       (rx_key_last.msg_type == MSG_FOLLOW_UP ||
        (rx_key_last.msg_type == MSG_SYNC && !rx_key_last.two_step)) &&
       rx_key_last.sequence_id == held_sequence[pair_domain] &&
       sync_state[pair_domain] == 2'(SS_HELD)));
  l_single :
  assert property (@(posedge clk) !rst_n ||
      ((!watch_answered || watch_reported) && (!watch_reported || watch_offered) &&
       holders <= 3'd1 && !(watch_record && port_carrier) &&
       (!watch_answered || {carrier, reading, stored} == '0)));

  // Trial lemma: the loaded context of a sending relay is its own
  localparam logic [2:0] LD_IDLE = 3'd0;
  localparam logic [2:0] LD_DRAIN = 3'd1;
  localparam logic [2:0] LD_WAIT = 3'd6;
  logic [9:0] ctx_own;
  always_comb begin
    logic stale_write;
    ctx_own = '1;
    // a) the chain of a watched relay runs on the watched upstream Sync
    for (int j = 0; j < JOBS; j++) begin
      if (carrier[j] && job_state[j] >= JS_TDIFF && job_state[j] <= JS_TX) begin
        if (!(context_domain == watch_domain && context_sequence == watch_ref &&
              (loader_state == LD_IDLE || loader_state == LD_DRAIN))) ctx_own[0] = 1'b0;
      end
      // b) current holders before the chain belong to the held Sync
      if (carrier[j] && !job_stale[j] && job_state[j] < JS_TDIFF &&
          (old[j] ? bank_sequence[watch_domain][job_gen[j]] : held_sequence[watch_domain]) != watch_ref)
        ctx_own[1] = 1'b0;
      if (reading[j] && held_sequence[watch_domain] != watch_ref) ctx_own[1] = 1'b0;
      // c) a stale record write is on the port and no record of it is stamped.
      // A job of an old relay waits in the record write state without
      // raising its write, and leaves once it is stale. A job of the current
      // relay that lost its port or record is stale with its relay still
      // current, and the context of that relay may then be ready.
      stale_write = job_stale[j] && job_state[j] == JS_RECORD_WRITE && ctx_locked &&
          ctx_locked_source == 3'(j + 2);
      if (stale_write && pd_state[job_port[j]][job_domain[j]] == PD_STAMPED) ctx_own[2] = 1'b0;
      if (stale_write && context_ready && context_domain == job_domain[j] &&
          context_gen == gen[context_domain] && job_gen[j] != gen[job_domain[j]])
        ctx_own[2] = 1'b0;
      for (int k = 0; k < JOBS; k++) begin
        if (k != j && stale_write && !job_stale[k] && !old[k] &&
            job_port[k] == job_port[j] && job_domain[k] == job_domain[j] &&
            (job_kind[k] == 2'(JOB_PORT) || job_kind[k] == 2'(JOB_RECORD)) &&
            job_state[k] >= JS_RECORD_READ && job_state[k] <= JS_TX)
          ctx_own[2] = 1'b0;
        // A stale write of the current generation under a ready context comes
        // from a job that lost its port, so no other job holds that port
        if (k != j && stale_write && !job_stale[k] && job_state[k] != JS_IDLE &&
            job_port[k] == job_port[j] && job_domain[k] == job_domain[j] &&
            job_gen[k] == job_gen[j] && job_gen[j] == gen[job_domain[j]] &&
            (job_kind[k] == 2'(JOB_PORT) || job_kind[k] == 2'(JOB_RECORD)) &&
            context_ready && context_domain == job_domain[j] && context_gen == job_gen[j])
          ctx_own[2] = 1'b0;
      end
      if (stale_write && job_gen[j] == gen[job_domain[j]] && context_ready &&
          context_domain == job_domain[j] && context_gen == job_gen[j] &&
          pd_state[job_port[j]][job_domain[j]] != PD_IDLE)
        ctx_own[2] = 1'b0;
    end
    if (stored && held_sequence[watch_domain] != watch_ref) ctx_own[1] = 1'b0;
    // d) a ready context of the current generation holds the held Sync
    if (context_ready && !(context_gen == gen[context_domain] ?
        context_sequence == held_sequence[context_domain] :
        context_sequence == bank_sequence[context_domain][context_gen])) ctx_own[3] = 1'b0;
    // e) word 0 of the bank of a paired relay holds its upstream sequenceId
    for (int d = 0; d < ND; d++) begin
      logic entries;
      entries = 1'b0;
      if (sync_state[d] == 2'(SS_PAIRED) && bank_sequence[d][gen[d]] != held_sequence[d])
        ctx_own[4] = 1'b0;
      if (relay_ok[d] && sync_state[d] != 2'(SS_PAIRED)) ctx_own[4] = 1'b0;
      // an old-relay entry names a bank other than the current one, whose word
      // 0 holds the entry's upstream sequenceId
      for (int p = 0; p < NP; p++) begin
        if (old_valid[p][d] && (old_bank[p][d] == gen[d] ||
            bank_sequence[d][old_bank[p][d]] != old_sequence[p][d])) ctx_own[4] = 1'b0;
        if (old_valid[p][d]) entries = 1'b1;
      end
      // so a reload never takes the anchor path of a grandmaster domain
      if ((sync_state[d] != 2'(SS_NONE) || entries) && !slave_valid[d]) ctx_own[4] = 1'b0;
    end
    // g) no Follow_Up job runs while the loader reloads
    for (int j = 0; j < JOBS; j++) begin
      if (loader_state >= 3'd4 && job_kind[j] == 2'(JOB_FUP) && job_state[j] != JS_IDLE)
        ctx_own[6] = 1'b0;
    end
    // h) the pairing write carries the held sequenceId
    if (sequencer >= 3'd2 && (context_sequence != held_sequence[pair_domain] ||
        sync_state[pair_domain] != 2'(SS_HELD)))
      ctx_own[7] = 1'b0;
    if (sequencer >= 3'd2 && loader_state != 3'd2) ctx_own[7] = 1'b0;
    if (sequencer == 3'd3 && bank_sequence[pair_domain][gen[pair_domain]] != held_sequence[pair_domain])
      ctx_own[7] = 1'b0;
    if (ctx_locked && ctx_locked_source == 3'd0 && sequencer < 3'd2)
      ctx_own[7] = 1'b0;
    if (ctx_locked && ctx_locked_source == 3'd1 && !(loader_state >= 3'd3 && loader_state <= 3'd6))
      ctx_own[7] = 1'b0;
    // i) a live Follow_Up job runs on the context of its own pairing
    for (int j = 0; j < JOBS; j++) begin
      if (job_kind[j] == 2'(JOB_FUP) && job_state[j] != JS_IDLE && !job_stale[j] &&
          sync_state[job_domain[j]] == 2'(SS_PAIRED) && !(context_domain == job_domain[j] &&
          context_sequence == held_sequence[job_domain[j]] && context_gen == job_gen[j]))
        ctx_own[8] = 1'b0;
      if (job_kind[j] == 2'(JOB_FUP) && job_state[j] != JS_IDLE &&
          !(loader_state == LD_IDLE || loader_state == LD_DRAIN || loader_state == 3'd3))
        ctx_own[8] = 1'b0;
      for (int k = j + 1; k < JOBS; k++) begin
        if (job_kind[j] == 2'(JOB_FUP) && job_state[j] != JS_IDLE &&
            job_kind[k] == 2'(JOB_FUP) && job_state[k] != JS_IDLE)
          ctx_own[8] = 1'b0;
      end
      // A Follow_Up job that is not stale belongs to the current relay, which
      // has no terms yet
      if (job_kind[j] == 2'(JOB_FUP) && job_state[j] != JS_IDLE &&
          (relay_ok[job_domain[j]] || (!job_stale[j] && (job_gen[j] != gen[job_domain[j]] ||
                                        sync_state[job_domain[j]] != 2'(SS_PAIRED)))))
        ctx_own[8] = 1'b0;
    end
    // j) the reload collects its words in order
    if (loader_state >= 3'd2 && context_ready) ctx_own[9] = 1'b0;
    if ((loader_state == LD_DRAIN || loader_state == 3'd4 || loader_state == 3'd2) &&
        read_pending && dest_kind != 2'd0)
      ctx_own[9] = 1'b0;
    if ((loader_state == 3'd4 && loader_got[0]) || (loader_state == 3'd5 && loader_got[1]) ||
        loader_state == 3'd7)
      ctx_own[9] = 1'b0;
    // k) nothing uses the context while it is handed over or reloaded
    for (int j = 0; j < JOBS; j++) begin
      if ((loader_state == 3'd2 || loader_state >= 3'd4) && job_state[j] > JS_RECORD_WRITE)
        ctx_own[9] = 1'b0;
    end
    // l) relay jobs past the record write run on their own loaded context
    for (int j = 0; j < JOBS; j++) begin
      if ((job_kind[j] == 2'(JOB_PORT) || job_kind[j] == 2'(JOB_RECORD)) &&
          job_state[j] >= JS_RECORD_READ && job_state[j] <= JS_TX) begin
        if (!(context_domain == job_domain[j] &&
              (loader_state == LD_IDLE || loader_state == LD_DRAIN)))
          ctx_own[0] = 1'b0;
        if (!job_stale[j] && !(context_gen == job_gen[j] &&
                               context_sequence == (old[j] ? bank_sequence[job_domain[j]][job_gen[j]] :
                                                    held_sequence[job_domain[j]])))
          ctx_own[0] = 1'b0;
      end
    end
    // m) the Follow_Up job of a pairing waits for its ingress word
    if (loader_state == 3'd3 && context_ingress_ok) ctx_own[9] = 1'b0;
    for (int j = 0; j < JOBS; j++) begin
      if (loader_state == 3'd3 && (job_state[j] >= JS_SERVO ||
          (job_kind[j] == 2'(JOB_FUP) && job_state[j] == JS_INGRESS_WRITE))) ctx_own[9] = 1'b0;
    end
    // f) a reload that got word 0 of its bank holds that word's sequenceId
    if ((loader_state == 3'd5 || loader_state == LD_WAIT) && loader_got[0] &&
        context_sequence != bank_sequence[loader_domain][loader_gen]) ctx_own[5] = 1'b0;
  end

  l_context :
  assert property (@(posedge clk) !rst_n || &ctx_own);

endmodule
