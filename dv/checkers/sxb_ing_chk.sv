// Bound checker of sxb_ing
module sxb_ing_chk #(
    parameter WQ_CNT_W = 3,
    parameter WQ_DEPTH = 4
) (
    input wire clk,
    input wire rst_n,
    input wire s_tready,
    input wire voq_free_valid,
    input wire [15:0] voq_free_cell,
    input wire [15:0] offer_cell,
    input wire voq_wr_ready,
    input wire ing_alloc,
    input wire ing_wr_valid,
    input wire ing_hdr_we,
    input wire ing_commit,
    input wire ing_abort,
    input wire ing_abort_keep,
    input wire seq_reinit,
    input wire ing_drop,
    input wire [3:0] ing_drop_rsn,
    input wire beat_valid,
    input wire [WQ_CNT_W-1:0] wq_count
);

  `include "sxb_consts.vh"

  // Ready is low through reset, checked on every edge
  a_ready_reset :
  assert property (@(posedge clk) !rst_n |-> !s_tready)
  else $error("tready high in reset");

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n); a_write_slot :
  assert property (ing_wr_valid |-> $past(voq_wr_ready))
  else $error("word presented without a write slot");
  a_hdr_with_word :
  assert property (ing_hdr_we |-> ing_wr_valid)
  else $error("header written without its word");
  a_alloc_free :
  assert property (ing_alloc |-> voq_free_valid)
  else $error("allocation with no free cell");
  a_end_once :
  assert property ($onehot0({ing_commit, ing_abort}))
  else $error("commit and abort together");
  a_commit_drop :
  assert property (!(ing_commit && ing_drop))
  else $error("packet committed and dropped");
  a_abort_drop :
  assert property (ing_abort && !ing_abort_keep |-> ing_drop)
  else $error("abort without a drop");
  a_keep_reinit :
  assert property (ing_abort_keep |-> ing_abort && $past(seq_reinit) && !ing_drop)
  else $error("abort keeping its chain outside a reinitialization");
  a_alloc_drop :
  assert property (!(ing_alloc && ing_drop))
  else $error("cell allocated for a dropped beat");
  a_drop_reason :
  assert property (ing_drop |-> ing_drop_rsn >= DROP_RUNT && ing_drop_rsn <= DROP_DISABLED)
  else $error("drop reason %0d", ing_drop_rsn);
  a_idle_drop :
  assert property (ing_drop && !$past(beat_valid) |-> ing_drop_rsn == DROP_DISABLED)
  else $error("packet dropped between beats for reason %0d", ing_drop_rsn);
  a_alloc_cell :
  assert property (ing_alloc |-> voq_free_cell == $past(offer_cell))
  else $error("buffer gives cell %0d, the ingress chose %0d", voq_free_cell, $past(offer_cell));
  a_alloc_run :
  assert property (ing_alloc && $past(ing_alloc) |-> !$past(ing_alloc, 2))
  else $error("three allocations in a row");
  a_reinit_quiet :
  assert property ($past(seq_reinit) |-> !ing_alloc && !ing_commit)
  else $error("a decision of the reinitialization cycle reached the buffer");
  a_queue_depth :
  assert property (wq_count <= WQ_DEPTH)
  else $error("word queue past its depth");

endmodule

bind sxb_ing sxb_ing_chk #(
    .WQ_CNT_W(WQ_CNT_W),
    .WQ_DEPTH(WQ_DEPTH)
) u_ing_chk (
    .clk(clk),
    .rst_n(rst_n),
    .s_tready(s_tready),
    .voq_free_valid(voq_free_valid),
    .voq_free_cell(16'(voq_free_cell)),
    .offer_cell(16'(offer_cell)),
    .voq_wr_ready(voq_wr_ready),
    .ing_alloc(ing_alloc),
    .ing_wr_valid(ing_wr_valid),
    .ing_hdr_we(ing_hdr_we),
    .ing_commit(ing_commit),
    .ing_abort(ing_abort),
    .ing_abort_keep(ing_abort_keep),
    .seq_reinit(seq_reinit),
    .ing_drop(ing_drop),
    .ing_drop_rsn(ing_drop_rsn),
    .beat_valid(beat_valid_q),
    .wq_count(wq_count_q)
);
