// Simulation model of the ASAP7 fakeram7_64x21 macro
module fakeram7_64x21 (
    rd_out,
    addr_in,
    we_in,
    wd_in,
    clk,
    ce_in
);
  localparam BITS = 21;
  localparam WORD_DEPTH = 64;
  localparam ADDR_WIDTH = 6;
  `include "sxb_fakeram_body.svh"
endmodule
