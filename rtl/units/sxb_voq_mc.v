// Multicast side of one input: a packet queue per class, the two admission
// lanes and the reference count of the cell each lane is sending. Lane 0
// serves class 0 and lane 1 the other classes, moving to the next class that
// has a packet only between packets. A cell is freed once the outputs of all
// its reads add up to the fanout the admission gave.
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
    input wire seq_adm_retire,

    // Retirement, the whole packet back to the free list
    output wire retire,
    output wire [$clog2(ING_CELLS)-1:0] retire_first,
    output wire [$clog2(ING_CELLS)-1:0] retire_tail,
    output wire [8:0] retire_cells,
    output wire [2:0] retire_class,

    // Dequeue, sampled in phase 1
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
    input wire hdr_last,
    input wire [$clog2(ING_CELLS)-1:0] hdr_next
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

  integer cls;

  // ------------------------------------------------------------------
  // Packet records at the first cell
  // ------------------------------------------------------------------

  reg [ING_CELL_W-1:0] next_mem[0:ING_CELLS-1];
  reg [ING_CELL_W-1:0] tail_mem[0:ING_CELLS-1];
  reg [LEN_W-1:0] len_mem[0:ING_CELLS-1];
  reg [GROUP_W-1:0] group_mem[0:ING_CELLS-1];

  // Class queues
  reg [ING_CELL_W-1:0] q_head_q[0:CLS_SLOTS-1];
  reg [ING_CELL_W-1:0] q_tail_q[0:CLS_SLOTS-1];
  reg [ING_CNT_W-1:0] q_count_q[0:CLS_SLOTS-1];
  reg [CLS_SLOTS-1:0] q_nonempty;

  always @(*) begin
    for (cls = 0; cls < CLS_SLOTS; cls = cls + 1) begin
      q_nonempty[cls] = (q_count_q[cls] != {ING_CNT_W{1'b0}});
    end
  end

  // ------------------------------------------------------------------
  // Admission candidates
  // ------------------------------------------------------------------

  reg cand1_valid_q;
  reg [CLASS_W-1:0] cand1_class_q;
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
  wire [ING_CELL_W-1:0] cand1_first = q_head_q[cand1_class_q[CLS_IDX_W-1:0]];
  wire req0 = q_nonempty[0] && !adm_block && !adm_lane0;
  wire req1 = (NUM_CLASSES > 1) && cand1_valid_q && !adm_block && !adm_lane1;

  assign adm_req   = {req1, req0};
  assign adm_class = {cand1_class_q, {CLASS_W{1'b0}}};
  assign adm_group = {group_mem[cand1_first], group_mem[cand0_first]};
  assign adm_len   = {len_mem[cand1_first], len_mem[cand0_first]};

  // Packet leaving its class queue
  wire adm_take = (adm_lane0 && q_nonempty[0]) || (adm_lane1 && cand1_valid_q);
  wire [CLASS_W-1:0] adm_take_class = seq_adm_lane ? cand1_class_q : {CLASS_W{1'b0}};
  wire [ING_CELL_W-1:0] adm_first = q_head_q[adm_take_class[CLS_IDX_W-1:0]];

  // The lane 1 candidate is held from its request to its admission
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand1_valid_q <= 1'b0;
      cand1_class_q <= {{(CLASS_W - 1) {1'b0}}, 1'b1};
      last_served_q <= LAST_CLASS;
    end else if (adm_lane1 && cand1_valid_q) begin
      cand1_valid_q <= 1'b0;
      last_served_q <= cand1_class_q;
    end else if (!cand1_valid_q && pick_valid) begin
      cand1_valid_q <= 1'b1;
      cand1_class_q <= pick_class;
    end
  end

  // ------------------------------------------------------------------
  // Queue updates: commit appends, admission pops
  // ------------------------------------------------------------------

  wire [CLS_IDX_W-1:0] commit_class_idx = commit_class[CLS_IDX_W-1:0];
  wire commit_empty = !q_nonempty[commit_class_idx];
  wire commit_after_pop = adm_take && (adm_take_class[CLS_IDX_W-1:0] == commit_class_idx) &&
      (q_count_q[commit_class_idx] == {{(ING_CNT_W - 1) {1'b0}}, 1'b1});

  always @(posedge clk) begin
    if (commit) begin
      tail_mem[commit_first]  <= commit_tail;
      len_mem[commit_first]   <= commit_cells;
      group_mem[commit_first] <= commit_group;
      if (!commit_empty) begin
        next_mem[q_tail_q[commit_class_idx]] <= commit_first;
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
    end else begin
      for (cls = 0; cls < CLS_SLOTS; cls = cls + 1) begin
        if (adm_take && (adm_take_class[CLS_IDX_W-1:0] == cls[CLS_IDX_W-1:0])) begin
          q_head_q[cls] <= next_mem[q_head_q[cls]];
        end
        if (commit && (commit_class_idx == cls[CLS_IDX_W-1:0])) begin
          q_tail_q[cls] <= commit_first;
          if (commit_empty || commit_after_pop) begin
            q_head_q[cls] <= commit_first;
          end
        end
        q_count_q[cls] <= q_count_q[cls]
            + ((commit && (commit_class_idx == cls[CLS_IDX_W-1:0])) ? COUNT_ONE : COUNT_NONE)
            - ((adm_take && (adm_take_class[CLS_IDX_W-1:0] == cls[CLS_IDX_W-1:0])) ? COUNT_ONE : COUNT_NONE);
      end
    end
  end

  // Retirement of a packet with no member
  reg retire_q;
  reg [ING_CELL_W-1:0] retire_first_q;
  reg [ING_CELL_W-1:0] retire_tail_q;
  reg [LEN_W-1:0] retire_cells_q;
  reg [CLASS_W-1:0] retire_class_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retire_q <= 1'b0;
      retire_first_q <= {ING_CELL_W{1'b0}};
      retire_tail_q <= {ING_CELL_W{1'b0}};
      retire_cells_q <= {LEN_W{1'b0}};
      retire_class_q <= {CLASS_W{1'b0}};
    end else begin
      retire_q <= adm_take && seq_adm_retire;
      if (adm_take) begin
        retire_first_q <= adm_first;
        retire_tail_q  <= tail_mem[adm_first];
        retire_cells_q <= len_mem[adm_first];
        retire_class_q <= adm_take_class;
      end
    end
  end

  assign retire = retire_q;
  assign retire_first = retire_first_q;
  assign retire_tail = retire_tail_q;
  assign retire_cells = retire_cells_q;
  assign retire_class = retire_class_q;

  // ------------------------------------------------------------------
  // Lanes: active packet, admitted packets behind it, current cell
  // ------------------------------------------------------------------

  // The scheduler admits the next packet as soon as the last cell of the
  // active one is accepted, while we still read that cell in the next cell
  // time. We keep two admitted packets behind the active one to cover it.
  reg [NUM_LANES-1:0] act_valid_q;
  reg [NUM_LANES-1:0] act_first_q;
  reg [NUM_LANES-1:0] act_done_q;
  reg [ING_CELL_W-1:0] act_cell_q[0:NUM_LANES-1];
  reg [LEN_W-1:0] act_len_q[0:NUM_LANES-1];
  reg [PORT_CNT_W-1:0] act_fanout_q[0:NUM_LANES-1];
  reg [PORT_CNT_W-1:0] act_left_q[0:NUM_LANES-1];
  reg [1:0] wait_count_q[0:NUM_LANES-1];
  reg [ING_CELL_W-1:0] wait_cell_q[0:2*NUM_LANES-1];
  reg [LEN_W-1:0] wait_len_q[0:2*NUM_LANES-1];
  reg [PORT_CNT_W-1:0] wait_fanout_q[0:2*NUM_LANES-1];

  wire deq_lane = (deq_class != {CLASS_W{1'b0}});
  wire [PORT_CNT_W-1:0] deq_left = act_left_q[deq_lane] - deq_cnt;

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
    end else if (deq_take) begin
      hdr_pend_q <= 1'b1;
      hdr_lane_q <= deq_lane;
    end else if (hdr_valid) begin
      hdr_pend_q <= 1'b0;
    end
  end

  wire lane_adv = hdr_valid && hdr_pend_q;
  wire [LEN_W-1:0] adm_len_now = len_mem[adm_first];

  genvar lane;
  generate
    for (lane = 0; lane < NUM_LANES; lane = lane + 1) begin : g_lane
      localparam W0 = 2 * lane;
      localparam W1 = 2 * lane + 1;

      wire admit = adm_take && !seq_adm_retire && (seq_adm_lane == lane);
      wire adv = lane_adv && (hdr_lane_q == lane) && act_done_q[lane];
      wire pkt_end = adv && hdr_last;
      wire take = deq_take && (deq_lane == lane);
      wire act_free = !act_valid_q[lane] || pkt_end;
      wire [1:0] count = wait_count_q[lane];
      wire waiting = (count != 2'd0);
      wire pop = act_free && waiting;
      wire push = admit && !(act_free && !waiting);
      wire [1:0] count_popped = count - {1'b0, pop};

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          act_valid_q[lane] <= 1'b0;
          act_first_q[lane] <= 1'b0;
          act_done_q[lane] <= 1'b0;
          act_cell_q[lane] <= {ING_CELL_W{1'b0}};
          act_len_q[lane] <= {LEN_W{1'b0}};
          act_fanout_q[lane] <= {PORT_CNT_W{1'b0}};
          act_left_q[lane] <= {PORT_CNT_W{1'b0}};
          wait_count_q[lane] <= 2'd0;
        end else begin
          if (take) begin
            act_left_q[lane] <= deq_left;
            act_done_q[lane] <= deq_done;
          end

          // Next cell of the packet, or the next packet after the last cell
          if (adv && !hdr_last) begin
            act_cell_q[lane]  <= hdr_next;
            act_first_q[lane] <= 1'b0;
            act_left_q[lane]  <= act_fanout_q[lane];
            act_done_q[lane]  <= 1'b0;
          end else if (act_free && (waiting || admit)) begin
            act_valid_q[lane] <= 1'b1;
            act_first_q[lane] <= 1'b1;
            act_done_q[lane] <= 1'b0;
            act_cell_q[lane] <= waiting ? wait_cell_q[W0] : adm_first;
            act_len_q[lane] <= waiting ? wait_len_q[W0] : adm_len_now;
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
        if (pop) begin
          wait_cell_q[W0]   <= wait_cell_q[W1];
          wait_len_q[W0]    <= wait_len_q[W1];
          wait_fanout_q[W0] <= wait_fanout_q[W1];
        end
        if (push && (count_popped == 2'd0)) begin
          wait_cell_q[W0]   <= adm_first;
          wait_len_q[W0]    <= adm_len_now;
          wait_fanout_q[W0] <= seq_adm_cnt;
        end
        if (push && (count_popped != 2'd0)) begin
          wait_cell_q[W1]   <= adm_first;
          wait_len_q[W1]    <= adm_len_now;
          wait_fanout_q[W1] <= seq_adm_cnt;
        end
      end
    end
  endgenerate

  wire unused_ok = &{1'b0, commit_class, DATA_W[0], CELL_BEATS[0], ITERATIONS[0], EGR_CELLS[0], MAX_PKT_BYTES[0]};

endmodule
