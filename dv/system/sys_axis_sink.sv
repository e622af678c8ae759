// AXI4-Stream sink for one port: random tready, frame capture, MAC completions
`timescale 1ns / 1ps

module sys_axis_sink #(
    parameter int FRAME_MAX = 1600
) (
    input  logic        clk,
    input  logic        rst_n,
    input  logic [63:0] tdata,
    input  logic [ 7:0] tkeep,
    input  logic        tlast,
    input  logic [ 7:0] tuser,
    input  logic        tvalid,
    output logic        tready,
    output logic        cpl_valid,
    output logic [ 7:0] cpl_tag,
    output logic        cpl_dropped,
    input  int          ready_pct,
    input  bit          hold,
    input  bit          send_cpl,
    input  bit          drop,
    input  bit          check_reset,
    output int          frames,
    output logic [ 7:0] frame      [FRAME_MAX],
    output int          length,
    output logic [ 7:0] tag,
    output int          beats,
    output int          offers,
    output bit          in_frame
);

  logic [7:0] bytes[FRAME_MAX];
  int count;
  int beat_count;
  logic [7:0] frame_tag;
  logic [7:0] pending_tags[$];

  // Completion timing that a test may change through a hierarchical reference. With spread set,
  // each completion is given 2 to 20 cycles after its tlast, in frame order. An armed hold keeps
  // back the completion of the next frame with its kind and domain until it is released.
  bit spread = 1'b0;
  bit hold_armed[8][4];
  bit held[8][4];
  logic [7:0] held_tag[8][4];
  logic [15:0] held_sequence[8][4];
  realtime held_time[8][4];
  logic [7:0] timed_tags[$];
  longint timed_due[$];
  logic [7:0] released_tags[$];
  longint cycle = 0;
  longint last_due = 0;
  longint due;

  function automatic void hold_next(input int kind, input int domain);
    hold_armed[kind][domain] = 1'b1;
  endfunction

  function automatic void release_held(input int kind, input int domain);
    hold_armed[kind][domain] = 1'b0;
    if (!held[kind][domain]) return;
    held[kind][domain] = 1'b0;
    released_tags.push_back(held_tag[kind][domain]);
  endfunction

  // Stability of an offered beat
  logic stalled;
  logic [63:0] held_data;
  logic [7:0] held_keep;
  logic held_last;
  logic [7:0] held_user;

  initial begin
    frames = 0;
    length = 0;
    beats = 0;
    offers = 0;
    in_frame = 1'b0;
    count = 0;
    beat_count = 0;
    tready = 1'b0;
    stalled = 1'b0;
  end

  always @(posedge clk) begin
    tready <= !hold && ($urandom_range(99, 0) < ready_pct);
  end

  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_tags.delete();
      timed_tags.delete();
      timed_due.delete();
      released_tags.delete();
      foreach (held[k, d]) held[k][d] = 1'b0;
      stalled  <= 1'b0;
      in_frame = 1'b0;
      count = 0;
      beat_count = 0;
    end else begin
      if (stalled && (!tvalid || tdata !== held_data || tkeep !== held_keep ||
                      tlast !== held_last || tuser !== held_user))
        $error("axis: beat changed or withdrawn before tready (t=%0t)", $realtime);
      stalled   <= tvalid && !tready;
      held_data <= tdata;
      held_keep <= tkeep;
      held_last <= tlast;
      held_user <= tuser;
      if (tvalid && !stalled) offers = offers + 1;

      if (tvalid && tready) begin
        if (!tlast && tkeep !== 8'hFF) $error("axis: tkeep %h on a beat before tlast", tkeep);
        if (count == 0) frame_tag = tuser;
        else if (tuser !== frame_tag) $error("axis: tuser changed within a frame");
        in_frame = !tlast;
        for (int lane = 0; lane < 8; lane++) begin
          if (tkeep[lane]) begin
            if (lane > 0 && !tkeep[lane-1]) $error("axis: tkeep %h not contiguous", tkeep);
            if (count < FRAME_MAX) bytes[count] = tdata[8*lane+:8];
            count++;
          end
        end
        beat_count++;
        if (tlast) begin
          for (int i = 0; i < FRAME_MAX; i++) frame[i] = bytes[i];
          length = count;
          beats = beat_count;
          tag = frame_tag;
          count = 0;
          beat_count = 0;
          if (send_cpl) begin
            if (hold_armed[frame_tag[7:5]][frame_tag[4:3]]) begin
              hold_armed[frame_tag[7:5]][frame_tag[4:3]] = 1'b0;
              held[frame_tag[7:5]][frame_tag[4:3]] = 1'b1;
              held_tag[frame_tag[7:5]][frame_tag[4:3]] = frame_tag;
              held_sequence[frame_tag[7:5]][frame_tag[4:3]] = {bytes[44], bytes[45]};
              held_time[frame_tag[7:5]][frame_tag[4:3]] = $realtime;
            end else if (spread) begin
              // The core samples a completion one cycle after it is raised here
              due = cycle + longint'($urandom_range(19, 1));
              if (due <= last_due) due = last_due + 1;
              last_due = due;
              timed_tags.push_back(frame_tag);
              timed_due.push_back(due);
            end else begin
              pending_tags.push_back(frame_tag);
            end
          end
          frames = frames + 1;
        end
      end
    end
  end

  // Completions a few cycles after tlast, one at a time. Released and spread completions go
  // first, each in its own cycle.
  initial begin
    cpl_valid = 1'b0;
    cpl_tag = '0;
    cpl_dropped = 1'b0;
    forever begin
      @(posedge clk);
      cpl_valid <= 1'b0;
      cpl_dropped <= 1'b0;
      if (released_tags.size() != 0 && rst_n) begin
        cpl_valid   <= 1'b1;
        cpl_tag     <= released_tags.pop_front();
        cpl_dropped <= drop;
      end else if (timed_tags.size() != 0 && timed_due[0] <= cycle && rst_n) begin
        void'(timed_due.pop_front());
        cpl_valid   <= 1'b1;
        cpl_tag     <= timed_tags.pop_front();
        cpl_dropped <= drop;
      end else if (pending_tags.size() != 0 && rst_n) begin
        repeat ($urandom_range(6, 1)) @(posedge clk);
        // A core reset in the wait empties the queue
        if (pending_tags.size() != 0) begin
          cpl_valid   <= 1'b1;
          cpl_tag     <= pending_tags.pop_front();
          cpl_dropped <= drop;
        end
      end
    end
  end

  // AXI4-Stream requires tvalid low while the master is in reset
  always @(posedge clk) if (check_reset && !rst_n && tvalid) $error("axis: tvalid high during core reset");

endmodule
