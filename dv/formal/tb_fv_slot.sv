// Random stimulus for the shim side of the slot harness, with the slot
// properties checked as concurrent assertions
module tb_fv_slot;
  timeunit 1ns; timeprecision 1ps;

  import wc_pkg::*;

  localparam int unsigned NP = 2;
  localparam int unsigned CYCLES = 200_000;
  localparam logic [7:0] DOMAIN_NUMBER[2] = '{8'd0, 8'd20};

  logic                               clk = 1'b0;
  logic                               rst_n = 1'b0;
  logic                               tx_rst_n = 1'b0;
  logic             [NP-1:0]          frame_start;
  logic             [NP-1:0]          frame_stop;
  logic             [NP-1:0][    7:0] frame_byte;
  logic                               count_fast;
  logic             [NP-1:0]          slot_valid;
  wc_onestep_slot_t [NP-1:0]          slot;
  logic             [NP-1:0]          slot_clear;
  logic             [NP-1:0]          stamp_ready;

  always #4 clk = ~clk;

  fv_slot harness (.*);

  for (genvar m = 0; m < NP; m++) begin : g_check
    fv_slot_sva checks (
        .clk       (clk),
        .rst_n     (rst_n),
        .tx_rst_n  (tx_rst_n),
        .in_frame  (harness.in_frame[m]),
        .position  (harness.position[m]),
        .txd       (harness.txd[m]),
        .txd_out   (harness.txd_out[m]),
        .tx_er_out (harness.tx_er_out[m]),
        .slot_valid(slot_valid[m]),
        .slot      (slot[m]),
        .slot_ready(harness.slot_ready[m]),
        .slot_busy (harness.slot_busy[m]),
        .tx_up     (harness.tx_up[m])
    );
  end

  function automatic logic chance(input int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  // The sequenceId of the next load of each port, and of the frames sent
  logic [NP-1:0][15:0] next_sequence;
  logic [NP-1:0][ 7:0] loaded_domain;
  logic [NP-1:0][15:0] loaded_sequence;

  // Frame bytes: mostly one-step Syncs whose domain and sequenceId match the
  // slot, with every field sometimes wrong
  function automatic logic [7:0] pick_byte(input int unsigned m, input logic [6:0] position);
    case (position)
      7'd14: return chance(80) ? 8'h10 : 8'($urandom);
      7'd16: return 8'h00;
      7'd17: return chance(90) ? 8'd44 : 8'($urandom);
      7'd18:
      return chance(70) ? loaded_domain[m] : (chance(50) ? DOMAIN_NUMBER[$urandom%2] : 8'($urandom));
      7'd20: return chance(70) ? 8'h00 : 8'($urandom);
      7'd44: return chance(90) ? loaded_sequence[m][15:8] : 8'($urandom);
      7'd45: return chance(85) ? loaded_sequence[m][7:0] : 8'($urandom);
      default: return 8'($urandom);
    endcase
  endfunction

  int loads = 0;
  int withdrawals = 0;
  int unsigned hold[NP] = '{default: 0};
  int inserted = 0;
  int fell_back = 0;
  int marked = 0;

  always @(posedge clk) begin
    count_fast <= chance(60);
    for (int m = 0; m < NP; m++) begin
      frame_start[m] <= chance(30);
      frame_stop[m]  <= harness.position[m] >= 7'd59 ? chance(40) : chance(1);
      frame_byte[m]  <= pick_byte(m, harness.in_frame[m] ? harness.position[m] + 7'd1 : 7'd0);
      stamp_ready[m] <= chance(80);
      slot_clear[m]  <= chance(1);
      if (hold[m] != 0) hold[m]--;
      if (rst_n && tx_rst_n) begin
        if (slot_valid[m] && harness.slot_ready[m]) begin
          slot_valid[m] <= 1'b0;
          loads++;
        end else if (slot_valid[m] && chance(1)) begin
          // Withdrawn as at link down, with a clear, and no new load on the
          // port until the request would have been taken
          slot_valid[m] <= 1'b0;
          slot_clear[m] <= 1'b1;
          hold[m] = 32;
          withdrawals++;
        end else if (!slot_valid[m] && hold[m] == 0 && !harness.slot_ready[m] &&
                     !harness.slot_busy[m] && harness.tx_up[m] && chance(5)) begin
          slot_valid[m]                <= 1'b1;
          slot[m]                      <= '0;
          slot[m].domain               <= DOMAIN_W'($urandom % 2);
          slot[m].domain_number        <= DOMAIN_NUMBER[m];
          slot[m].sequence_id          <= next_sequence[m];
          slot[m].prepared             <= 64'($urandom % 32'h0100_0000);
          slot[m].step                 <= $urandom % 32'h8_0000;
          slot[m].ref_count            <= harness.count + COUNT_W'($urandom % 64);
          slot[m].lane_term            <= '0;
          slot[m].latency              <= 32'h0019_1C72;
          loaded_domain[m]             <= DOMAIN_NUMBER[m];
          loaded_sequence[m]           <= next_sequence[m];
          next_sequence[m]             <= next_sequence[m] + 16'd1;
        end
        if (harness.one_step_in[m]) begin
          if (harness.txd_out[m][1]) fell_back++;
          else if (harness.tx_er_out[m]) marked++;
          else inserted++;
        end
      end else begin
        // A load on offer when a reset starts is withdrawn as at link down. Under a
        // transmit reset alone the core is up and must clear the slot with it.
        if (rst_n && slot_valid[m]) begin
          slot_clear[m] <= 1'b1;
          hold[m] = 32;
        end
        slot_valid[m] <= 1'b0;
      end
    end
  end

  initial begin
    frame_start = '0;
    frame_stop = '0;
    frame_byte = '0;
    count_fast = 1'b0;
    slot_valid = '0;
    slot = '0;
    slot_clear = '0;
    stamp_ready = '0;
    next_sequence = '0;
    loaded_domain = '0;
    loaded_sequence = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    tx_rst_n = 1'b1;
    repeat (CYCLES / 2) @(negedge clk);

    // Core and transmit resets in mid-traffic
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (CYCLES / 4) @(negedge clk);
    tx_rst_n = 1'b0;
    repeat (4) @(negedge clk);
    tx_rst_n = 1'b1;
    repeat (CYCLES / 4) @(negedge clk);

    $display("loads %0d, withdrawn %0d, one-step Syncs inserted %0d, fell back %0d, marked %0d",
             loads, withdrawals, inserted, fell_back, marked);
    if (loads > 200 && withdrawals > 20 && inserted > 50 && fell_back > 200) $display("TEST PASSED");
    else $display("TEST FAILED: too little traffic");
    $finish;
  end

endmodule
