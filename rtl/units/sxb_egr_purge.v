// Purge and flush work of one output. A purge strobe marks its source, and
// the engine walks that source's open contexts one at a time, reading each
// record and splicing its chain onto the free list with its whole reservation
// as credit. After a disable and its drain every source is marked at once.
// Packets dropped for ERR take only the splice slots that the purge leaves,
// and those that complete while one waits are chained and freed together.
module sxb_egr_purge #(
    parameter RADIX = 64,
    // verilator lint_off UNUSEDPARAM
    parameter DATA_W = 128,
    // verilator lint_on UNUSEDPARAM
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
    input wire csr_port_en,
    input wire slot_write,

    // Purge of one source
    input wire seq_purge_valid,
    input wire [$clog2(RADIX)-1:0] seq_purge_src,

    // Arrivals and contexts
    input wire [2 * RADIX * NUM_CLASSES-1:0] ctx_open,
    input wire arr_alloc,
    input wire arr_valid_s1,
    input wire arr_valid_s2,
    input wire fl_push,
    input wire fl_drop,
    input wire [$clog2(EGR_CELLS)-1:0] ctx_old_head,
    input wire [$clog2(EGR_CELLS)-1:0] ctx_old_tail,
    input wire [$clog2(EGR_CELLS + 1)-1:0] ctx_old_count,
    input wire [$clog2(EGR_CELLS + 1)-1:0] ctx_old_len,
    output wire pg_read,
    output wire [$clog2(2 * RADIX * NUM_CLASSES)-1:0] pg_found_ctx,
    output wire pg_clear,
    output wire [$clog2(2 * RADIX * NUM_CLASSES)-1:0] pg_clear_ctx,

    // Packets dropped for ERR
    input wire err_done,
    input wire [$clog2(EGR_CELLS)-1:0] cmp_head,
    input wire [$clog2(EGR_CELLS)-1:0] cmp_tail,
    input wire [$clog2(EGR_CELLS + 1)-1:0] cmp_count,

    // Splices onto the free list
    output wire fl_splice,
    output wire [$clog2(EGR_CELLS)-1:0] fl_splice_head,
    output wire [$clog2(EGR_CELLS)-1:0] fl_splice_tail,
    output wire [$clog2(EGR_CELLS + 1)-1:0] fl_splice_cells,
    output reg sp_err_valid,
    output wire sp_take_err,
    output wire sp_take_pg,
    output wire err_join,
    output wire [$clog2(EGR_CELLS)-1:0] err_join_tail,
    output reg [$clog2(EGR_CELLS + 1)-1:0] pg_reserved,

    output wire pg_discard,
    output wire pg_idle,
    output wire egr_flush_busy
);

  `include "sxb_consts.vh"
  `include "sxb_defs.vh"

  localparam NUM_CTX = 2 * RADIX * NUM_CLASSES;
  localparam CTX_W = $clog2(NUM_CTX);
  localparam integer RADIX_INT = RADIX;
  localparam integer CLASSES_INT = NUM_CLASSES;
  localparam [CTX_W-1:0] CTX_RADIX = RADIX_INT[CTX_W-1:0];
  localparam [CTX_W-1:0] CTX_CLASSES = CLASSES_INT[CTX_W-1:0];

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

  // Error drops waiting for a splice slot, as one chain
  reg [EGR_CELL_W-1:0] sp_err_head;
  reg [EGR_CELL_W-1:0] sp_err_tail;
  reg [CRED_W-1:0] sp_err_cells;

  // Purge engine
  localparam PG_IDLE = 2'd0;
  localparam PG_SCAN = 2'd1;
  localparam PG_READ = 2'd2;
  localparam PG_SPLICE = 2'd3;

  reg [1:0] pg_state;
  reg [RADIX-1:0] pg_pend;
  reg pg_for_disable;
  reg [PORT_W-1:0] pg_src;
  reg [CTX_W-1:0] pg_ctx;
  reg [EGR_CELL_W-1:0] pg_head;
  reg [EGR_CELL_W-1:0] pg_tail;
  reg [CRED_W-1:0] pg_cells;

  wire [NUM_CLASSES-1:0] pg_uc_active = ctx_open[ctx_of(
      1'b0, pg_src, {CLASS_W{1'b0}}
  )+:NUM_CLASSES];
  wire [NUM_CLASSES-1:0] pg_mc_active = ctx_open[ctx_of(
      1'b1, pg_src, {CLASS_W{1'b0}}
  )+:NUM_CLASSES];

  reg pg_found;
  reg pg_found_mc;
  reg [CLASS_W-1:0] pg_found_class;
  integer pg_class;
  always @(*) begin
    pg_found = 1'b0;
    pg_found_mc = 1'b0;
    pg_found_class = {CLASS_W{1'b0}};
    for (pg_class = NUM_CLASSES - 1; pg_class >= 0; pg_class = pg_class - 1) begin
      if (pg_mc_active[pg_class]) begin
        pg_found = 1'b1;
        pg_found_mc = 1'b1;
        pg_found_class = pg_class[CLASS_W-1:0];
      end
    end
    for (pg_class = NUM_CLASSES - 1; pg_class >= 0; pg_class = pg_class - 1) begin
      if (pg_uc_active[pg_class]) begin
        pg_found = 1'b1;
        pg_found_mc = 1'b0;
        pg_found_class = pg_class[CLASS_W-1:0];
      end
    end
  end

  assign pg_found_ctx = ctx_of(pg_found_mc, pg_src, pg_found_class);

  reg pg_any;
  reg [PORT_W-1:0] pg_next_src;
  integer pg_port;
  always @(*) begin
    pg_any = 1'b0;
    pg_next_src = {PORT_W{1'b0}};
    for (pg_port = RADIX - 1; pg_port >= 0; pg_port = pg_port - 1) begin
      if (pg_pend[pg_port]) begin
        pg_any = 1'b1;
        pg_next_src = pg_port[PORT_W-1:0];
      end
    end
  end

  // Port disable. Once the cells in flight have drained, every partial packet
  // is purged like a source purge, because the inputs drop the rest of it.
  // The purge follows every disable, even when the port is enabled again
  // before the drain is over.
  localparam DRAIN_CYCLES = 6 * CELL_BEATS + DEQ_LAT + XBAR_LAT;
  localparam DRAIN_W = $clog2(DRAIN_CYCLES);
  localparam integer DRAIN_LAST_INT = DRAIN_CYCLES - 1;
  localparam [DRAIN_W-1:0] DRAIN_LAST = DRAIN_LAST_INT[DRAIN_W-1:0];

  reg port_en_q;
  reg dis_wait_on;
  reg [DRAIN_W-1:0] dis_wait;

  wire dis_start = port_en_q && !csr_port_en;
  wire dis_purge = dis_wait_on && (dis_wait == DRAIN_LAST);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_en_q <= 1'b1;
      dis_wait_on <= 1'b0;
      dis_wait <= {DRAIN_W{1'b0}};
    end else begin
      port_en_q <= csr_port_en;
      if (dis_start) begin
        dis_wait_on <= 1'b1;
        dis_wait <= {DRAIN_W{1'b0}};
      end else if (dis_purge) begin
        dis_wait_on <= 1'b0;
      end else if (dis_wait_on) begin
        dis_wait <= dis_wait + 1'b1;
      end
    end
  end

  // The context port is taken by arrivals in both of their cycles, and the
  // purge also waits for the open flags of the cycle after
  wire ctx_free = !arr_alloc && !arr_valid_s1 && !arr_valid_s2;
  assign pg_read = (pg_state == PG_SCAN) && pg_found && ctx_free;
  // A splice takes a slot that no other free-list operation uses: an even
  // slot without an arrival, or an odd slot in which the sender frees no cell
  // and no packet is dropped under a first cell. The purge goes first, so an
  // error drop can never starve it, and at CELL_BEATS 4 it still finds the
  // even slot between two arrivals when drops and frees take every odd slot.
  wire sp_slot = slot_write ? !arr_alloc : !(fl_push || fl_drop);
  assign sp_take_pg = (pg_state == PG_SPLICE) && sp_slot;
  assign sp_take_err = sp_err_valid && sp_slot && !sp_take_pg;

  assign pg_clear = (pg_state == PG_READ);
  assign pg_clear_ctx = pg_ctx;

  // Flush work still to do. The sequencer holds FLUSH_DONE of a disabled port
  // until this falls, because a purge that has not yet reached a source would
  // drop a packet that the source sends after the port is enabled again. A
  // purge strobe counts from its own cycle, so the sequencer never samples
  // the flag between the strobe and the pending bit it sets.
  reg egr_flush_busy_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      egr_flush_busy_q <= 1'b0;
    end else begin
      egr_flush_busy_q <= dis_start || dis_wait_on || seq_purge_valid || pg_any ||
          (pg_state != PG_IDLE);
    end
  end

  assign egr_flush_busy = egr_flush_busy_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pg_state <= PG_IDLE;
      pg_pend <= {RADIX{1'b0}};
      pg_for_disable <= 1'b0;
    end else begin
      case (pg_state)
        PG_IDLE: begin
          if (pg_any) begin
            pg_state <= PG_SCAN;
          end
        end
        PG_SCAN: begin
          if (!pg_found) begin
            pg_state <= PG_IDLE;
          end else if (pg_read) begin
            pg_state <= PG_READ;
          end
        end
        PG_READ: begin
          pg_state <= PG_SPLICE;
        end
        default: begin
          if (sp_take_pg) begin
            pg_state <= PG_SCAN;
          end
        end
      endcase

      if (dis_purge) begin
        pg_for_disable <= 1'b1;
      end else if (pg_state == PG_IDLE && !pg_any) begin
        pg_for_disable <= 1'b0;
      end

      if (pg_state == PG_IDLE && pg_any) begin
        pg_pend[pg_next_src] <= 1'b0;
      end
      if (seq_purge_valid) begin
        pg_pend[seq_purge_src] <= 1'b1;
      end
      if (dis_purge) begin
        pg_pend <= {RADIX{1'b1}};
      end
    end
  end

  always @(posedge clk) begin
    if (pg_state == PG_IDLE) begin
      pg_src <= pg_next_src;
    end
    if (pg_read) begin
      pg_ctx <= pg_found_ctx;
    end
    if (pg_state == PG_READ) begin
      pg_head <= ctx_old_head;
      pg_tail <= ctx_old_tail;
      pg_cells <= ctx_old_count;
      pg_reserved <= ctx_old_len;
    end
  end

  // Error drop chain. A packet completes only in an even slot, where the
  // arrival link port is idle, so a packet that completes while the chain
  // waits is linked behind its tail through that port. One that completes in
  // the cycle the chain is spliced starts a new chain instead, because the
  // splice is already linking the old tail to the free list.
  assign err_join = err_done && sp_err_valid && !sp_take_err;
  assign err_join_tail = sp_err_tail;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sp_err_valid <= 1'b0;
    end else begin
      if (err_done) begin
        sp_err_valid <= 1'b1;
      end else if (sp_take_err) begin
        sp_err_valid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (err_join) begin
      sp_err_tail  <= cmp_tail;
      sp_err_cells <= sp_err_cells + cmp_count;
    end else if (err_done) begin
      sp_err_head  <= cmp_head;
      sp_err_tail  <= cmp_tail;
      sp_err_cells <= cmp_count;
    end
  end

  assign fl_splice = sp_take_err || sp_take_pg;
  assign fl_splice_head = sp_take_err ? sp_err_head : pg_head;
  assign fl_splice_tail = sp_take_err ? sp_err_tail : pg_tail;
  assign fl_splice_cells = sp_take_err ? sp_err_cells : pg_cells;

  // A partial packet purged while the port is disabled, or in the pass that
  // follows a disable, counts as discarded
  assign pg_discard = sp_take_pg && (pg_for_disable || !csr_port_en);
  assign pg_idle = (pg_state == PG_IDLE) && !pg_any;

endmodule
