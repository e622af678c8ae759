// Cover points of the test plan, seen at the ports of wc_gptp
`timescale 1ns / 1fs
module wc_cover_points
  import wc_pkg::*;
#(
    parameter wc_cfg_t CFG = WC_CFG_PRODUCT,
    localparam int NP = CFG.num_ports,
    localparam int ND = CFG.num_domains,
    localparam int NX = $countones(CFG.xgmii_ports),
    localparam int NG = NP - NX
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic [NG-1:0]        gmii_rx_clk,
    input logic [NG-1:0]        gmii_rx_rst_n,
    input logic [NG-1:0][ 7:0]  gmii_rxd,
    input logic [NG-1:0]        gmii_rx_dv,
    input logic [NG-1:0]        gmii_tx_clk,
    input logic [NG-1:0]        gmii_tx_rst_n,
    input logic [NG-1:0]        gmii_tx_en_in,
    input logic [NG-1:0][ 7:0]  gmii_txd_out,
    input logic [NG-1:0]        gmii_tx_en_out,
    input logic [NX-1:0]        xgmii_rx_clk,
    input logic [NX-1:0]        xgmii_rx_rst_n,
    input logic [NX-1:0][63:0]  xgmii_rxd,
    input logic [NX-1:0][ 7:0]  xgmii_rxc,
    input logic [NX-1:0]        xgmii_tx_clk,
    input logic [NX-1:0]        xgmii_tx_rst_n,
    input logic [NX-1:0][ 7:0]  xgmii_txc_in,
    input logic [NX-1:0][63:0]  xgmii_txd_out,
    input logic [NX-1:0][ 7:0]  xgmii_txc_out,
    input logic [NP-1:0]        m_axis_tlast,
    input logic [NP-1:0][ 7:0]  m_axis_tuser,
    input logic [NP-1:0]        m_axis_tvalid,
    input logic [NP-1:0]        m_axis_tready,
    input logic [15:0]          s_axil_awaddr,
    input logic                 s_axil_awvalid,
    input logic                 s_axil_awready,
    input logic [31:0]          s_axil_wdata,
    input logic [ 3:0]          s_axil_wstrb,
    input logic                 s_axil_wvalid,
    input logic                 s_axil_wready,
    input logic [ 1:0]          s_axil_bresp,
    input logic                 s_axil_bvalid,
    input logic                 s_axil_bready,
    input logic [15:0]          s_axil_araddr,
    input logic                 s_axil_arvalid,
    input logic                 s_axil_arready,
    input logic [31:0]          s_axil_rdata,
    input logic [ 1:0]          s_axil_rresp,
    input logic                 s_axil_rvalid,
    input logic                 s_axil_rready
);

  // Registers read or written by the cover points
  localparam logic [15:0] A_LCLK_INCREMENT = 16'h0028;
  localparam logic [15:0] A_LCLK_LOAD_SEC_LO = 16'h002C;
  localparam logic [15:0] A_LCLK_LOAD_SEC_HI = 16'h0030;
  localparam logic [15:0] A_LCLK_LOAD_NS = 16'h0034;
  localparam logic [15:0] A_LCLK_LOAD = 16'h0038;
  localparam logic [15:0] A_ONE_STEP_ENABLE = 16'h0064;
  localparam logic [15:0] A_ROLE_D = 16'h0088;
  localparam logic [15:0] A_LAST_DISCARD = 16'h0098;

  typedef enum int {
    RESET_CORE,
    RESET_GMII_RX,
    RESET_GMII_TX,
    RESET_XGMII_RX,
    RESET_XGMII_TX
  } reset_kind_e;

  typedef enum int {
    FALLBACK_CORE_RESET,
    FALLBACK_BEHIND_FRAME,
    FALLBACK_IDLE_LINE
  } fallback_cause_e;

  // Samples by group and value. The simulator writes no covergroup data, so every sample is
  // also counted here and printed at the end, and the coverage report maps the values to bins.
  int unsigned hits[string];

  function automatic void count(string group, string value);
    hits[{group, " ", value}]++;
  endfunction

  // Every group has one coverpoint, an instance, and a function that samples it and counts
  // the value as TEXT gives it. The coverage report reads the bins from these calls as text,
  // so each bin stands on a line of its own.
  `define WC_COVER_GROUP(NAME, TYPE, POINT, TEXT, BINS) \
    covergroup NAME``_cg with function sample (TYPE POINT); \
      POINT: coverpoint POINT {BINS} \
    endgroup \
    NAME``_cg NAME``_cov = new(); \
    function automatic void sample_``NAME(TYPE POINT); \
      NAME``_cov.sample(POINT); \
      count(`"NAME``_cg`", TEXT); \
    endfunction

  // One-step Sync leaving an XGMII port, by start lane
  `WC_COVER_GROUP(onestep_lane, int, lane, $sformatf("%0d", lane),
      bins lane0 = {0};
      bins lane4 = {4};
  )

  // Sync sent two-step on a port with one-step enabled. The cause is told from what the
  // ports show between its last stream beat and its SFD at the transmit pins.
  `WC_COVER_GROUP(fallback, fallback_cause_e, cause, cause.name(),
      bins core_reset = {FALLBACK_CORE_RESET};
      bins behind_frame = {FALLBACK_BEHIND_FRAME};
      bins idle_line = {FALLBACK_IDLE_LINE};
  )

  // Change of an effective role between two reads of ROLE_D, as from * 4 + to
  `WC_COVER_GROUP(role, int, change, $sformatf("%0d", change),
      bins disabled_to_master = {1};
      bins disabled_to_slave = {2};
      bins disabled_to_passive = {3};
      bins master_to_disabled = {4};
      bins master_to_slave = {6};
      bins master_to_passive = {7};
      bins slave_to_disabled = {8};
      bins slave_to_master = {9};
      bins slave_to_passive = {11};
      bins passive_to_disabled = {12};
      bins passive_to_master = {13};
      bins passive_to_slave = {14};
  )

  // Reason field of LAST_DISCARD when read. Busy, dropped and fallback are ignored because
  // they are never written there: busy is a servo block event, frames dropped by the MAC are
  // not counted, and fallbacks have counters of their own.
  `WC_COVER_GROUP(discard, wc_cnt_reason_e, reason, reason.name(),
      bins fcs = {RSN_FCS};
      bins overflow = {RSN_OVERFLOW};
      bins truncated = {RSN_TRUNCATED};
      bins header = {RSN_HEADER};
      bins length = {RSN_LENGTH};
      bins message_type = {RSN_TYPE};
      bins domain = {RSN_DOMAIN};
      bins own = {RSN_OWN};
      bins not_slave = {RSN_NOT_SLAVE};
      bins fup_early = {RSN_FUP_EARLY};
      bins fup_duplicate = {RSN_FUP_DUPLICATE};
      bins fup_late = {RSN_FUP_LATE};
      bins fup_timeout = {RSN_FUP_TIMEOUT};
      bins sync_timeout = {RSN_SYNC_TIMEOUT};
      bins replaced = {RSN_REPLACED};
      bins no_record = {RSN_NO_RECORD};
      bins pdelay_mismatch = {RSN_PDELAY_MISMATCH};
      bins pdelay_multiple = {RSN_PDELAY_MULTIPLE};
      bins pdelay_lost = {RSN_PDELAY_LOST};
      bins link_down = {RSN_LINK_DOWN};
      bins loop = {RSN_LOOP};
      bins steps_removed = {RSN_STEPS_REMOVED};
      bins not_capable = {RSN_NOT_CAPABLE};
      bins announce_timeout = {RSN_ANNOUNCE_TIMEOUT};
      bins neighbor_timeout = {RSN_NEIGHBOR_TIMEOUT};
      bins onestep_mismatch = {RSN_ONESTEP_MISMATCH};
      ignore_bins busy = {RSN_BUSY};
      ignore_bins dropped = {RSN_DROPPED};
      ignore_bins fallback = {RSN_FALLBACK};
  )

  // Reset asserted while a frame is under way on the interface it resets
  `WC_COVER_GROUP(reset, reset_kind_e, kind, kind.name(),
      bins core = {RESET_CORE};
      bins gmii_rx = {RESET_GMII_RX};
      bins gmii_tx = {RESET_GMII_TX};
      bins xgmii_rx = {RESET_XGMII_RX};
      bins xgmii_tx = {RESET_XGMII_TX};
  )

  // Relayed Sync whose residence spans a second of LocalClock
  `WC_COVER_GROUP(rollover, bit, crossed, $sformatf("%0d", crossed),
      bins rollover = {1};
  )

  `undef WC_COVER_GROUP

  final begin
    $display("COVER_POINTS %m");
    foreach (hits[key]) $display("COVER_POINT %s %0d", key, hits[key]);
  end

  // Register bus: writes take effect on an OKAY response, reads decode the returned data
  logic [15:0] write_addr;
  logic [31:0] write_data;
  logic [3:0] write_strb;
  logic [15:0] read_addr;
  logic [NP-1:0] one_step_enable = '0;
  logic [ND-1:0][NP-1:0][1:0] role_seen;
  logic [ND-1:0] role_known = '0;

  // LocalClock as loaded, advanced by the increment each core cycle
  real load_ns = 0.0;
  real load_time = 0.0;
  real increment_ns = real'(24'h238E4) / 65536.0;
  real core_period = 0.0;
  bit loaded = 0;
  logic [31:0] stage_sec_lo = 0;
  logic [15:0] stage_sec_hi = 0;
  logic [29:0] stage_ns = 0;

  // Engine frames: a Sync handed to the MAC waits for its SFD at the transmit pins
  logic [NP-1:0] axis_in_frame = '0;
  bit sync_pending[NP];
  bit sync_behind[NP];
  bit sync_reset[NP];

  function automatic void apply_write(logic [15:0] addr, logic [31:0] data, logic [3:0] strb);
    if (strb != 4'hF && !(addr == A_LCLK_LOAD && strb[0])) return;
    case (addr)
      A_LCLK_INCREMENT: increment_ns = real'(data[23:0]) / 65536.0;
      A_LCLK_LOAD_SEC_LO: stage_sec_lo = data;
      A_LCLK_LOAD_SEC_HI: stage_sec_hi = data[15:0];
      A_LCLK_LOAD_NS: stage_ns = data[29:0];
      A_ONE_STEP_ENABLE: one_step_enable = data[NP-1:0];
      A_LCLK_LOAD:
      if (data[0]) begin
        load_ns = real'({stage_sec_hi, stage_sec_lo}) * 1.0e9 + real'(stage_ns);
        load_time = $realtime;
        loaded = 1;
      end
      default: ;
    endcase
  endfunction

  function automatic void decode_read(logic [15:0] addr, logic [31:0] data);
    if (addr == A_LAST_DISCARD && data[4:0] != 0) sample_discard(wc_cnt_reason_e'(data[4:0]));
    for (int d = 0; d < ND; d++)
      if (addr == A_ROLE_D + 16'(4 * d)) begin
        for (int p = 0; p < NP; p++)
          if (role_known[d] && data[2*p+:2] != role_seen[d][p])
            sample_role(4 * int'(role_seen[d][p]) + int'(data[2*p+:2]));
        role_seen[d] = data[2*NP-1:0];
        role_known[d] = 1;
      end
  endfunction

  // Seconds of LocalClock at a time of the simulation, from the measured core period
  function automatic longint lclk_second(real at);
    real cycles = (at - load_time) / core_period;
    return longint'($floor((load_ns + cycles * increment_ns) / 1.0e9));
  endfunction

  function automatic bit tx_line_busy(int p);
    if (p < NG) return gmii_tx_en_in[p];
    return xgmii_txc_in[p-NG] != 8'hFF;
  endfunction

  always @(posedge clk) begin
    if (s_axil_awvalid && s_axil_awready) write_addr = s_axil_awaddr;
    if (s_axil_wvalid && s_axil_wready) begin
      write_data = s_axil_wdata;
      write_strb = s_axil_wstrb;
    end
    if (s_axil_bvalid && s_axil_bready && s_axil_bresp == 2'b00)
      apply_write(write_addr, write_data, write_strb);
    if (s_axil_arvalid && s_axil_arready) read_addr = s_axil_araddr;
    if (s_axil_rvalid && s_axil_rready && s_axil_rresp == 2'b00) decode_read(read_addr, s_axil_rdata);

    if ((m_axis_tvalid & m_axis_tready) != '0)
      for (int p = 0; p < NP; p++)
        if (m_axis_tvalid[p] && m_axis_tready[p]) begin
          axis_in_frame[p] = !m_axis_tlast[p];
          if (m_axis_tlast[p] && m_axis_tuser[p][7:5] == 3'(TXK_SYNC)) begin
            sync_pending[p] = 1;
            sync_behind[p] = tx_line_busy(p);
            sync_reset[p] = 0;
          end
        end
  end

  // The core period is measured once, after the first LocalClock load
  initial begin
    wait (loaded);
    begin
      real start;
      @(posedge clk);
      start = $realtime;
      repeat (256) @(posedge clk);
      core_period = ($realtime - start) / 256.0;
    end
  end

  // Core reset
  always @(negedge rst_n) begin
    if (axis_in_frame != '0) sample_reset(RESET_CORE);
    for (int p = 0; p < NP; p++) sync_reset[p] = sync_pending[p];
    axis_in_frame = '0;
  end

  // Sync receive times by domain and sequenceId, for the residence of its relay
  real sync_rx_time[int];
  int sync_rx_port[int];

  function automatic void rx_head(int p, int msg_type, int domain, int sequence_id, real sfd);
    if (msg_type == 0) begin
      sync_rx_time[domain*65536+sequence_id] = sfd;
      sync_rx_port[domain*65536+sequence_id] = p;
    end
  endfunction

  function automatic void tx_head(int p, bit xgmii, int msg_type, int domain, int sequence_id,
                                  bit two_step, int lane, real sfd);
    int key = domain * 65536 + sequence_id;
    if (msg_type != 0) return;
    if (xgmii && !two_step) sample_onestep_lane(lane);
    if (two_step && one_step_enable[p] && sync_pending[p])
      sample_fallback(sync_reset[p] ? FALLBACK_CORE_RESET :
                      sync_behind[p] ? FALLBACK_BEHIND_FRAME : FALLBACK_IDLE_LINE);
    sync_pending[p] = 0;
    if (loaded && core_period > 0.0 && sync_rx_time.exists(key) && sync_rx_port[key] != p
        && lclk_second(sync_rx_time[key]) != lclk_second(sfd))
      sample_rollover(1);
  endfunction

  // Lines of every port, both directions
  for (genvar p = 0; p < NP; p++) begin : port
    if (p < NG) begin : gmii
      wc_cover_line #(.XGMII(0)) rx (
          .clk(gmii_rx_clk[p]),
          .d  ({56'd0, gmii_rxd[p]}),
          .c  ({7'd0, gmii_rx_dv[p]})
      );
      wc_cover_line #(.XGMII(0)) tx (
          .clk(gmii_tx_clk[p]),
          .d  ({56'd0, gmii_txd_out[p]}),
          .c  ({7'd0, gmii_tx_en_out[p]})
      );

      always @(negedge gmii_rx_rst_n[p]) if (rx.in_frame) sample_reset(RESET_GMII_RX);
      always @(negedge gmii_tx_rst_n[p])
        if (tx.in_frame || gmii_tx_en_in[p]) sample_reset(RESET_GMII_TX);

      always @(rx.head_done)
        if (rx.is_gptp()) rx_head(p, rx.msg_type(), rx.domain(), rx.sequence_id(), rx.sfd_time);
      always @(tx.head_done)
        if (tx.is_gptp())
          tx_head(p, 0, tx.msg_type(), tx.domain(), tx.sequence_id(), tx.two_step(),
                  tx.start_lane, tx.sfd_time);
    end else begin : xgmii
      wc_cover_line #(.XGMII(1)) rx (
          .clk(xgmii_rx_clk[p-NG]),
          .d  (xgmii_rxd[p-NG]),
          .c  (xgmii_rxc[p-NG])
      );
      wc_cover_line #(.XGMII(1)) tx (
          .clk(xgmii_tx_clk[p-NG]),
          .d  (xgmii_txd_out[p-NG]),
          .c  (xgmii_txc_out[p-NG])
      );

      always @(negedge xgmii_rx_rst_n[p-NG]) if (rx.in_frame) sample_reset(RESET_XGMII_RX);
      always @(negedge xgmii_tx_rst_n[p-NG])
        if (tx.in_frame || xgmii_txc_in[p-NG] != 8'hFF) sample_reset(RESET_XGMII_TX);

      always @(rx.head_done)
        if (rx.is_gptp()) rx_head(p, rx.msg_type(), rx.domain(), rx.sequence_id(), rx.sfd_time);
      always @(tx.head_done)
        if (tx.is_gptp())
          tx_head(p, 1, tx.msg_type(), tx.domain(), tx.sequence_id(), tx.two_step(),
                  tx.start_lane, tx.sfd_time);
    end
  end

endmodule
