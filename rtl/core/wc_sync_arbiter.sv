// Arbiters of the ports that the job slots of the Sync relay share: the two
// ALU channels, the peer-delay lookup and the context RAM port. A request is
// held until it is taken. The context port serves the pairing write and the
// loader reads ahead of the jobs, and routes each read response back to its
// requester through a small queue.
module wc_sync_arbiter
  import wc_pkg::*;
  import wc_sync_pkg::*;
#(
    parameter type alu_req_t = wc_alu_req_t,
    parameter type lookup_req_t = wc_pd_lookup_req_t,
    parameter type ctx_req_t = wc_ctx_req_t
) (
    input logic clk,
    // Waiver: rst_n also disables the assertions
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    // Job requests
    input  logic                           job_busy         [JOBS],
    input  wc_sync_job_kind_e              job_kind         [JOBS],
    input  logic              [PORT_W-1:0] job_port         [JOBS],
    input  logic                           job_alu_want     [JOBS],
    input  logic                           job_alu_onestep  [JOBS],
    input  alu_req_t                       job_alu_req      [JOBS],
    output logic                           job_alu_grant    [JOBS],
    input  logic                           job_lookup_want  [JOBS],
    output logic                           job_lookup_grant [JOBS],
    output logic                           job_lookup_rsp   [JOBS],
    input  logic                           job_ctx_want     [JOBS],
    input  ctx_req_t                       job_ctx_req      [JOBS],
    output logic                           job_ctx_grant    [JOBS],
    output logic                           job_ctx_held     [JOBS],
    output logic                           job_ctx_rsp_valid[JOBS],

    // Pairing write and loader reads
    input  logic                      pair_write_want,
    input  ctx_req_t                  pair_write_req,
    output logic                      pair_write_raised,
    input  logic                      loader_read_want,
    input  logic     [CTX_ADDR_W-1:0] loader_read_addr,
    input  logic     [           1:0] loader_read_word,
    output logic                      loader_read_grant,
    output logic                      loader_rsp_valid,
    output logic     [           1:0] loader_rsp_word,

    output logic     alu_req_valid,
    output alu_req_t alu_req,
    input  logic     alu_req_ready,

    output logic     os_alu_req_valid,
    output alu_req_t os_alu_req,
    input  logic     os_alu_req_ready,

    output logic        lookup_valid,
    output lookup_req_t lookup,
    input  logic        lookup_ready,
    input  logic        lookup_rsp_valid,

    output logic     ctx_valid,
    output ctx_req_t ctx,
    input  logic     ctx_ready,
    input  logic     ctx_rsp_valid
);

  localparam int unsigned CTX_SOURCES = JOBS + 2;
  localparam int unsigned CTX_SOURCE_W = $clog2(CTX_SOURCES);
  localparam int unsigned CTX_READS = 4;

  // ALU arbitration per channel, held until taken
  logic             alu_locked;
  logic [JOB_W-1:0] alu_locked_job;
  logic [JOB_W-1:0] alu_job;
  logic             os_alu_locked;
  logic [JOB_W-1:0] os_alu_locked_job;
  logic [JOB_W-1:0] os_alu_job;

  always_comb begin
    alu_req_valid = 1'b0;
    alu_job = '0;
    os_alu_req_valid = 1'b0;
    os_alu_job = '0;
    if (alu_locked) begin
      alu_req_valid = 1'b1;
      alu_job = alu_locked_job;
    end else begin
      for (int j = JOBS - 1; j >= 0; j--) begin
        if (job_alu_want[j] && !job_alu_onestep[j]) begin
          alu_req_valid = 1'b1;
          alu_job = JOB_W'(j);
        end
      end
    end
    if (os_alu_locked) begin
      os_alu_req_valid = 1'b1;
      os_alu_job = os_alu_locked_job;
    end else begin
      for (int j = JOBS - 1; j >= 0; j--) begin
        if (job_alu_want[j] && job_alu_onestep[j]) begin
          os_alu_req_valid = 1'b1;
          os_alu_job = JOB_W'(j);
        end
      end
    end
    alu_req = job_alu_req[0];
    os_alu_req = job_alu_req[0];
    for (int j = 1; j < JOBS; j++) begin
      if (alu_job == JOB_W'(j)) alu_req = job_alu_req[j];
      if (os_alu_job == JOB_W'(j)) os_alu_req = job_alu_req[j];
    end
  end

  // Grants kept apart from the request so that valid never reads ready
  always_comb begin
    for (int j = 0; j < JOBS; j++) begin
      job_alu_grant[j] = (alu_req_valid && alu_req_ready && alu_job == JOB_W'(j)) ||
          (os_alu_req_valid && os_alu_req_ready && os_alu_job == JOB_W'(j));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alu_locked        <= 1'b0;
      alu_locked_job    <= '0;
      os_alu_locked     <= 1'b0;
      os_alu_locked_job <= '0;
    end else begin
      alu_locked        <= alu_req_valid && !alu_req_ready;
      alu_locked_job    <= alu_job;
      os_alu_locked     <= os_alu_req_valid && !os_alu_req_ready;
      os_alu_locked_job <= os_alu_job;
    end
  end

  // Lookup, one Follow_Up job at a time
  always_comb begin
    lookup_valid = 1'b0;
    lookup = '0;
    for (int j = 0; j < JOBS; j++) begin
      if (job_lookup_want[j]) begin
        lookup_valid = 1'b1;
        lookup.port  = job_port[j];
      end
    end
    for (int j = 0; j < JOBS; j++) begin
      job_lookup_grant[j] = job_lookup_want[j] && lookup_ready;
      job_lookup_rsp[j]   = lookup_rsp_valid && job_kind[j] == JOB_FUP && job_busy[j];
    end
  end

  // Context port arbitration: pairing write, loader reads, then jobs
  logic                                ctx_locked;
  logic      [       CTX_SOURCE_W-1:0] ctx_locked_source;
  logic      [       CTX_SOURCE_W-1:0] ctx_source;
  logic                                ctx_source_want   [CTX_SOURCES];
  ctx_req_t                            ctx_source_req    [CTX_SOURCES];
  logic                                ctx_grant;
  logic                                dest_push;
  ctx_dest_t                           dest_entry;
  logic                                dest_valid;
  ctx_dest_t                           dest_head;
  logic      [$clog2(CTX_READS+1)-1:0] dest_free;

  always_comb begin
    for (int s = 0; s < CTX_SOURCES; s++) begin
      ctx_source_want[s] = 1'b0;
      ctx_source_req[s]  = '0;
    end

    ctx_source_want[0] = pair_write_want;
    ctx_source_req[0] = pair_write_req;

    ctx_source_want[1] = loader_read_want;
    ctx_source_req[1].addr = loader_read_addr;

    for (int j = 0; j < JOBS; j++) begin
      ctx_source_want[2+j] = job_ctx_want[j];
      ctx_source_req[2+j]  = job_ctx_req[j];
    end

    // Reads wait for room in the response routing queue
    for (int s = 0; s < CTX_SOURCES; s++) begin
      if (!ctx_source_req[s].write && dest_free == '0) ctx_source_want[s] = 1'b0;
    end

    ctx_valid  = 1'b0;
    ctx_source = '0;
    if (ctx_locked) begin
      ctx_valid  = 1'b1;
      ctx_source = ctx_locked_source;
    end else begin
      for (int s = CTX_SOURCES - 1; s >= 0; s--) begin
        if (ctx_source_want[s]) begin
          ctx_valid  = 1'b1;
          ctx_source = CTX_SOURCE_W'(s);
        end
      end
    end
    ctx = ctx_source_req[0];
    for (int c = 1; c < CTX_SOURCES; c++)
    if (ctx_source == CTX_SOURCE_W'(c)) ctx = ctx_source_req[c];
  end

  always_comb begin
    ctx_grant = ctx_valid && ctx_ready;
    for (int j = 0; j < JOBS; j++) begin
      job_ctx_grant[j] = ctx_grant && ctx_source == CTX_SOURCE_W'(2 + j);
      job_ctx_held[j]  = ctx_locked && ctx_locked_source == CTX_SOURCE_W'(2 + j);
    end

    pair_write_raised = ctx_valid && ctx_source == '0;
    loader_read_grant = ctx_grant && ctx_source == CTX_SOURCE_W'(1);

    dest_push = ctx_grant && !ctx.write;
    dest_entry.kind = DST_JOB;
    dest_entry.job = JOB_W'(ctx_source - CTX_SOURCE_W'(2));
    if (ctx_source == CTX_SOURCE_W'(1)) dest_entry.kind = ctx_dest_e'(loader_read_word + 2'd1);
  end


  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_locked        <= 1'b0;
      ctx_locked_source <= '0;
    end else begin
      ctx_locked        <= ctx_valid && !ctx_ready;
      ctx_locked_source <= ctx_source;
    end
  end

  // Waiver: only the head of the queue is needed
  /* verilator lint_off PINCONNECTEMPTY */
  wc_sync_fifo #(
      .T    (ctx_dest_t),
      .DEPTH(CTX_READS)
  ) dest_queue (
      .clk        (clk),
      .rst_n      (rst_n),
      .push_first (dest_push),
      .data_first (dest_entry),
      .push_second(1'b0),
      .data_second(dest_entry),
      .free       (dest_free),
      .out_valid  (dest_valid),
      .out_data   (dest_head),
      .out_ready  (ctx_rsp_valid),
      .held       (),
      .held_valid ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_comb begin
    loader_rsp_valid = ctx_rsp_valid && dest_head.kind != DST_JOB;
    loader_rsp_word  = 2'(dest_head.kind) - 2'd1;
    for (int j = 0; j < JOBS; j++) begin
      job_ctx_rsp_valid[j] = ctx_rsp_valid && dest_head.kind == DST_JOB &&
          dest_head.job == JOB_W'(j);
    end
  end

  // Assertions
  assert property (@(posedge clk) disable iff (!rst_n) alu_req_valid && !alu_req_ready |=>
      alu_req_valid && $stable(
      alu_req
  ));
  assert property (@(posedge clk) disable iff (!rst_n) os_alu_req_valid && !os_alu_req_ready |=>
      os_alu_req_valid && $stable(
      os_alu_req
  ));
  assert property (@(posedge clk) disable iff (!rst_n) ctx_valid && !ctx_ready |=> ctx_valid &&
      $stable(
      ctx
  ));
  assert property (@(posedge clk) disable iff (!rst_n) lookup_valid && !lookup_ready |=>
      lookup_valid && $stable(
      lookup
  ));
  assert property (@(posedge clk) disable iff (!rst_n) ctx_rsp_valid |-> dest_valid);

endmodule
