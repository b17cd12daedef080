// Simulation model of the ASAP7 fakeram7_256x34 macro
module fakeram7_256x34 (
    rd_out,
    addr_in,
    we_in,
    wd_in,
    clk,
    ce_in
);
  localparam BITS = 34;
  localparam WORD_DEPTH = 256;
  localparam ADDR_WIDTH = 8;
  `include "sxb_fakeram_body.svh"
endmodule
