// One-step slot of a transmit shim. A loaded slot carries its prepared
// correction forward in place: every cycle from its reference count on, the
// count advance times the step is added to it and the reference moves up to
// the current count, so it always holds the correction of a frame stamped at
// the last count seen. At a frame's stamp the slot freezes if it is exact
// there, and either the frame takes it at its flags byte or it catches up.
module wc_port_tx_slot
  import wc_pkg::*;
  import wc_port_tx_pkg::*;
#(
    parameter bit XGMII = 1'b0
) (
    input  logic                    clk,
    // Waiver: rst_n also disables the assertions
    /* verilator lint_off SYNCASYNCNET */
    input  logic                    rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic      [COUNT_W-1:0] count,
    input  logic                    core_up,
    input  logic                    load_valid,
    // Waiver: a GMII build has no lane term
    /* verilator lint_off UNUSEDSIGNAL */
    input  slot_cmd_t               load,
    input  logic                    frame_lane4,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                    frame_stamp,
    input  logic                    window_end,
    input  logic                    consume,
    input  logic                    frame_close,
    output logic                    slot_loaded,
    output logic                    slot_exact,
    output logic      [        7:0] domain_number,
    output logic      [       15:0] sequence_id,
    output wc_dur_t                 correction,
    output logic                    release_toggle
);

  typedef enum logic [1:0] {
    ST_EMPTY,
    ST_RUN,
    ST_HOLD,
    ST_TAKEN
  } state_e;

  localparam logic [COUNT_W-1:0] ADVANCE_MAX = COUNT_W'((1 << ADVANCE_W) - 1);

  state_e                  state;
  wc_dur_t                 prepared;
  logic    [   STEP_W-1:0] step;
  logic    [  COUNT_W-1:0] base;

  // Count advance since the reference, at most ADVANCE_MAX a cycle, so a
  // slot that arrives after its reference catches up over a few cycles
  logic    [  COUNT_W-1:0] distance;
  logic                    ahead;
  logic                    exact_here;
  logic    [ADVANCE_W-1:0] advance;

  assign distance   = count - base;
  assign ahead      = !distance[COUNT_W-1];
  assign exact_here = ahead && distance <= ADVANCE_MAX;
  assign advance    = exact_here ? distance[ADVANCE_W-1:0] : (ahead ? '1 : '0);

  // Shift-add of the advance times the step
  logic    [STEP_W+1:0] term0;
  logic    [STEP_W+1:0] term1;
  logic    [STEP_W+1:0] term2;
  wc_dur_t              advanced;

  assign term0    = advance[0] ? (STEP_W + 2)'(step) : '0;
  assign term1    = advance[1] ? (STEP_W + 2)'({step, 1'b0}) : '0;
  assign term2    = advance[2] ? (STEP_W + 2)'({step, 2'b00}) : '0;
  assign advanced = prepared + 64'(term0) + 64'(term1) + 64'(term2);

  // Accumulation runs while loaded and not frozen, and in the cycle a frozen
  // slot is given back by a frame that does not take it
  logic resume;
  logic accumulate;
  logic drop;

  assign resume = state == ST_HOLD && window_end && !consume;
  assign accumulate = state == ST_RUN || resume;
  // A frame that takes the slot in the cycle a clear or a core reset arrives
  // keeps it. Dropping it there would free the slot for the next load while
  // the frame still has its sequenceId to compare.
  assign drop = (state == ST_RUN || state == ST_HOLD) && !(window_end && consume) &&
      (!core_up || (load_valid && load.clear));

  // Egress latency joins the shared correction at the load. The command is
  // the core's held register, read without a copy, so the add sits on the
  // crossing and its timing limit is the one the handshake gives the data.
  wc_dur_t loaded_prepared;

  assign loaded_prepared = load.prepared + {{32{load.latency[31]}}, load.latency};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state          <= ST_EMPTY;
      prepared       <= '0;
      step           <= '0;
      base           <= '0;
      domain_number  <= '0;
      sequence_id    <= '0;
      release_toggle <= 1'b0;
    end else begin
      if (accumulate) begin
        prepared <= advanced;
        base     <= base + COUNT_W'(advance);
      end

      unique case (state)
        ST_EMPTY: begin
          if (load_valid && !load.clear && core_up) begin
            state         <= ST_RUN;
            prepared      <= loaded_prepared;
            step          <= load.step;
            base          <= load.ref_count;
            domain_number <= load.domain_number;
            sequence_id   <= load.sequence_id;
          end
        end

        ST_RUN: begin
          if (drop) begin
            state <= ST_EMPTY;
          end else if (window_end && consume) begin
            // A runt that ends in the word it decides in closes at once
            state <= frame_close ? ST_EMPTY : ST_TAKEN;
          end else if (frame_stamp && !window_end && exact_here) begin
            state <= ST_HOLD;
          end
        end

        ST_HOLD: begin
          if (drop) begin
            state <= ST_EMPTY;
          end else if (window_end && consume) begin
            state <= frame_close ? ST_EMPTY : ST_TAKEN;
          end else if (window_end) begin
            state <= ST_RUN;
          end
        end

        ST_TAKEN: begin
          if (frame_close) begin
            state <= ST_EMPTY;
          end
        end

        default: state <= ST_EMPTY;
      endcase

      // A release is told to the core by a toggle, held at zero while the
      // core is down so that both sides start equal
      if (!core_up) begin
        release_toggle <= 1'b0;
      end else if ((drop && load_valid) || (state == ST_TAKEN && frame_close) ||
                   (slot_loaded && !drop && consume && frame_close)) begin
        release_toggle <= !release_toggle;
      end
    end
  end

  assign slot_loaded = state == ST_RUN || state == ST_HOLD;
  assign slot_exact  = state == ST_HOLD;

  // Lane term of a frame that starts in lane 4, added on the way out
  generate
    if (XGMII) begin : g_lane
      logic                   held_lane4;
      logic [LANE_TERM_W-1:0] lane_term;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          held_lane4 <= 1'b0;
          lane_term  <= '0;
        end else begin
          if (frame_stamp) begin
            held_lane4 <= frame_lane4;
          end
          if (state == ST_EMPTY && load_valid && !load.clear && core_up) begin
            lane_term <= load.lane_term;
          end
        end
      end

      assign correction = prepared + (held_lane4 ? 64'(lane_term) : 64'd0);
    end else begin : g_no_lane
      assign correction = prepared;
    end
  endgenerate

`ifndef SYNTHESIS
  // Previous cycle kept by hand, as $past is not sampled while disabled
  logic caught_up_before;

  always_ff @(posedge clk) caught_up_before <= state == ST_RUN && exact_here;

  a_load_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      load_valid && !load.clear && core_up |-> state == ST_EMPTY);
  a_take_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_loaded && consume && !frame_close |=> state == ST_TAKEN);
  a_consume_in_window :
  assert property (@(posedge clk) disable iff (!rst_n) consume |-> window_end);
  a_stays_caught_up :
  assert property (@(posedge clk) disable iff (!rst_n)
      caught_up_before && state == ST_RUN |-> exact_here);
  a_frozen_base :
  assert property (@(posedge clk) disable iff (!rst_n) state == ST_HOLD && !window_end |=> $stable(
      base
  ) && $stable(
      prepared
  ));
`endif

endmodule
