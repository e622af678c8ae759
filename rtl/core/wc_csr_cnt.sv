// Message counters in one 256 x 32 single-port RAM. Counter events from the
// units and the one-step fallback pulses of the ports are picked round robin
// into a four-entry queue, and each one is counted by a read, an increment and
// a write back. Register reads share the same pipeline, and a write still in
// flight is forwarded to a later read of the same word, so back-to-back events
// on one counter are all counted.
module wc_csr_cnt
  import wc_pkg::*;
  import wc_csr_pkg::FALLBACK_BASE;
  import wc_csr_pkg::BLOCK_BASE;
#(
    parameter wc_cfg_t CFG = WC_CFG_PRODUCT,
    parameter type cnt_evt_t = wc_cnt_evt_t,
    localparam int unsigned NP = CFG.num_ports,
    localparam int unsigned INDEX_W = 8,
    localparam int unsigned DATA_W = 32
) (
    input logic clk,
    input logic rst_n,

    input  logic     cnt_valid     [NUM_CNT_SRC],
    input  cnt_evt_t cnt           [NUM_CNT_SRC],
    output logic     cnt_ready     [NUM_CNT_SRC],
    input  logic     fallback_pulse[         NP],

    input  logic clear_start,
    output logic clear_busy,

    input  logic               read_valid,
    input  logic [INDEX_W-1:0] read_index,
    input  logic               read_clear,
    output logic               read_ready,
    output logic               read_rsp_valid,
    output logic [ DATA_W-1:0] read_rsp_data,

    output logic [15:0] last_discard
);

  localparam int unsigned WORDS = 1 << INDEX_W;
  localparam int unsigned NUM_REQ = NUM_CNT_SRC + 1;
  localparam int unsigned REQ_W = $clog2(NUM_REQ);
  localparam int unsigned FALLBACK_REQ = NUM_CNT_SRC;
  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned QUEUE_PTR_W = $clog2(QUEUE_DEPTH);
  localparam int unsigned PENDING_W = 4;
  localparam logic [PENDING_W-1:0] PENDING_MAX = '1;

  typedef struct packed {
    logic [INDEX_W-1:0] index;
    logic discard;
    logic [PORT_W-1:0] port;
    logic [3:0] msg_type;
    logic [4:0] reason;
  } entry_t;

  typedef enum logic {
    OP_INCREMENT,
    OP_READ
  } op_e;

  function automatic logic [2:0] type_slot(input logic [3:0] msg_type);
    case (msg_type)
      MSG_SYNC: return 3'd0;
      MSG_FOLLOW_UP: return 3'd1;
      MSG_PDELAY_REQ: return 3'd2;
      MSG_PDELAY_RESP: return 3'd3;
      MSG_PDELAY_RESP_FUP: return 3'd4;
      MSG_ANNOUNCE: return 3'd5;
      MSG_SIGNALING: return 3'd6;
      default: return 3'd7;
    endcase
  endfunction

  function automatic logic [1:0] block_slot(input logic [4:0] reason);
    case (reason)
      RSN_STEP: return 2'd0;
      RSN_EVENT_OVERFLOW: return 2'd1;
      default: return 2'd2;
    endcase
  endfunction

  // 24p + 8k + c, with 24p formed as 16p + 8p
  function automatic logic [INDEX_W-1:0] counter_index(
      input logic [PORT_W-1:0] port, input logic [1:0] kind, input logic [3:0] msg_type);
    logic [INDEX_W-1:0] port16;
    logic [INDEX_W-1:0] port8;
    port16 = {port, 4'b0000};
    port8  = {1'b0, port, 3'b000};
    return port16 + port8 + {3'b000, kind, type_slot(msg_type)};
  endfunction

  logic run;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) run <= 1'b0;
    else run <= 1'b1;
  end

  // Fallback pulses
  logic [PENDING_W-1:0] fallback_pending[NP];
  logic fallback_any;
  logic [PORT_W-1:0] fallback_port;
  logic fallback_taken;

  always_comb begin
    fallback_any  = 1'b0;
    fallback_port = '0;
    for (int p = NP - 1; p >= 0; p--) begin
      if (fallback_pending[p] != '0) begin
        fallback_any  = 1'b1;
        fallback_port = PORT_W'(p);
      end
    end
  end

  // A 10G port passes up to nine frames during a clear, so each port keeps a
  // count of up to 15 fallbacks until its turn.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < NP; p++) fallback_pending[p] <= '0;
    end else begin
      for (int p = 0; p < NP; p++) begin
        logic take;
        take = fallback_taken && fallback_port == PORT_W'(p);
        if (fallback_pulse[p] && !take && fallback_pending[p] != PENDING_MAX)
          fallback_pending[p] <= fallback_pending[p] + 1'b1;
        else if (!fallback_pulse[p] && take) fallback_pending[p] <= fallback_pending[p] - 1'b1;
      end
    end
  end

  // Round-robin pick
  logic [NUM_REQ-1:0] request;
  logic [NUM_REQ-1:0] grant;
  logic [REQ_W-1:0] last_grant;
  logic [REQ_W-1:0] pick;
  logic pick_found;
  logic queue_full;
  logic queue_empty;

  always_comb begin
    for (int s = 0; s < NUM_CNT_SRC; s++) request[s] = cnt_valid[s];
    request[FALLBACK_REQ] = fallback_any;
  end

  always_comb begin
    pick_found = 1'b0;
    pick = '0;
    for (int s = 0; s < NUM_REQ; s++) begin
      if (!pick_found && request[s] && REQ_W'(s) > last_grant) begin
        pick_found = 1'b1;
        pick = REQ_W'(s);
      end
    end
    for (int s = 0; s < NUM_REQ; s++) begin
      if (!pick_found && request[s]) begin
        pick_found = 1'b1;
        pick = REQ_W'(s);
      end
    end
  end

  always_comb begin
    grant = '0;
    if (run && !queue_full && pick_found) grant[pick] = 1'b1;
  end

  always_comb begin
    for (int s = 0; s < NUM_CNT_SRC; s++) cnt_ready[s] = grant[s];
  end

  assign fallback_taken = grant[FALLBACK_REQ];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) last_grant <= REQ_W'(NUM_REQ - 1);
    else if (grant != '0) last_grant <= pick;
  end

  // Queue entry of the granted request
  cnt_evt_t picked_event;
  entry_t picked;
  logic picked_ok;

  always_comb begin
    picked_event = '0;
    for (int s = 0; s < NUM_CNT_SRC; s++) if (pick == REQ_W'(s)) picked_event = cnt[s];
  end

  // The servo and time I/O have no port or message, so their events count
  // by reason in the block counters.
  logic block_source;

  assign block_source = pick == REQ_W'(EVT_SRC_SERVO) || pick == REQ_W'(EVT_SRC_TIO);

  always_comb begin
    picked = '0;
    picked_ok = 1'b0;
    if (pick == REQ_W'(FALLBACK_REQ)) begin
      picked.index = FALLBACK_BASE + {4'b0000, fallback_port};
      picked_ok = 1'b1;
    end else if (block_source) begin
      picked.index = BLOCK_BASE + {6'b000000, block_slot(picked_event.reason)};
      picked_ok = 1'b1;
    end else begin
      picked.index = counter_index(picked_event.port, picked_event.kind, picked_event.msg_type);
      picked.discard = picked_event.kind == CNT_DISCARD;
      picked.port = picked_event.port;
      picked.msg_type = picked_event.msg_type;
      picked.reason = picked_event.reason;
      picked_ok = {28'b0, picked_event.port} < NP && picked_event.kind != 2'd3;
    end
  end

  // Event queue
  entry_t queue[QUEUE_DEPTH];
  logic [QUEUE_PTR_W-1:0] queue_wr_ptr;
  logic [QUEUE_PTR_W-1:0] queue_rd_ptr;
  logic [QUEUE_PTR_W:0] queue_count;
  logic queue_push;
  logic queue_pop;
  entry_t head;

  assign queue_full = queue_count == (QUEUE_PTR_W + 1)'(QUEUE_DEPTH);
  assign queue_empty = queue_count == '0;
  assign queue_push = grant != '0 && picked_ok;
  assign head = queue[queue_rd_ptr];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_wr_ptr <= '0;
      queue_rd_ptr <= '0;
      queue_count  <= '0;
    end else begin
      if (queue_push) queue_wr_ptr <= queue_wr_ptr + 1'b1;
      if (queue_pop) queue_rd_ptr <= queue_rd_ptr + 1'b1;
      if (queue_push && !queue_pop) queue_count <= queue_count + 1'b1;
      else if (!queue_push && queue_pop) queue_count <= queue_count - 1'b1;
    end
  end

  // Queue words are data only; their valid bits live in the count.
  always_ff @(posedge clk) begin
    if (queue_push) queue[queue_wr_ptr] <= picked;
  end

  // Clear sweep, started by reset and by software
  logic sweep_pending;
  logic sweep_active;
  logic [INDEX_W-1:0] sweep_index;

  // Pipeline stages
  logic d_valid;
  op_e d_op;
  logic d_clear;
  logic [INDEX_W-1:0] d_index;
  logic w_valid;
  logic [INDEX_W-1:0] w_index;
  logic [DATA_W-1:0] w_value;

  logic can_read;
  logic issue_read;
  logic issue_event;
  logic ram_en;
  logic ram_we;
  logic [INDEX_W-1:0] ram_addr;
  logic [DATA_W-1:0] ram_wdata;
  logic [DATA_W-1:0] ram_rdata;
  logic [DATA_W-1:0] base;

  // RAM slot order: pending write, sweep, register read, event
  assign can_read = run && !w_valid && !sweep_pending && !sweep_active;
  assign issue_read = can_read && read_valid;
  assign issue_event = can_read && !read_valid && !queue_empty;
  assign queue_pop = issue_event;
  assign read_ready = issue_read;

  assign ram_we = w_valid || sweep_active;
  assign ram_en = ram_we || issue_read || issue_event;

  always_comb begin
    if (w_valid) ram_addr = w_index;
    else if (sweep_active) ram_addr = sweep_index;
    else if (issue_read) ram_addr = read_index;
    else ram_addr = head.index;
  end

  assign ram_wdata = w_valid ? w_value : '0;

  wc_ram_sp #(
      .WORDS(WORDS),
      .WIDTH(DATA_W)
  ) u_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // The word read last cycle is stale if the write in flight hits it
  assign base = (w_valid && w_index == d_index) ? w_value : ram_rdata;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_pending <= 1'b1;
      sweep_active  <= 1'b0;
      sweep_index   <= '0;
    end else begin
      if (clear_start) sweep_pending <= 1'b1;
      if (sweep_pending && !sweep_active && !d_valid && !w_valid) begin
        sweep_pending <= clear_start;
        sweep_active  <= 1'b1;
        sweep_index   <= '0;
      end else if (sweep_active) begin
        sweep_index <= sweep_index + 1'b1;
        if (sweep_index == INDEX_W'(WORDS - 1)) sweep_active <= 1'b0;
      end
    end
  end

  assign clear_busy = sweep_pending || sweep_active;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d_valid <= 1'b0;
      d_op <= OP_INCREMENT;
      d_clear <= 1'b0;
      d_index <= '0;
      w_valid <= 1'b0;
      w_index <= '0;
      w_value <= '0;
      read_rsp_valid <= 1'b0;
      read_rsp_data <= '0;
    end else begin
      d_valid <= issue_read || issue_event;
      if (issue_read || issue_event) begin
        d_op <= issue_read ? OP_READ : OP_INCREMENT;
        d_clear <= issue_read && read_clear;
        d_index <= issue_read ? read_index : head.index;
      end

      w_valid <= d_valid && (d_op == OP_INCREMENT || d_clear);
      if (d_valid) begin
        w_index <= d_index;
        w_value <= d_op == OP_INCREMENT ? base + 1'b1 : '0;
      end

      read_rsp_valid <= d_valid && d_op == OP_READ;
      if (d_valid && d_op == OP_READ) read_rsp_data <= base;
    end
  end

  // Last discard, in the order events enter the pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) last_discard <= '0;
    else if (issue_event && head.discard)
      last_discard <= {head.port, head.msg_type, 3'b000, head.reason};
  end

  // Assertions
`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  a_queue_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) queue_push |-> !queue_full || queue_pop);
  a_queue_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) queue_pop |-> !queue_empty);
  a_queue_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) queue_count <= (QUEUE_PTR_W + 1)'(QUEUE_DEPTH));
  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant));
  a_sweep_alone :
  assert property (@(posedge clk) disable iff (!rst_n) sweep_active |-> !w_valid && !d_valid);
  a_no_read_while_write :
  assert property (@(posedge clk) disable iff (!rst_n) w_valid |-> !issue_read && !issue_event);
  for (genvar p = 0; p < NP; p++) begin : g_fallback_assert
    a_fallback_no_loss :
    assert property (@(posedge clk) disable iff (!rst_n)
        fallback_pulse[p] && fallback_pending[p] == PENDING_MAX |-> fallback_taken &&
        fallback_port == PORT_W'(p));
  end
  a_event_legal :
  assert property (@(posedge clk) disable iff (!rst_n) grant != '0 |-> picked_ok);
  a_read_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_valid && !read_ready |=> read_valid && $stable(
      read_index
  ) && $stable(
      read_clear
  ));
  for (genvar s = 0; s < NUM_CNT_SRC; s++) begin : g_src_assert
    // Registered copy rather than $stable, which Verilator gets wrong on a struct here
    logic waiting;
    cnt_evt_t held;
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) waiting <= 1'b0;
      else waiting <= cnt_valid[s] && !cnt_ready[s];
    end
    always_ff @(posedge clk) held <= cnt[s];
    a_cnt_held :
    assert property (@(posedge clk) disable iff (!rst_n) waiting |-> cnt_valid[s] && cnt[s] == held);
  end
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
