// Sequencer state of one output: credit, hold, class weights and rooms.
// Every event at this output is applied at the end of the cycle it is presented
// in, and the admission fit test reads the same registers, so back-to-back
// admissions never see stale credit.
module sxb_seq_col #(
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

    // Phase decodes
    input wire seq_hold_phase,
    input wire seq_rsv_phase,
    input wire seq_round_end,

    input wire [NUM_CLASSES * 8-1:0] csr_weight,

    // Credit return
    input wire egr_cred_valid,
    input wire [$clog2(EGR_CELLS + 1)-1:0] egr_cred_cnt,

    // Column reports
    input wire xpt_acc_valid,
    input wire [$clog2(RADIX)-1:0] xpt_acc_in,
    input wire [2:0] xpt_acc_class,
    input wire xpt_acc_mc,
    input wire xpt_acc_first,
    input wire [8:0] xpt_acc_len,
    input wire xpt_hold_set,
    input wire [$clog2(RADIX)-1:0] xpt_hold_in,
    input wire [2:0] xpt_hold_class,
    input wire [8:0] xpt_hold_len,
    input wire xpt_first_pend,

    // Admission under decision, and the one after it
    input wire [$clog2(RADIX)-1:0] adm_pre_in,
    input wire adm_pre_lane,
    input wire [$clog2(RADIX)-1:0] adm_dec_in,
    input wire adm_dec_lane,
    input wire [8:0] adm_dec_len,
    input wire adm_dec_member,
    output wire adm_fit,
    output wire adm_hold_free,
    input wire adm_commit,
    input wire adm_close,
    input wire adm_hold_go,
    output wire adm_hold_new,

    // Flush of an input, and of this output when it is disabled
    input wire flush_act,
    input wire [$clog2(RADIX)-1:0] flush_port,
    input wire flush_col,

    // Multicast reservations returned by the row walk
    input wire walk_take,
    input wire [3:0] walk_owed,
    input wire [4 * 9-1:0] walk_len,

    // Column state
    output wire [$clog2(EGR_CELLS + 1)-1:0] col_room0,
    output wire [$clog2(EGR_CELLS + 1)-1:0] col_roomn,
    output wire col_hold_valid,
    output wire col_hold_rsv,
    output wire col_hold_mc,
    output wire [$clog2(RADIX)-1:0] col_hold_in,
    output wire [2:0] col_hold_class,
    output wire [NUM_CLASSES * 3-1:0] col_rank
);

  `include "sxb_consts.vh"
  `include "sxb_defs.vh"

  // Signed working width of the credit arithmetic
  localparam CALC_W = ((CRED_W > LEN_W) ? CRED_W : LEN_W) + 3;
  localparam integer MAX_CELLS_NUM = MAX_PKT_CELLS;
  localparam [CALC_W-1:0] MAX_CELLS = MAX_CELLS_NUM[CALC_W-1:0];
  localparam integer CREDIT_RESET_NUM = EGR_CELLS;
  localparam [CALC_W-1:0] CREDIT_RESET = CREDIT_RESET_NUM[CALC_W-1:0];
  localparam integer ROOMN_RESET_NUM = (EGR_CELLS > MAX_PKT_CELLS) ? EGR_CELLS - MAX_PKT_CELLS : 0;
  localparam [CALC_W-1:0] ROOMN_RESET = ROOMN_RESET_NUM[CALC_W-1:0];
  localparam FAV_W = (NUM_CLASSES > 1) ? $clog2(NUM_CLASSES) : 1;

  reg [CRED_W-1:0] credit_q;
  reg [CRED_W-1:0] room0_q;
  reg [CRED_W-1:0] roomn_q;
  reg hold_valid_q;
  reg hold_rsv_q;
  reg hold_mc_q;
  reg hold_top_q;
  reg [PORT_W-1:0] hold_in_q;
  reg [CLASS_W-1:0] hold_class_q;
  reg [LEN_W-1:0] hold_len_q;
  reg acc_seen_q;
  reg own_pre_q;

  wire [CALC_W-1:0] credit_ext = {{(CALC_W - CRED_W) {1'b0}}, credit_q};
  wire [CALC_W-1:0] hold_len_ext = {{(CALC_W - LEN_W) {1'b0}}, hold_len_q};
  wire hold_open = hold_valid_q && !hold_rsv_q;

  assign col_room0 = room0_q;
  assign col_roomn = roomn_q;
  assign col_hold_valid = hold_valid_q;
  assign col_hold_rsv = hold_rsv_q;
  assign col_hold_mc = hold_mc_q;
  assign col_hold_in = hold_in_q;
  assign col_hold_class = hold_class_q;

  // Unicast accept
  wire acc_uc_first = xpt_acc_valid && xpt_acc_first && !xpt_acc_mc;
  wire acc_owner = acc_uc_first && hold_valid_q && !hold_mc_q &&
      (hold_in_q == xpt_acc_in) && (hold_class_q == xpt_acc_class);
  wire acc_charge = acc_uc_first && !(acc_owner && hold_rsv_q);

  // We compare the hold owner with the lane one cycle before its decision. In
  // that cycle the hold can only be dropped, reserved, or set for a unicast
  // owner or for the lane decided then, which is never the next one.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) own_pre_q <= 1'b0;
    else
      own_pre_q <= hold_valid_q && hold_mc_q && (hold_in_q == adm_pre_in) &&
          (hold_class_q[0] == adm_pre_lane);
  end

  // Admission fit test
  wire pend = xpt_first_pend && !acc_seen_q;
  wire adm_own = own_pre_q && hold_valid_q;
  wire adm_counts_hold = hold_open && !adm_own && (adm_dec_lane || hold_top_q);

  // Both margins are summed from flops, and the pending first cell picks one
  wire [CALC_W-1:0] adm_len_ext = {{(CALC_W - LEN_W) {1'b0}}, adm_dec_len};
  wire [CALC_W-1:0] adm_need_clear = adm_dec_lane ? adm_len_ext + MAX_CELLS : adm_len_ext;
  wire [CALC_W-1:0] adm_need_pend = adm_need_clear + MAX_CELLS;
  wire adm_fit_clear = credit_ext >= adm_need_clear;
  wire adm_fit_pend = credit_ext >= adm_need_pend;
  wire adm_fit_clear_held = credit_ext >= adm_need_clear + hold_len_ext;
  wire adm_fit_pend_held = credit_ext >= adm_need_pend + hold_len_ext;
  wire adm_fit_base = pend ? adm_fit_pend : adm_fit_clear;
  wire adm_fit_held = pend ? adm_fit_pend_held : adm_fit_clear_held;
  wire xpt_hold_now = seq_hold_phase && xpt_hold_set;

  assign adm_fit = (adm_own && hold_rsv_q) || (adm_counts_hold ? adm_fit_held : adm_fit_base);
  assign adm_hold_free = !hold_valid_q && !xpt_hold_now;
  assign adm_hold_new = adm_hold_go && adm_dec_member && !adm_fit && adm_hold_free;

  wire adm_reserve = adm_commit && adm_dec_member && !(adm_own && hold_rsv_q);
  wire adm_release = adm_close && adm_own;
  wire adm_give_back = adm_release && hold_rsv_q && !adm_dec_member;

  // Flushed holds go back whole
  wire flush_release = hold_valid_q && (flush_col || (flush_act && (hold_in_q == flush_port)));
  wire hold_return = hold_rsv_q && (flush_release || adm_give_back);
  wire hold_drop = adm_release || acc_owner || flush_release;

  // Hold reservation. It keeps the margin of a pending first cell as an
  // admission does, because that accept can be charged in the same cycle. An
  // admission that reserves here excludes a hold reservation by rule.
  wire [CALC_W-1:0] rsv_need_clear = hold_top_q ? hold_len_ext : hold_len_ext + MAX_CELLS;
  wire [CALC_W-1:0] rsv_need_pend = rsv_need_clear + MAX_CELLS;
  wire rsv_fit = pend ? (credit_ext >= rsv_need_pend) : (credit_ext >= rsv_need_clear);
  wire rsv_ready = seq_rsv_phase && hold_open && rsv_fit && !acc_owner && !flush_release;
  wire rsv_take = rsv_ready && !adm_release && !adm_reserve;

  // Walk returns, summed a cycle ahead of the credit
  reg [CALC_W-1:0] walk_sum;
  reg [CALC_W-1:0] walk_ret_q;
  integer slot;

  always @(*) begin
    walk_sum = {CALC_W{1'b0}};
    for (slot = 0; slot < 4; slot = slot + 1) begin
      if (walk_owed[slot])
        walk_sum = walk_sum + {{(CALC_W - LEN_W) {1'b0}}, walk_len[slot*LEN_W+:LEN_W]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) walk_ret_q <= {CALC_W{1'b0}};
    else walk_ret_q <= walk_take ? walk_sum : {CALC_W{1'b0}};
  end

  // Credit and rooms. Each sum is a part from flops, picked by the accept and
  // flush terms, plus the credit return, the charged accept and a new unicast
  // hold of the cycle, which arrive late and meet it in one carry-save adder.
  // The admission outcome then only picks a finished sum.
  wire [CALC_W-1:0] ret_ext = egr_cred_valid ? {{(CALC_W - CRED_W) {1'b0}}, egr_cred_cnt} : {CALC_W{1'b0}};
  wire [CALC_W-1:0] acc_len_ext = {{(CALC_W - LEN_W) {1'b0}}, xpt_acc_len};
  wire [CALC_W-1:0] acc_minus = acc_charge ? ~acc_len_ext : {CALC_W{1'b1}};
  wire [CALC_W-1:0] xpt_hold_len_ext = {{(CALC_W - LEN_W) {1'b0}}, xpt_hold_len};
  wire xpt_hold_top = (xpt_hold_class == {CLASS_W{1'b0}});
  wire hold_set_xpt = xpt_hold_now && !hold_valid_q;
  wire held_top_new = hold_set_xpt && xpt_hold_top;
  wire [CALC_W-1:0] held_top_minus = held_top_new ? ~xpt_hold_len_ext : {CALC_W{1'b0}};
  wire [CALC_W-1:0] held_all_minus = hold_set_xpt ? ~xpt_hold_len_ext : {CALC_W{1'b0}};

  // Flop parts, one per outcome of the hold and admission. The accept and
  // flush terms of this cycle pick among them before the sums. Each part adds
  // credit, walk return and two more flop terms in carry-save form, a
  // subtrahend taken as its complement with a carry-in.
  localparam [CALC_W-1:0] NEG_MAX_CELLS = ~MAX_CELLS + 1'b1;
  localparam integer PART_STORED = 0;
  localparam integer PART_STORED_UP = 1;
  localparam integer PART_STORED_DOWN = 2;
  localparam integer PART_STORED_KEEP = 3;
  localparam integer PART_STORED_ADM = 4;
  localparam integer PART_STORED_ADM_UP = 5;
  localparam integer PART_STORED_ADM_KEEP = 6;
  localparam integer PART_STORED_ADM_TOP = 7;
  localparam integer PART_SPARE = 8;
  localparam integer PART_SPARE_UP = 9;
  localparam integer PART_SPARE_DOWN = 10;
  localparam integer PART_SPARE_KEEP = 11;
  localparam integer PART_SPARE_ADM = 12;
  localparam integer PART_SPARE_ADM_UP = 13;
  localparam integer PART_SPARE_ADM_KEEP = 14;
  localparam integer PARTS = 15;

  wire [CALC_W-1:0] held_top = (hold_open && hold_top_q) ? hold_len_ext : {CALC_W{1'b0}};
  wire [CALC_W-1:0] held_all = hold_open ? hold_len_ext : {CALC_W{1'b0}};
  wire [CALC_W-1:0] adm_top = adm_dec_lane ? {CALC_W{1'b0}} : adm_len_ext;
  wire [CALC_W-1:0] zero = {CALC_W{1'b0}};

  // Carry-save level, the carry-in in the free low bit of the carry vector
  function [2*CALC_W-1:0] save_three;
    input [CALC_W-1:0] term_a;
    input [CALC_W-1:0] term_b;
    input [CALC_W-1:0] term_c;
    input carry_in;
    reg [CALC_W-2:0] major;
    begin
      major = (term_a[CALC_W-2:0] & term_b[CALC_W-2:0]) | (term_a[CALC_W-2:0] & term_c[CALC_W-2:0]) |
          (term_b[CALC_W-2:0] & term_c[CALC_W-2:0]);
      save_three = {major, carry_in, term_a ^ term_b ^ term_c};
    end
  endfunction

  // Five-term parts save their three flop terms first
  wire [2*CALC_W-1:0] adm_up_saved = save_three(hold_len_ext, ~adm_len_ext, NEG_MAX_CELLS, 1'b1);
  wire [2*CALC_W-1:0] adm_keep_saved = save_three(~adm_len_ext, ~held_all, NEG_MAX_CELLS, 1'b1);

  wire [CALC_W-1:0] part_c[0:PARTS-1];
  wire [CALC_W-1:0] part_d[0:PARTS-1];
  wire [PARTS-1:0] part_carry_first;
  wire [PARTS-1:0] part_carry_second;
  wire [2*CALC_W-1:0] part[0:PARTS-1];

  assign part_c[PART_STORED] = zero;
  assign part_d[PART_STORED] = zero;
  assign part_c[PART_STORED_UP] = hold_len_ext;
  assign part_d[PART_STORED_UP] = zero;
  assign part_c[PART_STORED_DOWN] = ~hold_len_ext;
  assign part_d[PART_STORED_DOWN] = zero;
  assign part_c[PART_STORED_KEEP] = ~held_top;
  assign part_d[PART_STORED_KEEP] = zero;
  assign part_c[PART_STORED_ADM] = ~adm_len_ext;
  assign part_d[PART_STORED_ADM] = zero;
  assign part_c[PART_STORED_ADM_UP] = hold_len_ext;
  assign part_d[PART_STORED_ADM_UP] = ~adm_len_ext;
  assign part_c[PART_STORED_ADM_KEEP] = ~adm_len_ext;
  assign part_d[PART_STORED_ADM_KEEP] = ~held_top;
  assign part_c[PART_STORED_ADM_TOP] = ~adm_top;
  assign part_d[PART_STORED_ADM_TOP] = zero;
  assign part_c[PART_SPARE] = NEG_MAX_CELLS;
  assign part_d[PART_SPARE] = zero;
  assign part_c[PART_SPARE_UP] = hold_len_ext;
  assign part_d[PART_SPARE_UP] = NEG_MAX_CELLS;
  assign part_c[PART_SPARE_DOWN] = ~hold_len_ext;
  assign part_d[PART_SPARE_DOWN] = NEG_MAX_CELLS;
  assign part_c[PART_SPARE_KEEP] = ~held_all;
  assign part_d[PART_SPARE_KEEP] = NEG_MAX_CELLS;
  assign part_c[PART_SPARE_ADM] = ~adm_len_ext;
  assign part_d[PART_SPARE_ADM] = NEG_MAX_CELLS;
  assign part_c[PART_SPARE_ADM_UP] = adm_up_saved[CALC_W-1:0];
  assign part_d[PART_SPARE_ADM_UP] = adm_up_saved[2*CALC_W-1:CALC_W];
  assign part_c[PART_SPARE_ADM_KEEP] = adm_keep_saved[CALC_W-1:0];
  assign part_d[PART_SPARE_ADM_KEEP] = adm_keep_saved[2*CALC_W-1:CALC_W];

  // Carry-ins, one per complemented term
  assign part_carry_first = 15'b101_1100_1111_1100;
  assign part_carry_second = 15'b000_0000_0100_0000;

  // The pairs are never resolved here. Each final sum takes its pair, so only
  // one carry chain lies between the flops and the credit.
  genvar part_index;
  generate
    for (part_index = 0; part_index < PARTS; part_index = part_index + 1) begin : g_part
      wire [2*CALC_W-1:0] first_save = save_three(
          credit_ext, walk_ret_q, part_c[part_index], part_carry_first[part_index]
      );
      assign part[part_index] = save_three(
          first_save[CALC_W-1:0],
          first_save[2*CALC_W-1:CALC_W],
          part_d[part_index],
          part_carry_second[part_index]
      );
    end
  endgenerate

  wire [2*CALC_W-1:0] stored = part[PART_STORED];
  wire [2*CALC_W-1:0] stored_up = part[PART_STORED_UP];
  wire [2*CALC_W-1:0] stored_down = part[PART_STORED_DOWN];
  wire [2*CALC_W-1:0] stored_keep = part[PART_STORED_KEEP];
  wire [2*CALC_W-1:0] stored_adm = part[PART_STORED_ADM];
  wire [2*CALC_W-1:0] stored_adm_up = part[PART_STORED_ADM_UP];
  wire [2*CALC_W-1:0] stored_adm_keep = part[PART_STORED_ADM_KEEP];
  wire [2*CALC_W-1:0] stored_adm_top = part[PART_STORED_ADM_TOP];
  wire [2*CALC_W-1:0] spare = part[PART_SPARE];
  wire [2*CALC_W-1:0] spare_up = part[PART_SPARE_UP];
  wire [2*CALC_W-1:0] spare_down = part[PART_SPARE_DOWN];
  wire [2*CALC_W-1:0] spare_keep = part[PART_SPARE_KEEP];
  wire [2*CALC_W-1:0] spare_adm = part[PART_SPARE_ADM];
  wire [2*CALC_W-1:0] spare_adm_up = part[PART_SPARE_ADM_UP];
  wire [2*CALC_W-1:0] spare_adm_keep = part[PART_SPARE_ADM_KEEP];

  // Accept and flush terms. A returned hold is dropped, a reserved one no
  // longer counts, and a new hold is set only where none is valid.
  wire flush_return = hold_rsv_q && flush_release;
  wire drop_early = acc_owner || flush_release;
  wire release_return = hold_rsv_q && (flush_release || !adm_dec_member);

  // No admission here
  wire [2*CALC_W-1:0] none_credit = flush_return ? stored_up : rsv_ready ? stored_down : stored;
  wire [2*CALC_W-1:0] none_room0 = flush_return ? stored_up : rsv_ready ? stored_down :
      (drop_early || hold_set_xpt) ? stored : stored_keep;
  wire [2*CALC_W-1:0] none_roomn = flush_return ? spare_up : rsv_ready ? spare_down :
      (drop_early || hold_set_xpt) ? spare : spare_keep;

  // Admission reserving here, which may end its own open hold
  wire [2*CALC_W-1:0] rsv_credit = flush_return ? stored_adm_up : stored_adm;
  wire [2*CALC_W-1:0] rsv_room0 = flush_return ? stored_adm_up :
      (drop_early || adm_own || hold_set_xpt) ? stored_adm : stored_adm_keep;
  wire [2*CALC_W-1:0] rsv_roomn = flush_return ? spare_adm_up :
      (drop_early || adm_own || hold_set_xpt) ? spare_adm : spare_adm_keep;

  // Admission ending its own hold without reserving here
  wire [2*CALC_W-1:0] end_credit = release_return ? stored_up : stored;
  wire [2*CALC_W-1:0] end_roomn = release_return ? spare_up : spare;

  // Sums with the credit return, the accept and a new unicast hold
  wire [CALC_W-1:0] sum_none_credit;
  wire [CALC_W-1:0] sum_none_room0;
  wire [CALC_W-1:0] sum_none_roomn;
  wire [CALC_W-1:0] sum_rsv_credit;
  wire [CALC_W-1:0] sum_rsv_room0;
  wire [CALC_W-1:0] sum_rsv_roomn;
  wire [CALC_W-1:0] sum_end_credit;
  wire [CALC_W-1:0] sum_end_roomn;
  wire [CALC_W-1:0] sum_hold_credit;
  wire [CALC_W-1:0] sum_hold_room0;
  wire [CALC_W-1:0] sum_hold_roomn;

  sxb_seq_sum #(
      .WIDTH(CALC_W)
  ) u_none_credit (
      .in_a(none_credit[CALC_W-1:0]),
      .in_b(none_credit[2*CALC_W-1:CALC_W]),
      .in_c(ret_ext),
      .in_d(acc_minus),
      .in_e({CALC_W{1'b0}}),
      .carry_first(1'b1),
      .carry_second(1'b0),
      .carry_third(1'b0),
      .sum(sum_none_credit)
  );

  sxb_seq_sum #(
      .WIDTH(CALC_W)
  ) u_none_room0 (
      .in_a(none_room0[CALC_W-1:0]),
      .in_b(none_room0[2*CALC_W-1:CALC_W]),
      .in_c(ret_ext),
      .in_d(acc_minus),
      .in_e(held_top_minus),
      .carry_first(1'b1),
      .carry_second(held_top_new),
      .carry_third(1'b0),
      .sum(sum_none_room0)
  );

  sxb_seq_sum #(
      .WIDTH(CALC_W)
  ) u_none_roomn (
      .in_a(none_roomn[CALC_W-1:0]),
      .in_b(none_roomn[2*CALC_W-1:CALC_W]),
      .in_c(ret_ext),
      .in_d(acc_minus),
      .in_e(held_all_minus),
      .carry_first(1'b1),
      .carry_second(hold_set_xpt),
      .carry_third(1'b0),
      .sum(sum_none_roomn)
  );

  sxb_seq_sum #(
      .WIDTH(CALC_W)
  ) u_rsv_credit (
      .in_a(rsv_credit[CALC_W-1:0]),
      .in_b(rsv_credit[2*CALC_W-1:CALC_W]),
      .in_c(ret_ext),
      .in_d(acc_minus),
      .in_e({CALC_W{1'b0}}),
      .carry_first(1'b1),
      .carry_second(1'b0),
      .carry_third(1'b0),
      .sum(sum_rsv_credit)
  );

  sxb_seq_sum #(
      .WIDTH(CALC_W)
  ) u_rsv_room0 (
      .in_a(rsv_room0[CALC_W-1:0]),
      .in_b(rsv_room0[2*CALC_W-1:CALC_W]),
      .in_c(ret_ext),
      .in_d(acc_minus),
      .in_e(held_top_minus),
      .carry_first(1'b1),
      .carry_second(held_top_new),
      .carry_third(1'b0),
      .sum(sum_rsv_room0)
  );

  sxb_seq_sum #(
      .WIDTH(CALC_W)
  ) u_rsv_roomn (
      .in_a(rsv_roomn[CALC_W-1:0]),
      .in_b(rsv_roomn[2*CALC_W-1:CALC_W]),
      .in_c(ret_ext),
      .in_d(acc_minus),
      .in_e(held_all_minus),
      .carry_first(1'b1),
      .carry_second(hold_set_xpt),
      .carry_third(1'b0),
      .sum(sum_rsv_roomn)
  );

  // The hold is valid in this case, so no unicast hold is set, and room0
  // equals the credit
  sxb_seq_sum #(
      .WIDTH(CALC_W)
  ) u_end_credit (
      .in_a(end_credit[CALC_W-1:0]),
      .in_b(end_credit[2*CALC_W-1:CALC_W]),
      .in_c(ret_ext),
      .in_d(acc_minus),
      .in_e({CALC_W{1'b0}}),
      .carry_first(1'b1),
      .carry_second(1'b0),
      .carry_third(1'b0),
      .sum(sum_end_credit)
  );

  sxb_seq_sum #(
      .WIDTH(CALC_W)
  ) u_end_roomn (
      .in_a(end_roomn[CALC_W-1:0]),
      .in_b(end_roomn[2*CALC_W-1:CALC_W]),
      .in_c(ret_ext),
      .in_d(acc_minus),
      .in_e({CALC_W{1'b0}}),
      .carry_first(1'b1),
      .carry_second(1'b0),
      .carry_third(1'b0),
      .sum(sum_end_roomn)
  );

  // A new multicast hold needs a free output, so nothing else changes the
  // hold, and the credit equals the case without an admission
  assign sum_hold_credit = sum_none_credit;

  sxb_seq_sum #(
      .WIDTH(CALC_W)
  ) u_hold_room0 (
      .in_a(stored_adm_top[CALC_W-1:0]),
      .in_b(stored_adm_top[2*CALC_W-1:CALC_W]),
      .in_c(ret_ext),
      .in_d(acc_minus),
      .in_e({CALC_W{1'b0}}),
      .carry_first(1'b1),
      .carry_second(1'b0),
      .carry_third(1'b0),
      .sum(sum_hold_room0)
  );

  sxb_seq_sum #(
      .WIDTH(CALC_W)
  ) u_hold_roomn (
      .in_a(spare_adm[CALC_W-1:0]),
      .in_b(spare_adm[2*CALC_W-1:CALC_W]),
      .in_c(ret_ext),
      .in_d(acc_minus),
      .in_e({CALC_W{1'b0}}),
      .carry_first(1'b1),
      .carry_second(1'b0),
      .carry_third(1'b0),
      .sum(sum_hold_roomn)
  );

  // The admission outcome comes last and only picks a finished sum
  reg [CALC_W-1:0] credit_calc;
  reg [CALC_W-1:0] room0_calc;
  reg [CALC_W-1:0] roomn_calc;

  always @(*) begin
    if (adm_reserve) begin
      credit_calc = sum_rsv_credit;
      room0_calc  = sum_rsv_room0;
      roomn_calc  = sum_rsv_roomn;
    end else if (adm_release) begin
      credit_calc = sum_end_credit;
      room0_calc  = sum_end_credit;
      roomn_calc  = sum_end_roomn;
    end else if (adm_hold_new) begin
      credit_calc = sum_hold_credit;
      room0_calc  = sum_hold_room0;
      roomn_calc  = sum_hold_roomn;
    end else begin
      credit_calc = sum_none_credit;
      room0_calc  = sum_none_room0;
      roomn_calc  = sum_none_roomn;
    end
  end

  // The checker reads the full credit_calc, to catch an underflow or overflow,
  // and the hold return that the sums above take apart
  wire unused_credit = &{1'b0, credit_calc[CALC_W-1:CRED_W], hold_return};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_q <= CREDIT_RESET[CRED_W-1:0];
      room0_q  <= CREDIT_RESET[CRED_W-1:0];
      roomn_q  <= ROOMN_RESET[CRED_W-1:0];
    end else begin
      credit_q <= credit_calc[CRED_W-1:0];
      room0_q  <= room0_calc[CALC_W-1] ? {CRED_W{1'b0}} : room0_calc[CRED_W-1:0];
      roomn_q  <= roomn_calc[CALC_W-1] ? {CRED_W{1'b0}} : roomn_calc[CRED_W-1:0];
    end
  end

  // Hold
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid_q <= 1'b0;
      hold_rsv_q <= 1'b0;
      hold_mc_q <= 1'b0;
      hold_top_q <= 1'b0;
      hold_in_q <= {PORT_W{1'b0}};
      hold_class_q <= {CLASS_W{1'b0}};
      hold_len_q <= {LEN_W{1'b0}};
    end else if (hold_drop) begin
      hold_valid_q <= 1'b0;
      hold_rsv_q   <= 1'b0;
    end else if (hold_set_xpt) begin
      hold_valid_q <= 1'b1;
      hold_rsv_q <= 1'b0;
      hold_mc_q <= 1'b0;
      hold_top_q <= (xpt_hold_class == {CLASS_W{1'b0}});
      hold_in_q <= xpt_hold_in;
      hold_class_q <= xpt_hold_class;
      hold_len_q <= xpt_hold_len;
    end else if (adm_hold_new) begin
      hold_valid_q <= 1'b1;
      hold_rsv_q <= 1'b0;
      hold_mc_q <= 1'b1;
      hold_top_q <= !adm_dec_lane;
      hold_in_q <= adm_dec_in;
      hold_class_q <= {{(CLASS_W - 1) {1'b0}}, adm_dec_lane};
      hold_len_q <= adm_dec_len;
    end else if (rsv_take) begin
      hold_rsv_q <= 1'b1;
    end
  end

  // Accepts seen in the running round
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) acc_seen_q <= 1'b0;
    else if (seq_round_end) acc_seen_q <= 1'b0;
    else if (xpt_acc_valid) acc_seen_q <= 1'b1;
  end

  // Class weights and rank, a weight of 0 read as 1
  function [WEIGHT_W-1:0] weight_load;
    input [WEIGHT_W-1:0] weight;
    weight_load = (weight == {WEIGHT_W{1'b0}}) ? {{(WEIGHT_W - 1) {1'b0}}, 1'b1} : weight;
  endfunction

  function [WEIGHT_W-1:0] weight_left;
    input [WEIGHT_W-1:0] weight;
    weight_left = weight_load(weight) - 1'b1;
  endfunction

  function integer next_index;
    input integer class_index;
    next_index = (class_index >= NUM_CLASSES - 1) ? 1 : class_index + 1;
  endfunction

  generate
    if (NUM_CLASSES > 1) begin : g_wrr
      localparam [FAV_W-1:0] FAV_FIRST = 1;
      localparam integer LAST_CLASS_NUM = NUM_CLASSES - 1;
      localparam [FAV_W-1:0] FAV_LAST = LAST_CLASS_NUM[FAV_W-1:0];
      localparam integer CLASS_COUNT_NUM = NUM_CLASSES;
      localparam [CLASS_W:0] CLASS_COUNT = CLASS_COUNT_NUM[CLASS_W:0];

      reg [FAV_W-1:0] fav_q;
      reg [WEIGHT_W-1:0] wcnt_q;

      wire [FAV_W-1:0] acc_class = xpt_acc_class[FAV_W-1:0];
      wire [FAV_W-1:0] next_class = (acc_class == FAV_LAST) ? FAV_FIRST : acc_class + 1'b1;

      // Weight terms of every class are formed from the weights alone, and the
      // accepted class only selects them
      reg [WEIGHT_W-1:0] acc_left;
      reg acc_single;
      reg [WEIGHT_W-1:0] next_load;
      integer weight_index;

      always @(*) begin
        acc_left   = {WEIGHT_W{1'b0}};
        acc_single = 1'b0;
        next_load  = {WEIGHT_W{1'b0}};
        for (weight_index = 0; weight_index < NUM_CLASSES; weight_index = weight_index + 1) begin
          if (acc_class == weight_index[FAV_W-1:0]) begin
            acc_left = weight_left(csr_weight[weight_index*WEIGHT_W+:WEIGHT_W]);
            acc_single = (weight_left(csr_weight[weight_index*WEIGHT_W+:WEIGHT_W]) ==
                          {WEIGHT_W{1'b0}});
            next_load = weight_load(csr_weight[next_index(weight_index)*WEIGHT_W+:WEIGHT_W]);
          end
        end
      end

      wire class_match = (acc_class == fav_q);
      wire [WEIGHT_W-1:0] wcnt_left = class_match ? wcnt_q - 1'b1 : acc_left;
      wire wrr_step = xpt_acc_valid && (xpt_acc_class != {CLASS_W{1'b0}});
      wire wrr_wrap = class_match ? (wcnt_q == {{(WEIGHT_W - 1) {1'b0}}, 1'b1}) : acc_single;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          fav_q  <= FAV_FIRST;
          wcnt_q <= 1;
        end else if (wrr_step) begin
          fav_q  <= wrr_wrap ? next_class : acc_class;
          wcnt_q <= wrr_wrap ? next_load : wcnt_left;
        end
      end

      // Class 0 ranks first, then the others from fav onwards. The rank flops
      // are loaded from the rank of each candidate for the next fav, picked
      // with the same selects as fav itself.
      genvar class_index;
      assign col_rank[CLASS_W-1:0] = {CLASS_W{1'b0}};
      for (class_index = 1; class_index < NUM_CLASSES; class_index = class_index + 1) begin : g_rank
        localparam [CLASS_W:0] CLASS_NUM = class_index;
        localparam [CLASS_W-1:0] RANK_RESET = CLASS_NUM[CLASS_W-1:0];
        wire [CLASS_W:0] acc_class_ext = {{(CLASS_W + 1 - FAV_W) {1'b0}}, acc_class};
        wire [CLASS_W:0] next_class_ext = {{(CLASS_W + 1 - FAV_W) {1'b0}}, next_class};
        wire [CLASS_W:0] rank_acc = (CLASS_NUM >= acc_class_ext) ? CLASS_NUM - acc_class_ext + 1'b1 :
            CLASS_NUM - acc_class_ext + CLASS_COUNT;
        wire [CLASS_W:0] rank_next = (CLASS_NUM >= next_class_ext) ? CLASS_NUM - next_class_ext + 1'b1 :
            CLASS_NUM - next_class_ext + CLASS_COUNT;
        reg [CLASS_W-1:0] rank_q;

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) rank_q <= RANK_RESET;
          else if (wrr_step) rank_q <= wrr_wrap ? rank_next[CLASS_W-1:0] : rank_acc[CLASS_W-1:0];
        end

        assign col_rank[class_index*CLASS_W+:CLASS_W] = rank_q;
        wire unused_rank = &{1'b0, rank_acc[CLASS_W], rank_next[CLASS_W]};
      end
    end else begin : g_single
      assign col_rank = {CLASS_W{1'b0}};
      wire unused_weight = &{1'b0, csr_weight, xpt_acc_class};
    end
  endgenerate

endmodule
