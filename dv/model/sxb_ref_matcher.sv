// Reference iSLIP matcher, rebuilt from the scheduler boundary events
module sxb_ref_matcher #(
    parameter RADIX = 64,
    parameter DATA_W = 128,
    parameter CELL_BEATS = 8,
    parameter NUM_CLASSES = 4,
    parameter ITERATIONS = 4,
    parameter ING_CELLS = 128,
    parameter EGR_CELLS = 256,
    parameter MAX_PKT_BYTES = 9216,
    // 1 for a sequencer whose pass waits for the purge at every output
    parameter PURGE_WAIT = 0
) (
    input wire clk,
    input wire rst_n,
    input wire [$clog2(CELL_BEATS)-1:0] seq_phase,

    input wire [RADIX-1:0] voq_evt_valid,
    input wire [RADIX-1:0] voq_evt_enq,
    input wire [RADIX-1:0] voq_evt_len,
    input wire [RADIX*$clog2(RADIX)-1:0] voq_evt_out,
    input wire [RADIX*3-1:0] voq_evt_class,
    input wire [RADIX*9-1:0] voq_evt_cells,

    input wire [RADIX-1:0] egr_cred_valid,
    input wire [RADIX*$clog2(EGR_CELLS+1)-1:0] egr_cred_cnt,

    input wire seq_adm_valid,
    input wire [$clog2(RADIX)-1:0] seq_adm_in,
    input wire seq_adm_lane,
    input wire [2:0] seq_adm_class,
    input wire [8:0] seq_adm_len,
    input wire [RADIX-1:0] seq_adm_fanout,
    input wire seq_adm_retire,
    input wire seq_adm_hold,

    input wire [RADIX-1:0] voq_reinit_req,
    input wire [RADIX-1:0] seq_reinit,
    input wire seq_flush_valid,
    input wire [$clog2(RADIX)-1:0] seq_flush_port,
    input wire seq_walk_valid,
    input wire [$clog2(RADIX)-1:0] seq_walk_row,
    input wire [RADIX-1:0] egr_flush_busy,
    input wire [RADIX-1:0] seq_flush_done,

    input wire seq_cfg_apply,
    input wire [RADIX-1:0] csr_port_en,
    input wire [NUM_CLASSES*8-1:0] csr_weight,

    input wire [RADIX-1:0] seq_deq_valid,
    input wire [RADIX-1:0] seq_deq_mc,
    input wire [RADIX*3-1:0] seq_deq_class,
    input wire [RADIX*$clog2(RADIX)-1:0] seq_deq_out,
    input wire [RADIX*$clog2(RADIX+1)-1:0] seq_deq_cnt,
    input wire [RADIX-1:0] seq_xb_valid,
    input wire [RADIX*$clog2(RADIX)-1:0] seq_xb_src
);

  `include "sxb_consts.vh"
  `include "sxb_defs.vh"

  localparam int K = ITERATIONS;
  localparam int NC = NUM_CLASSES;
  localparam int NVOQ = RADIX * RADIX * NUM_CLASSES;
  localparam int NTILE = RADIX * RADIX;
  localparam int NONE = -1;
  localparam int MAX_PRINT = 20;

  // Results for the testbench
  int mismatches;
  int checks_failed;
  int cell_times;
  int rounds_with_requests;
  int maximal_count[1:K];
  int matched_cells;
  int admissions;
  int admissions_under_pend;
  int holds_won;
  int mc_holds_set;
  int hold_wins_dropped;
  int holds_reserved;
  int last_grant_blocks;
  // Jumbo first cells the snapshot keeps back at an output whose jumbo first
  // cell of the previous round, accepted in iteration k, left room for one only
  int first_blocks_after[1:K];
  // Class 0 first cells the snapshot keeps back at an output only because of
  // an admission decided in the cycle before it
  int adm_blocks;
  int class0_reserve_uses;
  int credit[RADIX];
  int total_pending;
  int lanes_busy;
  int holds_valid;
  int cycle;
  int flushes;
  int reinits;
  int flush_cells[RADIX];
  int flush_retired[RADIX];
  bit measuring;

  // Unicast request state per VOQ
  int pending[NVOQ];
  int left[NVOQ];
  int slot_len[NVOQ][2];
  int slot_count[NVOQ];

  // Output state
  bit hold_valid[RADIX];
  bit hold_rsv[RADIX];
  // The owner's first cell was accepted and the release is still deferred
  bit hold_used[RADIX];
  bit hold_mc[RADIX];
  int hold_in[RADIX];
  int hold_class[RADIX];
  int hold_len[RADIX];
  int gptr[RADIX][NUM_CLASSES];
  int mptr[RADIX][NUM_CLASSES];
  bit oturn_mc[RADIX][NUM_CLASSES];
  int fav[RADIX];
  int wcnt[RADIX];
  bit last_first_grant[RADIX];
  // Unicast first cell accepted at each output in the last round, by credit
  int prior_first_it[RADIX];
  int prior_first_in[RADIX];
  int prior_first_len[RADIX];
  // Last admission that reserved at each output: its cycle and length
  int adm_cycle_at[RADIX];
  int adm_len_at[RADIX];
  bit first_pend[RADIX];

  // Input state
  int aptr0[RADIX];
  int aptrn[RADIX];
  bit iturn0_mc[RADIX];
  bit iturnn_mc[RADIX];

  // Multicast lanes
  bit act_valid[RADIX][2];
  int act_class[RADIX][2];
  int act_left[RADIX][2];
  int act_len[RADIX][2];
  bit [RADIX-1:0] act_fanout[RADIX][2];
  bit [RADIX-1:0] act_reached[RADIX][2];
  bit [RADIX-1:0] residue[RADIX][2];
  bit next_valid[RADIX][2];
  int next_class[RADIX][2];
  int next_len[RADIX][2];
  bit [RADIX-1:0] next_fanout[RADIX][2];
  // Outputs whose reservation of the packet the walk has already returned
  bit [RADIX-1:0] act_walked[RADIX][2];
  bit [RADIX-1:0] next_walked[RADIX][2];

  // Flush and reinitialization passes. Each port keeps the cycles from
  // which it waits for a disable pass and for a reinitialization pass.
  localparam int WALK_DELAY = 2 * CELL_BEATS + 14;
  int disable_from[RADIX][$];
  int reinit_from[RADIX][$];

  // Purge wait: the reinitialized row stays masked until no output purges it,
  // leaving out the outputs whose own flush is open
  bit purge_open;
  int purge_act;
  int purge_row;
  bit own_flush[RADIX];
  bit pass_busy;
  int pass_port;
  bit pass_disable;
  int pass_pointer;
  int walk_returned;

  // Matching pipeline: computed at the snapshot, running, presented
  typedef struct {
    bit deq_valid[RADIX];
    bit deq_mc[RADIX];
    int deq_class[RADIX];
    int deq_out[RADIX];
    int deq_cnt[RADIX];
    bit xb_valid[RADIX];
    int xb_src[RADIX];
  } match_t;

  match_t computed;
  match_t running;
  match_t shown;

  // Deferred effects on credit, holds and class state
  typedef enum int {
    FX_ACCEPT,
    FX_HOLD_SET,
    FX_WALK_CREDIT
  } fx_kind_e;

  typedef struct {
    int when;
    fx_kind_e kind;
    int out;
    int in;
    int cls;
    bit mc;
    bit first;
    int len;
    int round;
  } fx_t;

  fx_t effects[$];
  bit seen_hold[RADIX];

  // Admissions waiting to reach their lane
  typedef struct {
    int in;
    int lane;
    int cls;
    int len;
    bit [RADIX-1:0] fanout;
  } adm_t;

  adm_t lane_queue[$];

  // Samples of the cycle being settled
  bit prev_ok;
  logic [PHASE_W-1:0] prev_phase;
  logic [RADIX-1:0] prev_evt_valid;
  logic [RADIX-1:0] prev_evt_enq;
  logic [RADIX-1:0] prev_evt_len;
  logic [RADIX*PORT_W-1:0] prev_evt_out;
  logic [RADIX*CLASS_W-1:0] prev_evt_class;
  logic [RADIX*LEN_W-1:0] prev_evt_cells;
  logic [RADIX-1:0] prev_cred_valid;
  logic [RADIX*CRED_W-1:0] prev_cred_cnt;
  logic prev_cfg_apply;
  logic [RADIX-1:0] prev_port_en;
  logic [NUM_CLASSES*WEIGHT_W-1:0] prev_weight;
  logic [RADIX-1:0] prev_deq_valid;
  logic [RADIX-1:0] prev_deq_mc;
  logic [RADIX*CLASS_W-1:0] prev_deq_class;
  logic [RADIX*PORT_W-1:0] prev_deq_out;
  logic [RADIX*PORT_CNT_W-1:0] prev_deq_cnt;
  logic [RADIX-1:0] prev_xb_valid;
  logic [RADIX*PORT_W-1:0] prev_xb_src;
  logic [RADIX-1:0] prev_reinit_req;
  logic [RADIX-1:0] prev_flush_busy;
  logic [RADIX-1:0] prev_flush_done;
  logic [RADIX-1:0] prev_reinit;
  logic prev_flush_valid;
  logic [PORT_W-1:0] prev_flush_port;
  logic prev_walk_valid;
  logic [PORT_W-1:0] prev_walk_row;
  logic [RADIX-1:0] pass_port_en;
  bit reinit_mask[RADIX];
  logic [RADIX-1:0] port_en_seen;
  logic [NUM_CLASSES*WEIGHT_W-1:0] weight_seen;
  bit apply_seen;

  // Snapshot of the round being computed
  bit row_en[RADIX];
  bit col_en[RADIX];
  int any_key[NTILE];
  int any_cls[NTILE];
  bit any_mc[NTILE];
  bit any_hold[NTILE];
  int el_key[NTILE];
  int el_cls[NTILE];
  bit el_mc[NTILE];
  int mc_key[NTILE][2];
  bit [RADIX-1:0] snap_residue[RADIX][2];
  int snap_class[RADIX][2];
  bit in_done[RADIX];
  int in_lane[RADIX];
  bit out_done[RADIX];
  int grant_in[RADIX];
  int grant_cls[RADIX];
  bit grant_mc[RADIX];
  bit granted[RADIX];
  bit [RADIX-1:0] acc_outs[RADIX];
  int acc_cls[RADIX];
  bit acc_mc[RADIX];
  int round_id;
  int pend_round;

  int phase;
  int printed;
  int cycle_next;
  bit prev_cfg_apply_last;
  int last_bad_cell_time;
  bit trace;

  initial begin
    trace = $test$plusargs("ref_trace");
    measuring = 1;
  end

  function automatic int voq(int i, int o, int c);
    return (i * RADIX + o) * NC + c;
  endfunction

  function automatic int weight_of(int c);
    int w;
    w = int'(prev_weight[c*WEIGHT_W+:WEIGHT_W]);
    return (w == 0) ? 1 : w;
  endfunction

  function automatic int next_class_after(int c);
    return (c >= NC - 1) ? 1 : c + 1;
  endfunction

  // Rank position of class c at output o, 0 best
  function automatic int class_pos(int o, int c);
    if (c == 0) return 0;
    return ((c - fav[o] + (NC - 1)) % (NC - 1)) + 1;
  endfunction

  function automatic int rank_key(int o, int c, bit mc);
    return 2 * class_pos(o, c) + ((mc == oturn_mc[o][c]) ? 0 : 1);
  endfunction

  task automatic fail(input string text);
    checks_failed++;
    if (printed < MAX_PRINT) $error("sxb_ref_matcher: cycle %0d: %s", cycle, text);
    printed++;
  endtask

  task automatic reset_state();
    mismatches = 0;
    checks_failed = 0;
    cell_times = 0;
    rounds_with_requests = 0;
    matched_cells = 0;
    admissions = 0;
    admissions_under_pend = 0;
    holds_won = 0;
    mc_holds_set = 0;
    hold_wins_dropped = 0;
    holds_reserved = 0;
    last_grant_blocks = 0;
    for (int k = 1; k <= K; k++) first_blocks_after[k] = 0;
    adm_blocks = 0;
    for (int o = 0; o < RADIX; o++) begin
      prior_first_it[o]  = 0;
      prior_first_in[o]  = NONE;
      prior_first_len[o] = 0;
      adm_cycle_at[o] = NONE;
      adm_len_at[o] = 0;
    end
    class0_reserve_uses = 0;
    for (int k = 1; k <= K; k++) maximal_count[k] = 0;
    flushes = 0;
    reinits = 0;
    for (int p = 0; p < RADIX; p++) begin
      flush_cells[p]   = 0;
      flush_retired[p] = 0;
      reinit_mask[p]   = 0;
      disable_from[p].delete();
      reinit_from[p].delete();
      own_flush[p] = 0;
    end
    for (int n = 0; n < NVOQ; n++) begin
      pending[n] = 0;
      left[n] = 0;
      slot_len[n][0] = 0;
      slot_len[n][1] = 0;
      slot_count[n] = 0;
    end
    for (int o = 0; o < RADIX; o++) begin
      credit[o] = EGR_CELLS;
      hold_valid[o] = 0;
      hold_rsv[o] = 0;
      hold_used[o] = 0;
      hold_mc[o] = 0;
      hold_in[o] = 0;
      hold_class[o] = 0;
      hold_len[o] = 0;
      for (int c = 0; c < NC; c++) begin
        gptr[o][c] = 0;
        mptr[o][c] = 0;
        oturn_mc[o][c] = 1;
      end
      fav[o] = 1;
      wcnt[o] = 1;
      last_first_grant[o] = 0;
      first_pend[o] = 0;
    end
    for (int i = 0; i < RADIX; i++) begin
      aptr0[i] = 0;
      aptrn[i] = 0;
      iturn0_mc[i] = 1;
      iturnn_mc[i] = 1;
      for (int l = 0; l < 2; l++) begin
        act_valid[i][l] = 0;
        act_class[i][l] = 0;
        act_left[i][l] = 0;
        act_len[i][l] = 0;
        act_fanout[i][l] = '0;
        act_reached[i][l] = '0;
        residue[i][l] = '0;
        next_valid[i][l] = 0;
        next_class[i][l] = 0;
        next_len[i][l] = 0;
        next_fanout[i][l] = '0;
        act_walked[i][l] = '0;
        next_walked[i][l] = '0;
      end
    end
    purge_open = 0;
    purge_act = 0;
    purge_row = 0;
    pass_busy = 0;
    pass_port = 0;
    pass_disable = 0;
    pass_pointer = 0;
    walk_returned = 0;
    pass_port_en = '1;
    clear_match(computed);
    clear_match(running);
    clear_match(shown);
    effects.delete();
    lane_queue.delete();
    prev_ok = 0;
    phase = 0;
    cycle = 0;
    printed = 0;
    apply_seen = 0;
    prev_cfg_apply_last = 0;
    cycle_next = 0;
    round_id = 0;
    pend_round = NONE;
    last_bad_cell_time = NONE;
  endtask

  task automatic clear_match(inout match_t m);
    for (int n = 0; n < RADIX; n++) begin
      m.deq_valid[n] = 0;
      m.deq_mc[n] = 0;
      m.deq_class[n] = 0;
      m.deq_out[n] = 0;
      m.deq_cnt[n] = 0;
      m.xb_valid[n] = 0;
      m.xb_src[n] = 0;
    end
  endtask

  // Compare the presented matching with the model
  task automatic compare_match(int t);
    int cell_time;
    int uses;
    int selects[RADIX];
    bit bad;
    bit fresh;
    string text;
    cell_time = t / CELL_BEATS;
    bad = 0;
    fresh = (cell_time != last_bad_cell_time);
    for (int i = 0; i < RADIX; i++) begin
      text = "";
      if (prev_deq_valid[i] !== shown.deq_valid[i]) begin
        text = $sformatf("deq_valid exp %0d seen %b", shown.deq_valid[i], prev_deq_valid[i]);
      end else if (shown.deq_valid[i]) begin
        if (prev_deq_mc[i] !== shown.deq_mc[i]) begin
          text = $sformatf("deq_mc exp %0d seen %b", shown.deq_mc[i], prev_deq_mc[i]);
        end else if (int'(prev_deq_class[i*CLASS_W+:CLASS_W]) != shown.deq_class[i]) begin
          text = $sformatf("deq_class exp %0d seen %0d", shown.deq_class[i],
                           prev_deq_class[i*CLASS_W+:CLASS_W]);
        end else if (!shown.deq_mc[i] && int'(prev_deq_out[i*PORT_W+:PORT_W]) != shown.deq_out[i]) begin
          text = $sformatf("deq_out exp %0d seen %0d", shown.deq_out[i],
                           prev_deq_out[i*PORT_W+:PORT_W]);
        end else if (shown.deq_mc[i] &&
                     int'(prev_deq_cnt[i*PORT_CNT_W+:PORT_CNT_W]) != shown.deq_cnt[i]) begin
          text = $sformatf("deq_cnt exp %0d seen %0d", shown.deq_cnt[i],
                           prev_deq_cnt[i*PORT_CNT_W+:PORT_CNT_W]);
        end
      end
      if (text != "") begin
        bad = 1;
        if (fresh && printed < MAX_PRINT)
          $error("sxb_ref_matcher: cell time %0d (cycle %0d) input %0d: %s", cell_time, t, i, text);
        if (fresh) printed++;
      end
    end
    for (int o = 0; o < RADIX; o++) begin
      text = "";
      if (prev_xb_valid[o] !== shown.xb_valid[o]) begin
        text = $sformatf(
            "xb_valid exp %0d (src %0d) seen %b (src %0d)",
            shown.xb_valid[o],
            shown.xb_src[o],
            prev_xb_valid[o],
            prev_xb_src[o*PORT_W+:PORT_W]
        );
      end else if (shown.xb_valid[o] && int'(prev_xb_src[o*PORT_W+:PORT_W]) != shown.xb_src[o]) begin
        text = $sformatf("xb_src exp %0d seen %0d", shown.xb_src[o], prev_xb_src[o*PORT_W+:PORT_W]);
      end
      if (text != "") begin
        bad = 1;
        if (fresh && printed < MAX_PRINT)
          $error(
              "sxb_ref_matcher: cell time %0d (cycle %0d) output %0d: %s", cell_time, t, o, text
          );
        if (fresh) printed++;
      end
    end

    // Consistency of the design's own matching
    for (int i = 0; i < RADIX; i++) selects[i] = 0;
    for (int o = 0; o < RADIX; o++)
      if (prev_xb_valid[o] === 1'b1) selects[prev_xb_src[o*PORT_W+:PORT_W]]++;
    for (int i = 0; i < RADIX; i++) begin
      uses = selects[i];
      if (prev_deq_valid[i] === 1'b1 && prev_deq_mc[i] === 1'b0) begin
        if (uses != 1 ||
            prev_xb_valid[prev_deq_out[i*PORT_W+:PORT_W]] !== 1'b1 ||
            int'(prev_xb_src[prev_deq_out[i*PORT_W+:PORT_W]*PORT_W+:PORT_W]) != i) begin
          bad = 1;
          if (fresh && printed < MAX_PRINT)
            $error(
                "sxb_ref_matcher: cell time %0d input %0d: unicast dequeue not a permutation entry (%0d selects)",
                cell_time,
                i,
                uses
            );
          if (fresh) printed++;
        end
      end else if (prev_deq_valid[i] === 1'b1) begin
        if (uses != int'(prev_deq_cnt[i*PORT_CNT_W+:PORT_CNT_W])) begin
          bad = 1;
          if (fresh && printed < MAX_PRINT)
            $error(
                "sxb_ref_matcher: cell time %0d input %0d: multicast count %0d but %0d selects",
                cell_time,
                i,
                prev_deq_cnt[i*PORT_CNT_W+:PORT_CNT_W],
                uses
            );
          if (fresh) printed++;
        end
      end else if (uses != 0) begin
        bad = 1;
        if (fresh && printed < MAX_PRINT)
          $error(
              "sxb_ref_matcher: cell time %0d input %0d: selected by %0d outputs without a dequeue",
              cell_time,
              i,
              uses
          );
        if (fresh) printed++;
      end
    end
    if (bad && cell_time != last_bad_cell_time) begin
      mismatches++;
      last_bad_cell_time = cell_time;
    end
  endtask

  // One round from the snapshot in cycle t
  task automatic run_round(int t);
    int room0[RADIX];
    int roomn[RADIX];
    int room0_full[RADIX];
    int roomn_full[RADIX];
    bit any_request;
    int held;
    int held0;
    int n;
    int ui;
    int key;
    int best;
    int ptr;
    int win;
    int cls;
    bit mc;
    int accept_cycle;
    int hold_cycle;
    fx_t fx;

    // With one iteration the snapshot is in the cycle that records the hold
    // won in grant step 1 of the finishing round, and it sees that hold as if
    // recorded. A win that finds the output held is dropped and not seen.
    for (int o = 0; o < RADIX; o++) begin
      seen_hold[o] = 0;
      if (K != 1 || hold_valid[o]) continue;
      foreach (effects[e]) begin
        if (effects[e].kind == FX_HOLD_SET && effects[e].when == t && effects[e].out == o) begin
          seen_hold[o]  = 1;
          hold_valid[o] = 1;
          hold_rsv[o]   = 0;
          hold_used[o]  = 0;
          hold_mc[o]    = 0;
          hold_in[o]    = effects[e].in;
          hold_class[o] = effects[e].cls;
          hold_len[o]   = effects[e].len;
        end
      end
    end

    // Snapshot
    for (int p = 0; p < RADIX; p++) begin
      row_en[p] = prev_port_en[p] && !reinit_mask[p];
      col_en[p] = prev_port_en[p];
    end
    for (int o = 0; o < RADIX; o++) begin
      held = (hold_valid[o] && !hold_rsv[o]) ? hold_len[o] : 0;
      held0 = (hold_valid[o] && !hold_rsv[o] && hold_class[o] == 0) ? hold_len[o] : 0;
      room0[o] = credit[o] - held0;
      roomn[o] = credit[o] - held - MAX_PKT_CELLS;
      room0_full[o] = (room0[o] < 0) ? 0 : room0[o];
      roomn_full[o] = (roomn[o] < 0) ? 0 : roomn[o];
      if (last_first_grant[o]) begin
        room0[o] -= MAX_PKT_CELLS;
        roomn[o] -= MAX_PKT_CELLS;
      end
      if (room0[o] < 0) room0[o] = 0;
      if (roomn[o] < 0) roomn[o] = 0;
      first_pend[o] = 0;
    end
    if (trace) begin
      for (int o = 0; o < RADIX; o++)
      $display(
          "ref %0d snap out %0d credit %0d room0 %0d roomn %0d hold %0d/%0d in %0d cls %0d len %0d lastfirst %0d fav %0d",
          t,
          o,
          credit[o],
          room0[o],
          roomn[o],
          hold_valid[o],
          hold_rsv[o],
          hold_in[o],
          hold_class[o],
          hold_len[o],
          last_first_grant[o],
          fav[o]
      );
    end
    any_request = 0;
    for (int i = 0; i < RADIX; i++) begin
      for (int l = 0; l < 2; l++) begin
        snap_residue[i][l] = act_valid[i][l] ? residue[i][l] : '0;
        snap_class[i][l]   = act_class[i][l];
      end
      for (int o = 0; o < RADIX; o++) begin
        n = i * RADIX + o;
        any_key[n] = NONE;
        el_key[n] = NONE;
        mc_key[n][0] = NONE;
        mc_key[n][1] = NONE;
        any_cls[n] = 0;
        any_mc[n] = 0;
        any_hold[n] = 0;
        el_cls[n] = 0;
        el_mc[n] = 0;
        if (!row_en[i] || !col_en[o]) continue;
        for (int c = 0; c < NC; c++) begin
          bit elig;
          bit cand;
          int len;
          ui = voq(i, o, c);
          elig = 0;
          cand = 0;
          if (pending[ui] == 0) continue;
          if (left[ui] > 0) begin
            elig = 1;
          end else if (slot_count[ui] > 0) begin
            len = slot_len[ui][0];
            if (uc_owner(o, i, c) && !hold_used[o]) begin
              elig = hold_rsv[o];
            end else if (len <= ((c == 0) ? room0[o] : roomn[o])) begin
              elig = 1;
              if (c == 0 && len > roomn[o]) class0_reserve_uses++;
            end else if (!hold_valid[o]) begin
              cand = 1;
            end
            if (!elig && last_first_grant[o] && len <= ((c == 0) ? room0_full[o] : roomn_full[o]))
              last_grant_blocks++;
            if (!elig && prior_first_it[o] != 0 && prior_first_in[o] != i &&
                2 * prior_first_len[o] > MAX_PKT_CELLS && 2 * len > MAX_PKT_CELLS) begin
              int room_without;
              room_without = (c == 0) ? room0_full[o] : roomn_full[o];
              if (prior_first_it[o] < K) room_without += prior_first_len[o];
              if (len <= room_without) first_blocks_after[prior_first_it[o]]++;
            end
            if (!elig && c == 0 && adm_cycle_at[o] == t - 1 && len <= room0_full[o] + adm_len_at[o])
              adm_blocks++;
          end
          if (!elig && !cand) continue;
          key = rank_key(o, c, 0);
          if (any_key[n] == NONE || key < any_key[n]) begin
            any_key[n]  = key;
            any_cls[n]  = c;
            any_mc[n]   = 0;
            any_hold[n] = cand;
          end
          if (elig && (el_key[n] == NONE || key < el_key[n])) begin
            el_key[n] = key;
            el_cls[n] = c;
            el_mc[n]  = 0;
          end
        end

        // Only the pair's best eligible unicast request can be granted in
        // this round, so a first cell ranked below it leaves pend clear
        if (el_key[n] != NONE && left[voq(i, o, el_cls[n])] == 0) first_pend[o] = 1;

        for (int l = 0; l < 2; l++) begin
          if (!snap_residue[i][l][o]) continue;
          key = rank_key(o, snap_class[i][l], 1);
          mc_key[n][l] = key;
          if (any_key[n] == NONE || key < any_key[n]) begin
            any_key[n]  = key;
            any_cls[n]  = snap_class[i][l];
            any_mc[n]   = 1;
            any_hold[n] = 0;
          end
          if (el_key[n] == NONE || key < el_key[n]) begin
            el_key[n] = key;
            el_cls[n] = snap_class[i][l];
            el_mc[n]  = 1;
          end
        end
        if (el_key[n] != NONE) any_request = 1;
        if (trace && any_key[n] != NONE)
          $display(
              "ref %0d req in %0d out %0d any key %0d cls %0d mc %0d hold %0d el key %0d cls %0d",
              t,
              i,
              o,
              any_key[n],
              any_cls[n],
              any_mc[n],
              any_hold[n],
              el_key[n],
              el_cls[n]
          );
      end
    end

    // The hold is recorded by its own effect at the end of this cycle
    for (int o = 0; o < RADIX; o++) if (seen_hold[o]) end_hold(o);

    // Last-iteration grants of this round reduce the rooms of the next one
    for (int o = 0; o < RADIX; o++) begin
      last_first_grant[o] = 0;
      prior_first_it[o]   = 0;
    end

    for (int p = 0; p < RADIX; p++) begin
      in_done[p]  = 0;
      in_lane[p]  = NONE;
      out_done[p] = 0;
      acc_outs[p] = '0;
      acc_cls[p]  = 0;
      acc_mc[p]   = 0;
    end

    hold_cycle = t + (CELL_BEATS - SNAP_PHASE) + 1;

    // Iterations
    for (int it = 1; it <= K; it++) begin
      // Grant step
      for (int o = 0; o < RADIX; o++) begin
        grant_in[o] = NONE;
        granted[o]  = 0;
        if (out_done[o] || !col_en[o]) continue;
        best = NONE;
        for (int i = 0; i < RADIX; i++) begin
          key = tile_key(i, o, it);
          if (key != NONE && (best == NONE || key < best)) best = key;
        end
        if (best == NONE) continue;
        win = NONE;
        for (int d = 0; d < RADIX; d++) begin
          int i;
          i   = d;
          key = tile_key(i, o, it);
          if (key != best) continue;
          tile_request(i, o, it, cls, mc);
          ptr = mc ? mptr[o][cls] : gptr[o][cls];
          if (win == NONE) win = i;
          else if ((win < ptr) && (i >= ptr)) win = i;
        end
        n = win * RADIX + o;
        tile_request(win, o, it, cls, mc);
        if (it == 1 && in_lane[win] == NONE && any_hold[n]) begin
          // Hold won, nothing granted
          fx.when = hold_cycle;
          fx.kind = FX_HOLD_SET;
          fx.out = o;
          fx.in = win;
          fx.cls = any_cls[n];
          fx.mc = 0;
          fx.first = 1;
          fx.len = slot_len[voq(win, o, any_cls[n])][0];
          fx.round = round_id;
          effects.push_back(fx);
          if (trace)
            $display("ref %0d hold won out %0d in %0d cls %0d len %0d", t, o, win, fx.cls, fx.len);
          continue;
        end
        grant_in[o]  = win;
        grant_cls[o] = cls;
        grant_mc[o]  = mc;
        granted[o]   = 1;
        if (it == K && !mc && left[voq(win, o, cls)] == 0) last_first_grant[o] = 1;
      end

      // Accept step
      accept_cycle = t + (CELL_BEATS - SNAP_PHASE) + 2 * it - 1;
      for (int i = 0; i < RADIX; i++) begin
        bit [RADIX-1:0] take;
        bit have_t0;
        bit have_uc;
        bit have_mc;
        int tier;
        int lane;
        int aptr;
        int pick;
        bit take_mc;
        take = '0;
        if (in_done[i] && in_lane[i] == NONE) continue;
        if (in_lane[i] != NONE) begin
          for (int o = 0; o < RADIX; o++) if (granted[o] && grant_in[o] == i) take[o] = 1;
          lane = in_lane[i];
          take_mc = 1;
        end else begin
          have_t0 = 0;
          for (int o = 0; o < RADIX; o++)
          if (granted[o] && grant_in[o] == i && grant_cls[o] == 0) have_t0 = 1;
          tier = have_t0 ? 0 : 1;
          have_uc = 0;
          have_mc = 0;
          for (int o = 0; o < RADIX; o++) begin
            if (!granted[o] || grant_in[o] != i) continue;
            if ((grant_cls[o] == 0) != (tier == 0)) continue;
            if (grant_mc[o]) have_mc = 1;
            else have_uc = 1;
          end
          if (!have_uc && !have_mc) continue;
          if (have_uc && have_mc) take_mc = (tier == 0) ? iturn0_mc[i] : iturnn_mc[i];
          else take_mc = have_mc;
          lane = tier;
          if (take_mc) begin
            for (int o = 0; o < RADIX; o++)
            if (granted[o] && grant_in[o] == i && grant_mc[o] && ((grant_cls[o] == 0) == (tier == 0)))
              take[o] = 1;
          end else begin
            aptr = (tier == 0) ? aptr0[i] : aptrn[i];
            pick = NONE;
            for (int d = 0; d < RADIX; d++) begin
              int o;
              o = (aptr + d) % RADIX;
              if (pick == NONE && granted[o] && grant_in[o] == i && !grant_mc[o] &&
                  ((grant_cls[o] == 0) == (tier == 0)))
                pick = o;
            end
            take[pick] = 1;
          end

          // Pointers and turns move on iteration 1 only
          if (it == 1) begin
            if (tier == 0) iturn0_mc[i] = !take_mc;
            else iturnn_mc[i] = !take_mc;
            if (!take_mc) begin
              if (tier == 0) aptr0[i] = (pick + 1) % RADIX;
              else aptrn[i] = (pick + 1) % RADIX;
            end
          end
        end

        for (int o = 0; o < RADIX; o++) begin
          if (!take[o]) continue;
          cls = grant_cls[o];
          out_done[o] = 1;
          acc_outs[i][o] = 1;
          acc_cls[i] = cls;
          acc_mc[i] = grant_mc[o];
          if (it == 1) begin
            if (grant_mc[o]) mptr[o][cls] = (i + 1) % RADIX;
            else gptr[o][cls] = (i + 1) % RADIX;
            oturn_mc[o][cls] = !grant_mc[o];
          end
          ui = voq(i, o, cls);
          fx.when = accept_cycle + 1;
          fx.kind = FX_ACCEPT;
          fx.out = o;
          fx.in = i;
          fx.cls = cls;
          fx.mc = grant_mc[o];
          fx.first = !grant_mc[o] && (left[ui] == 0);
          fx.len = fx.first ? slot_len[ui][0] : 0;
          if (fx.first && !(uc_owner(o, i, cls) && hold_rsv[o])) begin
            prior_first_it[o]  = it;
            prior_first_in[o]  = i;
            prior_first_len[o] = fx.len;
          end
          if (fx.first && uc_owner(o, i, cls)) hold_used[o] = 1;
          fx.round = round_id;
          if (trace)
            $display(
                "ref %0d accept it %0d in %0d out %0d cls %0d mc %0d first %0d len %0d",
                t,
                it,
                i,
                o,
                cls,
                fx.mc,
                fx.first,
                fx.len
            );
          effects.push_back(fx);
          if (measuring) matched_cells++;
        end
        in_done[i] = 1;
        if (take_mc) in_lane[i] = lane;
      end

      // Maximality after this iteration
      if (any_request) begin
        bit open;
        open = 0;
        for (int o = 0; o < RADIX && !open; o++) begin
          if (out_done[o] || !col_en[o]) continue;
          for (int i = 0; i < RADIX && !open; i++) begin
            n = i * RADIX + o;
            if (!in_done[i] && el_key[n] != NONE) open = 1;
            if (in_done[i] && in_lane[i] != NONE && mc_key[n][in_lane[i]] != NONE) open = 1;
          end
        end
        if (!open && measuring) maximal_count[it]++;
      end
    end
    if (measuring) begin
      cell_times++;
      if (any_request) rounds_with_requests++;
    end
    pend_round = round_id;
    round_id++;

    // Matching of this round
    clear_match(computed);
    for (int i = 0; i < RADIX; i++) begin
      if (acc_outs[i] == '0) continue;
      computed.deq_valid[i] = 1;
      computed.deq_mc[i] = acc_mc[i];
      computed.deq_class[i] = acc_cls[i];
      computed.deq_cnt[i] = $countones(acc_outs[i]);
      for (int o = 0; o < RADIX; o++) begin
        if (!acc_outs[i][o]) continue;
        computed.deq_out[i]  = o;
        computed.xb_valid[o] = 1;
        computed.xb_src[o]   = i;
      end
      if (!acc_mc[i] && computed.deq_cnt[i] != 1)
        fail($sformatf("model accepted %0d unicast grants at input %0d", computed.deq_cnt[i], i));
    end

    // Request state after the round
    for (int i = 0; i < RADIX; i++) begin
      if (acc_outs[i] == '0) continue;
      if (!acc_mc[i]) begin
        for (int o = 0; o < RADIX; o++) begin
          if (!acc_outs[i][o]) continue;
          ui = voq(i, o, acc_cls[i]);
          if (pending[ui] <= 0)
            fail($sformatf("model VOQ %0d/%0d/%0d underflow", i, o, acc_cls[i]));
          pending[ui]--;
          if (left[ui] == 0) begin
            left[ui] = slot_len[ui][0] - 1;
            slot_len[ui][0] = slot_len[ui][1];
            slot_len[ui][1] = 0;
            slot_count[ui]--;
          end else begin
            left[ui]--;
          end
        end
      end else begin
        int l;
        l = in_lane[i];
        residue[i][l] &= ~acc_outs[i];
        act_reached[i][l] |= acc_outs[i];
        if (residue[i][l] == '0) cell_done(i, l);
      end
    end
  endtask

  // Key of the request that tile (i, o) presents in iteration it
  function automatic int tile_key(int i, int o, int it);
    int n;
    n = i * RADIX + o;
    if (!in_done[i]) return (it == 1) ? any_key[n] : el_key[n];
    if (in_lane[i] != NONE) return mc_key[n][in_lane[i]];
    return NONE;
  endfunction

  task automatic tile_request(int i, int o, int it, output int cls, output bit mc);
    int n;
    n = i * RADIX + o;
    if (in_lane[i] != NONE) begin
      cls = snap_class[i][in_lane[i]];
      mc  = 1;
    end else if (it == 1) begin
      cls = any_cls[n];
      mc  = any_mc[n];
    end else begin
      cls = el_cls[n];
      mc  = el_mc[n];
    end
  endtask

  // Class state after a match of class c at output o
  task automatic class_update(int o, int c);
    if (c == 0 || NC < 2) return;
    if (c == fav[o]) begin
      wcnt[o]--;
    end else begin
      fav[o]  = c;
      wcnt[o] = weight_of(c) - 1;
    end
    if (wcnt[o] <= 0) begin
      fav[o]  = next_class_after(c);
      wcnt[o] = weight_of(fav[o]);
    end
  endtask

  // Settle cycle t with its own samples and the admission stamped t+1
  task automatic settle(int t);
    bit adm_here;
    bit [RADIX-1:0] adm_members;
    int need;
    int avail;
    int i_adm;
    int l_adm;
    bit rsv_now[RADIX];
    fx_t rest[$];

    cycle = t;
    phase = t % CELL_BEATS;
    if (int'(prev_phase) != phase)
      fail($sformatf("seq_phase %0d, expected %0d", prev_phase, phase));

    // Configuration changes only after an apply
    if (apply_seen && (prev_port_en !== port_en_seen || prev_weight !== weight_seen)) begin
      if (!prev_cfg_apply_last) fail("active configuration changed without seq_cfg_apply");
    end
    port_en_seen = prev_port_en;
    weight_seen = prev_weight;
    apply_seen = 1;
    prev_cfg_apply_last = prev_cfg_apply;
    if (prev_cfg_apply === 1'b1 && phase != SNAP_PHASE)
      fail($sformatf("seq_cfg_apply in phase %0d", phase));

    // Presented matching
    compare_match(t);
    if (phase == 0) begin
      shown   = running;
      running = computed;
      clear_match(computed);
    end

    // Snapshot and round
    if (phase == SNAP_PHASE) run_round(t);

    // Admission decided in t
    adm_here = (seq_adm_valid === 1'b1) && (seq_adm_retire !== 1'b1);
    adm_members = adm_here ? seq_adm_fanout : '0;
    if (seq_adm_valid === 1'b1) begin
      if (phase == SNAP_PHASE || phase == (SNAP_PHASE + 1) % CELL_BEATS)
        fail($sformatf("admission decided in phase %0d", phase));
      if ((seq_adm_fanout & ~prev_port_en) != '0)
        fail($sformatf(
             "admission of input %0d lane %0d names disabled outputs", seq_adm_in, seq_adm_lane));
      if (seq_adm_retire === 1'b1 && seq_adm_fanout != '0) fail("retired admission with members");
      if (seq_adm_lane == 0 && seq_adm_class != 0)
        fail($sformatf("lane 0 admission of class %0d", seq_adm_class));
      if (seq_adm_lane == 1 && seq_adm_class == 0) fail("lane 1 admission of class 0");
    end
    if (adm_here) begin
      i_adm = int'(seq_adm_in);
      l_adm = int'(seq_adm_lane);
      admissions++;
      if (trace)
        $display("ref %0d admission in %0d lane %0d len %0d fanout %h pend %b", t, i_adm, l_adm,
                 seq_adm_len, adm_members, first_pend_mask());
      if ((adm_members & first_pend_mask()) != '0) admissions_under_pend++;
      for (int o = 0; o < RADIX; o++) begin
        if (!adm_members[o]) continue;
        if (own_hold(o, i_adm, l_adm) && hold_rsv[o]) continue;
        adm_cycle_at[o] = t;
        adm_len_at[o] = int'(seq_adm_len);
        avail = credit[o] - (first_pend[o] ? MAX_PKT_CELLS : 0);
        if (hold_valid[o] && !hold_rsv[o] && !own_hold(
                o, i_adm, l_adm
            ) && (l_adm == 1 || hold_class[o] == 0))
          avail -= hold_len[o];
        if (l_adm == 1) avail -= MAX_PKT_CELLS;
        if (int'(seq_adm_len) > avail)
          fail($sformatf(
               "admission of input %0d lane %0d length %0d over-commits output %0d (room %0d)",
               i_adm,
               l_adm,
               seq_adm_len,
               o,
               avail
               ));
      end
    end

    // Hold reservations decided in t
    for (int o = 0; o < RADIX; o++) begin
      rsv_now[o] = 0;
      if (phase == SNAP_PHASE || phase == (SNAP_PHASE + 1) % CELL_BEATS) continue;
      if (!hold_valid[o] || hold_rsv[o] || adm_members[o]) continue;
      need = hold_len[o] + ((hold_class[o] == 0) ? 0 : MAX_PKT_CELLS);
      if (credit[o] >= need) begin
        rsv_now[o] = 1;
        holds_reserved++;
      end
    end

    // End of cycle t. An admission or retirement ends its lane's holds: a
    // reserved one at a member becomes the packet's reservation, one at an
    // output that left the member set gives its credit back.
    for (int o = 0; o < RADIX; o++) begin
      bit own;
      own = (seq_adm_valid === 1'b1) && own_hold(o, int'(seq_adm_in), int'(seq_adm_lane));
      if (rsv_now[o]) begin
        hold_rsv[o] = 1;
        credit[o] -= hold_len[o];
      end
      if (adm_members[o] && !(own && hold_rsv[o])) credit[o] -= int'(seq_adm_len);
      if (own) begin
        if (hold_rsv[o] && !adm_members[o]) credit[o] += hold_len[o];
        end_hold(o);
      end
      if (seq_adm_hold === 1'b1 && seq_adm_fanout[o]) begin
        if (hold_valid[o]) fail($sformatf("admission hold set at held output %0d", o));
        mc_holds_set++;
        hold_valid[o] = 1;
        hold_rsv[o]   = 0;
        hold_used[o]  = 0;
        hold_mc[o]    = 1;
        hold_in[o]    = int'(seq_adm_in);
        hold_class[o] = int'(seq_adm_lane);
        hold_len[o]   = int'(seq_adm_len);
      end
    end

    foreach (effects[e]) begin
      if (effects[e].when != t) begin
        rest.push_back(effects[e]);
        continue;
      end
      apply_effect(effects[e]);
    end
    effects = rest;

    for (int o = 0; o < RADIX; o++)
      if (prev_cred_valid[o] === 1'b1) credit[o] += int'(prev_cred_cnt[o*CRED_W+:CRED_W]);

    // Reservation walk, then a reinitialization and a flush, at the end of the
    // cycle they are shown in
    if (prev_walk_valid === 1'b1 && prev_walk_row == 0) pass_start(t);
    if (prev_walk_valid === 1'b1) walk_row(t, int'(prev_walk_row));
    if (PURGE_WAIT && purge_open && t > purge_act) begin
      bit busy;
      busy = 0;
      for (int o = 0; o < RADIX; o++) if (prev_flush_busy[o] === 1'b1 && !own_flush[o]) busy = 1;
      if (!busy) begin
        reinit_mask[purge_row] = 0;
        purge_open = 0;
      end
    end
    for (int i = 0; i < RADIX; i++) begin
      if (prev_reinit[i] === 1'b1) begin
        reinit_row(i);
        if (PURGE_WAIT) begin
          reinit_mask[i] = 1;
          purge_open = 1;
          purge_act = t;
          purge_row = i;
        end
      end else if (prev_reinit_req[i] === 1'b1) begin
        reinit_mask[i] = 1;
      end
    end
    if (prev_flush_valid === 1'b1) flush_column(int'(prev_flush_port));
    pass_update(t);

    for (int i = 0; i < RADIX; i++) begin
      int o;
      int c;
      int cells;
      int ui;
      if (prev_evt_valid[i] !== 1'b1) continue;
      o = int'(prev_evt_out[i*PORT_W+:PORT_W]);
      c = int'(prev_evt_class[i*CLASS_W+:CLASS_W]);
      cells = int'(prev_evt_cells[i*LEN_W+:LEN_W]);
      if (c >= NC) begin
        fail($sformatf("row event of input %0d with class %0d", i, c));
        continue;
      end
      ui = voq(i, o, c);
      if (prev_evt_enq[i] === 1'b1) pending[ui] += cells;
      if (prev_evt_len[i] === 1'b1) begin
        if (slot_count[ui] >= 2) begin
          fail($sformatf("length event for full slots of VOQ %0d/%0d/%0d", i, o, c));
        end else begin
          slot_len[ui][slot_count[ui]] = cells;
          slot_count[ui]++;
        end
      end
    end

    // Admission stamped t reaches its lane
    while (lane_queue.size() > 0) begin
      adm_t a;
      a = lane_queue.pop_front();
      if (!act_valid[a.in][a.lane]) begin
        act_valid[a.in][a.lane] = 1;
        act_class[a.in][a.lane] = a.cls;
        act_left[a.in][a.lane] = a.len;
        act_len[a.in][a.lane] = a.len;
        act_fanout[a.in][a.lane] = a.fanout;
        act_reached[a.in][a.lane] = '0;
        act_walked[a.in][a.lane] = '0;
        residue[a.in][a.lane] = a.fanout;
      end else if (!next_valid[a.in][a.lane]) begin
        next_valid[a.in][a.lane] = 1;
        next_class[a.in][a.lane] = a.cls;
        next_len[a.in][a.lane] = a.len;
        next_fanout[a.in][a.lane] = a.fanout;
        next_walked[a.in][a.lane] = '0;
      end else begin
        fail($sformatf("admission to full lane %0d of input %0d", a.lane, a.in));
      end
    end
    if (adm_here) begin
      adm_t a;
      a.in = i_adm;
      a.lane = l_adm;
      a.cls = int'(seq_adm_class);
      a.len = int'(seq_adm_len);
      a.fanout = adm_members;
      lane_queue.push_back(a);
    end

    for (int o = 0; o < RADIX; o++)
      if (credit[o] < 0) fail($sformatf("credit of output %0d negative (%0d)", o, credit[o]));
  endtask

  function automatic bit own_hold(int o, int i, int l);
    return hold_valid[o] && hold_mc[o] && hold_in[o] == i && hold_class[o] == l;
  endfunction

  function automatic bit uc_owner(int o, int i, int c);
    return hold_valid[o] && !hold_mc[o] && hold_in[o] == i && hold_class[o] == c;
  endfunction

  function automatic void end_hold(int o);
    hold_valid[o] = 0;
    hold_rsv[o]   = 0;
    hold_used[o]  = 0;
  endfunction

  task automatic apply_effect(fx_t fx);
    int o;
    o = fx.out;
    case (fx.kind)
      FX_HOLD_SET: begin
        // With one iteration the snapshot after a hold win does not see the hold,
        // so a second candidate can win it in the next round. We keep the first
        // hold and drop the later win, because replacing a reserved hold would
        // lose its credit.
        if (hold_valid[o]) begin
          hold_wins_dropped++;
          if (trace)
            $display(
                "ref %0d hold win of input %0d class %0d at output %0d dropped",
                cycle,
                fx.in,
                fx.cls,
                o
            );
        end else begin
          holds_won++;
          hold_valid[o] = 1;
          hold_rsv[o] = 0;
          hold_used[o] = 0;
          hold_mc[o] = 0;
          hold_in[o] = fx.in;
          hold_class[o] = fx.cls;
          hold_len[o] = fx.len;
        end
      end
      FX_ACCEPT: begin
        // The owner is looked up when the accept is applied. With one iteration a
        // hold won in the previous round is recorded after the snapshot that made
        // its owner eligible by room, and may not be reserved yet.
        if (fx.first) begin
          if (uc_owner(o, fx.in, fx.cls)) begin
            if (!hold_rsv[o]) credit[o] -= fx.len;
            end_hold(o);
          end else begin
            credit[o] -= fx.len;
          end
        end
        class_update(o, fx.cls);
        if (fx.round == pend_round) first_pend[o] = 0;
      end
      FX_WALK_CREDIT: credit[o] += fx.len;
      default: ;
    endcase
  endtask

  task automatic update_summary();
    total_pending = 0;
    for (int n = 0; n < NVOQ; n++) total_pending += pending[n];
    lanes_busy = 0;
    for (int i = 0; i < RADIX; i++)
      for (int l = 0; l < 2; l++) lanes_busy += int'(act_valid[i][l]) + int'(next_valid[i][l]);
    holds_valid = 0;
    for (int o = 0; o < RADIX; o++) holds_valid += int'(hold_valid[o]);
  endtask

  function automatic bit [RADIX-1:0] first_pend_mask();
    bit [RADIX-1:0] mask;
    for (int o = 0; o < RADIX; o++) mask[o] = first_pend[o];
    return mask;
  endfunction

  // Credits of one output, for idle checks
  function automatic int credit_of(int o);
    return credit[o];
  endfunction

  // Matching quality is counted only between these calls, so a test can
  // leave out its warm-up and drain
  task automatic quality_start();
    measuring = 1;
    cell_times = 0;
    rounds_with_requests = 0;
    matched_cells = 0;
    for (int k = 1; k <= K; k++) maximal_count[k] = 0;
  endtask

  task automatic quality_stop();
    measuring = 0;
  endtask

  // The current cell of a lane is done: start the next cell, or the next packet
  task automatic cell_done(int i, int l);
    act_left[i][l]--;
    if (act_left[i][l] > 0) begin
      residue[i][l] = act_fanout[i][l];
    end else begin
      next_to_active(i, l);
    end
  endtask

  task automatic next_to_active(int i, int l);
    act_valid[i][l] = next_valid[i][l];
    act_class[i][l] = next_class[i][l];
    act_left[i][l] = next_len[i][l];
    act_len[i][l] = next_len[i][l];
    act_fanout[i][l] = next_fanout[i][l];
    act_reached[i][l] = '0;
    act_walked[i][l] = next_walked[i][l];
    residue[i][l] = next_fanout[i][l];
    next_valid[i][l] = 0;
    next_walked[i][l] = '0;
  endtask

  // A hold owned by input i, or any hold at output o, goes; a reserved one
  // gives its credit back
  task automatic drop_hold(int o);
    if (!hold_valid[o]) return;
    if (hold_rsv[o] && !hold_used[o]) credit[o] += hold_len[o];
    end_hold(o);
  endtask

  // Input i is emptied: its queues, its lanes and the holds it owns. The
  // sequencer returns the reservations of admitted packets at every output
  // none of their cells reached, and the egress purge returns the rest.
  task automatic reinit_row(int i);
    adm_t rest[$];
    reinits++;
    reinit_mask[i] = 0;
    for (int o = 0; o < RADIX; o++) begin
      for (int c = 0; c < NC; c++) begin
        int ui;
        ui = voq(i, o, c);
        pending[ui] = 0;
        left[ui] = 0;
        slot_len[ui][0] = 0;
        slot_len[ui][1] = 0;
        slot_count[ui] = 0;
      end
      if (hold_valid[o] && hold_in[o] == i) drop_hold(o);
    end
    for (int l = 0; l < 2; l++) begin
      for (int o = 0; o < RADIX; o++) begin
        if (act_valid[i][l] && act_fanout[i][l][o] && !act_reached[i][l][o] && !act_walked[i][l][o])
          credit[o] += act_len[i][l];
        if (next_valid[i][l] && next_fanout[i][l][o] && !next_walked[i][l][o])
          credit[o] += next_len[i][l];
      end
      act_valid[i][l] = 0;
      act_walked[i][l] = '0;
      next_walked[i][l] = '0;
      act_left[i][l] = 0;
      act_fanout[i][l] = '0;
      act_reached[i][l] = '0;
      residue[i][l] = '0;
      next_valid[i][l] = 0;
    end
    foreach (lane_queue[q]) begin
      if (lane_queue[q].in != i) begin
        rest.push_back(lane_queue[q]);
        continue;
      end
      for (int o = 0; o < RADIX; o++) if (lane_queue[q].fanout[o]) credit[o] += lane_queue[q].len;
    end
    lane_queue = rest;
  endtask

  // Output o leaves every input: unicast queues for o are discarded and
  // counted, and o leaves every multicast fanout and residue. A packet left
  // with no member is retired.
  task automatic flush_column(int o);
    adm_t rest[$];
    flushes++;
    for (int i = 0; i < RADIX; i++) begin
      for (int c = 0; c < NC; c++) begin
        int ui;
        ui = voq(i, o, c);
        flush_cells[i] += pending[ui];
        pending[ui] = 0;
        left[ui] = 0;
        slot_len[ui][0] = 0;
        slot_len[ui][1] = 0;
        slot_count[ui] = 0;
      end
      for (int l = 0; l < 2; l++) begin
        if (next_valid[i][l] && next_fanout[i][l][o]) begin
          if (!next_walked[i][l][o]) credit[o] += next_len[i][l];
          next_fanout[i][l][o] = 1'b0;
          next_walked[i][l][o] = 1'b0;
          if (next_fanout[i][l] == '0) begin
            next_valid[i][l] = 0;
            flush_retired[i]++;
          end
        end
        if (act_valid[i][l] && act_fanout[i][l][o]) begin
          if (!act_reached[i][l][o] && !act_walked[i][l][o]) credit[o] += act_len[i][l];
          act_fanout[i][l][o] = 1'b0;
          act_walked[i][l][o] = 1'b0;
          residue[i][l][o] = 1'b0;
          if (act_fanout[i][l] == '0) begin
            flush_retired[i]++;
            next_to_active(i, l);
          end else if (residue[i][l] == '0) begin
            cell_done(i, l);
          end
        end
      end
    end
    foreach (lane_queue[q]) begin
      if (lane_queue[q].fanout[o]) begin
        credit[o] += lane_queue[q].len;
        lane_queue[q].fanout[o] = 1'b0;
        if (lane_queue[q].fanout == '0) begin
          flush_retired[lane_queue[q].in]++;
          continue;
        end
      end
      rest.push_back(lane_queue[q]);
    end
    lane_queue = rest;
    drop_hold(o);
  endtask

  // Passes run one at a time. A pass starts only at a snapshot in which none
  // runs, and serves the first port after the last one served, in port order,
  // among the ports waiting in that snapshot cycle. A disable waits from two
  // cycles after the snapshot of its apply (one after the enable falls) and a
  // reinitialization from the cycle after its request. We do not predict the
  // end of a pass. Its walk reaches row 0 WALK_DELAY cycles after its start
  // (the DRAIN state and one cycle), so the choice is made there, on the
  // waits of the start cycle, and the strobes must name the same port.
  task automatic pass_update(int t);
    for (int p = 0; p < RADIX; p++) begin
      if (pass_port_en[p] === 1'b1 && prev_port_en[p] === 1'b0) disable_from[p].push_back(t + 1);
      if (prev_reinit_req[p] === 1'b1) reinit_from[p].push_back(t + 1);
      if (prev_flush_done[p] === 1'b1) own_flush[p] = 0;
      else if (pass_port_en[p] === 1'b1 && prev_port_en[p] === 1'b0) own_flush[p] = 1;
    end
    pass_port_en = prev_port_en;
    if (prev_flush_valid === 1'b1 || prev_reinit != '0) begin
      int port;
      port = (prev_flush_valid === 1'b1) ? int'(prev_flush_port) : NONE;
      for (int p = 0; p < RADIX && port == NONE; p++) if (prev_reinit[p] === 1'b1) port = p;
      if (!pass_busy) begin
        fail($sformatf("pass of port %0d with no walk before it", port));
      end else if (port != pass_port || (prev_flush_valid === 1'b1) != pass_disable) begin
        fail($sformatf(
             "pass of port %0d (%s), expected port %0d (%s)",
             port,
             (prev_flush_valid === 1'b1) ? "disable" : "reinitialization",
             pass_port,
             pass_disable ? "disable" : "reinitialization"
             ));
      end
      pass_busy = 0;

      // With the purge wait, a request of the served port up to its strobe
      // is taken by this pass
      if (PURGE_WAIT && port != NONE) begin
        for (int k = reinit_from[port].size() - 1; k >= 0; k--)
          if (reinit_from[port][k] <= t + 1) reinit_from[port].delete(k);
      end
    end
  endtask

  function automatic bit waits_at(int p, int start);
    foreach (disable_from[p][n]) if (disable_from[p][n] <= start) return 1;
    foreach (reinit_from[p][n]) if (reinit_from[p][n] <= start) return 1;
    return 0;
  endfunction

  // The pass whose walk starts in cycle t began at snapshot t - WALK_DELAY
  task automatic pass_start(int t);
    int start;
    start = t - WALK_DELAY;
    if (pass_busy) fail($sformatf("walk of a new pass while the pass of port %0d runs", pass_port));
    if (start < 0 || start % CELL_BEATS != SNAP_PHASE)
      fail($sformatf("walk in cycle %0d, not %0d cycles after a snapshot", t, WALK_DELAY));
    pass_busy = 0;
    for (int n = 0; n < RADIX; n++) begin
      int p;
      p = (pass_pointer + n) % RADIX;
      if (!waits_at(p, start)) continue;
      pass_busy = 1;
      pass_port = p;
      pass_disable = 0;
      for (int k = disable_from[p].size() - 1; k >= 0; k--) begin
        if (disable_from[p][k] <= start) begin
          pass_disable = 1;
          disable_from[p].delete(k);
        end
      end
      for (int k = reinit_from[p].size() - 1; k >= 0; k--)
        if (reinit_from[p][k] <= start) reinit_from[p].delete(k);
      pass_pointer = (p + 1) % RADIX;
      if (trace)
        $display("ref %0d pass of port %0d (%s) started at %0d", t, p,
                 pass_disable ? "disable" : "reinitialization", start);
      break;
    end
    if (!pass_busy) fail($sformatf("walk in cycle %0d with no port waiting at snapshot %0d", t, start));
  endtask

  // Row w of the walk returns, two cycles later, each reservation of its
  // admitted packets at an output that has taken no cell of it: at the
  // disabled output for every row, and at every output for the reinitialized
  // input's own row.
  task automatic walk_row(int t, int w);
    if (!pass_busy) begin
      fail($sformatf("reservation walk at row %0d with no pass waiting", w));
      return;
    end
    for (int o = 0; o < RADIX; o++) begin
      fx_t fx;
      int  owed;
      if (!(pass_disable && o == pass_port) && w != pass_port) continue;
      owed = 0;
      for (int l = 0; l < 2; l++) begin
        if (act_valid[w][l] && act_fanout[w][l][o] && !act_reached[w][l][o] &&
            !act_walked[w][l][o]) begin
          owed += act_len[w][l];
          act_walked[w][l][o] = 1'b1;
        end
        if (next_valid[w][l] && next_fanout[w][l][o] && !next_walked[w][l][o]) begin
          owed += next_len[w][l];
          next_walked[w][l][o] = 1'b1;
        end
      end
      if (owed == 0) continue;
      walk_returned += owed;
      if (trace) $display("ref %0d walk row %0d returns %0d to output %0d", t, w, owed, o);
      fx.when = t + 2;
      fx.kind = FX_WALK_CREDIT;
      fx.out = o;
      fx.in = w;
      fx.cls = 0;
      fx.mc = 1;
      fx.first = 0;
      fx.len = owed;
      fx.round = NONE;
      effects.push_back(fx);
    end
  endtask

  bit reported;

  task automatic report();
    reported = 1;
    update_summary();
    $display("sxb_ref_matcher: %0d rounds, %0d with requests, %0d cells matched", cell_times,
             rounds_with_requests, matched_cells);
    for (int k = 1; k <= K; k++)
      $display(
          "sxb_ref_matcher: maximal after %0d iteration%s: %0d of %0d (%0.2f%%)",
          k,
          (k == 1) ? "" : "s",
          maximal_count[k],
          rounds_with_requests,
          (rounds_with_requests == 0) ? 100.0 : 100.0 * maximal_count[k] / rounds_with_requests
      );
    $display("sxb_ref_matcher: %0d cell times mismatched, %0d other check failures", mismatches,
             checks_failed);
    $display("sxb_ref_matcher: %0d cells pending, %0d lanes busy, %0d holds", total_pending,
             lanes_busy, holds_valid);
    $display("sxb_ref_matcher: %0d admissions, %0d with a unicast first cell pending at a member",
             admissions, admissions_under_pend);
    $display("sxb_ref_matcher: %0d holds won, %0d reserved, %0d wins dropped at a held output",
             holds_won, holds_reserved, hold_wins_dropped);
    $display("sxb_ref_matcher: %0d holds set by admissions", mc_holds_set);
    $display(
        "sxb_ref_matcher: %0d first cells held back by a last-iteration grant, %0d class 0 first cells in the reserve",
        last_grant_blocks, class0_reserve_uses);
    for (int k = 1; k <= K; k++)
      $display("sxb_ref_matcher: %0d jumbo first cells held back after one accepted in iteration %0d",
               first_blocks_after[k], k);
    $display("sxb_ref_matcher: %0d class 0 first cells held back by an admission in the cycle before the snapshot",
             adm_blocks);
  endtask

  // Each cycle is settled one clock late, because an admission decided in cycle
  // d is seen on seq_adm_* only in d+1 and the hold reservations of d depend on it.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_state();
    end else begin
      if (prev_ok) settle(cycle_next - 1);
      prev_ok = 1;
      prev_phase = seq_phase;
      prev_evt_valid = voq_evt_valid;
      prev_evt_enq = voq_evt_enq;
      prev_evt_len = voq_evt_len;
      prev_evt_out = voq_evt_out;
      prev_evt_class = voq_evt_class;
      prev_evt_cells = voq_evt_cells;
      prev_cred_valid = egr_cred_valid;
      prev_cred_cnt = egr_cred_cnt;
      prev_cfg_apply = seq_cfg_apply;
      prev_port_en = csr_port_en;
      prev_weight = csr_weight;
      prev_deq_valid = seq_deq_valid;
      prev_deq_mc = seq_deq_mc;
      prev_deq_class = seq_deq_class;
      prev_deq_out = seq_deq_out;
      prev_deq_cnt = seq_deq_cnt;
      prev_xb_valid = seq_xb_valid;
      prev_xb_src = seq_xb_src;
      prev_reinit_req = voq_reinit_req;
      prev_flush_busy = egr_flush_busy;
      prev_flush_done = seq_flush_done;
      prev_reinit = seq_reinit;
      prev_flush_valid = seq_flush_valid;
      prev_flush_port = seq_flush_port;
      prev_walk_valid = seq_walk_valid;
      prev_walk_row = seq_walk_row;
      cycle_next++;
    end
  end

  final if (!reported) report();

endmodule
