// Packet scoreboard of the reference model. It watches every ingress and
// egress stream, decides from doc/interface.rst which packets must be
// accepted or dropped and why, and checks that every accepted packet leaves
// once per destination, unchanged and in order. It follows the presented
// matching to know which cells have crossed, so that a flush or an input
// reinitialization tells exactly which packets are lost and how many cells.
module sxb_ref_scoreboard #(
    parameter RADIX = 64,
    parameter DATA_W = 128,
    parameter CELL_BEATS = 8,
    parameter NUM_CLASSES = 4,
    parameter ITERATIONS = 4,
    parameter ING_CELLS = 128,
    parameter EGR_CELLS = 256,
    parameter MAX_PKT_BYTES = 9216
) (
    input wire clk,
    input wire rst_n,

    input wire [RADIX-1:0] s_tvalid,
    input wire [RADIX-1:0] s_tready,
    input wire [RADIX*DATA_W-1:0] s_tdata,
    input wire [RADIX*DATA_W/8-1:0] s_tkeep,
    input wire [RADIX-1:0] s_tlast,
    input wire [RADIX*9-1:0] s_tdest,
    input wire [RADIX*3-1:0] s_tuser,

    input wire [RADIX-1:0] m_tvalid,
    input wire [RADIX-1:0] m_tready,
    input wire [RADIX*DATA_W-1:0] m_tdata,
    input wire [RADIX*DATA_W/8-1:0] m_tkeep,
    input wire [RADIX-1:0] m_tlast,
    input wire [RADIX*8-1:0] m_tdest,
    input wire [RADIX*4-1:0] m_tuser,

    // Ingress outcome, probed inside the top
    input wire [  RADIX-1:0] ing_rx_pkt,
    input wire [  RADIX-1:0] ing_drop,
    input wire [RADIX*4-1:0] ing_drop_rsn,

    // Scheduler boundary, probed inside the top
    input wire [$clog2(CELL_BEATS)-1:0] seq_phase,
    input wire [RADIX-1:0] csr_port_en,
    input wire [RADIX-1:0] seq_deq_valid,
    input wire [RADIX-1:0] seq_deq_mc,
    input wire [RADIX*3-1:0] seq_deq_class,
    input wire [RADIX*$clog2(RADIX)-1:0] seq_deq_out,
    input wire [RADIX-1:0] seq_xb_valid,
    input wire [RADIX*$clog2(RADIX)-1:0] seq_xb_src,
    input wire [RADIX-1:0] voq_reinit_req,
    input wire [RADIX-1:0] seq_reinit,
    input wire seq_flush_valid,
    input wire [$clog2(RADIX)-1:0] seq_flush_port,

    // Multicast admission broadcast
    input wire seq_adm_valid,
    input wire [$clog2(RADIX)-1:0] seq_adm_in,
    input wire [2:0] seq_adm_class,
    input wire [RADIX-1:0] seq_adm_fanout,
    input wire seq_adm_retire
);

  localparam BEAT_BYTES = DATA_W / 8;
  localparam LANES = DATA_W / 64;
  localparam CELL_BYTES = CELL_BEATS * BEAT_BYTES;
  localparam MAX_PKT_CELLS = (MAX_PKT_BYTES + CELL_BYTES - 1) / CELL_BYTES;
  localparam PORT_W = $clog2(RADIX);
  localparam NUM_KEYS = RADIX * RADIX * NUM_CLASSES * 2;
  localparam NUM_REASONS = 10;
  localparam NUM_COUNTERS = 16;
  localparam MAX_PRINT = 20;

  // Cycles a dropped or flushed packet may still hold its cells
  localparam FLUSH_GRACE = 4 * CELL_BEATS + 16;

  // Cycles from the presented dequeue until the cell is surely back on the
  // free list. Beat b leaves in phase DEQ_LAT + b, so the read ends in the
  // cell time after the one the command is presented in.
  localparam FREE_LATE = 2 * CELL_BEATS + 8;

  // Cycles from a drop decision until the packet's chain is surely back
  localparam ABORT_LATE = 4;

  // Cycles from the first beat of a cell until the cell is surely allocated
  localparam ALLOC_LATE = 3;

  // Cycles around an enable change in which the ingress may still act on
  // the old enable
  localparam ENABLE_SKEW = 2;

  // Cycles between the enables an admission masks with and its broadcast
  localparam ADM_SKEW = 4;

  // A cell presented this many cycles or fewer before a reinitialization
  // request may still be leaving the input when the error is found, so it may
  // carry ERR. The last beat leaves CELL_BEATS + 3 cycles after the cell is
  // presented, and the request follows the error by up to two cycles.
  localparam ERR_EARLY = CELL_BEATS + 5;

  // Cycles after a reinitialization request in which an admission sampled
  // before it may still be presented
  localparam ADM_LATE = ADM_SKEW;

  // Cycles the group vector may take to follow an apply
  localparam REBUILD_CYCLES = 256 * CELL_BEATS + 257 + 16;

  // Drop codes, as the counter index
  localparam RSN_NONE = 0;
  localparam RSN_RUNT = 2;
  localparam RSN_GIANT = 3;
  localparam RSN_KEEP = 4;
  localparam RSN_DEST = 5;
  localparam RSN_CLASS = 6;
  localparam RSN_THRESH = 7;
  localparam RSN_NOBUF = 8;
  localparam RSN_DISABLED = 9;

  // Packet states
  localparam ST_RECEIVING = 0;
  localparam ST_OPEN = 1;
  localparam ST_ACCEPTED = 2;
  localparam ST_DROPPED = 3;

  // Configuration as the model sees it
  logic [RADIX-1:0] port_en;
  logic [RADIX-1:0] port_en_prev;
  logic [RADIX-1:0] group_members[256];
  logic [RADIX-1:0] group_before[256];
  logic [RADIX-1:0] port_en_recent[ADM_SKEW];
  int thresh[8];
  longint rebuild_until;
  logic [RADIX-1:0] rebuild_ports;

  // Packet records, by packet number
  int pk_src[int];
  int pk_bytes[int];
  int pk_class[int];
  int pk_mc[int];
  int pk_dest[int];
  logic [63:0] pk_sig[int];
  longint pk_first[int];
  longint pk_last[int];
  int pk_cells[int];
  int pk_det[int];
  bit pk_unsure[int];
  bit pk_dest_unsure[int];
  bit pk_en_unsure[int];
  longint pk_off_at[int];
  bit pk_counted[int];
  int pk_state[int];
  int pk_copies[int];
  int pk_hi[int];
  int pk_lo[int];
  longint pk_cell_at[int];
  bit pk_lost[int];
  // A header word of the packet is uncorrectable
  bit pk_hdr_err[int];
  // Data of a unicast packet broken on purpose, dropped at its output
  bit pk_err_drop[int];
  logic [RADIX-1:0] pk_fanout[int];
  bit pk_admitted[int];
  int next_packet;

  // Per input: packet being received, packets waiting for their outcome in
  // arrival order, and ended packets not yet resolved
  int rx_packet[RADIX];
  int rx_beat[RADIX];
  bit reinit_pending[RADIX];
  longint en_change_at[RADIX];
  int report_q[RADIX][$];
  int open_list[RADIX][$];

  // Multicast packets per input and class waiting for admission
  int adm_wait[RADIX][8][$];

  // Expected deliveries per (source, output, class, cast), and the cells
  // that crossed the fabric for them and are not yet used by a delivery
  int expect_q[NUM_KEYS][$];
  int crossed[NUM_KEYS];
  int gone_q[NUM_KEYS][$];

  // Drain before a reinitialization. Every cell an input sends from its
  // request on carries ERR, so a copy that gets such a cell is never
  // delivered. The last two presentations of each flow are kept to find the
  // copies whose cells were leaving when the error was found.
  localparam TAINT_MAYBE = 1;
  localparam TAINT_SURE = 2;
  longint reinit_req_at[RADIX];
  longint cross_at[NUM_KEYS][$];
  int cross_pk[NUM_KEYS][$];
  int taint[longint];
  bit optional_copy[longint];
  int err_drops_extra[RADIX];
  int drain_err_drops;
  int drain_err_maybe;
  int drain_maybe_delivered;
  int drain_sure_copies;

  // Per output: packet being sent
  bit tx_busy[RADIX];
  int tx_src[RADIX];
  int tx_class[RADIX];
  int tx_mc[RADIX];
  int tx_bytes[RADIX];
  int tx_beats[RADIX];
  logic [63:0] tx_sig[RADIX];
  longint tx_first[RADIX];

  // Buffer occupancy per input and per input and class: occ is an upper
  // bound, occ_low a lower bound
  int occ[RADIX];
  int occ_class[RADIX][8];
  int occ_low[RADIX];
  int occ_low_class[RADIX][8];
  longint release_time[$];
  int release_port[$];
  int release_class[$];
  int release_cells[$];

  // Counts the statistics registers must match
  int rx_pkts[RADIX];
  int tx_pkts[RADIX];
  int tx_cells[RADIX];
  int drop_cnt[RADIX][NUM_REASONS];
  int flush_cells[RADIX];
  int flush_slack[RADIX];
  int column_flush_cells[RADIX];
  int mc_retired[RADIX];
  int discard_min[RADIX];
  int discard_max[RADIX];
  int err_drops[RADIX];
  int hdr_err_drops[RADIX];
  int ecc_min[RADIX][2];
  int ecc_max[RADIX][2];
  int unsure_drops;
  int report_decided;
  int proven_cells;
  int flushes;
  int reinits;
  int packets_lost;

  // Latency of the last delivered packet, first ingress beat to first egress beat
  longint last_latency;
  longint max_latency;

  longint cycle;
  int errors;
  int delivered;
  int accepted;

  function automatic int key_of(input int src, input int out, input int cls, input int mc);
    return ((src * RADIX + out) * NUM_CLASSES + cls) * 2 + mc;
  endfunction

  function automatic int key_src(input int key);
    return key / 2 / NUM_CLASSES / RADIX;
  endfunction

  function automatic int key_out(input int key);
    return (key / 2 / NUM_CLASSES) % RADIX;
  endfunction

  function automatic logic [63:0] sig_step(input logic [63:0] sig, input logic [63:0] word);
    return (sig ^ word) * 64'h0000_0100_0000_01b3;
  endfunction

  function automatic bit keep_is_run(input logic [DATA_W/8-1:0] keep);
    logic [DATA_W/8-1:0] plus;
    plus = keep + 1'b1;
    return keep != '0 && (keep & plus) == '0;
  endfunction

  function automatic int keep_count(input logic [DATA_W/8-1:0] keep);
    int n = 0;
    for (int b = 0; b < BEAT_BYTES; b++) n += keep[b];
    return n;
  endfunction

  function automatic logic [DATA_W-1:0] keep_mask(input logic [DATA_W/8-1:0] keep);
    logic [DATA_W-1:0] m;
    for (int b = 0; b < BEAT_BYTES; b++) m[b*8+:8] = {8{keep[b]}};
    return m;
  endfunction

  function automatic logic [63:0] beat_sig(input logic [63:0] sig, input logic [DATA_W-1:0] data,
                                           input logic [DATA_W/8-1:0] keep);
    logic [DATA_W-1:0] masked;
    masked = data & keep_mask(keep);
    for (int lane = 0; lane < LANES; lane++) sig = sig_step(sig, masked[lane*64+:64]);
    return sig;
  endfunction

  task automatic fail(input string text);
    errors++;
    if (errors <= MAX_PRINT) $display("ERROR: scoreboard: cycle %0d: %s", cycle, text);
  endtask

  function automatic logic [RADIX-1:0] dest_set(input int n);
    logic [RADIX-1:0] set;
    set = '0;
    if (pk_mc[n]) set = group_members[pk_dest[n]] & port_en;
    else if (pk_dest[n] < RADIX) set[pk_dest[n]] = port_en[pk_dest[n]];
    return set;
  endfunction

  // A multicast packet whose group touches a port whose enable changed
  // recently may be judged on the old group vector
  function automatic bit group_in_flux(input int n);
    return pk_mc[n] && cycle < rebuild_until && (group_members[pk_dest[n]] & rebuild_ports) != '0;
  endfunction

  function automatic int thresh_of(input int cls);
    return thresh[cls] > ING_CELLS ? ING_CELLS : thresh[cls];
  endfunction

  // Configuration from the testbench

  // The model follows the active enables itself; the testbench call only
  // confirms that its apply landed
  task automatic set_port_en(input logic [RADIX-1:0] enables);
    if (port_en !== enables) begin
      fail($sformatf("active port enables are %h after the apply, expected %h", port_en, enables));
    end
  endtask

  task automatic set_group(input int group, input logic [RADIX-1:0] members);
    group_before[group]  = group_members[group];
    group_members[group] = members;
  endtask

  task automatic set_thresh(input int cls, input int cells);
    thresh[cls] = cells;
  endtask

  // Memory error counts a test expects at one input, as a range because the
  // number of reads of a damaged word is the design's choice
  task automatic expect_ecc(input int port, input bit uncorrectable, input int low, input int high);
    ecc_min[port][uncorrectable] = low;
    ecc_max[port][uncorrectable] = high;
  endtask

  task automatic reset_model();
    pk_src.delete();
    pk_bytes.delete();
    pk_class.delete();
    pk_mc.delete();
    pk_dest.delete();
    pk_sig.delete();
    pk_first.delete();
    pk_last.delete();
    pk_cells.delete();
    pk_det.delete();
    pk_unsure.delete();
    pk_dest_unsure.delete();
    pk_en_unsure.delete();
    pk_off_at.delete();
    pk_counted.delete();
    pk_state.delete();
    pk_copies.delete();
    pk_hi.delete();
    pk_lo.delete();
    pk_cell_at.delete();
    pk_lost.delete();
    pk_hdr_err.delete();
    pk_err_drop.delete();
    pk_fanout.delete();
    pk_admitted.delete();
    for (int p = 0; p < RADIX; p++) begin
      rx_packet[p] = -1;
      rx_beat[p] = 0;
      reinit_pending[p] = 0;
      en_change_at[p] = -100;
      report_q[p].delete();
      for (int c = 0; c < 8; c++) adm_wait[p][c].delete();
      open_list[p].delete();
      tx_busy[p] = 0;
      occ[p] = 0;
      occ_low[p] = 0;
      for (int c = 0; c < 8; c++) begin
        occ_class[p][c] = 0;
        occ_low_class[p][c] = 0;
      end
      rx_pkts[p]  = 0;
      tx_pkts[p]  = 0;
      tx_cells[p] = 0;
      for (int r = 0; r < NUM_REASONS; r++) drop_cnt[p][r] = 0;
      flush_cells[p] = 0;
      flush_slack[p] = 0;
      column_flush_cells[p] = 0;
      mc_retired[p] = 0;
      discard_min[p] = 0;
      discard_max[p] = 0;
      err_drops[p] = 0;
      err_drops_extra[p] = 0;
      hdr_err_drops[p] = 0;
      reinit_req_at[p] = -1;
      for (int u = 0; u < 2; u++) begin
        ecc_min[p][u] = 0;
        ecc_max[p][u] = 0;
      end
    end
    for (int k = 0; k < NUM_KEYS; k++) begin
      expect_q[k].delete();
      gone_q[k].delete();
      crossed[k] = 0;
      cross_at[k].delete();
      cross_pk[k].delete();
    end
    taint.delete();
    optional_copy.delete();
    drain_err_drops = 0;
    drain_err_maybe = 0;
    drain_maybe_delivered = 0;
    drain_sure_copies = 0;
    release_time.delete();
    release_port.delete();
    release_class.delete();
    release_cells.delete();
    port_en = '1;
    port_en_prev = '1;
    rebuild_until = 0;
    rebuild_ports = '0;
    for (int g = 0; g < 256; g++) begin
      group_members[g] = '0;
      group_before[g]  = '0;
    end
    for (int h = 0; h < ADM_SKEW; h++) port_en_recent[h] = '1;
    for (int c = 0; c < 8; c++) thresh[c] = (c < NUM_CLASSES) ? ING_CELLS : 0;
    unsure_drops   = 0;
    report_decided = 0;
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    delivered = 0;
    accepted = 0;
    next_packet = 0;
    last_latency = -1;
    max_latency = 0;
    proven_cells = 0;
    flushes = 0;
    reinits = 0;
    packets_lost = 0;
    reset_model();
  end

  // Reset forgets every packet, the configuration returns to reset values
  always @(negedge rst_n) reset_model();

  // Occupancy

  task automatic occ_add(input int src, input int cls, input int cells, input bit low);
    occ[src] += cells;
    if (cls < 8) occ_class[src][cls] += cells;
    if (low) begin
      occ_low[src] += cells;
      if (cls < 8) occ_low_class[src][cls] += cells;
    end
  endtask

  task automatic occ_low_sub(input int src, input int cls, input int cells);
    occ_low[src] -= cells;
    if (cls < 8) occ_low_class[src][cls] -= cells;
  endtask

  task automatic occ_release(input int src, input int cls, input int cells, input longint delay);
    release_time.push_back(cycle + delay);
    release_port.push_back(src);
    release_class.push_back(cls);
    release_cells.push_back(cells);
  endtask

  // Cells of packet n leave the buffer: the lower bound at once, the upper
  // bound after the given delay
  task automatic pk_free(input int n, input int cells, input longint delay);
    int low;
    if (cells <= 0) return;
    low = cells < pk_lo[n] ? cells : pk_lo[n];
    occ_low_sub(pk_src[n], pk_class[n], low);
    pk_lo[n] -= low;
    occ_release(pk_src[n], pk_class[n], cells, delay);
    pk_hi[n] -= cells;
  endtask

  // Outcome handling

  task automatic remove_open(input int n);
    int src;
    src = pk_src[n];
    for (int i = 0; i < open_list[src].size(); i++) begin
      if (open_list[src][i] == n) begin
        open_list[src].delete(i);
        break;
      end
    end
  endtask

  task automatic resolve_drop(input int n, input int reason);
    int src;
    src = pk_src[n];
    pk_state[n] = ST_DROPPED;
    if (!pk_counted[n]) drop_cnt[src][reason]++;
    pk_counted[n] = 1;
    if (reason == RSN_THRESH || reason == RSN_NOBUF) unsure_drops++;
    pk_free(n, pk_hi[n], FLUSH_GRACE);
    remove_open(n);
  endtask

  task automatic resolve_accept(input int n);
    int src;
    src = pk_src[n];
    pk_state[n] = ST_ACCEPTED;
    rx_pkts[src]++;
    accepted++;
    remove_open(n);
    // An accepted packet holds every cell it was given
    occ_low[src] += pk_cells[n] - pk_lo[n];
    if (pk_class[n] < 8) occ_low_class[src][pk_class[n]] += pk_cells[n] - pk_lo[n];
    pk_lo[n] = pk_cells[n];
    // Retired when admitted with no member, which may come before this event
    if (pk_mc[n] && pk_admitted[n] && pk_copies[n] == 0) mc_retired[src]++;
    // Multicast cells leave the lower bound, because only the fanout tells
    // when a cell is done
    if (pk_mc[n]) begin
      occ_low_sub(src, pk_class[n], pk_lo[n]);
      pk_lo[n] = 0;
    end
    if (pk_copies[n] == 0 && (!pk_mc[n] || pk_admitted[n])) pk_free(n, pk_hi[n], FLUSH_GRACE);
  endtask

  function automatic bit allows(input int n, input int reason);
    if (reason == RSN_DISABLED && (pk_en_unsure[n] || pk_off_at[n] >= 0)) return 1;
    if (reason == RSN_NONE)
      return pk_det[n] == RSN_NONE || (pk_dest_unsure[n] && pk_det[n] == RSN_DEST);
    if (reason == RSN_THRESH || reason == RSN_NOBUF) return pk_unsure[n] || pk_det[n] == reason;
    if (reason == RSN_DEST && pk_dest_unsure[n])
      return pk_det[n] == RSN_NONE || pk_det[n] == RSN_DEST;
    return pk_det[n] == reason;
  endfunction

  // Every packet is reported once, in arrival order, so each report belongs
  // to the oldest packet not yet reported at that input
  task automatic take_report(input int src, input bit accept, input int reason);
    int n;
    if (report_q[src].size() == 0) begin
      fail($sformatf(
           "input %0d reported a packet (%s %0d) that did not arrive",
           src,
           accept ? "accept" : "drop",
           reason
           ));
      if (!accept && reason < NUM_REASONS) drop_cnt[src][reason]++;
      return;
    end
    n = report_q[src].pop_front();
    // A packet lost to a reinitialization may be reported without a reason
    while (pk_lost[n]) begin
      if (!accept && (reason < RSN_RUNT || reason >= NUM_REASONS)) return;
      if (report_q[src].size() == 0) begin
        fail($sformatf(
             "input %0d reported a packet (%s %0d) that did not arrive",
             src,
             accept ? "accept" : "drop",
             reason
             ));
        return;
      end
      n = report_q[src].pop_front();
    end
    if (accept) begin
      if (!allows(n, RSN_NONE)) begin
        fail($sformatf(
             "input %0d accepted packet %0d (cycles %0d to %0d, enable changed at %0d) that the model drops for reason %0d",
             src,
             n,
             pk_first[n],
             pk_last[n],
             en_change_at[src],
             pk_det[n]
             ));
      end
      if (pk_state[n] == ST_RECEIVING) begin
        fail($sformatf("input %0d accepted packet %0d before its last beat", src, n));
        return;
      end
      if (pk_state[n] == ST_OPEN) begin
        pk_det[n] = RSN_NONE;
        resolve_accept(n);
      end
      return;
    end
    if (!allows(n, reason)) begin
      fail($sformatf(
           "input %0d dropped packet %0d (from cycle %0d, enable changed at %0d) for reason %0d, the model says %0d%s",
           src,
           n,
           pk_first[n],
           en_change_at[src],
           reason,
           pk_det[n],
           pk_unsure[n] ? " or an occupancy drop" : ""
           ));
    end
    if ((reason == RSN_DEST && pk_dest_unsure[n]
         || reason == RSN_DISABLED && (pk_en_unsure[n] || pk_off_at[n] >= 0)) && !pk_counted[n]) begin
      pk_det[n] = reason;
      drop_cnt[src][reason]++;
      pk_counted[n] = 1;
      pk_free(n, pk_hi[n], FLUSH_GRACE);
      for (int k = 0; k < NUM_KEYS; k++) begin
        for (int i = expect_q[k].size() - 1; i >= 0; i--) begin
          if (expect_q[k][i] == n) expect_q[k].delete(i);
        end
      end
      pk_copies[n] = 0;
    end
    if (pk_unsure[n] && (reason == RSN_THRESH || reason == RSN_NOBUF)) report_decided++;
    if (pk_state[n] == ST_RECEIVING) begin
      // Still arriving: the last beat finishes the record
      if (pk_det[n] == RSN_NONE || pk_unsure[n]) pk_det[n] = reason;
      pk_unsure[n] = 0;
      pk_state[n]  = ST_DROPPED;
      if (!pk_counted[n]) drop_cnt[src][reason]++;
      pk_counted[n] = 1;
      if (reason == RSN_THRESH || reason == RSN_NOBUF) unsure_drops++;
      pk_free(n, pk_hi[n], FLUSH_GRACE);
    end else if (pk_state[n] == ST_OPEN) begin
      resolve_drop(n, reason);
    end
  endtask

  // Ingress monitor

  task automatic ingress_beat(input int p);
    logic [DATA_W-1:0] data;
    logic [DATA_W/8-1:0] keep;
    bit last;
    int n;
    int cls;
    logic [8:0] dest;
    data = s_tdata[p*DATA_W+:DATA_W];
    keep = s_tkeep[p*BEAT_BYTES+:BEAT_BYTES];
    last = s_tlast[p];

    if (rx_packet[p] < 0) begin
      n = next_packet++;
      rx_packet[p] = n;
      rx_beat[p] = 0;
      dest = s_tdest[p*9+:9];
      cls = s_tuser[p*3+:3];
      pk_src[n] = p;
      pk_bytes[n] = 0;
      pk_class[n] = cls;
      pk_mc[n] = dest[8];
      pk_dest[n] = dest[7:0];
      pk_sig[n] = 64'hcbf2_9ce4_8422_2325;
      pk_first[n] = cycle;
      pk_cells[n] = 0;
      pk_det[n] = RSN_NONE;
      pk_unsure[n] = 0;
      pk_dest_unsure[n] = group_in_flux(n);
      pk_counted[n] = 0;
      pk_state[n] = ST_RECEIVING;
      pk_copies[n] = 0;
      pk_hi[n] = 0;
      pk_lo[n] = 0;
      pk_lost[n] = 0;
      pk_hdr_err[n] = 0;
      pk_fanout[n] = '0;
      pk_admitted[n] = 0;
      report_q[p].push_back(n);
      pk_en_unsure[n] = cycle - en_change_at[p] <= ENABLE_SKEW;
      pk_off_at[n] = -1;
      // First beat checks
      if (!port_en[p] && !pk_en_unsure[n]) pk_det[n] = RSN_DISABLED;
      else if (dest_set(n) == '0) pk_det[n] = RSN_DEST;
      else if (cls >= NUM_CLASSES) pk_det[n] = RSN_CLASS;
      if (pk_det[n] == RSN_DISABLED || cls >= NUM_CLASSES) pk_dest_unsure[n] = 0;
    end
    n   = rx_packet[p];
    cls = pk_class[n];

    // Every beat
    if (pk_det[n] == RSN_NONE && pk_state[n] != ST_DROPPED) begin
      if (last ? !keep_is_run(keep) : keep != '1) pk_det[n] = RSN_KEEP;
      else if (pk_bytes[n] + keep_count(keep) > MAX_PKT_BYTES) pk_det[n] = RSN_GIANT;
      if (pk_det[n] != RSN_NONE && !pk_unsure[n]) pk_free(n, pk_hi[n], ABORT_LATE);
    end
    pk_bytes[n] += keep_count(keep);
    pk_sig[n] = beat_sig(pk_sig[n], data, keep);

    // Each new cell
    if (rx_beat[p] % CELL_BEATS == 0) begin
      pk_cell_at[n] = cycle;
      pk_cells[n]++;
      if (pk_det[n] == RSN_NONE && pk_state[n] != ST_DROPPED) begin
        new_cell(n);
      end else if (pk_dest_unsure[n] && pk_det[n] == RSN_DEST) begin
        occ_add(p, cls, 1, 0);
        pk_hi[n]++;
      end
    end

    // Last beat
    if (last && pk_off_at[n] >= 0) begin
      if (cycle - pk_off_at[n] <= ENABLE_SKEW && pk_det[n] == RSN_NONE
          && pk_state[n] != ST_DROPPED) begin
        pk_en_unsure[n] = 1;
      end else if (pk_det[n] == RSN_NONE && pk_state[n] != ST_DROPPED) begin
        pk_det[n] = RSN_DISABLED;
        pk_dest_unsure[n] = 0;
        pk_en_unsure[n] = 0;
        pk_free(n, pk_hi[n], ABORT_LATE);
      end
    end
    if (last) begin
      if (pk_det[n] == RSN_NONE && pk_state[n] != ST_DROPPED) begin
        if (group_in_flux(n)) pk_dest_unsure[n] = 1;
        if (dest_set(n) == '0) pk_det[n] = RSN_DEST;
        else if (pk_bytes[n] < 64) pk_det[n] = RSN_RUNT;
      end
      pk_last[n]   = cycle;
      rx_packet[p] = -1;
      // A certain drop is counted by the model, an uncertain one by its event
      if (pk_det[n] != RSN_NONE && !pk_unsure[n] && !pk_counted[n]
          && !(pk_dest_unsure[n] && pk_det[n] == RSN_DEST)) begin
        drop_cnt[p][pk_det[n]]++;
        pk_counted[n] = 1;
      end
      if (pk_state[n] == ST_DROPPED || pk_lost[n]) begin
        pk_free(n, pk_hi[n], FLUSH_GRACE);
      end else begin
        if (pk_det[n] != RSN_NONE && !pk_unsure[n] && !pk_dest_unsure[n]) begin
          // The ingress lets go of the cells when it drops
          pk_free(n, pk_hi[n], FLUSH_GRACE);
        end
        pk_state[n] = ST_OPEN;
        open_list[p].push_back(n);
        if (pk_det[n] == RSN_NONE || pk_dest_unsure[n]) begin
          pk_fanout[n] = dest_set(n);
          for (int o = 0; o < RADIX; o++) begin
            if (pk_fanout[n][o]) begin
              pk_copies[n]++;
              expect_q[key_of(p, o, cls, pk_mc[n])].push_back(n);
            end
          end
          if (pk_mc[n] && cls < 8) adm_wait[p][cls].push_back(n);
        end
      end
    end
    rx_beat[p]++;
  endtask

  // Admission of a new cell against the bounds on occupancy. The cell is
  // refused when the class or the buffer would go past its limit.
  task automatic new_cell(input int n);
    int p;
    int cls;
    bit class_over_low;
    bit class_over_high;
    bit buffer_over_low;
    bit buffer_over_high;
    p   = pk_src[n];
    cls = pk_class[n];
    if (cls >= NUM_CLASSES) return;
    if (pk_cells[n] > thresh_of(cls)) begin
      pk_det[n] = RSN_THRESH;
      if (!pk_unsure[n]) pk_free(n, pk_hi[n], ABORT_LATE);
      return;
    end
    // While a reinitialization is pending the buffer hands out only cells
    // never used, so room on the free list does not prove an allocation
    if (reinit_pending[p] && !pk_unsure[n]) begin
      pk_unsure[n] = 1;
      occ_low_sub(p, cls, pk_lo[n]);
      pk_lo[n] = 0;
    end
    class_over_low   = occ_low_class[p][cls] + 1 > thresh_of(cls);
    class_over_high  = occ_class[p][cls] + 1 > thresh_of(cls);
    buffer_over_low  = occ_low[p] + 1 > ING_CELLS;
    buffer_over_high = occ[p] + 1 > ING_CELLS;
    if (!pk_unsure[n] && class_over_low) begin
      pk_det[n] = RSN_THRESH;
      pk_free(n, pk_hi[n], ABORT_LATE);
    end else if (!pk_unsure[n] && !class_over_high && buffer_over_low) begin
      pk_det[n] = RSN_NOBUF;
      pk_free(n, pk_hi[n], ABORT_LATE);
    end else if (class_over_high || buffer_over_high) begin
      // The design may drop this packet at any of its later cells, so its
      // cells leave the lower bound
      pk_unsure[n] = 1;
      occ_low_sub(p, cls, pk_lo[n]);
      pk_lo[n] = 0;
      occ_add(p, cls, 1, 0);
      pk_hi[n]++;
    end else begin
      occ_add(p, cls, 1, !pk_unsure[n]);
      pk_hi[n]++;
      if (!pk_unsure[n]) begin
        pk_lo[n]++;
        proven_cells++;
      end
    end
  endtask

  // Drain window

  function automatic longint copy_id(input int key, input int n);
    return longint'(key) * 64'h1_0000_0000 + longint'(n);
  endfunction

  task automatic mark_taint(input int key, input int n, input int level);
    longint id;
    id = copy_id(key, n);
    if (level == TAINT_SURE && (!taint.exists(id) || taint[id] != TAINT_SURE)) drain_sure_copies++;
    if (!taint.exists(id) || taint[id] < level) taint[id] = level;
  endtask

  // Packet that owns the cell just counted in crossed[key], or -1
  function automatic int crossing_owner(input int key);
    int left;
    left = crossed[key];
    for (int i = 0; i < expect_q[key].size(); i++) begin
      int n;
      n = expect_q[key][i];
      if (pk_state[n] == ST_DROPPED) continue;
      if (left <= pk_cells[n]) return n;
      left -= pk_cells[n];
    end
    return -1;
  endfunction

  task automatic note_crossing(input int src, input int key);
    int n;
    n = crossing_owner(key);
    cross_at[key].push_back(cycle);
    cross_pk[key].push_back(n);
    if (cross_at[key].size() > 2) begin
      void'(cross_at[key].pop_front());
      void'(cross_pk[key].pop_front());
    end
    if (n >= 0 && reinit_req_at[src] >= 0) mark_taint(key, n, TAINT_SURE);
  endtask

  // The input found an uncorrectable word. A cell presented in this cycle is
  // read after the error, and one presented shortly before may still be
  // leaving.
  task automatic reinit_request(input int src);
    reinit_req_at[src] = cycle;
    for (int out = 0; out < RADIX; out++) begin
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        for (int mc = 0; mc < 2; mc++) begin
          int key;
          key = key_of(src, out, cls, mc);
          for (int h = 0; h < cross_at[key].size(); h++) begin
            if (cross_pk[key][h] < 0 || cross_at[key][h] < cycle - ERR_EARLY) continue;
            mark_taint(key, cross_pk[key][h], cross_at[key][h] == cycle ? TAINT_SURE : TAINT_MAYBE);
          end
        end
      end
    end
  endtask

  // A copy of packet n is given up: it was flushed, purged or discarded
  task automatic lose_copy(input int key, input int n);
    gone_q[key].push_back(n);
    pk_copies[n]--;
    packets_lost++;
    if (pk_copies[n] == 0 && pk_mc[n]) pk_free(n, pk_hi[n], FLUSH_GRACE);
  endtask

  // Cells that crossed for each entry of a key, oldest first
  task automatic crossed_split(input int key, output int split[$]);
    int left;
    split.delete();
    left = crossed[key];
    for (int i = 0; i < expect_q[key].size(); i++) begin
      int n;
      int c;
      n = expect_q[key][i];
      c = 0;
      if (pk_state[n] != ST_DROPPED) begin
        c = left < pk_cells[n] ? left : pk_cells[n];
        left -= c;
      end
      split.push_back(c);
    end
  endtask

  // Output P leaves: every copy for P that has not started on its port is
  // discarded, unicast cells still queued for P are counted at their input,
  // and admitted multicast packets lose P from their fanout. A multicast
  // packet not yet admitted keeps P until its admission reads the members.
  task automatic flush_output(input int out);
    int keep_key;
    bit shown;
    flushes++;
    keep_key = -1;

    // A beat taken in this cycle was scored before the flush, so only a
    // first beat still waiting for its sink marks a packet on the stream. A
    // last beat taken now belongs to a packet that has already left.
    shown = m_tvalid[out] === 1'b1 && m_tready[out] !== 1'b1;
    if (tx_busy[out]) keep_key = key_of(tx_src[out], out, tx_class[out], tx_mc[out]);
    else if (shown && m_tdest[out*8+:8] < RADIX && m_tuser[out*4+:3] < NUM_CLASSES)
      keep_key = key_of(m_tdest[out*8+:8], out, m_tuser[out*4+:3], m_tuser[out*4+3]);
    for (int src = 0; src < RADIX; src++) begin
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        for (int mc = 0; mc < 2; mc++) begin
          int key;
          int split[$];
          int kept[$];
          int kept_cells;
          bit head_kept;
          key = key_of(src, out, cls, mc);
          if (expect_q[key].size() == 0) continue;
          crossed_split(key, split);
          kept_cells = 0;
          head_kept  = 0;
          for (int i = 0; i < expect_q[key].size(); i++) begin
            int n;
            n = expect_q[key][i];
            if (pk_state[n] == ST_DROPPED) continue;
            if (mc == 1 && !pk_admitted[n]) begin
              kept.push_back(n);
              kept_cells += split[i];
              continue;
            end
            if (key == keep_key && !head_kept) begin
              head_kept = 1;
              kept.push_back(n);
              kept_cells += split[i];
              continue;
            end
            if (split[i] == pk_cells[n]) begin
              discard_min[out]++;
              discard_max[out]++;
            end else if (split[i] > 0) begin
              discard_max[out]++;
            end
            if (mc == 0) begin
              flush_cells[src] += pk_cells[n] - split[i];
              column_flush_cells[src] += pk_cells[n] - split[i];
              pk_free(n, pk_cells[n] - split[i], FLUSH_GRACE);
            end else begin
              pk_fanout[n][out] = 1'b0;
              if (pk_fanout[n] == '0 && split[i] < pk_cells[n]) mc_retired[src]++;
            end
            lose_copy(key, n);
          end
          expect_q[key] = kept;
          crossed[key]  = kept_cells;
        end
      end
    end
  endtask

  // Input i is reinitialized: every copy whose cells have not all crossed
  // is lost, and every cell in use at the input is counted
  task automatic reinit_input(input int src);
    int low_cells[int];
    reinits++;

    // Multicast packets waiting for admission with no member to go to
    for (int c = 0; c < 8; c++) begin
      for (int i = 0; i < adm_wait[src][c].size(); i++) begin
        int n;
        n = adm_wait[src][c][i];
        if (pk_state[n] == ST_DROPPED || pk_copies[n] != 0) continue;
        flush_cells[src] += pk_cells[n];
        pk_free(n, pk_hi[n], FLUSH_GRACE);
      end
      adm_wait[src][c].delete();
    end

    for (int out = 0; out < RADIX; out++) begin
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        for (int mc = 0; mc < 2; mc++) begin
          int key;
          int split[$];
          int kept[$];
          int kept_cells;
          key = key_of(src, out, cls, mc);
          if (expect_q[key].size() == 0) continue;
          crossed_split(key, split);
          kept_cells = 0;
          for (int i = 0; i < expect_q[key].size(); i++) begin
            int n;
            n = expect_q[key][i];
            if (pk_state[n] == ST_DROPPED) continue;
            if (split[i] == pk_cells[n] && pk_hdr_err[n]) begin
              err_drops[out]++;
              hdr_err_drops[out]++;
              lose_copy(key, n);
              continue;
            end

            // A whole copy with a cell sent in the drain is dropped at the
            // output for its ERR, and one whose cell was leaving at the
            // error may be
            if (split[i] == pk_cells[n] && taint.exists(copy_id(key, n))) begin
              if (taint[copy_id(key, n)] == TAINT_SURE) begin
                err_drops[out]++;
                drain_err_drops++;
                lose_copy(key, n);
                continue;
              end
              optional_copy[copy_id(key, n)] = 1;
              err_drops_extra[out]++;
              drain_err_maybe++;
            end
            if (split[i] == pk_cells[n]) begin
              kept.push_back(n);
              kept_cells += split[i];
              continue;
            end

            // A disabled output counts a partial packet it loses here in its
            // EGR_DISCARD. Its own flush, later or in this cycle, no longer
            // finds the packet.
            if (split[i] > 0 && !port_en[out]) discard_max[out]++;

            if (mc == 0) begin
              flush_cells[src] += pk_cells[n] - split[i];
              pk_free(n, pk_cells[n] - split[i], FLUSH_GRACE);
            end else begin
              if (!low_cells.exists(n) || split[i] < low_cells[n]) low_cells[n] = split[i];
            end
            lose_copy(key, n);
          end
          expect_q[key] = kept;
          crossed[key]  = kept_cells;
        end
      end
    end
    // A multicast cell is in use until every member has it
    foreach (low_cells[n]) flush_cells[src] += pk_cells[n] - low_cells[n];

    // The drain ends here
    for (int out = 0; out < RADIX; out++) begin
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        for (int mc = 0; mc < 2; mc++) begin
          cross_at[key_of(src, out, cls, mc)].delete();
          cross_pk[key_of(src, out, cls, mc)].delete();
        end
      end
    end
    begin
      longint id;
      longint stale[$];
      if (taint.first(id)) begin
        do if (key_src(int'(id / 64'h1_0000_0000)) == src) stale.push_back(id); while (taint.next(id));
      end
      foreach (stale[k]) taint.delete(stale[k]);
    end
    reinit_req_at[src] = -1;

    // Accepted multicast packets with no copy left to send are already freed;
    // the packet still arriving loses the cells it was given
    if (rx_packet[src] >= 0) begin
      int n;
      n = rx_packet[src];
      if (pk_state[n] != ST_DROPPED && pk_det[n] == RSN_NONE) begin
        flush_cells[src] += pk_hi[n];
        // A cell begun in the last few cycles may not be allocated yet
        if (pk_hi[n] > 0 && cycle - pk_cell_at[n] < ALLOC_LATE) flush_slack[src]++;
        pk_lost[n] = 1;
        pk_state[n] = ST_DROPPED;
        pk_counted[n] = 1;
        for (int i = 0; i < report_q[src].size(); i++) begin
          if (report_q[src][i] == n) begin
            report_q[src].delete(i);
            break;
          end
        end
        pk_free(n, pk_hi[n], FLUSH_GRACE);
      end
    end
  endtask

  // Multicast admission. The member set is read at admission, so it
  // replaces the one assumed when the packet was accepted.
  task automatic admission(input int src, input int cls, input logic [RADIX-1:0] members);
    int n;
    bit legal;
    logic [RADIX-1:0] assumed;
    n = -1;
    while (cls < 8 && adm_wait[src][cls].size() != 0) begin
      n = adm_wait[src][cls].pop_front();
      if (pk_state[n] != ST_DROPPED) break;
      n = -1;
    end
    if (n < 0) begin
      fail($sformatf("admission at input %0d class %0d with no packet waiting", src, cls));
      return;
    end
    if (reinit_req_at[src] >= 0 && cycle - reinit_req_at[src] > ADM_LATE)
      fail($sformatf(
           "admission of packet %0d at input %0d, %0d cycles after its reinitialization request",
           n,
           src,
           cycle - reinit_req_at[src]
           ));

    legal = 0;
    for (int h = 0; h < ADM_SKEW; h++) begin
      if (members == (group_members[pk_dest[n]] & port_en_recent[h])) legal = 1;
      if (members == (group_before[pk_dest[n]] & port_en_recent[h])) legal = 1;
    end
    if (!legal) begin
      fail($sformatf(
           "admission of packet %0d at input %0d names outputs %b, the group and enables give %b",
           n,
           src,
           members,
           group_members[pk_dest[n]] & port_en
           ));
      members = group_members[pk_dest[n]] & port_en;
    end

    // Copies follow the new member set, in queue order among admitted packets
    assumed = pk_fanout[n];
    for (int o = 0; o < RADIX; o++) begin
      int key;
      key = key_of(src, o, cls, 1);
      if (assumed[o] && !members[o]) begin
        for (int i = 0; i < expect_q[key].size(); i++) begin
          if (expect_q[key][i] == n) begin
            expect_q[key].delete(i);
            break;
          end
        end
        pk_copies[n]--;
      end else if (!assumed[o] && members[o]) begin
        int at;
        at = expect_q[key].size();
        for (int i = 0; i < expect_q[key].size(); i++) begin
          if (!pk_admitted[expect_q[key][i]]) begin
            at = i;
            break;
          end
        end
        expect_q[key].insert(at, n);
        pk_copies[n]++;
      end
    end
    pk_fanout[n]   = members;
    pk_admitted[n] = 1;

    if (members == '0 && pk_state[n] == ST_ACCEPTED) begin
      mc_retired[src]++;
      pk_free(n, pk_hi[n], FLUSH_GRACE);
    end
  endtask

  // Egress monitor

  task automatic egress_beat(input int o);
    logic [DATA_W-1:0] data;
    logic [DATA_W/8-1:0] keep;
    int src;
    int cls;
    int mc;
    int key;
    int n;
    data = m_tdata[o*DATA_W+:DATA_W];
    keep = m_tkeep[o*BEAT_BYTES+:BEAT_BYTES];
    src  = m_tdest[o*8+:8];
    cls  = m_tuser[o*4+:3];
    mc   = m_tuser[o*4+3];

    if (!tx_busy[o]) begin
      tx_busy[o] = 1;
      tx_src[o] = src;
      tx_class[o] = cls;
      tx_mc[o] = mc;
      tx_bytes[o] = 0;
      tx_beats[o] = 0;
      tx_sig[o] = 64'hcbf2_9ce4_8422_2325;
      tx_first[o] = cycle;
    end else if (src != tx_src[o] || cls != tx_class[o] || mc != tx_mc[o]) begin
      fail($sformatf("output %0d: TDEST or TUSER changed inside a packet", o));
    end
    if (m_tlast[o] ? !keep_is_run(keep) : keep != '1) begin
      fail($sformatf("output %0d: malformed TKEEP %h", o, keep));
    end
    tx_bytes[o] += keep_count(keep);
    tx_sig[o] = beat_sig(tx_sig[o], data, keep);
    tx_beats[o]++;
    if (!m_tlast[o]) return;

    tx_busy[o] = 0;
    tx_cells[o] += (tx_bytes[o] + CELL_BYTES - 1) / CELL_BYTES;
    if (tx_src[o] >= RADIX || tx_class[o] >= NUM_CLASSES) begin
      fail($sformatf("output %0d: packet with source %0d class %0d", o, tx_src[o], tx_class[o]));
      return;
    end
    key = key_of(tx_src[o], o, tx_class[o], tx_mc[o]);
    // Skip entries already known to be dropped, and a copy that may have
    // been dropped for ERR when a later one leaves instead
    while (expect_q[key].size() != 0 && pk_state[expect_q[key][0]] == ST_DROPPED) begin
      void'(expect_q[key].pop_front());
    end
    while (expect_q[key].size() > 1 && optional_copy.exists(copy_id(key, expect_q[key][0]))
           && pk_sig[expect_q[key][0]] != tx_sig[o]) begin
      int skipped;
      skipped = expect_q[key].pop_front();
      optional_copy.delete(copy_id(key, skipped));
      err_drops[o]++;
      err_drops_extra[o]--;
      crossed[key] -= pk_cells[skipped];
      lose_copy(key, skipped);
    end
    if (expect_q[key].size() == 0 || pk_sig[expect_q[key][0]] != tx_sig[o]) begin
      for (int i = 0; i < gone_q[key].size(); i++) begin
        if (pk_sig[gone_q[key][i]] == tx_sig[o]) begin
          fail($sformatf(
               "output %0d: packet %0d from input %0d left after it was %s",
               o,
               gone_q[key][i],
               tx_src[o],
               pk_err_drop.exists(gone_q[key][i]) ? "broken" : "flushed or discarded"
               ));
          gone_q[key].delete(i);
          return;
        end
      end
    end
    if (expect_q[key].size() == 0) begin
      fail($sformatf(
           "output %0d: unexpected packet src %0d class %0d mc %0d, %0d bytes",
           o,
           tx_src[o],
           tx_class[o],
           tx_mc[o],
           tx_bytes[o]
           ));
      return;
    end
    n = expect_q[key][0];
    if (pk_sig[n] != tx_sig[o] || pk_bytes[n] != tx_bytes[o]) begin
      int later;
      later = -1;
      for (int i = 1; i < expect_q[key].size(); i++) begin
        if (pk_sig[expect_q[key][i]] == tx_sig[o]) begin
          later = i;
          break;
        end
      end
      if (later > 0) begin
        fail($sformatf(
             "output %0d: src %0d class %0d mc %0d: packet %0d arrived ahead of %0d (lost or reordered)",
             o,
             tx_src[o],
             tx_class[o],
             tx_mc[o],
             expect_q[key][later],
             n
             ));
        n = expect_q[key][later];
        expect_q[key].delete(later);
      end else begin
        fail($sformatf(
             "output %0d: src %0d class %0d mc %0d: packet %0d corrupted (%0d bytes, expected %0d)",
             o,
             tx_src[o],
             tx_class[o],
             tx_mc[o],
             n,
             tx_bytes[o],
             pk_bytes[n]
             ));
        void'(expect_q[key].pop_front());
      end
    end else begin
      void'(expect_q[key].pop_front());
    end

    if (pk_hdr_err[n])
      fail($sformatf("output %0d: packet %0d delivered with an uncorrectable header", o, n));
    if (taint.exists(copy_id(key, n)) && taint[copy_id(key, n)] == TAINT_SURE)
      fail($sformatf(
           "output %0d: packet %0d delivered with a cell sent after input %0d asked for its reinitialization",
           o,
           n,
           tx_src[o]
           ));
    if (optional_copy.exists(copy_id(key, n))) begin
      optional_copy.delete(copy_id(key, n));
      err_drops_extra[o]--;
      drain_maybe_delivered++;
    end

    // Its cells crossed before it left
    if (crossed[key] < pk_cells[n]) begin
      fail($sformatf(
           "output %0d: packet %0d left with %0d of its %0d cells seen crossing",
           o,
           n,
           crossed[key],
           pk_cells[n]
           ));
      crossed[key] = 0;
    end else begin
      crossed[key] -= pk_cells[n];
    end

    // A delivery proves the packet was accepted
    if (pk_state[n] == ST_OPEN) begin
      if (allows(n, RSN_NONE)) resolve_accept(n);
      else fail($sformatf("output %0d: delivered packet %0d that the model drops", o, n));
    end
    tx_pkts[o]++;
    delivered++;
    last_latency = tx_first[o] - pk_first[n];
    if (last_latency > max_latency) max_latency = last_latency;
    pk_copies[n]--;
    if (pk_copies[n] == 0 && pk_mc[n]) pk_free(n, pk_hi[n], 0);
  endtask

  // A packet whose data a test broke is dropped whole at its output once all
  // its cells have crossed, and counts in EGR_ERR_DROP there
  task automatic err_drop_whole(input int key);
    int split[$];
    crossed_split(key, split);
    for (int i = expect_q[key].size() - 1; i >= 0; i--) begin
      int n;
      n = expect_q[key][i];
      if (!pk_err_drop.exists(n) || pk_state[n] == ST_DROPPED || split[i] != pk_cells[n]) continue;
      expect_q[key].delete(i);
      crossed[key] -= pk_cells[n];
      err_drops[key_out(key)]++;
      lose_copy(key, n);
    end
  endtask

  // Cells of the matching presented in this cell time
  task automatic count_crossing();
    for (int i = 0; i < RADIX; i++) begin
      int cls;
      if (seq_deq_valid[i] !== 1'b1) continue;
      cls = int'(seq_deq_class[i*3+:3]);
      if (cls >= NUM_CLASSES) continue;
      if (seq_deq_mc[i] === 1'b0) begin
        int key;
        int out;
        out = int'(seq_deq_out[i*PORT_W+:PORT_W]);
        key = key_of(i, out, cls, 0);
        crossed[key]++;
        note_crossing(i, key);
        unicast_cell_read(i, cls, key);
        if (pk_err_drop.num() != 0) err_drop_whole(key);
      end else begin
        for (int o = 0; o < RADIX; o++) begin
          if (seq_xb_valid[o] === 1'b1 && int'(seq_xb_src[o*PORT_W+:PORT_W]) == i) begin
            crossed[key_of(i, o, cls, 1)]++;
            note_crossing(i, key_of(i, o, cls, 1));
          end
        end
      end
    end
  endtask

  // A unicast cell read for its output leaves the buffer
  task automatic unicast_cell_read(input int src, input int cls, input int key);
    int total;
    int left;
    total = 0;
    left  = crossed[key];
    for (int i = 0; i < expect_q[key].size(); i++) begin
      int n;
      n = expect_q[key][i];
      if (pk_state[n] == ST_DROPPED) continue;
      if (left <= pk_cells[n]) begin
        if (pk_lo[n] > 0) begin
          occ_low_sub(src, cls, 1);
          pk_lo[n]--;
        end
        occ_release(src, cls, 1, FREE_LATE);
        pk_hi[n]--;
        return;
      end
      left -= pk_cells[n];
    end
    fail($sformatf("input %0d class %0d: a unicast cell crossed that no packet owns", src, cls));
  endtask

  // Changes of the active enables: a packet arriving at an input that
  // becomes disabled is dropped, and the group vector starts its rebuild
  task automatic enables_changed();
    logic [RADIX-1:0] off;
    off = port_en_prev & ~port_en;
    rebuild_ports |= port_en_prev ^ port_en;
    rebuild_until = cycle + REBUILD_CYCLES;
    for (int p = 0; p < RADIX; p++) begin
      int n;
      if (!off[p] || rx_packet[p] < 0) continue;
      n = rx_packet[p];
      if (pk_state[n] == ST_DROPPED || pk_det[n] != RSN_NONE) continue;
      // Dropped from now, which the last beat confirms unless it comes
      // within the skew. Its cells may already be back.
      pk_off_at[n] = cycle;
      if (!pk_unsure[n]) begin
        pk_unsure[n] = 1;
        occ_low_sub(p, pk_class[n], pk_lo[n]);
        pk_lo[n] = 0;
      end
    end
    // Packets that ended or began within the skew before the change
    for (int p = 0; p < RADIX; p++) begin
      if (port_en_prev[p] == port_en[p]) continue;
      en_change_at[p] = cycle;
      if (off[p]) begin
        for (int i = 0; i < open_list[p].size(); i++) begin
          if (cycle - pk_last[open_list[p][i]] <= ENABLE_SKEW) pk_en_unsure[open_list[p][i]] = 1;
        end
      end else if (rx_packet[p] >= 0) begin
        int n;
        n = rx_packet[p];
        if (pk_det[n] == RSN_DISABLED && cycle - pk_first[n] <= ENABLE_SKEW) begin
          pk_en_unsure[n] = 1;
          pk_det[n] = RSN_NONE;
          if (dest_set(n) == '0) pk_det[n] = RSN_DEST;
          else if (pk_class[n] >= NUM_CLASSES) pk_det[n] = RSN_CLASS;
          if (pk_det[n] == RSN_NONE) begin
            pk_unsure[n] = 1;
            occ_add(p, pk_class[n], pk_cells[n], 0);
            pk_hi[n] += pk_cells[n];
          end
        end
      end
    end
    port_en_prev = port_en;
  endtask

  // Per cycle: ingress beats, outcome events, egress beats, matching,
  // flushes, releases
  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;
      if (cycle >= rebuild_until) rebuild_ports = '0;
      if (csr_port_en !== port_en) begin
        port_en = csr_port_en;
        enables_changed();
      end
      for (int h = ADM_SKEW - 1; h > 0; h--) port_en_recent[h] = port_en_recent[h-1];
      port_en_recent[0] = port_en;
      for (int p = 0; p < RADIX; p++) begin
        if (s_tvalid[p] && s_tready[p]) ingress_beat(p);
      end
      for (int p = 0; p < RADIX; p++) begin
        if (ing_drop[p] === 1'b1) take_report(p, 0, ing_drop_rsn[p*4+:4]);
        if (ing_rx_pkt[p] === 1'b1) take_report(p, 1, 0);
      end
      for (int o = 0; o < RADIX; o++) begin
        if (m_tvalid[o] && m_tready[o]) egress_beat(o);
      end
      if (int'(seq_phase) == 1 % CELL_BEATS) count_crossing();
      for (int p = 0; p < RADIX; p++) begin
        if (seq_reinit[p] === 1'b1) begin
          reinit_input(p);
          reinit_pending[p] = 0;
        end else if (voq_reinit_req[p] === 1'b1) begin
          reinit_pending[p] = 1;
          if (reinit_req_at[p] < 0) reinit_request(p);
        end
      end
      if (seq_flush_valid === 1'b1) flush_output(int'(seq_flush_port));
      if (seq_adm_valid === 1'b1) begin
        admission(int'(seq_adm_in), int'(seq_adm_class),
                  seq_adm_retire === 1'b1 ? '0 : seq_adm_fanout);
      end
      while (release_time.size() != 0 && release_time[0] <= cycle) begin
        occ[release_port[0]] -= release_cells[0];
        if (release_class[0] < 8) occ_class[release_port[0]][release_class[0]] -= release_cells[0];
        void'(release_time.pop_front());
        void'(release_port.pop_front());
        void'(release_class.pop_front());
        void'(release_cells.pop_front());
      end
    end
  end

  // Queries for the testbench

  function automatic int outstanding();
    int n = 0;
    // A dropped packet stays in its queue until a later delivery skips it
    for (int k = 0; k < NUM_KEYS; k++) begin
      for (int i = 0; i < expect_q[k].size(); i++) begin
        n += pk_state[expect_q[k][i]] != ST_DROPPED && !optional_copy.exists(copy_id(k, expect_q[k][i]));
      end
    end
    for (int p = 0; p < RADIX; p++) n += open_list[p].size() + (rx_packet[p] >= 0);
    return n;
  endfunction

  function automatic int outstanding_from(input int src);
    return occ[src];
  endfunction

  // Give up on the packets still expected from src at out, for tests that
  // destroy them on purpose. Returns how many there were, and expects that
  // many packets dropped at the output for errors.
  function automatic int forgive(input int src, input int out);
    int n;
    n = 0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      for (int m = 0; m < 2; m++) begin
        int key;
        key = key_of(src, out, c, m);
        while (expect_q[key].size() != 0) begin
          if (pk_state[expect_q[key][0]] != ST_DROPPED) n++;
          void'(expect_q[key].pop_front());
        end
        crossed[key] = 0;
      end
    end
    err_drops[out] += n;
    return n;
  endfunction

  // A header word of a packet from src to out is uncorrectable: the nth one
  // still expected, oldest first, or the newest for -1. Its cell goes out with
  // ERR, so the output drops the packet whole once all its cells have crossed,
  // and a reinitialization that comes first purges it. Returns the packet, or
  // -1.
  function automatic int mark_header_error(input int src, input int out, input int cls,
                                           input bit mc, input int nth);
    int key;
    int live[$];
    key = key_of(src, out, cls, mc);
    for (int i = 0; i < expect_q[key].size(); i++) begin
      if (pk_state[expect_q[key][i]] != ST_DROPPED) live.push_back(expect_q[key][i]);
    end
    if (live.size() == 0 || nth >= live.size()) return -1;
    if (nth < 0) nth = live.size() - 1;
    pk_hdr_err[live[nth]] = 1;
    return live[nth];
  endfunction

  // The data of unicast packet n is broken, so its output must drop it for
  // ERR instead of sending it
  function automatic void expect_err_drop(input int n);
    pk_err_drop[n] = 1;
  endfunction

  // IRQ_RAW.EGR_ERR must be set when some output surely dropped a packet for
  // an uncorrectable error, and may be when one may have
  function automatic void egr_err_irq(output bit must, output bit may);
    must = 0;
    may  = 0;
    for (int o = 0; o < RADIX; o++) begin
      if (err_drops[o] != 0) must = 1;
      if (err_drops_extra[o] != 0) may = 1;
    end
    may = may || must;
  endfunction

  // Range a statistics counter must read in, from the model's counts
  function automatic void counter_range(input int p, input int k, output longint low,
                                        output longint high);
    case (k)
      0: low = rx_pkts[p];
      1: low = tx_pkts[p];
      2, 3, 4, 5, 6, 7, 8, 9: low = drop_cnt[p][k];
      10: low = flush_cells[p] - flush_slack[p];
      11: low = err_drops[p];
      12: low = ecc_min[p][0];
      13: low = ecc_min[p][1];
      14: low = mc_retired[p];
      15: low = discard_min[p];
      default: low = 0;
    endcase
    high = low;
    if (k == 12) high = ecc_max[p][0];
    if (k == 13) high = ecc_max[p][1];
    if (k == 10) high = flush_cells[p];
    if (k == 15) high = discard_max[p];
    if (k == 11) high = err_drops[p] + err_drops_extra[p];
  endfunction

  // End of test: every packet resolved and delivered
  task automatic final_check();
    int lost;
    lost = 0;
    for (int p = 0; p < RADIX; p++) begin
      for (int i = 0; i < open_list[p].size(); i++) begin
        fail($sformatf(
             "input %0d: packet %0d (%0d bytes) has no accept or drop event",
             p,
             open_list[p][i],
             pk_bytes[open_list[p][i]]
             ));
      end
      if (rx_packet[p] >= 0) fail($sformatf("input %0d: packet still arriving at the end", p));
      for (int i = 0; i < report_q[p].size(); i++) begin
        if (pk_state[report_q[p][i]] != ST_RECEIVING)
          fail($sformatf("input %0d: packet %0d was never reported", p, report_q[p][i]));
      end
    end
    for (int k = 0; k < NUM_KEYS; k++) begin
      for (int i = 0; i < expect_q[k].size(); i++) begin
        if (pk_state[expect_q[k][i]] != ST_DROPPED && !optional_copy.exists(copy_id(k, expect_q[k][i])))
        begin
          lost++;
          if (lost <= 8) begin
            fail($sformatf(
                 "packet %0d from input %0d to output %0d class %0d mc %0d never left",
                 expect_q[k][i],
                 pk_src[expect_q[k][i]],
                 key_out(
                     k
                 ),
                 (k / 2) % NUM_CLASSES,
                 k % 2
                 ));
          end
        end
      end
    end
    if (lost > 8) fail($sformatf("%0d packets never left", lost));
    $display(
        "scoreboard: %0d packets seen, %0d accepted, %0d delivered, %0d occupancy drops (%0d left to the report), %0d errors",
        next_packet, accepted, delivered, unsure_drops, report_decided, errors);
    if (flushes != 0 || reinits != 0) begin
      $display("scoreboard: %0d flushes, %0d reinitializations, %0d copies given up", flushes,
               reinits, packets_lost);
    end
    if (drain_sure_copies != 0 || drain_err_maybe != 0) begin
      $display(
          "scoreboard: %0d copies got a cell sent in a drain, %0d of them whole and dropped, %0d more whole ones allowed to be dropped, %0d of these delivered",
          drain_sure_copies, drain_err_drops, drain_err_maybe, drain_maybe_delivered);
    end
  endtask

endmodule
