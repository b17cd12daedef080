// Multicast side of one input: a packet queue per class, the two admission
// lanes and the reference count of the cell each lane is sending. Lane 0
// serves class 0 and lane 1 the other classes, moving to the next class that
// has a packet only between packets. A cell is freed once the outputs of all
// its reads add up to the fanout the admission gave. When an output is
// flushed, the tiles report which counts it leaves, and we apply them at the
// second dequeue slot after the strobe, when our lanes have caught up with
// the tiles.
module sxb_voq_mc #(
    parameter PORT_ID = 0,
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

    // Committed packets
    input wire commit,
    input wire [$clog2(ING_CELLS)-1:0] commit_first,
    input wire [$clog2(ING_CELLS)-1:0] commit_tail,
    input wire [8:0] commit_cells,
    input wire [2:0] commit_class,
    input wire [7:0] commit_group,

    // Admission
    input wire adm_block,
    output wire [1:0] adm_req,
    output wire [5:0] adm_class,
    output wire [15:0] adm_group,
    output wire [17:0] adm_len,
    input wire seq_adm_valid,
    input wire [$clog2(RADIX)-1:0] seq_adm_in,
    input wire seq_adm_lane,
    input wire [$clog2(RADIX + 1)-1:0] seq_adm_cnt,
    input wire [8:0] seq_adm_len,
    input wire seq_adm_retire,

    // Chains back to the free list, whole packets or single cells
    input wire retire_ready,
    output wire retire,
    output wire retire_count,
    output wire [$clog2(ING_CELLS)-1:0] retire_first,
    output wire [$clog2(ING_CELLS)-1:0] retire_tail,
    output wire [8:0] retire_cells,
    output wire [2:0] retire_class,

    // Dequeue, sampled in phase 1
    input wire deq_slot,
    input wire deq_take,
    input wire [2:0] deq_class,
    input wire [$clog2(RADIX + 1)-1:0] deq_cnt,
    output wire [$clog2(ING_CELLS)-1:0] deq_cell,
    output wire deq_first,
    output wire [8:0] deq_len,
    output wire deq_done,
    output wire deq_ok,

    // Header of the cell read, and the link behind it
    input wire hdr_valid,
    input wire [$clog2(ING_CELLS)-1:0] hdr_next,
    input wire hdr_next_bad,
    output wire hdr_link_used,

    // Uncorrectable error seen, until the reinitialization
    input wire draining,

    // Flush of an output and reinitialization of this input
    input wire seq_reinit,
    input wire seq_flush_valid,
    input wire [5:0] xpt_row_flush_adj,
    output wire [$clog2(ING_CELLS + 1)-1:0] return_cells,

    // Record and packet-link errors
    output wire [1:0] ecc_corr_cnt,
    output wire [$clog2(ING_CELLS)-1:0] ecc_corr_addr,
    output wire [1:0] ecc_uncorr_cnt,
    output wire [$clog2(ING_CELLS)-1:0] ecc_uncorr_addr
);

  `include "sxb_consts.vh"
  `include "sxb_defs.vh"

  localparam [PORT_W-1:0] PORT_SELF = PORT_ID;
  localparam [31:0] LAST_CLASS_32 = NUM_CLASSES - 1;
  localparam [CLASS_W-1:0] LAST_CLASS = LAST_CLASS_32[CLASS_W-1:0];
  localparam NUM_LANES = 2;
  localparam CLS_IDX_W = (NUM_CLASSES > 1) ? $clog2(NUM_CLASSES) : 1;
  localparam CLS_SLOTS = 1 << CLS_IDX_W;
  localparam [ING_CNT_W-1:0] COUNT_ONE = 1;
  localparam [ING_CNT_W-1:0] COUNT_NONE = 0;
  localparam [LEN_W-1:0] LEN_ONE = 1;
  localparam [LEN_W-1:0] LEN_TWO = 2;

  // Record at the first cell: group, length and tail, one SECDED word
  localparam REC_W = GROUP_W + LEN_W + ING_CELL_W;
  localparam REC_CHECK_W = $clog2(REC_W + $clog2(REC_W) + 1) + 1;
  localparam NEXT_CHECK_W = $clog2(ING_CELL_W + $clog2(ING_CELL_W) + 1) + 1;
  localparam REC_TAIL_LSB = 0;
  localparam REC_LEN_LSB = ING_CELL_W;
  localparam REC_GROUP_LSB = ING_CELL_W + LEN_W;

  integer cls;

  // ------------------------------------------------------------------
  // Packet records at the first cell
  // ------------------------------------------------------------------

  reg [REC_CHECK_W+REC_W-1:0] rec_mem[0:ING_CELLS-1];
  reg [NEXT_CHECK_W+ING_CELL_W-1:0] next_mem[0:ING_CELLS-1];

  // Class queues
  reg [ING_CELL_W-1:0] q_head_q[0:CLS_SLOTS-1];
  reg [ING_CELL_W-1:0] q_tail_q[0:CLS_SLOTS-1];
  reg [ING_CNT_W-1:0] q_count_q[0:CLS_SLOTS-1];
  reg [CLS_SLOTS-1:0] q_nonempty;
  reg [CLS_SLOTS-1:0] q_more;

  always @(*) begin
    for (cls = 0; cls < CLS_SLOTS; cls = cls + 1) begin
      q_nonempty[cls] = (q_count_q[cls] != {ING_CNT_W{1'b0}});
      q_more[cls] = (q_count_q[cls] > COUNT_ONE);
    end
  end

  // Encoders
  wire [REC_W-1:0] commit_rec = {commit_group, commit_cells, commit_tail};
  wire [REC_CHECK_W-1:0] commit_rec_check;
  wire [NEXT_CHECK_W-1:0] commit_next_check;

  sxb_secded_enc #(
      .DATA_W (REC_W),
      .CHECK_W(REC_CHECK_W)
  ) u_rec_enc (
      .data (commit_rec),
      .check(commit_rec_check)
  );

  sxb_secded_enc #(
      .DATA_W (ING_CELL_W),
      .CHECK_W(NEXT_CHECK_W)
  ) u_next_enc (
      .data (commit_first),
      .check(commit_next_check)
  );

  // ------------------------------------------------------------------
  // Admission candidates
  // ------------------------------------------------------------------

  reg cand1_valid_q;
  reg [CLASS_W-1:0] cand1_class_q;
  reg [ING_CELL_W-1:0] cand1_first_q;
  reg [CLASS_W-1:0] last_served_q;

  // Next class after the last one served, in 1 .. NUM_CLASSES-1, that has a packet
  reg pick_valid;
  reg [CLASS_W-1:0] pick_class;
  reg [CLASS_W-1:0] scan_class;
  integer step;
  always @(*) begin
    pick_valid = 1'b0;
    pick_class = {{(CLASS_W - 1) {1'b0}}, 1'b1};
    scan_class = last_served_q;
    for (step = 1; step < NUM_CLASSES; step = step + 1) begin
      scan_class = (scan_class == LAST_CLASS) ? {{(CLASS_W - 1) {1'b0}}, 1'b1} : scan_class + 1'b1;
      if (!pick_valid && q_nonempty[scan_class[CLS_IDX_W-1:0]]) begin
        pick_valid = 1'b1;
        pick_class = scan_class;
      end
    end
  end

  wire adm_mine = seq_adm_valid && (seq_adm_in == PORT_SELF);
  wire adm_lane0 = adm_mine && !seq_adm_lane;
  wire adm_lane1 = adm_mine && seq_adm_lane;

  wire [ING_CELL_W-1:0] cand0_first = q_head_q[0];
  wire [ING_CELL_W-1:0] cand1_first = cand1_first_q;
  wire cand0_valid = q_nonempty[0];
  wire cand1_valid = (NUM_CLASSES > 1) && cand1_valid_q;

  // Records of both candidates
  wire [REC_CHECK_W+REC_W-1:0] cand0_raw = rec_mem[cand0_first];
  wire [REC_CHECK_W+REC_W-1:0] cand1_raw = rec_mem[cand1_first];
  wire [REC_W-1:0] cand0_rec;
  wire [REC_W-1:0] cand1_rec;
  wire cand0_single;
  wire cand0_double;
  wire cand1_single;
  wire cand1_double;

  sxb_secded_dec #(
      .DATA_W (REC_W),
      .CHECK_W(REC_CHECK_W)
  ) u_cand0_dec (
      .data(cand0_raw[REC_W-1:0]),
      .check(cand0_raw[REC_CHECK_W+REC_W-1:REC_W]),
      .data_fixed(cand0_rec),
      .err_single(cand0_single),
      .err_double(cand0_double)
  );

  sxb_secded_dec #(
      .DATA_W (REC_W),
      .CHECK_W(REC_CHECK_W)
  ) u_cand1_dec (
      .data(cand1_raw[REC_W-1:0]),
      .check(cand1_raw[REC_CHECK_W+REC_W-1:REC_W]),
      .data_fixed(cand1_rec),
      .err_single(cand1_single),
      .err_double(cand1_double)
  );

  // An uncorrectable record stops admissions until the input is reinitialized
  reg  ecc_stop_q;
  wire cand0_bad = cand0_valid && cand0_double;
  wire cand1_bad = cand1_valid && cand1_double;

  wire adm_stop = ecc_stop_q || draining;
  wire req0 = cand0_valid && !adm_block && !adm_lane0 && !adm_stop && !cand0_bad;
  wire req1 = cand1_valid && !adm_block && !adm_lane1 && !adm_stop && !cand1_bad;

  assign adm_req   = {req1, req0};
  assign adm_class = {cand1_class_q, {CLASS_W{1'b0}}};
  assign adm_group = {cand1_rec[REC_GROUP_LSB+:GROUP_W], cand0_rec[REC_GROUP_LSB+:GROUP_W]};
  assign adm_len   = {cand1_rec[REC_LEN_LSB+:LEN_W], cand0_rec[REC_LEN_LSB+:LEN_W]};

  // Packet leaving its class queue
  wire adm_take = (adm_lane0 && cand0_valid) || (adm_lane1 && cand1_valid);
  wire [CLASS_W-1:0] adm_take_class = seq_adm_lane ? cand1_class_q : {CLASS_W{1'b0}};
  wire [CLS_IDX_W-1:0] adm_take_idx = adm_take_class[CLS_IDX_W-1:0];
  wire [ING_CELL_W-1:0] adm_first = seq_adm_lane ? cand1_first : cand0_first;
  wire [REC_W-1:0] adm_rec = seq_adm_lane ? cand1_rec : cand0_rec;
  wire adm_rec_single = seq_adm_lane ? cand1_single : cand0_single;
  wire [ING_CELL_W-1:0] adm_tail_now = adm_rec[REC_TAIL_LSB+:ING_CELL_W];
  // A retirement frees the record's length. An admitted packet keeps the
  // length on seq_adm_len, which its outputs reserved, because the record can
  // break between the request and the admission.
  wire [LEN_W-1:0] adm_len_now = adm_rec[REC_LEN_LSB+:LEN_W];

  // The packet link is written only when a later packet joins, so it is
  // checked only when the queue holds one
  wire [NEXT_CHECK_W+ING_CELL_W-1:0] next_raw = next_mem[adm_first];
  wire [ING_CELL_W-1:0] adm_next;
  wire next_single;
  wire next_double;
  wire next_check = adm_take && q_more[adm_take_idx];

  sxb_secded_dec #(
      .DATA_W (ING_CELL_W),
      .CHECK_W(NEXT_CHECK_W)
  ) u_next_dec (
      .data(next_raw[ING_CELL_W-1:0]),
      .check(next_raw[NEXT_CHECK_W+ING_CELL_W-1:ING_CELL_W]),
      .data_fixed(adm_next),
      .err_single(next_single),
      .err_double(next_double)
  );

  // The lane 1 candidate is held from its request to its admission. We keep
  // its first cell in cand1_first_q so that the record read does not wait
  // for the class select. The copy never goes stale, because only lane 1
  // pops the candidate's class and a commit cannot move the head of a class
  // that holds a packet.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand1_valid_q <= 1'b0;
      cand1_class_q <= {{(CLASS_W - 1) {1'b0}}, 1'b1};
      cand1_first_q <= {ING_CELL_W{1'b0}};
      last_served_q <= LAST_CLASS;
    end else if (seq_reinit) begin
      cand1_valid_q <= 1'b0;
      cand1_class_q <= {{(CLASS_W - 1) {1'b0}}, 1'b1};
      last_served_q <= LAST_CLASS;
    end else if (adm_lane1 && cand1_valid_q) begin
      cand1_valid_q <= 1'b0;
      last_served_q <= cand1_class_q;
    end else if (!cand1_valid_q && pick_valid) begin
      cand1_valid_q <= 1'b1;
      cand1_class_q <= pick_class;
      cand1_first_q <= q_head_q[pick_class[CLS_IDX_W-1:0]];
    end
  end

  // ------------------------------------------------------------------
  // Record errors, reported once a word is used
  // ------------------------------------------------------------------

  // The record and the packet link read at an admission are two words, so
  // two corrected errors in one cycle count 2
  wire next_single_now = next_check && next_single;
  wire next_double_now = next_check && next_double;
  wire rec_single_now = adm_take && adm_rec_single;
  wire [1:0] corr_now = {1'b0, rec_single_now} + {1'b0, next_single_now};
  wire [1:0] uncorr_sum = {1'b0, cand0_bad} + {1'b0, cand1_bad} + {1'b0, next_double_now};
  wire [1:0] uncorr_now = ecc_stop_q ? 2'd0 : uncorr_sum;

  reg [1:0] ecc_corr_cnt_q;
  reg [ING_CELL_W-1:0] ecc_corr_addr_q;
  reg [1:0] ecc_uncorr_cnt_q;
  reg [ING_CELL_W-1:0] ecc_uncorr_addr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ecc_stop_q <= 1'b0;
      ecc_corr_cnt_q <= 2'd0;
      ecc_corr_addr_q <= {ING_CELL_W{1'b0}};
      ecc_uncorr_cnt_q <= 2'd0;
      ecc_uncorr_addr_q <= {ING_CELL_W{1'b0}};
    end else begin
      ecc_stop_q <= !seq_reinit && (ecc_stop_q || (uncorr_now != 2'd0));
      ecc_corr_cnt_q <= corr_now;
      ecc_uncorr_cnt_q <= uncorr_now;
      if (corr_now != 2'd0) ecc_corr_addr_q <= adm_first;
      if (cand0_bad) ecc_uncorr_addr_q <= cand0_first;
      else if (cand1_bad) ecc_uncorr_addr_q <= cand1_first;
      else if (next_double_now) ecc_uncorr_addr_q <= adm_first;
    end
  end

  assign ecc_corr_cnt = ecc_corr_cnt_q;
  assign ecc_corr_addr = ecc_corr_addr_q;
  assign ecc_uncorr_cnt = ecc_uncorr_cnt_q;
  assign ecc_uncorr_addr = ecc_uncorr_addr_q;

  // ------------------------------------------------------------------
  // Queue updates: commit appends, admission pops
  // ------------------------------------------------------------------

  wire [CLS_IDX_W-1:0] commit_class_idx = commit_class[CLS_IDX_W-1:0];
  wire commit_empty = !q_nonempty[commit_class_idx];
  wire commit_after_pop = adm_take && (adm_take_idx == commit_class_idx) &&
      (q_count_q[commit_class_idx] == COUNT_ONE);

  always @(posedge clk) begin
    if (commit) begin
      rec_mem[commit_first] <= {commit_rec_check, commit_rec};
      if (!commit_empty) begin
        next_mem[q_tail_q[commit_class_idx]] <= {commit_next_check, commit_first};
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (cls = 0; cls < CLS_SLOTS; cls = cls + 1) begin
        q_head_q[cls]  <= {ING_CELL_W{1'b0}};
        q_tail_q[cls]  <= {ING_CELL_W{1'b0}};
        q_count_q[cls] <= {ING_CNT_W{1'b0}};
      end
    end else if (seq_reinit) begin
      for (cls = 0; cls < CLS_SLOTS; cls = cls + 1) q_count_q[cls] <= {ING_CNT_W{1'b0}};
    end else begin
      for (cls = 0; cls < CLS_SLOTS; cls = cls + 1) begin
        if (adm_take && (adm_take_idx == cls[CLS_IDX_W-1:0])) begin
          q_head_q[cls] <= adm_next;
        end
        if (commit && (commit_class_idx == cls[CLS_IDX_W-1:0])) begin
          q_tail_q[cls] <= commit_first;
          if (commit_empty || commit_after_pop) begin
            q_head_q[cls] <= commit_first;
          end
        end
        q_count_q[cls] <= q_count_q[cls]
            + ((commit && (commit_class_idx == cls[CLS_IDX_W-1:0])) ? COUNT_ONE : COUNT_NONE)
            - ((adm_take && (adm_take_idx == cls[CLS_IDX_W-1:0])) ? COUNT_ONE : COUNT_NONE);
      end
    end
  end

  // ------------------------------------------------------------------
  // Lanes: active packet, admitted packets behind it, current cell
  // ------------------------------------------------------------------

  // The scheduler admits the next packet as soon as the last cell of the
  // active one is accepted, while we still read that cell in the next cell
  // time. We keep two admitted packets behind the active one to cover it.
  reg [NUM_LANES-1:0] act_valid_q;
  reg [NUM_LANES-1:0] act_first_q;
  reg [NUM_LANES-1:0] act_done_q;
  reg [NUM_LANES-1:0] act_drop_q;
  reg [ING_CELL_W-1:0] act_cell_q[0:NUM_LANES-1];
  reg [ING_CELL_W-1:0] act_link_q[0:NUM_LANES-1];
  reg [ING_CELL_W-1:0] act_tail_q[0:NUM_LANES-1];
  reg [CLASS_W-1:0] act_class_q[0:NUM_LANES-1];
  reg [LEN_W-1:0] act_len_q[0:NUM_LANES-1];
  reg [LEN_W-1:0] act_sent_q[0:NUM_LANES-1];
  reg act_last_q[0:NUM_LANES-1];
  reg [PORT_CNT_W-1:0] act_fanout_q[0:NUM_LANES-1];
  reg [PORT_CNT_W-1:0] act_left_q[0:NUM_LANES-1];
  reg [1:0] wait_count_q[0:NUM_LANES-1];
  reg [ING_CELL_W-1:0] wait_cell_q[0:2*NUM_LANES-1];
  reg [ING_CELL_W-1:0] wait_tail_q[0:2*NUM_LANES-1];
  reg [CLASS_W-1:0] wait_class_q[0:2*NUM_LANES-1];
  reg [LEN_W-1:0] wait_len_q[0:2*NUM_LANES-1];
  reg [PORT_CNT_W-1:0] wait_fanout_q[0:2*NUM_LANES-1];

  // Flush counts, held from the strobe to the second dequeue slot after it
  reg [5:0] adj_q;
  reg [1:0] adj_wait_q;
  wire adj_apply = deq_slot && (adj_wait_q == 2'd1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adj_q <= 6'd0;
      adj_wait_q <= 2'd0;
    end else if (seq_reinit) begin
      adj_wait_q <= 2'd0;
    end else if (seq_flush_valid) begin
      adj_q <= xpt_row_flush_adj;
      adj_wait_q <= 2'd2;
    end else if (deq_slot && (adj_wait_q != 2'd0)) begin
      adj_wait_q <= adj_wait_q - 1'b1;
    end
  end

  wire deq_lane = (deq_class != {CLASS_W{1'b0}});
  wire deq_adj_left = adj_apply && adj_q[deq_lane*3+2];
  wire [PORT_CNT_W-1:0] deq_left_now = act_left_q[deq_lane] - {{(PORT_CNT_W - 1) {1'b0}}, deq_adj_left};
  wire [PORT_CNT_W-1:0] deq_left = deq_left_now - deq_cnt;

  assign deq_cell = act_cell_q[deq_lane];
  assign deq_first = act_first_q[deq_lane];
  assign deq_len = act_len_q[deq_lane];
  assign deq_done = (deq_left == {PORT_CNT_W{1'b0}});
  assign deq_ok = act_valid_q[deq_lane];

  // Lane of the cell whose header comes back
  reg hdr_pend_q;
  reg hdr_lane_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdr_pend_q <= 1'b0;
      hdr_lane_q <= 1'b0;
    end else if (seq_reinit) begin
      hdr_pend_q <= 1'b0;
    end else if (deq_take) begin
      hdr_pend_q <= 1'b1;
      hdr_lane_q <= deq_lane;
    end else if (hdr_valid) begin
      hdr_pend_q <= 1'b0;
    end
  end

  wire lane_adv = hdr_valid && hdr_pend_q;

  // The lane counts the cells it has sent against the admitted length and
  // ends the packet from that count, not from the header's LAST flag, which
  // may be broken.
  wire [NUM_LANES-1:0] cell_last;

  assign hdr_link_used = lane_adv && !cell_last[hdr_lane_q] && !draining;

  // As in the unicast queues, a lane follows no link while the input drains
  // and sends its current cell again
  wire link_stop = draining || hdr_next_bad;

  // Chains to free, at most two per lane after a flush
  reg [NUM_LANES-1:0] job_head_q;
  reg [NUM_LANES-1:0] job_second_q;
  reg [NUM_LANES-1:0] job_head_count_q;
  reg [NUM_LANES-1:0] job_second_count_q;
  reg [ING_CELL_W-1:0] job_first_q[0:2*NUM_LANES-1];
  reg [ING_CELL_W-1:0] job_tail_q[0:2*NUM_LANES-1];
  reg [LEN_W-1:0] job_cells_q[0:2*NUM_LANES-1];
  reg [CLASS_W-1:0] job_class_q[0:2*NUM_LANES-1];
  wire [LEN_W-1:0] job_in_cells[0:NUM_LANES-1];

  // Admission retirements go first; a job waits for the free list port
  wire adm_retire = adm_take && seq_adm_retire;
  reg retire_q;
  wire job_lane = !job_head_q[0];
  wire job_any = |job_head_q;
  wire job_go = job_any && retire_ready && !retire_q && !adm_retire && !seq_reinit;
  wire [1:0] job_pop = {job_go && job_lane, job_go && !job_lane};

  genvar lane;
  generate
    for (lane = 0; lane < NUM_LANES; lane = lane + 1) begin : g_lane
      localparam W0 = 2 * lane;
      localparam W1 = 2 * lane + 1;

      wire admit = adm_take && !seq_adm_retire && (seq_adm_lane == lane);
      wire hdr_mine = lane_adv && (hdr_lane_q == lane);
      wire adv = hdr_mine && act_done_q[lane];
      wire take = deq_take && (deq_lane == lane);
      wire [1:0] count = wait_count_q[lane];
      wire waiting = (count != 2'd0);

      // Flush counts of this lane
      wire adj_left = adj_apply && adj_q[lane*3+2];
      wire adj_fan = adj_apply && adj_q[lane*3+1];
      wire adj_next = adj_apply && adj_q[lane*3];
      wire [PORT_CNT_W-1:0] fan_adj = act_fanout_q[lane] - {{(PORT_CNT_W - 1) {1'b0}}, adj_fan};
      wire [PORT_CNT_W-1:0] left_adj = act_left_q[lane] - {{(PORT_CNT_W - 1) {1'b0}}, adj_left};
      wire [PORT_CNT_W-1:0] wait_fan_adj = wait_fanout_q[W0] -
          {{(PORT_CNT_W - 1) {1'b0}}, adj_next};

      // A flush can leave the active packet with no output, or the current
      // cell with no read to come. Either is settled here one cycle later.
      wire dead = act_valid_q[lane] && (act_fanout_q[lane] == {PORT_CNT_W{1'b0}});
      wire drop = act_valid_q[lane] && act_drop_q[lane] && !dead;
      wire settle = dead || drop;
      wire [LEN_W-1:0] dead_cells = act_len_q[lane] - act_sent_q[lane];
      wire drop_step = drop && !cell_last[lane];
      wire [ING_CELL_W-1:0] step_cell = drop_step ? act_link_q[lane] :
          link_stop ? act_cell_q[lane] : hdr_next;

      // Kept in a flop, because the lane's next state waits on it
      assign cell_last[lane] = act_last_q[lane];

      wire pkt_end = (adv && cell_last[lane]) || dead || (drop && cell_last[lane]);
      wire act_free = !act_valid_q[lane] || pkt_end;
      wire pop = act_free && waiting;
      wire push = admit && !(act_free && !waiting);
      wire [1:0] count_popped = count - {1'b0, pop};

      // Job queue of the lane, head in slot 0
      wire job_push = settle;
      wire job_head = job_head_q[lane];
      wire job_second = job_second_q[lane];
      wire job_out = job_pop[lane];

      assign job_in_cells[lane] = !job_push ? {LEN_W{1'b0}} : dead ? dead_cells : LEN_ONE;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          job_head_q[lane] <= 1'b0;
          job_second_q[lane] <= 1'b0;
          job_head_count_q[lane] <= 1'b0;
          job_second_count_q[lane] <= 1'b0;
        end else if (seq_reinit) begin
          job_head_q[lane]   <= 1'b0;
          job_second_q[lane] <= 1'b0;
        end else if (job_out) begin
          job_head_q[lane] <= job_second || job_push;
          job_head_count_q[lane] <= job_second ? job_second_count_q[lane] : dead;
          job_second_q[lane] <= job_second && job_push;
          job_second_count_q[lane] <= dead;
        end else if (job_push && !job_head) begin
          job_head_q[lane] <= 1'b1;
          job_head_count_q[lane] <= dead;
        end else if (job_push) begin
          job_second_q[lane] <= 1'b1;
          job_second_count_q[lane] <= dead;
        end
      end

      wire job_to_head = job_out ? !job_second : !job_head;

      always @(posedge clk) begin
        if (job_out && job_second) begin
          job_first_q[W0] <= job_first_q[W1];
          job_tail_q[W0]  <= job_tail_q[W1];
          job_cells_q[W0] <= job_cells_q[W1];
          job_class_q[W0] <= job_class_q[W1];
        end
        if (job_push && job_to_head) begin
          job_first_q[W0] <= act_cell_q[lane];
          job_tail_q[W0]  <= dead ? act_tail_q[lane] : act_cell_q[lane];
          job_cells_q[W0] <= dead ? dead_cells : LEN_ONE;
          job_class_q[W0] <= act_class_q[lane];
        end
        if (job_push && !job_to_head) begin
          job_first_q[W1] <= act_cell_q[lane];
          job_tail_q[W1]  <= dead ? act_tail_q[lane] : act_cell_q[lane];
          job_cells_q[W1] <= dead ? dead_cells : LEN_ONE;
          job_class_q[W1] <= act_class_q[lane];
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          act_valid_q[lane] <= 1'b0;
          act_first_q[lane] <= 1'b0;
          act_done_q[lane] <= 1'b0;
          act_drop_q[lane] <= 1'b0;
          act_cell_q[lane] <= {ING_CELL_W{1'b0}};
          act_link_q[lane] <= {ING_CELL_W{1'b0}};
          act_tail_q[lane] <= {ING_CELL_W{1'b0}};
          act_class_q[lane] <= {CLASS_W{1'b0}};
          act_len_q[lane] <= {LEN_W{1'b0}};
          act_sent_q[lane] <= {LEN_W{1'b0}};
          act_last_q[lane] <= 1'b0;
          act_fanout_q[lane] <= {PORT_CNT_W{1'b0}};
          act_left_q[lane] <= {PORT_CNT_W{1'b0}};
          wait_count_q[lane] <= 2'd0;
        end else if (seq_reinit) begin
          act_valid_q[lane]  <= 1'b0;
          act_done_q[lane]   <= 1'b0;
          act_drop_q[lane]   <= 1'b0;
          wait_count_q[lane] <= 2'd0;
        end else begin
          if (hdr_mine && !link_stop) begin
            act_link_q[lane] <= hdr_next;
          end

          if (take) begin
            act_left_q[lane] <= deq_left;
            act_done_q[lane] <= deq_done;
          end else if (adj_left) begin
            act_left_q[lane] <= left_adj;
          end
          if (adj_fan) act_fanout_q[lane] <= fan_adj;
          act_drop_q[lane] <= adj_left && !take && (left_adj == {PORT_CNT_W{1'b0}});

          // Next cell of the packet, or the next packet after the last cell
          if ((adv && !cell_last[lane]) || drop_step) begin
            act_cell_q[lane]  <= step_cell;
            act_first_q[lane] <= 1'b0;
            act_sent_q[lane]  <= act_sent_q[lane] + LEN_ONE;
            act_last_q[lane]  <= (dead_cells == LEN_TWO);
            act_left_q[lane]  <= act_fanout_q[lane];
            act_done_q[lane]  <= 1'b0;
          end else if (act_free && (waiting || admit)) begin
            act_valid_q[lane] <= 1'b1;
            act_first_q[lane] <= 1'b1;
            act_done_q[lane] <= 1'b0;
            act_sent_q[lane] <= {LEN_W{1'b0}};
            act_last_q[lane] <= ((waiting ? wait_len_q[W0] : seq_adm_len) == LEN_ONE);
            act_cell_q[lane] <= waiting ? wait_cell_q[W0] : adm_first;
            act_tail_q[lane] <= waiting ? wait_tail_q[W0] : adm_tail_now;
            act_class_q[lane] <= waiting ? wait_class_q[W0] : adm_take_class;
            act_len_q[lane] <= waiting ? wait_len_q[W0] : seq_adm_len;
            act_fanout_q[lane] <= waiting ? wait_fanout_q[W0] : seq_adm_cnt;
            act_left_q[lane] <= waiting ? wait_fanout_q[W0] : seq_adm_cnt;
          end else if (pkt_end) begin
            act_valid_q[lane] <= 1'b0;
            act_done_q[lane]  <= 1'b0;
          end

          wait_count_q[lane] <= count_popped + {1'b0, push};
        end
      end

      // Admitted packets waiting, oldest in W0
      always @(posedge clk) begin
        if (adj_next) wait_fanout_q[W0] <= wait_fan_adj;
        if (pop) begin
          wait_cell_q[W0]   <= wait_cell_q[W1];
          wait_tail_q[W0]   <= wait_tail_q[W1];
          wait_class_q[W0]  <= wait_class_q[W1];
          wait_len_q[W0]    <= wait_len_q[W1];
          wait_fanout_q[W0] <= wait_fanout_q[W1];
        end
        if (push && (count_popped == 2'd0)) begin
          wait_cell_q[W0]   <= adm_first;
          wait_tail_q[W0]   <= adm_tail_now;
          wait_class_q[W0]  <= adm_take_class;
          wait_len_q[W0]    <= seq_adm_len;
          wait_fanout_q[W0] <= seq_adm_cnt;
        end
        if (push && (count_popped != 2'd0)) begin
          wait_cell_q[W1]   <= adm_first;
          wait_tail_q[W1]   <= adm_tail_now;
          wait_class_q[W1]  <= adm_take_class;
          wait_len_q[W1]    <= seq_adm_len;
          wait_fanout_q[W1] <= seq_adm_cnt;
        end
      end
    end
  endgenerate

  // ------------------------------------------------------------------
  // Chains to the free list: admission retirements and flush jobs
  // ------------------------------------------------------------------

  wire [ING_CELL_W-1:0] job_first = job_first_q[2*job_lane];
  reg retire_count_q;
  reg [ING_CELL_W-1:0] retire_first_q;
  reg [ING_CELL_W-1:0] retire_tail_q;
  reg [LEN_W-1:0] retire_cells_q;
  reg [CLASS_W-1:0] retire_class_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retire_q <= 1'b0;
      retire_count_q <= 1'b0;
      retire_first_q <= {ING_CELL_W{1'b0}};
      retire_tail_q <= {ING_CELL_W{1'b0}};
      retire_cells_q <= {LEN_W{1'b0}};
      retire_class_q <= {CLASS_W{1'b0}};
    end else begin
      retire_q <= (adm_retire || job_go) && !seq_reinit;
      if (adm_retire) begin
        retire_count_q <= 1'b1;
        retire_first_q <= adm_first;
        retire_tail_q  <= adm_tail_now;
        retire_cells_q <= adm_len_now;
        retire_class_q <= adm_take_class;
      end else if (job_go) begin
        retire_count_q <= job_head_count_q[job_lane];
        retire_first_q <= job_first;
        retire_tail_q  <= job_tail_q[2*job_lane];
        retire_cells_q <= job_cells_q[2*job_lane];
        retire_class_q <= job_class_q[2*job_lane];
      end
    end
  end

  assign retire = retire_q;
  assign retire_count = retire_q && retire_count_q;
  assign retire_first = retire_first_q;
  assign retire_tail = retire_tail_q;
  assign retire_cells = retire_cells_q;
  assign retire_class = retire_class_q;

  // ------------------------------------------------------------------
  // Cells on their way back to the free list
  // ------------------------------------------------------------------

  // Chains in the job queues and the one handed over in this cycle. A
  // reinitialization leaves them out of its count, as it leaves out the chain
  // the links hold for return.
  reg [ING_CNT_W-1:0] return_cells_q;

  // Packet lengths never exceed ING_CELLS, so they fit the count width
  wire [LEN_W+ING_CNT_W-1:0] return_in = {{ING_CNT_W{1'b0}}, job_in_cells[0]} +
      {{ING_CNT_W{1'b0}}, job_in_cells[1]} +
      (adm_retire ? {{ING_CNT_W{1'b0}}, adm_len_now} : {(LEN_W + ING_CNT_W) {1'b0}});
  wire [LEN_W+ING_CNT_W-1:0] return_out = {
    {ING_CNT_W{1'b0}}, retire_q ? retire_cells_q : {LEN_W{1'b0}}
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      return_cells_q <= {ING_CNT_W{1'b0}};
    end else if (seq_reinit) begin
      return_cells_q <= {ING_CNT_W{1'b0}};
    end else begin
      return_cells_q <= return_cells_q + return_in[ING_CNT_W-1:0] - return_out[ING_CNT_W-1:0];
    end
  end

  assign return_cells = return_cells_q;

  wire unused_ok = &{
    1'b0,
    commit_class,
    adm_rec[REC_GROUP_LSB+:GROUP_W],
    return_in[LEN_W+ING_CNT_W-1:ING_CNT_W],
    return_out[LEN_W+ING_CNT_W-1:ING_CNT_W],
    DATA_W[0],
    CELL_BEATS[0],
    ITERATIONS[0],
    EGR_CELLS[0],
    MAX_PKT_BYTES[0]
  };

endmodule
