// Bound checker of sxb_voq
module sxb_voq_chk #(
    parameter RADIX = 64,
    parameter DATA_W = 128,
    parameter CELL_BEATS = 8,
    parameter NUM_CLASSES = 4,
    parameter ITERATIONS = 4,
    parameter ING_CELLS = 128,
    parameter EGR_CELLS = 256,
    parameter MAX_PKT_BYTES = 9216,
    parameter VOQ_W = 8,
    parameter NUM_VOQ = 256
) (
    input wire clk,
    input wire rst_n,
    input wire [$clog2(CELL_BEATS)-1:0] seq_phase,
    input wire data_wr,
    input wire data_rd,
    input wire ing_alloc,
    input wire voq_free_valid,
    input wire [$clog2(ING_CELLS+1)-1:0] fl_count,
    input wire [$clog2(ING_CELLS+1)-1:0] never_used,
    input wire [$clog2(CELL_BEATS)-1:0] phase,
    input wire [1:0] offer_valid,
    input wire [2*$clog2(ING_CELLS)-1:0] offer_cell,
    input wire refill_take,
    input wire refill_new,
    input wire [1:0] lane_last_ok,
    input wire head_take,
    input wire ing_abort,
    input wire ing_abort_keep,
    input wire [$clog2(ING_CELLS)-1:0] head_cell,
    input wire [NUM_CLASSES*$clog2(ING_CELLS+1)-1:0] class_cells,
    input wire deq_take,
    input wire deq_slot,
    input wire acc_valid,
    input wire acc_mc,
    input wire [VOQ_W-1:0] acc_voq,
    input wire deq_first,
    input wire [VOQ_W-1:0] deq_voq,
    input wire [2*NUM_VOQ-1:0] slots,
    input wire op_commit,
    input wire op_release,
    input wire [1:0] op_slots,
    input wire [1:0] op_slots_new,
    input wire evt_valid,
    input wire evt_enq,
    input wire evt_len,
    input wire free_start,
    input wire free_pend,
    input wire free_taken,
    input wire ret_capture,
    input wire ret_pend,
    input wire ret_serve,
    input wire xb_valid,
    input wire xb_sop,
    input wire [NUM_VOQ*$clog2(ING_CELLS+1)-1:0] queue_cells,
    input wire reinit,
    input wire reinit_req,
    input wire broken,
    input wire flush_start,
    input wire flush_busy,
    input wire [VOQ_W-1:0] flush_voq,
    input wire op_voq_commit,
    input wire [VOQ_W-1:0] commit_voq,
    input wire release_valid,
    input wire [VOQ_W-1:0] release_voq,
    input wire dq_valid,
    input wire rd_busy,
    input wire alloc_take,
    input wire [$clog2(ING_CELLS)-1:0] alloc_cell,
    input wire alloc_link,
    input wire queue_link,
    input wire link_a_we,
    input wire [$clog2(ING_CELLS)-1:0] link_a_addr,
    input wire [$clog2(ING_CELLS)-1:0] link_a_next,
    input wire link_b_we,
    input wire [$clog2(ING_CELLS)-1:0] link_b_addr,
    input wire [$clog2(ING_CELLS)-1:0] link_b_next,
    input wire push_valid,
    input wire push_walk,
    input wire splice_pend,
    input wire [$clog2(ING_CELLS+1)-1:0] splice_pend_cells,
    input wire [$clog2(ING_CELLS)-1:0] push_head,
    input wire [$clog2(ING_CELLS)-1:0] push_tail,
    input wire [$clog2(ING_CELLS+1)-1:0] push_cells,
    input wire [$clog2(ING_CELLS)-1:0] free_cell,
    input wire [$clog2(ING_CELLS)-1:0] free_start_cell,
    input wire [$clog2(ING_CELLS+1)-1:0] ret_cells,
    input wire [$clog2(ING_CELLS)-1:0] ret_head,
    input wire [$clog2(ING_CELLS)-1:0] ret_tail,
    input wire [$clog2(ING_CELLS)-1:0] mc_retire_first,
    input wire [$clog2(ING_CELLS)-1:0] mc_retire_tail,
    input wire [$clog2(ING_CELLS+1)-1:0] mc_retire_cells,
    input wire uc_commit,
    input wire mc_commit,
    input wire [VOQ_W-1:0] uc_commit_voq,
    input wire [$clog2(ING_CELLS)-1:0] commit_head,
    input wire [8:0] commit_cells,
    input wire commit_q,
    input wire [$clog2(ING_CELLS+1)-1:0] commit_len_q,
    input wire [$clog2(ING_CELLS+1)-1:0] chain_cells,
    input wire abort_return,
    input wire [$clog2(ING_CELLS)-1:0] deq_cell,
    input wire hdr_uc,
    input wire [VOQ_W-1:0] hdr_voq,
    input wire hdr_link_bad,
    input wire mc_take_done,
    input wire splice_take,
    input wire [$clog2(ING_CELLS)-1:0] splice_head,
    input wire [$clog2(ING_CELLS)-1:0] splice_tail,
    input wire [$clog2(ING_CELLS+1)-1:0] splice_cells,
    input wire [$clog2(ING_CELLS+1)-1:0] mc_return_cells,
    input wire flush_valid,
    input wire [$clog2(ING_CELLS+1)-1:0] flush_cells,
    input wire [2:0] commit_class,
    input wire mc_adm_take,
    input wire [2:0] mc_adm_class,
    input wire [$clog2(ING_CELLS)-1:0] mc_adm_first,
    input wire mc_cand1_valid,
    input wire [$clog2(ING_CELLS)-1:0] mc_cand1_first,
    input wire [$clog2(ING_CELLS)-1:0] mc_cand1_head
);

  `include "sxb_defs.vh"

  localparam CLS_W = VOQ_W - $clog2(RADIX);

  // A flush takes one free-list cycle per class. In every window of four
  // cycles at most two aborts and one cell return can be ahead of it.
  localparam FLUSH_BOUND = 4 * NUM_CLASSES + 4;

  function automatic int held_cells(input logic [NUM_CLASSES*ING_CNT_W-1:0] counts);
    int sum;
    sum = 0;
    for (int c = 0; c < NUM_CLASSES; c++) sum += int'(counts[c*ING_CNT_W+:ING_CNT_W]);
    return sum;
  endfunction

  int offered;
  always_comb offered = int'(offer_valid[0]) + int'(offer_valid[1]);

  function automatic int queued_cells(input logic [NUM_VOQ*ING_CNT_W-1:0] counts);
    int sum;
    sum = 0;
    for (int v = 0; v < NUM_VOQ; v++) sum += int'(counts[v*ING_CNT_W+:ING_CNT_W]);
    return sum;
  endfunction

  int beat_count;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) beat_count <= 0;
    else if (xb_valid) beat_count <= xb_sop ? 1 : beat_count + 1;
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Own phase counter
  a_phase :
  assert property (phase == seq_phase)
  else $error("phase %0d, the sequencer's is %0d", phase, seq_phase);

  // Data memory slots
  a_write_even :
  assert property (data_wr |-> !seq_phase[0])
  else $error("data write in an odd phase");
  a_read_odd :
  assert property (data_rd |-> seq_phase[0])
  else $error("data read in an even phase");
  a_one_access :
  assert property (!(data_wr && data_rd))
  else $error("data read and write in one cycle");

  // Free list
  a_conserve :
  assert property (int'(fl_count) + ING_CELLS - int'(never_used) + offered + held_cells(
      class_cells
  ) == ING_CELLS)
  else
    $error(
        "free %0d, never used from %0d, held %0d do not add up to %0d",
        fl_count,
        never_used,
        held_cells(
            class_cells
        ),
        ING_CELLS
    );
  a_never_used_range :
  assert property (int'(never_used) <= ING_CELLS)
  else $error("never-used counter past the buffer");
  a_alloc_free :
  assert property (ing_alloc |-> voq_free_valid)
  else $error("allocation with no free cell");
  a_free_kept :
  assert property (free_start |-> !free_pend || free_taken)
  else $error("freed cell overwritten before its return");
  a_ret_kept :
  assert property (ret_capture |-> !ret_pend || ret_serve)
  else $error("returned chain overwritten before its splice");

  // Class counts never wrap
  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class
    a_class_range :
    assert property (int'(class_cells[c*ING_CNT_W+:ING_CNT_W]) <= ING_CELLS)
    else $error("class %0d holds %0d cells", c, class_cells[c*ING_CNT_W+:ING_CNT_W]);
  end

  // The accept report of a unicast dequeue is the last one before it and
  // names its VOQ, so the buffer keeps the report's first flag and length
  // in one register
  bit acc_seen;
  bit acc_uc_seen;
  logic [VOQ_W-1:0] acc_voq_seen;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_seen <= 1'b0;
      acc_uc_seen <= 1'b0;
      acc_voq_seen <= '0;
    end else if (acc_valid) begin
      acc_seen <= 1'b1;
      acc_uc_seen <= !acc_mc;
      acc_voq_seen <= acc_voq;
    end else if (deq_slot) begin
      acc_seen <= 1'b0;
    end
  end

  a_deq_reported :
  assert property (deq_take |-> acc_seen && acc_uc_seen && acc_voq_seen == deq_voq)
  else $error("unicast dequeue from VOQ %0d without its own accept report", deq_voq);

  // Dequeue of a matched VOQ
  a_deq_queued :
  assert property (deq_take |-> queue_cells[deq_voq*ING_CNT_W+:ING_CNT_W] != '0)
  else $error("cell dequeued from the empty VOQ %0d", deq_voq);

  // Flush and reinitialization come after the drain, one flush at a time,
  // and nothing of the flushed output moves while its queues are spliced
  a_flush_one :
  assert property (flush_start |-> !flush_busy)
  else $error("flush started while one is running");
  a_flush_deq :
  assert property (flush_busy && deq_take |-> deq_voq[VOQ_W-1:CLS_W] != flush_voq[VOQ_W-1:CLS_W])
  else $error("dequeue from output %0d while it is flushed", flush_voq[VOQ_W-1:CLS_W]);
  a_flush_commit :
  assert property (flush_busy && op_voq_commit |->
                   commit_voq[VOQ_W-1:CLS_W] != flush_voq[VOQ_W-1:CLS_W])
  else $error("packet committed to output %0d while it is flushed", flush_voq[VOQ_W-1:CLS_W]);
  a_flush_release :
  assert property (flush_busy && release_valid |->
                   release_voq[VOQ_W-1:CLS_W] != flush_voq[VOQ_W-1:CLS_W])
  else $error("slot release at output %0d while it is flushed", flush_voq[VOQ_W-1:CLS_W]);
  a_reinit_drained :
  assert property (reinit |-> !deq_take && !dq_valid && !rd_busy && !xb_valid)
  else $error("reinitialization with a cell in flight");
  // One request per broken episode
  bit reinit_asked;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n || reinit) reinit_asked <= 1'b0;
    else if (reinit_req) reinit_asked <= 1'b1;
  end
  a_reinit_once :
  assert property (reinit_req |-> !reinit_asked)
  else $error("second reinitialization request before the reinitialization");

  // Drain window, from the request to the reinitialization
  bit draining;
  always_comb draining = reinit_req || reinit_asked;

  a_drain_window :
  assert property (broken == draining)
  else $error("buffer drain flag %0d outside the window from request to reinitialization", broken);
  a_flush_bound :
  assert property (flush_start |-> ##[1:FLUSH_BOUND] !flush_busy)
  else $error("flush longer than %0d cycles", FLUSH_BOUND);

  // Length slots and row events
  a_slots_max :
  assert property ((op_commit || op_release) |-> op_slots_new <= 2'd2)
  else $error("tile given a third length");
  a_release_held :
  assert property (op_release |-> op_slots != 2'd0)
  else $error("slot release with no slot held");
  a_event_flag :
  assert property (evt_valid |-> evt_enq || evt_len)
  else $error("row event with no flag");
  a_event_idle :
  assert property (!evt_valid |-> !evt_enq && !evt_len)
  else $error("row event flag without valid");

  // Cell ownership, from the link writes the buffer makes. A cell is taken
  // only while it is free, and every chain given back is walked here from
  // its head, through cells in use, to its tail. Each unicast VOQ keeps its
  // cells in order, from the chain of every packet committed to it.
  bit cell_free[ING_CELLS];
  int link_shadow[ING_CELLS];
  int shadow_free;
  int cell_owner[ING_CELLS];
  int voq_order[NUM_VOQ][$];
  int voq_head[NUM_VOQ];
  int voq_tail[NUM_VOQ];
  int voq_size[NUM_VOQ];
  int held_head[NUM_VOQ];
  bit head_by_commit[NUM_VOQ];
  int last_read[NUM_VOQ];
  int pkt_cells[NUM_VOQ][$];
  int pkt_sent[NUM_VOQ];
  bit return_clash;
  int return_clash_cell;
  bit commit_clash;
  int commit_clash_cell;
  int reading;
  int mc_held;
  int drain_held;
  bit cell_first[ING_CELLS];
  int mc_order[NUM_CLASSES][$];
  int mc_head[NUM_CLASSES];

  function automatic void give_back(input int head, input int tail, input int cells,
                                    input string what);
    int index;
    index = head;
    for (int n = 0; n < cells; n++) begin
      if (cell_free[index]) begin
        return_clash = 1'b1;
        return_clash_cell = index;
      end
      cell_free[index] = 1'b1;
      shadow_free++;
      if (n == cells - 1) begin
        if (index != tail)
          $error("%s: %0d cells from %0d end at %0d, not %0d", what, cells, head, index, tail);
      end else begin
        index = link_shadow[index];
      end
    end
  endfunction

  function automatic void queue_update(input int voq);
    voq_size[voq] = voq_order[voq].size();
    voq_head[voq] = (voq_size[voq] != 0) ? voq_order[voq][0] : -1;
    voq_tail[voq] = (voq_size[voq] != 0) ? voq_order[voq][$] : -1;
  endfunction

  // The packet's chain, from its head through the links as written by now
  function automatic void queue_commit(input int voq, input int head, input int cells);
    int index;
    index = head;
    for (int n = 0; n < cells; n++) begin
      cell_first[index] = (n == 0);
      if (cell_free[index] || cell_owner[index] >= 0) begin
        commit_clash = 1'b1;
        commit_clash_cell = index;
      end
      cell_owner[index] = voq;
      voq_order[voq].push_back(index);
      if (n != cells - 1) index = link_shadow[index];
    end
    queue_update(voq);
  endfunction

  function automatic void queue_clear(input int voq);
    for (int n = 0; n < voq_order[voq].size(); n++) cell_owner[voq_order[voq][n]] = -1;
    voq_order[voq].delete();
    queue_update(voq);
    held_head[voq] = -1;
    head_by_commit[voq] = 1'b0;
    pkt_cells[voq].delete();
    pkt_sent[voq] = 0;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    return_clash = 1'b0;
    commit_clash = 1'b0;
    if (!rst_n || reinit) begin
      foreach (cell_free[c]) cell_free[c] = 1'b1;
      foreach (cell_owner[c]) cell_owner[c] = -1;
      for (int v = 0; v < NUM_VOQ; v++) queue_clear(v);
      for (int c = 0; c < NUM_CLASSES; c++) begin
        mc_order[c].delete();
        mc_head[c] = -1;
      end
      shadow_free = ING_CELLS;
      reading = 0;
      mc_held = 0;
      drain_held = 0;
    end else begin
      if (alloc_take) begin
        cell_free[alloc_cell] = 1'b0;
        shadow_free--;
      end
      if (free_start && !broken) begin
        if (cell_free[free_start_cell]) begin
          return_clash = 1'b1;
          return_clash_cell = free_start_cell;
        end
        cell_free[free_start_cell] = 1'b1;
        shadow_free++;
      end
      if (ret_capture && !broken)
        give_back(mc_retire_first, mc_retire_tail, mc_retire_cells, "multicast retirement");
      if (push_walk && !broken) give_back(push_head, push_tail, push_cells, "chain return");
      if (splice_take && !broken) give_back(splice_head, splice_tail, splice_cells, "flush");
      // The first cell of an aborted chain can go straight to the offers
      if (head_take) begin
        if (cell_free[head_cell]) begin
          return_clash = 1'b1;
          return_clash_cell = head_cell;
        end
        cell_free[head_cell] = 1'b1;
        shadow_free++;
      end

      // Cells between dequeue and release, and multicast cells not yet back
      reading += int'(deq_take) + int'(mc_take_done) - int'(free_start);

      // A cell read out in the drain window stays out of the free list
      // until the reinitialization, once per read, because the queue or lane
      // can read the same cell again
      if (free_start && draining) drain_held++;
      if (mc_commit) mc_held += int'(commit_cells);
      if (mc_take_done) mc_held--;
      if (ret_capture) mc_held -= int'(mc_retire_cells);

      // Unicast order: a dequeue takes the head, a flush the whole queue.
      // In the drain the shadow still pops one cell per read, so its size
      // follows the queue's count while the head is held.
      if (deq_take) begin
        last_read[deq_voq] = int'(deq_cell);
        head_by_commit[deq_voq] = 1'b0;
        pkt_sent[deq_voq]++;
        if (pkt_cells[deq_voq].size() != 0 && pkt_sent[deq_voq] == pkt_cells[deq_voq][0]) begin
          void'(pkt_cells[deq_voq].pop_front());
          pkt_sent[deq_voq] = 0;
        end
      end
      if (deq_take && voq_size[deq_voq] != 0) begin
        cell_owner[voq_order[deq_voq][0]] = -1;
        void'(voq_order[deq_voq].pop_front());
        queue_update(deq_voq);
      end
      if (splice_take) queue_clear(flush_voq);

      // A link not followed holds the head on the cell just read, unless
      // the queue is empty or a commit to the empty queue has set the head
      if (hdr_uc && (draining || hdr_link_bad) && voq_size[hdr_voq] != 0 &&
          !head_by_commit[hdr_voq])
        held_head[hdr_voq] = last_read[hdr_voq];

      // Multicast packets leave their class queue in commit order
      if (mc_adm_take && mc_order[mc_adm_class].size() != 0)
        void'(mc_order[mc_adm_class].pop_front());
      if (mc_commit) mc_order[commit_class].push_back(int'(commit_head));
      for (int c = 0; c < NUM_CLASSES; c++)
      mc_head[c] = (mc_order[c].size() != 0) ? mc_order[c][0] : -1;
    end
    if (link_a_we) link_shadow[link_a_addr] = link_a_next;
    if (link_b_we) link_shadow[link_b_addr] = link_b_next;
    if (rst_n && !reinit && uc_commit) begin
      if (voq_size[uc_commit_voq] == 0) begin
        held_head[uc_commit_voq] = -1;
        head_by_commit[uc_commit_voq] = 1'b1;
      end
      pkt_cells[uc_commit_voq].push_back(int'(commit_cells));
      queue_commit(uc_commit_voq, commit_head, commit_cells);
    end
  end

  // Exclusive ownership: a cell is allocated only while it is free and in
  // no queue, joins one queue at a time, and is given back only once
  bit alloc_cell_free;
  int alloc_cell_owner;
  always_comb begin
    alloc_cell_free  = cell_free[alloc_cell];
    alloc_cell_owner = cell_owner[alloc_cell];
  end

  a_alloc_owned :
  assert property (alloc_take |-> alloc_cell_free && alloc_cell_owner < 0)
  else $error("cell %0d allocated while in use (VOQ %0d)", alloc_cell, alloc_cell_owner);
  a_drain_alloc_new :
  assert property (refill_take && broken |-> refill_new)
  else $error("cell offered from the free list after an uncorrectable error");

  // Offered cells are free, owned by no queue and distinct
  bit offer0_free;
  bit offer1_free;
  always_comb begin
    offer0_free = cell_free[offer_cell[0+:ING_CELL_W]] && cell_owner[offer_cell[0+:ING_CELL_W]] < 0;
    offer1_free = cell_free[offer_cell[ING_CELL_W+:ING_CELL_W]] &&
        cell_owner[offer_cell[ING_CELL_W+:ING_CELL_W]] < 0;
  end

  a_offer_free :
  assert property ((!offer_valid[0] || offer0_free) && (!offer_valid[1] || offer1_free))
  else $error("an offered cell is in use");
  a_offer_distinct :
  assert property (&offer_valid |-> offer_cell[0+:ING_CELL_W] != offer_cell[ING_CELL_W+:ING_CELL_W])
  else $error("both offers hold cell %0d", offer_cell[0+:ING_CELL_W]);
  a_lane_last :
  assert property (&lane_last_ok)
  else $error("a multicast lane's last-cell flag disagrees with its counts");
  a_offer_order :
  assert property (offer_valid[1] |-> offer_valid[0])
  else $error("second offer without a first");
  a_commit_owned :
  assert property (!commit_clash)
  else $error("cell %0d committed while free or already queued", commit_clash_cell);
  a_return_once :
  assert property (!return_clash)
  else $error("cell %0d given back while free", return_clash_cell);

  // Order within a VOQ, and a flush takes exactly its cells. A held head
  // is read again for every cell time matched in the drain.
  int deq_expected;
  always_comb deq_expected = (held_head[deq_voq] >= 0) ? held_head[deq_voq] : voq_head[deq_voq];

  a_deq_head :
  assert property (deq_take |-> voq_size[deq_voq] != 0 && int'(deq_cell) == deq_expected)
  else $error("VOQ %0d gave cell %0d, its head is %0d", deq_voq, deq_cell, $sampled(deq_expected));

  // Packet boundaries by the committed lengths, which hold in the drain
  // too, and by the first cell of each chain outside it
  bit deq_count_first;
  always_comb deq_count_first = (pkt_sent[deq_voq] == 0);

  a_deq_boundary :
  assert property (deq_take |-> deq_first == deq_count_first)
  else
    $error(
        "VOQ %0d dequeued with first %0d after %0d cells of its packet",
        deq_voq,
        deq_first,
        $sampled(
            pkt_sent[deq_voq]
        )
    );
  bit deq_cell_first;
  always_comb deq_cell_first = cell_first[deq_cell];

  a_deq_first_cell :
  assert property (deq_take && !broken |-> deq_first == deq_cell_first)
  else
    $error(
        "cell %0d dequeued with first %0d, its packet says %0d", deq_cell, deq_first, deq_cell_first
    );
  a_mc_order :
  assert property (mc_adm_take && !broken |-> mc_adm_first == mc_head[mc_adm_class])
  else
    $error(
        "class %0d admitted the packet at %0d, the oldest is at %0d",
        mc_adm_class,
        mc_adm_first,
        $sampled(
            mc_head[mc_adm_class]
        )
    );
  a_mc_cand1_first :
  assert property (mc_cand1_valid |-> mc_cand1_first == mc_cand1_head)
  else
    $error(
        "lane 1 candidate holds cell %0d, the head of its class is %0d",
        mc_cand1_first,
        mc_cand1_head
    );
  a_flush_chain :
  assert property (splice_take && !broken |->
                   int'(splice_cells) == voq_size[flush_voq] && splice_head == voq_head[flush_voq] &&
                   splice_tail == voq_tail[flush_voq])
  else
    $error(
        "flush of VOQ %0d spliced %0d cells %0d to %0d, it holds %0d cells %0d to %0d",
        flush_voq,
        splice_cells,
        splice_head,
        splice_tail,
        $sampled(
            voq_size[flush_voq]
        ),
        $sampled(
            voq_head[flush_voq]
        ),
        $sampled(
            voq_tail[flush_voq]
        )
    );

  // Free-list conservation by parts: free cells and cells on their way to
  // the free list, cells queued or being read, cells held by the drain and
  // the arriving packet add up to the buffer in every cycle, flushes and
  // reinitializations included
  int free_part;
  int queued_part;
  always_comb begin
    free_part = int'(fl_count) + ING_CELLS - int'(never_used) + offered + int'(free_pend) +
        (ret_pend ? int'(ret_cells) : 0) + (splice_pend ? int'(splice_pend_cells) : 0);
    queued_part = queued_cells(queue_cells) + (commit_q ? int'(commit_len_q) : 0) + reading +
        mc_held;
  end

  a_conserve_parts :
  assert property (free_part + queued_part + drain_held + int'(chain_cells) == ING_CELLS)
  else
    $error(
        "free %0d, queued %0d, drain-held %0d and arriving %0d cells do not add up to %0d",
        free_part,
        queued_part,
        drain_held,
        chain_cells,
        ING_CELLS
    );

  // A reinitialization reports every cell in use once: queued, held by
  // multicast, or arriving, but not a chain already on its way back
  int reinit_expected;
  always_comb
    reinit_expected = queued_part - int'(mc_return_cells) + (abort_return ? 0 : int'(chain_cells));

  // The count goes out two cycles after the reinitialization, less the
  // cells of a packet the ingress dropped in its cycle (a late abort)
  int reinit_count_q;
  int reinit_report;
  always @(posedge clk) begin
    if (reinit) reinit_count_q <= reinit_expected;
  end
  always_comb
    reinit_report = reinit_count_q - ((ing_abort && !ing_abort_keep) ? int'(commit_cells) : 0);

  a_reinit_count :
  assert property (reinit |=> ##1 flush_valid == ($past(
      reinit_report
  ) != 0) && (!flush_valid || int'(flush_cells) == $past(
      reinit_report
  )))
  else
    $error(
        "reinitialization reported %0d cells, %0d were in use", flush_cells, $past(reinit_report)
    );
  a_reinit_no_splice :
  assert property (reinit |=> !splice_take)
  else $error("flush splice in the cycle the reinitialization count is made");
  a_reinit_empty :
  assert property (reinit |=> fl_count == '0 && int'(never_used) == offered && queued_part == 0 &&
                   chain_cells == '0)
  else $error("buffer not empty after a reinitialization");

  a_chain_port :
  assert property (!(alloc_link && queue_link))
  else $error("a new cell and a queue tail linked in one cycle");
  a_two_links :
  assert property (link_a_we && link_b_we |-> link_a_addr != link_b_addr)
  else $error("both link ports write cell %0d", link_a_addr);

  // Cells the checker sees free against the free list, the never-used
  // cells and the returns still waiting
  a_shadow_free :
  assert property (!broken && !$past(
      broken
  ) |-> shadow_free == int'(fl_count) + ING_CELLS - int'(never_used) + offered + int'(free_pend) +
      (ret_pend ? int'(ret_cells) : 0) + (splice_pend ? int'(splice_pend_cells) : 0))
  else
    $error(
        "%0d cells free by ownership, the buffer counts %0d",
        shadow_free,
        int'(fl_count) + ING_CELLS - int'(never_used) + offered + int'(free_pend) +
            (ret_pend ? int'(ret_cells) : 0) + (splice_pend ? int'(splice_pend_cells) : 0)
    );

  // Crossbar beats: a cell is CELL_BEATS beats in a row
  a_cell_beats :
  assert property (xb_valid && !xb_sop |-> beat_count >= 1 && beat_count < CELL_BEATS)
  else $error("beat outside a cell");
  a_cell_whole :
  assert property (xb_sop |=> xb_valid [* CELL_BEATS - 1])
  else $error("cell shorter than %0d beats", CELL_BEATS);

endmodule

bind sxb_voq sxb_voq_chk #(
    .RADIX(RADIX),
    .DATA_W(DATA_W),
    .CELL_BEATS(CELL_BEATS),
    .NUM_CLASSES(NUM_CLASSES),
    .ITERATIONS(ITERATIONS),
    .ING_CELLS(ING_CELLS),
    .EGR_CELLS(EGR_CELLS),
    .MAX_PKT_BYTES(MAX_PKT_BYTES),
    .VOQ_W(VOQ_W),
    .NUM_VOQ(1 << VOQ_W)
) u_voq_chk (
    .clk(clk),
    .rst_n(rst_n),
    .seq_phase(seq_phase),
    .data_wr(u_read.wr_en_q),
    .data_rd(rd_now),
    .ing_alloc(ing_alloc),
    .voq_free_valid(voq_free_valid),
    .fl_count(u_links.fl_count_q),
    .never_used(u_links.never_used_q),
    .phase(phase_q),
    .offer_valid({u_links.offer1_valid_q, u_links.offer0_valid_q}),
    .offer_cell({u_links.offer1_cell_q, u_links.offer0_cell_q}),
    .refill_take(u_links.refill_take),
    .refill_new(u_links.alloc_from_new),
    .head_take(u_links.head_take),
    .ing_abort(ing_abort),
    .ing_abort_keep(ing_abort_keep),
    .head_cell(u_links.chain_head_q),
    .lane_last_ok({
      u_mc.act_last_q[1] == (u_mc.act_len_q[1] - u_mc.act_sent_q[1] == 1),
      u_mc.act_last_q[0] == (u_mc.act_len_q[0] - u_mc.act_sent_q[0] == 1)
    }),
    .class_cells(voq_class_cells),
    .deq_take(deq_take),
    .deq_slot(deq_slot),
    .acc_valid(xpt_row_acc_valid),
    .acc_mc(xpt_row_acc_mc),
    .acc_voq(release_voq),
    .deq_first(deq_first),
    .deq_voq(deq_voq),
    .slots(u_queue.slots_q),
    .op_commit(u_queue.commit_q),
    .op_release(u_queue.op_release),
    .op_slots(u_queue.op_slots),
    .op_slots_new(u_queue.op_slots_new),
    .evt_valid(voq_evt_valid),
    .evt_enq(voq_evt_enq),
    .evt_len(voq_evt_len),
    .free_start(free_start),
    .free_pend(u_links.free_pend_q),
    .free_taken(u_links.free_taken),
    .ret_capture(mc_retire),
    .ret_pend(ret_pend_q),
    .ret_serve(u_links.ret_serve),
    .xb_valid(voq_xb_valid),
    .xb_sop(voq_xb_sop),
    .queue_cells(u_queue.cells_q),
    .reinit(reinit),
    .reinit_req(voq_reinit_req),
    .broken(u_links.broken_q),
    .flush_start(u_queue.flush_start),
    .flush_busy(u_queue.flush_busy_q),
    .flush_voq(u_queue.flush_voq),
    .op_voq_commit(u_queue.commit_q),
    .commit_voq(u_queue.commit_voq_q),
    .release_valid(release_valid),
    .release_voq(release_voq),
    .dq_valid(dq_valid_q),
    .rd_busy(u_read.rd_busy_q),
    .alloc_take(u_links.alloc_take),
    .alloc_cell(voq_free_cell),
    .alloc_link(u_links.alloc_link),
    .queue_link(chain_we),
    .link_a_we(u_links.chain_link_we),
    .link_a_addr(u_links.chain_link_addr),
    .link_a_next(u_links.chain_link_word[ING_CELL_W-1:0]),
    .link_b_we(u_links.free_link_we),
    .link_b_addr(u_links.free_link_addr),
    .link_b_next(u_links.free_link_word[ING_CELL_W-1:0]),
    .push_valid(u_links.push_valid),
    .push_walk(u_links.push_valid && !u_links.free_push && !u_links.ret_serve &&
               !u_links.splice_push),
    .splice_pend(u_links.splice_pend_q),
    .splice_pend_cells(u_links.splice_cells_q),
    .push_head(u_links.push_head),
    .push_tail(u_links.push_tail),
    .push_cells(u_links.push_cells),
    .free_cell(u_links.free_cell_q),
    .free_start_cell(free_start_cell),
    .ret_cells(u_links.ret_cells_q),
    .ret_head(u_links.ret_head_q),
    .ret_tail(u_links.ret_tail_q),
    .mc_retire_first(mc_retire_first),
    .mc_retire_tail(mc_retire_tail),
    .mc_retire_cells(u_links.retire_cells_wide[ING_CNT_W-1:0]),
    .uc_commit(uc_commit),
    .mc_commit(mc_commit),
    .uc_commit_voq({ing_pkt_dest[PORT_W-1:0], ing_pkt_class[CLS_IDX_W-1:0]}),
    .commit_head(chain_head_now),
    .commit_cells(ing_pkt_cells),
    .commit_q(u_queue.commit_q),
    .commit_len_q(u_queue.commit_len_q[ING_CNT_W-1:0]),
    .chain_cells(u_links.chain_cells_q),
    .abort_return(u_links.abort_return),
    .deq_cell(deq_cell),
    .hdr_uc(hdr_check && rd_uc_q),
    .hdr_voq(rd_voq_q),
    .hdr_link_bad(deq_link_double),
    .mc_take_done(mc_take && mc_deq_done),
    .splice_take(splice_take),
    .splice_head(splice_head),
    .splice_tail(splice_tail),
    .splice_cells(splice_cells),
    .mc_return_cells(mc_return_cells),
    .flush_valid(voq_flush_valid),
    .flush_cells(voq_flush_cells),
    .commit_class(ing_pkt_class),
    .mc_adm_take(u_mc.adm_take),
    .mc_adm_class(u_mc.adm_take_class),
    .mc_adm_first(u_mc.adm_first),
    .mc_cand1_valid(u_mc.cand1_valid),
    .mc_cand1_first(u_mc.cand1_first_q),
    .mc_cand1_head(u_mc.q_head_q[u_mc.cand1_class_q[CLS_IDX_W-1:0]])
);
