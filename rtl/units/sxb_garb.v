// Grant arbiter slice of one output in one crosspoint tile
//
// We build the tile's key from its best unicast request and the two multicast
// lanes, hand it to the column prefix tree and grant when this tile is the
// first one whose key equals the column maximum. The key is the class position
// (inverted so that larger is better), the cast turn bit, the pointer bit and
// a valid bit. The pointer bits of every class live here as thermometer bits.
module sxb_garb #(
    parameter RADIX = 64,
    parameter NUM_CLASSES = 4
) (
    input wire clk,
    input wire rst_n,
    input wire [$clog2(RADIX)-1:0] garb_row,

    // Step control
    input wire garb_step,
    input wire garb_first_step,

    // Snapshot of the tile
    input wire       tile_uc_valid,
    input wire [2:0] tile_uc_class,
    input wire [2:0] tile_uc_pos,
    input wire [2:0] tile_hc_class,
    input wire [2:0] tile_hc_pos,
    input wire       tile_hc_best,
    input wire [1:0] tile_mc_req,

    // Row and column state
    input wire [              2:0] row_lane_class,
    input wire                     row_open_uc,
    input wire [              1:0] row_open_mc,
    input wire [NUM_CLASSES*3-1:0] col_rank,
    input wire [  NUM_CLASSES-1:0] col_turn_uc,

    // Column prefix tree
    output wire [5:0] garb_key,
    input  wire [5:0] col_prefix_prev,
    input  wire [5:0] col_total,
    input  wire       col_open,

    // Pointer update after an iteration 1 accept in this column
    input wire                     col_upd_valid,
    input wire                     col_upd_mc,
    input wire [              2:0] col_upd_class,
    input wire [$clog2(RADIX)-1:0] col_upd_in,

    // Grants of the step
    output reg       garb_uc_q,
    output reg [1:0] garb_mc_q,
    output reg       garb_hold_q
);

  localparam PORT_W = $clog2(RADIX);
  localparam KEY_W = 6;
  localparam integer LAST_PORT_I = RADIX - 1;
  localparam [PORT_W-1:0] LAST_PORT = LAST_PORT_I[PORT_W-1:0];

  reg [NUM_CLASSES-1:0] garb_gptr_q;
  reg [NUM_CLASSES-1:0] garb_mptr_q;

  // Bit of a per-class vector, zero for a class out of range
  function automatic class_bit;
    input [NUM_CLASSES-1:0] vector;
    input [2:0] class_id;
    integer idx;
    begin
      class_bit = 1'b0;
      for (idx = 0; idx < NUM_CLASSES; idx = idx + 1) begin
        if (class_id == idx[2:0]) class_bit = vector[idx];
      end
    end
  endfunction

  function automatic [2:0] class_pos;
    input [NUM_CLASSES*3-1:0] ranks;
    input [2:0] class_id;
    integer idx;
    begin
      class_pos = 3'd0;
      for (idx = 0; idx < NUM_CLASSES; idx = idx + 1) begin
        if (class_id == idx[2:0]) class_pos = ranks[idx*3+:3];
      end
    end
  endfunction

  // Unicast candidate: the hold candidate takes part in iteration 1 only
  wire garb_use_hc = garb_first_step && tile_hc_best;
  wire [2:0] garb_uc_class = garb_use_hc ? tile_hc_class : tile_uc_class;
  wire [2:0] garb_uc_pos = garb_use_hc ? tile_hc_pos : tile_uc_pos;
  wire garb_uc_req = row_open_uc && (garb_use_hc || tile_uc_valid);

  wire [KEY_W-1:0] garb_uc_key = garb_uc_req ? {~garb_uc_pos, class_bit(
      col_turn_uc, garb_uc_class
  ), class_bit(
      garb_gptr_q, garb_uc_class
  ), 1'b1} : {KEY_W{1'b0}};

  // Multicast candidates, lane 0 is class 0
  wire garb_mc0_req = tile_mc_req[0] && row_open_mc[0];
  wire garb_mc1_req = tile_mc_req[1] && row_open_mc[1];
  wire [2:0] garb_mc1_pos = class_pos(col_rank, row_lane_class);

  wire [KEY_W-1:0] garb_mc0_key = garb_mc0_req ?
      {~col_rank[2:0], ~col_turn_uc[0], garb_mptr_q[0], 1'b1} : {KEY_W{1'b0}};
  wire [KEY_W-1:0] garb_mc1_key = garb_mc1_req ? {~garb_mc1_pos, ~class_bit(
      col_turn_uc, row_lane_class
  ), class_bit(
      garb_mptr_q, row_lane_class
  ), 1'b1} : {KEY_W{1'b0}};

  // Tile key; two candidates of one tile never tie
  wire [KEY_W-1:0] garb_mc_key = (garb_mc0_key > garb_mc1_key) ? garb_mc0_key : garb_mc1_key;
  assign garb_key = (garb_uc_key > garb_mc_key) ? garb_uc_key : garb_mc_key;

  // First tile of the column with the maximum key
  wire garb_win = col_open && garb_key[0] && (garb_key == col_total) &&
      (col_prefix_prev != col_total);
  wire garb_win_uc = garb_win && (garb_key == garb_uc_key);
  wire garb_win_mc0 = garb_win && (garb_key == garb_mc0_key);
  wire garb_win_mc1 = garb_win && (garb_key == garb_mc1_key);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      garb_uc_q   <= 1'b0;
      garb_mc_q   <= 2'b00;
      garb_hold_q <= 1'b0;
    end else begin
      garb_uc_q   <= garb_step && garb_win_uc && !garb_use_hc;
      garb_mc_q   <= garb_step ? {garb_win_mc1, garb_win_mc0} : 2'b00;
      garb_hold_q <= garb_step && garb_win_uc && garb_use_hc;
    end
  end

  // Pointer to the slice after the accepting input, all ones when that wraps
  wire [PORT_W:0] garb_upd_next = {1'b0, col_upd_in} + 1'b1;
  wire garb_ptr_new = (garb_upd_next <= {1'b0, garb_row}) || (col_upd_in == LAST_PORT);

  integer k;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      garb_gptr_q <= {NUM_CLASSES{1'b1}};
      garb_mptr_q <= {NUM_CLASSES{1'b1}};
    end else if (col_upd_valid) begin
      for (k = 0; k < NUM_CLASSES; k = k + 1) begin
        if (col_upd_class == k[2:0]) begin
          if (col_upd_mc) garb_mptr_q[k] <= garb_ptr_new;
          else garb_gptr_q[k] <= garb_ptr_new;
        end
      end
    end
  end

endmodule
