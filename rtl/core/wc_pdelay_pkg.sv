// Types and helpers shared by the peer delay modules
package wc_pdelay_pkg;
  import wc_pkg::*;

  // RAM layout: twelve words per port
  localparam int unsigned RAM_WORDS = 128;
  localparam int unsigned RAM_W = 64;
  localparam int unsigned ADDR_W = $clog2(RAM_WORDS);
  localparam int unsigned WORD_W = 4;

  typedef enum logic [WORD_W-1:0] {
    W_T1 = 4'd0,
    W_T2C = 4'd1,
    W_T4A = 4'd2,
    W_T4B = 4'd3,
    W_T3CA = 4'd4,
    W_T3CB = 4'd5,
    W_MLD = 4'd6,
    W_STAT = 4'd7,
    W_TICK = 4'd8,
    W_RSP_CLK = 4'd9,
    W_RQ_CLK = 4'd10,
    W_RQ_PN = 4'd11
  } word_e;

  // W_STAT: rate | sequenceId of the outstanding request | responder portNumber
  typedef struct packed {
    wc_rate_t rate;
    logic [15:0] sequence_id;
    logic [15:0] responder_port;
  } stat_word_t;

  // W_TICK: counters kept across exchanges
  typedef struct packed {
    logic [29:0] spare;
    logic [1:0]  multiple;
    logic [7:0]  faults;
    logic [7:0]  lost;
    logic [15:0] holdoff;
  } tick_word_t;

  // W_RQ_PN: the last Pdelay_Req answered on this port
  typedef struct packed {
    logic [31:0] spare;
    logic [15:0] requester_port;
    logic [15:0] sequence_id;
  } request_word_t;

  // Exchange state of the initiator
  typedef enum logic [2:0] {
    X_IDLE,
    X_WAIT_T1,
    X_WAIT_RESP,
    X_WAIT_FUP,
    X_CALC,
    X_DONE,
    X_MULTI,
    X_LOST
  } xstate_e;

  // ALU steps, carried in the low half of the tag
  typedef enum logic [3:0] {
    S_T1,
    S_T4,
    S_T2C,
    S_T3C,
    S_D41,
    S_D32,
    S_D32_WIN,
    S_NUM,
    S_DEN,
    S_DIFF,
    S_RATE,
    S_PROD,
    S_X,
    S_TWOD,
    S_THR,
    S_RESP
  } step_e;

  // Computation steps queued per port
  typedef enum logic [2:0] {
    C_START,
    C_RATE,
    C_DIV,
    C_MLD,
    C_SUM,
    C_THR,
    C_COMMIT
  } cont_e;

  typedef enum logic [4:0] {
    OP_IDLE,
    OP_INIT,
    OP_TICK,
    OP_RPT_REQ,
    OP_RPT_RESP,
    OP_RPT_DISCARD,
    OP_RX_REQ,
    OP_RX_RESP,
    OP_RX_FUP,
    OP_RX_DISCARD,
    OP_C_START,
    OP_C_RATE,
    OP_C_DIV,
    OP_C_MLD,
    OP_C_SUM,
    OP_C_THR,
    OP_C_COMMIT
  } op_e;

  // How an operand word is widened to 96 bits
  typedef enum logic [1:0] {
    AK_TIME,
    AK_DUR,
    AK_DIVIDEND,
    AK_ZERO
  } a_kind_e;

  typedef enum logic {
    BK_TIME,
    BK_DUR
  } b_kind_e;

  localparam int unsigned STEP_W = 4;
  localparam int unsigned INFLIGHT_W = 4;
  localparam logic [INFLIGHT_W-1:0] INFLIGHT_MAX = '1;
  localparam int unsigned CNT_DEPTH = 4;
  localparam int unsigned CNT_COUNT_W = $clog2(CNT_DEPTH) + 1;
  localparam logic [1:0] MULTIPLE_LIMIT = 2'd3;
  localparam logic [6:0] RATE_SHIFT = 7'd41;
  localparam int unsigned DIVIDEND_W = ALU_W - int'(RATE_SHIFT);

  function automatic logic [ADDR_W-1:0] word_addr(input logic [PORT_W-1:0] port, input word_e word);
    return {port, 3'b000} + {1'b0, port, 2'b00} + ADDR_W'(word);
  endfunction

  // Stored times keep 17 bits of seconds, which is enough because every
  // difference we take is between times less than 2^15 s apart.
  function automatic logic [RAM_W-1:0] compact_ts80(input wc_ts80_t value);
    return {1'b0, value.sec[16:0], value.ns[29:0], 16'h0000};
  endfunction

  function automatic logic [RAM_W-1:0] sign_extend32(input logic [31:0] value);
    return {{32{value[31]}}, value};
  endfunction

  function automatic logic [7:0] saturating_increment(input logic [7:0] value);
    return (value == 8'hFF) ? value : value + 8'd1;
  endfunction

  // What a job step asks for, and what it does once it fires
  typedef struct packed {
    logic finish;
    logic alu_load;
    wc_alu_op_e alu_op;
    a_kind_e a_kind;
    b_kind_e b_kind;
    logic [RAM_W-1:0] a;
    logic [RAM_W-1:0] b;
    step_e step;
    logic tx_load;
    logic tx_reserve;
    wc_tx_kind_e tx_kind;
    wc_tx_body_pdelay_t tx_body;
    logic consume_rx;
    logic consume_rpt;
    logic cnt_push;
    logic [3:0] cnt_msg_type;
    wc_cnt_reason_e cnt_reason;
    logic set_xstate;
    xstate_e new_xstate;
    logic set_as_capable;
    logic new_as_capable;
    logic clear_window;
    logic commit_window;
    logic set_rate_valid;
    logic new_rate_valid;
    logic toggle_parity;
    logic set_waiting;
    logic new_waiting;
    logic abort_port;
    logic stop_pulse;
    logic init_done;
    logic set_rate_q;
    logic [32:0] new_rate_q;
    logic set_flag;
    logic new_flag;
  } effects_t;

  typedef struct packed {
    logic gate;
    logic needs_offer;
    logic ram_en;
    logic ram_we;
    word_e ram_word;
    logic [RAM_W-1:0] ram_wdata;
    effects_t fx;
  } step_cmd_t;

  // The job and the state of its port, as the step decoders see them
  typedef struct packed {
    op_e op;
    logic [STEP_W-1:0] step;
    logic [PORT_W-1:0] port;
    xstate_e state;
    logic bank;
    logic window;
    logic rate_valid;
    logic parity;
    logic waiting;
    logic flag;
    logic [32:0] rate_q;
    logic [31:0] ingress_latency;
    logic [31:0] egress_latency;
  } job_view_t;

endpackage
