// Receive dispatch. The drain moves the ten receive FIFOs into the receive
// frame buffer, two slots of twelve words per port in two 1R1W banks (even
// words in bank 0, odd words in bank 1). The parser takes complete frames from
// the slots, validates them and offers each message to its consumer from one
// output register, and every frame ends in exactly one counter event.
module wc_rx_dispatch
  import wc_pkg::*;
#(
    parameter wc_cfg_t CFG = WC_CFG_PRODUCT,
    parameter type rx_word_t = wc_rx_word_t,
    parameter type rx_msg_t = wc_rx_msg_t,
    parameter type pt_entry_t = wc_pt_entry_t,
    parameter type cnt_evt_t = wc_cnt_evt_t,
    localparam int unsigned NP = CFG.num_ports,
    localparam int unsigned NS = 2 * NP,
    localparam int unsigned SLOT_W = $clog2(NS)
) (
    input logic     clk,
    input logic     rst_n,
    input wc_regs_t regs,
    input logic     port_up[NP],

    input  logic     in_valid[NP],
    input  rx_word_t in_word [NP],
    output logic     in_ready[NP],

    output rx_msg_t msg,
    output logic    sync_valid,
    input  logic    sync_ready,
    output logic    pdelay_valid,
    input  logic    pdelay_ready,
    input  logic    pdelay_hold,
    output logic    bmca_valid,
    input  logic    bmca_ready,

    output logic      pt_valid,
    output pt_entry_t pt,

    output logic                   cnt_valid,
    output cnt_evt_t               cnt,
    input  logic                   cnt_ready,
    output logic     [NUM_IRQ-1:0] irq_set
);

  localparam int unsigned RAM_WORDS = 128;
  localparam int unsigned ADDR_W = $clog2(RAM_WORDS);

  // Slot table
  wc_rx_slot_e slot_state[NS];
  wc_rx_dest_e slot_dest[NS];
  logic newest[NP];
  logic start_valid;
  logic [SLOT_W-1:0] start_slot;
  wc_rx_dest_e start_dest;
  logic done_valid;
  logic [SLOT_W-1:0] done_slot;
  logic take_valid;
  logic [SLOT_W-1:0] take_slot;
  logic put_valid;
  logic [SLOT_W-1:0] put_slot;
  logic put_free;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < NS; s++) begin
        slot_state[s] <= RX_SLOT_FREE;
        slot_dest[s]  <= RX_TO_NONE;
      end
    end else begin
      for (int s = 0; s < NS; s++) begin
        if (start_valid && start_slot == SLOT_W'(s)) begin
          slot_state[s] <= RX_SLOT_FILL;
          slot_dest[s]  <= start_dest;
        end
        if (done_valid && done_slot == SLOT_W'(s)) begin
          slot_state[s] <= RX_SLOT_WAIT;
        end else if (!port_up[s>>1] && slot_state[s] == RX_SLOT_FILL) begin
          slot_state[s] <= RX_SLOT_FREE;
        end
        if (take_valid && take_slot == SLOT_W'(s)) begin
          slot_state[s] <= RX_SLOT_BUSY;
        end
        if (put_valid && put_slot == SLOT_W'(s)) begin
          slot_state[s] <= put_free ? RX_SLOT_FREE : RX_SLOT_WAIT;
        end
      end
    end
  end

  // Receive frame buffer
  logic ram_we;
  logic ram_wbank;
  logic [ADDR_W-1:0] ram_waddr;
  logic [63:0] ram_wdata;
  logic path_re;
  logic path_rbank;
  logic [ADDR_W-1:0] path_raddr;
  logic parse_re;
  logic [ADDR_W-1:0] parse_raddr;
  logic [63:0] ram_rdata[2];

  for (genvar b = 0; b < 2; b++) begin : g_bank
    wc_ram_1r1w #(
        .WORDS(RAM_WORDS),
        .WIDTH(64)
    ) u_bank (
        .clk  (clk),
        .we   (ram_we && ram_wbank == b[0]),
        .waddr(ram_waddr),
        .wdata(ram_wdata),
        .re   ((path_re && path_rbank == b[0]) || parse_re),
        .raddr(path_re ? path_raddr : parse_raddr),
        .rdata(ram_rdata[b])
    );
  end

  // Drain
  logic drop_valid;
  logic [PORT_W-1:0] drop_port;
  logic drop_ready;

  wc_rx_dispatch_drain #(
      .CFG(CFG),
      .rx_word_t(rx_word_t),
      .pt_entry_t(pt_entry_t)
  ) u_drain (
      .clk        (clk),
      .rst_n      (rst_n),
      .regs       (regs),
      .port_up    (port_up),
      .in_valid   (in_valid),
      .in_word    (in_word),
      .in_ready   (in_ready),
      .slot_state (slot_state),
      .slot_dest  (slot_dest),
      .newest     (newest),
      .start_valid(start_valid),
      .start_slot (start_slot),
      .start_dest (start_dest),
      .done_valid (done_valid),
      .done_slot  (done_slot),
      .ram_we     (ram_we),
      .ram_wbank  (ram_wbank),
      .ram_waddr  (ram_waddr),
      .ram_wdata  (ram_wdata),
      .path_re    (path_re),
      .path_rbank (path_rbank),
      .path_raddr (path_raddr),
      .ram_rdata  (ram_rdata),
      .pt_valid   (pt_valid),
      .pt         (pt),
      .drop_valid (drop_valid),
      .drop_port  (drop_port),
      .drop_ready (drop_ready)
  );

  // Parser
  logic evt_valid;
  cnt_evt_t evt;
  logic evt_ready;

  wc_rx_dispatch_parse #(
      .CFG(CFG),
      .rx_msg_t(rx_msg_t),
      .cnt_evt_t(cnt_evt_t)
  ) u_parse (
      .clk         (clk),
      .rst_n       (rst_n),
      .regs        (regs),
      .port_up     (port_up),
      .slot_state  (slot_state),
      .slot_dest   (slot_dest),
      .newest      (newest),
      .take_valid  (take_valid),
      .take_slot   (take_slot),
      .put_valid   (put_valid),
      .put_slot    (put_slot),
      .put_free    (put_free),
      .rd_block    (path_re),
      .rd_en       (parse_re),
      .rd_addr     (parse_raddr),
      .ram_rdata   (ram_rdata),
      .msg         (msg),
      .sync_valid  (sync_valid),
      .sync_ready  (sync_ready),
      .pdelay_valid(pdelay_valid),
      .pdelay_ready(pdelay_ready),
      .pdelay_hold (pdelay_hold),
      .bmca_valid  (bmca_valid),
      .bmca_ready  (bmca_ready),
      .evt_valid   (evt_valid),
      .evt         (evt),
      .evt_ready   (evt_ready)
  );

  // Counter events, parser first
  logic cnt_free;
  logic cnt_load;
  cnt_evt_t cnt_next;

  assign cnt_free   = !cnt_valid || cnt_ready;
  assign evt_ready  = cnt_free;
  assign drop_ready = cnt_free && !evt_valid;
  assign cnt_load   = cnt_free && (evt_valid || drop_valid);

  always_comb begin
    cnt_next = evt;
    if (!evt_valid) begin
      cnt_next = '0;
      cnt_next.port = drop_port;
      cnt_next.msg_type = 4'hF;
      cnt_next.kind = CNT_DISCARD;
      cnt_next.reason = RSN_LINK_DOWN;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_valid <= 1'b0;
      irq_set   <= '0;
    end else begin
      irq_set <= '0;
      if (cnt_load) begin
        cnt_valid <= 1'b1;
        irq_set[IRQ_RX_OVERFLOW] <= cnt_next.kind == CNT_DISCARD && cnt_next.reason == RSN_OVERFLOW;
      end else if (cnt_ready) begin
        cnt_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (cnt_load) cnt <= cnt_next;
  end

  // Assertions
`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  a_one_consumer :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {sync_valid, pdelay_valid, bmca_valid}
  ));
  a_sync_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      sync_valid && !sync_ready |=> !sync_valid || $stable(
      msg
  ));
  a_pdelay_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      pdelay_valid && !pdelay_ready |=> !pdelay_valid || $stable(
      msg
  ));
  a_bmca_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      bmca_valid && !bmca_ready |=> !bmca_valid || $stable(
      msg
  ));
  a_sync_types :
  assert property (@(posedge clk) disable iff (!rst_n)
      sync_valid |-> msg.msg_type inside {MSG_SYNC, MSG_FOLLOW_UP});
  a_pdelay_types :
  assert property (@(posedge clk) disable iff (!rst_n)
      pdelay_valid |-> msg.msg_type inside {MSG_PDELAY_REQ, MSG_PDELAY_RESP, MSG_PDELAY_RESP_FUP});
  a_bmca_types :
  assert property (@(posedge clk) disable iff (!rst_n)
      bmca_valid |-> msg.msg_type inside {MSG_ANNOUNCE, MSG_SIGNALING});
  // A Pdelay offer that wc_pdelay holds leaves only by its take or a link down
  a_pdelay_hold_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      pdelay_valid && pdelay_hold && !pdelay_ready && port_up[msg.port] |=> pdelay_valid);
  a_cnt_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      cnt_valid && !cnt_ready |=> cnt_valid && $stable(
      cnt
  ));
  for (genvar p = 0; p < NP; p++) begin : g_port_assert
    a_one_filling :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(slot_state[2*p] == RX_SLOT_FILL && slot_state[2*p+1] == RX_SLOT_FILL));
  end
  a_start_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_valid |-> slot_state[start_slot] == RX_SLOT_FREE);
  a_done_filling :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_valid |-> slot_state[done_slot] == RX_SLOT_FILL);

  logic [NP-1:0] ready_bits;
  always_comb begin
    for (int p = 0; p < NP; p++) ready_bits[p] = in_ready[p];
  end
  a_one_drain_word :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(ready_bits));
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
