// Core side of the one-step slot protocol as concurrent assertions, with the
// same tracking as the proof harness
module fv_slots_sva
  import wc_pkg::*;
#(
    parameter int unsigned NP = 2
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic             [NP-1:0]           port_up,
    input logic                                sync_tx_valid,
    input logic             [DOMAIN_W-1:0]     sync_tx_domain,
    input logic                                start,
    input logic             [NP-1:0]           start_load,
    input logic                                take,
    input logic             [NP-1:0]           sync_tlast,
    input logic             [NP-1:0]           cpl_valid,
    input logic             [NP-1:0][     7:0] cpl_tag,
    input logic             [NP-1:0]           cpl_dropped,
    input wc_tx_rpt_t                          rpt,
    input logic                                sync_rpt_valid,
    input logic                                sync_rpt_ready,
    input logic             [NP-1:0]           slot_valid,
    input wc_onestep_slot_t [NP-1:0]           slot,
    input logic             [NP-1:0]           slot_ready,
    input logic             [NP-1:0]           slot_busy,
    input logic             [NP-1:0]           slot_clear,
    input logic             [NP-1:0]           tx_up
);

  logic [NP-1:0]               load_waiting;
  logic [NP-1:0]               load_start;
  logic [NP-1:0]               load_begin;
  logic [NP-1:0]               in_flight;
  logic [NP-1:0][DOMAIN_W-1:0] flight_domain;
  logic [NP-1:0]               reported;
  logic [NP-1:0]               completed;
  logic [NP-1:0]               dropped;
  logic [NP-1:0]               released;
  logic [NP-1:0]               drop_waiting;
  logic [NP-1:0][         3:0] drop_age;
  logic                        request_loaded;
  logic [NP-1:0]               withdrawn;
  wc_onestep_slot_t [NP-1:0]                 offered;
  wc_onestep_slot_t [NP-1:0]   load_last;

  for (genvar m = 0; m < NP; m++) begin : g_track
    assign load_start[m] = slot_valid[m] && !load_waiting[m];
    assign load_begin[m] = start && start_load[m];
    assign reported[m] = sync_rpt_valid && sync_rpt_ready && rpt.port == PORT_W'(m) &&
        rpt.kind == TXK_SYNC && rpt.domain == flight_domain[m];
    assign completed[m] = cpl_valid[m] && cpl_tag[m][7:5] == 3'(TXK_SYNC) &&
        cpl_tag[m][4:3] == flight_domain[m];
    assign dropped[m] = in_flight[m] && completed[m] && cpl_dropped[m];
    assign released[m] = reported[m] || (completed[m] && !cpl_dropped[m]) || slot_clear[m];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_waiting   <= '0;
      in_flight      <= '0;
      flight_domain  <= '0;
      drop_waiting   <= '0;
      drop_age       <= '0;
      request_loaded <= 1'b0;
      withdrawn      <= '0;
      offered        <= '0;
      load_last      <= '0;
    end else begin
      load_waiting <= slot_valid & ~slot_ready;
      load_last    <= slot;
      for (int m = 0; m < NP; m++) begin
        if (slot_valid[m]) offered[m] <= slot[m];
        if (slot_ready[m] || take) withdrawn[m] <= 1'b0;
        else if (load_waiting[m] && !slot_valid[m]) withdrawn[m] <= 1'b1;

        if (load_begin[m]) begin
          in_flight[m]     <= 1'b1;
          flight_domain[m] <= sync_tx_domain;
        end else if (released[m]) begin
          in_flight[m] <= 1'b0;
        end
        if (released[m]) drop_waiting[m] <= 1'b0;
        else if (dropped[m]) drop_waiting[m] <= 1'b1;
        drop_age[m] <= drop_waiting[m] ? drop_age[m] + 4'd1 : 4'd0;
      end
      if (take || !sync_tx_valid) request_loaded <= 1'b0;
      else if (|load_start) request_loaded <= 1'b1;
    end
  end

  for (genvar m = 0; m < NP; m++) begin : g_prop
    // No load while the port's last one-step Sync is neither reported,
    // completed nor cleared
    s_one_in_flight :
    assert property (@(posedge clk) disable iff (!rst_n) load_begin[m] |-> !in_flight[m]);

    s_load_free :
    assert property (@(posedge clk) disable iff (!rst_n)
        load_start[m] |-> !slot_busy[m] && port_up[m]);

    s_load_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        slot_valid[m] && !slot_ready[m] && tx_up[m] ##1 tx_up[m] && port_up[m] |->
        slot_valid[m] && $stable(slot[m]));

    s_withdrawn_stable :
    assert property (@(posedge clk) disable iff (!rst_n) withdrawn[m] |-> slot[m] == offered[m]);

    // Every clear releases a load in flight, and a dropped Sync is released
    // within eight cycles
    s_clear_in_flight :
    assert property (@(posedge clk) disable iff (!rst_n) slot_clear[m] |-> in_flight[m]);

    s_drop_cleared :
    assert property (@(posedge clk) disable iff (!rst_n)
        dropped[m] && !released[m] |-> ##[1:8] released[m]);
  end

  s_loads_together :
  assert property (@(posedge clk) disable iff (!rst_n) request_loaded |-> !(|load_start));

endmodule
