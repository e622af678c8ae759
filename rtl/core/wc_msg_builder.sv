// Frame builder. A job runs a short fixed program of steps for its kind; each
// step may issue one context RAM access and write one even and one odd frame
// word into the slot. Words are formed from the template, the register image
// and the RAM word read in the step before, so no frame image is held in
// flops. Once the first step is granted the arbiter gives every later step the
// RAM, which keeps read data and its use exactly one cycle apart.
module wc_msg_builder
  import wc_pkg::*;
  import wc_msg_pkg::*;
#(
    parameter wc_cfg_t CFG = WC_CFG_PRODUCT,
    parameter type cnt_evt_t = wc_cnt_evt_t,
    localparam int unsigned NP = CFG.num_ports,
    localparam int unsigned ND = CFG.num_domains
) (
    input  logic                                       clk,
    input  logic                                       rst_n,
    // Waiver: only the frame fields of the register image are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  wc_regs_t                                   regs,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic     [        NP-1:0]                  port_up,
    input  logic     [        NP-1:0][   SERIAL_W-1:0] epoch,
    input  logic                                       job_valid,
    input  job_t                                       job,
    input  logic                                       job_lost,
    output logic                                       job_ready,
    // Announce and Signaling: the held BMCA request and the domains' path lengths
    // Waiver: their bodies are narrower than the request body
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic     [ TX_BODY_W-1:0]                  bmca_body,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic     [          15:0]                  bmca_sequence_id,
    input  logic     [        ND-1:0][            7:0] path_len,
    input  logic                                       sync_ref_valid,
    input  logic     [  DOMAIN_W-1:0]                  sync_ref_domain,
    input  logic     [          15:0]                  sync_ref_id,
    // place of the older Follow_Up of each port and domain
    input  logic     [        NP-1:0][         ND-1:0] fup_head,
    // context RAM
    output ram_op_t                                    ram_op,
    input  logic                                       ram_grant,
    input  logic     [CTX_DATA_W-1:0]                  ram_rdata,
    output logic                                       build_start,
    output logic                                       build_need_next,
    // slot writes and result
    output logic     [           1:0]                  bank_we,
    output logic     [           1:0][BANK_ADDR_W-1:0] bank_waddr,
    output logic     [           1:0][           63:0] bank_wdata,
    output logic                                       commit_valid,
    output logic                                       abort_valid,
    output logic     [    PORT_W-1:0]                  done_port,
    output logic                                       done_slot,
    output rec_idx_t                                   done_rec,
    output logic                                       build_active,
    output job_t                                       build_job,
    // a one-step Sync finished, and whether it was built two-step after all
    output logic                                       done_one_step,
    output logic                                       done_two_step,
    // a Follow_Up's guard read, and whether its Sync is the last or the one
    // before the last two-step Sync of the port and domain
    output logic                                       guard_valid,
    output logic                                       guard_latest,
    output logic                                       guard_prev,
    // refused Follow_Up
    output logic                                       refuse_evt_valid,
    output cnt_evt_t                                   refuse_evt,
    input  logic                                       refuse_evt_ack,
    output logic                                       refuse_irq
);

  // A port's entry of a per-port array, zero beyond NP; an AND-OR select, so
  // the depth does not grow with the port count
  function automatic logic bit_at(input logic [NP-1:0] vector, input logic [PORT_W-1:0] port);
    logic value;
    value = 1'b0;
    for (int p = 0; p < NP; p++) value = value | (vector[p] && 32'(port) == p);
    return value;
  endfunction

  function automatic logic [SERIAL_W-1:0] epoch_at(input logic [PORT_W-1:0] port);
    logic [SERIAL_W-1:0] value;
    value = '0;
    for (int p = 0; p < NP; p++) value = value | (epoch[p] & {SERIAL_W{32'(port) == p}});
    return value;
  endfunction

  function automatic logic fup_head_at(input logic [PORT_W-1:0] port,
                                       input logic [DOMAIN_W-1:0] domain);
    logic value;
    value = 1'b0;
    for (int p = 0; p < NP; p++) begin
      for (int d = 0; d < ND; d++) begin
        value = value | (fup_head[p][d] && 32'(port) == p && 32'(domain) == d);
      end
    end
    return value;
  endfunction

  function automatic logic [7:0] log_pdelay_at(input logic [PORT_W-1:0] port);
    logic [7:0] value;
    value = '0;
    for (int p = 0; p < NP; p++) begin
      value = value | (regs.log_pdelay_interval[p] & {8{32'(port) == p}});
    end
    return value;
  endfunction

  typedef enum logic [1:0] {
    OP_NONE,
    OP_READ,
    OP_HOLD,
    OP_WRITE
  } step_op_e;

  typedef enum logic [3:0] {
    ADDR_PD_TX,
    ADDR_PD_FUP,
    ADDR_DOMAIN,
    ADDR_PORT_TX,
    ADDR_PORT_BODY,
    ADDR_SYNC_REF,
    ADDR_PD_TIMER,
    ADDR_DOMAIN2,
    ADDR_FUP_TLV
  } addr_sel_e;

  typedef struct packed {
    step_op_e   op;
    addr_sel_e  addr;
    logic       even_we;
    logic [3:0] even_word;
    logic       odd_we;
    logic [3:0] odd_word;
    logic       take_seq;
    logic       take_ref;
    logic       take_slgfc;
    logic       check;
    logic       guard;
    logic       last;
  } step_t;

  localparam int unsigned STEP_W = 3;

  function automatic step_t make_step(input step_op_e op, input addr_sel_e addr,
                                      input int even_word, input int odd_word);
    step_t s;
    s = '0;
    s.op = op;
    s.addr = addr;
    s.even_we = even_word >= 0;
    s.even_word = 4'(even_word < 0 ? 0 : even_word);
    s.odd_we = odd_word >= 0;
    s.odd_word = 4'(odd_word < 0 ? 0 : odd_word);
    return s;
  endfunction

  // Step programs
  function automatic step_t program_step(input wc_tx_kind_e kind, input logic one_step,
                                         input logic [STEP_W-1:0] step);
    step_t s;
    s = make_step(OP_NONE, ADDR_PD_TX, -1, -1);
    unique case (kind)
      // A one-step Sync checks domain word 0 against its ref_id before it
      // writes its flags and length, and reads word 0 twice for its TLV
      TXK_SYNC: if (one_step) begin
        unique case (step)
          3'd0: s = make_step(OP_READ, ADDR_SYNC_REF, 0, 1);
          3'd1: begin
            s = make_step(OP_READ, ADDR_DOMAIN, 4, 3);
            s.take_ref = 1'b1;
          end
          3'd2: begin
            s = make_step(OP_READ, ADDR_DOMAIN, 6, 7);
            s.check = 1'b1;
          end
          3'd3: begin
            s = make_step(OP_READ, ADDR_DOMAIN2, 10, 9);
            s.take_slgfc = 1'b1;
          end
          3'd4: s = make_step(OP_HOLD, ADDR_PD_TX, 8, 11);
          default: begin
            s = make_step(OP_WRITE, ADDR_PD_TX, 2, 5);
            s.last = 1'b1;
          end
        endcase
      end else begin
        unique case (step)
          3'd0: s = make_step(OP_READ, ADDR_SYNC_REF, 0, 1);
          3'd1: begin
            s = make_step(OP_HOLD, ADDR_PD_TX, 2, 3);
            s.take_ref = 1'b1;
          end
          3'd2: s = make_step(OP_WRITE, ADDR_PD_TX, 4, 5);
          default: begin
            s = make_step(OP_NONE, ADDR_PD_TX, 6, 7);
            s.last = 1'b1;
          end
        endcase
      end
      // The TLV fields come from the TLV word beside the body
      TXK_FOLLOW_UP: begin
        unique case (step)
          3'd0: s = make_step(OP_READ, ADDR_PD_FUP, 0, 1);
          3'd1: begin
            s = make_step(OP_HOLD, ADDR_PD_TX, 2, 3);
            s.take_seq = 1'b1;
          end
          3'd2: begin
            s = make_step(OP_WRITE, ADDR_PD_TX, 4, 5);
            s.guard = 1'b1;
          end
          3'd3: s = make_step(OP_READ, ADDR_PD_FUP, -1, -1);
          3'd4: s = make_step(OP_READ, ADDR_FUP_TLV, 6, 7);
          3'd5: begin
            s = make_step(OP_READ, ADDR_PD_FUP, 10, 9);
            s.take_slgfc = 1'b1;
          end
          default: begin
            s = make_step(OP_NONE, ADDR_PD_TX, 8, 11);
            s.last = 1'b1;
          end
        endcase
      end
      // The intervals are read twice, since read data lasts one step
      TXK_ANNOUNCE, TXK_SIGNALING: begin
        unique case (step)
          3'd0: s = make_step(OP_READ, ADDR_PD_TIMER, 0, 1);
          3'd1: s = make_step(OP_READ, ADDR_PD_TIMER, 4, 5);
          3'd2: s = make_step(OP_NONE, ADDR_PD_TIMER, 8, 9);
          3'd3: s = make_step(OP_NONE, ADDR_PD_TIMER, 2, 3);
          default: begin
            s = make_step(OP_NONE, ADDR_PD_TIMER, 6, 7);
            s.last = 1'b1;
          end
        endcase
      end
      TXK_PDELAY_REQ: begin
        unique case (step)
          3'd0: s = make_step(OP_HOLD, ADDR_PORT_TX, 0, 1);
          3'd1: s = make_step(OP_WRITE, ADDR_PORT_TX, 4, 5);
          3'd2: s = make_step(OP_NONE, ADDR_PORT_TX, 2, 3);
          3'd3: s = make_step(OP_NONE, ADDR_PORT_TX, 6, 7);
          default: begin
            s = make_step(OP_NONE, ADDR_PORT_TX, 8, -1);
            s.last = 1'b1;
          end
        endcase
      end
      default: begin
        unique case (step)
          3'd0: s = make_step(OP_READ, ADDR_PORT_BODY, 0, 1);
          3'd1: begin
            s = make_step(OP_READ, ADDR_PORT_BODY, 6, 3);
            s.take_seq = 1'b1;
            s.take_ref = 1'b1;
          end
          3'd2: s = make_step(OP_HOLD, ADDR_PORT_TX, 8, 7);
          3'd3: s = make_step(OP_WRITE, ADDR_PORT_TX, 2, 5);
          default: begin
            s = make_step(OP_NONE, ADDR_PORT_TX, 4, -1);
            s.last = 1'b1;
          end
        endcase
      end
    endcase
    return s;
  endfunction

  // Current job and step
  logic                  active;
  logic     [STEP_W-1:0] step;
  job_t                  current;
  step_t                 plan;
  // Waiver: only the RAM operation of the next step is needed
  /* verilator lint_off UNUSEDSIGNAL */
  step_t                 next_plan;
  /* verilator lint_on UNUSEDSIGNAL */
  logic     [      15:0] hold;
  logic     [      15:0] ref_hold;
  rec_idx_t              current_rec;
  logic                  port_lost;
  logic                  guard_fail;
  logic                  advance;

  assign current = active ? build_job : job;
  assign current_rec = rec_index(current.kind, current.domain);
  assign plan = program_step(current.kind, current.one_step, active ? step : '0);
  assign next_plan = program_step(current.kind, current.one_step, step + 1'b1);
  assign port_lost = !bit_at(port_up, current.port) || (!active && job_lost);

  // A one-step Sync is built two-step when domain word 0 no longer holds the
  // Sync its slot was prepared for
  logic mismatch;
  logic two_step_hold;
  logic built_two_step;
  assign mismatch = ram_rdata[DW0_UPSTREAM_SEQ+:16] != ref_hold;
  assign built_two_step = plan.check ? mismatch : two_step_hold;

  // Follow_Up pairing guard: the Sync of this sequenceId was sent and stamped.
  // It is one of the last two two-step Syncs of the port and domain.
  always_comb begin
    guard_prev = ram_rdata[PD_GUARD_PREV_VALID] &&
        ram_rdata[PD_GUARD_PREV_EPOCH+:SERIAL_W] == epoch_at(current.port) &&
        ram_rdata[PD_GUARD_PREV_SEQ+:16] == hold;
    guard_latest = ram_rdata[PD_GUARD_VALID] &&
        ram_rdata[PD_GUARD_EPOCH+:SERIAL_W] == epoch_at(current.port) &&
        ram_rdata[PD_GUARD_SEQ+:16] == hold;
    guard_fail = plan.guard && !guard_prev && !guard_latest;
  end

  // Start only when a refusal could still be counted
  logic startable;
  assign startable = job_valid && !(job.kind == TXK_FOLLOW_UP && refuse_evt_valid);

  assign build_start = !active;
  assign advance = active || (startable && (ram_grant || port_lost));
  assign job_ready = !active && startable && (ram_grant || port_lost);
  assign guard_valid = advance && plan.guard && !port_lost;
  assign build_need_next = active && !plan.last && !port_lost && !guard_fail &&
      next_plan.op != OP_NONE;

  // RAM access of this step
  logic [CTX_ADDR_W-1:0] step_addr;
  logic [CTX_DATA_W-1:0] step_wdata;

  always_comb begin
    unique case (plan.addr)
      ADDR_PD_TX: step_addr = ctx_pd_addr(current.port, current.domain, 2'(PD_TX));
      ADDR_PD_FUP:
      step_addr = fup_body_addr(current.port, current.domain,
                                fup_head_at(current.port, current.domain));
      ADDR_FUP_TLV:
      step_addr = ctx_fup_tlv_addr(current.port, current.domain,
                                   fup_head_at(current.port, current.domain));
      ADDR_DOMAIN: step_addr = ctx_domain_addr(current.domain, 2'd0);
      ADDR_DOMAIN2: step_addr = ctx_domain_addr(current.domain, 2'd2);
      ADDR_PORT_TX: step_addr = ctx_port_addr(current.port, 2'(PORT_TX));
      ADDR_SYNC_REF: step_addr = sync_ref_addr(current.domain);
      ADDR_PD_TIMER: step_addr = ctx_pd_addr(current.port, current.domain, 2'(PD_TIMER));
      default:
      step_addr = ctx_port_addr(current.port, current.kind == TXK_PDELAY_RESP ?
                                2'(PORT_PDRESP_BODY) : 2'(PORT_PDFUP_BODY));
    endcase

    step_wdata = ram_rdata;
    unique case (current.kind)
      TXK_SYNC: begin
        step_wdata[PD_SYNC_SEQ+:16] = ram_rdata[PD_SYNC_SEQ+:16] + 1'b1;
        step_wdata[PD_SYNC_REC_SEQ+:16] = ram_rdata[PD_SYNC_SEQ+:16];
        step_wdata[PD_SYNC_REC_REF+:16] = ref_hold;
      end
      TXK_FOLLOW_UP: step_wdata[PD_FUP_REC_SEQ+:16] = hold;
      TXK_PDELAY_REQ: begin
        step_wdata[PT_PDREQ_SEQ+:16] = ram_rdata[PT_PDREQ_SEQ+:16] + 1'b1;
        step_wdata[PT_PDREQ_REC_SEQ+:16] = ram_rdata[PT_PDREQ_SEQ+:16];
        step_wdata[PT_PDREQ_REC_REF+:16] = ram_rdata[PT_PDREQ_REF+:16];
      end
      TXK_PDELAY_RESP: begin
        step_wdata[PT_PDRESP_REC_SEQ+:16] = hold;
        step_wdata[PT_PDRESP_REC_REF+:16] = ref_hold;
      end
      default: step_wdata[PT_PDFUP_REC_SEQ+:16] = hold;
    endcase
  end

  always_comb begin
    ram_op = '0;
    ram_op.valid = (active || startable) && plan.op != OP_NONE && !port_lost && !guard_fail;
    ram_op.write = plan.op == OP_WRITE;
    ram_op.hold = plan.op == OP_HOLD;
    ram_op.addr = step_addr;
    ram_op.wdata = step_wdata;
  end

  // Frame image from the template and this step's sources
  // Sized to the 16 words a 4-bit word index can name, so every read is in range
  typedef logic [16*8-1:0][7:0] image_t;

  function automatic image_t put(input image_t image, input int offset, input int count,
                                 input logic [127:0] value);
    image_t result;
    result = image;
    for (int i = 0; i < count; i++) result[offset+i] = value[8*(count-1-i)+:8];
    return result;
  endfunction

  wc_tx_body_pdelay_t    pdelay_body;
  // Waiver: the reserved bits of the two BMCA bodies are not sent, and the
  // TLV fields of a Follow_Up are read from their own word
  /* verilator lint_off UNUSEDSIGNAL */
  wc_tx_body_fup_t       fup_body;
  wc_tx_body_announce_t  announce_body;
  wc_tx_body_signaling_t signaling_body;
  /* verilator lint_on UNUSEDSIGNAL */
  image_t                image;

  assign announce_body = wc_tx_body_announce_t'(bmca_body);
  assign signaling_body = wc_tx_body_signaling_t'(bmca_body);

  assign fup_body = wc_tx_body_fup_t'(ram_rdata[REQ_BODY_W-1:0]);
  assign pdelay_body = wc_tx_body_pdelay_t'(ram_rdata[$bits(wc_tx_body_pdelay_t)-1:0]);

  always_comb begin
    logic        is_pdelay;
    logic        is_response;
    logic [15:0] sequence_id;
    logic [ 7:0] interval;
    logic [63:0] correction;
    logic [15:0] flags;
    logic [15:0] length;
    logic [ 7:0] control;

    is_pdelay   = current.kind inside {TXK_PDELAY_REQ, TXK_PDELAY_RESP, TXK_PDELAY_RESP_FUP};
    is_response = current.kind inside {TXK_PDELAY_RESP, TXK_PDELAY_RESP_FUP};
    unique case (current.kind)
      TXK_SYNC: begin
        sequence_id = ram_rdata[PD_SYNC_SEQ+:16];
        interval = ram_rdata[PD_LOG_SYNC+:8];
        correction = '0;
        if (current.one_step && !built_two_step) begin
          flags  = FLAG_PTP_TIMESCALE;
          length = LEN_SYNC_ONE_STEP;
        end else begin
          flags  = FLAG_TWO_STEP | FLAG_PTP_TIMESCALE;
          length = LEN_SYNC;
        end
        control = 8'd0;
      end
      TXK_FOLLOW_UP: begin
        sequence_id = hold;
        interval = ram_rdata[PD_LOG_SYNC+:8];
        correction = fup_body.correction;
        flags = FLAG_PTP_TIMESCALE;
        length = LEN_FOLLOW_UP;
        control = 8'd2;
      end
      TXK_ANNOUNCE: begin
        sequence_id = bmca_sequence_id;
        interval = ram_rdata[TW_LOG_ANNOUNCE+:8];
        correction = '0;
        flags = announce_body.flags;
        length = (path_len[current.domain] == 8'd0) ? LEN_ANNOUNCE_BASE :
            LEN_ANNOUNCE_BASE + 16'd4 + {5'd0, path_len[current.domain], 3'd0};
        control = 8'd5;
      end
      TXK_SIGNALING: begin
        sequence_id = bmca_sequence_id;
        interval = LOG_DISABLED;
        correction = '0;
        flags = '0;
        length = LEN_SIGNALING_CAPABLE;
        control = 8'd5;
      end
      TXK_PDELAY_REQ: begin
        sequence_id = ram_rdata[PT_PDREQ_SEQ+:16];
        interval = log_pdelay_at(current.port);
        correction = '0;
        flags = '0;
        length = LEN_PDELAY;
        control = 8'd5;
      end
      default: begin
        sequence_id = hold;
        interval = LOG_DISABLED;
        correction = {48'b0, pdelay_body.correction_frac};
        flags = (current.kind == TXK_PDELAY_RESP) ? FLAG_TWO_STEP : 16'h0000;
        length = LEN_PDELAY;
        control = 8'd5;
      end
    endcase

    image = '0;
    image = put(image, 0, 6, 128'(GPTP_DA));
    image = put(image, 6, 6, 128'(regs.mac_base + 48'(current.port)));
    image = put(image, 12, 2, 128'(GPTP_ETHERTYPE));
    image[14] = {
      (is_pdelay && regs.cmlds_enable) ? SDO_CMLDS : SDO_GPTP, kind_msg_type(current.kind)
    };
    image[15] = VERSION_BYTE;
    image = put(image, 16, 2, 128'(length));
    image[18] = is_pdelay ? 8'h00 : regs.domain_number[current.domain];
    image = put(image, 20, 2, 128'(flags));
    image = put(image, 22, 8, 128'(correction));
    image = put(image, 34, 8, 128'(regs.clock_identity));
    image = put(image, 42, 2, 128'(16'(current.port) + 16'd1));
    image = put(image, 44, 2, 128'(sequence_id));
    image[46] = control;
    image[47] = interval;
    if (current.kind == TXK_FOLLOW_UP) begin
      image = put(image, 48, 10, 128'(fup_body.origin));
      image = put(image, 58, 2, 128'(TLV_ORG_EXTENSION));
      image = put(image, 60, 2, 128'(FUP_TLV_LENGTH));
      image = put(image, 62, 3, 128'(ORG_ID_IEEE_802_1));
      image = put(image, 65, 3, 128'(FUP_TLV_SUBTYPE));
      image = put(image, 68, 4, 128'(fup_body.rate_offset));
      image = put(image, 72, 2, 128'(ram_rdata[15:0]));
      image = put(image, 74, 12, 128'(ram_rdata[111:16]));
      image = put(image, 86, 2, 128'(ram_rdata[143:128]));
      image = put(image, 88, 2, 128'(hold));
    end
    // One-step Sync: origin and Follow_Up information TLV of domain words 0
    // and 2; a Sync built two-step after all keeps zeros there
    if (current.kind == TXK_SYNC && current.one_step && !built_two_step) begin
      image = put(image, 48, 10, 128'(ram_rdata[DW0_ORIGIN+:80]));
      image = put(image, 58, 2, 128'(TLV_ORG_EXTENSION));
      image = put(image, 60, 2, 128'(FUP_TLV_LENGTH));
      image = put(image, 62, 3, 128'(ORG_ID_IEEE_802_1));
      image = put(image, 65, 3, 128'(FUP_TLV_SUBTYPE));
      image = put(image, 68, 4, 128'(ram_rdata[DW2_RATE+:32]));
      image = put(image, 72, 2, 128'(ram_rdata[15:0]));
      image = put(image, 74, 12, 128'(ram_rdata[111:16]));
      image = put(image, 86, 2, 128'(ram_rdata[143:128]));
      image = put(image, 88, 2, 128'(hold));
    end
    if (is_response) begin
      image = put(image, 48, 10, 128'(pdelay_body.timestamp));
      image = put(image, 58, 10, 128'(pdelay_body.requesting_port_id));
    end
    // Announce up to the path-trace tlvType; the streamer appends the rest
    if (current.kind == TXK_ANNOUNCE) begin
      image = put(image, 58, 2, 128'(announce_body.current_utc_offset));
      image[61] = announce_body.priority1;
      image = put(image, 62, 4, 128'(announce_body.clock_quality));
      image[66] = announce_body.priority2;
      image = put(image, 67, 8, 128'(announce_body.gm_identity));
      image = put(image, 75, 2, 128'(announce_body.steps_removed));
      image[77] = announce_body.time_source;
      image = put(image, 78, 2, 128'(TLV_PATH_TRACE));
    end
    // Signaling to all ports of the neighbor, with the gPTP-capable TLV
    if (current.kind == TXK_SIGNALING) begin
      image = put(image, 48, 10, {48'h0, 80'hFFFF_FFFF_FFFF_FFFF_FFFF});
      image = put(image, 58, 2, 128'(TLV_GPTP_CAPABLE));
      image = put(image, 60, 2, 128'(GPTP_CAPABLE_LENGTH));
      image = put(image, 62, 3, 128'(ORG_ID_IEEE_802_1));
      image = put(image, 65, 3, 128'(GPTP_CAPABLE_SUBTYPE));
      image[68] = ram_rdata[TW_LOG_SIGNALING+:8];
      image[69] = signaling_body.tlv_flags;
    end
  end

  // Slot writes
  logic [BANK_ADDR_W-1:0] base;
  assign base = slot_base(current.port, current.slot);

  always_comb begin
    logic writes_ok;
    writes_ok = advance && !port_lost && !guard_fail;
    bank_we[0] = writes_ok && plan.even_we;
    bank_we[1] = writes_ok && plan.odd_we;
    bank_waddr[0] = base + BANK_ADDR_W'(plan.even_word >> 1);
    bank_waddr[1] = base + BANK_ADDR_W'(plan.odd_word >> 1);
    bank_wdata[0] = image[8*plan.even_word+:8];
    bank_wdata[1] = image[8*plan.odd_word+:8];
  end

  // Result of the job
  logic finish;
  assign finish = advance && (plan.last || port_lost || guard_fail);
  assign commit_valid = finish && !port_lost && !guard_fail;
  assign abort_valid = finish && (port_lost || guard_fail);
  assign done_port = current.port;
  assign done_slot = current.slot;
  assign done_rec = current_rec;
  assign done_one_step = current.kind == TXK_SYNC && current.one_step;
  assign done_two_step = built_two_step;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active <= 1'b0;
      step <= '0;
      build_job <= '0;
      hold <= '0;
      ref_hold <= '0;
      two_step_hold <= 1'b0;
    end else begin
      if (advance && plan.check) two_step_hold <= mismatch;
      if (advance) begin
        if (finish) begin
          active <= 1'b0;
          step   <= '0;
        end else begin
          active <= 1'b1;
          step   <= (active ? step : '0) + 1'b1;
        end
        if (!active) build_job <= job;
        if (plan.take_seq) begin
          hold <= (current.kind == TXK_FOLLOW_UP) ? fup_body.sequence_id : pdelay_body.sequence_id;
        end
        // A Sync ref_id still waiting for its write is newer than the RAM word
        if (plan.take_ref) begin
          ref_hold <= (current.kind == TXK_SYNC && sync_ref_valid &&
                       sync_ref_domain == current.domain) ? sync_ref_id : ram_rdata[BODY_REF+:16];
        end
        if (plan.take_slgfc) hold <= ram_rdata[127:112];
      end
    end
  end

  assign build_active = active;

  // Refused Follow_Up
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refuse_evt_valid <= 1'b0;
      refuse_evt <= '0;
      refuse_irq <= 1'b0;
    end else begin
      refuse_irq <= advance && guard_fail && !port_lost;
      if (advance && guard_fail && !port_lost) begin
        refuse_evt_valid <= 1'b1;
        refuse_evt.port <= current.port;
        refuse_evt.msg_type <= MSG_FOLLOW_UP;
        refuse_evt.kind <= CNT_DISCARD;
        refuse_evt.reason <= RSN_NO_RECORD;
      end else if (refuse_evt_ack) begin
        refuse_evt_valid <= 1'b0;
      end
    end
  end

`ifndef SYNTHESIS
  a_port_index :
  assert property (@(posedge clk) disable iff (!rst_n)
      (active || job_valid) |-> 32'(current.port) < NP);

  a_word_index :
  assert property (@(posedge clk) disable iff (!rst_n)
      (bank_we[0] |-> 32'(plan.even_word) < 12) and (bank_we[1] |-> 32'(plan.odd_word) < 12));

  a_mid_frame_granted :
  assert property (@(posedge clk) disable iff (!rst_n) active && ram_op.valid |-> ram_grant);

  a_job_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_valid && !job_ready |=> job_valid && $stable(
      job
  ));

  a_start_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) job_ready |-> !active);
`endif

endmodule
