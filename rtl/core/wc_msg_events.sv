// Counter events of the message engine: every source holds one event until it
// is taken, and one output register is refilled by round robin.
module wc_msg_events
  import wc_pkg::*;
#(
    parameter int unsigned NUM_SRC = 8,
    parameter type cnt_evt_t = wc_cnt_evt_t,
    localparam int unsigned SRC_W = $clog2(NUM_SRC)
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic     [NUM_SRC-1:0] src_valid,
    input  cnt_evt_t [NUM_SRC-1:0] src_evt,
    output logic     [NUM_SRC-1:0] src_ack,
    output logic                   cnt_valid,
    output cnt_evt_t               cnt,
    input  logic                   cnt_ready
);

  logic [SRC_W-1:0] rr_next;
  logic             found;
  logic [SRC_W-1:0] chosen;
  logic             load;

  // Round robin from rr_next on, every index a loop constant
  logic           found_high;
  logic [SRC_W-1:0] chosen_high;
  cnt_evt_t       chosen_evt;

  always_comb begin
    found  = 1'b0;
    chosen = '0;
    found_high = 1'b0;
    chosen_high = '0;
    for (int s = NUM_SRC - 1; s >= 0; s--) begin
      if (src_valid[s]) begin
        found  = 1'b1;
        chosen = SRC_W'(s);
        if (s >= 32'(rr_next)) begin
          found_high = 1'b1;
          chosen_high = SRC_W'(s);
        end
      end
    end
    if (found_high) chosen = chosen_high;
    chosen_evt = '0;
    for (int s = 0; s < NUM_SRC; s++) begin
      chosen_evt = chosen_evt | (src_evt[s] & {$bits(cnt_evt_t){32'(chosen) == s}});
    end
    load = found && (!cnt_valid || cnt_ready);
    src_ack = '0;
    src_ack[chosen] = load;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_next <= '0;
      cnt_valid <= 1'b0;
      cnt <= '0;
    end else begin
      if (load) begin
        cnt_valid <= 1'b1;
        cnt <= chosen_evt;
        rr_next <= (32'(chosen) == NUM_SRC - 1) ? '0 : chosen + 1'b1;
      end else if (cnt_ready) begin
        cnt_valid <= 1'b0;
      end
    end
  end

`ifndef SYNTHESIS
  a_chosen_index :
  assert property (@(posedge clk) disable iff (!rst_n) found |-> 32'(chosen) < NUM_SRC);

  a_cnt_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      cnt_valid && !cnt_ready |=> cnt_valid && $stable(
      cnt
  ));

  a_ack_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (src_ack & ~src_valid) == '0);
`endif

endmodule
