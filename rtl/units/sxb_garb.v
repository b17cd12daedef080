// Grant arbiter slice of one output in one crosspoint tile
//
// A request's key is its class position, its cast turn bit and its pointer
// bit. We send each key to the column as one bit of a vector ordered by key,
// so the column finds the best key with an OR reduction and the keys held
// above this tile with a prefix OR, and no key is ever compared. The tile
// grants when it holds the best key and no earlier tile of the column does.
// The pointer bits of every class live here as thermometer bits.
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

    // Column reduction and prefix
    output wire [NUM_CLASSES*4-1:0] garb_vec,
    input  wire [NUM_CLASSES*4-1:0] col_best,
    input  wire [NUM_CLASSES*4-1:0] col_prev,
    input  wire                     col_open,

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
  localparam NC = NUM_CLASSES;
  localparam VEC_W = NC * 4;
  localparam integer LAST_PORT_I = RADIX - 1;
  localparam [PORT_W-1:0] LAST_PORT = LAST_PORT_I[PORT_W-1:0];

  reg [NC-1:0] garb_gptr_q;
  reg [NC-1:0] garb_mptr_q;

  // Bit of a per-class vector, zero for a class out of range
  function automatic class_bit;
    input [NC-1:0] vector;
    input [2:0] class_id;
    integer idx;
    begin
      class_bit = 1'b0;
      for (idx = 0; idx < NC; idx = idx + 1) begin
        if (class_id == idx[2:0]) class_bit = vector[idx];
      end
    end
  endfunction

  function automatic [2:0] class_pos;
    input [NC*3-1:0] ranks;
    input [2:0] class_id;
    integer idx;
    begin
      class_pos = 3'd0;
      for (idx = 0; idx < NC; idx = idx + 1) begin
        if (class_id == idx[2:0]) class_pos = ranks[idx*3+:3];
      end
    end
  endfunction

  // Key as one bit of the ordered vector: position 0 ranks highest, then the
  // turn bit, then the pointer bit
  function automatic [VEC_W-1:0] key_bit;
    input request;
    input [2:0] pos;
    input turn;
    input ptr;
    integer idx;
    begin
      key_bit = {VEC_W{1'b0}};
      for (idx = 0; idx < NC; idx = idx + 1) begin
        if (request && (pos == idx[2:0])) key_bit[(NC-1-idx)*4+{turn, ptr}] = 1'b1;
      end
    end
  endfunction

  // Unicast candidates. The hold candidate takes part in iteration 1 only,
  // and both keys are formed first because the step flag arrives late.
  wire garb_use_hc = garb_first_step && tile_hc_best;
  wire garb_el_turn = class_bit(col_turn_uc, tile_uc_class);
  wire garb_el_ptr = class_bit(garb_gptr_q, tile_uc_class);
  wire garb_hc_turn = class_bit(col_turn_uc, tile_hc_class);
  wire garb_hc_ptr = class_bit(garb_gptr_q, tile_hc_class);

  wire [VEC_W-1:0] garb_el_vec = key_bit(tile_uc_valid, tile_uc_pos, garb_el_turn, garb_el_ptr);
  wire [VEC_W-1:0] garb_hc_vec = key_bit(1'b1, tile_hc_pos, garb_hc_turn, garb_hc_ptr);
  wire [VEC_W-1:0] garb_uc_vec = !row_open_uc ? {VEC_W{1'b0}} :
      (garb_use_hc ? garb_hc_vec : garb_el_vec);

  // Multicast candidates, lane 0 is class 0
  wire garb_mc0_req = tile_mc_req[0] && row_open_mc[0];
  wire garb_mc1_req = tile_mc_req[1] && row_open_mc[1];
  wire [2:0] garb_mc1_pos = class_pos(col_rank, row_lane_class);
  wire garb_mc1_turn = !class_bit(col_turn_uc, row_lane_class);
  wire garb_mc1_ptr = class_bit(garb_mptr_q, row_lane_class);

  wire [VEC_W-1:0] garb_mc0_vec = key_bit(
      garb_mc0_req, col_rank[2:0], !col_turn_uc[0], garb_mptr_q[0]
  );
  wire [VEC_W-1:0] garb_mc1_vec = key_bit(garb_mc1_req, garb_mc1_pos, garb_mc1_turn, garb_mc1_ptr);

  // Two candidates of one tile never share a key
  assign garb_vec = garb_uc_vec | garb_mc0_vec | garb_mc1_vec;

  // First tile of the column with the best key
  wire [VEC_W-1:0] garb_first = col_best & ~col_prev;
  wire garb_win_uc = col_open && (|(garb_uc_vec & garb_first));
  wire garb_win_mc0 = col_open && (|(garb_mc0_vec & garb_first));
  wire garb_win_mc1 = col_open && (|(garb_mc1_vec & garb_first));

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
      garb_gptr_q <= {NC{1'b1}};
      garb_mptr_q <= {NC{1'b1}};
    end else if (col_upd_valid) begin
      for (k = 0; k < NC; k = k + 1) begin
        if (col_upd_class == k[2:0]) begin
          if (col_upd_mc) garb_mptr_q[k] <= garb_ptr_new;
          else garb_gptr_q[k] <= garb_ptr_new;
        end
      end
    end
  end

endmodule
