// Elaboration-time check of the parameter set. An illegal combination
// instantiates a module that does not exist, so every tool stops on it.
module sxb_param_check #(
    parameter RADIX = 64,
    parameter DATA_W = 128,
    parameter CELL_BEATS = 8,
    parameter NUM_CLASSES = 4,
    parameter ITERATIONS = 4,
    parameter ING_CELLS = 128,
    parameter EGR_CELLS = 256,
    parameter MAX_PKT_BYTES = 9216
) ();

  `include "sxb_defs.vh"

  localparam RADIX_OK = (RADIX >= 4) && (RADIX <= 128) && ((RADIX & (RADIX - 1)) == 0);
  localparam DATA_OK = (DATA_W == 64) || (DATA_W == 128) || (DATA_W == 256);
  localparam BEATS_OK = (CELL_BEATS == 4) || (CELL_BEATS == 8) || (CELL_BEATS == 16);
  localparam CLASSES_OK = (NUM_CLASSES >= 1) && (NUM_CLASSES <= 8);
  localparam ITER_OK = (ITERATIONS >= 1) && (2 * ITERATIONS <= CELL_BEATS);
  localparam ING_OK = (ING_CELLS >= 16) && (ING_CELLS <= 256) && ((ING_CELLS & (ING_CELLS - 1)) == 0);
  localparam EGR_OK = (EGR_CELLS >= 32) && (EGR_CELLS <= 512) && ((EGR_CELLS & (EGR_CELLS - 1)) == 0);
  localparam PKT_OK = (MAX_PKT_BYTES >= 64) && (MAX_PKT_CELLS <= ING_CELLS) &&
      (2 * MAX_PKT_CELLS <= EGR_CELLS);
  localparam ALL_OK = RADIX_OK && DATA_OK && BEATS_OK && CLASSES_OK && ITER_OK && ING_OK &&
      EGR_OK && PKT_OK;

  generate
    if (!ALL_OK) begin : g_illegal
      sxb_illegal_parameter_set u_illegal ();
    end
  endgenerate

endmodule
