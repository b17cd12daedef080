// Bound checker of sxb_xbar

module sxb_xbar_chk #(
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
    input wire [RADIX-1:0] seq_xb_valid,
    input wire [RADIX*$clog2(RADIX)-1:0] seq_xb_src,
    input wire [RADIX-1:0] voq_xb_valid,
    input wire [RADIX-1:0] voq_xb_sop,
    input wire [RADIX*DATA_W-1:0] voq_xb_data,
    input wire [RADIX*42-1:0] voq_xb_hdr,
    input wire [RADIX-1:0] xb_eg_valid,
    input wire [RADIX-1:0] xb_eg_sop,
    input wire [RADIX*DATA_W-1:0] xb_eg_data,
    input wire [RADIX*42-1:0] xb_eg_hdr
);

  `include "sxb_consts.vh"
  `include "sxb_defs.vh"

  // Output beat b of a cell time leaves in phase DEQ_LAT + XBAR_LAT + b, with
  // the select presented in phase 1 of that cell time and the input beat
  // presented XBAR_LAT cycles before.
  localparam DEPTH = DEQ_LAT + XBAR_LAT + CELL_BEATS;

  logic [RADIX-1:0] sel_valid_hist[DEPTH];
  logic [RADIX*PORT_W-1:0] sel_src_hist[DEPTH];
  logic [RADIX-1:0] in_valid_hist[XBAR_LAT+1];
  logic [RADIX-1:0] in_sop_hist[XBAR_LAT+1];
  logic [RADIX*DATA_W-1:0] in_data_hist[XBAR_LAT+1];
  logic [RADIX*HDR_W-1:0] in_hdr_hist[XBAR_LAT+1];
  int history;

  always @(posedge clk or negedge rst_n) begin
    int beat;
    int sel_age;
    int src;
    bit expect_valid;
    if (!rst_n) begin
      history = 0;
    end else begin
      for (int age = DEPTH - 1; age > 0; age--) begin
        sel_valid_hist[age] = sel_valid_hist[age-1];
        sel_src_hist[age]   = sel_src_hist[age-1];
      end
      for (int age = XBAR_LAT; age > 0; age--) begin
        in_valid_hist[age] = in_valid_hist[age-1];
        in_sop_hist[age]   = in_sop_hist[age-1];
        in_data_hist[age]  = in_data_hist[age-1];
        in_hdr_hist[age]   = in_hdr_hist[age-1];
      end
      sel_valid_hist[0] = seq_xb_valid;
      sel_src_hist[0] = seq_xb_src;
      in_valid_hist[0] = voq_xb_valid;
      in_sop_hist[0] = voq_xb_sop;
      in_data_hist[0] = voq_xb_data;
      in_hdr_hist[0] = voq_xb_hdr;
      if (history < DEPTH) history++;

      // Compare every output with the input its select names
      if (history >= DEPTH) begin
        beat = (int'(seq_phase) - DEQ_LAT - XBAR_LAT + 4 * CELL_BEATS) % CELL_BEATS;
        sel_age = DEQ_LAT + XBAR_LAT + beat - 1;
        for (int out = 0; out < RADIX; out++) begin
          src = int'(sel_src_hist[sel_age][out*PORT_W+:PORT_W]);
          expect_valid = sel_valid_hist[sel_age][out] && in_valid_hist[XBAR_LAT][src];
          if (xb_eg_valid[out] !== expect_valid) begin
            $error("output %0d valid %b, expected %b from input %0d", out, xb_eg_valid[out],
                   expect_valid, src);
          end else if (expect_valid) begin
            if (xb_eg_sop[out] !== in_sop_hist[XBAR_LAT][src]) begin
              $error("output %0d sop %b, expected %b", out, xb_eg_sop[out],
                     in_sop_hist[XBAR_LAT][src]);
            end
            if (xb_eg_data[out*DATA_W+:DATA_W] !== in_data_hist[XBAR_LAT][src*DATA_W+:DATA_W]) begin
              $error("output %0d data differs from input %0d", out, src);
            end
            if (xb_eg_hdr[out*HDR_W+:HDR_W] !== in_hdr_hist[XBAR_LAT][src*HDR_W+:HDR_W]) begin
              $error("output %0d header differs from input %0d", out, src);
            end
          end
        end
      end
    end
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n); a_sop_with_valid :
  assert property ((xb_eg_sop & ~xb_eg_valid) == '0)
  else $error("sop without valid at an output");

  a_idle_in_reset :
  assert property (@(posedge clk) !rst_n |-> xb_eg_valid == '0)
  else $error("crossbar output valid in reset");

endmodule

bind sxb_xbar sxb_xbar_chk #(
    .RADIX(RADIX),
    .DATA_W(DATA_W),
    .CELL_BEATS(CELL_BEATS),
    .NUM_CLASSES(NUM_CLASSES),
    .ITERATIONS(ITERATIONS),
    .ING_CELLS(ING_CELLS),
    .EGR_CELLS(EGR_CELLS),
    .MAX_PKT_BYTES(MAX_PKT_BYTES)
) u_xbar_chk (
    .clk(clk),
    .rst_n(rst_n),
    .seq_phase(seq_phase),
    .seq_xb_valid(seq_xb_valid),
    .seq_xb_src(seq_xb_src),
    .voq_xb_valid(voq_xb_valid),
    .voq_xb_sop(voq_xb_sop),
    .voq_xb_data(voq_xb_data),
    .voq_xb_hdr(voq_xb_hdr),
    .xb_eg_valid(xb_eg_valid),
    .xb_eg_sop(xb_eg_sop),
    .xb_eg_data(xb_eg_data),
    .xb_eg_hdr(xb_eg_hdr)
);
