// Vector RAM layout, priority vectors and path-trace modes of the BMCA
package wc_bmca_pkg;
  import wc_pkg::*;

  typedef enum logic [1:0] {
    INFO_DISABLED = 2'd0,
    INFO_RECEIVED = 2'd1,
    INFO_MINE = 2'd2,
    INFO_AGED = 2'd3
  } wc_bmca_info_e;

  // Root system identity, compared as one number
  typedef struct packed {
    logic [7:0]  priority1;
    logic [7:0]  clock_class;
    logic [7:0]  clock_accuracy;
    logic [15:0] variance;
    logic [7:0]  priority2;
    logic [63:0] gm_identity;
  } wc_bmca_root_t;

  typedef struct packed {
    wc_bmca_root_t root;
    logic [15:0]   steps_removed;
    wc_port_id_t   source;
    logic [15:0]   port_number;
  } wc_bmca_vector_t;

  // Vector RAM word of one port and domain
  typedef struct packed {
    logic [5:0]    unused;
    wc_bmca_info_e info;
    logic [15:0]   flags;
    logic [7:0]    time_source;
    logic [15:0]   utc_offset;
    wc_port_id_t   source;
    logic [15:0]   steps_removed;
    wc_bmca_root_t root;
  } wc_bmca_entry_t;

  localparam int unsigned VEC_WORDS = 64;
  localparam int unsigned VEC_ADDR_W = 6;
  localparam logic [3:0] VEC_SEQ_ANNOUNCE = 4'd12;
  localparam logic [3:0] VEC_SEQ_SIGNALING = 4'd13;
  localparam logic [3:0] VEC_GM_RECORD = 4'd15;

  // Flags carried from a received Announce: leap61 to frequencyTraceable
  localparam logic [15:0] ANNOUNCE_FLAG_MASK = 16'h003F;
  localparam logic [15:0] FLAGS_GRANDMASTER = 16'h0008;

  // gPTP-capable TLV
  localparam logic [15:0] TLV_ORG_DO_NOT_PROPAGATE = 16'h8000;
  localparam logic [15:0] GPTP_CAPABLE_LENGTH = 16'd12;
  localparam logic [23:0] GPTP_CAPABLE_SUBTYPE = 24'h000004;

  // Path of a domain: our own identity alone, a bank, no TLV, or waiting for
  // the new slave port's Announce
  typedef enum logic [1:0] {
    PATH_OWN  = 2'd0,
    PATH_BANK = 2'd1,
    PATH_NONE = 2'd2,
    PATH_WAIT = 2'd3
  } wc_bmca_path_e;

  localparam int unsigned NUM_BANKS = 8;
  localparam int unsigned BANK_W = 3;
  localparam int unsigned BANK_BEATS = 128;
  localparam int unsigned PT_ADDR_W = 8;
  localparam int unsigned BEAT_INDEX_W = 8;

  // Path refresh from an accepted Announce of a domain's slave port
  typedef struct packed {
    logic [DOMAIN_W-1:0] domain;
    logic [PORT_W-1:0]   port;
    logic [7:0]          entries;
    logic                overflow;
  } wc_bmca_refresh_t;

  function automatic logic [VEC_ADDR_W-1:0] vec_addr(input logic [DOMAIN_W-1:0] domain,
                                                     input logic [3:0] word);
    return {domain, word};
  endfunction

  // Waiver: only the grandmaster fields of the body are read
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic wc_bmca_root_t root_of_announce(input wc_body_announce_t body);
    wc_bmca_root_t root;
    root.priority1 = body.priority1;
    root.clock_class = body.clock_quality[31:24];
    root.clock_accuracy = body.clock_quality[23:16];
    root.variance = body.clock_quality[15:0];
    root.priority2 = body.priority2;
    root.gm_identity = body.gm_identity;
    return root;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // System vector of a domain
  // Waiver: only the identity and the domain's priority fields are read
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic wc_bmca_vector_t system_of(input wc_regs_t regs,
                                                input logic [DOMAIN_W-1:0] domain);
    wc_bmca_vector_t v;
    v.root.priority1 = regs.priority1[domain];
    v.root.clock_class = regs.clock_class[domain];
    v.root.clock_accuracy = regs.clock_accuracy[domain];
    v.root.variance = regs.offset_scaled_log_variance[domain];
    v.root.priority2 = regs.priority2[domain];
    v.root.gm_identity = regs.clock_identity;
    v.steps_removed = '0;
    v.source = '{clock_identity: regs.clock_identity, port_number: 16'd0};
    v.port_number = '0;
    return v;
  endfunction

  // Vector view of a RAM word
  // Waiver: the vector leaves out the Announce extras and the info state
  function automatic wc_bmca_vector_t stored_vector(input wc_bmca_entry_t e,
                                                    input logic [PORT_W-1:0] port);
    wc_bmca_vector_t v;
    v.root = e.root;
    v.steps_removed = e.steps_removed;
    v.source = e.source;
    v.port_number = 16'(port) + 16'd1;
    return v;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Master vector of a port, from the grandmaster root and stepsRemoved
  function automatic wc_bmca_vector_t master_vector(
      input wc_bmca_root_t root, input logic [15:0] steps, input logic [63:0] identity,
      input logic [PORT_W-1:0] port);
    wc_bmca_vector_t v;
    v.root = root;
    v.steps_removed = steps;
    v.source = '{clock_identity: identity, port_number: 16'(port) + 16'd1};
    v.port_number = 16'(port) + 16'd1;
    return v;
  endfunction

endpackage
