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

// Port enables as the register rules give them, rebuilt from the APB bus,
// the round boundaries and the irq pin. A test that turns this on leaves
// only the FLUSH_DONE interrupt enabled and clears it after each flush, so
// irq rises in the first cycle FLUSH_DONE reads 1.
localparam int RULE_SNAP_PHASE = 2 * ITERATIONS - 1;
localparam int HEADER_ERR_BIT = HDR_W - 1;

bit rule_on = 0;
logic [RADIX-1:0] rule_shadow = '1;
logic [RADIX-1:0] rule_active = '1;
logic [RADIX-1:0] rule_running = '0;
logic [RADIX-1:0] rule_held = '0;
logic [RADIX-1:0] rule_done = '0;
bit rule_pending = 0;
bit rule_access_open = 0;
bit rule_irq_high = 0;
int rule_faults = 0;
longint rule_disable_at[RADIX];
longint rule_hold_at[RADIX];
longint rule_cancel_at[RADIX];
longint rule_done_at[RADIX];
longint rule_enable_at[RADIX];
logic [RADIX-1:0] rule_hold_busy[RADIX];
longint rule_port_en_write = -1;
longint rule_ctrl_write = -1;
logic [RADIX-1:0] rule_history[longint];

// Passes and FLUSH_DONE as the sequencer shows them
int flush_done_count[RADIX];
longint flush_strobe_at[RADIX];
longint act_cycles[$];

task automatic rule_forget(input int p);
  rule_disable_at[p] = -1;
  rule_hold_at[p] = -1;
  rule_cancel_at[p] = -1;
  rule_done_at[p] = -1;
  rule_enable_at[p] = -1;
  rule_hold_busy[p] = '0;
  flush_strobe_at[p] = -1;
endtask

initial begin
  for (int p = 0; p < RADIX; p++) begin
    rule_forget(p);
    flush_done_count[p] = 0;
  end
end

// An apply copies the shadows. An enable that meets its port's running flush
// is held, and a disable meanwhile cancels it.
task automatic rule_apply(input logic [RADIX-1:0] enables);
  for (int p = 0; p < RADIX; p++) begin
    if (rule_active[p] && !enables[p]) begin
      rule_forget(p);
      rule_active[p] = 1'b0;
      rule_running[p] = 1'b1;
      rule_done[p] = 1'b0;
      rule_disable_at[p] = cycle;
    end else if (!rule_active[p] && enables[p] && rule_running[p]) begin
      if (!rule_held[p]) begin
        rule_hold_at[p]   = cycle;
        rule_hold_busy[p] = u_dut.egr_flush_busy & rule_active;
      end
      rule_held[p] = 1'b1;
    end else if (!rule_active[p] && enables[p]) begin
      rule_active[p] = 1'b1;
      rule_held[p] = 1'b0;
      rule_enable_at[p] = cycle;
    end else if (!enables[p] && rule_held[p]) begin
      rule_held[p] = 1'b0;
      rule_cancel_at[p] = cycle;
    end
  end
endtask

always @(posedge clk) begin
  if (!rst_n) begin
    rule_shadow = '1;
    rule_active = '1;
    rule_running = '0;
    rule_held = '0;
    rule_done = '0;
    rule_pending = 0;
    rule_access_open = 0;
    rule_irq_high = 0;
  end else begin
    for (int p = 0; p < RADIX; p++) if (u_dut.seq_flush_done[p] === 1'b1) flush_done_count[p]++;
    if (u_dut.seq_flush_valid === 1'b1) flush_strobe_at[u_dut.seq_flush_port] = cycle;
    if (u_dut.seq_flush_valid === 1'b1 || u_dut.seq_reinit != '0) act_cycles.push_back(cycle);
    if (rule_on) begin
      rule_history[cycle] = rule_active;
      if (u_dut.csr_port_en !== rule_active) begin
        rule_faults++;
        if (rule_faults <= 5)
          fail($sformatf(
               "active port enables %b, the enable rule gives %b", u_dut.csr_port_en, rule_active));
      end

      // FLUSH_DONE set
      if (irq === 1'b1 && !rule_irq_high) begin
        for (int p = 0; p < RADIX; p++) begin
          if (!rule_running[p]) continue;
          rule_running[p] = 1'b0;
          rule_done[p] = 1'b1;
          rule_done_at[p] = cycle;
        end
      end
      rule_irq_high = irq === 1'b1;

      // Round boundary
      if (int'(u_dut.seq_phase) == RULE_SNAP_PHASE) begin
        if (rule_pending) begin
          rule_pending = 0;
          rule_apply(rule_shadow);
        end
        for (int p = 0; p < RADIX; p++) begin
          if (!rule_held[p] || !rule_done[p]) continue;
          rule_held[p] = 1'b0;
          rule_active[p] = 1'b1;
          rule_enable_at[p] = cycle;
        end
      end

      // A write is done at the end of its first access cycle
      if (psel && penable && pwrite && !rule_access_open) begin
        if (paddr == REG_CTRL && pstrb[0] && pwdata[0]) begin
          rule_pending = 1;
          rule_ctrl_write = cycle;
        end
        for (int k = 0; k < PORT_WORDS; k++) begin
          if (paddr != REG_PORT_EN0 + 4 * k) continue;
          rule_port_en_write = cycle;
          for (int b = 0; b < 32; b++) begin
            if (32 * k + b < RADIX && pstrb[b/8]) rule_shadow[32*k+b] = pwdata[b];
          end
        end
      end
      rule_access_open = psel && penable;
    end
  end
end

// PORT_EN_ACTIVE, checked against the rule over the cycles of the access
int active_reads_held = 0;

task automatic read_active(input int port, output bit value);
  logic [31:0] data;
  longint start;
  bit legal;
  start = cycle;
  reg_read(REG_PORT_EN_ACTIVE0 + 4 * (port / 32), data);
  value = data[port%32];
  legal = 0;
  for (longint c = start; c <= cycle; c++) begin
    if (rule_history.exists(c) && rule_history[c][port] === value) legal = 1;
  end
  if (!legal)
    fail($sformatf(
         "PORT_EN_ACTIVE bit %0d reads %0d in cycles %0d to %0d, the enable rule gives %0d",
         port,
         value,
         start,
         cycle,
         rule_active[port]
         ));
  if (!value && rule_held[port]) active_reads_held++;
endtask

task automatic write_enable_word(input int word, input logic [RADIX-1:0] enables);
  logic [127:0] words;
  words = '0;
  words[RADIX-1:0] = enables;
  reg_write(REG_PORT_EN0 + 4 * word, words[32*word+:32]);
endtask

// Partial packets of one source at one output, from the cells seen crossing
task automatic count_partial(input int src, input int out, output int count);
  count = 0;
  for (int c = 0; c < NUM_CLASSES; c++) begin
    for (int m = 0; m < 2; m++) begin
      int key;
      int split[$];
      key = u_sb.key_of(src, out, c, m);
      u_sb.crossed_split(key, split);
      foreach (split[i]) begin
        if (split[i] > 0 && split[i] < u_sb.pk_cells[u_sb.expect_q[key][i]]) count++;
      end
    end
  end
endtask

task automatic most_partial(input int src, output int out, output int count);
  out   = -1;
  count = 0;
  for (int o = 0; o < RADIX; o++) begin
    int n;
    if (o == src) continue;
    count_partial(src, o, n);
    if (n > count) begin
      count = n;
      out   = o;
    end
  end
endtask

// Short packets to the port from the other inputs in turn, and from the
// port whenever its source is idle, whether or not it is enabled
bit port_flow = 0;

task automatic run_port_flow(input int port);
  int k;
  k = 0;
  while (port_flow) begin
    int other;
    other = (port + 1 + k % (RADIX - 1)) % RADIX;
    send(other, urand_range(64, 2 * CELL_BYTES), port, k % NUM_CLASSES, -1, 0);
    if (src_backlog[port] + feed_q[port].size() == 0)
      send(port, urand_range(64, 2 * CELL_BYTES), other, (k + 1) % NUM_CLASSES, -1, 0);
    k++;
    repeat (3 * CELL_BEATS) @(posedge clk);
  end
endtask

// Scoreboard cycle of a testbench cycle
longint sb_offset = 0;

task automatic find_sb_offset();
  @(posedge clk);
  #1;
  sb_offset = cycle - 1 - u_sb.cycle;
endtask

// Outcome of the packets from and to the port by their first beat: dropped
// while the port is disabled, accepted and sent whole once it is enabled.
// Four cycles at each edge are left out for the skew of the ingress.
task automatic check_port_packets(input int port, input int first, input longint closed_from,
                                  input longint closed_to, input longint open_from);
  int closed_in;
  int closed_out;
  int open_in;
  int open_out;
  closed_in = 0;
  closed_out = 0;
  open_in = 0;
  open_out = 0;
  for (int n = first; n < u_sb.next_packet; n++) begin
    longint at;
    bit from_port;
    bit to_port;
    from_port = u_sb.pk_src[n] == port;
    to_port   = u_sb.pk_src[n] != port && !u_sb.pk_mc[n] && u_sb.pk_dest[n] == port;
    if (!from_port && !to_port) continue;
    at = u_sb.pk_first[n] + sb_offset;
    if (at >= closed_from + 4 && at <= closed_to - 4) begin
      if (u_sb.pk_state[n] != PACKET_DROPPED
          || u_sb.pk_det[n] != (from_port ? RSN_DISABLED : RSN_DEST))
        fail($sformatf(
             "packet %0d %s port %0d, first beat at cycle %0d, state %0d reason %0d while the port is disabled",
             n,
             from_port ? "from" : "to",
             port,
             at,
             u_sb.pk_state[n],
             u_sb.pk_det[n]
             ));
      if (from_port) closed_in++;
      else closed_out++;
    end else if (open_from >= 0 && at >= open_from + 4) begin
      if (u_sb.pk_state[n] == PACKET_DROPPED && (u_sb.pk_det[n] == RSN_DISABLED
          || u_sb.pk_det[n] == RSN_DEST))
        fail($sformatf(
             "packet %0d %s port %0d, first beat at cycle %0d, dropped for reason %0d after the enable",
             n,
             from_port ? "from" : "to",
             port,
             at,
             u_sb.pk_det[n]
             ));
      if (u_sb.pk_state[n] == PACKET_ACCEPTED) begin
        if (u_sb.pk_copies[n] != 0)
          fail($sformatf(
               "packet %0d %s port %0d after the enable did not leave",
               n,
               from_port ? "from" : "to",
               port
               ));
        if (from_port) open_in++;
        else open_out++;
      end
    end
  end
  $display(
      "tb: port %0d: %0d packets from it and %0d to it dropped while disabled, %0d and %0d delivered after the enable",
      port, closed_in, closed_out, open_in, open_out);
  if (closed_in == 0 || closed_out == 0)
    fail("no packet from or to the port arrived while it was disabled");
  if (open_from >= 0 && (open_in == 0 || open_out == 0))
    fail("no packet from or to the port was delivered after the enable");
endtask

// An enable applied while the port's flush runs, with traffic at every port.
// In mode next it is applied at the round boundary after the disable. In
// mode purge it is written and applied in the first round of the purges,
// while another output still purges partial packets of the port. In mode
// redisable a second disable follows it before FLUSH_DONE.
task automatic test_enable_held();
  string mode;
  int port;
  int quiet;
  int word;
  int first_packet;
  int most_out;
  int most;
  longint disable_at;
  longint act_expected;
  longint cleared_at;
  longint reopen_at;
  logic [RADIX-1:0] off;
  logic [RADIX-1:0] on;
  int waited;
  bit value;
  max_cycles = 3000000;
  if (!$value$plusargs("mode=%s", mode)) mode = "next";
  if (mode != "next" && mode != "purge" && mode != "redisable") begin
    fail($sformatf("no mode %s", mode));
    finish_test(0);
  end
  port = RADIX / 2 + 1;
  word = port / 32;
  find_sb_offset();
  rule_on = 1;
  reg_write(REG_IRQ_ENABLE, 1 << IRQ_FLUSH_DONE);
  random_groups(3);
  mc_pct  = 10;
  bad_pct = 0;
  min_gap = CELL_BEATS;
  max_gap = 4 * CELL_BEATS;
  for (int p = 0; p < RADIX; p++) sink_ready[p] = urand_range(60, 100);
  first_packet = u_sb.next_packet;

  // In mode purge the input after the port sends no background traffic, so
  // that its packet to the disabled port starts within the short disable
  quiet = mode == "purge" ? (port + 1) % RADIX : port;
  stop_traffic = 0;
  for (int p = 0; p < RADIX; p++) begin
    automatic int source = p;
    if (source == port || source == quiet) continue;
    fork
      gen_random(source, 1 << 30);
    join_none
  end
  #1;
  port_flow = 1;
  fork
    run_port_flow(port);
  join_none
  repeat (2000) @(posedge clk);

  // Partial packets of the port at the other outputs
  most_out = -1;
  most = 0;
  if (mode == "purge") begin
    longint start;
    for (int k = 0; k < 2; k++) begin
      for (int o = 0; o < RADIX; o++) begin
        if (o == port) continue;
        for (int c = 0; c < NUM_CLASSES; c++)
        send(port, urand_range(4 * CELL_BYTES, 10 * CELL_BYTES), o, c, -1, 0);
      end
    end
    start = cycle;
    while (most < 3 && cycle - start < 40000) begin
      @(posedge clk);
      most_partial(port, most_out, most);
    end
    $display("tb: cycle %0d: %0d partial packets of port %0d at output %0d", cycle, most, port,
             most_out);
  end

  // Disable, and in modes next and redisable the enable in the next round
  off = active_en;
  off[port] = 1'b0;
  on = active_en;
  write_enable_word(word, off);
  if (mode == "purge") begin
    reg_write(REG_CTRL, 32'h1);
  end else begin
    // The apply write's access comes two cycles before a round boundary
    @(posedge clk);
    while (int'(u_dut.seq_phase) != (RULE_SNAP_PHASE + 2 * CELL_BEATS - 5) % CELL_BEATS)
    @(posedge clk);
    reg_write(REG_CTRL, 32'h1);
    write_enable_word(word, on);
    reg_write(REG_CTRL, 32'h1);
    if (mode == "redisable") begin
      repeat (3) read_active(port, value);
      write_enable_word(word, off);
      reg_write(REG_CTRL, 32'h1);
    end
  end
  waited = 0;
  while (rule_disable_at[port] < 0 && waited < 40 * CELL_BEATS) begin
    @(posedge clk);
    waited++;
  end
  if (rule_disable_at[port] < 0) begin
    fail($sformatf("port %0d was not disabled", port));
    finish_test();
  end
  disable_at = rule_disable_at[port];
  active_en[port] = 1'b0;
  if (mode == "purge") send(quiet, 64, port, 0, -1, 0);

  // In mode purge the enable is written as the purges start and applied at
  // the next round boundary. Without another pass running, the port's pass
  // starts at the round boundary after the disable.
  if (mode == "purge") begin
    longint pass_start;
    pass_start = disable_at + CELL_BEATS;
    act_expected = pass_start + 1 + CELL_BEATS * ((2 * CELL_BEATS + RADIX + 14 + CELL_BEATS - 1)
        / CELL_BEATS);
    while (u_dut.seq_walk_valid !== 1'b1 && cycle < act_expected) @(posedge clk);
    most_partial(port, most_out, most);
    $display("tb: cycle %0d: %0d partial packets of port %0d at output %0d after the drain", cycle,
             most, port, most_out);
    while (cycle < act_expected - 2) @(posedge clk);
    write_enable_word(word, on);
    reg_write(REG_CTRL, 32'h1);
  end

  // PORT_EN_ACTIVE reads 0 until the rule enables the port
  while (rule_done_at[port] < 0 && cycle - disable_at < 40000) read_active(port, value);
  if (rule_done_at[port] < 0) begin
    fail($sformatf("port %0d: FLUSH_DONE not set after the disable", port));
    finish_test();
  end
  reg_write(REG_FLUSH_DONE0 + 4 * word, 1 << (port % 32));
  cleared_at = cycle;
  clear_flush_irq();
  $display(
      "tb: port %0d: disabled at cycle %0d, enable %s at %0d, second disable at %0d, FLUSH_DONE at %0d, pass strobe at %0d",
      port, disable_at, mode == "purge" ? "applied" : "held", rule_hold_at[port],
      rule_cancel_at[port], rule_done_at[port], flush_strobe_at[port]);

  // The case
  if (rule_hold_at[port] < 0 || rule_hold_at[port] >= rule_done_at[port])
    fail("the enable was not applied while the flush ran, the case is not reached");
  if (mode != "purge" && rule_hold_at[port] != disable_at + CELL_BEATS)
    fail($sformatf(
         "the enable was applied at cycle %0d, not in the round after the disable at %0d",
         rule_hold_at[port],
         disable_at
         ));
  if (mode == "purge") begin
    $display(
        "tb: pass strobe expected at cycle %0d, enable written at %0d, outputs purging at its apply %b",
        act_expected, rule_port_en_write, rule_hold_busy[port]);
    if (rule_port_en_write < flush_strobe_at[port] || rule_hold_busy[port] == '0)
      fail(
          "the enable was not written and applied while another output purged the port, the case is not reached");
  end
  if (mode == "redisable" && (rule_cancel_at[port] < 0 || rule_cancel_at[port] >= rule_done_at[port]))
    fail("the second disable was not applied while the enable was held, the case is not reached");

  // Enabled at the first round boundary from FLUSH_DONE on, or still disabled
  // after a second disable
  if (mode == "redisable") begin
    repeat (40) read_active(port, value);
    if (value) fail($sformatf("port %0d enabled after its held enable was cancelled", port));
    if (rule_enable_at[port] >= 0) fail("the enable rule enabled the port after the cancel");
  end else begin
    longint start;
    start = cycle;
    do read_active(port, value); while (!value && cycle - start < 40 * CELL_BEATS);
    if (!value) fail($sformatf("PORT_EN_ACTIVE of port %0d still 0 after FLUSH_DONE", port));
    $display("tb: port %0d enabled at the round boundary of cycle %0d, FLUSH_DONE cleared at %0d",
             port, rule_enable_at[port], cleared_at);
    active_en[port] = 1'b1;
    u_sb.set_port_en(active_en);
  end
  if (active_reads_held == 0) fail("PORT_EN_ACTIVE was not read while the enable was held");

  // Once the enables have left the rule, the traffic that follows only
  // repeats the failure
  if (rule_faults != 0) begin
    port_flow = 0;
    stop_background();
    finish_test(0);
  end

  // FLUSH_DONE is set once
  repeat (100 * CELL_BEATS) begin
    @(posedge clk);
    if (irq === 1'b1) begin
      fail($sformatf("port %0d: FLUSH_DONE set again", port));
      break;
    end
  end
  reg_expect(REG_FLUSH_DONE0 + 4 * word, 0, "FLUSH_DONE after the flush");
  if (flush_done_count[port] != 1 || flush_pulses[port] != 1)
    fail($sformatf(
         "port %0d: %0d flush strobes and %0d done pulses, one each expected",
         port,
         flush_pulses[port],
         flush_done_count[port]
         ));

  // Back again, and traffic both ways
  reopen_at = rule_enable_at[port];
  if (mode == "redisable") begin
    set_port_enables('1);
    reopen_at = rule_enable_at[port];
  end
  repeat (400 * CELL_BEATS) @(posedge clk);
  port_flow = 0;
  stop_background();
  both_ways(port, RADIX);
  drain_all(400000);
  for (int p = 0; p < RADIX; p++) sink_ready[p] = 100;
  check_port_packets(port, first_packet, disable_at,
                     mode == "redisable" ? reopen_at : rule_enable_at[port], reopen_at);
  finish_test();
endtask

// Cells of one source at one output, from the crossbar side: cells whose
// header carries ERR on some beat, the drops the output counts, the packets
// it sends and the cycles its purge flag is up
int err_out = -1;
int err_src = -1;
bit err_cell_open = 0;
bit err_cell_err = 0;
longint err_cell_start = 0;
longint err_arrivals[$];
longint err_plain[$];
longint err_drop_at[$];
longint err_sent_at[$];
longint err_busy_last = -1;

always @(posedge clk) begin
  if (rst_n && err_out >= 0) begin
    logic [HDR_W-1:0] header;
    header = u_dut.xb_eg_hdr[err_out*HDR_W+:HDR_W];
    if (err_cell_open && cycle >= err_cell_start + CELL_BEATS) begin
      if (err_cell_err) err_arrivals.push_back(err_cell_start);
      else err_plain.push_back(err_cell_start);
      err_cell_open = 0;
    end
    if (u_dut.xb_eg_valid[err_out] === 1'b1) begin
      if (u_dut.xb_eg_sop[err_out] === 1'b1 && header[HDR_SRC_W-1:0] == err_src) begin
        err_cell_open  = 1;
        err_cell_err   = 0;
        err_cell_start = cycle;
      end
      if (err_cell_open && header[HEADER_ERR_BIT] === 1'b1) err_cell_err = 1;
    end
    if (u_dut.egr_err_drop[err_out] === 1'b1) err_drop_at.push_back(cycle);
    if (m_axis_tvalid[err_out] && m_axis_tready[err_out] && m_axis_tlast[err_out])
      err_sent_at.push_back(cycle);
    if (u_dut.egr_flush_busy[err_out] === 1'b1) err_busy_last = cycle;
  end
end

function automatic int count_between(input longint events[$], input longint from, input longint to);
  int n;
  n = 0;
  foreach (events[k]) if (events[k] >= from && events[k] <= to) n++;
  return n;
endfunction

// A purge at an output B that receives a packet with ERR and sends a stored
// packet in every cell time. B's memory fills with single-cell packets
// behind its stalled sink until a class 1 first cell no longer fits, input A
// queues single-cell class 1 packets for B, and every word of A's data
// memory gets a double-bit error. Once the sink is released, A's packets
// reach B one per cell time and are dropped there. Port X, with partial
// packets at B, is then disabled, and its FLUSH_DONE must come within the
// bound of the passes.
task automatic test_purge_err();
  int out_b;
  int in_a;
  int in_c;
  int port;
  int backlog;
  int class_one;
  int first_cells;
  int second_cells;
  int need;
  int marked;
  int words;
  int first_packet;
  int deq_before;
  int waited;
  int partial_b;
  int most;
  int most_out;
  int own_partial;
  int passes;
  int pass_bound;
  int egr_bound;
  int bound;
  int slots;
  int full_slots;
  longint disable_at;
  longint act_at;
  longint done_at;
  longint window_end;
  logic [RADIX-1:0] off;
  max_cycles = 1000000;
  out_b = 2;
  in_a = 1;
  in_c = 3;
  port = RADIX - 3;
  class_one = 1 % NUM_CLASSES;
  if (!$value$plusargs("backlog=%d", backlog)) backlog = ING_CELLS - 16;
  first_cells = 16;
  second_cells = 16;
  rule_on = 1;
  reg_write(REG_IRQ_ENABLE, 1 << IRQ_FLUSH_DONE);

  // B fills until a class 1 first cell no longer fits
  sink_ready[out_b] = 0;
  waited = 0;
  while (u_matcher.credit_of(
      out_b
  ) >= MAX_PKT_CELLS - 8 && waited < 8 * EGR_CELLS * CELL_BEATS) begin
    if (src_backlog[in_c] + feed_q[in_c].size() < 2) send(in_c, 64, out_b, 0, -1, 0);
    @(posedge clk);
    waited++;
  end
  while (src_backlog[in_c] + feed_q[in_c].size() != 0) @(posedge clk);
  repeat (16 * CELL_BEATS) @(posedge clk);
  $display("tb: cycle %0d: output %0d holds %0d credits behind its stalled sink", cycle, out_b,
           u_matcher.credit_of(out_b));
  if (u_matcher.credit_of(out_b) > MAX_PKT_CELLS || queued_for(in_c, out_b) != 0)
    fail("the output was not filled, the case is not reached");

  // A's packets wait for room at B
  first_packet = u_sb.next_packet;
  deq_before   = deq_cells[in_a];
  for (int k = 0; k < backlog; k++) send(in_a, 64, out_b, class_one, -1, 0);
  while (src_backlog[in_a] + feed_q[in_a].size() != 0) @(posedge clk);
  repeat (16 * CELL_BEATS) @(posedge clk);
  marked = 0;
  for (int n = first_packet; n < u_sb.next_packet; n++) begin
    if (u_sb.pk_src[n] != in_a || u_sb.pk_state[n] != PACKET_ACCEPTED) continue;
    u_sb.expect_err_drop(n);
    marked++;
  end
  if (marked != backlog || deq_cells[in_a] != deq_before)
    fail($sformatf(
         "input %0d holds %0d of its %0d packets and sent %0d cells, the case is not reached",
         in_a,
         marked,
         backlog,
         deq_cells[in_a] - deq_before
         ));

  // Double-bit errors in every word of A's data memory
  reg_write(REG_IRQ_RAW, 32'h3f);
  reg_write(REG_ECC_UNCORR_LOG, 1 << 31);
  inject_all(in_a, MEM_DATA, memory_depth(MEM_DATA), 1);
  if (deq_cells[in_a] != deq_before)
    fail("a packet of the input left during the injection, the case is not reached");
  // Every 64-byte packet is read once, two beats to a data word
  words = marked * ((64 / BEAT_BYTES + 1) / 2);
  u_sb.expect_ecc(in_a, 1, words, words);

  // The sink is released, and A's packets follow as credit comes back.
  // Port X sends once every cell time has brought an ERR cell for a while
  // and the credit covers its packets besides A's next first cell.
  err_out = out_b;
  err_src = in_a;
  sink_ready[out_b] = 100;
  need = (ITERATIONS == 1 ? 2 : 1) * MAX_PKT_CELLS + first_cells + second_cells + 16;
  waited = 0;
  do begin
    repeat (CELL_BEATS) @(posedge clk);
    waited += CELL_BEATS;
  end while (!(count_between(
      err_arrivals, cycle - 17 * CELL_BEATS, cycle - CELL_BEATS - 1
  ) >= 16 && u_matcher.credit_of(
      out_b
  ) >= need) && waited < 4 * backlog * CELL_BEATS);
  $display("tb: cycle %0d: %0d ERR cells at output %0d in 16 cell times, %0d credits", cycle,
           count_between(err_arrivals, cycle - 17 * CELL_BEATS, cycle - CELL_BEATS - 1), out_b,
           u_matcher.credit_of(out_b));

  // X: a class 1 packet, then a class 0 packet that overtakes it at B
  send(port, first_cells * CELL_BYTES, out_b, class_one, -1, 0);
  send(port, second_cells * CELL_BYTES, out_b, 0, -1, 0);
  waited = 0;
  while (!(u_sb.crossed[u_sb.key_of(
      port, out_b, 0, 0
  )] > 0 && u_sb.crossed[u_sb.key_of(
      port, out_b, class_one, 0
  )] > 0) && waited < 200 * CELL_BEATS) begin
    @(posedge clk);
    waited++;
  end
  off = active_en;
  off[port] = 1'b0;
  write_enable_word(port / 32, off);
  reg_write(REG_CTRL, 32'h1);
  waited = 0;
  while (rule_disable_at[port] < 0 && waited < 40 * CELL_BEATS) begin
    @(posedge clk);
    waited++;
  end
  if (rule_disable_at[port] < 0) begin
    fail($sformatf("port %0d was not disabled", port));
    finish_test();
  end
  disable_at = rule_disable_at[port];
  active_en[port] = 1'b0;

  // Partial packets once the last cells of the port have crossed
  while (u_dut.seq_walk_valid !== 1'b1 && cycle - disable_at < 20000) @(posedge clk);
  count_partial(port, out_b, partial_b);
  most_partial(port, most_out, most);
  own_partial = 0;
  for (int s = 0; s < RADIX; s++) begin
    int n;
    count_partial(s, port, n);
    own_partial += n;
  end
  $display(
      "tb: cycle %0d: port %0d disabled at %0d, %0d partial packets of it at output %0d, at most %0d at an output, %0d at its own output",
      cycle, port, disable_at, partial_b, out_b, most, own_partial);
  if (partial_b < 2) fail("fewer than two partial packets at the output, the case is not reached");

  while (rule_done_at[port] < 0 && cycle - disable_at < 20000) @(posedge clk);
  done_at = rule_done_at[port];
  act_at  = flush_strobe_at[port];
  if (done_at < 0 || act_at < 0) begin
    fail($sformatf("port %0d: FLUSH_DONE not set within 20000 cycles of the disable", port));
    finish_test();
  end
  clear_flush_irq();

  // FLUSH_DONE against the bound of the passes
  passes = count_between(act_cycles, disable_at + 1, done_at);
  pass_bound = 7 + passes * (4 * CELL_BEATS + RADIX + 19 + 7 * most);
  egr_bound = 6 * CELL_BEATS + 2 * (RADIX + passes) + 4 * own_partial + 15;
  bound = pass_bound > egr_bound ? pass_bound : egr_bound;
  $display(
      "tb: port %0d: FLUSH_DONE %0d cycles after the apply, bound %0d (%0d pass, passes %0d, output %0d)",
      port, done_at - disable_at, bound, passes, pass_bound, egr_bound);
  if (passes != 1) fail($sformatf("%0d passes ended before FLUSH_DONE, one expected", passes));
  if (done_at - disable_at > bound)
    fail($sformatf(
         "port %0d: FLUSH_DONE came %0d cycles after the apply, the bound is %0d",
         port,
         done_at - disable_at,
         bound
         ));

  // The purge at B, and what B received, dropped and sent meanwhile
  window_end = act_at + 4 + 7 * partial_b;
  slots = 0;
  full_slots = 0;
  for (longint t = act_at; t + CELL_BEATS - 1 <= window_end; t += CELL_BEATS) begin
    slots++;
    if (count_between(
            err_arrivals, t, t + CELL_BEATS - 1
        ) != 0 && count_between(
            err_drop_at, t, t + CELL_BEATS - 1
        ) != 0 && count_between(
            err_sent_at, t, t + CELL_BEATS - 1
        ) != 0)
      full_slots++;
  end
  $display(
      "tb: purge strobe at %0d, output %0d purging until %0d, bound %0d: %0d of %0d cell times with an ERR cell, a drop and a packet sent",
      act_at, out_b, err_busy_last, window_end, full_slots, slots);
  $display(
      "tb: from the strobe to FLUSH_DONE: %0d ERR cells, %0d other cells of input %0d, %0d drops, %0d packets sent",
      count_between(err_arrivals, act_at, done_at), count_between(err_plain, act_at, done_at), in_a,
      count_between(err_drop_at, act_at, done_at), count_between(err_sent_at, act_at, done_at));
  if (slots == 0 || full_slots != slots)
    fail(
        "not every cell time of the purge brought an ERR drop and a packet sent, the case is not reached");
  if (err_busy_last >= window_end)
    fail($sformatf(
         "output %0d purged until cycle %0d, the bound for %0d partial packets is %0d",
         out_b,
         err_busy_last,
         partial_b,
         window_end
         ));

  // Every broken packet dropped, and the port back
  drain_all(400000);
  $display("tb: output %0d dropped %0d packets for ERR, %0d were broken", out_b,
           u_sb.err_drops[out_b], marked);
  if (u_sb.err_drops[out_b] != marked)
    fail($sformatf("%0d of %0d broken packets dropped", u_sb.err_drops[out_b], marked));
  err_out = -1;
  set_port_enables('1);
  both_ways(port, RADIX);
  drain_all(200000);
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
    "enable_held": test_enable_held();
    "purge_err": test_purge_err();
    default: run_rule_case();
  endcase
endtask
