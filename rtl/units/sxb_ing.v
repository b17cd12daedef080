// Ingress port: checks and segments packets into cells, never stalls for space.
// Beats are registered once, checked against the drop rules in table order and
// paired into two-beat words that wait in a short queue for the even write
// slots of sxb_voq. A cell is allocated at its first beat from the cells the
// buffer offers, its header goes out with its last word, and the packet ends
// with a commit or an abort. Every decision reaches the buffer and the
// statistics from a register, one cycle after the beat is checked.
module sxb_ing #(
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
    input wire seq_reinit,

    // AXI4-Stream slave
    input wire s_tvalid,
    output wire s_tready,
    input wire [DATA_W-1:0] s_tdata,
    input wire [(DATA_W / 8)-1:0] s_tkeep,
    input wire s_tlast,
    input wire [8:0] s_tdest,
    input wire [2:0] s_tuser,

    // Active configuration
    input wire [RADIX-1:0] csr_port_en,
    input wire [255:0] csr_grp_live,
    input wire [NUM_CLASSES * ($clog2(ING_CELLS + 1))-1:0] csr_thresh,

    // Buffer state
    input wire voq_ready,
    input wire voq_free_valid,
    input wire [$clog2(ING_CELLS)-1:0] voq_free_cell,
    input wire voq_free_next_valid,
    input wire [$clog2(ING_CELLS)-1:0] voq_free_next_cell,
    input wire [NUM_CLASSES * ($clog2(ING_CELLS + 1))-1:0] voq_class_cells,
    input wire voq_wr_ready,

    // Allocation and writes
    output wire ing_alloc,
    output wire ing_alloc_first,
    output wire [2:0] ing_alloc_class,
    output wire ing_wr_valid,
    output wire [$clog2(ING_CELLS)-1:0] ing_wr_cell,
    output wire [$clog2(CELL_BEATS / 2)-1:0] ing_wr_word,
    output wire [(2 * DATA_W)-1:0] ing_wr_data,
    output wire ing_hdr_we,
    output wire [$clog2(ING_CELLS)-1:0] ing_hdr_cell,
    output wire [41:0] ing_hdr_data,

    // Packet end
    output wire ing_commit,
    output wire ing_abort,
    output wire ing_abort_keep,
    output wire ing_pkt_mc,
    output wire [7:0] ing_pkt_dest,
    output wire [2:0] ing_pkt_class,
    output wire [8:0] ing_pkt_cells,

    // Statistics
    output wire ing_rx_pkt,
    output wire ing_drop,
    output wire [3:0] ing_drop_rsn
);

  `include "sxb_consts.vh"
  `include "sxb_defs.vh"

  localparam BYTE_CNT_W = PKT_BYTES_W + 1;
  localparam RUNT_BYTES = 64;
  localparam WQ_DEPTH = 4;
  localparam WQ_PTR_W = 2;
  localparam WQ_CNT_W = 3;
  localparam WQ_ENTRY_W = ING_CELL_W + WORD_IDX_W + WORD_W + 1 + HDR_W;
  localparam [WQ_CNT_W-1:0] WQ_READY_MAX = WQ_DEPTH - 2;
  localparam [WQ_CNT_W-1:0] WQ_FULL = WQ_DEPTH;
  localparam [31:0] CELLS_32 = ING_CELLS;
  localparam [ING_CNT_W-1:0] CELLS_ALL = CELLS_32[ING_CNT_W-1:0];
  localparam [BEAT_IDX_W-1:0] LAST_BEAT_IDX = {BEAT_IDX_W{1'b1}};
  localparam [31:0] MAX_BYTES_32 = MAX_PKT_BYTES;
  localparam [31:0] BEAT_BYTES_32 = BEAT_BYTES;
  localparam [31:0] CLASSES_32 = NUM_CLASSES;
  localparam [BYTE_CNT_W:0] MAX_BYTES = MAX_BYTES_32[BYTE_CNT_W:0];
  localparam [BYTE_CNT_W:0] RUNT_LIMIT = RUNT_BYTES;
  localparam [BYTE_CNT_W-1:0] FULL_BEAT_BYTES = BEAT_BYTES_32[BYTE_CNT_W-1:0];
  localparam [CLASS_W:0] CLASS_LIMIT = CLASSES_32[CLASS_W:0];
  localparam BEAT_BYTES_SHIFT = $clog2(BEAT_BYTES);
  localparam CELL_BYTES_W = HDR_BYTES_W + BYTE_CNT_W;

  function [BYTE_CNT_W-1:0] count_ones;
    input [BEAT_BYTES-1:0] keep;
    integer index;
    begin
      count_ones = {BYTE_CNT_W{1'b0}};
      for (index = 0; index < BEAT_BYTES; index = index + 1) begin
        count_ones = count_ones + {{(BYTE_CNT_W - 1) {1'b0}}, keep[index]};
      end
    end
  endfunction

  // Beat register
  reg beat_valid_q;
  reg [DATA_W-1:0] beat_data_q;
  reg [BEAT_BYTES-1:0] beat_keep_q;
  reg beat_last_q;
  reg [TDEST_IN_W-1:0] beat_dest_q;
  reg [TUSER_IN_W-1:0] beat_user_q;

  // Packet state
  reg pkt_active_q;
  reg pkt_drop_q;
  reg pkt_mc_q;
  reg [GROUP_W-1:0] pkt_dest_q;
  reg [CLASS_W-1:0] pkt_class_q;
  reg [BEAT_IDX_W-1:0] beat_idx_q;
  reg [BYTE_CNT_W-1:0] byte_cnt_q;
  reg [LEN_W-1:0] cell_cnt_q;
  reg [ING_CELL_W-1:0] cell_addr_q;
  reg [ING_CELL_W-1:0] first_cell_q;
  reg cell_first_q;
  reg [DATA_W-1:0] half_data_q;

  // Word queue
  reg [WQ_ENTRY_W-1:0] wq_mem[0:WQ_DEPTH-1];
  reg [WQ_PTR_W-1:0] wq_rd_ptr_q;
  reg [WQ_PTR_W-1:0] wq_wr_ptr_q;
  reg [WQ_CNT_W-1:0] wq_count_q;

  wire beat_take;
  wire wq_push;
  wire wq_pop;

  assign s_tready  = voq_ready && (wq_count_q <= WQ_READY_MAX);
  assign beat_take = s_tvalid && s_tready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_q <= 1'b0;
    end else begin
      beat_valid_q <= beat_take;
    end
  end

  always @(posedge clk) begin
    if (beat_take) begin
      beat_data_q <= s_tdata;
      beat_keep_q <= s_tkeep;
      beat_last_q <= s_tlast;
      beat_dest_q <= s_tdest;
      beat_user_q <= s_tuser;
    end
  end

  // Packet fields of this beat
  wire beat_first = !pkt_active_q;
  wire beat_mc = beat_first ? beat_dest_q[TDEST_IN_W-1] : pkt_mc_q;
  wire [GROUP_W-1:0] beat_dest = beat_first ? beat_dest_q[GROUP_W-1:0] : pkt_dest_q;
  wire [CLASS_W-1:0] beat_class = beat_first ? beat_user_q : pkt_class_q;
  wire class_ok = {1'b0, beat_class} < CLASS_LIMIT;
  wire [CLASS_W-1:0] class_idx = class_ok ? beat_class : {CLASS_W{1'b0}};
  wire new_cell = (beat_idx_q == {BEAT_IDX_W{1'b0}});
  wire cell_end = beat_last_q || (beat_idx_q == LAST_BEAT_IDX);

  // Byte count
  wire [BYTE_CNT_W-1:0] beat_bytes = beat_last_q ? count_ones(beat_keep_q) : FULL_BEAT_BYTES;
  wire [BYTE_CNT_W:0] pkt_bytes = {1'b0, byte_cnt_q} + {1'b0, beat_bytes};

  // Enables as they were when the beat in the register was taken. The
  // active enables change at the apply edge, and a beat taken at that edge
  // is checked against the old ones.
  reg [RADIX-1:0] port_en_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_en_q <= {RADIX{1'b1}};
    end else begin
      port_en_q <= csr_port_en;
    end
  end

  // Destination state
  wire dest_port_range = (beat_dest >> PORT_W) == {GROUP_W{1'b0}};
  wire dest_port_on = port_en_q[beat_dest[PORT_W-1:0]];
  wire dest_group_live = csr_grp_live[beat_dest];
  wire dest_ok = beat_mc ? dest_group_live : (dest_port_range && dest_port_on);

  // Allocation in flight. The buffer takes in this cycle the cell we chose
  // in the last one, so we choose from its second offer and count that cell
  // in its class ourselves. Two allocations in a row are possible (a last
  // beat that begins a cell, then a first beat), three are not.
  reg alloc_q;
  reg alloc_first_q;
  reg [CLASS_W-1:0] alloc_class_q;

  // Abort in flight. Its chain leaves the class in this cycle, and when the
  // buffer has no cell to offer it offers the chain's first cell next, so a
  // packet right behind a dropped one sees the buffer as it will be.
  reg abort_q;
  reg abort_keep_q;
  reg abort_late_q;
  reg [ING_CNT_W-1:0] abort_cells_q;
  reg [ING_CELL_W-1:0] abort_head_q;
  reg [CLASS_W-1:0] abort_class_q;

  wire abort_returns = abort_q && !abort_keep_q && !abort_late_q &&
      (abort_cells_q != {ING_CNT_W{1'b0}});
  wire next_offered = alloc_q ? voq_free_next_valid : voq_free_valid;
  wire cell_offered = next_offered || abort_returns;
  wire [ING_CELL_W-1:0] offer_cell = !next_offered ? abort_head_q :
      alloc_q ? voq_free_next_cell : voq_free_cell;

  // Buffer state of the class
  wire class_in_flight = alloc_q && (alloc_class_q == class_idx);
  wire class_returns = abort_returns && (abort_class_q == class_idx);
  wire [ING_CNT_W-1:0] class_held = voq_class_cells[class_idx*ING_CNT_W+:ING_CNT_W];

  // Thresholds as they were when the beat was taken, like the enables. We
  // move our cells in flight to the threshold side, so that the buffer's
  // count goes straight into the compare: held + in flight - returning
  // reaches the threshold when held reaches threshold + returning - in flight.
  reg [NUM_CLASSES*ING_CNT_W-1:0] thresh_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      thresh_q <= {NUM_CLASSES{CELLS_ALL}};
    end else begin
      thresh_q <= csr_thresh;
    end
  end

  wire [ING_CNT_W-1:0] class_thresh = thresh_q[class_idx*ING_CNT_W+:ING_CNT_W];
  wire [ING_CNT_W:0] limit_up = {1'b0, class_thresh} +
      {1'b0, class_returns ? abort_cells_q : {ING_CNT_W{1'b0}}};
  wire limit_none = (limit_up == {(ING_CNT_W + 1) {1'b0}}) && class_in_flight;
  wire [ING_CNT_W:0] class_limit = limit_up - {{ING_CNT_W{1'b0}}, class_in_flight};

  // Drop rules in table order
  wire keep_ok = beat_last_q ?
      ((beat_keep_q != {BEAT_BYTES{1'b0}}) && ((beat_keep_q & (beat_keep_q + 1'b1)) == {BEAT_BYTES{1'b0}})) :
      (&beat_keep_q);
  wire chk_disabled = !port_en_q[PORT_ID];
  wire chk_dest_first = beat_first && !dest_ok;
  wire chk_class = beat_first && !class_ok;
  wire chk_keep = !keep_ok;
  wire chk_giant = pkt_bytes > MAX_BYTES;
  wire chk_thresh = new_cell && (limit_none || ({1'b0, class_held} >= class_limit));
  wire chk_nobuf = new_cell && !cell_offered;
  wire chk_dest_last = beat_last_q && !dest_ok;
  wire chk_runt = beat_last_q && (pkt_bytes < RUNT_LIMIT);

  reg [DROP_RSN_W-1:0] drop_rsn;
  always @(*) begin
    if (chk_disabled) begin
      drop_rsn = DROP_DISABLED;
    end else if (chk_dest_first) begin
      drop_rsn = DROP_DEST;
    end else if (chk_class) begin
      drop_rsn = DROP_CLASS;
    end else if (chk_keep) begin
      drop_rsn = DROP_KEEP;
    end else if (chk_giant) begin
      drop_rsn = DROP_GIANT;
    end else if (chk_thresh) begin
      drop_rsn = DROP_THRESH;
    end else if (chk_nobuf) begin
      drop_rsn = DROP_NOBUF;
    end else if (chk_dest_last) begin
      drop_rsn = DROP_DEST;
    end else if (chk_runt) begin
      drop_rsn = DROP_RUNT;
    end else begin
      drop_rsn = DROP_NONE;
    end
  end

  // A disable drops the packet in progress at once, even between its beats
  wire beat_live = beat_valid_q && !(pkt_drop_q && !beat_first);
  wire idle_drop = !beat_valid_q && pkt_active_q && !pkt_drop_q && chk_disabled;
  wire drop_now = (beat_live && (drop_rsn != DROP_NONE)) || idle_drop;
  wire beat_keep = beat_live && (drop_rsn == DROP_NONE);

  // A packet still arriving when the buffer is reinitialized is consumed up
  // to its last beat without allocating or being counted. Its cells are
  // already counted as flushed, so the abort keeps its chain.
  wire pkt_open_kept = beat_valid_q ? (beat_keep && !beat_last_q) :
      (pkt_active_q && !pkt_drop_q && !idle_drop);
  wire discard_now = seq_reinit && pkt_open_kept;

  // Cell and word of this beat
  wire alloc_now = beat_keep && new_cell;
  wire [ING_CELL_W-1:0] beat_cell = new_cell ? offer_cell : cell_addr_q;
  wire beat_cell_first = new_cell ? beat_first : cell_first_q;
  wire [LEN_W-1:0] pkt_cells = cell_cnt_q + {{(LEN_W - 1) {1'b0}}, new_cell};
  wire upper_half = beat_idx_q[0];
  wire [WORD_IDX_W-1:0] beat_word = beat_idx_q[BEAT_IDX_W-1:1];
  wire [WORD_W-1:0] word_data = upper_half ? {beat_data_q, half_data_q} :
      {{DATA_W{1'b0}}, beat_data_q};

  // Cell header, written with the cell's last word
  wire [CELL_BYTES_W-1:0] cell_bytes_before = {{(CELL_BYTES_W - BEAT_IDX_W) {1'b0}}, beat_idx_q} <<
      BEAT_BYTES_SHIFT;
  wire [CELL_BYTES_W-1:0] cell_bytes = cell_bytes_before + {{HDR_BYTES_W{1'b0}}, beat_bytes};
  wire [LEN_W-1:0] hdr_len = beat_last_q ? pkt_cells : {LEN_W{1'b0}};
  reg [HDR_W-1:0] hdr_word;
  always @(*) begin
    hdr_word = {HDR_W{1'b0}};
    hdr_word[HDR_CLASS_LSB+:HDR_CLASS_W] = beat_class;
    hdr_word[HDR_MC_BIT] = beat_mc;
    hdr_word[HDR_FIRST_BIT] = beat_cell_first;
    hdr_word[HDR_LAST_BIT] = beat_last_q;
    hdr_word[HDR_BYTES_LSB+:HDR_BYTES_W] = cell_bytes[HDR_BYTES_W-1:0];
    hdr_word[HDR_LEN_LSB+:HDR_LEN_W] = hdr_len;
    hdr_word[HDR_DEST_LSB+:HDR_DEST_W] = beat_dest;
  end

  // Packet state update
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pkt_active_q <= 1'b0;
      pkt_drop_q <= 1'b0;
      pkt_mc_q <= 1'b0;
      pkt_dest_q <= {GROUP_W{1'b0}};
      pkt_class_q <= {CLASS_W{1'b0}};
      beat_idx_q <= {BEAT_IDX_W{1'b0}};
      byte_cnt_q <= {BYTE_CNT_W{1'b0}};
      cell_cnt_q <= {LEN_W{1'b0}};
      cell_addr_q <= {ING_CELL_W{1'b0}};
      first_cell_q <= {ING_CELL_W{1'b0}};
      cell_first_q <= 1'b0;
    end else begin
      if (beat_valid_q) begin
        pkt_active_q <= !beat_last_q;
        if (beat_first) begin
          pkt_mc_q <= beat_mc;
          pkt_dest_q <= beat_dest;
          pkt_class_q <= beat_class;
        end
        if (beat_last_q) begin
          pkt_drop_q <= 1'b0;
          beat_idx_q <= {BEAT_IDX_W{1'b0}};
          byte_cnt_q <= {BYTE_CNT_W{1'b0}};
          cell_cnt_q <= {LEN_W{1'b0}};
        end else begin
          pkt_drop_q <= (pkt_drop_q && !beat_first) || drop_now;
          beat_idx_q <= beat_idx_q + 1'b1;
          if (beat_keep) begin
            byte_cnt_q <= pkt_bytes[BYTE_CNT_W-1:0];
            cell_cnt_q <= pkt_cells;
          end
        end
        if (alloc_now) begin
          cell_addr_q  <= offer_cell;
          cell_first_q <= beat_first;
        end
        if (alloc_now && beat_first) begin
          first_cell_q <= offer_cell;
        end
      end
      if (discard_now || idle_drop) begin
        pkt_drop_q <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (beat_valid_q && !upper_half) begin
      half_data_q <= beat_data_q;
    end
  end

  // Counts after a push or none, chosen by the push last, because the drop
  // decision behind the push arrives late in the cycle
  wire [WQ_CNT_W-1:0] wq_count_kept = wq_count_q - {{(WQ_CNT_W - 1) {1'b0}}, wq_pop};
  wire [WQ_CNT_W-1:0] wq_count_pushed = wq_count_kept + 1'b1;

  // Word queue. The free slot is written every cycle and kept only when the
  // word is pushed, so that the drop decision drives the pointer alone and
  // not the enables of the whole entry. A push never finds the queue full,
  // because tready needs two free slots.
  wire wq_open = (wq_count_q != WQ_FULL);

  assign wq_push = beat_keep && (upper_half || beat_last_q);
  assign wq_pop  = voq_wr_ready && (wq_count_q != {WQ_CNT_W{1'b0}});

  always @(posedge clk) begin
    if (wq_open) begin
      wq_mem[wq_wr_ptr_q] <= {beat_cell, beat_word, word_data, cell_end, hdr_word};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wq_rd_ptr_q <= {WQ_PTR_W{1'b0}};
      wq_wr_ptr_q <= {WQ_PTR_W{1'b0}};
      wq_count_q  <= {WQ_CNT_W{1'b0}};
    end else begin
      if (wq_push) begin
        wq_wr_ptr_q <= wq_wr_ptr_q + 1'b1;
      end
      if (wq_pop) begin
        wq_rd_ptr_q <= wq_rd_ptr_q + 1'b1;
      end
      wq_count_q <= wq_push ? wq_count_pushed : wq_count_kept;
    end
  end

  wire [WQ_ENTRY_W-1:0] wq_head = wq_mem[wq_rd_ptr_q];

  // Write register
  reg wr_valid_q;
  reg hdr_we_q;
  reg [ING_CELL_W-1:0] wr_cell_q;
  reg [WORD_IDX_W-1:0] wr_word_q;
  reg [WORD_W-1:0] wr_data_q;
  reg [HDR_W-1:0] hdr_data_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_valid_q <= 1'b0;
      hdr_we_q   <= 1'b0;
    end else begin
      wr_valid_q <= wq_pop;
      hdr_we_q   <= wq_pop && wq_head[HDR_W];
    end
  end

  always @(posedge clk) begin
    if (wq_pop) begin
      wr_cell_q  <= wq_head[WQ_ENTRY_W-1-:ING_CELL_W];
      wr_word_q  <= wq_head[HDR_W+1+WORD_W+:WORD_IDX_W];
      wr_data_q  <= wq_head[HDR_W+1+:WORD_W];
      hdr_data_q <= wq_head[HDR_W-1:0];
    end
  end

  assign ing_wr_valid = wr_valid_q;
  assign ing_wr_cell  = wr_cell_q;
  assign ing_wr_word  = wr_word_q;
  assign ing_wr_data  = wr_data_q;
  assign ing_hdr_we   = hdr_we_q;
  assign ing_hdr_cell = wr_cell_q;
  assign ing_hdr_data = hdr_data_q;

  // Decision register. A reinitialization empties the buffer in this cycle
  // and drops what we present in it, so what we decide in it must not reach
  // the new buffer: its allocation and commit are cleared. An abort still
  // goes out, marked late, so that the buffer takes its cells out of the
  // flushed count as it would have in the cycle before.
  wire commit_now = beat_keep && beat_last_q;
  wire abort_now = (drop_now && (cell_cnt_q != {LEN_W{1'b0}}) && !beat_first) || discard_now;

  // Cells the buffer holds for a packet we drop. In a reinitialization
  // cycle the buffer has dropped our allocation in flight, and it counts
  // these cells as flushed until the late abort takes them out again.
  wire [LEN_W-1:0] abort_held = cell_cnt_q - {{(LEN_W - 1) {1'b0}}, seq_reinit && alloc_q};
  wire [LEN_W+ING_CNT_W-1:0] cell_cnt_wide = {{ING_CNT_W{1'b0}}, abort_held};

  reg commit_q;
  reg out_mc_q;
  reg [GROUP_W-1:0] out_dest_q;
  reg [CLASS_W-1:0] out_class_q;
  reg [LEN_W-1:0] out_cells_q;
  reg rx_pkt_q;
  reg drop_q;
  reg [DROP_RSN_W-1:0] drop_rsn_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_q <= 1'b0;
      alloc_first_q <= 1'b0;
      alloc_class_q <= {CLASS_W{1'b0}};
      commit_q <= 1'b0;
      abort_q <= 1'b0;
      abort_keep_q <= 1'b0;
      abort_late_q <= 1'b0;
      abort_cells_q <= {ING_CNT_W{1'b0}};
      abort_head_q <= {ING_CELL_W{1'b0}};
      abort_class_q <= {CLASS_W{1'b0}};
      out_mc_q <= 1'b0;
      out_dest_q <= {GROUP_W{1'b0}};
      out_class_q <= {CLASS_W{1'b0}};
      out_cells_q <= {LEN_W{1'b0}};
      rx_pkt_q <= 1'b0;
      drop_q <= 1'b0;
      drop_rsn_q <= DROP_NONE;
    end else begin
      alloc_q <= alloc_now && !seq_reinit;
      alloc_first_q <= beat_first;
      alloc_class_q <= beat_class;
      commit_q <= commit_now && !seq_reinit;
      abort_q <= abort_now;
      abort_keep_q <= discard_now;
      abort_late_q <= seq_reinit;
      abort_cells_q <= cell_cnt_wide[ING_CNT_W-1:0];
      abort_head_q <= first_cell_q;
      abort_class_q <= beat_class;
      out_mc_q <= beat_mc;
      out_dest_q <= beat_dest;
      out_class_q <= beat_class;
      out_cells_q <= commit_now ? pkt_cells : abort_held;
      rx_pkt_q <= commit_now;
      drop_q <= drop_now;
      drop_rsn_q <= drop_rsn;
    end
  end

  // Allocation
  assign ing_alloc = alloc_q;
  assign ing_alloc_first = alloc_first_q;
  assign ing_alloc_class = alloc_class_q;

  // Packet end
  assign ing_commit = commit_q;
  assign ing_abort = abort_q;
  assign ing_abort_keep = abort_keep_q;
  assign ing_pkt_mc = out_mc_q;
  assign ing_pkt_dest = out_dest_q;
  assign ing_pkt_class = out_class_q;
  assign ing_pkt_cells = out_cells_q;

  // Statistics
  assign ing_rx_pkt = rx_pkt_q;
  assign ing_drop = drop_q;
  assign ing_drop_rsn = drop_rsn_q;

  wire unused_ok = &{
    1'b0,
    seq_phase,
    cell_bytes[CELL_BYTES_W-1:HDR_BYTES_W],
    cell_cnt_wide[LEN_W+ING_CNT_W-1:ING_CNT_W],
    EGR_CELLS[0],
    ITERATIONS[0]
  };

endmodule
