// Frame monitor on GMII or XGMII; hands every frame to its owner and the scoreboard
`timescale 1ns / 1fs
module wc_phy_mon
  import wc_tb_pkg::*;
#(
    parameter bit XGMII = 0
) (
    input logic        clk,
    input logic [63:0] d,
    input logic [ 7:0] c
);

  int inst = -1;
  int port = 0;
  int dir = 0;
  wire_frame frames[$];
  event got_frame;
  int count = 0;
  int errors = 0;

  wire_frame current;
  bit active = 0;
  int preamble = 0;
  bit seen_sfd = 0;

  // A frame that never reached its SFD is kept only when it was marked bad, so that a frame
  // whose every byte was replaced by error characters is still seen
  function automatic void finish();
    if (current != null && !seen_sfd && current.error) begin
      current.t_pin = current.t_start;
      current.lane = current.start_lane;
    end
    if (current != null && (seen_sfd || current.error)) begin
      count++;
      if (current.error) errors++;
      frames.push_back(current);
      ->got_frame;
      if (inst >= 0) wc_model_pkg::sb_frame(inst, port, dir, current);
    end
    current = null;
    active = 0;
    seen_sfd = 0;
  endfunction

  // A Sync is on the line and its frame byte past_byte has gone by
  function automatic bit in_sync(int past_byte);
    if (!active || current == null || !seen_sfd || current.data.size() <= past_byte
        || current.data.size() < 15)
      return 0;
    return current.data[12] == 8'h88 && current.data[13] == 8'hF7 && current.data[14][3:0] == 0;
  endfunction

  function automatic void take(logic [7:0] b, logic ctl, int lane);
    if (!seen_sfd) begin
      if (!ctl && b == 8'hD5) begin
        seen_sfd = 1;
        current.t_pin = $realtime;
        current.lane = lane;
      end else if (ctl || b != 8'h55) current.error = 1;
    end else if (ctl) begin
      if (b != 8'hFD) current.error = 1;
      finish();
    end else current.data.push_back(b);
  endfunction

  always @(posedge clk) begin
    if (!XGMII) begin
      if (c[0]) begin
        if (!active) begin
          current = new();
          current.t_start = $realtime;
          current.start_lane = 0;
          active = 1;
        end
        if (c[1]) current.error = 1;
        take(d[7:0], 1'b0, 0);
      end else if (active) finish();
    end else if (active || (c[0] && d[7:0] == 8'hFB) || (c[4] && d[39:32] == 8'hFB)) begin
      for (int lane = 0; lane < 8; lane++) begin
        automatic logic [7:0] b = d[8*lane+:8];
        if (!active) begin
          if (c[lane] && b == 8'hFB && (lane == 0 || lane == 4)) begin
            current = new();
            current.t_start = $realtime;
            current.start_lane = lane;
            active = 1;
          end
        end else if (c[lane] && b == 8'hFD) begin
          take(b, 1'b1, lane);
        end else if (c[lane] && b != 8'hFD) begin
          current.error = 1;
          if (b == 8'h07) finish();
        end else take(b, 1'b0, lane);
      end
    end
  end

endmodule
