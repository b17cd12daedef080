// Egress reassembly of one output. Arriving beats are paired into words and
// written on even slots into cells taken from our own free list, and the cells
// of each packet are chained per context (source, class and cast). A packet
// whose last cell has arrived goes to the sender (sxb_egr_tx), and every cell
// that leaves the memory returns one credit. A cell that fits no open packet
// is dropped before it takes a cell, so it never reaches the free list.
module sxb_egr #(
    // verilator lint_off UNUSEDPARAM
    parameter PORT_ID = 0,
    // verilator lint_on UNUSEDPARAM
    parameter RADIX = 64,
    parameter DATA_W = 128,
    parameter CELL_BEATS = 8,
    parameter NUM_CLASSES = 4,
    // verilator lint_off UNUSEDPARAM
    parameter ITERATIONS = 4,
    parameter ING_CELLS = 128,
    // verilator lint_on UNUSEDPARAM
    parameter EGR_CELLS = 256,
    // verilator lint_off UNUSEDPARAM
    parameter MAX_PKT_BYTES = 9216
    // verilator lint_on UNUSEDPARAM
) (
    input wire clk,
    input wire rst_n,
    input wire [$clog2(CELL_BEATS)-1:0] seq_phase,
    input wire csr_port_en,

    // Crossbar output
    input wire xb_eg_valid,
    input wire xb_eg_sop,
    input wire [DATA_W-1:0] xb_eg_data,
    input wire [41:0] xb_eg_hdr,

    // Purge of one source
    input wire seq_purge_valid,
    input wire [$clog2(RADIX)-1:0] seq_purge_src,

    // AXI4-Stream master
    output wire m_tvalid,
    input wire m_tready,
    output wire [DATA_W-1:0] m_tdata,
    output wire [(DATA_W / 8)-1:0] m_tkeep,
    output wire m_tlast,
    output wire [7:0] m_tdest,
    output wire [3:0] m_tuser,

    // Credits and statistics
    output wire egr_cred_valid,
    output wire [$clog2(EGR_CELLS + 1)-1:0] egr_cred_cnt,
    output wire egr_tx_pkt,
    output wire egr_err_drop,
    output wire egr_discard,
    output wire egr_flush_busy
);

  `include "sxb_consts.vh"
  `include "sxb_defs.vh"

  localparam BEAT_SHIFT = $clog2(BEAT_BYTES);
  localparam RAM_DEPTH = EGR_CELLS * CELL_WORDS;
  localparam CELL_BYTE_W = BEAT_SHIFT + BEAT_IDX_W;

  // Contexts, one per source, cast and class
  localparam NUM_CTX = 2 * RADIX * NUM_CLASSES;
  localparam CTX_W = $clog2(NUM_CTX);
  localparam CTX_HEAD_LSB = 0;
  localparam CTX_TAIL_LSB = EGR_CELL_W;
  localparam CTX_COUNT_LSB = 2 * EGR_CELL_W;
  localparam CTX_LEN_LSB = 2 * EGR_CELL_W + CRED_W;
  localparam CTX_ERR_BIT = 2 * EGR_CELL_W + 2 * CRED_W;
  localparam CTX_REC_W = 2 * EGR_CELL_W + 2 * CRED_W + 1;
  localparam integer RADIX_INT = RADIX;
  localparam integer CLASSES_INT = NUM_CLASSES;
  localparam [CTX_W-1:0] CTX_RADIX = RADIX_INT[CTX_W-1:0];
  localparam [CTX_W-1:0] CTX_CLASSES = CLASSES_INT[CTX_W-1:0];

  localparam integer CELLS_INT = EGR_CELLS;
  localparam [CRED_W-1:0] ALL_CELLS = CELLS_INT[CRED_W-1:0];

  function [CTX_W-1:0] ctx_of;
    input mc;
    input [PORT_W-1:0] src;
    input [CLASS_W-1:0] class_id;
    reg [CTX_W-1:0] src_wide;
    reg [CTX_W-1:0] class_wide;
    begin
      src_wide = {CTX_W{1'b0}};
      src_wide[PORT_W-1:0] = src;
      class_wide = {CTX_W{1'b0}};
      class_wide[CLASS_W-1:0] = class_id;
      ctx_of = ((mc ? CTX_RADIX : {CTX_W{1'b0}}) + src_wide) * CTX_CLASSES + class_wide;
    end
  endfunction

  // Packet lengths fit the credit width, because MAX_PKT_CELLS <= EGR_CELLS / 2
  function [CRED_W-1:0] len_to_cred;
    input [LEN_W-1:0] len;
    integer bit_index;
    begin
      len_to_cred = {CRED_W{1'b0}};
      for (bit_index = 0; bit_index < CRED_W && bit_index < LEN_W; bit_index = bit_index + 1) begin
        len_to_cred[bit_index] = len[bit_index];
      end
    end
  endfunction

  // Slot parity, registered from the phase of the cycle before to keep the
  // phase counter off the memory paths
  reg  slot_odd;
  wire slot_write = !slot_odd;
  wire slot_read = slot_odd;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_odd <= 1'b0;
    end else begin
      slot_odd <= !seq_phase[0];
    end
  end

  // Header fields
  wire [PORT_W-1:0] hdr_src = xb_eg_hdr[HDR_SRC_LSB+:PORT_W];
  wire [CLASS_W-1:0] hdr_class = xb_eg_hdr[HDR_CLASS_LSB+:CLASS_W];
  wire hdr_mc = xb_eg_hdr[HDR_MC_BIT];
  wire hdr_first = xb_eg_hdr[HDR_FIRST_BIT];
  wire [HDR_BYTES_W-1:0] hdr_bytes = xb_eg_hdr[HDR_BYTES_LSB+:HDR_BYTES_W];
  wire [LEN_W-1:0] hdr_len = xb_eg_hdr[HDR_LEN_LSB+:LEN_W];
  wire hdr_err = xb_eg_hdr[HDR_ERR_BIT];
  wire [CELL_BYTE_W-1:0] hdr_bytes_less = hdr_bytes[CELL_BYTE_W-1:0] - 1'b1;
  wire [BEAT_IDX_W-1:0] hdr_last_beat = hdr_bytes_less[BEAT_SHIFT+:BEAT_IDX_W];

  // Fields the egress does not use. A packet ends when the cells its first
  // cell reserved have arrived, because the LAST flag of a broken header
  // can be wrong.
  wire unused_inputs = ^{
    seq_phase[PHASE_W-1:1],
    xb_eg_hdr[HDR_SRC_LSB+PORT_W+:HDR_SRC_W-PORT_W],
    xb_eg_hdr[HDR_LAST_BIT],
    xb_eg_hdr[HDR_DEST_LSB+:HDR_DEST_W],
    hdr_bytes[HDR_BYTES_W-1:CELL_BYTE_W]
  };

  // Cell links and per-cell byte counts, in flops
  reg [EGR_CELL_W-1:0] link_next[0:EGR_CELLS-1];
  reg [CELL_BYTE_W-1:0] cell_bytes_less[0:EGR_CELLS-1];
  reg cell_last[0:EGR_CELLS-1];

  // Context record read for the arriving cell
  wire [CTX_REC_W-1:0] ctx_rdata;
  wire [EGR_CELL_W-1:0] ctx_old_head = ctx_rdata[CTX_HEAD_LSB+:EGR_CELL_W];
  wire [EGR_CELL_W-1:0] ctx_old_tail = ctx_rdata[CTX_TAIL_LSB+:EGR_CELL_W];
  wire [CRED_W-1:0] ctx_old_count = ctx_rdata[CTX_COUNT_LSB+:CRED_W];
  wire [CRED_W-1:0] ctx_old_len = ctx_rdata[CTX_LEN_LSB+:CRED_W];
  wire ctx_old_err = ctx_rdata[CTX_ERR_BIT];

  // Free list, never-used cells first
  reg [CRED_W-1:0] fl_never_cnt;
  reg [EGR_CELL_W-1:0] fl_head;
  reg [CRED_W-1:0] fl_free_cnt;

  wire fl_never_left = (fl_never_cnt != ALL_CELLS);

  // Open packets, one flag per context. A flag is set by an arriving cell
  // that leaves its packet short of the reserved length, and cleared by the
  // cell that completes it or by a purge.
  reg [NUM_CTX-1:0] ctx_open;

  wire pg_clear;
  wire [CTX_W-1:0] pg_clear_ctx;
  wire [CTX_W-1:0] arr_ctx = ctx_of(hdr_mc, hdr_src, hdr_class);

  // Arrival checks. A continuation with no open packet, or a cell whose class
  // or first-cell length has no context or reservation, is discarded before
  // it takes a cell, because linking it would chain a freed cell or overrun
  // the memory. A first cell over an open packet drops that packet whole.
  localparam integer MAX_CELLS_INT = MAX_PKT_CELLS;
  localparam [LEN_W-1:0] MAX_LEN = MAX_CELLS_INT[LEN_W-1:0];
  localparam [CLASS_W:0] CLASS_LIMIT = CLASSES_INT[CLASS_W:0];

  wire arr_open = ctx_open[arr_ctx] && !(pg_clear && (pg_clear_ctx == arr_ctx));
  wire arr_len_bad = (hdr_len == {LEN_W{1'b0}}) || (hdr_len > MAX_LEN);
  wire arr_class_bad = ({1'b0, hdr_class} >= CLASS_LIMIT);
  wire arr_stray = xb_eg_sop && (arr_class_bad || (hdr_first ? arr_len_bad : !arr_open));
  wire arr_alloc = xb_eg_sop && !arr_stray;
  wire arr_restart = arr_alloc && hdr_first && arr_open;
  wire fl_pop = arr_alloc && !fl_never_left;

  wire fl_push;
  wire [EGR_CELL_W-1:0] fl_push_cell;
  wire fl_splice;
  wire fl_drop;
  wire [EGR_CELL_W-1:0] fl_splice_head;
  wire [EGR_CELL_W-1:0] fl_splice_tail;
  wire [CRED_W-1:0] fl_splice_cells;

  // Cells arrive in even phases and the sender frees them in odd phases, so a
  // pop never meets a push.
  wire [EGR_CELL_W-1:0] arr_new_cell = fl_never_left ? fl_never_cnt[EGR_CELL_W-1:0] : fl_head;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fl_never_cnt <= {CRED_W{1'b0}};
      fl_head <= {EGR_CELL_W{1'b0}};
      fl_free_cnt <= ALL_CELLS;
    end else begin
      if (arr_alloc && fl_never_left) begin
        fl_never_cnt <= fl_never_cnt + 1'b1;
      end

      if (fl_pop) begin
        fl_head <= link_next[fl_head];
      end else if (fl_push) begin
        fl_head <= fl_push_cell;
      end else if (fl_drop) begin
        fl_head <= ctx_old_head;
      end else if (fl_splice) begin
        fl_head <= fl_splice_head;
      end

      fl_free_cnt <= fl_free_cnt + {{(CRED_W - 1) {1'b0}}, fl_push} +
          (fl_splice ? fl_splice_cells : {CRED_W{1'b0}}) +
          (fl_drop ? ctx_old_count : {CRED_W{1'b0}}) - {{(CRED_W - 1) {1'b0}}, arr_alloc};
    end
  end

  // Arrival, first cycle: allocate, read the context
  reg arr_valid_s1;
  reg arr_stray_s1;
  reg arr_restart_s1;
  reg [EGR_CELL_W-1:0] arr_cell_s1;
  reg arr_first_s1;
  reg arr_err_s1;
  reg [CRED_W-1:0] arr_len_s1;
  reg [CTX_W-1:0] arr_ctx_s1;
  reg [PORT_W-1:0] arr_src_s1;
  reg [CLASS_W-1:0] arr_class_s1;
  reg arr_mc_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arr_valid_s1   <= 1'b0;
      arr_stray_s1   <= 1'b0;
      arr_restart_s1 <= 1'b0;
    end else begin
      arr_valid_s1   <= arr_alloc;
      arr_stray_s1   <= arr_stray;
      arr_restart_s1 <= arr_restart;
    end
  end

  always @(posedge clk) begin
    if (arr_alloc) begin
      arr_cell_s1 <= arr_new_cell;
      arr_first_s1 <= hdr_first;
      arr_err_s1 <= hdr_err;
      arr_len_s1 <= len_to_cred(hdr_len);
      arr_ctx_s1 <= arr_ctx;
      arr_src_s1 <= hdr_src;
      arr_class_s1 <= hdr_class;
      arr_mc_s1 <= hdr_mc;
      cell_bytes_less[arr_new_cell] <= hdr_bytes_less;
    end
  end

  // Context memory
  wire ctx_en;
  wire ctx_we;
  wire [CTX_W-1:0] ctx_addr;
  wire [CTX_REC_W-1:0] ctx_wdata;

  sxb_ram_sp #(
      .DEPTH(NUM_CTX),
      .WIDTH(CTX_REC_W)
  ) u_ctx_ram (
      .clk(clk),
      .en(ctx_en),
      .we(ctx_we),
      .addr(ctx_addr),
      .wdata(ctx_wdata),
      .rdata(ctx_rdata)
  );

  // Arrival, second cycle: update the context and link the new cell
  wire [EGR_CELL_W-1:0] arr_head = arr_first_s1 ? arr_cell_s1 : ctx_old_head;
  wire [CRED_W-1:0] arr_count = arr_first_s1 ? {{(CRED_W - 1) {1'b0}}, 1'b1} : ctx_old_count + 1'b1;
  wire [CRED_W-1:0] arr_len = arr_first_s1 ? arr_len_s1 : ctx_old_len;
  wire arr_err = arr_err_s1 || (!arr_first_s1 && ctx_old_err);
  wire arr_last = (arr_count == arr_len);
  wire [CTX_REC_W-1:0] arr_ctx_rec = {arr_err, arr_len, arr_count, arr_cell_s1, arr_head};

  // Drop of an open packet under a new first cell. Its chain joins the free
  // list at once through the arrival's link port, which a first cell leaves
  // unused, and its whole reservation is returned as a purge would.
  assign fl_drop = arr_restart_s1;

  // Completion of the arriving cell, held until its last word is written
  reg arr_valid_s2;
  reg cmp_last;
  reg cmp_err;
  reg [EGR_CELL_W-1:0] cmp_head;
  reg [EGR_CELL_W-1:0] cmp_tail;
  reg [CRED_W-1:0] cmp_count;
  reg [CTX_W-1:0] cmp_ctx;
  reg [PORT_W-1:0] cmp_src;
  reg [CLASS_W-1:0] cmp_class;
  reg cmp_mc;

  always @(posedge clk) begin
    if (arr_valid_s1) begin
      cell_last[arr_cell_s1] <= arr_last;
      cmp_last <= arr_last;
      cmp_err <= arr_err;
      cmp_head <= arr_head;
      cmp_tail <= arr_cell_s1;
      cmp_count <= arr_count;
      cmp_ctx <= arr_ctx_s1;
      cmp_src <= arr_src_s1;
      cmp_class <= arr_class_s1;
      cmp_mc <= arr_mc_s1;
    end
  end

  // Open flags follow the context one cycle late, which keeps the context
  // read off their 512 enables. The next cell of a context comes at least
  // four cycles after the last, and the purge does not read in that cycle.
  wire [NUM_CTX-1:0] ctx_one = {{(NUM_CTX - 1) {1'b0}}, 1'b1};
  wire [NUM_CTX-1:0] ctx_arrival = arr_valid_s2 ? (ctx_one << cmp_ctx) : {NUM_CTX{1'b0}};
  wire [NUM_CTX-1:0] ctx_set = cmp_last ? {NUM_CTX{1'b0}} : ctx_arrival;
  wire [NUM_CTX-1:0] ctx_clear = (cmp_last ? ctx_arrival : {NUM_CTX{1'b0}}) |
      (pg_clear ? (ctx_one << pg_clear_ctx) : {NUM_CTX{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arr_valid_s2 <= 1'b0;
      ctx_open <= {NUM_CTX{1'b0}};
    end else begin
      arr_valid_s2 <= arr_valid_s1;
      ctx_open <= (ctx_open & ~ctx_clear) | ctx_set;
    end
  end

  // Beat pairing
  reg [BEAT_IDX_W-1:0] arr_beat_next;
  reg [BEAT_IDX_W-1:0] arr_last_beat;
  reg arr_in_cell;
  reg wr_pend;
  reg wr_final;
  reg [WORD_IDX_W-1:0] wr_word;
  reg [EGR_CELL_W-1:0] wr_cell;
  reg [DATA_W-1:0] wr_lo;
  reg [DATA_W-1:0] wr_hi;

  wire [BEAT_IDX_W-1:0] beat_idx = xb_eg_sop ? {BEAT_IDX_W{1'b0}} : arr_beat_next;
  wire [BEAT_IDX_W-1:0] beat_last = xb_eg_sop ? hdr_last_beat : arr_last_beat;
  wire beat_use = xb_eg_valid && (arr_alloc || arr_in_cell) && (beat_idx <= beat_last);
  wire beat_final = (beat_idx == beat_last);
  wire word_ready = beat_use && (beat_idx[0] || beat_final);
  wire wr_now = wr_pend && slot_write;
  wire cell_done = wr_now && wr_final;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arr_in_cell <= 1'b0;
      wr_pend <= 1'b0;
      arr_beat_next <= {BEAT_IDX_W{1'b0}};
    end else begin
      if (xb_eg_valid) begin
        arr_beat_next <= beat_idx + 1'b1;
      end

      if (xb_eg_sop) begin
        arr_in_cell <= arr_alloc;
      end else if (beat_use && beat_final) begin
        arr_in_cell <= 1'b0;
      end

      if (word_ready) begin
        wr_pend <= 1'b1;
      end else if (wr_now) begin
        wr_pend <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (xb_eg_sop) begin
      arr_last_beat <= hdr_last_beat;
    end
    if (beat_use && !beat_idx[0]) begin
      wr_lo <= xb_eg_data;
    end
    if (beat_use && beat_idx[0]) begin
      wr_hi <= xb_eg_data;
    end
    if (word_ready) begin
      wr_final <= beat_final;
      wr_word  <= beat_idx[BEAT_IDX_W-1:1];
      wr_cell  <= xb_eg_sop ? arr_new_cell : arr_cell_s1;
    end
  end

  // Error over the whole packet. The input finds a double-bit error of a
  // later word only after beat 0 has left, so ERR is taken from every beat
  // of a cell and kept per context until the packet's last cell.
  reg cell_err_q;
  reg [NUM_CTX-1:0] ctx_late_err_q;
  reg wr_err;

  wire [CTX_W-1:0] beat_ctx = xb_eg_sop ? arr_ctx : arr_ctx_s1;
  wire beat_cell_first = xb_eg_sop ? hdr_first : arr_first_s1;
  wire beat_err = beat_use && hdr_err;
  wire cell_err = (cell_err_q && !xb_eg_sop) || beat_err;
  wire pkt_err_so_far = cell_err || (!beat_cell_first && ctx_late_err_q[beat_ctx]);
  wire cell_end = beat_use && beat_final;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cell_err_q <= 1'b0;
      ctx_late_err_q <= {NUM_CTX{1'b0}};
      wr_err <= 1'b0;
    end else begin
      if (word_ready) begin
        wr_err <= pkt_err_so_far;
      end
      if (xb_eg_sop || beat_use) begin
        cell_err_q <= cell_err;
      end
      if (cell_end) begin
        ctx_late_err_q[beat_ctx] <= pkt_err_so_far;
      end
    end
  end

  // Packet completion. A packet dropped for ERR is counted here, in an even
  // slot, while discards and drops under a first cell are counted in the odd
  // slot after their arrival, so no two error drops meet in one cycle.
  wire pkt_done = cell_done && cmp_last;
  wire pkt_err = cmp_err || wr_err;
  wire cq_push = pkt_done && !pkt_err;
  wire err_done = pkt_done && pkt_err;

  // Purges, flush work and splices
  wire pg_read;
  wire [CTX_W-1:0] pg_found_ctx;
  wire sp_take_err;
  wire sp_take_pg;
  wire err_join;
  wire [EGR_CELL_W-1:0] err_join_tail;
  wire [CRED_W-1:0] pg_reserved;
  wire pg_discard;

  // For the bound checker only
  // verilator lint_off UNUSEDSIGNAL
  wire sp_err_valid;
  wire pg_idle;
  // verilator lint_on UNUSEDSIGNAL

  sxb_egr_purge #(
      .RADIX(RADIX),
      .DATA_W(DATA_W),
      .CELL_BEATS(CELL_BEATS),
      .NUM_CLASSES(NUM_CLASSES),
      .ITERATIONS(ITERATIONS),
      .ING_CELLS(ING_CELLS),
      .EGR_CELLS(EGR_CELLS),
      .MAX_PKT_BYTES(MAX_PKT_BYTES)
  ) u_purge (
      .clk(clk),
      .rst_n(rst_n),
      .csr_port_en(csr_port_en),
      .slot_write(slot_write),
      .seq_purge_valid(seq_purge_valid),
      .seq_purge_src(seq_purge_src),
      .ctx_open(ctx_open),
      .arr_alloc(arr_alloc),
      .arr_valid_s1(arr_valid_s1),
      .arr_valid_s2(arr_valid_s2),
      .fl_push(fl_push),
      .fl_drop(fl_drop),
      .ctx_old_head(ctx_old_head),
      .ctx_old_tail(ctx_old_tail),
      .ctx_old_count(ctx_old_count),
      .ctx_old_len(ctx_old_len),
      .pg_read(pg_read),
      .pg_found_ctx(pg_found_ctx),
      .pg_clear(pg_clear),
      .pg_clear_ctx(pg_clear_ctx),
      .err_done(err_done),
      .cmp_head(cmp_head),
      .cmp_tail(cmp_tail),
      .cmp_count(cmp_count),
      .fl_splice(fl_splice),
      .fl_splice_head(fl_splice_head),
      .fl_splice_tail(fl_splice_tail),
      .fl_splice_cells(fl_splice_cells),
      .sp_err_valid(sp_err_valid),
      .sp_take_err(sp_take_err),
      .sp_take_pg(sp_take_pg),
      .err_join(err_join),
      .err_join_tail(err_join_tail),
      .pg_reserved(pg_reserved),
      .pg_discard(pg_discard),
      .pg_idle(pg_idle),
      .egr_flush_busy(egr_flush_busy)
  );

  assign ctx_en = arr_alloc || arr_valid_s1 || pg_read;
  assign ctx_we = arr_valid_s1;
  assign ctx_addr = arr_valid_s1 ? arr_ctx_s1 : arr_alloc ? arr_ctx : pg_found_ctx;
  assign ctx_wdata = arr_ctx_rec;


  // Sender
  wire tx_ram_read;
  wire [EGR_CELL_W+WORD_IDX_W-1:0] tx_ram_addr;
  wire [EGR_CELL_W-1:0] tx_meta_cell;
  wire [WORD_W-1:0] ram_rdata;
  wire tx_pkt;
  wire tx_discard;
  wire tx_drop_pkt;

  sxb_egr_tx #(
      .RADIX(RADIX),
      .DATA_W(DATA_W),
      .CELL_BEATS(CELL_BEATS),
      .NUM_CLASSES(NUM_CLASSES),
      .ITERATIONS(ITERATIONS),
      .ING_CELLS(ING_CELLS),
      .EGR_CELLS(EGR_CELLS),
      .MAX_PKT_BYTES(MAX_PKT_BYTES)
  ) u_tx (
      .clk(clk),
      .rst_n(rst_n),
      .slot_read(slot_read),
      .csr_port_en(csr_port_en),
      .cq_push(cq_push),
      .cq_head(cmp_head),
      .cq_src(cmp_src),
      .cq_class(cmp_class),
      .cq_mc(cmp_mc),
      .tx_meta_cell(tx_meta_cell),
      .meta_next(link_next[tx_meta_cell]),
      .meta_last(cell_last[tx_meta_cell]),
      .meta_bytes_less(cell_bytes_less[tx_meta_cell]),
      .tx_ram_read(tx_ram_read),
      .tx_ram_addr(tx_ram_addr),
      .ram_rdata(ram_rdata),
      .tx_free(fl_push),
      .tx_free_cell(fl_push_cell),
      .tx_pkt(tx_pkt),
      .tx_discard(tx_discard),
      .tx_drop_pkt(tx_drop_pkt),
      .m_tvalid(m_tvalid),
      .m_tready(m_tready),
      .m_tdata(m_tdata),
      .m_tkeep(m_tkeep),
      .m_tlast(m_tlast),
      .m_tdest(m_tdest),
      .m_tuser(m_tuser)
  );

  // Link writes: the arrival port and one push or splice per cycle. A dropped
  // chain goes in behind a cell pushed in the same cycle. Arrivals and drops
  // use the arrival port in odd slots only, which leaves it to the error drop
  // chain in the even slots where packets complete.
  always @(posedge clk) begin
    if (arr_valid_s1 && !arr_first_s1) begin
      link_next[ctx_old_tail] <= arr_cell_s1;
    end else if (fl_drop) begin
      link_next[ctx_old_tail] <= fl_head;
    end else if (err_join) begin
      link_next[err_join_tail] <= cmp_head;
    end
    if (fl_push) begin
      link_next[fl_push_cell] <= fl_drop ? ctx_old_head : fl_head;
    end else if (fl_splice) begin
      link_next[fl_splice_tail] <= fl_head;
    end
  end

  // Reassembly memory, writes on even slots and reads on odd slots
  sxb_ram_sp #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(WORD_W)
  ) u_data_ram (
      .clk(clk),
      .en(wr_now || tx_ram_read),
      .we(wr_now),
      .addr(wr_now ? {wr_cell, wr_word} : tx_ram_addr),
      .wdata({wr_hi, wr_lo}),
      .rdata(ram_rdata)
  );

  // Discards of the sender, its output buffer and the purge can meet in one
  // cycle, so we count them here and report one per cycle. The sender and the
  // purge give fewer than one per cycle together and the buffer holds at most
  // three words, which keeps the count below 8.
  localparam DISC_W = 3;

  reg [DISC_W-1:0] disc_pend_q;

  wire [DISC_W-1:0] disc_total = disc_pend_q + {{(DISC_W - 1) {1'b0}}, tx_discard} +
      {{(DISC_W - 1) {1'b0}}, tx_drop_pkt} + {{(DISC_W - 1) {1'b0}}, pg_discard};
  wire disc_report = (disc_total != {DISC_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      disc_pend_q <= {DISC_W{1'b0}};
    end else begin
      disc_pend_q <= disc_total - {{(DISC_W - 1) {1'b0}}, disc_report};
    end
  end

  // Credits and statistics
  reg egr_cred_valid_q;
  reg [CRED_W-1:0] egr_cred_cnt_q;
  reg egr_tx_pkt_q;
  reg egr_err_drop_q;
  reg egr_discard_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      egr_cred_valid_q <= 1'b0;
      egr_cred_cnt_q <= {CRED_W{1'b0}};
      egr_tx_pkt_q <= 1'b0;
      egr_err_drop_q <= 1'b0;
      egr_discard_q <= 1'b0;
    end else begin
      egr_cred_valid_q <= fl_push || fl_splice || fl_drop;
      if (fl_drop) begin
        egr_cred_cnt_q <= ctx_old_len + {{(CRED_W - 1) {1'b0}}, fl_push};
      end else if (fl_push) begin
        egr_cred_cnt_q <= {{(CRED_W - 1) {1'b0}}, 1'b1};
      end else if (sp_take_err) begin
        egr_cred_cnt_q <= fl_splice_cells;
      end else if (sp_take_pg) begin
        egr_cred_cnt_q <= pg_reserved;
      end else begin
        egr_cred_cnt_q <= {CRED_W{1'b0}};
      end
      egr_tx_pkt_q   <= tx_pkt;
      egr_err_drop_q <= err_done || arr_stray_s1 || arr_restart_s1;
      egr_discard_q  <= disc_report;
    end
  end

  assign egr_cred_valid = egr_cred_valid_q;
  assign egr_cred_cnt = egr_cred_cnt_q;
  assign egr_tx_pkt = egr_tx_pkt_q;
  assign egr_err_drop = egr_err_drop_q;
  assign egr_discard = egr_discard_q;

endmodule
