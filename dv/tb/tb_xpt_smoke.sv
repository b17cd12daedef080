// Smoke test of the crosspoint array with the sequencer played by the testbench

module tb_xpt_smoke #(
    parameter RADIX = 4,
    parameter DATA_W = 128,
    parameter CELL_BEATS = 8,
    parameter NUM_CLASSES = 4,
    parameter ITERATIONS = 4,
    parameter ING_CELLS = 128,
    parameter EGR_CELLS = 256,
    parameter MAX_PKT_BYTES = 9216
);

  `include "sxb_consts.vh"
  `include "sxb_defs.vh"

  localparam int NC = NUM_CLASSES;
  localparam int WATCHDOG_CYCLES = 200000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // Sequencer side
  logic [PHASE_W-1:0] seq_phase;
  logic [RADIX-1:0] voq_evt_valid;
  logic [RADIX-1:0] voq_evt_enq;
  logic [RADIX-1:0] voq_evt_len;
  logic [RADIX*PORT_W-1:0] voq_evt_out;
  logic [RADIX*CLASS_W-1:0] voq_evt_class;
  logic [RADIX*LEN_W-1:0] voq_evt_cells;
  logic [RADIX-1:0] seq_row_en;
  logic [RADIX-1:0] seq_col_en;
  logic [RADIX*CRED_W-1:0] seq_col_room0;
  logic [RADIX*CRED_W-1:0] seq_col_roomn;
  logic [RADIX-1:0] seq_col_hold_valid;
  logic [RADIX-1:0] seq_col_hold_rsv;
  logic [RADIX-1:0] seq_col_hold_mc;
  logic [RADIX*PORT_W-1:0] seq_col_hold_in;
  logic [RADIX*CLASS_W-1:0] seq_col_hold_class;
  logic [RADIX*NC*CLASS_W-1:0] seq_col_rank;
  logic seq_adm_valid;
  logic [PORT_W-1:0] seq_adm_in;
  logic seq_adm_lane;
  logic [CLASS_W-1:0] seq_adm_class;
  logic [LEN_W-1:0] seq_adm_len;
  logic [RADIX-1:0] seq_adm_fanout;
  logic seq_flush_valid;
  logic [PORT_W-1:0] seq_flush_port;
  logic [RADIX-1:0] seq_reinit;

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
  wire [2*RADIX-1:0] xpt_row_adm_free;

  sxb_xpt #(
      .RADIX(RADIX),
      .DATA_W(DATA_W),
      .CELL_BEATS(CELL_BEATS),
      .NUM_CLASSES(NUM_CLASSES),
      .ITERATIONS(ITERATIONS),
      .ING_CELLS(ING_CELLS),
      .EGR_CELLS(EGR_CELLS),
      .MAX_PKT_BYTES(MAX_PKT_BYTES)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .seq_phase(seq_phase),
      .voq_evt_valid(voq_evt_valid),
      .voq_evt_enq(voq_evt_enq),
      .voq_evt_len(voq_evt_len),
      .voq_evt_out(voq_evt_out),
      .voq_evt_class(voq_evt_class),
      .voq_evt_cells(voq_evt_cells),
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
      .seq_flush_valid(seq_flush_valid),
      .seq_flush_port(seq_flush_port),
      .seq_reinit(seq_reinit),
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
      .xpt_row_acc_first(),
      .seq_walk_valid(1'b0),
      .seq_walk_row({PORT_W{1'b0}}),
      .xpt_walk_owed(),
      .xpt_walk_len(),
      .xpt_row_flush_adj()
  );

  // Checks and watchdog
  int errors = 0;
  int cycle = 0;

  task automatic fail(input string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $error("watchdog: no end after %0d cycles", WATCHDOG_CYCLES);
      $display("TEST FAILED");
      $finish;
    end
  end

  // Buffer model per VOQ: packets committed, lengths not yet given to the
  // tile, lengths held by the tile, and the packets still to be accepted
  int voq_undelivered[RADIX][RADIX][NC][$];
  int voq_expected[RADIX][RADIX][NC][$];
  int voq_slots[RADIX][RADIX][NC];
  int voq_left[RADIX][RADIX][NC];
  int voq_new[RADIX][$];
  int cells_enqueued = 0;
  int cells_accepted = 0;

  // Accepts of the running round, for the matching checks
  bit round_col[RADIX];
  bit round_row[RADIX];
  int round_first_acc[RADIX];
  int round_matches;

  // Hold reports seen
  int hold_seen[RADIX];
  int hold_in[RADIX];
  int hold_class[RADIX];
  int hold_len[RADIX];

  // Flush for the next cycle
  bit flush_pending = 0;
  int flush_port;

  // Multicast admission for the next cycle and accepts seen per output
  bit adm_pending = 0;
  int adm_len;
  logic [RADIX-1:0] adm_fanout;
  int mc_cells[RADIX];

  function automatic int field(input logic [RADIX*32-1:0] bus, input int width, input int index);
    return int'((bus >> (index * width)) & ((1 << width) - 1));
  endfunction

  task automatic queue_packet(input int in, input int out, input int cls, input int len);
    voq_new[in].push_back((out << 16) | (cls << 12) | len);
  endtask

  // Drive one row event per input and the phase for the next cycle
  task automatic drive_inputs();
    voq_evt_valid = '0;
    voq_evt_enq   = '0;
    voq_evt_len   = '0;
    for (int i = 0; i < RADIX; i++) begin
      int out;
      int cls;
      int len;
      bit sent;
      sent = 0;
      if (voq_new[i].size() != 0) begin
        out = voq_new[i][0] >> 16;
        cls = (voq_new[i][0] >> 12) & 15;
        len = voq_new[i][0] & 4095;
        void'(voq_new[i].pop_front());
        voq_evt_valid[i] = 1'b1;
        voq_evt_enq[i] = 1'b1;
        voq_evt_out[i*PORT_W+:PORT_W] = PORT_W'(out);
        voq_evt_class[i*CLASS_W+:CLASS_W] = CLASS_W'(cls);
        voq_evt_cells[i*LEN_W+:LEN_W] = LEN_W'(len);
        voq_expected[i][out][cls].push_back(len);
        cells_enqueued += len;
        if ((voq_slots[i][out][cls] < 2) && (voq_undelivered[i][out][cls].size() == 0)) begin
          voq_evt_len[i] = 1'b1;
          voq_slots[i][out][cls]++;
        end else begin
          voq_undelivered[i][out][cls].push_back(len);
        end
        sent = 1;
      end
      for (int o = 0; o < RADIX && !sent; o++) begin
        for (int c = 0; c < NC && !sent; c++) begin
          if ((voq_slots[i][o][c] < 2) && (voq_undelivered[i][o][c].size() != 0)) begin
            voq_evt_valid[i] = 1'b1;
            voq_evt_len[i] = 1'b1;
            voq_evt_out[i*PORT_W+:PORT_W] = PORT_W'(o);
            voq_evt_class[i*CLASS_W+:CLASS_W] = CLASS_W'(c);
            voq_evt_cells[i*LEN_W+:LEN_W] = LEN_W'(voq_undelivered[i][o][c].pop_front());
            voq_slots[i][o][c]++;
            sent = 1;
          end
        end
      end
    end
  endtask

  // Reports of the cycle
  task automatic sample_outputs();
    if (seq_phase == 1) begin
      for (int o = 0; o < RADIX; o++) begin
        round_col[o] = 0;
        round_row[o] = 0;
      end
    end

    for (int o = 0; o < RADIX; o++) begin
      if (xpt_col_hold_set[o]) begin
        hold_seen[o]++;
        hold_in[o] = field(xpt_col_hold_in, PORT_W, o);
        hold_class[o] = field(xpt_col_hold_class, CLASS_W, o);
        hold_len[o] = field(xpt_col_hold_len, LEN_W, o);
      end
      if (xpt_col_acc_valid[o]) begin
        int in;
        int cls;
        int row_out;
        in  = field(xpt_col_acc_in, PORT_W, o);
        cls = field(xpt_col_acc_class, CLASS_W, o);
        if (round_col[o]) fail($sformatf("output %0d accepted twice in one round", o));
        round_col[o] = 1;
        round_matches++;
        if (!xpt_row_acc_valid[in])
          fail($sformatf("column %0d reports input %0d, row silent", o, in));
        if (field(xpt_row_acc_class, CLASS_W, in) != cls)
          fail($sformatf("row %0d and column %0d disagree on the class", in, o));
        if (xpt_col_acc_mc[o]) begin
          mc_cells[o]++;
          if (!xpt_row_acc_mc[in]) fail($sformatf("row %0d misses the multicast flag", in));
        end else begin
          row_out = field(xpt_row_acc_out, PORT_W, in);
          if (row_out != o)
            fail($sformatf("row %0d reports output %0d, column %0d", in, row_out, o));
          if (round_row[in]) fail($sformatf("input %0d accepted twice in one round", in));
          round_row[in] = 1;
          cells_accepted++;
          if (voq_left[in][o][cls] == 0) begin
            if (voq_expected[in][o][cls].size() == 0) begin
              fail($sformatf("accept of empty VOQ (%0d,%0d,%0d)", in, o, cls));
            end else begin
              int len;
              len = voq_expected[in][o][cls].pop_front();
              if (!xpt_col_acc_first[o])
                fail($sformatf("(%0d,%0d,%0d) first cell not flagged", in, o, cls));
              if (field(xpt_col_acc_len, LEN_W, o) != len)
                fail($sformatf(
                     "(%0d,%0d,%0d) length %0d, expected %0d",
                     in,
                     o,
                     cls,
                     field(
                         xpt_col_acc_len, LEN_W, o
                     ),
                     len
                     ));
              voq_left[in][o][cls] = len - 1;
              voq_slots[in][o][cls]--;
              if (seq_phase == 2) round_first_acc[o] = in;
            end
          end else begin
            if (xpt_col_acc_first[o])
              fail($sformatf("(%0d,%0d,%0d) continuation flagged first", in, o, cls));
            voq_left[in][o][cls]--;
          end
        end
      end
    end
  endtask

  task automatic step();
    @(posedge clk);
    #1;
    seq_phase = PHASE_W'((seq_phase + 1) % CELL_BEATS);
    seq_adm_valid = 1'b0;
    seq_flush_valid = flush_pending;
    seq_flush_port = PORT_W'(flush_port);
    flush_pending = 0;
    if (adm_pending) begin
      seq_adm_valid = 1'b1;
      seq_adm_in = '0;
      seq_adm_lane = 1'b0;
      seq_adm_class = '0;
      seq_adm_len = LEN_W'(adm_len);
      seq_adm_fanout = adm_fanout;
      adm_pending = 0;
    end
    drive_inputs();
    @(negedge clk);
    sample_outputs();
  endtask

  task automatic run_cells(input int cells);
    repeat (cells * CELL_BEATS) step();
  endtask

  task automatic set_rank_identity();
    for (int o = 0; o < RADIX; o++)
      for (int c = 0; c < NC; c++) seq_col_rank[(o*NC+c)*CLASS_W+:CLASS_W] = CLASS_W'(c);
  endtask

  task automatic set_rooms(input int room0, input int roomn);
    for (int o = 0; o < RADIX; o++) begin
      seq_col_room0[o*CRED_W+:CRED_W] = CRED_W'(room0);
      seq_col_roomn[o*CRED_W+:CRED_W] = CRED_W'(roomn);
    end
  endtask

  function automatic bit drained();
    for (int i = 0; i < RADIX; i++)
    for (int o = 0; o < RADIX; o++)
    for (int c = 0; c < NC; c++)
    if ((voq_expected[i][o][c].size() != 0) || (voq_left[i][o][c] != 0)) return 0;
    return 1;
  endfunction

  task automatic wait_drained(input int max_cells);
    int waited;
    waited = 0;
    while (!drained() && (waited < max_cells)) begin
      run_cells(1);
      waited++;
    end
    if (!drained()) fail("queues not drained");
  endtask

  // One packet of three cells is matched in three consecutive rounds
  task automatic test_single();
    queue_packet(1 % RADIX, 2 % RADIX, 0, 3);
    run_cells(5);
    if (cells_accepted != 3) fail($sformatf("%0d cells accepted, expected 3", cells_accepted));
  endtask

  // Every input sends single-cell packets to output 0; the grant pointer
  // must serve them in port order
  task automatic test_round_robin();
    int order[$];
    for (int rep = 0; rep < 3; rep++) for (int i = 0; i < RADIX; i++) queue_packet(i, 0, 0, 1);
    for (int lap = 0; lap < 3 * RADIX + 3; lap++) begin
      for (int o = 0; o < RADIX; o++) round_first_acc[o] = -1;
      run_cells(1);
      if (round_first_acc[0] >= 0) order.push_back(round_first_acc[0]);
    end
    wait_drained(8);
    if (order.size() != 3 * RADIX)
      fail($sformatf("%0d iteration 1 accepts at output 0", order.size()));
    for (int k = 0; k < order.size(); k++)
      if (order[k] != (k % RADIX)) fail($sformatf("grant %0d went to input %0d", k, order[k]));
  endtask

  // Random unicast traffic, every class, lengths 1 to 8
  task automatic test_random();
    for (int lap = 0; lap < 300; lap++) begin
      for (int i = 0; i < RADIX; i++)
      if ($urandom_range(99) < 20)
        queue_packet(i, $urandom_range(RADIX - 1), $urandom_range(NC - 1), $urandom_range(1, 8));
      run_cells(1);
    end
    wait_drained(2000);
  endtask

  // A packet longer than the room becomes a hold; once the hold is reserved
  // it is sent
  task automatic test_hold();
    set_rooms(EGR_CELLS, 2);
    queue_packet(0, 1 % RADIX, NC > 1 ? 1 : 0, 5);
    if (NC == 1) set_rooms(2, 2);
    run_cells(3);
    if (cells_accepted != 0) fail("packet above the room was accepted");
    if (hold_seen[1%RADIX] == 0) fail("no hold reported");
    else if ((hold_in[1%RADIX] != 0) || (hold_len[1%RADIX] != 5) ||
             (hold_class[1%RADIX] != (NC > 1 ? 1 : 0)))
      fail("hold report fields");
    seq_col_hold_valid[1%RADIX] = 1'b1;
    seq_col_hold_rsv[1%RADIX] = 1'b1;
    seq_col_hold_in[(1%RADIX)*PORT_W+:PORT_W] = '0;
    seq_col_hold_class[(1%RADIX)*CLASS_W+:CLASS_W] = CLASS_W'(NC > 1 ? 1 : 0);
    run_cells(8);
    if (cells_accepted != 5)
      fail($sformatf("%0d cells of the held packet accepted", cells_accepted));
    seq_col_hold_valid = '0;
    seq_col_hold_rsv   = '0;
    set_rooms(EGR_CELLS, EGR_CELLS);
  endtask

  // One multicast packet of two cells to every output but 0
  task automatic test_multicast();
    while (seq_phase != 2) step();
    adm_pending = 1;
    adm_fanout = {RADIX{1'b1}} & ~{{(RADIX - 1) {1'b0}}, 1'b1};
    adm_len = 2;
    run_cells(5);
    for (int o = 1; o < RADIX; o++)
      if (mc_cells[o] != 2)
        fail($sformatf("output %0d received %0d multicast cells", o, mc_cells[o]));
    if (mc_cells[0] != 0) fail("output 0 received multicast cells");
  endtask

  // A flushed column and a reinitialized row drop their queued cells
  task automatic test_flush();
    int start_count;
    while (seq_phase != 2) step();
    seq_row_en = '0;
    run_cells(1);
    queue_packet(1 % RADIX, 2 % RADIX, 0, 4);
    queue_packet(2 % RADIX, 3 % RADIX, NC - 1, 3);
    queue_packet(3 % RADIX, 0, 0, 2);
    run_cells(2);
    flush_pending = 1;
    flush_port = 2 % RADIX;
    step();
    seq_reinit[2%RADIX] = 1'b1;
    step();
    seq_reinit = '0;
    voq_expected[1%RADIX][2%RADIX][0].delete();
    voq_expected[2%RADIX][3%RADIX][NC-1].delete();
    voq_slots[1%RADIX][2%RADIX][0] = 0;
    voq_slots[2%RADIX][3%RADIX][NC-1] = 0;
    start_count = cells_accepted;
    while (seq_phase != 2) step();
    seq_row_en = '1;
    run_cells(6);
    if (cells_accepted - start_count != 2)
      fail($sformatf("%0d cells after flush and reinit, expected 2", cells_accepted - start_count));
    wait_drained(4);
  endtask

  initial begin
    string test;
    if (!$value$plusargs("test=%s", test)) test = "all";

    seq_phase = '0;
    voq_evt_valid = '0;
    voq_evt_enq = '0;
    voq_evt_len = '0;
    voq_evt_out = '0;
    voq_evt_class = '0;
    voq_evt_cells = '0;
    seq_row_en = '1;
    seq_col_en = '1;
    seq_col_hold_valid = '0;
    seq_col_hold_rsv = '0;
    seq_col_hold_mc = '0;
    seq_col_hold_in = '0;
    seq_col_hold_class = '0;
    seq_adm_valid = 1'b0;
    seq_adm_in = '0;
    seq_adm_lane = 1'b0;
    seq_adm_class = '0;
    seq_adm_len = '0;
    seq_adm_fanout = '0;
    seq_flush_valid = 1'b0;
    seq_flush_port = '0;
    seq_reinit = '0;
    set_rank_identity();
    set_rooms(EGR_CELLS, EGR_CELLS);

    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    @(negedge clk);

    if (test == "single" || test == "all") test_single();
    if (test == "round_robin" || test == "all") begin
      cells_accepted = 0;
      test_round_robin();
    end
    if (test == "hold" || test == "all") begin
      cells_accepted = 0;
      test_hold();
    end
    if (test == "random" || test == "all") test_random();
    if (test == "flush" || test == "all") test_flush();
    if (test == "multicast" || test == "all") test_multicast();

    $display("checked %0d unicast cells, %0d matches", cells_accepted, round_matches);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
