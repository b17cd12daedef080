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
    input wire [NUM_CLASSES*$clog2(ING_CELLS+1)-1:0] class_cells,
    input wire deq_take,
    input wire deq_first,
    input wire [VOQ_W-1:0] deq_voq,
    input wire [2*NUM_VOQ-1:0] slots,
    input wire [NUM_VOQ-1:0] in_pkt,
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
    input wire alloc_from_free,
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
    input wire [$clog2(ING_CELLS+1)-1:0] mc_retire_cells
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

  int beat_count;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) beat_count <= 0;
    else if (xb_valid) beat_count <= xb_sop ? 1 : beat_count + 1;
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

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
  assert property (int'(fl_count) + ING_CELLS - int'(never_used) + held_cells(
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
  // its head, through cells in use, to its tail.
  bit cell_free[ING_CELLS];
  int link_shadow[ING_CELLS];
  int shadow_free;

  function automatic void give_back(input int head, input int tail, input int cells,
                                    input string what);
    int index;
    index = head;
    for (int n = 0; n < cells; n++) begin
      if (cell_free[index]) $error("%s: index %0d given back while free", what, index);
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

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n || reinit) begin
      foreach (cell_free[c]) cell_free[c] = 1'b1;
      shadow_free = ING_CELLS;
    end else begin
      if (alloc_take) begin
        if (!cell_free[alloc_cell]) $error("cell %0d handed out while in use", alloc_cell);
        if (!alloc_from_free) begin
          cell_free[alloc_cell] = 1'b0;
          shadow_free--;
        end
      end
      if (free_start && !broken) begin
        if (cell_free[free_start_cell]) $error("cell %0d freed twice", free_start_cell);
        cell_free[free_start_cell] = 1'b1;
        shadow_free++;
      end
      if (ret_capture && !broken)
        give_back(mc_retire_first, mc_retire_tail, mc_retire_cells, "multicast retirement");
      if (push_walk && !broken) give_back(push_head, push_tail, push_cells, "chain return");
      if (alloc_from_free) begin
        cell_free[alloc_cell] = 1'b0;
        shadow_free--;
      end
    end
    if (link_a_we) link_shadow[link_a_addr] = link_a_next;
    if (link_b_we) link_shadow[link_b_addr] = link_b_next;
  end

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
  ) |-> shadow_free == int'(fl_count) + ING_CELLS - int'(never_used) + int'(free_pend) +
      (ret_pend ? int'(ret_cells) : 0))
  else
    $error(
        "%0d cells free by ownership, the buffer counts %0d",
        shadow_free,
        int'(fl_count) + ING_CELLS - int'(never_used) + int'(free_pend) +
            (ret_pend ? int'(ret_cells) : 0)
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
    .data_wr(data_wr),
    .data_rd(rd_now),
    .ing_alloc(ing_alloc),
    .voq_free_valid(voq_free_valid),
    .fl_count(u_links.fl_count_q),
    .never_used(u_links.never_used_q),
    .class_cells(voq_class_cells),
    .deq_take(deq_take),
    .deq_first(deq_first),
    .deq_voq(deq_voq),
    .slots(u_queue.slots_q),
    .in_pkt(u_queue.in_pkt_q),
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
    .alloc_from_free(u_links.alloc_from_free),
    .alloc_link(u_links.alloc_link),
    .queue_link(chain_we),
    .link_a_we(u_links.chain_link_we),
    .link_a_addr(u_links.chain_link_addr),
    .link_a_next(u_links.chain_link_next),
    .link_b_we(u_links.free_link_we),
    .link_b_addr(u_links.free_link_addr),
    .link_b_next(u_links.free_link_next),
    .push_valid(u_links.push_valid),
    .push_walk(u_links.push_valid && !u_links.free_push && !u_links.ret_serve),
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
    .mc_retire_cells(u_links.retire_cells_wide[ING_CNT_W-1:0])
);
