// Settings held as flops in the register block, the register image built
// from them, the LocalClock commands and the interrupt status. A write
// executes in the cycle wr_exec is high, and the read data of the register
// selected by rd_sel is given from the same cycle's state, so a read that
// executes together with a write sees the old value.
module wc_csr_regs
  import wc_pkg::*;
  import wc_csr_pkg::*;
#(
    parameter wc_cfg_t CFG = WC_CFG_PRODUCT,
    localparam int unsigned NP = CFG.num_ports,
    localparam int unsigned ND = CFG.num_domains
) (
    input logic clk,
    input logic rst_n,

    input logic wr_exec,
    // verilator lint_off UNUSEDSIGNAL
    // Only the register number and index are read here.
    input reg_sel_t wr_sel,
    input reg_sel_t rd_sel,
    // verilator lint_on UNUSEDSIGNAL
    input logic [DATA_W-1:0] wr_data,
    input logic [3:0] wr_strb,

    output logic [DATA_W-1:0] rd_data,

    output wc_regs_t regs,
    output logic     ports_enabled,

    output logic     lclk_load_valid,
    output wc_time_t lclk_load_time,
    // verilator lint_off UNUSEDSIGNAL
    // The snapshot keeps seconds and nanoseconds only.
    input  wc_time_t now,
    // verilator lint_on UNUSEDSIGNAL

    output logic        cnt_clear_start,
    input  logic        cnt_clear_busy,
    input  logic [15:0] last_discard,

    input logic [NUM_IRQ-1:0] irq_set[NUM_IRQ_SRC],

    input logic         port_up     [NP],
    input logic         as_capable  [NP],
    input wc_role_vec_t port_role,
    input logic         slot_loading[NP],

    output logic irq
);

  localparam logic [DATA_W-1:0] BLOCK_ID = 32'h5743_4750;
  localparam logic [DATA_W-1:0] BLOCK_VERSION = 32'h0001_0000;
  localparam int unsigned PORT_INDEX_W = NP > 1 ? $clog2(NP) : 1;
  localparam int unsigned DOMAIN_INDEX_W = ND > 1 ? $clog2(ND) : 1;

  // System priority defaults of a time-aware bridge
  localparam logic [7:0] PRIORITY1_RESET = 8'd246;
  localparam logic [7:0] CLOCK_CLASS_RESET = 8'd248;
  localparam logic [7:0] CLOCK_ACCURACY_RESET = 8'hFE;
  localparam logic [7:0] PRIORITY2_RESET = 8'd248;
  localparam logic [15:0] VARIANCE_RESET = 16'h436A;
  localparam logic [7:0] TIME_SOURCE_RESET = 8'hA0;

  // gPtpCapableReceiptTimeout default of the standard
  localparam logic [7:0] GPTP_CAPABLE_TIMEOUT_RESET = 8'd9;

  // Settings
  logic cmlds_enable;
  logic [NP-1:0] port_enable;
  logic [ND-1:0] domain_enable;
  logic [ND-1:0] external_port_config;
  logic [63:0] clock_identity;
  logic [47:0] mac_base;
  logic [INCREMENT_W-1:0] lclk_increment;
  logic [47:0] load_sec;
  logic [29:0] load_ns;
  logic [47:0] snap_sec;
  logic [29:0] snap_ns;
  logic [31:0] mean_link_delay_threshold;
  logic [7:0] allowed_lost_responses;
  logic [7:0] allowed_faults;
  logic [15:0] pdelay_holdoff_intervals;
  logic [7:0] sync_receipt_timeout;
  logic [7:0] announce_receipt_timeout;
  logic [7:0] follow_up_timeout_log;
  logic [7:0] domain_number[ND];
  logic [NP-1:0] one_step_enable;
  logic [7:0] gptp_capable_timeout;
  logic [DOMAIN_INDEX_W-1:0] time_bus_domain;
  logic [31:0] priority_word[ND];
  logic [23:0] clock_quality[ND];
  logic [31:0] ingress_latency[NP];
  logic [31:0] egress_latency[NP];
  logic [7:0] log_pdelay_interval[NP];
  logic [NUM_IRQ-1:0] irq_status;
  logic [NUM_IRQ-1:0] irq_enable;

  logic [PORT_INDEX_W-1:0] wr_port;
  logic [DOMAIN_INDEX_W-1:0] wr_domain;
  logic [PORT_INDEX_W-1:0] rd_port;
  logic [DOMAIN_INDEX_W-1:0] rd_domain;

  assign wr_port = wr_sel.index[PORT_INDEX_W-1:0];
  assign wr_domain = wr_sel.index[DOMAIN_INDEX_W-1:0];
  assign rd_port = rd_sel.index[PORT_INDEX_W-1:0];
  assign rd_domain = rd_sel.index[DOMAIN_INDEX_W-1:0];
  assign ports_enabled = port_enable != '0;

  // Interrupts
  logic irq_clear_write;
  logic [NUM_IRQ-1:0] irq_clear;
  logic [NUM_IRQ-1:0] irq_set_any;
  logic [NUM_IRQ-1:0] irq_status_next;
  logic [NUM_IRQ-1:0] irq_enable_next;

  assign irq_clear_write = wr_exec && wr_sel.id == REG_IRQ_STATUS;

  always_comb begin
    irq_set_any = '0;
    for (int s = 0; s < NUM_IRQ_SRC; s++) irq_set_any |= irq_set[s];
    irq_clear = irq_clear_write ? NUM_IRQ'(merge('0, wr_data, wr_strb)) : '0;
    irq_status_next = (irq_status & ~irq_clear) | irq_set_any;
    irq_enable_next = irq_enable;
    if (wr_exec && wr_sel.id == REG_IRQ_ENABLE)
      irq_enable_next = NUM_IRQ'(merge(DATA_W'(irq_enable), wr_data, wr_strb));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status <= '0;
      irq_enable <= '0;
      irq <= 1'b0;
    end else begin
      irq_status <= irq_status_next;
      irq_enable <= irq_enable_next;
      irq <= |(irq_status_next & irq_enable_next);
    end
  end

  // Register writes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmlds_enable <= 1'b1;
      port_enable <= '0;
      domain_enable <= ND'(1);
      external_port_config <= '0;
      clock_identity <= '0;
      mac_base <= '0;
      lclk_increment <= INCREMENT_W'(24'h0238E4);
      load_sec <= '0;
      load_ns <= '0;
      mean_link_delay_threshold <= 32'd800;
      allowed_lost_responses <= 8'h09;
      allowed_faults <= 8'h09;
      pdelay_holdoff_intervals <= 16'h012C;
      sync_receipt_timeout <= 8'h03;
      announce_receipt_timeout <= 8'h03;
      follow_up_timeout_log <= 8'hFD;
      one_step_enable <= '0;
      gptp_capable_timeout <= GPTP_CAPABLE_TIMEOUT_RESET;
      time_bus_domain <= '0;
      for (int d = 0; d < ND; d++) begin
        domain_number[d] <= 8'(d);
        priority_word[d] <= {
          PRIORITY2_RESET, CLOCK_ACCURACY_RESET, CLOCK_CLASS_RESET, PRIORITY1_RESET
        };
        clock_quality[d] <= {TIME_SOURCE_RESET, VARIANCE_RESET};
      end
      for (int p = 0; p < NP; p++) begin
        ingress_latency[p] <= '0;
        egress_latency[p] <= '0;
        log_pdelay_interval[p] <= '0;
      end
    end else if (wr_exec) begin
      unique case (wr_sel.id)
        REG_CTRL: if (wr_strb[0]) cmlds_enable <= wr_data[0];
        REG_PORT_ENABLE: port_enable <= NP'(merge(DATA_W'(port_enable), wr_data, wr_strb));
        REG_DOMAIN_ENABLE: domain_enable <= ND'(merge(DATA_W'(domain_enable), wr_data, wr_strb));
        REG_EXT_PORT_CFG:
        external_port_config <= ND'(merge(DATA_W'(external_port_config), wr_data, wr_strb));
        REG_CLOCK_ID_LO: clock_identity[31:0] <= merge(clock_identity[31:0], wr_data, wr_strb);
        REG_CLOCK_ID_HI: clock_identity[63:32] <= merge(clock_identity[63:32], wr_data, wr_strb);
        REG_MAC_BASE_LO: mac_base[31:0] <= merge(mac_base[31:0], wr_data, wr_strb);
        REG_MAC_BASE_HI: mac_base[47:32] <= 16'(merge(DATA_W'(mac_base[47:32]), wr_data, wr_strb));
        REG_LCLK_INCREMENT:
        lclk_increment <= INCREMENT_W'(merge(DATA_W'(lclk_increment), wr_data, wr_strb));
        REG_LOAD_SEC_LO: load_sec[31:0] <= merge(load_sec[31:0], wr_data, wr_strb);
        REG_LOAD_SEC_HI: load_sec[47:32] <= 16'(merge(DATA_W'(load_sec[47:32]), wr_data, wr_strb));
        REG_LOAD_NS: load_ns <= 30'(merge(DATA_W'(load_ns), wr_data, wr_strb));
        REG_MLD_THRESHOLD:
        mean_link_delay_threshold <= merge(mean_link_delay_threshold, wr_data, wr_strb);
        REG_PDELAY_CFG:
        {pdelay_holdoff_intervals, allowed_faults, allowed_lost_responses} <= merge(
            {pdelay_holdoff_intervals, allowed_faults, allowed_lost_responses}, wr_data, wr_strb
        );
        REG_TIMEOUTS:
        {follow_up_timeout_log, announce_receipt_timeout, sync_receipt_timeout} <= 24'(merge(
            DATA_W'({
              follow_up_timeout_log, announce_receipt_timeout, sync_receipt_timeout
            }),
            wr_data,
            wr_strb
        ));
        REG_DOMAIN_NUMBER: begin
          for (int d = 0; d < ND; d++) begin
            if (wr_strb[d]) domain_number[d] <= wr_data[8*d+:8];
          end
        end
        REG_ONE_STEP_ENABLE:
        one_step_enable <= NP'(merge(DATA_W'(one_step_enable), wr_data, wr_strb));
        REG_GPTP_CAPABLE_TIMEOUT: if (wr_strb[0]) gptp_capable_timeout <= wr_data[7:0];
        REG_TIME_BUS_DOMAIN: if (wr_strb[0]) time_bus_domain <= wr_data[DOMAIN_INDEX_W-1:0];
        REG_PRIORITY: begin
          for (int d = 0; d < ND; d++) begin
            if (wr_domain == DOMAIN_INDEX_W'(d))
              priority_word[d] <= merge(priority_word[d], wr_data, wr_strb);
          end
        end
        REG_CLOCK_QUALITY: begin
          for (int d = 0; d < ND; d++) begin
            if (wr_domain == DOMAIN_INDEX_W'(d))
              clock_quality[d] <= 24'(merge(DATA_W'(clock_quality[d]), wr_data, wr_strb));
          end
        end
        REG_INGRESS_LATENCY: begin
          for (int p = 0; p < NP; p++) begin
            if (wr_port == PORT_INDEX_W'(p))
              ingress_latency[p] <= merge(ingress_latency[p], wr_data, wr_strb);
          end
        end
        // A port's one-step slot carries this value across a clock crossing
        // without a copy, so it is held while the port may start a load, and
        // while a load started before ONE_STEP_ENABLE was cleared is in flight
        REG_EGRESS_LATENCY: begin
          for (int p = 0; p < NP; p++) begin
            if (wr_port == PORT_INDEX_W'(p) && !one_step_enable[p] && !slot_loading[p])
              egress_latency[p] <= merge(egress_latency[p], wr_data, wr_strb);
          end
        end
        REG_LOG_PDELAY_INTERVAL: begin
          for (int p = 0; p < NP; p++) begin
            if (wr_port == PORT_INDEX_W'(p))
              log_pdelay_interval[p] <= 8'(merge(
                  DATA_W'(log_pdelay_interval[p]), wr_data, wr_strb
              ));
          end
        end
        default: ;
      endcase
    end
  end

  // Commands
  logic command_bit;
  assign command_bit = wr_strb[0] && wr_data[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lclk_load_valid <= 1'b0;
      snap_sec <= '0;
      snap_ns <= '0;
    end else begin
      lclk_load_valid <= wr_exec && wr_sel.id == REG_LCLK_LOAD && command_bit;
      if (wr_exec && wr_sel.id == REG_LCLK_SNAP && command_bit) begin
        snap_sec <= now.sec;
        snap_ns  <= now.ns;
      end
    end
  end

  assign cnt_clear_start = wr_exec && wr_sel.id == REG_CNT_CTRL && command_bit;

  always_comb begin
    lclk_load_time = '0;
    lclk_load_time.sec = load_sec;
    lclk_load_time.ns = load_ns;
  end

  // Register image
  always_comb begin
    regs = '0;
    regs.clock_identity = clock_identity;
    regs.mac_base = mac_base;
    regs.lclk_increment = lclk_increment;
    regs.cmlds_enable = cmlds_enable;
    regs.mean_link_delay_threshold = mean_link_delay_threshold;
    regs.allowed_lost_responses = allowed_lost_responses;
    regs.allowed_faults = allowed_faults;
    regs.pdelay_holdoff_intervals = pdelay_holdoff_intervals;
    regs.sync_receipt_timeout = sync_receipt_timeout;
    regs.announce_receipt_timeout = announce_receipt_timeout;
    regs.follow_up_timeout_log = follow_up_timeout_log;
    regs.gptp_capable_receipt_timeout = gptp_capable_timeout;
    regs.time_bus_domain = DOMAIN_W'(time_bus_domain);
    for (int p = 0; p < NP; p++) begin
      regs.port_enable[p] = port_enable[p];
      regs.one_step_enable[p] = one_step_enable[p];
      regs.ingress_latency[p] = ingress_latency[p];
      regs.egress_latency[p] = egress_latency[p];
      regs.log_pdelay_interval[p] = log_pdelay_interval[p];
    end
    for (int d = 0; d < ND; d++) begin
      regs.domain_enable[d] = domain_enable[d];
      regs.domain_number[d] = domain_number[d];
      regs.external_port_config[d] = external_port_config[d];
      regs.priority1[d] = priority_word[d][7:0];
      regs.clock_class[d] = priority_word[d][15:8];
      regs.clock_accuracy[d] = priority_word[d][23:16];
      regs.priority2[d] = priority_word[d][31:24];
      regs.offset_scaled_log_variance[d] = clock_quality[d][15:0];
      regs.time_source[d] = clock_quality[d][23:16];
    end
  end

  // Read data of flop and status registers
  always_comb begin
    rd_data = '0;
    unique case (rd_sel.id)
      REG_ID: rd_data = BLOCK_ID;
      REG_VERSION: rd_data = BLOCK_VERSION;
      REG_CTRL: rd_data[0] = cmlds_enable;
      REG_PORT_ENABLE: rd_data[NP-1:0] = port_enable;
      REG_DOMAIN_ENABLE: rd_data[ND-1:0] = domain_enable;
      REG_EXT_PORT_CFG: rd_data[ND-1:0] = external_port_config;
      REG_CLOCK_ID_LO: rd_data = clock_identity[31:0];
      REG_CLOCK_ID_HI: rd_data = clock_identity[63:32];
      REG_MAC_BASE_LO: rd_data = mac_base[31:0];
      REG_MAC_BASE_HI: rd_data[15:0] = mac_base[47:32];
      REG_LCLK_INCREMENT: rd_data[INCREMENT_W-1:0] = lclk_increment;
      REG_LOAD_SEC_LO: rd_data = load_sec[31:0];
      REG_LOAD_SEC_HI: rd_data[15:0] = load_sec[47:32];
      REG_LOAD_NS: rd_data[29:0] = load_ns;
      REG_SNAP_SEC_LO: rd_data = snap_sec[31:0];
      REG_SNAP_SEC_HI: rd_data[15:0] = snap_sec[47:32];
      REG_SNAP_NS: rd_data[29:0] = snap_ns;
      REG_MLD_THRESHOLD: rd_data = mean_link_delay_threshold;
      REG_PDELAY_CFG: rd_data = {pdelay_holdoff_intervals, allowed_faults, allowed_lost_responses};
      REG_TIMEOUTS:
      rd_data[23:0] = {follow_up_timeout_log, announce_receipt_timeout, sync_receipt_timeout};
      REG_DOMAIN_NUMBER: for (int d = 0; d < ND; d++) rd_data[8*d+:8] = domain_number[d];
      REG_ONE_STEP_ENABLE: rd_data[NP-1:0] = one_step_enable;
      REG_GPTP_CAPABLE_TIMEOUT: rd_data[7:0] = gptp_capable_timeout;
      REG_TIME_BUS_DOMAIN: rd_data[DOMAIN_INDEX_W-1:0] = time_bus_domain;
      REG_IRQ_STATUS: rd_data[NUM_IRQ-1:0] = irq_status;
      REG_IRQ_ENABLE: rd_data[NUM_IRQ-1:0] = irq_enable;
      REG_PORT_UP: for (int p = 0; p < NP; p++) rd_data[p] = port_up[p];
      REG_AS_CAPABLE: for (int p = 0; p < NP; p++) rd_data[p] = as_capable[p];
      REG_ROLE: begin
        for (int d = 0; d < ND; d++) begin
          if (rd_sel.index == CNT_INDEX_W'(d)) begin
            for (int p = 0; p < NP; p++) rd_data[2*p+:2] = port_role[d][p];
          end
        end
      end
      REG_LAST_DISCARD: rd_data[15:0] = last_discard;
      REG_CNT_CTRL: rd_data[1] = cnt_clear_busy;
      REG_PRIORITY: begin
        for (int d = 0; d < ND; d++)
        if (rd_domain == DOMAIN_INDEX_W'(d)) rd_data = priority_word[d];
      end
      REG_CLOCK_QUALITY: begin
        for (int d = 0; d < ND; d++)
        if (rd_domain == DOMAIN_INDEX_W'(d)) rd_data[23:0] = clock_quality[d];
      end
      REG_INGRESS_LATENCY: begin
        for (int p = 0; p < NP; p++) if (rd_port == PORT_INDEX_W'(p)) rd_data = ingress_latency[p];
      end
      REG_EGRESS_LATENCY: begin
        for (int p = 0; p < NP; p++) if (rd_port == PORT_INDEX_W'(p)) rd_data = egress_latency[p];
      end
      REG_LOG_PDELAY_INTERVAL: begin
        for (int p = 0; p < NP; p++)
        if (rd_port == PORT_INDEX_W'(p)) rd_data[7:0] = log_pdelay_interval[p];
      end
      default: rd_data = '0;
    endcase
  end

  // Assertions
`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(irq_status & irq_enable));
  a_load_only_disabled :
  assert property (@(posedge clk) disable iff (!rst_n) lclk_load_valid |-> $past(!ports_enabled));
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
