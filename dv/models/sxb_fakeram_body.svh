// Shared body of the fakeram simulation models. The including module declares
// BITS, WORD_DEPTH and ADDR_WIDTH and lists the ports in its header.

output reg [BITS-1:0] rd_out;
input [ADDR_WIDTH-1:0] addr_in;
input we_in;
input [BITS-1:0] wd_in;
input clk;
input ce_in;

reg [BITS-1:0] mem[0:WORD_DEPTH-1];

// By default the output holds while ce_in is low and during writes. With
// +fakeram_no_hold it behaves as the platform's own models do: unknown after a
// cycle without ce_in, and the old word of the address after a write.
bit no_hold;
initial no_hold = $test$plusargs("fakeram_no_hold");

always @(posedge clk) begin
  if ($isunknown(ce_in)) begin
    $warning("%m: ce_in is unknown");
    rd_out <= 'x;
  end else if (ce_in) begin
    if ($isunknown(we_in) || $isunknown(addr_in)) begin
      $error("%m: access with we_in=%b addr_in=%h", we_in, addr_in);
      rd_out <= 'x;
    end else if (we_in) begin
      mem[addr_in] <= wd_in;
      if (no_hold) rd_out <= mem[addr_in];
    end else begin
      rd_out <= mem[addr_in];
    end
  end else if (no_hold) begin
    rd_out <= 'x;
  end
end

// Error injection
task automatic inject(input int addr, input int bit_a, input int bit_b, input bit double);
  if (addr < 0 || addr >= WORD_DEPTH || bit_a < 0 || bit_a >= BITS ||
      (double && (bit_b < 0 || bit_b >= BITS || bit_b == bit_a))) begin
    $error("%m: bad inject addr=%0d bits %0d/%0d", addr, bit_a, bit_b);
  end else begin
    mem[addr][bit_a] = ~mem[addr][bit_a];
    if (double) mem[addr][bit_b] = ~mem[addr][bit_b];
  end
endtask

function automatic logic [BITS-1:0] peek(input int addr);
  return mem[addr];
endfunction

task automatic poke(input int addr, input logic [BITS-1:0] value);
  mem[addr] = value;
endtask
