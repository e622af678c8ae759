// Held-register handshake between two clocks.
// The source keeps src_valid and src_data steady until src_ready, which comes
// back once the destination has copied the data, so no source copy is kept.
// The handshake runs over a reset link of the same two clocks (wc_afifo_reset
// with the destination as its write side). While src_up is low the source
// drops its transfer and takes over the acknowledge, and the destination
// takes nothing while dst_up is low, so a destination reset reaches the
// source only through src_up. An interrupted transfer is repeated once the
// link is up again. With DST_REG clear the destination keeps no copy:
// dst_valid marks the cycle in which dst_data, the source's held data, must
// be taken into a register of the user's own.
module wc_hs_reg #(
    parameter type T = logic [31:0],
    parameter bit DST_REG = 1'b1
) (
    input  logic src_clk,
    input  logic src_rst_n,
    input  logic src_up,
    input  logic src_valid,
    input  T     src_data,
    output logic src_ready,
    input  logic dst_clk,
    // Waiver: without the destination copy the destination's reset acts
    // through dst_up alone
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic dst_rst_n,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic dst_up,
    output logic dst_valid,
    output T     dst_data
);

  // Resets. The request and acknowledge are cleared by the source's reset
  // only, because each is sampled in the other clock.
  // Waiver: the assertions' disable iff samples these resets, which lint
  // takes for a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  logic src_side_rst_n;
  logic dst_held_rst_n;
  /* verilator lint_on SYNCASYNCNET */

  wc_rst_sync u_src_rst_sync (
      .clk   (src_clk),
      .arst_n(src_rst_n),
      .rst_n (src_side_rst_n)
  );

  wc_rst_sync u_dst_held_rst_sync (
      .clk   (dst_clk),
      .arst_n(src_rst_n),
      .rst_n (dst_held_rst_n)
  );

  // Source side
  logic request;
  logic busy;
  logic ack;
  logic ack_at_src;

  assign src_ready = src_up & busy & (ack_at_src == request);

  always_ff @(posedge src_clk or negedge src_side_rst_n) begin
    if (!src_side_rst_n) begin
      request <= 1'b0;
      busy    <= 1'b0;
    end else if (!src_up) begin
      request <= ack_at_src;
      busy    <= 1'b0;
    end else if (!busy && src_valid) begin
      request <= ~request;
      busy    <= 1'b1;
    end else if (src_ready) begin
      busy <= 1'b0;
    end
  end

  wc_sync2 #(
      .WIDTH(1)
  ) u_ack_sync (
      .clk  (src_clk),
      .rst_n(src_side_rst_n),
      .d    (ack),
      .q    (ack_at_src)
  );

  // Destination side
  logic request_at_dst;
  logic take;

  wc_sync2 #(
      .WIDTH(1)
  ) u_request_sync (
      .clk  (dst_clk),
      .rst_n(dst_held_rst_n),
      .d    (request),
      .q    (request_at_dst)
  );

  assign take = dst_up && request_at_dst != ack;

  // The acknowledge changes at the edge that takes the data and must cross
  // back before the source may change it, so the data is steady around that
  // edge
  always_ff @(posedge dst_clk or negedge dst_held_rst_n) begin
    if (!dst_held_rst_n) begin
      ack <= 1'b0;
    end else if (dst_up) begin
      ack <= request_at_dst;
    end
  end

  generate
    if (DST_REG) begin : g_copy
      logic dst_side_rst_n;

      wc_rst_sync u_dst_rst_sync (
          .clk   (dst_clk),
          .arst_n(src_rst_n & dst_rst_n),
          .rst_n (dst_side_rst_n)
      );

      always_ff @(posedge dst_clk or negedge dst_side_rst_n) begin
        if (!dst_side_rst_n) begin
          dst_valid <= 1'b0;
          dst_data  <= '0;
        end else begin
          dst_valid <= take;
          if (take) begin
            dst_data <= src_data;
          end
        end
      end
    end else begin : g_no_copy
      assign dst_valid = take;
      assign dst_data  = src_data;
    end
  endgenerate

`ifndef SYNTHESIS
  // Checks also pause while the source's reset input is low, because from a
  // random start a side reset keeps its start level until its first clock edge
  logic src_check;
  logic dst_check;
  assign src_check = src_side_rst_n && src_rst_n;
  assign dst_check = dst_held_rst_n && src_rst_n;

  a_src_holds :
  assert property (@(posedge src_clk) disable iff (!src_check)
      busy && src_up |-> src_valid && $stable(
      src_data
  ));
  a_ready_only_busy :
  assert property (@(posedge src_clk) disable iff (!src_check) src_ready |-> busy && src_up);
  a_dst_pulse :
  assert property (@(posedge dst_clk) disable iff (!dst_check) take |=> !take);
`endif

endmodule
