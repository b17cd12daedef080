// Multicast admission engine of the sequencer.
// A lane is picked round-robin, its group is read from the table in the next
// cycle, the members come back and are masked with the enables, and the
// admission is decided in the cycle after that against the live credit and
// hold state of every output. The decision is broadcast one cycle later.
module sxb_seq_adm #(
    parameter RADIX = 64,
    parameter DATA_W = 128,
    parameter CELL_BEATS = 8,
    parameter ITERATIONS = 4,
    parameter ING_CELLS = 128,
    parameter EGR_CELLS = 256,
    parameter MAX_PKT_BYTES = 9216
) (
    input wire clk,
    input wire rst_n,
    input wire seq_pick_ok,
    input wire seq_pick_block,
    input wire [RADIX-1:0] seq_port_en,
    input wire [2 * RADIX-1:0] seq_lane_block,
    input wire flush_act,
    input wire [$clog2(RADIX)-1:0] flush_port,

    // Buffer requests
    input wire [2 * RADIX-1:0] voq_adm_req,
    input wire [2 * RADIX * (3)-1:0] voq_adm_class,
    input wire [2 * RADIX * (8)-1:0] voq_adm_group,
    input wire [2 * RADIX * (9)-1:0] voq_adm_len,
    input wire [2 * RADIX-1:0] xpt_row_adm_free,

    // Group table
    output wire seq_grp_rd,
    output wire [7:0] seq_grp_idx,
    input wire [RADIX-1:0] csr_grp_members,

    // Decision against the output slices
    output wire adm_dec_valid,
    output wire [$clog2(RADIX)-1:0] adm_pre_in,
    output wire adm_pre_lane,
    output wire [$clog2(RADIX)-1:0] adm_dec_in,
    output wire adm_dec_lane,
    output wire [8:0] adm_dec_len,
    output wire [RADIX-1:0] adm_dec_member,
    input wire [RADIX-1:0] adm_fit,
    input wire [RADIX-1:0] adm_hold_new,
    output wire adm_commit,
    output wire adm_close,
    output wire adm_hold_go,

    // Broadcast
    output wire seq_adm_valid,
    output wire [$clog2(RADIX)-1:0] seq_adm_in,
    output wire seq_adm_lane,
    output wire [2:0] seq_adm_class,
    output wire [8:0] seq_adm_len,
    output wire [RADIX-1:0] seq_adm_fanout,
    output wire [$clog2(RADIX + 1)-1:0] seq_adm_cnt,
    output wire seq_adm_retire,
    output wire seq_adm_hold
);

  `include "sxb_consts.vh"
  `include "sxb_defs.vh"

  localparam LANES = 2 * RADIX;
  localparam LANE_W = PORT_W + 1;

  // A lane stays out of the pick for table read, member return, decision,
  // broadcast and one more cycle, so that its request has dropped before it
  // can be picked again.
  localparam FLIGHT = 5;

  integer stage;
  genvar node;

  // Lanes in flight
  reg [FLIGHT-1:0] flight_valid_q;
  reg [LANE_W-1:0] flight_lane_q  [0:FLIGHT-1];
  reg [ LANES-1:0] flight_mask;

  always @(*) begin
    flight_mask = {LANES{1'b0}};
    for (stage = 0; stage < FLIGHT; stage = stage + 1)
    flight_mask = flight_mask | ({{(LANES - 1) {1'b0}}, flight_valid_q[stage]} << flight_lane_q[stage]);
  end

  // Round-robin pick
  reg [LANES-1:0] above_q;
  wire [LANES-1:0] pick_req = voq_adm_req & xpt_row_adm_free & ~flight_mask & ~seq_lane_block & {LANES{seq_pick_ok}};
  wire pick_any;
  wire [LANES-1:0] pick_grant;
  wire [LANES-1:0] pick_above;

  // A blocked pick is dropped after the search, so that the block, which
  // comes late, only gates the enables
  wire pick_take = pick_any && !seq_pick_block;

  sxb_seq_pick #(
      .WIDTH(LANES)
  ) u_pick (
      .req(pick_req),
      .above(above_q),
      .any(pick_any),
      .grant(pick_grant),
      .above_next(pick_above)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) above_q <= {LANES{1'b0}};
    else if (pick_take) above_q <= pick_above;
  end

  // Lane number of the one-hot pick, one OR per bit
  function [LANES-1:0] lane_bit_pattern;
    input integer bit_index;
    integer lane_index;
    begin
      for (lane_index = 0; lane_index < LANES; lane_index = lane_index + 1)
      lane_bit_pattern[lane_index] = ((lane_index >> bit_index) & 1) == 1;
    end
  endfunction

  wire [LANE_W-1:0] pick_lane;

  generate
    for (node = 0; node < LANE_W; node = node + 1) begin : g_pick_lane
      localparam [LANES-1:0] PATTERN = lane_bit_pattern(node);
      assign pick_lane[node] = |(pick_grant & PATTERN);
    end
  endgenerate

  // Request of the picked lane, an AND-OR over the one-hot pick
  reg [CLASS_W-1:0] pick_class;
  reg [GROUP_W-1:0] pick_group;
  reg [LEN_W-1:0] pick_len;
  integer lane;

  always @(*) begin
    pick_class = {CLASS_W{1'b0}};
    pick_group = {GROUP_W{1'b0}};
    pick_len   = {LEN_W{1'b0}};
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      pick_class = pick_class | (voq_adm_class[lane*CLASS_W+:CLASS_W] & {CLASS_W{pick_grant[lane]}});
      pick_group = pick_group | (voq_adm_group[lane*GROUP_W+:GROUP_W] & {GROUP_W{pick_grant[lane]}});
      pick_len = pick_len | (voq_adm_len[lane*LEN_W+:LEN_W] & {LEN_W{pick_grant[lane]}});
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_valid_q <= {FLIGHT{1'b0}};
      for (stage = 0; stage < FLIGHT; stage = stage + 1) flight_lane_q[stage] <= {LANE_W{1'b0}};
    end else begin
      flight_valid_q   <= {flight_valid_q[FLIGHT-2:0], pick_take};
      flight_lane_q[0] <= pick_lane;
      for (stage = 1; stage < FLIGHT; stage = stage + 1)
      flight_lane_q[stage] <= flight_lane_q[stage-1];
    end
  end

  // Table read
  reg [CLASS_W-1:0] read_class_q;
  reg [GROUP_W-1:0] read_group_q;
  reg [  LEN_W-1:0] read_len_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_class_q <= {CLASS_W{1'b0}};
      read_group_q <= {GROUP_W{1'b0}};
      read_len_q   <= {LEN_W{1'b0}};
    end else if (pick_take) begin
      read_class_q <= pick_class;
      read_group_q <= pick_group;
      read_len_q   <= pick_len;
    end
  end

  assign seq_grp_rd  = flight_valid_q[0];
  assign seq_grp_idx = read_group_q;

  // Member return
  reg [CLASS_W-1:0] member_class_q;
  reg [  LEN_W-1:0] member_len_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      member_class_q <= {CLASS_W{1'b0}};
      member_len_q   <= {LEN_W{1'b0}};
    end else if (flight_valid_q[0]) begin
      member_class_q <= read_class_q;
      member_len_q   <= read_len_q;
    end
  end

  wire [RADIX-1:0] member_live = csr_grp_members & seq_port_en;

  // Decision
  reg [CLASS_W-1:0] dec_class_q;
  reg [LEN_W-1:0] dec_len_q;
  reg [RADIX-1:0] dec_member_q;
  reg dec_retire_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_class_q  <= {CLASS_W{1'b0}};
      dec_len_q    <= {LEN_W{1'b0}};
      dec_member_q <= {RADIX{1'b0}};
      dec_retire_q <= 1'b0;
    end else if (flight_valid_q[1]) begin
      dec_class_q  <= member_class_q;
      dec_len_q    <= member_len_q;
      dec_member_q <= member_live;
      dec_retire_q <= ~|member_live;
    end
  end

  wire [LANE_W-1:0] dec_lane = flight_lane_q[2];
  wire [LANE_W-1:0] next_lane = flight_lane_q[1];
  wire all_fit = &(adm_fit | ~dec_member_q);

  assign adm_dec_valid = flight_valid_q[2];
  assign adm_dec_in = dec_lane[LANE_W-1:1];
  assign adm_dec_lane = dec_lane[0];
  assign adm_dec_len = dec_len_q;
  assign adm_dec_member = dec_member_q;
  assign adm_pre_in = next_lane[LANE_W-1:1];
  assign adm_pre_lane = next_lane[0];

  // Holds belong to at most one admission at a time
  reg owner_valid_q;
  reg [LANE_W-1:0] owner_lane_q;
  reg owner_pre_q;
  wire dec_owner = owner_pre_q && owner_valid_q;

  // The owner is compared with the next lane a cycle ahead, as in the slices
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) owner_pre_q <= 1'b0;
    else owner_pre_q <= owner_valid_q && (owner_lane_q == next_lane);
  end

  assign adm_commit  = adm_dec_valid && !dec_retire_q && all_fit;
  assign adm_close   = adm_dec_valid && (dec_retire_q || all_fit);
  // The owner may add holds at members that stopped fitting since its last try
  assign adm_hold_go = adm_dec_valid && !dec_retire_q && !all_fit && (!owner_valid_q || dec_owner);
  wire adm_hold_set = adm_hold_go && |adm_hold_new;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owner_valid_q <= 1'b0;
      owner_lane_q  <= {LANE_W{1'b0}};
    end else if ((adm_close && dec_owner) || (flush_act && (owner_lane_q[LANE_W-1:1] == flush_port))) begin
      owner_valid_q <= 1'b0;
    end else if (adm_hold_set) begin
      owner_valid_q <= 1'b1;
      owner_lane_q  <= dec_lane;
    end
  end

  // Fanout count, a balanced adder tree with the leaves from RADIX-1 up
  wire [PORT_CNT_W-1:0] count_tree[0:2*RADIX-2];

  generate
    for (node = 0; node < RADIX; node = node + 1) begin : g_count_leaf
      assign count_tree[RADIX-1+node] = {{(PORT_CNT_W - 1) {1'b0}}, dec_member_q[node]};
    end
    for (node = 0; node < RADIX - 1; node = node + 1) begin : g_count_node
      assign count_tree[node] = count_tree[2*node+1] + count_tree[2*node+2];
    end
  endgenerate

  // Broadcast
  reg bcast_valid_q;
  reg [LANE_W-1:0] bcast_lane_q;
  reg [CLASS_W-1:0] bcast_class_q;
  reg [LEN_W-1:0] bcast_len_q;
  reg [RADIX-1:0] bcast_fanout_q;
  reg [PORT_CNT_W-1:0] bcast_cnt_q;
  reg bcast_retire_q;
  reg bcast_hold_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bcast_valid_q  <= 1'b0;
      bcast_lane_q   <= {LANE_W{1'b0}};
      bcast_class_q  <= {CLASS_W{1'b0}};
      bcast_len_q    <= {LEN_W{1'b0}};
      bcast_fanout_q <= {RADIX{1'b0}};
      bcast_cnt_q    <= {PORT_CNT_W{1'b0}};
      bcast_retire_q <= 1'b0;
      bcast_hold_q   <= 1'b0;
    end else begin
      bcast_valid_q <= adm_close;
      bcast_hold_q  <= adm_hold_set;
      // A hold broadcast carries the outputs it held, not the members
      if (adm_close || adm_hold_go) begin
        bcast_lane_q  <= dec_lane;
        bcast_class_q <= dec_class_q;
        bcast_len_q   <= dec_len_q;
        if (adm_close) bcast_fanout_q <= dec_retire_q ? {RADIX{1'b0}} : dec_member_q;
        else bcast_fanout_q <= adm_hold_new;
        bcast_cnt_q    <= adm_commit ? count_tree[0] : {PORT_CNT_W{1'b0}};
        bcast_retire_q <= adm_close && dec_retire_q;
      end
    end
  end

  assign seq_adm_valid = bcast_valid_q;
  assign seq_adm_in = bcast_lane_q[LANE_W-1:1];
  assign seq_adm_lane = bcast_lane_q[0];
  assign seq_adm_class = bcast_class_q;
  assign seq_adm_len = bcast_len_q;
  assign seq_adm_fanout = bcast_fanout_q;
  assign seq_adm_cnt = bcast_cnt_q;
  assign seq_adm_retire = bcast_retire_q;
  assign seq_adm_hold = bcast_hold_q;

endmodule
