// GMII frame source for the slot harness: gPTP frames whose free bytes come
// from the byte input, cut at any point by the stop input
module fv_slot_line #(
    parameter int unsigned PREAMBLE_BYTES = 7,
    parameter int unsigned GAP_BYTES = 12,
    parameter int unsigned LAST_BYTE = 63
) (
    input  logic       clk,
    input  logic       rst_n,
    input  logic       start,
    input  logic       stop,
    input  logic [7:0] free_byte,
    output logic       tx_en,
    output logic [7:0] txd,
    output logic       in_frame,
    output logic [6:0] position
);

  typedef enum logic [1:0] {
    LINE_IDLE,
    LINE_PREAMBLE,
    LINE_FRAME
  } line_e;

  line_e      state;
  logic [6:0] count;
  logic [3:0] gap;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= LINE_IDLE;
      count <= '0;
      gap   <= 4'(GAP_BYTES);
    end else begin
      case (state)
        LINE_IDLE: begin
          if (gap < 4'(GAP_BYTES)) gap <= gap + 4'd1;
          else if (start) begin
            state <= LINE_PREAMBLE;
            count <= '0;
          end
        end
        LINE_PREAMBLE: begin
          if (count == 7'(PREAMBLE_BYTES)) begin
            state <= LINE_FRAME;
            count <= '0;
          end else begin
            count <= count + 7'd1;
          end
        end
        default: begin
          if (stop || count == 7'(LAST_BYTE)) begin
            state <= LINE_IDLE;
            gap   <= '0;
          end else begin
            count <= count + 7'd1;
          end
        end
      endcase
    end
  end

  // Destination 01-80-C2-00-00-0E and EtherType 88F7 are fixed, every other byte is free
  always_comb begin
    case (count)
      7'd0: txd = 8'h01;
      7'd1: txd = 8'h80;
      7'd2: txd = 8'hC2;
      7'd3: txd = 8'h00;
      7'd4: txd = 8'h00;
      7'd5: txd = 8'h0E;
      7'd12: txd = 8'h88;
      7'd13: txd = 8'hF7;
      default: txd = free_byte;
    endcase
    if (state == LINE_PREAMBLE) txd = count == 7'(PREAMBLE_BYTES) ? 8'hD5 : 8'h55;
    if (state == LINE_IDLE) txd = 8'h00;
  end

  assign tx_en    = state != LINE_IDLE;
  assign in_frame = state == LINE_FRAME;
  assign position = count;

endmodule
