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
    input logic                                take,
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
  logic [NP-1:0]               in_flight;
  logic [NP-1:0][DOMAIN_W-1:0] flight_domain;
  logic [NP-1:0][        15:0] flight_sequence;
  logic [NP-1:0]               reported;
  logic [NP-1:0]               dropped;
  logic [NP-1:0]               released;
  logic                        request_loaded;

  for (genvar m = 0; m < NP; m++) begin : g_track
    assign load_start[m] = slot_valid[m] && !load_waiting[m];
    assign reported[m] = sync_rpt_valid && sync_rpt_ready && rpt.port == PORT_W'(m) &&
        rpt.kind == TXK_SYNC && rpt.domain == flight_domain[m];
    assign dropped[m] = cpl_valid[m] && cpl_dropped[m] && cpl_tag[m][7:5] == 3'(TXK_SYNC) &&
        cpl_tag[m][4:3] == flight_domain[m];
    assign released[m] = reported[m] || dropped[m] || slot_clear[m];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_waiting    <= '0;
      in_flight       <= '0;
      flight_domain   <= '0;
      flight_sequence <= '0;
      request_loaded  <= 1'b0;
    end else begin
      load_waiting <= slot_valid & ~slot_ready;
      for (int m = 0; m < NP; m++) begin
        if (load_start[m]) begin
          in_flight[m]       <= 1'b1;
          flight_domain[m]   <= slot[m].domain;
          flight_sequence[m] <= slot[m].sequence_id;
        end else if (released[m]) begin
          in_flight[m] <= 1'b0;
        end
      end
      if (take || !sync_tx_valid) request_loaded <= 1'b0;
      else if (|load_start) request_loaded <= 1'b1;
    end
  end

  for (genvar m = 0; m < NP; m++) begin : g_prop
    // No load while the port's last one-step Sync is neither reported, dropped nor cleared
    s_one_in_flight :
    assert property (@(posedge clk) disable iff (!rst_n) load_start[m] |-> !in_flight[m]);

    s_load_free :
    assert property (@(posedge clk) disable iff (!rst_n)
        load_start[m] |-> !slot_busy[m] && port_up[m]);

    s_load_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        slot_valid[m] && !slot_ready[m] && tx_up[m] ##1 tx_up[m] |->
        slot_valid[m] && $stable(slot[m]));

    // A clear releases the Sync in flight, or follows the port going down
    s_clear_once :
    assert property (@(posedge clk) disable iff (!rst_n)
        slot_clear[m] |-> in_flight[m] || !port_up[m] || $fell(port_up[m]) ||
        !$past(port_up[m]));
  end

  s_loads_together :
  assert property (@(posedge clk) disable iff (!rst_n) request_loaded |-> !(|load_start));

endmodule
