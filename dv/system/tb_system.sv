// Top-level register, reset and link tests of wc_gptp
`timescale 1ns / 1ps
`include "wc_gptp_ports.svh"

module tb_system;
  import wc_pkg::*;

  localparam wc_cfg_t CFG = WC_CFG_PRODUCT;
  localparam int NP = 10;
  localparam int NG = 8;
  localparam int NX = 2;
  localparam int ND = 4;
  localparam int FRAME_MAX = 1600;
  localparam int WATCHDOG_CYCLES = 3_000_000;
  localparam real CLK_PERIOD = 2.222;
  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;

  // Register map
  localparam logic [15:0] A_ID = 16'h0000;
  localparam logic [15:0] A_VERSION = 16'h0004;
  localparam logic [15:0] A_CTRL = 16'h0008;
  localparam logic [15:0] A_PORT_ENABLE = 16'h000C;
  localparam logic [15:0] A_DOMAIN_ENABLE = 16'h0010;
  localparam logic [15:0] A_EXT_PORT_CFG = 16'h0014;
  localparam logic [15:0] A_CLOCK_ID_LO = 16'h0018;
  localparam logic [15:0] A_CLOCK_ID_HI = 16'h001C;
  localparam logic [15:0] A_MAC_BASE_LO = 16'h0020;
  localparam logic [15:0] A_MAC_BASE_HI = 16'h0024;
  localparam logic [15:0] A_LCLK_INCREMENT = 16'h0028;
  localparam logic [15:0] A_LCLK_LOAD_SEC_LO = 16'h002C;
  localparam logic [15:0] A_LCLK_LOAD_SEC_HI = 16'h0030;
  localparam logic [15:0] A_LCLK_LOAD_NS = 16'h0034;
  localparam logic [15:0] A_LCLK_LOAD = 16'h0038;
  localparam logic [15:0] A_LCLK_SNAP = 16'h003C;
  localparam logic [15:0] A_LCLK_SEC_LO = 16'h0040;
  localparam logic [15:0] A_LCLK_SEC_HI = 16'h0044;
  localparam logic [15:0] A_LCLK_NS = 16'h0048;
  localparam logic [15:0] A_IRQ_STATUS = 16'h0070;
  localparam logic [15:0] A_IRQ_ENABLE = 16'h0074;
  localparam logic [15:0] A_PORT_UP = 16'h0080;
  localparam logic [15:0] A_AS_CAPABLE = 16'h0084;
  localparam logic [15:0] A_ROLE = 16'h0088;
  localparam logic [15:0] A_LAST_DISCARD = 16'h0098;
  localparam logic [15:0] A_CNT_CTRL = 16'h009C;
  localparam logic [15:0] A_WINDOW = 16'h0400;
  localparam logic [15:0] A_UNIT_WINDOW = 16'h3400;
  localparam logic [15:0] A_COUNTER = 16'h1000;
  localparam logic [15:0] A_COUNTER_CLR = 16'h2000;

  localparam int IRQ_BIT_AS_CAPABLE = 1;
  localparam int IRQ_BIT_ROLE = 2;
  localparam int IRQ_BIT_NEIGHBOR = 10;
  localparam int IRQ_BIT_GM_CHANGE = 11;
  // Counters 0 to 252 are mapped: per port, one-step fallback and block counters
  localparam int NUM_COUNTERS = 253;

  typedef enum int {
    RO,
    RW,
    WO,
    W1C
  } access_e;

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

  // Resets
  // Every reset starts high and falls at 1 ns, so an asynchronous reset sees
  // its edge even from a random initial state
  logic rst_n = 1'b1;
  logic [NG-1:0] gmii_rx_rst_n = '1;
  logic [NG-1:0] gmii_tx_rst_n = '1;
  logic [NX-1:0] xgmii_rx_rst_n = '1;
  logic [NX-1:0] xgmii_tx_rst_n = '1;

  // DUT pins
  logic [NG-1:0][7:0] gmii_rxd;
  logic [NG-1:0] gmii_rx_dv;
  logic [NG-1:0] gmii_rx_er;
  logic [NG-1:0][7:0] gmii_txd_in;
  logic [NG-1:0] gmii_tx_en_in;
  logic [NG-1:0] gmii_tx_er_in;
  logic [NG-1:0][7:0] gmii_txd_out;
  logic [NG-1:0] gmii_tx_en_out;
  logic [NG-1:0] gmii_tx_er_out;
  logic [NX-1:0][63:0] xgmii_rxd;
  logic [NX-1:0][7:0] xgmii_rxc;
  logic [NX-1:0][63:0] xgmii_txd_in;
  logic [NX-1:0][7:0] xgmii_txc_in;
  logic [NX-1:0][63:0] xgmii_txd_out;
  logic [NX-1:0][7:0] xgmii_txc_out;
  logic [NP-1:0] link_up = '0;
  logic [NP-1:0][63:0] m_axis_tdata;
  logic [NP-1:0][7:0] m_axis_tkeep;
  logic [NP-1:0] m_axis_tlast;
  logic [NP-1:0][7:0] m_axis_tuser;
  logic [NP-1:0] m_axis_tvalid;
  logic [NP-1:0] m_axis_tready;
  logic [NP-1:0] cpl_valid;
  logic [NP-1:0][7:0] cpl_tag;
  logic [NP-1:0] cpl_dropped;
  logic [15:0] s_axil_awaddr;
  logic [2:0] s_axil_awprot;
  logic s_axil_awvalid;
  logic s_axil_awready;
  logic [31:0] s_axil_wdata;
  logic [3:0] s_axil_wstrb;
  logic s_axil_wvalid;
  logic s_axil_wready;
  logic [1:0] s_axil_bresp;
  logic s_axil_bvalid;
  logic s_axil_bready;
  logic [15:0] s_axil_araddr;
  logic [2:0] s_axil_arprot;
  logic s_axil_arvalid;
  logic s_axil_arready;
  logic [31:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;
  logic s_axil_rvalid;
  logic s_axil_rready;
  logic [3:0] event_in = '0;
  logic [ND-1:0] pps_out;
  logic [ND-1:0][1:0] trigger_out;
  logic [47:0] time_seconds;
  logic [29:0] time_nanoseconds;
  logic time_valid;
  logic irq;

  wc_gptp #(
      .CFG(CFG)
  ) u_dut (
      `WC_GPTP_PORTS(clk)
  );

  wc_axil_master u_axil (
      .clk(clk),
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

  // Ports whose shim may insert one-step corrections
  bit shim_edits[NP];

  // Frame sources and monitors, indexed by port number
  logic [7:0] rx_frame[NP][FRAME_MAX];
  int rx_length[NP];
  int rx_error_at[NP];
  int rx_lane[NP];
  int rx_request[NP];
  int rx_served[NP];
  realtime rx_sfd[NP];

  logic [7:0] tx_frame[NP][FRAME_MAX];
  int tx_length[NP];
  int tx_error_at[NP];
  int tx_lane[NP];
  int tx_lane_force[NP];
  int tx_request[NP];
  int tx_served[NP];
  realtime tx_sfd[NP];

  logic [7:0] mon_frame[NP][FRAME_MAX];
  int mon_frames[NP];
  int mon_length[NP];
  int mon_marked[NP];
  int mon_wire_bytes[NP];
  bit mon_marked_to_end[NP];
  realtime mon_sfd[NP];
  realtime mon_end[NP];

  for (genvar p = 0; p < NG; p++) begin : g_gmii
    sys_gmii_src #(
        .FRAME_MAX(FRAME_MAX)
    ) u_rx (
        .clk(gmii_rx_clk[p]),
        .request(rx_request[p]),
        .served(rx_served[p]),
        .frame(rx_frame[p]),
        .length(rx_length[p]),
        .error_at(rx_error_at[p]),
        .d(gmii_rxd[p]),
        .en(gmii_rx_dv[p]),
        .er(gmii_rx_er[p]),
        .sfd_time(rx_sfd[p])
    );

    sys_gmii_src #(
        .FRAME_MAX(FRAME_MAX)
    ) u_tx (
        .clk(gmii_tx_clk[p]),
        .request(tx_request[p]),
        .served(tx_served[p]),
        .frame(tx_frame[p]),
        .length(tx_length[p]),
        .error_at(tx_error_at[p]),
        .d(gmii_txd_in[p]),
        .en(gmii_tx_en_in[p]),
        .er(gmii_tx_er_in[p]),
        .sfd_time(tx_sfd[p])
    );

    sys_gmii_mon #(
        .FRAME_MAX(FRAME_MAX)
    ) u_mon (
        .clk(gmii_tx_clk[p]),
        .d(gmii_txd_out[p]),
        .en(gmii_tx_en_out[p]),
        .er(gmii_tx_er_out[p]),
        .frames(mon_frames[p]),
        .frame(mon_frame[p]),
        .length(mon_length[p]),
        .marked(mon_marked[p]),
        .wire_bytes(mon_wire_bytes[p]),
        .marked_to_end(mon_marked_to_end[p]),
        .sfd_time(mon_sfd[p]),
        .end_time(mon_end[p])
    );

    // The shim never alters data or enable, except in one-step Syncs; only tx_er may be raised
    always @(posedge gmii_tx_clk[p]) begin
      if (gmii_tx_en_out[p] !== gmii_tx_en_in[p] ||
          (!shim_edits[p] && gmii_txd_out[p] !== gmii_txd_in[p]))
        $error("port %0d: GMII shim changed data or enable", p);
      if (gmii_tx_er_in[p] && !gmii_tx_er_out[p]) $error("port %0d: GMII shim dropped tx_er", p);
      if (gmii_tx_er_out[p] && !gmii_tx_er_in[p] && !gmii_tx_en_in[p])
        $error("port %0d: tx_er raised outside a frame", p);
    end
  end

  for (genvar x = 0; x < NX; x++) begin : g_xgmii
    localparam int P = NG + x;

    sys_xgmii_src #(
        .FRAME_MAX(FRAME_MAX)
    ) u_rx (
        .clk(xgmii_rx_clk[x]),
        .request(rx_request[P]),
        .served(rx_served[P]),
        .frame(rx_frame[P]),
        .length(rx_length[P]),
        .error_at(rx_error_at[P]),
        .start_lane(rx_lane[P]),
        .d(xgmii_rxd[x]),
        .c(xgmii_rxc[x]),
        .sfd_time(rx_sfd[P])
    );

    sys_xgmii_src #(
        .FRAME_MAX(FRAME_MAX)
    ) u_tx (
        .clk(xgmii_tx_clk[x]),
        .request(tx_request[P]),
        .served(tx_served[P]),
        .frame(tx_frame[P]),
        .length(tx_length[P]),
        .error_at(tx_error_at[P]),
        .start_lane(tx_lane[P]),
        .d(xgmii_txd_in[x]),
        .c(xgmii_txc_in[x]),
        .sfd_time(tx_sfd[P])
    );

    sys_xgmii_mon #(
        .FRAME_MAX(FRAME_MAX)
    ) u_mon (
        .clk(xgmii_tx_clk[x]),
        .d(xgmii_txd_out[x]),
        .c(xgmii_txc_out[x]),
        .frames(mon_frames[P]),
        .frame(mon_frame[P]),
        .length(mon_length[P]),
        .marked(mon_marked[P]),
        .wire_bytes(mon_wire_bytes[P]),
        .marked_to_end(mon_marked_to_end[P]),
        .sfd_time(mon_sfd[P]),
        .end_time(mon_end[P])
    );

    // Control lanes pass unchanged; a data lane is passed or replaced by /E/
    always @(posedge xgmii_tx_clk[x]) begin
      for (int lane = 0; lane < 8; lane++) begin
        if (xgmii_txc_in[x][lane]) begin
          if (!xgmii_txc_out[x][lane] || xgmii_txd_out[x][8*lane+:8] !== xgmii_txd_in[x][8*lane+:8])
            $error("port %0d: XGMII shim changed control lane %0d", P, lane);
        end else if (xgmii_txc_out[x][lane] !== 1'b0 ||
                     (!shim_edits[P] && xgmii_txd_out[x][8*lane+:8] !== xgmii_txd_in[x][8*lane+:8]))
        begin
          if (!(xgmii_txc_out[x][lane] === 1'b1 && xgmii_txd_out[x][8*lane+:8] == 8'hFE))
            $error("port %0d: XGMII shim changed data lane %0d", P, lane);
        end
      end
    end
  end

  // MAC side of every port
  int sink_ready_pct[NP];
  bit sink_hold[NP];
  bit sink_cpl[NP];
  bit sink_drop[NP];
  bit forward[NP];
  bit mac_hold[NP];
  bit mac_corrupt_length[NP];
  int sink_frames[NP];
  logic [7:0] sink_frame[NP][FRAME_MAX];
  int sink_length[NP];
  logic [7:0] sink_tag[NP];
  int sink_beats[NP];
  int sink_offers[NP];
  bit sink_in_frame[NP];
  logic [7:0] mac_stage[NP][FRAME_MAX];
  localparam int MAC_QUEUE = 8;
  logic [7:0] mac_queue[NP][MAC_QUEUE][FRAME_MAX];
  int mac_queue_length[NP][MAC_QUEUE];
  int mac_in[NP];
  int mac_out[NP];

  for (genvar p = 0; p < NP; p++) begin : g_mac
    sys_axis_sink #(
        .FRAME_MAX(FRAME_MAX)
    ) u_sink (
        .clk(clk),
        .rst_n(rst_n),
        .tdata(m_axis_tdata[p]),
        .tkeep(m_axis_tkeep[p]),
        .tlast(m_axis_tlast[p]),
        .tuser(m_axis_tuser[p]),
        .tvalid(m_axis_tvalid[p]),
        .tready(m_axis_tready[p]),
        .cpl_valid(cpl_valid[p]),
        .cpl_tag(cpl_tag[p]),
        .cpl_dropped(cpl_dropped[p]),
        .ready_pct(sink_ready_pct[p]),
        .hold(sink_hold[p]),
        .send_cpl(sink_cpl[p]),
        .drop(sink_drop[p]),
        .check_reset(reset_checks),
        .frames(sink_frames[p]),
        .frame(sink_frame[p]),
        .length(sink_length[p]),
        .tag(sink_tag[p]),
        .beats(sink_beats[p]),
        .offers(sink_offers[p]),
        .in_frame(sink_in_frame[p])
    );

    // Frames taken from the stream go out through the shim in order. Each frame is copied as it
    // is taken, so frames that arrive while the MAC holds or sends an earlier one wait their turn.
    initial begin
      int taken;
      int slot;
      taken = 0;
      mac_in[p] = 0;
      forever begin
        @(posedge clk);
        if (sink_frames[p] == taken) continue;
        taken = sink_frames[p];
        if (!forward[p]) continue;
        slot = mac_in[p] % MAC_QUEUE;
        for (int i = 0; i < FRAME_MAX; i++) mac_queue[p][slot][i] = sink_frame[p][i];
        mac_queue_length[p][slot] = sink_length[p];

        // A MAC fault on request: the next Sync leaves with messageLength 16
        if (mac_corrupt_length[p] && mac_queue[p][slot][14][3:0] == MSG_SYNC) begin
          mac_queue[p][slot][16] = 8'h00;
          mac_queue[p][slot][17] = 8'h10;
          mac_corrupt_length[p] = 1'b0;
        end
        mac_in[p]++;
        if (mac_in[p] - mac_out[p] > MAC_QUEUE) $error("port %0d: MAC queue overflow", p);
      end
    end

    initial begin
      int slot;
      mac_out[p] = 0;
      forever begin
        @(posedge clk);
        if (mac_out[p] == mac_in[p]) continue;
        slot = mac_out[p] % MAC_QUEUE;
        for (int i = 0; i < FRAME_MAX; i++) mac_stage[p][i] = mac_queue[p][slot][i];
        while (mac_hold[p]) @(posedge clk);
        mac_send(p, mac_queue_length[p][slot]);
        mac_out[p]++;
      end
    end
  end

  // Watchdog
  longint unsigned cycles = 0;
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles == WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d core cycles", WATCHDOG_CYCLES);
  end

  // No AXI4-Lite ready or response while the core is in reset or in the
  // first three edges after it. Checks start at the second edge of the first
  // reset, because from a random initial state a flop behind the reset
  // synchronizer only sees the assertion at the first clock edge.
  bit reset_checks = 1'b0;
  int edges_since_reset = 0;
  initial begin
    wait (!rst_n);
    repeat (2) @(posedge clk);
    reset_checks = 1'b1;
  end
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) edges_since_reset <= 0;
    else if (edges_since_reset < 1000) edges_since_reset <= edges_since_reset + 1;
  end
  always @(posedge clk) begin
    if (reset_checks && edges_since_reset < 3 && (s_axil_awready || s_axil_wready || s_axil_arready))
      $error("axil ready high at edge %0d after core reset", edges_since_reset + 1);
    if (reset_checks && edges_since_reset < 3 && (s_axil_bvalid || s_axil_rvalid))
      $error("axil response valid at edge %0d after core reset", edges_since_reset + 1);
  end
  always @(negedge clk) begin
    if (reset_checks && !rst_n && (s_axil_awready || s_axil_wready || s_axil_arready || s_axil_bvalid ||
                   s_axil_rvalid))
      $error("axil handshake signal high while rst_n is low");
  end

  // Check bookkeeping
  int checks = 0;
  int errors = 0;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("%s", what);
    end
  endtask

  // Frame building
  logic [7:0] stage[FRAME_MAX];
  int stage_length;

  function automatic logic [31:0] crc32(input logic [7:0] bytes[FRAME_MAX], input int length);
    logic [31:0] crc = 32'hFFFF_FFFF;
    for (int i = 0; i < length; i++) begin
      crc = crc ^ {24'd0, bytes[i]};
      for (int b = 0; b < 8; b++) crc = crc[0] ? (crc >> 1) ^ 32'hEDB8_8320 : crc >> 1;
    end
    return ~crc;
  endfunction

  function automatic void put16(input int at, input logic [15:0] value);
    stage[at]   = value[15:8];
    stage[at+1] = value[7:0];
  endfunction

  function automatic void put32(input int at, input logic [31:0] value);
    for (int i = 0; i < 4; i++) stage[at+i] = value[31-8*i-:8];
  endfunction

  function automatic void put64(input int at, input logic [63:0] value);
    for (int i = 0; i < 8; i++) stage[at+i] = value[63-8*i-:8];
  endfunction

  function automatic void put48(input int at, input logic [47:0] value);
    for (int i = 0; i < 6; i++) stage[at+i] = value[47-8*i-:8];
  endfunction

  localparam logic [63:0] PEER_CLOCK_ID = 64'h0A1B_2C3D_4E5F_0000;
  localparam logic [63:0] OWN_CLOCK_ID = 64'h0011_22FF_FE33_4455;
  localparam logic [47:0] OWN_MAC_BASE = 48'h0200_5E10_0000;

  // A PTP message from the peer on port p, padded to 60 bytes before the FCS
  function automatic void build_ptp(input int p, input logic [3:0] msg_type, input logic [3:0] sdo,
                                    input logic [7:0] domain_number, input int message_length,
                                    input logic [15:0] sequence_id, input logic [15:0] flags,
                                    input int pad_to);
    for (int i = 0; i < FRAME_MAX; i++) stage[i] = 8'h00;
    put48(0, GPTP_DA);
    put48(6, 48'h0200_0000_0100 + 48'(p));
    put16(12, GPTP_ETHERTYPE);
    stage[14] = {sdo, msg_type};
    stage[15] = 8'h12;
    put16(16, 16'(message_length));
    stage[18] = domain_number;
    put16(20, flags);
    put64(34, PEER_CLOCK_ID + 64'(p));
    put16(42, 16'd1);
    put16(44, sequence_id);
    stage[46] = (msg_type == 4'h0) ? 8'h00 : (msg_type == 4'h8) ? 8'h02 : 8'h05;
    stage[47] = 8'h7F;
    stage_length = 14 + message_length;
    if (stage_length < pad_to) stage_length = pad_to;
  endfunction

  function automatic void build_other(input int p, input int length);
    for (int i = 0; i < FRAME_MAX; i++) stage[i] = 8'($urandom);
    put48(0, 48'h0200_0000_0200 + 48'(p));
    put48(6, 48'h0200_0000_0300 + 48'(p));
    put16(12, 16'h0800);
    stage_length = length;
  endfunction

  // Queue the staged frame on the receive side of port p with its FCS
  task automatic rx_send(input int p, input bit bad_fcs, input int error_at, input bit wait_done);
    logic [31:0] fcs;
    logic [7:0] bytes[FRAME_MAX];
    int length;
    bytes = stage;
    length = stage_length;
    fcs = crc32(bytes, length);
    if (bad_fcs) fcs = ~fcs;
    while (rx_served[p] != rx_request[p]) @(rx_served[p]);
    for (int i = 0; i < length; i++) rx_frame[p][i] = bytes[i];
    for (int i = 0; i < 4; i++) rx_frame[p][length+i] = fcs[8*i+:8];
    rx_length[p] = length + 4;
    rx_error_at[p] = error_at;
    rx_lane[p] = ($urandom_range(1, 0) == 1) ? 4 : 0;
    rx_request[p] = rx_request[p] + 1;
    if (wait_done) wait (rx_served[p] == rx_request[p]);
  endtask

  // MAC transmit through the shim of port p, serialized per port
  task automatic tx_send(input int p, input int error_at, input bit wait_done);
    logic [31:0] fcs;
    logic [7:0] bytes[FRAME_MAX];
    int length;
    bytes = stage;
    length = stage_length;
    fcs = crc32(bytes, length);
    while (tx_served[p] != tx_request[p]) @(tx_served[p]);
    for (int i = 0; i < length; i++) tx_frame[p][i] = bytes[i];
    for (int i = 0; i < 4; i++) tx_frame[p][length+i] = fcs[8*i+:8];
    tx_length[p] = length + 4;
    tx_error_at[p] = error_at;
    tx_lane[p] = ($urandom_range(1, 0) == 1) ? 4 : 0;
    if (tx_lane_force[p] >= 0) tx_lane[p] = tx_lane_force[p];
    tx_request[p] = tx_request[p] + 1;
    if (wait_done) wait (tx_served[p] == tx_request[p]);
  endtask

  task automatic mac_send(input int p, input int length);
    for (int i = 0; i < length; i++) stage[i] = mac_stage[p][i];
    stage_length = length;
    tx_send(p, -1, 1'b0);
  endtask

  // Register access helpers
  task automatic reg_write(input logic [15:0] addr, input logic [31:0] data,
                           input logic [1:0] expect_resp = OKAY);
    logic [1:0] resp;
    u_axil.write(addr, data, 4'hF, resp);
    check(resp === expect_resp, $sformatf(
          "write 0x%04h = 0x%08h: resp %b, expected %b", addr, data, resp, expect_resp));
  endtask

  task automatic reg_read(input logic [15:0] addr, output logic [31:0] data,
                          input logic [1:0] expect_resp = OKAY);
    logic [1:0] resp;
    u_axil.read(addr, data, resp);
    check(resp === expect_resp, $sformatf(
          "read 0x%04h: resp %b, expected %b", addr, resp, expect_resp));
  endtask

  task automatic reg_expect(input logic [15:0] addr, input logic [31:0] expected,
                            input string name);
    logic [31:0] data;
    reg_read(addr, data);
    check(data === expected, $sformatf(
          "%s (0x%04h) read 0x%08h, expected 0x%08h", name, addr, data, expected));
  endtask

  function automatic logic [15:0] counter_index(input int p, input int kind, input int slot);
    return 16'(24 * p + 8 * kind + slot);
  endfunction

  task automatic counter_read(input int index, output logic [31:0] value);
    reg_read(A_COUNTER + 16'(4 * index), value);
  endtask

  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_counters_idle();
    logic [31:0] value;
    int polls = 0;
    do begin
      reg_read(A_CNT_CTRL, value);
      polls++;
    end while (value[1] && polls < 200);
    check(!value[1], "CNT_CTRL.BUSY did not clear");
  endtask

  // Resets
  task automatic release_port_resets();
    gmii_rx_rst_n  = '1;
    gmii_tx_rst_n  = '1;
    xgmii_rx_rst_n = '1;
    xgmii_tx_rst_n = '1;
  endtask

  task automatic core_reset(input int low_cycles);
    @(posedge clk);
    #0.3 rst_n = 1'b0;
    wait_cycles(low_cycles);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  `include "sys_tests.svh"
  `include "sys_tests_flow.svh"
  `include "sys_tests_relay.svh"
  `include "sys_tests_bmca.svh"
  `include "sys_tests_stress_path.svh"
  `include "sys_tests_stress_relay.svh"
  `include "sys_tests_stress_onestep.svh"
  `include "sys_tests_followup.svh"
  `include "sys_tests_late_cpl.svh"

  initial begin
    string test;
    for (int p = 0; p < NP; p++) begin
      rx_request[p] = 0;
      tx_request[p] = 0;
      rx_length[p] = 0;
      tx_length[p] = 0;
      rx_error_at[p] = -1;
      tx_error_at[p] = -1;
      rx_lane[p] = 0;
      tx_lane[p] = 0;
      sink_ready_pct[p] = 100;
      sink_hold[p] = 1'b0;
      sink_cpl[p] = 1'b1;
      sink_drop[p] = 1'b0;
      forward[p] = 1'b1;
      mac_hold[p] = 1'b0;
      mac_corrupt_length[p] = 1'b0;
      shim_edits[p] = 1'b0;
      tx_lane_force[p] = -1;
    end
    if (!$value$plusargs("TEST=%s", test)) test = "regs";
    $display("tb_system: test %s", test);

    #1;
    rst_n = 1'b0;
    gmii_rx_rst_n = '0;
    gmii_tx_rst_n = '0;
    xgmii_rx_rst_n = '0;
    xgmii_tx_rst_n = '0;
    #20;
    release_port_resets();
    #30;
    @(negedge clk);
    rst_n = 1'b1;

    // Every test runs in a fork of its own and is called from one place only,
    // so the Verilator build compiles each test as a separate coroutine. One
    // coroutine holding all of them took the C++ compiler far too long.
    case (test)
      "regs":
      fork
        test_regs();
      join
      "axil":
      fork
        test_axil();
      join
      "lclk":
      fork
        test_lclk();
      join
      "counters":
      fork
        test_counters();
      join
      "reset_core":
      fork
        test_reset_core();
      join
      "reset_gmii_rx", "reset_gmii_tx", "reset_xgmii_rx", "reset_xgmii_tx":
      fork
        test_reset_port(port_reset_kind(test));
      join
      "link":
      fork
        test_link();
      join
      "roles":
      fork
        test_roles();
      join
      "discards":
      fork
        test_discards();
      join
      "pdelay_faults":
      fork
        test_pdelay_faults();
      join
      "bmca":
      fork
        test_bmca_flow();
      join
      "bmca_burst":
      fork
        test_bmca_burst();
      join
      "onestep":
      fork
        test_onestep_flow();
      join
      "onestep_mismatch":
      fork
        test_onestep_mismatch();
      join
      "windows":
      fork
        test_windows();
      join
      "relay_next":
      fork
        test_relay_next();
      join
      "relay_close":
      fork
        test_relay_close();
      join
      "relay_timeout":
      fork
        test_relay_timeout();
      join
      "relay_stress":
      fork
        test_relay_stress();
      join
      "gm_change":
      fork
        test_gm_change();
      join
      "path_wait":
      fork
        test_path_wait();
      join
      "path_stress":
      fork
        test_path_stress();
      join
      "fallback_clear":
      fork
        test_fallback_clear();
      join
      "trigger_write":
      fork
        test_trigger_write();
      join
      "onestep_roles":
      fork
        test_onestep_roles();
      join
      "fup_stall":
      fork
        test_fup_stall();
      join
      "relay_late":
      fork
        test_relay_late(1'b0);
      join
      "relay_late_replace":
      fork
        test_relay_late(1'b1);
      join
      "relay_tlv":
      fork
        test_relay_tlv();
      join
      "late_cpl_fup":
      fork
        test_late_cpl_fup();
      join
      "late_cpl_domains":
      fork
        test_late_cpl_domains();
      join
      "late_cpl_random":
      fork
        test_late_cpl_random();
      join
      default: check(1'b0, $sformatf("unknown test %s", test));
    endcase

    check(u_axil.timeouts == 0, $sformatf("%0d AXI4-Lite accesses timed out", u_axil.timeouts));
    if (checks == 0) check(1'b0, "no check ran");
    $display("tb_system: %0d checks, %0d errors", checks, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
