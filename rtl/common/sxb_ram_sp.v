// Single-port RAM wrapper that keeps arrays of up to 4096 bits in flops and tiles
// larger ones onto ASAP7 fakeram macros (64x256, 128x64, or rows of 256 words
// made of 256x256 and 256x32 slices). Read data arrives the cycle after the read
// and holds until the next read. The macros drive their output only in the
// cycle after a read, so we keep the last word read in a register of our own.
module sxb_ram_sp #(
    parameter DEPTH = 256,
    parameter WIDTH = 32
) (
    input wire clk,
    input wire en,
    input wire we,
    input wire [$clog2(DEPTH)-1:0] addr,
    input wire [WIDTH-1:0] wdata,
    output wire [WIDTH-1:0] rdata
);

  localparam ADDR_W = $clog2(DEPTH);
  localparam FLOP_MAX_BITS = 4096;
  localparam USE_FLOPS = (DEPTH * WIDTH) <= FLOP_MAX_BITS;

  // Tile geometry
  localparam TILE_DEPTH = (DEPTH <= 64) ? 64 : (DEPTH <= 128) ? 128 : 256;
  localparam TILE_ADDR_W = $clog2(TILE_DEPTH);
  localparam NUM_ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam ROW_W = (NUM_ROWS > 1) ? $clog2(NUM_ROWS) : 1;
  localparam ROW_SLOTS = 1 << ROW_W;
  localparam WIDE_W = (TILE_DEPTH == 128) ? 64 : 256;
  localparam NARROW_W = 32;

  // Wide slices first, then 32-bit slices for the remainder. A remainder above
  // 192 bits takes one more wide slice instead of seven narrow ones.
  localparam REM_W = WIDTH % WIDE_W;
  localparam REM_NARROW = (REM_W + NARROW_W - 1) / NARROW_W;
  localparam USE_NARROW = (TILE_DEPTH == 256) && (REM_W != 0) && (REM_NARROW <= 6);
  localparam NUM_WIDE = (WIDTH / WIDE_W) + (((REM_W != 0) && !USE_NARROW) ? 1 : 0);
  localparam NUM_NARROW = USE_NARROW ? REM_NARROW : 0;
  localparam NUM_COLS = NUM_WIDE + NUM_NARROW;
  localparam PAD_W = NUM_WIDE * WIDE_W + NUM_NARROW * NARROW_W;

  generate
    if (USE_FLOPS) begin : g_flop
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_q;

      always @(posedge clk) begin
        if (en) begin
          if (we) begin
            mem[addr] <= wdata;
          end else begin
            rdata_q <= mem[addr];
          end
        end
      end

      assign rdata = rdata_q;
    end else begin : g_tile
      wire [PAD_W-1:0] wdata_pad;
      wire [PAD_W-1:0] row_rdata[0:ROW_SLOTS-1];
      wire [TILE_ADDR_W-1:0] tile_addr;
      wire [ROW_W-1:0] row_sel;
      wire [WIDTH-1:0] macro_rdata;
      reg rd_fresh_q;
      reg [WIDTH-1:0] rd_hold_q;

      // Last word read. The flag needs no reset because it follows en from
      // the first clock, and en is low while the users are in reset.
      always @(posedge clk) begin
        rd_fresh_q <= en && !we;
        if (rd_fresh_q) begin
          rd_hold_q <= macro_rdata;
        end
      end

      assign rdata = rd_fresh_q ? macro_rdata : rd_hold_q;

      assign wdata_pad = {{(PAD_W - WIDTH) {1'b0}}, wdata};

      if (ADDR_W >= TILE_ADDR_W) begin : g_addr
        assign tile_addr = addr[TILE_ADDR_W-1:0];
      end else begin : g_addr_short
        assign tile_addr = {{(TILE_ADDR_W - ADDR_W) {1'b0}}, addr};
      end

      if (NUM_ROWS > 1) begin : g_rows
        reg [ROW_W-1:0] rd_row_q;

        assign row_sel = addr[ADDR_W-1:TILE_ADDR_W];

        // Read row
        always @(posedge clk) begin
          if (en && !we) begin
            rd_row_q <= row_sel;
          end
        end

        assign macro_rdata = row_rdata[rd_row_q][WIDTH-1:0];
      end else begin : g_one_row
        assign row_sel = 1'b0;
        assign macro_rdata = row_rdata[0][WIDTH-1:0];
      end

      // Unused mux inputs of a row count that is not a power of two
      genvar spare;
      for (spare = NUM_ROWS; spare < ROW_SLOTS; spare = spare + 1) begin : g_spare
        assign row_rdata[spare] = {PAD_W{1'b0}};
      end

      genvar row;
      genvar col;
      for (row = 0; row < NUM_ROWS; row = row + 1) begin : g_row
        wire row_ce;
        assign row_ce = en && (row_sel == row);

        for (col = 0; col < NUM_COLS; col = col + 1) begin : g_col
          if (col < NUM_WIDE) begin : g_wide
            localparam LSB = col * WIDE_W;
            if (TILE_DEPTH == 64) begin : g_64x256
              fakeram7_64x256 u_macro (
                  .clk(clk),
                  .ce_in(row_ce),
                  .we_in(we),
                  .addr_in(tile_addr),
                  .wd_in(wdata_pad[LSB+:WIDE_W]),
                  .rd_out(row_rdata[row][LSB+:WIDE_W])
              );
            end else if (TILE_DEPTH == 128) begin : g_128x64
              fakeram7_128x64 u_macro (
                  .clk(clk),
                  .ce_in(row_ce),
                  .we_in(we),
                  .addr_in(tile_addr),
                  .wd_in(wdata_pad[LSB+:WIDE_W]),
                  .rd_out(row_rdata[row][LSB+:WIDE_W])
              );
            end else begin : g_256x256
              fakeram7_256x256 u_macro (
                  .clk(clk),
                  .ce_in(row_ce),
                  .we_in(we),
                  .addr_in(tile_addr),
                  .wd_in(wdata_pad[LSB+:WIDE_W]),
                  .rd_out(row_rdata[row][LSB+:WIDE_W])
              );
            end
          end else begin : g_narrow
            localparam LSB = NUM_WIDE * WIDE_W + (col - NUM_WIDE) * NARROW_W;
            fakeram7_256x32 u_macro (
                .clk(clk),
                .ce_in(row_ce),
                .we_in(we),
                .addr_in(tile_addr),
                .wd_in(wdata_pad[LSB+:NARROW_W]),
                .rd_out(row_rdata[row][LSB+:NARROW_W])
            );
          end
        end
      end
    end
  endgenerate

endmodule
