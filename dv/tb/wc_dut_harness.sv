// One wc_gptp with its oscillator, MACs, register master and port monitors
`timescale 1ns / 1fs
`include "wc_gptp_ports.svh"

module wc_dut_harness
  import wc_tb_pkg::*;
#(
    parameter int INST = 0,
    parameter wc_pkg::wc_cfg_t CFG = wc_pkg::WC_CFG_PRODUCT
) (
    output logic [ 9:0]       phy_tx_clk,
    output logic [ 9:0][63:0] phy_txd,
    output logic [ 9:0][ 7:0] phy_txc,
    input  logic [ 9:0]       phy_rx_clk,
    input  logic [ 9:0][63:0] phy_rxd,
    input  logic [ 9:0][ 7:0] phy_rxc
);

  localparam int NP = CFG.num_ports;
  localparam int ND = CFG.num_domains;
  localparam int NX = $countones(CFG.xgmii_ports);
  localparam int NG = NP - NX;

  // Register addresses
  localparam logic [15:0] R_ID = 16'h0000;
  localparam logic [15:0] R_CTRL = 16'h0008;
  localparam logic [15:0] R_PORT_ENABLE = 16'h000C;
  localparam logic [15:0] R_DOMAIN_ENABLE = 16'h0010;
  localparam logic [15:0] R_EXT_PORT_CFG = 16'h0014;
  localparam logic [15:0] R_CLOCK_ID_LO = 16'h0018;
  localparam logic [15:0] R_CLOCK_ID_HI = 16'h001C;
  localparam logic [15:0] R_MAC_BASE_LO = 16'h0020;
  localparam logic [15:0] R_MAC_BASE_HI = 16'h0024;
  localparam logic [15:0] R_LCLK_LOAD_SEC_LO = 16'h002C;
  localparam logic [15:0] R_LCLK_LOAD_SEC_HI = 16'h0030;
  localparam logic [15:0] R_LCLK_LOAD_NS = 16'h0034;
  localparam logic [15:0] R_LCLK_LOAD = 16'h0038;
  localparam logic [15:0] R_PORT_UP = 16'h0080;
  localparam logic [15:0] R_AS_CAPABLE = 16'h0084;
  localparam logic [15:0] R_ROLE_D0 = 16'h0088;
  localparam logic [15:0] R_ONE_STEP_ENABLE = 16'h0064;

  function automatic logic [15:0] r_ingress_latency(int port);
    return 16'h0100 + 16'(32 * port);
  endfunction

  function automatic logic [15:0] r_egress_latency(int port);
    return 16'h0104 + 16'(32 * port);
  endfunction

  function automatic logic [15:0] r_log_pdelay(int port);
    return 16'h0108 + 16'(32 * port);
  endfunction

  function automatic logic [15:0] r_desired_role(int port, int domain);
    return 16'h0400 + 16'(16 * (4 * port + domain));
  endfunction

  function automatic logic [15:0] r_log_sync(int port, int domain);
    return 16'h0404 + 16'(16 * (4 * port + domain));
  endfunction

  // Clocks and resets
  logic core_clk, gmii_clk, xgmii_clk;
  logic rst_n = 0;
  logic [NG-1:0] gmii_rx_rst_n;
  logic [NG-1:0] gmii_tx_rst_n;
  logic [NX-1:0] xgmii_rx_rst_n;
  logic [NX-1:0] xgmii_tx_rst_n;
  logic [NP-1:0] link_up = '1;
  logic [3:0] event_in = '0;

  wc_osc osc (
      .core_clk (core_clk),
      .gmii_clk (gmii_clk),
      .xgmii_clk(xgmii_clk)
  );

  // DUT signals, packed with the port as the outer dimension
  logic [NG-1:0] gmii_rx_clk, gmii_tx_clk;
  logic [NG-1:0][7:0] gmii_rxd, gmii_txd_in, gmii_txd_out;
  logic [NG-1:0] gmii_rx_dv, gmii_rx_er, gmii_tx_en_in, gmii_tx_er_in, gmii_tx_en_out, gmii_tx_er_out;
  logic [NX-1:0] xgmii_rx_clk, xgmii_tx_clk;
  logic [NX-1:0][63:0] xgmii_rxd, xgmii_txd_in, xgmii_txd_out;
  logic [NX-1:0][7:0] xgmii_rxc, xgmii_txc_in, xgmii_txc_out;
  logic [NP-1:0][63:0] m_axis_tdata;
  logic [NP-1:0][7:0] m_axis_tkeep, m_axis_tuser, cpl_tag;
  logic [NP-1:0] m_axis_tlast, m_axis_tvalid, m_axis_tready, cpl_valid, cpl_dropped;
  logic [15:0] s_axil_awaddr, s_axil_araddr;
  logic [2:0] s_axil_awprot, s_axil_arprot;
  logic s_axil_awvalid, s_axil_awready, s_axil_wvalid, s_axil_wready;
  logic s_axil_bvalid, s_axil_bready, s_axil_arvalid, s_axil_arready;
  logic s_axil_rvalid, s_axil_rready;
  logic [31:0] s_axil_wdata, s_axil_rdata;
  logic [3:0] s_axil_wstrb;
  logic [1:0] s_axil_bresp, s_axil_rresp;
  logic [ND-1:0] pps_out;
  logic [ND-1:0][1:0] trigger_out;
  logic [47:0] time_seconds;
  logic [29:0] time_nanoseconds;
  logic time_valid, irq;

  initial set_port_resets(0);

  task automatic set_port_resets(logic value);
    gmii_rx_rst_n = {NG{value}};
    gmii_tx_rst_n = {NG{value}};
    xgmii_rx_rst_n = {NX{value}};
    xgmii_tx_rst_n = {NX{value}};
  endtask

  // The chain's gate-level run puts the synthesized netlist, its modules renamed, in place of
  // one instance
`ifdef WC_GATE_NETLIST
  localparam bit NETLIST = INST == `WC_GATE_INST;
`else
  localparam bit NETLIST = 0;
`endif

  `ifndef WC_DUT
  `define WC_DUT wc_gptp
  `endif

  if (NETLIST) begin : gate
`ifdef WC_GATE_NETLIST
    wc_gptp_netlist dut (
        `WC_GPTP_PORTS(core_clk)
    );
`endif
  end else begin : rtl
    `WC_DUT #(.CFG(CFG)) dut (
        `WC_GPTP_PORTS(core_clk)
    );
  end

`ifdef WC_GATE_INST
  if (INST == `WC_GATE_INST) begin : xcheck
    wc_gate_xcheck #(
        .INST(INST),
        .NP  (NP),
        .NG  (NG),
        .NX  (NX),
        .ND  (ND)
    ) check (
        .clk(core_clk),
        .rst_n(rst_n),
        .gmii_tx_clk(gmii_tx_clk),
        .gmii_tx_rst_n(gmii_tx_rst_n),
        .gmii_txd_out(gmii_txd_out),
        .gmii_tx_en_out(gmii_tx_en_out),
        .gmii_tx_er_out(gmii_tx_er_out),
        .xgmii_tx_clk(xgmii_tx_clk),
        .xgmii_tx_rst_n(xgmii_tx_rst_n),
        .xgmii_txd_out(xgmii_txd_out),
        .xgmii_txc_out(xgmii_txc_out),
        .m_axis_tdata(m_axis_tdata),
        .m_axis_tkeep(m_axis_tkeep),
        .m_axis_tlast(m_axis_tlast),
        .m_axis_tuser(m_axis_tuser),
        .m_axis_tvalid(m_axis_tvalid),
        .s_axil_awready(s_axil_awready),
        .s_axil_wready(s_axil_wready),
        .s_axil_bresp(s_axil_bresp),
        .s_axil_bvalid(s_axil_bvalid),
        .s_axil_arready(s_axil_arready),
        .s_axil_rdata(s_axil_rdata),
        .s_axil_rresp(s_axil_rresp),
        .s_axil_rvalid(s_axil_rvalid),
        .pps_out(pps_out),
        .trigger_out(trigger_out),
        .time_seconds(time_seconds),
        .time_nanoseconds(time_nanoseconds),
        .time_valid(time_valid),
        .irq(irq)
    );
  end
`endif

  // Address, data and response each wait up to two cycles at random
  wc_axil_master #(
      .MAX_DELAY(2)
  ) axil (
      .clk(core_clk),
      .rst_n(rst_n),
      .awaddr(s_axil_awaddr),
      .awprot(s_axil_awprot),
      .awvalid(s_axil_awvalid),
      .awready(s_axil_awready),
      .wdata(s_axil_wdata),
      .wstrb(s_axil_wstrb),
      .wvalid(s_axil_wvalid),
      .wready(s_axil_wready),
      .bresp(s_axil_bresp),
      .bvalid(s_axil_bvalid),
      .bready(s_axil_bready),
      .araddr(s_axil_araddr),
      .arprot(s_axil_arprot),
      .arvalid(s_axil_arvalid),
      .arready(s_axil_arready),
      .rdata(s_axil_rdata),
      .rresp(s_axil_rresp),
      .rvalid(s_axil_rvalid),
      .rready(s_axil_rready)
  );

  // Ports: MAC in front, monitors on both directions, phy side out of the harness
  for (genvar p = 0; p < NP; p++) begin : port
    localparam bit X = p >= NG;
    logic [63:0] mac_txd, rx_d, tx_d;
    logic [ 7:0] mac_txc, rx_c, tx_c;
    logic tx_clk, rx_clk;

    wc_mac_bfm #(.XGMII(X)) mac (
        .clk(core_clk),
        .active(rst_n),
        .tdata(m_axis_tdata[p]),
        .tkeep(m_axis_tkeep[p]),
        .tlast(m_axis_tlast[p]),
        .tuser(m_axis_tuser[p]),
        .tvalid(m_axis_tvalid[p]),
        .tready(m_axis_tready[p]),
        .cpl_valid(cpl_valid[p]),
        .cpl_tag(cpl_tag[p]),
        .cpl_dropped(cpl_dropped[p]),
        .tx_clk(tx_clk),
        .txd(mac_txd),
        .txc(mac_txc)
    );

    if (!X) begin : gmii
      assign tx_clk = gmii_clk;
      assign gmii_tx_clk[p] = gmii_clk;
      assign gmii_txd_in[p] = mac_txd[7:0];
      assign gmii_tx_en_in[p] = mac_txc[0];
      assign gmii_tx_er_in[p] = mac_txc[1];
      assign tx_d = {56'd0, gmii_txd_out[p]};
      assign tx_c = {6'd0, gmii_tx_er_out[p], gmii_tx_en_out[p]};
      assign gmii_rx_clk[p] = phy_rx_clk[p];
      assign gmii_rxd[p] = phy_rxd[p][7:0];
      assign gmii_rx_dv[p] = phy_rxc[p][0];
      assign gmii_rx_er[p] = phy_rxc[p][1];
    end else begin : xgmii
      assign tx_clk = xgmii_clk;
      assign xgmii_tx_clk[p-NG] = xgmii_clk;
      assign xgmii_txd_in[p-NG] = mac_txd;
      assign xgmii_txc_in[p-NG] = mac_txc;
      assign tx_d = xgmii_txd_out[p-NG];
      assign tx_c = xgmii_txc_out[p-NG];
      assign xgmii_rx_clk[p-NG] = phy_rx_clk[p];
      assign xgmii_rxd[p-NG] = phy_rxd[p];
      assign xgmii_rxc[p-NG] = phy_rxc[p];
    end

    assign rx_clk = phy_rx_clk[p];
    assign rx_d = phy_rxd[p];
    assign rx_c = phy_rxc[p];
    assign phy_tx_clk[p] = tx_clk;
    assign phy_txd[p] = tx_d;
    assign phy_txc[p] = tx_c;

    wc_phy_mon #(.XGMII(X)) rx_mon (
        .clk(rx_clk),
        .d  (rx_d),
        .c  (rx_c)
    );
    wc_phy_mon #(.XGMII(X)) tx_mon (
        .clk(tx_clk),
        .d  (tx_d),
        .c  (tx_c)
    );

    initial begin
      mac.inst = INST;
      mac.port = p;
      mac.phy.mac = 48'h02_00_00_00_00_00 | (48'(INST) << 16) | 48'(p);
      rx_mon.inst = INST;
      rx_mon.port = p;
      rx_mon.dir = wc_model_pkg::DIR_RX;
      tx_mon.inst = INST;
      tx_mon.port = p;
      tx_mon.dir = wc_model_pkg::DIR_TX;
    end
  end

  // Settings of this instance
  bit [63:0] clock_id = 64'h0200_00FF_FE00_0000 | 64'(INST + 1);
  bit [47:0] mac_base = 48'h02_AA_00_00_00_00 | (48'(INST) << 24);
  real ppm = 0.0;

  task automatic start_clocks(real ppm_in);
    ppm = ppm_in;
    osc.start(ppm);
  endtask

  // Resets are asserted with an edge and held until every receive clock, which comes from
  // the far end of a cable of up to 500 ns, has ticked
  task automatic release_resets();
    rst_n = 1;
    set_port_resets(1);
    #0.01;
    rst_n = 0;
    set_port_resets(0);
    #1200;
    @(negedge core_clk);
    rst_n = 1;
    set_port_resets(1);
    repeat (8) @(posedge core_clk);
  endtask

  // Resets of one clock domain; the testbench checks that nothing is accepted meanwhile
  int reset_violations = 0;
  bit core_in_reset = 0;

  // The check sleeps outside a core reset rather than wake on every core edge
  initial
    forever begin
      if (!core_in_reset) @(posedge core_in_reset);
      @(posedge core_clk);
      if (core_in_reset &&
          (s_axil_awready || s_axil_wready || s_axil_arready || m_axis_tvalid != '0)) begin
        reset_violations++;
        if (reset_violations < 5)
          $error("[harness %0d] core in reset but awready %b wready %b arready %b tvalid %b",
                 INST, s_axil_awready, s_axil_wready, s_axil_arready, m_axis_tvalid);
      end
    end

  task automatic hold_core_reset(bit value);
    rst_n = !value;
    core_in_reset = value;
  endtask

  task automatic hold_port_reset(int p, bit receive, bit value);
    if (p < NG) begin
      if (receive) gmii_rx_rst_n[p] = !value;
      else gmii_tx_rst_n[p] = !value;
    end else begin
      if (receive) xgmii_rx_rst_n[p-NG] = !value;
      else xgmii_tx_rst_n[p-NG] = !value;
    end
  endtask

  task automatic set_link(int p, bit up);
    link_up[p] = up;
  endtask

  task automatic set_port_enable_tx(int p, bit on);
    case (p)
      0: port[0].mac.phy.enabled = on;
      1: port[1].mac.phy.enabled = on;
      2: port[2].mac.phy.enabled = on;
      3: port[3].mac.phy.enabled = on;
      4: port[4].mac.phy.enabled = on;
      5: port[5].mac.phy.enabled = on;
      6: port[6].mac.phy.enabled = on;
      7: port[7].mac.phy.enabled = on;
      8: port[8].mac.phy.enabled = on;
      9: port[9].mac.phy.enabled = on;
      default: ;
    endcase
  endtask

  function automatic bit mac_line_busy(int p);
    case (p)
      0: return port[0].mac.phy.backlog() != 0;
      1: return port[1].mac.phy.backlog() != 0;
      2: return port[2].mac.phy.backlog() != 0;
      3: return port[3].mac.phy.backlog() != 0;
      4: return port[4].mac.phy.backlog() != 0;
      5: return port[5].mac.phy.backlog() != 0;
      6: return port[6].mac.phy.backlog() != 0;
      7: return port[7].mac.phy.backlog() != 0;
      8: return port[8].mac.phy.backlog() != 0;
      9: return port[9].mac.phy.backlog() != 0;
      default: return 0;
    endcase
  endfunction

  function automatic bit mac_in_frame(int p);
    case (p)
      0: return port[0].mac.in_frame;
      1: return port[1].mac.in_frame;
      2: return port[2].mac.in_frame;
      3: return port[3].mac.in_frame;
      4: return port[4].mac.in_frame;
      5: return port[5].mac.in_frame;
      6: return port[6].mac.in_frame;
      7: return port[7].mac.in_frame;
      8: return port[8].mac.in_frame;
      9: return port[9].mac.in_frame;
      default: return 0;
    endcase
  endfunction

  // Frames seen at the transmit pins of port p
  function automatic void tx_seen(int p, ref wire_frame seen[$]);
    case (p)
      0: seen = port[0].tx_mon.frames;
      1: seen = port[1].tx_mon.frames;
      2: seen = port[2].tx_mon.frames;
      3: seen = port[3].tx_mon.frames;
      4: seen = port[4].tx_mon.frames;
      5: seen = port[5].tx_mon.frames;
      6: seen = port[6].tx_mon.frames;
      7: seen = port[7].tx_mon.frames;
      8: seen = port[8].tx_mon.frames;
      9: seen = port[9].tx_mon.frames;
      default: seen = {};
    endcase
  endfunction

  // Frames with their SFD (or start, when marked bad before it) after a given time
  function automatic void tx_frames_after(int p, real after, output int count,
                                          output bit first_bad, output int later_bad);
    wire_frame seen[$];
    tx_seen(p, seen);
    count = 0;
    first_bad = 0;
    later_bad = 0;
    foreach (seen[i]) begin
      if (seen[i].t_pin <= after) continue;
      if (count == 0) first_bad = seen[i].error || !fcs_ok(seen[i].data);
      else if (seen[i].error || !fcs_ok(seen[i].data)) later_bad++;
      count++;
    end
  endfunction

  // First Sync at the transmit pins after a given time: its twoStepFlag, or -1 when none left
  function automatic int tx_sync_flags(int p, real after);
    wire_frame seen[$];
    tx_seen(p, seen);
    foreach (seen[i]) begin
      ptp_msg m;
      if (seen[i].t_pin <= after) continue;
      m = parse_frame(seen[i].data);
      if (m != null && m.msg_type == T_SYNC) return m.two_step() ? 1 : 0;
    end
    return -1;
  endfunction

  // First Sync at the transmit pins after a given time: 1 when its FCS is bad, -1 when none left
  function automatic int tx_sync_bad_fcs(int p, real after);
    wire_frame seen[$];
    tx_seen(p, seen);
    foreach (seen[i]) begin
      ptp_msg m;
      if (seen[i].t_pin <= after) continue;
      m = parse_frame(seen[i].data);
      if (m != null && m.msg_type == T_SYNC) return fcs_ok(seen[i].data) ? 0 : 1;
    end
    return -1;
  endfunction

  function automatic bit rx_in_sync(int p, int past_byte);
    case (p)
      0: return port[0].rx_mon.in_sync(past_byte);
      1: return port[1].rx_mon.in_sync(past_byte);
      2: return port[2].rx_mon.in_sync(past_byte);
      3: return port[3].rx_mon.in_sync(past_byte);
      4: return port[4].rx_mon.in_sync(past_byte);
      5: return port[5].rx_mon.in_sync(past_byte);
      6: return port[6].rx_mon.in_sync(past_byte);
      7: return port[7].rx_mon.in_sync(past_byte);
      8: return port[8].rx_mon.in_sync(past_byte);
      9: return port[9].rx_mon.in_sync(past_byte);
      default: return 0;
    endcase
  endfunction

  // Symbols the MAC still has to put on the line of port p
  function automatic int mac_backlog(int p);
    case (p)
      0: return port[0].mac.phy.backlog();
      1: return port[1].mac.phy.backlog();
      2: return port[2].mac.phy.backlog();
      3: return port[3].mac.phy.backlog();
      4: return port[4].mac.phy.backlog();
      5: return port[5].mac.phy.backlog();
      6: return port[6].mac.phy.backlog();
      7: return port[7].mac.phy.backlog();
      8: return port[8].mac.phy.backlog();
      9: return port[9].mac.phy.backlog();
      default: return 0;
    endcase
  endfunction

  function automatic int tx_frame_count(int p, real after);
    int count, later_bad;
    bit first_bad;
    tx_frames_after(p, after, count, first_bad, later_bad);
    return count;
  endfunction

  function automatic bit tx_in_sync(int p, int past_byte);
    case (p)
      0: return port[0].tx_mon.in_sync(past_byte);
      1: return port[1].tx_mon.in_sync(past_byte);
      2: return port[2].tx_mon.in_sync(past_byte);
      3: return port[3].tx_mon.in_sync(past_byte);
      4: return port[4].tx_mon.in_sync(past_byte);
      5: return port[5].tx_mon.in_sync(past_byte);
      6: return port[6].tx_mon.in_sync(past_byte);
      7: return port[7].tx_mon.in_sync(past_byte);
      8: return port[8].tx_mon.in_sync(past_byte);
      9: return port[9].tx_mon.in_sync(past_byte);
      default: return 0;
    endcase
  endfunction

  task automatic set_sync_fcs_error(int p, int count);
    case (p)
      0: port[0].mac.corrupt_sync_fcs = count;
      1: port[1].mac.corrupt_sync_fcs = count;
      2: port[2].mac.corrupt_sync_fcs = count;
      3: port[3].mac.corrupt_sync_fcs = count;
      4: port[4].mac.corrupt_sync_fcs = count;
      5: port[5].mac.corrupt_sync_fcs = count;
      6: port[6].mac.corrupt_sync_fcs = count;
      7: port[7].mac.corrupt_sync_fcs = count;
      8: port[8].mac.corrupt_sync_fcs = count;
      9: port[9].mac.corrupt_sync_fcs = count;
      default: ;
    endcase
  endtask

  task automatic set_mac_drop(int p, int count);
    case (p)
      0: port[0].mac.drop_next = count;
      1: port[1].mac.drop_next = count;
      2: port[2].mac.drop_next = count;
      3: port[3].mac.drop_next = count;
      4: port[4].mac.drop_next = count;
      5: port[5].mac.drop_next = count;
      6: port[6].mac.drop_next = count;
      7: port[7].mac.drop_next = count;
      8: port[8].mac.drop_next = count;
      9: port[9].mac.drop_next = count;
      default: ;
    endcase
  endtask

  task automatic write_reg(logic [15:0] addr, logic [31:0] data);
    axil.write_ok(addr, data);
  endtask

  task automatic read_reg(logic [15:0] addr, output logic [31:0] data);
    axil.read_ok(addr, data);
  endtask

  // Identity, LocalClock load and intervals; ports stay disabled until enable_ports
  task automatic configure(longint load_flat, int log_sync, int log_pdelay, bit load = 1);
    longint whole = load ? load_flat / SCALE : 0;
    write_reg(R_CLOCK_ID_LO, clock_id[31:0]);
    write_reg(R_CLOCK_ID_HI, clock_id[63:32]);
    write_reg(R_MAC_BASE_LO, mac_base[31:0]);
    write_reg(R_MAC_BASE_HI, {16'd0, mac_base[47:32]});
    write_reg(R_LCLK_LOAD_SEC_LO, 32'(whole / NS_PER_SEC));
    write_reg(R_LCLK_LOAD_SEC_HI, 32'((whole / NS_PER_SEC) >> 32));
    write_reg(R_LCLK_LOAD_NS, 32'(whole % NS_PER_SEC));
    if (load) write_reg(R_LCLK_LOAD, 1);
    for (int p = 0; p < NP; p++) begin
      longint path = p >= NG ? XGMII_PATH_LATENCY : GMII_PATH_LATENCY;
      write_reg(r_ingress_latency(p), 32'(path));
      write_reg(r_egress_latency(p), 32'(path));
      if (wc_model_pkg::sb != null) begin
        wc_model_pkg::sb.latency[INST][p][wc_model_pkg::DIR_RX] = path;
        wc_model_pkg::sb.latency[INST][p][wc_model_pkg::DIR_TX] = path;
      end
      write_reg(r_log_pdelay(p), 32'(log_pdelay & 8'hFF));
      for (int d = 0; d < ND; d++) write_reg(r_log_sync(p, d), 32'(log_sync & 8'hFF));
    end
    if (wc_model_pkg::sb != null) begin
      wc_model_pkg::sb.lclk_base[INST] = whole * SCALE;
      wc_model_pkg::sb.set_instance(INST, osc.core.origin, osc.core.period, clock_id);
    end
  endtask

  task automatic set_roles(int domain, logic [NP-1:0] masters, logic [NP-1:0] slaves);
    for (int p = 0; p < NP; p++)
      write_reg(r_desired_role(p, domain), masters[p] ? wc_pkg::ROLE_MASTER :
                                          slaves[p] ? wc_pkg::ROLE_SLAVE : wc_pkg::ROLE_DISABLED);
    if (wc_model_pkg::sb != null) begin
      wc_model_pkg::sb.master_mask[INST][domain] = masters;
      wc_model_pkg::sb.slave_mask[INST][domain] = slaves;
    end
  endtask

  // Role of one port written without telling the scoreboard, for a change the model must not follow
  task automatic write_role(int p, int domain, wc_pkg::wc_role_e role);
    write_reg(r_desired_role(p, domain), 32'(role));
  endtask

  task automatic set_one_step(logic [NP-1:0] ports);
    write_reg(R_ONE_STEP_ENABLE, 32'(ports));
    if (wc_model_pkg::sb != null) wc_model_pkg::sb.one_step_ports[INST] = ports;
  endtask

  task automatic enable(logic [NP-1:0] ports, logic [ND-1:0] domains, logic [ND-1:0] external);
    write_reg(R_EXT_PORT_CFG, 32'(external));
    write_reg(R_DOMAIN_ENABLE, 32'(domains));
    write_reg(R_PORT_ENABLE, 32'(ports));
    if (wc_model_pkg::sb != null) wc_model_pkg::sb.port_enabled[INST] = ports;
  endtask

  task automatic set_background(bit on);
    for (int p = 0; p < NP; p++) set_port_background(p, on);
  endtask

  // Hierarchical access to generate blocks needs constant indices
  task automatic set_port_background(int p, bit on);
    case (p)
      0: port[0].mac.phy.background = on;
      1: port[1].mac.phy.background = on;
      2: port[2].mac.phy.background = on;
      3: port[3].mac.phy.background = on;
      4: port[4].mac.phy.background = on;
      5: port[5].mac.phy.background = on;
      6: port[6].mac.phy.background = on;
      7: port[7].mac.phy.background = on;
      8: port[8].mac.phy.background = on;
      9: port[9].mac.phy.background = on;
      default: ;
    endcase
  endtask

  task automatic set_mac(int p, int ready_percent, bit early, int lane_mode);
    case (p)
      0: begin port[0].mac.ready_percent = ready_percent; port[0].mac.early_completion = early; end
      1: begin port[1].mac.ready_percent = ready_percent; port[1].mac.early_completion = early; end
      2: begin port[2].mac.ready_percent = ready_percent; port[2].mac.early_completion = early; end
      3: begin port[3].mac.ready_percent = ready_percent; port[3].mac.early_completion = early; end
      4: begin port[4].mac.ready_percent = ready_percent; port[4].mac.early_completion = early; end
      5: begin port[5].mac.ready_percent = ready_percent; port[5].mac.early_completion = early; end
      6: begin port[6].mac.ready_percent = ready_percent; port[6].mac.early_completion = early; end
      7: begin port[7].mac.ready_percent = ready_percent; port[7].mac.early_completion = early; end
      8: begin port[8].mac.ready_percent = ready_percent; port[8].mac.early_completion = early;
        port[8].mac.phy.start_lane_mode = lane_mode; end
      9: begin port[9].mac.ready_percent = ready_percent; port[9].mac.early_completion = early;
        port[9].mac.phy.start_lane_mode = lane_mode; end
      default: ;
    endcase
  endtask

  function automatic int mac_errors();
    return port[0].mac.errors + port[1].mac.errors + port[2].mac.errors + port[3].mac.errors
        + port[4].mac.errors + port[5].mac.errors + port[6].mac.errors + port[7].mac.errors
        + port[8].mac.errors + port[9].mac.errors;
  endfunction

  function automatic int engine_frames();
    return port[0].mac.frames + port[1].mac.frames + port[2].mac.frames + port[3].mac.frames
        + port[4].mac.frames + port[5].mac.frames + port[6].mac.frames + port[7].mac.frames
        + port[8].mac.frames + port[9].mac.frames;
  endfunction

endmodule
