// Extended Hamming decoder. A single error anywhere in the codeword is
// corrected, and one in a check bit leaves the data as it came. An even
// number of flips, or a syndrome that points past the codeword, is flagged as
// a double error and the data is passed through uncorrected.
module sxb_secded_dec #(
    parameter DATA_W  = 64,
    parameter CHECK_W = $clog2(DATA_W + $clog2(DATA_W) + 1) + 1
) (
    input wire [DATA_W-1:0] data,
    input wire [CHECK_W-1:0] check,
    output wire [DATA_W-1:0] data_fixed,
    output wire err_single,
    output wire err_double
);

  localparam HAM_W = CHECK_W - 1;

  `include "sxb_secded_fn.vh"

  localparam integer CODE_LAST = data_pos(DATA_W - 1);
  localparam [HAM_W-1:0] SYNDROME_LAST = CODE_LAST[HAM_W-1:0];

  wire [HAM_W-1:0] syndrome;
  wire parity_err;
  wire syndrome_valid;
  wire [DATA_W-1:0] flip;

  // Syndrome
  genvar bit_idx;
  generate
    for (bit_idx = 0; bit_idx < HAM_W; bit_idx = bit_idx + 1) begin : g_syndrome
      localparam [DATA_W-1:0] MASK = check_mask(bit_idx);
      assign syndrome[bit_idx] = (^(data & MASK)) ^ check[bit_idx];
    end
  endgenerate

  assign parity_err = (^data) ^ (^check);
  // A syndrome past the last code position can only come from a double error.
  // When the code fills its syndrome space there is no such value.
  generate
    if (SYNDROME_LAST >= (1 << HAM_W) - 1) begin : g_full_code
      assign syndrome_valid = 1'b1;
    end else begin : g_short_code
      assign syndrome_valid = (syndrome <= SYNDROME_LAST);
    end
  endgenerate

  // Classification
  assign err_single = parity_err && syndrome_valid;
  assign err_double = (!parity_err && (syndrome != 0)) || (parity_err && !syndrome_valid);

  // Correction
  generate
    for (bit_idx = 0; bit_idx < DATA_W; bit_idx = bit_idx + 1) begin : g_fix
      localparam integer POS = data_pos(bit_idx);
      assign flip[bit_idx] = parity_err && (syndrome == POS[HAM_W-1:0]);
    end
  endgenerate

  assign data_fixed = data ^ flip;

endmodule
