// Frame helpers for the testbench: CRC, PTP message build and parse
`timescale 1ns / 1fs
package wc_tb_pkg;

  typedef byte unsigned bytes_t[$];

  // Scaled nanoseconds (ns x 2^16) and LocalClock constants
  localparam longint SCALE = 65536;
  localparam longint NS_PER_SEC = 1000000000;
  localparam longint LCLK_INC_RESET = 'h238E4;
  localparam longint LANE_STEP = 52429;
  localparam real RATE_SCALE = 2199023255552.0;  // 2^41

  // Timestamp point: the end of the SFD at the pins, taken at the line-clock edge that samples
  // the first destination address byte, plus 0.8 ns per lane on XGMII ("Port latencies" in the
  // Port units specification). A transmitter presents a byte at one edge and the next edge
  // samples it; a receiver samples in the middle of the byte, half a line period after it arrives.
  function automatic real tx_point_after_sfd(bit xgmii);
    return xgmii ? 6.4 + 0.8 : 16.0;
  endfunction

  function automatic real rx_point_after_sfd_edge(bit xgmii, int sfd_lane);
    return xgmii ? 0.8 * (sfd_lane + 1) : 8.0;
  endfunction

  // Fixed latency of every port path, receive and transmit, both XGMII lanes, as programmed into
  // INGRESS_LATENCY and EGRESS_LATENCY ("Port latencies" in the Port units specification)
  localparam longint GMII_PATH_LATENCY = 1645682;
  localparam longint XGMII_PATH_LATENCY = 911679;


  localparam bit [47:0] GPTP_DA = 48'h0180_C200_000E;
  localparam bit [15:0] ETHERTYPE_PTP = 16'h88F7;

  localparam int T_SYNC = 0;
  localparam int T_PDELAY_REQ = 2;
  localparam int T_PDELAY_RESP = 3;
  localparam int T_FOLLOW_UP = 8;
  localparam int T_PDELAY_RESP_FUP = 10;
  localparam int T_ANNOUNCE = 11;
  localparam int T_SIGNALING = 12;

  localparam int FLAG_TWO_STEP = 'h0200;

  // CRC-32 of IEEE 802.3, reflected
  // One table lookup a byte, since every background frame at every monitor is checked
  bit [31:0] crc_table[256];
  bit crc_table_ready = 0;

  function automatic void fill_crc_table();
    for (int n = 0; n < 256; n++) begin
      bit [31:0] value = 32'(n);
      for (int b = 0; b < 8; b++) value = value[0] ? (value >> 1) ^ 32'hEDB8_8320 : value >> 1;
      crc_table[n] = value;
    end
    crc_table_ready = 1;
  endfunction

  function automatic bit [31:0] crc32(const ref bytes_t data, input int first, input int last);
    bit [31:0] crc = 32'hFFFF_FFFF;
    if (!crc_table_ready) fill_crc_table();
    for (int i = first; i < last; i++) crc = (crc >> 8) ^ crc_table[crc[7:0] ^ data[i]];
    return ~crc;
  endfunction

  function automatic void append_fcs(ref bytes_t frame);
    bit [31:0] crc = crc32(frame, 0, frame.size());
    for (int i = 0; i < 4; i++) frame.push_back(crc[8*i+:8]);
  endfunction

  function automatic bit fcs_ok(const ref bytes_t frame);
    bit [31:0] crc;
    if (frame.size() < 5) return 0;
    crc = crc32(frame, 0, frame.size() - 4);
    for (int i = 0; i < 4; i++) if (frame[frame.size()-4+i] != crc[8*i+:8]) return 0;
    return 1;
  endfunction

  function automatic longint get_be(const ref bytes_t data, input int offset, input int count);
    longint value = 0;
    for (int i = 0; i < count; i++) value = (value << 8) | longint'(data[offset+i]);
    return value;
  endfunction

  function automatic void put_be(ref bytes_t data, input int offset, input int count,
                                 input longint value);
    for (int i = 0; i < count; i++) data[offset+i] = byte'(value >> (8 * (count - 1 - i)));
  endfunction

  // Timestamps are carried as flat scaled nanoseconds; seconds stay far below 2^47 here
  function automatic longint ts_to_flat(longint sec, longint ns);
    return (sec * NS_PER_SEC + ns) * SCALE;
  endfunction

  function automatic longint floor_div(longint a, longint b);
    longint q = a / b;
    if ((a % b != 0) && ((a < 0) != (b < 0))) q--;
    return q;
  endfunction

  // Parsed PTP message, offsets counted from the first PTP byte
  class ptp_msg;
    int msg_type;
    int major_sdo;
    int minor_sdo;
    int version;
    int minor_version;
    int length;
    int domain;
    int flags;
    longint correction;
    bit [63:0] src_clock;
    int src_port;
    int seq;
    int control;
    int log_interval;
    longint ts_sec;
    longint ts_ns;
    bit [63:0] req_clock;
    int req_port;
    bit tlv_ok;
    int rate_offset;
    int time_base;
    bit [95:0] phase_change;
    int freq_change;
    bytes_t raw;

    function longint ts_flat();
      return ts_to_flat(ts_sec, ts_ns);
    endfunction

    // Timestamp with the sub-nanosecond part that travels in correctionField
    function longint ts_exact();
      return ts_to_flat(ts_sec, ts_ns) + correction;
    endfunction

    function bit two_step();
      return (flags & FLAG_TWO_STEP) != 0;
    endfunction

    function string name();
      case (msg_type)
        T_SYNC: return "Sync";
        T_FOLLOW_UP: return "Follow_Up";
        T_PDELAY_REQ: return "Pdelay_Req";
        T_PDELAY_RESP: return "Pdelay_Resp";
        T_PDELAY_RESP_FUP: return "Pdelay_Resp_Follow_Up";
        T_ANNOUNCE: return "Announce";
        T_SIGNALING: return "Signaling";
        default: return $sformatf("type%0d", msg_type);
      endcase
    endfunction
  endclass

  // Frame from DA, FCS included; null when it is not a gPTP frame
  function automatic ptp_msg parse_frame(const ref bytes_t frame);
    ptp_msg m;
    bytes_t p;
    if (frame.size() < 14 + 34) return null;
    if (get_be(frame, 0, 6) != longint'(GPTP_DA)) return null;
    if (get_be(frame, 12, 2) != longint'(ETHERTYPE_PTP)) return null;
    for (int i = 14; i < frame.size() - 4; i++) p.push_back(frame[i]);
    m = new();
    m.raw = p;
    m.msg_type = p[0] & 15;
    m.major_sdo = p[0] >> 4;
    m.version = p[1] & 15;
    m.minor_version = p[1] >> 4;
    m.length = int'(get_be(p, 2, 2));
    m.domain = p[4];
    m.minor_sdo = p[5];
    m.flags = int'(get_be(p, 6, 2));
    m.correction = get_be(p, 8, 8);
    m.src_clock = get_be(p, 20, 8);
    m.src_port = int'(get_be(p, 28, 2));
    m.seq = int'(get_be(p, 30, 2));
    m.control = p[32];
    m.log_interval = p[33];
    if (p.size() >= 44) begin
      m.ts_sec = get_be(p, 34, 6);
      m.ts_ns = get_be(p, 40, 4);
    end
    if (p.size() >= 54 && m.msg_type inside {T_PDELAY_RESP, T_PDELAY_RESP_FUP}) begin
      m.req_clock = get_be(p, 44, 8);
      m.req_port = int'(get_be(p, 52, 2));
    end
    // The Follow_Up information TLV follows the Follow_Up body, and a one-step Sync carries it too
    if (p.size() >= 76 && (m.msg_type == T_FOLLOW_UP || (m.msg_type == T_SYNC && m.length >= 76))) begin
      m.tlv_ok = get_be(p, 44, 2) == 3 && get_be(p, 46, 2) == 28 && get_be(p, 48, 3) == 'h0080C2
          && get_be(p, 51, 3) == 1;
      m.rate_offset = int'(get_be(p, 54, 4));
      m.time_base = int'(get_be(p, 58, 2));
      m.phase_change = {32'(get_be(p, 60, 4)), 64'(get_be(p, 64, 8))};
      m.freq_change = int'(get_be(p, 72, 4));
    end
    return m;
  endfunction

  // Message build
  class ptp_fields;
    int msg_type;
    int major_sdo = 1;
    int minor_sdo = 0;
    int domain = 0;
    int flags = 0;
    longint correction = 0;
    bit [63:0] src_clock;
    int src_port = 1;
    int seq = 0;
    int log_interval = 0;
    longint ts_sec = 0;
    longint ts_ns = 0;
    bit [63:0] req_clock;
    int req_port = 0;
    int rate_offset = 0;
    int time_base = 0;
    bit [95:0] phase_change = '0;
    int freq_change = 0;
    int length_override = -1;
  endclass

  function automatic int message_length(int msg_type, bit one_step = 0);
    case (msg_type)
      T_SYNC: return one_step ? 76 : 44;
      T_FOLLOW_UP: return 76;
      default: return 54;
    endcase
  endfunction

  function automatic bytes_t build_frame(ptp_fields f, bit [47:0] src_mac);
    bytes_t fr;
    bit one_step = f.msg_type == T_SYNC && (f.flags & FLAG_TWO_STEP) == 0;
    int len = message_length(f.msg_type, one_step);
    int control;
    if (f.length_override >= 0) len = f.length_override;
    fr = {};
    for (int i = 0; i < 14 + len; i++) fr.push_back(8'h00);
    put_be(fr, 0, 6, longint'(GPTP_DA));
    put_be(fr, 6, 6, longint'(src_mac));
    put_be(fr, 12, 2, longint'(ETHERTYPE_PTP));
    fr[14] = byte'((f.major_sdo << 4) | f.msg_type);
    fr[15] = 8'h12;
    put_be(fr, 16, 2, len);
    fr[18] = byte'(f.domain);
    fr[19] = byte'(f.minor_sdo);
    put_be(fr, 20, 2, f.flags);
    put_be(fr, 22, 8, f.correction);
    put_be(fr, 34, 8, longint'(f.src_clock));
    put_be(fr, 42, 2, f.src_port);
    put_be(fr, 44, 2, f.seq);
    case (f.msg_type)
      T_SYNC: control = 0;
      T_FOLLOW_UP: control = 2;
      default: control = 5;
    endcase
    fr[46] = byte'(control);
    fr[47] = byte'(f.log_interval);
    if (len >= 44) begin
      put_be(fr, 48, 6, f.ts_sec);
      put_be(fr, 54, 4, f.ts_ns);
    end
    if (f.msg_type inside {T_PDELAY_RESP, T_PDELAY_RESP_FUP} && len >= 54) begin
      put_be(fr, 58, 8, longint'(f.req_clock));
      put_be(fr, 66, 2, f.req_port);
    end
    if ((f.msg_type == T_FOLLOW_UP || one_step) && len >= 76) begin
      put_be(fr, 58, 2, 3);
      put_be(fr, 60, 2, 28);
      put_be(fr, 62, 3, 'h0080C2);
      put_be(fr, 65, 3, 1);
      put_be(fr, 68, 4, f.rate_offset);
      put_be(fr, 72, 2, f.time_base);
      put_be(fr, 74, 4, longint'(f.phase_change[95:64]));
      put_be(fr, 78, 8, longint'(f.phase_change[63:0]));
      put_be(fr, 86, 4, f.freq_change);
    end
    while (fr.size() < 60) fr.push_back(8'h00);
    append_fcs(fr);
    return fr;
  endfunction

  // Signaling with the gPTP-capable TLV (IEEE 802.1AS-2020 10.6.4.4), which a neighbor must send
  // before a domain other than number 0 runs on its link. The target is every port.
  function automatic bytes_t gptp_capable_frame(bit [63:0] src_clock, int src_port, int domain,
                                                int seq, bit [47:0] src_mac);
    ptp_fields f = new();
    bytes_t fr;
    f.msg_type = T_SIGNALING;
    f.domain = domain;
    f.src_clock = src_clock;
    f.src_port = src_port;
    f.seq = seq;
    f.log_interval = 8'h7F;
    f.length_override = 60;
    fr = build_frame(f, src_mac);
    for (int i = 0; i < 4; i++) void'(fr.pop_back());
    for (int i = 0; i < 10; i++) fr[48+i] = 8'hFF;
    put_be(fr, 58, 2, 'h8000);
    put_be(fr, 60, 2, 12);
    put_be(fr, 62, 3, 'h0080C2);
    put_be(fr, 65, 3, 4);
    fr[68] = 8'h00;
    fr[69] = 8'h00;
    put_be(fr, 70, 4, 0);
    append_fcs(fr);
    return fr;
  endfunction

  // Origin timestamp of a one-step Sync written at its launch: whole nanoseconds (less extra_ns)
  // in originTimestamp, the rest in correctionField, then a new FCS
  function automatic void stamp_origin(ref bytes_t frame, input longint flat, input longint extra_ns);
    longint whole = floor_div(flat, SCALE) + extra_ns;
    put_be(frame, 48, 6, whole / NS_PER_SEC);
    put_be(frame, 54, 4, whole % NS_PER_SEC);
    put_be(frame, 22, 8, flat - whole * SCALE);
    repeat (4) void'(frame.pop_back());
    append_fcs(frame);
  endfunction

  // Maximum-size background frame (1518 bytes with FCS), never a gPTP frame
  function automatic bytes_t background_frame(bit [47:0] src_mac, int serial, int size = 1518);
    bytes_t fr;
    for (int i = 0; i < size - 4; i++) fr.push_back(byte'($urandom));
    put_be(fr, 0, 6, 48'h02_00_5E_00_00_01);
    put_be(fr, 6, 6, longint'(src_mac));
    put_be(fr, 12, 2, 'h0800);
    put_be(fr, 14, 4, serial);
    append_fcs(fr);
    return fr;
  endfunction

  // One byte on the line, with the frame it belongs to and whether it is the SFD or the last
  typedef struct {
    logic ctl;
    logic [7:0] data;
    int mark;
    int id;
  } phy_symbol_t;

  // Frame as seen on a wire: bytes from DA to FCS, the edge and lane that carried the SFD,
  // and at XGMII the edge and lane of the Start character
  class wire_frame;
    bytes_t data;
    real t_pin;
    int lane;
    real t_start;
    int start_lane;
    bit error;
    int id;
  endclass

endpackage
