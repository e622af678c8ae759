// Frame heads on one GMII or XGMII line, for the cover points
`timescale 1ns / 1fs
module wc_cover_line #(
    parameter bit XGMII = 0
) (
    input logic        clk,
    input logic [63:0] d,
    input logic [ 7:0] c
);

  localparam int HEAD_BYTES = 46;

  // Last frame head: its SFD time, start lane and bytes from the destination address on
  bit in_frame = 0;
  bit seen_sfd = 0;
  int count = 0;
  int start_lane = 0;
  real sfd_time = 0.0;
  logic [7:0] head[HEAD_BYTES];
  event head_done;

  // gPTP fields of the last head
  function automatic bit is_gptp();
    return head[12] == 8'h88 && head[13] == 8'hF7;
  endfunction

  function automatic int msg_type();
    return int'(head[14][3:0]);
  endfunction

  function automatic int domain();
    return int'(head[18]);
  endfunction

  function automatic bit two_step();
    return head[20][1];
  endfunction

  function automatic int sequence_id();
    return int'({head[44], head[45]});
  endfunction

  function automatic void take(logic [7:0] value);
    if (!seen_sfd) begin
      if (value == 8'hD5) begin
        seen_sfd = 1;
        sfd_time = $realtime;
        count = 0;
      end
    end else if (count < HEAD_BYTES) begin
      head[count] = value;
      count++;
      if (count == HEAD_BYTES) ->head_done;
    end
  endfunction

  // Idle cycles return at the first test, so the line costs little between frames
  always @(posedge clk) begin
    if (!XGMII) begin
      if (c[0]) begin
        if (!in_frame) begin
          in_frame = 1;
          seen_sfd = 0;
          start_lane = 0;
        end
        take(d[7:0]);
      end else in_frame = 0;
    end else if (in_frame || c != 8'hFF) begin
      for (int lane = 0; lane < 8; lane++) begin
        if (c[lane]) begin
          if (d[8*lane+:8] == 8'hFB && (lane == 0 || lane == 4)) begin
            in_frame = 1;
            seen_sfd = 0;
            start_lane = lane;
          end else in_frame = 0;
        end else if (in_frame) take(d[8*lane+:8]);
      end
    end
  end

endmodule
