// Bound checkers of the crosspoint array, its tiles and its grant slices

module sxb_xpt_chk #(
    parameter RADIX = 64,
    parameter CELL_BEATS = 8,
    parameter NUM_CLASSES = 4,
    parameter ITERATIONS = 4,
    parameter ING_CELLS = 128,
    parameter EGR_CELLS = 256,
    parameter MAX_PKT_CELLS = 72
) (
    input wire clk,
    input wire rst_n,
    input wire [$clog2(CELL_BEATS)-1:0] seq_phase,
    input wire [RADIX*RADIX-1:0] gnt_uc_q,
    input wire [RADIX*RADIX*2-1:0] gnt_mc_q,
    input wire [RADIX*RADIX-1:0] hold_q,
    input wire [RADIX*RADIX-1:0] acc_uc_q,
    input wire [RADIX*RADIX*2-1:0] acc_mc_q,
    input wire [RADIX-1:0] col_upd_valid,
    input wire [RADIX-1:0] row_upd_valid,
    input wire [RADIX-1:0] xpt_col_hold_set,
    input wire xpt_grant_step,
    input wire xpt_accept_step,
    input wire xpt_snap,
    input wire [RADIX-1:0] xpt_row_acc_valid,
    input wire [RADIX-1:0] xpt_row_acc_mc,
    input wire [RADIX-1:0] xpt_row_acc_first,
    input wire [RADIX*RADIX*3-1:0] acc_class,
    input wire [RADIX*$clog2(RADIX)-1:0] xpt_col_acc_in,
    input wire [RADIX*3-1:0] xpt_col_acc_class,
    input wire [RADIX-1:0] xpt_col_acc_mc,
    input wire [RADIX*$clog2(RADIX)-1:0] xpt_row_acc_out,
    input wire [RADIX*3-1:0] xpt_row_acc_class,
    input wire [RADIX-1:0] seq_row_en,
    input wire [RADIX-1:0] seq_col_en,
    input wire [RADIX*$clog2(EGR_CELLS+1)-1:0] col_room0,
    input wire [RADIX*$clog2(EGR_CELLS+1)-1:0] col_roomn,
    input wire [RADIX-1:0] seq_col_hold_valid,
    input wire [RADIX-1:0] seq_col_hold_rsv,
    input wire [RADIX-1:0] seq_col_hold_mc,
    input wire [RADIX*$clog2(RADIX)-1:0] seq_col_hold_in,
    input wire [RADIX*3-1:0] seq_col_hold_class,
    input wire [RADIX*RADIX*2-1:0] mc_res,
    input wire [RADIX*2-1:0] lane_valid,
    input wire [RADIX*2-1:0] lane_next_valid,
    input wire [RADIX-1:0] xpt_row_en_q,
    input wire [RADIX-1:0] xpt_col_en_q
);

  localparam int SNAP_PHASE = 2 * ITERATIONS - 1;
  localparam int PORT_W = $clog2(RADIX);
  localparam int NC = NUM_CLASSES;
  localparam int CNT_W = $clog2(ING_CELLS + 1);
  localparam int CRED_W = $clog2(EGR_CELLS + 1);

  // Grant and accept bits per output and per input
  logic [RADIX-1:0] col_gnt_count_ok;
  logic [RADIX-1:0] row_uc_ok;
  logic [RADIX-1:0] row_lane_ok;
  logic [RADIX-1:0] acc_granted_ok;

  always_comb begin
    for (int o = 0; o < RADIX; o++) begin
      int grants;
      grants = 0;
      for (int i = 0; i < RADIX; i++) begin
        int t;
        t = i * RADIX + o;
        grants += gnt_uc_q[t] + gnt_mc_q[2*t] + gnt_mc_q[2*t+1] + hold_q[t];
      end
      col_gnt_count_ok[o] = (grants <= 1);
    end
    for (int i = 0; i < RADIX; i++) begin
      int unicast;
      bit lane0;
      bit lane1;
      unicast = 0;
      lane0   = 0;
      lane1   = 0;
      for (int o = 0; o < RADIX; o++) begin
        int t;
        t = i * RADIX + o;
        unicast += acc_uc_q[t];
        lane0 |= acc_mc_q[2*t];
        lane1 |= acc_mc_q[2*t+1];
      end
      row_uc_ok[i]   = (unicast <= 1) && !(unicast != 0 && (lane0 || lane1));
      row_lane_ok[i] = !(lane0 && lane1);
    end
  end

  // Registered step flags follow the phase
  a_step_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
      (xpt_grant_step == ((seq_phase % 2 == 0) && (seq_phase < 2 * ITERATIONS))) &&
      (xpt_accept_step == ((seq_phase % 2 == 1) && (seq_phase <= SNAP_PHASE))) &&
      (xpt_snap == (seq_phase == SNAP_PHASE)));

  // One grant per output per grant step
  a_one_grant_per_output :
  assert property (@(posedge clk) disable iff (!rst_n) &col_gnt_count_ok);

  // One unicast accept per input per accept step, never mixed with multicast
  a_one_uc_accept_per_input :
  assert property (@(posedge clk) disable iff (!rst_n) &row_uc_ok);

  a_one_lane_per_input :
  assert property (@(posedge clk) disable iff (!rst_n) &row_lane_ok);

  // Accepts only where granted in the step before
  a_accept_granted_uc :
  assert property (@(posedge clk) disable iff (!rst_n) (acc_uc_q & ~$past(gnt_uc_q)) == '0);

  a_accept_granted_mc :
  assert property (@(posedge clk) disable iff (!rst_n) (acc_mc_q & ~$past(gnt_mc_q)) == '0);

  // Grants and accepts only right after their steps
  a_grant_after_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((gnt_uc_q != '0) || (gnt_mc_q != '0) || (hold_q != '0)) |->
      ($past(
      seq_phase
  ) % 2 == 0) && ($past(
      seq_phase
  ) < 2 * ITERATIONS));

  a_accept_after_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((acc_uc_q != '0) || (acc_mc_q != '0)) |->
      ($past(
      seq_phase
  ) % 2 == 1) && ($past(
      seq_phase
  ) <= SNAP_PHASE));

  a_hold_in_phase1 :
  assert property (@(posedge clk) disable iff (!rst_n) (xpt_col_hold_set != '0) |-> seq_phase == 1);

  // Pointer updates only in the cycle after an iteration 1 accept
  a_col_update_phase :
  assert property (@(posedge clk) disable iff (!rst_n) (col_upd_valid != '0) |-> seq_phase == 2);

  a_row_update_phase :
  assert property (@(posedge clk) disable iff (!rst_n) (row_upd_valid != '0) |-> seq_phase == 2);

  // First-cell flag only on a unicast row report
  a_row_first_unicast :
  assert property (@(posedge clk) disable iff (!rst_n)
      (xpt_row_acc_first & ~(xpt_row_acc_valid & ~xpt_row_acc_mc)) == '0);

  // The round's accepts: unicast rows and every column form a partial permutation
  logic [RADIX*RADIX-1:0] round_acc_q;
  logic [RADIX*RADIX-1:0] round_uc_q;
  logic [RADIX*RADIX*2-1:0] round_mc_q;
  logic [RADIX-1:0] round_col_ok;
  logic [RADIX-1:0] round_row_ok;
  logic [RADIX-1:0] round_lane_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      round_acc_q <= '0;
      round_uc_q  <= '0;
      round_mc_q  <= '0;
    end else begin
      logic [RADIX*RADIX-1:0] mc_any;
      for (int t = 0; t < RADIX * RADIX; t++) mc_any[t] = acc_mc_q[2*t] || acc_mc_q[2*t+1];
      // Reports of a round arrive up to the cycle after its snapshot
      if (seq_phase == 1) begin
        round_acc_q <= acc_uc_q | mc_any;
        round_uc_q  <= acc_uc_q;
        round_mc_q  <= acc_mc_q;
      end else begin
        round_acc_q <= round_acc_q | acc_uc_q | mc_any;
        round_uc_q  <= round_uc_q | acc_uc_q;
        round_mc_q  <= round_mc_q | acc_mc_q;
      end
    end
  end

  always_comb begin
    for (int o = 0; o < RADIX; o++) begin
      int count;
      count = 0;
      for (int i = 0; i < RADIX; i++) count += round_acc_q[i*RADIX+o];
      round_col_ok[o] = (count <= 1);
    end
    for (int i = 0; i < RADIX; i++) begin
      int unicast;
      int total;
      unicast = 0;
      total   = 0;
      for (int o = 0; o < RADIX; o++) begin
        unicast += round_uc_q[i*RADIX+o];
        total += round_acc_q[i*RADIX+o];
      end
      round_row_ok[i] = (unicast == 0) || (total == 1);
    end
    for (int i = 0; i < RADIX; i++) begin
      bit lane0;
      bit lane1;
      lane0 = 1'b0;
      lane1 = 1'b0;
      for (int o = 0; o < RADIX; o++) begin
        lane0 |= round_mc_q[2*(i*RADIX+o)];
        lane1 |= round_mc_q[2*(i*RADIX+o)+1];
      end
      round_lane_ok[i] = !(lane0 && lane1);
    end
  end

  a_round_column_once :
  assert property (@(posedge clk) disable iff (!rst_n) &round_col_ok);

  a_round_unicast_row_once :
  assert property (@(posedge clk) disable iff (!rst_n) &round_row_ok);


  a_round_one_lane :
  assert property (@(posedge clk) disable iff (!rst_n) &round_lane_ok);

  // Pointer updates are the iteration 1 accepts, reported with the accepting
  // port and class
  logic [RADIX-1:0] col_first_acc;
  logic [RADIX-1:0] col_report_ok;
  logic [RADIX-1:0] row_first_acc;
  logic [RADIX-1:0] row_report_ok;

  always_comb begin
    for (int o = 0; o < RADIX; o++) begin
      logic [RADIX-1:0] col;
      bit mc;
      col = '0;
      mc = 1'b0;
      col_report_ok[o] = 1'b1;
      for (int i = 0; i < RADIX; i++) begin
        int t;
        t = i * RADIX + o;
        col[i] = acc_uc_q[t] || acc_mc_q[2*t] || acc_mc_q[2*t+1];
        mc |= acc_mc_q[2*t] || acc_mc_q[2*t+1];
        if (col[i] && (xpt_col_acc_in[o*PORT_W+:PORT_W] != i ||
                       xpt_col_acc_class[o*3+:3] != acc_class[t*3+:3]))
          col_report_ok[o] = 1'b0;
      end
      col_first_acc[o] = (seq_phase == 2) && (col != '0);
      if (col != '0 && xpt_col_acc_mc[o] != mc) col_report_ok[o] = 1'b0;
    end
    for (int i = 0; i < RADIX; i++) begin
      logic [RADIX-1:0] row;
      row = '0;
      row_report_ok[i] = 1'b1;
      for (int o = 0; o < RADIX; o++) begin
        int t;
        t = i * RADIX + o;
        row[o] = acc_uc_q[t];
        if (row[o] && (xpt_row_acc_out[i*PORT_W+:PORT_W] != o ||
                       xpt_row_acc_class[i*3+:3] != acc_class[t*3+:3]))
          row_report_ok[i] = 1'b0;
      end
      row_first_acc[i] = (seq_phase == 2) && (row != '0);
    end
  end

  a_col_update_first_accept :
  assert property (@(posedge clk) disable iff (!rst_n) col_upd_valid == col_first_acc);

  a_row_update_first_accept :
  assert property (@(posedge clk) disable iff (!rst_n) row_upd_valid == row_first_acc);

  a_col_report_accept :
  assert property (@(posedge clk) disable iff (!rst_n) &col_report_ok);

  a_row_report_accept :
  assert property (@(posedge clk) disable iff (!rst_n) &row_report_ok);

  // Progress: a unicast VOQ that is eligible at every snapshot, at an output
  // with room for the longest packet and with no multicast and no request of
  // another class anywhere, is granted within PROGRESS_BOUND rounds
  localparam int PROGRESS_BOUND = (RADIX - 1) * (RADIX * (RADIX - 1) / 2 + 1) + 1;

  logic [RADIX*RADIX*NC-1:0] voq_request;
  logic [RADIX*RADIX*NC-1:0] voq_eligible;
  logic [RADIX*RADIX-1:0] round_gnt_q;
  logic [RADIX*RADIX*NC-1:0] active_q;
  int wait_q[RADIX*RADIX*NC];
  logic progress_ok_q;
  wire no_multicast = (mc_res == '0) && (lane_valid == '0) && (lane_next_valid == '0);

  for (genvar gi = 0; gi < RADIX; gi++) begin : g_progress_row
    for (genvar go = 0; go < RADIX; go++) begin : g_progress_col
      wire [NC*CNT_W-1:0] pend = sxb_xpt.g_row_tiles[gi].g_tile[go].u_tile.tile_pend_q;
      wire [NC*9-1:0] left = sxb_xpt.g_row_tiles[gi].g_tile[go].u_tile.tile_left_q;
      wire [NC*9-1:0] slot0 = sxb_xpt.g_row_tiles[gi].g_tile[go].u_tile.tile_slot0_q;

      for (genvar gc = 0; gc < NC; gc++) begin : g_progress_class
        localparam int V = (gi * RADIX + go) * NC + gc;
        wire request = (pend[gc*CNT_W+:CNT_W] != 0) && (left[gc*9+:9] != 0 || slot0[gc*9+:9] != 0);
        wire owner = seq_col_hold_valid[go] && !seq_col_hold_mc[go] &&
            (seq_col_hold_in[go*PORT_W+:PORT_W] == gi) && (seq_col_hold_class[go*3+:3] == gc);
        wire [CRED_W-1:0] room = (gc == 0) ? col_room0[go*CRED_W+:CRED_W] :
            col_roomn[go*CRED_W+:CRED_W];
        wire eligible = request && seq_row_en[gi] && seq_col_en[go] && (left[gc*9+:9] != 0 ||
            (owner ? seq_col_hold_rsv[go] : slot0[gc*9+:9] <= room));
        assign voq_request[V]  = request;
        assign voq_eligible[V] = eligible && (col_roomn[go*CRED_W+:CRED_W] >= MAX_PKT_CELLS);
      end
    end
  end

  // The wide loops run only at the snapshot edge, to keep large arrays fast
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      round_gnt_q <= '0;
      active_q <= '0;
      progress_ok_q <= 1'b1;
      for (int v = 0; v < RADIX * RADIX * NC; v++) wait_q[v] <= 0;
    end else if (seq_phase == SNAP_PHASE) begin
      logic [NC-1:0] class_request;
      class_request = '0;
      for (int v = 0; v < RADIX * RADIX * NC; v++) if (voq_request[v]) class_request[v%NC] = 1'b1;
      round_gnt_q   <= '0;
      progress_ok_q <= 1'b1;
      for (int v = 0; v < RADIX * RADIX * NC; v++) begin
        active_q[v] <= voq_eligible[v] && no_multicast &&
            ((class_request & ~(NC'(1) << (v % NC))) == '0);
        if (active_q[v] && !round_gnt_q[v/NC] && !gnt_uc_q[v/NC]) begin
          wait_q[v] <= wait_q[v] + 1;
          if (wait_q[v] + 1 >= PROGRESS_BOUND) progress_ok_q <= 1'b0;
        end else begin
          wait_q[v] <= 0;
        end
      end
    end else begin
      round_gnt_q <= round_gnt_q | gnt_uc_q;
    end
  end

  a_progress :
  assert property (@(posedge clk) disable iff (!rst_n) progress_ok_q);

  // Round rules of the progress bound, checked in rounds without multicast:
  // grant step 1 goes to the first input at or after the pointer among the
  // requests of the best position, and accept step 1 takes the first granting
  // output at or after the accept pointer of the best tier
  logic [RADIX*RADIX-1:0] snap_valid;
  logic [RADIX*RADIX*3-1:0] snap_pos;
  logic [RADIX*RADIX*3-1:0] snap_class;
  logic [RADIX*RADIX-1:0] offer_hold;
  logic [RADIX*RADIX*NC-1:0] gptr_bits;
  logic [RADIX*RADIX-1:0] aptr0_bits;
  logic [RADIX*RADIX-1:0] aptrn_bits;
  logic [RADIX*RADIX-1:0] offer_hold_q;
  logic [RADIX*RADIX-1:0] grant1_q;
  logic [RADIX*RADIX-1:0] grant1_tier0_q;
  logic grant_rule_q;
  logic accept_rule_q;

  for (genvar gi = 0; gi < RADIX; gi++) begin : g_rule_row
    for (genvar go = 0; go < RADIX; go++) begin : g_rule_col
      localparam int T = gi * RADIX + go;
      assign snap_valid[T] = sxb_xpt.g_row_tiles[gi].g_tile[go].u_tile.tile_uc_valid_q;
      assign snap_pos[T*3+:3] = sxb_xpt.g_row_tiles[gi].g_tile[go].u_tile.tile_uc_pos_q;
      assign snap_class[T*3+:3] = sxb_xpt.g_row_tiles[gi].g_tile[go].u_tile.tile_uc_class_q;
      assign offer_hold[T] = sxb_xpt.g_row_tiles[gi].g_tile[go].u_tile.u_garb.garb_use_hc_q;
      assign gptr_bits[T*NC+:NC] = sxb_xpt.g_row_tiles[gi].g_tile[go].u_tile.u_garb.garb_gptr_q;
      assign aptr0_bits[T] = sxb_xpt.g_row_tiles[gi].g_tile[go].u_tile.u_aarb.aarb_ptr0_q;
      assign aptrn_bits[T] = sxb_xpt.g_row_tiles[gi].g_tile[go].u_tile.u_aarb.aarb_ptrn_q;
    end
  end

  function automatic int pointer_of(input logic [RADIX-1:0] therm);
    pointer_of = 0;
    for (int k = 0; k < RADIX; k++) if (!therm[k]) pointer_of++;
  endfunction

  function automatic logic [RADIX-1:0] first_from(input logic [RADIX-1:0] bits, input int start);
    first_from = '0;
    for (int step = RADIX - 1; step >= 0; step--) begin
      if (bits[(start+step)%RADIX]) begin
        first_from = '0;
        first_from[(start+step)%RADIX] = 1'b1;
      end
    end
  endfunction

  // Both rules as {grant, accept}, each true when it holds
  function automatic logic [1:0] check_rules();
    logic [RADIX-1:0] grant_rule_ok;
    logic [RADIX-1:0] accept_rule_ok;
    for (int o = 0; o < RADIX; o++) begin
      logic [RADIX-1:0] best;
      logic [RADIX-1:0] therm;
      logic [RADIX-1:0] grant;
      int best_pos;
      int best_class;
      bit held;
      best_pos = 8;
      best_class = 0;
      held = 1'b0;
      for (int i = 0; i < RADIX; i++) begin
        int t;
        t = i * RADIX + o;
        held |= offer_hold_q[t];
        grant[i] = gnt_uc_q[t];
        if (snap_valid[t] && xpt_row_en_q[i] && snap_pos[t*3+:3] < best_pos) begin
          best_pos   = snap_pos[t*3+:3];
          best_class = snap_class[t*3+:3];
        end
      end
      for (int i = 0; i < RADIX; i++) begin
        int t;
        t = i * RADIX + o;
        best[i] = snap_valid[t] && xpt_row_en_q[i] && (snap_pos[t*3+:3] == best_pos);
        therm[i] = gptr_bits[t*NC+best_class];
      end
      grant_rule_ok[o] = held || !xpt_col_en_q[o] || (grant == first_from(best, pointer_of(therm)));
    end
    for (int i = 0; i < RADIX; i++) begin
      logic [RADIX-1:0] granted;
      logic [RADIX-1:0] granted0;
      logic [RADIX-1:0] therm;
      logic [RADIX-1:0] accepted;
      bit tier0;
      for (int o = 0; o < RADIX; o++) begin
        int t;
        t = i * RADIX + o;
        granted[o] = grant1_q[t];
        granted0[o] = grant1_q[t] && grant1_tier0_q[t];
        accepted[o] = acc_uc_q[t];
      end
      tier0 = granted0 != '0;
      for (int o = 0; o < RADIX; o++)
      therm[o] = tier0 ? aptr0_bits[i*RADIX+o] : aptrn_bits[i*RADIX+o];
      accept_rule_ok[i] = accepted == first_from(tier0 ? granted0 : granted, pointer_of(therm));
    end
    return {&grant_rule_ok, &accept_rule_ok};
  endfunction

  // With one iteration the snapshot in the accept step can end the last
  // multicast packet, so a round counts as free of multicast only when it was
  // so in the cycle before as well
  logic no_multicast_q;

  always_ff @(posedge clk) begin
    offer_hold_q   <= offer_hold;
    grant_rule_q   <= 1'b1;
    accept_rule_q  <= 1'b1;
    no_multicast_q <= no_multicast;
    if (rst_n && no_multicast && no_multicast_q && (seq_phase == 1 || seq_phase == 2)) begin
      logic [1:0] rules;
      rules = check_rules();
      if (seq_phase == 1) grant_rule_q <= rules[1];
      else accept_rule_q <= rules[0];
    end
    // With one iteration the snapshot moves on in the accept step, so the
    // tier of each grant is taken with the grant
    if (seq_phase == 1) begin
      grant1_q <= gnt_uc_q;
      for (int t = 0; t < RADIX * RADIX; t++) grant1_tier0_q[t] <= snap_class[t*3+:3] == 0;
    end
  end

  // Each rule is checked in the cycle after its step
  a_grant_rule :
  assert property (@(posedge clk) disable iff (!rst_n) grant_rule_q);

  a_accept_rule :
  assert property (@(posedge clk) disable iff (!rst_n) accept_rule_q);

endmodule

module sxb_xpt_tile_chk #(
    parameter NUM_CLASSES = 4,
    parameter ING_CELLS   = 128
) (
    input wire clk,
    input wire rst_n,
    input wire tile_acc_uc,
    input wire [2:0] tile_uc_class_q,
    input wire tile_evt_hit,
    input wire row_evt_len,
    input wire [2:0] row_evt_class,
    input wire tile_clear,
    input wire [NUM_CLASSES*$clog2(ING_CELLS+1)-1:0] tile_pend_q,
    input wire [NUM_CLASSES*9-1:0] tile_left_q,
    input wire [NUM_CLASSES*9-1:0] tile_slot0_q,
    input wire [NUM_CLASSES*9-1:0] tile_slot1_q,
    input wire [1:0] tile_acc_mc,
    input wire [1:0] tile_res_q
);

  localparam int CNT_W = $clog2(ING_CELLS + 1);

  logic [NUM_CLASSES-1:0] underflow;
  logic [NUM_CLASSES-1:0] no_length;
  logic [NUM_CLASSES-1:0] overflow;

  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      bit accepted;
      bit first;
      bit slot1_busy;
      accepted = tile_acc_uc && (tile_uc_class_q == c);
      first = accepted && (tile_left_q[c*9+:9] == 0);
      underflow[c] = accepted && (tile_pend_q[c*CNT_W+:CNT_W] == 0);
      no_length[c] = first && (tile_slot0_q[c*9+:9] == 0);
      // After a first cell the second slot moves up and is free again
      slot1_busy = first ? 1'b0 : (tile_slot1_q[c*9+:9] != 0);
      overflow[c] = tile_evt_hit && row_evt_len && (row_evt_class == c) && slot1_busy;
    end
  end

  a_pending_underflow :
  assert property (@(posedge clk) disable iff (!rst_n || tile_clear) underflow == '0);

  a_first_cell_has_length :
  assert property (@(posedge clk) disable iff (!rst_n || tile_clear) no_length == '0);

  a_length_slot_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || tile_clear) overflow == '0);

  // A multicast lane is accepted only for an output left in its residue
  a_mc_accept_in_residue :
  assert property (@(posedge clk) disable iff (!rst_n) (tile_acc_mc & ~tile_res_q) == 2'b00);

endmodule

module sxb_xpt_garb_chk #(
    parameter RADIX = 64,
    parameter NUM_CLASSES = 4
) (
    input wire clk,
    input wire rst_n,
    input wire [$clog2(RADIX)-1:0] garb_row,
    input wire col_upd_valid,
    input wire col_upd_mc,
    input wire [2:0] col_upd_class,
    input wire [$clog2(RADIX)-1:0] col_upd_in,
    input wire [NUM_CLASSES-1:0] garb_gptr_q,
    input wire [NUM_CLASSES-1:0] garb_mptr_q,
    input wire garb_step,
    input wire col_open,
    input wire tile_uc_valid,
    input wire [2:0] tile_uc_class,
    input wire [2:0] tile_hc_class,
    input wire [1:0] tile_mc_req,
    input wire [2:0] row_lane_class,
    input wire [NUM_CLASSES*3-1:0] col_rank,
    input wire [NUM_CLASSES-1:0] col_turn_uc,
    input wire garb_use_hc_q,
    input wire garb_el_turn_q,
    input wire garb_el_ptr_q,
    input wire garb_hc_turn_q,
    input wire garb_hc_ptr_q,
    input wire [2:0] garb_mc1_pos_q,
    input wire garb_mc1_turn_q,
    input wire garb_mc1_ptr_q,
    input wire [2:0] tile_uc_pos,
    input wire [2:0] tile_hc_pos,
    input wire row_open_uc,
    input wire [1:0] row_open_mc,
    input wire [$clog2(NUM_CLASSES*4):0] garb_uc_key_q,
    input wire [$clog2(NUM_CLASSES*4):0] garb_mc0_key_q,
    input wire [$clog2(NUM_CLASSES*4):0] garb_mc1_key_q,
    input wire [NUM_CLASSES*4-1:0] garb_therm_q
);

  localparam int VEC_W = NUM_CLASSES * 4;

  // Keys as the grant step would form them from the row's open state and the
  // tile's requests in the step itself, one bit of VEC_W, best key highest
  function automatic logic [VEC_W-1:0] key_bit(input bit request, input logic [2:0] pos,
                                               input bit turn, input bit ptr);
    key_bit = '0;
    if (request && pos < NUM_CLASSES) key_bit[(NUM_CLASSES-1-pos)*4+2*turn+ptr] = 1'b1;
  endfunction

  function automatic logic [VEC_W-1:0] onehot_of(input logic [$clog2(VEC_W):0] key);
    onehot_of = '0;
    if (key[$clog2(VEC_W)]) onehot_of[key[$clog2(VEC_W)-1:0]] = 1'b1;
  endfunction

  function automatic logic [VEC_W-1:0] therm_of(input logic [VEC_W-1:0] onehot);
    therm_of = '0;
    for (int k = 0; k < VEC_W; k++)
    if (onehot[k]) therm_of = therm_of | ((VEC_W'(1) << (k + 1)) - 1);
  endfunction

  wire [VEC_W-1:0] step_uc = !row_open_uc ? '0 : garb_use_hc_q ? key_bit(
      1'b1, tile_hc_pos, garb_hc_turn_q, garb_hc_ptr_q
  ) : key_bit(
      tile_uc_valid, tile_uc_pos, garb_el_turn_q, garb_el_ptr_q
  );
  wire [VEC_W-1:0] step_mc0 = key_bit(
      tile_mc_req[0] && row_open_mc[0], col_rank[2:0], !col_turn_uc[0], garb_mptr_q[0]
  );
  wire [VEC_W-1:0] step_mc1 = key_bit(
      tile_mc_req[1] && row_open_mc[1], garb_mc1_pos_q, garb_mc1_turn_q, garb_mc1_ptr_q
  );

  // The keys registered in the cycle before a grant step equal those the
  // step's own row state and requests give
  a_keys_registered :
  assert property (@(posedge clk) disable iff (!rst_n) garb_step |-> (onehot_of(
      garb_uc_key_q
  ) == step_uc) && (onehot_of(
      garb_mc0_key_q
  ) == step_mc0) && (onehot_of(
      garb_mc1_key_q
  ) == step_mc1) && (garb_therm_q == (therm_of(
      step_uc
  ) | therm_of(
      step_mc0
  ) | therm_of(
      step_mc1
  ))));

  // The turn, pointer and position copies of an open grant step agree with
  // the column's own registers
  a_el_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
      (garb_step && col_open && tile_uc_valid && !garb_use_hc_q) |->
      (garb_el_turn_q == col_turn_uc[tile_uc_class]) &&
      (garb_el_ptr_q == garb_gptr_q[tile_uc_class]));

  a_hc_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
      (garb_step && col_open && garb_use_hc_q) |->
      (garb_hc_turn_q == col_turn_uc[tile_hc_class]) &&
      (garb_hc_ptr_q == garb_gptr_q[tile_hc_class]));

  a_mc1_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
      (garb_step && col_open && tile_mc_req[1]) |->
      (garb_mc1_turn_q == !col_turn_uc[row_lane_class]) &&
      (garb_mc1_ptr_q == garb_mptr_q[row_lane_class]) &&
      (garb_mc1_pos_q == col_rank[row_lane_class*3+:3]));

  a_pointer_after_accept :
  assert property (@(posedge clk) disable iff (!rst_n) ($changed(
      garb_gptr_q
  ) || $changed(
      garb_mptr_q
  )) |-> $past(
      col_upd_valid
  ));

  // Pointer rule: the accepted class's pointer goes to one past the
  // accepting input, as a thermometer bit of this slice, and every other
  // pointer holds
  logic [NUM_CLASSES-1:0] gptr_next;
  logic [NUM_CLASSES-1:0] mptr_next;

  always_comb begin
    gptr_next = garb_gptr_q;
    mptr_next = garb_mptr_q;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (col_upd_valid && col_upd_class == c) begin
        if (col_upd_mc) mptr_next[c] = garb_row >= (col_upd_in + 1) % RADIX;
        else gptr_next[c] = garb_row >= (col_upd_in + 1) % RADIX;
      end
    end
  end

  a_pointer_rule :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> (garb_gptr_q == $past(
      gptr_next
  )) && (garb_mptr_q == $past(
      mptr_next
  )));

endmodule

module sxb_xpt_aarb_chk #(
    parameter RADIX = 64
) (
    input wire clk,
    input wire rst_n,
    input wire [$clog2(RADIX)-1:0] aarb_col,
    input wire row_upd_valid,
    input wire row_upd_tier0,
    input wire [$clog2(RADIX)-1:0] row_upd_out,
    input wire aarb_ptr0_q,
    input wire aarb_ptrn_q
);

  a_pointer_after_accept :
  assert property (@(posedge clk) disable iff (!rst_n) ($changed(
      aarb_ptr0_q
  ) || $changed(
      aarb_ptrn_q
  )) |-> $past(
      row_upd_valid
  ));

  // Pointer rule: the pointer of the tier used goes to one past the accepted
  // output, and the other holds
  wire ptr_new = aarb_col >= (row_upd_out + 1) % RADIX;
  wire ptr0_next = (row_upd_valid && row_upd_tier0) ? ptr_new : aarb_ptr0_q;
  wire ptrn_next = (row_upd_valid && !row_upd_tier0) ? ptr_new : aarb_ptrn_q;

  a_pointer_rule :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> (aarb_ptr0_q == $past(
      ptr0_next
  )) && (aarb_ptrn_q == $past(
      ptrn_next
  )));

endmodule

bind sxb_xpt sxb_xpt_chk #(
    .RADIX(RADIX),
    .CELL_BEATS(CELL_BEATS),
    .NUM_CLASSES(NUM_CLASSES),
    .ITERATIONS(ITERATIONS),
    .ING_CELLS(ING_CELLS),
    .EGR_CELLS(EGR_CELLS),
    .MAX_PKT_CELLS(MAX_PKT_CELLS)
) u_xpt_chk (
    .clk(clk),
    .rst_n(rst_n),
    .seq_phase(seq_phase),
    .gnt_uc_q(xpt_gnt_uc_q),
    .gnt_mc_q(xpt_gnt_mc_q),
    .hold_q(xpt_hold_q),
    .acc_uc_q(xpt_acc_uc_q),
    .acc_mc_q(xpt_acc_mc_q),
    .col_upd_valid(xpt_col_upd_valid),
    .row_upd_valid(xpt_row_upd_valid),
    .xpt_col_hold_set(xpt_col_hold_set),
    .xpt_grant_step(xpt_grant_step),
    .xpt_accept_step(xpt_accept_step),
    .xpt_snap(xpt_snap),
    .xpt_row_acc_valid(xpt_row_acc_valid),
    .xpt_row_acc_mc(xpt_row_acc_mc),
    .xpt_row_acc_first(xpt_row_acc_first),
    .acc_class(xpt_acc_class),
    .xpt_col_acc_in(xpt_col_acc_in),
    .xpt_col_acc_class(xpt_col_acc_class),
    .xpt_col_acc_mc(xpt_col_acc_mc),
    .xpt_row_acc_out(xpt_row_acc_out),
    .xpt_row_acc_class(xpt_row_acc_class),
    .seq_row_en(seq_row_en),
    .seq_col_en(seq_col_en),
    .col_room0(xpt_col_room0_adj),
    .col_roomn(xpt_col_roomn_adj),
    .seq_col_hold_valid(seq_col_hold_valid),
    .seq_col_hold_rsv(seq_col_hold_rsv),
    .seq_col_hold_mc(seq_col_hold_mc),
    .seq_col_hold_in(seq_col_hold_in),
    .seq_col_hold_class(seq_col_hold_class),
    .mc_res(xpt_mc_res),
    .lane_valid(xpt_lane_valid_q),
    .lane_next_valid(xpt_lane_next_valid_q),
    .xpt_row_en_q(xpt_row_en_q),
    .xpt_col_en_q(xpt_col_en_q)
);

bind sxb_tile sxb_xpt_tile_chk #(
    .NUM_CLASSES(NUM_CLASSES),
    .ING_CELLS  (ING_CELLS)
) u_tile_chk (
    .clk(clk),
    .rst_n(rst_n),
    .tile_acc_uc(tile_acc_uc),
    .tile_uc_class_q(tile_uc_class_q),
    .tile_evt_hit(tile_evt_hit),
    .row_evt_len(row_evt_len),
    .row_evt_class(row_evt_class),
    .tile_clear(tile_clear),
    .tile_pend_q(tile_pend_q),
    .tile_left_q(tile_left_q),
    .tile_slot0_q(tile_slot0_q),
    .tile_slot1_q(tile_slot1_q),
    .tile_acc_mc(tile_acc_mc),
    .tile_res_q(tile_res_q)
);

bind sxb_garb sxb_xpt_garb_chk #(
    .RADIX(RADIX),
    .NUM_CLASSES(NUM_CLASSES)
) u_garb_chk (
    .clk(clk),
    .rst_n(rst_n),
    .garb_row(garb_row),
    .col_upd_valid(col_upd_valid),
    .col_upd_mc(col_upd_mc),
    .col_upd_class(col_upd_class),
    .col_upd_in(col_upd_in),
    .garb_gptr_q(garb_gptr_q),
    .garb_mptr_q(garb_mptr_q),
    .garb_step(garb_step),
    .col_open(col_open),
    .tile_uc_valid(tile_uc_valid),
    .tile_uc_class(tile_uc_class),
    .tile_hc_class(tile_hc_class),
    .tile_mc_req(tile_mc_req),
    .row_lane_class(row_lane_class),
    .col_rank(col_rank),
    .col_turn_uc(col_turn_uc),
    .garb_use_hc_q(garb_use_hc_q),
    .garb_el_turn_q(garb_el_turn_q),
    .garb_el_ptr_q(garb_el_ptr_q),
    .garb_hc_turn_q(garb_hc_turn_q),
    .garb_hc_ptr_q(garb_hc_ptr_q),
    .garb_mc1_pos_q(garb_mc1_pos_q),
    .garb_mc1_turn_q(garb_mc1_turn_q),
    .garb_mc1_ptr_q(garb_mc1_ptr_q),
    .tile_uc_pos(tile_uc_pos),
    .tile_hc_pos(tile_hc_pos),
    .row_open_uc(row_open_uc),
    .row_open_mc(row_open_mc),
    .garb_uc_key_q(garb_uc_key_q),
    .garb_mc0_key_q(garb_mc0_key_q),
    .garb_mc1_key_q(garb_mc1_key_q),
    .garb_therm_q(garb_therm_q)
);

bind sxb_aarb sxb_xpt_aarb_chk #(
    .RADIX(RADIX)
) u_aarb_chk (
    .clk(clk),
    .rst_n(rst_n),
    .aarb_col(aarb_col),
    .row_upd_valid(row_upd_valid),
    .row_upd_tier0(row_upd_tier0),
    .row_upd_out(row_upd_out),
    .aarb_ptr0_q(aarb_ptr0_q),
    .aarb_ptrn_q(aarb_ptrn_q)
);
