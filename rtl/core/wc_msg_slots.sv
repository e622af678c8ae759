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
    localparam int unsigned NP = CFG.num_ports
) (
    input  logic                                        clk,
    // Waiver: rst_n also disables the assertions
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                        rst_n,
    /* verilator lint_on SYNCASYNCNET */
    // Waiver: only one_step_enable, domain_number and egress_latency are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  wc_regs_t                                    regs,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         [        NP-1:0]               port_up,
    input  wc_role_vec_t                                port_role,
    input  logic         [   COUNT_W-1:0]               count,
    // The held one-step Sync request
    input  logic                                        sync_tx_valid,
    // Waiver: only the mask, domain and the one-step body are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  tx_req_t                                     sync_tx,
    /* verilator lint_on UNUSEDSIGNAL */
    // Request handling in wc_msg_pending: start applies the request to the
    // ports it does not load, flag_set sets a loaded port's one-step flag,
    // take takes the request
    input  logic                                        start_ok,
    output logic                                        start,
    output logic         [        NP-1:0]               start_load,
    output logic                                        take,
    output logic         [        NP-1:0]               flag_set,
    output logic         [  DOMAIN_W-1:0]               load_domain,
    // Sync requests applied: the ports whose Sync flag of req_domain they set
    // or cleared, which withdraws or replaces a one-step Sync there
    input  logic                                        req_valid,
    input  logic         [  DOMAIN_W-1:0]               req_domain,
    input  logic         [        NP-1:0]               req_ports,
    // Picks, builds and streams
    input  logic                                        pick_valid,
    // Waiver: a pick is named by its port and one-step mark, a completion
    // by its kind and domain, a report by port, kind and domain, and a read
    // gives the next Sync sequenceId
    /* verilator lint_off UNUSEDSIGNAL */
    input  job_t                                        pick_job,
    input  logic                                        build_abort,
    input  logic                                        build_two_step,
    input  logic         [    PORT_W-1:0]               done_port,
    input  logic         [        NP-1:0]               sync_tlast,
    // Completions and routed reports
    input  logic         [        NP-1:0]               cpl_valid,
    input  logic         [        NP-1:0][         7:0] cpl_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         [        NP-1:0]               cpl_dropped,
    /* verilator lint_off UNUSEDSIGNAL */
    input  rpt_t                                        rpt,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                        sync_rpt_valid,
    input  logic                                        sync_rpt_ready,
    // The Sync of one_step_domain[p] on port p is built and streamed one-step
    output logic         [        NP-1:0]               one_step,
    output logic         [        NP-1:0][DOMAIN_W-1:0] one_step_domain,
    // Context RAM: the sequenceId reads
    output ram_op_t                                     ram_op,
    input  logic                                        ram_grant,
    input  logic                                        ram_rsp_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic         [CTX_DATA_W-1:0]               ram_rdata,
    /* verilator lint_on UNUSEDSIGNAL */
    // Transmit shims
    output logic         [        NP-1:0]               slot_valid,
    output slot_t        [        NP-1:0]               slot,
    input  logic         [        NP-1:0]               slot_ready,
    input  logic         [        NP-1:0]               slot_busy,
    output logic         [        NP-1:0]               slot_clear
);

  typedef enum logic [2:0] {
    OS_IDLE   = 3'd0,  // no one-step Sync of ours in the shim
    OS_READ   = 3'd1,  // chosen for the load, sequenceId not yet read
    OS_ISSUED = 3'd2,  // sequenceId read in flight
    OS_WAIT   = 3'd3,  // sequenceId held, waiting for the other reads
    OS_LOAD   = 3'd4,  // slot_valid, waiting for slot_ready
    OS_FLAG   = 3'd5,  // slot answered, one-step Sync flag pending
    OS_BUILD  = 3'd6,  // picked, until its tlast is taken
    OS_SENT   = 3'd7   // sent to the MAC, until its report or completion
  } os_state_e;

  os_state_e           [NP-1:0]               state;
  logic                [NP-1:0][DOMAIN_W-1:0] domain;
  logic                [NP-1:0][        15:0] sequence_id;

  // Waiver: the reserved bits of the body are not used
  /* verilator lint_off UNUSEDSIGNAL */
  wc_tx_body_onestep_t                        body;
  /* verilator lint_on UNUSEDSIGNAL */
  assign body = wc_tx_body_onestep_t'(sync_tx.body);

  // The held request and whether its ports can take a slot
  logic               one_step_request;
  logic               loading;
  logic [COUNT_W-1:0] lead;
  logic               too_late;
  logic [     NP-1:0] eligible;
  logic               holding;

  assign one_step_request = sync_tx_valid && sync_tx.kind == TXK_SYNC && !sync_tx.cancel &&
      body.one_step;
  assign lead = body.ref_count - count;
  assign too_late = lead < ONE_STEP_MIN_LEAD || lead[COUNT_W-1];
  // A load whose port goes down is given up at once, but the request is
  // then held until a shim whose transmit half is up would have answered,
  // so no handshake is left running on data that changes at the take
  logic [LOAD_AGE_W-1:0] load_age;
  logic                  loads_starting;
  logic                  gave_up;
  assign holding = gave_up;

  always_comb begin
    loading = holding;
    for (int p = 0; p < NP; p++) begin
      if (state[p] inside {OS_READ, OS_ISSUED, OS_WAIT, OS_LOAD}) loading = 1'b1;
      eligible[p] = sync_tx.port_mask[p] && port_up[p] && regs.one_step_enable[p] &&
          port_role[sync_tx.domain][p] == ROLE_MASTER && !slot_busy[p] &&
          state[p] == OS_IDLE && !too_late;
    end
  end

  assign start = one_step_request && !loading && start_ok;
  assign start_load = start ? eligible : '0;
  assign load_domain = sync_tx.domain;

  // sequenceId reads, lowest port first, one a cycle. Read data comes in the
  // cycle after the grant, so the one port in OS_ISSUED owns it.
  logic              read_want;
  logic [PORT_W-1:0] read_port;

  always_comb begin
    read_want = 1'b0;
    read_port = '0;
    for (int p = NP - 1; p >= 0; p--) begin
      if (state[p] == OS_READ) begin
        read_want = 1'b1;
        read_port = PORT_W'(p);
      end
    end
    ram_op = '0;
    ram_op.valid = read_want;
    ram_op.addr = ctx_pd_addr(read_port, load_domain, 2'(PD_TX));
  end

  // Every load starts in the cycle after the last read data arrives
  logic all_read;
  always_comb begin
    all_read = 1'b1;
    loads_starting = 1'b0;
    for (int p = 0; p < NP; p++) begin
      if (state[p] == OS_READ || (state[p] == OS_ISSUED && !ram_rsp_valid)) all_read = 1'b0;
      if (state[p] inside {OS_ISSUED, OS_WAIT}) loads_starting = 1'b1;
    end
    loads_starting = loads_starting && all_read;
  end

  // Loads answered or given up, and the request taken once none is left
  logic [NP-1:0] answered;
  logic [NP-1:0] given_up;
  always_comb begin
    take = start && eligible == '0;
    if (loading) begin
      take = 1'b1;
      for (int p = 0; p < NP; p++) begin
        answered[p] = state[p] == OS_LOAD && slot_ready[p];
        given_up[p] = state[p] == OS_LOAD && !slot_ready[p] && !port_up[p];
        if (state[p] inside {OS_READ, OS_ISSUED, OS_WAIT} ||
            (state[p] == OS_LOAD && !answered[p] && !given_up[p])) begin
          take = 1'b0;
        end
      end
      if ((holding && load_age != '1) || given_up != '0) take = 1'b0;
    end else begin
      answered = '0;
      given_up = '0;
    end
    for (int p = 0; p < NP; p++) flag_set[p] = answered[p] && port_up[p];
  end

  // Slot data: the request's shared terms and the port's own
  always_comb begin
    for (int p = 0; p < NP; p++) begin
      slot_valid[p] = state[p] == OS_LOAD && port_up[p];
      slot[p] = '0;
      slot[p].domain = load_domain;
      slot[p].domain_number = regs.domain_number[load_domain];
      slot[p].sequence_id = sequence_id[p];
      slot[p].prepared = body.prepared;
      slot[p].step = body.step;
      slot[p].ref_count = body.ref_count;
      slot[p].lane_term = body.lane_term;
      slot[p].latency = regs.egress_latency[p];
    end
  end

  // Record of each port's one-step Sync
  logic [NP-1:0] clear;
  logic [NP-1:0] sync_cpl;

  always_comb begin
    for (int p = 0; p < NP; p++) begin
      // Waiver: the serial is not compared
      /* verilator lint_off UNUSEDSIGNAL */
      wc_tag_t tag;
      /* verilator lint_on UNUSEDSIGNAL */
      tag = wc_tag_t'(cpl_tag[p]);
      sync_cpl[p] = cpl_valid[p] && tag.kind == TXK_SYNC && tag.domain == domain[p];
      clear[p] = 1'b0;
      unique case (state[p])
        // a load whose port went down is cleared after its answer or give-up,
        // behind the load in the shim
        OS_LOAD: clear[p] = (answered[p] && !port_up[p]) || given_up[p];
        // withdrawn or replaced by a Sync request, the port left the master
        // role, or it went down
        OS_FLAG:
        clear[p] = !port_up[p] || (req_valid && req_ports[p] && req_domain == domain[p]) ||
            port_role[domain[p]][p] != ROLE_MASTER;
        // abandoned by the builder, built two-step after all, or the port went down
        OS_BUILD:
        clear[p] = !port_up[p] || ((build_abort || build_two_step) && 32'(done_port) == p);
        // dropped by the MAC, so the shim never saw it
        OS_SENT: clear[p] = !port_up[p] || (sync_cpl[p] && cpl_dropped[p]);
        default: clear[p] = 1'b0;
      endcase
      slot_clear[p] = clear[p];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_age <= '0;
      gave_up  <= 1'b0;
    end else begin
      if (loads_starting) load_age <= '0;
      else if (load_age != '1) load_age <= load_age + 1'b1;
      if (given_up != '0) gave_up <= 1'b1;
      else if (take) gave_up <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= '0;
      domain <= '0;
      sequence_id <= '0;
    end else begin
      for (int p = 0; p < NP; p++) begin
        unique case (state[p])
          OS_IDLE: begin
            if (start_load[p]) begin
              state[p]  <= OS_READ;
              domain[p] <= load_domain;
            end
          end
          // its report, a completion or a clear ends it
          OS_SENT: begin
            if (clear[p] || sync_cpl[p] ||
                (sync_rpt_valid && sync_rpt_ready && 32'(rpt.port) == p &&
                 rpt.kind == TXK_SYNC && rpt.domain == domain[p])) begin
              state[p] <= OS_IDLE;
            end
          end
          OS_READ: if (ram_grant && 32'(read_port) == p) state[p] <= OS_ISSUED;
          OS_ISSUED: begin
            if (ram_rsp_valid) begin
              state[p] <= all_read ? OS_LOAD : OS_WAIT;
              sequence_id[p] <= ram_rdata[PD_SYNC_SEQ+:16];
            end
          end
          OS_WAIT: if (all_read) state[p] <= OS_LOAD;
          OS_LOAD: begin
            if (answered[p] && port_up[p]) state[p] <= OS_FLAG;
            else if (answered[p] || given_up[p]) state[p] <= OS_IDLE;
          end
          OS_FLAG: begin
            if (clear[p]) state[p] <= OS_IDLE;
            else if (pick_valid && pick_job.one_step && 32'(pick_job.port) == p) begin
              state[p] <= OS_BUILD;
            end
          end
          OS_BUILD: begin
            if (clear[p]) state[p] <= OS_IDLE;
            else if (sync_tlast[p]) state[p] <= OS_SENT;
          end
          default: state[p] <= OS_IDLE;
        endcase
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NP; p++) begin
      one_step[p] = state[p] == OS_FLAG;
      one_step_domain[p] = domain[p];
    end
  end

`ifndef SYNTHESIS
  logic [NP-1:0] loads_on;
  always_comb for (int p = 0; p < NP; p++) loads_on[p] = state[p] == OS_LOAD;

  // Every load of a request starts in the same cycle
  a_loads_together :
  assert property (@(posedge clk) disable iff (!rst_n) (loads_on & ~$past(
      loads_on
  )) != '0 |-> ($past(
      loads_on
  ) == '0 && (loads_on & ~$past(
      loads_on
  )) == loads_on));

  // The request is held until every load has answered or been given up
  a_request_held :
  assert property (@(posedge clk) disable iff (!rst_n) loading |-> one_step_request);

  logic [NP-1:0] issued;
  always_comb for (int p = 0; p < NP; p++) issued[p] = state[p] == OS_ISSUED;

  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(issued));

  for (genvar p = 0; p < NP; p++) begin : g_check
    a_load_when_free :
    assert property (@(posedge clk) disable iff (!rst_n)
        start_load[p] |-> !slot_busy[p] && port_up[p] && regs.one_step_enable[p]);

    a_slot_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        state[p] == OS_LOAD && !slot_ready[p] |=> $stable(
        slot[p]
    ) || state[p] != OS_LOAD);

    // a given-up load may still be answered, while the port is down
    a_answer_in_load :
    assert property (@(posedge clk) disable iff (!rst_n)
        slot_ready[p] |-> state[p] == OS_LOAD || !port_up[p] || $past(
        !port_up[p]
    ) || gave_up);
  end
`endif

endmodule
