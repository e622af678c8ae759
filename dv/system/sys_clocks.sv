// Core and port clocks of a single wc_gptp, each port clock with a phase of its own
`timescale 1ns / 1ps

module sys_clocks #(
    parameter int NG = 8,
    parameter int NX = 2,
    parameter real CLK_PERIOD = 2.222
) (
    output logic          clk = 1'b0,
    output logic [NG-1:0] gmii_rx_clk = '0,
    output logic [NG-1:0] gmii_tx_clk = '0,
    output logic [NX-1:0] xgmii_rx_clk = '0,
    output logic [NX-1:0] xgmii_tx_clk = '0
);

  always #(CLK_PERIOD / 2) clk = ~clk;

  for (genvar p = 0; p < NG; p++) begin : g_gmii_clk
    initial begin
      #(0.37 * p + 0.1);
      forever #4.0 gmii_rx_clk[p] = ~gmii_rx_clk[p];
    end
    initial begin
      #(0.53 * p + 0.2);
      forever #4.0 gmii_tx_clk[p] = ~gmii_tx_clk[p];
    end
  end

  for (genvar x = 0; x < NX; x++) begin : g_xgmii_clk
    initial begin
      #(0.71 * x + 0.3);
      forever #3.2 xgmii_rx_clk[x] = ~xgmii_rx_clk[x];
    end
    initial begin
      #(0.29 * x + 0.4);
      forever #3.2 xgmii_tx_clk[x] = ~xgmii_tx_clk[x];
    end
  end

endmodule
