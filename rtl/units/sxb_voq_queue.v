// Unicast queue state of one input, one entry per VOQ ({output, class}) on
// each access side. The enqueue side knows the last committed packet, the
// delivery side the lengths the tile holds and the packets it has not been
// told of yet, and the dequeue side the cell of the head packet being sent.
// A commit or a slot release is applied per cycle, commits first, and each
// sends at most one row event.
module sxb_voq_queue #(
    parameter RADIX = 64,
    parameter DATA_W = 128,
    parameter CELL_BEATS = 8,
    parameter NUM_CLASSES = 4,
    parameter ITERATIONS = 4,
    parameter ING_CELLS = 128,
    parameter EGR_CELLS = 256,
    parameter MAX_PKT_BYTES = 9216,
    parameter VOQ_W = 8
) (
    input wire clk,
    input wire rst_n,

    // Committed packet
    input wire commit,
    input wire [VOQ_W-1:0] commit_voq,
    input wire [$clog2(ING_CELLS)-1:0] commit_first,
    input wire [8:0] commit_cells,

    // Dequeue of the matched VOQ
    input wire deq_take,
    input wire [VOQ_W-1:0] deq_voq,
    output wire deq_first,
    output wire [$clog2(ING_CELLS)-1:0] deq_cell,
    output wire [8:0] deq_len,

    // Header of the cell read, and the link behind it
    input wire hdr_valid,
    input wire [VOQ_W-1:0] hdr_voq,
    input wire hdr_last,
    input wire [$clog2(ING_CELLS)-1:0] hdr_next,

    // Row event
    output wire evt_valid,
    output wire evt_enq,
    output wire evt_len,
    output wire [VOQ_W-1:0] evt_voq,
    output wire [8:0] evt_cells,

    // Packet-link checks
    output wire pend_check,
    output wire pend_single,
    output wire pend_double,
    output wire [$clog2(ING_CELLS)-1:0] pend_addr,
    output wire deq_len_check,
    output wire deq_len_single,
    output wire deq_len_double
);

  `include "sxb_consts.vh"
  `include "sxb_defs.vh"

  localparam NUM_VOQ = 1 << VOQ_W;
  localparam LINK_CHECK_W = $clog2(ING_CELL_W + $clog2(ING_CELL_W) + 1) + 1;
  localparam PLEN_CHECK_W = $clog2(LEN_W + $clog2(LEN_W) + 1) + 1;
  localparam PLEN_W = LEN_W + PLEN_CHECK_W;
  localparam LINK_W = ING_CELL_W + LINK_CHECK_W;
  localparam [1:0] SLOTS_FULL = 2'd2;

  // ------------------------------------------------------------------
  // Packet links: length of each queued packet at its first cell, and
  // the first cell of the packet behind it
  // ------------------------------------------------------------------

  reg [PLEN_W-1:0] pkt_len_mem[0:ING_CELLS-1];
  reg [LINK_W-1:0] pkt_next_mem[0:ING_CELLS-1];
  wire [PLEN_CHECK_W-1:0] pkt_len_check;

  sxb_secded_enc #(
      .DATA_W (LEN_W),
      .CHECK_W(PLEN_CHECK_W)
  ) u_plen_enc (
      .data (commit_cells),
      .check(pkt_len_check)
  );

  always @(posedge clk) begin
    if (commit) begin
      pkt_len_mem[commit_first] <= {pkt_len_check, commit_cells};
    end
  end

  // ------------------------------------------------------------------
  // Queue operations: one commit or slot release per cycle
  // ------------------------------------------------------------------

  reg commit_q;
  reg [VOQ_W-1:0] commit_voq_q;
  reg [ING_CELL_W-1:0] commit_first_q;
  reg [LEN_W-1:0] commit_len_q;
  reg release_q;
  reg [VOQ_W-1:0] release_voq_q;
  wire release_start = deq_take && deq_first;
  wire [VOQ_W-1:0] release_start_voq = deq_voq;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_q <= 1'b0;
      commit_voq_q <= {VOQ_W{1'b0}};
      commit_first_q <= {ING_CELL_W{1'b0}};
      commit_len_q <= {LEN_W{1'b0}};
    end else begin
      commit_q <= commit;
      if (commit) begin
        commit_voq_q   <= commit_voq;
        commit_first_q <= commit_first;
        commit_len_q   <= commit_cells;
      end
    end
  end

  wire op_release = release_q && !commit_q;
  wire [VOQ_W-1:0] op_voq = commit_q ? commit_voq_q : release_voq_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_q <= 1'b0;
      release_voq_q <= {VOQ_W{1'b0}};
    end else if (release_start) begin
      release_q <= 1'b1;
      release_voq_q <= release_start_voq;
    end else if (op_release) begin
      release_q <= 1'b0;
    end
  end

  // Delivery side: length slots held by the tile and undelivered packets
  reg [2*NUM_VOQ-1:0] slots_q;
  reg [NUM_VOQ-1:0] pend_valid_q;
  reg [ING_CELL_W-1:0] pend_first_mem[0:NUM_VOQ-1];
  reg [ING_CELL_W-1:0] slot0_mem[0:NUM_VOQ-1];
  reg [ING_CELL_W-1:0] slot1_mem[0:NUM_VOQ-1];

  // Enqueue side: first cell of the last committed packet
  reg [ING_CELL_W-1:0] last_first_mem[0:NUM_VOQ-1];

  wire [1:0] op_slots = slots_q[op_voq*2+:2];
  wire op_pend = pend_valid_q[op_voq];
  wire [ING_CELL_W-1:0] op_pend_first = pend_first_mem[op_voq];
  wire [ING_CELL_W-1:0] op_last_first = last_first_mem[op_voq];
  wire [ING_CELL_W-1:0] op_slot1 = slot1_mem[op_voq];
  wire [PLEN_W-1:0] op_pend_len_raw = pkt_len_mem[op_pend_first];
  wire [LINK_W-1:0] op_pend_next_raw = pkt_next_mem[op_pend_first];
  wire [LEN_W-1:0] op_pend_len;
  wire [ING_CELL_W-1:0] op_pend_next;
  wire pend_len_single;
  wire pend_len_double;
  wire pend_next_single;
  wire pend_next_double;
  wire [LINK_CHECK_W-1:0] pkt_next_check;

  sxb_secded_dec #(
      .DATA_W (LEN_W),
      .CHECK_W(PLEN_CHECK_W)
  ) u_pend_len_dec (
      .data(op_pend_len_raw[LEN_W-1:0]),
      .check(op_pend_len_raw[PLEN_W-1:LEN_W]),
      .data_fixed(op_pend_len),
      .err_single(pend_len_single),
      .err_double(pend_len_double)
  );

  sxb_secded_dec #(
      .DATA_W (ING_CELL_W),
      .CHECK_W(LINK_CHECK_W)
  ) u_pend_next_dec (
      .data(op_pend_next_raw[ING_CELL_W-1:0]),
      .check(op_pend_next_raw[LINK_W-1:ING_CELL_W]),
      .data_fixed(op_pend_next),
      .err_single(pend_next_single),
      .err_double(pend_next_double)
  );

  sxb_secded_enc #(
      .DATA_W (ING_CELL_W),
      .CHECK_W(LINK_CHECK_W)
  ) u_pnext_enc (
      .data (commit_first_q),
      .check(pkt_next_check)
  );

  reg [1:0] op_slots_new;
  reg op_pend_new;
  reg op_pend_first_we;
  reg [ING_CELL_W-1:0] op_pend_first_new;
  reg op_slot0_we;
  reg [ING_CELL_W-1:0] op_slot0_new;
  reg op_slot1_we;
  reg [ING_CELL_W-1:0] op_slot1_new;
  reg op_next_we;
  reg op_evt_valid;
  reg op_evt_enq;
  reg op_evt_len;
  reg [LEN_W-1:0] op_evt_cells;

  always @(*) begin
    op_slots_new = op_slots;
    op_pend_new = op_pend;
    op_pend_first_we = 1'b0;
    op_pend_first_new = commit_first_q;
    op_slot0_we = 1'b0;
    op_slot0_new = commit_first_q;
    op_slot1_we = 1'b0;
    op_slot1_new = commit_first_q;
    op_next_we = 1'b0;
    op_evt_valid = 1'b0;
    op_evt_enq = 1'b0;
    op_evt_len = 1'b0;
    op_evt_cells = commit_len_q;
    if (commit_q) begin
      // Commit: give the tile the length now if a slot is free and nothing waits
      op_evt_valid = 1'b1;
      op_evt_enq   = 1'b1;
      if (op_pend) begin
        op_next_we = 1'b1;
      end else if (op_slots != SLOTS_FULL) begin
        op_evt_len   = 1'b1;
        op_slots_new = op_slots + 1'b1;
        if (op_slots == 2'd0) begin
          op_slot0_we = 1'b1;
        end else begin
          op_slot1_we = 1'b1;
        end
      end else begin
        op_pend_new = 1'b1;
        op_pend_first_we = 1'b1;
      end
    end else if (op_release) begin
      // Slot release: shift the slots and refill from the undelivered packets
      op_slot0_new = op_slot1;
      op_slot0_we  = (op_slots == SLOTS_FULL);
      op_slot1_new = op_pend_first;
      op_evt_cells = op_pend_len;
      if (op_pend) begin
        op_evt_valid = 1'b1;
        op_evt_len   = 1'b1;
        if (op_slots == SLOTS_FULL) begin
          op_slot1_we = 1'b1;
        end else begin
          op_slot0_we  = 1'b1;
          op_slot0_new = op_pend_first;
        end
        if (op_pend_first == op_last_first) begin
          op_pend_new = 1'b0;
        end else begin
          op_pend_first_we  = 1'b1;
          op_pend_first_new = op_pend_next;
        end
      end else begin
        op_slots_new = op_slots - 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slots_q <= {2 * NUM_VOQ{1'b0}};
      pend_valid_q <= {NUM_VOQ{1'b0}};
    end else begin
      slots_q[op_voq*2+:2] <= op_slots_new;
      pend_valid_q[op_voq] <= op_pend_new;
    end
  end

  always @(posedge clk) begin
    if (op_pend_first_we) begin
      pend_first_mem[op_voq] <= op_pend_first_new;
    end
    if (op_slot0_we) begin
      slot0_mem[op_voq] <= op_slot0_new;
    end
    if (op_slot1_we) begin
      slot1_mem[op_voq] <= op_slot1_new;
    end
    if (op_next_we) begin
      pkt_next_mem[op_last_first] <= {pkt_next_check, commit_first_q};
    end
    if (commit_q) begin
      last_first_mem[op_voq] <= commit_first_q;
    end
  end

  // Row event
  reg evt_valid_q;
  reg evt_enq_q;
  reg evt_len_q;
  reg [VOQ_W-1:0] evt_voq_q;
  reg [LEN_W-1:0] evt_cells_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_valid_q <= 1'b0;
      evt_enq_q   <= 1'b0;
      evt_len_q   <= 1'b0;
      evt_voq_q   <= {VOQ_W{1'b0}};
      evt_cells_q <= {LEN_W{1'b0}};
    end else begin
      evt_valid_q <= op_evt_valid;
      evt_enq_q   <= op_evt_enq;
      evt_len_q   <= op_evt_len;
      if (op_evt_valid) begin
        evt_voq_q   <= op_voq;
        evt_cells_q <= op_evt_cells;
      end
    end
  end

  assign evt_valid = evt_valid_q;
  assign evt_enq   = evt_enq_q;
  assign evt_len   = evt_len_q;
  assign evt_voq   = evt_voq_q;
  assign evt_cells = evt_cells_q;


  // ------------------------------------------------------------------
  // Dequeue side: cell of the head packet being sent
  // ------------------------------------------------------------------

  reg [NUM_VOQ-1:0] in_pkt_q;
  reg [ING_CELL_W-1:0] cur_cell_mem[0:NUM_VOQ-1];

  assign deq_first = !in_pkt_q[deq_voq];
  assign deq_cell  = deq_first ? slot0_mem[deq_voq] : cur_cell_mem[deq_voq];

  wire [PLEN_W-1:0] deq_len_raw = pkt_len_mem[deq_cell];

  wire deq_len_ecc_single;
  wire deq_len_ecc_double;

  sxb_secded_dec #(
      .DATA_W (LEN_W),
      .CHECK_W(PLEN_CHECK_W)
  ) u_deq_len_dec (
      .data(deq_len_raw[LEN_W-1:0]),
      .check(deq_len_raw[PLEN_W-1:LEN_W]),
      .data_fixed(deq_len),
      .err_single(deq_len_ecc_single),
      .err_double(deq_len_ecc_double)
  );


  // Head cell of the VOQ after this one, once the header says where the packet ends
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_pkt_q <= {NUM_VOQ{1'b0}};
    end else if (hdr_valid) begin
      in_pkt_q[hdr_voq] <= !hdr_last;
    end
  end

  always @(posedge clk) begin
    if (hdr_valid) begin
      cur_cell_mem[hdr_voq] <= hdr_next;
    end
  end


  // Packet-link checks. The packet link of the newest packet is never
  // written, so it is checked only when a packet follows.
  wire pend_read = op_release && op_pend;
  wire pend_next_read = pend_read && (op_pend_first != op_last_first);

  assign pend_check = pend_read;
  assign pend_single = (pend_read && pend_len_single) || (pend_next_read && pend_next_single);
  assign pend_double = (pend_read && pend_len_double) || (pend_next_read && pend_next_double);
  assign pend_addr = op_pend_first;
  assign deq_len_check = deq_take && deq_first;
  assign deq_len_single = deq_len_ecc_single;
  assign deq_len_double = deq_len_ecc_double;

  wire unused_ok = &{1'b0, DATA_W[0], CELL_BEATS[0], NUM_CLASSES[0], ITERATIONS[0], RADIX[0],
                     EGR_CELLS[0], MAX_PKT_BYTES[0]};

endmodule
