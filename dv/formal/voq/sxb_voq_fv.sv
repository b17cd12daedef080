// Formal harness of sxb_voq with ingress, sequencer and tile models on free inputs
module sxb_voq_fv #(
    parameter MULTICAST = 1
) (
    input wire clk,

    // Ingress choices
    input wire in_alloc,
    input wire in_last,
    input wire in_end,
    input wire in_abort,
    input wire in_mc,
    input wire [1:0] in_dest,
    input wire in_class,
    input wire [7:0] in_group,

    // Sequencer and tile choices
    input wire sq_accept,
    input wire [2:0] sq_accept_voq,
    input wire sq_disable,
    input wire sq_enable,
    input wire [1:0] sq_port,
    input wire sq_flush,
    input wire sq_drain,
    input wire sq_reinit,
    input wire sq_admit,
    input wire sq_admit_lane,
    input wire sq_admit_other,
    input wire [1:0] sq_other_in,
    input wire sq_retire,
    input wire [1:0] sq_fanout,
    input wire sq_accept_mc,
    input wire sq_accept_lane,
    input wire [1:0] sq_accept_cnt,

    // Watched cell, taken during reset
    input wire [3:0] watch_in
);

  localparam RADIX = 4;
  localparam DATA_W = 64;
  localparam CELL_BEATS = 4;
  localparam NUM_CLASSES = 2;
  localparam ITERATIONS = 2;
  localparam ING_CELLS = 16;
  localparam EGR_CELLS = 32;
  localparam MAX_PKT_BYTES = 512;

  `include "sxb_consts.vh"
  `include "sxb_defs.vh"

  localparam NUM_VOQ = RADIX * NUM_CLASSES;
  localparam VOQ_W = PORT_W + 1;
  localparam GHOST_W = 6;
  localparam [GHOST_W-1:0] GHOST_ZERO = 0;
  localparam [GHOST_W-1:0] GHOST_ONE = 1;

  // Drain before a reinitialization (the last beat of a cell accepted in
  // phase 1 leaves 11 cycles later) and before a flush (the header of the
  // last cell of the output comes back 8 cycles after its accept)
  localparam QUIET_CYCLES = 3 * CELL_BEATS;
  localparam FLUSH_QUIET = 2 * CELL_BEATS;
  localparam FLUSH_BOUND = 4 * NUM_CLASSES + 4;

  localparam [PHASE_W-1:0] DEQ_PHASE = 1;
  localparam [PHASE_W-1:0] LAST_PHASE = CELL_BEATS - 1;

  // Watched cell states
  localparam [2:0] W_FREE = 3'd0;
  localparam [2:0] W_ARRIVING = 3'd1;
  localparam [2:0] W_QUEUED = 3'd2;
  localparam [2:0] W_READING = 3'd3;
  localparam [2:0] W_MC_QUEUED = 3'd4;
  localparam [2:0] W_RETURNING = 3'd5;
  localparam [2:0] W_LANE = 3'd6;

  // Reset in the first cycle only
  reg started_q = 1'b0;
  always @(posedge clk) started_q <= 1'b1;
  wire rst_n = started_q;

  reg  ready_seen_q = 1'b0;
  always @(posedge clk) ready_seen_q <= rst_n;

  reg [ING_CELL_W-1:0] watch;
  always @(posedge clk) begin
    if (!rst_n) watch <= watch_in;
  end

  // Phase counter, 0 in the first cycle after reset
  reg [PHASE_W-1:0] phase_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) phase_q <= {PHASE_W{1'b0}};
    else phase_q <= phase_q + 1'b1;
  end

  // ------------------------------------------------------------------
  // Device
  // ------------------------------------------------------------------

  wire voq_ready;
  wire voq_free_valid;
  wire [ING_CELL_W-1:0] voq_free_cell;
  wire [NUM_CLASSES*ING_CNT_W-1:0] voq_class_cells;
  wire voq_wr_ready;
  wire voq_evt_valid;
  wire voq_evt_enq;
  wire voq_evt_len;
  wire [PORT_W-1:0] voq_evt_out;
  wire [2:0] voq_evt_class;
  wire [8:0] voq_evt_cells;
  wire [1:0] voq_adm_req;
  wire [5:0] voq_adm_class;
  wire [15:0] voq_adm_group;
  wire [17:0] voq_adm_len;
  wire voq_xb_valid;
  wire voq_xb_sop;
  wire [DATA_W-1:0] voq_xb_data;
  wire [41:0] voq_xb_hdr;
  wire voq_reinit_req;
  wire [2:0] voq_ecc_corr_cnt;
  wire [2:0] voq_ecc_corr_mem;
  wire [10:0] voq_ecc_corr_addr;
  wire [2:0] voq_ecc_uncorr_cnt;
  wire [2:0] voq_ecc_uncorr_mem;
  wire [10:0] voq_ecc_uncorr_addr;
  wire voq_flush_valid;
  wire [ING_CNT_W-1:0] voq_flush_cells;
  wire voq_mc_retire;

  reg ing_alloc;
  reg ing_alloc_first;
  reg [2:0] ing_alloc_class;
  reg ing_hdr_we;
  reg [ING_CELL_W-1:0] ing_hdr_cell;
  reg [41:0] ing_hdr_data;
  reg ing_commit;
  reg ing_abort;
  reg ing_abort_keep;
  reg ing_pkt_mc;
  reg [7:0] ing_pkt_dest;
  reg [2:0] ing_pkt_class;
  reg [8:0] ing_pkt_cells;

  reg seq_adm_valid;
  reg [PORT_W-1:0] seq_adm_in;
  reg seq_adm_lane;
  reg seq_adm_retire;
  reg [PORT_CNT_W-1:0] seq_adm_cnt;
  reg [LEN_W-1:0] seq_adm_len;
  reg seq_deq_valid;
  reg seq_deq_mc;
  reg [PORT_CNT_W-1:0] seq_deq_cnt;
  reg xpt_row_acc_mc;
  reg [2:0] seq_deq_class;
  reg [PORT_W-1:0] seq_deq_out;
  reg xpt_row_acc_valid;
  reg xpt_row_acc_first;
  reg [PORT_W-1:0] xpt_row_acc_out;
  reg [2:0] xpt_row_acc_class;
  reg [8:0] xpt_row_acc_len;
  reg seq_reinit;
  reg seq_flush_valid;
  reg [PORT_W-1:0] seq_flush_port;

  sxb_voq #(
      .PORT_ID(0),
      .RADIX(RADIX),
      .DATA_W(DATA_W),
      .CELL_BEATS(CELL_BEATS),
      .NUM_CLASSES(NUM_CLASSES),
      .ITERATIONS(ITERATIONS),
      .ING_CELLS(ING_CELLS),
      .EGR_CELLS(EGR_CELLS),
      .MAX_PKT_BYTES(MAX_PKT_BYTES)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .seq_phase(phase_q),
      .ing_alloc(ing_alloc),
      .ing_alloc_first(ing_alloc_first),
      .ing_alloc_class(ing_alloc_class),
      .ing_wr_valid(1'b0),
      .ing_wr_cell({ING_CELL_W{1'b0}}),
      .ing_wr_word({WORD_IDX_W{1'b0}}),
      .ing_wr_data({WORD_W{1'b0}}),
      .ing_hdr_we(ing_hdr_we),
      .ing_hdr_cell(ing_hdr_cell),
      .ing_hdr_data(ing_hdr_data),
      .ing_commit(ing_commit),
      .ing_abort(ing_abort),
      .ing_abort_keep(ing_abort_keep),
      .ing_pkt_mc(ing_pkt_mc),
      .ing_pkt_dest(ing_pkt_dest),
      .ing_pkt_class(ing_pkt_class),
      .ing_pkt_cells(ing_pkt_cells),
      .voq_ready(voq_ready),
      .voq_free_valid(voq_free_valid),
      .voq_free_cell(voq_free_cell),
      .voq_class_cells(voq_class_cells),
      .voq_wr_ready(voq_wr_ready),
      .voq_evt_valid(voq_evt_valid),
      .voq_evt_enq(voq_evt_enq),
      .voq_evt_len(voq_evt_len),
      .voq_evt_out(voq_evt_out),
      .voq_evt_class(voq_evt_class),
      .voq_evt_cells(voq_evt_cells),
      .voq_adm_req(voq_adm_req),
      .voq_adm_class(voq_adm_class),
      .voq_adm_group(voq_adm_group),
      .voq_adm_len(voq_adm_len),
      .seq_adm_valid(seq_adm_valid),
      .seq_adm_in(seq_adm_in),
      .seq_adm_lane(seq_adm_lane),
      .seq_adm_cnt(seq_adm_cnt),
      .seq_adm_len(seq_adm_len),
      .seq_adm_retire(seq_adm_retire),
      .seq_deq_valid(seq_deq_valid),
      .seq_deq_mc(seq_deq_mc),
      .seq_deq_class(seq_deq_class),
      .seq_deq_out(seq_deq_out),
      .seq_deq_cnt(seq_deq_cnt),
      .xpt_row_acc_valid(xpt_row_acc_valid),
      .xpt_row_acc_mc(xpt_row_acc_mc),
      .xpt_row_acc_first(xpt_row_acc_first),
      .xpt_row_acc_out(xpt_row_acc_out),
      .xpt_row_acc_class(xpt_row_acc_class),
      .xpt_row_acc_len(xpt_row_acc_len),
      .voq_xb_valid(voq_xb_valid),
      .voq_xb_sop(voq_xb_sop),
      .voq_xb_data(voq_xb_data),
      .voq_xb_hdr(voq_xb_hdr),
      .seq_reinit(seq_reinit),
      .seq_flush_valid(seq_flush_valid),
      .seq_flush_port(seq_flush_port),
      .xpt_row_flush_adj(6'd0),
      .voq_reinit_req(voq_reinit_req),
      .voq_ecc_corr_cnt(voq_ecc_corr_cnt),
      .voq_ecc_corr_mem(voq_ecc_corr_mem),
      .voq_ecc_corr_addr(voq_ecc_corr_addr),
      .voq_ecc_uncorr_cnt(voq_ecc_uncorr_cnt),
      .voq_ecc_uncorr_mem(voq_ecc_uncorr_mem),
      .voq_ecc_uncorr_addr(voq_ecc_uncorr_addr),
      .voq_flush_valid(voq_flush_valid),
      .voq_flush_cells(voq_flush_cells),
      .voq_mc_retire(voq_mc_retire)
  );

  // ------------------------------------------------------------------
  // Output enables and the drain before a reinitialization
  // ------------------------------------------------------------------

  // The ingress checks destinations against enables one cycle old
  reg [RADIX-1:0] port_en_q;
  reg [RADIX-1:0] port_en_seen_q;
  reg [GHOST_W-1:0] off_age_q[0:RADIX-1];
  reg [GHOST_W-1:0] flush_age_q;
  reg [GHOST_W-1:0] quiet_q;
  reg drain_q;

  wire flush_idle = (flush_age_q >= FLUSH_BOUND);
  wire flush_now = sq_flush && !port_en_q[sq_port] && (off_age_q[sq_port] >= FLUSH_QUIET) &&
      flush_idle;
  wire enable_now = sq_enable && !port_en_q[sq_port] && flush_idle && !flush_now;
  wire disable_now = sq_disable && port_en_q[sq_port];
  wire reinit_now = sq_reinit && drain_q && (quiet_q >= QUIET_CYCLES);

  integer p;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_en_q <= {RADIX{1'b1}};
      port_en_seen_q <= {RADIX{1'b1}};
      for (p = 0; p < RADIX; p = p + 1) off_age_q[p] <= {GHOST_W{1'b0}};
      flush_age_q <= FLUSH_BOUND;
      drain_q <= 1'b0;
    end else begin
      port_en_seen_q <= port_en_q;
      if (disable_now) port_en_q[sq_port] <= 1'b0;
      else if (enable_now) port_en_q[sq_port] <= 1'b1;
      for (p = 0; p < RADIX; p = p + 1) begin
        if (port_en_q[p]) off_age_q[p] <= {GHOST_W{1'b0}};
        else if (off_age_q[p] < FLUSH_QUIET) off_age_q[p] <= off_age_q[p] + 1'b1;
      end
      if (flush_now) flush_age_q <= {GHOST_W{1'b0}};
      else if (!flush_idle) flush_age_q <= flush_age_q + 1'b1;
      if (reinit_now) drain_q <= 1'b0;
      else if (sq_drain) drain_q <= 1'b1;
    end
  end

  always @(*) begin
    seq_reinit = reinit_now;
    seq_flush_valid = flush_now;
    seq_flush_port = sq_port;
  end

  // ------------------------------------------------------------------
  // Ingress: cells at least a cell time apart, header in an even phase
  // ------------------------------------------------------------------

  reg pkt_open_q;
  reg pkt_done_q;
  reg [ING_CNT_W-1:0] pkt_cells_q;
  reg [ING_CELL_W-1:0] pkt_first_q;
  reg pkt_mc_q;
  reg [1:0] pkt_dest_q;
  reg pkt_class_q;
  reg [7:0] pkt_group_q;
  reg [GHOST_W-1:0] alloc_gap_q;
  reg hdr_pend_q;
  reg [ING_CELL_W-1:0] hdr_cell_q;
  reg hdr_first_q;
  reg hdr_last_q;

  wire pkt_start = !pkt_open_q;
  wire cur_mc = pkt_start ? (in_mc && (MULTICAST != 0)) : pkt_mc_q;
  wire [1:0] cur_dest = pkt_start ? in_dest : pkt_dest_q;
  wire cur_class = pkt_start ? in_class : pkt_class_q;
  wire [7:0] cur_group = pkt_start ? in_group : pkt_group_q;
  wire max_cells = (pkt_cells_q == ING_CELLS - 1);
  wire alloc_now = in_alloc && voq_free_valid && (alloc_gap_q >= CELL_BEATS) && !pkt_done_q &&
      !(pkt_start && !cur_mc && !port_en_seen_q[cur_dest]);
  wire cells_done = pkt_done_q || (alloc_now && (in_last || max_cells));
  wire [ING_CNT_W-1:0] cells_now = pkt_cells_q + {{(ING_CNT_W - 1) {1'b0}}, alloc_now};
  wire dest_ok = cur_mc || port_en_seen_q[cur_dest];
  wire commit_now = (pkt_open_q || alloc_now) && cells_done && in_end && dest_ok;
  wire abort_now = pkt_open_q && !alloc_now && !commit_now && in_abort;
  wire discard_now = reinit_now && (pkt_open_q || alloc_now) && !commit_now && !abort_now;
  wire pkt_ends = commit_now || abort_now || discard_now;

  always @(*) begin
    ing_alloc = alloc_now;
    ing_alloc_first = pkt_start;
    ing_alloc_class = {2'b00, cur_class};
    ing_commit = commit_now;
    ing_abort = abort_now || discard_now;
    ing_abort_keep = discard_now;
    ing_pkt_mc = cur_mc;
    ing_pkt_dest = cur_mc ? cur_group : {6'd0, cur_dest};
    ing_pkt_class = {2'b00, cur_class};
    ing_pkt_cells = {{(LEN_W - ING_CNT_W) {1'b0}}, cells_now};
    ing_hdr_we = hdr_pend_q;
    ing_hdr_cell = hdr_cell_q;
    ing_hdr_data = {HDR_W{1'b0}};
    ing_hdr_data[HDR_CLASS_LSB+:HDR_CLASS_W] = {2'b00, pkt_class_q};
    ing_hdr_data[HDR_MC_BIT] = pkt_mc_q;
    ing_hdr_data[HDR_FIRST_BIT] = hdr_first_q;
    ing_hdr_data[HDR_LAST_BIT] = hdr_last_q;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pkt_open_q <= 1'b0;
      pkt_done_q <= 1'b0;
      pkt_cells_q <= {ING_CNT_W{1'b0}};
      pkt_first_q <= {ING_CELL_W{1'b0}};
      pkt_mc_q <= 1'b0;
      pkt_dest_q <= 2'd0;
      pkt_class_q <= 1'b0;
      pkt_group_q <= 8'd0;
      alloc_gap_q <= CELL_BEATS;
      hdr_pend_q <= 1'b0;
      hdr_cell_q <= {ING_CELL_W{1'b0}};
      hdr_first_q <= 1'b0;
      hdr_last_q <= 1'b0;
    end else begin
      if (alloc_now) alloc_gap_q <= GHOST_ONE;
      else if (alloc_gap_q < CELL_BEATS) alloc_gap_q <= alloc_gap_q + 1'b1;
      if (pkt_ends) begin
        pkt_open_q  <= 1'b0;
        pkt_done_q  <= 1'b0;
        pkt_cells_q <= {ING_CNT_W{1'b0}};
      end else if (alloc_now) begin
        pkt_open_q  <= 1'b1;
        pkt_done_q  <= cells_done;
        pkt_cells_q <= cells_now;
      end
      if (alloc_now && pkt_start) begin
        pkt_first_q <= voq_free_cell;
        pkt_mc_q <= cur_mc;
        pkt_dest_q <= cur_dest;
        pkt_class_q <= cur_class;
        pkt_group_q <= cur_group;
      end
      if (alloc_now) begin
        hdr_pend_q  <= 1'b1;
        hdr_cell_q  <= voq_free_cell;
        hdr_first_q <= pkt_start;
        hdr_last_q  <= cells_done;
      end else if (voq_wr_ready) begin
        hdr_pend_q <= 1'b0;
      end
    end
  end

  // ------------------------------------------------------------------
  // Tiles of the row and the matching: one unicast accept per round
  // ------------------------------------------------------------------

  // Per VOQ {output, class}: cells pending, cells left of the packet in
  // progress and the two length slots
  reg [GHOST_W-1:0] tile_pend_q[0:NUM_VOQ-1];
  reg [GHOST_W-1:0] tile_left_q[0:NUM_VOQ-1];
  reg [1:0] tile_slots_q[0:NUM_VOQ-1];
  reg [GHOST_W-1:0] tile_len0_q[0:NUM_VOQ-1];
  reg [GHOST_W-1:0] tile_len1_q[0:NUM_VOQ-1];
  reg round_acc_q;
  reg round_first_q;
  reg [VOQ_W-1:0] round_voq_q;
  reg round_mc_q;
  reg round_lane_q;
  reg [PORT_CNT_W-1:0] round_cnt_q;
  reg deq_first_q;
  reg [VOQ_W-1:0] deq_voq_q;
  reg deq_lane_q;

  wire [VOQ_W-1:0] acc_voq = sq_accept_voq;
  wire [PORT_W-1:0] acc_out = acc_voq[VOQ_W-1:1];
  wire accept_phase = phase_q[0];
  wire acc_first = (tile_left_q[acc_voq] == {GHOST_W{1'b0}});
  wire acc_ready = (tile_pend_q[acc_voq] != {GHOST_W{1'b0}}) &&
      (!acc_first || (tile_slots_q[acc_voq] != 2'd0));
  wire mc_pick = sq_accept_mc && (MULTICAST != 0);
  wire accept_now = sq_accept && !mc_pick && accept_phase && !round_acc_q && port_en_q[acc_out] &&
      !drain_q && acc_ready && !reinit_now;

  // Multicast lanes as the sequencer sees them: the active packet with its
  // cells left, the residue count of its current cell and its fanout, and at
  // most one admitted packet behind it. One accept per round takes 1 to 4
  // outputs of the current cell's residue. A flush leaves the fanouts alone,
  // as for an output in no group.
  reg [1:0] lane_act_q;
  reg [GHOST_W-1:0] lane_cells_q[0:1];
  reg [PORT_CNT_W-1:0] lane_res_q[0:1];
  reg [PORT_CNT_W-1:0] lane_fan_q[0:1];
  reg [1:0] lane_next_q;
  reg [GHOST_W-1:0] lane_next_cells_q[0:1];
  reg [PORT_CNT_W-1:0] lane_next_fan_q[0:1];

  wire [PORT_CNT_W-1:0] mc_cnt = {{(PORT_CNT_W - 2) {1'b0}}, sq_accept_cnt} + 1'b1;
  wire accept_mc_now = sq_accept && mc_pick && accept_phase && !round_acc_q && !drain_q &&
      !reinit_now && lane_act_q[sq_accept_lane] && (mc_cnt <= lane_res_q[sq_accept_lane]);
  wire accept_any = accept_now || accept_mc_now;
  wire [VOQ_W-1:0] evt_voq = {voq_evt_out, voq_evt_class[0]};

  wire [GHOST_W-1:0] evt_cells = voq_evt_cells[GHOST_W-1:0];
  reg [NUM_VOQ-1:0] evt_enq_at;
  reg [NUM_VOQ-1:0] evt_len_at;
  reg [NUM_VOQ-1:0] acc_at;
  reg [1:0] slots_popped[0:NUM_VOQ-1];
  reg [GHOST_W-1:0] len0_popped[0:NUM_VOQ-1];

  // Slots after this cycle's first-cell accept, before this cycle's event
  integer u;
  always @(*) begin
    for (u = 0; u < NUM_VOQ; u = u + 1) begin
      evt_enq_at[u] = voq_evt_valid && voq_evt_enq && (evt_voq == u[VOQ_W-1:0]);
      evt_len_at[u] = voq_evt_valid && voq_evt_len && (evt_voq == u[VOQ_W-1:0]);
      acc_at[u] = accept_now && (acc_voq == u[VOQ_W-1:0]);
      slots_popped[u] = tile_slots_q[u] - ((acc_at[u] && acc_first) ? 2'd1 : 2'd0);
      len0_popped[u] = (acc_at[u] && acc_first) ? tile_len1_q[u] : tile_len0_q[u];
    end
  end

  integer v;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (v = 0; v < NUM_VOQ; v = v + 1) begin
        tile_pend_q[v]  <= {GHOST_W{1'b0}};
        tile_left_q[v]  <= {GHOST_W{1'b0}};
        tile_slots_q[v] <= 2'd0;
        tile_len0_q[v]  <= {GHOST_W{1'b0}};
        tile_len1_q[v]  <= {GHOST_W{1'b0}};
      end
      round_acc_q <= 1'b0;
      round_first_q <= 1'b0;
      round_voq_q <= {VOQ_W{1'b0}};
      round_mc_q <= 1'b0;
      round_lane_q <= 1'b0;
      round_cnt_q <= {PORT_CNT_W{1'b0}};
      seq_deq_valid <= 1'b0;
      deq_first_q <= 1'b0;
      deq_voq_q <= {VOQ_W{1'b0}};
      seq_deq_mc <= 1'b0;
      deq_lane_q <= 1'b0;
      seq_deq_cnt <= {PORT_CNT_W{1'b0}};
      xpt_row_acc_valid <= 1'b0;
      xpt_row_acc_mc <= 1'b0;
      xpt_row_acc_first <= 1'b0;
      xpt_row_acc_out <= {PORT_W{1'b0}};
      xpt_row_acc_class <= 3'd0;
      xpt_row_acc_len <= 9'd0;
      quiet_q <= QUIET_CYCLES;
    end else begin
      // Row events and the accept, reported a cycle later
      xpt_row_acc_valid <= accept_any;
      xpt_row_acc_mc <= accept_mc_now;
      xpt_row_acc_first <= accept_now && acc_first;
      xpt_row_acc_out <= acc_out;
      xpt_row_acc_class <= accept_mc_now ? {2'b00, sq_accept_lane} : {2'b00, acc_voq[0]};
      xpt_row_acc_len <= {{(9 - GHOST_W) {1'b0}}, tile_len0_q[acc_voq]};
      for (v = 0; v < NUM_VOQ; v = v + 1) begin
        tile_pend_q[v] <= tile_pend_q[v] + (evt_enq_at[v] ? evt_cells : GHOST_ZERO) -
            (acc_at[v] ? GHOST_ONE : GHOST_ZERO);
        if (acc_at[v]) begin
          tile_left_q[v] <= (acc_first ? tile_len0_q[v] : tile_left_q[v]) - 1'b1;
        end
        tile_slots_q[v] <= slots_popped[v] + (evt_len_at[v] ? 2'd1 : 2'd0);
        tile_len0_q[v] <= (evt_len_at[v] && (slots_popped[v] == 2'd0)) ? evt_cells : len0_popped[v];
        if (evt_len_at[v] && (slots_popped[v] == 2'd1)) tile_len1_q[v] <= evt_cells;
      end
      if (accept_any) begin
        round_acc_q   <= 1'b1;
        round_first_q <= accept_now && acc_first;
        round_voq_q   <= acc_voq;
        round_mc_q    <= accept_mc_now;
        round_lane_q  <= sq_accept_lane;
        round_cnt_q   <= mc_cnt;
      end

      // Matching handed over at the end of phase 0, held for a cell time
      if (phase_q == {PHASE_W{1'b0}}) begin
        seq_deq_valid <= round_acc_q;
        deq_first_q <= round_first_q;
        deq_voq_q <= round_voq_q;
        seq_deq_mc <= round_acc_q && round_mc_q;
        deq_lane_q <= round_lane_q;
        seq_deq_cnt <= round_cnt_q;
        round_acc_q <= 1'b0;
      end

      if (accept_any) quiet_q <= {GHOST_W{1'b0}};
      else if (quiet_q < QUIET_CYCLES) quiet_q <= quiet_q + 1'b1;

      // A flush forgets the output's requests, a reinitialization the row's
      for (v = 0; v < NUM_VOQ; v = v + 1) begin
        if (reinit_now || (flush_now && (sq_port == v[VOQ_W-1:1]))) begin
          tile_pend_q[v]  <= {GHOST_W{1'b0}};
          tile_left_q[v]  <= {GHOST_W{1'b0}};
          tile_slots_q[v] <= 2'd0;
        end
      end
    end
  end

  always @(*) begin
    seq_deq_out   = deq_voq_q[VOQ_W-1:1];
    seq_deq_class = {2'b00, seq_deq_mc ? deq_lane_q : deq_voq_q[0]};
  end

  // ------------------------------------------------------------------
  // Multicast admissions: ours retire the packet or give it a fanout of 1
  // to 4 outputs, others only pass by
  // ------------------------------------------------------------------

  reg [1:0] adm_req_q;
  wire admit_ours = sq_admit && adm_req_q[sq_admit_lane] && (MULTICAST != 0) &&
      (sq_retire || !lane_next_q[sq_admit_lane]);
  wire admit_keep = admit_ours && !sq_retire;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) adm_req_q <= 2'b00;
    else adm_req_q <= reinit_now ? 2'b00 : voq_adm_req;
  end

  always @(*) begin
    seq_adm_valid = admit_ours || (sq_admit_other && (sq_other_in != 2'd0));
    seq_adm_in = admit_ours ? 2'd0 : sq_other_in;
    seq_adm_lane = sq_admit_lane;
    seq_adm_retire = !admit_keep;
    seq_adm_cnt = {{(PORT_CNT_W - 2) {1'b0}}, sq_fanout} + 1'b1;
    seq_adm_len = sq_admit_lane ? voq_adm_len[17:9] : voq_adm_len[8:0];
  end

  // Sequencer's lanes: an accept that empties the residue ends the cell, and
  // the last cell hands the lane to the admitted packet behind it
  integer ln;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_act_q  <= 2'b00;
      lane_next_q <= 2'b00;
      for (ln = 0; ln < 2; ln = ln + 1) begin
        lane_cells_q[ln] <= {GHOST_W{1'b0}};
        lane_res_q[ln] <= {PORT_CNT_W{1'b0}};
        lane_fan_q[ln] <= {PORT_CNT_W{1'b0}};
        lane_next_cells_q[ln] <= {GHOST_W{1'b0}};
        lane_next_fan_q[ln] <= {PORT_CNT_W{1'b0}};
      end
    end else if (reinit_now) begin
      lane_act_q  <= 2'b00;
      lane_next_q <= 2'b00;
    end else begin
      for (ln = 0; ln < 2; ln = ln + 1) begin
        reg act;
        reg next;
        act  = lane_act_q[ln];
        next = lane_next_q[ln];
        if (accept_mc_now && (sq_accept_lane == ln)) begin
          if (lane_res_q[ln] != mc_cnt) begin
            lane_res_q[ln] <= lane_res_q[ln] - mc_cnt;
          end else if (lane_cells_q[ln] != GHOST_ONE) begin
            lane_cells_q[ln] <= lane_cells_q[ln] - 1'b1;
            lane_res_q[ln]   <= lane_fan_q[ln];
          end else if (next) begin
            lane_cells_q[ln] <= lane_next_cells_q[ln];
            lane_res_q[ln]   <= lane_next_fan_q[ln];
            lane_fan_q[ln]   <= lane_next_fan_q[ln];
            next = 1'b0;
          end else begin
            act = 1'b0;
          end
        end
        if (admit_keep && (sq_admit_lane == ln)) begin
          if (!act) begin
            act = 1'b1;
            lane_cells_q[ln] <= seq_adm_len[GHOST_W-1:0];
            lane_res_q[ln]   <= seq_adm_cnt;
            lane_fan_q[ln]   <= seq_adm_cnt;
          end else begin
            next = 1'b1;
            lane_next_cells_q[ln] <= seq_adm_len[GHOST_W-1:0];
            lane_next_fan_q[ln]   <= seq_adm_cnt;
          end
        end
        lane_act_q[ln]  <= act;
        lane_next_q[ln] <= next;
      end
    end
  end

  // ------------------------------------------------------------------
  // Ghost counts from the boundary events
  // ------------------------------------------------------------------

  wire reinit = seq_reinit;
  wire alloc_take = ing_alloc && voq_free_valid;
  wire uc_commit = ing_commit && !ing_pkt_mc && !reinit;
  wire mc_commit = ing_commit && ing_pkt_mc && !reinit;
  wire abort_return = ing_abort && !ing_abort_keep && !reinit;
  wire [VOQ_W-1:0] commit_voq = {ing_pkt_dest[PORT_W-1:0], ing_pkt_class[0]};
  wire deq_take = voq_ready && (phase_q == DEQ_PHASE) && seq_deq_valid && !seq_deq_mc;
  wire mc_deq_slot = voq_ready && (phase_q == DEQ_PHASE) && seq_deq_valid && seq_deq_mc;
  wire mc_read = u_dut.mc_take;
  wire mc_done = mc_read && u_dut.mc_deq_done;
  wire [ING_CELL_W-1:0] mc_cell = u_dut.mc_deq_cell;
  wire [VOQ_W-1:0] deq_voq = deq_voq_q;
  wire [ING_CELL_W-1:0] deq_cell = u_dut.deq_cell;
  wire free_start = u_dut.free_start;
  wire [ING_CELL_W-1:0] free_start_cell = u_dut.free_start_cell;
  wire splice_take = u_dut.splice_take;
  wire [VOQ_W-1:0] splice_voq = u_dut.u_queue.flush_voq;
  wire adm_take = u_dut.u_mc.adm_take;
  wire adm_retire = adm_take && seq_adm_retire;
  wire adm_class = seq_adm_lane ? voq_adm_class[3] : 1'b0;
  wire [LEN_W-1:0] adm_len = seq_adm_lane ? voq_adm_len[17:9] : voq_adm_len[8:0];
  wire [ING_CELL_W-1:0] adm_first = u_dut.u_mc.adm_first;
  wire ret_serve = u_dut.u_links.ret_serve;

  // Unicast cells per VOQ, multicast packets per class and their cells,
  // cells between dequeue and release
  reg [GHOST_W-1:0] queued_q[0:NUM_VOQ-1];
  reg [GHOST_W-1:0] mc_pkts_q[0:NUM_CLASSES-1];
  reg [GHOST_W-1:0] mc_cells_q;
  reg [GHOST_W-1:0] reading_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (v = 0; v < NUM_VOQ; v = v + 1) queued_q[v] <= {GHOST_W{1'b0}};
      mc_pkts_q[0] <= {GHOST_W{1'b0}};
      mc_pkts_q[1] <= {GHOST_W{1'b0}};
      mc_cells_q <= {GHOST_W{1'b0}};
      reading_q <= {GHOST_W{1'b0}};
    end else if (reinit) begin
      for (v = 0; v < NUM_VOQ; v = v + 1) queued_q[v] <= {GHOST_W{1'b0}};
      mc_pkts_q[0] <= {GHOST_W{1'b0}};
      mc_pkts_q[1] <= {GHOST_W{1'b0}};
      mc_cells_q <= {GHOST_W{1'b0}};
      reading_q <= {GHOST_W{1'b0}};
    end else begin
      for (v = 0; v < NUM_VOQ; v = v + 1) begin
        queued_q[v] <= queued_q[v] +
            ((uc_commit && (commit_voq == v[VOQ_W-1:0])) ? ing_pkt_cells[GHOST_W-1:0] : GHOST_ZERO) -
            ((deq_take && (deq_voq == v[VOQ_W-1:0])) ? GHOST_ONE : GHOST_ZERO);
        if (splice_take && (splice_voq == v[VOQ_W-1:0])) queued_q[v] <= {GHOST_W{1'b0}};
      end
      mc_pkts_q[0] <= mc_pkts_q[0] + ((mc_commit && !ing_pkt_class[0]) ? GHOST_ONE : GHOST_ZERO) -
          ((adm_take && !adm_class) ? GHOST_ONE : GHOST_ZERO);
      mc_pkts_q[1] <= mc_pkts_q[1] + ((mc_commit && ing_pkt_class[0]) ? GHOST_ONE : GHOST_ZERO) -
          ((adm_take && adm_class) ? GHOST_ONE : GHOST_ZERO);
      mc_cells_q <= mc_cells_q + (mc_commit ? ing_pkt_cells[GHOST_W-1:0] : GHOST_ZERO) -
          (adm_retire ? adm_len[GHOST_W-1:0] : GHOST_ZERO) - (mc_done ? GHOST_ONE : GHOST_ZERO);
      reading_q <= reading_q + ((deq_take || mc_done) ? GHOST_ONE : GHOST_ZERO) -
          (free_start ? GHOST_ONE : GHOST_ZERO);
    end
  end

  // ------------------------------------------------------------------
  // Watched cell
  // ------------------------------------------------------------------

  reg [2:0] w_state_q;
  reg [VOQ_W-1:0] w_voq_q;
  reg [GHOST_W-1:0] w_ahead_q;
  reg [GHOST_W-1:0] w_index_q;
  reg [ING_CELL_W-1:0] w_first_q;
  reg w_class_q;
  reg [GHOST_W-1:0] w_len_q;
  reg w_read_q;

  wire w_alloc = alloc_take && (voq_free_cell == watch);
  wire w_deq_here = deq_take && (w_state_q == W_QUEUED) && (deq_voq == w_voq_q);
  wire w_adm_here = adm_take && (w_state_q == W_MC_QUEUED) && (adm_class == w_class_q);
  wire [ING_CELL_W-1:0] w_pkt_first = pkt_start ? voq_free_cell : pkt_first_q;
  wire [GHOST_W-1:0] commit_before = queued_q[commit_voq] -
      ((deq_take && (deq_voq == commit_voq)) ? GHOST_ONE : GHOST_ZERO);
  wire commit_mc_class = ing_pkt_class[0];
  wire [GHOST_W-1:0] mc_before = mc_pkts_q[commit_mc_class] -
      ((adm_take && (adm_class == commit_mc_class)) ? GHOST_ONE : GHOST_ZERO);

  // The watched cell joins the packet in this cycle or is already in it
  wire w_in_pkt = (w_state_q == W_ARRIVING) || w_alloc;
  wire [GHOST_W-1:0] w_index_now = w_alloc ? {{(GHOST_W - ING_CNT_W) {1'b0}}, pkt_cells_q} :
      w_index_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_state_q <= W_FREE;
      w_voq_q   <= {VOQ_W{1'b0}};
      w_ahead_q <= {GHOST_W{1'b0}};
      w_index_q <= {GHOST_W{1'b0}};
      w_first_q <= {ING_CELL_W{1'b0}};
      w_class_q <= 1'b0;
      w_len_q   <= {GHOST_W{1'b0}};
      w_read_q  <= 1'b0;
    end else if (reinit) begin
      w_state_q <= W_FREE;
      w_read_q  <= 1'b0;
    end else begin
      if (w_alloc) begin
        w_state_q <= W_ARRIVING;
        w_index_q <= w_index_now;
        w_first_q <= w_pkt_first;
      end
      if (w_in_pkt && uc_commit) begin
        w_state_q <= W_QUEUED;
        w_voq_q   <= commit_voq;
        w_ahead_q <= commit_before + w_index_now;
      end else if (w_in_pkt && mc_commit) begin
        w_state_q <= W_MC_QUEUED;
        w_class_q <= commit_mc_class;
        w_ahead_q <= mc_before;
        w_len_q   <= ing_pkt_cells[GHOST_W-1:0];
        w_first_q <= w_pkt_first;
      end else if (w_in_pkt && abort_return) begin
        w_state_q <= W_FREE;
      end
      if (w_deq_here) begin
        if (w_ahead_q == {GHOST_W{1'b0}}) w_state_q <= W_READING;
        else w_ahead_q <= w_ahead_q - 1'b1;
      end
      if ((w_state_q == W_QUEUED) && splice_take && (splice_voq == w_voq_q)) begin
        w_state_q <= W_FREE;
      end
      if ((w_state_q == W_READING) && free_start && (free_start_cell == watch)) begin
        w_state_q <= W_FREE;
        w_read_q  <= 1'b1;
      end
      if (w_adm_here) begin
        if (w_ahead_q != {GHOST_W{1'b0}}) w_ahead_q <= w_ahead_q - 1'b1;
        else if (seq_adm_retire) w_state_q <= W_RETURNING;
        else w_state_q <= W_LANE;
      end
      if ((w_state_q == W_RETURNING) && ret_serve) w_state_q <= W_FREE;
      if ((w_state_q == W_LANE) && mc_done && (mc_cell == watch)) w_state_q <= W_READING;
    end
  end

  // ------------------------------------------------------------------
  // Properties
  // ------------------------------------------------------------------

  // Cells by where they are, summed wide enough never to wrap
  localparam SUM_W = 10;
  localparam [SUM_W-1:0] SUM_CELLS = ING_CELLS;

  function automatic [SUM_W-1:0] wide(input [GHOST_W-1:0] count);
    wide = {{(SUM_W - GHOST_W) {1'b0}}, count};
  endfunction

  reg [SUM_W-1:0] queued_all;
  always @(*) begin
    queued_all = wide(reading_q) + wide(mc_cells_q);
    for (v = 0; v < NUM_VOQ; v = v + 1) queued_all = queued_all + wide(queued_q[v]);
  end

  // Free side: never used, on the free list, and on their way to it
  wire [SUM_W-1:0] never_used = {{(SUM_W - ING_CNT_W) {1'b0}}, u_dut.u_links.never_used_q};
  wire [SUM_W-1:0] listed = {{(SUM_W - ING_CNT_W) {1'b0}}, u_dut.u_links.fl_count_q};
  wire [SUM_W-1:0] pending = {{(SUM_W - 1) {1'b0}}, u_dut.u_links.free_pend_q};
  wire [SUM_W-1:0] returning = u_dut.u_links.ret_pend_q ?
      {{(SUM_W - ING_CNT_W) {1'b0}}, u_dut.u_links.ret_cells_q} : {SUM_W{1'b0}};
  wire [SUM_W-1:0] retiring = u_dut.u_mc.retire_q ?
      {{(SUM_W - LEN_W) {1'b0}}, u_dut.u_mc.retire_cells_q} : {SUM_W{1'b0}};
  wire [SUM_W-1:0] free_all = SUM_CELLS - never_used + listed + pending + returning + retiring;
  wire [SUM_W-1:0] arriving = wide({1'b0, pkt_cells_q});

  a_conserve :
  assert property (@(posedge clk) !rst_n || (free_all + queued_all + arriving == SUM_CELLS));

  // The buffer's own counts agree with the ghost counts
  a_chain_cells :
  assert property (@(posedge clk) !rst_n || (u_dut.u_links.chain_cells_q == pkt_cells_q));
  a_mc_packets :
  assert property (@(posedge clk) !rst_n ||
                   (u_dut.u_mc.q_count_q[0] == mc_pkts_q[0] &&
                    u_dut.u_mc.q_count_q[1] == mc_pkts_q[1]));

  reg queue_counts_ok;
  always @(*) begin
    queue_counts_ok = 1'b1;
    for (v = 0; v < NUM_VOQ; v = v + 1) begin
      if (u_dut.u_queue.cells_q[v*ING_CNT_W+:ING_CNT_W] +
          ((u_dut.u_queue.commit_q && (u_dut.u_queue.commit_voq_q == v[VOQ_W-1:0])) ?
           u_dut.u_queue.commit_len_q[ING_CNT_W-1:0] : {ING_CNT_W{1'b0}}) !=
          queued_q[v][ING_CNT_W-1:0]) begin
        queue_counts_ok = 1'b0;
      end
    end
  end

  a_queue_cells :
  assert property (@(posedge clk) !rst_n || queue_counts_ok);

  // A dequeue finds a cell, a flush takes exactly the cells queued, and a
  // reinitialization reports exactly the cells in use
  a_deq_queued :
  assert property (@(posedge clk) !rst_n || !deq_take || (queued_q[deq_voq] != GHOST_ZERO));
  a_deq_first :
  assert property (@(posedge clk) !rst_n || !deq_take || (u_dut.deq_first == deq_first_q));
  a_flush_cells :
  assert property (@(posedge clk) !rst_n || !splice_take ||
                   (u_dut.splice_cells == queued_q[splice_voq][ING_CNT_W-1:0]));

  reg report_q;
  reg [SUM_W-1:0] report_cells_q;
  wire [SUM_W-1:0] in_use = queued_all + (ing_abort && !ing_abort_keep ? {SUM_W{1'b0}} : arriving);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      report_q <= 1'b0;
      report_cells_q <= {SUM_W{1'b0}};
    end else begin
      report_q <= reinit || splice_take;
      report_cells_q <= reinit ? in_use : wide(queued_q[splice_voq]);
    end
  end

  a_flush_report :
  assert property (@(posedge clk) !rst_n || (report_q ?
                   ((voq_flush_valid == (report_cells_q != {SUM_W{1'b0}})) &&
                    ({{(SUM_W - ING_CNT_W) {1'b0}}, voq_flush_cells} == report_cells_q)) :
                   !voq_flush_valid));
  a_flush_bound :
  assert property (@(posedge clk) !rst_n || (flush_age_q != FLUSH_BOUND - 1) ||
                   !u_dut.u_queue.flush_busy_q);

  // The tile is never given a third length
  a_len_slot :
  assert property (@(posedge clk) !rst_n || !voq_evt_valid || !voq_evt_len ||
                   (slots_popped[evt_voq] != 2'd2));

  // Exclusive ownership: the watched cell is handed out only while free,
  // leaves its queue only at its turn and is released once per read
  a_alloc_free :
  assert property (@(posedge clk) !rst_n || !w_alloc || (w_state_q == W_FREE));
  a_deq_order :
  assert property (@(posedge clk) !rst_n || !deq_take ||
                   ((deq_cell == watch) == (w_deq_here && (w_ahead_q == GHOST_ZERO))));
  a_release_once :
  assert property (@(posedge clk) !rst_n || !free_start || (free_start_cell != watch) ||
                   (w_state_q == W_READING));
  a_adm_order :
  assert property (@(posedge clk) !rst_n || !w_adm_here ||
                   ((adm_first == w_first_q) == (w_ahead_q == GHOST_ZERO)));
  a_adm_len :
  assert property (@(posedge clk) !rst_n || !w_adm_here || (w_ahead_q != GHOST_ZERO) ||
                   (adm_len[GHOST_W-1:0] == w_len_q));

  // Read, drain and flush invariants
  wire [1:0] read_held = ((u_dut.dq_valid_q && u_dut.dq_free_q && phase_q[1]) ? 2'd1 : 2'd0) +
      ((u_dut.u_read.rd_busy_q && u_dut.u_read.rd_free_q) ? 2'd1 : 2'd0);

  a_read_count :
  assert property (@(posedge clk) !rst_n || (reading_q == {{(GHOST_W - 2) {1'b0}}, read_held}));
  a_read_phase :
  assert property (@(posedge clk) !rst_n || !u_dut.u_read.rd_busy_q ||
                   (!phase_q[1] && (u_dut.u_read.rd_word_q == 1'b1)));
  a_deq_unicast :
  assert property (@(posedge clk) !rst_n || !u_dut.dq_valid_q ||
                   ((u_dut.dq_uc_q || (MULTICAST != 0)) && (u_dut.dq_free_q || !u_dut.dq_uc_q)));

  // A multicast dequeue finds its lane active
  a_mc_deq_lane :
  assert property (@(posedge clk) !rst_n || !mc_deq_slot || u_dut.mc_deq_ok);
  a_free_pend_phase :
  assert property (@(posedge clk) !rst_n || !u_dut.u_links.free_pend_q || phase_q[1]);
  a_pkt_state :
  assert property (@(posedge clk) !rst_n ||
                   (pkt_open_q ? (pkt_cells_q != {ING_CNT_W{1'b0}}) :
                    ((pkt_cells_q == {ING_CNT_W{1'b0}}) && !pkt_done_q)));
  a_never_used_range :
  assert property (@(posedge clk) !rst_n || (u_dut.u_links.never_used_q <= ING_CELLS));
  // Nothing of a flushed output is accepted, dequeued or committed
  wire [PORT_W-1:0] flush_port = u_dut.u_queue.flush_port_q;
  wire flush_port_busy = (round_acc_q && !round_mc_q && (round_voq_q[VOQ_W-1:1] == flush_port)) ||
      (seq_deq_valid && !seq_deq_mc && (deq_voq_q[VOQ_W-1:1] == flush_port)) ||
      (u_dut.u_queue.commit_q && (u_dut.u_queue.commit_voq_q[VOQ_W-1:1] == flush_port)) ||
      (tile_pend_q[{flush_port, 1'b0}] != GHOST_ZERO) ||
      (tile_pend_q[{flush_port, 1'b1}] != GHOST_ZERO);

  a_flush_port_off :
  assert property (@(posedge clk) !rst_n || !u_dut.u_queue.flush_busy_q ||
                   (!port_en_q[flush_port] && !port_en_seen_q[flush_port] && !flush_idle &&
                    !flush_port_busy));
  a_accept_enabled :
  assert property (@(posedge clk) !rst_n ||
                   ((!round_acc_q || round_mc_q || ((off_age_q[round_voq_q[VOQ_W-1:1]] <= 6'd3) &&
                                                    (phase_q != DEQ_PHASE))) &&
                    (!seq_deq_valid || seq_deq_mc || (off_age_q[deq_voq_q[VOQ_W-1:1]] <= 6'd7))));
  a_drain_quiet :
  assert property (@(posedge clk) !rst_n ||
                   ((!round_acc_q || (quiet_q <= 6'd3)) && (!seq_deq_valid || (quiet_q <= 6'd7)) &&
                    (!seq_deq_valid || (phase_q != DEQ_PHASE) || (quiet_q <= 6'd4)) &&
                    (!(u_dut.dq_valid_q || u_dut.u_read.rd_busy_q || (reading_q != GHOST_ZERO)) ||
                     (quiet_q <= 6'd8))));
  a_ready :
  assert property (@(posedge clk) !rst_n || !ready_seen_q || voq_ready);
  // Cells of a VOQ are in the tile, accepted, or on their way to it, except
  // while their output is flushed
  reg tile_counts_ok;
  reg [SUM_W-1:0] tile_expected;
  reg commit_here;
  reg event_here;
  reg accept_here;
  reg deq_here;
  always @(*) begin
    tile_counts_ok = 1'b1;
    for (v = 0; v < NUM_VOQ; v = v + 1) begin
      commit_here = u_dut.u_queue.commit_q && (u_dut.u_queue.commit_voq_q == v[VOQ_W-1:0]);
      event_here = voq_evt_valid && voq_evt_enq && (evt_voq == v[VOQ_W-1:0]);
      accept_here = round_acc_q && !round_mc_q && (round_voq_q == v[VOQ_W-1:0]);
      deq_here = seq_deq_valid && !seq_deq_mc && (phase_q == DEQ_PHASE) &&
          (deq_voq_q == v[VOQ_W-1:0]);
      tile_expected = wide(tile_pend_q[v]) + wide({{(GHOST_W - 1) {1'b0}}, accept_here}) +
          wide({{(GHOST_W - 1) {1'b0}}, deq_here});
      if (commit_here)
        tile_expected = tile_expected + wide(u_dut.u_queue.commit_len_q[GHOST_W-1:0]);
      if (event_here) tile_expected = tile_expected + wide(evt_cells);
      if ((wide(
              queued_q[v]
          ) != tile_expected) &&
              !(u_dut.u_queue.flush_busy_q && (u_dut.u_queue.flush_port_q == v[VOQ_W-1:1]))) begin
        tile_counts_ok = 1'b0;
      end
    end
  end

  a_tile_pending :
  assert property (@(posedge clk) !rst_n || tile_counts_ok);
  a_no_broken :
  assert property (@(posedge clk) !rst_n || !u_dut.u_links.broken_q);

  generate
    if (MULTICAST == 0) begin : g_unicast
      a_mc_idle :
      assert property (@(posedge clk) !rst_n ||
                       (!u_dut.u_mc.retire_q && !u_dut.u_links.ret_pend_q &&
                        (u_dut.u_mc.job_head_q == 2'b00) && (u_dut.u_mc.act_valid_q == 2'b00) &&
                        (u_dut.u_mc.wait_count_q[0] == 2'd0) &&
                        (u_dut.u_mc.wait_count_q[1] == 2'd0) && (mc_cells_q == GHOST_ZERO) && !pkt_mc_q &&
                        (u_dut.u_mc.q_count_q[0] == {ING_CNT_W{1'b0}}) && (u_dut.u_mc.q_count_q[1] == {ING_CNT_W{1'b0}}) &&
                        (u_dut.u_mc.return_cells_q == {ING_CNT_W{1'b0}})));
    end
  endgenerate

  // Environment reaches the interesting states
  c_reuse :
  cover property (@(posedge clk) rst_n && w_alloc && !u_dut.u_links.alloc_from_new);
  c_reuse_read :
  cover property (@(posedge clk) rst_n && w_alloc && w_read_q);
  c_flush :
  cover property (@(posedge clk) rst_n && splice_take && (w_state_q == W_QUEUED));
  c_reinit :
  cover property (@(posedge clk) rst_n && reinit && (w_state_q == W_QUEUED));
  c_retire :
  cover property (@(posedge clk) rst_n && (w_state_q == W_RETURNING) && ret_serve);
  c_mc_read :
  cover property (@(posedge clk) rst_n && (w_state_q == W_LANE) && mc_done && (mc_cell == watch));
  c_mc_split :
  cover property (@(posedge clk) rst_n && mc_read && !u_dut.mc_deq_done);
  c_free_abort :
  cover property (@(posedge clk) rst_n && u_dut.u_links.free_pend_q && abort_return && !alloc_take);

endmodule
