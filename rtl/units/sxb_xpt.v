// Crosspoint tile array of the iSLIP scheduler
//
// Tile (i, o) holds the request state of input i for output o with one slice
// of output o's grant arbiter and one of input i's accept arbiter. Here we add
// what spans a whole column or row: the Brent-Kung prefix trees, the matched
// state of the round, the cast and tier turns, the multicast lane control of
// each input and the report encoders towards the sequencer.
module sxb_xpt #(
    parameter RADIX = 64,
    parameter DATA_W = 128,
    parameter CELL_BEATS = 8,
    parameter NUM_CLASSES = 4,
    parameter ITERATIONS = 4,
    parameter ING_CELLS = 128,
    parameter EGR_CELLS = 256,
    parameter MAX_PKT_BYTES = 9216
) (
    input wire clk,
    input wire rst_n,
    input wire [$clog2(CELL_BEATS)-1:0] seq_phase,

    // Row events from the buffers
    input wire [RADIX-1:0] voq_evt_valid,
    input wire [RADIX-1:0] voq_evt_enq,
    input wire [RADIX-1:0] voq_evt_len,
    input wire [RADIX * ($clog2(RADIX))-1:0] voq_evt_out,
    input wire [RADIX * (3)-1:0] voq_evt_class,
    input wire [RADIX * (9)-1:0] voq_evt_cells,

    // Row and column state from the sequencer
    input wire [RADIX-1:0] seq_row_en,
    input wire [RADIX-1:0] seq_col_en,
    input wire [RADIX * ($clog2(EGR_CELLS + 1))-1:0] seq_col_room0,
    input wire [RADIX * ($clog2(EGR_CELLS + 1))-1:0] seq_col_roomn,
    input wire [RADIX-1:0] seq_col_hold_valid,
    input wire [RADIX-1:0] seq_col_hold_rsv,
    input wire [RADIX-1:0] seq_col_hold_mc,
    input wire [RADIX * ($clog2(RADIX))-1:0] seq_col_hold_in,
    input wire [RADIX * (3)-1:0] seq_col_hold_class,
    input wire [RADIX * NUM_CLASSES * (3)-1:0] seq_col_rank,

    // Multicast admission
    input wire seq_adm_valid,
    input wire [$clog2(RADIX)-1:0] seq_adm_in,
    input wire seq_adm_lane,
    input wire [2:0] seq_adm_class,
    input wire [8:0] seq_adm_len,
    input wire [RADIX-1:0] seq_adm_fanout,

    // Flush and reinitialization
    input wire seq_flush_valid,
    input wire [$clog2(RADIX)-1:0] seq_flush_port,
    input wire [RADIX-1:0] seq_reinit,

    // Column reports
    output wire [RADIX-1:0] xpt_col_acc_valid,
    output wire [RADIX * ($clog2(RADIX))-1:0] xpt_col_acc_in,
    output wire [RADIX * (3)-1:0] xpt_col_acc_class,
    output wire [RADIX-1:0] xpt_col_acc_mc,
    output wire [RADIX-1:0] xpt_col_acc_first,
    output wire [RADIX * (9)-1:0] xpt_col_acc_len,
    output wire [RADIX-1:0] xpt_col_hold_set,
    output wire [RADIX * ($clog2(RADIX))-1:0] xpt_col_hold_in,
    output wire [RADIX * (3)-1:0] xpt_col_hold_class,
    output wire [RADIX * (9)-1:0] xpt_col_hold_len,
    output wire [RADIX-1:0] xpt_col_first_pend,

    // Row reports
    output wire [RADIX-1:0] xpt_row_acc_valid,
    output wire [RADIX-1:0] xpt_row_acc_mc,
    output wire [RADIX-1:0] xpt_row_acc_lane,
    output wire [RADIX * (3)-1:0] xpt_row_acc_class,
    output wire [RADIX * ($clog2(RADIX))-1:0] xpt_row_acc_out,
    output wire [RADIX * ($clog2(RADIX + 1))-1:0] xpt_row_acc_cnt,
    output wire [2 * RADIX-1:0] xpt_row_adm_free,
    output wire [RADIX-1:0] xpt_row_acc_first,
    output wire [RADIX * (9)-1:0] xpt_row_acc_len,

    // Flush reports: the row walk for reservations owed, and per row the
    // flushed column's multicast bits for the buffer
    input wire seq_walk_valid,
    input wire [$clog2(RADIX)-1:0] seq_walk_row,
    output wire [RADIX * 4-1:0] xpt_walk_owed,
    output wire [4 * (9)-1:0] xpt_walk_len,
    output wire [RADIX * 6-1:0] xpt_row_flush_adj
);

  // verilator lint_off UNUSEDPARAM
  `include "sxb_consts.vh"
  `include "sxb_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam NC = NUM_CLASSES;
  localparam integer SNAP_PHASE_I = SNAP_PHASE;
  localparam [PHASE_W-1:0] PHASE_GRANT1 = 0;
  localparam [PHASE_W-1:0] PHASE_ACCEPT1 = 1;
  localparam [PHASE_W-1:0] PHASE_REPORT1 = 2;
  localparam [PHASE_W-1:0] PHASE_SNAP = SNAP_PHASE_I[PHASE_W-1:0];
  localparam GVEC_W = NC * 4;
  localparam AVEC_W = 4;
  localparam TILES = RADIX * RADIX;
  localparam integer ROOM_RESERVE_I = MAX_PKT_CELLS;
  localparam [CRED_W-1:0] ROOM_RESERVE = ROOM_RESERVE_I[CRED_W-1:0];

  // Phase decode, registered one cycle ahead so that the steps start from
  // flops. The reset values decode phase 0, the phase after reset.
  wire [PHASE_W-1:0] xpt_phase_next = seq_phase + 1'b1;
  wire xpt_next_in_round;

  generate
    if (SNAP_PHASE == CELL_BEATS - 1) begin : g_full_round
      assign xpt_next_in_round = 1'b1;
    end else begin : g_short_round
      assign xpt_next_in_round = (xpt_phase_next <= PHASE_SNAP);
    end
  endgenerate

  reg xpt_first_grant;
  reg xpt_grant_step;
  reg xpt_accept_step;
  reg xpt_first_accept;
  reg xpt_first_report;
  reg xpt_snap;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xpt_first_grant  <= 1'b1;
      xpt_grant_step   <= 1'b1;
      xpt_accept_step  <= 1'b0;
      xpt_first_accept <= 1'b0;
      xpt_first_report <= 1'b0;
      xpt_snap         <= 1'b0;
    end else begin
      xpt_first_grant  <= (xpt_phase_next == PHASE_GRANT1);
      xpt_grant_step   <= !xpt_phase_next[0] && xpt_next_in_round;
      xpt_accept_step  <= xpt_phase_next[0] && xpt_next_in_round;
      xpt_first_accept <= (xpt_phase_next == PHASE_ACCEPT1);
      xpt_first_report <= (xpt_phase_next == PHASE_REPORT1);
      xpt_snap         <= (xpt_phase_next == PHASE_SNAP);
    end
  end

  // Tile signals, column-major (o * RADIX + i) for column logic and
  // row-major (i * RADIX + o) for row logic
  wire [TILES*GVEC_W-1:0] xpt_gvec_cm;
  wire [TILES*GVEC_W-1:0] xpt_gprefix_cm;
  wire [RADIX*GVEC_W-1:0] xpt_col_above;
  wire [TILES*AVEC_W-1:0] xpt_avec_rm;
  wire [TILES*AVEC_W-1:0] xpt_aprefix_rm;
  wire [RADIX*AVEC_W-1:0] xpt_row_above;

  // Unicast grants are read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [TILES-1:0] xpt_gnt_uc_q;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [TILES*2-1:0] xpt_gnt_mc_q;
  wire [TILES-1:0] xpt_hold_q;
  wire [TILES-1:0] xpt_acc_uc_q;
  wire [TILES*2-1:0] xpt_acc_mc_q;
  wire [TILES*CLASS_W-1:0] xpt_acc_class;
  wire [TILES-1:0] xpt_gnt_first;
  wire [TILES*LEN_W-1:0] xpt_gnt_len;
  wire [TILES*CLASS_W-1:0] xpt_hold_class;
  wire [TILES*LEN_W-1:0] xpt_hold_len;
  wire [TILES-1:0] xpt_first_pend;
  wire [TILES*2-1:0] xpt_mc_res;
  wire [TILES*2-1:0] xpt_mc_res_left;
  wire [TILES*2-1:0] xpt_mc_fan;
  wire [TILES*2-1:0] xpt_mc_fan_next;

  // Column state, indexed by output
  reg [RADIX*NC*CLASS_W-1:0] xpt_col_rank_q;
  reg [RADIX-1:0] xpt_col_en_q;
  reg [RADIX*NC-1:0] xpt_col_turn_uc_q;
  reg [RADIX-1:0] xpt_col_matched_q;
  reg [RADIX-1:0] xpt_col_gnt_first_q;
  reg [RADIX*LEN_W-1:0] xpt_col_gnt_len_q;
  wire [RADIX-1:0] xpt_col_open;
  wire [RADIX*CRED_W-1:0] xpt_col_room0_adj;
  wire [RADIX*CRED_W-1:0] xpt_col_roomn_adj;
  wire [RADIX-1:0] xpt_col_hold_valid_snap;
  wire [RADIX-1:0] xpt_col_hold_mc_snap;
  wire [RADIX*PORT_W-1:0] xpt_col_hold_in_snap;
  wire [RADIX*CLASS_W-1:0] xpt_col_hold_class_snap;
  wire [RADIX-1:0] xpt_col_flush;
  wire [RADIX-1:0] xpt_col_upd_valid;

  // Row state, indexed by input
  reg [RADIX-1:0] xpt_row_en_q;
  reg [RADIX-1:0] xpt_row_matched_q;
  reg [RADIX*2-1:0] xpt_row_lock_q;
  reg [RADIX*2-1:0] xpt_row_turn_uc_q;
  wire [RADIX-1:0] xpt_row_open_uc;
  wire [RADIX*2-1:0] xpt_row_open_mc;
  wire [RADIX-1:0] xpt_row_take_uc;
  wire [RADIX*2-1:0] xpt_row_take_mc;
  wire [RADIX-1:0] xpt_row_upd_valid;

  // Multicast lanes, indexed by input * 2 + lane
  reg [RADIX*2-1:0] xpt_lane_valid_q;
  reg [RADIX*2*LEN_W-1:0] xpt_lane_left_q;
  reg [RADIX*2-1:0] xpt_lane_next_valid_q;
  reg [RADIX*2*LEN_W-1:0] xpt_lane_next_len_q;
  reg [RADIX*CLASS_W-1:0] xpt_lane_class_q;
  reg [RADIX*CLASS_W-1:0] xpt_lane_next_class_q;
  wire [RADIX*2-1:0] xpt_lane_adm;
  wire [RADIX*2-1:0] xpt_lane_promote;
  wire [RADIX*2-1:0] xpt_lane_reload;
  wire [RADIX*2-1:0] xpt_lane_empty;

  wire xpt_adm_nonempty = |seq_adm_fanout;

  // One-hot to index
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

  function automatic [PORT_CNT_W-1:0] popcount;
    input [RADIX-1:0] bits;
    integer k;
    begin
      popcount = {PORT_CNT_W{1'b0}};
      for (k = 0; k < RADIX; k = k + 1) popcount = popcount + {{(PORT_CNT_W - 1) {1'b0}}, bits[k]};
    end
  endfunction

  genvar row;
  genvar col;
  genvar bit_index;

  // Tiles
  generate
    for (row = 0; row < RADIX; row = row + 1) begin : g_row_tiles
      for (col = 0; col < RADIX; col = col + 1) begin : g_tile
        localparam integer CM = col * RADIX + row;
        localparam integer RM = row * RADIX + col;
        localparam [PORT_W-1:0] ROW_ID = row;
        localparam [PORT_W-1:0] COL_ID = col;

        wire [GVEC_W-1:0] tile_gprev;
        wire [AVEC_W-1:0] tile_aprev;

        if (row == 0) begin : g_gfirst
          assign tile_gprev = {GVEC_W{1'b0}};
        end else begin : g_gnext
          assign tile_gprev = xpt_gprefix_cm[(CM-1)*GVEC_W+:GVEC_W];
        end
        if (col == 0) begin : g_afirst
          assign tile_aprev = {AVEC_W{1'b0}};
        end else begin : g_anext
          assign tile_aprev = xpt_aprefix_rm[(RM-1)*AVEC_W+:AVEC_W];
        end

        sxb_tile #(
            .RADIX(RADIX),
            .NUM_CLASSES(NUM_CLASSES),
            .ING_CELLS(ING_CELLS),
            .EGR_CELLS(EGR_CELLS)
        ) u_tile (
            .clk(clk),
            .rst_n(rst_n),
            .tile_row(ROW_ID),
            .tile_col(COL_ID),
            .tile_grant_step(xpt_grant_step),
            .tile_first_grant(xpt_first_grant),
            .tile_accept_step(xpt_accept_step),
            .tile_snap(xpt_snap),
            .row_evt_valid(voq_evt_valid[row]),
            .row_evt_enq(voq_evt_enq[row]),
            .row_evt_len(voq_evt_len[row]),
            .row_evt_out(voq_evt_out[row*PORT_W+:PORT_W]),
            .row_evt_class(voq_evt_class[row*CLASS_W+:CLASS_W]),
            .row_evt_cells(voq_evt_cells[row*LEN_W+:LEN_W]),
            .row_en(seq_row_en[row]),
            .col_en(seq_col_en[col]),
            .col_room0(xpt_col_room0_adj[col*CRED_W+:CRED_W]),
            .col_roomn(xpt_col_roomn_adj[col*CRED_W+:CRED_W]),
            .col_hold_valid(xpt_col_hold_valid_snap[col]),
            .col_hold_rsv(seq_col_hold_rsv[col]),
            .col_hold_mc(xpt_col_hold_mc_snap[col]),
            .col_hold_in(xpt_col_hold_in_snap[col*PORT_W+:PORT_W]),
            .col_hold_class(xpt_col_hold_class_snap[col*CLASS_W+:CLASS_W]),
            .col_rank(seq_col_rank[col*NC*CLASS_W+:NC*CLASS_W]),
            .row_lane_class(xpt_lane_class_q[row*CLASS_W+:CLASS_W]),
            .row_lane_next_class(xpt_lane_next_class_q[row*CLASS_W+:CLASS_W]),
            .row_open_uc(xpt_row_open_uc[row]),
            .row_open_mc(xpt_row_open_mc[row*2+:2]),
            .row_mc_en(xpt_row_en_q[row]),
            .col_rank_q(xpt_col_rank_q[col*NC*CLASS_W+:NC*CLASS_W]),
            .col_turn_uc(xpt_col_turn_uc_q[col*NC+:NC]),
            .tile_gvec(xpt_gvec_cm[CM*GVEC_W+:GVEC_W]),
            .col_above(xpt_col_above[col*GVEC_W+:GVEC_W]),
            .col_prev(tile_gprev),
            .col_open(xpt_col_open[col]),
            .col_upd_valid(xpt_col_upd_valid[col]),
            .col_upd_mc(xpt_col_acc_mc[col]),
            .col_upd_class(xpt_col_acc_class[col*CLASS_W+:CLASS_W]),
            .col_upd_in(xpt_col_acc_in[col*PORT_W+:PORT_W]),
            .tile_avec(xpt_avec_rm[RM*AVEC_W+:AVEC_W]),
            .row_above(xpt_row_above[row*AVEC_W+:AVEC_W]),
            .row_prev(tile_aprev),
            .row_take_uc(xpt_row_take_uc[row]),
            .row_take_mc(xpt_row_take_mc[row*2+:2]),
            .row_upd_valid(xpt_row_upd_valid[row]),
            .row_upd_tier0(xpt_row_acc_class[row*CLASS_W+:CLASS_W] == 3'd0),
            .row_upd_out(xpt_row_acc_out[row*PORT_W+:PORT_W]),
            .row_adm_load(xpt_lane_adm[row*2+:2]),
            .col_adm_member(seq_adm_fanout[col]),
            .row_lane_promote(xpt_lane_promote[row*2+:2]),
            .row_lane_reload(xpt_lane_reload[row*2+:2]),
            .col_flush(xpt_col_flush[col]),
            .row_reinit(seq_reinit[row]),
            .tile_gnt_uc_q(xpt_gnt_uc_q[RM]),
            .tile_gnt_mc_q(xpt_gnt_mc_q[RM*2+:2]),
            .tile_hold_q(xpt_hold_q[RM]),
            .tile_acc_uc_q(xpt_acc_uc_q[RM]),
            .tile_acc_mc_q(xpt_acc_mc_q[RM*2+:2]),
            .tile_acc_class(xpt_acc_class[RM*CLASS_W+:CLASS_W]),
            .tile_gnt_first(xpt_gnt_first[RM]),
            .tile_gnt_len(xpt_gnt_len[RM*LEN_W+:LEN_W]),
            .tile_hold_class(xpt_hold_class[RM*CLASS_W+:CLASS_W]),
            .tile_hold_len(xpt_hold_len[RM*LEN_W+:LEN_W]),
            .tile_first_pend(xpt_first_pend[RM]),
            .tile_mc_res(xpt_mc_res[RM*2+:2]),
            .tile_mc_res_left(xpt_mc_res_left[RM*2+:2]),
            .tile_mc_fan(xpt_mc_fan[RM*2+:2]),
            .tile_mc_fan_next(xpt_mc_fan_next[RM*2+:2])
        );
      end
    end
  endgenerate

  // Columns
  generate
    for (col = 0; col < RADIX; col = col + 1) begin : g_col
      // Keys held at or above each tile; the last element is the column's

      sxb_bk_prefix #(
          .COUNT(RADIX),
          .KEY_W(GVEC_W)
      ) u_keys (
          .bk_key(xpt_gvec_cm[col*RADIX*GVEC_W+:RADIX*GVEC_W]),
          .bk_prefix(xpt_gprefix_cm[col*RADIX*GVEC_W+:RADIX*GVEC_W])
      );

      // Keys of the column that rank above each key, a prefix OR from the top
      wire [GVEC_W-1:0] col_total = xpt_gprefix_cm[(col*RADIX+RADIX-1)*GVEC_W+:GVEC_W];
      wire [GVEC_W-1:0] col_total_down;
      wire [GVEC_W-1:0] col_above_down;

      for (bit_index = 0; bit_index < GVEC_W; bit_index = bit_index + 1) begin : g_down
        assign col_total_down[bit_index] = col_total[GVEC_W-1-bit_index];
      end

      sxb_bk_prefix #(
          .COUNT(GVEC_W),
          .KEY_W(1)
      ) u_above (
          .bk_key(col_total_down),
          .bk_prefix(col_above_down)
      );

      assign xpt_col_above[col*GVEC_W+GVEC_W-1] = 1'b0;
      for (bit_index = 0; bit_index < GVEC_W - 1; bit_index = bit_index + 1) begin : g_above
        assign xpt_col_above[col*GVEC_W+bit_index] = col_above_down[GVEC_W-2-bit_index];
      end

      // Column slices of the tile signals
      reg [RADIX-1:0] col_acc_any;
      reg [RADIX-1:0] col_acc_mc;
      reg [RADIX-1:0] col_hold;
      reg [RADIX-1:0] col_gnt_first;
      reg [RADIX-1:0] col_first_pend;
      reg [CLASS_W-1:0] col_acc_class;
      reg [LEN_W-1:0] col_gnt_len;
      reg [CLASS_W-1:0] col_hold_class;
      reg [LEN_W-1:0] col_hold_len;
      integer i;
      integer c;

      always @* begin
        col_acc_class = {CLASS_W{1'b0}};
        col_gnt_len = {LEN_W{1'b0}};
        col_hold_class = {CLASS_W{1'b0}};
        col_hold_len = {LEN_W{1'b0}};
        for (i = 0; i < RADIX; i = i + 1) begin
          col_acc_mc[i] = |xpt_acc_mc_q[(i*RADIX+col)*2+:2];
          col_acc_any[i] = xpt_acc_uc_q[i*RADIX+col] || col_acc_mc[i];
          col_hold[i] = xpt_hold_q[i*RADIX+col];
          col_gnt_first[i] = xpt_gnt_first[i*RADIX+col];
          col_first_pend[i] = xpt_first_pend[i*RADIX+col];
          col_acc_class = col_acc_class | xpt_acc_class[(i*RADIX+col)*CLASS_W+:CLASS_W];
          col_gnt_len = col_gnt_len | xpt_gnt_len[(i*RADIX+col)*LEN_W+:LEN_W];
          col_hold_class = col_hold_class | xpt_hold_class[(i*RADIX+col)*CLASS_W+:CLASS_W];
          col_hold_len = col_hold_len | xpt_hold_len[(i*RADIX+col)*LEN_W+:LEN_W];
        end
      end

      // Accept report, the cycle after each accept step
      wire col_acc_valid = |col_acc_any;
      assign xpt_col_acc_valid[col] = col_acc_valid;
      assign xpt_col_acc_in[col*PORT_W+:PORT_W] = encode(col_acc_any);
      assign xpt_col_acc_class[col*CLASS_W+:CLASS_W] = col_acc_class;
      assign xpt_col_acc_mc[col] = |col_acc_mc;
      assign xpt_col_acc_first[col] = col_acc_valid && xpt_col_gnt_first_q[col];
      assign xpt_col_acc_len[col*LEN_W+:LEN_W] =
          col_acc_valid ? xpt_col_gnt_len_q[col*LEN_W+:LEN_W] : {LEN_W{1'b0}};

      // Hold won in grant step 1, reported in phase 1
      assign xpt_col_hold_set[col] = |col_hold;
      assign xpt_col_hold_in[col*PORT_W+:PORT_W] = encode(col_hold);
      assign xpt_col_hold_class[col*CLASS_W+:CLASS_W] = col_hold_class;
      assign xpt_col_hold_len[col*LEN_W+:LEN_W] = col_hold_len;

      assign xpt_col_first_pend[col] = |col_first_pend;

      // The accept of the step before is not in the matched state yet
      wire col_matched = xpt_col_matched_q[col] || (!xpt_first_grant && col_acc_valid);
      assign xpt_col_open[col] = xpt_grant_step && xpt_col_en_q[col] && !col_matched;

      // Rooms less the reserve of a first cell granted in the last iteration
      wire col_last_first = |col_gnt_first;
      wire [CRED_W-1:0] col_room0 = seq_col_room0[col*CRED_W+:CRED_W];
      wire [CRED_W-1:0] col_roomn = seq_col_roomn[col*CRED_W+:CRED_W];
      wire [CRED_W-1:0] col_room0_left = !col_last_first ? col_room0 :
          ((col_room0 > ROOM_RESERVE) ? col_room0 - ROOM_RESERVE : {CRED_W{1'b0}});
      wire [CRED_W-1:0] col_roomn_left = !col_last_first ? col_roomn :
          ((col_roomn > ROOM_RESERVE) ? col_roomn - ROOM_RESERVE : {CRED_W{1'b0}});

      // With one iteration the hold won in grant step 1 is reported in the
      // snapshot cycle and recorded by the sequencer only at its end. We apply
      // it here as the sequencer will, so the snapshot of the same round sees it.
      if (ITERATIONS == 1) begin : g_hold_now
        localparam SUB_W = (CRED_W > LEN_W) ? CRED_W + 1 : LEN_W + 1;
        wire col_hold_new = xpt_col_hold_set[col] && !seq_col_hold_valid[col];
        wire [SUB_W-1:0] col_held_all = col_hold_new ? {{(SUB_W - LEN_W) {1'b0}}, col_hold_len} :
            {SUB_W{1'b0}};
        wire [SUB_W-1:0] col_held_top = (col_hold_class == {CLASS_W{1'b0}}) ? col_held_all :
            {SUB_W{1'b0}};
        wire [SUB_W-1:0] col_room0_calc = {{(SUB_W - CRED_W) {1'b0}}, col_room0_left} - col_held_top;
        wire [SUB_W-1:0] col_roomn_calc = {{(SUB_W - CRED_W) {1'b0}}, col_roomn_left} - col_held_all;

        assign xpt_col_room0_adj[col*CRED_W+:CRED_W] =
            col_room0_calc[SUB_W-1] ? {CRED_W{1'b0}} : col_room0_calc[CRED_W-1:0];
        assign xpt_col_roomn_adj[col*CRED_W+:CRED_W] =
            col_roomn_calc[SUB_W-1] ? {CRED_W{1'b0}} : col_roomn_calc[CRED_W-1:0];
        assign xpt_col_hold_valid_snap[col] = seq_col_hold_valid[col] || col_hold_new;
        assign xpt_col_hold_mc_snap[col] = seq_col_hold_mc[col] && !col_hold_new;
        assign xpt_col_hold_in_snap[col*PORT_W+:PORT_W] = col_hold_new ?
            xpt_col_hold_in[col*PORT_W+:PORT_W] : seq_col_hold_in[col*PORT_W+:PORT_W];
        assign xpt_col_hold_class_snap[col*CLASS_W+:CLASS_W] = col_hold_new ?
            col_hold_class : seq_col_hold_class[col*CLASS_W+:CLASS_W];
      end else begin : g_hold_before
        assign xpt_col_room0_adj[col*CRED_W+:CRED_W] = col_room0_left;
        assign xpt_col_roomn_adj[col*CRED_W+:CRED_W] = col_roomn_left;
        assign xpt_col_hold_valid_snap[col] = seq_col_hold_valid[col];
        assign xpt_col_hold_mc_snap[col] = seq_col_hold_mc[col];
        assign xpt_col_hold_in_snap[col*PORT_W+:PORT_W] = seq_col_hold_in[col*PORT_W+:PORT_W];
        assign xpt_col_hold_class_snap[col*CLASS_W+:CLASS_W] =
            seq_col_hold_class[col*CLASS_W+:CLASS_W];
      end

      assign xpt_col_flush[col] = seq_flush_valid && (seq_flush_port == col);
      assign xpt_col_upd_valid[col] = xpt_first_report && col_acc_valid;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          xpt_col_rank_q[col*NC*CLASS_W+:NC*CLASS_W] <= {NC * CLASS_W{1'b0}};
          xpt_col_en_q[col] <= 1'b0;
          xpt_col_matched_q[col] <= 1'b0;
          xpt_col_gnt_first_q[col] <= 1'b0;
          xpt_col_gnt_len_q[col*LEN_W+:LEN_W] <= {LEN_W{1'b0}};
          xpt_col_turn_uc_q[col*NC+:NC] <= {NC{1'b0}};
        end else begin
          if (xpt_snap) begin
            xpt_col_rank_q[col*NC*CLASS_W+:NC*CLASS_W] <= seq_col_rank[col*NC*CLASS_W+:NC*CLASS_W];
            xpt_col_en_q[col] <= seq_col_en[col];
          end
          if (xpt_snap) xpt_col_matched_q[col] <= 1'b0;
          else if (xpt_grant_step) xpt_col_matched_q[col] <= col_matched;
          if (xpt_accept_step) begin
            xpt_col_gnt_first_q[col] <= col_last_first;
            xpt_col_gnt_len_q[col*LEN_W+:LEN_W] <= col_gnt_len;
          end
          // Cast turn of the class served in iteration 1 moves to the other cast
          if (xpt_col_upd_valid[col]) begin
            for (c = 0; c < NC; c = c + 1) begin
              if (col_acc_class == c[CLASS_W-1:0])
                xpt_col_turn_uc_q[col*NC+c] <= xpt_col_acc_mc[col];
            end
          end
        end
      end
    end
  endgenerate

  // Rows
  generate
    for (row = 0; row < RADIX; row = row + 1) begin : g_row
      // Unicast keys held left of each tile; the last element is the row's
      sxb_bk_prefix #(
          .COUNT(RADIX),
          .KEY_W(AVEC_W)
      ) u_keys (
          .bk_key(xpt_avec_rm[row*RADIX*AVEC_W+:RADIX*AVEC_W]),
          .bk_prefix(xpt_aprefix_rm[row*RADIX*AVEC_W+:RADIX*AVEC_W])
      );

      // Unicast keys of the row that rank above each key
      wire [AVEC_W-1:0] row_total = xpt_aprefix_rm[(row*RADIX+RADIX-1)*AVEC_W+:AVEC_W];
      assign xpt_row_above[row*AVEC_W+:AVEC_W] = {
        1'b0, row_total[3], |row_total[3:2], |row_total[3:1]
      };

      wire [RADIX-1:0] row_gnt_mc0;
      wire [RADIX-1:0] row_gnt_mc1;
      wire [RADIX-1:0] row_res0;
      wire [RADIX-1:0] row_res1;
      wire [RADIX-1:0] row_res_left0;
      wire [RADIX-1:0] row_res_left1;
      wire [RADIX-1:0] row_acc_uc;
      wire [RADIX-1:0] row_acc_mc0;
      wire [RADIX-1:0] row_acc_mc1;
      reg [CLASS_W-1:0] row_acc_class;
      integer o;

      for (col = 0; col < RADIX; col = col + 1) begin : g_slice
        assign row_gnt_mc0[col] = xpt_gnt_mc_q[(row*RADIX+col)*2];
        assign row_gnt_mc1[col] = xpt_gnt_mc_q[(row*RADIX+col)*2+1];
        assign row_res0[col] = xpt_mc_res[(row*RADIX+col)*2];
        assign row_res1[col] = xpt_mc_res[(row*RADIX+col)*2+1];
        assign row_res_left0[col] = xpt_mc_res_left[(row*RADIX+col)*2];
        assign row_res_left1[col] = xpt_mc_res_left[(row*RADIX+col)*2+1];
        assign row_acc_mc0[col] = xpt_acc_mc_q[(row*RADIX+col)*2];
        assign row_acc_mc1[col] = xpt_acc_mc_q[(row*RADIX+col)*2+1];
      end
      assign row_acc_uc = xpt_acc_uc_q[row*RADIX+:RADIX];

      always @* begin
        row_acc_class = {CLASS_W{1'b0}};
        for (o = 0; o < RADIX; o = o + 1) begin
          row_acc_class = row_acc_class | xpt_acc_class[(row*RADIX+o)*CLASS_W+:CLASS_W];
        end
      end

      // Accept decision: tier, then cast by the tier's turn
      wire row_total_valid = |row_total;
      wire row_total_tier0 = |row_total[3:2];
      wire row_has_mc0 = |row_gnt_mc0;
      wire row_has_mc1 = |row_gnt_mc1;
      wire row_uc0 = row_total_valid && row_total_tier0;
      wire row_tier0 = row_uc0 || row_has_mc0;
      wire row_has_uc = row_tier0 ? row_uc0 : row_total_valid;
      wire row_has_mc = row_tier0 ? row_has_mc0 : row_has_mc1;
      wire row_turn_uc = xpt_row_turn_uc_q[row*2+(row_tier0?0 : 1)];
      wire [1:0] row_lock = xpt_row_lock_q[row*2+:2];
      wire row_free = (row_lock == 2'b00);
      wire row_pick_uc = row_has_uc && (!row_has_mc || row_turn_uc);
      wire row_pick_mc = row_has_mc && !row_pick_uc;

      assign xpt_row_take_uc[row] = xpt_accept_step && row_free && row_pick_uc;
      assign xpt_row_take_mc[row*2] = xpt_accept_step &&
          ((row_free && row_pick_mc && row_tier0) || (row_lock[0] && row_has_mc0));
      assign xpt_row_take_mc[row*2+1] = xpt_accept_step &&
          ((row_free && row_pick_mc && !row_tier0) || (row_lock[1] && row_has_mc1));

      assign xpt_row_open_uc[row] = xpt_row_en_q[row] && !xpt_row_matched_q[row] && row_free;
      assign xpt_row_open_mc[row*2] = xpt_row_en_q[row] && !xpt_row_matched_q[row] && !row_lock[1];
      assign xpt_row_open_mc[row*2+1] = xpt_row_en_q[row] && !xpt_row_matched_q[row] && !row_lock[0];

      // Accept report, the cycle after each accept step
      wire row_acc_valid = (|row_acc_uc) || (|row_acc_mc0) || (|row_acc_mc1);
      assign xpt_row_acc_valid[row] = row_acc_valid;
      assign xpt_row_acc_mc[row] = (|row_acc_mc0) || (|row_acc_mc1);
      assign xpt_row_acc_lane[row] = |row_acc_mc1;
      assign xpt_row_acc_class[row*CLASS_W+:CLASS_W] = row_acc_class;
      assign xpt_row_acc_out[row*PORT_W+:PORT_W] = encode(row_acc_uc);
      assign xpt_row_acc_cnt[row*PORT_CNT_W+:PORT_CNT_W] = popcount(
          row_acc_uc | row_acc_mc0 | row_acc_mc1
      );
      assign xpt_row_upd_valid[row] = xpt_first_report && (|row_acc_uc);

      // The column of a unicast accept knows whether its grant was a first cell
      // and the length it reserved
      wire [RADIX-1:0] row_acc_first = row_acc_uc & xpt_col_gnt_first_q;
      reg [LEN_W-1:0] row_acc_len;
      integer len_col;

      always @* begin
        row_acc_len = {LEN_W{1'b0}};
        for (len_col = 0; len_col < RADIX; len_col = len_col + 1) begin
          if (row_acc_first[len_col])
            row_acc_len = row_acc_len | xpt_col_gnt_len_q[len_col*LEN_W+:LEN_W];
        end
      end

      assign xpt_row_acc_first[row] = |row_acc_first;
      assign xpt_row_acc_len[row*LEN_W+:LEN_W] = row_acc_len;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          xpt_row_en_q[row] <= 1'b0;
          xpt_row_matched_q[row] <= 1'b0;
          xpt_row_lock_q[row*2+:2] <= 2'b00;
          xpt_row_turn_uc_q[row*2+:2] <= 2'b00;
        end else begin
          if (xpt_snap) xpt_row_en_q[row] <= seq_row_en[row];
          if (xpt_snap) begin
            xpt_row_matched_q[row]   <= 1'b0;
            xpt_row_lock_q[row*2+:2] <= 2'b00;
          end else if (xpt_accept_step) begin
            xpt_row_matched_q[row]   <= xpt_row_matched_q[row] || xpt_row_take_uc[row];
            xpt_row_lock_q[row*2+:2] <= row_lock | xpt_row_take_mc[row*2+:2];
          end
          // Tier turn of iteration 1 moves to the cast not taken
          if (xpt_first_accept && (row_pick_uc || row_pick_mc)) begin
            if (row_tier0) xpt_row_turn_uc_q[row*2] <= row_pick_mc;
            else xpt_row_turn_uc_q[row*2+1] <= row_pick_mc;
          end
        end
      end

      // Multicast lanes
      genvar lane;
      for (lane = 0; lane < 2; lane = lane + 1) begin : g_lane
        localparam integer LN = row * 2 + lane;
        wire lane_valid = xpt_lane_valid_q[LN];
        wire [LEN_W-1:0] lane_left = xpt_lane_left_q[LN*LEN_W+:LEN_W];
        wire lane_next = xpt_lane_next_valid_q[LN];
        wire lane_res = (lane == 0) ? |row_res0 : |row_res1;
        wire lane_res_left = (lane == 0) ? |row_res_left0 : |row_res_left1;
        wire lane_acc = xpt_row_take_mc[LN];
        wire lane_adm = seq_adm_valid && (seq_adm_in == row) && (seq_adm_lane == lane);

        // Cell done when the residue after this step's accept is empty
        wire lane_done = lane_valid && !(lane_acc ? lane_res_left : lane_res);
        wire lane_end = !lane_valid || xpt_lane_empty[LN] || (lane_done && (lane_left <= 1));

        assign xpt_lane_reload[LN] = xpt_snap && lane_done && (lane_left > 1) && !xpt_lane_empty[LN];
        assign xpt_lane_promote[LN] = xpt_snap && lane_end && lane_next;
        assign xpt_lane_adm[LN] = lane_adm && xpt_adm_nonempty;
        assign xpt_row_adm_free[LN] = !lane_next && !lane_adm;

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            xpt_lane_valid_q[LN] <= 1'b0;
            xpt_lane_left_q[LN*LEN_W+:LEN_W] <= {LEN_W{1'b0}};
            xpt_lane_next_valid_q[LN] <= 1'b0;
            xpt_lane_next_len_q[LN*LEN_W+:LEN_W] <= {LEN_W{1'b0}};
          end else if (seq_reinit[row]) begin
            xpt_lane_valid_q[LN] <= 1'b0;
            xpt_lane_next_valid_q[LN] <= 1'b0;
          end else begin
            if (xpt_lane_reload[LN]) begin
              xpt_lane_left_q[LN*LEN_W+:LEN_W] <= lane_left - 1'b1;
            end else if (xpt_lane_promote[LN]) begin
              xpt_lane_valid_q[LN] <= 1'b1;
              xpt_lane_left_q[LN*LEN_W+:LEN_W] <= xpt_lane_next_len_q[LN*LEN_W+:LEN_W];
              xpt_lane_next_valid_q[LN] <= 1'b0;
            end else if (xpt_snap && lane_end) begin
              xpt_lane_valid_q[LN] <= 1'b0;
            end
            if (xpt_lane_adm[LN]) begin
              xpt_lane_next_valid_q[LN] <= 1'b1;
              xpt_lane_next_len_q[LN*LEN_W+:LEN_W] <= seq_adm_len;
            end
          end
        end
      end

      // Lane 0 carries class 0 only
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          xpt_lane_class_q[row*CLASS_W+:CLASS_W] <= {CLASS_W{1'b0}};
          xpt_lane_next_class_q[row*CLASS_W+:CLASS_W] <= {CLASS_W{1'b0}};
        end else begin
          if (xpt_lane_promote[row*2+1])
            xpt_lane_class_q[row*CLASS_W+:CLASS_W] <= xpt_lane_next_class_q[row*CLASS_W+:CLASS_W];
          if (xpt_lane_adm[row*2+1]) xpt_lane_next_class_q[row*CLASS_W+:CLASS_W] <= seq_adm_class;
        end
      end
    end
  endgenerate

  // Flush reports
  //
  // A flush can leave a lane's active packet with no output at all. The lane
  // then ends it at the next snapshot instead of stepping through its cells.
  // Output o never took a cell of the active packet while the lane is on its
  // first cell and o is still in the residue, so we keep a first-cell flag.
  reg  [RADIX*2-1:0] xpt_lane_first_q;
  reg  [RADIX*4-1:0] xpt_walk_owed_q;
  reg  [4*LEN_W-1:0] xpt_walk_len_q;
  wire [RADIX*4-1:0] xpt_walk_gate;

  generate
    for (row = 0; row < RADIX; row = row + 1) begin : g_flush_row
      localparam [PORT_W-1:0] ROW_ID = row;
      reg [1:0] row_fan;
      wire [5:0] row_adj;
      integer o;

      // Bits of the flushed column, empty unless a flush strobe is up
      reg [1:0] col_res;
      reg [1:0] col_fan;
      reg [1:0] col_next;

      always @* begin
        row_fan  = 2'b00;
        col_res  = 2'b00;
        col_fan  = 2'b00;
        col_next = 2'b00;
        for (o = 0; o < RADIX; o = o + 1) begin
          row_fan = row_fan | xpt_mc_fan[(row*RADIX+o)*2+:2];
          if (seq_flush_valid && (seq_flush_port == o[PORT_W-1:0])) begin
            col_res  = col_res | xpt_mc_res[(row*RADIX+o)*2+:2];
            col_fan  = col_fan | xpt_mc_fan[(row*RADIX+o)*2+:2];
            col_next = col_next | xpt_mc_fan_next[(row*RADIX+o)*2+:2];
          end
        end
      end

      // Per lane, {left, fanout, next packet} to take off the buffer's counts.
      // With no active packet the admitted one is the buffer's active packet.
      genvar lane;
      for (lane = 0; lane < 2; lane = lane + 1) begin : g_adj
        localparam integer LN = row * 2 + lane;
        wire active = xpt_lane_valid_q[LN];
        wire next = xpt_lane_next_valid_q[LN] && col_next[lane];
        assign xpt_lane_empty[LN] = active && !row_fan[lane];
        assign row_adj[lane*3+2] = active ? col_res[lane] : next;
        assign row_adj[lane*3+1] = active ? col_fan[lane] : next;
        assign row_adj[lane*3] = active && next;

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) xpt_lane_first_q[LN] <= 1'b0;
          else if (seq_reinit[row]) xpt_lane_first_q[LN] <= 1'b0;
          else if (xpt_lane_promote[LN]) xpt_lane_first_q[LN] <= 1'b1;
          else if (xpt_lane_reload[LN]) xpt_lane_first_q[LN] <= 1'b0;
        end
      end

      assign xpt_row_flush_adj[row*6+:6] = row_adj;

      wire walk_sel = seq_walk_valid && (seq_walk_row == ROW_ID);
      assign xpt_walk_gate[row*4] = walk_sel && xpt_lane_valid_q[row*2] && xpt_lane_first_q[row*2];
      assign xpt_walk_gate[row*4+1] = walk_sel && xpt_lane_next_valid_q[row*2];
      assign xpt_walk_gate[row*4+2] = walk_sel && xpt_lane_valid_q[row*2+1] &&
          xpt_lane_first_q[row*2+1];
      assign xpt_walk_gate[row*4+3] = walk_sel && xpt_lane_next_valid_q[row*2+1];
    end

    // Column bus of the selected row: the outputs that hold a reservation of
    // a packet they never took a cell of
    for (col = 0; col < RADIX; col = col + 1) begin : g_walk_col
      reg [3:0] col_owed;
      integer i;
      always @* begin
        col_owed = 4'b0000;
        for (i = 0; i < RADIX; i = i + 1) begin
          col_owed[0] = col_owed[0] || (xpt_walk_gate[i*4] && xpt_mc_res[(i*RADIX+col)*2]);
          col_owed[1] = col_owed[1] || (xpt_walk_gate[i*4+1] && xpt_mc_fan_next[(i*RADIX+col)*2]);
          col_owed[2] = col_owed[2] || (xpt_walk_gate[i*4+2] && xpt_mc_res[(i*RADIX+col)*2+1]);
          col_owed[3] = col_owed[3] || (xpt_walk_gate[i*4+3] && xpt_mc_fan_next[(i*RADIX+col)*2+1]);
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) xpt_walk_owed_q[col*4+:4] <= 4'b0000;
        else xpt_walk_owed_q[col*4+:4] <= col_owed;
      end
    end
  endgenerate

  // Lengths of the selected row
  reg [4*LEN_W-1:0] walk_len_sel;
  integer walk_index;

  always @* begin
    walk_len_sel = {4 * LEN_W{1'b0}};
    for (walk_index = 0; walk_index < RADIX; walk_index = walk_index + 1) begin
      if (seq_walk_row == walk_index[PORT_W-1:0]) begin
        walk_len_sel = {
          xpt_lane_next_len_q[(walk_index*2+1)*LEN_W+:LEN_W],
          xpt_lane_left_q[(walk_index*2+1)*LEN_W+:LEN_W],
          xpt_lane_next_len_q[(walk_index*2)*LEN_W+:LEN_W],
          xpt_lane_left_q[(walk_index*2)*LEN_W+:LEN_W]
        };
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) xpt_walk_len_q <= {4 * LEN_W{1'b0}};
    else xpt_walk_len_q <= walk_len_sel;
  end

  assign xpt_walk_owed = xpt_walk_owed_q;
  assign xpt_walk_len  = xpt_walk_len_q;

endmodule
