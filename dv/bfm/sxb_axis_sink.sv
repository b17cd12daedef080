// AXI4-Stream sink for one egress port, with random TREADY and protocol checks
module sxb_axis_sink #(
    parameter DATA_W = 128
) (
    input wire clk,
    input wire rst_n,
    input wire tvalid,
    output logic tready,
    input wire [DATA_W-1:0] tdata,
    input wire [DATA_W/8-1:0] tkeep,
    input wire tlast,
    input wire [7:0] tdest,
    input wire [3:0] tuser
);

  int ready_pct;
  int errors;
  int port;
  logic [31:0] rng;

  // Last cycle's beat, for the hold and no-gap rules
  logic held_valid;
  logic [DATA_W-1:0] held_data;
  logic [DATA_W/8-1:0] held_keep;
  logic held_last;
  logic [7:0] held_dest;
  logic [3:0] held_user;
  bit in_packet;

  function automatic logic [31:0] next_rng();
    rng = rng ^ (rng << 13);
    rng = rng ^ (rng >> 17);
    rng = rng ^ (rng << 5);
    return rng;
  endfunction

  task automatic configure(input int seed, input int pct, input int port_number);
    rng = seed * 32'h85ebca6b + port_number * 32'hc2b2ae35 + 32'h27d4eb2f;
    if (rng == 0) rng = 1;
    ready_pct = pct;
    port = port_number;
  endtask

  task automatic set_ready(input int pct);
    ready_pct = pct;
  endtask

  initial begin
    rng = 32'h1b873593;
    ready_pct = 100;
    errors = 0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tready <= 1'b0;
      held_valid <= 1'b0;
      in_packet = 1'b0;
    end else begin
      // Output rules: a beat stays until taken, and a packet has no gaps
      if (held_valid && !tvalid) begin
        errors++;
        $display("ERROR: sink %0d: time %0t: TVALID fell before the beat was taken", port, $time);
      end else if (held_valid && (tdata !== held_data || tkeep !== held_keep
                   || tlast !== held_last || tdest !== held_dest || tuser !== held_user)) begin
        errors++;
        $display("ERROR: sink %0d: time %0t: beat changed while TREADY was low", port, $time);
      end
      if (in_packet && !tvalid) begin
        errors++;
        $display("ERROR: sink %0d: time %0t: gap inside a packet", port, $time);
      end
      if (tvalid && tready) in_packet = !tlast;

      held_valid <= tvalid && !tready;
      held_data  <= tdata;
      held_keep  <= tkeep;
      held_last  <= tlast;
      held_dest  <= tdest;
      held_user  <= tuser;

      if (ready_pct >= 100) tready <= 1'b1;
      else if (ready_pct <= 0) tready <= 1'b0;
      else tready <= (next_rng() % 100) < ready_pct;
    end
  end

endmodule
