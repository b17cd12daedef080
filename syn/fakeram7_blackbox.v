// Port declarations of the ASAP7 fakeram macros, read as black boxes by lint,
// elaboration and synthesis

module fakeram7_128x64 (
    output wire [63:0] rd_out,
    input wire [6:0] addr_in,
    input wire we_in,
    input wire [63:0] wd_in,
    input wire clk,
    input wire ce_in
);
endmodule

module fakeram7_2048x39 (
    output wire [38:0] rd_out,
    input wire [10:0] addr_in,
    input wire we_in,
    input wire [38:0] wd_in,
    input wire clk,
    input wire ce_in
);
endmodule

module fakeram7_256x256 (
    output wire [255:0] rd_out,
    input wire [7:0] addr_in,
    input wire we_in,
    input wire [255:0] wd_in,
    input wire clk,
    input wire ce_in
);
endmodule

module fakeram7_256x32 (
    output wire [31:0] rd_out,
    input wire [7:0] addr_in,
    input wire we_in,
    input wire [31:0] wd_in,
    input wire clk,
    input wire ce_in
);
endmodule

module fakeram7_256x34 (
    output wire [33:0] rd_out,
    input wire [7:0] addr_in,
    input wire we_in,
    input wire [33:0] wd_in,
    input wire clk,
    input wire ce_in
);
endmodule

module fakeram7_64x21 (
    output wire [20:0] rd_out,
    input wire [5:0] addr_in,
    input wire we_in,
    input wire [20:0] wd_in,
    input wire clk,
    input wire ce_in
);
endmodule

module fakeram7_64x25 (
    output wire [24:0] rd_out,
    input wire [5:0] addr_in,
    input wire we_in,
    input wire [24:0] wd_in,
    input wire clk,
    input wire ce_in
);
endmodule

module fakeram7_64x256 (
    output wire [255:0] rd_out,
    input wire [5:0] addr_in,
    input wire we_in,
    input wire [255:0] wd_in,
    input wire clk,
    input wire ce_in
);
endmodule

module fakeram7_64x28 (
    output wire [27:0] rd_out,
    input wire [5:0] addr_in,
    input wire we_in,
    input wire [27:0] wd_in,
    input wire clk,
    input wire ce_in
);
endmodule
