// Unicast queue state of one input, one entry per VOQ ({output, class}) on
// each access side. The cells of a VOQ are chained head to tail through the
// cell links, so a flush hands the whole queue to the free list in one
// splice. The delivery side tracks the lengths the tile holds and the packets
// it has not been told of, and sends one row event per commit or slot release.
module sxb_voq_queue #(
    parameter RADIX = 64,
    parameter DATA_W = 128,
    parameter CELL_BEATS = 8,
    parameter NUM_CLASSES = 4,
    parameter ITERATIONS = 4,
    parameter ING_CELLS = 128,
    parameter EGR_CELLS = 256,
    parameter MAX_PKT_BYTES = 9216,
    parameter VOQ_W = 8
) (
    input wire clk,
    input wire rst_n,
    input wire clear,

    // Committed packet
    input wire commit,
    input wire [VOQ_W-1:0] commit_voq,
    input wire [$clog2(ING_CELLS)-1:0] commit_first,
    input wire [$clog2(ING_CELLS)-1:0] commit_tail,
    input wire [8:0] commit_cells,

    // Link from the old tail of the queue to the committed packet
    output wire chain_we,
    output wire [$clog2(ING_CELLS)-1:0] chain_addr,
    output wire [$clog2(ING_CELLS)-1:0] chain_next,

    // Length slot consumed by an accepted first cell
    input wire release_valid,
    input wire [VOQ_W-1:0] release_voq,

    // Dequeue of the matched VOQ, first cells by the accept report
    input wire deq_take,
    input wire [VOQ_W-1:0] deq_voq,
    input wire deq_first,
    output wire [$clog2(ING_CELLS)-1:0] deq_cell,

    // Header of the cell read, and the link behind it
    input wire hdr_valid,
    input wire [VOQ_W-1:0] hdr_voq,
    input wire [$clog2(ING_CELLS)-1:0] hdr_next,
    input wire hdr_next_bad,
    output wire hdr_link_used,

    // Uncorrectable error seen, until the reinitialization
    input wire draining,

    // Flush of one output
    input wire flush_start,
    input wire [$clog2(RADIX)-1:0] flush_port,
    output wire flush_busy,
    output wire splice_valid,
    output wire [$clog2(ING_CELLS)-1:0] splice_head,
    output wire [$clog2(ING_CELLS)-1:0] splice_tail,
    output wire [$clog2(ING_CELLS + 1)-1:0] splice_cells,
    output wire [2:0] splice_class,
    input wire splice_take,

    // Row event
    output wire evt_valid,
    output wire evt_enq,
    output wire evt_len,
    output wire [VOQ_W-1:0] evt_voq,
    output wire [8:0] evt_cells,

    // Packet-link checks
    output wire [1:0] pend_single_cnt,
    output wire [1:0] pend_double_cnt,
    output wire [$clog2(ING_CELLS)-1:0] pend_addr,
    output wire deq_len_single,
    output wire deq_len_double
);

  `include "sxb_consts.vh"
  `include "sxb_defs.vh"

  localparam NUM_VOQ = 1 << VOQ_W;
  localparam CLS_IDX_W = VOQ_W - PORT_W;
  localparam LINK_CHECK_W = $clog2(ING_CELL_W + $clog2(ING_CELL_W) + 1) + 1;
  localparam PLEN_CHECK_W = $clog2(LEN_W + $clog2(LEN_W) + 1) + 1;
  localparam PLEN_W = LEN_W + PLEN_CHECK_W;
  localparam LINK_W = ING_CELL_W + LINK_CHECK_W;
  localparam [1:0] SLOTS_FULL = 2'd2;
  localparam [31:0] LAST_CLASS_32 = NUM_CLASSES - 1;
  localparam [CLS_IDX_W-1:0] LAST_CLASS = LAST_CLASS_32[CLS_IDX_W-1:0];
  localparam [ING_CNT_W-1:0] COUNT_NONE = 0;
  localparam [ING_CNT_W-1:0] COUNT_ONE = 1;

  // ------------------------------------------------------------------
  // Packet links: length of each queued packet at its first cell, and
  // the first cell of the packet behind it
  // ------------------------------------------------------------------

  reg [PLEN_W-1:0] pkt_len_mem[0:ING_CELLS-1];
  reg [LINK_W-1:0] pkt_next_mem[0:ING_CELLS-1];
  wire [PLEN_CHECK_W-1:0] pkt_len_check;

  sxb_secded_enc #(
      .DATA_W (LEN_W),
      .CHECK_W(PLEN_CHECK_W)
  ) u_plen_enc (
      .data (commit_cells),
      .check(pkt_len_check)
  );

  always @(posedge clk) begin
    if (commit) begin
      pkt_len_mem[commit_first] <= {pkt_len_check, commit_cells};
    end
  end

  // ------------------------------------------------------------------
  // Queue operations: one commit or slot release per cycle
  // ------------------------------------------------------------------

  reg commit_q;
  reg [VOQ_W-1:0] commit_voq_q;
  reg [ING_CELL_W-1:0] commit_first_q;
  reg [ING_CELL_W-1:0] commit_tail_q;
  reg [LEN_W-1:0] commit_len_q;
  reg release_q;
  reg [VOQ_W-1:0] release_voq_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_q <= 1'b0;
      commit_voq_q <= {VOQ_W{1'b0}};
      commit_first_q <= {ING_CELL_W{1'b0}};
      commit_tail_q <= {ING_CELL_W{1'b0}};
      commit_len_q <= {LEN_W{1'b0}};
    end else begin
      commit_q <= commit && !clear;
      if (commit) begin
        commit_voq_q   <= commit_voq;
        commit_first_q <= commit_first;
        commit_tail_q  <= commit_tail;
        commit_len_q   <= commit_cells;
      end
    end
  end

  // Undelivered packets per queue, kept with the length slots below
  reg [NUM_VOQ-1:0] pend_valid_q;

  // A release of the committed queue with nothing undelivered is folded into
  // the commit, whose length refills the freed slot at once. Otherwise the
  // registered commit would hold the release back into the snapshot cycle.
  wire op_merge = commit_q && release_q && (release_voq_q == commit_voq_q) &&
      !pend_valid_q[commit_voq_q];
  wire op_release = release_q && !commit_q;
  wire [VOQ_W-1:0] op_voq = commit_q ? commit_voq_q : release_voq_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_q <= 1'b0;
      release_voq_q <= {VOQ_W{1'b0}};
    end else if (clear) begin
      release_q <= 1'b0;
    end else if (release_valid) begin
      release_q <= 1'b1;
      release_voq_q <= release_voq;
    end else if (op_release || op_merge) begin
      release_q <= 1'b0;
    end
  end

  // ------------------------------------------------------------------
  // Enqueue and dequeue sides: cells queued, head and tail cell
  // ------------------------------------------------------------------

  reg [NUM_VOQ*ING_CNT_W-1:0] cells_q;
  reg [NUM_VOQ-1:0] head_set_q;
  reg [ING_CELL_W-1:0] head_mem[0:NUM_VOQ-1];
  reg [ING_CELL_W-1:0] tail_mem[0:NUM_VOQ-1];

  // Flush walk over the classes of one output
  reg flush_busy_q;
  reg [PORT_W-1:0] flush_port_q;
  reg [CLS_IDX_W-1:0] flush_class_q;
  wire [VOQ_W-1:0] flush_voq = {flush_port_q, flush_class_q};
  wire [ING_CNT_W-1:0] flush_cells = cells_q[flush_voq*ING_CNT_W+:ING_CNT_W];
  wire flush_step = flush_busy_q && (splice_take || (flush_cells == COUNT_NONE));

  // Commit: the old tail links to the new packet while it is still queued,
  // and an empty queue takes the packet as its head.
  wire [ING_CNT_W-1:0] commit_before = cells_q[commit_voq_q*ING_CNT_W+:ING_CNT_W];
  wire commit_deq_same = deq_take && (deq_voq == commit_voq_q);
  wire [ING_CNT_W-1:0] commit_left = commit_before - (commit_deq_same ? COUNT_ONE : COUNT_NONE);
  wire [ING_CNT_W+LEN_W-1:0] commit_after_wide = {{LEN_W{1'b0}}, commit_left} +
      {{ING_CNT_W{1'b0}}, commit_len_q};
  wire commit_head = commit_q && (commit_left == COUNT_NONE);
  wire [ING_CNT_W-1:0] deq_before = cells_q[deq_voq*ING_CNT_W+:ING_CNT_W];

  assign chain_we   = commit_q && (commit_before != COUNT_NONE);
  assign chain_addr = tail_mem[commit_voq_q];
  assign chain_next = commit_first_q;

  // The link of a cell leads on only if a cell was queued behind it before
  // it left. Otherwise the queue is empty, or a commit to the empty queue has
  // set the head itself, and the link must not overwrite it. We decide this
  // from the counts, not from the header's LAST flag, which may be broken.
  // A commit in the header cycle sets the head only when the count is zero.
  wire [ING_CNT_W-1:0] hdr_cells = cells_q[hdr_voq*ING_CNT_W+:ING_CNT_W];
  wire hdr_link_read = hdr_valid && (hdr_cells != COUNT_NONE) && !head_set_q[hdr_voq] && !draining;

  // From an uncorrectable error to the reinitialization no link is followed.
  // The head stays on the cell just sent, and the cells still matched are
  // read from it again and leave with ERR.
  wire hdr_take_link = hdr_link_read && !hdr_next_bad;

  assign hdr_link_used = hdr_link_read;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cells_q <= {NUM_VOQ * ING_CNT_W{1'b0}};
      head_set_q <= {NUM_VOQ{1'b0}};
    end else if (clear) begin
      cells_q <= {NUM_VOQ * ING_CNT_W{1'b0}};
      head_set_q <= {NUM_VOQ{1'b0}};
    end else begin
      if (deq_take) begin
        cells_q[deq_voq*ING_CNT_W+:ING_CNT_W] <= deq_before - COUNT_ONE;
        head_set_q[deq_voq] <= 1'b0;
      end
      if (commit_q) begin
        cells_q[commit_voq_q*ING_CNT_W+:ING_CNT_W] <= commit_after_wide[ING_CNT_W-1:0];
      end
      if (commit_head) begin
        head_set_q[commit_voq_q] <= 1'b1;
      end
      if (flush_step) begin
        cells_q[flush_voq*ING_CNT_W+:ING_CNT_W] <= COUNT_NONE;
        head_set_q[flush_voq] <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (commit_q) begin
      tail_mem[commit_voq_q] <= commit_tail_q;
    end
    if (commit_head) begin
      head_mem[commit_voq_q] <= commit_first_q;
    end
    if (hdr_take_link) begin
      head_mem[hdr_voq] <= hdr_next;
    end
  end

  assign deq_cell = head_mem[deq_voq];

  // The dequeue side only checks the length word. The header takes the
  // length from the tile's accept report.
  wire [PLEN_W-1:0] deq_len_raw = pkt_len_mem[deq_cell];
  wire [LEN_W-1:0] deq_len_fixed;
  wire deq_len_ecc_single;
  wire deq_len_ecc_double;

  sxb_secded_dec #(
      .DATA_W (LEN_W),
      .CHECK_W(PLEN_CHECK_W)
  ) u_deq_len_dec (
      .data(deq_len_raw[LEN_W-1:0]),
      .check(deq_len_raw[PLEN_W-1:LEN_W]),
      .data_fixed(deq_len_fixed),
      .err_single(deq_len_ecc_single),
      .err_double(deq_len_ecc_double)
  );

  // ------------------------------------------------------------------
  // Flush: one splice per class of the output, empty queues skipped
  // ------------------------------------------------------------------

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_busy_q  <= 1'b0;
      flush_port_q  <= {PORT_W{1'b0}};
      flush_class_q <= {CLS_IDX_W{1'b0}};
    end else if (clear) begin
      flush_busy_q <= 1'b0;
    end else if (flush_start) begin
      flush_busy_q  <= 1'b1;
      flush_port_q  <= flush_port;
      flush_class_q <= {CLS_IDX_W{1'b0}};
    end else if (flush_step) begin
      flush_busy_q  <= (flush_class_q != LAST_CLASS);
      flush_class_q <= flush_class_q + 1'b1;
    end
  end

  assign flush_busy   = flush_busy_q;
  assign splice_valid = flush_busy_q && (flush_cells != COUNT_NONE);
  assign splice_head  = head_mem[flush_voq];
  assign splice_tail  = tail_mem[flush_voq];
  assign splice_cells = flush_cells;
  assign splice_class = {{(CLASS_W - CLS_IDX_W) {1'b0}}, flush_class_q};

  // ------------------------------------------------------------------
  // Delivery side: length slots held by the tile and undelivered packets
  // ------------------------------------------------------------------

  reg [2*NUM_VOQ-1:0] slots_q;
  reg [ING_CELL_W-1:0] pend_first_mem[0:NUM_VOQ-1];
  reg [ING_CELL_W-1:0] last_first_mem[0:NUM_VOQ-1];

  wire [1:0] op_slots = slots_q[op_voq*2+:2];
  wire op_pend = pend_valid_q[op_voq];
  wire [ING_CELL_W-1:0] op_pend_first = pend_first_mem[op_voq];
  wire [ING_CELL_W-1:0] op_last_first = last_first_mem[op_voq];
  wire [PLEN_W-1:0] op_pend_len_raw = pkt_len_mem[op_pend_first];
  wire [LINK_W-1:0] op_pend_next_raw = pkt_next_mem[op_pend_first];
  wire [LEN_W-1:0] op_pend_len;
  wire [ING_CELL_W-1:0] op_pend_next;
  wire pend_len_single;
  wire pend_len_double;
  wire pend_next_single;
  wire pend_next_double;
  wire [LINK_CHECK_W-1:0] pkt_next_check;

  sxb_secded_dec #(
      .DATA_W (LEN_W),
      .CHECK_W(PLEN_CHECK_W)
  ) u_pend_len_dec (
      .data(op_pend_len_raw[LEN_W-1:0]),
      .check(op_pend_len_raw[PLEN_W-1:LEN_W]),
      .data_fixed(op_pend_len),
      .err_single(pend_len_single),
      .err_double(pend_len_double)
  );

  sxb_secded_dec #(
      .DATA_W (ING_CELL_W),
      .CHECK_W(LINK_CHECK_W)
  ) u_pend_next_dec (
      .data(op_pend_next_raw[ING_CELL_W-1:0]),
      .check(op_pend_next_raw[LINK_W-1:ING_CELL_W]),
      .data_fixed(op_pend_next),
      .err_single(pend_next_single),
      .err_double(pend_next_double)
  );

  sxb_secded_enc #(
      .DATA_W (ING_CELL_W),
      .CHECK_W(LINK_CHECK_W)
  ) u_pnext_enc (
      .data (commit_first_q),
      .check(pkt_next_check)
  );

  // While the input drains, and in the cycle a packet link or length reads
  // back uncorrectable, a freed slot is not refilled, so the tile is never
  // given a length read through a broken word.
  wire pend_next_used = (op_pend_first != op_last_first);
  wire pend_stop = draining || pend_len_double || (pend_next_used && pend_next_double);

  reg [1:0] op_slots_new;
  reg op_pend_new;
  reg op_pend_first_we;
  reg [ING_CELL_W-1:0] op_pend_first_new;
  reg op_next_we;
  reg op_evt_valid;
  reg op_evt_enq;
  reg op_evt_len;
  reg [LEN_W-1:0] op_evt_cells;

  always @(*) begin
    op_slots_new = op_slots;
    op_pend_new = op_pend;
    op_pend_first_we = 1'b0;
    op_pend_first_new = commit_first_q;
    op_next_we = 1'b0;
    op_evt_valid = 1'b0;
    op_evt_enq = 1'b0;
    op_evt_len = 1'b0;
    op_evt_cells = commit_len_q;
    if (commit_q) begin
      // Give the tile the length now if a slot is free and nothing waits
      op_evt_valid = 1'b1;
      op_evt_enq   = 1'b1;
      if (op_pend) begin
        op_next_we = 1'b1;
      end else if (op_merge) begin
        op_evt_len = 1'b1;
      end else if (op_slots != SLOTS_FULL) begin
        op_evt_len   = 1'b1;
        op_slots_new = op_slots + 1'b1;
      end else begin
        op_pend_new = 1'b1;
        op_pend_first_we = 1'b1;
      end
    end else if (op_release) begin
      // Refill the freed slot from the undelivered packets
      op_evt_cells = op_pend_len;
      if (op_pend && !pend_stop) begin
        op_evt_valid = 1'b1;
        op_evt_len   = 1'b1;
        if (op_pend_first == op_last_first) begin
          op_pend_new = 1'b0;
        end else begin
          op_pend_first_we  = 1'b1;
          op_pend_first_new = op_pend_next;
        end
      end else begin
        op_slots_new = op_slots - 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slots_q <= {2 * NUM_VOQ{1'b0}};
      pend_valid_q <= {NUM_VOQ{1'b0}};
    end else if (clear) begin
      slots_q <= {2 * NUM_VOQ{1'b0}};
      pend_valid_q <= {NUM_VOQ{1'b0}};
    end else begin
      slots_q[op_voq*2+:2] <= op_slots_new;
      pend_valid_q[op_voq] <= op_pend_new;
      if (flush_step) begin
        slots_q[flush_voq*2+:2] <= 2'd0;
        pend_valid_q[flush_voq] <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (op_pend_first_we) begin
      pend_first_mem[op_voq] <= op_pend_first_new;
    end
    if (op_next_we) begin
      pkt_next_mem[op_last_first] <= {pkt_next_check, commit_first_q};
    end
    if (commit_q) begin
      last_first_mem[op_voq] <= commit_first_q;
    end
  end

  // Row event
  reg evt_valid_q;
  reg evt_enq_q;
  reg evt_len_q;
  reg [VOQ_W-1:0] evt_voq_q;
  reg [LEN_W-1:0] evt_cells_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_valid_q <= 1'b0;
      evt_enq_q   <= 1'b0;
      evt_len_q   <= 1'b0;
      evt_voq_q   <= {VOQ_W{1'b0}};
      evt_cells_q <= {LEN_W{1'b0}};
    end else begin
      evt_valid_q <= op_evt_valid && !clear;
      evt_enq_q   <= op_evt_enq && !clear;
      evt_len_q   <= op_evt_len && !clear;
      if (op_evt_valid) begin
        evt_voq_q   <= op_voq;
        evt_cells_q <= op_evt_cells;
      end
    end
  end

  assign evt_valid = evt_valid_q;
  assign evt_enq   = evt_enq_q;
  assign evt_len   = evt_len_q;
  assign evt_voq   = evt_voq_q;
  assign evt_cells = evt_cells_q;

  // ------------------------------------------------------------------
  // Packet-link checks
  // ------------------------------------------------------------------

  // The packet link of the newest packet is never written, so it is checked
  // only when a packet follows.
  wire pend_read = op_release && op_pend && !draining;
  wire pend_next_read = pend_read && pend_next_used;
  wire pend_len_fixed = pend_read && pend_len_single;
  wire pend_len_bad = pend_read && pend_len_double;
  wire pend_next_fixed = pend_next_read && pend_next_single;
  wire pend_next_bad = pend_next_read && pend_next_double;
  wire deq_len_read = deq_take && deq_first;

  assign pend_single_cnt = {1'b0, pend_len_fixed} + {1'b0, pend_next_fixed};
  assign pend_double_cnt = {1'b0, pend_len_bad} + {1'b0, pend_next_bad};
  assign pend_addr = op_pend_first;
  assign deq_len_single = deq_len_read && deq_len_ecc_single;
  assign deq_len_double = deq_len_read && deq_len_ecc_double;

  wire unused_ok = &{
    1'b0,
    commit_after_wide[ING_CNT_W+LEN_W-1:ING_CNT_W],
    deq_len_fixed,
    DATA_W[0],
    CELL_BEATS[0],
    ITERATIONS[0],
    EGR_CELLS[0],
    MAX_PKT_BYTES[0]
  };

endmodule
