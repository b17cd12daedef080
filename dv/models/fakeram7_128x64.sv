// Simulation model of the ASAP7 fakeram7_128x64 macro
module fakeram7_128x64 (
    rd_out,
    addr_in,
    we_in,
    wd_in,
    clk,
    ce_in
);
  localparam BITS = 64;
  localparam WORD_DEPTH = 128;
  localparam ADDR_WIDTH = 7;
  `include "sxb_fakeram_body.svh"
endmodule
