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
    input wire xb_sop
);

  `include "sxb_defs.vh"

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
  a_deq_head :
  assert property (deq_take && deq_first |-> slots[deq_voq*2+:2] != 2'd0)
  else $error("first cell dequeued from VOQ %0d with no length slot", deq_voq);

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
    .fl_count(fl_count_q),
    .never_used(never_used_q),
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
    .free_pend(free_pend_q),
    .free_taken(free_taken),
    .ret_capture(ret_capture),
    .ret_pend(ret_pend_q),
    .ret_serve(ret_serve),
    .xb_valid(voq_xb_valid),
    .xb_sop(voq_xb_sop)
);
