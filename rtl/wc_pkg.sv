// Shared types, sizes and message constants for the Whitecap-gPTP engine
package wc_pkg;

  // Fixed maxima that size every struct; a build uses CFG for its own counts
  localparam int unsigned MAX_PORTS = 10;
  localparam int unsigned MAX_DOMAINS = 4;
  localparam int unsigned PORT_W = 4;
  localparam int unsigned DOMAIN_W = 2;
  localparam int unsigned COUNT_W = 20;
  localparam int unsigned LANE_W = 3;
  localparam int unsigned INCREMENT_W = 24;
  localparam int unsigned TAG_W = 8;
  localparam int unsigned BODY_W = 288;
  localparam int unsigned TX_BODY_W = 336;
  localparam int unsigned CTX_ADDR_W = 9;
  localparam int unsigned CTX_DATA_W = 256;
  localparam int unsigned ALU_W = 96;
  localparam int unsigned NUM_ALU_CLIENTS = 5;

  // Build configuration
  typedef struct packed {
    int unsigned num_ports;
    int unsigned num_domains;
    logic [15:0] xgmii_ports;
    int unsigned path_trace_entries;
    int unsigned event_fifo_depth;
  } wc_cfg_t;

  localparam wc_cfg_t WC_CFG_PRODUCT = '{
      num_ports: 10,
      num_domains: 4,
      xgmii_ports: 16'h0300,
      path_trace_entries: 128,
      event_fifo_depth: 64
  };

  // The small build is instantiated only by the formal harness and unit tests
  // verilator lint_off UNUSEDPARAM
  localparam wc_cfg_t WC_CFG_SMALL = '{
      num_ports: 2,
      num_domains: 2,
      xgmii_ports: 16'h0002,
      path_trace_entries: 8,
      event_fifo_depth: 4
  };
  // verilator lint_on UNUSEDPARAM

  // Time formats
  typedef struct packed {
    logic [47:0] sec;
    logic [29:0] ns;
    logic [15:0] frac;
  } wc_time_t;

  typedef struct packed {
    logic [47:0] sec;
    logic [31:0] ns;
  } wc_ts80_t;

  // Durations and corrections are ns x 2^16, rate ratios are (ratio - 1) x 2^41
  typedef logic signed [63:0] wc_dur_t;
  typedef logic signed [31:0] wc_rate_t;

  typedef struct packed {
    logic [COUNT_W-1:0] count;
    logic [LANE_W-1:0] lane;
  } wc_raw_ts_t;

  typedef struct packed {
    logic [63:0] clock_identity;
    logic [15:0] port_number;
  } wc_port_id_t;

  // LocalClock nanoseconds wrap and the XGMII lane step (0.8 ns x 2^16, rounded)
  localparam logic [29:0] NS_PER_SEC = 30'd1_000_000_000;
  localparam logic [31:0] LANE_STEP_SCALED = 32'd52429;

  // Message fields
  typedef enum logic [3:0] {
    MSG_SYNC = 4'h0,
    MSG_DELAY_REQ = 4'h1,
    MSG_PDELAY_REQ = 4'h2,
    MSG_PDELAY_RESP = 4'h3,
    MSG_FOLLOW_UP = 4'h8,
    MSG_DELAY_RESP = 4'h9,
    MSG_PDELAY_RESP_FUP = 4'hA,
    MSG_ANNOUNCE = 4'hB,
    MSG_SIGNALING = 4'hC,
    MSG_MANAGEMENT = 4'hD
  } wc_msg_type_e;

  localparam logic [3:0] SDO_GPTP = 4'h1;
  localparam logic [3:0] SDO_CMLDS = 4'h2;
  localparam logic [3:0] VERSION_PTP = 4'h2;
  localparam logic [3:0] MINOR_VERSION_PTP = 4'h1;
  localparam logic [47:0] GPTP_DA = 48'h0180_C200_000E;
  localparam logic [15:0] GPTP_ETHERTYPE = 16'h88F7;
  localparam logic [15:0] FLAG_TWO_STEP = 16'h0200;
  localparam logic [15:0] TLV_ORG_EXTENSION = 16'h0003;
  localparam logic [15:0] TLV_PATH_TRACE = 16'h0008;
  localparam logic [23:0] ORG_ID_IEEE_802_1 = 24'h0080C2;

  // Message lengths (PTP bytes, header included)
  localparam logic [15:0] LEN_SYNC = 16'd44;
  // One-step Sync length, for the one-step transmit path
  // verilator lint_off UNUSEDPARAM
  localparam logic [15:0] LEN_SYNC_ONE_STEP = 16'd76;
  // verilator lint_on UNUSEDPARAM
  localparam logic [15:0] LEN_FOLLOW_UP = 16'd76;
  localparam logic [15:0] LEN_PDELAY = 16'd54;
  localparam logic [15:0] LEN_ANNOUNCE_BASE = 16'd64;

  typedef enum logic [1:0] {
    ROLE_DISABLED = 2'd0,
    ROLE_MASTER = 2'd1,
    ROLE_SLAVE = 2'd2,
    ROLE_PASSIVE = 2'd3
  } wc_role_e;

  typedef logic [MAX_DOMAINS-1:0][MAX_PORTS-1:0][1:0] wc_role_vec_t;

  // Receive FIFO word: message bytes big-endian, byte 0 in data[63:56]
  typedef struct packed {
    logic trailer;
    logic [63:0] data;
  } wc_rx_word_t;

  typedef struct packed {
    logic [COUNT_W-1:0] ts_count;
    logic [LANE_W-1:0] ts_lane;
    logic [15:0] byte_count;
    logic fcs_ok;
    logic truncated;
    logic overflow;
    logic rx_error;
    logic [20:0] reserved;
  } wc_rx_trailer_t;

  // Message presented by dispatch; body is read through one of the views below
  typedef struct packed {
    logic [PORT_W-1:0] port;
    logic [DOMAIN_W-1:0] domain;
    wc_msg_type_e msg_type;
    logic [3:0] major_sdo_id;
    logic [7:0] domain_number;
    logic [15:0] flags;
    wc_dur_t correction;
    wc_port_id_t source_port_id;
    logic [15:0] sequence_id;
    logic [7:0] log_interval;
    wc_raw_ts_t rx_ts;
    logic [BODY_W-1:0] body;
  } wc_rx_msg_t;

  typedef struct packed {
    wc_ts80_t origin;
    logic tlv_present;
    wc_rate_t rate_offset;
    logic [15:0] gm_time_base_indicator;
    logic [95:0] last_gm_phase_change;
    logic [31:0] scaled_last_gm_freq_change;
    logic [30:0] reserved;
  } wc_body_sync_t;

  typedef struct packed {
    wc_ts80_t timestamp;
    wc_port_id_t requesting_port_id;
    logic [127:0] reserved;
  } wc_body_pdelay_t;

  typedef struct packed {
    logic [15:0] current_utc_offset;
    logic [7:0] priority1;
    logic [31:0] clock_quality;
    logic [7:0] priority2;
    logic [63:0] gm_identity;
    logic [15:0] steps_removed;
    logic [7:0] time_source;
    logic [7:0] path_entries;
    logic path_loop;
    logic path_overflow;
    logic [125:0] reserved;
  } wc_body_announce_t;

  // Announce path-trace entries streamed from the drain
  typedef struct packed {
    logic [PORT_W-1:0] port;
    logic [7:0] index;
    logic [63:0] clock_identity;
    logic last;
  } wc_pt_entry_t;

  // Receive frame buffer bookkeeping, shared by the dispatch drain and parser
  typedef enum logic [1:0] {
    RX_SLOT_FREE = 2'd0,
    RX_SLOT_FILL = 2'd1,
    RX_SLOT_WAIT = 2'd2,
    RX_SLOT_BUSY = 2'd3
  } wc_rx_slot_e;

  typedef enum logic [1:0] {
    RX_TO_SYNC = 2'd0,
    RX_TO_PDELAY = 2'd1,
    RX_TO_BMCA = 2'd2,
    RX_TO_NONE = 2'd3
  } wc_rx_dest_e;

  // Trailer as stored in a slot: the drain's findings fill reserved bits
  typedef struct packed {
    logic [COUNT_W-1:0] ts_count;
    logic [LANE_W-1:0] ts_lane;
    logic [15:0] byte_count;
    logic fcs_ok;
    logic truncated;
    logic overflow;
    logic rx_error;
    logic words_ok;
    logic no_data;
    logic path_loop;
    logic [17:0] reserved;
  } wc_rx_slot_trailer_t;

  function automatic wc_rx_dest_e rx_dest_of(input logic [3:0] msg_type);
    case (msg_type)
      MSG_SYNC, MSG_FOLLOW_UP: return RX_TO_SYNC;
      MSG_PDELAY_REQ, MSG_PDELAY_RESP, MSG_PDELAY_RESP_FUP: return RX_TO_PDELAY;
      MSG_ANNOUNCE, MSG_SIGNALING: return RX_TO_BMCA;
      default: return RX_TO_NONE;
    endcase
  endfunction

  // Transmit requests, reports and completions
  typedef enum logic [2:0] {
    TXK_SYNC = 3'd0,
    TXK_FOLLOW_UP = 3'd1,
    TXK_PDELAY_REQ = 3'd2,
    TXK_PDELAY_RESP = 3'd3,
    TXK_PDELAY_RESP_FUP = 3'd4,
    TXK_ANNOUNCE = 3'd5,
    TXK_SIGNALING = 3'd6
  } wc_tx_kind_e;

  typedef struct packed {
    logic [MAX_PORTS-1:0] port_mask;
    logic [DOMAIN_W-1:0] domain;
    wc_tx_kind_e kind;
    logic cancel;
    logic [15:0] ref_id;
    logic [TX_BODY_W-1:0] body;
  } wc_tx_req_t;

  // Relay banks of the Sync relay, one per relay of a domain that may still
  // owe a Follow_Up. Word 0 of a bank has the layout of domain word 0.
  localparam int unsigned RELAY_BANKS = 16;
  localparam int unsigned RELAY_BANK_W = 4;

  // Follow_Up information TLV fields in the layout of domain word 0:
  // gmTimeBaseIndicator [15:0], lastGmPhaseChange [111:16],
  // scaledLastGmFreqChange [143:112]
  localparam int unsigned FUP_TLV_W = 144;

  typedef struct packed {
    logic [FUP_TLV_W-1:0] tlv;
    wc_ts80_t origin;
    wc_dur_t correction;
    wc_rate_t rate_offset;
    logic [15:0] sequence_id;
  } wc_tx_body_fup_t;

  typedef struct packed {
    wc_ts80_t timestamp;
    wc_port_id_t requesting_port_id;
    logic [15:0] sequence_id;
    logic [15:0] correction_frac;
  } wc_tx_body_pdelay_t;

  typedef struct packed {
    logic [COUNT_W-1:0] ts_count;
    logic [LANE_W-1:0] ts_lane;
    logic [3:0] msg_type;
    logic [3:0] major_sdo_id;
    logic [7:0] domain_number;
    logic [15:0] sequence_id;
    logic two_step;
    logic one_step_done;
    logic fallback;
  } wc_tx_stamp_t;

  typedef struct packed {
    logic [PORT_W-1:0] port;
    logic [DOMAIN_W-1:0] domain;
    wc_tx_kind_e kind;
    logic [15:0] sequence_id;
    logic [15:0] ref_id;
    wc_raw_ts_t tx_ts;
    logic dropped;
    // twoStepFlag of the frame as it left the shim
    logic two_step;
  } wc_tx_rpt_t;

  typedef struct packed {
    wc_tx_kind_e kind;
    logic [DOMAIN_W-1:0] domain;
    logic [2:0] serial;
  } wc_tag_t;

  // One-step slot, loaded into a transmit shim before its Sync is streamed.
  // prepared is the correction (ns x 2^16) of a frame whose SFD is stamped
  // at count ref_count in lane 0, without egress latency. It is shared by
  // every port of the Sync, while sequence_id and latency (the port's egress
  // latency register, signed ns x 2^16) are the port's own and the shim adds
  // latency to prepared as it takes the slot. step is the correction gained
  // per count (increment x rate ratio, ns x 2^16) and lane_term the extra for
  // an SFD in lane 4. The slot should reach the shim before its count passes
  // ref_count.
  typedef struct packed {
    logic [DOMAIN_W-1:0] domain;
    logic [7:0] domain_number;
    logic [15:0] sequence_id;
    wc_dur_t prepared;
    logic [31:0] step;
    logic [COUNT_W-1:0] ref_count;
    logic [31:0] lane_term;
    logic [31:0] latency;
  } wc_onestep_slot_t;

  // Interval timers and receipt timeouts
  typedef enum logic [2:0] {
    TMR_PDELAY_TX = 3'd0,
    TMR_SYNC_TX = 3'd1,
    TMR_ANNOUNCE_TX = 3'd2,
    TMR_SIGNALING_TX = 3'd3,
    TMR_SYNC_RX_TIMEOUT = 3'd4,
    TMR_FUP_TIMEOUT = 3'd5,
    TMR_ANNOUNCE_RX_TIMEOUT = 3'd6,
    TMR_SIGNALING_RX_TIMEOUT = 3'd7
  } wc_tmr_kind_e;

  typedef struct packed {
    wc_tmr_kind_e kind;
    logic [PORT_W-1:0] port;
    logic [DOMAIN_W-1:0] domain;
    logic stop;
  } wc_tmr_evt_t;

  // Context RAM client port (whole 256-bit words)
  typedef struct packed {
    logic write;
    logic [CTX_ADDR_W-1:0] addr;
    logic [CTX_DATA_W-1:0] wdata;
  } wc_ctx_req_t;

  typedef struct packed {logic [CTX_DATA_W-1:0] rdata;} wc_ctx_rsp_t;

  localparam logic [CTX_ADDR_W-1:0] CTX_PD_BASE = 9'd0;
  localparam logic [CTX_ADDR_W-1:0] CTX_PORT_BASE = 9'd160;
  localparam logic [CTX_ADDR_W-1:0] CTX_DOMAIN_BASE = 9'd208;
  localparam logic [CTX_ADDR_W-1:0] CTX_RELAY_BASE = 9'd256;
  localparam logic [CTX_ADDR_W-1:0] CTX_FUP_QUEUE_BASE = 9'd384;
  localparam logic [CTX_ADDR_W-1:0] CTX_FUP_TLV_BASE = 9'd424;

  // Arithmetic unit
  typedef enum logic [2:0] {
    ALU_CONV = 3'd0,
    ALU_TDIFF = 3'd1,
    ALU_TSUM = 3'd2,
    ALU_ADD = 3'd3,
    ALU_SUB = 3'd4,
    ALU_MUL = 3'd5,
    ALU_DIV = 3'd6
  } wc_alu_op_e;

  typedef enum logic [2:0] {
    ALU_CLIENT_ONESTEP = 3'd0,
    ALU_CLIENT_RELAY = 3'd1,
    ALU_CLIENT_PDELAY = 3'd2,
    ALU_CLIENT_SERVO = 3'd3,
    ALU_CLIENT_TIO = 3'd4
  } wc_alu_client_e;

  typedef struct packed {
    wc_alu_op_e op;
    logic [ALU_W-1:0] a;
    logic [ALU_W-1:0] b;
    logic [6:0] shift;
    logic [7:0] tag;
  } wc_alu_req_t;

  typedef struct packed {
    logic [ALU_W-1:0] result;
    logic overflow;
    logic [7:0] tag;
  } wc_alu_rsp_t;

  // Peer-delay results looked up by the relay
  typedef struct packed {logic [PORT_W-1:0] port;} wc_pd_lookup_req_t;

  typedef struct packed {
    wc_dur_t mean_link_delay;
    wc_rate_t neighbor_rate_ratio;
    logic valid;
  } wc_pd_lookup_rsp_t;

  // Servo input from a paired Sync on the slave port
  typedef struct packed {
    logic [DOMAIN_W-1:0] domain;
    wc_ts80_t gm_origin;
    wc_dur_t correction;
    wc_time_t ingress;
    wc_rate_t rate_ratio;
  } wc_servo_sample_t;

  // Transmit bodies of the relay, BMCA and neighbor-detection requests
  typedef struct packed {
    wc_ts80_t origin;
    wc_rate_t rate_offset;
    logic one_step;
    logic [78:0] reserved;
  } wc_tx_body_sync_t;

  // Body of a one-step Sync request for one port: the slot values of
  // wc_onestep_slot_t, with one_step at the bit it has in wc_tx_body_sync_t
  typedef struct packed {
    wc_dur_t prepared;
    logic [31:0] step;
    logic [15:0] reserved_high;
    logic one_step;
    logic [COUNT_W-1:0] ref_count;
    logic [31:0] lane_term;
    logic [26:0] reserved;
  } wc_tx_body_onestep_t;

  typedef struct packed {
    logic [15:0] flags;
    logic [15:0] current_utc_offset;
    logic [7:0] priority1;
    logic [31:0] clock_quality;
    logic [7:0] priority2;
    logic [63:0] gm_identity;
    logic [15:0] steps_removed;
    logic [7:0] time_source;
    logic [23:0] reserved;
  } wc_tx_body_announce_t;

  typedef struct packed {
    logic [7:0] log_gptp_capable_interval;
    logic [7:0] tlv_flags;
    logic [175:0] reserved;
  } wc_tx_body_signaling_t;

  // Register window of a unit that keeps its own settings (BMCA, servo,
  // domain clocks, time I/O); addresses are word offsets in the window
  typedef struct packed {
    logic write;
    logic [7:0] addr;
    logic [31:0] wdata;
  } wc_ureg_req_t;

  typedef struct packed {logic [31:0] rdata;} wc_ureg_rsp_t;

  // Domain clock: domain time = domain_time + (t - local_time) x (1 + rate) for
  // LocalClock t, rate as (ratio - 1) x 2^41
  typedef struct packed {
    wc_time_t local_time;
    wc_time_t domain_time;
    wc_rate_t rate;
  } wc_vclk_anchor_t;

  // One servo write to a domain clock; increment is the running copy's
  // advance per clk cycle in ns x 2^40
  typedef struct packed {
    logic [DOMAIN_W-1:0] domain;
    logic step;
    wc_vclk_anchor_t anchor;
    logic [47:0] increment;
  } wc_vclk_update_t;

  // Counter events
  typedef enum logic [1:0] {
    CNT_RX = 2'd0,
    CNT_TX = 2'd1,
    CNT_DISCARD = 2'd2
  } wc_cnt_kind_e;

  typedef enum logic [4:0] {
    RSN_NONE = 5'd0,
    RSN_FCS = 5'd1,
    RSN_OVERFLOW = 5'd2,
    RSN_TRUNCATED = 5'd3,
    RSN_HEADER = 5'd4,
    RSN_LENGTH = 5'd5,
    RSN_TYPE = 5'd6,
    RSN_DOMAIN = 5'd7,
    RSN_OWN = 5'd8,
    RSN_BUSY = 5'd9,
    RSN_NOT_SLAVE = 5'd10,
    RSN_FUP_EARLY = 5'd11,
    RSN_FUP_DUPLICATE = 5'd12,
    RSN_FUP_LATE = 5'd13,
    RSN_FUP_TIMEOUT = 5'd14,
    RSN_SYNC_TIMEOUT = 5'd15,
    RSN_REPLACED = 5'd16,
    RSN_NO_RECORD = 5'd17,
    RSN_DROPPED = 5'd18,
    RSN_PDELAY_MISMATCH = 5'd19,
    RSN_PDELAY_MULTIPLE = 5'd20,
    RSN_PDELAY_LOST = 5'd21,
    RSN_LINK_DOWN = 5'd22,
    RSN_LOOP = 5'd23,
    RSN_FALLBACK = 5'd24,
    RSN_STEPS_REMOVED = 5'd25,
    RSN_NOT_CAPABLE = 5'd26,
    RSN_ANNOUNCE_TIMEOUT = 5'd27,
    RSN_NEIGHBOR_TIMEOUT = 5'd28,
    RSN_EVENT_OVERFLOW = 5'd29,
    RSN_ONESTEP_MISMATCH = 5'd30,
    RSN_STEP = 5'd31
  } wc_cnt_reason_e;

  typedef struct packed {
    logic [PORT_W-1:0] port;
    logic [3:0] msg_type;
    wc_cnt_kind_e kind;
    wc_cnt_reason_e reason;
  } wc_cnt_evt_t;

  // Counter and interrupt sources into wc_csr, by index
  typedef enum logic [2:0] {
    EVT_SRC_DISPATCH = 3'd0,
    EVT_SRC_PDELAY = 3'd1,
    EVT_SRC_SYNC = 3'd2,
    EVT_SRC_MSG = 3'd3,
    EVT_SRC_BMCA = 3'd4,
    EVT_SRC_SERVO = 3'd5,
    EVT_SRC_TIO = 3'd6
  } wc_evt_src_e;

  localparam int unsigned NUM_CNT_SRC = 7;
  localparam int unsigned NUM_IRQ_SRC = 7;

  // Per-port-domain settings reached through their owners
  typedef enum logic [1:0] {
    PDF_DESIRED_ROLE = 2'd0,
    PDF_LOG_SYNC_INTERVAL = 2'd1,
    PDF_LOG_ANNOUNCE_INTERVAL = 2'd2,
    PDF_LOG_SIGNALING_INTERVAL = 2'd3
  } wc_pd_field_e;

  typedef struct packed {
    logic write;
    logic [PORT_W-1:0] port;
    logic [DOMAIN_W-1:0] domain;
    wc_pd_field_e field;
    logic [7:0] wdata;
  } wc_pdcfg_req_t;

  typedef struct packed {logic [7:0] rdata;} wc_pdcfg_rsp_t;

  // Register image delivered by the CSR block
  typedef struct packed {
    logic [63:0] clock_identity;
    logic [47:0] mac_base;
    logic [INCREMENT_W-1:0] lclk_increment;
    logic cmlds_enable;
    logic [MAX_PORTS-1:0] port_enable;
    logic [MAX_PORTS-1:0][31:0] ingress_latency;
    logic [MAX_PORTS-1:0][31:0] egress_latency;
    logic [MAX_PORTS-1:0][7:0] log_pdelay_interval;
    logic [MAX_DOMAINS-1:0] domain_enable;
    logic [MAX_DOMAINS-1:0][7:0] domain_number;
    logic [MAX_DOMAINS-1:0] external_port_config;
    logic [31:0] mean_link_delay_threshold;
    logic [7:0] allowed_lost_responses;
    logic [7:0] allowed_faults;
    logic [15:0] pdelay_holdoff_intervals;
    logic [7:0] sync_receipt_timeout;
    logic [7:0] announce_receipt_timeout;
    logic [7:0] follow_up_timeout_log;
    logic [MAX_PORTS-1:0] one_step_enable;
    logic [7:0] gptp_capable_receipt_timeout;
    logic [DOMAIN_W-1:0] time_bus_domain;
    logic [MAX_DOMAINS-1:0][7:0] priority1;
    logic [MAX_DOMAINS-1:0][7:0] clock_class;
    logic [MAX_DOMAINS-1:0][7:0] clock_accuracy;
    logic [MAX_DOMAINS-1:0][15:0] offset_scaled_log_variance;
    logic [MAX_DOMAINS-1:0][7:0] priority2;
    logic [MAX_DOMAINS-1:0][7:0] time_source;
  } wc_regs_t;

  // Interrupt sources
  typedef enum logic [3:0] {
    IRQ_NO_RECORD = 4'd0,
    IRQ_AS_CAPABLE = 4'd1,
    IRQ_ROLE_CHANGE = 4'd2,
    IRQ_SYNC_TIMEOUT = 4'd3,
    IRQ_FUP_REFUSED = 4'd4,
    IRQ_PDELAY_MULTIPLE = 4'd5,
    IRQ_RX_OVERFLOW = 4'd6,
    IRQ_STEP = 4'd7,
    IRQ_EVENT_OVERFLOW = 4'd8,
    IRQ_LOCK = 4'd9,
    IRQ_NEIGHBOR = 4'd10,
    IRQ_GM_CHANGE = 4'd11,
    IRQ_HOLDOVER = 4'd12,
    IRQ_EVENT = 4'd13
  } wc_irq_e;

  localparam int unsigned NUM_IRQ = 14;

  function automatic logic [CTX_ADDR_W-1:0] ctx_pd_addr(input logic [PORT_W-1:0] port,
                                                        input logic [DOMAIN_W-1:0] domain,
                                                        input logic [1:0] word);
    return CTX_PD_BASE + {1'b0, port, domain, word};
  endfunction

  function automatic logic [CTX_ADDR_W-1:0] ctx_port_addr(input logic [PORT_W-1:0] port,
                                                          input logic [1:0] word);
    return CTX_PORT_BASE + {3'b000, port, word};
  endfunction

  function automatic logic [CTX_ADDR_W-1:0] ctx_domain_addr(input logic [DOMAIN_W-1:0] domain,
                                                            input logic [1:0] word);
    return CTX_DOMAIN_BASE + {5'd0, domain, word};
  endfunction

  // Word 0 (Follow_Up information TLV, origin, upstream sequenceId) and word 1
  // (the relay's own terms) of a relay bank
  function automatic logic [CTX_ADDR_W-1:0] ctx_relay_addr(input logic [DOMAIN_W-1:0] domain,
                                                           input logic [RELAY_BANK_W-1:0] bank,
                                                           input logic word);
    return CTX_RELAY_BASE + {2'd0, domain, bank, word};
  endfunction

  // Second Follow_Up body of a port and domain, behind the pending one
  function automatic logic [CTX_ADDR_W-1:0] ctx_fup_queue_addr(input logic [PORT_W-1:0] port,
                                                               input logic [DOMAIN_W-1:0] domain);
    return CTX_FUP_QUEUE_BASE + {3'd0, port, domain};
  endfunction

  // TLV fields of the Follow_Up body in place 0 (port-domain word 1) or in
  // place 1 (the queue word) of a port and domain
  function automatic logic [CTX_ADDR_W-1:0] ctx_fup_tlv_addr(input logic [PORT_W-1:0] port,
                                                             input logic [DOMAIN_W-1:0] domain,
                                                             input logic place);
    return CTX_FUP_TLV_BASE + (place ? CTX_ADDR_W'(40) : '0) + {3'd0, port, domain};
  endfunction

endpackage
