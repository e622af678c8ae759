// One-step slot protocol harness: the slot loading of wc_msg at two ports and
// two domains, with the rest of wc_msg, the MAC and the transmit shims left
// free under their interface rules
module fv_slots
  import wc_pkg::*;
  import wc_msg_pkg::*;
#(
    localparam int unsigned NP = 2,
    localparam int unsigned ND = 2
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic       [      NP-1:0]           one_step_enable,
    input logic       [      NP-1:0]           port_up,
    input wc_role_vec_t                        port_role,
    input logic                                count_fast,
    input logic                                sync_tx_valid,
    input wc_tx_req_t                          sync_tx,
    input logic                                start_ok,
    input logic                                req_valid,
    input logic       [DOMAIN_W-1:0]           req_domain,
    input logic       [      NP-1:0]           req_ports,
    input logic                                pick_valid,
    input job_t                                pick_job,
    input logic                                build_abort,
    input logic                                build_two_step,
    input logic       [  PORT_W-1:0]           done_port,
    input logic       [      NP-1:0]           sync_tlast,
    input logic       [      NP-1:0]           cpl_valid,
    input logic       [      NP-1:0][     7:0] cpl_tag,
    input logic       [      NP-1:0]           cpl_dropped,
    input wc_tx_rpt_t                          rpt,
    input logic                                sync_rpt_valid,
    input logic                                sync_rpt_ready,
    input logic                                ram_grant,
    input logic       [CTX_DATA_W-1:0]         ram_rdata,
    input logic       [      NP-1:0]           slot_ready,
    input logic       [      NP-1:0]           slot_busy,
    input logic       [      NP-1:0]           tx_up,
    output logic      [      NP-1:0]           slot_valid,
    output wc_onestep_slot_t [NP-1:0]          slot,
    output logic      [      NP-1:0]           slot_clear,
    output logic      [ COUNT_W-1:0]           count
);

  localparam logic [7:0] DOMAIN_NUMBER[ND] = '{8'd0, 8'd20};

  // Registers: two domain numbers and a fixed egress latency
  wc_regs_t regs;

  always_comb begin
    regs = '0;
    regs.one_step_enable[NP-1:0] = one_step_enable;
    for (int d = 0; d < ND; d++) regs.domain_number[d] = DOMAIN_NUMBER[d];
    for (int m = 0; m < NP; m++) regs.egress_latency[m] = 32'h0019_1C72;
  end

  // LocalClock count, 3 or 4 counts a cycle as seen from a 125 MHz port
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) count <= '0;
    else count <= count + COUNT_W'(count_fast ? 4 : 3);
  end

  // Context RAM: read data follows a granted read by one cycle
  ram_op_t ram_op;
  logic    ram_rsp_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ram_rsp_valid <= 1'b0;
    else ram_rsp_valid <= ram_op.valid && !ram_op.write && ram_grant;
  end

  // Design
  logic                         start;
  logic [NP-1:0]                start_load;
  logic                         take;
  logic [NP-1:0]                flag_set;
  logic [DOMAIN_W-1:0]          load_domain;
  logic [NP-1:0]                one_step;
  logic [NP-1:0][DOMAIN_W-1:0]  one_step_domain;

  fv_slots_dut dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .regs           (regs),
      .port_up        (port_up),
      .port_role      (port_role),
      .count          (count),
      .sync_tx_valid  (sync_tx_valid),
      .sync_tx        (sync_tx),
      .start_ok       (start_ok),
      .start          (start),
      .start_load     (start_load),
      .take           (take),
      .flag_set       (flag_set),
      .load_domain    (load_domain),
      .req_valid      (req_valid),
      .req_domain     (req_domain),
      .req_ports      (req_ports),
      .pick_valid     (pick_valid),
      .pick_job       (pick_job),
      .build_abort    (build_abort),
      .build_two_step (build_two_step),
      .done_port      (done_port),
      .sync_tlast     (sync_tlast),
      .cpl_valid      (cpl_valid),
      .cpl_tag        (cpl_tag),
      .cpl_dropped    (cpl_dropped),
      .rpt            (rpt),
      .sync_rpt_valid (sync_rpt_valid),
      .sync_rpt_ready (sync_rpt_ready),
      .one_step       (one_step),
      .one_step_domain(one_step_domain),
      .ram_op         (ram_op),
      .ram_grant      (ram_grant),
      .ram_rsp_valid  (ram_rsp_valid),
      .ram_rdata      (ram_rdata),
      .slot_valid     (slot_valid),
      .slot           (slot),
      .slot_ready     (slot_ready),
      .slot_busy      (slot_busy),
      .slot_clear     (slot_clear)
  );

  // Slot tracking. A port's one-step Sync is in flight from the cycle wc_msg
  // starts its load until its routed report, its 'sent' completion or a clear.
  // It is streamed once its tlast was given, and a dropped completion
  // leaves it waiting for its clear.
  logic             [NP-1:0]                 load_waiting;
  wc_onestep_slot_t [NP-1:0]                 load_last;
  logic             [NP-1:0]                 load_start;
  logic             [NP-1:0]                 load_begin;
  logic             [NP-1:0]                 in_flight;
  logic             [NP-1:0][  DOMAIN_W-1:0] flight_domain;
  logic             [NP-1:0]                 streamed;
  logic             [NP-1:0]                 reported;
  logic             [NP-1:0]                 completed;
  logic             [NP-1:0]                 released;
  logic             [NP-1:0]                 drop_waiting;
  logic             [NP-1:0][           3:0] drop_age;
  logic             [NP-1:0]                 building;
  logic             [NP-1:0]                 build_done;
  logic                                      request_loaded;
  logic                                      loading;
  logic             [NP-1:0]                 withdrawn;
  wc_onestep_slot_t [NP-1:0]                 offered;

  for (genvar m = 0; m < NP; m++) begin : g_track
    assign load_start[m] = slot_valid[m] && !load_waiting[m];
    assign load_begin[m] = start && start_load[m];
    assign reported[m] = sync_rpt_valid && sync_rpt_ready && rpt.port == PORT_W'(m) &&
        rpt.kind == TXK_SYNC && rpt.domain == flight_domain[m];
    assign completed[m] = cpl_valid[m] && cpl_tag[m][7:5] == 3'(TXK_SYNC) &&
        cpl_tag[m][4:3] == flight_domain[m];
    assign released[m] = reported[m] || (completed[m] && !cpl_dropped[m]) || slot_clear[m];
    assign build_done[m] = ((build_abort || build_two_step) && done_port == PORT_W'(m)) ||
        sync_tlast[m] || slot_clear[m] || !port_up[m];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_waiting   <= '0;
      load_last      <= '0;
      in_flight      <= '0;
      flight_domain  <= '0;
      streamed       <= '0;
      drop_waiting   <= '0;
      drop_age       <= '0;
      building       <= '0;
      request_loaded <= 1'b0;
      loading        <= 1'b0;
      withdrawn      <= '0;
      offered        <= '0;
    end else begin
      load_waiting <= slot_valid & ~slot_ready;
      load_last    <= slot;
      for (int m = 0; m < NP; m++) begin
        if (slot_valid[m]) offered[m] <= slot[m];
        if (slot_ready[m] || take) withdrawn[m] <= 1'b0;
        else if (load_waiting[m] && !slot_valid[m]) withdrawn[m] <= 1'b1;

        if (load_begin[m]) begin
          in_flight[m]     <= 1'b1;
          flight_domain[m] <= sync_tx.domain;
          streamed[m]      <= 1'b0;
        end else if (released[m]) begin
          in_flight[m] <= 1'b0;
        end else if (sync_tlast[m]) begin
          streamed[m] <= 1'b1;
        end
        if (released[m]) drop_waiting[m] <= 1'b0;
        else if (in_flight[m] && completed[m] && cpl_dropped[m]) drop_waiting[m] <= 1'b1;
        drop_age[m] <= drop_waiting[m] ? drop_age[m] + 4'd1 : 4'd0;

        if (build_done[m]) building[m] <= 1'b0;
        else if (pick_valid && pick_job.one_step && pick_job.port == PORT_W'(m)) building[m] <= 1'b1;
      end
      if (take || !sync_tx_valid) request_loaded <= 1'b0;
      else if (|load_start) request_loaded <= 1'b1;
      if (take) loading <= 1'b0;
      else if (start && |start_load) loading <= 1'b1;
    end
  end

  // Environment
`ifdef FORMAL
  logic first_cycle = 1'b1;
  always_ff @(posedge clk) first_cycle <= 1'b0;
  always_comb
    if (first_cycle) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);
    end
`endif

  logic                      request_waiting;
  wc_tx_req_t                request_last;
  logic                [NP-1:0] enable_last;
  logic                      enable_held;
  wc_tx_body_onestep_t       body;

  assign body = wc_tx_body_onestep_t'(sync_tx.body);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_waiting <= 1'b0;
      request_last    <= '0;
      enable_last     <= '0;
      enable_held     <= 1'b0;
    end else begin
      request_waiting <= sync_tx_valid && !take;
      request_last    <= sync_tx;
      enable_last     <= one_step_enable;
      enable_held     <= 1'b1;
    end
  end

  // The one-step request is held until taken and names ports and a domain of
  // the build, and ONE_STEP_ENABLE does not change during the run
  a_request_held :
  assume property (@(posedge clk) !rst_n || !request_waiting ||
      (sync_tx_valid && sync_tx == request_last));
  a_request_form :
  assume property (@(posedge clk) !sync_tx_valid || (sync_tx.kind == TXK_SYNC &&
      body.one_step && sync_tx.port_mask[MAX_PORTS-1:NP] == '0 && sync_tx.domain < ND));
  a_enable_stable :
  assume property (@(posedge clk) !rst_n || !enable_held || one_step_enable == enable_last);

  // Sync requests applied: none while loads are under way, except the
  // request itself in its start cycle
  a_req_domain :
  assume property (@(posedge clk) !req_valid || req_domain < ND);
  a_req_loading :
  assume property (@(posedge clk) !req_valid || !loading);
  a_req_start :
  assume property (@(posedge clk) !req_valid || !(start && |start_load) ||
      (req_domain == sync_tx.domain && req_ports == sync_tx.port_mask[NP-1:0]));

  // Picks and builds: a one-step pick names a port holding a one-step Sync of
  // that domain, and its build ends once, by an abort, a two-step commit or
  // the tlast of the one-step frame
  a_pick :
  assume property (@(posedge clk) !pick_valid ||
      (pick_job.port < NP && pick_job.domain < ND));
  a_done_port :
  assume property (@(posedge clk) done_port < NP && !(build_abort && build_two_step));
  for (genvar m = 0; m < NP; m++) begin : g_env_build
    a_pick_one_step :
    assume property (@(posedge clk) !(pick_valid && pick_job.one_step &&
        pick_job.port == PORT_W'(m)) || (one_step[m] && !building[m] &&
        pick_job.domain == one_step_domain[m] && pick_job.kind == TXK_SYNC));
    a_build_end :
    assume property (@(posedge clk) !((build_abort || build_two_step) &&
        done_port == PORT_W'(m)) || building[m]);
    a_tlast :
    assume property (@(posedge clk) !sync_tlast[m] ||
        (building[m] && !((build_abort || build_two_step) && done_port == PORT_W'(m))));
  end

  // Reports and completions: the MAC completes and the shim reports a
  // one-step Sync only after its tlast
  a_report_port :
  assume property (@(posedge clk) !sync_rpt_valid || (rpt.port < NP && rpt.domain < ND));
  for (genvar m = 0; m < NP; m++) begin : g_env
    a_report_streamed :
    assume property (@(posedge clk) !(reported[m] && in_flight[m]) || streamed[m]);
    a_completion_streamed :
    assume property (@(posedge clk) !(completed[m] && in_flight[m]) || streamed[m]);
  end

  // Transmit shims: slot_ready answers a request held for at least a cycle,
  // or a withdrawn one, slot_busy rises in the cycle after a load on offer
  // is answered and falls at any time later, and a shim that is down gives
  // neither. port_up is a register of tx_up and more.
  logic [NP-1:0] ready_last;
  logic [NP-1:0] busy_last;
  logic [NP-1:0] tx_up_last;
  logic [NP-1:0] answered;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_last <= '0;
      busy_last  <= '0;
      tx_up_last <= '0;
      answered   <= '0;
    end else begin
      ready_last <= slot_ready;
      answered   <= slot_ready & slot_valid;
      busy_last  <= slot_busy;
      tx_up_last <= tx_up;
    end
  end

  for (genvar m = 0; m < NP; m++) begin : g_env_shim
    a_ready :
    assume property (@(posedge clk) !slot_ready[m] ||
        ((load_waiting[m] || withdrawn[m]) && tx_up[m]));
    a_busy_rise :
    assume property (@(posedge clk) !rst_n || !tx_up[m] || !answered[m] || slot_busy[m]);
    a_busy_loaded :
    assume property (@(posedge clk) !rst_n || !slot_busy[m] || busy_last[m] || ready_last[m]);
    a_busy_up :
    assume property (@(posedge clk) !rst_n || !slot_busy[m] || tx_up[m] || tx_up_last[m]);
    a_port_up :
    assume property (@(posedge clk) !rst_n || !port_up[m] || tx_up_last[m]);
  end

  // Context RAM: a grant only for a request
  a_ram_grant :
  assume property (@(posedge clk) !ram_grant || ram_op.valid);

  // Properties
  for (genvar m = 0; m < NP; m++) begin : g_prop
    // At most one one-step Sync in flight per port
    p_one_in_flight :
    assert property (@(posedge clk) !rst_n || !load_begin[m] || !in_flight[m]);

    // A load starts on a free slot of a port that is up, and is held until
    // ready while the port is up. A load withdrawn when its port goes down
    // keeps its data until the shim answers or the request is taken.
    p_load_free :
    assert property (@(posedge clk) !rst_n || !load_start[m] ||
        (!slot_busy[m] && port_up[m]));
    p_load_held :
    assert property (@(posedge clk) !rst_n || !load_waiting[m] || !tx_up[m] || !port_up[m] ||
        (slot_valid[m] && slot[m] == load_last[m]));
    p_withdrawn_stable :
    assert property (@(posedge clk) !rst_n || !withdrawn[m] || slot[m] == offered[m]);

    // A clear releases the Sync in flight, so no load is released twice
    p_clear_in_flight :
    assert property (@(posedge clk) !rst_n || !slot_clear[m] || in_flight[m]);

    // A dropped completion is followed by the release within eight cycles
    p_drop_cleared :
    assert property (@(posedge clk) !rst_n || drop_age[m] < 4'd8);
  end

  // All loads of one request start in the same cycle
  p_loads_together :
  assert property (@(posedge clk) !rst_n || !(request_loaded && |load_start));

  // Reachability of the cases the properties speak of
  for (genvar m = 0; m < NP; m++) begin : g_cover
    c_load_done :
    cover property (@(posedge clk) rst_n && slot_valid[m] && slot_ready[m]);
    c_clear :
    cover property (@(posedge clk) rst_n && slot_clear[m] && in_flight[m]);
    c_report :
    cover property (@(posedge clk) rst_n && reported[m] && in_flight[m]);
  end

  logic unused;
  assign unused = ^{start_load, flag_set, load_domain, body.ref_count};

endmodule
