// Input side unit test: sxb_ing and sxb_voq against a packet and tile model
module tb_voq #(
    parameter RADIX = 64,
    parameter DATA_W = 128,
    parameter CELL_BEATS = 8,
    parameter NUM_CLASSES = 4,
    parameter ITERATIONS = 4,
    parameter ING_CELLS = 128,
    parameter EGR_CELLS = 256,
    parameter MAX_PKT_BYTES = 9216,
    parameter PORT_ID = 1
);

  `include "sxb_consts.vh"
  `include "sxb_defs.vh"

  localparam WATCHDOG_CYCLES = 400000;
  localparam NUM_VOQ = RADIX * NUM_CLASSES;

  // ------------------------------------------------------------------
  // Clock, reset and phase
  // ------------------------------------------------------------------

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic [PHASE_W-1:0] seq_phase;
  longint cycle;
  int errors;

  always #5 clk = ~clk;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) seq_phase <= '0;
    else seq_phase <= seq_phase + 1'b1;
  end

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(input string msg);
    errors++;
    $error("%0d: %s", cycle, msg);
  endfunction

  // ------------------------------------------------------------------
  // Device
  // ------------------------------------------------------------------

  logic s_tvalid;
  wire s_tready;
  logic [DATA_W-1:0] s_tdata;
  logic [BEAT_BYTES-1:0] s_tkeep;
  logic s_tlast;
  logic [8:0] s_tdest;
  logic [2:0] s_tuser;

  logic [RADIX-1:0] csr_port_en;
  logic [255:0] csr_grp_live;
  logic [NUM_CLASSES*ING_CNT_W-1:0] csr_thresh;

  wire voq_ready;
  wire voq_free_valid;
  wire [ING_CELL_W-1:0] voq_free_cell;
  wire voq_free_next_valid;
  wire [ING_CELL_W-1:0] voq_free_next_cell;
  wire [NUM_CLASSES*ING_CNT_W-1:0] voq_class_cells;
  wire voq_wr_ready;
  wire ing_alloc;
  wire ing_alloc_first;
  wire [2:0] ing_alloc_class;
  wire ing_wr_valid;
  wire [ING_CELL_W-1:0] ing_wr_cell;
  wire [WORD_IDX_W-1:0] ing_wr_word;
  wire [WORD_W-1:0] ing_wr_data;
  wire ing_hdr_we;
  wire [ING_CELL_W-1:0] ing_hdr_cell;
  wire [HDR_W-1:0] ing_hdr_data;
  wire ing_commit;
  wire ing_abort;
  wire ing_abort_keep;
  wire ing_pkt_mc;
  wire [7:0] ing_pkt_dest;
  wire [2:0] ing_pkt_class;
  wire [8:0] ing_pkt_cells;
  wire ing_rx_pkt;
  wire ing_drop;
  wire [3:0] ing_drop_rsn;

  wire voq_evt_valid;
  wire voq_evt_enq;
  wire voq_evt_len;
  wire [PORT_W-1:0] voq_evt_out;
  wire [2:0] voq_evt_class;
  wire [8:0] voq_evt_cells;
  wire [1:0] voq_adm_req;
  wire [5:0] voq_adm_class;
  wire [15:0] voq_adm_group;
  wire [17:0] voq_adm_len;

  logic seq_adm_valid;
  logic [PORT_W-1:0] seq_adm_in;
  logic seq_adm_lane;
  logic [PORT_CNT_W-1:0] seq_adm_cnt;
  logic seq_adm_retire;
  logic [8:0] seq_adm_len;
  logic seq_deq_valid;
  logic seq_deq_mc;
  logic [2:0] seq_deq_class;
  logic [PORT_W-1:0] seq_deq_out;
  logic [PORT_CNT_W-1:0] seq_deq_cnt;

  wire voq_xb_valid;
  wire voq_xb_sop;
  wire [DATA_W-1:0] voq_xb_data;
  wire [HDR_W-1:0] voq_xb_hdr;
  logic xpt_row_acc_valid;
  logic xpt_row_acc_mc;
  logic xpt_row_acc_first;
  logic [PORT_W-1:0] xpt_row_acc_out;
  logic [2:0] xpt_row_acc_class;
  logic [8:0] xpt_row_acc_len;
  logic seq_reinit;
  logic seq_flush_valid;
  logic [PORT_W-1:0] seq_flush_port;
  logic [5:0] xpt_row_flush_adj;
  wire voq_reinit_req;
  wire [ECC_CNT_W-1:0] voq_ecc_corr_cnt;
  wire [ECC_MEM_W-1:0] voq_ecc_corr_mem;
  wire [ECC_ADDR_W-1:0] voq_ecc_corr_addr;
  wire [ECC_CNT_W-1:0] voq_ecc_uncorr_cnt;
  wire [ECC_MEM_W-1:0] voq_ecc_uncorr_mem;
  wire [ECC_ADDR_W-1:0] voq_ecc_uncorr_addr;
  wire voq_flush_valid;
  wire [ING_CNT_W-1:0] voq_flush_cells;
  wire voq_mc_retire;

  sxb_ing #(
      .PORT_ID(PORT_ID),
      .RADIX(RADIX),
      .DATA_W(DATA_W),
      .CELL_BEATS(CELL_BEATS),
      .NUM_CLASSES(NUM_CLASSES),
      .ITERATIONS(ITERATIONS),
      .ING_CELLS(ING_CELLS),
      .EGR_CELLS(EGR_CELLS),
      .MAX_PKT_BYTES(MAX_PKT_BYTES)
  ) u_ing (
      .clk(clk),
      .rst_n(rst_n),
      .seq_phase(seq_phase),
      .seq_reinit(seq_reinit),
      .s_tvalid(s_tvalid),
      .s_tready(s_tready),
      .s_tdata(s_tdata),
      .s_tkeep(s_tkeep),
      .s_tlast(s_tlast),
      .s_tdest(s_tdest),
      .s_tuser(s_tuser),
      .csr_port_en(csr_port_en),
      .csr_grp_live(csr_grp_live),
      .csr_thresh(csr_thresh),
      .voq_ready(voq_ready),
      .voq_free_valid(voq_free_valid),
      .voq_free_cell(voq_free_cell),
      .voq_free_next_valid(voq_free_next_valid),
      .voq_free_next_cell(voq_free_next_cell),
      .voq_class_cells(voq_class_cells),
      .voq_wr_ready(voq_wr_ready),
      .ing_alloc(ing_alloc),
      .ing_alloc_first(ing_alloc_first),
      .ing_alloc_class(ing_alloc_class),
      .ing_wr_valid(ing_wr_valid),
      .ing_wr_cell(ing_wr_cell),
      .ing_wr_word(ing_wr_word),
      .ing_wr_data(ing_wr_data),
      .ing_hdr_we(ing_hdr_we),
      .ing_hdr_cell(ing_hdr_cell),
      .ing_hdr_data(ing_hdr_data),
      .ing_commit(ing_commit),
      .ing_abort(ing_abort),
      .ing_abort_keep(ing_abort_keep),
      .ing_pkt_mc(ing_pkt_mc),
      .ing_pkt_dest(ing_pkt_dest),
      .ing_pkt_class(ing_pkt_class),
      .ing_pkt_cells(ing_pkt_cells),
      .ing_rx_pkt(ing_rx_pkt),
      .ing_drop(ing_drop),
      .ing_drop_rsn(ing_drop_rsn)
  );

  sxb_voq #(
      .PORT_ID(PORT_ID),
      .RADIX(RADIX),
      .DATA_W(DATA_W),
      .CELL_BEATS(CELL_BEATS),
      .NUM_CLASSES(NUM_CLASSES),
      .ITERATIONS(ITERATIONS),
      .ING_CELLS(ING_CELLS),
      .EGR_CELLS(EGR_CELLS),
      .MAX_PKT_BYTES(MAX_PKT_BYTES)
  ) u_voq (
      .clk(clk),
      .rst_n(rst_n),
      .seq_phase(seq_phase),
      .ing_alloc(ing_alloc),
      .ing_alloc_first(ing_alloc_first),
      .ing_alloc_class(ing_alloc_class),
      .ing_wr_valid(ing_wr_valid),
      .ing_wr_cell(ing_wr_cell),
      .ing_wr_word(ing_wr_word),
      .ing_wr_data(ing_wr_data),
      .ing_hdr_we(ing_hdr_we),
      .ing_hdr_cell(ing_hdr_cell),
      .ing_hdr_data(ing_hdr_data),
      .ing_commit(ing_commit),
      .ing_abort(ing_abort),
      .ing_abort_keep(ing_abort_keep),
      .ing_pkt_mc(ing_pkt_mc),
      .ing_pkt_dest(ing_pkt_dest),
      .ing_pkt_class(ing_pkt_class),
      .ing_pkt_cells(ing_pkt_cells),
      .voq_ready(voq_ready),
      .voq_free_valid(voq_free_valid),
      .voq_free_cell(voq_free_cell),
      .voq_free_next_valid(voq_free_next_valid),
      .voq_free_next_cell(voq_free_next_cell),
      .voq_class_cells(voq_class_cells),
      .voq_wr_ready(voq_wr_ready),
      .voq_evt_valid(voq_evt_valid),
      .voq_evt_enq(voq_evt_enq),
      .voq_evt_len(voq_evt_len),
      .voq_evt_out(voq_evt_out),
      .voq_evt_class(voq_evt_class),
      .voq_evt_cells(voq_evt_cells),
      .voq_adm_req(voq_adm_req),
      .voq_adm_class(voq_adm_class),
      .voq_adm_group(voq_adm_group),
      .voq_adm_len(voq_adm_len),
      .seq_adm_valid(seq_adm_valid),
      .seq_adm_in(seq_adm_in),
      .seq_adm_lane(seq_adm_lane),
      .seq_adm_cnt(seq_adm_cnt),
      .seq_adm_len(seq_adm_len),
      .seq_adm_retire(seq_adm_retire),
      .seq_deq_valid(seq_deq_valid),
      .seq_deq_mc(seq_deq_mc),
      .seq_deq_class(seq_deq_class),
      .seq_deq_out(seq_deq_out),
      .seq_deq_cnt(seq_deq_cnt),
      .xpt_row_acc_valid(xpt_row_acc_valid),
      .xpt_row_acc_mc(xpt_row_acc_mc),
      .xpt_row_acc_first(xpt_row_acc_first),
      .xpt_row_acc_out(xpt_row_acc_out),
      .xpt_row_acc_class(xpt_row_acc_class),
      .xpt_row_acc_len(xpt_row_acc_len),
      .voq_xb_valid(voq_xb_valid),
      .voq_xb_sop(voq_xb_sop),
      .voq_xb_data(voq_xb_data),
      .voq_xb_hdr(voq_xb_hdr),
      .seq_reinit(seq_reinit),
      .seq_flush_valid(seq_flush_valid),
      .seq_flush_port(seq_flush_port),
      .xpt_row_flush_adj(xpt_row_flush_adj),
      .voq_reinit_req(voq_reinit_req),
      .voq_ecc_corr_cnt(voq_ecc_corr_cnt),
      .voq_ecc_corr_mem(voq_ecc_corr_mem),
      .voq_ecc_corr_addr(voq_ecc_corr_addr),
      .voq_ecc_uncorr_cnt(voq_ecc_uncorr_cnt),
      .voq_ecc_uncorr_mem(voq_ecc_uncorr_mem),
      .voq_ecc_uncorr_addr(voq_ecc_uncorr_addr),
      .voq_flush_valid(voq_flush_valid),
      .voq_flush_cells(voq_flush_cells),
      .voq_mc_retire(voq_mc_retire)
  );

  // ------------------------------------------------------------------
  // Packet model
  // ------------------------------------------------------------------

  typedef struct {
    int id;
    bit mc;
    int dest;
    int cls;
    int bytes;
    int cells;
    logic [DATA_W-1:0] beats[$];
  } packet_t;

  // Packets by id, and per VOQ the ids committed, given to the tile and sent
  packet_t pkts[int];
  int next_id;
  int voq_committed[int][$];
  int voq_enq_seen[int];
  int voq_len_seen[int];

  // Outcome of every packet in arrival order: reason, or DROP_NONE for accepted
  int outcome_expected[$];
  int outcome_seen[$];

  // Cells the model holds in the buffer, by class
  int held_total;
  int held_class[int];
  int cells_sent;

  // Tile model per VOQ
  int tile_pending[int];
  int tile_slots[int][$];
  int tile_left[int];
  int tile_pkt[int];
  int tile_cell[int];
  int deq_next_pkt[int];

  bit deq_enable;
  int deq_cells_issued;

  // Multicast model: packets waiting per class, admitted packets per lane
  typedef struct {
    int id;
    int fanout;
    longint ready;
  } admitted_t;
  int mc_waiting[int][$];
  admitted_t lane_pkts[2][$];
  int lane_cell[2];
  int lane_left[2];
  int retire_expected;
  int retire_seen;
  int adm_gap;
  bit adm_enable;
  int adm_fanout;
  longint release_at[int];

  // Expected beats on the crossbar side, keyed by cycle
  typedef struct {
    logic [DATA_W-1:0] data;
    bit check_data;
    bit loose;
    bit sop;
    logic [HDR_W-1:0] hdr;
    int release_id;
  } beat_t;
  beat_t beat_expected[longint];

  // Allocation log
  int alloc_log[$];

  // ECC reports and flushed cells seen
  typedef struct {
    longint cycle;
    int corr_cnt;
    int corr_mem;
    int corr_addr;
    int uncorr_cnt;
    int uncorr_mem;
    int uncorr_addr;
    bit reinit_req;
  } ecc_event_t;
  ecc_event_t ecc_seen[$];
  bit ecc_allowed;
  int flush_seen;

  // Dequeue limits: an output left out, and a number of cells before the
  // tile model stops (negative for none)
  int deq_skip_port;
  int deq_budget;
  bit xb_check;

  // Cell whose header word is broken, and the bits flipped in it
  int broken_id;
  int broken_index;
  logic [HDR_W-1:0] broken_flip;

  // Set once the cell that finds the error is expected. The cells after it
  // until the reinitialization leave with ERR and may come from any cell, so
  // only the fields the buffer knows are checked.
  bit drain_cells;

  function automatic int voq_index(input int out, input int cls);
    return out * NUM_CLASSES + cls;
  endfunction

  function automatic int ceil_div(input int a, input int b);
    return (a + b - 1) / b;
  endfunction

  function automatic int class_thresh(input int cls);
    return int'(csr_thresh[cls*ING_CNT_W+:ING_CNT_W]);
  endfunction

  function automatic int model_class_held(input int cls);
    return held_class.exists(cls) ? held_class[cls] : 0;
  endfunction

  // ------------------------------------------------------------------
  // Ingress driver
  // ------------------------------------------------------------------

  typedef enum int {
    FAULT_NONE,
    FAULT_KEEP_MID,
    FAULT_KEEP_LAST,
    FAULT_DEST_OFF_LATE
  } fault_t;

  function automatic logic [DATA_W-1:0] random_beat();
    logic [DATA_W-1:0] value;
    for (int i = 0; i < DATA_W; i += 32) value = (value << 32) | DATA_W'($urandom());
    return value;
  endfunction

  // Drop reason the specification gives for this packet, walking its beats in order
  function automatic int expected_reason(input bit mc, input int dest, input int cls,
                                         input int bytes, input fault_t fault,
                                         input int fault_beat, input bit dest_on_last);
    int beats;
    int count;
    int held;
    int held_cls;
    bit dest_ok;
    beats = ceil_div(bytes, BEAT_BYTES);
    held = held_total;
    held_cls = (cls < NUM_CLASSES) ? model_class_held(cls) : 0;
    dest_ok = mc ? csr_grp_live[dest] : (dest < RADIX && csr_port_en[dest%RADIX]);
    count = 0;
    for (int b = 0; b < beats; b++) begin
      bit last;
      last = (b == beats - 1);
      count = last ? bytes : count + BEAT_BYTES;
      if (!csr_port_en[PORT_ID]) return DROP_DISABLED;
      if (b == 0 && !dest_ok) return DROP_DEST;
      if (b == 0 && cls >= NUM_CLASSES) return DROP_CLASS;
      if ((fault == FAULT_KEEP_MID || fault == FAULT_KEEP_LAST) && b == fault_beat)
        return DROP_KEEP;
      if (count > MAX_PKT_BYTES) return DROP_GIANT;
      if (b % CELL_BEATS == 0) begin
        if (held_cls >= class_thresh(cls)) return DROP_THRESH;
        if (held >= ING_CELLS) return DROP_NOBUF;
        held++;
        held_cls++;
      end
      if (last && !mc && !dest_on_last) return DROP_DEST;
      if (last && count < 64) return DROP_RUNT;
    end
    return DROP_NONE;
  endfunction

  // Send one packet; the model records its outcome before the first beat
  task automatic send_packet(input bit mc, input int dest, input int cls, input int bytes,
                             input fault_t fault = FAULT_NONE, input int gap_pct = 0);
    packet_t pkt;
    int beats;
    int fault_beat;
    int reason;
    beats = ceil_div(bytes, BEAT_BYTES);
    fault_beat = (fault == FAULT_KEEP_LAST) ? beats - 1 :
        (fault == FAULT_KEEP_MID) ? $urandom_range(beats - 2) : -1;
    if (fault == FAULT_KEEP_MID && beats < 2) fault_beat = -1;
    reason = expected_reason(mc, dest, cls, bytes, fault, fault_beat,
                             fault != FAULT_DEST_OFF_LATE);
    pkt.id = next_id++;
    pkt.mc = mc;
    pkt.dest = dest;
    pkt.cls = cls;
    pkt.bytes = bytes;
    pkt.cells = ceil_div(bytes, CELL_BYTES);
    for (int b = 0; b < beats; b++) pkt.beats.push_back(random_beat());
    outcome_expected.push_back(reason);
    if (reason == DROP_NONE) begin
      pkts[pkt.id] = pkt;
      if (mc) mc_waiting[cls].push_back(pkt.id);
      else voq_committed[voq_index(dest, cls)].push_back(pkt.id);
      held_total += pkt.cells;
      held_class[cls] = model_class_held(cls) + pkt.cells;
    end

    for (int b = 0; b < beats; b++) begin
      while (gap_pct != 0 && $urandom_range(99) < gap_pct) @(negedge clk);
      s_tvalid = 1'b1;
      s_tdata  = pkt.beats[b];
      s_tlast  = (b == beats - 1);
      s_tdest  = {mc, 8'(dest)};
      s_tuser  = 3'(cls);
      if (b == beats - 1) s_tkeep = BEAT_BYTES'((65'(1) << (bytes - b * BEAT_BYTES)) - 1);
      else s_tkeep = '1;
      if (b == fault_beat) begin
        if (b == beats - 1) s_tkeep = (s_tkeep == '1) ? {1'b0, {(BEAT_BYTES - 2) {1'b1}}, 1'b0} :
            s_tkeep << 1;
        else s_tkeep[$urandom_range(BEAT_BYTES - 1)] = 1'b0;
      end
      do @(posedge clk); while (!s_tready);
      @(negedge clk);
      s_tvalid = 1'b0;
      if (fault == FAULT_DEST_OFF_LATE && b == 1) csr_port_en[dest] = 1'b0;
    end
    if (fault == FAULT_DEST_OFF_LATE) begin
      wait_cycles(2);
      csr_port_en[dest] = 1'b1;
    end
  endtask

  // Wait until the model's buffer has room for a packet of this size
  task automatic wait_room(input int cells);
    int waited;
    waited = 0;
    while (held_total + cells > ING_CELLS) begin
      @(negedge clk);
      waited++;
      if (waited > 100000) begin
        fail("no room in the model buffer");
        return;
      end
    end
  endtask

  // ------------------------------------------------------------------
  // Monitors
  // ------------------------------------------------------------------

  // Cells whose read-out starts, while a step asks for them
  bit read_logging;
  int read_log[$];

  always @(posedge clk) begin
    if (rst_n) begin
      if (read_logging && u_voq.u_read.cmd_start) read_log.push_back(int'(u_voq.u_read.cmd_cell));
      if (ing_alloc && voq_free_valid) alloc_log.push_back(int'(voq_free_cell));
      if (ing_commit && ing_drop) fail("commit and drop in one cycle");
      if (ing_commit) outcome_seen.push_back(DROP_NONE);
      if (ing_drop) outcome_seen.push_back(int'(ing_drop_rsn));
      if (voq_ecc_corr_cnt != 0 || voq_ecc_uncorr_cnt != 0 || voq_reinit_req) begin
        ecc_event_t event_seen;
        event_seen.cycle = cycle;
        event_seen.corr_cnt = int'(voq_ecc_corr_cnt);
        event_seen.corr_mem = int'(voq_ecc_corr_mem);
        event_seen.corr_addr = int'(voq_ecc_corr_addr);
        event_seen.uncorr_cnt = int'(voq_ecc_uncorr_cnt);
        event_seen.uncorr_mem = int'(voq_ecc_uncorr_mem);
        event_seen.uncorr_addr = int'(voq_ecc_uncorr_addr);
        event_seen.reinit_req = voq_reinit_req;
        if (ecc_allowed) ecc_seen.push_back(event_seen);
        else fail("unexpected ECC report");
      end
      if (voq_flush_valid) flush_seen += int'(voq_flush_cells);
      if (voq_mc_retire) retire_seen++;
    end
  end

  // Row events against the committed packets of each VOQ
  always @(posedge clk) begin
    if (rst_n && voq_evt_valid) begin
      int v;
      int id;
      v = voq_index(int'(voq_evt_out), int'(voq_evt_class));
      if (voq_evt_class >= NUM_CLASSES) fail($sformatf("event class %0d", voq_evt_class));
      if (voq_evt_enq) begin
        int seen;
        seen = voq_enq_seen.exists(v) ? voq_enq_seen[v] : 0;
        if (seen >= voq_committed[v].size()) begin
          fail($sformatf("enqueue event for VOQ %0d beyond its %0d packets", v,
                         voq_committed[v].size()));
        end else begin
          id = voq_committed[v][seen];
          if (voq_evt_cells != pkts[id].cells)
            fail($sformatf("enqueue event VOQ %0d cells %0d, expected %0d", v, voq_evt_cells,
                           pkts[id].cells));
          voq_enq_seen[v] = seen + 1;
          tile_pending[v] = (tile_pending.exists(v) ? tile_pending[v] : 0) + pkts[id].cells;
        end
      end
      if (voq_evt_len) begin
        int seen;
        seen = voq_len_seen.exists(v) ? voq_len_seen[v] : 0;
        if (seen >= (voq_enq_seen.exists(v) ? voq_enq_seen[v] : 0)) begin
          fail($sformatf("length event for VOQ %0d ahead of its enqueue", v));
        end else begin
          id = voq_committed[v][seen];
          if (voq_evt_cells != pkts[id].cells)
            fail($sformatf("length event VOQ %0d cells %0d, expected %0d", v, voq_evt_cells,
                           pkts[id].cells));
          if (tile_slots.exists(v) && tile_slots[v].size() >= 2) fail($sformatf("third length slot at VOQ %0d", v));
          tile_slots[v].push_back(pkts[id].cells);
          voq_len_seen[v] = seen + 1;
        end
      end
    end
  end

  // A length is owed while the tile has a free slot and a committed packet
  // has no length event yet. The voq learns of a slot release in phase 1.
  localparam OWED_LIMIT = 8;
  int owed_cycles[int];
  always @(posedge clk) begin
    if (rst_n) begin
      foreach (voq_enq_seen[v]) begin
        int held;
        int given;
        held = tile_slots.exists(v) ? tile_slots[v].size() : 0;
        given = voq_len_seen.exists(v) ? voq_len_seen[v] : 0;
        if (held < 2 && given < voq_enq_seen[v] && reinit_requests() == 0) begin
          owed_cycles[v] = (owed_cycles.exists(v) ? owed_cycles[v] : 0) + 1;
          if (owed_cycles[v] == OWED_LIMIT)
            fail($sformatf("VOQ %0d: no length event for %0d cycles with a free slot", v,
                           OWED_LIMIT));
        end else begin
          owed_cycles[v] = 0;
        end
      end
    end
  end

  // Sequencer model for admissions: check each request against the queues,
  // admit with a random fanout or retire, and keep lanes at two packets
  always @(posedge clk) begin
    if (!rst_n) begin
      seq_adm_valid <= 1'b0;
      adm_gap = 0;
    end else begin
      int lanes[$];
      lanes.delete();
      seq_adm_valid <= 1'b0;
      for (int lane = 0; lane < 2; lane++) begin
        if (voq_adm_req[lane]) begin
          int c;
          int id;
          c = int'(voq_adm_class[lane*3+:3]);
          if ((lane == 0 && c != 0) || (lane == 1 && (c == 0 || c >= NUM_CLASSES)))
            fail($sformatf("lane %0d requests class %0d", lane, c));
          else if (!mc_waiting.exists(c) || mc_waiting[c].size() == 0)
            fail($sformatf("lane %0d requests class %0d with no packet waiting", lane, c));
          else begin
            id = mc_waiting[c][0];
            if (voq_adm_group[lane*8+:8] != pkts[id].dest || voq_adm_len[lane*9+:9] != pkts[id].cells)
              fail($sformatf("lane %0d request group %0d length %0d, expected %0d and %0d", lane,
                             voq_adm_group[lane*8+:8], voq_adm_len[lane*9+:9], pkts[id].dest,
                             pkts[id].cells));
            else if (lane_pkts[lane].size() < 2) lanes.push_back(lane);
          end
        end
      end
      if (adm_gap > 0) adm_gap--;
      else if (lanes.size() > 0 && adm_enable) begin
        int lane;
        int c;
        int id;
        int fanout;
        lane = lanes[$urandom_range(lanes.size() - 1)];
        c = int'(voq_adm_class[lane*3+:3]);
        id = mc_waiting[c].pop_front();
        if (adm_fanout >= 0) fanout = adm_fanout;
        else fanout = ($urandom_range(4) == 0) ? 0 : $urandom_range(1, (RADIX < 4) ? RADIX : 4);
        seq_adm_valid <= 1'b1;
        seq_adm_in <= PORT_W'(PORT_ID);
        seq_adm_lane <= lane[0];
        seq_adm_cnt <= PORT_CNT_W'(fanout);
        seq_adm_retire <= (fanout == 0);
        seq_adm_len <= 9'(pkts[id].cells);
        adm_gap = $urandom_range(1, 4);
        if (fanout == 0) begin
          retire_expected++;
          release_at[id] = cycle + 16;
        end else begin
          admitted_t entry;
          entry.id = id;
          entry.fanout = fanout;
          // The first round that sees an admission is in the next cell time
          entry.ready = cycle + 2 * CELL_BEATS;
          if (lane_pkts[lane].size() == 0) begin
            lane_cell[lane] = 0;
            lane_left[lane] = fanout;
          end
          lane_pkts[lane].push_back(entry);
        end
      end
      // Retired packets are back on the free list within a few cycles
      foreach (release_at[id]) begin
        if (release_at[id] <= cycle) begin
          held_total -= pkts[id].cells;
          held_class[pkts[id].cls] -= pkts[id].cells;
          release_at.delete(id);
        end
      end
    end
  end

  // Tile model: pick one cell per cell time and expect its beats. The pick
  // is made in the last phase of a cell time unless a step moves it, and its
  // row accept report comes before the dequeue command as it does from the
  // tiles.
  logic [PHASE_W-1:0] pick_phase;
  bit lane_one_out;
  int ready_voqs[$];
  always @(posedge clk) begin
    if (!rst_n) begin
      seq_deq_valid <= 1'b0;
      xpt_row_acc_valid <= 1'b0;
    end else begin
      xpt_row_acc_valid <= 1'b0;
      if (seq_phase == pick_phase) begin
      seq_deq_valid <= 1'b0;
      ready_voqs.delete();
      if (deq_enable && deq_budget != 0) begin
        foreach (tile_pending[v]) begin
          if (tile_pending[v] > 0 && v / NUM_CLASSES != deq_skip_port &&
              ((tile_left.exists(v) && tile_left[v] > 0) ||
               (tile_slots.exists(v) && tile_slots[v].size() > 0)))
            ready_voqs.push_back(v);
        end
      end
      if (deq_enable && deq_budget != 0) begin
        for (int lane = 0; lane < 2; lane++) begin
          if (lane_pkts[lane].size() > 0 && lane_pkts[lane][0].ready <= cycle)
            ready_voqs.push_back(-1 - lane);
        end
      end
      if (ready_voqs.size() > 0 && ready_voqs[$urandom_range(ready_voqs.size() - 1)] < 0) begin
        int lane;
        int id;
        int cnt;
        bit last_read;
        do lane = $urandom_range(1);
        while (!(lane_pkts[lane].size() > 0 && lane_pkts[lane][0].ready <= cycle));
        id = lane_pkts[lane][0].id;
        cnt = lane_one_out ? 1 : $urandom_range(1, lane_left[lane]);
        last_read = (cnt == lane_left[lane]) && (lane_cell[lane] == pkts[id].cells - 1);
        seq_deq_valid <= 1'b1;
        seq_deq_mc <= 1'b1;
        seq_deq_out <= '0;
        seq_deq_class <= 3'(pkts[id].cls);
        seq_deq_cnt <= PORT_CNT_W'(cnt);
        xpt_row_acc_valid <= 1'b1;
        xpt_row_acc_mc <= 1'b1;
        xpt_row_acc_first <= 1'b0;
        xpt_row_acc_out <= '0;
        xpt_row_acc_class <= 3'(pkts[id].cls);
        xpt_row_acc_len <= '0;
        if (deq_budget > 0) deq_budget--;
        expect_cell(id, lane_cell[lane], cycle + CELL_BEATS - pick_phase + 5, last_read);
        deq_cells_issued++;
        lane_left[lane] -= cnt;
        if (lane_left[lane] == 0) begin
          lane_cell[lane]++;
          lane_left[lane] = lane_pkts[lane][0].fanout;
          if (lane_cell[lane] == pkts[id].cells) begin
            void'(lane_pkts[lane].pop_front());
            lane_cell[lane] = 0;
            if (lane_pkts[lane].size() > 0) lane_left[lane] = lane_pkts[lane][0].fanout;
          end
        end
      end else if (ready_voqs.size() > 0) begin
        int v;
        int id;
        int cell_index;
        bit first;
        do v = ready_voqs[$urandom_range(ready_voqs.size() - 1)]; while (v < 0);
        first = !(tile_left.exists(v) && tile_left[v] > 0);
        if (first) begin
          int n;
          n = deq_next_pkt.exists(v) ? deq_next_pkt[v] : 0;
          id = voq_committed[v][n];
          deq_next_pkt[v] = n + 1;
          tile_pkt[v] = id;
          tile_cell[v] = 0;
          tile_left[v] = tile_slots[v].pop_front() - 1;
          if (pkts[id].cells != tile_left[v] + 1) fail("tile slot length mismatch");
        end else begin
          id = tile_pkt[v];
          tile_cell[v]++;
          tile_left[v]--;
        end
        cell_index = tile_cell[v];
        tile_pending[v]--;
        deq_cells_issued++;
        seq_deq_valid <= 1'b1;
        seq_deq_mc <= 1'b0;
        seq_deq_out <= PORT_W'(v / NUM_CLASSES);
        seq_deq_class <= 3'(v % NUM_CLASSES);
        seq_deq_cnt <= '0;
        xpt_row_acc_valid <= 1'b1;
        xpt_row_acc_mc <= 1'b0;
        xpt_row_acc_first <= first;
        xpt_row_acc_out <= PORT_W'(v / NUM_CLASSES);
        xpt_row_acc_class <= 3'(v % NUM_CLASSES);
        xpt_row_acc_len <= first ? 9'(tile_left[v] + 1) : '0;
        if (deq_budget > 0) deq_budget--;
        expect_cell(id, cell_index, cycle + CELL_BEATS - pick_phase + 5, cell_index == pkts[id].cells - 1);
      end
      end
    end
  end

  function automatic void expect_cell(input int id, input int cell_index, input longint start,
                                      input bit release_pkt);
    int cell_bytes;
    int beats;
    logic [HDR_W-1:0] hdr;
    cell_bytes = pkts[id].bytes - cell_index * CELL_BYTES;
    if (cell_bytes > CELL_BYTES) cell_bytes = CELL_BYTES;
    beats = ceil_div(cell_bytes, BEAT_BYTES);
    hdr = '0;
    hdr[HDR_SRC_LSB+:HDR_SRC_W] = PORT_ID;
    hdr[HDR_CLASS_LSB+:HDR_CLASS_W] = pkts[id].cls;
    hdr[HDR_MC_BIT] = pkts[id].mc;
    hdr[HDR_FIRST_BIT] = (cell_index == 0);
    hdr[HDR_LAST_BIT] = (cell_index == pkts[id].cells - 1);
    hdr[HDR_BYTES_LSB+:HDR_BYTES_W] = cell_bytes;
    hdr[HDR_LEN_LSB+:HDR_LEN_W] = pkts[id].cells;
    hdr[HDR_DEST_LSB+:HDR_DEST_W] = pkts[id].dest;
    // A broken header leaves with ERR. Only LAST, BYTES, DEST and the LEN of
    // a continuation come from the word, the rest from the buffer's state.
    if (id == broken_id && cell_index == broken_index) begin
      logic [HDR_W-1:0] from_word;
      from_word = '0;
      from_word[HDR_LAST_BIT] = 1'b1;
      from_word[HDR_BYTES_LSB+:HDR_BYTES_W] = '1;
      from_word[HDR_DEST_LSB+:HDR_DEST_W] = '1;
      if (cell_index != 0) from_word[HDR_LEN_LSB+:HDR_LEN_W] = '1;
      hdr = hdr ^ (broken_flip & from_word);
      hdr[HDR_ERR_BIT] = 1'b1;
    end
    if (drain_cells) hdr[HDR_ERR_BIT] = 1'b1;
    for (int b = 0; b < CELL_BEATS; b++) begin
      beat_t beat;
      beat.loose = drain_cells;
      beat.check_data = (b < beats) && !drain_cells;
      beat.data = beat.check_data ? pkts[id].beats[cell_index*CELL_BEATS+b] : '0;
      beat.sop = (b == 0);
      beat.hdr = hdr;
      beat.release_id = (b == CELL_BEATS - 1 && release_pkt) ? id : -1;
      if (beat_expected.exists(start + b)) fail("two cells expected in one cycle");
      beat_expected[start+b] = beat;
    end
    if (id == broken_id && cell_index == broken_index) drain_cells = 1'b1;
  endfunction

  // Crossbar side: beat b of a cell in phase DEQ_LAT + b
  always @(posedge clk) begin
    if (rst_n) begin
      if (beat_expected.exists(cycle)) begin
        beat_t beat;
        beat = beat_expected[cycle];
        beat_expected.delete(cycle);
        cells_sent += beat.sop;
        // The cell was freed at its last read, before its last beat leaves
        if (beat.release_id >= 0) begin
          held_total -= pkts[beat.release_id].cells;
          held_class[pkts[beat.release_id].cls] -= pkts[beat.release_id].cells;
        end
        if (!xb_check) begin
        end else if (voq_xb_valid !== 1'b1) fail("crossbar beat missing");
        else begin
          if (voq_xb_sop !== beat.sop) fail($sformatf("sop %b, expected %b", voq_xb_sop,
                                                      beat.sop));
          if (beat.check_data && voq_xb_data !== beat.data)
            fail($sformatf("beat data %h, expected %h", voq_xb_data, beat.data));
          if (beat.sop) check_header(beat.hdr, beat.loose);
        end
      end else if (xb_check && voq_xb_valid !== 1'b0) begin
        fail("crossbar beat not expected");
      end
    end
  end

  function automatic void check_header(input logic [HDR_W-1:0] expected, input bit loose);
    logic [HDR_W-1:0] mask;
    mask = '1;
    // LEN is meaningful on the first cell only
    if (!expected[HDR_FIRST_BIT]) mask[HDR_LEN_LSB+:HDR_LEN_W] = '0;
    if (loose) begin
      mask[HDR_LAST_BIT] = 1'b0;
      mask[HDR_BYTES_LSB+:HDR_BYTES_W] = '0;
      mask[HDR_DEST_LSB+:HDR_DEST_W] = '0;
    end
    if ((voq_xb_hdr & mask) !== (expected & mask))
      fail($sformatf("header %h, expected %h", voq_xb_hdr, expected));
  endfunction

  // ------------------------------------------------------------------
  // Checks at quiet points
  // ------------------------------------------------------------------

  task automatic wait_cycles(input int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic drain();
    int waited;
    deq_enable = 1'b1;
    waited = 0;
    while ((held_total != 0 || beat_expected.size() != 0 || release_at.size() != 0) &&
           waited < 200000) begin
      @(negedge clk);
      waited++;
    end
    wait_cycles(4 * CELL_BEATS);
    if (held_total != 0 || beat_expected.size() != 0)
      fail($sformatf("drain stuck: %0d cells held, %0d beats expected", held_total,
                     beat_expected.size()));
  endtask

  task automatic check_outcomes(input string step);
    if (outcome_seen.size() != outcome_expected.size())
      fail($sformatf("%s: %0d outcomes seen, %0d expected", step, outcome_seen.size(),
                     outcome_expected.size()));
    for (int i = 0; i < outcome_seen.size() && i < outcome_expected.size(); i++) begin
      if (outcome_seen[i] != outcome_expected[i])
        fail($sformatf("%s: packet %0d outcome %0d, expected %0d", step, i, outcome_seen[i],
                       outcome_expected[i]));
    end
    outcome_seen.delete();
    outcome_expected.delete();
  endtask

  // Cells the buffer offers to the ingress, free but off the list
  function automatic int offered_cells();
    return int'(u_voq.u_links.offer0_valid_q) + int'(u_voq.u_links.offer1_valid_q);
  endfunction

  // Buffer empty: every cell free and no class holding any
  task automatic check_empty(input string step);
    int free_cells;
    free_cells = int'(u_voq.u_links.fl_count_q) + ING_CELLS - int'(u_voq.u_links.never_used_q) +
        offered_cells();
    if (free_cells != ING_CELLS)
      fail($sformatf("%s: %0d free cells, expected %0d", step, free_cells, ING_CELLS));
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (voq_class_cells[c*ING_CNT_W+:ING_CNT_W] != 0)
        fail($sformatf("%s: class %0d holds %0d cells", step, c,
                       voq_class_cells[c*ING_CNT_W+:ING_CNT_W]));
    end
  endtask

  task automatic check_class_cells(input string step);
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (int'(voq_class_cells[c*ING_CNT_W+:ING_CNT_W]) != model_class_held(c))
        fail($sformatf("%s: class %0d holds %0d cells, expected %0d", step, c,
                       voq_class_cells[c*ING_CNT_W+:ING_CNT_W], model_class_held(c)));
    end
  endtask

  task automatic reset_all();
    rst_n = 1'b0;
    s_tvalid = 1'b0;
    s_tdata = '0;
    s_tkeep = '0;
    s_tlast = 1'b0;
    s_tdest = '0;
    s_tuser = '0;
    csr_port_en = '1;
    csr_grp_live = '0;
    for (int c = 0; c < NUM_CLASSES; c++) csr_thresh[c*ING_CNT_W+:ING_CNT_W] = ING_CELLS;
    deq_enable = 1'b0;
    pkts.delete();
    voq_committed.delete();
    voq_enq_seen.delete();
    voq_len_seen.delete();
    outcome_expected.delete();
    outcome_seen.delete();
    held_total = 0;
    held_class.delete();
    tile_pending.delete();
    tile_slots.delete();
    tile_left.delete();
    mc_waiting.delete();
    lane_pkts[0].delete();
    lane_pkts[1].delete();
    release_at.delete();
    retire_expected = 0;
    retire_seen = 0;
    adm_enable = 1'b1;
    adm_fanout = -1;
    tile_pkt.delete();
    tile_cell.delete();
    deq_next_pkt.delete();
    beat_expected.delete();
    alloc_log.delete();
    owed_cycles.delete();
    ecc_seen.delete();
    ecc_allowed = 1'b0;
    flush_seen = 0;
    deq_skip_port = -1;
    deq_budget = -1;
    xb_check = 1'b1;
    broken_id = -1;
    broken_index = -1;
    broken_flip = '0;
    drain_cells = 1'b0;
    read_logging = 1'b0;
    seq_reinit = 1'b0;
    seq_flush_valid = 1'b0;
    seq_flush_port = '0;
    xpt_row_flush_adj = '0;
    pick_phase = PHASE_W'(CELL_BEATS - 1);
    lane_one_out = 1'b0;
    wait_cycles(3);
    if (s_tready !== 1'b0) fail("tready high in reset");
    @(negedge clk);
    rst_n = 1'b1;
    wait_cycles(2);
  endtask

  // ------------------------------------------------------------------
  // Steps
  // ------------------------------------------------------------------

  function automatic int random_bytes(input int max_cells);
    int limit;
    limit = max_cells * CELL_BYTES;
    if (limit > MAX_PKT_BYTES) limit = MAX_PKT_BYTES;
    case ($urandom_range(3))
      0: return $urandom_range(64, 64 + BEAT_BYTES);
      1: return CELL_BYTES * $urandom_range(1, max_cells > 3 ? 3 : max_cells);
      default: return $urandom_range(64, limit);
    endcase
  endfunction

  // Drive the beats of one unicast packet by hand, from beat first to last
  task automatic drive_beats(input int dest, input int beats, input int first, input int last);
    for (int b = first; b <= last; b++) begin
      s_tvalid = 1'b1;
      s_tdata = random_beat();
      s_tlast = (b == beats - 1);
      s_tdest = 9'(dest);
      s_tuser = 3'(0);
      s_tkeep = '1;
      do @(posedge clk); while (!s_tready);
      @(negedge clk);
      s_tvalid = 1'b0;
    end
  endtask

  // The input's own enable at its edges. The active enables change on a
  // clock edge, and a first beat taken at that edge sees the old value. A
  // disable drops the packet in progress at once, even between beats.
  task automatic step_disable_edge();
    int dest;
    int drops;
    dest = (PORT_ID + 1) % RADIX;
    reset_all();
    deq_enable = 1'b1;

    // First beat at the edge that enables the input
    csr_port_en[PORT_ID] = 1'b0;
    outcome_expected.push_back(DROP_DISABLED);
    fork
      drive_beats(dest, 2 * CELL_BEATS, 0, 2 * CELL_BEATS - 1);
      begin
        @(posedge clk);
        #1 csr_port_en[PORT_ID] = 1'b1;
      end
    join
    wait_cycles(4);
    check_outcomes("enable edge");

    // Disable while the packet waits between its second and third cell
    drive_beats(dest, 3 * CELL_BEATS, 0, 2 * CELL_BEATS - 1);
    outcome_expected.push_back(DROP_DISABLED);
    drops = outcome_seen.size();
    csr_port_en[PORT_ID] = 1'b0;
    wait_cycles(4);
    if (outcome_seen.size() != drops + 1) fail("disable edge: packet in progress not dropped");
    drive_beats(dest, 3 * CELL_BEATS, 2 * CELL_BEATS, 3 * CELL_BEATS - 1);
    csr_port_en[PORT_ID] = 1'b1;
    send_packet(0, dest, 0, 2 * CELL_BYTES);
    wait_cycles(8);
    check_outcomes("disable edge");
    drain();
    check_empty("disable edge");
  endtask

  // Every drop reason once, with accepted packets between
  task automatic step_drops();
    int dest;
    dest = (PORT_ID + 1) % RADIX;
    reset_all();
    deq_enable = 1'b1;
    send_packet(0, dest, 0, 200);
    send_packet(0, dest, 0, 40);
    drain();
    send_packet(0, dest, 0, MAX_PKT_BYTES + 1);
    send_packet(0, dest, 0, 300, FAULT_KEEP_MID);
    send_packet(0, dest, 0, 3 * CELL_BYTES + 5, FAULT_KEEP_MID);
    send_packet(0, dest, 0, 130, FAULT_KEEP_LAST);
    if (NUM_CLASSES < MAX_CLASSES) send_packet(0, dest, NUM_CLASSES, 100);
    send_packet(0, 255, 0, 100);
    send_packet(0, dest, 0, 2 * CELL_BYTES + 70, FAULT_DEST_OFF_LATE);
    send_packet(1, 7, 0, 100);
    wait_cycles(2);
    csr_grp_live[7] = 1'b1;
    send_packet(1, 7, 0, 100);
    csr_port_en[dest] = 1'b0;
    send_packet(0, dest, 0, 100);
    wait_cycles(2);
    csr_port_en[dest] = 1'b1;
    csr_port_en[PORT_ID] = 1'b0;
    send_packet(0, dest, 0, 100);
    wait_cycles(2);
    csr_port_en[PORT_ID] = 1'b1;
    send_packet(0, dest, NUM_CLASSES - 1, 64);
    wait_cycles(8);
    check_outcomes("drops");
    drain();
    check_empty("drops");
  endtask

  // Never-used cells in order, exhaustion, then the abort splice
  task automatic step_buffer();
    int pkt_cells;
    int chain[$];
    reset_all();
    pkt_cells = ceil_div(64, CELL_BYTES);
    for (int i = 0; i < ING_CELLS / pkt_cells; i++) begin
      int bytes;
      bytes = pkt_cells * CELL_BYTES;
      if (pkt_cells == 1 && CELL_BYTES - BEAT_BYTES >= 64 && i % 2 == 1) bytes -= BEAT_BYTES;
      send_packet(0, i % RADIX, i % NUM_CLASSES, bytes);
    end
    wait_cycles(8);
    if (alloc_log.size() != ING_CELLS)
      fail($sformatf("%0d allocations, expected %0d", alloc_log.size(), ING_CELLS));
    for (int i = 0; i < alloc_log.size(); i++) begin
      if (alloc_log[i] != i) fail($sformatf("allocation %0d got cell %0d", i, alloc_log[i]));
    end
    check_class_cells("full");
    send_packet(0, 0, 0, 100);
    send_packet(0, 1, 0, 3 * CELL_BYTES);
    wait_cycles(8);
    check_outcomes("exhaustion");
    drain();
    check_empty("exhaustion");

    // A packet dropped in the first beat of its third cell returns its first
    // two cells, still linked, to the tail of the free list
    deq_enable = 1'b0;
    alloc_log.delete();
    outcome_expected.push_back(DROP_KEEP);
    for (int b = 0; b <= 2 * CELL_BEATS; b++) begin
      s_tvalid = 1'b1;
      s_tdata = random_beat();
      s_tlast = (b == 2 * CELL_BEATS);
      s_tdest = 9'(1);
      s_tuser = 3'(0);
      s_tkeep = (b == 2 * CELL_BEATS) ? BEAT_BYTES'(0) : '1;
      do @(posedge clk); while (!s_tready);
      @(negedge clk);
      s_tvalid = 1'b0;
    end
    wait_cycles(4);
    chain = alloc_log;
    alloc_log.delete();
    if (chain.size() != 2) fail($sformatf("aborted packet took %0d cells", chain.size()));
    else if (u_voq.u_links.fl_tail_q != chain[1] ||
             u_voq.u_links.link_mem[chain[0]][ING_CELL_W-1:0] != ING_CELL_W'(chain[1]))
      fail($sformatf("aborted chain %p not at the free list tail %0d", chain, u_voq.u_links.fl_tail_q));
    send_packet(0, 2, 0, 2 * CELL_BYTES);
    wait_cycles(4);
    check_outcomes("abort");
    drain();
    check_empty("abort");
  endtask

  // Class threshold with the dequeue stopped
  task automatic step_thresh();
    int cls;
    int limit;
    reset_all();
    cls = NUM_CLASSES - 1;
    limit = ING_CELLS / 4;
    csr_thresh[cls*ING_CNT_W+:ING_CNT_W] = limit;
    for (int i = 0; i < limit / 2 + 2; i++) send_packet(0, i % RADIX, cls, 2 * CELL_BYTES);
    send_packet(0, 0, 0, CELL_BYTES);
    wait_cycles(8);
    check_class_cells("threshold");
    check_outcomes("threshold");
    drain();
    check_empty("threshold");
  endtask

  // Multicast and unicast mixed: admission, fanout splitting, retirement
  task automatic step_mc(input int packets);
    reset_all();
    deq_enable = 1'b1;
    csr_grp_live[15:0] = '1;
    for (int i = 0; i < packets; i++) begin
      int bytes;
      int cls;
      bit mc;
      bytes = random_bytes((MAX_PKT_CELLS < 6) ? MAX_PKT_CELLS : 6);
      cls = $urandom_range(NUM_CLASSES - 1);
      mc = ($urandom_range(2) != 0);
      wait_room(ceil_div(bytes, CELL_BYTES));
      send_packet(mc, mc ? $urandom_range(15) : (PORT_ID + $urandom_range(3)) % RADIX, cls, bytes,
                  FAULT_NONE, (i % 3 == 0) ? 0 : 40);
    end
    wait_cycles(8);
    check_outcomes("multicast");
    drain();
    if (retire_seen != retire_expected)
      fail($sformatf("%0d retirements, expected %0d", retire_seen, retire_expected));
    foreach (mc_waiting[c]) begin
      if (mc_waiting[c].size() != 0) fail($sformatf("class %0d multicast left waiting", c));
    end
    check_empty("multicast");
  endtask

  // Random unicast traffic with the dequeue running
  task automatic step_random(input int packets, input int dests);
    reset_all();
    deq_enable = 1'b1;
    for (int i = 0; i < packets; i++) begin
      int bytes;
      int dest;
      int cls;
      bytes = random_bytes((MAX_PKT_CELLS < 8) ? MAX_PKT_CELLS : 8);
      dest = (PORT_ID + $urandom_range(dests - 1)) % RADIX;
      cls = $urandom_range(NUM_CLASSES - 1);
      wait_room(ceil_div(bytes, CELL_BYTES));
      send_packet(0, dest, cls, bytes, FAULT_NONE, (i % 4 == 0) ? 0 : 30);
    end
    wait_cycles(8);
    check_outcomes("random");
    drain();
    check_empty("random");
  endtask

  // ------------------------------------------------------------------
  // Flush, reinitialization and memory errors
  // ------------------------------------------------------------------

  // Cells of the unicast queues not yet sent, of one output or of all
  function automatic int model_unsent(input int port);
    int total;
    int first;
    total = 0;
    foreach (voq_committed[v]) begin
      if (port < 0 || v / NUM_CLASSES == port) begin
        first = deq_next_pkt.exists(v) ? deq_next_pkt[v] : 0;
        for (int i = first; i < voq_committed[v].size(); i++)
          total += pkts[voq_committed[v][i]].cells;
        if (tile_left.exists(v)) total += tile_left[v];
      end
    end
    return total;
  endfunction

  // Forget the unicast queues of one output or of all, as a flush or a
  // reinitialization does
  function automatic void model_drop_queues(input int port);
    int first;
    int id;
    foreach (voq_committed[v]) begin
      if (port < 0 || v / NUM_CLASSES == port) begin
        first = deq_next_pkt.exists(v) ? deq_next_pkt[v] : 0;
        for (int i = first; i < voq_committed[v].size(); i++) begin
          id = voq_committed[v][i];
          held_total -= pkts[id].cells;
          held_class[pkts[id].cls] -= pkts[id].cells;
        end
        if (tile_left.exists(v) && tile_left[v] > 0) begin
          id = tile_pkt[v];
          held_total -= pkts[id].cells;
          held_class[pkts[id].cls] -= pkts[id].cells;
        end
        voq_committed[v].delete();
        voq_enq_seen[v] = 0;
        voq_len_seen[v] = 0;
        deq_next_pkt[v] = 0;
        tile_pending[v] = 0;
        tile_slots[v].delete();
        tile_left[v] = 0;
      end
    end
  endfunction

  task automatic pulse_flush(input int port);
    seq_flush_valid = 1'b1;
    seq_flush_port  = PORT_W'(port);
    @(negedge clk);
    seq_flush_valid = 1'b0;
  endtask

  task automatic pulse_reinit();
    seq_reinit = 1'b1;
    @(negedge clk);
    seq_reinit = 1'b0;
  endtask

  // Quiet time for the cell in flight to leave the buffer
  task automatic wait_drain();
    wait_cycles(3 * CELL_BEATS + 16);
  endtask

  function automatic int min_int(input int a, input int b);
    return (a < b) ? a : b;
  endfunction

  // One output disabled and flushed while traffic to the others goes on
  task automatic step_flush(input int packets);
    int port;
    int expected;
    int others;
    reset_all();
    deq_enable = 1'b1;
    port = (PORT_ID + 1) % RADIX;
    others = (RADIX < 4) ? RADIX : 4;
    for (int i = 0; i < packets; i++) begin
      int bytes;
      bit to_port;
      bytes = random_bytes(min_int(MAX_PKT_CELLS, 6));
      if (i == packets / 3) deq_skip_port = port;
      // The masked output holds at most half the buffer, so the others keep room
      to_port = (i % 2 == 0) &&
          (model_unsent(port) + ceil_div(bytes, CELL_BYTES) <= ING_CELLS / 2);
      wait_room(ceil_div(bytes, CELL_BYTES));
      send_packet(0, to_port ? port : (port + 1 + $urandom_range(others - 2)) % RADIX,
                  $urandom_range(NUM_CLASSES - 1), bytes, FAULT_NONE, 20);
    end

    // The output is disabled, drains and is flushed while the others are served
    csr_port_en[port] = 1'b0;
    fork
      begin
        for (int i = 0; i < packets / 2; i++) begin
          int bytes;
          bytes = random_bytes(min_int(MAX_PKT_CELLS, 4));
          wait_room(ceil_div(bytes, CELL_BYTES));
          send_packet(0, (i % 3 == 0) ? port : (port + 1 + $urandom_range(others - 2)) % RADIX,
                      $urandom_range(NUM_CLASSES - 1), bytes, FAULT_NONE, 10);
        end
      end
      begin
        wait_drain();
        expected = model_unsent(port);
        model_drop_queues(port);
        pulse_flush(port);
        wait_cycles(4 * NUM_CLASSES + 8);
        if (flush_seen != expected)
          fail($sformatf("flush of output %0d counted %0d cells, expected %0d", port, flush_seen,
                         expected));
        if (expected == 0) fail("flush test found nothing queued for the output");
        $display("tb_voq: flush of output %0d discarded %0d cells", port, flush_seen);
      end
    join
    csr_port_en[port] = 1'b1;
    deq_skip_port = -1;
    for (int i = 0; i < 8; i++) begin
      int bytes;
      bytes = random_bytes(min_int(MAX_PKT_CELLS, 4));
      wait_room(ceil_div(bytes, CELL_BYTES));
      send_packet(0, port, i % NUM_CLASSES, bytes);
    end
    wait_cycles(8);
    check_outcomes("flush");
    drain();
    check_empty("flush");
  endtask

  // Reinitialization with packets queued and one arriving. The arriving
  // packet is consumed without a commit or a drop.
  task automatic step_reinit();
    int cells;
    int beats;
    int start_count;
    int allocated;
    int expected;
    reset_all();
    for (int i = 0; i < 6; i++) begin
      int bytes;
      bytes = random_bytes(min_int(MAX_PKT_CELLS, 3));
      wait_room(ceil_div(bytes, CELL_BYTES));
      send_packet(0, (PORT_ID + i) % RADIX, i % NUM_CLASSES, bytes);
    end
    wait_cycles(8);
    cells = min_int(MAX_PKT_CELLS, 4);
    if (cells < 2 || held_total + cells > ING_CELLS) cells = 1;
    beats = cells * CELL_BEATS;
    start_count = alloc_log.size();
    fork
      for (int b = 0; b < beats; b++) begin
        s_tvalid = 1'b1;
        s_tdata = random_beat();
        s_tlast = (b == beats - 1);
        s_tdest = 9'((PORT_ID + 1) % RADIX);
        s_tuser = 3'(0);
        s_tkeep = '1;
        do @(posedge clk); while (!s_tready);
        @(negedge clk);
        s_tvalid = 1'b0;
      end
      begin
        while (alloc_log.size() < start_count + (cells + 1) / 2) @(negedge clk);
        allocated = alloc_log.size() - start_count;
        expected = model_unsent(-1) + allocated;
        model_drop_queues(-1);
        pulse_reinit();
      end
    join
    wait_cycles(8);
    if (flush_seen != expected)
      fail($sformatf("reinitialization counted %0d cells, expected %0d", flush_seen, expected));
    $display("tb_voq: reinitialization with %0d of %0d cells arrived counted %0d cells", allocated,
             cells, flush_seen);
    check_outcomes("reinit");
    check_empty("reinit");

    // Allocation starts again from the never-used cells
    alloc_log.delete();
    deq_enable = 1'b1;
    send_packet(0, PORT_ID, 0, 2 * CELL_BYTES);
    wait_cycles(8);
    if (alloc_log.size() == 0 || alloc_log[0] != 0)
      fail($sformatf("first allocation after reinitialization got %p", alloc_log));
    step_traffic_after("reinit");
  endtask

  // Traffic after a recovery, drained to an empty buffer
  task automatic step_traffic_after(input string step);
    deq_enable = 1'b1;
    for (int i = 0; i < 20; i++) begin
      int bytes;
      bytes = random_bytes(min_int(MAX_PKT_CELLS, 4));
      wait_room(ceil_div(bytes, CELL_BYTES));
      send_packet(0, (PORT_ID + i) % RADIX, i % NUM_CLASSES, bytes, FAULT_NONE, 20);
    end
    wait_cycles(8);
    check_outcomes(step);
    drain();
    check_empty(step);
  endtask

  // The report of a cycle with errors: count, memory and address of one kind
  function automatic void check_ecc(input string step, input bit uncorr, input int count,
                                    input int mem, input int addr);
    int hits;
    hits = 0;
    foreach (ecc_seen[i]) begin
      int seen_cnt;
      int seen_mem;
      int seen_addr;
      seen_cnt = uncorr ? ecc_seen[i].uncorr_cnt : ecc_seen[i].corr_cnt;
      seen_mem = uncorr ? ecc_seen[i].uncorr_mem : ecc_seen[i].corr_mem;
      seen_addr = uncorr ? ecc_seen[i].uncorr_addr : ecc_seen[i].corr_addr;
      if (seen_cnt != 0) begin
        hits++;
        if (seen_cnt != count || seen_mem != mem || seen_addr != addr)
          fail($sformatf("%s: %s count %0d memory %0d address %0d, expected %0d, %0d, %0d", step,
                         uncorr ? "uncorrectable" : "corrected", seen_cnt, seen_mem, seen_addr,
                         count, mem, addr));
      end
      if ((uncorr ? ecc_seen[i].corr_cnt : ecc_seen[i].uncorr_cnt) != 0)
        fail($sformatf("%s: error of the other kind reported", step));
    end
    if (hits != 1) fail($sformatf("%s: %0d cycles with errors, expected 1", step, hits));
  endfunction

  function automatic int reinit_requests();
    int count;
    count = 0;
    foreach (ecc_seen[i]) count += ecc_seen[i].reinit_req;
    return count;
  endfunction

  typedef enum int {
    MEM_LINK,
    MEM_HDR,
    MEM_PKT_LEN,
    MEM_PKT_NEXT
  } bad_mem_t;

  // Double-bit error in one word of a link memory, found by the dequeue or
  // the delivery side, then recovery through a reinitialization
  task automatic step_link_error(input bad_mem_t which);
    int dest;
    int bytes;
    int packets;
    int bad_cell;
    int expected;
    int first_id;
    string step;
    step = which.name();
    reset_all();
    dest = (PORT_ID + 1) % RADIX;
    packets = (which == MEM_PKT_NEXT) ? 4 : 1;
    bytes = (which == MEM_PKT_NEXT || MAX_PKT_CELLS < 2) ? CELL_BYTES : 2 * CELL_BYTES;
    first_id = next_id;
    for (int i = 0; i < packets; i++) send_packet(0, dest, 0, bytes);
    wait_cycles(8);
    check_outcomes(step);
    bad_cell = (which == MEM_PKT_NEXT) ? alloc_log[2] : alloc_log[0];
    case (which)
      MEM_LINK: begin
        u_voq.u_links.link_mem[bad_cell][0] = ~u_voq.u_links.link_mem[bad_cell][0];
        u_voq.u_links.link_mem[bad_cell][1] = ~u_voq.u_links.link_mem[bad_cell][1];
      end
      MEM_HDR: u_voq.u_read.u_hdr_ram.u_inject.inject(bad_cell, 0, 1, 1'b1);
      MEM_PKT_LEN: begin
        u_voq.u_queue.pkt_len_mem[bad_cell][0] = ~u_voq.u_queue.pkt_len_mem[bad_cell][0];
        u_voq.u_queue.pkt_len_mem[bad_cell][2] = ~u_voq.u_queue.pkt_len_mem[bad_cell][2];
      end
      default: begin
        u_voq.u_queue.pkt_next_mem[bad_cell][0] = ~u_voq.u_queue.pkt_next_mem[bad_cell][0];
        u_voq.u_queue.pkt_next_mem[bad_cell][1] = ~u_voq.u_queue.pkt_next_mem[bad_cell][1];
      end
    endcase

    // One cell is read, and the error stops the input. A broken link or
    // length word leaves the cell itself whole, but it leaves with ERR. Its
    // header must carry the length the tile reserved, which the egress
    // returns if the packet is purged.
    ecc_allowed = 1'b1;
    xb_check = (which == MEM_PKT_LEN || which == MEM_LINK);
    if (xb_check) begin
      broken_id = first_id;
      broken_index = 0;
    end
    deq_budget = 1;
    deq_enable = 1'b1;
    wait_drain();
    deq_enable = 1'b0;
    check_ecc(step, 1'b1, 1,
              (which == MEM_LINK) ? ECC_MEM_LINK : (which == MEM_HDR) ? ECC_MEM_HDR : ECC_MEM_PKT,
              bad_cell);
    if (reinit_requests() != 1)
      fail($sformatf("%s: %0d reinitialization requests", step, reinit_requests()));
    if (u_voq.u_links.broken_q !== 1'b1) fail($sformatf("%s: free list still in use", step));

    $display("tb_voq: %s error at cell %0d reported, %0d cells lost at the reinitialization", step,
             bad_cell, model_unsent(-1));
    expected = model_unsent(-1);
    model_drop_queues(-1);
    beat_expected.delete();
    pulse_reinit();
    wait_cycles(4);
    if (flush_seen != expected)
      fail($sformatf("%s: reinitialization counted %0d cells, expected %0d", step, flush_seen,
                     expected));
    check_empty(step);
    ecc_seen.delete();
    ecc_allowed = 1'b0;
    xb_check = 1'b1;
    deq_budget = -1;
    broken_id = -1;
    drain_cells = 1'b0;
    step_traffic_after(step);
  endtask

  // Double-bit error in the link of the first cell of a 3-cell packet with a
  // 3-cell packet behind it. The cells still read before the reinitialization
  // all leave with ERR, none goes back to the free list, and the count at the
  // reinitialization leaves out exactly the cells sent.
  task automatic step_link_drain(input int reads);
    int dest;
    int bad_cell;
    int expected;
    int free_before;
    int first_id;
    int waited;
    string step;
    step = $sformatf("broken link followed by %0d reads", reads);
    reset_all();
    dest = (PORT_ID + 1) % RADIX;
    first_id = next_id;
    send_packet(0, dest, 0, 3 * CELL_BYTES);
    send_packet(0, dest, 0, 3 * CELL_BYTES);
    wait_cycles(8);
    check_outcomes(step);
    bad_cell = alloc_log[0];
    u_voq.u_links.link_mem[bad_cell][0] = ~u_voq.u_links.link_mem[bad_cell][0];
    u_voq.u_links.link_mem[bad_cell][2] = ~u_voq.u_links.link_mem[bad_cell][2];
    broken_id = first_id;
    broken_index = 0;
    free_before = int'(u_voq.u_links.fl_count_q);
    read_log.delete();
    read_logging = 1'b1;

    ecc_allowed = 1'b1;
    deq_budget = reads;
    deq_enable = 1'b1;
    waited = 0;
    while (deq_budget != 0 && waited < 100 * CELL_BEATS) begin
      @(negedge clk);
      waited++;
    end
    if (deq_budget != 0) fail($sformatf("%s: %0d cells never read", step, deq_budget));
    wait_drain();
    deq_enable = 1'b0;
    if (beat_expected.size() != 0) fail($sformatf("%s: cells still expected", step));
    check_ecc(step, 1'b1, 1, ECC_MEM_LINK, bad_cell);
    if (reinit_requests() != 1)
      fail($sformatf("%s: %0d reinitialization requests", step, reinit_requests()));
    if (int'(u_voq.u_links.fl_count_q) != free_before)
      fail($sformatf("%s: free list holds %0d cells, %0d before the error", step,
                     u_voq.u_links.fl_count_q, free_before));
    // Every other cell of the queue lies behind the broken link
    read_logging = 1'b0;
    if (read_log.size() != reads) fail($sformatf("%s: %0d reads started", step, read_log.size()));
    foreach (read_log[i]) begin
      if (read_log[i] != bad_cell)
        fail($sformatf("%s: cell %0d read after the error, reached through the broken link",
                       step, read_log[i]));
    end

    expected = model_unsent(-1);
    model_drop_queues(-1);
    pulse_reinit();
    wait_cycles(4);
    if (flush_seen != expected)
      fail($sformatf("%s: reinitialization counted %0d cells, expected %0d", step, flush_seen,
                     expected));
    check_empty(step);
    $display("tb_voq: %s sent with ERR, %0d cells lost", step, flush_seen);
    ecc_seen.delete();
    ecc_allowed = 1'b0;
    deq_budget = -1;
    broken_id = -1;
    drain_cells = 1'b0;
    step_traffic_after(step);
  endtask

  // Double-bit error in the link of the free-list head, found when the cell
  // is offered. The two cells offered before it are still used, and only
  // never-used cells are offered after it.
  task automatic step_free_error();
    int head;
    int fresh;
    int expected;
    int offer0;
    int offer1;
    reset_all();
    deq_enable = 1'b1;
    for (int i = 0; i < 4; i++) send_packet(0, (PORT_ID + 1) % RADIX, 0, CELL_BYTES);
    drain();
    check_outcomes("free list");
    deq_enable = 1'b0;
    head = int'(u_voq.u_links.fl_head_q);
    fresh = int'(u_voq.u_links.never_used_q);
    offer0 = int'(u_voq.u_links.offer0_cell_q);
    offer1 = int'(u_voq.u_links.offer1_cell_q);
    u_voq.u_links.link_mem[head][0] = ~u_voq.u_links.link_mem[head][0];
    u_voq.u_links.link_mem[head][3] = ~u_voq.u_links.link_mem[head][3];
    ecc_allowed = 1'b1;
    alloc_log.delete();
    send_packet(0, (PORT_ID + 1) % RADIX, 0, CELL_BYTES);
    send_packet(0, (PORT_ID + 2) % RADIX, 0, CELL_BYTES);
    wait_cycles(8);
    check_outcomes("free list");
    check_ecc("free list", 1'b1, 1, ECC_MEM_LINK, head);
    if (reinit_requests() != 1)
      fail($sformatf("free list: %0d reinitialization requests", reinit_requests()));
    if (alloc_log.size() != 2 || alloc_log[0] != offer0 || alloc_log[1] != offer1)
      fail($sformatf("free list: allocations %p after the error, expected %0d then %0d",
                     alloc_log, offer0, offer1));
    if (int'(u_voq.u_links.offer0_cell_q) != head || int'(u_voq.u_links.offer1_cell_q) != fresh)
      fail($sformatf("free list: cells %0d and %0d offered after the error, expected %0d then %0d",
                     u_voq.u_links.offer0_cell_q, u_voq.u_links.offer1_cell_q, head, fresh));
    expected = model_unsent(-1);
    model_drop_queues(-1);
    pulse_reinit();
    wait_cycles(4);
    if (flush_seen != expected)
      fail($sformatf("free list: reinitialization counted %0d cells, expected %0d", flush_seen,
                     expected));
    $display("tb_voq: free-list error at cell %0d reported, %0d cells lost", head, flush_seen);
    check_empty("free list");
    ecc_seen.delete();
    ecc_allowed = 1'b0;
    step_traffic_after("free list");
  endtask

  // Double-bit errors in the headers of two queued cells, both read before
  // the reinitialization: each is counted, and one reinitialization is asked for
  task automatic step_two_broken_headers();
    int dest;
    int hits;
    int expected;
    reset_all();
    dest = (PORT_ID + 1) % RADIX;
    for (int i = 0; i < 3; i++) send_packet(0, dest, 0, CELL_BYTES);
    wait_cycles(8);
    check_outcomes("two broken headers");
    // The injection helper takes one request per time step
    u_voq.u_read.u_hdr_ram.u_inject.inject(alloc_log[0], 0, 1, 1'b1);
    wait_cycles(1);
    u_voq.u_read.u_hdr_ram.u_inject.inject(alloc_log[1], 0, 1, 1'b1);
    ecc_allowed = 1'b1;
    xb_check = 1'b0;
    deq_budget = 2;
    deq_enable = 1'b1;
    wait_drain();
    deq_enable = 1'b0;
    hits = 0;
    foreach (ecc_seen[i]) begin
      if (ecc_seen[i].uncorr_cnt != 0) hits++;
      if (ecc_seen[i].corr_cnt != 0) fail("two broken headers: corrected error reported");
    end
    if (hits != 2) fail($sformatf("two broken headers: %0d uncorrectable reports, expected 2", hits));
    if (reinit_requests() != 1)
      fail($sformatf("two broken headers: %0d reinitialization requests", reinit_requests()));
    expected = model_unsent(-1);
    model_drop_queues(-1);
    beat_expected.delete();
    pulse_reinit();
    wait_cycles(4);
    if (flush_seen != expected)
      fail($sformatf("two broken headers: reinitialization counted %0d cells, expected %0d",
                     flush_seen, expected));
    check_empty("two broken headers");
    ecc_seen.delete();
    ecc_allowed = 1'b0;
    xb_check = 1'b1;
    deq_budget = -1;
    step_traffic_after("two broken headers");
  endtask

  typedef enum int {
    FLIP_FIRST,
    FLIP_LAST,
    FLIP_CLASS,
    FLIP_BYTES
  } hdr_flip_t;

  // Double-bit error in the header of one cell of a 3-cell packet, with a
  // 2-cell packet and a 1-cell packet behind it in the same VOQ or lane. The cell leaves with ERR and the fields the buffer knows, and
  // the cells read after it until the reinitialization keep their own
  // headers. Each flip pairs the field with a bit of SRC, which the buffer
  // replaces, except in CLASS and BYTES where both bits are in the field.
  task automatic step_broken_header(input bit mc, input hdr_flip_t field, input int bad_index);
    string step;
    int dest;
    int cls;
    int bad_cell;
    int bit_a;
    int bit_b;
    int expected;
    int lane;
    int first_id;
    int waited;
    step = $sformatf("%s header %s on cell %0d of 3", mc ? "multicast" : "unicast", field.name(),
                     bad_index);
    reset_all();
    cls = (NUM_CLASSES > 1) ? 1 : 0;
    lane = (cls != 0);
    dest = mc ? 5 : (PORT_ID + 1) % RADIX;
    if (mc) begin
      csr_grp_live[15:0] = '1;
      adm_fanout = 1;
    end
    first_id = next_id;
    send_packet(mc, dest, cls, 2 * CELL_BYTES + BEAT_BYTES + 8);
    send_packet(mc, dest, cls, 2 * CELL_BYTES);
    send_packet(mc, dest, cls, CELL_BYTES);
    wait_cycles(8);
    check_outcomes(step);

    bad_cell = alloc_log[bad_index];
    case (field)
      FLIP_FIRST: begin
        bit_a = HDR_FIRST_BIT;
        bit_b = HDR_SRC_LSB + 1;
      end
      FLIP_LAST: begin
        bit_a = HDR_LAST_BIT;
        bit_b = HDR_SRC_LSB + 1;
      end
      FLIP_CLASS: begin
        bit_a = HDR_CLASS_LSB;
        bit_b = HDR_CLASS_LSB + 1;
      end
      default: begin
        bit_a = HDR_BYTES_LSB + 4;
        bit_b = HDR_BYTES_LSB + 5;
      end
    endcase
    u_voq.u_read.u_hdr_ram.u_inject.inject(bad_cell, bit_a, bit_b, 1'b1);
    broken_id = first_id;
    broken_index = bad_index;
    broken_flip = '0;
    broken_flip[bit_a] = 1'b1;
    broken_flip[bit_b] = 1'b1;

    // The broken cell and the two after it are read, as the cell times in
    // flight allow at most before the row is masked
    ecc_allowed = 1'b1;
    deq_budget = bad_index + 3;
    deq_enable = 1'b1;
    waited = 0;
    while (deq_budget != 0 && waited < 100 * CELL_BEATS) begin
      @(negedge clk);
      waited++;
    end
    if (deq_budget != 0) fail($sformatf("%s: %0d cells never read", step, deq_budget));
    wait_drain();
    deq_enable = 1'b0;
    if (beat_expected.size() != 0) fail($sformatf("%s: cells still expected", step));
    check_ecc(step, 1'b1, 1, ECC_MEM_HDR, bad_cell);
    if (reinit_requests() != 1)
      fail($sformatf("%s: %0d reinitialization requests", step, reinit_requests()));
    if (u_voq.u_links.broken_q !== 1'b1) fail($sformatf("%s: free list still in use", step));

    // Every cell not read is counted once, and the buffer is empty after
    if (mc) begin
      stop_admissions();
      expected = held_total - ((lane_pkts[lane].size() > 0) ? lane_cell[lane] : 0);
      pulse_reinit();
      model_forget_all();
    end else begin
      expected = model_unsent(-1);
      model_drop_queues(-1);
      pulse_reinit();
    end
    wait_cycles(4);
    if (flush_seen != expected)
      fail($sformatf("%s: reinitialization counted %0d cells, expected %0d", step, flush_seen,
                     expected));
    check_empty(step);
    $display("tb_voq: %s sent with ERR, %0d cells lost", step, flush_seen);
    ecc_seen.delete();
    ecc_allowed = 1'b0;
    deq_budget = -1;
    broken_id = -1;
    drain_cells = 1'b0;
    adm_enable = 1'b1;
    adm_fanout = -1;
    step_traffic_after(step);
  endtask

  // Single-bit errors in the data word and the header of one cell, found in
  // the same cycle
  task automatic step_two_errors();
    int bad_cell;
    reset_all();
    // The last cell of the buffer, so the logged address takes every bit
    for (int i = 0; i < ING_CELLS; i++)
      send_packet(0, (PORT_ID + 1 + i % 2) % RADIX, i % NUM_CLASSES, CELL_BYTES);
    wait_cycles(8);
    bad_cell = alloc_log[ING_CELLS-1];
    if (bad_cell != ING_CELLS - 1) fail($sformatf("two errors: last cell is %0d", bad_cell));
    u_voq.u_read.u_data_ram.u_inject.inject(bad_cell * CELL_WORDS, 5, 0, 1'b0);
    u_voq.u_read.u_hdr_ram.u_inject.inject(bad_cell, 3, 0, 1'b0);
    ecc_allowed = 1'b1;
    drain();
    check_ecc("two errors", 1'b0, 2, ECC_MEM_DATA, bad_cell * CELL_WORDS);
    if (reinit_requests() != 0) fail("two errors: reinitialization requested");
    check_outcomes("two errors");
    check_empty("two errors");
  endtask

  // ------------------------------------------------------------------
  // Multicast at a reinitialization and multicast record errors
  // ------------------------------------------------------------------

  // Forget every packet the buffer holds, unicast and multicast
  function automatic void model_forget_all();
    model_drop_queues(-1);
    mc_waiting.delete();
    lane_pkts[0].delete();
    lane_pkts[1].delete();
    release_at.delete();
    beat_expected.delete();
    held_total = 0;
    held_class.delete();
  endfunction

  // Cells of the multicast packets not yet admitted or admitted and unread
  function automatic int model_mc_cells();
    int total;
    total = 0;
    foreach (mc_waiting[c]) foreach (mc_waiting[c][i]) total += pkts[mc_waiting[c][i]].cells;
    for (int lane = 0; lane < 2; lane++)
      foreach (lane_pkts[lane][i]) total += pkts[lane_pkts[lane][i].id].cells;
    return total;
  endfunction

  // Admissions stop and the last one settles before a reinitialization
  task automatic stop_admissions();
    adm_enable = 1'b0;
    wait_cycles(8);
  endtask

  // Unicast and multicast packets queued, some admitted, and one arriving
  // when the input is reinitialized. Every cell in use is counted once.
  task automatic step_reinit_mc();
    int cells;
    int beats;
    int start_count;
    int allocated;
    int expected;
    int mc_cells;
    reset_all();
    csr_grp_live[15:0] = '1;
    adm_fanout = 2;
    for (int i = 0; i < 10; i++) begin
      int bytes;
      bit mc;
      bytes = random_bytes(min_int(MAX_PKT_CELLS, 2));
      mc = (i % 3 != 0);
      if (held_total + ceil_div(bytes, CELL_BYTES) > ING_CELLS - 2) break;
      send_packet(mc, mc ? i % 16 : (PORT_ID + i) % RADIX, i % NUM_CLASSES, bytes);
    end
    wait_cycles(8);
    if (lane_pkts[0].size() + lane_pkts[1].size() == 0)
      fail("multicast reinit: no packet admitted");
    mc_cells = model_mc_cells();
    if (mc_cells == 0) fail("multicast reinit: no multicast cell held");
    stop_admissions();

    cells = min_int(MAX_PKT_CELLS, 4);
    if (cells < 2 || held_total + cells > ING_CELLS) cells = 1;
    beats = cells * CELL_BEATS;
    start_count = alloc_log.size();
    fork
      for (int b = 0; b < beats; b++) begin
        s_tvalid = 1'b1;
        s_tdata = random_beat();
        s_tlast = (b == beats - 1);
        s_tdest = 9'((PORT_ID + 1) % RADIX);
        s_tuser = 3'(0);
        s_tkeep = '1;
        do @(posedge clk); while (!s_tready);
        @(negedge clk);
        s_tvalid = 1'b0;
      end
      begin
        while (alloc_log.size() < start_count + (cells + 1) / 2) @(negedge clk);
        allocated = alloc_log.size() - start_count;
        expected = held_total + allocated;
        pulse_reinit();
        model_forget_all();
      end
    join
    wait_cycles(8);
    if (flush_seen != expected)
      fail($sformatf("multicast reinit: counted %0d cells, expected %0d (%0d multicast)",
                     flush_seen, expected, mc_cells));
    $display("tb_voq: reinitialization with %0d multicast cells held counted %0d cells", mc_cells,
             flush_seen);
    check_outcomes("multicast reinit");
    check_empty("multicast reinit");
    if (u_voq.u_mc.q_count_q[0] != 0 || u_voq.u_mc.act_valid_q != 0)
      fail("multicast reinit: multicast queues or lanes not cleared");
    adm_enable = 1'b1;
    step_traffic_after("multicast reinit");
  endtask

  // A retired multicast chain reaches the links in the cycle of a
  // reinitialization. The chain is dropped with the free list and not counted.
  task automatic step_reinit_retire();
    int expected;
    int waited;
    reset_all();
    csr_grp_live[15:0] = '1;
    adm_enable = 1'b0;
    adm_fanout = 0;
    for (int i = 0; i < 3; i++)
      send_packet(0, (PORT_ID + 1 + i) % RADIX, i % NUM_CLASSES, min_int(MAX_PKT_CELLS, 2) *
                  CELL_BYTES);
    send_packet(1, 3, 0, min_int(MAX_PKT_CELLS, 3) * CELL_BYTES);
    wait_cycles(8);
    check_outcomes("retire reinit");
    expected = model_unsent(-1);
    adm_enable = 1'b1;
    waited = 0;
    while (u_voq.mc_retire !== 1'b1 && waited < 1000) begin
      @(negedge clk);
      waited++;
    end
    if (u_voq.mc_retire !== 1'b1) fail("retire reinit: no retirement reached the links");
    adm_enable = 1'b0;
    pulse_reinit();
    model_forget_all();
    if (u_voq.u_links.ret_pend_q !== 1'b0) fail("retire reinit: chain still waiting for return");
    wait_cycles(8);
    if (flush_seen != expected)
      fail($sformatf("retire reinit: counted %0d cells, expected %0d", flush_seen, expected));
    check_empty("retire reinit");
    adm_enable = 1'b1;
    adm_fanout = -1;
    step_traffic_after("retire reinit");
  endtask

  // Double-bit error in the record of a multicast packet waiting for
  // admission as the candidate of lane 0 (class 0) or lane 1: no request,
  // one report as memory 4, and a reinitialization
  task automatic step_mc_record_error(input int cls);
    int first;
    int expected;
    reset_all();
    csr_grp_live[15:0] = '1;
    adm_enable = 1'b0;
    send_packet(0, (PORT_ID + 1) % RADIX, 0, CELL_BYTES);
    send_packet(1, 5, cls, min_int(MAX_PKT_CELLS, 2) * CELL_BYTES);
    send_packet(0, (PORT_ID + 2) % RADIX, 0, CELL_BYTES);
    wait_cycles(8);
    check_outcomes("record error");
    first = alloc_log[1];
    u_voq.u_mc.rec_mem[first][0] = ~u_voq.u_mc.rec_mem[first][0];
    u_voq.u_mc.rec_mem[first][1] = ~u_voq.u_mc.rec_mem[first][1];
    ecc_allowed = 1'b1;
    adm_enable = 1'b1;
    wait_cycles(16);
    if (lane_pkts[cls != 0].size() != 0) fail("record error: packet with a broken record admitted");
    check_ecc("record error", 1'b1, 1, ECC_MEM_MC, first);
    if (reinit_requests() != 1)
      fail($sformatf("record error: %0d reinitialization requests", reinit_requests()));
    if (u_voq.u_links.broken_q !== 1'b1) fail("record error: free list still in use");
    stop_admissions();
    expected = held_total;
    pulse_reinit();
    model_forget_all();
    wait_cycles(4);
    if (flush_seen != expected)
      fail($sformatf("record error: reinitialization counted %0d cells, expected %0d", flush_seen,
                     expected));
    $display("tb_voq: multicast record error at cell %0d reported, %0d cells lost", first,
             flush_seen);
    check_empty("record error");
    ecc_seen.delete();
    ecc_allowed = 1'b0;
    adm_enable = 1'b1;
    step_traffic_after("record error");
  endtask

  // Admission of one packet on lane 0 in this cycle, a fanout of one, as a
  // sequencer would give it
  task automatic admit_lane0_now(input int id);
    admitted_t entry;
    seq_adm_valid = 1'b1;
    seq_adm_in = PORT_W'(PORT_ID);
    seq_adm_lane = 1'b0;
    seq_adm_cnt = PORT_CNT_W'(1);
    seq_adm_retire = 1'b0;
    seq_adm_len = 9'(pkts[id].cells);
    entry.id = id;
    entry.fanout = 1;
    entry.ready = cycle + 2 * CELL_BEATS;
    lane_cell[0] = 0;
    lane_left[0] = 1;
    lane_pkts[0].push_back(entry);
  endtask

  // The record of a multicast packet breaks after the sequencer took its
  // request and before the admission arrives. The lane must send the length
  // that was admitted, which the outputs reserved, not the broken record's.
  task automatic step_mc_record_late();
    int first;
    int id;
    int expected;
    int waited;
    int sent_before;
    reset_all();
    csr_grp_live[15:0] = '1;
    adm_enable = 1'b0;
    send_packet(1, 5, 0, min_int(MAX_PKT_CELLS, 3) * CELL_BYTES);
    wait_cycles(8);
    check_outcomes("late record error");
    waited = 0;
    while (voq_adm_req[0] !== 1'b1 && waited < 100) begin
      @(negedge clk);
      waited++;
    end
    if (voq_adm_req[0] !== 1'b1) fail("late record error: no admission request");
    first = alloc_log[0];
    id = mc_waiting[0].pop_front();

    // Break the record's length and admit in the same cycle, as a sequencer
    // would that sampled the request before
    u_voq.u_mc.rec_mem[first][ING_CELL_W] = ~u_voq.u_mc.rec_mem[first][ING_CELL_W];
    u_voq.u_mc.rec_mem[first][ING_CELL_W+2] = ~u_voq.u_mc.rec_mem[first][ING_CELL_W+2];
    ecc_allowed = 1'b1;
    admit_lane0_now(id);
    @(negedge clk);

    // The first cell leaves with the admitted length in its header, and with
    // ERR because the input found the error before it
    drain_cells = 1'b1;
    sent_before = cells_sent;
    deq_budget = 1;
    deq_enable = 1'b1;
    wait_drain();
    deq_enable = 1'b0;
    if (cells_sent == sent_before) fail("late record error: no cell sent");
    check_ecc("late record error", 1'b1, 1, ECC_MEM_MC, first);
    if (reinit_requests() != 1)
      fail($sformatf("late record error: %0d reinitialization requests", reinit_requests()));
    // The cell sent had one output and is free again
    expected = held_total - 1;
    pulse_reinit();
    model_forget_all();
    wait_cycles(4);
    if (flush_seen != expected)
      fail($sformatf("late record error: reinitialization counted %0d cells, expected %0d",
                     flush_seen, expected));
    $display("tb_voq: multicast record broken at its admission, %0d cells lost", flush_seen);
    check_empty("late record error");
    ecc_seen.delete();
    ecc_allowed = 1'b0;
    deq_budget = -1;
    drain_cells = 1'b0;
    adm_enable = 1'b1;
    step_traffic_after("late record error");
  endtask

  // Single-bit errors in the record and the packet link of one multicast
  // packet, both read at its admission, count 2
  task automatic step_mc_two_errors();
    int cls;
    int first;
    reset_all();
    csr_grp_live[15:0] = '1;
    adm_enable = 1'b0;
    cls = (NUM_CLASSES > 1) ? 1 : 0;
    send_packet(0, (PORT_ID + 1) % RADIX, 0, CELL_BYTES);
    send_packet(1, 9, cls, min_int(MAX_PKT_CELLS, 2) * CELL_BYTES);
    send_packet(1, 10, cls, CELL_BYTES);
    wait_cycles(8);
    check_outcomes("record and link errors");
    first = alloc_log[1];
    u_voq.u_mc.rec_mem[first][2] = ~u_voq.u_mc.rec_mem[first][2];
    u_voq.u_mc.next_mem[first][0] = ~u_voq.u_mc.next_mem[first][0];
    ecc_allowed = 1'b1;
    adm_enable = 1'b1;
    drain();
    check_ecc("record and link errors", 1'b0, 2, ECC_MEM_MC, first);
    if (reinit_requests() != 0) fail("record and link errors: reinitialization requested");
    check_empty("record and link errors");
  endtask

  // ------------------------------------------------------------------
  // Free-list port collisions
  // ------------------------------------------------------------------

  // Cycles in which a cell freed by its last read waits for the free list
  // while an aborted packet returns its chain
  int clash_seen;

  always @(posedge clk) begin
    if (rst_n && u_voq.u_links.free_pend_q && u_voq.u_links.abort_return) clash_seen++;
  end

  // A packet of one cell whose last beat has a bad TKEEP, so the input
  // aborts it after its cell was allocated
  task automatic send_aborted();
    outcome_expected.push_back(DROP_KEEP);
    for (int b = 0; b < 2; b++) begin
      s_tvalid = 1'b1;
      s_tdata = random_beat();
      s_tlast = (b == 1);
      s_tdest = 9'((PORT_ID + 2) % RADIX);
      s_tuser = 3'(0);
      s_tkeep = (b == 1) ? BEAT_BYTES'(0) : '1;
      do @(posedge clk); while (!s_tready);
      @(negedge clk);
      s_tvalid = 1'b0;
    end
  endtask

  // Cells in the buffer against the model's count, with the dequeue stopped
  task automatic check_held(input string step);
    int used;
    used = int'(u_voq.u_links.never_used_q) - int'(u_voq.u_links.fl_count_q) - offered_cells();
    if (used != held_total)
      fail($sformatf("%s: %0d cells in use, the model holds %0d", step, used, held_total));
    check_class_cells(step);
  endtask

  // Aborts at every phase of the cell time while one cell is read per cell
  // time. At one phase the abort's chain takes the free-list port in the
  // cycle after a read has freed its cell, and that cell must wait a cycle
  // and still reach the list.
  task automatic step_abort_clash();
    int dest;
    int cells;
    int waited;
    string step;
    step = "abort beside a freed cell";
    reset_all();
    dest = (PORT_ID + 1) % RADIX;
    cells = min_int(ING_CELLS - 4, 2 * CELL_BEATS + 8);
    for (int i = 0; i < cells; i++) send_packet(0, dest, i % NUM_CLASSES, CELL_BYTES);
    wait_cycles(8);
    check_outcomes(step);
    clash_seen = 0;
    deq_enable = 1'b1;
    for (int offset = 0; offset < CELL_BEATS; offset++) begin
      // Keep cells queued so that every cell time has a read. The input
      // takes one cell per cell time, no faster than the reads, so the
      // dequeue stops while we refill.
      if (model_unsent(-1) < 4) begin
        deq_enable = 1'b0;
        while (model_unsent(-1) < 8 && held_total + 2 <= ING_CELLS)
          send_packet(0, dest, offset % NUM_CLASSES, CELL_BYTES);
        deq_enable = 1'b1;
      end
      waited = 0;
      do begin
        @(posedge clk);
        waited++;
      end while (u_voq.free_start !== 1'b1 && waited < 8 * CELL_BEATS);
      if (u_voq.free_start !== 1'b1) fail($sformatf("%s: no cell read", step));
      @(negedge clk);
      wait_cycles(offset);
      send_aborted();
    end
    wait_cycles(8);
    if (clash_seen == 0) fail($sformatf("%s: no abort met a freed cell", step));
    $display("tb_voq: %s reached in %0d cycles", step, clash_seen);
    check_outcomes(step);
    deq_enable = 1'b0;
    wait_drain();
    check_held(step);
    drain();
    check_empty(step);
  endtask

  // ------------------------------------------------------------------
  // Corrected errors logged alone, and chains freed by a flush
  // ------------------------------------------------------------------

  // Single-bit error in one word of a link or header memory with no other
  // error in its cycle: counted once and logged as that memory, and the
  // cells leave as sent
  task automatic step_link_single(input bad_mem_t which);
    int dest;
    int bytes;
    int packets;
    int bad_cell;
    string step;
    step = $sformatf("corrected %s", which.name());
    reset_all();
    dest = (PORT_ID + 1) % RADIX;
    packets = (which == MEM_PKT_NEXT) ? 4 : 1;
    bytes = (which == MEM_PKT_NEXT || MAX_PKT_CELLS < 2) ? CELL_BYTES : 2 * CELL_BYTES;
    for (int i = 0; i < packets; i++) send_packet(0, dest, 0, bytes);
    wait_cycles(8);
    check_outcomes(step);
    bad_cell = (which == MEM_PKT_NEXT) ? alloc_log[2] : alloc_log[0];
    case (which)
      MEM_LINK: u_voq.u_links.link_mem[bad_cell][1] = ~u_voq.u_links.link_mem[bad_cell][1];
      MEM_HDR: u_voq.u_read.u_hdr_ram.u_inject.inject(bad_cell, 2, 0, 1'b0);
      MEM_PKT_LEN: u_voq.u_queue.pkt_len_mem[bad_cell][1] = ~u_voq.u_queue.pkt_len_mem[bad_cell][1];
      default:
      u_voq.u_queue.pkt_next_mem[bad_cell][0] = ~u_voq.u_queue.pkt_next_mem[bad_cell][0];
    endcase
    ecc_allowed = 1'b1;
    drain();
    check_ecc(step, 1'b0, 1,
              (which == MEM_LINK) ? ECC_MEM_LINK : (which == MEM_HDR) ? ECC_MEM_HDR : ECC_MEM_PKT,
              bad_cell);
    if (reinit_requests() != 0) fail($sformatf("%s: reinitialization requested", step));
    check_empty(step);
    ecc_seen.delete();
    ecc_allowed = 1'b0;
  endtask

  // Single-bit error in the link of the free-list head, found when the cell
  // is offered. The list goes on from the corrected link.
  task automatic step_free_single();
    int head;
    int offer0;
    int offer1;
    string step;
    step = "corrected free list";
    reset_all();
    deq_enable = 1'b1;
    for (int i = 0; i < 4; i++) send_packet(0, (PORT_ID + 1) % RADIX, 0, CELL_BYTES);
    drain();
    check_outcomes(step);
    head = int'(u_voq.u_links.fl_head_q);
    offer0 = int'(u_voq.u_links.offer0_cell_q);
    offer1 = int'(u_voq.u_links.offer1_cell_q);
    u_voq.u_links.link_mem[head][2] = ~u_voq.u_links.link_mem[head][2];
    ecc_allowed = 1'b1;
    alloc_log.delete();
    send_packet(0, (PORT_ID + 1) % RADIX, 0, CELL_BYTES);
    send_packet(0, (PORT_ID + 2) % RADIX, 0, CELL_BYTES);
    drain();
    check_outcomes(step);
    check_ecc(step, 1'b0, 1, ECC_MEM_LINK, head);
    if (reinit_requests() != 0) fail($sformatf("%s: reinitialization requested", step));
    if (alloc_log.size() != 2 || alloc_log[0] != offer0 || alloc_log[1] != offer1)
      fail($sformatf("%s: allocations %p, expected %0d then %0d", step, alloc_log, offer0, offer1));
    if (int'(u_voq.u_links.offer0_cell_q) != head || int'(u_voq.u_links.offer1_cell_q) == head)
      fail($sformatf("%s: cells %0d and %0d offered, expected %0d then another cell", step,
                     u_voq.u_links.offer0_cell_q, u_voq.u_links.offer1_cell_q, head));
    check_empty(step);
    ecc_seen.delete();
    ecc_allowed = 1'b0;
  endtask

  // Lane 1 holds a second chain to free while its first waits
  bit job_second_seen;

  always @(posedge clk) begin
    if (rst_n && u_voq.u_mc.job_second_q != '0) job_second_seen = 1'b1;
  end

  // A flush takes the only output of the active packet of each lane and of
  // the packet admitted behind it in lane 1. The tiles report one less for
  // the current cell, the fanout and the next packet. Every packet goes back
  // whole as a retirement, lane 1 ending two in a row while lane 0 takes the
  // retirement port, and no cell is counted as flushed.
  task automatic step_mc_flush_dead();
    int port;
    string step;
    step = "multicast flush of every output";
    reset_all();
    csr_grp_live[15:0] = '1;
    adm_fanout = 1;
    port = (PORT_ID + 1) % RADIX;
    send_packet(1, 3, 0, min_int(MAX_PKT_CELLS, 2) * CELL_BYTES);
    send_packet(1, 4, 1, min_int(MAX_PKT_CELLS, 3) * CELL_BYTES);
    send_packet(1, 5, 1, min_int(MAX_PKT_CELLS, 2) * CELL_BYTES);
    wait_cycles(16);
    check_outcomes(step);
    if (lane_pkts[0].size() != 1 || lane_pkts[1].size() != 2)
      fail($sformatf("%s: lanes hold %0d and %0d packets, expected 1 and 2", step,
                     lane_pkts[0].size(), lane_pkts[1].size()));
    adm_enable = 1'b0;
    job_second_seen = 1'b0;
    xpt_row_flush_adj = 6'b111_110;
    pulse_flush(port);
    xpt_row_flush_adj = '0;
    wait_cycles(2 * CELL_BEATS + 32);
    if (retire_seen != 3) fail($sformatf("%s: %0d retirements, expected 3", step, retire_seen));
    if (!job_second_seen) fail($sformatf("%s: lane 1 never held two chains", step));
    if (u_voq.u_mc.act_valid_q != '0) fail($sformatf("%s: a lane is still active", step));
    if (flush_seen != 0) fail($sformatf("%s: %0d cells counted as flushed", step, flush_seen));
    model_forget_all();
    check_empty(step);
    adm_enable = 1'b1;
    adm_fanout = -1;
  endtask

  // A flush takes the one output still to read the current cell of a
  // 3-cell packet in lane 1, which has two outputs. The cell is freed alone
  // and the lane goes on to the next cell through the link it kept, with
  // one output left for the rest of the packet.
  task automatic step_mc_flush_cell();
    int id;
    int port;
    int lane;
    string step;
    step = "multicast flush of one output";
    reset_all();
    csr_grp_live[15:0] = '1;
    adm_fanout = 2;
    lane = 1;
    port = (PORT_ID + 1) % RADIX;
    send_packet(1, 6, 1, min_int(MAX_PKT_CELLS, 3) * CELL_BYTES);
    wait_cycles(16);
    check_outcomes(step);
    if (lane_pkts[lane].size() != 1) fail($sformatf("%s: packet not admitted", step));
    id = lane_pkts[lane][0].id;
    adm_enable = 1'b0;

    // One output reads the first cell, and the other is flushed
    lane_one_out = 1'b1;
    deq_budget = 1;
    deq_enable = 1'b1;
    wait_drain();
    deq_enable = 1'b0;
    if (lane_left[lane] != 1 || lane_cell[lane] != 0)
      fail($sformatf("%s: lane at cell %0d with %0d reads left", step, lane_cell[lane],
                     lane_left[lane]));
    retire_seen = 0;
    xpt_row_flush_adj = 6'b110_000;
    pulse_flush(port);
    xpt_row_flush_adj = '0;
    wait_cycles(2 * CELL_BEATS + 32);
    if (retire_seen != 0) fail($sformatf("%s: %0d retirements, expected none", step, retire_seen));
    if (u_voq.u_mc.act_valid_q[lane] !== 1'b1 || u_voq.u_mc.act_first_q[lane] !== 1'b0)
      fail($sformatf("%s: lane left its packet", step));

    // The model follows: the cell is done, and one output is left
    lane_pkts[lane][0].fanout = 1;
    lane_cell[lane] = 1;
    lane_left[lane] = 1;
    if (pkts[id].cells == 1) void'(lane_pkts[lane].pop_front());
    deq_budget = -1;
    adm_enable = 1'b1;
    adm_fanout = -1;
    drain();
    check_empty(step);
  endtask

  // Double-bit error in the packet link of a multicast packet, found at its
  // admission: reported as memory 4 at the packet's first cell
  task automatic step_mc_link_error();
    int first;
    int expected;
    string step;
    step = "multicast packet link error";
    reset_all();
    csr_grp_live[15:0] = '1;
    adm_enable = 1'b0;
    adm_fanout = 1;
    send_packet(1, 5, 0, min_int(MAX_PKT_CELLS, 2) * CELL_BYTES);
    send_packet(1, 6, 0, CELL_BYTES);
    wait_cycles(8);
    check_outcomes(step);
    first = alloc_log[0];
    u_voq.u_mc.next_mem[first][0] = ~u_voq.u_mc.next_mem[first][0];
    u_voq.u_mc.next_mem[first][2] = ~u_voq.u_mc.next_mem[first][2];
    ecc_allowed = 1'b1;
    adm_enable = 1'b1;
    wait_cycles(16);
    check_ecc(step, 1'b1, 1, ECC_MEM_MC, first);
    if (reinit_requests() != 1)
      fail($sformatf("%s: %0d reinitialization requests", step, reinit_requests()));
    stop_admissions();
    expected = held_total;
    pulse_reinit();
    model_forget_all();
    wait_cycles(4);
    if (flush_seen != expected)
      fail($sformatf("%s: reinitialization counted %0d cells, expected %0d", step, flush_seen,
                     expected));
    check_empty(step);
    ecc_seen.delete();
    ecc_allowed = 1'b0;
    adm_enable = 1'b1;
    adm_fanout = -1;
    step_traffic_after(step);
  endtask

  // Most words with an error found in one cycle, of each kind
  int corr_most;
  int uncorr_most;

  always @(posedge clk) begin
    if (rst_n && int'(u_voq.u_ecc.corr_sum) > corr_most) corr_most = int'(u_voq.u_ecc.corr_sum);
    if (rst_n && int'(u_voq.u_ecc.uncorr_sum) > uncorr_most)
      uncorr_most = int'(u_voq.u_ecc.uncorr_sum);
  end

  // Eight words with an error in one cycle: word 0 of a cell with its
  // header and link, the free-list head, the length and link of the packet
  // behind a released slot, and the record and link of a multicast packet
  // admitted in the cycle before. The count holds at 7 and the data word is
  // logged. The pick moves to phase 2 so that the slot is released in the
  // cycle the header is checked (phase 4), which is where an accept of the
  // second iteration puts it.
  task automatic step_eight_errors(input bit uncorr);
    int dest;
    int first_id;
    int read_cell;
    int behind_cell;
    int head;
    int mc_first;
    int mc_id;
    int expected;
    int waited;
    int bit_b;
    string step;
    step = $sformatf("eight %s errors in one cycle", uncorr ? "uncorrectable" : "corrected");
    bit_b = uncorr ? 1 : 0;
    reset_all();
    csr_grp_live[15:0] = '1;
    adm_enable = 1'b0;
    dest = (PORT_ID + 1) % RADIX;

    // Cells on the free list, then six packets in one VOQ (two lengths in
    // the tile and four behind them) and two multicast packets in class 0
    for (int i = 0; i < 12; i++) send_packet(0, (PORT_ID + 2) % RADIX, 0, CELL_BYTES);
    drain();
    deq_enable = 1'b0;
    alloc_log.delete();
    first_id = next_id;
    for (int i = 0; i < 6; i++) send_packet(0, dest, 0, CELL_BYTES);
    send_packet(1, 5, 0, CELL_BYTES);
    send_packet(1, 6, 0, CELL_BYTES);
    wait_cycles(8);
    check_outcomes(step);
    read_cell = alloc_log[0];
    behind_cell = alloc_log[3];
    mc_first = alloc_log[6];
    head = int'(u_voq.u_links.fl_head_q);
    if (int'(u_voq.u_links.fl_count_q) < 2) fail($sformatf("%s: free list too short", step));

    // The first cell read: data word 0, header and link
    u_voq.u_read.u_data_ram.u_inject.inject(read_cell * CELL_WORDS, 3, 9, uncorr);
    wait_cycles(1);
    u_voq.u_read.u_hdr_ram.u_inject.inject(read_cell, 2, 5, uncorr);
    u_voq.u_links.link_mem[read_cell][0] = ~u_voq.u_links.link_mem[read_cell][0];
    u_voq.u_links.link_mem[read_cell][bit_b+1] = ~u_voq.u_links.link_mem[read_cell][bit_b+1];
    if (!uncorr) u_voq.u_links.link_mem[read_cell][1] = ~u_voq.u_links.link_mem[read_cell][1];
    // The next free cell
    u_voq.u_links.link_mem[head][0] = ~u_voq.u_links.link_mem[head][0];
    if (uncorr) u_voq.u_links.link_mem[head][2] = ~u_voq.u_links.link_mem[head][2];
    // The packet that refills the slot of the second pick
    u_voq.u_queue.pkt_len_mem[behind_cell][0] = ~u_voq.u_queue.pkt_len_mem[behind_cell][0];
    u_voq.u_queue.pkt_next_mem[behind_cell][0] = ~u_voq.u_queue.pkt_next_mem[behind_cell][0];
    if (uncorr) begin
      u_voq.u_queue.pkt_len_mem[behind_cell][1] = ~u_voq.u_queue.pkt_len_mem[behind_cell][1];
      u_voq.u_queue.pkt_next_mem[behind_cell][1] = ~u_voq.u_queue.pkt_next_mem[behind_cell][1];
    end
    // The admitted packet's link to the one behind it, and for a single
    // error its record
    u_voq.u_mc.next_mem[mc_first][0] = ~u_voq.u_mc.next_mem[mc_first][0];
    if (uncorr) u_voq.u_mc.next_mem[mc_first][1] = ~u_voq.u_mc.next_mem[mc_first][1];
    else u_voq.u_mc.rec_mem[mc_first][1] = ~u_voq.u_mc.rec_mem[mc_first][1];
    ecc_allowed = 1'b1;
    xb_check = !uncorr;
    corr_most = 0;
    uncorr_most = 0;

    // The header of the first cell is checked in phase 4 of the cell time
    // after its pick, the second pick releases its slot in that cycle, and
    // the admission and the allocation come in phase 3 before it
    pick_phase = 2;
    deq_budget = 2;
    deq_enable = 1'b1;
    waited = 0;
    while (!(u_voq.dq_valid_q === 1'b1 && int'(u_voq.dq_cell_q) == read_cell &&
             u_voq.phase_q == 2) && waited < 64) begin
      @(negedge clk);
      waited++;
    end
    // An allocation reaches the buffer two cycles after its beat is taken,
    // so the packet starts a cycle ahead of the read
    fork
      send_packet(0, (PORT_ID + 2) % RADIX, 0, CELL_BYTES);
      begin
        @(negedge clk);
        if (u_voq.rd_start !== 1'b1) fail($sformatf("%s: first cell never read", step));
        // An uncorrectable record breaks as the admission arrives, after the
        // sequencer took the request
        if (uncorr) begin
          u_voq.u_mc.rec_mem[mc_first][0] = ~u_voq.u_mc.rec_mem[mc_first][0];
          u_voq.u_mc.rec_mem[mc_first][1] = ~u_voq.u_mc.rec_mem[mc_first][1];
        end
        mc_id = mc_waiting[0].pop_front();
        admit_lane0_now(mc_id);
      end
    join
    wait_drain();
    pick_phase = PHASE_W'(CELL_BEATS - 1);
    if (uncorr) begin
      deq_enable = 1'b0;
    end else begin
      // The broken length is read again, and corrected again, when its
      // packet is dequeued
      deq_budget = -1;
      adm_enable = 1'b1;
      drain();
    end

    // The first report holds all eight, and nothing else is reported with it
    if ((uncorr ? uncorr_most : corr_most) != 8)
      fail($sformatf("%s: at most %0d found in one cycle", step, uncorr ? uncorr_most : corr_most));
    if (ecc_seen.size() == 0) begin
      fail($sformatf("%s: nothing reported", step));
    end else begin
      ecc_event_t first;
      first = ecc_seen[0];
      if ((uncorr ? first.uncorr_cnt : first.corr_cnt) != 7 ||
          (uncorr ? first.uncorr_mem : first.corr_mem) != ECC_MEM_DATA ||
          (uncorr ? first.uncorr_addr : first.corr_addr) != read_cell * CELL_WORDS)
        fail($sformatf("%s: count %0d memory %0d address %0d, expected 7, %0d, %0d", step,
                       uncorr ? first.uncorr_cnt : first.corr_cnt,
                       uncorr ? first.uncorr_mem : first.corr_mem,
                       uncorr ? first.uncorr_addr : first.corr_addr, ECC_MEM_DATA,
                       read_cell * CELL_WORDS));
      if ((uncorr ? first.corr_cnt : first.uncorr_cnt) != 0)
        fail($sformatf("%s: error of the other kind reported", step));
      if (!uncorr && (ecc_seen.size() != 2 || ecc_seen[1].corr_cnt != 1 ||
                      ecc_seen[1].corr_mem != ECC_MEM_PKT || ecc_seen[1].corr_addr != behind_cell ||
                      ecc_seen[1].uncorr_cnt != 0))
        fail($sformatf("%s: %0d cycles with errors, expected the eight and a length at %0d", step,
                       ecc_seen.size(), behind_cell));
    end
    if (reinit_requests() != (uncorr ? 1 : 0))
      fail($sformatf("%s: %0d reinitialization requests", step, reinit_requests()));

    if (uncorr) begin
      // Every cell not sent is counted once
      expected = model_unsent(-1) + model_mc_cells();
      pulse_reinit();
      model_forget_all();
      wait_cycles(4);
      if (flush_seen != expected)
        fail($sformatf("%s: reinitialization counted %0d cells, expected %0d", step, flush_seen,
                       expected));
      check_empty(step);
      xb_check = 1'b1;
    end
    ecc_seen.delete();
    ecc_allowed = 1'b0;
    deq_budget = -1;
    adm_enable = 1'b1;
    step_traffic_after(step);
  endtask

  // ------------------------------------------------------------------
  // Main
  // ------------------------------------------------------------------

  initial begin
    int seed;
    int packets;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    if (!$value$plusargs("packets=%d", packets)) packets = 400;
    errors = 0;
    cycle = 0;
    next_id = 0;
    s_tvalid = 1'b0;
    seq_deq_mc = 1'b0;
    seq_deq_out = '0;
    seq_deq_class = '0;
    seq_deq_cnt = '0;
    xpt_row_acc_len = '0;
    seq_adm_in = '0;
    seq_adm_lane = 1'b0;
    seq_adm_cnt = '0;
    seq_adm_retire = 1'b0;
    seq_adm_len = '0;
    seq_reinit = 1'b0;
    seq_flush_valid = 1'b0;
    seq_flush_port = '0;
    xb_check = 1'b1;
    deq_skip_port = -1;
    deq_budget = -1;

    step_drops();
    step_disable_edge();
    step_buffer();
    step_thresh();
    step_random(packets, (RADIX < 4) ? RADIX : 4);
    step_random(packets / 2, RADIX);
    step_mc(packets / 2);
    step_flush(packets / 4);
    step_reinit();
    step_link_error(MEM_LINK);
    step_link_error(MEM_HDR);
    step_link_error(MEM_PKT_LEN);
    step_link_error(MEM_PKT_NEXT);
    if (MAX_PKT_CELLS >= 3) begin
      step_link_drain(2);
      step_link_drain(4);
    end
    step_free_error();
    step_two_broken_headers();
    for (int index = 0; index < 3; index++) begin
      for (int mc = 0; mc < 2; mc++) begin
        step_broken_header(mc[0], FLIP_FIRST, index);
        step_broken_header(mc[0], FLIP_LAST, index);
        step_broken_header(mc[0], FLIP_CLASS, index);
        step_broken_header(mc[0], FLIP_BYTES, index);
      end
    end
    step_two_errors();
    step_reinit_mc();
    step_reinit_retire();
    step_mc_record_error(0);
    step_mc_record_late();
    step_mc_two_errors();
    step_abort_clash();
    step_link_single(MEM_LINK);
    step_link_single(MEM_HDR);
    step_link_single(MEM_PKT_LEN);
    step_link_single(MEM_PKT_NEXT);
    step_free_single();
    if (NUM_CLASSES > 1) begin
      step_mc_record_error(1);
      step_mc_flush_dead();
    end
    step_mc_link_error();
    if (NUM_CLASSES > 1) step_mc_flush_cell();
    step_eight_errors(1'b0);
    step_eight_errors(1'b1);

    $display("tb_voq: %0d cells dequeued, %0d errors", cells_sent, errors);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

  initial begin
    #(10 * WATCHDOG_CYCLES);
    $error("watchdog: %0d cycles", WATCHDOG_CYCLES);
    $display("TEST FAILED");
    $finish;
  end

endmodule
