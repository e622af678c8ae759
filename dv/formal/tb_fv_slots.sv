// Random stimulus for the slot protocol harness, with the protocol checked
// by concurrent assertions
module tb_fv_slots;
  timeunit 1ns; timeprecision 1ps;

  import wc_pkg::*;
  import wc_msg_pkg::*;

  localparam int unsigned NP = 2;
  localparam int unsigned ND = 2;
  localparam int unsigned CYCLES = 200_000;

  logic                               clk = 1'b0;
  logic                               rst_n = 1'b0;
  logic                               tx_rst_n = 1'b0;
  logic       [      NP-1:0]          one_step_enable;
  logic       [      NP-1:0]          port_up;
  logic                               count_fast;
  logic                               sync_tx_valid;
  wc_tx_req_t                         sync_tx;
  logic                               start_ok;
  logic                               req_valid;
  logic       [DOMAIN_W-1:0]          req_domain;
  logic       [      NP-1:0]          req_ports;
  logic                               pick_valid;
  job_t                               pick_job;
  logic                               build_abort;
  logic                               build_two_step;
  logic       [  PORT_W-1:0]          done_port;
  logic       [      NP-1:0]          sync_tlast;
  logic       [      NP-1:0]          cpl_valid;
  logic       [      NP-1:0][    7:0] cpl_tag;
  logic       [      NP-1:0]          cpl_dropped;
  wc_tx_rpt_t                         rpt;
  logic                               sync_rpt_valid;
  logic                               sync_rpt_ready;
  logic                               ram_grant;
  logic       [CTX_DATA_W-1:0]        ram_rdata;
  logic       [      NP-1:0]          frame_start;
  logic       [      NP-1:0]          frame_stop;
  logic       [      NP-1:0][    7:0] frame_byte;
  logic       [      NP-1:0]          stamp_ready;

  always #1.111 clk = ~clk;

  fv_slots harness (.*);

  fv_slots_sva #(
      .NP(NP)
  ) checks (
      .clk           (clk),
      .rst_n         (rst_n),
      .port_up       (port_up),
      .sync_tx_valid (sync_tx_valid),
      .take          (harness.take),
      .cpl_valid     (cpl_valid),
      .cpl_tag       (cpl_tag),
      .cpl_dropped   (cpl_dropped),
      .rpt           (rpt),
      .sync_rpt_valid(sync_rpt_valid),
      .sync_rpt_ready(sync_rpt_ready),
      .slot_valid    (harness.slot_valid),
      .slot          (harness.slot),
      .slot_ready    (harness.slot_ready),
      .slot_busy     (harness.slot_busy),
      .slot_clear    (harness.slot_clear),
      .tx_up         (harness.tx_up)
  );

  for (genvar m = 0; m < NP; m++) begin : g_check
    fv_slot_sva frames (
        .clk       (clk),
        .rst_n     (rst_n),
        .tx_rst_n  (tx_rst_n),
        .in_frame  (harness.in_frame[m]),
        .position  (harness.position[m]),
        .txd       (harness.txd[m]),
        .txd_out   (harness.txd_out[m]),
        .tx_er_out (harness.tx_er_out[m]),
        .slot_valid(harness.slot_valid[m]),
        .slot      (harness.slot[m]),
        .slot_ready(harness.slot_ready[m]),
        .slot_busy (harness.slot_busy[m]),
        .tx_up     (harness.tx_up[m])
    );
  end

  function automatic logic chance(input int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  // Frame bytes: mostly one-step Syncs of the domain and sequenceId loaded
  function automatic logic [7:0] pick_byte(input int unsigned m, input logic [6:0] position);
    case (position)
      7'd14: return chance(80) ? 8'h10 : 8'($urandom);
      7'd16: return 8'h00;
      7'd17: return chance(90) ? 8'd76 : 8'($urandom);
      7'd18: return chance(80) ? harness.slot[m].domain_number : 8'($urandom);
      7'd20: return chance(70) ? 8'h00 : 8'($urandom);
      7'd44: return chance(90) ? harness.slot[m].sequence_id[15:8] : 8'($urandom);
      7'd45: return chance(85) ? harness.slot[m].sequence_id[7:0] : 8'($urandom);
      default: return 8'($urandom);
    endcase
  endfunction

  // Each port's one-step Sync in flight, as the harness tracks it, so that
  // reports and dropped completions name it
  int loads = 0;
  int clears = 0;
  int reports = 0;
  int drops = 0;
  int inserted = 0;
  int takes = 0;
  wc_tx_body_onestep_t body;
  logic [NP-1:0] link_up = '1;

  always @(posedge clk) begin
    if (!rst_n) begin
      sync_tx_valid <= 1'b0;
    end else begin
      if (harness.take) takes++;
      if (!sync_tx_valid || harness.take) begin
        sync_tx_valid    <= chance(20);
        sync_tx          <= '0;
        sync_tx.kind     <= TXK_SYNC;
        sync_tx.domain   <= DOMAIN_W'($urandom % ND);
        sync_tx.port_mask <= MAX_PORTS'($urandom % (1 << NP));
        sync_tx.ref_id   <= 16'($urandom);
        body = '0;
        body.one_step = 1'b1;
        body.prepared = 64'($urandom % 32'h0100_0000);
        body.step = $urandom % 32'h8_0000;
        body.ref_count = harness.count + COUNT_W'(chance(90) ? 60 + $urandom % 200 : $urandom);
        sync_tx.body <= TX_BODY_W'(body);
      end
    end
    count_fast     <= chance(60);
    start_ok       <= chance(70);
    req_valid      <= chance(3);
    req_domain     <= DOMAIN_W'($urandom % ND);
    req_ports      <= NP'($urandom);
    pick_valid     <= chance(10);
    pick_job       <= '0;
    pick_job.port  <= PORT_W'($urandom % NP);
    pick_job.kind  <= chance(70) ? TXK_SYNC : wc_tx_kind_e'($urandom % 7);
    pick_job.domain <= DOMAIN_W'($urandom % ND);
    pick_job.slot  <= 1'($urandom);
    build_abort    <= chance(2);
    build_two_step <= chance(20);
    done_port      <= PORT_W'($urandom % NP);
    ram_grant      <= chance(70);
    ram_rdata      <= {8{$urandom}};
    sync_rpt_ready <= chance(80);
    sync_rpt_valid <= 1'b0;
    rpt            <= '0;
    for (int m = 0; m < NP; m++) begin
      if (link_up[m] && $urandom % 3000 == 0) link_up[m] <= 1'b0;
      else if (!link_up[m] && chance(2)) link_up[m] <= 1'b1;
      port_up[m]     <= rst_n && harness.tx_up[m] && link_up[m];
      sync_tlast[m]  <= chance(5);
      cpl_valid[m]   <= chance(4);
      cpl_dropped[m] <= chance(15);
      cpl_tag[m]     <= {3'(chance(70) ? TXK_SYNC : $urandom % 7), 2'($urandom % ND), 3'($urandom)};
      frame_start[m] <= chance(30);
      frame_stop[m]  <= harness.position[m] >= 7'd59 ? chance(40) : chance(1);
      frame_byte[m]  <= pick_byte(m, harness.in_frame[m] ? harness.position[m] + 7'd1 : 7'd0);
      stamp_ready[m] <= chance(80);
    end

    // A routed Sync report, for the Sync in flight when there is one
    if (chance(3)) begin
      automatic int m = $urandom % NP;
      sync_rpt_valid   <= 1'b1;
      rpt.port         <= PORT_W'(m);
      rpt.kind         <= TXK_SYNC;
      rpt.domain       <= checks.in_flight[m] && chance(80) ? checks.flight_domain[m] :
                          DOMAIN_W'($urandom % ND);
      rpt.sequence_id  <= checks.flight_sequence[m];
      rpt.fallback     <= 1'($urandom);
    end

    if (rst_n) begin
      for (int m = 0; m < NP; m++) begin
        if (checks.load_start[m]) loads++;
        if (harness.slot_clear[m]) clears++;
        if (checks.reported[m] && checks.in_flight[m]) reports++;
        if (checks.dropped[m] && checks.in_flight[m]) drops++;
        if (harness.one_step_in[m] && !harness.txd_out[m][1] && !harness.tx_er_out[m])
          inserted++;
      end
    end
  end

  initial begin
    one_step_enable = 2'b11;
    port_up = '0;
    start_ok = 1'b0;
    req_valid = 1'b0;
    req_domain = '0;
    req_ports = '0;
    pick_valid = 1'b0;
    pick_job = '0;
    build_abort = 1'b0;
    build_two_step = 1'b0;
    done_port = '0;
    sync_tlast = '0;
    cpl_valid = '0;
    cpl_tag = '0;
    cpl_dropped = '0;
    ram_grant = 1'b0;
    ram_rdata = '0;
    frame_start = '0;
    frame_stop = '0;
    frame_byte = '0;
    stamp_ready = '0;
    count_fast = 1'b0;
    sync_rpt_ready = 1'b0;
    sync_tx_valid = 1'b0;
    sync_tx = '0;
    rpt = '0;
    sync_rpt_valid = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    tx_rst_n = 1'b1;
    repeat (CYCLES / 2) @(negedge clk);

    // Core reset in mid-traffic
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (CYCLES / 2) @(negedge clk);

    $display("takes %0d, loads %0d, clears %0d, reports %0d, dropped %0d, inserted %0d", takes,
             loads, clears, reports, drops, inserted);
    if (loads > 200 && clears > 20 && reports > 20 && drops > 5) $display("TEST PASSED");
    else $display("TEST FAILED: too little traffic");
    $finish;
  end

endmodule
