// Simulation model of the ASAP7 fakeram7_2048x39 macro
module fakeram7_2048x39 (
    rd_out,
    addr_in,
    we_in,
    wd_in,
    clk,
    ce_in
);
  localparam BITS = 39;
  localparam WORD_DEPTH = 2048;
  localparam ADDR_WIDTH = 11;
  `include "sxb_fakeram_body.svh"
endmodule
