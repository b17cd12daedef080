// Round-robin pick of one request, by parallel prefix
module sxb_seq_pick #(
    parameter WIDTH = 8
) (
    input wire [WIDTH-1:0] req,
    input wire [WIDTH-1:0] above,
    output wire any,
    output wire [WIDTH-1:0] grant,
    output wire [WIDTH-1:0] above_next
);

  localparam LEVELS = $clog2(WIDTH);

  wire [WIDTH-1:0] upper_req = req & above;
  wire use_upper = |upper_req;

  // Exclusive prefix OR of both request vectors, Kogge-Stone
  wire [WIDTH-1:0] upper_scan[0:LEVELS];
  wire [WIDTH-1:0] full_scan[0:LEVELS];

  assign upper_scan[0] = upper_req << 1;
  assign full_scan[0]  = req << 1;

  genvar level;
  generate
    for (level = 0; level < LEVELS; level = level + 1) begin : g_scan
      assign upper_scan[level+1] = upper_scan[level] | (upper_scan[level] << (1 << level));
      assign full_scan[level+1]  = full_scan[level] | (full_scan[level] << (1 << level));
    end
  endgenerate

  wire [WIDTH-1:0] upper_before = upper_scan[LEVELS];
  wire [WIDTH-1:0] full_before = full_scan[LEVELS];

  assign any = |req;
  assign grant = use_upper ? (upper_req & ~upper_before) : (req & ~full_before);

  // The pointer moves to the request after the one taken
  assign above_next = use_upper ? upper_before : full_before;

endmodule
