// Time arithmetic of the Sync relay testbench, in ns x 2^16 units
package tb_sync_pkg;
  import wc_pkg::*;

  typedef logic signed [127:0] units_t;

  localparam units_t NS_UNITS = 128'sd65536;
  localparam units_t SECOND_UNITS = 128'sd65536_000_000_000;
  localparam real TWO_41 = 2199023255552.0;

  function automatic units_t to_units(input wc_time_t t);
    return units_t'(t.sec) * SECOND_UNITS + units_t'(t.ns) * NS_UNITS + units_t'(t.frac);
  endfunction

  function automatic wc_time_t from_units(input units_t u);
    wc_time_t t;
    units_t   rest;
    t.sec  = 48'(u / SECOND_UNITS);
    rest   = u % SECOND_UNITS;
    t.ns   = 30'(rest / NS_UNITS);
    t.frac = 16'(rest % NS_UNITS);
    return t;
  endfunction

  function automatic units_t extend64(input logic [63:0] value);
    return units_t'(signed'(value));
  endfunction

  function automatic units_t extend32(input logic [31:0] value);
    return units_t'(signed'(value));
  endfunction

  function automatic real units_real(input units_t u);
    // Split so that the conversion never loses more than the double's own precision
    real high;
    high = real'(longint'(u >>> 32)) * 4294967296.0;
    return high + real'(longint'(u & 128'hFFFF_FFFF));
  endfunction

  function automatic wc_rate_t saturate_rate(input longint sum);
    if (sum > 64'sd2147483647) return 32'h7FFF_FFFF;
    if (sum < -64'sd2147483648) return 32'h8000_0000;
    return 32'(sum);
  endfunction

  // Relayed correction from the specification, in units
  function automatic real relay_correction(
      input units_t upstream_correction, input units_t residence, input units_t mean_link_delay,
      input wc_rate_t upstream_rate, input wc_rate_t neighbor_rate);
    real rate_ratio;
    real neighbor_ratio;
    rate_ratio = 1.0 + real'(signed'(saturate_rate(longint'(signed'(upstream_rate)) +
                                                   longint'(signed'(neighbor_rate))))) / TWO_41;
    neighbor_ratio = 1.0 + real'(signed'(neighbor_rate)) / TWO_41;
    return units_real(
        upstream_correction
    ) + rate_ratio * (units_real(
        residence
    ) + units_real(
        mean_link_delay
    ) / neighbor_ratio);
  endfunction

  // Correction at ingress given to the servo
  function automatic real ingress_correction(
      input units_t upstream_correction, input units_t mean_link_delay,
      input wc_rate_t upstream_rate, input wc_rate_t neighbor_rate);
    return relay_correction(upstream_correction, 0, mean_link_delay, upstream_rate, neighbor_rate);
  endfunction

  // Master ports of a domain, and those of them that are up and asCapable
  function automatic logic [MAX_PORTS-1:0] masters(input wc_role_vec_t role, input int domain,
                                                   input int num_ports);
    logic [MAX_PORTS-1:0] mask;
    mask = '0;
    for (int p = 0; p < num_ports; p++) mask[p] = role[domain][p] == ROLE_MASTER;
    return mask;
  endfunction

  function automatic logic [MAX_PORTS-1:0] eligible(
      input wc_role_vec_t role, input logic [MAX_PORTS-1:0] up, input logic [MAX_PORTS-1:0] capable,
      input int domain, input int num_ports);
    return masters(role, domain, num_ports) & up & capable;
  endfunction

endpackage
