// Input buffer manager: shared cell buffer, linked-list VOQs, free list and dequeue.
// The ingress writes words in even phases and the dequeue reads them in odd
// phases. Cells of the packet in progress are chained as they are allocated
// and a commit links the packet behind its queue's tail, so an abort or a
// flush hands a whole chain to the free list in one link write. The links
// and free list are in sxb_voq_links, the per-VOQ state in sxb_voq_queue and
// the read-out in sxb_voq_read.
module sxb_voq #(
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
    input wire [$clog2(CELL_BEATS)-1:0] seq_phase,

    // Ingress
    input wire ing_alloc,
    input wire ing_alloc_first,
    input wire [2:0] ing_alloc_class,
    input wire ing_wr_valid,
    input wire [$clog2(ING_CELLS)-1:0] ing_wr_cell,
    input wire [$clog2(CELL_BEATS / 2)-1:0] ing_wr_word,
    input wire [(2 * DATA_W)-1:0] ing_wr_data,
    input wire ing_hdr_we,
    input wire [$clog2(ING_CELLS)-1:0] ing_hdr_cell,
    input wire [41:0] ing_hdr_data,
    input wire ing_commit,
    input wire ing_abort,
    input wire ing_abort_keep,
    input wire ing_pkt_mc,
    input wire [7:0] ing_pkt_dest,
    input wire [2:0] ing_pkt_class,
    input wire [8:0] ing_pkt_cells,

    // Buffer state
    output wire voq_ready,
    output wire voq_free_valid,
    output wire [$clog2(ING_CELLS)-1:0] voq_free_cell,
    output wire voq_free_next_valid,
    output wire [$clog2(ING_CELLS)-1:0] voq_free_next_cell,
    output wire [NUM_CLASSES * ($clog2(ING_CELLS + 1))-1:0] voq_class_cells,
    output wire voq_wr_ready,

    // Tile row events
    output wire voq_evt_valid,
    output wire voq_evt_enq,
    output wire voq_evt_len,
    output wire [$clog2(RADIX)-1:0] voq_evt_out,
    output wire [2:0] voq_evt_class,
    output wire [8:0] voq_evt_cells,

    // Multicast admission
    output wire [1:0] voq_adm_req,
    output wire [5:0] voq_adm_class,
    output wire [15:0] voq_adm_group,
    output wire [17:0] voq_adm_len,
    input wire seq_adm_valid,
    input wire [$clog2(RADIX)-1:0] seq_adm_in,
    input wire seq_adm_lane,
    input wire [$clog2(RADIX + 1)-1:0] seq_adm_cnt,
    input wire [8:0] seq_adm_len,
    input wire seq_adm_retire,

    // Dequeue command for this cell time
    input wire seq_deq_valid,
    input wire seq_deq_mc,
    input wire [2:0] seq_deq_class,
    input wire [$clog2(RADIX)-1:0] seq_deq_out,
    input wire [$clog2(RADIX + 1)-1:0] seq_deq_cnt,

    // Row accept report, one cycle after the accept
    input wire xpt_row_acc_valid,
    input wire xpt_row_acc_mc,
    input wire xpt_row_acc_first,
    input wire [$clog2(RADIX)-1:0] xpt_row_acc_out,
    input wire [2:0] xpt_row_acc_class,
    input wire [8:0] xpt_row_acc_len,

    // Crossbar input
    output wire voq_xb_valid,
    output wire voq_xb_sop,
    output wire [DATA_W-1:0] voq_xb_data,
    output wire [41:0] voq_xb_hdr,

    // Flush and reinitialization
    input wire seq_reinit,
    input wire seq_flush_valid,
    input wire [$clog2(RADIX)-1:0] seq_flush_port,
    input wire [5:0] xpt_row_flush_adj,
    output wire voq_reinit_req,

    // Errors and statistics
    output wire [2:0] voq_ecc_corr_cnt,
    output wire [2:0] voq_ecc_corr_mem,
    output wire [10:0] voq_ecc_corr_addr,
    output wire [2:0] voq_ecc_uncorr_cnt,
    output wire [2:0] voq_ecc_uncorr_mem,
    output wire [10:0] voq_ecc_uncorr_addr,
    output wire voq_flush_valid,
    output wire [$clog2(ING_CELLS + 1)-1:0] voq_flush_cells,
    output wire voq_mc_retire
);

  `include "sxb_consts.vh"
  `include "sxb_defs.vh"

  // VOQ index is {output, class}
  localparam CLS_IDX_W = (NUM_CLASSES > 1) ? $clog2(NUM_CLASSES) : 1;
  localparam VOQ_W = PORT_W + CLS_IDX_W;

  // Memory shapes
  localparam DATA_ADDR_W = ING_CELL_W + WORD_IDX_W;

  localparam [PHASE_W-1:0] DEQ_PHASE = 1;
  localparam [PHASE_W-1:0] READ_PHASE = 3;
  localparam [ING_CNT_W-1:0] CELL_NONE = 0;

  // Ready after reset
  reg ready_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  // Own phase counter, reset with the block like the sequencer's, so the
  // broadcast phase drives no logic here. The checker holds them equal.
  reg [PHASE_W-1:0] phase_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= {PHASE_W{1'b0}};
    end else begin
      phase_q <= phase_q + 1'b1;
    end
  end

  // The ingress takes a word from its queue while this is set, in an even
  // phase, and presents it in the odd phase after. We encode it there and
  // write it from a register in the next even phase.
  reg wr_ready_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ready_q <= 1'b0;
    end else begin
      wr_ready_q <= phase_q[0];
    end
  end

  assign voq_ready = ready_q;
  assign voq_wr_ready = wr_ready_q;

  // A reinitialization empties the buffer in one cycle. Whatever else
  // happens in that cycle is dropped with it.
  wire reinit = seq_reinit;

  // ------------------------------------------------------------------
  // Cell links and free list
  // ------------------------------------------------------------------

  wire ecc_broken;
  wire ecc_draining;
  wire [ING_CELL_W-1:0] chain_head_now;
  wire [ING_CELL_W-1:0] chain_tail_now;
  wire chain_we;
  wire [ING_CELL_W-1:0] chain_addr;
  wire [ING_CELL_W-1:0] chain_next;
  wire free_start;
  wire [ING_CELL_W-1:0] free_start_cell;
  wire [CLASS_W-1:0] free_start_class;
  wire [ING_CELL_W-1:0] rd_cell_q;
  wire [ING_CELL_W-1:0] deq_next;
  wire deq_link_single;
  wire deq_link_double;
  wire mc_retire;
  wire [ING_CELL_W-1:0] mc_retire_first;
  wire [ING_CELL_W-1:0] mc_retire_tail;
  wire [LEN_W-1:0] mc_retire_cells;
  wire [CLASS_W-1:0] mc_retire_class;
  wire ret_pend_q;
  wire splice_valid;
  wire [ING_CELL_W-1:0] splice_head;
  wire [ING_CELL_W-1:0] splice_tail;
  wire [ING_CNT_W-1:0] splice_cells;
  wire [CLASS_W-1:0] splice_class;
  wire splice_take;
  wire [ING_CNT_W-1:0] in_use;
  wire fl_link_single;
  wire fl_link_double;
  wire [ING_CELL_W-1:0] fl_head;

  sxb_voq_links #(
      .RADIX(RADIX),
      .DATA_W(DATA_W),
      .CELL_BEATS(CELL_BEATS),
      .NUM_CLASSES(NUM_CLASSES),
      .ITERATIONS(ITERATIONS),
      .ING_CELLS(ING_CELLS),
      .EGR_CELLS(EGR_CELLS),
      .MAX_PKT_BYTES(MAX_PKT_BYTES)
  ) u_links (
      .clk(clk),
      .rst_n(rst_n),
      .ready(ready_q),
      .reinit(reinit),
      .ecc_broken(ecc_broken),
      .ing_alloc(ing_alloc),
      .ing_alloc_first(ing_alloc_first),
      .ing_alloc_class(ing_alloc_class),
      .ing_commit(ing_commit),
      .ing_abort(ing_abort),
      .ing_abort_keep(ing_abort_keep),
      .free_valid(voq_free_valid),
      .free_cell(voq_free_cell),
      .free_next_valid(voq_free_next_valid),
      .free_next_cell(voq_free_next_cell),
      .chain_head(chain_head_now),
      .chain_tail(chain_tail_now),
      .chain_we(chain_we),
      .chain_addr(chain_addr),
      .chain_next(chain_next),
      .free_start(free_start),
      .free_start_cell(free_start_cell),
      .free_start_class(free_start_class),
      .rd_cell(rd_cell_q),
      .deq_next(deq_next),
      .deq_link_single(deq_link_single),
      .deq_link_double(deq_link_double),
      .retire(mc_retire),
      .retire_first(mc_retire_first),
      .retire_tail(mc_retire_tail),
      .retire_cells(mc_retire_cells),
      .retire_class(mc_retire_class),
      .ret_pend(ret_pend_q),
      .splice_valid(splice_valid),
      .splice_head(splice_head),
      .splice_tail(splice_tail),
      .splice_cells(splice_cells),
      .splice_class(splice_class),
      .splice_take(splice_take),
      .class_cells(voq_class_cells),
      .in_use(in_use),
      .fl_link_single(fl_link_single),
      .fl_link_double(fl_link_double),
      .fl_head(fl_head)
  );

  // ------------------------------------------------------------------
  // Unicast queues
  // ------------------------------------------------------------------

  wire uc_commit = ing_commit && !ing_pkt_mc && !reinit;
  wire [VOQ_W-1:0] deq_voq = {seq_deq_out, seq_deq_class[CLS_IDX_W-1:0]};
  wire deq_slot = ready_q && (phase_q == DEQ_PHASE) && seq_deq_valid;
  wire deq_take = deq_slot && !seq_deq_mc;
  wire mc_deq_ok;
  wire mc_take = deq_slot && seq_deq_mc && mc_deq_ok;
  wire deq_first;
  wire [ING_CELL_W-1:0] deq_cell;
  wire uc_acc_valid = xpt_row_acc_valid && !xpt_row_acc_mc;
  wire release_valid = uc_acc_valid && xpt_row_acc_first;
  wire [VOQ_W-1:0] release_voq = {xpt_row_acc_out, xpt_row_acc_class[CLS_IDX_W-1:0]};

  // The first flag and the reserved length of a unicast cell come from its
  // accept report, not from the header or packet-length words, which can
  // break after the tile took its copy. Every unicast dequeue is reported
  // in the round before it and after the dequeue before it, so one register
  // of each is enough and a flush or reinitialization needs no clear.
  reg acc_first_q;
  reg [LEN_W-1:0] acc_len_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_first_q <= 1'b0;
      acc_len_q   <= {LEN_W{1'b0}};
    end else if (uc_acc_valid) begin
      acc_first_q <= xpt_row_acc_first;
      if (xpt_row_acc_first) acc_len_q <= xpt_row_acc_len;
    end
  end

  assign deq_first = acc_first_q;

  wire flush_busy;
  wire [VOQ_W-1:0] evt_voq;
  wire [1:0] pend_single_cnt;
  wire [1:0] pend_double_cnt;
  wire [ING_CELL_W-1:0] pend_addr;
  wire deq_len_single;
  wire deq_len_double;
  wire hdr_check;
  wire hdr_link_used;
  reg [VOQ_W-1:0] rd_voq_q;
  reg rd_uc_q;

  sxb_voq_queue #(
      .RADIX(RADIX),
      .DATA_W(DATA_W),
      .CELL_BEATS(CELL_BEATS),
      .NUM_CLASSES(NUM_CLASSES),
      .ITERATIONS(ITERATIONS),
      .ING_CELLS(ING_CELLS),
      .EGR_CELLS(EGR_CELLS),
      .MAX_PKT_BYTES(MAX_PKT_BYTES),
      .VOQ_W(VOQ_W)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .clear(reinit),
      .commit(uc_commit),
      .commit_voq({ing_pkt_dest[PORT_W-1:0], ing_pkt_class[CLS_IDX_W-1:0]}),
      .commit_first(chain_head_now),
      .commit_tail(chain_tail_now),
      .commit_cells(ing_pkt_cells),
      .chain_we(chain_we),
      .chain_addr(chain_addr),
      .chain_next(chain_next),
      .release_valid(release_valid),
      .release_voq(release_voq),
      .deq_take(deq_take),
      .deq_voq(deq_voq),
      .deq_first(deq_first),
      .deq_cell(deq_cell),
      .hdr_valid(hdr_check && rd_uc_q),
      .hdr_voq(rd_voq_q),
      .hdr_next(deq_next),
      .hdr_next_bad(deq_link_double),
      .hdr_link_used(hdr_link_used),
      .draining(ecc_draining),
      .flush_start(seq_flush_valid && !reinit),
      .flush_port(seq_flush_port),
      .flush_busy(flush_busy),
      .splice_valid(splice_valid),
      .splice_head(splice_head),
      .splice_tail(splice_tail),
      .splice_cells(splice_cells),
      .splice_class(splice_class),
      .splice_take(splice_take),
      .evt_valid(voq_evt_valid),
      .evt_enq(voq_evt_enq),
      .evt_len(voq_evt_len),
      .evt_voq(evt_voq),
      .evt_cells(voq_evt_cells),
      .pend_single_cnt(pend_single_cnt),
      .pend_double_cnt(pend_double_cnt),
      .pend_addr(pend_addr),
      .deq_len_single(deq_len_single),
      .deq_len_double(deq_len_double)
  );

  wire [CLS_IDX_W-1:0] evt_class_idx = evt_voq[CLS_IDX_W-1:0];

  assign voq_evt_out   = evt_voq[VOQ_W-1:CLS_IDX_W];
  assign voq_evt_class = {{(CLASS_W - CLS_IDX_W) {1'b0}}, evt_class_idx};

  // ------------------------------------------------------------------
  // Dequeue command
  // ------------------------------------------------------------------

  wire mc_deq_first;
  wire mc_deq_done;
  wire [ING_CELL_W-1:0] mc_deq_cell;
  wire [LEN_W-1:0] mc_deq_len;
  reg dq_valid_q;
  reg dq_first_q;
  reg dq_uc_q;
  reg dq_free_q;
  reg [CLASS_W-1:0] dq_class_q;
  reg [VOQ_W-1:0] dq_voq_q;
  reg [ING_CELL_W-1:0] dq_cell_q;
  reg [LEN_W-1:0] dq_len_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dq_valid_q <= 1'b0;
      dq_first_q <= 1'b0;
      dq_uc_q <= 1'b0;
      dq_free_q <= 1'b0;
      dq_class_q <= {CLASS_W{1'b0}};
      dq_voq_q <= {VOQ_W{1'b0}};
      dq_cell_q <= {ING_CELL_W{1'b0}};
      dq_len_q <= {LEN_W{1'b0}};
    end else if (phase_q == DEQ_PHASE) begin
      dq_valid_q <= deq_take || mc_take;
      dq_uc_q <= deq_take;
      dq_class_q <= seq_deq_class;
      dq_voq_q <= deq_voq;
      if (deq_take) begin
        dq_first_q <= deq_first;
        dq_free_q  <= 1'b1;
        dq_cell_q  <= deq_cell;
        dq_len_q   <= acc_len_q;
      end else begin
        dq_first_q <= mc_deq_first;
        dq_free_q  <= mc_deq_done;
        dq_cell_q  <= mc_deq_cell;
        dq_len_q   <= mc_deq_len;
      end
    end
  end

  // Read-out: words in odd slots from phase 3, beats to the crossbar
  wire rd_start = dq_valid_q && (phase_q == READ_PHASE);
  wire rd_now;
  wire [DATA_ADDR_W-1:0] rdata_addr_q;
  wire data_single;
  wire data_double;
  wire hdr_single;
  wire hdr_double;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_voq_q <= {VOQ_W{1'b0}};
      rd_uc_q  <= 1'b0;
    end else if (rd_start) begin
      rd_voq_q <= dq_voq_q;
      rd_uc_q  <= dq_uc_q;
    end
  end

  sxb_voq_read #(
      .PORT_ID(PORT_ID),
      .RADIX(RADIX),
      .DATA_W(DATA_W),
      .CELL_BEATS(CELL_BEATS),
      .NUM_CLASSES(NUM_CLASSES),
      .ITERATIONS(ITERATIONS),
      .ING_CELLS(ING_CELLS),
      .EGR_CELLS(EGR_CELLS),
      .MAX_PKT_BYTES(MAX_PKT_BYTES)
  ) u_read (
      .clk(clk),
      .rst_n(rst_n),
      .seq_phase(phase_q),
      .wr_en(ing_wr_valid),
      .wr_cell(ing_wr_cell),
      .wr_word(ing_wr_word),
      .wr_data(ing_wr_data),
      .hdr_we(ing_hdr_we),
      .hdr_cell(ing_hdr_cell),
      .hdr_data(ing_hdr_data),
      .cmd_start(rd_start),
      .cmd_first(dq_first_q),
      .cmd_mc(!dq_uc_q),
      .cmd_free(dq_free_q),
      .cmd_class(dq_class_q),
      .cmd_cell(dq_cell_q),
      .cmd_len(dq_len_q),
      .rd_strobe(rd_now),
      .rd_cell(rd_cell_q),
      .rd_addr(rdata_addr_q),
      .free_valid(free_start),
      .free_cell(free_start_cell),
      .free_class(free_start_class),
      .hdr_valid(hdr_check),
      .broken(ecc_broken || ecc_draining),
      .data_single(data_single),
      .data_double(data_double),
      .hdr_single(hdr_single),
      .hdr_double(hdr_double),
      .xb_valid(voq_xb_valid),
      .xb_sop(voq_xb_sop),
      .xb_data(voq_xb_data),
      .xb_hdr(voq_xb_hdr)
  );

  // ------------------------------------------------------------------
  // ECC events
  // ------------------------------------------------------------------

  // Multicast record errors and cells on their way back
  wire [1:0] mc_ecc_corr_cnt;
  wire [ING_CELL_W-1:0] mc_ecc_corr_addr;
  wire [1:0] mc_ecc_uncorr_cnt;
  wire [ING_CELL_W-1:0] mc_ecc_uncorr_addr;
  wire [ING_CNT_W-1:0] mc_return_cells;

  // Only words whose contents are used are checked. The link of the free
  // list tail, the link of a last cell with nothing queued behind it and the
  // packet link of the newest packet hold no value.
  wire [ING_CELL_W-1:0] rd_cell_addr = rdata_addr_q[DATA_ADDR_W-1:WORD_IDX_W];
  wire mc_link_used;
  wire deq_link_check = rd_uc_q ? hdr_link_used : mc_link_used;

  sxb_voq_ecc #(
      .ING_CELLS  (ING_CELLS),
      .DATA_ADDR_W(DATA_ADDR_W)
  ) u_ecc (
      .clk(clk),
      .rst_n(rst_n),
      .reinit(reinit),
      .data_single(data_single),
      .data_double(data_double),
      .data_addr(rdata_addr_q),
      .deq_link_single(deq_link_check && deq_link_single),
      .deq_link_double(deq_link_check && deq_link_double),
      .deq_link_addr(rd_cell_addr),
      .fl_link_single(fl_link_single),
      .fl_link_double(fl_link_double),
      .fl_link_addr(fl_head),
      .hdr_single(hdr_check && hdr_single),
      .hdr_double(hdr_check && hdr_double),
      .hdr_addr(rd_cell_addr),
      .pend_single_cnt(pend_single_cnt),
      .pend_double_cnt(pend_double_cnt),
      .pend_addr(pend_addr),
      .deq_len_single(deq_len_single),
      .deq_len_double(deq_len_double),
      .deq_len_addr(deq_cell),
      .mc_single_cnt(mc_ecc_corr_cnt),
      .mc_single_addr(mc_ecc_corr_addr),
      .mc_double_cnt(mc_ecc_uncorr_cnt),
      .mc_double_addr(mc_ecc_uncorr_addr),
      .broken(ecc_broken),
      .draining(ecc_draining),
      .corr_cnt(voq_ecc_corr_cnt),
      .corr_mem(voq_ecc_corr_mem),
      .corr_addr(voq_ecc_corr_addr),
      .uncorr_cnt(voq_ecc_uncorr_cnt),
      .uncorr_mem(voq_ecc_uncorr_mem),
      .uncorr_addr(voq_ecc_uncorr_addr),
      .reinit_req(voq_reinit_req)
  );

  // ------------------------------------------------------------------
  // Multicast queues and lanes
  // ------------------------------------------------------------------

  wire mc_commit = ing_commit && ing_pkt_mc && !reinit;
  wire mc_retire_count;

  sxb_voq_mc #(
      .PORT_ID(PORT_ID),
      .RADIX(RADIX),
      .DATA_W(DATA_W),
      .CELL_BEATS(CELL_BEATS),
      .NUM_CLASSES(NUM_CLASSES),
      .ITERATIONS(ITERATIONS),
      .ING_CELLS(ING_CELLS),
      .EGR_CELLS(EGR_CELLS),
      .MAX_PKT_BYTES(MAX_PKT_BYTES)
  ) u_mc (
      .clk(clk),
      .rst_n(rst_n),
      .commit(mc_commit),
      .commit_first(chain_head_now),
      .commit_tail(chain_tail_now),
      .commit_cells(ing_pkt_cells),
      .commit_class(ing_pkt_class),
      .commit_group(ing_pkt_dest),
      .adm_block(ret_pend_q || mc_retire || seq_adm_valid),
      .adm_req(voq_adm_req),
      .adm_class(voq_adm_class),
      .adm_group(voq_adm_group),
      .adm_len(voq_adm_len),
      .seq_adm_valid(seq_adm_valid),
      .seq_adm_in(seq_adm_in),
      .seq_adm_lane(seq_adm_lane),
      .seq_adm_cnt(seq_adm_cnt),
      .seq_adm_len(seq_adm_len),
      .seq_adm_retire(seq_adm_retire),
      .retire_ready(!ret_pend_q),
      .retire(mc_retire),
      .retire_count(mc_retire_count),
      .retire_first(mc_retire_first),
      .retire_tail(mc_retire_tail),
      .retire_cells(mc_retire_cells),
      .retire_class(mc_retire_class),
      .deq_slot(ready_q && (phase_q == DEQ_PHASE)),
      .deq_take(mc_take),
      .deq_class(seq_deq_class),
      .deq_cnt(seq_deq_cnt),
      .deq_cell(mc_deq_cell),
      .deq_first(mc_deq_first),
      .deq_len(mc_deq_len),
      .deq_done(mc_deq_done),
      .deq_ok(mc_deq_ok),
      .hdr_valid(hdr_check),
      .hdr_next(deq_next),
      .hdr_next_bad(deq_link_double),
      .hdr_link_used(mc_link_used),
      .draining(ecc_draining),
      .seq_reinit(seq_reinit),
      .seq_flush_valid(seq_flush_valid),
      .xpt_row_flush_adj(xpt_row_flush_adj),
      .return_cells(mc_return_cells),
      .ecc_corr_cnt(mc_ecc_corr_cnt),
      .ecc_corr_addr(mc_ecc_corr_addr),
      .ecc_uncorr_cnt(mc_ecc_uncorr_cnt),
      .ecc_uncorr_addr(mc_ecc_uncorr_addr)
  );

  assign voq_mc_retire = mc_retire_count;

  // ------------------------------------------------------------------
  // Flushed cells
  // ------------------------------------------------------------------

  // The links count every cell that is not free, multicast cells included.
  // Like the chain the links hold for return, the multicast chains still
  // queued for it are left out.
  wire [ING_CNT_W-1:0] reinit_cells = in_use - mc_return_cells;

  // The reinitialization count goes out a cycle later than a flush, because
  // the ingress reports a packet it dropped in the reinitialization cycle
  // only in the cycle after, and its cells are not to be counted.
  reg reinit_count_q;
  reg [ING_CNT_W-1:0] reinit_cells_q;
  reg flush_valid_q;
  reg [ING_CNT_W-1:0] flush_cells_q;

  wire [LEN_W+ING_CNT_W-1:0] late_cells_wide = {{ING_CNT_W{1'b0}}, ing_pkt_cells};
  wire late_abort = reinit_count_q && ing_abort && !ing_abort_keep;
  wire [ING_CNT_W-1:0] reinit_report = reinit_cells_q -
      (late_abort ? late_cells_wide[ING_CNT_W-1:0] : CELL_NONE);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reinit_count_q <= 1'b0;
      reinit_cells_q <= CELL_NONE;
      flush_valid_q  <= 1'b0;
      flush_cells_q  <= CELL_NONE;
    end else begin
      reinit_count_q <= reinit;
      if (reinit) begin
        reinit_cells_q <= reinit_cells;
      end
      flush_valid_q <= reinit_count_q ? (reinit_report != CELL_NONE) : splice_take;
      flush_cells_q <= reinit_count_q ? reinit_report : splice_cells;
    end
  end

  assign voq_flush_valid = flush_valid_q;
  assign voq_flush_cells = flush_cells_q;

  wire unused_ok = &{
    1'b0,
    rd_now,
    seq_phase,
    late_cells_wide[LEN_W+ING_CNT_W-1:ING_CNT_W],
    flush_busy,
    xpt_row_acc_class,
    ITERATIONS[0],
    EGR_CELLS[0],
    MAX_PKT_BYTES[0]
  };

endmodule
