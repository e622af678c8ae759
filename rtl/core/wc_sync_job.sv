// One job slot of the Sync relay. A job runs one chain of ALU operations
// (ingress conversion, one port's Follow_Up, a domain's Follow_Up terms, or
// the one-step prepare of a domain's Sync), keeps its own intermediate values
// and raises its requests to the shared ALU, context, lookup and transmit
// ports, where wc_sync arbitrates. The slot holds one operand register pair,
// so a chain never needs a free ALU request register to accept a response.
module wc_sync_job
  import wc_pkg::*;
  import wc_sync_pkg::*;
#(
    parameter type alu_req_t = wc_alu_req_t,
    parameter type alu_rsp_t = wc_alu_rsp_t,
    parameter type ctx_req_t = wc_ctx_req_t,
    parameter type ctx_rsp_t = wc_ctx_rsp_t,
    parameter type lookup_rsp_t = wc_pd_lookup_rsp_t,
    parameter int unsigned INDEX = 0
) (
    input logic clk,
    // Waiver: rst_n also disables the assertions
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */
    // Waiver: only the port latencies are used
    /* verilator lint_off UNUSEDSIGNAL */
    input wc_regs_t regs,
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic                              start_valid,
    input  wc_sync_job_start_t                start,
    output logic                              busy,
    output wc_sync_job_kind_e                 kind,
    output logic               [  PORT_W-1:0] port,
    output logic               [DOMAIN_W-1:0] domain,
    output logic               [   GEN_W-1:0] gen,
    input  logic                              old,
    output logic                              record_access,
    output logic                              context_wait,
    input  logic                              live,
    input  logic                              stale,
    output logic                              uses_context,
    output logic                              sending,

    input logic                     context_ok,
    input logic                     context_rate_ok,
    input logic                     context_base_ok,
    input logic                     context_ingress_ok,
    input wc_time_t                 context_ingress,
    input wc_ts80_t                 context_origin,
    input logic     [         15:0] context_sequence,
    input wc_dur_t                  context_base,
    input wc_rate_t                 context_rate,
    input logic                     origin_word_ok,
    input logic     [MAX_PORTS-1:0] slot_mask,

    output logic     alu_want,
    output logic     alu_onestep,
    output alu_req_t alu_req,
    input  logic     alu_grant,
    input  logic     alu_rsp_valid,
    // Waiver: the job index bits of the tag were decoded by wc_sync
    /* verilator lint_off UNUSEDSIGNAL */
    input  alu_rsp_t alu_rsp,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic     ctx_want,
    output ctx_req_t ctx_req,
    input  logic     ctx_grant,
    input  logic     ctx_held,
    input  logic     ctx_rsp_valid,
    // Waiver: a record uses the low 112 bits of its word
    /* verilator lint_off UNUSEDSIGNAL */
    input  ctx_rsp_t ctx_rsp,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic        lookup_want,
    input  logic        lookup_grant,
    input  logic        lookup_rsp_valid,
    // Waiver: the slave port of a domain always has a measurement, see the specification
    /* verilator lint_off UNUSEDSIGNAL */
    input  lookup_rsp_t lookup_rsp,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic                                tx_want,
    output wc_dur_t                             tx_correction,
    output logic                [         15:0] tx_sequence_id,
    output logic                                tx_one_step,
    output logic                                tx_origin,
    output wc_ts80_t                            tx_origin_time,
    output wc_rate_t                            tx_rate,
    output wc_tx_body_onestep_t                 tx_slot,
    output logic                [MAX_PORTS-1:0] tx_port_mask,
    input  logic                                tx_grant,
    input  logic                                tx_shown,
    input  logic                                tx_handed_back,

    output logic     context_base_write,
    output logic     context_base_final,
    output wc_dur_t  context_base_wdata,
    output logic     context_rate_write,
    output wc_rate_t context_rate_wdata,

    output logic ingress_done,
    output logic stamped,
    output logic port_end,
    output logic slot_sent,
    output logic fup_done,
    output logic servo_valid
);

  typedef enum logic [5:0] {
    JS_IDLE,
    JS_CONV,
    JS_CONV_WAIT,
    JS_INGRESS_WRITE,
    JS_RECORD_WRITE,
    JS_RECORD_READ,
    JS_RECORD_WAIT,
    JS_TDIFF,
    JS_TDIFF_WAIT,
    JS_SCALE,
    JS_OFFSET,
    JS_PAIR_WAIT,
    JS_SUM,
    JS_SUM_WAIT,
    JS_TX_CHECK,
    JS_TX,
    JS_RETRY,
    JS_LOOKUP,
    JS_LOOKUP_WAIT,
    JS_LINK,
    JS_RATE,
    JS_RATE_WAIT,
    JS_DIFF,
    JS_DIFF_WAIT,
    JS_LINK_SCALE,
    JS_TERMS_WAIT,
    JS_BASE,
    JS_BASE_WAIT,
    JS_SERVO,
    JS_BASE_WRITE,
    JS_STEP,
    JS_LANE,
    JS_SLOT_WAIT
  } state_e;

  localparam logic [6:0] RATE_SHIFT = 7'd41;
  localparam logic [3:0] TAG_INDEX = 4'(INDEX);

  state_e                    state;
  state_e                    state_next;
  logic        [VALUE_W-1:0] value;
  logic        [       15:0] sequence_id;
  logic        [        4:0] got;
  logic        [        4:0] got_rsp;
  logic        [        4:0] got_now;
  wc_sync_op_e               rsp_op;
  logic        [  ALU_W-1:0] rsp_result;
  logic                      write_drop;
  logic                      one_step;
  logic                      origin;
  wc_time_t                  anchor_time;
  logic        [  ALU_W-1:0] rate_factor;
  wc_ts80_t                  origin_ts;

  assign busy = state != JS_IDLE;
  assign alu_onestep = one_step;

  // 1 + r / 2^41 as a 2^30 fixed-point factor, for the one-step step and lane terms
  assign rate_factor = {{(ALU_W - 32) {1'b0}}, 32'h4000_0000 + 32'($signed(context_rate) >>> 11)};
  assign rsp_op = wc_sync_op_e'(alu_rsp.tag[7:4]);

  // A grandmaster domain's context holds its anchor: local time as ingress,
  // rate as rate, domain time as origin with the fraction in base
  assign anchor_time = {context_origin.sec, context_origin.ns[29:0], context_base[15:0]};
  assign rsp_result = alu_rsp.result;

  // A stale job raises no new context write, because a newer relay of its
  // domain may write the same word first. A write already raised is finished.
  assign write_drop = stale && !ctx_held;

  function automatic logic [ALU_W-1:0] extend_dur(input logic [63:0] duration);
    return {{(ALU_W - 64) {duration[63]}}, duration};
  endfunction

  function automatic logic [ALU_W-1:0] extend_rate(input logic [31:0] rate);
    return {{(ALU_W - 32) {rate[31]}}, rate};
  endfunction

  function automatic logic [ALU_W-1:0] extend_time(input logic [TIME_W-1:0] time_value);
    return {{(ALU_W - TIME_W) {1'b0}}, time_value};
  endfunction

  // Rate offsets saturate to 32 bits
  function automatic wc_rate_t saturate_rate(input logic [ALU_W-1:0] sum);
    if (!sum[ALU_W-1] && sum[ALU_W-2:31] != '0) return 32'h7FFF_FFFF;
    if (sum[ALU_W-1] && sum[ALU_W-2:31] != '1) return 32'h8000_0000;
    return sum[31:0];
  endfunction

  // Requests
  always_comb begin
    alu_want = 1'b0;
    alu_req = '0;
    alu_req.tag = {4'(OP_CONV), TAG_INDEX};
    ctx_want = 1'b0;
    ctx_req = '0;
    lookup_want = 1'b0;
    tx_want = 1'b0;
    servo_valid = 1'b0;

    unique case (state)
      JS_CONV: begin
        alu_want   = 1'b1;
        alu_req.op = ALU_CONV;
        alu_req.a  = {{(ALU_W - $bits(wc_raw_ts_t)) {1'b0}}, value[$bits(wc_raw_ts_t)-1:0]};
        for (int p = 0; p < MAX_PORTS; p++) begin
          if (port == PORT_W'(p)) begin
            alu_req.b = (kind == JOB_INGRESS) ? extend_rate(regs.ingress_latency[p]) :
                extend_rate(regs.egress_latency[p]);
          end
        end

        // A prepare converts its start count and looks ONESTEP_LEAD counts
        // ahead. The egress latency is the port's own and the shim adds it.
        if (one_step) begin
          alu_req.b = {
            {(ALU_W - INCREMENT_W - ONESTEP_LEAD_LOG) {1'b0}},
            regs.lclk_increment,
            {ONESTEP_LEAD_LOG{1'b0}}
          };
        end
      end
      JS_TDIFF: begin
        alu_want = 1'b1;
        alu_req.op = ALU_TDIFF;
        alu_req.a = extend_time(value[TIME_W-1:0]);
        alu_req.b = extend_time(context_ingress);
        alu_req.tag = {4'(OP_TDIFF), TAG_INDEX};
      end
      JS_SCALE: begin
        alu_want = 1'b1;
        alu_req.op = ALU_MUL;
        alu_req.a = extend_dur(value[63:0]);
        alu_req.b = extend_rate(context_rate);
        alu_req.shift = RATE_SHIFT;
        alu_req.tag = {4'(OP_SCALE), TAG_INDEX};
      end
      JS_OFFSET: begin
        alu_want = 1'b1;
        alu_req.op = ALU_ADD;
        alu_req.a = extend_dur(value[63:0]);
        alu_req.b = extend_dur(context_base);
        alu_req.tag = {4'(OP_OFFSET), TAG_INDEX};
      end
      JS_SUM: begin
        alu_want = 1'b1;
        alu_req.op = ALU_ADD;
        alu_req.a = extend_dur(value[63:0]);
        alu_req.b = one_step ? {{(ALU_W - SCALE_W) {value[OS_LANE_LSB+SCALE_W-1]}},
                                value[OS_LANE_LSB+:SCALE_W]} : extend_dur(value[127:64]);
        alu_req.tag = {4'(OP_SUM), TAG_INDEX};
      end
      JS_STEP: begin
        alu_want = 1'b1;
        alu_req.op = ALU_MUL;
        alu_req.a = {{(ALU_W - INCREMENT_W) {1'b0}}, regs.lclk_increment};
        alu_req.b = rate_factor;
        alu_req.shift = 7'd30;
        alu_req.tag = {4'(OP_STEP), TAG_INDEX};

        // Domain time of the egress instant, or of the reference count
        if (origin && !got[4]) begin
          alu_req.op = ALU_TSUM;
          alu_req.a = extend_time(anchor_time);
          alu_req.b = extend_dur(value[63:0]);
          alu_req.shift = '0;
          alu_req.tag = {4'(OP_ORIGIN), TAG_INDEX};
        end
      end
      JS_LANE: begin
        alu_want = 1'b1;
        alu_req.op = ALU_MUL;
        alu_req.a = {{(ALU_W - 32) {1'b0}}, LANE4_SCALED};
        alu_req.b = rate_factor;
        alu_req.shift = 7'd30;
        alu_req.tag = {4'(OP_LANE), TAG_INDEX};
      end
      JS_LINK: begin
        alu_want = 1'b1;
        alu_req.op = ALU_ADD;
        alu_req.a = extend_dur(context_base);
        alu_req.b = extend_dur(value[63:0]);
        alu_req.tag = {4'(OP_LINK), TAG_INDEX};
      end
      JS_DIFF: begin
        alu_want = 1'b1;
        alu_req.op = ALU_SUB;
        alu_req.a = extend_rate(context_rate);
        alu_req.b = extend_rate(value[95:64]);
        alu_req.tag = {4'(OP_DIFF), TAG_INDEX};
      end
      JS_LINK_SCALE: begin
        alu_want = 1'b1;
        alu_req.op = ALU_MUL;
        alu_req.a = extend_dur(value[63:0]);
        alu_req.b = extend_rate(value[127:96]);
        alu_req.shift = RATE_SHIFT;
        alu_req.tag = {4'(OP_LINK_SCALE), TAG_INDEX};
      end
      JS_RATE: begin
        alu_want = 1'b1;
        alu_req.op = ALU_ADD;
        alu_req.a = extend_rate(context_rate);
        alu_req.b = extend_rate(value[95:64]);
        alu_req.tag = {4'(OP_RATE), TAG_INDEX};
      end
      JS_BASE: begin
        alu_want = 1'b1;
        alu_req.op = ALU_ADD;
        alu_req.a = extend_dur(context_base);
        alu_req.b = extend_dur(value[63:0]);
        alu_req.tag = {4'(OP_BASE), TAG_INDEX};
      end
      JS_INGRESS_WRITE: begin
        ctx_want = !write_drop;
        ctx_req.write = 1'b1;
        ctx_req.addr = ctx_relay_addr(domain, gen, 1'b1);
        ctx_req.wdata[TIME_W-1:0] = value[TIME_W-1:0];
        ctx_req.wdata[BANK_SEQUENCE_LSB+:16] = sequence_id;

        // The Follow_Up job keeps its terms in word 1 of its bank, where a
        // reload finds them after the next pairing has rewritten domain word 2
        if (kind == JOB_FUP) begin
          ctx_req.wdata[TIME_W-1:0] = context_ingress;
          ctx_req.wdata[BANK_SEQUENCE_LSB+:16] = context_sequence;
          ctx_req.wdata[BANK_BASE_LSB+:64] = context_base;
          ctx_req.wdata[BANK_RATE_LSB+:32] = context_rate;
        end

        // A grandmaster sends a Follow_Up information TLV of zeros, from word 0
        // of the origination's bank. A one-step prepare writes domain word 0
        // with the originTimestamp of its frames.
        if (origin) begin
          ctx_req.addr = ctx_relay_addr(domain, gen, 1'b0);
          ctx_req.wdata = '0;
          ctx_req.wdata[W0_SEQUENCE_LSB+:16] = sequence_id;
          if (one_step) begin
            ctx_want = !write_drop && origin_word_ok;
            ctx_req.addr = ctx_domain_addr(domain, 2'd0);
            ctx_req.wdata[W0_ORIGIN_LSB+:80] = origin_ts;
          end
        end
      end
      JS_RECORD_WRITE: begin
        ctx_want = !write_drop && !old;
        ctx_req.write = 1'b1;
        ctx_req.addr = ctx_pd_addr(port, domain, 2'd2);
        ctx_req.wdata[TIME_W-1:0] = value[TIME_W-1:0];
        ctx_req.wdata[REC_SEQUENCE_LSB+:16] = sequence_id;
        ctx_req.wdata[REC_GEN_LSB+:GEN_W] = gen;
      end
      JS_RECORD_READ: begin
        ctx_want = 1'b1;
        ctx_req.addr = ctx_pd_addr(port, domain, 2'd2);
      end
      JS_BASE_WRITE: begin
        ctx_want = !(one_step && write_drop);
        ctx_req.write = 1'b1;
        ctx_req.addr = ctx_domain_addr(domain, 2'd2);
        ctx_req.wdata[63:0] = one_step ? '0 : context_base;
        ctx_req.wdata[W2_RATE_LSB+:32] = context_rate;
      end
      JS_LOOKUP: lookup_want = 1'b1;
      JS_TX: tx_want = 1'b1;
      JS_SERVO: servo_valid = 1'b1;
      default: ;
    endcase
  end

  assign tx_sequence_id = sequence_id;

  // A prepare keeps the port mask of its request in the sequenceId register,
  // which it does not need once its origin word is written
  assign tx_port_mask = sequence_id[MAX_PORTS-1:0];
  assign tx_one_step = one_step;
  assign tx_origin = origin;

  // An originated Follow_Up keeps the rate of its first offer, because a
  // reload after a hand-back takes the anchor as it is then
  assign tx_rate = value[127:96];

  // An originated Follow_Up carries whole nanoseconds in the origin and the
  // fraction in the correction
  always_comb begin
    wc_time_t egress_domain_time;
    egress_domain_time = value[TIME_W-1:0];
    tx_origin_time.sec = egress_domain_time.sec;
    tx_origin_time.ns = 32'(egress_domain_time.ns);
    tx_correction = origin ? 64'(egress_domain_time.frac) : value[63:0];
  end

  assign origin_ts = tx_origin_time;

  always_comb begin
    tx_slot = '0;
    tx_slot.prepared = value[63:0];
    tx_slot.step = 32'(value[OS_STEP_LSB+:STEP_W]);
    tx_slot.one_step = 1'b1;
    tx_slot.ref_count = value[OS_REF_LSB+:COUNT_W];
    tx_slot.lane_term = 32'(value[OS_LANE_LSB+:LANE_TERM_W]);
  end

  // A prepare holds the loaded context from its start
  assign uses_context = (one_step && state inside {JS_CONV, JS_CONV_WAIT, JS_INGRESS_WRITE}) ||
      (kind == JOB_FUP && state == JS_INGRESS_WRITE) ||
      state inside {JS_RECORD_READ, JS_RECORD_WAIT, JS_TDIFF, JS_TDIFF_WAIT, JS_SCALE, JS_OFFSET,
                    JS_PAIR_WAIT, JS_SUM, JS_SUM_WAIT, JS_TX_CHECK, JS_TX, JS_LOOKUP,
                    JS_LOOKUP_WAIT, JS_LINK, JS_RATE, JS_RATE_WAIT, JS_DIFF, JS_DIFF_WAIT,
                    JS_LINK_SCALE, JS_TERMS_WAIT, JS_BASE, JS_BASE_WAIT, JS_SERVO, JS_BASE_WRITE,
                    JS_STEP, JS_LANE, JS_SLOT_WAIT};
  assign sending = state inside {JS_TX_CHECK, JS_TX};
  assign record_access = state inside {JS_RECORD_WRITE, JS_RECORD_READ};

  // A job of an old relay waits in its record write state, and a job whose
  // Follow_Up was handed back waits in its own state, until its relay is loaded
  assign context_wait = (state == JS_RECORD_WRITE && old) || state == JS_RETRY;

  // Context writes of the domain terms
  assign context_base_write = alu_rsp_valid && (rsp_op == OP_LINK || rsp_op == OP_BASE);
  assign context_base_wdata = rsp_result[63:0];
  assign context_base_final = alu_rsp_valid && rsp_op == OP_BASE;
  assign context_rate_write = alu_rsp_valid && rsp_op == OP_RATE;
  assign context_rate_wdata = saturate_rate(rsp_result);

  // Events to the relay state
  assign ingress_done = state == JS_INGRESS_WRITE && ctx_grant && kind == JOB_INGRESS;
  assign stamped = state == JS_RECORD_WRITE && ctx_grant;
  assign fup_done = state == JS_INGRESS_WRITE && ctx_grant && kind == JOB_FUP;

  // Results in, with the one arriving now, so a chain goes on in the cycle
  // after the result is written
  always_comb begin
    got_rsp = '0;
    if (alu_rsp_valid) begin
      unique case (rsp_op)
        OP_SCALE, OP_LINK: got_rsp[0] = 1'b1;
        OP_OFFSET, OP_LINK_SCALE, OP_SUM: got_rsp[1] = 1'b1;
        OP_RATE, OP_STEP: got_rsp[2] = 1'b1;
        OP_BASE, OP_LANE: got_rsp[3] = 1'b1;
        OP_DIFF, OP_ORIGIN: got_rsp[4] = 1'b1;
        default: ;
      endcase
    end
    got_now = got | got_rsp;
  end

  // Next state
  always_comb begin
    state_next = state;
    port_end   = 1'b0;
    slot_sent  = 1'b0;
    unique case (state)
      JS_IDLE: ;
      JS_CONV: if (alu_grant) state_next = JS_CONV_WAIT;
      JS_CONV_WAIT:
      if (alu_rsp_valid) begin
        if (!live) begin
          state_next = JS_IDLE;
        end else if (kind == JOB_INGRESS) begin
          state_next = JS_INGRESS_WRITE;
        end else if (context_ok || one_step) begin
          state_next = JS_TDIFF;
        end else begin
          state_next = JS_RECORD_WRITE;
        end
      end
      JS_INGRESS_WRITE:
      if (kind == JOB_PORT) begin
        if (ctx_grant) state_next = JS_BASE_WRITE;
        else if (write_drop) state_next = JS_IDLE;
      end else if (ctx_grant || write_drop) begin
        state_next = JS_IDLE;
      end
      JS_RECORD_WRITE:
      if (ctx_grant || write_drop) state_next = JS_IDLE;
      else if (old && live && context_ok) state_next = JS_TDIFF;
      JS_RECORD_READ: if (ctx_grant) state_next = JS_RECORD_WAIT;
      JS_RECORD_WAIT:
      if (ctx_rsp_valid) begin
        if (live) begin
          state_next = JS_TDIFF;
        end else begin
          state_next = JS_IDLE;
          port_end   = 1'b1;
        end
      end
      JS_TDIFF: if (alu_grant) state_next = JS_TDIFF_WAIT;
      JS_TDIFF_WAIT:
      if (alu_rsp_valid) begin
        if (alu_rsp.overflow) begin
          state_next = JS_IDLE;
          port_end   = 1'b1;
        end else begin
          state_next = (one_step && !origin) ? JS_RATE_WAIT : JS_SCALE;
        end
      end
      JS_SCALE: if (alu_grant) state_next = (origin || one_step) ? JS_PAIR_WAIT : JS_OFFSET;
      JS_OFFSET: if (alu_grant) state_next = one_step ? JS_SUM_WAIT : JS_PAIR_WAIT;
      JS_PAIR_WAIT:
      if (got_now[1:0] == 2'b11 || ((origin || one_step) && got_now[0])) state_next = JS_SUM;
      JS_SUM: if (alu_grant) state_next = (one_step && !origin) ? JS_STEP : JS_SUM_WAIT;
      JS_SUM_WAIT: if (alu_rsp_valid) state_next = origin ? JS_STEP : JS_TX_CHECK;
      JS_STEP: if (alu_grant) state_next = (origin && !got[4]) ? JS_SLOT_WAIT : JS_LANE;
      JS_LANE: if (alu_grant) state_next = JS_SLOT_WAIT;
      JS_SLOT_WAIT:
      if (!origin) begin
        if (got_now[3:1] == 3'b111 && !live) state_next = JS_IDLE;
        else if (got_now[3:1] == 3'b111 && context_base_ok) state_next = JS_OFFSET;
      end else if (got[4]) begin
        if (got[3:2] == 2'b11) state_next = JS_TX_CHECK;
      end else if (alu_rsp_valid) begin
        if (alu_rsp.overflow) begin
          state_next = JS_IDLE;
          port_end   = 1'b1;
        end else begin
          state_next = one_step ? JS_INGRESS_WRITE : JS_TX_CHECK;
        end
      end
      JS_TX_CHECK:
      if (!live || (one_step && slot_mask == '0)) begin
        state_next = JS_IDLE;
        port_end   = 1'b1;
      end else if (!origin || origin_word_ok) begin
        state_next = JS_TX;
      end

      // A prepare whose domain was cleared before its request was shown
      // leaves, so its slots are never loaded after the withdrawal
      JS_TX:
      if (tx_grant) begin
        state_next = JS_IDLE;
        port_end   = !one_step;
        slot_sent  = one_step;
      end else if (tx_handed_back) begin
        state_next = JS_RETRY;
      end else if (one_step && !live && !tx_shown) begin
        state_next = JS_IDLE;
        port_end   = 1'b1;
      end

      // A handed-back Follow_Up leaves the loaded context to others until its
      // own relay is loaded again
      JS_RETRY:
      if (!live) begin
        state_next = JS_IDLE;
        port_end   = 1'b1;
      end else if (context_ok) begin
        state_next = JS_TX_CHECK;
      end
      JS_LOOKUP: if (lookup_grant) state_next = JS_LOOKUP_WAIT;
      JS_LOOKUP_WAIT: if (lookup_rsp_valid) state_next = JS_LINK;
      JS_LINK: if (alu_grant) state_next = JS_RATE;
      JS_RATE: if (alu_grant) state_next = JS_RATE_WAIT;
      // A relay prepare waits here for the rate of its pairing
      JS_RATE_WAIT:
      if (one_step) begin
        if (!live) state_next = JS_IDLE;
        else if (context_rate_ok) state_next = JS_SCALE;
      end else if (got_now[2]) begin
        state_next = JS_DIFF;
      end
      JS_DIFF: if (alu_grant) state_next = JS_DIFF_WAIT;
      JS_DIFF_WAIT: if (got_now[4]) state_next = JS_LINK_SCALE;
      JS_LINK_SCALE: if (alu_grant) state_next = JS_TERMS_WAIT;
      JS_TERMS_WAIT: if (got_now[1:0] == 2'b11) state_next = JS_BASE;
      JS_BASE: if (alu_grant) state_next = JS_BASE_WAIT;
      JS_BASE_WAIT:
      if (got_now[3:2] == 2'b11 && context_ingress_ok) begin
        state_next = live ? JS_SERVO : JS_IDLE;
      end
      JS_SERVO: state_next = JS_BASE_WRITE;
      JS_BASE_WRITE:
      if (kind == JOB_FUP) begin
        if (ctx_grant) state_next = JS_INGRESS_WRITE;
      end else if (ctx_grant) begin
        state_next = JS_STEP;
      end else if (write_drop) begin
        state_next = JS_IDLE;
      end
      default: state_next = JS_IDLE;
    endcase

    // Every end of a prepare other than its request releases its ports
    if (one_step && state != JS_IDLE && state_next == JS_IDLE) port_end = !slot_sent;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state    <= JS_IDLE;
      got      <= '0;
      kind     <= JOB_INGRESS;
      port     <= '0;
      domain   <= '0;
      gen      <= '0;
      one_step <= 1'b0;
      origin   <= 1'b0;
    end else begin
      // The job's control fields are reset: other units decode them from
      // every job slot, started or not, and must never see them unknown
      if (start_valid) begin
        kind     <= start.kind;
        port     <= start.port;
        domain   <= start.domain;
        gen      <= start.gen;
        one_step <= start.one_step;
        origin   <= start.origin;
      end

      if (start_valid) begin
        unique case (start.kind)
          JOB_INGRESS: state <= start.origin ? JS_INGRESS_WRITE : JS_CONV;
          JOB_PORT: state <= JS_CONV;
          JOB_RECORD: state <= JS_RECORD_READ;
          default: state <= JS_LOOKUP;
        endcase
      end else begin
        state <= state_next;
      end

      if (start_valid) begin
        got <= '0;
      end else begin
        got <= got_now;
      end
    end
  end

  // Job operands, no reset: read only while the job is busy
  always_ff @(posedge clk) begin
    if (start_valid) begin
      sequence_id                <= start.sequence_id;
      value                      <= {{(VALUE_W - $bits(wc_raw_ts_t)) {1'b0}}, start.raw_ts};
      value[OS_REF_LSB+:COUNT_W] <= start.raw_ts.count + COUNT_W'(1 << ONESTEP_LEAD_LOG);
    end else begin
      if (alu_rsp_valid) begin
        unique case (rsp_op)
          OP_CONV: value[TIME_W-1:0] <= rsp_result[TIME_W-1:0];
          OP_TDIFF, OP_OFFSET, OP_SUM, OP_LINK_SCALE: value[63:0] <= rsp_result[63:0];
          OP_SCALE:
          if (one_step) value[OS_LANE_LSB+:SCALE_W] <= rsp_result[SCALE_W-1:0];
          else value[127:64] <= rsp_result[63:0];
          OP_STEP: value[OS_STEP_LSB+:STEP_W] <= rsp_result[STEP_W-1:0];
          OP_ORIGIN: value[TIME_W-1:0] <= rsp_result[TIME_W-1:0];
          OP_LANE: value[OS_LANE_LSB+:LANE_TERM_W] <= rsp_result[LANE_TERM_W-1:0];
          OP_DIFF: value[127:96] <= rsp_result[31:0];
          default: ;
        endcase
      end
      if (ctx_rsp_valid) begin
        value[TIME_W-1:0] <= ctx_rsp.rdata[TIME_W-1:0];
        sequence_id <= ctx_rsp.rdata[REC_SEQUENCE_LSB+:16];
      end

      // P of an originated one-step Sync is the fraction of the domain time
      if (state == JS_INGRESS_WRITE && kind == JOB_PORT && ctx_grant) value[63:16] <= '0;
      if (state == JS_TX_CHECK && state_next == JS_TX && one_step) sequence_id <= 16'(slot_mask);
      if (state == JS_TX_CHECK && state_next == JS_TX && origin && !one_step) begin
        value[127:96] <= context_rate;
      end
      if (lookup_rsp_valid) begin
        value[63:0]  <= lookup_rsp.mean_link_delay;
        value[95:64] <= lookup_rsp.neighbor_rate_ratio;
      end
    end
  end

  // Assertions
  assert property (@(posedge clk) disable iff (!rst_n) start_valid |-> state == JS_IDLE);
  assert property (@(posedge clk) disable iff (!rst_n) alu_rsp_valid |-> busy);
  assert property (@(posedge clk) disable iff (!rst_n) ctx_rsp_valid |-> state == JS_RECORD_WAIT);
  assert property (@(posedge clk) disable iff (!rst_n) lookup_rsp_valid |-> state == JS_LOOKUP_WAIT);
  assert property (@(posedge clk) disable iff (!rst_n) ctx_rsp_valid && live |->
      ctx_rsp.rdata[REC_GEN_LSB+:GEN_W] == gen);
  assert property (@(posedge clk) disable iff (!rst_n) state == JS_RECORD_WRITE && old |->
      !ctx_want);
  assert property (@(posedge clk) disable iff (!rst_n) tx_handed_back |-> state == JS_TX &&
      !one_step && kind inside {JOB_PORT, JOB_RECORD});
  assert property (@(posedge clk) disable iff (!rst_n) state == JS_RETRY |-> !uses_context);
  assert property (@(posedge clk) disable iff (!rst_n) alu_want && !alu_grant |=> $stable(alu_req));
  assert property (@(posedge clk) disable iff (!rst_n) ctx_want && !ctx_grant |=> $stable(ctx_req));
  assert property (@(posedge clk) disable iff (!rst_n) tx_want && !tx_grant && !tx_handed_back &&
      !one_step |=> tx_want && $stable(
      {tx_correction, tx_sequence_id}
  ));
  assert property (@(posedge clk) disable iff (!rst_n) tx_want && !tx_grant && one_step &&
      (live || tx_shown) |=> tx_want);
  assert property (@(posedge clk) disable iff (!rst_n) tx_grant |-> tx_want);
  assert property (@(posedge clk) disable iff (!rst_n) servo_valid |-> got == 5'b11111);
  assert property (@(posedge clk) disable iff (!rst_n) busy && one_step |-> kind == JOB_PORT);
  assert property (@(posedge clk) disable iff (!rst_n) tx_want && one_step |-> got[3:2] == 2'b11 &&
      tx_port_mask != '0);
  assert property (@(posedge clk) disable iff (!rst_n) tx_shown && !tx_grant && !tx_handed_back |=>
      tx_want && $stable(
      {tx_slot, tx_port_mask}
  ));
  assert property (@(posedge clk) disable iff (!rst_n) busy && one_step && origin |-> kind ==
      JOB_PORT);

  // A relay prepare starts beside the Follow_Up terms, once the ingress time is in
  assert property (@(posedge clk) disable iff (!rst_n) alu_want && one_step && !origin &&
      state == JS_TDIFF |-> context_ingress_ok);

endmodule
