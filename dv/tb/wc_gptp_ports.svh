// Port connections of wc_gptp to testbench signals of the same names
`ifndef WC_GPTP_PORTS_SVH
`define WC_GPTP_PORTS_SVH

`define WC_GPTP_PORTS(CLOCK) \
    .clk(CLOCK), \
    .rst_n(rst_n), \
    .gmii_rx_clk(gmii_rx_clk), \
    .gmii_rx_rst_n(gmii_rx_rst_n), \
    .gmii_rxd(gmii_rxd), \
    .gmii_rx_dv(gmii_rx_dv), \
    .gmii_rx_er(gmii_rx_er), \
    .gmii_tx_clk(gmii_tx_clk), \
    .gmii_tx_rst_n(gmii_tx_rst_n), \
    .gmii_txd_in(gmii_txd_in), \
    .gmii_tx_en_in(gmii_tx_en_in), \
    .gmii_tx_er_in(gmii_tx_er_in), \
    .gmii_txd_out(gmii_txd_out), \
    .gmii_tx_en_out(gmii_tx_en_out), \
    .gmii_tx_er_out(gmii_tx_er_out), \
    .xgmii_rx_clk(xgmii_rx_clk), \
    .xgmii_rx_rst_n(xgmii_rx_rst_n), \
    .xgmii_rxd(xgmii_rxd), \
    .xgmii_rxc(xgmii_rxc), \
    .xgmii_tx_clk(xgmii_tx_clk), \
    .xgmii_tx_rst_n(xgmii_tx_rst_n), \
    .xgmii_txd_in(xgmii_txd_in), \
    .xgmii_txc_in(xgmii_txc_in), \
    .xgmii_txd_out(xgmii_txd_out), \
    .xgmii_txc_out(xgmii_txc_out), \
    .link_up(link_up), \
    .m_axis_tdata(m_axis_tdata), \
    .m_axis_tkeep(m_axis_tkeep), \
    .m_axis_tlast(m_axis_tlast), \
    .m_axis_tuser(m_axis_tuser), \
    .m_axis_tvalid(m_axis_tvalid), \
    .m_axis_tready(m_axis_tready), \
    .cpl_valid(cpl_valid), \
    .cpl_tag(cpl_tag), \
    .cpl_dropped(cpl_dropped), \
    .s_axil_awaddr(s_axil_awaddr), \
    .s_axil_awprot(s_axil_awprot), \
    .s_axil_awvalid(s_axil_awvalid), \
    .s_axil_awready(s_axil_awready), \
    .s_axil_wdata(s_axil_wdata), \
    .s_axil_wstrb(s_axil_wstrb), \
    .s_axil_wvalid(s_axil_wvalid), \
    .s_axil_wready(s_axil_wready), \
    .s_axil_bresp(s_axil_bresp), \
    .s_axil_bvalid(s_axil_bvalid), \
    .s_axil_bready(s_axil_bready), \
    .s_axil_araddr(s_axil_araddr), \
    .s_axil_arprot(s_axil_arprot), \
    .s_axil_arvalid(s_axil_arvalid), \
    .s_axil_arready(s_axil_arready), \
    .s_axil_rdata(s_axil_rdata), \
    .s_axil_rresp(s_axil_rresp), \
    .s_axil_rvalid(s_axil_rvalid), \
    .s_axil_rready(s_axil_rready), \
    .event_in(event_in), \
    .pps_out(pps_out), \
    .trigger_out(trigger_out), \
    .time_seconds(time_seconds), \
    .time_nanoseconds(time_nanoseconds), \
    .time_valid(time_valid), \
    .irq(irq)

`endif
