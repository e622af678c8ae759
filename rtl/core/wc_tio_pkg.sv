// Types and RAM layout of time I/O
package wc_tio_pkg;
  import wc_pkg::*;

  localparam int unsigned NUM_PINS = 4;
  localparam int unsigned PIN_W = 2;
  localparam int unsigned OUTPUTS = 3;
  localparam int unsigned OUT_W = 2;
  localparam int unsigned KEY_W = 40;
  localparam int unsigned DOMAIN_WORDS = 16;
  localparam int unsigned DOMAIN_WORD_SHIFT = $clog2(DOMAIN_WORDS);
  localparam int unsigned CAPTURE_DEPTH = 4;

  // Output index within a domain
  localparam logic [OUT_W-1:0] OUT_PPS = 2'd0;

  // A LocalClock time as the outputs compare it, with seconds modulo 4, ns and
  // the top byte of the fraction. Every loaded time lies within 2 s of now.
  typedef logic [KEY_W-1:0] key_t;

  function automatic key_t key_of(input wc_time_t value);
    return {value.sec[1:0], value.ns, value.frac[15:8]};
  endfunction

  // True when now has reached the loaded time. A loaded time up to 2^30 ns
  // ahead can lie two seconds fields on, so a difference of two is decided by
  // the rest of the key: ahead when that is below now's, else a time past.
  function automatic logic key_due(input key_t loaded, input key_t now_key);
    logic [1:0] seconds_ahead;
    seconds_ahead = loaded[KEY_W-1-:2] - now_key[KEY_W-1-:2];
    unique case (seconds_ahead)
      2'd0: return loaded[KEY_W-3:0] <= now_key[KEY_W-3:0];
      2'd1: return 1'b0;
      2'd2: return loaded[KEY_W-3:0] >= now_key[KEY_W-3:0];
      default: return 1'b1;
    endcase
  endfunction

  // Event FIFO entry
  typedef struct packed {
    logic [31:0] sec;
    logic [PIN_W-1:0] pin;
    logic [29:0] ns;
  } event_t;

  // One capture cycle, with the count of the sampling edge and the pins
  typedef struct packed {
    logic [COUNT_W-1:0]  count;
    logic [NUM_PINS-1:0] pins;
  } capture_t;

  // Setting and state words of one domain, after the FIFO words
  localparam int unsigned W_PPS_WIDTH = 0;
  localparam int unsigned W_TRIG_BASE = 1;
  localparam int unsigned TRIG_WORDS = 5;
  localparam logic [3:0] T_SEC_LO = 4'd0;
  localparam logic [3:0] T_SEC_HI = 4'd1;
  localparam logic [3:0] T_NS = 4'd2;
  localparam logic [3:0] T_PERIOD = 4'd3;
  localparam logic [3:0] T_WIDTH = 4'd4;
  localparam int unsigned W_PPS_EDGE = 11;
  localparam int unsigned W_TRIG_EDGE = 12;

  // First setting word of trigger 0 and trigger 1 (outputs 1 and 2)
  function automatic logic [3:0] trig_base(input logic [OUT_W-1:0] out);
    return out == 2'd1 ? 4'(W_TRIG_BASE) : 4'(W_TRIG_BASE + TRIG_WORDS);
  endfunction

  function automatic logic [3:0] trig_word(input logic [OUT_W-1:0] out, input logic [3:0] field);
    return trig_base(out) + field;
  endfunction

  // Word holding the width of an output
  function automatic logic [3:0] width_word(input logic [OUT_W-1:0] out);
    if (out == OUT_PPS) return 4'(W_PPS_WIDTH);
    return trig_word(out, T_WIDTH);
  endfunction

  // The kept edge of a trigger and its falling time sit in two words. PPS
  // keeps both in one, with edge seconds 23:0 above the falling time.
  function automatic logic [3:0] edge_word(input logic [OUT_W-1:0] out);
    if (out == OUT_PPS) return 4'(W_PPS_EDGE);
    return out == 2'd1 ? 4'(W_TRIG_EDGE) : 4'(W_TRIG_EDGE + 2);
  endfunction

  function automatic logic [3:0] fall_word(input logic [OUT_W-1:0] out);
    if (out == OUT_PPS) return 4'(W_PPS_EDGE);
    return edge_word(out) + 4'd1;
  endfunction

  localparam int unsigned PPS_EDGE_SEC_W = 24;
  localparam int unsigned TRIG_EDGE_SEC_W = 34;

  // Register offsets in the window
  localparam logic [3:0] R_CTRL = 4'h0;
  localparam logic [3:0] R_STATUS = 4'hC;
  localparam logic [7:0] R_EVT_CTRL = 8'h40;
  localparam logic [7:0] R_EVT_STATUS = 8'h41;
  localparam logic [7:0] R_EVT_SEC = 8'h42;
  localparam logic [7:0] R_EVT_NS = 8'h43;
  localparam logic [7:0] R_EVT_DROPPED = 8'h44;
  localparam logic [7:0] R_TIME_STATUS = 8'h45;

  // Output state
  typedef enum logic [2:0] {
    PS_OFF   = 3'd0,
    PS_ARMED = 3'd1,
    PS_WAKE  = 3'd2,
    PS_LOAD  = 3'd3,
    PS_HIGH  = 3'd4
  } pulse_state_e;

  // Sequencer steps, also carried in the ALU tag
  typedef enum logic [5:0] {
    S_IDLE,
    S_R_LATCH,
    S_E_MUL,
    S_E_SUB,
    S_D_TDIFF,
    S_D_MUL,
    S_D_ADD,
    S_D_CHECK,
    S_D_DIV,
    S_D_SEC,
    S_D_SMUL,
    S_D_SUB,
    S_D_TSUM,
    S_Q_DIV,
    S_T0M,
    S_J_BEGIN,
    S_J_READ,
    S_J_RECON,
    S_J_RECON2,
    S_J_ADV,
    S_J_DELTA,
    S_J_KEEP,
    S_J_SREAD,
    S_J_RA_DIFF,
    S_J_RA_DECIDE,
    S_J_RA_DIV,
    S_J_RA_MUL,
    S_J_RA_SUB,
    S_J_GAP,
    S_J_EDGE,
    S_J_WAKE,
    S_J_LMUL,
    S_J_LADD,
    S_J_LTSUM,
    S_J_WMUL,
    S_J_WADD,
    S_J_WTSUM,
    S_J_COMMIT,
    S_J_WR_EDGE,
    S_J_WR_FALL,
    S_J_ARM,
    S_J_INVALID,
    S_J_NEXT,
    S_E_PUSH,
    S_E_DROP
  } seq_state_e;

endpackage
