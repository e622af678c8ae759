// Reset of the synthesized netlist from unknown state: every control output
// must be known once the resets have been released
`timescale 1ns / 1ps
`include "wc_gptp_ports.svh"

module tb_gate_reset;
  localparam int NP = 10;
  localparam int NG = 8;
  localparam int NX = 2;
  localparam int ND = 4;
  localparam real CLK_PERIOD = 2.222;
  localparam int RESET_CYCLES = 40;
  localparam int CHECK_CYCLES = 2000;

  // Clocks
  logic clk;
  logic [NG-1:0] gmii_rx_clk;
  logic [NG-1:0] gmii_tx_clk;
  logic [NX-1:0] xgmii_rx_clk;
  logic [NX-1:0] xgmii_tx_clk;

  sys_clocks #(
      .NG(NG),
      .NX(NX),
      .CLK_PERIOD(CLK_PERIOD)
  ) u_clocks (
      .clk(clk),
      .gmii_rx_clk(gmii_rx_clk),
      .gmii_tx_clk(gmii_tx_clk),
      .xgmii_rx_clk(xgmii_rx_clk),
      .xgmii_tx_clk(xgmii_tx_clk)
  );

  // Resets start unknown, as the netlist does
  logic rst_n;
  logic [NG-1:0] gmii_rx_rst_n;
  logic [NG-1:0] gmii_tx_rst_n;
  logic [NX-1:0] xgmii_rx_rst_n;
  logic [NX-1:0] xgmii_tx_rst_n;

  // Idle inputs
  logic [NG-1:0][7:0] gmii_rxd = '0;
  logic [NG-1:0] gmii_rx_dv = '0;
  logic [NG-1:0] gmii_rx_er = '0;
  logic [NG-1:0][7:0] gmii_txd_in = '0;
  logic [NG-1:0] gmii_tx_en_in = '0;
  logic [NG-1:0] gmii_tx_er_in = '0;
  logic [NX-1:0][63:0] xgmii_rxd = {NX{64'h0707070707070707}};
  logic [NX-1:0][7:0] xgmii_rxc = '1;
  logic [NX-1:0][63:0] xgmii_txd_in = {NX{64'h0707070707070707}};
  logic [NX-1:0][7:0] xgmii_txc_in = '1;
  logic [NP-1:0] link_up = '0;
  logic [NP-1:0] m_axis_tready = '1;
  logic [NP-1:0] cpl_valid = '0;
  logic [NP-1:0][7:0] cpl_tag = '0;
  logic [NP-1:0] cpl_dropped = '0;
  logic [15:0] s_axil_awaddr = '0;
  logic [2:0] s_axil_awprot = '0;
  logic s_axil_awvalid = 1'b0;
  logic [31:0] s_axil_wdata = '0;
  logic [3:0] s_axil_wstrb = '0;
  logic s_axil_wvalid = 1'b0;
  logic s_axil_bready = 1'b1;
  logic [15:0] s_axil_araddr = '0;
  logic [2:0] s_axil_arprot = '0;
  logic s_axil_arvalid = 1'b0;
  logic s_axil_rready = 1'b1;
  logic [3:0] event_in = '0;

  // Outputs
  logic [NG-1:0][7:0] gmii_txd_out;
  logic [NG-1:0] gmii_tx_en_out;
  logic [NG-1:0] gmii_tx_er_out;
  logic [NX-1:0][63:0] xgmii_txd_out;
  logic [NX-1:0][7:0] xgmii_txc_out;
  logic [NP-1:0][63:0] m_axis_tdata;
  logic [NP-1:0][7:0] m_axis_tkeep;
  logic [NP-1:0] m_axis_tlast;
  logic [NP-1:0][7:0] m_axis_tuser;
  logic [NP-1:0] m_axis_tvalid;
  logic s_axil_awready;
  logic s_axil_wready;
  logic [1:0] s_axil_bresp;
  logic s_axil_bvalid;
  logic s_axil_arready;
  logic [31:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;
  logic s_axil_rvalid;
  logic [ND-1:0] pps_out;
  logic [ND-1:0][1:0] trigger_out;
  logic [47:0] time_seconds;
  logic [29:0] time_nanoseconds;
  logic time_valid;
  logic irq;

  wc_gptp u_dut (
      `WC_GPTP_PORTS(clk)
  );

  // Control outputs, which must be known after reset
  logic [NG-1:0] control_gmii_en;
  logic [NG-1:0] control_gmii_er;
  logic [NX*8-1:0] control_xgmii_c;
  logic [NP-1:0] control_tvalid;
  logic [4:0] control_axil;
  logic [ND*3-1:0] control_pins;
  logic [1:0] control_status;

  assign control_gmii_en = gmii_tx_en_out;
  assign control_gmii_er = gmii_tx_er_out;
  assign control_xgmii_c = xgmii_txc_out;
  assign control_tvalid = m_axis_tvalid;
  assign control_axil = {
    s_axil_awready, s_axil_wready, s_axil_bvalid, s_axil_arready, s_axil_rvalid
  };
  assign control_pins = {pps_out, trigger_out};
  assign control_status = {time_valid, irq};

  int errors = 0;
  int data_unknown = 0;

  task automatic check_known(string when);
    if ($isunknown(control_gmii_en)) begin
      $error("%s: gmii_tx_en_out unknown (%b)", when, gmii_tx_en_out);
      errors++;
    end
    if ($isunknown(control_gmii_er)) begin
      $error("%s: gmii_tx_er_out unknown (%b)", when, gmii_tx_er_out);
      errors++;
    end
    if ($isunknown(control_xgmii_c)) begin
      $error("%s: xgmii_txc_out unknown (%h)", when, xgmii_txc_out);
      errors++;
    end
    if ($isunknown(control_tvalid)) begin
      $error("%s: m_axis_tvalid unknown (%b)", when, m_axis_tvalid);
      errors++;
    end
    if ($isunknown(control_axil)) begin
      $error("%s: AXI4-Lite handshake outputs unknown (%b)", when, control_axil);
      errors++;
    end
    if ($isunknown(control_pins)) begin
      $error("%s: PPS or trigger outputs unknown (%b)", when, control_pins);
      errors++;
    end
    if ($isunknown(control_status)) begin
      $error("%s: time_valid or irq unknown (%b)", when, control_status);
      errors++;
    end
    // Data outputs of an idle stream are don't-care, so they are only counted
    if ($isunknown({gmii_txd_out, xgmii_txd_out, time_seconds, time_nanoseconds})) begin
      data_unknown++;
    end
  endtask

  task automatic set_all_resets(logic level);
    rst_n = level;
    gmii_rx_rst_n = {NG{level}};
    gmii_tx_rst_n = {NG{level}};
    xgmii_rx_rst_n = {NX{level}};
    xgmii_tx_rst_n = {NX{level}};
  endtask

  initial begin
    // Inputs hold their idle values, resets stay unknown for a few cycles
    // before they are asserted, so the netlist starts from unknown state
    rst_n = 1'bx;
    gmii_rx_rst_n = 'x;
    gmii_tx_rst_n = 'x;
    xgmii_rx_rst_n = 'x;
    xgmii_tx_rst_n = 'x;
    repeat (4) @(posedge clk);
    set_all_resets(1'b0);
    repeat (RESET_CYCLES) @(posedge clk);

    // Port resets first, then the core, as the system tests do
    @(negedge clk);
    gmii_rx_rst_n  = '1;
    gmii_tx_rst_n  = '1;
    xgmii_rx_rst_n = '1;
    xgmii_tx_rst_n = '1;
    repeat (10) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // Synchronizers release their halves within a few cycles
    repeat (20) @(posedge clk);
    for (int cycle = 0; cycle < CHECK_CYCLES; cycle++) begin
      @(negedge clk);
      check_known($sformatf("cycle %0d after reset", cycle));
      if (errors > 20) break;
    end

    $display("tb_gate_reset: %0d cycles checked, %0d errors, data outputs unknown in %0d cycles",
             CHECK_CYCLES, errors, data_unknown);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
