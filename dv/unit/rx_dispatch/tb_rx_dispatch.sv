// Receive dispatch unit test
`timescale 1ps / 1ps
module tb_rx_dispatch;
  import wc_pkg::*;

  localparam wc_cfg_t CFG = WC_CFG_PRODUCT;
  localparam int NP = CFG.num_ports;
  localparam int ND = CFG.num_domains;
  localparam int PT_MAX = CFG.path_trace_entries;
  localparam int CLK_PS = 2222;
  localparam int WATCHDOG_CYCLES = 2_000_000;
  localparam logic [63:0] OWN_ID = 64'h0011_22FF_FE33_4455;
  localparam int C_SYNC = 0;
  localparam int C_PDELAY = 1;
  localparam int C_BMCA = 2;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  wc_regs_t regs;
  logic port_up[NP];
  logic in_valid[NP];
  wc_rx_word_t in_word[NP];
  logic in_ready[NP];
  wc_rx_msg_t msg;
  logic sync_valid;
  logic sync_ready;
  logic pdelay_valid;
  logic pdelay_ready;
  logic pdelay_hold;
  logic bmca_valid;
  logic bmca_ready;
  logic pt_valid;
  wc_pt_entry_t pt;
  logic cnt_valid;
  wc_cnt_evt_t cnt;
  logic cnt_ready;
  logic [NUM_IRQ-1:0] irq_set;

  always #(CLK_PS / 2) clk = ~clk;

  wc_rx_dispatch #(
      .CFG(CFG)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .regs        (regs),
      .port_up     (port_up),
      .in_valid    (in_valid),
      .in_word     (in_word),
      .in_ready    (in_ready),
      .msg         (msg),
      .sync_valid  (sync_valid),
      .sync_ready  (sync_ready),
      .pdelay_valid(pdelay_valid),
      .pdelay_ready(pdelay_ready),
      .pdelay_hold (pdelay_hold),
      .bmca_valid  (bmca_valid),
      .bmca_ready  (bmca_ready),
      .pt_valid    (pt_valid),
      .pt          (pt),
      .cnt_valid   (cnt_valid),
      .cnt         (cnt),
      .cnt_ready   (cnt_ready),
      .irq_set     (irq_set)
  );

  int errors = 0;
  longint unsigned cycle = 0;
  string test_name;

  // ---------------------------------------------------------------------------
  // Stimulus state

  wc_rx_word_t port_q[NP][$];
  bit presenting[NP];
  int gap[NP];
  int max_gap[NP];
  int words_popped[NP];

  int ready_pct[3];

  // Pdelay consumer that holds each offer, as wc_pdelay does while its job
  // runs, and takes it after hold_cycles
  bit hold_mode = 1'b0;
  int hold_phase = 0;
  int hold_left = 0;
  bit held_before = 1'b0;
  int held_withdrawn = 0;
  int held_offers = 0;
  longint unsigned stall_until[3];
  int cnt_ready_pct = 85;
  int cnt_hold = 0;

  // Expected results
  wc_rx_msg_t exp_msg[3][NP][$];
  wc_rx_msg_t exp_care[3][NP][$];
  logic [72:0] exp_pt[NP][$];
  // Each stream is tagged with its Announce, so that bmca can be shown to get
  // the entries of the message it is handed last
  int exp_pt_stream[NP][$];
  int exp_msg_stream[NP][$];
  int last_stream[NP];
  int next_stream = 0;
  int exp_cnt[int];
  int wild_down[NP];
  int exp_irq = 0;
  int seen_irq = 0;
  int delivered[3];
  int discarded = 0;
  int streamed = 0;

  // Frame under construction: message bytes, wire length and trailer
  byte unsigned fb[2048];
  int wire_len;
  int words_override;
  int bc_override;
  bit t_fcs_ok;
  bit t_truncated;
  bit t_overflow;
  bit t_rx_error;

  // ---------------------------------------------------------------------------
  // Byte helpers

  function automatic void put(int offset, int bytes, logic [95:0] value);
    for (int i = 0; i < bytes; i++) fb[offset+i] = value[8*(bytes-1-i)+:8];
  endfunction

  function automatic logic [95:0] get(int offset, int bytes);
    logic [95:0] value = '0;
    for (int i = 0; i < bytes; i++) value = (value << 8) | 96'(fb[offset+i]);
    return value;
  endfunction

  function automatic logic [63:0] rand64();
    return {$urandom(), $urandom()};
  endfunction

  function automatic int rand_range(int low, int high);
    return low + int'($urandom() % (high - low + 1));
  endfunction

  function automatic int key_of(int port, int msg_type, wc_cnt_kind_e kind, wc_cnt_reason_e reason);
    return (port << 16) | (msg_type << 8) | (int'(kind) << 5) | int'(reason);
  endfunction

  function automatic int consumer_of(int msg_type);
    case (msg_type)
      0, 8: return C_SYNC;
      2, 3, 10: return C_PDELAY;
      11, 12: return C_BMCA;
      default: return -1;
    endcase
  endfunction

  function automatic int min_len(int msg_type);
    case (msg_type)
      0: return 44;
      8: return 76;
      2, 3, 10: return 54;
      11: return 64;
      default: return 44;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Message builders. A valid message of the type with random contents; tests
  // then change fields in fb before emit.

  task automatic build(int msg_type, int domain_number);
    int len;
    int major;
    for (int i = 0; i < 2048; i++) fb[i] = 8'($urandom());
    case (msg_type)
      0: len = ($urandom() % 3 == 0) ? 76 : 44;
      8: len = 76;
      2, 3, 10: len = 54;
      11: len = 64;
      12: len = 60;
      default: len = 44;
    endcase
    major = (consumer_of(msg_type) == C_PDELAY && regs.cmlds_enable) ? 2 : 1;
    put(0, 1, 96'((major << 4) | msg_type));
    put(1, 1, 96'h12);
    put(2, 2, 96'(len));
    put(4, 1, 96'(domain_number));
    put(5, 1, 96'h00);
    put(6, 2, 96'($urandom() & 16'hFFFF));
    put(16, 4, 96'h0);
    // Senders that match our clockIdentity in one half only
    case ($urandom() % 8)
      0: put(20, 8, 96'({OWN_ID[63:32], ~OWN_ID[31:0]}));
      1: put(20, 8, 96'({~OWN_ID[63:32], OWN_ID[31:0]}));
      default: ;
    endcase
    // Sync with a TLV and every Follow_Up carry the information TLV, now and
    // then with a header that does not match
    if (len >= 76) begin
      put(44, 2, 96'h0003);
      put(46, 2, 96'd28);
      put(48, 3, 96'h0080C2);
      put(51, 3, 96'h000001);
      if ($urandom() % 6 == 0) put(51, 3, 96'h000002);
    end
    wire_len = (len < 46) ? 46 : len;
    if ($urandom() % 4 == 0) wire_len += rand_range(1, 9);
    words_override = -1;
    bc_override = -1;
    t_fcs_ok = 1'b1;
    t_truncated = 1'b0;
    t_overflow = 1'b0;
    t_rx_error = 1'b0;
  endtask

  // Announce with a path-trace TLV of the given number of entries
  task automatic build_announce(int domain_number, int entries, int loop_at);
    int len;
    build(11, domain_number);
    len = 68 + 8 * entries;
    put(2, 2, 96'(len));
    put(64, 2, 96'h0008);
    put(66, 2, 96'(8 * entries));
    for (int e = 0; e < entries; e++) begin
      logic [63:0] id = rand64();
      if (id == OWN_ID) id = ~id;
      if ($urandom() % 5 == 0) id = {OWN_ID[63:32], id[31:0] ^ 32'h1};
      if ($urandom() % 5 == 0) id = {id[63:32] ^ 32'h1, OWN_ID[31:0]};
      if (e == loop_at) id = OWN_ID;
      put(68 + 8 * e, 8, 96'(id));
    end
    wire_len = len;
  endtask

  // ---------------------------------------------------------------------------
  // Reference model, written from the receive specification

  function automatic int domain_index_of(int number);
    for (int d = 0; d < ND; d++) begin
      if (regs.domain_enable[d] && int'(regs.domain_number[d]) == number) return d;
    end
    return -1;
  endfunction

  task automatic emit(int port);
    int bc;
    int nwords;
    int len;
    int msg_type;
    int major;
    int minor;
    int version;
    int consumer;
    int domain;
    int path_len;
    int path_count;
    bit path_tlv;
    bit path_bad;
    bit loop;
    bit tlv;
    int stream;
    wc_cnt_reason_e reason;
    wc_rx_trailer_t trailer;
    wc_rx_word_t word;
    logic [19:0] ts_count;
    logic [2:0] ts_lane;

    bc = (bc_override >= 0) ? bc_override : wire_len;
    nwords = (words_override >= 0) ? words_override : (wire_len + 7) / 8;
    for (int i = wire_len; i < 8 * nwords + 8; i++) fb[i] = 8'h00;
    ts_count = 20'($urandom());
    ts_lane  = 3'($urandom());

    // Words and trailer
    for (int w = 0; w < nwords; w++) begin
      word.trailer = 1'b0;
      word.data = 64'(get(8 * w, 8));
      port_q[port].push_back(word);
    end
    trailer = '0;
    trailer.ts_count = ts_count;
    trailer.ts_lane = ts_lane;
    trailer.byte_count = 16'(bc);
    trailer.fcs_ok = t_fcs_ok;
    trailer.truncated = t_truncated;
    trailer.overflow = t_overflow;
    trailer.rx_error = t_rx_error;
    word.trailer = 1'b1;
    word.data = 64'(trailer);
    port_q[port].push_back(word);

    // Path-trace stream, taken from the words as the drain sees them
    msg_type = fb[0] & 15;
    loop = 1'b0;
    path_count = 0;
    stream = -1;
    if (nwords > 0 && msg_type == 11 && nwords > 8 && get(64, 2) == 96'h0008) begin
      path_count = int'(get(66, 2)) >> 3;
      if (path_count > 255) path_count = 255;
      for (int e = 0; e < path_count && 9 + e < nwords; e++) begin
        logic [63:0] id = 64'(get(68 + 8 * e, 8));
        int limit = (path_count > PT_MAX) ? PT_MAX : path_count;
        if (id == OWN_ID) loop = 1'b1;
        if (e < PT_MAX) begin
          if (stream < 0) stream = next_stream++;
          exp_pt[port].push_back({8'(e), id, e == limit - 1});
          exp_pt_stream[port].push_back(stream);
        end
      end
    end

    // Validation order
    len = int'(get(2, 2));
    major = fb[0] >> 4;
    version = fb[1] & 15;
    minor = fb[5];
    consumer = consumer_of(msg_type);
    path_len = int'(get(66, 2));
    path_tlv = msg_type == 11 && len >= 68 && get(64, 2) == 96'h0008;
    path_bad = path_tlv && (path_len % 8 != 0 || 68 + path_len > len);
    if (consumer == C_PDELAY) domain = (fb[4] == 0) ? 0 : -1;
    else domain = domain_index_of(fb[4]);

    reason = RSN_NONE;
    if (t_overflow) reason = RSN_OVERFLOW;
    else if (!t_fcs_ok || t_rx_error) reason = RSN_FCS;
    else if (t_truncated || nwords == 0 || nwords != (bc + 7) / 8) reason = RSN_TRUNCATED;
    else if (version != 2) reason = RSN_HEADER;
    else if (consumer < 0) reason = RSN_TYPE;
    else if (minor != 0 || major != ((consumer == C_PDELAY && regs.cmlds_enable) ? 2 : 1))
      reason = RSN_HEADER;
    else if (bc < len) reason = RSN_TRUNCATED;
    else if (len < min_len(msg_type) || path_bad) reason = RSN_LENGTH;
    else if (domain < 0) reason = RSN_DOMAIN;
    else if (get(20, 8) == 96'(OWN_ID)) reason = RSN_OWN;

    if (reason != RSN_NONE) begin
      int type_seen = (nwords == 0) ? 15 : msg_type;
      exp_cnt[key_of(port, type_seen, CNT_DISCARD, reason)] += 1;
      if (reason == RSN_OVERFLOW) exp_irq++;
      return;
    end

    // Expected message
    begin
      wc_rx_msg_t m;
      wc_body_sync_t body_sync;
      wc_body_pdelay_t body_pdelay;
      wc_body_announce_t body_announce;
      wc_rx_msg_t care;
      m = '0;
      care = '1;
      m.port = 4'(port);
      m.domain = 2'(domain);
      m.msg_type = wc_msg_type_e'(msg_type);
      m.major_sdo_id = 4'(major);
      m.domain_number = 8'(fb[4]);
      m.flags = 16'(get(6, 2));
      m.correction = 64'(get(8, 8));
      m.source_port_id.clock_identity = 64'(get(20, 8));
      m.source_port_id.port_number = 16'(get(28, 2));
      m.sequence_id = 16'(get(30, 2));
      m.log_interval = 8'(fb[33]);
      m.rx_ts.count = ts_count;
      m.rx_ts.lane = ts_lane;
      case (consumer)
        C_SYNC: begin
          body_sync = '0;
          body_sync.origin.sec = 48'(get(34, 6));
          body_sync.origin.ns = 32'(get(40, 4));
          tlv = len >= 76 && get(44, 2) == 96'h0003 && get(46, 2) == 96'd28 &&
              get(48, 3) == 96'h0080C2 && get(51, 3) == 96'h1;
          if (tlv) begin
            body_sync.tlv_present = 1'b1;
            body_sync.rate_offset = 32'(get(54, 4));
            body_sync.gm_time_base_indicator = 16'(get(58, 2));
            body_sync.last_gm_phase_change = 96'(get(60, 12));
            body_sync.scaled_last_gm_freq_change = 32'(get(72, 4));
          end
          m.body = body_sync;
        end
        C_PDELAY: begin
          body_pdelay = '0;
          body_pdelay.timestamp.sec = 48'(get(34, 6));
          body_pdelay.timestamp.ns = 32'(get(40, 4));
          body_pdelay.requesting_port_id.clock_identity = 64'(get(44, 8));
          body_pdelay.requesting_port_id.port_number = 16'(get(52, 2));
          m.body = body_pdelay;
        end
        default: begin
          if (msg_type == 11) begin
            body_announce = '0;
            body_announce.current_utc_offset = 16'(get(44, 2));
            body_announce.priority1 = 8'(fb[47]);
            body_announce.clock_quality = 32'(get(48, 4));
            body_announce.priority2 = 8'(fb[52]);
            body_announce.gm_identity = 64'(get(53, 8));
            body_announce.steps_removed = 16'(get(61, 2));
            body_announce.time_source = 8'(fb[63]);
            if (path_tlv) begin
              body_announce.path_entries = 8'((path_len / 8 > PT_MAX) ? PT_MAX : path_len / 8);
              body_announce.path_loop = loop;
              body_announce.path_overflow = path_len / 8 > PT_MAX;
            end
            m.body = body_announce;
          end else begin
            // Signaling: bytes 34 to 65, those past the received words undefined
            for (int i = 0; i < 32; i++) begin
              m.body[BODY_W-1-8*i-:8] = fb[34+i];
              if (34 + i >= 8 * nwords) care.body[BODY_W-1-8*i-:8] = 8'h00;
            end
          end
        end
      endcase
      exp_msg[consumer][port].push_back(m);
      exp_care[consumer][port].push_back(care);
      if (consumer == C_BMCA) exp_msg_stream[port].push_back(stream);
    end
  endtask

  // The last frame is expected to be discarded rather than delivered
  function automatic void forget_last(int consumer, int port);
    void'(exp_msg[consumer][port].pop_back());
    void'(exp_care[consumer][port].pop_back());
  endfunction

  // Lone trailer: a frame cut before its first word
  task automatic emit_empty(int port);
    build(0, 0);
    words_override = 0;
    wire_len = 0;
    t_truncated = 1'b1;
    emit(port);
  endtask

  // ---------------------------------------------------------------------------
  // Drivers and monitors, all on the falling edge. Inputs are driven first,
  // then the handshakes that the next rising edge will complete are sampled.

  function automatic bit ready_now(int consumer);
    if (cycle < stall_until[consumer]) return 1'b0;
    return int'($urandom() % 100) < ready_pct[consumer];
  endfunction

  function automatic void drive_hold();
    if (!hold_mode) begin
      pdelay_hold = 1'b0;
      hold_phase  = 0;
      return;
    end
    pdelay_ready = 1'b0;
    case (hold_phase)
      0: begin
        if (pdelay_valid) begin
          pdelay_hold = 1'b1;
          hold_left   = rand_range(5, 60);
          held_offers++;
          hold_phase = 1;
        end
      end
      1: begin
        if (!pdelay_valid) begin
          pdelay_hold = 1'b0;
          hold_phase  = 0;
        end else if (hold_left > 0) begin
          hold_left--;
        end else begin
          pdelay_ready = 1'b1;
          hold_phase   = 2;
        end
      end
      default: begin
        pdelay_hold = 1'b0;
        hold_phase  = 0;
      end
    endcase
  endfunction

  function automatic void drive_inputs();
    for (int p = 0; p < NP; p++) begin
      if (!presenting[p]) begin
        if (gap[p] > 0) gap[p]--;
        else if (port_q[p].size() > 0) presenting[p] = 1'b1;
      end
      in_valid[p] = presenting[p];
      in_word[p]  = presenting[p] ? port_q[p][0] : '0;
    end
  endfunction

  function automatic bit same_msg(wc_rx_msg_t got, wc_rx_msg_t want, wc_rx_msg_t care);
    return ((got ^ want) & care) === '0;
  endfunction

  function automatic void check_msg(int consumer);
    int port = int'(msg.port);
    if (port >= NP || exp_msg[consumer][port].size() == 0) begin
      $error("consumer %0d got an unexpected message from port %0d type %0h", consumer, port,
             msg.msg_type);
      errors++;
      return;
    end
    if (!same_msg(msg, exp_msg[consumer][port][0], exp_care[consumer][port][0])) begin
      $error("consumer %0d port %0d message mismatch\n got  %h\n want %h", consumer, port, msg,
             exp_msg[consumer][port][0]);
      errors++;
    end
    void'(exp_msg[consumer][port].pop_front());
    void'(exp_care[consumer][port].pop_front());
    delivered[consumer]++;
    if (consumer == C_BMCA) begin
      int stream;
      stream = exp_msg_stream[port].pop_front();
      if (stream >= 0 && last_stream[port] != stream) begin
        $error("port %0d: Announce handed over after the path-trace stream of a later one", port);
        errors++;
      end
    end
  endfunction

  always @(negedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: no end after %0d cycles", cycle);

    drive_inputs();
    sync_ready   = ready_now(C_SYNC);
    pdelay_ready = ready_now(C_PDELAY);
    bmca_ready   = ready_now(C_BMCA);
    if (held_before && !pdelay_valid) begin
      $error("a held Pdelay offer was withdrawn");
      held_withdrawn++;
      errors++;
    end
    drive_hold();
    held_before = pdelay_valid && pdelay_hold && !pdelay_ready;
    // Counter back-pressure comes in bursts of up to 24 cycles
    if (cnt_hold > 0) cnt_hold--;
    else if (cnt_ready_pct < 100 && $urandom() % 40 == 0) cnt_hold = rand_range(1, 24);
    cnt_ready = cnt_hold == 0 && int'($urandom() % 100) < cnt_ready_pct;

    #1;
    if (rst_n) begin
      for (int p = 0; p < NP; p++) begin
        if (in_valid[p] && in_ready[p]) begin
          void'(port_q[p].pop_front());
          presenting[p] = 1'b0;
          gap[p] = (max_gap[p] > 0) ? int'($urandom() % (max_gap[p] + 1)) : 0;
          words_popped[p]++;
        end
      end
      if (sync_valid && sync_ready) check_msg(C_SYNC);
      if (pdelay_valid && pdelay_ready) check_msg(C_PDELAY);
      if (bmca_valid && bmca_ready) check_msg(C_BMCA);

      if (cnt_valid && cnt_ready) begin
        int key;
        key = key_of(cnt.port, cnt.msg_type, cnt.kind, cnt.reason);
        if (cnt.kind == CNT_RX) begin
          if (exp_cnt.exists(key) && exp_cnt[key] > 0) exp_cnt[key] -= 1;
          else begin
            $error("unexpected CNT_RX port %0d type %0h", cnt.port, cnt.msg_type);
            errors++;
          end
        end else if (exp_cnt.exists(key) && exp_cnt[key] > 0) begin
          exp_cnt[key] -= 1;
          discarded++;
        end else if (wild_down[cnt.port] > 0 &&
                     (cnt.reason == RSN_LINK_DOWN || cnt.reason == RSN_TRUNCATED)) begin
          wild_down[cnt.port]--;
          discarded++;
        end else begin
          $error("unexpected counter event port %0d type %0h kind %s reason %s", cnt.port,
                 cnt.msg_type, cnt.kind.name(), cnt.reason.name());
          errors++;
        end
      end

      if (pt_valid) begin
        int port;
        port = int'(pt.port);
        if (port >= NP || exp_pt[port].size() == 0) begin
          $error("unexpected path-trace entry port %0d index %0d", port, pt.index);
          errors++;
        end else begin
          if ({pt.index, pt.clock_identity, pt.last} !== exp_pt[port][0]) begin
            $error("path-trace mismatch port %0d: got %h want %h", port, {
                   pt.index, pt.clock_identity, pt.last}, exp_pt[port][0]);
            errors++;
          end
          void'(exp_pt[port].pop_front());
          last_stream[port] = exp_pt_stream[port].pop_front();
          streamed++;
        end
      end

      if (irq_set[IRQ_RX_OVERFLOW]) seen_irq++;
      if ((irq_set & ~(NUM_IRQ'(1) << IRQ_RX_OVERFLOW)) != '0) begin
        $error("unexpected interrupt cause %b", irq_set);
        errors++;
      end
    end
  end

  // Every message that reaches a consumer is counted once as received
  always @(negedge clk) begin
    #2;
    if (rst_n) begin
      if (sync_valid && sync_ready) exp_cnt[key_of(msg.port, msg.msg_type, CNT_RX, RSN_NONE)] += 1;
      if (pdelay_valid && pdelay_ready)
        exp_cnt[key_of(msg.port, msg.msg_type, CNT_RX, RSN_NONE)] += 1;
      if (bmca_valid && bmca_ready) exp_cnt[key_of(msg.port, msg.msg_type, CNT_RX, RSN_NONE)] += 1;
    end
  end

  // ---------------------------------------------------------------------------
  // Test control

  function automatic int outstanding();
    int total = 0;
    for (int c = 0; c < 3; c++) for (int p = 0; p < NP; p++) total += exp_msg[c][p].size();
    for (int p = 0; p < NP; p++) total += exp_pt[p].size() + port_q[p].size() + wild_down[p];
    foreach (exp_cnt[key]) total += exp_cnt[key];
    return total;
  endfunction

  task automatic wait_idle(int limit);
    int waited = 0;
    while (outstanding() != 0 || cnt_valid) begin
      @(negedge clk);
      waited++;
      if (waited > limit) begin
        $error("%0d results still outstanding after %0d cycles", outstanding(), limit);
        report_outstanding();
        errors++;
        return;
      end
    end
    repeat (20) @(negedge clk);
  endtask

  function automatic void report_outstanding();
    for (int c = 0; c < 3; c++)
    for (int p = 0; p < NP; p++)
    if (exp_msg[c][p].size() != 0)
      $display("  consumer %0d port %0d: %0d messages", c, p, exp_msg[c][p].size());
    for (int p = 0; p < NP; p++) begin
      if (exp_pt[p].size() != 0) $display("  port %0d: %0d path entries", p, exp_pt[p].size());
      if (port_q[p].size() != 0) $display("  port %0d: %0d words unsent", p, port_q[p].size());
      if (wild_down[p] != 0) $display("  port %0d: %0d link-down events", p, wild_down[p]);
    end
    foreach (exp_cnt[key])
    if (exp_cnt[key] != 0)
      $display(
          "  counter port %0d type %0h kind %0d reason %0d: %0d",
          key >> 16,
          (key >> 8) & 255,
          (key >> 5) & 7,
          key & 31,
          exp_cnt[key]
      );
  endfunction

  function automatic void clear_expectations();
    for (int c = 0; c < 3; c++) begin
      for (int p = 0; p < NP; p++) begin
        exp_msg[c][p].delete();
        exp_care[c][p].delete();
      end
    end
    for (int p = 0; p < NP; p++) begin
      exp_pt[p].delete();
      exp_pt_stream[p].delete();
      exp_msg_stream[p].delete();
      last_stream[p] = -1;
      port_q[p].delete();
      presenting[p] = 1'b0;
      gap[p] = 0;
      wild_down[p] = 0;
    end
    exp_cnt.delete();
    exp_irq  = 0;
    seen_irq = 0;
  endfunction

  function automatic void default_regs();
    regs = '0;
    regs.clock_identity = OWN_ID;
    regs.cmlds_enable = 1'b1;
    regs.domain_enable = 4'b1111;
    regs.domain_number[0] = 8'd0;
    regs.domain_number[1] = 8'd1;
    regs.domain_number[2] = 8'd2;
    regs.domain_number[3] = 8'd3;
  endfunction

  function automatic void line_rate(bit fast);
    for (int p = 0; p < NP; p++) begin
      if (fast) max_gap[p] = 0;
      else max_gap[p] = CFG.xgmii_ports[p] ? 5 : 56;
    end
  endfunction

  task automatic reset_pulse(int cycles);
    @(negedge clk);
    #2;
    rst_n = 1'b0;
    clear_expectations();
    repeat (cycles) @(negedge clk);
    #2;
    rst_n = 1'b1;
  endtask

  // A random valid message of any consumer, on an enabled domain
  task automatic random_message(int port);
    int pick = rand_range(0, 9);
    int number = int'(regs.domain_number[rand_range(0, ND-1)]);
    if (domain_index_of(number) < 0) number = int'(regs.domain_number[0]);
    case (pick)
      0, 1: build(0, number);
      2, 3: build(8, number);
      4: build(2, 0);
      5: build(3, 0);
      6: build(10, 0);
      7: build_announce(number, rand_range(0, 12), ($urandom() % 4 == 0) ? rand_range(0, 12) : -1);
      8: build(11, number);
      default: build(12, number);
    endcase
  endtask

  // One of the discard rules, or none
  task automatic random_fault();
    case (rand_range(
        0, 40
    ))
      0: t_fcs_ok = 1'b0;
      1: t_rx_error = 1'b1;
      2: t_overflow = 1'b1;
      3: t_truncated = 1'b1;
      4: put(1, 1, 96'h13);
      5: put(0, 1, 96'((fb[0] & 8'h0F) | 8'h30));
      6: put(5, 1, 96'h01);
      7: put(0, 1, 96'((fb[0] & 8'hF0) | 96'(rand_range(4, 7))));
      8: put(0, 1, 96'((fb[0] & 8'hF0) | 8'h01));
      9: put(0, 1, 96'((fb[0] & 8'hF0) | 8'h0D));
      10: put(2, 2, 96'(min_len(fb[0] & 15) - 1));
      11: put(4, 1, 96'h7F);
      12: put(20, 8, 96'(OWN_ID));
      13: begin
        bc_override = wire_len + 8;
      end
      14: begin
        wire_len = rand_range(20, int'(get(2, 2)) - 1);
      end
      15: begin
        if ((fb[0] & 15) == 11 && get(2, 2) >= 68) put(66, 2, 96'(get(66, 2) + 8));
        else t_fcs_ok = 1'b0;
      end
      default: ;
    endcase
  endtask

  // ---------------------------------------------------------------------------
  // Scenarios

  task automatic test_random(int frames_per_port);
    for (int c = 0; c < 3; c++) ready_pct[c] = rand_range(30, 90);
    cnt_ready_pct = 70;
    for (int n = 0; n < frames_per_port; n++) begin
      for (int p = 0; p < NP; p++) begin
        if ($urandom() % 50 == 0) emit_empty(p);
        random_message(p);
        random_fault();
        emit(p);
      end
      if ($urandom() % 8 == 0) repeat (rand_range(0, 300)) @(negedge clk);
      if (n % 20 == 19) for (int c = 0; c < 3; c++) ready_pct[c] = rand_range(10, 100);
    end
    for (int c = 0; c < 3; c++) ready_pct[c] = 70;
    wait_idle(400_000);
  endtask

  // Sync held back for a long time while Pdelay and Announce keep flowing
  task automatic test_stall();
    int pdelay_before;
    int bmca_before;
    int pdelay_sent = 0;
    int bmca_sent = 0;
    ready_pct[C_SYNC]   = 60;
    ready_pct[C_PDELAY] = 60;
    ready_pct[C_BMCA]   = 60;
    line_rate(1'b0);
    stall_until[C_SYNC] = cycle + 60_000;
    pdelay_before = delivered[C_PDELAY];
    bmca_before = delivered[C_BMCA];
    for (int n = 0; n < 30; n++) begin
      for (int p = 0; p < NP; p++) begin
        if (p < 3) begin
          build(($urandom() % 2) ? 0 : 8, 0);
          emit(p);
        end
        build(2 + ($urandom() % 2), 0);
        emit(p);
        if (p >= 3) pdelay_sent++;
        build_announce(1, rand_range(1, 6), -1);
        emit(p);
        if (p >= 3) bmca_sent++;
      end
    end
    // Ports without Sync must drain completely while Sync is still stalled
    begin
      int others_left;
      do begin
        @(negedge clk);
        others_left = 0;
        for (int p = 3; p < NP; p++) begin
          others_left += exp_msg[C_PDELAY][p].size() + exp_msg[C_BMCA][p].size();
        end
      end while (others_left != 0 && cycle < stall_until[C_SYNC]);
      if (others_left != 0) begin
        $error("%0d Pdelay and Announce messages stuck behind a stalled Sync consumer",
               others_left);
        errors++;
      end
      if (delivered[C_PDELAY] - pdelay_before < pdelay_sent ||
          delivered[C_BMCA] - bmca_before < bmca_sent) begin
        $error("too few messages delivered during the stall");
        errors++;
      end
      if (exp_msg[C_SYNC][0].size() == 0) begin
        $error("the Sync stall did not hold any message back");
        errors++;
      end
      $display("stall: %0d Pdelay and %0d Announce delivered by cycle %0d, Sync stalled until %0d",
               delivered[C_PDELAY] - pdelay_before, delivered[C_BMCA] - bmca_before, cycle,
               stall_until[C_SYNC]);
    end
    wait_idle(400_000);
  endtask

  // Sync frames of ports 1 to 9 keep other work waiting while every Pdelay
  // offer of port 0 is held for 5 to 60 cycles. None may be withdrawn. The
  // first phase holds nothing and must see Pdelay offers withdrawn, so the
  // traffic does press on the offers.
  task automatic test_hold();
    int pdelay_before;
    int offers;
    int taken;
    int withdrawn;
    bit was_valid;
    cnt_ready_pct = 100;
    line_rate(1'b1);
    ready_pct = '{60, 0, 100};

    // Phase 1: no hold, a Pdelay consumer that never takes
    was_valid = 1'b0;
    offers = 0;
    for (int n = 0; n < 20; n++) begin
      for (int p = 1; p < NP; p++) begin
        build(0, 0);
        emit(p);
      end
    end
    build(2, 0);
    emit(0);
    repeat (3000) begin
      @(negedge clk);
      if (pdelay_valid && !was_valid) offers++;
      was_valid = pdelay_valid;
    end
    withdrawn = offers - 1;
    if (withdrawn < 1) begin
      $error("hold: a Pdelay offer that was not taken was never withdrawn (%0d offers)", offers);
      errors++;
    end

    // Phase 2: every offer held, then taken
    pdelay_before = delivered[C_PDELAY];
    hold_mode = 1'b1;
    for (int n = 0; n < 30; n++) begin
      for (int p = 1; p < NP; p++) begin
        build(0, 0);
        emit(p);
      end
      build(2 + ($urandom() % 2), 0);
      emit(0);
    end
    wait_idle(400_000);
    taken = delivered[C_PDELAY] - pdelay_before;
    hold_mode = 1'b0;
    if (taken != 31 || held_offers != taken || held_withdrawn != 0) begin
      $error("hold: %0d Pdelay taken of 31, %0d offers held, %0d held withdrawn", taken,
             held_offers, held_withdrawn);
      errors++;
    end
    $display("hold: %0d withdrawals without the hold; with it %0d Pdelay taken, %0d held withdrawn",
             withdrawn, taken, held_withdrawn);
  endtask

  // A refusing Sync consumer is passed over while a Pdelay frame waits
  task automatic test_refusal();
    int waited;
    int reoffers;
    int pdelay_before;
    bit was_valid;
    ready_pct = '{100, 100, 100};
    cnt_ready_pct = 100;
    line_rate(1'b1);
    stall_until[C_SYNC] = cycle + 1_000_000;

    // Sync of port 0 is offered and stays offered, as nothing else waits
    build(0, 0);
    emit(0);
    waited = 0;
    while (!sync_valid && waited < 2000) begin
      @(negedge clk);
      waited++;
    end
    if (!sync_valid) begin
      $error("the first Sync was never offered");
      errors++;
    end

    // Syncs of ports 1 to 6 queue up behind it in the slots
    for (int p = 1; p <= 6; p++) begin
      build(0, 0);
      emit(p);
    end
    repeat (300) @(negedge clk);
    if (!sync_valid) begin
      $error("the Sync offer was withdrawn with no other consumer waiting");
      errors++;
    end

    // The Pdelay frame of port 9 takes the next offer after the withdrawal.
    // One Sync offer in between is allowed, for the 64-cycle expiry that may
    // fall just after the withdrawal.
    pdelay_before = delivered[C_PDELAY];
    build(2, 0);
    emit(9);
    reoffers = 0;
    was_valid = 1'b1;
    waited = 0;
    while (delivered[C_PDELAY] == pdelay_before && waited < 5000) begin
      @(negedge clk);
      waited++;
      if (sync_valid && !was_valid) reoffers++;
      was_valid = sync_valid;
    end
    if (delivered[C_PDELAY] == pdelay_before) begin
      $error("the Pdelay frame was not delivered while Sync refused");
      errors++;
    end
    if (reoffers > 1) begin
      $error("Sync offered %0d times while a Pdelay frame waited after the withdrawal", reoffers);
      errors++;
    end
    $display("refusal: Pdelay delivered after %0d cycles, %0d Sync offers in between", waited,
             reoffers);

    stall_until[C_SYNC] = cycle;
    wait_idle(100_000);
  endtask

  // Every discard rule once per port, in directed form
  task automatic test_discards();
    ready_pct = '{80, 80, 80};
    for (int p = 0; p < NP; p++) begin
      for (int rule = 0; rule < 16; rule++) begin
        build(rule % 2 ? 0 : 3, 0);
        case (rule)
          0: t_fcs_ok = 1'b0;
          1: t_rx_error = 1'b1;
          2: t_overflow = 1'b1;
          3: t_truncated = 1'b1;
          4: put(1, 1, 96'h11);
          5: put(0, 1, 96'h41);
          6: put(0, 1, 96'h19);
          7: put(0, 1, 96'h1D);
          8: put(5, 1, 96'h80);
          9: put(2, 2, 96'd43);
          10: put(4, 1, 96'd9);
          11: put(20, 8, 96'(OWN_ID));
          12: bc_override = wire_len - 9;
          13: wire_len = 30;
          14: put(0, 1, 96'h1A);
          default: words_override = (wire_len + 7) / 8 + 1;
        endcase
        emit(p);
      end
      emit_empty(p);
      build_announce(0, 3, -1);
      put(66, 2, 96'd25);
      emit(p);
      build_announce(0, 3, -1);
      put(2, 2, 96'd84);
      emit(p);
      build(12, 0);
      put(2, 2, 96'd40);
      emit(p);
    end
    wait_idle(200_000);
    if (seen_irq != exp_irq || exp_irq == 0) begin
      $error("overflow interrupts: saw %0d, expected %0d", seen_irq, exp_irq);
      errors++;
    end
  endtask

  // Domain numbers mapped to indices, with gaps and disabled slots
  task automatic test_domains();
    ready_pct = '{70, 70, 70};
    regs.domain_number[0] = 8'd20;
    regs.domain_number[1] = 8'd0;
    regs.domain_number[2] = 8'd7;
    regs.domain_number[3] = 8'd20;
    regs.domain_enable = 4'b1101;
    for (int n = 0; n < 20; n++) begin
      for (int p = 0; p < NP; p++) begin
        int numbers[6] = '{20, 0, 7, 21, 127, 1};
        build((n % 2) ? 0 : 11, numbers[$urandom()%6]);
        emit(p);
      end
    end
    wait_idle(200_000);
    default_regs();
  endtask

  // Domain 0 disabled: peer delay must still reach wc_pdelay
  task automatic test_pdelay_domain0_off();
    int delivered_before = delivered[C_PDELAY];
    int sent = 0;
    ready_pct = '{70, 70, 70};
    regs.domain_enable = 4'b1110;
    for (int p = 0; p < NP; p++) begin
      build(2, 0);
      emit(p);
      build(3, 0);
      emit(p);
      build(10, 0);
      emit(p);
      sent += 3;
      build(0, 0);
      emit(p);
      build(0, 2);
      emit(p);
      build(3, 1);
      emit(p);
    end
    wait_idle(200_000);
    if (delivered[C_PDELAY] - delivered_before != sent) begin
      $error("domain 0 disabled: %0d of %0d Pdelay messages delivered",
             delivered[C_PDELAY] - delivered_before, sent);
      errors++;
    end
    default_regs();
  endtask

  // Common mean link delay service against instance-specific peer delay
  task automatic test_cmlds();
    ready_pct = '{70, 70, 70};
    for (int mode = 0; mode < 2; mode++) begin
      regs.cmlds_enable  = mode == 0;
      regs.domain_enable = (mode == 0) ? 4'b0110 : 4'b1111;
      for (int p = 0; p < NP; p++) begin
        for (int t = 0; t < 3; t++) begin
          int msg_type = (t == 0) ? 2 : (t == 1) ? 3 : 10;
          build(msg_type, 0);
          emit(p);
          build(msg_type, 0);
          put(0, 1, 96'((regs.cmlds_enable ? 8'h10 : 8'h20) | 8'(msg_type)));
          emit(p);
          build(msg_type, 0);
          put(5, 1, 96'h01);
          emit(p);
        end
        build(0, 1);
        put(0, 1, 96'h20);
        emit(p);
      end
      wait_idle(200_000);
    end
    default_regs();
  endtask

  // Long path traces: 100 entries with a loop at entry 100, then past the limit
  task automatic test_path_trace();
    ready_pct = '{70, 70, 70};
    line_rate(1'b0);
    for (int p = 0; p < NP; p++) begin
      build_announce(0, 100, 99);
      emit(p);
      build_announce(1, 100, -1);
      emit(p);
      build_announce(2, 130, 129);
      emit(p);
      build_announce(3, 179, 0);
      emit(p);
      build_announce(0, 128, -1);
      emit(p);
      build(8, 0);
      emit(p);
    end
    wait_idle(400_000);
    // Back-to-back Announces while bmca is held off: the second stream must
    // wait for the first message
    line_rate(1'b1);
    stall_until[C_BMCA] = cycle + 3000;
    for (int p = 0; p < NP; p++) begin
      build_announce(0, 3, -1);
      emit(p);
      build_announce(1, 4, 2);
      emit(p);
      build(2, 0);
      emit(p);
    end
    wait_idle(400_000);
    // The same at full rate on every port at once
    line_rate(1'b1);
    for (int p = 0; p < NP; p++) begin
      build_announce(0, 100, 99);
      emit(p);
      build_announce(1, 2, -1);
      emit(p);
    end
    wait_idle(400_000);
  endtask

  // Link down with frames held, dropped while down, and cut in mid-frame
  task automatic test_link_down();
    int port = 3;
    ready_pct = '{70, 70, 70};
    line_rate(1'b0);

    // Two Syncs held in their slots by a stalled consumer
    stall_until[C_SYNC] = cycle + 100_000;
    for (int i = 0; i < 2; i++) begin
      build(0, 0);
      emit(port);
      forget_last(C_SYNC, port);
      exp_cnt[key_of(port, 0, CNT_DISCARD, RSN_LINK_DOWN)] += 1;
    end
    while (port_q[port].size() != 0) @(negedge clk);
    repeat (200) @(negedge clk);
    port_up[port] = 1'b0;
    repeat (50) @(negedge clk);
    stall_until[C_SYNC] = cycle;

    // Frames that arrive while the port is down
    for (int i = 0; i < 3; i++) begin
      build(2, 0);
      emit(port);
      forget_last(C_PDELAY, port);
      exp_cnt[key_of(port, 15, CNT_DISCARD, RSN_LINK_DOWN)] += 1;
    end
    while (port_q[port].size() != 0) @(negedge clk);
    repeat (20) @(negedge clk);
    wait_idle(50_000);

    // Back up: both slots are free again
    port_up[port] = 1'b1;
    for (int i = 0; i < 4; i++) begin
      build(0, 0);
      emit(port);
    end
    wait_idle(50_000);

    // Down in mid-frame until after the trailer
    build(8, 0);
    emit(port);
    forget_last(C_SYNC, port);
    exp_cnt[key_of(port, 15, CNT_DISCARD, RSN_LINK_DOWN)] += 1;
    begin
      int start = words_popped[port];
      while (words_popped[port] < start + 3) @(negedge clk);
    end
    port_up[port] = 1'b0;
    while (port_q[port].size() != 0) @(negedge clk);
    repeat (20) @(negedge clk);
    port_up[port] = 1'b1;
    wait_idle(50_000);

    // Down in mid-frame and up again before the trailer: the rest is dropped
    // or taken as a cut frame
    build(8, 0);
    emit(port);
    forget_last(C_SYNC, port);
    wild_down[port] = 1;
    begin
      int start = words_popped[port];
      while (words_popped[port] < start + 3) @(negedge clk);
      port_up[port] = 1'b0;
      while (words_popped[port] < start + 5) @(negedge clk);
      port_up[port] = 1'b1;
    end
    wait_idle(50_000);
    for (int p = 0; p < NP; p++) begin
      build(3, 0);
      emit(p);
    end
    wait_idle(50_000);
  endtask

  // Core reset in mid-traffic, and a frame in the first cycle after it
  task automatic test_reset();
    line_rate(1'b1);
    ready_pct = '{50, 50, 50};
    for (int round = 0; round < 6; round++) begin
      for (int n = 0; n < 6; n++) begin
        for (int p = 0; p < NP; p++) begin
          random_message(p);
          emit(p);
        end
      end
      repeat (rand_range(20, 400)) @(negedge clk);
      reset_pulse(rand_range(1, 5));
      // The frame is offered in the first cycle out of reset
      build(3, 0);
      emit(round % NP);
      drive_inputs();
      for (int n = 0; n < 3; n++) begin
        for (int p = 0; p < NP; p++) begin
          random_message(p);
          emit(p);
        end
      end
      wait_idle(200_000);
    end
  endtask

  initial begin
    default_regs();
    for (int p = 0; p < NP; p++) begin
      port_up[p] = 1'b1;
      in_valid[p] = 1'b0;
      in_word[p] = '0;
      words_popped[p] = 0;
    end
    for (int c = 0; c < 3; c++) begin
      ready_pct[c]   = 100;
      stall_until[c] = 0;
      delivered[c]   = 0;
    end
    sync_ready = 1'b0;
    pdelay_ready = 1'b0;
    pdelay_hold = 1'b0;
    bmca_ready = 1'b0;
    cnt_ready = 1'b0;
    clear_expectations();
    line_rate(1'b0);
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";

    repeat (5) @(negedge clk);
    #2;
    rst_n = 1'b1;
    repeat (3) @(negedge clk);

    case (test_name)
      "random": begin
        test_random(40);
        line_rate(1'b1);
        test_random(40);
      end
      "stall": test_stall();
      "refusal": test_refusal();
      "hold": test_hold();
      "discards": test_discards();
      "domains": test_domains();
      "pdelay_domain0_off": test_pdelay_domain0_off();
      "cmlds": test_cmlds();
      "path_trace": test_path_trace();
      "link_down": test_link_down();
      "reset": test_reset();
      default: begin
        $error("unknown test %s", test_name);
        errors++;
      end
    endcase

    wait_idle(100_000);
    $display("%s: delivered sync %0d pdelay %0d bmca %0d, discarded %0d, path entries %0d",
             test_name, delivered[C_SYNC], delivered[C_PDELAY], delivered[C_BMCA], discarded,
             streamed);
    if (test_name != "discards" && delivered[C_SYNC] + delivered[C_PDELAY] + delivered[C_BMCA] == 0)
    begin
      $error("nothing was delivered");
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
