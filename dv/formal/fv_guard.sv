// Follow_Up guard harness of the wc_msg frame builder
module fv_guard
  import wc_pkg::*;
  import wc_msg_pkg::*;
#(
    localparam wc_cfg_t CFG = WC_CFG_SMALL,
    localparam int unsigned NP = CFG.num_ports,
    localparam int unsigned ND = CFG.num_domains
) (
    input logic clk,
    input logic rst_n,

    // Free environment
    input logic [        NP-1:0]               port_up,
    input logic [        NP-1:0][SERIAL_W-1:0] epoch,
    input logic                                job_valid,
    input job_t                                job,
    input logic                                job_lost,
    input logic                                sync_ref_valid,
    input logic [  DOMAIN_W-1:0]               sync_ref_domain,
    input logic [          15:0]               sync_ref_id,
    input logic [        NP-1:0][      ND-1:0] fup_head,
    input logic                                ram_grant,
    input logic [CTX_DATA_W-1:0]               ram_rdata,
    input logic                                refuse_evt_ack
);

  localparam int unsigned SEQUENCE_WORD = 5;

  wc_regs_t regs;
  assign regs = '0;

  // Unit under proof
  ram_op_t                                   ram_op;
  logic                                      job_ready;
  logic                                      build_start;
  logic                                      build_need_next;
  logic        [       1:0]                  bank_we;
  logic        [       1:0][BANK_ADDR_W-1:0] bank_waddr;
  logic        [       1:0][           63:0] bank_wdata;
  logic                                      commit_valid;
  logic                                      abort_valid;
  logic        [PORT_W-1:0]                  done_port;
  logic                                      done_slot;
  rec_idx_t                                  done_rec;
  logic                                      build_active;
  job_t                                      build_job;
  logic                                      refuse_evt_valid;
  wc_cnt_evt_t                               refuse_evt;
  logic                                      refuse_irq;

  wc_msg_builder #(
      .CFG(CFG)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .regs            (regs),
      .port_up         (port_up),
      .epoch           (epoch),
      .job_valid       (job_valid),
      .job             (job),
      .job_lost        (job_lost),
      .job_ready       (job_ready),
      .sync_ref_valid  (sync_ref_valid),
      .sync_ref_domain (sync_ref_domain),
      .sync_ref_id     (sync_ref_id),
      .fup_head        (fup_head),
      .ram_op          (ram_op),
      .ram_grant       (ram_grant),
      .ram_rdata       (ram_rdata),
      .build_start     (build_start),
      .build_need_next (build_need_next),
      .bank_we         (bank_we),
      .bank_waddr      (bank_waddr),
      .bank_wdata      (bank_wdata),
      .commit_valid    (commit_valid),
      .abort_valid     (abort_valid),
      .done_port       (done_port),
      .done_slot       (done_slot),
      .done_rec        (done_rec),
      .build_active    (build_active),
      .build_job       (build_job),
      .refuse_evt_valid(refuse_evt_valid),
      .refuse_evt      (refuse_evt),
      .refuse_evt_ack  (refuse_evt_ack),
      .refuse_irq      (refuse_irq)
  );

  // Tracking of the frame being built
  job_t                   frame;
  logic                   guard_read;
  logic                   guard_seen;
  logic                   guard_valid;
  logic [           15:0] guard_sequence;
  logic                   guard_prev_valid;
  logic [           15:0] guard_prev_sequence;
  logic                   sequence_seen;
  logic [           15:0] frame_sequence;
  logic [ CTX_ADDR_W-1:0] guard_addr;
  logic [BANK_ADDR_W-1:0] sequence_addr;

  assign guard_addr = ctx_pd_addr(frame.port, frame.domain, 2'(PD_TX));
  assign sequence_addr = slot_base(frame.port, frame.slot) + BANK_ADDR_W'(SEQUENCE_WORD >> 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame          <= '0;
      guard_read     <= 1'b0;
      guard_seen     <= 1'b0;
      guard_valid    <= 1'b0;
      guard_sequence <= '0;
      guard_prev_valid <= 1'b0;
      guard_prev_sequence <= '0;
      sequence_seen  <= 1'b0;
      frame_sequence <= '0;
    end else begin
      if (job_valid && job_ready) begin
        frame         <= job;
        guard_seen    <= 1'b0;
        sequence_seen <= 1'b0;
      end

      // Guard word: the port-domain transmit word read during this build
      guard_read <= ram_op.valid && ram_grant && !ram_op.write && build_active &&
          ram_op.addr == guard_addr;
      if (guard_read) begin
        guard_seen <= 1'b1;
        guard_valid    <= ram_rdata[PD_GUARD_VALID] &&
            ram_rdata[PD_GUARD_EPOCH+:SERIAL_W] == epoch[frame.port];
        guard_sequence <= ram_rdata[PD_GUARD_SEQ+:16];
        guard_prev_valid <= ram_rdata[PD_GUARD_PREV_VALID] &&
            ram_rdata[PD_GUARD_PREV_EPOCH+:SERIAL_W] == epoch[frame.port];
        guard_prev_sequence <= ram_rdata[PD_GUARD_PREV_SEQ+:16];
      end

      // sequenceId, frame bytes 44 and 45, in the odd bank
      if (bank_we[1] && bank_waddr[1] == sequence_addr) begin
        sequence_seen  <= 1'b1;
        frame_sequence <= {bank_wdata[1][39:32], bank_wdata[1][47:40]};
      end
    end
  end

  logic fup_commit;

  assign fup_commit = commit_valid && frame.kind == TXK_FOLLOW_UP;

  // Environment rules
`ifdef FORMAL
  logic first_cycle = 1'b1;
  always_ff @(posedge clk) first_cycle <= 1'b0;
  always_comb
    if (first_cycle)
      assume (!rst_n);
      else assume (rst_n);
`endif

  job_t job_last;
  logic job_waiting;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_waiting <= 1'b0;
      job_last <= '0;
    end else begin
      job_waiting <= job_valid && !job_ready;
      job_last <= job;
    end
  end

  // The scheduler holds its job until taken, for a port and domain of the build
  a_job_held :
  assume property (@(posedge clk) !rst_n || !job_waiting || (job_valid && job == job_last));
  a_job_range :
  assume property (@(posedge clk) 32'(job.port) < NP && 32'(job.domain) < ND);
  // Once a build has started the arbiter grants each of its steps
  a_mid_frame :
  assume property (@(posedge clk) !rst_n || !(build_active && ram_op.valid) || ram_grant);

  // Properties
  p_fup_guard_read :
  assert property (@(posedge clk) !rst_n || !fup_commit || (guard_seen || guard_read));
  p_fup_guard_valid :
  assert property (@(posedge clk) !rst_n || !fup_commit || guard_valid || guard_prev_valid);
  p_fup_guard_sequence :
  assert property (@(posedge clk) !rst_n || !fup_commit ||
      (sequence_seen && ((guard_valid && frame_sequence == guard_sequence) ||
                         (guard_prev_valid && frame_sequence == guard_prev_sequence))));

endmodule
