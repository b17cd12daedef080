// Grant arbiter slice of one output in one crosspoint tile
//
// A request's key is its class position, its cast turn bit and its pointer
// bit, numbered so that a better key is a higher number. We register the keys
// of the next grant step in the cycle before it, already gated by the row's
// accept decision, and send the column a thermometer of them (every key at or
// below the tile's best), so the column's OR says for every key whether a
// better one exists and its prefix whether an earlier tile holds an equal one.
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
    // accept, one-hot, the lane 1 class after it and the row's new enable
    input wire                     snap_acc,
    input wire [  NUM_CLASSES-1:0] snap_el_base,
    input wire [  NUM_CLASSES-1:0] snap_el_acc,
    input wire [  NUM_CLASSES-1:0] snap_hc_base,
    input wire [  NUM_CLASSES-1:0] snap_hc_acc,
    input wire                     snap_hc_best_base,
    input wire                     snap_hc_best_acc,
    input wire [NUM_CLASSES*3-1:0] snap_rank,
    input wire [              2:0] row_lane_next_class,
    input wire                     row_lane_promote,
    input wire                     snap_row_en,

    // Snapshot of the tile
    input wire       tile_uc_valid,
    input wire [2:0] tile_uc_class,
    input wire [2:0] tile_uc_pos,
    input wire [2:0] tile_hc_class,
    input wire [2:0] tile_hc_pos,
    input wire [1:0] tile_mc_req,
    input wire [1:0] tile_mc_res_next,

    // Row and column state
    input wire [              2:0] row_lane_class,
    input wire                     row_open_uc,
    input wire [              1:0] row_open_mc,
    input wire                     row_mc_en,
    input wire                     row_take_uc,
    input wire [              1:0] row_take_mc,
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
  localparam KEY_W = $clog2(VEC_W);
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

  // Key number: position 0 ranks highest, then the turn bit, then the
  // pointer bit. Bit KEY_W says the key is valid.
  function automatic [KEY_W:0] key_of;
    input request;
    input [2:0] pos;
    input turn;
    input ptr;
    integer idx;
    /* verilator lint_off UNUSEDSIGNAL */
    integer value;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      key_of = {(KEY_W + 1) {1'b0}};
      for (idx = 0; idx < NC; idx = idx + 1) begin
        value = (NC - 1 - idx) * 4 + (turn ? 2 : 0) + (ptr ? 1 : 0);
        if (request && (pos == idx[2:0])) key_of = {1'b1, value[KEY_W-1:0]};
      end
    end
  endfunction

  // Every key at or below a valid key
  function automatic [VEC_W-1:0] key_therm;
    input [KEY_W:0] key;
    integer idx;
    begin
      for (idx = 0; idx < VEC_W; idx = idx + 1) begin
        key_therm[idx] = key[KEY_W] && (idx[KEY_W-1:0] <= key[KEY_W-1:0]);
      end
    end
  endfunction

  function automatic [VEC_W-1:0] key_onehot;
    input [KEY_W:0] key;
    integer idx;
    begin
      for (idx = 0; idx < VEC_W; idx = idx + 1) begin
        key_onehot[idx] = key[KEY_W] && (idx[KEY_W-1:0] == key[KEY_W-1:0]);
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

  // Keys of the next grant step, gated, and their thermometer
  reg [KEY_W:0] garb_uc_key_q;
  reg [KEY_W:0] garb_mc0_key_q;
  reg [KEY_W:0] garb_mc1_key_q;
  reg [VEC_W-1:0] garb_therm_q;

  assign garb_vec = garb_therm_q;

  // First tile of the column with the best key: no better key in the
  // column and none of its own key above it
  wire [VEC_W-1:0] garb_first = ~col_above & ~col_prev;
  wire garb_win_uc = col_open && (|(key_onehot(garb_uc_key_q) & garb_first));
  wire garb_win_mc0 = col_open && (|(key_onehot(garb_mc0_key_q) & garb_first));
  wire garb_win_mc1 = col_open && (|(key_onehot(garb_mc1_key_q) & garb_first));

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
  wire snap_hc_best = snap_acc ? snap_hc_best_acc : snap_hc_best_base;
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

  // Keys of grant step 1 from the snapshot. The key and thermometer of every
  // class are formed from the ranks, turns and pointers alone, and the class
  // one-hots of both outcomes of the tile's own accept only select among
  // them, to keep the encode off the snapshot's path from the rooms.
  wire [NC*(KEY_W+1)-1:0] snap_class_key;
  wire [NC*VEC_W-1:0] snap_class_therm;

  genvar cls;
  generate
    for (cls = 0; cls < NC; cls = cls + 1) begin : g_class_key
      assign snap_class_key[cls*(KEY_W+1)+:KEY_W+1] = key_of(
          1'b1, snap_rank[cls*3+:3], col_turn_uc[cls], garb_gptr_q[cls]
      );
      assign snap_class_therm[cls*VEC_W+:VEC_W] = key_therm(snap_class_key[cls*(KEY_W+1)+:KEY_W+1]);
    end
  endgenerate

  function automatic [KEY_W:0] pick_key;
    input [NC-1:0] onehot;
    input [NC*(KEY_W+1)-1:0] keys;
    integer idx;
    begin
      pick_key = {(KEY_W + 1) {1'b0}};
      for (idx = 0; idx < NC; idx = idx + 1) begin
        if (onehot[idx]) pick_key = pick_key | keys[idx*(KEY_W+1)+:KEY_W+1];
      end
    end
  endfunction

  function automatic [VEC_W-1:0] pick_therm;
    input [NC-1:0] onehot;
    input [NC*VEC_W-1:0] therms;
    integer idx;
    begin
      pick_therm = {VEC_W{1'b0}};
      for (idx = 0; idx < NC; idx = idx + 1) begin
        if (onehot[idx]) pick_therm = pick_therm | therms[idx*VEC_W+:VEC_W];
      end
    end
  endfunction

  wire [NC-1:0] snap_uc_one_base = snap_hc_best_base ? snap_hc_base : snap_el_base;
  wire [NC-1:0] snap_uc_one_acc = snap_hc_best_acc ? snap_hc_acc : snap_el_acc;
  wire [KEY_W:0] snap_uc_key_base = pick_key(snap_uc_one_base, snap_class_key);
  wire [KEY_W:0] snap_uc_key_acc = pick_key(snap_uc_one_acc, snap_class_key);
  wire [VEC_W-1:0] snap_uc_therm_base = pick_therm(snap_uc_one_base, snap_class_therm);
  wire [VEC_W-1:0] snap_uc_therm_acc = pick_therm(snap_uc_one_acc, snap_class_therm);

  wire [KEY_W:0] snap_mc0_key = key_of(
      1'b1, snap_rank[2:0], !class_bit(col_turn_uc, 3'd0), garb_mptr_q[0]
  );
  wire [2:0] snap_mc1_pos_now = class_pos(snap_rank, row_lane_class);
  wire snap_mc1_turn_now = !class_bit(col_turn_uc, row_lane_class);
  wire snap_mc1_ptr_now = class_bit(garb_mptr_q, row_lane_class);
  wire [2:0] snap_mc1_pos_next = class_pos(snap_rank, row_lane_next_class);
  wire snap_mc1_turn_next = !class_bit(col_turn_uc, row_lane_next_class);
  wire snap_mc1_ptr_next = class_bit(garb_mptr_q, row_lane_next_class);
  wire [KEY_W:0] snap_mc1_key_now = key_of(
      1'b1, snap_mc1_pos_now, snap_mc1_turn_now, snap_mc1_ptr_now
  );
  wire [KEY_W:0] snap_mc1_key_next = key_of(
      1'b1, snap_mc1_pos_next, snap_mc1_turn_next, snap_mc1_ptr_next
  );
  wire [KEY_W:0] snap_mc1_key = row_lane_promote ? snap_mc1_key_next : snap_mc1_key_now;
  wire [1:0] snap_mc_req = tile_mc_res_next & {2{snap_row_en}};

  wire [KEY_W:0] snap_uc_key = snap_acc ? snap_uc_key_acc : snap_uc_key_base;
  wire [KEY_W:0] snap_mc0_gated = snap_mc0_key & {(KEY_W + 1) {snap_mc_req[0]}};
  wire [KEY_W:0] snap_mc1_gated = snap_mc1_key & {(KEY_W + 1) {snap_mc_req[1]}};
  wire [VEC_W-1:0] snap_uc_therm = snap_acc ? snap_uc_therm_acc : snap_uc_therm_base;
  wire [VEC_W-1:0] snap_mc0_therm = key_therm(snap_mc0_key) & {VEC_W{snap_mc_req[0]}};
  wire [VEC_W-1:0] snap_mc1_therm_now = key_therm(snap_mc1_key_now);
  wire [VEC_W-1:0] snap_mc1_therm_next = key_therm(snap_mc1_key_next);
  wire [VEC_W-1:0] snap_mc1_therm = (row_lane_promote ? snap_mc1_therm_next : snap_mc1_therm_now) &
      {VEC_W{snap_mc_req[1]}};
  wire [VEC_W-1:0] snap_therm = snap_uc_therm | snap_mc0_therm | snap_mc1_therm;

  // Keys of grant steps 2 to K from the registered requests, gated by the
  // row's state after this cycle's accept, with a lane still open to the
  // lane that took. With one iteration the cycles before grant step 1 load
  // them too, after the turn and pointer copies have followed the report.
  wire next_open_uc = row_open_uc && !row_take_uc && (row_take_mc == 2'b00);
  wire next_open_mc0 = row_open_mc[0] && !row_take_uc && !row_take_mc[1];
  wire next_open_mc1 = row_open_mc[1] && !row_take_uc && !row_take_mc[0];
  wire [1:0] next_mc_req = tile_mc_res_next & {2{row_mc_en}};

  wire [KEY_W:0] next_el_key = key_of(tile_uc_valid, tile_uc_pos, garb_el_turn_q, garb_el_ptr_q);
  wire [KEY_W:0] next_hc_key = key_of(1'b1, tile_hc_pos, garb_hc_turn_q, garb_hc_ptr_q);
  wire [KEY_W:0] next_uc_key = garb_use_hc_q ? next_hc_key : next_el_key;
  wire [KEY_W:0] next_mc0_key = key_of(1'b1, col_rank[2:0], !col_turn_uc[0], garb_mptr_q[0]);
  wire [KEY_W:0] next_mc1_key = key_of(1'b1, garb_mc1_pos_q, garb_mc1_turn_q, garb_mc1_ptr_q);

  // The late take gates the keys and thermometers only at the end
  wire next_mc0_on = next_open_mc0 && next_mc_req[0];
  wire next_mc1_on = next_open_mc1 && next_mc_req[1];
  wire [KEY_W:0] next_uc_gated = next_uc_key & {(KEY_W + 1) {next_open_uc}};
  wire [KEY_W:0] next_mc0_gated = next_mc0_key & {(KEY_W + 1) {next_mc0_on}};
  wire [KEY_W:0] next_mc1_gated = next_mc1_key & {(KEY_W + 1) {next_mc1_on}};
  wire [VEC_W-1:0] next_uc_therm = key_therm(next_uc_key) & {VEC_W{next_open_uc}};
  wire [VEC_W-1:0] next_mc0_therm = key_therm(next_mc0_key) & {VEC_W{next_mc0_on}};
  wire [VEC_W-1:0] next_mc1_therm = key_therm(next_mc1_key) & {VEC_W{next_mc1_on}};
  wire [VEC_W-1:0] next_therm = next_uc_therm | next_mc0_therm | next_mc1_therm;

  // Held through the grant step that reads them
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      garb_uc_key_q  <= {(KEY_W + 1) {1'b0}};
      garb_mc0_key_q <= {(KEY_W + 1) {1'b0}};
      garb_mc1_key_q <= {(KEY_W + 1) {1'b0}};
      garb_therm_q   <= {VEC_W{1'b0}};
    end else if (garb_snap) begin
      garb_uc_key_q  <= snap_uc_key;
      garb_mc0_key_q <= snap_mc0_gated;
      garb_mc1_key_q <= snap_mc1_gated;
      garb_therm_q   <= snap_therm;
    end else if (!garb_step) begin
      garb_uc_key_q  <= next_uc_gated;
      garb_mc0_key_q <= next_mc0_gated;
      garb_mc1_key_q <= next_mc1_gated;
      garb_therm_q   <= next_therm;
    end
  end

  // The grant step's own row gating and request bits are read only by the
  // bound checker, which compares them with the registered keys
  wire unused_now = &{1'b0, tile_mc_req};

endmodule
