// Cover points of the verification plan, bound into the design and the matcher

module sxb_cover_ing (
    input wire clk,
    input wire rst_n,
    input wire s_tvalid,
    input wire s_tready,
    input wire s_tlast,
    input wire ing_drop,
    input wire [3:0] ing_drop_rsn
);

  `include "sxb_consts.vh"

  // Beat parity of the packet on the port and of the last one finished
  reg beat_odd_q;
  reg last_odd_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_odd_q <= 1'b0;
      last_odd_q <= 1'b0;
    end else if (s_tvalid && s_tready) begin
      beat_odd_q <= s_tlast ? 1'b0 : !beat_odd_q;
      if (s_tlast) last_odd_q <= !beat_odd_q;
    end
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Drop counters
  c_drop_runt :
  cover property (ing_drop && ing_drop_rsn == DROP_RUNT);
  c_drop_giant :
  cover property (ing_drop && ing_drop_rsn == DROP_GIANT);
  c_drop_keep :
  cover property (ing_drop && ing_drop_rsn == DROP_KEEP);
  c_drop_dest :
  cover property (ing_drop && ing_drop_rsn == DROP_DEST);
  c_drop_class :
  cover property (ing_drop && ing_drop_rsn == DROP_CLASS);
  c_drop_thresh :
  cover property (ing_drop && ing_drop_rsn == DROP_THRESH);
  c_drop_nobuf :
  cover property (ing_drop && ing_drop_rsn == DROP_NOBUF);
  c_drop_disabled :
  cover property (ing_drop && ing_drop_rsn == DROP_DISABLED);

  // A beat refused right after a packet of an odd beat count
  c_tready_low_odd :
  cover property (s_tvalid && !s_tready && last_odd_q);

endmodule

module sxb_cover_seq #(
    parameter RADIX = 64
) (
    input wire clk,
    input wire rst_n,
    input wire [RADIX-1:0] seq_col_hold_valid,
    input wire [RADIX-1:0] seq_col_hold_rsv,
    input wire seq_adm_valid,
    input wire seq_adm_retire,
    input wire seq_adm_hold
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Holds and admissions
  c_hold_reserved :
  cover property (|(seq_col_hold_valid & seq_col_hold_rsv));
  c_mc_admission :
  cover property (seq_adm_valid && !seq_adm_retire);
  c_mc_retired :
  cover property (seq_adm_valid && seq_adm_retire);
  c_adm_hold :
  cover property (seq_adm_hold);

endmodule

// The matcher counts, per iteration, the rounds whose matching is maximal
// after it. A round counted at k but not at k-1 needed exactly k iterations.
module sxb_cover_matcher #(
    parameter K = 4
) (
    input wire clk,
    input wire rst_n,
    input int  maximal_count[1:K]
);

  int last_count[1:K];
  reg [K:0] bumped;

  always @(posedge clk) begin
    for (int k = 1; k <= K; k++) last_count[k] <= maximal_count[k];
  end

  always @* begin
    bumped[0] = 1'b0;
    for (int k = 1; k <= K; k++) bumped[k] = maximal_count[k] > last_count[k];
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Maximal after exactly k iterations
  c_maximal_after_1 :
  cover property (bumped[1]);
  if (K >= 2) begin : g_after_2
    c_maximal_after_2 :
    cover property (bumped[2] && !bumped[1]);
  end
  if (K >= 3) begin : g_after_3
    c_maximal_after_3 :
    cover property (bumped[3] && !bumped[2]);
  end
  if (K >= 4) begin : g_after_4
    c_maximal_after_4 :
    cover property (bumped[4] && !bumped[3]);
  end

endmodule

bind sxb_ing sxb_cover_ing u_cover (
    .clk(clk),
    .rst_n(rst_n),
    .s_tvalid(s_tvalid),
    .s_tready(s_tready),
    .s_tlast(s_tlast),
    .ing_drop(ing_drop),
    .ing_drop_rsn(ing_drop_rsn)
);

bind sxb_seq sxb_cover_seq #(
    .RADIX(RADIX)
) u_cover (
    .clk(clk),
    .rst_n(rst_n),
    .seq_col_hold_valid(seq_col_hold_valid),
    .seq_col_hold_rsv(seq_col_hold_rsv),
    .seq_adm_valid(seq_adm_valid),
    .seq_adm_retire(seq_adm_retire),
    .seq_adm_hold(seq_adm_hold)
);

bind sxb_ref_matcher sxb_cover_matcher #(
    .K(K)
) u_cover (
    .clk(clk),
    .rst_n(rst_n),
    .maximal_count(maximal_count)
);
