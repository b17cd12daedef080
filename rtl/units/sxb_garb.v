// Grant arbiter slice of one output in one crosspoint tile
//
// A request's key is its class position, its cast turn bit and its pointer
// bit. We send each key to the column as one bit of a vector ordered by key,
// so the column finds the best key with an OR reduction and the keys held
// above this tile with a prefix OR, and no key is ever compared. The tile
// grants when it holds the best key and no earlier tile of the column does.
// The pointer bits of every class live here as thermometer bits, and the turn
// and pointer bits of each request are kept beside the snapshot, so a grant
// step starts from flops.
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
    input wire garb_snap,

    // Snapshot being taken: the classes chosen with and without the tile's
    // accept, one-hot, and the lane 1 class after it
    input wire                     snap_acc,
    input wire [  NUM_CLASSES-1:0] snap_el_base,
    input wire [  NUM_CLASSES-1:0] snap_el_acc,
    input wire [  NUM_CLASSES-1:0] snap_hc_base,
    input wire [  NUM_CLASSES-1:0] snap_hc_acc,
    input wire                     snap_hc_best,
    input wire [NUM_CLASSES*3-1:0] snap_rank,
    input wire [              2:0] row_lane_next_class,
    input wire                     row_lane_promote,

    // Snapshot of the tile
    input wire       tile_uc_valid,
    input wire [2:0] tile_uc_class,
    input wire [2:0] tile_uc_pos,
    input wire [2:0] tile_hc_class,
    input wire [2:0] tile_hc_pos,
    input wire [1:0] tile_mc_req,

    // Row and column state
    input wire [              2:0] row_lane_class,
    input wire                     row_open_uc,
    input wire [              1:0] row_open_mc,
    input wire [NUM_CLASSES*3-1:0] col_rank,
    input wire [  NUM_CLASSES-1:0] col_turn_uc,

    // Column reduction and prefix
    output wire [NUM_CLASSES*4-1:0] garb_vec,
    input  wire [NUM_CLASSES*4-1:0] col_above,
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
        if (request && (pos == idx[2:0])) key_bit[(NC-1-idx)*4+(turn?2 : 0)+(ptr?1 : 0)] = 1'b1;
      end
    end
  endfunction

  // Only class 0's position is read here, the others come with the snapshot
  generate
    if (NC > 1) begin : g_rank_rest
      wire unused_rank = &{1'b0, col_rank[NC*3-1:3]};
    end
  endgenerate

  // Turn and pointer bits of the requests, and whether the hold candidate
  // is offered in the next grant step 1
  reg garb_el_turn_q;
  reg garb_el_ptr_q;
  reg garb_hc_turn_q;
  reg garb_hc_ptr_q;
  reg [2:0] garb_mc1_pos_q;
  reg garb_mc1_turn_q;
  reg garb_mc1_ptr_q;
  reg garb_use_hc_q;

  // Unicast candidates: the hold candidate takes part in iteration 1 only
  wire [VEC_W-1:0] garb_el_vec = key_bit(tile_uc_valid, tile_uc_pos, garb_el_turn_q, garb_el_ptr_q);
  wire [VEC_W-1:0] garb_hc_vec = key_bit(1'b1, tile_hc_pos, garb_hc_turn_q, garb_hc_ptr_q);
  wire [VEC_W-1:0] garb_uc_vec = !row_open_uc ? {VEC_W{1'b0}} :
      (garb_use_hc_q ? garb_hc_vec : garb_el_vec);

  // Multicast candidates, lane 0 is class 0
  wire garb_mc0_req = tile_mc_req[0] && row_open_mc[0];
  wire garb_mc1_req = tile_mc_req[1] && row_open_mc[1];

  wire [VEC_W-1:0] garb_mc0_vec = key_bit(
      garb_mc0_req, col_rank[2:0], !col_turn_uc[0], garb_mptr_q[0]
  );
  wire [VEC_W-1:0] garb_mc1_vec = key_bit(
      garb_mc1_req, garb_mc1_pos_q, garb_mc1_turn_q, garb_mc1_ptr_q
  );

  // Two candidates of one tile never share a key
  assign garb_vec = garb_uc_vec | garb_mc0_vec | garb_mc1_vec;

  // First tile of the column with the best key: no better key in the
  // column and none of its own key above it
  wire [VEC_W-1:0] garb_first = ~col_above & ~col_prev;
  wire garb_win_uc = col_open && (|(garb_uc_vec & garb_first));
  wire garb_win_mc0 = col_open && (|(garb_mc0_vec & garb_first));
  wire garb_win_mc1 = col_open && (|(garb_mc1_vec & garb_first));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      garb_uc_q   <= 1'b0;
      garb_mc_q   <= 2'b00;
      garb_hold_q <= 1'b0;
    end else begin
      garb_uc_q   <= garb_step && garb_win_uc && !garb_use_hc_q;
      garb_mc_q   <= garb_step ? {garb_win_mc1, garb_win_mc0} : 2'b00;
      garb_hold_q <= garb_step && garb_win_uc && garb_use_hc_q;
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

  // Request bits at the snapshot. The lookups are made for both outcomes of
  // the accept, which then selects, to keep them off the accept path.
  wire snap_el_turn = snap_acc ? (|(col_turn_uc & snap_el_acc)) : (|(col_turn_uc & snap_el_base));
  wire snap_el_ptr = snap_acc ? (|(garb_gptr_q & snap_el_acc)) : (|(garb_gptr_q & snap_el_base));
  wire snap_hc_turn = snap_acc ? (|(col_turn_uc & snap_hc_acc)) : (|(col_turn_uc & snap_hc_base));
  wire snap_hc_ptr = snap_acc ? (|(garb_gptr_q & snap_hc_acc)) : (|(garb_gptr_q & snap_hc_base));
  wire [2:0] snap_mc1_class = row_lane_promote ? row_lane_next_class : row_lane_class;

  // An iteration 1 accept after the snapshot (one iteration) moves a turn or
  // pointer that the next round already holds, so the copies follow it
  wire upd_el = col_upd_valid && (col_upd_class == tile_uc_class);
  wire upd_hc = col_upd_valid && (col_upd_class == tile_hc_class);
  wire upd_mc1 = col_upd_valid && (col_upd_class == row_lane_class);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      garb_el_turn_q  <= 1'b0;
      garb_el_ptr_q   <= 1'b1;
      garb_hc_turn_q  <= 1'b0;
      garb_hc_ptr_q   <= 1'b1;
      garb_mc1_pos_q  <= 3'd0;
      garb_mc1_turn_q <= 1'b1;
      garb_mc1_ptr_q  <= 1'b1;
      garb_use_hc_q   <= 1'b0;
    end else if (garb_snap) begin
      garb_el_turn_q  <= snap_el_turn;
      garb_el_ptr_q   <= snap_el_ptr;
      garb_hc_turn_q  <= snap_hc_turn;
      garb_hc_ptr_q   <= snap_hc_ptr;
      garb_mc1_pos_q  <= class_pos(snap_rank, snap_mc1_class);
      garb_mc1_turn_q <= !class_bit(col_turn_uc, snap_mc1_class);
      garb_mc1_ptr_q  <= class_bit(garb_mptr_q, snap_mc1_class);
      garb_use_hc_q   <= snap_hc_best;
    end else begin
      if (upd_el) garb_el_turn_q <= col_upd_mc;
      if (upd_el && !col_upd_mc) garb_el_ptr_q <= garb_ptr_new;
      if (upd_hc) garb_hc_turn_q <= col_upd_mc;
      if (upd_hc && !col_upd_mc) garb_hc_ptr_q <= garb_ptr_new;
      if (upd_mc1) garb_mc1_turn_q <= !col_upd_mc;
      if (upd_mc1 && col_upd_mc) garb_mc1_ptr_q <= garb_ptr_new;
      if (garb_first_step) garb_use_hc_q <= 1'b0;
    end
  end

endmodule
