// Unit testbench of wc_csr
`timescale 1ns / 1ps

module tb_csr
  import wc_pkg::*;
#(
    parameter bit SMALL = 1'b0
);

  localparam wc_cfg_t CFG = SMALL ? WC_CFG_SMALL : WC_CFG_PRODUCT;
  localparam int unsigned NP = CFG.num_ports;
  localparam int unsigned ND = CFG.num_domains;
  localparam int unsigned WATCHDOG_CYCLES = 400_000;
  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #1.111 clk = ~clk;

  // DUT signals
  logic [15:0] awaddr;
  logic awvalid;
  logic awready;
  logic [31:0] wdata;
  logic [3:0] wstrb;
  logic wvalid;
  logic wready;
  logic [1:0] bresp;
  logic bvalid;
  logic bready;
  logic [15:0] araddr;
  logic arvalid;
  logic arready;
  logic [31:0] rdata;
  logic [1:0] rresp;
  logic rvalid;
  logic rready;

  wc_regs_t regs;
  logic lclk_load_valid;
  wc_time_t lclk_load_time;
  wc_time_t now;

  logic cnt_valid[NUM_CNT_SRC];
  wc_cnt_evt_t cnt[NUM_CNT_SRC];
  logic cnt_ready[NUM_CNT_SRC];
  logic fallback_pulse[NP];
  logic [NUM_IRQ-1:0] irq_set[NUM_IRQ_SRC];

  logic msg_pdcfg_valid;
  wc_pdcfg_req_t msg_pdcfg;
  logic msg_pdcfg_ready;
  logic msg_pdcfg_rsp_valid;
  wc_pdcfg_rsp_t msg_pdcfg_rsp;
  logic bmca_pdcfg_valid;
  wc_pdcfg_req_t bmca_pdcfg;
  logic bmca_pdcfg_ready;
  logic bmca_pdcfg_rsp_valid;
  wc_pdcfg_rsp_t bmca_pdcfg_rsp;

  logic ureg_valid[3];
  wc_ureg_req_t ureg[3];
  logic ureg_ready[3];
  logic ureg_rsp_valid[3];
  wc_ureg_rsp_t ureg_rsp[3];

  logic port_up[NP];
  logic as_capable[NP];
  wc_role_vec_t port_role;
  logic slot_loading[NP] = '{default: 1'b0};
  logic irq;

  wc_csr #(
      .CFG(CFG)
  ) dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .s_axil_awaddr       (awaddr),
      .s_axil_awprot       (3'b000),
      .s_axil_awvalid      (awvalid),
      .s_axil_awready      (awready),
      .s_axil_wdata        (wdata),
      .s_axil_wstrb        (wstrb),
      .s_axil_wvalid       (wvalid),
      .s_axil_wready       (wready),
      .s_axil_bresp        (bresp),
      .s_axil_bvalid       (bvalid),
      .s_axil_bready       (bready),
      .s_axil_araddr       (araddr),
      .s_axil_arprot       (3'b000),
      .s_axil_arvalid      (arvalid),
      .s_axil_arready      (arready),
      .s_axil_rdata        (rdata),
      .s_axil_rresp        (rresp),
      .s_axil_rvalid       (rvalid),
      .s_axil_rready       (rready),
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
      .servo_ureg_valid    (ureg_valid[0]),
      .servo_ureg          (ureg[0]),
      .servo_ureg_ready    (ureg_ready[0]),
      .servo_ureg_rsp_valid(ureg_rsp_valid[0]),
      .servo_ureg_rsp      (ureg_rsp[0]),
      .vclk_ureg_valid     (ureg_valid[1]),
      .vclk_ureg           (ureg[1]),
      .vclk_ureg_ready     (ureg_ready[1]),
      .vclk_ureg_rsp_valid (ureg_rsp_valid[1]),
      .vclk_ureg_rsp       (ureg_rsp[1]),
      .tio_ureg_valid      (ureg_valid[2]),
      .tio_ureg            (ureg[2]),
      .tio_ureg_ready      (ureg_ready[2]),
      .tio_ureg_rsp_valid  (ureg_rsp_valid[2]),
      .tio_ureg_rsp        (ureg_rsp[2]),
      .port_up             (port_up),
      .as_capable          (as_capable),
      .port_role           (port_role),
      .slot_loading        (slot_loading),
      .irq                 (irq)
  );

  // Bookkeeping
  int unsigned errors = 0;
  longint unsigned cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: test did not finish");
  end

  always @(posedge clk) begin
    now.sec  <= now.sec + 48'd1;
    now.ns   <= now.ns + 30'd3;
    now.frac <= now.frac + 16'd5;
  end

  task automatic fail(input string text);
    errors++;
    $error("%s", text);
  endtask

  // Register model

  typedef enum {
    K_NONE,
    K_RW,
    K_CONST,
    K_WO,
    K_PDCFG,
    K_UREG,
    K_STATUS
  } kind_e;

  typedef struct {
    kind_e kind;
    logic [31:0] reset;
    logic [31:0] mask;
  } info_t;

  function automatic logic [31:0] bits(input int n);
    return n >= 32 ? 32'hFFFF_FFFF : (32'd1 << n) - 1;
  endfunction

  // Unit windows: 0 servo, 1 domain clocks, 2 time I/O. The last word of each
  // window counts the reads it has answered, as a unit with a FIFO pop would.
  function automatic int window_of(input logic [15:0] addr);
    return int'(addr[11:10]) - 1;
  endfunction

  function automatic bit is_pop_word(input logic [15:0] addr);
    return addr >= 16'h3400 && addr[9:2] == 8'hFF;
  endfunction

  function automatic logic [31:0] unit_reset_value(input logic [15:0] addr);
    return {8'h5A, 8'(window_of(addr)), 8'h00, addr[9:2]};
  endfunction

  function automatic info_t reg_info(input logic [15:0] addr);
    info_t info;
    int p;
    int d;
    int i;
    info = '{kind: K_NONE, reset: 0, mask: 0};
    if (addr[1:0] != 0) return info;
    if (addr < 16'h0100) begin
      case (addr)
        16'h00: info = '{K_CONST, 32'h5743_4750, 0};
        16'h04: info = '{K_CONST, 32'h0001_0000, 0};
        16'h08: info = '{K_RW, 32'h1, 32'h1};
        16'h0C: info = '{K_RW, 0, bits(NP)};
        16'h10: info = '{K_RW, 1, bits(ND)};
        16'h14: info = '{K_RW, 0, bits(ND)};
        16'h18, 16'h1C, 16'h20, 16'h2C: info = '{K_RW, 0, 32'hFFFF_FFFF};
        16'h50: info = '{K_RW, 800, 32'hFFFF_FFFF};
        16'h24, 16'h30: info = '{K_RW, 0, 32'hFFFF};
        16'h28: info = '{K_RW, 32'h238E4, 32'hFF_FFFF};
        16'h34: info = '{K_RW, 0, 32'h3FFF_FFFF};
        16'h38, 16'h3C: info = '{K_WO, 0, 0};
        16'h40, 16'h44, 16'h48, 16'h70, 16'h80, 16'h84, 16'h98, 16'h9C: info = '{K_STATUS, 0, 0};
        16'h54: info = '{K_RW, 32'h012C_0909, 32'hFFFF_FFFF};
        16'h58: info = '{K_RW, 32'h00FD_0303, 32'hFF_FFFF};
        16'h60: info = '{K_RW, 32'h0302_0100 & bits(8 * ND), bits(8 * ND)};
        16'h64: info = '{K_RW, 0, bits(NP)};
        16'h68: info = '{K_RW, 9, 32'hFF};
        16'h6C: info = '{K_RW, 0, bits(ND > 1 ? $clog2(ND) : 1)};
        16'h74: info = '{K_RW, 0, bits(NUM_IRQ)};
        16'h88, 16'h8C, 16'h90, 16'h94: if ((addr - 16'h88) / 4 < ND) info = '{K_STATUS, 0, 0};
        16'hA0, 16'hA8, 16'hB0, 16'hB8:
        if ((addr - 16'hA0) / 8 < ND) info = '{K_RW, 32'hF8FE_F8F6, 32'hFFFF_FFFF};
        16'hA4, 16'hAC, 16'hB4, 16'hBC:
        if ((addr - 16'hA4) / 8 < ND) info = '{K_RW, 32'h00A0_436A, 32'hFF_FFFF};
        default: ;
      endcase
    end else if (addr < 16'h0400) begin
      p = (addr - 16'h0100) / 32;
      if (p < NP) begin
        case ((addr - 16'h0100) % 32)
          0, 4: info = '{K_RW, 0, 32'hFFFF_FFFF};
          8: info = '{K_RW, 0, 32'hFF};
          default: ;
        endcase
      end
    end else if (addr < 16'h0800) begin
      p = (addr - 16'h0400) / 64;
      d = ((addr - 16'h0400) / 16) % 4;
      if (p < NP && d < ND) info = '{K_PDCFG, (addr % 16 == 4) ? 32'hFD : 32'h0, 32'hFF};
    end else if ((addr >= 16'h1000 && addr < 16'h1400) || (addr >= 16'h2000 && addr < 16'h2400)) begin
      i = (addr % 16'h1000) / 4;
      if (i < 24 * NP || (i >= 240 && i < 240 + NP) || (i >= 250 && i < 253))
        info = '{K_STATUS, 0, 0};
    end else if (addr >= 16'h3400 && addr < 16'h4000) begin
      info = '{K_UREG, unit_reset_value(addr), 32'hFFFF_FFFF};
    end
    return info;
  endfunction

  logic [31:0] model[int];
  int unsigned pop_model[3];
  logic [NUM_IRQ-1:0] irq_status_model;
  logic [31:0] snap_model[3];
  logic irq_seen;

  function automatic logic [31:0] merge(input logic [31:0] old_value, input logic [31:0] data,
                                        input logic [3:0] strobe);
    logic [31:0] mask;
    for (int b = 0; b < 4; b++) mask[8*b+:8] = {8{strobe[b]}};
    return (old_value & ~mask) | (data & mask);
  endfunction

  function automatic bit is_egress_latency(input logic [15:0] addr);
    return addr >= 16'h0100 && addr < 16'h0100 + 32 * NP && (addr - 16'h0100) % 32 == 4;
  endfunction

  function automatic int unsigned model_enabled_ports();
    return model[16'h0C];
  endfunction

  task automatic model_reset();
    model.delete();
    for (int a = 0; a < 16'h0800; a += 4) begin
      info_t info;
      info = reg_info(16'(a));
      if (info.kind == K_RW || info.kind == K_PDCFG) model[a] = info.reset;
    end
    for (int a = 16'h3400; a < 16'h4000; a += 4) model[a] = unit_reset_value(16'(a));
    pop_model = '{default: 0};
    irq_status_model = '0;
    snap_model = '{default: 0};
  endtask

  // Status registers as the TB drives them
  function automatic logic [31:0] status_value(input logic [15:0] addr);
    logic [31:0] value;
    value = 0;
    case (addr)
      16'h40: value = snap_model[0];
      16'h44: value = snap_model[1];
      16'h48: value = snap_model[2];
      16'h70: value = 32'(irq_status_model);
      16'h80: for (int p = 0; p < NP; p++) value[p] = port_up[p];
      16'h84: for (int p = 0; p < NP; p++) value[p] = as_capable[p];
      16'h88, 16'h8C, 16'h90, 16'h94:
      for (int p = 0; p < NP; p++) value[2*p+:2] = port_role[(addr-16'h88)/4][p];
      default: ;
    endcase
    return value;
  endfunction

  // Expected responses, filled in the cycle each request executes

  typedef struct {
    logic [15:0] addr;
    logic [31:0] data;
    logic [1:0] resp;
    bit check_data;
  } expect_t;

  expect_t read_expect[$];
  logic [1:0] write_expect[$];

  logic aw_seen;
  logic w_seen;
  logic [15:0] aw_seen_addr;
  logic [31:0] w_seen_data;
  logic [3:0] w_seen_strb;
  logic write_exec_next;
  logic read_exec_next;
  logic [15:0] ar_seen_addr;
  int unsigned load_pulses = 0;
  wc_time_t last_load_time;

  // Interrupt pulses the test asks for, applied in the cycle the W1C executes
  logic [NUM_IRQ-1:0] irq_set_at_exec;

  task automatic model_read(input logic [15:0] addr);
    info_t   info;
    expect_t e;
    info = reg_info(addr);
    e.addr = addr;
    e.resp = OKAY;
    e.check_data = 1'b1;
    e.data = 0;
    case (info.kind)
      K_NONE: e.resp = SLVERR;
      K_RW, K_PDCFG: e.data = model[addr];
      K_UREG: begin
        if (is_pop_word(addr)) e.data = pop_model[window_of(addr)]++;
        else e.data = model[addr];
      end
      K_CONST: e.data = info.reset;
      K_WO: e.data = 0;
      K_STATUS: begin
        if (addr >= 16'h1000 || addr == 16'h98 || addr == 16'h9C) e.check_data = 1'b0;
        else e.data = status_value(addr);
      end
      default: ;
    endcase
    read_expect.push_back(e);
  endtask

  task automatic model_write(input logic [15:0] addr, input logic [31:0] data,
                             input logic [3:0] strobe);
    info_t info;
    info = reg_info(addr);
    if (info.kind == K_NONE || (addr == 16'h38 && model_enabled_ports() != 0) ||
        (info.kind == K_UREG && strobe != 4'hF && strobe != 4'h0)) begin
      write_expect.push_back(SLVERR);
      return;
    end
    write_expect.push_back(OKAY);
    // EGRESS_LATENCY keeps its value while one-step is on or a load is in flight
    if (is_egress_latency(addr)) begin
      int port;
      port = (addr - 16'h0100) / 32;
      if (model[16'h64][port] || slot_loading[port]) return;
    end
    case (info.kind)
      K_RW: model[addr] = merge(model[addr], data, strobe) & info.mask;
      K_PDCFG: if (strobe[0]) model[addr] = {24'b0, data[7:0]};
      K_UREG: if (strobe == 4'hF && !is_pop_word(addr)) model[addr] = data;
      default: ;
    endcase
    if (addr == 16'h70) irq_status_model &= ~NUM_IRQ'(merge(0, data, strobe));
    if (addr == 16'h3C && strobe[0] && data[0]) begin
      snap_model[0] = now.sec[31:0];
      snap_model[1] = {16'b0, now.sec[47:32]};
      snap_model[2] = {2'b0, now.ns};
    end
  endtask

  // Execution monitor. A request executes in the cycle after its last
  // handshake, and reads in that cycle see the state before the writes.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_seen <= 1'b0;
      w_seen <= 1'b0;
      write_exec_next <= 1'b0;
      read_exec_next <= 1'b0;
    end else begin
      logic [NUM_IRQ-1:0] sets;

      if (irq !== |(irq_status_model & 32'(model[16'h74])))
        fail($sformatf("irq %b, model status %h enable %h", irq, irq_status_model, model[16'h74]));
      irq_seen <= irq;

      if (read_exec_next) model_read(ar_seen_addr);
      if (write_exec_next) model_write(aw_seen_addr, w_seen_data, w_seen_strb);

      sets = '0;
      for (int s = 0; s < NUM_IRQ_SRC; s++) sets |= irq_set[s];
      irq_status_model |= sets;

      read_exec_next <= arvalid && arready;
      if (arvalid && arready) ar_seen_addr <= araddr;

      write_exec_next <= 1'b0;
      if (awvalid && awready) aw_seen_addr <= awaddr;
      if (wvalid && wready) begin
        w_seen_data <= wdata;
        w_seen_strb <= wstrb;
      end
      if ((aw_seen || (awvalid && awready)) && (w_seen || (wvalid && wready))) begin
        write_exec_next <= 1'b1;
        aw_seen <= 1'b0;
        w_seen <= 1'b0;
      end else begin
        if (awvalid && awready) aw_seen <= 1'b1;
        if (wvalid && wready) w_seen <= 1'b1;
      end

      if (lclk_load_valid) begin
        load_pulses++;
        last_load_time = lclk_load_time;
      end
    end
  end

  // Drive the requested interrupt pulse into the execution cycle of a write
  always @(posedge clk) begin
    logic last_handshake;
    last_handshake = (aw_seen || (awvalid && awready)) && (w_seen || (wvalid && wready));
    irq_set[NUM_IRQ_SRC-1] <= last_handshake ? irq_set_at_exec : '0;
  end

  // Response checks
  always @(posedge clk) begin
    if (rst_n && rvalid && rready) begin
      expect_t e;
      if (read_expect.size() == 0) fail("read response with no request");
      else begin
        e = read_expect.pop_front();
        if (rresp !== e.resp)
          fail($sformatf("read %h resp %b, expected %b", e.addr, rresp, e.resp));
        if (e.check_data && rdata !== e.data)
          fail($sformatf("read %h data %h, expected %h", e.addr, rdata, e.data));
      end
    end
    if (rst_n && bvalid && bready) begin
      logic [1:0] r;
      if (write_expect.size() == 0) fail("write response with no request");
      else begin
        r = write_expect.pop_front();
        if (bresp !== r) fail($sformatf("write resp %b, expected %b", bresp, r));
      end
    end
  end

  // Readies while in reset and in the first cycle after
  logic rst_seen;
  always @(posedge clk) begin
    rst_seen <= rst_n;
    if (!rst_n || !rst_seen) begin
      if (awready || wready || arready) fail("ready high in reset or first cycle after");
      for (int s = 0; s < NUM_CNT_SRC; s++) if (cnt_ready[s]) fail("cnt_ready high in reset");
    end
    if (!rst_n && (bvalid || rvalid)) fail("response valid in reset");
  end

  // AXI4-Lite master

  int unsigned backpressure = 2;  // percent x 10 of cycles with ready low
  bit random_order = 1'b1;

  function automatic bit hold_ready();
    return $urandom_range(0, 9) < backpressure;
  endfunction

  task automatic send_aw(input logic [15:0] addr, input int delay);
    repeat (delay) @(posedge clk);
    awaddr  <= addr;
    awvalid <= 1'b1;
    do @(posedge clk); while (!awready);
    awvalid <= 1'b0;
    awaddr  <= 16'hx;
  endtask

  task automatic send_w(input logic [31:0] data, input logic [3:0] strobe, input int delay);
    repeat (delay) @(posedge clk);
    wdata  <= data;
    wstrb  <= strobe;
    wvalid <= 1'b1;
    do @(posedge clk); while (!wready);
    wvalid <= 1'b0;
    wdata  <= 32'hx;
  endtask

  task automatic axi_write(input logic [15:0] addr, input logic [31:0] data,
                           input logic [3:0] strobe = 4'hF, output logic [1:0] resp);
    int aw_delay;
    int w_delay;
    aw_delay = random_order ? $urandom_range(0, 3) : 0;
    w_delay  = random_order ? $urandom_range(0, 3) : 0;
    fork
      send_aw(addr, aw_delay);
      send_w(data, strobe, w_delay);
    join
    forever begin
      bready <= !hold_ready();
      @(posedge clk);
      if (bvalid && bready) break;
    end
    resp = bresp;
    bready <= 1'b0;
  endtask

  task automatic axi_read(input logic [15:0] addr, output logic [31:0] data,
                          output logic [1:0] resp);
    if (random_order) repeat ($urandom_range(0, 2)) @(posedge clk);
    araddr  <= addr;
    arvalid <= 1'b1;
    do @(posedge clk); while (!arready);
    arvalid <= 1'b0;
    araddr  <= 16'hx;
    forever begin
      rready <= !hold_ready();
      @(posedge clk);
      if (rvalid && rready) break;
    end
    data = rdata;
    resp = rresp;
    rready <= 1'b0;
  endtask

  task automatic write_ok(input logic [15:0] addr, input logic [31:0] data);
    logic [1:0] resp;
    axi_write(addr, data, 4'hF, resp);
  endtask

  task automatic read_value(input logic [15:0] addr, output logic [31:0] data);
    logic [1:0] resp;
    axi_read(addr, data, resp);
  endtask

  // Port-domain owners with random latency. Read data is taken when the
  // response leaves, as an owner reading through a RAM would.

  logic [7:0] owner_store[2][int];
  int unsigned owner_requests[2];

  task automatic owner_reset();
    for (int o = 0; o < 2; o++) begin
      owner_store[o].delete();
      for (int p = 0; p < NP; p++) begin
        for (int d = 0; d < ND; d++) begin
          for (int f = 0; f < 4; f++) owner_store[o][p*16+d*4+f] = f == 1 ? 8'hFD : 8'h00;
        end
      end
    end
  endtask

  for (genvar o = 0; o < 2; o++) begin : g_owner
    logic valid;
    wc_pdcfg_req_t request;
    logic ready;
    logic rsp_valid;
    wc_pdcfg_rsp_t rsp;
    int unsigned rsp_delay;
    int rsp_key;
    bit rsp_pending;

    if (o == 0) begin : g_bmca
      assign valid = bmca_pdcfg_valid;
      assign request = bmca_pdcfg;
      assign bmca_pdcfg_ready = ready;
      assign bmca_pdcfg_rsp_valid = rsp_valid;
      assign bmca_pdcfg_rsp = rsp;
    end else begin : g_msg
      assign valid = msg_pdcfg_valid;
      assign request = msg_pdcfg;
      assign msg_pdcfg_ready = ready;
      assign msg_pdcfg_rsp_valid = rsp_valid;
      assign msg_pdcfg_rsp = rsp;
    end

    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ready <= 1'b0;
        rsp_valid <= 1'b0;
        rsp <= '0;
        rsp_pending = 1'b0;
      end else begin
        rsp_valid <= 1'b0;
        if (rsp_pending) begin
          if (rsp_delay == 0) begin
            rsp_valid <= 1'b1;
            rsp.rdata <= owner_store[o][rsp_key];
            rsp_pending = 1'b0;
          end else rsp_delay--;
        end
        if (valid && ready) begin
          int key;
          owner_requests[o]++;
          key = int'(request.port) * 16 + int'(request.domain) * 4 + int'(request.field);
          if ((o == 0) != (request.field == PDF_DESIRED_ROLE))
            fail($sformatf("pdcfg field %0d sent to owner %0d", request.field, o));
          if (request.port >= NP || request.domain >= ND) fail("pdcfg context out of range");
          if (request.write) owner_store[o][key] = request.wdata;
          else begin
            if (rsp_pending) fail("second pdcfg read before the response");
            rsp_pending = 1'b1;
            rsp_delay = $urandom_range(0, 3);
            rsp_key = key;
          end
        end
        ready <= $urandom_range(0, 3) != 0;
      end
    end
  end

  // Models of the units behind the register windows, with random latency
  logic [31:0] unit_store[3][256];
  int unsigned unit_pops[3];
  int unsigned unit_requests[3];

  task automatic unit_reset();
    for (int w = 0; w < 3; w++) begin
      for (int i = 0; i < 256; i++)
      unit_store[w][i] = unit_reset_value(16'(16'h3400 + 16'h400 * w + 4 * i));
      unit_pops[w] = 0;
    end
  endtask

  for (genvar w = 0; w < 3; w++) begin : g_unit
    int unsigned rsp_delay;
    logic [7:0] rsp_addr;
    bit rsp_pending;

    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ureg_ready[w] <= 1'b0;
        ureg_rsp_valid[w] <= 1'b0;
        ureg_rsp[w] <= '0;
        rsp_pending = 1'b0;
      end else begin
        ureg_rsp_valid[w] <= 1'b0;
        if (rsp_pending) begin
          if (rsp_delay == 0) begin
            ureg_rsp_valid[w] <= 1'b1;
            if (rsp_addr == 8'hFF) ureg_rsp[w].rdata <= unit_pops[w]++;
            else ureg_rsp[w].rdata <= unit_store[w][rsp_addr];
            rsp_pending = 1'b0;
          end else rsp_delay--;
        end
        if (ureg_valid[w] && ureg_ready[w]) begin
          unit_requests[w]++;
          if (ureg[w].write) begin
            if (ureg[w].addr != 8'hFF) unit_store[w][ureg[w].addr] = ureg[w].wdata;
          end else begin
            if (rsp_pending) fail("second window read before the response");
            rsp_pending = 1'b1;
            rsp_delay = $urandom_range(0, 3);
            rsp_addr = ureg[w].addr;
          end
        end
        ureg_ready[w] <= $urandom_range(0, 3) != 0;
      end
    end
  end

  // Counter sources and model

  int unsigned count_model[256];
  int unsigned cleared_sum[256];
  logic [15:0] last_discard_model;
  bit traffic = 1'b0;
  bit hot_counters = 1'b0;
  int unsigned event_rate = 50;
  int unsigned fallback_rate = 0;
  int unsigned burst_left[NP];
  int unsigned burst_gap = 30;
  int unsigned directed_left[NUM_CNT_SRC];
  wc_cnt_evt_t directed_event;

  // Servo and time I/O events count by reason in the block counters 250 to 252
  function automatic int counter_of(input int source, input wc_cnt_evt_t e);
    int c;
    if (source == EVT_SRC_SERVO || source == EVT_SRC_TIO) begin
      if (e.reason == RSN_STEP) return 250;
      if (e.reason == RSN_EVENT_OVERFLOW) return 251;
      return 252;
    end
    case (e.msg_type)
      4'h0: c = 0;
      4'h8: c = 1;
      4'h2: c = 2;
      4'h3: c = 3;
      4'hA: c = 4;
      4'hB: c = 5;
      4'hC: c = 6;
      default: c = 7;
    endcase
    return 24 * int'(e.port) + 8 * int'(e.kind) + c;
  endfunction

  function automatic wc_cnt_evt_t random_event();
    wc_cnt_evt_t e;
    logic [3:0] types[12] = '{
        4'h0,
        4'h8,
        4'h2,
        4'h3,
        4'hA,
        4'hB,
        4'hC,
        4'h1,
        4'h9,
        4'hD,
        4'h5,
        4'hF
    };
    e.port = PORT_W'($urandom_range(0, NP - 1));
    e.kind = wc_cnt_kind_e'($urandom_range(0, 2));
    e.msg_type = types[$urandom_range(0, 11)];
    e.reason = wc_cnt_reason_e'($urandom_range(0, 31));
    if (hot_counters) begin
      e.port = PORT_W'($urandom_range(0, 1));
      e.kind = CNT_RX;
      e.msg_type = $urandom_range(0, 1) ? 4'h0 : 4'h8;
    end
    return e;
  endfunction

  task automatic counters_reset_model();
    count_model = '{default: 0};
    cleared_sum = '{default: 0};
    last_discard_model = '0;
  endtask

  for (genvar s = 0; s < NUM_CNT_SRC; s++) begin : g_source
    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        cnt_valid[s] <= 1'b0;
        cnt[s] <= '0;
      end else begin
        logic taken;
        taken = cnt_valid[s] && cnt_ready[s];
        if (taken) begin
          count_model[counter_of(s, cnt[s])]++;
          if (cnt[s].kind == CNT_DISCARD && s != EVT_SRC_SERVO && s != EVT_SRC_TIO)
            last_discard_model = {cnt[s].port, cnt[s].msg_type, 3'b000, cnt[s].reason};
        end
        if (!cnt_valid[s] || taken) begin
          if (directed_left[s] != 0) begin
            directed_left[s]--;
            cnt_valid[s] <= 1'b1;
            cnt[s] <= directed_event;
          end else if (traffic && $urandom_range(0, 99) < event_rate) begin
            cnt_valid[s] <= 1'b1;
            cnt[s] <= random_event();
          end else cnt_valid[s] <= 1'b0;
        end
      end
    end
  end

  // Round robin: no source is taken twice while another one waits
  int unsigned taken_while_waiting[NUM_CNT_SRC][NUM_CNT_SRC];
  always @(posedge clk) begin
    for (int s = 0; s < NUM_CNT_SRC; s++) begin
      if (!rst_n || !cnt_valid[s] || cnt_ready[s]) begin
        for (int j = 0; j < NUM_CNT_SRC; j++) taken_while_waiting[s][j] = 0;
      end else begin
        for (int j = 0; j < NUM_CNT_SRC; j++) begin
          if (j != s && cnt_valid[j] && cnt_ready[j]) begin
            taken_while_waiting[s][j]++;
            if (taken_while_waiting[s][j] == 2)
              fail($sformatf("source %0d taken twice while source %0d waits", j, s));
          end
        end
      end
    end
  end

  for (genvar p = 0; p < NP; p++) begin : g_fallback
    int unsigned quiet;
    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        fallback_pulse[p] <= 1'b0;
        quiet = 0;
      end else begin
        fallback_pulse[p] <= 1'b0;
        if (quiet != 0) quiet--;
        else if (burst_left[p] != 0) begin
          fallback_pulse[p] <= 1'b1;
          count_model[240+p]++;
          burst_left[p]--;
          quiet = burst_gap;
        end else if (traffic && $urandom_range(0, 99) < fallback_rate) begin
          fallback_pulse[p] <= 1'b1;
          count_model[240+p]++;
          quiet = 300;
        end
      end
    end
  end

  // Other interrupt sources raise random pulses while irq_traffic is set
  bit irq_traffic = 1'b0;
  for (genvar s = 0; s < NUM_IRQ_SRC - 1; s++) begin : g_irq_source
    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) irq_set[s] <= '0;
      else if (irq_traffic && $urandom_range(0, 99) < 3)
        irq_set[s] <= NUM_IRQ'(1) << $urandom_range(0, NUM_IRQ - 1);
      else irq_set[s] <= '0;
    end
  end

  // Reset

  task automatic idle_master();
    awvalid <= 1'b0;
    wvalid  <= 1'b0;
    arvalid <= 1'b0;
    bready  <= 1'b0;
    rready  <= 1'b0;
    awaddr  <= '0;
    wdata   <= '0;
    wstrb   <= '0;
    araddr  <= '0;
  endtask

  task automatic apply_reset(input int cycles);
    #0.37 rst_n = 1'b0;
    idle_master();
    read_expect.delete();
    write_expect.delete();
    model_reset();
    owner_reset();
    unit_reset();
    counters_reset_model();
    irq_set_at_exec = '0;
    repeat (cycles) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic wait_quiet(input int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic wait_counters_ready();
    logic [31:0] value;
    do read_value(16'h009C, value); while (value[1]);
  endtask

  // Tests

  task automatic check_regs_image();
    if (regs.cmlds_enable !== model[16'h08][0]) fail("regs.cmlds_enable");
    for (int p = 0; p < NP; p++) begin
      if (regs.port_enable[p] !== model[16'h0C][p]) fail("regs.port_enable");
      if (regs.ingress_latency[p] !== model[16'h100+32*p]) fail("regs.ingress_latency");
      if (regs.egress_latency[p] !== model[16'h104+32*p]) fail("regs.egress_latency");
      if (regs.log_pdelay_interval[p] !== model[16'h108+32*p][7:0])
        fail("regs.log_pdelay_interval");
    end
    for (int d = 0; d < ND; d++) begin
      if (regs.domain_enable[d] !== model[16'h10][d]) fail("regs.domain_enable");
      if (regs.external_port_config[d] !== model[16'h14][d]) fail("regs.external_port_config");
      if (regs.domain_number[d] !== model[16'h60][8*d+:8]) fail("regs.domain_number");
    end
    if (regs.clock_identity !== {model[16'h1C], model[16'h18]}) fail("regs.clock_identity");
    if (regs.mac_base !== {model[16'h24][15:0], model[16'h20]}) fail("regs.mac_base");
    if (regs.lclk_increment !== model[16'h28][23:0]) fail("regs.lclk_increment");
    if (regs.mean_link_delay_threshold !== model[16'h50]) fail("regs.mean_link_delay_threshold");
    if ({regs.pdelay_holdoff_intervals, regs.allowed_faults, regs.allowed_lost_responses}
        !== model[16'h54])
      fail("regs pdelay fields");
    if ({regs.follow_up_timeout_log, regs.announce_receipt_timeout, regs.sync_receipt_timeout}
        !== model[16'h58][23:0])
      fail("regs timeout fields");
    for (int p = 0; p < NP; p++)
      if (regs.one_step_enable[p] !== model[16'h64][p]) fail("regs.one_step_enable");
    if (regs.gptp_capable_receipt_timeout !== model[16'h68][7:0])
      fail("regs.gptp_capable_receipt_timeout");
    if (32'(regs.time_bus_domain) !== model[16'h6C]) fail("regs.time_bus_domain");
    for (int d = 0; d < ND; d++) begin
      if ({regs.priority2[d], regs.clock_accuracy[d], regs.clock_class[d], regs.priority1[d]}
          !== model[16'hA0+8*d])
        fail($sformatf("regs priority fields of domain %0d", d));
      if ({regs.time_source[d], regs.offset_scaled_log_variance[d]} !== model[16'hA4+8*d][23:0])
        fail($sformatf("regs clock quality of domain %0d", d));
    end
  endtask

  task automatic set_status_inputs();
    for (int p = 0; p < NP; p++) begin
      port_up[p] = 1'($urandom);
      as_capable[p] = 1'($urandom);
    end
    port_role = '0;
    for (int d = 0; d < ND; d++) for (int p = 0; p < NP; p++) port_role[d][p] = 2'($urandom);
  endtask

  // Every mapped address and a set of unmapped ones
  task automatic all_addresses(output logic [15:0] list[$]);
    list.delete();
    for (int a = 0; a < 16'h0800; a += 4) begin
      info_t info;
      info = reg_info(16'(a));
      if (info.kind != K_NONE) list.push_back(16'(a));
    end
    for (int w = 0; w < 3; w++) begin
      for (int i = 0; i < 256; i += 17) list.push_back(16'(16'h3400 + 16'h400 * w + 4 * i));
      list.push_back(16'(16'h3400 + 16'h400 * w + 4 * 255));
      list.push_back(16'(16'h3400 + 16'h400 * w + 4 * 254));
    end
    list.push_back(16'h004C);
    list.push_back(16'h007C);
    list.push_back(16'h3402);
    list.push_back(16'h33FC);
    list.push_back(16'h0078);
    list.push_back(16'h00C0);
    list.push_back(16'h0002);
    list.push_back(16'h00FC);
    list.push_back(16'h010C);
    list.push_back(16'(16'h0100 + 32 * NP));
    list.push_back(16'(16'h0400 + 64 * NP));
    list.push_back(16'h0801);
    list.push_back(16'h0FFC);
    list.push_back(16'(16'h1000 + 4 * 24 * NP));
    list.push_back(16'h13FC);
    list.push_back(16'h3000);
    list.push_back(16'hFFFC);
    if (ND < 4) begin
      list.push_back(16'h0094);
      list.push_back(16'h00B8);
      list.push_back(16'(16'h0400 + 16 * (ND)));
    end
  endtask

  task automatic test_reset_values();
    logic [15:0] list  [$];
    logic [31:0] value;
    set_status_inputs();
    all_addresses(list);
    foreach (list[i]) if (list[i] < 16'h1000) read_value(list[i], value);
    wait_counters_ready();
    for (int i = 0; i < 256; i++) begin
      info_t info;
      info = reg_info(16'(16'h1000 + 4 * i));
      if (info.kind != K_NONE) begin
        read_value(16'(16'h1000 + 4 * i), value);
        if (value !== 0) fail($sformatf("counter %0d reset value %h", i, value));
      end
    end
    read_value(16'h0098, value);
    if (value !== 0) fail("LAST_DISCARD reset value");
    check_regs_image();
  endtask

  task automatic test_read_write();
    logic [15:0] list  [$];
    logic [31:0] value;
    logic [ 1:0] resp;
    set_status_inputs();
    all_addresses(list);
    for (int round = 0; round < 2; round++) begin
      foreach (list[i]) begin
        if (list[i] == 16'h38 || list[i] == 16'h3C || list[i] == 16'h70 || list[i] == 16'h9C)
          continue;
        axi_write(list[i], $urandom, round == 0 ? 4'hF : 4'($urandom), resp);
        read_value(list[i], value);
      end
    end
    wait_quiet(4);
    check_regs_image();
  endtask

  task automatic test_lclk();
    logic [1:0] resp;
    logic [31:0] value;
    int unsigned pulses;
    write_ok(16'h000C, 0);
    write_ok(16'h002C, 32'h1234_5678);
    write_ok(16'h0030, 32'h0000_9ABC);
    write_ok(16'h0034, 32'h2345_6789);
    pulses = load_pulses;
    axi_write(16'h0038, 1, 4'hF, resp);
    wait_quiet(3);
    if (load_pulses != pulses + 1) fail("LCLK_LOAD did not pulse once");
    if (last_load_time !== {48'h9ABC_1234_5678, 30'h2345_6789, 16'h0}) fail("LCLK_LOAD time");
    axi_write(16'h0038, 0, 4'hF, resp);
    wait_quiet(3);
    if (load_pulses != pulses + 1) fail("LCLK_LOAD pulsed on a zero write");
    write_ok(16'h000C, 32'h1 << (NP - 1));
    axi_write(16'h0038, 1, 4'hF, resp);
    wait_quiet(3);
    if (load_pulses != pulses + 1) fail("LCLK_LOAD pulsed while a port is enabled");
    write_ok(16'h000C, 0);
    write_ok(16'h003C, 1);
    read_value(16'h0040, value);
    read_value(16'h0044, value);
    read_value(16'h0048, value);
  endtask

  // A read and a write whose last handshakes fall in one cycle
  task automatic same_cycle(input logic [15:0] addr, input logic [31:0] data);
    logic [31:0] old_value;
    kind_e kind;
    kind = reg_info(addr).kind;
    old_value = (kind == K_RW || kind == K_PDCFG || (kind == K_UREG && !is_pop_word(addr))) ?
        model[addr] : 32'h0;
    @(posedge clk);
    while (!(awready && wready && arready)) @(posedge clk);
    awaddr  <= addr;
    awvalid <= 1'b1;
    wdata   <= data;
    wstrb   <= 4'hF;
    wvalid  <= 1'b1;
    araddr  <= addr;
    arvalid <= 1'b1;
    @(posedge clk);
    if (!(awready && wready && arready)) fail("same-cycle handshake not taken together");
    awvalid <= 1'b0;
    wvalid  <= 1'b0;
    arvalid <= 1'b0;
    bready  <= 1'b1;
    rready  <= 1'b1;
    fork
      begin
        do @(posedge clk); while (!bvalid);
      end
      begin
        do @(posedge clk); while (!rvalid);
        if ((kind == K_RW || kind == K_PDCFG || (kind == K_UREG && !is_pop_word(
                addr
            ))) && rdata !== old_value)
          fail($sformatf("same-cycle read of %h: %h, old value %h", addr, rdata, old_value));
        if ((kind == K_RW || kind == K_PDCFG || (kind == K_UREG && !is_pop_word(
                addr
            ))) && old_value === model[addr])
          fail($sformatf("same-cycle write to %h did not change the model", addr));
      end
    join
    bready <= 1'b0;
    rready <= 1'b0;
    @(posedge clk);
  endtask

  task automatic test_simultaneous();
    write_ok(16'h0064, 0);
    same_cycle(16'h0050, 32'hA5A5_0001);
    same_cycle(16'h0104, 32'h0BAD_F00D);
    same_cycle(16'h0404, 32'h0000_0011);
    same_cycle(16'h0400, 32'h0000_0002);
    same_cycle(16'(16'h0400 + 16 * (4 * (NP - 1) + ND - 1) + 8), 32'h33);
    same_cycle(16'h004C, 32'h1);
    same_cycle(16'h3404, 32'hC0FF_EE01);
    same_cycle(16'h3A00, 32'h1234_5678);
    same_cycle(16'h3FF8, 32'h8765_4321);
    same_cycle(16'h0068, 32'h0000_0011);
    // Concurrent random streams
    fork
      repeat (300) begin
        logic [15:0] list [$];
        logic [ 1:0] resp;
        all_addresses(list);
        begin
          logic [15:0] a;
          a = list[$urandom_range(0, list.size()-1)];
          if (a inside {16'h38, 16'h3C, 16'h70, 16'h9C}) a = 16'h50;
          axi_write(a, $urandom, 4'($urandom), resp);
        end
      end
      repeat (300) begin
        logic [15:0] list  [$];
        logic [31:0] value;
        all_addresses(list);
        read_value(list[$urandom_range(0, list.size()-1)], value);
      end
    join
    wait_quiet(8);
    check_regs_image();
  endtask

  // EGRESS_LATENCY writes while the port's ONE_STEP_ENABLE bit is set are
  // ignored, whatever the strobes, and take effect again once it is cleared
  task automatic test_latency_hold();
    logic [31:0] value;
    logic [31:0] held[NP];
    logic [31:0] enable;
    logic [1:0] resp;
    write_ok(16'h0064, 0);
    for (int p = 0; p < NP; p++) begin
      held[p] = 32'h1000_0000 + 32'(p * 32'h0101);
      write_ok(16'(16'h0104 + 32 * p), held[p]);
    end

    // Every other port in one-step, then each port by itself
    for (int round = 0; round < NP + 1; round++) begin
      enable = round == 0 ? 32'h5555_5555 & bits(NP) : 32'h1 << (round - 1);
      write_ok(16'h0064, enable);
      for (int p = 0; p < NP; p++) begin
        logic [31:0] data;
        logic [ 3:0] strobe;
        data   = $urandom;
        strobe = round == 0 ? 4'hF : 4'($urandom_range(1, 15));
        axi_write(16'(16'h0104 + 32 * p), data, strobe, resp);
        if (resp !== OKAY) fail($sformatf("port %0d latency write response %b", p, resp));
        if (!enable[p]) held[p] = merge(held[p], data, strobe);
        read_value(16'(16'h0104 + 32 * p), value);
        if (value !== held[p])
          fail($sformatf("port %0d latency %h, expected %h", p, value, held[p]));
      end
      wait_quiet(4);
      for (int p = 0; p < NP; p++) begin
        if (regs.egress_latency[p] !== held[p])
          fail($sformatf("port %0d latency image %h", p, regs.egress_latency[p]));
      end
    end

    // With one-step off, a load still in flight holds the value too
    write_ok(16'h0064, 0);
    for (int round = 0; round < 4; round++) begin
      @(negedge clk);
      for (int p = 0; p < NP; p++) slot_loading[p] = round == 0 ? p % 2 == 1 : 1'($urandom);
      for (int p = 0; p < NP; p++) begin
        logic [31:0] data;
        data = $urandom;
        axi_write(16'(16'h0104 + 32 * p), data, 4'hF, resp);
        if (!slot_loading[p]) held[p] = data;
        read_value(16'(16'h0104 + 32 * p), value);
        if (value !== held[p])
          fail($sformatf("port %0d latency %h, expected %h (load)", p, value, held[p]));
      end
    end
    @(negedge clk);
    slot_loading = '{default: 1'b0};

    // The same write is taken once the bit is cleared
    write_ok(16'h0064, 0);
    axi_write(16'h0104, 32'hCAFE_0001, 4'hF, resp);
    read_value(16'h0104, value);
    if (value !== 32'hCAFE_0001) fail($sformatf("EGRESS_LATENCY after one-step off: %h", value));
    wait_quiet(4);
    check_regs_image();
  endtask

  task automatic check_counters_exact();
    logic [31:0] value;
    wait_quiet(40);
    for (int i = 0; i < 256; i++) begin
      if (reg_info(16'(16'h1000 + 4 * i)).kind == K_NONE) continue;
      read_value(16'(16'h1000 + 4 * i), value);
      if (value + cleared_sum[i] !== count_model[i])
        fail($sformatf(
             "counter %0d: %0d + cleared %0d, model %0d", i, value, cleared_sum[i], count_model[i]
             ));
    end
    read_value(16'h0098, value);
    if (value[15:0] !== last_discard_model)
      fail($sformatf("LAST_DISCARD %h, model %h", value, last_discard_model));
  endtask

  task automatic counter_traffic(input int cycles, input bit clears);
    traffic = 1'b1;
    fork
      wait_quiet(cycles);
      if (clears) begin
        repeat (cycles / 40) begin
          int i;
          logic [31:0] value;
          i = hot_counters ? $urandom_range(0, 1) * 24 + $urandom_range(0, 1) :
              $urandom_range(0, 24 * NP - 1);
          read_value(16'(16'h2000 + 4 * i), value);
          cleared_sum[i] += value;
        end
      end
    join
    traffic = 1'b0;
    wait_quiet(20);
  endtask

  task automatic test_counters();
    wait_counters_ready();
    event_rate = 50;
    fallback_rate = 2;
    hot_counters = 1'b0;
    counter_traffic(3000, 1'b1);
    check_counters_exact();
    // Every source on the same few counters, back to back
    event_rate   = 100;
    hot_counters = 1'b1;
    counter_traffic(2000, 1'b1);
    check_counters_exact();
    // Same counter from every source at once, eight times each
    directed_event = '{
        port: PORT_W'(NP - 1),
        msg_type: 4'hB,
        kind: CNT_DISCARD,
        reason: RSN_TYPE
    };
    for (int s = 0; s < NUM_CNT_SRC; s++) directed_left[s] = 8;
    wait_quiet(120);
    check_counters_exact();
    if (count_model[24*(NP-1)+16+5] < 8 * (NUM_CNT_SRC - 2) || count_model[252] < 16)
      fail("directed events not all sent");
    // Clear all
    hot_counters = 1'b0;
    write_ok(16'h009C, 1);
    wait_counters_ready();
    begin
      logic [15:0] kept;
      kept = last_discard_model;
      counters_reset_model();
      last_discard_model = kept;
    end
    check_counters_exact();
    // Traffic after a clear
    event_rate = 30;
    counter_traffic(500, 1'b0);
    check_counters_exact();
  endtask

  // Fallbacks of every port at the 10G frame rate, started right after a clear
  task automatic test_fallback_clear();
    logic [15:0] kept;
    wait_counters_ready();
    kept = last_discard_model;
    counters_reset_model();
    last_discard_model = kept;
    write_ok(16'h009C, 1);
    for (int p = 0; p < NP; p++) burst_left[p] = 9;
    for (int p = 0; p < NP; p++) wait (burst_left[p] == 0);
    wait_counters_ready();
    check_counters_exact();
    for (int p = 0; p < NP; p++)
      if (count_model[240+p] != 9) fail($sformatf("port %0d sent %0d fallbacks", p, count_model[240+p]));
  endtask

  task automatic test_irq();
    logic [31:0] value;
    logic [ 1:0] resp;
    write_ok(16'h0074, bits(NUM_IRQ));
    irq_traffic = 1'b1;
    repeat (60) begin
      read_value(16'h0070, value);
      axi_write(16'h0070, $urandom, 4'($urandom), resp);
      if ($urandom_range(0, 3) == 0) write_ok(16'h0074, $urandom);
    end
    irq_traffic = 1'b0;
    wait_quiet(4);
    // A set in the execution cycle of its own clear wins
    for (int b = 0; b < NUM_IRQ; b++) begin
      irq_set_at_exec = NUM_IRQ'(1) << b;
      write_ok(16'h0070, bits(NUM_IRQ));
      irq_set_at_exec = '0;
      wait_quiet(2);
      read_value(16'h0070, value);
      if (value !== (32'd1 << b)) fail($sformatf("set/clear race bit %0d: status %h", b, value));
      write_ok(16'h0070, bits(NUM_IRQ));
      read_value(16'h0070, value);
      if (value !== 0) fail("W1C did not clear");
    end
    write_ok(16'h0074, 0);
  endtask

  // Reset in the middle of requests, then an access in the first cycle after
  task automatic test_reset_midway();
    logic [15:0] first_addr;
    logic [31:0] value;
    logic [ 1:0] resp;
    for (int round = 0; round < 6; round++) begin
      traffic = 1'b1;
      event_rate = 40;
      write_ok(16'h0050, 32'h1111_0000 + round);
      fork
        begin
          logic [1:0] r;
          axi_write(16'(round[2] ? 16'h3804 : round[0] ? 16'h0404 : 16'h0054), $urandom, 4'hF, r);
        end
        begin
          logic [31:0] v;
          read_value(16'(round[2] ? 16'h3C08 : round[1] ? 16'h0400 : 16'h1000 + 4 * round), v);
        end
        begin
          repeat ($urandom_range(1, 6)) @(posedge clk);
        end
      join_any
      disable fork;
      traffic = 1'b0;
      apply_reset($urandom_range(1, 4));
      // First cycle after reset: valid on every channel at once, to a flop
      // register or to a unit window
      first_addr = round[2] ? 16'h3404 : 16'h0050;
      awaddr  <= first_addr;
      awvalid <= 1'b1;
      wdata   <= 32'h0000_1234;
      wstrb   <= 4'hF;
      wvalid  <= 1'b1;
      araddr  <= first_addr;
      arvalid <= 1'b1;
      bready  <= 1'b1;
      rready  <= 1'b1;
      @(posedge clk);
      if (awready || wready || arready) fail("ready in the first cycle after reset");
      fork
        begin
          while (!awready) @(posedge clk);
          awvalid <= 1'b0;
        end
        begin
          while (!wready) @(posedge clk);
          wvalid <= 1'b0;
        end
        begin
          while (!arready) @(posedge clk);
          arvalid <= 1'b0;
        end
      join
      fork
        while (!(bvalid && bready)) @(posedge clk);
        while (!(rvalid && rready)) @(posedge clk);
      join
      bready <= 1'b0;
      rready <= 1'b0;
      wait_quiet(2);
      read_value(first_addr, value);
      if (value !== 32'h0000_1234) fail($sformatf("write to %h after reset lost", first_addr));
      read_value(16'h0054, value);
      wait_counters_ready();
      counter_traffic(200, 1'b0);
      check_counters_exact();
    end
  endtask

  initial begin
    string name;
    idle_master();
    set_status_inputs();
    for (int s = 0; s < NUM_CNT_SRC; s++) cnt_valid[s] = 1'b0;
    now = '0;
    if (!$value$plusargs("TEST=%s", name)) name = "all";
    apply_reset(5);
    @(posedge clk);

    if (name == "regs" || name == "all") begin
      test_reset_values();
      test_read_write();
      test_lclk();
    end
    if (name == "axil" || name == "all") begin
      backpressure = 5;
      test_simultaneous();
      backpressure = 2;
    end
    if (name == "latency_hold" || name == "all") test_latency_hold();
    if (name == "counters" || name == "all") test_counters();
    if (name == "fallback_clear" || name == "all") test_fallback_clear();
    if (name == "irq" || name == "all") test_irq();
    if (name == "reset" || name == "all") test_reset_midway();

    wait_quiet(10);
    if (read_expect.size() != 0 || write_expect.size() != 0) fail("responses missing at the end");
    if ((name == "regs" || name == "axil" || name == "all") &&
        (owner_requests[0] == 0 || owner_requests[1] == 0))
      fail("a pdcfg owner saw no request");
    if ((name == "regs" || name == "axil" || name == "all") &&
        (unit_requests[0] == 0 || unit_requests[1] == 0 || unit_requests[2] == 0))
      fail("a unit window saw no request");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
