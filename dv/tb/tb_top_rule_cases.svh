// Top-level cases of the scheduling, purge and group-write rules

// Drop counters the scoreboard keeps per input
localparam int DROP_REASONS = 10;

// Snapshot phase, in which the apply and a group table write take place
localparam int SNAP_PHASE_TB = 2 * ITERATIONS - 1;

// Packets seen at one output, in the order their first beats leave
int order_out = -1;
bit order_in_packet = 0;
int order_src[$];
int order_cls[$];
bit order_mc[$];

// Packets sent and delivered per input, class and cast, at that output
int flow_sent[RADIX][8][2];
int flow_done[RADIX][8][2];

initial begin
  for (int p = 0; p < RADIX; p++) begin
    for (int c = 0; c < 8; c++) begin
      for (int m = 0; m < 2; m++) begin
        flow_sent[p][c][m] = 0;
        flow_done[p][c][m] = 0;
      end
    end
  end
end

always @(posedge clk) begin
  if (rst_n && order_out >= 0) begin
    if (m_axis_tvalid[order_out] && m_axis_tready[order_out]) begin
      int src;
      int cls;
      bit mc;
      src = int'(m_axis_tdest[order_out*8+:8]);
      cls = int'(m_axis_tuser[order_out*4+:3]);
      mc  = m_axis_tuser[order_out*4+3];
      if (!order_in_packet) begin
        order_src.push_back(src);
        order_cls.push_back(cls);
        order_mc.push_back(mc);
      end
      if (m_axis_tlast[order_out] && src < RADIX) flow_done[src][cls][mc]++;
      order_in_packet <= !m_axis_tlast[order_out];
    end
  end
end

function automatic int flow_queued(input int src, input int cls, input bit mc);
  return flow_sent[src][cls][mc] - flow_done[src][cls][mc];
endfunction

// One packet of a flow to that output, unicast or to a group
task automatic send_flow(input int src, input int bytes, input int cls, input bit mc,
                         input int group);
  send(src, bytes, mc ? 256 + group : order_out, cls, -1, 0);
  flow_sent[src][cls][mc]++;
endtask

task automatic clear_order();
  order_src.delete();
  order_cls.delete();
  order_mc.delete();
endtask

// Windows of RADIX consecutive entries, each to hold every input once
function automatic int bad_input_windows(input int sources[$], input int first, input string what);
  int bad;
  bad = 0;
  for (int i = first; i + RADIX <= sources.size(); i++) begin
    bit seen[RADIX];
    bit ok;
    ok = 1;
    for (int p = 0; p < RADIX; p++) seen[p] = 0;
    for (int j = i; j < i + RADIX; j++) begin
      if (sources[j] >= RADIX || seen[sources[j]]) ok = 0;
      else seen[sources[j]] = 1;
    end
    if (!ok) begin
      bad++;
      if (bad <= 3) begin
        string text;
        text = "";
        for (int j = i; j < i + RADIX && j < i + 16; j++)
        text = {text, $sformatf(" %0d", sources[j])};
        $display("ERROR: tb: %s cells %0d to %0d at output %0d are not one from each input:%s",
                 what, i, i + RADIX - 1, order_out, text);
      end
    end
  end
  return bad;
endfunction

// Fairness and the cast turn at ITERATIONS 1, unicast alone, then both casts
// in class 0 and in class 1
task automatic test_dr_fair();
  int depth;
  int warm;
  int cells;
  int bad;
  if (!$value$plusargs("depth=%d", depth)) depth = 3;
  if (!$value$plusargs("warm=%d", warm)) warm = 4 * RADIX;
  if (!$value$plusargs("cells=%d", cells)) cells = 16 * RADIX;
  max_cycles = 3 * (warm + cells + 200) * CELL_BEATS * 4 + 40000;
  order_out  = 0;
  set_group_table(1, 1 << order_out);

  for (int phase = 0; phase < 3; phase++) begin
    bit with_mc;
    int cls;
    int uc_src[$];
    int mc_src[$];
    int turn_breaks;
    with_mc = phase != 0;
    cls = (phase == 2) ? 1 : 0;
    clear_order();

    // Keep every flow topped up until enough cells have left
    while (order_src.size() < warm + cells) begin
      for (int p = 0; p < RADIX; p++) begin
        if (src_backlog[p] + feed_q[p].size() != 0) continue;
        if (flow_queued(p, cls, 0) < depth) send_flow(p, CELL_BYTES, cls, 0, 0);
        else if (with_mc && flow_queued(p, cls, 1) < depth) send_flow(p, CELL_BYTES, cls, 1, 1);
      end
      @(posedge clk);
    end

    // Per cast rotation, and the turn between casts
    turn_breaks = 0;
    for (int k = warm; k < order_src.size(); k++) begin
      if (order_cls[k] != cls) begin
        fail($sformatf(
             "cell %0d at output %0d is of class %0d, expected %0d", k, order_out, order_cls[k], cls
             ));
        break;
      end
      if (order_mc[k]) mc_src.push_back(order_src[k]);
      else uc_src.push_back(order_src[k]);
      if (with_mc && k > warm && order_mc[k] == order_mc[k-1]) turn_breaks++;
    end
    bad = bad_input_windows(uc_src, 0, "unicast");
    if (with_mc) bad += bad_input_windows(mc_src, 0, "multicast");
    $display(
        "tb: phase %0d (class %0d, %s): %0d unicast and %0d multicast cells checked, %0d bad windows, %0d cast repeats",
        phase, cls, with_mc ? "both casts" : "unicast", uc_src.size(), mc_src.size(), bad,
        turn_breaks);
    if (bad != 0) fail($sformatf("phase %0d: %0d windows break the rotation", phase, bad));
    if (turn_breaks != 0)
      fail($sformatf("phase %0d: the cast turn repeated a cast %0d times", phase, turn_breaks));
    if (with_mc && (mc_src.size() < cells / 3 || uc_src.size() < cells / 3))
      fail($sformatf("phase %0d: the casts did not both saturate the output", phase));
    drain(100000);
  end
  finish_test();
endtask

// A jumbo accepted in iteration K-1 or K, then a second one at the same
// output with room for one only. Both jumbos have one length so that one
// snapshot sees them together. In every fourth burst the class 0 background
// leaves output 0 out, so that the output also grants in iteration 1.
task automatic test_dr_jumbo_last2();
  int bursts;
  int jumbo_cells;
  int need_late;
  int first_a;
  int first_b;
  int background_first;
  int background_outputs;
  bit background_quiet;
  int quiet_every;
  bit last_needed;
  if (!$value$plusargs("bursts=%d", bursts)) bursts = 40;
  last_needed = !$test$plusargs("no_last");
  if (!$value$plusargs("quiet_every=%d", quiet_every)) quiet_every = 4;
  if (!$value$plusargs("need_late=%d", need_late)) need_late = 1;
  if (!$value$plusargs("bg_first=%d", background_first)) background_first = 3;
  if (!$value$plusargs("bg_outs=%d", background_outputs)) background_outputs = RADIX;
  max_cycles  = bursts * MAX_PKT_CELLS * CELL_BEATS * 40 + 200000;
  jumbo_cells = (EGR_CELLS - MAX_PKT_CELLS) / 2 + 1;
  if (jumbo_cells > MAX_PKT_CELLS) begin
    fail($sformatf(
         "MAX_PKT_CELLS %0d is too small for two jumbos to overrun EGR_CELLS %0d",
         MAX_PKT_CELLS,
         EGR_CELLS
         ));
    finish_test(0);
  end
  order_out = 0;
  watch_out = 0;
  first_a = 1;
  first_b = 2;
  background_quiet = 0;
  stop_traffic = 0;

  // Class 0 single cells from the other inputs
  for (int p = background_first; p < RADIX; p++) begin
    automatic int port = p;
    fork
      begin
        generators_running++;
        while (!stop_traffic) begin
          if (src_backlog[port] + feed_q[port].size() < 2)
            send(port, urand_range(64, CELL_BYTES),
                 background_quiet ? 1 + $urandom % (background_outputs - 1) :
                 $urandom % background_outputs,
                 0, -1, 0);
          @(posedge clk);
        end
        generators_running--;
      end
    join_none
  end

  for (int burst = 0; burst < bursts; burst++) begin
    int cls_a;
    int cls_b;
    int waited;
    int cells;
    cls_a = 1 + burst % 2;
    cls_b = 1 + (burst / 2) % 2;
    cells = urand_range(jumbo_cells, MAX_PKT_CELLS);
    background_quiet = quiet_every != 0 && burst % quiet_every == quiet_every - 1;
    if (background_quiet) begin
      int queued;
      waited = 0;
      do begin
        queued = 0;
        for (int p = background_first; p < RADIX; p++) queued += queued_for(p, order_out);
        repeat (CELL_BEATS) @(posedge clk);
        waited += CELL_BEATS;
      end while (queued != 0 && waited < 40 * ING_CELLS * CELL_BEATS);
    end
    send_flow(first_a, cells * CELL_BYTES, cls_a, 0, 0);
    send_flow(first_b, cells * CELL_BYTES, cls_b, 0, 0);
    waited = 0;
    while ((flow_queued(
        first_a, cls_a, 0
    ) != 0 || flow_queued(
        first_b, cls_b, 0
    ) != 0) && waited < 100 * MAX_PKT_CELLS * CELL_BEATS) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= 100 * MAX_PKT_CELLS * CELL_BEATS) begin
      fail($sformatf("burst %0d: the two jumbos did not leave output %0d", burst, order_out));
      break;
    end
  end
  stop_traffic = 1;
  wait_generators();
  stop_traffic = 0;
  drain(200000);

  for (int k = 1; k <= ITERATIONS; k++) begin
    $display(
        "tb: %0d jumbo first cells kept back after one accepted at their output in iteration %0d",
        u_matcher.first_blocks_after[k], k);
  end
  for (
      int k = (ITERATIONS > 1 ? ITERATIONS - 1 : 1);
      k <= (last_needed ? ITERATIONS : ITERATIONS - 1);
      k++
  ) begin
    if (u_matcher.first_blocks_after[k] < need_late)
      fail($sformatf("no jumbo was kept back after one accepted in iteration %0d", k));
  end
  finish_test();
endtask

// An admission decided in the cycle before a snapshot and a class 0 jumbo
// that the snapshot sees first, at one output with credit for one of them.
// The multicast packet is pushed at a sweep of offsets from the jumbo.
task automatic test_dr_adm_jumbo();
  int offsets;
  int filler;
  int jumbo_in;
  int mc_in;
  int fill_cells;
  int jumbo_cells;
  int mc_cells;
  if (!$value$plusargs("offsets=%d", offsets)) offsets = 3 * CELL_BEATS;
  max_cycles = offsets * (EGR_CELLS + 4 * MAX_PKT_CELLS) * CELL_BEATS * 4 + 200000;
  filler = 3;
  jumbo_in = 1;
  mc_in = 2;
  order_out = 0;
  watch_out = 0;
  set_group_table(1, 1 << order_out);

  // Room for the larger of the two, not for both
  jumbo_cells = MAX_PKT_CELLS;
  mc_cells = MAX_PKT_CELLS - 2;
  fill_cells = EGR_CELLS - jumbo_cells - mc_cells / 2;

  for (int offset = 0; offset < offsets; offset++) begin
    int waited;
    sink_ready[order_out] = 0;
    for (int k = 0; k < fill_cells; k++) send(filler, CELL_BYTES, order_out, 1, -1, 0);
    while (src_backlog[filler] + feed_q[filler].size() != 0) @(posedge clk);
    repeat (8 * CELL_BEATS) @(posedge clk);

    // The jumbo's last beat is some cycles after the multicast one's
    wait_phase(0);
    $display("tb: cycle %0d: offset %0d, credit of output %0d at %0d", cycle, offset, order_out,
             u_matcher.credit_of(order_out));
    fork
      send_flow(jumbo_in, jumbo_cells * CELL_BYTES, 0, 0, 0);
      begin
        repeat (jumbo_cells * CELL_BEATS - mc_cells * CELL_BEATS - CELL_BEATS + offset)
        @(posedge clk);
        send_flow(mc_in, mc_cells * CELL_BYTES, 0, 1, 1);
      end
    join
    repeat ((jumbo_cells + 8) * CELL_BEATS) @(posedge clk);

    sink_ready[order_out] = 100;
    waited = 0;
    while ((flow_queued(
        jumbo_in, 0, 0
    ) != 0 || flow_queued(
        mc_in, 0, 1
    ) != 0) && waited < 200 * MAX_PKT_CELLS * CELL_BEATS) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= 200 * MAX_PKT_CELLS * CELL_BEATS) begin
      fail($sformatf("offset %0d: the jumbo and the multicast packet did not leave", offset));
      break;
    end
    drain(100000);
  end
  $display("tb: %0d class 0 first cells kept back by an admission in the cycle before the snapshot",
           u_matcher.adm_blocks);
  if (u_matcher.adm_blocks == 0)
    fail("no jumbo was kept back by an admission in the cycle before the snapshot");
  finish_test();
endtask

// Weighted round-robin state of one output, as the class weight rule gives it
typedef struct {
  int fav;
  int wcnt;
} wrr_state_t;

function automatic int weight_reg(input int cls, input int weight_one, input int weight_two);
  int weight;
  weight = (cls == 1) ? weight_one : (cls == 2) ? weight_two : 1;
  return (weight == 0) ? 1 : weight;
endfunction

function automatic wrr_state_t wrr_after(input wrr_state_t state, input int cls,
                                         input int weight_one, input int weight_two);
  wrr_state_t next;
  next = state;
  if (cls == 0 || NUM_CLASSES < 2) return next;
  if (cls == next.fav) begin
    next.wcnt--;
  end else begin
    next.fav  = cls;
    next.wcnt = weight_reg(cls, weight_one, weight_two) - 1;
  end
  if (next.wcnt == 0) begin
    next.fav  = (cls == NUM_CLASSES - 1) ? 1 : cls + 1;
    next.wcnt = weight_reg(next.fav, weight_one, weight_two);
  end
  return next;
endfunction

// Of classes 1 and 2, the one ranked first from the favored class on
function automatic int wrr_pick(input wrr_state_t state);
  int position_one;
  int position_two;
  position_one = (1 - state.fav + NUM_CLASSES - 1) % (NUM_CLASSES - 1);
  position_two = (2 - state.fav + NUM_CLASSES - 1) % (NUM_CLASSES - 1);
  return (position_one < position_two) ? 1 : 2;
endfunction

// Class weights at one output saturated by classes 1 and 2. The rule runs
// beside the design from the classes served in the warm-up. With one
// iteration it ranks by the state before the last match, the stated lag.
task automatic test_dr_wrr();
  int weight_one;
  int weight_two;
  int window;
  int warm;
  int depth;
  int class_one;
  int expected_one;
  int wrong;
  wrr_state_t now;
  wrr_state_t earlier;
  wrr_state_t alone;
  wrr_state_t alone_earlier;
  if (!$value$plusargs("w1=%d", weight_one)) weight_one = 3;
  if (!$value$plusargs("w2=%d", weight_two)) weight_two = 1;
  if (!$value$plusargs("window=%d", window)) window = 240;
  if (!$value$plusargs("warm=%d", warm)) warm = 4 * RADIX;
  if (!$value$plusargs("depth=%d", depth)) depth = 2;
  max_cycles = (warm + window + 200) * CELL_BEATS * 4 + 40000;
  if (NUM_CLASSES < 3) begin
    fail("the weight test needs classes 1 and 2");
    finish_test(0);
  end
  reg_write(REG_WEIGHT0 + 4 * 1, weight_one);
  reg_write(REG_WEIGHT0 + 4 * 2, weight_two);
  apply_config();
  order_out = 0;
  clear_order();

  while (order_src.size() < warm + window) begin
    for (int p = 0; p < RADIX; p++) begin
      if (src_backlog[p] + feed_q[p].size() != 0) continue;
      if (flow_queued(p, 1, 0) < depth) send_flow(p, CELL_BYTES, 1, 0, 0);
      else if (flow_queued(p, 2, 0) < depth) send_flow(p, CELL_BYTES, 2, 0, 0);
    end
    @(posedge clk);
  end

  // State after reset, then after every class served in the warm-up.
  // The weights were applied before the first match.
  now.fav  = 1;
  now.wcnt = 1;
  earlier  = now;
  for (int k = 0; k < warm; k++) begin
    earlier = now;
    now = wrr_after(now, order_cls[k], weight_one, weight_two);
  end
  alone = now;
  alone_earlier = earlier;

  // Each cell against the rule, and the rule run alone for the share
  class_one = 0;
  expected_one = 0;
  wrong = 0;
  for (int k = warm; k < warm + window; k++) begin
    int predicted;
    int lone;
    predicted = wrr_pick((ITERATIONS == 1) ? earlier : now);
    if (order_cls[k] != 1 && order_cls[k] != 2)
      fail($sformatf("cell %0d at output 0 is of class %0d", k, order_cls[k]));
    if (order_cls[k] != predicted) begin
      wrong++;
      if (wrong <= 3) begin
        string text;
        text = "";
        for (int j = k - 5; j <= k; j++) text = {text, $sformatf(" %0d", order_cls[j])};
        $display(
            "ERROR: tb: cell %0d is of class %0d, the weights rank class %0d first (classes up to it:%s)",
            k, order_cls[k], predicted, text);
      end
    end
    if (order_cls[k] == 1) class_one++;
    earlier = now;
    now = wrr_after(now, order_cls[k], weight_one, weight_two);
    lone = wrr_pick((ITERATIONS == 1) ? alone_earlier : alone);
    if (lone == 1) expected_one++;
    alone_earlier = alone;
    alone = wrr_after(alone, lone, weight_one, weight_two);
  end
  $display(
      "tb: weights %0d:%0d at %0d iteration%s, class 1 took %0d of %0d cells, the rule gives %0d, %0d cells out of order",
      weight_one, weight_two, ITERATIONS, (ITERATIONS == 1) ? "" : "s", class_one, window,
      expected_one, wrong);
  if (class_one != expected_one)
    fail($sformatf(
         "class 1 took %0d of %0d cells, the weights give %0d", class_one, window, expected_one));
  if (wrong != 0) fail($sformatf("%0d cells break the order of the weights", wrong));
  drain(100000);
  finish_test();
endtask

// Purge and re-enable. We follow the port's packets at every output from the
// arrivals, and note when each output's purge of it ends, when its FLUSH_DONE
// comes and when its first new cell reaches each output.
localparam int HEADER_CLASS_LSB = 8;
localparam int HEADER_MC_BIT = 11;

int purged_port = -1;
bit purged_open[RADIX][8][2];
int purged_len[RADIX][8][2];
int purged_cells[RADIX][8][2];
int purged_partial[RADIX];
longint purged_strobe = -1;
longint purged_end[RADIX];
longint purged_done = -1;
longint purged_enabled = -1;
longint purged_first[RADIX];

always @(posedge clk) begin
  if (rst_n && purged_port >= 0) begin
    for (int o = 0; o < RADIX; o++) begin
      if (u_dut.xb_eg_valid[o] === 1'b1 && u_dut.xb_eg_sop[o] === 1'b1) begin
        logic [HDR_W-1:0] header;
        int cls;
        int mc;
        header = u_dut.xb_eg_hdr[o*HDR_W+:HDR_W];
        cls = int'(header[HEADER_CLASS_LSB+:3]);
        mc = int'(header[HEADER_MC_BIT]);
        if (int'(header[HDR_SRC_W-1:0]) == purged_port && cls < NUM_CLASSES) begin
          if (header[HEADER_FIRST_BIT]) begin
            purged_len[o][cls][mc]   = int'(header[HEADER_LEN_LSB+:HEADER_LEN_W]);
            purged_cells[o][cls][mc] = 1;
            purged_open[o][cls][mc]  = purged_len[o][cls][mc] > 1;
          end else if (purged_open[o][cls][mc]) begin
            purged_cells[o][cls][mc]++;
            purged_open[o][cls][mc] = purged_cells[o][cls][mc] < purged_len[o][cls][mc];
          end
          if (purged_enabled >= 0 && purged_first[o] < 0) purged_first[o] = cycle;
        end
      end
      if (purged_strobe >= 0 && cycle > purged_strobe && purged_end[o] < 0 &&
          u_dut.egr_flush_busy[o] !== 1'b1)
        purged_end[o] = cycle;
    end

    if (u_dut.seq_purge_valid === 1'b1 && int'(u_dut.seq_purge_src) == purged_port) begin
      purged_strobe = cycle;
      for (int o = 0; o < RADIX; o++) begin
        purged_partial[o] = 0;
        purged_end[o] = -1;
        for (int c = 0; c < NUM_CLASSES; c++) begin
          for (int m = 0; m < 2; m++) begin
            purged_partial[o] += purged_open[o][c][m];
            purged_open[o][c][m] = 0;
          end
        end
      end
    end
    if (u_dut.seq_flush_done[purged_port] === 1'b1) purged_done = cycle;
  end
end

// A port enabled again as soon as FLUSH_DONE is seen, then sending to every
// output at once. A helper port disabled one apply earlier is served first,
// so the port's own output is idle by its strobes and the end of its pass,
// which waits for the purges of its partial packets at the other outputs,
// sets FLUSH_DONE. The enables sit in the shadow before the flag, so only
// the apply is written then.
task automatic test_purge_reenable();
  int port;
  int helper;
  int rounds;
  int word;
  bit poll;
  logic [RADIX-1:0] others;
  int reached;
  max_cycles = 4000000;
  poll = $test$plusargs("poll");
  if (!$value$plusargs("rounds=%d", rounds)) rounds = 3;
  port = RADIX / 2 - 1;
  helper = port - 1;
  word = port / 32;
  others = '1;
  others[port] = 1'b0;
  others[helper] = 1'b0;
  write_group(1, others);
  reg_write(REG_IRQ_ENABLE, 1 << IRQ_FLUSH_DONE);
  for (int p = 0; p < RADIX; p++) sink_ready[p] = 100;
  purged_port = port;
  reached = 0;

  for (int round = 0; round < rounds; round++) begin
    logic [31:0] data;
    logic [127:0] en_words;
    longint seen_at;
    longint last_end;
    int drops_before;
    int drops_after;
    int held;
    int most;
    int first_after;

    purged_enabled = -1;
    purged_strobe  = -1;
    for (int o = 0; o < RADIX; o++) purged_first[o] = -1;

    // The port's packets in every class and cast to every other output, the
    // higher classes first, so that class 0 and lane 0 cut into them. The
    // port's source is empty before the disable, so nothing old follows the
    // enable.
    for (int c = NUM_CLASSES - 1; c >= 0; c--) begin
      for (int o = 0; o < RADIX; o++)
      if (others[o]) send(port, urand_range(4 * CELL_BYTES, 8 * CELL_BYTES), o, c);
      if (c <= 1) send(port, urand_range(6 * CELL_BYTES, 10 * CELL_BYTES), 256 + 1, c);
    end
    for (int p = 0; p < RADIX; p++) begin
      if (!others[p]) continue;
      for (int n = 0; n < 6; n++) begin
        int o;
        do o = $urandom % RADIX; while (!others[o]);
        send(p, urand_range(2 * CELL_BYTES, 8 * CELL_BYTES), o, (p + n) % NUM_CLASSES);
      end
    end
    while (src_backlog[port] + feed_q[port].size() != 0) @(posedge clk);

    // Helper first, then the port
    en_words = '0;
    en_words[helper] = 1'b1;
    disable_ports(en_words[RADIX-1:0]);
    en_words[port] = 1'b1;
    disable_ports(en_words[RADIX-1:0]);
    en_words = '0;
    en_words[RADIX-1:0] = active_en;
    en_words[port] = 1'b1;
    en_words[helper] = 1'b1;
    reg_write(REG_PORT_EN0 + 4 * word, en_words[32*word+:32]);
    do reg_read(REG_FLUSH_DONE0 + 4 * word, data); while (!data[helper%32] && cycle < max_cycles);
    reg_write(REG_FLUSH_DONE0 + 4 * word, 1 << (helper % 32));
    clear_flush_irq();

    // Apply as soon as the port's FLUSH_DONE is seen
    if (poll) begin
      do reg_read(REG_FLUSH_DONE0 + 4 * word, data); while (!data[port%32] && cycle < max_cycles);
    end else begin
      while (irq !== 1'b1) @(posedge clk);
    end
    seen_at = cycle;
    reg_write(REG_CTRL, 32'h1);
    while (u_dut.csr_port_en[port] !== 1'b1) @(posedge clk);
    purged_enabled = cycle;
    active_en[port] = 1'b1;
    active_en[helper] = 1'b1;

    // Every output at once from the port, and the port's own output from
    // every other input
    drops_before = 0;
    for (int p = 0; p < RADIX; p++)
    for (int r = 0; r < DROP_REASONS; r++) drops_before += u_sb.drop_cnt[p][r];
    for (int c = 0; c < NUM_CLASSES; c++) begin
      for (int o = 0; o < RADIX; o++) if (o != port) send(port, 64, o, c);
    end
    for (int p = 0; p < RADIX; p++)
    if (p != port) send(p, urand_range(64, 4 * CELL_BYTES), port, p % NUM_CLASSES);
    reg_write(REG_FLUSH_DONE0 + 4 * word, 1 << (port % 32));
    clear_flush_irq();
    repeat (16 * CELL_BEATS) @(posedge clk);

    // The case: partial packets of the port at two or more outputs that its
    // pass waits for, whose purges end after the port's own output is idle
    held = 0;
    most = 0;
    last_end = -1;
    first_after = -1;
    for (int o = 0; o < RADIX; o++) begin
      if (!others[o] || purged_partial[o] == 0) continue;
      held++;
      if (purged_partial[o] > most) most = purged_partial[o];
      if (purged_end[o] > last_end) last_end = purged_end[o];
      if (purged_first[o] >= 0 && (first_after < 0 || purged_first[o] - purged_done < first_after))
        first_after = int'(purged_first[o] - purged_done);
    end
    $display(
        "tb: round %0d: %0d outputs held up to %0d partial packets of input %0d at its strobes (cycle %0d), their purges ended %0d cycles after, own output %0d",
        round, held, most, port, purged_strobe, last_end - purged_strobe,
        purged_end[port] - purged_strobe);
    $display(
        "tb: round %0d: FLUSH_DONE %0d cycles after the strobes, seen at %0d, port enabled %0d cycles after the done, first new cell at those outputs %0d cycles after the done",
        round, purged_done - purged_strobe, seen_at, purged_enabled - purged_done, first_after);
    if (held >= 2 && purged_end[port] < last_end) reached++;
    else fail($sformatf("round %0d: case not reached", round));

    // Each new packet is accepted and leaves whole, exactly once
    drain(400000);
    drops_after = 0;
    for (int p = 0; p < RADIX; p++)
    for (int r = 0; r < DROP_REASONS; r++) drops_after += u_sb.drop_cnt[p][r];
    if (drops_after != drops_before)
      fail($sformatf(
           "round %0d: %0d packets dropped after the enable", round, drops_after - drops_before));
  end
  $display("tb: %0d of %0d rounds reached the case", reached, rounds);
  finish_test();
endtask

// Group table write bound. An entry is written in the first apply cycle
// after the write's access, or the next one when the first directly follows
// the access. An admission is shown three cycles after its table read.
localparam int GROUP_READ_TO_SHOWN = 3;
bit group_timed[256];
longint group_old_until[256];
longint group_new_from[256];
longint grp_access_cycle = -1;
int grp_access_phase = 0;
bit grp_access_open = 0;
int timed_old = 0;
int timed_new = 0;
int timed_either = 0;
int group_write_late = 0;

initial for (int g = 0; g < 256; g++) group_timed[g] = 0;

always @(posedge clk) begin
  if (rst_n) begin
    if (psel && penable && pwrite && paddr == REG_GRP_CTRL && !grp_access_open) begin
      grp_access_cycle <= cycle;
      grp_access_phase <= int'(u_dut.seq_phase);
    end
    grp_access_open <= psel && penable;
  end
end

task automatic timed_admission(input int group, input int n, input logic [RADIX-1:0] fanout);
  logic [RADIX-1:0] old_set;
  logic [RADIX-1:0] new_set;
  old_set = group_now[group] & active_en;
  new_set = group_next[group] & active_en;
  if (cycle >= group_new_from[group]) begin
    timed_new++;
    if (fanout != new_set && old_set != new_set)
      fail($sformatf(
           "packet %0d admitted to %h at cycle %0d, group %0d holds %h from cycle %0d",
           n,
           fanout,
           cycle,
           group,
           new_set,
           group_new_from[group]
           ));
    group_now[group] = group_next[group];
    group_pending[group] = 0;
    group_new_seen[group] = 0;
  end else if (cycle <= group_old_until[group]) begin
    timed_old++;
    if (fanout != old_set && old_set != new_set)
      fail($sformatf(
           "packet %0d admitted to %h at cycle %0d, group %0d holds %h until cycle %0d",
           n,
           fanout,
           cycle,
           group,
           old_set,
           group_old_until[group]
           ));
  end else begin
    timed_either++;
  end
endtask

// Write an entry and check BUSY against the bound
task automatic rewrite_group_timed(input int group, input logic [RADIX-1:0] members);
  logic [127:0] words;
  logic [31:0] ctrl;
  longint access;
  longint first_apply;
  longint last_apply_allowed;
  int offset;
  words = '0;
  words[RADIX-1:0] = members;
  reg_write(REG_GRP_INDEX, group);
  for (int k = 0; k < 4; k++) reg_write(REG_GRP_DATA0 + 4 * k, words[k*32+:32]);

  // Old set until the write is placed, then the window of the rule
  group_next[group] = members;
  group_new_seen[group] = 0;
  group_done[group] = -1;
  group_request[group] = cycle;
  group_old_until[group] = 64'h7fff_ffff_ffff_ffff;
  group_new_from[group] = 64'h7fff_ffff_ffff_ffff;
  group_timed[group] = 1;
  group_pending[group] = 1;
  u_sb.set_group(group, members);
  reg_write(REG_GRP_CTRL, 32'h1);
  access = grp_access_cycle;
  offset = (SNAP_PHASE_TB - grp_access_phase + CELL_BEATS) % CELL_BEATS;
  if (offset == 0) offset = CELL_BEATS;
  first_apply = access + offset;
  last_apply_allowed = (offset == 1) ? first_apply + CELL_BEATS : first_apply;
  group_old_until[group] = first_apply + GROUP_READ_TO_SHOWN - 1;
  group_new_from[group] = last_apply_allowed + GROUP_READ_TO_SHOWN + 1;

  // BUSY is clear in every read that starts after the latest write cycle
  do begin
    longint started;
    started = cycle;
    reg_read(REG_GRP_CTRL, ctrl);
    if (ctrl[31] && started > last_apply_allowed + 1) begin
      group_write_late++;
      if (group_write_late <= 3)
        fail($sformatf(
             "group %0d: BUSY still set at cycle %0d, the write was due by cycle %0d (access at %0d)",
             group,
             started,
             last_apply_allowed,
             access
             ));
    end
  end while (ctrl[31] && cycle - access < 100000);
  group_done[group] = cycle;
  if (cycle - access > worst_group_write) worst_group_write = cycle - access;
endtask

// Group entries rewritten under saturating multicast, each checked against
// the write bound, and every admission against the entry the rule gives it
task automatic test_group_write_bound();
  int packets;
  int rewrites;
  if (!$value$plusargs("pkts=%d", packets)) packets = 40;
  if (!$value$plusargs("rewrites=%d", rewrites)) rewrites = 24;
  max_cycles = packets * (MAX_PKT_BYTES / BEAT_BYTES) * 4 + 300000;
  bad_pct = 0;
  mc_pct = 85;
  min_gap = 0;
  max_gap = 2;
  adm_check = 1;
  random_groups(3);

  // On a quiet block first, at every phase of the access
  for (int k = 0; k < CELL_BEATS; k++) begin
    repeat (k) @(posedge clk);
    rewrite_group_timed(4, 1 << (k % RADIX));
  end
  if (errors != 0) $display("tb: the group writes on a quiet block already break the bound");

  for (int p = 0; p < RADIX; p++) sink_ready[p] = urand_range(60, 100);
  start_random(packets);
  for (int k = 0; k < rewrites && generators_running != 0; k++) begin
    logic [RADIX-1:0] members;
    repeat (urand_range(4, 40) * CELL_BEATS + urand_range(0, CELL_BEATS - 1)) @(posedge clk);
    do begin
      for (int o = 0; o < RADIX; o++) members[o] = ($urandom % 100) < 40;
    end while ($countones(
        members
    ) < 1);
    rewrite_group_timed(1 + k % 3, members);
  end
  wait_generators();
  drain_all(max_cycles / 2);
  for (int p = 0; p < RADIX; p++) sink_ready[p] = 100;
  $display("tb: %0d admissions before a write, %0d after it, %0d in the window between", timed_old,
           timed_new, timed_either);
  $display("tb: longest group write, access to BUSY seen clear: %0d cycles", worst_group_write);
  if (timed_new == 0) fail("no admission of a rewritten group came after its write was due");
  finish_test();
endtask

// Cycles from which ports wait for a pass, as seen at the top: a disable
// from two cycles after the snapshot of its apply (one after the enable
// falls), a reinitialization from the cycle after its request
longint wait_start[$];
int wait_port[$];
bit wait_disable[$];
logic [RADIX-1:0] enables_seen = '1;

always @(posedge clk) begin
  if (!rst_n) begin
    enables_seen <= '1;
  end else begin
    for (int p = 0; p < RADIX; p++) begin
      if (enables_seen[p] === 1'b1 && u_dut.csr_port_en[p] === 1'b0) begin
        wait_start.push_back(cycle + 1);
        wait_port.push_back(p);
        wait_disable.push_back(1);
      end
      if (u_dut.voq_reinit_req[p] === 1'b1) begin
        wait_start.push_back(cycle + 1);
        wait_port.push_back(p);
        wait_disable.push_back(0);
      end
    end
    enables_seen <= u_dut.csr_port_en;
  end
end

// Random traffic at every input but one, whose allocations the test times
task automatic start_background_except(input int quiet);
  stop_traffic = 0;
  for (int p = 0; p < RADIX; p++) begin
    automatic int port = p;
    if (port == quiet) continue;
    fork
      gen_random(port, 1 << 30);
    join_none
  end
  #1;
endtask

// Wait for a cycle of the given phase
task automatic wait_phase(input int phase);
  @(posedge clk);
  while (int'(u_dut.seq_phase) != phase) @(posedge clk);
endtask

// Every link word of an input broken, after its cells have all left the
// never-used counter, so that its next allocation reads a broken free-list
// link and asks for a reinitialization
task automatic arm_link_error(input int in, input int out);
  for (int k = 0; k < ING_CELLS / 4 + 2; k++) send(in, 4 * CELL_BYTES, out, 0, -1, 0);
  while (src_backlog[in] + feed_q[in].size() != 0) @(posedge clk);
  while (u_sb.outstanding_from(in) != 0) @(posedge clk);
  repeat (4 * CELL_BEATS) @(posedge clk);
  inject_all(in, MEM_LINK, memory_depth(MEM_LINK), 1);
endtask

// Waits that started close together
int waits_same = 0;
int waits_adjacent = 0;
int waits_straddling = 0;

task automatic classify_waits(input int from);
  for (int a = from; a < wait_start.size(); a++) begin
    for (int b = a + 1; b < wait_start.size(); b++) begin
      longint gap;
      longint later;
      gap = wait_start[b] - wait_start[a];
      if (gap < 0) gap = -gap;
      if (wait_port[a] == wait_port[b] || gap > 2) continue;
      later = (wait_start[a] > wait_start[b]) ? wait_start[a] : wait_start[b];
      if (gap == 0) waits_same++;
      else waits_adjacent++;

      // A snapshot that sees the earlier one waiting and not the later one
      for (longint c = later - gap; c < later; c++)
      if (phase_of(c) == SNAP_PHASE_TB) waits_straddling++;
      $display("tb: ports %0d (%s) and %0d (%s) wait from cycles %0d and %0d", wait_port[a],
               wait_disable[a] ? "disable" : "reinitialization", wait_port[b],
               wait_disable[b] ? "disable" : "reinitialization", wait_start[a], wait_start[b]);
    end
  end
endtask

// Phase of a cycle, from the phase now
function automatic int phase_of(input longint at);
  longint delta;
  delta = at - cycle;
  return int'(((longint'(u_dut.seq_phase) + delta) % CELL_BEATS + CELL_BEATS) % CELL_BEATS);
endfunction

// Which port a pass serves: two and three ports disabled by one apply, then a
// disable and a reinitialization from a broken free-list link, its packet
// pushed at a sweep of offsets from the apply
task automatic test_pass_order();
  bit load;
  int offsets;
  int broken;
  int other_out;
  logic [RADIX-1:0] ports;
  max_cycles = 6000000;
  load = $test$plusargs("load");
  if (!$value$plusargs("offsets=%d", offsets)) offsets = 3 * CELL_BEATS + 2;
  broken = 1;
  other_out = 2;
  reg_write(REG_IRQ_ENABLE, 1 << IRQ_FLUSH_DONE);
  if (load) begin
    mc_pct  = 0;
    bad_pct = 0;
    min_gap = 4 * CELL_BEATS;
    max_gap = 12 * CELL_BEATS;
    start_background_except(broken);
  end

  // Two and three ports in one apply
  for (int count = 2; count <= 3; count++) begin
    int from;
    from  = wait_start.size();
    ports = '0;
    for (int k = 0; k < count; k++) ports[(RADIX-1-2*k)%RADIX] = 1'b1;
    disable_ports(ports);
    for (int p = 0; p < RADIX; p++) if (ports[p]) expect_flush_done(p);
    clear_flush_irq();
    classify_waits(from);
    set_port_enables(active_en | ports);
    repeat (20 * CELL_BEATS) @(posedge clk);
  end

  // A disable and a reinitialization a few cycles apart
  for (int offset = 0; offset < offsets; offset++) begin
    int from;
    int disabled;
    logic [127:0] en_words;
    disabled = (offset % 2 == 0) ? 0 : RADIX - 1;
    if (load) stop_background();
    arm_link_error(broken, other_out);
    if (load) start_background_except(broken);
    from = wait_start.size();

    // The apply is written at phase 0 and lands at the snapshot of that cell
    // time. The packet is pushed from a cell time before it to two after.
    en_words = '0;
    en_words[RADIX-1:0] = active_en & ~(1 << disabled);
    reg_write(REG_PORT_EN0 + 4 * (disabled / 32), en_words[32*(disabled/32)+:32]);
    wait_phase(0);
    fork
      begin
        repeat (offset) @(posedge clk);
        send(broken, 2 * CELL_BYTES, other_out, 0, -1, 0);
      end
      begin
        repeat (CELL_BEATS) @(posedge clk);
        reg_write(REG_CTRL, 32'h1);
      end
    join
    while (u_dut.csr_port_en[disabled] !== 1'b0) @(posedge clk);
    active_en[disabled] = 1'b0;
    expect_flush_done(disabled);
    while (reinit_pulses[broken] == 0 || wait_start.size() < from + 2) @(posedge clk);
    repeat (60 * CELL_BEATS) @(posedge clk);
    clear_flush_irq();
    classify_waits(from);
    set_port_enables(active_en | (1 << disabled));
    u_sb.expect_ecc(broken, 1, 1, 64 * (offset + 1));
    reinit_pulses[broken] = 0;
  end
  if (load) stop_background();
  drain(400000);
  $display(
      "tb: %0d pairs of waits in one cycle, %0d in adjacent cycles, %0d with a snapshot at the later one",
      waits_same, waits_adjacent, waits_straddling);
  if (waits_same == 0) fail("no two ports started waiting in one cycle");
  if (waits_adjacent == 0) fail("no two ports started waiting in adjacent cycles");
  finish_test();
endtask

task automatic run_rule_case();
  case (test_name)
    "dr_fair": test_dr_fair();
    "dr_jumbo_last2": test_dr_jumbo_last2();
    "dr_wrr": test_dr_wrr();
    "dr_adm_jumbo": test_dr_adm_jumbo();
    "purge_reenable": test_purge_reenable();
    "group_write_bound": test_group_write_bound();
    "pass_order": test_pass_order();
    default: begin
      fail($sformatf("no test named %s", test_name));
      finish_test(0);
    end
  endcase
endtask
