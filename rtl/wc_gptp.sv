// Whitecap-gPTP top level. It places a receive snoop and a transmit shim on
// every port and connects the core units by name. The core reset is
// synchronized here once for every core unit, while each port half
// synchronizes its own reset inside wc_port_rx and wc_port_tx.
module wc_gptp
  import wc_pkg::*;
#(
    parameter wc_cfg_t CFG = WC_CFG_PRODUCT,
    localparam int unsigned NP = CFG.num_ports,
    localparam int unsigned ND = CFG.num_domains,
    localparam int unsigned NX = $countones(CFG.xgmii_ports),
    localparam int unsigned NG = NP - NX,
    localparam int unsigned NUM_EVENT_PINS = 4
) (
    input logic clk,
    input logic rst_n,

    // GMII ports 0 to NG-1
    input logic [NG-1:0] gmii_rx_clk,
    input logic [NG-1:0] gmii_rx_rst_n,
    input logic [NG-1:0][7:0] gmii_rxd,
    input logic [NG-1:0] gmii_rx_dv,
    input logic [NG-1:0] gmii_rx_er,
    input logic [NG-1:0] gmii_tx_clk,
    input logic [NG-1:0] gmii_tx_rst_n,
    input logic [NG-1:0][7:0] gmii_txd_in,
    input logic [NG-1:0] gmii_tx_en_in,
    input logic [NG-1:0] gmii_tx_er_in,
    output logic [NG-1:0][7:0] gmii_txd_out,
    output logic [NG-1:0] gmii_tx_en_out,
    output logic [NG-1:0] gmii_tx_er_out,

    // XGMII ports NG to NP-1
    input logic [NX-1:0] xgmii_rx_clk,
    input logic [NX-1:0] xgmii_rx_rst_n,
    input logic [NX-1:0][63:0] xgmii_rxd,
    input logic [NX-1:0][7:0] xgmii_rxc,
    input logic [NX-1:0] xgmii_tx_clk,
    input logic [NX-1:0] xgmii_tx_rst_n,
    input logic [NX-1:0][63:0] xgmii_txd_in,
    input logic [NX-1:0][7:0] xgmii_txc_in,
    output logic [NX-1:0][63:0] xgmii_txd_out,
    output logic [NX-1:0][7:0] xgmii_txc_out,

    // Every port
    input logic [NP-1:0] link_up,
    output logic [NP-1:0][63:0] m_axis_tdata,
    output logic [NP-1:0][7:0] m_axis_tkeep,
    output logic [NP-1:0] m_axis_tlast,
    output logic [NP-1:0][7:0] m_axis_tuser,
    output logic [NP-1:0] m_axis_tvalid,
    input logic [NP-1:0] m_axis_tready,
    input logic [NP-1:0] cpl_valid,
    input logic [NP-1:0][7:0] cpl_tag,
    input logic [NP-1:0] cpl_dropped,

    // Configuration
    input  logic [15:0] s_axil_awaddr,
    input  logic [ 2:0] s_axil_awprot,
    input  logic        s_axil_awvalid,
    output logic        s_axil_awready,
    input  logic [31:0] s_axil_wdata,
    input  logic [ 3:0] s_axil_wstrb,
    input  logic        s_axil_wvalid,
    output logic        s_axil_wready,
    output logic [ 1:0] s_axil_bresp,
    output logic        s_axil_bvalid,
    input  logic        s_axil_bready,
    input  logic [15:0] s_axil_araddr,
    input  logic [ 2:0] s_axil_arprot,
    input  logic        s_axil_arvalid,
    output logic        s_axil_arready,
    output logic [31:0] s_axil_rdata,
    output logic [ 1:0] s_axil_rresp,
    output logic        s_axil_rvalid,
    input  logic        s_axil_rready,

    // Pins and time bus
    input  logic [NUM_EVENT_PINS-1:0]      event_in,
    output logic [            ND-1:0]      pps_out,
    output logic [            ND-1:0][1:0] trigger_out,
    output logic [              47:0]      time_seconds,
    output logic [              29:0]      time_nanoseconds,
    output logic                           time_valid,

    output logic irq
);

  // Core reset
  logic core_rst_n;

  wc_rst_sync u_core_rst_sync (
      .clk   (clk),
      .arst_n(rst_n),
      .rst_n (core_rst_n)
  );

  // Shared state
  wc_regs_t regs;
  wc_time_t now;
  logic [COUNT_W-1:0] count;
  logic [COUNT_W-1:0] count_gray;
  logic lclk_load_valid;
  wc_time_t lclk_load_time;
  wc_role_vec_t port_role;
  logic gm_change[ND];
  logic sync_timeout[ND];
  logic gm_self[ND];
  logic as_capable[NP];
  logic port_up[NP];

  // Packed copies for the units that take per-port vectors
  logic [ND-1:0] gm_change_vec;
  logic [ND-1:0] sync_timeout_vec;
  logic [ND-1:0] gm_self_vec;
  logic [NP-1:0] as_capable_vec;
  logic [NP-1:0] port_up_vec;

  always_comb begin
    for (int d = 0; d < ND; d++) begin
      gm_change_vec[d] = gm_change[d];
      sync_timeout[d]  = sync_timeout_vec[d];
      gm_self_vec[d]   = gm_self[d];
    end
    for (int p = 0; p < NP; p++) as_capable_vec[p] = as_capable[p];
  end

  // LocalClock
  wc_lclk #(
      .CFG(CFG)
  ) u_lclk (
      .clk       (clk),
      .rst_n     (core_rst_n),
      .regs      (regs),
      .load_valid(lclk_load_valid),
      .load_time (lclk_load_time),
      .now       (now),
      .count     (count),
      .count_gray(count_gray)
  );

  // Port halves
  logic rx_word_valid[NP];
  wc_rx_word_t rx_word[NP];
  logic rx_word_ready[NP];
  logic rx_up[NP];
  logic tx_up[NP];
  logic stamp_valid[NP];
  wc_tx_stamp_t stamp[NP];
  logic stamp_ready[NP];
  logic slot_valid[NP];
  wc_onestep_slot_t slot[NP];
  logic slot_ready[NP];
  logic slot_busy[NP];
  logic slot_clear[NP];
  logic fallback_pulse[NP];

  // Port data in the common 64-bit form; GMII uses byte 0
  logic port_rx_clk[NP];
  logic port_rx_rst_n[NP];
  logic [63:0] port_rxd[NP];
  logic [7:0] port_rxc[NP];
  logic port_rx_dv[NP];
  logic port_rx_er[NP];
  logic port_tx_clk[NP];
  logic port_tx_rst_n[NP];
  logic [63:0] port_txd_in[NP];
  logic [7:0] port_txc_in[NP];
  logic port_tx_en_in[NP];
  logic port_tx_er_in[NP];
  logic [63:0] port_txd_out[NP];
  logic [7:0] port_txc_out[NP];
  logic port_tx_en_out[NP];
  logic port_tx_er_out[NP];

  for (genvar p = 0; p < NG; p++) begin : g_gmii_map
    assign port_rx_clk[p] = gmii_rx_clk[p];
    assign port_rx_rst_n[p] = gmii_rx_rst_n[p];
    assign port_rxd[p] = {56'b0, gmii_rxd[p]};
    assign port_rxc[p] = '0;
    assign port_rx_dv[p] = gmii_rx_dv[p];
    assign port_rx_er[p] = gmii_rx_er[p];
    assign port_tx_clk[p] = gmii_tx_clk[p];
    assign port_tx_rst_n[p] = gmii_tx_rst_n[p];
    assign port_txd_in[p] = {56'b0, gmii_txd_in[p]};
    assign port_txc_in[p] = '0;
    assign port_tx_en_in[p] = gmii_tx_en_in[p];
    assign port_tx_er_in[p] = gmii_tx_er_in[p];
    assign gmii_txd_out[p] = port_txd_out[p][7:0];
    assign gmii_tx_en_out[p] = port_tx_en_out[p];
    assign gmii_tx_er_out[p] = port_tx_er_out[p];
  end

  for (genvar x = 0; x < NX; x++) begin : g_xgmii_map
    assign port_rx_clk[NG+x] = xgmii_rx_clk[x];
    assign port_rx_rst_n[NG+x] = xgmii_rx_rst_n[x];
    assign port_rxd[NG+x] = xgmii_rxd[x];
    assign port_rxc[NG+x] = xgmii_rxc[x];
    assign port_rx_dv[NG+x] = 1'b0;
    assign port_rx_er[NG+x] = 1'b0;
    assign port_tx_clk[NG+x] = xgmii_tx_clk[x];
    assign port_tx_rst_n[NG+x] = xgmii_tx_rst_n[x];
    assign port_txd_in[NG+x] = xgmii_txd_in[x];
    assign port_txc_in[NG+x] = xgmii_txc_in[x];
    assign port_tx_en_in[NG+x] = 1'b0;
    assign port_tx_er_in[NG+x] = 1'b0;
    assign xgmii_txd_out[x] = port_txd_out[NG+x];
    assign xgmii_txc_out[x] = port_txc_out[NG+x];
  end

  for (genvar p = 0; p < NP; p++) begin : g_port
    localparam bit IS_XGMII = p >= NG;

    wc_port_rx #(
        .CFG  (CFG),
        .XGMII(IS_XGMII)
    ) u_rx (
        .rx_clk    (port_rx_clk[p]),
        .rx_rst_n  (port_rx_rst_n[p]),
        .rxd       (port_rxd[p]),
        .rxc       (port_rxc[p]),
        .rx_dv     (port_rx_dv[p]),
        .rx_er     (port_rx_er[p]),
        .count_gray(count_gray),
        .clk       (clk),
        .rst_n     (core_rst_n),
        .word_valid(rx_word_valid[p]),
        .word      (rx_word[p]),
        .word_ready(rx_word_ready[p]),
        .rx_up     (rx_up[p])
    );

    wc_port_tx #(
        .CFG  (CFG),
        .XGMII(IS_XGMII)
    ) u_tx (
        .tx_clk              (port_tx_clk[p]),
        .tx_rst_n            (port_tx_rst_n[p]),
        .txd_in              (port_txd_in[p]),
        .txc_in              (port_txc_in[p]),
        .tx_en_in            (port_tx_en_in[p]),
        .tx_er_in            (port_tx_er_in[p]),
        .txd_out             (port_txd_out[p]),
        .txc_out             (port_txc_out[p]),
        .tx_en_out           (port_tx_en_out[p]),
        .tx_er_out           (port_tx_er_out[p]),
        .count_gray          (count_gray),
        .clk                 (clk),
        .rst_n               (core_rst_n),
        .stamp_valid         (stamp_valid[p]),
        .stamp               (stamp[p]),
        .stamp_ready         (stamp_ready[p]),
        .slot_valid          (slot_valid[p]),
        .slot                (slot[p]),
        .slot_ready          (slot_ready[p]),
        .slot_clear          (slot_clear[p]),
        .slot_busy           (slot_busy[p]),
        .tx_up               (tx_up[p]),
        .fallback_count_pulse(fallback_pulse[p])
    );
  end

  // Port state: synchronized link, enable, and both halves out of reset
  logic [NP-1:0] link_up_vec;
  logic [NP-1:0] link_up_sync;

  always_comb begin
    for (int p = 0; p < NP; p++) link_up_vec[p] = link_up[p];
  end

  wc_sync2 #(
      .WIDTH(NP)
  ) u_link_sync (
      .clk  (clk),
      .rst_n(core_rst_n),
      .d    (link_up_vec),
      .q    (link_up_sync)
  );

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) port_up_vec <= '0;
    else begin
      for (int p = 0; p < NP; p++)
      port_up_vec[p] <= link_up_sync[p] && regs.port_enable[p] && rx_up[p] && tx_up[p];
    end
  end

  always_comb begin
    for (int p = 0; p < NP; p++) port_up[p] = port_up_vec[p];
  end

  // Arithmetic unit
  logic [NUM_ALU_CLIENTS-1:0] alu_req_valid;
  wc_alu_req_t [NUM_ALU_CLIENTS-1:0] alu_req;
  logic [NUM_ALU_CLIENTS-1:0] alu_req_ready;
  logic [NUM_ALU_CLIENTS-1:0] alu_rsp_valid;
  wc_alu_rsp_t [NUM_ALU_CLIENTS-1:0] alu_rsp;

  wc_alu #(
      .CFG(CFG)
  ) u_alu (
      .clk      (clk),
      .rst_n    (core_rst_n),
      .regs     (regs),
      .now      (now),
      .count    (count),
      .req_valid(alu_req_valid),
      .req      (alu_req),
      .req_ready(alu_req_ready),
      .rsp_valid(alu_rsp_valid),
      .rsp      (alu_rsp)
  );

  // Counter events and interrupt causes, indexed by wc_evt_src_e
  logic cnt_valid[NUM_CNT_SRC];
  wc_cnt_evt_t cnt[NUM_CNT_SRC];
  logic cnt_ready[NUM_CNT_SRC];
  logic [NUM_IRQ-1:0] irq_set[NUM_IRQ_SRC];

  // Receive dispatch
  wc_rx_msg_t rx_msg;
  logic sync_rx_valid;
  logic sync_rx_ready;
  logic pdelay_rx_valid;
  logic pdelay_rx_ready;
  logic pdelay_rx_hold;
  logic bmca_rx_valid;
  logic bmca_rx_ready;
  logic pt_valid;
  wc_pt_entry_t pt;

  wc_rx_dispatch #(
      .CFG(CFG)
  ) u_rx_dispatch (
      .clk         (clk),
      .rst_n       (core_rst_n),
      .regs        (regs),
      .port_up     (port_up),
      .in_valid    (rx_word_valid),
      .in_word     (rx_word),
      .in_ready    (rx_word_ready),
      .msg         (rx_msg),
      .sync_valid  (sync_rx_valid),
      .sync_ready  (sync_rx_ready),
      .pdelay_valid(pdelay_rx_valid),
      .pdelay_ready(pdelay_rx_ready),
      .pdelay_hold (pdelay_rx_hold),
      .bmca_valid  (bmca_rx_valid),
      .bmca_ready  (bmca_rx_ready),
      .pt_valid    (pt_valid),
      .pt          (pt),
      .cnt_valid   (cnt_valid[EVT_SRC_DISPATCH]),
      .cnt         (cnt[EVT_SRC_DISPATCH]),
      .cnt_ready   (cnt_ready[EVT_SRC_DISPATCH]),
      .irq_set     (irq_set[EVT_SRC_DISPATCH])
  );

  // Timers from wc_msg
  logic tmr_valid;
  wc_tmr_evt_t tmr;
  logic sync_tmr_set_valid;
  wc_tmr_evt_t sync_tmr_set;
  logic sync_tmr_set_ready;

  // Transmit requests and reports
  logic sync_tx_valid;
  wc_tx_req_t sync_tx;
  logic sync_tx_ready;
  logic sync_tx_retry;
  logic sync_replace_valid;
  logic [NP-1:0] sync_replace_ports;
  logic [NP-1:0][ND-1:0][1:0] fup_owed;
  logic pdelay_tx_valid;
  wc_tx_req_t pdelay_tx;
  logic pdelay_tx_ready;
  wc_tx_rpt_t tx_rpt;
  logic sync_rpt_valid;
  logic sync_rpt_ready;
  logic pdelay_rpt_valid;
  logic pdelay_rpt_ready;
  logic bmca_rpt_valid;

  // Peer-delay lookups by the relay
  logic lookup_valid;
  wc_pd_lookup_req_t lookup;
  logic lookup_ready;
  logic lookup_rsp_valid;
  wc_pd_lookup_rsp_t lookup_rsp;

  // Peer delay
  wc_pdelay #(
      .CFG(CFG)
  ) u_pdelay (
      .clk             (clk),
      .rst_n           (core_rst_n),
      .regs            (regs),
      .port_up         (port_up),
      .rx_valid        (pdelay_rx_valid),
      .rx              (rx_msg),
      .rx_ready        (pdelay_rx_ready),
      .rx_hold         (pdelay_rx_hold),
      .tmr_valid       (tmr_valid),
      .tmr             (tmr),
      .tx_valid        (pdelay_tx_valid),
      .tx              (pdelay_tx),
      .tx_ready        (pdelay_tx_ready),
      .rpt_valid       (pdelay_rpt_valid),
      .rpt             (tx_rpt),
      .rpt_ready       (pdelay_rpt_ready),
      .alu_req_valid   (alu_req_valid[ALU_CLIENT_PDELAY]),
      .alu_req         (alu_req[ALU_CLIENT_PDELAY]),
      .alu_req_ready   (alu_req_ready[ALU_CLIENT_PDELAY]),
      .alu_rsp_valid   (alu_rsp_valid[ALU_CLIENT_PDELAY]),
      .alu_rsp         (alu_rsp[ALU_CLIENT_PDELAY]),
      .lookup_valid    (lookup_valid),
      .lookup          (lookup),
      .lookup_ready    (lookup_ready),
      .lookup_rsp_valid(lookup_rsp_valid),
      .lookup_rsp      (lookup_rsp),
      .as_capable      (as_capable),
      .cnt_valid       (cnt_valid[EVT_SRC_PDELAY]),
      .cnt             (cnt[EVT_SRC_PDELAY]),
      .cnt_ready       (cnt_ready[EVT_SRC_PDELAY]),
      .irq_set         (irq_set[EVT_SRC_PDELAY])
  );

  // Sync relay
  logic ctx_valid;
  wc_ctx_req_t ctx;
  logic ctx_ready;
  logic ctx_rsp_valid;
  wc_ctx_rsp_t ctx_rsp;
  logic servo_valid;
  wc_servo_sample_t servo;

  // Domain clock anchors, also read by the relay for the Syncs it originates
  wc_vclk_anchor_t anchor[ND];
  logic anchor_valid[ND];
  logic anchor_changed[ND];

  wc_sync #(
      .CFG(CFG)
  ) u_sync (
      .clk             (clk),
      .rst_n           (core_rst_n),
      .regs            (regs),
      .port_up         (port_up_vec),
      .port_role       (port_role),
      .as_capable      (as_capable_vec),
      .rx_valid        (sync_rx_valid),
      .rx              (rx_msg),
      .rx_ready        (sync_rx_ready),
      .tmr_valid       (tmr_valid),
      .tmr             (tmr),
      .tmr_set_valid   (sync_tmr_set_valid),
      .tmr_set         (sync_tmr_set),
      .tmr_set_ready   (sync_tmr_set_ready),
      .tx_valid        (sync_tx_valid),
      .tx              (sync_tx),
      .tx_ready        (sync_tx_ready),
      .tx_retry        (sync_tx_retry),
      .tx_replace_valid(sync_replace_valid),
      .tx_replace_ports(sync_replace_ports),
      .fup_owed        (fup_owed),
      .rpt_valid       (sync_rpt_valid),
      .rpt             (tx_rpt),
      .rpt_ready       (sync_rpt_ready),
      .alu_req_valid   (alu_req_valid[ALU_CLIENT_RELAY]),
      .alu_req         (alu_req[ALU_CLIENT_RELAY]),
      .alu_req_ready   (alu_req_ready[ALU_CLIENT_RELAY]),
      .alu_rsp_valid   (alu_rsp_valid[ALU_CLIENT_RELAY]),
      .alu_rsp         (alu_rsp[ALU_CLIENT_RELAY]),
      .os_alu_req_valid(alu_req_valid[ALU_CLIENT_ONESTEP]),
      .os_alu_req      (alu_req[ALU_CLIENT_ONESTEP]),
      .os_alu_req_ready(alu_req_ready[ALU_CLIENT_ONESTEP]),
      .os_alu_rsp_valid(alu_rsp_valid[ALU_CLIENT_ONESTEP]),
      .os_alu_rsp      (alu_rsp[ALU_CLIENT_ONESTEP]),
      .count           (count),
      .lookup_valid    (lookup_valid),
      .lookup          (lookup),
      .lookup_ready    (lookup_ready),
      .lookup_rsp_valid(lookup_rsp_valid),
      .lookup_rsp      (lookup_rsp),
      .ctx_valid       (ctx_valid),
      .ctx             (ctx),
      .ctx_ready       (ctx_ready),
      .ctx_rsp_valid   (ctx_rsp_valid),
      .ctx_rsp         (ctx_rsp),
      .servo_valid     (servo_valid),
      .servo           (servo),
      .gm_change       (gm_change_vec),
      .sync_timeout    (sync_timeout_vec),
      .gm_self         (gm_self_vec),
      .anchor          (anchor),
      .anchor_valid    (anchor_valid),
      .cnt_valid       (cnt_valid[EVT_SRC_SYNC]),
      .cnt             (cnt[EVT_SRC_SYNC]),
      .cnt_ready       (cnt_ready[EVT_SRC_SYNC]),
      .irq_set         (irq_set[EVT_SRC_SYNC])
  );

  // Frame builder
  logic msg_pdcfg_valid;
  wc_pdcfg_req_t msg_pdcfg;
  logic msg_pdcfg_ready;
  logic msg_pdcfg_rsp_valid;
  wc_pdcfg_rsp_t msg_pdcfg_rsp;
  logic bmca_tx_valid;
  wc_tx_req_t bmca_tx;
  logic bmca_tx_ready;
  logic bmca_tx_retry;
  logic bmca_tx_room[NP];
  logic bmca_tx_hold[ND];
  logic bmca_tmr_set_valid;
  wc_tmr_evt_t bmca_tmr_set;
  logic bmca_tmr_set_ready;
  logic pt_rd_valid;
  logic [DOMAIN_W-1:0] pt_rd_domain;
  logic [7:0] pt_rd_beat;
  logic pt_rd_ready;
  logic [63:0] pt_rd_data;
  logic [7:0] pt_len[ND];
  logic pt_busy[ND];

  // Per-port stream and completion signals as the message engine takes them
  logic [63:0] msg_m_axis_tdata[NP];
  logic [7:0] msg_m_axis_tkeep[NP];
  logic msg_m_axis_tlast[NP];
  logic [7:0] msg_m_axis_tuser[NP];
  logic msg_m_axis_tvalid[NP];
  logic msg_m_axis_tready[NP];
  logic msg_cpl_valid[NP];
  logic [7:0] msg_cpl_tag[NP];
  logic msg_cpl_dropped[NP];

  for (genvar p = 0; p < NP; p++) begin : g_stream_map
    assign m_axis_tdata[p] = msg_m_axis_tdata[p];
    assign m_axis_tkeep[p] = msg_m_axis_tkeep[p];
    assign m_axis_tlast[p] = msg_m_axis_tlast[p];
    assign m_axis_tuser[p] = msg_m_axis_tuser[p];
    assign m_axis_tvalid[p] = msg_m_axis_tvalid[p];
    assign msg_m_axis_tready[p] = m_axis_tready[p];
    assign msg_cpl_valid[p] = cpl_valid[p];
    assign msg_cpl_tag[p] = cpl_tag[p];
    assign msg_cpl_dropped[p] = cpl_dropped[p];
  end

  wc_msg #(
      .CFG(CFG)
  ) u_msg (
      .clk               (clk),
      .rst_n             (core_rst_n),
      .regs              (regs),
      .port_up           (port_up),
      .port_role         (port_role),
      .now               (now),
      .sync_tx_valid     (sync_tx_valid),
      .sync_tx           (sync_tx),
      .sync_tx_ready     (sync_tx_ready),
      .sync_tx_retry     (sync_tx_retry),
      .sync_replace_valid(sync_replace_valid),
      .sync_replace_ports(sync_replace_ports),
      .fup_owed          (fup_owed),
      .pdelay_tx_valid   (pdelay_tx_valid),
      .pdelay_tx         (pdelay_tx),
      .pdelay_tx_ready   (pdelay_tx_ready),
      .bmca_tx_valid     (bmca_tx_valid),
      .bmca_tx           (bmca_tx),
      .bmca_tx_ready     (bmca_tx_ready),
      .bmca_tx_retry     (bmca_tx_retry),
      .bmca_tx_room      (bmca_tx_room),
      .bmca_tx_hold      (bmca_tx_hold),
      .tmr_valid         (tmr_valid),
      .tmr               (tmr),
      .sync_tmr_set_valid(sync_tmr_set_valid),
      .sync_tmr_set      (sync_tmr_set),
      .sync_tmr_set_ready(sync_tmr_set_ready),
      .bmca_tmr_set_valid(bmca_tmr_set_valid),
      .bmca_tmr_set      (bmca_tmr_set),
      .bmca_tmr_set_ready(bmca_tmr_set_ready),
      .ctx_valid         (ctx_valid),
      .ctx               (ctx),
      .ctx_ready         (ctx_ready),
      .ctx_rsp_valid     (ctx_rsp_valid),
      .ctx_rsp           (ctx_rsp),
      .rpt               (tx_rpt),
      .sync_rpt_valid    (sync_rpt_valid),
      .sync_rpt_ready    (sync_rpt_ready),
      .pdelay_rpt_valid  (pdelay_rpt_valid),
      .pdelay_rpt_ready  (pdelay_rpt_ready),
      .bmca_rpt_valid    (bmca_rpt_valid),
      .bmca_rpt_ready    (1'b1),
      .pt_rd_valid       (pt_rd_valid),
      .pt_rd_domain      (pt_rd_domain),
      .pt_rd_beat        (pt_rd_beat),
      .pt_rd_ready       (pt_rd_ready),
      .pt_rd_data        (pt_rd_data),
      .pt_len            (pt_len),
      .pt_busy           (pt_busy),
      .stamp_valid       (stamp_valid),
      .stamp             (stamp),
      .stamp_ready       (stamp_ready),
      .count             (count),
      .slot_valid        (slot_valid),
      .slot              (slot),
      .slot_ready        (slot_ready),
      .slot_busy         (slot_busy),
      .slot_clear        (slot_clear),
      .m_axis_tdata      (msg_m_axis_tdata),
      .m_axis_tkeep      (msg_m_axis_tkeep),
      .m_axis_tlast      (msg_m_axis_tlast),
      .m_axis_tuser      (msg_m_axis_tuser),
      .m_axis_tvalid     (msg_m_axis_tvalid),
      .m_axis_tready     (msg_m_axis_tready),
      .cpl_valid         (msg_cpl_valid),
      .cpl_tag           (msg_cpl_tag),
      .cpl_dropped       (msg_cpl_dropped),
      .pdcfg_valid       (msg_pdcfg_valid),
      .pdcfg             (msg_pdcfg),
      .pdcfg_ready       (msg_pdcfg_ready),
      .pdcfg_rsp_valid   (msg_pdcfg_rsp_valid),
      .pdcfg_rsp         (msg_pdcfg_rsp),
      .cnt_valid         (cnt_valid[EVT_SRC_MSG]),
      .cnt               (cnt[EVT_SRC_MSG]),
      .cnt_ready         (cnt_ready[EVT_SRC_MSG]),
      .irq_set           (irq_set[EVT_SRC_MSG])
  );

  // Port roles
  logic bmca_pdcfg_valid;
  wc_pdcfg_req_t bmca_pdcfg;
  logic bmca_pdcfg_ready;
  logic bmca_pdcfg_rsp_valid;
  wc_pdcfg_rsp_t bmca_pdcfg_rsp;
  wc_bmca #(
      .CFG(CFG)
  ) u_bmca (
      .clk            (clk),
      .rst_n          (core_rst_n),
      .regs           (regs),
      .port_up        (port_up),
      .as_capable     (as_capable),
      .rx_valid       (bmca_rx_valid),
      .rx             (rx_msg),
      .rx_ready       (bmca_rx_ready),
      .pt_valid       (pt_valid),
      .pt             (pt),
      .pdcfg_valid    (bmca_pdcfg_valid),
      .pdcfg          (bmca_pdcfg),
      .pdcfg_ready    (bmca_pdcfg_ready),
      .pdcfg_rsp_valid(bmca_pdcfg_rsp_valid),
      .pdcfg_rsp      (bmca_pdcfg_rsp),
      .tmr_valid      (tmr_valid),
      .tmr            (tmr),
      .tmr_set_valid  (bmca_tmr_set_valid),
      .tmr_set        (bmca_tmr_set),
      .tmr_set_ready  (bmca_tmr_set_ready),
      .tx_valid       (bmca_tx_valid),
      .tx             (bmca_tx),
      .tx_ready       (bmca_tx_ready),
      .tx_retry       (bmca_tx_retry),
      .tx_room        (bmca_tx_room),
      .tx_hold        (bmca_tx_hold),
      .sync_timeout   (sync_timeout),
      .pt_rd_valid    (pt_rd_valid),
      .pt_rd_domain   (pt_rd_domain),
      .pt_rd_beat     (pt_rd_beat),
      .pt_rd_ready    (pt_rd_ready),
      .pt_rd_data     (pt_rd_data),
      .pt_len         (pt_len),
      .pt_busy        (pt_busy),
      .port_role      (port_role),
      .gm_change      (gm_change),
      .gm_self        (gm_self),
      .cnt_valid      (cnt_valid[EVT_SRC_BMCA]),
      .cnt            (cnt[EVT_SRC_BMCA]),
      .cnt_ready      (cnt_ready[EVT_SRC_BMCA]),
      .irq_set        (irq_set[EVT_SRC_BMCA])
  );

  // Registers, counters and interrupts
  localparam int unsigned UREG_SERVO = 0;
  localparam int unsigned UREG_VCLK = 1;
  localparam int unsigned UREG_TIO = 2;
  localparam int unsigned NUM_UREG = 3;

  logic         ureg_valid    [NUM_UREG];
  wc_ureg_req_t ureg          [NUM_UREG];
  logic         ureg_ready    [NUM_UREG];
  logic         ureg_rsp_valid[NUM_UREG];
  wc_ureg_rsp_t ureg_rsp      [NUM_UREG];

  wc_csr #(
      .CFG(CFG)
  ) u_csr (
      .clk                 (clk),
      .rst_n               (core_rst_n),
      .s_axil_awaddr       (s_axil_awaddr),
      .s_axil_awprot       (s_axil_awprot),
      .s_axil_awvalid      (s_axil_awvalid),
      .s_axil_awready      (s_axil_awready),
      .s_axil_wdata        (s_axil_wdata),
      .s_axil_wstrb        (s_axil_wstrb),
      .s_axil_wvalid       (s_axil_wvalid),
      .s_axil_wready       (s_axil_wready),
      .s_axil_bresp        (s_axil_bresp),
      .s_axil_bvalid       (s_axil_bvalid),
      .s_axil_bready       (s_axil_bready),
      .s_axil_araddr       (s_axil_araddr),
      .s_axil_arprot       (s_axil_arprot),
      .s_axil_arvalid      (s_axil_arvalid),
      .s_axil_arready      (s_axil_arready),
      .s_axil_rdata        (s_axil_rdata),
      .s_axil_rresp        (s_axil_rresp),
      .s_axil_rvalid       (s_axil_rvalid),
      .s_axil_rready       (s_axil_rready),
      .regs                (regs),
      .lclk_load_valid     (lclk_load_valid),
      .lclk_load_time      (lclk_load_time),
      .now                 (now),
      .cnt_valid           (cnt_valid),
      .cnt                 (cnt),
      .cnt_ready           (cnt_ready),
      .fallback_pulse      (fallback_pulse),
      .irq_set             (irq_set),
      .msg_pdcfg_valid     (msg_pdcfg_valid),
      .msg_pdcfg           (msg_pdcfg),
      .msg_pdcfg_ready     (msg_pdcfg_ready),
      .msg_pdcfg_rsp_valid (msg_pdcfg_rsp_valid),
      .msg_pdcfg_rsp       (msg_pdcfg_rsp),
      .bmca_pdcfg_valid    (bmca_pdcfg_valid),
      .bmca_pdcfg          (bmca_pdcfg),
      .bmca_pdcfg_ready    (bmca_pdcfg_ready),
      .bmca_pdcfg_rsp_valid(bmca_pdcfg_rsp_valid),
      .bmca_pdcfg_rsp      (bmca_pdcfg_rsp),
      .servo_ureg_valid    (ureg_valid[UREG_SERVO]),
      .servo_ureg          (ureg[UREG_SERVO]),
      .servo_ureg_ready    (ureg_ready[UREG_SERVO]),
      .servo_ureg_rsp_valid(ureg_rsp_valid[UREG_SERVO]),
      .servo_ureg_rsp      (ureg_rsp[UREG_SERVO]),
      .vclk_ureg_valid     (ureg_valid[UREG_VCLK]),
      .vclk_ureg           (ureg[UREG_VCLK]),
      .vclk_ureg_ready     (ureg_ready[UREG_VCLK]),
      .vclk_ureg_rsp_valid (ureg_rsp_valid[UREG_VCLK]),
      .vclk_ureg_rsp       (ureg_rsp[UREG_VCLK]),
      .tio_ureg_valid      (ureg_valid[UREG_TIO]),
      .tio_ureg            (ureg[UREG_TIO]),
      .tio_ureg_ready      (ureg_ready[UREG_TIO]),
      .tio_ureg_rsp_valid  (ureg_rsp_valid[UREG_TIO]),
      .tio_ureg_rsp        (ureg_rsp[UREG_TIO]),
      .port_up             (port_up),
      .as_capable          (as_capable),
      .port_role           (port_role),
      .slot_loading        (slot_valid),
      .irq                 (irq)
  );

  // Domain clocks, servo and time I/O
  wc_vclk_update_t vclk_upd;
  logic vclk_upd_valid;
  logic vclk_upd_ready;
  wc_time_t bus_time;
  logic bus_valid;
  logic servo_locked[ND];
  logic servo_holdover[ND];
  logic [ND-1:0] holdover_vec;
  logic vclk_cnt_valid;
  wc_cnt_evt_t vclk_cnt;
  logic [NUM_IRQ-1:0] vclk_irq_set;
  logic event_in_pin[NUM_EVENT_PINS];
  logic pps_pin[ND];
  logic [1:0] trigger_pin[ND];

  wc_servo #(
      .CFG(CFG)
  ) u_servo (
      .clk           (clk),
      .rst_n         (core_rst_n),
      .regs          (regs),
      .now           (now),
      .sample_valid  (servo_valid),
      .sample        (servo),
      .gm_change     (gm_change),
      .sync_timeout  (sync_timeout),
      .gm_self       (gm_self),
      .anchor        (anchor),
      .anchor_valid  (anchor_valid),
      .alu_req_valid (alu_req_valid[ALU_CLIENT_SERVO]),
      .alu_req       (alu_req[ALU_CLIENT_SERVO]),
      .alu_req_ready (alu_req_ready[ALU_CLIENT_SERVO]),
      .alu_rsp_valid (alu_rsp_valid[ALU_CLIENT_SERVO]),
      .alu_rsp       (alu_rsp[ALU_CLIENT_SERVO]),
      .upd_valid     (vclk_upd_valid),
      .upd           (vclk_upd),
      .upd_ready     (vclk_upd_ready),
      .locked        (servo_locked),
      .holdover      (servo_holdover),
      .ureg_valid    (ureg_valid[UREG_SERVO]),
      .ureg          (ureg[UREG_SERVO]),
      .ureg_ready    (ureg_ready[UREG_SERVO]),
      .ureg_rsp_valid(ureg_rsp_valid[UREG_SERVO]),
      .ureg_rsp      (ureg_rsp[UREG_SERVO]),
      .cnt_valid     (cnt_valid[EVT_SRC_SERVO]),
      .cnt           (cnt[EVT_SRC_SERVO]),
      .cnt_ready     (cnt_ready[EVT_SRC_SERVO]),
      .irq_set       (irq_set[EVT_SRC_SERVO])
  );

  // The domain clocks raise no events of their own; steps count in the servo
  wc_vclk #(
      .CFG(CFG)
  ) u_vclk (
      .clk           (clk),
      .rst_n         (core_rst_n),
      .regs          (regs),
      .now           (now),
      .upd_valid     (vclk_upd_valid),
      .upd           (vclk_upd),
      .upd_ready     (vclk_upd_ready),
      .anchor        (anchor),
      .anchor_valid  (anchor_valid),
      .anchor_changed(anchor_changed),
      .bus_time      (bus_time),
      .bus_valid     (bus_valid),
      .ureg_valid    (ureg_valid[UREG_VCLK]),
      .ureg          (ureg[UREG_VCLK]),
      .ureg_ready    (ureg_ready[UREG_VCLK]),
      .ureg_rsp_valid(ureg_rsp_valid[UREG_VCLK]),
      .ureg_rsp      (ureg_rsp[UREG_VCLK]),
      .cnt_valid     (vclk_cnt_valid),
      .cnt           (vclk_cnt),
      .cnt_ready     (1'b1),
      .irq_set       (vclk_irq_set)
  );

  always_comb begin
    for (int i = 0; i < NUM_EVENT_PINS; i++) event_in_pin[i] = event_in[i];
    for (int d = 0; d < ND; d++) begin
      holdover_vec[d] = servo_holdover[d];
      pps_out[d] = pps_pin[d];
      trigger_out[d] = trigger_pin[d];
    end
  end

  wc_tio #(
      .CFG(CFG)
  ) u_tio (
      .clk             (clk),
      .rst_n           (core_rst_n),
      .regs            (regs),
      .now             (now),
      .event_in        (event_in_pin),
      .anchor          (anchor),
      .anchor_valid    (anchor_valid),
      .anchor_changed  (anchor_changed),
      .bus_time        (bus_time),
      .bus_valid       (bus_valid),
      .locked          (servo_locked),
      .gm_self         (gm_self),
      .alu_req_valid   (alu_req_valid[ALU_CLIENT_TIO]),
      .alu_req         (alu_req[ALU_CLIENT_TIO]),
      .alu_req_ready   (alu_req_ready[ALU_CLIENT_TIO]),
      .alu_rsp_valid   (alu_rsp_valid[ALU_CLIENT_TIO]),
      .alu_rsp         (alu_rsp[ALU_CLIENT_TIO]),
      .pps_out         (pps_pin),
      .trigger_out     (trigger_pin),
      .time_seconds    (time_seconds),
      .time_nanoseconds(time_nanoseconds),
      .time_valid      (time_valid),
      .ureg_valid      (ureg_valid[UREG_TIO]),
      .ureg            (ureg[UREG_TIO]),
      .ureg_ready      (ureg_ready[UREG_TIO]),
      .ureg_rsp_valid  (ureg_rsp_valid[UREG_TIO]),
      .ureg_rsp        (ureg_rsp[UREG_TIO]),
      .cnt_valid       (cnt_valid[EVT_SRC_TIO]),
      .cnt             (cnt[EVT_SRC_TIO]),
      .cnt_ready       (cnt_ready[EVT_SRC_TIO]),
      .irq_set         (irq_set[EVT_SRC_TIO])
  );

  // Outputs with no consumer
  logic unused;
  logic [NP-1:0] unused_port;

  for (genvar p = 0; p < NP; p++) begin : g_unused
    if (p < NG) begin : g_gmii
      assign unused_port[p] = ^{port_txc_out[p], port_txd_out[p][63:8]};
    end else begin : g_xgmii
      assign unused_port[p] = ^{port_tx_en_out[p], port_tx_er_out[p]};
    end
  end

  assign unused = ^{vclk_cnt_valid, vclk_cnt, vclk_irq_set, holdover_vec, bmca_rpt_valid, unused_port};

`ifndef SYNTHESIS
  // A Sync leaves a port only with room for its Follow_Up, so the message
  // engine never hands a Follow_Up request back inside the engine
  a_no_fup_hand_back :
  assert property (@(posedge clk) disable iff (!core_rst_n) !sync_tx_retry);

  // The Follow_Ups of a port and domain are built in the order of their Syncs,
  // so once that of the last two-step Sync reported is built, none is owed
  for (genvar p = 0; p < NP; p++) begin : g_fup_order
    for (genvar d = 0; d < ND; d++) begin : g_domain
      a_fup_latest_last :
      assert property (@(posedge clk) disable iff (!core_rst_n)
          u_msg.fup_guard_valid && u_msg.fup_guard_latest && u_msg.build_job.port == p &&
          u_msg.build_job.domain == d |-> fup_owed[p][d] == '0 &&
          !u_msg.u_pending.fup_queued[p][d]);
    end
  end
`endif

endmodule
