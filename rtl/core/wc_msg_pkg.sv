// Local types, context RAM layout and frame constants of the message engine
package wc_msg_pkg;
  import wc_pkg::*;

  // Records and pending flags per port, indexed by kind and domain
  localparam int unsigned NUM_REC = 11;
  localparam int unsigned REC_W = 5;
  localparam int unsigned REC_SYNC = 0;
  localparam int unsigned REC_FUP = 4;
  localparam int unsigned REC_PDREQ = 8;
  localparam int unsigned REC_PDRESP = 9;
  localparam int unsigned REC_PDFUP = 10;
  // Announce and Signaling name their slot's kind and domain but have no record
  localparam int unsigned REC_ANNOUNCE = 11;
  localparam int unsigned REC_SIGNALING = 15;
  // A one-step Sync names its frame-buffer slot's kind and domain with these;
  // its record is the Sync record of its domain
  localparam int unsigned REC_ONE_STEP = 19;

  typedef logic [REC_W-1:0] rec_idx_t;

  // Transmit frame buffer: two banks by word parity, two 12-word slots a port
  localparam int unsigned BANK_WORDS = 128;
  localparam int unsigned BANK_ADDR_W = 7;
  localparam int unsigned BEAT_W = 8;
  localparam int unsigned SERIAL_W = 3;

  typedef enum logic [1:0] {
    SLOT_FREE = 2'd0,
    SLOT_BUILDING = 2'd1,
    SLOT_READY = 2'd2,
    SLOT_SENT = 2'd3
  } slot_state_e;

  // Work handed from the scheduler to the builder
  typedef struct packed {
    logic [PORT_W-1:0] port;
    wc_tx_kind_e kind;
    logic [DOMAIN_W-1:0] domain;
    logic slot;
    logic one_step;  // a Sync whose shim slot is loaded: built one-step
  } job_t;

  // Context RAM clients, in the order of the arbiter's request vector
  typedef enum logic [2:0] {
    CLIENT_BUILD = 3'd0,
    CLIENT_SYNC = 3'd1,
    CLIENT_RECORD = 3'd2,
    CLIENT_REQUEST = 3'd3,
    CLIENT_TIMER = 3'd4,
    CLIENT_SLOTS = 3'd5
  } client_e;

  localparam int unsigned NUM_CLIENTS = 6;

  typedef struct packed {
    logic valid;
    logic write;
    logic hold;  // a read that keeps the next cycle for its write
    logic [CTX_ADDR_W-1:0] addr;
    logic [CTX_DATA_W-1:0] wdata;
  } ram_op_t;

  // Port-domain word 0: transmit state
  localparam int unsigned PD_TX = 0;
  localparam int unsigned PD_SYNC_SEQ = 0;
  localparam int unsigned PD_SYNC_REC_SEQ = 16;
  localparam int unsigned PD_SYNC_REC_REF = 32;
  localparam int unsigned PD_FUP_REC_SEQ = 48;
  localparam int unsigned PD_GUARD_SEQ = 64;
  localparam int unsigned PD_GUARD_VALID = 80;
  localparam int unsigned PD_GUARD_EPOCH = 81;
  localparam int unsigned PD_LOG_SYNC = 88;
  // The guard of the two-step Sync sent before, whose Follow_Up may still come
  localparam int unsigned PD_GUARD_PREV_SEQ = 96;
  localparam int unsigned PD_GUARD_PREV_VALID = 112;
  localparam int unsigned PD_GUARD_PREV_EPOCH = 113;

  // Port-domain word 1 and the Follow_Up queue word: the two Follow_Up
  // request bodies of a port and domain, each with a TLV word of its own. A
  // request word holds the low REQ_BODY_W bits of the body and its ref_id
  // above them. Only a Follow_Up body is wider, by its TLV fields on top.
  localparam int unsigned PD_FUP_BODY = 1;
  localparam int unsigned REQ_BODY_W = 192;
  localparam int unsigned BODY_REF = REQ_BODY_W;

  // Port-domain word 3: intervals and timers
  localparam int unsigned PD_TIMER = 3;
  localparam int unsigned TW_LOG_SYNC = 0;
  localparam int unsigned TW_LOG_ANNOUNCE = 8;
  localparam int unsigned TW_LOG_SIGNALING = 16;
  localparam int unsigned TW_SYNC_PORT = 0;
  localparam int unsigned TW_FUP_PORT = 4;
  localparam int unsigned TIMER_BASE = 32;
  localparam int unsigned TIMER_STRIDE = 40;
  localparam int unsigned TIMERS_PER_WORD = 5;
  localparam int unsigned TICK_W = 32;

  // Port word 0: Pdelay transmit state
  localparam int unsigned PORT_TX = 0;
  localparam int unsigned PT_PDREQ_SEQ = 0;
  localparam int unsigned PT_PDREQ_REC_SEQ = 16;
  localparam int unsigned PT_PDREQ_REC_REF = 32;
  localparam int unsigned PT_PDRESP_REC_SEQ = 48;
  localparam int unsigned PT_PDRESP_REC_REF = 64;
  localparam int unsigned PT_PDFUP_REC_SEQ = 80;
  localparam int unsigned PT_PDREQ_REF = 96;

  // Port words 1 and 2: Pdelay_Resp and Pdelay_Resp_Follow_Up bodies
  localparam int unsigned PORT_PDRESP_BODY = 1;
  localparam int unsigned PORT_PDFUP_BODY = 2;
  localparam int unsigned PORT_TIMER = 3;

  // Domain timer and Sync ref_id words sit in the free space above the domain
  // contexts; a ref_id word holds the ref_id at BODY_REF, as a request word does
  localparam logic [CTX_ADDR_W-1:0] CTX_DOMAIN_TIMER_BASE = CTX_ADDR_W'(224);
  localparam logic [CTX_ADDR_W-1:0] CTX_SYNC_REF_BASE = CTX_ADDR_W'(228);

  // Reset values of the stored intervals
  localparam logic [7:0] LOG_SYNC_RESET = 8'hFD;
  localparam logic [7:0] LOG_DISABLED = 8'h7F;

  // Frame constants
  localparam logic [7:0] VERSION_BYTE = {MINOR_VERSION_PTP, VERSION_PTP};
  localparam logic [15:0] FLAG_PTP_TIMESCALE = 16'h0008;
  localparam logic [15:0] FUP_TLV_LENGTH = 16'd28;
  localparam logic [23:0] FUP_TLV_SUBTYPE = 24'h000001;
  localparam logic [15:0] LEN_SIGNALING_CAPABLE = 16'd60;
  localparam logic [15:0] TLV_GPTP_CAPABLE = 16'h8000;
  localparam logic [15:0] GPTP_CAPABLE_LENGTH = 16'd12;
  localparam logic [23:0] GPTP_CAPABLE_SUBTYPE = 24'h000004;

  function automatic rec_idx_t rec_index(input wc_tx_kind_e kind,
                                         input logic [DOMAIN_W-1:0] domain);
    unique case (kind)
      TXK_SYNC: return rec_idx_t'(REC_SYNC) + rec_idx_t'(domain);
      TXK_FOLLOW_UP: return rec_idx_t'(REC_FUP) + rec_idx_t'(domain);
      TXK_PDELAY_REQ: return rec_idx_t'(REC_PDREQ);
      TXK_PDELAY_RESP: return rec_idx_t'(REC_PDRESP);
      TXK_ANNOUNCE: return rec_idx_t'(REC_ANNOUNCE) + rec_idx_t'(domain);
      TXK_SIGNALING: return rec_idx_t'(REC_SIGNALING) + rec_idx_t'(domain);
      default: return rec_idx_t'(REC_PDFUP);
    endcase
  endfunction

  function automatic wc_tx_kind_e rec_kind(input rec_idx_t index);
    if (index < rec_idx_t'(REC_FUP)) return TXK_SYNC;
    if (index < rec_idx_t'(REC_PDREQ)) return TXK_FOLLOW_UP;
    if (index == rec_idx_t'(REC_PDREQ)) return TXK_PDELAY_REQ;
    if (index == rec_idx_t'(REC_PDRESP)) return TXK_PDELAY_RESP;
    if (index == rec_idx_t'(REC_PDFUP)) return TXK_PDELAY_RESP_FUP;
    if (index < rec_idx_t'(REC_SIGNALING)) return TXK_ANNOUNCE;
    if (index < rec_idx_t'(REC_ONE_STEP)) return TXK_SIGNALING;
    return TXK_SYNC;
  endfunction

  function automatic logic [DOMAIN_W-1:0] rec_domain(input rec_idx_t index);
    if (index < rec_idx_t'(REC_PDREQ)) return index[DOMAIN_W-1:0];
    if (index < rec_idx_t'(REC_ANNOUNCE)) return '0;
    if (index < rec_idx_t'(REC_SIGNALING)) return DOMAIN_W'(index - rec_idx_t'(REC_ANNOUNCE));
    if (index < rec_idx_t'(REC_ONE_STEP)) return DOMAIN_W'(index - rec_idx_t'(REC_SIGNALING));
    return DOMAIN_W'(index - rec_idx_t'(REC_ONE_STEP));
  endfunction

  // Kinds that keep an awaiting-completion record; Announce and Signaling are
  // general messages and need none
  function automatic logic kind_has_record(input wc_tx_kind_e kind);
    return kind inside {TXK_SYNC, TXK_FOLLOW_UP, TXK_PDELAY_REQ, TXK_PDELAY_RESP,
                        TXK_PDELAY_RESP_FUP};
  endfunction

  function automatic logic kind_from_bmca(input wc_tx_kind_e kind);
    return kind inside {TXK_ANNOUNCE, TXK_SIGNALING};
  endfunction

  function automatic logic [3:0] kind_msg_type(input wc_tx_kind_e kind);
    unique case (kind)
      TXK_SYNC: return MSG_SYNC;
      TXK_FOLLOW_UP: return MSG_FOLLOW_UP;
      TXK_PDELAY_REQ: return MSG_PDELAY_REQ;
      TXK_PDELAY_RESP: return MSG_PDELAY_RESP;
      TXK_PDELAY_RESP_FUP: return MSG_PDELAY_RESP_FUP;
      TXK_ANNOUNCE: return MSG_ANNOUNCE;
      default: return MSG_SIGNALING;
    endcase
  endfunction

  // An Announce carries a path trace of path_len entries after its ten slot
  // words, or none when path_len is 0
  function automatic logic [BEAT_W-1:0] frame_beats(input wc_tx_kind_e kind,
                                                    input logic [7:0] path_len);
    unique case (kind)
      TXK_SYNC: return BEAT_W'(8);
      TXK_FOLLOW_UP: return BEAT_W'(12);
      TXK_ANNOUNCE: return (path_len == 8'd0) ? BEAT_W'(10) : BEAT_W'(11) + BEAT_W'(path_len);
      TXK_SIGNALING: return BEAT_W'(10);
      default: return BEAT_W'(9);
    endcase
  endfunction

  function automatic logic [7:0] last_keep(input wc_tx_kind_e kind, input logic [7:0] path_len);
    unique case (kind)
      TXK_FOLLOW_UP, TXK_SIGNALING: return 8'h03;
      TXK_ANNOUNCE: return (path_len == 8'd0) ? 8'h3F : 8'h03;
      default: return 8'h0F;
    endcase
  endfunction

  // Frame-buffer slots name their frame by record index, with a one-step Sync
  // apart
  function automatic logic [BEAT_W-1:0] slot_beats(input rec_idx_t index,
                                                   input logic [7:0] path_len);
    if (index >= rec_idx_t'(REC_ONE_STEP)) return BEAT_W'(12);
    return frame_beats(rec_kind(index), path_len);
  endfunction

  function automatic logic [7:0] slot_last_keep(input rec_idx_t index, input logic [7:0] path_len);
    if (index >= rec_idx_t'(REC_ONE_STEP)) return 8'h03;
    return last_keep(rec_kind(index), path_len);
  endfunction

  // One-step slot loading: a request is sent two-step at once unless its
  // ref_count lies at least ONE_STEP_MIN_LEAD counts ahead, and a load whose
  // port went down is given up 2^LOAD_AGE_W - 1 cycles after the loads start,
  // when a shim whose transmit half is up has answered
  localparam logic [COUNT_W-1:0] ONE_STEP_MIN_LEAD = COUNT_W'(16);
  localparam int unsigned LOAD_AGE_W = 5;

  // Domain word 0 and 2 fields of a one-step Sync (written by wc_sync)
  localparam int unsigned DW0_ORIGIN = 144;
  localparam int unsigned DW0_UPSTREAM_SEQ = 224;
  localparam int unsigned DW2_RATE = 64;

  // Announce beats from this one on come from the path trace
  localparam int unsigned ANNOUNCE_SLOT_BEATS = 10;

  // Reports and dropped frames of these kinds go back to their owners
  function automatic logic rec_routed(input rec_idx_t index);
    return index < rec_idx_t'(REC_FUP) || index == rec_idx_t'(REC_PDREQ) ||
        index == rec_idx_t'(REC_PDRESP);
  endfunction

  // First bank word of a slot; each slot holds six words in each bank
  function automatic logic [BANK_ADDR_W-1:0] slot_base(input logic [PORT_W-1:0] port,
                                                       input logic slot);
    logic [BANK_ADDR_W-1:0] index;
    index = BANK_ADDR_W'({port, slot});
    return (index << 2) + (index << 1);
  endfunction

  // Round robin over the ports of a mask from port next on: the first set
  // port at or after next, else the first set port. Every index is a loop
  // constant, so no read passes the end of a per-port array.
  function automatic logic [PORT_W:0] round_robin(
      input logic [MAX_PORTS-1:0] mask, input logic [PORT_W-1:0] next, input int unsigned count);
    logic              found_high;
    logic [PORT_W-1:0] high;
    logic              found_low;
    logic [PORT_W-1:0] low;
    found_high = 1'b0;
    high = '0;
    found_low = 1'b0;
    low = '0;
    for (int p = MAX_PORTS - 1; p >= 0; p--) begin
      if (p < count && mask[p]) begin
        found_low = 1'b1;
        low = PORT_W'(p);
        if (p >= 32'(next)) begin
          found_high = 1'b1;
          high = PORT_W'(p);
        end
      end
    end
    if (found_high) return {1'b1, high};
    return {found_low, low};
  endfunction

  function automatic logic [CTX_ADDR_W-1:0] domain_timer_addr(input logic [DOMAIN_W-1:0] domain);
    return CTX_DOMAIN_TIMER_BASE + CTX_ADDR_W'(domain);
  endfunction

  function automatic logic [CTX_ADDR_W-1:0] sync_ref_addr(input logic [DOMAIN_W-1:0] domain);
    return CTX_SYNC_REF_BASE + CTX_ADDR_W'(domain);
  endfunction

  // Word of a Follow_Up body: port-domain word 1, or the queue word
  function automatic logic [CTX_ADDR_W-1:0] fup_body_addr(input logic [PORT_W-1:0] port,
                                                          input logic [DOMAIN_W-1:0] domain,
                                                          input logic in_queue);
    return in_queue ? ctx_fup_queue_addr(port, domain) : ctx_pd_addr(port, domain, 2'(PD_FUP_BODY));
  endfunction

  // A request body and its ref_id as one context word
  // Waiver: the bits above REQ_BODY_W are the TLV fields of a Follow_Up,
  // which go to a word of their own
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [CTX_DATA_W-1:0] body_word(input logic [15:0] ref_id,
                                                      input logic [TX_BODY_W-1:0] body);
    /* verilator lint_on UNUSEDSIGNAL */
    return CTX_DATA_W'({ref_id, body[REQ_BODY_W-1:0]});
  endfunction

  // Interval in ticks of 2^-12 s is 2^shift; 127 stops a timer
  function automatic logic [4:0] log_shift(input logic [7:0] log_interval);
    logic signed [8:0] sum;
    sum = $signed({log_interval[7], log_interval}) + 9'sd12;
    if (sum < 0) return 5'd0;
    if (sum > 9'sd30) return 5'd30;
    return sum[4:0];
  endfunction

  // Receipt timeout of count intervals, saturated below half the tick range
  function automatic logic [TICK_W-1:0] timeout_ticks(input logic [7:0] count,
                                                      input logic [4:0] shift);
    if (shift > 5'd23) return (count == 0) ? '0 : {1'b0, {(TICK_W - 1) {1'b1}}};
    return TICK_W'(count) << shift;
  endfunction

endpackage
