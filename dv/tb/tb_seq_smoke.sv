// Smoke test of sxb_seq, with the tile reports, buffers and group table driven by tasks

module tb_seq_smoke;

  parameter RADIX = 64;
  parameter DATA_W = 128;
  parameter CELL_BEATS = 8;
  parameter NUM_CLASSES = 4;
  parameter ITERATIONS = 4;
  parameter ING_CELLS = 128;
  parameter EGR_CELLS = 256;
  parameter MAX_PKT_BYTES = 9216;

  `include "sxb_consts.vh"
  `include "sxb_defs.vh"

  localparam int WATCHDOG_CYCLES = 20000;
  localparam int LAST_REPORT_PHASE = (2 * ITERATIONS) % CELL_BEATS;
  localparam int PASS_LIMIT = 4 * CELL_BEATS + DEQ_LAT + XBAR_LAT + RADIX + 20;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int errors = 0;
  int cycle = 0;

  always #5 clk = ~clk;

  // DUT inputs
  logic [RADIX-1:0] csr_port_en;
  logic [NUM_CLASSES*8-1:0] csr_weight;
  logic [RADIX-1:0] csr_grp_members;
  logic csr_grp_wr_pend;
  logic [2*RADIX-1:0] voq_adm_req;
  logic [2*RADIX*3-1:0] voq_adm_class;
  logic [2*RADIX*8-1:0] voq_adm_group;
  logic [2*RADIX*9-1:0] voq_adm_len;
  logic [RADIX-1:0] voq_reinit_req;
  logic [RADIX-1:0] egr_flush_busy;
  logic [RADIX-1:0] egr_cred_valid;
  logic [RADIX*CRED_W-1:0] egr_cred_cnt;
  logic [RADIX-1:0] xpt_col_acc_valid;
  logic [RADIX*PORT_W-1:0] xpt_col_acc_in;
  logic [RADIX*3-1:0] xpt_col_acc_class;
  logic [RADIX-1:0] xpt_col_acc_mc;
  logic [RADIX-1:0] xpt_col_acc_first;
  logic [RADIX*9-1:0] xpt_col_acc_len;
  logic [RADIX-1:0] xpt_col_hold_set;
  logic [RADIX*PORT_W-1:0] xpt_col_hold_in;
  logic [RADIX*3-1:0] xpt_col_hold_class;
  logic [RADIX*9-1:0] xpt_col_hold_len;
  logic [RADIX-1:0] xpt_col_first_pend;
  logic [RADIX-1:0] xpt_row_acc_valid;
  logic [RADIX-1:0] xpt_row_acc_mc;
  logic [RADIX-1:0] xpt_row_acc_lane;
  logic [RADIX*3-1:0] xpt_row_acc_class;
  logic [RADIX*PORT_W-1:0] xpt_row_acc_out;
  logic [RADIX*PORT_CNT_W-1:0] xpt_row_acc_cnt;
  logic [2*RADIX-1:0] xpt_row_adm_free;

  // DUT outputs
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
  wire [RADIX*3-1:0] seq_col_hold_class;
  wire [RADIX*NUM_CLASSES*3-1:0] seq_col_rank;
  wire seq_adm_valid;
  wire [PORT_W-1:0] seq_adm_in;
  wire seq_adm_lane;
  wire [2:0] seq_adm_class;
  wire [8:0] seq_adm_len;
  wire [RADIX-1:0] seq_adm_fanout;
  wire [PORT_CNT_W-1:0] seq_adm_cnt;
  wire seq_adm_retire;
  wire [RADIX-1:0] seq_deq_valid;
  wire [RADIX-1:0] seq_deq_mc;
  wire [RADIX*3-1:0] seq_deq_class;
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
  wire seq_walk_valid;
  wire [PORT_W-1:0] seq_walk_row;
  logic [RADIX*4-1:0] xpt_walk_owed;
  logic [4*9-1:0] xpt_walk_len;

  sxb_seq #(
      .RADIX(RADIX),
      .DATA_W(DATA_W),
      .CELL_BEATS(CELL_BEATS),
      .NUM_CLASSES(NUM_CLASSES),
      .ITERATIONS(ITERATIONS),
      .ING_CELLS(ING_CELLS),
      .EGR_CELLS(EGR_CELLS),
      .MAX_PKT_BYTES(MAX_PKT_BYTES)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .seq_phase(seq_phase),
      .csr_port_en(csr_port_en),
      .csr_weight(csr_weight),
      .seq_cfg_apply(seq_cfg_apply),
      .seq_grp_rd(seq_grp_rd),
      .seq_grp_idx(seq_grp_idx),
      .csr_grp_members(csr_grp_members),
      .csr_grp_wr_pend(csr_grp_wr_pend),
      .voq_adm_req(voq_adm_req),
      .voq_adm_class(voq_adm_class),
      .voq_adm_group(voq_adm_group),
      .voq_adm_len(voq_adm_len),
      .voq_reinit_req(voq_reinit_req),
      .egr_flush_busy(egr_flush_busy),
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
      .seq_adm_valid(seq_adm_valid),
      .seq_adm_in(seq_adm_in),
      .seq_adm_lane(seq_adm_lane),
      .seq_adm_class(seq_adm_class),
      .seq_adm_len(seq_adm_len),
      .seq_adm_fanout(seq_adm_fanout),
      .seq_adm_cnt(seq_adm_cnt),
      .seq_adm_retire(seq_adm_retire),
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
      .seq_walk_valid(seq_walk_valid),
      .seq_walk_row(seq_walk_row),
      .xpt_walk_owed(xpt_walk_owed),
      .xpt_walk_len(xpt_walk_len)
  );

  // Watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $error("watchdog: no end after %0d cycles", WATCHDOG_CYCLES);
      $display("TEST FAILED");
      $finish;
    end
  end

  task automatic check(input bit condition, input string what);
    if (!condition) begin
      errors++;
      $error("%s (cycle %0d, phase %0d)", what, cycle, seq_phase);
    end
  endtask

  // Group table, one cycle read latency
  logic [RADIX-1:0] group_table[256];

  always @(posedge clk) begin
    if (seq_grp_rd) csr_grp_members <= group_table[seq_grp_idx];
  end

  // Buffer side of the admission: a request stays up until its broadcast
  typedef struct {
    int in;
    int lane;
    int cls;
    int len;
    logic [RADIX-1:0] fanout;
    int cnt;
    bit retire;
  } adm_t;

  adm_t adm_seen[$];

  always @(posedge clk) begin
    if (rst_n && seq_adm_valid) begin
      adm_t entry;
      entry.in = seq_adm_in;
      entry.lane = seq_adm_lane;
      entry.cls = seq_adm_class;
      entry.len = seq_adm_len;
      entry.fanout = seq_adm_fanout;
      entry.cnt = seq_adm_cnt;
      entry.retire = seq_adm_retire;
      adm_seen.push_back(entry);
      check(voq_adm_req[2*seq_adm_in+seq_adm_lane], "broadcast for a lane that is not requesting");
      voq_adm_req[2*seq_adm_in+seq_adm_lane] <= 1'b0;
    end
  end

  task automatic request_admission(input int in, input int lane, input int cls, input int group,
                                   input int len);
    voq_adm_class[(2*in+lane)*3+:3] = cls;
    voq_adm_group[(2*in+lane)*8+:8] = group;
    voq_adm_len[(2*in+lane)*9+:9] = len;
    voq_adm_req[2*in+lane] = 1'b1;
  endtask

  task automatic wait_admission(input int in, input int lane, output adm_t entry);
    int waited = 0;
    while (voq_adm_req[2*in+lane] && waited < 200) begin
      @(posedge clk);
      waited++;
    end
    #1;
    check(adm_seen.size() == 1, "expected exactly one admission broadcast");
    if (adm_seen.size() > 0) entry = adm_seen.pop_front();
    adm_seen.delete();
  endtask

  // Stimulus helpers, each presents its event in one cycle
  task automatic next_cycle();
    @(posedge clk);
    #1;
  endtask

  task automatic goto_phase(input int phase);
    do next_cycle(); while (seq_phase != phase);
  endtask

  task automatic clear_reports();
    xpt_col_acc_valid = '0;
    xpt_col_acc_mc = '0;
    xpt_col_acc_first = '0;
    xpt_col_hold_set = '0;
    xpt_row_acc_valid = '0;
    xpt_row_acc_mc = '0;
    egr_cred_valid = '0;
  endtask

  task automatic put_col_accept(input int out, input int in, input int cls, input bit mc,
                                input bit first, input int len);
    xpt_col_acc_valid[out] = 1'b1;
    xpt_col_acc_in[out*PORT_W+:PORT_W] = in;
    xpt_col_acc_class[out*3+:3] = cls;
    xpt_col_acc_mc[out] = mc;
    xpt_col_acc_first[out] = first;
    xpt_col_acc_len[out*9+:9] = len;
  endtask

  task automatic put_row_accept(input int in, input int out, input int cls, input bit mc,
                                input int cnt);
    xpt_row_acc_valid[in] = 1'b1;
    xpt_row_acc_mc[in] = mc;
    xpt_row_acc_lane[in] = (cls != 0);
    xpt_row_acc_class[in*3+:3] = cls;
    xpt_row_acc_out[in*PORT_W+:PORT_W] = out;
    xpt_row_acc_cnt[in*PORT_CNT_W+:PORT_CNT_W] = cnt;
  endtask

  // Unicast accept reported in phase 2, the report of iteration 1
  task automatic uc_accept(input int out, input int in, input int cls, input bit first,
                           input int len);
    goto_phase(2 % CELL_BEATS);
    put_col_accept(out, in, cls, 1'b0, first, len);
    put_row_accept(in, out, cls, 1'b0, 1);
    next_cycle();
    clear_reports();
  endtask

  task automatic credit_return(input int out, input int count);
    egr_cred_valid[out] = 1'b1;
    egr_cred_cnt[out*CRED_W+:CRED_W] = count;
    next_cycle();
    clear_reports();
  endtask

  task automatic hold_report(input int out, input int in, input int cls, input int len);
    goto_phase(1);
    xpt_col_hold_set[out] = 1'b1;
    xpt_col_hold_in[out*PORT_W+:PORT_W] = in;
    xpt_col_hold_class[out*3+:3] = cls;
    xpt_col_hold_len[out*9+:9] = len;
    next_cycle();
    clear_reports();
  endtask

  function automatic int room0(input int out);
    return seq_col_room0[out*CRED_W+:CRED_W];
  endfunction

  function automatic int roomn(input int out);
    return seq_col_roomn[out*CRED_W+:CRED_W];
  endfunction

  // Expected credit, kept by the test from the events it drives
  int credit[RADIX];

  task automatic check_credit(input int out, input string what);
    check(room0(out) == credit[out], $sformatf("%s: room0[%0d] %0d, expected %0d", what, out,
                                               room0(out), credit[out]));
  endtask

  task automatic drain_credit(input int out, input int target);
    while (credit[out] > target) begin
      int step = credit[out] - target;
      if (step > 500) step = 500;
      uc_accept(out, 0, 0, 1'b1, step);
      credit[out] -= step;
    end
  endtask

  task automatic give_back(input int out, input int count);
    int left = count;
    while (left > 0) begin
      int step = (left > EGR_CELLS) ? EGR_CELLS : left;
      credit_return(out, step);
      credit[out] += step;
      left -= step;
    end
  endtask

  // Reference of the class weight rule, for output 0
  int ref_fav;
  int ref_wcnt;

  function automatic int weight_of(input int cls);
    int w = csr_weight[cls*8+:8];
    return (w == 0) ? 1 : w;
  endfunction

  function automatic void ref_match(input int cls);
    int next;
    if (cls == 0 || NUM_CLASSES == 1) return;
    if (cls == ref_fav) ref_wcnt--;
    else begin
      ref_fav  = cls;
      ref_wcnt = weight_of(cls) - 1;
    end
    if (ref_wcnt == 0) begin
      next = (cls == NUM_CLASSES - 1) ? 1 : cls + 1;
      ref_fav = next;
      ref_wcnt = weight_of(next);
    end
  endfunction

  function automatic int ref_rank(input int cls);
    if (cls == 0) return 0;
    return (cls >= ref_fav) ? cls - ref_fav + 1 : cls - ref_fav + NUM_CLASSES;
  endfunction

  // Tests
  task automatic wait_done(input int port);
    int waited = 0;
    while (waited < PASS_LIMIT && !seq_flush_done[port]) begin
      next_cycle();
      waited++;
    end
    check(seq_flush_done[port], $sformatf("flush done of port %0d", port));
    next_cycle();
  endtask

  task automatic test_reset();
    check(seq_phase == 0, "phase is not 0 in the first cycle after reset");
    for (int o = 0; o < RADIX; o++) begin
      check(room0(o) == EGR_CELLS, "room0 after reset");
      check(roomn(o) == EGR_CELLS - MAX_PKT_CELLS, "roomn after reset");
    end
    check(seq_col_hold_valid == '0, "hold after reset");
    for (int c = 0; c < NUM_CLASSES; c++)
      check(seq_col_rank[c*3+:3] == c, $sformatf("rank of class %0d after reset", c));
    for (int p = 1; p < 3 * CELL_BEATS; p++) begin
      next_cycle();
      check(seq_phase == p % CELL_BEATS, "phase count");
      check(seq_cfg_apply == (seq_phase == SNAP_PHASE), "apply outside the snapshot phase");
    end
  endtask

  task automatic test_enables();
    csr_port_en = {RADIX{1'b1}};
    csr_port_en[1] = 1'b0;
    next_cycle();
    check(seq_col_en == csr_port_en && seq_row_en == csr_port_en, "enables follow the active configuration");
    csr_port_en = {RADIX{1'b1}};
    next_cycle();

    // Even a one-cycle disable runs its flush pass to the end
    wait_done(1);
  endtask

  task automatic test_unicast();
    int in = 5 % RADIX;
    int out = 2;
    uc_accept(out, in, 1 % NUM_CLASSES, 1'b1, 10);
    credit[out] -= 10;
    next_cycle();
    check_credit(out, "unicast first cell");
    check(roomn(out) == credit[out] - MAX_PKT_CELLS, "roomn after a unicast reservation");

    // Matching appears after phase 0 of the next cell time and stays one cell time
    goto_phase(1);
    check(seq_deq_valid == (1 << in), "dequeue valid");
    check(!seq_deq_mc[in] && seq_deq_out[in*PORT_W+:PORT_W] == out, "dequeue output");
    check(seq_deq_class[in*3+:3] == 1 % NUM_CLASSES, "dequeue class");
    check(seq_xb_valid == (1 << out) && seq_xb_src[out*PORT_W+:PORT_W] == in, "crossbar select");
    goto_phase(0);
    check(seq_deq_valid == (1 << in), "dequeue held through phase 0");
    next_cycle();
    check(seq_deq_valid == '0 && seq_xb_valid == '0, "matching cleared after one cell time");

    // Continuation cells use the reservation
    uc_accept(out, in, 1 % NUM_CLASSES, 1'b0, 10);
    next_cycle();
    check_credit(out, "continuation cell");

    give_back(out, 10);
    next_cycle();
    check_credit(out, "credit return");
  endtask

  task automatic test_multicast_match();
    int in = 3 % RADIX;
    int cls = 1 % NUM_CLASSES;
    goto_phase(2 % CELL_BEATS);
    put_col_accept(1, in, cls, 1'b1, 1'b1, 4);
    put_row_accept(in, 0, cls, 1'b1, 1);
    next_cycle();
    clear_reports();
    if (ITERATIONS > 1) begin
      goto_phase(LAST_REPORT_PHASE);
      put_col_accept(2, in, cls, 1'b1, 1'b1, 4);
      put_row_accept(in, 0, cls, 1'b1, 1);
      next_cycle();
      clear_reports();
    end
    while (seq_phase != 1) next_cycle();
    check(seq_deq_valid == (1 << in) && seq_deq_mc[in], $sformatf("multicast dequeue %b %b", seq_deq_valid, seq_deq_mc));
    check(seq_deq_cnt[in*PORT_CNT_W+:PORT_CNT_W] == ((ITERATIONS > 1) ? 2 : 1), "multicast count");
    check(seq_xb_valid[1] && seq_xb_src[1*PORT_W+:PORT_W] == in, "multicast select 1");
    if (ITERATIONS > 1)
      check(seq_xb_valid[2] && seq_xb_src[2*PORT_W+:PORT_W] == in, "multicast select 2");
    check(room0(1) == credit[1] && room0(2) == credit[2], "multicast accepts leave credit");
  endtask

  task automatic test_holds();
    int len = MAX_PKT_CELLS;
    int out = 3;
    int in = 1;
    int cls = (NUM_CLASSES > 2) ? 2 : NUM_CLASSES - 1;

    // Credit covers the hold at once
    hold_report(out, in, cls, len);
    check(seq_col_hold_valid[out] && !seq_col_hold_mc[out], "unicast hold set");
    check(seq_col_hold_in[out*PORT_W+:PORT_W] == in && seq_col_hold_class[out*3+:3] == cls, "hold owner");
    repeat (CELL_BEATS) next_cycle();
    credit[out] -= len;
    check(seq_col_hold_rsv[out], "hold reserved when credit covers it");
    check_credit(out, "hold reservation");

    // The owner's first cell takes the reservation over
    uc_accept(out, in, cls, 1'b1, len);
    next_cycle();
    check(!seq_col_hold_valid[out], "hold released by its owner's first cell");
    check_credit(out, "owner accept charges nothing");
    give_back(out, len);

    // An unreserved hold holds room until returns cover it
    if (cls != 0) begin
      drain_credit(out, len + MAX_PKT_CELLS - 1);
      hold_report(out, in, cls, len);
      repeat (CELL_BEATS) next_cycle();
      check(seq_col_hold_valid[out] && !seq_col_hold_rsv[out], "hold waits for credit");
      check_credit(out, "unreserved hold leaves class 0 room");
      check(roomn(out) == 0, "unreserved hold takes the other room");
      give_back(out, 1);
      repeat (CELL_BEATS) next_cycle();
      credit[out] -= len;
      check(seq_col_hold_rsv[out], "hold reserved after a return");
      check_credit(out, "late hold reservation");
      uc_accept(out, in, cls, 1'b1, len);
      next_cycle();
      check(!seq_col_hold_valid[out], "late hold released");
      give_back(out, EGR_CELLS - credit[out]);
    end
  endtask

  task automatic test_weights();
    int cls;
    int seed = 7;
    for (int step = 0; step < 40; step++) begin
      cls = $unsigned($random(seed)) % NUM_CLASSES;
      uc_accept(0, step % RADIX, cls, 1'b0, 1);
      ref_match(cls);
      next_cycle();
      for (int c = 0; c < NUM_CLASSES; c++)
        check(seq_col_rank[c*3+:3] == ref_rank(c),
              $sformatf("rank of class %0d after step %0d: %0d, expected %0d", c, step,
                        seq_col_rank[c*3+:3], ref_rank(c)));
    end
  endtask

  task automatic test_admission();
    adm_t entry;
    int lane1_len = (MAX_PKT_CELLS > 1) ? MAX_PKT_CELLS / 2 : 1;

    // Every member fits
    group_table[5] = '0;
    group_table[5][0] = 1'b1;
    group_table[5][1] = 1'b1;
    group_table[5][2] = 1'b1;
    request_admission(3, 1, 1 % NUM_CLASSES, 5, 10);
    wait_admission(3, 1, entry);
    check(!entry.retire && entry.in == 3 && entry.lane == 1 && entry.len == 10, "admission fields");
    check(entry.fanout == group_table[5] && entry.cnt == 3, "admission fanout");
    next_cycle();
    for (int o = 0; o < 3; o++) begin
      credit[o] -= 10;
      check_credit(o, "admission reservation");
    end

    // Empty group retires
    group_table[6] = '0;
    request_admission(2, 0, 0, 6, 4);
    wait_admission(2, 0, entry);
    check(entry.retire && entry.fanout == '0 && entry.cnt == 0, "empty group retires");

    // Disabled members leave the fanout
    group_table[7] = '0;
    group_table[7][1] = 1'b1;
    group_table[7][3] = 1'b1;
    csr_port_en[3] = 1'b0;
    repeat (2) next_cycle();
    request_admission(4 % RADIX, 0, 0, 7, 6);
    wait_admission(4 % RADIX, 0, entry);
    check(!entry.retire && entry.fanout == (1 << 1) && entry.cnt == 1, "disabled member dropped");
    next_cycle();
    credit[1] -= 6;
    check_credit(1, "admission to the enabled member");
    csr_port_en[3] = 1'b1;
    wait_done(3);

    // Output 1 too full for lane 1: a hold is set and the admission waits
    drain_credit(1, lane1_len + MAX_PKT_CELLS - 1);
    next_cycle();
    request_admission(2, 1, 1 % NUM_CLASSES, 5, lane1_len);
    repeat (4 * CELL_BEATS) next_cycle();
    check(adm_seen.size() == 0, "admission that does not fit waits");
    check(seq_col_hold_valid[1] && seq_col_hold_mc[1] && !seq_col_hold_rsv[1], "admission hold set");
    check(seq_col_hold_in[1*PORT_W+:PORT_W] == 2 && seq_col_hold_class[1*3+:3] == 1, "admission hold owner");
    check(!seq_col_hold_valid[0] && !seq_col_hold_valid[2], "no hold where it fits");
    check_credit(1, "lane 1 hold leaves class 0 room");
    give_back(1, 2);
    wait_admission(2, 1, entry);
    check(!entry.retire && entry.fanout == group_table[5] && entry.len == lane1_len, "held admission completes");
    next_cycle();
    for (int o = 0; o < 3; o++) begin
      credit[o] -= lane1_len;
      check_credit(o, "held admission reservation");
    end
    check(seq_col_hold_valid == '0, "admission holds released");
  endtask

  // Multicast lanes of the tile rows, as far as the reservation walk reads them
  bit lane_act[RADIX][2];
  bit lane_first[RADIX][2];
  int lane_left[RADIX][2];
  bit lane_res[RADIX][2][RADIX];
  bit lane_next[RADIX][2];
  int lane_next_len[RADIX][2];
  bit lane_next_fan[RADIX][2][RADIX];

  task automatic clear_lanes();
    for (int i = 0; i < RADIX; i++) begin
      for (int l = 0; l < 2; l++) begin
        lane_act[i][l] = 0;
        lane_first[i][l] = 0;
        lane_left[i][l] = 0;
        lane_next[i][l] = 0;
        lane_next_len[i][l] = 0;
        for (int o = 0; o < RADIX; o++) begin
          lane_res[i][l][o] = 0;
          lane_next_fan[i][l][o] = 0;
        end
      end
    end
  endtask

  // The array answers a walk step one cycle later, and clears its row and
  // column at the strobes
  always @(posedge clk) begin
    if (rst_n && seq_walk_valid) begin
      int i;
      i = seq_walk_row;
      for (int o = 0; o < RADIX; o++) begin
        for (int l = 0; l < 2; l++) begin
          xpt_walk_owed[o*4+2*l] <= lane_act[i][l] && lane_first[i][l] && lane_res[i][l][o];
          xpt_walk_owed[o*4+2*l+1] <= lane_next[i][l] && lane_next_fan[i][l][o];
        end
      end
      xpt_walk_len <= {
        9'(lane_next_len[i][1]), 9'(lane_left[i][1]), 9'(lane_next_len[i][0]), 9'(lane_left[i][0])
      };
    end else begin
      xpt_walk_owed <= '0;
      xpt_walk_len  <= '0;
    end
    if (rst_n && seq_purge_valid) begin
      for (int l = 0; l < 2; l++) begin
        lane_act[seq_purge_src][l]  = 0;
        lane_next[seq_purge_src][l] = 0;
      end
      if (seq_flush_valid) begin
        for (int i = 0; i < RADIX; i++) begin
          for (int l = 0; l < 2; l++) begin
            lane_res[i][l][seq_flush_port] = 0;
            lane_next_fan[i][l][seq_flush_port] = 0;
          end
        end
      end
    end
  end

  // Flush strobes seen
  int reinit_seen;
  int flush_seen;
  int done_seen;
  int strobe_port;

  always @(posedge clk) begin
    if (rst_n && seq_reinit != '0) begin
      reinit_seen++;
      check($onehot(seq_reinit), "one input reinitialized at a time");
      check(seq_purge_valid && seq_reinit == (1 << seq_purge_src), "purge with the reinit");
      strobe_port = seq_purge_src;
    end
    if (rst_n && seq_flush_valid) begin
      flush_seen++;
      check(seq_reinit == (1 << seq_flush_port), "flush of a disabled port reinitializes its input");
    end
    if (rst_n && seq_flush_done != '0) done_seen++;
    if (rst_n) check(seq_reinit != '0 || !seq_purge_valid, "purge without a reinit");
  end

  task automatic wait_strobe(input int limit);
    int waited = 0;
    while (reinit_seen == 0 && waited < limit) begin
      next_cycle();
      waited++;
    end
    check(reinit_seen == 1, "flush strobe within the drain time");
  endtask

  task automatic test_reinit();
    int in = 1;
    int cls = (NUM_CLASSES > 2) ? 2 : NUM_CLASSES - 1;
    int len = MAX_PKT_CELLS;
    int other = (RADIX > 4) ? 4 : 0;
    reinit_seen = 0;
    flush_seen = 0;
    done_seen = 0;

    // A reserved hold at 3 and, for classes above 0, an unreserved one at another output
    hold_report(3, in, cls, len);
    repeat (CELL_BEATS) next_cycle();
    credit[3] -= len;
    check(seq_col_hold_rsv[3], "reinit: hold reserved");
    if (cls != 0) begin
      drain_credit(other, len + MAX_PKT_CELLS - 1);
      hold_report(other, in, cls, len);
      repeat (CELL_BEATS) next_cycle();
      check(seq_col_hold_valid[other] && !seq_col_hold_rsv[other], "reinit: hold waiting");
    end

    voq_reinit_req[in] = 1'b1;
    next_cycle();
    voq_reinit_req[in] = 1'b0;
    check(!seq_row_en[in], "reinit masks the input");
    check(seq_row_en[0] && seq_col_en[in], "reinit masks only the input");
    wait_strobe(PASS_LIMIT);
    check(strobe_port == in && flush_seen == 0, "reinit strobes name the input");
    next_cycle();
    credit[3] += len;
    check(!seq_col_hold_valid[3] && !seq_col_hold_valid[other], "reinit releases the input's holds");
    check_credit(3, "reserved hold returned at reinit");
    if (cls != 0) check_credit(other, "unreserved hold dropped at reinit");
    check(seq_row_en[in], "input back after reinit");
    check(done_seen == 0, "no flush done for a reinit");
  endtask

  task automatic test_disable();
    int port = 2;
    int owner = 5 % RADIX;
    int len = MAX_PKT_CELLS;
    reinit_seen = 0;
    flush_seen = 0;
    done_seen = 0;

    hold_report(port, owner, 0, len);
    repeat (CELL_BEATS) next_cycle();
    credit[port] -= len;
    check(seq_col_hold_rsv[port], "disable: hold reserved");

    csr_port_en[port] = 1'b0;
    egr_flush_busy[port] = 1'b1;
    next_cycle();
    check(!seq_row_en[port] && !seq_col_en[port], "disabled port leaves the round");
    wait_strobe(PASS_LIMIT);
    check(strobe_port == port && flush_seen == 1, "disable strobes name the port");

    // The done waits for the egress of the port
    repeat (2 * RADIX) next_cycle();
    check(done_seen == 0, "flush done while the egress is still busy");
    egr_flush_busy[port] = 1'b0;
    repeat (2) next_cycle();
    credit[port] += len;
    check(done_seen == 1 && seq_flush_done == '0, "flush done once");
    check(!seq_col_hold_valid[port], "hold at the disabled output released");
    check_credit(port, "reserved hold returned at disable");
    csr_port_en[port] = 1'b1;
    repeat (2) next_cycle();
    check(seq_row_en[port] && seq_col_en[port], "port back after enable");
  endtask

  // Reservations of admitted multicast packets come back through the walk:
  // at a reinitialization every output the input's lanes still owe, and at a
  // disable every row's debt to the port, each counted once.
  task automatic reserve(input int out, input int cells);
    uc_accept(out, 0, 0, 1'b1, cells);
    credit[out] -= cells;
  endtask

  task automatic test_reinit_walk();
    int in = 1;
    int o_a = 2;
    int o_b = 3;
    int o_c = 0;
    reinit_seen = 0;
    flush_seen = 0;
    done_seen = 0;

    // Lane 1 on the first cell of a 5-cell packet still owed at o_a and
    // o_b, and a 4-cell packet admitted behind it to o_b and o_c. Lane 0 is
    // past its first cell, so its outputs hold egress contexts instead.
    clear_lanes();
    lane_act[in][1] = 1;
    lane_first[in][1] = 1;
    lane_left[in][1] = 5;
    lane_res[in][1][o_a] = 1;
    lane_res[in][1][o_b] = 1;
    lane_next[in][1] = 1;
    lane_next_len[in][1] = 4;
    lane_next_fan[in][1][o_b] = 1;
    lane_next_fan[in][1][o_c] = 1;
    lane_act[in][0] = 1;
    lane_left[in][0] = 7;
    lane_res[in][0][o_c] = 1;
    // Another row's debt stays
    lane_act[0][0] = 1;
    lane_first[0][0] = 1;
    lane_left[0][0] = 6;
    lane_res[0][0][o_a] = 1;
    reserve(o_a, 11);
    reserve(o_b, 9);
    reserve(o_c, 4);

    voq_reinit_req[in] = 1'b1;
    next_cycle();
    voq_reinit_req[in] = 1'b0;
    wait_strobe(PASS_LIMIT);
    repeat (2) next_cycle();
    credit[o_a] += 5;
    credit[o_b] += 9;
    credit[o_c] += 4;
    check_credit(o_a, "reinit walk: active packet owed at o_a");
    check_credit(o_b, "reinit walk: both packets owed at o_b");
    check_credit(o_c, "reinit walk: admitted packet owed at o_c");
    check(done_seen == 0, "reinit walk: no flush done");
    give_back(o_a, 6);
  endtask

  task automatic test_disable_walk();
    int port = 2;
    int other = 4 % RADIX;
    reinit_seen = 0;
    flush_seen = 0;
    done_seen = 0;

    // Rows 0 and 3 owe the port an active and an admitted packet, row 5 owes
    // it a packet whose cells it already took, and the port's own input owes
    // itself and another output.
    clear_lanes();
    lane_act[0][0] = 1;
    lane_first[0][0] = 1;
    lane_left[0][0] = 6;
    lane_res[0][0][port] = 1;
    lane_res[0][0][other] = 1;
    lane_next[3 % RADIX][1] = 1;
    lane_next_len[3 % RADIX][1] = 7;
    lane_next_fan[3 % RADIX][1][port] = 1;
    lane_act[5 % RADIX][1] = 1;
    lane_left[5 % RADIX][1] = 2;
    lane_res[5 % RADIX][1][port] = 1;
    lane_act[port][1] = 1;
    lane_first[port][1] = 1;
    lane_left[port][1] = 3;
    lane_res[port][1][port] = 1;
    lane_res[port][1][other] = 1;
    reserve(port, 16);
    reserve(other, 3);

    csr_port_en[port] = 1'b0;
    next_cycle();
    wait_strobe(PASS_LIMIT);
    repeat (2) next_cycle();
    credit[port] += 16;
    credit[other] += 3;
    check(flush_seen == 1 && done_seen == 1, "disable walk: one flush and one done");
    check_credit(port, "disable walk: every row's debt to the port");
    check_credit(other, "disable walk: the port's own input");
    check(credit[0] == room0(0), "disable walk: nothing at other outputs");
    csr_port_en[port] = 1'b1;
    repeat (2) next_cycle();
  endtask

  // Two ports disabled one round apart are served one after the other
  task automatic test_two_disables();
    int first = 1;
    int second = 6 % RADIX;
    int waited = 0;
    int done_mask = 0;
    clear_lanes();
    goto_phase(SNAP_PHASE);
    csr_port_en[first] = 1'b0;
    egr_flush_busy[first] = 1'b1;
    repeat (CELL_BEATS) next_cycle();
    csr_port_en[second] = 1'b0;

    // The egress of the first port is still busy when the second is done
    while (done_mask != 3 && waited < 3 * PASS_LIMIT) begin
      if (seq_flush_done[first]) done_mask |= 1;
      if (seq_flush_done[second]) done_mask |= 2;
      if (done_mask == 2) egr_flush_busy[first] = 1'b0;
      next_cycle();
      waited++;
    end
    check(done_mask == 3, $sformatf("two disables: done mask %0d after %0d cycles", done_mask, waited));
    check(!seq_row_en[first] && !seq_row_en[second], "two disables: both stay out");
    csr_port_en[first]  = 1'b1;
    csr_port_en[second] = 1'b1;
    repeat (2) next_cycle();
    check(seq_row_en[first] && seq_col_en[second], "two disables: both back");
  endtask

  // A request raised while its own port is served, up to the strobes, is
  // served by that pass. One raised after the strobes gets a pass of its own.
  task automatic test_reinit_again();
    int in = 2;
    int waited = 0;
    clear_lanes();
    reinit_seen = 0;
    voq_reinit_req[in] = 1'b1;
    next_cycle();
    voq_reinit_req[in] = 1'b0;
    repeat (2 * CELL_BEATS) next_cycle();
    voq_reinit_req[in] = 1'b1;
    next_cycle();
    voq_reinit_req[in] = 1'b0;
    wait_strobe(PASS_LIMIT);
    repeat (PASS_LIMIT) next_cycle();
    check(reinit_seen == 1, $sformatf("request during its own pass: %0d passes", reinit_seen));

    voq_reinit_req[in] = 1'b1;
    next_cycle();
    voq_reinit_req[in] = 1'b0;
    while (reinit_seen < 2 && waited < 3 * PASS_LIMIT) begin
      next_cycle();
      waited++;
    end
    check(reinit_seen == 2 && strobe_port == in, $sformatf(
          "request after its own pass: %0d passes", reinit_seen));
    next_cycle();
    check(seq_row_en[in], "input back after both passes");
  endtask

  task automatic test_idle();
    for (int o = 0; o < RADIX; o++) if (credit[o] < EGR_CELLS) give_back(o, EGR_CELLS - credit[o]);
    repeat (CELL_BEATS) next_cycle();
    for (int o = 0; o < RADIX; o++) check_credit(o, "idle credit");
    check(seq_col_hold_valid == '0, "idle holds");
  endtask

  initial begin
    csr_port_en = {RADIX{1'b1}};
    csr_weight = '0;
    for (int c = 0; c < NUM_CLASSES; c++) csr_weight[c*8+:8] = 1;
    if (NUM_CLASSES > 1) csr_weight[1*8+:8] = 3;
    if (NUM_CLASSES > 3) csr_weight[3*8+:8] = 0;
    csr_grp_members = '0;
    csr_grp_wr_pend = 1'b0;
    voq_adm_req = '0;
    voq_adm_class = '0;
    voq_adm_group = '0;
    voq_adm_len = '0;
    voq_reinit_req = '0;
    egr_flush_busy = '0;
    egr_cred_cnt = '0;
    xpt_col_acc_in = '0;
    xpt_col_acc_class = '0;
    xpt_col_acc_len = '0;
    xpt_col_hold_in = '0;
    xpt_col_hold_class = '0;
    xpt_col_hold_len = '0;
    xpt_col_first_pend = '0;
    xpt_row_acc_lane = '0;
    xpt_row_acc_class = '0;
    xpt_row_acc_out = '0;
    xpt_row_acc_cnt = '0;
    xpt_row_adm_free = {2 * RADIX{1'b1}};
    xpt_walk_owed = '0;
    xpt_walk_len = '0;
    clear_lanes();
    clear_reports();
    for (int g = 0; g < 256; g++) group_table[g] = '0;
    for (int o = 0; o < RADIX; o++) credit[o] = EGR_CELLS;
    ref_fav  = 1;
    ref_wcnt = 1;

    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    test_reset();
    test_enables();
    test_unicast();
    test_multicast_match();
    test_holds();
    test_weights();
    test_admission();
    test_reinit();
    test_disable();
    test_reinit_walk();
    test_disable_walk();
    test_two_disables();
    test_reinit_again();
    test_idle();

    repeat (2 * CELL_BEATS) next_cycle();
    $display("%0d cycles, %0d checks failed", cycle, errors);
    if (errors == 0) $display("TEST PASSED");
    else begin
      $error("%0d checks failed", errors);
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
