// Bound checker of the grant bound with multicast, classes and holds

module sxb_progress_chk #(
    parameter RADIX = 64,
    parameter CELL_BEATS = 8,
    parameter NUM_CLASSES = 4,
    parameter ITERATIONS = 4
) (
    input wire clk,
    input wire rst_n,
    input wire [$clog2(CELL_BEATS)-1:0] seq_phase,
    input wire [RADIX*RADIX-1:0] gnt_uc_q,
    input wire [RADIX*RADIX*2-1:0] mc_res,
    input wire [RADIX*2-1:0] lane_valid,
    input wire [RADIX*2-1:0] lane_next_valid,
    input wire [RADIX*3-1:0] lane_class
);

  localparam int SNAP_PHASE = 2 * ITERATIONS - 1;
  localparam int NC = NUM_CLASSES;
  localparam int VOQS = RADIX * RADIX * NC;

  // Progress bound of the interface specification, without and with
  // multicast in the window
  localparam int BOUND_UC = (RADIX - 1) * ((RADIX - 1) * RADIX / 2 + 1) + 1;
  localparam int BOUND_MC = (RADIX - 1) * ((2 * RADIX - 1) * RADIX / 2 + 1) + RADIX * (RADIX + 1) + 1;

  // Requests per VOQ, and eligibility with room for the longest packet of
  // every class, as the array checker computes them
  wire [VOQS-1:0] voq_request = sxb_xpt.u_xpt_chk.voq_request;
  wire [VOQS-1:0] voq_eligible = sxb_xpt.u_xpt_chk.voq_eligible;

  // A VOQ's wait counts consecutive snapshots that meet the conditions of the
  // bound without a grant at its output in the round before. The wide loops
  // run only at the snapshot edge.
  logic [RADIX*RADIX-1:0] round_gnt_q;
  logic [VOQS-1:0] active_q;
  logic [VOQS-1:0] mc_seen_q;
  logic mc_window_q;
  int wait_q[VOQS];
  logic progress_ok_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      round_gnt_q <= '0;
      active_q <= '0;
      mc_seen_q <= '0;
      mc_window_q <= 1'b0;
      progress_ok_q <= 1'b1;
      for (int v = 0; v < VOQS; v++) wait_q[v] <= 0;
    end else if (seq_phase == SNAP_PHASE) begin
      logic class0_any;
      logic mc_any;
      logic [RADIX*NC-1:0] col_class;

      // Class 0 anywhere, multicast anywhere, and the classes at each output
      class0_any = 1'b0;
      mc_any = (lane_valid != '0) || (lane_next_valid != '0) || (mc_res != '0);
      col_class = '0;
      for (int v = 0; v < VOQS; v++) begin
        if (voq_request[v]) begin
          col_class[((v/NC)%RADIX)*NC+v%NC] = 1'b1;
          if (v % NC == 0) class0_any = 1'b1;
        end
      end
      for (int i = 0; i < RADIX; i++) begin
        if (lane_valid[2*i] || lane_next_valid[2*i]) class0_any = 1'b1;
        for (int o = 0; o < RADIX; o++) begin
          if (mc_res[2*(i*RADIX+o)]) col_class[o*NC] = 1'b1;
          if (mc_res[2*(i*RADIX+o)+1] && lane_class[i*3+:3] < NC)
            col_class[o*NC+lane_class[i*3+:3]] = 1'b1;
        end
      end

      round_gnt_q   <= '0;
      progress_ok_q <= 1'b1;
      for (int v = 0; v < VOQS; v++) begin
        int o;
        int c;
        logic [NC-1:0] others;
        o = (v / NC) % RADIX;
        c = v % NC;
        others = col_class[o*NC+:NC] & ~(NC'(1) << c);
        active_q[v] <= voq_eligible[v] && (c == 0 || (!class0_any && others == '0));
        if (active_q[v] && !round_gnt_q[v/NC] && !gnt_uc_q[v/NC]) begin
          wait_q[v] <= wait_q[v] + 1;
          mc_seen_q[v] <= mc_seen_q[v] || mc_window_q;
          if (wait_q[v] + 1 >= BOUND_MC ||
              (!(mc_seen_q[v] || mc_window_q) && wait_q[v] + 1 >= BOUND_UC))
            progress_ok_q <= 1'b0;
        end else begin
          wait_q[v] <= 0;
          mc_seen_q[v] <= 1'b0;
        end
      end
      mc_window_q <= mc_any;
    end else begin
      round_gnt_q <= round_gnt_q | gnt_uc_q;
    end
  end

  a_progress_bound :
  assert property (@(posedge clk) disable iff (!rst_n) progress_ok_q);

endmodule

bind sxb_xpt sxb_progress_chk #(
    .RADIX(RADIX),
    .CELL_BEATS(CELL_BEATS),
    .NUM_CLASSES(NUM_CLASSES),
    .ITERATIONS(ITERATIONS)
) u_progress_chk (
    .clk(clk),
    .rst_n(rst_n),
    .seq_phase(seq_phase),
    .gnt_uc_q(xpt_gnt_uc_q),
    .mc_res(xpt_mc_res),
    .lane_valid(xpt_lane_valid_q),
    .lane_next_valid(xpt_lane_next_valid_q),
    .lane_class(xpt_lane_class_q)
);
