// Cell links and free list of one input. The links chain the cells of each
// packet and of each VOQ, and the free cells behind the never-used counter.
// Cells leave the free list at its head and returned chains join at its
// tail, so a return never waits for an allocation. Also keeps the cells held
// per class.
module sxb_voq_links #(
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
    input wire ready,
    input wire reinit,
    input wire ecc_broken,

    // Allocation and packet end
    input wire ing_alloc,
    input wire ing_alloc_first,
    input wire [2:0] ing_alloc_class,
    input wire ing_commit,
    input wire ing_abort,
    input wire ing_abort_keep,
    output wire free_valid,
    output wire [$clog2(ING_CELLS)-1:0] free_cell,
    output wire free_next_valid,
    output wire [$clog2(ING_CELLS)-1:0] free_next_cell,
    output wire [$clog2(ING_CELLS)-1:0] chain_head,
    output wire [$clog2(ING_CELLS)-1:0] chain_tail,

    // Link from a queue's old tail to a committed packet
    input wire chain_we,
    input wire [$clog2(ING_CELLS)-1:0] chain_addr,
    input wire [$clog2(ING_CELLS)-1:0] chain_next,

    // Cell read out, and the link behind it
    input wire free_start,
    input wire [$clog2(ING_CELLS)-1:0] free_start_cell,
    input wire [2:0] free_start_class,
    input wire [$clog2(ING_CELLS)-1:0] rd_cell,
    output wire [$clog2(ING_CELLS)-1:0] deq_next,
    output wire deq_link_single,
    output wire deq_link_double,

    // Retired multicast packet
    input wire retire,
    input wire [$clog2(ING_CELLS)-1:0] retire_first,
    input wire [$clog2(ING_CELLS)-1:0] retire_tail,
    input wire [8:0] retire_cells,
    input wire [2:0] retire_class,
    output wire ret_pend,

    // Flushed queue
    input wire splice_valid,
    input wire [$clog2(ING_CELLS)-1:0] splice_head,
    input wire [$clog2(ING_CELLS)-1:0] splice_tail,
    input wire [$clog2(ING_CELLS + 1)-1:0] splice_cells,
    input wire [2:0] splice_class,
    output wire splice_take,

    // Accounting and free-list checks
    output wire [NUM_CLASSES * ($clog2(ING_CELLS + 1))-1:0] class_cells,
    output wire [$clog2(ING_CELLS + 1)-1:0] in_use,
    output wire fl_link_single,
    output wire fl_link_double,
    output wire [$clog2(ING_CELLS)-1:0] fl_head
);

  `include "sxb_consts.vh"
  `include "sxb_defs.vh"

  localparam LINK_CHECK_W = $clog2(ING_CELL_W + $clog2(ING_CELL_W) + 1) + 1;
  localparam LINK_W = ING_CELL_W + LINK_CHECK_W;
  localparam [31:0] CELLS_32 = ING_CELLS;
  localparam [ING_CNT_W-1:0] CELLS_ALL = CELLS_32[ING_CNT_W-1:0];
  localparam [ING_CNT_W-1:0] CELL_ONE = 1;
  localparam [ING_CNT_W-1:0] CELL_NONE = 0;

  integer cls;

  // After an uncorrectable error in a link, header or packet-link word no
  // chain can be trusted, so until the reinitialization we allocate only
  // never-used cells. Returns still go onto the free list, which nothing
  // takes from, so no cell can be handed out twice.
  reg broken_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      broken_q <= 1'b0;
    end else if (reinit) begin
      broken_q <= 1'b0;
    end else if (ecc_broken) begin
      broken_q <= 1'b1;
    end
  end

  // ------------------------------------------------------------------
  // Cell links, SECDED per entry
  // ------------------------------------------------------------------

  // Two write ports: the chain side links a new cell to its packet or a
  // committed packet to its queue, and the free side links a returned chain
  // behind the free-list tail. They never write the same entry.
  reg [LINK_W-1:0] link_mem[0:ING_CELLS-1];
  wire chain_link_we;
  wire [ING_CELL_W-1:0] chain_link_addr;
  wire free_link_we;
  wire [ING_CELL_W-1:0] free_link_addr;

  // Link words are encoded at their sources, which are flops but for the
  // queue side's link, so the late selects of this cycle's return and
  // allocation meet no encoder
  localparam NUM_SOURCES = 6;
  localparam SRC_OFFER = 0;
  localparam SRC_CHAIN_HEAD = 1;
  localparam SRC_CHAIN_SECOND = 2;
  localparam SRC_FREED = 3;
  localparam SRC_SPLICE = 4;
  localparam SRC_RETIRE = 5;

  wire [NUM_SOURCES*ING_CELL_W-1:0] source_cell;
  wire [NUM_SOURCES*LINK_W-1:0] source_word;
  wire [LINK_W-1:0] queue_word;

  genvar src;
  generate
    for (src = 0; src < NUM_SOURCES; src = src + 1) begin : g_source
      sxb_secded_enc #(
          .DATA_W (ING_CELL_W),
          .CHECK_W(LINK_CHECK_W)
      ) u_enc (
          .data (source_cell[src*ING_CELL_W+:ING_CELL_W]),
          .check(source_word[src*LINK_W+ING_CELL_W+:LINK_CHECK_W])
      );

      assign source_word[src*LINK_W+:ING_CELL_W] = source_cell[src*ING_CELL_W+:ING_CELL_W];
    end
  endgenerate

  sxb_secded_enc #(
      .DATA_W (ING_CELL_W),
      .CHECK_W(LINK_CHECK_W)
  ) u_queue_link_enc (
      .data (chain_next),
      .check(queue_word[LINK_W-1:ING_CELL_W])
  );

  assign queue_word[ING_CELL_W-1:0] = chain_next;

  wire [LINK_W-1:0] chain_link_word;
  wire [LINK_W-1:0] free_link_word;

  always @(posedge clk) begin
    if (chain_link_we) begin
      link_mem[chain_link_addr] <= chain_link_word;
    end
    if (free_link_we) begin
      link_mem[free_link_addr] <= free_link_word;
    end
  end

  // Free list read port
  reg [ING_CELL_W-1:0] fl_head_q;
  wire [LINK_W-1:0] fl_link_raw = link_mem[fl_head_q];
  wire [ING_CELL_W-1:0] fl_next;
  wire fl_link_ecc_single;
  wire fl_link_ecc_double;

  sxb_secded_dec #(
      .DATA_W (ING_CELL_W),
      .CHECK_W(LINK_CHECK_W)
  ) u_fl_link_dec (
      .data(fl_link_raw[ING_CELL_W-1:0]),
      .check(fl_link_raw[LINK_W-1:ING_CELL_W]),
      .data_fixed(fl_next),
      .err_single(fl_link_ecc_single),
      .err_double(fl_link_ecc_double)
  );

  // Dequeue read port
  wire [LINK_W-1:0] deq_link_raw = link_mem[rd_cell];

  sxb_secded_dec #(
      .DATA_W (ING_CELL_W),
      .CHECK_W(LINK_CHECK_W)
  ) u_deq_link_dec (
      .data(deq_link_raw[ING_CELL_W-1:0]),
      .check(deq_link_raw[LINK_W-1:ING_CELL_W]),
      .data_fixed(deq_next),
      .err_single(deq_link_single),
      .err_double(deq_link_double)
  );

  // ------------------------------------------------------------------
  // Free list and packet chain
  // ------------------------------------------------------------------

  // Returned chains join the free list at its tail and allocations leave at
  // its head, so a return and an allocation can share a cycle.
  reg [ING_CELL_W-1:0] fl_tail_q;
  reg [ING_CNT_W-1:0] fl_count_q;
  reg [ING_CNT_W-1:0] never_used_q;
  reg [ING_CELL_W-1:0] chain_head_q;
  reg [ING_CELL_W-1:0] chain_tail_q;
  reg [ING_CELL_W-1:0] chain_second_q;
  reg [ING_CNT_W-1:0] chain_cells_q;
  reg [CLASS_W-1:0] chain_class_q;
  reg free_pend_q;
  reg [ING_CELL_W-1:0] free_cell_q;
  reg [CLASS_W-1:0] free_class_q;
  reg ret_pend_q;
  reg [ING_CELL_W-1:0] ret_head_q;
  reg [ING_CELL_W-1:0] ret_tail_q;
  reg [ING_CNT_W-1:0] ret_cells_q;
  reg [CLASS_W-1:0] ret_class_q;

  wire fl_nonempty = (fl_count_q != CELL_NONE);
  wire fl_usable = fl_nonempty && !broken_q;
  wire pend_usable = free_pend_q && !broken_q;
  wire never_used_left = (never_used_q != CELLS_ALL);

  // Two cells are offered to the ingress from flops. It decides on offer 0
  // one cycle before its allocation reaches us, or on offer 1 when its own
  // allocation of the cycle before is still in flight. An offered cell
  // changes only when taken, so the ingress always gets the cell it saw.
  reg offer0_valid_q;
  reg [ING_CELL_W-1:0] offer0_cell_q;
  reg offer1_valid_q;
  reg [ING_CELL_W-1:0] offer1_cell_q;

  assign free_valid = offer0_valid_q;
  assign free_cell = offer0_cell_q;
  assign free_next_valid = offer1_valid_q;
  assign free_next_cell = offer1_cell_q;

  wire alloc_take = ing_alloc && offer0_valid_q;
  wire [ING_CELL_W-1:0] alloc_cell = offer0_cell_q;

  // Offers after this cycle's allocation, before the refill
  wire offer0_kept = alloc_take ? offer1_valid_q : offer0_valid_q;
  wire [ING_CELL_W-1:0] offer0_kept_cell = alloc_take ? offer1_cell_q : offer0_cell_q;
  wire offer1_kept = offer1_valid_q && !alloc_take;

  // An aborted chain whose first cell offer 0 can take gives it there, and
  // the rest of the chain goes to the list. The ingress never allocates in
  // the cycle of its abort, so offer 0 is empty only if it was before. The ingress counts on this for
  // the packet behind the abort. The first cell is ours by the chain
  // registers, not by a link, so this holds after an uncorrectable error too.
  wire abort_return = ing_abort && !ing_abort_keep && (chain_cells_q != CELL_NONE);
  wire head_take = abort_return && !offer0_valid_q;

  // One refill per cycle into the lowest empty offer. A cell just read out
  // goes first, then the free-list head, then a never-used cell.
  wire [ING_CELL_W-1:0] refill_cell = pend_usable ? free_cell_q :
      fl_usable ? fl_head_q : never_used_q[ING_CELL_W-1:0];
  wire refill_take = ready && !offer1_kept && (pend_usable || fl_usable || never_used_left);
  wire refill_first = !offer0_kept && !head_take;
  wire alloc_from_free = refill_take && pend_usable;
  wire alloc_from_list = refill_take && !pend_usable && fl_usable;
  wire alloc_from_new = refill_take && !pend_usable && !fl_usable;

  // Reset and reinitialization offer the first two never-used cells
  localparam [ING_CELL_W-1:0] OFFER0_START = 0;
  localparam [ING_CELL_W-1:0] OFFER1_START = 1;
  localparam [ING_CNT_W-1:0] NEVER_USED_START = 2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer0_valid_q <= 1'b1;
      offer0_cell_q  <= OFFER0_START;
      offer1_valid_q <= 1'b1;
      offer1_cell_q  <= OFFER1_START;
    end else if (reinit) begin
      offer0_valid_q <= 1'b1;
      offer0_cell_q  <= OFFER0_START;
      offer1_valid_q <= 1'b1;
      offer1_cell_q  <= OFFER1_START;
    end else begin
      offer0_valid_q <= offer0_kept || head_take || refill_take;
      offer0_cell_q  <= offer0_kept ? offer0_kept_cell : head_take ? chain_head_q : refill_cell;
      offer1_valid_q <= offer1_kept || (!refill_first && refill_take);
      if (!refill_first && refill_take) begin
        offer1_cell_q <= refill_cell;
      end
    end
  end

  // Chain as it stands after this cycle's allocation
  wire [ING_CELL_W-1:0] chain_head_now = (alloc_take && ing_alloc_first) ? alloc_cell :
      chain_head_q;
  wire [ING_CELL_W-1:0] chain_tail_now = alloc_take ? alloc_cell : chain_tail_q;
  wire [ING_CNT_W-1:0] chain_cells_now = (alloc_take && ing_alloc_first) ? CELL_ONE :
      chain_cells_q + (alloc_take ? CELL_ONE : CELL_NONE);
  wire [CLASS_W-1:0] chain_class_now = (alloc_take && ing_alloc_first) ? ing_alloc_class :
      chain_class_q;

  // Returns to the free list, one per cycle. An abort goes at once because
  // the next packet may allocate in the following cycle, and a freed cell
  // goes before the next one is read out. Flushed queues and retired
  // multicast packets take the cycles left.
  wire [ING_CNT_W-1:0] abort_rest = offer0_valid_q ? chain_cells_q : chain_cells_q - CELL_ONE;
  wire abort_push = offer0_valid_q ? (chain_cells_q != CELL_NONE) : (chain_cells_q > CELL_ONE);
  wire [ING_CELL_W-1:0] abort_head = offer0_valid_q ? chain_head_q : chain_second_q;
  wire free_push = free_pend_q && !alloc_from_free && !abort_return;

  // A flushed queue is taken into a register first and joins the list from
  // there, so the queue-state read of the flush ends at a flop.
  reg splice_pend_q;
  reg [ING_CELL_W-1:0] splice_head_q;
  reg [ING_CELL_W-1:0] splice_tail_q;
  reg [ING_CNT_W-1:0] splice_cells_q;
  reg [CLASS_W-1:0] splice_class_q;

  wire splice_push = splice_pend_q && !abort_return && !free_push;
  wire splice_capture = splice_valid && (!splice_pend_q || splice_push) && !reinit;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      splice_pend_q  <= 1'b0;
      splice_head_q  <= {ING_CELL_W{1'b0}};
      splice_tail_q  <= {ING_CELL_W{1'b0}};
      splice_cells_q <= CELL_NONE;
      splice_class_q <= {CLASS_W{1'b0}};
    end else if (reinit) begin
      splice_pend_q <= 1'b0;
    end else if (splice_capture) begin
      splice_pend_q  <= 1'b1;
      splice_head_q  <= splice_head;
      splice_tail_q  <= splice_tail;
      splice_cells_q <= splice_cells;
      splice_class_q <= splice_class;
    end else if (splice_push) begin
      splice_pend_q <= 1'b0;
    end
  end

  wire [LEN_W+ING_CNT_W-1:0] retire_cells_wide = {{ING_CNT_W{1'b0}}, retire_cells};
  wire ret_serve = ret_pend_q && !abort_return && !free_push && !splice_push;
  wire free_taken = alloc_from_free || free_push;

  reg push_valid;
  reg [ING_CELL_W-1:0] push_head;
  reg [ING_CELL_W-1:0] push_tail;
  reg [ING_CNT_W-1:0] push_cells;

  always @(*) begin
    push_valid = 1'b1;
    push_head  = ret_head_q;
    push_tail  = ret_tail_q;
    push_cells = ret_cells_q;
    if (abort_return) begin
      push_valid = abort_push;
      push_head  = abort_head;
      push_tail  = chain_tail_q;
      push_cells = abort_rest;
    end else if (free_push) begin
      push_head  = free_cell_q;
      push_tail  = free_cell_q;
      push_cells = CELL_ONE;
    end else if (splice_push) begin
      push_head  = splice_head_q;
      push_tail  = splice_tail_q;
      push_cells = splice_cells_q;
    end else if (!ret_serve) begin
      push_valid = 1'b0;
    end
  end

  // The list is empty after this cycle's allocation: a return becomes the
  // whole list and needs no link
  wire fl_drained = !fl_nonempty || (alloc_from_list && (fl_count_q == CELL_ONE));

  assign free_link_we = push_valid && !fl_drained;
  assign free_link_addr = fl_tail_q;
  // Encoded words of the return sources, chosen like the return
  assign source_cell[SRC_OFFER*ING_CELL_W+:ING_CELL_W] = offer0_cell_q;
  assign source_cell[SRC_CHAIN_HEAD*ING_CELL_W+:ING_CELL_W] = chain_head_q;
  assign source_cell[SRC_CHAIN_SECOND*ING_CELL_W+:ING_CELL_W] = chain_second_q;
  assign source_cell[SRC_FREED*ING_CELL_W+:ING_CELL_W] = free_cell_q;
  assign source_cell[SRC_SPLICE*ING_CELL_W+:ING_CELL_W] = splice_head_q;
  assign source_cell[SRC_RETIRE*ING_CELL_W+:ING_CELL_W] = ret_head_q;

  wire [LINK_W-1:0] abort_word = offer0_valid_q ? source_word[SRC_CHAIN_HEAD*LINK_W+:LINK_W] :
      source_word[SRC_CHAIN_SECOND*LINK_W+:LINK_W];

  assign free_link_word = abort_return ? abort_word :
      free_push ? source_word[SRC_FREED*LINK_W+:LINK_W] :
      splice_push ? source_word[SRC_SPLICE*LINK_W+:LINK_W] :
      source_word[SRC_RETIRE*LINK_W+:LINK_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fl_head_q <= {ING_CELL_W{1'b0}};
      fl_tail_q <= {ING_CELL_W{1'b0}};
      fl_count_q <= CELL_NONE;
      never_used_q <= NEVER_USED_START;
    end else if (reinit) begin
      fl_head_q <= {ING_CELL_W{1'b0}};
      fl_tail_q <= {ING_CELL_W{1'b0}};
      fl_count_q <= CELL_NONE;
      never_used_q <= NEVER_USED_START;
    end else begin
      fl_count_q <= fl_count_q - (alloc_from_list ? CELL_ONE : CELL_NONE) +
          (push_valid ? push_cells : CELL_NONE);
      if (push_valid && fl_drained) begin
        fl_head_q <= push_head;
      end else if (alloc_from_list) begin
        fl_head_q <= fl_next;
      end
      if (push_valid) begin
        fl_tail_q <= push_tail;
      end
      if (alloc_from_new) begin
        never_used_q <= never_used_q + CELL_ONE;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain_head_q   <= {ING_CELL_W{1'b0}};
      chain_tail_q   <= {ING_CELL_W{1'b0}};
      chain_second_q <= {ING_CELL_W{1'b0}};
      chain_cells_q  <= CELL_NONE;
      chain_class_q  <= {CLASS_W{1'b0}};
    end else begin
      chain_head_q <= chain_head_now;
      chain_tail_q <= chain_tail_now;
      if (alloc_take && !ing_alloc_first && (chain_cells_q == CELL_ONE)) begin
        chain_second_q <= alloc_cell;
      end
      chain_class_q <= chain_class_now;
      if (ing_commit || ing_abort || reinit) begin
        chain_cells_q <= CELL_NONE;
      end else begin
        chain_cells_q <= chain_cells_now;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ret_pend_q  <= 1'b0;
      ret_head_q  <= {ING_CELL_W{1'b0}};
      ret_tail_q  <= {ING_CELL_W{1'b0}};
      ret_cells_q <= CELL_NONE;
      ret_class_q <= {CLASS_W{1'b0}};
    end else if (reinit) begin
      ret_pend_q <= 1'b0;
    end else if (retire) begin
      ret_pend_q  <= 1'b1;
      ret_head_q  <= retire_first;
      ret_tail_q  <= retire_tail;
      ret_cells_q <= retire_cells_wide[ING_CNT_W-1:0];
      ret_class_q <= retire_class;
    end else if (ret_serve) begin
      ret_pend_q <= 1'b0;
    end
  end

  // Cells read out while the input drains after an error may have been
  // reached through a broken link, so we never put them on the free list.
  // They stay held in their class, and the reinitialization rebuilds the
  // list. FLUSH_CELLS leaves them out, like any cell that was sent.
  wire free_skip = free_start && broken_q;
  reg [ING_CNT_W-1:0] skipped_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skipped_q <= CELL_NONE;
    end else if (reinit) begin
      skipped_q <= CELL_NONE;
    end else if (free_skip) begin
      skipped_q <= skipped_q + CELL_ONE;
    end
  end

  // Cell waiting to be returned after its last read
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_pend_q  <= 1'b0;
      free_cell_q  <= {ING_CELL_W{1'b0}};
      free_class_q <= {CLASS_W{1'b0}};
    end else if (reinit) begin
      free_pend_q <= 1'b0;
    end else if (free_start && !broken_q) begin
      free_pend_q  <= 1'b1;
      free_cell_q  <= free_start_cell;
      free_class_q <= free_start_class;
    end else if (free_taken) begin
      free_pend_q <= 1'b0;
    end
  end

  // ------------------------------------------------------------------
  // Cells held per class
  // ------------------------------------------------------------------

  reg [ING_CNT_W-1:0] class_cells_q[0:NUM_CLASSES-1];

  // Counts after an abort's return and after any other, chosen last,
  // because the abort arrives late. An abort takes its whole chain out,
  // the first cell included when it goes to the offers. A freed cell
  // leaves its class whether it goes to the offers or to the list, except
  // in the cycle of an abort, which takes the list's port.
  wire other_free_push = free_pend_q && !alloc_from_free;
  wire other_splice_push = splice_pend_q && !other_free_push;
  wire other_ret_serve = ret_pend_q && !other_free_push && !other_splice_push;
  reg [ING_CNT_W-1:0] class_after_abort[0:NUM_CLASSES-1];
  reg [ING_CNT_W-1:0] class_after_other[0:NUM_CLASSES-1];

  always @(*) begin
    for (cls = 0; cls < NUM_CLASSES; cls = cls + 1) begin
      class_after_abort[cls] = class_cells_q[cls]
          + ((alloc_take && (ing_alloc_class == cls[CLASS_W-1:0])) ? CELL_ONE : CELL_NONE)
          - ((chain_class_q == cls[CLASS_W-1:0]) ? chain_cells_q : CELL_NONE)
          - ((alloc_from_free && (free_class_q == cls[CLASS_W-1:0])) ? CELL_ONE : CELL_NONE);
      class_after_other[cls] = class_cells_q[cls]
          + ((alloc_take && (ing_alloc_class == cls[CLASS_W-1:0])) ? CELL_ONE : CELL_NONE)
          - ((free_pend_q && (free_class_q == cls[CLASS_W-1:0])) ? CELL_ONE : CELL_NONE)
          - ((other_splice_push && (splice_class_q == cls[CLASS_W-1:0])) ?
             splice_cells_q : CELL_NONE)
          - ((other_ret_serve && (ret_class_q == cls[CLASS_W-1:0])) ? ret_cells_q : CELL_NONE);
    end
  end
  reg [NUM_CLASSES*ING_CNT_W-1:0] class_cells_flat;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (cls = 0; cls < NUM_CLASSES; cls = cls + 1) begin
        class_cells_q[cls] <= CELL_NONE;
      end
    end else if (reinit) begin
      for (cls = 0; cls < NUM_CLASSES; cls = cls + 1) begin
        class_cells_q[cls] <= CELL_NONE;
      end
    end else begin
      for (cls = 0; cls < NUM_CLASSES; cls = cls + 1) begin
        class_cells_q[cls] <= abort_return ? class_after_abort[cls] : class_after_other[cls];
      end
    end
  end

  always @(*) begin
    for (cls = 0; cls < NUM_CLASSES; cls = cls + 1) begin
      class_cells_flat[cls*ING_CNT_W+:ING_CNT_W] = class_cells_q[cls];
    end
  end

  assign class_cells = class_cells_flat;


  // Chain-side link write
  wire alloc_link = alloc_take && !ing_alloc_first;

  assign chain_link_we   = alloc_link || chain_we;
  assign chain_link_addr = alloc_link ? chain_tail_q : chain_addr;
  assign chain_link_word = alloc_link ? source_word[SRC_OFFER*LINK_W+:LINK_W] : queue_word;

  // Free-list check: the link of the last free cell holds no value
  wire fl_link_check = alloc_from_list && (fl_count_q != CELL_ONE);

  assign fl_link_single = fl_link_check && fl_link_ecc_single;
  assign fl_link_double = fl_link_check && fl_link_ecc_double;
  assign fl_head = fl_head_q;

  // At a reinitialization every cell in use is lost: queued, being read,
  // or allocated to the packet arriving. Cells on their way back to the free
  // list and offered cells are not counted.
  wire [ING_CNT_W-1:0] offered = {{(ING_CNT_W - 1) {1'b0}}, offer0_valid_q} +
      {{(ING_CNT_W - 1) {1'b0}}, offer1_valid_q};

  assign in_use = never_used_q - fl_count_q - offered - (free_pend_q ? CELL_ONE : CELL_NONE) -
      (ret_pend_q ? ret_cells_q : CELL_NONE) - (splice_pend_q ? splice_cells_q : CELL_NONE) -
      (abort_return ? chain_cells_q : CELL_NONE) -
      skipped_q;

  assign ret_pend = ret_pend_q;
  assign splice_take = splice_capture;
  assign chain_head = chain_head_now;
  assign chain_tail = chain_tail_now;

  wire unused_ok = &{1'b0, retire_cells_wide[LEN_W+ING_CNT_W-1:ING_CNT_W], RADIX[0], DATA_W[0],
                     CELL_BEATS[0], NUM_CLASSES[0], ITERATIONS[0], EGR_CELLS[0], MAX_PKT_BYTES[0]};

endmodule
