// Crosspoint tile array of the iSLIP scheduler
//
// Tile (i, o) holds the request state of input i for output o with one slice
// of output o's grant arbiter and one of input i's accept arbiter. What spans
// a whole column or row sits in the column and row slices (sxb_xpt_col,
// sxb_xpt_row), and here we only wire them to the tiles and gather the
// reservation walk of the flush.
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
  localparam GVEC_W = NC * 4;
  localparam AVEC_W = 4;
  localparam TILES = RADIX * RADIX;

  // Phase decode of every row and column slice. The copies of row 0 stand
  // for the array in the bound checker.
  wire [RADIX-1:0] xpt_row_first_grant;
  wire [RADIX-1:0] xpt_row_grant_step;
  wire [RADIX-1:0] xpt_row_accept_step;
  wire [RADIX-1:0] xpt_row_snap;
  /* verilator lint_off UNUSEDSIGNAL */
  wire xpt_grant_step = xpt_row_grant_step[0];
  wire xpt_accept_step = xpt_row_accept_step[0];
  wire xpt_snap = xpt_row_snap[0];
  /* verilator lint_on UNUSEDSIGNAL */

  // Tile signals, column-major (o * RADIX + i) for column logic and
  // row-major (i * RADIX + o) for row logic
  // The last prefix element of a column or row is used inside its slice only
  wire [TILES*GVEC_W-1:0] xpt_gvec_cm;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [TILES*GVEC_W-1:0] xpt_gprefix_cm;
  wire [TILES*AVEC_W-1:0] xpt_aprefix_rm;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [RADIX*GVEC_W-1:0] xpt_col_above;
  wire [TILES*AVEC_W-1:0] xpt_avec_rm;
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

  // Column state, indexed by output. The enables, lane flags and adjusted
  // rooms are read only by the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [RADIX-1:0] xpt_col_en_q;
  wire [RADIX*2-1:0] xpt_lane_valid_q;
  wire [RADIX*2-1:0] xpt_lane_next_valid_q;
  wire [RADIX*CRED_W-1:0] xpt_col_room0_adj;
  wire [RADIX*CRED_W-1:0] xpt_col_roomn_adj;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [RADIX*NC*CLASS_W-1:0] xpt_col_rank_q;
  wire [RADIX*NC-1:0] xpt_col_turn_uc_q;
  wire [RADIX-1:0] xpt_col_gnt_first_q;
  wire [RADIX*LEN_W-1:0] xpt_col_gnt_len_q;
  wire [RADIX-1:0] xpt_col_open;
  wire [RADIX*CRED_W-1:0] xpt_col_room0_tile;
  wire [RADIX*CRED_W-1:0] xpt_col_roomn_tile;
  wire [RADIX-1:0] xpt_col_room_cut;
  wire [RADIX-1:0] xpt_col_hold_valid_snap;
  wire [RADIX-1:0] xpt_col_hold_mc_snap;
  wire [RADIX*PORT_W-1:0] xpt_col_hold_in_snap;
  wire [RADIX*CLASS_W-1:0] xpt_col_hold_class_snap;
  wire [RADIX-1:0] xpt_col_flush;
  wire [RADIX-1:0] xpt_col_upd_valid;

  // Row state, indexed by input
  wire [RADIX-1:0] xpt_row_en_q;
  wire [RADIX-1:0] xpt_row_open_uc;
  wire [RADIX*2-1:0] xpt_row_open_mc;
  wire [RADIX-1:0] xpt_row_take_uc;
  wire [RADIX*2-1:0] xpt_row_take_mc;
  wire [RADIX-1:0] xpt_row_upd_valid;

  // Multicast lanes, indexed by input * 2 + lane
  wire [RADIX*2*LEN_W-1:0] xpt_lane_left_q;
  wire [RADIX*2*LEN_W-1:0] xpt_lane_next_len_q;
  wire [RADIX*CLASS_W-1:0] xpt_lane_class_q;
  wire [RADIX*CLASS_W-1:0] xpt_lane_next_class_q;
  wire [RADIX*2-1:0] xpt_lane_adm;
  wire [RADIX*2-1:0] xpt_lane_promote;
  wire [RADIX*2-1:0] xpt_lane_reload;
  wire [RADIX*4-1:0] xpt_walk_gate;

  wire xpt_adm_nonempty = |seq_adm_fanout;

  genvar row;
  genvar col;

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
            .EGR_CELLS(EGR_CELLS),
            .MAX_PKT_CELLS(MAX_PKT_CELLS)
        ) u_tile (
            .clk(clk),
            .rst_n(rst_n),
            .tile_row(ROW_ID),
            .tile_col(COL_ID),
            .tile_grant_step(xpt_row_grant_step[row]),
            .tile_first_grant(xpt_row_first_grant[row]),
            .tile_accept_step(xpt_row_accept_step[row]),
            .tile_snap(xpt_row_snap[row]),
            .row_evt_valid(voq_evt_valid[row]),
            .row_evt_enq(voq_evt_enq[row]),
            .row_evt_len(voq_evt_len[row]),
            .row_evt_out(voq_evt_out[row*PORT_W+:PORT_W]),
            .row_evt_class(voq_evt_class[row*CLASS_W+:CLASS_W]),
            .row_evt_cells(voq_evt_cells[row*LEN_W+:LEN_W]),
            .row_en(seq_row_en[row]),
            .col_en(seq_col_en[col]),
            .col_room0(xpt_col_room0_tile[col*CRED_W+:CRED_W]),
            .col_roomn(xpt_col_roomn_tile[col*CRED_W+:CRED_W]),
            .col_room_cut(xpt_col_room_cut[col]),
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


  // Columns, with the column-major view of the tile signals
  generate
    for (col = 0; col < RADIX; col = col + 1) begin : g_col
      localparam [PORT_W-1:0] COL_ID = col;
      wire [RADIX-1:0] col_acc_uc_q;
      wire [RADIX*2-1:0] col_acc_mc_q;
      wire [RADIX*CLASS_W-1:0] col_acc_class;
      wire [RADIX-1:0] col_hold_q;
      wire [RADIX-1:0] col_gnt_first;
      wire [RADIX*LEN_W-1:0] col_gnt_len;
      wire [RADIX*CLASS_W-1:0] col_hold_class;
      wire [RADIX*LEN_W-1:0] col_hold_len;
      wire [RADIX-1:0] col_first_pend;

      for (row = 0; row < RADIX; row = row + 1) begin : g_slice
        localparam integer RM = row * RADIX + col;
        assign col_acc_uc_q[row] = xpt_acc_uc_q[RM];
        assign col_acc_mc_q[row*2+:2] = xpt_acc_mc_q[RM*2+:2];
        assign col_acc_class[row*CLASS_W+:CLASS_W] = xpt_acc_class[RM*CLASS_W+:CLASS_W];
        assign col_hold_q[row] = xpt_hold_q[RM];
        assign col_gnt_first[row] = xpt_gnt_first[RM];
        assign col_gnt_len[row*LEN_W+:LEN_W] = xpt_gnt_len[RM*LEN_W+:LEN_W];
        assign col_hold_class[row*CLASS_W+:CLASS_W] = xpt_hold_class[RM*CLASS_W+:CLASS_W];
        assign col_hold_len[row*LEN_W+:LEN_W] = xpt_hold_len[RM*LEN_W+:LEN_W];
        assign col_first_pend[row] = xpt_first_pend[RM];
      end

      sxb_xpt_col #(
          .RADIX(RADIX),
          .CELL_BEATS(CELL_BEATS),
          .NUM_CLASSES(NUM_CLASSES),
          .ITERATIONS(ITERATIONS),
          .EGR_CELLS(EGR_CELLS),
          .MAX_PKT_CELLS(MAX_PKT_CELLS)
      ) u_col (
          .clk(clk),
          .rst_n(rst_n),
          .col_id(COL_ID),
          .seq_phase(seq_phase),
          .tile_gvec(xpt_gvec_cm[col*RADIX*GVEC_W+:RADIX*GVEC_W]),
          .col_gprefix(xpt_gprefix_cm[col*RADIX*GVEC_W+:RADIX*GVEC_W]),
          .col_above(xpt_col_above[col*GVEC_W+:GVEC_W]),
          .tile_acc_uc_q(col_acc_uc_q),
          .tile_acc_mc_q(col_acc_mc_q),
          .tile_acc_class(col_acc_class),
          .tile_hold_q(col_hold_q),
          .tile_gnt_first(col_gnt_first),
          .tile_gnt_len(col_gnt_len),
          .tile_hold_class(col_hold_class),
          .tile_hold_len(col_hold_len),
          .tile_first_pend(col_first_pend),
          .seq_col_en(seq_col_en[col]),
          .seq_col_room0(seq_col_room0[col*CRED_W+:CRED_W]),
          .seq_col_roomn(seq_col_roomn[col*CRED_W+:CRED_W]),
          .seq_col_hold_valid(seq_col_hold_valid[col]),
          .seq_col_hold_mc(seq_col_hold_mc[col]),
          .seq_col_hold_in(seq_col_hold_in[col*PORT_W+:PORT_W]),
          .seq_col_hold_class(seq_col_hold_class[col*CLASS_W+:CLASS_W]),
          .seq_col_rank(seq_col_rank[col*NC*CLASS_W+:NC*CLASS_W]),
          .seq_flush_valid(seq_flush_valid),
          .seq_flush_port(seq_flush_port),
          .col_en_q(xpt_col_en_q[col]),
          .col_rank_q(xpt_col_rank_q[col*NC*CLASS_W+:NC*CLASS_W]),
          .col_turn_uc_q(xpt_col_turn_uc_q[col*NC+:NC]),
          .col_open(xpt_col_open[col]),
          .col_flush(xpt_col_flush[col]),
          .col_upd_valid(xpt_col_upd_valid[col]),
          .col_room0_tile(xpt_col_room0_tile[col*CRED_W+:CRED_W]),
          .col_roomn_tile(xpt_col_roomn_tile[col*CRED_W+:CRED_W]),
          .col_room_cut(xpt_col_room_cut[col]),
          .col_room0_adj(xpt_col_room0_adj[col*CRED_W+:CRED_W]),
          .col_roomn_adj(xpt_col_roomn_adj[col*CRED_W+:CRED_W]),
          .col_hold_valid_snap(xpt_col_hold_valid_snap[col]),
          .col_hold_mc_snap(xpt_col_hold_mc_snap[col]),
          .col_hold_in_snap(xpt_col_hold_in_snap[col*PORT_W+:PORT_W]),
          .col_hold_class_snap(xpt_col_hold_class_snap[col*CLASS_W+:CLASS_W]),
          .col_gnt_first_q(xpt_col_gnt_first_q[col]),
          .col_gnt_len_q(xpt_col_gnt_len_q[col*LEN_W+:LEN_W]),
          .xpt_col_acc_valid(xpt_col_acc_valid[col]),
          .xpt_col_acc_in(xpt_col_acc_in[col*PORT_W+:PORT_W]),
          .xpt_col_acc_class(xpt_col_acc_class[col*CLASS_W+:CLASS_W]),
          .xpt_col_acc_mc(xpt_col_acc_mc[col]),
          .xpt_col_acc_first(xpt_col_acc_first[col]),
          .xpt_col_acc_len(xpt_col_acc_len[col*LEN_W+:LEN_W]),
          .xpt_col_hold_set(xpt_col_hold_set[col]),
          .xpt_col_hold_in(xpt_col_hold_in[col*PORT_W+:PORT_W]),
          .xpt_col_hold_class(xpt_col_hold_class[col*CLASS_W+:CLASS_W]),
          .xpt_col_hold_len(xpt_col_hold_len[col*LEN_W+:LEN_W]),
          .xpt_col_first_pend(xpt_col_first_pend[col])
      );
    end
  endgenerate

  // Rows
  generate
    for (row = 0; row < RADIX; row = row + 1) begin : g_row
      localparam [PORT_W-1:0] ROW_ID = row;

      sxb_xpt_row #(
          .RADIX(RADIX),
          .CELL_BEATS(CELL_BEATS),
          .ITERATIONS(ITERATIONS),
          .ROW(row)
      ) u_row (
          .clk(clk),
          .rst_n(rst_n),
          .seq_phase(seq_phase),
          .row_first_grant(xpt_row_first_grant[row]),
          .row_grant_step(xpt_row_grant_step[row]),
          .row_accept_step(xpt_row_accept_step[row]),
          .row_snap(xpt_row_snap[row]),
          .tile_avec(xpt_avec_rm[row*RADIX*AVEC_W+:RADIX*AVEC_W]),
          .row_aprefix(xpt_aprefix_rm[row*RADIX*AVEC_W+:RADIX*AVEC_W]),
          .row_above(xpt_row_above[row*AVEC_W+:AVEC_W]),
          .tile_acc_uc_q(xpt_acc_uc_q[row*RADIX+:RADIX]),
          .tile_acc_mc_q(xpt_acc_mc_q[row*RADIX*2+:RADIX*2]),
          .tile_acc_class(xpt_acc_class[row*RADIX*CLASS_W+:RADIX*CLASS_W]),
          .tile_gnt_mc_q(xpt_gnt_mc_q[row*RADIX*2+:RADIX*2]),
          .tile_mc_res(xpt_mc_res[row*RADIX*2+:RADIX*2]),
          .tile_mc_res_left(xpt_mc_res_left[row*RADIX*2+:RADIX*2]),
          .tile_mc_fan(xpt_mc_fan[row*RADIX*2+:RADIX*2]),
          .tile_mc_fan_next(xpt_mc_fan_next[row*RADIX*2+:RADIX*2]),
          .col_gnt_first_q(xpt_col_gnt_first_q),
          .col_gnt_len_q(xpt_col_gnt_len_q),
          .seq_row_en(seq_row_en[row]),
          .seq_adm_valid(seq_adm_valid),
          .seq_adm_in(seq_adm_in),
          .seq_adm_lane(seq_adm_lane),
          .seq_adm_class(seq_adm_class),
          .seq_adm_len(seq_adm_len),
          .seq_adm_nonempty(xpt_adm_nonempty),
          .seq_flush_valid(seq_flush_valid),
          .seq_flush_port(seq_flush_port),
          .seq_reinit(seq_reinit[row]),
          .seq_walk_sel(seq_walk_valid && (seq_walk_row == ROW_ID)),
          .row_en_q(xpt_row_en_q[row]),
          .row_open_uc(xpt_row_open_uc[row]),
          .row_open_mc(xpt_row_open_mc[row*2+:2]),
          .row_take_uc(xpt_row_take_uc[row]),
          .row_take_mc(xpt_row_take_mc[row*2+:2]),
          .row_upd_valid(xpt_row_upd_valid[row]),
          .row_lane_adm(xpt_lane_adm[row*2+:2]),
          .row_lane_promote(xpt_lane_promote[row*2+:2]),
          .row_lane_reload(xpt_lane_reload[row*2+:2]),
          .row_lane_class_q(xpt_lane_class_q[row*CLASS_W+:CLASS_W]),
          .row_lane_next_class_q(xpt_lane_next_class_q[row*CLASS_W+:CLASS_W]),
          .row_lane_valid_q(xpt_lane_valid_q[row*2+:2]),
          .row_lane_next_valid_q(xpt_lane_next_valid_q[row*2+:2]),
          .row_lane_left_q(xpt_lane_left_q[row*2*LEN_W+:2*LEN_W]),
          .row_lane_next_len_q(xpt_lane_next_len_q[row*2*LEN_W+:2*LEN_W]),
          .row_walk_gate(xpt_walk_gate[row*4+:4]),
          .xpt_row_acc_valid(xpt_row_acc_valid[row]),
          .xpt_row_acc_mc(xpt_row_acc_mc[row]),
          .xpt_row_acc_lane(xpt_row_acc_lane[row]),
          .xpt_row_acc_class(xpt_row_acc_class[row*CLASS_W+:CLASS_W]),
          .xpt_row_acc_out(xpt_row_acc_out[row*PORT_W+:PORT_W]),
          .xpt_row_acc_cnt(xpt_row_acc_cnt[row*PORT_CNT_W+:PORT_CNT_W]),
          .xpt_row_adm_free(xpt_row_adm_free[row*2+:2]),
          .xpt_row_acc_first(xpt_row_acc_first[row]),
          .xpt_row_acc_len(xpt_row_acc_len[row*LEN_W+:LEN_W]),
          .xpt_row_flush_adj(xpt_row_flush_adj[row*6+:6])
      );
    end
  endgenerate

  // Walk reports
  reg [RADIX*4-1:0] xpt_walk_owed_q;
  reg [4*LEN_W-1:0] xpt_walk_len_q;

  generate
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
