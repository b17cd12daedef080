// Simulation model of the ASAP7 fakeram7_256x32 macro
module fakeram7_256x32 (
    rd_out,
    addr_in,
    we_in,
    wd_in,
    clk,
    ce_in
);
  localparam BITS = 32;
  localparam WORD_DEPTH = 256;
  localparam ADDR_WIDTH = 8;
  `include "sxb_fakeram_body.svh"
endmodule
