// AXI4-Lite register block. Flop registers, the register image and the
// interrupt status live in wc_csr_regs and the message counters in
// wc_csr_cnt. Settings held by other units are reached over one channel per
// unit: the pdcfg channels of wc_bmca and wc_msg, and the register windows of
// wc_servo, wc_vclk and wc_tio. The read and write paths are independent,
// each with one transaction in flight, and a read executed in the same cycle
// as a write sees the value from before the write.
module wc_csr
  import wc_pkg::*;
  import wc_csr_pkg::*;
#(
    parameter wc_cfg_t CFG = WC_CFG_PRODUCT,
    parameter type pdcfg_req_t = wc_pdcfg_req_t,
    parameter type pdcfg_rsp_t = wc_pdcfg_rsp_t,
    parameter type ureg_req_t = wc_ureg_req_t,
    parameter type ureg_rsp_t = wc_ureg_rsp_t,
    parameter type cnt_evt_t = wc_cnt_evt_t,
    localparam int unsigned NP = CFG.num_ports,
    localparam int unsigned ND = CFG.num_domains
) (
    input logic clk,
    input logic rst_n,

    // AXI4-Lite slave
    input  logic [ADDR_W-1:0] s_axil_awaddr,
    input  logic [       2:0] s_axil_awprot,
    input  logic              s_axil_awvalid,
    output logic              s_axil_awready,
    input  logic [DATA_W-1:0] s_axil_wdata,
    input  logic [       3:0] s_axil_wstrb,
    input  logic              s_axil_wvalid,
    output logic              s_axil_wready,
    output logic [       1:0] s_axil_bresp,
    output logic              s_axil_bvalid,
    input  logic              s_axil_bready,
    input  logic [ADDR_W-1:0] s_axil_araddr,
    input  logic [       2:0] s_axil_arprot,
    input  logic              s_axil_arvalid,
    output logic              s_axil_arready,
    output logic [DATA_W-1:0] s_axil_rdata,
    output logic [       1:0] s_axil_rresp,
    output logic              s_axil_rvalid,
    input  logic              s_axil_rready,

    output wc_regs_t regs,

    output logic     lclk_load_valid,
    output wc_time_t lclk_load_time,
    input  wc_time_t now,

    input  logic     cnt_valid     [NUM_CNT_SRC],
    input  cnt_evt_t cnt           [NUM_CNT_SRC],
    output logic     cnt_ready     [NUM_CNT_SRC],
    input  logic     fallback_pulse[         NP],

    input logic [NUM_IRQ-1:0] irq_set[NUM_IRQ_SRC],

    output logic       msg_pdcfg_valid,
    output pdcfg_req_t msg_pdcfg,
    input  logic       msg_pdcfg_ready,
    input  logic       msg_pdcfg_rsp_valid,
    input  pdcfg_rsp_t msg_pdcfg_rsp,

    output logic       bmca_pdcfg_valid,
    output pdcfg_req_t bmca_pdcfg,
    input  logic       bmca_pdcfg_ready,
    input  logic       bmca_pdcfg_rsp_valid,
    input  pdcfg_rsp_t bmca_pdcfg_rsp,

    output logic      servo_ureg_valid,
    output ureg_req_t servo_ureg,
    input  logic      servo_ureg_ready,
    input  logic      servo_ureg_rsp_valid,
    input  ureg_rsp_t servo_ureg_rsp,

    output logic      vclk_ureg_valid,
    output ureg_req_t vclk_ureg,
    input  logic      vclk_ureg_ready,
    input  logic      vclk_ureg_rsp_valid,
    input  ureg_rsp_t vclk_ureg_rsp,

    output logic      tio_ureg_valid,
    output ureg_req_t tio_ureg,
    input  logic      tio_ureg_ready,
    input  logic      tio_ureg_rsp_valid,
    input  ureg_rsp_t tio_ureg_rsp,

    input logic         port_up     [NP],
    input logic         as_capable  [NP],
    input wc_role_vec_t port_role,
    input logic         slot_loading[NP],

    output logic irq
);

  logic run;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) run <= 1'b0;
    else run <= 1'b1;
  end

  // Channel state per owner, indexed by owner_e. What is read by the held
  // owner index has an entry for every code of owner_e, the spare ones zero,
  // so that no read can pass the end.
  localparam int unsigned OWNER_SLOTS = 1 << $bits(owner_e);

  logic [ NUM_OWNERS-1:0] rd_wants;
  logic [ NUM_OWNERS-1:0] rd_waiting;
  logic [ NUM_OWNERS-1:0] wr_wants;
  logic [OWNER_SLOTS-1:0] rd_taken;
  logic [OWNER_SLOTS-1:0] wr_taken;
  logic [OWNER_SLOTS-1:0] rsp_valid;
  logic [     DATA_W-1:0] rsp_data   [OWNER_SLOTS];

  assign rd_taken[OWNER_SLOTS-1:NUM_OWNERS] = '0;
  assign wr_taken[OWNER_SLOTS-1:NUM_OWNERS] = '0;

  always_comb begin
    rsp_valid = '0;
    for (int o = 0; o < OWNER_SLOTS; o++) rsp_data[o] = '0;
    rsp_valid[OWNER_BMCA] = bmca_pdcfg_rsp_valid;
    rsp_valid[OWNER_MSG] = msg_pdcfg_rsp_valid;
    rsp_valid[OWNER_SERVO] = servo_ureg_rsp_valid;
    rsp_valid[OWNER_VCLK] = vclk_ureg_rsp_valid;
    rsp_valid[OWNER_TIO] = tio_ureg_rsp_valid;
    rsp_data[OWNER_BMCA] = DATA_W'(bmca_pdcfg_rsp.rdata);
    rsp_data[OWNER_MSG] = DATA_W'(msg_pdcfg_rsp.rdata);
    rsp_data[OWNER_SERVO] = servo_ureg_rsp.rdata;
    rsp_data[OWNER_VCLK] = vclk_ureg_rsp.rdata;
    rsp_data[OWNER_TIO] = tio_ureg_rsp.rdata;
  end

  // Write path
  typedef enum logic [1:0] {
    WR_IDLE,
    WR_OWNER,
    WR_RESP
  } wr_state_e;

  wr_state_e wr_state;
  logic aw_full;
  logic w_full;
  logic [ADDR_W-1:0] wr_addr;
  logic [DATA_W-1:0] wr_data;
  logic [3:0] wr_strb;
  reg_sel_t wr_sel;
  logic wr_exec;
  logic wr_local;
  logic wr_error;
  logic wr_to_owner;
  logic ports_enabled;
  owner_e wr_owner;
  logic [1:0] bresp;

  assign s_axil_awready = run && !aw_full && wr_state == WR_IDLE;
  assign s_axil_wready = run && !w_full && wr_state == WR_IDLE;
  assign s_axil_bvalid = wr_state == WR_RESP;
  assign s_axil_bresp = bresp;

  assign wr_sel = decode(wr_addr, NP, ND);
  assign wr_exec = wr_state == WR_IDLE && aw_full && w_full;

  // A window write carries no strobes, so only a whole word or no byte at all is accepted
  always_comb begin
    wr_error = wr_sel.id == REG_NONE || (wr_sel.id == REG_LCLK_LOAD && ports_enabled);
    if (wr_sel.id == REG_UREG && wr_strb != 4'hF && wr_strb != 4'h0) wr_error = 1'b1;
  end

  assign wr_local = wr_exec && !wr_error && !(wr_sel.id inside {REG_PDCFG, REG_UREG});

  // A port-domain write with byte 0 masked off has nothing to write
  assign wr_to_owner = wr_exec && !wr_error &&
      ((wr_sel.id == REG_PDCFG && wr_strb[0]) || (wr_sel.id == REG_UREG && wr_strb == 4'hF));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_full <= 1'b0;
      w_full <= 1'b0;
      wr_addr <= '0;
      wr_data <= '0;
      wr_strb <= '0;
      wr_owner <= OWNER_BMCA;
      wr_state <= WR_IDLE;
      bresp <= RESP_OKAY;
    end else begin
      if (s_axil_awvalid && s_axil_awready) begin
        aw_full <= 1'b1;
        wr_addr <= s_axil_awaddr;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        w_full  <= 1'b1;
        wr_data <= s_axil_wdata;
        wr_strb <= s_axil_wstrb;
      end

      unique case (wr_state)
        WR_IDLE: begin
          if (wr_exec) begin
            aw_full <= 1'b0;
            w_full <= 1'b0;
            bresp <= wr_error ? RESP_SLVERR : RESP_OKAY;
            wr_owner <= wr_sel.owner;
            wr_state <= wr_to_owner ? WR_OWNER : WR_RESP;
          end
        end
        WR_OWNER: begin
          if (wr_taken[wr_owner]) wr_state <= WR_RESP;
        end
        WR_RESP: begin
          if (s_axil_bready) wr_state <= WR_IDLE;
        end
        default: wr_state <= WR_IDLE;
      endcase
    end
  end

  // Read path
  typedef enum logic [2:0] {
    RD_IDLE,
    RD_EXEC,
    RD_COUNTER,
    RD_OWNER_REQ,
    RD_WAIT,
    RD_RESP
  } rd_state_e;

  rd_state_e rd_state;
  logic [ADDR_W-1:0] rd_addr;
  reg_sel_t rd_sel;
  owner_e rd_owner;
  logic [DATA_W-1:0] rdata;
  logic [1:0] rresp;
  logic [DATA_W-1:0] local_rdata;
  logic rd_to_owner;
  logic cnt_read_valid;
  logic cnt_read_ready;
  logic cnt_read_rsp_valid;
  logic [DATA_W-1:0] cnt_read_rsp_data;

  assign s_axil_arready = run && rd_state == RD_IDLE;
  assign s_axil_rvalid = rd_state == RD_RESP;
  assign s_axil_rdata = rdata;
  assign s_axil_rresp = rresp;
  assign rd_sel = decode(rd_addr, NP, ND);
  assign rd_to_owner = rd_sel.id inside {REG_PDCFG, REG_UREG};
  assign cnt_read_valid = rd_state == RD_COUNTER;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_state <= RD_IDLE;
      rd_addr <= '0;
      rd_owner <= OWNER_BMCA;
      rdata <= '0;
      rresp <= RESP_OKAY;
    end else begin
      unique case (rd_state)
        RD_IDLE: begin
          if (s_axil_arvalid && s_axil_arready) begin
            rd_addr  <= s_axil_araddr;
            rd_state <= RD_EXEC;
          end
        end
        RD_EXEC: begin
          rd_owner <= rd_sel.owner;
          rresp <= rd_sel.id == REG_NONE ? RESP_SLVERR : RESP_OKAY;
          rdata <= local_rdata;
          if (rd_sel.id == REG_COUNTER) rd_state <= RD_COUNTER;
          else if (rd_to_owner) rd_state <= RD_OWNER_REQ;
          else rd_state <= RD_RESP;
        end
        RD_COUNTER: begin
          if (cnt_read_ready) rd_state <= RD_WAIT;
        end
        RD_OWNER_REQ: begin
          if (rd_taken[rd_owner] && rsp_valid[rd_owner]) begin
            rdata <= rsp_data[rd_owner];
            rd_state <= RD_RESP;
          end else if (rd_taken[rd_owner]) begin
            rd_state <= RD_WAIT;
          end
        end
        RD_WAIT: begin
          if (rd_sel.id == REG_COUNTER && cnt_read_rsp_valid) begin
            rdata <= cnt_read_rsp_data;
            rd_state <= RD_RESP;
          end else if (rd_to_owner && rsp_valid[rd_owner]) begin
            rdata <= rsp_data[rd_owner];
            rd_state <= RD_RESP;
          end
        end
        RD_RESP: begin
          if (s_axil_rready) rd_state <= RD_IDLE;
        end
        default: rd_state <= RD_IDLE;
      endcase
    end
  end

  // Channel requests
  pdcfg_req_t wr_request;
  pdcfg_req_t rd_request;
  ureg_req_t  wr_ureg;
  ureg_req_t  rd_ureg;

  always_comb begin
    wr_request = '0;
    wr_request.write = 1'b1;
    wr_request.port = PORT_W'(wr_sel.index[CNT_INDEX_W-1:2]);
    wr_request.domain = wr_sel.index[1:0];
    wr_request.field = wr_sel.field;
    wr_request.wdata = wr_data[7:0];
    rd_request = '0;
    rd_request.write = 1'b0;
    rd_request.port = PORT_W'(rd_sel.index[CNT_INDEX_W-1:2]);
    rd_request.domain = rd_sel.index[1:0];
    rd_request.field = rd_sel.field;
    wr_ureg = '0;
    wr_ureg.write = 1'b1;
    wr_ureg.addr = wr_sel.index;
    wr_ureg.wdata = wr_data;
    rd_ureg = '0;
    rd_ureg.write = 1'b0;
    rd_ureg.addr = rd_sel.index;
  end

  always_comb begin
    for (int o = 0; o < NUM_OWNERS; o++) begin
      rd_wants[o]   = rd_state == RD_OWNER_REQ && rd_owner == owner_e'(o);
      rd_waiting[o] = rd_state == RD_WAIT && rd_to_owner && rd_owner == owner_e'(o);
      wr_wants[o]   = wr_state == WR_OWNER && wr_owner == owner_e'(o);
    end
  end

  wc_csr_chan #(
      .req_t(pdcfg_req_t)
  ) u_bmca_chan (
      .clk       (clk),
      .rst_n     (rst_n),
      .rd_wants  (rd_wants[OWNER_BMCA]),
      .rd_waiting(rd_waiting[OWNER_BMCA]),
      .rd_request(rd_request),
      .wr_wants  (wr_wants[OWNER_BMCA]),
      .wr_request(wr_request),
      .rd_taken  (rd_taken[OWNER_BMCA]),
      .wr_taken  (wr_taken[OWNER_BMCA]),
      .req_valid (bmca_pdcfg_valid),
      .req       (bmca_pdcfg),
      .req_ready (bmca_pdcfg_ready)
  );

  wc_csr_chan #(
      .req_t(pdcfg_req_t)
  ) u_msg_chan (
      .clk       (clk),
      .rst_n     (rst_n),
      .rd_wants  (rd_wants[OWNER_MSG]),
      .rd_waiting(rd_waiting[OWNER_MSG]),
      .rd_request(rd_request),
      .wr_wants  (wr_wants[OWNER_MSG]),
      .wr_request(wr_request),
      .rd_taken  (rd_taken[OWNER_MSG]),
      .wr_taken  (wr_taken[OWNER_MSG]),
      .req_valid (msg_pdcfg_valid),
      .req       (msg_pdcfg),
      .req_ready (msg_pdcfg_ready)
  );

  wc_csr_chan #(
      .req_t(ureg_req_t)
  ) u_servo_chan (
      .clk       (clk),
      .rst_n     (rst_n),
      .rd_wants  (rd_wants[OWNER_SERVO]),
      .rd_waiting(rd_waiting[OWNER_SERVO]),
      .rd_request(rd_ureg),
      .wr_wants  (wr_wants[OWNER_SERVO]),
      .wr_request(wr_ureg),
      .rd_taken  (rd_taken[OWNER_SERVO]),
      .wr_taken  (wr_taken[OWNER_SERVO]),
      .req_valid (servo_ureg_valid),
      .req       (servo_ureg),
      .req_ready (servo_ureg_ready)
  );

  wc_csr_chan #(
      .req_t(ureg_req_t)
  ) u_vclk_chan (
      .clk       (clk),
      .rst_n     (rst_n),
      .rd_wants  (rd_wants[OWNER_VCLK]),
      .rd_waiting(rd_waiting[OWNER_VCLK]),
      .rd_request(rd_ureg),
      .wr_wants  (wr_wants[OWNER_VCLK]),
      .wr_request(wr_ureg),
      .rd_taken  (rd_taken[OWNER_VCLK]),
      .wr_taken  (wr_taken[OWNER_VCLK]),
      .req_valid (vclk_ureg_valid),
      .req       (vclk_ureg),
      .req_ready (vclk_ureg_ready)
  );

  wc_csr_chan #(
      .req_t(ureg_req_t)
  ) u_tio_chan (
      .clk       (clk),
      .rst_n     (rst_n),
      .rd_wants  (rd_wants[OWNER_TIO]),
      .rd_waiting(rd_waiting[OWNER_TIO]),
      .rd_request(rd_ureg),
      .wr_wants  (wr_wants[OWNER_TIO]),
      .wr_request(wr_ureg),
      .rd_taken  (rd_taken[OWNER_TIO]),
      .wr_taken  (wr_taken[OWNER_TIO]),
      .req_valid (tio_ureg_valid),
      .req       (tio_ureg),
      .req_ready (tio_ureg_ready)
  );

  // Flop registers and interrupts
  logic cnt_clear_start;
  logic cnt_clear_busy;
  logic [15:0] last_discard;

  wc_csr_regs #(
      .CFG(CFG)
  ) u_regs (
      .clk            (clk),
      .rst_n          (rst_n),
      .wr_exec        (wr_local),
      .wr_sel         (wr_sel),
      .wr_data        (wr_data),
      .wr_strb        (wr_strb),
      .rd_sel         (rd_sel),
      .rd_data        (local_rdata),
      .regs           (regs),
      .ports_enabled  (ports_enabled),
      .lclk_load_valid(lclk_load_valid),
      .lclk_load_time (lclk_load_time),
      .now            (now),
      .cnt_clear_start(cnt_clear_start),
      .cnt_clear_busy (cnt_clear_busy),
      .last_discard   (last_discard),
      .irq_set        (irq_set),
      .port_up        (port_up),
      .as_capable     (as_capable),
      .port_role      (port_role),
      .slot_loading   (slot_loading),
      .irq            (irq)
  );

  // Counters
  wc_csr_cnt #(
      .CFG(CFG),
      .cnt_evt_t(cnt_evt_t)
  ) u_cnt (
      .clk           (clk),
      .rst_n         (rst_n),
      .cnt_valid     (cnt_valid),
      .cnt           (cnt),
      .cnt_ready     (cnt_ready),
      .fallback_pulse(fallback_pulse),
      .clear_start   (cnt_clear_start),
      .clear_busy    (cnt_clear_busy),
      .read_valid    (cnt_read_valid),
      .read_index    (rd_sel.index),
      .read_clear    (rd_sel.clear),
      .read_ready    (cnt_read_ready),
      .read_rsp_valid(cnt_read_rsp_valid),
      .read_rsp_data (cnt_read_rsp_data),
      .last_discard  (last_discard)
  );

  // Unused inputs
  logic unused;
  assign unused = ^{s_axil_awprot, s_axil_arprot, wr_sel.clear};

  // Assertions
`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  a_bvalid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ));
  a_rvalid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ));
  a_no_ready_first_cycle :
  assert property (@(posedge clk) !run |-> !s_axil_awready && !s_axil_wready && !s_axil_arready);
  a_one_write :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid |-> !aw_full);
  a_one_owner_request :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(rd_wants | rd_waiting));
  a_write_owner_index :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_state == WR_OWNER |-> 32'(wr_owner) < NUM_OWNERS);
  a_read_owner_index :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_state == RD_OWNER_REQ |-> 32'(rd_owner) < NUM_OWNERS);
  a_owner_response_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rsp_valid & ~(rd_taken | OWNER_SLOTS'(rd_waiting))) == '0);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
