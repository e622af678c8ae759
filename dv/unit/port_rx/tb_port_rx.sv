// Receive-half testbench body, shared by the GMII and XGMII tops
`timescale 1ps / 1ps
module tb_port_rx #(
    parameter bit XGMII = 1'b0
);
  import wc_pkg::*;

  localparam int unsigned CORE_PS = 2222;
  localparam int unsigned RX_PS = XGMII ? 6400 : 8000;
  localparam int unsigned LANES = XGMII ? 8 : 1;
  localparam int unsigned DEPTH = XGMII ? 8 : 4;
  localparam int unsigned HISTORY = 1 << 16;

  // Clocks, resets and the cycle count the core would send
  logic clk = 1'b0;
  logic rx_clk = 1'b0;
  logic rst_n = 1'b1;
  logic rx_rst_n = 1'b1;
  logic [COUNT_W-1:0] core_count;
  logic [COUNT_W-1:0] count_gray;

  initial begin
    #(CORE_PS / 3);
    forever #(CORE_PS / 2) clk = ~clk;
  end
  // The receive clock may start late (+rx_phase, in ps) to move its edges against the core's
  initial begin
    int phase;
    if (!$value$plusargs("rx_phase=%d", phase)) phase = 0;
    #(phase);
    forever #(RX_PS / 2) rx_clk = ~rx_clk;
  end

  // Resets assert after time zero, so the random start state sees the edge
  initial begin
    #100;
    rst_n = 1'b0;
    rx_rst_n = 1'b0;
  end

  initial begin
    core_count = COUNT_W'($urandom());
    count_gray = core_count ^ (core_count >> 1);
  end

  always @(posedge clk) begin
    core_count <= core_count + 1'b1;
    count_gray <= (core_count + 1'b1) ^ ((core_count + 1'b1) >> 1);
  end

  // Count seen at every receive edge, for the timestamp model
  longint rx_cycle = 0;
  logic [COUNT_W-1:0] count_history[HISTORY];

  always @(posedge rx_clk) begin
    count_history[(rx_cycle+1)%HISTORY] = core_count;
    rx_cycle <= rx_cycle + 1;
  end

  // DUT
  logic [63:0] rxd;
  logic [7:0] rxc;
  logic rx_dv;
  logic rx_er;
  logic word_valid;
  wc_rx_word_t word;
  logic word_ready;
  logic rx_up;

  wc_port_rx #(
      .CFG  (WC_CFG_PRODUCT),
      .XGMII(XGMII)
  ) dut (
      .rx_clk    (rx_clk),
      .rx_rst_n  (rx_rst_n),
      .rxd       (rxd),
      .rxc       (rxc),
      .rx_dv     (rx_dv),
      .rx_er     (rx_er),
      .count_gray(count_gray),
      .clk       (clk),
      .rst_n     (rst_n),
      .word_valid(word_valid),
      .word      (word),
      .word_ready(word_ready),
      .rx_up     (rx_up)
  );

  int errors = 0;

  // Core-side outputs change only in the time step of a clk edge, except
  // while the core itself is in reset. A receive reset lands at any point of
  // the clk cycle.
  longint clk_edge_time = -1;

  always @(posedge clk) clk_edge_time = $time;

  always @(word_valid or rx_up) begin
    if ($time > 100 && rst_n && $time != clk_edge_time) begin
      $error("word_valid %b or rx_up %b changed between clk edges", word_valid, rx_up);
      errors++;
    end
  end

  always @(word) begin
    if ($time > 100 && rst_n && word_valid && $time != clk_edge_time) begin
      $error("word changed between clk edges while valid");
      errors++;
    end
  end

  // Reference CRC, table driven
  logic [31:0] crc_table[256];

  initial begin
    for (int n = 0; n < 256; n++) begin
      logic [31:0] c;
      c = 32'(n);
      for (int k = 0; k < 8; k++) c = c[0] ? (32'hEDB88320 ^ (c >> 1)) : (c >> 1);
      crc_table[n] = c;
    end
  end

  function automatic logic [31:0] fcs_of(input byte unsigned data[$], input int length);
    logic [31:0] c;
    c = 32'hFFFF_FFFF;
    for (int i = 0; i < length; i++) c = crc_table[(c^data[i])&8'hFF] ^ (c >> 8);
    return ~c;
  endfunction

  // Frames
  class rx_frame;
    int id;
    byte unsigned bytes[$];
    bit error_at[int];
    bit gptp;
    int start_lane;
    bit may_drop;
    bit may_cut;
    longint stamp_edge = -1;
    int idle_before = -1;

    function int length();
      return bytes.size();
    endfunction

    function bit fcs_good();
      logic [31:0] fcs;
      byte unsigned sent[$];
      if (bytes.size() < 4) return 0;
      sent = bytes;
      foreach (error_at[i]) if (XGMII) sent[i] = 8'hFE;
      fcs = fcs_of(sent, sent.size() - 4);
      return {sent[$], sent[$-1], sent[$-2], sent[$-3]} == fcs;
    endfunction

    // gPTP address and EtherType as they appear on the line
    function bit recognized();
      byte unsigned sent[$];
      if (length() < 14) return 0;
      sent = bytes;
      foreach (error_at[i]) if (XGMII) sent[i] = 8'hFE;
      for (int i = 0; i < 6; i++) if (sent[i] != GPTP_DA[8*(5-i)+:8]) return 0;
      return sent[12] == 8'h88 && sent[13] == 8'hF7;
    endfunction

    function int ptp_bytes();
      int n = length() - 18;
      if (n < 0) n = 0;
      if (n > 1504) n = 1504;
      return n;
    endfunction

    // Bytes past the message in the last word are not defined
    function logic [63:0] ptp_mask(int index);
      logic [63:0] value = '0;
      for (int k = 0; k < 8; k++) if (8 * index + k < ptp_bytes()) value[63-8*k-:8] = 8'hFF;
      return value;
    endfunction

    function logic [63:0] ptp_word(int index);
      logic [63:0] value = '0;
      for (int k = 0; k < 8; k++) begin
        int position = 8 * index + k;
        byte unsigned b;
        if (position < ptp_bytes()) begin
          b = error_at.exists(14 + position) && XGMII ? 8'hFE : bytes[14+position];
          value[63-8*k-:8] = b;
        end
      end
      return value;
    endfunction
  endclass

  rx_frame expected[$];
  rx_frame by_id[int];
  int next_id = 1;

  function automatic rx_frame make_frame(input int length, input bit gptp, input bit good_fcs,
                                         input int start_lane);
    rx_frame f = new();
    f.id = next_id++;
    f.gptp = gptp;
    f.start_lane = start_lane;
    for (int i = 0; i < length - 4; i++) f.bytes.push_back(8'($urandom()));
    if (gptp) begin
      for (int i = 0; i < 6 && i < length - 4; i++) f.bytes[i] = GPTP_DA[8*(5-i)+:8];
      if (f.bytes.size() > 13) begin
        f.bytes[12] = 8'h88;
        f.bytes[13] = 8'hF7;
      end
    end else if ($urandom_range(0, 1) && f.bytes.size() > 13) begin
      f.bytes[0]  = 8'hFF;
      f.bytes[12] = 8'h88;
      f.bytes[13] = 8'hF7;
    end else if (f.bytes.size() > 13) begin
      for (int i = 0; i < 6; i++) f.bytes[i] = GPTP_DA[8*(5-i)+:8];
      f.bytes[12] = 8'h08;
      f.bytes[13] = 8'h00;
    end
    begin
      logic [31:0] fcs = fcs_of(f.bytes, f.bytes.size());
      if (!good_fcs) fcs ^= 32'h0000_0100 << $urandom_range(0, 20);
      for (int k = 0; k < 4; k++) f.bytes.push_back(fcs[8*k+:8]);
    end
    by_id[f.id] = f;
    return f;
  endfunction

  // Line stream: one item per byte lane
  typedef struct {
    logic [7:0] data;
    logic ctrl;
    logic er;
    int marker;
  } lane_t;

  lane_t stream[$];
  longint lanes_queued = 0;

  function automatic lane_t idle_lane();
    return '{data: XGMII ? 8'h07 : 8'h00, ctrl: 1'b1, er: 1'b0, marker: 0};
  endfunction

  function automatic void push_lane(input logic [7:0] data, input logic ctrl, input logic er,
                                    input int marker);
    stream.push_back('{data: data, ctrl: ctrl, er: er, marker: marker});
    lanes_queued++;
  endfunction

  // Queue a frame on the line; expect it at the core when it is a long
  // enough gPTP frame.
  task automatic send(input rx_frame f, input int gap);
    if (XGMII) begin
      while (lanes_queued % 8 != f.start_lane) push_lane(8'h07, 1'b1, 1'b0, 0);
      push_lane(8'hFB, 1'b1, 1'b0, 0);
      repeat (6) push_lane(8'h55, 1'b0, 1'b0, 0);
      push_lane(8'hD5, 1'b0, 1'b0, 0);
      foreach (f.bytes[i]) begin
        if (f.error_at.exists(i)) push_lane(8'hFE, 1'b1, 1'b0, (i == 0) ? f.id : 0);
        else push_lane(f.bytes[i], 1'b0, 1'b0, (i == 0) ? f.id : 0);
      end
      push_lane(8'hFD, 1'b1, 1'b0, 0);
      repeat (gap) push_lane(8'h07, 1'b1, 1'b0, 0);
    end else begin
      repeat (7) push_lane(8'h55, 1'b0, 1'b0, 0);
      push_lane(8'hD5, 1'b0, 1'b0, f.id);
      foreach (f.bytes[i]) push_lane(f.bytes[i], 1'b0, f.error_at.exists(i), 0);
      repeat (gap) push_lane(8'h00, 1'b1, 1'b0, 0);
    end
    if (f.recognized()) expected.push_back(f);
  endtask

  // Driver: one word per receive cycle, idles when the stream runs dry
  always @(negedge rx_clk) begin
    logic [63:0] d;
    logic [7:0] c;
    logic dv;
    logic er;
    d  = '0;
    c  = '0;
    dv = 1'b0;
    er = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      lane_t item;
      if (stream.size() > 0) item = stream.pop_front();
      else begin
        item = idle_lane();
        lanes_queued++;
      end
      d[8*lane+:8] = item.data;
      c[lane] = item.ctrl;
      dv = !item.ctrl;
      er = item.er;
      if (item.marker != 0) by_id[item.marker].stamp_edge = rx_cycle + 1;
    end
    if (XGMII) begin
      rxd   <= d;
      rxc   <= c;
      rx_dv <= 1'b0;
      rx_er <= 1'b0;
    end else begin
      rxd   <= {56'h0, dv ? d[7:0] : 8'h00};
      rxc   <= 8'hFF;
      rx_dv <= dv;
      rx_er <= er;
    end
  end

  task automatic wait_line_idle();
    while (stream.size() > 0) @(posedge rx_clk);
    repeat (4) @(posedge rx_clk);
  endtask

  // Core side
  int hold_cycles = 0;
  int ready_percent = 80;
  logic [63:0] received[$];
  int frames_received = 0;
  int frames_cut = 0;
  int last_cut_words = -1;
  int worst_ts_error = 0;
  bit exact_stamps = 1'b0;
  int stamps_checked = 0;

  always @(posedge clk) begin
    if (hold_cycles > 0) hold_cycles <= hold_cycles - 1;
  end

  always @(negedge clk) begin
    word_ready <= hold_cycles == 0 && $urandom_range(0, 99) < ready_percent;
  end

  function automatic int ts_error(input rx_frame f, input logic [COUNT_W-1:0] got);
    logic [COUNT_W-1:0] model;
    int difference;
    model = count_history[(f.stamp_edge-2)%HISTORY];
    difference = int'($signed(got - model));
    return difference;
  endfunction

  function automatic bit same_frame(input rx_frame f, input wc_rx_trailer_t t, input int words);
    int full = (f.ptp_bytes() + 7) / 8;
    int difference;
    if (f.stamp_edge < 0) return 0;
    difference = ts_error(f, t.ts_count);
    if (difference < -1 || difference > 1) return 0;
    if (t.byte_count != 16'(f.ptp_bytes())) return 0;
    if (t.overflow ? words > full : words != full) return 0;
    for (int i = 0; i < words; i++) begin
      if ((received[i] & f.ptp_mask(i)) != f.ptp_word(i)) return 0;
    end
    return 1;
  endfunction

  task automatic check_frame(input wc_rx_trailer_t t);
    int words = received.size();
    frames_received++;
    while (expected.size() > 0) begin
      rx_frame f = expected[0];
      if (same_frame(f, t, words)) begin
        void'(expected.pop_front());
        if (t.fcs_ok != f.fcs_good()) begin
          $error("frame %0d: fcs_ok %0b, model %0b", f.id, t.fcs_ok, f.fcs_good());
          errors++;
        end
        if (t.truncated != (f.length() < 64 || f.length() > 1522)) begin
          $error("frame %0d: truncated %0b for %0d bytes", f.id, t.truncated, f.length());
          errors++;
        end
        if (t.rx_error != (f.error_at.size() > 0)) begin
          $error("frame %0d: rx_error %0b", f.id, t.rx_error);
          errors++;
        end
        if (t.ts_lane != LANE_W'(f.start_lane)) begin
          $error("frame %0d: lane %0d, sent in lane %0d", f.id, t.ts_lane, f.start_lane);
          errors++;
        end
        if (t.overflow) begin
          frames_cut++;
          last_cut_words = words;
          if (!f.may_cut) begin
            $error("frame %0d cut after %0d words", f.id, words);
            errors++;
          end
        end
        if (t.reserved != '0) begin
          $error("frame %0d: reserved trailer bits set", f.id);
          errors++;
        end
        begin
          int difference = ts_error(f, t.ts_count);
          if (exact_stamps && difference != 0) begin
            $error("frame %0d (lane %0d, %0d idle bytes before it): count %0d, %0d from the count at the first synchronizer flop",
                   f.id, f.start_lane, f.idle_before, t.ts_count, difference);
            errors++;
          end
          stamps_checked++;
          if (difference < 0) difference = -difference;
          if (difference > worst_ts_error) worst_ts_error = difference;
        end
        return;
      end else if (f.may_drop) begin
        void'(expected.pop_front());
      end else begin
        $error("frame %0d expected, got %0d words with trailer %p", f.id, words, t);
        errors++;
        void'(expected.pop_front());
        return;
      end
    end
    $error("unexpected frame of %0d words, trailer %p", words, t);
    errors++;
  endtask

  always @(posedge clk) begin
    if (!rst_n || !rx_up) begin
      received.delete();
    end else if (word_valid && word_ready) begin
      if (word.trailer) begin
        check_frame(word.data);
        received.delete();
      end else begin
        received.push_back(word.data);
      end
    end
  end

  // Watchdog
  initial begin
    #(64'd40_000_000_000);
    $fatal(1, "watchdog");
  end

  // Stimulus helpers
  function automatic int lane_pick();
    return XGMII ? ($urandom_range(0, 1) ? 4 : 0) : 0;
  endfunction

  function automatic int min_gap();
    return XGMII ? 5 : 12;
  endfunction

  task automatic send_random(input int count, input bit back_to_back);
    for (int i = 0; i < count; i++) begin
      int kind = $urandom_range(0, 99);
      int length;
      rx_frame f;
      if (kind < 5) length = $urandom_range(18, 63);
      else if (kind < 8) length = $urandom_range(1523, 1600);
      else if (kind < 10) length = $urandom_range(1, 17);
      else if (kind < 60) length = $urandom_range(64, 110);
      else length = $urandom_range(64, 400);
      f = make_frame(length, $urandom_range(0, 99) < 75, $urandom_range(0, 99) < 85, lane_pick());
      if (length > 20 && $urandom_range(0, 99) < 8) f.error_at[$urandom_range(0, length-1)] = 1;
      send(f, back_to_back ? min_gap() : min_gap() + $urandom_range(0, 20));
    end
  endtask

  task automatic finish_test();
    wait_line_idle();
    repeat (400) @(posedge clk);
    foreach (expected[i]) begin
      if (!expected[i].may_drop) begin
        $error("frame %0d never arrived", expected[i].id);
        errors++;
      end
    end
    $display("frames received %0d, cut %0d, stamps checked %0d, worst timestamp error %0d count(s)",
             frames_received, frames_cut, stamps_checked, worst_ts_error);
    if (frames_received == 0) begin
      $error("no frame received");
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    else $error("%0d errors", errors);
    $finish;
  endtask

  task automatic start_up();
    word_ready = 1'b0;
    rxd = '0;
    rxc = '1;
    rx_dv = 1'b0;
    rx_er = 1'b0;
    repeat (5) @(posedge rx_clk);
    rst_n = 1'b1;
    rx_rst_n = 1'b1;
    repeat (20) @(posedge rx_clk);
  endtask

  // Tests
  task automatic test_traffic();
    send_random(150, 1'b0);
    send_random(60, 1'b1);
    // Both start lanes back to back with the shortest gap
    for (int i = 0; i < 20; i++) send(make_frame(64 + i, 1, 1, XGMII ? 4 * (i % 2) : 0), min_gap());
  endtask

  // DR-2: the read side is held off for a set number of core cycles from the
  // SFD of a 200-byte frame. A short hold must not cut the frame, a hold
  // longer than the frame cuts it after exactly DEPTH words, and the cut point
  // of a medium hold is reported.
  task automatic test_fifo_hold();
    int stalls[3];
    stalls = XGMII ? '{8, 1000, 40} : '{24, 3000, 300};
    ready_percent = 100;
    foreach (stalls[s]) begin
      rx_frame f;
      wait_line_idle();
      repeat (50) @(posedge rx_clk);
      f = make_frame(200, 1, 1, lane_pick());
      f.may_cut = s != 0;
      send(f, min_gap());
      // A following frame may meet the waiting trailer and be dropped whole
      for (int i = 0; i < 3; i++) begin
        rx_frame g = make_frame(80, 1, 1, lane_pick());
        g.may_drop = s != 0;
        send(g, min_gap());
      end
      last_cut_words = -1;
      while (f.stamp_edge < 0) @(posedge rx_clk);
      @(posedge clk);
      hold_cycles = stalls[s];
      wait_line_idle();
      repeat (stalls[s] + 50) @(posedge clk);
      $display("hold of %0d core cycles: %s", stalls[s],
               last_cut_words < 0 ? "frame not cut" : $sformatf
               ("frame cut after %0d words, trailer marked overflow", last_cut_words));
      if (s == 1 && last_cut_words != DEPTH) begin
        $error("long hold: frame cut after %0d words, FIFO holds %0d", last_cut_words, DEPTH);
        errors++;
      end
    end
    ready_percent = 60;
    send_random(20, 1'b1);
  endtask

  task automatic test_resets();
    for (int round = 0; round < 8; round++) begin
      rx_frame f;
      bit core = round % 2;
      wait_line_idle();
      repeat (30) @(posedge rx_clk);

      // A frame in progress when one side enters reset is lost whole
      f = make_frame(300, 1, 1, lane_pick());
      f.may_drop = 1;
      send(f, min_gap());
      while (f.stamp_edge < 0) @(posedge rx_clk);
      repeat ($urandom_range(2, 25)) @(posedge rx_clk);
      if (core) begin
        @(negedge clk);
        rst_n = 1'b0;
        repeat ($urandom_range(1, 30)) @(negedge clk);
      end else begin
        @(negedge rx_clk);
        rx_rst_n = 1'b0;
        repeat ($urandom_range(1, 6)) @(negedge rx_clk);
      end
      wait_line_idle();
      expected.delete();

      // Frame starting in the first cycle after the reset ends: received
      // whole or not at all. The one after it must arrive.
      begin
        rx_frame first = make_frame($urandom_range(64, 120), 1, 1, lane_pick());
        rx_frame later = make_frame($urandom_range(64, 120), 1, 1, lane_pick());
        first.may_drop = 1;
        if (core) begin
          @(negedge clk);
          rst_n = 1'b1;
        end else begin
          @(negedge rx_clk);
          rx_rst_n = 1'b1;
        end
        if (XGMII) send(first, 40);
        else send(first, 40);
        send(later, min_gap());
      end
    end
  endtask

  // Timestamp sweep. Every stamp must be exactly the count that the first synchronizer flop
  // took two receive edges before the edge that samples the first destination address byte
  // (the SFD on GMII). The core and receive edges never coincide in this testbench, so no
  // neighbouring count is allowed. Each probe frame follows a frame whose length is picked so
  // that exactly `gap` idle characters (the terminate not counted) lie between the two, and
  // the phase of the receive clock against the core clock moves by 266 ps every word.
  task automatic send_after_gap(input rx_frame probe, input int gap);
    rx_frame earlier;
    int length = $urandom_range(64, 200);
    int earlier_lane = lane_pick();
    if (XGMII) length += (probe.start_lane - earlier_lane - 9 - length - gap) & 7;
    earlier = make_frame(length, $urandom_range(0, 1), 1, earlier_lane);
    earlier.may_cut = probe.may_cut;
    earlier.may_drop = probe.may_drop;
    send(earlier, gap);
    probe.idle_before = gap;
    send(probe, XGMII ? 0 : min_gap());
  endtask

  task automatic test_stamps();
    exact_stamps = 1'b1;
    for (int round = 0; round < 6; round++) begin
      wait_line_idle();
      ready_percent = (round % 3 == 2) ? 40 : 100;
      for (int gap = XGMII ? 0 : min_gap(); gap <= 40; gap++) begin
        for (int lane = 0; lane < 8; lane += 4) begin
          rx_frame probe;
          if (!XGMII && lane != 0) continue;
          probe = make_frame($urandom_range(64, 110), 1, 1, lane);
          // A slow core backs the FIFO up, which may cut or drop frames whole
          probe.may_cut = ready_percent < 100;
          probe.may_drop = ready_percent < 100;
          send_after_gap(probe, gap);
        end
      end
      // Idle words between rounds move the word boundary against the core clock
      send(make_frame(64, 0, 1, lane_pick()), min_gap() + $urandom_range(0, 40));
    end
  endtask

  initial begin
    string name;
    if (!$value$plusargs("test=%s", name)) name = "traffic";
    start_up();
    case (name)
      "traffic": test_traffic();
      "fifo_hold": test_fifo_hold();
      "resets": test_resets();
      "stamps": test_stamps();
      default: $fatal(1, "unknown test %s", name);
    endcase
    finish_test();
  end

endmodule
