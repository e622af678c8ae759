// Small flop FIFO with two ordered push ports
module wc_sync_fifo #(
    parameter type T = logic [7:0],
    parameter int unsigned DEPTH = 4,
    localparam int unsigned PTR_W = $clog2(DEPTH),
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               push_first,
    input  T                   data_first,
    input  logic               push_second,
    input  T                   data_second,
    output logic [COUNT_W-1:0] free,
    output logic               out_valid,
    output T                   out_data,
    input  logic               out_ready,
    output T                   held       [DEPTH],
    output logic [  DEPTH-1:0] held_valid
);

  T                   entries   [DEPTH];
  logic [  PTR_W-1:0] write_ptr;
  logic [  PTR_W-1:0] read_ptr;
  logic [COUNT_W-1:0] count;
  logic               pop;
  logic [COUNT_W-1:0] pushes;

  assign out_valid = count != '0;
  assign out_data = entries[read_ptr];
  assign free = COUNT_W'(DEPTH) - count;
  assign pop = out_valid && out_ready;
  assign pushes = COUNT_W'(push_first) + COUNT_W'(push_second);

  // Entries in the queue, in storage order
  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      held[i] = entries[i];
      held_valid[i] = PTR_W'(i) - read_ptr < PTR_W'(count) || count == COUNT_W'(DEPTH);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr <= '0;
      read_ptr  <= '0;
      count     <= '0;
    end else begin
      write_ptr <= write_ptr + PTR_W'(pushes);
      if (pop) read_ptr <= read_ptr + PTR_W'(1);
      count <= count + pushes - COUNT_W'(pop);
    end
  end

  // Storage, no reset
  always_ff @(posedge clk) begin
    if (push_first) entries[write_ptr] <= data_first;
    if (push_second) entries[write_ptr+PTR_W'(push_first)] <= data_second;
  end

  // Assertions
  initial assert (DEPTH == (1 << PTR_W));

  assert property (@(posedge clk) disable iff (!rst_n) pushes <= free);
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ));

endmodule
