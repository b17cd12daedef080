// Iteration sequencer of the scheduler.
// It runs the cell-time phase, keeps credit, hold and class state per output in
// one sxb_seq_col slice each, admits multicast packets through sxb_seq_adm, and
// collects the accept reports of a round into the matching that the buffers and
// the crossbar use in the next cell time.
module sxb_seq #(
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
    output wire [$clog2(CELL_BEATS)-1:0] seq_phase,
    output wire [(RADIX + 7) / 8 * $clog2(CELL_BEATS)-1:0] seq_phase_group,

    // Configuration and group table
    input wire [RADIX-1:0] csr_port_en,
    input wire [NUM_CLASSES * 8-1:0] csr_weight,
    output wire seq_cfg_apply,
    output wire seq_grp_rd,
    output wire [7:0] seq_grp_idx,
    input wire [RADIX-1:0] csr_grp_members,
    input wire csr_grp_wr_pend,

    // Buffer requests
    input wire [2 * RADIX-1:0] voq_adm_req,
    input wire [2 * RADIX * (3)-1:0] voq_adm_class,
    input wire [2 * RADIX * (8)-1:0] voq_adm_group,
    input wire [2 * RADIX * (9)-1:0] voq_adm_len,
    input wire [RADIX-1:0] voq_reinit_req,
    input wire [RADIX-1:0] egr_flush_busy,

    // Credit returns
    input wire [RADIX-1:0] egr_cred_valid,
    input wire [RADIX * ($clog2(EGR_CELLS + 1))-1:0] egr_cred_cnt,

    // Row and column state to the tiles
    output wire [RADIX-1:0] seq_row_en,
    output wire [RADIX-1:0] seq_col_en,
    output wire [RADIX * ($clog2(EGR_CELLS + 1))-1:0] seq_col_room0,
    output wire [RADIX * ($clog2(EGR_CELLS + 1))-1:0] seq_col_roomn,
    output wire [RADIX-1:0] seq_col_hold_valid,
    output wire [RADIX-1:0] seq_col_hold_rsv,
    output wire [RADIX-1:0] seq_col_hold_mc,
    output wire [RADIX * ($clog2(RADIX))-1:0] seq_col_hold_in,
    output wire [RADIX * (3)-1:0] seq_col_hold_class,
    output wire [RADIX * NUM_CLASSES * (3)-1:0] seq_col_rank,

    // Tile reports
    input wire [RADIX-1:0] xpt_col_acc_valid,
    input wire [RADIX * ($clog2(RADIX))-1:0] xpt_col_acc_in,
    input wire [RADIX * (3)-1:0] xpt_col_acc_class,
    input wire [RADIX-1:0] xpt_col_acc_mc,
    input wire [RADIX-1:0] xpt_col_acc_first,
    input wire [RADIX * (9)-1:0] xpt_col_acc_len,
    input wire [RADIX-1:0] xpt_col_hold_set,
    input wire [RADIX * ($clog2(RADIX))-1:0] xpt_col_hold_in,
    input wire [RADIX * (3)-1:0] xpt_col_hold_class,
    input wire [RADIX * (9)-1:0] xpt_col_hold_len,
    input wire [RADIX-1:0] xpt_col_first_pend,
    input wire [RADIX-1:0] xpt_row_acc_valid,
    input wire [RADIX-1:0] xpt_row_acc_mc,
    input wire [RADIX-1:0] xpt_row_acc_lane,
    input wire [RADIX * (3)-1:0] xpt_row_acc_class,
    input wire [RADIX * ($clog2(RADIX))-1:0] xpt_row_acc_out,
    input wire [RADIX * ($clog2(RADIX + 1))-1:0] xpt_row_acc_cnt,
    input wire [2 * RADIX-1:0] xpt_row_adm_free,

    // Multicast admission
    output wire seq_adm_valid,
    output wire [$clog2(RADIX)-1:0] seq_adm_in,
    output wire seq_adm_lane,
    output wire [2:0] seq_adm_class,
    output wire [8:0] seq_adm_len,
    output wire [RADIX-1:0] seq_adm_fanout,
    output wire [$clog2(RADIX + 1)-1:0] seq_adm_cnt,
    output wire seq_adm_retire,
    output wire seq_adm_hold,

    // Matching for the current cell time
    output wire [RADIX-1:0] seq_deq_valid,
    output wire [RADIX-1:0] seq_deq_mc,
    output wire [RADIX * (3)-1:0] seq_deq_class,
    output wire [RADIX * ($clog2(RADIX))-1:0] seq_deq_out,
    output wire [RADIX * ($clog2(RADIX + 1))-1:0] seq_deq_cnt,
    output wire [RADIX-1:0] seq_xb_valid,
    output wire [RADIX * ($clog2(RADIX))-1:0] seq_xb_src,

    // Flush, purge and reinitialization
    output wire [RADIX-1:0] seq_reinit,
    output wire seq_flush_valid,
    output wire [$clog2(RADIX)-1:0] seq_flush_port,
    output wire seq_purge_valid,
    output wire [$clog2(RADIX)-1:0] seq_purge_src,
    output wire [RADIX-1:0] seq_flush_done,

    // Reservation walk over the tile rows
    output wire seq_walk_valid,
    output wire [$clog2(RADIX)-1:0] seq_walk_row,
    input wire [RADIX * 4-1:0] xpt_walk_owed,
    input wire [4 * (9)-1:0] xpt_walk_len
);

  `include "sxb_consts.vh"
  `include "sxb_defs.vh"

  localparam integer LAST_NUM = CELL_BEATS - 1;
  localparam integer AFTER_SNAP_NUM = (SNAP_PHASE + 1) % CELL_BEATS;
  localparam integer SNAP_NUM = SNAP_PHASE;
  localparam integer BEFORE_SNAP_NUM = (SNAP_PHASE + CELL_BEATS - 1) % CELL_BEATS;
  // An admission picked now is decided this many cycles later
  localparam integer DECIDE_NUM = 3 % CELL_BEATS;
  localparam [PHASE_W-1:0] PHASE_LAST = LAST_NUM[PHASE_W-1:0];
  localparam [PHASE_W-1:0] PHASE_SNAP = SNAP_NUM[PHASE_W-1:0];
  localparam [PHASE_W-1:0] PHASE_AFTER_SNAP = AFTER_SNAP_NUM[PHASE_W-1:0];
  localparam [PHASE_W-1:0] PHASE_BEFORE_SNAP = BEFORE_SNAP_NUM[PHASE_W-1:0];
  localparam [PHASE_W-1:0] PHASE_HOLD = 1;
  localparam [PHASE_W-1:0] ADM_DECIDE_LAT = DECIDE_NUM[PHASE_W-1:0];

  // Output slices per copy of the phase decodes
  localparam integer SLICE_GROUP = 8;
  localparam integer GROUPS = (RADIX + SLICE_GROUP - 1) / SLICE_GROUP;

  genvar port;

  // Cell-time phase
  reg  [PHASE_W-1:0] phase_q;
  wire [PHASE_W-1:0] phase_next = (phase_q == PHASE_LAST) ? {PHASE_W{1'b0}} : phase_q + 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) phase_q <= {PHASE_W{1'b0}};
    else phase_q <= phase_next;
  end

  assign seq_phase = phase_q;

  // Phase decodes, registered from the next phase so that the phase counter
  // drives only these flops. Each group of output slices has its own copy.
  wire [PHASE_W-1:0] decide_next = phase_next + ADM_DECIDE_LAT;
  wire snap_next = (phase_next == PHASE_SNAP);
  wire after_snap_next = (phase_next == PHASE_AFTER_SNAP);
  wire pick_ok_next = (decide_next != PHASE_SNAP) && (decide_next != PHASE_AFTER_SNAP);

  reg phase_snap;
  reg before_snap_q;
  reg pick_ok_q;
  (* keep = 1 *) reg [GROUPS-1:0] group_hold_q;
  (* keep = 1 *) reg [GROUPS-1:0] group_rsv_q;
  (* keep = 1 *) reg [GROUPS-1:0] group_round_end_q;
  (* keep = 1 *) reg [GROUPS-1:0] group_load_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_snap <= (PHASE_SNAP == {PHASE_W{1'b0}});
      before_snap_q <= (PHASE_BEFORE_SNAP == {PHASE_W{1'b0}});
      pick_ok_q <= (ADM_DECIDE_LAT != PHASE_SNAP) && (ADM_DECIDE_LAT != PHASE_AFTER_SNAP);
      group_load_q <= {GROUPS{1'b1}};
      group_hold_q <= {GROUPS{PHASE_HOLD == {PHASE_W{1'b0}}}};
      group_rsv_q <= {GROUPS{(PHASE_SNAP != {PHASE_W{1'b0}}) && (PHASE_AFTER_SNAP != {PHASE_W{1'b0}})}};
      group_round_end_q <= {GROUPS{PHASE_AFTER_SNAP == {PHASE_W{1'b0}}}};
    end else begin
      phase_snap <= snap_next;
      before_snap_q <= (phase_next == PHASE_BEFORE_SNAP);
      pick_ok_q <= pick_ok_next;
      group_load_q <= {GROUPS{phase_next == {PHASE_W{1'b0}}}};
      group_hold_q <= {GROUPS{phase_next == PHASE_HOLD}};
      group_rsv_q <= {GROUPS{!snap_next && !after_snap_next}};
      group_round_end_q <= {GROUPS{after_snap_next}};
    end
  end

  // A pending group table write gets the apply cycle: no pick in the cycle
  // before it, so the table is not read in it.
  wire pick_block = before_snap_q && csr_grp_wr_pend;

  assign seq_cfg_apply = phase_snap;

  // Enables
  reg [RADIX-1:0] port_en_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) port_en_q <= {RADIX{1'b0}};
    else port_en_q <= csr_port_en;
  end

  // Flush and reinitialization
  wire [RADIX-1:0] flush_row_mask;
  wire flush_act;
  wire flush_act_disable;
  wire [PORT_W-1:0] flush_act_port;
  wire walk_disable;
  wire [PORT_W-1:0] walk_port;

  sxb_seq_flush #(
      .RADIX(RADIX),
      .DATA_W(DATA_W),
      .CELL_BEATS(CELL_BEATS),
      .ITERATIONS(ITERATIONS),
      .ING_CELLS(ING_CELLS),
      .EGR_CELLS(EGR_CELLS),
      .MAX_PKT_BYTES(MAX_PKT_BYTES)
  ) u_flush (
      .clk(clk),
      .rst_n(rst_n),
      .seq_snap(phase_snap),
      .csr_port_en(csr_port_en),
      .seq_port_en_q(port_en_q),
      .voq_reinit_req(voq_reinit_req),
      .egr_flush_busy(egr_flush_busy),
      .flush_row_mask(flush_row_mask),
      .flush_act(flush_act),
      .flush_act_disable(flush_act_disable),
      .flush_act_port(flush_act_port),
      .seq_walk_valid(seq_walk_valid),
      .seq_walk_row(seq_walk_row),
      .walk_disable(walk_disable),
      .walk_port(walk_port),
      .seq_reinit(seq_reinit),
      .seq_flush_valid(seq_flush_valid),
      .seq_flush_port(seq_flush_port),
      .seq_purge_valid(seq_purge_valid),
      .seq_purge_src(seq_purge_src),
      .seq_flush_done(seq_flush_done)
  );

  assign seq_row_en = port_en_q & ~flush_row_mask;
  assign seq_col_en = port_en_q;

  // Lanes of disabled or flushed inputs are not picked. We use the enables of
  // the cycle before, as for a pick made in the apply cycle itself.
  wire [  RADIX-1:0] row_block = flush_row_mask | ~port_en_q;
  wire [2*RADIX-1:0] lane_block;

  generate
    for (port = 0; port < RADIX; port = port + 1) begin : g_lane_block
      assign lane_block[2*port+:2] = {2{row_block[port]}};
    end
  endgenerate

  // Admission engine
  wire [PORT_W-1:0] adm_pre_in;
  wire adm_pre_lane;
  wire adm_dec_valid;
  wire [PORT_W-1:0] adm_dec_in;
  wire adm_dec_lane;
  wire [LEN_W-1:0] adm_dec_len;
  wire [RADIX-1:0] adm_dec_member;
  wire [RADIX-1:0] adm_fit;
  wire [RADIX-1:0] adm_hold_free;
  wire [RADIX-1:0] adm_hold_new;
  wire adm_commit;
  wire adm_close;
  wire adm_hold_go;

  sxb_seq_adm #(
      .RADIX(RADIX),
      .DATA_W(DATA_W),
      .CELL_BEATS(CELL_BEATS),
      .ITERATIONS(ITERATIONS),
      .ING_CELLS(ING_CELLS),
      .EGR_CELLS(EGR_CELLS),
      .MAX_PKT_BYTES(MAX_PKT_BYTES)
  ) u_adm (
      .clk(clk),
      .rst_n(rst_n),
      .seq_pick_ok(pick_ok_q),
      .seq_pick_block(pick_block),
      .seq_port_en(csr_port_en),
      .seq_lane_block(lane_block),
      .flush_act(flush_act),
      .flush_port(flush_act_port),
      .voq_adm_req(voq_adm_req),
      .voq_adm_class(voq_adm_class),
      .voq_adm_group(voq_adm_group),
      .voq_adm_len(voq_adm_len),
      .xpt_row_adm_free(xpt_row_adm_free),
      .seq_grp_rd(seq_grp_rd),
      .seq_grp_idx(seq_grp_idx),
      .csr_grp_members(csr_grp_members),
      .adm_pre_in(adm_pre_in),
      .adm_pre_lane(adm_pre_lane),
      .adm_dec_valid(adm_dec_valid),
      .adm_dec_in(adm_dec_in),
      .adm_dec_lane(adm_dec_lane),
      .adm_dec_len(adm_dec_len),
      .adm_dec_member(adm_dec_member),
      .adm_fit(adm_fit),
      .adm_hold_new(adm_hold_new),
      .adm_commit(adm_commit),
      .adm_close(adm_close),
      .adm_hold_go(adm_hold_go),
      .seq_adm_valid(seq_adm_valid),
      .seq_adm_in(seq_adm_in),
      .seq_adm_lane(seq_adm_lane),
      .seq_adm_class(seq_adm_class),
      .seq_adm_len(seq_adm_len),
      .seq_adm_fanout(seq_adm_fanout),
      .seq_adm_cnt(seq_adm_cnt),
      .seq_adm_retire(seq_adm_retire),
      .seq_adm_hold(seq_adm_hold)
  );

  // Matching register
  generate
    for (port = 0; port < RADIX; port = port + 1) begin : g_match
      reg row_valid_q;
      reg row_mc_q;
      reg [CLASS_W-1:0] row_class_q;
      reg [PORT_W-1:0] row_out_q;
      reg [PORT_CNT_W-1:0] row_cnt_q;
      reg col_valid_q;
      reg [PORT_W-1:0] col_src_q;
      reg deq_valid_q;
      reg deq_mc_q;
      reg [CLASS_W-1:0] deq_class_q;
      reg [PORT_W-1:0] deq_out_q;
      reg [PORT_CNT_W-1:0] deq_cnt_q;
      reg xb_valid_q;
      reg [PORT_W-1:0] xb_src_q;

      wire match_load = group_load_q[port/SLICE_GROUP];

      // A multicast input may accept in several steps of one round
      wire row_report = xpt_row_acc_valid[port];
      wire row_uc_report = row_report && !xpt_row_acc_mc[port];
      wire row_valid = row_valid_q || row_report;
      wire row_mc = row_report ? xpt_row_acc_mc[port] : row_mc_q;
      wire [CLASS_W-1:0] row_class = row_report ? xpt_row_acc_class[port*CLASS_W+:CLASS_W] :
          row_class_q;
      wire [PORT_W-1:0] row_out = row_uc_report ? xpt_row_acc_out[port*PORT_W+:PORT_W] : row_out_q;
      wire [PORT_CNT_W-1:0] row_cnt = row_cnt_q +
          (row_report ? xpt_row_acc_cnt[port*PORT_CNT_W+:PORT_CNT_W] : {PORT_CNT_W{1'b0}});
      wire col_report = xpt_col_acc_valid[port];
      wire col_valid = col_valid_q || col_report;
      wire [PORT_W-1:0] col_src = col_report ? xpt_col_acc_in[port*PORT_W+:PORT_W] : col_src_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          row_valid_q <= 1'b0;
          row_mc_q <= 1'b0;
          row_class_q <= {CLASS_W{1'b0}};
          row_out_q <= {PORT_W{1'b0}};
          row_cnt_q <= {PORT_CNT_W{1'b0}};
          col_valid_q <= 1'b0;
          col_src_q <= {PORT_W{1'b0}};
        end else if (match_load) begin
          row_valid_q <= 1'b0;
          row_mc_q <= 1'b0;
          row_class_q <= {CLASS_W{1'b0}};
          row_out_q <= {PORT_W{1'b0}};
          row_cnt_q <= {PORT_CNT_W{1'b0}};
          col_valid_q <= 1'b0;
          col_src_q <= {PORT_W{1'b0}};
        end else begin
          row_valid_q <= row_valid;
          row_mc_q <= row_mc;
          row_class_q <= row_class;
          row_out_q <= row_out;
          row_cnt_q <= row_cnt;
          col_valid_q <= col_valid;
          col_src_q <= col_src;
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          deq_valid_q <= 1'b0;
          deq_mc_q <= 1'b0;
          deq_class_q <= {CLASS_W{1'b0}};
          deq_out_q <= {PORT_W{1'b0}};
          deq_cnt_q <= {PORT_CNT_W{1'b0}};
          xb_valid_q <= 1'b0;
          xb_src_q <= {PORT_W{1'b0}};
        end else if (match_load) begin
          deq_valid_q <= row_valid;
          deq_mc_q <= row_mc;
          deq_class_q <= row_class;
          deq_out_q <= row_out;
          deq_cnt_q <= row_cnt;
          xb_valid_q <= col_valid;
          xb_src_q <= col_src;
        end
      end

      assign seq_deq_valid[port] = deq_valid_q;
      assign seq_deq_mc[port] = deq_mc_q;
      assign seq_deq_class[port*CLASS_W+:CLASS_W] = deq_class_q;
      assign seq_deq_out[port*PORT_W+:PORT_W] = deq_out_q;
      assign seq_deq_cnt[port*PORT_CNT_W+:PORT_CNT_W] = deq_cnt_q;
      assign seq_xb_valid[port] = xb_valid_q;
      assign seq_xb_src[port*PORT_W+:PORT_W] = xb_src_q;
    end
  endgenerate

  // The tiles answer a walk step one cycle later. Every output takes the
  // reinitialized row, and a disabled output takes every row.
  reg walk_data_q;
  reg [PORT_W-1:0] walk_data_row_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_data_q <= 1'b0;
      walk_data_row_q <= {PORT_W{1'b0}};
    end else begin
      walk_data_q <= seq_walk_valid;
      walk_data_row_q <= seq_walk_row;
    end
  end

  wire walk_row_hit = walk_data_q && (walk_data_row_q == walk_port);

  // Output slices
  generate
    for (port = 0; port < RADIX; port = port + 1) begin : g_col
      sxb_seq_col #(
          .RADIX(RADIX),
          .DATA_W(DATA_W),
          .CELL_BEATS(CELL_BEATS),
          .NUM_CLASSES(NUM_CLASSES),
          .ITERATIONS(ITERATIONS),
          .ING_CELLS(ING_CELLS),
          .EGR_CELLS(EGR_CELLS),
          .MAX_PKT_BYTES(MAX_PKT_BYTES)
      ) u_col (
          .clk(clk),
          .rst_n(rst_n),
          .seq_hold_phase(group_hold_q[port/SLICE_GROUP]),
          .seq_rsv_phase(group_rsv_q[port/SLICE_GROUP]),
          .seq_round_end(group_round_end_q[port/SLICE_GROUP]),
          .csr_weight(csr_weight),
          .egr_cred_valid(egr_cred_valid[port]),
          .egr_cred_cnt(egr_cred_cnt[port*CRED_W+:CRED_W]),
          .xpt_acc_valid(xpt_col_acc_valid[port]),
          .xpt_acc_in(xpt_col_acc_in[port*PORT_W+:PORT_W]),
          .xpt_acc_class(xpt_col_acc_class[port*CLASS_W+:CLASS_W]),
          .xpt_acc_mc(xpt_col_acc_mc[port]),
          .xpt_acc_first(xpt_col_acc_first[port]),
          .xpt_acc_len(xpt_col_acc_len[port*LEN_W+:LEN_W]),
          .xpt_hold_set(xpt_col_hold_set[port]),
          .xpt_hold_in(xpt_col_hold_in[port*PORT_W+:PORT_W]),
          .xpt_hold_class(xpt_col_hold_class[port*CLASS_W+:CLASS_W]),
          .xpt_hold_len(xpt_col_hold_len[port*LEN_W+:LEN_W]),
          .xpt_first_pend(xpt_col_first_pend[port]),
          .adm_pre_in(adm_pre_in),
          .adm_pre_lane(adm_pre_lane),
          .adm_dec_in(adm_dec_in),
          .adm_dec_lane(adm_dec_lane),
          .adm_dec_len(adm_dec_len),
          .adm_dec_member(adm_dec_member[port]),
          .adm_fit(adm_fit[port]),
          .adm_hold_free(adm_hold_free[port]),
          .adm_commit(adm_commit),
          .adm_close(adm_close),
          .adm_hold_go(adm_hold_go),
          .adm_hold_new(adm_hold_new[port]),
          .flush_act(flush_act),
          .flush_port(flush_act_port),
          .flush_col(flush_act && flush_act_disable && (flush_act_port == port)),
          .walk_take(walk_row_hit || (walk_data_q && walk_disable && (walk_port == port))),
          .walk_owed(xpt_walk_owed[port*4+:4]),
          .walk_len(xpt_walk_len),
          .col_room0(seq_col_room0[port*CRED_W+:CRED_W]),
          .col_roomn(seq_col_roomn[port*CRED_W+:CRED_W]),
          .col_hold_valid(seq_col_hold_valid[port]),
          .col_hold_rsv(seq_col_hold_rsv[port]),
          .col_hold_mc(seq_col_hold_mc[port]),
          .col_hold_in(seq_col_hold_in[port*PORT_W+:PORT_W]),
          .col_hold_class(seq_col_hold_class[port*CLASS_W+:CLASS_W]),
          .col_rank(seq_col_rank[port*NUM_CLASSES*CLASS_W+:NUM_CLASSES*CLASS_W])
      );
    end
  endgenerate

  // Copies of the phase for the egress units, one per group of eight ports
  (* keep = 1 *) reg [GROUPS*PHASE_W-1:0] phase_group_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) phase_group_q <= {(GROUPS * PHASE_W) {1'b0}};
    else phase_group_q <= {GROUPS{phase_next}};
  end

  assign seq_phase_group = phase_group_q;

  wire unused_inputs = &{1'b0, xpt_row_acc_lane, adm_hold_free, adm_dec_valid};

endmodule
