// Bound checker of sxb_seq and of its output slices

module sxb_seq_chk #(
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
    input wire seq_cfg_apply,
    input wire [RADIX-1:0] csr_port_en,
    input wire seq_grp_rd,
    input wire csr_grp_wr_pend,
    input wire adm_dec_valid,
    input wire adm_commit,
    input wire adm_close,
    input wire adm_hold_go,
    input wire seq_adm_valid,
    input wire seq_adm_retire,
    input wire [RADIX-1:0] seq_adm_fanout,
    input wire [$clog2(RADIX + 1)-1:0] seq_adm_cnt,
    input wire [RADIX-1:0] seq_col_hold_valid,
    input wire [RADIX-1:0] seq_col_hold_mc,
    input wire [RADIX * $clog2(RADIX)-1:0] seq_col_hold_in,
    input wire [RADIX * 3-1:0] seq_col_hold_class,
    input wire [RADIX-1:0] seq_deq_valid,
    input wire [RADIX-1:0] seq_deq_mc,
    input wire [RADIX * 3-1:0] seq_deq_class,
    input wire [RADIX * $clog2(RADIX)-1:0] seq_deq_out,
    input wire [RADIX * $clog2(RADIX + 1)-1:0] seq_deq_cnt,
    input wire [RADIX-1:0] seq_xb_valid,
    input wire [RADIX * $clog2(RADIX)-1:0] seq_xb_src,
    input wire [RADIX-1:0] port_en_q,
    input wire [RADIX-1:0] seq_row_en,
    input wire [RADIX-1:0] seq_reinit,
    input wire seq_flush_valid,
    input wire [$clog2(RADIX)-1:0] seq_flush_port,
    input wire seq_purge_valid,
    input wire [$clog2(RADIX)-1:0] seq_purge_src,
    input wire [RADIX-1:0] seq_flush_done,
    input wire [RADIX-1:0] egr_flush_busy,
    input wire seq_walk_valid,
    input wire [RADIX-1:0] xpt_row_acc_valid,
    input wire [RADIX-1:0] xpt_row_acc_mc,
    input wire [RADIX * 3-1:0] xpt_row_acc_class,
    input wire [RADIX * $clog2(RADIX)-1:0] xpt_row_acc_out,
    input wire [RADIX * $clog2(RADIX + 1)-1:0] xpt_row_acc_cnt,
    input wire [RADIX-1:0] xpt_col_acc_valid,
    input wire [RADIX * $clog2(RADIX)-1:0] xpt_col_acc_in
);

  `include "sxb_consts.vh"
  `include "sxb_defs.vh"

  localparam int AFTER_SNAP = (SNAP_PHASE + 1) % CELL_BEATS;

  // Phase
  logic started_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) started_q <= 1'b0;
    else started_q <= 1'b1;
  end

  a_phase_first :
  assert property (@(posedge clk) disable iff (!rst_n) !started_q |-> seq_phase == 0);

  a_phase_step :
  assert property (@(posedge clk) disable iff (!rst_n) started_q |=> seq_phase == (($past(
      seq_phase
  ) + 1) % CELL_BEATS));

  a_apply_phase :
  assert property (@(posedge clk) disable iff (!rst_n) seq_cfg_apply |-> seq_phase == SNAP_PHASE);

  a_apply_every_cell :
  assert property (@(posedge clk) disable iff (!rst_n) seq_phase == SNAP_PHASE |-> seq_cfg_apply);

  // Group table write slot
  a_grp_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n) seq_cfg_apply && $past(
      csr_grp_wr_pend
  ) |-> !seq_grp_rd);

  a_grp_write_bound :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      csr_grp_wr_pend
  ) |-> ##[1:CELL_BEATS+1] !csr_grp_wr_pend);

  // Admission
  a_adm_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      adm_dec_valid |-> (seq_phase != SNAP_PHASE) && (seq_phase != AFTER_SNAP));

  a_adm_one_outcome :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {adm_commit, adm_close && !adm_commit, adm_hold_go}
  ));

  a_adm_outcome_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      (adm_close || adm_hold_go) |-> adm_dec_valid);

  a_adm_fanout_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) seq_adm_valid |-> (seq_adm_fanout & ~$past(
      csr_port_en, 2
  )) == '0);

  a_adm_retire_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_adm_valid && seq_adm_retire |-> seq_adm_fanout == '0 && seq_adm_cnt == 0);

  a_adm_cnt :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_adm_valid && !seq_adm_retire |-> seq_adm_fanout != '0 &&
      seq_adm_cnt == $countones(
      seq_adm_fanout
  ));

  // Multicast holds of at most one owner
  function automatic bit mc_holds_one_owner(
      input logic [RADIX-1:0] valid, input logic [RADIX-1:0] mc,
      input logic [RADIX*PORT_W-1:0] hold_in, input logic [RADIX*CLASS_W-1:0] hold_class);
    bit seen = 1'b0;
    logic [PORT_W-1:0] first_in;
    logic first_lane;
    for (int o = 0; o < RADIX; o++) begin
      if (valid[o] && mc[o]) begin
        if (!seen) begin
          seen = 1'b1;
          first_in = hold_in[o*PORT_W+:PORT_W];
          first_lane = hold_class[o*CLASS_W];
        end else if (first_in != hold_in[o*PORT_W+:PORT_W] || first_lane != hold_class[o*CLASS_W]) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  a_mc_hold_owner :
  assert property (@(posedge clk) disable iff (!rst_n) mc_holds_one_owner(
      seq_col_hold_valid, seq_col_hold_mc, seq_col_hold_in, seq_col_hold_class
  ));

  // Matching register
  a_match_stable :
  assert property (@(posedge clk) disable iff (!rst_n) started_q && seq_phase != 1 |-> $stable(
      {seq_deq_valid, seq_deq_mc, seq_deq_class, seq_deq_out, seq_deq_cnt, seq_xb_valid, seq_xb_src}
  ));

  // Unicast commands name distinct outputs, and every command agrees with the selects
  function automatic bit match_consistent(
      input logic [RADIX-1:0] deq_valid, input logic [RADIX-1:0] deq_mc,
      input logic [RADIX*PORT_W-1:0] deq_out, input logic [RADIX*PORT_CNT_W-1:0] deq_cnt,
      input logic [RADIX-1:0] xb_valid, input logic [RADIX*PORT_W-1:0] xb_src);
    int uses  [RADIX];
    int fanout[RADIX];
    for (int p = 0; p < RADIX; p++) begin
      uses[p]   = 0;
      fanout[p] = 0;
    end
    for (int o = 0; o < RADIX; o++) begin
      if (xb_valid[o]) fanout[xb_src[o*PORT_W+:PORT_W]]++;
    end
    for (int i = 0; i < RADIX; i++) begin
      if (deq_valid[i] && !deq_mc[i]) begin
        int o = deq_out[i*PORT_W+:PORT_W];
        uses[o]++;
        if (uses[o] > 1) return 1'b0;
        if (!xb_valid[o] || xb_src[o*PORT_W+:PORT_W] != i) return 1'b0;
        if (fanout[i] != 1) return 1'b0;
      end else if (deq_valid[i]) begin
        if (fanout[i] != deq_cnt[i*PORT_CNT_W+:PORT_CNT_W] || fanout[i] == 0) return 1'b0;
      end else if (fanout[i] != 0) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  a_match_consistent :
  assert property (@(posedge clk) disable iff (!rst_n) match_consistent(
      seq_deq_valid, seq_deq_mc, seq_deq_out, seq_deq_cnt, seq_xb_valid, seq_xb_src
  ));

  // The matching register presents exactly the accepts reported in the round
  // before it: every input and output once, with its port, class and count
  logic [RADIX-1:0] round_row_q;
  logic [RADIX-1:0] round_mc_q;
  logic [RADIX*CLASS_W-1:0] round_class_q;
  logic [RADIX*PORT_W-1:0] round_out_q;
  int round_cnt_q[RADIX];
  logic [RADIX-1:0] round_col_q;
  logic [RADIX*PORT_W-1:0] round_src_q;
  logic [RADIX-1:0] expect_row_q;
  logic [RADIX-1:0] expect_mc_q;
  logic [RADIX*CLASS_W-1:0] expect_class_q;
  logic [RADIX*PORT_W-1:0] expect_out_q;
  int expect_cnt_q[RADIX];
  logic [RADIX-1:0] expect_col_q;
  logic [RADIX*PORT_W-1:0] expect_src_q;
  logic [RADIX-1:0] round_twice_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      round_row_q   <= '0;
      round_col_q   <= '0;
      round_twice_q <= '0;
      expect_row_q  <= '0;
      expect_col_q  <= '0;
      for (int p = 0; p < RADIX; p++) begin
        round_cnt_q[p]  <= 0;
        expect_cnt_q[p] <= 0;
      end
    end else begin
      for (int p = 0; p < RADIX; p++) begin
        logic row_valid;
        logic [CLASS_W-1:0] row_class;
        logic [PORT_W-1:0] row_out;
        int row_cnt;
        logic col_valid;
        logic [PORT_W-1:0] col_src;
        logic twice;
        // Only a multicast lane reports again in one round
        twice = (round_col_q[p] && xpt_col_acc_valid[p]) ||
            (round_row_q[p] && xpt_row_acc_valid[p] && !(round_mc_q[p] && xpt_row_acc_mc[p]));
        row_valid = round_row_q[p] || xpt_row_acc_valid[p];
        row_class = xpt_row_acc_valid[p] ? xpt_row_acc_class[p*CLASS_W+:CLASS_W] :
            round_class_q[p*CLASS_W+:CLASS_W];
        row_out = (xpt_row_acc_valid[p] && !xpt_row_acc_mc[p]) ?
            xpt_row_acc_out[p*PORT_W+:PORT_W] : round_out_q[p*PORT_W+:PORT_W];
        row_cnt = round_cnt_q[p] +
            (xpt_row_acc_valid[p] ? int'(xpt_row_acc_cnt[p*PORT_CNT_W+:PORT_CNT_W]) : 0);
        col_valid = round_col_q[p] || xpt_col_acc_valid[p];
        col_src = xpt_col_acc_valid[p] ? xpt_col_acc_in[p*PORT_W+:PORT_W] :
            round_src_q[p*PORT_W+:PORT_W];
        if (seq_phase == 0) begin
          expect_row_q[p] <= row_valid;
          expect_mc_q[p] <= xpt_row_acc_valid[p] ? xpt_row_acc_mc[p] : round_mc_q[p];
          expect_class_q[p*CLASS_W+:CLASS_W] <= row_class;
          expect_out_q[p*PORT_W+:PORT_W] <= row_out;
          expect_cnt_q[p] <= row_cnt;
          expect_col_q[p] <= col_valid;
          expect_src_q[p*PORT_W+:PORT_W] <= col_src;
          round_row_q[p] <= 1'b0;
          round_col_q[p] <= 1'b0;
          round_cnt_q[p] <= 0;
          round_twice_q[p] <= twice;
        end else begin
          round_row_q[p] <= row_valid;
          if (xpt_row_acc_valid[p]) round_mc_q[p] <= xpt_row_acc_mc[p];
          round_class_q[p*CLASS_W+:CLASS_W] <= row_class;
          round_out_q[p*PORT_W+:PORT_W] <= row_out;
          round_cnt_q[p] <= row_cnt;
          round_col_q[p] <= col_valid;
          round_src_q[p*PORT_W+:PORT_W] <= col_src;
          round_twice_q[p] <= round_twice_q[p] || twice;
        end
      end
    end
  end

  function automatic bit match_expected(
      input logic [RADIX-1:0] deq_valid, input logic [RADIX-1:0] deq_mc,
      input logic [RADIX*CLASS_W-1:0] deq_class, input logic [RADIX*PORT_W-1:0] deq_out,
      input logic [RADIX*PORT_CNT_W-1:0] deq_cnt, input logic [RADIX-1:0] xb_valid,
      input logic [RADIX*PORT_W-1:0] xb_src);
    if (deq_valid != expect_row_q || xb_valid != expect_col_q) return 1'b0;
    for (int p = 0; p < RADIX; p++) begin
      if (deq_valid[p]) begin
        if (deq_mc[p] != expect_mc_q[p]) return 1'b0;
        if (deq_class[p*CLASS_W+:CLASS_W] != expect_class_q[p*CLASS_W+:CLASS_W]) return 1'b0;
        if (!deq_mc[p] && deq_out[p*PORT_W+:PORT_W] != expect_out_q[p*PORT_W+:PORT_W]) return 1'b0;
        if (int'(deq_cnt[p*PORT_CNT_W+:PORT_CNT_W]) != expect_cnt_q[p]) return 1'b0;
      end
      if (xb_valid[p] && xb_src[p*PORT_W+:PORT_W] != expect_src_q[p*PORT_W+:PORT_W]) return 1'b0;
    end
    return 1'b1;
  endfunction

  a_match_from_reports :
  assert property (@(posedge clk) disable iff (!rst_n) started_q && seq_phase == 1 |-> match_expected(
      seq_deq_valid, seq_deq_mc, seq_deq_class, seq_deq_out, seq_deq_cnt, seq_xb_valid, seq_xb_src
  ));

  a_round_report_once :
  assert property (@(posedge clk) disable iff (!rst_n) round_twice_q == '0);

  // Flush passes
  //
  // The bound of FLUSH_DONE needs the partial packets held at every output,
  // so it is checked by sxb_seq_flush_chk at the top. sxb_egr_chk checks what
  // an idle egress means.
  // Last beat of a cell to its egress context update
  localparam int EGR_SETTLE = 3;

  // The drain alone covers the cell times in flight at every legal shape
  function automatic int drain_needed(input int beats, input int iterations);
    return 2 * beats - (2 * iterations - 1) + DEQ_LAT + XBAR_LAT - 1 + EGR_SETTLE;
  endfunction

  initial begin
    int beats;
    for (int shape = 0; shape < 3; shape++) begin
      beats = 4 << shape;
      for (int iterations = 1; iterations <= beats / 2; iterations++) begin
        if (2 * beats + DEQ_LAT + XBAR_LAT + 5 < drain_needed(beats, iterations))
          $error("flush drain too short at CELL_BEATS %0d, ITERATIONS %0d", beats, iterations);
      end
    end
  end

  int cycle_q;
  bit disable_open[RADIX];
  int last_row_match[RADIX];
  int last_col_match[RADIX];
  logic [RADIX-1:0] busy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q <= 0;
      busy_q  <= '0;
      for (int p = 0; p < RADIX; p++) begin
        disable_open[p]   <= 1'b0;
        last_row_match[p] <= -1000;
        last_col_match[p] <= -1000;
      end
    end else begin
      cycle_q <= cycle_q + 1;
      busy_q  <= egr_flush_busy;
      for (int p = 0; p < RADIX; p++) begin
        if (port_en_q[p] && !csr_port_en[p]) disable_open[p] <= 1'b1;
        else if (seq_flush_done[p]) disable_open[p] <= 1'b0;
        if (seq_deq_valid[p]) last_row_match[p] <= cycle_q;
        if (seq_xb_valid[p]) last_col_match[p] <= cycle_q;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < RADIX; p++) begin
        if (seq_flush_done[p]) begin
          a_flush_done_open :
          assert (disable_open[p])
          else $error("flush done of port %0d without a disable", p);
          a_flush_done_egress :
          assert (!busy_q[p])
          else $error("flush done of port %0d while its egress was busy", p);
        end
      end
      if (seq_purge_valid) begin
        a_flush_drained_row :
        assert (cycle_q - last_row_match[seq_purge_src] >= DEQ_LAT + XBAR_LAT - 1 + EGR_SETTLE)
        else
          $error(
              "input %0d flushed %0d cycles after its last matching",
              seq_purge_src,
              cycle_q - last_row_match[seq_purge_src]
          );
        a_flush_drained_col :
        assert (!seq_flush_valid ||
                cycle_q - last_col_match[seq_flush_port] >= DEQ_LAT + XBAR_LAT - 1 + EGR_SETTLE)
        else
          $error(
              "output %0d flushed %0d cycles after its last matching",
              seq_flush_port,
              cycle_q - last_col_match[seq_flush_port]
          );
      end
    end
  end

  // Purge wait of a pass. A purge strobe leaves work at every output until
  // its flag is low again. The pass waits for it at every output except a
  // disabled one whose own done is still to come, so until then the source's
  // row stays masked and its done is not set.
  logic [RADIX-1:0] own_open_q;
  logic [RADIX-1:0] purge_left_q [RADIX];
  logic [RADIX-1:0] own_open;
  logic [RADIX-1:0] still_purged;

  always_comb begin
    own_open = own_open_q & ~seq_flush_done;
    still_purged = '0;
    for (int o = 0; o < RADIX; o++) if (!own_open[o]) still_purged |= purge_left_q[o];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_open_q <= '0;
      for (int o = 0; o < RADIX; o++) purge_left_q[o] <= '0;
    end else begin
      own_open_q <= (own_open_q & ~seq_flush_done) | (port_en_q & ~csr_port_en);
      for (int o = 0; o < RADIX; o++) begin
        if (seq_purge_valid) purge_left_q[o][seq_purge_src] <= 1'b1;
        else if (!egr_flush_busy[o]) purge_left_q[o] <= '0;
      end
    end
  end

  a_done_after_purges :
  assert property (@(posedge clk) disable iff (!rst_n) (seq_flush_done & still_purged) == '0)
  else
    $error(
        "flush done %b while an output that the pass waits for still purges %b",
        $sampled(
            seq_flush_done
        ),
        $sampled(
            still_purged
        )
    );

  a_row_after_purges :
  assert property (@(posedge clk) disable iff (!rst_n) (seq_row_en & still_purged) == '0)
  else
    $error(
        "rows %b take part while an output that the pass waits for still purges them",
        $sampled(
            seq_row_en & still_purged
        )
    );

  a_flush_strobes :
  assert property (@(posedge clk) disable iff (!rst_n) seq_purge_valid |-> $onehot(
      seq_reinit
  ) && seq_reinit == (1 << seq_purge_src) && (!seq_flush_valid || seq_flush_port == seq_purge_src)
      && seq_phase == (SNAP_PHASE + 1) % CELL_BEATS);

  a_walk_before_strobes :
  assert property (@(posedge clk) disable iff (!rst_n) seq_walk_valid |-> !seq_purge_valid);

endmodule

module sxb_seq_col_chk #(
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
    input wire seq_rsv_phase,
    input wire egr_cred_valid,
    input wire [$clog2(EGR_CELLS + 1)-1:0] egr_cred_cnt,
    input wire [8:0] xpt_acc_len,
    input wire [8:0] adm_dec_len,
    input wire [$clog2(RADIX)-1:0] adm_dec_in,
    input wire adm_dec_lane,
    input wire adm_close,
    input wire adm_hold_go,
    input wire adm_own,
    input wire hold_mc_q,
    input wire [$clog2(RADIX)-1:0] hold_in_q,
    input wire [2:0] hold_class_q,
    input wire [$clog2(EGR_CELLS + 1)-1:0] room0_q,
    input wire [$clog2(EGR_CELLS + 1)-1:0] roomn_q,
    input wire acc_charge,
    input wire adm_reserve,
    input wire hold_return,
    input wire hold_drop,
    input wire rsv_take,
    input wire pend,
    input wire hold_valid_q,
    input wire hold_rsv_q,
    input wire hold_top_q,
    input wire [8:0] hold_len_q,
    input wire [$clog2(EGR_CELLS + 1)-1:0] credit_q,
    input wire [(($clog2(EGR_CELLS + 1) > 9) ? $clog2(EGR_CELLS + 1) : 9)+2:0] walk_ret_q,
    input wire [(($clog2(EGR_CELLS + 1) > 9) ? $clog2(EGR_CELLS + 1) : 9)+2:0] credit_calc
);

  `include "sxb_consts.vh"
  `include "sxb_defs.vh"

  // Cells reserved at this output, counted from the events alone
  int outstanding_q;
  int outstanding_next;
  int credit_signed;

  always_comb begin
    outstanding_next = outstanding_q;
    if (egr_cred_valid) outstanding_next -= egr_cred_cnt;
    if (acc_charge) outstanding_next += xpt_acc_len;
    if (adm_reserve) outstanding_next += adm_dec_len;
    if (rsv_take) outstanding_next += hold_len_q;
    if (hold_return) outstanding_next -= hold_len_q;
    outstanding_next -= int'(walk_ret_q);
    credit_signed = $signed(credit_calc);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) outstanding_q <= 0;
    else outstanding_q <= outstanding_next;
  end

  a_credit_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      credit_signed >= 0 && credit_signed <= EGR_CELLS);

  a_credit_balance :
  assert property (@(posedge clk) disable iff (!rst_n) int'(credit_q) == EGR_CELLS - outstanding_q);

  a_outstanding_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      outstanding_q >= 0 && outstanding_q <= EGR_CELLS);

  a_rsv_covered :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsv_take |-> seq_rsv_phase && hold_valid_q && !hold_rsv_q &&
      int'(credit_q) >= int'(hold_len_q) + (hold_top_q ? 0 : MAX_PKT_CELLS) +
      (pend ? MAX_PKT_CELLS : 0));

  a_events_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {hold_return, rsv_take}
  ) && !(adm_reserve && rsv_take));

  a_return_only_dropped :
  assert property (@(posedge clk) disable iff (!rst_n) hold_return |-> hold_drop && hold_rsv_q);

  // Registered rooms against the state of the same cycle
  int room0_expect;
  int roomn_expect;

  always_comb begin
    room0_expect = int'(credit_q) - ((hold_valid_q && !hold_rsv_q && hold_top_q) ? int'(hold_len_q) : 0);
    roomn_expect = int'(credit_q) - ((hold_valid_q && !hold_rsv_q) ? int'(hold_len_q) : 0) - MAX_PKT_CELLS;
    if (room0_expect < 0) room0_expect = 0;
    if (roomn_expect < 0) roomn_expect = 0;
  end

  a_room0_exact :
  assert property (@(posedge clk) disable iff (!rst_n) int'(room0_q) == room0_expect);

  a_roomn_exact :
  assert property (@(posedge clk) disable iff (!rst_n) int'(roomn_q) == roomn_expect);

  // Owner compare made a cycle early against the compare in the decision cycle
  a_owner_early :
  assert property (@(posedge clk) disable iff (!rst_n)
      (adm_close || adm_hold_go) |-> adm_own == (hold_valid_q && hold_mc_q &&
      hold_in_q == adm_dec_in && hold_class_q[0] == adm_dec_lane));

  a_rsv_only_open :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(hold_rsv_q) |-> $past(rsv_take));

endmodule

// Bound of FLUSH_DONE, at the top where the cells reaching every output are
// seen. We keep our own open flag of every packet at every output from the
// arrivals, as the egress treats them, to count the partial packets that a
// pass and a disabled output have to purge.
module sxb_seq_flush_chk #(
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
    input wire [RADIX-1:0] csr_port_en,
    input wire [RADIX-1:0] xb_eg_valid,
    input wire [RADIX-1:0] xb_eg_sop,
    input wire [RADIX*42-1:0] xb_eg_hdr,
    input wire seq_purge_valid,
    input wire [$clog2(RADIX)-1:0] seq_purge_src,
    input wire [RADIX-1:0] seq_flush_done,
    input wire [RADIX-1:0] egr_flush_busy
);

  `include "sxb_consts.vh"
  `include "sxb_defs.vh"

  localparam int CONTEXTS = 2 * NUM_CLASSES;

  function automatic int pass_cycles(input int largest);
    return 4 * CELL_BEATS + RADIX + 19 + 7 * largest;
  endfunction

  function automatic int egress_cycles(input int passes, input int packets);
    return 6 * CELL_BEATS + 2 * (RADIX + passes) + 4 * packets + 15;
  endfunction

  // Packets at each output by source, class and cast
  bit ctx_open [RADIX][RADIX][CONTEXTS];
  int ctx_len  [RADIX][RADIX][CONTEXTS];
  int ctx_cells[RADIX][RADIX][CONTEXTS];

  function automatic int open_of(input int out, input int src);
    int count = 0;
    for (int ctx = 0; ctx < CONTEXTS; ctx++) count += int'(ctx_open[out][src][ctx]);
    return count;
  endfunction

  function automatic int open_at(input int out);
    int count = 0;
    for (int src = 0; src < RADIX; src++) count += open_of(out, src);
    return count;
  endfunction

  // A disable from its apply to its done: passes ended, the largest M among
  // them, and the partial packets of the port's own output. We cannot see
  // when that output starts its purge, so we count every packet open there at
  // the disable and every packet that opens there later, which is never
  // fewer than the ones it purges.
  int cycle_q;
  bit watch[RADIX];
  int apply_cycle[RADIX];
  int passes[RADIX];
  int largest[RADIX];
  int own_packets[RADIX];
  logic [RADIX-1:0] port_en_q;
  logic [RADIX-1:0] own_open_q;
  bit pass_running;
  int pass_largest;
  int dones;
  int closest;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q = 0;
      port_en_q = '1;
      own_open_q = '0;
      pass_running = 1'b0;
      dones = 0;
      closest = 0;
      for (int out = 0; out < RADIX; out++) begin
        watch[out] = 1'b0;
        for (int src = 0; src < RADIX; src++)
        for (int ctx = 0; ctx < CONTEXTS; ctx++) ctx_open[out][src][ctx] = 1'b0;
      end
    end else begin
      logic [RADIX-1:0] own_open;
      own_open = own_open_q & ~seq_flush_done;

      // Arrivals, by the rules for cells that fit no packet
      for (int out = 0; out < RADIX; out++) begin
        if (xb_eg_valid[out] && xb_eg_sop[out]) begin
          logic [HDR_W-1:0] header;
          int src;
          int cls;
          int ctx;
          int len;
          header = xb_eg_hdr[out*HDR_W+:HDR_W];
          src = int'(header[HDR_SRC_LSB+:PORT_W]);
          cls = int'(header[HDR_CLASS_LSB+:CLASS_W]);
          ctx = int'(header[HDR_MC_BIT]) * NUM_CLASSES + cls;
          len = int'(header[HDR_LEN_LSB+:LEN_W]);
          if (cls < NUM_CLASSES && header[HDR_FIRST_BIT]) begin
            if (len != 0 && len <= MAX_PKT_CELLS) begin
              ctx_len[out][src][ctx]   = len;
              ctx_cells[out][src][ctx] = 1;
              ctx_open[out][src][ctx]  = (len > 1);
              if (watch[out] && len > 1) own_packets[out]++;
            end
          end else if (cls < NUM_CLASSES && ctx_open[out][src][ctx]) begin
            ctx_cells[out][src][ctx]++;
            ctx_open[out][src][ctx] = (ctx_cells[out][src][ctx] < ctx_len[out][src][ctx]);
          end
        end
      end

      // Purge strobes: M over the outputs that the pass waits for, then every
      // output drops the source's packets
      if (seq_purge_valid) begin
        pass_running = 1'b1;
        pass_largest = 0;
        for (int out = 0; out < RADIX; out++) begin
          if (!own_open[out] && open_of(out, int'(seq_purge_src)) > pass_largest)
            pass_largest = open_of(out, int'(seq_purge_src));
          for (int ctx = 0; ctx < CONTEXTS; ctx++) ctx_open[out][seq_purge_src][ctx] = 1'b0;
        end
      end

      for (int p = 0; p < RADIX; p++) begin
        if (port_en_q[p] && !csr_port_en[p]) begin
          watch[p] = 1'b1;
          apply_cycle[p] = cycle_q - 1;
          passes[p] = 0;
          largest[p] = 0;
          own_packets[p] = open_at(p);
        end
      end

      for (int p = 0; p < RADIX; p++) begin
        if (seq_flush_done[p] && watch[p]) begin
          int limit;
          limit = 7 + passes[p] * pass_cycles(largest[p]);
          if (egress_cycles(passes[p], own_packets[p]) > limit)
            limit = egress_cycles(passes[p], own_packets[p]);
          a_flush_done_bound :
          assert (cycle_q - apply_cycle[p] <= limit)
          else
            $error(
                "flush done of port %0d %0d cycles after its apply, over the bound of %0d (k %0d, M %0d, N %0d)",
                p,
                cycle_q - apply_cycle[p],
                limit,
                passes[p],
                largest[p],
                own_packets[p]
            );
          if (dones == 0 || limit - (cycle_q - apply_cycle[p]) < closest)
            closest = limit - (cycle_q - apply_cycle[p]);
          dones++;
          watch[p] = 1'b0;

          // The output's own purge is over, and it has taken nothing since
          for (int src = 0; src < RADIX; src++)
          for (int ctx = 0; ctx < CONTEXTS; ctx++) ctx_open[p][src][ctx] = 1'b0;
        end
      end

      // A pass is over in the first cycle after its strobes in which every
      // output it waits for is idle
      if (pass_running && !seq_purge_valid && (egr_flush_busy & ~own_open) == '0) begin
        pass_running = 1'b0;
        for (int p = 0; p < RADIX; p++) begin
          if (watch[p]) begin
            passes[p]++;
            if (pass_largest > largest[p]) largest[p] = pass_largest;
          end
        end
      end

      own_open_q = own_open | (port_en_q & ~csr_port_en);
      port_en_q  = csr_port_en;
      cycle_q++;
    end
  end

  final begin
    if (dones != 0)
      $display(
          "sxb_seq_flush_chk: %0d flush dones checked, the least margin to the bound %0d cycles",
          dones,
          closest
      );
  end

endmodule

bind sxb_seq sxb_seq_chk #(
    .RADIX(RADIX),
    .DATA_W(DATA_W),
    .CELL_BEATS(CELL_BEATS),
    .NUM_CLASSES(NUM_CLASSES),
    .ITERATIONS(ITERATIONS),
    .ING_CELLS(ING_CELLS),
    .EGR_CELLS(EGR_CELLS),
    .MAX_PKT_BYTES(MAX_PKT_BYTES)
) u_seq_chk (.*);

bind sxb_seq_col sxb_seq_col_chk #(
    .RADIX(RADIX),
    .DATA_W(DATA_W),
    .CELL_BEATS(CELL_BEATS),
    .NUM_CLASSES(NUM_CLASSES),
    .ITERATIONS(ITERATIONS),
    .ING_CELLS(ING_CELLS),
    .EGR_CELLS(EGR_CELLS),
    .MAX_PKT_BYTES(MAX_PKT_BYTES)
) u_seq_col_chk (.*);

bind sxb_top sxb_seq_flush_chk #(
    .RADIX(RADIX),
    .DATA_W(DATA_W),
    .CELL_BEATS(CELL_BEATS),
    .NUM_CLASSES(NUM_CLASSES),
    .ITERATIONS(ITERATIONS),
    .ING_CELLS(ING_CELLS),
    .EGR_CELLS(EGR_CELLS),
    .MAX_PKT_BYTES(MAX_PKT_BYTES)
) u_seq_flush_chk (.*);
