// Error-free SECDED stand-ins for the input buffer proofs

// No memory word is corrupted in the proofs, so we spare the solver the
// syndrome trees
module sxb_secded_enc #(
    parameter DATA_W  = 64,
    parameter CHECK_W = $clog2(DATA_W + $clog2(DATA_W) + 1) + 1
) (
    input  wire [ DATA_W-1:0] data,
    output wire [CHECK_W-1:0] check
);

  assign check = {CHECK_W{1'b0}};

  wire unused_ok = &{1'b0, data};

endmodule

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

  assign data_fixed = data;
  assign err_single = 1'b0;
  assign err_double = 1'b0;

  wire unused_ok = &{1'b0, check};

endmodule
