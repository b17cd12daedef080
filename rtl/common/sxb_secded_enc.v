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

  // Codeword position of data bit, skipping the powers of two
  function integer data_pos;
    input integer index;
    integer pos;
    integer count;
    begin
      pos   = 3;
      count = 0;
      while (count < index) begin
        pos = pos + 1;
        if ((pos & (pos - 1)) != 0) begin
          count = count + 1;
        end
      end
      data_pos = pos;
    end
  endfunction

  function [DATA_W-1:0] check_mask;
    input integer check_bit;
    integer index;
    integer pos;
    begin
      for (index = 0; index < DATA_W; index = index + 1) begin
        pos = data_pos(index);
        check_mask[index] = ((pos >> check_bit) & 1) != 0;
      end
    end
  endfunction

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
