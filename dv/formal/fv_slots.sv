// One-step slot protocol harness: the slot loading of wc_msg at two ports and
// two domains over two transmit shims, with the rest of wc_msg, the MAC and
// the frame sources left free under the interface rules
module fv_slots
  import wc_pkg::*;
  import wc_msg_pkg::*;
#(
    localparam int unsigned NP = 2,
    localparam int unsigned ND = 2
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                tx_rst_n,
    input logic       [      NP-1:0]           one_step_enable,
    input logic       [      NP-1:0]           port_up,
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
    input logic       [      NP-1:0]           frame_start,
    input logic       [      NP-1:0]           frame_stop,
    input logic       [      NP-1:0][     7:0] frame_byte,
    input logic       [      NP-1:0]           stamp_ready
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
  logic [COUNT_W-1:0] count;
  logic [COUNT_W-1:0] count_gray;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) count <= '0;
    else count <= count + COUNT_W'(count_fast ? 4 : 3);
  end

  assign count_gray = count ^ (count >> 1);

  // Context RAM: read data follows a granted read by one cycle
  ram_op_t ram_op;
  logic    ram_rsp_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ram_rsp_valid <= 1'b0;
    else ram_rsp_valid <= ram_op.valid && !ram_op.write && ram_grant;
  end

  // Design
  logic                                 start;
  logic             [NP-1:0]            start_load;
  logic                                 take;
  logic             [NP-1:0]            flag_set;
  logic             [DOMAIN_W-1:0]      load_domain;
  logic             [NP-1:0]            one_step;
  logic             [NP-1:0][DOMAIN_W-1:0] one_step_domain;
  logic             [NP-1:0]            slot_valid;
  wc_onestep_slot_t [NP-1:0]            slot;
  logic             [NP-1:0]            slot_ready;
  logic             [NP-1:0]            slot_busy;
  logic             [NP-1:0]            slot_clear;
  logic             [NP-1:0]            tx_en;
  logic             [NP-1:0][7:0]       txd;
  logic             [NP-1:0]            in_frame;
  logic             [NP-1:0][6:0]       position;
  logic             [NP-1:0][7:0]       txd_out;
  logic             [NP-1:0]            tx_en_out;
  logic             [NP-1:0]            tx_er_out;
  logic             [NP-1:0]            stamp_valid;
  wc_tx_stamp_t     [NP-1:0]            stamp;
  logic             [NP-1:0]            tx_up;
  logic             [NP-1:0]            fallback_count_pulse;

  fv_slots_dut dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .tx_rst_n            (tx_rst_n),
      .regs                (regs),
      .port_up             (port_up),
      .count               (count),
      .count_gray          (count_gray),
      .sync_tx_valid       (sync_tx_valid),
      .sync_tx             (sync_tx),
      .start_ok            (start_ok),
      .start               (start),
      .start_load          (start_load),
      .take                (take),
      .flag_set            (flag_set),
      .load_domain         (load_domain),
      .req_valid           (req_valid),
      .req_domain          (req_domain),
      .req_ports           (req_ports),
      .pick_valid          (pick_valid),
      .pick_job            (pick_job),
      .build_abort         (build_abort),
      .build_two_step      (build_two_step),
      .done_port           (done_port),
      .sync_tlast          (sync_tlast),
      .cpl_valid           (cpl_valid),
      .cpl_tag             (cpl_tag),
      .cpl_dropped         (cpl_dropped),
      .rpt                 (rpt),
      .sync_rpt_valid      (sync_rpt_valid),
      .sync_rpt_ready      (sync_rpt_ready),
      .one_step            (one_step),
      .one_step_domain     (one_step_domain),
      .ram_op              (ram_op),
      .ram_grant           (ram_grant),
      .ram_rsp_valid       (ram_rsp_valid),
      .ram_rdata           (ram_rdata),
      .slot_valid          (slot_valid),
      .slot                (slot),
      .slot_ready          (slot_ready),
      .slot_busy           (slot_busy),
      .slot_clear          (slot_clear),
      .tx_en               (tx_en),
      .txd                 (txd),
      .txd_out             (txd_out),
      .tx_en_out           (tx_en_out),
      .tx_er_out           (tx_er_out),
      .stamp_valid         (stamp_valid),
      .stamp               (stamp),
      .stamp_ready         (stamp_ready),
      .tx_up               (tx_up),
      .fallback_count_pulse(fallback_count_pulse)
  );

  // Frame sources and the shim properties
  logic [NP-1:0] one_step_in;

  for (genvar m = 0; m < NP; m++) begin : g_line
    fv_slot_line u_line (
        .clk      (clk),
        .rst_n    (rst_n),
        .start    (frame_start[m]),
        .stop     (frame_stop[m]),
        .free_byte(frame_byte[m]),
        .tx_en    (tx_en[m]),
        .txd      (txd[m]),
        .in_frame (in_frame[m]),
        .position (position[m])
    );

    fv_slot_frame u_frame (
        .clk        (clk),
        .rst_n      (rst_n),
        .in_frame   (in_frame[m]),
        .position   (position[m]),
        .txd        (txd[m]),
        .txd_out    (txd_out[m]),
        .tx_er_out  (tx_er_out[m]),
        .slot_valid (slot_valid[m]),
        .slot       (slot[m]),
        .one_step_in(one_step_in[m])
    );
  end

  // Slot tracking. A port's one-step Sync is in flight from the first cycle
  // of its load until its routed report, a dropped completion of a Sync of
  // its domain, or a clear.
  logic             [NP-1:0]              load_waiting;
  wc_onestep_slot_t [NP-1:0]              load_last;
  logic             [NP-1:0]              load_start;
  logic             [NP-1:0]              in_flight;
  logic             [NP-1:0][DOMAIN_W-1:0] flight_domain;
  logic             [NP-1:0][      15:0]  flight_sequence;
  logic             [NP-1:0]              reported;
  logic             [NP-1:0]              dropped;
  logic             [NP-1:0]              released;
  logic             [NP-1:0]              port_up_last;
  logic                                   request_loaded;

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
      load_last       <= '0;
      in_flight       <= '0;
      flight_domain   <= '0;
      flight_sequence <= '0;
      port_up_last    <= '0;
      request_loaded  <= 1'b0;
    end else begin
      load_waiting <= slot_valid & ~slot_ready;
      load_last    <= slot;
      port_up_last <= port_up;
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

  // Environment
`ifdef FORMAL
  logic first_cycle = 1'b1;
  always_ff @(posedge clk) first_cycle <= 1'b0;
  always_comb
    if (first_cycle) begin
      assume (!rst_n);
      assume (!tx_rst_n);
    end else begin
      assume (rst_n);
      assume (tx_rst_n);
    end
`endif

  logic                  request_waiting;
  wc_tx_req_t            request_last;
  logic       [NP-1:0]   enable_last;
  logic                  enable_held;
  wc_tx_body_onestep_t   body;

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

  // The one-step request is held until taken and names ports and a domain of the build
  a_request_held :
  assume property (@(posedge clk) !rst_n || !request_waiting ||
      (sync_tx_valid && sync_tx == request_last));
  a_request_form :
  assume property (@(posedge clk) !sync_tx_valid || (sync_tx.kind == TXK_SYNC &&
      body.one_step && sync_tx.port_mask[MAX_PORTS-1:NP] == '0 && sync_tx.domain < ND));
  a_enable_stable :
  assume property (@(posedge clk) !rst_n || !enable_held || one_step_enable == enable_last);
  a_req_domain :
  assume property (@(posedge clk) !req_valid || req_domain < ND);
  a_pick :
  assume property (@(posedge clk) !pick_valid ||
      (pick_job.port < NP && pick_job.domain < ND));
  a_done_port :
  assume property (@(posedge clk) done_port < NP);

  // A routed Sync report names a port of the build, and the one of a Sync in
  // flight carries the sequenceId it was loaded with
  a_report_port :
  assume property (@(posedge clk) !sync_rpt_valid || (rpt.port < NP && rpt.domain < ND));
  for (genvar m = 0; m < NP; m++) begin : g_env
    a_report_sequence :
    assume property (@(posedge clk) !(reported[m] && in_flight[m]) ||
        rpt.sequence_id == flight_sequence[m]);
  end

  // Properties
  for (genvar m = 0; m < NP; m++) begin : g_prop
    // At most one one-step Sync in flight per port
    p_one_in_flight :
    assert property (@(posedge clk) !rst_n || !load_start[m] || !in_flight[m]);

    // A load starts on a free slot of a port that is up, and is held until ready
    p_load_free :
    assert property (@(posedge clk) !rst_n || !load_start[m] ||
        (!slot_busy[m] && port_up[m]));
    p_load_held :
    assert property (@(posedge clk) !rst_n || !load_waiting[m] || !tx_up[m] ||
        (slot_valid[m] && slot[m] == load_last[m]));

    // A clear releases the Sync in flight, or follows the port going down
    p_clear_once :
    assert property (@(posedge clk) !rst_n || !slot_clear[m] || in_flight[m] ||
        !port_up[m] || !port_up_last[m]);
  end

  // All loads of one request start in the same cycle
  p_loads_together :
  assert property (@(posedge clk) !rst_n || !(request_loaded && |load_start));

  // Reachability of the cases the properties speak of
  for (genvar m = 0; m < NP; m++) begin : g_cover
    c_load_done :
    cover property (@(posedge clk) rst_n && slot_valid[m] && slot_ready[m]);
    c_reload :
    cover property (@(posedge clk) rst_n && load_start[m] && load_waiting[m] == 1'b0 &&
        flight_sequence[m] != slot[m].sequence_id && in_flight[m] == 1'b0 && port_up_last[m]);
    c_clear :
    cover property (@(posedge clk) rst_n && slot_clear[m] && in_flight[m]);
    c_inserted :
    cover property (@(posedge clk) rst_n && one_step_in[m] && !txd_out[m][1] && !tx_er_out[m]);
  end

  logic unused;
  assign unused = ^{start, start_load, flag_set, load_domain, one_step, one_step_domain,
                    tx_en_out, stamp_valid, stamp, fallback_count_pulse, one_step_in,
                    body.ref_count};

endmodule
