// AXI4-Lite master with one outstanding access
`timescale 1ns / 1fs
module wc_axil_master (
    input  logic        clk,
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

  int timeout_cycles = 2000;
  bit skew = 1;
  int errors = 0;

  // Driven values. The tasks set these, and one process puts them on the outputs with a
  // nonblocking assignment in the same time step. Verilator copies a nonblocking assignment in
  // a task to each of the task's call sites, and the chain tests have thousands of them, all
  // checked on every clock edge.
  logic [15:0] drive_awaddr = 0;
  logic        drive_awvalid = 0;
  logic [31:0] drive_wdata = 0;
  logic [ 3:0] drive_wstrb = 0;
  logic        drive_wvalid = 0;
  logic        drive_bready = 0;
  logic [15:0] drive_araddr = 0;
  logic        drive_arvalid = 0;
  logic        drive_rready = 0;

  initial begin
    awaddr = 0;
    awprot = 0;
    awvalid = 0;
    wdata = 0;
    wstrb = 0;
    wvalid = 0;
    bready = 0;
    araddr = 0;
    arprot = 0;
    arvalid = 0;
    rready = 0;
  end

  always @(drive_awaddr, drive_awvalid, drive_wdata, drive_wstrb, drive_wvalid, drive_bready,
           drive_araddr, drive_arvalid, drive_rready) begin
    awaddr  <= drive_awaddr;
    awvalid <= drive_awvalid;
    wdata   <= drive_wdata;
    wstrb   <= drive_wstrb;
    wvalid  <= drive_wvalid;
    bready  <= drive_bready;
    araddr  <= drive_araddr;
    arvalid <= drive_arvalid;
    rready  <= drive_rready;
  end

  // Address and data go out with an independent skew of up to two cycles
  task automatic write(input logic [15:0] addr, input logic [31:0] data, output logic [1:0] resp);
    int wait_cycles = 0;
    bit aw_done = 0, w_done = 0;
    int aw_delay = skew ? $urandom % 3 : 0;
    int w_delay = skew ? $urandom % 3 : 0;
    @(posedge clk);
    while (!(aw_done && w_done)) begin
      if (aw_delay == 0 && !aw_done) begin
        drive_awaddr = addr;
        drive_awvalid = 1;
      end
      if (w_delay == 0 && !w_done) begin
        drive_wdata = data;
        drive_wstrb = 4'hF;
        drive_wvalid = 1;
      end
      @(posedge clk);
      if (awvalid && awready) begin
        aw_done = 1;
        drive_awvalid = 0;
      end
      if (wvalid && wready) begin
        w_done = 1;
        drive_wvalid = 0;
      end
      if (aw_delay > 0) aw_delay--;
      if (w_delay > 0) w_delay--;
      if (++wait_cycles > timeout_cycles) $fatal(1, "AXI4-Lite write to %04h not accepted", addr);
    end
    drive_bready = 1;
    do begin
      @(posedge clk);
      if (++wait_cycles > timeout_cycles) $fatal(1, "AXI4-Lite write to %04h got no response", addr);
    end while (!bvalid);
    resp = bresp;
    drive_bready = 0;
  endtask

  task automatic read(input logic [15:0] addr, output logic [31:0] data, output logic [1:0] resp);
    int wait_cycles = 0;
    @(posedge clk);
    drive_araddr = addr;
    drive_arvalid = 1;
    do begin
      @(posedge clk);
      if (++wait_cycles > timeout_cycles) $fatal(1, "AXI4-Lite read of %04h not accepted", addr);
    end while (!arready);
    drive_arvalid = 0;
    drive_rready = 1;
    while (!rvalid) begin
      @(posedge clk);
      if (++wait_cycles > timeout_cycles) $fatal(1, "AXI4-Lite read of %04h got no data", addr);
    end
    data = rdata;
    resp = rresp;
    drive_rready = 0;
  endtask

  task automatic write_ok(input logic [15:0] addr, input logic [31:0] data);
    logic [1:0] resp;
    write(addr, data, resp);
    if (resp != 0) begin
      errors++;
      $error("AXI4-Lite write %04h = %08h got response %0d", addr, data, resp);
    end
  endtask

  task automatic read_ok(input logic [15:0] addr, output logic [31:0] data);
    logic [1:0] resp;
    read(addr, data, resp);
    if (resp != 0) begin
      errors++;
      $error("AXI4-Lite read %04h got response %0d", addr, resp);
    end
  endtask

endmodule
