// Random stimulus for the Follow_Up guard harness
module tb_fv_guard;
  timeunit 1ns; timeprecision 1ps;

  import wc_pkg::*;
  import wc_msg_pkg::*;

  localparam int unsigned NP = WC_CFG_SMALL.num_ports;
  localparam int unsigned ND = WC_CFG_SMALL.num_domains;
  localparam int unsigned CYCLES = 100_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1.111 clk = ~clk;

  // Harness inputs
  logic [NP-1:0] port_up;
  logic [NP-1:0][SERIAL_W-1:0] epoch;
  logic job_valid;
  job_t job;
  logic job_lost;
  logic sync_ref_valid;
  logic [DOMAIN_W-1:0] sync_ref_domain;
  logic [15:0] sync_ref_id;
  logic [NP-1:0][ND-1:0] fup_head;
  logic ram_grant;
  logic ram_free;
  logic [CTX_DATA_W-1:0] ram_rdata;
  logic refuse_evt_ack;

  fv_guard harness (.*);

  fv_guard_sva #(
      .NP(NP)
  ) checks (
      .clk         (clk),
      .rst_n       (rst_n),
      .epoch       (epoch),
      .job_valid   (job_valid),
      .job         (job),
      .job_ready   (harness.job_ready),
      .ram_op      (harness.ram_op),
      .ram_grant   (ram_grant),
      .ram_rdata   (ram_rdata),
      .build_active(harness.build_active),
      .bank_we     (harness.bank_we),
      .bank_waddr  (harness.bank_waddr),
      .bank_wdata  (harness.bank_wdata),
      .commit_valid(harness.commit_valid)
  );

  function automatic logic chance(input int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  // The arbiter grants every step once a build has started
  assign ram_grant = harness.build_active || ram_free;

  int commits = 0;
  int refusals = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (harness.commit_valid && harness.frame.kind == TXK_FOLLOW_UP) commits <= commits + 1;
      if (harness.abort_valid && harness.frame.kind == TXK_FOLLOW_UP) refusals <= refusals + 1;

      // Jobs are held until taken
      if (!job_valid || harness.job_ready) begin
        job_valid  <= chance(40);
        job.port   <= PORT_W'($urandom % NP);
        job.domain <= DOMAIN_W'($urandom % ND);
        job.kind   <= chance(60) ? TXK_FOLLOW_UP : wc_tx_kind_e'($urandom % 5);
        job.slot   <= 1'($urandom);
      end
      job_lost <= chance(2);
      ram_free <= chance(70);

      // Read data with small sequenceIds, so the guard often matches
      ram_rdata <= {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
      ram_rdata[15:0] <= 16'($urandom % 4);
      ram_rdata[PD_GUARD_SEQ+:16] <= 16'($urandom % 4);
      ram_rdata[PD_GUARD_VALID] <= chance(80);
      ram_rdata[PD_GUARD_EPOCH+:SERIAL_W] <= chance(90) ? epoch[$urandom%NP] : SERIAL_W'($urandom);
      ram_rdata[PD_GUARD_PREV_SEQ+:16] <= 16'($urandom % 4);
      ram_rdata[PD_GUARD_PREV_VALID] <= chance(50);
      ram_rdata[PD_GUARD_PREV_EPOCH+:SERIAL_W] <= chance(90) ? epoch[$urandom%NP] :
          SERIAL_W'($urandom);

      for (int p = 0; p < NP; p++) begin
        if (chance(1) && chance(5)) begin
          port_up[p] <= 1'b0;
          epoch[p]   <= epoch[p] + 1'b1;
        end else if (!port_up[p] && chance(10)) begin
          port_up[p] <= 1'b1;
        end
      end
      sync_ref_valid <= chance(20);
      sync_ref_domain <= DOMAIN_W'($urandom % ND);
      sync_ref_id <= 16'($urandom);
      fup_head <= (NP * ND)'($urandom);
      refuse_evt_ack <= chance(50);
    end
  end

  initial begin
    port_up = '1;
    epoch = '0;
    job_valid = 1'b0;
    job = '0;
    job_lost = 1'b0;
    sync_ref_valid = 1'b0;
    sync_ref_domain = '0;
    sync_ref_id = '0;
    fup_head = '0;
    ram_free = 1'b1;
    ram_rdata = '0;
    refuse_evt_ack = 1'b0;

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (CYCLES) @(posedge clk);
    $display("Follow_Ups committed %0d, refused or lost %0d", commits, refusals);
    if (commits < 100 || refusals < 100) $error("too little traffic for the checks");
    else $display("TEST PASSED");
    $finish;
  end

endmodule
