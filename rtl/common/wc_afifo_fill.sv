// Asynchronous FIFO whose rows are filled in place, a slice at a time.
// The writer puts slices straight into the open row at the write pointer
// (and the row after it) and publishes the open row with a commit, so no
// assembly register is needed in front of the FIFO. A write-side reset clears
// neither the write pointer nor the rows, which the read side samples. The
// read side instead sees the write side down and flushes by taking over the
// synchronized write pointer.
module wc_afifo_fill
  import wc_gray_pkg::*;
#(
    parameter type T = logic [64:0],
    parameter int unsigned DEPTH = 4,
    parameter int unsigned SLICE_W = 8,
    localparam int unsigned SLICES = ($bits(T) + SLICE_W - 1) / SLICE_W
) (
    input  logic              wr_clk,
    input  logic              wr_rst_n,
    input  T                  wr_data,
    input  logic [SLICES-1:0] wr_enable,
    input  logic [SLICES-1:0] wr_enable_next,
    input  logic              wr_commit,
    output logic              wr_free,
    output logic              wr_free_next,
    input  logic              rd_clk,
    input  logic              rd_rst_n,
    output logic              rd_valid,
    output T                  rd_data,
    input  logic              rd_ready,
    output logic              wr_peer_up,
    output logic              rd_peer_up
);

  localparam int unsigned WIDTH = $bits(T);
  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned PTR_W = ADDR_W + 1;

  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [ADDR_W-1:0] addr_t;

  // Resets and link
  // Waiver: the assertions' disable iff samples these resets, which lint
  // takes for a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  logic wr_side_rst_n;
  logic wr_held_rst_n;
  logic rd_side_rst_n;
  /* verilator lint_on SYNCASYNCNET */

  wc_afifo_reset u_reset (
      .wr_clk       (wr_clk),
      .wr_rst_n     (wr_rst_n),
      .rd_clk       (rd_clk),
      .rd_rst_n     (rd_rst_n),
      .wr_side_rst_n(wr_side_rst_n),
      .wr_held_rst_n(wr_held_rst_n),
      .rd_side_rst_n(rd_side_rst_n),
      .wr_peer_up   (wr_peer_up),
      .rd_peer_up   (rd_peer_up)
  );

  // Pointers, held in Gray code only
  ptr_t wr_gray;
  ptr_t rd_gray;
  ptr_t wr_bin;
  ptr_t rd_bin;

  ptr_t wr_bin_next;
  ptr_t rd_bin_next;

  assign wr_bin = PTR_W'(from_gray(GRAY_MAX_W'(wr_gray)));
  assign rd_bin = PTR_W'(from_gray(GRAY_MAX_W'(rd_gray)));
  assign wr_bin_next = wr_bin + 1'b1;
  assign rd_bin_next = rd_bin + 1'b1;

  // Write side
  ptr_t  rd_gray_at_wr;
  ptr_t  used_at_wr;
  addr_t wr_addr;
  addr_t wr_addr_next;

  wc_sync2 #(
      .WIDTH(PTR_W)
  ) u_rd_ptr_sync (
      .clk  (wr_clk),
      .rst_n(wr_held_rst_n),
      .d    (rd_gray),
      .q    (rd_gray_at_wr)
  );

  assign used_at_wr = wr_bin - PTR_W'(from_gray(GRAY_MAX_W'(rd_gray_at_wr)));
  assign wr_free = wr_peer_up && used_at_wr < ptr_t'(DEPTH);
  assign wr_free_next = wr_peer_up && used_at_wr < ptr_t'(DEPTH - 1);
  assign wr_addr = wr_bin[ADDR_W-1:0];
  assign wr_addr_next = wr_addr + 1'b1;

  // A commit in the edge that meets the write-side reset is dropped, because
  // wr_free falls with the reset
  always_ff @(posedge wr_clk or negedge wr_held_rst_n) begin
    if (!wr_held_rst_n) begin
      wr_gray <= '0;
    end else if (wr_commit && wr_free) begin
      wr_gray <= PTR_W'(to_gray(GRAY_MAX_W'(wr_bin_next)));
    end
  end

  // Storage, written slice by slice
  logic [WIDTH-1:0] mem[DEPTH];
  logic [WIDTH-1:0] wr_bits;

  assign wr_bits = wr_data;

  always_ff @(posedge wr_clk) begin
    for (int row = 0; row < DEPTH; row++) begin
      for (int slice = 0; slice < SLICES; slice++) begin
        if ((wr_enable[slice] && addr_t'(row) == wr_addr) ||
            (wr_enable_next[slice] && addr_t'(row) == wr_addr_next)) begin
          for (int bit_index = 0; bit_index < SLICE_W; bit_index++) begin
            if (slice * SLICE_W + bit_index < WIDTH) begin
              mem[row][slice*SLICE_W+bit_index] <= wr_bits[slice*SLICE_W+bit_index];
            end
          end
        end
      end
    end
  end

  // Read side
  ptr_t wr_gray_at_rd;
  logic empty;
  logic pop;

  wc_sync2 #(
      .WIDTH(PTR_W)
  ) u_wr_ptr_sync (
      .clk  (rd_clk),
      .rst_n(rd_side_rst_n),
      .d    (wr_gray),
      .q    (wr_gray_at_rd)
  );

  assign empty = rd_gray == wr_gray_at_rd;
  assign rd_valid = rd_peer_up & ~empty;
  assign rd_data = mem[rd_bin[ADDR_W-1:0]];
  assign pop = rd_valid & rd_ready;

  // Flush while the write side is down
  always_ff @(posedge rd_clk or negedge rd_side_rst_n) begin
    if (!rd_side_rst_n) begin
      rd_gray <= '0;
    end else if (!rd_peer_up) begin
      rd_gray <= wr_gray_at_rd;
    end else if (pop) begin
      rd_gray <= PTR_W'(to_gray(GRAY_MAX_W'(rd_bin_next)));
    end
  end

`ifndef SYNTHESIS
  initial begin
    assert (DEPTH >= 2 && (1 << ADDR_W) == DEPTH)
    else $fatal(1, "wc_afifo_fill DEPTH must be a power of two");
  end

  // Checks run while both reset inputs are high. From a random start a
  // reset input can be low with no falling edge, and a side reset then keeps
  // its start level until the first edge of its clock, so the side reset
  // alone does not disable them.
  logic wr_check;
  logic rd_check;
  assign wr_check = wr_side_rst_n && wr_held_rst_n && wr_rst_n && rd_rst_n;
  assign rd_check = rd_side_rst_n && rd_rst_n;

  // Previous pointers kept by hand, as $past is not sampled while disabled.
  // They are reset with their pointers, so the two agree after any reset.
  ptr_t wr_gray_before;
  ptr_t rd_gray_before;
  logic rd_up_before;

  always_ff @(posedge wr_clk or negedge wr_held_rst_n) begin
    if (!wr_held_rst_n) wr_gray_before <= '0;
    else wr_gray_before <= wr_gray;
  end

  always_ff @(posedge rd_clk or negedge rd_side_rst_n) begin
    if (!rd_side_rst_n) begin
      rd_gray_before <= '0;
      rd_up_before   <= 1'b0;
    end else begin
      rd_gray_before <= rd_gray;
      rd_up_before   <= rd_peer_up;
    end
  end

  a_occupancy :
  assert property (@(posedge wr_clk) disable iff (!wr_check) used_at_wr <= ptr_t'(DEPTH));
  a_commit_free :
  assert property (@(posedge wr_clk) disable iff (!wr_check) wr_commit |-> wr_free);
  a_write_free :
  assert property (@(posedge wr_clk) disable iff (!wr_check) wr_enable != '0 |-> wr_free);
  a_write_next_free :
  assert property (@(posedge wr_clk) disable iff (!wr_check) wr_enable_next != '0 |-> wr_free_next);
  a_wr_gray_step :
  assert property (@(posedge wr_clk) disable iff (!wr_check) $countones(
      wr_gray ^ wr_gray_before
  ) <= 1);
  a_rd_gray_step :
  assert property (@(posedge rd_clk) disable iff (!rd_check) rd_up_before |-> $countones(
      rd_gray ^ rd_gray_before
  ) <= 1);
  a_no_write_peer_down :
  assert property (@(posedge wr_clk) !wr_peer_up |-> !wr_free && !wr_free_next);
  a_no_valid_peer_down :
  assert property (@(posedge rd_clk) !rd_peer_up |-> !rd_valid);
  a_rd_hold :
  assert property (@(posedge rd_clk) disable iff (!rd_check)
      rd_valid && !rd_ready |=> !rd_peer_up || rd_valid && $stable(
      rd_data
  ));
  a_flushed_when_up :
  assert property (@(posedge rd_clk) disable iff (!rd_check) $rose(rd_peer_up) |-> empty);
`endif

endmodule
