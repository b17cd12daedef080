// Per-port statistics counters and their read mux. Every port has STAT_NUM
// wrapping 32-bit counters in flops, each incremented from its own event bit
// or by a reported count (flushed cells, ECC words), so all events of a cycle
// count at once. A read selects within groups of 128 words in the first cycle
// and between the groups in the second, and the APB side covers both with
// wait states.
module sxb_csr_stats #(
    parameter RADIX = 64,
    parameter DATA_W = 128,
    parameter CELL_BEATS = 8,
    // verilator lint_off UNUSEDPARAM
    parameter NUM_CLASSES = 4,
    parameter ITERATIONS = 4,
    // verilator lint_on UNUSEDPARAM
    parameter ING_CELLS = 128,
    parameter EGR_CELLS = 256,
    parameter MAX_PKT_BYTES = 9216
) (
    input wire clk,
    input wire rst_n,

    // Registered events
    input wire [RADIX-1:0] stat_rx_pkt,
    input wire [RADIX-1:0] stat_tx_pkt,
    input wire [RADIX-1:0] stat_drop,
    input wire [RADIX * 4-1:0] stat_drop_rsn,
    input wire [RADIX-1:0] stat_flush_valid,
    input wire [RADIX * ($clog2(ING_CELLS + 1))-1:0] stat_flush_cells,
    input wire [RADIX-1:0] stat_egr_err_drop,
    input wire [RADIX * 3-1:0] stat_ecc_corr_cnt,
    input wire [RADIX * 3-1:0] stat_ecc_uncorr_cnt,
    input wire [RADIX-1:0] stat_mc_retire,
    input wire [RADIX-1:0] stat_egr_discard,

    // Read, word = port * 16 + counter
    input wire stat_rd_start,
    input wire [$clog2(RADIX)+3:0] stat_rd_word,
    output wire [31:0] stat_rd_data
);

  `include "sxb_consts.vh"
  `include "sxb_defs.vh"
  `include "sxb_regs.vh"

  localparam CNT_W = 32;
  localparam STAT_WORDS = RADIX * STAT_NUM;
  localparam STAT_WORD_W = PORT_W + 4;
  localparam INC_W = (ING_CNT_W > ECC_CNT_W) ? ING_CNT_W : ECC_CNT_W;
  localparam GROUP_WORDS = (STAT_WORDS < 128) ? STAT_WORDS : 128;
  localparam SUB_W = $clog2(GROUP_WORDS);
  localparam NUM_GROUPS_RD = STAT_WORDS / GROUP_WORDS;
  localparam GROUP_SEL_W = (NUM_GROUPS_RD > 1) ? $clog2(NUM_GROUPS_RD) : 1;

  // Counter words with a pending carry on top
  wire [CNT_W:0] cnt_word[0:STAT_WORDS-1];

  // Counters
  genvar port;
  genvar idx;
  generate
    for (port = 0; port < RADIX; port = port + 1) begin : g_port
      wire [DROP_RSN_W-1:0] drop_rsn;
      wire [INC_W-1:0] flush_cells;
      wire [INC_W-1:0] corr_cnt;
      wire [INC_W-1:0] uncorr_cnt;

      assign drop_rsn = stat_drop_rsn[port*DROP_RSN_W+:DROP_RSN_W];
      assign flush_cells = stat_flush_valid[port] ?
          {{(INC_W - ING_CNT_W) {1'b0}}, stat_flush_cells[port*ING_CNT_W+:ING_CNT_W]} :
          {INC_W{1'b0}};
      assign corr_cnt = {
        {(INC_W - ECC_CNT_W) {1'b0}}, stat_ecc_corr_cnt[port*ECC_CNT_W+:ECC_CNT_W]
      };
      assign uncorr_cnt = {
        {(INC_W - ECC_CNT_W) {1'b0}}, stat_ecc_uncorr_cnt[port*ECC_CNT_W+:ECC_CNT_W]
      };

      for (idx = 0; idx < STAT_NUM; idx = idx + 1) begin : g_cnt
        reg  [CNT_W-1:0] cnt_q;
        wire [INC_W-1:0] inc;

        if (idx == STAT_RX_PKTS) begin : g_rx
          assign inc = {{(INC_W - 1) {1'b0}}, stat_rx_pkt[port]};
        end else if (idx == STAT_TX_PKTS) begin : g_tx
          assign inc = {{(INC_W - 1) {1'b0}}, stat_tx_pkt[port]};
        end else if (idx >= STAT_DROP_RUNT && idx <= STAT_DROP_DISABLED) begin : g_drop
          assign inc = {{(INC_W - 1) {1'b0}}, stat_drop[port] && (drop_rsn == idx)};
        end else if (idx == STAT_FLUSH_CELLS) begin : g_flush
          assign inc = flush_cells;
        end else if (idx == STAT_EGR_ERR_DROP) begin : g_egr_err
          assign inc = {{(INC_W - 1) {1'b0}}, stat_egr_err_drop[port]};
        end else if (idx == STAT_ECC_CORR) begin : g_corr
          assign inc = corr_cnt;
        end else if (idx == STAT_ECC_UNCORR) begin : g_uncorr
          assign inc = uncorr_cnt;
        end else if (idx == STAT_MC_RETIRED) begin : g_retire
          assign inc = {{(INC_W - 1) {1'b0}}, stat_mc_retire[port]};
        end else begin : g_discard
          assign inc = {{(INC_W - 1) {1'b0}}, stat_egr_discard[port]};
        end

        if (idx == STAT_FLUSH_CELLS) begin : g_split
          // A whole count is added here, so the carry out of the low bits
          // reaches the upper bits a cycle later to keep the adder short.
          // The read adds a pending carry back in.
          reg carry_q;
          wire [INC_W:0] low_sum = {1'b0, cnt_q[INC_W-1:0]} + {1'b0, inc};

          always @(posedge clk or negedge rst_n) begin
            if (!rst_n) begin
              cnt_q   <= {CNT_W{1'b0}};
              carry_q <= 1'b0;
            end else begin
              cnt_q[INC_W-1:0] <= low_sum[INC_W-1:0];
              cnt_q[CNT_W-1:INC_W] <= cnt_q[CNT_W-1:INC_W] +
                  {{(CNT_W - INC_W - 1) {1'b0}}, carry_q};
              carry_q <= low_sum[INC_W];
            end
          end

          assign cnt_word[port*STAT_NUM+idx] = {carry_q, cnt_q};
        end else begin : g_whole
          always @(posedge clk or negedge rst_n) begin
            if (!rst_n) begin
              cnt_q <= {CNT_W{1'b0}};
            end else if (|inc) begin
              cnt_q <= cnt_q + {{(CNT_W - INC_W) {1'b0}}, inc};
            end
          end

          assign cnt_word[port*STAT_NUM+idx] = {1'b0, cnt_q};
        end
      end
    end
  endgenerate

  // Read stage 1, one word of every group
  reg rd_stage1_q;
  wire [CNT_W:0] group_pick;
  reg [CNT_W:0] group_word_q[0:NUM_GROUPS_RD-1];
  reg [CNT_W-1:0] rd_data_q;
  wire [SUB_W-1:0] rd_sub;

  assign rd_sub = stat_rd_word[SUB_W-1:0];

  genvar group;
  generate
    for (group = 0; group < NUM_GROUPS_RD; group = group + 1) begin : g_group
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          group_word_q[group] <= {(CNT_W + 1) {1'b0}};
        end else if (stat_rd_start) begin
          group_word_q[group] <= cnt_word[group*GROUP_WORDS+{{(32-SUB_W) {1'b0}}, rd_sub}];
        end
      end
    end

    if (NUM_GROUPS_RD > 1) begin : g_group_sel
      reg [GROUP_SEL_W-1:0] rd_group_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rd_group_q <= {GROUP_SEL_W{1'b0}};
        end else if (stat_rd_start) begin
          rd_group_q <= stat_rd_word[STAT_WORD_W-1:SUB_W];
        end
      end

      assign group_pick = group_word_q[rd_group_q];
    end else begin : g_one_group
      assign group_pick = group_word_q[0];
    end
  endgenerate

  // Read stage 2, group select
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_stage1_q <= 1'b0;
      rd_data_q   <= {CNT_W{1'b0}};
    end else begin
      rd_stage1_q <= stat_rd_start;
      if (rd_stage1_q) begin
        rd_data_q[INC_W-1:0] <= group_pick[INC_W-1:0];
        rd_data_q[CNT_W-1:INC_W] <= group_pick[CNT_W-1:INC_W] +
            {{(CNT_W - INC_W - 1) {1'b0}}, group_pick[CNT_W]};
      end
    end
  end

  assign stat_rd_data = rd_data_q;

endmodule
