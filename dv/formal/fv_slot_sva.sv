// Shim side of the one-step slot as concurrent assertions, with the same
// tracking as the proof harness
module fv_slot_sva
  import wc_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   tx_rst_n,
    input logic                   in_frame,
    input logic             [6:0] position,
    input logic             [7:0] txd,
    input logic             [7:0] txd_out,
    input logic                   tx_er_out,
    input logic                   slot_valid,
    input wc_onestep_slot_t       slot,
    input logic                   slot_ready,
    input logic                   slot_busy,
    input logic                   tx_up
);

  logic [ 3:0] frame_type;
  logic [ 7:0] frame_domain;
  logic [ 7:0] sequence_high;
  logic        flags_byte;
  logic        one_step_in;
  logic        requested;
  logic [ 7:0] requested_domain;
  logic [15:0] requested_sequence;
  logic        inserted;
  logic [15:0] inserted_sequence;
  logic        load_waiting;
  logic        withdrawn;
  logic        open_at_stamp;
  logic [ 4:0] load_age;

  assign flags_byte  = in_frame && position == 7'd20;
  assign one_step_in = flags_byte && frame_type == 4'd0 && !txd[1];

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
      load_waiting       <= 1'b0;
      withdrawn          <= 1'b0;
      load_age           <= '0;
      open_at_stamp      <= 1'b0;
    end else begin
      if (in_frame && position == 7'd0) open_at_stamp <= slot_valid || load_waiting || withdrawn;
      else if (slot_valid || load_waiting || withdrawn) open_at_stamp <= 1'b1;
      load_waiting <= slot_valid && !slot_ready;
      if (slot_valid && !load_waiting) load_age <= '0;
      else if (load_age != 5'd31) load_age <= load_age + 5'd1;
      if (load_age == 5'd30 || !tx_up) withdrawn <= 1'b0;
      else if (load_waiting && !slot_valid) withdrawn <= 1'b1;
      if (in_frame && position == 7'd14) frame_type <= txd[3:0];
      if (in_frame && position == 7'd18) frame_domain <= txd;
      if (in_frame && position == 7'd44) sequence_high <= txd;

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

  // A one-step Sync with no slot requested for its domain since the last one
  // took the slot leaves with twoStepFlag set, or marked bad
  s_empty_slot_falls_back :
  assert property (@(posedge clk) disable iff (!rst_n || !tx_rst_n)
      one_step_in && !(requested && requested_domain == frame_domain) |->
      txd_out[1] || tx_er_out);

  // An inserted correction under another sequenceId never leaves in a good frame
  s_sequence_high_marked :
  assert property (@(posedge clk) disable iff (!rst_n || !tx_rst_n)
      inserted && in_frame && position == 7'd44 && txd != inserted_sequence[15:8] |->
      tx_er_out);

  s_sequence_low_marked :
  assert property (@(posedge clk) disable iff (!rst_n || !tx_rst_n)
      inserted && in_frame && position == 7'd45 && sequence_high == inserted_sequence[15:8] &&
      txd != inserted_sequence[7:0] |-> tx_er_out);

  // A load keeps its data until ready, and starts only on a free slot of a
  // shim that is up
  s_load_held :
  assert property (@(posedge clk) disable iff (!rst_n || !tx_rst_n)
      (load_waiting || withdrawn) && tx_up |-> $stable(slot));

  // What the slot loading harness assumes of the shim
  s_ready_offered :
  assert property (@(posedge clk) disable iff (!rst_n || !tx_rst_n)
      slot_ready |-> (slot_valid || load_waiting || withdrawn) && tx_up);

  s_busy_loaded :
  assert property (@(posedge clk) disable iff (!rst_n || !tx_rst_n)
      $rose(slot_busy) |-> $past(slot_ready));

  s_busy_up :
  assert property (@(posedge clk) disable iff (!rst_n || !tx_rst_n) slot_busy |-> tx_up);

  s_load_start :
  assert property (@(posedge clk) disable iff (!rst_n || !tx_rst_n)
      slot_valid && !load_waiting |-> !slot_busy && tx_up && !withdrawn);

endmodule
