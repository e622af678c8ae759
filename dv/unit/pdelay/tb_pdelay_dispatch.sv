// Peer delay unit behind the receive dispatch, with Sync traffic on the other ports
`timescale 1ps / 1ps
module tb_pdelay_dispatch;
  import wc_pkg::*;

  localparam int unsigned CLK_PS = 2222;
  localparam wc_cfg_t CFG = WC_CFG_PRODUCT;
  localparam int NP = CFG.num_ports;
  localparam logic [63:0] OWN_ID = 64'h0011_22FF_FE33_4455;
  localparam logic [63:0] PEER_ID = 64'hA0B0_C0FF_FE00_0000;
  localparam logic [15:0] OWN_SEQUENCE = 16'h1234;
  localparam logic [15:0] PEER_SEQUENCE = 16'h4242;

  // A minimum frame with preamble and gap is 84 byte times: 67.2 ns at 10G and
  // 672 ns at 1G, or 30 and 302 core cycles
  localparam int XGMII_FRAME_CYCLES = 30;
  localparam int GMII_FRAME_CYCLES = 302;
  localparam longint TRAFFIC_CYCLES = 40_000;

  // Bound for a burst of twelve messages per port (Sync, Follow_Up and
  // Announce of four domains) at the line rate. With the offer hold the
  // Pdelay_Resp is normally taken on its first offer. It can still be withdrawn
  // before its job starts, but only while a frame for another consumer waits,
  // and none waits once the last frame of the burst has arrived and been
  // parsed (about eleven cycles, nine from pick to offer). It is offered again
  // within one refusal of 64 cycles, is parsed and taken in its seventh offer
  // cycle, and the Pdelay_Req behind it is parsed, taken and converted for its
  // Pdelay_Resp.
  localparam int BURST_FRAMES = 12;
  localparam int PARSE_CYCLES = 11;
  localparam int BURST_BOUND = BURST_FRAMES * GMII_FRAME_CYCLES + PARSE_CYCLES + 64 +
      2 * (PARSE_CYCLES + 7) + 10;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #(CLK_PS / 2) clk = ~clk;

  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  int errors = 0;
  string traffic;

  // Receive dispatch
  wc_regs_t regs;
  logic port_up[NP];
  logic in_valid[NP];
  wc_rx_word_t in_word[NP];
  logic in_ready[NP];
  wc_rx_msg_t msg;
  logic sync_valid;
  logic pdelay_valid;
  logic pdelay_ready;
  logic pdelay_hold;
  logic bmca_valid;
  logic pt_valid;
  wc_pt_entry_t pt;
  logic dispatch_cnt_valid;
  wc_cnt_evt_t dispatch_cnt;
  logic [NUM_IRQ-1:0] dispatch_irq;

  wc_rx_dispatch #(
      .CFG(CFG)
  ) u_dispatch (
      .clk         (clk),
      .rst_n       (rst_n),
      .regs        (regs),
      .port_up     (port_up),
      .in_valid    (in_valid),
      .in_word     (in_word),
      .in_ready    (in_ready),
      .msg         (msg),
      .sync_valid  (sync_valid),
      .sync_ready  (1'b1),
      .pdelay_valid(pdelay_valid),
      .pdelay_ready(pdelay_ready),
      .pdelay_hold (pdelay_hold),
      .bmca_valid  (bmca_valid),
      .bmca_ready  (1'b1),
      .pt_valid    (pt_valid),
      .pt          (pt),
      .cnt_valid   (dispatch_cnt_valid),
      .cnt         (dispatch_cnt),
      .cnt_ready   (1'b1),
      .irq_set     (dispatch_irq)
  );

  // Peer delay unit
  logic tmr_valid;
  wc_tmr_evt_t tmr;
  logic tx_valid;
  wc_tx_req_t tx;
  logic rpt_valid;
  wc_tx_rpt_t rpt;
  logic rpt_ready;
  logic alu_req_valid;
  wc_alu_req_t alu_req;
  logic alu_rsp_valid;
  wc_alu_rsp_t alu_rsp;
  logic lookup_ready;
  logic lookup_rsp_valid;
  wc_pd_lookup_rsp_t lookup_rsp;
  logic as_capable[NP];
  logic pdelay_cnt_valid;
  wc_cnt_evt_t pdelay_cnt;
  logic [NUM_IRQ-1:0] pdelay_irq;

  wc_pdelay #(
      .CFG(CFG)
  ) u_pdelay (
      .clk             (clk),
      .rst_n           (rst_n),
      .regs            (regs),
      .port_up         (port_up),
      .rx_valid        (pdelay_valid),
      .rx              (msg),
      .rx_ready        (pdelay_ready),
      .rx_hold         (pdelay_hold),
      .tmr_valid       (tmr_valid),
      .tmr             (tmr),
      .tx_valid        (tx_valid),
      .tx              (tx),
      .tx_ready        (1'b1),
      .rpt_valid       (rpt_valid),
      .rpt             (rpt),
      .rpt_ready       (rpt_ready),
      .alu_req_valid   (alu_req_valid),
      .alu_req         (alu_req),
      .alu_req_ready   (1'b1),
      .alu_rsp_valid   (alu_rsp_valid),
      .alu_rsp         (alu_rsp),
      .lookup_valid    (1'b0),
      .lookup          ('0),
      .lookup_ready    (lookup_ready),
      .lookup_rsp_valid(lookup_rsp_valid),
      .lookup_rsp      (lookup_rsp),
      .as_capable      (as_capable),
      .cnt_valid       (pdelay_cnt_valid),
      .cnt             (pdelay_cnt),
      .cnt_ready       (1'b1),
      .irq_set         (pdelay_irq)
  );

  // ALU stand-in: every request taken at once and answered in order after the
  // pipeline or the divider. Results are zero, since only the handshakes matter.
  typedef struct {
    longint due;
    logic [7:0] tag;
  } alu_job_t;

  alu_job_t alu_queue[$];
  longint alu_last_due = 0;

  always @(posedge clk) begin
    alu_rsp_valid <= 1'b0;
    if (alu_req_valid) begin
      alu_job_t job;
      job.due = cycle + ((alu_req.op == ALU_DIV) ? 36 : 6);
      if (job.due <= alu_last_due) job.due = alu_last_due + 1;
      alu_last_due = job.due;
      job.tag = alu_req.tag;
      alu_queue.push_back(job);
    end
    if (alu_queue.size() > 0 && alu_queue[0].due <= cycle) begin
      alu_rsp_valid <= 1'b1;
      alu_rsp <= '{result: '0, overflow: 1'b0, tag: alu_queue[0].tag};
      void'(alu_queue.pop_front());
    end
  end

  // Port inputs: each port's words back to back, Sync frames released by the traffic source
  wc_rx_word_t port_q[NP][$];

  always @(posedge clk) begin
    for (int p = 0; p < NP; p++) begin
      if (in_valid[p] && in_ready[p]) void'(port_q[p].pop_front());
    end
  end

  always @(negedge clk) begin
    for (int p = 0; p < NP; p++) begin
      in_valid[p] = port_q[p].size() > 0;
      in_word[p]  = in_valid[p] ? port_q[p][0] : '0;
    end
  end

  task automatic emit(int p, logic [3:0] msg_type, int length, logic [15:0] sequence_id,
                      logic [63:0] source_clock, wc_ts80_t timestamp, wc_port_id_t requester);
    byte unsigned bytes[64];
    int frame_bytes;
    wc_rx_word_t word;
    wc_rx_trailer_t trailer;
    for (int i = 0; i < 64; i++) bytes[i] = 8'h00;
    bytes[0] = {SDO_GPTP, msg_type};
    bytes[1] = {MINOR_VERSION_PTP, VERSION_PTP};
    bytes[2] = 8'(length >> 8);
    bytes[3] = 8'(length);
    for (int i = 0; i < 8; i++) bytes[20+i] = source_clock[63-8*i-:8];
    bytes[29] = 8'd1;
    bytes[30] = sequence_id[15:8];
    bytes[31] = sequence_id[7:0];
    for (int i = 0; i < 10; i++) bytes[34+i] = timestamp[79-8*i-:8];
    for (int i = 0; i < 10; i++) bytes[44+i] = requester[79-8*i-:8];
    frame_bytes = (length < 46) ? 46 : length;
    for (int w = 0; w < (frame_bytes + 7) / 8; w++) begin
      word.trailer = 1'b0;
      for (int i = 0; i < 8; i++) word.data[63-8*i-:8] = bytes[8*w+i];
      port_q[p].push_back(word);
    end
    trailer = '0;
    trailer.ts_count = COUNT_W'(cycle);
    trailer.byte_count = 16'(frame_bytes);
    trailer.fcs_ok = 1'b1;
    word.trailer = 1'b1;
    word.data = 64'(trailer);
    port_q[p].push_back(word);
  endtask

  // Sync frames for wc_sync on ports 1 to 9 at the line rate of minimum
  // frames, until traffic_on falls ("wire") or for BURST_FRAMES frames a port
  // ("burst"), or one every sync_period cycles on each port ("period")
  bit traffic_on = 1'b0;
  int syncs_sent = 0;
  int sync_period = 0;

  task automatic run_traffic();
    longint next_send[NP];
    logic [15:0] sequence_id[NP];
    for (int p = 1; p < NP; p++) begin
      next_send[p] = cycle + p;
      sequence_id[p] = 16'(p << 8);
    end
    while (traffic_on) begin
      @(posedge clk);
      for (int p = 1; p < NP; p++) begin
        if (cycle >= next_send[p] &&
            (traffic != "burst" || sequence_id[p] < 16'((p << 8) + BURST_FRAMES))) begin
          emit(p, MSG_SYNC, 44, sequence_id[p], PEER_ID + 64'(p), '0, '0);
          sequence_id[p]++;
          syncs_sent++;
          next_send[p] = cycle + (CFG.xgmii_ports[p] ? XGMII_FRAME_CYCLES : GMII_FRAME_CYCLES);
          if (traffic == "period") next_send[p] = cycle + sync_period;
        end
      end
    end
  endtask

  // Port 0: the offers of its Pdelay_Resp, the takes and the answer
  longint resp_end = -1;
  longint req_end = -1;
  longint resp_taken = -1;
  longint req_taken = -1;
  longint answered = -1;
  int resp_offers = 0;
  int resp_age = 0;
  int held_late = 0;
  int trailers_seen = 0;
  logic offered_before = 1'b0;

  always @(posedge clk) begin
    if (in_valid[0] && in_ready[0] && in_word[0].trailer) begin
      trailers_seen++;
      if (trailers_seen == 1) resp_end = cycle;
      if (trailers_seen == 2) req_end = cycle;
    end
    if (pdelay_valid && msg.port == '0) begin
      if (msg.msg_type == MSG_PDELAY_RESP && !offered_before) resp_offers++;
      resp_age = offered_before ? resp_age + 1 : 1;
      if (msg.msg_type == MSG_PDELAY_RESP && pdelay_hold && resp_age > 5) held_late++;
      if (pdelay_ready && msg.msg_type == MSG_PDELAY_RESP) resp_taken = cycle;
      if (pdelay_ready && msg.msg_type == MSG_PDELAY_REQ) req_taken = cycle;
    end
    offered_before = pdelay_valid;
    if (tx_valid && tx.kind == TXK_PDELAY_RESP && tx.port_mask[0]) answered = cycle;
  end

  // Our own Pdelay_Req on port 0 and its report, so that the Pdelay_Resp matches
  task automatic start_exchange();
    logic [15:0] ref_id;
    @(posedge clk);
    tmr_valid <= 1'b1;
    tmr <= '{kind: TMR_PDELAY_TX, port: '0, domain: '0, stop: 1'b0};
    @(posedge clk);
    tmr_valid <= 1'b0;
    while (!(tx_valid && tx.kind == TXK_PDELAY_REQ)) @(posedge clk);
    ref_id = tx.ref_id;
    @(posedge clk);
    rpt_valid <= 1'b1;
    rpt <= '{
        port: '0,
        domain: '0,
        kind: TXK_PDELAY_REQ,
        sequence_id: OWN_SEQUENCE,
        ref_id: ref_id,
        tx_ts: '{count: COUNT_W'(cycle), lane: '0},
        dropped: 1'b0,
        two_step: 1'b1
    };
    do @(posedge clk); while (!(rpt_valid && rpt_ready));
    rpt_valid <= 1'b0;
  endtask

  initial begin
    wc_port_id_t us;
    wc_port_id_t nobody;
    if (!$value$plusargs("traffic=%s", traffic)) traffic = "wire";
    if (!$value$plusargs("period=%d", sync_period)) sync_period = 100;
    regs = '0;
    regs.clock_identity = OWN_ID;
    regs.lclk_increment = 24'h238E4;
    regs.port_enable = '1;
    regs.domain_enable[0] = 1'b1;
    regs.mean_link_delay_threshold = 32'd800;
    regs.allowed_lost_responses = 8'd3;
    regs.allowed_faults = 8'd1;
    for (int p = 0; p < NP; p++) port_up[p] = 1'b1;
    tmr_valid = 1'b0;
    tmr = '0;
    rpt_valid = 1'b0;
    rpt = '0;
    alu_rsp_valid = 1'b0;
    alu_rsp = '0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (50) @(posedge clk);

    start_exchange();
    traffic_on = 1'b1;
    fork
      run_traffic();
    join_none
    repeat ((traffic == "burst") ? 20 : 300) @(posedge clk);

    // The peer's Pdelay_Resp to our request, then its own Pdelay_Req behind it
    us = '{clock_identity: OWN_ID, port_number: 16'd1};
    nobody = '0;
    emit(0, MSG_PDELAY_RESP, 54, OWN_SEQUENCE, PEER_ID, '0, us);
    emit(0, MSG_PDELAY_REQ, 54, PEER_SEQUENCE, PEER_ID, '0, nobody);

    if (traffic == "burst") begin
      longint waited;
      waited = 0;
      while (answered < 0 && waited < BURST_BOUND + 1000) begin
        @(posedge clk);
        waited++;
      end
      if (answered < 0 || answered - req_end > BURST_BOUND) begin
        $error("Pdelay_Req not answered within the bound of %0d cycles", BURST_BOUND);
        errors++;
      end
    end else begin
      repeat (TRAFFIC_CYCLES) @(posedge clk);
      if (resp_taken < 0 || answered < 0) begin
        $error("during %0d cycles of traffic: Pdelay_Resp taken %0b, Pdelay_Req answered %0b",
               TRAFFIC_CYCLES, resp_taken >= 0, answered >= 0);
        errors++;
      end
    end
    if (traffic == "burst") while (syncs_sent < (NP - 1) * BURST_FRAMES) @(posedge clk);
    traffic_on = 1'b0;
    $display("traffic %s: %0d Syncs, Pdelay_Resp offered %0d times, held %0d cycles past the fifth",
             traffic, syncs_sent, resp_offers, held_late);
    for (int p = 1; p < NP; p++) while (port_q[p].size() > 0) @(posedge clk);
    repeat (2000) @(posedge clk);
    if (held_late == 0) begin
      $error("the Pdelay_Resp offer was never held past its fifth cycle");
      errors++;
    end
    if (resp_taken < 0 || req_taken < 0 || answered < 0) begin
      $error("after the traffic: Pdelay_Resp taken %0b, Pdelay_Req taken %0b, answered %0b",
             resp_taken >= 0, req_taken >= 0, answered >= 0);
      errors++;
    end
    $display("from the end of its frame: Pdelay_Resp taken after %0d cycles, Pdelay_Req taken after %0d and answered after %0d (burst bound %0d)",
             resp_taken - resp_end, req_taken - req_end, answered - req_end, BURST_BOUND);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    #(64'(CLK_PS) * 64'd200_000);
    $fatal(1, "watchdog");
  end

endmodule
