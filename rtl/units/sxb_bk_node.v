// One OR node of a Brent-Kung prefix network
module sxb_bk_node #(
    parameter KEY_W = 1
) (
    input  wire [KEY_W-1:0] node_low,
    input  wire [KEY_W-1:0] node_high,
    output wire [KEY_W-1:0] node_out
);

  assign node_out = node_low | node_high;

endmodule
