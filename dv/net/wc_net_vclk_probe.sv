// Running copy of the time-bus domain as the domain-clock page defines it, held against the
// copy that one wc_vclk puts out in every cycle
`timescale 1ns / 1fs
module wc_net_vclk_probe
  import wc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input wc_regs_t regs,
    input wc_time_t now,
    input logic upd_valid,
    input logic upd_ready,
    input wc_vclk_update_t upd,
    input wc_time_t bus_time,
    input logic bus_valid
);
  import wc_model_time_pkg::*;

  int inst = -1;
  longint cycle = 0;
  bit valid = 0;
  int domain = 0;
  wide_t copy;
  wide_t increment;
  int trim = 0;
  int since_update = 0;
  longint reload_cycle = -10;

  initial begin
    automatic string path = $sformatf("%m");
    for (int k = 0; k + 5 < path.len(); k++)
      if (path.substr(k, k + 4) == "inst[") begin
        inst = int'(path.getc(k + 5)) - 48;
        break;
      end
  end

  function automatic wide_t flat40(wc_time_t t);
    return flat(t.sec, 32'(t.ns), t.frac) <<< 24;
  endfunction

  // increment = I0 x 2^24 + round(I0 x 2^24 x rate' / 2^41), ns x 2^40
  function automatic wide_t increment_of(logic [INCREMENT_W-1:0] i0, wc_rate_t rate);
    wide_t base = wide_t'(i0) <<< 24;
    return base + round_shift(base * wide_t'(rate), 41);
  endfunction

  always @(posedge clk) begin
    bit apply, reload;
    wide_t seen, want, distance;
    cycle++;
    if (inst >= 0) copy_cycle[inst] = cycle;
    if (!rst_n || inst < 0) begin
      valid = 0;
      if (inst >= 0) copy_trim_known[inst] = 0;
    end else begin
      apply = upd_valid && upd_ready && int'(upd.domain) == int'(regs.time_bus_domain);
      reload = apply && (upd.step || !valid || domain != int'(upd.domain));

      // The bus of this cycle; a reload may show in the cycle after its update only
      if (valid && !reload && domain == int'(regs.time_bus_domain)) begin
        seen = flat(bus_time.sec, 32'(bus_time.ns), bus_time.frac);
        want = copy >>> 24;
        if (bus_valid) begin
          bus_cycles[inst]++;
          if (seen - want > 1 || want - seen > 1) begin
            bus_mismatches[inst]++;
            if (bus_mismatches[inst] <= 5)
              $error("instance %0d: time bus %0d, running copy of the model %0d (units of 2^-16 ns)", inst,
                     seen, want);
          end
        end else if (cycle > reload_cycle + 3) begin
          bus_mismatches[inst]++;
          if (bus_mismatches[inst] <= 5)
            $error("instance %0d: bus_valid low while the copy holds domain %0d", inst, domain);
        end
        // Distance of the copy from the formula, a figure only
        if (cycle % 8 == 0 && clock_of(inst, domain).valid) begin
          distance = copy - (clock_of(inst, domain).at(flat(now.sec, 32'(now.ns), now.frac)) <<< 24);
          if (distance < 0) distance = -distance;
          if (distance > wide_t'(worst_distance[inst])) worst_distance[inst] = longint'(distance);
        end
      end else if (bus_valid && !reload && cycle > reload_cycle + 3) begin
        bus_mismatches[inst]++;
        if (bus_mismatches[inst] <= 5)
          $error("instance %0d: bus_valid high with domain %0d selected and the copy of %0s", inst,
                 regs.time_bus_domain, valid ? $sformatf("domain %0d", domain) : "none");
      end

      // Every update of the copy's domain that is not a reload sets the trim from the copy
      // cut to 16 fraction bits against Ad'
      if (apply && !reload) begin
        want = flat(upd.anchor.domain_time.sec, 32'(upd.anchor.domain_time.ns), upd.anchor.domain_time.frac);
        seen = copy >>> 24;
        trim = seen > want ? -1 : seen < want ? 1 : 0;
        if (trim > 0) trims_up[inst]++;
        else if (trim < 0) trims_down[inst]++;
        updates_checked[inst]++;
        copy_trim[inst] = trim;
        copy_trim_known[inst] = 1;
      end
      if (apply) begin
        increment = increment_of(regs.lclk_increment, upd.anchor.rate);
        since_update = 0;
        copy_update_cycle[inst] = cycle;
      end
      if (reload) begin
        copy = flat40(upd.anchor.domain_time);
        trim = 0;
        valid = 1;
        domain = int'(upd.domain);
        reload_cycle = cycle;
        reloads[inst]++;
        copy_trim_known[inst] = 0;
      end

      // Into the next cycle: the trim joins the increment two cycles after its update
      if (valid) copy += increment + (since_update >= 2 ? wide_t'(trim) : 0);
      since_update++;
    end
  end

endmodule

bind wc_vclk wc_net_vclk_probe vclk_probe (
    .clk(clk),
    .rst_n(rst_n),
    .regs(regs),
    .now(now),
    .upd_valid(upd_valid),
    .upd_ready(upd_ready),
    .upd(upd),
    .bus_time(bus_time),
    .bus_valid(bus_valid)
);
