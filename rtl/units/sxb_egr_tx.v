// Sender of one output. It takes packets from the completion queue in order,
// walks their cells and reads one word per odd slot into a two-word buffer, so
// a packet leaves without gaps at one beat per cycle. Each cell is handed back
// to the free list after its last read. A packet that was waiting or arrives
// while the port is disabled is doomed: it is walked without reads, or its
// words are dropped from the buffer, unless its first beat is already shown.
module sxb_egr_tx #(
    parameter RADIX = 64,
    parameter DATA_W = 128,
    parameter CELL_BEATS = 8,
    // verilator lint_off UNUSEDPARAM
    parameter NUM_CLASSES = 4,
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
    input wire slot_read,
    input wire csr_port_en,

    // Completed packets
    input wire cq_push,
    input wire [$clog2(EGR_CELLS)-1:0] cq_head,
    input wire [$clog2(RADIX)-1:0] cq_src,
    input wire [2:0] cq_class,
    input wire cq_mc,

    // Cell state of the walked cell
    output wire [$clog2(EGR_CELLS)-1:0] tx_meta_cell,
    input wire [$clog2(EGR_CELLS)-1:0] meta_next,
    input wire meta_last,
    input wire [$clog2(DATA_W / 8)+$clog2(CELL_BEATS)-1:0] meta_bytes_less,

    // Reassembly memory reads
    output wire tx_ram_read,
    output wire [$clog2(EGR_CELLS * CELL_BEATS / 2)-1:0] tx_ram_addr,
    input wire [2*DATA_W-1:0] ram_rdata,

    // Freed cells and packet events
    output wire tx_free,
    output wire [$clog2(EGR_CELLS)-1:0] tx_free_cell,
    output wire tx_pkt,
    output wire tx_discard,
    output wire tx_drop_pkt,

    // AXI4-Stream master
    output wire m_tvalid,
    input wire m_tready,
    output wire [DATA_W-1:0] m_tdata,
    output wire [(DATA_W / 8)-1:0] m_tkeep,
    output wire m_tlast,
    output wire [7:0] m_tdest,
    output wire [3:0] m_tuser
);

  `include "sxb_consts.vh"
  `include "sxb_defs.vh"

  localparam BEAT_SHIFT = $clog2(BEAT_BYTES);
  localparam WORD_SHIFT = BEAT_SHIFT + 1;

  // Completion queue entries
  localparam CQ_HEAD_LSB = 0;
  localparam CQ_SRC_LSB = EGR_CELL_W;
  localparam CQ_CLASS_LSB = EGR_CELL_W + PORT_W;
  localparam CQ_MC_BIT = EGR_CELL_W + PORT_W + CLASS_W;
  localparam CQ_W = EGR_CELL_W + PORT_W + CLASS_W + 1;

  // Completion queue
  reg [EGR_CELL_W-1:0] cq_wr_ptr;
  reg [EGR_CELL_W-1:0] cq_rd_ptr;
  reg [CRED_W-1:0] cq_count;
  reg cq_rd_wait;
  reg nx_valid;
  reg [CQ_W-1:0] nx_entry;

  wire [CQ_W-1:0] cq_entry = {cq_mc, cq_class, cq_src, cq_head};
  wire [CQ_W-1:0] cq_rdata;
  wire nx_take;
  wire cq_bypass = cq_push && (cq_count == {CRED_W{1'b0}}) && !cq_rd_wait && !nx_valid;
  wire cq_write = cq_push && !cq_bypass;
  wire cq_read = !cq_push && (cq_count != {CRED_W{1'b0}}) && !cq_rd_wait && !nx_valid;

  sxb_ram_sp #(
      .DEPTH(EGR_CELLS),
      .WIDTH(CQ_W)
  ) u_cq_ram (
      .clk(clk),
      .en(cq_write || cq_read),
      .we(cq_write),
      .addr(cq_write ? cq_wr_ptr : cq_rd_ptr),
      .wdata(cq_entry),
      .rdata(cq_rdata)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cq_wr_ptr  <= {EGR_CELL_W{1'b0}};
      cq_rd_ptr  <= {EGR_CELL_W{1'b0}};
      cq_count   <= {CRED_W{1'b0}};
      cq_rd_wait <= 1'b0;
      nx_valid   <= 1'b0;
    end else begin
      if (cq_write) begin
        cq_wr_ptr <= cq_wr_ptr + 1'b1;
      end
      if (cq_read) begin
        cq_rd_ptr <= cq_rd_ptr + 1'b1;
      end
      cq_count   <= cq_count + {{(CRED_W - 1) {1'b0}}, cq_write} - {{(CRED_W - 1) {1'b0}}, cq_read};
      cq_rd_wait <= cq_read;

      if (cq_bypass || cq_rd_wait) begin
        nx_valid <= 1'b1;
      end else if (nx_take) begin
        nx_valid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (cq_bypass) begin
      nx_entry <= cq_entry;
    end else if (cq_rd_wait) begin
      nx_entry <= cq_rdata;
    end
  end

  // Packets at the front of the queue that were stored while the port was
  // disabled. They stay doomed if the port comes back before they are taken.
  reg [CRED_W-1:0] cq_doomed;

  wire [CRED_W-1:0] cq_queued = cq_count + {{(CRED_W - 1) {1'b0}}, cq_rd_wait} +
      {{(CRED_W - 1) {1'b0}}, nx_valid};
  wire nx_doomed = !csr_port_en || (cq_doomed != {CRED_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cq_doomed <= {CRED_W{1'b0}};
    end else if (!csr_port_en) begin
      cq_doomed <= cq_queued + {{(CRED_W - 1) {1'b0}}, cq_push} - {{(CRED_W - 1) {1'b0}}, nx_take};
    end else if (nx_take && (cq_doomed != {CRED_W{1'b0}})) begin
      cq_doomed <= cq_doomed - 1'b1;
    end
  end

  // Sender: walks the cells of one packet, one word per odd slot
  reg rd_busy;
  reg rd_discard;
  reg rd_doomed;
  reg [EGR_CELL_W-1:0] rd_cell;
  reg [WORD_IDX_W-1:0] rd_word;
  reg [PORT_W-1:0] rd_src;
  reg [TUSER_OUT_W-1:0] rd_user;
  reg rd_meta_valid;
  reg rd_cell_last;
  reg [EGR_CELL_W-1:0] rd_next;
  reg [WORD_IDX_W-1:0] rd_last_word;
  reg rd_last_two;
  reg [BEAT_BYTES-1:0] rd_last_keep;

  wire rd_fetch = rd_busy && !rd_meta_valid;

  reg [BEAT_BYTES-1:0] meta_keep;
  integer keep_byte;
  always @(*) begin
    for (keep_byte = 0; keep_byte < BEAT_BYTES; keep_byte = keep_byte + 1) begin
      meta_keep[keep_byte] = (keep_byte <= meta_bytes_less[BEAT_SHIFT-1:0]);
    end
  end

  // Output buffer state
  reg [1:0] tx_count;
  wire tx_pop;
  wire tx_push;
  reg tg_valid;
  reg tx_in_pkt;

  // The read data holds in the memory until the next read, so it serves as a
  // third buffer entry. Counting it keeps m_tready off the read decision.
  wire tx_room = !(tg_valid && (tx_count == 2'd2));

  wire rd_go = rd_busy && rd_meta_valid && slot_read && (rd_discard || tx_room);
  wire rd_cell_end = rd_discard || (rd_word == rd_last_word);
  wire rd_pkt_end = rd_go && rd_cell_end && rd_cell_last;

  assign nx_take = nx_valid && (!rd_busy || rd_pkt_end);
  assign tx_ram_read = rd_go && !rd_discard;
  assign tx_ram_addr = {rd_cell, rd_word};
  assign tx_free = rd_go && rd_cell_end;
  assign tx_free_cell = rd_cell;
  assign tx_meta_cell = rd_cell;
  assign tx_discard = rd_pkt_end && rd_discard;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_busy <= 1'b0;
      rd_meta_valid <= 1'b0;
      rd_doomed <= 1'b0;
    end else begin
      if (nx_take) begin
        rd_doomed <= nx_doomed;
      end else if (!csr_port_en) begin
        rd_doomed <= 1'b1;
      end

      if (nx_take) begin
        rd_busy <= 1'b1;
        rd_meta_valid <= 1'b0;
      end else begin
        if (rd_pkt_end) begin
          rd_busy <= 1'b0;
        end
        if (rd_fetch) begin
          rd_meta_valid <= 1'b1;
        end else if (rd_go && rd_cell_end) begin
          rd_meta_valid <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (nx_take) begin
      rd_cell <= nx_entry[CQ_HEAD_LSB+:EGR_CELL_W];
      rd_word <= {WORD_IDX_W{1'b0}};
      rd_src <= nx_entry[CQ_SRC_LSB+:PORT_W];
      rd_user <= {nx_entry[CQ_MC_BIT], nx_entry[CQ_CLASS_LSB+:CLASS_W]};
      rd_discard <= nx_doomed;
    end else if (rd_go) begin
      if (rd_cell_end) begin
        rd_cell <= rd_next;
        rd_word <= {WORD_IDX_W{1'b0}};
      end else begin
        rd_word <= rd_word + 1'b1;
      end
    end

    if (rd_fetch) begin
      rd_cell_last <= meta_last;
      rd_next <= meta_next;
      rd_last_word <= meta_bytes_less[WORD_SHIFT+:WORD_IDX_W];
      rd_last_two <= meta_bytes_less[BEAT_SHIFT];
      rd_last_keep <= meta_keep;
    end
  end

  // Tag of the word held in the memory output
  reg tg_two;
  reg tg_last;
  reg [BEAT_BYTES-1:0] tg_keep;
  reg [PORT_W-1:0] tg_src;
  reg [TUSER_OUT_W-1:0] tg_user;

  wire tg_final = rd_cell_end && rd_cell_last;
  reg tg_doomed;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tg_valid  <= 1'b0;
      tg_doomed <= 1'b0;
    end else begin
      if (tx_ram_read) begin
        tg_valid <= 1'b1;
      end else if (tx_push) begin
        tg_valid <= 1'b0;
      end

      if (tx_ram_read) begin
        tg_doomed <= rd_doomed || !csr_port_en;
      end else if (!csr_port_en) begin
        tg_doomed <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (tx_ram_read) begin
      tg_two  <= !rd_cell_end || rd_last_two;
      tg_last <= tg_final;
      tg_keep <= rd_last_keep;
      tg_src  <= rd_src;
      tg_user <= rd_user;
    end
  end

  // Output buffer of two words. The head is always entry 0, so the outputs
  // need only the half select.
  reg [WORD_W-1:0] tx_data[0:1];
  reg tx_two[0:1];
  reg tx_last[0:1];
  reg [BEAT_BYTES-1:0] tx_keep[0:1];
  reg [PORT_W-1:0] tx_src[0:1];
  reg [TUSER_OUT_W-1:0] tx_user[0:1];
  reg tx_half;

  // A disabled port starts no packet. Outside a packet a doomed head word is
  // dropped instead of shown, but never once tvalid is up: a first beat shown
  // to a stalled sink stays until it is taken and its packet is finished.
  // Every word in flight is doomed while the port is disabled, so a packet is
  // dropped to its end even if the port comes back meanwhile.
  reg [1:0] tx_doomed;
  reg tx_shown;

  wire tx_any = (tx_count != 2'd0);
  wire tx_drop = tx_any && !tx_in_pkt && !tx_shown && (tx_doomed[0] || !csr_port_en);

  wire tx_word_end = tx_half || !tx_two[0];
  wire tx_beat = m_tvalid && m_tready;
  assign tx_pop  = (tx_beat && tx_word_end) || tx_drop;

  // Entry written by an arriving word, after a pop if there is one
  assign tx_push = tg_valid && ((tx_count != 2'd2) || tx_pop);
  wire tx_fill_second = (tx_count == 2'd2) || ((tx_count == 2'd1) && !tx_pop);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_count  <= 2'd0;
      tx_half   <= 1'b0;
      tx_in_pkt <= 1'b0;
      tx_doomed <= 2'b00;
      tx_shown  <= 1'b0;
    end else begin
      tx_count <= tx_count + {1'b0, tx_push} - {1'b0, tx_pop};
      tx_shown <= m_tvalid && !m_tready;
      if (tx_pop) begin
        tx_half <= 1'b0;
      end else if (tx_beat) begin
        tx_half <= 1'b1;
      end
      if (tx_beat) begin
        tx_in_pkt <= !m_tlast;
      end

      if (tx_push && !tx_fill_second) begin
        tx_doomed[0] <= tg_doomed || !csr_port_en;
      end else if (tx_pop) begin
        tx_doomed[0] <= tx_doomed[1] || !csr_port_en;
      end else begin
        tx_doomed[0] <= tx_doomed[0] || !csr_port_en;
      end
      if (tx_push && tx_fill_second) begin
        tx_doomed[1] <= tg_doomed || !csr_port_en;
      end else begin
        tx_doomed[1] <= tx_doomed[1] || !csr_port_en;
      end
    end
  end

  always @(posedge clk) begin
    if (tx_pop) begin
      tx_data[0] <= tx_data[1];
      tx_two[0]  <= tx_two[1];
      tx_last[0] <= tx_last[1];
      tx_keep[0] <= tx_keep[1];
      tx_src[0]  <= tx_src[1];
      tx_user[0] <= tx_user[1];
    end
    if (tx_push && !tx_fill_second) begin
      tx_data[0] <= ram_rdata;
      tx_two[0]  <= tg_two;
      tx_last[0] <= tg_last;
      tx_keep[0] <= tg_keep;
      tx_src[0]  <= tg_src;
      tx_user[0] <= tg_user;
    end
    if (tx_push && tx_fill_second) begin
      tx_data[1] <= ram_rdata;
      tx_two[1]  <= tg_two;
      tx_last[1] <= tg_last;
      tx_keep[1] <= tg_keep;
      tx_src[1]  <= tg_src;
      tx_user[1] <= tg_user;
    end
  end

  assign m_tvalid = tx_any && !tx_drop;
  assign m_tdata = tx_half ? tx_data[0][DATA_W+:DATA_W] : tx_data[0][0+:DATA_W];
  assign m_tlast = tx_last[0] && tx_word_end;
  assign m_tkeep = m_tlast ? tx_keep[0] : {BEAT_BYTES{1'b1}};
  assign m_tdest = {{(TDEST_OUT_W - PORT_W) {1'b0}}, tx_src[0]};
  assign m_tuser = tx_user[0];
  assign tx_pkt = tx_beat && m_tlast;
  assign tx_drop_pkt = tx_drop && tx_last[0];

endmodule
