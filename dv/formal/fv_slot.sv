// One-step slot harness: two transmit shims on one clock, fed by free GMII
// frame sources, with the core side of the slot given as free inputs
module fv_slot
  import wc_pkg::*;
#(
    localparam int unsigned NP = 2
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 tx_rst_n,
    input logic             [NP-1:0]            frame_start,
    input logic             [NP-1:0]            frame_stop,
    input logic             [NP-1:0][      7:0] frame_byte,
    input logic                                 count_fast,
    input logic             [NP-1:0]            slot_valid,
    input wc_onestep_slot_t [NP-1:0]            slot,
    input logic             [NP-1:0]            slot_clear,
    input logic             [NP-1:0]            stamp_ready
);

  // LocalClock count, 3 or 4 counts a transmit cycle as at 125 MHz
  logic [COUNT_W-1:0] count;
  logic [COUNT_W-1:0] count_gray;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) count <= '0;
    else count <= count + COUNT_W'(count_fast ? 4 : 3);
  end

  assign count_gray = count ^ (count >> 1);

  // Shims and their lines
  logic         [NP-1:0]      tx_en;
  logic         [NP-1:0][7:0] txd;
  logic         [NP-1:0]      in_frame;
  logic         [NP-1:0][6:0] position;
  logic         [NP-1:0][7:0] txd_out;
  logic         [NP-1:0]      tx_en_out;
  logic         [NP-1:0]      tx_er_out;
  logic         [NP-1:0]      stamp_valid;
  wc_tx_stamp_t [NP-1:0]      stamp;
  logic         [NP-1:0]      slot_ready;
  logic         [NP-1:0]      slot_busy;
  logic         [NP-1:0]      tx_up;
  logic         [NP-1:0]      fallback_count_pulse;

  for (genvar m = 0; m < NP; m++) begin : g_line
    fv_slot_line u_line (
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
  end

  fv_slot_dut dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .tx_rst_n            (tx_rst_n),
      .count_gray          (count_gray),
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

  // Load tracking
  logic             [NP-1:0] load_waiting;
  wc_onestep_slot_t [NP-1:0] load_last;
  logic             [NP-1:0] ready_last;
  logic             [NP-1:0] busy_last;
  logic             [NP-1:0] withdrawn;
  logic             [NP-1:0][4:0] load_age;

  // Frame tracking and the shim properties
  logic [NP-1:0] one_step_in;

  for (genvar m = 0; m < NP; m++) begin : g_frame
    fv_slot_frame u_frame (
        .clk        (clk),
        .rst_n      (rst_n),
        .in_frame   (in_frame[m]),
        .position   (position[m]),
        .txd        (txd[m]),
        .txd_out    (txd_out[m]),
        .tx_er_out  (tx_er_out[m]),
        .slot_valid (slot_valid[m]),
        .load_open  (slot_valid[m] || load_waiting[m] || withdrawn[m]),
        .slot       (slot[m]),
        .one_step_in(one_step_in[m])
    );
  end

  // Environment
`ifdef FORMAL
  logic first_cycle = 1'b1;
  always_ff @(posedge clk) first_cycle <= 1'b0;
  always_comb
    if (first_cycle) begin
      assume (!rst_n);
      assume (!tx_rst_n);
    end else begin
      assume (rst_n);
      assume (tx_rst_n);
    end
`endif


  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_waiting <= '0;
      load_last    <= '0;
      ready_last   <= '0;
      busy_last    <= '0;
      withdrawn    <= '0;
      load_age     <= '0;
    end else begin
      load_waiting <= slot_valid & ~slot_ready;
      load_last    <= slot;
      ready_last   <= slot_ready;
      busy_last    <= slot_busy;
      for (int m = 0; m < NP; m++) begin
        if (slot_valid[m] && !load_waiting[m]) load_age[m] <= '0;
        else if (load_age[m] != 5'd31) load_age[m] <= load_age[m] + 5'd1;
        if (load_age[m] == 5'd30 || !tx_up[m]) withdrawn[m] <= 1'b0;
        else if (load_waiting[m] && !slot_valid[m]) withdrawn[m] <= 1'b1;
      end
    end
  end

  for (genvar m = 0; m < NP; m++) begin : g_env
    // A load keeps its data until ready unless the shim goes down, and may be
    // withdrawn before then with a clear in the same cycle, as at link down.
    // A withdrawn load keeps its data, and the port gets no new load, until
    // 31 cycles after the load started.
    a_load_held :
    assume property (@(posedge clk) !rst_n || !(load_waiting[m] || withdrawn[m]) ||
        !tx_up[m] || slot[m] == load_last[m]);
    a_load_start :
    assume property (@(posedge clk) !rst_n || load_waiting[m] || !slot_valid[m] ||
        (!slot_busy[m] && tx_up[m] && !withdrawn[m]));
    a_withdraw_clear :
    assume property (@(posedge clk) !rst_n || !(load_waiting[m] && !slot_valid[m]) ||
        slot_clear[m]);

    // What the slot loading harness assumes of the shim: slot_ready only for
    // a load on offer or withdrawn, slot_busy rising only after slot_ready,
    // and neither while the shim is down
    p_ready_offered :
    assert property (@(posedge clk) !rst_n || !slot_ready[m] ||
        ((slot_valid[m] || load_waiting[m] || withdrawn[m]) && tx_up[m]));
    p_busy_loaded :
    assert property (@(posedge clk) !rst_n || !slot_busy[m] || busy_last[m] || ready_last[m]);
    p_busy_up :
    assert property (@(posedge clk) !rst_n || !tx_rst_n || !slot_busy[m] || tx_up[m]);

  end

  logic unused;
  assign unused = ^{stamp_valid, stamp, fallback_count_pulse, tx_en_out};

endmodule
