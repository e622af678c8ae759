// Types shared by the Sync relay and its job slots
package wc_sync_pkg;
  import wc_pkg::*;

  // A relay's generation is the number of its relay bank
  localparam int unsigned GEN_W = RELAY_BANK_W;
  localparam int unsigned JOBS = 3;
  localparam int unsigned JOB_W = $clog2(JOBS);
  localparam int unsigned VALUE_W = 128;
  localparam int unsigned TIME_W = $bits(wc_time_t);

  // Sync state of a domain
  typedef enum logic [1:0] {
    SS_NONE = 2'd0,
    SS_HELD = 2'd1,
    SS_PAIRED = 2'd2,
    SS_ABANDONED = 2'd3
  } wc_sync_state_e;

  // Relay record of one port and domain
  typedef enum logic [1:0] {
    PD_IDLE = 2'd0,
    PD_SENT = 2'd1,
    PD_BUSY = 2'd2,
    PD_STAMPED = 2'd3
  } wc_sync_pd_state_e;

  typedef enum logic [1:0] {
    JOB_INGRESS = 2'd0,
    JOB_PORT = 2'd1,
    JOB_RECORD = 2'd2,
    JOB_FUP = 2'd3
  } wc_sync_job_kind_e;

  // Operation code carried in the ALU tag, tag[7:4]
  typedef enum logic [3:0] {
    OP_CONV = 4'd0,
    OP_TDIFF = 4'd1,
    OP_SCALE = 4'd2,
    OP_OFFSET = 4'd3,
    OP_SUM = 4'd4,
    OP_LINK = 4'd5,
    OP_LINK_SCALE = 4'd6,
    OP_RATE = 4'd7,
    OP_BASE = 4'd8,
    OP_DIFF = 4'd9,
    OP_STEP = 4'd10,
    OP_LANE = 4'd11,
    OP_ORIGIN = 4'd12
  } wc_sync_op_e;

  typedef struct packed {
    wc_sync_job_kind_e kind;
    logic [PORT_W-1:0] port;
    logic [DOMAIN_W-1:0] domain;
    logic [GEN_W-1:0] gen;
    logic [15:0] sequence_id;
    wc_raw_ts_t raw_ts;
    logic one_step;
    logic origin;
  } wc_sync_job_start_t;

  // One-step prepare: the reference count lies ONESTEP_LEAD counts after the
  // count at which the prepare starts
  localparam int unsigned ONESTEP_LEAD_LOG = 6;
  localparam int unsigned STEP_W = 26;
  localparam int unsigned LANE_TERM_W = 18;
  localparam int unsigned SCALE_W = 44;

  // Job value of a one-step prepare once its chain has ended
  localparam int unsigned OS_REF_LSB = 108;
  localparam int unsigned OS_STEP_LSB = 82;
  localparam int unsigned OS_LANE_LSB = 64;

  // Four XGMII byte lanes, the extra of an SFD in lane 4, in ns x 2^16
  localparam logic [31:0] LANE4_SCALED = 32'(4 * LANE_STEP_SCALED);

  // Context word layouts. Word 0 of a relay bank has the layout of domain
  // word 0, and word 1 holds the relay's own values for a reload.
  localparam int unsigned W0_TLV_W = 144;
  localparam int unsigned W0_ORIGIN_LSB = 144;
  localparam int unsigned W0_SEQUENCE_LSB = 224;
  localparam int unsigned W2_RATE_LSB = 64;
  localparam int unsigned BANK_SEQUENCE_LSB = 94;
  localparam int unsigned BANK_BASE_LSB = 110;
  localparam int unsigned BANK_RATE_LSB = 174;
  localparam int unsigned REC_SEQUENCE_LSB = 94;
  localparam int unsigned REC_GEN_LSB = 110;

  // Loader reads: bank word 0, the ingress time of bank word 1 for a pairing,
  // and the whole of bank word 1 for a reload
  localparam logic [1:0] READ_ORIGIN = 2'd0;
  localparam logic [1:0] READ_INGRESS = 2'd1;
  localparam logic [1:0] READ_TERMS = 2'd2;

  // Sequencer state and the action it takes in a cycle
  typedef enum logic [2:0] {
    SQ_IDLE,
    SQ_PAIR_WAIT,
    SQ_PAIR_BANK,
    SQ_PAIR_WRITE,
    SQ_BANK_DROP,
    SQ_PAIR_DROP
  } sequencer_e;

  typedef enum logic [2:0] {
    ACT_NONE,
    ACT_CLEAR,
    ACT_SYNC_TIMEOUT,
    ACT_FUP_TIMEOUT,
    ACT_DISCARD,
    ACT_SYNC,
    ACT_PAIR,
    ACT_ORIGIN
  } action_e;

  // Owner of a context read response
  typedef enum logic [1:0] {
    DST_JOB,
    DST_WORD0,
    DST_WORD1,
    DST_WORD2
  } ctx_dest_e;

  typedef struct packed {
    ctx_dest_e kind;
    logic [JOB_W-1:0] job;
  } ctx_dest_t;

  typedef struct packed {
    logic [MAX_PORTS-1:0] port_mask;
    logic [DOMAIN_W-1:0] domain;
    logic cancel;
    logic [15:0] ref_id;
  } wc_sync_tx_entry_t;

endpackage
