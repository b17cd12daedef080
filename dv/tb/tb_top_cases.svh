// Top-level cases beyond those of tb_top.sv, included inside module tb_top

// Group table as the cases wrote it. A rewrite is pending from the cycle its
// write was requested until a few cycles after BUSY was seen clear, and an
// admission in that window may use either member set, but never the old one
// after the new one.
logic [RADIX-1:0] group_now[256];
logic [RADIX-1:0] group_next[256];
bit group_pending[256];
bit group_new_seen[256];
longint group_request[256];
longint group_done[256];
longint last_apply = -1;

// Packet states of the scoreboard
localparam int PACKET_ACCEPTED = 2;
localparam int PACKET_DROPPED = 3;

// Multicast packets per input and class, in arrival order
bit adm_check = 0;
int adm_scan = 0;
int mc_order[RADIX][8][$];
int adm_per_class[8];
int adm_new_seen = 0;
int adm_moved = 0;

// Holds set by admissions and multicast holds reserved
int adm_hold_events = 0;
int mc_rsv_holds = 0;
logic [RADIX-1:0] mc_rsv_last = '0;

initial begin
  for (int g = 0; g < 256; g++) begin
    group_now[g] = '0;
    group_pending[g] = 0;
    group_new_seen[g] = 0;
  end
  for (int c = 0; c < 8; c++) adm_per_class[c] = 0;
end

always @(posedge clk) begin
  if (rst_n) begin
    logic [RADIX-1:0] mc_rsv;
    if (u_dut.seq_cfg_apply === 1'b1) last_apply <= cycle;
    if (u_dut.seq_adm_hold === 1'b1) adm_hold_events++;
    mc_rsv = u_dut.seq_col_hold_valid & u_dut.seq_col_hold_mc & u_dut.seq_col_hold_rsv;
    for (int o = 0; o < RADIX; o++) if (mc_rsv[o] && !mc_rsv_last[o]) mc_rsv_holds++;
    mc_rsv_last <= mc_rsv;
  end
end

task automatic set_group_table(input int group, input logic [RADIX-1:0] members);
  write_group(group, members);
  group_now[group] = members;
endtask

// Rewrite an entry under traffic. The scoreboard gets the new set at once and
// the admission check corrects the packets that were admitted with the old one.
int worst_group_write = 0;

task automatic rewrite_group(input int group, input logic [RADIX-1:0] members);
  logic [127:0] words;
  logic [ 31:0] ctrl;
  words = '0;
  words[RADIX-1:0] = members;
  reg_write(REG_GRP_INDEX, group);
  for (int k = 0; k < 4; k++) reg_write(REG_GRP_DATA0 + 4 * k, words[k*32+:32]);
  group_next[group] = members;
  group_new_seen[group] = 0;
  group_done[group] = -1;
  group_request[group] = cycle;
  group_pending[group] = 1;
  u_sb.set_group(group, members);
  reg_write(REG_GRP_CTRL, 32'h1);
  do reg_read(REG_GRP_CTRL, ctrl); while (ctrl[31] && cycle - group_request[group] < 100000);
  group_done[group] = cycle;
  if (ctrl[31])
    fail($sformatf(
         "group %0d write still pending after %0d cycles", group, cycle - group_request[group]));
  if (cycle - group_request[group] > worst_group_write)
    worst_group_write = cycle - group_request[group];
endtask

// Move a packet's expected copies to another member set
task automatic move_copies(input int n, input logic [RADIX-1:0] members);
  int src;
  int cls;
  src = u_sb.pk_src[n];
  cls = u_sb.pk_class[n];
  for (int o = 0; o < RADIX; o++) begin
    int key;
    key = u_sb.key_of(src, o, cls, 1);
    if (u_sb.pk_fanout[n][o] && !members[o]) begin
      for (int k = 0; k < u_sb.expect_q[key].size(); k++) begin
        if (u_sb.expect_q[key][k] == n) begin
          u_sb.expect_q[key].delete(k);
          break;
        end
      end
      u_sb.pk_copies[n]--;
    end else if (!u_sb.pk_fanout[n][o] && members[o]) begin
      int at;
      at = u_sb.expect_q[key].size();
      for (int k = 0; k < u_sb.expect_q[key].size(); k++) begin
        if (u_sb.expect_q[key][k] > n) begin
          at = k;
          break;
        end
      end
      u_sb.expect_q[key].insert(at, n);
      u_sb.pk_copies[n]++;
    end
  end
  u_sb.pk_fanout[n] = members;
endtask

task automatic check_admission();
  int in;
  int cls;
  int n;
  int group;
  logic [RADIX-1:0] fanout;
  logic [RADIX-1:0] old_set;
  logic [RADIX-1:0] new_set;
  logic [RADIX-1:0] used;
  in = int'(u_dut.seq_adm_in);
  cls = int'(u_dut.seq_adm_class);
  fanout = u_dut.seq_adm_retire === 1'b1 ? '0 : u_dut.seq_adm_fanout;
  if (cls >= NUM_CLASSES) begin
    fail($sformatf("admission of input %0d in class %0d", in, cls));
    return;
  end
  adm_per_class[cls]++;
  if ((u_dut.seq_adm_lane === 1'b0) != (cls == 0)) begin
    fail($sformatf("input %0d class %0d admitted on lane %0d", in, cls, u_dut.seq_adm_lane));
  end
  while (mc_order[in][cls].size() != 0) begin
    if (u_sb.pk_state[mc_order[in][cls][0]] != PACKET_DROPPED) break;
    void'(mc_order[in][cls].pop_front());
  end
  if (mc_order[in][cls].size() == 0) begin
    fail($sformatf("admission at input %0d class %0d with no multicast packet waiting", in, cls));
    return;
  end
  n = mc_order[in][cls].pop_front();
  if (u_sb.pk_state[n] != PACKET_ACCEPTED)
    fail($sformatf("packet %0d admitted before it was accepted", n));
  if (int'(u_dut.seq_adm_len) != u_sb.pk_cells[n]) begin
    fail($sformatf(
         "packet %0d admitted with length %0d, it has %0d cells",
         n,
         u_dut.seq_adm_len,
         u_sb.pk_cells[n]
         ));
  end

  // Member set by the table as written
  group = u_sb.pk_dest[n];
  if (group_timed[group] && group_pending[group]) timed_admission(group, n, fanout);
  if (group_pending[group] && group_done[group] >= 0 && cycle >= group_done[group] + 4) begin
    group_now[group] = group_next[group];
    group_pending[group] = 0;
    group_new_seen[group] = 0;
  end
  old_set = group_now[group] & active_en;
  new_set = group_pending[group] ? group_next[group] & active_en : old_set;
  used = old_set;
  if (fanout == new_set && new_set != old_set) begin
    used = new_set;
    adm_new_seen++;
    group_new_seen[group] = 1;
    if (last_apply < group_request[group]) begin
      fail($sformatf("packet %0d took group %0d's new members before a round boundary", n, group));
    end
  end else if (fanout == old_set && group_new_seen[group]) begin
    fail($sformatf("packet %0d took group %0d's old members after the new ones were used", n, group
         ));
  end else if (fanout != old_set) begin
    fail($sformatf(
         "packet %0d to group %0d admitted to %h, the table holds %h", n, group, fanout, old_set));
  end
  if (used != u_sb.pk_fanout[n]) begin
    adm_moved++;
    move_copies(n, used);
  end
endtask

always @(negedge clk) begin
  if (rst_n && adm_check) begin
    while (adm_scan < u_sb.next_packet) begin
      if (u_sb.pk_mc[adm_scan] && u_sb.pk_class[adm_scan] < NUM_CLASSES) begin
        mc_order[u_sb.pk_src[adm_scan]][u_sb.pk_class[adm_scan]].push_back(adm_scan);
      end
      adm_scan++;
    end
    if (u_dut.seq_adm_valid === 1'b1) check_admission();
  end
end

// A packet dropped for occupancy after its last beat keeps its expected
// copies in the scoreboard until a later packet of the same flow passes them,
// and a flow that ends there would never drain. Take them out while draining.
task automatic forget_dropped();
  for (int k = 0; k < RADIX * RADIX * NUM_CLASSES * 2; k++) begin
    for (int j = u_sb.expect_q[k].size() - 1; j >= 0; j--) begin
      if (u_sb.pk_state[u_sb.expect_q[k][j]] == PACKET_DROPPED) u_sb.expect_q[k].delete(j);
    end
  end
endtask

task automatic drain_all(input int limit);
  int waited;
  waited = 0;
  forget_dropped();
  while ((!sources_idle() || u_sb.outstanding() != 0) && waited < limit) begin
    repeat (16 * CELL_BEATS) @(posedge clk);
    waited += 16 * CELL_BEATS;
    forget_dropped();
  end
  if (waited >= limit) begin
    fail($sformatf(
         "traffic did not drain in %0d cycles, %0d packets outstanding", limit, u_sb.outstanding()
         ));
    show_waiting();
  end
  repeat (8 * CELL_BEATS) @(posedge clk);
endtask

// Expected copies still waiting, for diagnosis
task automatic show_waiting();
  for (int k = 0; k < RADIX * RADIX * NUM_CLASSES * 2; k++) begin
    for (int j = 0; j < u_sb.expect_q[k].size(); j++) begin
      int n;
      n = u_sb.expect_q[k][j];
      $display("tb: waiting: packet %0d from %0d to %0d class %0d mc %0d, state %0d, %0d copies",
               n, u_sb.pk_src[n], (k / 2 / NUM_CLASSES) % RADIX, u_sb.pk_class[n], k % 2,
               u_sb.pk_state[n], u_sb.pk_copies[n]);
    end
  end
endtask

// Groups of two or more members, the first one every port
task automatic random_groups(input int count);
  set_group_table(1, '1);
  for (int g = 2; g <= count; g++) begin
    logic [RADIX-1:0] members;
    do begin
      for (int o = 0; o < RADIX; o++) members[o] = ($urandom % 100) < 35;
    end while ($countones(
        members
    ) < 2);
    set_group_table(g, members);
  end
  mc_groups = count;
endtask

// Mixed unicast and multicast near saturation, every class
task automatic test_mc_load();
  int packets;
  int low_ready;
  int need_holds;
  if (!$value$plusargs("pkts=%d", packets)) packets = 40;
  if (!$value$plusargs("mc=%d", mc_pct)) mc_pct = 40;
  if (!$value$plusargs("ready=%d", low_ready)) low_ready = 50;
  if (!$value$plusargs("need_holds=%d", need_holds)) need_holds = 1;
  if (!$value$plusargs("min_gap=%d", min_gap)) min_gap = 8;
  if (!$value$plusargs("max_gap=%d", max_gap)) max_gap = 12;
  max_cycles = packets * (MAX_PKT_BYTES / BEAT_BYTES) * 4 + 200000;
  bad_pct = 0;
  adm_check = 1;
  random_groups(8);
  for (int p = 0; p < RADIX; p++) sink_ready[p] = urand_range(low_ready, 100);
  start_random(packets);
  wait_generators();
  drain_all(max_cycles / 2);
  for (int p = 0; p < RADIX; p++) sink_ready[p] = 100;
  $display(
      "tb: admissions per class: %0d %0d %0d %0d, %0d hold events, %0d multicast holds reserved",
      adm_per_class[0], adm_per_class[1], adm_per_class[2], adm_per_class[3], adm_hold_events,
      mc_rsv_holds);
  for (int c = 0; c < NUM_CLASSES; c++) begin
    if (adm_per_class[c] == 0) fail($sformatf("no multicast admission in class %0d", c));
  end
  if (need_holds != 0 && (adm_hold_events == 0 || mc_rsv_holds == 0)) begin
    fail("the load never made an admission set and reserve holds");
  end
  finish_test();
endtask

// Single-cell packets from each listed input to its output, kept a few cells ahead
int stream_out[RADIX];
int stream_cls[RADIX];
bit streaming = 0;

int stream_limit;

task automatic run_streams(input int outstanding);
  stream_limit = outstanding;
  while (streaming) begin
    for (int p = 0; p < RADIX; p++) begin
      if (stream_out[p] >= 0 && u_sb.occ[p] < stream_limit && src_backlog[p] + feed_q[p].size() < 2)
        send(p, CELL_BYTES, stream_out[p], stream_cls[p], -1, 0);
    end
    @(posedge clk);
  end
endtask

task automatic clear_streams();
  for (int p = 0; p < RADIX; p++) stream_out[p] = -1;
endtask

// Matching register, sampled once per cell time
longint cell_time = 0;
int uc_last_grant[RADIX];
int uc_worst_gap[RADIX];
bit gap_watch = 0;
logic [RADIX-1:0] mc_residue = '0;
logic [RADIX-1:0] mc_cell_q[$];
int mc_cell_span = 0;
int mc_cells_done = 0;
int mc_cells_split = 0;
int mc_worst_span = 0;
bit split_watch = 0;

bit trace_xb = 0;
initial trace_xb = $test$plusargs("trace_xb");

always @(negedge clk) begin
  if (rst_n && u_dut.seq_phase == 1) begin
    cell_time++;
    if (trace_xb) begin
      string text;
      text = "";
      for (int o = 0; o < RADIX; o++) begin
        text = {
          text,
          u_dut.seq_xb_valid[o] === 1'b1 ? $sformatf(
              " %0d", u_dut.seq_xb_src[o*$clog2(RADIX)+:$clog2(RADIX)]
          ) : " -"
        };
      end
      $display("tb: cell time %0d cycle %0d outputs:%s", cell_time, cycle, text);
    end
    if (gap_watch) begin
      for (int o = 0; o < RADIX; o++) begin
        if (stream_out[o] == o && u_dut.seq_xb_valid[o] === 1'b1 && int'(u_dut.seq_xb_src[o*$clog2(
                RADIX
            )+:$clog2(
                RADIX
            )]) == o) begin
          if (uc_last_grant[o] >= 0 && cell_time - uc_last_grant[o] > uc_worst_gap[o])
            uc_worst_gap[o] = cell_time - uc_last_grant[o];
          uc_last_grant[o] = cell_time;
        end
      end
    end
    if (split_watch && u_dut.seq_deq_valid[0] === 1'b1 && u_dut.seq_deq_mc[0] === 1'b1) begin
      logic [RADIX-1:0] sent;
      sent = '0;
      for (int o = 0; o < RADIX; o++) begin
        if (u_dut.seq_xb_valid[o] === 1'b1 && u_dut.seq_xb_src[o*$clog2(RADIX)+:$clog2(RADIX)] == 0)
          sent[o] = 1'b1;
      end
      if (mc_residue == '0) begin
        if (mc_cell_q.size() == 0) fail("input 0 sent a multicast cell that was not expected");
        else mc_residue = mc_cell_q.pop_front();
        mc_cell_span = 0;
      end
      if ((sent & ~mc_residue) != '0) begin
        fail($sformatf("input 0 sent a copy to %h outside the residue %h", sent, mc_residue));
      end
      mc_residue = mc_residue & ~sent;
      mc_cell_span++;
      if (mc_residue == '0) begin
        mc_cells_done++;
        if (mc_cell_span > 1) mc_cells_split++;
        if (mc_cell_span > mc_worst_span) mc_worst_span = mc_cell_span;
      end
    end
  end
end

// A multicast stream whose cells split over two cell times against unicast
// VOQs of the same class at every member
task automatic test_mc_split();
  int cls;
  int outputs;
  int packets;
  logic [RADIX-1:0] pair;
  logic [RADIX-1:0] members;
  max_cycles = 400000;
  cls = 1 % NUM_CLASSES;
  outputs = 4;
  if (!$value$plusargs("pkts=%d", packets)) packets = 60;
  pair = '0;
  members = '0;
  for (int o = 1; o <= outputs; o++) begin
    members[o] = 1'b1;
    if (o <= outputs / 2) pair[o] = 1'b1;
  end
  set_group_table(20, pair);
  set_group_table(21, members);
  adm_check = 1;
  clear_streams();
  for (int o = 1; o <= outputs; o++) begin
    stream_out[o] = o;
    stream_cls[o] = cls;
    uc_last_grant[o] = -1;
    uc_worst_gap[o] = 0;
  end
  streaming = 1;
  fork
    run_streams(10);
  join_none
  repeat (40 * CELL_BEATS) @(posedge clk);
  gap_watch   = 1;

  // A packet to half of the members leaves their cast turned towards
  // unicast. The stream behind it must follow without a break, because a
  // round in which only unicast requests turns the cast back, so the packet
  // is long enough for the next one to be admitted meanwhile.
  split_watch = 1;
  send(0, 4 * CELL_BYTES, 256 + 20, cls, -1, 0);
  repeat (4) mc_cell_q.push_back(pair);
  for (int k = 0; k < packets; k++) begin
    int cells;
    while (src_backlog[0] + feed_q[0].size() >= 2 || u_sb.occ[0] >= 24) @(posedge clk);
    cells = urand_range(1, 3);
    send(0, cells * CELL_BYTES, 256 + 21, cls, -1, 0);
    repeat (cells) mc_cell_q.push_back(members);
  end
  while (src_backlog[0] + feed_q[0].size() != 0) @(posedge clk);
  repeat (40 * CELL_BEATS) @(posedge clk);
  streaming = 0;
  gap_watch = 0;
  drain_all(100000);
  split_watch = 0;

  $display("tb: %0d multicast cells, %0d split, longest %0d cell times", mc_cells_done,
           mc_cells_split, mc_worst_span);
  if (mc_cells_split == 0) fail("no multicast cell split its fanout");
  if (mc_worst_span > 2) fail($sformatf("a residue waited %0d cell times", mc_worst_span - 1));
  for (int o = 1; o <= outputs; o++) begin
    $display("tb: unicast VOQ %0d to %0d: longest gap %0d cell times", o, o, uc_worst_gap[o]);
    if (uc_worst_gap[o] > 2)
      fail($sformatf("unicast VOQ %0d waited %0d cell times", o, uc_worst_gap[o]));
  end
  finish_test();
endtask

// Class 0 multicast behind a class 1 packet whose residue is blocked by class
// 0 unicast at its member
task automatic test_mc_preempt();
  int low;
  int blocked_out;
  int free_out;
  int urgent;
  logic [RADIX-1:0] low_members;
  logic [RADIX-1:0] urgent_members;
  longint sent_at;
  max_cycles = 200000;
  if (NUM_CLASSES < 2) begin
    $display("tb: one class only, nothing to preempt");
    finish_test();
  end
  blocked_out = 1;
  free_out = RADIX - 1;
  low_members = '0;
  low_members[blocked_out] = 1'b1;
  low_members[free_out] = 1'b1;
  urgent_members = '0;
  urgent_members[free_out] = 1'b1;
  urgent_members[RADIX-2] = 1'b1;
  set_group_table(30, low_members);
  set_group_table(31, urgent_members);
  adm_check = 1;
  clear_streams();
  stream_out[1] = blocked_out;
  stream_out[2] = blocked_out;
  stream_cls[1] = 0;
  stream_cls[2] = 0;
  streaming = 1;
  fork
    run_streams(10);
  join_none
  repeat (40 * CELL_BEATS) @(posedge clk);

  // The class 1 packet reaches its free member and then waits for output 1
  send(0, CELL_BYTES, 256 + 30, 1, -1, 0);
  low = packet_id - 1;
  repeat (60 * CELL_BEATS) @(posedge clk);
  if (!u_sb.pk_copies.exists(low) || u_sb.pk_copies[low] != 1) begin
    fail("the class 1 packet was not left waiting for its blocked member");
  end

  send(0, 2 * CELL_BYTES, 256 + 31, 0, -1, 0);
  urgent = packet_id - 1;
  while (src_backlog[0] + feed_q[0].size() != 0) @(posedge clk);
  sent_at = cycle;
  while ((!u_sb.pk_copies.exists(
      urgent
  ) || u_sb.pk_copies[urgent] != 0) && cycle - sent_at < 40 * CELL_BEATS)
    @(posedge clk);
  $display("tb: class 0 multicast left %0d cycles after its last beat, class 1 copies left %0d",
           cycle - sent_at, u_sb.pk_copies[low]);
  if (u_sb.pk_copies[urgent] != 0) fail("class 0 multicast stuck behind the class 1 lane");
  if (u_sb.pk_copies[low] == 0) fail("the class 1 residue was not blocked when class 0 left");
  streaming = 0;
  drain_all(100000);
  finish_test();
endtask

// Group entries rewritten while packets to them wait for admission
task automatic test_group_rewrite();
  int packets;
  int rewrites;
  int moved_before;
  if (!$value$plusargs("pkts=%d", packets)) packets = 40;
  if (!$value$plusargs("rewrites=%d", rewrites)) rewrites = 12;
  max_cycles = packets * (MAX_PKT_BYTES / BEAT_BYTES) * 4 + 200000;
  bad_pct = 0;
  mc_pct = 70;
  min_gap = 8;
  max_gap = 16;
  adm_check = 1;
  random_groups(3);
  for (int p = 0; p < RADIX; p++) sink_ready[p] = urand_range(40, 100);
  start_random(packets);
  for (int k = 0; k < rewrites && generators_running != 0; k++) begin
    logic [RADIX-1:0] members;
    repeat (urand_range(20, 60) * CELL_BEATS) @(posedge clk);
    do begin
      for (int o = 0; o < RADIX; o++) members[o] = ($urandom % 100) < 40;
    end while ($countones(
        members
    ) < 1);
    rewrite_group(1 + k % 3, members);
  end
  wait_generators();
  drain_all(max_cycles / 2);
  for (int p = 0; p < RADIX; p++) sink_ready[p] = 100;
  $display(
      "tb: %0d admissions took new members while the write was in doubt, %0d packets moved to another set",
      adm_new_seen, adm_moved);
  $display("tb: longest group write, request to BUSY clear: %0d cycles", worst_group_write);
  if (adm_moved == 0) fail("no packet waited across a rewrite of its group");
  finish_test();
endtask

// Header lane fields the cases read at the egress side of the crossbar
localparam int HEADER_FIRST_BIT = 12;
localparam int HEADER_LEN_LSB = 24;
localparam int HEADER_LEN_W = 9;

// Send one packet and check the ingress outcome, 0 for accepted
task automatic send_expect(input int port, input int cells, input int dest, input int cls,
                           input int reason);
  int got;
  longint start;
  send(port, cells * CELL_BYTES, dest, cls, -1, 16);
  start = cycle;
  got   = -1;
  while (got < 0 && cycle - start < 4 * cells * CELL_BEATS + 2000) begin
    @(posedge clk);
    if (u_dut.ing_rx_pkt[port] === 1'b1) got = 0;
    else if (u_dut.ing_drop[port] === 1'b1) got = int'(u_dut.ing_drop_rsn[port*4+:4]);
  end
  if (got != reason) begin
    fail($sformatf(
         "input %0d, %0d cells of class %0d: outcome %0d, expected %0d",
         port,
         cells,
         cls,
         got,
         reason
         ));
  end
endtask

// Class 0 packets from one input that reserve exactly this many cells at out
task automatic reserve_output(input int in, input int out, input int cells);
  int left;
  left = cells;
  while (left > 0) begin
    int size;
    size = left < MAX_PKT_CELLS ? left : MAX_PKT_CELLS;
    send(in, size * CELL_BYTES, out, 0, -1, 16);
    left -= size;
  end
  while (src_backlog[in] + feed_q[in].size() != 0) @(posedge clk);
  repeat ((cells + 40) * CELL_BEATS) @(posedge clk);
endtask

// Threshold and buffer exhaustion with every cell of the input held behind
// an output whose credit is used up
task automatic test_occupancy_edges();
  int in;
  int out;
  int thresh;
  int c1;
  int c2;
  max_cycles = 400000;
  in = 1;
  out = 2;
  thresh = 10;
  c1 = 1 % NUM_CLASSES;
  c2 = 2 % NUM_CLASSES;
  sink_ready[out] = 0;
  reserve_output(3, out, EGR_CELLS);
  if (u_matcher.credit_of(out) != 0)
    fail($sformatf("output %0d kept %0d credits after the fill", out, u_matcher.credit_of(out)));

  // DROP_THRESH: 4 + 6 cells reach the threshold, one more cell is too many
  if (NUM_CLASSES > 1) begin
    set_thresholds(c1, thresh);
    send_expect(in, 4, out, c1, 0);
    send_expect(in, thresh - 4, out, c1, 0);
    send_expect(in, 1, out, c1, RSN_THRESH);
    send_expect(in, 2, out, c1, RSN_THRESH);
    send_expect(in, 1, out, 0, 0);
    set_thresholds(c1, ING_CELLS);
  end

  // DROP_NOBUF: the buffer filled to exactly ING_CELLS, then one cell more
  begin
    int held;
    int size;
    held = NUM_CLASSES > 1 ? thresh + 1 : 0;
    while (held < ING_CELLS) begin
      size = ING_CELLS - held < MAX_PKT_CELLS ? ING_CELLS - held : MAX_PKT_CELLS;
      send_expect(in, size, out, held % 2 == 0 ? c1 : c2, 0);
      held += size;
    end
    send_expect(in, 1, out, c2, RSN_NOBUF);
    send_expect(in, 1, out, 0, RSN_NOBUF);
  end
  sink_ready[out] = 100;
  drain_all(200000);
  finish_test();
endtask

// Egress of one output: cells stored and cells committed (stored plus the
// reservation of packets still arriving), from the crossbar side and the
// credit returns
int watch_out = -1;
int watch_src = -1;
int watch_src_cells = 0;
int out_stored = 0;
int out_committed = 0;
int out_worst_committed = 0;

always @(posedge clk) begin
  if (rst_n && watch_out >= 0) begin
    int o;
    o = watch_out;
    if (u_dut.xb_eg_valid[o] === 1'b1 && u_dut.xb_eg_sop[o] === 1'b1) begin
      logic [HDR_W-1:0] header;
      header = u_dut.xb_eg_hdr[o*HDR_W+:HDR_W];
      out_stored++;
      if (header[HEADER_FIRST_BIT]) out_committed += header[HEADER_LEN_LSB+:HEADER_LEN_W];
      if (header[HDR_SRC_W-1:0] == watch_src) watch_src_cells++;
    end
    if (u_dut.egr_cred_valid[o] === 1'b1) begin
      out_stored -= u_dut.egr_cred_cnt[o*CRED_W+:CRED_W];
      out_committed -= u_dut.egr_cred_cnt[o*CRED_W+:CRED_W];
    end
    if (out_committed > out_worst_committed) out_worst_committed = out_committed;
    if (out_stored > EGR_CELLS || out_committed > EGR_CELLS) begin
      fail($sformatf(
           "output %0d holds %0d cells and has committed %0d", o, out_stored, out_committed));
    end
  end
end

// A first cell that needs exactly the room left is taken, one needing one
// cell more waits, for class 0 and another class
task automatic test_room_edge();
  int in;
  int out;
  int need;
  max_cycles = 600000;
  in = 1;
  out = 2;
  need = 20;
  for (int cls = 0; cls < (NUM_CLASSES > 1 ? 2 : 1); cls++) begin
    for (int extra = 0; extra < 2; extra++) begin
      int room;
      int crossed;
      longint start;
      room = need + (cls == 0 ? 0 : MAX_PKT_CELLS);
      sink_ready[out] = 0;
      reserve_output(3, out, EGR_CELLS - room);
      if (u_matcher.credit_of(out) != room) begin
        fail($sformatf(
             "output %0d has %0d credits after the fill, expected %0d",
             out,
             u_matcher.credit_of(
                 out
             ),
             room
             ));
      end
      send(in, (need + extra) * CELL_BYTES, out, cls, -1, 0);
      while (src_backlog[in] + feed_q[in].size() != 0) @(posedge clk);
      start   = cycle;
      crossed = 0;
      while (cycle - start < 60 * CELL_BEATS) begin
        @(posedge clk);
        if (u_dut.seq_xb_valid[out] === 1'b1 && u_dut.seq_xb_src[out*$clog2(
                RADIX
            )+:$clog2(
                RADIX
            )] == in)
          crossed = 1;
      end
      $display("tb: class %0d, %0d cells against room for %0d: %s", cls, need + extra, need,
               crossed ? "sent" : "waits");
      if (crossed == extra) begin
        fail($sformatf(
             "class %0d packet of %0d cells %s with room for %0d",
             cls,
             need + extra,
             crossed ? "was sent" : "waited",
             need
             ));
      end
      sink_ready[out] = 100;
      drain_all(100000);
    end
  end
  finish_test();
endtask

// A jumbo whose sink stalls after its first cell arrived, while single cells
// from other inputs use up the rest of the output's credit. Class 0 would
// starve the jumbo, so the single cells are of its class until the stall.
task automatic test_jumbo_stall();
  int out;
  int jumbo_in;
  int min_room;
  longint start;
  max_cycles = 400000;
  out = 0;
  jumbo_in = 1;
  watch_out = out;
  watch_src = jumbo_in;
  clear_streams();
  for (int p = 2; p < RADIX && p < 6; p++) begin
    stream_out[p] = out;
    stream_cls[p] = 1 % NUM_CLASSES;
  end
  streaming = 1;
  fork
    run_streams(6);
  join_none
  repeat (40 * CELL_BEATS) @(posedge clk);
  send(jumbo_in, MAX_PKT_BYTES, out, 1 % NUM_CLASSES, -1, 0);
  start = cycle;
  while (watch_src_cells == 0 && cycle - start < 400 * CELL_BEATS) @(posedge clk);
  if (watch_src_cells == 0) fail("the jumbo never started");
  sink_ready[out] = 0;

  // Class 0 single cells may take the credit down to 0, which the reserve
  // of MAX_PKT_CELLS keeps the other classes from doing
  stream_cls[2] = 0;
  stream_cls[4] = 0;
  stream_limit = ING_CELLS - 16;

  // Its reserved cells must keep coming while the others run out of room.
  // Class 0 ranks first while it has room, so the jumbo may wait for it.
  start = cycle;
  min_room = EGR_CELLS;
  while (cycle - start < (EGR_CELLS + 2 * MAX_PKT_CELLS + 100) * CELL_BEATS) begin
    int room;
    @(posedge clk);
    room = u_matcher.credit_of(out);
    if (room < min_room) min_room = room;
  end
  $display(
      "tb: %0d of %0d jumbo cells arrived during the stall, least credit %0d, most committed %0d",
      watch_src_cells, MAX_PKT_CELLS, min_room, out_worst_committed);
  if (watch_src_cells != MAX_PKT_CELLS) fail("the jumbo's reserved cells stopped arriving");
  if (min_room != 0) fail("the credit never ran out during the stall");
  sink_ready[out] = 100;
  streaming = 0;
  drain_all(100000);
  if (out_stored != 0 || out_committed != 0) begin
    fail($sformatf(
         "output %0d idle with %0d cells stored and %0d committed", out, out_stored, out_committed
         ));
  end
  finish_test();
endtask

// A hold won in grant step 1 must be in the snapshot of its own round, so
// with unicast alone no later round can win a hold at an output that has one
int hold_collisions = 0;

always @(negedge clk) begin
  if (rst_n) begin
    for (int o = 0; o < RADIX; o++) begin
      if (u_dut.xpt_col_hold_set[o] === 1'b1 && u_dut.seq_col_hold_valid[o] === 1'b1) begin
        hold_collisions++;
        if (hold_collisions <= 3)
          $display("tb: cycle %0d: output %0d won a hold while it held one", cycle, o);
      end
    end
  end
end

// Long packets from two inputs among single cells at a half-rate sink
task automatic test_hold_round();
  int out;
  int packets;
  max_cycles = 600000;
  out = 0;
  if (!$value$plusargs("pkts=%d", packets)) packets = 8;
  sink_ready[out] = 50;
  clear_streams();
  for (int p = 2; p < RADIX; p++) begin
    stream_out[p] = out;
    stream_cls[p] = 1 % NUM_CLASSES;
  end
  streaming = 1;
  fork
    run_streams(6);
  join_none
  for (int k = 0; k < packets; k++) begin
    for (int p = 0; p < 2; p++) begin
      while (src_backlog[p] + feed_q[p].size() != 0) @(posedge clk);
      send(p, urand_range(MAX_PKT_BYTES / 2, MAX_PKT_BYTES), out, 1 % NUM_CLASSES, -1, 0);
    end
  end
  for (int p = 0; p < 2; p++) while (src_backlog[p] + feed_q[p].size() != 0) @(posedge clk);
  streaming = 0;
  sink_ready[out] = 100;
  drain_all(200000);
  $display("tb: %0d holds won, %0d won at an output that held one", u_matcher.holds_won,
           hold_collisions);
  if (u_matcher.holds_won < 2) fail("fewer than two holds were won");
  if (hold_collisions != 0)
    fail($sformatf("%0d holds were won at an output that already held one", hold_collisions));
  finish_test();
endtask

// Reset alone in mid-traffic. Every port offers a transfer while reset is
// asserted, and none may be taken. Port 0 and the APB master then start a
// transfer at the first rising edge after the release, the earliest the
// stream and bus rules allow, and both must complete without delay. The
// ports are forced, because the sources and the master are held in reset
// with the block.
task automatic test_reset_edge();
  localparam int PACKET_BEATS = 64 / BEAT_BYTES;
  int waited;
  int in;
  int out;
  int taken;
  int apb_waits;
  logic [31:0] data;
  max_cycles = 400000;
  in = 0;
  out = 1;
  bad_pct = 0;
  min_gap = 0;
  max_gap = CELL_BEATS;
  for (int p = 0; p < RADIX; p++) sink_ready[p] = urand_range(50, 100);
  start_random(1000);

  // Assert reset between edges while packets are on both streams
  waited = 0;
  while (waited < 3000 || !(|(s_axis_tvalid & ~s_axis_tlast) && |(m_axis_tvalid & ~m_axis_tlast))) begin
    @(posedge clk);
    waited++;
  end
  #3;
  stop_traffic = 1;
  rst_n = 1'b0;
  $display("tb: cycle %0d: reset asserted with %0d ingress and %0d egress packets in progress",
           cycle, $countones(s_axis_tvalid & ~s_axis_tlast), $countones(
                                                                 m_axis_tvalid & ~m_axis_tlast));
  wait_generators();
  stop_traffic = 0;

  // Transfers offered in reset must not be taken
  force s_axis_tvalid = '1;
  force s_axis_tkeep = '1;
  force s_axis_tlast = '0;
  force s_axis_tdest = '0;
  force s_axis_tuser = '0;
  force s_axis_tdata = '0;
  force psel = 1'b1;
  force penable = 1'b1;
  force pwrite = 1'b0;
  force paddr = REG_ID;
  repeat (8) begin
    @(posedge clk);
    if (s_axis_tready !== '0 || pready !== 1'b0 || m_axis_tvalid !== '0) begin
      fail($sformatf(
           "a port takes transfers in reset (TREADY %b, PREADY %b, TVALID %b)",
           s_axis_tready,
           pready,
           m_axis_tvalid
           ));
    end
  end
  @(negedge clk);
  force s_axis_tvalid = '0;
  force psel = 1'b0;
  force penable = 1'b0;
  rst_n = 1'b1;
  active_en = '1;

  // A 64-byte packet and a read of ID, both started at the first edge
  @(posedge clk);
  #1;
  force s_axis_tvalid = 1 << in;
  force s_axis_tdest = out << (9 * in);
  force s_axis_tdata = {(RADIX * DATA_W / 32) {32'h5a5a_0000}};
  force s_axis_tlast = PACKET_BEATS == 1 ? 1 << in : '0;
  force psel = 1'b1;
  taken = 0;
  apb_waits = -1;
  fork
    while (taken < PACKET_BEATS) begin
      @(posedge clk);
      if (s_axis_tready[in] === 1'b1) taken++;
      else if (taken == 0) fail("the first beat after reset was not taken at the second edge");
      #1;
      force s_axis_tdata = {(RADIX * DATA_W / 32) {32'h5a5a_0000 + taken}};
      force s_axis_tlast = taken == PACKET_BEATS - 1 ? 1 << in : '0;
      if (taken == PACKET_BEATS) begin
        release s_axis_tvalid;
        release s_axis_tkeep;
        release s_axis_tlast;
        release s_axis_tdest;
        release s_axis_tuser;
        release s_axis_tdata;
      end
    end
    begin
      @(posedge clk);
      #1;
      force penable = 1'b1;
      do begin
        @(posedge clk);
        apb_waits++;
      end while (pready !== 1'b1 && apb_waits < 64);
      data = prdata;
      if (pready !== 1'b1 || pslverr !== 1'b0 || data !== ID_VALUE || apb_waits > 4) begin
        fail($sformatf(
             "read of ID after reset: 0x%08h, %0d wait states, PSLVERR %b", data, apb_waits, pslverr
             ));
      end
      #1;
      release psel;
      release penable;
      release pwrite;
      release paddr;
    end
  join
  $display("tb: after reset: %0d beats taken, read of ID with %0d wait states", taken, apb_waits);

  start_random(20);
  wait_generators();
  drain(200000);
  finish_test();
endtask

// Two header bits of one cell of a waiting 3-cell packet break (+cell, +bit_a,
// +bit_b). The cell goes out with ERR and the output counts the packet's
// cells by its reserved length, so the packet is dropped whole at the output
// or purged at the reinitialization, and never leaves short or in another
// class. A broken last cell is always followed by the drop, because the
// other cells went before it.
task automatic test_ecc_hdr_bits();
  int in;
  int out;
  int cls;
  int broken;
  int target;
  int packet;
  int waited;
  int deq_before;
  int drops;
  int log_mem;
  logic [31:0] data;
  logic [31:0] irq_expected;
  max_cycles = 400000;
  log_mem = ecc_mem_code(MEM_HDR);
  in = 1;
  out = 2;
  cls = 1 % NUM_CLASSES;
  if (!$value$plusargs("cell=%d", broken)) broken = 2;
  if (!$value$plusargs("bit_a=%d", mem_inject_bit_a)) mem_inject_bit_a = 13;
  if (!$value$plusargs("bit_b=%d", mem_inject_bit_b)) mem_inject_bit_b = 9;
  reg_write(REG_IRQ_ENABLE, 32'h3f);
  block_output(out, RADIX - (EGR_CELLS / MAX_PKT_CELLS + 1), in);

  // The packet waits behind the blocked output
  alloc_port = in;
  deq_before = deq_cells[in];
  send(in, 3 * CELL_BYTES, out, cls, -1, 2);
  while (!sources_idle()) @(posedge clk);
  repeat (4 * CELL_BEATS) @(posedge clk);
  alloc_port = -1;
  if (alloc_log.size() != 3) begin
    fail($sformatf("input %0d allocated %0d cells for 3", in, alloc_log.size()));
    finish_test();
  end
  if (deq_cells[in] != deq_before) fail("the packet left before the flip, the case is not reached");
  target = alloc_log[broken];
  packet = u_sb.mark_header_error(in, out, cls, 0, -1);
  if (packet < 0) fail("the packet is not expected at the output");

  // Flip, then release the sink
  reg_write(REG_IRQ_RAW, 32'h3f);
  reg_write(REG_ECC_CORR_LOG, 1 << 31);
  reg_write(REG_ECC_UNCORR_LOG, 1 << 31);
  inject_entry(in, MEM_HDR, target, 1);
  $display("tb: cycle %0d: header bits %0d and %0d of cell %0d (entry %0d) at input %0d", cycle,
           mem_inject_bit_a, mem_inject_bit_b, broken, target, in);
  sink_ready[out] = 100;
  waited = 0;
  while (reinit_pulses[in] == 0 && waited < 50000) begin
    @(posedge clk);
    waited++;
  end
  if (reinit_pulses[in] == 0) fail($sformatf("input %0d was not reinitialized", in));
  drain(100000);

  // Dropped whole at the output, or purged
  drops = u_sb.hdr_err_drops[out];
  $display("tb: packet %0d %s", packet,
           drops != 0 ? "dropped at the output" : "purged at the reinitialization");
  if (broken == 2 && drops != 1)
    fail($sformatf("%0d packets dropped at output %0d for the broken last cell", drops, out));
  reg_read(REG_ECC_UNCORR_LOG, data);
  if (data[31] !== 1'b1 || data[26:24] !== log_mem || data[22:16] !== in
      || data[10:0] !== target) begin
    fail($sformatf(
         "ECC_UNCORR_LOG reads 0x%08h, expected memory %0d input %0d entry %0d",
         data,
         log_mem,
         in,
         target
         ));
  end
  irq_expected = 32'h4 | (drops != 0 ? 32'h20 : 32'h0);
  reg_read(REG_IRQ_RAW, data);
  if (data !== irq_expected)
    fail($sformatf("IRQ_RAW reads 0x%08h, expected 0x%08h", data, irq_expected));
  u_sb.expect_ecc(in, 1, 1, 1);

  // The input carries traffic again
  both_ways(in, RADIX);
  drain(200000);
  finish_test();
endtask

// Multicast packets retired at their admission. The port's memory is filled
// behind its stalled sink and the filler's last packet holds it, so no packet
// of a group whose only member is the port can be admitted. The other inputs
// queue packets of that group on both lanes, each followed by a packet of a
// live group, and then the port is disabled. Every packet of the group must
// be retired when its admission finds no enabled member, and each live
// packet must be admitted on the lane a retirement has just left.
int adm_retired[RADIX];

always @(posedge clk) begin
  if (!rst_n) begin
    for (int p = 0; p < RADIX; p++) adm_retired[p] <= 0;
  end else if (u_dut.seq_adm_valid === 1'b1 && u_dut.seq_adm_retire === 1'b1) begin
    adm_retired[u_dut.seq_adm_in] <= adm_retired[u_dut.seq_adm_in] + 1;
  end
end

task automatic test_mc_retire_adm();
  int port;
  int filler;
  int live;
  int group;
  int waited;
  int classes[$];
  int sources[$];
  int expected[RADIX];
  int rx_before[RADIX];
  int adm_before[RADIX];
  int retired_before[RADIX];
  int model_before[RADIX];
  max_cycles = 600000;
  port = 2;
  filler = 0;
  live = RADIX - 1;
  group = 200;
  classes.push_back(0);
  if (NUM_CLASSES > 1) classes.push_back(2 % NUM_CLASSES);
  for (int p = 0; p < RADIX; p++) begin
    expected[p] = 0;
    if (p != port && p != filler) sources.push_back(p);
  end
  write_group(group, 1 << port);
  write_group(6, 1 << live);

  // The port's credit is used up and its hold taken by the filler
  fill_egress(filler, port);
  waited = 0;
  while (!(u_dut.seq_col_hold_valid[port] === 1'b1
      && u_dut.seq_col_room0[port*CRED_W+:CRED_W] == 0) && waited < 40000) begin
    @(posedge clk);
    waited++;
  end
  if (waited >= 40000) fail($sformatf("output %0d is not held with its credit used up", port));

  // Packets of the group, each followed by a live one, on both lanes
  foreach (sources[j]) begin
    int in;
    in = sources[j];
    rx_before[in] = u_sb.rx_pkts[in];
    adm_before[in] = adm_inputs[in];
    retired_before[in] = adm_retired[in];
    model_before[in] = u_sb.mc_retired[in];
    for (int k = 0; k < 4; k++) begin
      foreach (classes[c]) begin
        send(in, (1 + (k + j) % 3) * CELL_BYTES, 256 + group, classes[c], -1, 2);
        send(in, 2 * CELL_BYTES, 256 + 6, classes[c], -1, 2);
        expected[in]++;
      end
    end
  end
  while (!sources_idle()) @(posedge clk);
  repeat (8 * CELL_BEATS) @(posedge clk);

  // Everything accepted and nothing admitted yet
  foreach (sources[j]) begin
    int in;
    in = sources[j];
    if (u_sb.rx_pkts[in] - rx_before[in] != 2 * expected[in])
      fail($sformatf(
           "input %0d accepted %0d of %0d packets",
           in,
           u_sb.rx_pkts[in] - rx_before[in],
           2 * expected[in]
           ));
    if (adm_inputs[in] != adm_before[in])
      fail($sformatf("input %0d had a packet admitted before the disable, the case is not reached",
                     in));
  end

  $display("tb: cycle %0d: disabling port %0d", cycle, port);
  disable_ports(1 << port);
  expect_flush_done(port);
  sink_ready[port] = 100;
  drain(100000);

  // Retired at admission by the design and in the model, and nothing else
  foreach (sources[j]) begin
    int in;
    in = sources[j];
    $display("tb: input %0d: %0d packets retired at admission, %0d expected", in,
             adm_retired[in] - retired_before[in], expected[in]);
    if (adm_retired[in] - retired_before[in] != expected[in])
      fail($sformatf(
           "input %0d: %0d retirements at admission, %0d packets of group %0d were queued",
           in,
           adm_retired[in] - retired_before[in],
           expected[in],
           group
           ));
    if (u_sb.mc_retired[in] - model_before[in] != expected[in])
      fail($sformatf(
           "input %0d: the model retired %0d packets, %0d expected",
           in,
           u_sb.mc_retired[in] - model_before[in],
           expected[in]
           ));
  end

  // The group serves its member again once the ingress has rebuilt its
  // group vector
  set_port_enables('1);
  both_ways(port, RADIX);
  repeat (256 * CELL_BEATS + 300) @(posedge clk);
  foreach (sources[j]) send(sources[j], 2 * CELL_BYTES, 256 + group, classes[j%classes.size()], -1, 4);
  drain(200000);
  finish_test();
endtask

// Unicast packets at an output with some but not all of their cells across,
// one per source and class at most
function automatic int partial_packets(input int out);
  int count;
  count = 0;
  for (int p = 0; p < RADIX; p++) begin
    for (int c = 0; c < NUM_CLASSES; c++) count += (u_sb.crossed[u_sb.key_of(p, out, c, 0)] != 0);
  end
  return count;
endfunction

// A port enabled again as soon as its FLUSH_DONE is seen, on irq or by
// polling the register, with packets for it waiting at every other input.
// Its egress held partial packets of many sources at the disable, so a purge
// that had not finished would take the new packets.
task automatic test_flush_reenable();
  int port;
  int rounds;
  int word;
  bit poll;
  max_cycles = 3000000;
  poll = $test$plusargs("poll");
  if (!$value$plusargs("rounds=%d", rounds)) rounds = 4;
  port = RADIX / 2;
  word = port / 32;
  reg_write(REG_IRQ_ENABLE, 1 << IRQ_FLUSH_DONE);
  for (int p = 0; p < RADIX; p++) sink_ready[p] = 100;

  for (int round = 0; round < rounds; round++) begin
    logic [31:0] data;
    logic [127:0] en_words;
    longint seen_at;
    int sent;
    int base;
    int waited;

    // Load the port from every other input
    for (int k = 0; k < 3; k++) begin
      for (int p = 0; p < RADIX; p++) begin
        if (p != port) send(p, urand_range(4 * CELL_BYTES, 10 * CELL_BYTES), port, (p + k) % NUM_CLASSES);
      end
    end
    waited = 0;
    while (partial_packets(port) < 2 * RADIX && waited < 12 * RADIX * CELL_BEATS) begin
      @(posedge clk);
      waited++;
    end
    $display("tb: cycle %0d: round %0d, %0d partial packets at output %0d", cycle, round,
             partial_packets(port), port);

    // Disable, and enable again in the cycle FLUSH_DONE is seen
    en_words = '0;
    en_words[port] = 1'b1;
    disable_ports(en_words[RADIX-1:0]);
    if (poll) begin
      do reg_read(REG_FLUSH_DONE0 + 4 * word, data); while (!data[port%32] && cycle < max_cycles);
    end else begin
      while (irq !== 1'b1) @(posedge clk);
    end
    seen_at = cycle;
    en_words = '0;
    en_words[RADIX-1:0] = active_en;
    en_words[port] = 1'b1;
    reg_write(REG_PORT_EN0 + 4 * word, en_words[32*word+:32]);
    reg_write(REG_CTRL, 32'h1);
    while (u_dut.csr_port_en[port] !== 1'b1) @(posedge clk);
    $display("tb: cycle %0d: FLUSH_DONE seen at %0d, port %0d enabled again", cycle, seen_at, port);

    // Packets for the port wait at every other input from the enable on
    base = u_sb.tx_pkts[port];
    sent = 0;
    for (int p = 0; p < RADIX; p++) begin
      if (p == port) continue;
      send(p, urand_range(4 * CELL_BYTES, 10 * CELL_BYTES), port, p % NUM_CLASSES);
      send(p, urand_range(64, 3 * CELL_BYTES), port, 0);
      sent += 2;
    end
    active_en[port] = 1'b1;
    reg_write(REG_FLUSH_DONE0 + 4 * word, 1 << (port % 32));
    clear_flush_irq();

    // Every one of them leaves whole, exactly once
    drain(200000);
    if (u_sb.tx_pkts[port] - base != sent)
      fail($sformatf(
           "round %0d: output %0d sent %0d packets after the enable, %0d were sent to it",
           round,
           port,
           u_sb.tx_pkts[port] - base,
           sent
           ));
  end
  finish_test();
endtask

task automatic run_case();
  case (test_name)
    "mc_load": test_mc_load();
    "mc_split": test_mc_split();
    "mc_preempt": test_mc_preempt();
    "group_rewrite": test_group_rewrite();
    "occupancy_edges": test_occupancy_edges();
    "room_edge": test_room_edge();
    "jumbo_stall": test_jumbo_stall();
    "hold_round": test_hold_round();
    "reset_edge": test_reset_edge();
    "ecc_hdr_bits": test_ecc_hdr_bits();
    "mc_retire_adm": test_mc_retire_adm();
    "flush_reenable": test_flush_reenable();
    default: run_rule_case();
  endcase
endtask
