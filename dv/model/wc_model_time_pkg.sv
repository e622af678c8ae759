// Domain clocks as anchors over LocalClock, and what they put on the pins: pulse edges, the
// time bus and event timestamps
`timescale 1ns / 1fs
package wc_model_time_pkg;

  localparam int MAX_INST = 4;
  localparam int MAX_DOMAINS = 4;
  localparam longint SCALE = 65536;
  localparam longint NS_PER_SEC = 1_000_000_000;
  // An edge whose instant lies within 0.02 ns of a cycle may come one cycle early or late
  localparam longint EDGE_SLACK = 1311;

  typedef logic signed [127:0] wide_t;

  function automatic wide_t flat(logic [47:0] sec, logic [31:0] ns, logic [15:0] frac);
    return (wide_t'(sec) * NS_PER_SEC + wide_t'(ns)) * SCALE + wide_t'(frac);
  endfunction

  // round(x / 2^k) as floor((x + 2^(k-1)) / 2^k)
  function automatic wide_t round_shift(wide_t x, int k);
    return (x + (wide_t'(1) <<< (k - 1))) >>> k;
  endfunction

  // D(t) = Ad + (t - Al) + round((t - Al) x Ar / 2^41), times in ns x 2^16
  class domain_clock;
    bit valid = 0;
    wide_t local_time;
    wide_t domain_time;
    longint rate;
    real stepped_at = -1.0e30;

    // The line before the last update, which a pulse output may still use for a while
    bit prev_valid = 0;
    wide_t prev_local_time;
    wide_t prev_domain_time;
    longint prev_rate;

    function void set(wide_t al, wide_t ad, longint ar, bit step);
      if (step) stepped_at = $realtime;
      prev_valid = valid;
      prev_local_time = local_time;
      prev_domain_time = domain_time;
      prev_rate = rate;
      valid = 1;
      local_time = al;
      domain_time = ad;
      rate = ar;
    endfunction

    function wide_t at(wide_t t);
      wide_t u = t - local_time;
      return domain_time + u + round_shift(u * wide_t'(rate), 41);
    endfunction

    function wide_t at_prev(wide_t t);
      wide_t u = t - prev_local_time;
      return prev_domain_time + u + round_shift(u * wide_t'(prev_rate), 41);
    endfunction
  endclass

  // State fed by the servo probes: LocalClock of the current cycle and the anchors in force
  domain_clock clocks[MAX_INST][MAX_DOMAINS];
  wide_t now[MAX_INST];
  bit now_valid[MAX_INST];
  longint increment[MAX_INST];

  // Running copy of the time-bus domain, kept by the domain-clock probes: the trim of its last
  // update that was not a reload, and what was checked, in units of 2^-40 ns for the distance
  longint copy_cycle[MAX_INST];
  longint copy_update_cycle[MAX_INST];
  int copy_trim[MAX_INST];
  bit copy_trim_known[MAX_INST];
  int updates_checked[MAX_INST];
  int trims_up[MAX_INST];
  int trims_down[MAX_INST];
  int reloads[MAX_INST];
  longint bus_cycles[MAX_INST];
  longint bus_mismatches[MAX_INST];
  longint worst_distance[MAX_INST];

  function automatic domain_clock clock_of(int inst, int d);
    if (clocks[inst][d] == null) clocks[inst][d] = new();
    return clocks[inst][d];
  endfunction

  function automatic bit ready(int inst, int d);
    return now_valid[inst] && clock_of(inst, d).valid;
  endfunction

  // Domain time at LocalClock now of the current cycle and of the cycle before
  function automatic wide_t domain_now(int inst, int d);
    return clock_of(inst, d).at(now[inst]);
  endfunction

  function automatic wide_t domain_before(int inst, int d);
    return clock_of(inst, d).at(now[inst] - wide_t'(increment[inst]));
  endfunction

  // A rising edge for domain time e belongs to the first cycle whose now reaches t(e). An
  // edge loaded before a servo update goes out from the old line, so either line is accepted.
  function automatic bit edge_on_time(int inst, int d, wide_t e);
    domain_clock c = clock_of(inst, d);
    wide_t t = now[inst];
    wide_t earlier = now[inst] - wide_t'(increment[inst]);
    if (c.at(t) >= e - EDGE_SLACK && c.at(earlier) < e + EDGE_SLACK) return 1;
    return c.prev_valid && c.at_prev(t) >= e - EDGE_SLACK && c.at_prev(earlier) < e + EDGE_SLACK;
  endfunction

  // Event timestamp: domain time of now at the capturing edge, the fraction dropped
  function automatic void event_time(int inst, int d, output longint sec, output longint ns);
    wide_t whole = domain_now(inst, d) / SCALE;
    sec = longint'(whole / NS_PER_SEC);
    ns = longint'(whole % NS_PER_SEC);
  endfunction

endpackage
