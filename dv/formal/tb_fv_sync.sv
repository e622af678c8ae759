// Random stimulus for the wc_sync pairing harness
module tb_fv_sync;
  timeunit 1ns; timeprecision 1ps;

  import wc_pkg::*;

  localparam int unsigned NP = WC_CFG_SMALL.num_ports;
  localparam int unsigned ND = WC_CFG_SMALL.num_domains;
  localparam int unsigned CYCLES = 200_000;
  localparam int unsigned RESET_AT = 120_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1.111 clk = ~clk;

  // Harness inputs
  logic [NP-1:0] port_up;
  wc_role_vec_t port_role;
  logic [NP-1:0] as_capable;
  logic [ND-1:0] gm_change;
  logic rx_valid;
  wc_rx_msg_t rx;
  logic tmr_valid;
  wc_tmr_evt_t tmr;
  logic tmr_set_ready;
  logic tx_ready;
  logic rpt_valid;
  wc_tx_rpt_t rpt;
  logic cnt_ready;
  logic alu_req_ready;
  logic [ALU_W-1:0] alu_result;
  logic alu_overflow;
  logic lookup_free;
  logic lookup_answer;
  wc_pd_lookup_rsp_t lookup_data;
  logic ctx_ready;
  logic [CTX_DATA_W-1:0] ctx_fill;
  logic [PORT_W-1:0] watch_port;
  logic [DOMAIN_W-1:0] watch_domain;
  logic [15:0] watch_sequence;

  fv_sync harness (.*);

  // One checker for each port, domain and low sequenceId; the harness itself
  // watches the triple given on its watch inputs
  localparam int unsigned WATCHED = 32;

  for (genvar p = 0; p < NP; p++) begin : g_port
    for (genvar d = 0; d < ND; d++) begin : g_domain
      for (genvar s = 0; s < WATCHED; s++) begin : g_sequence
        fv_sync_sva #(
            .NP         (NP),
            .ND         (ND),
            .UNIT_CHECKS(p == 0 && d == 0 && s == 0)
        ) checks (
            .clk           (clk),
            .rst_n         (rst_n),
            .tx_valid      (harness.tx_valid),
            .tx            (harness.tx),
            .tx_ready      (tx_ready),
            .rpt_valid     (rpt_valid),
            .rpt           (rpt),
            .rpt_ready     (harness.rpt_ready),
            .rx_valid      (rx_valid),
            .rx_ready      (harness.rx_ready),
            .timeout_taken (harness.timeout_taken),
            .timeout_domain(harness.timeout_domain),
            .relay_start   (harness.relay_start),
            .relay_domain  (harness.relay_domain),
            .watch_port    (PORT_W'(p)),
            .watch_domain  (DOMAIN_W'(d)),
            .watch_sequence(16'(s))
        );
      end
    end
  end

  function automatic logic chance(input int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  // One egress report per port of each requested Sync, after a random delay
  typedef struct {
    int port;
    int domain;
    logic [15:0] ref_id;
    int due;
  } pending_t;

  pending_t pending[$];
  logic [15:0] egress_sequence[NP][ND];
  int cycle = 0;

  // Counts that show the checks saw traffic
  int fups = 0;
  int watched_fups = 0;
  int low_fups = 0;
  int timeouts = 0;
  int reports = 0;
  int old_reports = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && harness.tx_valid && tx_ready) begin
      if (harness.tx.kind == TXK_FOLLOW_UP) fups <= fups + 1;
      if (harness.fup_watched) watched_fups <= watched_fups + 1;
      if (harness.tx.kind == TXK_FOLLOW_UP && harness.fup_body.sequence_id < WATCHED) begin
        low_fups <= low_fups + 1;
      end
      if (harness.tx.kind == TXK_SYNC && !harness.tx.cancel) begin
        for (int p = 0; p < NP; p++) begin
          // One report in five comes after the next Syncs, for the old relays
          if (harness.tx.port_mask[p] && !chance(5)) begin
            pending.push_back('{p, int'(harness.tx.domain), harness.tx.ref_id,
                              cycle + (chance(20) ? 150 + int'($urandom % 600) :
                                       2 + int'($urandom % 40))});
          end
        end
      end
    end
    if (rst_n && harness.timeout_taken) timeouts <= timeouts + 1;
    if (rst_n && rpt_valid && harness.rpt_ready && harness.dut.dut.control.report_match &&
        harness.dut.dut.control.report_old) begin
      old_reports <= old_reports + 1;
    end
  end

  // Report channel, held until taken
  task automatic drive_report();
    int due;
    if (rpt_valid && !harness.rpt_ready) return;
    rpt_valid <= 1'b0;
    if (rpt_valid && harness.rpt_ready) reports <= reports + 1;
    due = -1;
    foreach (pending[i]) begin
      if (due < 0 && pending[i].due <= cycle) due = i;
    end
    if (due >= 0 && chance(60)) begin
      pending_t head;
      head = pending[due];
      pending.delete(due);
      rpt_valid <= 1'b1;
      rpt <= '0;
      rpt.kind <= TXK_SYNC;
      rpt.port <= PORT_W'(head.port);
      rpt.domain <= DOMAIN_W'(head.domain);
      rpt.ref_id <= head.ref_id;
      rpt.sequence_id <= egress_sequence[head.port][head.domain];
      rpt.tx_ts <= wc_raw_ts_t'($urandom);
      rpt.dropped <= chance(10);
      rpt.two_step <= !chance(10);
      egress_sequence[head.port][head.domain] <= egress_sequence[head.port][head.domain] + 1'b1;
    end else if (chance(1) && chance(20)) begin
      // A stale report of a Sync that was never requested
      rpt_valid <= 1'b1;
      rpt <= '0;
      rpt.kind <= TXK_SYNC;
      rpt.port <= PORT_W'($urandom % NP);
      rpt.domain <= DOMAIN_W'($urandom % ND);
      rpt.ref_id <= 16'($urandom % 4);
      rpt.sequence_id <= 16'hF000 | 16'($urandom % 256);
    end
  endtask

  // Received Sync and Follow_Up, mostly from the slave port. An offer is held
  // until taken, or withdrawn after four cycles as dispatch may do.
  logic [15:0] upstream[ND];
  logic fup_next[ND];
  int rx_wait = 0;
  bit withdraw;

  task automatic drive_rx();
    int domain;
    int slave;
    if (rx_valid && !harness.rx_ready) begin
      rx_wait++;
      if (!(withdraw && rx_wait >= 4 && chance(20))) return;
      rx_wait = 0;
      rx_valid <= 1'b0;
      return;
    end
    rx_wait = 0;
    rx_valid <= 1'b0;
    if (!chance(1)) return;
    domain = chance(97) ? int'($urandom % ND) : ND + int'($urandom % 2);
    slave  = 0;
    for (int p = 0; p < NP; p++) if (port_role[domain%ND][p] == ROLE_SLAVE) slave = p;
    rx_valid <= 1'b1;
    rx <= '0;
    rx.domain <= DOMAIN_W'(domain);
    rx.port <= chance(95) ? PORT_W'(slave) : PORT_W'($urandom % NP);
    rx.rx_ts <= wc_raw_ts_t'($urandom);
    rx.body <= {
      $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
    };
    rx.correction <= {$urandom, $urandom};
    if (!fup_next[domain%ND] || chance(10)) begin
      upstream[domain%ND] <= upstream[domain%ND] + 1'b1;
      fup_next[domain%ND] <= 1'b1;
      rx.msg_type <= MSG_SYNC;
      rx.flags <= chance(97) ? FLAG_TWO_STEP : 16'h0000;
      rx.sequence_id <= upstream[domain%ND] + 1'b1;
    end else begin
      fup_next[domain%ND] <= chance(5);
      rx.msg_type <= chance(98) ? MSG_FOLLOW_UP : MSG_ANNOUNCE;
      rx.sequence_id <= chance(
          90
      ) ? upstream[domain%ND] : upstream[domain%ND] + 16'($urandom % 3) - 16'd1;
    end
  endtask

  // Roles, links and the other neighbours
  task automatic drive_port_state();
    for (int d = 0; d < ND; d++) begin
      if (chance(1) && chance(4)) begin
        int slave;
        slave = $urandom % NP;
        for (int p = 0; p < NP; p++) begin
          port_role[d][p] <= (p == slave) ?
              ROLE_SLAVE : (chance(85) ? ROLE_MASTER : wc_role_e'($urandom % 4));
        end
      end
    end
    for (int p = 0; p < NP; p++) begin
      if (chance(1) && chance(2)) port_up[p] <= !port_up[p];
      else if (!port_up[p] && chance(2)) port_up[p] <= 1'b1;
      if (chance(1) && chance(2)) as_capable[p] <= !as_capable[p];
      else if (!as_capable[p] && chance(2)) as_capable[p] <= 1'b1;
    end
    for (int d = 0; d < ND; d++) gm_change[d] <= chance(1) && chance(1);
  endtask

  task automatic drive_neighbours();
    tmr_valid <= 1'b0;
    if (chance(1) && chance(10)) begin
      tmr_valid <= 1'b1;
      tmr <= '0;
      tmr.kind <= chance(
          50
      ) ? TMR_SYNC_RX_TIMEOUT : (chance(
          80
      ) ? TMR_FUP_TIMEOUT : wc_tmr_kind_e'($urandom % 8));
      tmr.domain <= DOMAIN_W'($urandom % ND);
      tmr.port <= PORT_W'($urandom % NP);
    end
    tmr_set_ready <= chance(80);
    tx_ready <= chance(70);
    cnt_ready <= chance(80);
    alu_req_ready <= chance(85);
    alu_result <= {$urandom, $urandom, $urandom};
    alu_overflow <= chance(2);
    lookup_free <= chance(80);
    lookup_answer <= chance(50);
    lookup_data <= {$urandom, $urandom, $urandom, $urandom};
    ctx_ready <= chance(75);
    ctx_fill <= {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      drive_report();
      drive_rx();
      drive_port_state();
      drive_neighbours();
    end
  end

  initial begin
    int seed_sequence;
    watch_port = PORT_W'($urandom % NP);
    watch_domain = DOMAIN_W'($urandom % ND);
    watch_sequence = 16'($urandom % 24);
    withdraw = $test$plusargs("withdraw");
    port_up = '1;
    as_capable = '1;
    gm_change = '0;
    port_role = '0;
    for (int d = 0; d < ND; d++) begin
      for (int p = 0; p < NP; p++) port_role[d][p] = (p == d % NP) ? ROLE_SLAVE : ROLE_MASTER;
      upstream[d] = 16'($urandom);
      fup_next[d] = 1'b0;
      for (int p = 0; p < NP; p++) egress_sequence[p][d] = '0;
    end
    rx_valid = 1'b0;
    rx = '0;
    tmr_valid = 1'b0;
    tmr = '0;
    rpt_valid = 1'b0;
    rpt = '0;
    {tmr_set_ready, tx_ready, cnt_ready, alu_req_ready, lookup_free, lookup_answer, ctx_ready} = '1;
    alu_result = '0;
    alu_overflow = 1'b0;
    lookup_data = '0;
    ctx_fill = '0;
    $display("watching port %0d domain %0d sequenceId %0d", watch_port, watch_domain,
             watch_sequence);

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    // Reset once in mid-traffic; the checks restart with the unit
    wait (cycle == RESET_AT);
    @(negedge clk) rst_n = 1'b0;
    rx_valid  = 1'b0;
    rpt_valid = 1'b0;
    pending.delete();
    repeat (3) @(posedge clk);
    @(negedge clk) rst_n = 1'b1;

    wait (cycle == CYCLES);
    $display("Follow_Ups %0d (%0d seen by the checkers, %0d of the harness triple)", fups,
             low_fups, watched_fups);
    $display("reports %0d (%0d of old relays), receipt timeouts taken %0d", reports, old_reports,
             timeouts);
    // Withdrawn offers abandon many pairings, so fewer relays live on as old
    // ones in that variant
    if (fups < 100 || timeouts < 10 || low_fups < 20 || old_reports < (withdraw ? 1 : 5)) begin
      $error("too little traffic for the checks");
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
