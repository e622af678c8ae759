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
  logic                               rst_n = 1'b1;
  logic                               tx_rst_n = 1'b1;
  logic       [      NP-1:0]          one_step_enable;
  logic       [      NP-1:0]          port_up;
  wc_role_vec_t                       port_role;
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

  // Slot loading under the harness, wired to two real transmit shims fed by
  // the frame sources of the shim harness
  logic             [NP-1:0]      slot_valid;
  wc_onestep_slot_t [NP-1:0]      slot;
  logic             [NP-1:0]      slot_clear;
  logic             [NP-1:0]      slot_ready;
  logic             [NP-1:0]      slot_busy;
  logic             [NP-1:0]      tx_up;
  logic             [COUNT_W-1:0] count;
  logic             [NP-1:0]      tx_en;
  logic             [NP-1:0][7:0] txd;
  logic             [NP-1:0]      in_frame;
  logic             [NP-1:0][6:0] position;
  logic             [NP-1:0][7:0] txd_out;
  logic             [NP-1:0]      tx_en_out;
  logic             [NP-1:0]      tx_er_out;
  logic             [NP-1:0]      stamp_valid;
  wc_tx_stamp_t     [NP-1:0]      stamp;
  logic             [NP-1:0]      fallback_count_pulse;
  logic             [NP-1:0]      one_step_in;

  fv_slots harness (.*);

  fv_slot_dut shims (
      .clk                 (clk),
      .rst_n               (rst_n),
      .tx_rst_n            (tx_rst_n),
      .count_gray          (count ^ (count >> 1)),
      .tx_en               (tx_en),
      .txd                 (txd),
      .txd_out             (txd_out),
      .tx_en_out           (tx_en_out),
      .tx_er_out           (tx_er_out),
      .stamp_valid         (stamp_valid),
      .stamp               (stamp),
      .stamp_ready         (stamp_ready),
      .slot_valid          (slot_valid),
      .slot                (slot),
      .slot_ready          (slot_ready),
      .slot_clear          (slot_clear),
      .slot_busy           (slot_busy),
      .tx_up               (tx_up),
      .fallback_count_pulse(fallback_count_pulse)
  );

  for (genvar m = 0; m < NP; m++) begin : g_line
    fv_slot_line source (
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

    fv_slot_frame frame (
        .clk        (clk),
        .rst_n      (rst_n),
        .in_frame   (in_frame[m]),
        .position   (position[m]),
        .txd        (txd[m]),
        .txd_out    (txd_out[m]),
        .tx_er_out  (tx_er_out[m]),
        .slot_valid (slot_valid[m]),
        .load_open  (slot_valid[m] || harness.load_waiting[m] || harness.withdrawn[m]),
        .slot       (slot[m]),
        .one_step_in(one_step_in[m])
    );
  end

  fv_slots_sva #(
      .NP(NP)
  ) checks (
      .clk           (clk),
      .rst_n         (rst_n),
      .port_up       (port_up),
      .sync_tx_valid (sync_tx_valid),
      .sync_tx_domain(sync_tx.domain),
      .start         (harness.start),
      .start_load    (harness.start_load),
      .take          (harness.take),
      .sync_tlast    (sync_tlast),
      .cpl_valid     (cpl_valid),
      .cpl_tag       (cpl_tag),
      .cpl_dropped   (cpl_dropped),
      .rpt           (rpt),
      .sync_rpt_valid(sync_rpt_valid),
      .sync_rpt_ready(sync_rpt_ready),
      .slot_valid    (slot_valid),
      .slot          (slot),
      .slot_ready    (slot_ready),
      .slot_busy     (slot_busy),
      .slot_clear    (slot_clear),
      .tx_up         (tx_up)
  );

  for (genvar m = 0; m < NP; m++) begin : g_check
    fv_slot_sva frames (
        .clk       (clk),
        .rst_n     (rst_n),
        .tx_rst_n  (tx_rst_n),
        .in_frame  (in_frame[m]),
        .position  (position[m]),
        .txd       (txd[m]),
        .txd_out   (txd_out[m]),
        .tx_er_out (tx_er_out[m]),
        .slot_valid(slot_valid[m]),
        .slot      (slot[m]),
        .slot_ready(slot_ready[m]),
        .slot_busy (slot_busy[m]),
        .tx_up     (tx_up[m])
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
      7'd18: return chance(80) ? slot[m].domain_number : 8'($urandom);
      7'd20: return chance(70) ? 8'h00 : 8'($urandom);
      7'd44: return chance(90) ? slot[m].sequence_id[15:8] : 8'($urandom);
      7'd45: return chance(85) ? slot[m].sequence_id[7:0] : 8'($urandom);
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

  // Random choices, gated below by the rules that wc_msg keeps
  logic          req_coin = 1'b0;
  logic          start_coin = 1'b0;
  logic          pick_coin = 1'b0;
  job_t          pick_raw = '0;
  logic          end_coin = 1'b0;
  int unsigned   end_kind = 0;
  logic          grant_coin = 1'b0;
  logic          rpt_coin = 1'b0;
  logic [NP-1:0] cpl_coin = '0;
  logic [NP-1:0] unstreamed;

  assign req_valid = req_coin && !harness.loading;
  assign start_ok = start_coin && !req_coin;
  assign ram_grant = grant_coin && harness.ram_op.valid;

  always_comb begin
    pick_job = pick_raw;
    if (pick_raw.one_step) begin
      pick_job.kind   = TXK_SYNC;
      pick_job.domain = harness.one_step_domain[pick_raw.port];
    end
    pick_valid = pick_coin && (!pick_raw.one_step ||
        (harness.one_step[pick_raw.port] && !harness.building[pick_raw.port]));
    build_abort    = end_coin && end_kind == 0 && harness.building[done_port];
    build_two_step = end_coin && end_kind == 1 && harness.building[done_port];
    sync_tlast     = '0;
    sync_tlast[done_port] = end_coin && end_kind >= 2 && harness.building[done_port];
    for (int m = 0; m < NP; m++) begin
      unstreamed[m] = harness.in_flight[m] && !harness.streamed[m];
      cpl_valid[m] = cpl_coin[m] && !(unstreamed[m] && cpl_tag[m][7:5] == 3'(TXK_SYNC) &&
          cpl_tag[m][4:3] == harness.flight_domain[m]);
    end
    sync_rpt_valid = rpt_coin && !(unstreamed[rpt.port] &&
        rpt.domain == harness.flight_domain[rpt.port]);
  end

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
    if (chance(1)) port_role[$urandom % ND][$urandom % NP] <= chance(80) ? ROLE_MASTER : 2'($urandom);
    req_coin       <= chance(3);
    start_coin     <= chance(70);
    req_domain     <= DOMAIN_W'($urandom % ND);
    req_ports      <= NP'($urandom);
    pick_coin      <= chance(10);
    pick_raw       <= '0;
    pick_raw.port  <= PORT_W'($urandom % NP);
    pick_raw.domain <= DOMAIN_W'($urandom % ND);
    pick_raw.kind  <= wc_tx_kind_e'($urandom % 7);
    pick_raw.slot  <= 1'($urandom);
    pick_raw.one_step <= chance(70);
    end_coin       <= chance(10);
    end_kind       <= $urandom % 8;
    done_port      <= PORT_W'($urandom % NP);
    grant_coin     <= chance(70);
    ram_rdata      <= {8{$urandom}};
    sync_rpt_ready <= chance(80);
    rpt_coin       <= chance(3);
    rpt            <= '0;
    rpt.port       <= PORT_W'($urandom % NP);
    rpt.kind       <= TXK_SYNC;
    rpt.domain     <= DOMAIN_W'($urandom % ND);
    rpt.sequence_id <= 16'($urandom);
    rpt.two_step   <= 1'($urandom);
    for (int m = 0; m < NP; m++) begin
      if (link_up[m] && $urandom % 3000 == 0) link_up[m] <= 1'b0;
      else if (!link_up[m] && chance(2)) link_up[m] <= 1'b1;
      port_up[m]     <= rst_n && tx_up[m] && link_up[m];
      cpl_coin[m]    <= chance(4);
      cpl_dropped[m] <= chance(15);
      cpl_tag[m]     <= {3'(chance(70) ? TXK_SYNC : $urandom % 7), 2'($urandom % ND), 3'($urandom)};
      frame_start[m] <= chance(30);
      frame_stop[m]  <= position[m] >= 7'd59 ? chance(40) : chance(1);
      frame_byte[m]  <= pick_byte(m, in_frame[m] ? position[m] + 7'd1 : 7'd0);
      stamp_ready[m] <= chance(80);
    end

    if (rst_n) begin
      for (int m = 0; m < NP; m++) begin
        if (checks.load_start[m]) loads++;
        if (slot_clear[m]) clears++;
        if (checks.reported[m] && checks.in_flight[m]) reports++;
        if (checks.dropped[m]) drops++;
        if (one_step_in[m] && !txd_out[m][1] && !tx_er_out[m])
          inserted++;
      end
    end
  end

  // Resets assert after time zero, so every reset input sees its edge
  initial begin
    #1;
    rst_n = 1'b0;
    tx_rst_n = 1'b0;
  end

  initial begin
    one_step_enable = 2'b11;
    port_up = '0;
    port_role = '0;
    for (int d = 0; d < ND; d++) for (int m = 0; m < NP; m++) port_role[d][m] = ROLE_MASTER;
    cpl_tag = '0;
    cpl_dropped = '0;
    ram_rdata = '0;
    req_domain = '0;
    req_ports = '0;
    done_port = '0;
    rpt = '0;
    frame_start = '0;
    frame_stop = '0;
    frame_byte = '0;
    stamp_ready = '0;
    count_fast = 1'b0;
    sync_rpt_ready = 1'b0;
    sync_tx_valid = 1'b0;
    sync_tx = '0;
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
