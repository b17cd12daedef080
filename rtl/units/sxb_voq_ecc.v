// ECC events of one input: counts the words read in a cycle with a corrected
// and with an uncorrectable error, and names one of each kind for the logs,
// taking the memories in the order data, cell links, cell headers, packet
// links, multicast records. The first uncorrectable error in any memory but
// the data asks for a reinitialization.
module sxb_voq_ecc #(
    parameter ING_CELLS   = 128,
    parameter DATA_ADDR_W = 9
) (
    input wire clk,
    input wire rst_n,
    input wire reinit,

    // Data word
    input wire data_single,
    input wire data_double,
    input wire [DATA_ADDR_W-1:0] data_addr,

    // Cell links: dequeue read and free-list read
    input wire deq_link_single,
    input wire deq_link_double,
    input wire [$clog2(ING_CELLS)-1:0] deq_link_addr,
    input wire fl_link_single,
    input wire fl_link_double,
    input wire [$clog2(ING_CELLS)-1:0] fl_link_addr,

    // Cell header
    input wire hdr_single,
    input wire hdr_double,
    input wire [$clog2(ING_CELLS)-1:0] hdr_addr,

    // Packet links: delivery read (up to two words) and dequeue read
    input wire [1:0] pend_single_cnt,
    input wire [1:0] pend_double_cnt,
    input wire [$clog2(ING_CELLS)-1:0] pend_addr,
    input wire deq_len_single,
    input wire deq_len_double,
    input wire [$clog2(ING_CELLS)-1:0] deq_len_addr,

    // Multicast records and packet links
    input wire [1:0] mc_single_cnt,
    input wire [$clog2(ING_CELLS)-1:0] mc_single_addr,
    input wire [1:0] mc_double_cnt,
    input wire [$clog2(ING_CELLS)-1:0] mc_double_addr,

    // Events
    output wire broken,
    output wire draining,
    output wire [2:0] corr_cnt,
    output wire [2:0] corr_mem,
    output wire [10:0] corr_addr,
    output wire [2:0] uncorr_cnt,
    output wire [2:0] uncorr_mem,
    output wire [10:0] uncorr_addr,
    output wire reinit_req
);

  `include "sxb_consts.vh"

  localparam ING_CELL_W = $clog2(ING_CELLS);
  localparam [ECC_CNT_W-1:0] CNT_MAX = {ECC_CNT_W{1'b1}};

  // Cell numbers are zero-extended to the log field, which holds any of them
  // verilator lint_off UNUSEDSIGNAL
  function [ECC_ADDR_W-1:0] cell_addr;
    input [ING_CELL_W-1:0] index;
    reg [ING_CELL_W+ECC_ADDR_W-1:0] wide;
    begin
      wide = {{ECC_ADDR_W{1'b0}}, index};
      cell_addr = wide[ECC_ADDR_W-1:0];
    end
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  wire [DATA_ADDR_W+ECC_ADDR_W-1:0] data_wide = {{ECC_ADDR_W{1'b0}}, data_addr};

  // Counts, held at the top value
  wire [3:0] corr_sum = {3'd0, data_single} + {3'd0, deq_link_single} + {3'd0, fl_link_single} +
      {3'd0, hdr_single} + {2'd0, pend_single_cnt} + {3'd0, deq_len_single} + {2'd0, mc_single_cnt};
  wire [3:0] uncorr_sum = {3'd0, data_double} + {3'd0, deq_link_double} +
      {3'd0, fl_link_double} + {3'd0, hdr_double} + {2'd0, pend_double_cnt} +
      {3'd0, deq_len_double} + {2'd0, mc_double_cnt};
  wire [ECC_CNT_W-1:0] corr_now = corr_sum[3] ? CNT_MAX : corr_sum[ECC_CNT_W-1:0];
  wire [ECC_CNT_W-1:0] uncorr_now = uncorr_sum[3] ? CNT_MAX : uncorr_sum[ECC_CNT_W-1:0];

  wire pend_single = (pend_single_cnt != 2'd0);
  wire pend_double = (pend_double_cnt != 2'd0);

  // First memory in log order
  reg [ECC_MEM_W-1:0] corr_mem_now;
  reg [ECC_ADDR_W-1:0] corr_addr_now;
  always @(*) begin
    corr_mem_now  = ECC_MEM_MC;
    corr_addr_now = cell_addr(mc_single_addr);
    if (data_single) begin
      corr_mem_now  = ECC_MEM_DATA;
      corr_addr_now = data_wide[ECC_ADDR_W-1:0];
    end else if (deq_link_single) begin
      corr_mem_now  = ECC_MEM_LINK;
      corr_addr_now = cell_addr(deq_link_addr);
    end else if (fl_link_single) begin
      corr_mem_now  = ECC_MEM_LINK;
      corr_addr_now = cell_addr(fl_link_addr);
    end else if (hdr_single) begin
      corr_mem_now  = ECC_MEM_HDR;
      corr_addr_now = cell_addr(hdr_addr);
    end else if (pend_single) begin
      corr_mem_now  = ECC_MEM_PKT;
      corr_addr_now = cell_addr(pend_addr);
    end else if (deq_len_single) begin
      corr_mem_now  = ECC_MEM_PKT;
      corr_addr_now = cell_addr(deq_len_addr);
    end
  end

  reg [ ECC_MEM_W-1:0] uncorr_mem_now;
  reg [ECC_ADDR_W-1:0] uncorr_addr_now;
  always @(*) begin
    uncorr_mem_now  = ECC_MEM_MC;
    uncorr_addr_now = cell_addr(mc_double_addr);
    if (data_double) begin
      uncorr_mem_now  = ECC_MEM_DATA;
      uncorr_addr_now = data_wide[ECC_ADDR_W-1:0];
    end else if (deq_link_double) begin
      uncorr_mem_now  = ECC_MEM_LINK;
      uncorr_addr_now = cell_addr(deq_link_addr);
    end else if (fl_link_double) begin
      uncorr_mem_now  = ECC_MEM_LINK;
      uncorr_addr_now = cell_addr(fl_link_addr);
    end else if (hdr_double) begin
      uncorr_mem_now  = ECC_MEM_HDR;
      uncorr_addr_now = cell_addr(hdr_addr);
    end else if (pend_double) begin
      uncorr_mem_now  = ECC_MEM_PKT;
      uncorr_addr_now = cell_addr(pend_addr);
    end else if (deq_len_double) begin
      uncorr_mem_now  = ECC_MEM_PKT;
      uncorr_addr_now = cell_addr(deq_len_addr);
    end
  end

  assign broken = deq_link_double || fl_link_double || hdr_double || pend_double ||
      deq_len_double || (mc_double_cnt != 2'd0);

  reg [ECC_CNT_W-1:0] corr_cnt_q;
  reg [ECC_MEM_W-1:0] corr_mem_q;
  reg [ECC_ADDR_W-1:0] corr_addr_q;
  reg [ECC_CNT_W-1:0] uncorr_cnt_q;
  reg [ECC_MEM_W-1:0] uncorr_mem_q;
  reg [ECC_ADDR_W-1:0] uncorr_addr_q;
  reg reinit_req_q;
  reg reinit_asked_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corr_cnt_q <= {ECC_CNT_W{1'b0}};
      corr_mem_q <= ECC_MEM_DATA;
      corr_addr_q <= {ECC_ADDR_W{1'b0}};
      uncorr_cnt_q <= {ECC_CNT_W{1'b0}};
      uncorr_mem_q <= ECC_MEM_DATA;
      uncorr_addr_q <= {ECC_ADDR_W{1'b0}};
      reinit_req_q <= 1'b0;
      reinit_asked_q <= 1'b0;
    end else begin
      corr_cnt_q <= corr_now;
      uncorr_cnt_q <= uncorr_now;
      // One request until the reinitialization. Cells read during the drain
      // can find more broken words, and a second request would empty the
      // input again after it has taken new packets.
      reinit_req_q <= broken && !reinit_asked_q && !reinit;
      reinit_asked_q <= !reinit && (reinit_asked_q || broken);
      if (corr_now != {ECC_CNT_W{1'b0}}) begin
        corr_mem_q  <= corr_mem_now;
        corr_addr_q <= corr_addr_now;
      end
      if (uncorr_now != {ECC_CNT_W{1'b0}}) begin
        uncorr_mem_q  <= uncorr_mem_now;
        uncorr_addr_q <= uncorr_addr_now;
      end
    end
  end

  assign corr_cnt = corr_cnt_q;
  assign corr_mem = corr_mem_q;
  assign corr_addr = corr_addr_q;
  assign uncorr_cnt = uncorr_cnt_q;
  assign uncorr_mem = uncorr_mem_q;
  assign uncorr_addr = uncorr_addr_q;
  assign reinit_req = reinit_req_q;
  assign draining = reinit_asked_q;

  wire unused_ok = &{1'b0, data_wide[DATA_ADDR_W+ECC_ADDR_W-1:ECC_ADDR_W]};

endmodule
