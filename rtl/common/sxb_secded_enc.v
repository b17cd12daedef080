// Extended Hamming encoder: Hamming check bits in check[CHECK_W-2:0], overall
// parity in the top bit.
module sxb_secded_enc #(
    parameter DATA_W  = 64,
    parameter CHECK_W = $clog2(DATA_W + $clog2(DATA_W) + 1) + 1
) (
    input  wire [ DATA_W-1:0] data,
    output wire [CHECK_W-1:0] check
);

  localparam HAM_W = CHECK_W - 1;

  `include "sxb_secded_fn.vh"

  wire [HAM_W-1:0] ham;

  genvar bit_idx;
  generate
    for (bit_idx = 0; bit_idx < HAM_W; bit_idx = bit_idx + 1) begin : g_check
      localparam [DATA_W-1:0] MASK = check_mask(bit_idx);
      assign ham[bit_idx] = ^(data & MASK);
    end
  endgenerate

  assign check = {(^data) ^ (^ham), ham};

endmodule
