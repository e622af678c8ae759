// Two GMII transmit shims of the slot harness, on one clock
module fv_slot_dut
  import wc_pkg::*;
#(
    localparam int unsigned NP = 2
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 tx_rst_n,
    input  logic             [COUNT_W-1:0]       count_gray,
    input  logic             [     NP-1:0]       tx_en,
    input  logic             [     NP-1:0][ 7:0] txd,
    output logic             [     NP-1:0][ 7:0] txd_out,
    output logic             [     NP-1:0]       tx_en_out,
    output logic             [     NP-1:0]       tx_er_out,
    output logic             [     NP-1:0]       stamp_valid,
    output wc_tx_stamp_t     [     NP-1:0]       stamp,
    input  logic             [     NP-1:0]       stamp_ready,
    input  logic             [     NP-1:0]       slot_valid,
    input  wc_onestep_slot_t [     NP-1:0]       slot,
    output logic             [     NP-1:0]       slot_ready,
    input  logic             [     NP-1:0]       slot_clear,
    output logic             [     NP-1:0]       slot_busy,
    output logic             [     NP-1:0]       tx_up,
    output logic             [     NP-1:0]       fallback_count_pulse
);

  for (genvar m = 0; m < NP; m++) begin : g_port
    logic [63:0] txd_wide;
    logic [ 7:0] txc_out;

    wc_port_tx #(
        .XGMII(1'b0)
    ) u_tx (
        .tx_clk              (clk),
        .tx_rst_n            (tx_rst_n),
        .txd_in              ({56'd0, txd[m]}),
        .txc_in              (8'd0),
        .tx_en_in            (tx_en[m]),
        .tx_er_in            (1'b0),
        .txd_out             (txd_wide),
        .txc_out             (txc_out),
        .tx_en_out           (tx_en_out[m]),
        .tx_er_out           (tx_er_out[m]),
        .count_gray          (count_gray),
        .clk                 (clk),
        .rst_n               (rst_n),
        .stamp_valid         (stamp_valid[m]),
        .stamp               (stamp[m]),
        .stamp_ready         (stamp_ready[m]),
        .slot_valid          (slot_valid[m]),
        .slot                (slot[m]),
        .slot_ready          (slot_ready[m]),
        .slot_clear          (slot_clear[m]),
        .slot_busy           (slot_busy[m]),
        .tx_up               (tx_up[m]),
        .fallback_count_pulse(fallback_count_pulse[m])
    );

    assign txd_out[m] = txd_wide[7:0];

    // Upper lanes are idle on GMII
    logic unused;
    assign unused = ^{txd_wide[63:8], txc_out};
  end

endmodule
