// Five-operand adder with three carry-ins: three carry-save levels, then a
// Kogge-Stone carry network, so that a late operand passes few gates.
module sxb_seq_sum #(
    parameter WIDTH = 12
) (
    input wire [WIDTH-1:0] in_a,
    input wire [WIDTH-1:0] in_b,
    input wire [WIDTH-1:0] in_c,
    input wire [WIDTH-1:0] in_d,
    input wire [WIDTH-1:0] in_e,
    input wire carry_first,
    input wire carry_second,
    input wire carry_third,
    output wire [WIDTH-1:0] sum
);

  localparam LEVELS = (WIDTH > 1) ? $clog2(WIDTH) : 1;

  // Carry-save levels, each carry-in in the free low bit of a carry vector
  wire [WIDTH-1:0] save_sum = in_a ^ in_b ^ in_c;
  wire [WIDTH-1:0] save_major = (in_a & in_b) | (in_a & in_c) | (in_b & in_c);
  wire [WIDTH-1:0] save_carry = {save_major[WIDTH-2:0], carry_first};
  wire [WIDTH-1:0] next_sum = save_sum ^ save_carry ^ in_d;
  wire [WIDTH-1:0] next_major = (save_sum & save_carry) | (save_sum & in_d) | (save_carry & in_d);
  wire [WIDTH-1:0] next_carry = {next_major[WIDTH-2:0], carry_second};
  wire [WIDTH-1:0] last_sum = next_sum ^ next_carry ^ in_e;
  wire [WIDTH-1:0] last_major = (next_sum & next_carry) | (next_sum & in_e) | (next_carry & in_e);
  wire [WIDTH-1:0] last_carry = {last_major[WIDTH-2:0], carry_third};

  // Carry network
  wire [WIDTH-1:0] gen[0:LEVELS];
  wire [WIDTH-1:0] prop[0:LEVELS];

  assign gen[0]  = last_sum & last_carry;
  assign prop[0] = last_sum ^ last_carry;

  genvar level;
  generate
    for (level = 0; level < LEVELS; level = level + 1) begin : g_level
      localparam integer SPAN = 1 << level;
      localparam integer LOW_NUM = (1 << SPAN) - 1;
      localparam [WIDTH-1:0] LOW = LOW_NUM[WIDTH-1:0];
      assign gen[level+1]  = gen[level] | (prop[level] & (gen[level] << SPAN));
      assign prop[level+1] = prop[level] & ((prop[level] << SPAN) | LOW);
    end
  endgenerate

  assign sum = prop[0] ^ {gen[LEVELS][WIDTH-2:0], 1'b0};

  wire unused_top = &{1'b0, save_major[WIDTH-1], next_major[WIDTH-1], last_major[WIDTH-1],
      gen[LEVELS][WIDTH-1]};

endmodule
