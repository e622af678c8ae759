// Transaction-level reference model and scoreboard of the gPTP relay
`timescale 1ns / 1fs
package wc_model_pkg;
  import wc_tb_pkg::*;

  localparam int DIR_RX = 0;
  localparam int DIR_TX = 1;
  localparam int MAX_INST = 2;
  localparam int NUM_PORTS = 10;
  localparam int FIRST_XGMII = 8;
  localparam longint NS = SCALE;

  // Peer delay, as IEEE 802.1AS-2020 11.2.19.3.3 and 11.2.19.3.4 state it
  function automatic real neighbor_rate_ratio(longint t3_first, longint t4_first, longint t3_last,
                                              longint t4_last);
    return real'(t3_last - t3_first) / real'(t4_last - t4_first);
  endfunction

  function automatic real mean_link_delay(longint t1, longint t2, longint t3, longint t4,
                                          real nrr);
    return (real'(t4 - t1) * nrr - real'(t3 - t2)) / 2.0;
  endfunction

  // Two-step relay as the sync relay section states it (IEEE 802.1AS-2020 11.2.14.2.1 and
  // 11.2.15.2.3): r = sat32(c + n), correction = F + (1 + r/2^41)((e - i) + D/(1 + n/2^41)).
  // The correctionField of the two-step Sync itself is not used.
  function automatic longint sat32(longint value);
    if (value > 64'sd2147483647) return 64'sd2147483647;
    if (value < -64'sd2147483648) return -64'sd2147483648;
    return value;
  endfunction

  function automatic real relay_correction(longint follow_up_correction, real mld, real rate_n,
                                           longint rate_r, longint residence);
    real rate_ratio = 1.0 + real'(rate_r) / RATE_SCALE;
    real nrr = 1.0 + rate_n / RATE_SCALE;
    return real'(follow_up_correction) + rate_ratio * (real'(residence) + mld / nrr);
  endfunction

  // neighborRateRatio over a window of one exchange, as (ratio - 1) x 2^41
  function automatic real rate_offset_of(longint t3_first, longint t4_first, longint t3_last,
                                         longint t4_last);
    return real'((t3_last - t3_first) - (t4_last - t4_first)) * RATE_SCALE
        / real'(t4_last - t4_first);
  endfunction

  // Feasible window of the fixed timestamp latency of one port direction, in core cycles.
  // A timestamp is LocalClock at core cycle floor(kc - mu) for a constant mu; every sample
  // narrows the window, and a sample outside it is a jump of the timestamp path.
  class ts_window;
    real lo;
    real hi;
    int samples = 0;
    int jumps = 0;
    int worst_jump = 0;
    localparam real SLACK = 0.003;

    function void add(real kc, longint n);
      real a = kc - real'(n) - 1.0;
      real b = kc - real'(n);
      if (samples == 0) begin
        lo = a;
        hi = b;
      end else if (a > hi + SLACK || b < lo - SLACK) begin
        longint p_lo, p_hi;
        int distance;
        predict(kc, p_lo, p_hi);
        distance = int'(n < p_lo ? p_lo - n : n - p_hi);
        jumps++;
        if (distance > worst_jump) worst_jump = distance;
      end else begin
        if (a > lo) lo = a;
        if (b < hi) hi = b;
        if (lo > hi) begin
          real mid = (lo + hi) / 2.0;
          lo = mid;
          hi = mid;
        end
      end
      samples++;
    endfunction

    function void predict(real kc, output longint n_lo, output longint n_hi);
      n_lo = longint'($floor(kc - hi - SLACK));
      n_hi = longint'($ceil(kc - lo + SLACK)) - 1;
      if (jumps != 0) begin
        n_lo -= worst_jump;
        n_hi += worst_jump;
      end
    endfunction
  endclass

  class pdelay_exchange;
    int seq;
    real t1_pin;
    int t1_lane;
    real t4_pin;
    int t4_lane;
    longint t2;
    longint t3;
    int responses = 0;
    bit have_t3 = 0;
    bit [63:0] responder;
    bit first = 0;
    real rate_before = 0.0;
  endclass

  class sync_record;
    int port;
    int domain;
    int seq;
    bit one_step = 0;
    real t_pin;
    real t_point;
    real gap_bytes;
    int lane;
    longint correction;
    bit two_step;
    bit have_fup = 0;
    longint origin;
    longint fup_correction;
    int rate_offset;
    int time_base;
    bit [95:0] phase_change;
    int freq_change;
    real fup_pin;
    int relayed[NUM_PORTS];
    int follow_ups[NUM_PORTS];
    int one_step_relays[NUM_PORTS];
    bit discarded = 0;
  endclass

  class relay_record;
    int seq;
    int domain;
    bit two_step;
    real t_pin;
    int lane;
    real launch;
    sync_record upstream;
    bit fup_seen = 0;
    bit have_error = 0;
    real time_error;
    int inst;
    int port;
    int length;
    real gap_bytes;
    bit final_checked = 0;
  endclass

  // A Sync frame its MAC took, with the time its first beat was offered
  class take_record;
    int domain;
    int seq;
    real t_offered;
  endclass

  // Hop check left out on one port (or every port, -1) for a span a case moves the time on purpose
  class hop_window;
    int inst;
    int port;
    real from_ns;
    real until_ns;
    string reason;
  endclass

  class request_record;
    int seq;
    bit [63:0] clock;
    int port;
    int sdo;
    real t_pin;
    int lane;
    int responses = 0;
    int follow_ups = 0;
    real resp_pin;
    int resp_lane;
    bit final_checked = 0;
  endclass

  class scoreboard;
    // Topology and settings from the test
    real core_origin[MAX_INST];
    real core_period[MAX_INST];
    longint increment[MAX_INST];
    longint lclk_base[MAX_INST];
    longint latency[MAX_INST][NUM_PORTS][2];
    bit [63:0] clock_id[MAX_INST];
    real lclk_rate[MAX_INST];
    int peer_inst[MAX_INST][NUM_PORTS];
    bit [NUM_PORTS-1:0] master_mask[MAX_INST][4];
    bit [NUM_PORTS-1:0] slave_mask[MAX_INST][4];
    bit [NUM_PORTS-1:0] one_step_ports[MAX_INST];
    bit [NUM_PORTS-1:0] port_enabled[MAX_INST];
    real excluded_until[MAX_INST][NUM_PORTS];
    real excluded_from[MAX_INST][NUM_PORTS];
    real replace_from[MAX_INST][NUM_PORTS][$];
    real replace_until[MAX_INST][NUM_PORTS][$];
    real fup_timeout_ns = 125.0e6;
    int hop[MAX_INST];
    longint gm_epoch;
    real rate_tolerance = 2.0e-5;
    real latency_limit_ns = 1500.0;
    real hop_budget_ns = 10.0;
    bit check_hop_budget = 0;
    hop_window hop_windows[$];
    bit log_syncs = 0;
    relay_record sync_log[$];
    string phase = "";
    real pdelay_interval_ns = 0.0;
    real probe_bias_ns = 0.0;
    real interval_check_from = 1.0e30;
    real last_request_pin[MAX_INST][NUM_PORTS];
    bit check_latency = 0;
    bit check_relay_all = 1;
    int cmlds_sdo = 2;

    // syncReceiptTimeout of each instance and the log sync interval of each domain's slave port
    int sync_receipt_timeout[MAX_INST];
    int log_sync_interval[MAX_INST][4];

    // State
    ts_window window[MAX_INST][NUM_PORTS][2];
    request_record requests[MAX_INST][NUM_PORTS][$];
    pdelay_exchange outstanding[MAX_INST][NUM_PORTS];
    pdelay_exchange exchanges[MAX_INST][NUM_PORTS][$];
    sync_record upstream[MAX_INST][$];
    relay_record relays[MAX_INST][NUM_PORTS][$];
    take_record takes[MAX_INST][NUM_PORTS][$];
    bit restart[MAX_INST][NUM_PORTS];
    real relay_check_from = 0.0;

    // Last Sync each domain took from its slave port
    sync_record held[MAX_INST][4];

    // Results
    int errors = 0;
    int relay_checked = 0;
    int relay_unchecked = 0;
    int relay_exact = 0;
    int responses_checked = 0;
    int exchanges_done[MAX_INST][NUM_PORTS];
    int req_sent[MAX_INST][NUM_PORTS];
    int emitted[MAX_INST][NUM_PORTS][16];
    real worst_correction_error = 0.0;
    real widest_range = 0.0;
    real worst_latency[2][2];
    real worst_time_error[MAX_INST];
    real worst_hop_error[MAX_INST];
    int hop_errors_checked = 0;
    int hop_errors_waived = 0;
    real worst_waived_hop_error[MAX_INST];
    string worst_hop_text[MAX_INST];
    int one_step_checked = 0;
    int one_step_unchecked = 0;
    int fallbacks = 0;
    int two_step_on_one_step = 0;
    int one_step_lanes[2];
    int negative_corrections = 0;
    int rollover_residences = 0;
    int dump_fd = 0;
    int dump_count = 0;
    int error_prints = 0;
    string first_error = "";

    // Discards of the one-step receive rules: Sync discards by receiving port, and the last one
    // with every reason code it may carry (a bit per wc_cnt_reason_e code)
    int sync_discards[MAX_INST][NUM_PORTS];
    int last_discard_port[MAX_INST];
    int last_discard_type[MAX_INST];
    bit [31:0] last_discard_reasons[MAX_INST];

    // Syncs at the transmit pins per port: one-step, and two-step on a one-step port
    int one_step_sent[MAX_INST][NUM_PORTS];
    int two_step_sent[MAX_INST][NUM_PORTS];
    int last_sync_seq[MAX_INST][NUM_PORTS];

    // ONE_STEP_ENABLE as written over time, oldest first
    real one_step_change_time[MAX_INST][$];
    bit [NUM_PORTS-1:0] one_step_change_mask[MAX_INST][$];

    // End of the last frame at the pins of each port direction
    real line_end[MAX_INST][NUM_PORTS][2];

    // Timestamp samples of a port direction are left out while its latency register changes
    real sample_hold_from[MAX_INST][NUM_PORTS];
    real sample_hold_until[MAX_INST][NUM_PORTS];

    function new();
      foreach (core_period[i]) begin
        core_period[i] = 1000.0 / 450.0;
        increment[i] = LCLK_INC_RESET;
        lclk_base[i] = 0;
        lclk_rate[i] = 1.0;
        hop[i] = i + 1;
        for (int d = 0; d < 4; d++) begin
          master_mask[i][d] = 0;
          slave_mask[i][d] = 0;
        end
        one_step_ports[i] = 0;
        worst_hop_error[i] = 0.0;
        worst_waived_hop_error[i] = 0.0;
        worst_hop_text[i] = "";
        port_enabled[i] = 0;
        worst_time_error[i] = 0.0;
        // TIMEOUTS at its reset value, and the log sync interval every test configures
        sync_receipt_timeout[i] = 3;
        last_discard_port[i] = -1;
        last_discard_type[i] = -1;
        last_discard_reasons[i] = '0;
        for (int d = 0; d < 4; d++) log_sync_interval[i][d] = -12;
        for (int p = 0; p < NUM_PORTS; p++) begin
          peer_inst[i][p] = -1;
          excluded_from[i][p] = 1.0e30;
          excluded_until[i][p] = -1.0;
          exchanges_done[i][p] = 0;
          restart[i][p] = 1;
          last_request_pin[i][p] = -1.0e30;
          req_sent[i][p] = 0;
          latency[i][p][DIR_RX] = 0;
          latency[i][p][DIR_TX] = 0;
          one_step_sent[i][p] = 0;
          line_end[i][p][DIR_RX] = -1.0e30;
          line_end[i][p][DIR_TX] = -1.0e30;
          two_step_sent[i][p] = 0;
          last_sync_seq[i][p] = -1;
          sync_discards[i][p] = 0;
          sample_hold_from[i][p] = 1.0e30;
          sample_hold_until[i][p] = -1.0;
          for (int d = 0; d < 2; d++) window[i][p][d] = new();
        end
      end
      foreach (worst_latency[a, b]) worst_latency[a][b] = 0.0;
      one_step_lanes[0] = 0;
      one_step_lanes[1] = 0;
    endfunction

    function void fail(string text);
      errors++;
      if (first_error == "") first_error = text;
      if (error_prints < 40) $error("[scoreboard] %s", text);
      error_prints++;
    endfunction

    function void set_instance(int inst, real origin, real period, bit [63:0] id);
      core_origin[inst] = origin;
      core_period[inst] = period;
      clock_id[inst] = id;
      lclk_rate[inst] = real'(increment[inst]) / real'(SCALE) / period;
    endfunction

    // A write of ONE_STEP_ENABLE, as the testbench made it at time t
    function void one_step_write(int inst, bit [NUM_PORTS-1:0] mask, real t);
      one_step_change_time[inst].push_back(t);
      one_step_change_mask[inst].push_back(mask);
      one_step_ports[inst] = mask;
      while (one_step_change_time[inst].size() > 2 && one_step_change_time[inst][1] < t - 1.0e6) begin
        void'(one_step_change_time[inst].pop_front());
        void'(one_step_change_mask[inst].pop_front());
      end
    endfunction

    // ONE_STEP_ENABLE bit of a port was set at some time between two instants. Without a
    // history of writes the current value stands for the whole span.
    function bit one_step_during(int inst, int port, real from_ns, real until_ns);
      int n = one_step_change_time[inst].size();
      if (n == 0) return one_step_ports[inst][port];
      for (int k = 0; k < n; k++) begin
        real start = one_step_change_time[inst][k];
        real stop = k + 1 < n ? one_step_change_time[inst][k+1] : 1.0e30;
        if (one_step_change_mask[inst][k][port] && stop >= from_ns && start <= until_ns) return 1;
      end
      // The testbench opens the history with the value then in force, which also stands for the
      // time before it
      return one_step_change_mask[inst][0][port] && one_step_change_time[inst][0] > from_ns;
    endfunction

    function void exclude(int inst, int port, real from_ns, real until_ns);
      excluded_from[inst][port] = from_ns;
      excluded_until[inst][port] = until_ns;
    endfunction

    // Upstream Syncs received in a span may go unrelayed on a port whose MAC holds a Sync, since
    // a newer Sync replaces one that waits for the port's record. Every Sync the port does send
    // is still checked with its Follow_Up.
    function void allow_replace(int inst, int port, real from_ns, real until_ns);
      replace_from[inst][port].push_back(from_ns);
      replace_until[inst][port].push_back(until_ns);
    endfunction

    function bit may_replace(int inst, int port, real t);
      for (int k = 0; k < replace_from[inst][port].size(); k++)
        if (t >= replace_from[inst][port][k] && t <= replace_until[inst][port][k]) return 1;
      return 0;
    endfunction

    // A Sync frame the MAC of a port took, from the beats on its stream
    function void sync_taken(int inst, int port, int domain, int seq, real t_offered);
      take_record k = new();
      k.domain = domain;
      k.seq = seq;
      k.t_offered = t_offered;
      takes[inst][port].push_back(k);
      if (takes[inst][port].size() > 32) void'(takes[inst][port].pop_front());
    endfunction

    // Time at which the Sync now at the pins was first offered to its MAC, or the pin time when
    // no take is known
    function real offer_time(int inst, int port, int domain, int seq, real t_pin);
      for (int k = 0; k < takes[inst][port].size(); k++)
        if (takes[inst][port][k].domain == domain && takes[inst][port][k].seq == seq
            && takes[inst][port][k].t_offered <= t_pin) begin
          real t = takes[inst][port][k].t_offered;
          takes[inst][port].delete(k);
          return t;
        end
      return t_pin;
    endfunction

    // A port that goes down restarts its rate window and loses its pending exchange
    function void link_down(int inst, int port);
      exchanges[inst][port].delete();
      outstanding[inst][port] = null;
      restart[inst][port] = 1;
    endfunction

    function bit excluded(int inst, int port, real t);
      return t >= excluded_from[inst][port] && t <= excluded_until[inst][port];
    endfunction

    // Rate of the neighbor's LocalClock over this instance's; nodes keep ideal time
    function real true_nrr(int inst, int port);
      int peer = peer_inst[inst][port];
      real peer_rate = peer < 0 ? 1.0 : lclk_rate[peer];
      return peer_rate / lclk_rate[inst];
    endfunction

    function real cycle_position(int inst, real t);
      return (t - core_origin[inst]) / core_period[inst];
    endfunction

    function longint lane_term(int port, int lane);
      return port >= FIRST_XGMII ? longint'(lane) * LANE_STEP : 0;
    endfunction

    // Calibration sample from a timestamp the instance reported about its own port
    function void timestamp_sample(int inst, int port, int dir, real t_pin, int lane,
                                   longint reported);
      longint rest = reported - lclk_base[inst] - lane_term(port, lane) - latency[inst][port][dir];
      if (t_pin >= sample_hold_from[inst][port] && t_pin <= sample_hold_until[inst][port]) return;
      if (rest % increment[inst] != 0) begin
        fail($sformatf(
             "inst %0d port %0d %s timestamp %0d is not LocalClock plus the lane %0d term (off grid by %0d)",
             inst, port, dir == DIR_RX ? "rx" : "tx", reported, lane, rest % increment[inst]));
        return;
      end
      window[inst][port][dir].add(cycle_position(inst, t_pin), rest / increment[inst]);
      responses_checked++;
    endfunction

    function bit ready(int inst, int port, int dir);
      return window[inst][port][dir].samples >= 2;
    endfunction

    function bit calibrated();
      for (int i = 0; i < MAX_INST; i++)
        for (int p = 0; p < NUM_PORTS; p++)
          if (port_enabled[i][p] && (!ready(i, p, DIR_RX) || !ready(i, p, DIR_TX))) return 0;
      return 1;
    endfunction

    function void predict(int inst, int port, int dir, real t_pin, int lane, output longint lo,
                          output longint hi);
      longint n_lo, n_hi;
      window[inst][port][dir].predict(cycle_position(inst, t_pin), n_lo, n_hi);
      lo = lclk_base[inst] + n_lo * increment[inst] + lane_term(port, lane) + latency[inst][port][dir];
      hi = lclk_base[inst] + n_hi * increment[inst] + lane_term(port, lane) + latency[inst][port][dir];
    endfunction

    // Model meanLinkDelay and neighborRateRatio of one exchange, as ranges over the
    // uncertainty of the predicted timestamps. Exchange k uses exchange k-1 for its rate.
    function bit exchange_terms(int inst, int port, int k, output real mld_lo, output real mld_hi,
                                output real rate_lo, output real rate_hi);
      pdelay_exchange x, prev;
      longint t1_lo, t1_hi, t4_lo, t4_hi, p4_lo, p4_hi;
      if (!ready(inst, port, DIR_TX) || !ready(inst, port, DIR_RX)) return 0;
      x = exchanges[inst][port][k];
      predict(inst, port, DIR_TX, x.t1_pin, x.t1_lane, t1_lo, t1_hi);
      predict(inst, port, DIR_RX, x.t4_pin, x.t4_lane, t4_lo, t4_hi);
      rate_lo = x.rate_before;
      rate_hi = x.rate_before;
      // The design compares with the last exchange it found valid. One that it lost (a response
      // before its own report, say) looks valid here, so up to two older exchanges are also taken.
      for (int j = k - 1; j >= 0 && j >= k - 3 && !x.first; j--) begin
        real a, b;
        prev = exchanges[inst][port][j];
        predict(inst, port, DIR_RX, prev.t4_pin, prev.t4_lane, p4_lo, p4_hi);
        a = rate_offset_of(prev.t3, p4_lo, x.t3, t4_hi);
        b = rate_offset_of(prev.t3, p4_hi, x.t3, t4_lo);
        if (a > b) begin
          real swap = a;
          a = b;
          b = swap;
        end
        // A rate beyond 2^-10 of one is invalid (a neighbor that reloaded its clock, say), and
        // the rate published before it stays in use
        if ((a < -2147483648.0 || b > 2147483647.0) && j == k - 1) begin
          real m_lo, m_hi;
          if (k == 0 || !exchange_terms(inst, port, k - 1, m_lo, m_hi, a, b)) begin
            a = 0.0;
            b = 0.0;
          end
        end else if (a < -2147483648.0 || b > 2147483647.0) continue;
        if (j == k - 1 || a < rate_lo) rate_lo = a;
        if (j == k - 1 || b > rate_hi) rate_hi = b;
        if (exchanges[inst][port][j].first) break;
      end
      mld_lo = mean_link_delay(t1_hi, x.t2, x.t3, t4_lo, 1.0 + rate_lo / RATE_SCALE);
      mld_hi = mean_link_delay(t1_lo, x.t2, x.t3, t4_hi, 1.0 + rate_hi / RATE_SCALE);
      return 1;
    endfunction

    // Time at which timestamps of a port direction reach the next whole second
    function real next_second(int inst, int port, int dir, real after);
      return next_boundary(inst, port, dir, after, NS_PER_SEC * SCALE);
    endfunction

    // Time at which timestamps of a port direction reach the next whole multiple of a period
    function real next_boundary(int inst, int port, int dir, real after, longint period);
      ts_window w = window[inst][port][dir];
      real mu = (w.lo + w.hi) / 2.0;
      longint base = lclk_base[inst] + latency[inst][port][dir];
      longint now_flat = base + longint'($floor(cycle_position(inst, after) - mu)) * increment[inst];
      longint target = (now_flat / period + 1) * period;
      longint cycles = (target - base + increment[inst] - 1) / increment[inst];
      return core_origin[inst] + (real'(cycles) + mu) * core_period[inst];
    endfunction

    // Forget what a reset of the whole instance makes stale
    function void reset_instance(int inst);
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int d = 0; d < 2; d++) window[inst][p][d] = new();
        link_down(inst, p);
        requests[inst][p].delete();
        relays[inst][p].delete();
        takes[inst][p].delete();
      end
      upstream[inst].delete();
      for (int d = 0; d < 4; d++) held[inst][d] = null;
    endfunction

    function real gm_time(real t);
      return real'(gm_epoch) + t * real'(SCALE);
    endfunction

    // Frame dump for the pcap checker: the frame, then the fields tshark must show
    function void dump(int inst, int port, real t, input bytes_t data, ptp_msg m,
                       string extra);
      string line;
      if (dump_fd == 0) return;
      line = $sformatf("frame %0d %0d %0d %0d", dump_count, longint'(t * 1000.0), inst, port);
      $fwrite(dump_fd, "%s ", line);
      foreach (data[i]) $fwrite(dump_fd, "%02x", data[i]);
      $fwrite(dump_fd, "\n");
      if (m != null)
        $fwrite(dump_fd,
                "expect %0d ptp.v2.messagetype=%0d ptp.v2.sequenceid=%0d ptp.v2.domainnumber=%0d ptp.v2.majorsdoid=%0d ptp.v2.messagelength=%0d%s\n",
                dump_count, m.msg_type, m.seq, m.domain, m.major_sdo, m.length, extra);
      dump_count++;
    endfunction

    function void frame(int inst, int port, int dir, wire_frame f);
      ptp_msg m;
      bit exempt = excluded(inst, port, f.t_pin);
      string extra = "";
      // Timestamp point of the frame at the pins, where the time error is measured
      real launch = f.t_pin + rx_point_after_sfd_edge(port >= FIRST_XGMII, f.lane);
      // Idle bytes on the line ahead of a frame: 20 (gap and preamble) when it followed another
      // frame back to back
      real byte_ns = port >= FIRST_XGMII ? 0.8 : 8.0;
      real data_start = f.t_pin + (f.lane + 1) * (port >= FIRST_XGMII ? 0.8 : 0.0);
      real gap_bytes = (data_start - line_end[inst][port][dir]) / byte_ns;
      line_end[inst][port][dir] = data_start + f.data.size() * byte_ns;
      if (port >= FIRST_XGMII) begin
        // The port stamps the first destination byte, one word after the Start character and
        // in its lane (0 or 4), so the Start word and lane are the model's reference point
        f.t_pin = f.t_start;
        f.lane = f.start_lane;
      end
      if (dir == DIR_TX && f.error && !exempt)
        fail($sformatf("inst %0d port %0d sent a frame of %0d bytes with an error symbol, SFD at %0.1f ns, EtherType %04h",
                       inst, port, f.data.size(), f.t_pin, f.data.size() >= 14 ? get_be(f.data, 12, 2) : 0));
      // Frames the engine does not take need no FCS check on the receive side
      if (dir == DIR_RX && (f.data.size() < 14 || get_be(f.data, 12, 2) != ETHERTYPE_PTP)) return;
      if (!fcs_ok(f.data)) begin
        if (dir == DIR_TX && !exempt) fail($sformatf("inst %0d port %0d sent a frame with a bad FCS (%0d bytes)", inst, port, f.data.size()));
        return;
      end
      m = parse_frame(f.data);
      if (m == null) return;
      if (dir == DIR_TX) begin
        check_header(inst, port, m, f);
        emitted[inst][port][m.msg_type]++;
        if (!port_enabled[inst][port]) fail($sformatf("inst %0d port %0d is disabled but sent %s", inst, port, m.name()));
      end
      case (m.msg_type)
        T_PDELAY_REQ: if (dir == DIR_RX) responder_request(inst, port, m, f); else initiator_request(inst, port, m, f);
        T_PDELAY_RESP: if (dir == DIR_TX) responder_response(inst, port, m, f); else initiator_response(inst, port, m, f);
        T_PDELAY_RESP_FUP: if (dir == DIR_TX) responder_follow_up(inst, port, m, f); else initiator_follow_up(inst, port, m, f);
        T_SYNC: if (dir == DIR_RX) upstream_sync(inst, port, m, f, launch, gap_bytes); else extra = relayed_sync(inst, port, m, f, launch, gap_bytes);
        T_FOLLOW_UP: if (dir == DIR_RX) upstream_follow_up(inst, port, m, f); else relayed_follow_up(inst, port, m, f);
        default: ;
      endcase
      if (dir == DIR_TX && m.msg_type != T_FOLLOW_UP) dump(inst, port, f.t_pin, f.data, m, extra);
    endfunction

    function void check_header(int inst, int port, ptp_msg m, wire_frame f);
      // A one-step Sync carries the Follow_Up information TLV. The shim's fallback only sets
      // twoStepFlag, so a fallback Sync keeps that length.
      int expected_length = message_length(m.msg_type, m.msg_type == T_SYNC && !m.two_step());
      if (m.msg_type == T_SYNC && m.two_step() && m.length == 76
          && one_step_during(inst, port, f.t_pin - 100000.0, f.t_pin))
        expected_length = 76;
      if (m.version != 2) fail($sformatf("inst %0d port %0d %s versionPTP %0d", inst, port, m.name(), m.version));
      if (m.msg_type inside {T_SYNC, T_FOLLOW_UP, T_PDELAY_REQ, T_PDELAY_RESP, T_PDELAY_RESP_FUP}
          && m.length != expected_length)
        fail($sformatf("inst %0d port %0d %s messageLength %0d, expected %0d", inst, port, m.name(), m.length, expected_length));
      if (m.length + 18 > f.data.size())
        fail($sformatf("inst %0d port %0d %s messageLength %0d beyond the frame (%0d bytes)", inst, port, m.name(), m.length, f.data.size()));
      if (m.src_clock != clock_id[inst] || m.src_port != port + 1)
        fail($sformatf("inst %0d port %0d %s sourcePortIdentity %016h-%0d", inst, port, m.name(), m.src_clock, m.src_port));
      if (m.msg_type inside {T_SYNC, T_FOLLOW_UP} && (m.major_sdo != 1 || m.domain > 3))
        fail($sformatf("inst %0d port %0d %s majorSdoId %0d domain %0d", inst, port, m.name(), m.major_sdo, m.domain));
      if (m.msg_type inside {T_PDELAY_REQ, T_PDELAY_RESP, T_PDELAY_RESP_FUP} && m.domain != 0)
        fail($sformatf("inst %0d port %0d %s domainNumber %0d, Pdelay uses domain 0", inst, port, m.name(), m.domain));
    endfunction

    // Responder side: the instance answers a request it received
    function void responder_request(int inst, int port, ptp_msg m, wire_frame f);
      request_record r = new();
      if (!port_enabled[inst][port]) return;
      r.seq = m.seq;
      r.clock = m.src_clock;
      r.port = m.src_port;
      r.sdo = m.major_sdo;
      r.t_pin = f.t_pin;
      r.lane = f.lane;
      requests[inst][port].push_back(r);
      if (requests[inst][port].size() > 8) void'(requests[inst][port].pop_front());
    endfunction

    // Newest first: a requester that was reset starts its sequenceIds over, so an
    // older record can carry the same sequenceId and requester
    function request_record find_request(int inst, int port, ptp_msg m);
      for (int i = requests[inst][port].size() - 1; i >= 0; i--) begin
        request_record r = requests[inst][port][i];
        if (r.seq == m.seq && r.clock == m.req_clock && r.port == m.req_port) return r;
      end
      return null;
    endfunction

    function void responder_response(int inst, int port, ptp_msg m, wire_frame f);
      request_record r = find_request(inst, port, m);
      if (r == null) begin
        fail($sformatf("inst %0d port %0d Pdelay_Resp seq %0d for %016h-%0d matches no request received", inst, port, m.seq, m.req_clock, m.req_port));
        return;
      end
      r.responses++;
      if (r.responses > 1) fail($sformatf("inst %0d port %0d answered Pdelay_Req seq %0d twice", inst, port, m.seq));
      if (m.major_sdo != cmlds_sdo) fail($sformatf("inst %0d port %0d Pdelay_Resp majorSdoId %0d, expected %0d", inst, port, m.major_sdo, cmlds_sdo));
      if (!m.two_step()) fail($sformatf("inst %0d port %0d Pdelay_Resp without twoStepFlag", inst, port));
      r.resp_pin = f.t_pin;
      r.resp_lane = f.lane;
      timestamp_sample(inst, port, DIR_RX, r.t_pin, r.lane, m.ts_exact());
    endfunction

    function void responder_follow_up(int inst, int port, ptp_msg m, wire_frame f);
      request_record r = find_request(inst, port, m);
      if (r == null || r.responses == 0) begin
        fail($sformatf("inst %0d port %0d Pdelay_Resp_Follow_Up seq %0d has no Pdelay_Resp before it", inst, port, m.seq));
        return;
      end
      r.follow_ups++;
      if (r.follow_ups > 1) fail($sformatf("inst %0d port %0d sent two Pdelay_Resp_Follow_Up for seq %0d", inst, port, m.seq));
      timestamp_sample(inst, port, DIR_TX, r.resp_pin, r.resp_lane, m.ts_exact());
    endfunction

    // Initiator side: the instance measures its own link
    function void initiator_request(int inst, int port, ptp_msg m, wire_frame f);
      pdelay_exchange x = new();
      if (m.major_sdo != cmlds_sdo) fail($sformatf("inst %0d port %0d Pdelay_Req majorSdoId %0d, expected %0d", inst, port, m.major_sdo, cmlds_sdo));
      x.seq = m.seq;
      x.t1_pin = f.t_pin;
      x.t1_lane = f.lane;
      outstanding[inst][port] = x;
      req_sent[inst][port]++;
      // Interval timers never fire in a burst
      if (pdelay_interval_ns > 0.0 && f.t_pin - last_request_pin[inst][port] < 0.5 * pdelay_interval_ns
          && !excluded(inst, port, f.t_pin) && f.t_pin >= interval_check_from)
        fail($sformatf("inst %0d port %0d sent Pdelay_Req seq %0d %0.1f ns after the previous one, interval %0.1f ns",
                       inst, port, m.seq, f.t_pin - last_request_pin[inst][port], pdelay_interval_ns));
      last_request_pin[inst][port] = f.t_pin;
    endfunction

    function void initiator_response(int inst, int port, ptp_msg m, wire_frame f);
      pdelay_exchange x = outstanding[inst][port];
      if (x == null || m.seq != x.seq || m.req_clock != clock_id[inst] || m.req_port != port + 1) return;
      x.responses++;
      x.t4_pin = f.t_pin;
      x.t4_lane = f.lane;
      x.t2 = m.ts_exact();
      x.responder = m.src_clock;
    endfunction

    function void initiator_follow_up(int inst, int port, ptp_msg m, wire_frame f);
      pdelay_exchange x = outstanding[inst][port];
      if (x == null || m.seq != x.seq || x.responses == 0 || m.req_clock != clock_id[inst]
          || m.req_port != port + 1 || x.have_t3)
        return;
      x.t3 = m.ts_exact();
      x.have_t3 = 1;
      if (x.responses == 1) begin
        x.first = restart[inst][port];
        restart[inst][port] = 0;
        exchanges[inst][port].push_back(x);
        if (exchanges[inst][port].size() > 4) void'(exchanges[inst][port].pop_front());
        exchanges_done[inst][port]++;
      end
    endfunction

    // Sync relay
    function void upstream_sync(int inst, int port, ptp_msg m, wire_frame f, real point,
                                real gap_bytes);
      sync_record s = new();
      s.port = port;
      s.t_point = point;
      s.gap_bytes = gap_bytes;
      s.domain = m.domain;
      s.seq = m.seq;
      s.t_pin = f.t_pin;
      s.lane = f.lane;
      s.correction = m.correction;
      s.two_step = m.two_step();
      foreach (s.relayed[p]) begin
        s.relayed[p] = 0;
        s.follow_ups[p] = 0;
        s.one_step_relays[p] = 0;
      end
      // A one-step Sync carries what a Follow_Up would
      if (!s.two_step) begin
        s.one_step = 1;
        s.have_fup = 1;
        s.origin = m.ts_flat();
        s.fup_correction = m.correction;
        s.rate_offset = m.rate_offset;
        s.time_base = m.time_base;
        s.phase_change = m.phase_change;
        s.freq_change = m.freq_change;
        s.fup_pin = f.t_pin;
        if (!m.tlv_ok) fail($sformatf("inst %0d port %0d received one-step Sync seq %0d without the Follow_Up information TLV", inst, port, m.seq));
      end
      if (m.domain < 4 && slave_mask[inst][m.domain][port]) hold_sync(inst, port, s);
      upstream[inst].push_back(s);
      if (upstream[inst].size() > 16) begin
        sync_record old = upstream[inst].pop_front();
        final_relay_check(inst, old);
      end
    endfunction

    // Receipt timeout settings of an instance as written: syncReceiptTimeout, and the log sync
    // interval of the slave port of one domain
    function void receipt_settings(int inst, int timeout, int domain, int log_interval);
      sync_receipt_timeout[inst] = timeout;
      log_sync_interval[inst][domain] = log_interval;
    endfunction

    // The receipt timeout of a held Sync fires between one 2^-12 s tick before its nominal time
    // and one tick and one timer sweep (1.6 us) after it
    function real receipt_timeout_ns(int inst, int domain);
      return sync_receipt_timeout[inst] * 1.0e9 * 2.0 ** log_sync_interval[inst][domain];
    endfunction

    function real receipt_cleared_by(int inst, sync_record h);
      return h.t_pin + receipt_timeout_ns(inst, h.domain) + 1.0e9 / 4096.0 + 2000.0;
    endfunction

    // One-step receive: a one-step Sync from the slave port with the sequenceId of the domain's
    // held one-step Sync is a second look at it and is discarded, with RSN_FUP_DUPLICATE while
    // that Sync is paired and with RSN_FUP_LATE once its relay was cleared. It restarts no timer
    // and replaces nothing. Any other Sync from the slave port becomes the held one. A one-step
    // Sync pairs at its own second look, so a held one-step Sync is paired until its receipt
    // timeout or a change of the slave port clears it.
    function void hold_sync(int inst, int port, sync_record s);
      sync_record h = held[inst][s.domain];
      bit [31:0] reasons = '0;
      if (!s.one_step || h == null || !h.one_step || h.seq != s.seq) begin
        held[inst][s.domain] = s;
        return;
      end
      if (h.port != port || s.t_pin > receipt_cleared_by(inst, h))
        reasons[wc_pkg::RSN_FUP_LATE] = 1;
      else if (s.t_pin < h.t_pin + receipt_timeout_ns(inst, s.domain) - 1.0e9 / 4096.0)
        reasons[wc_pkg::RSN_FUP_DUPLICATE] = 1;
      else begin
        reasons[wc_pkg::RSN_FUP_LATE] = 1;
        reasons[wc_pkg::RSN_FUP_DUPLICATE] = 1;
      end
      s.discarded = 1;
      sync_discards[inst][port]++;
      last_discard_port[inst] = port;
      last_discard_type[inst] = T_SYNC;
      last_discard_reasons[inst] = reasons;
    endfunction

    // A Follow_Up pairs with the Sync of its sequenceId only while that Sync is held, so not once
    // a newer Sync of the domain came from the same port
    function void upstream_follow_up(int inst, int port, ptp_msg m, wire_frame f);
      bit newer = 0;
      for (int i = upstream[inst].size() - 1; i >= 0; i--) begin
        sync_record s = upstream[inst][i];
        if (s.discarded) continue;
        if (s.port == port && s.domain == m.domain && s.seq == m.seq) begin
          if (s.have_fup || newer) return;
          s.have_fup = 1;
          s.origin = m.ts_flat();
          s.fup_correction = m.correction;
          s.rate_offset = m.rate_offset;
          s.time_base = m.time_base;
          s.phase_change = m.phase_change;
          s.freq_change = m.freq_change;
          s.fup_pin = f.t_pin;
          return;
        end
        if (s.port == port && s.domain == m.domain) newer = 1;
      end
    endfunction

    // Follow_Up information TLV fields of a relayed frame against those of its upstream Sync
    function void check_time_base(int inst, int port, ptp_msg m, sync_record s);
      if (m.time_base != s.time_base || m.phase_change != s.phase_change || m.freq_change != s.freq_change)
        fail($sformatf("inst %0d port %0d %s seq %0d domain %0d gmTimeBaseIndicator %0d lastGmPhaseChange %024h scaledLastGmFreqChange %0d, upstream seq %0d has %0d %024h %0d",
                       inst, port, m.name(), m.seq, m.domain, m.time_base, m.phase_change, m.freq_change, s.seq,
                       s.time_base, s.phase_change, s.freq_change));
    endfunction

    // A master port relays the newest Sync of the domain from the slave port. A one-step port
    // relays a one-step Sync as one-step, or with twoStepFlag set and a Follow_Up when the
    // correction is not ready in time. A two-step upstream is always relayed two-step.
    function string relayed_sync(int inst, int port, ptp_msg m, wire_frame f, real launch,
                                 real gap_bytes);
      relay_record r = new();
      sync_record s = null;
      sync_record repeat_seen = null;
      string extra = "";
      int d = m.domain;
      real t_offered;
      if (!master_mask[inst][d][port]) begin
        fail($sformatf("inst %0d port %0d is not a master port of domain %0d but sent Sync seq %0d", inst, port, d, m.seq));
        return "";
      end
      // A MAC may hold a Sync while newer ones arrive, so the Sync was built for the newest
      // upstream Sync before it was offered to the MAC
      t_offered = offer_time(inst, port, d, m.seq, f.t_pin);
      for (int i = upstream[inst].size() - 1; i >= 0; i--)
        if (upstream[inst][i].t_pin < t_offered && upstream[inst][i].domain == d
            && slave_mask[inst][d][upstream[inst][i].port]) begin
          if (upstream[inst][i].discarded) begin
            if (repeat_seen == null) repeat_seen = upstream[inst][i];
            continue;
          end
          s = upstream[inst][i];
          break;
        end
      if (s == null) begin
        fail($sformatf("inst %0d port %0d sent Sync seq %0d of domain %0d with no Sync received before it", inst, port, m.seq, d));
        return "";
      end
      s.relayed[port]++;
      if (s.relayed[port] > 1 && repeat_seen != null)
        fail($sformatf("inst %0d port %0d relayed upstream Sync seq %0d of domain %0d again at %0.1f ns, after the one-step Sync that repeated its sequenceId at %0.1f ns, which is discarded",
                       inst, port, s.seq, d, f.t_pin, repeat_seen.t_pin));
      else if (s.relayed[port] > 1)
        fail($sformatf("inst %0d port %0d relayed upstream Sync seq %0d of domain %0d twice (again at %0.1f ns)", inst, port,
                       s.seq, d, f.t_pin));
      r.seq = m.seq;
      r.domain = d;
      r.two_step = m.two_step();
      r.t_pin = f.t_pin;
      r.lane = f.lane;
      r.launch = launch;
      r.upstream = s;
      r.inst = inst;
      r.port = port;
      r.length = m.length;
      r.gap_bytes = gap_bytes;
      if (log_syncs) sync_log.push_back(r);
      last_sync_seq[inst][port] = m.seq;
      if (one_step_during(inst, port, s.t_pin, f.t_pin)) begin
        if (m.two_step()) two_step_sent[inst][port]++;
        else one_step_sent[inst][port]++;
      end
      relays[inst][port].push_back(r);
      if (relays[inst][port].size() > 32) follow_up_check(inst, relays[inst][port].pop_front());
      begin
        real latency = f.t_pin - s.t_pin;
        int in_type = s.port >= FIRST_XGMII;
        int out_type = port >= FIRST_XGMII;
        if (latency > worst_latency[in_type][out_type]) worst_latency[in_type][out_type] = latency;
        if (check_latency && latency > latency_limit_ns)
          fail($sformatf("inst %0d relay latency port %0d to port %0d is %0.1f ns, limit %0.1f ns",
                         inst, s.port, port, latency, latency_limit_ns));
      end
      if (m.two_step()) begin
        if (one_step_during(inst, port, s.t_pin, f.t_pin) && s.one_step) begin
          if (m.length == 76) fallbacks++;
          else two_step_on_one_step++;
        end
        return "";
      end

      // One-step Sync at the pins: origin and TLV of the upstream, correction against the model
      if (!one_step_during(inst, port, s.t_pin, f.t_pin))
        fail($sformatf("inst %0d port %0d is a two-step port but sent one-step Sync seq %0d", inst, port, m.seq));
      if (!s.one_step)
        fail($sformatf("inst %0d port %0d sent one-step Sync seq %0d for two-step upstream Sync seq %0d", inst, port, m.seq, s.seq));
      if (!m.tlv_ok)
        fail($sformatf("inst %0d port %0d one-step Sync seq %0d lacks the Follow_Up information TLV", inst, port, m.seq));
      s.one_step_relays[port]++;
      if (port >= FIRST_XGMII) one_step_lanes[f.lane != 0]++;
      if (!s.have_fup) return "";
      if (m.ts_flat() != s.origin)
        fail($sformatf("inst %0d port %0d one-step Sync seq %0d originTimestamp %0d, upstream %0d", inst, port, m.seq, m.ts_flat() / SCALE, s.origin / SCALE));
      check_time_base(inst, port, m, s);
      extra = check_correction(inst, port, m, r, s);
      if (extra == "") one_step_unchecked++;
      else one_step_checked++;
      return {extra, $sformatf(" ptp.v2.flags.twostep=0 ptp.v2.sdr.origintimestamp.seconds=%0d ptp.v2.sdr.origintimestamp.nanoseconds=%0d",
                               m.ts_sec, m.ts_ns)};
    endfunction

    function void relayed_follow_up(int inst, int port, ptp_msg m, wire_frame f);
      relay_record r = null;
      sync_record s;
      string extra = "";
      for (int i = 0; i < relays[inst][port].size(); i++)
        if (relays[inst][port][i].seq == m.seq && relays[inst][port][i].domain == m.domain
            && relays[inst][port][i].two_step)
          r = relays[inst][port][i];
      if (r == null) begin
        fail($sformatf("inst %0d port %0d sent Follow_Up seq %0d with no two-step Sync of that seq sent", inst, port, m.seq));
        dump(inst, port, f.t_pin, f.data, m, "");
        return;
      end
      if (r.fup_seen) fail($sformatf("inst %0d port %0d sent a second Follow_Up for Sync seq %0d", inst, port, m.seq));
      r.fup_seen = 1;
      s = r.upstream;
      s.follow_ups[port]++;
      if (!m.tlv_ok) fail($sformatf("inst %0d port %0d Follow_Up seq %0d lacks the Follow_Up information TLV", inst, port, m.seq));
      if (!s.have_fup) begin
        fail($sformatf("inst %0d port %0d sent Follow_Up seq %0d before the upstream Follow_Up of seq %0d arrived", inst, port, m.seq, s.seq));
        return;
      end
      if (m.ts_flat() != s.origin)
        fail($sformatf("inst %0d port %0d Follow_Up seq %0d preciseOriginTimestamp %0d, upstream %0d", inst, port, m.seq, m.ts_flat() / SCALE, s.origin / SCALE));
      check_time_base(inst, port, m, s);
      extra = check_correction(inst, port, m, r, s);
      extra = {extra, $sformatf(" ptp.as.fu.gmTimeBaseIndicator=%0d ptp.as.fu.scaledLastGmFreqChange=%0d", s.time_base,
                                s.freq_change)};
      dump(inst, port, f.t_pin, f.data, m, extra);
    endfunction

    // The egress timestamp the model predicts holds the egress latency, so the latency is scaled
    // by the rate ratio with the rest of the residence. The design adds it unscaled to a one-step
    // correction, which the transmit specification allows for (20 ps for 100 ns at 200 ppm).
    function string check_correction(int inst, int port, ptp_msg m, relay_record r, sync_record s);
      longint in_lo, in_hi, out_lo, out_hi;
      real best_error = 1.0e30, best_low, best_high, rate_error_best = 1.0e30;
      real best_mld, best_nrr;
      longint best_r, best_r_lo, best_r_hi;
      int n = exchanges[inst][s.port].size();
      bit any = 0;
      if (!ready(inst, s.port, DIR_RX) || !ready(inst, port, DIR_TX) || n == 0) begin
        relay_unchecked++;
        return "";
      end
      predict(inst, s.port, DIR_RX, s.t_pin, s.lane, in_lo, in_hi);
      predict(inst, port, DIR_TX, r.t_pin, r.lane, out_lo, out_hi);

      // The lookup may see the last exchange or the one before it, depending on when the last
      // one ended. While the last one is being published, the lookup may also return its new
      // rate with the meanLinkDelay of the one before (peer delay specification, Lookups).
      for (int pair = 0; pair < 3; pair++) begin
        int rate_k = pair == 1 ? n - 2 : n - 1;
        int delay_k = pair == 0 ? n - 1 : n - 2;
        real mld_lo, mld_hi, rate_lo, rate_hi, other_lo, other_hi, low, high, error, rate_error;
        longint r_lo, r_hi;
        if (delay_k < 0) continue;
        if (!exchange_terms(inst, s.port, rate_k, mld_lo, mld_hi, rate_lo, rate_hi)) continue;
        if (delay_k != rate_k
            && !exchange_terms(inst, s.port, delay_k, mld_lo, mld_hi, other_lo, other_hi))
          continue;
        r_lo = sat32(s.rate_offset + longint'($floor(rate_lo)) - 2);
        r_hi = sat32(s.rate_offset + longint'($ceil(rate_hi)) + 2);
        low = relay_correction(s.fup_correction, mld_lo, rate_hi, r_lo, out_lo - in_hi);
        high = relay_correction(s.fup_correction, mld_hi, rate_lo, r_hi, out_hi - in_lo);
        if (low > high) begin
          real swap = low;
          low = high;
          high = swap;
        end
        low += probe_bias_ns * NS;
        high += probe_bias_ns * NS;
        error = real'(m.correction) < low ? low - real'(m.correction) :
            real'(m.correction) > high ? real'(m.correction) - high : 0.0;
        rate_error = m.rate_offset < r_lo ? real'(r_lo - m.rate_offset) :
            m.rate_offset > r_hi ? real'(m.rate_offset - r_hi) : 0.0;
        if (error + rate_error < best_error + rate_error_best) begin
          best_error = error;
          rate_error_best = rate_error;
          best_low = low;
          best_high = high;
          best_r = (r_lo + r_hi) / 2;
          best_r_lo = r_lo;
          best_r_hi = r_hi;
          best_mld = (mld_lo + mld_hi) / 2.0;
          best_nrr = (rate_lo + rate_hi) / 2.0;
        end
        any = 1;
      end
      if (!any) begin
        relay_unchecked++;
        return "";
      end
      if (best_high - best_low < 0.01 * NS) relay_exact++;
      if (best_high - best_low > widest_range) widest_range = best_high - best_low;
      if (best_error > worst_correction_error) worst_correction_error = best_error;
      if (best_error > real'(NS))
        fail($sformatf(
             "inst %0d port %0d %s seq %0d domain %0d correction %0.3f ns, model %0.3f to %0.3f ns (upstream seq %0d port %0d lane %0d after %0.0f idle bytes, F %0.3f ns)",
             inst, port, m.name(), m.seq, m.domain, real'(m.correction) / NS, best_low / NS, best_high / NS, s.seq,
             s.port, s.lane, s.gap_bytes, real'(s.fup_correction) / NS));
      if (rate_error_best > 0.0)
        fail($sformatf("inst %0d port %0d %s seq %0d cumulativeScaledRateOffset %0d, model %0d (%0.0f beyond its range)",
                       inst, port, m.name(), m.seq, m.rate_offset, best_r, rate_error_best));
      if (s.fup_correction < 0) negative_corrections++;
      if ((out_hi / (NS_PER_SEC * SCALE)) != (in_lo / (NS_PER_SEC * SCALE))) rollover_residences++;
      relay_checked++;
      hop_error(inst, port, m, r, s, (best_low + best_high) / 2.0,
                (real'(out_lo) + real'(out_hi) - real'(in_lo) - real'(in_hi)) / 2.0, best_mld, best_nrr,
                real'(best_r));
      return $sformatf(" ptp.v2.correction.ns@%0d..%0d ptp.as.fu.cumulativeScaledRateOffset@%0d..%0d",
                       longint'($floor(best_low / NS)) - 1, longint'($ceil(best_high / NS)) + 1,
                       best_r_lo, best_r_hi);
    endfunction

    // Time error at the SFD leaving the pins against the grandmaster, in total and for this hop
    // alone (less the error the upstream instance sent with the same Sync). The hop's error is
    // split into the terms that carry it: the link delay applied against the wire (with the
    // error of the incoming origin and correction), the residence timestamps against LocalClock
    // at the pins, the rate ratio over the residence, and the correction against the model.
    function void hop_error(int inst, int port, ptp_msg m, relay_record r, sync_record s,
                            real model_mid, real residence, real mld, real nrr_offset,
                            real rate_offset);
      real upstream_error = 0.0;
      real error, signed_error, ratio, pin_residence, link_term, stamp_term, rate_term, model_term;
      int peer = peer_inst[inst][s.port];
      string waived = "";
      r.time_error = real'(s.origin + m.correction) - gm_time(r.launch);
      r.have_error = 1;
      if (magnitude(r.time_error) > worst_time_error[inst]) worst_time_error[inst] = magnitude(r.time_error);
      if (peer >= 0) begin
        relay_record up = null;
        for (int k = 0; k < relays[peer][s.port].size(); k++)
          if (relays[peer][s.port][k].seq == s.seq && relays[peer][s.port][k].domain == s.domain
              && relays[peer][s.port][k].have_error)
            up = relays[peer][s.port][k];
        if (up == null) return;
        upstream_error = up.time_error;
      end
      signed_error = r.time_error - upstream_error;
      error = magnitude(signed_error);

      ratio = 1.0 + rate_offset / RATE_SCALE;
      pin_residence = r.launch - s.t_point;
      link_term = real'(s.origin + s.fup_correction) + ratio * mld / (1.0 + nrr_offset / RATE_SCALE)
          - gm_time(s.t_point) - upstream_error;
      stamp_term = ratio * (residence - pin_residence * lclk_rate[inst] * real'(SCALE));
      rate_term = (ratio * lclk_rate[inst] - 1.0) * pin_residence * real'(SCALE);
      model_term = real'(m.correction) - model_mid;

      foreach (hop_windows[k])
        if (hop_windows[k].inst == inst && (hop_windows[k].port < 0 || hop_windows[k].port == port
            || hop_windows[k].port == s.port)
            && ((r.launch >= hop_windows[k].from_ns && r.launch <= hop_windows[k].until_ns)
                || (s.t_point >= hop_windows[k].from_ns && s.t_point <= hop_windows[k].until_ns)))
          waived = hop_windows[k].reason;
      if (waived != "") begin
        hop_errors_waived++;
        if (error > worst_waived_hop_error[inst]) worst_waived_hop_error[inst] = error;
        return;
      end
      hop_errors_checked++;
      if (error > worst_hop_error[inst]) begin
        worst_hop_error[inst] = error;
        worst_hop_text[inst] = $sformatf(
            "%s: port %0d %s seq %0d domain %0d (upstream seq %0d on port %0d, out at %0.1f ns) %0.2f ns: link delay %0.2f, timestamps %0.2f, rate ratio %0.2f, correction against the model %0.2f",
            phase, port, m.name(), m.seq, m.domain, s.seq, s.port, r.launch, signed_error / NS,
            link_term / NS, stamp_term / NS, rate_term / NS, model_term / NS);
      end
      if (check_hop_budget && error > hop_budget_ns * NS)
        fail($sformatf("inst %0d port %0d %s seq %0d domain %0d: time error of this hop %0.2f ns, budget %0.1f ns (link delay %0.2f, timestamps %0.2f, rate ratio %0.2f, correction against the model %0.2f)",
                       inst, port, m.name(), m.seq, m.domain, signed_error / NS, hop_budget_ns,
                       link_term / NS, stamp_term / NS, rate_term / NS, model_term / NS));
    endfunction

    // Leave the hop check out on a port of an instance (every port, -1) from a time on, until
    // hop_waive_end closes the span
    function void hop_waive(int inst, int port, real from_ns, string reason);
      hop_window w = new();
      w.inst = inst;
      w.port = port;
      w.from_ns = from_ns;
      w.until_ns = 1.0e30;
      w.reason = reason;
      hop_windows.push_back(w);
    endfunction

    function void hop_waive_end(int inst, int port, real until_ns);
      foreach (hop_windows[k])
        if (hop_windows[k].inst == inst && hop_windows[k].port == port && hop_windows[k].until_ns >= 1.0e29) begin
          hop_windows[k].until_ns = until_ns;
          $display("[scoreboard] hop check left out on inst %0d port %0d from %0.1f to %0.1f us: %s", inst, port,
                   hop_windows[k].from_ns / 1000.0, until_ns / 1000.0, hop_windows[k].reason);
        end
    endfunction

    function real magnitude(real value);
      return value < 0.0 ? -value : value;
    endfunction

    // Every master port relays every upstream Sync that had time to go out
    function void final_relay_check(int inst, sync_record s);
      if (s.discarded || !check_relay_all || !slave_mask[inst][s.domain][s.port] || s.t_pin < relay_check_from) return;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (!master_mask[inst][s.domain][p] || excluded(inst, p, s.t_pin)) continue;
        if (s.relayed[p] == 0 && may_replace(inst, p, s.t_pin)) continue;
        if (s.relayed[p] == 0)
          fail($sformatf("inst %0d port %0d never relayed upstream Sync seq %0d of domain %0d received at %0.1f ns", inst, p,
                         s.seq, s.domain, s.t_pin));
        else if (s.have_fup && s.follow_ups[p] == 0 && s.one_step_relays[p] == 0)
          fail($sformatf("inst %0d port %0d relayed upstream Sync seq %0d of domain %0d but sent no Follow_Up for it", inst, p,
                         s.seq, s.domain));
      end
    endfunction

    // Every two-step Sync gets its own Follow_Up, unless its relay ended first: its upstream
    // Sync never paired (Follow_Up lost, or the Sync replaced while held), the Follow_Up came
    // near the Follow_Up timeout, or the port was left out for a clearing, a role change or a
    // reset
    function void follow_up_check(int inst, relay_record r);
      if (r.final_checked || !r.two_step || r.t_pin < relay_check_from
          || excluded(inst, r.port, r.t_pin) || !r.upstream.have_fup
          || r.upstream.fup_pin - r.upstream.t_pin > fup_timeout_ns - 1.0e9 / 4096.0)
        return;
      r.final_checked = 1;
      if (!r.fup_seen)
        fail($sformatf("inst %0d port %0d sent two-step Sync seq %0d of domain %0d at %0.1f ns (length %0d) and no Follow_Up for it",
                       inst, r.port, r.seq, r.domain, r.t_pin, r.length));
    endfunction

    function void drain(real now);
      for (int i = 0; i < MAX_INST; i++) begin
        while (upstream[i].size() != 0 && upstream[i][0].t_pin < now - 60000.0)
          final_relay_check(i, upstream[i].pop_front());
        for (int p = 0; p < NUM_PORTS; p++)
          for (int k = 0; k < relays[i][p].size(); k++)
            if (relays[i][p][k].t_pin < now - 60000.0) follow_up_check(i, relays[i][p][k]);
      end
    endfunction

    // Requests that had time to be answered were answered once, with a follow-up
    function void final_response_check(real now);
      for (int i = 0; i < MAX_INST; i++)
        for (int p = 0; p < NUM_PORTS; p++)
          for (int k = 0; k < requests[i][p].size(); k++) begin
            request_record r = requests[i][p][k];
            if (!port_enabled[i][p] || excluded(i, p, r.t_pin) || r.t_pin > now - 100000.0
                || r.final_checked)
              continue;
            r.final_checked = 1;
            // Only the latest request of a port is remembered, so a response whose report comes
            // after a newer request gets no follow-up
            if (r.responses == 1 && r.follow_ups == 0 && k + 1 < requests[i][p].size()
                && requests[i][p][k+1].t_pin < r.resp_pin + 3000.0)
              continue;
            if (r.responses != 1 || r.follow_ups != 1)
              fail($sformatf("inst %0d port %0d Pdelay_Req seq %0d at %0.1f ns got %0d responses and %0d follow-ups",
                             i, p, r.seq, r.t_pin, r.responses, r.follow_ups));
          end
    endfunction

    function void report(string label);
      $display("[scoreboard] %s: relayed Follow_Ups checked %0d (exact %0d, before calibration %0d), responder timestamps %0d",
               label, relay_checked, relay_exact, relay_unchecked, responses_checked);
      $display("[scoreboard] worst correction error beyond the model %0.3f ns, widest model range %0.3f ns, negative incoming corrections %0d, residences across a second %0d",
               worst_correction_error / NS, widest_range / NS, negative_corrections, rollover_residences);
      $display("[scoreboard] one-step Syncs checked %0d (before calibration %0d, lane 0 %0d, lane 4 %0d), fallbacks with twoStepFlag %0d, two-step Syncs on one-step ports %0d",
               one_step_checked, one_step_unchecked, one_step_lanes[0], one_step_lanes[1], fallbacks, two_step_on_one_step);
      $display("[scoreboard] worst relay latency ns: 1G->1G %0.1f, 1G->10G %0.1f, 10G->1G %0.1f, 10G->10G %0.1f",
               worst_latency[0][0], worst_latency[0][1], worst_latency[1][0], worst_latency[1][1]);
      for (int i = 0; i < MAX_INST; i++) begin
        string line = "";
        for (int p = 0; p < NUM_PORTS; p++)
          line = {line, $sformatf(" %0d:%0d/%0d/%0d/%0d", p, emitted[i][p][T_SYNC], emitted[i][p][T_FOLLOW_UP],
                                  emitted[i][p][T_PDELAY_REQ], emitted[i][p][T_PDELAY_RESP])};
        $display("[scoreboard] inst %0d sent Sync/Follow_Up/Pdelay_Req/Pdelay_Resp per port:%s", i, line);
        $display("[scoreboard] inst %0d time error of relayed Syncs against the grandmaster, worst %0.2f ns, of this hop alone %0.2f ns outside the waived spans, %0.2f ns inside them",
                 i, worst_time_error[i] / NS, worst_hop_error[i] / NS, worst_waived_hop_error[i] / NS);
        if (i == 0) $display("[scoreboard] hop errors checked %0d, left out in waived spans %0d", hop_errors_checked, hop_errors_waived);
        if (worst_hop_text[i] != "") $display("[scoreboard] inst %0d worst hop error, %s", i, worst_hop_text[i]);
        for (int p = 0; p < NUM_PORTS; p++)
          for (int d = 0; d < 2; d++)
            if (window[i][p][d].jumps != 0)
              $display("[scoreboard] inst %0d port %0d %s timestamp jumped %0d times, by up to %0d counts",
                       i, p, d ? "tx" : "rx", window[i][p][d].jumps, window[i][p][d].worst_jump);
      end
    endfunction
  endclass

  scoreboard sb;

  function automatic void sb_frame(int inst, int port, int dir, wire_frame f);
    if (sb != null) sb.frame(inst, port, dir, f);
  endfunction

endpackage
