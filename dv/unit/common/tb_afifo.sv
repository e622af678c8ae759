// Asynchronous FIFO testbench for wc_afifo_fill
`timescale 1ps / 1ps
module tb_afifo_env #(
    parameter int unsigned DEPTH = 4,
    parameter int unsigned ROUNDS = 16,
    parameter int unsigned PHASE_PS = 0
) (
    output logic done,
    output int   errors
);

  localparam int unsigned WIDTH = 65;
  localparam int unsigned SLICE_W = 8;
  localparam int unsigned SLICES = (WIDTH + SLICE_W - 1) / SLICE_W;

  typedef logic [WIDTH-1:0] word_t;

  // Clocks with unrelated periods, from the command line
  int unsigned wr_ps;
  int unsigned rd_ps;
  logic wr_clk = 1'b0;
  logic rd_clk = 1'b0;
  logic wr_rst_n = 1'b1;
  logic rd_rst_n = 1'b1;

  initial begin
    if (!$value$plusargs("wr_ps=%d", wr_ps)) wr_ps = 6400;
    if (!$value$plusargs("rd_ps=%d", rd_ps)) rd_ps = 2222;
    #((PHASE_PS & ~1) + 8);
    forever #((wr_ps / 2) & ~1) wr_clk = ~wr_clk;
  end

  // Every clock edge falls on an even picosecond and every reset edge on an
  // odd one, so a reset never meets a clock edge in the same time step.
  initial begin
    #(((PHASE_PS / 3) & ~1) + 2);
    forever #((rd_ps / 2) & ~1) rd_clk = ~rd_clk;
  end

  // DUT
  word_t              wr_data = '0;
  logic  [SLICES-1:0] wr_enable = '0;
  logic  [SLICES-1:0] wr_enable_next = '0;
  logic               wr_commit = 1'b0;
  logic               wr_free;
  logic               wr_free_next;
  logic               rd_valid;
  word_t              rd_data;
  logic               rd_ready = 1'b0;
  logic               wr_peer_up;
  logic               rd_peer_up;

  wc_afifo_fill #(
      .T      (word_t),
      .DEPTH  (DEPTH),
      .SLICE_W(SLICE_W)
  ) dut (
      .wr_clk        (wr_clk),
      .wr_rst_n      (wr_rst_n),
      .wr_data       (wr_data),
      .wr_enable     (wr_enable),
      .wr_enable_next(wr_enable_next),
      .wr_commit     (wr_commit),
      .wr_free       (wr_free),
      .wr_free_next  (wr_free_next),
      .rd_clk        (rd_clk),
      .rd_rst_n      (rd_rst_n),
      .rd_valid      (rd_valid),
      .rd_data       (rd_data),
      .rd_ready      (rd_ready),
      .wr_peer_up    (wr_peer_up),
      .rd_peer_up    (rd_peer_up)
  );

  // Scoreboard: every accepted word is expected once, in order, unless a
  // reset flushes it first. A read-side reset flushes at once. After a
  // write-side reset the read side may still take words until it sees the
  // write side down, and the rest are flushed then.
  word_t expected[$];
  longint unsigned accepted = 0;
  longint unsigned delivered = 0;
  longint unsigned flushed = 0;
  int unsigned full_seen = 0;
  int unsigned early_rows = 0;
  int unsigned word_number = 0;
  logic in_reset;
  bit eager = 1'b0;
  int unsigned valid_percent = 70;
  int unsigned ready_percent = 70;
  int unsigned port_resets = 0;
  int unsigned resets_mid_word = 0;
  int unsigned words_after_reset = 0;
  bit write_reset_seen = 1'b0;

  // Checked from the first release on. Before that, a synchronizer that
  // starts in reset from a random state sees no reset edge and only clears
  // at its first clock.
  bit started = 1'b0;

  assign in_reset = started && (!wr_rst_n || !rd_rst_n);

  function automatic word_t new_word();
    word_t value;
    value = {1'($urandom()), 32'(word_number), 32'($urandom())};
    word_number++;
    return value;
  endfunction

  // Fill writer: a row is written in random pieces over several cycles, and
  // part of the next row may be written in the cycle that commits this one.
  bit row_open = 1'b0;
  word_t row_word;
  logic [SLICES-1:0] row_written;
  bit next_open = 1'b0;
  word_t next_word;
  logic [SLICES-1:0] next_written;

  task automatic fill_write_cycle();
    logic [SLICES-1:0] pick;
    logic [SLICES-1:0] pick_next;
    // A reset shorter than a write cycle can drop a commit, and only
    // wr_free at the edge tells
    if (wr_commit && wr_free) begin
      expected.push_back(row_word);
      accepted++;
      row_open = next_open;
      row_word = next_word;
      row_written = next_written;
      next_open = 1'b0;
    end
    #1;
    if (wr_commit && !wr_free) next_open = 1'b0;
    wr_enable = '0;
    wr_enable_next = '0;
    wr_commit = 1'b0;
    wr_data = '0;
    if (in_reset || !wr_peer_up) begin
      row_open  = 1'b0;
      next_open = 1'b0;
      return;
    end
    if (!row_open && wr_free && (eager || $urandom_range(0, 99) < valid_percent)) begin
      row_open = 1'b1;
      row_word = new_word();
      row_written = '0;
    end
    if (!row_open) return;
    pick = SLICES'($urandom()) & ~row_written;
    if (eager || $urandom_range(0, 99) < valid_percent) pick = ~row_written;
    pick_next = '0;
    if ((pick | row_written) == '1 && wr_free_next && $urandom_range(0, 1)) begin
      pick_next = SLICES'($urandom()) & ~pick;
    end
    if (pick_next != '0) begin
      early_rows++;
      next_open = 1'b1;
      next_word = new_word();
      next_written = pick_next;
    end
    for (int slice = 0; slice < SLICES; slice++) begin
      for (int b = 0; b < SLICE_W; b++) begin
        int position = slice * SLICE_W + b;
        if (position < WIDTH) begin
          if (pick[slice]) wr_data[position] = row_word[position];
          else if (pick_next[slice]) wr_data[position] = next_word[position];
        end
      end
    end
    wr_enable = pick;
    wr_enable_next = pick_next;
    row_written = row_written | pick;
    wr_commit = row_written == '1;
  endtask

  always @(posedge wr_clk) begin
    if (in_reset && (wr_free || wr_free_next)) begin
      $error("write side ready while a side is in reset");
      errors++;
    end
    if (wr_peer_up && !wr_free) full_seen++;
    fill_write_cycle();
  end

  // Reader
  always @(posedge rd_clk) begin
    if (started && !rd_rst_n && rd_valid) begin
      $error("read side valid while it is in reset");
      errors++;
    end
    if (!rd_peer_up) begin
      flushed += expected.size();
      expected.delete();
      write_reset_seen = 1'b0;
    end
    if (write_reset_seen && rd_valid && rd_ready) words_after_reset++;
    if (rd_valid && rd_ready) begin
      if (expected.size() == 0) begin
        $error("word %h read, none expected", rd_data);
        errors++;
      end else begin
        automatic word_t head = expected.pop_front();
        if (rd_data !== head) begin
          $error("word %h read, expected %h", rd_data, head);
          errors++;
        end
        delivered++;
      end
    end
    if (expected.size() > DEPTH) begin
      $error("%0d words in flight, depth %0d", expected.size(), DEPTH);
      errors++;
    end
    #1;
    rd_ready = eager || $urandom_range(0, 99) < ready_percent;
  end

  // Read-side outputs change only in the time step of a read clock edge,
  // except while the read side itself is in reset
  longint unsigned rd_edge_time = 0;

  always @(posedge rd_clk) rd_edge_time = $time;

  always @(rd_valid or rd_peer_up) begin
    if (started && rd_rst_n && $time != rd_edge_time) begin
      $error("rd_valid %b or rd_peer_up %b changed between read clock edges", rd_valid, rd_peer_up);
      errors++;
    end
  end

  always @(rd_data) begin
    if (started && rd_rst_n && rd_valid && $time != rd_edge_time) begin
      $error("rd_data changed between read clock edges while valid");
      errors++;
    end
  end

  // A read-side reset flushes everything accepted and not yet read
  task automatic flush();
    flushed += expected.size();
    expected.delete();
  endtask

  // After a reset ends both sides try in every cycle, and a word must cross
  // within the synchronizer delays.
  task automatic first_access();
    longint unsigned count_before = delivered;
    eager = 1'b1;
    fork
      begin
        while (delivered == count_before) @(posedge rd_clk);
      end
      begin
        #(12 * wr_ps + 12 * rd_ps);
        $error("no word crossed within 12 cycles of each clock after reset");
        errors++;
      end
    join_any
    disable fork;
    eager = 1'b0;
  endtask

  task automatic pulse_reset(input bit write_side);
    if (write_side) begin
      @(negedge wr_clk);
      #1;
      wr_rst_n = 1'b0;
      repeat ($urandom_range(1, 20)) @(negedge wr_clk);
      eager = 1'b1;
      #1;
      wr_rst_n = 1'b1;
    end else begin
      @(negedge rd_clk);
      #1;
      rd_rst_n = 1'b0;
      flush();
      repeat ($urandom_range(1, 20)) @(negedge rd_clk);
      eager = 1'b1;
      #1;
      rd_rst_n = 1'b1;
    end
    first_access();
  endtask

  // Write-side reset at a random point of the read clock cycle, often shorter
  // than a write clock cycle. The read side must see the write side down
  // within three read clock edges.
  task automatic port_reset_at_random_phase();
    #(2 * $urandom_range(0, rd_ps / 2) + 1);
    if (rd_valid) resets_mid_word++;
    wr_rst_n = 1'b0;
    write_reset_seen = 1'b1;
    fork
      begin
        #(2 * $urandom_range(1, $urandom_range(0, 1) ? wr_ps / 2 : 3 * wr_ps));
        wr_rst_n = 1'b1;
      end
      begin
        repeat (3) begin
          @(posedge rd_clk);
          if (!rd_peer_up) break;
        end
        #0;
        if (rd_peer_up) begin
          $error("write side in reset not seen down within three read clock edges");
          errors++;
        end
      end
    join
    wait (wr_rst_n);
    if ($urandom_range(0, 1)) first_access();
  endtask

  // Rounds are timed by the slower clock, so a slow reader still sees enough
  // words for the floor below
  task automatic slow_cycles(input int unsigned cycles);
    repeat (cycles) begin
      if (wr_ps >= rd_ps) @(posedge wr_clk);
      else @(posedge rd_clk);
    end
  endtask

  initial begin
    errors = 0;
    done   = 1'b0;
    #101;
    wr_rst_n = 1'b0;
    rd_rst_n = 1'b0;
    repeat (4) @(posedge wr_clk);
    repeat (4) @(posedge rd_clk);
    started = 1'b1;
    #1;
    wr_rst_n = 1'b1;
    rd_rst_n = 1'b1;
    first_access();

    if ($value$plusargs("port_resets=%d", port_resets)) begin
      for (int round = 0; round < port_resets; round++) begin
        valid_percent = $urandom_range(40, 100);
        ready_percent = $urandom_range(20, 100);
        slow_cycles($urandom_range(5, 60));
        port_reset_at_random_phase();
      end
      if (resets_mid_word < port_resets / 8) begin
        $error("only %0d of %0d write-side resets met a valid word", resets_mid_word, port_resets);
        errors++;
      end
      if (words_after_reset == 0) begin
        $error("no word was taken between a write-side reset and its flush");
        errors++;
      end
    end

    for (int round = 0; round < ROUNDS; round++) begin
      // Traffic with a different balance each round, and a stalled reader
      // now and then so the FIFO fills
      valid_percent = $urandom_range(20, 100);
      ready_percent = $urandom_range(10, 100);
      slow_cycles($urandom_range(50, 400));
      if (round % 3 == 2) begin
        ready_percent = 0;
        repeat (4 * DEPTH + 10) @(posedge wr_clk);
        ready_percent = 60;
        repeat (20) @(posedge wr_clk);
      end
      pulse_reset(round % 2 == 0);
    end

    // Drain
    valid_percent = 0;
    ready_percent = 100;
    repeat (20) @(posedge wr_clk);
    repeat (20) @(posedge rd_clk);
    if (expected.size() != 0) begin
      $error("%0d words never read", expected.size());
      errors++;
    end
    if (delivered < 500) begin
      $error("only %0d words read", delivered);
      errors++;
    end
    if (full_seen == 0) begin
      $error("the FIFO never filled");
      errors++;
    end
    if (early_rows == 0) begin
      $error("no row was begun in the cycle that committed the one before");
      errors++;
    end
    $display(
        "depth %0d: %0d accepted, %0d read, %0d flushed by resets, full %0d cycles, %0d rows begun early",
        DEPTH, accepted, delivered, flushed, full_seen, early_rows);
    if (port_resets != 0) begin
      $display("%0d write-side resets, %0d met a valid word, %0d words taken before a flush",
               port_resets, resets_mid_word, words_after_reset);
    end
    done = 1'b1;
  end

endmodule

module tb_afifo;
  logic done  [2];
  int   errors[2];

  tb_afifo_env #(
      .DEPTH   (4),
      .PHASE_PS(555)
  ) env_depth4 (
      .done  (done[0]),
      .errors(errors[0])
  );

  tb_afifo_env #(
      .DEPTH   (8),
      .PHASE_PS(2020)
  ) env_depth8 (
      .done  (done[1]),
      .errors(errors[1])
  );

  initial begin
    #(64'd20_000_000_000);
    $fatal(1, "watchdog");
  end

  // The envs clear done at time 0. From a random start state the flags can read
  // set before that, so we look only after time 0.
  initial begin
    int total;
    #1;
    wait (done[0] && done[1]);
    total = errors[0] + errors[1];
    if (total == 0) $display("TEST PASSED");
    else $error("%0d errors", total);
    $finish;
  end

endmodule
