// Bound checker of sxb_egr

module sxb_egr_chk #(
    parameter RADIX = 64,
    parameter DATA_W = 128,
    parameter CELL_BEATS = 8,
    parameter NUM_CLASSES = 4,
    parameter EGR_CELLS = 256,
    parameter MAX_PKT_CELLS = 72,
    parameter ARRIVE_PHASE = 0
) (
    input wire clk,
    input wire rst_n,
    input wire [$clog2(CELL_BEATS)-1:0] seq_phase,
    input wire csr_port_en,

    // AXI4-Stream master
    input wire m_tvalid,
    input wire m_tready,
    input wire [DATA_W-1:0] m_tdata,
    input wire [DATA_W/8-1:0] m_tkeep,
    input wire m_tlast,
    input wire [7:0] m_tdest,
    input wire [3:0] m_tuser,

    // Arrivals and contexts
    input wire xb_eg_sop,
    input wire [$clog2(RADIX)-1:0] hdr_src,
    input wire hdr_first,
    input wire hdr_last,
    input wire hdr_err,
    input wire [8:0] hdr_len,
    input wire [2:0] hdr_class,
    input wire arr_alloc,
    input wire arr_stray,
    input wire arr_restart,
    input wire arr_stray_s1,
    input wire arr_restart_s1,
    input wire arr_link_write,
    input wire [$clog2(EGR_CELLS)-1:0] arr_new_cell,
    input wire [$clog2(2*RADIX*NUM_CLASSES)-1:0] arr_ctx,
    input wire pg_clear,
    input wire [$clog2(2*RADIX*NUM_CLASSES)-1:0] pg_clear_ctx,

    // Reassembly memory
    input wire wr_now,
    input wire ram_read,

    // Free list
    input wire [$clog2(EGR_CELLS+1)-1:0] fl_free_cnt,
    input wire fl_push,
    input wire [$clog2(EGR_CELLS)-1:0] fl_push_cell,
    input wire fl_splice,
    input wire [$clog2(EGR_CELLS)-1:0] fl_splice_head,
    input wire [$clog2(EGR_CELLS)-1:0] fl_splice_tail,
    input wire [$clog2(EGR_CELLS+1)-1:0] fl_splice_cells,
    input wire fl_drop,
    input wire [$clog2(EGR_CELLS)-1:0] drop_head,
    input wire [$clog2(EGR_CELLS)-1:0] drop_tail,
    input wire [$clog2(EGR_CELLS+1)-1:0] drop_cells,
    input wire [$clog2(EGR_CELLS+1)-1:0] drop_reserved,
    input wire [$clog2(EGR_CELLS)-1:0] link_next[EGR_CELLS],
    input wire err_done,
    input wire [$clog2(EGR_CELLS)-1:0] cmp_head,
    input wire [$clog2(EGR_CELLS)-1:0] cmp_tail,
    input wire [$clog2(EGR_CELLS+1)-1:0] cmp_count,
    input wire err_join,
    input wire [$clog2(EGR_CELLS)-1:0] err_join_tail,
    input wire sp_err_valid,
    input wire sp_take_err,
    input wire sp_take_pg,
    input wire [$clog2(EGR_CELLS+1)-1:0] pg_reserved,

    // Credits and discards
    input wire egr_cred_valid,
    input wire [$clog2(EGR_CELLS+1)-1:0] egr_cred_cnt,
    input wire egr_err_drop,
    input wire [2:0] disc_pend_q,

    // Flush work
    input wire seq_purge_valid,
    input wire [$clog2(RADIX)-1:0] seq_purge_src,
    input wire pg_idle,
    input wire egr_flush_busy
);

  localparam CELL_W = $clog2(EGR_CELLS);
  localparam CRED_W = $clog2(EGR_CELLS + 1);
  localparam NUM_CTX = 2 * RADIX * NUM_CLASSES;

  // Set by a testbench that sends stray cells on purpose, which turns off the
  // statements of the normal flow below
  bit stray_allowed = 1'b0;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Packet state of the master
  logic in_packet;
  logic held;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_packet <= 1'b0;
      held <= 1'b0;
    end else begin
      if (m_tvalid && m_tready) in_packet <= !m_tlast;
      held <= m_tvalid && !m_tready;
    end
  end

  // AXI4-Stream master rules
  a_valid_in_reset :
  assert property (@(posedge clk) !rst_n |-> !m_tvalid)
  else $error("tvalid high in reset");

  a_valid_held :
  assert property (m_tvalid && !m_tready |=> m_tvalid)
  else $error("tvalid dropped before tready");

  a_payload_stable :
  assert property (m_tvalid && !m_tready ##1 m_tvalid |-> $stable(
      m_tdata
  ) && $stable(
      m_tkeep
  ) && $stable(
      m_tlast
  ) && $stable(
      m_tdest
  ) && $stable(
      m_tuser
  ))
  else $error("payload changed while tvalid && !tready");

  a_no_gap :
  assert property (in_packet |-> m_tvalid)
  else $error("tvalid gap inside a packet");

  a_keep_full :
  assert property (m_tvalid && !m_tlast |-> &m_tkeep)
  else $error("tkeep not all ones before the last beat");

  a_keep_last :
  assert property (m_tvalid && m_tlast |-> m_tkeep[0] && ((m_tkeep & (m_tkeep + 1'b1)) == '0))
  else $error("tkeep of the last beat is not a run from byte 0");

  // A first beat shown before the disable stays until it is taken
  a_no_start_disabled :
  assert property (m_tvalid && !in_packet && !held |-> csr_port_en)
  else $error("packet started on a disabled port");

  a_discard_count :
  assert property (disc_pend_q != 3'd7)
  else $error("discard count saturated");

  a_header_stable :
  assert property (in_packet && m_tvalid |-> m_tdest == $past(m_tdest) && m_tuser == $past(m_tuser))
  else $error("tdest or tuser changed inside a packet");

  // Reassembly memory slots
  a_write_even :
  assert property (wr_now |-> !seq_phase[0])
  else $error("reassembly write in an odd slot");

  a_read_odd :
  assert property (ram_read |-> seq_phase[0])
  else $error("reassembly read in an even slot");

  a_sop_even :
  assert property (xb_eg_sop |-> !seq_phase[0])
  else $error("cell arrived in an odd phase");

  // The purge bounds below rely on one arrival phase
  a_sop_phase :
  assert property (xb_eg_sop |-> int'(seq_phase) == ARRIVE_PHASE)
  else $error("cell arrived in phase %0d", seq_phase);

  // Contexts. We keep our own open flag per context from the lengths and
  // counts, and check every arrival against it.
  int   ctx_len   [NUM_CTX];
  int   ctx_cells [NUM_CTX];
  bit   ctx_open  [NUM_CTX];
  bit   ctx_open_q[NUM_CTX];
  logic count_last;
  logic model_open;
  logic len_bad;
  logic class_bad;

  always_comb begin
    if (hdr_first) count_last = (int'(hdr_len) == 1);
    else count_last = (ctx_cells[arr_ctx] + 1 == ctx_len[arr_ctx]);
    model_open = ctx_open[arr_ctx] && !(pg_clear && pg_clear_ctx == arr_ctx);
    len_bad = (hdr_len == '0) || (int'(hdr_len) > MAX_PKT_CELLS);
    class_bad = (int'(hdr_class) >= NUM_CLASSES);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (ctx_open[ctx]) ctx_open[ctx] = 1'b0;
    end else begin
      if (pg_clear) ctx_open[pg_clear_ctx] = 1'b0;
      if (arr_alloc) begin
        if (hdr_first) begin
          ctx_len[arr_ctx]   = int'(hdr_len);
          ctx_cells[arr_ctx] = 1;
        end else begin
          ctx_cells[arr_ctx]++;
        end
        ctx_open[arr_ctx] = (ctx_cells[arr_ctx] != ctx_len[arr_ctx]);
      end
    end
    ctx_open_q <= ctx_open;
  end

  // Statements of the normal flow: a purge comes only after the drain, so no
  // cell arrives for a context without an open packet, and a first cell never
  // meets one
  a_continuation_open :
  assert property (xb_eg_sop && !hdr_first && !stray_allowed |-> model_open)
  else $error("continuation cell for context %0d with no packet", arr_ctx);

  a_first_idle :
  assert property (xb_eg_sop && hdr_first && !stray_allowed |-> !model_open)
  else $error("first cell for context %0d over a partial packet", arr_ctx);

  a_first_len :
  assert property (xb_eg_sop && hdr_first && !stray_allowed |-> !len_bad)
  else $error("first cell for context %0d with length %0d", arr_ctx, hdr_len);

  a_class_range :
  assert property (xb_eg_sop && !stray_allowed |-> !class_bad)
  else $error("cell of class %0d", hdr_class);

  // Arrival rules of the egress, in every flow
  a_stray_discarded :
  assert property (xb_eg_sop |-> arr_stray == (class_bad || (hdr_first ? len_bad : !model_open)))
  else $error("context %0d: stray decision %b is wrong", arr_ctx, arr_stray);

  a_stray_no_cell :
  assert property (arr_stray |-> !arr_alloc)
  else $error("stray cell for context %0d took a cell", arr_ctx);

  a_restart :
  assert property (xb_eg_sop |-> arr_restart == (hdr_first && !class_bad && !len_bad && model_open))
  else $error("context %0d: drop of the open packet is %b", arr_ctx, arr_restart);

  a_stray_counted :
  assert property (arr_stray || arr_restart |-> ##2 egr_err_drop)
  else $error("discarded cell or dropped packet not counted");

  a_sop_spacing :
  assert property (xb_eg_sop |=> !xb_eg_sop [* 3])
  else $error("cells closer than four cycles");

  // The egress ends a packet after the length its first cell brought, which
  // is the length the scheduler reserved and a purge would return. The LAST
  // flag of every header without ERR must agree with that count.
  a_last_count :
  assert property (arr_alloc && !hdr_err |-> hdr_last == count_last)
  else $error("context %0d: LAST is %b where the count gives %b", arr_ctx, hdr_last, count_last);

  // Cells held, kept from the allocations and frees
  logic [EGR_CELLS-1:0] stored;
  int stored_count;
  int freed_cells;
  int walk_cells;
  int drop_walk;
  logic [CRED_W-1:0] expected_cred;

  function automatic int chain_length(input logic [CELL_W-1:0] head, input logic [CELL_W-1:0] tail);
    logic [CELL_W-1:0] cell_id;
    int length;
    cell_id = head;
    length  = 1;
    while (cell_id != tail && length <= EGR_CELLS) begin
      cell_id = link_next[cell_id];
      length++;
    end
    return length;
  endfunction

  // Walk a chain that goes back to the free list, check its count and take
  // its cells out of the stored set
  function automatic int release_chain(input logic [CELL_W-1:0] head, input logic [CELL_W-1:0] tail,
                                       input int counted, input string what);
    logic [CELL_W-1:0] cell_id;
    int length;
    length = chain_length(head, tail);
    if (length != counted) $error("%s chain holds %0d cells, %0d counted", what, length, counted);
    cell_id = head;
    for (int step = 0; step < length && step < EGR_CELLS; step++) begin
      if (!stored[cell_id]) $error("%s cell %0d not held", what, cell_id);
      stored[cell_id] = 1'b0;
      stored_count--;
      cell_id = link_next[cell_id];
    end
    return length;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stored <= '0;
      stored_count = 0;
    end else begin
      freed_cells = 0;
      if (fl_push) begin
        if (!stored[fl_push_cell]) $error("cell %0d freed but not held", fl_push_cell);
        stored[fl_push_cell] = 1'b0;
        stored_count--;
        freed_cells = 1;
      end
      drop_walk = 0;
      if (fl_drop) begin
        drop_walk = release_chain(drop_head, drop_tail, int'(drop_cells), "dropped");
        freed_cells += drop_walk;
      end
      if (fl_splice) begin
        walk_cells =
            release_chain(fl_splice_head, fl_splice_tail, int'(fl_splice_cells), "spliced");
        freed_cells += walk_cells;
      end
      if (arr_alloc) begin
        if (fl_free_cnt == '0) $error("cell arrived with no free cell");
        if (stored[arr_new_cell]) $error("cell %0d allocated twice", arr_new_cell);
        stored[arr_new_cell] = 1'b1;
        stored_count++;
      end
      expected_cred <= CRED_W'(freed_cells + (sp_take_pg ? int'(pg_reserved) - walk_cells : 0) +
                               (fl_drop ? int'(drop_reserved) - drop_walk : 0));
    end
  end

  a_free_plus_stored :
  assert property (int'(fl_free_cnt) + stored_count == EGR_CELLS)
  else
    $error(
        "free %0d + stored %0d differ from %0d",
        $sampled(
            fl_free_cnt
        ),
        $sampled(
            stored_count
        ),
        EGR_CELLS
    );

  a_no_overflow :
  assert property (arr_alloc |-> fl_free_cnt != '0)
  else $error("reassembly memory overflow");

  a_one_free_op :
  assert property (!(fl_push && fl_splice) && !(fl_push && arr_alloc) &&
                   !(fl_drop && (fl_splice || arr_alloc)))
  else $error("two free list operations in one cycle");

  // Packets dropped for ERR. They complete in even slots and join the waiting
  // chain through the arrival link port, which arrivals and drops under a
  // first cell use in odd slots only. A packet that completes in the cycle the
  // chain is spliced starts a new chain. We keep the chain from the
  // completions and compare every splice of it.
  int err_wait_pkts;
  int err_wait_cells;
  logic [CELL_W-1:0] err_wait_head;
  logic [CELL_W-1:0] err_wait_tail;
  int err_joins;
  int err_meets;
  int err_most_pkts;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_wait_pkts = 0;
      err_wait_cells = 0;
      err_joins = 0;
      err_meets = 0;
      err_most_pkts = 0;
    end else begin
      if (sp_take_err) begin
        if (err_wait_pkts == 0) $error("error drop spliced with no packet waiting");
        else if (fl_splice_head != err_wait_head || fl_splice_tail != err_wait_tail ||
                 int'(fl_splice_cells) != err_wait_cells)
          $error(
              "error chain spliced as %0d..%0d with %0d cells, expected %0d..%0d with %0d",
              fl_splice_head,
              fl_splice_tail,
              fl_splice_cells,
              err_wait_head,
              err_wait_tail,
              err_wait_cells
          );
        if (err_wait_pkts > err_most_pkts) err_most_pkts = err_wait_pkts;
        if (err_done) err_meets++;
        err_wait_pkts  = 0;
        err_wait_cells = 0;
      end
      if (err_done) begin
        if (err_wait_pkts == 0) err_wait_head = cmp_head;
        else err_joins++;
        err_wait_tail = cmp_tail;
        err_wait_cells += int'(cmp_count);
        err_wait_pkts++;
      end
    end
  end

  a_err_done_even :
  assert property (err_done |-> !seq_phase[0])
  else $error("packet dropped for ERR completed in an odd slot");

  a_err_join_port :
  assert property (err_join |-> !arr_link_write && !fl_drop)
  else $error("error chain join met an arrival link write");

  a_err_join_tail :
  assert property (err_join |-> err_wait_pkts > 0 && err_join_tail == err_wait_tail)
  else $error("error chain joined behind cell %0d", err_join_tail);

  a_err_join_when :
  assert property (err_done |-> err_join == (err_wait_pkts > 0 && !sp_take_err))
  else $error("error drop joined %b with %0d packets waiting", err_join, err_wait_pkts);

  a_err_wait :
  assert property (sp_err_valid == (err_wait_pkts > 0))
  else $error("error chain flag %b with %0d packets waiting", sp_err_valid, err_wait_pkts);

  // A purge splice goes first, and the waiting chain takes every other free slot
  a_err_splice_order :
  assert property (!(sp_take_err && sp_take_pg))
  else $error("error chain and purge spliced in one cycle");

  a_err_free_slot :
  assert property (sp_err_valid && !sp_take_pg &&
                   (seq_phase[0] ? !(fl_push || fl_drop) : !arr_alloc) |-> sp_take_err)
  else $error("error chain left a free splice slot unused");

  // Every error drop counts once: a completion in its even slot, a discard or
  // a drop under a first cell in the odd slot after its arrival
  a_err_count_alone :
  assert property (!(err_done && (arr_stray_s1 || arr_restart_s1)))
  else $error("error drop count met a discard or a drop under a first cell");

  a_err_counted :
  assert property (err_done |=> egr_err_drop)
  else $error("packet dropped for ERR not counted");

  a_err_count_source :
  assert property (egr_err_drop |-> $past(err_done || arr_stray_s1 || arr_restart_s1))
  else $error("error drop counted with no event");

  // Credits: cells freed plus the rest of a purged reservation
  a_credit_return :
  assert property (fl_push || fl_splice || fl_drop |=> egr_cred_valid && egr_cred_cnt == expected_cred)
  else $error("credit return %0d, expected %0d", $sampled(egr_cred_cnt), $sampled(expected_cred));

  a_credit_idle :
  assert property (!(fl_push || fl_splice || fl_drop) |=> !egr_cred_valid)
  else $error("credit returned with no cell freed");

  // Flush work of a disable. The sequencer sets FLUSH_DONE only once the busy
  // flag is low, so a low flag after a disable must mean that every partial
  // packet is gone and nothing is left to purge, and it must come within the
  // specification's bound: 6 * CELL_BEATS + 2 * (RADIX + k) + 4 * N + 15
  // cycles from the apply to FLUSH_DONE, which leaves 6 * CELL_BEATS +
  // 2 * (RADIX + k) + 4 * N + 12 from the first disabled cycle to the low flag.
  // We count k as the purge strobes and N as the purged packets we see.
  logic port_en_seen;
  bit   dis_open;
  int   dis_age;
  int   dis_purges;
  int   dis_packets;

  function automatic bit any_open();
    foreach (ctx_open[ctx]) if (ctx_open[ctx]) return 1'b1;
    return 1'b0;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_en_seen <= 1'b1;
      dis_open <= 1'b0;
      dis_age <= 0;
      dis_purges <= 0;
      dis_packets <= 0;
    end else begin
      port_en_seen <= csr_port_en;
      if (port_en_seen && !csr_port_en) begin
        dis_open <= 1'b1;
        dis_age <= 1;
        dis_purges <= int'(seq_purge_valid);
        dis_packets <= int'(sp_take_pg);
      end else if (dis_open) begin
        dis_age <= dis_age + 1;
        dis_purges <= dis_purges + int'(seq_purge_valid);
        dis_packets <= dis_packets + int'(sp_take_pg);
        if (!egr_flush_busy) dis_open <= 1'b0;
      end
    end
  end

  a_busy_at_disable :
  assert property (port_en_seen && !csr_port_en |=> egr_flush_busy)
  else $error("flush work not reported in the cycle after a disable");

  a_busy_at_purge :
  assert property (seq_purge_valid |=> egr_flush_busy)
  else $error("flush work not reported in the cycle after a purge strobe");

  a_idle_after_disable :
  assert property (dis_open && !egr_flush_busy && !csr_port_en |-> pg_idle && !any_open())
  else $error("flush work reported done with a partial packet or a purge left");

  a_flush_bound :
  assert property (dis_open && !egr_flush_busy && !csr_port_en |->
      dis_age <= 6 * CELL_BEATS + 2 * (RADIX + dis_purges) + 4 * dis_packets + 12)
  else
    $error(
        "flush work ended %0d cycles after the disable, over the bound with %0d purges and %0d packets",
        $sampled(
            dis_age
        ),
        $sampled(
            dis_purges
        ),
        $sampled(
            dis_packets
        )
    );

  // Purge of a source at an enabled output. The sequencer keeps the source
  // out of every round until the flag is low, so no cell of it may arrive
  // from the strobe until then. The flag must fall within 4 + 7 * N cycles
  // of the strobe, N being the partial packets of the source here, plus
  // 2 + 7 * N for every further source queued behind it, whatever the output
  // receives, sends or drops meanwhile.
  //
  // We also check the tighter bound of the engine itself. With at most one
  // arrival per cell time, in its fixed phase, the context port is free in
  // the cycle before the next arrival and an even slot is free between two
  // arrivals, so a context takes at most four cycles once the walk runs, and
  // the first context of a source waits up to three more for the port. That
  // gives 4 for a source with nothing to purge and 7 + 4 * N otherwise, and
  // 2 more for each further source. A first cell that a stray flow sends for
  // a source under purge can open one more context, worth 7 in both.
  bit [RADIX-1:0] purging;
  bit pg_open;
  int pg_age;
  int pg_budget;
  int pg_walk_budget;

  // Partial packets of a source in the strobe cycle, before its arrival. The
  // copy taken at the edge before keeps this apart from the update of the
  // flags at the same edge, so a last cell that arrives with the strobe
  // still counts.
  function automatic int source_open(input int src);
    int count = 0;
    for (int class_id = 0; class_id < NUM_CLASSES; class_id++) begin
      count += int'(ctx_open_q[src*NUM_CLASSES+class_id]);
      count += int'(ctx_open_q[(RADIX+src)*NUM_CLASSES+class_id]);
    end
    return count;
  endfunction

  function automatic int walk_cycles(input int contexts);
    return (contexts == 0) ? 0 : 3 + 4 * contexts;
  endfunction

  logic late_context;
  always_comb late_context = arr_alloc && hdr_first && hdr_len > 9'd1 && purging[hdr_src];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      purging <= '0;
      pg_open <= 1'b0;
      pg_age <= 0;
      pg_budget <= 0;
      pg_walk_budget <= 0;
    end else begin
      if (seq_purge_valid) purging[seq_purge_src] <= 1'b1;
      else if (!egr_flush_busy) purging <= '0;

      if (seq_purge_valid && !pg_open && !dis_open && csr_port_en) begin
        pg_open <= 1'b1;
        pg_age <= 1;
        pg_budget <= 4 + 7 * source_open(int'(seq_purge_src));
        pg_walk_budget <= 4 + walk_cycles(source_open(int'(seq_purge_src)));
      end else if (pg_open) begin
        pg_age <= pg_age + 1;
        pg_budget <= pg_budget + (seq_purge_valid ? 2 + 7 * source_open(
            int'(seq_purge_src)
        ) : 0) + (late_context ? 7 : 0);
        pg_walk_budget <= pg_walk_budget + (seq_purge_valid ? 2 + walk_cycles(
            source_open(int'(seq_purge_src))
        ) : 0) + (late_context ? 7 : 0);
        if (!egr_flush_busy || !csr_port_en) pg_open <= 1'b0;
      end
    end
  end

  a_purge_no_arrival :
  assert property (xb_eg_sop && !stray_allowed |-> !purging[hdr_src])
  else $error("cell from source %0d arrived while its purge was still running", hdr_src);

  a_purge_bound :
  assert property (pg_open && csr_port_en |-> pg_age <= pg_budget)
  else
    $error(
        "purge of a source at %0d cycles from its strobe, over the bound of %0d",
        $sampled(
            pg_age
        ),
        $sampled(
            pg_budget
        )
    );

  a_purge_walk :
  assert property (pg_open && csr_port_en |-> pg_age <= pg_walk_budget)
  else
    $error(
        "purge of a source at %0d cycles from its strobe, over the walk bound of %0d",
        $sampled(
            pg_age
        ),
        $sampled(
            pg_walk_budget
        )
    );

endmodule

bind sxb_egr sxb_egr_chk #(
    .RADIX(RADIX),
    .DATA_W(DATA_W),
    .CELL_BEATS(CELL_BEATS),
    .NUM_CLASSES(NUM_CLASSES),
    .EGR_CELLS(EGR_CELLS),
    .MAX_PKT_CELLS(MAX_PKT_CELLS),
    .ARRIVE_PHASE((DEQ_LAT + XBAR_LAT) % CELL_BEATS)
) u_egr_chk (
    .clk(clk),
    .rst_n(rst_n),
    .seq_phase(seq_phase),
    .csr_port_en(csr_port_en),
    .m_tvalid(m_tvalid),
    .m_tready(m_tready),
    .m_tdata(m_tdata),
    .m_tkeep(m_tkeep),
    .m_tlast(m_tlast),
    .m_tdest(m_tdest),
    .m_tuser(m_tuser),
    .xb_eg_sop(xb_eg_sop),
    .hdr_src(hdr_src),
    .hdr_first(hdr_first),
    .hdr_last(xb_eg_hdr[HDR_LAST_BIT]),
    .hdr_err(hdr_err),
    .hdr_len(hdr_len),
    .hdr_class(hdr_class),
    .arr_alloc(arr_alloc),
    .arr_stray(arr_stray),
    .arr_restart(arr_restart),
    .arr_stray_s1(arr_stray_s1),
    .arr_restart_s1(arr_restart_s1),
    .arr_link_write(arr_valid_s1 && !arr_first_s1),
    .arr_new_cell(arr_new_cell),
    .arr_ctx(arr_ctx),
    .pg_clear(pg_clear),
    .pg_clear_ctx(pg_clear_ctx),
    .wr_now(wr_now),
    .ram_read(tx_ram_read),
    .fl_free_cnt(fl_free_cnt),
    .fl_push(fl_push),
    .fl_push_cell(fl_push_cell),
    .fl_splice(fl_splice),
    .fl_splice_head(fl_splice_head),
    .fl_splice_tail(fl_splice_tail),
    .fl_splice_cells(fl_splice_cells),
    .fl_drop(fl_drop),
    .drop_head(ctx_old_head),
    .drop_tail(ctx_old_tail),
    .drop_cells(ctx_old_count),
    .drop_reserved(ctx_old_len),
    .link_next(link_next),
    .err_done(err_done),
    .cmp_head(cmp_head),
    .cmp_tail(cmp_tail),
    .cmp_count(cmp_count),
    .err_join(err_join),
    .err_join_tail(err_join_tail),
    .sp_err_valid(sp_err_valid),
    .sp_take_err(sp_take_err),
    .sp_take_pg(sp_take_pg),
    .pg_reserved(pg_reserved),
    .egr_cred_valid(egr_cred_valid),
    .egr_cred_cnt(egr_cred_cnt),
    .egr_err_drop(egr_err_drop),
    .disc_pend_q(disc_pend_q),
    .seq_purge_valid(seq_purge_valid),
    .seq_purge_src(seq_purge_src),
    .pg_idle(pg_idle),
    .egr_flush_busy(egr_flush_busy)
);
