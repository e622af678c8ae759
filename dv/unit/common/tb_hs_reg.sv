// Held-register handshake testbench, source faster and destination faster
`timescale 1ps / 1ps
module tb_hs_reg_env #(
    parameter int unsigned SRC_PS = 2222,
    parameter int unsigned DST_PS = 8000,
    parameter int unsigned ROUNDS = 16,
    parameter bit DST_REG = 1'b1
) (
    output logic done,
    output int   errors
);

  // Clock edges on even picoseconds, reset edges on odd ones
  logic src_clk = 1'b0;
  logic dst_clk = 1'b0;
  logic src_rst_n = 1'b1;
  logic dst_rst_n = 1'b1;

  initial begin
    #4;
    forever #((SRC_PS / 2) & ~1) src_clk = ~src_clk;
  end

  initial begin
    #10;
    forever #((DST_PS / 2) & ~1) dst_clk = ~dst_clk;
  end

  // Reset link, with the destination as its write side
  logic src_up;
  logic dst_up;
  logic link_dst_rst_n;
  logic link_dst_held_rst_n;
  logic link_src_rst_n;

  wc_afifo_reset u_link (
      .wr_clk       (dst_clk),
      .wr_rst_n     (dst_rst_n),
      .rd_clk       (src_clk),
      .rd_rst_n     (src_rst_n),
      .wr_side_rst_n(link_dst_rst_n),
      .wr_held_rst_n(link_dst_held_rst_n),
      .rd_side_rst_n(link_src_rst_n),
      .wr_peer_up   (dst_up),
      .rd_peer_up   (src_up)
  );

  // DUT
  logic        src_valid = 1'b0;
  logic [31:0] src_data = '0;
  logic        src_ready;
  logic        dst_valid;
  logic [31:0] dst_data;

  wc_hs_reg #(
      .T      (logic [31:0]),
      .DST_REG(DST_REG)
  ) dut (
      .src_clk  (src_clk),
      .src_rst_n(src_rst_n),
      .src_up   (src_up),
      .src_valid(src_valid),
      .src_data (src_data),
      .src_ready(src_ready),
      .dst_clk  (dst_clk),
      .dst_rst_n(dst_rst_n),
      .dst_up   (dst_up),
      .dst_valid(dst_valid),
      .dst_data (dst_data)
  );

  // Values are sent in order 1, 2, 3, ... and each must arrive once. The one
  // in flight when a reset hits may arrive twice, because it is sent again.
  logic in_reset;
  int unsigned next_value = 1;
  int unsigned last_delivered = 0;
  bit repeat_allowed = 1'b0;
  int unsigned acknowledged = 0;
  int unsigned repeats = 0;
  int unsigned valid_percent = 50;
  bit eager = 1'b0;
  int unsigned dst_resets = 0;
  int unsigned resets_in_transfer = 0;

  // Checked from the first release on. Before that, a synchronizer that
  // starts in reset from a random state sees no reset edge and only clears
  // at its first clock.
  bit started = 1'b0;

  assign in_reset = started && (!src_rst_n || !dst_rst_n);

  always @(posedge src_clk) begin
    if (started && !src_rst_n && src_ready) begin
      $error("src_ready while the source is in reset");
      errors++;
    end
    if (src_valid && src_ready) begin
      if (last_delivered != src_data) begin
        $error("value %0d acknowledged, last delivered %0d", src_data, last_delivered);
        errors++;
      end
      acknowledged++;
      src_valid <= 1'b0;
    end
    #1;
    if (!src_valid && (eager || $urandom_range(0, 99) < valid_percent)) begin
      src_valid = 1'b1;
      src_data  = next_value;
      next_value++;
    end
  end

  // The destination register is read just after its edge, as the
  // acknowledge may reach a fast source before the next destination edge.
  // Without the register, dst_data is the source's data, valid while
  // dst_valid is high and taken at the next edge.
  logic [31:0] taken_data;
  logic        taken_valid = 1'b0;

  always @(posedge dst_clk) begin
    taken_valid <= !DST_REG && dst_valid;
    if (!DST_REG && dst_valid) taken_data <= dst_data;
  end

  always @(posedge dst_clk) begin
    #1;
    if (in_reset && dst_valid) begin
      $error("dst_valid while a side is in reset");
      errors++;
    end
    if (DST_REG ? dst_valid : taken_valid) begin
      logic [31:0] value;
      value = DST_REG ? dst_data : taken_data;
      if (value == last_delivered + 1) begin
        last_delivered = value;
        repeat_allowed = 1'b0;
      end else if (value == last_delivered && repeat_allowed) begin
        repeats++;
        repeat_allowed = 1'b0;
      end else begin
        $error("value %0d delivered after %0d", value, last_delivered);
        errors++;
      end
    end
  end

  // Source-side outputs change only in the time step of a source clock edge,
  // except while the source itself is in reset
  longint unsigned src_edge_time = 0;

  always @(posedge src_clk) src_edge_time = $time;

  always @(src_ready or src_up) begin
    if (started && src_rst_n && $time != src_edge_time) begin
      $error("src_ready %b or src_up %b changed between source clock edges", src_ready, src_up);
      errors++;
    end
  end

  // After a reset ends the source offers at once, and the value must cross
  // within the synchronizer delays.
  task automatic first_access();
    int unsigned count_before = acknowledged;
    eager = 1'b1;
    fork
      begin
        while (acknowledged == count_before) @(posedge src_clk);
      end
      begin
        #(12 * SRC_PS + 12 * DST_PS);
        $error("no transfer within 12 cycles of each clock after reset");
        errors++;
      end
    join_any
    disable fork;
    eager = 1'b0;
  endtask

  task automatic pulse_reset(input bit source_side);
    if (source_side) begin
      @(negedge src_clk);
      #1;
      src_rst_n = 1'b0;
      repeat_allowed = 1'b1;
      repeat ($urandom_range(1, 12)) @(negedge src_clk);
      #1;
      src_rst_n = 1'b1;
    end else begin
      @(negedge dst_clk);
      #1;
      dst_rst_n = 1'b0;
      repeat_allowed = 1'b1;
      repeat ($urandom_range(1, 12)) @(negedge dst_clk);
      #1;
      dst_rst_n = 1'b1;
    end
    first_access();
  endtask

  // Destination reset at a random point of the source clock cycle, often
  // shorter than a destination clock cycle
  longint unsigned dst_edge_time = 0;

  always @(posedge dst_clk) dst_edge_time = $time;

  // The delivery check runs 1 ps after a destination edge, so the reset
  // keeps out of that time step
  task automatic dst_reset_at_random_phase();
    #(2 * $urandom_range(0, SRC_PS / 2) + 1);
    if ($time == dst_edge_time + 1) #2;
    if (src_valid) resets_in_transfer++;
    dst_rst_n = 1'b0;
    repeat_allowed = 1'b1;
    #(2 * $urandom_range(1, $urandom_range(0, 1) ? DST_PS / 2 : 3 * DST_PS));
    dst_rst_n = 1'b1;
    if ($urandom_range(0, 1)) first_access();
  endtask

  initial begin
    errors = 0;
    done   = 1'b0;
    #101;
    src_rst_n = 1'b0;
    dst_rst_n = 1'b0;
    repeat (3) @(posedge src_clk);
    repeat (3) @(posedge dst_clk);
    started = 1'b1;
    #1;
    src_rst_n = 1'b1;
    dst_rst_n = 1'b1;
    first_access();

    if ($value$plusargs("dst_resets=%d", dst_resets)) begin
      for (int round = 0; round < dst_resets; round++) begin
        valid_percent = $urandom_range(50, 100);
        repeat ($urandom_range(2, 40)) @(posedge src_clk);
        dst_reset_at_random_phase();
      end
      if (resets_in_transfer < dst_resets / 4) begin
        $error("only %0d of %0d destination resets met a transfer", resets_in_transfer, dst_resets);
        errors++;
      end
    end

    for (int round = 0; round < ROUNDS; round++) begin
      valid_percent = $urandom_range(10, 100);
      // Land the reset at a random point of a transfer
      repeat ($urandom_range(20, 200)) @(posedge src_clk);
      repeat ($urandom_range(20, 200)) @(posedge dst_clk);
      #($urandom_range(0, 2 * DST_PS) & ~1);
      pulse_reset(round % 2 == 0);
    end

    valid_percent = 0;
    repeat (30) @(posedge dst_clk);
    if (src_valid) begin
      $error("value %0d never acknowledged", src_data);
      errors++;
    end
    if (acknowledged < 200) begin
      $error("only %0d transfers", acknowledged);
      errors++;
    end
    $display("source %0d ps, destination %0d ps: %0d transfers, %0d repeated after a reset",
             SRC_PS, DST_PS, acknowledged, repeats);
    if (dst_resets != 0) begin
      $display("%0d destination resets, %0d met a transfer", dst_resets, resets_in_transfer);
    end
    done = 1'b1;
  end

endmodule

module tb_hs_reg;
  logic done  [3];
  int   errors[3];

  tb_hs_reg_env #(
      .SRC_PS(2222),
      .DST_PS(8000)
  ) env_fast_source (
      .done  (done[0]),
      .errors(errors[0])
  );

  tb_hs_reg_env #(
      .SRC_PS(6400),
      .DST_PS(2222)
  ) env_fast_destination (
      .done  (done[1]),
      .errors(errors[1])
  );

  tb_hs_reg_env #(
      .SRC_PS (2222),
      .DST_PS (6400),
      .DST_REG(1'b0)
  ) env_no_copy (
      .done  (done[2]),
      .errors(errors[2])
  );

  initial begin
    #(64'd20_000_000_000);
    $fatal(1, "watchdog");
  end

  // The envs clear done at time 0. From a random start state the flags can read
  // set before that, so we look only after time 0.
  initial begin
    #1;
    wait (done[0] && done[1] && done[2]);
    if (errors[0] + errors[1] + errors[2] == 0) $display("TEST PASSED");
    else $error("%0d errors", errors[0] + errors[1] + errors[2]);
    $finish;
  end

endmodule
