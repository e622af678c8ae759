// XGMII frame source, 64 bits a cycle, start in lane 0 or 4
`timescale 1ns / 1ps

module sys_xgmii_src #(
    parameter int FRAME_MAX = 1600
) (
    input  logic        clk,
    input  int          request,
    output int          served,
    input  logic [ 7:0] frame     [FRAME_MAX],
    input  int          length,
    input  int          error_at,
    input  int          start_lane,
    output logic [63:0] d,
    output logic [ 7:0] c,
    output realtime     sfd_time
);

  localparam logic [7:0] IDLE = 8'h07;
  localparam logic [7:0] START = 8'hFB;
  localparam logic [7:0] TERMINATE = 8'hFD;
  localparam logic [7:0] ERROR = 8'hFE;

  logic [7:0] lane_data[$];
  logic lane_ctrl[$];
  int first_data_word;

  // Idle lanes after the frame's last word; a test may shorten the gap down to one idle word
  int idle_lanes = 16;

  task automatic push(input logic [7:0] value, input logic ctrl);
    lane_data.push_back(value);
    lane_ctrl.push_back(ctrl);
  endtask

  initial begin
    served = 0;
    d = {8{IDLE}};
    c = 8'hFF;
    sfd_time = 0;
    forever begin
      @(posedge clk);
      if (request == served) continue;

      // Lanes of the whole frame, padded to whole words
      lane_data.delete();
      lane_ctrl.delete();
      for (int i = 0; i < start_lane; i++) push(IDLE, 1'b1);
      push(START, 1'b1);
      for (int i = 0; i < 6; i++) push(8'h55, 1'b0);
      push(8'hD5, 1'b0);
      first_data_word = lane_data.size() / 8;
      for (int i = 0; i < length; i++) begin
        if (i == error_at) push(ERROR, 1'b1);
        else push(frame[i], 1'b0);
      end
      push(TERMINATE, 1'b1);
      while (lane_data.size() % 8 != 0) push(IDLE, 1'b1);
      for (int i = 0; i < idle_lanes; i++) push(IDLE, 1'b1);

      for (int word = 0; word < lane_data.size() / 8; word++) begin
        logic [63:0] data;
        logic [7:0] ctrl;
        for (int lane = 0; lane < 8; lane++) begin
          data[8*lane+:8] = lane_data[8*word+lane];
          ctrl[lane] = lane_ctrl[8*word+lane];
        end
        d <= data;
        c <= ctrl;
        @(posedge clk);
        if (word == first_data_word) sfd_time = $realtime;
      end
      d <= {8{IDLE}};
      c <= 8'hFF;
      served = served + 1;
    end
  end

endmodule
