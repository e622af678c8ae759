// Ideal-time gPTP end station: grandmaster or link partner
`timescale 1ns / 1fs
module wc_node
  import wc_tb_pkg::*;
#(
    parameter bit XGMII = 0
) (
    output logic        tx_clk,
    output logic [63:0] txd,
    output logic [ 7:0] txc,
    input  logic        rx_clk,
    input  logic [63:0] rxd,
    input  logic [ 7:0] rxc
);

  localparam real PERIOD = XGMII ? 6.4 : 8.0;

  // Settings
  bit [63:0] clock_id = 64'h0011_22FF_FE00_0001;
  bit [47:0] mac = 48'h02_11_22_00_00_01;
  int port_number = 1;
  longint epoch = 0;
  bit responder = 1;
  int extra_responders = 0;
  bit initiator = 0;
  real pdelay_interval_ns = 244140.625;
  int pdelay_sdo = 2;
  int sync_domain = 0;
  bit one_step = 0;
  int sync_rate_offset = 0;

  // Follow_Up information TLV fields of the time base, sent with every Sync from now on
  int sync_time_base = 0;
  bit [95:0] sync_phase_change = '0;
  int sync_freq_change = 0;

  // Results
  int sync_seq = 0;
  int pdelay_seq = 0;
  int requests_answered = 0;
  int syncs_received = 0;
  int follow_ups_received = 0;
  int pdelay_exchanges = 0;
  real last_link_delay = 0.0;
  longint last_origin;
  real last_sync_launch;
  longint resp_t2;
  real last_resp_wire;
  real req_launch;
  bit keep = 0;
  wire_frame received[$];

  wc_clock_gen #(.PERIOD_NS(PERIOD)) clock (.clk(tx_clk));
  wc_phy_tx #(.XGMII(XGMII)) phy (
      .clk(tx_clk),
      .txd(txd),
      .txc(txc)
  );
  wc_phy_mon #(.XGMII(XGMII)) mon (
      .clk(rx_clk),
      .d  (rxd),
      .c  (rxc)
  );

  // Ideal time is simulation time plus the epoch, in scaled nanoseconds
  function automatic longint time_at(real t);
    return epoch + longint'(t * real'(SCALE));
  endfunction

  // Timestamps follow the same point as the ports of the design: see tx_point_after_sfd
  function automatic real rx_wire_time(wire_frame f);
    return f.t_pin + rx_point_after_sfd_edge(XGMII, f.lane);
  endfunction

  task automatic start(real phase_ns);
    clock.start(0.0, phase_ns);
    phy.mac = mac;
  endtask

  task automatic transmit(bytes_t frame, output real launch);
    int id = phy.send(frame);
    while (!phy.done_time.exists(id)) @(phy.frame_done);
    launch = phy.sfd_launch[id] + tx_point_after_sfd(XGMII);
  endtask

  // Timestamp split into the message field (whole ns) and correctionField (the rest)
  function automatic void set_timestamp(ptp_fields f, longint flat, longint extra_ns = 0);
    longint whole = floor_div(flat, SCALE) + extra_ns;
    f.ts_sec = whole / NS_PER_SEC;
    f.ts_ns = whole % NS_PER_SEC;
    f.correction = flat - whole * SCALE;
  endfunction

  // Responder: Pdelay_Resp, then Pdelay_Resp_Follow_Up once the response has left
  task automatic answer(ptp_msg m, real t2_wire, int responder_index);
    ptp_fields f = new();
    real launch;
    bytes_t frame;
    f.msg_type = T_PDELAY_RESP;
    f.major_sdo = m.major_sdo;
    f.minor_sdo = m.minor_sdo;
    f.flags = FLAG_TWO_STEP;
    f.src_clock = clock_id + responder_index;
    f.src_port = port_number;
    f.seq = m.seq;
    f.log_interval = 8'h7F;
    f.req_clock = m.src_clock;
    f.req_port = m.src_port;
    set_timestamp(f, time_at(t2_wire));
    frame = build_frame(f, mac + responder_index);
    transmit(frame, launch);
    f.msg_type = T_PDELAY_RESP_FUP;
    f.flags = 0;
    set_timestamp(f, time_at(launch));
    frame = build_frame(f, mac + responder_index);
    transmit(frame, launch);
    requests_answered++;
  endtask

  initial begin : receive
    forever begin
      wire_frame f;
      ptp_msg m;
      while (mon.frames.size() == 0) @(mon.got_frame);
      f = mon.frames.pop_front();
      if (keep) received.push_back(f);
      // The FCS is checked only on frames that can be gPTP, which leaves out the background
      if (f.error || f.data.size() < 48 || f.data[12] != 8'h88 || f.data[13] != 8'hF7) continue;
      if (!fcs_ok(f.data)) continue;
      m = parse_frame(f.data);
      if (m == null) continue;
      case (m.msg_type)
        T_PDELAY_REQ:
        if (responder) begin
          automatic real t2 = rx_wire_time(f);
          fork
            answer(m, t2, 0);
          join_none
          for (int k = 1; k <= extra_responders; k++) begin
            automatic int index = k;
            fork
              answer(m, t2, index);
            join_none
          end
        end
        T_PDELAY_RESP: if (m.req_clock == clock_id && m.seq == pdelay_seq - 1) resp_t2 = m.ts_exact();
        T_PDELAY_RESP_FUP:
        if (m.req_clock == clock_id && m.seq == pdelay_seq - 1) begin
          automatic real t4 = last_resp_wire;
          pdelay_exchanges++;
          last_link_delay = (real'(time_at(t4) - time_at(req_launch)) - real'(m.ts_exact() - resp_t2)) / 2.0 / SCALE;
        end
        T_SYNC: syncs_received++;
        T_FOLLOW_UP: follow_ups_received++;
        default: ;
      endcase
      if (m.msg_type == T_PDELAY_RESP) last_resp_wire = rx_wire_time(f);
    end
  end

  // Initiator: Pdelay_Req at its interval, or one at once from request()
  task automatic request();
    ptp_fields f = new();
    bytes_t frame;
    f.msg_type = T_PDELAY_REQ;
    f.major_sdo = pdelay_sdo;
    f.src_clock = clock_id;
    f.src_port = port_number;
    f.seq = pdelay_seq++;
    f.log_interval = 0;
    frame = build_frame(f, mac);
    transmit(frame, req_launch);
  endtask

  initial begin : initiate
    wait (initiator);
    forever begin
      request();
      #(pdelay_interval_ns * (0.9 + 0.2 * ($urandom % 100) / 100.0));
      wait (initiator);
    end
  end

  function automatic void set_time_base(ptp_fields f);
    f.time_base = sync_time_base;
    f.phase_change = sync_phase_change;
    f.freq_change = sync_freq_change;
  endfunction

  // One-step grandmaster: twoStepFlag clear, the Follow_Up information TLV in the Sync, and the
  // origin written into the frame as its SFD leaves
  task automatic send_one_step(int seq, longint negative_ns);
    ptp_fields f = new();
    bytes_t frame;
    int id;
    f.msg_type = T_SYNC;
    f.domain = sync_domain;
    f.flags = 0;
    f.src_clock = clock_id;
    f.src_port = port_number;
    f.seq = seq;
    f.log_interval = 8'hF9;
    f.rate_offset = sync_rate_offset;
    set_time_base(f);
    frame = build_frame(f, mac);
    phy.stamp_epoch = epoch;
    id = phy.send(frame);
    phy.stamp_extra[id] = negative_ns;
    while (!phy.done_time.exists(id)) @(phy.frame_done);
    last_sync_launch = phy.sfd_launch[id] + tx_point_after_sfd(XGMII);
    last_origin = time_at(last_sync_launch);
  endtask

  // Grandmaster: one two-step Sync and its Follow_Up. follow_up_mode: 0 normal, 1 lost,
  // 2 duplicated, 3 early (a Follow_Up with the coming sequenceId goes first)
  task automatic send_sync(int follow_up_mode = 0, longint negative_ns = 0,
                           real follow_up_gap_ns = 200.0);
    ptp_fields f = new();
    bytes_t frame;
    real launch;
    int seq = sync_seq++;
    if (one_step) begin
      send_one_step(seq, negative_ns);
      return;
    end
    if (follow_up_mode == 3) begin
      f.msg_type = T_FOLLOW_UP;
      f.domain = sync_domain;
      f.src_clock = clock_id;
      f.src_port = port_number;
      f.seq = seq;
      f.log_interval = 8'hF9;
      set_timestamp(f, time_at($realtime) + 77777 * SCALE);
      frame = build_frame(f, mac);
      transmit(frame, launch);
      #(follow_up_gap_ns);
    end
    f = new();
    f.msg_type = T_SYNC;
    f.domain = sync_domain;
    f.flags = FLAG_TWO_STEP;
    f.src_clock = clock_id;
    f.src_port = port_number;
    f.seq = seq;
    f.log_interval = 8'hF9;
    frame = build_frame(f, mac);
    transmit(frame, launch);
    last_sync_launch = launch;
    last_origin = time_at(launch);
    if (follow_up_mode == 1) return;
    #(follow_up_gap_ns);
    f.msg_type = T_FOLLOW_UP;
    f.flags = 0;
    set_timestamp(f, last_origin, negative_ns);
    set_time_base(f);
    frame = build_frame(f, mac);
    transmit(frame, launch);
    if (follow_up_mode == 2) begin
      #(follow_up_gap_ns);
      transmit(frame, launch);
    end
  endtask

endmodule
