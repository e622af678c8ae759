// Time I/O unit test against an exact model of the domain clocks
`timescale 1ps / 1ps
module tb_tio #(
    parameter bit SMALL = 1'b0
);
  import wc_pkg::*;
  import wc_tio_pkg::*;

  localparam wc_cfg_t CFG = SMALL ? WC_CFG_SMALL : WC_CFG_PRODUCT;
  localparam int unsigned ND = CFG.num_domains;
  localparam int unsigned DEPTH = CFG.event_fifo_depth;
  localparam int unsigned CLK_PS = 2222;
  localparam logic [INCREMENT_W-1:0] INCREMENT = 24'h238E4;

  typedef logic signed [127:0] big_t;

  // Scaled nanoseconds (ns x 2^16), and the model's fine unit (x 2^41 more)
  localparam big_t SECOND_UNITS = 128'sd65_536_000_000_000;
  localparam big_t NS_UNITS = 128'sd65536;
  localparam big_t FINE = 128'sd1 << 41;
  localparam big_t EDGE_EPS = (NS_UNITS / 50) * FINE;
  localparam int unsigned GUARD_CYCLES = 6000;
  localparam big_t LOOSE_FALL_UNITS = 128'sd60 * NS_UNITS * FINE;
  localparam big_t RISE_UNITS = 128'sd2300 * NS_UNITS * FINE / 1000;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #(CLK_PS / 2) clk = ~clk;

  initial #100 rst_n = 1'b0;

  // Register image
  wc_regs_t regs;

  // LocalClock
  logic load_valid;
  wc_time_t load_time;
  wc_time_t now;
  logic [COUNT_W-1:0] count;
  logic [COUNT_W-1:0] count_gray;

  wc_lclk #(
      .CFG(CFG)
  ) u_lclk (
      .clk       (clk),
      .rst_n     (rst_n),
      .regs      (regs),
      .load_valid(load_valid),
      .load_time (load_time),
      .now       (now),
      .count     (count),
      .count_gray(count_gray)
  );

  // ALU with a load on the four higher-priority channels
  logic [NUM_ALU_CLIENTS-1:0] alu_req_valid;
  wc_alu_req_t [NUM_ALU_CLIENTS-1:0] alu_req;
  logic [NUM_ALU_CLIENTS-1:0] alu_req_ready;
  logic [NUM_ALU_CLIENTS-1:0] alu_rsp_valid;
  wc_alu_rsp_t [NUM_ALU_CLIENTS-1:0] alu_rsp;

  wc_alu #(
      .CFG(CFG)
  ) u_alu (
      .clk      (clk),
      .rst_n    (rst_n),
      .regs     (regs),
      .now      (now),
      .count    (count),
      .req_valid(alu_req_valid),
      .req      (alu_req),
      .req_ready(alu_req_ready),
      .rsp_valid(alu_rsp_valid),
      .rsp      (alu_rsp)
  );

  int unsigned load_percent = 0;

  for (genvar c = 0; c < int'(ALU_CLIENT_TIO); c++) begin : g_load
    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        alu_req_valid[c] <= 1'b0;
        alu_req[c] <= '0;
      end else if (!alu_req_valid[c] || alu_req_ready[c]) begin
        alu_req_valid[c] <= ($urandom % 100) < load_percent;
        alu_req[c].op <= ($urandom % 20 == 0) ? ALU_DIV : (($urandom % 2) ? ALU_MUL : ALU_ADD);
        alu_req[c].a <= {$urandom, $urandom, $urandom};
        alu_req[c].b <= {32'h0, $urandom | 32'h1, $urandom};
        alu_req[c].shift <= 7'($urandom % 64);
        alu_req[c].tag <= 8'(c);
      end
    end
  end

  // Domain clocks
  typedef struct {
    wc_time_t local_time;
    wc_time_t domain_time;
    int rate;
  } anchor_m;

  anchor_m model_anchor[ND];
  anchor_m previous_anchor[ND];
  logic model_valid[ND];
  wc_vclk_anchor_t anchor[ND];
  logic anchor_valid[ND];
  logic anchor_changed[ND];
  logic locked[ND];
  logic gm_self[ND];
  wc_time_t bus_time;
  logic bus_valid;

  // Pins, window and events
  logic event_in[NUM_PINS];
  logic pps_out[ND];
  logic [1:0] trigger_out[ND];
  logic [47:0] time_seconds;
  logic [29:0] time_nanoseconds;
  logic time_valid;
  logic ureg_valid;
  wc_ureg_req_t ureg;
  logic ureg_ready;
  logic ureg_rsp_valid;
  wc_ureg_rsp_t ureg_rsp;
  logic cnt_valid;
  wc_cnt_evt_t cnt;
  logic cnt_ready;
  logic [NUM_IRQ-1:0] irq_set;

  wc_tio #(
      .CFG(CFG)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .regs            (regs),
      .now             (now),
      .event_in        (event_in),
      .anchor          (anchor),
      .anchor_valid    (anchor_valid),
      .anchor_changed  (anchor_changed),
      .bus_time        (bus_time),
      .bus_valid       (bus_valid),
      .locked          (locked),
      .gm_self         (gm_self),
      .alu_req_valid   (alu_req_valid[ALU_CLIENT_TIO]),
      .alu_req         (alu_req[ALU_CLIENT_TIO]),
      .alu_req_ready   (alu_req_ready[ALU_CLIENT_TIO]),
      .alu_rsp_valid   (alu_rsp_valid[ALU_CLIENT_TIO]),
      .alu_rsp         (alu_rsp[ALU_CLIENT_TIO]),
      .pps_out         (pps_out),
      .trigger_out     (trigger_out),
      .time_seconds    (time_seconds),
      .time_nanoseconds(time_nanoseconds),
      .time_valid      (time_valid),
      .ureg_valid      (ureg_valid),
      .ureg            (ureg),
      .ureg_ready      (ureg_ready),
      .ureg_rsp_valid  (ureg_rsp_valid),
      .ureg_rsp        (ureg_rsp),
      .cnt_valid       (cnt_valid),
      .cnt             (cnt),
      .cnt_ready       (cnt_ready),
      .irq_set         (irq_set)
  );

  // Event FIFO conservation, as in the proof, with a random watched entry
  logic watch_arm;
  always @(posedge clk) watch_arm <= ($urandom % 50) == 0;

  fv_tio_fifo_sva #(
      .DEPTH(DEPTH)
  ) u_fifo_checks (
      .clk      (clk),
      .rst_n    (rst_n),
      .watch    (watch_arm),
      .in_valid (dut.u_fifo.in_valid),
      .in_data  (dut.u_fifo.in_data),
      .in_ready (dut.u_fifo.in_ready),
      .dropped  (dut.u_fifo.dropped),
      .pop      (dut.u_fifo.pop),
      .count    (dut.u_fifo.count),
      .read_data(dut.u_ram.rdata)
  );

  int errors = 0;
  longint unsigned cycle = 0;

  // Exact arithmetic
  function automatic big_t units_of(input wc_time_t value);
    return big_t'(value.sec) * SECOND_UNITS + big_t'(value.ns) * NS_UNITS + big_t'(value.frac);
  endfunction

  function automatic wc_time_t time_of(input big_t scaled);
    wc_time_t value;
    big_t rest;
    value.sec = 48'(scaled / SECOND_UNITS);
    rest = scaled - big_t'(value.sec) * SECOND_UNITS;
    value.ns = 30'(rest / NS_UNITS);
    value.frac = 16'(rest - big_t'(value.ns) * NS_UNITS);
    return value;
  endfunction

  // Domain time at LocalClock t in fine units
  function automatic big_t domain_fine(input anchor_m a, input wc_time_t t);
    return units_of(a.domain_time) * FINE +
        (units_of(t) - units_of(a.local_time)) * (FINE + big_t'(a.rate));
  endfunction

  function automatic big_t floor_div(input big_t value, input big_t divisor);
    big_t quotient;
    quotient = value / divisor;
    if (value < 0 && quotient * divisor != value) quotient = quotient - 1;
    return quotient;
  endfunction

  // Output settings as the model keeps them
  typedef struct {
    bit enable;
    big_t start;
    longint unsigned period;
    longint unsigned width;
    bit start_ns_ok;
  } out_m;

  out_m setting[ND][OUTPUTS];

  function automatic bit settings_valid(input int d, input int j);
    out_m s;
    s = setting[d][j];
    if (j == 0) return s.width >= 1 && s.width < 1_000_000_000;
    return s.width >= 1 && s.width < s.period && s.start_ns_ok;
  endfunction

  // Expected level, and whether the domain time is within the tolerance of
  // an edge, for output j of domain d under anchor a at LocalClock t
  function automatic void expect_level(input int d, input int j, input anchor_m a,
                                       input wc_time_t t, output bit level, output bit near,
                                       output bit loose, output bit rise_exact, output big_t index);
    big_t fine, start, period, width, offset, phase;
    out_m s;
    s = setting[d][j];
    fine = domain_fine(a, t);
    start = (j == 0) ? 0 : s.start * FINE;
    period = (j == 0) ? 1_000_000_000 * NS_UNITS * FINE : big_t'(s.period) * NS_UNITS * FINE;
    width = big_t'(s.width) * NS_UNITS * FINE;
    offset = fine - start;
    level = 1'b0;
    near = 1'b0;
    loose = 1'b0;
    rise_exact = 1'b0;
    index = -1;
    if (offset < -EDGE_EPS) return;
    if (offset < EDGE_EPS) begin
      near = 1'b1;
      return;
    end
    index = floor_div(offset, period);
    phase = offset - index * period;
    level = phase < width;
    loose = phase < width + LOOSE_FALL_UNITS;
    rise_exact = phase < RISE_UNITS;
    near = phase < EDGE_EPS || period - phase < EDGE_EPS ||
        (phase - width < EDGE_EPS && width - phase < EDGE_EPS);
  endfunction

  // Per-output checking state
  longint unsigned guard_until[ND];
  longint unsigned dual_until[ND];
  bit resync[ND][OUTPUTS];
  bit resync_low_seen[ND][OUTPUTS];
  bit model_last[ND][OUTPUTS];
  bit last_got[ND][OUTPUTS];
  big_t model_index[ND][OUTPUTS];
  int credit[ND][OUTPUTS];
  int late_rises = 0;
  bit late_ok = 1'b0;
  int checked_rises[ND][OUTPUTS];
  int checked_cycles = 0;
  bit checking = 1'b0;

  function automatic bit dut_level(input int d, input int j);
    return (j == 0) ? pps_out[d] : trigger_out[d][j-1];
  endfunction

  // A change of anchor, step or setting: old times may stand for a while
  task automatic disturb(input int d, input bit step);
    if (step) begin
      guard_until[d] = cycle + GUARD_CYCLES;
      for (int j = 0; j < OUTPUTS; j++) credit[d][j]++;
      for (int j = 0; j < OUTPUTS; j++) begin
        resync[d][j] = 1'b1;
        resync_low_seen[d][j] = 1'b0;
      end
    end else begin
      dual_until[d] = cycle + GUARD_CYCLES + 25_000;
    end
  endtask

  // Level check, every cycle after the outputs have settled
  always @(negedge clk) begin
    if (checking && rst_n) begin
      for (int d = 0; d < ND; d++) begin
        for (int j = 0; j < OUTPUTS; j++) begin
          bit level, near, loose, rise_exact, level_old, near_old, loose_old, exact_old;
          bit run, got, ok;
          big_t index, index_old;
          run = setting[d][j].enable && model_valid[d] && settings_valid(d, j);
          expect_level(d, j, model_anchor[d], now, level, near, loose, rise_exact, index);
          if (!run) begin
            level = 1'b0;
            near  = 1'b0;
            loose = 1'b0;
          end
          got = dut_level(d, j);
          if (level && !model_last[d][j]) begin
            if (resync[d][j] && cycle >= guard_until[d] && resync_low_seen[d][j]) begin
              resync[d][j] = 1'b0;
            end
          end
          if (resync[d][j] && cycle >= guard_until[d] && !got) resync_low_seen[d][j] = 1'b1;
          model_last[d][j] = level;
          ok = got == level || near;
          if (!ok && cycle < dual_until[d] && run) begin
            expect_level(d, j, previous_anchor[d], now, level_old, near_old, loose_old, exact_old,
                         index_old);
            ok = got == level_old || near_old;
          end
          if (!ok && got && loose && setting[d][j].width < 100) ok = 1'b1;
          if (cycle < guard_until[d] || resync[d][j]) ok = 1'b1;

          // Every rising edge answers an edge of the model, also while the
          // level check pauses. A change may leave one edge of the old times.
          // Under overload edges may come late or be skipped, never early.
          if (late_ok) ok = 1'b1;
          if (!run) credit[d][j] = 0;
          else if (index >= 0 && model_index[d][j] > -2 && index != model_index[d][j]) begin
            credit[d][j]++;
          end
          if (got && !last_got[d][j]) begin
            bit edge_near;
            edge_near = near;
            if (cycle < dual_until[d]) begin
              expect_level(d, j, previous_anchor[d], now, level_old, near_old, loose_old, exact_old,
                           index_old);
              edge_near = edge_near || near_old;
            end
            if (credit[d][j] > 0 || edge_near) begin
              credit[d][j]--;
              late_rises++;
            end else begin
              $error("domain %0d output %0d: rising edge with no edge due, now %0d.%09d", d, j,
                     now.sec, now.ns);
              errors++;
            end
          end
          model_index[d][j] = run ? index : -2;

          if (!ok) begin
            $error("domain %0d output %0d: level %0b, expected %0b at now %0d.%09d", d, j, got,
                   level, now.sec, now.ns);
            errors++;
          end else if (got && !last_got[d][j] && !near && cycle >= guard_until[d] &&
                       !resync[d][j] && rise_exact) begin
            checked_rises[d][j]++;
          end
          last_got[d][j] = got;
          if (cycle >= guard_until[d] && !resync[d][j]) checked_cycles++;
        end
      end
    end
  end

  // Time bus. The bus is combinational and the tasks change its inputs at the falling edge,
  // so it is checked at the rising edge, where the inputs have been steady for half a cycle.
  always @(posedge clk) begin
    if (rst_n && checking) begin
      int sel;
      bit expected;
      sel = regs.time_bus_domain;
      expected = bus_valid && sel < ND && anchor_valid[sel] && (locked[sel] || gm_self[sel]);
      if (time_seconds !== bus_time.sec || time_nanoseconds !== bus_time.ns ||
          time_valid !== expected) begin
        $error("time bus %0d.%0d valid %0b, expected %0d.%0d valid %0b", time_seconds,
               time_nanoseconds, time_valid, bus_time.sec, bus_time.ns, expected);
        errors++;
      end
    end
  end

  // Running copy of the selected domain, as the domain clocks would give it
  always @(posedge clk) begin
    int sel;
    cycle <= cycle + 1;
    sel = regs.time_bus_domain;
    if (sel < ND && model_valid[sel]) begin
      bus_time  <= time_of(domain_fine(model_anchor[sel], now) / FINE);
      bus_valid <= 1'b1;
    end else begin
      bus_valid <= 1'b0;
    end
  end

  // Anchor updates from the domain clocks
  task automatic apply_anchor(input int d, input anchor_m a, input bit step);
    @(negedge clk);
    previous_anchor[d] = model_anchor[d];
    model_anchor[d] = a;
    anchor[d] = '{local_time: a.local_time, domain_time: a.domain_time, rate: a.rate};
    anchor_changed[d] = model_valid[d];
    if (!model_valid[d]) previous_anchor[d] = a;
    anchor_valid[d] = 1'b1;
    model_valid[d]  = 1'b1;
    disturb(d, step);
    @(negedge clk);
    anchor_changed[d] = 1'b0;
  endtask

  // Servo update: continuous domain time, new rate, anchored at now
  task automatic servo_update(input int d, input int rate_delta);
    anchor_m a;
    a.local_time = now;
    a.domain_time = time_of(domain_fine(model_anchor[d], now) / FINE);
    a.rate = model_anchor[d].rate + rate_delta;
    apply_anchor(d, a, 1'b0);
  endtask

  task automatic step_clock(input int d, input longint step_ns);
    anchor_m a;
    a.local_time = now;
    a.domain_time = time_of(domain_fine(model_anchor[d], now) / FINE + big_t'(step_ns) * NS_UNITS);
    a.rate = model_anchor[d].rate;
    apply_anchor(d, a, 1'b1);
  endtask

  task automatic invalidate(input int d);
    @(negedge clk);
    anchor_valid[d] = 1'b0;
    model_valid[d]  = 1'b0;
    disturb(d, 1'b1);
  endtask

  // A domain whose whole second falls lead_ns after now
  task automatic place_second(input int d, input longint lead_ns, input int rate,
                              input longint age_ns);
    anchor_m a;
    big_t target, edge_units, domain_units;
    target = units_of(now) + big_t'(lead_ns) * NS_UNITS;
    a.local_time = time_of(units_of(now) - big_t'(age_ns) * NS_UNITS);
    a.rate = rate;
    edge_units = big_t'(1_700_000_000 + 1000 * d) * SECOND_UNITS;
    domain_units = edge_units - ((target - units_of(a.local_time)) * (FINE + big_t'(rate))) / FINE;
    a.domain_time = time_of(domain_units);
    apply_anchor(d, a, 1'b1);
  endtask

  // Register window
  bit window_busy = 1'b0;

  task automatic window(input bit write, input logic [7:0] addr, input logic [31:0] data,
                        output logic [31:0] rdata);
    while (window_busy) @(negedge clk);
    window_busy = 1'b1;
    @(negedge clk);
    ureg_valid = 1'b1;
    ureg = '{write: write, addr: addr, wdata: data};
    do @(posedge clk); while (!ureg_ready);
    @(negedge clk);
    ureg_valid = 1'b0;
    ureg = '{write: 1'b0, addr: 8'hFF, wdata: '0};
    if (!write) begin
      if (!ureg_rsp_valid) begin
        $error("no read response for 0x%02h", addr);
        errors++;
      end
      rdata = ureg_rsp.rdata;
    end else begin
      rdata = '0;
      if (ureg_rsp_valid) begin
        $error("response to a write");
        errors++;
      end
    end
    window_busy = 1'b0;
  endtask

  task automatic write_reg(input logic [7:0] addr, input logic [31:0] data);
    logic [31:0] unused_data;
    window(1'b1, addr, data, unused_data);
  endtask

  task automatic read_reg(input logic [7:0] addr, output logic [31:0] data);
    window(1'b0, addr, '0, data);
  endtask

  // Reads EVT_NS in back-to-back cycles, popping an entry each time
  task automatic burst_pop(input int reads, output logic [31:0] words[$]);
    int accepted;
    while (window_busy) @(negedge clk);
    window_busy = 1'b1;
    words.delete();
    accepted = 0;
    @(negedge clk);
    ureg_valid = 1'b1;
    ureg = '{write: 1'b0, addr: R_EVT_NS, wdata: '0};
    while (accepted < reads) begin
      @(posedge clk);
      if (ureg_ready) accepted++;
      @(negedge clk);
      if (accepted == reads) ureg_valid = 1'b0;
      if (ureg_rsp_valid) words.push_back(ureg_rsp.rdata);
    end
    @(negedge clk);
    if (ureg_rsp_valid) words.push_back(ureg_rsp.rdata);
    window_busy = 1'b0;
  endtask

  function automatic logic [7:0] trig_reg(input int d, input int i, input int field);
    return 8'(16 * d + 2 + 5 * i + field);
  endfunction

  task automatic set_output(input int d, input int j, input big_t start_ns, input longint period,
                            input longint width);
    big_t start_sec, start_rest;
    start_sec  = start_ns / 1_000_000_000;
    start_rest = start_ns - start_sec * 1_000_000_000;
    if (j == 0) begin
      write_reg(8'(16 * d + 1), 32'(width));
    end else begin
      write_reg(trig_reg(d, j - 1, 0), start_sec[31:0]);
      write_reg(trig_reg(d, j - 1, 1), 32'(start_sec[47:32]));
      write_reg(trig_reg(d, j - 1, 2), start_rest[31:0]);
      write_reg(trig_reg(d, j - 1, 3), 32'(period));
      write_reg(trig_reg(d, j - 1, 4), 32'(width));
      setting[d][j].start = start_sec * SECOND_UNITS + start_rest * NS_UNITS;
      setting[d][j].period = longint'(period) & 64'h3FFF_FFFF;
      setting[d][j].start_ns_ok = start_rest < 1_000_000_000;
    end
    setting[d][j].width = longint'(width) & 64'h3FFF_FFFF;
    disturb(d, 1'b1);
  endtask

  task automatic set_enable(input int d, input logic [2:0] bits);
    write_reg(8'(16 * d), 32'(bits));
    for (int j = 0; j < OUTPUTS; j++) setting[d][j].enable = bits[j];
    disturb(d, 1'b1);
  endtask

  // Domain time of the next output boundary of a trigger, in ns
  function automatic big_t domain_ns(input int d);
    return domain_fine(model_anchor[d], now) / FINE / NS_UNITS;
  endfunction

  // Events: expected records in pin order
  typedef struct {
    longint unsigned cycle;
    int pin;
    big_t fine_now;
    big_t fine_alt;
  } expected_event_t;

  expected_event_t expected_events[$];
  logic [NUM_PINS-1:0] pin_sampled;
  logic [NUM_PINS-1:0] event_mask = '0;
  bit capture_open = 1'b0;

  typedef struct {
    longint unsigned cycle;
    int pin;
    int sel;
  } capture_m;

  capture_m captures[$];

  always @(posedge clk) begin
    logic [NUM_PINS-1:0] pins_now;
    for (int i = 0; i < NUM_PINS; i++) pins_now[i] = event_in[i];
    if (rst_n && capture_open) begin
      for (int i = 0; i < NUM_PINS; i++) begin
        if (pins_now[i] && !pin_sampled[i] && event_mask[i]) begin
          captures.push_back('{cycle: cycle, pin: i, sel: regs.time_bus_domain});
        end
      end
    end
    pin_sampled <= pins_now;
  end

  // now has taken the value of the sampling edge by the next falling edge
  always @(negedge clk) begin
    while (captures.size() > 0) begin
      capture_m taken;
      expected_event_t record;
      taken = captures.pop_front();
      record.cycle = taken.cycle;
      record.pin = taken.pin;
      record.fine_now = taken.sel < ND && model_valid[taken.sel] ?
          domain_fine(model_anchor[taken.sel], now) : -1;
      record.fine_alt = record.fine_now;
      expected_events.push_back(record);
    end
  end

  // A later anchor change of the selected domain may be the one used
  always @(negedge clk) begin
    int sel;
    sel = regs.time_bus_domain;
    if (sel < ND && anchor_changed[sel]) begin
      foreach (expected_events[k]) begin
        if (expected_events[k].cycle + 20_000 > cycle) begin
          expected_events[k].fine_alt =
              domain_fine(model_anchor[sel], time_of(domain_time_inverse(expected_events[k])));
        end
      end
    end
  end

  // LocalClock of an expected event, from its cycle
  function automatic big_t domain_time_inverse(input expected_event_t record);
    return units_of(now) - big_t'(cycle - record.cycle) * big_t'(INCREMENT);
  endfunction

  task automatic pulse_pin(input int pin, input int high_ps);
    event_in[pin] = 1'b1;
    #(high_ps);
    event_in[pin] = 1'b0;
  endtask

  int events_read = 0;
  int events_skipped = 0;

  // Reads one entry and matches it against the expected sequence
  task automatic read_event(output bit got);
    logic [31:0] seconds, nanoseconds, status;
    read_reg(R_EVT_STATUS, status);
    got = !status[9];
    if (!got) return;
    read_reg(R_EVT_SEC, seconds);
    read_reg(R_EVT_NS, nanoseconds);
    match_event(seconds, nanoseconds);
  endtask

  string skipped_log[$];

  task automatic match_event(input logic [31:0] seconds, input logic [31:0] nanoseconds,
                             input bit any_second = 1'b0);
    bit found = 1'b0;
    skipped_log.delete();
    while (expected_events.size() > 0 && !found) begin
      expected_event_t record;
      record = expected_events.pop_front();
      if (record.pin == int'(nanoseconds[31:30]) && record.fine_now >= 0 && (time_matches(
              record.fine_now, seconds, nanoseconds[29:0], any_second
          ) || time_matches(
              record.fine_alt, seconds, nanoseconds[29:0], any_second
          ))) begin
        found = 1'b1;
      end else begin
        events_skipped++;
        skipped_log.push_back($sformatf(
                              "pin %0d cycle %0d at %0d ns (alt %0d)",
                              record.pin,
                              record.cycle,
                              record.fine_now / FINE / NS_UNITS,
                              record.fine_alt / FINE / NS_UNITS
                              ));
      end
    end
    if (!found) begin
      $error("event pin %0d at %0d.%09d matches no expected event", nanoseconds[31:30], seconds,
             nanoseconds[29:0]);
      foreach (skipped_log[k]) $display("  skipped: %s", skipped_log[k]);
      errors++;
    end
    events_read++;
  endtask

  function automatic bit time_matches(input big_t fine, input logic [31:0] seconds,
                                      input logic [29:0] nanoseconds, input bit any_second);
    for (int side = -1; side <= 1; side++) begin
      big_t scaled, whole_ns;
      scaled   = fine / FINE + big_t'(side * 256);
      whole_ns = scaled / NS_UNITS;
      if ((any_second || 32'(whole_ns / 1_000_000_000) == seconds) &&
          30'(whole_ns - (whole_ns / 1_000_000_000) * 1_000_000_000) == nanoseconds) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Counter events and interrupts
  int cnt_taken = 0;
  int irq_overflow = 0;
  int irq_event = 0;
  int cnt_ready_percent = 100;

  always @(posedge clk) begin
    if (rst_n) begin
      if (cnt_valid && cnt_ready) begin
        cnt_taken++;
        if (cnt.reason != RSN_EVENT_OVERFLOW || cnt.kind != CNT_DISCARD) begin
          $error("counter event %p", cnt);
          errors++;
        end
      end
      if (irq_set[IRQ_EVENT_OVERFLOW]) irq_overflow++;
      if (irq_set[IRQ_EVENT]) irq_event++;
      if ((irq_set & ~((1 << IRQ_EVENT_OVERFLOW) | (1 << IRQ_EVENT))) != '0) begin
        $error("interrupt %b", irq_set);
        errors++;
      end
    end
    cnt_ready <= ($urandom % 100) < cnt_ready_percent;
  end

  // Watchdog in cycles
  longint unsigned watchdog_limit = 4_000_000;
  always @(posedge clk) begin
    if (cycle > watchdog_limit) $fatal(1, "watchdog at cycle %0d", cycle);
  end

  task automatic run(input int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic run_ns(input longint ns);
    run(int'(ns * 1000 / CLK_PS) + 1);
  endtask

  // Reset and bring-up
  task automatic start_up(input bit first_access);
    logic [31:0] value;
    regs = '0;
    regs.lclk_increment = INCREMENT;
    regs.time_bus_domain = '0;
    load_valid = 1'b0;
    load_time = '0;
    ureg_valid = 1'b0;
    ureg = '{write: 1'b0, addr: 8'hFF, wdata: '0};
    for (int i = 0; i < NUM_PINS; i++) event_in[i] = 1'b0;
    for (int d = 0; d < ND; d++) begin
      anchor[d] = '0;
      anchor_valid[d] = 1'b0;
      anchor_changed[d] = 1'b0;
      model_valid[d] = 1'b0;
      locked[d] = 1'b0;
      gm_self[d] = 1'b0;
      guard_until[d] = 0;
      dual_until[d] = 0;
      for (int j = 0; j < OUTPUTS; j++) begin
        setting[d][j] = '{enable: 1'b0, start: 0, period: 0, width: 0, start_ns_ok: 1'b1};
        resync[d][j] = 1'b0;
        model_last[d][j] = 1'b0;
        model_index[d][j] = -2;
        credit[d][j] = 0;
      end
    end
    event_mask = '0;
    expected_events.delete();
    bus_time = '0;
    bus_valid = 1'b0;
    rst_n = 1'b0;
    run(5);
    if (first_access) begin
      // Offered before the reset ends, so taken in the first cycle that can
      @(negedge clk);
      ureg_valid = 1'b1;
      ureg = '{write: 1'b0, addr: 8'h01, wdata: '0};
      rst_n = 1'b1;
      do @(posedge clk); while (!ureg_ready);
      @(negedge clk);
      ureg_valid = 1'b0;
      if (!ureg_rsp_valid || ureg_rsp.rdata !== '0) begin
        $error("first access after reset: valid %0b data %h", ureg_rsp_valid, ureg_rsp.rdata);
        errors++;
      end
    end else begin
      rst_n = 1'b1;
    end
    @(negedge clk);
    load_valid = 1'b1;
    load_time = '{
        sec: 48'd100 + 48'($urandom % 50),
        ns: 30'($urandom % 1_000_000_000),
        frac: 16'($urandom)
    };
    @(negedge clk);
    load_valid = 1'b0;
    run(4);
    read_reg(R_EVT_STATUS, value);
    if (value !== 32'h200) begin
      $error("EVT_STATUS after reset %h", value);
      errors++;
    end
    checking = 1'b1;
  endtask

  // Domains with PPS and both triggers running
  task automatic program_domain(input int d, input longint lead_ns, input int rate,
                                input longint age_ns);
    big_t now_ns;
    place_second(d, lead_ns, rate, age_ns);
    now_ns = domain_ns(d);
    set_output(d, 0, 0, 0, 5_000 + 1000 * d);
    set_output(d, 1, now_ns - 3_000_000 - ($urandom % 1000), 20_000 + 7_000 * d + $urandom % 5000,
               2_000 + $urandom % 5000);
    set_output(d, 2, now_ns + 40_000 + ($urandom % 1000), 30_000 + 3_000 * d + $urandom % 5000,
               10_000 + $urandom % 5000);
    set_enable(d, 3'b111);
  endtask

  function automatic int random_rate();
    return int'($urandom % 1_800_000_000) - 900_000_000;
  endfunction

  // Drains the FIFO and checks every event and drop was accounted for
  task automatic drain_events(input int expected_drops);
    bit got;
    logic [31:0] dropped;
    run(3000);
    do read_event(got); while (got);
    events_skipped += expected_events.size();
    expected_events.delete();
    read_reg(R_EVT_DROPPED, dropped);
    if (expected_drops >= 0 && int'(dropped) != expected_drops) begin
      $error("EVT_DROPPED %0d, expected %0d", dropped, expected_drops);
      errors++;
    end
    if (int'(dropped) != events_skipped) begin
      $error("%0d events missing from the FIFO, %0d counted as dropped", events_skipped, dropped);
      errors++;
    end
    run(100);
    if (cnt_taken != events_skipped || irq_overflow == 0 && events_skipped != 0) begin
      $error("drops %0d, counter events %0d, overflow interrupts %0d", events_skipped, cnt_taken,
             irq_overflow);
      errors++;
    end
  endtask

  // Random events on all pins, spaced by at least gap_ps
  task automatic random_events(input int count, input int gap_ps, input bit together);
    for (int k = 0; k < count; k++) begin
      #(gap_ps + $urandom % gap_ps);
      if (together) begin
        logic [NUM_PINS-1:0] mask;
        mask = NUM_PINS'($urandom) | NUM_PINS'(1 << ($urandom % NUM_PINS));
        for (int i = 0; i < NUM_PINS; i++) if (mask[i]) event_in[i] = 1'b1;
        #(4 * CLK_PS + $urandom % 3000);
        for (int i = 0; i < NUM_PINS; i++) event_in[i] = 1'b0;
      end else begin
        pulse_pin($urandom % NUM_PINS, 4 * CLK_PS + $urandom % 5000);
      end
    end
  endtask

  function automatic void require_rises(input int minimum, input logic [2:0] outputs);
    for (int d = 0; d < ND; d++) begin
      for (int j = 0; j < OUTPUTS; j++) begin
        if (outputs[j] && checked_rises[d][j] < minimum) begin
          $error("domain %0d output %0d: %0d rising edges checked, need %0d", d, j,
                 checked_rises[d][j], minimum);
          errors++;
        end
      end
    end
  endfunction

  // Setting writes swept over the recompute after a falling edge. The sweep
  // drives trigger 0 of domain 0 alone, with rate 0, and keeps its own model
  // of the schedule, which changes to the written one at the write.
  localparam big_t SWEEP_EPS = NS_UNITS / 50;
  localparam big_t SWEEP_WIDTH = 500;
  localparam int unsigned RECOMPUTE_CYCLES = 700;
  // The recompute that a write queues may wait for the one of the fall to end
  // and takes as long again, 700 cycles at most each, so the new edge comes
  // 3.3 us (1,485 cycles) after the fall
  localparam big_t SWEEP_GAP = 3300;

  bit sweep_on = 1'b0;
  big_t sweep_start;
  big_t sweep_period;
  big_t sweep_edge;
  bit sweep_last_got = 1'b0;
  bit sweep_last_level = 1'b0;
  int sweep_rises = 0;
  int sweep_mismatches = 0;
  longint unsigned tio_alu_last = 0;
  longint unsigned write_cycle = 0;

  always @(posedge clk) begin
    if (alu_req_valid[ALU_CLIENT_TIO] || alu_rsp_valid[ALU_CLIENT_TIO]) tio_alu_last <= cycle;
    if (ureg_valid && ureg_ready && ureg.write) write_cycle <= cycle;
  end

  // Domain time of the current cycle in scaled ns, exact at rate 0
  function automatic big_t sweep_units();
    return domain_fine(model_anchor[0], now) / FINE;
  endfunction

  // Whether a cycle's domain time comes within twice the tolerance of ns
  function automatic bit sweep_near(input big_t ns);
    big_t rest;
    rest = ns * NS_UNITS - sweep_units();
    rest = rest - floor_div(rest, big_t'(INCREMENT)) * big_t'(INCREMENT);
    return rest < 2 * SWEEP_EPS || big_t'(INCREMENT) - rest < 2 * SWEEP_EPS;
  endfunction

  // First cycle whose domain time is at or after ns
  function automatic longint unsigned sweep_cycle_of(input big_t ns);
    big_t ahead;
    ahead = ns * NS_UNITS - sweep_units();
    if (ahead <= 0) return cycle;
    return cycle + longint'((ahead + big_t'(INCREMENT) - 1) / big_t'(INCREMENT));
  endfunction

  // Level check of the swept output from its next expected edge on
  always @(negedge clk) begin
    if (sweep_on && rst_n) begin
      big_t domain_now, offset, phase;
      bit level, near, got;
      domain_now = sweep_units();
      offset = domain_now - sweep_edge * NS_UNITS;
      level = 1'b0;
      near = offset > -SWEEP_EPS && offset < SWEEP_EPS;
      if (offset >= 0) begin
        phase = offset - floor_div(offset, sweep_period * NS_UNITS) * sweep_period * NS_UNITS;
        level = phase < SWEEP_WIDTH * NS_UNITS;
        near = near || phase < SWEEP_EPS || sweep_period * NS_UNITS - phase < SWEEP_EPS ||
            (phase - SWEEP_WIDTH * NS_UNITS < SWEEP_EPS &&
             SWEEP_WIDTH * NS_UNITS - phase < SWEEP_EPS);
      end
      got = trigger_out[0][0];
      if (got != level && !near) begin
        if (sweep_mismatches < 10) begin
          $error("sweep: trigger level %0b, expected %0b at domain %0d ns (next edge %0d)", got,
                 level, domain_now / NS_UNITS, sweep_edge);
        end
        sweep_mismatches++;
        errors++;
      end
      if (got && !sweep_last_got && level && !sweep_last_level && !near) sweep_rises++;
      sweep_last_got   = got;
      sweep_last_level = level;
    end
  end

  // Writes the start or the period offset cycles after the fall of the next
  // edge, with a new schedule whose first edge comes SWEEP_GAP after that fall
  task automatic sweep_write(input bit period_write, input int offset);
    big_t fall, next_edge, next_start, next_period, index, start_sec;
    longint unsigned fall_cycle, target_cycle;
    logic [ 7:0] addr;
    logic [31:0] value;
    fall = sweep_edge + SWEEP_WIDTH;
    fall_cycle = sweep_cycle_of(fall);
    next_start = sweep_start;
    next_period = sweep_period;
    if (!period_write) begin
      next_edge = fall + SWEEP_GAP;
      while (sweep_near(next_edge) || sweep_near(next_edge + SWEEP_WIDTH)) next_edge++;
      next_start = sweep_start + next_edge - sweep_edge;
      start_sec  = sweep_start / 1_000_000_000;
      if (next_start / 1_000_000_000 != start_sec) $fatal(1, "sweep start leaves its second");
      addr  = trig_reg(0, 0, 2);
      value = 32'(next_start - start_sec * 1_000_000_000);
    end else begin
      index = (sweep_edge - sweep_start) / sweep_period;
      next_period = (fall + SWEEP_GAP - sweep_start + index) / (index + 1);
      next_edge = sweep_start + (index + 1) * next_period;
      while (sweep_near(next_edge) || sweep_near(next_edge + SWEEP_WIDTH)) begin
        next_period++;
        next_edge = sweep_start + (index + 1) * next_period;
      end
      // The edge before the new one must lie before the fall
      if (sweep_start + index * next_period > sweep_edge || next_period >= 1 << 30) begin
        $fatal(1, "sweep period %0d does not fit", next_period);
      end
      addr  = trig_reg(0, 0, 3);
      value = 32'(next_period);
    end

    // Taken in cycle fall_cycle + offset
    target_cycle = fall_cycle + longint'(offset);
    if (cycle + 1 > target_cycle) $fatal(1, "sweep write offset %0d is already past", offset);
    while (cycle + 1 < target_cycle) @(negedge clk);
    write_reg(addr, value);
    if (write_cycle != target_cycle) begin
      $error("sweep write taken in cycle %0d, meant for %0d", write_cycle, target_cycle);
      errors++;
    end
    while (cycle < fall_cycle) @(negedge clk);
    sweep_start = next_start;
    sweep_period = next_period;
    sweep_edge = next_edge;
    setting[0][1].start = next_start * NS_UNITS;
    setting[0][1].period = longint'(next_period);
    disturb(0, 1'b1);

    // Up to the fall of the new edge, so that the next write can come before it
    fall_cycle = sweep_cycle_of(next_edge + SWEEP_WIDTH);
    while (cycle + 4 < fall_cycle) @(negedge clk);
  endtask

  task automatic setting_sweep();
    big_t now_ns, second;
    longint unsigned fall_cycle;
    int last_offset;
    place_second(0, 995_000_000, 0, 1000);
    now_ns = domain_ns(0);
    second = now_ns - now_ns % 1_000_000_000;
    set_output(0, 1, second + 1000, 11_000, SWEEP_WIDTH);
    set_enable(0, 3'b010);
    run_ns(30_000);

    // Checked from the next edge, once the output is low
    sweep_start  = second + 1000;
    sweep_period = 11_000;
    sweep_edge   = sweep_start + ((domain_ns(0) - sweep_start) / 11_000) * 11_000;
    while (domain_ns(0) < sweep_edge + SWEEP_WIDTH + 1000) @(negedge clk);
    sweep_edge = sweep_edge + 11_000;
    sweep_on   = 1'b1;

    // Length of the recompute after a fall, from the unit's ALU requests
    fall_cycle = sweep_cycle_of(sweep_edge + SWEEP_WIDTH);
    while (cycle < fall_cycle + RECOMPUTE_CYCLES + 10) @(negedge clk);
    last_offset = int'(tio_alu_last - fall_cycle) + 48;
    $display("recompute after a fall: last ALU use %0d cycles after it, sweep to offset %0d",
             tio_alu_last - fall_cycle, last_offset);
    if (tio_alu_last < fall_cycle || last_offset > int'(RECOMPUTE_CYCLES)) begin
      $error("recompute after a fall ends %0d cycles after it", tio_alu_last - fall_cycle);
      errors++;
    end
    sweep_edge = sweep_edge + ((domain_ns(0) - sweep_edge) / 11_000 + 1) * 11_000;

    // A first write aligns the edges off the tolerance of a cycle. The general
    // level check, which pauses after every write anyway, is off during the
    // sweep to save simulation time and runs again over the last periods.
    sweep_write(1'b0, 200);
    checking = 1'b0;
    for (int kind = 0; kind < 2; kind++) begin
      string failed = "";
      for (int offset = -3; offset <= last_offset; offset++) begin
        int seen = sweep_mismatches;
        sweep_write(kind == 1, offset);
        if (sweep_mismatches != seen) failed = {failed, $sformatf(" %0d", offset)};
      end
      if (failed != "") begin
        $display("sweep: %s writes went wrong at offsets%s", kind == 1 ? "period" : "start",
                 failed);
      end
    end
    checking = 1'b1;
    run_ns(GUARD_CYCLES * CLK_PS / 1000 + 3 * longint'(sweep_period));
    sweep_on = 1'b0;
    $display("sweep: %0d rising edges on time, %0d level mismatches, last period %0d ns",
             sweep_rises, sweep_mismatches, sweep_period);
    if (sweep_rises < 2 * (last_offset + 4) + 3) begin
      $error("sweep: only %0d rising edges on time", sweep_rises);
      errors++;
    end
  endtask

  string test;

  initial begin
    if (!$value$plusargs("test=%s", test)) test = "basic";
    if (!$value$plusargs("load=%d", load_percent)) load_percent = 0;
    for (int d = 0; d < ND; d++) for (int j = 0; j < OUTPUTS; j++) checked_rises[d][j] = 0;
    start_up(test == "reset");

    case (test)
      // Every domain runs PPS and both triggers through servo updates
      "basic": begin
        for (int d = 0; d < ND; d++)
        program_domain(d, 150_000 + 40_000 * d, random_rate(), d == ND - 1 ? 64'sd40_000_000_000 : 1000);
        for (int k = 0; k < 40; k++) begin
          run(3000 + $urandom % 3000);
          servo_update($urandom % ND, int'($urandom % 20_000) - 10_000);
        end
        run_ns(200_000);
        require_rises(1, 3'b111);
      end

      // Steps forward and back, smaller and larger than a period
      "step": begin
        for (int d = 0; d < ND; d++) program_domain(d, 100_000 + 30_000 * d, random_rate(), 1000);
        run_ns(150_000);
        for (int k = 0; k < 12; k++) begin
          int d;
          longint amount;
          d = $urandom % ND;
          unique case (k % 4)
            0: amount = 5_000 + $urandom % 10_000;
            1: amount = -(5_000 + $urandom % 10_000);
            2: amount = 64'sd3_000_000_000 + $urandom % 100_000;
            default: amount = -(64'sd86_400_000_000_000 + $urandom % 100_000);
          endcase
          step_clock(d, amount);
          run_ns(60_000);
        end
        // A PPS second right after a step
        for (int d = 0; d < ND; d++) begin
          big_t now_ns;
          now_ns = domain_ns(d);
          step_clock(d, 1_000_000_000 - 30_000 - 10_000 * d - (now_ns % 1_000_000_000));
        end
        run_ns(150_000);
        require_rises(1, 3'b111);
      end

      // Period and width corners, invalid settings and a start in the future
      "corners": begin
        big_t now_ns;
        place_second(0, 20_000, 0, 1000);
        now_ns = domain_ns(0);
        set_output(0, 0, 0, 0, 999_990_000);
        set_output(0, 1, now_ns + 30_000, 1_073_741_823, 100);
        set_output(0, 2, now_ns + 2_000_000_000, 20_000, 10_000);
        set_enable(0, 3'b111);
        if (ND > 1) begin
          place_second(1, 30_000, -900_000_000, 1000);
          now_ns = domain_ns(1);
          set_output(1, 0, 0, 0, 1);
          set_output(1, 1, now_ns + 5_000, 12_000, 1);
          set_output(1, 2, now_ns, 25_000, 15_000);
          set_enable(1, 3'b111);
        end
        run_ns(80_000);
        // Invalid settings keep an output low
        set_output(0, 2, now_ns, 20_000, 20_000);
        if (ND > 1) set_output(1, 1, now_ns, 0, 0);
        run_ns(60_000);
        write_reg(trig_reg(0, 1, 2), 32'd1_000_000_000);
        setting[0][2].start_ns_ok = 1'b0;
        run_ns(40_000);
        // Disable in mid-pulse, then enable again
        set_output(0, 2, domain_ns(0), 20_000, 15_000);
        run_ns(50_000);
        set_enable(0, 3'b001);
        run_ns(5_000);
        set_enable(0, 3'b111);
        run_ns(60_000);
        // A start just over 2^30 ns ahead waits, then loads once it is closer
        begin
          logic [31:0] status;
          set_output(0, 2, domain_ns(0) + 1_073_741_824 + 150_000, 20_000, 10_000);
          run_ns(30_000);
          read_reg(8'h0C, status);
          if (status[5] !== 1'b0) begin
            $error("far start loaded at once, D_STATUS %h", status);
            errors++;
          end
          run_ns(300_000);
          read_reg(8'h0C, status);
          if (status[5] !== 1'b1 || status[2] !== 1'b0) begin
            $error("far start not loaded after waiting, D_STATUS %h", status);
            errors++;
          end
        end
        if (checked_rises[0][0] < 1 || checked_rises[0][1] < 1 ||
            (ND > 1 && checked_rises[1][0] < 1)) begin
          $error("corner edges not seen: %0d %0d %0d", checked_rises[0][0], checked_rises[0][1],
                 checked_rises[1][0]);
          errors++;
        end
      end

      // Events on all pins, singly and together, read with and without gaps
      "events": begin
        logic [31:0] status;
        bit got;
        for (int d = 0; d < ND; d++)
        program_domain(d, 500_000, random_rate(), d == 1 ? 64'sd20_000_000_000 : 500);
        write_reg(R_EVT_CTRL, 32'hF);
        event_mask   = 4'hF;
        capture_open = 1'b1;
        for (int round = 0; round < 2 * ND; round++) begin
          regs.time_bus_domain = DOMAIN_W'(round % ND);
          random_events(12, 1_000_000, round % 2 == 1);
          if (round == 3) servo_update(round % ND, 5000);
          run(2000);
          // Back-to-back reads of the data registers
          if (round % 2 == 0) begin
            do read_event(got); while (got);
          end else if (round % 4 == 1) begin
            forever begin
              logic [31:0] seconds, nanoseconds;
              read_reg(R_EVT_SEC, seconds);
              read_reg(R_EVT_NS, nanoseconds);
              if (nanoseconds == 32'hFFFF_FFFF) break;
              match_event(seconds, nanoseconds);
            end
          end else begin
            logic [31:0] status;
            logic [31:0] words  [$];
            read_reg(R_EVT_STATUS, status);
            burst_pop(int'(status[7:0]) + 2, words);
            if (words.size() != int'(status[7:0]) + 2 || words[words.size()-1] != '1) begin
              $error("burst of %0d reads gave %0d words", status[7:0] + 2, words.size());
              errors++;
            end
            foreach (words[k]) if (words[k] != '1) match_event('0, words[k], 1'b1);
          end
        end
        drain_events(0);
        if (events_read < 40) begin
          $error("only %0d events read", events_read);
          errors++;
        end
        read_reg(R_EVT_STATUS, status);
        if (status !== 32'h200) begin
          $error("EVT_STATUS %h after draining", status);
          errors++;
        end
      end

      // FIFO overflow and capture-queue overflow, counted and interrupting
      "overflow": begin
        place_second(0, 500_000, random_rate(), 1000);
        write_reg(R_EVT_CTRL, 32'hF);
        event_mask   = 4'hF;
        capture_open = 1'b1;
        random_events(DEPTH + 8, 500_000, 1'b0);
        run(3000);
        begin
          logic [31:0] status;
          read_reg(R_EVT_STATUS, status);
          if (status[8] !== 1'b1 || status[7:0] !== 8'(DEPTH)) begin
            $error("EVT_STATUS %h, expected full", status);
            errors++;
          end
        end
        drain_events(8);
        // Four pins every few cycles overrun the capture queue
        for (int k = 0; k < 8; k++) begin
          for (int i = 0; i < NUM_PINS; i++) event_in[i] = 1'b1;
          #(3 * CLK_PS);
          for (int i = 0; i < NUM_PINS; i++) event_in[i] = 1'b0;
          #(3 * CLK_PS);
        end
        drain_events(-1);
        if (irq_event == 0) begin
          $error("no IRQ_EVENT");
          errors++;
        end
        // No clock in the selected domain: every event is dropped
        regs.time_bus_domain = DOMAIN_W'(ND - 1);
        invalidate(ND - 1);
        random_events(5, 30_000, 1'b1);
        drain_events(-1);
      end

      // Heavy load on the ALU and back-pressure on counter events
      "backpressure": begin
        if (load_percent == 0) load_percent = 20;
        late_ok = $test$plusargs("late_ok");
        cnt_ready_percent = 10;
        for (int d = 0; d < ND; d++) program_domain(d, 200_000 + 20_000 * d, random_rate(), 1000);
        write_reg(R_EVT_CTRL, 32'hF);
        event_mask   = 4'hF;
        capture_open = 1'b1;
        fork
          random_events(30, 300_000, 1'b1);
          for (int k = 0; k < 20; k++) begin
            run(4000 + $urandom % 2000);
            servo_update($urandom % ND, int'($urandom % 2000) - 1000);
          end
        join
        run_ns(100_000);
        load_percent = 0;
        cnt_ready_percent = 100;
        drain_events(-1);
        if (late_ok) begin
          // Once the load is gone every output must return to its schedule
          late_ok = 1'b0;
          for (int d = 0; d < ND; d++) begin
            disturb(d, 1'b1);
            for (int j = 0; j < OUTPUTS; j++) checked_rises[d][j] = 0;
          end
          run_ns(200_000);
        end
        require_rises(1, 3'b110);
      end

      // Time bus and time_valid across domains, lock and grandmaster states
      "time_bus": begin
        for (int d = 0; d < ND; d++) place_second(d, 900_000, random_rate(), 1000);
        for (int k = 0; k < 200; k++) begin
          regs.time_bus_domain = DOMAIN_W'($urandom % 4);
          locked[$urandom%ND]  = 1'($urandom);
          gm_self[$urandom%ND] = 1'($urandom);
          if (k == 100) invalidate($urandom % ND);
          run(20 + $urandom % 50);
        end
        begin
          logic [31:0] value;
          read_reg(R_TIME_STATUS, value);
          if (value[0] !== time_valid || value[2:1] !== regs.time_bus_domain) begin
            $error("TIME_STATUS %h", value);
            errors++;
          end
        end
      end

      // Resets in mid-operation, each followed by an access in the first cycle
      "reset": begin
        for (int round = 0; round < 3; round++) begin
          logic [31:0] value;
          for (int d = 0; d < ND; d++) program_domain(d, 60_000 + 10_000 * d, random_rate(), 1000);
          write_reg(R_EVT_CTRL, 32'hF);
          event_mask   = 4'hF;
          capture_open = 1'b1;
          fork
            random_events(6, 10_000, 1'b1);
            run(5000 + $urandom % 20_000);
          join_any
          disable fork;
          checking = 1'b0;
          capture_open = 1'b0;
          start_up(1'b1);
          for (int d = 0; d < ND; d++) begin
            if (pps_out[d] !== 1'b0 || trigger_out[d] !== 2'b00) begin
              $error("domain %0d outputs high after reset", d);
              errors++;
            end
            for (int w = 0; w < 13; w++) begin
              read_reg(8'(16 * d + w), value);
              if (value !== '0) begin
                $error("register 0x%02h reads %h after reset", 16 * d + w, value);
                errors++;
              end
            end
          end
          read_reg(R_EVT_DROPPED, value);
          if (value !== '0) begin
            $error("EVT_DROPPED %h after reset", value);
            errors++;
          end
        end
        for (int d = 0; d < ND; d++) program_domain(d, 60_000 + 10_000 * d, random_rate(), 1000);
        run_ns(150_000);
        require_rises(1, 3'b111);
      end

      // A period just under 2^30 ns from a rise late in the LocalClock second:
      // the next rising edge is loaded two seconds fields ahead of now
      "long_period": begin
        @(negedge clk);
        load_valid = 1'b1;
        load_time = '{
            sec: 48'd200 + 48'($urandom % 50),
            ns: 30'd950_000_000 + 30'($urandom % 1_000_000),
            frac: 16'($urandom)
        };
        @(negedge clk);
        load_valid = 1'b0;
        run(4);
        place_second(0, 20_000, 0, 1000);
        set_output(0, 1, domain_ns(0) + 40_000, 1_073_741_823, 100);
        set_output(0, 2, domain_ns(0) + 50_000, 1_073_741_823, 20_000);
        set_enable(0, 3'b110);
        run_ns(120_000);
        if (now.ns < 30'd950_000_000) begin
          $error("rises not late in the second, now %0d.%09d", now.sec, now.ns);
          errors++;
        end
        if (checked_rises[0][1] < 1 || checked_rises[0][2] < 1) begin
          $error("long-period edges not seen: %0d %0d", checked_rises[0][1], checked_rises[0][2]);
          errors++;
        end
      end

      // EVT_DROPPED stops at 0xFFFF, while every drop still sends its counter event
      "saturate": begin
        logic [31:0] value;
        localparam int DROPS = 65_540;
        regs.time_bus_domain = DOMAIN_W'(ND - 1);
        invalidate(ND - 1);
        write_reg(R_EVT_CTRL, 32'h1);
        for (int k = 0; k < DROPS; k++) begin
          event_in[0] = 1'b1;
          #(3 * CLK_PS);
          event_in[0] = 1'b0;
          #(3 * CLK_PS);
        end
        run(3000);
        read_reg(R_EVT_DROPPED, value);
        if (value !== 32'h0000_FFFF) begin
          $error("EVT_DROPPED %h after %0d drops, expected 0000ffff", value, DROPS);
          errors++;
        end
        read_reg(R_EVT_STATUS, value);
        if (value !== 32'h200) begin
          $error("EVT_STATUS %h after the drops, expected 200", value);
          errors++;
        end
        if (cnt_taken != DROPS || irq_overflow == 0) begin
          $error("%0d drops, %0d counter events, %0d overflow interrupts", DROPS, cnt_taken,
                 irq_overflow);
          errors++;
        end
        write_reg(R_EVT_DROPPED, 32'h0);
        read_reg(R_EVT_DROPPED, value);
        if (value !== 32'h0) begin
          $error("EVT_DROPPED %h after a write, expected 0", value);
          errors++;
        end
      end

      // Start and period writes at every cycle of a recompute
      "setting_sweep": setting_sweep();

      default: begin
        $error("unknown test %s", test);
        errors++;
      end
    endcase

    if (checked_cycles == 0) begin
      $error("no cycle was checked");
      errors++;
    end
    begin
      automatic int rises = 0;
      for (int d = 0; d < ND; d++) for (int j = 0; j < OUTPUTS; j++) rises += checked_rises[d][j];
      $display("cycles %0d, checked output cycles %0d, rising edges checked %0d, events read %0d",
               cycle, checked_cycles, rises, events_read);
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
