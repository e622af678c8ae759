// Single-port RAM: PDK macros where they fit, flops otherwise
module wc_ram_sp #(
    parameter  int unsigned WORDS  = 256,
    parameter  int unsigned WIDTH  = 32,
    localparam int unsigned ADDR_W = (WORDS > 1) ? $clog2(WORDS) : 1
) (
    input  logic              clk,
    input  logic              en,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

  localparam int unsigned FLOP_LIMIT_BITS = 4096;
  localparam bit BIG = WORDS * WIDTH > FLOP_LIMIT_BITS;
  localparam bit FITS_256X256 = BIG && WORDS == 256 && WIDTH == 256;
  localparam bit FITS_128X64 = BIG && WORDS == 128 && WIDTH == 64;
  localparam bit FITS_64X256 = BIG && WORDS == 64 && WIDTH == 256;
  localparam bit FITS_256X32 = BIG && WORDS == 256 && WIDTH == 32;
  localparam bit FITS_512X256 = BIG && WORDS == 512 && WIDTH == 256;

  // The macros are used in synthesis, and in simulation only when their own
  // models are compiled in (WC_RAM_MACRO_MODELS), so a plain RTL run needs no
  // macro files.
`ifdef SYNTHESIS
  localparam bit USE_MACRO = 1'b1;
`elsif WC_RAM_MACRO_MODELS
  localparam bit USE_MACRO = 1'b1;
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  generate
    if (USE_MACRO && FITS_256X256) begin : g_macro_256x256
      fakeram7_256x256 u_macro (
          .clk    (clk),
          .ce_in  (en),
          .we_in  (en & we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end else if (USE_MACRO && FITS_128X64) begin : g_macro_128x64
      fakeram7_128x64 u_macro (
          .clk    (clk),
          .ce_in  (en),
          .we_in  (en & we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end else if (USE_MACRO && FITS_64X256) begin : g_macro_64x256
      fakeram7_64x256 u_macro (
          .clk    (clk),
          .ce_in  (en),
          .we_in  (en & we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end else if (USE_MACRO && FITS_256X32) begin : g_macro_256x32
      fakeram7_256x32 u_macro (
          .clk    (clk),
          .ce_in  (en),
          .we_in  (en & we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end else if (USE_MACRO && FITS_512X256) begin : g_macro_512x256
      // Two 256 x 256 macros, split on the top address bit. The half that
      // answers a read is registered with the read, so the select lines up
      // with the macro's output. Like that output it is data and is not reset.
      logic [WIDTH-1:0] half_rdata[2];
      logic             read_upper;

      for (genvar half = 0; half < 2; half++) begin : g_half
        logic selected;
        assign selected = en && addr[ADDR_W-1] == 1'(half);

        fakeram7_256x256 u_macro (
            .clk    (clk),
            .ce_in  (selected),
            .we_in  (selected & we),
            .addr_in(addr[ADDR_W-2:0]),
            .wd_in  (wdata),
            .rd_out (half_rdata[half])
        );
      end

      always_ff @(posedge clk) begin
        if (en && !we) read_upper <= addr[ADDR_W-1];
      end

      assign rdata = read_upper ? half_rdata[1] : half_rdata[0];
    end else begin : g_flops
      // Arrays of 4,096 bits or less, and larger geometries that have no
      // macro in the PDK, are built from flops. Contents are data and are not
      // reset.
      logic [WIDTH-1:0] mem[WORDS];

      always_ff @(posedge clk) begin
        if (en) begin
          if (we) begin
            mem[addr] <= wdata;
          end else begin
            rdata <= mem[addr];
          end
        end
      end
    end
  endgenerate

`ifndef SYNTHESIS
  initial begin
    assert (WORDS >= 2)
    else $fatal(1, "wc_ram_sp needs at least two words");
  end

  a_addr_range :
  assert property (@(posedge clk) en |-> 32'(addr) < WORDS);
`endif

endmodule
