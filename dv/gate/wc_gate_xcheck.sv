// Unknown values on the outputs of one wc_gptp instance
`timescale 1ns / 1fs
module wc_gate_xcheck #(
    parameter int INST = 0,
    parameter int NP = 10,
    parameter int NG = 8,
    parameter int NX = 2,
    parameter int ND = 4
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [NG-1:0]         gmii_tx_clk,
    input logic [NG-1:0]         gmii_tx_rst_n,
    input logic [NG-1:0][   7:0] gmii_txd_out,
    input logic [NG-1:0]         gmii_tx_en_out,
    input logic [NG-1:0]         gmii_tx_er_out,
    input logic [NX-1:0]         xgmii_tx_clk,
    input logic [NX-1:0]         xgmii_tx_rst_n,
    input logic [NX-1:0][  63:0] xgmii_txd_out,
    input logic [NX-1:0][   7:0] xgmii_txc_out,
    input logic [NP-1:0][  63:0] m_axis_tdata,
    input logic [NP-1:0][   7:0] m_axis_tkeep,
    input logic [NP-1:0]         m_axis_tlast,
    input logic [NP-1:0][   7:0] m_axis_tuser,
    input logic [NP-1:0]         m_axis_tvalid,
    input logic                  s_axil_awready,
    input logic                  s_axil_wready,
    input logic [   1:0]         s_axil_bresp,
    input logic                  s_axil_bvalid,
    input logic                  s_axil_arready,
    input logic [  31:0]         s_axil_rdata,
    input logic [   1:0]         s_axil_rresp,
    input logic                  s_axil_rvalid,
    input logic [ND-1:0]         pps_out,
    input logic [ND-1:0][   1:0] trigger_out,
    input logic [  47:0]         time_seconds,
    input logic [  29:0]         time_nanoseconds,
    input logic                  time_valid,
    input logic                  irq
);

  // Counts of sampled cycles with an unknown bit, and of cycles sampled
  int core_unknown = 0;
  int phy_unknown = 0;
  longint core_cycles = 0;
  longint phy_cycles = 0;

  // A domain is checked from the end of its first reset on, and never while its reset is held
  bit core_started = 0;
  bit [NG-1:0] gmii_started = '0;
  bit [NX-1:0] xgmii_started = '0;

  function automatic int total_unknown();
    return core_unknown + phy_unknown;
  endfunction

  function automatic void report_unknown(string what, string value);
    if (core_unknown + phy_unknown <= 5)
      $error("[xcheck %0d] unknown bit on %s at %0.3f ns: %s", INST, what, $realtime, value);
  endfunction

  always @(posedge clk) begin
    if (rst_n === 1'b1) core_started <= 1;
    if (core_started && rst_n === 1'b1) begin
      core_cycles++;
      if ($isunknown(
              {m_axis_tdata, m_axis_tkeep, m_axis_tlast, m_axis_tuser, m_axis_tvalid}
          )) begin
        core_unknown++;
        report_unknown("m_axis", $sformatf("tvalid %b tlast %b", m_axis_tvalid, m_axis_tlast));
      end
      if ($isunknown(
              {s_axil_awready, s_axil_wready, s_axil_bresp, s_axil_bvalid, s_axil_arready,
               s_axil_rdata, s_axil_rresp, s_axil_rvalid}
          )) begin
        core_unknown++;
        report_unknown("s_axil", $sformatf("rvalid %b rdata %h", s_axil_rvalid, s_axil_rdata));
      end
      if ($isunknown({time_seconds, time_nanoseconds, time_valid, pps_out, trigger_out, irq})) begin
        core_unknown++;
        report_unknown("time, pulse or irq", $sformatf(
                       "time %h.%h valid %b pps %b trigger %b irq %b", time_seconds,
                       time_nanoseconds, time_valid, pps_out, trigger_out, irq));
      end
    end
  end

  for (genvar p = 0; p < NG; p++) begin : gmii
    always @(posedge gmii_tx_clk[p]) begin
      if (gmii_tx_rst_n[p] === 1'b1) gmii_started[p] <= 1;
      if (gmii_started[p] && gmii_tx_rst_n[p] === 1'b1) begin
        phy_cycles++;
        if ($isunknown({gmii_txd_out[p], gmii_tx_en_out[p], gmii_tx_er_out[p]})) begin
          phy_unknown++;
          report_unknown($sformatf("GMII transmit of port %0d", p), $sformatf(
                         "txd %h en %b er %b", gmii_txd_out[p], gmii_tx_en_out[p],
                         gmii_tx_er_out[p]));
        end
      end
    end
  end

  for (genvar x = 0; x < NX; x++) begin : xgmii
    always @(posedge xgmii_tx_clk[x]) begin
      if (xgmii_tx_rst_n[x] === 1'b1) xgmii_started[x] <= 1;
      if (xgmii_started[x] && xgmii_tx_rst_n[x] === 1'b1) begin
        phy_cycles++;
        if ($isunknown({xgmii_txd_out[x], xgmii_txc_out[x]})) begin
          phy_unknown++;
          report_unknown($sformatf("XGMII transmit of port %0d", NG + x), $sformatf(
                         "txd %h txc %h", xgmii_txd_out[x], xgmii_txc_out[x]));
        end
      end
    end
  end

endmodule
