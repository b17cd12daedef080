// Input buffer manager: shared cell buffer, linked-list VOQs, free list and dequeue.
// The ingress writes words in even phases and the dequeue reads them in odd
// phases. Cells of the packet in progress are chained as they are allocated,
// so a commit only links the packet into its VOQ and an abort returns the
// whole chain to the free list in one link write. The per-VOQ state and the
// row events are in sxb_voq_queue, the read-out in sxb_voq_read.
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
    input wire seq_adm_retire,

    // Dequeue command for this cell time
    input wire seq_deq_valid,
    input wire seq_deq_mc,
    input wire [2:0] seq_deq_class,
    input wire [$clog2(RADIX)-1:0] seq_deq_out,
    input wire [$clog2(RADIX + 1)-1:0] seq_deq_cnt,

    // Crossbar input
    output wire voq_xb_valid,
    output wire voq_xb_sop,
    output wire [DATA_W-1:0] voq_xb_data,
    output wire [41:0] voq_xb_hdr,

    // Flush and reinitialization
    input wire seq_reinit,
    input wire seq_flush_valid,
    input wire [$clog2(RADIX)-1:0] seq_flush_port,
    output wire voq_reinit_req,

    // Errors and statistics
    output wire voq_ecc_corr,
    output wire voq_ecc_uncorr,
    output wire [2:0] voq_ecc_mem,
    output wire [10:0] voq_ecc_addr,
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
  localparam LINK_CHECK_W = $clog2(ING_CELL_W + $clog2(ING_CELL_W) + 1) + 1;
  localparam LINK_W = ING_CELL_W + LINK_CHECK_W;

  localparam [PHASE_W-1:0] DEQ_PHASE = 1;
  localparam [PHASE_W-1:0] READ_PHASE = 3;
  localparam [31:0] CELLS_32 = ING_CELLS;
  localparam [ING_CNT_W-1:0] CELLS_ALL = CELLS_32[ING_CNT_W-1:0];
  localparam [ING_CNT_W-1:0] CELL_ONE = 1;
  localparam [ING_CNT_W-1:0] CELL_NONE = 0;

  integer cls;

  // Ready after reset
  reg ready_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  assign voq_ready = ready_q;
  assign voq_wr_ready = ready_q && !seq_phase[0];

  // ------------------------------------------------------------------
  // Cell links, SECDED per entry
  // ------------------------------------------------------------------

  reg [LINK_W-1:0] link_mem[0:ING_CELLS-1];
  reg link_we;
  reg [ING_CELL_W-1:0] link_waddr;
  reg [ING_CELL_W-1:0] link_wnext;
  wire [LINK_CHECK_W-1:0] link_wcheck;

  sxb_secded_enc #(
      .DATA_W (ING_CELL_W),
      .CHECK_W(LINK_CHECK_W)
  ) u_link_enc (
      .data (link_wnext),
      .check(link_wcheck)
  );

  always @(posedge clk) begin
    if (link_we) begin
      link_mem[link_waddr] <= {link_wcheck, link_wnext};
    end
  end

  // Free list read port
  reg [ING_CELL_W-1:0] fl_head_q;
  wire [LINK_W-1:0] fl_link_raw = link_mem[fl_head_q];
  wire [ING_CELL_W-1:0] fl_next;
  wire fl_link_single;
  wire fl_link_double;

  sxb_secded_dec #(
      .DATA_W (ING_CELL_W),
      .CHECK_W(LINK_CHECK_W)
  ) u_fl_link_dec (
      .data(fl_link_raw[ING_CELL_W-1:0]),
      .check(fl_link_raw[LINK_W-1:ING_CELL_W]),
      .data_fixed(fl_next),
      .err_single(fl_link_single),
      .err_double(fl_link_double)
  );

  // Dequeue read port
  wire [ING_CELL_W-1:0] rd_cell_q;
  wire [LINK_W-1:0] deq_link_raw = link_mem[rd_cell_q];
  wire [ING_CELL_W-1:0] deq_next;
  wire deq_link_single;
  wire deq_link_double;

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

  reg [ING_CNT_W-1:0] fl_count_q;
  reg [ING_CNT_W-1:0] never_used_q;
  reg [ING_CELL_W-1:0] chain_head_q;
  reg [ING_CELL_W-1:0] chain_tail_q;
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

  wire fl_nonempty = (fl_count_q != {ING_CNT_W{1'b0}});
  wire never_used_left = (never_used_q != CELLS_ALL);

  // A cell just read out goes straight to the next allocation, so it never
  // waits behind a stream of allocations and aborts for a link write.
  assign voq_free_valid = ready_q && (free_pend_q || fl_nonempty || never_used_left);
  assign voq_free_cell = free_pend_q ? free_cell_q :
      fl_nonempty ? fl_head_q : never_used_q[ING_CELL_W-1:0];

  wire alloc_take = ing_alloc && voq_free_valid;
  wire alloc_from_free = alloc_take && free_pend_q;
  wire alloc_from_list = alloc_take && !free_pend_q && fl_nonempty;
  wire alloc_from_new = alloc_take && !free_pend_q && !fl_nonempty;
  wire uc_commit = ing_commit && !ing_pkt_mc;

  // Chain as it stands after this cycle's allocation
  wire [ING_CELL_W-1:0] chain_head_now = (alloc_take && ing_alloc_first) ? voq_free_cell :
      chain_head_q;
  wire [ING_CELL_W-1:0] chain_tail_now = alloc_take ? voq_free_cell : chain_tail_q;
  wire [ING_CNT_W-1:0] chain_cells_now = (alloc_take && ing_alloc_first) ?
      {{(ING_CNT_W - 1) {1'b0}}, 1'b1} :
      chain_cells_q + {{(ING_CNT_W - 1) {1'b0}}, alloc_take};
  wire [CLASS_W-1:0] chain_class_now = (alloc_take && ing_alloc_first) ? ing_alloc_class :
      chain_class_q;

  // Aborts never meet an allocation, so they return their chain at once. A
  // retired multicast packet waits for a cycle with no allocation or abort,
  // and admission requests stay down until it is back on the free list.
  wire abort_return = ing_abort && (chain_cells_q != {ING_CNT_W{1'b0}});
  wire ret_capture;
  wire mc_deq_ok;
  wire mc_deq_first;
  wire mc_deq_done;
  wire [ING_CELL_W-1:0] mc_deq_cell;
  wire [LEN_W-1:0] mc_deq_len;
  wire mc_retire;
  wire [ING_CELL_W-1:0] mc_retire_first;
  wire [ING_CELL_W-1:0] mc_retire_tail;
  wire [LEN_W-1:0] mc_retire_cells;
  wire [CLASS_W-1:0] mc_retire_class;
  wire [LEN_W+ING_CNT_W-1:0] retire_cells_wide;
  wire ret_serve = ret_pend_q && !alloc_take && !abort_return;
  wire free_push = free_pend_q && !alloc_take && !abort_return && !ret_serve;
  wire free_start;
  wire [ING_CELL_W-1:0] free_start_cell;
  wire [CLASS_W-1:0] free_start_class;

  // One link write per cycle
  always @(*) begin
    link_we = 1'b0;
    link_waddr = chain_tail_q;
    link_wnext = voq_free_cell;
    if (alloc_take && !ing_alloc_first) begin
      link_we = 1'b1;
    end else if (abort_return) begin
      link_we = 1'b1;
      link_wnext = fl_head_q;
    end else if (ret_serve) begin
      link_we = 1'b1;
      link_waddr = ret_tail_q;
      link_wnext = fl_head_q;
    end else if (free_push) begin
      link_we = 1'b1;
      link_waddr = free_cell_q;
      link_wnext = fl_head_q;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fl_head_q <= {ING_CELL_W{1'b0}};
      fl_count_q <= {ING_CNT_W{1'b0}};
      never_used_q <= {ING_CNT_W{1'b0}};
    end else begin
      if (alloc_from_list) begin
        fl_head_q  <= fl_next;
        fl_count_q <= fl_count_q - 1'b1;
      end else if (abort_return) begin
        fl_head_q  <= chain_head_q;
        fl_count_q <= fl_count_q + chain_cells_q;
      end else if (ret_serve) begin
        fl_head_q  <= ret_head_q;
        fl_count_q <= fl_count_q + ret_cells_q;
      end else if (free_push) begin
        fl_head_q  <= free_cell_q;
        fl_count_q <= fl_count_q + 1'b1;
      end
      if (alloc_from_new) begin
        never_used_q <= never_used_q + 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain_head_q  <= {ING_CELL_W{1'b0}};
      chain_tail_q  <= {ING_CELL_W{1'b0}};
      chain_cells_q <= {ING_CNT_W{1'b0}};
      chain_class_q <= {CLASS_W{1'b0}};
    end else begin
      chain_head_q  <= chain_head_now;
      chain_tail_q  <= chain_tail_now;
      chain_class_q <= chain_class_now;
      if (ing_commit || ing_abort) begin
        chain_cells_q <= {ING_CNT_W{1'b0}};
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
      ret_cells_q <= {ING_CNT_W{1'b0}};
      ret_class_q <= {CLASS_W{1'b0}};
    end else if (ret_capture) begin
      ret_pend_q  <= 1'b1;
      ret_head_q  <= mc_retire_first;
      ret_tail_q  <= mc_retire_tail;
      ret_cells_q <= retire_cells_wide[ING_CNT_W-1:0];
      ret_class_q <= mc_retire_class;
    end else if (ret_serve) begin
      ret_pend_q <= 1'b0;
    end
  end

  // Cell waiting to be returned after its last read
  wire free_taken = alloc_from_free || free_push;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_pend_q  <= 1'b0;
      free_cell_q  <= {ING_CELL_W{1'b0}};
      free_class_q <= {CLASS_W{1'b0}};
    end else if (free_start) begin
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
  reg [NUM_CLASSES*ING_CNT_W-1:0] class_cells_flat;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (cls = 0; cls < NUM_CLASSES; cls = cls + 1) begin
        class_cells_q[cls] <= {ING_CNT_W{1'b0}};
      end
    end else begin
      for (cls = 0; cls < NUM_CLASSES; cls = cls + 1) begin
        class_cells_q[cls] <= class_cells_q[cls]
            + ((alloc_take && (ing_alloc_class == cls[CLASS_W-1:0])) ? CELL_ONE : CELL_NONE)
            - ((abort_return && (chain_class_q == cls[CLASS_W-1:0])) ? chain_cells_q : CELL_NONE)
            - ((ret_serve && (ret_class_q == cls[CLASS_W-1:0])) ? ret_cells_q : CELL_NONE)
            - ((free_taken && (free_class_q == cls[CLASS_W-1:0])) ? CELL_ONE : CELL_NONE);
      end
    end
  end

  always @(*) begin
    for (cls = 0; cls < NUM_CLASSES; cls = cls + 1) begin
      class_cells_flat[cls*ING_CNT_W+:ING_CNT_W] = class_cells_q[cls];
    end
  end

  assign voq_class_cells = class_cells_flat;

  // ------------------------------------------------------------------
  // Unicast queues
  // ------------------------------------------------------------------

  wire [VOQ_W-1:0] deq_voq = {seq_deq_out, seq_deq_class[CLS_IDX_W-1:0]};
  wire deq_slot = ready_q && (seq_phase == DEQ_PHASE) && seq_deq_valid;
  wire deq_take = deq_slot && !seq_deq_mc;
  wire mc_take = deq_slot && seq_deq_mc && mc_deq_ok;
  wire deq_first;
  wire [ING_CELL_W-1:0] deq_cell;
  wire [LEN_W-1:0] deq_len;
  wire [VOQ_W-1:0] evt_voq;
  wire pend_check;
  wire pend_single;
  wire pend_double;
  wire [ING_CELL_W-1:0] pend_addr;
  wire deq_len_check;
  wire deq_len_single;
  wire deq_len_double;
  wire hdr_check;
  wire [HDR_W-1:0] hdr_fixed;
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
      .commit(uc_commit),
      .commit_voq({ing_pkt_dest[PORT_W-1:0], ing_pkt_class[CLS_IDX_W-1:0]}),
      .commit_first(chain_head_now),
      .commit_cells(ing_pkt_cells),
      .deq_take(deq_take),
      .deq_voq(deq_voq),
      .deq_first(deq_first),
      .deq_cell(deq_cell),
      .deq_len(deq_len),
      .hdr_valid(hdr_check && rd_uc_q),
      .hdr_voq(rd_voq_q),
      .hdr_last(hdr_fixed[HDR_LAST_BIT]),
      .hdr_next(deq_next),
      .evt_valid(voq_evt_valid),
      .evt_enq(voq_evt_enq),
      .evt_len(voq_evt_len),
      .evt_voq(evt_voq),
      .evt_cells(voq_evt_cells),
      .pend_check(pend_check),
      .pend_single(pend_single),
      .pend_double(pend_double),
      .pend_addr(pend_addr),
      .deq_len_check(deq_len_check),
      .deq_len_single(deq_len_single),
      .deq_len_double(deq_len_double)
  );

  wire [CLS_IDX_W-1:0] evt_class_idx = evt_voq[CLS_IDX_W-1:0];

  assign voq_evt_out   = evt_voq[VOQ_W-1:CLS_IDX_W];
  assign voq_evt_class = {{(CLASS_W - CLS_IDX_W) {1'b0}}, evt_class_idx};

  // ------------------------------------------------------------------
  // Dequeue command
  // ------------------------------------------------------------------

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
    end else if (seq_phase == DEQ_PHASE) begin
      dq_valid_q <= deq_take || mc_take;
      dq_uc_q <= deq_take;
      dq_class_q <= seq_deq_class;
      dq_voq_q <= deq_voq;
      if (deq_take) begin
        dq_first_q <= deq_first;
        dq_free_q  <= 1'b1;
        dq_cell_q  <= deq_cell;
        dq_len_q   <= deq_len;
      end else begin
        dq_first_q <= mc_deq_first;
        dq_free_q  <= mc_deq_done;
        dq_cell_q  <= mc_deq_cell;
        dq_len_q   <= mc_deq_len;
      end
    end
  end

  // Read-out: words in odd slots from phase 3, beats to the crossbar
  wire rd_start = dq_valid_q && (seq_phase == READ_PHASE);
  wire data_wr = ing_wr_valid && voq_wr_ready;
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
      .seq_phase(seq_phase),
      .wr_en(data_wr),
      .wr_cell(ing_wr_cell),
      .wr_word(ing_wr_word),
      .wr_data(ing_wr_data),
      .hdr_we(ing_hdr_we && voq_wr_ready),
      .hdr_cell(ing_hdr_cell),
      .hdr_data(ing_hdr_data),
      .cmd_start(rd_start),
      .cmd_first(dq_first_q),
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
      .hdr_fixed(hdr_fixed),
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
  // ECC reports, one per cycle, uncorrectable first
  // ------------------------------------------------------------------

  // Only entries whose contents are used are checked. The link of a last
  // cell and the packet link of the newest packet are never written, and
  // their memories are not reset.
  wire fl_check = alloc_from_list;
  wire hdr_bad = hdr_check && hdr_double;
  wire deq_link_check = hdr_check && !hdr_fixed[HDR_LAST_BIT];
  wire link_bad = (fl_check && fl_link_double) || (deq_link_check && deq_link_double);
  wire pend_bad = pend_double;
  wire pend_fixed = pend_single;
  wire deq_len_bad = deq_len_check && deq_len_double;
  wire deq_len_fixed = deq_len_check && deq_len_single;
  wire [ING_CELL_W+ECC_ADDR_W-1:0] ecc_pend_wide = {{ECC_ADDR_W{1'b0}}, pend_addr};
  wire [ING_CELL_W+ECC_ADDR_W-1:0] ecc_deq_wide = {{ECC_ADDR_W{1'b0}}, deq_cell};

  reg ecc_corr_q;
  reg ecc_uncorr_q;
  reg [ECC_MEM_W-1:0] ecc_mem_q;
  reg [ECC_ADDR_W-1:0] ecc_addr_q;
  reg reinit_req_q;

  // Addresses are padded and cut to the log field, which holds 10 bits
  wire [DATA_ADDR_W+ECC_ADDR_W-1:0] ecc_data_wide = {{ECC_ADDR_W{1'b0}}, rdata_addr_q};
  wire [ING_CELL_W+ECC_ADDR_W-1:0] ecc_cell_wide = {
    {ECC_ADDR_W{1'b0}}, rdata_addr_q[DATA_ADDR_W-1:WORD_IDX_W]
  };
  wire [ING_CELL_W+ECC_ADDR_W-1:0] ecc_fl_wide = {{ECC_ADDR_W{1'b0}}, fl_head_q};
  wire [ECC_ADDR_W-1:0] ecc_data_addr = ecc_data_wide[ECC_ADDR_W-1:0];
  wire [ECC_ADDR_W-1:0] ecc_cell_addr = ecc_cell_wide[ECC_ADDR_W-1:0];
  wire [ECC_ADDR_W-1:0] ecc_fl_addr = ecc_fl_wide[ECC_ADDR_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ecc_corr_q <= 1'b0;
      ecc_uncorr_q <= 1'b0;
      ecc_mem_q <= ECC_MEM_DATA;
      ecc_addr_q <= {ECC_ADDR_W{1'b0}};
      reinit_req_q <= 1'b0;
    end else begin
      ecc_corr_q   <= 1'b0;
      ecc_uncorr_q <= 1'b0;
      reinit_req_q <= hdr_bad || link_bad || pend_bad || deq_len_bad;
      if (data_double) begin
        ecc_uncorr_q <= 1'b1;
        ecc_mem_q <= ECC_MEM_DATA;
        ecc_addr_q <= ecc_data_addr;
      end else if (hdr_bad) begin
        ecc_uncorr_q <= 1'b1;
        ecc_mem_q <= ECC_MEM_HDR;
        ecc_addr_q <= ecc_cell_addr;
      end else if (deq_link_check && deq_link_double) begin
        ecc_uncorr_q <= 1'b1;
        ecc_mem_q <= ECC_MEM_LINK;
        ecc_addr_q <= ecc_cell_addr;
      end else if (fl_check && fl_link_double) begin
        ecc_uncorr_q <= 1'b1;
        ecc_mem_q <= ECC_MEM_LINK;
        ecc_addr_q <= ecc_fl_addr;
      end else if (pend_bad) begin
        ecc_uncorr_q <= 1'b1;
        ecc_mem_q <= ECC_MEM_PKT;
        ecc_addr_q <= ecc_pend_wide[ECC_ADDR_W-1:0];
      end else if (deq_len_bad) begin
        ecc_uncorr_q <= 1'b1;
        ecc_mem_q <= ECC_MEM_PKT;
        ecc_addr_q <= ecc_deq_wide[ECC_ADDR_W-1:0];
      end else if (data_single) begin
        ecc_corr_q <= 1'b1;
        ecc_mem_q  <= ECC_MEM_DATA;
        ecc_addr_q <= ecc_data_addr;
      end else if (hdr_check && hdr_single) begin
        ecc_corr_q <= 1'b1;
        ecc_mem_q  <= ECC_MEM_HDR;
        ecc_addr_q <= ecc_cell_addr;
      end else if (deq_link_check && deq_link_single) begin
        ecc_corr_q <= 1'b1;
        ecc_mem_q  <= ECC_MEM_LINK;
        ecc_addr_q <= ecc_cell_addr;
      end else if (fl_check && fl_link_single) begin
        ecc_corr_q <= 1'b1;
        ecc_mem_q  <= ECC_MEM_LINK;
        ecc_addr_q <= ecc_fl_addr;
      end else if (pend_fixed) begin
        ecc_corr_q <= 1'b1;
        ecc_mem_q  <= ECC_MEM_PKT;
        ecc_addr_q <= ecc_pend_wide[ECC_ADDR_W-1:0];
      end else if (deq_len_fixed) begin
        ecc_corr_q <= 1'b1;
        ecc_mem_q  <= ECC_MEM_PKT;
        ecc_addr_q <= ecc_deq_wide[ECC_ADDR_W-1:0];
      end
    end
  end

  assign voq_ecc_corr = ecc_corr_q;
  assign voq_ecc_uncorr = ecc_uncorr_q;
  assign voq_ecc_mem = ecc_mem_q;
  assign voq_ecc_addr = ecc_addr_q;
  assign voq_reinit_req = reinit_req_q;

  // ------------------------------------------------------------------
  // Multicast queues and lanes
  // ------------------------------------------------------------------

  wire mc_commit = ing_commit && ing_pkt_mc;

  assign ret_capture = mc_retire;
  assign retire_cells_wide = {{ING_CNT_W{1'b0}}, mc_retire_cells};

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
      .seq_adm_retire(seq_adm_retire),
      .retire(mc_retire),
      .retire_first(mc_retire_first),
      .retire_tail(mc_retire_tail),
      .retire_cells(mc_retire_cells),
      .retire_class(mc_retire_class),
      .deq_take(mc_take),
      .deq_class(seq_deq_class),
      .deq_cnt(seq_deq_cnt),
      .deq_cell(mc_deq_cell),
      .deq_first(mc_deq_first),
      .deq_len(mc_deq_len),
      .deq_done(mc_deq_done),
      .deq_ok(mc_deq_ok),
      .hdr_valid(hdr_check),
      .hdr_last(hdr_fixed[HDR_LAST_BIT]),
      .hdr_next(deq_next)
  );

  assign voq_mc_retire   = mc_retire;

  // ------------------------------------------------------------------
  // Not implemented yet: flush and reinitialization
  // ------------------------------------------------------------------

  assign voq_flush_valid = 1'b0;
  assign voq_flush_cells = {ING_CNT_W{1'b0}};

  wire unused_ok = &{
    1'b0,
    rd_now,
    retire_cells_wide[LEN_W+ING_CNT_W-1:ING_CNT_W],
    ecc_data_wide,
    ecc_cell_wide,
    ecc_fl_wide,
    ecc_pend_wide[ING_CELL_W+ECC_ADDR_W-1:ECC_ADDR_W],
    ecc_deq_wide[ING_CELL_W+ECC_ADDR_W-1:ECC_ADDR_W],
    ing_abort_keep,
    pend_check,
    seq_reinit,
    seq_flush_valid,
    seq_flush_port,
    ITERATIONS[0],
    EGR_CELLS[0],
    MAX_PKT_BYTES[0]
  };

endmodule
