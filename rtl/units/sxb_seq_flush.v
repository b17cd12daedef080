// Flush and reinitialization sequencing of the sequencer.
// Ports with a pending reinitialization or a new disable are served one pass
// at a time, and a pass picks its port only in a snapshot cycle, which masks
// the port from that snapshot on. Once the cell times in flight have drained
// we walk the tile rows to return the multicast reservations that no output
// will use, raise the reinit, purge and flush strobes in the cycle after a
// snapshot, and keep the row masked until every output that can receive from
// the port again has finished purging it.
module sxb_seq_flush #(
    parameter RADIX = 64,
    parameter DATA_W = 128,
    parameter CELL_BEATS = 8,
    parameter ITERATIONS = 4,
    parameter ING_CELLS = 128,
    parameter EGR_CELLS = 256,
    parameter MAX_PKT_BYTES = 9216
) (
    input wire clk,
    input wire rst_n,
    input wire seq_snap,
    input wire [RADIX-1:0] csr_port_en,
    input wire [RADIX-1:0] seq_port_en_q,
    input wire [RADIX-1:0] voq_reinit_req,
    input wire [RADIX-1:0] egr_flush_busy,

    // Served port
    output wire [RADIX-1:0] flush_row_mask,
    output wire flush_act,
    output wire flush_act_disable,
    output wire [$clog2(RADIX)-1:0] flush_act_port,

    // Reservation walk over the tile rows
    output wire seq_walk_valid,
    output wire [$clog2(RADIX)-1:0] seq_walk_row,
    output wire walk_disable,
    output wire [$clog2(RADIX)-1:0] walk_port,

    output wire [RADIX-1:0] seq_reinit,
    output wire seq_flush_valid,
    output wire [$clog2(RADIX)-1:0] seq_flush_port,
    output wire seq_purge_valid,
    output wire [$clog2(RADIX)-1:0] seq_purge_src,
    output wire [RADIX-1:0] seq_flush_done
);

  `include "sxb_consts.vh"
  `include "sxb_defs.vh"

  // Cycles from the masked snapshot until the last cell of its round has
  // reached the output: rest of the cell time, the next cell time, dequeue
  // and crossbar latency, and a margin for the egress write.
  localparam integer DRAIN_NUM = 2 * CELL_BEATS + DEQ_LAT + XBAR_LAT + 4;
  localparam DRAIN_W = $clog2(DRAIN_NUM + 1);
  localparam [DRAIN_W-1:0] DRAIN_CYCLES = DRAIN_NUM[DRAIN_W-1:0];
  localparam integer LAST_ROW_NUM = RADIX - 1;
  localparam [PORT_W-1:0] LAST_ROW = LAST_ROW_NUM[PORT_W-1:0];

  // The formal harness names ACT by its code, so the codes of the older
  // states are kept
  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_PURGE = 3'd1;
  localparam [2:0] ST_DRAIN = 3'd2;
  localparam [2:0] ST_WALK = 3'd3;
  localparam [2:0] ST_ALIGN = 3'd4;
  localparam [2:0] ST_ACT = 3'd5;

  integer port;

  // Requests. A reinit request of the served port up to its ACT is served by
  // that ACT, because the buffer asks only once until it is reinitialized.
  // A second pass would empty the input again after it had taken new packets.
  reg [RADIX-1:0] reinit_pend_q;
  reg [RADIX-1:0] disable_pend_q;
  reg [2:0] state_q;
  reg [PORT_W-1:0] port_q;
  reg disable_q;
  reg [DRAIN_W-1:0] drain_q;
  reg [PORT_W-1:0] row_q;
  reg [RADIX-1:0] served_q;

  wire [RADIX-1:0] pending = reinit_pend_q | disable_pend_q;
  wire idle = (state_q == ST_IDLE);
  wire pick_any;
  wire [RADIX-1:0] pick_grant;
  wire [RADIX-1:0] pick_above;
  reg [RADIX-1:0] above_q;

  // A pass starts only at a snapshot, from the ports waiting in that cycle
  sxb_seq_pick #(
      .WIDTH(RADIX)
  ) u_pick (
      .req(pending & {RADIX{idle && seq_snap}}),
      .above(above_q),
      .any(pick_any),
      .grant(pick_grant),
      .above_next(pick_above)
  );

  reg [PORT_W-1:0] pick_port;

  always @(*) begin
    pick_port = {PORT_W{1'b0}};
    for (port = 0; port < RADIX; port = port + 1)
    if (pick_grant[port]) pick_port = port[PORT_W-1:0];
  end

  wire act = (state_q == ST_ACT);
  wire [RADIX-1:0] act_onehot = served_q & {RADIX{act}};
  wire [RADIX-1:0] disable_new = seq_port_en_q & ~csr_port_en;

  // Outputs whose own flush is still open. They get nothing new before their
  // FLUSH_DONE, which waits for every purge they were sent, so the purge
  // wait of a pass leaves them out.
  reg [RADIX-1:0] own_flush_q;
  wire [RADIX-1:0] done_now;

  // The egress flags rise in the cycle after the purge strobe, which is the
  // first cycle of the wait
  wire purge_busy = |(egr_flush_busy & ~own_flush_q);
  wire purge_over = (state_q == ST_PURGE) && !purge_busy;
  wire [RADIX-1:0] pass_over = served_q & {RADIX{purge_over}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reinit_pend_q <= {RADIX{1'b0}};
      disable_pend_q <= {RADIX{1'b0}};
      above_q <= {RADIX{1'b0}};
      own_flush_q <= {RADIX{1'b0}};
    end else begin
      reinit_pend_q  <= ((reinit_pend_q & ~pick_grant) | voq_reinit_req) & ~act_onehot;
      disable_pend_q <= (disable_pend_q & ~pick_grant) | disable_new;
      if (pick_any) above_q <= pick_above;
      own_flush_q <= (own_flush_q & ~done_now) | disable_new;
    end
  end

  // Serve one port
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      port_q <= {PORT_W{1'b0}};
      disable_q <= 1'b0;
      drain_q <= {DRAIN_W{1'b0}};
      row_q <= {PORT_W{1'b0}};
      served_q <= {RADIX{1'b0}};
    end else begin
      case (state_q)
        ST_IDLE: begin
          if (pick_any) begin
            state_q <= ST_DRAIN;
            port_q <= pick_port;
            disable_q <= |(pick_grant & disable_pend_q);
            served_q <= pick_grant;
            drain_q <= DRAIN_CYCLES;
          end
        end
        ST_DRAIN: begin
          if (drain_q == {DRAIN_W{1'b0}}) begin
            state_q <= ST_WALK;
            row_q   <= {PORT_W{1'b0}};
          end else begin
            drain_q <= drain_q - 1'b1;
          end
        end
        ST_WALK: begin
          if (row_q == LAST_ROW) state_q <= ST_ALIGN;
          else row_q <= row_q + 1'b1;
        end
        // The strobes come in the cycle after a snapshot, when the tiles
        // hold the result of a whole round and no accept of the next one
        ST_ALIGN: begin
          if (seq_snap) state_q <= ST_ACT;
        end
        ST_ACT: begin
          state_q <= ST_PURGE;
        end
        default: begin
          if (purge_over) begin
            state_q  <= ST_IDLE;
            served_q <= {RADIX{1'b0}};
          end
        end
      endcase
    end
  end

  // Inputs waiting for reinitialization are masked at once, and the served
  // row stays masked until the purges are over. The mask is kept to register
  // outputs, because it feeds the snapshot and the admission picks.
  assign flush_row_mask = served_q | reinit_pend_q;
  assign flush_act = act;
  assign flush_act_disable = disable_q;
  assign flush_act_port = port_q;

  assign seq_walk_valid = (state_q == ST_WALK);
  assign seq_walk_row = row_q;
  assign walk_disable = disable_q;
  assign walk_port = port_q;

  assign seq_reinit = act_onehot;
  assign seq_purge_valid = act;
  assign seq_purge_src = port_q;
  assign seq_flush_valid = act && disable_q;
  assign seq_flush_port = port_q;

  // Flush done once the pass is over and the port's own egress is idle
  reg  [RADIX-1:0] done_wait_q;
  reg  [RADIX-1:0] done_q;

  wire [RADIX-1:0] done_arm = pass_over & {RADIX{disable_q}};

  assign done_now = (done_wait_q | done_arm) & ~egr_flush_busy;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_wait_q <= {RADIX{1'b0}};
      done_q <= {RADIX{1'b0}};
    end else begin
      done_wait_q <= (done_wait_q | done_arm) & ~done_now;
      done_q <= done_now;
    end
  end

  assign seq_flush_done = done_q;

endmodule
