// Transmit-shim testbench body, shared by the GMII and XGMII tops
`timescale 1ps / 1ps
module tb_port_tx #(
    parameter bit XGMII = 1'b0
);
  import wc_pkg::*;

  localparam int unsigned CORE_PS = 2222;
  localparam int unsigned TX_PS = XGMII ? 6400 : 8000;
  localparam int unsigned LANES = XGMII ? 8 : 1;
  localparam int unsigned HISTORY = 1 << 16;

  // Expected treatment of a frame by the shim
  typedef enum int {
    EXPECT_PASS,
    EXPECT_INSERT,
    EXPECT_FALLBACK,
    EXPECT_BAD,
    EXPECT_EITHER
  } expect_e;

  // Slot as the testbench loads it, with its own copy of the terms
  typedef struct {
    logic [7:0] domain_number;
    logic [15:0] sequence_id;
    longint prepared;
    longint step;
    int ref_count;
    longint lane_term;
    int latency;
  } slot_model_t;

  // Clocks, resets and the cycle count
  logic clk = 1'b0;
  logic tx_clk = 1'b0;
  logic rst_n = 1'b1;
  logic tx_rst_n = 1'b1;
  logic [COUNT_W-1:0] core_count;
  logic [COUNT_W-1:0] count_gray;

  initial begin
    #(CORE_PS / 3);
    forever #(CORE_PS / 2) clk = ~clk;
  end
  initial forever #(TX_PS / 2) tx_clk = ~tx_clk;

  // Resets assert after time zero, so the random start state sees the edge
  initial begin
    #100;
    rst_n = 1'b0;
    tx_rst_n = 1'b0;
  end

  initial begin
    core_count = COUNT_W'($urandom());
    count_gray = core_count ^ (core_count >> 1);
  end

  always @(posedge clk) begin
    core_count <= core_count + 1'b1;
    count_gray <= (core_count + 1'b1) ^ ((core_count + 1'b1) >> 1);
  end

  longint tx_cycle = 0;
  logic [COUNT_W-1:0] count_history[HISTORY];

  always @(posedge tx_clk) begin
    count_history[(tx_cycle+1)%HISTORY] = core_count;
    tx_cycle <= tx_cycle + 1;
  end

  // DUT
  logic [63:0] txd_in;
  logic [7:0] txc_in;
  logic tx_en_in;
  logic tx_er_in;
  logic [63:0] txd_out;
  logic [7:0] txc_out;
  logic tx_en_out;
  logic tx_er_out;
  logic stamp_valid;
  wc_tx_stamp_t stamp;
  logic stamp_ready;
  logic slot_valid = 1'b0;
  wc_onestep_slot_t slot = '0;
  logic slot_ready;
  logic slot_clear = 1'b0;
  logic slot_busy;
  logic tx_up;
  logic fallback_count_pulse;

  wc_port_tx #(
      .CFG  (WC_CFG_PRODUCT),
      .XGMII(XGMII)
  ) dut (
      .tx_clk              (tx_clk),
      .tx_rst_n            (tx_rst_n),
      .txd_in              (txd_in),
      .txc_in              (txc_in),
      .tx_en_in            (tx_en_in),
      .tx_er_in            (tx_er_in),
      .txd_out             (txd_out),
      .txc_out             (txc_out),
      .tx_en_out           (tx_en_out),
      .tx_er_out           (tx_er_out),
      .count_gray          (count_gray),
      .clk                 (clk),
      .rst_n               (rst_n),
      .stamp_valid         (stamp_valid),
      .stamp               (stamp),
      .stamp_ready         (stamp_ready),
      .slot_valid          (slot_valid),
      .slot                (slot),
      .slot_ready          (slot_ready),
      .slot_clear          (slot_clear),
      .slot_busy           (slot_busy),
      .tx_up               (tx_up),
      .fallback_count_pulse(fallback_count_pulse)
  );

  int errors = 0;

  // Core-side outputs change only in the time step of a clk edge, except
  // while the core itself is in reset. A transmit reset lands at any point of
  // the clk cycle.
  longint clk_edge_time = -1;

  always @(posedge clk) clk_edge_time = $time;

  always @(stamp_valid or slot_ready or slot_busy or tx_up or fallback_count_pulse) begin
    if ($time > 100 && rst_n && $time != clk_edge_time) begin
      $error(
          "core-side output changed between clk edges (stamp_valid %b, slot_ready %b, slot_busy %b, tx_up %b, fallback %b)",
          stamp_valid, slot_ready, slot_busy, tx_up, fallback_count_pulse);
      errors++;
    end
  end

  always @(stamp) begin
    if ($time > 100 && rst_n && stamp_valid && $time != clk_edge_time) begin
      $error("stamp changed between clk edges while valid");
      errors++;
    end
  end

  // Independent CRC-32, bit by bit, reflected polynomial, on a plain register
  function automatic logic [31:0] crc_step(input logic [31:0] crc, input byte unsigned data);
    for (int i = 0; i < 8; i++) begin
      logic feedback;
      feedback = crc[0] ^ data[i];
      crc = crc >> 1;
      if (feedback) crc = crc ^ 32'hEDB8_8320;
    end
    return crc;
  endfunction

  // Frames from the MAC
  class tx_frame;
    int id;
    byte unsigned bytes[$];
    int start_lane;
    bit may_drop;
    bit expect_marked;
    bit whole;
    bit reset_hit;
    expect_e expect_kind = EXPECT_PASS;
    bit slot_used;
    bit fcs_known;
    bit fcs_good;
    slot_model_t slot;
    longint stamp_edge = -1;
    longint first_cycle = -1;
    int marked_lanes = 0;
    int clean_after_marked = 0;
    int clean_lanes = 0;
    // What left the shim, by frame byte
    byte unsigned out[$];
    bit out_marked[$];
    bit end_error;
    bit done;
    wc_tx_stamp_t report;
    bit reported;
    // Outcome found by the check, for the report
    expect_e outcome = EXPECT_PASS;
    bit bad_from_model;

    function bit gptp();
      if (bytes.size() < 14) return 0;
      for (int i = 0; i < 6; i++) if (bytes[i] != GPTP_DA[8*(5-i)+:8]) return 0;
      return bytes[12] == 8'h88 && bytes[13] == 8'hF7;
    endfunction

    function bit reported_kind();
      return bytes.size() >= 46 && gptp();
    endfunction

    function bit one_step_sync();
      return bytes.size() > 20 && gptp() && bytes[14][3:0] == 4'h0 && !bytes[20][1];
    endfunction
  endclass

  tx_frame by_id[int];
  tx_frame reports_due[$];
  int next_id = 1;

  function automatic tx_frame make_frame(input int length, input bit gptp, input int start_lane);
    tx_frame f = new();
    f.id = next_id++;
    f.start_lane = start_lane;
    for (int i = 0; i < length; i++) f.bytes.push_back(8'($urandom()));
    if (gptp) begin
      for (int i = 0; i < 6; i++) f.bytes[i] = GPTP_DA[8*(5-i)+:8];
      f.bytes[12] = 8'h88;
      f.bytes[13] = 8'hF7;
    end else if ($urandom_range(0, 1)) begin
      f.bytes[0]  = 8'h01;
      f.bytes[12] = 8'h88;
      f.bytes[13] = 8'hF7;
    end
    by_id[f.id] = f;
    return f;
  endfunction

  // A well-formed gPTP message with its FCS, good or bad
  function automatic tx_frame make_ptp(input int msg_type, input int length, input bit two_step,
                                       input logic [7:0] domain, input logic [15:0] sequence_id,
                                       input bit fcs_good, input int start_lane);
    tx_frame f;
    int data_bytes;
    logic [31:0] crc;
    data_bytes = (14 + length < 60) ? 60 : 14 + length;
    f = make_frame(data_bytes, 1, start_lane);
    f.bytes[14] = {4'h1, 4'(msg_type)};
    f.bytes[15] = 8'h12;
    f.bytes[16] = 8'(length >> 8);
    f.bytes[17] = 8'(length);
    f.bytes[18] = domain;
    f.bytes[20] = two_step ? 8'h02 : 8'h00;
    f.bytes[21] = 8'h08;
    f.bytes[44] = sequence_id[15:8];
    f.bytes[45] = sequence_id[7:0];
    crc = 32'hFFFF_FFFF;
    foreach (f.bytes[i]) crc = crc_step(crc, f.bytes[i]);
    crc = ~crc;
    if (!fcs_good) crc[$urandom_range(0, 31)] ^= 1'b1;
    for (int k = 0; k < 4; k++) f.bytes.push_back(crc[8*k+:8]);
    f.fcs_known = 1;
    f.fcs_good  = fcs_good;
    return f;
  endfunction

  // Line stream
  typedef struct {
    logic [7:0] data;
    logic ctrl;
    int frame;
    int index;
    bit stamp;
  } lane_t;

  localparam int INDEX_PREAMBLE = -1;
  localparam int INDEX_END = -2;

  lane_t stream[$];
  longint lanes_queued = 0;
  bit release_tx_reset = 0;

  function automatic void push_lane(input logic [7:0] data, input logic ctrl, input int frame,
                                    input int index, input bit stamp);
    stream.push_back('{data: data, ctrl: ctrl, frame: frame, index: index, stamp: stamp});
    lanes_queued++;
  endfunction

  task automatic send(input tx_frame f, input int gap);
    if (XGMII) begin
      while (lanes_queued % 8 != f.start_lane) push_lane(8'h07, 1'b1, 0, 0, 0);
      push_lane(8'hFB, 1'b1, f.id, INDEX_PREAMBLE, 0);
      repeat (6) push_lane(8'h55, 1'b0, f.id, INDEX_PREAMBLE, 0);
      push_lane(8'hD5, 1'b0, f.id, INDEX_PREAMBLE, 0);
      foreach (f.bytes[i]) push_lane(f.bytes[i], 1'b0, f.id, i, i == 0);
      push_lane(8'hFD, 1'b1, f.id, INDEX_END, 0);
      repeat (gap) push_lane(8'h07, 1'b1, 0, 0, 0);
    end else begin
      repeat (7) push_lane(8'h55, 1'b0, f.id, INDEX_PREAMBLE, 0);
      push_lane(8'hD5, 1'b0, f.id, INDEX_PREAMBLE, 1);
      foreach (f.bytes[i]) push_lane(f.bytes[i], 1'b0, f.id, i, 0);
      repeat (gap) push_lane(8'h00, 1'b1, 0, 0, 0);
    end
    if (f.reported_kind()) reports_due.push_back(f);
  endtask

  // Driver, with a record of what each lane carries this cycle
  lane_t driven[8];

  always @(negedge tx_clk) begin
    logic [63:0] d;
    logic [ 7:0] c;
    d = '0;
    c = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      lane_t item;
      if (stream.size() > 0) item = stream.pop_front();
      else begin
        item = '{data: XGMII ? 8'h07 : 8'h00, ctrl: 1'b1, frame: 0, index: 0, stamp: 0};
        lanes_queued++;
      end
      d[8*lane+:8] = item.data;
      c[lane] = item.ctrl;
      driven[lane] = item;
      if (item.frame != 0 && by_id[item.frame].first_cycle < 0)
        by_id[item.frame].first_cycle = tx_cycle + 1;
      if (item.stamp) by_id[item.frame].stamp_edge = tx_cycle + 1;
    end
    if (release_tx_reset) begin
      tx_rst_n = 1'b1;
      release_tx_reset = 0;
    end
    if (XGMII) begin
      txd_in   <= d;
      txc_in   <= c;
      tx_en_in <= 1'b0;
      tx_er_in <= 1'b0;
    end else begin
      txd_in   <= {56'h0, d[7:0]};
      txc_in   <= 8'h00;
      tx_en_in <= !c[0];
      tx_er_in <= 1'b0;
    end
  end

  // Line monitor: control lanes and idles pass unchanged, frame lanes are
  // recorded by frame byte and checked once the frame has passed
  always @(posedge tx_clk) begin
    if (tx_cycle > 2) begin
      for (int lane = 0; lane < LANES; lane++) begin
        logic [7:0] in_data;
        logic in_ctrl;
        logic [7:0] out_data;
        logic out_ctrl;
        bit marked;
        in_data = driven[lane].data;
        in_ctrl = driven[lane].ctrl;
        if (XGMII) begin
          out_data = txd_out[8*lane+:8];
          out_ctrl = txc_out[lane];
          marked   = !in_ctrl && out_ctrl && out_data == 8'hFE;
          if (driven[lane].frame != 0 && driven[lane].index == INDEX_END) begin
            if (out_ctrl && out_data == 8'hFE) by_id[driven[lane].frame].end_error = 1;
            else if (!out_ctrl || out_data != in_data) begin
              $error("lane %0d: terminate left as %h/%0b", lane, out_data, out_ctrl);
              errors++;
            end
          end else if (in_ctrl && (out_data != in_data || !out_ctrl)) begin
            $error("lane %0d: control %h left as %h/%0b", lane, in_data, out_data, out_ctrl);
            errors++;
          end else if (!in_ctrl && !marked && out_ctrl) begin
            $error("lane %0d: data %h left as control %h", lane, in_data, out_data);
            errors++;
          end
        end else begin
          out_data = txd_out[7:0];
          marked   = tx_er_out;
          if (tx_en_out != !in_ctrl || txd_out[63:8] != '0 || (in_ctrl && tx_er_out)) begin
            $error("GMII: sent %h/%0b, passed %h/%0b/%0b", in_data, !in_ctrl, txd_out[7:0],
                   tx_en_out, tx_er_out);
            errors++;
          end
        end
        if (driven[lane].frame != 0 && !in_ctrl) begin
          tx_frame f;
          f = by_id[driven[lane].frame];
          if (driven[lane].index >= 0) begin
            if (marked) f.marked_lanes++;
            else if (f.marked_lanes > 0) f.clean_after_marked++;
            else f.clean_lanes++;
          end
          if (driven[lane].index == INDEX_PREAMBLE) begin
            if (!marked && out_data != in_data) begin
              $error("frame %0d: preamble %h left as %h", f.id, in_data, out_data);
              errors++;
            end
          end else begin
            f.out.push_back(out_data);
            f.out_marked.push_back(marked);
            if (!XGMII && driven[lane].index == f.bytes.size() - 1) check_frame(f);
          end
        end
        if (XGMII && driven[lane].frame != 0 && driven[lane].index == INDEX_END)
          check_frame(by_id[driven[lane].frame]);
      end
    end
  end

  // Model of the shim's treatment of one frame. For a changed frame the FCS
  // moves by the CRC of the difference, run from the frame start (register
  // at zero) to the FCS that messageLength places.
  int candidates_tried;

  function automatic longint correction_for(slot_model_t s, int count, int lane);
    int distance;
    distance = int'(COUNT_W'(count - s.ref_count));
    return s.prepared + longint'(s.latency) + longint'(distance) * s.step +
        (lane == 4 ? s.lane_term : 0);
  endfunction

  function automatic void predict(input tx_frame f, input expect_e kind, input longint correction,
                                  output byte unsigned expected[$], output int bad_from,
                                  output bit end_error);
    int length;
    int fcs_pos;
    logic [31:0] difference;
    expected  = f.bytes;
    bad_from  = -1;
    end_error = 0;
    if (kind == EXPECT_PASS) return;
    if (kind == EXPECT_BAD) begin
      bad_from = 20;
      return;
    end
    length  = {f.bytes[16], f.bytes[17]};
    fcs_pos = (14 + length < 60) ? 60 : 14 + length;
    if (kind == EXPECT_FALLBACK) expected[20] = f.bytes[20] | 8'h02;
    else for (int k = 0; k < 8; k++) expected[22+k] = 8'(correction >> (8 * (7 - k)));
    difference = '0;
    for (int i = 0; i < fcs_pos && i < f.bytes.size(); i++)
    difference = crc_step(difference, expected[i] ^ f.bytes[i]);
    for (int k = 0; k < 4; k++)
    if (fcs_pos + k < f.bytes.size()) expected[fcs_pos+k] = f.bytes[fcs_pos+k] ^ difference[8*k+:8];
    if (f.bytes.size() > fcs_pos + 4) bad_from = fcs_pos + 4;
    if (f.bytes.size() < fcs_pos + 4) end_error = 1;
    if (kind == EXPECT_INSERT) begin
      if (f.bytes[44] != f.slot.sequence_id[15:8]) bad_from = 44;
      else if (f.bytes[45] != f.slot.sequence_id[7:0]) bad_from = 45;
    end
  endfunction

  function automatic bit frame_matches(input tx_frame f, input byte unsigned expected[$],
                                       input int bad_from, input bit end_error, input bit report);
    for (int i = 0; i < f.out.size(); i++) begin
      bit want_mark;
      want_mark = bad_from >= 0 && i >= bad_from;
      if (f.out_marked[i] != want_mark || (!want_mark && f.out[i] != expected[i])) begin
        if (report)
          $error(
              "frame %0d byte %0d: left %h marked %0b, expected %h marked %0b",
              f.id,
              i,
              f.out[i],
              f.out_marked[i],
              expected[i],
              want_mark
          );
        return 0;
      end
    end
    if (XGMII && f.end_error != end_error) begin
      if (report) $error("frame %0d: end error %0b, expected %0b", f.id, f.end_error, end_error);
      return 0;
    end
    return 1;
  endfunction

  function automatic bit try_kind(input tx_frame f, input expect_e kind, input bit report);
    byte unsigned expected[$];
    int bad_from;
    bit end_error;
    if (kind == EXPECT_INSERT) begin
      logic [COUNT_W-1:0] model;
      model = count_history[(f.stamp_edge-2)%HISTORY];
      for (int delta = -1; delta <= 1; delta++) begin
        predict(f, kind, correction_for(f.slot, int'(model) + delta, f.start_lane), expected,
                bad_from, end_error);
        if (frame_matches(f, expected, bad_from, end_error, 0)) begin
          f.bad_from_model = bad_from >= 0 && bad_from < 46;
          return 1;
        end
      end
      if (report) void'(frame_matches(f, expected, bad_from, end_error, 1));
      return 0;
    end
    predict(f, kind, 0, expected, bad_from, end_error);
    f.bad_from_model = bad_from >= 0 && bad_from < 46;
    return frame_matches(f, expected, bad_from, end_error, report);
  endfunction

  int fallbacks_expected = 0;
  int fcs_checks = 0;
  int inserts_seen = 0;
  int fallbacks_seen = 0;

  function automatic void check_frame(input tx_frame f);
    if (f.done) return;
    f.done = 1;
    if (f.expect_marked || f.reset_hit) return;
    if (f.expect_kind == EXPECT_EITHER) begin
      if (try_kind(f, EXPECT_INSERT, 0)) f.outcome = EXPECT_INSERT;
      else if (try_kind(f, EXPECT_FALLBACK, 0)) begin
        f.outcome = EXPECT_FALLBACK;
        fallbacks_expected++;
      end else begin
        $error("frame %0d: neither the correction nor the fallback", f.id);
        void'(try_kind(f, EXPECT_FALLBACK, 1));
        errors++;
      end
    end else if (try_kind(f, f.expect_kind, 1)) begin
      f.outcome = f.expect_kind;
      if (f.expect_kind == EXPECT_FALLBACK) fallbacks_expected++;
    end else begin
      $error("frame %0d: not treated as %s", f.id, f.expect_kind.name());
      errors++;
    end
    // A frame built with its FCS leaves with an FCS as good or as bad as the
    // MAC's, checked over the bytes as they left
    if (f.fcs_known && f.marked_lanes == 0 && f.out.size() == f.bytes.size()) begin
      logic [31:0] residue;
      bit good;
      residue = 32'hFFFF_FFFF;
      foreach (f.out[i]) residue = crc_step(residue, f.out[i]);
      good = residue == 32'hDEBB_20E3;
      if (good != f.fcs_good) begin
        $error("frame %0d: FCS left %s, the MAC's was %s", f.id, good ? "good" : "bad",
               f.fcs_good ? "good" : "bad");
        errors++;
      end
      fcs_checks++;
    end
    if (f.outcome == EXPECT_INSERT) inserts_seen++;
    if (f.outcome == EXPECT_FALLBACK) fallbacks_seen++;
    if (f.reported) check_flags(f);
  endfunction

  // Core side: reports
  int reports = 0;
  int worst_ts_error = 0;
  int ready_percent = 70;
  int fallback_pulses = 0;

  always @(negedge clk) stamp_ready <= $urandom_range(0, 99) < ready_percent;
  always @(posedge clk) if (rst_n && fallback_count_pulse) fallback_pulses++;

  int exact_checks = 0;

  // Flags of a report against what the frame was found to be
  function automatic void check_flags(input tx_frame f);
    bit two_step;
    bit done;
    bit fell_back;
    if (f.reset_hit || f.expect_marked) return;
    two_step = f.bytes[20][1] || f.outcome == EXPECT_FALLBACK;
    done = f.outcome == EXPECT_INSERT && !f.bad_from_model;
    fell_back = f.outcome == EXPECT_FALLBACK;
    if (f.report.two_step != two_step || f.report.one_step_done != done ||
        f.report.fallback != fell_back) begin
      $error("frame %0d: report %p, expected two_step %0b done %0b fallback %0b", f.id, f.report,
             two_step, done, fell_back);
      errors++;
    end
    // The correction must be that of the count the frame was stamped with,
    // not merely of a neighbouring count
    if (f.outcome == EXPECT_INSERT) begin
      longint expected;
      longint sent;
      expected = correction_for(f.slot, int'(f.report.ts_count), f.start_lane);
      sent = 0;
      for (int k = 0; k < 8; k++) sent = (sent << 8) | longint'(f.out[22+k]);
      if (sent != expected) begin
        $error("frame %0d: correction %0d, expected %0d for the stamped count %0d", f.id, sent,
               expected, f.report.ts_count);
        errors++;
      end
      exact_checks++;
    end
  endfunction

  task automatic check_report(input wc_tx_stamp_t s);
    reports++;
    while (reports_due.size() > 0) begin
      tx_frame f = reports_due.pop_front();
      logic [COUNT_W-1:0] model;
      int difference;
      bit same;
      model = count_history[(f.stamp_edge-2)%HISTORY];
      difference = int'($signed(s.ts_count - model));
      same = difference >= -1 && difference <= 1 && s.sequence_id == {f.bytes[44], f.bytes[45]};
      if (same) begin
        if (s.msg_type != f.bytes[14][3:0] || s.major_sdo_id != f.bytes[14][7:4] ||
            s.domain_number != f.bytes[18] || s.ts_lane != LANE_W'(f.start_lane)) begin
          $error("frame %0d: report %p", f.id, s);
          errors++;
        end
        f.report   = s;
        f.reported = 1;
        if (f.done) check_flags(f);
        if (difference < 0) difference = -difference;
        if (difference > worst_ts_error) worst_ts_error = difference;
        return;
      end else if (!f.may_drop) begin
        $error("frame %0d (%0d bytes, lane %0d): report %p does not match (count model %0d)", f.id,
               f.bytes.size(), f.start_lane, s, model);
        errors++;
        return;
      end
    end
    $error("report with no frame: %p", s);
    errors++;
  endtask

  always @(posedge clk) begin
    if (rst_n && stamp_valid && stamp_ready) check_report(stamp);
  end

  // Reports withdrawn before they were taken, allowed only with tx_up low
  int reports_withdrawn = 0;

  c_report_withdrawn :
  cover property (@(posedge clk) disable iff (!rst_n) stamp_valid && !stamp_ready ##1 !stamp_valid)
    reports_withdrawn++;
  a_withdrawn_in_reset :
  assert property (@(posedge clk) disable iff (!rst_n)
      stamp_valid && !stamp_ready ##1 !stamp_valid |-> !tx_up)
  else errors++;

  // Core side: slot loads and clears
  slot_model_t loaded;
  bit slot_loaded_model = 0;

  function automatic slot_model_t random_slot(input logic [7:0] domain,
                                              input logic [15:0] sequence_id, input int ref_back);
    slot_model_t s;
    s.domain_number = domain;
    s.sequence_id = sequence_id;
    s.prepared = {$urandom(), $urandom()};
    if ($urandom_range(0, 3) == 0) s.prepared = longint'($urandom_range(0, 1 << 30)) - (1 << 29);
    s.step = 64'd145000 + $urandom_range(0, 2000);
    s.lane_term = 64'd209000 + $urandom_range(0, 2000);
    s.ref_count = int'(COUNT_W'(core_count - COUNT_W'(ref_back)));
    // Egress latency: mostly tens to hundreds of ns either way, at times the
    // register's full range
    s.latency = $urandom_range(0, 3) == 0 ? int'($urandom()) :
        int'($urandom_range(0, 1000 << 16)) - (200 << 16);
    return s;
  endfunction

  task automatic load_slot(input slot_model_t s);
    @(negedge clk);
    slot_valid = 1'b1;
    slot.domain = DOMAIN_W'($urandom());
    slot.domain_number = s.domain_number;
    slot.sequence_id = s.sequence_id;
    slot.prepared = s.prepared;
    slot.step = 32'(s.step);
    slot.ref_count = COUNT_W'(s.ref_count);
    slot.lane_term = 32'(s.lane_term);
    slot.latency = 32'(s.latency);
    do @(posedge clk); while (!slot_ready);
    #1;
    if (!slot_busy) begin
      $error("slot_busy low after the load");
      errors++;
    end
    @(negedge clk);
    slot_valid = 1'b0;
    slot = '0;
    loaded = s;
    slot_loaded_model = 1;
  endtask

  task automatic clear_slot();
    @(negedge clk);
    slot_clear = 1'b1;
    @(negedge clk);
    slot_clear = 1'b0;
    slot_loaded_model = 0;
  endtask

  task automatic wait_slot_free(input int limit);
    int waited = 0;
    while (slot_busy && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (slot_busy) begin
      $error("slot still busy after %0d core cycles", limit);
      errors++;
    end
  endtask

  // Watchdog
  initial begin
    #(64'd40_000_000_000);
    $fatal(1, "watchdog");
  end

  function automatic int lane_pick();
    return XGMII ? ($urandom_range(0, 1) ? 4 : 0) : 0;
  endfunction

  function automatic int min_gap();
    return XGMII ? 5 : 12;
  endfunction

  task automatic wait_line_idle();
    while (stream.size() > 0) @(posedge tx_clk);
    repeat (4) @(posedge tx_clk);
  endtask

  task automatic wait_frame_done(input tx_frame f);
    while (!f.done) @(posedge tx_clk);
  endtask

  task automatic wait_stamp(input tx_frame f);
    while (f.stamp_edge < 0) @(posedge tx_clk);
  endtask

  // Slot load, with time for the slot to reach the transmit side
  task automatic load_slot_ahead(input slot_model_t s);
    load_slot(s);
    repeat (15) @(posedge tx_clk);
  endtask

  // Frame sent and followed until it is out and the slot is free
  task automatic send_and_drain(input tx_frame f);
    send(f, min_gap());
    wait_frame_done(f);
    wait_slot_free(200);
  endtask

  // What a one-step Sync meets when the slot is empty: the fallback, or the
  // mark when its length hides the FCS
  function automatic expect_e expect_without_slot(input tx_frame f);
    int length;
    if (!f.one_step_sync()) return EXPECT_PASS;
    length = {f.bytes[16], f.bytes[17]};
    return (length >= 44 && length <= 1500) ? EXPECT_FALLBACK : EXPECT_BAD;
  endfunction

  task automatic send_random(input int count, input bit back_to_back);
    for (int i = 0; i < count; i++) begin
      tx_frame f;
      int length = ($urandom_range(0, 9) == 0) ? $urandom_range(20, 50) : $urandom_range(60, 300);
      f = make_frame(length, $urandom_range(0, 99) < 70, lane_pick());
      // Some random gPTP frames are turned into one-step Syncs
      if (f.gptp() && length > 46 && $urandom_range(0, 3) == 0) begin
        f.bytes[14][3:0] = 4'h0;
        f.bytes[20][1]   = 1'b0;
        if ($urandom_range(0, 1)) begin
          f.bytes[16] = 8'h00;
          f.bytes[17] = 8'($urandom_range(44, length - 14));
        end
      end
      f.expect_kind = expect_without_slot(f);
      send(f, back_to_back ? min_gap() : min_gap() + $urandom_range(0, 20));
    end
  endtask

  // One-step Sync sent against the slot the testbench holds
  function automatic tx_frame one_step_frame(input logic [7:0] domain,
                                             input logic [15:0] sequence_id, input bit fcs_good);
    int length;
    length = $urandom_range(0, 1) ? 76 : 44;
    if ($urandom_range(0, 5) == 0) length = $urandom_range(44, 300);
    return make_ptp(0, length, 0, domain, sequence_id, fcs_good, lane_pick());
  endfunction

  // Tests
  task automatic test_traffic();
    send_random(150, 1'b0);
    send_random(60, 1'b1);
  endtask

  // A mix of one-step cases, each with its own expectation
  task automatic test_onestep();
    for (int round = 0; round < 120; round++) begin
      tx_frame f;
      tx_frame other;
      slot_model_t s;
      logic [7:0] domain;
      logic [15:0] sequence_id;
      int scenario;
      domain = 8'($urandom_range(0, 3));
      sequence_id = 16'($urandom());
      scenario = $urandom_range(0, 12);
      wait_line_idle();
      case (scenario)
        // Slot loaded early, with its reference a little in the past
        0, 1, 2, 3: begin
          s = random_slot(domain, sequence_id, $urandom_range(0, 30));
          load_slot_ahead(s);
          // Back-to-back with another frame ahead of it now and then
          if ($urandom_range(0, 2) == 0) begin
            other = make_ptp($urandom_range(0, 1) ? 0 : 2, 44, 1, domain + 1, 16'($urandom()), 1,
                             lane_pick());
            other.expect_kind = EXPECT_PASS;
            send(other, min_gap());
          end
          f = one_step_frame(domain, sequence_id, $urandom_range(0, 7) != 0);
          f.expect_kind = EXPECT_INSERT;
          f.slot = s;
          send_and_drain(f);
        end
        // Empty slot
        4: begin
          f = one_step_frame(domain, sequence_id, 1);
          f.expect_kind = EXPECT_FALLBACK;
          send(f, min_gap());
          wait_frame_done(f);
        end
        // Slot of another domain
        5: begin
          s = random_slot(domain + 8'($urandom_range(1, 200)), sequence_id, 4);
          load_slot_ahead(s);
          f = one_step_frame(domain, sequence_id, 1);
          f.expect_kind = EXPECT_FALLBACK;
          send_and_drain(f);
        end
        // sequenceId that is not the slot's: the frame ends marked bad
        6: begin
          s = random_slot(domain, sequence_id, 3);
          if ($urandom_range(0, 1)) s.sequence_id[15:8] ^= 8'($urandom_range(1, 255));
          else s.sequence_id[7:0] ^= 8'($urandom_range(1, 255));
          load_slot_ahead(s);
          f = one_step_frame(domain, sequence_id, 1);
          f.expect_kind = EXPECT_INSERT;
          f.slot = s;
          send_and_drain(f);
        end
        // Reference count far ahead: the slot is not valid for this SFD
        7: begin
          s = random_slot(domain, sequence_id, -5000);
          load_slot_ahead(s);
          f = one_step_frame(domain, sequence_id, 1);
          f.expect_kind = EXPECT_FALLBACK;
          send_and_drain(f);
        end
        // Slot loaded after the frame's SFD
        8: begin
          s = random_slot(domain, sequence_id, 0);
          f = one_step_frame(domain, sequence_id, 1);
          f.expect_kind = EXPECT_FALLBACK;
          send(f, min_gap());
          wait_stamp(f);
          load_slot(s);
          wait_frame_done(f);
          repeat (20) @(posedge clk);
          if (slot_busy) begin
            clear_slot();
            wait_slot_free(100);
          end
        end
        // Cleared slot
        9: begin
          s = random_slot(domain, sequence_id, 3);
          load_slot(s);
          repeat ($urandom_range(0, 10)) @(posedge clk);
          clear_slot();
          wait_slot_free(100);
          f = one_step_frame(domain, sequence_id, 1);
          f.expect_kind = EXPECT_FALLBACK;
          send(f, min_gap());
          wait_frame_done(f);
        end
        // Clear once the frame has taken the slot: the insertion stands
        10: begin
          s = random_slot(domain, sequence_id, 3);
          load_slot_ahead(s);
          f = one_step_frame(domain, sequence_id, 1);
          f.expect_kind = EXPECT_INSERT;
          f.slot = s;
          send(f, min_gap());
          wait_stamp(f);
          repeat (XGMII ? 4 : 24) @(posedge tx_clk);
          clear_slot();
          wait_frame_done(f);
          wait_slot_free(200);
        end
        // messageLength that does not fit the frame, and non-gPTP frames
        12: begin
          s = random_slot(domain, sequence_id, 3);
          load_slot_ahead(s);
          f = one_step_frame(domain, sequence_id, 1);
          if ($urandom_range(0, 1)) begin
            // Frame longer or shorter than its messageLength says
            if ($urandom_range(0, 1))
              repeat ($urandom_range(1, 9)) f.bytes.push_back(8'($urandom()));
            else repeat ($urandom_range(1, 3)) void'(f.bytes.pop_back());
            f.fcs_known = 0;
            f.expect_kind = EXPECT_INSERT;
            f.slot = s;
          end else begin
            f.bytes[16]   = 8'($urandom_range(6, 255));
            f.expect_kind = EXPECT_BAD;
          end
          other = make_frame($urandom_range(60, 200), 0, lane_pick());
          other.expect_kind = EXPECT_PASS;
          send(other, min_gap());
          send(f, min_gap());
        end
        // A short gPTP frame, followed to its end, and a Sync starting in
        // lane 4 of the word that ends it (a gap below the minimum)
        11: begin
          s = random_slot(domain, sequence_id, 3);
          load_slot_ahead(s);
          other = make_frame($urandom_range(24, 40), 1, 0);
          other.bytes[14] = 8'h12;
          other.expect_kind = EXPECT_PASS;
          f = one_step_frame(domain, sequence_id, 1);
          f.expect_kind = EXPECT_INSERT;
          f.slot = s;
          if (XGMII) begin
            f.start_lane = 4;
            send(other, 0);
            while (lanes_queued % 8 > 3) push_lane(8'h07, 1'b1, 0, 0, 0);
          end else begin
            send(other, min_gap());
          end
          send_and_drain(f);
        end
      endcase
    end

    // A clear that reaches the slot around the cycle in which the frame takes
    // it, swept over that cycle. The slot's sequenceId differs from the
    // frame's, and a slot with the frame's sequenceId is loaded as soon as
    // slot_busy falls. The frame either falls back or takes the first slot
    // and is marked bad at its sequenceId. It must never leave good with the
    // first slot's correction.
    for (int delay = XGMII ? 0 : 8; delay <= (XGMII ? 6 : 26); delay++) begin
      tx_frame f;
      slot_model_t s;
      slot_model_t next;
      logic [7:0] domain;
      logic [15:0] sequence_id;
      domain = 8'($urandom_range(0, 3));
      sequence_id = 16'($urandom());
      wait_line_idle();
      s = random_slot(domain, sequence_id ^ 16'h0001, 3);
      next = random_slot(domain, sequence_id, 3);
      load_slot_ahead(s);
      f = make_ptp(0, 76, 0, domain, sequence_id, 1, lane_pick());
      f.expect_kind = EXPECT_EITHER;
      f.slot = s;
      send(f, min_gap());
      wait_stamp(f);
      repeat (delay) @(posedge tx_clk);
      clear_slot();
      while (slot_busy) @(posedge clk);
      next.ref_count = int'(core_count);
      load_slot(next);
      wait_frame_done(f);
      repeat (20) @(posedge clk);
      if (slot_busy) clear_slot();
      wait_slot_free(200);
    end

    wait_line_idle();
    repeat (100) @(posedge clk);
    if (fallback_pulses != fallbacks_expected) begin
      $error("%0d fallback pulses for %0d fallbacks", fallback_pulses, fallbacks_expected);
      errors++;
    end
    $display("one-step: %0d inserted (%0d against the stamped count), %0d fallbacks, %0d pulses",
             inserts_seen, exact_checks, fallbacks_seen, fallback_pulses);
    $display("FCS checked over %0d frames", fcs_checks);
    if (inserts_seen == 0 || fallbacks_seen == 0) begin
      $error("one-step cases not reached");
      errors++;
    end
  endtask

  // Transmit reset in mid-frame, then a frame in the first cycle after it
  // ends; then a core reset in mid-frame with the same pattern.
  task automatic test_resets();
    for (int round = 0; round < 6; round++) begin
      tx_frame hit;
      tx_frame first;
      tx_frame later;
      bit core = round % 2;
      wait_line_idle();
      repeat (10) @(posedge tx_clk);
      hit = make_frame(200, 1, lane_pick());
      hit.may_drop = 1;
      hit.expect_marked = !core;
      hit.reset_hit = 1;
      // In one transmit reset the core takes no report, so the reset meets
      // one on offer
      if (round == 2) ready_percent = 0;
      send(hit, min_gap());
      while (hit.stamp_edge < 0) @(posedge tx_clk);
      repeat ($urandom_range(2, XGMII ? 18 : 150)) @(posedge tx_clk);
      if (core) begin
        @(negedge clk);
        rst_n = 1'b0;
      end else begin
        @(negedge tx_clk);
        tx_rst_n = 1'b0;
        ready_percent = 70;
      end
      wait_line_idle();
      first = make_frame($urandom_range(60, 120), 1, lane_pick());
      first.may_drop = 1;
      first.expect_marked = !core;
      first.whole = !core;
      first.expect_kind = expect_without_slot(first);
      later = make_frame($urandom_range(60, 120), 1, lane_pick());
      later.expect_kind = expect_without_slot(later);
      if (core) begin
        @(negedge clk);
        rst_n = 1'b1;
        send(first, 30);
      end else begin
        @(posedge tx_clk);
        // The driver releases the reset as it puts out the first lane
        send(first, 30);
        release_tx_reset = 1;
      end
      send(later, min_gap());
      wait_line_idle();
      repeat (100) @(posedge clk);
    end
    send_random(20, 1'b1);
  endtask

  // Resets of each clock alone in the middle of a one-step Sync, then a
  // slot load in the first core cycle after the reset
  task automatic test_onestep_resets();
    for (int round = 0; round < 16; round++) begin
      tx_frame f;
      tx_frame next;
      slot_model_t s;
      logic [7:0] domain;
      logic [15:0] sequence_id;
      bit core;
      core = round % 2;
      domain = 8'($urandom_range(0, 3));
      sequence_id = 16'($urandom());
      wait_line_idle();
      s = random_slot(domain, sequence_id, 2);
      load_slot_ahead(s);
      f = one_step_frame(domain, sequence_id, 1);
      f.slot = s;
      f.may_drop = 1;
      // Now and then the core resets while the Sync still waits in the MAC,
      // and the shim has to fall back from its own state
      if (core && round % 4 == 1) begin
        @(negedge clk);
        rst_n = 1'b0;
        repeat (3) @(posedge tx_clk);
        f.expect_kind = expect_without_slot(f);
      end
      // and now and then it takes no report, so a transmit reset meets one
      // on offer
      if (round % 4 == 2) ready_percent = 0;
      send(f, min_gap());
      wait_stamp(f);
      // Within the frame, so the reset meets it in mid-frame
      repeat ($urandom_range(
          0, XGMII ? f.bytes.size() / 8 - 2 : f.bytes.size() - 4
      ))
      @(posedge tx_clk);
      if (core) begin
        // The shim keeps the frame correct with its own state: either the
        // insertion already taken, or the fallback
        if (rst_n) begin
          f.expect_kind = EXPECT_EITHER;
          @(negedge clk);
          rst_n = 1'b0;
        end
        wait_frame_done(f);
        repeat ($urandom_range(1, 20)) @(posedge clk);
        // A one-step Sync during the core reset falls back
        next = one_step_frame(domain, sequence_id + 1, 1);
        next.expect_kind = expect_without_slot(next);
        next.may_drop = 1;
        send(next, min_gap());
        wait_frame_done(next);
        @(negedge clk);
        rst_n = 1'b1;
      end else begin
        f.reset_hit = 1;
        f.expect_marked = 1;
        @(negedge tx_clk);
        tx_rst_n = 1'b0;
        ready_percent = 70;
        wait_line_idle();
        @(posedge tx_clk);
        next = make_frame($urandom_range(60, 120), 1, lane_pick());
        next.may_drop = 1;
        next.expect_marked = 1;
        next.whole = 1;
        next.reset_hit = 1;
        send(next, 30);
        release_tx_reset = 1;
      end
      // A load from the first core cycle after the reset waits until the
      // shim is up
      s = random_slot(domain, sequence_id + 2, 2);
      load_slot(s);
      wait_frame_done(next);
      repeat (15) @(posedge tx_clk);
      f = one_step_frame(domain, sequence_id + 2, 1);
      f.expect_kind = EXPECT_INSERT;
      f.slot = s;
      send_and_drain(f);
    end
    $display("one-step across resets: %0d inserted, %0d fallbacks", inserts_seen, fallbacks_seen);
  endtask

  task automatic finish_test();
    wait_line_idle();
    repeat (400) @(posedge clk);
    foreach (reports_due[i]) begin
      if (!reports_due[i].may_drop) begin
        $error("frame %0d: no report", reports_due[i].id);
        errors++;
      end
    end
    foreach (by_id[id]) begin
      tx_frame f = by_id[id];
      if (!f.done && f.out.size() > 0) begin
        $error("frame %0d: not checked", id);
        errors++;
      end
      if (f.expect_marked && (f.marked_lanes == 0 || f.clean_after_marked != 0 ||
                              (f.whole && f.clean_lanes != 0))) begin
        $error("frame %0d: %0d bytes marked, %0d clean before and %0d after the mark", id,
               f.marked_lanes, f.clean_lanes, f.clean_after_marked);
        errors++;
      end
    end
    $display("reports %0d, worst timestamp error %0d count(s), %0d withdrawn in a transmit reset",
             reports, worst_ts_error, reports_withdrawn);
    if (reports == 0) begin
      $error("no report");
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    else $error("%0d errors", errors);
    $finish;
  endtask

  initial begin
    string name;
    if (!$value$plusargs("test=%s", name)) name = "traffic";
    txd_in = '0;
    txc_in = '1;
    tx_en_in = 1'b0;
    tx_er_in = 1'b0;
    stamp_ready = 1'b0;
    repeat (5) @(posedge tx_clk);
    rst_n = 1'b1;
    tx_rst_n = 1'b1;
    repeat (20) @(posedge tx_clk);
    case (name)
      "traffic": test_traffic();
      "resets": test_resets();
      "onestep": test_onestep();
      "onestep_resets": test_onestep_resets();
      default: $fatal(1, "unknown test %s", name);
    endcase
    finish_test();
  end

endmodule
