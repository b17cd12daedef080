// Packet scoreboard of the reference model. It watches every ingress and
// egress stream, decides from doc/interface.rst which packets must be
// accepted or dropped and why, and checks that every accepted packet leaves
// once per destination, unchanged and in order. Drops that depend on buffer
// occupancy are taken from the ingress drop wires when the model cannot rule
// them out, and flagged when the model proves there was room.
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
    input wire [RADIX*4-1:0] ing_drop_rsn
);

  localparam BEAT_BYTES = DATA_W / 8;
  localparam LANES = DATA_W / 64;
  localparam CELL_BYTES = CELL_BEATS * BEAT_BYTES;
  localparam MAX_PKT_CELLS = (MAX_PKT_BYTES + CELL_BYTES - 1) / CELL_BYTES;
  localparam NUM_KEYS = RADIX * RADIX * NUM_CLASSES * 2;
  localparam NUM_REASONS = 10;
  localparam MAX_PRINT = 20;

  // Cycles a dropped packet may still hold its cells in the model's bound
  localparam FLUSH_GRACE = 4 * CELL_BEATS + 16;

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
  logic [RADIX-1:0] group_members[256];
  int thresh[8];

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
  bit pk_counted[int];
  int pk_state[int];
  int pk_copies[int];
  logic [RADIX-1:0] pk_fanout[int];
  int next_packet;

  // Per input: packet being received and packets waiting for their outcome
  int rx_packet[RADIX];
  int rx_beat[RADIX];
  int open_list[RADIX][$];

  // Expected deliveries per (source, output, class, cast)
  int expect_q[NUM_KEYS][$];

  // Per output: packet being sent
  bit tx_busy[RADIX];
  int tx_src[RADIX];
  int tx_class[RADIX];
  int tx_mc[RADIX];
  int tx_bytes[RADIX];
  int tx_beats[RADIX];
  logic [63:0] tx_sig[RADIX];
  longint tx_first[RADIX];

  // Occupancy bound per input and per input and class
  int occ[RADIX];
  int occ_class[RADIX][8];
  longint release_time[$];
  int release_port[$];
  int release_class[$];
  int release_cells[$];

  // Counts the statistics registers must match
  int rx_pkts[RADIX];
  int tx_pkts[RADIX];
  int tx_cells[RADIX];
  int drop_cnt[RADIX][NUM_REASONS];
  int unsure_drops;
  int proven_cells;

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

  // Configuration from the testbench

  task automatic set_port_en(input logic [RADIX-1:0] enables);
    port_en = enables;
  endtask

  task automatic set_group(input int group, input logic [RADIX-1:0] members);
    group_members[group] = members;
  endtask

  task automatic set_thresh(input int cls, input int cells);
    thresh[cls] = cells;
  endtask

  task automatic reset_model();
    int n;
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
    pk_counted.delete();
    pk_state.delete();
    pk_copies.delete();
    pk_fanout.delete();
    for (int p = 0; p < RADIX; p++) begin
      rx_packet[p] = -1;
      rx_beat[p]   = 0;
      open_list[p].delete();
      tx_busy[p] = 0;
      occ[p] = 0;
      for (int c = 0; c < 8; c++) occ_class[p][c] = 0;
      rx_pkts[p]  = 0;
      tx_pkts[p]  = 0;
      tx_cells[p] = 0;
      for (int r = 0; r < NUM_REASONS; r++) drop_cnt[p][r] = 0;
    end
    for (int k = 0; k < NUM_KEYS; k++) expect_q[k].delete();
    release_time.delete();
    release_port.delete();
    release_class.delete();
    release_cells.delete();
    port_en = '1;
    for (int g = 0; g < 256; g++) group_members[g] = '0;
    for (int c = 0; c < 8; c++) thresh[c] = (c < NUM_CLASSES) ? ING_CELLS : 0;
    unsure_drops = 0;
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
    reset_model();
  end

  // Reset forgets every packet, the configuration returns to reset values
  always @(negedge rst_n) reset_model();

  // Outcome handling

  task automatic occ_release(input int src, input int cls, input int cells, input longint delay);
    release_time.push_back(cycle + delay);
    release_port.push_back(src);
    release_class.push_back(cls);
    release_cells.push_back(cells);
  endtask

  task automatic resolve_drop(input int n, input int reason);
    int src;
    src = pk_src[n];
    pk_state[n] = ST_DROPPED;
    if (!pk_counted[n]) drop_cnt[src][reason]++;
    pk_counted[n] = 1;
    if (reason == RSN_THRESH || reason == RSN_NOBUF) unsure_drops++;
    occ_release(src, pk_class[n], pk_cells[n], FLUSH_GRACE);
    for (int i = 0; i < open_list[src].size(); i++) begin
      if (open_list[src][i] == n) begin
        open_list[src].delete(i);
        break;
      end
    end
  endtask

  task automatic resolve_accept(input int n);
    int src;
    src = pk_src[n];
    pk_state[n] = ST_ACCEPTED;
    rx_pkts[src]++;
    accepted++;
    for (int i = 0; i < open_list[src].size(); i++) begin
      if (open_list[src][i] == n) begin
        open_list[src].delete(i);
        break;
      end
    end
    // Multicast to nobody is retired at admission, unicast always has one copy
    if (pk_copies[n] == 0) occ_release(src, pk_class[n], pk_cells[n], FLUSH_GRACE);
  endtask

  function automatic bit allows(input int n, input int reason);
    if (reason == RSN_NONE) return pk_det[n] == RSN_NONE;
    if (reason == RSN_THRESH || reason == RSN_NOBUF) return pk_unsure[n] || pk_det[n] == reason;
    return pk_det[n] == reason;
  endfunction

  // An occupancy drop goes to the newest packet already started that could
  // have it, any other reason to the oldest packet predicted to have it.
  task automatic take_drop(input int src, input int reason);
    int found;
    bit occupancy;
    found = -1;
    occupancy = (reason == RSN_THRESH || reason == RSN_NOBUF);
    if (occupancy) begin
      if (rx_packet[src] >= 0 && pk_state[rx_packet[src]] != ST_DROPPED && allows(
              rx_packet[src], reason
          )) begin
        found = rx_packet[src];
      end
      for (int i = open_list[src].size() - 1; i >= 0 && found < 0; i--) begin
        if (allows(open_list[src][i], reason)) found = open_list[src][i];
      end
    end else begin
      for (int i = 0; i < open_list[src].size() && found < 0; i++) begin
        if (pk_det[open_list[src][i]] == reason) found = open_list[src][i];
      end
      if (found < 0 && rx_packet[src] >= 0 && pk_state[rx_packet[src]] != ST_DROPPED
          && pk_det[rx_packet[src]] == reason) begin
        found = rx_packet[src];
      end
    end
    if (found < 0) begin
      fail($sformatf(
           "input %0d dropped a packet for reason %0d that no open packet allows", src, reason));
      drop_cnt[src][reason]++;
      return;
    end
    if (found == rx_packet[src]) begin
      // Still arriving: the last beat finishes the record
      pk_det[found] = reason;
      pk_unsure[found] = 0;
      pk_state[found] = ST_DROPPED;
      drop_cnt[src][reason]++;
      pk_counted[found] = 1;
      if (occupancy) unsure_drops++;
    end else begin
      resolve_drop(found, reason);
    end
  endtask

  // An accept goes to the oldest ended packet that could be accepted
  task automatic take_accept(input int src);
    for (int i = 0; i < open_list[src].size(); i++) begin
      if (allows(open_list[src][i], RSN_NONE)) begin
        resolve_accept(open_list[src][i]);
        return;
      end
    end
    fail($sformatf("input %0d accepted a packet that the model drops", src));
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
      pk_counted[n] = 0;
      pk_state[n] = ST_RECEIVING;
      pk_copies[n] = 0;
      pk_fanout[n] = '0;
      // First beat checks
      if (!port_en[p]) pk_det[n] = RSN_DISABLED;
      else if (dest_set(n) == '0) pk_det[n] = RSN_DEST;
      else if (cls >= NUM_CLASSES) pk_det[n] = RSN_CLASS;
    end
    n   = rx_packet[p];
    cls = pk_class[n];

    // Every beat
    if (pk_det[n] == RSN_NONE && pk_state[n] != ST_DROPPED) begin
      if (last ? !keep_is_run(keep) : keep != '1) pk_det[n] = RSN_KEEP;
      else if (pk_bytes[n] + keep_count(keep) > MAX_PKT_BYTES) pk_det[n] = RSN_GIANT;
    end
    pk_bytes[n] += keep_count(keep);
    pk_sig[n] = beat_sig(pk_sig[n], data, keep);

    // Each new cell
    if (rx_beat[p] % CELL_BEATS == 0) begin
      pk_cells[n]++;
      occ[p]++;
      if (cls < 8) occ_class[p][cls]++;
      if (pk_det[n] == RSN_NONE && pk_state[n] != ST_DROPPED) begin
        if (cls < NUM_CLASSES && pk_cells[n] > thresh[cls]) begin
          pk_det[n] = RSN_THRESH;
        end else if (cls < NUM_CLASSES &&
                     (occ[p] > ING_CELLS || occ_class[p][cls] > thresh[cls])) begin
          pk_unsure[n] = 1;
        end else if (!pk_unsure[n]) begin
          proven_cells++;
        end
      end
    end

    // Last beat
    if (last) begin
      if (pk_det[n] == RSN_NONE && pk_state[n] != ST_DROPPED) begin
        if (dest_set(n) == '0) pk_det[n] = RSN_DEST;
        else if (pk_bytes[n] < 64) pk_det[n] = RSN_RUNT;
      end
      pk_last[n]   = cycle;
      rx_packet[p] = -1;
      // A certain drop is counted by the model, an uncertain one by its event
      if (pk_det[n] != RSN_NONE && !pk_unsure[n] && !pk_counted[n]) begin
        drop_cnt[p][pk_det[n]]++;
        pk_counted[n] = 1;
      end
      if (pk_state[n] == ST_DROPPED) begin
        occ_release(p, cls, pk_cells[n], FLUSH_GRACE);
      end else begin
        pk_state[n] = ST_OPEN;
        open_list[p].push_back(n);
        if (pk_det[n] == RSN_NONE) begin
          pk_fanout[n] = dest_set(n);
          for (int o = 0; o < RADIX; o++) begin
            if (pk_fanout[n][o]) begin
              pk_copies[n]++;
              expect_q[key_of(p, o, cls, pk_mc[n])].push_back(n);
            end
          end
        end
      end
    end
    rx_beat[p]++;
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
    // Skip entries already known to be dropped
    while (expect_q[key].size() != 0 && pk_state[expect_q[key][0]] == ST_DROPPED) begin
      void'(expect_q[key].pop_front());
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
    if (pk_copies[n] == 0) occ_release(pk_src[n], pk_class[n], pk_cells[n], 0);
  endtask

  // Per cycle: ingress beats, outcome events, egress beats, releases
  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;
      for (int p = 0; p < RADIX; p++) begin
        if (s_tvalid[p] && s_tready[p]) ingress_beat(p);
      end
      for (int p = 0; p < RADIX; p++) begin
        if (ing_drop[p] === 1'b1) take_drop(p, ing_drop_rsn[p*4+:4]);
        if (ing_rx_pkt[p] === 1'b1) take_accept(p);
      end
      for (int o = 0; o < RADIX; o++) begin
        if (m_tvalid[o] && m_tready[o]) egress_beat(o);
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
    for (int k = 0; k < NUM_KEYS; k++) n += expect_q[k].size();
    for (int p = 0; p < RADIX; p++) n += open_list[p].size() + (rx_packet[p] >= 0);
    return n;
  endfunction

  function automatic int outstanding_from(input int src);
    return occ[src];
  endfunction

  // Give up on the packets still expected from src at out, for tests that
  // destroy them on purpose. Returns how many there were.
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
      end
    end
    return n;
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
    end
    for (int k = 0; k < NUM_KEYS; k++) begin
      for (int i = 0; i < expect_q[k].size(); i++) begin
        if (pk_state[expect_q[k][i]] != ST_DROPPED) begin
          lost++;
          if (lost <= 8) begin
            fail($sformatf(
                 "packet %0d from input %0d to output %0d class %0d mc %0d never left",
                 expect_q[k][i],
                 pk_src[expect_q[k][i]],
                 (k / 2 / NUM_CLASSES) % RADIX,
                 (k / 2) % NUM_CLASSES,
                 k % 2
                 ));
          end
        end
      end
    end
    if (lost > 8) fail($sformatf("%0d packets never left", lost));
    $display(
        "scoreboard: %0d packets seen, %0d accepted, %0d delivered, %0d occupancy drops, %0d errors",
        next_packet, accepted, delivered, unsure_drops, errors);
  endtask

endmodule
