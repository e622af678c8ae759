// Transmit shim: one-step slot as held in the shim, report FIFO rows
package wc_port_tx_pkg;

  import wc_pkg::*;
  import wc_eth_pkg::*;

  // Waiver: the GMII and XGMII builds each use part of these constants
  /* verilator lint_off UNUSEDPARAM */

  // Widths the slot terms need: a step up to 16 ns per count and a lane
  // term up to 4 ns, both ns x 2^16
  localparam int unsigned STEP_W = 20;
  localparam int unsigned LANE_TERM_W = 18;

  // Largest count advance added in one transmit cycle (three shift-add terms)
  localparam int unsigned ADVANCE_W = 3;

  // Frame positions, counted from the first destination address byte
  localparam int unsigned POS_W = 11;
  localparam int unsigned POS_MSG_TYPE = 14;
  localparam int unsigned POS_LENGTH = 16;
  localparam int unsigned POS_DOMAIN = 18;
  localparam int unsigned POS_FLAGS = 20;
  localparam int unsigned POS_CORRECTION = 22;
  localparam int unsigned POS_CORRECTION_END = 29;
  localparam int unsigned POS_SEQUENCE = 44;
  localparam int unsigned POS_SEQUENCE_END = 45;

  // A one-step Sync is only changed when its length puts the FCS where the
  // shim can find it: at least a Sync body, at most an untagged frame
  localparam int unsigned MIN_ONE_STEP_LENGTH = 44;
  localparam int unsigned MAX_ONE_STEP_LENGTH = 1500;
  localparam int unsigned MIN_FCS_POS = 60;

  // Load or clear command carried by the handshake into the transmit clock.
  // prepared comes without egress latency, and latency (signed ns x 2^16) is
  // added to it as the slot takes the command.
  typedef struct packed {
    logic clear;
    logic [7:0] domain_number;
    logic [15:0] sequence_id;
    wc_dur_t prepared;
    logic [STEP_W-1:0] step;
    logic [COUNT_W-1:0] ref_count;
    logic [LANE_TERM_W-1:0] lane_term;
    logic [31:0] latency;
  } slot_cmd_t;

  // Report row, written field by field as the frame passes
  typedef struct packed {
    logic [COUNT_W-1:0] ts_count;
    logic lane4;
    logic [3:0] msg_type;
    logic [3:0] major_sdo_id;
    logic [7:0] domain_number;
    logic [15:0] sequence_id;
    logic two_step;
    logic one_step_done;
    logic fallback;
  } report_row_t;

  localparam int unsigned ROW_W = $bits(report_row_t);

  // Row fields by the time they are known
  localparam report_row_t ROW_STAMP = '{ts_count: '1, lane4: 1'b1, default: '0};
  localparam report_row_t ROW_TYPE = '{msg_type: '1, major_sdo_id: '1, default: '0};
  localparam report_row_t ROW_DOMAIN = '{domain_number: '1, default: '0};
  localparam report_row_t ROW_SEQUENCE_HIGH = '{sequence_id: 16'hFF00, default: '0};
  localparam report_row_t ROW_LAST = '{
      sequence_id: 16'h00FF,
      two_step: 1'b1,
      one_step_done: 1'b1,
      fallback: 1'b1,
      default: '0
  };

  // Outcome of a one-step Sync at its flags byte
  typedef enum logic [1:0] {
    ONE_STEP_NONE,
    ONE_STEP_INSERT,
    ONE_STEP_FALLBACK,
    ONE_STEP_BAD
  } one_step_e;

  function automatic wc_tx_stamp_t to_stamp(input report_row_t row);
    wc_tx_stamp_t stamp;
    stamp.ts_count      = row.ts_count;
    stamp.ts_lane       = row.lane4 ? LANE_W'(4) : LANE_W'(0);
    stamp.msg_type      = row.msg_type;
    stamp.major_sdo_id  = row.major_sdo_id;
    stamp.domain_number = row.domain_number;
    stamp.sequence_id   = row.sequence_id;
    stamp.two_step      = row.two_step;
    stamp.one_step_done = row.one_step_done;
    stamp.fallback      = row.fallback;
    return stamp;
  endfunction

  // Frame byte index of the first FCS byte for a messageLength, and whether
  // the shim may change a one-step Sync of that length
  function automatic logic [POS_W-1:0] fcs_position(input logic [POS_W-1:0] length);
    logic [POS_W-1:0] end_pos;
    end_pos = length + POS_W'(PTP_OFFSET);
    return (end_pos < POS_W'(MIN_FCS_POS)) ? POS_W'(MIN_FCS_POS) : end_pos;
  endfunction

  function automatic logic length_ok(input logic [15:0] length);
    return length >= 16'(MIN_ONE_STEP_LENGTH) && length <= 16'(MAX_ONE_STEP_LENGTH);
  endfunction

  // CRC-32 of a whole XGMII word and of up to eight zero bytes, as one XOR
  // mask per result bit. The lanes of a word are not run one after another,
  // so the result is a flat XOR of its inputs.
  localparam int unsigned CRC_WORD_INPUTS = 96;
  localparam int unsigned MAX_ZERO_BYTES = 8;

  typedef logic [31:0][CRC_WORD_INPUTS-1:0] crc_word_masks_t;
  typedef logic [MAX_ZERO_BYTES:0][31:0][31:0] crc_zero_masks_t;

  function automatic crc_word_masks_t crc_word_masks();
    crc_word_masks_t masks;
    for (int bit_index = 0; bit_index < CRC_WORD_INPUTS; bit_index++) begin
      logic [CRC_WORD_INPUTS-1:0] single;
      logic [31:0] column;
      single = CRC_WORD_INPUTS'(1) << bit_index;
      column = crc32_lanes(single[31:0], single[CRC_WORD_INPUTS-1:32], 8'hFF);
      for (int result = 0; result < 32; result++) begin
        masks[result][bit_index] = column[result];
      end
    end
    return masks;
  endfunction

  function automatic crc_zero_masks_t crc_zero_masks();
    crc_zero_masks_t masks;
    for (int count = 0; count <= MAX_ZERO_BYTES; count++) begin
      for (int bit_index = 0; bit_index < 32; bit_index++) begin
        logic [31:0] column;
        column = crc32_lanes(32'(1) << bit_index, 64'h0, 8'((1 << count) - 1));
        for (int result = 0; result < 32; result++) begin
          masks[count][result][bit_index] = column[result];
        end
      end
    end
    return masks;
  endfunction

  localparam crc_word_masks_t CRC_WORD_MASKS = crc_word_masks();
  localparam crc_zero_masks_t CRC_ZERO_MASKS = crc_zero_masks();

  function automatic logic [31:0] crc32_word(input logic [31:0] crc, input logic [63:0] data);
    logic [31:0] value;
    for (int result = 0; result < 32; result++) begin
      value[result] = ^(CRC_WORD_MASKS[result] &{data, crc});
    end
    return value;
  endfunction

  function automatic logic [31:0] crc32_zeros(input logic [31:0] crc, input logic [3:0] count);
    logic [31:0] value;
    value = crc;
    for (int bytes = 1; bytes <= MAX_ZERO_BYTES; bytes++) begin
      if (count == 4'(bytes)) begin
        for (int result = 0; result < 32; result++) begin
          value[result] = ^(CRC_ZERO_MASKS[bytes][result] & crc);
        end
      end
    end
    return value;
  endfunction

  /* verilator lint_on UNUSEDPARAM */

endpackage
