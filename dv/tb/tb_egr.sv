// Egress unit test against a packet model written from the interface specification

module tb_egr;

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

  localparam ARRIVE_PHASE = (DEQ_LAT + XBAR_LAT) % CELL_BEATS;
  localparam NUM_CTX = 2 * RADIX * NUM_CLASSES;
  localparam WATCHDOG_CYCLES = 400000;
  localparam START_CYCLES = 8;

  typedef struct {
    int src;
    int class_id;
    bit mc;
    int bytes;
    int cells;
    int err_cell;
    bit hdr_broken;
    int sent_cells;
    int done_cycle;
  } pkt_t;

  // A cell that belongs to no packet of the model, with its header given
  typedef struct {
    int src;
    int class_id;
    bit mc;
    bit first;
    int len;
    bit err;
  } raw_cell_t;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic [PHASE_W-1:0] phase;

  logic csr_port_en = 1'b1;
  logic xb_eg_valid = 1'b0;
  logic xb_eg_sop = 1'b0;
  logic [DATA_W-1:0] xb_eg_data = '0;
  logic [HDR_W-1:0] xb_eg_hdr = '0;
  logic seq_purge_valid = 1'b0;
  logic [PORT_W-1:0] seq_purge_src = '0;
  logic m_tready = 1'b0;

  wire m_tvalid;
  wire [DATA_W-1:0] m_tdata;
  wire [BEAT_BYTES-1:0] m_tkeep;
  wire m_tlast;
  wire [TDEST_OUT_W-1:0] m_tdest;
  wire [TUSER_OUT_W-1:0] m_tuser;
  wire egr_cred_valid;
  wire [CRED_W-1:0] egr_cred_cnt;
  wire egr_tx_pkt;
  wire egr_err_drop;
  wire egr_discard;
  wire egr_flush_busy;

  sxb_egr #(
      .PORT_ID(3),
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
      .seq_phase(phase),
      .csr_port_en(csr_port_en),
      .xb_eg_valid(xb_eg_valid),
      .xb_eg_sop(xb_eg_sop),
      .xb_eg_data(xb_eg_data),
      .xb_eg_hdr(xb_eg_hdr),
      .seq_purge_valid(seq_purge_valid),
      .seq_purge_src(seq_purge_src),
      .m_tvalid(m_tvalid),
      .m_tready(m_tready),
      .m_tdata(m_tdata),
      .m_tkeep(m_tkeep),
      .m_tlast(m_tlast),
      .m_tdest(m_tdest),
      .m_tuser(m_tuser),
      .egr_cred_valid(egr_cred_valid),
      .egr_cred_cnt(egr_cred_cnt),
      .egr_tx_pkt(egr_tx_pkt),
      .egr_err_drop(egr_err_drop),
      .egr_discard(egr_discard),
      .egr_flush_busy(egr_flush_busy)
  );

  always #5 clk = ~clk;

  // Cell-time phase, 0 in the first cycle after reset
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) phase <= '0;
    else phase <= (phase == PHASE_W'(CELL_BEATS - 1)) ? '0 : phase + 1'b1;
  end

  // Model state
  pkt_t pkts[$];
  int ctx_pkt[NUM_CTX];
  int expected[$];
  int credit;
  int errors;
  int cycles;
  int delivered;
  int err_drops_expected;
  int err_drops_seen;
  int discards_expected;
  int discards_seen;
  int tx_pkts_seen;
  int ready_percent = 100;
  int idle_percent = 10;
  int err_percent = 0;
  int broken_percent = 0;
  int mc_percent = 30;
  int max_cells = 6;
  int min_cells = 1;
  bit blocked[RADIX];
  bit traffic_on;
  bit no_new;
  bit full_cells;
  int line_bubbles;
  int force_cells[$];
  raw_cell_t raw_cells[$];
  int stray_percent = 0;
  int strays;
  int restarts;

  function automatic int ctx_index(bit mc, int src, int class_id);
    return (int'(mc) * RADIX + src) * NUM_CLASSES + class_id;
  endfunction

  function automatic logic [7:0] data_byte(int id, int index);
    int mix;
    mix = id * 1103 + index * 37 + (index >> 5) * (id + 11);
    return 8'(mix ^ (mix >> 8));
  endfunction

  function automatic int cell_bytes(int id, int cell_index);
    int rest;
    rest = pkts[id].bytes - cell_index * CELL_BYTES;
    return (rest > CELL_BYTES) ? CELL_BYTES : rest;
  endfunction

  task automatic fail(input string text);
    errors++;
    $error("%s", text);
  endtask

  // Drive one cell time, with or without a cell
  task automatic drive_cell(input int id);
    int cell_index;
    int valid_bytes;
    int valid_beats;
    bit broken;
    logic [HDR_W-1:0] hdr;
    cell_index = (id >= 0) ? pkts[id].sent_cells : 0;
    broken = (id >= 0) && pkts[id].hdr_broken && (cell_index == pkts[id].err_cell);
    valid_bytes = (id >= 0) ? cell_bytes(id, cell_index) : 0;
    valid_beats = (valid_bytes + BEAT_BYTES - 1) / BEAT_BYTES;
    hdr = '0;
    if (id >= 0) begin
      hdr[HDR_SRC_LSB+:HDR_SRC_W] = HDR_SRC_W'(pkts[id].src);
      hdr[HDR_CLASS_LSB+:HDR_CLASS_W] = HDR_CLASS_W'(pkts[id].class_id);
      hdr[HDR_MC_BIT] = pkts[id].mc;
      hdr[HDR_FIRST_BIT] = (cell_index == 0);
      hdr[HDR_LAST_BIT] = (cell_index == pkts[id].cells - 1);
      hdr[HDR_BYTES_LSB+:HDR_BYTES_W] = HDR_BYTES_W'(valid_bytes);
      hdr[HDR_LEN_LSB+:HDR_LEN_W] = HDR_LEN_W'(pkts[id].cells);
      hdr[HDR_DEST_LSB+:HDR_DEST_W] = 8'd3;
      hdr[HDR_ERR_BIT] = (cell_index == pkts[id].err_cell);
      // An uncorrectable header word: ERR from beat 0, and LAST and BYTES as
      // the buffer read them. The buffer sends every beat of such a cell.
      if (broken) begin
        hdr[HDR_LAST_BIT] = !hdr[HDR_LAST_BIT];
        hdr[HDR_BYTES_LSB+:HDR_BYTES_W] = hdr[HDR_BYTES_LSB+:HDR_BYTES_W] ^ 10'd48;
      end
    end
    for (int beat = 0; beat < CELL_BEATS; beat++) begin
      if (broken) begin
        xb_eg_valid = 1'b1;
        for (int k = 0; k < DATA_W; k += 32) xb_eg_data[k+:32] = $urandom();
      end else if (id >= 0 && beat < valid_beats) begin
        xb_eg_valid = 1'b1;
        for (int k = 0; k < BEAT_BYTES; k++) begin
          xb_eg_data[k*8+:8] = data_byte(id, cell_index * CELL_BYTES + beat * BEAT_BYTES + k);
        end
      end else begin
        // Padding beats may come with valid set and any data
        xb_eg_valid = (id >= 0) && ($urandom_range(1) == 1);
        for (int k = 0; k < DATA_W; k += 32) xb_eg_data[k+:32] = $urandom();
      end
      xb_eg_sop = (id >= 0) && (beat == 0);
      // The buffer finds a late word's error after beat 0, so ERR shows only
      // on the cell's last data beat here
      xb_eg_hdr = hdr;
      if (!broken && beat < valid_beats - 1) xb_eg_hdr[HDR_ERR_BIT] = 1'b0;
      @(negedge clk);
      // The packet is complete once the valid beats of its last cell are in
      if (id >= 0 && beat == valid_beats - 1) cell_arrived(id);
    end
    xb_eg_valid = 1'b0;
    xb_eg_sop   = 1'b0;
  endtask

  // Drive one full cell that no packet of the model owns
  task automatic drive_raw_cell(input raw_cell_t raw);
    logic [HDR_W-1:0] hdr;
    hdr = '0;
    hdr[HDR_SRC_LSB+:HDR_SRC_W] = HDR_SRC_W'(raw.src);
    hdr[HDR_CLASS_LSB+:HDR_CLASS_W] = HDR_CLASS_W'(raw.class_id);
    hdr[HDR_MC_BIT] = raw.mc;
    hdr[HDR_FIRST_BIT] = raw.first;
    hdr[HDR_BYTES_LSB+:HDR_BYTES_W] = HDR_BYTES_W'(CELL_BYTES);
    hdr[HDR_LEN_LSB+:HDR_LEN_W] = HDR_LEN_W'(raw.len);
    hdr[HDR_DEST_LSB+:HDR_DEST_W] = 8'd3;
    hdr[HDR_ERR_BIT] = raw.err;
    for (int beat = 0; beat < CELL_BEATS; beat++) begin
      xb_eg_valid = 1'b1;
      xb_eg_sop = (beat == 0);
      xb_eg_hdr = hdr;
      for (int k = 0; k < DATA_W; k += 32) xb_eg_data[k+:32] = $urandom();
      @(negedge clk);
    end
    xb_eg_valid = 1'b0;
    xb_eg_sop   = 1'b0;
  endtask

  // A continuation for a context with no open packet
  function automatic raw_cell_t stray_continuation(int src, int class_id, bit mc);
    raw_cell_t raw;
    raw.src = src;
    raw.class_id = class_id;
    raw.mc = mc;
    raw.first = 1'b0;
    raw.len = $urandom_range(1, MAX_PKT_CELLS);
    raw.err = ($urandom_range(3) == 0);
    return raw;
  endfunction

  // One bad cell among random traffic. Every kind counts once as an error
  // drop: a continuation with no open packet, a first cell with a length no
  // reservation can have and a cell of a class with no context are
  // discarded, and a first cell over an open packet drops that packet and
  // starts its own.
  task automatic drive_bad_cell();
    int active[$];
    int kind;
    int ctx;
    int id;
    raw_cell_t raw;
    for (int index = 0; index < NUM_CTX; index++) begin
      if (ctx_pkt[index] >= 0 && !blocked[pkts[ctx_pkt[index]].src]) active.push_back(index);
    end
    kind = $urandom_range(3);
    if (kind == 0 && active.size() > 0) begin
      ctx = active[$urandom_range(active.size()-1)];
      id  = ctx_pkt[ctx];
      id  = random_packet(pkts[id].src, pkts[id].class_id, pkts[id].mc);
      if (id >= 0) begin
        err_drops_expected++;
        restarts++;
        drive_cell(id);
        return;
      end
    end
    raw = stray_continuation($urandom_range(RADIX - 1), $urandom_range(NUM_CLASSES - 1),
                              ($urandom_range(99) < mc_percent));
    if (kind == 1) begin
      raw.first = 1'b1;
      raw.len   = ($urandom_range(1) == 0) ? 0 : MAX_PKT_CELLS + 1 + $urandom_range(3);
    end else if (kind == 3 && NUM_CLASSES < 8) begin
      raw.class_id = NUM_CLASSES + $urandom_range(7 - NUM_CLASSES);
      raw.first = $urandom_range(1);
    end else if (ctx_pkt[ctx_index(raw.mc, raw.src, raw.class_id)] >= 0) begin
      drive_cell(-1);
      return;
    end
    err_drops_expected++;
    strays++;
    drive_raw_cell(raw);
  endtask

  task automatic cell_arrived(input int id);
    pkts[id].sent_cells++;
    if (pkts[id].sent_cells == pkts[id].cells) begin
      ctx_pkt[ctx_index(pkts[id].mc, pkts[id].src, pkts[id].class_id)] = -1;
      if (pkts[id].err_cell >= 0) begin
        err_drops_expected++;
      end else if (!csr_port_en) begin
        discards_expected++;
      end else begin
        expected.push_back(id);
        pkts[id].done_cycle = cycles;
      end
    end
  endtask

  // Pick the next cell the way a scheduler could: continue a packet or start one
  function automatic int pick_cell();
    int   active[$];
    int   id;
    pkt_t pkt;
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      if (ctx_pkt[ctx] >= 0 && !blocked[pkts[ctx_pkt[ctx]].src]) active.push_back(ctx_pkt[ctx]);
    end
    if ($urandom_range(99) < idle_percent) return -1;
    if (no_new) return (active.size() > 0) ? active[$urandom_range(active.size()-1)] : -1;
    if (active.size() > 0 && $urandom_range(2) != 0) return active[$urandom_range(active.size()-1)];
    pkt.src = $urandom_range(RADIX - 1);
    pkt.class_id = $urandom_range(NUM_CLASSES - 1);
    pkt.mc = ($urandom_range(99) < mc_percent);
    if (blocked[pkt.src] || ctx_pkt[ctx_index(pkt.mc, pkt.src, pkt.class_id)] >= 0) begin
      return (active.size() > 0) ? active[0] : -1;
    end
    id = random_packet(pkt.src, pkt.class_id, pkt.mc);
    if (id < 0) return (active.size() > 0) ? active[0] : -1;
    return id;
  endfunction

  // A packet of random size for one context, or -1 when the credit is short
  function automatic int random_packet(int src, int class_id, bit mc);
    pkt_t pkt;
    int   id;
    pkt.src = src;
    pkt.class_id = class_id;
    pkt.mc = mc;
    case ($urandom_range(
        3
    ))
      0: pkt.bytes = 64 + $urandom_range(BEAT_BYTES);
      1: pkt.bytes = $urandom_range(64, CELL_BYTES);
      default: pkt.bytes = $urandom_range(64, max_cells * CELL_BYTES);
    endcase
    if (full_cells) pkt.bytes = $urandom_range(min_cells, max_cells) * CELL_BYTES;
    if (pkt.bytes > MAX_PKT_BYTES) pkt.bytes = MAX_PKT_BYTES;
    pkt.cells = (pkt.bytes + CELL_BYTES - 1) / CELL_BYTES;
    if (pkt.cells > credit) return -1;
    pkt.err_cell = ($urandom_range(99) < err_percent) ? $urandom_range(pkt.cells - 1) : -1;
    pkt.hdr_broken = ($urandom_range(99) < broken_percent);
    pkt.sent_cells = 0;
    credit -= pkt.cells;
    id = pkts.size();
    pkts.push_back(pkt);
    ctx_pkt[ctx_index(pkt.mc, pkt.src, pkt.class_id)] = id;
    return id;
  endfunction

  // Source of cells, one per cell time
  initial begin
    foreach (ctx_pkt[ctx]) ctx_pkt[ctx] = -1;
    @(posedge rst_n);
    forever begin
      @(negedge clk);
      if (phase == PHASE_W'(ARRIVE_PHASE)) begin
        while (1) begin
          if (raw_cells.size() > 0) drive_raw_cell(raw_cells.pop_front());
          else if (force_cells.size() > 0) drive_cell(force_cells.pop_front());
          else if (traffic_on && !no_new && stray_percent > 0 && $urandom_range(99) < stray_percent)
            drive_bad_cell();
          else drive_cell(traffic_on ? pick_cell() : -1);
          if (phase != PHASE_W'(ARRIVE_PHASE)) break;
        end
      end
    end
  end

  // Sink readiness
  always @(negedge clk) begin
    m_tready <= ($urandom_range(99) < ready_percent);
  end

  // Stream of one-cell packets with ERR, each a first cell over one of the
  // open packets listed, kept two cells ahead of the source
  bit stream_on;
  int stream_ctx[$];
  int stream_sent;

  always @(negedge clk) begin
    if (stream_on && force_cells.size() < 2) begin
      if (stream_ctx.size() == 0) begin
        fail("the stream ran out of open packets to drop");
        stream_on = 1'b0;
      end else begin
        int ctx;
        int old_id;
        int id;
        ctx = stream_ctx.pop_front();
        old_id = ctx_pkt[ctx];
        id = new_packet(pkts[old_id].src, pkts[old_id].class_id, pkts[old_id].mc, 64);
        pkts[id].err_cell = 0;
        err_drops_expected++;
        restarts++;
        stream_sent++;
        force_cells.push_back(id);
      end
    end
  end

  // Credits
  int largest_return;
  always @(posedge clk) begin
    if (rst_n && egr_cred_valid) begin
      if (int'(egr_cred_cnt) > largest_return) largest_return = int'(egr_cred_cnt);
      credit += int'(egr_cred_cnt);
      if (credit > EGR_CELLS) fail($sformatf("credit %0d above EGR_CELLS", credit));
    end
    if (rst_n && egr_err_drop) err_drops_seen++;
    if (rst_n && egr_discard) discards_seen++;
    if (rst_n && egr_tx_pkt) tx_pkts_seen++;
  end

  // Egress stream monitor
  int rx_id = -1;
  int rx_beat;
  bit in_packet;
  bit held;
  logic [DATA_W-1:0] held_data;
  logic [BEAT_BYTES-1:0] held_keep;
  logic held_last;
  logic [TDEST_OUT_W-1:0] held_dest;
  logic [TUSER_OUT_W-1:0] held_user;

  task automatic check_beat();
    int bytes_left;
    int beat_bytes;
    logic [BEAT_BYTES-1:0] keep;
    if (rx_id < 0) begin
      if (expected.size() == 0) begin
        fail("egress sent a packet that was not expected");
        return;
      end
      rx_id   = expected.pop_front();
      rx_beat = 0;
    end
    bytes_left = pkts[rx_id].bytes - rx_beat * BEAT_BYTES;
    beat_bytes = (bytes_left > BEAT_BYTES) ? BEAT_BYTES : bytes_left;
    keep = '0;
    for (int k = 0; k < beat_bytes; k++) keep[k] = 1'b1;
    if (m_tkeep !== keep)
      fail($sformatf("packet %0d beat %0d tkeep %h, expected %h", rx_id, rx_beat, m_tkeep, keep));
    if (m_tlast !== (bytes_left <= BEAT_BYTES))
      fail($sformatf("packet %0d beat %0d tlast %b", rx_id, rx_beat, m_tlast));
    if (m_tdest !== TDEST_OUT_W'(pkts[rx_id].src))
      fail($sformatf("packet %0d tdest %0d, expected %0d", rx_id, m_tdest, pkts[rx_id].src));
    if (m_tuser !== {pkts[rx_id].mc, 3'(pkts[rx_id].class_id)})
      fail($sformatf("packet %0d tuser %h", rx_id, m_tuser));
    for (int k = 0; k < beat_bytes; k++) begin
      if (m_tdata[k*8+:8] !== data_byte(rx_id, rx_beat * BEAT_BYTES + k)) begin
        fail($sformatf(
             "packet %0d beat %0d byte %0d is %h, expected %h",
             rx_id,
             rx_beat,
             k,
             m_tdata[k*8+:8],
             data_byte(
                 rx_id, rx_beat * BEAT_BYTES + k
             )
             ));
        break;
      end
    end
    rx_beat++;
    if (m_tlast) begin
      delivered++;
      rx_id = -1;
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      if (m_tvalid) fail("tvalid high in reset");
      in_packet = 1'b0;
      held = 1'b0;
    end else begin
      if (held) begin
        if (!m_tvalid) fail("tvalid dropped before tready");
        else if (m_tdata !== held_data || m_tkeep !== held_keep || m_tlast !== held_last ||
                 m_tdest !== held_dest || m_tuser !== held_user)
          fail("payload changed while tvalid && !tready");
      end
      if (in_packet && !m_tvalid) fail("tvalid gap inside a packet");
      if (m_tvalid && !in_packet && !held && !csr_port_en)
        fail("packet started on a disabled port");
      // A packet complete for some cycles must be on its way
      if (full_cells && !m_tvalid && expected.size() > 0 &&
          cycles - pkts[expected[0]].done_cycle > START_CYCLES) begin
        line_bubbles++;
      end
      if (m_tvalid && m_tready) begin
        check_beat();
        in_packet = !m_tlast;
      end
      held = m_tvalid && !m_tready;
      held_data = m_tdata;
      held_keep = m_tkeep;
      held_last = m_tlast;
      held_dest = m_tdest;
      held_user = m_tuser;
    end
  end

  // Watchdog
  always @(posedge clk) begin
    cycles++;
    if (cycles > WATCHDOG_CYCLES) begin
      $error("watchdog: no end after %0d cycles", WATCHDOG_CYCLES);
      $display("TEST FAILED");
      $finish;
    end
  end

  task automatic wait_cycles(input int count);
    repeat (count) @(negedge clk);
  endtask

  // Waits until every expected packet has left
  task automatic drain(input int limit);
    int waited = 0;
    while ((expected.size() > 0 || rx_id >= 0) && waited < limit) begin
      @(negedge clk);
      waited++;
    end
    wait_cycles(EGR_CELLS * 2 + 16 * CELL_BEATS);
    if (expected.size() > 0 || rx_id >= 0)
      fail($sformatf("%0d packets still expected after drain", expected.size()));
  endtask

  function automatic int active_count();
    int count = 0;
    foreach (ctx_pkt[ctx]) if (ctx_pkt[ctx] >= 0 && !blocked[pkts[ctx_pkt[ctx]].src]) count++;
    return count;
  endfunction

  // A packet of one context whose first cells are sent by the scenario
  function automatic int new_packet(int src, int class_id, bit mc, int bytes);
    pkt_t pkt;
    int   id;
    pkt.src = src;
    pkt.class_id = class_id;
    pkt.mc = mc;
    pkt.bytes = bytes;
    pkt.cells = (bytes + CELL_BYTES - 1) / CELL_BYTES;
    pkt.err_cell = -1;
    pkt.hdr_broken = 1'b0;
    pkt.sent_cells = 0;
    credit -= pkt.cells;
    id = pkts.size();
    pkts.push_back(pkt);
    ctx_pkt[ctx_index(mc, src, class_id)] = id;
    return id;
  endfunction

  // The reservations of a purged source come back whole
  task automatic purge_sources(input int sources[$], input int reserved);
    int base_credit;
    base_credit = credit;
    foreach (sources[index]) begin
      @(negedge clk);
      seq_purge_valid = 1'b1;
      seq_purge_src   = PORT_W'(sources[index]);
    end
    @(negedge clk);
    seq_purge_valid = 1'b0;
    wait_cycles(40 * CELL_BEATS + 4 * NUM_CLASSES * sources.size());
    if (credit - base_credit != reserved)
      fail($sformatf("purge returned %0d credits, expected %0d", credit - base_credit, reserved));
    foreach (sources[index]) begin
      foreach (ctx_pkt[ctx])
        if (ctx_pkt[ctx] >= 0 && pkts[ctx_pkt[ctx]].src == sources[index]) ctx_pkt[ctx] = -1;
      blocked[sources[index]] = 1'b0;
    end
  endtask

  // Scenarios
  task automatic scenario_unicast();
    $display("scenario: mixed traffic, sink always ready");
    ready_percent = 100;
    idle_percent  = 10;
    err_percent   = 0;
    run_to_end(600);
  endtask

  // Full cells every cell time: the output must keep up with the arrivals
  task automatic scenario_line_rate();
    $display("scenario: full cells at line rate");
    ready_percent = 100;
    idle_percent = 0;
    full_cells = 1'b1;
    line_bubbles = 0;
    run_to_end(1000);
    full_cells = 1'b0;
    if (line_bubbles > 0) fail($sformatf("%0d idle cycles with packets waiting", line_bubbles));
  endtask

  task automatic scenario_slow_sink();
    $display("scenario: mixed traffic, random sink");
    ready_percent = 60;
    idle_percent  = 5;
    run_to_end(600);
  endtask

  task automatic scenario_errors();
    $display("scenario: uncorrectable cells");
    ready_percent = 80;
    err_percent   = 25;
    run_to_end(400);
    err_percent = 0;
  endtask

  // Cells with a broken header word. The egress must end each packet after
  // the cells its first cell reserved, whatever the LAST flag says, drop it
  // whole and take the next packet of the same context. First a 3-cell
  // packet broken on its middle and then on its last cell, each followed by
  // a packet of the same context, then random traffic.
  task automatic scenario_broken_headers();
    int drops_before;
    int delivered_before;
    $display("scenario: cells with an uncorrectable header");
    ready_percent = 100;
    idle_percent = 0;
    for (int bad_index = 1; bad_index < 3; bad_index++) begin
      for (int cast = 0; cast < 2; cast++) begin
        int id;
        drops_before = err_drops_seen;
        delivered_before = delivered;
        id = new_packet(4 % RADIX, NUM_CLASSES - 1, cast[0], 3 * CELL_BYTES - 9);
        pkts[id].err_cell = bad_index;
        pkts[id].hdr_broken = 1'b1;
        repeat (3) force_cells.push_back(id);
        while (force_cells.size() > 0) @(negedge clk);
        id = new_packet(4 % RADIX, NUM_CLASSES - 1, cast[0], 2 * CELL_BYTES);
        repeat (2) force_cells.push_back(id);
        while (force_cells.size() > 0) @(negedge clk);
        drain(20000);
        if (err_drops_seen - drops_before != 1 || delivered - delivered_before != 1)
          fail($sformatf("broken header on cell %0d: %0d drops and %0d packets sent, expected 1 and 1",
                         bad_index, err_drops_seen - drops_before, delivered - delivered_before));
        if (credit != EGR_CELLS)
          fail($sformatf("broken header on cell %0d: credit %0d, expected %0d", bad_index, credit,
                         EGR_CELLS));
      end
    end
    ready_percent = 80;
    idle_percent = 10;
    err_percent = 25;
    broken_percent = 100;
    run_to_end(400);
    err_percent = 0;
    broken_percent = 0;
  endtask

  // Runs traffic, then finishes started packets and drains
  task automatic run_to_end(input int cell_times);
    int saved_idle;
    saved_idle = idle_percent;
    traffic_on = 1'b1;
    wait_cycles(cell_times * CELL_BEATS);
    // From here only packets in progress continue
    idle_percent = 0;
    no_new = 1'b1;
    while (active_count() > 0) wait_cycles(CELL_BEATS);
    traffic_on = 1'b0;
    no_new = 1'b0;
    idle_percent = saved_idle;
    drain(200000);
  endtask

  task automatic scenario_purge();
    int victim;
    int reserved;
    int sources[$];
    $display("scenario: purge of one source");
    ready_percent = 100;
    idle_percent = 0;
    mc_percent = 50;
    victim = 1;
    // Partial packets of the victim, then traffic of others
    reserved = 0;
    for (int class_id = 0; class_id < NUM_CLASSES; class_id++) begin
      for (int cast = 0; cast < 2; cast++) begin
        int id;
        if (credit < 3 + 8) continue;
        id = new_packet(victim, class_id, cast[0], 3 * CELL_BYTES);
        reserved += 3;
        // One or two cells of it arrive
        force_cells.push_back(id);
        if (class_id % 2 == 0) force_cells.push_back(id);
      end
    end
    while (force_cells.size() > 0) @(negedge clk);
    blocked[victim] = 1'b1;
    run_to_end(100);
    sources.push_back(victim);
    purge_sources(sources, reserved);
    // The freed cells are usable again
    run_to_end(200);
  endtask

  // A purge while nearly every cell time brings a one-cell packet with ERR.
  // The purge splices before the error drops, so they add nothing to its
  // bound.
  task automatic scenario_purge_err_load();
    int victim = 1;
    int partial = 0;
    int waited = 0;
    int limit;
    $display("scenario: purge under an error drop in every cell time");
    ready_percent = 100;
    idle_percent = 0;
    mc_percent = 30;
    for (int class_id = 0; class_id < NUM_CLASSES; class_id++) begin
      for (int cast = 0; cast < 2; cast++) begin
        int id;
        if (credit < 3 + 16) continue;
        id = new_packet(victim, class_id, cast[0], 3 * CELL_BYTES);
        force_cells.push_back(id);
        partial++;
      end
    end
    while (force_cells.size() > 0) @(negedge clk);
    blocked[victim] = 1'b1;

    err_percent = 100;
    full_cells = 1'b1;
    min_cells = 1;
    max_cells = 1;
    traffic_on = 1'b1;
    wait_cycles(20 * CELL_BEATS);
    @(negedge clk);
    seq_purge_valid = 1'b1;
    seq_purge_src   = PORT_W'(victim);
    @(negedge clk);
    seq_purge_valid = 1'b0;
    while (egr_flush_busy && waited < 100 * CELL_BEATS * (partial + 1)) begin
      @(negedge clk);
      waited++;
    end
    limit = 4 + 7 * partial;
    if (egr_flush_busy || waited + 1 > limit)
      fail($sformatf("purge of %0d packets under error drops took %0d cycles, limit %0d", partial,
                     waited + 1, limit));

    // Only packets in progress finish, then the rest drains
    no_new = 1'b1;
    while (active_count() > 0) wait_cycles(CELL_BEATS);
    traffic_on = 1'b0;
    no_new = 1'b0;
    err_percent = 0;
    full_cells = 1'b0;
    max_cells = 6;
    foreach (ctx_pkt[ctx]) if (ctx_pkt[ctx] >= 0 && pkts[ctx_pkt[ctx]].src == victim) ctx_pkt[ctx] = -1;
    blocked[victim] = 1'b0;
    drain(200000);
  endtask

  // The worst traffic for a purge at CELL_BEATS 4. Every cell time brings a
  // one-cell packet with ERR that is also a first cell over an open packet of
  // another source, so each cell time has an arrival, a drop under a first
  // cell and a packet completing with ERR, while the sender frees stored
  // packets of 64 bytes (the shortest legal ones, one cell each) in the other
  // odd slot. The purge of a source with a partial packet in every class and
  // cast must end within 4 + 7 * N cycles of its strobe, and within 7 + 4 * N,
  // the worst case of the engine, at every strobe phase. The last rounds stop
  // the stream during the purge, so that a packet completes in the cycle its
  // waiting chain is spliced.
  task automatic scenario_purge_progress();
    int victim;
    int partial;
    int open_count;
    int backlog;
    int backlog_src;
    int id;
    int offset;
    int cut;
    int age;
    int longest;
    int frees;
    int free_cycles;
    int arrivals;
    int drops;
    int completions;
    int whole;
    int drops_before;
    int sent_before;
    int delivered_before;
    int push_phase[$];
    int drop_slot;
    int needed;
    $display("scenario: purge under a stream of error drops and drops under a first cell");
    dut.u_egr_chk.stray_allowed = 1'b1;
    traffic_on = 1'b0;
    idle_percent = 0;
    victim = 1;
    backlog_src = 2 % RADIX;
    drop_slot = (ARRIVE_PHASE + 1) % CELL_BEATS;
    longest = 0;
    frees = 0;
    free_cycles = 0;
    largest_return = 0;
    // Cell times of stream: up to 32 to release the sink and align the
    // sender, and the purge. The sender frees a cell every four cycles.
    open_count = 32 + (7 + 8 * NUM_CLASSES) / CELL_BEATS;
    backlog = 4 + (open_count * CELL_BEATS) / 4;
    needed = 2 * NUM_CLASSES * 3 + 2 * open_count + backlog;
    if (CELL_BYTES < 64 || needed > EGR_CELLS) begin
      fail($sformatf("the scenario needs a cell of 64 bytes and %0d cells, not %0d and %0d", needed,
                     CELL_BYTES, EGR_CELLS));
      return;
    end

    for (int round = 0; round < CELL_BEATS + 4; round++) begin
      offset = (round < CELL_BEATS) ? round : CELL_BEATS - 2;
      cut = (round < CELL_BEATS) ? 0 : round - CELL_BEATS + 1;
      drops_before = err_drops_seen;
      sent_before = stream_sent;
      delivered_before = delivered;

      // Partial packets of the victim, open packets of others and the backlog
      // behind a stalled sink
      ready_percent = 0;
      wait_cycles(2);
      partial = 0;
      for (int class_id = 0; class_id < NUM_CLASSES; class_id++) begin
        for (int cast = 0; cast < 2; cast++) begin
          force_cells.push_back(new_packet(victim, class_id, cast[0], 3 * CELL_BYTES));
          partial++;
        end
      end
      stream_ctx.delete();
      for (int index = 0; index < NUM_CTX && stream_ctx.size() < open_count; index++) begin
        int src;
        src = (index / NUM_CLASSES) % RADIX;
        if (src == victim || src == backlog_src || ctx_pkt[index] >= 0) continue;
        id = new_packet(src, index % NUM_CLASSES, index >= RADIX * NUM_CLASSES, 2 * CELL_BYTES);
        force_cells.push_back(id);
        stream_ctx.push_back(index);
      end
      for (int count = 0; count < backlog; count++) begin
        force_cells.push_back(new_packet(backlog_src, 0, 1'b0, 64));
      end
      while (force_cells.size() > 0) @(negedge clk);
      wait_cycles(2 * CELL_BEATS);
      if (!m_tvalid || expected.size() < backlog - 4) fail("no backlog behind the stalled sink");

      // Stream and sender at their full rates. The sender must not free its
      // cells in the odd slot of the drops, and a stalled cycle moves its
      // frees to the other one.
      stream_on = 1'b1;
      ready_percent = 100;
      wait_cycles(2 * CELL_BEATS);
      for (int attempt = 0; attempt < 6; attempt++) begin
        push_phase.delete();
        for (int cycle = 0; cycle < 2 * CELL_BEATS; cycle++) begin
          @(negedge clk);
          if (dut.fl_push) push_phase.push_back(int'(phase));
        end
        if (push_phase.size() > 0 && !(drop_slot inside {push_phase})) break;
        ready_percent = 0;
        @(negedge clk);
        ready_percent = 100;
        wait_cycles(CELL_BEATS);
      end
      if (push_phase.size() == 0 || drop_slot inside {push_phase})
        fail("the sender's frees could not be moved off the slot of the drops");

      // Purge strobe in the chosen phase, then the window until the flag falls
      while (phase != PHASE_W'((ARRIVE_PHASE + offset) % CELL_BEATS)) @(negedge clk);
      seq_purge_valid = 1'b1;
      seq_purge_src   = PORT_W'(victim);
      @(negedge clk);
      seq_purge_valid = 1'b0;
      age = 1;
      arrivals = 0;
      drops = 0;
      completions = 0;
      push_phase.delete();
      while (egr_flush_busy && age < 100 * CELL_BEATS * (partial + 1)) begin
        if (cut > 0 && age == cut * CELL_BEATS) stream_on = 1'b0;
        arrivals += int'(dut.arr_alloc);
        drops += int'(dut.fl_drop);
        completions += int'(dut.err_done);
        if (dut.fl_push) push_phase.push_back(int'(phase));
        @(negedge clk);
        age++;
      end
      if (egr_flush_busy || age > 4 + 7 * partial)
        fail($sformatf("purge of %0d packets at phase %0d took %0d cycles, bound %0d", partial,
                       (ARRIVE_PHASE + offset) % CELL_BEATS, age, 4 + 7 * partial));
      if (age > 7 + 4 * partial)
        fail($sformatf("purge of %0d packets at phase %0d took %0d cycles, over the worst case %0d",
                       partial, (ARRIVE_PHASE + offset) % CELL_BEATS, age, 7 + 4 * partial));
      if (age > longest) longest = age;

      // In a round that does not cut the stream, every whole cell time of the
      // cycles sampled after the strobe brought its arrival, drop, completion
      // and frees
      whole = (age - 1) / CELL_BEATS;
      if (cut == 0) begin
        frees += push_phase.size();
        free_cycles += age;
        if (!stream_on || arrivals < whole || drops < whole - 1 || completions < whole - 1 ||
            4 * push_phase.size() < whole * CELL_BEATS - 4 || drop_slot inside {push_phase})
          fail($sformatf("purge of %0d cycles met %0d arrivals, %0d drops, %0d ERR and %0d frees",
                         age, arrivals, drops, completions, push_phase.size()));
      end

      // The open packets left are finished, and everything drains
      stream_on = 1'b0;
      while (force_cells.size() > 0) @(negedge clk);
      foreach (ctx_pkt[index]) begin
        if (ctx_pkt[index] >= 0 && pkts[ctx_pkt[index]].src == victim) ctx_pkt[index] = -1;
      end
      foreach (stream_ctx[index]) force_cells.push_back(ctx_pkt[stream_ctx[index]]);
      while (force_cells.size() > 0) @(negedge clk);
      wait_cycles(2 * CELL_BEATS);
      check_step("purge under the stream", drops_before, 2 * (stream_sent - sent_before),
                 delivered_before, backlog + stream_ctx.size());
    end

    $display("purge under the stream: longest %0d cycles for %0d packets, bound %0d, worst %0d",
             longest, partial, 4 + 7 * partial, 7 + 4 * partial);
    $display("purge under the stream: sender freed %0d cells in %0d cycles of purge", frees,
             free_cycles);
    $display("purge under the stream: %0d ERR packets joined a waiting chain, at most %0d at once",
             dut.u_egr_chk.err_joins, dut.u_egr_chk.err_most_pkts);
    $display("purge under the stream: %0d completed as their chain was spliced, largest return %0d",
             dut.u_egr_chk.err_meets, largest_return);
    // Only CELL_BEATS 4 leaves the error drops so few slots that they queue
    if (CELL_BEATS == 4 && (dut.u_egr_chk.err_joins == 0 || dut.u_egr_chk.err_most_pkts < 2))
      fail("no packet dropped for ERR waited behind another");
    if (CELL_BEATS == 4 && dut.u_egr_chk.err_meets == 0)
      fail("no packet completed in the cycle its chain was spliced");
    dut.u_egr_chk.stray_allowed = 1'b0;
  endtask

  // Two sources purged in consecutive cycles while the sink is stalled. One
  // holds a jumbo of which only a few cells have arrived.
  task automatic scenario_purge_stalled();
    int jumbo;
    int jumbo_cells;
    int reserved;
    int sources[$];
    $display("scenario: purge of two sources, jumbo partly arrived, sink stalled");
    sources.push_back(2 % RADIX);
    sources.push_back(RADIX - 1);
    ready_percent = 0;
    idle_percent = 0;
    mc_percent = 30;
    reserved = 0;

    jumbo = new_packet(sources[0], 0, 1'b0, MAX_PKT_BYTES);
    jumbo_cells = pkts[jumbo].cells;
    reserved += jumbo_cells;
    for (int count = 0; count < 4 && count < jumbo_cells - 1; count++) force_cells.push_back(jumbo);
    for (int class_id = 0; class_id < NUM_CLASSES; class_id++) begin
      for (int cast = 0; cast < 2; cast++) begin
        int id;
        if (ctx_pkt[ctx_index(cast[0], sources[1], class_id)] >= 0 || credit < 2 + 16) continue;
        id = new_packet(sources[1], class_id, cast[0], 2 * CELL_BYTES - 5);
        reserved += 2;
        force_cells.push_back(id);
      end
    end
    if (credit >= 3 + 16) begin
      force_cells.push_back(new_packet(sources[0], NUM_CLASSES - 1, 1'b1, 3 * CELL_BYTES));
      reserved += 3;
      force_cells.push_back(force_cells[$]);
    end
    while (force_cells.size() > 0) @(negedge clk);

    // Other sources fill the memory behind the stalled sink
    blocked[sources[0]] = 1'b1;
    blocked[sources[1]] = 1'b1;
    traffic_on = 1'b1;
    wait_cycles(30 * CELL_BEATS);
    no_new = 1'b1;
    while (active_count() > 0) wait_cycles(CELL_BEATS);
    traffic_on = 1'b0;
    no_new = 1'b0;
    if (!m_tvalid || expected.size() == 0) fail("no packet waits behind the stalled sink");

    purge_sources(sources, reserved);
    if (m_tvalid && m_tready) fail("sink not stalled during the purge");

    // Stored packets leave and every credit is back
    ready_percent = 100;
    drain(200000);
    if (credit != EGR_CELLS)
      fail($sformatf("credit %0d after the purge, expected %0d", credit, EGR_CELLS));
    run_to_end(100);
  endtask

  // Partial packets are purged whole and every stored packet is discarded,
  // except one whose first beat is already up. Called at a falling edge, where
  // a beat shown and not taken at the last rising edge is still on the wires.
  task automatic disable_now(output bit presented);
    int partial;
    int kept[$];
    traffic_on = 1'b0;
    csr_port_en = 1'b0;
    presented = held && rx_id < 0;
    if (presented) kept.push_back(expected.pop_front());
    while (expected.size() > 0) begin
      void'(expected.pop_front());
      discards_expected++;
    end
    expected = kept;

    // The scheduler stops at once, so only the cell on the wires completes
    wait_cycles(CELL_BEATS);
    partial = 0;
    foreach (ctx_pkt[ctx]) begin
      if (ctx_pkt[ctx] >= 0) begin
        partial++;
        ctx_pkt[ctx] = -1;
      end
    end
    discards_expected += partial;
  endtask

  task automatic scenario_disable();
    int delivered_before;
    int discards_before;
    bit presented;
    $display("scenario: port disable with the sink stalled and a packet waiting");
    ready_percent = 0;
    idle_percent = 0;
    mc_percent = 30;
    max_cells = 3;
    traffic_on = 1'b1;
    wait_cycles(40 * CELL_BEATS);
    if (!m_tvalid || rx_id >= 0) fail("no packet waits unstarted at the disable");

    delivered_before = delivered;
    discards_before  = discards_seen;
    disable_now(presented);
    if (!presented) fail("no first beat presented at the disable");
    wait_cycles(8 * CELL_BEATS);
    if (!m_tvalid) fail("the presented packet was not kept");
    ready_percent = 70;
    drain(200000);
    wait_cycles(8 * CELL_BEATS + 4 * RADIX);
    if (credit != EGR_CELLS)
      fail($sformatf("credit %0d after the disable, expected %0d", credit, EGR_CELLS));
    if (delivered != delivered_before + 1)
      fail($sformatf("%0d packets left the disabled port, expected the presented one",
                     delivered - delivered_before));
    if (discards_seen == discards_before) fail("no packet was discarded");
    $display("disable: %0d discarded", discards_seen - discards_before);
    csr_port_en = 1'b1;
    max_cells   = 6;
    run_to_end(300);
  endtask

  task automatic scenario_disable_started();
    int delivered_before;
    int discards_before;
    int started;
    bit presented;
    $display("scenario: port disable inside a packet with the sink stalled");
    ready_percent = 100;
    idle_percent = 0;
    full_cells = 1'b1;
    min_cells = 3;
    traffic_on = 1'b1;
    wait_cycles(20 * CELL_BEATS);
    // Stall the sink inside a packet and let more packets complete
    while (rx_id < 0 || pkts[rx_id].bytes - rx_beat * BEAT_BYTES < 2 * BEAT_BYTES) @(negedge clk);
    ready_percent = 0;
    @(negedge clk);
    m_tready = 1'b0;
    started = rx_id;
    wait_cycles(10 * CELL_BEATS);
    for (int wait_count = 0; wait_count < 100 && expected.size() == 0; wait_count++) begin
      wait_cycles(CELL_BEATS);
    end
    if (expected.size() == 0) fail("no packet stored behind the started one");

    delivered_before = delivered;
    discards_before  = discards_seen;
    disable_now(presented);
    wait_cycles(20 * CELL_BEATS);
    if (!m_tvalid) fail("the started packet was not kept");

    // The port comes back before the sink moves. The packets stored behind
    // the started one must still be discarded.
    csr_port_en = 1'b1;
    wait_cycles(2 * CELL_BEATS);
    ready_percent = 70;
    drain(200000);
    wait_cycles(8 * CELL_BEATS + 4 * RADIX);
    if (delivered != delivered_before + 1) begin
      fail($sformatf("%0d packets left after the disable, expected the started packet %0d",
                     delivered - delivered_before, started));
    end
    if (credit != EGR_CELLS)
      fail($sformatf("credit %0d after the disable, expected %0d", credit, EGR_CELLS));
    $display("disable inside a packet: %0d discarded", discards_seen - discards_before);
    full_cells = 1'b0;
    min_cells = 1;
    run_to_end(200);
  endtask

  // One packet presented to the stalled sink, the next one already taken by
  // the sender, one more stored and one partly arrived. The port comes back
  // before the sink moves: only the presented packet leaves.
  task automatic scenario_disable_presented();
    int delivered_before;
    int discards_before;
    int first;
    int next;
    int stored;
    int partial;
    bit presented;
    $display("scenario: port disable with a first beat presented and the next packet prefetched");
    ready_percent = 0;
    idle_percent = 0;
    traffic_on = 1'b0;
    wait_cycles(2);

    first = new_packet(0, 0, 1'b0, 64);
    force_cells.push_back(first);
    next = new_packet(1 % RADIX, 0, 1'b1, CELL_BYTES + 16);
    repeat (2) force_cells.push_back(next);
    stored = new_packet(2 % RADIX, NUM_CLASSES - 1, 1'b0, 3 * CELL_BYTES - 7);
    repeat (3) force_cells.push_back(stored);
    partial = new_packet(3 % RADIX, 0, 1'b0, 3 * CELL_BYTES);
    repeat (2) force_cells.push_back(partial);
    while (force_cells.size() > 0) @(negedge clk);
    wait_cycles(4 * CELL_BEATS);

    if (!m_tvalid || rx_id >= 0 || expected.size() != 3 || expected[0] != first)
      fail("the first packet is not waiting alone at the stalled sink");
    // At DATA_W 64 a 64-byte packet fills the output buffer and the memory
    // output, so the sender cannot move on to the next packet
    if (4 * BEAT_BYTES >= 64 && !(dut.u_tx.rd_busy && dut.u_tx.rd_src == PORT_W'(pkts[next].src)))
      fail("the sender has not taken the packet behind the presented one");

    delivered_before = delivered;
    discards_before  = discards_seen;
    disable_now(presented);
    if (!presented) fail("no first beat presented at the disable");
    wait_cycles(2 * CELL_BEATS);
    csr_port_en = 1'b1;
    wait_cycles(12 * CELL_BEATS);
    if (!m_tvalid || rx_id >= 0) fail("the presented first beat was not kept");
    if (discards_seen - discards_before != 1)
      fail($sformatf("%0d discards before the sink moved, expected the partial packet",
                     discards_seen - discards_before));

    ready_percent = 100;
    drain(200000);
    wait_cycles(8 * CELL_BEATS + 4 * RADIX);
    if (delivered != delivered_before + 1)
      fail($sformatf("%0d packets left after the disable, expected 1",
                     delivered - delivered_before));
    if (discards_seen - discards_before != 3)
      fail($sformatf("%0d discards after the disable, expected 3",
                     discards_seen - discards_before));
    if (credit != EGR_CELLS)
      fail($sformatf("credit %0d after the disable, expected %0d", credit, EGR_CELLS));
    run_to_end(100);
  endtask

  // Sends cells of a packet, or the stray cells of a scenario, and waits
  task automatic send_cells(input int id, input int count);
    repeat (count) force_cells.push_back(id);
    while (force_cells.size() > 0 || raw_cells.size() > 0) @(negedge clk);
    wait_cycles(2 * CELL_BEATS);
  endtask

  task automatic send_raw(input raw_cell_t raw);
    raw_cells.push_back(raw);
    while (raw_cells.size() > 0) @(negedge clk);
    wait_cycles(2 * CELL_BEATS);
  endtask

  // Checks the error drops and credit seen since a step began, and that the
  // memory is whole again once the step's packets have left
  task automatic check_step(input string step, input int drops_before, input int drops,
                            input int delivered_before, input int packets);
    drain(20000);
    if (err_drops_seen - drops_before != drops)
      fail($sformatf("%s: %0d error drops, expected %0d", step, err_drops_seen - drops_before,
                     drops));
    if (delivered - delivered_before != packets)
      fail($sformatf("%s: %0d packets sent, expected %0d", step, delivered - delivered_before,
                     packets));
    if (credit != EGR_CELLS)
      fail($sformatf("%s: credit %0d, expected %0d", step, credit, EGR_CELLS));
    if (dut.fl_free_cnt != EGR_CELLS)
      fail($sformatf("%s: %0d cells free at idle, expected %0d", step, dut.fl_free_cnt, EGR_CELLS));
  endtask

  // Cells that no open packet owns. Each is discarded without taking a cell
  // or credit and counts once in the error drops, and the context then takes
  // its next packet as usual.
  task automatic scenario_stray_cells();
    int src;
    int class_id;
    int drops_before;
    int delivered_before;
    int old_id;
    int id;
    raw_cell_t raw;
    $display("scenario: stray cells");
    dut.u_egr_chk.stray_allowed = 1'b1;
    ready_percent = 100;
    idle_percent = 0;
    traffic_on = 1'b0;
    src = 5 % RADIX;
    class_id = 1 % NUM_CLASSES;

    for (int cast = 0; cast < 2; cast++) begin
      // A continuation on an idle output, then a packet of that context
      drops_before = err_drops_seen;
      delivered_before = delivered;
      err_drops_expected += 1;
      send_raw(stray_continuation(src, class_id, cast[0]));
      if (credit != EGR_CELLS) fail("a stray cell on an idle output returned credit");
      send_cells(new_packet(src, class_id, cast[0], 2 * CELL_BYTES), 2);
      check_step("continuation on an idle output", drops_before, 1, delivered_before, 1);

      // The rest of a packet whose source was purged
      drops_before = err_drops_seen;
      delivered_before = delivered;
      old_id = new_packet(src, class_id, cast[0], 4 * CELL_BYTES - 3);
      send_cells(old_id, 2);
      begin
        int sources[$];
        sources.push_back(src);
        purge_sources(sources, 4);
      end
      raw = stray_continuation(src, class_id, cast[0]);
      raw.len = 4;
      raw.err = 1'b0;
      err_drops_expected += 2;
      send_raw(raw);
      send_raw(raw);
      send_cells(new_packet(src, class_id, cast[0], 3 * CELL_BYTES), 3);
      check_step("continuations after a purge", drops_before, 2, delivered_before, 1);

      // One cell more than the packet reserved
      drops_before = err_drops_seen;
      delivered_before = delivered;
      id = new_packet(src, class_id, cast[0], 2 * CELL_BYTES - 40);
      send_cells(id, 2);
      raw.len = 2;
      err_drops_expected += 1;
      send_raw(raw);
      check_step("continuation after the last cell", drops_before, 1, delivered_before, 1);

      // First cells with no valid length, alone and over an open packet
      drops_before = err_drops_seen;
      delivered_before = delivered;
      raw.first = 1'b1;
      raw.len = 0;
      err_drops_expected += 4;
      send_raw(raw);
      raw.len = MAX_PKT_CELLS + 1;
      send_raw(raw);
      id = new_packet(src, class_id, cast[0], 3 * CELL_BYTES);
      send_cells(id, 1);
      raw.len = 0;
      send_raw(raw);
      raw.len = MAX_PKT_CELLS + 1;
      send_raw(raw);
      send_cells(id, 2);
      check_step("first cells with no valid length", drops_before, 4, delivered_before, 1);

      // Cells of a class with no context, on the last context number
      if (NUM_CLASSES < 8) begin
        drops_before = err_drops_seen;
        delivered_before = delivered;
        raw = stray_continuation(RADIX - 1, NUM_CLASSES + $urandom_range(7 - NUM_CLASSES),
                                 cast[0]);
        err_drops_expected += 2;
        send_raw(raw);
        raw.first = 1'b1;
        raw.len   = 2;
        send_raw(raw);
        check_step("cells of a class with no context", drops_before, 2, delivered_before, 0);
      end

      // A first cell over an open packet drops that packet and returns its
      // reservation, and its own packet goes through
      for (int sent = 1; sent < 3; sent++) begin
        drops_before = err_drops_seen;
        delivered_before = delivered;
        old_id = new_packet(src, class_id, cast[0], 3 * CELL_BYTES - 1);
        if (sent == 2) pkts[old_id].err_cell = 0;
        send_cells(old_id, sent);
        id = new_packet(src, class_id, cast[0], 2 * CELL_BYTES - 7);
        err_drops_expected += 1;
        send_cells(id, 2);
        check_step("first cell over an open packet", drops_before, 1, delivered_before, 1);
      end
    end
    dut.u_egr_chk.stray_allowed = 1'b0;
  endtask

  // A purge of a source around the arrival of a continuation of its open
  // packet, at every offset from a few cycles after the cell to several
  // before it, once for a middle cell and once for the last cell. The cell
  // either joins its packet before the purge reads the context or is
  // discarded. A packet that the last cell completed is sent whole and the
  // purge leaves it alone. Every other packet is purged, and each returns
  // its LEN once. The sink is stalled until the outcome is known.
  task automatic scenario_stray_purge_race();
    int src;
    int id;
    int cells;
    int drops_before;
    int delivered_before;
    int drops;
    int lead;
    int cell_time_ahead;
    int discarded[2];
    $display("scenario: purge against a continuation, every offset");
    dut.u_egr_chk.stray_allowed = 1'b1;
    idle_percent = 0;
    traffic_on = 1'b0;
    src = 6 % RADIX;
    for (int last = 0; last < 2; last++) begin
      discarded[last] = 0;
      for (int offset = -3; offset <= 8; offset++) begin
        drops_before = err_drops_seen;
        delivered_before = delivered;
        ready_percent = 0;
        cells = last ? 2 : 3;
        id = new_packet(src, 0, offset[0], cells * CELL_BYTES);
        send_cells(id, 1);

        // From a cycle just after an arrival slot, the cell goes into the slot
        // cell_time_ahead cell times on and the purge offset cycles before it
        while (phase != PHASE_W'((ARRIVE_PHASE + 1) % CELL_BEATS)) @(negedge clk);
        cell_time_ahead = (offset > CELL_BEATS - 2) ? 1 : 0;
        lead = CELL_BEATS - 1 + cell_time_ahead * CELL_BEATS;
        fork
          begin
            repeat (lead - CELL_BEATS + 1) @(negedge clk);
            force_cells.push_back(id);
          end
          begin
            repeat (lead - offset) @(negedge clk);
            seq_purge_valid = 1'b1;
            seq_purge_src   = PORT_W'(src);
            @(negedge clk);
            seq_purge_valid = 1'b0;
          end
        join
        wait_cycles(40 * CELL_BEATS);

        drops = err_drops_seen - drops_before;
        if (drops > 1) fail($sformatf("purge at offset %0d: %0d error drops", offset, drops));
        discarded[last] += drops;
        err_drops_expected += drops;
        ctx_pkt[ctx_index(offset[0], src, 0)] = -1;
        if (last && drops > 0) begin
          foreach (expected[index]) if (expected[index] == id) expected.delete(index);
        end
        ready_percent = 100;
        check_step(last ? "purge against a last cell" : "purge against a middle cell", drops_before,
                   drops, delivered_before, (last && drops == 0) ? 1 : 0);
      end
      $display("purge against a %s cell: cell discarded at %0d of 12 offsets",
               last ? "last" : "middle", discarded[last]);
      if (discarded[last] == 0 || discarded[last] == 12)
        fail("the purge did not meet the cell from both sides");
    end
    dut.u_egr_chk.stray_allowed = 1'b0;
  endtask

  // Bad cells among random traffic at a random sink
  task automatic scenario_stray_traffic();
    int strays_before;
    int restarts_before;
    $display("scenario: bad cells among random traffic");
    dut.u_egr_chk.stray_allowed = 1'b1;
    strays_before = strays;
    restarts_before = restarts;
    ready_percent = 70;
    idle_percent = 5;
    mc_percent = 30;
    stray_percent = 8;
    run_to_end(600);
    stray_percent = 0;
    if (strays == strays_before || restarts == restarts_before)
      fail($sformatf("%0d discarded cells and %0d dropped packets, expected some of each",
                     strays - strays_before, restarts - restarts_before));
    $display("bad cells: %0d discarded, %0d packets dropped under a first cell",
             strays - strays_before, restarts - restarts_before);
    dut.u_egr_chk.stray_allowed = 1'b0;
  endtask

  // Final accounting
  task automatic finish_test(input int least_delivered);
    wait_cycles(20 * CELL_BEATS);
    if (credit != EGR_CELLS)
      fail($sformatf("credit %0d at the end, expected %0d", credit, EGR_CELLS));
    if (err_drops_seen != err_drops_expected)
      fail($sformatf("%0d error drops, expected %0d", err_drops_seen, err_drops_expected));
    if (discards_seen != discards_expected)
      fail($sformatf("%0d discards, expected %0d", discards_seen, discards_expected));
    if (tx_pkts_seen != delivered)
      fail($sformatf("%0d tx_pkt pulses for %0d packets", tx_pkts_seen, delivered));
    if (delivered < least_delivered) fail($sformatf("only %0d packets delivered", delivered));
    $display("packets %0d, delivered %0d, error drops %0d, discards %0d, errors %0d", pkts.size(),
             delivered, err_drops_seen, discards_seen, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    credit = EGR_CELLS;
    #1 rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    if ($test$plusargs("purge_progress")) begin
      scenario_purge_progress();
      finish_test(0);
    end else begin
      scenario_unicast();
      scenario_line_rate();
      scenario_slow_sink();
      scenario_errors();
      scenario_broken_headers();
      scenario_purge();
      scenario_purge_stalled();
      scenario_purge_err_load();
      scenario_disable();
      scenario_disable_started();
      scenario_disable_presented();
      scenario_stray_cells();
      scenario_stray_purge_race();
      scenario_stray_traffic();

      finish_test(100);
    end
  end

endmodule
