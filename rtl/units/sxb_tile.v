// Crosspoint tile of one input and one output
//
// The tile keeps the request state of its input-output pair per class (pending
// cells, cells left of the packet in progress, two length slots), the
// multicast fanout and residue bits of both lanes, and the snapshot that the
// next round arbitrates on. The snapshot is taken in the last accept step, so
// we compute it twice, as if the tile's own unicast grant were accepted and as
// if not, and pick one with the accept decision at the end of the cycle.
module sxb_tile #(
    parameter RADIX = 64,
    parameter NUM_CLASSES = 4,
    parameter ING_CELLS = 128,
    parameter EGR_CELLS = 256,
    parameter MAX_PKT_CELLS = 72
) (
    input wire clk,
    input wire rst_n,

    // Position in the array, tied to constants
    input wire [$clog2(RADIX)-1:0] tile_row,
    input wire [$clog2(RADIX)-1:0] tile_col,

    // Phase control
    input wire tile_grant_step,
    input wire tile_first_grant,
    input wire tile_accept_step,
    input wire tile_snap,

    // Row event of the input
    input wire                     row_evt_valid,
    input wire                     row_evt_enq,
    input wire                     row_evt_len,
    input wire [$clog2(RADIX)-1:0] row_evt_out,
    input wire [              2:0] row_evt_class,
    input wire [              8:0] row_evt_cells,

    // Snapshot inputs
    input wire                           row_en,
    input wire                           col_en,
    input wire [$clog2(EGR_CELLS+1)-1:0] col_room0,
    input wire [$clog2(EGR_CELLS+1)-1:0] col_roomn,
    input wire                           col_room_cut,
    input wire                           col_hold_valid,
    input wire                           col_hold_rsv,
    input wire                           col_hold_mc,
    input wire [      $clog2(RADIX)-1:0] col_hold_in,
    input wire [                    2:0] col_hold_class,
    input wire [      NUM_CLASSES*3-1:0] col_rank,

    // Grant step
    input  wire [              2:0] row_lane_class,
    input  wire [              2:0] row_lane_next_class,
    input  wire                     row_open_uc,
    input  wire [              1:0] row_open_mc,
    input  wire                     row_mc_en,
    input  wire [NUM_CLASSES*3-1:0] col_rank_q,
    input  wire [  NUM_CLASSES-1:0] col_turn_uc,
    output wire [NUM_CLASSES*4-1:0] tile_gvec,
    input  wire [NUM_CLASSES*4-1:0] col_above,
    input  wire [NUM_CLASSES*4-1:0] col_prev,
    input  wire                     col_open,
    input  wire                     col_upd_valid,
    input  wire                     col_upd_mc,
    input  wire [              2:0] col_upd_class,
    input  wire [$clog2(RADIX)-1:0] col_upd_in,

    // Accept step
    output wire [              3:0] tile_avec,
    input  wire [              3:0] row_above,
    input  wire [              3:0] row_prev,
    input  wire                     row_take_uc,
    input  wire [              1:0] row_take_mc,
    input  wire                     row_upd_valid,
    input  wire                     row_upd_tier0,
    input  wire [$clog2(RADIX)-1:0] row_upd_out,

    // Multicast lanes: admission load and the row's command at the snapshot
    input wire [1:0] row_adm_load,
    input wire       col_adm_member,
    input wire [1:0] row_lane_promote,
    input wire [1:0] row_lane_reload,

    // Flush of the column and reinitialization of the row
    input wire col_flush,
    input wire row_reinit,

    // Grants and accepts
    output wire       tile_gnt_uc_q,
    output wire [1:0] tile_gnt_mc_q,
    output wire       tile_hold_q,
    output wire       tile_acc_uc_q,
    output wire [1:0] tile_acc_mc_q,

    // Fields for the column and row reports, zero unless selected
    output wire [2:0] tile_acc_class,
    output wire       tile_gnt_first,
    output wire [8:0] tile_gnt_len,
    output wire [2:0] tile_hold_class,
    output wire [8:0] tile_hold_len,
    output wire       tile_first_pend,
    output wire [1:0] tile_mc_res,
    output wire [1:0] tile_mc_res_left,

    // Fanout bits of both lanes, for flush reports
    output wire [1:0] tile_mc_fan,
    output wire [1:0] tile_mc_fan_next
);

  localparam CNT_W = $clog2(ING_CELLS + 1);
  localparam CRED_W = $clog2(EGR_CELLS + 1);
  localparam LEN_W = 9;
  localparam CLASS_W = 3;
  localparam NC = NUM_CLASSES;

  // Request state per class
  reg  [NC*CNT_W-1:0] tile_pend_q;
  reg  [NC*LEN_W-1:0] tile_left_q;
  reg  [NC*LEN_W-1:0] tile_slot0_q;
  reg  [NC*LEN_W-1:0] tile_slot1_q;

  // Multicast lanes
  reg  [         1:0] tile_fan_q;
  reg  [         1:0] tile_fan_next_q;
  reg  [         1:0] tile_res_q;

  // Snapshot
  reg                 tile_uc_valid_q;
  reg  [ CLASS_W-1:0] tile_uc_class_q;
  reg  [ CLASS_W-1:0] tile_uc_pos_q;
  reg                 tile_uc_first_q;
  reg  [   LEN_W-1:0] tile_uc_len_q;
  reg  [ CLASS_W-1:0] tile_hc_class_q;
  reg  [ CLASS_W-1:0] tile_hc_pos_q;
  reg  [   LEN_W-1:0] tile_hc_len_q;
  reg  [      NC-1:0] tile_uc_one_q;

  reg  [ CLASS_W-1:0] tile_acc_class_q;

  wire                tile_acc_uc;
  wire [         1:0] tile_acc_mc;

  // Best class of a flag vector by rank position, one-hot; positions are
  // distinct, so this is an AND-OR in two steps and needs no compare chain
  function automatic [NC-1:0] best_class;
    input [NC-1:0] flags;
    input [NC*CLASS_W-1:0] ranks;
    integer cls;
    integer pos;
    reg [NC-1:0] hit;
    reg [NC-1:0] first;
    reg above;
    begin
      hit = {NC{1'b0}};
      for (pos = 0; pos < NC; pos = pos + 1) begin
        for (cls = 0; cls < NC; cls = cls + 1) begin
          if (flags[cls] && (ranks[cls*CLASS_W+:CLASS_W] == pos[CLASS_W-1:0])) hit[pos] = 1'b1;
        end
      end
      above = 1'b0;
      for (pos = 0; pos < NC; pos = pos + 1) begin
        first[pos] = hit[pos] && !above;
        above = above | hit[pos];
      end
      best_class = {NC{1'b0}};
      for (cls = 0; cls < NC; cls = cls + 1) begin
        for (pos = 0; pos < NC; pos = pos + 1) begin
          if (flags[cls] && first[pos] && (ranks[cls*CLASS_W+:CLASS_W] == pos[CLASS_W-1:0]))
            best_class[cls] = 1'b1;
        end
      end
    end
  endfunction

  function automatic [CLASS_W-1:0] class_index;
    input [NC-1:0] onehot;
    integer cls;
    begin
      class_index = {CLASS_W{1'b0}};
      for (cls = 0; cls < NC; cls = cls + 1) begin
        if (onehot[cls]) class_index = class_index | cls[CLASS_W-1:0];
      end
    end
  endfunction

  // Whether the best position of both flag vectors belongs to a hold
  // candidate, found from the positions alone to keep it short
  function automatic hold_ahead;
    input [NC-1:0] uc_flags;
    input [NC-1:0] hc_flags;
    input [NC*CLASS_W-1:0] ranks;
    integer cls;
    integer pos;
    reg [NC-1:0] uc_hit;
    reg [NC-1:0] hc_hit;
    reg above;
    begin
      uc_hit = {NC{1'b0}};
      hc_hit = {NC{1'b0}};
      for (pos = 0; pos < NC; pos = pos + 1) begin
        for (cls = 0; cls < NC; cls = cls + 1) begin
          if (ranks[cls*CLASS_W+:CLASS_W] == pos[CLASS_W-1:0]) begin
            uc_hit[pos] = uc_hit[pos] | uc_flags[cls];
            hc_hit[pos] = hc_hit[pos] | hc_flags[cls];
          end
        end
      end
      hold_ahead = 1'b0;
      above = 1'b0;
      for (pos = 0; pos < NC; pos = pos + 1) begin
        if (hc_hit[pos] && !uc_hit[pos] && !above) hold_ahead = 1'b1;
        above = above | uc_hit[pos] | hc_hit[pos];
      end
    end
  endfunction

  // Whether a first cell fits a room, with the room less MAX_PKT_CELLS when
  // the column granted a first cell in the last iteration. Both compares are
  // made and the column's flag only selects, written as an AND-OR because
  // synthesis would otherwise fold the flag into the adder.
  localparam FIT_W = CRED_W + LEN_W;
  localparam integer ROOM_CUT_I = MAX_PKT_CELLS;
  localparam [FIT_W-1:0] ROOM_CUT = ROOM_CUT_I[FIT_W-1:0];

  function automatic fits;
    input [LEN_W-1:0] len;
    input [CRED_W-1:0] room;
    input cut;
    reg plain;
    reg reduced;
    begin
      plain = {{CRED_W{1'b0}}, len} <= {{LEN_W{1'b0}}, room};
      reduced = ({{CRED_W{1'b0}}, len} + ROOM_CUT) <= {{LEN_W{1'b0}}, room};
      fits = (plain && !cut) || (reduced && cut);
    end
  endfunction

  // Snapshot candidates, base and as if the unicast grant were accepted
  reg [NC-1:0] snap_elig;
  reg [NC-1:0] snap_hc;
  reg [NC*LEN_W-1:0] snap_len;
  reg snap_acc_elig;
  reg snap_acc_hc;
  reg [LEN_W-1:0] snap_acc_len;

  wire snap_open = row_en && col_en;
  wire snap_hold_own_any = col_hold_valid && !col_hold_mc && (col_hold_in == tile_row);

  integer c;

  reg [CNT_W-1:0] cls_pend;
  reg [LEN_W-1:0] cls_left;
  reg [LEN_W-1:0] cls_slot0;
  reg [LEN_W-1:0] cls_slot1;
  reg [CRED_W-1:0] cls_room;
  reg cls_own;
  reg [CNT_W-1:0] gnt_pend;
  reg [LEN_W-1:0] gnt_left;
  reg [LEN_W-1:0] gnt_slot0;
  reg [LEN_W-1:0] gnt_slot1;
  reg [CRED_W-1:0] gnt_room;
  reg acc_more;
  reg acc_cont;
  reg [LEN_W-1:0] acc_slot0;

  always @* begin
    snap_elig = {NC{1'b0}};
    snap_hc   = {NC{1'b0}};
    snap_len  = {NC * LEN_W{1'b0}};
    gnt_pend  = {CNT_W{1'b0}};
    gnt_left  = {LEN_W{1'b0}};
    gnt_slot0 = {LEN_W{1'b0}};
    gnt_slot1 = {LEN_W{1'b0}};
    gnt_room  = col_roomn;
    for (c = 0; c < NC; c = c + 1) begin
      cls_pend = tile_pend_q[c*CNT_W+:CNT_W];
      cls_left = tile_left_q[c*LEN_W+:LEN_W];
      cls_slot0 = tile_slot0_q[c*LEN_W+:LEN_W];
      cls_slot1 = tile_slot1_q[c*LEN_W+:LEN_W];
      cls_room = (c == 0) ? col_room0 : col_roomn;
      cls_own = snap_hold_own_any && (col_hold_class == c[CLASS_W-1:0]);

      snap_len[c*LEN_W+:LEN_W] = (cls_left != 0) ? {LEN_W{1'b0}} : cls_slot0;
      if (snap_open && (cls_pend != 0) && ((cls_left != 0) || (cls_slot0 != 0))) begin
        if (cls_left != 0) snap_elig[c] = 1'b1;
        else if (cls_own) snap_elig[c] = col_hold_rsv;
        else if (fits(cls_slot0, cls_room, col_room_cut)) snap_elig[c] = 1'b1;
        else snap_hc[c] = !col_hold_valid;
      end

      // The granted class after its accept
      if (tile_uc_one_q[c]) begin
        gnt_pend  = cls_pend;
        gnt_left  = cls_left;
        gnt_slot0 = cls_slot0;
        gnt_slot1 = cls_slot1;
        gnt_room  = cls_room;
      end
    end

    snap_acc_elig = 1'b0;
    snap_acc_hc = 1'b0;

    // The accepted cell was the last of its packet when one cell was left
    acc_more = (gnt_pend != 1);
    acc_cont = (gnt_left != 0) ? (gnt_left != 1) : (gnt_slot0 != 1);
    acc_slot0 = (gnt_left != 0) ? gnt_slot0 : gnt_slot1;
    snap_acc_len = acc_cont ? {LEN_W{1'b0}} : acc_slot0;
    // The hold belongs to the packet whose first cell was just accepted, so
    // the next packet of this queue is never taken as its owner
    if (snap_open && acc_more && (acc_cont || (acc_slot0 != 0))) begin
      if (acc_cont) snap_acc_elig = 1'b1;
      else if (fits(acc_slot0, gnt_room, col_room_cut)) snap_acc_elig = 1'b1;
      else snap_acc_hc = !col_hold_valid;
    end
  end

  // Replace the granted class with its accepted version
  wire [NC-1:0] snap_granted = tile_uc_one_q;

  wire [NC-1:0] snap_acc_elig_all = (snap_elig & ~snap_granted) | (snap_granted & {NC{snap_acc_elig}});
  wire [NC-1:0] snap_acc_hc_all = (snap_hc & ~snap_granted) | (snap_granted & {NC{snap_acc_hc}});

  wire [NC-1:0] snap_uc_base_one = best_class(snap_elig, col_rank);
  wire [NC-1:0] snap_hc_base_one = best_class(snap_hc, col_rank);
  wire [NC-1:0] snap_uc_acc_one = best_class(snap_acc_elig_all, col_rank);
  wire [NC-1:0] snap_hc_acc_one = best_class(snap_acc_hc_all, col_rank);

  wire [CLASS_W:0] snap_uc_base = {|snap_uc_base_one, class_index(snap_uc_base_one)};
  wire [CLASS_W-1:0] snap_hc_base = class_index(snap_hc_base_one);
  wire [CLASS_W:0] snap_uc_acc = {|snap_uc_acc_one, class_index(snap_uc_acc_one)};
  wire [CLASS_W-1:0] snap_hc_acc = class_index(snap_hc_acc_one);

  // Position and length of a chosen class, the granted class as accepted
  function automatic [CLASS_W+LEN_W-1:0] class_fields;
    input [NC-1:0] onehot;
    input use_acc;
    input [NC*LEN_W-1:0] lens;
    input [NC*CLASS_W-1:0] ranks;
    input [NC-1:0] granted;
    input [LEN_W-1:0] acc_len;
    integer k;
    begin
      class_fields = {(CLASS_W + LEN_W) {1'b0}};
      for (k = 0; k < NC; k = k + 1) begin
        if (onehot[k]) begin
          if (use_acc && granted[k])
            class_fields = class_fields | {ranks[k*CLASS_W+:CLASS_W], acc_len};
          else class_fields = class_fields | {ranks[k*CLASS_W+:CLASS_W], lens[k*LEN_W+:LEN_W]};
        end
      end
    end
  endfunction

  wire [CLASS_W+LEN_W-1:0] snap_uc_base_f = class_fields(
      snap_uc_base_one, 1'b0, snap_len, col_rank, snap_granted, snap_acc_len
  );
  wire [CLASS_W+LEN_W-1:0] snap_uc_acc_f = class_fields(
      snap_uc_acc_one, 1'b1, snap_len, col_rank, snap_granted, snap_acc_len
  );
  wire [CLASS_W+LEN_W-1:0] snap_hc_base_f = class_fields(
      snap_hc_base_one, 1'b0, snap_len, col_rank, snap_granted, snap_acc_len
  );
  wire [CLASS_W+LEN_W-1:0] snap_hc_acc_f = class_fields(
      snap_hc_acc_one, 1'b1, snap_len, col_rank, snap_granted, snap_acc_len
  );

  // Hold candidate ahead of the request, for both outcomes of the accept
  wire snap_hc_best_base = hold_ahead(snap_elig, snap_hc, col_rank);
  wire snap_hc_best_acc = hold_ahead(snap_acc_elig_all, snap_acc_hc_all, col_rank);

  // First-cell flag of every class, ahead of the class choice
  reg [NC-1:0] snap_first;
  reg [NC-1:0] snap_acc_first;
  always @* begin
    for (c = 0; c < NC; c = c + 1) begin
      snap_first[c] = (snap_len[c*LEN_W+:LEN_W] != 0);
      snap_acc_first[c] = snap_granted[c] ? (snap_acc_len != 0) : snap_first[c];
    end
  end

  // The accept arrives late in the cycle, so it only picks between the two
  wire [CLASS_W:0] snap_uc_sel = tile_acc_uc ? snap_uc_acc : snap_uc_base;
  wire [CLASS_W-1:0] snap_hc_sel = tile_acc_uc ? snap_hc_acc : snap_hc_base;
  wire [CLASS_W+LEN_W-1:0] snap_uc_f = tile_acc_uc ? snap_uc_acc_f : snap_uc_base_f;
  wire [CLASS_W+LEN_W-1:0] snap_hc_f = tile_acc_uc ? snap_hc_acc_f : snap_hc_base_f;
  wire snap_uc_first = tile_acc_uc ? (|(snap_acc_first & snap_uc_acc_one)) :
      (|(snap_first & snap_uc_base_one));
  wire [NC-1:0] snap_uc_one = tile_acc_uc ? snap_uc_acc_one : snap_uc_base_one;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tile_uc_valid_q <= 1'b0;
      tile_uc_class_q <= {CLASS_W{1'b0}};
      tile_uc_pos_q   <= {CLASS_W{1'b0}};
      tile_uc_first_q <= 1'b0;
      tile_uc_len_q   <= {LEN_W{1'b0}};
      tile_hc_class_q <= {CLASS_W{1'b0}};
      tile_hc_pos_q   <= {CLASS_W{1'b0}};
      tile_hc_len_q   <= {LEN_W{1'b0}};
      tile_uc_one_q   <= {NC{1'b0}};
    end else if (tile_snap) begin
      tile_uc_valid_q <= snap_uc_sel[CLASS_W];
      tile_uc_class_q <= snap_uc_sel[CLASS_W-1:0];
      tile_uc_pos_q   <= snap_uc_f[CLASS_W+LEN_W-1:LEN_W];
      tile_uc_first_q <= snap_uc_first;
      tile_uc_len_q   <= snap_uc_f[LEN_W-1:0];
      tile_hc_class_q <= snap_hc_sel;
      tile_hc_pos_q   <= snap_hc_f[CLASS_W+LEN_W-1:LEN_W];
      tile_hc_len_q   <= snap_hc_f[LEN_W-1:0];
      tile_uc_one_q   <= snap_uc_one;
    end
  end

  // Request state update
  wire tile_evt_hit = row_evt_valid && (row_evt_out == tile_col);
  wire tile_clear = col_flush || row_reinit;

  reg [NC*CNT_W-1:0] tile_pend_d;
  reg [NC*LEN_W-1:0] tile_left_d;
  reg [NC*LEN_W-1:0] tile_slot0_d;
  reg [NC*LEN_W-1:0] tile_slot1_d;

  reg upd_acc;
  reg upd_evt;
  reg upd_shift;
  reg [CNT_W-1:0] upd_pend;
  reg [CNT_W-1:0] upd_pend_dec;
  reg [LEN_W-1:0] upd_left_dec;
  reg [LEN_W-1:0] upd_left;
  reg [LEN_W-1:0] upd_slot0;
  reg [LEN_W-1:0] upd_slot1;
  reg [LEN_W-1:0] upd_shift_slot0;
  reg [LEN_W-1:0] upd_shift_slot1;

  // Both outcomes of the accept are formed first and the accept selects
  always @* begin
    for (c = 0; c < NC; c = c + 1) begin
      upd_acc   = tile_acc_uc && tile_uc_one_q[c];
      upd_evt   = tile_evt_hit && (row_evt_class == c[CLASS_W-1:0]);
      upd_left  = tile_left_q[c*LEN_W+:LEN_W];
      upd_shift = (upd_left == 0);

      upd_pend  = tile_pend_q[c*CNT_W+:CNT_W];
      if (upd_evt && row_evt_enq) upd_pend = upd_pend + row_evt_cells[CNT_W-1:0];
      upd_pend_dec = upd_pend - 1'b1;
      upd_left_dec = upd_shift ? tile_slot0_q[c*LEN_W+:LEN_W] - 1'b1 : upd_left - 1'b1;

      // Written as masks, because synthesis folds a select between a count
      // and its decrement into a subtraction of the late accept bit
      tile_pend_d[c*CNT_W+:CNT_W] = (upd_pend & {CNT_W{!upd_acc}}) |
          (upd_pend_dec & {CNT_W{upd_acc}});
      tile_left_d[c*LEN_W+:LEN_W] = (upd_left & {LEN_W{!upd_acc}}) |
          (upd_left_dec & {LEN_W{upd_acc}});

      // Slots without a first-cell accept
      upd_slot0 = tile_slot0_q[c*LEN_W+:LEN_W];
      upd_slot1 = tile_slot1_q[c*LEN_W+:LEN_W];
      if (upd_evt && row_evt_len) begin
        if (upd_slot0 == 0) upd_slot0 = row_evt_cells;
        else upd_slot1 = row_evt_cells;
      end

      // Slots after a first-cell accept, moved up by one
      upd_shift_slot0 = tile_slot1_q[c*LEN_W+:LEN_W];
      upd_shift_slot1 = {LEN_W{1'b0}};
      if (upd_evt && row_evt_len) begin
        if (upd_shift_slot0 == 0) upd_shift_slot0 = row_evt_cells;
        else upd_shift_slot1 = row_evt_cells;
      end

      tile_slot0_d[c*LEN_W+:LEN_W] = (upd_acc && upd_shift) ? upd_shift_slot0 : upd_slot0;
      tile_slot1_d[c*LEN_W+:LEN_W] = (upd_acc && upd_shift) ? upd_shift_slot1 : upd_slot1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tile_pend_q  <= {NC * CNT_W{1'b0}};
      tile_left_q  <= {NC * LEN_W{1'b0}};
      tile_slot0_q <= {NC * LEN_W{1'b0}};
      tile_slot1_q <= {NC * LEN_W{1'b0}};
    end else if (tile_clear) begin
      tile_pend_q  <= {NC * CNT_W{1'b0}};
      tile_left_q  <= {NC * LEN_W{1'b0}};
      tile_slot0_q <= {NC * LEN_W{1'b0}};
      tile_slot1_q <= {NC * LEN_W{1'b0}};
    end else begin
      tile_pend_q  <= tile_pend_d;
      tile_left_q  <= tile_left_d;
      tile_slot0_q <= tile_slot0_d;
      tile_slot1_q <= tile_slot1_d;
    end
  end

  // Multicast fanout and residue bits
  integer lane;
  reg [1:0] tile_res_d;
  reg [1:0] tile_fan_d;
  reg [1:0] tile_fan_next_d;

  always @* begin
    for (lane = 0; lane < 2; lane = lane + 1) begin
      tile_res_d[lane] = tile_res_q[lane] && !tile_acc_mc[lane];
      tile_fan_d[lane] = tile_fan_q[lane];
      tile_fan_next_d[lane] = tile_fan_next_q[lane];
      if (tile_snap && row_lane_promote[lane]) begin
        tile_fan_d[lane] = tile_fan_next_q[lane];
        tile_res_d[lane] = tile_fan_next_q[lane];
      end else if (tile_snap && row_lane_reload[lane]) begin
        tile_res_d[lane] = tile_fan_q[lane];
      end
      if (row_adm_load[lane]) tile_fan_next_d[lane] = col_adm_member;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tile_fan_q      <= 2'b00;
      tile_fan_next_q <= 2'b00;
      tile_res_q      <= 2'b00;
    end else if (tile_clear) begin
      tile_fan_q      <= 2'b00;
      tile_fan_next_q <= 2'b00;
      tile_res_q      <= 2'b00;
    end else begin
      tile_fan_q      <= tile_fan_d;
      tile_fan_next_q <= tile_fan_next_d;
      tile_res_q      <= tile_res_d;
    end
  end

  // Arbiter slices
  sxb_garb #(
      .RADIX(RADIX),
      .NUM_CLASSES(NUM_CLASSES)
  ) u_garb (
      .clk(clk),
      .rst_n(rst_n),
      .garb_row(tile_row),
      .garb_step(tile_grant_step),
      .garb_first_step(tile_first_grant),
      .garb_snap(tile_snap),
      .snap_acc(tile_acc_uc),
      .snap_el_base(snap_uc_base_one),
      .snap_el_acc(snap_uc_acc_one),
      .snap_hc_base(snap_hc_base_one),
      .snap_hc_acc(snap_hc_acc_one),
      .snap_hc_best_base(snap_hc_best_base),
      .snap_hc_best_acc(snap_hc_best_acc),
      .snap_rank(col_rank),
      .row_lane_next_class(row_lane_next_class),
      .row_lane_promote(row_lane_promote[1]),
      .snap_row_en(row_en),
      .tile_uc_valid(tile_uc_valid_q),
      .tile_uc_class(tile_uc_class_q),
      .tile_uc_pos(tile_uc_pos_q),
      .tile_hc_class(tile_hc_class_q),
      .tile_hc_pos(tile_hc_pos_q),
      .tile_mc_req(tile_res_q & {2{row_mc_en}}),
      .tile_mc_res_next(tile_res_d & {2{!tile_clear}}),
      .row_lane_class(row_lane_class),
      .row_open_uc(row_open_uc),
      .row_open_mc(row_open_mc),
      .row_mc_en(row_mc_en),
      .row_take_uc(row_take_uc),
      .row_take_mc(row_take_mc),
      .col_rank(col_rank_q),
      .col_turn_uc(col_turn_uc),
      .garb_vec(tile_gvec),
      .col_above(col_above),
      .col_prev(col_prev),
      .col_open(col_open),
      .col_upd_valid(col_upd_valid),
      .col_upd_mc(col_upd_mc),
      .col_upd_class(col_upd_class),
      .col_upd_in(col_upd_in),
      .garb_uc_q(tile_gnt_uc_q),
      .garb_mc_q(tile_gnt_mc_q),
      .garb_hold_q(tile_hold_q)
  );

  sxb_aarb #(
      .RADIX(RADIX)
  ) u_aarb (
      .clk(clk),
      .rst_n(rst_n),
      .aarb_col(tile_col),
      .aarb_step(tile_accept_step),
      .garb_uc_q(tile_gnt_uc_q),
      .garb_mc_q(tile_gnt_mc_q),
      .tile_uc_tier0(tile_uc_one_q[0]),
      .aarb_vec(tile_avec),
      .row_above(row_above),
      .row_prev(row_prev),
      .row_take_uc(row_take_uc),
      .row_take_mc(row_take_mc),
      .row_upd_valid(row_upd_valid),
      .row_upd_tier0(row_upd_tier0),
      .row_upd_out(row_upd_out),
      .aarb_acc_uc(tile_acc_uc),
      .aarb_acc_mc(tile_acc_mc),
      .aarb_acc_uc_q(tile_acc_uc_q),
      .aarb_acc_mc_q(tile_acc_mc_q)
  );

  // Class of the accept, kept for the report after the snapshot moves on
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) tile_acc_class_q <= {CLASS_W{1'b0}};
    else if (tile_accept_step)
      tile_acc_class_q <= tile_acc_uc ? tile_uc_class_q :
          (tile_acc_mc[1] ? row_lane_class : {CLASS_W{1'b0}});
  end

  // Report fields
  wire tile_acc_any_q = tile_acc_uc_q || (tile_acc_mc_q != 2'b00);
  assign tile_acc_class = tile_acc_any_q ? tile_acc_class_q : {CLASS_W{1'b0}};
  assign tile_gnt_first = tile_gnt_uc_q && tile_uc_first_q;
  assign tile_gnt_len = tile_gnt_uc_q ? tile_uc_len_q : {LEN_W{1'b0}};
  assign tile_hold_class = tile_hold_q ? tile_hc_class_q : {CLASS_W{1'b0}};
  assign tile_hold_len = tile_hold_q ? tile_hc_len_q : {LEN_W{1'b0}};
  assign tile_first_pend = tile_uc_valid_q && tile_uc_first_q;
  assign tile_mc_res = tile_res_q;
  assign tile_mc_res_left = tile_res_q & ~tile_gnt_mc_q;
  assign tile_mc_fan = tile_fan_q;
  assign tile_mc_fan_next = tile_fan_next_q;

endmodule
