// Context RAM of the message engine and its arbiter. One access a cycle goes
// to, in order: the write half of a read-modify-write, the builder in mid-frame,
// the timer sweep once it has waited, the one-step sequenceId reads, the builder starting a frame or wc_sync's
// context port (taking turns), then the record engine, requests and timers. A client's read that holds the next
// cycle for its write is refused while the builder will need the next cycle.
// After reset the lower half is written with its reset values before any
// client runs.
module wc_msg_ctx
  import wc_pkg::*;
  import wc_msg_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  ram_op_t [NUM_CLIENTS-1:0] op,
    output logic    [NUM_CLIENTS-1:0] grant,
    output logic    [NUM_CLIENTS-1:0] rsp_valid,
    output logic    [ CTX_DATA_W-1:0] rdata,
    input  logic                      build_start,
    input  logic                      build_need_next,
    input  logic                      timer_boost,
    output logic                      init_done
);

  localparam int unsigned WORDS = 2 ** CTX_ADDR_W;
  localparam int unsigned PD_WORDS = 160;
  // The relay banks and the Follow_Up queue and TLV words in the upper half are
  // always written before they are read, so the pass skips them
  localparam int unsigned INIT_WORDS = 256;
  localparam int unsigned INIT_ADDR_W = $clog2(INIT_WORDS);

  // Initialization pass
  logic [INIT_ADDR_W-1:0] init_addr;
  logic [ CTX_DATA_W-1:0] init_wdata;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_addr <= '0;
      init_done <= 1'b0;
    end else if (!init_done) begin
      init_addr <= init_addr + 1'b1;
      if (init_addr == '1) init_done <= 1'b1;
    end
  end

  always_comb begin
    init_wdata = '0;
    if (32'(init_addr) < PD_WORDS) begin
      if (init_addr[1:0] == 2'(PD_TX)) init_wdata[PD_LOG_SYNC+:8] = LOG_SYNC_RESET;
      if (init_addr[1:0] == 2'(PD_TIMER)) init_wdata[TW_LOG_SYNC+:8] = LOG_SYNC_RESET;
    end
  end

  // Arbitration
  logic                      reserved_valid;
  client_e                   reserved_owner;
  logic                      turn_sync;
  logic                      hold_allowed;
  // Sized to every value of client_e, so the reserved owner always names an entry
  logic    [            7:0] want;

  always_comb begin
    hold_allowed = !build_need_next;
    want = '0;
    for (int c = 0; c < NUM_CLIENTS; c++) begin
      want[c] = op[c].valid && (c == int'(CLIENT_BUILD) || !op[c].hold || hold_allowed);
    end
  end

  always_comb begin
    grant = '0;
    if (!init_done) begin
      grant = '0;
    end else if (reserved_valid) begin
      grant[reserved_owner] = want[reserved_owner];
    end else if (want[CLIENT_BUILD] && !build_start) begin
      grant[CLIENT_BUILD] = 1'b1;
    end else if (want[CLIENT_TIMER] && timer_boost) begin
      grant[CLIENT_TIMER] = 1'b1;
    end else if (want[CLIENT_SLOTS]) begin
      grant[CLIENT_SLOTS] = 1'b1;
    end else if (want[CLIENT_BUILD] && want[CLIENT_SYNC]) begin
      if (turn_sync) grant[CLIENT_SYNC] = 1'b1;
      else grant[CLIENT_BUILD] = 1'b1;
    end else if (want[CLIENT_BUILD]) begin
      grant[CLIENT_BUILD] = 1'b1;
    end else if (want[CLIENT_SYNC]) begin
      grant[CLIENT_SYNC] = 1'b1;
    end else if (want[CLIENT_RECORD]) begin
      grant[CLIENT_RECORD] = 1'b1;
    end else if (want[CLIENT_REQUEST]) begin
      grant[CLIENT_REQUEST] = 1'b1;
    end else if (want[CLIENT_TIMER]) begin
      grant[CLIENT_TIMER] = 1'b1;
    end
  end

  // Selected access
  ram_op_t granted_op;
  client_e granted_client;

  always_comb begin
    granted_op = '0;
    granted_client = CLIENT_BUILD;
    for (int c = 0; c < NUM_CLIENTS; c++) begin
      if (grant[c]) begin
        granted_op = op[c];
        granted_client = client_e'(c);
      end
    end
  end

  logic                  ram_en;
  logic                  ram_we;
  logic [CTX_ADDR_W-1:0] ram_addr;
  logic [CTX_DATA_W-1:0] ram_wdata;

  assign ram_en = !init_done || granted_op.valid;
  assign ram_we = !init_done || granted_op.write;
  assign ram_addr = init_done ? granted_op.addr : CTX_ADDR_W'(init_addr);
  assign ram_wdata = init_done ? granted_op.wdata : init_wdata;

  wc_ram_sp #(
      .WORDS(WORDS),
      .WIDTH(CTX_DATA_W)
  ) u_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(rdata)
  );

  // Read owner and write reservation
  logic    read_valid;
  client_e read_owner;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid <= 1'b0;
      read_owner <= CLIENT_BUILD;
      reserved_valid <= 1'b0;
      reserved_owner <= CLIENT_BUILD;
      turn_sync <= 1'b0;
    end else begin
      read_valid <= granted_op.valid && !granted_op.write;
      read_owner <= granted_client;
      reserved_valid <= granted_op.valid && !granted_op.write && granted_op.hold;
      reserved_owner <= granted_client;
      if (grant[CLIENT_SYNC]) turn_sync <= 1'b0;
      else if (grant[CLIENT_BUILD] && build_start) turn_sync <= 1'b1;
    end
  end

  always_comb begin
    rsp_valid = '0;
    rsp_valid[read_owner] = read_valid;
  end

`ifndef SYNTHESIS
  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant));

  a_grant_wanted :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~want[NUM_CLIENTS-1:0]) == '0);

  a_reserved_owner :
  assert property (@(posedge clk) disable iff (!rst_n) reserved_valid |-> 32'(reserved_owner) < NUM_CLIENTS);

  a_hold_then_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      reserved_valid && op[reserved_owner].valid |-> op[reserved_owner].write);

  a_builder_not_blocked :
  assert property (@(posedge clk) disable iff (!rst_n)
      op[CLIENT_BUILD].valid && !build_start && init_done |-> grant[CLIENT_BUILD]);
`endif

endmodule
