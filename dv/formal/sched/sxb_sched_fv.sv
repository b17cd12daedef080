// Formal harness of the scheduler: sequencer and tile array as sxb_top wires them
`default_nettype none

module sxb_sched_fv #(
    parameter RADIX = 4,
    parameter DATA_W = 64,
    parameter CELL_BEATS = 4,
    parameter NUM_CLASSES = 2,
    parameter ITERATIONS = 2,
    parameter ING_CELLS = 16,
    parameter EGR_CELLS = 32,
    parameter MAX_PKT_BYTES = 64
) (
    input wire clk,
    input wire [RADIX-1:0] csr_port_en,
    input wire [NUM_CLASSES*8-1:0] csr_weight,
    input wire [RADIX-1:0] csr_grp_members,
    input wire [2*RADIX-1:0] voq_adm_req,
    input wire [2*RADIX*3-1:0] voq_adm_class,
    input wire [2*RADIX*8-1:0] voq_adm_group,
    input wire [2*RADIX*9-1:0] voq_adm_len,
    input wire [RADIX-1:0] egr_cred_valid,
    input wire [RADIX*$clog2(EGR_CELLS+1)-1:0] egr_cred_cnt,
    input wire [RADIX-1:0] voq_evt_valid,
    input wire [RADIX-1:0] voq_evt_enq,
    input wire [RADIX-1:0] voq_evt_len,
    input wire [RADIX*$clog2(RADIX)-1:0] voq_evt_out,
    input wire [RADIX*3-1:0] voq_evt_class,
    input wire [RADIX*9-1:0] voq_evt_cells,
    input wire [RADIX-1:0] voq_reinit_req
);

  `include "sxb_consts.vh"
  `include "sxb_defs.vh"

  localparam NC = NUM_CLASSES;
  localparam TILES = RADIX * RADIX;
  localparam VOQS = TILES * NC;
  localparam LANES = 2 * RADIX;
  localparam OWED_W = $clog2(2 * MAX_PKT_CELLS + 1) + 1;
  localparam WAIT_W = 8;

  // Rounds of the progress bound of the interface specification
  localparam integer PROGRESS_BOUND = (RADIX - 1) * (RADIX * (RADIX - 1) / 2 + 1) + 1;

  // Unicast proofs tie the multicast requests off, so the admission logic
  // folds away
`ifdef SXB_FV_UNICAST
  wire [2*RADIX-1:0] adm_req = '0;
`else
  wire [2*RADIX-1:0] adm_req = voq_adm_req;
`endif

  // Port disable and reinitialization are free only where the harness
  // follows the flushes
`ifdef SXB_FV_FLUSH
  wire [RADIX-1:0] reinit_req = voq_reinit_req;
`else
  wire [RADIX-1:0] reinit_req = '0;
`endif

  // Reset in the first step only. The initial value exists for the proof alone.
  reg init_q = 1'b1;
  always @(posedge clk) init_q <= 1'b0;
  wire rst_n = !init_q;

  // Scheduler
  wire [PHASE_W-1:0] seq_phase;
  wire seq_cfg_apply;
  wire seq_grp_rd;
  wire [7:0] seq_grp_idx;
  wire [RADIX-1:0] seq_row_en;
  wire [RADIX-1:0] seq_col_en;
  wire [RADIX*CRED_W-1:0] seq_col_room0;
  wire [RADIX*CRED_W-1:0] seq_col_roomn;
  wire [RADIX-1:0] seq_col_hold_valid;
  wire [RADIX-1:0] seq_col_hold_rsv;
  wire [RADIX-1:0] seq_col_hold_mc;
  wire [RADIX*PORT_W-1:0] seq_col_hold_in;
  wire [RADIX*CLASS_W-1:0] seq_col_hold_class;
  wire [RADIX*NC*CLASS_W-1:0] seq_col_rank;
  wire seq_adm_valid;
  wire [PORT_W-1:0] seq_adm_in;
  wire seq_adm_lane;
  wire [2:0] seq_adm_class;
  wire [8:0] seq_adm_len;
  wire [RADIX-1:0] seq_adm_fanout;
  wire [PORT_CNT_W-1:0] seq_adm_cnt;
  wire seq_adm_retire;
  wire seq_adm_hold;
  wire [RADIX-1:0] seq_deq_valid;
  wire [RADIX-1:0] seq_deq_mc;
  wire [RADIX*CLASS_W-1:0] seq_deq_class;
  wire [RADIX*PORT_W-1:0] seq_deq_out;
  wire [RADIX*PORT_CNT_W-1:0] seq_deq_cnt;
  wire [RADIX-1:0] seq_xb_valid;
  wire [RADIX*PORT_W-1:0] seq_xb_src;
  wire [RADIX-1:0] seq_reinit;
  wire seq_flush_valid;
  wire [PORT_W-1:0] seq_flush_port;
  wire seq_purge_valid;
  wire [PORT_W-1:0] seq_purge_src;
  wire [RADIX-1:0] seq_flush_done;
  wire [RADIX-1:0] xpt_col_acc_valid;
  wire [RADIX*PORT_W-1:0] xpt_col_acc_in;
  wire [RADIX*CLASS_W-1:0] xpt_col_acc_class;
  wire [RADIX-1:0] xpt_col_acc_mc;
  wire [RADIX-1:0] xpt_col_acc_first;
  wire [RADIX*LEN_W-1:0] xpt_col_acc_len;
  wire [RADIX-1:0] xpt_col_hold_set;
  wire [RADIX*PORT_W-1:0] xpt_col_hold_in;
  wire [RADIX*CLASS_W-1:0] xpt_col_hold_class;
  wire [RADIX*LEN_W-1:0] xpt_col_hold_len;
  wire [RADIX-1:0] xpt_col_first_pend;
  wire [RADIX-1:0] xpt_row_acc_valid;
  wire [RADIX-1:0] xpt_row_acc_mc;
  wire [RADIX-1:0] xpt_row_acc_lane;
  wire [RADIX*CLASS_W-1:0] xpt_row_acc_class;
  wire [RADIX*PORT_W-1:0] xpt_row_acc_out;
  wire [RADIX*PORT_CNT_W-1:0] xpt_row_acc_cnt;
  wire [LANES-1:0] xpt_row_adm_free;
  wire [RADIX-1:0] xpt_row_acc_first;

  tb_sched_core #(
      .RADIX(RADIX),
      .DATA_W(DATA_W),
      .CELL_BEATS(CELL_BEATS),
      .NUM_CLASSES(NUM_CLASSES),
      .ITERATIONS(ITERATIONS),
      .ING_CELLS(ING_CELLS),
      .EGR_CELLS(EGR_CELLS),
      .MAX_PKT_BYTES(MAX_PKT_BYTES)
  ) u_core (
      .clk(clk),
      .rst_n(rst_n),
      .seq_phase(seq_phase),
      .csr_port_en(csr_port_en),
      .csr_weight(csr_weight),
      .seq_cfg_apply(seq_cfg_apply),
      .seq_grp_rd(seq_grp_rd),
      .seq_grp_idx(seq_grp_idx),
      .csr_grp_members(csr_grp_members),
      .voq_adm_req(adm_req),
      .voq_adm_class(voq_adm_class),
      .voq_adm_group(voq_adm_group),
      .voq_adm_len(voq_adm_len),
      .voq_reinit_req(reinit_req),
      .egr_cred_valid(egr_cred_valid),
      .egr_cred_cnt(egr_cred_cnt),
      .seq_row_en(seq_row_en),
      .seq_col_en(seq_col_en),
      .seq_col_room0(seq_col_room0),
      .seq_col_roomn(seq_col_roomn),
      .seq_col_hold_valid(seq_col_hold_valid),
      .seq_col_hold_rsv(seq_col_hold_rsv),
      .seq_col_hold_mc(seq_col_hold_mc),
      .seq_col_hold_in(seq_col_hold_in),
      .seq_col_hold_class(seq_col_hold_class),
      .seq_col_rank(seq_col_rank),
      .seq_adm_valid(seq_adm_valid),
      .seq_adm_in(seq_adm_in),
      .seq_adm_lane(seq_adm_lane),
      .seq_adm_class(seq_adm_class),
      .seq_adm_len(seq_adm_len),
      .seq_adm_fanout(seq_adm_fanout),
      .seq_adm_cnt(seq_adm_cnt),
      .seq_adm_retire(seq_adm_retire),
      .seq_adm_hold(seq_adm_hold),
      .seq_deq_valid(seq_deq_valid),
      .seq_deq_mc(seq_deq_mc),
      .seq_deq_class(seq_deq_class),
      .seq_deq_out(seq_deq_out),
      .seq_deq_cnt(seq_deq_cnt),
      .seq_xb_valid(seq_xb_valid),
      .seq_xb_src(seq_xb_src),
      .seq_reinit(seq_reinit),
      .seq_flush_valid(seq_flush_valid),
      .seq_flush_port(seq_flush_port),
      .seq_purge_valid(seq_purge_valid),
      .seq_purge_src(seq_purge_src),
      .seq_flush_done(seq_flush_done),
      .voq_evt_valid(voq_evt_valid),
      .voq_evt_enq(voq_evt_enq),
      .voq_evt_len(voq_evt_len),
      .voq_evt_out(voq_evt_out),
      .voq_evt_class(voq_evt_class),
      .voq_evt_cells(voq_evt_cells),
      .xpt_col_acc_valid(xpt_col_acc_valid),
      .xpt_col_acc_in(xpt_col_acc_in),
      .xpt_col_acc_class(xpt_col_acc_class),
      .xpt_col_acc_mc(xpt_col_acc_mc),
      .xpt_col_acc_first(xpt_col_acc_first),
      .xpt_col_acc_len(xpt_col_acc_len),
      .xpt_col_hold_set(xpt_col_hold_set),
      .xpt_col_hold_in(xpt_col_hold_in),
      .xpt_col_hold_class(xpt_col_hold_class),
      .xpt_col_hold_len(xpt_col_hold_len),
      .xpt_col_first_pend(xpt_col_first_pend),
      .xpt_row_acc_valid(xpt_row_acc_valid),
      .xpt_row_acc_mc(xpt_row_acc_mc),
      .xpt_row_acc_lane(xpt_row_acc_lane),
      .xpt_row_acc_class(xpt_row_acc_class),
      .xpt_row_acc_out(xpt_row_acc_out),
      .xpt_row_acc_cnt(xpt_row_acc_cnt),
      .xpt_row_adm_free(xpt_row_adm_free),
      .xpt_row_acc_first(xpt_row_acc_first)
  );

  // Tile state, row-major (i * RADIX + o)
  wire [TILES-1:0] gnt_uc;
  wire [TILES-1:0] acc_uc;
  wire [TILES*2-1:0] acc_mc;
  wire [TILES*CLASS_W-1:0] acc_class;
  wire [VOQS*ING_CNT_W-1:0] tile_pend;
  wire [VOQS*LEN_W-1:0] tile_left;
  wire [VOQS*LEN_W-1:0] tile_slot0;
  wire [VOQS*LEN_W-1:0] tile_slot1;
  wire [TILES*NC-1:0] tile_gptr;
  wire [TILES*NC-1:0] tile_mptr;
  wire [TILES-1:0] tile_aptr0;
  wire [TILES-1:0] tile_aptrn;
  wire [TILES*2-1:0] tile_fan;
  wire [TILES*2-1:0] tile_res;
  wire [RADIX*CRED_W-1:0] col_room0;
  wire [RADIX*CRED_W-1:0] col_roomn;

  assign gnt_uc = u_core.u_xpt.xpt_gnt_uc_q;
  assign acc_uc = u_core.u_xpt.xpt_acc_uc_q;
  assign acc_mc = u_core.u_xpt.xpt_acc_mc_q;
  assign acc_class = u_core.u_xpt.xpt_acc_class;
  assign col_room0 = u_core.u_xpt.xpt_col_room0_adj;
  assign col_roomn = u_core.u_xpt.xpt_col_roomn_adj;

  genvar gi;
  genvar go;

  generate
    for (gi = 0; gi < RADIX; gi = gi + 1) begin : g_row
      for (go = 0; go < RADIX; go = go + 1) begin : g_col
        localparam integer T = gi * RADIX + go;
        assign tile_pend[T*NC*ING_CNT_W+:NC*ING_CNT_W] =
            u_core.u_xpt.g_row_tiles[gi].g_tile[go].u_tile.tile_pend_q;
        assign tile_left[T*NC*LEN_W+:NC*LEN_W] =
            u_core.u_xpt.g_row_tiles[gi].g_tile[go].u_tile.tile_left_q;
        assign tile_slot0[T*NC*LEN_W+:NC*LEN_W] =
            u_core.u_xpt.g_row_tiles[gi].g_tile[go].u_tile.tile_slot0_q;
        assign tile_slot1[T*NC*LEN_W+:NC*LEN_W] =
            u_core.u_xpt.g_row_tiles[gi].g_tile[go].u_tile.tile_slot1_q;
        assign tile_gptr[T*NC+:NC] =
            u_core.u_xpt.g_row_tiles[gi].g_tile[go].u_tile.u_garb.garb_gptr_q;
        assign tile_mptr[T*NC+:NC] =
            u_core.u_xpt.g_row_tiles[gi].g_tile[go].u_tile.u_garb.garb_mptr_q;
        assign tile_aptr0[T] = u_core.u_xpt.g_row_tiles[gi].g_tile[go].u_tile.u_aarb.aarb_ptr0_q;
        assign tile_aptrn[T] = u_core.u_xpt.g_row_tiles[gi].g_tile[go].u_tile.u_aarb.aarb_ptrn_q;
        assign tile_fan[T*2+:2] = u_core.u_xpt.g_row_tiles[gi].g_tile[go].u_tile.tile_fan_q;
        assign tile_res[T*2+:2] = u_core.u_xpt.g_row_tiles[gi].g_tile[go].u_tile.tile_res_q;
      end
    end
  endgenerate

  // At most one bit set
  function automatic bit at_most_one(input logic [RADIX-1:0] bits);
    at_most_one = (bits & (bits - 1'b1)) == '0;
  endfunction

  function automatic logic [PORT_W-1:0] port_of(input logic [RADIX-1:0] onehot);
    port_of = '0;
    for (int k = 0; k < RADIX; k++) if (onehot[k]) port_of = port_of | k[PORT_W-1:0];
  endfunction

  function automatic logic [PORT_CNT_W-1:0] count_of(input logic [RADIX-1:0] bits);
    count_of = '0;
    for (int k = 0; k < RADIX; k++) count_of = count_of + bits[k];
  endfunction

  // Weights are set before traffic and never change. Enables change only in
  // the cycle after an apply, as the register block moves them, or never
  // where the flushes are left out.
  reg [RADIX-1:0] port_en_q;
  reg [ NC*8-1:0] weight_q;
  reg apply_q;

  always @(posedge clk) begin
    port_en_q <= csr_port_en;
    weight_q  <= csr_weight;
    apply_q   <= seq_cfg_apply;
  end

  always_comb begin
    if (!init_q) begin
`ifdef SXB_FV_FLUSH
      if (!apply_q) assume (csr_port_en == port_en_q);
`else
      assume (csr_port_en == port_en_q);
`endif
      assume (csr_weight == weight_q);
    end
  end

  // Clears of the flush and reinitialization strobes, per tile
  wire [TILES-1:0] tile_clear;

  generate
    for (gi = 0; gi < RADIX; gi = gi + 1) begin : g_clear_row
      for (go = 0; go < RADIX; go = go + 1) begin : g_clear_col
        assign tile_clear[gi*RADIX+go] = (seq_flush_valid && seq_flush_port == go) || seq_reinit[gi];
      end
    end
  endgenerate

  // Buffer model
  //
  // Per VOQ we keep the cells queued, the cells and packets committed whose
  // length has not gone to the tile, and the length slots the tile holds as the
  // buffer sees them. Only the sum of the waiting lengths is kept, so a length
  // event may split it into any packets, which covers every order of commits.
  wire [VOQS*ING_CNT_W-1:0] queued;
  wire [VOQS*2-1:0] slots;
  wire [VOQS-1:0] voq_evt_ok;
  reg [RADIX*ING_CNT_W-1:0] input_cells;

  always_comb begin
    for (int i = 0; i < RADIX; i++) begin
      input_cells[i*ING_CNT_W+:ING_CNT_W] = '0;
      for (int v = i * RADIX * NC; v < (i + 1) * RADIX * NC; v++)
      input_cells[i*ING_CNT_W+:ING_CNT_W] += queued[v*ING_CNT_W+:ING_CNT_W];
    end
  end

  generate
    for (gi = 0; gi < VOQS; gi = gi + 1) begin : g_voq
      localparam integer I = gi / (RADIX * NC);
      localparam integer O = (gi / NC) % RADIX;
      localparam integer C = gi % NC;
      reg [ING_CNT_W-1:0] queued_q;
      reg [ING_CNT_W-1:0] wait_cells_q;
      reg [ING_CNT_W-1:0] wait_pkts_q;
      reg [1:0] slots_q;
      wire [8:0] cells = voq_evt_cells[I*9+:9];
      wire enq = voq_evt_enq[I];
      wire len = voq_evt_len[I];
      wire hit = voq_evt_valid[I] && (voq_evt_out[I*PORT_W+:PORT_W] == O) &&
          (voq_evt_class[I*3+:3] == C);
      wire taken = xpt_row_acc_valid[I] && !xpt_row_acc_mc[I] &&
          (xpt_row_acc_out[I*PORT_W+:PORT_W] == O) && (xpt_row_acc_class[I*3+:3] == C);
      wire clear = tile_clear[I*RADIX+O];

      // A length goes to a free slot, with the commit when nothing waits
      // before it, else from the waiting sum
      assign voq_evt_ok[gi] = !hit || !len || ((slots_q < 2) && (enq ? (wait_pkts_q == 0) :
          ((wait_pkts_q != 0) && (cells + wait_pkts_q - 1 <= wait_cells_q) &&
           (wait_pkts_q != 1 || cells == wait_cells_q))));
      assign queued[gi*ING_CNT_W+:ING_CNT_W] = queued_q;
      assign slots[gi*2+:2] = slots_q;

      always @(posedge clk) begin
        if (init_q) begin
          queued_q <= '0;
          wait_cells_q <= '0;
          wait_pkts_q <= '0;
          slots_q <= '0;
        end else if (clear) begin
          queued_q <= '0;
          wait_cells_q <= '0;
          wait_pkts_q <= '0;
          slots_q <= '0;
        end else begin
          queued_q <= queued_q + ((hit && enq) ? cells[ING_CNT_W-1:0] : '0) - taken;
          if (hit && enq && !len) begin
            wait_cells_q <= wait_cells_q + cells[ING_CNT_W-1:0];
            wait_pkts_q  <= wait_pkts_q + 1'b1;
          end else if (hit && len && !enq) begin
            wait_cells_q <= wait_cells_q - cells[ING_CNT_W-1:0];
            wait_pkts_q  <= wait_pkts_q - 1'b1;
          end
          slots_q <= slots_q + (hit && len) - (taken && xpt_row_acc_first[I]);
        end
      end
    end
  endgenerate

  // Row events follow the buffer's rules. With flushes the ports of an event
  // are left free, because the tiles and the model both drop a disabled
  // port's queues at its flush.
  always_comb begin
    for (int i = 0; i < RADIX; i++) begin
      logic [PORT_W-1:0] out;
      logic [2:0] cls;
      logic [8:0] cells;
      logic ok;
      out = voq_evt_out[i*PORT_W+:PORT_W];
      cls = voq_evt_class[i*3+:3];
      cells = voq_evt_cells[i*9+:9];
      ok = (voq_evt_enq[i] || voq_evt_len[i]) && (cls < NC) &&
`ifndef SXB_FV_FLUSH
          port_en_q[i] && port_en_q[out] &&
`endif
          (cells != 0) && (cells <= MAX_PKT_CELLS) &&
          (!voq_evt_enq[i] || (input_cells[i*ING_CNT_W+:ING_CNT_W] + cells <= ING_CELLS)) &&
          (&voq_evt_ok[i*RADIX*NC+:RADIX*NC]);
      if (!init_q && voq_evt_valid[i]) assume (ok);
    end
  end

  // Egress model: an output returns credit only for cells it has received.
  // A purge returns the whole reservation of a partial packet, so with
  // flushes the return is bounded by the credit the sequencer has handed out.
  reg [RADIX*CRED_W-1:0] received_q;
  wire [RADIX*CRED_W-1:0] credit;

  generate
    for (go = 0; go < RADIX; go = go + 1) begin : g_credit
      assign credit[go*CRED_W+:CRED_W] = u_core.u_seq.g_col[go].u_col.credit_q;
    end
  endgenerate

  always_comb begin
    for (int o = 0; o < RADIX; o++) begin
      if (!init_q && egr_cred_valid[o]) begin
        assume (egr_cred_cnt[o*CRED_W+:CRED_W] != 0);
`ifdef SXB_FV_FLUSH
        assume ({1'b0, egr_cred_cnt[o*CRED_W+:CRED_W]} + {1'b0, credit[o*CRED_W+:CRED_W]} <=
                EGR_CELLS);
`else
        assume (egr_cred_cnt[o*CRED_W+:CRED_W] <= received_q[o*CRED_W+:CRED_W]);
`endif
      end
    end
  end

  always @(posedge clk) begin
    for (int o = 0; o < RADIX; o++) begin
      if (init_q) received_q[o*CRED_W+:CRED_W] <= '0;
      else
        received_q[o*CRED_W+:CRED_W] <= received_q[o*CRED_W+:CRED_W] + xpt_col_acc_valid[o] -
            (egr_cred_valid[o] ? egr_cred_cnt[o*CRED_W+:CRED_W] : '0);
    end
  end

  // Multicast requests: held with their packet until the admission is shown
  reg  [  LANES-1:0] adm_req_q;
  reg  [  LANES-1:0] adm_served_q;
  reg  [LANES*3-1:0] adm_class_q;
  reg  [LANES*9-1:0] adm_len_q;
  reg  [  RADIX-1:0] reinit_q;
  wire [  LANES-1:0] adm_served;

  generate
    for (gi = 0; gi < LANES; gi = gi + 1) begin : g_lane_env
      assign adm_served[gi] = seq_adm_valid && (seq_adm_in == gi / 2) && (seq_adm_lane == gi % 2);
    end
  endgenerate

  always @(posedge clk) begin
    adm_req_q <= init_q ? '0 : adm_req;
    adm_served_q <= adm_served;
    adm_class_q <= voq_adm_class;
    adm_len_q <= voq_adm_len;
    reinit_q <= seq_reinit;
  end

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      if (!init_q) begin
        if (adm_req_q[l] && !adm_served_q[l] && !reinit_q[l/2]) begin
          assume (adm_req[l]);
          assume (voq_adm_class[l*3+:3] == adm_class_q[l*3+:3]);
          assume (voq_adm_len[l*9+:9] == adm_len_q[l*9+:9]);
        end
        if (adm_req[l]) begin
`ifndef SXB_FV_FLUSH
          assume (port_en_q[l/2]);
`endif
          assume (voq_adm_len[l*9+:9] != 0 && voq_adm_len[l*9+:9] <= MAX_PKT_CELLS);
          if (l % 2 == 0)
            assume (voq_adm_class[l*3+:3] == 0);
            else assume (voq_adm_class[l*3+:3] != 0 && voq_adm_class[l*3+:3] < NC);
        end
      end
    end
  end

  // Cells each lane still owes each output, from the admissions
  reg [LANES*RADIX*OWED_W-1:0] owed_q;

  always @(posedge clk) begin
    for (int l = 0; l < LANES; l++) begin
      for (int o = 0; o < RADIX; o++) begin
        integer k;
        k = l * RADIX + o;
        if (init_q) owed_q[k*OWED_W+:OWED_W] <= '0;
        else if (tile_clear[(l/2)*RADIX+o])
          owed_q[k*OWED_W+:OWED_W] <= (adm_served[l] && !seq_adm_retire && seq_adm_fanout[o]) ?
              seq_adm_len[OWED_W-1:0] : '0;
        else
          owed_q[k*OWED_W+:OWED_W] <= owed_q[k*OWED_W+:OWED_W] +
              ((adm_served[l] && !seq_adm_retire && seq_adm_fanout[o]) ?
                seq_adm_len[OWED_W-1:0] : '0) -
              (acc_mc[((l/2)*RADIX+o)*2+(l%2)] ? 1'b1 : 1'b0);
      end
    end
  end

  // Tile request state agrees with the buffer model
  reg model_ok;

  always_comb begin
    model_ok = 1'b1;
    for (int v = 0; v < VOQS; v++) begin
      integer t;
      logic [ING_CNT_W-1:0] pend;
      logic [LEN_W-1:0] slot0;
      logic [LEN_W-1:0] slot1;
      logic [LEN_W-1:0] left;
      logic taken;
      t = v / NC;
      pend = tile_pend[v*ING_CNT_W+:ING_CNT_W];
      slot0 = tile_slot0[v*LEN_W+:LEN_W];
      slot1 = tile_slot1[v*LEN_W+:LEN_W];
      left = tile_left[v*LEN_W+:LEN_W];
      taken = acc_uc[t] && (acc_class[t*CLASS_W+:CLASS_W] == v % NC);
      if (pend + taken != queued[v*ING_CNT_W+:ING_CNT_W]) model_ok = 1'b0;
      if (slot0 == 0 && slot1 != 0) model_ok = 1'b0;
      if ((slot0 != 0) + (slot1 != 0) > slots[v*2+:2]) model_ok = 1'b0;
      if (slot0 > MAX_PKT_CELLS || slot1 > MAX_PKT_CELLS || left >= MAX_PKT_CELLS) model_ok = 1'b0;
    end
  end

  // The pointer proof leaves this check to the others, so its induction needs
  // no invariant of the request state
`ifndef SXB_FV_POINTER
`ifndef SXB_FV_PERMUTATION
  always_comb if (rst_n) assert (model_ok);
`endif
`endif

  // The flush strobes come only in the cycle after a snapshot, a helper
  // invariant of the induction
  localparam [2:0] FLUSH_ACT = 3'd5;
  localparam [PHASE_W-1:0] PHASE_AFTER_SNAP = (SNAP_PHASE + 1) % CELL_BEATS;

  always_comb begin
    if (rst_n && u_core.u_seq.u_flush.state_q == FLUSH_ACT) assert (seq_phase == PHASE_AFTER_SNAP);
  end

`ifdef SXB_FV_UNICAST
  // Multicast stays idle with the requests tied off. The induction needs
  // this, because a lane or residue bit left over from an unreachable state
  // would otherwise take part in the grants.
  reg mc_idle;

  always_comb begin
    mc_idle = u_core.u_xpt.xpt_lane_valid_q == '0 && u_core.u_xpt.xpt_lane_next_valid_q == '0 &&
        u_core.u_seq.u_adm.flight_valid_q == '0 && !u_core.u_seq.u_adm.owner_valid_q &&
        !u_core.u_seq.u_adm.bcast_valid_q;
    for (int t = 0; t < TILES; t++) if (tile_fan[t*2+:2] != '0 || tile_res[t*2+:2] != '0) mc_idle = 1'b0;
    for (int o = 0; o < RADIX; o++) if (seq_col_hold_valid[o] && seq_col_hold_mc[o]) mc_idle = 1'b0;
  end

  always_comb if (rst_n) assert (mc_idle);
`endif

  // Round accepts: iteration 1 is reported in phase 2, the last one in phase 0
  localparam [PHASE_W-1:0] PHASE_REPORT1 = 2;
  localparam [PHASE_W-1:0] PHASE_SNAP = SNAP_PHASE;
  reg [  TILES-1:0] round_uc_q;
  reg [TILES*2-1:0] round_mc_q;

  always @(posedge clk) begin
    if (init_q) begin
      round_uc_q <= '0;
      round_mc_q <= '0;
    end else if (seq_phase == PHASE_REPORT1) begin
      round_uc_q <= acc_uc;
      round_mc_q <= acc_mc;
    end else begin
      round_uc_q <= round_uc_q | acc_uc;
      round_mc_q <= round_mc_q | acc_mc;
    end
  end

`ifdef SXB_FV_MATCH
  // Every accept is of a requested pair, every matching is a partial
  // permutation, and the matching register presents exactly the round's
  // accepts
  reg requested_ok;
  reg match_ok;

  always_comb begin
    requested_ok = 1'b1;
    for (int t = 0; t < TILES; t++) begin
      integer v;
      v = t * NC + acc_class[t*CLASS_W+:CLASS_W];
      if (acc_uc[t] && (acc_class[t*CLASS_W+:CLASS_W] >= NC || queued[v*ING_CNT_W+:ING_CNT_W] == 0))
        requested_ok = 1'b0;
    end
    for (int l = 0; l < LANES; l++) begin
      for (int o = 0; o < RADIX; o++) begin
        integer k;
        k = l * RADIX + o;
        if (acc_mc[((l/2)*RADIX+o)*2+(l%2)] && owed_q[k*OWED_W+:OWED_W] == 0) requested_ok = 1'b0;
        if (owed_q[k*OWED_W+:OWED_W] > 2 * MAX_PKT_CELLS) requested_ok = 1'b0;
      end
    end

    match_ok = 1'b1;
    for (int o = 0; o < RADIX; o++) begin
      logic [RADIX-1:0] col;
      for (int i = 0; i < RADIX; i++)
      col[i] = round_uc_q[i*RADIX+o] || (|round_mc_q[(i*RADIX+o)*2+:2]);
      if (!at_most_one(col) || seq_xb_valid[o] != (|col)) match_ok = 1'b0;
      if (seq_xb_valid[o] && seq_xb_src[o*PORT_W+:PORT_W] != port_of(col)) match_ok = 1'b0;
    end
    for (int i = 0; i < RADIX; i++) begin
      logic [RADIX-1:0] row_uc;
      logic [RADIX-1:0] row_lane0;
      logic [RADIX-1:0] row_lane1;
      logic [RADIX-1:0] row_any;
      for (int o = 0; o < RADIX; o++) begin
        row_uc[o] = round_uc_q[i*RADIX+o];
        row_lane0[o] = round_mc_q[(i*RADIX+o)*2];
        row_lane1[o] = round_mc_q[(i*RADIX+o)*2+1];
      end
      row_any = row_uc | row_lane0 | row_lane1;
      if (!at_most_one(row_uc) || (row_uc != '0 && (row_lane0 | row_lane1) != '0)) match_ok = 1'b0;
      if (row_lane0 != '0 && row_lane1 != '0) match_ok = 1'b0;
      if (seq_deq_valid[i] != (|row_any)) match_ok = 1'b0;
      if (seq_deq_valid[i] && seq_deq_mc[i] != (row_uc == '0)) match_ok = 1'b0;
      if (seq_deq_valid[i] && !seq_deq_mc[i] && seq_deq_out[i*PORT_W+:PORT_W] != port_of(row_uc))
        match_ok = 1'b0;
      if (seq_deq_valid[i] && seq_deq_cnt[i*PORT_CNT_W+:PORT_CNT_W] != count_of(row_any))
        match_ok = 1'b0;
    end
  end

  always_comb begin
`ifndef SXB_FV_PERMUTATION
    if (rst_n) assert (requested_ok);
`endif
    if (rst_n && seq_phase == 1) assert (match_ok);
  end
`endif

`ifdef SXB_FV_POINTER
  // Pointer rule: a pointer moves only on an iteration 1 accept, to one past
  // the accepted port, and otherwise holds
  reg [RADIX*NC*PORT_W-1:0] gptr_q;
  reg [RADIX*NC*PORT_W-1:0] mptr_q;
  reg [RADIX*PORT_W-1:0] aptr0_q;
  reg [RADIX*PORT_W-1:0] aptrn_q;
  reg pointer_ok;

  always @(posedge clk) begin
    if (init_q) begin
      gptr_q  <= '0;
      mptr_q  <= '0;
      aptr0_q <= '0;
      aptrn_q <= '0;
    end else if (seq_phase == PHASE_REPORT1) begin
      for (int i = 0; i < RADIX; i++) begin
        for (int o = 0; o < RADIX; o++) begin
          integer t;
          logic [PORT_W-1:0] next_in;
          logic [PORT_W-1:0] next_out;
          t = i * RADIX + o;
          next_in = i[PORT_W-1:0] + 1'b1;
          next_out = o[PORT_W-1:0] + 1'b1;
          for (int c = 0; c < NC; c++) begin
            if (acc_class[t*CLASS_W+:CLASS_W] == c) begin
              if (acc_uc[t]) gptr_q[(o*NC+c)*PORT_W+:PORT_W] <= next_in;
              if (acc_mc[t*2+1] || (c == 0 && acc_mc[t*2]))
                mptr_q[(o*NC+c)*PORT_W+:PORT_W] <= next_in;
            end
          end
          if (acc_uc[t] && acc_class[t*CLASS_W+:CLASS_W] == 0)
            aptr0_q[i*PORT_W+:PORT_W] <= next_out;
          if (acc_uc[t] && acc_class[t*CLASS_W+:CLASS_W] != 0)
            aptrn_q[i*PORT_W+:PORT_W] <= next_out;
        end
      end
    end
  end

  // Each slice holds its bit of the pointer as a thermometer. The multicast
  // pointers are checked only where multicast traffic runs.
  always_comb begin
    pointer_ok = 1'b1;
    for (int i = 0; i < RADIX; i++) begin
      for (int o = 0; o < RADIX; o++) begin
        integer t;
        t = i * RADIX + o;
        for (int c = 0; c < NC; c++) begin
          if (tile_gptr[t*NC+c] != (i >= gptr_q[(o*NC+c)*PORT_W+:PORT_W])) pointer_ok = 1'b0;
`ifndef SXB_FV_UNICAST
          if (tile_mptr[t*NC+c] != (i >= mptr_q[(o*NC+c)*PORT_W+:PORT_W])) pointer_ok = 1'b0;
`endif
        end
        if (tile_aptr0[t] != (o >= aptr0_q[i*PORT_W+:PORT_W])) pointer_ok = 1'b0;
        if (tile_aptrn[t] != (o >= aptrn_q[i*PORT_W+:PORT_W])) pointer_ok = 1'b0;
      end
    end
  end

  always_comb if (rst_n) assert (pointer_ok);
`endif

`ifdef SXB_FV_PROGRESS
  // Progress: a VOQ eligible at every snapshot, at an output with room for a
  // packet of every class, is granted within the bound. A VOQ of class 1 or
  // up counts only while no class 0 request is anywhere and no other class
  // requests at its output. Multicast in the window lengthens the bound.
  wire [TILES*2-1:0] gnt_mc = u_core.u_xpt.xpt_gnt_mc_q;
  wire [LANES-1:0] lane_valid = u_core.u_xpt.xpt_lane_valid_q;
  wire [LANES-1:0] lane_next_valid = u_core.u_xpt.xpt_lane_next_valid_q;
  wire [RADIX*CLASS_W-1:0] lane_class = u_core.u_xpt.xpt_lane_class_q;
  localparam integer BOUND_MC = (RADIX - 1) * ((2 * RADIX - 1) * RADIX / 2 + 1) +
      RADIX * (RADIX + 1) + 1;

  reg [TILES-1:0] round_gnt_q;
  reg [VOQS-1:0] active_q;
  reg [VOQS-1:0] mc_seen_q;
  reg mc_window_q;
  reg [VOQS*WAIT_W-1:0] wait_q;
  reg [VOQS-1:0] active;
  reg [RADIX*NC-1:0] col_class;
  reg class0_any;
  reg mc_any;
  reg progress_ok;

  always_comb begin
    col_class = '0;
    class0_any = 1'b0;
    mc_any = lane_valid != '0 || lane_next_valid != '0 || tile_res != '0;
    for (int v = 0; v < VOQS; v++) begin
      if (tile_pend[v*ING_CNT_W+:ING_CNT_W] != 0 &&
          (tile_left[v*LEN_W+:LEN_W] != 0 || tile_slot0[v*LEN_W+:LEN_W] != 0)) begin
        col_class[((v/NC)%RADIX)*NC+v%NC] = 1'b1;
        if (v % NC == 0) class0_any = 1'b1;
      end
    end
    for (int i = 0; i < RADIX; i++) begin
      if (lane_valid[2*i] || lane_next_valid[2*i]) class0_any = 1'b1;
      for (int o = 0; o < RADIX; o++) begin
        if (tile_res[(i*RADIX+o)*2]) col_class[o*NC] = 1'b1;
        if (tile_res[(i*RADIX+o)*2+1] && lane_class[i*CLASS_W+:CLASS_W] < NC)
          col_class[o*NC+lane_class[i*CLASS_W+:CLASS_W]] = 1'b1;
      end
    end
    for (int v = 0; v < VOQS; v++) begin
      integer i;
      integer o;
      integer c;
      logic request;
      logic owner;
      logic eligible;
      logic [NC-1:0] others;
      logic [CRED_W-1:0] room;
      i = v / (RADIX * NC);
      o = (v / NC) % RADIX;
      c = v % NC;
      room = (c == 0) ? col_room0[o*CRED_W+:CRED_W] : col_roomn[o*CRED_W+:CRED_W];
      request = tile_pend[v*ING_CNT_W+:ING_CNT_W] != 0 &&
          (tile_left[v*LEN_W+:LEN_W] != 0 || tile_slot0[v*LEN_W+:LEN_W] != 0);
      owner = seq_col_hold_valid[o] && !seq_col_hold_mc[o] &&
          seq_col_hold_in[o*PORT_W+:PORT_W] == i && seq_col_hold_class[o*CLASS_W+:CLASS_W] == c;
      eligible = request && seq_row_en[i] && seq_col_en[o] && (tile_left[v*LEN_W+:LEN_W] != 0 ||
          (owner ? seq_col_hold_rsv[o] : tile_slot0[v*LEN_W+:LEN_W] <= room));
      others = col_class[o*NC+:NC] & ~(1 << c);
      active[v] = eligible && col_roomn[o*CRED_W+:CRED_W] >= MAX_PKT_CELLS &&
          (c == 0 || (!class0_any && others == '0));
    end
  end

  always @(posedge clk) begin
    if (init_q) begin
      round_gnt_q <= '0;
      active_q <= '0;
      mc_seen_q <= '0;
      mc_window_q <= 1'b0;
      wait_q <= '0;
    end else if (seq_phase == PHASE_SNAP) begin
      round_gnt_q <= '0;
      active_q <= active;
      mc_window_q <= mc_any;
      for (int v = 0; v < VOQS; v++) begin
        if (active_q[v] && !(round_gnt_q[v/NC] || gnt_uc[v/NC])) begin
          wait_q[v*WAIT_W+:WAIT_W] <= wait_q[v*WAIT_W+:WAIT_W] + 1'b1;
          mc_seen_q[v] <= mc_seen_q[v] || mc_window_q;
        end else begin
          wait_q[v*WAIT_W+:WAIT_W] <= '0;
          mc_seen_q[v] <= 1'b0;
        end
      end
    end else begin
      round_gnt_q <= round_gnt_q | gnt_uc;
    end
  end

  always_comb begin
    progress_ok = 1'b1;
    for (int v = 0; v < VOQS; v++) begin
      if (wait_q[v*WAIT_W+:WAIT_W] >= BOUND_MC) progress_ok = 1'b0;
      if (!mc_seen_q[v] && wait_q[v*WAIT_W+:WAIT_W] >= PROGRESS_BOUND) progress_ok = 1'b0;
    end
  end

  // The two round rules the bound rests on. In grant step 1 an output grants
  // the first input at or after its pointer among the snapshot's requests of
  // the best class, and an input granted in iteration 1 accepts the first
  // granting output at or after its accept pointer in the best tier. An
  // output that grants multicast and an input with a multicast grant are
  // left out, because the cast turns decide there.
  wire [TILES-1:0] snap_valid;
  wire [TILES*CLASS_W-1:0] snap_class;
  wire [TILES-1:0] offer_hold;
  reg [TILES-1:0] offer_hold_q;
  reg [TILES-1:0] grant1_q;
  reg [TILES-1:0] grant1_tier0_q;
  reg [TILES*2-1:0] grant1_mc_q;
  reg grant_rule_ok;
  reg accept_rule_ok;

  generate
    for (gi = 0; gi < RADIX; gi = gi + 1) begin : g_snap_row
      for (go = 0; go < RADIX; go = go + 1) begin : g_snap_col
        localparam integer T = gi * RADIX + go;
        assign snap_valid[T] = u_core.u_xpt.g_row_tiles[gi].g_tile[go].u_tile.tile_uc_valid_q;
        assign snap_class[T*CLASS_W+:CLASS_W] =
            u_core.u_xpt.g_row_tiles[gi].g_tile[go].u_tile.tile_uc_class_q;
        assign offer_hold[T] = u_core.u_xpt.g_row_tiles[gi].g_tile[go].u_tile.u_garb.garb_use_hc_q;
      end
    end
  endgenerate

  function automatic logic [PORT_W-1:0] pointer_of(input logic [RADIX-1:0] therm);
    pointer_of = '0;
    for (int k = 0; k < RADIX; k++) if (!therm[k]) pointer_of = pointer_of + 1'b1;
  endfunction

  // First set bit at or after a start index, wrapping
  function automatic logic [RADIX-1:0] first_from(input logic [RADIX-1:0] bits,
                                                  input logic [PORT_W-1:0] start);
    first_from = '0;
    for (int step = RADIX - 1; step >= 0; step--) begin
      logic [PORT_W-1:0] k;
      k = start + step[PORT_W-1:0];
      if (bits[k]) first_from = '0 | (1 << k);
    end
  endfunction

  // The hold candidate is offered in grant step 1 only
  always @(posedge clk) begin
    offer_hold_q <= offer_hold;
    if (seq_phase == 1) begin
      grant1_q <= gnt_uc;
      grant1_mc_q <= gnt_mc;
      for (int t = 0; t < TILES; t++) grant1_tier0_q[t] <= snap_class[t*CLASS_W+:CLASS_W] == 0;
    end
  end

  always_comb begin
    grant_rule_ok = 1'b1;
    for (int o = 0; o < RADIX; o++) begin
      logic [RADIX-1:0] request;
      logic [RADIX-1:0] request0;
      logic [RADIX-1:0] grant;
      logic [RADIX-1:0] therm;
      logic [RADIX-1:0] expect_grant;
      logic held;
      logic best0;
      for (int i = 0; i < RADIX; i++) begin
        integer t;
        t = i * RADIX + o;
        request[i] = snap_valid[t] && u_core.u_xpt.xpt_row_en_q[i];
        request0[i] = request[i] && snap_class[t*CLASS_W+:CLASS_W] == 0;
        grant[i] = gnt_uc[t];
      end
      held = 1'b0;
      for (int i = 0; i < RADIX; i++) held = held || offer_hold_q[i*RADIX+o] || (|gnt_mc[(i*RADIX+o)*2+:2]);
      best0 = request0 != '0;
      for (int i = 0; i < RADIX; i++) therm[i] = tile_gptr[(i*RADIX+o)*NC+(best0?0 : NC-1)];
      expect_grant = first_from(best0 ? request0 : request, pointer_of(therm));
      if (!u_core.u_xpt.xpt_col_en_q[o]) expect_grant = '0;
      if (!held && grant != expect_grant) grant_rule_ok = 1'b0;
    end

    accept_rule_ok = 1'b1;
    for (int i = 0; i < RADIX; i++) begin
      logic [RADIX-1:0] granted;
      logic [RADIX-1:0] granted0;
      logic [RADIX-1:0] accepted;
      logic [RADIX-1:0] therm;
      logic [RADIX-1:0] expect_accept;
      logic best0;
      for (int o = 0; o < RADIX; o++) begin
        granted[o]  = grant1_q[i*RADIX+o];
        granted0[o] = granted[o] && grant1_tier0_q[i*RADIX+o];
        accepted[o] = acc_uc[i*RADIX+o];
      end
      best0 = granted0 != '0;
      for (int o = 0; o < RADIX; o++)
      therm[o] = best0 ? tile_aptr0[i*RADIX+o] : tile_aptrn[i*RADIX+o];
      expect_accept = first_from(best0 ? granted0 : granted, pointer_of(therm));
      if (grant1_mc_q[i*RADIX*2+:RADIX*2] == '0 && accepted != expect_accept) accept_rule_ok = 1'b0;
    end
  end

  always_comb begin
    if (rst_n) assert (progress_ok);
    if (rst_n && seq_phase == 1) assert (grant_rule_ok);
    if (rst_n && seq_phase == 2) assert (accept_rule_ok);
  end

  // Cases the waits reach: a hold in the array, a multicast residue at the
  // output, a class 1 VOQ, and a round of wait
  reg wait_hold;
  reg wait_residue;
  reg wait_class1;
  reg wait_one;

  always_comb begin
    wait_hold = 1'b0;
    wait_residue = 1'b0;
    wait_class1 = 1'b0;
    wait_one = 1'b0;
    for (int v = 0; v < VOQS; v++) begin
      integer o;
      o = (v / NC) % RADIX;
      if (active_q[v] && seq_col_hold_valid != '0) wait_hold = 1'b1;
      if (active_q[v] && v % NC != 0) wait_class1 = 1'b1;
      if (wait_q[v*WAIT_W+:WAIT_W] != 0) wait_one = 1'b1;
      for (int i = 0; i < RADIX; i++) if (active_q[v] && (|tile_res[(i*RADIX+o)*2+:2])) wait_residue = 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      cover (wait_hold);
      cover (wait_residue);
      cover (wait_class1);
      cover (wait_one);
    end
  end
`endif

  // Cases the proofs reach: a unicast hold set, a hold reserved, a class 0
  // first cell eligible only through the class 0 reserve, and a multicast
  // cell left with a residue after an accept
  reg reserve_used;
  reg residue_left;

  always_comb begin
    reserve_used = 1'b0;
    residue_left = 1'b0;
    for (int v = 0; v < VOQS; v++) begin
      integer o;
      o = (v / NC) % RADIX;
      if (v % NC == 0 && tile_pend[v*ING_CNT_W+:ING_CNT_W] != 0 && tile_left[v*LEN_W+:LEN_W] == 0 &&
          tile_slot0[v*LEN_W+:LEN_W] != 0 && tile_slot0[v*LEN_W+:LEN_W] <= col_room0[o*CRED_W+:CRED_W] &&
          tile_slot0[v*LEN_W+:LEN_W] > col_roomn[o*CRED_W+:CRED_W] && seq_col_en[o])
        reserve_used = 1'b1;
    end
    for (int t = 0; t < TILES; t++) begin
      if (acc_mc[t*2+:2] != '0) begin
        for (int o = 0; o < RADIX; o++)
        if ((tile_res[((t/RADIX)*RADIX+o)*2+:2] & acc_mc[t*2+:2]) != '0 && o != t % RADIX)
          residue_left = 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      cover (xpt_col_hold_set != '0);
      cover (seq_col_hold_valid != '0 && seq_col_hold_rsv != '0);
      cover (reserve_used && seq_phase == PHASE_SNAP);
`ifndef SXB_FV_UNICAST
      cover (residue_left);
`endif
    end
  end

endmodule

`default_nettype wire
