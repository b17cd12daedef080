// Phase decode of the crosspoint array, one copy per row and per column
module sxb_xpt_phase #(
    parameter CELL_BEATS = 8,
    parameter ITERATIONS = 4
) (
    input wire clk,
    input wire rst_n,
    input wire [$clog2(CELL_BEATS)-1:0] seq_phase,
    output reg phase_first_grant,
    output reg phase_grant_step,
    output reg phase_accept_step,
    output reg phase_first_accept,
    output reg phase_first_report,
    output reg phase_snap
);

  localparam PHASE_W = $clog2(CELL_BEATS);
  localparam integer SNAP_PHASE_I = 2 * ITERATIONS - 1;
  localparam [PHASE_W-1:0] PHASE_GRANT1 = 0;
  localparam [PHASE_W-1:0] PHASE_ACCEPT1 = 1;
  localparam [PHASE_W-1:0] PHASE_REPORT1 = 2;
  localparam [PHASE_W-1:0] PHASE_SNAP = SNAP_PHASE_I[PHASE_W-1:0];

  // Registered one cycle ahead so that the steps start from flops. The reset
  // values decode phase 0, the phase after reset.
  wire [PHASE_W-1:0] phase_next = seq_phase + 1'b1;
  wire phase_next_in_round;

  generate
    if (SNAP_PHASE_I == CELL_BEATS - 1) begin : g_full_round
      assign phase_next_in_round = 1'b1;
    end else begin : g_short_round
      assign phase_next_in_round = (phase_next <= PHASE_SNAP);
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_first_grant  <= 1'b1;
      phase_grant_step   <= 1'b1;
      phase_accept_step  <= 1'b0;
      phase_first_accept <= 1'b0;
      phase_first_report <= 1'b0;
      phase_snap         <= 1'b0;
    end else begin
      phase_first_grant  <= (phase_next == PHASE_GRANT1);
      phase_grant_step   <= !phase_next[0] && phase_next_in_round;
      phase_accept_step  <= phase_next[0] && phase_next_in_round;
      phase_first_accept <= (phase_next == PHASE_ACCEPT1);
      phase_first_report <= (phase_next == PHASE_REPORT1);
      phase_snap         <= (phase_next == PHASE_SNAP);
    end
  end

endmodule
