// Transmit shim of one port. Data from the MAC reaches the PHY through
// combinational logic only, so the shim adds no cycle. gPTP frames are
// stamped at the SFD and reported through a four-entry FIFO; a one-step Sync
// gets the correction of the one-step slot, or twoStepFlag when the slot
// cannot serve it, with its FCS corrected to match. While the transmit half
// is in reset, and until the line next goes idle, every frame is marked bad.
module wc_port_tx
  import wc_pkg::*;
  import wc_eth_pkg::*;
  import wc_port_tx_pkg::*;
#(
    // Waiver: CFG is taken by every unit and not needed here
    /* verilator lint_off UNUSEDPARAM */
    parameter wc_cfg_t CFG   = WC_CFG_PRODUCT,
    /* verilator lint_on UNUSEDPARAM */
    parameter bit      XGMII = 1'b0
) (
    input  logic                           tx_clk,
    input  logic                           tx_rst_n,
    // Waiver: a GMII build reads txd_in[7:0], tx_en_in and tx_er_in, an XGMII build txd_in and txc_in
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic             [       63:0] txd_in,
    input  logic             [        7:0] txc_in,
    input  logic                           tx_en_in,
    input  logic                           tx_er_in,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic             [       63:0] txd_out,
    output logic             [        7:0] txc_out,
    output logic                           tx_en_out,
    output logic                           tx_er_out,
    input  logic             [COUNT_W-1:0] count_gray,
    input  logic                           clk,
    // Waiver: rst_n also disables the assertions
    /* verilator lint_off SYNCASYNCNET */
    input  logic                           rst_n,
    /* verilator lint_on SYNCASYNCNET */
    output logic                           stamp_valid,
    output wc_tx_stamp_t                   stamp,
    input  logic                           stamp_ready,
    input  logic                           slot_valid,
    // Waiver: the domain index stays in the core, and the step and lane term
    // are carried at the widths the shim needs
    /* verilator lint_off UNUSEDSIGNAL */
    input  wc_onestep_slot_t               slot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                           slot_ready,
    input  logic                           slot_clear,
    output logic                           slot_busy,
    output logic                           tx_up,
    output logic                           fallback_count_pulse
);

  localparam int unsigned REPORT_DEPTH = 4;

  // Local reset and cycle count
  // Waiver: the assertions' disable iff samples the local reset
  /* verilator lint_off SYNCASYNCNET */
  logic               tx_local_rst_n;
  /* verilator lint_on SYNCASYNCNET */
  logic [COUNT_W-1:0] count_gray_at_tx;
  logic [COUNT_W-1:0] count_at_tx;

  wc_rst_sync u_tx_rst_sync (
      .clk   (tx_clk),
      .arst_n(tx_rst_n),
      .rst_n (tx_local_rst_n)
  );

  wc_sync2 #(
      .WIDTH(COUNT_W)
  ) u_count_sync (
      .clk  (tx_clk),
      .rst_n(tx_local_rst_n),
      .d    (count_gray),
      .q    (count_gray_at_tx)
  );

  always_comb begin
    count_at_tx[COUNT_W-1] = count_gray_at_tx[COUNT_W-1];
    for (int bit_index = COUNT_W - 2; bit_index >= 0; bit_index--) begin
      count_at_tx[bit_index] = count_at_tx[bit_index+1] ^ count_gray_at_tx[bit_index];
    end
  end

  // Bad-frame marking, set by reset and cleared once the line is idle
  logic mark_bad;
  logic line_idle;

  always_ff @(posedge tx_clk or negedge tx_local_rst_n) begin
    if (!tx_local_rst_n) begin
      mark_bad <= 1'b1;
    end else if (line_idle) begin
      mark_bad <= 1'b0;
    end
  end

  // Slot commands from the core: a load, or a clear after slot_clear. A clear
  // waits for a load in flight and goes through the same handshake, so the
  // shim sees both in the order the core gave them.
  logic      command_active;
  logic      command_clear;
  logic      command_ready;
  logic      clear_pending;
  slot_cmd_t command;
  logic      load_valid;
  slot_cmd_t load;

  always_comb begin
    command = '0;
    command.clear = command_clear;
    if (!command_clear) begin
      command.domain_number = slot.domain_number;
      command.sequence_id   = slot.sequence_id;
      command.prepared      = slot.prepared;
      command.step          = slot.step[STEP_W-1:0];
      command.ref_count     = slot.ref_count;
      command.lane_term     = slot.lane_term[LANE_TERM_W-1:0];
      command.latency       = slot.latency;
    end
  end

  // The handshake runs over the report FIFO's reset link, so a load and the
  // reports of this half see the same up and down
  logic fifo_up;

  wc_hs_reg #(
      .T      (slot_cmd_t),
      .DST_REG(1'b0)
  ) u_slot_handshake (
      .src_clk  (clk),
      .src_rst_n(rst_n),
      .src_up   (tx_up),
      .src_valid(command_active),
      .src_data (command),
      .src_ready(command_ready),
      .dst_clk  (tx_clk),
      .dst_rst_n(tx_rst_n),
      .dst_up   (fifo_up),
      .dst_valid(load_valid),
      .dst_data (load)
  );

  assign slot_ready = command_ready && !command_clear;

  // Releases and fallbacks come back as toggles
  logic       release_toggle;
  logic       fallback_toggle;
  logic [1:0] toggles_at_core;
  logic       release_seen;
  logic       fallback_after;
  logic       fallback_seen;
  logic       released;

  wc_sync2 #(
      .WIDTH(2)
  ) u_toggle_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    ({release_toggle, fallback_toggle}),
      .q    (toggles_at_core)
  );

  // A transmit-half reset clears the fallback toggle and the up level
  // together, and the two synchronizers may resolve a cycle apart. The toggle
  // is therefore compared one cycle later, after tx_up has fallen, so a reset
  // is never counted as a fallback.
  assign released = toggles_at_core[1] != release_seen;
  assign fallback_count_pulse = tx_up && fallback_after != fallback_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      command_active <= 1'b0;
      command_clear  <= 1'b0;
      clear_pending  <= 1'b0;
      slot_busy      <= 1'b0;
      release_seen   <= 1'b0;
      fallback_after <= 1'b0;
      fallback_seen  <= 1'b0;
    end else begin
      release_seen   <= toggles_at_core[1];
      fallback_after <= toggles_at_core[0];
      fallback_seen  <= fallback_after;

      // Nothing is kept for a transmit half that is down: its slot is gone
      if (!tx_up) begin
        command_active <= 1'b0;
        command_clear  <= 1'b0;
        clear_pending  <= 1'b0;
        slot_busy      <= 1'b0;
      end else begin
        if (slot_clear) begin
          clear_pending <= 1'b1;
        end
        if (slot_valid && slot_ready) begin
          slot_busy <= 1'b1;
        end else if (released) begin
          slot_busy <= 1'b0;
        end

        if (command_active) begin
          if (command_ready) begin
            command_active <= 1'b0;
          end
        end else if (clear_pending || slot_clear) begin
          command_active <= 1'b1;
          command_clear  <= 1'b1;
          clear_pending  <= 1'b0;
        end else if (slot_valid && !slot_busy) begin
          command_active <= 1'b1;
          command_clear  <= 1'b0;
        end
      end
    end
  end

  // Slot in the transmit clock
  logic    slot_loaded;
  logic    slot_exact;
  logic [7:0] slot_domain_number;
  logic [15:0] slot_sequence_id;
  wc_dur_t correction;
  logic    frame_stamp;
  logic    frame_lane4;
  logic    window_end;
  logic    consume;
  logic    frame_close;
  logic    fallback;

  wc_port_tx_slot #(
      .XGMII(XGMII)
  ) u_slot (
      .clk           (tx_clk),
      .rst_n         (tx_local_rst_n),
      .count         (count_at_tx),
      .core_up       (fifo_up),
      .load_valid    (load_valid),
      .load          (load),
      .frame_lane4   (frame_lane4),
      .frame_stamp   (frame_stamp),
      .window_end    (window_end),
      .consume       (consume),
      .frame_close   (frame_close),
      .slot_loaded   (slot_loaded),
      .slot_exact    (slot_exact),
      .domain_number (slot_domain_number),
      .sequence_id   (slot_sequence_id),
      .correction    (correction),
      .release_toggle(release_toggle)
  );

  always_ff @(posedge tx_clk or negedge tx_local_rst_n) begin
    if (!tx_local_rst_n) begin
      fallback_toggle <= 1'b0;
    end else if (!fifo_up) begin
      fallback_toggle <= 1'b0;
    end else if (fallback) begin
      fallback_toggle <= !fallback_toggle;
    end
  end

  // Front end and report row
  logic        row_free;
  // Waiver: only one row is written at a time
  /* verilator lint_off UNUSEDSIGNAL */
  logic        row_free_next;
  /* verilator lint_on UNUSEDSIGNAL */
  report_row_t write_data;
  report_row_t write_enable;
  logic        write_commit;

  generate
    if (XGMII) begin : g_xgmii
      logic [63:0] front_txd;
      logic [ 7:0] front_txc;
      logic [ 7:0] start_lanes;
      logic        lane4_started;

      // A frame that starts while marking keeps its start, preamble and SFD,
      // so it is still seen as a frame, and every byte after them is /E/
      logic [ 7:0] preamble_lanes;

      always_comb begin
        for (int lane = 0; lane < 8; lane++) begin
          start_lanes[lane] = txc_in[lane] && txd_in[8*lane+:8] == XGMII_START;
        end
      end

      always_comb begin
        for (int lane = 0; lane < 8; lane++) begin
          preamble_lanes[lane] = (start_lanes[0] && lane >= 1) ||
              (start_lanes[4] && lane >= 5) || (lane4_started && lane < 4);
          if (mark_bad && !txc_in[lane] && !preamble_lanes[lane]) begin
            txd_out[8*lane+:8] = XGMII_ERROR;
            txc_out[lane]      = 1'b1;
          end else begin
            txd_out[8*lane+:8] = front_txd[8*lane+:8];
            txc_out[lane]      = front_txc[lane];
          end
        end
      end

      // Not reset: marking runs while the half is in reset, and a frame that
      // starts in lane 4 then must still keep the rest of its preamble
      always_ff @(posedge tx_clk) begin
        lane4_started <= start_lanes[4];
      end

      assign line_idle = &txc_in && !(|start_lanes);
      assign tx_en_out = 1'b0;
      assign tx_er_out = 1'b0;

      wc_port_tx_xgmii u_front (
          .clk               (tx_clk),
          .rst_n             (tx_local_rst_n),
          .txd               (txd_in),
          .txc               (txc_in),
          .count             (count_at_tx),
          .fifo_up           (fifo_up),
          .frame_bad         (mark_bad),
          .row_free          (row_free),
          .write_data        (write_data),
          .write_enable      (write_enable),
          .write_commit      (write_commit),
          .slot_loaded       (slot_loaded),
          .slot_exact        (slot_exact),
          .slot_domain_number(slot_domain_number),
          .slot_sequence_id  (slot_sequence_id),
          .correction        (correction),
          .frame_stamp       (frame_stamp),
          .frame_lane4       (frame_lane4),
          .window_end        (window_end),
          .consume           (consume),
          .frame_close       (frame_close),
          .fallback          (fallback),
          .txd_out           (front_txd),
          .txc_out           (front_txc)
      );
    end else begin : g_gmii
      logic [7:0] front_txd;
      logic       front_mark;

      assign txd_out     = {56'h0, front_txd};
      assign txc_out     = '0;
      assign tx_en_out   = tx_en_in;
      assign tx_er_out   = tx_er_in || (mark_bad && tx_en_in) || front_mark;
      assign line_idle   = !tx_en_in;
      assign frame_lane4 = 1'b0;

      wc_port_tx_gmii u_front (
          .clk               (tx_clk),
          .rst_n             (tx_local_rst_n),
          .txd               (txd_in[7:0]),
          .tx_en             (tx_en_in),
          .count             (count_at_tx),
          .fifo_up           (fifo_up),
          .frame_bad         (mark_bad),
          .row_free          (row_free),
          .write_data        (write_data),
          .write_enable      (write_enable),
          .write_commit      (write_commit),
          .slot_loaded       (slot_loaded),
          .slot_exact        (slot_exact),
          .slot_domain_number(slot_domain_number),
          .slot_sequence_id  (slot_sequence_id),
          .correction        (correction),
          .frame_stamp       (frame_stamp),
          .window_end        (window_end),
          .consume           (consume),
          .frame_close       (frame_close),
          .fallback          (fallback),
          .txd_out           (front_txd),
          .mark              (front_mark)
      );
    end
  endgenerate

  // Report FIFO, filled in place
  report_row_t row_out;

  wc_afifo_fill #(
      .T      (report_row_t),
      .DEPTH  (REPORT_DEPTH),
      .SLICE_W(1)
  ) u_fifo (
      .wr_clk        (tx_clk),
      .wr_rst_n      (tx_local_rst_n),
      .wr_data       (write_data),
      .wr_enable     (write_enable),
      .wr_enable_next('0),
      .wr_commit     (write_commit),
      .wr_free       (row_free),
      .wr_free_next  (row_free_next),
      .rd_clk        (clk),
      .rd_rst_n      (rst_n),
      .rd_valid      (stamp_valid),
      .rd_data       (row_out),
      .rd_ready      (stamp_ready),
      .wr_peer_up    (fifo_up),
      .rd_peer_up    (tx_up)
  );

  assign stamp = to_stamp(row_out);

`ifndef SYNTHESIS
  a_marked_in_reset :
  assert property (@(posedge tx_clk) !tx_local_rst_n |=> mark_bad);
  // A transmit-half reset flushes the report FIFO and drops tx_up in the
  // same cycle, so that is the one case where a report may be withdrawn
  a_stamp_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      stamp_valid && !stamp_ready |=> !tx_up || stamp_valid && $stable(
      stamp
  ));
  a_load_not_busy :
  assert property (@(posedge clk) disable iff (!rst_n) slot_ready |-> !slot_busy);
  a_slot_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_valid && !slot_ready && command_active && !command_clear |=> $stable(
      slot
  ));
  // One-step invariant, checked on the frames as they leave: a Sync that
  // leaves unmarked with twoStepFlag clear carries the correction of the
  // slot it took, for the count it was stamped with
  wc_dur_t                   shadow_prepared;
  logic    [    COUNT_W-1:0] shadow_ref;
  logic    [     STEP_W-1:0] shadow_step;
  logic    [LANE_TERM_W-1:0] shadow_lane_term;
  wc_dur_t                   taken_prepared;
  logic    [    COUNT_W-1:0] taken_ref;
  logic    [     STEP_W-1:0] taken_step;
  logic    [LANE_TERM_W-1:0] taken_lane_term;
  logic                      taken;
  logic    [    COUNT_W-1:0] stamped_count;
  logic                      stamped_lane4;
  int                        out_state;
  int                        out_index;
  logic                      out_bad;
  logic    [            7:0] out_bytes        [30];

  function automatic void check_left_frame();
    wc_dur_t sent;
    wc_dur_t expected;
    int unsigned distance;
    if (out_index < 30 || out_bad) return;
    for (int i = 0; i < 6; i++) if (out_bytes[i] != GPTP_DA[8*(5-i)+:8]) return;
    if ({out_bytes[12], out_bytes[13]} != GPTP_ETHERTYPE || out_bytes[14][3:0] != MSG_SYNC) return;
    if ((out_bytes[20] & FLAG_TWO_STEP[15:8]) != 8'h00) return;
    sent = '0;
    for (int i = 0; i < 8; i++) sent = {sent[55:0], out_bytes[POS_CORRECTION+i]};
    expected = taken_prepared + (stamped_lane4 ? 64'(taken_lane_term) : 64'd0);
    distance = 32'(COUNT_W'(stamped_count - taken_ref));
    for (int unsigned i = 0; i < distance; i++) expected = expected + 64'(taken_step);
    a_one_step_correction :
    assert (taken && sent == expected)
    else $error("one-step Sync left with correction %h, slot gives %h", sent, expected);
  endfunction

  function automatic void follow_lane(input logic [7:0] data, input logic control,
                                      input logic error);
    if (out_state == 2 && (control && data != XGMII_ERROR)) begin
      check_left_frame();
      out_state = 0;
    end
    if (control && data == XGMII_START) begin
      out_state = 1;
    end else if (!control && out_state == 1 && data == SFD_BYTE) begin
      out_state = 2;
      out_index = 0;
      out_bad   = 1'b0;
    end else if (out_state == 2) begin
      out_bad = out_bad || error || control;
      if (out_index < 30) out_bytes[out_index] = data;
      out_index++;
    end
  endfunction

  // Waiver: the follower walks the lanes of a word in order, so its state
  // is updated in place; nothing outside this block reads it
  /* verilator lint_off BLKSEQ */
  always @(posedge tx_clk) begin
    if (!tx_local_rst_n) begin
      taken <= 1'b0;
      out_state = 0;
    end else begin
      if (load_valid && !load.clear) begin
        shadow_prepared  <= load.prepared + {{32{load.latency[31]}}, load.latency};
        shadow_ref       <= load.ref_count;
        shadow_step      <= load.step;
        shadow_lane_term <= load.lane_term;
      end
      if (frame_stamp) begin
        stamped_count <= count_at_tx;
        stamped_lane4 <= frame_lane4;
        taken         <= 1'b0;
      end
      if (consume && u_slot.slot_exact) begin
        taken           <= 1'b1;
        taken_prepared  <= shadow_prepared;
        taken_ref       <= shadow_ref;
        taken_step      <= shadow_step;
        taken_lane_term <= shadow_lane_term;
      end
      if (XGMII) begin
        for (int lane = 0; lane < 8; lane++) follow_lane(txd_out[8*lane+:8], txc_out[lane], 1'b0);
      end else if (!tx_en_out) begin
        follow_lane(XGMII_TERMINATE, 1'b1, 1'b0);
      end else begin
        if (out_state == 0) out_state = 1;
        follow_lane(txd_out[7:0], 1'b0, tx_er_out);
      end
    end
  end
  /* verilator lint_on BLKSEQ */

  a_slot_terms_fit :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_valid |-> slot.step < 32'(1 << STEP_W) && slot.lane_term < 32'(1 << LANE_TERM_W));
`endif

endmodule
