// Row slice of the crosspoint array: one input's accept reduction and
// decision, its matched and lock state, its two multicast lanes and its
// reports. The lanes step through the cells of their active packet at the
// snapshot and take the next admitted packet when the active one ends.
module sxb_xpt_row #(
    parameter RADIX = 64,
    parameter CELL_BEATS = 8,
    parameter ITERATIONS = 4,
    parameter ROW = 0
) (
    input wire clk,
    input wire rst_n,

    // Phase decode, the row's own copy, which also drives its tiles
    input  wire [$clog2(CELL_BEATS)-1:0] seq_phase,
    output wire                          row_first_grant,
    output wire                          row_grant_step,
    output wire                          row_accept_step,
    output wire                          row_snap,

    // Unicast accept keys of the row's tiles and their prefix, tile 0 first
    input  wire [RADIX*4-1:0] tile_avec,
    output wire [RADIX*4-1:0] row_aprefix,
    output wire [        3:0] row_above,

    // Tile signals of the row, indexed by output
    input wire [  RADIX-1:0] tile_acc_uc_q,
    input wire [RADIX*2-1:0] tile_acc_mc_q,
    input wire [RADIX*3-1:0] tile_acc_class,
    input wire [RADIX*2-1:0] tile_gnt_mc_q,
    input wire [RADIX*2-1:0] tile_mc_res,
    input wire [RADIX*2-1:0] tile_mc_res_left,
    input wire [RADIX*2-1:0] tile_mc_fan,
    input wire [RADIX*2-1:0] tile_mc_fan_next,

    // First-cell grant and length of every column's last grant step
    input wire [  RADIX-1:0] col_gnt_first_q,
    input wire [RADIX*9-1:0] col_gnt_len_q,

    // Sequencer
    input wire                     seq_row_en,
    input wire                     seq_adm_valid,
    input wire [$clog2(RADIX)-1:0] seq_adm_in,
    input wire                     seq_adm_lane,
    input wire [              2:0] seq_adm_class,
    input wire [              8:0] seq_adm_len,
    input wire                     seq_adm_nonempty,
    input wire                     seq_flush_valid,
    input wire [$clog2(RADIX)-1:0] seq_flush_port,
    input wire                     seq_reinit,
    input wire                     seq_walk_sel,

    // Row state for the tiles
    output reg        row_en_q,
    output wire       row_open_uc,
    output wire [1:0] row_open_mc,
    output wire       row_take_uc,
    output wire [1:0] row_take_mc,
    output wire       row_upd_valid,
    output wire [1:0] row_lane_adm,
    output wire [1:0] row_lane_promote,
    output wire [1:0] row_lane_reload,
    output reg  [2:0] row_lane_class_q,
    output reg  [2:0] row_lane_next_class_q,

    // Lane state, for the walk and the checkers
    output reg [1:0] row_lane_valid_q,
    output reg [1:0] row_lane_next_valid_q,
    output reg [2*9-1:0] row_lane_left_q,
    output reg [2*9-1:0] row_lane_next_len_q,
    output wire [3:0] row_walk_gate,

    // Reports
    output wire                       xpt_row_acc_valid,
    output wire                       xpt_row_acc_mc,
    output wire                       xpt_row_acc_lane,
    output wire [                2:0] xpt_row_acc_class,
    output wire [  $clog2(RADIX)-1:0] xpt_row_acc_out,
    output wire [$clog2(RADIX+1)-1:0] xpt_row_acc_cnt,
    output wire [                1:0] xpt_row_adm_free,
    output wire                       xpt_row_acc_first,
    output wire [                8:0] xpt_row_acc_len,
    output wire [                5:0] xpt_row_flush_adj
);

  localparam PORT_W = $clog2(RADIX);
  localparam PORT_CNT_W = $clog2(RADIX + 1);
  localparam LEN_W = 9;
  localparam CLASS_W = 3;
  localparam AVEC_W = 4;
  localparam [PORT_W-1:0] ROW_ID = ROW;

  wire row_first_accept;
  wire row_first_report;

  sxb_xpt_phase #(
      .CELL_BEATS(CELL_BEATS),
      .ITERATIONS(ITERATIONS)
  ) u_phase (
      .clk(clk),
      .rst_n(rst_n),
      .seq_phase(seq_phase),
      .phase_first_grant(row_first_grant),
      .phase_grant_step(row_grant_step),
      .phase_accept_step(row_accept_step),
      .phase_first_accept(row_first_accept),
      .phase_first_report(row_first_report),
      .phase_snap(row_snap)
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

  function automatic [PORT_CNT_W-1:0] popcount;
    input [RADIX-1:0] bits;
    integer k;
    begin
      popcount = {PORT_CNT_W{1'b0}};
      for (k = 0; k < RADIX; k = k + 1) popcount = popcount + {{(PORT_CNT_W - 1) {1'b0}}, bits[k]};
    end
  endfunction

  // Unicast keys held left of each tile; the last element is the row's
  sxb_bk_prefix #(
      .COUNT(RADIX),
      .KEY_W(AVEC_W)
  ) u_keys (
      .bk_key(tile_avec),
      .bk_prefix(row_aprefix)
  );

  // Unicast keys of the row that rank above each key
  wire [AVEC_W-1:0] row_total = row_aprefix[(RADIX-1)*AVEC_W+:AVEC_W];
  assign row_above = {1'b0, row_total[3], |row_total[3:2], |row_total[3:1]};

  // Lane bits of the row
  wire [RADIX-1:0] row_gnt_mc0;
  wire [RADIX-1:0] row_gnt_mc1;
  wire [RADIX-1:0] row_res0;
  wire [RADIX-1:0] row_res1;
  wire [RADIX-1:0] row_res_left0;
  wire [RADIX-1:0] row_res_left1;
  wire [RADIX-1:0] row_acc_mc0;
  wire [RADIX-1:0] row_acc_mc1;
  reg [CLASS_W-1:0] row_acc_class;
  integer o;

  genvar col;
  generate
    for (col = 0; col < RADIX; col = col + 1) begin : g_slice
      assign row_gnt_mc0[col] = tile_gnt_mc_q[col*2];
      assign row_gnt_mc1[col] = tile_gnt_mc_q[col*2+1];
      assign row_res0[col] = tile_mc_res[col*2];
      assign row_res1[col] = tile_mc_res[col*2+1];
      assign row_res_left0[col] = tile_mc_res_left[col*2];
      assign row_res_left1[col] = tile_mc_res_left[col*2+1];
      assign row_acc_mc0[col] = tile_acc_mc_q[col*2];
      assign row_acc_mc1[col] = tile_acc_mc_q[col*2+1];
    end
  endgenerate

  always @* begin
    row_acc_class = {CLASS_W{1'b0}};
    for (o = 0; o < RADIX; o = o + 1) begin
      row_acc_class = row_acc_class | tile_acc_class[o*CLASS_W+:CLASS_W];
    end
  end

  // Accept decision: tier, then cast by the tier's turn
  reg row_matched_q;
  reg [1:0] row_lock_q;
  reg [1:0] row_turn_uc_q;

  wire row_total_valid = |row_total;
  wire row_total_tier0 = |row_total[3:2];
  wire row_has_mc0 = |row_gnt_mc0;
  wire row_has_mc1 = |row_gnt_mc1;
  wire row_uc0 = row_total_valid && row_total_tier0;
  wire row_tier0 = row_uc0 || row_has_mc0;
  wire row_has_uc = row_tier0 ? row_uc0 : row_total_valid;
  wire row_has_mc = row_tier0 ? row_has_mc0 : row_has_mc1;
  wire row_turn_uc = row_turn_uc_q[row_tier0?0 : 1];
  wire row_free = (row_lock_q == 2'b00);
  wire row_pick_uc = row_has_uc && (!row_has_mc || row_turn_uc);
  wire row_pick_mc = row_has_mc && !row_pick_uc;

  assign row_take_uc = row_accept_step && row_free && row_pick_uc;
  assign row_take_mc[0] = row_accept_step &&
      ((row_free && row_pick_mc && row_tier0) || (row_lock_q[0] && row_has_mc0));
  assign row_take_mc[1] = row_accept_step &&
      ((row_free && row_pick_mc && !row_tier0) || (row_lock_q[1] && row_has_mc1));

  assign row_open_uc = row_en_q && !row_matched_q && row_free;
  assign row_open_mc[0] = row_en_q && !row_matched_q && !row_lock_q[1];
  assign row_open_mc[1] = row_en_q && !row_matched_q && !row_lock_q[0];

  // Accept report, the cycle after each accept step
  wire row_acc_valid = (|tile_acc_uc_q) || (|row_acc_mc0) || (|row_acc_mc1);
  assign xpt_row_acc_valid = row_acc_valid;
  assign xpt_row_acc_mc = (|row_acc_mc0) || (|row_acc_mc1);
  assign xpt_row_acc_lane = |row_acc_mc1;
  assign xpt_row_acc_class = row_acc_class;
  assign xpt_row_acc_out = encode(tile_acc_uc_q);
  assign xpt_row_acc_cnt = popcount(tile_acc_uc_q | row_acc_mc0 | row_acc_mc1);
  assign row_upd_valid = row_first_report && (|tile_acc_uc_q);

  // The column of a unicast accept knows whether its grant was a first cell
  // and the length it reserved
  wire [RADIX-1:0] row_acc_first = tile_acc_uc_q & col_gnt_first_q;
  reg  [LEN_W-1:0] row_acc_len;

  always @* begin
    row_acc_len = {LEN_W{1'b0}};
    for (o = 0; o < RADIX; o = o + 1) begin
      if (row_acc_first[o]) row_acc_len = row_acc_len | col_gnt_len_q[o*LEN_W+:LEN_W];
    end
  end

  assign xpt_row_acc_first = |row_acc_first;
  assign xpt_row_acc_len   = row_acc_len;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_en_q <= 1'b0;
      row_matched_q <= 1'b0;
      row_lock_q <= 2'b00;
      row_turn_uc_q <= 2'b00;
    end else begin
      if (row_snap) row_en_q <= seq_row_en;
      if (row_snap) begin
        row_matched_q <= 1'b0;
        row_lock_q <= 2'b00;
      end else if (row_accept_step) begin
        row_matched_q <= row_matched_q || row_take_uc;
        row_lock_q <= row_lock_q | row_take_mc;
      end
      // Tier turn of iteration 1 moves to the cast not taken
      if (row_first_accept && (row_pick_uc || row_pick_mc)) begin
        if (row_tier0) row_turn_uc_q[0] <= row_pick_mc;
        else row_turn_uc_q[1] <= row_pick_mc;
      end
    end
  end

  // Fanout bits of the row, and those of the flushed column, empty unless a
  // flush strobe is up
  reg [1:0] row_fan;
  reg [1:0] flush_res;
  reg [1:0] flush_fan;
  reg [1:0] flush_next;

  always @* begin
    row_fan = 2'b00;
    flush_res = 2'b00;
    flush_fan = 2'b00;
    flush_next = 2'b00;
    for (o = 0; o < RADIX; o = o + 1) begin
      row_fan = row_fan | tile_mc_fan[o*2+:2];
      if (seq_flush_valid && (seq_flush_port == o[PORT_W-1:0])) begin
        flush_res  = flush_res | tile_mc_res[o*2+:2];
        flush_fan  = flush_fan | tile_mc_fan[o*2+:2];
        flush_next = flush_next | tile_mc_fan_next[o*2+:2];
      end
    end
  end

  // Multicast lanes
  //
  // A flush can leave a lane's active packet with no output at all. The lane
  // then ends it at the next snapshot instead of stepping through its cells.
  // Output o never took a cell of the active packet while the lane is on its
  // first cell and o is still in the residue, so we keep a first-cell flag.
  reg [1:0] row_lane_first_q;

  genvar lane;
  generate
    for (lane = 0; lane < 2; lane = lane + 1) begin : g_lane
      wire lane_valid = row_lane_valid_q[lane];
      wire [LEN_W-1:0] lane_left = row_lane_left_q[lane*LEN_W+:LEN_W];
      wire lane_next = row_lane_next_valid_q[lane];
      wire lane_res = (lane == 0) ? |row_res0 : |row_res1;
      wire lane_res_left = (lane == 0) ? |row_res_left0 : |row_res_left1;
      wire lane_acc = row_take_mc[lane];
      wire lane_adm = seq_adm_valid && (seq_adm_in == ROW_ID) && (seq_adm_lane == lane);
      wire lane_empty = lane_valid && !row_fan[lane];

      // Cell done when the residue after this step's accept is empty
      wire lane_done = lane_valid && !(lane_acc ? lane_res_left : lane_res);
      wire lane_end = !lane_valid || lane_empty || (lane_done && (lane_left <= 1));

      assign row_lane_reload[lane] = row_snap && lane_done && (lane_left > 1) && !lane_empty;
      assign row_lane_promote[lane] = row_snap && lane_end && lane_next;
      assign row_lane_adm[lane] = lane_adm && seq_adm_nonempty;
      assign xpt_row_adm_free[lane] = !lane_next && !lane_adm;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          row_lane_valid_q[lane] <= 1'b0;
          row_lane_left_q[lane*LEN_W+:LEN_W] <= {LEN_W{1'b0}};
          row_lane_next_valid_q[lane] <= 1'b0;
          row_lane_next_len_q[lane*LEN_W+:LEN_W] <= {LEN_W{1'b0}};
        end else if (seq_reinit) begin
          row_lane_valid_q[lane] <= 1'b0;
          row_lane_next_valid_q[lane] <= 1'b0;
        end else begin
          if (row_lane_reload[lane]) begin
            row_lane_left_q[lane*LEN_W+:LEN_W] <= lane_left - 1'b1;
          end else if (row_lane_promote[lane]) begin
            row_lane_valid_q[lane] <= 1'b1;
            row_lane_left_q[lane*LEN_W+:LEN_W] <= row_lane_next_len_q[lane*LEN_W+:LEN_W];
            row_lane_next_valid_q[lane] <= 1'b0;
          end else if (row_snap && lane_end) begin
            row_lane_valid_q[lane] <= 1'b0;
          end
          if (row_lane_adm[lane]) begin
            row_lane_next_valid_q[lane] <= 1'b1;
            row_lane_next_len_q[lane*LEN_W+:LEN_W] <= seq_adm_len;
          end
        end
      end

      // Per lane, {left, fanout, next packet} to take off the buffer's counts.
      // With no active packet the admitted one is the buffer's active packet.
      wire flush_next_lane = lane_next && flush_next[lane];
      assign xpt_row_flush_adj[lane*3+2] = lane_valid ? flush_res[lane] : flush_next_lane;
      assign xpt_row_flush_adj[lane*3+1] = lane_valid ? flush_fan[lane] : flush_next_lane;
      assign xpt_row_flush_adj[lane*3]   = lane_valid && flush_next_lane;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) row_lane_first_q[lane] <= 1'b0;
        else if (seq_reinit) row_lane_first_q[lane] <= 1'b0;
        else if (row_lane_promote[lane]) row_lane_first_q[lane] <= 1'b1;
        else if (row_lane_reload[lane]) row_lane_first_q[lane] <= 1'b0;
      end

      // Walk of this row: the active packet while on its first cell, and
      // the admitted one
      assign row_walk_gate[lane*2]   = seq_walk_sel && lane_valid && row_lane_first_q[lane];
      assign row_walk_gate[lane*2+1] = seq_walk_sel && lane_next;
    end
  endgenerate

  // Lane 0 carries class 0 only
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_lane_class_q <= {CLASS_W{1'b0}};
      row_lane_next_class_q <= {CLASS_W{1'b0}};
    end else begin
      if (row_lane_promote[1]) row_lane_class_q <= row_lane_next_class_q;
      if (row_lane_adm[1]) row_lane_next_class_q <= seq_adm_class;
    end
  end

endmodule
