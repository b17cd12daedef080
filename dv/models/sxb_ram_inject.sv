// Error injection into one sxb_ram_sp instance, bound into every wrapper by
// sxb_ram_inject_bind.sv. Call u_inject.inject(addr, bit_a, bit_b, double) on
// the wrapper instance; the flip is in place before the next clock edge. The
// tile geometry below must match the wrapper's.
module sxb_ram_inject #(
    parameter DEPTH = 256,
    parameter WIDTH = 32
) ();

  localparam FLOP_MAX_BITS = 4096;
  localparam USE_FLOPS = (DEPTH * WIDTH) <= FLOP_MAX_BITS;
  localparam TILE_DEPTH = (DEPTH <= 64) ? 64 : (DEPTH <= 128) ? 128 : 256;
  localparam TILE_ADDR_W = $clog2(TILE_DEPTH);
  localparam NUM_ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam WIDE_W = (TILE_DEPTH == 128) ? 64 : 256;
  localparam NARROW_W = 32;
  localparam REM_W = WIDTH % WIDE_W;
  localparam REM_NARROW = (REM_W + NARROW_W - 1) / NARROW_W;
  localparam USE_NARROW = (TILE_DEPTH == 256) && (REM_W != 0) && (REM_NARROW <= 6);
  localparam NUM_WIDE = (WIDTH / WIDE_W) + (((REM_W != 0) && !USE_NARROW) ? 1 : 0);
  localparam NUM_NARROW = USE_NARROW ? REM_NARROW : 0;
  localparam NUM_COLS = NUM_WIDE + NUM_NARROW;

  // Request broadcast to the tiles
  event flip_ev;
  int   flip_addr;
  int   flip_bit_a;
  int   flip_bit_b;
  bit   flip_double;

  // Column of a bit and the bit's position within the column
  function automatic int col_of(input int bit_index);
    if (bit_index < NUM_WIDE * WIDE_W) return bit_index / WIDE_W;
    return NUM_WIDE + (bit_index - NUM_WIDE * WIDE_W) / NARROW_W;
  endfunction

  function automatic int col_lsb(input int col);
    if (col < NUM_WIDE) return col * WIDE_W;
    return NUM_WIDE * WIDE_W + (col - NUM_WIDE) * NARROW_W;
  endfunction

  function automatic bit uses_flops();
    return USE_FLOPS;
  endfunction

  task automatic inject(input int addr, input int bit_a, input int bit_b, input bit double);
    if (addr < 0 || addr >= DEPTH || bit_a < 0 || bit_a >= WIDTH ||
        (double && (bit_b < 0 || bit_b >= WIDTH || bit_b == bit_a))) begin
      $error("%m: bad inject addr=%0d bits %0d/%0d", addr, bit_a, bit_b);
    end else begin
      flip_addr   = addr;
      flip_bit_a  = bit_a;
      flip_bit_b  = bit_b;
      flip_double = double;
      ->flip_ev;
    end
  endtask

  generate
    if (USE_FLOPS) begin : g_flop
      always @(flip_ev) begin
        sxb_ram_sp.g_flop.mem[flip_addr][flip_bit_a] = ~sxb_ram_sp.g_flop.mem[flip_addr][flip_bit_a];
        if (flip_double) begin
          sxb_ram_sp.g_flop.mem[flip_addr][flip_bit_b] = ~sxb_ram_sp.g_flop.mem[flip_addr][flip_bit_b];
        end
      end
    end else begin : g_tile
      genvar row;
      genvar col;
      for (row = 0; row < NUM_ROWS; row = row + 1) begin : g_row
        for (col = 0; col < NUM_COLS; col = col + 1) begin : g_col
          // Bits of this tile, as flip_bit_a and flip_bit_b hit it
          bit hit_a;
          bit hit_b;
          int tile_addr;
          always @(flip_ev) begin
            hit_a = (flip_addr / TILE_DEPTH) == row && col_of(flip_bit_a) == col;
            hit_b = flip_double && (flip_addr / TILE_DEPTH) == row && col_of(flip_bit_b) == col;
            tile_addr = flip_addr % TILE_DEPTH;
            if (hit_a && hit_b) begin
              g_kind.tile_inject(tile_addr, flip_bit_a - col_lsb(col), flip_bit_b - col_lsb(col),
                                 1'b1);
            end else if (hit_a) begin
              g_kind.tile_inject(tile_addr, flip_bit_a - col_lsb(col), 0, 1'b0);
            end else if (hit_b) begin
              g_kind.tile_inject(tile_addr, flip_bit_b - col_lsb(col), 0, 1'b0);
            end
          end

          if (col >= NUM_WIDE) begin : g_kind
            task automatic tile_inject(input int addr, input int bit_a, input int bit_b,
                                       input bit double);
              sxb_ram_sp.g_tile.g_row[row].g_col[col].g_narrow.u_macro.inject(addr, bit_a, bit_b,
                                                                              double);
            endtask
          end else if (TILE_DEPTH == 64) begin : g_kind
            task automatic tile_inject(input int addr, input int bit_a, input int bit_b,
                                       input bit double);
              sxb_ram_sp.g_tile.g_row[row].g_col[col].g_wide.g_64x256.u_macro.inject(addr, bit_a,
                                                                                     bit_b, double);
            endtask
          end else if (TILE_DEPTH == 128) begin : g_kind
            task automatic tile_inject(input int addr, input int bit_a, input int bit_b,
                                       input bit double);
              sxb_ram_sp.g_tile.g_row[row].g_col[col].g_wide.g_128x64.u_macro.inject(addr, bit_a,
                                                                                     bit_b, double);
            endtask
          end else begin : g_kind
            task automatic tile_inject(input int addr, input int bit_a, input int bit_b,
                                       input bit double);
              sxb_ram_sp.g_tile.g_row[row].g_col[col].g_wide.g_256x256.u_macro.inject(
                  addr, bit_a, bit_b, double);
            endtask
          end
        end
      end
    end
  endgenerate

endmodule
