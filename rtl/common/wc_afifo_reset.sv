// Reset link between the two sides of a clock crossing. The read side's
// reset clears both sides, asserted asynchronously into the write clock. The
// write side's reset stays in the write clock and reaches the read side only
// as a synchronized "write side up" level, so every read-side flop changes at
// a read clock edge. The read side echoes the level it sees, and the write
// side comes up only after the echo has shown that its down level was seen.
module wc_afifo_reset (
    input  logic wr_clk,
    input  logic wr_rst_n,
    input  logic rd_clk,
    input  logic rd_rst_n,
    output logic wr_side_rst_n,
    output logic wr_held_rst_n,
    output logic rd_side_rst_n,
    output logic wr_peer_up,
    output logic rd_peer_up
);

  // Side resets
  wc_rst_sync u_wr_rst_sync (
      .clk   (wr_clk),
      .arst_n(wr_rst_n),
      .rst_n (wr_side_rst_n)
  );

  wc_rst_sync u_wr_held_rst_sync (
      .clk   (wr_clk),
      .arst_n(rd_rst_n),
      .rst_n (wr_held_rst_n)
  );

  wc_rst_sync u_rd_rst_sync (
      .clk   (rd_clk),
      .arst_n(rd_rst_n),
      .rst_n (rd_side_rst_n)
  );

  // Write side up, once the read side has seen it down
  logic wr_up;
  logic echo_at_wr;

  always_ff @(posedge wr_clk or negedge wr_side_rst_n) begin
    if (!wr_side_rst_n) begin
      wr_up <= 1'b0;
    end else if (!echo_at_wr) begin
      wr_up <= 1'b1;
    end
  end

  wc_sync2 #(
      .WIDTH(1)
  ) u_rd_peer_sync (
      .clk  (rd_clk),
      .rst_n(rd_side_rst_n),
      .d    (wr_up),
      .q    (rd_peer_up)
  );

  // The echo is not cleared by the write side's reset, so a write side that
  // comes back before the read side has seen it go down waits for the echo
  // to fall
  wc_sync2 #(
      .WIDTH(1)
  ) u_wr_peer_sync (
      .clk  (wr_clk),
      .rst_n(wr_held_rst_n),
      .d    (rd_peer_up),
      .q    (echo_at_wr)
  );

  assign wr_peer_up = wr_up & echo_at_wr;

`ifndef SYNTHESIS
  a_wr_peer_down_in_reset :
  assert property (@(posedge wr_clk) !wr_side_rst_n || !wr_held_rst_n |=> !wr_peer_up);
  a_rd_peer_down_in_reset :
  assert property (@(posedge rd_clk) !rd_side_rst_n |=> !rd_peer_up);
`endif

endmodule
