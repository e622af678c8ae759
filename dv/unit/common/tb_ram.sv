// RAM wrapper testbench against a behavioural array, flop or macro build
`timescale 1ps / 1ps
module tb_ram_env #(
    parameter bit TWO_PORT = 1'b0,
    parameter int unsigned WORDS = 16,
    parameter int unsigned WIDTH = 32,
    parameter int unsigned CYCLES = 4000
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  localparam int unsigned ADDR_W = $clog2(WORDS);

  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic [WIDTH-1:0] data_t;

  // Ports of both wrappers; the single-port RAM uses en, we, addr
  logic  en = 1'b0;
  logic  we = 1'b0;
  addr_t addr = '0;
  addr_t raddr = '0;
  logic  re = 1'b0;
  data_t wdata = '0;
  data_t rdata;

  generate
    if (TWO_PORT) begin : g_1r1w
      wc_ram_1r1w #(
          .WORDS(WORDS),
          .WIDTH(WIDTH)
      ) dut (
          .clk  (clk),
          .we   (we),
          .waddr(addr),
          .wdata(wdata),
          .re   (re),
          .raddr(raddr),
          .rdata(rdata)
      );
    end else begin : g_sp
      wc_ram_sp #(
          .WORDS(WORDS),
          .WIDTH(WIDTH)
      ) dut (
          .clk  (clk),
          .en   (en),
          .we   (we),
          .addr (addr),
          .wdata(wdata),
          .rdata(rdata)
      );
    end
  endgenerate

  // Model
  data_t model[WORDS];
  bit written[WORDS];
  addr_t pool[8];
  bit check_due = 1'b0;
  data_t check_value;
  int unsigned reads_checked = 0;
  int unsigned same_address = 0;

  function automatic addr_t pick_address();
    if ($urandom_range(0, 1)) return pool[$urandom_range(0, 7)];
    return addr_t'($urandom_range(0, WORDS - 1));
  endfunction

  function automatic data_t random_data();
    data_t value;
    for (int i = 0; i < WIDTH; i++) value[i] = 1'($urandom());
    return value;
  endfunction

  initial begin
    errors = 0;
    done   = 1'b0;
    foreach (pool[i]) pool[i] = addr_t'($urandom_range(0, WORDS - 1));
    repeat (CYCLES) begin
      @(posedge clk);

      // What the RAM sees at this edge. A 1R1W read returns the word as it
      // was before a write in the same cycle.
      check_due = 1'b0;
      if (TWO_PORT ? re : en && !we) begin
        automatic addr_t read_address = TWO_PORT ? raddr : addr;
        check_due   = written[read_address];
        check_value = model[read_address];
        if (TWO_PORT && we && raddr == addr) same_address++;
      end
      if (TWO_PORT ? we : en && we) begin
        model[addr]   = wdata;
        written[addr] = 1'b1;
      end

      #1;
      if (check_due) begin
        reads_checked++;
        if (rdata !== check_value) begin
          $error("%0dx%0d: read %h, expected %h", WORDS, WIDTH, rdata, check_value);
          errors++;
        end
      end

      // Next request
      en    = $urandom_range(0, 99) < 80;
      we    = $urandom_range(0, 99) < 50;
      re    = $urandom_range(0, 99) < 70;
      addr  = pick_address();
      raddr = pick_address();
      wdata = random_data();
      if (TWO_PORT && $urandom_range(0, 99) < 15) begin
        we    = 1'b1;
        re    = 1'b1;
        raddr = addr;
      end
    end

    if (reads_checked < CYCLES / 10) begin
      $error("%0dx%0d: only %0d reads checked", WORDS, WIDTH, reads_checked);
      errors++;
    end
    if (TWO_PORT && same_address == 0) begin
      $error("%0dx%0d: no read met a write to the same word", WORDS, WIDTH);
      errors++;
    end
    $display("%s %0dx%0d: %0d reads checked, %0d during a write to the same word",
             TWO_PORT ? "1r1w" : "sp", WORDS, WIDTH, reads_checked, same_address);
    done = 1'b1;
  end

endmodule

module tb_ram;
  localparam int unsigned ENVS = 9;

  logic clk = 1'b0;
  logic done[ENVS];
  int errors[ENVS];

  initial forever #1111 clk = ~clk;

  tb_ram_env #(
      .TWO_PORT(1'b0),
      .WORDS   (16),
      .WIDTH   (32)
  ) env_sp_16x32 (
      .clk   (clk),
      .done  (done[0]),
      .errors(errors[0])
  );

  tb_ram_env #(
      .TWO_PORT(1'b0),
      .WORDS   (128),
      .WIDTH   (64)
  ) env_sp_128x64 (
      .clk   (clk),
      .done  (done[1]),
      .errors(errors[1])
  );

  tb_ram_env #(
      .TWO_PORT(1'b0),
      .WORDS   (256),
      .WIDTH   (32)
  ) env_sp_256x32 (
      .clk   (clk),
      .done  (done[2]),
      .errors(errors[2])
  );

  tb_ram_env #(
      .TWO_PORT(1'b0),
      .WORDS   (64),
      .WIDTH   (256)
  ) env_sp_64x256 (
      .clk   (clk),
      .done  (done[3]),
      .errors(errors[3])
  );

  tb_ram_env #(
      .TWO_PORT(1'b0),
      .WORDS   (256),
      .WIDTH   (256)
  ) env_sp_256x256 (
      .clk   (clk),
      .done  (done[4]),
      .errors(errors[4])
  );

  // Flop geometries that no macro holds, one too wide and one too deep
  tb_ram_env #(
      .TWO_PORT(1'b0),
      .WORDS   (32),
      .WIDTH   (64)
  ) env_sp_32x64 (
      .clk   (clk),
      .done  (done[7]),
      .errors(errors[7])
  );

  tb_ram_env #(
      .TWO_PORT(1'b0),
      .WORDS   (512),
      .WIDTH   (8)
  ) env_sp_512x8 (
      .clk   (clk),
      .done  (done[8]),
      .errors(errors[8])
  );

  tb_ram_env #(
      .TWO_PORT(1'b1),
      .WORDS   (16),
      .WIDTH   (8)
  ) env_1r1w_16x8 (
      .clk   (clk),
      .done  (done[5]),
      .errors(errors[5])
  );

  tb_ram_env #(
      .TWO_PORT(1'b1),
      .WORDS   (128),
      .WIDTH   (64)
  ) env_1r1w_128x64 (
      .clk   (clk),
      .done  (done[6]),
      .errors(errors[6])
  );

  // In the macro build the large geometries must reach the macro models.
  // These references do not elaborate if a wrapper fell back to flops.
`ifdef WC_RAM_MACRO_MODELS
  initial begin
    $display("macro models: %0d %0d %0d %0d %0d",
             $bits(env_sp_128x64.g_sp.dut.g_macro_128x64.u_macro.rd_out),
             $bits(env_sp_256x32.g_sp.dut.g_macro_256x32.u_macro.rd_out),
             $bits(env_sp_64x256.g_sp.dut.g_macro_64x256.u_macro.rd_out),
             $bits(env_sp_256x256.g_sp.dut.g_macro_256x256.u_macro.rd_out),
             $bits(env_1r1w_128x64.g_1r1w.dut.g_macro_128x64.u_macro.rdata_out));
  end
`else
  initial begin
    $display("flop models: %0d %0d", $bits(env_sp_128x64.g_sp.dut.g_flops.mem[0]),
             $bits(env_1r1w_128x64.g_1r1w.dut.g_flops.mem[0]));
  end
`endif

  initial begin
    #(64'd1_000_000_000);
    $fatal(1, "watchdog");
  end

  // The envs clear done at time 0. From a random start state the flags can read
  // set before that, so we look only after time 0.
  initial begin
    int total;
    total = 0;
    #1;
    foreach (done[i]) wait (done[i]);
    foreach (errors[i]) total += errors[i];
    if (total == 0) $display("TEST PASSED");
    else $error("%0d errors", total);
    $finish;
  end

endmodule
