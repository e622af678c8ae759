// Pairing properties of wc_sync as concurrent assertions
module fv_sync_sva
  import wc_pkg::*;
#(
    parameter int unsigned NP = 2,
    parameter int unsigned ND = 2,
    parameter bit UNIT_CHECKS = 1
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      tx_valid,
    input wc_tx_req_t                tx,
    input logic                      tx_ready,
    input logic                      rpt_valid,
    input wc_tx_rpt_t                rpt,
    input logic                      rpt_ready,
    input logic                      rx_valid,
    input logic                      rx_ready,
    input logic                      timeout_taken,
    input logic       [DOMAIN_W-1:0] timeout_domain,
    input logic                      relay_start,
    input logic       [DOMAIN_W-1:0] relay_domain,
    input logic       [  PORT_W-1:0] watch_port,
    input logic       [DOMAIN_W-1:0] watch_domain,
    input logic       [        15:0] watch_sequence
);

  wc_tx_body_fup_t fup_body;
  logic fup_taken;
  logic fup_watched;
  logic report_watched;
  logic [ND-1:0] fup_domain;
  logic [ND-1:0] relay_sync;

  assign fup_body = wc_tx_body_fup_t'(tx.body[$bits(wc_tx_body_fup_t)-1:0]);
  assign fup_taken = tx_valid && tx_ready && tx.kind == TXK_FOLLOW_UP;
  assign fup_watched = fup_taken && tx.port_mask[watch_port] && tx.domain == watch_domain &&
      fup_body.sequence_id == watch_sequence;
  assign report_watched = rpt_valid && rpt_ready && !rpt.dropped && rpt.two_step &&
      rpt.kind == TXK_SYNC && rpt.port == watch_port && rpt.domain == watch_domain &&
      rpt.sequence_id == watch_sequence;

  always_comb begin
    for (int d = 0; d < ND; d++) begin
      fup_domain[d] = fup_taken && tx.domain == DOMAIN_W'(d);
      relay_sync[d] = relay_start && relay_domain == DOMAIN_W'(d);
    end
  end

  // Report of the watched relay and its ref_id
  logic reported;
  logic [15:0] reported_ref;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reported <= 1'b0;
      reported_ref <= '0;
    end else if (report_watched) begin
      reported <= 1'b1;
      reported_ref <= rpt.ref_id;
    end
  end

  // A Follow_Up follows the egress report of its Sync, which left two-step
  s_fup_after_report :
  assert property (@(posedge clk) disable iff (!rst_n) fup_watched |-> reported);

  s_fup_ref :
  assert property (@(posedge clk) disable iff (!rst_n) fup_watched |-> tx.ref_id == reported_ref);

  // At most one Follow_Up for each relayed Sync on a port
  s_fup_once :
  assert property (@(posedge clk) disable iff (!rst_n) fup_watched |=> always !fup_watched);

  // Properties that watch no relay, checked once
  if (UNIT_CHECKS) begin : g_unit
    // A message is taken only while it is offered
    s_rx_taken_offered :
    assert property (@(posedge clk) disable iff (!rst_n) rx_ready |-> rx_valid);

    // One port per Follow_Up
    s_fup_one_port :
    assert property (@(posedge clk) disable iff (!rst_n) fup_taken |-> $onehot(
        tx.port_mask
    ) && tx.port_mask >> NP == '0);

    // Nothing of a Sync is requested once its receipt timeout abandoned it
    for (genvar d = 0; d < ND; d++) begin : g_domain
      s_fup_not_abandoned :
      assert property (@(posedge clk) disable iff (!rst_n)
          timeout_taken && timeout_domain == DOMAIN_W'(d) |-> !fup_domain[d]);

      s_fup_not_abandoned_later :
      assert property (@(posedge clk) disable iff (!rst_n)
          timeout_taken && timeout_domain == DOMAIN_W'(d) |=>
          !fup_domain[d] until_with relay_sync[d]);
    end
  end

endmodule
