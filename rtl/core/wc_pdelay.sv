// Peer delay initiator and responder for every port, one measurement per port
// for all domains (common mean link delay service).
//
// One sequencer runs short jobs (a message, a transmit report, an interval
// tick or one step of a computation) against the per-port words of the pdelay
// RAM. It never waits for the ALU: every operation carries its port and step in
// the tag, the response is written back to the RAM, and the last response of a
// group queues the next computation step for that port. Ten ports can
// therefore have their arithmetic in flight together, and the responder fills
// its Pdelay_Resp and Pdelay_Resp_Follow_Up straight from the conversion result.
module wc_pdelay
  import wc_pkg::*;
  import wc_pdelay_pkg::*;
#(
    parameter wc_cfg_t CFG = WC_CFG_PRODUCT,
    parameter type rx_msg_t = wc_rx_msg_t,
    parameter type tx_req_t = wc_tx_req_t,
    parameter type tx_rpt_t = wc_tx_rpt_t,
    parameter type alu_req_t = wc_alu_req_t,
    parameter type alu_rsp_t = wc_alu_rsp_t,
    parameter type lookup_req_t = wc_pd_lookup_req_t,
    parameter type lookup_rsp_t = wc_pd_lookup_rsp_t,
    parameter type cnt_evt_t = wc_cnt_evt_t,
    localparam int unsigned NP = CFG.num_ports
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // The only synchronous use of rst_n is in the assertions' disable clauses.
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET
    // verilator lint_off UNUSEDSIGNAL
    // Only the peer delay registers and the header fields of a Pdelay message
    // are read; timer events carry a domain and stop bit we do not use.
    input wc_regs_t regs,
    input logic port_up[NP],

    input  logic    rx_valid,
    input  rx_msg_t rx,
    output logic    rx_ready,
    output logic    rx_hold,

    input logic        tmr_valid,
    input wc_tmr_evt_t tmr,
    // verilator lint_on UNUSEDSIGNAL

    output logic    tx_valid,
    output tx_req_t tx,
    input  logic    tx_ready,

    input logic rpt_valid,
    // verilator lint_off UNUSEDSIGNAL
    // Reports for us carry no domain, and their twoStepFlag is not needed.
    input tx_rpt_t rpt,
    // verilator lint_on UNUSEDSIGNAL
    output logic rpt_ready,

    output logic     alu_req_valid,
    output alu_req_t alu_req,
    input  logic     alu_req_ready,
    input  logic     alu_rsp_valid,
    input  alu_rsp_t alu_rsp,

    input  logic        lookup_valid,
    input  lookup_req_t lookup,
    output logic        lookup_ready,
    output logic        lookup_rsp_valid,
    output lookup_rsp_t lookup_rsp,

    output logic as_capable[NP],

    output logic     cnt_valid,
    output cnt_evt_t cnt,
    input  logic     cnt_ready,

    output logic [NUM_IRQ-1:0] irq_set
);

  // Per-port state
  logic fence[NP];
  logic fence_any;
  logic bank[NP];
  logic as_capable_q[NP];

  // RAM and its arbitration
  logic ram_en;
  logic ram_we;
  logic [ADDR_W-1:0] ram_addr;
  logic [RAM_W-1:0] ram_wdata;
  logic [RAM_W-1:0] ram_rdata;

  logic result_write;
  logic [ADDR_W-1:0] result_addr;
  logic [RAM_W-1:0] result_wdata;
  logic lookup_read;
  logic [ADDR_W-1:0] lookup_addr;
  logic seq_ram_en;
  logic seq_ram_we;
  logic [ADDR_W-1:0] seq_ram_addr;
  logic [RAM_W-1:0] seq_ram_wdata;
  logic seq_grant;
  logic seq_gate;

  assign seq_grant = !result_write && !lookup_read;

  always_comb begin
    ram_en = 1'b0;
    ram_we = 1'b0;
    ram_addr = seq_ram_addr;
    ram_wdata = result_wdata;
    if (result_write) begin
      ram_en   = 1'b1;
      ram_we   = 1'b1;
      ram_addr = result_addr;
    end else if (lookup_read) begin
      ram_en   = 1'b1;
      ram_addr = lookup_addr;
    end else if (seq_ram_en && seq_gate) begin
      ram_en = 1'b1;
      ram_we = seq_ram_we;
      ram_wdata = seq_ram_wdata;
    end
  end

  wc_ram_sp #(
      .WORDS(RAM_WORDS),
      .WIDTH(RAM_W)
  ) u_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // Read data of the sequencer: fresh from the RAM, or held once a step stalls
  logic rd_fresh;
  logic [RAM_W-1:0] rd_q;
  logic [RAM_W-1:0] rdv;

  assign rdv = rd_fresh ? ram_rdata : rd_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_fresh <= 1'b0;
    end else begin
      rd_fresh <= seq_grant && seq_gate && seq_ram_en && !seq_ram_we;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_fresh) rd_q <= ram_rdata;
  end

  // Step signals
  job_view_t job;
  step_cmd_t msg_cmd;
  step_cmd_t calc_cmd;
  step_cmd_t cmd;
  effects_t fx;
  logic live;
  logic offer_lost;
  logic fire;

  // ALU channel
  logic alu_ok;
  logic alu_start_ok;
  logic alu_idle;
  logic [PORT_W-1:0] rsp_port;
  logic rsp_tx_fill;
  logic rsp_tx_release;
  logic rsp_cont;
  cont_e rsp_cont_step;
  logic seq_alu_load;

  // Results of a fenced port are dropped until nothing is in flight. We issue
  // nothing new meanwhile, so a fence lasts at most one division.
  assign alu_start_ok = alu_ok && !fence_any;

  // Transmit register. A responder message reserves it before its conversion
  // is issued, because the ALU response cannot wait for a free register.
  logic txr_valid;
  logic txr_reserved;
  logic [PORT_W-1:0] txr_port;
  wc_tx_kind_e txr_kind;
  logic txr_parity;
  wc_tx_body_pdelay_t txr_body;
  logic tx_free;

  assign tx_free  = !txr_valid && !txr_reserved;
  assign tx_valid = txr_valid;

  always_comb begin
    tx = '0;
    tx.port_mask = MAX_PORTS'(1) << txr_port;
    tx.domain = '0;
    tx.kind = txr_kind;
    tx.cancel = 1'b0;
    tx.ref_id = {11'h000, txr_parity, txr_port};
    if (txr_kind != TXK_PDELAY_REQ) tx.body = TX_BODY_W'(txr_body);
  end

  // Counter event queue
  cnt_evt_t cnt_queue[CNT_DEPTH];
  logic [$clog2(CNT_DEPTH)-1:0] cnt_head;
  logic [$clog2(CNT_DEPTH)-1:0] cnt_tail;
  logic [CNT_COUNT_W-1:0] cnt_count;
  logic cnt_space;
  logic cnt_push;
  cnt_evt_t cnt_new;

  assign cnt_space = cnt_count != CNT_COUNT_W'(CNT_DEPTH);
  assign cnt_valid = cnt_count != '0;
  assign cnt = cnt_queue[cnt_head];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_head  <= '0;
      cnt_tail  <= '0;
      cnt_count <= '0;
      for (int i = 0; i < CNT_DEPTH; i++) cnt_queue[i] <= '0;
    end else begin
      if (cnt_push) begin
        cnt_queue[cnt_tail] <= cnt_new;
        cnt_tail <= cnt_tail + 1'b1;
      end
      if (cnt_valid && cnt_ready) cnt_head <= cnt_head + 1'b1;
      cnt_count <= cnt_count + CNT_COUNT_W'(cnt_push) - CNT_COUNT_W'(cnt_valid && cnt_ready);
    end
  end

  // Lookups for the Sync relay
  wc_pdelay_lookup #(
      .CFG(CFG),
      .lookup_req_t(lookup_req_t),
      .lookup_rsp_t(lookup_rsp_t)
  ) u_lookup (
      .clk(clk),
      .rst_n(rst_n),
      .lookup_valid(lookup_valid),
      .lookup(lookup),
      .lookup_ready(lookup_ready),
      .lookup_rsp_valid(lookup_rsp_valid),
      .lookup_rsp(lookup_rsp),
      .as_capable(as_capable_q),
      .result_write(result_write),
      .lookup_read(lookup_read),
      .lookup_addr(lookup_addr),
      .ram_rdata(ram_rdata)
  );

  // Sequencer job register
  op_e job_op;
  logic [PORT_W-1:0] job_port;
  logic [STEP_W-1:0] job_step;
  logic job_killed;
  logic job_flag;
  logic [32:0] rate_q;

  // Job selection and the state of the job's port
  logic cont_any;
  logic init_any;
  logic tick_any;
  logic [PORT_W-1:0] cont_port;
  logic [PORT_W-1:0] init_port;
  logic [PORT_W-1:0] tick_port;
  cont_e j_cont;
  logic j_up;
  logic j_fall;
  logic take_cont;
  logic take_init;
  logic take_tick;

  wc_pdelay_ports #(
      .CFG(CFG)
  ) u_ports (
      .clk(clk),
      .rst_n(rst_n),
      .regs(regs),
      .tmr_valid(tmr_valid),
      .tmr(tmr),
      .port_up(port_up),
      .job_op(job_op),
      .job_port(job_port),
      .job_step(job_step),
      .job_flag(job_flag),
      .rate_q(rate_q),
      .fx(fx),
      .job(job),
      .job_up(j_up),
      .job_fall(j_fall),
      .cont_any(cont_any),
      .init_any(init_any),
      .tick_any(tick_any),
      .cont_port(cont_port),
      .init_port(init_port),
      .tick_port(tick_port),
      .cont_next(j_cont),
      .take_cont(take_cont),
      .take_init(take_init),
      .take_tick(take_tick),
      .alu_idle(alu_idle),
      .rsp_cont(rsp_cont),
      .rsp_port(rsp_port),
      .rsp_cont_step(rsp_cont_step),
      .fence(fence),
      .fence_any(fence_any),
      .bank(bank),
      .as_capable(as_capable_q),
      .irq_set(irq_set)
  );

  wc_pdelay_msg_step #(
      .rx_msg_t(rx_msg_t),
      .tx_rpt_t(tx_rpt_t)
  ) u_msg_step (
      .regs(regs),
      .job(job),
      .rx(rx),
      .rpt(rpt),
      .rdv(rdv),
      .rd_q(rd_q),
      .ram_rdata(ram_rdata),
      .alu_start_ok(alu_start_ok),
      .tx_free(tx_free),
      .held_requester_clock(txr_body.requesting_port_id.clock_identity),
      .cmd(msg_cmd)
  );

  wc_pdelay_calc_step u_calc_step (
      .regs(regs),
      .job(job),
      .rdv(rdv),
      .rd_q(rd_q),
      .ram_rdata(ram_rdata),
      .alu_start_ok(alu_start_ok),
      .cmd(calc_cmd)
  );

  // A job whose port went down ends at once and only takes its input. A job
  // whose message offer was withdrawn before it took the message also ends at
  // once, without effect, because the receive dispatch offers that message
  // again later and the job then runs afresh.
  always_comb begin
    live = (job_op == OP_INIT) || (!job_killed && !j_fall && j_up);
    cmd = (job_op >= OP_C_START) ? calc_cmd : msg_cmd;
    offer_lost = cmd.needs_offer && !rx_valid;
    if (job_op != OP_IDLE && (!live || offer_lost)) begin
      cmd = '0;
      cmd.gate = 1'b1;
      cmd.fx.finish = 1'b1;
      cmd.fx.consume_rx = msg_cmd.needs_offer && rx_valid;
      cmd.fx.consume_rpt = job_op inside {OP_RPT_REQ, OP_RPT_RESP, OP_RPT_DISCARD};
    end
    seq_gate = job_op != OP_IDLE && cmd.gate;
    seq_ram_en = cmd.ram_en;
    seq_ram_we = cmd.ram_we;
    seq_ram_addr = word_addr(job_port, cmd.ram_word);
    seq_ram_wdata = cmd.ram_wdata;
    fire = seq_gate && (!seq_ram_en || seq_grant);
    fx = fire ? cmd.fx : '0;
    seq_alu_load = fx.alu_load;
    cnt_push = fx.cnt_push;
    cnt_new = '0;
    cnt_new.port = job_port;
    cnt_new.kind = CNT_DISCARD;
    cnt_new.msg_type = fx.cnt_msg_type;
    cnt_new.reason = fx.cnt_reason;
  end

  assign rx_ready  = fx.consume_rx;
  assign rpt_ready = fx.consume_rpt;

  wc_pdelay_alu_port #(
      .CFG(CFG),
      .alu_req_t(alu_req_t),
      .alu_rsp_t(alu_rsp_t)
  ) u_alu_port (
      .clk(clk),
      .rst_n(rst_n),
      .load(seq_alu_load),
      .load_op(fx.alu_op),
      .load_a_kind(fx.a_kind),
      .load_b_kind(fx.b_kind),
      .load_a(fx.a),
      .load_b(fx.b),
      .load_tag({job_port, fx.step}),
      .alu_ok(alu_ok),
      .idle(alu_idle),
      .alu_req_valid(alu_req_valid),
      .alu_req(alu_req),
      .alu_req_ready(alu_req_ready),
      .alu_rsp_valid(alu_rsp_valid),
      .alu_rsp(alu_rsp),
      .port_up(port_up),
      .fence(fence),
      .bank(bank),
      .result_write(result_write),
      .result_addr(result_addr),
      .result_wdata(result_wdata),
      .rsp_port(rsp_port),
      .rsp_cont(rsp_cont),
      .rsp_cont_step(rsp_cont_step),
      .rsp_tx_fill(rsp_tx_fill),
      .rsp_tx_release(rsp_tx_release)
  );

  // Next job, by priority: computation, port initialization, report, message, tick
  logic seq_run;
  op_e start_op;
  logic [PORT_W-1:0] start_port;
  logic rpt_startable;
  logic rx_startable;

  always_comb begin
    rpt_startable = rpt_valid && (rpt.kind != TXK_PDELAY_RESP || tx_free);
    rx_startable = rx_valid && cnt_space && (rx.msg_type != MSG_PDELAY_REQ || tx_free);
    start_op = OP_IDLE;
    start_port = job_port;
    take_cont = 1'b0;
    take_init = 1'b0;
    take_tick = 1'b0;
    if (!seq_run || job_op != OP_IDLE) begin
      start_op = OP_IDLE;
    end else if (cont_any) begin
      take_cont  = 1'b1;
      start_port = cont_port;
      case (j_cont)
        C_START: start_op = OP_C_START;
        C_RATE:  start_op = OP_C_RATE;
        C_DIV:   start_op = OP_C_DIV;
        C_MLD:   start_op = OP_C_MLD;
        C_SUM:   start_op = OP_C_SUM;
        C_THR:   start_op = OP_C_THR;
        default: start_op = OP_C_COMMIT;
      endcase
    end else if (init_any) begin
      take_init  = 1'b1;
      start_port = init_port;
      start_op   = OP_INIT;
    end else if (rpt_startable) begin
      start_port = rpt.port;
      if (32'(rpt.port) >= NP) start_op = OP_RPT_DISCARD;
      else if (rpt.kind == TXK_PDELAY_REQ) start_op = OP_RPT_REQ;
      else if (rpt.kind == TXK_PDELAY_RESP) start_op = OP_RPT_RESP;
      else start_op = OP_RPT_DISCARD;
    end else if (rx_startable) begin
      start_port = rx.port;
      if (32'(rx.port) >= NP) start_op = OP_RX_DISCARD;
      else if (rx.msg_type == MSG_PDELAY_REQ) start_op = OP_RX_REQ;
      else if (rx.msg_type == MSG_PDELAY_RESP) start_op = OP_RX_RESP;
      else if (rx.msg_type == MSG_PDELAY_RESP_FUP) start_op = OP_RX_FUP;
      else start_op = OP_RX_DISCARD;
    end else if (tick_any && tx_free && cnt_space) begin
      take_tick  = 1'b1;
      start_port = tick_port;
      start_op   = OP_TICK;
    end
  end

  // Sequencer registers

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_run <= 1'b0;
      job_op <= OP_IDLE;
      job_port <= '0;
      job_step <= '0;
      job_killed <= 1'b0;
      job_flag <= 1'b0;
      rate_q <= '0;
    end else begin
      seq_run <= 1'b1;
      if (fx.set_rate_q) rate_q <= fx.new_rate_q;
      if (fx.set_flag) job_flag <= fx.new_flag;
      if (j_fall) job_killed <= 1'b1;

      if (job_op == OP_IDLE) begin
        job_step <= '0;
        job_killed <= 1'b0;
        job_op <= start_op;
        job_port <= start_port;
      end else if (fx.finish) begin
        job_op <= OP_IDLE;
      end else if (fire) begin
        job_step <= job_step + 1'b1;
      end
    end
  end

  // Offer hold. A Pdelay_Resp or Pdelay_Resp_Follow_Up job takes its message
  // only after RAM and ALU steps, later than the dispatch may withdraw an
  // offer, so the dispatch keeps the offer while such a job runs.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_hold <= 1'b0;
    end else if (job_op == OP_IDLE) begin
      rx_hold <= start_op inside {OP_RX_RESP, OP_RX_FUP};
    end else if (fx.finish) begin
      rx_hold <= 1'b0;
    end
  end

  // Transmit register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      txr_valid <= 1'b0;
      txr_reserved <= 1'b0;
      txr_port <= '0;
      txr_kind <= TXK_PDELAY_REQ;
      txr_parity <= 1'b0;
      txr_body <= '0;
    end else begin
      if (txr_valid && tx_ready) txr_valid <= 1'b0;
      if (fx.tx_load) begin
        txr_valid <= !fx.tx_reserve;
        txr_reserved <= fx.tx_reserve;
        txr_port <= job_port;
        txr_kind <= fx.tx_kind;
        txr_parity <= !job.parity;
        txr_body <= fx.tx_body;
      end
      if (rsp_tx_release) txr_reserved <= 1'b0;
      if (rsp_tx_fill) begin
        txr_reserved <= 1'b0;
        txr_valid <= 1'b1;
        txr_body.timestamp.sec <= alu_rsp.result[93:46];
        txr_body.timestamp.ns <= {2'b00, alu_rsp.result[45:16]};
        txr_body.correction_frac <= alu_rsp.result[15:0];
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NP; p++) as_capable[p] = as_capable_q[p];
  end

  // Assertions
`ifndef SYNTHESIS
  a_tx_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_valid && !tx_ready |=> tx_valid && $stable(
      tx
  ));

  a_cnt_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      cnt_valid && !cnt_ready |=> cnt_valid && $stable(
      cnt
  ));

  a_tx_one_port :
  assert property (@(posedge clk) disable iff (!rst_n) tx_valid |-> $onehot(tx.port_mask));

  a_tx_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(txr_valid && txr_reserved));

  a_tx_load_when_free :
  assert property (@(posedge clk) disable iff (!rst_n) fx.tx_load |-> tx_free);

  a_cnt_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) cnt_push |-> cnt_space);

  // Every Pdelay_Req taken on a port that is up is answered in the cycle it is
  // taken, and a Pdelay_Resp is asked for in no other cycle
  a_rx_take_offered :
  assert property (@(posedge clk) disable iff (!rst_n) rx_ready |-> rx_valid);

  a_resp_with_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      fx.tx_load && fx.tx_kind == TXK_PDELAY_RESP |->
      rx_valid && rx_ready && rx.msg_type == MSG_PDELAY_REQ);

  a_request_answered :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_valid && rx_ready && job_op == OP_RX_REQ && live |->
      fx.tx_load && fx.tx_kind == TXK_PDELAY_RESP);

  // Offer hold
  localparam int unsigned HOLD_MAX = 512;

  a_hold_in_offer :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(rx_hold) |-> $past(rx_valid));

  a_hold_is_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_hold == (job_op inside {OP_RX_RESP, OP_RX_FUP}));

  // HOLD_MAX bounds a Pdelay_Resp job, the longer one. Its three RAM steps
  // wait behind at most 15 result writes and lookups that take two cycles in
  // three (24 cycles). Its two ALU loads wait for a fence and for requests of
  // ours that may wait for a division of another client and then for our own
  // (3 x 36 cycles), and for two grants. With a grant within 64 cycles that is
  // 260 cycles. The ALU does not specify how long a grant may take, so we keep
  // margin.
  a_hold_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(rx_hold) |-> ##[1:HOLD_MAX] !rx_hold);

  a_resp_has_reservation :
  assert property (@(posedge clk) disable iff (!rst_n)
      alu_rsp_valid && alu_rsp.tag[3:0] == S_RESP |-> txr_reserved);
`endif

endmodule
