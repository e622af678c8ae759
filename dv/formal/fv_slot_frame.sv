// Shim side of the slot proofs for one port: tracks the frame on the line and
// the slot last requested, and checks the twoStepFlag fallback
module fv_slot_frame
  import wc_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   in_frame,
    input logic             [6:0] position,
    input logic             [7:0] txd,
    input logic             [7:0] txd_out,
    input logic                   tx_er_out,
    input logic                   slot_valid,
    input logic                   load_open,
    input wc_onestep_slot_t       slot,
    output logic                  one_step_in
);

  logic [ 3:0] frame_type;
  logic [ 7:0] frame_domain;
  logic [ 7:0] sequence_high;
  logic        requested;
  logic [ 7:0] requested_domain;
  logic [15:0] requested_sequence;
  logic        inserted;
  logic [15:0] inserted_sequence;
  logic        open_at_stamp;  // a load was open since this frame's stamp

  assign one_step_in = in_frame && position == 7'd20 && frame_type == 4'd0 && !txd[1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_type         <= '0;
      frame_domain       <= '0;
      sequence_high      <= '0;
      requested          <= 1'b0;
      requested_domain   <= '0;
      requested_sequence <= '0;
      inserted           <= 1'b0;
      inserted_sequence  <= '0;
      open_at_stamp      <= 1'b0;
    end else begin
      if (in_frame && position == 7'd0) open_at_stamp <= load_open;
      else if (load_open) open_at_stamp <= 1'b1;
      if (in_frame && position == 7'd14) frame_type <= txd[3:0];
      if (in_frame && position == 7'd18) frame_domain <= txd;
      if (in_frame && position == 7'd44) sequence_high <= txd;

      // A request is latched in every cycle it is held, so a frame that takes
      // the slot before slot_ready reaches the core still finds it. A frame
      // during whose stamp-to-flags window a load was open may give the slot
      // back, so only a frame after the load counts as taking it.
      if (slot_valid) begin
        requested          <= 1'b1;
        requested_domain   <= slot.domain_number;
        requested_sequence <= slot.sequence_id;
      end else if (one_step_in && !open_at_stamp) begin
        requested <= 1'b0;
      end

      if (one_step_in) begin
        inserted          <= !txd_out[1] && !tx_er_out;
        inserted_sequence <= requested_sequence;
      end else if (!in_frame) begin
        inserted <= 1'b0;
      end
    end
  end

  p_empty_slot_falls_back :
  assert property (@(posedge clk) !rst_n || !one_step_in ||
      (requested && requested_domain == frame_domain) || txd_out[1] || tx_er_out);

  p_sequence_high_marked :
  assert property (@(posedge clk) !rst_n ||
      !(inserted && in_frame && position == 7'd44 && txd != inserted_sequence[15:8]) ||
      tx_er_out);

  p_sequence_low_marked :
  assert property (@(posedge clk) !rst_n ||
      !(inserted && in_frame && position == 7'd45 && sequence_high == inserted_sequence[15:8] &&
        txd != inserted_sequence[7:0]) || tx_er_out);

endmodule
