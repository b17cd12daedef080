// Cell read-out of one input: data and header memories, SECDED, beats to the crossbar.
// A read starts in phase 3 and takes the odd slots that follow, one word each,
// so beat b leaves in phase DEQ_LAT + b. The header comes with word 0 and the
// cell is handed back for freeing as its last word is read.
module sxb_voq_read #(
    parameter PORT_ID = 0,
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

    // Writes in even slots
    input wire wr_en,
    input wire [$clog2(ING_CELLS)-1:0] wr_cell,
    input wire [$clog2(CELL_BEATS / 2)-1:0] wr_word,
    input wire [(2 * DATA_W)-1:0] wr_data,
    input wire hdr_we,
    input wire [$clog2(ING_CELLS)-1:0] hdr_cell,
    input wire [41:0] hdr_data,

    // Read command
    input wire cmd_start,
    input wire cmd_first,
    input wire cmd_mc,
    input wire cmd_free,
    input wire [2:0] cmd_class,
    input wire [$clog2(ING_CELLS)-1:0] cmd_cell,
    input wire [8:0] cmd_len,

    // Read progress
    output wire rd_strobe,
    output wire [$clog2(ING_CELLS)-1:0] rd_cell,
    output wire [$clog2(ING_CELLS)+$clog2(CELL_BEATS / 2)-1:0] rd_addr,
    output wire free_valid,
    output wire [$clog2(ING_CELLS)-1:0] free_cell,
    output wire [2:0] free_class,
    output wire hdr_valid,

    // Errors
    input  wire broken,
    output wire data_single,
    output wire data_double,
    output wire hdr_single,
    output wire hdr_double,

    // Crossbar input
    output wire xb_valid,
    output wire xb_sop,
    output wire [DATA_W-1:0] xb_data,
    output wire [41:0] xb_hdr
);

  `include "sxb_consts.vh"
  `include "sxb_defs.vh"

  localparam LANES = WORD_W / 64;
  localparam LANE_CHECK_W = 8;
  localparam DATA_RAM_W = WORD_W + LANES * LANE_CHECK_W;
  localparam DATA_DEPTH = ING_CELLS * CELL_WORDS;
  localparam DATA_ADDR_W = ING_CELL_W + WORD_IDX_W;
  localparam HDR_CHECK_W = $clog2(HDR_W + $clog2(HDR_W) + 1) + 1;
  localparam HDR_RAM_W = HDR_W + HDR_CHECK_W;
  localparam [WORD_IDX_W-1:0] LAST_WORD = {WORD_IDX_W{1'b1}};
  localparam [HDR_SRC_W-1:0] SRC_ID = PORT_ID;

  // Read sequence: word w in the odd slot 3 + 2w
  reg rd_busy_q;
  reg [WORD_IDX_W-1:0] rd_word_q;
  reg rd_first_q;
  reg rd_mc_q;
  reg rd_free_q;
  reg [LEN_W-1:0] rd_len_q;
  reg [CLASS_W-1:0] rd_class_q;

  reg [ING_CELL_W-1:0] rd_cell_q;

  wire rd_now = cmd_start || (rd_busy_q && seq_phase[0]);
  wire [ING_CELL_W-1:0] rd_cell_now = cmd_start ? cmd_cell : rd_cell_q;
  wire [WORD_IDX_W-1:0] rd_word = cmd_start ? {WORD_IDX_W{1'b0}} : rd_word_q;
  wire rd_last = rd_now && (rd_word == LAST_WORD);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_busy_q  <= 1'b0;
      rd_word_q  <= {WORD_IDX_W{1'b0}};
      rd_cell_q  <= {ING_CELL_W{1'b0}};
      rd_first_q <= 1'b0;
      rd_mc_q    <= 1'b0;
      rd_free_q  <= 1'b0;
      rd_len_q   <= {LEN_W{1'b0}};
      rd_class_q <= {CLASS_W{1'b0}};
    end else if (rd_now) begin
      rd_busy_q <= !rd_last;
      rd_word_q <= rd_word + 1'b1;
      if (cmd_start) begin
        rd_cell_q  <= cmd_cell;
        rd_first_q <= cmd_first;
        rd_mc_q    <= cmd_mc;
        rd_free_q  <= cmd_free;
        rd_len_q   <= cmd_len;
        rd_class_q <= cmd_class;
      end
    end
  end

  assign rd_strobe = rd_now;
  assign rd_cell = rd_cell_q;
  assign free_valid = rd_last && rd_free_q;
  assign free_cell = rd_cell_now;
  assign free_class = rd_class_q;

  // ------------------------------------------------------------------
  // Data and header memories
  // ------------------------------------------------------------------

  wire [DATA_RAM_W-1:0] data_wdata;
  wire [DATA_RAM_W-1:0] data_rdata;
  wire [WORD_W-1:0] data_fixed;
  wire [LANES-1:0] lane_single;
  wire [LANES-1:0] lane_double;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      sxb_secded_enc #(
          .DATA_W (64),
          .CHECK_W(LANE_CHECK_W)
      ) u_enc (
          .data (wr_data[lane*64+:64]),
          .check(data_wdata[WORD_W+lane*LANE_CHECK_W+:LANE_CHECK_W])
      );

      sxb_secded_dec #(
          .DATA_W (64),
          .CHECK_W(LANE_CHECK_W)
      ) u_dec (
          .data(data_rdata[lane*64+:64]),
          .check(data_rdata[WORD_W+lane*LANE_CHECK_W+:LANE_CHECK_W]),
          .data_fixed(data_fixed[lane*64+:64]),
          .err_single(lane_single[lane]),
          .err_double(lane_double[lane])
      );
    end
  endgenerate

  assign data_wdata[WORD_W-1:0] = wr_data;

  wire [HDR_CHECK_W-1:0] hdr_wcheck;
  wire [  HDR_RAM_W-1:0] hdr_rdata;
  wire [      HDR_W-1:0] hdr_fixed;

  sxb_secded_enc #(
      .DATA_W (HDR_W),
      .CHECK_W(HDR_CHECK_W)
  ) u_hdr_enc (
      .data (hdr_data),
      .check(hdr_wcheck)
  );

  // Write register. Words arrive in odd phases, are encoded on the way in
  // and written in the even phase after, so a memory write starts at a flop.
  reg wr_en_q;
  reg [DATA_ADDR_W-1:0] wr_addr_q;
  reg [DATA_RAM_W-1:0] wr_wdata_q;
  reg hdr_we_q;
  reg [ING_CELL_W-1:0] hdr_cell_q;
  reg [HDR_RAM_W-1:0] hdr_wdata_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_en_q  <= 1'b0;
      hdr_we_q <= 1'b0;
    end else begin
      wr_en_q  <= wr_en;
      hdr_we_q <= hdr_we;
    end
  end

  always @(posedge clk) begin
    if (wr_en) begin
      wr_addr_q  <= {wr_cell, wr_word};
      wr_wdata_q <= data_wdata;
    end
    if (hdr_we) begin
      hdr_cell_q  <= hdr_cell;
      hdr_wdata_q <= {hdr_wcheck, hdr_data};
    end
  end

  sxb_ram_sp #(
      .DEPTH(DATA_DEPTH),
      .WIDTH(DATA_RAM_W)
  ) u_data_ram (
      .clk(clk),
      .en(wr_en_q || rd_now),
      .we(wr_en_q),
      .addr(wr_en_q ? wr_addr_q : {rd_cell_now, rd_word}),
      .wdata(wr_wdata_q),
      .rdata(data_rdata)
  );

  sxb_ram_sp #(
      .DEPTH(ING_CELLS),
      .WIDTH(HDR_RAM_W)
  ) u_hdr_ram (
      .clk(clk),
      .en(hdr_we_q || cmd_start),
      .we(hdr_we_q),
      .addr(hdr_we_q ? hdr_cell_q : cmd_cell),
      .wdata(hdr_wdata_q),
      .rdata(hdr_rdata)
  );

  sxb_secded_dec #(
      .DATA_W (HDR_W),
      .CHECK_W(HDR_CHECK_W)
  ) u_hdr_dec (
      .data(hdr_rdata[HDR_W-1:0]),
      .check(hdr_rdata[HDR_RAM_W-1:HDR_W]),
      .data_fixed(hdr_fixed),
      .err_single(hdr_single),
      .err_double(hdr_double)
  );

  // ------------------------------------------------------------------
  // Read data to the crossbar, beat b in phase DEQ_LAT + b
  // ------------------------------------------------------------------

  reg rdata_valid_q;
  reg rdata_first_q;
  reg [DATA_ADDR_W-1:0] rdata_addr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdata_valid_q <= 1'b0;
      rdata_first_q <= 1'b0;
      rdata_addr_q  <= {DATA_ADDR_W{1'b0}};
    end else begin
      rdata_valid_q <= rd_now;
      rdata_first_q <= cmd_start;
      if (rd_now) begin
        rdata_addr_q <= {rd_cell_now, rd_word};
      end
    end
  end

  wire hdr_check = rdata_valid_q && rdata_first_q;

  // Words past the end of a short cell are read but never written, so their
  // check bits are ignored. The cell's byte count comes with word 0.
  localparam WORD_BYTES_SHIFT = $clog2(2 * BEAT_BYTES);
  localparam [HDR_BYTES_W-1:0] BYTE_ONE = 1;
  wire [HDR_BYTES_W-1:0] hdr_bytes = hdr_fixed[HDR_BYTES_LSB+:HDR_BYTES_W];
  // Only the word index bits of the last byte's offset are needed
  // verilator lint_off UNUSEDSIGNAL
  wire [HDR_BYTES_W-1:0] hdr_last_byte = hdr_bytes - BYTE_ONE;
  // verilator lint_on UNUSEDSIGNAL
  wire [ WORD_IDX_W-1:0] hdr_last_word = hdr_last_byte[WORD_BYTES_SHIFT+:WORD_IDX_W];
  reg  [ WORD_IDX_W-1:0] used_last_q;

  // A broken header gives no byte count, so only word 0 is checked. The
  // cell leaves with ERR and its packet is dropped at the output anyway.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used_last_q <= {WORD_IDX_W{1'b0}};
    end else if (hdr_check) begin
      used_last_q <= hdr_double ? {WORD_IDX_W{1'b0}} : hdr_last_word;
    end
  end

  wire [WORD_IDX_W-1:0] rdata_word = rdata_addr_q[WORD_IDX_W-1:0];
  wire word_used = rdata_first_q || (rdata_word <= used_last_q);
  wire word_check = rdata_valid_q && word_used;

  assign data_double = word_check && (lane_double != {LANES{1'b0}});
  assign data_single = word_check && (lane_single != {LANES{1'b0}});
  assign hdr_valid   = hdr_check;

  // Every field we know from our own state replaces the word's, so a broken
  // header cannot move the cell to another context or packet. BYTES, LAST
  // and DEST stay as read, and a broken word sets ERR.
  reg [HDR_W-1:0] cell_hdr;
  always @(*) begin
    cell_hdr = hdr_fixed;
    cell_hdr[HDR_SRC_LSB+:HDR_SRC_W] = SRC_ID;
    cell_hdr[HDR_CLASS_LSB+:HDR_CLASS_W] = rd_class_q;
    cell_hdr[HDR_MC_BIT] = rd_mc_q;
    cell_hdr[HDR_FIRST_BIT] = rd_first_q;
    if (rd_first_q) begin
      cell_hdr[HDR_LEN_LSB+:HDR_LEN_W] = rd_len_q;
    end
    cell_hdr[HDR_ERR_BIT] = data_double || hdr_double || broken;
  end

  // Every cell sent from an uncorrectable error in a link, header or record
  // to the reinitialization leaves with ERR, also when the error comes
  // after its header.
  wire beat_err = rdata_valid_q && (data_double || broken);

  reg xb_valid_q;
  reg xb_sop_q;
  reg [DATA_W-1:0] xb_data_q;
  reg [DATA_W-1:0] xb_upper_q;
  reg xb_upper_pend_q;
  reg [HDR_W-1:0] xb_hdr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xb_valid_q <= 1'b0;
      xb_sop_q <= 1'b0;
      xb_upper_pend_q <= 1'b0;
      xb_hdr_q <= {HDR_W{1'b0}};
    end else begin
      xb_valid_q <= rdata_valid_q || xb_upper_pend_q;
      xb_sop_q <= rdata_valid_q && rdata_first_q;
      xb_upper_pend_q <= rdata_valid_q;
      if (hdr_check) begin
        xb_hdr_q <= cell_hdr;
      end else if (beat_err) begin
        xb_hdr_q[HDR_ERR_BIT] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (rdata_valid_q) begin
      xb_data_q  <= data_fixed[DATA_W-1:0];
      xb_upper_q <= data_fixed[WORD_W-1:DATA_W];
    end else if (xb_upper_pend_q) begin
      xb_data_q <= xb_upper_q;
    end
  end

  assign xb_valid = xb_valid_q;
  assign xb_sop   = xb_sop_q;
  assign xb_data  = xb_data_q;
  assign xb_hdr   = xb_hdr_q;
  assign rd_addr  = rdata_addr_q;

  wire unused_ok = &{
    1'b0,
    seq_phase,
    RADIX[0],
    NUM_CLASSES[0],
    ITERATIONS[0],
    EGR_CELLS[0],
    MAX_PKT_BYTES[0]
  };

endmodule
