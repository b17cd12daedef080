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

    // Admission under decision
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
  localparam FAV_W = (NUM_CLASSES > 1) ? $clog2(NUM_CLASSES) : 1;

  reg [CRED_W-1:0] credit_q;
  reg hold_valid_q;
  reg hold_rsv_q;
  reg hold_mc_q;
  reg hold_top_q;
  reg [PORT_W-1:0] hold_in_q;
  reg [CLASS_W-1:0] hold_class_q;
  reg [LEN_W-1:0] hold_len_q;
  reg acc_seen_q;

  wire [CALC_W-1:0] credit_ext = {{(CALC_W - CRED_W) {1'b0}}, credit_q};
  wire [CALC_W-1:0] hold_len_ext = {{(CALC_W - LEN_W) {1'b0}}, hold_len_q};
  wire hold_open = hold_valid_q && !hold_rsv_q;

  // Rooms
  wire [CALC_W-1:0] held_all = hold_open ? hold_len_ext : {CALC_W{1'b0}};
  wire [CALC_W-1:0] held_top = (hold_open && hold_top_q) ? hold_len_ext : {CALC_W{1'b0}};
  wire [CALC_W-1:0] room0_calc = credit_ext - held_top;
  wire [CALC_W-1:0] roomn_calc = credit_ext - held_all - MAX_CELLS;

  assign col_room0 = room0_calc[CALC_W-1] ? {CRED_W{1'b0}} : room0_calc[CRED_W-1:0];
  assign col_roomn = roomn_calc[CALC_W-1] ? {CRED_W{1'b0}} : roomn_calc[CRED_W-1:0];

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

  // Admission fit test
  wire pend = xpt_first_pend && !acc_seen_q;
  wire adm_own = hold_valid_q && hold_mc_q && (hold_in_q == adm_dec_in) &&
      (hold_class_q[0] == adm_dec_lane);
  wire adm_counts_hold = hold_open && !adm_own && (adm_dec_lane || hold_top_q);
  reg [CALC_W-1:0] adm_margin;

  always @(*) begin
    case ({
      adm_dec_lane, pend
    })
      2'b00:   adm_margin = {CALC_W{1'b0}};
      2'b11:   adm_margin = MAX_CELLS + MAX_CELLS;
      default: adm_margin = MAX_CELLS;
    endcase
  end

  wire [CALC_W-1:0] adm_len_ext = {{(CALC_W - LEN_W) {1'b0}}, adm_dec_len};
  wire [CALC_W-1:0] adm_need_base = adm_len_ext + adm_margin;
  wire [CALC_W-1:0] adm_need_held = adm_need_base + hold_len_ext;
  wire adm_fit_base = credit_ext >= adm_need_base;
  wire adm_fit_held = credit_ext >= adm_need_held;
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

  // Hold reservation
  wire [CALC_W-1:0] rsv_need = hold_top_q ? hold_len_ext : hold_len_ext + MAX_CELLS;
  wire rsv_take = seq_rsv_phase && hold_open && (credit_ext >= rsv_need) &&
      !hold_drop && !adm_reserve;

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

  // Credit
  wire [CALC_W-1:0] ret_ext = egr_cred_valid ? {{(CALC_W - CRED_W) {1'b0}}, egr_cred_cnt} : {CALC_W{1'b0}};
  wire [CALC_W-1:0] acc_ext = acc_charge ? {{(CALC_W - LEN_W) {1'b0}}, xpt_acc_len} : {CALC_W{1'b0}};
  wire [CALC_W-1:0] credit_base = credit_ext + ret_ext + walk_ret_q - acc_ext;
  wire [CALC_W-1:0] credit_hold = hold_return ? credit_base + hold_len_ext :
      rsv_take ? credit_base - hold_len_ext : credit_base;

  // The admission decision comes late in the cycle, so it picks between two sums
  wire [CALC_W-1:0] credit_adm = credit_hold - adm_len_ext;
  wire [CALC_W-1:0] credit_calc = adm_reserve ? credit_adm : credit_hold;

  // The checker reads the full credit_calc, to catch an underflow or overflow
  wire unused_credit = &{1'b0, credit_calc[CALC_W-1:CRED_W]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) credit_q <= CREDIT_RESET[CRED_W-1:0];
    else credit_q <= credit_calc[CRED_W-1:0];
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
    end else if (xpt_hold_now && !hold_valid_q) begin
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

  // Class weights and rank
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
      reg [WEIGHT_W-1:0] acc_weight;
      reg [WEIGHT_W-1:0] next_weight;
      integer weight_index;

      always @(*) begin
        acc_weight  = {WEIGHT_W{1'b0}};
        next_weight = {WEIGHT_W{1'b0}};
        for (weight_index = 0; weight_index < NUM_CLASSES; weight_index = weight_index + 1) begin
          if (acc_class == weight_index[FAV_W-1:0])
            acc_weight = csr_weight[weight_index*WEIGHT_W+:WEIGHT_W];
          if (next_class == weight_index[FAV_W-1:0])
            next_weight = csr_weight[weight_index*WEIGHT_W+:WEIGHT_W];
        end
      end

      wire [WEIGHT_W-1:0] acc_load = (acc_weight == {WEIGHT_W{1'b0}}) ? 1 : acc_weight;
      wire [WEIGHT_W-1:0] next_load = (next_weight == {WEIGHT_W{1'b0}}) ? 1 : next_weight;
      wire class_match = (acc_class == fav_q);
      wire [WEIGHT_W-1:0] wcnt_left = class_match ? wcnt_q - 1'b1 : acc_load - 1'b1;
      wire wrr_step = xpt_acc_valid && (xpt_acc_class != {CLASS_W{1'b0}});

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          fav_q  <= FAV_FIRST;
          wcnt_q <= 1;
        end else if (wrr_step) begin
          if (wcnt_left == {WEIGHT_W{1'b0}}) begin
            fav_q  <= next_class;
            wcnt_q <= next_load;
          end else begin
            fav_q  <= acc_class;
            wcnt_q <= wcnt_left;
          end
        end
      end

      // Class 0 ranks first, then the others from fav onwards
      genvar class_index;
      assign col_rank[CLASS_W-1:0] = {CLASS_W{1'b0}};
      for (class_index = 1; class_index < NUM_CLASSES; class_index = class_index + 1) begin : g_rank
        localparam [CLASS_W:0] CLASS_NUM = class_index;
        wire [CLASS_W:0] fav_ext = {{(CLASS_W + 1 - FAV_W) {1'b0}}, fav_q};
        wire [CLASS_W:0] rank_calc = (CLASS_NUM >= fav_ext) ? CLASS_NUM - fav_ext + 1'b1 :
            CLASS_NUM - fav_ext + CLASS_COUNT;
        assign col_rank[class_index*CLASS_W+:CLASS_W] = rank_calc[CLASS_W-1:0];
        wire unused_rank = rank_calc[CLASS_W];
      end
    end else begin : g_single
      assign col_rank = {CLASS_W{1'b0}};
      wire unused_weight = &{1'b0, csr_weight, xpt_acc_class};
    end
  endgenerate

endmodule
