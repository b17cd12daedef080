// Three-stage crossbar with a header lane beside the payload. Each output picks
// its input in two levels, first within banks of at most 16 inputs and then
// among the banks, with a register after the input, after the first level and
// at the output. The select arrives at the end of phase 0 and is delayed here
// so that every output stays on its source for exactly the beats of one cell.
module sxb_xbar #(
    parameter RADIX = 64,
    parameter DATA_W = 128,
    parameter CELL_BEATS = 8,
    // verilator lint_off UNUSEDPARAM
    parameter NUM_CLASSES = 4,
    parameter ITERATIONS = 4,
    parameter ING_CELLS = 128,
    parameter EGR_CELLS = 256,
    parameter MAX_PKT_BYTES = 9216
    // verilator lint_on UNUSEDPARAM
) (
    input wire clk,
    input wire rst_n,
    input wire [$clog2(CELL_BEATS)-1:0] seq_phase,

    // Select for this cell time
    input wire [RADIX-1:0] seq_xb_valid,
    input wire [RADIX * ($clog2(RADIX))-1:0] seq_xb_src,

    // Inputs
    input wire [RADIX-1:0] voq_xb_valid,
    input wire [RADIX-1:0] voq_xb_sop,
    input wire [RADIX * DATA_W-1:0] voq_xb_data,
    input wire [RADIX * (42)-1:0] voq_xb_hdr,

    // Outputs
    output wire [RADIX-1:0] xb_eg_valid,
    output wire [RADIX-1:0] xb_eg_sop,
    output wire [RADIX * DATA_W-1:0] xb_eg_data,
    output wire [RADIX * (42)-1:0] xb_eg_hdr
);

  `include "sxb_consts.vh"
  `include "sxb_defs.vh"

  // Bank geometry
  localparam BANK_SIZE = (RADIX < 16) ? RADIX : 16;
  localparam NUM_BANKS = RADIX / BANK_SIZE;
  localparam LOW_W = $clog2(BANK_SIZE);
  localparam HIGH_W = (NUM_BANKS > 1) ? $clog2(NUM_BANKS) : 1;

  // A lane carries sop, header and payload of one beat
  localparam LANE_W = 1 + HDR_W + DATA_W;
  localparam LANE_SOP = 0;
  localparam LANE_HDR_LSB = 1;
  localparam LANE_DATA_LSB = 1 + HDR_W;

  // Select timing. The select is captured in phase 1 and handed down so that
  // the first level sees it from phase DEQ_LAT + 1 and the second level one
  // cycle later, each for one cell time.
  localparam integer LEVEL1_AT = DEQ_LAT % CELL_BEATS;
  localparam integer LEVEL2_AT = (DEQ_LAT + 1) % CELL_BEATS;
  localparam [PHASE_W-1:0] CAPTURE_PHASE = 1;
  localparam [PHASE_W-1:0] LEVEL1_PHASE = LEVEL1_AT[PHASE_W-1:0];
  localparam [PHASE_W-1:0] LEVEL2_PHASE = LEVEL2_AT[PHASE_W-1:0];

  // Select delay
  reg [RADIX-1:0] xb_sel_valid_s0;
  reg [RADIX*PORT_W-1:0] xb_sel_src_s0;
  reg [RADIX-1:0] xb_sel_valid_s1;
  reg [RADIX-1:0] xb_sel_valid_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xb_sel_valid_s0 <= {RADIX{1'b0}};
      xb_sel_valid_s1 <= {RADIX{1'b0}};
      xb_sel_valid_s2 <= {RADIX{1'b0}};
    end else begin
      if (seq_phase == CAPTURE_PHASE) begin
        xb_sel_valid_s0 <= seq_xb_valid;
      end
      if (seq_phase == LEVEL1_PHASE) begin
        xb_sel_valid_s1 <= xb_sel_valid_s0;
      end
      if (seq_phase == LEVEL2_PHASE) begin
        xb_sel_valid_s2 <= xb_sel_valid_s1;
      end
    end
  end

  always @(posedge clk) begin
    if (seq_phase == CAPTURE_PHASE) begin
      xb_sel_src_s0 <= seq_xb_src;
    end
  end

  // Input register
  reg [       RADIX-1:0] xb_in_valid_s1;
  reg [RADIX*LANE_W-1:0] xb_in_lane_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xb_in_valid_s1 <= {RADIX{1'b0}};
    end else begin
      xb_in_valid_s1 <= voq_xb_valid;
    end
  end

  genvar port;
  generate
    for (port = 0; port < RADIX; port = port + 1) begin : g_in
      always @(posedge clk) begin
        xb_in_lane_s1[port*LANE_W+:LANE_W] <= {
          voq_xb_data[port*DATA_W+:DATA_W], voq_xb_hdr[port*HDR_W+:HDR_W], voq_xb_sop[port]
        };
      end
    end
  endgenerate

  // First level, one register per output and bank. Each bank keeps its own
  // copy of the select, decoded to one hot when it is loaded, so a select bit
  // goes straight into the AND-OR tree of one lane. A binary select had its
  // decoder and a fanout of thousands on the critical path at RADIX 64.
  reg [RADIX*NUM_BANKS-1:0] xb_bank_valid_s2;
  reg [RADIX*NUM_BANKS*LANE_W-1:0] xb_bank_lane_s2;

  genvar out;
  genvar bank;
  generate
    for (out = 0; out < RADIX; out = out + 1) begin : g_level1
      for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin : g_bank
        localparam SLOT = out * NUM_BANKS + bank;
        reg [BANK_SIZE-1:0] src_one_hot;
        wire [BANK_SIZE-1:0] bank_valid;
        wire [BANK_SIZE*LANE_W-1:0] bank_lane;
        reg [LANE_W-1:0] picked_lane;
        integer member;

        always @(posedge clk) begin
          if (seq_phase == LEVEL1_PHASE) begin
            src_one_hot <= {{(BANK_SIZE - 1) {1'b0}}, 1'b1} << xb_sel_src_s0[out*PORT_W+:LOW_W];
          end
        end

        assign bank_valid = xb_in_valid_s1[bank*BANK_SIZE+:BANK_SIZE];
        assign bank_lane  = xb_in_lane_s1[bank*BANK_SIZE*LANE_W+:BANK_SIZE*LANE_W];

        always @(*) begin
          picked_lane = {LANE_W{1'b0}};
          for (member = 0; member < BANK_SIZE; member = member + 1) begin
            picked_lane = picked_lane | (bank_lane[member*LANE_W+:LANE_W] & {LANE_W{src_one_hot[member]}});
          end
        end

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            xb_bank_valid_s2[SLOT] <= 1'b0;
          end else begin
            xb_bank_valid_s2[SLOT] <= xb_sel_valid_s1[out] && |(bank_valid & src_one_hot);
          end
        end

        always @(posedge clk) begin
          xb_bank_lane_s2[SLOT*LANE_W+:LANE_W] <= picked_lane;
        end
      end
    end
  endgenerate

  // Second level and output register
  reg [RADIX-1:0] xb_out_valid_s3;
  reg [RADIX*LANE_W-1:0] xb_out_lane_s3;

  generate
    for (out = 0; out < RADIX; out = out + 1) begin : g_level2
      wire [NUM_BANKS-1:0] bank_valid;
      wire [NUM_BANKS*LANE_W-1:0] bank_lane;
      wire picked_valid;
      wire [LANE_W-1:0] picked_lane;

      assign bank_valid = xb_bank_valid_s2[out*NUM_BANKS+:NUM_BANKS];
      assign bank_lane  = xb_bank_lane_s2[out*NUM_BANKS*LANE_W+:NUM_BANKS*LANE_W];

      // The second level only needs the bank
      if (NUM_BANKS > 1) begin : g_banks
        reg [HIGH_W-1:0] xb_sel_bank_s1;
        reg [HIGH_W-1:0] xb_sel_bank_s2;

        always @(posedge clk) begin
          if (seq_phase == LEVEL1_PHASE) begin
            xb_sel_bank_s1 <= xb_sel_src_s0[out*PORT_W+LOW_W+:HIGH_W];
          end
          if (seq_phase == LEVEL2_PHASE) begin
            xb_sel_bank_s2 <= xb_sel_bank_s1;
          end
        end

        assign picked_valid = bank_valid[xb_sel_bank_s2];
        assign picked_lane  = bank_lane[xb_sel_bank_s2*LANE_W+:LANE_W];
      end else begin : g_one_bank
        assign picked_valid = bank_valid[0];
        assign picked_lane  = bank_lane;
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          xb_out_valid_s3[out] <= 1'b0;
        end else begin
          xb_out_valid_s3[out] <= xb_sel_valid_s2[out] && picked_valid;
        end
      end

      always @(posedge clk) begin
        xb_out_lane_s3[out*LANE_W+:LANE_W] <= picked_lane;
      end

      assign xb_eg_valid[out] = xb_out_valid_s3[out];
      assign xb_eg_sop[out] = xb_out_valid_s3[out] && xb_out_lane_s3[out*LANE_W+LANE_SOP];
      assign xb_eg_hdr[out*HDR_W+:HDR_W] = xb_out_lane_s3[out*LANE_W+LANE_HDR_LSB+:HDR_W];
      assign xb_eg_data[out*DATA_W+:DATA_W] = xb_out_lane_s3[out*LANE_W+LANE_DATA_LSB+:DATA_W];
    end
  endgenerate

endmodule
