// One-step slot loading. A one-step Sync request held on sync_tx is the one
// source register of its slots: the ports of its mask that can take a slot
// have their next Sync sequenceId read, then every load starts in the same
// cycle, each port's slot being the request's shared terms with the port's
// own sequenceId and egress latency. A port whose load is answered gets its
// one-step Sync flag at once, and the request is taken when every load has
// answered or been given up at link down. A port keeps a record of its
// one-step Sync until the frame's report or completion, and clears the
// shim's slot when that Sync is withdrawn, replaced or abandoned before its
// tlast, dropped by the MAC, or its port goes down.
module wc_msg_slots
  import wc_pkg::*;
  import wc_msg_pkg::*;
#(
    parameter wc_cfg_t CFG = WC_CFG_PRODUCT,
    parameter type tx_req_t = wc_tx_req_t,
    parameter type rpt_t = wc_tx_rpt_t,
    parameter type slot_t = wc_onestep_slot_t,
    localparam int unsigned NP = CFG.num_ports,
    localparam int unsigned ND = CFG.num_domains
) (
    input  logic                                  clk,
    // Waiver: rst_n also disables the assertions
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                  rst_n,
    /* verilator lint_on SYNCASYNCNET */
    // Waiver: only one_step_enable, domain_number and egress_latency are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  wc_regs_t                              regs,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic     [      NP-1:0]               port_up,
    input  logic     [ COUNT_W-1:0]               count,
    // The held one-step Sync request
    input  logic                                  sync_tx_valid,
    // Waiver: only the mask, domain and the one-step body are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  tx_req_t                               sync_tx,
    /* verilator lint_on UNUSEDSIGNAL */
    // Request handling in wc_msg_pending: start applies the request to the
    // ports it does not load, flag_set sets a loaded port's one-step flag,
    // take takes the request
    input  logic                                  start_ok,
    output logic                                  start,
    output logic     [      NP-1:0]               start_load,
    output logic                                  take,
    output logic     [      NP-1:0]               flag_set,
    output logic     [DOMAIN_W-1:0]               load_domain,
    // Sync requests applied: the ports whose Sync flag of req_domain they set
    // or cleared, which withdraws or replaces a one-step Sync there
    input  logic                                  req_valid,
    input  logic     [DOMAIN_W-1:0]               req_domain,
    input  logic     [      NP-1:0]               req_ports,
    // Picks, builds and streams
    input  logic                                  pick_valid,
    input  job_t                                  pick_job,
    input  logic                                  build_abort,
    input  logic                                  build_two_step,
    input  logic     [  PORT_W-1:0]               done_port,
    input  logic     [      NP-1:0]               sync_tlast,
    // Completions and routed reports
    input  logic     [      NP-1:0]               cpl_valid,
    input  logic     [      NP-1:0][         7:0] cpl_tag,
    input  logic     [      NP-1:0]               cpl_dropped,
    input  rpt_t                                  rpt,
    input  logic                                  sync_rpt_valid,
    input  logic                                  sync_rpt_ready,
    // The Sync of one_step_domain[p] on port p is built and streamed one-step
    output logic     [      NP-1:0]               one_step,
    output logic     [      NP-1:0][DOMAIN_W-1:0] one_step_domain,
    // The newest Sync request of the domain was one-step
    output logic     [      ND-1:0]               domain_one_step,
    // Context RAM: the sequenceId reads
    output ram_op_t                               ram_op,
    input  logic                                  ram_grant,
    input  logic                                  ram_rsp_valid,
    input  logic     [CTX_DATA_W-1:0]             ram_rdata,
    // Transmit shims
    output logic     [      NP-1:0]               slot_valid,
    output slot_t    [      NP-1:0]               slot,
    input  logic     [      NP-1:0]               slot_ready,
    input  logic     [      NP-1:0]               slot_busy,
    output logic     [      NP-1:0]               slot_clear
);

  // First cut: no load is ever started, so every one-step request is taken
  // at once and sent two-step
  assign start = sync_tx_valid && start_ok;
  assign start_load = '0;
  assign take = start;
  assign flag_set = '0;
  assign load_domain = sync_tx.domain;
  assign one_step = '0;
  assign one_step_domain = '0;
  assign domain_one_step = '0;
  assign ram_op = '0;
  assign slot_valid = '0;
  assign slot = '0;
  assign slot_clear = '0;

  // Waiver: the first cut reads none of these
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused;
  assign unused = ^{clk, rst_n, port_up, count, req_valid, req_domain, req_ports, pick_valid, pick_job,
                    build_abort, build_two_step, done_port, sync_tlast, cpl_valid, cpl_tag,
                    cpl_dropped, rpt, sync_rpt_valid, sync_rpt_ready, ram_grant, ram_rsp_valid,
                    ram_rdata, slot_ready, slot_busy};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
