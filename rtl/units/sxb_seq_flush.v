// Flush and reinitialization sequencing of the sequencer.
// Ports with a pending reinitialization or a new disable are served one pass
// at a time. The served input is masked from the next snapshot, and once the
// cell times in flight have drained we walk the tile rows to return the
// multicast reservations that no output will use, then raise the reinit,
// purge and flush strobes in the cycle after a snapshot. The done of a
// disable then waits for the port's egress to finish its own purge, while the
// next pass goes ahead.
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

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_SNAP = 3'd1;
  localparam [2:0] ST_DRAIN = 3'd2;
  localparam [2:0] ST_WALK = 3'd3;
  localparam [2:0] ST_ALIGN = 3'd4;
  localparam [2:0] ST_ACT = 3'd5;

  integer port;

  // Requests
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

  sxb_seq_pick #(
      .WIDTH(RADIX)
  ) u_pick (
      .req(pending & {RADIX{idle}}),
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

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reinit_pend_q <= {RADIX{1'b0}};
      disable_pend_q <= {RADIX{1'b0}};
      above_q <= {RADIX{1'b0}};
    end else begin
      reinit_pend_q  <= (reinit_pend_q & ~pick_grant) | voq_reinit_req;
      disable_pend_q <= (disable_pend_q & ~pick_grant) | disable_new;
      if (pick_any) above_q <= pick_above;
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
            state_q <= ST_SNAP;
            port_q <= pick_port;
            disable_q <= |(pick_grant & disable_pend_q);
            served_q <= pick_grant;
          end
        end
        ST_SNAP: begin
          if (seq_snap) begin
            state_q <= ST_DRAIN;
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
        default: begin
          state_q  <= ST_IDLE;
          served_q <= {RADIX{1'b0}};
        end
      endcase
    end
  end

  // Inputs waiting for reinitialization are masked at once. A request that
  // arrives while its port is served is kept for one more pass.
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

  // Flush done once the egress is idle. The egress raises its busy flag in
  // the cycle after the purge strobe, which is the first cycle we look.
  reg  [RADIX-1:0] done_wait_q;
  reg  [RADIX-1:0] done_q;

  wire [RADIX-1:0] done_now = done_wait_q & ~egr_flush_busy;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_wait_q <= {RADIX{1'b0}};
      done_q <= {RADIX{1'b0}};
    end else begin
      done_wait_q <= (done_wait_q & ~done_now) | (act_onehot & {RADIX{disable_q}});
      done_q <= done_now;
    end
  end

  assign seq_flush_done = done_q;

endmodule
