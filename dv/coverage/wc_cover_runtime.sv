// Uses what the coverage builds use, so that Verilator's runtime is compiled once for all
module wc_cover_runtime;
  bit value;

  covergroup value_cg;
    coverpoint value;
  endgroup

  value_cg cov = new();

  initial #1 $finish;
endmodule
