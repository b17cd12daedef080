// Column slice of the crosspoint array: one output's grant reduction and
// prefix, its matched state and turns, its rooms for the snapshot and its
// reports to the sequencer.
module sxb_xpt_col #(
    parameter RADIX = 64,
    parameter CELL_BEATS = 8,
    parameter NUM_CLASSES = 4,
    parameter ITERATIONS = 4,
    parameter EGR_CELLS = 256,
    parameter MAX_PKT_CELLS = 72
) (
    input wire clk,
    input wire rst_n,
    input wire [$clog2(RADIX)-1:0] col_id,

    input wire [$clog2(CELL_BEATS)-1:0] seq_phase,

    // Grant keys of the column's tiles and their prefix, tile 0 first
    input  wire [RADIX*NUM_CLASSES*4-1:0] tile_gvec,
    output wire [RADIX*NUM_CLASSES*4-1:0] col_gprefix,
    output wire [      NUM_CLASSES*4-1:0] col_above,

    // Tile signals of the column, indexed by input
    input wire [  RADIX-1:0] tile_acc_uc_q,
    input wire [RADIX*2-1:0] tile_acc_mc_q,
    input wire [RADIX*3-1:0] tile_acc_class,
    input wire [  RADIX-1:0] tile_hold_q,
    input wire [  RADIX-1:0] tile_gnt_first,
    input wire [RADIX*9-1:0] tile_gnt_len,
    input wire [RADIX*3-1:0] tile_hold_class,
    input wire [RADIX*9-1:0] tile_hold_len,
    input wire [  RADIX-1:0] tile_first_pend,

    // Column state from the sequencer
    input wire                             seq_col_en,
    input wire [$clog2(EGR_CELLS + 1)-1:0] seq_col_room0,
    input wire [$clog2(EGR_CELLS + 1)-1:0] seq_col_roomn,
    input wire                             seq_col_hold_valid,
    input wire                             seq_col_hold_mc,
    input wire [        $clog2(RADIX)-1:0] seq_col_hold_in,
    input wire [                      2:0] seq_col_hold_class,
    input wire [        NUM_CLASSES*3-1:0] seq_col_rank,
    input wire                             seq_flush_valid,
    input wire [        $clog2(RADIX)-1:0] seq_flush_port,

    // Column state for the tiles
    output reg                              col_en_q,
    output reg  [        NUM_CLASSES*3-1:0] col_rank_q,
    output reg  [          NUM_CLASSES-1:0] col_turn_uc_q,
    output wire                             col_open,
    output wire                             col_flush,
    output wire                             col_upd_valid,
    output wire [$clog2(EGR_CELLS + 1)-1:0] col_room0_tile,
    output wire [$clog2(EGR_CELLS + 1)-1:0] col_roomn_tile,
    output wire                             col_room_cut,
    output wire [$clog2(EGR_CELLS + 1)-1:0] col_room0_adj,
    output wire [$clog2(EGR_CELLS + 1)-1:0] col_roomn_adj,
    output wire                             col_hold_valid_snap,
    output wire                             col_hold_mc_snap,
    output wire [        $clog2(RADIX)-1:0] col_hold_in_snap,
    output wire [                      2:0] col_hold_class_snap,

    // Grant of the last step, for the row reports
    output reg       col_gnt_first_q,
    output reg [8:0] col_gnt_len_q,

    // Reports
    output wire                     xpt_col_acc_valid,
    output wire [$clog2(RADIX)-1:0] xpt_col_acc_in,
    output wire [              2:0] xpt_col_acc_class,
    output wire                     xpt_col_acc_mc,
    output wire                     xpt_col_acc_first,
    output wire [              8:0] xpt_col_acc_len,
    output wire                     xpt_col_hold_set,
    output wire [$clog2(RADIX)-1:0] xpt_col_hold_in,
    output wire [              2:0] xpt_col_hold_class,
    output wire [              8:0] xpt_col_hold_len,
    output wire                     xpt_col_first_pend
);

  localparam PORT_W = $clog2(RADIX);
  localparam CRED_W = $clog2(EGR_CELLS + 1);
  localparam LEN_W = 9;
  localparam CLASS_W = 3;
  localparam NC = NUM_CLASSES;
  localparam GVEC_W = NC * 4;
  localparam integer ROOM_RESERVE_I = MAX_PKT_CELLS;
  localparam [CRED_W-1:0] ROOM_RESERVE = ROOM_RESERVE_I[CRED_W-1:0];

  // Own copy of the phase decode
  wire col_first_grant;
  wire col_grant_step;
  wire col_accept_step;
  wire col_first_report;
  wire col_snap;
  /* verilator lint_off UNUSEDSIGNAL */
  wire col_first_accept;
  /* verilator lint_on UNUSEDSIGNAL */

  sxb_xpt_phase #(
      .CELL_BEATS(CELL_BEATS),
      .ITERATIONS(ITERATIONS)
  ) u_phase (
      .clk(clk),
      .rst_n(rst_n),
      .seq_phase(seq_phase),
      .phase_first_grant(col_first_grant),
      .phase_grant_step(col_grant_step),
      .phase_accept_step(col_accept_step),
      .phase_first_accept(col_first_accept),
      .phase_first_report(col_first_report),
      .phase_snap(col_snap)
  );

  function automatic [PORT_W-1:0] encode;
    input [RADIX-1:0] onehot;
    integer k;
    begin
      encode = {PORT_W{1'b0}};
      for (k = 0; k < RADIX; k = k + 1) begin
        if (onehot[k]) encode = encode | k[PORT_W-1:0];
      end
    end
  endfunction

  // Key thermometers of the tiles at or above each tile. The last element
  // holds every key at or below the column's best, so a key better than k
  // exists when its bit k+1 is set.
  sxb_bk_prefix #(
      .COUNT(RADIX),
      .KEY_W(GVEC_W)
  ) u_keys (
      .bk_key(tile_gvec),
      .bk_prefix(col_gprefix)
  );

  assign col_above = {1'b0, col_gprefix[(RADIX-1)*GVEC_W+1+:GVEC_W-1]};

  // Reports gathered down the column
  reg [RADIX-1:0] col_acc_any;
  reg [RADIX-1:0] col_acc_mc;
  reg [CLASS_W-1:0] col_acc_class;
  reg [LEN_W-1:0] col_gnt_len;
  reg [CLASS_W-1:0] col_hold_class;
  reg [LEN_W-1:0] col_hold_len;
  integer i;
  integer c;

  always @* begin
    col_acc_class  = {CLASS_W{1'b0}};
    col_gnt_len    = {LEN_W{1'b0}};
    col_hold_class = {CLASS_W{1'b0}};
    col_hold_len   = {LEN_W{1'b0}};
    for (i = 0; i < RADIX; i = i + 1) begin
      col_acc_mc[i]  = |tile_acc_mc_q[i*2+:2];
      col_acc_any[i] = tile_acc_uc_q[i] || col_acc_mc[i];
      col_acc_class  = col_acc_class | tile_acc_class[i*CLASS_W+:CLASS_W];
      col_gnt_len    = col_gnt_len | tile_gnt_len[i*LEN_W+:LEN_W];
      col_hold_class = col_hold_class | tile_hold_class[i*CLASS_W+:CLASS_W];
      col_hold_len   = col_hold_len | tile_hold_len[i*LEN_W+:LEN_W];
    end
  end

  // Accept report, the cycle after each accept step
  wire col_acc_valid = |col_acc_any;
  assign xpt_col_acc_valid = col_acc_valid;
  assign xpt_col_acc_in = encode(col_acc_any);
  assign xpt_col_acc_class = col_acc_class;
  assign xpt_col_acc_mc = |col_acc_mc;
  assign xpt_col_acc_first = col_acc_valid && col_gnt_first_q;
  assign xpt_col_acc_len = col_acc_valid ? col_gnt_len_q : {LEN_W{1'b0}};

  // Hold won in grant step 1, reported in phase 1
  assign xpt_col_hold_set = |tile_hold_q;
  assign xpt_col_hold_in = encode(tile_hold_q);
  assign xpt_col_hold_class = col_hold_class;
  assign xpt_col_hold_len = col_hold_len;

  assign xpt_col_first_pend = |tile_first_pend;

  // The accept of the step before is not in the matched state yet
  reg  col_matched_q;
  wire col_matched = col_matched_q || (!col_first_grant && col_acc_valid);
  assign col_open = col_grant_step && col_en_q && !col_matched;

  // Rooms less the reserve of a first cell granted in the last iteration.
  // With two iterations or more the tiles get the rooms as they come and
  // make the cut themselves, and the adjusted rooms go to the checkers only.
  wire col_last_first = |tile_gnt_first;
  wire [CRED_W-1:0] col_room0_left = !col_last_first ? seq_col_room0 :
      ((seq_col_room0 > ROOM_RESERVE) ? seq_col_room0 - ROOM_RESERVE : {CRED_W{1'b0}});
  wire [CRED_W-1:0] col_roomn_left = !col_last_first ? seq_col_roomn :
      ((seq_col_roomn > ROOM_RESERVE) ? seq_col_roomn - ROOM_RESERVE : {CRED_W{1'b0}});

  // With one iteration the hold won in grant step 1 is reported in the
  // snapshot cycle and recorded by the sequencer only at its end. We apply
  // it here as the sequencer will, so the snapshot of the same round sees it.
  generate
    if (ITERATIONS == 1) begin : g_hold_now
      localparam SUB_W = (CRED_W > LEN_W) ? CRED_W + 1 : LEN_W + 1;
      wire col_hold_new = xpt_col_hold_set && !seq_col_hold_valid;
      wire [SUB_W-1:0] col_held_all = col_hold_new ? {{(SUB_W - LEN_W) {1'b0}}, col_hold_len} :
          {SUB_W{1'b0}};
      wire [SUB_W-1:0] col_held_top = (col_hold_class == {CLASS_W{1'b0}}) ? col_held_all :
          {SUB_W{1'b0}};
      wire [SUB_W-1:0] col_room0_calc = {{(SUB_W - CRED_W) {1'b0}}, col_room0_left} - col_held_top;
      wire [SUB_W-1:0] col_roomn_calc = {{(SUB_W - CRED_W) {1'b0}}, col_roomn_left} - col_held_all;

      assign col_room0_adj = col_room0_calc[SUB_W-1] ? {CRED_W{1'b0}} : col_room0_calc[CRED_W-1:0];
      assign col_roomn_adj = col_roomn_calc[SUB_W-1] ? {CRED_W{1'b0}} : col_roomn_calc[CRED_W-1:0];
      assign col_hold_valid_snap = seq_col_hold_valid || col_hold_new;
      assign col_hold_mc_snap = seq_col_hold_mc && !col_hold_new;
      assign col_hold_in_snap = col_hold_new ? xpt_col_hold_in : seq_col_hold_in;
      assign col_hold_class_snap = col_hold_new ? col_hold_class : seq_col_hold_class;
      assign col_room0_tile = col_room0_adj;
      assign col_roomn_tile = col_roomn_adj;
      assign col_room_cut = 1'b0;
    end else begin : g_hold_before
      assign col_room0_adj = col_room0_left;
      assign col_roomn_adj = col_roomn_left;
      assign col_hold_valid_snap = seq_col_hold_valid;
      assign col_hold_mc_snap = seq_col_hold_mc;
      assign col_hold_in_snap = seq_col_hold_in;
      assign col_hold_class_snap = seq_col_hold_class;
      assign col_room0_tile = seq_col_room0;
      assign col_roomn_tile = seq_col_roomn;
      assign col_room_cut = col_last_first;
    end
  endgenerate

  assign col_flush = seq_flush_valid && (seq_flush_port == col_id);
  assign col_upd_valid = col_first_report && col_acc_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      col_rank_q <= {NC * CLASS_W{1'b0}};
      col_en_q <= 1'b0;
      col_matched_q <= 1'b0;
      col_gnt_first_q <= 1'b0;
      col_gnt_len_q <= {LEN_W{1'b0}};
      col_turn_uc_q <= {NC{1'b0}};
    end else begin
      if (col_snap) begin
        col_rank_q <= seq_col_rank;
        col_en_q   <= seq_col_en;
      end
      if (col_snap) col_matched_q <= 1'b0;
      else if (col_grant_step) col_matched_q <= col_matched;
      if (col_accept_step) begin
        col_gnt_first_q <= col_last_first;
        col_gnt_len_q   <= col_gnt_len;
      end
      // Cast turn of the class served in iteration 1 moves to the other cast
      if (col_upd_valid) begin
        for (c = 0; c < NC; c = c + 1) begin
          if (col_acc_class == c[CLASS_W-1:0]) col_turn_uc_q[c] <= xpt_col_acc_mc;
        end
      end
    end
  end

endmodule
