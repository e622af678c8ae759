// AXI4-Lite master with random channel delays and handshake edge records
`timescale 1ns / 1ps

module wc_axil_master #(
    parameter int MAX_DELAY = 0
) (
    input  logic        clk,
    input  logic        rst_n,
    output logic [15:0] awaddr,
    output logic [ 2:0] awprot,
    output logic        awvalid,
    input  logic        awready,
    output logic [31:0] wdata,
    output logic [ 3:0] wstrb,
    output logic        wvalid,
    input  logic        wready,
    input  logic [ 1:0] bresp,
    input  logic        bvalid,
    output logic        bready,
    output logic [15:0] araddr,
    output logic [ 2:0] arprot,
    output logic        arvalid,
    input  logic        arready,
    input  logic [31:0] rdata,
    input  logic [ 1:0] rresp,
    input  logic        rvalid,
    output logic        rready
);

  localparam logic [1:0] OKAY = 2'b00;

  // Edges are numbered from one. Between edges edge_count holds the number of
  // the last one, and a handshake is recorded with the number of the edge
  // that sampled it.
  longint unsigned edge_count = 0;

  // Largest random delay on each channel, zero for none
  int max_delay = MAX_DELAY;
  int timeout_cycles = 4000;
  int timeouts = 0;

  // Accesses of write_ok and read_ok that ended without OKAY
  int errors = 0;

  always @(posedge clk) edge_count <= edge_count + 1;

  // Falling edges of rst_n, so an access also sees a reset that came and went
  // between two clock edges
  int unsigned resets = 0;

  always @(negedge rst_n) resets++;

  // Requests, one write and one read at a time
  typedef struct {
    logic [15:0] addr;
    logic [31:0] data;
    logic [3:0] strb;
    int addr_delay;
    int data_delay;
    int resp_delay;
  } request_t;

  typedef struct {
    logic [31:0] data;
    logic [1:0] resp;
    longint unsigned addr_edge;
    longint unsigned data_edge;
    longint unsigned resp_edge;
  } result_t;

  request_t write_request;
  result_t write_result;
  int write_tickets = 0;
  int write_issued = 0;
  int write_done = 0;

  request_t read_request;
  result_t read_result;
  int read_tickets = 0;
  int read_issued = 0;
  int read_done = 0;

  function automatic int pick_delay();
    if (max_delay == 0) return 0;
    return $urandom_range(max_delay, 0);
  endfunction

  // Test side. Callers take a ticket, so accesses from several processes go out
  // one at a time in call order. The bus is driven only by the two channel
  // processes below, so the nonblocking drives are not copied into every test
  // that calls these.
  task automatic write_timed(input logic [15:0] addr, input logic [31:0] data,
                             input logic [3:0] strb, output logic [1:0] resp,
                             output longint unsigned aw_edge, output longint unsigned w_edge,
                             output longint unsigned b_edge);
    int ticket;
    ticket = write_tickets;
    write_tickets++;
    wait (write_done == ticket);
    write_request.addr = addr;
    write_request.data = data;
    write_request.strb = strb;
    write_request.addr_delay = pick_delay();
    write_request.data_delay = pick_delay();
    write_request.resp_delay = pick_delay();
    write_issued++;
    wait (write_done == ticket + 1);
    resp = write_result.resp;
    aw_edge = write_result.addr_edge;
    w_edge = write_result.data_edge;
    b_edge = write_result.resp_edge;
  endtask

  task automatic read_timed(input logic [15:0] addr, output logic [31:0] data,
                            output logic [1:0] resp, output longint unsigned ar_edge,
                            output longint unsigned r_edge);
    int ticket;
    ticket = read_tickets;
    read_tickets++;
    wait (read_done == ticket);
    read_request.addr = addr;
    read_request.addr_delay = pick_delay();
    read_request.resp_delay = pick_delay();
    read_issued++;
    wait (read_done == ticket + 1);
    data = read_result.data;
    resp = read_result.resp;
    ar_edge = read_result.addr_edge;
    r_edge = read_result.resp_edge;
  endtask

  // Write with aw and w in random order. An access called during a reset goes
  // out once rst_n is high, and one that a reset cuts short returns 2'bxx, as
  // does one that times out.
  task automatic write(input logic [15:0] addr, input logic [31:0] data, input logic [3:0] strb,
                       output logic [1:0] resp);
    longint unsigned aw_edge;
    longint unsigned w_edge;
    longint unsigned b_edge;
    write_timed(addr, data, strb, resp, aw_edge, w_edge, b_edge);
  endtask

  task automatic read(input logic [15:0] addr, output logic [31:0] data, output logic [1:0] resp);
    longint unsigned ar_edge;
    longint unsigned r_edge;
    read_timed(addr, data, resp, ar_edge, r_edge);
  endtask

  // Whole-word accesses that count and report every response other than OKAY
  task automatic write_ok(input logic [15:0] addr, input logic [31:0] data);
    logic [1:0] resp;
    write(addr, data, 4'hF, resp);
    if (resp !== OKAY) begin
      errors++;
      $error("AXI4-Lite write %04h = %08h got response %b", addr, data, resp);
    end
  endtask

  task automatic read_ok(input logic [15:0] addr, output logic [31:0] data);
    logic [1:0] resp;
    read(addr, data, resp);
    if (resp !== OKAY) begin
      errors++;
      $error("AXI4-Lite read %04h got response %b", addr, resp);
    end
  endtask

  // Bus side. An edge of 0 means the handshake did not happen.

  // A master drops its valids and readies as soon as the reset asserts, so
  // the handshake loops also wake on the reset edge
  task automatic next_edge();
    @(posedge clk or negedge rst_n);
  endtask

  function automatic bit cut_short(input int unsigned resets_at_start);
    return rst_n !== 1'b1 || resets != resets_at_start;
  endfunction

  // Random delay before a valid; 0 when a reset came meanwhile
  task automatic hold_off(input int cycles, input int unsigned resets_at_start, output bit go);
    repeat (cycles) begin
      next_edge();
      if (cut_short(resets_at_start)) break;
    end
    go = !cut_short(resets_at_start);
  endtask

  task automatic aw_phase(input request_t request, input int unsigned resets_at_start,
                          output longint unsigned at);
    int waited = 0;
    bit go;
    at = 0;
    hold_off(request.addr_delay, resets_at_start, go);
    if (!go) return;
    awaddr  <= request.addr;
    awprot  <= 3'($urandom);
    awvalid <= 1'b1;
    forever begin
      next_edge();
      if (cut_short(resets_at_start)) break;
      if (awvalid && awready) begin
        at = edge_count + 1;
        break;
      end
      if (++waited > timeout_cycles) break;
    end
    awvalid <= 1'b0;
  endtask

  task automatic w_phase(input request_t request, input int unsigned resets_at_start,
                         output longint unsigned at);
    int waited = 0;
    bit go;
    at = 0;
    hold_off(request.data_delay, resets_at_start, go);
    if (!go) return;
    wdata  <= request.data;
    wstrb  <= request.strb;
    wvalid <= 1'b1;
    forever begin
      next_edge();
      if (cut_short(resets_at_start)) break;
      if (wvalid && wready) begin
        at = edge_count + 1;
        break;
      end
      if (++waited > timeout_cycles) break;
    end
    wvalid <= 1'b0;
  endtask

  task automatic drive_write(input request_t request, output result_t result);
    int waited = 0;
    int unsigned resets_at_start;
    result.data = 'x;
    result.resp = 2'bxx;
    result.resp_edge = 0;
    wait (rst_n === 1'b1);
    resets_at_start = resets;
    fork
      aw_phase(request, resets_at_start, result.addr_edge);
      w_phase(request, resets_at_start, result.data_edge);
    join
    if (result.addr_edge == 0 || result.data_edge == 0) begin
      if (!cut_short(resets_at_start)) timeouts++;
      return;
    end

    bready <= (request.resp_delay == 0);
    forever begin
      next_edge();
      if (cut_short(resets_at_start)) break;
      if (bready && bvalid) begin
        result.resp_edge = edge_count + 1;
        result.resp = bresp;
        break;
      end
      if (++waited > timeout_cycles) begin
        timeouts++;
        break;
      end
      if (waited >= request.resp_delay) bready <= 1'b1;
      else bready <= 1'($urandom_range(1, 0));
    end
    bready <= 1'b0;
  endtask

  task automatic drive_read(input request_t request, output result_t result);
    int waited = 0;
    int unsigned resets_at_start;
    bit go;
    result.data = 'x;
    result.resp = 2'bxx;
    result.addr_edge = 0;
    result.data_edge = 0;
    result.resp_edge = 0;
    wait (rst_n === 1'b1);
    resets_at_start = resets;
    hold_off(request.addr_delay, resets_at_start, go);
    if (!go) return;
    araddr  <= request.addr;
    arprot  <= 3'($urandom);
    arvalid <= 1'b1;
    forever begin
      next_edge();
      if (cut_short(resets_at_start)) break;
      if (arvalid && arready) begin
        result.addr_edge = edge_count + 1;
        break;
      end
      if (++waited > timeout_cycles) begin
        timeouts++;
        break;
      end
    end
    arvalid <= 1'b0;
    if (result.addr_edge == 0) return;

    rready <= (request.resp_delay == 0);
    waited = 0;
    forever begin
      next_edge();
      if (cut_short(resets_at_start)) break;
      if (rready && rvalid) begin
        result.resp_edge = edge_count + 1;
        result.data = rdata;
        result.resp = rresp;
        break;
      end
      if (++waited > timeout_cycles) begin
        timeouts++;
        break;
      end
      if (waited >= request.resp_delay) rready <= 1'b1;
      else rready <= 1'($urandom_range(1, 0));
    end
    rready <= 1'b0;
  endtask

  initial begin
    awaddr  <= '0;
    awprot  <= '0;
    awvalid <= 1'b0;
    wdata   <= '0;
    wstrb   <= '0;
    wvalid  <= 1'b0;
    bready  <= 1'b0;
    forever begin
      wait (write_issued != write_done);
      drive_write(write_request, write_result);
      write_done++;
    end
  end

  initial begin
    araddr  <= '0;
    arprot  <= '0;
    arvalid <= 1'b0;
    rready  <= 1'b0;
    forever begin
      wait (read_issued != read_done);
      drive_read(read_request, read_result);
      read_done++;
    end
  end

  // Protocol rules seen from the master side
  logic [31:0] held_rdata;
  logic [1:0] held_rresp;
  logic [1:0] held_bresp;
  logic r_stall;
  logic b_stall;
  always @(posedge clk) begin
    if (rst_n && r_stall && (!rvalid || rdata !== held_rdata || rresp !== held_rresp))
      $error("axil: r channel changed before rready");
    if (rst_n && b_stall && (!bvalid || bresp !== held_bresp))
      $error("axil: b channel changed before bready");
    r_stall <= rst_n && rvalid && !rready;
    b_stall <= rst_n && bvalid && !bready;
    held_rdata <= rdata;
    held_rresp <= rresp;
    held_bresp <= bresp;
  end

endmodule
