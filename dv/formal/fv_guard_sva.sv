// Follow_Up guard of the frame builder as concurrent assertions
module fv_guard_sva
  import wc_pkg::*;
  import wc_msg_pkg::*;
#(
    parameter int unsigned NP = 2
) (
    input logic                                      clk,
    input logic                                      rst_n,
    input logic    [        NP-1:0][   SERIAL_W-1:0] epoch,
    input logic                                      job_valid,
    input job_t                                      job,
    input logic                                      job_ready,
    input ram_op_t                                   ram_op,
    input logic                                      ram_grant,
    input logic    [CTX_DATA_W-1:0]                  ram_rdata,
    input logic                                      build_active,
    input logic    [           1:0]                  bank_we,
    input logic    [           1:0][BANK_ADDR_W-1:0] bank_waddr,
    input logic    [           1:0][           63:0] bank_wdata,
    input logic                                      commit_valid
);

  job_t frame;
  logic guard_pending;
  logic guard_seen;
  logic guard_ok;
  logic [15:0] guard_sequence;
  logic guard_prev_ok;
  logic [15:0] guard_prev_sequence;
  logic sequence_seen;
  logic [15:0] frame_sequence;
  logic guard_step;

  // Read of the frame's port-domain transmit word, answered in the next cycle
  assign guard_step = ram_op.valid && ram_grant && !ram_op.write && build_active &&
      ram_op.addr == ctx_pd_addr(
      frame.port, frame.domain, 2'(PD_TX)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame <= '0;
      guard_pending <= 1'b0;
      guard_seen <= 1'b0;
      guard_ok <= 1'b0;
      guard_sequence <= '0;
      guard_prev_ok <= 1'b0;
      guard_prev_sequence <= '0;
      sequence_seen <= 1'b0;
      frame_sequence <= '0;
    end else begin
      guard_pending <= guard_step;
      if (job_valid && job_ready) begin
        frame <= job;
        guard_seen <= 1'b0;
        guard_ok <= 1'b0;
        guard_prev_ok <= 1'b0;
        sequence_seen <= 1'b0;
      end
      if (guard_pending) begin
        guard_seen <= 1'b1;
        guard_ok <= ram_rdata[PD_GUARD_VALID] &&
            ram_rdata[PD_GUARD_EPOCH+:SERIAL_W] == epoch[frame.port];
        guard_sequence <= ram_rdata[PD_GUARD_SEQ+:16];
        guard_prev_ok <= ram_rdata[PD_GUARD_PREV_VALID] &&
            ram_rdata[PD_GUARD_PREV_EPOCH+:SERIAL_W] == epoch[frame.port];
        guard_prev_sequence <= ram_rdata[PD_GUARD_PREV_SEQ+:16];
      end
      if (bank_we[1] && bank_waddr[1] == slot_base(frame.port, frame.slot) + BANK_ADDR_W'(2)) begin
        sequence_seen <= 1'b1;
        frame_sequence <= {bank_wdata[1][39:32], bank_wdata[1][47:40]};
      end
    end
  end

  // A Follow_Up is committed only on a valid guard of the port's epoch,
  s_fup_guard_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_valid && frame.kind == TXK_FOLLOW_UP |-> guard_ok || guard_prev_ok);

  // and carries the sequenceId of a valid guard entry
  s_fup_guard_sequence :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_valid && frame.kind == TXK_FOLLOW_UP |-> sequence_seen &&
      ((guard_ok && frame_sequence == guard_sequence) ||
       (guard_prev_ok && frame_sequence == guard_prev_sequence)));

  // The guard word of the frame's own port and domain was read in this build
  s_fup_guard_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_valid && frame.kind == TXK_FOLLOW_UP |-> guard_seen || guard_pending);

endmodule
