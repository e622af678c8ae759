// Parser and output register of wc_rx_dispatch. It takes one complete frame at
// a time from the slots, reads the slot two words a cycle, builds the message
// in the output register and validates it. A valid message is offered to its
// consumer, and an offer that is not taken is withdrawn in favour of a frame
// for another consumer and offered again later, the frame staying in its slot.
// An offer that wc_pdelay holds is not withdrawn for other work.
module wc_rx_dispatch_parse
  import wc_pkg::*;
#(
    parameter wc_cfg_t CFG = WC_CFG_PRODUCT,
    parameter type rx_msg_t = wc_rx_msg_t,
    parameter type cnt_evt_t = wc_cnt_evt_t,
    localparam int unsigned NP = CFG.num_ports,
    localparam int unsigned ND = CFG.num_domains,
    localparam int unsigned NS = 2 * NP,
    localparam int unsigned SLOT_W = $clog2(NS),
    localparam int unsigned ADDR_W = 7
) (
    input logic     clk,
    input logic     rst_n,
    // Waiver: only the domain map, CMLDS enable and clockIdentity are needed
    /* verilator lint_off UNUSEDSIGNAL */
    input wc_regs_t regs,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic     port_up[NP],

    input  wc_rx_slot_e              slot_state[NS],
    input  wc_rx_dest_e              slot_dest [NS],
    input  logic                     newest    [NP],
    output logic                     take_valid,
    output logic        [SLOT_W-1:0] take_slot,
    output logic                     put_valid,
    output logic        [SLOT_W-1:0] put_slot,
    output logic                     put_free,

    input  logic              rd_block,
    output logic              rd_en,
    output logic [ADDR_W-1:0] rd_addr,
    input  logic [      63:0] ram_rdata[2],

    output rx_msg_t msg,
    output logic    sync_valid,
    input  logic    sync_ready,
    output logic    pdelay_valid,
    input  logic    pdelay_ready,
    input  logic    pdelay_hold,
    output logic    bmca_valid,
    input  logic    bmca_ready,

    output logic     evt_valid,
    output cnt_evt_t evt,
    input  logic     evt_ready
);

  localparam int unsigned PT_MAX = CFG.path_trace_entries;
  localparam int unsigned LIVE_LSB = 31;
  localparam int unsigned OFFER_MIN = 4;
  localparam int unsigned RETRY_W = 6;
  localparam logic [2:0] LAST_ROW = 3'd5;
  localparam logic [15:0] LEN_SIGNALING = 16'd44;
  localparam logic [15:0] PATH_TLV_START = 16'd68;
  localparam logic [15:0] FOLLOW_UP_TLV_LENGTH = 16'd28;
  localparam logic [23:0] FOLLOW_UP_TLV_SUBTYPE = 24'd1;
  localparam logic [3:0] NO_TYPE = 4'hF;

  typedef enum logic [1:0] {
    PS_IDLE,
    PS_READ,
    PS_DECIDE,
    PS_OFFER
  } parse_state_e;

  // Message fields other than the body
  typedef struct packed {
    logic [PORT_W-1:0] port;
    logic [DOMAIN_W-1:0] domain;
    logic [3:0] msg_type;
    logic [3:0] major_sdo_id;
    logic [7:0] domain_number;
    logic [15:0] flags;
    wc_dur_t correction;
    wc_port_id_t source_port_id;
    logic [15:0] sequence_id;
    logic [7:0] log_interval;
    wc_raw_ts_t rx_ts;
  } head_t;

  function automatic logic [15:0] min_length(input logic [3:0] msg_type);
    case (msg_type)
      MSG_SYNC: return LEN_SYNC;
      MSG_FOLLOW_UP: return LEN_FOLLOW_UP;
      MSG_PDELAY_REQ, MSG_PDELAY_RESP, MSG_PDELAY_RESP_FUP: return LEN_PDELAY;
      MSG_ANNOUNCE: return LEN_ANNOUNCE_BASE;
      default: return LEN_SIGNALING;
    endcase
  endfunction

  function automatic logic [PORT_W-1:0] port_of(input logic [SLOT_W-1:0] slot);
    return PORT_W'(slot >> 1);
  endfunction

  parse_state_e state;
  head_t head;
  logic [BODY_W-1:LIVE_LSB] body;
  wc_rx_dest_e dest;
  logic [SLOT_W-1:0] slot;
  logic [2:0] issue_row;
  logic issue_done;
  logic return_valid;
  logic [2:0] return_row;
  logic [15:0] msg_length;
  logic rx_pending;
  logic [2:0] offer_age;
  logic [2:0] refused;
  logic [RETRY_W-1:0] retry_timer;
  logic [SLOT_W-1:0] last_pick;

  // Check results, in the order the discard rules are applied
  logic version_ok;
  logic sdo_ok;
  logic length_ok;
  logic domain_ok;
  logic own_sender;
  logic tlv_header_ok;
  logic tlv_ok;
  logic path_present;
  logic path_bad;
  logic frame_overflow;
  logic frame_bad;
  logic frame_cut;
  logic frame_short;
  logic no_data;

  // Slot choice
  logic [NS-1:0] eligible;
  logic [NS-1:0] urgent;
  logic [NS-1:0] other_work;

  always_comb begin
    for (int s = 0; s < NS; s++) begin
      logic blocked;
      logic consumer_refused;
      blocked = (slot_state[s^1] == RX_SLOT_WAIT || slot_state[s^1] == RX_SLOT_BUSY) &&
          slot_dest[s^1] == slot_dest[s] && newest[s>>1] == s[0];
      case (slot_dest[s])
        RX_TO_SYNC: consumer_refused = refused[RX_TO_SYNC];
        RX_TO_PDELAY: consumer_refused = refused[RX_TO_PDELAY];
        RX_TO_BMCA: consumer_refused = refused[RX_TO_BMCA];
        default: consumer_refused = 1'b0;
      endcase
      eligible[s] = slot_state[s] == RX_SLOT_WAIT && !blocked;
      urgent[s] = eligible[s] && (!consumer_refused || !port_up[s>>1]);
      other_work[s] = urgent[s] && (slot_dest[s] != dest || !port_up[s>>1]);
    end
  end

  logic [NS-1:0] pick_request;
  logic pick_any;
  logic [SLOT_W-1:0] pick;

  assign pick_request = (urgent != '0) ? urgent : eligible;
  assign pick_any = pick_request != '0;

  always_comb begin
    logic [NS-1:0] above;
    pick = '0;
    for (int s = 0; s < NS; s++) above[s] = SLOT_W'(s) > last_pick;
    for (int s = NS - 1; s >= 0; s--) begin
      if (pick_request[s]) pick = SLOT_W'(s);
    end
    if ((pick_request & above) != '0) begin
      for (int s = NS - 1; s >= 0; s--) begin
        if (pick_request[s] && above[s]) pick = SLOT_W'(s);
      end
    end
  end

  // Offer and hand-over
  logic offered_ready;
  logic offered_hold;
  logic accept;
  logic withdraw;
  logic port_live;
  wc_cnt_reason_e reason;
  logic discard;

  always_comb begin
    port_live = 1'b0;
    for (int p = 0; p < NP; p++) begin
      if (head.port == PORT_W'(p)) port_live = port_up[p];
    end
  end
  assign sync_valid   = state == PS_OFFER && dest == RX_TO_SYNC;
  assign pdelay_valid = state == PS_OFFER && dest == RX_TO_PDELAY;
  assign bmca_valid   = state == PS_OFFER && dest == RX_TO_BMCA;

  always_comb begin
    case (dest)
      RX_TO_SYNC: offered_ready = sync_ready;
      RX_TO_PDELAY: offered_ready = pdelay_ready;
      RX_TO_BMCA: offered_ready = bmca_ready;
      default: offered_ready = 1'b0;
    endcase
  end

  // Only wc_pdelay holds an offer while its job runs on it
  assign offered_hold = dest == RX_TO_PDELAY && pdelay_hold;

  assign accept = state == PS_OFFER && offered_ready;
  assign withdraw = state == PS_OFFER && !offered_ready &&
      (!port_live || (32'(offer_age) >= OFFER_MIN && other_work != '0 && !offered_hold));

  // Validation order. A frame shorter than its messageLength is refused before
  // the length rules, which read words that such a frame may not have.
  always_comb begin
    reason = RSN_NONE;
    if (!port_live) reason = RSN_LINK_DOWN;
    else if (frame_overflow) reason = RSN_OVERFLOW;
    else if (frame_bad) reason = RSN_FCS;
    else if (frame_cut) reason = RSN_TRUNCATED;
    else if (!version_ok) reason = RSN_HEADER;
    else if (dest == RX_TO_NONE) reason = RSN_TYPE;
    else if (!sdo_ok) reason = RSN_HEADER;
    else if (frame_short) reason = RSN_TRUNCATED;
    else if (!length_ok || path_bad) reason = RSN_LENGTH;
    else if (!domain_ok) reason = RSN_DOMAIN;
    else if (own_sender) reason = RSN_OWN;
  end

  assign discard = reason != RSN_NONE;

  // Counter events
  always_comb begin
    evt = '0;
    evt.port = head.port;
    evt.msg_type = head.msg_type;
    evt.kind = CNT_RX;
    evt.reason = RSN_NONE;
    evt_valid = accept || rx_pending;
    if (state == PS_DECIDE) begin
      evt_valid  = discard;
      evt.kind   = CNT_DISCARD;
      evt.reason = reason;
      if (no_data) evt.msg_type = NO_TYPE;
    end
  end

  // Slot table requests
  assign take_valid = state == PS_IDLE && !rx_pending && pick_any;
  assign take_slot = pick;
  assign put_valid = accept || withdraw || (state == PS_DECIDE && discard && evt_ready);
  assign put_slot = slot;
  assign put_free = !withdraw;

  // RAM reads, one row of both banks a cycle
  assign rd_en = state == PS_READ && !issue_done && !rd_block;
  assign rd_addr = ADDR_W'({slot, 2'b00}) + ADDR_W'({slot, 1'b0}) + ADDR_W'(issue_row);

  // Control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= PS_IDLE;
      dest <= RX_TO_NONE;
      slot <= '0;
      issue_row <= '0;
      issue_done <= 1'b0;
      return_valid <= 1'b0;
      return_row <= '0;
      rx_pending <= 1'b0;
      offer_age <= '0;
      refused <= '0;
      retry_timer <= '0;
      last_pick <= '0;
    end else begin
      return_valid <= rd_en;
      return_row   <= issue_row;
      retry_timer  <= retry_timer + 1'b1;

      if (rx_pending && evt_ready) rx_pending <= 1'b0;

      // A consumer that shows ready is offered again at once. The timer also
      // covers a consumer that raises ready only after it sees valid.
      if (retry_timer == '1) begin
        refused <= '0;
      end else begin
        if (sync_ready) refused[RX_TO_SYNC] <= 1'b0;
        if (pdelay_ready) refused[RX_TO_PDELAY] <= 1'b0;
        if (bmca_ready) refused[RX_TO_BMCA] <= 1'b0;
      end

      case (state)
        PS_IDLE: begin
          if (take_valid) begin
            state <= PS_READ;
            slot <= pick;
            last_pick <= pick;
            issue_row <= '0;
            issue_done <= 1'b0;
          end
        end
        PS_READ: begin
          if (rd_en) begin
            issue_row <= issue_row + 1'b1;
            if (issue_row == LAST_ROW) issue_done <= 1'b1;
          end
          if (return_valid && return_row == LAST_ROW) state <= PS_DECIDE;
          if (return_valid && return_row == '0) dest <= rx_dest_of(ram_rdata[0][59:56]);
        end
        PS_DECIDE: begin
          if (!discard) begin
            state <= PS_OFFER;
            offer_age <= '0;
          end else if (evt_ready) begin
            state <= PS_IDLE;
          end
        end
        PS_OFFER: begin
          if (32'(offer_age) < OFFER_MIN) offer_age <= offer_age + 1'b1;
          if (accept) begin
            state <= PS_IDLE;
            if (!evt_ready) rx_pending <= 1'b1;
          end else if (withdraw) begin
            state <= PS_IDLE;
            case (dest)
              RX_TO_SYNC: refused[RX_TO_SYNC] <= 1'b1;
              RX_TO_PDELAY: refused[RX_TO_PDELAY] <= 1'b1;
              RX_TO_BMCA: refused[RX_TO_BMCA] <= 1'b1;
              default: ;
            endcase
          end
        end
        default: state <= PS_IDLE;
      endcase
    end
  end

  // Message fields, two words a row
  logic [63:0] even;
  logic [63:0] odd;
  logic [3:0] row_type;
  wc_rx_dest_e row_dest;
  logic [ND-1:0] domain_match;
  logic [DOMAIN_W-1:0] domain_index;
  // Waiver: the stored trailer keeps spare bits
  /* verilator lint_off UNUSEDSIGNAL */
  wc_rx_slot_trailer_t trailer;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [15:0] path_length;
  logic [12:0] path_entries;

  assign even = ram_rdata[0];
  assign odd = ram_rdata[1];
  assign row_type = (return_row == '0) ? even[59:56] : head.msg_type;
  assign row_dest = rx_dest_of(row_type);
  assign trailer = odd;
  assign path_length = even[47:32];
  assign path_entries = path_length[15:3];

  always_comb begin
    domain_index = '0;
    for (int d = ND - 1; d >= 0; d--) begin
      domain_match[d] = regs.domain_enable[d] && regs.domain_number[d] == even[31:24];
      if (domain_match[d]) domain_index = DOMAIN_W'(d);
    end
  end

  always_ff @(posedge clk) begin
    if (state == PS_IDLE && take_valid) head.port <= port_of(pick);

    if (return_valid) begin
      case (return_row)
        3'd0: begin
          head.msg_type <= even[59:56];
          head.major_sdo_id <= even[63:60];
          head.domain_number <= even[31:24];
          head.flags <= even[15:0];
          head.correction <= odd;
          msg_length <= even[47:32];
          version_ok <= even[51:48] == VERSION_PTP;
          length_ok <= even[47:32] >= min_length(even[59:56]);
          if (row_dest == RX_TO_PDELAY) begin
            sdo_ok <= even[23:16] == '0 &&
                even[63:60] == (regs.cmlds_enable ? SDO_CMLDS : SDO_GPTP);
            domain_ok <= even[31:24] == '0;
            head.domain <= '0;
          end else begin
            sdo_ok <= even[23:16] == '0 && even[63:60] == SDO_GPTP;
            domain_ok <= domain_match != '0;
            head.domain <= domain_index;
          end
        end
        3'd1: begin
          head.source_port_id.clock_identity <= {even[31:0], odd[63:32]};
          head.source_port_id.port_number <= odd[31:16];
          head.sequence_id <= odd[15:0];
          own_sender <= even[31:0] == regs.clock_identity[63:32] &&
              odd[63:32] == regs.clock_identity[31:0];
        end
        3'd2: begin
          head.log_interval <= even[55:48];
          tlv_header_ok <= odd[31:16] == TLV_ORG_EXTENSION && odd[15:0] == FOLLOW_UP_TLV_LENGTH;
          body <= '0;
          case (row_dest)
            RX_TO_SYNC: body[287:208] <= {even[47:0], odd[63:32]};
            RX_TO_PDELAY: body[287:176] <= {even[47:0], odd};
            RX_TO_BMCA: begin
              if (row_type == MSG_ANNOUNCE) begin
                body[287:272] <= odd[31:16];
                body[271:264] <= odd[7:0];
              end else begin
                body[287:176] <= {even[47:0], odd};
              end
            end
            default: ;
          endcase
        end
        3'd3: begin
          case (row_dest)
            RX_TO_SYNC: begin
              if (tlv_header_ok && even[63:40] == ORG_ID_IEEE_802_1 &&
                  even[39:16] == FOLLOW_UP_TLV_SUBTYPE && msg_length >= LEN_FOLLOW_UP) begin
                tlv_ok <= 1'b1;
                body[207] <= 1'b1;
                body[206:127] <= {even[15:0], odd};
              end else begin
                tlv_ok <= 1'b0;
              end
            end
            RX_TO_PDELAY: body[175:128] <= even[63:16];
            RX_TO_BMCA: begin
              if (row_type == MSG_ANNOUNCE) body[263:136] <= {even, odd};
              else body[175:48] <= {even, odd};
            end
            default: ;
          endcase
        end
        3'd4: begin
          path_present <= 1'b0;
          path_bad <= 1'b0;
          case (row_dest)
            RX_TO_SYNC: begin
              if (tlv_ok) body[126:31] <= {even, odd[63:32]};
            end
            RX_TO_BMCA: begin
              if (row_type == MSG_ANNOUNCE) begin
                if (msg_length >= PATH_TLV_START && even[63:48] == TLV_PATH_TRACE) begin
                  path_present <= 1'b1;
                  path_bad <= path_length[2:0] != '0 ||
                      17'(PATH_TLV_START) + 17'(path_length) > 17'(msg_length);
                  body[135:128] <= (32'(path_entries) > PT_MAX) ? 8'(PT_MAX) : path_entries[7:0];
                  body[126] <= 32'(path_entries) > PT_MAX;
                end
              end else begin
                body[47:32] <= even[63:48];
              end
            end
            default: ;
          endcase
        end
        3'd5: begin
          head.rx_ts.count <= trailer.ts_count;
          head.rx_ts.lane <= trailer.ts_lane;
          frame_overflow <= trailer.overflow;
          frame_bad <= !trailer.fcs_ok || trailer.rx_error;
          frame_cut <= trailer.truncated || !trailer.words_ok || trailer.no_data;
          frame_short <= trailer.byte_count < msg_length;
          no_data <= trailer.no_data;
          if (path_present) body[127] <= trailer.path_loop;
        end
        default: ;
      endcase
    end
  end

  always_comb begin
    msg = '0;
    msg.port = head.port;
    msg.domain = head.domain;
    msg.msg_type = wc_msg_type_e'(head.msg_type);
    msg.major_sdo_id = head.major_sdo_id;
    msg.domain_number = head.domain_number;
    msg.flags = head.flags;
    msg.correction = head.correction;
    msg.source_port_id = head.source_port_id;
    msg.sequence_id = head.sequence_id;
    msg.log_interval = head.log_interval;
    msg.rx_ts = head.rx_ts;
    msg.body[BODY_W-1:LIVE_LSB] = body;
  end

  // Assertions
`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  a_one_valid :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {sync_valid, pdelay_valid, bmca_valid}
  ));
  a_held_while_offered :
  assert property (@(posedge clk) disable iff (!rst_n)
      state == PS_OFFER && !offered_ready |=> state != PS_OFFER || $stable(
      msg
  ));
  a_no_withdraw_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      state == PS_OFFER && offered_hold && port_live |-> !withdraw);
  a_take_waiting :
  assert property (@(posedge clk) disable iff (!rst_n)
      take_valid |-> slot_state[take_slot] == RX_SLOT_WAIT);
  a_put_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      put_valid |-> slot_state[put_slot] == RX_SLOT_BUSY);
  a_read_in_slot :
  assert property (@(posedge clk) disable iff (!rst_n) rd_en |-> 32'(rd_addr) < 6 * NS);
  a_event_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      evt_valid && !evt_ready |=> evt_valid && $stable(
      evt
  ));
  a_offer_consumer :
  assert property (@(posedge clk) disable iff (!rst_n)
      state == PS_OFFER |-> dest != RX_TO_NONE && rx_dest_of(
      head.msg_type
  ) == dest);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
