// Frame serializer onto GMII or XGMII, with a priority queue and background traffic
`timescale 1ns / 1fs
module wc_phy_tx
  import wc_tb_pkg::*;
#(
    parameter bit XGMII = 0
) (
    input  logic        clk,
    output logic [63:0] txd,
    output logic [ 7:0] txc
);

  // Settings
  bit background = 0;
  int background_size = 1518;
  int start_lane_mode = 0;  // 0 lane 0, 4 lane 4, 2 either
  bit enabled = 1;
  bit [47:0] mac = 48'h02_00_00_00_00_01;

  // Queues and results
  bytes_t high_q[$];
  real high_ready[$];
  int high_id[$];
  real sfd_launch[int];
  real done_time[int];
  event frame_done;
  int next_id = 1;
  int background_sent = 0;
  int current_id = 0;
  bit current_high = 0;
  int idle_run = 100;

  // Frame on the line: preamble, SFD, frame bytes and, at XGMII, the Start and Terminate
  // characters around them. Symbols are read from the frame by position, so nothing is
  // queued per byte.
  localparam int SFD_POSITION = 7;
  bytes_t line_frame;
  int position = 0;
  int length = 0;

  // One-step frames get their origin timestamp when their SFD goes out
  longint stamp_epoch = 0;
  longint stamp_extra[int];

  function automatic int send(bytes_t frame, real ready_at = 0.0);
    int id = next_id++;
    high_q.push_back(frame);
    high_ready.push_back(ready_at);
    high_id.push_back(id);
    return id;
  endfunction

  // Symbols still to go out for the frame on the line
  function automatic int backlog();
    return length - position;
  endfunction

  function automatic bit busy();
    return position < length || high_q.size() != 0;
  endfunction

  function automatic void load(bytes_t frame, int id);
    line_frame = frame;
    current_id = id;
    position = 0;
    length = SFD_POSITION + 1 + frame.size() + (XGMII ? 1 : 0);
  endfunction

  // Symbol at a position of the frame on the line: control flag and data
  function automatic logic [8:0] symbol(int at);
    if (at > SFD_POSITION) begin
      if (at - SFD_POSITION - 1 < line_frame.size()) return {1'b0, line_frame[at-SFD_POSITION-1]};
      return {1'b1, 8'hFD};
    end
    if (at == SFD_POSITION) return {1'b0, 8'hD5};
    if (XGMII && at == 0) return {1'b1, 8'hFB};
    return {1'b0, 8'h55};
  endfunction

  // Priority frames first, then background, never preempting a frame on the wire
  function automatic bit pick_next();
    if (!enabled) return 0;
    if (high_q.size() != 0 && high_ready[0] <= $realtime) begin
      load(high_q.pop_front(), high_id.pop_front());
      void'(high_ready.pop_front());
      current_high = 1;
      return 1;
    end
    if (background) begin
      load(background_frame(mac, background_sent++, background_size), 0);
      current_high = 0;
      return 1;
    end
    return 0;
  endfunction

  function automatic void stamp(int id, real launch);
    stamp_origin(line_frame, stamp_epoch + longint'(launch * real'(SCALE)), stamp_extra[id]);
    stamp_extra.delete(id);
  endfunction

  // Bookkeeping as a symbol leaves: SFD launch time, one-step stamp, end of frame
  function automatic void note(int at, int lane);
    if (current_id == 0) return;
    if (at == SFD_POSITION) begin
      sfd_launch[current_id] = $realtime + lane * 0.8;
      if (stamp_extra.exists(current_id))
        stamp(current_id, sfd_launch[current_id] + tx_point_after_sfd(XGMII));
    end
    if (at == length - 1) begin
      done_time[current_id] = $realtime;
      ->frame_done;
    end
  endfunction

  initial begin
    txd = XGMII ? {8{8'h07}} : 64'd0;
    txc = XGMII ? 8'hFF : 8'h00;
  end

  always @(posedge clk) begin
    logic [63:0] d;
    logic [ 7:0] c;
    logic [ 8:0] s;
    if (!XGMII) begin
      d = 0;
      c = 0;
      if (position >= length && idle_run >= 12) void'(pick_next());
      if (position < length) begin
        s = symbol(position);
        d[7:0] = s[7:0];
        c[0] = 1;
        note(position, 0);
        position++;
        idle_run = 0;
      end else idle_run++;
    end else begin
      for (int lane = 0; lane < 8; lane++) begin
        if (position >= length && idle_run >= 12 && (lane == 0 || lane == 4)) begin
          automatic bit allowed = start_lane_mode == 2 ? ($urandom % 2 == 0 || lane == 4) :
              lane == start_lane_mode;
          if (allowed) void'(pick_next());
        end
        if (position < length) begin
          s = symbol(position);
          d[8*lane+:8] = s[7:0];
          c[lane] = s[8];
          note(position, lane);
          position++;
          idle_run = 0;
        end else begin
          d[8*lane+:8] = 8'h07;
          c[lane] = 1;
          idle_run++;
        end
      end
    end
    txd <= d;
    txc <= c;
  end

endmodule
